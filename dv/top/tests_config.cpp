// Register changes at run time: classes, reserves, pacer and a port that flaps under held multicast cells
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <sstream>

#include "env.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

// The specification gives no latency from the egress decision to tx_sop, so
// a class that has become inactive may still start cells for this long after
// the write has taken effect
constexpr uint64_t kEgressSlack = 16;

std::string hex(uint32_t value) {
    std::ostringstream text;
    text << "0x" << std::hex << value;
    return text.str();
}

// Pin cycle in which the last write completed (psel, penable and pready high)
uint64_t completed_at(const Env& env) { return env.cycle - 1; }

// Stops every sender between cells, writes, and lets cells start again only
// once the write has taken effect, so the model can judge each cell on one
// side of the change. Returns the completion cycle.
uint64_t quiet_write(Env& env, uint32_t addr, uint32_t value, const std::function<void()>& update) {
    for (auto& u : env.up) u.paused = true;
    env.run(kBeats + 4);
    env.write(addr, value);
    const uint64_t done = completed_at(env);
    update();
    env.run(kWriteEffect);
    for (auto& u : env.up) u.paused = false;
    return done;
}

}  // namespace

// CLASS_ENABLE and CLASS_MAP rewritten under unicast and multicast traffic in
// two lossless and two lossy classes. A lossy class made inactive refuses new
// cells as class errors and sends none of the cells it holds until it is
// active again, when they leave in order. A header class remapped to another
// class keeps the rx_vc its sender charged, so a lossy cell may owe a
// lossless credit and a cell may meet a lossless class on the wrong rx_vc.
void test_class_runtime(Env& env, const TestArgs& args) {
    const int rounds = static_cast<int>(args.number("rounds", 8));
    const double load = args.real("load", 0.5);
    SwitchConfig& config = env.config;
    config.class_enable = 0x0F;
    for (int c : {0, 1}) {
        config.classes[c].lossless = true;
        config.classes[c].ll_credits = 128;
    }
    config.classes[1].level = 1;
    config.classes[3].strict = true;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].gap_between = 0.05;
        env.up[p].gap_inside = 0.0;
        env.up[p].link_delay = 0;
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = env.rng.range(2, 16);
    }
    const std::vector<int> all = ports_except(env, 0);
    bring_up(env, all);

    // Windows in which a class was inactive at the egress
    struct Window {
        int cls;
        uint64_t from;
        uint64_t to;
    };
    std::vector<Window> windows;
    uint64_t waited_through = 0;  // cells of an inactive class sent after it came back
    std::array<uint64_t, kNumClasses> in_window{};
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        for (const Window& w : windows) {
            if (first > w.from + kWriteEffect + kEgressSlack && first <= w.to) {
                if (w.cls == cell.cls) {
                    std::ostringstream msg;
                    msg << "output " << cell.dest << " started a cell of inactive class " << cell.cls << " at cycle "
                        << first << ", CLASS_ENABLE cleared it at " << w.from;
                    env.error(msg.str());
                }
                ++in_window[cell.cls];
            }
            if (w.cls == cell.cls && cell.arrival < w.from && first > w.to) ++waited_through;
        }
    };

    TrafficSpec spec;
    spec.load = load;
    spec.ports = all;
    spec.class_weight = {1, 1, 1, 1, 0, 0, 0, 0};
    spec.mcast_fraction = 0.2;
    spec.fanout_min = 2;
    spec.fanout_max = 4;
    spec.start = env.cycle;
    env.start_traffic(spec);

    // Lossless classes keep their map, lossy header classes go to a lossy class,
    // to lossless class 1, or to inactive class 4
    const int targets[] = {1, 2, 3, 4};
    for (int round = 0; round < rounds; ++round) {
        env.run(static_cast<uint64_t>(env.rng.range(300, 800)));

        const int port = env.rng.range(0, env.ports - 1);
        std::array<int, kNumClasses> map = config.ports[port].class_map;
        for (int h : {2, 3}) map[h] = targets[env.rng.below(4)];
        uint32_t word = 0;
        for (int h = 0; h < kNumClasses; ++h) word |= static_cast<uint32_t>(map[h]) << (3 * h);
        quiet_write(env, reg::port_base(port) + reg::kClassMap, word, [&] { config.ports[port].class_map = map; });
        std::printf("INFO round %d: CLASS_MAP of port %d is %s\n", round, port, hex(word).c_str());

        const int cls = env.rng.range(2, 3);
        const uint32_t bit = 1u << cls;
        in_window.fill(0);
        const uint64_t off = quiet_write(env, reg::kClassEnable, config.class_enable & ~bit,
                                         [&] { config.class_enable &= ~bit; });
        windows.push_back({cls, off, kNever});
        std::printf("INFO round %d: CLASS_ENABLE write clearing class %d completed in cycle %llu\n", round, cls,
                    static_cast<unsigned long long>(off));
        env.run(static_cast<uint64_t>(env.rng.range(600, 1200)));
        const uint64_t on = quiet_write(env, reg::kClassEnable, config.class_enable | bit,
                                        [&] { config.class_enable |= bit; });
        windows.back().to = on;
        uint64_t others = 0;
        for (int c = 0; c < kNumClasses; ++c)
            if (c != cls) others += in_window[c];
        std::printf("INFO round %d: class %d inactive from cycle %llu to %llu, %llu cells of other classes sent meanwhile\n",
                    round, cls, static_cast<unsigned long long>(off), static_cast<unsigned long long>(on),
                    static_cast<unsigned long long>(others));
        env.require(others > 0, "no other class was sent while class " + std::to_string(cls) + " was inactive");
        env.fail_if_errors();
    }

    // Back to the identity map before the drain, so the senders' last cells are ordinary
    for (int p = 0; p < env.ports; ++p) {
        std::array<int, kNumClasses> identity{0, 1, 2, 3, 4, 5, 6, 7};
        quiet_write(env, reg::port_base(p) + reg::kClassMap, reg::kIdentityMap,
                    [&] { config.ports[p].class_map = identity; });
    }
    steps::finish(env);
    env.scoreboard.on_delivered = nullptr;

    uint64_t class_errors = 0;
    for (int p = 0; p < env.ports; ++p) class_errors += env.model.predicted.per_port[p][reg::kClassErrors];
    std::printf("MEASURE class_runtime: %llu cells of an inactive class waited and left after it came back, %llu class errors\n",
                static_cast<unsigned long long>(waited_through), static_cast<unsigned long long>(class_errors));
    env.require(waited_through > 0, "no cell of a class made inactive was waiting, so the egress rule was not exercised");
    env.require(class_errors > 0, "no class error was provoked");
    report_cells(env);
}

