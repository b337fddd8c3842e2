#include "tests.h"

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <iterator>
#include <sstream>

#include "env.h"
#include "measure.h"

namespace mcq {

uint64_t TestArgs::number(const std::string& key, uint64_t fallback) const {
    auto it = plus.find(key);
    return it == plus.end() ? fallback : std::strtoull(it->second.c_str(), nullptr, 0);
}

double TestArgs::real(const std::string& key, double fallback) const {
    auto it = plus.find(key);
    return it == plus.end() ? fallback : std::strtod(it->second.c_str(), nullptr);
}

std::string TestArgs::text(const std::string& key, const std::string& fallback) const {
    auto it = plus.find(key);
    return it == plus.end() ? fallback : it->second;
}

namespace {

// Shared steps

std::vector<int> first_ports(int count) {
    std::vector<int> list;
    for (int p = 0; p < count; ++p) list.push_back(p);
    return list;
}

void set_rates(Env& env, uint32_t rate_inc) {
    for (auto& port : env.config.ports) port.rate_inc = rate_inc;
}

void randomize_links(Env& env, double gap_between, double gap_inside, int max_delay) {
    for (int p = 0; p < env.ports; ++p) {
        env.up[p].gap_between = gap_between;
        env.up[p].gap_inside = gap_inside;
        env.up[p].link_delay = max_delay > 0 ? env.rng.range(0, max_delay) : 0;
        env.down[p].credit_delay_min = 1;
        env.down[p].credit_delay_max = env.rng.range(2, 32);
    }
}

void bring_up(Env& env, const std::vector<int>& ports) {
    env.power_on();
    env.apply_config();
    env.enable_ports(ports);
}

void finish(Env& env, uint64_t drain_limit = 400000) {
    env.drain(drain_limit);
    env.finish_scoreboard();
    env.check_counters();
    env.check_credits_restored();
}

void report_cells(Env& env) {
    uint64_t missing = 0;
    for (auto& row : env.scoreboard.missing)
        for (auto n : row) missing += n;
    std::printf("INFO cells delivered %llu, congestion drops %llu, cycles %llu\n",
                static_cast<unsigned long long>(env.scoreboard.total_delivered),
                static_cast<unsigned long long>(missing), static_cast<unsigned long long>(env.cycle));
}

// Sends one cell per pair and waits for it, at a random phase. A cell is
// pending only once its last beat is in, so the wait is for its delivery.
void isolated_cell(Env& env, int src, int dest, int header_class) {
    env.run(static_cast<uint64_t>(env.rng.range(0, 7)));
    const uint64_t delivered = env.scoreboard.total_delivered;
    env.make_cell(src, dest, header_class);
    if (!env.run_until(
            [&] { return env.scoreboard.total_delivered > delivered && env.scoreboard.pending() == 0; }, 2000)) {
        std::ostringstream msg;
        msg << "isolated cell " << src << " -> " << dest << " not delivered in 2000 cycles";
        throw TestFailure(msg.str());
    }
}

double gbps(double cells_per_cycle) { return cells_per_cycle * 256 * 8 * 0.425; }

// Tests

void test_smoke(Env& env, const TestArgs&) {
    env.config.class_enable = 0x01;
    env.config.classes[0].lossless = true;
    set_rates(env, reg::kRate200);
    randomize_links(env, 0.1, 0.05, 4);
    bring_up(env, first_ports(env.ports));

    env.require(env.read(reg::kId) == 0x4D435131, "ID register");

    for (int p = 0; p < env.ports; ++p)
        for (int k = 0; k < 4; ++k) env.make_cell(p, (p + 1 + 7 * k) % env.ports, 0);
    finish(env, 40000);
    report_cells(env);
    env.require(env.scoreboard.total_delivered == 4u * static_cast<unsigned>(env.ports), "not every cell arrived");
}

void test_uniform(Env& env, const TestArgs& args) {
    const double load = args.real("load", 0.6);
    const int classes = static_cast<int>(args.number("classes", 1));
    const bool lossy = args.number("lossy", 0) != 0;
    const uint64_t cycles = args.number("cycles", 20000);

    SwitchConfig& config = env.config;
    TrafficSpec spec;
    if (classes == 1) {
        config.class_enable = 0x01;
        config.classes[0].lossless = !lossy;
        config.classes[0].ll_credits = 256;
        spec.class_weight = {1, 0, 0, 0, 0, 0, 0, 0};
    } else {
        for (int c = 0; c < kNumClasses; ++c) {
            ClassConfig& cc = config.classes[c];
            cc.lossless = c < 4;
            cc.ll_credits = 120;
            cc.level = c % 4;
            cc.quantum = static_cast<uint32_t>(c + 1);
            cc.tx_credits = 32 + 16 * c;
        }
        config.classes[3].strict = true;
        config.classes[7].strict = true;
        spec.class_weight.fill(1.0);
    }
    set_rates(env, reg::kRate200);
    randomize_links(env, 0.05, 0.03, 12);
    bring_up(env, first_ports(env.ports));

    spec.load = load;
    spec.ports = first_ports(env.ports);
    spec.start = env.cycle;
    env.start_traffic(spec);
    env.run(cycles);
    finish(env);
    report_cells(env);
}

void test_overload(Env& env, const TestArgs& args) {
    const int lossless_cells = static_cast<int>(args.number("lossless_cells", 20));
    const int lossy_cells = static_cast<int>(args.number("lossy_cells", 100));
    const int target = 0;
    SwitchConfig& config = env.config;
    config.class_enable = 0x03;
    config.classes[0].lossless = true;
    // A lossy VOQ may hold a sixteenth of the free pool, so the flood meets admission
    config.classes[1].alpha_exp = -4;
    config.irq_enable = reg::kIrqProtocolError;
    set_rates(env, reg::kRate200);
    randomize_links(env, 0.05, 0.02, 8);
    bring_up(env, first_ports(env.ports));

    // Every input floods one output whose downstream holds its credits
    const int culprit = env.ports / 2;
    env.down[target].withhold = true;
    for (int p = 0; p < env.ports; ++p) {
        std::vector<int> classes(static_cast<size_t>(lossless_cells), 0);
        classes.insert(classes.end(), static_cast<size_t>(lossy_cells), 1);
        for (size_t i = classes.size(); i > 1; --i)
            std::swap(classes[i - 1], classes[env.rng.below(static_cast<uint32_t>(i))]);
        for (int cls : classes) env.make_cell(p, target, cls);
    }
    // Enough lossless cells to fill the downstream, the output queue and the culprit's reserve
    const int extra = 2 * config.classes[0].ll_credits + 256 + config.classes[0].tx_credits;
    for (int k = 0; k < extra; ++k) env.make_cell(culprit, target, 0);
    env.run(8000);
    for (int c = 0; c < 2; ++c)
        env.require(env.down[target].held(c) <= config.classes[c].tx_credits, "downstream overrun while withheld");
    std::printf("INFO while blocked: output %d holds %d + %d cells, %zu cells pending\n", target,
                env.down[target].held(0), env.down[target].held(1), env.scoreboard.pending());

    // With its reserve full, a lossless cell sent without a credit is a protocol error
    uint64_t quiet_since = env.cycle;
    uint64_t credits_seen = env.up[culprit].credits_received();
    env.run_until(
        [&] {
            if (env.up[culprit].credits_received() != credits_seen) {
                credits_seen = env.up[culprit].credits_received();
                quiet_since = env.cycle;
            }
            return env.up[culprit].credits(0) == 0 && env.cycle - quiet_since > 600;
        },
        20000);
    env.require(env.up[culprit].credits(0) == 0, "culprit sender still has credits");
    env.require(!env.irq(), "irq high before any protocol error");
    env.require(env.up[culprit].head_key(0) != 0, "culprit sender has no lossless cell left");
    env.model.expect_overrun(env.up[culprit].head_key(0));
    env.up[culprit].force_without_credit(0);
    env.run(400);
    env.require(env.irq(), "irq not raised by the protocol error");
    const uint32_t status = env.read(reg::kIrqStatus);
    env.require((status & reg::kIrqProtocolError) != 0, "IRQ_STATUS.PROTOCOL_ERROR not set");
    env.write(reg::kIrqStatus, reg::kIrqProtocolError);
    env.run(8);
    env.require(!env.irq(), "irq still high after clearing IRQ_STATUS");

    // Release the output and let everything drain
    env.down[target].withhold = false;
    finish(env);
    report_cells(env);
    uint64_t drops = 0;
    for (auto& row : env.scoreboard.missing) drops += row[1];
    env.require(drops > 0, "the lossy flood met no congestion drop, so admission was not exercised");
}

void test_errors(Env& env, const TestArgs& args) {
    const int rounds = static_cast<int>(args.number("rounds", 2));
    const uint64_t kinds = args.number("kinds", 0x3FF);
    SwitchConfig& config = env.config;
    config.class_enable = 0xFF & ~(1u << 5);
    config.classes[0].lossless = true;
    config.classes[2].lossless = true;
    config.irq_enable = reg::kIrqTxCreditError;
    set_rates(env, reg::kRate200);
    randomize_links(env, 0.1, 0.05, 8);

    // Port 0 stays down first, so it is the missing destination
    const int down_port = 0;
    std::vector<int> live;
    for (int p = 1; p < env.ports; ++p) live.push_back(p);
    bring_up(env, live);

    auto good_class = [&] { return env.rng.chance(0.5) ? 0 : env.rng.range(1, 4); };
    auto inject = [&](int p, bool with_nodest) {
        std::vector<int> plan;
        for (int r = 0; r < rounds; ++r) {
            for (int kind = 0; kind < 10; ++kind)
                if ((kinds >> kind) & 1) plan.push_back(kind);
            for (int k = 0; k < 12; ++k) plan.push_back(-1);
        }
        for (size_t i = plan.size(); i > 1; --i) std::swap(plan[i - 1], plan[env.rng.below(static_cast<uint32_t>(i))]);

        for (int kind : plan) {
            const int dest = live[env.rng.below(static_cast<uint32_t>(live.size()))];
            switch (kind) {
                case -1: env.make_cell(p, dest, good_class()); break;
                case 0: env.make_cell(p, dest, good_class(), Fault::bad_crc); break;
                case 1: env.make_cell(p, dest, good_class(), Fault::sop_inside); break;
                case 2: env.make_cell(p, dest, good_class(), Fault::eop_early); break;
                case 3: env.make_cell(p, dest, good_class(), Fault::eop_missing); break;
                case 4: env.up[p].enqueue_orphans(env.rng.range(1, 3)); break;
                case 5: env.make_cell(p, dest, 5, Fault::class_disabled, env.rng.chance(0.5) ? 0 : 1); break;
                case 6: {
                    const int cls = env.rng.chance(0.5) ? 0 : 2;
                    const int vc = env.rng.chance(0.5) ? 2 - cls : 1;
                    env.make_cell(p, dest, cls, Fault::vc_mismatch, vc);
                    break;
                }
                case 7:
                    if (with_nodest) env.make_cell(p, down_port, good_class(), Fault::no_destination);
                    break;
                case 8:
                    if (env.ports < 32) env.make_cell(p, env.ports + env.rng.range(0, 31 - env.ports), good_class(),
                                                      Fault::no_destination);
                    break;
                case 9: {
                    // A one-beat cell: SOP and EOP together
                    const uint64_t key = env.make_cell(p, dest, good_class(), Fault::eop_early);
                    env.store.at(key).cut_beat = 0;
                    break;
                }
            }
        }
    };

    for (int p : live) inject(p, true);

    // A cut cell is only judged at the next SOP, and the sender serves its
    // credit classes in turn, so the last good cell is queued only once every
    // sender has emptied its queues
    auto senders_idle = [&] {
        for (int p : live)
            if (!env.up[p].idle()) return false;
        return true;
    };
    if (!env.run_until(senders_idle, 400000)) throw TestFailure("senders never emptied their queues");
    for (int p : live) env.make_cell(p, live[env.rng.below(static_cast<uint32_t>(live.size()))], 1);

    // Cells into the port that is down count as disabled drops
    env.up[down_port].send_while_down = true;
    for (int k = 0; k < 3; ++k) env.make_cell(down_port, 1 + k, 1);
    env.drain(200000);
    env.up[down_port].send_while_down = false;

    // Extra downstream credits at a few outputs
    for (int k = 0; k < 4; ++k) {
        const int p = live[env.rng.below(static_cast<uint32_t>(live.size()))];
        const int c = env.rng.range(0, 4);
        env.down[p].inject_extra_credit(c);
        env.model.expect_tx_credit_error(p);
        env.run(20);
    }
    env.run(50);
    env.require(env.irq(), "irq not raised by the extra downstream credits");
    env.require((env.read(reg::kIrqStatus) & reg::kIrqTxCreditError) != 0, "IRQ_STATUS.TX_CREDIT_ERROR not set");

    // Then the former missing destination gets its own share of faults
    env.enable_ports({down_port});
    live.insert(live.begin(), down_port);
    inject(down_port, false);
    if (env.ports >= 32)
        std::printf("INFO no-destination faults at port %d need a port that is down, not covered at 32 ports\n",
                    down_port);

    finish(env);
    report_cells(env);
    uint64_t framing = 0, crc = 0, cls = 0;
    for (int p = 0; p < env.ports; ++p) {
        framing += env.model.predicted.per_port[p][reg::kFramingErrors];
        crc += env.model.predicted.per_port[p][reg::kCrcErrors];
        cls += env.model.predicted.per_port[p][reg::kClassErrors];
    }
    std::printf("INFO errors injected: %llu CRC, %llu framing, %llu class\n", static_cast<unsigned long long>(crc),
                static_cast<unsigned long long>(framing), static_cast<unsigned long long>(cls));
}

// One framing fault at a time on a lossless class, each followed by a good cell,
// and the credits checked after each one
void test_framing_credits(Env& env, const TestArgs& args) {
    const int repeats = static_cast<int>(args.number("repeats", 3));
    env.config.class_enable = 0x03;
    env.config.classes[0].lossless = true;
    set_rates(env, reg::kRate200);
    randomize_links(env, 0.0, 0.0, 0);
    bring_up(env, first_ports(env.ports));

    struct Case {
        Fault fault;
        int cut;
        const char* name;
    };
    const Case cases[] = {
        {Fault::sop_inside, 0, "SOP after beat 0"}, {Fault::sop_inside, 1, "SOP after beat 1"},
        {Fault::sop_inside, 2, "SOP after beat 2"}, {Fault::eop_early, 0, "EOP on beat 0"},
        {Fault::eop_early, 1, "EOP on beat 1"},     {Fault::eop_early, 2, "EOP on beat 2"},
        {Fault::eop_missing, 3, "no EOP on beat 3"},
    };
    for (const Case& c : cases) {
        for (int r = 0; r < repeats; ++r) {
            const int port = env.rng.range(0, env.ports - 1);
            const int second_class = r % 2;
            const uint64_t framing_before = env.read_counter(reg::port_counter(port, reg::kFramingErrors));
            const int held = env.up[port].credits(0);
            const uint64_t start = env.cycle;
            const uint64_t key = env.make_cell(port, env.rng.range(0, env.ports - 1), 0, c.fault);
            env.store.at(key).cut_beat = c.cut;
            // The sender serves its credit classes in turn, so the second cell
            // is queued only once the faulted one has started on the link
            if (!env.run_until([&] { return env.up[port].idle(); }, 2000))
                throw TestFailure(std::string("cell with ") + c.name + " never left the sender of port " +
                                  std::to_string(port));
            env.make_cell(port, env.rng.range(0, env.ports - 1), second_class);
            env.drain(20000, 300);
            env.wait_counter_bound();
            const uint64_t framing = env.read_counter(reg::port_counter(port, reg::kFramingErrors)) - framing_before;
            std::ostringstream where;
            where << "port " << port << ", cell with " << c.name << " sent at cycle " << start << " (slot phase "
                  << (start - env.reset_end()) % 4 << "), then a class " << second_class << " cell: ";
            std::printf("INFO %s%llu framing errors, credits %d -> %d\n", where.str().c_str(),
                        static_cast<unsigned long long>(framing), held, env.up[port].credits(0));
            if (env.up[port].credits(0) != held) {
                std::ostringstream msg;
                msg << where.str() << "sender had " << held << " credits before, " << env.up[port].credits(0) << " after";
                env.error(msg.str());
            }
            if (framing != 1) {
                std::ostringstream msg;
                msg << where.str() << framing << " framing errors counted, 1 expected";
                env.error(msg.str());
            }
        }
    }
    finish(env, 40000);
}

// Register access rules: read-back masks, byte strobes, read-only and W1C bits,
// unmapped addresses and ports beyond NUM_PORTS, and the overcommit flag
void test_registers(Env& env, const TestArgs&) {
    env.power_on();
    env.apb.scramble_low_bits = true;

    struct Field {
        uint32_t addr;
        uint32_t mask;
    };
    std::vector<Field> fields = {{reg::kClassEnable, 0xFF}, {reg::kSchedCtrl, 0xFF71}, {reg::kPortUpMin, 0xFFFF},
                                 {reg::kIrqEnable, 0x1F}};
    for (int c = 0; c < kNumClasses; ++c) {
        const uint32_t base = reg::class_base(c);
        fields.push_back({base + reg::kClassCtrl, 0x73});
        fields.push_back({base + reg::kQuantum, 0xFFFF});
        fields.push_back({base + reg::kAdmit, 0xFF});
        fields.push_back({base + reg::kLlCredits, 0x7FF});
        fields.push_back({base + reg::kOqLimit, 0x1FF});
        fields.push_back({base + reg::kTxCredits, 0xFFFF});
    }
    for (int p = 0; p < env.ports; ++p) {
        const uint32_t base = reg::port_base(p);
        fields.push_back({base + reg::kRateInc, 0x1FFFF});
        fields.push_back({base + reg::kClassMap, 0xFFFFFF});
    }

    // Every field takes random values, and bits outside it read zero
    auto hex = [](uint32_t v) {
        std::ostringstream text;
        text << "0x" << std::hex << v;
        return text.str();
    };
    for (int round = 0; round < 2; ++round) {
        std::vector<uint32_t> written;
        for (const auto& f : fields) {
            written.push_back(static_cast<uint32_t>(env.rng.next()));
            env.write(f.addr, written.back());
        }
        for (size_t i = 0; i < fields.size(); ++i) {
            const uint32_t seen = env.read(fields[i].addr);
            if (seen != (written[i] & fields[i].mask))
                env.error("register " + hex(fields[i].addr) + " reads " + hex(seen) + " after writing " +
                          hex(written[i]));
        }
    }

    // Byte strobes
    env.write(reg::kPortUpMin, 0x1234);
    env.write(reg::kPortUpMin, 0xABCD, 0x1);
    env.require(env.read(reg::kPortUpMin) == 0x12CD, "PSTRB 0x1 did not limit the write to byte 0");
    env.write(reg::kPortUpMin, 0x5678, 0x2);
    env.require(env.read(reg::kPortUpMin) == 0x56CD, "PSTRB 0x2 did not limit the write to byte 1");
    env.write(reg::kPortUpMin, 64);

    // Read-only registers ignore writes without an error
    for (uint32_t addr : {reg::kId, reg::kParams, reg::kConfigStatus, reg::port_base(0) + reg::kPortStatus}) {
        const uint32_t before = env.read(addr);
        bool slverr = false;
        env.write(addr, ~before, 0xF, &slverr);
        env.require(!slverr, "write to read-only " + hex(addr) + " returned pslverr");
        env.require(env.read(addr) == before, "write to read-only " + hex(addr) + " changed it");
    }
    const uint32_t params = static_cast<uint32_t>(env.ports) | (8u << 8) | (1024u << 16);
    env.require(env.read(reg::kParams) == params, "PARAMS reads " + hex(env.read(reg::kParams)));

    // Unmapped and reserved addresses and ports beyond NUM_PORTS
    std::vector<uint32_t> unmapped = {0x0018, 0x001C, 0x0028, 0x0030, reg::class_base(0) + 0x18,
                                      reg::class_base(7) + 0x1C, 0x0200, 0x07FC, reg::port_base(0) + 0x10,
                                      reg::port_base(0) + 0x1C, 0xC000, 0xFFFC};
    if (env.ports < 32) {
        unmapped.push_back(reg::port_base(env.ports));
        unmapped.push_back(reg::port_base(31) + reg::kRateInc);
        unmapped.push_back(reg::class_counter(env.ports, 0, 0));
        unmapped.push_back(reg::port_counter(31, 0));
    }
    const uint32_t enable_before = env.read(reg::kClassEnable);
    for (uint32_t addr : unmapped) {
        bool slverr = false;
        const uint32_t value = env.read(addr, &slverr);
        env.require(slverr, "read of unmapped " + hex(addr) + " did not return pslverr");
        env.require(value == 0, "read of unmapped " + hex(addr) + " returned " + hex(value));
        env.write(addr, 0xFFFFFFFF, 0xF, &slverr);
        env.require(slverr, "write to unmapped " + hex(addr) + " did not return pslverr");
    }
    env.require(env.read(reg::kPortUpMin) == 64 && env.read(reg::kClassEnable) == enable_before,
                "a write to an unmapped address changed a register");

    // Reserves above IB_CELLS - IB_SPARE set the overcommit flag and its interrupt
    env.write(reg::kClassEnable, 0xFF);
    env.write(reg::kIrqStatus, 0x1F);
    env.write(reg::kIrqEnable, reg::kIrqConfigError);
    for (int c = 0; c < kNumClasses; ++c) env.write(reg::class_base(c) + reg::kClassCtrl, c < 2 ? 1 : 0);
    env.write(reg::class_base(0) + reg::kLlCredits, 508);
    env.write(reg::class_base(1) + reg::kLlCredits, 508);
    env.run(8);
    env.require((env.read(reg::kConfigStatus) & 1) == 0, "RESERVE_OVERCOMMIT set at exactly IB_CELLS - IB_SPARE");
    env.require(!env.irq(), "irq high with reserves within the buffer");
    env.write(reg::class_base(1) + reg::kLlCredits, 509);
    env.run(8);
    env.require((env.read(reg::kConfigStatus) & 1) == 1, "RESERVE_OVERCOMMIT not set one cell above the buffer");
    env.require((env.read(reg::kIrqStatus) & reg::kIrqConfigError) != 0, "IRQ_STATUS.CONFIG_ERROR not set");
    env.require(env.irq(), "irq not raised by CONFIG_ERROR");
    env.write(reg::kIrqStatus, reg::kIrqConfigError);
    env.run(8);
    env.require((env.read(reg::kIrqStatus) & reg::kIrqConfigError) == 0, "IRQ_STATUS bit did not clear on write 1");
    env.require(!env.irq(), "irq still high after clearing its cause");
}

void test_classes(Env& env, const TestArgs& args) {
    const uint64_t window = args.number("window", 12000);
    SwitchConfig& config = env.config;
    config.class_enable = 0x7F;
    for (int c = 0; c < 4; ++c) {
        config.classes[c].lossless = true;
        config.classes[c].ll_credits = 200;
        config.classes[c].quantum = static_cast<uint32_t>(c + 1);
    }
    config.classes[4].strict = true;
    config.classes[4].level = 1;
    config.classes[5].strict = true;
    config.classes[5].level = 2;
    config.classes[6].strict = true;
    config.classes[6].level = 2;
    for (int c = 0; c < kNumClasses; ++c) config.classes[c].oq_limit = 32;
    set_rates(env, reg::kRate200);
    config.ports[0].rate_inc = reg::kRateUnlimited;
    randomize_links(env, 0.0, 0.0, 4);
    for (auto& d : env.down) d.credit_delay_max = 4;

    std::vector<int> inputs;
    for (int p = 1; p < std::min(env.ports, 9); ++p) inputs.push_back(p);
    bring_up(env, first_ports(env.ports));

    // Sources send only to output 0
    std::array<uint64_t, kNumClasses> offered{};
    auto to_zero = [&](const std::array<double, kNumClasses>& weight, uint64_t warmup) {
        TrafficSpec spec;
        spec.load = 0.5;
        spec.ports = inputs;
        spec.class_weight = weight;
        spec.start = env.cycle;
        std::vector<double> slots(inputs.size(), env.slot(1));
        uint64_t window_start = ~0ull;
        offered.fill(0);
        env.traffic.reset(new Traffic(spec, slots, env.rng.next(),
                                      [&](int src, int, bool, uint32_t, int cls, uint64_t) {
                                          if (env.cycle >= window_start) ++offered[cls];
                                          env.make_cell(src, 0, cls);
                                      }));
        std::array<uint64_t, kNumClasses> before{};
        env.run(warmup);
        window_start = env.cycle;
        for (int c = 0; c < kNumClasses; ++c) before[c] = env.scoreboard.delivered[0][c];
        const uint64_t start = env.cycle;
        env.run(window);
        uint64_t total = 0;
        std::array<double, kNumClasses> share{};
        for (int c = 0; c < kNumClasses; ++c) {
            share[c] = static_cast<double>(env.scoreboard.delivered[0][c] - before[c]);
            total += env.scoreboard.delivered[0][c] - before[c];
        }
        for (auto& s : share) s = total ? s / total : 0.0;
        std::printf("INFO output 0: %.4f cells per cycle, shares", static_cast<double>(total) / (env.cycle - start));
        for (double s : share) std::printf(" %.4f", s);
        std::printf("\n");
        env.traffic.reset();
        env.drain(200000);
        return share;
    };
    auto near = [](double seen, double want, double tolerance) { return std::fabs(seen - want) <= tolerance; };

    // DWRR alone: shares follow the quanta 1:2:3:4
    auto share = to_zero({1, 1, 1, 1, 0, 0, 0, 0}, 3000);
    for (int c = 0; c < 4; ++c) {
        const double want = (c + 1) / 10.0;
        std::printf("MEASURE classes dwrr class %d share %.4f target %.4f\n", c, share[c], want);
        env.require(near(share[c], want, 0.01), "DWRR share of class " + std::to_string(c) + " off its quantum");
    }

    // A strict class below the link rate takes what it offers, the rest share by quanta
    const double strict_load = 0.2;
    const double total_offered = 0.5 * inputs.size() / env.slot(1);
    const double link = 0.25;
    const double weight4 = strict_load * link / total_offered;
    const double rest = (1.0 - weight4) / 4.0;
    share = to_zero({rest, rest, rest, rest, weight4, 0, 0, 0}, 3000);
    const double strict_offered = static_cast<double>(offered[4]) / (link * window);
    std::printf("MEASURE classes strict class 4 share %.4f, offered %.4f of the link\n", share[4], strict_offered);
    env.require(near(share[4], strict_offered, 0.01), "strict class did not get what it offered");
    for (int c = 0; c < 4; ++c) {
        const double want = (1.0 - share[4]) * (c + 1) / 10.0;
        env.require(near(share[c], want, 0.015), "DWRR share under a strict class, class " + std::to_string(c));
    }

    // Strict order: higher level first, then the higher class number
    share = to_zero({0, 0, 0, 0, 1, 1, 1, 0}, 3000);
    std::printf("MEASURE classes strict levels 4/5/6 shares %.4f %.4f %.4f\n", share[4], share[5], share[6]);
    env.require(share[6] > 0.99, "class 6 (level 2, higher number) must take the whole link");
    share = to_zero({0, 0, 0, 0, 1, 1, 0, 0}, 3000);
    std::printf("MEASURE classes strict levels 4/5 shares %.4f %.4f\n", share[4], share[5]);
    env.require(share[5] > 0.99, "class 5 (level 2) must take the whole link from class 4 (level 1)");

    finish(env);
    report_cells(env);
}

void test_pacing(Env& env, const TestArgs& args) {
    const uint64_t window = args.number("window", 20000);
    SwitchConfig& config = env.config;
    config.class_enable = 0x01;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 256;
    set_rates(env, reg::kRateUnlimited);
    const uint32_t rates[4] = {reg::kRate25, reg::kRate100, reg::kRate200, reg::kRateUnlimited};
    for (int o = 0; o < 4; ++o) config.ports[o].rate_inc = rates[o];
    randomize_links(env, 0.0, 0.0, 0);
    for (auto& d : env.down) d.credit_delay_max = 4;
    bring_up(env, first_ports(env.ports));

    // Two full-rate inputs per paced output keep it backlogged
    std::vector<std::vector<uint64_t>> starts(4);
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        if (cell.dest < 4) starts[cell.dest].push_back(first);
    };
    const uint64_t stop = env.cycle + 4000 + window;
    env.on_cycle.push_back([&] {
        if (env.cycle >= stop) return;
        for (int o = 0; o < 4; ++o) {
            for (int src : {o, o + 4}) {
                if (env.up[src].backlog() < 2) env.make_cell(src, o, 0);
            }
        }
    });
    env.run(4000 + window);
    env.on_cycle.clear();

