// Counter timing and register rules at the pins
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "env.h"
#include "ram_access.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

// Register timing: first read start and irq rise after the first beat of an
// overrunning cell, and after an ignored downstream credit
constexpr uint64_t kProtocolCauseRead = 7;
constexpr uint64_t kProtocolCauseIrq = 9;
constexpr uint64_t kCreditCauseRead = 2;
constexpr uint64_t kCreditCauseIrq = 4;

// port_up rises no sooner than this after the write that lets it
constexpr uint64_t kPortUpWrite = 3;

std::vector<int> port_range(int first, int last) {
    std::vector<int> list;
    for (int p = first; p <= last; ++p) list.push_back(p);
    return list;
}

// Pin cycle in which the last transfer completed (psel, penable and pready high)
uint64_t completed_at(const Env& env) { return env.cycle - 1; }

// Reads a counter with the low-word transfer starting (psel high) exactly in cycle `when`
uint64_t read_counter_at(Env& env, uint32_t addr, uint64_t when) {
    if (env.cycle > when) {
        std::ostringstream msg;
        msg << "counter read planned for cycle " << when << " but the testbench is already at " << env.cycle;
        throw TestFailure(msg.str());
    }
    env.run(when - env.cycle);
    const double idle = env.apb.idle_chance;
    env.apb.idle_chance = 0;
    const uint64_t value = env.read_counter(addr);
    env.apb.idle_chance = idle;
    return value;
}

// Reads a register with the transfer starting (psel high) exactly in cycle `when`
uint32_t read_at(Env& env, uint32_t addr, uint64_t when) {
    if (env.cycle > when) {
        std::ostringstream msg;
        msg << "register read planned for cycle " << when << " but the testbench is already at " << env.cycle;
        throw TestFailure(msg.str());
    }
    env.run(when - env.cycle);
    const double idle = env.apb.idle_chance;
    env.apb.idle_chance = 0;
    const uint32_t value = env.read(addr);
    env.apb.idle_chance = idle;
    return value;
}

// First cycle in which irq is seen high (or low) after `arm`
class IrqEdge {
public:
    explicit IrqEdge(Env& env) : env_(env) {
        env_.on_cycle.push_back([this] {
            if (armed_ && !seen_ && env_.irq() == level_) {
                seen_ = true;
                at_ = env_.cycle;
            }
        });
    }
    ~IrqEdge() { env_.on_cycle.pop_back(); }

    void arm(bool level) {
        armed_ = true;
        seen_ = env_.irq() == level;
        at_ = seen_ ? env_.cycle : 0;
        level_ = level;
    }
    bool seen() const { return seen_; }
    uint64_t at() const { return at_; }

private:
    Env& env_;
    bool armed_ = false;
    bool seen_ = false;
    bool level_ = true;
    uint64_t at_ = 0;
};

// Reports an effect seen in another cycle than the register timing table gives
void expect_cycle(Env& env, const std::string& what, uint64_t seen, uint64_t want) {
    if (seen == want) return;
    std::ostringstream msg;
    msg << what << " in cycle " << seen << ", " << static_cast<long long>(want) - static_cast<long long>(seen)
        << " cycles from cycle " << want << " given by the register timing";
    env.error(msg.str());
}

void write_sched_ctrl(Env& env) {
    const SwitchConfig& config = env.config;
    env.write(reg::kSchedCtrl, (config.starter_qps ? 1u : 0u) | (static_cast<uint32_t>(config.iter_budget) << 4) |
                                   (static_cast<uint32_t>(config.mcast_weight) << 8));
}

// Cycle in which port_up of the port is first seen in the given state, or zero
uint64_t wait_port_up(Env& env, int port, bool state, uint64_t limit) {
    if (!env.run_until([&] { return ((env.up_mask() >> port) & 1) == (state ? 1u : 0u); }, limit)) return 0;
    return env.cycle - 1;
}

}  // namespace