// RESERVE_OVERCOMMIT sums the reserves of the active lossless classes only,
// CONFIG_ERROR is set when the flag becomes one and not while it stays one,
// and the empty pool of an overcommitted buffer refuses every lossy cell.
// Once the reserves fit again, the pool follows the rule on a held queue.
// Every step also checks the register timing of its write at the pins.
void test_reserve_overcommit(Env& env, const TestArgs&) {
    env.power_on();
    // Called as the write of a step completes. Its flag and cause show in the
    // reads that start in the next cycle, and irq follows two cycles after
    // the write for a clear of IRQ_STATUS and three for a new cause, so irq
    // is sampled in the four cycles after the write.
    auto expect = [&](bool over, bool cause, const std::string& step) {
        const uint64_t done = env.cycle - 1;
        std::vector<bool> irq_after{env.irq()};
        env.on_cycle.push_back([&] {
            if (env.cycle <= done + 4) irq_after.push_back(env.irq());
        });
        const double idle = env.apb.idle_chance;
        env.apb.idle_chance = 0;
        const bool seen_over = (env.read(reg::kConfigStatus) & 1) != 0;
        const bool seen_cause = (env.read(reg::kIrqStatus) & reg::kIrqConfigError) != 0;
        env.apb.idle_chance = idle;
        env.run(4);
        env.on_cycle.pop_back();
        if (seen_over != over) env.error(step + ": RESERVE_OVERCOMMIT reads " + std::to_string(seen_over));
        if (seen_cause != cause) env.error(step + ": IRQ_STATUS.CONFIG_ERROR reads " + std::to_string(seen_cause));
        const size_t change = irq_after[0] == cause ? irq_after.size() : cause ? 3 : 2;
        for (size_t k = 1; k <= irq_after.size(); ++k) {
            const bool want = k >= change ? cause : irq_after[0];
            if (irq_after[k - 1] != want)
                env.error(step + ": irq is " + std::to_string(irq_after[k - 1]) + " " + std::to_string(k) +
                          " cycles after the write, " + std::to_string(want) + " expected");
        }
    };
    auto class_ctrl = [&](int c, bool lossless) { env.write(reg::class_base(c) + reg::kClassCtrl, lossless ? 1 : 0); };
    auto ll_credits = [&](int c, int n) { env.write(reg::class_base(c) + reg::kLlCredits, static_cast<uint32_t>(n)); };

    // Flag and cause with every port down
    env.write(reg::kIrqEnable, reg::kIrqConfigError);
    env.write(reg::kClassEnable, 0x3F);
    class_ctrl(0, true);
    class_ctrl(1, true);
    ll_credits(0, 508);
    ll_credits(1, 508);
    env.write(reg::kIrqStatus, 0x1F);
    expect(false, false, "two reserves of 508");
    ll_credits(2, 1000);
    expect(false, false, "LL_CREDITS 1000 of lossy class 2");
    class_ctrl(6, true);
    ll_credits(6, 1);
    expect(false, false, "reserve of 1 in inactive lossless class 6");
    env.write(reg::kClassEnable, 0x7F);
    expect(true, true, "class 6 made active");
    env.write(reg::kIrqStatus, reg::kIrqConfigError);
    expect(true, false, "CONFIG_ERROR cleared while the flag stays one");
    ll_credits(6, 2);
    expect(true, false, "a larger reserve while the flag stays one");
    env.write(reg::kClassEnable, 0x3F);
    expect(false, false, "class 6 made inactive");
    class_ctrl(2, true);
    expect(true, true, "class 2 made lossless");
    env.write(reg::kIrqStatus, 0);
    expect(true, true, "IRQ_STATUS written with zero");
    class_ctrl(2, false);
    expect(false, true, "class 2 made lossy again, cause not yet cleared");
    env.write(reg::kIrqStatus, reg::kIrqConfigError);
    expect(false, false, "cause cleared");
    env.fail_if_errors();

    // Overcommitted by one cell: lossless class 0 flows, lossy classes 1 and 2 find P of zero
    SwitchConfig& config = env.config;
    config.class_enable = 0x07;
    config.irq_enable = reg::kIrqConfigError;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = reg::kIbCells - reg::kIbSpare + 1;
    config.classes[1].alpha_exp = -1;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    set_links(env, 0.05, 0.02, 4);
    env.apply_config();
    env.write(reg::kIrqStatus, 0x1F);
    expect(true, false, "configuration overcommitted before the ports come up");
    const std::vector<int> all = ports_except(env, 0);
    env.enable_ports(all);
    env.require(admit_params(config, 1).pool == 0, "the model expects an empty pool");

    TrafficSpec spec;
    spec.load = 0.4;
    spec.ports = all;
    spec.class_weight = {1, 1, 1, 0, 0, 0, 0, 0};
    spec.mcast_fraction = 0.2;
    spec.fanout_min = 2;
    spec.start = env.cycle;
    env.start_traffic(spec);
    env.run(4000);
    env.drain(100000);
    uint64_t lossy_passed = 0, lossy_sent = 0, lossless_sent = 0;
    for (int p = 0; p < env.ports; ++p) {
        lossy_passed += env.model.passed[p][1] + env.model.passed[p][2];
        lossy_sent += env.scoreboard.delivered[p][1] + env.scoreboard.delivered[p][2];
        lossless_sent += env.scoreboard.delivered[p][0];
    }
    std::printf("MEASURE reserve_overcommit: %llu lossy cells passed the checks with P of zero, %llu sent; %llu lossless cells sent\n",
                static_cast<unsigned long long>(lossy_passed), static_cast<unsigned long long>(lossy_sent),
                static_cast<unsigned long long>(lossless_sent));
    env.require(lossy_passed > 100 && lossless_sent > 100, "too little traffic for the overcommit case");
    env.require(lossy_sent == 0, "a lossy cell was admitted while the reserves overcommit the buffer");
    env.finish_scoreboard();
    env.check_counters();
    env.check_credits_restored();

    // Counters ignore writes without an error, and the reserved counter reads zero
    const uint32_t rx_cells = reg::class_counter(1, 0, reg::kRxCells);
    const uint64_t before = env.read_counter(rx_cells);
    bool slverr = false;
    env.write(rx_cells, 0, 0xF, &slverr);
    env.require(!slverr, "a write to RX_CELLS returned pslverr");
    env.require(env.read_counter(rx_cells) == before && before > 0, "a write to RX_CELLS changed it");
    for (int c = 0; c < kNumClasses; ++c) {
        const uint32_t value = env.read(reg::class_counter(c % env.ports, c, reg::kClassReserved), &slverr);
        env.require(value == 0, "reserved counter 7 of class " + std::to_string(c) + " reads " + hex(value));
        if (c == 0) std::printf("INFO a read of reserved counter 7 %s pslverr\n", slverr ? "returns" : "does not return");
    }
    env.fail_if_errors();

    // Reserves that fit again leave a pool of 50, taken on a held queue
    for (int p : all) disable_port(env, p);
    for (int p : all)
        if (!wait_disabled(env, p, 4000)) env.error("port " + std::to_string(p) + " did not report disabled");
    config.classes[0].ll_credits = 966;
    ll_credits(0, 966);
    for (int p = 0; p < env.ports; ++p) env.up[p].reserve[0] = 966;
    expect(false, false, "reserve of 966");
    env.enable_ports(all);
    const AdmitParams params = admit_params(config, 1);
    env.require(params.pool == 50, "the model expects a pool of 50");
    set_oq_limit(env, 1, 0);
    const uint64_t held_from = env.cycle + 40;
    env.run(40);
    const int input = 2, output = 6, cells = 30;
    const uint64_t missing_before = env.scoreboard.missing[input][1];
    for (int k = 0; k < cells; ++k) env.make_cell(input, output, 1);
    env.run_until([&] { return env.up[input].idle(); }, 4000);
    env.run(200);
    env.admission.hold(-1, ~0ull, 1, held_from, env.cycle);
    set_oq_limit(env, 1, 256);
    steps::finish(env);
    const int want = admitted_while_held(cells, 0, 0, 0, params);
    const int seen = cells - static_cast<int>(env.scoreboard.missing[input][1] - missing_before);
    std::printf("MEASURE reserve_overcommit: %d of %d held lossy cells admitted with a pool of 50, rule gives %d\n", seen,
                cells, want);
    env.require(seen == want, "held lossy cells admitted after the overcommit ended differ from the rule");
    report_cells(env);
}