    const uint64_t from = stop - window;
    for (int o = 0; o < 4; ++o) {
        std::vector<uint64_t> in;
        for (uint64_t t : starts[o])
            if (t >= from && t < stop) in.push_back(t);
        env.require(in.size() > 10, "too few cells at a paced output");
        if (in.size() < 2) continue;
        const double rate = static_cast<double>(in.size() - 1) / static_cast<double>(in.back() - in.front());
        const double want = std::min(rates[o] / 65536.0, 0.25);
        std::printf("MEASURE pacing output %d RATE_INC %u: %.5f cells per cycle (%.2f Gb/s), configured %.5f (%.2f Gb/s)\n",
                    o, rates[o], rate, gbps(rate), want, gbps(want));
        env.require(std::fabs(rate / want - 1.0) <= 0.005,
                    "output " + std::to_string(o) + " rate off its configured value by more than 0.5%");
    }
    env.scoreboard.on_delivered = nullptr;
    finish(env);
    report_cells(env);
}

void test_latency(Env& env, const TestArgs& args) {
    const int step = static_cast<int>(args.number("pair_step", 1));
    env.config.class_enable = 0x01;
    env.config.classes[0].lossless = true;
    set_rates(env, reg::kRate200);
    randomize_links(env, 0.0, 0.0, 0);
    bring_up(env, first_ports(env.ports));

    LatencyTable table(env.ports);
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) {
        table.add(cell.src, cell.dest, first - cell.arrival);
    };
    std::vector<std::pair<int, int>> pairs;
    for (int i = 0; i < env.ports; ++i)
        for (int j = 0; j < env.ports; ++j)
            if ((i * env.ports + j) % step == 0) pairs.emplace_back(i, j);
    for (size_t i = pairs.size(); i > 1; --i) std::swap(pairs[i - 1], pairs[env.rng.below(static_cast<uint32_t>(i))]);
    for (auto& pair : pairs) isolated_cell(env, pair.first, pair.second, 0);
    env.scoreboard.on_delivered = nullptr;

