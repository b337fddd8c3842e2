# Moselle-CIOQ

Moselle-CIOQ is a 32-port combined input-output queued cell switch in
SystemVerilog. Each port carries 256-byte cells as four 512-bit beats at
425 MHz. Cells wait at their input in 256 virtual output queues, a speedup-2
maximal-matching scheduler issues one matching every two cycles on two
alternating crossbar planes, and each output holds its cells in eight class
queues until the egress scheduler sends them.

```
            +-----------------------------------------------------------+
 rx_* ----->| ingress port -> admission -> input buffer          (x32)  |
 rx_credit<-|  CRC, framing,   thresholds,   4 banks, free list,        |
            |  class map       credits       VOQ lists, SECDED          |
            |                                   |       ^ issue         |
            |                    counts v       |       |               |
            |             request aggregation -> matching engine        |
            |             (counts, holds,        (4 pipelined iSLIP     |
            |              back-pressure)         iterations, wavefront)|
            |                                   | read-out, planes A/B  |
            |                                   v                       |
            |                  crossbar (2 planes, 32 x 32 x 512)       |
            |                                   |                       |
 tx_* <-----| egress scheduler <- output queue                   (x32)  |
 tx_credit->|  SP + DWRR,         256 cells, 8 class queues, SECDED,    |
            |  credits, pacing    back-pressure                         |
            |                                                           |
 APB4 <---->| registers, 48-bit counters, interrupts, port_up          |
            +-----------------------------------------------------------+
```

The ports, cell format, credits, resets, ordering rules and registers are
specified in `doc/interface.rst`. The review of the plan, with the test that
covers each finding, is in `doc/design_review.rst`. Software uses
`sw/mcq_regs.h`.

## Features

What works in this release, each exercised by the unit benches and the
top-level tests of `make test`:

- Unicast switching on all 32 ports in eight classes, with order kept per
  input, output and class and the header and payload passed unchanged.
- Receive framing with resynchronization, header CRC-16, class mapping, and
  every drop of the error table counted per port or per port and class.
- Dynamic-threshold admission for lossy classes (power-of-two factors per
  class), per-class lossless reserves with credit advertisement and return on
  `rx_credit_*`, and `port_up` with a programmable minimum low time.
- Input buffers of 1,024 cells in four banks, with SECDED on data and link
  pointers, a free list behind a bump allocator, and two dequeues per slot.
- Request aggregation with saturating schedulable counts and in-flight holds,
  and a matching engine with four pipelined iSLIP iterations behind a priority
  filter, an iteration budget of 1 to 4, and a wavefront completion pass that
  makes every issued matching maximal. Eight matchings are in flight.
- Two crossbar planes with fixed latency, output queues of 256 cells with
  back-pressure headroom, SECDED checked on all four beats before a cell is
  sent, strict priority plus DWRR, downstream credits and rate pacing from 25
  to 200 Gb/s.
- APB4 registers, 48-bit counters fed by per-counter accumulators, and
  interrupts.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible, g++ and
Python 3. The test command is

```
make lint test elab mutants
```

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the shipped 32-port build, at 4 ports, and on the ASAP7 macro path. Waivers with their reasons are in `rtl/lint/verilator_waivers.vlt`. |
| `test` | every unit bench in `dv/unit/*/test.mk` and every top-level test in `dv/top/test.mk`, with assertions on and fixed seeds |
| `elab` | Yosys reads the design at 16 and 4 ports and fails on a latch, a loop, or an undriven or multiply driven net. `elab-p32` runs the full size. |
| `mutants` | the deliberate test-bug table in `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/units_in_ci.txt` (common, sched, output, top) |
| `perf` | the full-length queue and throughput runs and the latency of every pair, outside CI |
| `synth` | Yosys synthesis and OpenSTA timing of `mcq_match_engine` and `mcq_request_agg` at 32 ports |

CI runs `bash .ci/run`, which checks the tools, installs any missing Debian
package, and runs `make lint elab test` and then `make mutants`. A test that
fails because of a known design problem is listed in `dv/known_failing.txt`.
It still runs and is reported, and it does not fail the target. The whole CI
run takes about 30 minutes on 8 cores, which is above the ten minutes aimed
at, because the 32-port model takes about ten minutes to compile and runs at a
few hundred cycles per second.

