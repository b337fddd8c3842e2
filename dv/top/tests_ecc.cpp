// Single- and double-bit errors written into the RAM models while cells are stored
#include <algorithm>
#include <cstdio>
#include <set>
#include <sstream>

#include "Vmcq_top__Dpi.h"
#include "env.h"
#include "flush_model.h"
#include "mixed_flow.h"
#include "ram_access.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

// Free-address probes of the input buffers, in elaboration order
std::vector<std::pair<std::string, svScope>>& probe_registry() {
    static std::vector<std::pair<std::string, svScope>> list;
    return list;
}

constexpr int kLaneCodeBits = 72;
constexpr int kPointerCodeBits = 15;
constexpr uint32_t kIrqEccUncorrectable = 1u << 3;
constexpr uint32_t kIrqEccCorrected = 1u << 4;
constexpr int kCells = 12;
// Matchings issue every two cycles up to 16 cycles after their snapshot, and
// the snapshots of the first three cycles after a bad link read still hold
// its queue, so at most ten matchings take it after its last good dequeue
constexpr uint64_t kEmptyReadoutsMax = 10;

const RamInstance& one_ram(const std::string& fragment) {
    const auto found = find_rams({fragment});
    if (found.size() != 1) {
        std::ostringstream msg;
        msg << found.size() << " RAM models match '" << fragment << "', one expected (" << rams().size()
            << " registered)";
        throw TestFailure(msg.str());
    }
    return *found.front();
}

std::string port_path(int p, const std::string& rest) { return "g_port[" + std::to_string(p) + "]." + rest; }

// Flips the same bits of every word, so every cell stored there sees the error
void flip_every_word(const RamInstance& ram, const std::vector<int>& bits) {
    for (int a = 0; a < ram.depth; ++a)
        for (int b : bits)
            if (!flip_bit(ram, a, b)) throw TestFailure("bit " + std::to_string(b) + " is outside RAM " + ram.path);
}

// Flips bits of one lane in every word of a data bank. The lane is
// (address + lane_offset) mod 8, so a log entry must pair ADDRESS and LANE
// that way, whichever address the design chose for the cell.
constexpr int kLanes = 8;
int lane_of(int address, int lane_offset) { return (address + lane_offset) % kLanes; }

void flip_lane_of_every_word(const RamInstance& ram, int lane_offset, const std::vector<int>& lane_bits) {
    for (int a = 0; a < ram.depth; ++a)
        for (int b : lane_bits) {
            const int bit = lane_of(a, lane_offset) * kLaneCodeBits + b;
            if (!flip_bit(ram, a, bit)) throw TestFailure("bit " + std::to_string(bit) + " is outside RAM " + ram.path);
        }
}

uint64_t read_port_counter(Env& env, int p, int k) { return env.read_counter(reg::port_counter(p, k)); }

void expect_irq_cause(Env& env, uint32_t cause, bool want, const std::string& where) {
    env.run(50);
    const uint32_t status = env.read(reg::kIrqStatus);
    if (((status & cause) != 0) != want) {
        std::ostringstream msg;
        msg << where << ": IRQ_STATUS 0x" << std::hex << status << ", cause 0x" << cause << (want ? " not set" : " set");
        env.error(msg.str());
    }
    if (want) env.require(env.irq(), where + ": irq low with an enabled cause set");
    env.write(reg::kIrqStatus, 0x1F);
    env.run(8);
    env.require(!env.irq(), where + ": irq still high after IRQ_STATUS was cleared");
}

// Error logs: status and location of log n
constexpr uint32_t kEccLogBase = 0x0040;
constexpr int kBeatFreeList = 0;
constexpr int kBeatLink = 1;
enum EccLog { kLogIbData = 0, kLogIbDataBad = 1, kLogIbPointer = 2, kLogIbPointerBad = 3, kLogOqData = 4, kLogOqDataBad = 5 };

// The log holds the first error with its port, and OVERFLOW when more came
// (errors is zero where their number is the design's choice). For data the
// beat is the bank we corrupted and the lane follows from the address; for
// pointers the beat names the RAM and the lane is zero. A data syndrome has
// the overall parity in bit 7, which a single-bit error sets and a double-bit
// error leaves clear beside a nonzero Hamming part. A write of one to VALID
// clears the log.
void check_log(Env& env, int log, int port, int errors, int beat, int lane, const std::string& where,
               int lane_offset = -1, bool correctable = true) {
    const uint32_t status_addr = kEccLogBase + 8 * static_cast<uint32_t>(log);
    const uint32_t status = env.read(status_addr);
    const uint32_t location = env.read(status_addr + 4);
    std::printf("INFO %s: log %d status 0x%08x location 0x%08x\n", where.c_str(), log, status, location);
    std::ostringstream prefix;
    prefix << where << ": error log " << log << " ";
    env.require((status & 1) == 1, prefix.str() + "not VALID");
    env.require(((status >> 8) & 0x1F) == static_cast<uint32_t>(port), prefix.str() + "names another port");
    if (errors > 0)
        env.require(((status >> 1) & 1) == (errors > 1 ? 1u : 0u), prefix.str() + "OVERFLOW does not match the error count");
    if (beat >= 0) {
        env.require(((location >> 12) & 3) == static_cast<uint32_t>(beat), prefix.str() + "BEAT is not the corrupted bank");
        if (lane_offset >= 0) lane = lane_of(static_cast<int>(location & 0x3FF), lane_offset);
        env.require(((location >> 16) & 7) == static_cast<uint32_t>(lane),
                    prefix.str() + "LANE is not the lane corrupted at ADDRESS");
        env.require((location >> 24) != 0, prefix.str() + "SYNDROME is zero");
    }
    if (lane_offset >= 0) {
        const uint32_t syndrome = location >> 24;
        env.require(((syndrome >> 7) & 1) == (correctable ? 1u : 0u),
                    prefix.str() + "SYNDROME overall parity does not match the number of flipped bits");
        env.require((syndrome & 0x7F) != 0, prefix.str() + "SYNDROME Hamming part is zero");
    }
    env.write(status_addr, 1);
    env.require(env.read(status_addr) == 0 && env.read(status_addr + 4) == 0, prefix.str() + "not cleared by a write of one");
}

