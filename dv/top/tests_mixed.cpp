// Mixed unicast and multicast flows: throughput, order and the conditional release
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "env.h"
#include "flush_model.h"
#include "mixed_flow.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

using namespace steps;

void burst_trials(Env& env, const std::string& where, int input, int cls,
                  const std::vector<std::vector<BurstCell>>& bursts, int trials, uint64_t limit,
                  uint64_t stall_limit) {
    std::map<std::pair<uint64_t, int>, bool> waiting;
    uint64_t worst = 0;
    std::string worst_where;
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        auto found = waiting.find({cell.key, cell.dest});
        if (found == waiting.end()) return;
        waiting.erase(found);
        const uint64_t latency = first - cell.arrival;
        if (latency > worst) {
            worst = latency;
            std::ostringstream text;
            text << (cell.mcast ? "multicast" : "unicast") << " copy for output " << cell.dest;
            worst_where = text.str();
        }
        if (latency > limit) {
            std::ostringstream msg;
            msg << where << ": " << (cell.mcast ? "multicast" : "unicast") << " copy input " << cell.src << " seq "
                << (cell.key & 0xffffffffu) << " for output " << cell.dest << " left " << latency
                << " cycles after its arrival (limit " << limit << ")";
            env.error(msg.str());
        }
    };

    for (int t = 0; t < trials; ++t) {
        const auto& burst = bursts[static_cast<size_t>(t) % bursts.size()];
        env.run(static_cast<uint64_t>(env.rng.range(0, 7)));
        for (const BurstCell& cell : burst) {
            env.run(static_cast<uint64_t>(cell.delay));
            if (cell.mcast) {
                const uint64_t key = env.make_mcast(input, cell.fanout, cls);
                for (int p = 0; p < env.ports; ++p)
                    if (((cell.fanout & env.up_mask()) >> p) & 1) waiting[{key, p}] = true;
            } else {
                waiting[{env.make_cell(input, cell.output, cls), cell.output}] = true;
            }
        }
        if (!env.run_until([&] { return waiting.empty(); }, stall_limit)) {
            std::ostringstream msg;
            msg << where << ": burst " << t << " still has " << waiting.size() << " copies waiting after "
                << stall_limit << " cycles";
            env.error(msg.str());
            break;
        }
    }
    env.scoreboard.on_delivered = nullptr;
    std::printf("MEASURE %s: %d bursts, longest latency %llu cycles (%s), limit %llu\n", where.c_str(), trials,
                static_cast<unsigned long long>(worst), worst_where.c_str(), static_cast<unsigned long long>(limit));
}

namespace {

uint32_t bit(int p) { return 1u << p; }

int ones(uint32_t mask) { return __builtin_popcount(mask); }

// Throughput figures against their targets. A test reports them after every
// other check, so a figure below its target can only be the last error of a
// run, and dv/known_failing.txt can name it.
class Figures {
public:
    void add(const std::string& name, double measured, double target) { rows_.push_back({name, measured, target}); }

    void report(Env& env) const {
        for (const Row& row : rows_) {
            if (row.measured >= row.target) continue;
            char text[160];
            std::snprintf(text, sizeof text, "figure %s: %.4f below %.4f", row.name.c_str(), row.measured, row.target);
            std::printf("ERROR %s\n", text);
            env.errors.push_back(text);
        }
    }

private:
    struct Row {
        std::string name;
        double measured;
        double target;
    };
    std::vector<Row> rows_;
};

// Copies for a set of outputs, generated in a window and delivered by a bound after it
class OutputMeter {
public:
    OutputMeter(Env& env, uint32_t outputs, uint64_t start, uint64_t end, uint64_t count_end)
        : env_(env), outputs_(outputs), start_(start), end_(end), count_end_(count_end) {
        env.on_make = [this](const Cell& cell) {
            if (cell.gen_cycle < start_ || cell.gen_cycle >= end_) return;
            if (cell.mcast) {
                offered_ += static_cast<uint64_t>(ones(cell.fanout & outputs_));
                ++mcast_cells_;
            } else if ((outputs_ >> cell.dest) & 1) {
                ++offered_;
            }
        };
        env.scoreboard.on_delivered = [this](const Expected& cell, uint64_t first) {
            if (!((outputs_ >> cell.dest) & 1) || cell.gen_cycle < start_ || cell.gen_cycle >= end_) return;
            if (first < count_end_) ++delivered_;
            if (first < end_) ++delivered_by_end_;
        };
    }
    ~OutputMeter() {
        env_.on_make = nullptr;
        env_.scoreboard.on_delivered = nullptr;
    }