    const PairLatency all = table.overall();
    int worst_src = 0, worst_dest = 0;
    for (int i = 0; i < env.ports; ++i)
        for (int j = 0; j < env.ports; ++j)
            if (table.at(i, j).count && table.at(i, j).max == all.max) {
                worst_src = i;
                worst_dest = j;
            }
    std::printf("MEASURE latency zero-load over %zu pairs: min %llu mean %.2f max %llu cycles (worst pair %d->%d), limit 80\n",
                pairs.size(), static_cast<unsigned long long>(all.min), all.mean(),
                static_cast<unsigned long long>(all.max), worst_src, worst_dest);
    env.require(all.max <= 80, "zero-load latency above 80 cycles");
    finish(env, 40000);
}

// Blocks class 2 at every output by a zero output-queue limit
void block_class(Env& env, int cls, bool blocked) {
    env.config.classes[cls].oq_limit = blocked ? 0 : 256;
    env.write(reg::class_base(cls) + reg::kOqLimit, static_cast<uint32_t>(env.config.classes[cls].oq_limit));
}

void review_setup(Env& env, uint32_t rate) {
    SwitchConfig& config = env.config;
    config.class_enable = 0x05;
    config.classes[0].lossless = true;
    config.classes[2].lossless = true;
    config.classes[2].ll_credits = 128;
    set_rates(env, rate);
    randomize_links(env, 0.0, 0.0, 0);
    for (auto& d : env.down) d.credit_delay_max = 4;
    bring_up(env, first_ports(env.ports));
}

