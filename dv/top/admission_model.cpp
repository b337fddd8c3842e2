#include "admission_model.h"

#include <algorithm>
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
    : by_input_(static_cast<size_t>(ports)), lost_(static_cast<size_t>(ports), 0) {}

void AdmissionModel::on_passed(uint64_t key, int src, int dest, bool mcast, int copies, int cls, bool lossy,
                               uint64_t first_cycle, uint64_t last_cycle, AdmitParams params) {
    if (params.pool > 0) params.pool = std::max(0, params.pool - lost_[static_cast<size_t>(src)]);
    Record r;
    r.key = key;
    r.src = src;
    r.dest = dest;
    r.mcast = mcast;
    r.cls = cls;
    r.lossy = lossy;
    r.first = first_cycle;
    r.last = last_cycle;
    r.copies_left = mcast ? copies : 1;
    r.params = params;
    index_[key] = records_.size();
    by_input_[static_cast<size_t>(src)].push_back(records_.size());
    records_.push_back(r);
}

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

bool AdmissionModel::held(const Record& r, uint64_t at) const {
    if (r.mcast) return false;
    for (const auto& h : holds_) {
        if (h.cls != r.cls || (h.src >= 0 && h.src != r.src) || !((h.dest_mask >> r.dest) & 1)) continue;
        if (at >= h.from && at <= h.to) return true;
    }
    return false;
}

// A cell joins its queue no earlier than its last beat. Under a hold it
// cannot be taken before the hold ends.
uint64_t AdmissionModel::take_earliest(const Record& r) const {
    uint64_t earliest = r.last;
    for (const auto& h : holds_) {
        if (r.mcast || h.cls != r.cls || (h.src >= 0 && h.src != r.src) || !((h.dest_mask >> r.dest) & 1)) continue;
        if (r.last >= h.from && r.last <= h.to) earliest = std::max(earliest, h.to);
    }
    return earliest;
}

// A cell is read out before its first beat leaves an output
uint64_t AdmissionModel::take_latest(const Record& r) const { return std::min(r.left, r.gone_by); }

bool AdmissionModel::same_queue(const Record& a, const Record& b) const {
    if (a.cls != b.cls || a.mcast != b.mcast) return false;
    return a.mcast || a.dest == b.dest;
}

AdmissionModel::Bounds AdmissionModel::bounds_of(const Record& x) const {
    Bounds b;
    const uint64_t start = x.first;
    const uint64_t end = x.first + kWindow;
    for (size_t index : by_input_[static_cast<size_t>(x.src)]) {
        const Record& y = records_[index];
        if (y.key == x.key) break;
        if (!y.lossy) continue;

        // Possibly admitted: it left, was discarded, or its fate is unknown
        const bool maybe = y.departed || y.unknown_fate;
        const bool surely = y.departed && !y.unknown_fate;
        const uint64_t latest = take_latest(y);
        const uint64_t earliest = take_earliest(y);

        if (maybe && latest >= start) {
            ++b.lossy_max;
            if (y.cls == x.cls) ++b.class_max;
            if (same_queue(x, y) && y.last <= end) ++b.length_max;
        }
        if (surely && y.first + kWindow < start && earliest > end) {
            ++b.lossy_min;
            if (y.cls == x.cls) ++b.class_min;
            if (same_queue(x, y) && y.last + kWindow < start) ++b.length_min;
        }
    }
    return b;
}

AdmissionModel::Bounds AdmissionModel::bounds(uint64_t key) const {
    auto it = index_.find(key);
    return it == index_.end() ? Bounds{} : bounds_of(records_[it->second]);
}

std::vector<std::string> AdmissionModel::audit() const {
    std::vector<std::string> errors;
    for (; next_audit_ < records_.size(); ++next_audit_) {
        const Record& x = records_[next_audit_];
        if (!x.lossy || x.mcast || x.unknown_fate) continue;
        const Bounds b = bounds_of(x);
        const AdmitParams& p = x.params;
        std::ostringstream what;
        what << "input " << x.src << " output " << x.dest << " class " << x.cls << " seq " << (x.key & 0xffffffffu)
             << " (first beat at cycle " << x.first << ")";

        if (!x.departed) {
            // Dropped: the most refusing state the window allows must refuse it
            ++audited_drops_;
            if (admit_rule(b.length_max, b.class_max, p.pool - b.lossy_max, p.alpha_exp, p.beta_exp)) {
                std::ostringstream msg;
                msg << "lossy cell dropped below its threshold: " << what.str() << ", queue at most " << b.length_max
                    << ", class at most " << b.class_max << ", F at least " << p.pool - b.lossy_max << ", ALPHA_EXP "
                    << p.alpha_exp << ", BETA_EXP " << p.beta_exp;
                errors.push_back(msg.str());
            }
            continue;
        }

        // Admitted: the least refusing state the window allows must admit it
        ++audited_admits_;
        if (!admit_rule(b.length_min, b.class_min, p.pool - b.lossy_min, p.alpha_exp, p.beta_exp)) {
            std::ostringstream msg;
            msg << "lossy cell admitted above its threshold: " << what.str() << ", queue at least " << b.length_min
                << ", class at least " << b.class_min << ", F at most " << p.pool - b.lossy_min << ", ALPHA_EXP "
                << p.alpha_exp << ", BETA_EXP " << p.beta_exp;
            errors.push_back(msg.str());
        }
    }
    return errors;
}

}  // namespace mcq