    uint64_t offered() const { return offered_; }
    uint64_t delivered() const { return delivered_; }
    uint64_t delivered_by_end() const { return delivered_by_end_; }
    uint64_t mcast_cells() const { return mcast_cells_; }
    double ratio() const { return offered_ ? static_cast<double>(delivered_) / offered_ : 0.0; }
    double ratio_by_end() const { return offered_ ? static_cast<double>(delivered_by_end_) / offered_ : 0.0; }

private:
    Env& env_;
    uint32_t outputs_;
    uint64_t start_;
    uint64_t end_;
    uint64_t count_end_;
    uint64_t offered_ = 0;
    uint64_t delivered_ = 0;
    uint64_t delivered_by_end_ = 0;
    uint64_t mcast_cells_ = 0;
};

void finish_mixed(Env& env, uint64_t drain_limit = 400000) {
    finish(env, drain_limit);
    report_cells(env);
    std::printf("INFO %llu multicast cells, %llu of %llu copies delivered\n",
                static_cast<unsigned long long>(env.scoreboard.mcast_cells),
                static_cast<unsigned long long>(env.scoreboard.mcast_delivered),
                static_cast<unsigned long long>(env.scoreboard.mcast_expected));
}

// Throughput at 32 ports

// One lossless class holding every cell, as in the unicast throughput runs
void configure_tput(Env& env) {
    SwitchConfig& config = env.config;
    config.class_enable = 0x01;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 1000;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    set_links(env, 0.0, 0.0, 0);
    for (auto& d : env.down) d.credit_delay_max = 8;
    bring_up(env, ports_except(env, 0));
}

}  // namespace

