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
            |             (counts, live holds,   (RR or QPS starter,    |
            |              back-pressure)         4 iSLIP iterations,   |
            |                                     wavefront, issue)     |
            |             multicast scheduler <-> early alloc, late fill|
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
top-level tests of `make test` and `make regress` (8-port and 32-port builds):

- Unicast and multicast switching on all 32 ports in eight classes, with the
  header and payload passed unchanged. A multicast cell is copied to every
  output of its fanout that is up, and its fanout splits across matchings
  as outputs become free, so a back-pressured output never holds up the
  other copies.
- Order per input, output and class for unicast and multicast together.
  Each input counts multicast enqueues and claims per class and output, a
  unicast cell carries the enqueue count as its barrier, and a release
  walker moves cells into the schedulable counts once their barrier is
  reached. The multicast head is hidden for an output while older unicast
  cells of that VOQ can still leave.
- Receive framing with resynchronization, header CRC-16, class mapping, and
  every drop of the error table counted per port or per port and class.
- Dynamic-threshold admission for lossy classes (power-of-two factors per
  class), per-class lossless reserves with credit advertisement and return on
  `rx_credit_*`, and `port_up` with a programmable minimum low time. A
  lossless multicast cell returns its credit when its buffer is freed after
  the last read-out.
- Input buffers of 1,024 cells in four banks, with SECDED on data and link
  pointers, a free list behind a bump allocator, two dequeues per slot,
  multicast heads per class and reference counts for multicast read-outs.
- Request aggregation with saturating schedulable counts, and a matching
  engine with a round-robin or queue-proportional starter
  (`SCHED_CTRL.STARTER`), four pipelined iSLIP iterations behind a priority
  filter, an iteration budget of 1 to 4, and a wavefront completion pass
  that makes every issued matching maximal. Eight matchings are in flight.
  A younger matching may request a pair that an older one holds only as
  pending, and the engine masks it live until the older one has settled, so
  single-cell queues are served one per matching without being taken twice.
- A multicast scheduler with one offer per input per matching, early
  allocation with a shared pointer per level and a weighted turn against
  unicast (`SCHED_CTRL.MCAST_WEIGHT`), and a late fill after the completion
  pass that leaves no free output next to a visible offer.
- Two crossbar planes with fixed latency, output queues of 256 cells with
  back-pressure headroom, SECDED checked on all four beats before a cell is
  sent, strict priority plus DWRR, downstream credits and rate pacing from 25
  to 200 Gb/s.
- Port disable as a sequence (mask, drain of matchings in flight, flush,
  `PORT_STATUS.DISABLED`). The flush empties the output queue, clears the
  disabled port's input buffer and admission in one step, and drains the
  cells for the port at every other input through the dequeue path in the
  matchings without a unicast cell from that input, returning their
  lossless credits. During the flush one matching in every eight carries no
  unicast request, so every input drains even when it is fully matched.
  Every discarded cell, and every multicast copy lost to a port that is
  down, is counted in `FLUSH_DROPS`, and the disabled input reports its
  count in one event per class. A multicast cell queued before the disable
  loses that output even when it reaches the head after the port is up
  again, because each input marks how far its multicast queues reached at
  the disable.
- Link-pointer quarantine. A double-bit error in a next pointer freezes that
  queue alone: its requests are masked, arrivals for it are dropped, matches
  in flight read out empty and poisoned, and a background walk over the owner
  tags below the bump pointer frees its buffers, counts them in
  `QUARANTINE_DROPS` and returns their lossless credits. A reclaimed
  multicast queue releases the unicast cells that waited behind it. Lost
  free-list addresses are absorbed by the spare buffers, with a prefetch deep
  enough to ride through a run of them at line rate, and return when the
  input is re-initialized by a disable.
- APB4 registers, 48-bit counters fed by per-counter accumulators,
  interrupts, and error logs of the first corrected and uncorrectable error
  per source (input-buffer data, input-buffer pointers, output-queue data)
  with location, syndrome and overflow.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
Verible, g++ and Python 3. The test command is

```
make lint test elab coverage mutants formal
```

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the shipped 32-port build, at 4 ports, and on the ASAP7 macro path. Waivers with their reasons are in `rtl/lint/verilator_waivers.vlt`. |
| `test` | every unit bench in `dv/unit/*/test.mk` and every top-level test of `dv/top/test.mk` declared with `mcq_top_test`, with assertions on and fixed seeds. At 32 ports these are the specification's corner cases at full size (`overload_all_to_one32`, `port_disable_full`) and one random mix (`mcast_mix_8c_32p`). |
| `coverage` | line and branch coverage of the shipped RTL and the hit count of every cover property, read from the data of the `test` runs (below) |
| `elab` | Yosys reads the design at 16 and 4 ports and fails on a latch, a loop, or an undriven or multiply driven net. `elab-p32` runs the full size. |
| `mutants` | the deliberate test-bug table in `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/units_in_ci.txt` (common, sched, output, top, csr, ingress) |
| `formal` | SymbiYosys proofs at four ports (`formal/README.rst`) |
| `regress` | the other top-level tests of the 32-port build (`mcq_regress_test` in `dv/top/test.mk`), outside CI |
| `perf` | the full-length queue and throughput runs and the latency of every pair, outside CI |
| `synth` | Yosys synthesis and OpenSTA timing of every unit at 32 ports, RAMs on the ASAP7 macros, outside CI |