## Measured results

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Zero-load latency, last beat in to first beat out | at most 80 cycles | 38 to 44 cycles over all 1,024 pairs | `test` (`latency`, one pair in seven) and `perf` (`latency_all_pairs`) |
| Mean total queue, uniform Bernoulli unicast, N = 4, 8, 16, 32 at λ = 0.5, 0.8, 0.9, 50,000 slots | at most 5Nλ/(2(1−λ)) and 5 × OQ | met at all 12 points, 0.89 to 1.11 × the OQ model (N = 32: 8.5, 46.8 and 117.2 cells against bounds of 80, 320 and 720) | `perf` (`perf_queue_n*`) |
| Delivered throughput, λ = 0.95, 200,000 slots, uniform, diagonal and hot-spot | at least 99.5 %, no lossless drop | 100 % of about 6.08 million cells on each pattern after the drain, no lossless drop | `perf` (`perf_tput_*`) |
| DWRR shares, quanta 1:2:3:4 | configured shares | 0.100, 0.200, 0.300, 0.400 | `test` (`classes`) |
| Pacing at 25, 100, 200 Gb/s | configured rate | 24.99, 100.02, 200.01 Gb/s | `test` (`pacing`) |
| `mcq_match_engine` at 32 ports, ASAP7 slow corner, 2.353 ns | no negative slack | +576 ps, 502,681 cells (before layout) | `synth` |
| `mcq_request_agg` at 32 ports, same conditions | no negative slack | +413 ps, 832,629 cells (before layout) | `synth` |
| Simulation speed of the 32-port model | none | about 430 cycles per CPU second | `test` (`sim_speed`) |

CI runs the queue and throughput targets in shortened form only: two queue
points (N = 8 at λ = 0.8 and N = 32 at λ = 0.9) and the three throughput
patterns over 2,000 slots, and the latency of one pair in seven. A
short run is not evidence that a target is met. The full sweep and the
200,000-slot throughput runs are in `make perf`, because one 200,000-slot run
takes over an hour at this simulation speed. The `perf` figures above come
from its tests, run one by one on the same 32-port build. The details are in
`dv/top/README.rst`.

## Known issues

- Multicast is not scheduled. The multicast scheduler is not built, so
  multicast cells are checked, admitted and queued but never sent, and their
  buffers are not returned. The engine's early-allocation and late-fill stages
  are in place with their claim inputs tied off.
- The queue-proportional starter is not built. `SCHED_CTRL.STARTER` is stored
  and the engine runs round-robin in either setting.
- Port disable does not flush. Clearing `PORT_CTRL.ENABLE` (or `preset_n`)
  lowers `port_up` and removes the port from scheduling, but cells already
  queued at its input, for its output at other inputs, and in its output queue
  stay there. `FLUSH_DROPS` therefore never counts.
- Link-pointer quarantine, the reclaim walk, the ECC error logs, and the
  return of lost free-list addresses on re-enable are not built.
  Uncorrectable pointer errors are counted only.
- An input holding single cells for three outputs sends one cell about every
  six cycles rather than one per two-cycle matching (test
  `review_three_single_cells`, listed as failing). A matching holds a pair
  until its first accept, four cycles after its snapshot, so the next two
  snapshots cannot request the same one-cell queues.
- Mutants: in the first run of the 30-row table, 24 were killed, and four
  survived (m009, m016 and m018 in the register block's counters, m027 in
  admission). m019 has no verdict because the draw took the nonblocking
  assignment `<=` for a comparison, and m017 does not build. The shares of
  the common pieces, the scheduler, the output side and the top are in CI and
  all theirs were killed. The register block and ingress shares are kept out
  of CI until their survivors have a test or an equivalence proof.
- CI takes about 30 minutes, above the ten minutes aimed at.
- `make elab` reads the design at 16 and 4 ports. The 32-port run
  (`make elab-p32`) needs about 6 minutes and 6 GB and is not part of CI.
- The bound checkers are not gated until the first reset has acted, so they
  report failures on the random state of the first two cycles. The top-level
  testbench counts those and fails only on assertions after the reset.
- The `PORT_UP_MIN` case with a delayed link (a cell or credit in flight
  across a short `port_up` low time) is covered by the register-block unit
  test and the reset tests with no link delay. A top-level run with a
  20-cycle link delay is not written yet.
