#include <algorithm>
#include <cstdio>
#include <sstream>

#include "env.h"
#include "tests.h"

namespace mcq {

namespace {

struct RegisterReset {
    uint32_t addr;
    uint32_t value;
};

std::vector<RegisterReset> reset_values(int ports) {
    std::vector<RegisterReset> list = {
        {reg::kId, 0x4D435131},
        {reg::kParams, static_cast<uint32_t>(ports) | (8u << 8) | (1024u << 16)},
        {reg::kClassEnable, 0xFF},
        {reg::kSchedCtrl, (4u << 4) | (1u << 8)},
        {reg::kPortUpMin, 64},
        {reg::kConfigStatus, 0},
        {reg::kIrqStatus, 0},
        {reg::kIrqEnable, 0},
    };
    for (int c = 0; c < kNumClasses; ++c) {
        const uint32_t base = reg::class_base(c);
        list.push_back({base + reg::kClassCtrl, 0});
        list.push_back({base + reg::kQuantum, 1});
        list.push_back({base + reg::kAdmit, 0x10});
        list.push_back({base + reg::kLlCredits, 64});
        list.push_back({base + reg::kOqLimit, 256});
        list.push_back({base + reg::kTxCredits, 128});
    }
    for (int p = 0; p < ports; ++p) {
        const uint32_t base = reg::port_base(p);
        list.push_back({base + reg::kPortCtrl, 0});
        list.push_back({base + reg::kRateInc, 0x10000});
        list.push_back({base + reg::kClassMap, reg::kIdentityMap});
        // DISABLED once the disable sequence that follows preset_n has ended
        list.push_back({base + reg::kPortStatus, 0x4});
    }
    return list;
}

void pause_senders(Env& env, bool paused) {
    for (auto& u : env.up) u.paused = paused;
}

// Lets the links go quiet so that no cell straddles the reset edge
void quiet_links(Env& env) {
    pause_senders(env, true);
    env.run(40);
}

// With a hot output, half of every input's cells go to port 0, which then
// holds a backlog that keeps unicast issues going well past the 40 quiet
// cycles before a reset
void traffic_on(Env& env, double mcast, bool hot_output = false) {
    TrafficSpec spec;
    spec.load = 0.5;
    for (int p = 0; p < env.ports; ++p) spec.ports.push_back(p);
    if (hot_output) {
        spec.dest_weight.assign(env.ports, 1.0);
        spec.dest_weight[0] = env.ports - 1;
    }
    spec.class_weight = {1, 1, 1, 1, 0, 0, 0, 0};
    spec.mcast_fraction = mcast;
    spec.fanout_min = 2;
    spec.start = env.cycle;
    env.start_traffic(spec);
}

// A probe cell whose first beat reaches the pins in the next cycle
void probe_next_cycle(Env& env, int port, int header_class) {
    env.up[port].paused = false;
    env.up[port].send_while_down = true;
    env.make_cell(port, (port + 1) % env.ports, header_class);
}

void check_port_up_rise(Env& env, uint64_t fall, uint64_t reset_end, const char* which) {
    const uint64_t all = env.ports >= 64 ? ~0ull : (1ull << env.ports) - 1;
    uint64_t rise = 0;
    if (!env.run_until([&] { return env.up_mask() == all; }, 2000))
        throw TestFailure(std::string("port_up did not return after ") + which);
    rise = env.cycle - 1;
    const uint64_t low = rise - reset_end;
    std::printf("MEASURE resets: after %s, port_up fell at cycle %llu, the reset ended at %llu, port_up rose at %llu: "
                "%llu cycles after the end, %llu after the fall (PORT_UP_MIN %d)\n",
                which, static_cast<unsigned long long>(fall), static_cast<unsigned long long>(reset_end),
                static_cast<unsigned long long>(rise), static_cast<unsigned long long>(low),
                static_cast<unsigned long long>(rise - fall), env.config.port_up_min);
    // Time in reset counts toward the minimum low time, so it is measured
    // from the fall, and the port must rise promptly once both conditions hold
    const uint64_t min_low = static_cast<uint64_t>(env.config.port_up_min);
    const uint64_t due = std::max(fall + min_low, reset_end);
    env.require(rise - fall >= min_low, std::string("port_up low for less than PORT_UP_MIN after ") + which);
    env.require(rise <= due + 8, std::string("port_up rose more than 8 cycles late after ") + which);
}

}  // namespace

void test_resets(Env& env, const TestArgs& args) {
    const uint64_t cycles = args.number("cycles", 3000);
    const double mcast = args.real("mcast", 0.0);
    const int probe = 0;

    SwitchConfig& config = env.config;
    config.class_enable = 0x1F;
    for (int c = 0; c < 4; ++c) config.classes[c].lossless = true;
    config.port_up_min = 100;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].gap_between = 0.05;
        env.up[p].gap_inside = 0.03;
        env.up[p].link_delay = p == probe ? 0 : env.rng.range(0, 12);
        env.down[p].credit_delay_max = env.rng.range(2, 24);
    }
    env.up[probe].gap_between = 0.0;
    env.up[probe].gap_inside = 0.0;
    const SwitchConfig saved = config;

    std::vector<int> all;
    for (int p = 0; p < env.ports; ++p) all.push_back(p);
    env.power_on();
    env.apply_config();
    env.enable_ports(all);

    // Core reset in mid-traffic, with credits held on both sides
    traffic_on(env, mcast);
    env.run(cycles);
    quiet_links(env);
    std::printf("INFO rst_n asserted at cycle %llu\n", static_cast<unsigned long long>(env.cycle));
    env.rst_n = false;
    env.run_until([&] { return env.core_in_reset(); }, 4);
    env.scoreboard.loosen_pending();
    env.run_until([&] { return env.up_mask() == 0; }, 4);
    const uint64_t fall = env.cycle - 1;
    env.require(env.up_mask() == 0, "port_up still high with the core in reset");

    const uint64_t hold = static_cast<uint64_t>(env.rng.range(60, 100));
    env.on_cycle.push_back([&] {
        if (env.core_in_reset() && env.up_mask() != 0) env.error("port_up high during rst_n");
    });
    env.run(hold / 2);
    // Beats in reset are ignored and not counted
    probe_next_cycle(env, 1, 4);
    env.run(hold / 2);
    env.on_cycle.clear();

    env.rst_n = true;
    env.run(Env::kResetLatency);
    const uint64_t reset_end = env.cycle;
    probe_next_cycle(env, probe, 4);
    env.apb.idle_chance = 0.0;
    env.require(env.read(reg::kPortUpMin) == 100, "PORT_UP_MIN lost its value over rst_n");
    env.apb.idle_chance = 0.3;
    env.up[probe].send_while_down = false;
    env.up[1].send_while_down = false;
    check_port_up_rise(env, fall, reset_end, "rst_n");
    pause_senders(env, false);
    env.run(cycles);
    env.drain(400000);
    env.finish_scoreboard();
    env.check_counters(false);
    env.check_credits_restored();
    std::printf("INFO rst_n: %llu cells in flight at the reset were lost, %llu had left before it\n",
                static_cast<unsigned long long>(env.scoreboard.loose_lost),
                static_cast<unsigned long long>(env.scoreboard.loose_delivered));

    // Register reset in mid-traffic
    traffic_on(env, mcast, true);
    env.run(cycles);
    env.traffic.reset();
    quiet_links(env);
    const uint64_t lost_before = env.scoreboard.loose_lost;
    const uint64_t left_before = env.scoreboard.loose_delivered;
    std::printf("INFO preset_n asserted at cycle %llu\n", static_cast<unsigned long long>(env.cycle));
    env.preset_n = false;
    env.run_until([&] { return env.register_reset(); }, 4);
    // Every port runs the disable sequence when preset_n ends and counts what
    // it discards from zero, at the input or the output queue of each cell
    std::vector<Expected> in_flight;
    env.scoreboard.drop_pending_if([&](const Expected& cell) {
        in_flight.push_back(cell);
        return false;
    }, "");
    env.scoreboard.loosen_pending();
    env.apb.idle_chance = 0.0;
    env.apb.start(reg::kPortUpMin, false, 0);
    env.run(static_cast<uint64_t>(env.rng.range(40, 80)));
    env.require(env.apb.busy(), "APB transfer completed while preset_n was asserted");
    env.require(env.up_mask() == 0, "port_up high after preset_n");

    std::printf("INFO preset_n released at cycle %llu\n", static_cast<unsigned long long>(env.cycle));
    env.preset_n = true;
    env.run(Env::kResetLatency);
    env.model.register_reset();
    env.scoreboard.reset_counts();
    for (const auto& cell : in_flight) {
        ++env.model.flush_slack[cell.src][cell.cls];
        if (cell.dest != cell.src) ++env.model.flush_slack[cell.dest][cell.cls];
    }
    config = SwitchConfig(env.ports);
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].lossless.fill(false);
        env.up[p].reserve.fill(0);
        env.down[p].tx_credits.fill(128);
    }
    probe_next_cycle(env, probe, 4);
    if (!env.run_until([&] { return !env.apb.busy(); }, 200))
        throw TestFailure("APB transfer pending over preset_n never completed");
    env.require(env.apb.rdata() == 64 && !env.apb.error(), "pending read after preset_n did not return the reset value");
    env.apb.idle_chance = 0.3;
    env.up[probe].send_while_down = false;

    for (const auto& r : reset_values(env.ports)) {
        uint32_t seen = env.read(r.addr);
        if ((r.addr & 0x1F) == reg::kPortStatus && r.addr >= reg::port_base(0))
            for (int k = 0; k < 200 && seen != r.value; ++k) {
                env.run(20);
                seen = env.read(r.addr);
            }
        if (seen != r.value) {
            std::ostringstream msg;
            msg << "after preset_n register 0x" << std::hex << r.addr << " reads 0x" << seen << ", reset value 0x"
                << r.value;
            env.error(msg.str());
        }
    }
    env.require(env.up_mask() == 0, "a port came up after preset_n");
    env.check_counters(true);

    // Configure again and run new traffic
    config = saved;
    for (auto& port : config.ports) port.enable = false;
    env.apply_config();
    env.enable_ports(all);
    pause_senders(env, false);
    traffic_on(env, mcast);
    env.run(cycles);
    env.drain(400000);
    env.finish_scoreboard();
    env.check_counters(false);
    env.check_credits_restored();
    std::printf("INFO preset_n: of the cells in flight, %llu were lost and %llu left after the ports were enabled again\n",
                static_cast<unsigned long long>(env.scoreboard.loose_lost - lost_before),
                static_cast<unsigned long long>(env.scoreboard.loose_delivered - left_before));
}

}  // namespace mcq
