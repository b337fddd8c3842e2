// Upstream sender and downstream receiver models of one port
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "cell.h"
#include "rng.h"

namespace mcq {

struct LinkBeat {
    bool valid = false;
    bool sop = false;
    bool eop = false;
    int vc = 0;
    std::array<uint32_t, kBeatWords> data{};
};

// Cells waiting to be sent, by key (source port and sequence number)
using CellStore = std::unordered_map<uint64_t, Cell>;

inline uint64_t cell_key(int src, uint32_t seq) { return (static_cast<uint64_t>(src) << 32) | seq; }

using ErrorSink = std::function<void(const std::string&)>;

class Upstream {
public:
    Upstream(int port, CellStore* store, uint64_t seed, ErrorSink errors);

    // Settings
    std::array<bool, kNumClasses> lossless{};
    std::array<int, kNumClasses> reserve{};  // credits the ingress advertises
    double gap_between = 0.0;
    double gap_inside = 0.0;
    int link_delay = 0;
    bool send_while_down = false;
    bool paused = false;

    void enqueue(uint64_t key);
    void enqueue_orphans(int beats);

    // Overruns the credit check on the next lossless cell of this class
    void force_without_credit(int vc) { force_vc_ = vc; }

    LinkBeat drive();
    void observe(bool port_up, bool credit_valid, int credit_vc);

    bool idle() const;
    uint64_t head_key(int vc) const { return queues_[vc].empty() ? 0 : queues_[vc].front().key; }
    size_t backlog() const;
    int credits(int vc) const { return credits_[vc]; }
    bool seen_up() const { return seen_up_; }
    uint64_t credits_received() const { return credits_received_; }

private:
    struct Unit {
        uint64_t key = 0;
        int orphans = 0;
    };

    bool pick_unit();
    void load_beats(const Unit& unit);

    int port_;
    CellStore* store_;
    Rng rng_;
    ErrorSink errors_;

    std::array<std::deque<Unit>, kNumClasses> queues_;
    std::deque<Unit> orphan_queue_;
    int rr_ = 0;
    int force_vc_ = -1;

    std::vector<LinkBeat> beats_;
    size_t next_beat_ = 0;

    std::deque<LinkBeat> wire_;
    std::deque<std::array<int, 3>> feedback_;  // port_up, credit valid, credit vc

    bool seen_up_ = false;
    std::array<int, kNumClasses> credits_{};
    std::array<int, kNumClasses> charged_{};
    std::array<int, kNumClasses> received_{};
    uint64_t credits_received_ = 0;
    bool last_was_cut_ = false;
};

struct ReceivedCell {
    int port;
    int vc;
    CellWords words;
    uint64_t first_cycle;
};

class Downstream {
public:
    Downstream(int port, uint64_t seed, ErrorSink errors);

    std::array<int, kNumClasses> tx_credits{};  // the switch's TX_CREDITS
    int credit_delay_min = 1;
    int credit_delay_max = 16;
    int link_delay = 0;  // cycles on the wire in each direction
    bool withhold = false;
    bool core_reset = false;  // rst_n has cut the transmit side

    std::function<void(const ReceivedCell&)> on_cell;

    void observe(uint64_t cycle, bool port_up, bool valid, bool sop, bool eop, int vc, const uint32_t* data);
    void drive(bool& credit_valid, int& credit_vc);

    // Returns one credit more than the switch has given out
    void inject_extra_credit(int vc) { extra_.push_back(vc); }

    int held(int vc) const { return held_[vc]; }
    bool quiet() const;
    uint64_t cells() const { return cells_; }
    uint64_t cut_cells() const { return cut_cells_; }

private:
    struct WireBeat {
        bool core_reset;
        bool port_up;
        bool valid;
        bool sop;
        bool eop;
        int vc;
        std::array<uint32_t, kBeatWords> data;
    };
    void receive(uint64_t cycle, bool port_up, bool valid, bool sop, bool eop, int vc, const uint32_t* data);
    void pick_credit(bool& credit_valid, int& credit_vc);

    int port_;
    Rng rng_;
    ErrorSink errors_;
    uint64_t now_ = 0;
    std::deque<WireBeat> wire_;
    std::deque<std::pair<bool, int>> credit_wire_;

    bool in_cell_ = false;
    int beat_ = 0;
    int cell_vc_ = 0;
    uint64_t first_cycle_ = 0;
    CellWords words_{};

    std::multimap<uint64_t, int> credit_queue_;  // due cycle, class
    std::deque<int> extra_;
    std::array<int, kNumClasses> held_{};
    bool up_ = false;
    uint64_t low_since_ = 0;
    uint64_t cells_ = 0;
    uint64_t cut_cells_ = 0;
};

}  // namespace mcq
