// Steps shared by the port, lossless and memory-error tests
#pragma once

#include <cstdint>
#include <cstdio>
#include <sstream>
#include <string>
#include <vector>

#include "env.h"
#include "regmap.h"

namespace mcq {
namespace steps {

// A cycle that never came
constexpr uint64_t kNever = ~0ull;

// A register write takes effect in the units within four cycles of its completion
constexpr uint64_t kWriteEffect = 4;

inline uint64_t port_bit(int p) { return 1ull << p; }

inline uint64_t port_mask_of(const std::vector<int>& ports) {
    uint64_t mask = 0;
    for (int p : ports) mask |= port_bit(p);
    return mask;
}

inline std::vector<int> ports_except(const Env& env, uint64_t excluded) {
    std::vector<int> list;
    for (int p = 0; p < env.ports; ++p)
        if (!((excluded >> p) & 1)) list.push_back(p);
    return list;
}

inline void disable_port(Env& env, int port) {
    env.config.ports[port].enable = false;
    env.write(reg::port_base(port) + reg::kPortCtrl, 0);
}

// Reads PORT_STATUS until it shows DISABLED alone, for at most `limit` cycles
inline bool wait_disabled(Env& env, int port, uint64_t limit) {
    const uint64_t end = env.cycle + limit;
    while (env.cycle < end)
        if (env.read(reg::port_base(port) + reg::kPortStatus) == reg::kPortStatusDisabled) return true;
    return false;
}

inline void set_links(Env& env, double gap_between, double gap_inside, int max_delay) {
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].gap_between = gap_between;
        env.up[p].gap_inside = gap_inside;
        env.up[p].link_delay = max_delay > 0 ? env.rng.range(0, max_delay) : 0;
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = env.rng.range(2, 16);
    }
}

inline void bring_up(Env& env, const std::vector<int>& ports) {
    env.power_on();
    env.apply_config();
    env.enable_ports(ports);
}

inline void set_oq_limit(Env& env, int cls, int limit) {
    env.config.classes[cls].oq_limit = limit;
    env.write(reg::class_base(cls) + reg::kOqLimit, static_cast<uint32_t>(limit));
}

inline void background(Env& env, const std::vector<int>& ports, double load, const std::array<double, kNumClasses>& mix) {
    TrafficSpec spec;
    spec.load = load;
    spec.ports = ports;
    spec.class_weight = mix;
    spec.start = env.cycle;
    env.start_traffic(spec);
}

// Bernoulli sources at the given inputs, each cell to one of `dests` drawn uniformly
inline void traffic_between(Env& env, const std::vector<int>& inputs, const std::vector<int>& dests, double load,
                            const std::array<double, kNumClasses>& mix) {
    TrafficSpec spec;
    spec.load = load;
    spec.ports = inputs;
    spec.class_weight = mix;
    spec.start = env.cycle;
    std::vector<double> slots;
    for (int p : inputs) slots.push_back(env.slot(p));
    Env* e = &env;
    env.traffic.reset(new Traffic(spec, slots, env.rng.next(), [e, dests](int src, int, bool, uint32_t, int cls, uint64_t) {
        e->make_cell(src, dests[e->rng.below(static_cast<uint32_t>(dests.size()))], cls);
    }));
}

// The upstream of a port has sent every cell it holds in these classes
inline bool classes_sent(const Env& env, int port, uint32_t class_mask) {
    for (int c = 0; c < kNumClasses; ++c)
        if (((class_mask >> c) & 1) && env.up[port].head_key(c) != 0) return false;
    return true;
}

inline void wait_classes_sent(Env& env, uint32_t class_mask, uint64_t limit) {
    auto all_sent = [&] {
        for (int p = 0; p < env.ports; ++p)
            if (!classes_sent(env, p, class_mask)) return false;
        return true;
    };
    if (!env.run_until(all_sent, limit)) throw TestFailure("senders did not send the cells that fill the queues");
}

inline void finish(Env& env, uint64_t drain_limit = 400000, bool exact_tx = true) {
    env.drain(drain_limit);
    env.finish_scoreboard();
    env.check_counters(exact_tx);
    env.check_credits_restored();
}

inline void report_cells(Env& env) {
    uint64_t missing = 0;
    for (auto& row : env.scoreboard.missing)
        for (auto n : row) missing += n;
    std::printf("INFO cells delivered %llu, congestion drops %llu, cycles %llu\n",
                static_cast<unsigned long long>(env.scoreboard.total_delivered),
                static_cast<unsigned long long>(missing), static_cast<unsigned long long>(env.cycle));
}

// Compares one counter of every port and class with the model in one pass
inline void check_class_counter(Env& env, int k, const char* name) {
    for (int p = 0; p < env.ports; ++p) {
        for (int c = 0; c < kNumClasses; ++c) {
            const uint64_t want = env.model.predicted.per_class[p][c][k];
            const uint64_t seen = env.read_counter(reg::class_counter(p, c, k));
            if (seen == want) continue;
            std::ostringstream msg;
            msg << name << " of port " << p << " class " << c << ": expected " << want << ", read " << seen;
            env.error(msg.str());
        }
    }
}

}  // namespace steps
}  // namespace mcq
