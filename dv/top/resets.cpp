#include <algorithm>
#include <cstdio>
#include <sstream>
#include <string>

#include "env.h"
#include "test_steps.h"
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

enum class AccessKind { read_register, read_constant, read_counter, read_unmapped, write_register, write_unmapped };

struct Access {
    const char* name;
    AccessKind kind;
    uint32_t addr;
    bool write;
    bool unmapped;
};

// One transfer, with psel first high in `setup`, against a register reset that
// reaches the units in cycle `first` and lasts `length` cycles there
struct PendingTrial {
    uint64_t setup = 0;
    uint64_t first = 0;
    uint64_t length = 0;
    uint64_t done = 0;
    bool pending_at_first = false;
    bool access_at_first = false;
    uint64_t error_while_waiting = 0;
    uint32_t rdata = 0;
    bool slverr = false;
};

std::string access_text(const Access& access, const PendingTrial& trial) {
    std::ostringstream text;
    text << access.name << " (psel from cycle " << trial.setup << ", register reset in the units from cycle "
         << trial.first << " for " << trial.length << (trial.length == 1 ? " cycle" : " cycles") << ")";
    return text.str();
}

PendingTrial run_pending_trial(Env& env, const Access& access, uint32_t wdata, int offset, uint64_t length) {
    PendingTrial trial;
    trial.setup = env.cycle + 8;
    trial.first = static_cast<uint64_t>(static_cast<int64_t>(trial.setup) + offset);
    trial.length = length;
    const uint64_t pin = trial.first - Env::kResetLatency;
    const uint64_t last = trial.first + length - 1;
    const uint64_t limit = last + 5000;

    bool done = false;
    while (!done || env.cycle <= last) {
        const uint64_t now = env.cycle;
        if (now > limit) throw TestFailure(access_text(access, trial) + ": the transfer never completed");
        if (now == pin) env.preset_n = false;
        if (now == pin + length) env.preset_n = true;
        if (now == trial.setup) env.apb.start(access.addr, access.write, wdata);
        env.step();

        const ApbPins& driven = env.apb.driven();
        const bool ready = env.apb.seen_pready();
        const bool in_reset = now >= trial.first && now <= last;
        if (in_reset != env.register_reset())
            throw TestFailure("the testbench's register reset disagrees with the reset latency");
        if (in_reset && ready) {
            std::ostringstream msg;
            msg << access_text(access, trial) << ": pready high in cycle " << now << ", "
                << now - trial.first << " cycles after the register reset reached the units";
            env.error(msg.str());
        }
        if (in_reset && !ready && env.apb.seen_pslverr()) ++trial.error_while_waiting;
        if (now == trial.first) {
            trial.pending_at_first = driven.psel;
            trial.access_at_first = driven.psel && driven.penable;
        }
        if (!done && driven.psel && driven.penable && ready) {
            done = true;
            trial.done = now;
            trial.rdata = env.apb.rdata();
            trial.slverr = env.apb.error();
        }
    }
    return trial;
}

