// Port disable tests: full queues, several ports at once, and a disable right after each reset
#include <algorithm>
#include <cstdio>
#include <sstream>

#include "env.h"
#include "flush_model.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

// Classes of the disable tests. Classes 0 (lossless) and 1 (lossy) carry the background traffic.
constexpr int kBackLossless = 0;
constexpr int kVoqLossless = 2;  // held in the VOQs by a zero OQ_LIMIT
constexpr int kVoqLossy = 3;     // likewise
constexpr int kOqFill = 4;       // fills the output queue of a disabled port
constexpr int kReserve = 160;
constexpr int kOqFillTxCredits = 16;

void configure_disable(Env& env) {
    SwitchConfig& config = env.config;
    config.class_enable = 0x1F;
    for (int c : {kBackLossless, kVoqLossless, kOqFill}) {
        config.classes[c].lossless = true;
        config.classes[c].ll_credits = kReserve;
    }
    config.classes[kOqFill].tx_credits = kOqFillTxCredits;
    config.classes[kBackLossless].level = 1;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    set_links(env, 0.05, 0.02, 8);
}

uint32_t read_port_status(Env& env, int p) { return env.read(reg::port_base(p) + reg::kPortStatus); }

struct DisablePlan {
    uint64_t disabled = 0;
    int voq_lossless_at_port = kReserve;  // at each disabled input, all of its reserve
    int voq_lossy_at_port = 100;
    int voq_lossless_for_port = 6;  // at every other input, for each disabled output
    int voq_lossy_for_port = 3;
    int control_cells = 4;  // held cells between ports that stay up
    int oq_cells = 240;     // below OQ_LIMIT less the headroom, so all are taken in
    double load = 0.4;
    uint64_t settle = 3000;
    uint64_t flush_wait = 4000;
    uint64_t after = 4000;
};

// Fills the queues, disables the ports under traffic on the others, checks
// the flush, then enables them again and runs traffic on every port
void disable_under_traffic(Env& env, const DisablePlan& plan) {
    const std::vector<int> live = ports_except(env, plan.disabled);
    const std::vector<int> gone = ports_except(env, ~plan.disabled);
    const std::vector<int> everyone = ports_except(env, 0);
    auto any_port = [&] { return env.rng.range(0, env.ports - 1); };
    auto live_port = [&] { return live[env.rng.below(static_cast<uint32_t>(live.size()))]; };

    set_oq_limit(env, kVoqLossless, 0);
    set_oq_limit(env, kVoqLossy, 0);
    const uint64_t held_from = env.cycle + 40;
    for (int p : gone) env.down[p].withhold = true;
    background(env, live, plan.load, {1, 1, 0, 0, 0, 0, 0, 0});

    // Queues of the disabled inputs, and cells for the disabled outputs at every other input
    for (int p : gone) {
        for (int k = 0; k < plan.voq_lossless_at_port; ++k) env.make_cell(p, any_port(), kVoqLossless);
        for (int k = 0; k < plan.voq_lossy_at_port; ++k) env.make_cell(p, any_port(), kVoqLossy);
        for (int i : live) {
            for (int k = 0; k < plan.voq_lossless_for_port; ++k) env.make_cell(i, p, kVoqLossless);
            for (int k = 0; k < plan.voq_lossy_for_port; ++k) env.make_cell(i, p, kVoqLossy);
        }
        for (int k = 0; k < kOqFillTxCredits + plan.oq_cells; ++k)
            env.make_cell(live[static_cast<size_t>(k) % live.size()], p, kOqFill);
    }
    for (int i : live) {
        for (int k = 0; k < plan.control_cells; ++k) {
            env.make_cell(i, live_port(), kVoqLossless);
            env.make_cell(i, live_port(), kVoqLossy);
        }
    }
    wait_classes_sent(env, (1u << kVoqLossless) | (1u << kVoqLossy) | (1u << kOqFill), 200000);
    env.run(plan.settle);
    for (int p : gone) {
        if (env.down[p].held(kOqFill) != kOqFillTxCredits) {
            std::ostringstream msg;
            msg << "output " << p << " sent " << env.down[p].held(kOqFill) << " cells of class " << kOqFill
                << " before the disable, " << kOqFillTxCredits << " expected";
            env.error(msg.str());
        }
    }

    // Disable every port of the plan in consecutive writes
    const uint64_t disable_cycle = env.cycle;
    std::printf("INFO disabling ports 0x%llx at cycle %llu\n", static_cast<unsigned long long>(plan.disabled),
                static_cast<unsigned long long>(disable_cycle));
    for (int p : gone) {
        disable_port(env, p);
    }
    if (!env.run_until([&] { return (env.up_mask() & plan.disabled) == 0; }, 8))
        env.error("port_up still high 8 cycles after the disable write");

    // PORT_STATUS.DISABLED ends the sequence, and then every flush drop is counted
    for (int p : gone) {
        const uint64_t start = env.cycle;
        uint32_t status = 0;
        while ((status = read_port_status(env, p)) != reg::kPortStatusDisabled && env.cycle < start + plan.flush_wait) env.run(20);
        std::printf("INFO port %d reports disabled %llu cycles after the write\n", p,
                    static_cast<unsigned long long>(env.cycle - disable_cycle));
        if (status != reg::kPortStatusDisabled) {
            std::ostringstream msg;
            msg << "PORT_STATUS of disabled port " << p << " reads 0x" << std::hex << status << " after "
                << std::dec << plan.flush_wait << " cycles";
            env.error(msg.str());
        }
    }

    const std::vector<Expected> flushed = predict_flush(env, plan.disabled, 1u << kOqFill);
    std::printf("INFO %zu cells discarded by the disable\n", flushed.size());
    check_class_counter(env, reg::kFlushDrops, "FLUSH_DROPS");
    env.fail_if_errors();

    // Enable again, release the held classes and the downstream, and send to and from every port
    for (int p : gone) env.down[p].withhold = false;
    env.enable_ports(gone);
    for (int p : gone)
        env.require(read_port_status(env, p) == (reg::kPortStatusUp | reg::kPortStatusEnabled), "PORT_STATUS of port " + std::to_string(p) + " after the enable");
    set_oq_limit(env, kVoqLossless, 256);
    set_oq_limit(env, kVoqLossy, 256);
    env.admission.hold(-1, ~0ull, kVoqLossy, held_from, env.cycle);

    std::vector<uint64_t> before(static_cast<size_t>(env.ports), 0);
    for (int p : gone)
        for (int c = 0; c < kNumClasses; ++c) before[static_cast<size_t>(p)] += env.scoreboard.delivered[p][c];
    background(env, everyone, plan.load, {1, 1, 1, 1, 1, 0, 0, 0});
    env.run(plan.after);
    finish(env);
    for (int p : gone) {
        uint64_t now = 0;
        for (int c = 0; c < kNumClasses; ++c) now += env.scoreboard.delivered[p][c];
        std::printf("MEASURE port %d carried %llu cells after it was enabled again\n", p,
                    static_cast<unsigned long long>(now - before[static_cast<size_t>(p)]));
        env.require(now > before[static_cast<size_t>(p)] + 10, "port " + std::to_string(p) + " carries no traffic after the enable");
    }
    report_cells(env);
}

}  // namespace

