// Multicast tests and the order between unicast and multicast cells
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <sstream>
#include <utility>

#include "env.h"
#include "tests.h"

namespace mcq {

namespace {

std::vector<int> port_range(int first, int last) {
    std::vector<int> list;
    for (int p = first; p <= last; ++p) list.push_back(p);
    return list;
}

uint32_t mask_of(const std::vector<int>& ports) {
    uint32_t mask = 0;
    for (int p : ports) mask |= 1u << p;
    return mask;
}

void finish_all(Env& env, uint64_t drain_limit = 200000) {
    env.drain(drain_limit);
    env.finish_scoreboard();
    env.check_counters();
    env.check_credits_restored();
}

void report(Env& env, const char* name) {
    uint64_t missing = 0;
    for (auto& row : env.scoreboard.missing)
        for (auto n : row) missing += n;
    std::printf("INFO %s: %llu cells delivered, %llu multicast cells with %llu copies (%llu delivered), %llu congestion drops, %llu cycles\n",
                name, static_cast<unsigned long long>(env.scoreboard.total_delivered),
                static_cast<unsigned long long>(env.scoreboard.mcast_cells),
                static_cast<unsigned long long>(env.scoreboard.mcast_expected),
                static_cast<unsigned long long>(env.scoreboard.mcast_delivered), static_cast<unsigned long long>(missing),
                static_cast<unsigned long long>(env.cycle));
}

// First beat out of every copy, by cell and output, and the last beat in of every cell
struct Times {
    std::map<std::pair<uint64_t, int>, uint64_t> out;
    std::map<uint64_t, uint64_t> in;