CI runs `bash .ci/run`, which checks the tools, installs any missing Debian
package, and runs `make -j$(nproc) test lint elab`, then `coverage`,
`mutants` and `formal`. Verilator writes split C++ that is compiled in the
job slots of the calling make, every model configuration is built once for
all its tests, and Verilator's run-time library is compiled once and linked
into every model. The mutant stage reruns its catching tests on the models
that `make test` built and compiles the mutated copies in the same job slots.
A test that fails because of a known design problem is listed in
`dv/known_failing.txt`. It still runs and is reported, and it does not fail
the target.

The bound checkers hold their assertions off until they have seen their
reset asserted at a clock edge, counting from the second edge because the
synchronized reset is itself random at the first. Nothing fires on the
random state of the first cycles, and every testbench fails on the first
assertion that fires. A full flag that never rises in `mcq_fifo`, planted in
a copy of the tree, failed `common_fifo` on `flags_match_count` at time 2105
both before and after this change.

### Coverage

The models of `make test` are built with Verilator's line and user coverage
(`COVERAGE=1`, the default, in `dv/coverage/coverage.mk`), and each test
writes `coverage.dat` into its run folder. `make coverage` reads the data of
every test and fails when a data file is missing, when line or branch
coverage of the shipped RTL (`rtl/mcq.f`) is below 90 %, or when a cover
property of a checker has no count or was never hit. Its report lists the
ten files with the lowest figures and every cover property with its count,
and `uncovered.txt` beside it lists every point that was never hit. Every
exclusion is in `dv/coverage/coverage.vlt` with its reason: the checkers
and binds, the testbenches and harnesses, and the simulation models of the
ASAP7 macros. Cover properties are counted in every file, summed over the
instances of a checker.

Verilator counts a line point for every procedural block and a branch
point for each arm of an `if`, `case` or conditional operator in procedural
code. Continuous assignments have no points, so combinational logic written
with `assign` is not measured, and 23 files of `rtl/mcq.f` (the interfaces,
the packages, the SECDED encoder and decoder, `mcq_top` and the ASAP7 RAM
wrappers) have no points at all. The script applies the exclusion file to
the data as well, so data written before an exclusion was added reads the
same.

The figures below were taken by `dv/coverage/coverage.py` over the data of
the 78 top-level tests of the 8-port build and three unit benches
(`common_fifo`, `ingress_port_p4`, `output_queue_p4`). The 32-port tests
and the other unit benches were not run on this tree, so `make coverage`
itself has not been run in full.

| Figure | Target | Measured |
| --- | --- | --- |
| Line coverage of the shipped RTL | at least 90 % | 650 of 650 points (100.0 %) |
| Branch coverage of the shipped RTL | at least 90 % | 909 of 914 points (99.5 %) |
| Cover properties never hit | none | none of 1 (`front_read_forwarded`, 340 hits) |

The five branches never taken are in `mcq_csr_port_state.sv` (line 112),
`mcq_admission.sv` (40), `mcq_ingress_buffer_pkg.sv` (59),
`mcq_ingress_reclaim.sv` (219) and `mcq_match_starter_draw.sv` (36). The
8-port model built with coverage took 908 CPU seconds, against about 17 CPU
minutes without it in the last full run of an earlier release.
`output_queue_p4` took 41 CPU seconds to build with coverage and 31 without,
and its tests were too short to compare run times, so the slowdown of the
simulation itself has not been measured.

Three unit-bench models with a C++ main of their own (`common_secded`, the
`match_engine_*` and the `request_agg_*` benches) do not write coverage data
and are built without it, so their runs do not count. A mutant copy builds
without coverage.

### CI time

CI must finish within 30 minutes on 8 cores. `.ci/times.py` schedules the
recorded CPU seconds of a run on quiet cores, and `--assume` fills the parts
a run did not record. For this tree we measured the 32-port model's
Verilator run (433 CPU seconds with coverage), a sample of its C++ (every
20th file, about 7,600 CPU seconds for all 437), the 8-port model and its 79
tests of `make test`, all on the loaded shared machine. We assumed the rest
from the last full run, described below: the unit benches at 72 CPU minutes, the
32-port lint at 9.7 and the 16-port elaboration at 5.7, and each 32-port
test at that run's mean of 267 CPU seconds. This gives about 34 minutes on 8
quiet cores for lint, elab and test. The mutant stage adds about 6 more, and
the proofs of `make formal` run beside the builds and were not timed, so CI
does not meet 30 minutes. With the 32-port C++ at the 62 CPU minutes of the last run without
coverage the same schedule gives about 26 minutes. These are estimates, not
a run of `.ci/run`.