// The pacer of one output against its accumulator: it saves at most two
// cells while idle, a cell starts only on a whole cell, and an increment
// written under a backlog sets the new rate
void test_pacing_burst(Env& env, const TestArgs& args) {
    const int output = static_cast<int>(args.number("output", 3)) % env.ports;
    SwitchConfig& config = env.config;
    config.class_enable = 0x01;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 256;
    config.ports[output].rate_inc = reg::kRate25;
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].gap_between = 0.0;
        env.up[p].gap_inside = 0.0;
        env.up[p].link_delay = 0;
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = 4;
    }
    const std::vector<int> all = ports_except(env, 0);
    bring_up(env, all);

    std::vector<uint64_t> starts;
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        if (cell.dest == output) starts.push_back(first);
    };
    auto burst = [&](int per_input) {
        starts.clear();
        for (int k = 0; k < per_input; ++k)
            for (int p : all) env.make_cell(p, output, 0);
    };
    auto wait_starts = [&](size_t n, uint64_t limit) { return env.run_until([&] { return starts.size() >= n; }, limit); };
    const double unit = 65536.0;

    // From a saturated accumulator the first two cells go back to back, and
    // cell k >= 2 waits until the increments since the first have paid k - 1 cells
    env.run(400);
    burst(3);
    const size_t cells = 3 * all.size();
    if (!wait_starts(cells, 20000)) throw TestFailure("the paced burst did not leave");
    int worst = 0;
    for (size_t k = 1; k < cells; ++k) {
        const double want =
            k == 1 ? kBeats : std::ceil(unit * static_cast<double>(k - 1) / static_cast<double>(reg::kRate25));
        const double seen = static_cast<double>(starts[k] - starts[0]);
        worst = std::max(worst, static_cast<int>(std::fabs(seen - want)));
        if (std::fabs(seen - want) > 2.0) {
            std::ostringstream msg;
            msg << "cell " << k << " of the burst started " << seen << " cycles after the first, the pacer gives "
                << want;
            env.error(msg.str());
        }
    }
    std::printf("MEASURE pacing_burst: 25 Gb/s after idle, second cell %llu cycles after the first, third %llu, "
                "largest offset from the accumulator %d cycles over %zu cells\n",
                static_cast<unsigned long long>(starts[1] - starts[0]),
                static_cast<unsigned long long>(starts[2] - starts[0]), worst, cells);
    env.fail_if_errors();

    // RATE_INC of zero: only the two saved cells leave
    env.run(400);
    env.write(reg::port_base(output) + reg::kRateInc, 0);
    config.ports[output].rate_inc = 0;
    env.run(8);
    burst(1);
    env.run(3000);
    std::printf("MEASURE pacing_burst: %zu of %zu cells left at RATE_INC 0 with two cells saved\n", starts.size(),
                all.size());
    env.require(starts.size() == 2, "RATE_INC 0 let " + std::to_string(starts.size()) + " cells leave, not the 2 saved");
    env.write(reg::port_base(output) + reg::kRateInc, reg::kRateUnlimited);
    config.ports[output].rate_inc = reg::kRateUnlimited;
    if (!wait_starts(all.size(), 2000)) throw TestFailure("cells held at RATE_INC 0 did not leave when it was raised");
    for (size_t k = 3; k < starts.size(); ++k)
        env.require(starts[k] - starts[k - 1] == kBeats, "cells after RATE_INC 0x10000 are not back to back");
    env.fail_if_errors();

    // 25 Gb/s to 100 Gb/s under a backlog of 40 cells, after the tenth has started
    env.write(reg::port_base(output) + reg::kRateInc, reg::kRate25);
    config.ports[output].rate_inc = reg::kRate25;
    env.run(400);
    burst(5);
    const size_t backlog = 5 * all.size();
    if (!wait_starts(10, 20000)) throw TestFailure("the backlog did not start");
    env.write(reg::port_base(output) + reg::kRateInc, reg::kRate100);
    const uint64_t change = completed_at(env);
    config.ports[output].rate_inc = reg::kRate100;
    if (!wait_starts(backlog, 20000)) throw TestFailure("the backlog did not leave");

    // Each start of a backlog comes in the first cycle that holds a whole
    // cell, so the accumulator is within one increment of a cell at both
    // ends and the span is the paid cells over the increment, within a cycle
    auto span_check = [&](size_t first, size_t last, uint32_t inc, const char* what) {
        const double want = unit * static_cast<double>(last - first) / static_cast<double>(inc);
        const double seen = static_cast<double>(starts[last] - starts[first]);
        std::printf("MEASURE pacing_burst: %s, %zu cells over %.0f cycles, the pacer gives %.1f\n", what, last - first,
                    seen, want);
        if (std::fabs(seen - want) > 2.0) env.error(std::string(what) + ": span of the backlog off the pacer");
    };
    size_t after = 0;
    while (after < starts.size() && starts[after] <= change + kWriteEffect + 1) ++after;
    if (after + 10 >= starts.size()) throw TestFailure("too few cells left after the rate change");
    span_check(2, 9, reg::kRate25, "25 Gb/s before the change");
    span_check(after, starts.size() - 1, reg::kRate100, "100 Gb/s after the change");
    env.fail_if_errors();

    // Back-to-back cells whose credits come back in the cycle after their
    // last beat, which is the cycle in which the next cell of the class starts
    env.write(reg::port_base(output) + reg::kRateInc, reg::kRateUnlimited);
    config.ports[output].rate_inc = reg::kRateUnlimited;
    env.down[output].credit_delay_min = 0;
    env.down[output].credit_delay_max = 0;
    env.run(400);
    burst(5);
    if (!wait_starts(backlog, 20000)) throw TestFailure("the back-to-back cells did not leave");
    size_t coincident = 0;
    for (size_t k = 1; k < starts.size(); ++k) coincident += starts[k] - starts[k - 1] == kBeats;
    std::printf("MEASURE pacing_burst: %zu of %zu cells started in the cycle of the credit for the cell before\n",
                coincident, starts.size() - 1);
    env.require(coincident >= starts.size() / 2, "too few cells met a returning credit");
    env.down[output].credit_delay_min = 1;
    env.down[output].credit_delay_max = 4;

    // The downstream count is whole after the bursts, so with the receiver
    // holding every credit exactly TX_CREDITS cells leave
    if (!env.run_until([&] { return env.down[output].quiet(); }, 2000))
        throw TestFailure("the receiver did not return its credits");
    env.down[output].withhold = true;
    const size_t tx_credits = static_cast<size_t>(config.classes[0].tx_credits);
    burst(static_cast<int>(tx_credits / all.size()) + 1);
    env.run_until([&] { return starts.size() >= tx_credits; }, 40000);
    env.run(2000);
    std::printf("MEASURE pacing_burst: %zu cells left on TX_CREDITS %zu with the receiver holding its credits\n",
                starts.size(), tx_credits);
    env.require(starts.size() == tx_credits, "the downstream credit count was not TX_CREDITS after the bursts");
    env.down[output].withhold = false;
    env.scoreboard.on_delivered = nullptr;
    steps::finish(env);
    report_cells(env);
}