// Queues one class 2 cell for each listed pair while the class is blocked,
// releases them together and returns each cell's first beat out, counted from
// the release
std::vector<int64_t> release_together(Env& env, const std::vector<std::pair<int, int>>& pairs) {
    block_class(env, 2, true);
    env.run(8);
    for (auto& pair : pairs) env.make_cell(pair.first, pair.second, 2);
    env.run(120);
    env.require(env.scoreboard.pending() == pairs.size(), "class 2 cells left while their class was blocked");

    std::vector<int64_t> first(pairs.size(), -1);
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t cycle) {
        for (size_t k = 0; k < pairs.size(); ++k)
            if (pairs[k].first == cell.src && pairs[k].second == cell.dest) first[k] = static_cast<int64_t>(cycle);
    };
    block_class(env, 2, false);
    const int64_t release = static_cast<int64_t>(env.cycle);
    if (!env.run_until([&] { return env.scoreboard.pending() == 0; }, 2000))
        throw TestFailure("single cells not delivered after the release");
    env.scoreboard.on_delivered = nullptr;
    for (auto& cycle : first) cycle -= release;
    env.run(20);
    return first;
}

// The outputs' own delays come from a release of one cell from each of three
// other inputs to the same outputs, which any maximal matching takes at once.
// Each cell of the watched input is timed against the reference cell of its
// output, so the test never compares the delays of different outputs.
void test_three_single_cells(Env& env, const TestArgs& args) {
    const int trials = static_cast<int>(args.number("trials", 24));
    env.config.iter_budget = static_cast<int>(args.number("budget", 4));
    review_setup(env, reg::kRate200);

    double interval_sum = 0.0;
    double worst = 0.0;
    int64_t worst_first_lag = 0;
    int64_t worst_reference_spread = 0;
    for (int t = 0; t < trials; ++t) {
        const int input = env.rng.range(0, env.ports - 1);
        std::vector<int> outputs;
        while (outputs.size() < 3) {
            const int output = env.rng.range(0, env.ports - 1);
            if (std::find(outputs.begin(), outputs.end(), output) == outputs.end()) outputs.push_back(output);
        }

        std::vector<std::pair<int, int>> reference;
        std::vector<std::pair<int, int>> single;
        for (int k = 0; k < 3; ++k) {
            reference.emplace_back((input + 1 + k) % env.ports, outputs[k]);
            single.emplace_back(input, outputs[k]);
        }
        const std::vector<int64_t> base = release_together(env, reference);
        const std::vector<int64_t> leave = release_together(env, single);

        std::vector<int64_t> lag;
        for (int k = 0; k < 3; ++k) lag.push_back(leave[k] - base[k]);
        std::sort(lag.begin(), lag.end());
        const double interval = static_cast<double>(lag[2] - lag[0]) / 2.0;
        const int64_t spread = *std::max_element(base.begin(), base.end()) - *std::min_element(base.begin(), base.end());
        std::printf("INFO review_three_single_cells: input %d outputs %d %d %d, behind the reference by %lld %lld %lld cycles, reference spread %lld\n",
                    input, outputs[0], outputs[1], outputs[2], static_cast<long long>(lag[0]),
                    static_cast<long long>(lag[1]), static_cast<long long>(lag[2]), static_cast<long long>(spread));
        interval_sum += interval;
        worst = std::max(worst, interval);
        worst_first_lag = std::max(worst_first_lag, std::abs(lag[0]));
        worst_reference_spread = std::max(worst_reference_spread, spread);
    }

    const double mean = interval_sum / trials;
    std::printf("MEASURE review_three_single_cells: mean interval between the cells of one input %.2f cycles, worst %.2f "
                "(one per matching is 2), first cell behind the reference by at most %lld cycles, reference cells "
                "spread over at most %lld cycles\n",
                mean, worst, static_cast<long long>(worst_first_lag), static_cast<long long>(worst_reference_spread));
    env.require(worst <= 2.0, "single cells of one input not sent in consecutive matchings");

    // Each release can fall on either cycle of the two-cycle matching start,
    // so two releases may differ by one cycle
    env.require(worst_first_lag <= 1, "first single cell missed the matching that took the reference cells");
    finish(env, 40000);
}

