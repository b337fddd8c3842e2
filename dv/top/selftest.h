// Checks of the testbench models that need no design
#pragma once

#include <string>
#include <vector>

namespace mcq {

// Returns the failed checks, empty when all pass
std::vector<std::string> run_model_selftest();

}  // namespace mcq
