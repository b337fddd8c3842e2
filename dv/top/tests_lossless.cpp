// Admission thresholds, lossless stalls and port_up over long links
#include <algorithm>
#include <cstdio>
#include <iterator>
#include <memory>
#include <sstream>

#include "env.h"
#include "flush_model.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

uint64_t total_missing(const Env& env) {
    uint64_t n = 0;
    for (const auto& row : env.scoreboard.missing)
        for (auto m : row) n += m;
    return n;
}

void write_admit(Env& env, int cls, int alpha_exp, int beta_exp) {
    env.config.classes[cls].alpha_exp = alpha_exp;
    env.config.classes[cls].beta_exp = beta_exp;
    env.write(reg::class_base(cls) + reg::kAdmit,
              (static_cast<uint32_t>(alpha_exp) & 0xF) | ((static_cast<uint32_t>(beta_exp) & 0xF) << 4));
    env.run(8);
}

}  // namespace

// Lossy classes under admissible load with room in the pool drop nothing
void test_lossy_no_drop(Env& env, const TestArgs& args) {
    const uint64_t cycles = args.number("cycles", 20000);
    SwitchConfig& config = env.config;
    config.class_enable = 0x3F;
    for (int c = 0; c < 2; ++c) {
        config.classes[c].lossless = true;
        config.classes[c].ll_credits = 120;
    }
    // A VOQ may hold an eighth of the free pool in class 2, a quarter in class 3
    config.classes[2].alpha_exp = -3;
    config.classes[3].alpha_exp = -2;
    config.classes[5].beta_exp = -1;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    set_links(env, 0.03, 0.02, 8);
    bring_up(env, ports_except(env, 0));

    background(env, ports_except(env, 0), args.real("load", 0.8), {1, 1, 1, 1, 1, 1, 0, 0});
    env.run(cycles);
    finish(env);
    report_cells(env);
    const uint64_t drops = total_missing(env);
    std::printf("MEASURE lossy_no_drop: %llu congestion drops (0 allowed), pool %d cells\n",
                static_cast<unsigned long long>(drops), admit_params(config, 2).pool);
    env.require(drops == 0, "a lossy cell was dropped under admissible load with room in the pool");
    std::printf("INFO admission audit: %llu lossless cells checked against their reserve\n",
                static_cast<unsigned long long>(env.admission.audited_lossless()));
    env.require(env.admission.audited_admits() > 1000, "too few lossy cells were audited");
    env.require(env.admission.audited_lossless() > 1000, "too few lossless cells were audited");
}