// Unicast cells follow the diagonal or hot-spot pattern. A multicast cell
// names the pattern's main output of its input (the own port on the
// diagonal, the partner half the ring away on the hot spot), and one other
// output drawn evenly with the chance that adds `extra` to the load of every
// output. Every output is the main output of exactly one input, so each
// output carries load * (1 - mcast) of unicast, load * mcast of main copies
// and `extra` of other copies, in all load + extra, and every input carries
// load. At load 0.95 and extra 0.025 every port stays below 0.975.
void test_perf_tput_mixed(Env& env, const TestArgs& args) {
    const double load = args.real("load", 0.95);
    const double mcast = args.real("mcast", 0.25);
    const double extra = args.real("extra", 0.025);
    const uint64_t slots = args.number("slots", 2000);
    const uint64_t warmup = args.number("warmup", 200);
    const uint64_t drain_slots = args.number("drain_slots", 500);
    const std::string name = args.text("pattern", "diagonal");
    if (name != "diagonal" && name != "hotspot") throw TestFailure("+pattern must be diagonal or hotspot, not " + name);
    const Pattern pattern = name == "diagonal" ? Pattern::diagonal : Pattern::hotspot;
    const double other_chance = mcast > 0.0 ? extra / (load * mcast) : 0.0;
    if (mcast <= 0.0 || other_chance > 1.0) throw TestFailure("+extra needs more multicast cells than +mcast gives");
    if (load + extra >= 1.0) throw TestFailure("load plus extra must stay below one for an admissible pattern");

    configure_tput(env);
    const std::vector<int> ports = ports_except(env, 0);
    const uint32_t n = static_cast<uint32_t>(ports.size());
    const double slot = env.slot(0);
    const uint64_t start = env.cycle + 16;
    const uint64_t window_start = start + static_cast<uint64_t>(warmup * slot);
    const uint64_t window_end = window_start + static_cast<uint64_t>(slots * slot);
    const uint64_t count_end = window_end + static_cast<uint64_t>(drain_slots * slot);
    OutputMeter meter(env, static_cast<uint32_t>((1ull << n) - 1), window_start, window_end, count_end);

    TrafficSpec spec;
    spec.load = load;
    spec.pattern = pattern;
    spec.ports = ports;
    spec.class_weight = {1, 0, 0, 0, 0, 0, 0, 0};
    spec.mcast_fraction = mcast;
    spec.start = start;
    spec.stop = window_end;
    std::vector<double> slots_of;
    for (int p : ports) slots_of.push_back(env.slot(p));
    Env* e = &env;
    env.traffic.reset(new Traffic(spec, slots_of, env.rng.next(),
                                  [e, n, pattern, other_chance](int src, int dest, bool is_mcast, uint32_t, int, uint64_t) {
                                      if (!is_mcast) {
                                          e->make_cell(src, dest, 0);
                                          return;
                                      }
                                      const uint32_t main = pattern == Pattern::diagonal
                                                                ? static_cast<uint32_t>(src)
                                                                : (static_cast<uint32_t>(src) + n / 2) % n;
                                      uint32_t fanout = 1u << main;
                                      if (e->rng.chance(other_chance)) {
                                          uint32_t other = e->rng.below(n - 1);
                                          if (other >= main) ++other;
                                          fanout |= 1u << other;
                                      }
                                      e->make_mcast(src, fanout, 0);
                                  }));

    env.run(window_end - env.cycle);
    env.traffic.reset();
    env.run(count_end - env.cycle);
    const double ratio = meter.ratio();
    const double by_end = meter.ratio_by_end();
    std::printf("MEASURE %s: %s N %u load %.2f multicast %.2f extra %.3f slots %llu: %llu copies offered (%llu multicast cells), %llu delivered (%.4f%%), delivered by the window end %.4f%%\n",
                args.test.c_str(), pattern_name(pattern), n, load, mcast, extra, static_cast<unsigned long long>(slots),
                static_cast<unsigned long long>(meter.offered()), static_cast<unsigned long long>(meter.mcast_cells()),
                static_cast<unsigned long long>(meter.delivered()), 100.0 * ratio, 100.0 * by_end);
    env.require(meter.mcast_cells() > 0, "no multicast cell was offered");
    Figures figures;
    figures.add("delivered_share", ratio, 0.995);

    // The window-end check of the unicast runs, with the load of an output in copies
    const double out_load = load + extra;
    const double queued_share = 5.0 / (2.0 * (1.0 - out_load) * static_cast<double>(slots));
    figures.add("window_end_share", by_end, 0.995 - queued_share);
    finish_mixed(env, 2000000);
    figures.report(env);
}

namespace {

// Directed cases at 8 ports

// One lossless class with room for a long backlog at one input and output
void mixed_setup(Env& env) {
    SwitchConfig& config = env.config;
    config.class_enable = 0x01;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 512;
    config.classes[0].tx_credits = 128;
    config.classes[0].oq_limit = 256;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    for (int p = 0; p < env.ports; ++p) {
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = 8;
    }
    bring_up(env, ports_except(env, 0));
}

using NextCell = std::function<void()>;

// Bernoulli arrivals at `load` per slot of the output for `slots` slots, each
// the next cell of the flow. The copies for `output` generated in the window
// must be delivered within `drain_slots` after it, at 99.5 % of those offered.
void offered_flow(Env& env, Figures& figures, const std::string& where, int output, double load, uint64_t slots,
                  uint64_t drain_slots, const NextCell& next_cell, const NextCell& beside = nullptr) {
    const double slot = env.slot(output);
    const uint64_t start = env.cycle + 16;
    const uint64_t window_end = start + static_cast<uint64_t>(slots * slot);
    const uint64_t count_end = window_end + static_cast<uint64_t>(drain_slots * slot);
    double next_slot = static_cast<double>(start);
    {
        OutputMeter meter(env, bit(output), start, window_end, count_end);
        env.on_cycle.push_back([&] {
            if (env.cycle >= window_end) return;
            while (next_slot <= static_cast<double>(env.cycle)) {
                next_slot += slot;
                if (env.rng.chance(load)) next_cell();
                if (beside) beside();
            }
        });
        env.run(count_end - env.cycle);
        env.on_cycle.pop_back();
        std::printf("MEASURE %s: load %.2f, %llu slots: %llu copies offered to output %d, %.4f%% delivered within %llu slots after the window, %.4f%% by its end\n",
                    where.c_str(), load, static_cast<unsigned long long>(slots),
                    static_cast<unsigned long long>(meter.offered()), output, 100.0 * meter.ratio(),
                    static_cast<unsigned long long>(drain_slots), 100.0 * meter.ratio_by_end());
        env.require(meter.offered() > 0, where + ": nothing was offered");
        figures.add("delivered_share", meter.ratio(), 0.995);
    }
    env.drain(100000, 300);
}

// The input keeps a backlog of the flow, and the output must send at 99.5 %
// of its line rate
void saturated_flow(Env& env, Figures& figures, const std::string& where, int input, int output, uint64_t cycles,
                    const NextCell& next_cell, const NextCell& beside = nullptr) {
    const double slot = env.slot(output);
    const double line = 1.0 / slot;
    const uint64_t start = env.cycle + 1500;
    const uint64_t end = start + cycles;
    uint64_t sent = 0;
    double next_slot = static_cast<double>(env.cycle);
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        if (cell.dest == output && first >= start && first < end) ++sent;
    };
    env.on_cycle.push_back([&] {
        if (env.cycle >= end) return;
        if (env.up[input].backlog() < 4) next_cell();
        while (beside && next_slot <= static_cast<double>(env.cycle)) {
            next_slot += slot;
            beside();
        }
    });
    env.run(end - env.cycle);
    env.on_cycle.pop_back();
    env.scoreboard.on_delivered = nullptr;
    const double rate = static_cast<double>(sent) / static_cast<double>(cycles);
    std::printf("MEASURE %s: saturated output rate %.5f cells/cycle, %.4f of the line rate %.5f\n", where.c_str(), rate,
                rate / line, line);
    figures.add("saturated_rate", rate / line, 0.995);
    env.drain(100000, 300);
}

