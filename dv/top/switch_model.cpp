#include "switch_model.h"

#include <algorithm>
#include <sstream>

namespace mcq {

SwitchModel::SwitchModel(int ports, const SwitchConfig* config, CellStore* store, Scoreboard* scoreboard,
                         ErrorSink errors)
    : predicted(ports),
      passed(ports),
      owed(ports),
      ports_(ports),
      config_(config),
      store_(store),
      scoreboard_(scoreboard),
      errors_(std::move(errors)),
      framers_(ports),
      was_up_(ports, false),
      recent_(ports),
      in_reset_(ports, false) {
    reset_edge.resize(ports);
    flush_slack.resize(ports);
    for (auto& row : flush_slack) row.fill(0);
    for (auto& row : passed) row.fill(0);
    for (auto& row : owed) row.fill(0);
    for (auto& row : reset_edge) row.fill(0);
    for (auto& row : flush_slack) row.fill(0);
}

Verdict SwitchModel::judge(int port, const CellWords& words, int vc, uint64_t up_mask, int& mapped) const {
    const HeaderView header = parse_header(words);
    mapped = config_->ports[port].class_map[header.header_class];
    if (!((up_mask >> port) & 1)) return Verdict::disabled;
    if (header_crc(words) != header.crc) return Verdict::crc;
    if (!config_->active(mapped) || (config_->lossless(mapped) && mapped != vc)) return Verdict::class_error;
    if (header.mcast) {
        if (copy_mask(header.fanout, up_mask) == 0) return Verdict::no_destination;
    } else if (header.dest >= ports_ || !((up_mask >> header.dest) & 1)) {
        return Verdict::no_destination;
    }
    return Verdict::pass;
}

// Fanout bits at or above NUM_PORTS name no port that is up, so they are removed too
uint32_t SwitchModel::copy_mask(uint32_t fanout, uint64_t up_mask) const {
    const uint64_t all_ports = ports_ >= 64 ? ~0ull : (1ull << ports_) - 1;
    return static_cast<uint32_t>(fanout & up_mask & all_ports);
}

void SwitchModel::start_cell(int port, uint64_t cycle, const LinkBeat& beat, uint64_t up_mask) {
    Framer& f = framers_[port];
    f.active = true;
    f.state = Frame::in_cell;
    f.beat = 1;
    f.vc = beat.vc;
    f.first_cycle = cycle;
    f.up_mask = up_mask;
    for (int w = 0; w < kBeatWords; ++w) f.words[w] = beat.data[w];
    const HeaderView header = parse_header(f.words);
    f.key = cell_key(header.src, header.seq);
    ++cells_started;

    const bool up = (up_mask >> port) & 1;
    f.owes = up && config_->lossless(beat.vc);
    if (f.owes) ++owed[port][beat.vc];

    f.verdict = judge(port, f.words, beat.vc, up_mask, f.mapped);
    switch (f.verdict) {
        case Verdict::disabled: ++predicted.per_port[port][reg::kDisabledDrops]; break;
        case Verdict::crc: ++predicted.per_port[port][reg::kCrcErrors]; break;
        case Verdict::class_error: ++predicted.per_port[port][reg::kClassErrors]; break;
        case Verdict::no_destination: ++predicted.per_class[port][f.mapped][reg::kNodestDrops]; break;
        case Verdict::pass: break;
    }
}

AdmitCell SwitchModel::admit_cell(const Framer& f, int port, uint64_t cycle) const {
    const HeaderView header = parse_header(f.words);
    AdmitCell cell;
    cell.key = f.key;
    cell.src = port;
    cell.dest = header.dest;
    cell.mcast = header.mcast;
    cell.copy_mask = header.mcast ? copy_mask(header.fanout, f.up_mask) : 0;
    cell.cls = f.mapped;
    cell.lossy = !config_->lossless(f.mapped);
    cell.first = f.first_cycle;
    cell.last = cycle;
    cell.params = admit_params(*config_, f.mapped);
    return cell;
}

// A cell that passed checks 1 to 4 gets its verdict however soon a framing
// error ends it, so a refusal or an overrun is counted as for a whole cell
void SwitchModel::kill_cell(int port, uint64_t cycle) {
    Framer& f = framers_[port];
    if (!f.active) return;
    f.active = false;
    ++cells_killed;
    if (f.verdict == Verdict::pass) {
        if (overruns_.erase(f.key)) {
            ++predicted.per_port[port][reg::kProtocolErrors];
            if (admission) admission->on_overrun(admit_cell(f, port, cycle));
        } else {
            if (admission) admission->on_killed(admit_cell(f, port, cycle));
            if (!config_->lossless(f.mapped)) unseen.push_back({f.key, port, f.mapped, true, false, 0});
        }
    }
    scoreboard_->note_drop(f.key, "framing error");
    store_->erase(f.key);
}

void SwitchModel::complete_cell(int port, uint64_t cycle) {
    Framer& f = framers_[port];
    f.active = false;
    const char* reason = nullptr;
    switch (f.verdict) {
        case Verdict::disabled: reason = "port down"; break;
        case Verdict::crc: reason = "CRC error"; break;
        case Verdict::class_error: reason = "class error"; break;
        case Verdict::no_destination: reason = "no destination"; break;
        case Verdict::pass: break;
    }

    uint64_t gen_cycle = 0;
    auto stored = store_->find(f.key);
    if (stored != store_->end()) {
        gen_cycle = stored->second.gen_cycle;
        store_->erase(stored);
    }

    if (!reason && overruns_.erase(f.key)) {
        ++predicted.per_port[port][reg::kProtocolErrors];
        reason = "protocol error";
        if (admission) admission->on_overrun(admit_cell(f, port, cycle));
    }
    if (reason) {
        scoreboard_->note_drop(f.key, reason);
        return;
    }

    ++passed[port][f.mapped];
    auto& recent = recent_[port];
    recent.erase(std::remove_if(recent.begin(), recent.end(),
                                [&](const std::pair<uint64_t, int>& r) { return r.first + kResetEdge < cycle; }),
                 recent.end());
    recent.emplace_back(cycle, f.mapped);
    const HeaderView header = parse_header(f.words);
    Expected cell;
    cell.key = f.key;
    cell.src = port;
    cell.cls = f.mapped;
    cell.lossy = !config_->lossless(f.mapped);
    cell.mcast = header.mcast;
    cell.words = f.words;
    cell.gen_cycle = gen_cycle;
    cell.arrival = cycle;
    if (header.src != port) {
        std::ostringstream msg;
        msg << "testbench: cell from port " << port << " carries source " << header.src;
        errors_(msg.str());
    }
    const uint32_t copies = header.mcast ? copy_mask(header.fanout, f.up_mask) : 0;
    const int lost = header.mcast ? __builtin_popcount(copy_mask(header.fanout, ~f.up_mask)) : 0;
    if (header.mcast && copies == 0) {
        // Every output went down after the first beat
        if (admission) admission->on_unseen(admit_cell(f, port, cycle));
        unseen.push_back({f.key, port, f.mapped, cell.lossy, true, lost});
        scoreboard_->note_drop(f.key, "every output down during arrival");
        return;
    }
    if (admission) admission->on_passed(admit_cell(f, port, cycle));
    if (!header.mcast) {
        cell.dest = header.dest;
        scoreboard_->expect(cell);
        return;
    }
    cell.flushed = lost;
    for (int out = 0; out < ports_; ++out) {
        if (!((copies >> out) & 1)) continue;
        cell.dest = out;
        scoreboard_->expect(cell);
    }
}

// A one-beat cell still charged a credit on its rx_vc
void SwitchModel::drop_one_beat_cell(int port, const LinkBeat& beat, uint64_t up_mask) {
    if (((up_mask >> port) & 1) && config_->lossless(beat.vc)) ++owed[port][beat.vc];
    CellWords first{};
    for (int w = 0; w < kBeatWords; ++w) first[w] = beat.data[w];
    const HeaderView header = parse_header(first);
    const uint64_t key = cell_key(header.src, header.seq);
    scoreboard_->note_drop(key, "framing error");
    store_->erase(key);
}

void SwitchModel::on_rx(int port, uint64_t cycle, const LinkBeat& beat, bool core_in_reset, uint64_t up_mask) {
    Framer& f = framers_[port];
    if (core_in_reset && !in_reset_[port]) {
        for (const auto& r : recent_[port])
            if (r.first + kResetEdge >= cycle) ++reset_edge[port][r.second];
        recent_[port].clear();
    }
    in_reset_[port] = core_in_reset;
    if (core_in_reset) {
        if (f.active) {
            f.active = false;
            store_->erase(f.key);
        }
        f.state = Frame::idle;
        return;
    }
    // A fanout port that is down in any cycle of the cell gets no copy
    if (f.active && f.state == Frame::in_cell) f.up_mask &= up_mask;
    if (!beat.valid) return;

    for (int w = 0; w < kBeatWords && f.state == Frame::in_cell; ++w) f.words[f.beat * kBeatWords + w] = beat.data[w];

    switch (f.state) {
        case Frame::idle:
        case Frame::hunt:
            if (beat.sop && beat.eop) {
                count_framing(port);
                drop_one_beat_cell(port, beat, up_mask);
                f.state = Frame::idle;
            } else if (beat.sop) {
                start_cell(port, cycle, beat, up_mask);
            } else if (f.state == Frame::idle) {
                count_framing(port);
                f.state = Frame::hunt;
            }
            break;

        case Frame::in_cell:
            if (beat.sop) {
                // One framing error for the beat, even when it is also a
                // one-beat cell, which then ends in IDLE
                count_framing(port);
                kill_cell(port, cycle);
                if (beat.eop) {
                    drop_one_beat_cell(port, beat, up_mask);
                    f.state = Frame::idle;
                } else {
                    start_cell(port, cycle, beat, up_mask);
                }
            } else if (beat.eop && f.beat < kBeats - 1) {
                count_framing(port);
                kill_cell(port, cycle);
                f.state = Frame::idle;
            } else if (f.beat == kBeats - 1 && !beat.eop) {
                count_framing(port);
                kill_cell(port, cycle);
                f.state = Frame::hunt;
            } else if (f.beat == kBeats - 1) {
                complete_cell(port, cycle);
                f.state = Frame::idle;
            } else {
                ++f.beat;
            }
            break;
    }
}

void SwitchModel::on_credit_pins(int port, uint64_t cycle, bool port_up, bool credit_valid, int credit_vc) {
    std::ostringstream where;
    where << "input " << port << " cycle " << cycle << ": ";

    if (!port_up) {
        if (credit_valid) errors_(where.str() + "credit returned while port_up is low");
        owed[port].fill(0);
        was_up_[port] = false;
        return;
    }
    if (!was_up_[port]) {
        for (int c = 0; c < kNumClasses; ++c)
            if (config_->lossless(c)) owed[port][c] += config_->classes[c].ll_credits;
        was_up_[port] = true;
    }
    if (!credit_valid) return;
    if (--owed[port][credit_vc] < 0) {
        std::ostringstream msg;
        msg << where.str() << "credit on class " << credit_vc << " that no cell or advertisement owes";
        errors_(msg.str());
        owed[port][credit_vc] = 0;
    }
}

std::vector<std::array<SwitchModel::UnseenTally, kNumClasses>> SwitchModel::tally_unseen() const {
    std::vector<std::array<UnseenTally, kNumClasses>> tally(static_cast<size_t>(ports_));
    std::vector<uint64_t> keys;
    for (const Unseen& u : unseen)
        if (u.lossy) keys.push_back(u.key);
    const auto fates = admission ? admission->fates(keys) : std::unordered_map<uint64_t, Fate>{};
    for (const Unseen& u : unseen) {
        UnseenTally& t = tally[static_cast<size_t>(u.port)][static_cast<size_t>(u.cls)];
        Fate fate = Fate::admitted;
        if (u.lossy) {
            auto found = fates.find(u.key);
            fate = found == fates.end() ? Fate::either : found->second;
        }
        const uint64_t rx = u.counts_rx ? 1 : 0;
        const uint64_t copies = static_cast<uint64_t>(u.lost_copies);
        switch (fate) {
            case Fate::admitted: t.copies += copies; break;
            case Fate::refused:
                ++t.refused;
                t.rx_refused += rx;
                break;
            case Fate::either:
                ++t.maybe_refused;
                t.rx_maybe += rx;
                t.maybe_copies += copies;
                break;
        }
    }
    return tally;
}

void SwitchModel::register_reset() {
    predicted.clear();
    unseen.clear();
    for (auto& row : passed) row.fill(0);
    for (auto& row : reset_edge) row.fill(0);
    for (auto& row : flush_slack) row.fill(0);
}

}  // namespace mcq
