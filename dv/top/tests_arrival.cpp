// Cells whose arrival spans a port disable, and verdicts of cells cut short by a framing error
#include <cstdio>
#include <map>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "env.h"
#include "flush_model.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

// Register timing of a lossless cell with no reserve left, from its first beat
constexpr uint64_t kProtocolCauseRead = 7;
constexpr uint64_t kProtocolCauseIrq = 9;

// Sends the next cell of one sender with beat k in cycle offsets[k] after
// its first beat. The sender is paused once the first beat is out, so no
// other cell follows until the test lets it.
class BeatScript {
public:
    explicit BeatScript(Env& env) : env_(env) {
        env_.on_cycle.push_back([this] { tick(); });
    }

    void send(int port, const std::vector<uint64_t>& offsets) {
        port_ = port;
        offsets_ = offsets;
        beats_.assign(offsets.size(), kNever);
        sent_ = 0;
        env_.up[port].gap_between = 0.0;
        env_.up[port].gap_inside = 1.0;
        env_.up[port].paused = false;
        active_ = true;
    }

    bool done() const { return !active_; }
    uint64_t beat(size_t k) const { return k < beats_.size() ? beats_[k] : kNever; }
    uint64_t first() const { return beat(0); }
    uint64_t last() const { return beats_.empty() ? kNever : beats_.back(); }

    void wait_first(uint64_t limit) {
        if (!env_.run_until([&] { return first() != kNever; }, limit))
            throw TestFailure("testbench: the scripted cell never started");
    }
    void wait_done(uint64_t limit) {
        if (!env_.run_until([&] { return done(); }, limit))
            throw TestFailure("testbench: the scripted cell did not send all its beats");
    }

private:
    void tick() {
        if (!active_) return;
        Upstream& up = env_.up[static_cast<size_t>(port_)];
        const uint64_t now = env_.cycle - 1;
        if (env_.last_rx_beat[static_cast<size_t>(port_)] == now) {
            if (sent_ == 0) up.paused = true;
            beats_[sent_++] = now;
        }
        if (sent_ == offsets_.size()) {
            up.gap_inside = 0.0;
            active_ = false;
            return;
        }
        if (sent_ == 0) return;
        const uint64_t due = beats_[0] + offsets_[sent_];
        if (env_.cycle > due) throw TestFailure("testbench: a scripted beat missed its cycle");
        up.gap_inside = env_.cycle == due ? 0.0 : 1.0;
    }

    Env& env_;
    int port_ = 0;
    std::vector<uint64_t> offsets_;
    std::vector<uint64_t> beats_;
    size_t sent_ = 0;
    bool active_ = false;
};

// Level of port_up of one port, cycle by cycle
class PortWatch {
public:
    PortWatch(Env& env, int port) : env_(env), port_(port) {
        env_.on_cycle.push_back([this] {
            const bool up = (env_.up_mask() >> port_) & 1;
            if (up != level_) changes_.emplace_back(env_.cycle - 1, up);
            level_ = up;
        });
    }

    bool up_at(uint64_t cycle) const {
        bool up = true;
        for (const auto& change : changes_)
            if (change.first <= cycle) up = change.second;
        return up;
    }

    // port_up was low in some cycle of [from, to]
    bool low_within(uint64_t from, uint64_t to) const {
        if (!up_at(from)) return true;
        for (const auto& change : changes_)
            if (change.first > from && change.first <= to && !change.second) return true;
        return false;
    }

private:
    Env& env_;
    int port_;
    bool level_ = true;
    std::vector<std::pair<uint64_t, bool>> changes_;
};

// Copies of one cell seen at each output, whatever the scoreboard makes of them
class CopyWatch {
public:
    CopyWatch(Env& env, uint64_t key) : key_(key) {
        for (int p = 0; p < env.ports; ++p) {
            auto inner = env.down[static_cast<size_t>(p)].on_cell;
            env.down[static_cast<size_t>(p)].on_cell = [this, inner, p](const ReceivedCell& cell) {
                const HeaderView header = parse_header(cell.words);
                if (cell_key(header.src, header.seq) == key_) seen_[p].push_back(cell.first_cycle);
                inner(cell);
            };
        }
    }
    size_t copies(int port) const {
        auto found = seen_.find(port);
        return found == seen_.end() ? 0 : found->second.size();
    }
    uint64_t first_at(int port) const { return copies(port) ? seen_.at(port).front() : kNever; }

private:
    uint64_t key_;
    std::map<int, std::vector<uint64_t>> seen_;
};