    void attach(Env& env) {
        env.scoreboard.on_expect = [this](const Expected& cell) { in[cell.key] = cell.arrival; };
        env.scoreboard.on_delivered = [this](const Expected& cell, uint64_t first) { out[{cell.key, cell.dest}] = first; };
    }
    bool seen(uint64_t key, int port) const { return out.count({key, port}) != 0; }
    uint64_t at(uint64_t key, int port) const {
        auto found = out.find({key, port});
        return found == out.end() ? ~0ull : found->second;
    }
};

void detach(Env& env) {
    env.scoreboard.on_expect = nullptr;
    env.scoreboard.on_delivered = nullptr;
}

// One lossless class with few downstream credits and a short output queue, so
// that an output is back-pressured after a few dozen cells
void directed_setup(Env& env, int ll_credits, int tx_credits, int oq_limit) {
    SwitchConfig& config = env.config;
    config.class_enable = 0x01;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = ll_credits;
    config.classes[0].tx_credits = tx_credits;
    config.classes[0].oq_limit = oq_limit;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    for (int p = 0; p < env.ports; ++p) {
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = 8;
    }
    env.power_on();
    env.apply_config();
    env.enable_ports(port_range(0, env.ports - 1));
}

// Withholds the downstream credits of the outputs and fills their class 0
// queues from the fill inputs, until the outputs back-pressure the fabric
void block_outputs(Env& env, const std::vector<int>& outputs, const std::vector<int>& fill_inputs) {
    const ClassConfig& cc = env.config.classes[0];
    const int fill = cc.tx_credits + cc.oq_limit + 8;
    for (int o : outputs) env.down[o].withhold = true;
    size_t next = 0;
    for (int k = 0; k < fill; ++k)
        for (int o : outputs) env.make_cell(fill_inputs[next++ % fill_inputs.size()], o, 0);
    auto fill_sent = [&] {
        for (int p : fill_inputs)
            if (!env.up[p].idle()) return false;
        return true;
    };
    if (!env.run_until(fill_sent, 20000)) throw TestFailure("fill cells never left their senders");
    env.run(1500);
    for (int o : outputs) {
        if (env.down[o].held(0) != cc.tx_credits) {
            std::ostringstream msg;
            msg << "blocked output " << o << " sent " << env.down[o].held(0) << " cells on " << cc.tx_credits
                << " downstream credits";
            env.error(msg.str());
        }
    }
}

void release_outputs(Env& env, const std::vector<int>& outputs) {
    for (int o : outputs) env.down[o].withhold = false;
}

// Tests

}  // namespace

// Random unicast and multicast from every input, fanouts from fmin to fmax ports
void test_mcast_mix(Env& env, const TestArgs& args) {
    const double load = args.real("load", 0.5);
    const double mcast = args.real("mcast", 0.2);
    const int classes = static_cast<int>(args.number("classes", 1));
    const bool lossy = args.number("lossy", 0) != 0;
    const uint64_t cycles = args.number("cycles", 12000);

    SwitchConfig& config = env.config;
    TrafficSpec spec;
    if (classes == 1) {
        config.class_enable = 0x01;
        config.classes[0].lossless = !lossy;
        config.classes[0].ll_credits = 256;
        // A lossy multicast queue may hold an eighth of the free pool, so admission is reached
        if (lossy) config.classes[0].alpha_exp = -3;
        spec.class_weight = {1, 0, 0, 0, 0, 0, 0, 0};
    } else {
        for (int c = 0; c < kNumClasses; ++c) {
            ClassConfig& cc = config.classes[c];
            cc.lossless = c < 4;
            cc.ll_credits = 120;
            cc.level = c % 4;
            cc.quantum = static_cast<uint32_t>(c + 1);
            cc.tx_credits = 32 + 16 * c;
            if (!cc.lossless) cc.alpha_exp = -2;
        }
        config.classes[3].strict = true;
        config.classes[7].strict = true;
        spec.class_weight.fill(1.0);
    }
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].gap_between = 0.05;
        env.up[p].gap_inside = 0.03;
        env.up[p].link_delay = env.rng.range(0, 8);
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = env.rng.range(2, 32);
    }
    // Ports above the first "up" stay down, and fanouts may name them
    const int up = static_cast<int>(args.number("up", static_cast<uint64_t>(env.ports)));
    env.power_on();
    env.apply_config();
    env.enable_ports(port_range(0, up - 1));

    spec.load = load;
    spec.ports = port_range(0, up - 1);
    spec.mcast_fraction = mcast;
    spec.fanout_min = static_cast<int>(args.number("fmin", 2));
    spec.fanout_max = static_cast<int>(args.number("fmax", 0));
    spec.stray_bits = ~mask_of(spec.ports);
    spec.stray_chance = args.real("stray", 0.0);
    spec.stray_only = args.real("stray_only", 0.0);
    spec.start = env.cycle;
    env.start_traffic(spec);
    env.run(cycles);
    finish_all(env, 400000);
    report(env, args.test.c_str());
    env.require(env.scoreboard.mcast_cells > 0, "no multicast cell was sent");
    env.require(env.scoreboard.mcast_delivered + env.scoreboard.loose_lost > 0 || lossy,
                "no multicast copy was delivered");
}