// The testbench's view of the registers once preset_n has ended
void forget_registers(Env& env) {
    env.model.register_reset();
    env.scoreboard.reset_counts();
    env.config = SwitchConfig(env.ports);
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

// APB transfers under way when a register reset reaches the units. The
// reset holds pready low in every cycle in which the units see it, from
// kResetLatency cycles after preset_n falls to kResetLatency cycles after it
// rises. A transfer completing before that ends normally, and one still
// pending completes normally once the reset has ended, against the reset
// values. The reset is placed on every cycle of a transfer that has not yet
// completed, and one cycle either side.
void test_apb_register_reset(Env& env, const TestArgs& args) {
    const int down_port = 2;
    const uint32_t id = 0x4D435131;
    const uint32_t quantum = reg::class_base(3) + reg::kQuantum;
    const std::vector<Access> accesses = {
        {"read of PORT_UP_MIN", AccessKind::read_register, reg::kPortUpMin, false, false},
        {"read of ID", AccessKind::read_constant, reg::kId, false, false},
        {"read of DISABLED_DROPS", AccessKind::read_counter, reg::port_counter(down_port, reg::kDisabledDrops), false,
         false},
        {"read of an unmapped address", AccessKind::read_unmapped, 0x0018, false, true},
        {"write of QUANTUM", AccessKind::write_register, quantum, true, false},
        {"write of an unmapped address", AccessKind::write_unmapped, 0x0030, true, true},
    };
    // Reset lengths at the units, and optionally one access alone by its index and one offset
    std::vector<uint64_t> lengths;
    std::istringstream length_list(args.text("lengths", "1:2:3:70"));
    for (std::string item; std::getline(length_list, item, ':');) lengths.push_back(std::stoull(item));
    const int only = static_cast<int>(args.number("access", 99));
    const int only_offset = static_cast<int>(args.number("offset", 99));

    env.power_on();
    env.apply_config();
    env.apb.idle_chance = 0.0;
    env.up[down_port].send_while_down = true;

    auto non_reset_value = [&](uint32_t reset_value) {
        uint32_t value = reset_value;
        while (value == reset_value) value = static_cast<uint32_t>(env.rng.range(2, 0xFFFF));
        return value;
    };

    // Cells into the port that is down, so that DISABLED_DROPS reads above zero before each reset
    auto count_some_drops = [&] {
        const int cells = env.rng.range(1, 4);
        for (int k = 0; k < cells; ++k) env.make_cell(down_port, 0, 0);
        if (!env.run_until([&] { return env.senders_idle(); }, 400))
            throw TestFailure("cells into the port that is down were not sent");
        env.wait_counter_bound();
        return env.model.predicted.per_port[down_port][reg::kDisabledDrops];
    };

    // A clean transfer of each kind gives the cycles it spans
    std::vector<int> span(accesses.size());
    for (size_t a = 0; a < accesses.size(); ++a) {
        const uint64_t start = env.cycle;
        env.apb.start(accesses[a].addr, accesses[a].write, accesses[a].write ? 1u : 0u);
        if (!env.run_until([&] { return !env.apb.busy(); }, 5000))
            throw TestFailure("a clean transfer never completed");
        span[a] = static_cast<int>(env.cycle - start);
        env.require(env.apb.error() == accesses[a].unmapped,
                    std::string(accesses[a].name) + ": pslverr wrong without a reset");
        std::printf("INFO %s spans %d cycles without a reset\n", accesses[a].name, span[a]);
    }

    std::vector<int> pending(accesses.size(), 0), in_access(accesses.size(), 0);
    uint64_t trials = 0, error_while_waiting = 0;
    for (uint64_t length : lengths)
        for (size_t a = 0; a < accesses.size(); ++a) {
            if (only != 99 && static_cast<int>(a) != only) continue;
            bool met_in_access = false;
            for (int offset = -1; offset <= span[a]; ++offset) {
                if (only_offset != 99 && offset != only_offset) continue;
                const Access& access = accesses[a];

                // Values the reset must clear, and the value each access should see before it
                const uint32_t up_min = non_reset_value(64);
                env.write(reg::kPortUpMin, up_min);
                uint32_t before = 0, after = 0, wdata = 0;
                switch (access.kind) {
                    case AccessKind::read_register: before = up_min, after = 64; break;
                    case AccessKind::read_constant: before = id, after = id; break;
                    case AccessKind::read_counter:
                        before = static_cast<uint32_t>(count_some_drops());
                        after = 0;
                        env.require(env.read(access.addr) == before, "DISABLED_DROPS wrong before the reset");
                        break;
                    case AccessKind::write_register:
                        env.write(quantum, non_reset_value(1));
                        wdata = non_reset_value(1);
                        break;
                    case AccessKind::read_unmapped:
                    case AccessKind::write_unmapped: wdata = static_cast<uint32_t>(env.rng.next()); break;
                }

                const PendingTrial trial = run_pending_trial(env, access, wdata, offset, length);
                forget_registers(env);
                ++trials;
                error_while_waiting += trial.error_while_waiting;
                if (trial.pending_at_first) ++pending[a];
                if (trial.access_at_first) ++in_access[a];
                met_in_access |= trial.access_at_first;
                const bool completed_before = trial.done < trial.first;
                const uint64_t reference = completed_before ? trial.setup : trial.first + trial.length;
                std::printf("INFO %s, reset in the units from cycle %d of the transfer for %llu: completed in "
                            "cycle %lld %s\n",
                            access.name, offset, static_cast<unsigned long long>(trial.length),
                            static_cast<long long>(trial.done - reference),
                            completed_before ? "of the transfer" : "after the reset");

                const std::string where = access_text(access, trial);
                env.require(trial.slverr == access.unmapped,
                            where + (access.unmapped ? ": completed without pslverr" : ": completed with pslverr"));
                if (!access.write) {
                    const uint32_t want = access.unmapped ? 0 : completed_before ? before : after;
                    if (trial.rdata != want) {
                        std::ostringstream msg;
                        msg << where << (completed_before ? ", completing before it" : ", completing after it")
                            << ": read 0x" << std::hex << trial.rdata << ", expected 0x" << want;
                        env.error(msg.str());
                    }
                }
                // A write that completed before the reset is undone by it, one after it stays
                if (access.kind == AccessKind::write_register) {
                    const uint32_t want = completed_before ? 1 : (wdata & 0xFFFF);
                    const uint32_t seen = env.read(quantum);
                    if (seen != want) {
                        std::ostringstream msg;
                        msg << where << (completed_before ? ", completing before it" : ", completing after it")
                            << ": QUANTUM reads 0x" << std::hex << seen << ", expected 0x" << want;
                        env.error(msg.str());
                    }
                    if (!completed_before) env.config.classes[3].quantum = wdata & 0xFFFF;
                }
                env.require(env.read(reg::kPortUpMin) == 64, where + ": PORT_UP_MIN not back at 64 after the reset");

                // Every port ends the disable sequence that follows the reset before the next one
                for (int p = 0; p < env.ports; ++p)
                    if (!steps::wait_disabled(env, p, 4000))
                        throw TestFailure(where + ": PORT_STATUS never read DISABLED after the reset");
                env.fail_if_errors();
            }
            // The stimulus must meet each access in its access phase at every reset length
            if (!met_in_access && only_offset == 99)
                env.error(std::string(accesses[a].name) + " never in its access phase when a reset of " +
                          std::to_string(length) + " cycles reached the units");
        }

    for (size_t a = 0; a < accesses.size(); ++a)
        std::printf("INFO %s: pending in %d trials when the reset reached the units, in its access phase in %d\n",
                    accesses[a].name, pending[a], in_access[a]);
    std::printf("INFO %llu trials; pslverr high in %llu reset cycles with pready low, where APB4 gives it no meaning\n",
                static_cast<unsigned long long>(trials), static_cast<unsigned long long>(error_while_waiting));

    for (const auto& r : reset_values(env.ports)) {
        if (r.addr == quantum) continue;
        uint32_t seen = env.read(r.addr);
        if (seen != r.value) {
            std::ostringstream msg;
            msg << "after the last reset register 0x" << std::hex << r.addr << " reads 0x" << seen
                << ", reset value 0x" << r.value;
            env.error(msg.str());
        }
    }
    env.check_counters(true);
}

}  // namespace mcq
