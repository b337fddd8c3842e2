// Directed cases of the design review that no other test builds
#include <algorithm>
#include <cstdio>
#include <map>
#include <sstream>
#include <utility>

#include "env.h"
#include "tests.h"

namespace mcq {

namespace {

std::vector<int> all_ports(Env& env) {
    std::vector<int> list;
    for (int p = 0; p < env.ports; ++p) list.push_back(p);
    return list;
}

void set_oq_limit(Env& env, int cls, int limit) {
    env.config.classes[cls].oq_limit = limit;
    env.write(reg::class_base(cls) + reg::kOqLimit, static_cast<uint32_t>(limit));
}

void bring_up_all(Env& env, int credit_delay_max) {
    for (auto& port : env.config.ports) port.rate_inc = reg::kRate200;
    for (int p = 0; p < env.ports; ++p) {
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = credit_delay_max;
    }
    env.power_on();
    env.apply_config();
    env.enable_ports(all_ports(env));
}

void finish_all(Env& env, uint64_t drain_limit) {
    env.drain(drain_limit);
    env.finish_scoreboard();
    env.check_counters();
    env.check_credits_restored();
}

// First beat out of every copy, by cell and output
struct Departures {
    std::map<std::pair<uint64_t, int>, uint64_t> out;
    void attach(Env& env) {
        env.scoreboard.on_delivered = [this](const Expected& cell, uint64_t first) { out[{cell.key, cell.dest}] = first; };
    }
    bool seen(uint64_t key, int port) const { return out.count({key, port}) != 0; }
    uint64_t at(uint64_t key, int port) const {
        auto found = out.find({key, port});
        return found == out.end() ? ~0ull : found->second;
    }
};

}  // namespace

// Review row 1: with the queue-proportional starter, single-cell VOQs for
// every output while two outputs hold a whole output queue behind withheld
// downstream credits. A matched cell for a full output has no room, so it
// would be lost or overflow the queue.
void test_review_qps_full_oq(Env& env, const TestArgs& args) {
    const int rounds = static_cast<int>(args.number("rounds", 6));
    const int tx = 8;
    SwitchConfig& config = env.config;
    config.class_enable = 0x01;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 512;
    config.classes[0].tx_credits = tx;
    config.classes[0].oq_limit = 256;
    bring_up_all(env, 8);

    // Full output queues at two outputs, filled from inputs that never send to them later
    const std::vector<int> full = {2 % env.ports, 5 % env.ports};
    const std::vector<int> fill_inputs = {6 % env.ports, 7 % env.ports};
    for (int o : full) env.down[o].withhold = true;
    const int fill = 256 + tx;
    for (int k = 0; k < fill; ++k)
        for (size_t n = 0; n < full.size(); ++n) env.make_cell(fill_inputs[n], full[n], 0);
    auto fill_sent = [&] {
        for (int p : fill_inputs)
            if (!env.up[p].idle()) return false;
        return true;
    };
    if (!env.run_until(fill_sent, 30000)) throw TestFailure("fill cells never left their senders");
    env.run(1500);
    for (int o : full)
        env.require(env.down[o].held(0) == tx, "full output " + std::to_string(o) + " did not spend its credits");
    env.fail_if_errors();

    // Bursts of single cells, four outputs per input, the full ones among them
    std::map<int, int> to_full;
    for (int round = 0; round < rounds; ++round) {
        for (int p = 0; p < env.ports; ++p) {
            if (std::find(fill_inputs.begin(), fill_inputs.end(), p) != fill_inputs.end()) continue;
            std::vector<int> outs;
            outs.push_back(full[static_cast<size_t>(env.rng.range(0, 1))]);
            while (outs.size() < 4) {
                const int o = env.rng.range(0, env.ports - 1);
                if (std::find(outs.begin(), outs.end(), o) == outs.end()) outs.push_back(o);
            }
            for (int o : outs) {
                env.make_cell(p, o, 0);
                if (std::find(full.begin(), full.end(), o) != full.end()) ++to_full[o];
            }
        }
        env.run(static_cast<uint64_t>(env.rng.range(40, 200)));
    }
    env.run(2000);

    // Only the cells for the full outputs are left, and nothing more reached their downstream
    size_t waiting = 0;
    for (auto& entry : to_full) waiting += static_cast<size_t>(entry.second);
    for (int o : full) env.require(env.down[o].held(0) == tx, "full output " + std::to_string(o) + " sent beyond its credits");
    std::printf("MEASURE review_qps_full_oq: %zu cells pending while %zu single cells wait for the full outputs\n",
                env.scoreboard.pending(), waiting);
    env.require(env.scoreboard.pending() == waiting + 2 * static_cast<size_t>(256),
                "cells pending while the outputs are full differ from those for the full outputs");

    for (int o : full) env.down[o].withhold = false;
    finish_all(env, 200000);
}

// Review row 3: one input holds multicast heads in two classes, X for output
// a and Y for output b, while another input has a unicast cell for b. Both
// classes are held by a zero OQ_LIMIT and released together, so the late fill
// meets them in one matching. The checkers bound into the design judge the
// matching; here every copy must arrive, in order, and none twice.
void test_review_mcast_two_classes(Env& env, const TestArgs& args) {
    const int trials = static_cast<int>(args.number("trials", 40));
    SwitchConfig& config = env.config;
    config.class_enable = 0x03;
    for (int c = 0; c < 2; ++c) {
        config.classes[c].lossless = true;
        config.classes[c].ll_credits = 256;
    }
    bring_up_all(env, 8);
    Departures times;
    times.attach(env);

    uint64_t spread_sum = 0, worst = 0;
    for (int t = 0; t < trials; ++t) {
        set_oq_limit(env, 0, 0);
        set_oq_limit(env, 1, 0);
        env.run(8);
        const int input = env.rng.range(0, env.ports - 1);
        const int other = (input + env.rng.range(1, env.ports - 1)) % env.ports;
        const int a = env.rng.range(0, env.ports - 1);
        int b = env.rng.range(0, env.ports - 1);
        while (b == a) b = env.rng.range(0, env.ports - 1);
        const int first_class = env.rng.range(0, 1);
        uint32_t extra_a = 0, extra_b = 0;
        if (env.rng.chance(0.5)) extra_a = 1u << env.rng.range(0, env.ports - 1);
        if (env.rng.chance(0.5)) extra_b = 1u << env.rng.range(0, env.ports - 1);
        const uint64_t x = env.make_mcast(input, (1u << a) | extra_a, first_class);
        const uint64_t y = env.make_mcast(input, (1u << b) | extra_b, 1 - first_class);
        const uint64_t u = env.make_cell(other, b, env.rng.range(0, 1));
        // Sometimes a second input competes for output a too
        if (env.rng.chance(0.5)) env.make_mcast((other + 1) % env.ports, (1u << a) | (1u << b), env.rng.range(0, 1));
        env.run_until([&] { return env.senders_idle(); }, 2000);
        env.run(40);
        env.require(!times.seen(x, a) && !times.seen(y, b) && !times.seen(u, b), "a held cell left before the release");

        const uint64_t released = env.cycle;
        set_oq_limit(env, 0, 256);
        set_oq_limit(env, 1, 256);
        env.drain(20000, 300);
        env.require(times.seen(x, a) && times.seen(y, b) && times.seen(u, b), "a cell of the two-class case is missing");
        const uint64_t last = std::max({times.at(x, a), times.at(y, b), times.at(u, b)});
        spread_sum += last - released;
        worst = std::max(worst, last - released);
        env.fail_if_errors();
    }
    std::printf("MEASURE review_mcast_two_classes: last of X, Y, U out %.1f cycles after the second release on average, worst %llu\n",
                static_cast<double>(spread_sum) / trials, static_cast<unsigned long long>(worst));
    finish_all(env, 40000);
    env.scoreboard.on_delivered = nullptr;
}

// Review row 4: multicast cells through an input whose free list is nearly
// empty, so a freed buffer is handed out again within a few cells. A buffer
// freed before its last copy is read out carries the next cell's payload,
// which the scoreboard sees. Class 1 holds almost every buffer of input 0
// behind a zero OQ_LIMIT, and class 0 has a reserve of only a few cells.
void test_review_mcast_free_list(Env& env, const TestArgs& args) {
    const uint64_t cycles = args.number("cycles", 12000);
    const int small = static_cast<int>(args.number("reserve", 4));
    const int held = 1016 - small;
    const int input = 0;
    SwitchConfig& config = env.config;
    config.class_enable = 0x03;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = small;
    config.classes[0].tx_credits = 32;
    config.classes[1].lossless = true;
    config.classes[1].ll_credits = held;
    config.classes[1].oq_limit = 0;
    bring_up_all(env, 24);

    for (int k = 0; k < held; ++k) env.make_cell(input, env.rng.range(0, env.ports - 1), 1);
    if (!env.run_until([&] { return env.up[input].idle(); }, 20000)) throw TestFailure("held cells never left the sender");
    env.run(200);
    env.require(env.up[input].credits(1) == 0, "the held class did not spend its reserve");
    env.require(env.scoreboard.pending() == static_cast<size_t>(held), "a held cell left while its class was held");

    // Multicast from input 0 as fast as its few credits allow, unicast beside it from the others
    uint64_t mcast_made = 0;
    const uint64_t end = env.cycle + cycles;
    env.on_cycle.push_back([&] {
        if (env.cycle >= end) return;
        if (env.up[input].backlog() < 2) {
            uint32_t fanout = 0;
            const int size = env.rng.range(2, env.ports);
            while (__builtin_popcount(fanout) < size) fanout |= 1u << env.rng.range(0, env.ports - 1);
            env.make_mcast(input, fanout, 0);
            ++mcast_made;
        }
        for (int p = 1; p < env.ports; ++p)
            if (env.up[p].backlog() < 1 && env.rng.chance(0.05)) env.make_cell(p, env.rng.range(0, env.ports - 1), 0);
    });
    env.run(end - env.cycle);
    env.on_cycle.clear();
    std::printf("MEASURE review_mcast_free_list: %llu multicast cells through a reserve of %d with %d buffers held\n",
                static_cast<unsigned long long>(mcast_made), small, held);
    env.require(mcast_made > cycles / 200, "too few multicast cells passed the small reserve");

    set_oq_limit(env, 1, 256);
    finish_all(env, 400000);
}

// Review row 16: a unicast cell blocks behind a multicast cell of its input
// and class in the same cycle as the claim that releases it. We sweep the
// unicast cell's arrival over every cycle offset from the multicast cell, with
// the claim itself delayed by other traffic, so one of the trials lands on the
// coincidence. A missed release leaves the unicast cell in its VOQ for ever.
void test_mcast_claim_coincidence(Env& env, const TestArgs& args) {
    const int offsets = static_cast<int>(args.number("offsets", 64));
    const int repeats = static_cast<int>(args.number("repeats", 2));
    SwitchConfig& config = env.config;
    config.class_enable = 0x01;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 256;
    bring_up_all(env, 4);
    Departures times;
    times.attach(env);

    const int input = 0;
    const int a = 5 % env.ports, b = 6 % env.ports;
    uint64_t trials = 0;
    for (int r = 0; r < repeats; ++r) {
        for (int offset = 0; offset < offsets; ++offset) {
            // Cells of other inputs for output b move the claim by a few matchings
            const int competitors = env.rng.range(0, 3);
            for (int k = 0; k < competitors; ++k) env.make_cell(1 + k % (env.ports - 1), b, 0);
            const uint64_t m = env.make_mcast(input, (1u << a) | (1u << b), 0);
            env.run(static_cast<uint64_t>(offset));
            const uint64_t u = env.make_cell(input, b, 0);
            if (!env.run_until([&] { return times.seen(u, b); }, 3000)) {
                std::ostringstream msg;
                msg << "offset " << offset << ": the unicast cell behind the multicast cell never left (multicast copy "
                    << (times.seen(m, b) ? "delivered" : "missing") << ")";
                throw TestFailure(msg.str());
            }
            env.require(times.at(m, b) < times.at(u, b), "unicast cell overtook the multicast cell at output b");
            env.drain(4000, 100);
            ++trials;
        }
    }
    std::printf("MEASURE mcast_claim_coincidence: %llu trials over %d offsets, every unicast cell released\n",
                static_cast<unsigned long long>(trials), offsets);
    finish_all(env, 40000);
    env.scoreboard.on_delivered = nullptr;
}

}  // namespace mcq
