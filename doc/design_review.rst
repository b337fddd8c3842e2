Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. Each row is a case that broke the
plan, worked through step by step, with the fix that is now in the
architecture and the test or run that covers it. The test column names the
test in ``make test`` (or another make target) that shows the case, or says
that the covering test is not in place yet.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - 1
     - In queue-proportional mode, matching m+1 proposes a one-cell VOQ that
       matching m already took, because the starter read the buffer's queue
       lengths. Both issue it. The starter can also pick a back-pressured
       output and leaves the pair without a class.
     - high
     - A starter proposal that is not a request of the snapshot is dropped,
       and a kept one takes the snapshot's class. Validity requires every
       matched pair to be a snapshot request.
     - Unit tests ``match_engine_*`` run both starter modes against the
       cycle model, and the engine checker asserts that every starter pair
       is a request of its snapshot, unmasked when taken. Top tests
       ``review_one_cell_voq_qps`` and ``review_three_single_cells_qps``
       (single-cell VOQs, each requested by several matchings in flight),
       ``sched_mode_change8`` (starter and budget changed under traffic).
       A full output queue is not combined with the starter in a test.
       Mutants m031 to m043 put one fault each on a line of the starter.
       The engine bench kills all of them (``match_engine_random_p4``, and
       ``match_engine_reset_p4`` for m042) except m036, which left the table
       (``dv/mutants/README.rst``).
   * - 2
     - Every request reserved its pair for the whole 16-cycle flight, so an
       input with single cells for three outputs sent one cell per eight
       matchings instead of one per matching.
     - high
     - A matching holds a pair only while it has matched it, or while the
       pair is in its snapshot and neither end is matched yet. The rule is
       applied live: a pair is requested while its count exceeds the older
       matched holds, and a request the pending holds could still exhaust
       is masked in the engine while an older matching holds or has issued
       the pair.
     - Unit tests ``match_engine_single_p4``, ``_p8`` and ``_p32`` (three
       single cells in three consecutive matchings at budgets 2 to 4, and
       single-cell bursts on every input), ``match_engine_closed_*``
       (requests built from cell counts in the bench, a cell matched twice
       fails), ``request_agg_three_single_*`` (every snapshot requests the
       three cells, clear only when the older matching has taken the
       input). Top test ``review_three_single_cells``. With a budget of one
       the third cell can wait two more matchings, which the unit test
       measures.
   * - 3
     - In the late multicast fill an input offered heads of two classes.
       Output 1 took one, output 2 was granted the other, which the input
       could not serve, so output 2 stayed free beside another input's
       visible offer.
     - high
     - Each input offers exactly one multicast cell per matching, fixed at
       the snapshot.
     - Unit test ``mcast_sched_review3_p4`` (input 0 holds heads of two
       classes, outputs left to the late fill), with the checker assertions
       ``late_maximal`` and ``late_visible`` of ``mcq_mcast_sched_chk`` in
       every multicast unit test. No formal proof at four ports yet.
   * - 4
     - A multicast cell fully claimed in the early allocation left the head,
       its reference count reached zero and its buffer was reused before the
       read-outs 16 cycles later.
     - high
     - The reference count is the claims not yet read out, plus one while the
       cell is head.
     - Scheduler side: every ``mcast_sched_*`` unit test runs against a
       reference-counted buffer model and fails on a read-out of a freed
       address, a reference left at the end, or a read-out without exactly
       one ``claim_first`` (also the ``claim_references`` assertion). The
       input-buffer checker asserts no address is allocated twice.
   * - 5
     - The late fill of matching m and the early allocation of m+7 ran in one
       cycle and both claimed one output for the same cell, which was then
       delivered twice.
     - high
     - Early allocation and late fill run in cycles of opposite parity, and
       an assertion checks each cell and output is claimed once.
     - Assertion ``claim_once`` of ``mcq_mcast_sched_chk`` and the bench's
       own claim-once check in every ``mcast_sched_*`` unit test. Opposite
       parity alone is not enough, because the offer is read from the
       residue one cycle before the early allocation. Claims of the previous
       cycle are masked out, and a copy of the scheduler without that mask
       fails ``mcast_sched_random_p8``.
   * - 6
     - After a disable and enable, or either reset, the ingress advertised
       credits while the sender still held its old ones, so lossless cells
       overran the reserve. The egress reloaded credits while the receiver
       still held cells.
     - high
     - A per-port ``port_up`` output. While it is low both link partners
       clear their credit state.
     - Top tests ``resets`` and ``resets8`` (each reset alone in mid-traffic
       with credits held by the partners). The disable sequence in unit tests
       ``csr_flush_p4`` and ``csr_flush_p32`` (port_up stays low through the
       drain and flush, re-enable and core reset inside the sequence, register
       reset) and ``output_queue_flush`` and ``output_queue_flush_p4`` (flush
       with cells stored and just landed, drops per class, refill afterwards).
       Top tests ``port_disable_full`` (32 ports), ``port_disable_full8``,
       ``port_disable_oq8``, ``port_disable_several``,
       ``port_disable_after_reset`` and ``port_up_link_delay`` disable and
       enable ports under traffic with credits held by both partners, and
       unit tests ``ingress_buffer_flush_drain_p8``,
       ``ingress_buffer_flush_reinit_p8`` and ``ingress_buffer_flush_order_p8``
       cover the input-buffer part of the flush. ``port_up_link_delay`` still
       fails, because a disabled input counts one flush drop per cycle.
   * - 7
     - A port disabled while a queued multicast cell named it stayed in the
       cell's residue when the cell reached the head, so the queue stopped.
     - high
     - The residue is loaded as the fanout less the disabled ports, removed
       ports are counted, and an empty residue frees the cell.
     - Unit test ``mcast_sched_ports_p8`` (ports go down under queued and
       head cells, inputs are cleared while down, and every output of every
       fanout is delivered or removed exactly once). Top test
       ``mcast_mix_down_8p`` (every copy delivered or counted once in
       ``FLUSH_DROPS``, for ports down at arrival and ports removed at the
       head).
   * - 8
     - A double-bit error in a link pointer of a lossless VOQ holding 100
       cells wrote off 97 buffers. Their credits were either withheld or
       returned for buffers that did not exist. Matches in flight had no
       cell and leaked output-queue space.
     - high
     - Owner tags and a reclaim walk free the written-off buffers and return
       their credits. Matches in flight send a poisoned empty read-out. Lost
       free-list addresses are counted.
     - Top tests ``quarantine_voq8`` (a 40-cell lossless VOQ beside traffic
       on every other queue of the input: no leak, credits restored, exact
       quarantine drops), ``quarantine_mcast8``, ``quarantine_walker8`` and
       ``ecc_ib_link``, unit test ``ingress_reclaim_walk``.
   * - 9
     - A saturating schedulable count topped up from the exact length counted
       cells already issued but not yet dequeued, so it was one or two too
       high and allowed a double match.
     - medium
     - Top-up only from a count that drops at issue.
     - Request-aggregation checker (no underflow), unit tests
       ``request_agg_drain_p8`` and ``ingress_buffer_same_voq_p8`` (count
       increments against the model), ``match_engine_closed_*`` (no cell
       matched twice when pending holds no longer block a request), top test
       ``review_deep_voq``.
   * - 10
     - Queue descriptors need three reads and three writes per slot, which a
       one-port RAM cannot give.
     - high
     - Descriptors are in one-read-one-write storage or flops.
     - RAM wrapper checker on port conflicts in every test,
       ``ingress_buffer_random_p8`` and ``ingress_buffer_same_voq_p8``.
   * - 11
     - At full rate on all ports about 15 counted events arrive per cycle,
       far more than one read-modify-write per cycle on a counter RAM.
     - medium
     - An accumulator per counter in flops, flushed in turn into the counter
       RAM.
     - Unit tests ``csr_counters_p4`` and ``csr_counters_p32`` (every event
       every cycle), top tests ``errors`` and ``errors8``.
   * - 12
     - The 200,000-slot runs of the 32-port model may not fit the CI time,
       and a short window counts cells in transit as lost.
     - medium
     - Delivered cells are counted after a drain. The simulation speed is
       measured and the README says what CI runs.
     - Top tests ``sim_speed``, ``review_drain_rule`` and the shortened
       ``perf_*_short`` runs, with the full runs in ``make perf``.
   * - 13
     - Owner tags sit in a RAM and are not swept after a re-initialization.
       A stale tag of a buffer above the bump pointer still names its old
       queue, so a reclaim walk for that queue frees a buffer that is not
       allocated, which is later handed out twice.
     - high
     - The walk only considers addresses below the bump pointer. Every such
       address was written since the last re-initialization, so its tag is
       current.
     - Top test ``quarantine_owner_tag8`` (buffer 500 tagged for a queue,
       port disabled and enabled, ten new cells, then a link error in that
       queue: address 500 is not freed), unit test
       ``ingress_reclaim_walk`` (tags below and above the bump count).
   * - 14
     - The order between unicast and multicast cells of one input, output and
       class was left undefined, but the requirements keep order per input,
       output and class. A unicast cell behind a blocked multicast cell
       overtook it.
     - high
     - The specification keeps the order for unicast and multicast together.
       Each input counts, per class and output, the multicast cells enqueued
       and the claims made. A unicast cell stores the enqueue count as its
       barrier and joins its VOQ's schedulable count only once the claims
       have reached it, and the multicast head is hidden for an output while
       older unicast cells of its VOQ can still leave (rows 18 to 22).
     - Top tests ``mcast_order_pairs`` (both cases, unicast behind and ahead
       of multicast with the output back-pressured), ``mcast_mix_*`` (order
       per input, output and class over both kinds of cell), unit test
       ``ingress_buffer_order_p8``.
   * - 15
     - With a link delay of 20 cycles and ``port_up`` low for only 4 cycles,
       a cell and a credit sent before the fall arrive after the rise. The
       upstream ends with one credit too many and a lossless cell is later
       dropped.
     - high
     - ``port_up`` stays low for at least ``PORT_UP_MIN`` cycles, which is
       set above the link round trip, after resets and disables alike.
     - Unit tests ``csr_port_up_p4`` and ``csr_port_up_p32`` (minimum low
       time, re-enable before it has passed), ``csr_port_up_resets_p4`` and
       ``csr_port_up_resets_p32`` (low time counted through core, register
       and joint resets), top tests ``resets`` and
       ``resets8`` (links without delay), and ``port_up_link_delay`` (links
       of 20 cycles each way, ``port_up`` low for the minimum after
       ``rst_n``, a disable and ``preset_n``, no sender above its reserve).
   * - 16
     - An uncorrectable error in beat 3 of a stored cell in the output queue
       is found after beat 0 has left, so corrupted data is sent as good.
     - high
     - The output queue decodes all four beats before the first is sent. A
       bad cell is dropped, counted and its downstream credit kept.
     - Unit tests ``output_queue`` and ``output_queue_p4`` (double-bit error
       injection in every beat) and ``egress_sched`` (poisoned cell not
       sent, credit kept).
   * - 17
     - With reserves equal to the whole buffer and one free-list address lost
       to an error, the upstream still holds credits for every buffer, so the
       last lossless cell finds none.
     - high
     - Eight spare addresses are held outside the reserves and the pool, and
       the reserves may not exceed the buffer less the spare.
     - Unit tests ``csr_regs_p4`` (overcommit flag at and above the limit)
       and ``ingress_buffer_ecc_p8`` (a lost free-list address makes the pool
       one smaller). Top tests ``free_list_lossless`` and
       ``free_list_lossless_spread`` (eight lossless reserves that add up to
       the buffer less the spare, eight addresses lost in a row or spread
       out, every credited cell kept) and ``free_list_lossless_return`` (the
       same again after a disable and enable, which must return the lost
       addresses). Losses in a row and returning lost addresses fail
       (known issues).
   * - 18
     - Multicast cell M0 {1} waits, then M1 {2..31}, one unicast cell to
       each of outputs 2 to 31 behind M1, then M2 {2..31}. M1 is claimed for
       all 30 outputs in one matching and 30 VOQs become ready at once. M2 is
       claimed for outputs whose ready unicast cells the walker has not yet
       released, so M2 overtakes them.
     - high
     - The head is hidden for output j while VOQ (j, c) is ready, while the
       walker is moving its frontier, or while it holds more than one
       released cell not yet issued. Ready VOQs form a vector with a
       round-robin walker, so nothing overflows.
     - Unit test ``ingress_buffer_order_p8`` (this case at eight ports,
       judged by the per-output order check of the bench), top tests
       ``review_mcast_order8`` and ``review_mcast_order`` (32 ports).
   * - 19
     - An input alternates unicast and multicast cells to one output. The
       multicast cell waited for the unicast cell to issue, and the next
       unicast cell for that claim, about 26 cycles per pair.
     - high
     - ``order_single`` marks a VOQ with exactly one released cell not yet
       issued. The multicast scheduler may then claim the head at its late
       fill when an older matching in flight holds that cell, and at its
       early allocation when a matching in flight had already matched that
       cell when the offer was chosen.
     - The buffer side is exercised by ``ingress_buffer_mcast_p8`` and
       ``ingress_buffer_mcast_p4``, whose scheduler model uses the mask
       that way. The multicast scheduler benches (``mcast_sched_random_p4``,
       ``mcast_sched_random_p8``, ``mcast_sched_ports_p8``) check that every
       claim passing ``order_single`` issues after the unicast match it
       passed, and their order phase checks that the mask held on a VOQ that
       older matchings keep matching does not cut the head's share of the
       output by more than a tenth. The top test ``review_mcast_alternate`` measures 0.54 of the
       line rate (0.39 with the late fill alone), which misses the target
       (known issue). The next unicast cell is released only after the
       claim, so each pair still costs a snapshot-to-match time plus the
       release path, 16 cycles in all.
   * - 20
     - M1 {9, 12} then M2 {9}. M1 is claimed and a reclaim or a port removal
       takes output 9 from M2 without a claim. The claim count for output 9
       stays one short and every later unicast cell of that class to output
       9 waits for ever.
     - high
     - Every path that takes an output from a queued multicast cell without a
       claim advances the claim count. Re-initialization sets it to the
       enqueue count.
     - Removal from a head advances the count, covered by
       ``ingress_buffer_mcast_p8`` and ``ingress_buffer_mcast_p4`` (their
       settle points compare both counts with the bench's). The reclaim of a
       multicast queue sets the claim counts of its class to the enqueue
       counts (``quarantine_mcast8``), and re-initialization clears both
       (``ingress_buffer_flush_reinit_p8``).
   * - 21
     - A unicast cell blocks in the cycle of the claim that would release
       it. The claim is compared with a frontier that is not yet installed,
       and the cell is never released.
     - high
     - Readiness is a level, tested every cycle from the claim count and the
       frontier's barrier. Link and barrier writes of the cycle of a walker
       read are bypassed to it.
     - Unit test ``ingress_buffer_order_p8`` (claims swept over 16 cycles
       around the enqueue, on both phase parities) and the checker
       assertion that a ready VOQ is picked within a bound.
   * - 22
     - A released cell drained by the disable sequence left its schedulable
       counts up, so after a re-enable a matching dequeued an empty VOQ. The
       removal of residues also woke a drained frontier.
     - high
     - A drain counts as an issue for both counts and clears the VOQ's
       frontier, blocked state and ready bit before residues are removed.
     - Unit test ``ingress_buffer_flush_order_p8`` (a blocked and a ready
       frontier drained, then the head removal), the request-aggregation
       checker property that flushed rows and columns hold zero counts, and
       top tests ``port_disable_full8`` and ``port_disable_several``. Unit
       tests ``request_agg_flush_p4`` and ``_p8`` run disable sequences in
       random traffic and check against the bench's model that the flushed
       row and column restart from zero counts and that one snapshot in
       eight is withheld during the flush. Both are known failing because
       the request-aggregation checker fires at the end of a flush.

Review of the rate of a mixed flow
----------------------------------

Row 19 left an input alternating unicast and multicast cells to one output
at one pair per 16 cycles, against a target of one pair per four matchings.
The plan added conditional release: a unicast cell one claim short of its
barrier, behind a head that still names its output, joins a conditional
count, and the engine takes it only once an older matching has claimed that
head. A review of the plan gave rows 23 to 27. A cycle model of one such flow
through the pipeline (stage offsets, count registers, walker, head pop and
mask registers) then gave 21 cycles per pair for the rule as planned, against
16 before, because the head is nearly always claimed in an early allocation,
which under that rule never unmasks a conditional request. Three further
changes reach exactly four matchings per pair in the model, with no margin:
an early claim by a recent older matching also unmasks, the live mask counts
the older holds against the cells, and the head is hidden only while the
released cells outnumber the older holds. A second review of the written
rule gave rows 28 to 36. The fixes of rows 23 to 27 and the three further
changes are built (``doc/interface.rst``, "Ordering" and "Rate of a mixed
flow"). The tests named in the rows were run at 8 ports; those that fail do
so on rate only and are listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - #
     - Failing case
     - Severity
     - Fix in the plan
     - Test or run
   * - 23
     - U0, M1 {j}, U2 back to back. U2 is released conditionally on M1's
       claim. If conditional cells hid the head like released ones, M1 would
       never be visible for j and the flow would stop.
     - high
     - Conditional cells hide the head only once their barrier is reached.
     - ``review_mixed_sequence`` (fails on rate, in order)
   * - 24
     - The queue-proportional starter proposes a conditional pair before the
       claim, and the cell overtakes M1.
     - high
     - The starter masks conditional pairs like every grant step.
     - ``review_mixed_qps`` (passes)
   * - 25
     - The late fill of n claims M1 after the completion load of n+1, where
       U2 is a conditional request, and n+1 issues with both ends free.
     - high
     - A conditional pair unmasked after the completion load gets one more
       step in the late fill, and maximality counts it from its unmasking.
     - ``review_mixed_late_claim`` (fails on rate, in order)
   * - 26
     - A disable or a quarantine clears the frontier but not a conditional
       group, the removal advances the claim count, and an empty VOQ is
       issued after the re-enable.
     - high
     - Drain and reclaim clear the group with the frontier.
     - ``review_mixed_disable``, ``review_mixed_quarantine`` (pass)
   * - 27
     - A walker step releases a cell conditionally in the cycle the claim
       lands, and the group turns ordinary without it.
     - medium
     - Ordinary or conditional is a level, with same-cycle claims bypassed.
     - ``review_mixed_walker`` (passes)
   * - 28
     - The issue of a conditional cell lands in the cycle its group joins the
       ordinary count, leaving a phantom cell in the count or wrapping it.
     - high
     - One update per cycle: the issue takes from the counts before the
       cycle, the move adds what is left of the group, and a walker step adds
       after both. Request aggregation already updated the counts this way,
       and the order unit never sends a walker step beside a move. The rule
       is now written in "Unicast cells behind a multicast cell", and the
       request aggregation checker no longer lets an increment in the same
       cycle excuse an issue at zero counts (``count_no_underflow``). The
       order unit's checker keeps asserting that both counts together stay
       within the VOQ (``counts_within_queue``).
     - ``request_agg_coincide_p4`` and ``_p8`` (pass): 324 episodes that
       put an issue, a move and a walker step, ordinary or conditional, at
       every combination of offsets within three cycles, with the design's
       counts compared with the bench's model in every cycle. With the
       move's old group size added when the issue takes the group's cell
       (the failing case) in a copy of the tree, ``request_agg_coincide_p4``
       fails at its first such cycle.
   * - 29
     - A late-fill claim and the removal of the same copy by a disable land
       in one cycle, and both advance the claim count, so a later unicast
       cell overtakes a multicast cell after the re-enable.
     - high
     - Not possible in the RTL of this branch or of main, which have the
       same code here. The early and late candidates of
       ``mcq_mcast_sched_head`` are gated by the scheduler's registered
       ``up`` in the cycle of the claim, and the removal mask is taken from
       the same register in the same cycle. A claim of the cycle before has
       left the residue, and a noted output is masked from the candidates one
       cycle ahead, while the note can rise only during a flush, when the
       port is down. New assertions: ``claim_or_remove`` in the scheduler's
       checker, and ``claims_within_enqueues`` in the order unit's checker
       (A - C, wrapping, below ``IB_CELLS``), beside the existing
       ``claims_behind_cells``. The rule is written in "Multicast".
     - ``mcast_sched_port_sweep_p8`` and ``_p4`` (pass): port 1 falls once
       every 64 cycles at each of eight offsets of the allocation cadence,
       about 40 times each, with claims and removals of the port near every
       offset.
       The bench fails a claim after a removal of the same copy or the
       reverse. With the late fill's candidates gated by the port state of
       the cycle before, in a copy of the tree, it fails, and run past the
       first error it meets the failing case twice (``claim_or_remove``).
       ``mcast_narrow_bmc`` proves ``claim_or_remove`` for cycles 0 to 19,
       and ``mcast_narrow_cover`` reaches a claim beside a removal of another
       output of the same head (``claim_beside_removal``, step 7). At the top level, ``mixed_late_claim_disable`` (passes) disables the
       output of a waiting multicast head at 16 offsets from the head's
       release, enables it again and checks a fresh U, M, U sequence and
       every copy's count.
   * - 30
     - The rate rests on latencies the specification leaves open: a new head
       one cycle later costs a whole matching per pair.
     - medium
     - Both are bounds in "Unicast cells behind a multicast cell": the
       scheduler holds the next head at most six cycles after the last claim
       (``head_shown_in_time`` in the buffer's multicast checker), and a
       conditional group is ordinary at request aggregation at most four
       cycles after the claim that reaches its barrier
       (``promote_in_time`` in the order unit's checker), each under the
       stated conditions. A cell released by an ordinary walker step has no
       such bound.
     - Both assertions are bound in every test. In
       ``review_mcast_alternate`` the head bound was checked 1,862 times and
       the promote bound 1,864 times, and in ``review_mixed_head_advance``
       2,851 and 958 times, and neither failed. No test run
       reached either limit (a dequeue on the link port in the pop's cycle,
       an enqueue in the promote's cycle), so the shortest latencies were
       the only ones seen. The flow's rate is unchanged (0.867 of the line
       rate at load 0.95, 0.869 saturated), so the test still fails on rate
       only.
   * - 31
     - Late unicast step not maximal. Input 0 holds M_a {5, 6}, then
       conditional U(0, 5) and U(0, 6), and input 1 holds M_b {6}, then a
       conditional U(1, 6). The late fills of k-2 and k-1 both fall between
       k's completion load and its late step and unmask all three pairs.
       In the single step output 5 grants 0, output 6 grants 0 and input 0
       accepts 5, leaving output 6 and input 1 free with an unmasked
       request, so the matching is not maximal as the interface defines it.
     - medium
     - Not possible in the RTL. The late unicast step takes its three
       sources (the late fills of the three matchings just older) in turn
       within the issue build cycle, so the second source's pairs see the
       ports the first one took. The maximality rule, with this case worked
       as an example, is in "Rate of a mixed flow".
     - ``match_engine_cond_cases`` at 4, 8 and 32 ports (this case with a
       third source), the engine checker's ``issue_maximality`` in every
       test, and ``issue_maximal_loaded`` in ``formal-match_stage_kind``.
       A one-source late step in a copy of the tree fails both the bench and
       the proof.
   * - 32
     - A claim in the cycle of the snapshot, or in the lag window before it,
       is counted neither in the snapshot's conditional status nor as an
       unmasking claim, so the conditional request stays masked for its
       whole flight. Safe for order, but the overlap is lost on such pairs.
     - low
     - Not possible in the RTL. A claim later than ``COND_CLAIM_WINDOW``
       cycles before the snapshot unmasks the request, claims in the
       snapshot's own cycle included, and later claims of older matchings
       unmask it during the flight. "Rate of a mixed flow" states the rule
       with an example.
     - ``match_engine_cond_cases`` puts a claim in every cycle from 10
       before the snapshot to 4 after it and checks the engine against the
       bench's model. A window of 9 cycles in a copy of the tree fails it.
   * - 33
     - A reclaim walk of a multicast queue after a disable leaves the disable
       notes of the class up, so cells that arrive after the walk lose a copy
       for a port that is up.
     - medium
     - Not possible in the RTL. The end of the walk sets the claim count of
       every output of the class to its enqueue count and clears the notes of
       the class, and a re-initialization of the input resets the order unit.
       The specification now says so in "Multicast" and "Link pointer
       errors". New assertion ``stale_cleared_by_walk`` in the order unit's
       checker.
     - ``mixed_quarantine_after_disable`` (passes): an output is disabled
       and enabled again with multicast cells naming it queued, the queue
       is quarantined at the head, and every copy of the cells enqueued
       after the walk reaches the output with no drop counted.
   * - 34
     - A drain of a VOQ holding ordinary, conditional and unreleased cells
       takes a cell that is in neither count, and a plain decrement wraps the
       count.
     - low
     - Not possible in the RTL. A drain does not pass through request
       aggregation: the input buffer drains without an issue, and request
       aggregation holds the flushed row and column at zero for the whole
       flush (``flushed_pair_empty``). The order unit counts every cell of a
       draining VOQ as released and drops its group. The specification now
       says so in "Unicast cells behind a multicast cell".
     - ``request_agg_cond_flush_p8``, ``ingress_buffer_cond_p8`` (a drain
       with a conditional group waiting) and ``review_mixed_disable``, with
       ``count_no_underflow`` now strict.
   * - 35
     - The queue-proportional starter draws a masked conditional pair by its
       count, so an input with a large conditional count and a small
       ordinary one makes no proposal in most matchings.
     - low
     - Fixed. A conditional pair weighs nothing in the starter's draw
       unless its input claimed its output, in any class, in the seven
       cycles before the snapshot, which is when most conditional pairs
       are already unmasked (10,028 of the 10,799 issued in the 8-port
       engine bench).
     - ``match_engine_cond_cases`` and the engine checker's
       ``start_draw_weighted``. Unweighted draws in a copy of the tree
       fail the bench.
   * - 36
     - A conditional request in two consecutive matchings, unmasked by one
       claim between the younger's load and the older's late step, could be
       issued twice if only matched holds counted against it.
     - low
     - Holds in the RTL. Request aggregation marks a conditional request
       clear only when both counts together exceed all holds, matched and
       pending, and the engine holds a conditional pair of a snapshot as
       pending like any other (``mcq_match_state``), so the younger request
       is masked while the older holds the pair. The rule is now written in
       "Unicast cells behind a multicast cell".
     - No directed test of the two matchings. ``count_no_underflow`` (an
       issue never finds both counts at zero) holds in the unit and top
       tests listed in row 28 and in the top tests run for this change.

The chain was modelled before the RTL was finished. ``dv/model/mixed_flow.py`` follows the flow of
``review_mcast_alternate`` cycle by cycle with the stage offsets, count
registers, walker, head pop and mask registers of the RTL, and checks the
order of the flow's cells. Its figures in cycles per pair (two cycles per
matching), from ``python3 dv/model/mixed_flow.py --table``:

.. list-table::
   :header-rows: 1
   :widths: 44 12 12 12

   * - Rules
     - Claims at both stages
     - Early claims only
     - Late claims only
   * - Before conditional release
     - 16
     - 16
     - 22
   * - Conditional release as specified
     - 21
     - 24
     - 22
   * - The same, with the claim of the head by either of the two matchings
       just older than the snapshot also unmasking, and a conditional
       request whose head was claimed otherwise dropped at once
     - 16
     - 16
     - 20
   * - The same, with the live mask counting older holds against the cells
       counted at the snapshot, and conditional requests left out of the
       early allocation's turn
     - 10
     - 10
     - 15
   * - The same, with the head hidden only while the released cells outnumber
       the older matchings holding the pair, counting issues the masks do
       not show yet
     - 8
     - 8
     - 13
   * - The same: the early allocation passes at most two released cells and
       the late fill at most one, each behind actual matches and recent
       issues only
     - 8
     - 8
     - 13
   * - The same, with a request that the load drops holding its pair to the
       end of its load cycle, as the engine keeps it
     - 10
     - 10
     - 13
   * - The same, as built: an ordinary request that older matches and issues
       alone mask holds nothing at its last grant step and its load
     - 8
     - 8
     - 13

The first row matches the measured 16 cycles. As specified, the mechanism is
slower than before, because the head is nearly always claimed in an early
allocation, which never unmasks a conditional request. The request then
holds its pair until its late-fill step and masks the younger matchings. The
last row reaches four matchings per pair exactly and no better: a claim in
cycle t lets the cell behind it be matched at t + 5 at the earliest, the
multicast scheduler sees that match at t + 7, and the next claim comes at
t + 8. Exposing the first two cells of each multicast queue, each claimed
per output in queue order, does not help: the model gives the same figures
up to the fourth row (10 cycles per pair, 12 with late claims only), because
the head advance is not on the critical path once the first three changes
are made. With the fifth row's rules it breaks the order of the flow in the
model, so that row holds for one exposed head only. Passing only one
released cell in the early allocation would leave the flow at 10 cycles per
pair (``--variant F --set offer_cells=1``), while limiting the late fill to
one cell and to actual matches costs nothing.

The seventh row (variant G) is the engine's own timing: a request dropped at
its completion load is cut from the store on that edge, so a younger
matching's mask, built in the load cycle, still counts its hold. With it the
model gives 10 cycles per pair, and 9 with the test's fanout {5, 6}
(``--set two_outputs=1``), against 10 measured. A trace of the RTL showed the
cost. Take the early claim of a head for output 5 by matching n in cycle t.
Matching n - 4 matched the unicast cell ahead of that head at t - 3, and
matching n - 1 requested the pair for that cell alone (count one, not
clear), so n - 4's match masked it at every step, yet it held the pair
pending until its load at t + 4. Snapshot n + 1, at t + 1, counted two
cells (the matched one and the cell released behind the claim), found two
older holders in its grant steps at t + 4 and t + 5, and matched at t + 7
instead of t + 5. The next head was claimed at t + 10.

The last row (variant H) is the rule of ``doc/interface.rst`` ("Ordering"
and "Rate of a mixed flow"). The last mask lane, which serves the last grant
step and the load, also counts the older matches and issues alone, and an
ordinary request that they mask holds nothing from the next cycle until the
load drops it. A match only becomes an issue, so the request never takes a
cell again. Matching n - 1 stops holding at t + 3, n + 1 matches at t + 5,
and the flow moves a pair every 8 cycles in the model and in the RTL
(0.9999 of the line rate saturated, ``make test-review_mcast_alternate``).
A conditional request is left out of the rule, because it is kept past the
load for the late-fill unicast step. The model still counts a few order
errors with fanout {5, 6} at load 0.95 (3 in variants F and H, 2 in G), in
which a multicast cell's copy for output 5 is issued two cycles ahead of the
unicast cell before it. They are likely an artefact of the model's simpler
late-fill visibility, but were not traced further. In the RTL no top-level
test run for this change reported an order error.

``review_mixed_sequence`` (U0, M1 {5}, U2, repeated) still moves a period
of three cells every 16 cycles (0.816 of the line rate saturated), where
three slots take 13. A trace of the RTL with this rule shows why. Take the
early claim of M1 by matching n in cycle t. U2 and the next U0 were
released behind it, and matching n + 1 takes U2 at t + 5. The snapshots of
n + 2 and n + 3 count three cells: the older unicast cell, matched by
n - 4 at t - 3 and issued at t + 5, and the two new ones. The engine keeps
that count as two or more, so n - 4's match and n + 1's hold mask both
matchings for good, and they drop their requests at the load. Matching
n + 2 is conditional, so the rule above does not end its hold, and it
masks n + 4 until its load at t + 10. The second new cell is taken by
n + 4 in its third grant step, at t + 13, and the next head is claimed at
t + 16. Counting up to three cells at the snapshot would let n + 2 take
that cell in its first grant step, because its older matchings take only
two of its three cells. That needs another bit per pair in the store and a
third count in every mask lane, and was not tried.
``review_mixed_head_advance`` (0.791 saturated) was not traced.