// A flow that repeats one pattern of unicast and multicast cells
struct Sequence {
    Env& env;
    int input;
    std::vector<BurstCell> cells;
    size_t next = 0;

    void operator()() {
        const BurstCell& cell = cells[next++ % cells.size()];
        if (cell.mcast)
            env.make_mcast(input, cell.fanout, 0);
        else
            env.make_cell(input, cell.output, 0);
    }
};

// The three checks of a mixed flow of one input: bursts of the pattern alone,
// the pattern at load 0.95, and the pattern at saturation
void flow_checks(Env& env, Figures& figures, const TestArgs& args, int input, int output,
                 const std::vector<BurstCell>& pattern, const NextCell& beside = nullptr) {
    const std::string name = args.test;
    burst_trials(env, name + " bursts", input, 0, {pattern}, static_cast<int>(args.number("bursts", 24)),
                 kZeroLoadLimit);
    env.fail_if_errors();
    Sequence flow{env, input, pattern};
    offered_flow(env, figures, name, output, args.real("load", 0.95), args.number("slots", 2500),
                 args.number("drain_slots", 100), [&] { flow(); }, beside);
    flow.next = 0;
    saturated_flow(env, figures, name, input, output, args.number("saturated", 4000), [&] { flow(); }, beside);
}

}  // namespace

// U0, M1 {j}, U2 back to back, repeated. U2 waits on M1 alone and must not
// hide M1 from output j, or both wait for ever.
void test_review_mixed_sequence(Env& env, const TestArgs& args) {
    mixed_setup(env);
    const int input = 0, output = 5;
    Figures figures;
    flow_checks(env, figures, args, input, output, {unicast_to(output), mcast_to(bit(output)), unicast_to(output)});
    finish_mixed(env);
    figures.report(env);
}

// The alternating flow under the queue-proportional starter, which must not
// propose a unicast cell ahead of the claim it waits for, while the starter
// has other queues to draw from at every other input. The background leaves
// out input 0 and both outputs of the flow, so the flow alone sets their load.
void test_review_mixed_qps(Env& env, const TestArgs& args) {
    mixed_setup(env);
    const int input = 0, output = 5, other = 6;
    const double background = args.real("background", 0.5);
    std::vector<int> outputs;
    for (int p = 0; p < env.ports; ++p)
        if (p != output && p != other) outputs.push_back(p);
    auto beside = [&] {
        for (int p = 1; p < env.ports; ++p)
            if (env.rng.chance(background))
                env.make_cell(p, outputs[env.rng.below(static_cast<uint32_t>(outputs.size()))], 0);
    };
    Figures figures;
    flow_checks(env, figures, args, input, output, {unicast_to(output), mcast_to(bit(output) | bit(other))}, beside);
    finish_mixed(env);
    figures.report(env);
}