// Counters read exactly 32 cycles after one event of each kind at the probe
// ports 4 to 7, while ports 0 to 3 carry traffic among themselves. Port 7
// stays disabled, class 7 is inactive, and classes 2 and 3 are held at the
// input by an output-queue limit of zero to provoke a congestion drop and a
// protocol error. The interrupt causes of the protocol error and of the
// ignored credit are read one cycle before their first allowed read in even
// rounds and on time in odd ones, and irq must rise in the cycle the register
// timing gives. QUARANTINE_DROPS of an arrival needs a quarantined queue and
// is not probed here.
void test_counter_timing(Env& env, const TestArgs& args) {
    const int rounds = static_cast<int>(args.number("rounds", 3));
    const uint64_t delay = args.number("delay", Env::kCounterDelay);
    const int input = 4, output = 5, faulty = 6, down_port = 7;
    const int congested = 2, lossless = 3, inactive = 7;
    SwitchConfig& config = env.config;
    config.class_enable = 0xFF & ~(1u << inactive);
    config.classes[congested].alpha_exp = -8;
    config.classes[lossless].lossless = true;
    config.classes[lossless].ll_credits = 2;
    for (int p = 0; p < env.ports; ++p) {
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = 8;
    }
    bring_up(env, port_range(0, 6));
    traffic_between(env, port_range(0, 3), port_range(0, 3), 0.5, {1, 1, 0, 0, 0, 0, 0, 0});
    env.run(500);

    int probes = 0;
    auto check = [&](const std::string& name, uint32_t addr, uint64_t before, uint64_t event) {
        const uint64_t when = event + delay;
        const uint64_t seen = read_counter_at(env, addr, when);
        ++probes;
        std::printf("INFO %s: event in cycle %llu, read started in cycle %llu, %llu -> %llu\n", name.c_str(),
                    static_cast<unsigned long long>(event), static_cast<unsigned long long>(when),
                    static_cast<unsigned long long>(before), static_cast<unsigned long long>(seen));
        if (seen != before + 1) {
            std::ostringstream msg;
            msg << name << ": read started " << delay << " cycles after the event (cycle " << event
                << ") returns " << seen << ", expected " << before + 1;
            env.error(msg.str());
        }
    };

    // Sends at one port and takes the cycle of its last beat on rx
    auto last_beat_of = [&](int port, const std::function<void()>& send) {
        const uint64_t start = env.cycle;
        send();
        if (!env.run_until([&] { return env.up[port].idle() && env.last_rx_beat[port] >= start; }, 4000))
            throw TestFailure("probe cell never left the sender of port " + std::to_string(port));
        return env.last_rx_beat[port];
    };
    auto rx_probe = [&](const std::string& name, int port, uint32_t addr, const std::function<void()>& send) {
        const uint64_t before = env.read_counter(addr);
        check(name, addr, before, last_beat_of(port, send));
    };

    for (int round = 0; round < rounds; ++round) {
        // Receive side
        rx_probe("RX_CELLS", input, reg::class_counter(input, 0, reg::kRxCells),
                 [&] { env.make_cell(input, output, 0); });
        rx_probe("NODEST_DROPS to a port that is down", input, reg::class_counter(input, 1, reg::kNodestDrops),
                 [&] { env.make_cell(input, down_port, 1, Fault::no_destination); });
        rx_probe("NODEST_DROPS above NUM_PORTS", input, reg::class_counter(input, 0, reg::kNodestDrops),
                 [&] { env.make_cell(input, env.ports + round, 0, Fault::no_destination); });
        rx_probe("CRC_ERRORS", faulty, reg::port_counter(faulty, reg::kCrcErrors),
                 [&] { env.make_cell(faulty, output, 0, Fault::bad_crc); });
        rx_probe("FRAMING_ERRORS of an early EOP", faulty, reg::port_counter(faulty, reg::kFramingErrors),
                 [&] { env.make_cell(faulty, output, 0, Fault::eop_early); });
        rx_probe("FRAMING_ERRORS of a beat outside a cell", faulty, reg::port_counter(faulty, reg::kFramingErrors),
                 [&] { env.up[faulty].enqueue_orphans(1); });
        rx_probe("CLASS_ERRORS", faulty, reg::port_counter(faulty, reg::kClassErrors),
                 [&] { env.make_cell(faulty, output, inactive, Fault::class_disabled, 0); });
        env.up[down_port].send_while_down = true;
        rx_probe("DISABLED_DROPS", down_port, reg::port_counter(down_port, reg::kDisabledDrops),
                 [&] { env.make_cell(down_port, output, 0); });
        env.up[down_port].send_while_down = false;

        // Congestion: with ALPHA_EXP of -8 a VOQ holds at most three cells of
        // the shared pool (1,016 cells) while its output queue takes none
        set_oq_limit(env, congested, 0);
        env.run(kWriteEffect + 4);
        for (int k = 0; k < 3; ++k) env.make_cell(input, output, congested);
        env.run_until([&] { return env.up[input].idle(); }, 4000);
        rx_probe("CONGESTION_DROPS", input, reg::class_counter(input, congested, reg::kCongestionDrops),
                 [&] { env.make_cell(input, output, congested); });
        set_oq_limit(env, congested, 256);

        // Protocol error: two held lossless cells fill the reserve of two, and a third is sent without a credit
        set_oq_limit(env, lossless, 0);
        env.run(kWriteEffect + 4);
        for (int k = 0; k < 2; ++k) env.make_cell(input, output, lossless);
        env.run_until([&] { return env.up[input].idle(); }, 4000);
        env.require(env.up[input].credits(lossless) == 0, "sender still holds lossless credits with the reserve full");
        // Its cause is read one cycle before the table allows it in even rounds and on time in odd ones
        {
            const uint32_t addr = reg::port_counter(input, reg::kProtocolErrors);
            const uint64_t before = env.read_counter(addr);
            env.write(reg::kIrqStatus, 0x1F);
            env.write(reg::kIrqEnable, reg::kIrqProtocolError);
            IrqEdge rise(env);
            rise.arm(true);
            const uint64_t start = env.cycle;
            const uint64_t key = env.make_cell(input, output, lossless);
            env.model.expect_overrun(key);
            env.up[input].force_without_credit(lossless);
            if (!env.run_until([&] { return env.last_rx_beat[input] >= start; }, 4000))
                throw TestFailure("overrunning cell never reached the pins");
            const uint64_t first = env.last_rx_beat[input];
            const bool early = round % 2 == 0;
            const uint64_t when = first + kProtocolCauseRead - (early ? 1 : 0);
            const bool set = (read_at(env, reg::kIrqStatus, when) & reg::kIrqProtocolError) != 0;
            std::printf("INFO PROTOCOL_ERROR: first beat in cycle %llu, IRQ_STATUS read started in cycle %llu shows %d\n",
                        static_cast<unsigned long long>(first), static_cast<unsigned long long>(when), set ? 1 : 0);
            if (set == early)
                env.error(std::string("IRQ_STATUS.PROTOCOL_ERROR ") + (set ? "set" : "clear") + " in a read started " +
                          std::to_string(when - first) + " cycles after the first beat");
            if (!env.run_until([&] { return env.up[input].idle() && rise.seen(); }, 4000))
                throw TestFailure("overrunning cell never left the sender, or irq never rose");
            check("PROTOCOL_ERRORS", addr, before, env.last_rx_beat[input]);
            expect_cycle(env, "irq rose for PROTOCOL_ERROR", rise.at(), first + kProtocolCauseIrq);
            env.write(reg::kIrqEnable, 0);
            env.write(reg::kIrqStatus, 0x1F);
        }
        set_oq_limit(env, lossless, 256);
        env.run(300);

        // Transmit side: the first beat of a lone cell at the output
        {
            const uint32_t addr = reg::class_counter(output, 1, reg::kTxCells);
            const uint64_t before = env.read_counter(addr);
            const uint64_t start = env.cycle;
            env.make_cell(input, output, 1);
            if (!env.run_until([&] { return env.last_tx_sop[output] >= start; }, 4000))
                throw TestFailure("probe cell never left output " + std::to_string(output));
            check("TX_CELLS", addr, before, env.last_tx_sop[output]);
        }

        // A downstream credit above TX_CREDITS once the receiver has returned all it holds
        {
            if (!env.run_until([&] { return env.down[output].quiet(); }, 4000))
                throw TestFailure("downstream of the probe output never returned its credits");
            const uint32_t addr = reg::port_counter(output, reg::kTxCreditErrors);
            const uint64_t before = env.read_counter(addr);
            env.write(reg::kIrqStatus, 0x1F);
            env.write(reg::kIrqEnable, reg::kIrqTxCreditError);
            IrqEdge rise(env);
            rise.arm(true);
            const uint64_t start = env.cycle;
            env.down[output].inject_extra_credit(1);
            env.model.expect_tx_credit_error(output);
            if (!env.run_until([&] { return env.last_tx_credit[output] >= start; }, 100))
                throw TestFailure("extra credit never reached the pins");
            const uint64_t credit = env.last_tx_credit[output];
            const bool early = round % 2 == 0;
            const uint64_t when = credit + kCreditCauseRead - (early ? 1 : 0);
            const bool set = (read_at(env, reg::kIrqStatus, when) & reg::kIrqTxCreditError) != 0;
            std::printf("INFO TX_CREDIT_ERROR: credit in cycle %llu, IRQ_STATUS read started in cycle %llu shows %d\n",
                        static_cast<unsigned long long>(credit), static_cast<unsigned long long>(when), set ? 1 : 0);
            if (set == early)
                env.error(std::string("IRQ_STATUS.TX_CREDIT_ERROR ") + (set ? "set" : "clear") + " in a read started " +
                          std::to_string(when - credit) + " cycles after the ignored credit");
            check("TX_CREDIT_ERRORS", addr, before, credit);
            if (!env.run_until([&] { return rise.seen(); }, 100)) throw TestFailure("irq never rose for TX_CREDIT_ERROR");
            expect_cycle(env, "irq rose for TX_CREDIT_ERROR", rise.at(), credit + kCreditCauseIrq);
            env.write(reg::kIrqEnable, 0);
            env.write(reg::kIrqStatus, 0x1F);
        }
        env.fail_if_errors();
    }

    env.traffic.reset();
    finish(env);
    std::printf("MEASURE counter_timing: %d counter reads started %llu cycles after their event\n", probes,
                static_cast<unsigned long long>(delay));
}

