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
top-level tests of `make test` (8-port and 32-port builds):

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
  count in one event per class.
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
| `mutants` | the deliberate test-bug table in `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/units_in_ci.txt` (common, sched, output, top, csr) |
| `perf` | the full-length queue and throughput runs and the latency of every pair, outside CI |
| `synth` | Yosys synthesis and OpenSTA timing of every unit at 32 ports, RAMs on the ASAP7 macros, outside CI |
| `formal` | SymbiYosys proofs at four ports (`formal/README.rst`), outside CI |

CI runs `bash .ci/run`, which checks the tools, installs any missing Debian
package, and runs `make -j$(nproc) test lint elab` and then
`make -j$(nproc) mutants`. Verilator writes split C++ that is compiled in the
job slots of the calling make, every model configuration is built once for
all its tests, and Verilator's run-time library is compiled once and linked
into every model. The mutant stage reruns its catching tests on the models
that `make test` built and compiles the mutated copies in the same job slots.
A test that fails because of a known design problem is listed in
`dv/known_failing.txt`. It still runs and is reported, and it does not fail
the target.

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
The request-aggregator bench never flushes and never issues, so a fault that
stops the flush from clearing the counts passes `request_agg_drain_p8`.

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

## Measured results

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Zero-load latency, last beat in to first beat out | at most 80 cycles | 38 to 44 cycles over all 1,024 pairs | `test` (`latency`, one pair in seven) and `perf` (`latency_all_pairs`) |
| Mean total queue, uniform Bernoulli unicast, N = 4, 8, 16, 32 at λ = 0.5, 0.8, 0.9, 50,000 slots | at most 5Nλ/(2(1−λ)) and 5 × OQ | met at all 12 points, 0.89 to 1.11 × the OQ model (N = 32: 8.5, 46.8 and 117.2 cells against bounds of 80, 320 and 720), measured before the live holds and the multicast order mechanism were added | `perf` (`perf_queue_n*`) |
| Mean total queue, N = 8, λ = 0.9, 50,000 slots on the 8-port build, round-robin and queue-proportional starter | at most 180 and 5 × OQ | 28.83 and 27.89 cells (1.03 and 1.00 × the OQ model fed the same arrivals) | `perf` (`perf_queue_p8_n8_l090`, `perf_queue_p8_n8_l090_qps`) |
| Mean total queue, N = 4, λ = 0.8 and 0.9, 50,000 slots on the 8-port build, round-robin | at most 40 and 90, and 5 × OQ | 10.11 and 18.13 cells (2.02 and 1.48 × the OQ model) | `perf` (`perf_queue_p8_n4_l080`, `perf_queue_p8_n4_l090`) |
| Mean total queue, N = 32, λ = 0.9, 2,000 slots, round-robin and queue-proportional starter | at most 720 and 5 × OQ | 115.87 and 117.08 cells (the OQ model fed the same arrivals gives 128.32 and 129.56) | `test` (`perf_queue_n32_l090_short`, `perf_queue_n32_l090_short_qps`) |
| Mean total queue, N = 8, λ = 0.9, 2,000 slots, round-robin and queue-proportional starter | at most 180 and 5 × OQ | 28.29 and 27.74 cells (OQ model 27.67) | `test`-style runs of `perf_queue` at 8 ports |
| Delivered throughput, λ = 0.95, 200,000 slots, uniform, diagonal and hot-spot | at least 99.5 %, no lossless drop | 100 % of about 6.08 million cells on each pattern after the drain, no lossless drop, measured before this release's scheduler changes | `perf` (`perf_tput_*`) |
| Single cells of one input for three outputs | one per matching (2 cycles) | 2.52 cycles apart on average at 32 ports, worst 5.25 (round-robin); 2.97 at 8 ports, 2.50 with the starter | `test` (`review_three_single_cells`) |
| Multicast share at one saturated output, `MCAST_WEIGHT` 0, 1, 3 | 0, 1/2, 3/4 (doc/interface.rst, Multicast) | 0.0000, 0.5000, 0.7502 | `test` (`mcast_weight`) |
| Multicast to every port with half the outputs back-pressured, 8 ports | free half served at once | copies to the free half 36 cycles after arrival, unicast to the free half at 99.9 % of its arrival rate | `test` (`mcast_half_blocked`) |
| Unicast and multicast alternating on one output | near line rate | 0.54 of the line rate at load 0.95, 59.8 % of the offered load delivered (missed, see Known issues) | `test` (`review_mcast_alternate`) |
| Other outputs while all inputs send to one output whose downstream credits are held at zero | keep their throughput | at worst 98.63 % of offered load (32 ports), 99.71 % (8 ports), no lossless drop, stalled cells drain in order | `test` (`lossless_hotspot_stall`, `lossless_hotspot_stall8`) |
| DWRR shares, quanta 1:2:3:4 | configured shares | 0.100, 0.200, 0.300, 0.400 | `test` (`classes`) |
| Pacing at 25, 100, 200 Gb/s | configured rate | 24.99, 100.02, 200.01 Gb/s | `test` (`pacing`) |
| Simulation speed of the 32-port model | none | about 104 cycles per CPU second with multicast, the flush and quarantine and their checkers (430 before multicast), measured on a loaded machine | `test` (`sim_speed`) |