// A claim in a late fill with unicast cells waiting on it in the next two
// matchings. With MCAST_WEIGHT 0, output j abstains from the early
// allocation whenever input 1 requests it, so input 0's multicast cells for j
// are claimed in late fills, in matchings where input 1 took output 6 and
// left j free, with input 0's unicast cells for j right behind them. Output
// j carries 0.5 from input 0 and 0.45 from input 1, output 6 carries 0.45
// from each of inputs 1 and 2, so the pattern is admissible.
void test_review_mixed_late_claim(Env& env, const TestArgs& args) {
    env.config.mcast_weight = 0;
    mixed_setup(env);
    const int input = 0, rival = 1, third = 2, output = 5, other = 6;
    const double flow_load = args.real("flow_load", 0.5);
    const double rival_load = args.real("rival_load", 0.9);
    Sequence flow{env, input, {mcast_to(bit(output)), unicast_to(output)}};

    auto beside = [&] {
        if (env.rng.chance(rival_load)) env.make_cell(rival, env.rng.chance(0.5) ? output : other, 0);
        if (env.rng.chance(rival_load / 2.0)) env.make_cell(third, other, 0);
    };
    Figures figures;
    offered_flow(env, figures, args.test, output, flow_load, args.number("slots", 3000),
                 args.number("drain_slots", 100), [&] { flow(); }, beside);
    finish_mixed(env);
    figures.report(env);
}

// A disable of output j while unicast cells wait on a multicast head. M1
// {j, k} is at the head of input 0's queue, held by a zero OQ_LIMIT, with
// unicast cells for j and k right behind it and M2 {j} with more unicast
// cells for j behind that. Output j is disabled and enabled again, and then
// bursts of the flow run through j once more.
void test_review_mixed_disable(Env& env, const TestArgs& args) {
    mixed_setup(env);
    const int input = 0, j = 3, k = 4;
    const std::string where = "review_mixed_disable";

    set_oq_limit(env, 0, 0);
    env.run(40);
    env.make_mcast(input, bit(j) | bit(k), 0);
    for (int n = 0; n < 3; ++n) env.make_cell(input, j, 0);
    for (int n = 0; n < 2; ++n) env.make_cell(input, k, 0);
    env.make_mcast(input, bit(j), 0);
    for (int n = 0; n < 2; ++n) env.make_cell(input, j, 0);
    if (!env.run_until([&] { return env.up[input].idle(); }, 4000)) throw TestFailure(where + ": cells never left the sender");
    env.run(200);

    // Every cell for j is still in input 0's queues, so the flush is known
    // exactly. M2's copy for j is counted when M2 reaches the head.
    disable_port(env, j);
    const uint64_t start = env.cycle;
    while (env.read(reg::port_base(j) + reg::kPortStatus) != 0x4 && env.cycle < start + 8000) env.run(20);
    env.require(env.read(reg::port_base(j) + reg::kPortStatus) == 0x4, where + ": port j did not report disabled");
    std::printf("INFO port %d reports disabled %llu cycles after the write\n", j,
                static_cast<unsigned long long>(env.cycle - start));
    const auto flushed = predict_flush(env, port_bit(j), 0);
    std::printf("INFO %zu copies discarded by the disable\n", flushed.size());
    env.require(flushed.size() == 7, where + ": the disable should discard five unicast cells and two copies");
    env.enable_ports({j});
    set_oq_limit(env, 0, 256);
    if (!env.run_until([&] { return env.scoreboard.pending() == 0; }, 4000))
        env.error(where + ": cells for k were not delivered after the disable:" + env.scoreboard.pending_summary());
    env.fail_if_errors();

    burst_trials(env, where + " after the enable", input, 0,
                 {{mcast_to(bit(j)), unicast_to(j), unicast_to(j)},
                  {unicast_to(j), mcast_to(bit(j) | bit(k)), unicast_to(j), unicast_to(k)},
                  {mcast_to(bit(j)), unicast_to(j), mcast_to(bit(j)), unicast_to(j)}},
                 static_cast<int>(args.number("bursts", 24)), kZeroLoadLimit);
    finish_mixed(env);
}

