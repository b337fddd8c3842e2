// port_up low time and reset timing at the pins
#include <algorithm>
#include <cstdio>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "env.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

// With cycle 0 the completion of a PORT_CTRL write, a disable lowers port_up
// in cycle 3 and an enable raises it in cycle 3 at the earliest
constexpr uint64_t kPortCtrlEffect = 3;

// Cycles at the pins for a reset pin that first changes in cycle `pin`. The
// units see a reset from cycle pin + kResetLatency, as they would see a
// register written in the cycle before, and port_up follows such a change two
// cycles later (cycle 3 of a PORT_CTRL write). A port whose low time is met
// therefore rises two cycles after the core reset ends, and the register
// reset lowers port_up two cycles after it takes effect. The core reset
// lowers port_up at once, that is on the edge that ends its first cycle.
constexpr uint64_t kUnitsToPortUp = kPortCtrlEffect - 1;
uint64_t core_reset_fall(uint64_t pin) { return pin + Env::kResetLatency + 1; }
uint64_t core_reset_rise(uint64_t pin) { return pin + Env::kResetLatency + kUnitsToPortUp; }
uint64_t register_reset_fall(uint64_t pin) { return pin + Env::kResetLatency + kUnitsToPortUp; }

// An enabled port rises once it has been low for PORT_UP_MIN and whatever else holds it has let go
uint64_t rise_after(uint64_t fall, uint64_t min_low, uint64_t allowed) { return std::max(fall + min_low, allowed); }

std::string cycle_text(uint64_t cycle) { return cycle == kNever ? std::string("never") : std::to_string(cycle); }

void expect_at(Env& env, const std::string& what, uint64_t seen, uint64_t want) {
    if (seen == want) return;
    std::ostringstream msg;
    msg << what << " in cycle " << cycle_text(seen) << ", expected in cycle " << want;
    env.error(msg.str());
}

// Every change of port_up at every port, by pin cycle
class PortUpEdges {
public:
    explicit PortUpEdges(Env& env) : env_(env), start_(env.cycle - 1), initial_(env.up_mask()), last_(initial_) {
        edges_.resize(static_cast<size_t>(env.ports));
        env_.on_cycle.push_back([this] { sample(); });
    }
    ~PortUpEdges() { env_.on_cycle.pop_back(); }

    // First cycle at or after `from` with port_up of the port at `level`
    uint64_t first(int port, bool level, uint64_t from) const {
        from = std::max(from, start_);
        const auto& list = edges_[static_cast<size_t>(port)];
        bool state = (initial_ >> port) & 1;
        size_t k = 0;
        while (k < list.size() && list[k].first <= from) state = list[k++].second;
        if (state == level) return from;
        for (; k < list.size(); ++k)
            if (list[k].second == level) return list[k].first;
        return kNever;
    }

private:
    void sample() {
        const uint64_t now = env_.up_mask();
        const uint64_t changed = now ^ last_;
        for (int p = 0; p < env_.ports; ++p)
            if ((changed >> p) & 1) edges_[static_cast<size_t>(p)].emplace_back(env_.cycle - 1, ((now >> p) & 1) != 0);
        last_ = now;
        if (env_.core_in_reset() && in_reset_ && now != 0)
            env_.error("port_up high in the second or a later cycle of the core reset");
        in_reset_ = env_.core_in_reset();
    }

    Env& env_;
    uint64_t start_;
    uint64_t initial_;
    uint64_t last_;
    bool in_reset_ = false;
    std::vector<std::vector<std::pair<uint64_t, bool>>> edges_;
};

// Starts a transfer with psel first high in cycle `when` and returns the cycle in which it completes
uint64_t transfer_at(Env& env, uint64_t when, uint32_t addr, bool write, uint32_t data = 0, uint32_t* rdata = nullptr) {
    if (env.cycle > when) {
        std::ostringstream msg;
        msg << "APB transfer planned for cycle " << when << " but the testbench is already at " << env.cycle;
        throw TestFailure(msg.str());
    }
    env.run(when - env.cycle);
    const double idle = env.apb.idle_chance;
    env.apb.idle_chance = 0.0;
    uint32_t value = 0;
    if (write)
        env.write(addr, data);
    else
        value = env.read(addr);
    env.apb.idle_chance = idle;
    if (rdata) *rdata = value;
    return env.cycle - 1;
}