Every build, test, lint and elaboration step records its CPU seconds, and
`.ci/run` ends with `.ci/times.py`, which lists them and schedules them on 8
and on 2 quiet cores. The last full `.ci/run` of a clean clone, made before
the checker and library changes below, passed in 3,356 s of wall time on 8
cores (lint, elab and test 2,988 s, mutants 368 s), with other builds running
beside it. Its CPU times:

| Part | CPU time |
| --- | --- |
| 32-port model: Verilator, C++, its 22 tests | 11 min, 62 min, 124 min |
| 8-port model: Verilator, C++, its tests | 1.3 min, 16 min, 13 min |
| unit-bench models and tests | 72 min |
| lint (32-port Verilator lint 9.7 min) and elab (16 ports 5.7 min) | 11 min |
| mutant stage, 30 rows | 40 min |
| total for lint, elab and test | 312 min |

`.ci/times.py` scheduled that run's lint, elab and test at about 39 minutes
on 8 quiet cores and 157 minutes on 2, and the mutant stage adds about 6 and
20 minutes, so CI missed the two-hour limit on 2 cores. On 2 cores the
schedule is within a few minutes of the total CPU time over two, so each CPU
minute saved takes about half a minute off the 2-core figure.

We profiled the model to find where the time goes. A `perf` profile of
3,000 cycles of `uniform_090_8c` at 8 ports, on a model built with
`--prof-cfuncs` so that every function names its module, put 26 % of the
samples in Verilator's assertion-control query, which every assertion calls
twice a cycle, and the largest block of the model in the match-engine
checker's scan for live masks. The checkers that scan every input and output
pair grow with the square of the port count, so they weigh more at 32 ports
than in that profile. We changed the following, keeping every property with
the same meaning.

| Change | Work per cycle at 32 ports, before and after |
| --- | --- |
| Run-time library compiled at `-O3` (`RUNTIME_OPT`) | the same 8-port profiling run 11 % faster, the query's share 26 % to 14 % |
| Match-engine checker live masks from whole pair masks | 65,536 pair steps to 128 mask ORs |
| Match-engine checker maximality, held pairs and multicast replies | 1,024 pair steps each to 32 or 64 |
| Request-aggregator checker count bounds | 8,192 steps to 32 |
| Request-aggregator checker holds by class, every other cycle | 65,536 slot tests to 8,192 |
| Request-aggregator checker last snapshot held | 16,384 pair steps to 512 row steps and 32 for each held row |
| Request-aggregator checker flushed counts | 8,192 steps to none outside a flush |
| VOQ cell counters | 8,192 counter writes to 64 |
| Multicast checker hold search | 8,192 searches to those the late fill needs |

Each reworked check was shown to fail on a fault planted in a copy of the
tree:

| Check | Planted fault | Bench | Assertions that fired |
| --- | --- | --- | --- |
| `step_unmasked` (live masks) | the engine drops its live masks (`lane_block` held at zero) | `match_engine_same_voq_p4` | `step_unmasked`, `issue_requested` |
| `issue_maximality` | `accept_in_set` from `&` instead of `\|` | `match_engine_random_p4` | `issue_maximality`, `accept_one_to_one` |
| `late_reply` | `late_in_busy` inverted | `mcast_sched_random_p4` | `late_reply` |
| `snap_matches_model` (holds by class) | a class counts as free at a count equal to its matched holds | `request_agg_random_p4` | `snap_matches_model`, `snap_request_free` |
| `late_visible` (hold search) | the late fill passes `order_single` without a held pair | `mcast_sched_random_p4` | `late_visible` |
| `count_no_overflow` (count bounds) | a count drops by two on an issue | `uniform_090_1c` (8-port top) | `count_no_overflow` |

The flushed-count and last-snapshot checks and the early half of the
multicast replies were reworked without a planted fault that reaches them.
The request-aggregation bench runs disable sequences with issues in
`request_agg_flush_p4` and `request_agg_flush_p8`, and a fault that stops the
flush from clearing the counts fails `request_agg_flush_p4` on the bench's
own model.

The two scheduler checkers were also timed on their own at 32 ports, old
against new, in a one-off bench (not kept in the repository) that drives
every input with a changing pattern.
Run back to back on the shared machine, 4,000 cycles took 4.9 CPU seconds
with the old checkers and 1.3 to 1.4 with the new ones, a saving of about
0.9 ms a cycle. Against the 32-port model's 9.5 ms a cycle (105 cycles per
CPU second) that is under a tenth, so these two checkers are not the main
cost at 32 ports. A full `.ci/run` of a clean clone after these changes
took 3,818 s of wall time on 8 cores (lint, elab and test 3,246 s, mutants
572 s) with a synthesis run beside it. Its 32-port tests took 115 CPU
minutes against 124, with the 32-port reset test stopped by its time limit
after 696 CPU seconds (its limit is now longer), and the 32-port C++ took
69 CPU minutes. `.ci/times.py` schedules its lint, elab and test at about
39 minutes on 8 quiet cores and 155 minutes on 2, and the mutant stage took
2,493 CPU seconds, about 21 minutes on 2 cores, so CI on 2 cores comes to
about 176 minutes against the limit of two hours (see Known issues).