uint32_t bit(int port) { return 1u << port; }

// Cycle in which a read of PORT_STATUS showing DISABLED completed
uint64_t disabled_cycle(Env& env, int port, uint64_t limit) {
    if (!wait_disabled(env, port, limit)) throw TestFailure("port " + std::to_string(port) + " did not report DISABLED");
    return env.cycle;
}

void enable_port(Env& env, int port) {
    env.config.ports[port].enable = true;
    env.write(reg::port_base(port) + reg::kPortCtrl, 1);
    if (!env.run_until([&] { return ((env.up_mask() >> port) & 1) != 0; }, 2000))
        throw TestFailure("port_up of port " + std::to_string(port) + " did not rise after the enable");
}

void bring_up_every_port(Env& env, int lossless_class) {
    SwitchConfig& config = env.config;
    config.port_up_min = 0;
    if (lossless_class >= 0) config.classes[lossless_class].lossless = true;
    set_links(env, 0.0, 0.0, 0);
    for (auto& u : env.up) u.paused = true;
    bring_up(env, ports_except(env, 0));
    env.apb.idle_chance = 0.0;
}

// FLUSH_DROPS of one input and class as the model gives it, least and most
std::pair<uint64_t, uint64_t> model_flush(Env& env, int port, int cls) {
    const auto unseen = env.model.tally_unseen();
    const auto& u = unseen[static_cast<size_t>(port)][static_cast<size_t>(cls)];
    const uint64_t low = env.model.predicted.per_class[port][cls][reg::kFlushDrops] + env.scoreboard.flushed[port][cls] +
                         u.copies;
    return {low, low + env.model.flush_slack[port][cls] + u.maybe_copies};
}

void report_flush(Env& env, const char* test, int port, int cls) {
    const auto want = model_flush(env, port, cls);
    const uint64_t seen = env.read_counter(reg::class_counter(port, cls, reg::kFlushDrops));
    std::printf("MEASURE %s: FLUSH_DROPS of input %d class %d reads %llu, model %llu to %llu\n", test, port, cls,
                static_cast<unsigned long long>(seen), static_cast<unsigned long long>(want.first),
                static_cast<unsigned long long>(want.second));
}

void report_copies(const CopyWatch& watch, const char* test, int port) {
    std::printf("MEASURE %s: output %d received %zu copies of the cell", test, port, watch.copies(port));
    if (watch.copies(port)) std::printf(", the first in cycle %llu", static_cast<unsigned long long>(watch.first_at(port)));
    std::printf("\n");
}

// Beats 0 and 1 two cycles apart, beat 2 and the last beat long after, so
// that a disable and an enable of an output fit between them
std::vector<uint64_t> long_cell(const TestArgs& args) {
    return {0, 2, args.number("beat2", 62), args.number("beat3", 212)};
}

}  // namespace

// A multicast cell of input 0 for outputs 1 and 2 whose port 1 goes down
// after its first beat and is up again by its last. Output 1 must get no
// copy, and the lost copy is one FLUSH_DROPS of input 0 and the class.
void test_arrival_mcast_flap(Env& env, const TestArgs& args) {
    const int input = 0, lost = 1, kept = 2, cls = 0;
    BeatScript script(env);
    PortWatch watch(env, lost);
    bring_up_every_port(env, -1);
    env.run(40);

    const uint64_t key = env.make_mcast(input, bit(lost) | bit(kept), cls);
    CopyWatch copies(env, key);
    script.send(input, long_cell(args));
    script.wait_first(100);
    disable_port(env, lost);
    const uint64_t disabled = disabled_cycle(env, lost, 4000);
    enable_port(env, lost);
    const uint64_t rose = env.cycle;
    script.wait_done(1000);
    std::printf("INFO beats in cycles %llu %llu %llu %llu, DISABLED read in cycle %llu, port_up back in %llu\n",
                static_cast<unsigned long long>(script.beat(0)), static_cast<unsigned long long>(script.beat(1)),
                static_cast<unsigned long long>(script.beat(2)), static_cast<unsigned long long>(script.beat(3)),
                static_cast<unsigned long long>(disabled), static_cast<unsigned long long>(rose));
    if (!watch.low_within(script.first(), script.last()) || !watch.up_at(script.last()))
        throw TestFailure("testbench: port_up of port 1 was not low during the cell and high again by its last beat");

    steps::finish(env);
    report_copies(copies, "arrival_mcast_flap", lost);
    report_copies(copies, "arrival_mcast_flap", kept);
    report_flush(env, "arrival_mcast_flap", input, cls);
    env.require(copies.copies(kept) == 1, "output 2 did not receive exactly one copy");
    env.require(copies.copies(lost) == 0, "output 1 received a copy although its port_up was low during the cell");
    report_cells(env);
}