// Multicast cells queued at one input for outputs 2 and 5 and held by a zero
// OQ_LIMIT while port 5 is disabled and enabled again. Every one of them loses
// its copy for 5, also those behind the head that reach it after port 5 is up
// again, and each lost copy is one FLUSH_DROPS of its input and class. Cells
// that arrive after the enable reach port 5 in order.
void test_mcast_flap_held(Env& env, const TestArgs&) {
    const int flap = 5 % env.ports;
    const int other = 2 % env.ports;
    const int third = 6 % env.ports;
    const int input = 0, second = 3 % env.ports, control = 4 % env.ports;
    const int lossless = 0, lossy = 1, background_class = 2;
    SwitchConfig& config = env.config;
    config.class_enable = 0x07;
    for (int c : {lossless, background_class}) {
        config.classes[c].lossless = true;
        config.classes[c].ll_credits = 128;
    }
    config.port_up_min = 80;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    set_links(env, 0.05, 0.0, 4);
    const std::vector<int> all = ports_except(env, 0);
    bring_up(env, all);

    // Light traffic between the ports that stay up, in a class of its own
    const std::vector<int> steady = ports_except(env, port_bit(flap));
    traffic_between(env, steady, steady, 0.2, {0, 0, 1, 0, 0, 0, 0, 0});

    set_oq_limit(env, lossless, 0);
    set_oq_limit(env, lossy, 0);
    const uint64_t held_from = env.cycle + 40;
    env.run(40);
    const uint32_t pair = port_bit(other) | port_bit(flap);
    env.make_mcast(input, pair, lossless);
    env.make_cell(input, other, lossless);
    env.make_mcast(input, pair, lossless);
    env.make_mcast(input, port_bit(flap), lossless);  // no port left at the head
    env.make_cell(input, flap, lossless);
    env.make_mcast(input, pair | port_bit(third), lossy);
    env.make_mcast(input, pair, lossless);
    env.make_cell(input, other, lossless);
    for (int k = 0; k < 3; ++k) env.make_cell(second, flap, lossless);
    env.make_mcast(second, port_bit(flap) | port_bit(third), lossless);
    env.make_cell(control, other, lossless);
    env.make_cell(control, third, lossless);
    wait_classes_sent(env, (1u << lossless) | (1u << lossy), 20000);
    env.run(400);

    // A cell from port 5 is on the pins while port_up falls, so it completes,
    // is admitted and is then discarded by the flush of its input
    env.up[flap].link_delay = 0;
    env.up[flap].gap_inside = 0.95;
    env.make_cell(flap, other, lossless);
    if (!env.run_until([&] { return env.up[flap].backlog() == 0; }, 2000))
        throw TestFailure("port 5 did not start its cell");
    env.run(2);

    // port_up falls three cycles after the write completes
    disable_port(env, flap);
    const uint64_t written = completed_at(env);
    uint64_t fell = kNever;
    for (int k = 0; k < 16 && fell == kNever; ++k) {
        env.step();
        if (!((env.up_mask() >> flap) & 1)) fell = completed_at(env);
    }
    std::printf("MEASURE mcast_flap_held: port_up of port %d fell %lld cycles after the disable write completed\n", flap,
                fell == kNever ? -1ll : static_cast<long long>(fell - written));
    env.require(fell == written + 3, "port_up did not fall three cycles after the disable write completed");
    env.require(!env.up[flap].idle(), "testbench: the cell of port 5 ended before port_up fell");
    if (!wait_disabled(env, flap, 4000)) throw TestFailure("port did not report disabled");
    env.up[flap].gap_inside = 0.0;
    const uint64_t disabled_at = env.cycle;

    // Copies for the port and unicast cells to it that arrived before the disable are lost
    uint64_t lost = 0;
    auto involved = [&](const Expected& cell) {
        return cell.arrival < disabled_at && (cell.dest == flap || cell.src == flap);
    };
    const std::vector<Expected> dropped = env.scoreboard.drop_pending_if(involved, "flushed by a port disable");
    for (const Expected& cell : dropped) {
        ++env.model.predicted.per_class[cell.src][cell.cls][reg::kFlushDrops];
        if (!cell.mcast) env.admission.on_discarded(cell.key, env.cycle);
        ++lost;
    }
    std::printf("INFO %llu copies and cells lost to the disable of port %d\n", static_cast<unsigned long long>(lost), flap);
    env.require(lost == 11, "the held cells should lose 11 copies and cells, the scoreboard holds " + std::to_string(lost));

    // Once DISABLED reads one, a counter read includes every flush drop except
    // the copies of multicast cells still behind the head of their queue.
    // Every held multicast cell names port 5, so the head of each queue is
    // the oldest dropped copy of its input and class.
    std::map<std::pair<int, int>, std::pair<uint64_t, uint64_t>> bounds;  // input and class: least, most
    std::map<std::pair<int, int>, uint64_t> head;
    for (const Expected& cell : dropped) {
        if (!cell.mcast) continue;
        auto found = head.find({cell.src, cell.cls});
        if (found == head.end() || (cell.key & 0xffffffffu) < (found->second & 0xffffffffu))
            head[{cell.src, cell.cls}] = cell.key;
    }
    for (const Expected& cell : dropped) {
        auto& b = bounds[{cell.src, cell.cls}];
        ++b.second;
        if (!cell.mcast || head[{cell.src, cell.cls}] == cell.key) ++b.first;
    }
    for (const auto& entry : bounds) {
        const int src = entry.first.first, cls = entry.first.second;
        const uint64_t seen = env.read_counter(reg::class_counter(src, cls, reg::kFlushDrops));
        std::printf("MEASURE mcast_flap_held: FLUSH_DROPS of input %d class %d reads %llu once DISABLED is set, %llu to %llu expected\n",
                    src, cls, static_cast<unsigned long long>(seen), static_cast<unsigned long long>(entry.second.first),
                    static_cast<unsigned long long>(entry.second.second));
        if (seen < entry.second.first || seen > entry.second.second)
            env.error("FLUSH_DROPS of input " + std::to_string(src) + " class " + std::to_string(cls) +
                      " once DISABLED is set: " + std::to_string(seen));
    }

    // Enabled again before the held cells reach the head: new cells reach port 5 behind new multicast cells
    env.enable_ports({flap});
    env.require(env.read(reg::port_base(flap) + reg::kPortStatus) == (reg::kPortStatusUp | reg::kPortStatusEnabled), "PORT_STATUS after the enable");
    const uint64_t late_mcast = env.make_mcast(input, pair, lossless);
    const uint64_t late_cell = env.make_cell(input, flap, lossless);
    env.make_cell(second, flap, lossless);
    wait_classes_sent(env, 1u << lossless, 20000);
    env.run(200);
    env.admission.hold(-1, ~0ull, lossless, held_from, env.cycle);
    env.admission.hold(-1, ~0ull, lossy, held_from, env.cycle);

    uint64_t mcast_out = kNever, cell_out = kNever;
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        if (cell.dest != flap) return;
        if (cell.key == late_mcast) mcast_out = first;
        if (cell.key == late_cell) cell_out = first;
    };
    set_oq_limit(env, lossless, 256);
    set_oq_limit(env, lossy, 256);
    env.traffic.reset();
    steps::finish(env);
    env.scoreboard.on_delivered = nullptr;
    env.require(mcast_out != kNever && cell_out != kNever && mcast_out < cell_out,
                "the cells sent after the enable did not reach port 5 in order");
    report_cells(env);
}

}  // namespace mcq
