// Testbench environment around the switch top
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vmcq_top.h"
#include "admission_model.h"
#include "apb.h"
#include "cell.h"
#include "links.h"
#include "regmap.h"
#include "rng.h"
#include "scoreboard.h"
#include "switch_model.h"
#include "traffic.h"
#include "verilated.h"

namespace mcq {

constexpr int kPorts =
    static_cast<int>(sizeof(std::remove_reference_t<decltype(std::declval<Vmcq_top&>().rx_data)>) / 64);

// Raised to end a test at once
struct TestFailure : std::runtime_error {
    using std::runtime_error::runtime_error;
};

class Env {
public:
    Env(const std::string& seed_name, int argc, char** argv);
    ~Env();

    const int ports = kPorts;
    uint64_t cycle = 0;
    uint64_t watchdog = 2'000'000;

    SwitchConfig config{kPorts};
    CellStore store;
    Rng rng;
    std::vector<std::string> errors;
    Scoreboard scoreboard;
    SwitchModel model;
    AdmissionModel admission{kPorts};
    std::vector<Upstream> up;
    std::vector<Downstream> down;
    ApbDriver apb;
    std::unique_ptr<Traffic> traffic;
    std::vector<std::function<void()>> on_cycle;
    std::function<void(const Cell&)> on_make;

    bool rst_n = true;
    bool preset_n = true;

    // A hash of every output from the first reset on, to compare two builds on one seed
    bool digest_pins = false;
    uint64_t pin_digest() const { return pin_digest_; }
    uint64_t digest_cycles() const { return digest_cycles_; }

    // Both resets take effect, and end, this many cycles after the pin changes
    static constexpr int kResetLatency = 3;

    // Clock
    void step();
    void run(uint64_t cycles);
    bool run_until(const std::function<bool()>& done, uint64_t limit);

    // Registers
    uint32_t read(uint32_t addr, bool* slverr = nullptr);
    void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool* slverr = nullptr);
    uint64_t read_counter(uint32_t addr);
    void apply_config();
    void enable_ports(const std::vector<int>& list);
    void power_on();

    // Pins seen in the last cycle
    uint64_t up_mask() const { return up_mask_; }
    bool core_in_reset() const { return core_reset_; }
    bool irq() const { return top_->irq; }
    uint64_t reset_end() const { return reset_end_; }
    bool register_reset() const { return preset_active_; }

    // Traffic
    uint64_t make_cell(int src, int dest, int header_class, Fault fault = Fault::none, int vc = -1);
    uint64_t make_mcast(int src, uint32_t fanout, int header_class);
    void start_traffic(const TrafficSpec& spec);
    bool senders_idle() const;
    void drain(uint64_t limit, uint64_t quiet = 1500);

    // Counters
    static constexpr uint64_t kCounterDelay = 32;
    uint64_t counter_bound() const { return last_counted_ + kCounterDelay; }
    void wait_counter_bound();
    void settle_counters();
    std::vector<uint64_t> last_rx_beat;
    std::vector<uint64_t> last_tx_sop;
    std::vector<uint64_t> last_tx_credit;

    // End-of-test checks
    void check_counters(bool exact_tx = true);
    void check_credits_restored();
    void finish_scoreboard();

    void error(const std::string& text);
    void require(bool condition, const std::string& text) {
        if (!condition) error(text);
    }
    void fail_if_errors();

    uint32_t next_seq(int port) { return seq_[port]++; }
    uint64_t last_activity() const { return last_activity_; }
    double slot(int port) const { return slot_cycles(config.ports[port].rate_inc); }

private:
    struct CounterCheck {
        uint32_t addr;
        uint64_t want;
        uint64_t slack;
        std::string name;
    };
    std::vector<CounterCheck> expected_counters(bool exact_tx);

    void drive_inputs();
    void sample_outputs();
    void fold_pins();

    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vmcq_top> top_;
    std::vector<LinkBeat> rx_now_;
    std::vector<uint32_t> seq_;
    uint64_t up_mask_ = 0;
    std::array<bool, kResetLatency> rst_history_{};
    std::array<bool, kResetLatency> preset_history_{};
    bool core_reset_ = true;
    bool preset_active_ = true;
    bool reset_seen_ = false;
    uint64_t reset_end_ = 0;
    uint64_t last_activity_ = 0;
    uint64_t last_counted_ = 0;
    uint64_t pin_digest_ = 0xcbf29ce484222325ull;
    uint64_t digest_cycles_ = 0;
};

}  // namespace mcq
