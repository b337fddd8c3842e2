// Stress tests: port disables, scheduler writes, memory errors, resets and back-pressure under mixed traffic
#include <algorithm>
#include <cstdio>
#include <map>
#include <sstream>
#include <unordered_map>
#include <unordered_set>

#include "env.h"
#include "ram_access.h"
#include "test_steps.h"
#include "tests.h"

namespace mcq {

namespace {

using namespace steps;

constexpr uint32_t kIrqEccUncorrectable = 1u << 3;
constexpr uint32_t kIrqEccCorrected = 1u << 4;
constexpr uint32_t kIrqAll = 0x1F;
constexpr int kLogs = 6;
constexpr int kDataBanks = 4;

// A cell for an output whose last beat came this soon after the port_up of
// the output fell is stored before the flush starts (drain of 29 cycles)
constexpr uint64_t kFlushMargin = 24;

// Corrected reads one flip of a whole RAM may cause: every word read once for
// each copy of a multicast cell
constexpr uint64_t kReadsPerFlip = 8 * reg::kIbCells;

// Owed credits that need not be cells in the buffer: the cell arriving at the
// pins, and the credits of up to two cells (one per plane) whose read-out
// ended in the last two cycles. Credits come due slower than one a cycle, so
// we allow for no queue behind them.
constexpr int64_t kCreditLag = 3;

// A flip waits this long, polling, for an input that holds cells
constexpr uint64_t kHoldWait = 1024;
constexpr uint64_t kHoldPoll = 16;

void shuffle(std::vector<int>& list, Rng& rng) {
    for (size_t i = list.size(); i > 1; --i) std::swap(list[i - 1], list[rng.below(static_cast<uint32_t>(i))]);
}

// Cells from or to a disabled port leave the scoreboard as flushed
void predict_discarded(Env& env, int input) {
    env.scoreboard.drop_pending_if([&](const Expected& cell) { return cell.src == input || cell.dest == input; },
                                   "flushed by a port disable");
}

uint32_t log_status(int n) { return 0x0040 + 8 * static_cast<uint32_t>(n); }

// Cells lost in a disable or a reset. The pins do not show whether such a
// cell was congestion dropped at its input or flushed at its input or at its
// output, so the ledger keeps, for each, the counters it may have added to.
class LossLedger {
public:
    explicit LossLedger(Env& env) : env_(env), windows_(static_cast<size_t>(env.ports)) {}

    struct Lost {
        int src = 0;
        int cls = 0;
        bool mcast = false;
        bool lossy = false;
        bool weak = false;  // a core or register reset may have emptied it uncounted
        int copies = 0;
        int down_copies = 0;
        uint64_t places = 0;
        uint64_t dests = 0;
        uint64_t arrival = 0;
    };

    void attach() {
        env_.scoreboard.on_loose_lost = [this](const Expected& cell) { note_lost(cell); };
        env_.scoreboard.on_delivered = [this](const Expected& cell, uint64_t first) { note_delivered(cell, first); };
        env_.on_cycle.push_back([this] { watch(); });
    }

    // Pending cells from or to these ports may now vanish
    void loosen(uint64_t ports, bool weak) {
        const uint64_t now = env_.cycle;
        env_.scoreboard.loosen_pending_if([&](const Expected& cell) {
            if (!((ports >> cell.src) & 1) && !((ports >> cell.dest) & 1)) return false;
            Mark& mark = marks_[cell.key];
            mark.weak = mark.weak || weak;
            mark.gone_by = now;
            return true;
        });
    }

    // After preset_n every counter starts from zero
    void clear_counts() {
        lost_.clear();
        delivered_mcast_.clear();
    }

    const std::unordered_map<uint64_t, Lost>& lost() const { return lost_; }
    bool delivered(uint64_t key) const { return delivered_mcast_.count(key) != 0; }
    const std::vector<std::pair<uint64_t, uint64_t>>& windows(int p) const { return windows_[p]; }
    uint64_t fall(int p) const { return windows_[p].empty() ? kNever : windows_[p].back().first; }
    uint64_t rise(int p) const { return windows_[p].empty() ? kNever : windows_[p].back().second; }
    uint64_t late_deliveries = 0;

private:
    struct Mark {
        bool weak = false;
        uint64_t gone_by = 0;
    };

    void watch() {
        const uint64_t now = env_.up_mask();
        const uint64_t fell = last_up_ & ~now;
        const uint64_t rose = ~last_up_ & now;
        last_up_ = now;
        uint64_t open = 0;
        for (int p = 0; p < env_.ports; ++p) {
            auto& list = windows_[p];
            if ((fell >> p) & 1) list.push_back({env_.cycle, kNever});
            if (((rose >> p) & 1) && !list.empty()) list.back().second = env_.cycle;
            if (!list.empty() && list.back().second == kNever) open |= 1ull << p;
        }
        // Cells whose first beat came before the fall may still be arriving
        const uint64_t due = fell | rose | ((env_.cycle % 16) == 0 ? open : 0);
        if (due) loosen(due, false);
    }

    void note_lost(const Expected& cell) {
        auto found = lost_.find(cell.key);
        if (found == lost_.end()) {
            Lost entry;
            entry.src = cell.src;
            entry.cls = cell.cls;
            entry.mcast = cell.mcast;
            entry.lossy = cell.lossy;
            entry.down_copies = cell.flushed;
            entry.arrival = cell.arrival;
            auto mark = marks_.find(cell.key);
            entry.weak = mark != marks_.end() && mark->second.weak;
            if (mark != marks_.end()) env_.admission.on_discarded(cell.key, mark->second.gone_by);
            found = lost_.emplace(cell.key, entry).first;
        }
        ++found->second.copies;
        found->second.places |= (1ull << cell.src) | (1ull << cell.dest);
        found->second.dests |= 1ull << cell.dest;
    }

