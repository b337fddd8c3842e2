// Free-list addresses lost to uncorrectable errors while eight lossless reserves fill the buffer
#include <cstdio>
#include <sstream>

#include "env.h"
#include "ram_access.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

constexpr uint32_t kIrqEccUncorrectable = 1u << 3;
constexpr uint32_t kIrqEccCorrected = 1u << 4;
constexpr uint32_t kLogPointer = 0x0040 + 8 * 2;
constexpr uint32_t kLogPointerBad = 0x0040 + 8 * 3;
constexpr uint32_t kBeatFreeList = 0;

// Reserves of 127 cells in each of eight classes take the whole buffer less its spare
constexpr int kReservePerClass = (reg::kIbCells - reg::kIbSpare) / kNumClasses;
constexpr int kLost = reg::kIbSpare;

struct LogEntry {
    bool valid = false;
    bool overflow = false;
    int port = 0;
    int address = 0;
    int beat = 0;
    int lane = 0;
};

// Reads log registers at `status_addr` and clears the log
LogEntry take_log(Env& env, uint32_t status_addr, const char* name) {
    const uint32_t status = env.read(status_addr);
    const uint32_t location = env.read(status_addr + 4);
    std::printf("INFO %s log: status 0x%08x location 0x%08x\n", name, status, location);
    env.write(status_addr, 1);
    LogEntry entry;
    entry.valid = status & 1;
    entry.overflow = (status >> 1) & 1;
    entry.port = static_cast<int>((status >> 8) & 0x1F);
    entry.address = static_cast<int>(location & 0x3FF);
    entry.beat = static_cast<int>((location >> 12) & 3);
    entry.lane = static_cast<int>((location >> 16) & 7);
    return entry;
}

void flip_words(const RamInstance& ram, int first, int count, const std::vector<int>& bits, int stride = 1) {
    for (int k = 0; k < count; ++k)
        for (int b : bits)
            if (!flip_bit(ram, (first + k * stride) % ram.depth, b))
                throw TestFailure("bit " + std::to_string(b) + " is outside RAM " + ram.path);
}

void flip_all(const RamInstance& ram, const std::vector<int>& bits) { flip_words(ram, 0, ram.depth, bits); }

void clear_irq(Env& env) {
    env.write(reg::kIrqStatus, 0x1F);
    env.run(8);
}

class FreeListCase {
public:
    FreeListCase(Env& env, int input, int lost, int stride)
        : env_(env), input_(input), lost_(lost), stride_(stride) {
        const auto found = find_rams({"g_port[" + std::to_string(input) + "].u_ingress_buffer.u_alloc.u_free_list"});
        if (found.size() != 1) throw TestFailure("the free-list RAM of the input is not registered exactly once");
        ram_ = found.front();
        std::printf("INFO free-list RAM %s, %d x %d\n", ram_->path.c_str(), ram_->depth, ram_->width);
        for (int p = 0; p < env.ports; ++p)
            if (p != input) outputs_.push_back(p);
    }

    // Enough cells through the input that every address has been handed out
    // once, so the next allocations come from the free list
    void use_every_address() {
        for (int k = 0; k < reg::kIbCells + 80; ++k) send(k % kNumClasses);
        env_.drain(200000);
        env_.fail_if_errors();
        sent_.fill(0);
    }

    // No matching takes a cell of a class whose OQ_LIMIT is zero, so no
    // buffer is freed and nothing is written to the free list meanwhile
    void hold_all(bool hold) {
        for (int c = 0; c < kNumClasses; ++c) set_oq_limit(env_, c, hold ? 0 : 256);
        if (hold) env_.run(100);
    }

    // Single-bit errors in every word, one cell, then every word restored. The
    // log gives the first word read, and ECC_CORRECTED the number of reads,
    // so the next read is at their sum.
    int probe(const char* name) {
        const uint64_t before = env_.read_counter(reg::port_counter(input_, reg::kEccCorrected));
        flip_all(*ram_, {0});
        send(probes_++ % kNumClasses);
        wait_sent();
        flip_all(*ram_, {0});
        env_.settle_counters();
        const uint64_t reads = env_.read_counter(reg::port_counter(input_, reg::kEccCorrected)) - before;
        env_.model.predicted.per_port[input_][reg::kEccCorrected] += reads;
        const LogEntry log = take_log(env_, kLogPointer, name);
        std::printf("INFO %s: %llu corrected free-list reads from word %d\n", name,
                    static_cast<unsigned long long>(reads), log.address);
        if (reads < 1 || reads > 4) {
            std::ostringstream msg;
            msg << name << ": " << reads << " corrected free-list reads for one allocation, 1 to 4 expected";
            throw TestFailure(msg.str());
        }
        env_.require(log.valid && log.port == input_ && log.beat == static_cast<int>(kBeatFreeList) && log.lane == 0,
                     std::string(name) + ": pointer log does not name the free list of the input");
        return (log.address + static_cast<int>(reads)) % ram_->depth;
    }