Unit synthesis, ASAP7 RVT slow corner, 2.353 ns, before layout, with 20 % of
the period as input and output delay on unit ports. The top is timed unit by
unit. `syn/README.rst` lists which unit ports are registered on each side and
the links with logic on both sides, with their figures.

The 32-port figures (`make synth`) are from the last full-size runs. The
input-buffer row predates the multicast and order logic, and the engine row
predates this release's scheduler changes. The request-aggregation row is
read from its timing report, with the boundary report still running. The crossbar row
is from this release, read from its timing report: the run was stopped in its
per-port boundary report after about 40 minutes, so `make synth` has no
summary line for it, and the boundary report now takes one search per bus.
Its OpenSTA run held 1.2 GB when stopped. The multicast scheduler has no
32-port figure.

| Unit | Worst setup slack | Cells | Flops | RAM macros |
| --- | --- | --- | --- | --- |
| `mcq_ingress_port` | +1613 ps | 4,565 | 1,168 | 0 |
| `mcq_admission` | +841 ps | 3,614 | 372 | 0 |
| `mcq_ingress_buffer` | +759 ps | 90,701 | 12,824 | 72 |
| `mcq_crossbar` | +1530 ps | 1,807,672 | 34,826 | 0 |
| `mcq_output_queue` | +967 ps (this release) | 49,127 | 7,238 | 12 |
| `mcq_egress_sched` | +810 ps | 7,667 | 1,241 | 0 |
| `mcq_csr` | +722 ps (this release, 1.4 GB peak) | 138,853 | 27,121 | 18 |
| `mcq_match_engine` | +576 ps (before the live holds and the starter) | 502,681 | | |
| `mcq_request_agg` | +442 ps (this release, rows timed as a Liberty model) | 1,028,145 | 57,475 | 0 |

The same flow on this release at 8 ports (`make synth SYNTH_PORTS=8`), which
is not a substitute for the 32-port figures. The crossbar's figure is timed
with its output multiplexer as a timing model (`syn/README.rst`). The
admission, multicast, egress and CSR rows are after the registered port
state and the late gating of the multicast grants.

| Unit | Worst setup slack | Cells | Flops | RAM macros |
| --- | --- | --- | --- | --- |
| `mcq_ingress_port` | +1607 ps | 3,399 | 1,118 | 0 |
| `mcq_admission` | +878 ps | 3,576 | 364 | 0 |
| `mcq_ingress_buffer` | +535 ps | 87,619 | 9,768 | 76 |
| `mcq_mcast_sched` | +427 ps | 33,231 | 4,223 | 0 |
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
- Two stress tests count one flush drop too many in one class:
  `stress_disable_8p` (class 2, 91 against at most 90, when ports 3, 0, 6
  and 4 are disabled together) and `stress_ecc_8p` (class 1, 74 against 73).
  The per-port counts are each within their bounds, so the pins do not name
  the cell. Suspects, reasoned and not traced: a multicast cell of a disabled
  input counted both for a removed copy and by the input's clear, or a
  multicast cell whose last copy was read out during the drain.
- Cells queued before a disable of their output can leave that output after
  the port comes back up (`stress_all_flap_8p`).
  doc/interface.rst (Multicast) says that a copy for a port that went down stays
  lost. We take these to be multicast cells that were behind the head of
  their queue at the disable, because the scheduler removes a down port only
  from heads, and by the time such a cell reaches the head the port is up
  again. This is reasoned from the pins, not traced. The fix we intend keeps
  a mark per class and output of the multicast cells queued at the disable
  and removes the output from each of them at the head; it is not in this
  release.
- The input buffer still writes its banks in the cycle a beat is placed, so
  its worst path at 8 ports runs from the admission verdict to the bank
  write enables. A version that registers the bank write had 479 ps of
  slack at 8 ports but failed `ingress_buffer_random_p8` (a schedulable count
  of 13 against 15 queued cells), so it is not in the design.