A second `perf` profile, of 2,000 cycles of `sim_speed` (load 0.9) on a
16-port model, ran at 282 cycles per CPU second. The model was built by hand
with the `top8` command line of the Makefile, `MCQ_NUM_PORTS=16` and
`--prof-cfuncs`, and run under `perf record`.
It put 9.9 % of the samples in the assertion-control query and about 18 % in
the bound checkers together, led by the ingress order checker (4.2 %), the
output-queue checker (2.0 %), the request-aggregator checker (1.9 %) and the
counter-overflow checkers of the CSR block (1.7 %). The rest is the design
itself, led by the request aggregator's pair logic (11.7 %), the ingress
order unit (8.0 %) and the buffer read path (5.8 %). The same profile at 32
ports is still to be taken. We reworked the ingress order checker, keeping every
property:

| Change | Work per cycle at 32 ports, before and after |
| --- | --- |
| Ingress order checker invariants kept as flopped verdicts per VOQ and evaluated again only for the outputs whose VOQs changed a count or flag, found from whole-array compares against the last cycle | 8,192 VOQ steps with six tests each to 1,024 output tests and eight VOQ steps for each changed output |
| Ingress order checker moving and ready checks as whole-vector operations, the ready bound flopped with its counter | 8,192 VOQ steps to none |
| Ingress order checker multicast counts (`named`, `taken`) written only in a cycle with a multicast enqueue, claim, removal or reclaim, on the class it names | 16,384 count steps to 32 per event at an input |

| Check | Planted fault | Bench | Assertions that fired |
| --- | --- | --- | --- |
| `claims_behind_cells` (changed outputs only) | a claim counts twice in `claimed` instead of the claim and the removal | `ingress_buffer_order_p8`, `ingress_buffer_mcast_p8` | `claims_behind_cells` |
| `release_after_multicast` (event-driven `named` and `taken`) | a unicast cell is released at enqueue with the claims one short of its barrier | `ingress_buffer_order_p8`, `ingress_buffer_mcast_p8`, `ingress_buffer_flush_order_p8` | `release_after_multicast` |
| `ready_released` (bound flopped with its counter) | the walker never starts (`walk_go` held low) | `ingress_buffer_mcast_p8` | `ready_released` |

The checks on the released counts (`released_in_queue`,
`unblocked_all_released`, `blocked_has_frontier`) and `moving_is_blocked` go
through the same changed-output path as `claims_behind_cells`, but no planted
fault reached them first. A fault that leaves the walker's releases out of
`released` fails the order benches on the testbench's own checks.

The ingress buffer bench at 32 ports (256 VOQs), built at `-Os` from the old
and the new checker and run one after the other on the loaded shared machine,
took 10.9 and 6.8 CPU seconds for the 100,000 cycles of
`ingress_buffer_random_p32` and 2.1 and 1.5 for `ingress_buffer_fill_p32`.
That is about 40 µs a cycle for one input, so the 32 inputs of the 32-port
model should save about 1.3 ms of its 9.5 ms a cycle, or some 15 CPU minutes
of its 115. This is an estimate from the bench.

The last run of `.ci/run` on a clean clone of this release took 3,664 s of
wall time on 8 cores, with synthesis runs beside it: 3,145 s for lint, elab
and test (181 tests passed and the listed `review_mcast_alternate` failed)
and the rest for the mutant stage (40 killed, 2 waived). `.ci/times.py` now
schedules the mutant stage too, from the record that `run.py` writes. From
263.1 CPU minutes for lint, elab and test and 42.6 for the mutants, it gives
about 45 minutes on 8 quiet cores and about 160 minutes on 2 (133 for lint,
elab and test, 28 for the mutants, counting every equivalence proof as
serial). The 32-port model took 73 CPU minutes of Verilator and C++ and 98 of
tests, against 53 and 77 in the run before, which had fewer tests and ran on
a less loaded machine. The rise has not been traced.

We also measured the C++ optimisation level. gcc, run by hand on one 1.8 MB
file of the 8-port model, compiled it in 12.7 CPU seconds at Verilator's
`-Os`, 18.9 at `-O1`, 26.7 at `-O2` and 5.0 at `-O0`, so only `-O0` is
cheaper to build, and its models run about five times slower. It pays where a
model's tests are short. Five unit models (`UNOPTIMIZED_BUILDS` in the
Makefile) and every mutant copy (`run.py` passes `MODEL_OPT=-O0`) are now
compiled at `-O0`, and the rest stay at `-Os`. Measured on the loaded
machine, build and tests together:

| Model | CPU seconds at `-Os` | CPU seconds at `-O0` |
| --- | --- | --- |
| `request_agg_p8` | 600 + 14 | 119 + 96 |
| `request_agg_p4` | 195 + 2 | 69 + 17 |
| `ingress/buffer_p4` | 321 + 6 | 96 + 50 |
| `ingress/buffer_p4_macros` | 271 + 3 | 99 + 24 |
| `ingress/buffer_p32` | 324 + 13 | 106 + 93 |
| mutant copy of `csr_p32` | 295 + 8 | 107 + 68 |
| mutant copy of `mcast_sched_p8` | 172 | 88 + 1 |