// The high words of the counters and their holding register. No counter
// passes 2^32 in simulation (one event every cycle would take ten seconds of
// chip time), so bits [47:32] of every counter are zero and the holding
// register is only ever seen holding zero. Its copy of a nonzero high half is
// not reached from the pins, and the k-induction proofs of formal/csr cover it.
void test_counter_high_word(Env& env, const TestArgs&) {
    bring_up(env, port_range(0, env.ports - 1));
    const std::vector<uint32_t> counters = {
        reg::class_counter(0, 0, reg::kRxCells), reg::class_counter(1, 0, reg::kTxCells),
        reg::class_counter(env.ports - 1, 7, reg::kClassReserved), reg::port_counter(2, reg::kCrcErrors),
        reg::port_counter(env.ports - 1, reg::kEccCorrected)};
    auto high_of = [&](uint32_t addr, const std::string& where) {
        bool slverr = true;
        const uint32_t seen = env.read(addr + 4, &slverr);
        env.require(!slverr, where + ": high word access returned pslverr");
        return seen;
    };
    auto expect_high = [&](uint32_t addr, uint32_t want, const std::string& where) {
        const uint32_t seen = high_of(addr, where);
        if (seen == want) return;
        std::ostringstream msg;
        msg << where << ": high word at 0x" << std::hex << addr + 4 << " reads 0x" << seen << ", holding register 0x"
            << want;
        env.error(msg.str());
    };

    // After preset_n and before any low word is read
    for (uint32_t addr : counters) expect_high(addr, 0, "after preset_n");

    // Counts of a few hundred cells, then the holding register after each low word
    traffic_between(env, port_range(0, env.ports - 1), port_range(0, env.ports - 1), 0.5, {1, 0, 0, 0, 0, 0, 0, 0});
    env.run(2000);
    env.traffic.reset();
    env.drain(100000);
    env.wait_counter_bound();
    const uint32_t rx = reg::class_counter(0, 0, reg::kRxCells);
    const uint64_t want_rx = env.model.passed[0][0] - env.scoreboard.missing[0][0];
    for (uint32_t first : counters) {
        bool slverr = true;
        const uint32_t low = env.read(first, &slverr);
        env.require(!slverr, "low word access returned pslverr");
        if (first == rx && low != static_cast<uint32_t>(want_rx)) {
            std::ostringstream msg;
            msg << "RX_CELLS of port 0 class 0 reads " << low << ", expected " << want_rx;
            env.error(msg.str());
        }
        const uint32_t held = static_cast<uint32_t>(((first == rx ? want_rx : 0) >> 32) & 0xFFFF);
        for (uint32_t addr : counters) expect_high(addr, held, "after the low word of another counter");
    }
    env.require(want_rx > 0, "no cell was counted at port 0, so the low word read nothing but zero");

    // Writes to either word are ignored without error
    const uint32_t low_before = env.read(rx);
    for (uint32_t offset : {0u, 4u}) {
        bool slverr = true;
        env.write(rx + offset, 0xFFFFFFFF, 0xF, &slverr);
        env.require(!slverr, "write to a counter word returned pslverr");
    }
    env.require(env.read(rx) == low_before, "write to a counter changed its low word");
    expect_high(rx, 0, "after writes to the counter");

    // A counter of a port at or above NUM_PORTS, when the build has fewer than 32
    if (env.ports < 32) {
        bool slverr = false;
        const uint32_t value = env.read(reg::class_counter(env.ports, 0, reg::kRxCells) + 4, &slverr);
        env.require(slverr && value == 0, "high word of a port above NUM_PORTS did not return pslverr and zero");
    }

    // preset_n alone: counters back to zero, and the holding register reads zero until a low word is read
    env.preset_n = false;
    env.run(8);
    env.preset_n = true;
    env.run(8);
    for (uint32_t addr : counters) expect_high(addr, 0, "after a second preset_n");
    for (uint32_t addr : counters) {
        const uint32_t low = env.read(addr);
        env.require(low == 0, "counter not zero after preset_n");
        expect_high(addr, 0, "after preset_n and a low word");
    }
    env.fail_if_errors();
}

