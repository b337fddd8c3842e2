#include "env.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace mcq {

namespace {

// Packed per-port vectors come as plain integers or as VlWide, by width
template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint32_t>::type get_bits(const T& sig, int lsb, int width) {
    return static_cast<uint32_t>((static_cast<uint64_t>(sig) >> lsb) & ((1ull << width) - 1));
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type set_bits(T& sig, int lsb, int width, uint32_t value) {
    const uint64_t mask = ((1ull << width) - 1) << lsb;
    const uint64_t merged = (static_cast<uint64_t>(sig) & ~mask) | ((static_cast<uint64_t>(value) << lsb) & mask);
    sig = static_cast<T>(merged);
}

template <std::size_t N>
uint32_t get_bits(const VlWide<N>& sig, int lsb, int width) {
    uint32_t value = 0;
    for (int i = 0; i < width; ++i) value |= ((sig[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1u) << i;
    return value;
}

template <std::size_t N>
void set_bits(VlWide<N>& sig, int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; ++i) {
        const uint32_t mask = 1u << ((lsb + i) % 32);
        if ((value >> i) & 1)
            sig[(lsb + i) / 32] |= mask;
        else
            sig[(lsb + i) / 32] &= ~mask;
    }
}

}  // namespace

Env::Env(const std::string& seed_name, int argc, char** argv)
    : rng(seed_name),
      scoreboard(kPorts, [this](const std::string& e) { error(e); }),
      model(kPorts, &config, &store, &scoreboard, [this](const std::string& e) { error(e); }),
      apb(hash_name(seed_name + "/apb")),
      context_(new VerilatedContext),
      rx_now_(kPorts),
      seq_(kPorts, 0) {
    last_rx_beat.assign(kPorts, 0);
    last_tx_sop.assign(kPorts, 0);
    last_tx_credit.assign(kPorts, 0);
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(hash_name(seed_name) & 0x7fffffff));
    top_.reset(new Vmcq_top(context_.get(), "top"));

    for (int p = 0; p < kPorts; ++p) {
        up.emplace_back(p, &store, hash_name(seed_name + "/up" + std::to_string(p)), [this](const std::string& e) { error(e); });
        down.emplace_back(p, hash_name(seed_name + "/down" + std::to_string(p)), [this](const std::string& e) { error(e); });
        down.back().on_cell = [this](const ReceivedCell& cell) {
            scoreboard.deliver(cell);
            const HeaderView header = parse_header(cell.words);
            admission.on_departure(cell_key(header.src, header.seq), cell.first_cycle);
        };
    }
    model.admission = &admission;
}

Env::~Env() {
    top_->final();
#if VM_COVERAGE
    context_->coveragep()->write("coverage.dat");
#endif
}

void Env::error(const std::string& text) {
    if (errors.size() < 50) std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text.c_str());
    errors.push_back(text);
    if (errors.size() >= 200) throw TestFailure(errors.front());
}

void Env::fail_if_errors() {
    if (!errors.empty()) throw TestFailure(errors.front());
}

void Env::drive_inputs() {
    Vmcq_top& t = *top_;
    for (int p = 0; p < kPorts; ++p) {
        const LinkBeat beat = up[p].drive();
        rx_now_[p] = beat;
        set_bits(t.rx_valid, p, 1, beat.valid);
        set_bits(t.rx_sop, p, 1, beat.valid && beat.sop);
        set_bits(t.rx_eop, p, 1, beat.valid && beat.eop);
        set_bits(t.rx_vc, 3 * p, 3, static_cast<uint32_t>(beat.vc));
        for (int w = 0; w < kBeatWords; ++w) t.rx_data[kBeatWords * p + w] = beat.data[w];

        bool credit_valid = false;
        int credit_vc = 0;
        down[p].drive(credit_valid, credit_vc);
        if (beat.valid) last_rx_beat[p] = last_counted_ = cycle;
        if (credit_valid) last_tx_credit[p] = last_counted_ = cycle;
        set_bits(t.tx_credit_valid, p, 1, credit_valid);
        set_bits(t.tx_credit_vc, 3 * p, 3, static_cast<uint32_t>(credit_vc));
    }

    const ApbPins pins = apb.drive();
    t.paddr = static_cast<uint16_t>(pins.paddr);
    t.psel = pins.psel;
    t.penable = pins.penable;
    t.pwrite = pins.pwrite;
    t.pwdata = pins.pwdata;
    t.pstrb = static_cast<uint8_t>(pins.pstrb);
    t.pprot = static_cast<uint8_t>(pins.pprot);

    t.rst_n = rst_n;
    t.preset_n = preset_n;
}