The mutant stage took 3,175 CPU seconds with its copies at `-O0`, against
4,565 at `-Os` in the previous measurement. The 32-port model's tests take
more CPU time than its C++, so it stays at `-Os`.

## Measured results

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Zero-load latency, last beat in to first beat out | at most 80 cycles | 39 to 40 cycles (mean 39.54) over 147 pairs, one in seven, at 32 ports; 38 to 44 over all 1,024 pairs in an older `perf` run whose cells overlapped (Known issues) | `regress` (`latency`), `perf` (`latency_all_pairs`) |
| Mean total queue, uniform Bernoulli unicast, N = 4, 8, 16, 32 at λ = 0.5, 0.8, 0.9, 50,000 slots | at most 5Nλ/(2(1−λ)) and 5 × OQ | met at all 12 points, 0.89 to 1.11 × the OQ model (N = 32: 8.5, 46.8 and 117.2 cells against bounds of 80, 320 and 720), measured before the live holds and the multicast order mechanism were added, N = 32 at λ = 0.9 measured again below | `perf` (`perf_queue_n*`) |
| Mean total queue, N = 8, λ = 0.9, 50,000 slots on the 8-port build, round-robin and queue-proportional starter | at most 180 and 5 × OQ | 28.83 and 27.89 cells (1.03 and 1.00 × the OQ model fed the same arrivals) | `perf` (`perf_queue_p8_n8_l090`, `perf_queue_p8_n8_l090_qps`) |
| Mean total queue, N = 4, λ = 0.8 and 0.9, 50,000 slots on the 8-port build, round-robin | at most 40 and 90, and 5 × OQ | 10.11 and 18.13 cells (2.02 and 1.48 × the OQ model) | `perf` (`perf_queue_p8_n4_l080`, `perf_queue_p8_n4_l090`) |
| Mean total queue, N = 32, λ = 0.9, 50,000 slots, round-robin and queue-proportional starter | at most 720 and 5 × OQ | 113.14 and 115.82 cells (0.90 × the OQ model fed the same arrivals, 125.80 and 127.99) | `perf` (`perf_queue_n32_l090`, `perf_queue_n32_l090_qps`) |
| Mean total queue, N = 32, λ = 0.9, 2,000 slots, round-robin and queue-proportional starter | at most 720 and 5 × OQ | 115.87 and 117.08 cells (the OQ model fed the same arrivals gives 128.32 and 129.56) | `regress` (`perf_queue_n32_l090_short`, `perf_queue_n32_l090_short_qps`) |
| Mean total queue, N = 8, λ = 0.9, 2,000 slots, round-robin and queue-proportional starter | at most 180 and 5 × OQ | 28.29 and 27.74 cells (OQ model 27.67) | `test`-style runs of `perf_queue` at 8 ports |
| Delivered throughput, λ = 0.95, 200,000 slots, uniform, diagonal and hot-spot | at least 99.5 %, no lossless drop | 100 % of about 6.08 million cells on each pattern after the drain, no lossless drop, measured before this release's scheduler changes | `perf` (`perf_tput_*`) |
| Single cells of one input for three outputs | one per matching (2 cycles) | three consecutive matchings in each of 24 trials at 32 ports with either starter (2.00 cycles apart, worst 2.00), the first in the matching that takes reference cells to the same outputs | `regress` (`review_three_single_cells`, `review_three_single_cells_qps`) |
| Multicast share at one saturated output, `MCAST_WEIGHT` 0, 1, 3 | 0, 1/2, 3/4 (doc/interface.rst, Multicast) | 0.0000, 0.5000, 0.7502 | `test` (`mcast_weight`) |
| Multicast to every port with half the outputs back-pressured, 8 ports | free half served at once | copies to the free half 36 cycles after arrival, unicast to the free half at 99.9 % of its arrival rate | `test` (`mcast_half_blocked`) |
| Unicast and multicast alternating on one output | near line rate | 0.54 of the line rate at load 0.95, 59.8 % of the offered load delivered (missed, see Known issues) | `test` (`review_mcast_alternate`) |
| Other outputs while all inputs send to one output whose downstream credits are held at zero | keep their throughput | at worst 98.63 % of offered load (32 ports), 99.71 % (8 ports), no lossless drop, stalled cells drain in order | `regress` (`lossless_hotspot_stall`), `test` (`lossless_hotspot_stall8`) |
| DWRR shares, quanta 1:2:3:4 | configured shares | 0.100, 0.200, 0.300, 0.400 | `test` (`classes`) |
| Pacing at 25, 100, 200 Gb/s | configured rate | 24.99, 100.02, 200.01 Gb/s | `test` (`pacing`) |
| Simulation speed of the 32-port model | none | 179 cycles per CPU second at load 0.9 with every checker (104 in the previous release, 430 before multicast), measured on a loaded machine | `regress` (`sim_speed`) |