// PORT_UP_MIN written while port_up is low. The rule reads "low for at least
// PORT_UP_MIN cycles since it last fell", so a raised value holds the port
// down for the new length, and a value lowered below the time already spent
// low lets it rise three cycles after the write completes. In every case the
// old value would not have let the port rise by then, so the register timing
// gives the rise exactly: the later of the write's completion plus three and
// the fall plus the new PORT_UP_MIN.
void test_port_up_min_runtime(Env& env, const TestArgs&) {
    const int port = 3;
    env.config.port_up_min = 64;
    bring_up(env, port_range(0, env.ports - 1));
    traffic_between(env, {0, 1, 2}, {0, 1, 2}, 0.4, {1, 0, 0, 0, 0, 0, 0, 0});

    struct Case {
        const char* name;
        uint32_t before;    // PORT_UP_MIN when the port falls
        uint64_t write_at;  // cycles after the fall
        uint32_t after;     // value written then
    };
    const std::vector<Case> cases = {
        {"raised before the old value ran out", 200, 120, 700},
        {"lowered below the time already low", 2000, 400, 100},
        {"lowered but above the time already low", 2000, 300, 800},
        {"lowered a little, above the time already low", 300, 200, 250},
    };
    for (const auto& c : cases) {
        env.config.port_up_min = static_cast<int>(c.before);
        env.write(reg::kPortUpMin, c.before);
        env.run(kWriteEffect + 2);
        disable_port(env, port);
        const uint64_t fall = wait_port_up(env, port, false, 20);
        if (!fall) throw TestFailure(std::string(c.name) + ": port_up did not fall after the disable");
        if (!wait_disabled(env, port, 5000)) throw TestFailure(std::string(c.name) + ": PORT_STATUS never read DISABLED");
        env.config.ports[port].enable = true;
        env.write(reg::port_base(port) + reg::kPortCtrl, 1);
        if (env.cycle > fall + c.write_at)
            throw TestFailure(std::string(c.name) + ": the disable sequence outlasted the planned write");
        env.run_until([&] { return ((env.up_mask() >> port) & 1) != 0; }, fall + c.write_at - env.cycle);
        if ((env.up_mask() >> port) & 1) {
            std::ostringstream msg;
            msg << c.name << ": port_up rose " << env.cycle - 1 - fall << " cycles after its fall, PORT_UP_MIN " << c.before;
            env.error(msg.str());
        }
        env.config.port_up_min = static_cast<int>(c.after);
        env.write(reg::kPortUpMin, c.after);
        const uint64_t done = completed_at(env);
        const uint64_t rise = wait_port_up(env, port, true, 4000);
        if (!rise) throw TestFailure(std::string(c.name) + ": port_up never rose");
        const uint64_t low = rise - fall;
        std::printf("INFO %s: fell at %llu, PORT_UP_MIN %u -> %u written at +%llu, rose at +%llu (%llu after the write)\n",
                    c.name, static_cast<unsigned long long>(fall), c.before, c.after,
                    static_cast<unsigned long long>(done - fall), static_cast<unsigned long long>(low),
                    static_cast<unsigned long long>(rise - done));

        if (fall + c.before <= done + kPortUpWrite - 1)
            throw TestFailure(std::string(c.name) + ": the old PORT_UP_MIN ran out before the write could act");
        expect_cycle(env, std::string(c.name) + ": port_up rose", rise, std::max<uint64_t>(done + kPortUpWrite, fall + c.after));
        env.run(200);
    }

    env.traffic.reset();
    env.config.port_up_min = 64;
    env.write(reg::kPortUpMin, 64);
    finish(env);
}