void test_one_cell_voq(Env& env, const TestArgs& args) {
    const int trials = static_cast<int>(args.number("trials", 12));
    const uint64_t cycles = args.number("cycles", 8000);
    review_setup(env, reg::kRate200);

    // Many VOQs with exactly one cell each, released at once
    for (int t = 0; t < trials; ++t) {
        block_class(env, 2, true);
        env.run(8);
        const size_t before = env.scoreboard.pending();
        for (int p = 0; p < env.ports; ++p) {
            std::vector<int> outs;
            while (outs.size() < 4) {
                const int o = env.rng.range(0, env.ports - 1);
                if (std::find(outs.begin(), outs.end(), o) == outs.end()) outs.push_back(o);
            }
            for (int o : outs) env.make_cell(p, o, 2);
        }
        env.run(200);
        env.require(env.scoreboard.pending() == before + 4 * static_cast<size_t>(env.ports),
                    "class 2 cells left while their class was held");
        block_class(env, 2, false);
        env.drain(20000, 300);
    }

    // Light load keeps most VOQs at one cell
    TrafficSpec spec;
    spec.load = 0.15;
    spec.ports = first_ports(env.ports);
    spec.class_weight = {1, 0, 1, 0, 0, 0, 0, 0};
    spec.start = env.cycle;
    env.start_traffic(spec);
    env.run(cycles);
    finish(env);
    report_cells(env);
}

void test_deep_voq(Env& env, const TestArgs& args) {
    const int depth = static_cast<int>(args.number("depth", 40));
    review_setup(env, reg::kRateUnlimited);

    std::vector<std::vector<uint64_t>> starts(env.ports);
    env.scoreboard.on_delivered = [&](const Expected& cell, uint64_t first) { starts[cell.dest].push_back(first); };

    // Case 1: four inputs, each with one deep VOQ to its own output
    // Case 2: two inputs with deep VOQs to one output
    for (int round = 0; round < 2; ++round) {
        for (auto& s : starts) s.clear();
        block_class(env, 2, true);
        env.run(8);
        std::vector<int> outputs;
        if (round == 0) {
            for (int i = 0; i < 4; ++i) {
                for (int k = 0; k < depth; ++k) env.make_cell(i, (i + 1) % env.ports, 2);
                outputs.push_back((i + 1) % env.ports);
            }
        } else {
            for (int i = 4; i < 6; ++i)
                for (int k = 0; k < depth; ++k) env.make_cell(i, 7, 2);
            outputs.push_back(7);
        }
        env.run(static_cast<uint64_t>(depth) * 8 + 200);
        block_class(env, 2, false);
        env.drain(20000, 300);

        for (int o : outputs) {
            auto& s = starts[o];
            uint64_t gap = 0;
            for (size_t k = 1; k < s.size(); ++k) gap = std::max(gap, s[k] - s[k - 1]);
            std::printf("MEASURE review_deep_voq round %d output %d: %zu cells, largest start-to-start gap %llu cycles, %llu cycles first to last\n",
                        round, o, s.size(), static_cast<unsigned long long>(gap),
                        static_cast<unsigned long long>(s.empty() ? 0 : s.back() - s.front()));
            const size_t want = static_cast<size_t>(depth) * (round == 0 ? 1 : 2);
            env.require(s.size() == want, "deep VOQ cells missing at output " + std::to_string(o));
            env.require(gap <= 8, "deep VOQ did not drain back to back at output " + std::to_string(o));
        }
    }
    env.scoreboard.on_delivered = nullptr;
    finish(env, 40000);
    report_cells(env);
}