// Exact thresholds on held queues: one VOQ against ALPHA_EXP, a class against
// BETA_EXP, the empty pool, back-to-back cells, one multicast queue, and the
// pool beside stored lossless cells, which must not take from it
void test_admission_threshold(Env& env, const TestArgs& args) {
    const uint64_t spacing = args.number("spacing", 40);
    const int lossy = 1;
    SwitchConfig& config = env.config;
    config.class_enable = 0x03;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 966;  // leaves a pool of 50
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    set_links(env, 0.0, 0.0, 0);
    bring_up(env, ports_except(env, 0));
    const AdmitParams base = admit_params(config, lossy);
    env.require(base.pool == 50, "the test expects a pool of 50 cells");

    // No matching takes a class 0 or class 1 cell while its OQ_LIMIT is zero
    const int lossless = 0;
    const int lossless_limit = config.classes[lossless].oq_limit;
    set_oq_limit(env, lossy, 0);
    set_oq_limit(env, lossless, 0);
    const uint64_t held_from = env.cycle + 40;
    env.run(40);

    struct Phase {
        const char* name;
        int input;
        int alpha;
        int beta;
        int cells;
        int outputs;  // round robin over this many outputs, or multicast to this many
        uint64_t spacing;
        bool mcast;
        int lossless_cells;  // sent first, and stored beside the pool
    };
    const int n = env.ports;
    const Phase phases[] = {
        {"one VOQ at ALPHA_EXP -1", 1 % n, -1, 1, 30, 1, spacing, false, 0},
        {"one class at BETA_EXP -2", 3 % n, 0, -2, 30, 5, spacing, false, 0},
        {"empty pool", 5 % n, 7, 7, 60, 7, spacing, false, 0},
        {"back-to-back cells at ALPHA_EXP -1", 6 % n, -1, 1, 30, 1, 0, false, 0},
        {"one multicast queue at ALPHA_EXP -1", 7 % n, -1, 1, 30, 3, 0, true, 0},
        {"empty pool beside 40 stored lossless cells", 4 % n, 7, 7, 60, 7, 0, false, 40},
    };
    std::vector<int> expected_admits;
    for (const Phase& phase : phases) {
        write_admit(env, lossy, phase.alpha, phase.beta);
        AdmitParams params = base;
        params.alpha_exp = phase.alpha;
        params.beta_exp = phase.beta;
        std::vector<int> queues;
        for (int k = 0; k < phase.lossless_cells; ++k)
            env.make_cell(phase.input, (phase.input + 1 + k % phase.outputs) % n, lossless);
        for (int k = 0; k < phase.cells; ++k) {
            const int dest = (phase.input + 1 + k % phase.outputs) % n;
            if (phase.mcast) {
                uint32_t fanout = 0;
                for (int o = 0; o < phase.outputs; ++o) fanout |= 1u << ((phase.input + 1 + o) % n);
                queues.push_back(-1);
                env.make_mcast(phase.input, fanout, lossy);
            } else {
                queues.push_back(dest);
                env.make_cell(phase.input, dest, lossy);
            }
            if (phase.spacing) {
                env.run_until([&] { return env.up[phase.input].idle(); }, 1000);
                env.run(phase.spacing);
            }
        }
        const std::vector<bool> admitted = admitted_in_order(queues, params);
        expected_admits.push_back(static_cast<int>(std::count(admitted.begin(), admitted.end(), true)));
        env.run_until([&] { return env.up[phase.input].idle(); }, 4000);
        env.run(100);
    }
    env.admission.hold(-1, ~0ull, lossy, held_from, env.cycle);
    env.admission.hold(-1, ~0ull, lossless, held_from, env.cycle);
    set_oq_limit(env, lossy, 256);
    set_oq_limit(env, lossless, lossless_limit);
    finish(env);

    for (size_t k = 0; k < std::size(phases); ++k) {
        const Phase& phase = phases[k];
        const int admitted = phase.cells - static_cast<int>(env.scoreboard.missing[phase.input][lossy]);
        std::printf("MEASURE admission_threshold %s: %d of %d admitted, rule gives %d\n", phase.name, admitted,
                    phase.cells, expected_admits[k]);
        if (admitted != expected_admits[k]) {
            std::ostringstream msg;
            msg << "admission_threshold " << phase.name << ": " << admitted << " cells admitted, the rule admits "
                << expected_admits[k];
            env.error(msg.str());
        }
    }
    env.require(env.admission.audited_lossless() >= 40, "the stored lossless cells were not audited");
}