// TX_CREDITS written while the output is up. The count is loaded only when
// port_up rises, so a write changes nothing until the next rise, which loads
// the new value. Output 1 class 0 receives cells from input 0 while its
// receiver withholds or returns credits on command. Whether a credit above a
// value written while the port is up is judged against the new value or the
// one loaded at the rise is not given by the specification, so the test
// keeps the count at or below both. Two timed writes then check the cycle from
// which a write is loaded by a rise.
void test_tx_credits_runtime(Env& env, const TestArgs&) {
    const int input = 0, output = 1, cls = 0;
    env.config.classes[cls].tx_credits = 4;
    for (int p = 0; p < env.ports; ++p) {
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = 4;
    }
    bring_up(env, port_range(0, env.ports - 1));
    Downstream& down = env.down[output];
    const uint32_t error_addr = reg::port_counter(output, reg::kTxCreditErrors);

    auto set_tx_credits = [&](int value) {
        env.config.classes[cls].tx_credits = value;
        env.write(reg::class_base(cls) + reg::kTxCredits, static_cast<uint32_t>(value));
        env.run(kWriteEffect + 2);
    };
    auto send = [&](int cells) {
        for (int k = 0; k < cells; ++k) env.make_cell(input, output, cls);
        env.run_until([&] { return env.up[input].idle(); }, 4000);
        env.run(400);
    };
    uint64_t sent = down.cells();
    auto expect_sent = [&](uint64_t added, const std::string& where) {
        const uint64_t seen = down.cells() - sent;
        sent = down.cells();
        if (seen == added) return;
        std::ostringstream msg;
        msg << where << ": output " << output << " sent " << seen << " cells, expected " << added;
        env.error(msg.str());
    };
    auto expect_errors = [&](uint64_t before, uint64_t added, const std::string& where) {
        env.wait_counter_bound();
        const uint64_t seen = env.read_counter(error_addr);
        if (seen == before + added) return;
        std::ostringstream msg;
        msg << where << ": TX_CREDIT_ERRORS rose by " << seen - before << ", expected " << added;
        env.error(msg.str());
    };
    auto release = [&] {
        down.withhold = false;
        if (!env.run_until([&] { return down.quiet() && env.scoreboard.pending() == 0; }, 8000))
            throw TestFailure("receiver never returned its credits");
        env.run(100);
        down.withhold = true;
    };
    auto restart = [&](int tx_credits) {
        disable_port(env, output);
        if (!wait_disabled(env, output, 5000)) throw TestFailure("PORT_STATUS of the output never read DISABLED");
        down.tx_credits[cls] = tx_credits;
        env.enable_ports({output});
    };
    const uint64_t errors_before = env.read_counter(error_addr);

    // Four credits from the rise: four cells leave and two wait
    down.withhold = true;
    send(6);
    expect_sent(4, "TX_CREDITS 4");

    // Raised to 8: the count stays at zero until credits return, and then stays at 4
    set_tx_credits(8);
    env.run(500);
    expect_sent(0, "TX_CREDITS raised to 8 with no credit back");
    release();
    expect_sent(2, "credits returned after the raise");
    send(10);
    expect_sent(4, "count after the raise, before a new port_up");
    release();
    expect_sent(6, "credits returned at TX_CREDITS 8");
    expect_errors(errors_before, 0, "credits within the count loaded at the rise");

    // Lowered to 2 and raised to 6, each loaded by a new rise
    for (int value : {2, 6}) {
        set_tx_credits(value);
        restart(value);
        send(value + 3);
        expect_sent(static_cast<uint64_t>(value), "TX_CREDITS " + std::to_string(value) + " loaded at the rise");
        release();
        expect_sent(3, "credits returned at TX_CREDITS " + std::to_string(value));
    }

    // With the count back at 6 one extra credit is above it under either reading
    const uint64_t errors_full = env.read_counter(error_addr);
    down.inject_extra_credit(cls);
    env.model.expect_tx_credit_error(output);
    env.run(50);
    expect_errors(errors_full, 1, "extra credit with the count at TX_CREDITS");
    env.require((env.read(reg::kIrqStatus) & reg::kIrqTxCreditError) != 0,
                "IRQ_STATUS.TX_CREDIT_ERROR not set by the ignored credit");
    env.fail_if_errors();

    // A write completing in the cycle before port_up rises is loaded by that
    // rise, and one completing in the cycle of the rise is not. A long
    // PORT_UP_MIN makes the rise fall due a known time after the fall, well
    // after the enable.
    constexpr uint32_t kLongUpMin = 600;
    env.config.port_up_min = static_cast<int>(kLongUpMin);
    env.write(reg::kPortUpMin, kLongUpMin);
    env.apb.idle_chance = 0;
    int loaded = 6;
    for (const auto& [value, complete_before_rise] : std::vector<std::pair<int, uint64_t>>{{3, 1}, {5, 0}}) {
        const bool taken = complete_before_rise > 0;
        disable_port(env, output);
        const uint64_t fall = wait_port_up(env, output, false, 20);
        if (!fall) throw TestFailure("port_up of the output did not fall after the disable");
        if (!wait_disabled(env, output, 5000)) throw TestFailure("PORT_STATUS of the output never read DISABLED");
        env.config.ports[output].enable = true;
        env.write(reg::port_base(output) + reg::kPortCtrl, 1);
        const uint64_t rise_due = fall + kLongUpMin;
        const uint64_t write_start = rise_due - complete_before_rise - 2;
        if (env.cycle > write_start) throw TestFailure("the disable sequence outlasted the planned TX_CREDITS write");
        env.run(write_start - env.cycle);
        env.config.classes[cls].tx_credits = value;
        if (taken) loaded = value;
        down.tx_credits[cls] = loaded;
        env.write(reg::class_base(cls) + reg::kTxCredits, static_cast<uint32_t>(value));
        const uint64_t done = completed_at(env);
        const uint64_t rise = wait_port_up(env, output, true, 100);
        if (!rise) throw TestFailure("port_up of the output never rose");
        expect_cycle(env, "port_up rose after PORT_UP_MIN", rise, rise_due);
        std::printf("INFO TX_CREDITS %d written to complete in cycle %llu, port_up rose in cycle %llu\n", value,
                    static_cast<unsigned long long>(done), static_cast<unsigned long long>(rise));
        env.run(200);
        send(loaded + 2);
        expect_sent(static_cast<uint64_t>(loaded), "TX_CREDITS " + std::to_string(value) + " written " +
                                                       std::to_string(static_cast<long long>(rise) - static_cast<long long>(done)) +
                                                       " cycles before the rise");
        release();
        expect_sent(2, "credits returned after the timed write");
    }
    env.apb.idle_chance = 0.3;

    // One more rise loads the value in the register before the end checks
    restart(env.config.classes[cls].tx_credits);
    env.config.port_up_min = 64;
    env.write(reg::kPortUpMin, 64);
    down.withhold = false;
    env.fail_if_errors();
    finish(env);
}

