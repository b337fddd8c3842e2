#include "cell.h"

#include "rng.h"

namespace mcq {

namespace {

// Header layout
constexpr int kTypeBit = 0;
constexpr int kClassLsb = 1;
constexpr int kDestLsb = 4;
constexpr int kSmallTagLsb = 9;
constexpr int kFanoutLsb = 16;
constexpr int kSrcLsb = 48;
constexpr int kSeqLsb = 56;
constexpr int kTagLsb = 88;
constexpr int kCrcLsb = 112;
constexpr int kCrcBytes = 14;

}  // namespace

uint16_t crc16(const uint8_t* bytes, size_t count) {
    uint16_t crc = 0xFFFF;
    for (size_t i = 0; i < count; ++i) {
        for (int bit = 7; bit >= 0; --bit) {
            const bool in = (bytes[i] >> bit) & 1;
            const bool feedback = ((crc >> 15) & 1) ^ in;
            crc = static_cast<uint16_t>(crc << 1);
            if (feedback) crc ^= 0x1021;
        }
    }
    return crc;
}

uint16_t header_crc(const CellWords& words) {
    uint8_t bytes[kCrcBytes];
    for (int i = 0; i < kCrcBytes; ++i) bytes[i] = static_cast<uint8_t>(get_field(words, 8 * i, 8));
    return crc16(bytes, kCrcBytes);
}

uint32_t get_field(const CellWords& words, int lsb, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
        const int bit = lsb + i;
        value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return static_cast<uint32_t>(value);
}

void set_field(CellWords& words, int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; ++i) {
        const int bit = lsb + i;
        const uint32_t mask = 1u << (bit % 32);
        if ((value >> i) & 1)
            words[bit / 32] |= mask;
        else
            words[bit / 32] &= ~mask;
    }
}

void build_cell(Cell& cell) {
    // Payload from the cell identity, so every receiver can check it
    uint64_t state = (static_cast<uint64_t>(cell.src) << 56) ^ (static_cast<uint64_t>(cell.tag) << 32) ^ cell.seq;
    for (auto& word : cell.words) word = static_cast<uint32_t>(splitmix64(state));

    set_field(cell.words, kTypeBit, 1, cell.mcast ? 1 : 0);
    set_field(cell.words, kClassLsb, 3, static_cast<uint32_t>(cell.header_class));
    set_field(cell.words, kDestLsb, 5, cell.mcast ? 0 : static_cast<uint32_t>(cell.dest));
    set_field(cell.words, kSmallTagLsb, 7, cell.seq & 0x7f);
    set_field(cell.words, kFanoutLsb, 32, cell.mcast ? cell.fanout : 0);
    set_field(cell.words, kSrcLsb, 8, static_cast<uint32_t>(cell.src));
    set_field(cell.words, kSeqLsb, 32, cell.seq);
    set_field(cell.words, kTagLsb, 24, cell.tag & 0xffffff);

    uint16_t crc = header_crc(cell.words);
    if (cell.fault == Fault::bad_crc) crc ^= static_cast<uint16_t>(1u << (cell.seq % 16));
    set_field(cell.words, kCrcLsb, 16, crc);
}

HeaderView parse_header(const CellWords& words) {
    HeaderView view;
    view.mcast = get_field(words, kTypeBit, 1) != 0;
    view.header_class = static_cast<int>(get_field(words, kClassLsb, 3));
    view.dest = static_cast<int>(get_field(words, kDestLsb, 5));
    view.fanout = get_field(words, kFanoutLsb, 32);
    view.src = static_cast<int>(get_field(words, kSrcLsb, 8));
    view.seq = get_field(words, kSeqLsb, 32);
    view.tag = get_field(words, kTagLsb, 24);
    view.crc = static_cast<uint16_t>(get_field(words, kCrcLsb, 16));
    return view;
}

const char* fault_name(Fault fault) {
    switch (fault) {
        case Fault::none: return "none";
        case Fault::bad_crc: return "bad_crc";
        case Fault::sop_inside: return "sop_inside";
        case Fault::eop_early: return "eop_early";
        case Fault::eop_missing: return "eop_missing";
        case Fault::orphan_beat: return "orphan_beat";
        case Fault::class_disabled: return "class_disabled";
        case Fault::vc_mismatch: return "vc_mismatch";
        case Fault::no_destination: return "no_destination";
    }
    return "?";
}

}  // namespace mcq
