// Dynamic-threshold admission and the lossless reserve, audited from what is seen at the pins
#pragma once

#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

#include "regmap.h"

namespace mcq {

// Admission parameters of one input and class, taken when a cell passes the checks
struct AdmitParams {
    int pool = 0;  // P: IB_CELLS - IB_SPARE less the lossless reserves, or zero when overcommitted
    int alpha_exp = 0;
    int beta_exp = 1;
    int reserve = 0;  // LL_CREDITS of a lossless class
};

AdmitParams admit_params(const SwitchConfig& config, int cls);

// F scaled by 2 to a signed exponent, fraction dropped
int64_t scale_pool(int64_t free_cells, int exponent);

// The rule of the specification for one lossy cell
bool admit_rule(int64_t queue_length, int64_t class_stored, int64_t free_cells, int alpha_exp, int beta_exp);

// Sequential replay for a queue that no matching can take from: how many of
// `cells` back-to-back lossy cells of one class and queue are admitted when
// `queued`, `class_stored` and `lossy_stored` cells are already there.
int admitted_while_held(int cells, int queued, int class_stored, int lossy_stored, const AdmitParams& params);

// The same for cells of one class spread over several queues, starting empty:
// whether each cell, given by its queue number, is admitted
std::vector<bool> admitted_in_order(const std::vector<int>& queues, const AdmitParams& params);

// Hand-worked cases and deliberately wrong outcomes; returns the failed checks
std::vector<std::string> admission_selftest();

// One cell that passed checks 1 to 4, as the pins show it
struct AdmitCell {
    uint64_t key = 0;
    int src = 0;
    int dest = 0;  // unicast output
    bool mcast = false;
    uint64_t copy_mask = 0;  // outputs that get a copy of a multicast cell
    int cls = 0;
    bool lossy = false;
    uint64_t first = 0;  // pin cycle of the first beat
    uint64_t last = 0;   // pin cycle of the last beat, or of the beat that ended it
    AdmitParams params;
};

// The verdict of a cell that the pins do not show, as the counts bound it
enum class Fate { admitted, refused, either };

class AdmissionModel {
public:
    // Decision timing of doc/interface.rst (Admission), in cycles after the
    // cycle in which a cell's first beat is on the pins
    static constexpr uint64_t kSampleDelay = 3;
    static constexpr uint64_t kVerdictDelay = 5;
    static constexpr uint64_t kJoinDelay = 6;
    // ADMIT_FREE_DELAY: from the read-out of a cell's last beat to its leaving the class and pool counts
    static constexpr uint64_t kFreeDelay = 3;
    // Beats reach the internal cell stream this long after the pins
    static constexpr uint64_t kStreamDelay = 2;
    static constexpr uint64_t kNever = ~0ull;

    explicit AdmissionModel(int ports);

    // A cell that passed checks 1 to 4 and completed, admitted or not
    void on_passed(const AdmitCell& cell);
    // A lossless cell that the test expects the reserve to refuse (a sender overrun)
    void on_overrun(const AdmitCell& cell);
    // A cell that passed checks 1 to 4 and was ended by a framing error on a later beat
    void on_killed(const AdmitCell& cell);
    // A multicast cell that passed checks 1 to 4 and lost every copy while it
    // arrived. It may be stored until it reaches the head of its queue.
    void on_unseen(const AdmitCell& cell) { add(cell, Kind::unseen); }
    // Free-list addresses an input has lost to uncorrectable errors leave its pool
    void set_lost_addresses(int src, int count) { lost_[static_cast<size_t>(src)] = count; }
    // First beat of a copy at an output
    void on_departure(uint64_t key, uint64_t first_cycle);
    // A core or register reset empties every queue, and cells without a fate are not audited
    void on_core_reset(uint64_t cycle);
    // Cells of these keys left the input without reaching an output (flush, poison)
    void on_discarded(uint64_t key, uint64_t by_cycle);

    // No matching takes a cell of class `cls` at input `src` (-1 for every
    // input) for an output in `dest_mask` during [from, to]
    void hold(int src, uint64_t dest_mask, int cls, uint64_t from, uint64_t to);

    // Checks every cell that arrived since the last audit against the counts
    // it can have seen in its sample cycle. A dropped lossy cell must be
    // refused by the most refusing counts, an admitted one admitted by the
    // least refusing counts. An admitted lossless cell is checked in the same
    // way against its reserve, and so is an overrun that a test sends.
    // Returns the errors.
    std::vector<std::string> audit() const;

    uint64_t audited_drops() const { return audited_drops_; }
    uint64_t audited_admits() const { return audited_admits_; }
    uint64_t audited_lossless() const { return audited_lossless_; }

    // Occupancy bounds seen by the cell of this key (for tests and the self-test)
    struct Bounds {
        int64_t length_min = 0, length_max = 0;
        int64_t class_min = 0, class_max = 0;
        int64_t lossy_min = 0, lossy_max = 0;
    };
    Bounds bounds(uint64_t key) const;

    // Verdicts of lossy cells whose fate the pins do not show (killed or
    // unseen): refused when even the least refusing counts refuse, admitted
    // when even the most refusing counts admit, and either otherwise
    std::unordered_map<uint64_t, Fate> fates(const std::vector<uint64_t>& keys) const;

private:
    enum class Kind { passed, overrun, killed, unseen };

    struct Record {
        AdmitCell cell;
        Kind kind = Kind::passed;
        uint64_t left = kNever;     // first beat of the last copy to leave
        uint64_t gone_by = kNever;  // reset, flush or poison: the cell is gone by then
        int copies_left = 0;
        bool departed = false;  // left, or known to have been admitted
        bool unknown_fate = false;
    };
    struct Hold {
        int src;
        uint64_t dest_mask;
        int cls;
        uint64_t from;
        uint64_t to;
    };
    // When an earlier cell can have left the counts
    struct Leave {
        uint64_t queue_latest = kNever;
        uint64_t stored_latest = kNever;
        uint64_t earliest = kNever;  // neither count before this cycle
    };

    void add(const AdmitCell& cell, Kind kind);
    Leave leave_of(const Record& r) const;
    int queue_of(const AdmitCell& cell) const;
    // Runs the counts of one input over its cells in arrival order and calls
    // `visit` with each cell and its bounds
    template <typename Visit>
    void sweep(int src, Visit visit) const;

    int ports_;
    std::vector<Record> records_;
    std::unordered_map<uint64_t, size_t> index_;
    std::vector<std::vector<size_t>> by_input_;
    std::vector<Hold> holds_;
    std::vector<int> lost_;
    mutable size_t next_audit_ = 0;
    mutable uint64_t audited_drops_ = 0;
    mutable uint64_t audited_admits_ = 0;
    mutable uint64_t audited_lossless_ = 0;
};

}  // namespace mcq