// MCAST_WEIGHT lowered in the middle of a rotation. Input 0 sends unicast
// cells to output 0 and inputs 1 to 7 multicast cells for output 0 alone, in
// one lossless class and backlogged, so every matching that serves output 0
// is contested and output 0 sends runs of MCAST_WEIGHT multicast cells, each
// followed by one unicast cell. The weight is lowered once the pins show two
// cells of a run. The rotation then holds at least those two, gives the next
// contested matching to unicast without finishing the old weight, and
// continues in runs of the new weight. Matchings run ahead of the pins by at
// most the output-queue limit (16), the eight matchings in flight and the two
// of the write's four cycles, so a run of 48 cannot have ended before the
// write acts. A limit of 8 or less sends no cell at all here, because the
// output queue keeps a headroom for matchings in flight below the limit.
void test_mcast_weight_lowered(Env& env, const TestArgs& args) {
    const int high = static_cast<int>(args.number("from", 48));
    const int low = static_cast<int>(args.number("to", 2));
    const uint64_t window = args.number("window", 4000);
    const int output = 0, unicast_input = 0;
    SwitchConfig& config = env.config;
    config.class_enable = 0x01;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 256;
    config.classes[0].oq_limit = static_cast<int>(args.number("oq_limit", 16));
    config.mcast_weight = high;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    for (int p = 0; p < env.ports; ++p) {
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = 8;
    }
    bring_up(env, port_range(0, env.ports - 1));

    // Multicast or not, in the order output 0 sends them
    std::vector<bool> order;
    std::vector<uint64_t> first_cycles;
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        if (cell.dest != output) return;
        order.push_back(cell.mcast);
        first_cycles.push_back(first);
    };
    uint64_t feed_end = ~0ull;
    env.on_cycle.push_back([&] {
        if (env.cycle >= feed_end) return;
        if (env.up[unicast_input].backlog() < 4) env.make_cell(unicast_input, output, 0);
        for (int i = 1; i < env.ports; ++i)
            if (env.up[i].backlog() < 2) env.make_mcast(i, 1u << output, 0);
    });
    env.run(window);

    // Lower the weight when the pins have shown a unicast cell and then two multicast cells
    auto run_at_pins = [&] {
        int run = 0;
        for (size_t i = order.size(); i > 0 && order[i - 1]; --i) ++run;
        return run == static_cast<int>(order.size()) ? -1 : run;
    };
    if (!env.run_until([&] { return run_at_pins() == 2; }, 20 * static_cast<uint64_t>(high) * 8)) {
        const auto unicast_cells = std::count(order.begin(), order.end(), false);
        std::ostringstream msg;
        msg << "output 0 never showed a run of two multicast cells after a unicast cell (" << order.size()
            << " cells sent, " << unicast_cells << " unicast)";
        throw TestFailure(msg.str());
    }
    const size_t lowered_at = order.size();
    config.mcast_weight = low;
    write_sched_ctrl(env);
    env.run(window);
    feed_end = env.cycle;
    env.drain(200000, 300);
    env.on_cycle.clear();
    env.scoreboard.on_delivered = nullptr;

    // Runs of multicast cells between unicast cells sent while both sources were backlogged
    std::vector<size_t> unicast;
    for (size_t i = 0; i < order.size(); ++i)
        if (!order[i] && first_cycles[i] < feed_end) unicast.push_back(i);
    size_t before = 0, after = 0, straddle = 0;
    for (size_t k = 1; k < unicast.size(); ++k) {
        const size_t run = unicast[k] - unicast[k - 1] - 1;
        std::ostringstream where;
        where << "run of " << run << " multicast cells ending at cell " << unicast[k] << " of output 0";
        if (unicast[k] < lowered_at) {
            ++before;
            if (k >= 3 && run != static_cast<size_t>(high))
                env.error(where.str() + ", MCAST_WEIGHT " + std::to_string(high));
        } else if (unicast[k - 1] < lowered_at) {
            ++straddle;
            std::printf("INFO the run under way when MCAST_WEIGHT fell from %d to %d held %zu multicast cells\n", high,
                        low, run);
            if (run < 2 || run >= static_cast<size_t>(high))
                env.error(where.str() + " across the lowering, 2 to " + std::to_string(high - 1) + " expected");
        } else {
            ++after;
            if (run != static_cast<size_t>(low)) env.error(where.str() + ", MCAST_WEIGHT " + std::to_string(low));
        }
    }
    std::printf("MEASURE mcast_weight_lowered: %zu runs at weight %d, %zu across the change, %zu at weight %d\n", before,
                high, straddle, after, low);
    env.require(before >= 4 && straddle == 1 && after >= 20, "too few complete runs on either side of the lowering");
    finish(env);
}

namespace {

// Output-queue corrected-data log and the lane-0 bit flipped in it
constexpr uint32_t kOqCorrectedLog = 0x0040 + 8 * 4;
constexpr uint32_t kIrqEccCorrected = 1u << 4;
constexpr int kFlipBit = 5;

const RamInstance& oq_bank(int port, int bank) {
    const std::string path = "g_port[" + std::to_string(port) + "].u_output_queue.g_bank[" + std::to_string(bank) + "].u_bank";
    const auto found = find_rams({path});
    if (found.size() != 1)
        throw TestFailure(std::to_string(found.size()) + " RAM models match '" + path + "', one expected");
    return *found.front();
}

// Inverts one bit of lane 0 in every word of the banks, so every beat read from them is corrected
void flip_banks(int port, const std::vector<int>& banks) {
    for (int bank : banks) {
        const RamInstance& ram = oq_bank(port, bank);
        for (int a = 0; a < ram.depth; ++a)
            if (!flip_bit(ram, a, kFlipBit)) throw TestFailure("bit outside RAM " + ram.path);
    }
}

// With TX_CREDITS of one, a first cell for each output leaves and its credit
// is withheld, and a second waits in the output queue for that credit. The
// caller then returns the credits in one cycle.
void park_cells(Env& env, const std::vector<std::pair<int, int>>& pairs) {
    for (const auto& pair : pairs) env.down[pair.second].withhold = true;
    for (int k = 0; k < 2; ++k) {
        for (const auto& pair : pairs) env.make_cell(pair.first, pair.second, 0);
        env.run_until([&] { return env.senders_idle(); }, 4000);
        env.run(300);
    }
}

void configure_single_credit(Env& env) {
    env.config.class_enable = 0x01;
    env.config.classes[0].tx_credits = 1;
    for (int p = 0; p < env.ports; ++p) {
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = 2;
    }
    bring_up(env, port_range(0, env.ports - 1));
}

}  // namespace