// Input 0's multicast queue of class 0 is held behind output 2, which
// sends nothing at a RATE_INC of zero. A cell for outputs 1 and 2 arrives
// while port 1 goes down, waits behind the held head while port 1 is
// enabled again, and leaves once output 2 is freed. With +late=1 its last
// beat comes after DISABLED reads one, otherwise during the drain. With
// +complete=1 the cell is whole before the disable.
void test_arrival_mcast_held(Env& env, const TestArgs& args) {
    const int input = 0, lost = 1, kept = 2, cls = 0;
    const bool late = args.number("late", 0) != 0;
    const bool complete = args.number("complete", 0) != 0;
    const char* name = args.test.c_str();
    BeatScript script(env);
    PortWatch watch(env, lost);
    bring_up_every_port(env, -1);

    env.write(reg::port_base(kept) + reg::kRateInc, 0);
    env.config.ports[kept].rate_inc = 0;
    set_oq_limit(env, cls, 14);
    env.run(kWriteEffect + 4);
    env.up[input].gap_between = 0.0;
    env.up[input].paused = false;
    for (int k = 0; k < 6; ++k) env.make_mcast(input, bit(kept), cls);
    if (!env.run_until([&] { return env.up[input].idle(); }, 2000)) throw TestFailure("testbench: the head cells were not sent");
    env.up[input].paused = true;
    env.run(400);
    const uint64_t ahead = env.scoreboard.pending();
    std::printf("INFO %llu of the six cells for output 2 still wait\n", static_cast<unsigned long long>(ahead));
    if (ahead == 0) throw TestFailure("testbench: output 2 sent every head cell, so nothing holds the queue");

    const uint64_t key = env.make_mcast(input, bit(lost) | bit(kept), cls);
    CopyWatch copies(env, key);
    uint64_t disabled = kNever;
    if (complete) {
        script.send(input, {0, 1, 2, 3});
        script.wait_done(100);
        env.run(20);
        disable_port(env, lost);
        disabled = disabled_cycle(env, lost, 4000);
        const auto flushed = predict_flush(env, bit(lost), 0, disabled);
        std::printf("INFO %zu copies discarded by the disable\n", flushed.size());
        env.require(flushed.size() == 1, "the held cell should lose exactly its copy for output 1");
    } else {
        const std::vector<uint64_t> offsets =
            late ? std::vector<uint64_t>{0, 2, 120, 160} : std::vector<uint64_t>{0, 2, 14, 24};
        script.send(input, offsets);
        script.wait_first(100);
        env.run(1);
        disable_port(env, lost);
        disabled = disabled_cycle(env, lost, 4000);
        script.wait_done(1000);
        if (!watch.low_within(script.last(), script.last()))
            throw TestFailure("testbench: port_up of port 1 was not low at the last beat");
        if (late && disabled > script.last())
            throw TestFailure("testbench: the last beat came before DISABLED read one");
        if (!late && disabled < script.last()) throw TestFailure("testbench: the last beat came after DISABLED read one");
    }
    std::printf("INFO cell beats from cycle %llu to %llu, DISABLED read in cycle %llu\n",
                static_cast<unsigned long long>(script.first()), static_cast<unsigned long long>(script.last()),
                static_cast<unsigned long long>(disabled));

    // Port 1 comes back while the cell still waits behind the held head
    enable_port(env, lost);
    env.run(300);
    env.require(copies.copies(kept) == 0, "testbench: the cell left output 2 while its queue was held");
    env.write(reg::port_base(kept) + reg::kRateInc, reg::kRateUnlimited);
    env.config.ports[kept].rate_inc = reg::kRateUnlimited;

    steps::finish(env);
    report_copies(copies, name, lost);
    report_copies(copies, name, kept);
    report_flush(env, name, input, cls);
    env.require(copies.copies(kept) == 1, "output 2 did not receive exactly one copy");
    env.require(copies.copies(lost) == 0, "output 1 received a copy although its port went down while the cell waited");
    report_cells(env);
}