    // A cell for an output that was in its queues when the output went down
    // is flushed there, so it must never leave after the port comes back
    void note_delivered(const Expected& cell, uint64_t first) {
        if (cell.mcast) delivered_mcast_.insert(cell.key);
        if (!cell.loose) return;
        for (const auto& window : windows_[cell.dest]) {
            if (cell.arrival >= window.first + kFlushMargin || window.second == kNever || first < window.second) continue;
            ++late_deliveries;
            std::ostringstream msg;
            msg << "output " << cell.dest << " cycle " << first << ": cell input " << cell.src << " seq "
                << (cell.key & 0xffffffffu) << " arrived at cycle " << cell.arrival
                << ", before port_up of the output fell at " << window.first << ", and left after it rose at "
                << window.second << " (it should have been flushed)";
            env_.error(msg.str());
            return;
        }
    }

    Env& env_;
    uint64_t last_up_ = 0;
    std::vector<std::vector<std::pair<uint64_t, uint64_t>>> windows_;  // fall and rise of port_up
    std::unordered_map<uint64_t, Mark> marks_;
    std::unordered_map<uint64_t, Lost> lost_;
    std::unordered_set<uint64_t> delivered_mcast_;
};

// Single-bit errors written into the input-buffer data banks and link RAM
class BitFlipper {
public:
    explicit BitFlipper(Env& env) : data_flips(env.ports, 0), link_flips(env.ports, 0), env_(env) {
        for (int p = 0; p < env.ports; ++p) {
            const std::string base = "g_port[" + std::to_string(p) + "].u_ingress_buffer.";
            std::vector<const RamInstance*> row;
            for (int b = 0; b < kDataBanks; ++b) row.push_back(one(base + "g_bank[" + std::to_string(b) + "].u_bank"));
            row.push_back(one(base + "u_queue.u_link"));
            rams_.push_back(row);
        }
        env.on_cycle.push_back([this] { watch(); });
    }

    // Every word of one RAM of an input that holds cells, always at the bit
    // chosen for that RAM, so those cells are read with a corrected error and
    // no word ever holds two. A word flipped again returns to its written
    // value. The link RAM is chosen only when some queue of the input holds
    // two cells, so that a next pointer written before the flip is followed.
    void flip() {
        std::vector<int> inputs = holding();
        for (uint64_t waited = 0; inputs.empty() && waited < kHoldWait; waited += kHoldPoll) {
            env_.run(kHoldPoll);
            inputs = holding();
        }
        int p = 0;
        if (inputs.empty()) {
            for (int q = 1; q < env_.ports; ++q)
                if (owed_total(q) > owed_total(p)) p = q;
            std::printf("INFO cycle %llu: no input holds a cell the model knows of, bit flip at input %d\n",
                        static_cast<unsigned long long>(env_.cycle), p);
        } else {
            p = inputs[env_.rng.below(static_cast<uint32_t>(inputs.size()))];
        }

        bool two_in_a_queue = false;
        for (int c = 0; c < kNumClasses; ++c) two_in_a_queue = two_in_a_queue || held(p, c) > env_.ports + 1;
        const int which = env_.rng.range(0, two_in_a_queue ? kDataBanks : kDataBanks - 1);
        const RamInstance& ram = *rams_[p][which];
        auto bit = bits_.find(ram.path);
        if (bit == bits_.end()) bit = bits_.emplace(ram.path, env_.rng.range(0, ram.width - 1)).first;
        for (int address = 0; address < ram.depth; ++address)
            if (!flip_bit(ram, address, bit->second)) throw TestFailure("bit flip outside RAM " + ram.path);
        if (which == kDataBanks)
            ++link_flips[p];
        else
            ++data_flips[p];
        std::printf("INFO cycle %llu: bit %d flipped in every word of %s, input %d holding %lld or more lossless cells\n",
                    static_cast<unsigned long long>(env_.cycle), bit->second, ram.path.c_str(), p,
                    static_cast<long long>(std::max<int64_t>(0, owed_total(p) - kCreditLag)));
    }

    void clear_counts() {
        std::fill(data_flips.begin(), data_flips.end(), 0);
        std::fill(link_flips.begin(), link_flips.end(), 0);
    }

    uint64_t bound(int p) const { return kReadsPerFlip * (data_flips[p] + link_flips[p]); }
    uint64_t total() const {
        uint64_t n = 0;
        for (int p = 0; p < env_.ports; ++p) n += data_flips[p] + link_flips[p];
        return n;
    }

    std::vector<uint64_t> data_flips;
    std::vector<uint64_t> link_flips;

private:
    void watch() {
        const uint64_t now = env_.up_mask();
        const uint64_t rose = ~last_up_ & now;
        last_up_ = now;
        for (int p = 0; p < env_.ports; ++p)
            if ((rose >> p) & 1) rise_[p] = env_.cycle;
    }

    // Lossless credits the model still owes input p in class c, each a cell
    // the input holds or the credit of one it has just freed. After a rise of
    // port_up the advertisement takes a cycle per credit, and credits of cells
    // freed meanwhile may queue behind it. Cells arrive at most one in four
    // cycles, so that queue has drained by twice the advertisement's length.
    int64_t owed(int p, int c) const {
        if (!env_.config.lossless(c) || !((env_.up_mask() >> p) & 1)) return 0;
        uint64_t advertised = 0;
        for (int k = 0; k < kNumClasses; ++k)
            if (env_.config.lossless(k)) advertised += env_.config.classes[k].ll_credits;
        if (env_.cycle < rise_[p] + 2 * advertised) return 0;
        return env_.model.owed[p][c];
    }
    int64_t owed_total(int p) const {
        int64_t n = 0;
        for (int c = 0; c < kNumClasses; ++c) n += owed(p, c);
        return n;
    }