// Register timing of memory errors, from the pin event of each row: the
// first read start and the irq rise after a lossless credit of an input
// buffer read-out, and after the first beat of an output-queue cell
constexpr uint64_t kBufferCauseIrq = 2;
constexpr int64_t kBufferCorrectedRead = -1;
constexpr int64_t kBufferPoisonRead = 0;
constexpr int64_t kQueueCorrectedRead = -3;
constexpr int64_t kQueuePoisonRead = 1;
constexpr int64_t kQuarantineRead = -2;

// Cycles of the pin events that the release of held cells produces: lossless
// credits of one input, first beats of one output, and the first rise of irq
struct ReleaseWatch {
    Env& env;
    int port;
    std::vector<uint64_t> credits;
    std::vector<uint64_t> first_beats;
    uint64_t irq_rise = 0;
    uint64_t credits_seen;
    uint64_t last_sop;

    ReleaseWatch(Env& e, int p)
        : env(e), port(p), credits_seen(e.up[p].credits_received()), last_sop(e.last_tx_sop[p]) {
        env.on_cycle.push_back([this] {
            // A credit or a first beat seen in the step just taken belongs to the
            // cycle before, and the sender sees a credit after its link delay
            for (; credits_seen < env.up[port].credits_received(); ++credits_seen)
                credits.push_back(env.cycle - 1 - static_cast<uint64_t>(env.up[port].link_delay));
            if (env.last_tx_sop[port] != last_sop) {
                last_sop = env.last_tx_sop[port];
                first_beats.push_back(last_sop);
            }
            if (irq_rise == 0 && env.irq()) irq_rise = env.cycle;
        });
    }
    ~ReleaseWatch() { env.on_cycle.pop_back(); }

    // Events in the list at or before cycle `last`
    static uint64_t up_to(const std::vector<uint64_t>& cycles, int64_t last) {
        uint64_t n = 0;
        for (uint64_t c : cycles) n += static_cast<int64_t>(c) <= last;
        return n;
    }
};

// A low-word read started at once, with its start cycle
uint64_t read_counter_now(Env& env, uint32_t addr, uint64_t& started) {
    const double idle = env.apb.idle_chance;
    env.apb.idle_chance = 0;
    started = env.cycle;
    const uint64_t value = env.read_counter(addr);
    env.apb.idle_chance = idle;
    return value;
}

void expect_rise(Env& env, const std::string& what, uint64_t seen, uint64_t want) {
    if (seen == want) return;
    std::ostringstream msg;
    msg << what << ": irq rose in cycle " << seen << ", the register timing gives cycle " << want;
    env.error(msg.str());
}

std::vector<uint64_t> pending_keys(Env& env, const std::function<bool(const Expected&)>& match) {
    // Visits the pending cells and removes none
    std::vector<uint64_t> keys;
    env.scoreboard.drop_pending_if(
        [&](const Expected& cell) {
            if (match(cell)) keys.push_back(cell.key);
            return false;
        },
        "");
    return keys;
}

// Cells of class 0 from `input` held in its buffer by a zero OQ_LIMIT, then
// an error in every word of `ram`, then released
void input_buffer_case(Env& env, const RamInstance& ram, int bank, int lane_offset, const std::vector<int>& lane_bits,
                       int input, const std::vector<int>& outputs, bool correctable, const char* name) {
    set_oq_limit(env, 0, 0);
    env.run(40);
    std::set<uint64_t> sent;
    for (int k = 0; k < kCells; ++k)
        sent.insert(env.make_cell(input, outputs[static_cast<size_t>(k) % outputs.size()], 0));
    env.run_until([&] { return env.up[input].idle(); }, 4000);
    env.run(200);

    const uint64_t corrected_before = read_port_counter(env, input, reg::kEccCorrected);
    std::vector<uint64_t> poison_before;
    for (int output : outputs) poison_before.push_back(env.read_counter(reg::class_counter(output, 0, reg::kOqPoisonDrops)));
    flip_lane_of_every_word(ram, lane_offset, lane_bits);

    // The credit of each read-out is the pin event. A corrected read-out counts
    // in ECC_CORRECTED from the read that starts a cycle before its credit, so
    // a read started as the first credit is seen counts exactly those whose
    // credits came by the cycle after its start. A poisoned read-out counts in
    // OQ_POISON_DROPS from the read that starts with its credit, so reads of
    // the four outputs started once the last credit is seen count them all.
    {
        ReleaseWatch watch(env, input);
        set_oq_limit(env, 0, 256);
        if (!env.run_until([&] { return !watch.credits.empty(); }, 4000))
            throw TestFailure(std::string(name) + ": no credit came back for the released cells");
        uint64_t started = 0;
        std::vector<std::pair<uint64_t, uint64_t>> reads;  // first start, count
        if (correctable) {
            const uint64_t seen = read_counter_now(env, reg::port_counter(input, reg::kEccCorrected), started);
            reads.push_back({started, seen - corrected_before});
        }
        env.run_until([&] { return watch.credits.size() >= static_cast<size_t>(kCells); }, 4000);
        if (!correctable) {
            uint64_t total = 0, first_start = 0;
            for (size_t k = 0; k < outputs.size(); ++k) {
                total += read_counter_now(env, reg::class_counter(outputs[k], 0, reg::kOqPoisonDrops), started) -
                         poison_before[k];
                if (k == 0) first_start = started;
            }
            reads.push_back({first_start, total});
        }
        env.run(100);
        bool spaced = true;
        for (size_t k = 1; k < watch.credits.size(); ++k) spaced &= watch.credits[k] > watch.credits[k - 1] + 1;
        std::printf("INFO %s: %zu credits from cycle %llu, irq rose in cycle %llu\n", name, watch.credits.size(),
                    static_cast<unsigned long long>(watch.credits.front()), static_cast<unsigned long long>(watch.irq_rise));
        env.require(spaced, std::string(name) + ": two credits of the input in consecutive cycles, so one may have waited");
        expect_rise(env, name, watch.irq_rise, watch.credits.front() + kBufferCauseIrq);
        for (const auto& [start, count] : reads) {
            // A corrected read-out counts from the read that starts a cycle before its credit, and a poisoned one from its credit
            const int64_t lag = correctable ? kBufferCorrectedRead : kBufferPoisonRead;
            const uint64_t due = ReleaseWatch::up_to(watch.credits, static_cast<int64_t>(start) - lag);
            std::printf("INFO %s: %s read started in cycle %llu counts %llu\n", name,
                        correctable ? "ECC_CORRECTED" : "OQ_POISON_DROPS", static_cast<unsigned long long>(start),
                        static_cast<unsigned long long>(count));
            if (count != due) {
                std::ostringstream msg;
                msg << name << ": " << (correctable ? "ECC_CORRECTED" : "OQ_POISON_DROPS") << " read started in cycle "
                    << start << " counts " << count << ", " << due << " of the read-outs whose credits came by then";
                env.error(msg.str());
            }
        }
        env.run(1000);
    }

    const uint64_t corrected = read_port_counter(env, input, reg::kEccCorrected) - corrected_before;
    std::printf("INFO %s: %llu ECC_CORRECTED at input %d for %d cells\n", name, static_cast<unsigned long long>(corrected),
                input, kCells);
    if (correctable) {
        env.model.predicted.per_port[input][reg::kEccCorrected] += kCells;
        if (corrected != static_cast<uint64_t>(kCells))
            env.error(std::string(name) + ": ECC_CORRECTED should count one per cell read with a corrected beat");
        expect_irq_cause(env, kIrqEccCorrected, true, name);
        check_log(env, kLogIbData, input, kCells, bank, 0, name, lane_offset, true);
        return;
    }

    // Every cell is poisoned, dropped at its output queue and never sent
    const auto poisoned = env.scoreboard.drop_pending_if(
        [&](const Expected& cell) { return sent.count(cell.key) != 0; }, "uncorrectable data error");
    for (const auto& cell : poisoned) {
        ++env.model.predicted.per_class[cell.dest][cell.cls][reg::kOqPoisonDrops];
        env.admission.on_discarded(cell.key, env.cycle);
    }
    if (poisoned.size() != static_cast<size_t>(kCells)) {
        std::ostringstream msg;
        msg << name << ": " << kCells - poisoned.size() << " cells with an uncorrectable error left the switch";
        env.error(msg.str());
    }
    env.require(corrected == 0, std::string(name) + ": a double-bit error was counted as corrected");
    expect_irq_cause(env, kIrqEccUncorrectable, true, name);
    check_log(env, kLogIbDataBad, input, kCells, bank, 0, name, lane_offset, false);
}