void Env::sample_outputs() {
    Vmcq_top& t = *top_;

    // Resets as the units see them, kResetLatency cycles after the pins
    const bool core_reset = rst_history_.back();
    const bool preset_active = preset_history_.back();
    if (core_reset_ && !core_reset) reset_end_ = cycle;
    if (!core_reset_ && core_reset) admission.on_core_reset(cycle);
    core_reset_ = core_reset;
    if (!preset_active_ && preset_active) admission.on_core_reset(cycle);
    preset_active_ = preset_active;
    for (int k = kResetLatency - 1; k > 0; --k) {
        rst_history_[k] = rst_history_[k - 1];
        preset_history_[k] = preset_history_[k - 1];
    }
    rst_history_[0] = !rst_n;
    preset_history_[0] = !preset_n;

    up_mask_ = 0;
    for (int p = 0; p < kPorts; ++p)
        if (get_bits(t.port_up, p, 1)) up_mask_ |= 1ull << p;

    // Outputs start from random values and mean nothing until the first core reset has acted
    if (!reset_seen_) {
        reset_seen_ = core_reset_;
        return;
    }

    for (int p = 0; p < kPorts; ++p) {
        const bool port_up = (up_mask_ >> p) & 1;
        const bool credit_valid = get_bits(t.rx_credit_valid, p, 1);
        const int credit_vc = static_cast<int>(get_bits(t.rx_credit_vc, 3 * p, 3));
        model.on_credit_pins(p, cycle, port_up, credit_valid, credit_vc);
        up[p].observe(port_up, credit_valid, credit_vc);
        model.on_rx(p, cycle, rx_now_[p], core_reset_, up_mask_);

        const bool valid = get_bits(t.tx_valid, p, 1);
        if (valid || credit_valid) last_activity_ = cycle;
        if (valid && get_bits(t.tx_sop, p, 1)) last_tx_sop[p] = last_counted_ = cycle;
        down[p].core_reset = core_reset_;
        down[p].observe(cycle, port_up, valid, get_bits(t.tx_sop, p, 1), get_bits(t.tx_eop, p, 1),
                        static_cast<int>(get_bits(t.tx_vc, 3 * p, 3)), &t.tx_data[kBeatWords * p]);
    }

    if (preset_active_ && t.pready && t.psel && t.penable) error("APB transfer completed during preset_n");
    apb.observe(t.pready, t.prdata, t.pslverr);
    if (digest_pins) fold_pins();
}

// Fields count only where they have a meaning: a credit's class with its valid, a beat
// with tx_valid, and prdata and pslverr in the cycle that completes a transfer
void Env::fold_pins() {
    Vmcq_top& t = *top_;
    auto fold = [this](uint64_t value) {
        for (int k = 0; k < 8; ++k) {
            pin_digest_ ^= (value >> (8 * k)) & 0xFF;
            pin_digest_ *= 0x100000001b3ull;
        }
    };
    const bool completes = t.psel && t.penable && t.pready;
    fold(up_mask_);
    fold((t.pready ? 1u : 0u) | (t.irq ? 2u : 0u) | (completes && t.pslverr ? 4u : 0u));
    fold(completes ? t.prdata : 0);
    for (int p = 0; p < kPorts; ++p) {
        const uint32_t credit = get_bits(t.rx_credit_valid, p, 1);
        const uint32_t valid = get_bits(t.tx_valid, p, 1);
        fold(credit ? 1u | get_bits(t.rx_credit_vc, 3 * p, 3) << 1 : 0u);
        if (!valid) {
            fold(0);
            continue;
        }
        fold(1u | get_bits(t.tx_sop, p, 1) << 1 | get_bits(t.tx_eop, p, 1) << 2 | get_bits(t.tx_vc, 3 * p, 3) << 3);
        for (int w = 0; w < kBeatWords; ++w) fold(t.tx_data[kBeatWords * p + w]);
    }
    ++digest_cycles_;
}

