// Dynamic-threshold admission of lossy cells, audited from what is seen at the pins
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

class AdmissionModel {
public:
    // The specification does not say in which cycle after the first beat the
    // decision is taken, nor when a cell joins its queue after its last beat.
    // We allow both anywhere within this many cycles.
    static constexpr uint64_t kWindow = 16;
    static constexpr uint64_t kNever = ~0ull;

    explicit AdmissionModel(int ports);

    // A cell that passed the ingress checks, admitted or not
    // (copies is the number of outputs a multicast cell goes to)
    void on_passed(uint64_t key, int src, int dest, bool mcast, int copies, int cls, bool lossy, uint64_t first_cycle,
                   uint64_t last_cycle, AdmitParams params);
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

    // Checks every lossy cell that never left: the rule must refuse it at
    // some cycle of its window. Checks every admitted cell whose state is
    // known under a hold: the rule must not refuse it. Each cell is audited
    // once, by the first audit after it arrived. Returns the errors.
    std::vector<std::string> audit() const;

    uint64_t audited_drops() const { return audited_drops_; }
    uint64_t audited_admits() const { return audited_admits_; }

    // Occupancy bounds seen by the cell of this key (for tests and the self-test)
    struct Bounds {
        int64_t length_min = 0, length_max = 0;
        int64_t class_min = 0, class_max = 0;
        int64_t lossy_min = 0, lossy_max = 0;
    };
    Bounds bounds(uint64_t key) const;

private:
    struct Record {
        uint64_t key = 0;
        int src = 0;
        int dest = 0;
        bool mcast = false;
        int cls = 0;
        bool lossy = false;
        uint64_t first = 0;
        uint64_t last = 0;
        uint64_t left = kNever;    // first beat of the last copy to leave
        uint64_t gone_by = kNever;  // reset, flush or poison: the cell is gone by then
        int copies_left = 0;
        bool departed = false;  // left, or known to have been admitted
        bool unknown_fate = false;
        AdmitParams params;
    };
    struct Hold {
        int src;
        uint64_t dest_mask;
        int cls;
        uint64_t from;
        uint64_t to;
    };

    bool held(const Record& r, uint64_t at) const;
    uint64_t take_earliest(const Record& r) const;
    uint64_t take_latest(const Record& r) const;
    Bounds bounds_of(const Record& x) const;
    bool same_queue(const Record& a, const Record& b) const;

    std::vector<Record> records_;
    std::unordered_map<uint64_t, size_t> index_;
    std::vector<std::vector<size_t>> by_input_;
    std::vector<Hold> holds_;
    std::vector<int> lost_;
    mutable size_t next_audit_ = 0;
    mutable uint64_t audited_drops_ = 0;
    mutable uint64_t audited_admits_ = 0;
};

}  // namespace mcq