// Active ports and their setup for the performance runs
struct PerfSetup {
    std::vector<int> ports;
    std::vector<double> dest_weight;
    int classes = 1;
};

std::vector<int> parse_list(const std::string& text) {
    std::vector<int> list;
    std::stringstream stream(text);
    std::string item;
    while (std::getline(stream, item, ':'))
        if (!item.empty()) list.push_back(static_cast<int>(std::strtol(item.c_str(), nullptr, 0)));
    return list;
}

uint32_t rate_inc_of(int gbps) {
    switch (gbps) {
        case 25: return reg::kRate25;
        case 100: return reg::kRate100;
        case 200: return reg::kRate200;
        default: return static_cast<uint32_t>(std::lround(gbps / 0.01328125));
    }
}

// +ports_list names the active ports (the rest stay disabled), or +ports takes
// the first N. +rates gives each active port in turn a rate in Gb/s, and
// +classes=8 enables every class with the lower four lossless.
PerfSetup configure_perf(Env& env, const TestArgs& args, int active) {
    PerfSetup setup;
    const std::string list = args.text("ports_list", "");
    setup.ports = list.empty() ? first_ports(active) : parse_list(list);
    std::vector<int> sorted = setup.ports;
    std::sort(sorted.begin(), sorted.end());
    if (setup.ports.empty() || std::adjacent_find(sorted.begin(), sorted.end()) != sorted.end() ||
        sorted.front() < 0 || sorted.back() >= env.ports)
        throw TestFailure("+ports_list must name distinct ports below " + std::to_string(env.ports));

    SwitchConfig& config = env.config;
    setup.classes = static_cast<int>(args.number("classes", 1));
    if (setup.classes == 1) {
        config.class_enable = 0x01;
        config.classes[0].lossless = true;
        config.classes[0].ll_credits = 1000;
    } else if (setup.classes == kNumClasses) {
        config.class_enable = 0xFF;
        for (int c = 0; c < kNumClasses; ++c) {
            config.classes[c].lossless = c < 4;
            config.classes[c].ll_credits = 120;
        }
    } else {
        throw TestFailure("+classes must be 1 or 8");
    }
    config.iter_budget = static_cast<int>(args.number("budget", 4));
    if (config.iter_budget < 1 || config.iter_budget > 4) throw TestFailure("+budget must be 1 to 4");
    std::printf("INFO ports %zu (%s), classes %d, iteration budget %d\n", setup.ports.size(),
                list.empty() ? "the first ports" : list.c_str(), setup.classes, config.iter_budget);

    set_rates(env, reg::kRate200);
    const std::vector<int> rates = parse_list(args.text("rates", ""));
    if (!rates.empty()) {
        // Each output is sent its share of every input's cells in proportion to
        // its own rate, so every port carries the load at its own rate
        for (size_t i = 0; i < setup.ports.size(); ++i) {
            const int gbps = rates[i % rates.size()];
            if (gbps < 25 || gbps > 200) throw TestFailure("+rates must be 25 to 200 Gb/s");
            config.ports[setup.ports[i]].rate_inc = rate_inc_of(gbps);
            setup.dest_weight.push_back(gbps);
            std::printf("INFO port %d at %d Gb/s (RATE_INC %u)\n", setup.ports[i], gbps,
                        config.ports[setup.ports[i]].rate_inc);
        }
    }

    randomize_links(env, 0.0, 0.0, 0);
    for (auto& d : env.down) d.credit_delay_max = 8;
    bring_up(env, setup.ports);
    return setup;
}

struct PerfResult {
    double design_queue;
    double oq_queue;
    uint64_t offered;
    uint64_t delivered_bound;
    uint64_t delivered_window_end;
};

// Slots are counted at the fastest active port
PerfResult perf_run(Env& env, const PerfSetup& setup, double load, Pattern pattern, uint64_t slots,
                    uint64_t warmup_slots, uint64_t drain_slots, int zero_samples) {
    LatencyTable zero(env.ports);
    const std::vector<int>& ports = setup.ports;
    measure_zero_load(env, ports, zero_samples, zero);
    const PairLatency all = zero.overall();
    std::printf("MEASURE zero-load (permutations, %d samples per pair): min %llu mean %.2f max %llu cycles\n",
                zero_samples, static_cast<unsigned long long>(all.min), all.mean(),
                static_cast<unsigned long long>(all.max));

    double slot = env.slot(ports[0]);
    for (int p : ports) slot = std::min(slot, env.slot(p));
    const uint64_t start = env.cycle + 16;
    const uint64_t window_start = start + static_cast<uint64_t>(warmup_slots * slot);
    const uint64_t window_end = window_start + static_cast<uint64_t>(slots * slot);
    QueueMeter meter(env, zero, window_start, window_end);

    TrafficSpec spec;
    spec.load = load;
    spec.pattern = pattern;
    spec.ports = ports;
    spec.dest_weight = setup.dest_weight;
    if (setup.classes == kNumClasses) spec.class_weight.fill(1.0);
    spec.start = start;
    spec.stop = window_end;
    env.start_traffic(spec);

    const auto wall = std::chrono::steady_clock::now();
    const std::clock_t cpu = std::clock();
    const uint64_t first_cycle = env.cycle;
    env.run(window_end - env.cycle);
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall).count();
    const double cpu_seconds = static_cast<double>(std::clock() - cpu) / CLOCKS_PER_SEC;
    std::printf("MEASURE simulation speed %.0f cycles per second, %.0f per CPU second (%zu active ports of %d, load %.2f)\n",
                (env.cycle - first_cycle) / seconds, (env.cycle - first_cycle) / cpu_seconds, ports.size(), env.ports,
                load);

    PerfResult result{};
    result.delivered_window_end = meter.delivered_in_window();
    env.traffic.reset();
    env.run(static_cast<uint64_t>(drain_slots * slot));
    result.delivered_bound = meter.delivered();
    finish(env, 2000000);
    env.run_until([&] { return meter.oq_empty(); }, 100000);
    result.design_queue = meter.design_queue();
    result.oq_queue = meter.oq_queue();
    result.offered = meter.offered();
    for (const WaitSplit* split : {&meter.behind(), &meter.alone()})
        std::printf("MEASURE cells arriving %s: %llu, mean wait %.2f cycles, OQ model %.2f cycles\n",
                    split == &meter.behind() ? "behind an undelivered cell of their VOQ" : "at a VOQ with none undelivered",
                    static_cast<unsigned long long>(split->cells), split->cells ? split->design / split->cells : 0.0,
                    split->cells ? split->oq / split->cells : 0.0);
    for (size_t g = 0; g < meter.by_gap().size(); ++g) {
        const WaitSplit& split = meter.by_gap()[g];
        const uint64_t low = g ? QueueMeter::kGapEdges[g - 1] : 0;
        std::printf("MEASURE cells behind, %llu%s cycles after the one before: %llu, mean wait %.2f cycles, OQ model %.2f cycles\n",
                    static_cast<unsigned long long>(low),
                    g < std::size(QueueMeter::kGapEdges)
                        ? (" to " + std::to_string(QueueMeter::kGapEdges[g] - 1)).c_str()
                        : " or more",
                    static_cast<unsigned long long>(split.cells), split.cells ? split.design / split.cells : 0.0,
                    split.cells ? split.oq / split.cells : 0.0);
    }
    for (int p : ports) {
        const WaitSplit& split = meter.by_input()[p];
        std::printf("MEASURE input %d: %llu cells, mean wait %.2f cycles, OQ model %.2f cycles\n", p,
                    static_cast<unsigned long long>(split.cells), split.cells ? split.design / split.cells : 0.0,
                    split.cells ? split.oq / split.cells : 0.0);
    }
    std::printf("INFO window %llu cycles, %llu cells arrived in it\n", static_cast<unsigned long long>(window_end - window_start),
                static_cast<unsigned long long>(meter.window_cells()));
    return result;
}

