// Top-level tests, selected by name
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

namespace mcq {

class Env;

struct TestArgs {
    std::string test;
    std::string seed;
    std::map<std::string, std::string> plus;

    uint64_t number(const std::string& key, uint64_t fallback) const;
    double real(const std::string& key, double fallback) const;
    std::string text(const std::string& key, const std::string& fallback) const;
};

struct TestEntry {
    const char* name;
    bool needs_design;
    std::function<void(Env&, const TestArgs&)> body;
};

// The entry whose name is the longest prefix of the test name
const TestEntry* find_test(const std::string& test);

}  // namespace mcq