// Reads PORT_STATUS back to back until it shows DISABLED alone, each read
// completing before cycle `deadline`
bool read_disabled(Env& env, int port, uint64_t deadline) {
    uint64_t length = 2;
    while (env.cycle + length <= deadline) {
        const uint64_t start = env.cycle;
        uint32_t status = 0;
        const uint64_t done = transfer_at(env, start, reg::port_base(port) + reg::kPortStatus, false, 0, &status);
        if (status == reg::kPortStatusDisabled) return true;
        length = done - start + 1;
    }
    return false;
}

uint64_t set_enable(Env& env, int port, bool enable, uint64_t when) {
    env.config.ports[port].enable = enable;
    return transfer_at(env, when, reg::port_base(port) + reg::kPortCtrl, true, enable ? 1u : 0u);
}

// Drives the chosen reset pins low for `cycles` cycles from the next one and returns that first low cycle
uint64_t pulse_resets(Env& env, bool core, bool registers, uint64_t cycles) {
    const uint64_t first = env.cycle;
    if (core) env.rst_n = false;
    if (registers) env.preset_n = false;
    env.run(cycles);
    env.rst_n = true;
    env.preset_n = true;
    std::printf("INFO %s%s%s low in cycles %llu to %llu\n", core ? "rst_n" : "", core && registers ? " and " : "",
                registers ? "preset_n" : "", static_cast<unsigned long long>(first),
                static_cast<unsigned long long>(env.cycle - 1));
    return first;
}

// The testbench's view of the registers after preset_n has ended
void registers_at_reset(Env& env) {
    env.model.register_reset();
    env.scoreboard.reset_counts();
    env.config = SwitchConfig(env.ports);
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].lossless.fill(false);
        env.up[p].reserve.fill(0);
        env.down[p].tx_credits.fill(128);
    }
}

void wait_up(Env& env, uint64_t want, uint64_t limit, const std::string& where) {
    if (!env.run_until([&] { return (env.up_mask() & want) == want; }, limit))
        env.error("port_up did not rise at every enabled port " + where);
}

void lossless_class_zero(Env& env) {
    env.config.class_enable = 0x03;
    env.config.classes[0].lossless = true;
    set_links(env, 0.05, 0.02, 4);
}

// Cells between the listed ports after the last reset, checked to the end
void carry_cells(Env& env, const std::vector<int>& ports) {
    env.run(200);
    for (int src : ports)
        for (int dest : ports) env.make_cell(src, dest, 0);
    finish(env, 40000);
}

// Checks the fall of every port at `fall_want` and the rise of those in
// `rising` at the later of the minimum low time and `allowed`
void check_reset_edges(Env& env, const PortUpEdges& edges, uint64_t pin, uint64_t fall_want, uint64_t rising,
                       uint64_t allowed, const char* which) {
    const uint64_t min_low = static_cast<uint64_t>(env.config.port_up_min);
    for (int p = 0; p < env.ports; ++p) {
        const uint64_t fall = edges.first(p, false, pin);
        const std::string name = std::string(which) + ": port " + std::to_string(p);
        expect_at(env, name + " port_up fell", fall, fall_want);
        if (fall == kNever || !((rising >> p) & 1)) continue;
        const uint64_t rise = edges.first(p, true, fall);
        expect_at(env, name + " port_up rose", rise, rise_after(fall, min_low, allowed));
        if (p == 0 && rise != kNever)
            std::printf("MEASURE %s: port_up low from %llu to %llu (%llu cycles, PORT_UP_MIN %llu)\n", which,
                        static_cast<unsigned long long>(fall), static_cast<unsigned long long>(rise - 1),
                        static_cast<unsigned long long>(rise - fall), static_cast<unsigned long long>(min_low));
    }
    std::printf("MEASURE %s: pin low from %llu, port_up of port 0 low from %s (%lld cycles after the pin)\n", which,
                static_cast<unsigned long long>(pin), cycle_text(edges.first(0, false, pin)).c_str(),
                edges.first(0, false, pin) == kNever ? -1ll : static_cast<long long>(edges.first(0, false, pin) - pin));
}