Unit synthesis, ASAP7 RVT slow corner, 2.353 ns, before layout, with 20 % of
the period as input and output delay on unit ports. The top is timed unit by
unit. `syn/README.rst` lists which unit ports are registered on each side and
the links with logic on both sides, with their figures.

The 32-port figures come from `make synth-<unit>` runs of this release, one
run a unit, each ending in the summary line that `make synth` collects. The
OpenSTA search grows with the square of the number of unit inputs that carry
an input delay, because each delayed input starts a path tag of its own, so
the crossbar (33,280 delayed inputs) and request aggregation (44,698) are
searched in groups of inputs from a cleared state (`SYNTH_INPUT_GROUP_<unit>`
in `syn/synth.mk`). The worst slack and the port slacks are the worst over
the groups. The crossbar's run took 21 minutes in nine groups and request
aggregation's 37 minutes.

| Unit | Worst setup slack | Cells | Flops | RAM macros |
| --- | --- | --- | --- | --- |
| `mcq_ingress_port` | +1613 ps | 4,565 | 1,168 | 0 |
| `mcq_admission` | +828 ps | 3,583 | 382 | 0 |
| `mcq_ingress_buffer` | +395 ps | 212,315 | 23,846 | 83 |
| `mcq_request_agg` | +442 ps (rows timed as a Liberty model) | 1,028,145 | 57,475 | 0 |
| `mcq_match_engine` | +139 ps (one run of 53 minutes, no slew violation) | 904,866 | 82,355 | 0 |
| `mcq_mcast_sched` | +355 ps (heads and grants timed as Liberty models, 4 slew violations of 359 ps against 320) | 572,328 | 49,230 | 0 |
| `mcq_crossbar` | +1530 ps (multiplexers timed as a Liberty model) | 1,807,672 | 34,826 | 0 |
| `mcq_output_queue` | +967 ps | 49,127 | 7,238 | 12 |
| `mcq_egress_sched` | +809 ps | 7,729 | 1,248 | 0 |
| `mcq_csr` | +754 ps (1.5 GB peak) | 164,199 | 29,754 | 18 |

The same flow on this release at 8 ports (`make synth SYNTH_PORTS=8`), which
is not a substitute for the 32-port figures. The crossbar's figure is timed
with its output multiplexer as a timing model (`syn/README.rst`). The
admission, multicast, egress and CSR rows are after the registered port
state and the late gating of the multicast grants. The multicast
scheduler's synthesis wrapper had left its firm-hold input unconnected
before this release's run, which gave 33,231 cells.

| Unit | Worst setup slack | Cells | Flops | RAM macros |
| --- | --- | --- | --- | --- |
| `mcq_ingress_port` | +1607 ps | 3,399 | 1,118 | 0 |
| `mcq_admission` | +878 ps | 3,576 | 364 | 0 |
| `mcq_ingress_buffer` | +602 ps (with the write register) | 93,324 | 11,151 | 76 |
| `mcq_mcast_sched` | +428 ps (with the firm holds connected) | 39,750 | 5,190 | 0 |
| `mcq_match_engine` | +652 ps (starter as kept blocks, 366 MB peak) | 59,088 | 6,207 | 0 |
| `mcq_request_agg` | +527 ps | 65,649 | 4,184 | 0 |
| `mcq_crossbar` | +1668 ps | 116,532 | 8,586 | 0 |
| `mcq_output_queue` | +988 ps | 49,005 | 7,238 | 12 |
| `mcq_egress_sched` | +835 ps | 6,989 | 1,248 | 0 |
| `mcq_csr` | +713 ps | 34,199 | 7,027 | 6 |

CI runs the queue and throughput targets in shortened form only: two queue
points (N = 8 at λ = 0.8 and N = 32 at λ = 0.9), the three throughput
patterns over 2,000 slots, their queue-proportional forms, and the latency of
one pair in seven. A short run is not evidence that a target is met. The full
sweep and the 200,000-slot throughput runs are in `make perf`, because one
200,000-slot run takes over an hour at this simulation speed. The details are
in `dv/top/README.rst`.

## Known issues

- A port disable reports `PORT_STATUS.DISABLED` 292 cycles after the write
  in `port_disable_full8`, with 563 cells discarded. The time was not broken
  down by step. The disabled input's count takes at most 12 cycles, so we
  take the rest to be the drain at the other inputs and the output queue's
  discard. While any port flushes, request aggregation withholds every
  input's unicast requests from one snapshot in eight, so that a drain
  always gets a free matching, which costs one matching in eight for all
  unicast traffic during step 3 and not only for the inputs that drain. The
  bound of about 16 cycles per drained cell is reasoned, not measured.
- Unicast and multicast cells alternating on one output reach 0.54 of the
  line rate (59.8 % of a 0.95 load delivered), against the review's target
  of the offered load (`review_mcast_alternate`). Two attempts were made
  (0.39, then 0.54 with early claims behind firm unicast matches). Each pair
  still costs about 16 cycles: the next unicast cell is released only after
  the claim, and the release walker waits for the link read port behind the
  head pop. Letting the walker go ahead of the pop, or a speculative release
  masked live until the claim, are the next steps.