// A multicast cell for every port while the upper half of the outputs is back-pressured
void test_mcast_half_blocked(Env& env, const TestArgs& args) {
    const uint64_t window = args.number("window", 4000);
    const uint64_t at_once = args.number("at_once", 200);
    directed_setup(env, 256, 8, 32);
    const int half = env.ports / 2;
    const std::vector<int> free_outputs = port_range(0, half - 1);
    const std::vector<int> blocked = port_range(half, env.ports - 1);
    const int input = 0;

    Times times;
    times.attach(env);
    block_outputs(env, blocked, port_range(1, half - 1));

    const uint64_t all = env.make_mcast(input, mask_of(port_range(0, env.ports - 1)), 0);
    std::vector<uint64_t> behind;
    for (int o : blocked)
        for (int k = 0; k < 2; ++k) behind.push_back(env.make_cell(input, o, 0));
    const uint64_t second = env.make_mcast(input, mask_of(blocked), 0);

    // Unicast from the same input and class to the free outputs, as fast as the link takes it
    const uint64_t window_start = env.cycle + 400;
    const uint64_t window_end = window_start + window;
    uint64_t arrived = 0, left = 0, next = 0;
    env.scoreboard.on_expect = [&](const Expected& cell) {
        times.in[cell.key] = cell.arrival;
        if (cell.src == input && !cell.mcast && cell.dest < half && cell.arrival >= window_start &&
            cell.arrival < window_end)
            ++arrived;
    };
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        times.out[{cell.key, cell.dest}] = first;
        if (cell.src == input && !cell.mcast && cell.dest < half && first >= window_start && first < window_end) ++left;
    };
    env.on_cycle.push_back([&] {
        if (env.cycle < window_end && env.up[input].backlog() < 2)
            env.make_cell(input, free_outputs[next++ % free_outputs.size()], 0);
    });
    env.run(window_end - env.cycle);
    env.on_cycle.clear();

    // The free half has its copy at once, the blocked half nothing
    uint64_t worst = 0;
    for (int o : free_outputs) {
        if (!times.seen(all, o)) {
            env.error("copy for free output " + std::to_string(o) + " not delivered while the other half is blocked");
            continue;
        }
        worst = std::max(worst, times.at(all, o) - times.in[all]);
    }
    for (int o : blocked)
        env.require(!times.seen(all, o), "copy delivered to blocked output " + std::to_string(o));
    const double rate_in = static_cast<double>(arrived) / window;
    const double rate_out = static_cast<double>(left) / window;
    std::printf("MEASURE mcast_half_blocked: copies to the free half within %llu cycles of arrival (limit %llu); unicast to the free half %.4f cells/cycle in, %.4f out (%.2f%%)\n",
                static_cast<unsigned long long>(worst), static_cast<unsigned long long>(at_once), rate_in, rate_out,
                rate_in > 0 ? 100.0 * rate_out / rate_in : 0.0);
    env.require(worst <= at_once, "copies to the free half did not leave at once");
    env.require(rate_in >= 0.2, "the input link did not carry the unicast stream (sender held back)");
    env.require(rate_out >= 0.97 * rate_in, "unicast to the free half did not keep flowing");

    const uint64_t released = env.cycle;
    release_outputs(env, blocked);
    finish_all(env);
    for (int o : blocked) {
        env.require(times.seen(all, o) && times.at(all, o) >= released,
                    "copy for blocked output " + std::to_string(o) + " missing after the release");
        env.require(times.at(second, o) > times.at(all, o), "second multicast cell overtook the first");
    }
    for (uint64_t key : behind)
        for (int o : blocked)
            if (times.seen(key, o))
                env.require(times.at(key, o) > times.at(all, o), "unicast cell overtook the multicast cell");
    detach(env);
    report(env, "mcast_half_blocked");
}

// The order cases of the second review: multicast behind a blocked multicast
// cell, and multicast behind a blocked unicast cell
void test_mcast_order_pairs(Env& env, const TestArgs& args) {
    const int rounds = static_cast<int>(args.number("rounds", 3));
    directed_setup(env, 256, 8, 32);
    const int input = 0;
    Times times;
    times.attach(env);

    for (int round = 0; round < rounds; ++round) {
        // M1 for a blocked output, then M2 for 5 and 6, then U for 5
        block_outputs(env, {3}, {1});
        env.run(static_cast<uint64_t>(env.rng.range(0, 7)));
        const uint64_t m1 = env.make_mcast(input, 1u << 3, 0);
        const uint64_t m2 = env.make_mcast(input, (1u << 5) | (1u << 6), 0);
        const uint64_t u = env.make_cell(input, 5, 0);
        env.run(1200);
        // M2 leaves its queue only after M1, and U waits for M2
        env.require(!times.seen(m2, 5) && !times.seen(m2, 6), "M2 left while M1 ahead of it was blocked");
        env.require(!times.seen(u, 5), "U left while M2 ahead of it waited");
        release_outputs(env, {3});
        env.drain(40000, 300);
        env.require(times.seen(m1, 3) && times.seen(m2, 5) && times.seen(m2, 6) && times.seen(u, 5),
                    "a cell of the case M1 M2 U is missing");
        env.require(times.at(m2, 5) < times.at(u, 5), "U left before M2 at output 5");
        env.fail_if_errors();

        // U for 5, then M for 5 and 6, with 5 blocked
        block_outputs(env, {5}, {1});
        env.run(static_cast<uint64_t>(env.rng.range(0, 7)));
        const uint64_t u2 = env.make_cell(input, 5, 0);
        const uint64_t m = env.make_mcast(input, (1u << 5) | (1u << 6), 0);
        env.run(1200);
        env.require(times.seen(m, 6), "copy for output 6 waited for the blocked output 5");
        env.require(!times.seen(m, 5), "copy for blocked output 5 left");
        if (times.seen(m, 6))
            std::printf("INFO round %d case U M: copy for output 6 out %llu cycles after arrival\n", round,
                        static_cast<unsigned long long>(times.at(m, 6) - times.in[m]));
        release_outputs(env, {5});
        env.drain(40000, 300);
        env.require(times.seen(u2, 5) && times.seen(m, 5), "a cell of the case U M is missing");
        env.require(times.at(u2, 5) < times.at(m, 5), "M left before U at output 5");
        env.fail_if_errors();
    }
    finish_all(env, 40000);
    detach(env);
    report(env, "mcast_order_pairs");
}