// One port disabled with its VOQs and its output queue full, under traffic on every other port
void test_port_disable_full(Env& env, const TestArgs& args) {
    configure_disable(env);
    bring_up(env, ports_except(env, 0));
    DisablePlan plan;
    const int port = static_cast<int>(args.number("port", static_cast<uint64_t>(env.ports / 2 + 1)));
    plan.disabled = port_bit(port);
    disable_under_traffic(env, plan);
}

// One port disabled with only its output queue full: no cell waits at its
// input or for it at another input
void test_port_disable_oq(Env& env, const TestArgs& args) {
    configure_disable(env);
    bring_up(env, ports_except(env, 0));
    DisablePlan plan;
    plan.disabled = port_bit(static_cast<int>(args.number("port", 3)) % env.ports);
    plan.voq_lossless_at_port = 0;
    plan.voq_lossy_at_port = 0;
    plan.voq_lossless_for_port = 0;
    plan.voq_lossy_for_port = 0;
    disable_under_traffic(env, plan);
}

// Three ports disabled together, with smaller queues
void test_port_disable_several(Env& env, const TestArgs& args) {
    configure_disable(env);
    bring_up(env, ports_except(env, 0));
    DisablePlan plan;
    const int first = static_cast<int>(args.number("port", 1));
    for (int k = 0; k < 3; ++k) plan.disabled |= port_bit((first + 3 * k) % env.ports);
    plan.voq_lossless_at_port = 60;
    plan.voq_lossy_at_port = 40;
    plan.oq_cells = 120;
    disable_under_traffic(env, plan);
}