    // Double-bit errors in kLost of the words the allocator reads next, every
    // `stride` words, then cells until it has passed them. The words not yet
    // read are restored.
    void lose_addresses(const char* name) {
        if (lost_ == 0) return;
        clear_irq(env_);
        const int first = probe(name);
        flip_words(*ram_, first, lost_, {2, 9}, stride_);
        for (int k = 0; k < lost_ * stride_ + 4; ++k) send(probes_++ % kNumClasses);
        wait_sent();
        flip_words(*ram_, first, lost_, {2, 9}, stride_);
        const int next = probe(name);
        const int passed = (next - first + ram_->depth) % ram_->depth;
        std::printf("MEASURE %s: %d free-list words with double-bit errors from word %d, the allocator moved on to word %d\n",
                    name, lost_, first, next);
        if (passed < (lost_ - 1) * stride_ + 1) throw TestFailure(std::string(name) + ": the allocator did not read every corrupted word");

        const LogEntry bad = take_log(env_, kLogPointerBad, name);
        env_.require(bad.valid && bad.port == input_ && bad.beat == static_cast<int>(kBeatFreeList),
                     std::string(name) + ": uncorrectable pointer log does not name the free list of the input");
        env_.require(bad.address == first, std::string(name) + ": uncorrectable pointer log names another word");
        env_.require(bad.overflow == (lost_ > 1), std::string(name) + ": OVERFLOW does not match the uncorrectable reads");
        const uint32_t status = env_.read(reg::kIrqStatus);
        env_.require((status & kIrqEccUncorrectable) && (status & kIrqEccCorrected) && env_.irq(),
                     std::string(name) + ": ECC interrupts not raised");
        clear_irq(env_);
    }

    // The sender spends every lossless credit, and the input keeps every cell
    void fill_reserves(const char* name) {
        for (int c = 0; c < kNumClasses; ++c)
            for (int k = sent_[c]; k < kReservePerClass; ++k) send(c);
        wait_sent();
        env_.run(1000);
        int credits = 0;
        for (int c = 0; c < kNumClasses; ++c) {
            credits += env_.up[input_].credits(c);
            std::printf("INFO %s: class %d, %d credits at the sender\n", name, c, env_.up[input_].credits(c));
        }
        std::printf("INFO %s: %zu cells pending in the switch\n", name, env_.scoreboard.pending());
        std::printf("MEASURE %s: %d lossless cells held at input %d with %d addresses lost, %d credits back at the "
                    "sender (0 expected)\n",
                    name, kReservePerClass * kNumClasses, input_, lost_, credits);
        env_.require(credits == 0, std::string(name) + ": a lossless cell was refused or a credit returned early");
        const uint64_t overruns = env_.read_counter(reg::port_counter(input_, reg::kProtocolErrors));
        std::printf("INFO %s: PROTOCOL_ERRORS %llu\n", name, static_cast<unsigned long long>(overruns));
        env_.require(overruns == 0, std::string(name) + ": PROTOCOL_ERRORS counted with every cell sent on a credit");
        env_.fail_if_errors();
    }

    void release() {
        hold_all(false);
        env_.drain(400000);
        sent_.fill(0);
    }

    void cycle_port() {
        disable_port(env_, input_);
        if (!env_.run_until([&] { return env_.read(reg::port_base(input_) + reg::kPortStatus) == reg::kPortStatusDisabled; },
                            20000))
            throw TestFailure("the input did not report disabled");
        env_.enable_ports({input_});
    }

private:
    void send(int cls) {
        env_.make_cell(input_, outputs_[static_cast<size_t>(next_output_++) % outputs_.size()], cls);
        ++sent_[cls];
    }

    void wait_sent() {
        if (!env_.run_until([&] { return env_.up[input_].idle(); }, 200000))
            throw TestFailure("the sender did not send its cells");
        env_.run(200);
    }

    Env& env_;
    int input_;
    int lost_;
    int stride_;
    const RamInstance* ram_ = nullptr;
    std::vector<int> outputs_;
    std::array<int, kNumClasses> sent_{};
    int next_output_ = 0;
    int probes_ = 0;
};

}  // namespace

// Eight lossless classes whose reserves take IB_CELLS - IB_SPARE, and IB_SPARE
// free-list addresses lost to double-bit errors: every lossless cell the
// sender has a credit for is still kept. With +rounds=2 the port is disabled
// and enabled between rounds, which returns the lost addresses.
void test_free_list_lossless(Env& env, const TestArgs& args) {
    const int input = static_cast<int>(args.number("input", 2)) % env.ports;
    const int rounds = static_cast<int>(args.number("rounds", 1));
    SwitchConfig& config = env.config;
    config.class_enable = 0xFF;
    for (auto& cls : config.classes) {
        cls.lossless = true;
        cls.ll_credits = kReservePerClass;
    }
    config.irq_enable = kIrqEccUncorrectable | kIrqEccCorrected;
    for (auto& p : config.ports) p.rate_inc = reg::kRate200;
    set_links(env, 0.02, 0.01, 4);
    bring_up(env, ports_except(env, 0));
    env.require((env.read(reg::kConfigStatus) & 1) == 0, "RESERVE_OVERCOMMIT set with reserves of IB_CELLS - IB_SPARE");

    FreeListCase test_case(env, input, static_cast<int>(args.number("lost", kLost)),
                           static_cast<int>(args.number("stride", 1)));
    for (int round = 1; round <= rounds; ++round) {
        const std::string name = "free list round " + std::to_string(round);
        if (round > 1) test_case.cycle_port();
        test_case.use_every_address();
        test_case.hold_all(true);
        test_case.lose_addresses(name.c_str());
        test_case.fill_reserves(name.c_str());
        test_case.release();
    }
    traffic_between(env, ports_except(env, 0), ports_except(env, 0), 0.4, {1, 1, 1, 1, 1, 1, 1, 1});
    env.run(2000);
    finish(env);
    report_cells(env);
}

}  // namespace mcq
