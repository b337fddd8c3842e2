// Single- and double-bit errors written into the RAM models while cells are stored
#include <algorithm>
#include <cstdio>
#include <set>
#include <sstream>

#include "env.h"
#include "ram_access.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

constexpr int kLaneCodeBits = 72;
constexpr int kPointerCodeBits = 15;
constexpr uint32_t kIrqEccUncorrectable = 1u << 3;
constexpr uint32_t kIrqEccCorrected = 1u << 4;
constexpr int kCells = 12;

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
    flip_lane_of_every_word(ram, lane_offset, lane_bits);
    set_oq_limit(env, 0, 256);
    env.run(2000);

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
    flip_lane_of_every_word(ram, lane_offset, lane_bits);
    env.write(rate_addr, env.config.ports[output].rate_inc);
    env.run(2000);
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
        flip_every_word(link, {2, 9});
        set_oq_limit(env, 0, 256);
        env.run(4000);
        const auto lost = env.scoreboard.drop_pending_if(
            [&](const Expected& cell) { return sent.count(cell.key) != 0; }, "quarantined queue");
        env.model.predicted.per_class[input][0][reg::kQuarantineDrops] += lost.size();
        for (const auto& cell : lost) env.admission.on_discarded(cell.key, env.cycle);
        std::printf("MEASURE ecc_ib_link: quarantine of a VOQ of %d cells dropped %zu\n", kCells, lost.size());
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

}  // namespace mcq
