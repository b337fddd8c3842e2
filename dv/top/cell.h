// Cell format, header CRC and payload patterns
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace mcq {

constexpr int kBeats = 4;
constexpr int kBeatWords = 16;  // 512 bits
constexpr int kCellWords = kBeats * kBeatWords;
constexpr int kNumClasses = 8;

using CellWords = std::array<uint32_t, kCellWords>;

// CRC-16, polynomial 0x1021, initial 0xFFFF, MSB first, no reflection or final XOR
uint16_t crc16(const uint8_t* bytes, size_t count);

// Header CRC over bits [111:0], byte 0 first
uint16_t header_crc(const CellWords& words);

// Injected faults, one per cell at most
enum class Fault {
    none,
    bad_crc,
    sop_inside,      // a new SOP cuts the cell short
    eop_early,       // EOP on beat 1 or 2
    eop_missing,     // beat 3 without EOP
    orphan_beat,     // a beat with no SOP outside any cell
    class_disabled,  // header class maps to a disabled class
    vc_mismatch,     // lossless class differs from rx_vc
    no_destination,  // unicast to a disabled port
};

const char* fault_name(Fault fault);

struct Cell {
    int src = 0;
    int dest = 0;
    bool mcast = false;
    uint32_t fanout = 0;
    int header_class = 0;
    int vc = 0;
    uint32_t seq = 0;
    uint32_t tag = 0;
    Fault fault = Fault::none;
    int cut_beat = 3;  // last beat sent for sop_inside and eop_early
    CellWords words{};

    // Filled in along the way
    int mapped_class = 0;
    uint64_t gen_cycle = 0;
    uint64_t first_cycle = 0;
    uint64_t last_cycle = 0;
};

// Builds header and payload from the identifying fields and seals the CRC
void build_cell(Cell& cell);

// Header fields as seen in a received cell
struct HeaderView {
    bool mcast;
    int header_class;
    int dest;
    uint32_t fanout;
    int src;
    uint32_t seq;
    uint32_t tag;
    uint16_t crc;
};

HeaderView parse_header(const CellWords& words);

uint32_t get_field(const CellWords& words, int lsb, int width);
void set_field(CellWords& words, int lsb, int width, uint32_t value);

}  // namespace mcq
