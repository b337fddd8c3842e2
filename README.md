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

- Unicast and multicast switching on all 32 ports in eight classes, with the
  header and payload passed unchanged. A multicast cell is copied to every
  output of its fanout that is up, and its fanout splits across matchings as
  outputs become free, so a back-pressured output never holds up the other
  copies.
- Order per input, output and class for unicast and multicast together. Each
  input counts multicast enqueues and claims per class and output, a unicast
  cell carries the enqueue count as its barrier, and a release walker moves
  cells into the schedulable counts once their barrier is reached. A cell one
  claim short of its barrier, behind a multicast head that still names its
  output, is released conditionally, and the engine takes it only after an
  older matching has claimed that head. The multicast head is hidden for an
  output while older unicast cells of that VOQ can still leave.
- Receive framing with resynchronization, header CRC-16, class mapping, and
  every drop of the error table counted per port or per port and class.
- Dynamic-threshold admission for lossy classes, per-class lossless reserves
  with credit advertisement and return on `rx_credit_*`, and `port_up` with a
  programmable minimum low time.
- Input buffers of 1,024 cells in four banks, with SECDED on data and link
  pointers, a free list behind a bump allocator, two dequeues per slot,
  multicast heads per class and reference counts for multicast read-outs.
- Request aggregation with saturating schedulable counts, and a matching
  engine with a round-robin or queue-proportional starter, four pipelined
  iSLIP iterations behind a priority filter, an iteration budget of 1 to 4,
  and a wavefront completion pass that makes every issued matching maximal.
  Eight matchings are in flight, and a younger matching may request a pair
  that an older one holds, masked live while the older holds outnumber the
  pair's cells. A conditional pair unmasked after the completion pass gets a
  unicast accept step in the late fill.
- A multicast scheduler with one offer per input per matching, early
  allocation with a shared pointer per level and a weighted turn against
  unicast (`SCHED_CTRL.MCAST_WEIGHT`), and a late fill after the completion
  pass that leaves no free output next to a visible offer.
- Two crossbar planes with fixed latency, output queues of 256 cells with
  back-pressure headroom, SECDED checked on all four beats before a cell is
  sent, strict priority plus DWRR, downstream credits and rate pacing from 25
  to 200 Gb/s.
- Port disable at run time as a sequence (mask, drain of the matchings in
  flight, flush, `PORT_STATUS.DISABLED`), with every discarded cell and every
  multicast copy lost to a port that is down counted in `FLUSH_DROPS` and the
  lossless credits of freed buffers returned.
- Link-pointer quarantine. A double-bit error in a next pointer freezes that
  queue alone, matches in flight read out empty and poisoned, and a
  background walk over the owner tags frees its buffers, counts them and
  returns their lossless credits. Lost free-list addresses are absorbed by
  spare buffers and return when the input is re-initialized by a disable.
- APB4 registers, 48-bit counters fed by per-counter accumulators (an event
  is in every read started 32 cycles after it at the pins), interrupts, and
  error logs of the first corrected and uncorrectable error per source.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, eqy,
Verible, g++ and Python 3, and for layout the OpenROAD flow with ASAP7
(`FLOW_HOME`) and Icarus Verilog. CI runs `bash .ci/run`, which installs any
missing Debian package and runs three steps, each with one job slot per core:
`make test lint elab` in one set of slots, then `make coverage`, and last
`make formal mutants` in one set of slots.