void Env::step() {
    if (traffic) traffic->tick(cycle);
    drive_inputs();
    top_->clk = 0;
    top_->eval();
    sample_outputs();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle;
    for (auto& hook : on_cycle) hook();

    if (context_->gotError()) throw TestFailure("design assertion failed (message above)");
    if (cycle > watchdog) {
        std::ostringstream msg;
        msg << "watchdog expired at cycle " << cycle;
        throw TestFailure(msg.str());
    }
}

void Env::run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t i = 0; i < limit; ++i) {
        if (done()) return true;
        step();
    }
    return done();
}

uint32_t Env::read(uint32_t addr, bool* slverr) {
    apb.start(addr, false, 0);
    if (!run_until([this] { return !apb.busy(); }, 5000)) {
        std::ostringstream msg;
        msg << "APB read of 0x" << std::hex << addr << " never completed";
        throw TestFailure(msg.str());
    }
    if (slverr)
        *slverr = apb.error();
    else if (apb.error()) {
        std::ostringstream msg;
        msg << "APB read of 0x" << std::hex << addr << " returned pslverr";
        error(msg.str());
    }
    return apb.rdata();
}

void Env::write(uint32_t addr, uint32_t data, uint32_t strb, bool* slverr) {
    apb.start(addr, true, data, strb);
    if (!run_until([this] { return !apb.busy(); }, 5000)) {
        std::ostringstream msg;
        msg << "APB write of 0x" << std::hex << addr << " never completed";
        throw TestFailure(msg.str());
    }
    if (slverr)
        *slverr = apb.error();
    else if (apb.error()) {
        std::ostringstream msg;
        msg << "APB write of 0x" << std::hex << addr << " returned pslverr";
        error(msg.str());
    }
}

uint64_t Env::read_counter(uint32_t addr) {
    const uint64_t low = read(addr);
    const uint64_t high = read(addr + 4);
    if (high >> 16) {
        std::ostringstream msg;
        msg << "counter 0x" << std::hex << addr << " high word has bits above 15: 0x" << high;
        error(msg.str());
    }
    return low | ((high & 0xFFFF) << 32);
}

void Env::power_on() {
    // The 64 cycles of preset_n required after power-up, plus the 3-cycle reset latency
    constexpr int kPowerOnResetCycles = 64 + 3;
    rst_n = false;
    preset_n = false;
    run(kPowerOnResetCycles);
    rst_n = true;
    preset_n = true;
    run(4);
}

void Env::apply_config() {
    write(reg::kClassEnable, config.class_enable);
    write(reg::kSchedCtrl, (config.starter_qps ? 1u : 0u) | (static_cast<uint32_t>(config.iter_budget) << 4) |
                               (static_cast<uint32_t>(config.mcast_weight) << 8));
    write(reg::kPortUpMin, static_cast<uint32_t>(config.port_up_min));
    write(reg::kIrqEnable, config.irq_enable);
    for (int c = 0; c < kNumClasses; ++c) {
        const ClassConfig& cc = config.classes[c];
        const uint32_t base = reg::class_base(c);
        write(base + reg::kClassCtrl,
              (cc.lossless ? 1u : 0u) | (cc.strict ? 2u : 0u) | (static_cast<uint32_t>(cc.level & 7) << 4));
        write(base + reg::kQuantum, cc.quantum);
        write(base + reg::kAdmit,
              (static_cast<uint32_t>(cc.alpha_exp) & 0xF) | ((static_cast<uint32_t>(cc.beta_exp) & 0xF) << 4));
        write(base + reg::kLlCredits, static_cast<uint32_t>(cc.ll_credits));
        write(base + reg::kOqLimit, static_cast<uint32_t>(cc.oq_limit));
        write(base + reg::kTxCredits, static_cast<uint32_t>(cc.tx_credits));
    }
    for (int p = 0; p < kPorts; ++p) {
        const uint32_t base = reg::port_base(p);
        write(base + reg::kRateInc, config.ports[p].rate_inc);
        write(base + reg::kClassMap, config.class_map_word(p));
        write(base + reg::kPortCtrl, config.ports[p].enable ? 1u : 0u);
    }

    for (int p = 0; p < kPorts; ++p) {
        for (int c = 0; c < kNumClasses; ++c) {
            up[p].lossless[c] = config.lossless(c);
            up[p].reserve[c] = config.lossless(c) ? config.classes[c].ll_credits : 0;
            down[p].tx_credits[c] = config.classes[c].tx_credits;
        }
    }
    run(8);
}