// Review row 13: M0 for a blocked output, M1 for outputs 2 and up, one unicast
// cell to each of them, then M2 for the same outputs
void test_review_mcast_order(Env& env, const TestArgs& args) {
    const int trials = static_cast<int>(args.number("trials", 2));
    directed_setup(env, 256, 8, 32);
    const int input = 0;
    const std::vector<int> many = port_range(2, env.ports - 1);
    Times times;
    times.attach(env);

    for (int t = 0; t < trials; ++t) {
        block_outputs(env, {1}, {1});
        env.run(static_cast<uint64_t>(env.rng.range(0, 7)));
        env.make_mcast(input, 1u << 1, 0);
        const uint64_t m1 = env.make_mcast(input, mask_of(many), 0);
        std::vector<uint64_t> unicast;
        for (int o : many) unicast.push_back(env.make_cell(input, o, 0));
        const uint64_t m2 = env.make_mcast(input, mask_of(many), 0);
        if (!env.run_until([&] { return env.up[input].idle(); }, 4000))
            throw TestFailure("row 13 cells never left the sender");
        env.run(300);
        // M1 and M2 wait behind M0 in their queue, and every U waits for M1
        size_t early = 0;
        for (size_t k = 0; k < many.size(); ++k)
            early += times.seen(m1, many[k]) + times.seen(m2, many[k]) + times.seen(unicast[k], many[k]);
        if (early) env.error("trial " + std::to_string(t) + ": " + std::to_string(early) +
                             " cells left while M0 ahead of them was blocked");
        release_outputs(env, {1});
        env.drain(40000, 300);

        for (size_t k = 0; k < many.size(); ++k) {
            const int o = many[k];
            const uint64_t u = unicast[k];
            if (!times.seen(m1, o) || !times.seen(u, o) || !times.seen(m2, o)) {
                env.error("output " + std::to_string(o) + ": a cell of M1, U, M2 is missing");
                continue;
            }
            if (!(times.at(m1, o) < times.at(u, o) && times.at(u, o) < times.at(m2, o))) {
                std::ostringstream msg;
                msg << "output " << o << ": order M1 " << times.at(m1, o) << ", U " << times.at(u, o) << ", M2 "
                    << times.at(m2, o) << " is not M1, U, M2";
                env.error(msg.str());
            }
        }
        env.fail_if_errors();
    }
    finish_all(env, 40000);
    detach(env);
    report(env, args.test.c_str());
}