| Target | What it runs | In CI |
| --- | --- | --- |
| `lint` | a file-list check (every file listed once, every design module instantiated), then Verilator `-Wall` and slang at 32 and 4 ports and on the ASAP7 macro path; waivers with their reasons in `rtl/lint/verilator_waivers.vlt` | yes |
| `test` | every unit bench (`dv/unit/*/test.mk`) and the top-level tests declared with `mcq_top_test` (`dv/top/test.mk`), fixed seeds, assertions on; at 32 ports the specification's corner cases at full size, one random mix and the mixed-flow throughput runs | yes |
| `elab` | Yosys at 16 and 4 ports, failing on a latch, a loop, or an undriven or multiply driven net (`elab-p32` for the full size) | yes |
| `formal` | SymbiYosys proofs at four ports, each with a time limit (`formal/README.rst`) | yes |
| `coverage` | line and branch coverage of the shipped RTL and the count of every cover property, from the data of the `test` runs (`dv/coverage/README.rst`) | yes |
| `mutants` | the deliberate test-bug table `dv/mutants/mutants.tsv` | yes |
| `regress` | the other 32-port top-level tests (`mcq_regress_test`), run before a release | no |
| `perf` | full-length queue and throughput runs and the latency of every pair | no |
| `synth` | Yosys and OpenSTA timing of every unit at 32 ports on ASAP7, the units in parallel within the machine's memory (`syn/README.rst`) | no |
| `pnr` | OpenROAD layout of every unit in parallel within the machine's memory, sign-off of each (routing, DRC, setup and hold at both corners, clock, port delays) and `gate-sim`, failing on any miss (`syn/pnr/README.rst`) | no |
| `gate-sim` | the gate-level test of the 4-port top in Icarus from unknown state (`syn/pnr/README.rst`) | no |

A test that misses a performance figure because of a known design problem
is listed in `dv/known_failing.txt`, with the figures it may miss and a
reason (`review_mixed_sequence figure=delivered_share,saturated_rate # ...`).
Such a test checks its figures after every other check and prints each one
that falls short as an error line of its own (`ERROR figure saturated_rate:
0.8160 below 0.9950`). `dv/run_test.sh` records the first error line of every
run. A listed test that fails is accepted only when that line is a shortfall
of a named figure and every figure that fell short is named. Any other first
error, a crash, a time-out or a missing result fails the target, and a listed
test that passes is reported. Every bound checker holds its assertions off
until it has seen its reset, and every testbench then fails on the first
assertion that fires. The testbench is described in `dv/top/README.rst`.

## Measured results

