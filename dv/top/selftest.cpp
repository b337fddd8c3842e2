#include "selftest.h"

#include <cmath>
#include <cstdio>
#include <cstring>
#include <sstream>

#include "admission_model.h"
#include "cell.h"
#include "links.h"
#include "oq_model.h"
#include "regmap.h"
#include "rng.h"
#include "scoreboard.h"
#include "switch_model.h"
#include "traffic.h"

namespace mcq {

namespace {

struct Checker {
    std::vector<std::string> failures;
    void check(bool ok, const std::string& what) {
        if (!ok) failures.push_back(what);
    }
};

void check_crc(Checker& t) {
    const char* text = "123456789";
    const uint16_t crc = crc16(reinterpret_cast<const uint8_t*>(text), std::strlen(text));
    std::ostringstream msg;
    msg << "CRC of \"123456789\" is 0x" << std::hex << crc << ", not 0x29b1";
    t.check(crc == 0x29B1, msg.str());

    Cell cell;
    cell.src = 5;
    cell.dest = 17;
    cell.header_class = 6;
    cell.seq = 0x12345678;
    cell.tag = 0xabcdef;
    build_cell(cell);
    const HeaderView view = parse_header(cell.words);
    t.check(view.src == 5 && view.dest == 17 && view.header_class == 6 && view.seq == 0x12345678 &&
                view.tag == 0xabcdef && !view.mcast,
            "header fields do not survive a round trip");
    t.check(header_crc(cell.words) == view.crc, "built cell has a wrong CRC");
    t.check(get_field(cell.words, 4, 5) == 17 && get_field(cell.words, 1, 3) == 6, "header bit positions");

    Cell bad = cell;
    bad.fault = Fault::bad_crc;
    build_cell(bad);
    t.check(header_crc(bad.words) != parse_header(bad.words).crc, "bad_crc cell has a good CRC");
}

void check_oq(Checker& t) {
    // Three cells for one output at once, one cell time of 4 cycles
    {
        OqModel oq(2, 4.0);
        oq.arrive(1, 0, 0.0, 1);
        oq.arrive(1, 0, 0.0, 2);
        oq.arrive(1, 0, 0.0, 3);
        oq.advance(100.0);
        auto& d = oq.departures();
        t.check(d.size() == 3 && d[0].departure == 0.0 && d[1].departure == 4.0 && d[2].departure == 8.0,
                "OQ model: FIFO of three cells at 4 cycles");
    }
    // Fractional cell time and arrivals one cycle apart
    {
        OqModel oq(1, 4.352);
        oq.arrive(0, 0, 0.0, 1);
        oq.advance(0.0);
        oq.arrive(0, 0, 1.0, 2);
        oq.advance(1.0);
        oq.advance(10.0);
        auto& d = oq.departures();
        t.check(d.size() == 2 && d[0].departure == 0.0 && std::fabs(d[1].departure - 4.352) < 1e-9,
                "OQ model: second cell leaves one cell time after the first");
    }
    // Idle link: no waiting
    {
        OqModel oq(1, 4.352);
        oq.arrive(0, 0, 0.0, 1);
        oq.advance(50.0);
        oq.arrive(0, 0, 100.0, 2);
        oq.advance(200.0);
        auto& d = oq.departures();
        t.check(d.size() == 2 && d[1].departure == 100.0, "OQ model: a cell on an idle link leaves at once");
    }
    // Departures wait for the cell time even when the advance comes late
    {
        OqModel oq(1, 4.352);
        for (int i = 0; i < 4; ++i) oq.arrive(0, 0, 0.0, static_cast<uint64_t>(i));
        oq.advance(5.0);
        t.check(oq.departures().size() == 2, "OQ model: only cells whose start time has come leave");
        oq.advance(13.06);
        t.check(oq.departures().size() == 4 && std::fabs(oq.departures()[3].departure - 13.056) < 1e-9,
                "OQ model: fourth cell starts at 3 cell times");
    }
    // Paced at 200 Gb/s from a full accumulator: the saved cell lets 13 cells
    // go 4 cycles apart, and the 14th waits for a whole cell at cycle 53
    {
        OqModel oq(1, 4.352);
        oq.set_pacer(0, 15059);
        for (int i = 0; i < 20; ++i) oq.arrive(0, 0, 0.0, static_cast<uint64_t>(i));
        oq.advance(53.0);
        auto& d = oq.departures();
        bool spaced = d.size() == 14;
        for (size_t i = 0; spaced && i < 13; ++i) spaced = d[i].departure == 4.0 * i;
        t.check(spaced && d[13].departure == 53.0, "OQ model: paced output sends 13 cells 4 cycles apart, then waits");
    }
    // Paced at the reset value: one cell every 4 cycles, and none before its arrival
    {
        OqModel oq(1, 4.352);
        oq.set_pacer(0, 0x10000);
        for (int i = 0; i < 30; ++i) oq.arrive(0, 0, 0.0, static_cast<uint64_t>(i));
        oq.arrive(0, 0, 200.0, 30);
        oq.advance(300.0);
        auto& d = oq.departures();
        t.check(d.size() == 31 && d[29].departure == 116.0 && d[30].departure == 200.0,
                "OQ model: unpaced output sends a cell every 4 cycles");
    }
    // Strict class first, then DWRR 1:3 between classes 0 and 1
    {
        OqModel oq(1, 4.0);
        ClassSchedule schedule;
        schedule.strict[7] = true;
        schedule.level[7] = 1;
        schedule.quantum.fill(1);
        schedule.quantum[1] = 3;
        oq.set_schedule(schedule);
        for (int i = 0; i < 8; ++i) {
            oq.arrive(0, 0, 0.0, 100 + i);
            oq.arrive(0, 1, 0.0, 200 + i);
        }
        oq.arrive(0, 7, 0.0, 700);
        oq.arrive(0, 7, 0.0, 701);
        oq.advance(1000.0);
        std::string order;
        // Class 0 cells show as 1, class 1 as 2, class 7 as 7
        for (auto& d : oq.departures()) order += static_cast<char>('0' + d.id / 100);
        t.check(order.substr(0, 10) == "7712221222", "OQ model: strict then DWRR 1:3 order, got " + order);
    }
    // Strict levels, then class number at equal level
    {
        OqModel oq(1, 4.0);
        ClassSchedule schedule;
        schedule.strict[2] = schedule.strict[3] = schedule.strict[5] = true;
        schedule.level[2] = 3;
        schedule.level[3] = 1;
        schedule.level[5] = 1;
        oq.set_schedule(schedule);
        oq.arrive(0, 3, 0.0, 3);
        oq.arrive(0, 5, 0.0, 5);
        oq.arrive(0, 2, 0.0, 2);
        oq.advance(100.0);
        auto& d = oq.departures();
        t.check(d.size() == 3 && d[0].id == 2 && d[1].id == 5 && d[2].id == 3,
                "OQ model: strict level then higher class number");
    }

    // Bernoulli uniform arrivals: the total queue of an ideal N-port OQ switch is
    // (N-1) * load^2 / (2 * (1 - load)) cells
    {
        const int ports = 8;
        const double load = 0.8;
        const double slot = 4.352;
        const int slots = 200000;
        OqModel oq(ports, slot);
        Rng rng(std::string("oq_bernoulli_check"));
        double wait = 0.0;
        uint64_t id = 0;
        for (int k = 0; k < slots; ++k) {
            const double t = k * slot;
            for (int i = 0; i < ports; ++i)
                if (rng.chance(load)) oq.arrive(static_cast<int>(rng.below(ports)), 0, t, id++);
            oq.advance(t);
            for (auto& d : oq.departures()) wait += d.departure - d.arrival;
            oq.departures().clear();
        }
        const double queue = wait / (slots * slot);
        const double theory = (ports - 1) * load * load / (2.0 * (1.0 - load));
        std::ostringstream msg;
        msg << "OQ model: mean queue " << queue << " cells, theory " << theory;
        t.check(std::fabs(queue / theory - 1.0) < 0.05, msg.str());
        std::printf("INFO %s\n", msg.str().c_str());
    }
}

// Framing, checks and credits of the switch model on hand-made beat streams
struct ModelBench {
    SwitchConfig config{8};
    CellStore store;
    std::vector<std::string> errors;
    Scoreboard scoreboard{8, [this](const std::string& e) { errors.push_back(e); }};
    SwitchModel model{8, &config, &store, &scoreboard, [this](const std::string& e) { errors.push_back(e); }};
    uint64_t cycle = 0;
    uint32_t seq = 0;