// Two outputs report a corrected output-queue error in one cycle: the log
// takes the lower port and sets OVERFLOW. Both output queues hold one cell
// with a single-bit error in beat 0, and both receivers return the credit it
// waits for in the same cycle. A cell is sent a fixed time after it is read,
// so first beats that leave in one cycle were read, and their errors found,
// in one cycle. Attempts where the first beats leave apart are checked against
// the first error instead.
void test_ecc_log_lowest_port(Env& env, const TestArgs& args) {
    const int attempts = static_cast<int>(args.number("attempts", 6));
    configure_single_credit(env);
    const std::vector<std::pair<int, int>> pairs = {{0, 2}, {1, 5}};  // input, output
    const int low = 2, high = 5;
    int together = 0;
    for (int attempt = 0; attempt < attempts; ++attempt) {
        env.write(kOqCorrectedLog, 1);
        park_cells(env, pairs);
        flip_banks(low, {0});
        flip_banks(high, {0});
        const uint64_t start = env.cycle;
        env.down[low].withhold = false;
        env.down[high].withhold = false;
        if (!env.run_until([&] { return env.last_tx_sop[low] >= start && env.last_tx_sop[high] >= start; }, 2000))
            throw TestFailure("waiting cells never left after their credits returned");
        flip_banks(low, {0});
        flip_banks(high, {0});
        env.model.predicted.per_port[low][reg::kEccCorrected] += 1;
        env.model.predicted.per_port[high][reg::kEccCorrected] += 1;
        env.run(200);

        const uint64_t at_low = env.last_tx_sop[low], at_high = env.last_tx_sop[high];
        const uint32_t status = env.read(kOqCorrectedLog);
        const uint32_t location = env.read(kOqCorrectedLog + 4);
        const int port = static_cast<int>((status >> 8) & 0x1F);
        std::printf("INFO attempt %d: first beats at outputs %d and %d in cycles %llu and %llu, log status 0x%08x location 0x%08x\n",
                    attempt, low, high, static_cast<unsigned long long>(at_low), static_cast<unsigned long long>(at_high),
                    status, location);
        const int want = at_low <= at_high ? low : high;
        together += at_low == at_high;
        std::ostringstream where;
        where << "attempt " << attempt << " (first beats " << (at_low == at_high ? "in one cycle" : "apart") << ")";
        env.require((status & 3) == 3, where.str() + ": log not VALID with OVERFLOW after two errors");
        if (port != want) env.error(where.str() + ": log names port " + std::to_string(port) + ", expected " + std::to_string(want));
        env.require(((location >> 12) & 3) == 0 && ((location >> 16) & 7) == 0, where.str() + ": BEAT or LANE is not beat 0, lane 0");
    }
    std::printf("MEASURE ecc_log_lowest_port: %d of %d attempts with both errors in one cycle\n", together, attempts);
    env.require(together > 0, "no attempt put both errors in one cycle, so the lowest-port rule was not exercised");
    finish(env);
}