- The zero-load latency runs used to send each isolated cell as soon as no
  cell was pending, but a cell counts as pending only from its last beat in,
  so cells overlapped and the last one was never timed. They now wait for
  each cell's delivery. `latency_all_pairs` of `make perf` has not been run
  since, so its figure in Measured results is from the old wait. The
  earlier form of `review_three_single_cells` timed its cells against pair
  latencies taken the old way and reported the queue-proportional starter
  4.09 cycles apart where the cells left one matching apart. It now times
  them against reference cells released to the same outputs. The queue
  runs' zero-load table had the same overlap and now waits for every cell of
  a round. It gave 39 to 40 cycles (mean 39.45) at N = 32 before that fix,
  so the queue figures below are unlikely to have moved much, but they have
  not been measured with it.
- Of the 32-port queue and throughput figures of `make perf`, only N = 32
  at λ = 0.9 (both starters) has been measured on this release. The other
  queue points and the throughput runs date from before the live holds, the
  starter and multicast. A rerun on this release was stopped after the
  32-port model took most of the time to build on the loaded machine. The
  throughput test used to check 99.5 % only after its 500-slot drain, which
  a switch a few tenths of a percent below the load would pass over 200,000
  slots. It now also checks the cells delivered by the window end against
  99.5 % less the queue bound's share of the offered cells (2.5 % of a
  2,000-slot CI run at λ = 0.95, 0.025 % of a 200,000-slot run). The CI runs
  give 99.05 to 99.10 % at the window end. At N = 4 on the 8-port build the mean queue is 1.5 to 2 times
  the OQ model's (both targets met), against 0.9 in the older 32-port
  runs; the cause is not known.
- 32-port timing: every unit meets 2.353 ns at 32 ports in one run of
  `make synth-<unit>`. The multicast scheduler first missed it by 52 ps
  (443,211 cells), on the unbuffered net from each head's offer level to the
  grants of all 32 outputs. Its blocks are now mapped with buffered inputs
  and buffer trees, as the engine's are, which meets the period by 355 ps
  but costs 129,000 cells (29 %) of buffers. Duplicating the offer-level
  registers in the RTL would likely do it with far fewer cells and has not
  been tried. The match engine meets 2.353 ns by 139 ps
  with every block mapped without Yosys's generic ABC pass and a buffer on
  each input pin of its kept blocks, which removed the 1,712 slew
  violations of the earlier assembled run. Request aggregation meets
  2.353 ns at 32 ports (+442 ps) but takes about 1,000 cells per
  input-output pair (1,028,145 in all, a row 32,041). A pair synthesized
  alone shows where they go: about 450 cells for the eight class counts,
  their snapshot registers and selection, about 210 for the class ranking,
  about 335 for counting the matched holds of each class over eight slots,
  and about 170 for the clear test. Every class needs its own hold count for
  the request rule to stay exact, so the unit stays large. The kept blocks
  of request aggregation, the crossbar and the multicast scheduler are timed
  as Liberty models, which hide the slew inside them, and a crossbar
  read-out bit drives 32 multiplexer models through an unbuffered net with a
  214 ps slew that the models' fixed setup times do not see. One link
  between units still has logic on both sides (`syn/README.rst`): the
  engine's `late_in_free` passes through the multicast scheduler's late
  fill, now through one masked OR in each output's grant.
- The input buffer holds 23,895 flops per input at 32 ports (31,367
  before the head, tail and frontier-address arrays moved onto register-file
  macros in this release). The architecture budgets about 8,000 for the
  order counts and barriers. The order state that is read for every VOQ in
  every cycle (`enqueued`, `claimed`, `released`, `front_barrier`,
  `stale_mark` and `voq_len`, 2,816 bits each) takes 16,896 of them and must
  stay in flops in this scheme. The count is a one-off Yosys command
  (`syn/README.rst`, Input-buffer flops), not a make target.
  The new macros have about 218 ps of clock-to-output against about 50 ps
  for a flop, and the walker's pick now drives a macro's address pins. The
  32-port run above times those paths, and the buffer meets 2.353 ns with
  395 ps to spare (8 ps before, when the quarantine release pick was the
  worst path; the pick is now registered).