// All inputs send lossless cells to one output whose downstream holds its
// credits for a long stretch. Nothing is lost, the other outputs keep their
// throughput, and the stalled cells leave in order once the credits return.
void test_lossless_hotspot_stall(Env& env, const TestArgs& args) {
    const uint64_t stall = args.number("stall", 8000);
    const double load = args.real("load", 0.5);
    const int hot = static_cast<int>(args.number("hot", 0));
    const int hot_class = 0;
    SwitchConfig& config = env.config;
    config.class_enable = 0x07;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 200;
    config.classes[1].lossless = true;
    config.classes[1].ll_credits = 200;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    set_links(env, 0.02, 0.01, 8);
    const std::vector<int> everyone = ports_except(env, 0);
    const std::vector<int> others = ports_except(env, port_bit(hot));
    bring_up(env, everyone);

    env.down[hot].withhold = true;
    traffic_between(env, everyone, others, load, {0, 1, 1, 0, 0, 0, 0, 0});

    // Every input keeps two lossless cells for the hot output waiting at its sender
    bool flood = true;
    env.on_cycle.push_back([&] {
        if (!flood) return;
        for (int i = 0; i < env.ports; ++i)
            if (env.up[i].head_key(hot_class) == 0)
                for (int k = 0; k < 2; ++k) env.make_cell(i, hot, hot_class);
    });

    // Throughput of the other outputs over the stall, after a warm-up that fills the reserves
    env.run(2000);
    std::vector<uint64_t> offered(static_cast<size_t>(env.ports), 0);
    std::vector<uint64_t> delivered(static_cast<size_t>(env.ports), 0);
    uint64_t window_end = env.cycle + stall;
    env.on_make = [&](const Cell& cell) {
        if (cell.dest != hot && env.cycle < window_end) ++offered[static_cast<size_t>(cell.dest)];
    };
    const uint64_t window_start = env.cycle;
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        if (cell.dest != hot && first >= window_start + 100 && first < window_end + 100)
            ++delivered[static_cast<size_t>(cell.dest)];
    };
    env.run(stall + 100);
    env.scoreboard.on_delivered = nullptr;
    env.on_make = nullptr;

    double worst = 2.0;
    for (int o : others) {
        const double ratio = offered[static_cast<size_t>(o)]
                                 ? static_cast<double>(delivered[static_cast<size_t>(o)]) / offered[static_cast<size_t>(o)]
                                 : 0.0;
        worst = std::min(worst, ratio);
    }
    std::printf("MEASURE lossless_hotspot_stall: output %d stalled for %llu cycles, the other outputs delivered at "
                "worst %.4f of their offered load (%d inputs, load %.2f)\n",
                hot, static_cast<unsigned long long>(stall), worst, env.ports, load);
    std::printf("INFO while stalled: downstream of output %d holds %d cells, %zu cells pending in the switch\n", hot,
                env.down[hot].held(hot_class), env.scoreboard.pending());
    env.require(env.down[hot].held(hot_class) == config.classes[hot_class].tx_credits,
                "the stalled output did not spend exactly its downstream credits");
    env.require(worst >= 0.98, "an output beside the stalled one lost throughput");
    for (int i = 0; i < env.ports; ++i)
        env.require(env.up[i].credits(hot_class) <= config.classes[hot_class].ll_credits,
                    "a sender holds more credits than the reserve");

    // Credits come back: the stalled cells drain in order, nothing lost
    flood = false;
    env.on_cycle.clear();
    env.down[hot].withhold = false;
    finish(env, 600000);
    report_cells(env);
}