// M {j}, then three unicast cells for j that all wait on M's claim, at gaps
// swept so that the release of one of them can meet the claim in one cycle
void test_review_mixed_walker(Env& env, const TestArgs& args) {
    mixed_setup(env);
    const int input = 0, output = 5;
    const int trials = static_cast<int>(args.number("trials", 96));
    std::vector<std::vector<BurstCell>> bursts;
    for (int t = 0; t < trials; ++t) {
        const int lead = t % 24;
        const int inner = (t / 24) * 3;
        bursts.push_back({mcast_to(bit(output)), unicast_to(output, lead), unicast_to(output, inner),
                          unicast_to(output, inner)});
    }
    burst_trials(env, args.test, input, 0, bursts, trials, kZeroLoadLimit);
    finish_mixed(env);
}

// Runs of multicast cells to one output with a unicast cell between runs
void test_review_mixed_head_advance(Env& env, const TestArgs& args) {
    mixed_setup(env);
    const int input = 0, output = 5, other = 6;
    Figures figures;
    flow_checks(env, figures, args, input, output,
                {mcast_to(bit(output)), mcast_to(bit(output) | bit(other)), mcast_to(bit(output)), unicast_to(output)});
    finish_mixed(env);
    figures.report(env);
}

namespace {

uint64_t flush_drops(Env& env, int port, int cls) {
    return env.read_counter(reg::class_counter(port, cls, reg::kFlushDrops));
}

size_t count_pending(Env& env, const std::function<bool(const Expected&)>& match) {
    // Visits the pending cells and removes none
    size_t count = 0;
    env.scoreboard.drop_pending_if(
        [&](const Expected& cell) {
            count += match(cell);
            return false;
        },
        "");
    return count;
}

// Clears PORT_CTRL.ENABLE and returns the cycle in which the write completed
uint64_t write_disable(Env& env, int port) {
    disable_port(env, port);
    return env.cycle - 1;
}

void wait_disabled(Env& env, int port, const std::string& where) {
    const uint64_t end = env.cycle + 8000;
    while (env.read(reg::port_base(port) + reg::kPortStatus) != 0x4)
        if (env.cycle >= end) throw TestFailure(where + ": port " + std::to_string(port) + " did not report disabled");
}

}  // namespace