// Cells of class 0 for `output` held in its output queue by a zero pacer rate
void output_queue_case(Env& env, const RamInstance& ram, int bank, int lane_offset, const std::vector<int>& lane_bits,
                       int output, bool correctable, const char* name) {
    const uint32_t rate_addr = reg::port_base(output) + reg::kRateInc;
    env.write(rate_addr, 0);
    env.run(40);
    std::set<uint64_t> sent;
    for (int k = 0; k < kCells; ++k) sent.insert(env.make_cell((output + 1 + k) % env.ports, output, 0));
    env.run_until([&] { return env.senders_idle(); }, 4000);
    env.run(400);

    // The pacer may have saved up to two cells before it stopped
    const auto held = pending_keys(env, [&](const Expected& cell) { return sent.count(cell.key) != 0; });
    std::printf("INFO %s: %zu cells held in output queue %d\n", name, held.size(), output);
    env.require(held.size() + 2 >= static_cast<size_t>(kCells), std::string(name) + ": the zero rate did not hold the cells");

    const uint64_t corrected_before = read_port_counter(env, output, reg::kEccCorrected);
    const uint64_t poison_before = read_port_counter(env, output, reg::kEgressPoisonDrops);
    flip_lane_of_every_word(ram, lane_offset, lane_bits);

    // The first beat of each cell is the pin event. A poisoned cell sends none,
    // and the irq of its error in beat `bank` gives the cycle it would have had.
    {
        ReleaseWatch watch(env, output);
        env.write(rate_addr, env.config.ports[output].rate_inc);
        if (!env.run_until([&] { return watch.irq_rise != 0; }, 4000))
            throw TestFailure(std::string(name) + ": irq never rose for the released cells");
        uint64_t started = 0;
        const uint64_t count = correctable
            ? read_counter_now(env, reg::port_counter(output, reg::kEccCorrected), started) - corrected_before
            : read_counter_now(env, reg::port_counter(output, reg::kEgressPoisonDrops), started) - poison_before;
        env.run(2000);
        if (correctable) {
            env.require(!watch.first_beats.empty(), std::string(name) + ": no cell left the output");
            expect_rise(env, name, watch.irq_rise, watch.first_beats.front() + static_cast<uint64_t>(bank));
            const uint64_t due = ReleaseWatch::up_to(watch.first_beats, static_cast<int64_t>(started) - kQueueCorrectedRead - bank);
            if (count != due) {
                std::ostringstream msg;
                msg << name << ": ECC_CORRECTED read started in cycle " << started << " counts " << count << ", " << due
                    << " expected from the first beats sent by then";
                env.error(msg.str());
            }
        } else {
            env.require(watch.first_beats.empty(), std::string(name) + ": a poisoned cell left the output");
            const uint64_t first = watch.irq_rise - static_cast<uint64_t>(bank);
            if (started < first + kQueuePoisonRead || count < 1)
                env.error(std::string(name) + ": EGRESS_POISON_DROPS read started in cycle " + std::to_string(started) +
                          " misses the cell whose error raised irq in cycle " + std::to_string(watch.irq_rise));
        }
    }
    const uint64_t corrected = read_port_counter(env, output, reg::kEccCorrected) - corrected_before;
    std::printf("INFO %s: %llu ECC_CORRECTED at output %d\n", name, static_cast<unsigned long long>(corrected), output);

    if (correctable) {
        env.model.predicted.per_port[output][reg::kEccCorrected] += held.size();
        if (corrected != held.size())
            env.error(std::string(name) + ": ECC_CORRECTED should count one per cell read with a corrected beat");
        expect_irq_cause(env, kIrqEccCorrected, true, name);
        check_log(env, kLogOqData, output, static_cast<int>(held.size()), bank, 0, name, lane_offset, true);
        return;
    }
    const std::set<uint64_t> held_set(held.begin(), held.end());
    const auto poisoned = env.scoreboard.drop_pending_if(
        [&](const Expected& cell) { return held_set.count(cell.key) != 0; }, "uncorrectable output-queue error");
    env.model.predicted.per_port[output][reg::kEgressPoisonDrops] += poisoned.size();
    for (const auto& cell : poisoned) env.admission.on_discarded(cell.key, env.cycle);
    if (poisoned.size() != held.size()) {
        std::ostringstream msg;
        msg << name << ": " << held.size() - poisoned.size() << " cells with an uncorrectable error left the switch";
        env.error(msg.str());
    }
    env.require(corrected == 0, std::string(name) + ": a double-bit error was counted as corrected");
    expect_irq_cause(env, kIrqEccUncorrectable, true, name);
    check_log(env, kLogOqDataBad, output, static_cast<int>(held.size()), bank, 0, name, lane_offset, false);
}

}  // namespace