void test_perf_queue(Env& env, const TestArgs& args) {
    const int requested = static_cast<int>(args.number("ports", static_cast<uint64_t>(env.ports)));
    const double load = args.real("load", 0.8);
    const uint64_t slots = args.number("slots", 5000);
    const uint64_t warmup = args.number("warmup", slots / 10 + 200);
    const PerfSetup setup = configure_perf(env, args, requested);
    if (setup.classes != 1 || !setup.dest_weight.empty())
        throw TestFailure("the queue target is defined for one class at one rate");
    const int active = static_cast<int>(setup.ports.size());
    const PerfResult r = perf_run(env, setup, load, Pattern::uniform, slots, warmup, 1000,
                                  static_cast<int>(args.number("zero_samples", 2)));
    const double bound = 5.0 * active * load / (2.0 * (1.0 - load));
    std::printf("MEASURE %s: N %d load %.2f slots %llu mean total queue %.2f cells, OQ model %.2f cells, bound %.2f, ratio %.2f\n",
                args.test.c_str(), active, load, static_cast<unsigned long long>(slots), r.design_queue, r.oq_queue,
                bound, r.oq_queue > 0 ? r.design_queue / r.oq_queue : 0.0);
    env.require(r.design_queue <= bound, "mean total queue above 5*N*load/(2*(1-load))");
    env.require(r.design_queue <= 5.0 * r.oq_queue, "mean total queue above five times the OQ model");
}

void test_perf_tput(Env& env, const TestArgs& args) {
    const int requested = static_cast<int>(args.number("ports", static_cast<uint64_t>(env.ports)));
    const double load = args.real("load", 0.95);
    const uint64_t slots = args.number("slots", 5000);
    const std::string name = args.text("pattern", "uniform");
    const Pattern pattern = name == "diagonal" ? Pattern::diagonal : name == "hotspot" ? Pattern::hotspot : Pattern::uniform;
    const PerfSetup setup = configure_perf(env, args, requested);
    if (pattern != Pattern::uniform && !setup.dest_weight.empty())
        throw TestFailure("mixed rates are sent uniformly weighted by rate only");
    const int active = static_cast<int>(setup.ports.size());
    const PerfResult r = perf_run(env, setup, load, pattern, slots, args.number("warmup", 200),
                                  args.number("drain_slots", 500), 1);
    const double ratio = r.offered ? static_cast<double>(r.delivered_bound) / r.offered : 0.0;
    const double naive = r.offered ? static_cast<double>(r.delivered_window_end) / r.offered : 0.0;
    std::printf("MEASURE %s: %s N %d load %.2f slots %llu offered %llu delivered %llu (%.4f%%), delivered by the window end %.4f%%\n",
                args.test.c_str(), pattern_name(pattern), active, load, static_cast<unsigned long long>(slots),
                static_cast<unsigned long long>(r.offered), static_cast<unsigned long long>(r.delivered_bound),
                100.0 * ratio, 100.0 * naive);
    env.require(ratio >= 0.995, "delivered throughput below 99.5% of offered load");

    // The drain alone would pass a switch a little below the load, because its
    // backlog leaves during the drain. Counted at the window end, the cells
    // still queued should be about the mean total queue, which the queue
    // target bounds by 5N*load/(2(1-load)), this share of the offered cells.
    const double queued_share = 5.0 / (2.0 * (1.0 - load) * static_cast<double>(slots));
    env.require(naive >= 0.995 - queued_share, "throughput counted at the window end below 99.5% less the queue bound");
}

void test_sim_speed(Env& env, const TestArgs& args) {
    const uint64_t cycles = args.number("cycles", 20000);
    configure_perf(env, args, env.ports);
    TrafficSpec spec;
    spec.load = args.real("load", 0.9);
    spec.ports = first_ports(env.ports);
    spec.start = env.cycle;
    env.start_traffic(spec);
    const auto wall = std::chrono::steady_clock::now();
    const std::clock_t cpu = std::clock();
    env.run(cycles);
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall).count();
    const double cpu_seconds = static_cast<double>(std::clock() - cpu) / CLOCKS_PER_SEC;
    std::printf("MEASURE sim_speed: %d ports, load %.2f: %.0f cycles per second, %.0f per CPU second (%llu cycles in %.1f s)\n",
                env.ports, spec.load, cycles / seconds, cycles / cpu_seconds, static_cast<unsigned long long>(cycles),
                seconds);
    finish(env);
    report_cells(env);
}

void test_drain_rule(Env& env, const TestArgs& args) {
    const uint64_t slots = args.number("slots", 2480);
    const PerfSetup setup = configure_perf(env, args, env.ports);
    const PerfResult r = perf_run(env, setup, 0.95, Pattern::uniform, slots, 200, 500, 1);
    const double ratio = static_cast<double>(r.delivered_bound) / r.offered;
    const double naive = static_cast<double>(r.delivered_window_end) / r.offered;
    std::printf("MEASURE review_drain_rule: %llu slots, delivered after the drain %.4f%%, counted at the window end %.4f%%\n",
                static_cast<unsigned long long>(slots), 100.0 * ratio, 100.0 * naive);
    env.require(ratio >= 0.995, "throughput after the drain below 99.5%");
    env.require(naive <= ratio, "counting at the window end cannot deliver more");
}

void test_multicast(Env& env, const TestArgs& args) {
    const uint64_t cycles = args.number("cycles", 8000);
    env.config.class_enable = 0x03;
    env.config.classes[0].lossless = true;
    set_rates(env, reg::kRate200);
    randomize_links(env, 0.05, 0.02, 4);
    bring_up(env, first_ports(env.ports));
    TrafficSpec spec;
    spec.load = 0.4;
    spec.ports = first_ports(env.ports);
    spec.class_weight = {1, 1, 0, 0, 0, 0, 0, 0};
    spec.mcast_fraction = 0.05;
    spec.mcast_class = 1;
    spec.start = env.cycle;
    env.start_traffic(spec);
    env.run(cycles);
    finish(env);
    std::printf("MEASURE multicast_accept: %llu multicast copies expected, %llu delivered\n",
                static_cast<unsigned long long>(env.scoreboard.mcast_expected),
                static_cast<unsigned long long>(env.scoreboard.mcast_delivered));
    env.require(env.scoreboard.mcast_expected > 0, "no multicast cell was sent");
    report_cells(env);
}

}  // namespace

