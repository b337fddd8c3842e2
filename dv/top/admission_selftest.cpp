// Self-test of the admission audit against hand-worked cases and deliberately wrong outcomes
#include <sstream>

#include "admission_model.h"
#include "links.h"

namespace mcq {

namespace {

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
    AdmissionModel model(4);
    if (c.hold) model.hold(0, 0x2, 1, 0, 60000);
    for (int n = 0; n < c.cells; ++n) {
        const uint64_t first = 1000 + c.spacing * static_cast<uint64_t>(n);
        model.on_passed(cell_key(0, static_cast<uint32_t>(n)), 0, 1, false, 1, 1, true, first, first + 3, params);
    }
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
    check(params.pool == 50 && params.alpha_exp == -1 && params.beta_exp == 1, "pool is IB_CELLS - IB_SPARE less reserves");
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
    check(errors.empty(), "correct outcome of a held VOQ flagged: " + (errors.empty() ? "" : errors.front()));
    errors = run_case({30, 40, 16}, params);
    check(!errors.empty() && errors.front().find("dropped below") != std::string::npos,
          "a design that drops the 17th cell below its threshold is not caught");
    errors = run_case({30, 40, 18}, params);
    check(errors.size() == 1 && errors.front().find("admitted above") != std::string::npos,
          "a design that admits an 18th cell above its threshold is not caught");
    errors = run_case({30, 40, 17, 9}, params);
    check(!errors.empty(), "a design that drops the tenth cell of a short queue is not caught");

    // Back to back the window hides whether the last cells were counted yet, so
    // one more admitted cell is accepted, but many more are not, and an early drop never is
    errors = run_case({30, 4, 18}, params);
    check(errors.empty(), "back-to-back cells: one extra admission inside the window flagged");
    errors = run_case({30, 4, 25}, params);
    check(!errors.empty(), "back-to-back cells: eight extra admissions not caught");
    errors = run_case({30, 4, 16}, params);
    check(!errors.empty(), "back-to-back cells: a drop below the threshold not caught");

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
    check(errors.empty(), "a draining queue without drops flagged");

    AdmissionModel bounds_model(4);
    bounds_model.hold(0, 0x2, 1, 0, 60000);
    for (int n = 0; n < 3; ++n)
        bounds_model.on_passed(cell_key(0, static_cast<uint32_t>(n)), 0, 1, false, 1, 1, true, 1000 + 40 * n,
                               1003 + 40 * n, params);
    for (int n = 0; n < 2; ++n) bounds_model.on_departure(cell_key(0, static_cast<uint32_t>(n)), 60100 + 4 * n);
    const AdmissionModel::Bounds b = bounds_model.bounds(cell_key(0, 2));
    std::ostringstream text;
    text << "bounds of the third held cell: length " << b.length_min << ".." << b.length_max << ", class "
         << b.class_min << ".." << b.class_max << ", lossy " << b.lossy_min << ".." << b.lossy_max;
    check(b.length_min == 2 && b.length_max == 2 && b.class_min == 2 && b.class_max == 2 && b.lossy_min == 2 &&
              b.lossy_max == 2,
          text.str());
    return failures;
}

}  // namespace mcq
