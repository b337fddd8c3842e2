// Scheduler tests: starter mode and iteration budget under traffic
#include <cstdio>
#include <vector>

#include "env.h"
#include "tests.h"

namespace mcq {

// Runs a test body in the starter mode given by +starter (rr or qps)
std::function<void(Env&, const TestArgs&)> with_starter(std::function<void(Env&, const TestArgs&)> body) {
    return [body](Env& env, const TestArgs& args) {
        const std::string mode = args.text("starter", "rr");
        if (mode != "rr" && mode != "qps") throw TestFailure("+starter must be rr or qps, not " + mode);
        env.config.starter_qps = mode == "qps";
        std::printf("INFO starter %s\n", mode == "qps" ? "queue-proportional" : "round-robin");
        body(env, args);
    };
}

// Uniform traffic in eight classes at a high load while SCHED_CTRL takes a
// new starter mode and iteration budget every few matchings, clamped values
// included. Every matching keeps the settings of its snapshot, so the
// scoreboard and the bound checkers must see no lost, duplicated or reordered
// cell and no invalid or non-maximal matching.
void test_sched_mode_change(Env& env, const TestArgs& args) {
    const double load = args.real("load", 0.9);
    const uint64_t cycles = args.number("cycles", 12000);

    SwitchConfig& config = env.config;
    for (int c = 0; c < kNumClasses; ++c) {
        config.classes[c].lossless = c < 4;
        config.classes[c].ll_credits = 120;
        config.classes[c].level = c % 4;
    }
    std::vector<int> ports;
    for (int p = 0; p < env.ports; ++p) {
        ports.push_back(p);
        config.ports[p].rate_inc = reg::kRate200;
        env.up[p].gap_between = 0.05;
        env.up[p].gap_inside = 0.03;
        env.down[p].credit_delay_max = env.rng.range(2, 24);
    }
    env.power_on();
    env.apply_config();
    env.enable_ports(ports);

    TrafficSpec spec;
    spec.load = load;
    spec.ports = ports;
    spec.class_weight.fill(1.0);
    spec.start = env.cycle;
    env.start_traffic(spec);

    uint64_t writes = 0;
    uint64_t qps_writes = 0;
    std::vector<uint64_t> per_budget(8, 0);
    const uint64_t end = env.cycle + cycles;
    while (env.cycle < end) {
        const uint32_t budget = static_cast<uint32_t>(env.rng.range(0, 7));
        const uint32_t qps = static_cast<uint32_t>(env.rng.range(0, 1));
        env.write(reg::kSchedCtrl, qps | (budget << 4) | (1u << 8));
        ++writes;
        qps_writes += qps;
        ++per_budget[budget];
        env.run(static_cast<uint64_t>(env.rng.range(1, 60)));
    }
    env.drain(400000);
    env.finish_scoreboard();
    env.check_counters();
    env.check_credits_restored();
    std::printf("INFO %llu SCHED_CTRL writes, %llu queue-proportional, budgets 0 to 7:", static_cast<unsigned long long>(writes),
                static_cast<unsigned long long>(qps_writes));
    for (uint64_t n : per_budget) std::printf(" %llu", static_cast<unsigned long long>(n));
    std::printf(", cells delivered %llu\n", static_cast<unsigned long long>(env.scoreboard.total_delivered));
    env.require(env.scoreboard.total_delivered > cycles / 8, "too few cells delivered to exercise the settings");
}

}  // namespace mcq