// A multicast cell for outputs 1 and 2 whose ports both go down after its
// first beat and are up again by its last. It passed check 4 on beat 0, so
// it is admitted, sends no copy, and adds two to FLUSH_DROPS. With
// +lossless=1 its class is lossless and its credit must come back once.
void test_arrival_mcast_all_down(Env& env, const TestArgs& args) {
    const int input = 0, first_out = 1, second_out = 2;
    const bool lossless = args.number("lossless", 0) != 0;
    const int cls = lossless ? 1 : 0;
    const char* name = args.test.c_str();
    BeatScript script(env);
    PortWatch first_watch(env, first_out);
    PortWatch second_watch(env, second_out);
    bring_up_every_port(env, lossless ? cls : -1);
    env.run(40);

    const uint64_t key = env.make_mcast(input, bit(first_out) | bit(second_out), cls);
    CopyWatch copies(env, key);
    script.send(input, long_cell(args));
    script.wait_first(100);
    disable_port(env, first_out);
    disable_port(env, second_out);
    disabled_cycle(env, first_out, 4000);
    disabled_cycle(env, second_out, 4000);
    enable_port(env, first_out);
    enable_port(env, second_out);
    script.wait_done(1000);
    for (const PortWatch* w : {&first_watch, &second_watch})
        if (!w->low_within(script.first(), script.last()) || !w->up_at(script.last()))
            throw TestFailure("testbench: an output was not down during the cell and up again by its last beat");

    steps::finish(env);
    report_copies(copies, name, first_out);
    report_copies(copies, name, second_out);
    report_flush(env, name, input, cls);
    std::printf("MEASURE %s: RX_CELLS of input %d class %d reads %llu\n", name, input, cls,
                static_cast<unsigned long long>(env.read_counter(reg::class_counter(input, cls, reg::kRxCells))));
    env.require(copies.copies(first_out) + copies.copies(second_out) == 0,
                "a copy left although every output of the cell went down during its arrival");
    report_cells(env);
}

// A unicast cell for output 1 whose last beat arrives while port 1 is down.
// With +flap=0 the last beat comes during the drain, so the cell is queued
// when the flush runs and is discarded and counted in FLUSH_DROPS of its
// input. With +flap=1 the last beat comes long after the disable. If
// DISABLED reads one only after the last beat, the flush has waited for the
// cell and must discard it as before. Otherwise port 1 is enabled at once
// and is up again by the last beat. The specification does not say what
// happens to such a cell, so the test then accepts delivery or a discard,
// but a discard must count one FLUSH_DROPS and a delivery none.
void test_arrival_unicast(Env& env, const TestArgs& args) {
    const int input = 0, lost = 1, cls = 0;
    const bool flap = args.number("flap", 0) != 0;
    const char* name = args.test.c_str();
    BeatScript script(env);
    PortWatch watch(env, lost);
    bring_up_every_port(env, -1);
    env.run(40);

    const uint64_t before = env.read_counter(reg::class_counter(input, cls, reg::kFlushDrops));
    const uint64_t key = env.make_cell(input, lost, cls);
    CopyWatch copies(env, key);
    script.send(input, flap ? long_cell(args) : std::vector<uint64_t>{0, 2, 14, 24});
    script.wait_first(100);
    env.run(1);
    disable_port(env, lost);
    const uint64_t disabled = disabled_cycle(env, lost, 4000);
    const bool open_case = flap && !script.done();
    if (open_case) {
        enable_port(env, lost);
        script.wait_done(1000);
        if (!watch.up_at(script.last())) throw TestFailure("testbench: port_up of port 1 was not high again by the last beat");
        env.scoreboard.loosen_pending_if([&](const Expected& cell) { return cell.key == key; });
        env.model.flush_slack[input][cls] += 1;
    } else {
        script.wait_done(1000);
        if (disabled < script.last() || !watch.low_within(script.last(), script.last()))
            throw TestFailure("testbench: the last beat did not come while port 1 was down before DISABLED");
        const auto flushed = predict_flush(env, bit(lost), 0, disabled);
        env.require(flushed.size() == 1, "the model should discard the cell for output 1");
        enable_port(env, lost);
    }
    std::printf("INFO beats in cycles %llu to %llu, DISABLED read in cycle %llu\n",
                static_cast<unsigned long long>(script.first()), static_cast<unsigned long long>(script.last()),
                static_cast<unsigned long long>(disabled));

    // A discarded cell never reaches an output, which the audit must not take for a refusal
    env.drain(400000);
    if (open_case && copies.copies(lost) == 0) env.admission.on_discarded(key, env.cycle);
    env.finish_scoreboard();
    env.check_counters();
    env.check_credits_restored();
    report_copies(copies, name, lost);
    report_flush(env, name, input, cls);
    const uint64_t added = env.read_counter(reg::class_counter(input, cls, reg::kFlushDrops)) - before;
    if (open_case) {
        std::printf("INFO the cell was %s\n", copies.copies(lost) ? "delivered" : "discarded");
        env.require(added == (copies.copies(lost) ? 0u : 1u),
                    "FLUSH_DROPS does not match the fate of the cell: " + std::to_string(added) + " added");
    } else {
        env.require(copies.copies(lost) == 0, "the cell queued for output 1 during the drain was delivered");
    }
    report_cells(env);
}

