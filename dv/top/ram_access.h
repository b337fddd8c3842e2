// Error injection into the RAM models of the design through DPI
#pragma once

#include <string>
#include <vector>

#include "svdpi.h"

namespace mcq {

struct RamInstance {
    std::string path;
    int width = 0;
    int depth = 0;
    svScope scope = nullptr;
};

// Every RAM wrapper of the design, in elaboration order
const std::vector<RamInstance>& rams();

// RAMs whose hierarchical path contains every fragment
std::vector<const RamInstance*> find_rams(const std::vector<std::string>& fragments, int width = 0, int depth = 0);

// Inverts one stored bit, returns false when the address or bit is outside the RAM
bool flip_bit(const RamInstance& ram, int address, int bit);

}  // namespace mcq