- Unicast and multicast cells alternating on one output reach 0.54 of the
  line rate (59.8 % of a 0.95 load delivered), against the review's target
  of the offered load (`review_mcast_alternate`). Two attempts were made
  (0.39, then 0.54 with early claims behind firm unicast matches). Each pair
  still costs about 16 cycles: the next unicast cell is released only after
  the claim, and the release walker waits for the link read port behind the
  head pop. Letting the walker go ahead of the pop, or a speculative release
  masked live until the claim, are the next steps.
- With the queue-proportional starter, the single cells of one input for
  three outputs leave 4.09 cycles apart on average at 32 ports (worst
  22.75), above the limit of 4 in `review_three_single_cells_qps`.
  Round-robin gives 2.52 at 32 ports. It does not show at 16 ports (3.11
  with the starter, 2.85 round-robin) or in the engine bench at 32 ports, and
  the two tests draw different inputs and outputs from their seeds, so the
  cause is not yet known.
- The 32-port queue and throughput figures of `make perf` were measured
  before the live holds, the starter and multicast were added and have not
  been measured again: the 32-port model did not get built on the shared
  machine. The queue-proportional figure at N = 32 and λ = 0.9 is not
  measured. At N = 4 on the 8-port build the mean queue is 1.5 to 2 times
  the OQ model's (both targets met), against 0.9 in the older 32-port
  runs; the cause is not known.
- 32-port timing is missing for the multicast scheduler, the input buffer
  with its multicast, order, flush and quarantine logic (about 14,000 flops
  per input, above the architecture's 8,000), and, for this release, the
  egress, admission and ingress port. The match engine's 32-port run was
  still mapping the queue-proportional starter after two hours. Request
  aggregation meets 2.353 ns at 32 ports (+442 ps) but takes about 1,000
  cells per input-output pair (1,028,145 in all, a row 32,041). A pair synthesized alone
  shows where they go: about 450 cells for the eight class counts, their
  snapshot registers and selection, about 210 for the class ranking, about
  335 for counting the matched holds of each class over eight slots, and
  about 170 for the clear test. Every class needs its own hold count for the
  request rule to stay exact, so the unit stays large. Two links between
  units still have logic on both sides (`syn/README.rst`): the engine's
  `late_in_free` passes through the multicast scheduler's late fill (about
  1 ns at 8 ports), and the input buffer's free path into admission
  (`free_epoch` 1,089 ps at 8 ports against admission's 964 ps).
- Formal (`make formal`): every proof is bounded. Matching validity and
  maximality (over the requests no older matching can take, with a free
  multicast scheduler) reach 19 cycles, which checks only the first two
  matchings after a reset. The one-cell-VOQ property reaches 20 cycles. The
  order proof covers only the order mechanism of one input (12 cycles), not
  the datapath from input buffer to output queue, and it ties off that
  unit's drain and quarantine inputs. The real multicast scheduler is
  proved to 20 cycles only with heads on two inputs in one class, which
  reaches one late fill, and the engine with it to 17 cycles, which ends
  before the first issue that carries a multicast claim. k-induction does not close on the matching or VOQ
  harnesses, and the invariants added so far and the state each induction
  step now starts from are listed in `formal/README.rst` with the run
  times.
- Mutants: m009 is killed by `csr_short_reset_p4`, m016 and m018 are waived
  with eqy equivalence proofs, and m017 and m019 left the table because they
  do not build. m027 in admission is equivalent but over the two-waiver
  limit, so the ingress share stays out of CI. The starter's rows m031 to
  m043 are killed by the engine bench, except m036, whose line (a reset that
  had no effect) was taken out of the design.
- CI time: the last full run of a clean clone scheduled lint, elab and
  test at about 39 minutes on 8 quiet cores against the aim of 15, and CI at
  about 176 minutes on 2 cores including the mutants against the limit of
  two hours (Build and test). The 32-port model costs most of it: 69 CPU
  minutes of C++ and 115 CPU minutes of tests. A profile of the 32-port model is still needed to find where its
  cycles go. The next candidates are the per-VOQ scans of the ingress order
  checker, which grow with the square of the port count, and the two
  assertion-control calls per assertion and cycle.
- `make elab` reads the design at 16 and 4 ports. The 32-port run
  (`make elab-p32`) is not part of CI.
- The bound checkers are not gated until the first reset has acted, so they
  report failures on the random state of the first two cycles. The top-level
  testbench counts those and fails only on assertions after the reset.
- The lossy admission audit allows 16 cycles for the sampling point that the
  specification leaves open, and multicast cells are not audited.