void test_resets(Env& env, const TestArgs& args);
void test_apb_register_reset(Env& env, const TestArgs& args);
void test_port_disable_full(Env& env, const TestArgs& args);
void test_port_disable_several(Env& env, const TestArgs& args);
void test_port_disable_oq(Env& env, const TestArgs& args);
void test_port_disable_after_reset(Env& env, const TestArgs& args);
void test_lossy_no_drop(Env& env, const TestArgs& args);
void test_admission_threshold(Env& env, const TestArgs& args);
void test_lossless_hotspot_stall(Env& env, const TestArgs& args);
void test_port_up_link_delay(Env& env, const TestArgs& args);
void test_ecc(Env& env, const TestArgs& args);
void test_quarantine(Env& env, const TestArgs& args);
void test_sched_mode_change(Env& env, const TestArgs& args);
std::function<void(Env&, const TestArgs&)> with_starter(std::function<void(Env&, const TestArgs&)> body);
void test_mcast_mix(Env& env, const TestArgs& args);
void test_mcast_half_blocked(Env& env, const TestArgs& args);
void test_mcast_order_pairs(Env& env, const TestArgs& args);
void test_review_mcast_order(Env& env, const TestArgs& args);
void test_review_mcast_alternate(Env& env, const TestArgs& args);
void test_mcast_lossless_backpressure(Env& env, const TestArgs& args);
void test_mcast_weight(Env& env, const TestArgs& args);
void test_free_list_lossless(Env& env, const TestArgs& args);
void test_stress(Env& env, const TestArgs& args);
void test_stress_mcast_flush(Env& env, const TestArgs& args);
void test_stress_edge(Env& env, const TestArgs& args);
void test_review_qps_full_oq(Env& env, const TestArgs& args);
void test_review_mcast_two_classes(Env& env, const TestArgs& args);
void test_review_mcast_free_list(Env& env, const TestArgs& args);
void test_mcast_claim_coincidence(Env& env, const TestArgs& args);
void test_class_runtime(Env& env, const TestArgs& args);
void test_reserve_overcommit(Env& env, const TestArgs& args);
void test_pacing_burst(Env& env, const TestArgs& args);
void test_mcast_flap_held(Env& env, const TestArgs& args);
void test_perf_tput_mixed(Env& env, const TestArgs& args);
void test_review_mixed_sequence(Env& env, const TestArgs& args);
void test_review_mixed_qps(Env& env, const TestArgs& args);
void test_review_mixed_late_claim(Env& env, const TestArgs& args);
void test_review_mixed_disable(Env& env, const TestArgs& args);
void test_review_mixed_walker(Env& env, const TestArgs& args);
void test_review_mixed_head_advance(Env& env, const TestArgs& args);
void test_mixed_late_claim_disable(Env& env, const TestArgs& args);
void test_mixed_quarantine_after_disable(Env& env, const TestArgs& args);
void test_mixed_drain_three_states(Env& env, const TestArgs& args);
void test_port_disable_input_and_output(Env& env, const TestArgs& args);
void test_counter_timing(Env& env, const TestArgs& args);
void test_counter_high_word(Env& env, const TestArgs& args);
void test_port_up_min_runtime(Env& env, const TestArgs& args);
void test_tx_credits_runtime(Env& env, const TestArgs& args);
void test_mcast_weight_lowered(Env& env, const TestArgs& args);
void test_ecc_log_clear_same_cycle(Env& env, const TestArgs& args);
void test_ecc_log_lowest_port(Env& env, const TestArgs& args);
void test_arrival_mcast_flap(Env& env, const TestArgs& args);
void test_arrival_mcast_held(Env& env, const TestArgs& args);
void test_arrival_mcast_all_down(Env& env, const TestArgs& args);
void test_arrival_unicast(Env& env, const TestArgs& args);
void test_arrival_truncated_verdicts(Env& env, const TestArgs& args);
void test_port_up_low_both_resets(Env& env, const TestArgs& args);
void test_port_up_low_core_reset(Env& env, const TestArgs& args);
void test_port_up_low_disabled_reset(Env& env, const TestArgs& args);
void test_port_up_low_register_reset(Env& env, const TestArgs& args);

const TestEntry* find_test(const std::string& test) {
    static const std::vector<TestEntry> table = {
        {"model_selftest", false, nullptr},
        {"smoke", true, test_smoke},
        {"uniform", true, with_starter(test_uniform)},
        {"overload_all_to_one", true, test_overload},
        {"errors", true, test_errors},
        {"classes", true, test_classes},
        {"registers", true, test_registers},
        {"framing_credits", true, test_framing_credits},
        {"pacing", true, test_pacing},
        {"resets", true, test_resets},
        {"apb_register_reset", true, test_apb_register_reset},
        {"latency", true, test_latency},
        {"review_three_single_cells", true, with_starter(test_three_single_cells)},
        {"review_one_cell_voq", true, with_starter(test_one_cell_voq)},
        {"review_deep_voq", true, test_deep_voq},
        {"review_drain_rule", true, test_drain_rule},
        {"multicast_accept", true, test_multicast},
        {"sim_speed", true, test_sim_speed},
        {"port_disable_full", true, test_port_disable_full},
        {"port_disable_several", true, test_port_disable_several},
        {"port_disable_oq", true, test_port_disable_oq},
        {"port_disable_after_reset", true, test_port_disable_after_reset},
        {"lossy_no_drop", true, test_lossy_no_drop},
        {"admission_threshold", true, test_admission_threshold},
        {"lossless_hotspot_stall", true, test_lossless_hotspot_stall},
        {"port_up_link_delay", true, test_port_up_link_delay},
        {"ecc", true, test_ecc},
        {"quarantine", true, test_quarantine},
        {"perf_queue", true, with_starter(test_perf_queue)},
        {"perf_tput", true, with_starter(test_perf_tput)},
        {"sched_mode_change", true, test_sched_mode_change},
        {"mcast_mix", true, test_mcast_mix},
        {"mcast_half_blocked", true, test_mcast_half_blocked},
        {"mcast_order_pairs", true, test_mcast_order_pairs},
        {"review_mcast_order", true, test_review_mcast_order},
        {"review_mcast_alternate", true, test_review_mcast_alternate},
        {"mcast_lossless_backpressure", true, test_mcast_lossless_backpressure},
        {"mcast_weight", true, test_mcast_weight},
        {"free_list_lossless", true, test_free_list_lossless},
        {"stress", true, test_stress},
        {"stress_mcast_flush", true, test_stress_mcast_flush},
        {"stress_edge", true, test_stress_edge},
        {"review_qps_full_oq", true, with_starter(test_review_qps_full_oq)},
        {"review_mcast_two_classes", true, test_review_mcast_two_classes},
        {"review_mcast_free_list", true, test_review_mcast_free_list},
        {"mcast_claim_coincidence", true, test_mcast_claim_coincidence},
        {"class_runtime", true, test_class_runtime},
        {"reserve_overcommit", true, test_reserve_overcommit},
        {"pacing_burst", true, test_pacing_burst},
        {"mcast_flap_held", true, test_mcast_flap_held},
        {"perf_tput_diagonal_mc", true, with_starter(test_perf_tput_mixed)},
        {"perf_tput_hotspot_mc", true, with_starter(test_perf_tput_mixed)},
        {"review_mixed_sequence", true, test_review_mixed_sequence},
        {"review_mixed_qps", true, with_starter(test_review_mixed_qps)},
        {"review_mixed_late_claim", true, test_review_mixed_late_claim},
        {"review_mixed_disable", true, test_review_mixed_disable},
        {"review_mixed_quarantine", true, test_quarantine},
        {"review_mixed_walker", true, test_review_mixed_walker},
        {"review_mixed_head_advance", true, test_review_mixed_head_advance},
        {"mixed_late_claim_disable", true, test_mixed_late_claim_disable},
        {"mixed_quarantine_after_disable", true, test_mixed_quarantine_after_disable},
        {"mixed_drain_three_states", true, test_mixed_drain_three_states},
        {"port_disable_input_and_output", true, test_port_disable_input_and_output},
        {"counter_timing", true, test_counter_timing},
        {"counter_high_word", true, test_counter_high_word},
        {"port_up_min_runtime", true, test_port_up_min_runtime},
        {"tx_credits_runtime", true, test_tx_credits_runtime},
        {"mcast_weight_lowered", true, test_mcast_weight_lowered},
        {"ecc_log_clear_same_cycle", true, test_ecc_log_clear_same_cycle},
        {"ecc_log_lowest_port", true, test_ecc_log_lowest_port},
        {"arrival_mcast_flap", true, test_arrival_mcast_flap},
        {"arrival_mcast_held", true, test_arrival_mcast_held},
        {"arrival_mcast_complete", true, test_arrival_mcast_held},
        {"arrival_mcast_all_down", true, test_arrival_mcast_all_down},
        {"arrival_unicast", true, test_arrival_unicast},
        {"arrival_truncated_verdicts", true, test_arrival_truncated_verdicts},
        {"port_up_low_both_resets", true, test_port_up_low_both_resets},
        {"port_up_low_core_reset", true, test_port_up_low_core_reset},
        {"port_up_low_disabled_reset", true, test_port_up_low_disabled_reset},
        {"port_up_low_register_reset", true, test_port_up_low_register_reset},
    };
    const TestEntry* best = nullptr;
    size_t best_length = 0;
    for (const auto& entry : table) {
        const size_t n = std::string(entry.name).size();
        if (test.compare(0, n, entry.name) == 0 && n > best_length) {
            best = &entry;
            best_length = n;
        }
    }
    return best;
}

}  // namespace mcq