void Env::enable_ports(const std::vector<int>& list) {
    uint64_t want = 0;
    for (int p : list) {
        config.ports[p].enable = true;
        write(reg::port_base(p) + reg::kPortCtrl, 1);
        want |= 1ull << p;
    }
    // A port enabled during its disable sequence comes up only after step 4
    // (doc/interface.rst, Port disable). Step 3 takes one cycle per cell
    // queued at the disabled input, about two per cell drained at the others
    // in parallel, and one per cell of the fullest output-queue class, so the
    // limit allows for a full input buffer drained at both rates.
    const uint64_t flush_allowance = 3 * static_cast<uint64_t>(reg::kIbCells);
    const uint64_t limit = static_cast<uint64_t>(config.port_up_min) + 200 + flush_allowance;
    if (!run_until([&] { return (up_mask_ & want) == want; }, limit))
        throw TestFailure("port_up did not rise after enable");

    // Wait for the lossless credit advertisement to reach every sender
    int advertised = 0;
    for (int c = 0; c < kNumClasses; ++c)
        if (config.lossless(c)) advertised += config.classes[c].ll_credits;
    run(static_cast<uint64_t>(advertised) + 64);
}

uint64_t Env::make_cell(int src, int dest, int header_class, Fault fault, int vc) {
    Cell cell;
    cell.src = src;
    cell.dest = dest;
    cell.header_class = header_class;
    cell.vc = vc >= 0 ? vc : config.ports[src].class_map[header_class];
    cell.seq = next_seq(src);
    cell.tag = static_cast<uint32_t>(rng.next() & 0xffffff);
    cell.fault = fault;
    cell.cut_beat = rng.range(fault == Fault::eop_early ? 1 : 0, 2);
    cell.gen_cycle = cycle;
    build_cell(cell);
    if (on_make) on_make(cell);
    const uint64_t key = cell_key(src, cell.seq);
    store.emplace(key, cell);
    up[src].enqueue(key);
    return key;
}

uint64_t Env::make_mcast(int src, uint32_t fanout, int header_class) {
    Cell cell;
    cell.src = src;
    cell.mcast = true;
    cell.fanout = fanout;
    cell.header_class = header_class;
    cell.vc = config.ports[src].class_map[header_class];
    cell.seq = next_seq(src);
    cell.tag = static_cast<uint32_t>(rng.next() & 0xffffff);
    cell.gen_cycle = cycle;
    build_cell(cell);
    if (on_make) on_make(cell);
    const uint64_t key = cell_key(src, cell.seq);
    store.emplace(key, cell);
    up[src].enqueue(key);
    return key;
}

void Env::start_traffic(const TrafficSpec& spec) {
    std::vector<double> slots;
    for (int p : spec.ports) slots.push_back(slot(p));
    traffic.reset(new Traffic(spec, slots, rng.next(),
                              [this](int src, int dest, bool mcast, uint32_t fanout, int header_class, uint64_t) {
                                  if (mcast)
                                      make_mcast(src, fanout, header_class);
                                  else
                                      make_cell(src, dest, header_class);
                              }));
}

bool Env::senders_idle() const {
    for (const auto& u : up)
        if (!u.idle()) return false;
    return true;
}

