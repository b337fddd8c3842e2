// Entry point of the top-level testbench: +test=<name> +seed=<name> [+key=value ...]
#include <cstdio>
#include <cstring>
#include <exception>
#include <memory>
#include <string>

#include "env.h"
#include "selftest.h"
#include "tests.h"

namespace {

void print_digest(const mcq::Env& env) {
    if (env.digest_pins)
        std::printf("INFO pin digest %016llx over %llu cycles\n", static_cast<unsigned long long>(env.pin_digest()),
                    static_cast<unsigned long long>(env.digest_cycles()));
}

}  // namespace

int main(int argc, char** argv) {
    std::setvbuf(stdout, nullptr, _IOLBF, 0);
    mcq::TestArgs args;
    for (int i = 1; i < argc; ++i) {
        if (argv[i][0] != '+') continue;
        const char* eq = std::strchr(argv[i], '=');
        if (!eq) continue;
        args.plus[std::string(argv[i] + 1, static_cast<size_t>(eq - argv[i] - 1))] = eq + 1;
    }
    args.test = args.text("test", "");
    args.seed = args.text("seed", args.test);

    const mcq::TestEntry* entry = mcq::find_test(args.test);
    if (!entry) {
        std::printf("FAIL %s: no such test\n", args.test.c_str());
        return 1;
    }

    std::string failure;
    if (!entry->needs_design) {
        const auto failures = mcq::run_model_selftest();
        for (const auto& f : failures) std::printf("ERROR %s\n", f.c_str());
        if (!failures.empty()) failure = failures.front();
    } else try {
        std::unique_ptr<mcq::Env> env(new mcq::Env(args.seed, argc, argv));
        env->watchdog = args.number("watchdog", 3'000'000);
        env->digest_pins = args.number("pin_digest", 0) != 0;
        std::printf("INFO test %s seed %s, %d ports\n", args.test.c_str(), args.seed.c_str(), env->ports);
        try {
            entry->body(*env, args);
        } catch (...) {
            print_digest(*env);
            throw;
        }
        print_digest(*env);
        if (!env->errors.empty()) failure = env->errors.front();
        if (env->errors.size() > 1) std::printf("INFO %zu errors in all\n", env->errors.size());
    } catch (const mcq::TestFailure& e) {
        failure = e.what();
    } catch (const std::exception& e) {
        failure = std::string("testbench exception: ") + e.what();
    }

    if (!failure.empty()) {
        std::printf("FAIL %s: %s\n", args.test.c_str(), failure.c_str());
        return 1;
    }
    std::printf("PASS %s\n", args.test.c_str());
    return 0;
}