- Formal (`make formal`): every proof is bounded. Matching validity and
  maximality (over the requests no older matching can take, with a free
  multicast scheduler) reach 19 cycles, which checks only the first two
  matchings after a reset. The one-cell-VOQ property reaches 20 cycles. The
  order proof of the order mechanism alone reaches 12 cycles and ties off
  that unit's drain and quarantine inputs. The datapath order proof runs one
  whole input buffer (16 cells, 128-bit beats) to 20 cycles, which holds two
  tagged cells of one flow admitted and taken by consecutive matchings, the
  first read out whole and the second's first two beats. It has unicast
  cells only, no flush, no quarantine and no aborts, and it ends at the
  buffer's read-out. A second harness continues from the read-outs through
  both crossbar planes and one output queue (8 cells) to the egress read
  side, taking the read-out timing the first proves as an assumption, so no
  single run follows a cell end to end. It reaches 25 cycles, which hold
  both tagged cells read out of the output queue, and it leaves out the
  output queue's flush and bank errors. Its crossbar part is the only
  unbounded proof (k-induction). Its cover task took 2,205 s at a load
  average of about 37, past the 900 s limit, so `make formal` fails on it
  at such a load. The real multicast scheduler is
  proved to 20 cycles only with heads on two inputs in one class, which
  reaches one late fill, and the engine with it to 17 cycles, which ends
  before the first issue that carries a multicast claim. k-induction does not close on the matching or VOQ
  harnesses, and the invariants added so far and the state each induction
  step now starts from are listed in `formal/README.rst` with the run
  times.
- Mutants: m009 is killed by `csr_short_reset_p4`, m018 and m059 are waived
  with eqy equivalence proofs, and m017 and m019 left the table because they
  do not build. m016 was an equivalent width until the counter block took
  its port fields at that width instead of fixed slices, and it is now
  killed by `csr_counters_p32`. Rows whose lines are gone: m027 (a reset of
  admission's verdict flag, which is read only inside a cell), m036 (a
  reset in the starter), m049, m051 and m052 (resets of multicast-scheduler
  registers that no reader sees before they are rewritten), all taken out of
  the design because they had no effect. m014 lost its line when the credit
  pins were registered, m045 when a spent multicast head was let move on
  while its input goes down, and m031 to m039, m042 and m043 when the
  starter was split into its draw and acceptance blocks, whose own rows are
  m054 to m061. The multicast scheduler's rows m044 to m053 are killed by
  `mcast_sched_random_p4` and `mcast_sched_share_w3_p8`. Every unit's share
  is now in CI.
- CI time: the requirement is 30 minutes on 8 cores for `.ci/run` (lint,
  elab, test, coverage, formal and mutants). `make test` now runs three
  tests at 32 ports instead of 22, and `make regress` holds the other 19.
  Eight 32-port cases with no 8-port form took one in `make test`
  (`uniform_090_8c8`, `latency8`, `review_three_single_cells8` and its
  `_qps` form, `review_drain_rule8`, `perf_queue_p8_n8_l080_short` and
  `perf_tput_p8_*_short`). The 32-port model itself is still built in CI,
  and it is the long pole. Measured on the loaded shared machine with
  coverage on, its Verilator run took 433 CPU seconds, and compiling every
  20th of its 437 C++ files took 17.4 CPU seconds a file, about 127 CPU
  minutes for the model (against 62 in the last full run without coverage,
  on an earlier release). The 8-port model took 67 and 841 CPU seconds,
  against about 17 minutes in the last full run without coverage. The 32-port figure has not been split between
  coverage and the load, and a 32-port model without coverage was not
  built. The three 32-port tests were not run on this tree. With the
  32-port C++ alone near 127 CPU minutes, CI cannot reach 30 minutes on 8
  cores (CI time, under Build and test). Building the 32-port model without
  coverage, or moving its three tests to a nightly run, are the next steps.
- `mutants` run under `run.py` starts each copy's make under `timeout` in a
  process group of its own, so stopping `run.py` leaves those makes running.
- `make elab` reads the design at 16 and 4 ports. The 32-port run
  (`make elab-p32`) is not part of CI.
- The RAM wrappers have no reset, so their checkers cannot wait for one.
  They hold off for the first three cycles instead, which covers a reset
  asserted from the first cycle through the two-stage synchronizer, and a
  bench that starts later than that with random state would trip them. The
  round-robin pick's checker has no clock and judges the inputs of each
  evaluation, and `mcq_reset_sync_chk` checks the synchronizer from the
  third cycle on, as before.
- The counter check reads every counter 200 cycles after the traffic and
  reads a counter that differs again after a long wait, so a counter that
  lags its events would pass. No test of the last CI run needed the second
  read. The specification does not bound the time from an event to its
  count.
- A change of `LL_CREDITS`, `CLASS_CTRL.LOSSLESS` or a lossless class's
  `CLASS_ENABLE` bit while a port that carries the class is up is left
  undefined by the specification (software disables the ports first), and
  the design does not detect it.
- Rules of the specification without a test at the pins: an error that
  arrives in the cycle of its clear, the lowest port logged when two ports
  report in one cycle, the high half of the counter holding register
  (counters never pass 2^32 in simulation), `MCAST_WEIGHT` lowered in
  mid-rotation, and `TX_CREDITS` or `PORT_UP_MIN` changed at run time.
- The admission audit judges every cell on the counts of its sample cycle,
  but the pins do not show when a matching takes a cell or when its buffer
  is freed. An admission above the threshold is therefore caught only while
  a test holds the class with a zero `OQ_LIMIT`, and the sample cycle and
  `ADMIT_FREE_DELAY` of the specification are checked only through the
  order of the verdicts of one input, not cycle by cycle.
