// Transaction-level model of the switch: framing, checks, credits and counters
#pragma once

#include <array>
#include <cstdint>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "admission_model.h"
#include "cell.h"
#include "links.h"
#include "regmap.h"
#include "scoreboard.h"

namespace mcq {

enum class Verdict { pass, disabled, crc, class_error, no_destination };

struct Counters {
    std::vector<std::array<std::array<uint64_t, 8>, kNumClasses>> per_class;  // [port][class][k]
    std::vector<std::array<uint64_t, 8>> per_port;                            // [port][k]

    explicit Counters(int ports = 0) : per_class(ports), per_port(ports) { clear(); }
    void clear() {
        for (auto& p : per_class)
            for (auto& c : p) c.fill(0);
        for (auto& p : per_port) p.fill(0);
    }
};

class SwitchModel {
public:
    SwitchModel(int ports, const SwitchConfig* config, CellStore* store, Scoreboard* scoreboard, ErrorSink errors);

    // One receive beat at the pins, with the state the switch sees in that cycle
    void on_rx(int port, uint64_t cycle, const LinkBeat& beat, bool core_in_reset, uint64_t up_mask);

    // Credit pins and port_up of one port in one cycle
    void on_credit_pins(int port, uint64_t cycle, bool port_up, bool credit_valid, int credit_vc);

    // Extra downstream credits that the egress must refuse and count
    void expect_tx_credit_error(int port) { ++predicted.per_port[port][reg::kTxCreditErrors]; }
    // A lossless cell sent without a credit while the reserve is full
    void expect_overrun(uint64_t key) { overruns_.insert(key); }

    void register_reset();

    Counters predicted;
    // Cells that passed every check, by input and class (admitted or congestion dropped)
    std::vector<std::array<uint64_t, kNumClasses>> passed;
    // Lossless credits still owed to each sender
    std::vector<std::array<int64_t, kNumClasses>> owed;
    // Cells whose last beat came within kResetEdge cycles before a core reset
    // took effect. The specification does not say whether the switch admits
    // them, so RX_CELLS may or may not count them.
    static constexpr uint64_t kResetEdge = 8;
    std::vector<std::array<uint64_t, kNumClasses>> reset_edge;
    // Cells a flush may have discarded without the pins showing where they
    // were stored, at their input or in the output queue, so FLUSH_DROPS of
    // either port may count them
    std::vector<std::array<uint64_t, kNumClasses>> flush_slack;

    // Audits lossy admission when set
    AdmissionModel* admission = nullptr;

    uint64_t cells_started = 0;
    uint64_t cells_killed = 0;

    Verdict judge(int port, const CellWords& words, int vc, uint64_t up_mask, int& mapped) const;

    // Cells that passed checks 1 to 4 but whose verdict the pins do not
    // show: a cell ended by a framing error, and a multicast cell that lost
    // every copy while it arrived. A lossy one is judged by the admission
    // model's bounds on the counts of its sample cycle.
    struct Unseen {
        uint64_t key = 0;
        int port = 0;
        int cls = 0;
        bool lossy = false;
        bool counts_rx = false;  // RX_CELLS counts it when admitted
        int lost_copies = 0;     // FLUSH_DROPS it adds when admitted
    };
    std::vector<Unseen> unseen;

    // What the unseen cells add to the counters of one input and class. A
    // cell whose verdict the bounds leave open adds to the `maybe` fields.
    struct UnseenTally {
        uint64_t refused = 0;
        uint64_t maybe_refused = 0;
        uint64_t rx_refused = 0;
        uint64_t rx_maybe = 0;
        uint64_t copies = 0;
        uint64_t maybe_copies = 0;
    };
    std::vector<std::array<UnseenTally, kNumClasses>> tally_unseen() const;

    // Outputs that get a copy of a multicast cell: its fanout less the ports that are down
    uint32_t copy_mask(uint32_t fanout, uint64_t up_mask) const;

private:
    enum class Frame { idle, in_cell, hunt };

    struct Framer {
        Frame state = Frame::idle;
        int beat = 0;
        bool active = false;
        uint64_t key = 0;
        int vc = 0;
        bool owes = false;
        Verdict verdict = Verdict::pass;
        int mapped = 0;
        uint64_t first_cycle = 0;
        uint64_t up_mask = 0;  // port_up of every port when rx_sop was taken
        CellWords words{};
    };

    void start_cell(int port, uint64_t cycle, const LinkBeat& beat, uint64_t up_mask);
    void kill_cell(int port, uint64_t cycle);
    AdmitCell admit_cell(const Framer& f, int port, uint64_t cycle) const;
    void drop_one_beat_cell(int port, const LinkBeat& beat, uint64_t up_mask);
    void complete_cell(int port, uint64_t cycle);
    void count_framing(int port) { ++predicted.per_port[port][reg::kFramingErrors]; }

    int ports_;
    const SwitchConfig* config_;
    CellStore* store_;
    Scoreboard* scoreboard_;
    ErrorSink errors_;
    std::vector<Framer> framers_;
    std::vector<bool> was_up_;
    std::unordered_set<uint64_t> overruns_;
    std::vector<std::vector<std::pair<uint64_t, int>>> recent_;  // last beat cycle and class
    std::vector<bool> in_reset_;
};

}  // namespace mcq