// An enable written while the port is low: the rise must come in cycle 3 of
// the write or once the port has been low for PORT_UP_MIN, whichever is later
void check_enable_rise(Env& env, const PortUpEdges& edges, int port, uint64_t fall, uint64_t written,
                       const std::string& name, uint64_t reset_rise = 0) {
    const uint64_t min_low = static_cast<uint64_t>(env.config.port_up_min);
    const uint64_t want = rise_after(fall, min_low, std::max(written + kPortCtrlEffect, reset_rise));
    const uint64_t rise = edges.first(port, true, fall);
    std::printf("MEASURE %s: port %d low from %llu, enable completed in %llu, port_up rose in %s (cycle %lld of the "
                "write, %llu expected, low %lld cycles)\n",
                name.c_str(), port, static_cast<unsigned long long>(fall), static_cast<unsigned long long>(written),
                cycle_text(rise).c_str(), rise == kNever ? -1ll : static_cast<long long>(rise - written),
                static_cast<unsigned long long>(want - written),
                rise == kNever ? -1ll : static_cast<long long>(rise - fall));
    expect_at(env, name + ": port " + std::to_string(port) + " port_up rose", rise, want);
}

}  // namespace

// rst_n and preset_n low together for 200 cycles with every port up. Port 2
// reads DISABLED and is enabled by a write completing 47 cycles after the
// release, or as soon after as the disable sequence allows. It has been low
// far longer than PORT_UP_MIN, so it must rise in cycle 3 of the write. Port 5
// follows 13 cycles later, and no other port rises.
void test_port_up_low_both_resets(Env& env, const TestArgs& args) {
    const uint64_t hold = args.number("hold", 200);
    const uint64_t write_at = args.number("write_at", 47);
    const int first = 2, second = 5;
    lossless_class_zero(env);
    bring_up(env, ports_except(env, 0));

    PortUpEdges edges(env);
    const uint64_t pin = pulse_resets(env, true, true, hold);
    const uint64_t release = env.cycle;

    // Both resets end together, and an access in the first cycle after reads the reset value
    env.run(Env::kResetLatency);
    registers_at_reset(env);
    uint32_t value = 0;
    transfer_at(env, release + Env::kResetLatency, reg::kPortUpMin, false, 0, &value);
    env.require(value == 64, "PORT_UP_MIN read in the first cycle after both resets is not 64");

    // The first enable completes 47 cycles after the release, or as soon as
    // DISABLED has been read after that
    const uint64_t write_start = release + write_at - 1;
    if (!read_disabled(env, first, release + 2000)) throw TestFailure("PORT_STATUS of port 2 never read DISABLED");
    const uint64_t written_first = set_enable(env, first, true, std::max(env.cycle, write_start));
    if (!read_disabled(env, second, written_first + 8))
        throw TestFailure("PORT_STATUS of port 5 did not read DISABLED after both resets");
    const uint64_t written_second = set_enable(env, second, true, written_first + 13);
    std::printf("INFO enables of ports %d and %d completed %llu and %llu cycles after the release\n", first, second,
                static_cast<unsigned long long>(written_first - release),
                static_cast<unsigned long long>(written_second - release));
    wait_up(env, port_bit(first) | port_bit(second), 400, "after both resets");

    check_reset_edges(env, edges, pin, core_reset_fall(pin), 0, 0, "rst_n and preset_n");
    check_enable_rise(env, edges, first, edges.first(first, false, pin), written_first, "both resets, first enable");
    check_enable_rise(env, edges, second, edges.first(second, false, pin), written_second,
                      "both resets, second enable");
    for (int p = 0; p < env.ports; ++p)
        if (p != first && p != second && edges.first(p, true, edges.first(p, false, pin)) != kNever)
            env.error("port " + std::to_string(p) + " rose after both resets without an enable");
    carry_cells(env, {first, second});
}