// port_up over links 20 cycles long in both directions, with PORT_UP_MIN just
// above the round trip: after rst_n, after a disable and after preset_n, no
// credit or cell from before the fall survives and no sender holds more
// credits than the reserve
void test_port_up_link_delay(Env& env, const TestArgs& args) {
    const int delay = static_cast<int>(args.number("delay", 20));
    const int port = static_cast<int>(args.number("port", 3)) % env.ports;
    SwitchConfig& config = env.config;
    config.class_enable = 0x07;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 48;
    config.classes[1].lossless = true;
    config.classes[1].ll_credits = 48;
    config.classes[0].tx_credits = 24;
    config.classes[1].tx_credits = 24;
    config.port_up_min = 2 * delay + 8;
    for (auto& p : config.ports) p.rate_inc = reg::kRate200;
    set_links(env, 0.0, 0.0, 0);
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].link_delay = delay;
        env.down[p].link_delay = delay;
        env.down[p].credit_delay_max = 4;
    }
    const SwitchConfig saved = config;
    const std::vector<int> everyone = ports_except(env, 0);
    const std::vector<int> others = ports_except(env, port_bit(port));
    bring_up(env, everyone);

    auto credits_within_reserve = [&](const char* when) {
        for (int p = 0; p < env.ports; ++p)
            for (int c = 0; c < 2; ++c)
                if (env.up[p].credits(c) > config.classes[c].ll_credits)
                    env.error(std::string("a sender holds more credits than the reserve ") + when);
    };
    env.on_cycle.push_back([&] { credits_within_reserve("at some cycle"); });

    // rst_n for a few cycles in mid-traffic, with cells and credits on the wires
    traffic_between(env, everyone, everyone, 0.7, {1, 1, 1, 0, 0, 0, 0, 0});
    env.run(3000);
    env.rst_n = false;
    env.run_until([&] { return env.core_in_reset(); }, 4);
    env.scoreboard.loosen_pending();
    env.run(4);
    env.rst_n = true;
    env.run(2);
    const uint64_t all = port_mask_of(everyone);
    if (!env.run_until([&] { return env.up_mask() == all; }, static_cast<uint64_t>(config.port_up_min) + 100))
        throw TestFailure("port_up did not return after rst_n");
    env.run(3000);
    finish(env, 400000, false);

    // Disable with cells from the port on the wire. The port sends only class 2,
    // which no output takes while its OQ_LIMIT is zero, so every cell it sent
    // before the fall is still at its input and must be discarded. It stays low
    // for PORT_UP_MIN only.
    set_oq_limit(env, 2, 0);
    const uint64_t held_from = env.cycle + 40;
    traffic_between(env, others, others, 0.7, {1, 1, 0, 0, 0, 0, 0, 0});
    bool port_sends = true;
    const double chance = 0.7 / env.slot(port);
    env.on_cycle.push_back([&] {
        if (port_sends && env.rng.chance(chance)) env.make_cell(port, env.rng.range(0, env.ports - 1), 2);
    });
    env.run(2000);
    disable_port(env, port);
    const uint64_t fall = env.cycle;
    env.run(static_cast<uint64_t>(config.port_up_min));
    env.enable_ports({port});
    const uint64_t rise = env.cycle;
    env.run(500);
    const auto flushed = predict_flush(env, port_bit(port), 0, fall + 4);
    std::printf("INFO port %d disabled at cycle %llu and up again by %llu, %zu of its cells discarded\n", port,
                static_cast<unsigned long long>(fall), static_cast<unsigned long long>(rise), flushed.size());
    env.require(!flushed.empty(), "no cell of the disabled port was waiting at its input");
    set_oq_limit(env, 2, 256);
    env.admission.hold(port, ~0ull, 2, held_from, env.cycle);
    port_sends = false;
    traffic_between(env, everyone, everyone, 0.7, {1, 1, 1, 0, 0, 0, 0, 0});
    env.run(3000);
    finish(env, 400000, false);

    // preset_n with credits on the wires: every port falls, then the registers
    // are written again. The senders pause first and the queues empty, so no
    // cell is on a wire or in a queue when the counters are cleared, and the
    // testbench forgets the old class settings only once the credits on the
    // wires have arrived.
    traffic_between(env, everyone, everyone, 0.7, {1, 1, 1, 0, 0, 0, 0, 0});
    env.run(2000);
    env.traffic.reset();
    for (auto& u : env.up) u.paused = true;
    env.run(static_cast<uint64_t>(2 * delay + 10));
    // The queues empty, and preset_n comes while the last credits are on the wires
    if (!env.run_until([&] { return env.scoreboard.pending() == 0; }, 20000))
        throw TestFailure("cells still pending before preset_n");
    env.preset_n = false;
    env.run_until([&] { return env.register_reset(); }, 4);
    env.scoreboard.loosen_pending();
    env.run(4);
    env.preset_n = true;
    env.run(2);
    env.model.register_reset();
    env.scoreboard.reset_counts();
    env.config = SwitchConfig(env.ports);
    env.run(static_cast<uint64_t>(2 * delay + 20));
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].lossless.fill(false);
        env.up[p].reserve.fill(0);
        env.down[p].tx_credits.fill(128);
    }
    env.config = saved;
    for (auto& p : env.config.ports) p.enable = false;
    env.apply_config();
    env.enable_ports(everyone);
    for (auto& u : env.up) u.paused = false;
    traffic_between(env, everyone, everyone, 0.7, {1, 1, 1, 0, 0, 0, 0, 0});
    env.run(3000);
    env.on_cycle.clear();
    finish(env, 400000, false);
    report_cells(env);
}

}  // namespace mcq
