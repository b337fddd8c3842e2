// Self-test of the admission audit against hand-worked cases and deliberately wrong outcomes
#include <sstream>

#include "admission_model.h"
#include "links.h"

namespace mcq {

namespace {

using Model = AdmissionModel;

AdmitCell unicast(int seq, int dest, int cls, uint64_t first, const AdmitParams& params, bool lossy = true) {
    AdmitCell c;
    c.key = cell_key(0, static_cast<uint32_t>(seq));
    c.src = 0;
    c.dest = dest;
    c.cls = cls;
    c.lossy = lossy;
    c.first = first;
    c.last = first + 3;
    c.params = params;
    return c;
}

// The destination field of a multicast header is not its queue, so we give it one that a unicast cell uses
AdmitCell multicast(int seq, uint64_t copies, int cls, uint64_t first, const AdmitParams& params) {
    AdmitCell c = unicast(seq, 1, cls, first, params);
    c.mcast = true;
    c.copy_mask = copies;
    return c;
}

AdmitParams lossy_params(int pool, int alpha_exp, int beta_exp) {
    AdmitParams p;
    p.pool = pool;
    p.alpha_exp = alpha_exp;
    p.beta_exp = beta_exp;
    return p;
}

bool flagged(const std::vector<std::string>& errors, const char* text) {
    for (const auto& e : errors)
        if (e.find(text) != std::string::npos) return true;
    return false;
}

std::string first_of(const std::vector<std::string>& errors) { return errors.empty() ? "" : ": " + errors.front(); }

struct Case {
    int cells;
    uint64_t spacing;
    int admitted;          // the first cells admitted, the rest dropped
    int skip = -1;         // one more cell dropped inside the admitted run
    bool hold = true;      // no matching takes them until cycle 60,000
    uint64_t transit = 0;  // without the hold, cells leave this long after their last beat
};

// Feeds one input's cells of class 1 to output 1 and returns the audit's errors
std::vector<std::string> run_case(const Case& c, const AdmitParams& params) {
    Model model(4);
    if (c.hold) model.hold(0, 0x2, 1, 0, 60000);
    for (int n = 0; n < c.cells; ++n)
        model.on_passed(unicast(n, 1, 1, 1000 + c.spacing * static_cast<uint64_t>(n), params));
    uint64_t out = 60100;
    for (int n = 0; n < c.admitted; ++n) {
        if (n == c.skip) continue;
        const uint64_t first = 1000 + c.spacing * static_cast<uint64_t>(n);
        model.on_departure(cell_key(0, static_cast<uint32_t>(n)), c.hold ? out : first + 3 + c.transit);
        out += 4;
    }
    return model.audit();
}

}  // namespace

std::vector<std::string> admission_selftest() {
    std::vector<std::string> failures;
    auto check = [&](bool ok, const std::string& what) {
        if (!ok) failures.push_back("admission model: " + what);
    };

    // The rule itself
    check(scale_pool(50, -1) == 25 && scale_pool(51, -1) == 25 && scale_pool(3, 2) == 12 && scale_pool(0, 3) == 0,
          "scaling by powers of two");
    check(admit_rule(16, 16, 34, -1, 1) && !admit_rule(17, 17, 33, -1, 1), "one VOQ at ALPHA_EXP -1 and P 50");
    check(!admit_rule(0, 0, 0, 7, 7), "nothing is admitted with F at zero");

    SwitchConfig config(4);
    config.class_enable = 0x03;
    config.classes[0].lossless = true;
    config.classes[0].ll_credits = 966;
    config.classes[1].alpha_exp = -1;
    const AdmitParams params = admit_params(config, 1);
    check(params.pool == 50 && params.alpha_exp == -1 && params.beta_exp == 1 && params.reserve == 0,
          "pool is IB_CELLS - IB_SPARE less reserves");
    check(admit_params(config, 0).reserve == 966, "a lossless class carries its LL_CREDITS as reserve");
    config.classes[0].ll_credits = 1017;
    check(admit_params(config, 1).pool == 0, "an overcommitted reserve leaves no pool");

    // One held VOQ at P 50 and ALPHA_EXP -1 takes exactly 17 cells
    check(admitted_while_held(30, 0, 0, 0, params) == 17, "replay of one held VOQ admits 17 of 30");
    AdmitParams by_class = params;
    by_class.alpha_exp = 0;
    by_class.beta_exp = -2;
    check(admitted_while_held(30, 0, 0, 0, by_class) == 10, "replay with BETA_EXP -2 admits 10 of 30");

    // Cells 40 cycles apart under a hold: the audit is exact
    std::vector<std::string> errors = run_case({30, 40, 17}, params);
    check(errors.empty(), "correct outcome of a held VOQ flagged" + first_of(errors));
    errors = run_case({30, 40, 16}, params);
    check(flagged(errors, "dropped below"), "a design that drops the 17th cell below its threshold is not caught");
    errors = run_case({30, 40, 18}, params);
    check(errors.size() == 1 && flagged(errors, "admitted above"),
          "a design that admits an 18th cell above its threshold is not caught");
    errors = run_case({30, 40, 17, 9}, params);
    check(!errors.empty(), "a design that drops the tenth cell of a short queue is not caught");

    // Back to back, cell n is sampled three cycles after its first beat and
    // every earlier cell joined six cycles after its own, so cell n sees n
    // cells and the audit is just as exact
    errors = run_case({30, 4, 17}, params);
    check(errors.empty(), "back-to-back cells: correct outcome flagged" + first_of(errors));
    errors = run_case({30, 4, 18}, params);
    check(errors.size() == 1 && flagged(errors, "admitted above"), "back-to-back cells: one extra admission not caught");
    errors = run_case({30, 4, 16}, params);
    check(flagged(errors, "dropped below"), "back-to-back cells: one early drop not caught");

    // Without a hold the queue drains, so a drop with a short queue is caught
    AdmitParams roomy = admit_params(SwitchConfig(4), 1);
    Case draining{40, 40, 40};
    draining.hold = false;
    draining.transit = 60;
    draining.skip = 20;
    errors = run_case(draining, roomy);
    check(errors.size() == 1, "a drop from a draining queue with an empty pool is not caught");
    draining.skip = -1;
    errors = run_case(draining, roomy);
    check(errors.empty(), "a draining queue without drops flagged" + first_of(errors));

    // Bounds of the third of three held cells
    {
        Model model(4);
        model.hold(0, 0x2, 1, 0, 60000);
        for (int n = 0; n < 3; ++n) model.on_passed(unicast(n, 1, 1, 1000 + 40 * n, params));
        for (int n = 0; n < 2; ++n) model.on_departure(cell_key(0, static_cast<uint32_t>(n)), 60100 + 4 * n);
        const Model::Bounds b = model.bounds(cell_key(0, 2));
        std::ostringstream text;
        text << "bounds of the third held cell: length " << b.length_min << ".." << b.length_max << ", class "
             << b.class_min << ".." << b.class_max << ", lossy " << b.lossy_min << ".." << b.lossy_max;
        check(b.length_min == 2 && b.length_max == 2 && b.class_min == 2 && b.class_max == 2 && b.lossy_min == 2 &&
                  b.lossy_max == 2,
              text.str());
    }

    // Free delay. With P 1 one stored cell leaves F at zero. Cell 0 leaves an
    // output at cycle 2000, so it was read out by cycle 1999 and is counted
    // through cycle 1998 + ADMIT_FREE_DELAY at most. A drop sampled in that
    // cycle is allowed, one sampled a cycle later is not.
    {
        const AdmitParams tiny = lossy_params(1, 0, 1);
        const uint64_t departure = 2000;
        const uint64_t last_counted = departure - 2 + Model::kFreeDelay;
        for (uint64_t sample : {last_counted, last_counted + 1}) {
            Model model(4);
            model.on_passed(unicast(0, 1, 1, 1000, tiny));
            model.on_departure(cell_key(0, 0), departure);
            model.on_passed(unicast(1, 3, 1, 1500, tiny));  // refused while cell 0 is stored
            model.on_passed(unicast(2, 2, 1, sample - Model::kSampleDelay, tiny));
            const Model::Bounds b = model.bounds(cell_key(0, 2));
            errors = model.audit();
            std::ostringstream text;
            text << "free delay: a drop sampled in cycle " << sample << " after a departure at " << departure
                 << " with ADMIT_FREE_DELAY " << Model::kFreeDelay;
            if (sample == last_counted)
                check(errors.empty() && b.lossy_max == 1 && b.lossy_min == 0, text.str() + " is flagged" + first_of(errors));
            else
                check(flagged(errors, "dropped below") && b.lossy_max == 0, text.str() + " is not caught");
        }
    }

    // Queue exit. At ALPHA_EXP -9 and P 1016 one cell in the queue refuses the
    // next (1015 >> 9 is 1). A cell taken by a matching leaves its queue
    // before its first beat leaves an output, so it may be in the queue in
    // the cycle before its departure but not in that cycle.
    {
        const AdmitParams narrow = lossy_params(1016, -9, 1);
        const uint64_t departure = 2000;
        for (uint64_t sample : {departure - 1, departure}) {
            Model model(4);
            model.on_passed(unicast(0, 1, 1, 1000, narrow));
            model.on_departure(cell_key(0, 0), departure);
            model.on_passed(unicast(1, 2, 1, 1500, narrow));
            model.on_departure(cell_key(0, 1), 1600);
            model.on_passed(unicast(2, 1, 1, sample - Model::kSampleDelay, narrow));
            errors = model.audit();
            std::ostringstream text;
            text << "queue exit: a drop sampled in cycle " << sample << " after a departure at " << departure;
            if (sample < departure)
                check(errors.empty(), text.str() + " is flagged" + first_of(errors));
            else
                check(flagged(errors, "dropped below"), text.str() + " is not caught");
        }
    }

    // Hold end. A cell held until cycle 1999 is surely in its queue through
    // that cycle, and may be taken from cycle 2000 on, so an admission into
    // the same queue at ALPHA_EXP -9 is wrong when sampled in 1999 and allowed
    // when sampled in 2000.
    {
        const AdmitParams narrow = lossy_params(1016, -9, 1);
        for (uint64_t sample : {1999ull, 2000ull}) {
            Model model(4);
            model.hold(0, 0x2, 1, 0, 1999);
            model.on_passed(unicast(0, 1, 1, 1000, narrow));
            model.on_departure(cell_key(0, 0), 2100);
            model.on_passed(unicast(1, 2, 1, 1500, narrow));
            model.on_departure(cell_key(0, 1), 2104);
            model.on_passed(unicast(2, 1, 1, sample - Model::kSampleDelay, narrow));
            model.on_departure(cell_key(0, 2), 2108);
            errors = model.audit();
            std::ostringstream text;
            text << "hold end: an admission sampled in cycle " << sample << " behind a cell held until 1999";
            if (sample == 1999)
                check(errors.size() == 1 && flagged(errors, "admitted above"), text.str() + " is not caught");
            else
                check(errors.empty(), text.str() + " is flagged" + first_of(errors));
        }
    }

    // Join. A cell ended by a framing error on its second beat (cycle 1001)
    // can be counted from cycle 1006 until ADMIT_FREE_DELAY cycles after
    // 1006. With P 1 a drop sampled before 1006 or from 1006 + ADMIT_FREE_DELAY
    // on is caught, and one in between is allowed.
    {
        const AdmitParams tiny = lossy_params(1, 0, 1);
        const uint64_t join = 1000 + Model::kJoinDelay;
        const uint64_t leave = join + Model::kFreeDelay;
        for (uint64_t sample : {join - 1, join, leave - 1, leave}) {
            Model model(4);
            AdmitCell killed = unicast(0, 1, 1, 1000, tiny);
            killed.last = 1001;
            model.on_killed(killed);
            model.on_passed(unicast(1, 2, 1, sample - Model::kSampleDelay, tiny));
            errors = model.audit();
            std::ostringstream text;
            text << "join: a drop sampled in cycle " << sample << " beside a cell killed on its second beat";
            if (sample >= join && sample < leave)
                check(errors.empty(), text.str() + " is flagged" + first_of(errors));
            else
                check(flagged(errors, "dropped below"), text.str() + " is not caught");
        }
    }

    // Multicast. A multicast cell for outputs 1 and 2 with output 2 held stays
    // in the multicast queue of class 1 and counts once in its class and the
    // pool. At P 50 and ALPHA_EXP -5 one cell in a queue refuses the next
    // (49 >> 5 is 1), so a second multicast cell must be refused and a
    // unicast cell to output 1 admitted.
    {
        const AdmitParams mc = lossy_params(50, -5, 1);
        Model model(4);
        model.hold(0, 0x4, 1, 0, 60000);
        model.on_passed(multicast(0, 0x6, 1, 1000, mc));
        model.on_passed(multicast(1, 0x6, 1, 1040, mc));
        model.on_passed(unicast(2, 1, 1, 1080, mc));
        model.on_departure(cell_key(0, 0), 1500);  // copy for output 1
        model.on_departure(cell_key(0, 0), 60100);
        model.on_departure(cell_key(0, 2), 1600);
        const Model::Bounds second = model.bounds(cell_key(0, 1));
        const Model::Bounds third = model.bounds(cell_key(0, 2));
        std::ostringstream text;
        text << "multicast bounds: second cell length " << second.length_min << ".." << second.length_max
             << " class " << second.class_min << ".." << second.class_max << ", unicast cell length "
             << third.length_min << ".." << third.length_max << " class " << third.class_min << ".."
             << third.class_max;
        check(second.length_min == 1 && second.length_max == 1 && second.class_min == 1 && second.class_max == 1 &&
                  second.lossy_min == 1 && third.length_min == 0 && third.length_max == 0 && third.class_min == 1 &&
                  third.class_max == 1,
              text.str());
        errors = model.audit();
        check(errors.empty(), "multicast: the refused second cell flagged" + first_of(errors));

        Model wrong(4);
        wrong.hold(0, 0x4, 1, 0, 60000);
        wrong.on_passed(multicast(0, 0x6, 1, 1000, mc));
        wrong.on_passed(multicast(1, 0x6, 1, 1040, mc));
        wrong.on_departure(cell_key(0, 0), 60100);
        wrong.on_departure(cell_key(0, 0), 60104);
        wrong.on_departure(cell_key(0, 1), 60108);
        wrong.on_departure(cell_key(0, 1), 60112);
        errors = wrong.audit();
        check(errors.size() == 1 && flagged(errors, "admitted above") && flagged(errors, "multicast queue"),
              "multicast: a second cell admitted above the threshold is not caught");
    }

    // A multicast cell leaves its queue only with its last copy
    {
        const AdmitParams narrow = lossy_params(1016, -9, 1);
        Model model(4);
        model.on_passed(multicast(0, 0x6, 1, 1000, narrow));
        model.on_departure(cell_key(0, 0), 1100);
        model.on_departure(cell_key(0, 0), 1200);
        model.on_passed(multicast(1, 0x6, 1, 1150, narrow));
        errors = model.audit();
        check(errors.empty(), "multicast: a drop while the last copy of the cell ahead waits flagged" + first_of(errors));
        const Model::Bounds b = model.bounds(cell_key(0, 1));
        check(b.length_max == 1 && b.length_min == 0, "multicast: queue bound before the last copy");
    }

    // Lossless reserve of 2 in class 0, held: the third cell must be refused
    {
        AdmitParams reserve;
        reserve.reserve = 2;
        auto lossless = [&](int seq) { return unicast(seq, 1, 0, 1000 + 40 * static_cast<uint64_t>(seq), reserve, false); };
        Model right(4);
        right.hold(-1, ~0ull, 0, 0, 60000);
        right.on_passed(lossless(0));
        right.on_passed(lossless(1));
        right.on_overrun(lossless(2));
        right.on_departure(cell_key(0, 0), 60100);
        right.on_departure(cell_key(0, 1), 60104);
        // Lossless cells take nothing from the pool, so a lossy cell still finds F at 1
        right.on_passed(unicast(3, 2, 1, 1200, lossy_params(1, 0, 1)));
        right.on_departure(cell_key(0, 3), 1300);
        errors = right.audit();
        check(errors.empty() && right.audited_lossless() == 3 && right.audited_admits() == 1,
              "lossless: an overrun of a full reserve, or a lossy cell beside it, flagged" + first_of(errors));

        Model wrong(4);
        wrong.hold(-1, ~0ull, 0, 0, 60000);
        for (int n = 0; n < 3; ++n) wrong.on_passed(lossless(n));
        for (int n = 0; n < 3; ++n) wrong.on_departure(cell_key(0, static_cast<uint32_t>(n)), 60100 + 4 * n);
        errors = wrong.audit();
        check(errors.size() == 1 && flagged(errors, "above its reserve"),
              "lossless: a third cell admitted on a reserve of 2 is not caught");

        Model early(4);
        early.hold(-1, ~0ull, 0, 0, 60000);
        early.on_passed(lossless(0));
        early.on_overrun(lossless(1));
        early.on_departure(cell_key(0, 0), 60100);
        errors = early.audit();
        check(errors.size() == 1 && flagged(errors, "reserve has room"),
              "lossless: an overrun expected with room in the reserve is not caught");
    }

    // Verdicts of killed cells. At P 3 three held cells leave F at zero, so a
    // cell ended on its second beat is refused however soon it ends. Without
    // the hold the three may have been taken before its sample cycle, though
    // they leave the outputs after it, and the verdict is open. On an empty
    // pool a killed cell is admitted.
    {
        const AdmitParams small = lossy_params(3, 7, 7);
        for (bool held : {true, false}) {
            Model model(4);
            if (held) model.hold(0, 0x2, 1, 0, 60000);
            for (int n = 0; n < 3; ++n) {
                model.on_passed(unicast(n, 1, 1, 1000 + 40 * static_cast<uint64_t>(n), small));
                model.on_departure(cell_key(0, static_cast<uint32_t>(n)), held ? 60100 + 4 * n : 1400 + 4 * n);
            }
            AdmitCell killed = unicast(3, 1, 1, 1300, small);
            killed.last = 1301;
            model.on_killed(killed);
            const auto fates = model.fates({killed.key});
            const Fate want = held ? Fate::refused : Fate::either;
            check(fates.count(killed.key) && fates.at(killed.key) == want,
                  held ? "a killed cell on a full pool is not refused" : "a killed cell beside cells that may have left is not open");
        }
        Model empty(4);
        AdmitCell killed = unicast(0, 1, 1, 1000, small);
        killed.last = 1001;
        empty.on_killed(killed);
        const auto fates = empty.fates({killed.key});
        check(fates.count(killed.key) && fates.at(killed.key) == Fate::admitted,
              "a killed cell on an empty pool is not admitted");
    }

    // Each cell is audited once
    {
        Model model(4);
        model.hold(0, 0x2, 1, 0, 60000);
        model.on_passed(unicast(0, 1, 1, 1000, lossy_params(0, 0, 1)));
        errors = model.audit();
        const uint64_t drops = model.audited_drops();
        errors = model.audit();
        check(drops == 1 && model.audited_drops() == 1 && errors.empty(), "a second audit checks a cell again");
    }
    return failures;
}

}  // namespace mcq