The figures below were measured on the RTL of this release, except where a
row names another commit.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Zero-load latency, last beat in to first beat out | at most 80 cycles | 39 to 40 cycles (mean 39.41) over all 64 pairs of the 8-port build | `test` (`latency8`) |
| Mean total queue, 32 ports, N = 32, λ = 0.5, 0.8, 0.9, 50,000 slots, round-robin (at commit 3a10ef5, before the change to pending holds) | at most 80, 320, 720 and 5 × OQ | 6.57, 41.26, 111.28 cells (1.00, 1.02, 1.02 × OQ) | `perf` (`perf_queue_n32_l050`, `_l080`, `_l090`) |
| Mean total queue, 8-port build, N = 4, λ = 0.5, 0.8, 0.9, 50,000 slots, round-robin (at commit 3a10ef5) | at most 10, 40, 90 and 5 × OQ | 0.71, 4.16, 10.72 cells (1.12, 1.08, 1.05 × OQ) | `perf` (`perf_queue_p8_n4_l050`, `_l080`, `_l090`) |
| Mean total queue, 32 ports, N = 4 (first ports, and ports 3, 11, 18, 30), λ = 0.5, 0.8, 0.9, 50,000 slots, round-robin (at commit 3a10ef5) | at most 10, 40, 90 and 5 × OQ | first: 0.70, 4.00, 10.31 cells (1.11, 1.09, 1.05 × OQ); scattered: 0.70, 3.96, 10.48 (1.11, 1.08, 1.05 × OQ) | `perf` (`perf_queue_n4_l0*`, `perf_queue_n4_l0*_scatter`) |
| The same, first four ports, queue-proportional starter, λ = 0.5, 0.8 (at commit 3a10ef5) | at most 10, 40 and 5 × OQ | 0.71, 4.22 cells (1.11, 1.09 × OQ) | `perf` (`perf_queue_n4_l050_qps`, `_l080_qps`) |
| Zero-load latency of all 1,024 pairs, 32 ports (at commit 3a10ef5) | at most 80 cycles | 39 to 40 cycles, mean 39.49 | `perf` (`latency_all_pairs`) |
| One input alternating unicast and multicast cells to one output, 8-port build, round-robin and queue-proportional starters | at least 99.5 % of a 0.95 load delivered, and a saturated rate of at least 99.5 % of the line rate | round-robin: 100 % of a 0.95 load delivered within 100 slots of the window's end, 0.9988 of the line rate saturated; queue-proportional: 100 % and 0.9988 | `test` (`review_mcast_alternate`, `review_mixed_qps`) |
| One input repeating U, M {5}, U (sequence) or M {5}, M {5, 6}, M {5}, U (head advance) to output 5, 8-port build, every port at 200 Gb/s (`RATE_INC` 15059, one cell per 4.352 cycles), one lossless class, round-robin starter | at least 99.5 % of a 0.95 load offered over 2,500 slots delivered within 100 slots after the window, and a saturated rate of at least 99.5 % of the line rate | sequence: 88.7 % delivered, 0.816 of the line rate saturated; head advance: 86.8 % and 0.791 (missed) | `test` (`review_mixed_sequence`, `review_mixed_head_advance`) |
| Throughput, 32 ports, λ = 0.95, 2,000 slots, diagonal with 25 % and 50 % multicast, hot spot with 25 % | at least 99.5 % | 100 % of the offered copies after the drain in all three; by the window end 99.1 % and 98.9 % for the 25 % mixes, and 92.2 % for the 50 % diagonal, which fails the window-end check (missed) | `test` (`perf_tput_*_mc*_short`) |
| Multicast share at one saturated output, `MCAST_WEIGHT` 0, 1, 3 | 0, 1/2, 3/4 | 0.0000, 0.5000, 0.7500 | `test` (`mcast_weight`) |
| Other outputs while all inputs send to one output held at zero credits, 8 ports | keep their throughput | at worst 99.72 % of their offered load, no lossless drop | `test` (`lossless_hotspot_stall8`) |
| DWRR shares, quanta 1:2:3:4 | configured shares | 0.100, 0.200, 0.300, 0.400 | `test` (`classes`) |
| Pacing at 25, 100, 200 Gb/s | configured rate | 24.99, 100.02, 200.01 Gb/s | `test` (`pacing`) |
| Line coverage of the shipped RTL | at least 90 % | 724 of 724 points (100 %) over the 193 test runs that write coverage data; continuous assignments are not measured | `coverage` |
| Branch coverage of the shipped RTL | at least 90 % | 1,030 of 1,036 points (99.4 %) over the same runs | `coverage` |
| Cover properties (the test plan's points and the checkers' own) | every point hit | all 69 hit (`dv/coverage/README.rst` lists the test plan's points and the case each stands for) | `coverage` |
| Deliberate test bugs | killed, or waived with an equivalence proof | 46 killed, 2 waived with eqy proofs, 5 surviving and listed in `dv/mutants/known_surviving.txt` (missed, known issues) | `mutants` |
| Time of `.ci/run`, 8 cores | at most 30 minutes | missed: 31.2 minutes (1,874 s) in CI's own run of a tree with the same RTL and testbench behaviour; 29.8 minutes (1,785 s) of wall time on a clean clone with an empty HOME on an otherwise idle machine, where from the CPU time it recorded `.ci/times.py` schedules it at about 28.0 minutes on 8 quiet cores (lint, elab and test 18.8, coverage 0.0, formal and mutants 9.2) | `.ci/run` |

Unit synthesis at 32 ports, ASAP7 RVT slow corner, 2.353 ns, before layout,
with 20 % of the period as input and output delay (`make synth-<unit>`;
`syn/README.rst` gives the timing models and the input groups used for the
largest units). Rows marked "RTL unchanged" are units that this release does
not change, measured on the previous release.

| Unit | Worst setup slack | Cells | Flops | RAM macros |
| --- | --- | --- | --- | --- |
| `mcq_ingress_port` | +1565 ps | 4,693 | 1,168 | 0 |
| `mcq_admission` | +825 ps | 3,623 | 384 | 0 |
| `mcq_ingress_buffer` | +260.4 ps (133 pins over the slew limit, 33 over the capacitance limit) | 263,779 | 28,608 | 83 |
| `mcq_request_agg` | +288.0 ps (rows timed as Liberty models) | 1,702,498 | 91,267 | 0 |
| `mcq_match_engine` | −49.0 ps (missed; store, claims, iteration, completion and starter blocks timed as Liberty models) | 1,608,899 | 148,991 | 0 |
| `mcq_mcast_sched` | +263.2 ps (heads and grants timed as Liberty models; 22 pins over the slew limit and 9 over the capacitance limit) | 826,683 | 54,710 | 0 |
| `mcq_crossbar` | +1530 ps (multiplexers timed as a Liberty model; RTL unchanged) | 1,807,672 | 34,826 | 0 |
| `mcq_output_queue` | +967 ps (RTL unchanged) | 49,127 | 7,238 | 12 |
| `mcq_egress_sched` | +809 ps (RTL unchanged) | 7,729 | 1,248 | 0 |
| `mcq_csr` | +709.8 ps (46 pins over the slew limit) | 163,323 | 29,817 | 18 |

`make flops-ingress` counts 28,647 flops per input buffer before
optimization, against the architecture's budget of about 8,000.

Layout with the stock OpenROAD flow on ASAP7 at 2.353 ns, unit by unit from
one `config.mk` and one SDC (`make pnr-<unit>`, `syn/pnr/README.rst`).
Registered outputs drive their pins without a port buffer.

| Unit | Ports | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mcq_ingress_port` | 32 | 7,005 | +19.5 ps | +10.2 ps | +85.2 ps | +7.7 ps | 0 | 0 | pass |
| `mcq_admission` | 32 | 4,950 | +18.7 ps | +21.0 ps | +88.2 ps | +8.6 ps | 0 | 0 | pass (at 25 % utilization; 2 DRC violations left at 30 %) |
| `mcq_egress_sched` | 32 | 10,296 | +21.9 ps | +18.6 ps | +89.8 ps | +6.1 ps | 0 | 0 | pass |
| `mcq_crossbar` | 4 | | +16.3 ps after global routing | | | | | | not routed: detailed routing ran out of memory at 11.4 GB |
| `mcq_mcast_sched` | 4 | 24,054 | +16.5 ps | +15.8 ps | +88.3 ps | +7.4 ps | 0 | 0 | pass |
| `mcq_match_engine` | 4 | 29,165 after synthesis | −4.94 ps after global routing | none below 0 after global routing | | +18.7 ps after global routing | | | not routed: detailed routing killed for memory at 7.3 GB, second detailed routing not finished; fails on registered outputs, worst `hold_class` (RTL at commit 90d5748) |
| `mcq_csr` | 4 | | +3.7 ps after global routing | +9.3 ps (BC) after global routing | | | | | not routed: detailed routing was killed for lack of memory in its first iteration |

The input buffer and request aggregation at 4 ports and the output queue at
32 ports have not been laid out, and neither has the top, so nothing places
the reset register of each unit beside it or times the wire from the reset
synchronizer to those registers, or to the register block's
`csr_next_rst_n`, which is the synchronizer output itself. The first three
rows were laid out on this RTL and the current flow, with the sign-off step
that also checks the clock and that every port but `clk` has a minimum and a
maximum delay. The other rows come from runs before that step and were not
rerun.

The gate-level test (`make gate-sim`) ran the synthesized 4-port top of the
current RTL (650,360 cells, 84,441 flops) in Icarus Verilog from unknown
state, with both resets held for 67 cycles, and passed: every control output
was known from the sixth cycle of reset, and twelve unicast cells left
unchanged and in order. `make gate-rtl` runs the same bench on the RTL.

## Known issues

- Two mixed flows still run below the line rate, with every cell in order:
  `review_mixed_sequence` (U, M {5}, U from input 0 to output 5, repeated) at
  0.816 of the line rate saturated and 88.7 % of a 0.95 load delivered, and
  `review_mixed_head_advance` (M {5}, M {5, 6}, M {5}, U from input 0,
  repeated) at 0.791 and 86.8 %. Both run on the 8-port build with every port
  at 200 Gb/s (`RATE_INC` 15059, so the line rate is one cell per 4.352
  cycles), one lossless class and the round-robin starter. The load is offered
  per 4.352-cycle slot over 2,500 slots, and a copy for output 5 counts as
  delivered when it leaves within 100 slots after the window. The saturated
  rate is taken over 4,000 cycles with the input kept backlogged. Measured
  against one cell per four cycles, or with the load offered per four cycles,
  the same flows give other figures. A trace of the first shows that a
  snapshot count kept as "two or more" holds the flow at 16 cycles per three
  cells
  (`doc/design_review.rst`, after row 36); counting up to three was not
  tried. On 32 ports the diagonal pattern with 50 % multicast cells delivers every copy after the drain but only 92.2 % of a 0.95 load by the end of a 2,000-slot window (`perf_tput_diagonal_mc50_short`), and the same mix on 8 ports (`perf_tput_diagonal_mc50_p8`) delivers 93.0 % after the drain and 92.7 % by the window end.
- The match engine misses 2.353 ns at 32 ports by 49.0 ps in unit
  synthesis (`make synth-mcq_match_engine`, with the registered holds). The
  late-fill unicast step is off the worst path, which now runs from the slot
  state through the accept step of an iteration bank into the next slot
  state that the registered holds decode (`syn/README.rst`).
- The input buffer has 28,647 flops per input (`make flops-ingress`), 3.6
  times the architecture's budget; 4,638 of them are the order unit's
  conditional groups. Its synthesis and that of the multicast scheduler leave
  nets over the slew and capacitance limits that reach every head or queue
  in the cycle they arrive, which layout must buffer.
- `make perf` at 32 ports: the queue runs at N = 32 and at N = 4 (first and
  scattered ports) and `latency_all_pairs` were measured on the build
  without checkers (`top32_perf`), at commit 3a10ef5, before the change to
  pending holds. Not measured: the queue runs at N = 8 and 16, the rest of
  the queue-proportional runs, every 200,000-slot throughput run (about 75
  CPU minutes each, unicast and with multicast) and the range runs. The 8-port figures of the previous
  release leave the table. The OQ model paces its outputs with the
  specification's accumulator, which the specification does not say
  saturates before or after a cell pays; the model saturates after.
- Formal (`formal/README.rst`): the one-cell-VOQ property holds for every
  matching by two proofs joined by hand (the engine's stage proof and
  request aggregation against a stand-in engine that restates it), not by
  one proof of both units. The order proofs are bounded: `order_flight_bmc`
  reaches 18 cycles, the first with eight matchings in flight, on two
  outputs, two classes and three buffer addresses, and its cover of a full
  pipeline is reached only outside `make formal`. Drain, quarantine and
  reclaim are tied off in the order harness. With the real multicast
  scheduler, matching validity and maximality hold for the first matching
  after reset only.
- Surviving deliberate test bugs, listed in
  `dv/mutants/known_surviving.txt`: m063, m065, m071 and m072 are equivalent
  by reasoning (m065 also by eqy; the others cannot be read by eqy through
  their interface ports), and m064 sits on the order unit's held walker
  read, which no test reaches because the walker's pick avoids the cycles in
  which its read would be refused. That path may be unreachable; it has no
  cover property.
- Cover properties of the starter and the iteration budget read the settings
  that the checker rebuilds for each snapshot, not the engine's own. The
  flush covers do not see the cells of matchings already in flight. The
  engine's checker counts its covers only from the 8-port top-level runs,
  because the engine bench writes no coverage data.
- Layout (`make pnr`): the ingress port, admission and the egress
  scheduler pass at 32 ports. At 4 ports the match engine (commit 90d5748,
  with registered holds) has −4.94 ps after global routing, on 114
  endpoints at the slow corner. Every failing endpoint is a registered
  output: with placement parasitics 108 of 125 are `hold_class`, whose flop
  also drives the engine's own claim and issue logic, and the rest miss by
  less than 1 ps. Synthesis merged six of the eight `hold_valid` port flops
  with their internal twins, and would merge a port copy of the class flops
  the same way. The register block meets timing after global
  routing (+3.7 ps setup on the registered `cfg_glb`, so little margin for
  the routed parasitics), the
  crossbar's detailed routing ran out of memory after a clean global route
  (+16.3 ps, three attempts). The multicast scheduler passes at 4 ports. The
  input buffer and request aggregation at 4 ports and the output queue have
  not been laid out. Hold slack at the fast corner is thin
  (+6.1 to +8.6 ps) on inputs that may change at the clock edge. The macros
  have one Liberty file, so the fast corner times them at the slow corner's
  speed.
- Register timing (`doc/interface.rst`, Register timing) is checked at the
  pins except for the pointer-error rows, whose read is internal, the
  earliest cycle of the poison-drop counters, and multicast or empty poisoned
  read-outs, which have no bound at the pins. Counters of pin events keep
  the 32-cycle rule with no earliest cycle. The holding register past 2^32
  is proved on the counter block at 4 ports (`formal/csr`), not on the event
  registers around it.
- A port disable reports `PORT_STATUS.DISABLED` 292 cycles after the write
  in `port_disable_full8`, with 563 cells discarded, and the time was not
  broken down by step. During a flush one matching in eight carries no
  unicast request at any input. The order checker takes a dequeue in the
  cycle after a VOQ's drain ends as a drain, because a drain picked in the
  cycle the input's own flush starts reaches the order unit one cycle late.
- The admission audit judges every cell on the counts of its sample cycle,
  but the pins do not show when a matching takes a cell or a buffer is
  freed, so an admission above the threshold is caught only while a test
  holds the class with a zero `OQ_LIMIT`.
- A change of `LL_CREDITS`, `CLASS_CTRL.LOSSLESS` or a lossless class's
  `CLASS_ENABLE` bit while a port that carries the class is up is left
  undefined by the specification and is not detected.
- The RAM wrappers have no reset, so their checkers hold off for the first
  four cycles instead of waiting for a reset.
- Every unit has its own reset register in `mcq_top`, but the reset pin of
  admission is that register ANDed with the input buffer's re-initialization
  flop, so one gate sits between a flop and that pin.
- The specification does not say what becomes of a unicast cell whose output
  goes down after its first beat and is up again by its last. In
  `arrival_unicast_flap` the disable sequence waited for the cell, so idle
  cycles that a sender leaves inside a cell can lengthen step 3 of a disable,
  which the specification's step lengths do not include.
- The assertion that the low-time count of `port_up` is never unknown after
  a long register reset runs only in Verilator, which has no unknown values.
  The gate-level test from unknown state is what shows it.
- The stress tests with bit flips (`stress_*_8p` with `+ecc=1`) aim each
  flip at an input that the model says holds cells, judged from the
  lossless credits it still owes, which is not proof that a cell is stored
  there. The link RAM is chosen only when two cells must share a queue, and
  in the runs of `make test` it never is, so these tests no longer correct
  link pointers (the directed ECC tests still do). The waits change the
  event mix, and `stress_all_8p` draws no core reset.
- `dv/known_failing.txt` accepts only a shortfall of named performance
  figures. A test that fails in any other way fails the target, even when it
  is a new test for a known fault.
- CI misses its aim of 30 minutes on 8 cores: CI's own run took 31.2
  minutes (1,874 s), and a rehearsal of a tree with the same RTL and
  testbench behaviour on an idle machine 29.8 minutes. The 32-port model
  takes about 60 CPU minutes to verilate and compile, and the proofs about
  36 CPU minutes. On a machine that also runs layout, `make elab` at 16
  ports and the layout together can exhaust the memory.
- `make elab` reads the design at 16 and 4 ports; `make elab-p32` is not in
  CI. Stopping `dv/mutants/run.py` leaves the makes of its copies running.