void Env::drain(uint64_t limit, uint64_t quiet) {
    traffic.reset();
    const uint64_t start = cycle;
    const uint64_t end = cycle + limit;
    for (;;) {
        bool credits_home = true;
        for (int p = 0; p < kPorts; ++p)
            for (int c = 0; c < kNumClasses; ++c) credits_home &= model.owed[p][c] == 0 || !((up_mask_ >> p) & 1);
        bool downstream_quiet = true;
        for (const auto& d : down) downstream_quiet &= d.quiet() || d.withhold;
        const bool idle = senders_idle() && downstream_quiet;
        if (idle && scoreboard.pending() == 0 && credits_home) return;
        if (idle && cycle - std::max(last_activity_, start) > quiet) return;
        if (cycle >= end) {
            size_t backlog = 0;
            for (const auto& u : up) backlog += u.backlog();
            std::ostringstream msg;
            msg << "drain did not finish in " << limit << " cycles (" << scoreboard.pending()
                << " cells pending in the switch, " << backlog << " waiting at the senders, credits "
                << (credits_home ? "home" : "still owed") << ")" << scoreboard.pending_summary();
            throw TestFailure(msg.str());
        }
        step();
    }
}

void Env::wait_counter_bound() {
    while (cycle < counter_bound()) step();
}

void Env::settle_counters() {
    // Memory-error counts and the flush drops of multicast copies behind a
    // head have no bound, so their readers allow many flush turns
    run(4 * 64 * static_cast<uint64_t>(kPorts) + 1000);
}

std::vector<Env::CounterCheck> Env::expected_counters(bool exact_tx) {
    std::vector<CounterCheck> list;
    const auto unseen = model.tally_unseen();
    for (int p = 0; p < kPorts; ++p) {
        for (int k = 0; k < 8; ++k) {
            std::ostringstream name;
            name << "port " << p << " counter " << k;
            list.push_back({reg::port_counter(p, k), model.predicted.per_port[p][k], 0, name.str()});
        }
        for (int c = 0; c < kNumClasses; ++c) {
            for (int k = 0; k < 8; ++k) {
                const SwitchModel::UnseenTally& u = unseen[p][c];
                uint64_t want = model.predicted.per_class[p][c][k];
                uint64_t slack = 0;
                if (k == reg::kRxCells) {
                    slack = model.reset_edge[p][c] + u.rx_maybe;
                    want = model.passed[p][c] - scoreboard.missing[p][c] - u.rx_refused - slack;
                }
                if (k == reg::kTxCells) {
                    want = scoreboard.delivered[p][c];
                    if (!exact_tx) slack = down[p].cut_cells();
                }
                if (k == reg::kCongestionDrops) {
                    want = scoreboard.missing[p][c] + u.refused;
                    slack = u.maybe_refused;
                }
                if (k == reg::kFlushDrops) {
                    want += scoreboard.flushed[p][c] + u.copies;
                    slack = model.flush_slack[p][c] + u.maybe_copies;
                }
                std::ostringstream name;
                name << "port " << p << " class " << c << " counter " << k;
                list.push_back({reg::class_counter(p, c, k), want, slack, name.str()});
            }
        }
    }
    return list;
}

void Env::check_counters(bool exact_tx) {
    // Every event seen at the pins is due in a read that starts at the bound
    wait_counter_bound();
    for (const auto& check : expected_counters(exact_tx)) {
        const uint64_t seen = read_counter(check.addr);
        if (seen >= check.want && seen <= check.want + check.slack) continue;
        std::ostringstream msg;
        msg << check.name << ": expected " << check.want;
        if (check.slack) msg << " to " << check.want + check.slack;
        msg << ", read " << seen;
        error(msg.str());
    }
}

void Env::finish_scoreboard() {
    scoreboard.finish();
    for (const auto& e : admission.audit()) error(e);
    std::printf("INFO admission audit: %llu lossy drops and %llu admitted lossy cells checked against the threshold rule\n",
                static_cast<unsigned long long>(admission.audited_drops()),
                static_cast<unsigned long long>(admission.audited_admits()));
}

void Env::check_credits_restored() {
    for (int p = 0; p < kPorts; ++p) {
        if (!((up_mask_ >> p) & 1)) continue;
        for (int c = 0; c < kNumClasses; ++c) {
            if (!config.lossless(c)) continue;
            if (up[p].credits(c) != config.classes[c].ll_credits || model.owed[p][c] != 0) {
                std::ostringstream msg;
                msg << "port " << p << " class " << c << ": sender holds " << up[p].credits(c) << " credits, "
                    << config.classes[c].ll_credits << " expected (" << model.owed[p][c] << " still owed)";
                error(msg.str());
            }
        }
    }
}

}  // namespace mcq