void test_ecc(Env& env, const TestArgs& args) {
    const std::string which = args.text("ram", "ib_data");
    const int input = static_cast<int>(args.number("input", 2)) % env.ports;
    SwitchConfig& config = env.config;
    config.class_enable = 0x03;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 200;
    config.irq_enable = kIrqEccUncorrectable | kIrqEccCorrected;
    for (auto& p : config.ports) p.rate_inc = reg::kRate200;
    set_links(env, 0.02, 0.01, 4);
    const std::vector<int> everyone = ports_except(env, 0);
    bring_up(env, everyone);
    std::printf("INFO %zu RAM models registered\n", rams().size());
    if (args.number("list", 0))
        for (const auto& r : rams()) std::printf("INFO RAM %s %d x %d\n", r.path.c_str(), r.depth, r.width);

    // Light traffic between the other ports all along
    std::vector<int> others;
    for (int p : everyone)
        if (p != input && p != (input + 3) % env.ports) others.push_back(p);
    const int output = (input + 3) % env.ports;
    std::vector<int> spread;
    for (int k = 1; k <= 4; ++k) spread.push_back((input + k) % env.ports);

    auto quiet_background = [&] { traffic_between(env, others, others, 0.2, {1, 1, 0, 0, 0, 0, 0, 0}); };
    quiet_background();

    if (which == "ib_data") {
        // A single-bit error in bank 1, then a double-bit error in bank 3
        const RamInstance& bank1 = one_ram(port_path(input, "u_ingress_buffer.g_bank[1].u_bank"));
        const RamInstance& bank3 = one_ram(port_path(input, "u_ingress_buffer.g_bank[3].u_bank"));
        input_buffer_case(env, bank1, 1, 3, {17}, input, spread, true, "input buffer single-bit");
        input_buffer_case(env, bank3, 3, 6, {5, 40}, input, spread, false, "input buffer double-bit");
    } else if (which == "oq_data") {
        const RamInstance& bank0 = one_ram(port_path(output, "u_output_queue.g_bank[0].u_bank"));
        const RamInstance& bank2 = one_ram(port_path(output, "u_output_queue.g_bank[2].u_bank"));
        output_queue_case(env, bank0, 0, 0, {63}, output, true, "output queue single-bit");
        output_queue_case(env, bank2, 2, 7, {1, 70}, output, false, "output queue double-bit");
    } else if (which == "ib_link") {
        // One VOQ of twelve cells: every link read meets the error
        const RamInstance& link = one_ram(port_path(input, "u_ingress_buffer.u_queue.u_link"));
        std::printf("INFO link RAM %d x %d\n", link.depth, link.width);
        const uint64_t before = read_port_counter(env, input, reg::kEccCorrected);
        set_oq_limit(env, 0, 0);
        env.run(40);
        for (int k = 0; k < kCells; ++k) env.make_cell(input, output, 0);
        env.run_until([&] { return env.up[input].idle(); }, 4000);
        env.run(200);
        flip_every_word(link, {4});
        set_oq_limit(env, 0, 256);
        env.run(2000);
        const uint64_t corrected = read_port_counter(env, input, reg::kEccCorrected) - before;
        std::printf("MEASURE ecc_ib_link: %llu corrected pointer reads for a VOQ of %d cells\n",
                    static_cast<unsigned long long>(corrected), kCells);
        // The number of link reads per cell is the design's choice: one per cell
        // after the head at least, and no more than two per cell
        if (corrected + 1 < static_cast<uint64_t>(kCells) || corrected > 2 * static_cast<uint64_t>(kCells))
            env.error("ECC_CORRECTED after single-bit link errors outside one to two per cell");
        env.model.predicted.per_port[input][reg::kEccCorrected] += corrected;
        expect_irq_cause(env, kIrqEccCorrected, corrected > 0, "link single-bit");
        check_log(env, kLogIbPointer, input, static_cast<int>(corrected), kBeatLink, 0, "link single-bit");
        // Nothing was enqueued at the input since the flip, so a second flip restores every word
        flip_every_word(link, {4});

        // A double-bit error quarantines the queue: its cells are dropped and
        // counted, its credits come back, and the queue works again afterwards
        set_oq_limit(env, 0, 0);
        env.run(40);
        std::set<uint64_t> sent;
        for (int k = 0; k < kCells; ++k) sent.insert(env.make_cell(input, output, 0));
        env.run_until([&] { return env.up[input].idle(); }, 4000);
        env.run(200);
        const uint64_t poison_before = env.read_counter(reg::class_counter(output, 0, reg::kOqPoisonDrops));
        flip_every_word(link, {2, 9});
        set_oq_limit(env, 0, 256);
        env.run(4000);
        const auto lost = env.scoreboard.drop_pending_if(
            [&](const Expected& cell) { return sent.count(cell.key) != 0; }, "quarantined queue");
        env.model.predicted.per_class[input][0][reg::kQuarantineDrops] += lost.size();
        for (const auto& cell : lost) env.admission.on_discarded(cell.key, env.cycle);
        std::printf("MEASURE ecc_ib_link: quarantine of a VOQ of %d cells dropped %zu\n", kCells, lost.size());
        // The head's own link is the first one read, so only the head can leave
        if (lost.size() + 1 < static_cast<size_t>(kCells))
            env.error("cells behind a broken link left the switch");
        // Matches already in flight for the queue arrive poisoned and empty at
        // the output, never more than the cells lost
        const uint64_t empty_readouts =
            env.read_counter(reg::class_counter(output, 0, reg::kOqPoisonDrops)) - poison_before;
        std::printf("MEASURE ecc_ib_link: %llu empty read-outs of matches in flight\n",
                    static_cast<unsigned long long>(empty_readouts));
        if (empty_readouts > std::min<uint64_t>(kEmptyReadoutsMax, lost.size()))
            env.error("more empty read-outs than matchings in flight for the quarantined queue");
        env.model.predicted.per_class[output][0][reg::kOqPoisonDrops] += empty_readouts;
        expect_irq_cause(env, kIrqEccUncorrectable, true, "link double-bit");
        check_log(env, kLogIbPointerBad, input, 0, kBeatLink, 0, "link double-bit");
        flip_every_word(link, {2, 9});
        for (int k = 0; k < 4; ++k) env.make_cell(input, output, 0);
        env.run(1000);
        const auto stuck = pending_keys(env, [&](const Expected& c) { return c.src == input && c.dest == output; });
        env.require(stuck.empty(), "the quarantined queue does not carry cells again");
    } else if (which == "ib_free_list") {
        // Free-list entries are read only once the bump allocator has handed out every address
        const RamInstance& free_list = one_ram(port_path(input, "u_ingress_buffer.u_alloc.u_free_list"));
        std::printf("INFO free-list RAM %d x %d\n", free_list.depth, free_list.width);
        for (int k = 0; k < 1100; ++k) env.make_cell(input, spread[static_cast<size_t>(k) % spread.size()], 1);
        env.run_until([&] { return env.up[input].idle(); }, 40000);
        env.run(400);
        const uint64_t before = read_port_counter(env, input, reg::kEccCorrected);
        flip_every_word(free_list, {6});
        for (int k = 0; k < kCells; ++k) env.make_cell(input, spread[static_cast<size_t>(k) % spread.size()], 0);
        env.run_until([&] { return env.up[input].idle(); }, 4000);
        env.run(400);
        const uint64_t corrected = read_port_counter(env, input, reg::kEccCorrected) - before;
        std::printf("MEASURE ecc_ib_free_list: %llu corrected free-list reads for %d allocations\n",
                    static_cast<unsigned long long>(corrected), kCells);
        // The allocator may have read one or two entries ahead before the error was written
        if (corrected + 2 < static_cast<uint64_t>(kCells) || corrected > static_cast<uint64_t>(kCells) + 2)
            env.error("ECC_CORRECTED after single-bit free-list errors not one per allocation");
        env.model.predicted.per_port[input][reg::kEccCorrected] += corrected;
        expect_irq_cause(env, kIrqEccCorrected, true, "free list single-bit");
        check_log(env, kLogIbPointer, input, static_cast<int>(corrected), kBeatFreeList, 0, "free list single-bit");
        // The entries not yet read keep their error, so the input takes no more cells
    } else {
        throw TestFailure("unknown +ram=" + which);
    }

    quiet_background();
    env.run(2000);
    finish(env);
    report_cells(env);
}

