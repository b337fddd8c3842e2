#include "flush_model.h"

#include "env.h"

namespace mcq {

std::vector<Expected> predict_flush(Env& env, uint64_t disabled, uint32_t in_output_queue, uint64_t arrived_before) {
    auto involved = [&](const Expected& cell) {
        return cell.arrival < arrived_before && (((disabled >> cell.src) & 1) || ((disabled >> cell.dest) & 1));
    };
    std::vector<Expected> flushed = env.scoreboard.drop_pending_if(involved, "flushed by a port disable");
    for (const auto& cell : flushed) {
        const bool at_output = ((disabled >> cell.dest) & 1) && ((in_output_queue >> cell.cls) & 1);
        const int stored_at = at_output ? cell.dest : cell.src;
        ++env.model.predicted.per_class[stored_at][cell.cls][reg::kFlushDrops];
        env.admission.on_discarded(cell.key, env.cycle);
    }
    return flushed;
}

}  // namespace mcq