// Review row 14: one input alternates unicast and multicast cells on one output
void test_review_mcast_alternate(Env& env, const TestArgs& args) {
    const double load = args.real("load", 0.95);
    const uint64_t slots = args.number("slots", 2500);
    const uint64_t drain_slots = args.number("drain_slots", 100);
    const uint64_t saturated = args.number("saturated", 4000);
    directed_setup(env, 512, 128, 256);
    const int input = 0, output = 5, other = 6;
    const double slot = env.slot(output);

    // Bernoulli arrivals at the load, cells alternating between unicast and multicast
    bool unicast_turn = true;
    auto next_cell = [&] {
        const uint64_t key = unicast_turn ? env.make_cell(input, output, 0)
                                          : env.make_mcast(input, (1u << output) | (1u << other), 0);
        unicast_turn = !unicast_turn;
        return key;
    };
    std::map<uint64_t, bool> window_cells;
    uint64_t delivered_in_time = 0, delivered_in_window = 0;
    const uint64_t start = env.cycle + 16;
    const uint64_t window_end = start + static_cast<uint64_t>(slots * slot);
    const uint64_t count_end = window_end + static_cast<uint64_t>(drain_slots * slot);
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        if (cell.dest != output) return;
        if (window_cells.count(cell.key) && first < count_end) ++delivered_in_time;
        if (first >= start && first < window_end) ++delivered_in_window;
    };
    double next_slot = static_cast<double>(start);
    env.on_cycle.push_back([&] {
        if (env.cycle >= window_end) return;
        while (next_slot <= static_cast<double>(env.cycle)) {
            next_slot += slot;
            if (env.rng.chance(load)) window_cells[next_cell()] = true;
        }
    });
    env.run(count_end - env.cycle);
    env.on_cycle.clear();
    const double offered = static_cast<double>(window_cells.size());
    const double ratio = offered > 0 ? delivered_in_time / offered : 0.0;
    const double line = 1.0 / slot;
    const double window_rate = delivered_in_window / static_cast<double>(window_end - start);
    std::printf("MEASURE review_mcast_alternate: load %.2f, %llu slots: %.0f cells offered to output %d, %.4f%% delivered within %llu slots after the window; output rate in the window %.4f of line rate (offered %.4f)\n",
                load, static_cast<unsigned long long>(slots), offered, output, 100.0 * ratio,
                static_cast<unsigned long long>(drain_slots), window_rate / line, offered / (window_end - start) / line);
    env.require(ratio >= 0.995, "alternating unicast and multicast delivered below 99.5% of the offered load");
    env.drain(100000, 300);

    // Saturation: the output rate against its line rate
    uint64_t sent = 0;
    const uint64_t sat_start = env.cycle + 1500;
    const uint64_t sat_end = sat_start + saturated;
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        if (cell.dest == output && first >= sat_start && first < sat_end) ++sent;
    };
    env.on_cycle.push_back([&] {
        if (env.cycle < sat_end && env.up[input].backlog() < 4) next_cell();
    });
    env.run(sat_end - env.cycle);
    env.on_cycle.clear();
    const double sat_rate = static_cast<double>(sent) / saturated;
    std::printf("MEASURE review_mcast_alternate: saturated output rate %.5f cells/cycle, %.4f of line rate %.5f\n",
                sat_rate, sat_rate / line, line);
    env.require(sat_rate >= 0.995 * line, "saturated alternation below 99.5% of the line rate");
    finish_all(env);
    detach(env);
    report(env, "review_mcast_alternate");
}