// Quarantine of one queue: the cells behind a broken link are reclaimed

namespace {

constexpr int kIbCells = 1024;

// Addresses the allocator of input `p` can hand out: never used, in the free
// list or on their way out of it
int free_addresses(int p) {
    const std::string fragment = "g_port[" + std::to_string(p) + "].u_ingress_buffer.u_alloc";
    for (const auto& probe : probe_registry()) {
        if (probe.first.find(fragment) == std::string::npos) continue;
        svSetScope(probe.second);
        return mcq_tb_probe_free();
    }
    throw TestFailure("no free-address probe at input " + std::to_string(p));
}

void check_no_leak(Env& env) {
    for (int p = 0; p < env.ports; ++p) {
        const int free = free_addresses(p);
        if (free != kIbCells) {
            std::ostringstream msg;
            msg << "input " << p << " has " << free << " free addresses after the drain, " << kIbCells << " expected";
            env.error(msg.str());
        }
    }
}

// The uncorrectable pointer log holds exactly one link error at `address`
void check_link_log(Env& env, int input, int address, const std::string& where) {
    const uint32_t status_addr = kEccLogBase + 8 * static_cast<uint32_t>(kLogIbPointerBad);
    const uint32_t location = env.read(status_addr + 4);
    env.require((location & 0x3FF) == static_cast<uint32_t>(address), where + ": logged ADDRESS is not the broken link");
    check_log(env, kLogIbPointerBad, input, 1, kBeatLink, 0, where);
}

void break_link(Env& env, int input, int address) {
    const RamInstance& link = one_ram(port_path(input, "u_ingress_buffer.u_queue.u_link"));
    if (!flip_bit(link, address, 2) || !flip_bit(link, address, 9)) throw TestFailure("link word outside the RAM");
}

uint64_t class_count(Env& env, int p, int c, int k) { return env.read_counter(reg::class_counter(p, c, k)); }

// Waits for the interrupt of the link error and for the reclaim to end
void wait_quarantine(Env& env, const std::string& where) {
    if (!env.run_until([&] { return env.irq(); }, 20000)) throw TestFailure(where + ": no interrupt for the link error");
    env.run(8000);
    expect_irq_cause(env, kIrqEccUncorrectable, true, where);
}

// The cells of `keys`, which sit behind a link about to be read, are removed
// as quarantine drops of `input` and class `cls` before the read, so that a
// delivery of any of them is an error. They must be `want` distinct cells.
void take_quarantined(Env& env, const std::set<uint64_t>& keys, int input, int cls, size_t want,
                      const std::string& where) {
    const auto lost = env.scoreboard.drop_pending_if([&](const Expected& cell) { return keys.count(cell.key) != 0; },
                                                     "quarantined queue");
    std::set<uint64_t> cells;
    for (const auto& cell : lost) {
        cells.insert(cell.key);
        env.admission.on_discarded(cell.key, env.cycle);
    }
    if (cells.size() != want) env.error(where + ": cells behind the broken link already left or were never queued");
    env.model.predicted.per_class[input][cls][reg::kQuarantineDrops] += want;
}

// Matches in flight for the queue read out empty and are dropped as poisoned
// at their outputs
void take_empty_readouts(Env& env, const std::vector<int>& outputs, int cls, const std::vector<uint64_t>& before,
                         const std::string& where) {
    uint64_t total = 0;
    for (size_t k = 0; k < outputs.size(); ++k) {
        const uint64_t empty = class_count(env, outputs[k], cls, reg::kOqPoisonDrops) - before[k];
        env.model.predicted.per_class[outputs[k]][cls][reg::kOqPoisonDrops] += empty;
        total += empty;
    }
    std::printf("MEASURE %s: %llu empty read-outs of matches in flight\n", where.c_str(),
                static_cast<unsigned long long>(total));
    if (total > kEmptyReadoutsMax) env.error(where + ": more empty read-outs than matchings in flight");
}

// Every port sends classes 0 to 2 to every port, except that `input` sends
// its cells for `output` in `skip_class` in the other lossless class instead
void traffic_around(Env& env, int input, int output, int skip_class, double load) {
    TrafficSpec spec;
    spec.load = load;
    spec.ports = ports_except(env, 0);
    spec.class_weight = {1, 1, 1, 0, 0, 0, 0, 0};
    spec.start = env.cycle;
    std::vector<double> slots;
    for (int p : spec.ports) slots.push_back(env.slot(p));
    Env* e = &env;
    env.traffic.reset(new Traffic(spec, slots, env.rng.next(),
                                  [e, input, output, skip_class](int src, int dest, bool, uint32_t, int cls, uint64_t) {
                                      if (src == input && dest == output && cls == skip_class) cls = skip_class == 1 ? 0 : 1;
                                      e->make_cell(src, dest, cls);
                                  }));
}

// Lifts the zero OQ_LIMIT that held the class, waits for the reclaim, and
// checks that the head ahead of the broken link at address 0 left, that the
// poisoned read-outs came out empty and that the link error was logged
void release_quarantine(Env& env, int input, const std::vector<int>& outputs, int cls, uint64_t head,
                        const std::string& where) {
    std::vector<uint64_t> poison_before;
    for (int output : outputs) poison_before.push_back(class_count(env, output, cls, reg::kOqPoisonDrops));
    set_oq_limit(env, cls, 256);
    wait_quarantine(env, where);

    env.require(pending_keys(env, [&](const Expected& c) { return c.key == head; }).empty(),
                where + ": the head ahead of the broken link was not delivered");
    take_empty_readouts(env, outputs, cls, poison_before, where);
    check_link_log(env, input, 0, where);
}

void quarantine_config(Env& env) {
    SwitchConfig& config = env.config;
    config.class_enable = 0x07;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 120;
    config.classes[1].lossless = true;
    config.classes[1].ll_credits = 120;
    config.irq_enable = kIrqEccUncorrectable;
    for (auto& p : config.ports) p.rate_inc = reg::kRate200;
    set_links(env, 0.02, 0.01, 4);
    bring_up(env, ports_except(env, 0));
}

// A lossless VOQ of 40 cells whose tenth link breaks while every other queue
// of its input and every other port carry traffic
void quarantine_voq(Env& env, int input) {
    constexpr int kQueued = 40;
    constexpr int kBroken = 9;
    constexpr int kAfter = 20;
    const int output = (input + 3) % env.ports;
    const std::string where = "quarantine of a VOQ";

    // The first cells the input has seen take addresses 0, 1, 2 and so on
    set_oq_limit(env, 0, 0);
    env.run(40);
    std::vector<uint64_t> order;
    for (int k = 0; k < kQueued; ++k) order.push_back(env.make_cell(input, output, 0));
    env.run_until([&] { return env.up[input].idle(); }, 8000);
    env.run(200);
    break_link(env, input, kBroken);
    take_quarantined(env, std::set<uint64_t>(order.begin() + kBroken + 1, order.end()), input, 0,
                     static_cast<size_t>(kQueued - kBroken - 1), where);

    traffic_around(env, input, output, 0, 0.3);
    const std::vector<uint64_t> poison_before{class_count(env, output, 0, reg::kOqPoisonDrops)};
    set_oq_limit(env, 0, 256);
    wait_quarantine(env, where);

    for (int k = 0; k <= kBroken; ++k)
        env.require(pending_keys(env, [&](const Expected& c) { return c.key == order[static_cast<size_t>(k)]; }).empty(),
                    where + ": a cell ahead of the broken link was not delivered");
    take_empty_readouts(env, {output}, 0, poison_before, where);
    check_link_log(env, input, kBroken, where);

    // The queue carries cells again, and its reserve is whole at the end
    for (int k = 0; k < kAfter; ++k) env.make_cell(input, output, 0);
    env.run(4000);
}

// Multicast cells M1 {a, b}, M2 {a}, M3 {a, b} of one class, then unicast
// cells to a and b behind them. M1's link breaks when it leaves the head, and
// the reclaim of M2 and M3 must count them as claimed for a and b, or the
// unicast cells would wait for ever.
void quarantine_mcast(Env& env, int input) {
    constexpr int kClass = 1;
    const int a = (input + 1) % env.ports;
    const int b = (input + 2) % env.ports;
    const uint32_t both = (1u << a) | (1u << b);
    const std::string where = "quarantine of a multicast queue";

    set_oq_limit(env, kClass, 0);
    env.run(40);
    const uint64_t m1 = env.make_mcast(input, both, kClass);
    const uint64_t m2 = env.make_mcast(input, 1u << a, kClass);
    const uint64_t m3 = env.make_mcast(input, both, kClass);
    std::vector<uint64_t> unicast;
    for (int k = 0; k < 4; ++k) {
        unicast.push_back(env.make_cell(input, a, kClass));
        unicast.push_back(env.make_cell(input, b, kClass));
    }
    env.run_until([&] { return env.up[input].idle(); }, 8000);
    env.run(200);
    break_link(env, input, 0);
    take_quarantined(env, {m2, m3}, input, kClass, 2, where);

    traffic_around(env, input, input, kClass, 0.3);
    release_quarantine(env, input, {a, b}, kClass, m1, where);
    const auto stuck = pending_keys(env, [&](const Expected& c) {
        return std::find(unicast.begin(), unicast.end(), c.key) != unicast.end();
    });
    env.require(stuck.empty(), where + ": unicast cells behind the lost multicast cells were not released");

    // The multicast queue and the unicast queues of the class work again
    for (int k = 0; k < 4; ++k) {
        env.make_mcast(input, both, kClass);
        env.make_cell(input, a, kClass);
    }
    env.run(4000);
}

// M1 {a, b} with unicast cells for a and b right behind it, which wait for
// M1's claims alone, then M2 {a} and M3 {a, b}, each with unicast cells
// behind it. M1's link breaks when it leaves the head, so M2 and M3 are
// reclaimed while the cells behind M1 are released or about to be. Every
// unicast cell must leave after M1, and the queues must carry bursts of
// mixed cells within the zero-load limit once the reclaim is over.
void quarantine_mixed(Env& env, int input) {
    constexpr int kClass = 1;
    const int a = (input + 1) % env.ports;
    const int b = (input + 2) % env.ports;
    const uint32_t both = (1u << a) | (1u << b);
    const std::string where = "quarantine of a multicast queue with unicast cells behind its head";

    set_oq_limit(env, kClass, 0);
    env.run(40);
    const uint64_t m1 = env.make_mcast(input, both, kClass);
    std::vector<uint64_t> unicast;
    for (int k = 0; k < 2; ++k) {
        unicast.push_back(env.make_cell(input, a, kClass));
        unicast.push_back(env.make_cell(input, b, kClass));
    }
    const uint64_t m2 = env.make_mcast(input, 1u << a, kClass);
    for (int k = 0; k < 2; ++k) unicast.push_back(env.make_cell(input, a, kClass));
    const uint64_t m3 = env.make_mcast(input, both, kClass);
    unicast.push_back(env.make_cell(input, a, kClass));
    unicast.push_back(env.make_cell(input, b, kClass));
    env.run_until([&] { return env.up[input].idle(); }, 8000);
    env.run(200);
    break_link(env, input, 0);
    take_quarantined(env, {m2, m3}, input, kClass, 2, where);

    traffic_around(env, input, input, kClass, 0.3);
    release_quarantine(env, input, {a, b}, kClass, m1, where);
    const auto stuck = pending_keys(env, [&](const Expected& c) {
        return std::find(unicast.begin(), unicast.end(), c.key) != unicast.end();
    });
    env.require(stuck.empty(), where + ": unicast cells behind the multicast cells were not released");
    env.fail_if_errors();

    // Bursts alone through the queues of the class once the background is gone
    env.drain(40000, 300);
    burst_trials(env, where + ", bursts after the reclaim", input, kClass,
                 {{mcast_to(both), unicast_to(a), unicast_to(b)},
                  {unicast_to(a), mcast_to(1u << a), unicast_to(a)},
                  {mcast_to(both), mcast_to(1u << b), unicast_to(b), unicast_to(a)}},
                 24, kZeroLoadLimit);
}

// The same multicast and unicast cells with the link from the first unicast
// cell for a to the next one broken instead. The release walker reads that
// link when the claims of M1 to M3 release the first cell, so VOQ (a, class)
// is quarantined by the walker and loses all four of its cells, the released
// one included, while every multicast copy and the cells for b are delivered.
void quarantine_walker(Env& env, int input) {
    constexpr int kClass = 1;
    constexpr int kFirstUnicast = 3;
    const int a = (input + 1) % env.ports;
    const int b = (input + 2) % env.ports;
    const uint32_t both = (1u << a) | (1u << b);
    const std::string where = "quarantine by the release walker";

    set_oq_limit(env, kClass, 0);
    env.run(40);
    env.make_mcast(input, both, kClass);
    env.make_mcast(input, 1u << a, kClass);
    env.make_mcast(input, both, kClass);
    std::set<uint64_t> for_a;
    for (int k = 0; k < 4; ++k) {
        for_a.insert(env.make_cell(input, a, kClass));
        env.make_cell(input, b, kClass);
    }
    env.run_until([&] { return env.up[input].idle(); }, 8000);
    env.run(200);
    break_link(env, input, kFirstUnicast);
    take_quarantined(env, for_a, input, kClass, for_a.size(), where);

    traffic_around(env, input, a, kClass, 0.3);
    const std::vector<uint64_t> poison_before{class_count(env, a, kClass, reg::kOqPoisonDrops)};
    set_oq_limit(env, kClass, 256);
    wait_quarantine(env, where);
    take_empty_readouts(env, {a}, kClass, poison_before, where);
    check_link_log(env, input, kFirstUnicast, where);

    for (int k = 0; k < 4; ++k) env.make_cell(input, a, kClass);
    env.run(4000);
}

// Address 500 holds a cell of VOQ q when the input is disabled. After the
// enable, ten cells of q take addresses from 0 again and the fifth link
// breaks. The reclaim must free the five cells behind it and never address
// 500, whose owner tag still names q from before the disable.
void quarantine_owner_tag(Env& env, int input) {
    constexpr int kBefore = 500;
    constexpr int kQueued = 10;
    constexpr int kBroken = 4;
    constexpr int kClass = 1;
    const int output = (input + 3) % env.ports;
    const std::string where = "stale owner tag";

    for (int k = 0; k < kBefore; ++k) env.make_cell(input, (input + 1 + k % (env.ports - 1)) % env.ports, 0);
    if (!env.run_until([&] { return env.scoreboard.pending() == 0; }, 40000))
        throw TestFailure(where + ": the first cells were not delivered");
    set_oq_limit(env, kClass, 0);
    env.run(40);
    env.make_cell(input, output, kClass);
    env.run_until([&] { return env.up[input].idle(); }, 4000);
    env.run(200);

    disable_port(env, input);
    const uint64_t start = env.cycle;
    while (env.read(reg::port_base(input) + reg::kPortStatus) != 0x4 && env.cycle < start + 8000) env.run(20);
    env.require(env.read(reg::port_base(input) + reg::kPortStatus) == 0x4, where + ": the input did not report disabled");
    predict_flush(env, port_bit(input), 0);
    env.enable_ports({input});

    std::vector<uint64_t> order;
    for (int k = 0; k < kQueued; ++k) order.push_back(env.make_cell(input, output, kClass));
    env.run_until([&] { return env.up[input].idle(); }, 4000);
    env.run(200);
    break_link(env, input, kBroken);
    take_quarantined(env, std::set<uint64_t>(order.begin() + kBroken + 1, order.end()), input, kClass,
                     static_cast<size_t>(kQueued - kBroken - 1), where);
    const std::vector<uint64_t> poison_before{class_count(env, output, kClass, reg::kOqPoisonDrops)};

    // The input's only lossless credits are those of the cells ahead of the
    // link, then those of the walk's frees. A read started as the first free
    // of the walk shows its credit counts every free whose credit came up to
    // two cycles after the read started.
    const uint32_t drops_addr = reg::class_counter(input, kClass, reg::kQuarantineDrops);
    const uint64_t drops_before = env.read_counter(drops_addr);
    {
        ReleaseWatch watch(env, input);
        set_oq_limit(env, kClass, 256);
        const size_t ahead = kBroken + 1;
        if (!env.run_until([&] { return watch.credits.size() > ahead; }, 20000))
            throw TestFailure(where + ": the walk returned no credit");
        uint64_t started = 0;
        const uint64_t drops = read_counter_now(env, drops_addr, started) - drops_before;
        env.run_until([&] { return watch.credits.size() >= static_cast<size_t>(kQueued); }, 8000);
        const std::vector<uint64_t> frees(watch.credits.begin() + static_cast<long>(ahead), watch.credits.end());
        bool spaced = true;
        for (size_t k = 1; k < frees.size(); ++k) spaced &= frees[k] > frees[k - 1] + 1;
        const uint64_t due = ReleaseWatch::up_to(frees, static_cast<int64_t>(started) - kQuarantineRead);
        std::printf("INFO %s: %zu walk credits from cycle %llu, QUARANTINE_DROPS read started in cycle %llu counts %llu\n",
                    where.c_str(), frees.size(), static_cast<unsigned long long>(frees.front()),
                    static_cast<unsigned long long>(started), static_cast<unsigned long long>(drops));
        env.require(spaced, where + ": two walk credits in consecutive cycles, so one may have waited");
        if (drops != due)
            env.error(where + ": QUARANTINE_DROPS read started in cycle " + std::to_string(started) + " counts " +
                      std::to_string(drops) + ", " + std::to_string(due) + " expected from the walk credits by then");
    }
    wait_quarantine(env, where);
    take_empty_readouts(env, {output}, kClass, poison_before, where);
    check_link_log(env, input, kBroken, where);
}

// Flush drops of every port and class, summed
uint64_t all_flush_drops(Env& env) {
    uint64_t total = 0;
    for (int p = 0; p < env.ports; ++p)
        for (int c = 0; c < kNumClasses; ++c) total += class_count(env, p, c, reg::kFlushDrops);
    return total;
}

}  // namespace