// Cells ended by rx_eop on beat 1 shortly after beat 0. Class 0 is lossy and
// held at every output, and class 7 is lossless with a reserve of 996, so P
// is 20. Every truncated cell that passes checks 1 to 4 gets its verdict: a
// refused lossy cell counts in CONGESTION_DROPS and a lossless overrun in
// PROTOCOL_ERRORS with its interrupt, whatever the cycle of the framing
// error. Cells that fail checks 1 to 4 are counted there too.
void test_arrival_truncated_verdicts(Env& env, const TestArgs& args) {
    const int input = 0, down_port = 7 % env.ports, lossy = 0, lossless = 7, inactive = 3;
    const std::vector<uint64_t> ends = {1, 3, 5, 7};
    SwitchConfig& config = env.config;
    config.class_enable = bit(lossy) | bit(lossless);
    config.classes[lossless].lossless = true;
    config.classes[lossless].ll_credits = 996;
    config.classes[lossy].alpha_exp = 7;
    config.classes[lossy].beta_exp = 7;
    BeatScript script(env);
    set_links(env, 0.0, 0.0, 0);
    for (auto& u : env.up) u.paused = true;
    bring_up(env, ports_except(env, bit(down_port)));
    env.apb.idle_chance = 0.0;
    std::vector<int> outputs;
    for (int p = 1; p < env.ports; ++p)
        if (p != down_port) outputs.push_back(p);

    auto counter = [&](uint32_t addr) { return env.read_counter(addr); };
    auto settle = [&] { env.run(Env::kCounterDelay + 8); };
    auto truncated = [&](int src, int dest, int cls, int vc = -1) {
        const uint64_t key = env.make_cell(src, dest, cls, Fault::eop_early, vc);
        env.store.at(key).cut_beat = 1;
        return key;
    };
    auto send = [&](int src, uint64_t end) {
        script.send(src, {0, end});
        script.wait_done(200);
    };
    auto compare = [&](const std::string& what, uint64_t seen, uint64_t want) {
        std::printf("MEASURE arrival_truncated_verdicts: %s reads %llu, model %llu\n", what.c_str(),
                    static_cast<unsigned long long>(seen), static_cast<unsigned long long>(want));
        if (seen != want) env.error(what + ": expected " + std::to_string(want) + ", read " + std::to_string(seen));
    };

    set_oq_limit(env, lossy, 0);
    env.run(kWriteEffect + 4);
    const uint64_t held_from = env.cycle;

    // Checks 1 to 4 with the framing error in the cycle after beat 0
    env.up[down_port].send_while_down = true;
    truncated(down_port, 1, lossy);
    send(down_port, 1);
    const uint64_t bad_crc = truncated(input, 1, lossy);
    set_field(env.store.at(bad_crc).words, 112, 16, get_field(env.store.at(bad_crc).words, 112, 16) ^ 0x1);
    send(input, 1);
    const uint64_t bad_crc_lossless = truncated(input, 1, lossless);
    set_field(env.store.at(bad_crc_lossless).words, 112, 16,
              get_field(env.store.at(bad_crc_lossless).words, 112, 16) ^ 0x1);
    send(input, 1);
    truncated(input, 1, inactive, lossy);
    send(input, 1);
    truncated(input, down_port, lossy);
    send(input, 1);
    settle();
    const auto& predicted = env.model.predicted;
    compare("DISABLED_DROPS of port 7", counter(reg::port_counter(down_port, reg::kDisabledDrops)),
            predicted.per_port[down_port][reg::kDisabledDrops]);
    compare("FRAMING_ERRORS of port 7", counter(reg::port_counter(down_port, reg::kFramingErrors)),
            predicted.per_port[down_port][reg::kFramingErrors]);
    compare("CRC_ERRORS of input 0", counter(reg::port_counter(input, reg::kCrcErrors)),
            predicted.per_port[input][reg::kCrcErrors]);
    compare("CLASS_ERRORS of input 0", counter(reg::port_counter(input, reg::kClassErrors)),
            predicted.per_port[input][reg::kClassErrors]);
    compare("NODEST_DROPS of input 0 class 0", counter(reg::class_counter(input, lossy, reg::kNodestDrops)),
            predicted.per_class[input][lossy][reg::kNodestDrops]);
    compare("FRAMING_ERRORS of input 0", counter(reg::port_counter(input, reg::kFramingErrors)),
            predicted.per_port[input][reg::kFramingErrors]);
    env.require(env.up[input].credits(lossless) == 996 && env.model.owed[input][lossless] == 0,
                "the CRC-failed lossless cell did not return exactly one credit");

    // Lossless cells with credits, admitted and cut short: one credit back each
    for (uint64_t end : ends) {
        truncated(input, 1, lossless);
        send(input, end);
        env.run(60);
        std::printf("MEASURE arrival_truncated_verdicts: lossless cell ended in cycle %llu, sender holds %d of 996 credits\n",
                    static_cast<unsigned long long>(end), env.up[input].credits(lossless));
        if (env.up[input].credits(lossless) != 996 || env.model.owed[input][lossless] != 0)
            env.error("admitted lossless cell ended in cycle " + std::to_string(end) +
                      " did not return exactly one credit: sender holds " + std::to_string(env.up[input].credits(lossless)));
    }

    // 30 held cells fill P, as the rule replayed in the model gives
    const AdmitParams params = admit_params(config, lossy);
    std::vector<int> queues;
    for (int n = 0; n < 30; ++n) {
        const int dest = outputs[static_cast<size_t>(n) % outputs.size()];
        queues.push_back(dest);
        env.make_cell(input, dest, lossy);
    }
    const std::vector<bool> verdicts = admitted_in_order(queues, params);
    int admitted = 0;
    for (bool v : verdicts) admitted += v ? 1 : 0;
    std::printf("INFO P is %d, the rule admits %d of the 30 held cells\n", params.pool, admitted);
    if (params.pool != 20 || admitted != params.pool) throw TestFailure("testbench: the held cells do not fill P");
    env.up[input].paused = false;
    if (!env.run_until([&] { return env.up[input].idle(); }, 4000)) throw TestFailure("testbench: the held cells were not sent");
    env.up[input].paused = true;
    env.run(40);

    // F is zero, so each truncated lossy cell is refused
    for (uint64_t end : ends) {
        const uint64_t congestion = counter(reg::class_counter(input, lossy, reg::kCongestionDrops));
        const uint64_t framing = counter(reg::port_counter(input, reg::kFramingErrors));
        const uint64_t framing_want = predicted.per_port[input][reg::kFramingErrors] + 1;
        truncated(input, outputs[end % outputs.size()], lossy);
        send(input, end);
        settle();
        const uint64_t congestion_after = counter(reg::class_counter(input, lossy, reg::kCongestionDrops));
        const uint64_t framing_after = counter(reg::port_counter(input, reg::kFramingErrors));
        std::printf("MEASURE arrival_truncated_verdicts: lossy cell ended in cycle %llu adds %llu to CONGESTION_DROPS and %llu to FRAMING_ERRORS, 1 and 1 expected\n",
                    static_cast<unsigned long long>(end), static_cast<unsigned long long>(congestion_after - congestion),
                    static_cast<unsigned long long>(framing_after - framing));
        if (congestion_after - congestion != 1)
            env.error("lossy cell refused with F at zero and ended in cycle " + std::to_string(end) + " added " +
                      std::to_string(congestion_after - congestion) + " to CONGESTION_DROPS");
        if (framing_after != framing_want)
            env.error("FRAMING_ERRORS after the lossy cell ended in cycle " + std::to_string(end) + ": expected " +
                      std::to_string(framing_want) + ", read " + std::to_string(framing_after));
    }

    // Class 7 held, its reserve spent by the sender
    set_oq_limit(env, lossless, 0);
    env.run(kWriteEffect + 4);
    const uint64_t lossless_from = env.cycle;
    for (int n = 0; n < 996; ++n) env.make_cell(input, outputs[static_cast<size_t>(n) % outputs.size()], lossless);
    env.up[input].paused = false;
    if (!env.run_until([&] { return env.up[input].idle(); }, 20000))
        throw TestFailure("testbench: the sender did not spend its class 7 credits");
    env.up[input].paused = true;
    env.run(200);
    if (env.up[input].credits(lossless) != 0) throw TestFailure("testbench: the sender still holds class 7 credits");
    env.write(reg::kIrqStatus, 0x1F);
    env.write(reg::kIrqEnable, reg::kIrqProtocolError);
    env.config.irq_enable = reg::kIrqProtocolError;
    env.run(8);

    // Two overruns, each ended in cycle 1
    uint64_t rise = kNever;
    bool watching = false;
    env.on_cycle.push_back([&] {
        if (watching && rise == kNever && env.irq()) rise = env.cycle;
    });
    for (int round = 0; round < 2; ++round) {
        env.require(!env.irq(), "irq high before the overrun");
        const uint64_t errors_before = counter(reg::port_counter(input, reg::kProtocolErrors));
        rise = kNever;
        watching = true;
        const uint64_t key = truncated(input, 1, lossless);
        env.model.expect_overrun(key);
        env.up[input].force_without_credit(lossless);
        script.send(input, {0, 1});
        script.wait_first(100);
        const uint64_t first = script.first();
        env.run(first + kProtocolCauseRead - env.cycle);
        const uint32_t status = env.read(reg::kIrqStatus);
        env.run(40);
        watching = false;
        const uint64_t errors_after = counter(reg::port_counter(input, reg::kProtocolErrors));
        env.run(40);
        const int credits = env.up[input].credits(lossless);
        std::printf("MEASURE arrival_truncated_verdicts: overrun %d ended in cycle 1 adds %llu to PROTOCOL_ERRORS, IRQ_STATUS read in cycle %llu is 0x%x, irq rose in cycle %lld (first beat %llu), sender holds %d credits\n",
                    round, static_cast<unsigned long long>(errors_after - errors_before),
                    static_cast<unsigned long long>(first + kProtocolCauseRead), status,
                    rise == kNever ? -1ll : static_cast<long long>(rise), static_cast<unsigned long long>(first), credits);
        if (errors_after - errors_before != 1)
            env.error("overrun ended in cycle 1 added " + std::to_string(errors_after - errors_before) +
                      " to PROTOCOL_ERRORS");
        if (!(status & reg::kIrqProtocolError))
            env.error("IRQ_STATUS.PROTOCOL_ERROR clear in a read started 7 cycles after an overrun ended in cycle 1");
        if (rise != first + kProtocolCauseIrq)
            env.error("irq for an overrun ended in cycle 1 rose in cycle " +
                      (rise == kNever ? std::string("never") : std::to_string(rise)) + ", expected " +
                      std::to_string(first + kProtocolCauseIrq));
        if (credits != 0) env.error("the overrun did not return exactly one credit: sender holds " + std::to_string(credits));
        env.write(reg::kIrqStatus, reg::kIrqProtocolError);
        env.run(8);
    }
    env.on_cycle.pop_back();
    env.write(reg::kIrqEnable, 0);
    env.config.irq_enable = 0;

    // Release every held cell
    env.admission.hold(input, ~0ull, lossy, held_from, env.cycle);
    env.admission.hold(input, ~0ull, lossless, lossless_from, env.cycle);
    set_oq_limit(env, lossy, 256);
    set_oq_limit(env, lossless, 256);
    env.up[down_port].send_while_down = false;
    (void)args;
    steps::finish(env);
    report_cells(env);
}

}  // namespace mcq
