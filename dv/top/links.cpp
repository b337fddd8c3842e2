#include "links.h"

#include <sstream>

namespace mcq {

Upstream::Upstream(int port, CellStore* store, uint64_t seed, ErrorSink errors)
    : port_(port), store_(store), rng_(seed), errors_(std::move(errors)) {}

void Upstream::enqueue(uint64_t key) {
    const Cell& cell = store_->at(key);
    queues_[cell.vc].push_back({key, 0});
}

void Upstream::enqueue_orphans(int beats) { orphan_queue_.push_back({0, beats}); }

bool Upstream::idle() const { return backlog() == 0 && next_beat_ >= beats_.size(); }

size_t Upstream::backlog() const {
    size_t n = orphan_queue_.size();
    for (const auto& q : queues_) n += q.size();
    return n;
}

void Upstream::load_beats(const Unit& unit) {
    beats_.clear();
    next_beat_ = 0;
    last_was_cut_ = false;

    if (unit.orphans > 0) {
        for (int i = 0; i < unit.orphans; ++i) {
            LinkBeat beat;
            beat.valid = true;
            beat.eop = rng_.chance(0.5);
            beat.vc = rng_.range(0, 7);
            for (auto& word : beat.data) word = static_cast<uint32_t>(rng_.next());
            beats_.push_back(beat);
        }
        return;
    }

    const Cell& cell = store_->at(unit.key);
    int last = kBeats - 1;
    if (cell.fault == Fault::sop_inside || cell.fault == Fault::eop_early) last = cell.cut_beat;
    for (int b = 0; b <= last; ++b) {
        LinkBeat beat;
        beat.valid = true;
        beat.sop = b == 0;
        beat.eop = b == last && cell.fault != Fault::sop_inside && cell.fault != Fault::eop_missing;
        // rx_vc only counts with SOP, so the other beats carry noise
        beat.vc = b == 0 ? cell.vc : rng_.range(0, 7);
        for (int w = 0; w < kBeatWords; ++w) beat.data[w] = cell.words[b * kBeatWords + w];
        beats_.push_back(beat);
    }
    last_was_cut_ = cell.fault == Fault::sop_inside;
}

bool Upstream::pick_unit() {
    if (!seen_up_ && !send_while_down) return false;

    // Orphan beats never follow a cut cell, or they would be framed as its missing beats
    if (!orphan_queue_.empty() && !last_was_cut_) {
        load_beats(orphan_queue_.front());
        orphan_queue_.pop_front();
        return true;
    }

    for (int i = 0; i < kNumClasses; ++i) {
        const int vc = (rr_ + i) % kNumClasses;
        if (queues_[vc].empty()) continue;
        if (lossless[vc]) {
            if (credits_[vc] > 0) {
                --credits_[vc];
            } else if (force_vc_ == vc) {
                // An overrun spends a credit the sender does not have, so the credit the
                // switch returns for the dropped cell only brings the count back to zero
                --credits_[vc];
                force_vc_ = -1;
            } else {
                continue;
            }
            ++charged_[vc];
        }
        load_beats(queues_[vc].front());
        queues_[vc].pop_front();
        rr_ = (vc + 1) % kNumClasses;
        return true;
    }
    return false;
}

LinkBeat Upstream::drive() {
    LinkBeat out;
    if (next_beat_ < beats_.size()) {
        if (!rng_.chance(gap_inside)) out = beats_[next_beat_++];
    } else if (!paused && !rng_.chance(gap_between) && pick_unit()) {
        out = beats_[next_beat_++];
    }

    if (link_delay == 0) return out;
    wire_.push_back(out);
    if (static_cast<int>(wire_.size()) <= link_delay) return LinkBeat{};
    LinkBeat delayed = wire_.front();
    wire_.pop_front();
    return delayed;
}

void Upstream::observe(bool port_up, bool credit_valid, int credit_vc) {
    std::array<int, 3> seen{port_up ? 1 : 0, credit_valid ? 1 : 0, credit_vc};
    if (link_delay > 0) {
        feedback_.push_back(seen);
        if (static_cast<int>(feedback_.size()) <= link_delay) return;
        seen = feedback_.front();
        feedback_.pop_front();
    }

    // Credit state lives only while the port is up
    if (!seen[0]) {
        seen_up_ = false;
        credits_.fill(0);
        charged_.fill(0);
        received_.fill(0);
        return;
    }
    seen_up_ = true;

    if (!seen[1]) return;
    const int vc = seen[2];
    ++credits_received_;
    if (!lossless[vc]) {
        std::ostringstream msg;
        msg << "port " << port_ << ": credit returned on lossy class " << vc;
        errors_(msg.str());
        return;
    }
    ++credits_[vc];
    ++received_[vc];
    if (received_[vc] > reserve[vc] + charged_[vc]) {
        std::ostringstream msg;
        msg << "port " << port_ << ": class " << vc << " credits exceed the reserve (" << received_[vc]
            << " received, " << reserve[vc] << " advertised, " << charged_[vc] << " charged)";
        errors_(msg.str());
    }
}

Downstream::Downstream(int port, uint64_t seed, ErrorSink errors)
    : port_(port), rng_(seed), errors_(std::move(errors)) {}

void Downstream::observe(uint64_t cycle, bool port_up, bool valid, bool sop, bool eop, int vc, const uint32_t* data) {
    if (link_delay == 0) {
        receive(cycle, port_up, valid, sop, eop, vc, data);
        return;
    }
    WireBeat beat{core_reset, port_up, valid, sop, eop, vc, {}};
    for (int w = 0; w < kBeatWords; ++w) beat.data[w] = data[w];
    wire_.push_back(beat);
    if (static_cast<int>(wire_.size()) <= link_delay) {
        now_ = cycle;
        return;
    }
    const WireBeat late = wire_.front();
    wire_.pop_front();
    // The receiver learns of the reset with the beats it cut short
    const bool now_in_reset = core_reset;
    core_reset = late.core_reset;
    receive(cycle, late.port_up, late.valid, late.sop, late.eop, late.vc, late.data.data());
    core_reset = now_in_reset;
}

void Downstream::receive(uint64_t cycle, bool port_up, bool valid, bool sop, bool eop, int vc, const uint32_t* data) {
    now_ = cycle;
    std::ostringstream msg;
    msg << "output " << port_ << " cycle " << cycle << ": ";

    if (!port_up) {
        if (up_) low_since_ = cycle;
        // A cell whose first beat left before the fall completes its four
        // beats, and the receiver discards it with everything else it holds
        if (in_cell_ && valid && !sop) {
            const bool last = beat_ == kBeats - 1;
            if (eop != last) errors_(msg.str() + (last ? "no EOP on beat 3" : "EOP before beat 3"));
            if (last) {
                ++cut_cells_;
                in_cell_ = false;
            } else {
                ++beat_;
            }
        } else {
            if (valid) errors_(msg.str() + "cell started while port_up is low (low since cycle " +
                               std::to_string(low_since_) + ")");
            if (in_cell_) {
                if (!core_reset) errors_(msg.str() + "cell cut short after port_up fell");
                ++cut_cells_;
            }
            in_cell_ = false;
        }
        up_ = false;
        held_.fill(0);
        credit_queue_.clear();
        extra_.clear();
        return;
    }
    up_ = true;

    if (in_cell_) {
        if (!valid) {
            errors_(msg.str() + "idle cycle inside a cell");
            in_cell_ = false;
            return;
        }
        if (sop) errors_(msg.str() + "SOP inside a cell");
        if (vc != cell_vc_) errors_(msg.str() + "tx_vc changed inside a cell");
    } else {
        if (!valid) return;
        if (!sop) {
            errors_(msg.str() + "beat outside a cell");
            return;
        }
        in_cell_ = true;
        beat_ = 0;
        cell_vc_ = vc;
        first_cycle_ = cycle;
    }

    for (int w = 0; w < kBeatWords; ++w) words_[beat_ * kBeatWords + w] = data[w];
    const bool last = beat_ == kBeats - 1;
    if (eop != last) errors_(msg.str() + (last ? "no EOP on beat 3" : "EOP before beat 3"));
    if (!last) {
        ++beat_;
        return;
    }

    in_cell_ = false;
    ++cells_;
    if (++held_[cell_vc_] > tx_credits[cell_vc_]) {
        std::ostringstream err;
        err << "output " << port_ << " cycle " << cycle << ": class " << cell_vc_ << " cell sent without credit ("
            << held_[cell_vc_] << " held, " << tx_credits[cell_vc_] << " credits)";
        errors_(err.str());
    }
    credit_queue_.emplace(cycle + static_cast<uint64_t>(rng_.range(credit_delay_min, credit_delay_max)), cell_vc_);
    if (on_cell) on_cell({port_, cell_vc_, words_, first_cycle_});
}

void Downstream::drive(bool& credit_valid, int& credit_vc) {
    credit_valid = false;
    credit_vc = 0;
    if (link_delay > 0) {
        // Credits already on the wire arrive whatever the receiver has seen since
        bool valid = false;
        int vc = 0;
        if (up_) pick_credit(valid, vc);
        credit_wire_.emplace_back(valid, vc);
        if (static_cast<int>(credit_wire_.size()) <= link_delay) return;
        credit_valid = credit_wire_.front().first;
        credit_vc = credit_wire_.front().second;
        credit_wire_.pop_front();
        return;
    }
    if (!up_) return;
    pick_credit(credit_valid, credit_vc);
}

void Downstream::pick_credit(bool& credit_valid, int& credit_vc) {
    if (!extra_.empty()) {
        credit_valid = true;
        credit_vc = extra_.front();
        extra_.pop_front();
        return;
    }
    if (withhold || credit_queue_.empty()) return;
    auto it = credit_queue_.begin();
    if (it->first > now_) return;
    credit_valid = true;
    credit_vc = it->second;
    --held_[it->second];
    credit_queue_.erase(it);
}

bool Downstream::quiet() const {
    for (const auto& beat : wire_)
        if (beat.valid) return false;
    for (const auto& credit : credit_wire_)
        if (credit.first) return false;
    return !in_cell_ && credit_queue_.empty() && extra_.empty();
}

}  // namespace mcq
