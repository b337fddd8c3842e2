// Register addresses and the configuration the testbench writes
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "cell.h"

namespace mcq {

namespace reg {

constexpr uint32_t kId = 0x0000;
constexpr uint32_t kParams = 0x0004;
constexpr uint32_t kClassEnable = 0x0008;
constexpr uint32_t kSchedCtrl = 0x000C;
constexpr uint32_t kPortUpMin = 0x0010;
constexpr uint32_t kConfigStatus = 0x0014;
constexpr uint32_t kIrqStatus = 0x0020;
constexpr uint32_t kIrqEnable = 0x0024;

constexpr uint32_t class_base(int c) { return 0x0100 + 0x20 * static_cast<uint32_t>(c); }
constexpr uint32_t kClassCtrl = 0x00;
constexpr uint32_t kQuantum = 0x04;
constexpr uint32_t kAdmit = 0x08;
constexpr uint32_t kLlCredits = 0x0C;
constexpr uint32_t kOqLimit = 0x10;
constexpr uint32_t kTxCredits = 0x14;

constexpr uint32_t port_base(int p) { return 0x0800 + 0x20 * static_cast<uint32_t>(p); }
constexpr uint32_t kPortCtrl = 0x00;
constexpr uint32_t kRateInc = 0x04;
constexpr uint32_t kClassMap = 0x08;
constexpr uint32_t kPortStatus = 0x0C;
// PORT_STATUS fields
constexpr uint32_t kPortStatusUp = 0x1;
constexpr uint32_t kPortStatusEnabled = 0x2;
constexpr uint32_t kPortStatusDisabled = 0x4;

// Counters of port and class
enum ClassCounter {
    kRxCells = 0,
    kTxCells = 1,
    kCongestionDrops = 2,
    kNodestDrops = 3,
    kQuarantineDrops = 4,
    kFlushDrops = 5,
    kOqPoisonDrops = 6,
    kClassReserved = 7,
};

// Counters of port
enum PortCounter {
    kCrcErrors = 0,
    kFramingErrors = 1,
    kClassErrors = 2,
    kProtocolErrors = 3,
    kDisabledDrops = 4,
    kTxCreditErrors = 5,
    kEgressPoisonDrops = 6,
    kEccCorrected = 7,
};

constexpr uint32_t class_counter(int p, int c, int k) {
    return 0x4000 + 8 * (64 * static_cast<uint32_t>(p) + 8 * static_cast<uint32_t>(c) + static_cast<uint32_t>(k));
}
constexpr uint32_t port_counter(int p, int k) {
    return 0x8000 + 8 * (8 * static_cast<uint32_t>(p) + static_cast<uint32_t>(k));
}

// Interrupt causes
constexpr uint32_t kIrqProtocolError = 1u << 0;
constexpr uint32_t kIrqTxCreditError = 1u << 1;
constexpr uint32_t kIrqConfigError = 1u << 2;

// Pacer increments
constexpr uint32_t kRate200 = 15059;
constexpr uint32_t kRate100 = 7530;
constexpr uint32_t kRate25 = 1882;
constexpr uint32_t kRateUnlimited = 0x10000;

constexpr uint32_t kIdentityMap = 0xFAC688;
constexpr int kIbCells = 1024;
constexpr int kIbSpare = 8;

}  // namespace reg

struct ClassConfig {
    bool lossless = false;
    bool strict = false;
    int level = 0;
    uint32_t quantum = 1;
    int alpha_exp = 0;
    int beta_exp = 1;
    int ll_credits = 64;
    int oq_limit = 256;
    int tx_credits = 128;
};

struct PortConfig {
    bool enable = false;
    uint32_t rate_inc = reg::kRateUnlimited;
    std::array<int, kNumClasses> class_map{0, 1, 2, 3, 4, 5, 6, 7};
};

// Register values, starting from the reset values
struct SwitchConfig {
    uint32_t class_enable = 0xFF;
    bool starter_qps = false;
    int iter_budget = 4;
    int mcast_weight = 1;
    int port_up_min = 64;
    uint32_t irq_enable = 0;
    std::array<ClassConfig, kNumClasses> classes{};
    std::vector<PortConfig> ports;

    explicit SwitchConfig(int num_ports = 32) : ports(num_ports) {}

    bool active(int c) const { return (class_enable >> c) & 1; }
    bool lossless(int c) const { return active(c) && classes[c].lossless; }
    uint32_t class_map_word(int p) const {
        uint32_t word = 0;
        for (int h = 0; h < kNumClasses; ++h) word |= static_cast<uint32_t>(ports[p].class_map[h] & 7) << (3 * h);
        return word;
    }
};

}  // namespace mcq