    // Cells of class c that input p surely holds. A class has one queue for
    // each output and a multicast queue, so more cells than that put two in
    // one queue.
    int64_t held(int p, int c) const { return owed(p, c) - kCreditLag; }

    std::vector<int> holding() const {
        std::vector<int> inputs;
        for (int p = 0; p < env_.ports; ++p)
            if (owed_total(p) > kCreditLag) inputs.push_back(p);
        return inputs;
    }

    const RamInstance* one(const std::string& fragment) {
        const auto found = find_rams({fragment});
        if (found.size() != 1)
            throw TestFailure(std::to_string(found.size()) + " RAM models match '" + fragment + "', one expected");
        return found.front();
    }

    Env& env_;
    std::vector<std::vector<const RamInstance*>> rams_;
    std::map<std::string, int> bits_;
    uint64_t last_up_ = 0;
    std::vector<uint64_t> rise_ = std::vector<uint64_t>(kPorts, 0);
};

struct Tally {
    uint64_t disables = 0;
    uint64_t several = 0;
    uint64_t reenabled_early = 0;
    uint64_t withheld = 0;
    uint64_t reset_in_sequence = 0;
    uint64_t sched_writes = 0;
    uint64_t core_resets = 0;
    uint64_t register_resets = 0;
    uint64_t stretches = 0;
};

struct Plan {
    bool sched = false;
    bool ecc = false;
    bool resets = false;
    bool disables = true;
    bool backpressure = false;
    uint64_t flips_per_event = 1;
};

class StressRun {
public:
    StressRun(Env& env, const TestArgs& args)
        : env_(env), args_(args), ledger_(env), all_(ports_except(env, 0)) {}

    void run();

private:
    void configure();
    void start_traffic();
    void event();
    void disable_event();
    void sched_event();
    void reset_event(bool core);
    void rotate_backpressure();
    void enable_and_check(const std::vector<int>& ports);
    void wait_disabled(int p);
    void resume_after_reset();
    void check_accounting();
    void check_interrupts_and_logs();