// A disable in the first cycle after rst_n ends, an enable in the first cycle after preset_n ends, and a
// disable in the first cycle after a second preset_n ends
void test_port_disable_after_reset(Env& env, const TestArgs& args) {
    configure_disable(env);
    env.config.port_up_min = 100;
    const SwitchConfig saved = env.config;
    const int port = static_cast<int>(args.number("port", 2));
    const std::vector<int> everyone = ports_except(env, 0);
    const std::vector<int> others = ports_except(env, port_bit(port));
    bring_up(env, everyone);

    // rst_n in mid-traffic, then PORT_CTRL of the port cleared in the first cycle after it ends
    background(env, everyone, 0.5, {1, 1, 0, 0, 1, 0, 0, 0});
    env.run(2000);
    env.traffic.reset();
    for (auto& u : env.up) u.paused = true;
    env.run(40);
    env.rst_n = false;
    env.run_until([&] { return env.core_in_reset(); }, 4);
    env.scoreboard.loosen_pending();
    env.run(60);
    env.rst_n = true;
    env.run(Env::kResetLatency);
    env.apb.idle_chance = 0.0;
    env.config.ports[port].enable = false;
    const uint64_t write_start = env.cycle;
    env.write(reg::port_base(port) + reg::kPortCtrl, 0);
    env.apb.idle_chance = 0.3;
    std::printf("INFO rst_n ended at cycle %llu, PORT_CTRL write started at %llu\n",
                static_cast<unsigned long long>(env.reset_end()), static_cast<unsigned long long>(write_start));
    for (auto& u : env.up) u.paused = false;
    const uint64_t want = port_mask_of(others);
    if (!env.run_until([&] { return (env.up_mask() & want) == want; }, 400))
        throw TestFailure("the other ports did not come up after rst_n");
    env.run(400);
    env.require(!((env.up_mask() >> port) & 1), "port disabled in the first cycle after rst_n came up");
    env.require(read_port_status(env, port) == reg::kPortStatusDisabled, "PORT_STATUS of the port disabled after rst_n");

    // Traffic elsewhere, then the port back
    background(env, others, 0.5, {1, 1, 0, 0, 1, 0, 0, 0});
    env.run(2000);
    env.enable_ports({port});
    background(env, everyone, 0.5, {1, 1, 0, 0, 1, 0, 0, 0});
    env.run(2000);
    finish(env, 400000, false);

    // preset_n, then PORT_CTRL of the port set in the first cycle after it ends
    std::printf("INFO preset_n at cycle %llu\n", static_cast<unsigned long long>(env.cycle));
    for (auto& u : env.up) u.paused = true;
    env.run(40);
    env.preset_n = false;
    env.run_until([&] { return env.register_reset(); }, 4);
    env.scoreboard.loosen_pending();
    env.run(60);
    env.preset_n = true;
    env.run(Env::kResetLatency);
    env.model.register_reset();
    env.scoreboard.reset_counts();
    env.config = SwitchConfig(env.ports);
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].lossless.fill(false);
        env.up[p].reserve.fill(0);
        env.down[p].tx_credits.fill(128);
    }
    env.apb.idle_chance = 0.0;
    env.config.ports[port].enable = true;
    env.write(reg::port_base(port) + reg::kPortCtrl, 1);
    env.apb.idle_chance = 0.3;
    env.require(env.read(reg::port_base(port) + reg::kPortCtrl) == 1, "PORT_CTRL written in the first cycle after preset_n was lost");
    if (!env.run_until([&] { return (env.up_mask() >> port) & 1; }, 400))
        env.error("port enabled in the first cycle after preset_n did not come up");
    env.require((env.up_mask() & ~port_bit(port)) == 0, "a port came up after preset_n that was not enabled");

    // Configure again, and the port carries traffic with the others. The port
    // advertised credits for the reset classes, so it goes down first.
    std::printf("INFO port %d up again at cycle %llu\n", port, static_cast<unsigned long long>(env.cycle));
    disable_port(env, port);
    if (!env.run_until([&] { return read_port_status(env, port) == reg::kPortStatusDisabled; }, 4000))
        env.error("PORT_STATUS.DISABLED not set after the disable");
    env.config = saved;
    for (auto& p : env.config.ports) p.enable = false;
    env.apply_config();
    env.enable_ports(everyone);
    for (auto& u : env.up) u.paused = false;
    background(env, everyone, 0.5, {1, 1, 0, 0, 1, 0, 0, 0});
    env.run(2000);
    finish(env, 400000, false);

    // preset_n with the queues empty, then PORT_CTRL of another port cleared in
    // the first cycle after it ends. The write meets the disable sequence that
    // every port runs after preset_n and must change nothing.
    const int other = (port + 1) % env.ports;
    for (auto& u : env.up) u.paused = true;
    env.run(40);
    env.preset_n = false;
    env.run_until([&] { return env.register_reset(); }, 4);
    env.run(60);
    env.preset_n = true;
    env.run(Env::kResetLatency);
    env.model.register_reset();
    env.scoreboard.reset_counts();
    env.config = SwitchConfig(env.ports);
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].lossless.fill(false);
        env.up[p].reserve.fill(0);
        env.down[p].tx_credits.fill(128);
    }
    env.apb.idle_chance = 0.0;
    bool slverr = false;
    env.write(reg::port_base(other) + reg::kPortCtrl, 0, 0xF, &slverr);
    env.apb.idle_chance = 0.3;
    env.require(!slverr, "PORT_CTRL write in the first cycle after preset_n ended with pslverr");
    for (int p = 0; p < env.ports; ++p)
        if (!env.run_until([&] { return read_port_status(env, p) == reg::kPortStatusDisabled; }, 4000))
            env.error("PORT_STATUS of port " + std::to_string(p) + " not DISABLED after preset_n and a disable write");
    env.require(env.up_mask() == 0, "a port came up after preset_n and a disable write");
    env.config = saved;
    for (auto& p : env.config.ports) p.enable = false;
    env.apply_config();
    env.enable_ports(everyone);
    for (auto& u : env.up) u.paused = false;
    background(env, everyone, 0.5, {1, 1, 0, 0, 1, 0, 0, 0});
    env.run(1500);
    finish(env, 400000, false);
    report_cells(env);
}

}  // namespace mcq
