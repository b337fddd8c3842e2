#include "admission_model.h"

#include <algorithm>
#include <array>
#include <functional>
#include <queue>
#include <sstream>

namespace mcq {

AdmitParams admit_params(const SwitchConfig& config, int cls) {
    int reserves = 0;
    for (int c = 0; c < kNumClasses; ++c)
        if (config.lossless(c)) reserves += config.classes[c].ll_credits;
    const int accounted = reg::kIbCells - reg::kIbSpare;
    AdmitParams params;
    params.pool = reserves > accounted ? 0 : accounted - reserves;
    params.alpha_exp = config.classes[cls].alpha_exp;
    params.beta_exp = config.classes[cls].beta_exp;
    params.reserve = config.lossless(cls) ? config.classes[cls].ll_credits : 0;
    return params;
}

int64_t scale_pool(int64_t free_cells, int exponent) {
    if (free_cells <= 0) return 0;
    return exponent >= 0 ? free_cells << exponent : free_cells >> -exponent;
}

bool admit_rule(int64_t queue_length, int64_t class_stored, int64_t free_cells, int alpha_exp, int beta_exp) {
    return free_cells > 0 && queue_length < scale_pool(free_cells, alpha_exp) &&
           class_stored < scale_pool(free_cells, beta_exp);
}

int admitted_while_held(int cells, int queued, int class_stored, int lossy_stored, const AdmitParams& params) {
    int admitted = 0;
    for (int n = 0; n < cells; ++n) {
        if (!admit_rule(queued, class_stored, params.pool - lossy_stored, params.alpha_exp, params.beta_exp))
            continue;
        ++admitted;
        ++queued;
        ++class_stored;
        ++lossy_stored;
    }
    return admitted;
}

std::vector<bool> admitted_in_order(const std::vector<int>& queues, const AdmitParams& params) {
    std::unordered_map<int, int> length;
    int stored = 0;
    std::vector<bool> admitted;
    for (int q : queues) {
        const bool admit = admit_rule(length[q], stored, params.pool - stored, params.alpha_exp, params.beta_exp);
        admitted.push_back(admit);
        if (!admit) continue;
        ++length[q];
        ++stored;
    }
    return admitted;
}

AdmissionModel::AdmissionModel(int ports)
    : ports_(ports), by_input_(static_cast<size_t>(ports)), lost_(static_cast<size_t>(ports), 0) {}

void AdmissionModel::add(const AdmitCell& cell, Kind kind) {
    Record r;
    r.cell = cell;
    r.kind = kind;
    AdmitParams& params = r.cell.params;
    if (params.pool > 0) params.pool = std::max(0, params.pool - lost_[static_cast<size_t>(cell.src)]);
    r.copies_left = cell.mcast ? __builtin_popcountll(cell.copy_mask) : 1;
    index_[cell.key] = records_.size();
    by_input_[static_cast<size_t>(cell.src)].push_back(records_.size());
    records_.push_back(r);
}

void AdmissionModel::on_passed(const AdmitCell& cell) { add(cell, Kind::passed); }

void AdmissionModel::on_overrun(const AdmitCell& cell) { add(cell, Kind::overrun); }

void AdmissionModel::on_killed(const AdmitCell& cell) { add(cell, Kind::killed); }

void AdmissionModel::on_departure(uint64_t key, uint64_t first_cycle) {
    auto it = index_.find(key);
    if (it == index_.end()) return;
    Record& r = records_[it->second];
    r.departed = true;
    if (--r.copies_left <= 0) r.left = first_cycle;
}

void AdmissionModel::on_core_reset(uint64_t cycle) {
    for (auto& r : records_) {
        if (r.left != kNever || r.gone_by != kNever) continue;
        r.gone_by = cycle;
        r.unknown_fate = true;
    }
}

void AdmissionModel::on_discarded(uint64_t key, uint64_t by_cycle) {
    auto it = index_.find(key);
    if (it == index_.end()) return;
    Record& r = records_[it->second];
    r.gone_by = std::min(r.gone_by, by_cycle);
    r.departed = true;
}

void AdmissionModel::hold(int src, uint64_t dest_mask, int cls, uint64_t from, uint64_t to) {
    holds_.push_back({src, dest_mask, cls, from, to});
}

int AdmissionModel::queue_of(const AdmitCell& cell) const {
    return (cell.mcast ? ports_ : cell.dest) * kNumClasses + cell.cls;
}

// A cell leaves its queue when a matching takes it, which is before its last
// copy leaves an output, and its class and pool counts ADMIT_FREE_DELAY cycles
// after its last read-out, which is before that too. It cannot be taken
// before its last beat, nor while a hold covers it from then on.
AdmissionModel::Leave AdmissionModel::leave_of(const Record& r) const {
    const AdmitCell& c = r.cell;
    Leave l;
    if (r.kind == Kind::unseen) {
        l.queue_latest = l.stored_latest = r.gone_by;
        l.earliest = c.first;
        return l;
    }
    if (r.kind == Kind::killed) {
        const uint64_t end = std::max(c.first + kJoinDelay, c.last + kStreamDelay) + kFreeDelay;
        l.queue_latest = l.stored_latest = std::min(end, r.gone_by);
        l.earliest = c.first;
        return l;
    }
    l.queue_latest = std::min(r.left, r.gone_by);
    l.stored_latest = std::min(r.left == kNever ? kNever : r.left - 1 + kFreeDelay, r.gone_by);

    const uint64_t outputs = c.mcast ? c.copy_mask : 1ull << c.dest;
    uint64_t earliest = c.last + 1;
    for (const auto& h : holds_) {
        if (h.cls != c.cls || (h.src >= 0 && h.src != c.src) || !(h.dest_mask & outputs)) continue;
        if (c.last >= h.from && c.last <= h.to) earliest = std::max(earliest, h.to + 1);
    }
    l.earliest = std::min({earliest, l.queue_latest, l.stored_latest});
    return l;
}

namespace {

struct Occupancy {
    std::vector<int64_t> queue;
    std::array<int64_t, kNumClasses> cls{};
    int64_t lossy = 0;
    explicit Occupancy(size_t queues) : queue(queues, 0) {}
};

using Exit = std::pair<uint64_t, size_t>;
using ExitQueue = std::priority_queue<Exit, std::vector<Exit>, std::greater<Exit>>;

}  // namespace

template <typename Visit>
void AdmissionModel::sweep(int src, Visit visit) const {
    const std::vector<size_t>& list = by_input_[static_cast<size_t>(src)];
    const size_t queues = static_cast<size_t>(ports_ + 1) * kNumClasses;
    Occupancy upper(queues), lower(queues);
    ExitQueue upper_queue_exits, upper_stored_exits, lower_exits;

    auto stored = [](Occupancy& o, const AdmitCell& c, int64_t step) {
        o.cls[static_cast<size_t>(c.cls)] += step;
        if (c.lossy) o.lossy += step;
    };

    size_t joined = 0;
    for (size_t k = 0; k < list.size(); ++k) {
        const Record& x = records_[list[k]];
        const uint64_t sample = x.cell.first + kSampleDelay;

        // Earlier cells of the input join from their join cycle
        for (; joined < k; ++joined) {
            const Record& y = records_[list[joined]];
            if (y.cell.first + kJoinDelay > sample) break;
            const Leave l = leave_of(y);
            const bool maybe = y.kind == Kind::killed || y.kind == Kind::unseen || y.departed || y.unknown_fate;
            const bool surely = y.kind == Kind::passed && y.departed && !y.unknown_fate;
            const size_t q = static_cast<size_t>(queue_of(y.cell));
            if (maybe && l.queue_latest > sample) {
                ++upper.queue[q];
                upper_queue_exits.push({l.queue_latest, list[joined]});
            }
            if (maybe && l.stored_latest > sample) {
                stored(upper, y.cell, 1);
                upper_stored_exits.push({l.stored_latest, list[joined]});
            }
            if (surely && l.earliest > sample) {
                ++lower.queue[q];
                stored(lower, y.cell, 1);
                lower_exits.push({l.earliest, list[joined]});
            }
        }

        // Cells that can have left by the sample cycle
        for (; !upper_queue_exits.empty() && upper_queue_exits.top().first <= sample; upper_queue_exits.pop())
            --upper.queue[static_cast<size_t>(queue_of(records_[upper_queue_exits.top().second].cell))];
        for (; !upper_stored_exits.empty() && upper_stored_exits.top().first <= sample; upper_stored_exits.pop())
            stored(upper, records_[upper_stored_exits.top().second].cell, -1);
        for (; !lower_exits.empty() && lower_exits.top().first <= sample; lower_exits.pop()) {
            const AdmitCell& y = records_[lower_exits.top().second].cell;
            --lower.queue[static_cast<size_t>(queue_of(y))];
            stored(lower, y, -1);
        }

        const size_t q = static_cast<size_t>(queue_of(x.cell));
        const size_t c = static_cast<size_t>(x.cell.cls);
        Bounds b;
        b.length_min = lower.queue[q];
        b.length_max = upper.queue[q];
        b.class_min = lower.cls[c];
        b.class_max = upper.cls[c];
        b.lossy_min = lower.lossy;
        b.lossy_max = upper.lossy;
        visit(list[k], x, b);
    }
}

AdmissionModel::Bounds AdmissionModel::bounds(uint64_t key) const {
    auto it = index_.find(key);
    if (it == index_.end()) return Bounds{};
    Bounds found;
    sweep(records_[it->second].cell.src, [&](size_t index, const Record&, const Bounds& b) {
        if (index == it->second) found = b;
    });
    return found;
}

std::unordered_map<uint64_t, Fate> AdmissionModel::fates(const std::vector<uint64_t>& keys) const {
    std::unordered_map<uint64_t, Fate> result;
    std::vector<bool> inputs(static_cast<size_t>(ports_), false);
    for (uint64_t key : keys) {
        auto it = index_.find(key);
        if (it != index_.end()) inputs[static_cast<size_t>(records_[it->second].cell.src)] = true;
    }
    std::unordered_map<uint64_t, bool> wanted;
    for (uint64_t key : keys) wanted[key] = true;
    for (int src = 0; src < ports_; ++src) {
        if (!inputs[static_cast<size_t>(src)]) continue;
        sweep(src, [&](size_t, const Record& x, const Bounds& b) {
            if (!wanted.count(x.cell.key)) return;
            const AdmitParams& p = x.cell.params;
            Fate fate = Fate::either;
            if (!x.unknown_fate && !admit_rule(b.length_min, b.class_min, p.pool - b.lossy_min, p.alpha_exp, p.beta_exp))
                fate = Fate::refused;
            else if (!x.unknown_fate &&
                     admit_rule(b.length_max, b.class_max, p.pool - b.lossy_max, p.alpha_exp, p.beta_exp))
                fate = Fate::admitted;
            result[x.cell.key] = fate;
        });
    }
    return result;
}

std::vector<std::string> AdmissionModel::audit() const {
    std::vector<std::string> errors;
    for (int src = 0; src < ports_; ++src) {
        sweep(src, [&](size_t index, const Record& x, const Bounds& b) {
            if (index < next_audit_ || x.unknown_fate || x.kind == Kind::killed || x.kind == Kind::unseen) return;
            const AdmitCell& c = x.cell;
            const AdmitParams& p = c.params;
            std::ostringstream what;
            what << "input " << c.src << " seq " << (c.key & 0xffffffffu) << " class " << c.cls << " ";
            if (c.mcast)
                what << "multicast queue";
            else
                what << "output " << c.dest;
            what << ", first beat at cycle " << c.first << ", counts of cycle " << c.first + kSampleDelay
                 << ", verdict in cycle " << c.first + kVerdictDelay;

            // A lost lossless cell is the scoreboard's to judge, because a
            // flush may discard it without the pins showing it. Only an
            // overrun that the test sends is a refusal we can audit.
            if (!c.lossy) {
                std::ostringstream msg;
                if (x.departed && x.kind == Kind::passed) {
                    ++audited_lossless_;
                    if (b.class_min >= p.reserve)
                        msg << "lossless cell admitted above its reserve: " << what.str() << ", class at least "
                            << b.class_min << ", LL_CREDITS " << p.reserve << ", expected refused";
                } else if (!x.departed && x.kind == Kind::overrun) {
                    ++audited_lossless_;
                    if (b.class_max < p.reserve)
                        msg << "overrun expected by the test, but the reserve has room: " << what.str()
                            << ", class at most " << b.class_max << ", LL_CREDITS " << p.reserve
                            << ", expected admitted";
                }
                if (!msg.str().empty()) errors.push_back(msg.str());
                return;
            }
            if (x.kind != Kind::passed) return;

            if (!x.departed) {
                // Dropped: the most refusing counts must refuse it
                ++audited_drops_;
                if (admit_rule(b.length_max, b.class_max, p.pool - b.lossy_max, p.alpha_exp, p.beta_exp)) {
                    std::ostringstream msg;
                    msg << "lossy cell dropped below its threshold: " << what.str() << ", queue at most "
                        << b.length_max << ", class at most " << b.class_max << ", F at least " << p.pool - b.lossy_max
                        << " of P " << p.pool << ", ALPHA_EXP " << p.alpha_exp << ", BETA_EXP " << p.beta_exp
                        << ", expected admitted";
                    errors.push_back(msg.str());
                }
                return;
            }

            // Admitted: the least refusing counts must admit it
            ++audited_admits_;
            if (!admit_rule(b.length_min, b.class_min, p.pool - b.lossy_min, p.alpha_exp, p.beta_exp)) {
                std::ostringstream msg;
                msg << "lossy cell admitted above its threshold: " << what.str() << ", queue at least "
                    << b.length_min << ", class at least " << b.class_min << ", F at most " << p.pool - b.lossy_min
                    << " of P " << p.pool << ", ALPHA_EXP " << p.alpha_exp << ", BETA_EXP " << p.beta_exp
                    << ", expected refused";
                errors.push_back(msg.str());
            }
        });
    }
    next_audit_ = records_.size();
    return errors;
}

}  // namespace mcq
