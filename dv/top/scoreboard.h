// Per-flow order, integrity and loss checks on the transmitted cells
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "cell.h"
#include "links.h"

namespace mcq {

struct Expected {
    uint64_t key = 0;
    int src = 0;
    int dest = 0;
    int cls = 0;
    bool lossy = false;
    bool mcast = false;
    bool loose = false;  // may be lost without a count (core reset)
    int flushed = 0;     // fanout ports that were down, which get no copy
    CellWords words{};
    uint64_t gen_cycle = 0;
    uint64_t arrival = 0;
};

class Scoreboard {
public:
    Scoreboard(int ports, ErrorSink errors);

    void expect(const Expected& cell);
    void note_drop(uint64_t key, const char* reason);
    void deliver(const ReceivedCell& cell);

    // Every cell still pending may now vanish without a count
    void loosen_pending();

    // Marks the pending cells that match as loose
    void loosen_pending_if(const std::function<bool(const Expected&)>& match);

    // Removes the pending cells that match, as dropped for a counted reason
    std::vector<Expected> drop_pending_if(const std::function<bool(const Expected&)>& match, const char* reason);

    // End of test, after the drain
    void finish();

    // Counts follow the switch counters, which a register reset clears
    void reset_counts();

    size_t pending() const { return index_.size(); }
    std::string pending_summary(size_t max_flows = 8) const;
    uint64_t pending_strict() const;

    std::function<void(const Expected&)> on_expect;
    std::function<void(const Expected&, uint64_t first_cycle)> on_delivered;
    std::function<void(const Expected&)> on_loose_lost;

    // Lossy cells that never left, by input and class
    std::vector<std::array<uint64_t, kNumClasses>> missing;
    // Copies of admitted multicast cells for fanout ports that were down, by input and class
    std::vector<std::array<uint64_t, kNumClasses>> flushed;
    // Cells received, by output and class
    std::vector<std::array<uint64_t, kNumClasses>> delivered;
    uint64_t total_delivered = 0;
    uint64_t loose_lost = 0;
    uint64_t loose_delivered = 0;
    uint64_t mcast_expected = 0;
    uint64_t mcast_delivered = 0;
    uint64_t mcast_cells = 0;

private:
    uint64_t flow_key(int src, int dest, int cls) const {
        return (static_cast<uint64_t>(src) * ports_ + dest) * kNumClasses + cls;
    }
    static uint64_t index_key(uint64_t key, int out) { return (key << 6) | static_cast<uint64_t>(out); }
    void retire_missing(Expected& cell);

    // Copies of one multicast cell, which is dropped whole or delivered whole
    struct McastCopies {
        int expected = 0;
        int delivered = 0;
        int missing = 0;
        int flushed = 0;
    };
    void mcast_settle(uint64_t key);

    int ports_;
    ErrorSink errors_;
    std::unordered_map<uint64_t, std::deque<Expected>> flows_;
    std::unordered_map<uint64_t, uint64_t> index_;  // cell and output to flow
    std::unordered_map<uint64_t, const char*> dropped_;
    std::unordered_map<uint64_t, McastCopies> mcast_;
};

}  // namespace mcq