    Env& env_;
    const TestArgs& args_;
    Plan plan_;
    LossLedger ledger_;
    std::unique_ptr<BitFlipper> flipper_;
    Tally tally_;
    std::vector<int> all_;
    std::vector<int> hot_;  // outputs whose downstream withholds credits
    double hot_share_ = 0.0;
    SwitchConfig saved_{kPorts};
    bool reset_next_core_ = false;
    uint64_t corrected_before_ = 0;  // ECC_CORRECTED read before each preset_n
    uint64_t flips_before_ = 0;
};

void StressRun::configure() {
    SwitchConfig& config = env_.config;
    for (int c = 0; c < kNumClasses; ++c) {
        ClassConfig& cc = config.classes[c];
        cc.lossless = (c % 2) == 0;
        cc.ll_credits = 96;
        cc.level = c % 3;
        cc.quantum = static_cast<uint32_t>(1 + c % 4);
        // Few downstream credits, so that a withheld downstream soon holds the output at zero
        cc.tx_credits = 6 + 2 * c;
        if (!cc.lossless) cc.alpha_exp = -2;
    }
    config.classes[6].strict = true;
    config.classes[7].strict = true;
    config.port_up_min = 80;
    config.irq_enable = kIrqAll;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    set_links(env_, 0.05, 0.02, 8);
    saved_ = config;
}

// Unicast goes to the withheld outputs with the hot share, and uniformly otherwise
void StressRun::start_traffic() {
    TrafficSpec spec;
    spec.load = args_.real("load", 0.5);
    spec.ports = all_;
    spec.class_weight.fill(1.0);
    spec.mcast_fraction = args_.real("mcast", 0.2);
    spec.fanout_min = 2;
    spec.fanout_max = 0;
    spec.start = env_.cycle;
    std::vector<double> slots;
    for (int p : all_) slots.push_back(env_.slot(p));
    Env* e = &env_;
    env_.traffic.reset(new Traffic(spec, slots, env_.rng.next(),
                                   [this, e](int src, int dest, bool mcast, uint32_t fanout, int cls, uint64_t) {
                                       if (mcast) {
                                           e->make_mcast(src, fanout, cls);
                                           return;
                                       }
                                       if (!hot_.empty() && e->rng.chance(hot_share_))
                                           dest = hot_[e->rng.below(static_cast<uint32_t>(hot_.size()))];
                                       e->make_cell(src, dest, cls);
                                   }));
}

void StressRun::wait_disabled(int p) {
    uint32_t status = 0;
    const uint64_t limit = env_.cycle + 3 * static_cast<uint64_t>(reg::kIbCells) + 2000;
    while (env_.cycle < limit) {
        status = env_.read(reg::port_base(p) + reg::kPortStatus);
        if (status & reg::kPortStatusDisabled) break;
        env_.run(16);
    }
    if (status != reg::kPortStatusDisabled) {
        std::ostringstream msg;
        msg << "port " << p << ": PORT_STATUS reads 0x" << std::hex << status
            << " after the disable sequence had time to end, 0x4 expected";
        env_.error(msg.str());
    }
}

void StressRun::enable_and_check(const std::vector<int>& ports) {
    for (int p : ports) env_.down[p].withhold = false;
    // Reading counters here moves every later event, so it is separate from +verbose
    if (args_.number("trace_flush", 0)) {
        for (int p = 0; p < env_.ports; ++p)
            for (int c = 0; c < kNumClasses; ++c) {
                const uint64_t n = env_.read_counter(reg::class_counter(p, c, reg::kFlushDrops));
                if (n) std::printf("DEBUG cycle %llu FLUSH_DROPS port %d class %d: %llu\n",
                                   static_cast<unsigned long long>(env_.cycle), p, c, static_cast<unsigned long long>(n));
            }
    }
    env_.enable_ports(ports);
    for (int p : ports) {
        const uint64_t fall = ledger_.fall(p);
        const uint64_t rise = ledger_.rise(p);
        if (fall == kNever || rise == kNever) continue;
        if (rise - fall < static_cast<uint64_t>(env_.config.port_up_min)) {
            std::ostringstream msg;
            msg << "port " << p << ": port_up low for " << rise - fall << " cycles, PORT_UP_MIN is "
                << env_.config.port_up_min;
            env_.error(msg.str());
        }
    }
}

// One port, several ports, a port enabled again during its own sequence, or
// a port whose downstream has held its credits at zero
void StressRun::disable_event() {
    std::vector<int> candidates;
    for (int p : all_)
        if (env_.config.ports[p].enable) candidates.push_back(p);
    shuffle(candidates, env_.rng);
    const int kind = env_.rng.range(0, 3);
    const int count = kind == 1 ? env_.rng.range(2, std::min(4, env_.ports / 2)) : 1;
    std::vector<int> chosen(candidates.begin(), candidates.begin() + std::min<size_t>(count, candidates.size()));
    if (chosen.empty()) return;

    if (kind == 3) {
        for (int p : chosen) env_.down[p].withhold = true;
        env_.run(static_cast<uint64_t>(env_.rng.range(800, 2000)));
        ++tally_.withheld;
    }
    for (int p : chosen) {
        std::printf("INFO disable of port %d (kind %d) at cycle %llu\n", p, kind, static_cast<unsigned long long>(env_.cycle));
        disable_port(env_, p);
    }
    ++tally_.disables;
    if (count > 1) ++tally_.several;

    if (kind == 2) {
        // Enabling during the sequence must not shorten it
        env_.run(static_cast<uint64_t>(env_.rng.range(0, 40)));
        ++tally_.reenabled_early;
        enable_and_check(chosen);
        return;
    }
    if (plan_.resets && env_.rng.chance(0.25)) {
        // A core reset in the middle of the sequence ends it at once
        env_.run(static_cast<uint64_t>(env_.rng.range(0, 60)));
        ++tally_.reset_in_sequence;
        reset_event(true);
    }
    for (int p : chosen) wait_disabled(p);
    env_.run(static_cast<uint64_t>(env_.rng.range(0, 400)));
    enable_and_check(chosen);
}

void StressRun::sched_event() {
    SwitchConfig& config = env_.config;
    config.starter_qps = env_.rng.chance(0.5);
    config.iter_budget = env_.rng.range(0, 7);
    config.mcast_weight = env_.rng.range(0, 4);
    env_.write(reg::kSchedCtrl, (config.starter_qps ? 1u : 0u) | (static_cast<uint32_t>(config.iter_budget) << 4) |
                                    (static_cast<uint32_t>(config.mcast_weight) << 8));
    ++tally_.sched_writes;
}

void StressRun::rotate_backpressure() {
    for (int p : hot_) env_.down[p].withhold = false;
    hot_.clear();
    std::vector<int> order = all_;
    shuffle(order, env_.rng);
    hot_.assign(order.begin(), order.begin() + env_.ports / 2);
    for (int p : hot_) env_.down[p].withhold = true;
    ++tally_.stretches;
    std::printf("INFO downstream credits withheld at outputs 0x%llx from cycle %llu\n",
                static_cast<unsigned long long>(port_mask_of(hot_)), static_cast<unsigned long long>(env_.cycle));
}

void StressRun::resume_after_reset() {
    for (auto& u : env_.up) u.paused = false;
}

// Senders pause first so that no cell straddles the reset edge, as in the reset tests
void StressRun::reset_event(bool core) {
    for (auto& u : env_.up) u.paused = true;
    env_.run(40);
    if (core) {
        ++tally_.core_resets;
        std::printf("INFO rst_n asserted at cycle %llu\n", static_cast<unsigned long long>(env_.cycle));
        env_.rst_n = false;
        env_.run_until([&] { return env_.core_in_reset(); }, 4);
        ledger_.loosen(~0ull, true);
        env_.run(static_cast<uint64_t>(env_.rng.range(20, 80)));
        env_.rst_n = true;
        env_.run(Env::kResetLatency);
        // An APB access in the first cycle after the reset ends
        env_.apb.idle_chance = 0.0;
        env_.require(env_.read(reg::kPortUpMin) == static_cast<uint32_t>(env_.config.port_up_min),
                     "PORT_UP_MIN lost its value over rst_n");
        env_.apb.idle_chance = 0.3;
        std::vector<int> enabled;
        for (int p : all_)
            if (env_.config.ports[p].enable) enabled.push_back(p);
        env_.enable_ports(enabled);
        resume_after_reset();
        return;
    }

    ++tally_.register_resets;
    if (flipper_) {
        for (int p = 0; p < env_.ports; ++p)
            corrected_before_ += env_.read_counter(reg::port_counter(p, reg::kEccCorrected));
        flips_before_ += flipper_->total();
    }
    std::printf("INFO preset_n asserted at cycle %llu\n", static_cast<unsigned long long>(env_.cycle));
    env_.preset_n = false;
    env_.run_until([&] { return env_.register_reset(); }, 4);
    ledger_.loosen(~0ull, true);
    env_.apb.idle_chance = 0.0;
    env_.apb.start(reg::kPortUpMin, false, 0);
    env_.run(static_cast<uint64_t>(env_.rng.range(30, 60)));
    env_.require(env_.apb.busy(), "APB transfer completed while preset_n was asserted");
    env_.preset_n = true;
    env_.run(Env::kResetLatency);
    env_.model.register_reset();
    env_.scoreboard.reset_counts();
    ledger_.clear_counts();
    if (flipper_) flipper_->clear_counts();
    if (!env_.run_until([&] { return !env_.apb.busy(); }, 200))
        throw TestFailure("APB transfer pending over preset_n never completed");
    env_.require(env_.apb.rdata() == 64 && !env_.apb.error(), "pending read after preset_n did not return the reset value");
    // A write in the first cycle after the pending read, then the whole configuration again
    const SwitchConfig live = env_.config;
    env_.config = saved_;
    env_.config.starter_qps = live.starter_qps;
    env_.config.iter_budget = live.iter_budget;
    env_.config.mcast_weight = live.mcast_weight;
    for (auto& port : env_.config.ports) port.enable = false;
    env_.apply_config();
    env_.apb.idle_chance = 0.3;
    for (int p : all_) wait_disabled(p);
    enable_and_check(all_);
    resume_after_reset();
}

void StressRun::event() {
    std::vector<int> kinds;
    if (plan_.disables) kinds.insert(kinds.end(), {0, 0, 0});
    if (plan_.sched) kinds.insert(kinds.end(), {1, 1});
    if (plan_.ecc) kinds.insert(kinds.end(), {2, 2});
    if (plan_.resets) kinds.push_back(3);
    if (plan_.backpressure) kinds.insert(kinds.end(), {4, 4});
    if (kinds.empty()) return;
    switch (kinds[env_.rng.below(static_cast<uint32_t>(kinds.size()))]) {
        case 0: disable_event(); break;
        case 1: sched_event(); break;
        case 2:
            for (uint64_t k = 0; k < plan_.flips_per_event; ++k) flipper_->flip();
            break;
        case 3:
            reset_event(reset_next_core_);
            reset_next_core_ = !reset_next_core_;
            break;
        case 4: rotate_backpressure(); break;
    }
}

void StressRun::run() {
    const uint64_t cycles = args_.number("cycles", 20000);
    plan_.sched = args_.number("sched", 0) != 0;
    plan_.ecc = args_.number("ecc", 0) != 0;
    plan_.resets = args_.number("resets", 0) != 0;
    plan_.disables = args_.number("disables", 1) != 0;
    plan_.backpressure = args_.number("backpressure", 0) != 0;
    plan_.flips_per_event = args_.number("flips", 1);
    hot_share_ = plan_.backpressure ? args_.real("hot", 0.5) : 0.0;
    const uint64_t gap_min = args_.number("gap_min", 200);
    const uint64_t gap_max = args_.number("gap_max", 800);
    env_.watchdog = 4 * cycles + 2'000'000;

    configure();
    bring_up(env_, all_);
    if (plan_.ecc) flipper_.reset(new BitFlipper(env_));
    ledger_.attach();
    start_traffic();
    if (plan_.backpressure) rotate_backpressure();

    const uint64_t end = env_.cycle + cycles;
    while (env_.cycle < end) {
        env_.run(static_cast<uint64_t>(env_.rng.range(static_cast<int>(gap_min), static_cast<int>(gap_max))));
        event();
    }

    // Stop the traffic, release every output and bring every port up for the drain
    env_.traffic.reset();
    for (int p : hot_) env_.down[p].withhold = false;
    hot_.clear();
    std::vector<int> down;
    for (int p : all_)
        if (!env_.config.ports[p].enable) down.push_back(p);
    if (!down.empty()) enable_and_check(down);
    env_.drain(400000);
    env_.finish_scoreboard();
    check_accounting();
    check_interrupts_and_logs();
    env_.check_credits_restored();
    report_cells(env_);
    std::printf("INFO stress: %llu disables (%llu of several ports, %llu enabled again during the sequence, %llu behind "
                "withheld credits, %llu cut by rst_n), %llu SCHED_CTRL writes, %llu rst_n, %llu preset_n, %llu "
                "back-pressure stretches, %llu multicast cells, %llu loose cells lost and %llu delivered\n",
                static_cast<unsigned long long>(tally_.disables), static_cast<unsigned long long>(tally_.several),
                static_cast<unsigned long long>(tally_.reenabled_early),
                static_cast<unsigned long long>(tally_.withheld),
                static_cast<unsigned long long>(tally_.reset_in_sequence),
                static_cast<unsigned long long>(tally_.sched_writes),
                static_cast<unsigned long long>(tally_.core_resets),
                static_cast<unsigned long long>(tally_.register_resets),
                static_cast<unsigned long long>(tally_.stretches),
                static_cast<unsigned long long>(env_.scoreboard.mcast_cells),
                static_cast<unsigned long long>(env_.scoreboard.loose_lost),
                static_cast<unsigned long long>(env_.scoreboard.loose_delivered));
    env_.require(env_.scoreboard.mcast_delivered > 0, "no multicast copy was delivered");
    if (plan_.disables) env_.require(tally_.disables > 0, "no port was disabled");
}

// Every counter against the model. A cell lost in a disable or a reset adds
// one to CONGESTION_DROPS or FLUSH_DROPS at one of the places the ledger
// names (a multicast cell one to all of its lost copies), and nothing when a
// reset may have emptied it, so those counters are checked against bounds per
// port and against the sum of each class.
void StressRun::check_accounting() {
    const int ports = env_.ports;
    std::vector<std::array<uint64_t, kNumClasses>> lossy_lost(ports), ambiguous(ports);
    for (auto& row : lossy_lost) row.fill(0);
    for (auto& row : ambiguous) row.fill(0);
    std::array<uint64_t, kNumClasses> sum_low{}, sum_high{};
    for (const auto& item : ledger_.lost()) {
        const LossLedger::Lost& cell = item.second;
        const uint64_t most = cell.mcast ? cell.copies + (ledger_.delivered(item.first) ? 0 : cell.down_copies) : 1;
        if (!cell.weak) ++sum_low[cell.cls];
        sum_high[cell.cls] += most;
        if (cell.lossy) ++lossy_lost[cell.src][cell.cls];
        for (int p = 0; p < ports; ++p)
            if ((cell.places >> p) & 1) ambiguous[p][cell.cls] += most;
    }

    struct Range {
        uint32_t addr;
        uint64_t low;
        uint64_t high;
        std::string name;
    };
    std::vector<Range> ranges;
    const auto& sb = env_.scoreboard;
    const auto& model = env_.model;
    const auto unseen = model.tally_unseen();
    for (int p = 0; p < ports; ++p) {
        for (int k = 0; k < 8; ++k) {
            uint64_t want = model.predicted.per_port[p][k];
            uint64_t high = want;
            if (k == reg::kEccCorrected && flipper_) high = want + flipper_->bound(p);
            ranges.push_back({reg::port_counter(p, k), want, high, "port " + std::to_string(p) + " counter " + std::to_string(k)});
        }
        for (int c = 0; c < kNumClasses; ++c) {
            for (int k = 0; k < 8; ++k) {
                const SwitchModel::UnseenTally& u = unseen[p][c];
                uint64_t low = model.predicted.per_class[p][c][k];
                uint64_t high = low;
                switch (k) {
                    case reg::kRxCells:
                        high = model.passed[p][c] - sb.missing[p][c] - u.rx_refused;
                        low = high - std::min(high, model.reset_edge[p][c] + lossy_lost[p][c] + u.rx_maybe);
                        break;
                    case reg::kTxCells:
                        low = sb.delivered[p][c];
                        high = low + env_.down[p].cut_cells();
                        break;
                    case reg::kCongestionDrops:
                        low = sb.missing[p][c] + u.refused;
                        high = low + lossy_lost[p][c] + u.maybe_refused;
                        break;
                    case reg::kFlushDrops:
                        low += sb.flushed[p][c] + u.copies;
                        high = low + model.flush_slack[p][c] + ambiguous[p][c] + u.maybe_copies;
                        break;
                    default: break;
                }
                std::ostringstream name;
                name << "port " << p << " class " << c << " counter " << k;
                ranges.push_back({reg::class_counter(p, c, k), low, high, name.str()});
            }
        }
    }

    // Read everything once
    auto read_all = [&](std::vector<uint64_t>& seen) {
        seen.clear();
        for (const auto& r : ranges) seen.push_back(env_.read_counter(r.addr));
    };
    auto class_sums_ok = [&](const std::vector<uint64_t>& seen, std::vector<std::string>* errors) {
        bool ok = true;
        for (int c = 0; c < kNumClasses; ++c) {
            uint64_t total = 0;
            uint64_t certain = 0;
            uint64_t slack = 0;
            for (int p = 0; p < ports; ++p) {
                const size_t base = static_cast<size_t>(p) * 72 + 8 + static_cast<size_t>(c) * 8;
                // A cell cut by the fall of port_up was sent and counted in TX_CELLS, and its receiver discarded it
                const uint64_t sent = seen[base + reg::kTxCells];
                const uint64_t cut = sent > sb.delivered[p][c] ? sent - sb.delivered[p][c] : 0;
                total += seen[base + reg::kFlushDrops] + seen[base + reg::kCongestionDrops] + cut;
                const SwitchModel::UnseenTally& u = unseen[p][c];
                certain += model.predicted.per_class[p][c][reg::kFlushDrops] + sb.flushed[p][c] + sb.missing[p][c] +
                           u.refused + u.copies;
                slack += model.flush_slack[p][c] + u.maybe_refused + u.maybe_copies;
            }
            const uint64_t low = certain + sum_low[c];
            const uint64_t high = certain + sum_high[c] + slack;
            if (total >= low && total <= high) continue;
            ok = false;
            if (errors) {
                std::ostringstream msg;
                msg << "class " << c << ": FLUSH_DROPS, CONGESTION_DROPS and cells cut at the receivers add up to " << total
                    << ", expected " << low << " to " << high << " (" << sum_low[c]
                    << " cells lost in disables)";
                errors->push_back(msg.str());
            }
        }
        return ok;
    };

    env_.wait_counter_bound();
    std::vector<uint64_t> seen;
    read_all(seen);
    for (size_t i = 0; i < ranges.size(); ++i) {
        if (seen[i] >= ranges[i].low && seen[i] <= ranges[i].high) continue;
        std::ostringstream msg;
        msg << ranges[i].name << ": expected " << ranges[i].low;
        if (ranges[i].high != ranges[i].low) msg << " to " << ranges[i].high;
        msg << ", read " << seen[i];
        env_.error(msg.str());
    }
    std::vector<std::string> errors;
    class_sums_ok(seen, &errors);
    for (const auto& e : errors) env_.error(e);
    if (errors.empty() || !args_.number("verbose", 0)) return;
    for (int c = 0; c < kNumClasses; ++c) {
        for (int p = 0; p < ports; ++p) {
            const size_t base = static_cast<size_t>(p) * 72 + 8 + static_cast<size_t>(c) * 8;
            std::printf("DEBUG class %d port %d: TX_CELLS %llu (delivered %llu), FLUSH_DROPS %llu (certain %llu), "
                        "CONGESTION_DROPS %llu (certain %llu)\n", c, p,
                        static_cast<unsigned long long>(seen[base + reg::kTxCells]),
                        static_cast<unsigned long long>(sb.delivered[p][c]),
                        static_cast<unsigned long long>(seen[base + reg::kFlushDrops]),
                        static_cast<unsigned long long>(sb.flushed[p][c]),
                        static_cast<unsigned long long>(seen[base + reg::kCongestionDrops]),
                        static_cast<unsigned long long>(sb.missing[p][c]));
        }
        for (const auto& item : ledger_.lost()) {
            const LossLedger::Lost& cell = item.second;
            if (cell.cls != c) continue;
            std::printf("DEBUG class %d lost: input %d seq %llu %s to 0x%llx, %d copies lost, %d down at arrival%s, "
                        "arrived %llu%s\n",
                        c, cell.src, static_cast<unsigned long long>(item.first & 0xffffffffu),
                        cell.mcast ? "multicast" : "unicast", static_cast<unsigned long long>(cell.dests), cell.copies,
                        cell.down_copies, ledger_.delivered(item.first) ? " (a copy was delivered)" : "",
                        static_cast<unsigned long long>(cell.arrival), cell.weak ? ", weak" : "");
        }
    }
    for (int p = 0; p < ports; ++p)
        for (const auto& window : ledger_.windows(p))
            std::printf("DEBUG port %d: port_up fell at %llu, rose at %llu\n", p,
                        static_cast<unsigned long long>(window.first), static_cast<unsigned long long>(window.second));
}

// Only corrected errors are injected, and no other interrupt cause may fire
void StressRun::check_interrupts_and_logs() {
    uint64_t corrected = 0;
    for (int p = 0; p < env_.ports; ++p) corrected += env_.read_counter(reg::port_counter(p, reg::kEccCorrected));
    const uint32_t status = env_.read(reg::kIrqStatus);
    const uint32_t want = corrected > 0 ? kIrqEccCorrected : 0;
    if (status != want) {
        std::ostringstream msg;
        msg << "IRQ_STATUS reads 0x" << std::hex << status << ", expected 0x" << want;
        env_.error(msg.str());
    }
    env_.require(env_.irq() == ((status & env_.config.irq_enable) != 0), "irq does not follow IRQ_STATUS and IRQ_ENABLE");
    env_.require((status & kIrqEccUncorrectable) == 0, "ECC_UNCORRECTABLE raised with single-bit errors only");

    bool any_valid = false;
    for (int n = 0; n < kLogs; ++n) {
        const uint32_t log = env_.read(log_status(n));
        const bool valid = log & 1;
        const int port = static_cast<int>((log >> 8) & 0x1F);
        any_valid = any_valid || valid;
        const bool allowed = (n == 0 && flipper_ && port < env_.ports && flipper_->data_flips[port] > 0) ||
                             (n == 2 && flipper_ && port < env_.ports && flipper_->link_flips[port] > 0);
        if (valid && !allowed) {
            std::ostringstream msg;
            msg << "error log " << n << " holds an error of port " << port << " (status 0x" << std::hex << log
                << "), and no such error was injected";
            env_.error(msg.str());
        }
        if (!valid && log != 0) {
            std::ostringstream msg;
            msg << "error log " << n << " status 0x" << std::hex << log << " has fields set without VALID";
            env_.error(msg.str());
        }
    }
    env_.require(any_valid == (corrected > 0), "an error log is valid exactly when ECC_CORRECTED counted a read");
    if (flipper_) {
        std::printf("INFO stress: %llu RAMs given a single-bit error in every word, %llu corrected reads (%llu and %llu "
                    "before the last preset_n)\n",
                    static_cast<unsigned long long>(flips_before_ + flipper_->total()),
                    static_cast<unsigned long long>(corrected_before_ + corrected),
                    static_cast<unsigned long long>(flips_before_), static_cast<unsigned long long>(corrected_before_));
        env_.require(corrected_before_ + corrected > 0,
                     "no injected error was ever read, so the test did not exercise correction");
    }
}

}  // namespace

// Multicast cells held at their input by a zero OQ_LIMIT (or, with
// +partial=1, at the head behind a full output queue after one copy has
// left) when the input is disabled, with +outputs=1 after the other outputs
// of the fanout. Each cell adds at least one and at most its lost copies to
// FLUSH_DROPS over all ports, as the stress tests' ledger assumes. The
// specification counts a copy lost to an output that goes down once at the
// input, and a discarded cell once, but does not say which applies when
// both go down together.
void test_stress_mcast_flush(Env& env, const TestArgs& args) {
    const int input = static_cast<int>(args.number("input", 2));
    const bool self = args.number("self", 1) != 0;
    const int cells = static_cast<int>(args.number("cells", 1));
    const bool partial = args.number("partial", 0) != 0;
    constexpr int kHeld = 4;
    constexpr int kFill = 6;
    SwitchConfig& config = env.config;
    config.classes[kHeld].lossless = true;
    if (partial) {
        config.classes[kHeld].tx_credits = 1;
        config.classes[kHeld].oq_limit = 4;
    }
    config.port_up_min = 80;
    for (auto& port : config.ports) port.rate_inc = reg::kRate200;
    set_links(env, 0.0, 0.0, 0);
    const std::vector<int> all = ports_except(env, 0);
    bring_up(env, all);
    if (!partial) set_oq_limit(env, kHeld, 0);

    const int other = (input + 1) % env.ports;
    uint32_t fanout = (1u << other) | (self ? 1u << input : 0u) | (1u << ((input + 3) % env.ports));
    int expected = cells;
    if (partial) {
        // Output `input` is held full by unicast cells from another input, so
        // only the copy for `other` leaves and the cell waits at the head
        const int feeder = (input + 5) % env.ports;
        set_oq_limit(env, kHeld, 256);
        env.down[input].withhold = true;
        for (int k = 0; k < kFill; ++k) env.make_cell(feeder, input, kHeld);
        env.run(300);
        fanout = (1u << other) | (1u << input);
        expected = cells + kFill - config.classes[kHeld].tx_credits;
    }
    for (int k = 0; k < cells; ++k) env.make_mcast(input, fanout, kHeld);
    env.run(300);

    // With +outputs=1 the outputs of the fanout go down by the writes just before the input's
    std::vector<int> gone;
    if (args.number("outputs", 0))
        for (int p = 0; p < env.ports; ++p)
            if (((fanout >> p) & 1) && p != input) gone.push_back(p);
    gone.push_back(input);
    for (int p : gone) {
        disable_port(env, p);
    }
    uint32_t status = 0;
    for (int p : gone) {
        status = 0;
        for (int k = 0; k < 200 && !(status & reg::kPortStatusDisabled); ++k) {
            env.run(16);
            status = env.read(reg::port_base(p) + reg::kPortStatus);
        }
        env.require(status == reg::kPortStatusDisabled, "PORT_STATUS did not read DISABLED after the disable");
    }
    env.settle_counters();
    uint64_t total = 0;
    for (int p = 0; p < env.ports; ++p) {
        const uint64_t n = env.read_counter(reg::class_counter(p, kHeld, reg::kFlushDrops));
        if (n) std::printf("INFO FLUSH_DROPS of port %d class %d: %llu\n", p, kHeld, static_cast<unsigned long long>(n));
        total += n;
    }
    std::ostringstream msg;
    // A held cell loses every copy, the partial head one copy
    const int copies = __builtin_popcount(fanout);
    const int most = expected - cells + (partial ? 1 + (cells - 1) * copies : cells * copies);
    msg << cells << " multicast cells for 0x" << std::hex << fanout << " held at input " << std::dec << input
        << " and discarded by the disable add " << total << " to FLUSH_DROPS, " << expected << " to " << most
        << " expected";
    std::printf("INFO %s\n", msg.str().c_str());
    env.require(total >= static_cast<uint64_t>(expected) && total <= static_cast<uint64_t>(most), msg.str());
    for (int p : gone) predict_discarded(env, p);
    env.down[input].withhold = false;
    set_oq_limit(env, kHeld, 256);
    env.enable_ports(gone);
    env.drain(50000);
    env.finish_scoreboard();
    env.check_credits_restored();
}

// A multicast cell for outputs `near` and `far` whose first beat reaches
// input 2 up to +span cycles (8 by default) before or after the first cycle
// in which port_up of `near` is low. Whatever the design decides for the copy
// to `near`, the cell adds exactly one to FLUSH_DROPS: a copy for a port that
// was down when the cell arrived, or a copy lost to the disable.
void test_stress_edge(Env& env, const TestArgs& args) {
    const int input = 2;
    const int near = 3;
    const int far = 5;
    constexpr int kClass = 4;
    SwitchConfig& config = env.config;
    config.classes[kClass].lossless = true;
    config.port_up_min = 80;
    set_links(env, 0.0, 0.0, 0);
    bring_up(env, ports_except(env, 0));
    env.apb.idle_chance = 0.0;

    auto flush_total = [&] {
        uint64_t total = 0;
        for (int p = 0; p < env.ports; ++p) total += env.read_counter(reg::class_counter(p, kClass, reg::kFlushDrops));
        return total;
    };
    // Cycles from the first of a PORT_CTRL write to the one in which it
    // completes, from a write that leaves the port enabled
    const uint64_t probe = env.cycle;
    env.apb.start(reg::port_base(near) + reg::kPortCtrl, true, 1);
    if (!env.run_until([&] { return !env.apb.busy(); }, 100)) throw TestFailure("PORT_CTRL write did not complete");
    const int64_t write_cycles = static_cast<int64_t>(env.cycle - 1 - probe);

    const int span = static_cast<int>(args.number("span", 8));
    for (int offset = -span; offset <= span; ++offset) {
        const uint64_t before = flush_total();

        // port_up falls three cycles after the write completes, and offset 0
        // puts the first beat of the cell in the first cycle in which it is low
        const int64_t lead = write_cycles + 3 + offset;
        const uint64_t write_at = env.cycle + static_cast<uint64_t>(std::max<int64_t>(0, -lead));
        const uint64_t send_at = static_cast<uint64_t>(static_cast<int64_t>(write_at) + lead);
        const uint64_t end = std::max(write_at, send_at) + 40;
        uint64_t completed = 0;
        uint64_t fall = 0;
        while (env.cycle < end) {
            if (env.cycle == write_at) env.apb.start(reg::port_base(near) + reg::kPortCtrl, true, 0);
            if (env.cycle == send_at) env.make_mcast(input, (1u << near) | (1u << far), kClass);
            env.step();
            if (env.cycle > write_at && !completed && !env.apb.busy()) completed = env.cycle - 1;
            if (!fall && !((env.up_mask() >> near) & 1)) fall = env.cycle - 1;
        }
        if (fall != completed + 3) {
            std::ostringstream msg;
            msg << "offset " << offset << ": port_up of " << near << " low from cycle " << fall
                << ", the disable write completed in cycle " << completed << ", three cycles earlier expected";
            env.error(msg.str());
        }
        env.config.ports[near].enable = false;
        uint32_t status = 0;
        for (int k = 0; k < 100 && status != reg::kPortStatusDisabled; ++k) {
            env.run(8);
            status = env.read(reg::port_base(near) + reg::kPortStatus);
        }
        env.require(status == reg::kPortStatusDisabled, "PORT_STATUS did not read DISABLED");
        env.run(200);
        env.settle_counters();
        const uint64_t added = flush_total() - before;
        std::printf("INFO offset %d: first beat in cycle %llu, port_up of %d low from %llu, FLUSH_DROPS grew by %llu\n",
                    offset, static_cast<unsigned long long>(send_at), near, static_cast<unsigned long long>(fall),
                    static_cast<unsigned long long>(added));
        if (added != 1) {
            std::ostringstream msg;
            msg << "offset " << offset << ": a multicast cell whose copy for output " << near
                << " met the fall of its port_up added " << added << " to FLUSH_DROPS, 1 expected";
            env.error(msg.str());
        }
        env.scoreboard.drop_pending_if([&](const Expected& cell) { return cell.dest == near; }, "flushed by a port disable");
        env.enable_ports({near});
    }
    env.drain(50000);
    env.finish_scoreboard();
    env.check_credits_restored();
}

void test_stress(Env& env, const TestArgs& args) {
    StressRun run(env, args);
    run.run();
}

}  // namespace mcq