// M0 {k} heads a multicast queue held by a zero OQ_LIMIT, with M1 {j, l} and
// M2 {j, l} behind it. Port j is disabled and enabled again while they wait,
// so the input notes that both lose their copy for j at the head. M0's link
// then breaks as M0 leaves, and M1 and M2 are lost whole to the quarantine
// without reaching the head. Multicast cells that arrive after the reclaim
// name j while it is up, so every copy must reach j and no flush drop may be
// counted for them.
void test_mixed_quarantine_after_disable(Env& env, const TestArgs& args) {
    constexpr int kClass = 1;
    const int input = static_cast<int>(args.number("input", 2)) % env.ports;
    const int j = (input + 3) % env.ports;
    const int k = (input + 4) % env.ports;
    const int l = (input + 5) % env.ports;
    const uint32_t pair = (1u << j) | (1u << l);
    const std::string where = "quarantine after a disable";
    quarantine_config(env);

    // The first cell the input sees takes address 0
    set_oq_limit(env, kClass, 0);
    env.run(40);
    const uint64_t m0 = env.make_mcast(input, 1u << k, kClass);
    const uint64_t m1 = env.make_mcast(input, pair, kClass);
    const uint64_t m2 = env.make_mcast(input, pair, kClass);
    env.run_until([&] { return env.up[input].idle(); }, 8000);
    env.run(200);

    disable_port(env, j);
    const uint64_t start = env.cycle;
    while (env.read(reg::port_base(j) + reg::kPortStatus) != 0x4 && env.cycle < start + 8000) env.run(20);
    env.require(env.read(reg::port_base(j) + reg::kPortStatus) == 0x4, where + ": port j did not report disabled");
    env.enable_ports({j});

    break_link(env, input, 0);
    take_quarantined(env, {m1, m2}, input, kClass, 2, where);
    release_quarantine(env, input, {j, k, l}, kClass, m0, where);
    env.fail_if_errors();

    // Cells after the reclaim
    env.settle_counters();
    const uint64_t flush_before = all_flush_drops(env);
    std::vector<uint64_t> fresh;
    for (int n = 0; n < 2; ++n) {
        fresh.push_back(env.make_mcast(input, pair, kClass));
        fresh.push_back(env.make_cell(input, j, kClass));
    }
    if (!env.run_until([&] { return env.scoreboard.pending() == 0; }, 4000)) {
        const auto missing = pending_keys(env, [&](const Expected& c) {
            return std::find(fresh.begin(), fresh.end(), c.key) != fresh.end();
        });
        env.error(where + ": " + std::to_string(missing.size()) +
                  " copies of the cells sent after the reclaim were not delivered:" + env.scoreboard.pending_summary());
    }
    env.settle_counters();
    const uint64_t flush_after = all_flush_drops(env);
    std::printf("MEASURE %s: FLUSH_DROPS of all ports and classes moved by %llu for the cells after the reclaim\n",
                where.c_str(), static_cast<unsigned long long>(flush_after - flush_before));
    env.require(flush_after == flush_before, where + ": FLUSH_DROPS moved for cells sent to ports that were up");
    env.fail_if_errors();

    burst_trials(env, where + ", bursts after the reclaim", input, kClass,
                 {{mcast_to(pair), unicast_to(j), unicast_to(l)}, {unicast_to(j), mcast_to(1u << j), unicast_to(j)}},
                 8, kZeroLoadLimit);
    finish(env);
    check_no_leak(env);
    report_cells(env);
}

void test_quarantine(Env& env, const TestArgs& args) {
    const std::string which = args.text("case", "voq");
    const int input = static_cast<int>(args.number("input", 2)) % env.ports;
    quarantine_config(env);
    if (which == "voq") {
        quarantine_voq(env, input);
    } else if (which == "mcast") {
        quarantine_mcast(env, input);
    } else if (which == "mixed") {
        quarantine_mixed(env, input);
    } else if (which == "walker") {
        quarantine_walker(env, input);
    } else if (which == "owner_tag") {
        quarantine_owner_tag(env, input);
    } else {
        throw TestFailure("unknown +case=" + which);
    }
    finish(env);
    check_no_leak(env);
    report_cells(env);
}

}  // namespace mcq

extern "C" void mcq_tb_probe_register(const char* path) { mcq::probe_registry().push_back({path, svGetScope()}); }