// rst_n low for 10 cycles with every port up: every port_up falls at once and
// stays low exactly PORT_UP_MIN cycles. A disable followed by an enable once
// DISABLED reads one also gives exactly PORT_UP_MIN, at ports 1 and 6. Then
// rst_n low for 200 cycles: every port rises two cycles after the reset ends.
void test_port_up_low_core_reset(Env& env, const TestArgs& args) {
    const uint64_t short_hold = args.number("hold", 10);
    const uint64_t long_hold = args.number("long_hold", 200);
    lossless_class_zero(env);
    const std::vector<int> everyone = ports_except(env, 0);
    bring_up(env, everyone);
    const uint64_t min_low = static_cast<uint64_t>(env.config.port_up_min);

    {
        PortUpEdges edges(env);
        const uint64_t pin = pulse_resets(env, true, false, short_hold);
        const uint64_t release = env.cycle;
        uint32_t value = 0;
        transfer_at(env, release + Env::kResetLatency, reg::kPortUpMin, false, 0, &value);
        env.require(value == min_low, "PORT_UP_MIN lost over rst_n or unreadable in the first cycle after it");
        wait_up(env, port_mask_of(everyone), 400, "after a short rst_n");
        check_reset_edges(env, edges, pin, core_reset_fall(pin), port_mask_of(everyone), core_reset_rise(release),
                          "rst_n short");
    }
    env.run(200);

    for (int port : {1, 6}) {
        PortUpEdges edges(env);
        const uint64_t disabled = set_enable(env, port, false, env.cycle);
        if (!read_disabled(env, port, disabled + 2000))
            throw TestFailure("PORT_STATUS of port " + std::to_string(port) + " never read DISABLED");
        const uint64_t fall = edges.first(port, false, disabled);
        expect_at(env, "port " + std::to_string(port) + " port_up fell after the disable", fall,
                  disabled + kPortCtrlEffect);
        const uint64_t written = set_enable(env, port, true, env.cycle);
        if (written + kPortCtrlEffect >= disabled + kPortCtrlEffect + min_low)
            throw TestFailure("the disable sequence outlasted PORT_UP_MIN, so the low time cannot be checked");
        wait_up(env, port_bit(port), 400, "after a disable");
        check_enable_rise(env, edges, port, fall, written, "disable");
        env.run(200);
    }

    {
        PortUpEdges edges(env);
        const uint64_t pin = pulse_resets(env, true, false, long_hold);
        const uint64_t release = env.cycle;
        wait_up(env, port_mask_of(everyone), 400, "after a long rst_n");
        check_reset_edges(env, edges, pin, core_reset_fall(pin), port_mask_of(everyone), core_reset_rise(release),
                          "rst_n long");
        const uint64_t rise = edges.first(0, true, release);
        std::printf("MEASURE rst_n long: pin high from %llu, port_up of port 0 rose in %s (%lld cycles after the "
                    "pin)\n",
                    static_cast<unsigned long long>(release), cycle_text(rise).c_str(),
                    rise == kNever ? -1ll : static_cast<long long>(rise - release));
    }
    carry_cells(env, everyone);
}

// Ports 3 and 4 disabled and down for 300 cycles, then rst_n low for 10
// cycles. An enable of port 3 completing 4 cycles after the release, and one
// of port 4 a few cycles later, must each raise port_up in cycle 3 of the
// write, while the other ports rise PORT_UP_MIN after their fall.
void test_port_up_low_disabled_reset(Env& env, const TestArgs& args) {
    const uint64_t down_for = args.number("down_for", 300);
    const uint64_t hold = args.number("hold", 10);
    const uint64_t write_at = args.number("write_at", 4);
    const int first = 3, second = 4;
    lossless_class_zero(env);
    const std::vector<int> everyone = ports_except(env, 0);
    bring_up(env, everyone);

    PortUpEdges edges(env);
    std::vector<uint64_t> fall(static_cast<size_t>(env.ports), kNever);
    uint64_t write_length = 2;
    for (int port : {first, second}) {
        const uint64_t start = env.cycle;
        const uint64_t disabled = set_enable(env, port, false, start);
        write_length = disabled - start + 1;
        if (!read_disabled(env, port, disabled + 2000))
            throw TestFailure("PORT_STATUS of port " + std::to_string(port) + " never read DISABLED");
        fall[port] = edges.first(port, false, disabled);
        expect_at(env, "port " + std::to_string(port) + " port_up fell after the disable", fall[port],
                  disabled + kPortCtrlEffect);
    }
    env.run_until([&] { return env.cycle > fall[first] + down_for; }, 2 * down_for);

    const uint64_t pin = pulse_resets(env, true, false, hold);
    const uint64_t release = env.cycle;
    const uint64_t written_first = set_enable(env, first, true, release + write_at + 1 - write_length);
    const uint64_t written_second = set_enable(env, second, true, env.cycle + 3);
    std::printf("INFO enables of ports %d and %d completed %llu and %llu cycles after the release\n", first, second,
                static_cast<unsigned long long>(written_first - release),
                static_cast<unsigned long long>(written_second - release));
    wait_up(env, port_mask_of(everyone), 400, "after rst_n");

    std::vector<int> others;
    for (int p : everyone)
        if (p != first && p != second) others.push_back(p);
    const uint64_t min_low = static_cast<uint64_t>(env.config.port_up_min);
    for (int p : others) {
        const uint64_t other_fall = edges.first(p, false, pin);
        expect_at(env, "port " + std::to_string(p) + " port_up fell", other_fall, core_reset_fall(pin));
        if (other_fall == kNever) continue;
        expect_at(env, "port " + std::to_string(p) + " port_up rose", edges.first(p, true, other_fall),
                  rise_after(other_fall, min_low, core_reset_rise(release)));
    }
    check_enable_rise(env, edges, first, fall[first], written_first, "disabled over rst_n, first enable",
                      core_reset_rise(release));
    check_enable_rise(env, edges, second, fall[second], written_second, "disabled over rst_n, second enable",
                      core_reset_rise(release));
    carry_cells(env, everyone);
}