// A clear of the log written around four corrected errors in consecutive
// cycles (the four beats of one cell, read back to back). With the first beat
// leaving in cycle T, the error of beat k has its first read in cycle T - 2 + k,
// and a clear that completes in that same cycle keeps it as the first error
// after the clear. A clear completing at T - 2 or earlier leaves beat 0 with
// OVERFLOW, at T - 1 beat 1 with OVERFLOW, at T beat 2 with OVERFLOW, at T + 1
// beat 3 alone, and later an empty log. The sweep moves the clear one cycle at
// a time and checks each outcome, and a second sweep clears
// IRQ_STATUS.ECC_CORRECTED instead, which stays set for clears up to T + 1.
// Three more cells check the cycle in which irq rises and reads of
// ECC_CORRECTED planned one cycle before beat 0 counts, when it counts and
// when all four beats count, from the time a credit takes to start a waiting
// cell, which a first cell measures.
void test_ecc_log_clear_same_cycle(Env& env, const TestArgs& args) {
    const int span = static_cast<int>(args.number("span", 14));
    configure_single_credit(env);
    const int input = 0, output = 3;
    env.apb.idle_chance = 0;
    env.write(reg::kIrqStatus, 0x1F);
    env.write(reg::kIrqEnable, kIrqEccCorrected);

    // One cell without a clear gives the time from the credit to the first beat
    uint32_t clear_addr = kOqCorrectedLog, clear_value = 1;
    // A planned read puts the credit in the same cycle of the four-cycle slot
    // as the first cell did, because the time to the first beat follows it
    uint64_t first_start = 0;
    auto attempt = [&](int clear_after, uint64_t& sop, uint64_t& cleared, const std::function<void(uint64_t)>& during) {
        park_cells(env, {{input, output}});
        flip_banks(output, {0, 1, 2, 3});
        if (during) env.run((4 - (env.cycle - first_start) % 4) % 4);
        const uint64_t start = env.cycle;
        if (first_start == 0) first_start = start;
        env.down[output].withhold = false;
        cleared = 0;
        if (clear_after >= 0) {
            env.run(static_cast<uint64_t>(clear_after));
            env.write(clear_addr, clear_value);
            cleared = completed_at(env);
        }
        if (during) during(start);
        if (!env.run_until([&] { return env.last_tx_sop[output] >= start; }, 2000))
            throw TestFailure("waiting cell never left after its credit returned");
        sop = env.last_tx_sop[output];
        env.run(8);
        flip_banks(output, {0, 1, 2, 3});
        env.model.predicted.per_port[output][reg::kEccCorrected] += kBeats;
        env.run(200);
        return sop - start;
    };
    uint64_t sop = 0, cleared = 0;
    uint64_t delay = 0;
    {
        IrqEdge rise(env);
        rise.arm(true);
        delay = attempt(-1, sop, cleared, nullptr);
        std::printf("INFO first beat %llu cycles after the credit\n", static_cast<unsigned long long>(delay));
        env.require(rise.seen(), "irq never rose for the corrected output-queue errors");
        expect_cycle(env, "irq rose for ECC_CORRECTED of beat 0", rise.at(), sop);
    }
    env.write(reg::kIrqEnable, 0);

    // ECC_CORRECTED read one cycle before beat 0 counts, when it counts, and once all four beats count
    const uint32_t corrected_addr = reg::port_counter(output, reg::kEccCorrected);
    const std::vector<std::pair<int64_t, uint64_t>> planned = {{-4, 0}, {-3, 1}, {0, 4}};
    for (const auto& [from_first, want] : planned) {
        bool placed = false;
        for (int tries = 0; tries < 3 && !placed; ++tries) {
            const uint64_t before = env.read_counter(corrected_addr);
            uint64_t seen = 0, when = 0;
            attempt(-1, sop, cleared, [&](uint64_t start) {
                when = static_cast<uint64_t>(static_cast<int64_t>(start + delay) + from_first);
                seen = read_counter_at(env, corrected_addr, when) - before;
            });
            if (sop != when - from_first) {
                std::printf("INFO first beat in cycle %llu, not the cycle %llu planned, read again\n",
                            static_cast<unsigned long long>(sop), static_cast<unsigned long long>(when - from_first));
                continue;
            }
            placed = true;
            std::printf("INFO ECC_CORRECTED read started %lld cycles from the first beat counts %llu beats\n",
                        static_cast<long long>(from_first), static_cast<unsigned long long>(seen));
            if (seen != want)
                env.error("ECC_CORRECTED read started " + std::to_string(from_first) + " cycles from the first beat counts " +
                          std::to_string(seen) + " beats, " + std::to_string(want) + " expected");
        }
        env.require(placed, "no planned ECC_CORRECTED read fell on its cycle");
    }

    // Outcome 0 to 3 is the logged beat, 4 an empty log, -1 anything else
    std::map<int64_t, int> outcome;
    for (int k = 0; k <= 3 * (span + 6) + 2; ++k) {
        const int clear_after = static_cast<int>(delay) - span + k / 3;
        if (clear_after < 0) continue;
        attempt(clear_after, sop, cleared, nullptr);
        const int64_t offset = static_cast<int64_t>(cleared) - static_cast<int64_t>(sop);
        const uint32_t status = env.read(kOqCorrectedLog);
        const uint32_t location = env.read(kOqCorrectedLog + 4);
        const int beat = static_cast<int>((location >> 12) & 3);
        int code = -1;
        if (status == 0 && location == 0)
            code = 4;
        else if ((status & 1) && ((status >> 8) & 0x1F) == static_cast<uint32_t>(output) && ((location >> 16) & 7) == 0 &&
                 ((status >> 1) & 1) == (beat < 3 ? 1u : 0u))
            code = beat;
        const int want = static_cast<int>(std::min<int64_t>(4, std::max<int64_t>(0, offset + 2)));
        std::printf("INFO clear completed %lld cycles from the first beat: log status 0x%08x location 0x%08x\n",
                    static_cast<long long>(offset), status, location);
        if (code != want) {
            std::ostringstream msg;
            msg << "clear " << offset << " cycles from the first beat leaves status 0x" << std::hex << status
                << " location 0x" << location << std::dec << ", expected "
                << (want == 4 ? std::string("an empty log") : "beat " + std::to_string(want));
            env.error(msg.str());
        }
        outcome[offset] = code;
    }
    for (int code = 0; code <= 4; ++code) {
        bool reached = false;
        for (const auto& entry : outcome) reached |= entry.second == code;
        if (!reached) env.error("the sweep never gave log outcome " + std::to_string(code));
    }

    // The same sweep with IRQ_STATUS.ECC_CORRECTED cleared instead
    clear_addr = reg::kIrqStatus;
    clear_value = kIrqEccCorrected;
    bool seen_set = false, seen_clear = false;
    for (int k = 0; k <= 3 * (span + 6) + 2; ++k) {
        const int clear_after = static_cast<int>(delay) - span + k / 3;
        if (clear_after < 0) continue;
        attempt(clear_after, sop, cleared, nullptr);
        const int64_t offset = static_cast<int64_t>(cleared) - static_cast<int64_t>(sop);
        const bool set = (env.read(reg::kIrqStatus) & kIrqEccCorrected) != 0;
        std::printf("INFO IRQ_STATUS clear completed %lld cycles from the first beat: ECC_CORRECTED %d\n",
                    static_cast<long long>(offset), set ? 1 : 0);
        if (set != (offset <= 1))
            env.error("IRQ_STATUS clear " + std::to_string(offset) + " cycles from the first beat leaves ECC_CORRECTED " +
                      (set ? "set" : "clear"));
        seen_set |= set;
        seen_clear |= !set;
    }
    env.require(seen_set && seen_clear, "the IRQ_STATUS sweep did not reach both outcomes");

    env.apb.idle_chance = 0.3;
    finish(env);
}

}  // namespace mcq