// Output j of a waiting multicast head is disabled while the head can be
// claimed. Input 0 holds M1 {j, k}, two unicast cells for j, M3 {j} and a
// unicast cell for j, and input 1 holds unicast cells for j and k, all held by
// a zero OQ_LIMIT. With MCAST_WEIGHT 0 the rival's requests take j and k at
// the early allocation, so M1 is likely to get j in a late fill of a matching
// in which the rival took k (the pins cannot show which stage claimed it).
// The OQ_LIMIT write lets the cells go and the disable of j follows it by one
// more cycle in each round, so the port falls at a different cycle of the
// late-fill cadence each time.
//
// Which of the cells for j leave before the port falls, and whether a lost
// copy is counted at its input or at output queue j, depends on that cycle,
// and the specification leaves it open. Every cell for j must either leave in
// order or be counted exactly once in FLUSH_DROPS of its input or of j, and
// the split the design reports is taken into the model within those bounds.
// After the enable, bursts of U, M, U through j must leave in order, which
// fails if a claim and the removal of the same copy both advanced the claim
// count.
void test_mixed_late_claim_disable(Env& env, const TestArgs& args) {
    env.config.mcast_weight = 0;
    mixed_setup(env);
    const int input = 0, rival = 1, j = 5, k = 6;
    const int first = static_cast<int>(args.number("first", 4));
    const int offsets = static_cast<int>(args.number("offsets", 8));
    const std::string name = args.test;
    uint64_t fewest_at_input = ~0ull, most_at_input = 0;

    for (int round = 0; round < offsets; ++round) {
        const int offset = first + round;
        std::ostringstream label;
        label << name << " offset " << offset;
        const std::string where = label.str();

        set_oq_limit(env, 0, 0);
        env.run(40);
        env.make_mcast(input, bit(j) | bit(k), 0);
        env.make_cell(input, j, 0);
        env.make_cell(input, j, 0);
        env.make_mcast(input, bit(j), 0);
        env.make_cell(input, j, 0);
        for (int n = 0; n < 3; ++n) {
            env.make_cell(rival, j, 0);
            env.make_cell(rival, k, 0);
        }
        if (!env.run_until([&] { return env.up[input].idle() && env.up[rival].idle(); }, 4000))
            throw TestFailure(where + ": cells never left the senders");
        env.run(200);
        const uint64_t held_until = env.cycle;
        const uint64_t input_before = flush_drops(env, input, 0);
        const uint64_t rival_before = flush_drops(env, rival, 0);
        const uint64_t output_before = flush_drops(env, j, 0);

        set_oq_limit(env, 0, 256);
        const uint64_t released = env.cycle - 1;
        env.run(static_cast<uint64_t>(offset));
        const uint64_t written = write_disable(env, j);
        wait_disabled(env, j, where);

        // Copies for k and every cell of other outputs leave
        auto not_for_j = [&](const Expected& cell) { return cell.dest != j; };
        if (!env.run_until([&] { return count_pending(env, not_for_j) == 0; }, 4000))
            env.error(where + ": copies for other outputs were not delivered:" + env.scoreboard.pending_summary());
        env.settle_counters();

        auto held_for_j = [&](const Expected& cell) {
            return cell.dest == j && (cell.src == input || cell.src == rival) && cell.arrival < held_until;
        };
        const std::vector<Expected> lost = env.scoreboard.drop_pending_if(held_for_j, "flushed by a port disable");
        uint64_t lost_input = 0, lost_rival = 0;
        for (const Expected& cell : lost) {
            (cell.src == input ? lost_input : lost_rival) += 1;
            env.admission.on_discarded(cell.key, env.cycle);
        }
        const uint64_t at_input = flush_drops(env, input, 0) - input_before;
        const uint64_t at_rival = flush_drops(env, rival, 0) - rival_before;
        const uint64_t at_output = flush_drops(env, j, 0) - output_before;
        std::printf("MEASURE %s: disable write %llu cycles after the OQ_LIMIT write, %llu copies for port %d lost "
                    "(%llu from input %d, %llu from input %d), FLUSH_DROPS +%llu at input %d, +%llu at input %d, "
                    "+%llu at output %d\n",
                    where.c_str(), static_cast<unsigned long long>(written - released),
                    static_cast<unsigned long long>(lost.size()), j, static_cast<unsigned long long>(lost_input), input,
                    static_cast<unsigned long long>(lost_rival), rival, static_cast<unsigned long long>(at_input),
                    input, static_cast<unsigned long long>(at_rival), rival, static_cast<unsigned long long>(at_output),
                    j);
        env.require(at_input + at_rival + at_output == lost.size(),
                    where + ": FLUSH_DROPS did not count every lost copy for the disabled port exactly once");
        env.require(at_input <= lost_input && at_rival <= lost_rival,
                    where + ": an input counted more flush drops than it lost copies");
        fewest_at_input = std::min(fewest_at_input, at_input);
        most_at_input = std::max(most_at_input, at_input);
        env.model.predicted.per_class[input][0][reg::kFlushDrops] += at_input;
        env.model.predicted.per_class[rival][0][reg::kFlushDrops] += at_rival;
        env.model.predicted.per_class[j][0][reg::kFlushDrops] += at_output;

        env.enable_ports({j});
        burst_trials(env, where + " after the enable", input, 0,
                     {{unicast_to(j), mcast_to(bit(j)), unicast_to(j)},
                      {mcast_to(bit(j) | bit(k)), unicast_to(j), mcast_to(bit(j)), unicast_to(j)}},
                     4, kZeroLoadLimit);
        env.fail_if_errors();
    }

    // Some rounds must lose input 0's cells for j at the input and others
    // after they were scheduled, or the offsets missed the claims
    env.require(fewest_at_input < most_at_input,
                name + ": every offset gave the same flush drops at input 0, so the sweep did not cross the claims");
    finish_mixed(env);
}

