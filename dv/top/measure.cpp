#include "measure.h"

namespace mcq {

void LatencyTable::add(int src, int dest, uint64_t latency) {
    PairLatency& pair = pairs_[static_cast<size_t>(src) * ports_ + dest];
    ++pair.count;
    pair.sum += latency;
    if (latency < pair.min) pair.min = latency;
    if (latency > pair.max) pair.max = latency;
}

PairLatency LatencyTable::overall() const {
    PairLatency all;
    for (const auto& pair : pairs_) {
        if (!pair.count) continue;
        all.count += pair.count;
        all.sum += pair.sum;
        if (pair.min < all.min) all.min = pair.min;
        if (pair.max > all.max) all.max = pair.max;
    }
    return all;
}

void measure_zero_load(Env& env, const std::vector<int>& ports, int samples, LatencyTable& table) {
    auto saved = env.scoreboard.on_delivered;
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        table.add(cell.src, cell.dest, first - cell.arrival);
    };

    // Inputs send a permutation at once, so no two cells meet at an input or an
    // output. A cell is pending only once its last beat is in, so each round
    // waits for the delivery of all its cells.
    const size_t n = ports.size();
    for (int s = 0; s < samples; ++s) {
        for (size_t shift = 0; shift < n; ++shift) {
            env.run(static_cast<uint64_t>(env.rng.range(0, 7)));
            const uint64_t delivered = env.scoreboard.total_delivered;
            for (size_t i = 0; i < n; ++i) env.make_cell(ports[i], ports[(i + shift) % n], 0);
            if (!env.run_until(
                    [&] { return env.scoreboard.total_delivered >= delivered + n && env.scoreboard.pending() == 0; },
                    4000))
                throw TestFailure("zero-load cells were not delivered");
            env.run(8);
        }
    }
    env.scoreboard.on_delivered = saved;
}

QueueMeter::QueueMeter(Env& env, const LatencyTable& zero_load, uint64_t window_start, uint64_t window_end)
    : env_(env), zero_load_(zero_load), start_(window_start), end_(window_end), oq_(env.ports, 4.352) {
    for (int p = 0; p < env.ports; ++p) oq_.set_cell_time(p, env.slot(p));

    // The OQ model sees every arrival so that its queues are right when the window opens
    env.scoreboard.on_expect = [this](const Expected& cell) {
        const uint64_t id = oq_next_id_++;
        if (in_window(cell.arrival)) oq_window_.insert(id);
        oq_.arrive(cell.dest, cell.cls, static_cast<double>(cell.arrival), id);
    };
    env.on_make = [this](const Cell& cell) {
        if (in_window(cell.gen_cycle)) ++offered_;
    };
    env.scoreboard.on_delivered = [this](const Expected& cell, uint64_t first) {
        if (in_window(cell.gen_cycle)) {
            ++delivered_;
            if (first < end_) ++delivered_in_window_;
        }
        if (!in_window(cell.arrival)) return;
        const double latency = static_cast<double>(first - cell.arrival);
        design_wait_ += latency - zero_load_.at(cell.src, cell.dest).mean();
        ++window_cells_;
    };
    env.on_cycle.push_back([this] {
        oq_.advance(static_cast<double>(env_.cycle));
        for (const auto& d : oq_.departures())
            if (oq_window_.erase(d.id)) oq_wait_ += d.departure - d.arrival;
        oq_.departures().clear();
    });
}

QueueMeter::~QueueMeter() {
    env_.scoreboard.on_expect = nullptr;
    env_.scoreboard.on_delivered = nullptr;
    env_.on_make = nullptr;
    env_.on_cycle.clear();
}

}  // namespace mcq