    ModelBench() {
        config.classes[0].lossless = true;
        config.class_enable = 0xDF;  // class 5 off
    }

    Cell cell(int src, int dest, int header_class, Fault fault = Fault::none) {
        Cell c;
        c.src = src;
        c.dest = dest;
        c.header_class = header_class;
        c.vc = header_class;
        c.seq = seq++;
        c.fault = fault;
        build_cell(c);
        store[cell_key(src, c.seq)] = c;
        return c;
    }

    void beat(int port, const Cell& c, int b, bool sop, bool eop, uint64_t up = 0xFF) {
        LinkBeat beat;
        beat.valid = true;
        beat.sop = sop;
        beat.eop = eop;
        beat.vc = c.vc;
        for (int w = 0; w < kBeatWords; ++w) beat.data[w] = c.words[b * kBeatWords + w];
        model.on_rx(port, cycle++, beat, false, up);
    }

    void idle(int port, uint64_t up = 0xFF) { model.on_rx(port, cycle++, LinkBeat{}, false, up); }

    void whole(int port, const Cell& c, uint64_t up = 0xFF) {
        for (int b = 0; b < 4; ++b) beat(port, c, b, b == 0, b == 3, up);
    }
};

void check_switch_model(Checker& t) {
    ModelBench m;
    const uint64_t up_without_7 = 0x7F;

    m.whole(1, m.cell(1, 2, 0));
    m.whole(1, m.cell(1, 2, 1, Fault::bad_crc));
    m.whole(1, m.cell(1, 3, 5));                    // class 5 disabled
    m.whole(1, m.cell(1, 7, 1), up_without_7);      // destination down
    m.whole(1, m.cell(1, 3, 1), 0xFD);              // own port down
    t.check(m.model.predicted.per_port[1][reg::kCrcErrors] == 1, "model: CRC error count");
    t.check(m.model.predicted.per_port[1][reg::kClassErrors] == 1, "model: class error count");
    t.check(m.model.predicted.per_class[1][1][reg::kNodestDrops] == 1, "model: no-destination count");
    t.check(m.model.predicted.per_port[1][reg::kDisabledDrops] == 1, "model: disabled drop count");
    t.check(m.scoreboard.pending() == 1, "model: only the good cell is expected");
    t.check(m.model.owed[1][0] == 1, "model: one lossless credit owed");

    // Orphan beat, then HUNT swallows more beats until a SOP
    Cell filler = m.cell(2, 0, 1);
    m.beat(2, filler, 1, false, false);
    m.beat(2, filler, 2, false, true);
    m.whole(2, m.cell(2, 4, 1));
    t.check(m.model.predicted.per_port[2][reg::kFramingErrors] == 1, "model: one framing error for a run of orphans");

    // SOP inside a cell: the first is killed, the second goes through
    Cell cut = m.cell(3, 1, 0);
    m.beat(3, cut, 0, true, false);
    m.beat(3, cut, 1, false, false);
    m.whole(3, m.cell(3, 1, 0));
    // EOP on beat 2, then beat 3 without EOP, then a one-beat cell
    Cell early = m.cell(3, 1, 1);
    m.beat(3, early, 0, true, false);
    m.beat(3, early, 1, false, false);
    m.beat(3, early, 2, false, true);
    Cell missing = m.cell(3, 1, 1);
    for (int b = 0; b < 4; ++b) m.beat(3, missing, b, b == 0, false);
    m.beat(3, missing, 3, false, false);  // swallowed in HUNT
    Cell single = m.cell(3, 1, 0);
    m.beat(3, single, 0, true, true);
    t.check(m.model.predicted.per_port[3][reg::kFramingErrors] == 4, "model: framing errors at port 3");
    t.check(m.model.owed[3][0] == 3, "model: killed lossless cells still owe credits");
    t.check(m.scoreboard.pending() == 3, "model: cells expected after framing errors");

    // Credits: advertisement at port_up, then returns
    m.model.on_credit_pins(4, 0, true, false, 0);
    t.check(m.model.owed[4][0] == 64, "model: advertisement owed at port_up");
    m.model.on_credit_pins(4, 1, true, true, 0);
    t.check(m.model.owed[4][0] == 63, "model: credit decrements what is owed");
    m.model.on_credit_pins(4, 2, false, false, 0);
    t.check(m.model.owed[4][0] == 0, "model: port_up low clears credit state");
    t.check(m.errors.empty(), "model: no errors in the hand-made streams");
}

void check_scoreboard(Checker& t) {
    std::vector<std::string> errors;
    Scoreboard sb(4, [&](const std::string& e) { errors.push_back(e); });
    auto make = [](int src, uint32_t seq, int dest, int cls, bool lossy) {
        Cell c;
        c.src = src;
        c.dest = dest;
        c.header_class = cls;
        c.seq = seq;
        build_cell(c);
        Expected e;
        e.key = cell_key(src, seq);
        e.src = src;
        e.dest = dest;
        e.cls = cls;
        e.lossy = lossy;
        e.words = c.words;
        return e;
    };
    const Expected a = make(0, 0, 1, 4, true), b = make(0, 1, 1, 4, true), c = make(0, 2, 1, 4, true);
    sb.expect(a);
    sb.expect(b);
    sb.expect(c);
    sb.deliver({1, 4, a.words, 10});
    sb.deliver({1, 4, c.words, 20});
    t.check(errors.empty() && sb.missing[0][4] == 1, "scoreboard: skipped lossy cell counts as missing");
    sb.deliver({1, 4, b.words, 30});
    t.check(errors.size() == 1, "scoreboard: late or duplicate cell is an error");

    errors.clear();
    const Expected d = make(1, 0, 2, 0, false), e = make(1, 1, 2, 0, false);
    sb.expect(d);
    sb.expect(e);
    sb.deliver({2, 0, e.words, 40});
    t.check(errors.size() == 1, "scoreboard: overtaken lossless cell is an error");

    errors.clear();
    const Expected f = make(2, 0, 3, 1, false);
    sb.expect(f);
    CellWords corrupt = f.words;
    corrupt[40] ^= 0x100;
    sb.deliver({3, 1, corrupt, 50});
    t.check(errors.size() == 1, "scoreboard: payload corruption is an error");

    errors.clear();
    const Expected g = make(3, 0, 0, 2, false);
    sb.expect(g);
    sb.deliver({0, 3, g.words, 60});
    t.check(errors.size() == 1, "scoreboard: tx_vc different from the class is an error");

    errors.clear();
    sb.expect(make(3, 1, 0, 2, false));
    sb.finish();
    t.check(errors.size() == 1, "scoreboard: lossless cell left at the end is an error");
}

// Multicast copies in the model and the scoreboard
void check_multicast(Checker& t) {
    ModelBench m;
    auto mcast = [&](int src, uint32_t fanout, int header_class) {
        Cell c;
        c.src = src;
        c.mcast = true;
        c.fanout = fanout;
        c.header_class = header_class;
        c.vc = header_class;
        c.seq = m.seq++;
        build_cell(c);
        m.store[cell_key(src, c.seq)] = c;
        return c;
    };

    // Copies go to the fanout less ports that are down or do not exist
    const Cell wide = mcast(1, 0x100u | (1u << 2) | (1u << 5) | (1u << 7), 0);
    m.whole(1, wide, 0x7F);
    t.check(m.scoreboard.pending() == 2, "model: multicast copies only to ports that are up");
    t.check(m.model.owed[1][0] == 1, "model: one lossless credit per multicast cell, not per copy");
    m.scoreboard.deliver({2, 0, wide.words, 100});
    m.scoreboard.deliver({5, 0, wide.words, 104});
    t.check(m.scoreboard.pending() == 0 && m.scoreboard.flushed[1][0] == 1,
            "scoreboard: the copy for a port that is down is one flush drop, a port that does not exist none");
    m.whole(1, mcast(1, (1u << 7) | (1u << 12), 1), 0x7F);
    t.check(m.model.predicted.per_class[1][1][reg::kNodestDrops] == 1, "model: fanout with no port up is dropped");

    // Port 2 down in an idle cycle between beats 1 and 2 and up again by
    // the last beat: no copy for 2, which is one flush drop
    const Cell flap = mcast(3, (1u << 2) | (1u << 5), 0);
    m.beat(3, flap, 0, true, false);
    m.beat(3, flap, 1, false, false);
    m.idle(3, 0xFB);
    m.beat(3, flap, 2, false, false);
    m.beat(3, flap, 3, false, true);
    t.check(m.scoreboard.pending() == 1, "model: an output down during arrival gets no copy");
    m.scoreboard.deliver({5, 0, flap.words, 200});
    t.check(m.scoreboard.flushed[3][0] == 1, "model: the copy lost during arrival is one flush drop");

    // Both outputs down by the last beat: no copy, two flush drops once admitted
    const Cell gone = mcast(4, (1u << 2) | (1u << 5), 0);
    m.beat(4, gone, 0, true, false);
    m.beat(4, gone, 1, false, false, 0xDB);
    m.beat(4, gone, 2, false, false);
    m.beat(4, gone, 3, false, true);
    const auto tally = m.model.tally_unseen();
    t.check(m.scoreboard.pending() == 0 && tally[4][0].copies == 2 && tally[4][0].refused == 0,
            "model: a lossless cell that loses every copy during arrival adds one flush drop per copy");
    t.check(m.model.passed[4][0] == 1, "model: a cell that loses every copy during arrival still passes admission");
    t.check(m.errors.empty(), "model: no errors in the multicast streams");

    std::vector<std::string> errors;
    Scoreboard sb(4, [&](const std::string& e) { errors.push_back(e); });
    auto copy = [](const Cell& c, int dest, int cls, bool lossy) {
        Expected e;
        e.key = cell_key(c.src, c.seq);
        e.src = c.src;
        e.dest = dest;
        e.cls = cls;
        e.lossy = lossy;
        e.mcast = c.mcast;
        e.words = c.words;
        return e;
    };
    auto cell = [](int src, uint32_t seq, bool is_mcast, int dest) {
        Cell c;
        c.src = src;
        c.seq = seq;
        c.mcast = is_mcast;
        c.fanout = is_mcast ? 0x6 : 0;
        c.dest = dest;
        build_cell(c);
        return c;
    };

    // A lossy multicast cell dropped whole counts once
    const Cell dropped = cell(0, 0, true, 0);
    sb.expect(copy(dropped, 1, 4, true));
    sb.expect(copy(dropped, 2, 4, true));
    sb.finish();
    t.check(errors.empty() && sb.missing[0][4] == 1, "scoreboard: dropped multicast cell is one congestion drop");

    // A lossy multicast cell with one copy delivered and one lost is an error
    const Cell partial = cell(0, 1, true, 0), after = cell(0, 2, false, 2);
    sb.expect(copy(partial, 1, 4, true));
    sb.expect(copy(partial, 2, 4, true));
    sb.expect(copy(after, 2, 4, true));
    sb.deliver({1, 4, partial.words, 10});
    sb.deliver({2, 4, after.words, 20});
    t.check(errors.size() == 1, "scoreboard: multicast cell partly delivered is an error");

    // A unicast cell must not overtake an older multicast cell for its output
    errors.clear();
    const Cell older = cell(1, 0, true, 0), younger = cell(1, 1, false, 2);
    sb.expect(copy(older, 1, 0, false));
    sb.expect(copy(older, 2, 0, false));
    sb.expect(copy(younger, 2, 0, false));
    sb.deliver({1, 0, older.words, 30});
    sb.deliver({2, 0, younger.words, 40});
    t.check(errors.size() == 1, "scoreboard: unicast overtaking multicast is an error");
    sb.deliver({2, 0, older.words, 50});
    t.check(errors.size() == 2, "scoreboard: the overtaken copy is then unexpected");

    // And the reverse
    errors.clear();
    const Cell first = cell(2, 0, false, 1), second = cell(2, 1, true, 0);
    sb.expect(copy(first, 1, 0, false));
    sb.expect(copy(second, 1, 0, false));
    sb.expect(copy(second, 2, 0, false));
    sb.deliver({2, 0, second.words, 60});
    sb.deliver({1, 0, second.words, 70});
    t.check(errors.size() == 1, "scoreboard: multicast overtaking unicast is an error");
    t.check(sb.mcast_cells == 4, "scoreboard: multicast cells counted once each");
}

void check_traffic(Checker& t) {
    for (Pattern pattern : {Pattern::uniform, Pattern::diagonal, Pattern::hotspot}) {
        TrafficSpec spec;
        spec.load = 0.9;
        spec.pattern = pattern;
        for (int p = 0; p < 16; ++p) spec.ports.push_back(p);
        std::vector<double> slots(16, 4.352);
        std::vector<uint64_t> per_output(16, 0);
        uint64_t total = 0;
        Traffic traffic(spec, slots, 7, [&](int, int dest, bool, uint32_t, int, uint64_t) {
            ++per_output[dest];
            ++total;
        });
        const uint64_t cycles = 435200;  // 100,000 slots
        for (uint64_t c = 0; c < cycles; ++c) traffic.tick(c);
        const double expected = 0.9 * 100000;
        bool even = true;
        for (auto n : per_output) even &= std::fabs(n - expected) < 0.02 * expected;
        t.check(even, std::string("traffic: every output gets the same load, pattern ") + pattern_name(pattern));
        t.check(std::fabs(total / (16.0 * 100000) - 0.9) < 0.005, "traffic: offered load matches");
    }
}

void check_upstream(Checker& t) {
    CellStore store;
    std::vector<std::string> errors;
    Upstream up(0, &store, 1, [&](const std::string& e) { errors.push_back(e); });
    up.lossless[0] = true;
    up.reserve[0] = 2;
    Cell c;
    c.vc = 0;
    c.seq = 0;
    build_cell(c);
    store[cell_key(0, 0)] = c;
    up.enqueue(cell_key(0, 0));

    up.observe(true, false, 0);
    bool sent = false;
    for (int i = 0; i < 10; ++i) sent |= up.drive().valid;
    t.check(!sent, "upstream: no lossless cell without a credit");

    up.observe(true, true, 0);
    int beats = 0;
    for (int i = 0; i < 10; ++i) beats += up.drive().valid;
    t.check(beats == 4, "upstream: one cell after one credit");

    up.observe(true, true, 0);
    up.observe(true, true, 0);
    t.check(errors.empty(), "upstream: advertisement plus one returned credit is legal");
    up.observe(true, true, 0);
    t.check(errors.size() == 1, "upstream: credits above the reserve are an error");
    up.observe(false, false, 0);
    t.check(up.credits(0) == 0, "upstream: port_up low clears the credits");
}

}  // namespace

std::vector<std::string> run_model_selftest() {
    Checker t;
    check_crc(t);
    check_oq(t);
    check_switch_model(t);
    check_scoreboard(t);
    check_multicast(t);
    check_traffic(t);
    check_upstream(t);
    for (const auto& f : admission_selftest()) t.failures.push_back(f);
    return t.failures;
}

}  // namespace mcq

#ifdef MCQ_SELFTEST_MAIN
int main() {
    const auto failures = mcq::run_model_selftest();
    for (const auto& f : failures) std::printf("FAIL: %s\n", f.c_str());
    std::printf("%s model_selftest\n", failures.empty() ? "PASS" : "FAIL");
    return failures.empty() ? 0 : 1;
}
#endif