// Input 1 holds U0, M1 {j, k}, U2, M3 {j, k} and U4, held by a zero
// OQ_LIMIT. U0 is released, U2 is released conditionally on M1, and U4 waits
// two claims. Output j is then disabled, so the drain of VOQ (j, 0) meets a
// cell in each state, and M1 and M3 lose their copies for j. All five are
// flush drops of input 1. A unicast cell for j after the enable, and bursts
// of unicast and multicast cells behind it, must leave in order.
void test_mixed_drain_three_states(Env& env, const TestArgs& args) {
    mixed_setup(env);
    const int input = 1, j = 5, k = 6;
    const std::string where = args.test;

    set_oq_limit(env, 0, 0);
    env.run(40);
    env.make_cell(input, j, 0);
    env.make_mcast(input, bit(j) | bit(k), 0);
    env.make_cell(input, j, 0);
    env.make_mcast(input, bit(j) | bit(k), 0);
    env.make_cell(input, j, 0);
    if (!env.run_until([&] { return env.up[input].idle(); }, 4000)) throw TestFailure(where + ": cells never left the sender");
    env.run(200);

    write_disable(env, j);
    wait_disabled(env, j, where);
    const auto flushed = predict_flush(env, port_bit(j), 0);
    std::printf("INFO %zu copies discarded by the disable\n", flushed.size());
    env.require(flushed.size() == 5, where + ": the disable should discard three unicast cells and two copies");
    env.enable_ports({j});
    set_oq_limit(env, 0, 256);
    if (!env.run_until([&] { return env.scoreboard.pending() == 0; }, 4000))
        env.error(where + ": copies for k were not delivered after the disable:" + env.scoreboard.pending_summary());
    env.fail_if_errors();

    burst_trials(env, where + " after the enable", input, 0,
                 {{unicast_to(j)},
                  {unicast_to(j), mcast_to(bit(j) | bit(k)), unicast_to(j), mcast_to(bit(j)), unicast_to(j)}},
                 static_cast<int>(args.number("bursts", 8)), kZeroLoadLimit);
    finish_mixed(env);
}

// Ports a and b disabled in consecutive writes while input a holds cells for
// output b, input b holds cells for output a, and both hold cells for an
// output that stays up, and input c holds cells for all three outputs, all
// held by a zero OQ_LIMIT. Input a's cells for b are met both by the clear of
// input a and by the drain for output b, and each must be counted once at
// input a. Input c loses its cells for a and b and delivers the others. The
// writes are made in both orders.
void test_port_disable_input_and_output(Env& env, const TestArgs& args) {
    mixed_setup(env);
    const int a = 1, b = 4, c = 2, up = 6;
    const int cells = static_cast<int>(args.number("cells", 6));
    const std::string name = args.test;

    for (int round = 0; round < 2; ++round) {
        const int first = round ? b : a;
        const int second = round ? a : b;
        const std::string where = name + " round " + std::to_string(round);
        set_oq_limit(env, 0, 0);
        env.run(40);
        for (int n = 0; n < cells; ++n) {
            env.make_cell(a, b, 0);
            env.make_cell(a, up, 0);
            env.make_cell(b, a, 0);
            env.make_cell(b, up, 0);
            env.make_cell(c, a, 0);
            env.make_cell(c, b, 0);
            env.make_cell(c, up, 0);
        }
        if (!env.run_until([&] { return env.up[a].idle() && env.up[b].idle() && env.up[c].idle(); }, 4000))
            throw TestFailure(where + ": cells never left the senders");
        env.run(200);

        const uint64_t first_written = write_disable(env, first);
        const uint64_t second_written = write_disable(env, second);
        std::printf("INFO %s: port %d disabled by a write completed at cycle %llu, port %d at cycle %llu\n",
                    where.c_str(), first, static_cast<unsigned long long>(first_written), second,
                    static_cast<unsigned long long>(second_written));
        wait_disabled(env, first, where);
        wait_disabled(env, second, where);
        const auto flushed = predict_flush(env, port_bit(a) | port_bit(b), 0);
        std::printf("INFO %s: %zu cells discarded\n", where.c_str(), flushed.size());
        env.require(flushed.size() == static_cast<size_t>(6 * cells),
                    where + ": the disable should discard every held cell of inputs a and b and for outputs a and b");
        env.enable_ports({a, b});
        set_oq_limit(env, 0, 256);
        env.run(400);
        env.require(env.scoreboard.pending() == 0, where + ": cells left over after the enable:" +
                                                       env.scoreboard.pending_summary());
        env.fail_if_errors();
    }
    finish_mixed(env);
}

}  // namespace mcq
