#include "ram_access.h"

#include "Vmcq_top__Dpi.h"

namespace mcq {

namespace {

std::vector<RamInstance>& registry() {
    static std::vector<RamInstance> list;
    return list;
}

}  // namespace

const std::vector<RamInstance>& rams() { return registry(); }

std::vector<const RamInstance*> find_rams(const std::vector<std::string>& fragments, int width, int depth) {
    std::vector<const RamInstance*> found;
    for (const auto& ram : registry()) {
        if (width && ram.width != width) continue;
        if (depth && ram.depth != depth) continue;
        bool all = true;
        for (const auto& f : fragments) all &= ram.path.find(f) != std::string::npos;
        if (all) found.push_back(&ram);
    }
    return found;
}

bool flip_bit(const RamInstance& ram, int address, int bit) {
    svSetScope(ram.scope);
    return mcq_tb_ram_flip(address, bit) != 0;
}

}  // namespace mcq

extern "C" void mcq_tb_ram_register(const char* path, int width, int depth) {
    mcq::registry().push_back({path, width, depth, svGetScope()});
}