// preset_n alone for 10 cycles with every port up. PORT_CTRL.ENABLE returns
// to zero, so every port_up falls two cycles after the reset takes effect.
// Port 1 is enabled as soon as it reads DISABLED, before its low time is met,
// and rises PORT_UP_MIN after its fall. Port 6 is enabled after that and
// rises in cycle 3 of its write.
void test_port_up_low_register_reset(Env& env, const TestArgs& args) {
    const uint64_t hold = args.number("hold", 10);
    const int early = 1, late = 6;
    lossless_class_zero(env);
    bring_up(env, ports_except(env, 0));

    PortUpEdges edges(env);
    const uint64_t pin = pulse_resets(env, false, true, hold);
    const uint64_t release = env.cycle;
    env.run(Env::kResetLatency);
    registers_at_reset(env);
    const uint64_t min_low = static_cast<uint64_t>(env.config.port_up_min);
    uint32_t value = 0;
    transfer_at(env, release + Env::kResetLatency, reg::kPortUpMin, false, 0, &value);
    env.require(value == 64, "PORT_UP_MIN read in the first cycle after preset_n is not 64");

    const uint64_t fall_want = register_reset_fall(pin);
    if (!read_disabled(env, early, release + 2000)) throw TestFailure("PORT_STATUS of port 1 never read DISABLED");
    const uint64_t written_early = set_enable(env, early, true, env.cycle);
    if (written_early + kPortCtrlEffect >= fall_want + min_low)
        throw TestFailure(
            "the disable sequence after preset_n outlasted PORT_UP_MIN, so the low time cannot be checked");
    if (!read_disabled(env, late, fall_want + min_low + 20))
        throw TestFailure("PORT_STATUS of port 6 never read DISABLED");
    const uint64_t written_late = set_enable(env, late, true, std::max(env.cycle, fall_want + min_low + 20));
    wait_up(env, port_bit(early) | port_bit(late), 400, "after preset_n");

    for (int p = 0; p < env.ports; ++p) {
        const uint64_t fall = edges.first(p, false, pin);
        expect_at(env, "preset_n: port " + std::to_string(p) + " port_up fell", fall, fall_want);
        if (p == 0)
            std::printf("MEASURE preset_n: pin low from %llu, port_up of port 0 low from %s (%lld cycles after the "
                        "pin)\n",
                        static_cast<unsigned long long>(pin), cycle_text(fall).c_str(),
                        fall == kNever ? -1ll : static_cast<long long>(fall - pin));
        if (p != early && p != late && fall != kNever && edges.first(p, true, fall) != kNever)
            env.error("port " + std::to_string(p) + " rose after preset_n without an enable");
    }
    check_enable_rise(env, edges, early, edges.first(early, false, pin), written_early, "preset_n, early enable");
    check_enable_rise(env, edges, late, edges.first(late, false, pin), written_late, "preset_n, late enable");
    carry_cells(env, {early, late});
}

}  // namespace mcq
