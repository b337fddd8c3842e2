// Cells discarded by a port disable and the FLUSH_DROPS they add
#pragma once

#include <cstdint>
#include <vector>

#include "scoreboard.h"

namespace mcq {

class Env;

// A disable of the ports in `disabled` discards every pending cell that was
// received at one of them or is going to one of them. A cell is counted in
// FLUSH_DROPS of the port and class where it was stored: its input, unless it
// is in the output queue of a disabled port. The test must have built a state
// in which that is known, so `in_output_queue` names the classes whose cells
// for a disabled output have all been taken into its output queue, and every
// other pending cell of those ports is still in its input's queue. Only cells
// whose last beat came before `arrived_before` are discarded. The cells are
// removed from the scoreboard and returned.
std::vector<Expected> predict_flush(Env& env, uint64_t disabled, uint32_t in_output_queue,
                                    uint64_t arrived_before = ~0ull);

}  // namespace mcq