// Lossless multicast to every port with half the outputs back-pressured: a
// credit comes back only for a freed buffer
void test_mcast_lossless_backpressure(Env& env, const TestArgs& args) {
    const int cells = static_cast<int>(args.number("cells", 100));
    const int ll = 128, tx = 8, limit = 32;
    directed_setup(env, ll, tx, limit);
    const int half = env.ports / 2;
    const std::vector<int> blocked = port_range(half, env.ports - 1);
    const std::vector<int> inputs = {0, 1};
    for (int o : blocked) env.down[o].withhold = true;

    for (int k = 0; k < cells; ++k)
        for (int i : inputs) env.make_mcast(i, mask_of(port_range(0, env.ports - 1)), 0);
    // Unicast from other inputs keeps the free half busy meanwhile
    for (int k = 0; k < 40; ++k)
        for (int i = 2; i < half; ++i) env.make_cell(i, env.rng.range(0, half - 1), 0);
    auto sent = [&] {
        for (int i : inputs)
            if (!env.up[i].idle()) return false;
        return true;
    };
    if (!env.run_until(sent, 20000)) throw TestFailure("multicast cells never left their senders");
    env.run(2000);

    // Each blocked output takes at most tx + limit copies, so at least cells - tx - limit
    // cells of each input still have a copy to send and hold their buffer
    const int most = ll - (cells - tx - limit);
    for (int i : inputs) {
        std::printf("MEASURE mcast_lossless_backpressure: input %d holds %d credits, at most %d allowed\n", i,
                    env.up[i].credits(0), most);
        if (env.up[i].credits(0) > most) {
            std::ostringstream msg;
            msg << "input " << i << ": sender holds " << env.up[i].credits(0) << " credits while at least "
                << cells - tx - limit << " of its multicast cells are unsent, so at most " << most << " are allowed";
            env.error(msg.str());
        }
    }
    for (int o : blocked) env.require(env.down[o].held(0) == tx, "blocked output did not use its downstream credits");
    release_outputs(env, blocked);
    finish_all(env);
    report(env, "mcast_lossless_backpressure");
}

// Input 0 sends unicast cells to output 0 and the other inputs multicast cells
// for output 0 alone, in one class and backlogged: the multicast share of
// output 0 is MCAST_WEIGHT / (MCAST_WEIGHT + 1)
void test_mcast_weight(Env& env, const TestArgs& args) {
    const uint64_t window = args.number("window", 5000);
    const double tolerance = args.real("tolerance", 0.02);
    std::vector<int> weights;
    {
        std::istringstream list(args.text("weights", "0:1:3"));
        std::string item;
        while (std::getline(list, item, ':')) weights.push_back(std::stoi(item));
    }
    directed_setup(env, 256, 128, 32);
    const int output = 0, unicast_input = 0;
    const std::vector<int> mcast_inputs = port_range(1, env.ports - 1);

    for (int weight : weights) {
        env.config.mcast_weight = weight;
        env.write(reg::kSchedCtrl, (env.config.starter_qps ? 1u : 0u) |
                                       (static_cast<uint32_t>(env.config.iter_budget) << 4) |
                                       (static_cast<uint32_t>(weight) << 8));
        const uint64_t start = env.cycle + 2000;
        const uint64_t end = start + window;
        uint64_t unicast = 0, mcast = 0;
        env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
            if (cell.dest != output || first < start || first >= end) return;
            ++(cell.mcast ? mcast : unicast);
        };
        env.on_cycle.push_back([&] {
            if (env.cycle >= end) return;
            if (env.up[unicast_input].backlog() < 4) env.make_cell(unicast_input, output, 0);
            for (int i : mcast_inputs)
                if (env.up[i].backlog() < 2) env.make_mcast(i, 1u << output, 0);
        });
        env.run(end - env.cycle);
        env.on_cycle.clear();
        env.scoreboard.on_delivered = nullptr;

        const double total = static_cast<double>(unicast + mcast);
        const double share = total > 0 ? mcast / total : 0.0;
        const double want = weight / (weight + 1.0);
        std::printf("MEASURE mcast_weight: MCAST_WEIGHT %d, output %d sent %.0f cells in %llu cycles, multicast share %.4f, expected %.4f\n",
                    weight, output, total, static_cast<unsigned long long>(window), share, want);
        env.require(total >= 0.97 * window / env.slot(output), "output not saturated");
        if (weight == 0)
            env.require(mcast == 0, "multicast cells took output 0 from backlogged unicast at weight 0");
        else
            env.require(std::fabs(share - want) <= tolerance,
                        "multicast share off MCAST_WEIGHT / (MCAST_WEIGHT + 1) at weight " + std::to_string(weight));
        env.drain(100000, 300);
    }
    finish_all(env);
    report(env, "mcast_weight");
}

}  // namespace mcq
