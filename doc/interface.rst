Moselle-CIOQ interface specification
====================================

Moselle-CIOQ is a 32-port cell switch. Each port receives and sends fixed
cells of four 512-bit beats on one 425 MHz clock, so a port carries at most
one cell every four cycles (217.6 Gb/s). This document gives what is seen at
the ports and registers: the cell format, the credit protocol, what happens to
every cell that enters, the resets, the register map and the ordering rules.
Everything here can be checked from the pins. The number of ports is the
design parameter ``NUM_PORTS`` (32 shipped, 4, 8 and 16 for fast builds).

Ports
-----

Every per-port signal is a packed vector with one element per port, indexed
by port number (``rx_data[p]`` is the 512-bit beat of port ``p``).

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width per port
     - Meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 425 MHz
   * - ``rst_n``
     - in
     - 1
     - core reset, active low
   * - ``preset_n``
     - in
     - 1
     - register reset, active low
   * - ``rx_valid``, ``rx_sop``, ``rx_eop``
     - in
     - 1
     - receive beat valid, first beat, last beat
   * - ``rx_vc``
     - in
     - 3
     - credit class charged by the sender, valid with ``rx_sop``
   * - ``rx_data``
     - in
     - 512
     - receive beat
   * - ``rx_credit_valid``, ``rx_credit_vc``
     - out
     - 1, 3
     - one lossless credit returned to the sender
   * - ``tx_valid``, ``tx_sop``, ``tx_eop``
     - out
     - 1
     - transmit beat valid, first beat, last beat
   * - ``tx_vc``
     - out
     - 3
     - class of the cell, valid on every beat
   * - ``tx_data``
     - out
     - 512
     - transmit beat
   * - ``tx_credit_valid``, ``tx_credit_vc``
     - in
     - 1, 3
     - one downstream credit returned by the receiver
   * - ``port_up``
     - out
     - 1
     - port enabled and out of reset, credit state valid
   * - ``paddr``
     - in
     - 16
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 write byte enables
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``irq``
     - out
     - 1
     - level interrupt

All inputs are sampled and all outputs are driven on the rising edge of
``clk``. Both reset inputs pass a two-stage synchronizer and then one
register beside each unit, so a reset takes effect, and ends, three cycles
after the pin changes.

Cell format
-----------

A cell is exactly four beats. Beat 0 carries ``rx_sop`` and ``rx_vc``, beat 3
carries ``rx_eop``. The sender may leave idle cycles anywhere, including
between the beats of one cell. There is no ready signal: the switch accepts
every beat.

The header is bits [127:0] of beat 0. The rest of the cell (240 bytes) is
payload, which the switch never inspects. The switch sends the header and the
payload unchanged.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - type
     - 0 unicast, 1 multicast
   * - [3:1]
     - class
     - traffic class of the header, mapped by ``CLASS_MAP``
   * - [8:4]
     - destination
     - output port of a unicast cell
   * - [15:9]
     - opaque
     - passed through
   * - [47:16]
     - fanout
     - output ports of a multicast cell, bit ``p`` for port ``p``, with bits
       at or above ``NUM_PORTS`` ignored
   * - [111:48]
     - opaque
     - passed through
   * - [127:112]
     - CRC
     - CRC-16 over bits [111:0]

The CRC is CRC-16/CCITT-FALSE: polynomial 0x1021, initial value 0xFFFF, no
reflection and no final XOR. The message is the 14 header bytes, byte 0
(bits [7:0]) first and each byte most significant bit first. The check value
of the ASCII string ``123456789`` is 0x29B1.

Class mapping
-------------

The class of a cell is its header class mapped through the ``CLASS_MAP``
register of its input port. A class is active when its bit in
``CLASS_ENABLE`` is set. Each class is either lossy or lossless
(``CLASS_CTRL.LOSSLESS``). For a lossless class the mapped class must equal
``rx_vc``, because the sender charged a credit of that class. A cell keeps its
class through the switch, and ``tx_vc`` gives it on the transmit side.

Receive framing
---------------

The receive side of each port follows a small state machine. In IDLE the port
is between cells. In IN_CELL it expects beats 1 to 3 of a cell. In HUNT it
discards beats after an error until the next start of cell.

.. list-table::
   :header-rows: 1

   * - State
     - Beat seen
     - Action
   * - IDLE, HUNT
     - ``rx_sop`` without ``rx_eop``
     - start a cell, go to IN_CELL
   * - IDLE, HUNT
     - ``rx_sop`` with ``rx_eop``
     - framing error, go to IDLE
   * - IDLE
     - no ``rx_sop``
     - framing error, go to HUNT
   * - HUNT
     - no ``rx_sop``
     - discard silently
   * - IN_CELL
     - ``rx_sop``
     - framing error for the cell in progress, which is dropped, and the new
       beat starts a cell
   * - IN_CELL
     - ``rx_eop`` on beat 1 or 2
     - framing error, cell dropped, go to IDLE
   * - IN_CELL
     - beat 3 without ``rx_eop``
     - framing error, cell dropped, go to HUNT
   * - IN_CELL
     - beat 3 with ``rx_eop``
     - cell complete, go to IDLE

Every beat that causes a framing error increments ``FRAMING_ERRORS`` of the
port by one. A beat with both ``rx_sop`` and ``rx_eop`` inside a cell counts
once, although it ends the cell in progress and is itself a one-beat cell.
A one-beat cell is a framing error and nothing else. None of the checks of
"Errors and drops" is made on it, so no drop counter counts it, and it owes a
credit on its ``rx_vc`` when ``port_up`` is high. Beats reach the internal
cell stream two cycles after the pins. ``port_up``, the port's registers,
``CLASS_ENABLE`` and ``CLASS_CTRL`` are sampled in the cycle the beat is on
the pins.

Errors and drops
----------------

The checks below are made on beat 0 in this order, and the first that fails
decides. A cell that fails is dropped whole. Its remaining beats are still
framed, and a framing error among them is counted too. A cell that fails
check 5 or 6 is counted there however soon after beat 0 a framing error ends
it.

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Counter
     - Credit
   * - 1
     - ``port_up`` of the port is low when ``rx_sop`` arrives
     - ``DISABLED_DROPS`` of the port
     - none
   * - 2
     - header CRC mismatch
     - ``CRC_ERRORS`` of the port
     - on ``rx_vc``
   * - 3
     - mapped class not active, or lossless and different from ``rx_vc``
     - ``CLASS_ERRORS`` of the port
     - on ``rx_vc``
   * - 4
     - unicast destination at or above ``NUM_PORTS`` or with ``port_up``
       low, or multicast fanout empty after removing ports that are down
     - ``NODEST_DROPS`` of the port and mapped class
     - on ``rx_vc``
   * - 5
     - lossy cell refused by admission
     - ``CONGESTION_DROPS`` of the port and class
     - on ``rx_vc``
   * - 6
     - lossless cell with no reserve left (the sender overran its credits)
     - ``PROTOCOL_ERRORS`` of the port, interrupt ``PROTOCOL_ERROR``
     - on ``rx_vc``
   * - 7
     - cell for a quarantined queue
     - ``QUARANTINE_DROPS`` of the port and class
     - on ``rx_vc``

A cell killed by a framing error (the cell in progress at an unexpected
``rx_sop``, an early ``rx_eop`` or a missing one) also owes a credit on its
``rx_vc``. "A credit on ``rx_vc``" means one credit returned on
``rx_credit_*`` when class ``rx_vc`` is lossless, and nothing for a lossy
class. Every cell that started with ``rx_sop`` while ``port_up`` was high
owes exactly one credit on its ``rx_vc`` when that class is lossless, whatever
happens to it: it is returned when the cell is dropped, or when its buffer is
freed after it has been sent across the switch. A cell whose ``rx_sop`` was
taken while ``port_up`` was high completes normally even if ``port_up`` falls
before its last beat.

Data errors found in the switch's memories are corrected when a single bit is
wrong and counted in ``ECC_CORRECTED``, once per beat read (input buffer or
output queue) or pointer read in which any lane was corrected. A cell with an uncorrectable data
error is dropped at the output queue (``OQ_POISON_DROPS``) or, if the error is
found in the output queue itself, at the egress before its first beat is sent
(``EGRESS_POISON_DROPS``), so a corrupted cell never leaves the switch.

Link pointer errors
~~~~~~~~~~~~~~~~~~~

Each input buffer links the cells of a queue (a VOQ, or the multicast queue of
a class) through next pointers. An uncorrectable error in a next pointer
breaks that one queue, and the input quarantines it. Take a VOQ holding cells
``c0`` to ``cn`` whose pointer from ``ck`` to ``ck+1`` is found bad: ``c0`` to
``ck`` are delivered normally, and ``ck+1`` to ``cn`` are dropped and counted
in ``QUARANTINE_DROPS`` of the input and class. For a multicast queue, the bad
pointer is read when its head leaves, so the head has been sent to its whole
fanout and every cell behind it is dropped. While a queue is quarantined:

* It is left out of every snapshot taken from the third cycle after the one
  in which the bad pointer was read. A unicast match for it that was already
  in flight still reads out, with the poison
  mark on all four beats and no cell, and its output queue drops it and counts
  it in ``OQ_POISON_DROPS`` of that output and class. Matchings issue up to
  16 cycles after their snapshot, so at most ten such read-outs follow one
  error.
* A cell for it whose last beat arrives is dropped, counted in
  ``QUARANTINE_DROPS`` and its credit returned (check 7 of the table above).
  Its length reads zero to admission.
* Every other queue, including the other queues of its input and class, is
  served as before.

A reclaim walk then frees the buffers of the cells behind the bad pointer,
counting each in ``QUARANTINE_DROPS`` of the input and class and returning its
lossless credit as it is freed. For a multicast queue, the walk's end counts
every output named by the lost cells as claimed, so unicast cells of the
class that arrived behind them are released and sent. It also clears the
class's notes of disabled outputs (see "Multicast"), because no cell they
counted is left. The queue then leaves
quarantine empty and takes cells again. Every error raises
``ECC_UNCORRECTABLE`` and is logged as an uncorrectable pointer error, with the
address of the cell whose next pointer was read.

Any number of queues of one input may be quarantined at once. A walk starts
once no queue has entered quarantine for 32 cycles and covers the queues
quarantined at that point. A queue that enters during a walk has its
requests masked and its arrivals dropped at once, and it leaves quarantine
after the next walk. Its error is logged as ``OVERFLOW`` when the log already
holds one. A walk reads one owner tag in a cycle that the buffer's own
accesses leave free, and takes another such cycle to clear each tag it
frees. It has no reserved cycle, so its length depends on the traffic at the
input.

The walk finds a queue's buffers through owner tags, one per buffer, holding
the queue and a valid bit. A tag is set when its cell is linked into a queue,
and cleared when the cell is dequeued, when a multicast cell leaves its head,
and when the walk frees the buffer. The tags sit in a RAM that is not reset.
Instead, the walk reads only the addresses that the bump allocator has handed
out since the last reset or re-initialization of the input, and the tag of an
address is cleared when the bump allocator hands it out for the first time.
A tag left valid from before a reset or a re-initialization is therefore
never read.

Admission
---------

Each input holds 1,024 cells (``IB_CELLS``). Eight of them (``IB_SPARE``) are
kept outside all accounting so that a free-list address lost to an
uncorrectable error never takes a buffer that a credit stands for. The rest is
divided into a reserve per active lossless class, equal to its ``LL_CREDITS``,
and a shared pool ``P`` for the lossy classes. When the reserves add up to
more than ``IB_CELLS - IB_SPARE``, ``CONFIG_STATUS.RESERVE_OVERCOMMIT`` is set
and ``P`` is zero. Such a configuration is a software error, because the
credits then stand for more buffer than there is. While it lasts, the spare
buffers may be used, and a lossless cell that finds no free buffer is dropped
and counted in ``PROTOCOL_ERRORS``, even if its sender held a credit.

A lossy cell of class ``c`` for queue ``q`` is admitted when all of these
hold, with ``F`` the free part of ``P`` (``P`` less the lossy cells stored at
the input):

* the length of ``q`` (cells enqueued and not yet taken by a matching) is
  below ``F`` scaled by 2 to the power ``ALPHA_EXP`` of ``c``,
* the cells of class ``c`` stored at the input are below ``F`` scaled by 2 to
  the power ``BETA_EXP`` of ``c``,
* ``F`` is above zero.

Scaling by a negative exponent shifts right and drops the fraction. The
queue ``q`` of a unicast cell is the VOQ of its output and class, and that of
a multicast cell is the multicast queue of its class. A multicast cell counts
once in its queue, its class and the pool, whatever its fanout. A lossless
cell of class ``c`` is admitted while the stored cells of ``c`` are below
``LL_CREDITS`` of ``c``. Congestion drops therefore never hit a lossless class.

Admission timing
~~~~~~~~~~~~~~~~

Every cell that passes checks 1 to 4 of "Errors and drops" gets its verdict
from the counts of its input as they stand in one cycle. Cycles are numbered
here from the one in which the cell's first beat is on the pins (cycle 0).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 3
     - the length of ``q``, the stored cells of the class and ``F`` are taken
       as they stand in this cycle, and so are ``ADMIT`` and ``LL_CREDITS`` of
       the cell's class
   * - 5
     - verdict
   * - 6 on
     - an admitted cell counts in the length of ``q``, is stored in its
       class, and when lossy takes one cell of ``F``

An admitted cell stays in the length of ``q`` until a matching takes it (a
multicast cell until the claim of its last output). It stays stored until it
is freed, and leaves its class and ``F`` ``ADMIT_FREE_DELAY`` cycles after the
cycle in which its last beat is read out of the input buffer (for a multicast
cell, the last beat of its last copy). ``ADMIT_FREE_DELAY`` is 3.

Complete cells of one input start at least four cycles apart, so every cell
of an input is counted in the verdict of the next one, and the verdicts of
one input follow the rule cell by cell in arrival order. For example, with
``P`` of 50, ``ALPHA_EXP`` of −1 and no matching taking cells of the class,
back-to-back cells for one VOQ are admitted while ``n < (50 − n) / 2`` for the
``n`` cells ahead of them, which is 17 cells. The 17th sees 16 cells against
17, and the 18th sees 17 against 16.

The pins bound these counts. A cell's last beat is read out of the input
buffer before its first beat leaves an output, so a cell whose first beat (of
its last copy) leaves an output in cycle ``d`` has left ``q`` by cycle ``d``
and is no longer stored from cycle ``d − 1 + ADMIT_FREE_DELAY``. A cell that
a framing error ends after its first beat may be counted from its cycle 6
until ``ADMIT_FREE_DELAY`` cycles after the later of its cycle 6 and the cycle
in which the ending beat reaches the internal cell stream. A core or register
reset clears every count.

Credits and port_up
-------------------

``port_up`` is high when the port is enabled in ``PORT_CTRL``, the core is out
of reset, no disable sequence of the port is under way (see "Port disable"),
and ``port_up`` has been low for at least ``PORT_UP_MIN`` cycles since it last
fell (time in reset counts, and a long register reset counts as given under
"Resets"). It falls at once when the port is disabled or
``rst_n`` is asserted. ``PORT_UP_MIN`` must be set above the round
trip of the link, including its SerDes and PCS, so that no cell or credit sent
before the fall arrives after the rise.

While ``port_up`` is low:

* every cell that starts on the receive side is dropped and counted in
  ``DISABLED_DROPS``, and no credit is owed for it,
* no credit is returned on ``rx_credit_*`` and no cell starts on ``tx_*``
  (a cell whose first beat has left completes its four beats),
* ``tx_credit_*`` is ignored,
* the upstream sender must set its credit counts for the port to zero, and
  the downstream receiver must discard what it holds from the port and return
  no credit for it.

When ``port_up`` rises, the ingress advertises ``LL_CREDITS`` credits for each
active lossless class, one per cycle, in any order between classes. From then
on it returns one credit per cell as given under "Errors and drops". At most
one credit leaves per cycle, and credits that come due together are queued,
never lost. The credit of a unicast cell that has been sent across the switch
shows on ``rx_credit_*`` two cycles after its last beat is read out of the
input buffer, when no other credit of the port is queued. A multicast cell's
credit comes later, once its buffer is freed (see "Ordering").

``LL_CREDITS``, ``CLASS_CTRL.LOSSLESS`` and the ``CLASS_ENABLE`` bit of a
lossless class set the credit contract of every port, so software changes
them only while every port that carries the class is disabled. A change while
such a port is up is not detected, and the credits already given to its
sender and the admission of its cells are then undefined until the port has
been disabled and enabled again.

On the transmit side, the credit count of each class is loaded from
``TX_CREDITS`` when ``port_up`` rises, decremented by each cell of the class
that the transmit side picks (see "Transmit scheduling"), and incremented by
each ``tx_credit_valid`` with ``tx_credit_vc`` equal to the class. A class is
picked only while its count is above zero. A credit that would take the count
above ``TX_CREDITS`` is ignored, counted in ``TX_CREDIT_ERRORS`` and raises
interrupt ``TX_CREDIT_ERROR``. Both the count and this limit take the value
of ``TX_CREDITS`` at the rise of ``port_up``, so a write while the port is up
takes effect at its next rise.
"Register timing" gives the cycles in which ``PORT_CTRL``, ``PORT_UP_MIN``
and ``TX_CREDITS`` act on ``port_up`` and on the loaded count.

Transmit scheduling
-------------------

Each output holds 256 cells (``OQ_CELLS``) in eight class queues. Cells are
sent four beats back to back. A class is eligible when it holds a cell, holds
a downstream credit and is active. Classes marked ``STRICT`` are served first,
the higher ``LEVEL`` first and, at equal level, the higher class number. The
other classes share what is left by deficit weighted round robin with a
quantum of ``QUANTUM`` cells each. Over a long run in which they stay
backlogged, class ``c`` receives ``QUANTUM[c]`` divided by the sum of the
quanta of the backlogged round-robin classes.

A rate pacer limits each port to its configured rate. An accumulator adds
``RATE_INC`` every cycle, in units of 1/65536 cell, saturating at two cells. A
cell is picked only when the accumulator holds a whole cell, which the pick
then pays. The rate in Gb/s is ``RATE_INC`` times 0.01328125. Examples are
15059 for 200 Gb/s, 7530 for 100 Gb/s and 1882 for 25 Gb/s. The reset value
0x10000 imposes no limit beyond the four-cycle cell.

The transmit side picks a cell six cycles before its first beat is on
``tx_*``. The pick takes the credit of the class and pays the pacer, and the
class must be active in ``CLASS_ENABLE`` in the cycle of the pick. A write to
``RATE_INC`` or ``CLASS_ENABLE`` therefore acts at a pick and never on a cell
already picked, and a credit that arrives between a pick and its first beat
counts against the lowered count.

Resets
------

``rst_n`` alone empties every queue and resets the scheduler, the pointers and
all credit state. Registers and counters keep their values. While it is
asserted every ``port_up`` is low, and an enabled port raises it when the
reset has ended and ``port_up`` has been low for ``PORT_UP_MIN`` cycles in
all, counting the time in reset. Beats received while the core is in reset are ignored and not counted.
A cell being sent when the reset takes effect is cut short, and the receiver
discards it with everything else it holds from the port. After reset each
enabled port raises ``port_up`` and advertises its credits again, as above.
With ``rst_n`` first low in cycle ``r``, every ``port_up`` is low from cycle
``r`` + 4. With ``rst_n`` high again from cycle ``r``, an enabled port whose
minimum low time is already met raises ``port_up`` in cycle ``r`` + 5.

``preset_n`` alone returns every register and counter to its reset value.
Because ``PORT_CTRL.ENABLE`` resets to zero, every ``port_up`` falls (with
``preset_n`` first low in cycle ``r``, it is low from cycle ``r`` + 5), and the
switch treats each port as disabled: when the reset ends, every port runs the
disable sequence below, and the cells it discards are counted in
``FLUSH_DROPS`` from zero. A cell that the transmit side had picked when
``port_up`` fell is not part of that sequence. It is discarded within a few
cycles of the fall, while the counters may still be held at their reset
value, so it may go uncounted. While ``preset_n`` is asserted the APB slave
holds ``pready`` low, so no transfer completes. A transfer that is pending when the
reset ends completes normally.

After power-up, ``preset_n`` must be held low for at least 64 cycles. A
register reset in which ``preset_n`` is low for 64 cycles or more counts as
exactly 64 cycles of low time of every ``port_up`` up to and including cycle 5,
where cycle 0 is the first cycle with ``preset_n`` high again, and low time
before that is not counted. With ``PORT_UP_MIN`` written to 150, for example,
an enabled port can raise ``port_up`` in cycle 92 at the earliest.

A core reset during a disable sequence ends the sequence at once, because the
reset empties every queue itself. Nothing it empties is counted.

Port disable
------------

Clearing ``PORT_CTRL.ENABLE`` of port ``p`` while ``port_up`` is high starts
the disable sequence of ``p``. A clear while ``port_up`` is low and no
sequence runs starts none, and ``PORT_STATUS.DISABLED`` stays one. A rise of
``port_up`` that is already due by the second cycle after the write completes
still comes, and the sequence follows it. The steps run in order, each after
the one before has finished:

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Step
     - What happens
     - Length
   * - 1
     - ``port_up`` of ``p`` falls three cycles after the write completes. From
       then on cells that start at input ``p`` are dropped as
       ``DISABLED_DROPS``, cells for output ``p`` that start at other inputs
       are dropped as ``NODEST_DROPS``, and no new matching takes ``p`` as an
       input or as an output.
     - one cycle
   * - 2
     - Drain. Matchings already in flight issue and their cells land in the
       output queues.
     - exactly ``FLUSH_DRAIN_CYCLES`` cycles (29)
   * - 3
     - Flush. Output queue ``p`` discards every cell it holds. The input
       buffers discard the cells queued at input ``p`` and the cells queued at
       other inputs for output ``p``, and return lossless credits for the
       latter to their senders. Each discarded cell is counted once in
       ``FLUSH_DROPS`` of the port and class where it was stored.
     - output queue: at most one cycle per cell of its fullest class, plus a
       few cycles of handshake. Input ``p``: once its last cell in progress
       has been stored, one cycle to clear the buffer and one cycle per class
       to count its cells, and at most 12 cycles from the clear to the end
       of its part (checked by ``ingress_buffer_flush_reinit_p8``). Other inputs: one cell for ``p``
       in each matching without a unicast cell from that input, and at least
       one such matching in every eight
   * - 4
     - ``PORT_STATUS.DISABLED`` of ``p`` is set.
     -

``FLUSH_DRAIN_CYCLES`` covers the mask latency (2 cycles), the longest
matching (16 cycles), the read-out and crossbar (5 cycles) and the four beats
of a cell, plus two cycles of margin. A cell that output queue ``p`` has
started to send is handled by the transmit side as in "Credits and port_up":
if its first beat left before ``port_up`` fell it completes, and otherwise it
is discarded and counted in ``FLUSH_DROPS`` of ``p`` and its class. When
``PORT_STATUS.DISABLED`` reads one, every flush drop of the sequence has been
counted, so a counter read started after that includes them all. The
exceptions are copies for ``p`` of multicast cells that are still arriving or
still behind the head of their queue, which are counted with the cell's last
beat or when the cell reaches the head (see "Multicast").

Setting ``PORT_CTRL.ENABLE`` again during the sequence does not shorten it.
The port comes back up only from step 4, once it is enabled and ``port_up``
has been low for ``PORT_UP_MIN`` cycles in all, so an enable never meets a
half-flushed port. Clearing ``ENABLE`` again during the sequence has no further
effect. Enabling the port starts it empty, with its transmit credits loaded
from ``TX_CREDITS`` and its lossless credits advertised as under "Credits and
port_up".

The input buffer of ``p`` discards its cells in one step, unicast and
multicast alike, and starts again empty with all 1,024 cells free, including
any free-list address lost to an uncorrectable error. Its flush drops reach
the counters as one count per class. Every other input drains its cells for
output ``p`` at up to one cell per matching, using the matchings in which it
sends no unicast cell. While any port is flushed, one matching in every eight
carries no unicast request at all, so an input that is matched in every other
matching still drains a cell every 16 cycles. Unicast throughput during step 3
is therefore 7/8 of what it would be. An input with ``n`` cells for ``p``
finishes its part in about ``2n`` cycles when it has no other matchings, and
in at most ``16n`` cycles when it is matched in all it can be, plus a few
cycles of handshake in both cases. The share of one matching in eight is
checked by ``request_agg_drain_share_p8``. The two drain times follow from it
and from the drain rate, and were not measured at the pins.

A multicast cell is counted by the copies it loses, never by its buffer
alone. Each copy taken from it for a port that is down (at arrival, when it
reaches the head of its queue, or later) adds one to ``FLUSH_DROPS`` of its
input and class, and a copy that was scheduled and then discarded by output
queue ``p`` adds one to ``FLUSH_DROPS`` of ``p``. The clear of input ``p``
adds one for each multicast cell it discards that still has a copy left to
schedule. A cell whose every copy has been scheduled or taken away has left
its queue, even if its input went down in the cycle after, so the clear does
not count it, also when its read-outs finish during the drain. A multicast
cell therefore adds at least one and at most its number of lost copies. For
example, a cell of input 7 for outputs 1, 3 and 6 whose three copies are
scheduled just before ports 7 and 1 go down adds exactly one, in
``FLUSH_DROPS`` of port 1, when output queue 1 discards its copy.

Multicast
---------

A multicast cell is sent once to every output of its fanout that is up. Its
copies need not leave together: the scheduler takes the outputs that are free
and not back-pressured in the class, and the rest follow in later matchings,
so a back-pressured output never holds up the copies to the others. A cell
leaves its multicast queue, and the next cell of the queue can be scheduled,
only once a copy has been scheduled for every output it still names.

An output of the fanout whose ``port_up`` is low in any cycle from the cell's
first beat on the pins to its last gets no copy, even when the port is up
again by the last beat. Neither does an output that is down when the cell
reaches the head of its queue, or that goes down before its copy is scheduled.
The missing copy is counted once in ``FLUSH_DROPS`` of the input and class. A
copy lost during arrival is counted with the cell's last beat, which can come
after ``PORT_STATUS.DISABLED`` is set. A cell that loses every output after
its first beat has passed the checks of "Errors and drops", so it is admitted
and stored as usual and then freed without being sent, and each output it lost
adds one to ``FLUSH_DROPS``. A port that comes up again while the cell waits
does not get the copy back.
This holds for every cell queued when the port is disabled, including those
still behind the head of their queue. The input notes, for each class and
output, how many queued multicast cells name the disabled output, and each of
them loses that output when it reaches the head, even if the port is up by
then. Such a copy is counted when its cell reaches the head, which can be
after ``PORT_STATUS.DISABLED`` is set. The notes of a class are cleared when
a reclaim walk of its multicast queue ends and when the input is
re-initialized, so cells that arrive afterwards keep every output that is up.

A claim and a removal of the same copy never meet. The scheduler decides
both from one registered copy of the port state: a claim needs the output up
in that copy and not noted, and a removal needs it down or noted. In the
cycle a port goes down the removal acts and no claim is made, and a claim
made in the cycle before has already left the head's residue. Each copy
therefore advances the input's claim count of its output and class once
(see "Unicast cells behind a multicast cell"), and that count never passes
the count of multicast cells enqueued for the output and class.

Multicast against unicast
~~~~~~~~~~~~~~~~~~~~~~~~~

In every matching each output chooses between the multicast cells that may
use it and the unicast requests for it by fabric priority (``LEVEL`` of the
class). A multicast cell of a higher level always takes the output and one of
a lower level never does. An output that no unicast cell takes in a
matching is given to a multicast cell that may use it, if the input of that
cell sends no unicast cell in the same matching.

At equal level a weighted turn decides, kept per output. We call a matching
contested at output ``j`` when, at its start, ``j`` has a unicast request of
level ``L`` and a multicast cell whose highest level is ``L`` may take ``j``.
Of every ``MCAST_WEIGHT + 1`` contested matchings at ``j``, multicast wins
the first ``MCAST_WEIGHT`` and unicast the last, in strict rotation from
reset. A weight of 0 gives every contested matching to unicast, so equal-level
multicast then reaches ``j`` only through matchings in which unicast leaves
it free. Lowering the weight below the current count of the rotation gives
the next contested matching to unicast and restarts the rotation.

The turn is measured at the pins like this. Input 0 sends unicast cells to
output 0 and inputs 1 to 7 send multicast cells whose fanout is output 0
alone, all in one class, both backlogged. Output 0 then sends a multicast
share of ``MCAST_WEIGHT / (MCAST_WEIGHT + 1)`` of its cells: 1/2 for weight 1,
3/4 for weight 3, and none for weight 0 while the unicast backlog lasts. The
share is counted over the cells sent while both sources are backlogged.

A conditional unicast request (section "Ordering") does not count for the
turn and does not make the output abstain, because the multicast claim of
that output is what it waits for.

Ordering
--------

For each input, output and class, cells leave in the order in which they
arrived, and none is lost or duplicated except by the counted drops above.
This holds for unicast and multicast cells together: a unicast cell never
overtakes an older multicast cell of the same input and class that names the
same output, and the reverse.

Where requests meet on one resource, the outcome is:

* Two matchings may take cells from the same queue two cycles apart. Each
  takes a different cell, in queue order, and a queue holding one cell is
  taken by one matching only.
* A cell that arrives in the same cycle as a matching takes the last cell of
  its queue joins the queue behind it. A cell can be taken by a matching only
  after its last beat is stored.
* A unicast cell stored in the same cycle as the claim of the older
  multicast cell ahead of it, for the same output and class, still leaves
  after that multicast cell. It becomes eligible for a matching after the
  claim, within the bounds given under "Unicast cells behind a multicast
  cell".
* A multicast cell whose fanout has no port left when it reaches the head of
  its queue is freed at once, and its lossless credit returns then. Any other
  multicast cell frees its buffer, and returns its credit, after the last
  copy has been read out of the input buffer.
* Cells of different inputs for one output, and cells of different classes,
  have no defined order between them. The matching and the transmit scheduler
  decide it.
* A credit returned in the same cycle as a cell of its class is picked is
  counted, so the count moves by zero.

The scheduler starts a matching every two cycles and each takes 14 cycles
from its snapshot to its issue, so up to seven older matchings are in flight
when a matching's requests are formed. A matching holds a pair while it has
matched it, or while the pair is in its snapshot and neither the input nor the
output is matched yet in it. A pair (i, j) is requested in class ``c`` while
the queue's count of cells not yet issued exceeds the number of older
matchings that have matched the pair in ``c``, so a queue that an older
matching only holds pending is still requested. Such a request is marked
clear when the count also exceeds the pending holds. A request that is not
clear is taken only while the older matchings that hold the pair in flight,
in any class, or have issued it since the snapshot are fewer than the cells
the snapshot counted for it. The engine keeps that count as one, or as two
for any count of two or more, so a request counted with three cells is
masked once two older matchings can take the pair. It applies this rule in
the starter, at every grant step and at the load of the completion pass,
from the state of the cycle before, and the completion pass ends maximal
over the requests open at its load. The rule never takes more cells than a
queue holds, because a hold only shrinks (a pending pair becomes matched or
is released) and an issue lowers the count in the same cycle as it ends its
hold.

A pending hold also ends early in one case. Six and seven cycles after its
snapshot (the last grant step and the completion load), an ordinary request
that was not clear holds nothing once the older matchings that have matched
the pair or issued it since the snapshot reach the cells its snapshot
counted. A match only turns into an issue, so such a request stays masked
until its load drops it, and a younger matching need not count it. The test
is made from the state of the cycle before, like the masks.

Two consequences can be seen at the ports. A queue holding one cell is taken
by exactly one matching. An input holding single cells for three outputs, and
nothing else competing, sends them in three consecutive matchings, one every
two cycles, with an ``ITER_BUDGET`` of two or more (unit targets
``test-match_engine_single_p4`` and ``_p8`` measure it at every budget, and
the top-level test ``review_three_single_cells`` at the reset budget of four).
With a budget of one in round-robin mode the second cell is taken in the
completion pass, and up to two matchings can pass before the third is taken.

With ``SCHED_CTRL.STARTER`` set, each matching first runs a
queue-proportional starter. Every input not taken by multicast proposes one
of its requested outputs, drawn with a probability proportional to the
pair's count of cells in the requested class (the schedulable count, which
saturates at 15). Each output accepts the proposal with the largest count,
and equal counts take turns. A proposal is always a request of the snapshot
and takes the snapshot's class, and one that the rule above masks is
dropped. The iterations and the completion pass then continue from the
starter's pairs, so the matching is still maximal.

A conditional request (see "Unicast cells behind a multicast cell") weighs
nothing in the draw unless its input claimed its output, in any class, in
one of the 7 cycles before the snapshot. Without such a claim the starter's
mask would drop it, because only the late fill in the snapshot cycle itself
could have unmasked it by then. An input whose requests all weigh nothing
proposes nothing, and the iterations take its pairs. Take input 0 with an
ordinary request for output 3 (count 1) and a conditional one for output 5
(count 7) that no claim has reached: input 0 proposes output 3 in every
matching, where it would have drawn output 5, and lost its proposal, 7 times
in 8.

``STARTER`` and ``ITER_BUDGET`` are read at each snapshot and kept by that
matching for its whole flight. A write therefore takes effect at the first
snapshot after the four cycles in which the units see the new value, and
matchings already in flight finish with the settings they started with.

Unicast cells behind a multicast cell
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each input counts, per class ``c`` and output ``j``, the multicast cells
enqueued that name ``j`` and the claims (and removals) of ``j``. A unicast
cell keeps the enqueue count it saw as its barrier. A cell whose barrier the
claim count has reached is released: it joins its VOQ's schedulable count
and is requested as described above. The multicast head of class ``c`` is
hidden from ``j`` while the VOQ's released cells outnumber the older
matchings that will take them first, so the head and the unicast cells ahead
of it leave in order.

The input buffer shows each VOQ to the multicast scheduler as holding one
released cell, two released cells, or as blocked (a cell whose barrier is
reached but which is not yet released, a cell in an ordinary release step, or
three or more released cells). The masks are registered, and a dequeue
reaches the scheduler's copy of them four cycles after the matching issues.
The scheduler counts as taking a cell first every older matching that has
matched the pair in class ``c`` (a hold alone does not count, because a
pending or conditional pair may still be withdrawn), and every matching that
has issued such a match in the cycles its dequeue is not yet shown. The rule
differs by stage:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Stage
     - Matches counted
     - Issues counted
     - Cells that can pass
   * - Early allocation
     - every matching in flight two cycles before the allocation
     - issued three or four cycles before the allocation
     - one or two
   * - Late fill
     - the two matchings just older, one cycle before the fill
     - issued two to four cycles before the fill
     - one

A blocked VOQ hides the head at both stages. Take U0, U1, M2 {5} at input 0
in one class, with U0 and U1 released. An early allocation may claim output
5 for M2 once two older matchings have matched (0, 5) in the class, or one
has and another issued such a match three or four cycles before the
allocation. A late fill may not claim it until one of the two cells has left
the masks.

A cell can also be released one claim early. The first unreleased cell of a
VOQ whose barrier is exactly one claim short, while the multicast head of its
class is valid and still names ``j``, is released conditionally, together
with the cells behind it that carry the same barrier. These cells form the
VOQ's conditional group, which request aggregation counts apart from the
schedulable count. Take U0, M1 {5}, U2 at input 0 in one class: U0 is
released at once, U2 waits for M1, and once M1 is the head and still names
output 5, U2 is released conditionally while M1 is still unclaimed.

The rules a verifier can check are these.

* A group is ordinary while the claim count has reached its barrier, and its
  cells then join the schedulable count. This is a level, so a cell released
  in the cycle of the claim (which the order unit sees one cycle after the
  scheduler makes it) is ordinary at once.
* A pair is requested conditionally in class ``c`` when no class qualifies
  with its schedulable count alone, and the schedulable and conditional
  counts of ``c`` together exceed the older matchings' matched holds of the
  pair in ``c``. The ordinary count takes the holds first. An issue takes a
  cell from the schedulable count, and from the conditional count only when
  the schedulable count is zero.
* Request aggregation updates both counts of a VOQ by one rule per cycle.
  The issue is judged on the counts as they stood before the cycle, a group
  that turns ordinary in the cycle then adds what is left of it to the
  schedulable count, and a walker step adds after both. With ``s`` and ``g``
  the two counts, ``f`` a group turning ordinary, and an issue taking from
  ``s`` (``i_s``, when ``s`` is above zero) or from ``g`` (``i_g``, when
  ``s`` is zero), the counts after the cycle are
  ``s - i_s + (g - i_g if f) + walker step`` and
  ``(0 if f, else g - i_g) + conditional walker step``. A conditional cell
  issued in the cycle its group turns ordinary is therefore counted once.
  Neither count goes below zero, because no issue finds both at zero
  (``count_no_underflow`` in the request aggregation checker), and the two
  together never exceed the VOQ's length (``counts_within_queue`` in the
  order unit's checker). Unit tests ``request_agg_coincide_p4`` and ``_p8``
  put an issue, a group turning ordinary and a walker step at every
  combination of offsets within three cycles.
* A conditional request is marked clear, as any other, only when the
  schedulable and conditional counts together exceed all the holds of the
  pair in the class, matched and pending, and a conditional pair in a
  snapshot is a pending hold like any other. A younger matching whose
  snapshot shows the same conditional cell is therefore masked while the
  older one still holds the pair, and each released cell is issued once.
* A conditional request of a matching with snapshot cycle ``S`` is unmasked
  by a claim of its input, class and output ``j`` that an older matching
  makes, in an early allocation or a late fill, in a cycle later than
  ``S - W``. Until then it is masked in the starter, in every grant step and
  at the load of the completion pass. A claim of the same input, class and
  output by the matching itself or by a younger one, made before the request
  is unmasked, drops the request at once: it is never taken and holds
  nothing from the next cycle on.
* ``W`` is 8 cycles, the sum of two minimum latencies that the checkers
  assert. A conditional release of VOQ (j, c) comes at least 6 cycles after
  the last claim of (c, j) at its input, because the group waits for a later
  head, which is shown only after the claim has moved the old head on. A
  conditional group reaches a snapshot at least 2 cycles after its release.
  So a claim made before ``S - W`` is a claim of an earlier head, and one
  made after it by an older matching is a claim of the head the request waits
  for (or of a later head, which needs that one claimed first). The window
  takes in the claims that the snapshot's conditional status could not yet
  count: the early allocation of the matching just older in cycle ``S - 1``
  and the late fill of the matching six numbers older in cycle ``S`` itself
  both unmask, while the early allocation of the matching itself in
  ``S + 1`` drops the request.
* Conditional requests are left out of the early allocation's weighted turn.
* A conditional request that is unmasked only after the completion load is
  offered once more in the issue build cycle, over the ports that the late
  fill left free. It can only have been unmasked by the late fill of one of
  the three matchings just older, each of which claims an output at most
  once, so among the requests one of them unmasked an output has one input.
  The step takes these sources in turn, oldest last, and in each every free
  input accepts one free output by round robin from the matching number.
  A source offers the open requests on the pairs its late fill claimed in
  any class. A claim in another class only offers a request that an earlier
  claim has unmasked, and such a request that was open at the load already
  has a matched end. An input left free then had no free output from that
  source, so the step is maximal over what it was offered, and no separate
  grant step is needed.
  A request still masked at that step is withdrawn, and its cell comes back
  as an ordinary request once its group turns ordinary.
* A matching is maximal over the requests open at its completion load,
  conditional ones included, and over the conditional requests unmasked
  after the load that are still open in the issue build cycle. The late
  fills of the three matchings just older all land in that window, so two
  of them can unmask requests of one matching. Take conditional requests
  (0, 5), (0, 6) and (1, 6), where the matching two older claims 6 for
  input 0 and the matching just older claims 5 for input 0 and 6 for
  input 1. The step takes the nearer source first, so input 0 takes 5 and
  input 1 takes 6, and the pair (0, 6) then finds its input matched. A
  single grant-and-accept step over all three pairs could instead leave
  input 1 and output 6 both free. The engine tests
  ``test-match_engine_cond_cases_p4``, ``_p8`` and ``_p32`` drive this case
  and a claim in each cycle from ``S - 10`` to ``S + 4``.
* For the hiding of the head, a conditional cell counts like a released cell
  only once its barrier is reached. A conditional cell short of its barrier
  is younger than the head, and a walker step that releases a cell
  conditionally does not hide the head.
* No multicast cell is read out for output ``j`` in class ``c`` before a
  unicast cell of VOQ (j, c) that arrived ahead of it at the same input has
  been dequeued. The input buffer's checker asserts this on a watched cell.
* The schedulable and conditional counts of a VOQ together never exceed its
  length. A drain by the disable sequence and the reclaim of a quarantined
  VOQ empty the group before the residues are removed, so the claim count's
  advance on a removal never turns drained cells ordinary. Request
  aggregation holds the counts of a flushed port's row and column at zero
  for the whole flush, and the input buffer drains a cell without an issue,
  so a drained cell lowers neither count, whether it was ordinary,
  conditional or not yet released.

When a head's residue is fully claimed, the scheduler holds the next cell of
its queue at most six cycles after the last claim (five in the common case,
six when a dequeue takes the link read port), provided the queue already
holds that cell and no other class of the input is waiting for its head to
be read. Heads of other classes that are waiting are read first, one in
each cycle that no dequeue takes, and the bound is not given for that case.
The input buffer's multicast checker asserts the bound as
``head_shown_in_time``, at the buffer's head outputs one cycle ahead of the
scheduler. A head that leaves with no claim at all waits until its buffer
is freed. The late fill of a matching may claim the new head in place of the
offer fixed at its snapshot, provided no younger matching in flight has
claimed any cell of the queue, so the claims for each output still follow
the queue's order.

A claim that reaches the barrier of a conditional group makes the group
ordinary at request aggregation at most four cycles after the claim: the
order unit sees the claim in the next cycle, the group reaches its barrier
in the one after, and the move to the schedulable count is sent in the next
cycle, or one later when an enqueue takes that cycle. A snapshot loaded
after that counts the cells as ordinary. The bound holds while no other
group event of the input waits and no top-up of a count at its limit takes
the cycle, and the order unit's checker asserts it as ``promote_in_time``.
A cell released by an ordinary walker step has no such bound, because the
walker serves every ready VOQ of the input in turn.

Rate of a mixed flow
--------------------

The throughput target holds for any mix of unicast and multicast cells. A
diagonal pattern can put a whole port's load on one input, output and class,
so one input sending unicast and multicast cells of one class in turn to one
output must keep up with that output's line rate. At 200 Gb/s a cell slot is
4.352 cycles, so the flow must move a unicast and multicast pair within four
matchings (eight cycles), with margin. Nothing is added at the pins: the
order rule above is unchanged, and no register or counter is new.

The top-level test ``review_mcast_alternate`` measures the flow at the pins
on the 8-port build (input 0, output 5, class 0, multicast fanout {5, 6}).
It offers a cell per 4.352-cycle slot with probability 0.95 and requires
99.5% of them delivered within 100 slots of the window's end, then
backlogs the input and requires the output to send at 0.995 of its line
rate. Before conditional release it measured 0.54 of the line rate in
``make test``, one pair per 16 cycles. With conditional release as first
specified it fell to 0.33, and with the rules of this section alone it sent
0.869 saturated, one pair per 10 cycles. With the early end of a pending
hold described under "Ordering" (``make test-review_mcast_alternate``) it
sends 0.9365 of the line rate in the window at load 0.95 (0.9409 offered),
delivering 100% of the offered cells in time, and 0.9999 saturated, one pair
per 8 cycles.

The two cycles came from a request that could no longer be taken. Take the
claim of a head for output 5 in the early allocation of matching n. The
unicast cell behind that head joins the next snapshot, n + 1, which counts
it together with the older cell that matching n - 4 has already matched.
Matching n - 1 requested the pair for that older cell alone, and n - 4's
match masks it at every step, but it held the pair pending until its
completion load. Matching n + 1 therefore saw two older matchings that
could take its two cells in its first two grant steps and matched the cell
in its third, so the next head was claimed one matching later. Once n - 1's
request stops holding the pair at its last grant step, n + 1 matches the
cell in its first grant step.

The cycle model ``dv/model/mixed_flow.py`` follows this flow through the
pipeline timing of the RTL (``python3 dv/model/mixed_flow.py --table``). It
reproduces the 16 cycles per pair of the design before conditional release,
and its figures for these rules and for variants of them are given in the
design review, after row 36.

Latency and targets
-------------------

Zero-load latency is measured from the last beat of a cell into the switch to
its first beat out. Its limit is 80 cycles.

For the queue and throughput targets of the requirements, waiting time is
latency less the pair's zero-load latency, mean queues follow from Little's
law, and delivered cells are counted after a drain.

Register map
------------

The register file is an APB4 slave with 32-bit data and 16-bit byte
addresses. Accesses are word aligned and ``paddr[1:0]`` is ignored. The slave
may insert wait states. An access to an unmapped or reserved address, or to a
port at or above ``NUM_PORTS``, completes with ``pslverr`` and has no other
effect, and a read of it returns zero. Writes to read-only registers are
ignored without error. ``pstrb`` applies to writes and ``pprot`` is ignored.
A register write takes effect in the units within four cycles of its
completion. Registers and counters are reset only by ``preset_n``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Reset
     - Meaning
   * - 0x0000
     - ``ID``
     - [31:0] RO
     - 0x4D435131
     - block identifier
   * - 0x0004
     - ``PARAMS``
     - [7:0], [15:8], [31:16] RO
     - 32, 8, 1024
     - ``NUM_PORTS``, number of classes, ``IB_CELLS``
   * - 0x0008
     - ``CLASS_ENABLE``
     - [7:0]
     - 0xFF
     - active classes
   * - 0x000C
     - ``SCHED_CTRL``
     - [0] ``STARTER``
     - 0
     - 0 round-robin, 1 queue-proportional
   * -
     -
     - [6:4] ``ITER_BUDGET``
     - 4
     - iSLIP iterations, stored as written, used clamped to 1 to 4
   * -
     -
     - [15:8] ``MCAST_WEIGHT``
     - 1
     - multicast turn weight against unicast
   * - 0x0010
     - ``PORT_UP_MIN``
     - [15:0]
     - 64
     - minimum low time of ``port_up`` in cycles
   * - 0x0014
     - ``CONFIG_STATUS``
     - [0] RO ``RESERVE_OVERCOMMIT``
     - 0
     - lossless reserves exceed ``IB_CELLS - IB_SPARE``
   * - 0x0020
     - ``IRQ_STATUS``
     - [4:0] W1C
     - 0
     - interrupt causes, below
   * - 0x0024
     - ``IRQ_ENABLE``
     - [4:0]
     - 0
     - interrupt enables

``irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. A cause that fires in the same cycle as its clear stays
set (see "Register timing" for the cycles). The causes are bit 0
``PROTOCOL_ERROR`` (a lossless overrun on any port), bit 1
``TX_CREDIT_ERROR``, bit 2 ``CONFIG_ERROR`` (set when
``RESERVE_OVERCOMMIT`` becomes one), bit 3 ``ECC_UNCORRECTABLE`` and bit 4
``ECC_CORRECTED``. Addresses 0x0070 to 0x00FF are reserved.

Error logs
~~~~~~~~~~

Six logs keep the first memory error of each kind. Log ``n`` has its status
at 0x0040 + 8 × ``n`` and its location at 0x0044 + 8 × ``n``.

.. list-table::
   :header-rows: 1

   * - n
     - Kind
   * - 0
     - input buffer, cell data, corrected
   * - 1
     - input buffer, cell data, uncorrectable
   * - 2
     - input buffer, pointer, corrected
   * - 3
     - input buffer, pointer, uncorrectable
   * - 4
     - output queue, cell data, corrected
   * - 5
     - output queue, cell data, uncorrectable

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Meaning
   * - 0x0
     - ``ECC_LOG_STATUS``
     - [0] W1C ``VALID``
     - 0
     - the log holds an error; writing one clears the whole log
   * -
     -
     - [1] RO ``OVERFLOW``
     - 0
     - a later error of this kind found the log full
   * -
     -
     - [12:8] RO ``PORT``
     - 0
     - port whose input buffer or output queue found the error
   * - 0x4
     - ``ECC_LOG_LOCATION``
     - [9:0] RO ``ADDRESS``
     - 0
     - cell address for data, pointer RAM word for pointers
   * -
     -
     - [13:12] RO ``BEAT``
     - 0
     - beat of the cell for data; for pointers 0 the free list, 1 the next
       pointers
   * -
     -
     - [18:16] RO ``LANE``
     - 0
     - 64-bit lane of the beat for data, zero for pointers
   * -
     -
     - [31:24] RO ``SYNDROME``
     - 0
     - overall parity in the top bit above the Hamming syndrome

A log takes an error only while ``VALID`` is zero, and the error sets
``VALID`` with its port and location. Any further error of the kind sets
``OVERFLOW``. When several ports report an error of one kind in the same
cycle, the lowest port number is logged and ``OVERFLOW`` is set. A write of
one to ``VALID`` clears ``VALID``, ``OVERFLOW`` and the fields, and an error in
the cycle of the clear is logged as the first after it (see "Register
timing").

An error is one read in which some lane was wrong: a beat read from an output
queue, a cell read out of an input buffer, or a pointer. The log records the
first failing lane of the first failing beat, and an uncorrectable lane or
beat is recorded before a corrected one, so a read with both is logged only as
uncorrectable. When the free list and the next pointers of one input report
in the same cycle, the free list's location is logged. An uncorrectable next
pointer also quarantines its queue (see "Link pointer errors"). The logs raise no
interrupt of their own: ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` in
``IRQ_STATUS`` are set by every error, logged or not.

Class registers
~~~~~~~~~~~~~~~

Class ``c`` (0 to 7) has its registers at 0x0100 + 0x20 × ``c``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Meaning
   * - 0x00
     - ``CLASS_CTRL``
     - [0] ``LOSSLESS``, [1] ``STRICT``, [6:4] ``LEVEL``
     - 0, 0, 0
     - lossless class, strict priority at egress, fabric priority (larger
       first)
   * - 0x04
     - ``QUANTUM``
     - [15:0]
     - 1
     - round-robin quantum in cells. A class that is not ``STRICT`` and has
       ``QUANTUM`` 0 sends nothing once the deficit left from an earlier
       quantum is spent, and its cells stay in the output queue.
   * - 0x08
     - ``ADMIT``
     - [3:0] ``ALPHA_EXP``, [7:4] ``BETA_EXP``
     - 0, 1
     - signed exponents of the admission factors
   * - 0x0C
     - ``LL_CREDITS``
     - [10:0]
     - 64
     - lossless credits and reserve per input
   * - 0x10
     - ``OQ_LIMIT``
     - [8:0]
     - 256
     - output-queue limit of the class in cells; the class is held back at
       its inputs from ``OQ_LIMIT`` − 12 cells, so a limit of 12 or less
       stops the class at this output. Every class is also held back while
       the cells of the output queue, each counted from its matching, reach
       ``OQ_CELLS`` − 12 in all, so limits that add up to more than
       ``OQ_CELLS`` promise no class its limit.
   * - 0x14
     - ``TX_CREDITS``
     - [15:0]
     - 128
     - downstream credits per output loaded at ``port_up``

Port registers
~~~~~~~~~~~~~~

Port ``p`` has its registers at 0x0800 + 0x20 × ``p``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Meaning
   * - 0x00
     - ``PORT_CTRL``
     - [0] ``ENABLE``
     - 0
     - port enable
   * - 0x04
     - ``RATE_INC``
     - [16:0]
     - 0x10000
     - pacer increment in 1/65536 cell per cycle
   * - 0x08
     - ``CLASS_MAP``
     - [3h+2:3h] for header class h
     - 0xFAC688
     - mapped class of each header class (identity at reset)
   * - 0x0C
     - ``PORT_STATUS``
     - [0] RO ``PORT_UP``, [1] RO ``ENABLED``, [2] RO ``DISABLED``
     - 0, 0, 0
     - ``port_up``, the configured enable, and the port down with no disable
       sequence under way. ``DISABLED`` is zero during ``preset_n`` and
       becomes one when the flush that follows it has finished. It also reads
       one while an enabled port waits out ``PORT_UP_MIN``, and clears one
       cycle before ``port_up`` rises, so a read of that cycle returns
       ``PORT_UP`` and ``DISABLED`` both zero.

Counters
~~~~~~~~

Counters are 48 bits wide, read only and wrap. Each takes eight bytes: the
low word at +0 and bits [47:32] in [15:0] of the word at +4. A read of a low
word returns bits [31:0] and copies bits [47:32] into a holding register,
which a read of any high word returns, so software reads the low word first.
The holding register reads zero after ``preset_n`` until a low word is read.
Writes to counter addresses are ignored without error. No event is lost or
counted twice, at any rate.

A counter lags its events by a bounded time. An event is included in every
read of its counter whose APB transfer starts (``psel`` first high) 32 or more
cycles after the event's cycle at the pins:

.. list-table::
   :header-rows: 1

   * - Counters
     - Event cycle
   * - ``RX_CELLS``, ``CONGESTION_DROPS``, ``NODEST_DROPS``, ``CRC_ERRORS``,
       ``CLASS_ERRORS``, ``PROTOCOL_ERRORS``, ``DISABLED_DROPS``, and
       ``QUARANTINE_DROPS`` of a cell that arrives for a quarantined queue
     - the cell's last beat on ``rx_*``
   * - ``FRAMING_ERRORS``
     - the beat on ``rx_*`` that causes the error
   * - ``TX_CELLS``
     - the cell's first beat on ``tx_*``
   * - ``TX_CREDIT_ERRORS``
     - the ignored credit on ``tx_credit_*``

The flush drops of a disable sequence are included in a read that starts
after ``PORT_STATUS.DISABLED`` reads one, except the multicast copies counted
later, with the last beat of their cell or at the head of its queue (see
"Port disable"). The other
events (``QUARANTINE_DROPS`` of a reclaim walk, ``OQ_POISON_DROPS``,
``EGRESS_POISON_DROPS`` and ``ECC_CORRECTED``) are timed from events
inside the switch, and "Register timing" gives their bounds.

Counter ``k`` of port ``p`` and class ``c`` is at 0x4000 + 8 × (64 × ``p`` +
8 × ``c`` + ``k``).

.. list-table::
   :header-rows: 1

   * - k
     - Name
     - Counts
   * - 0
     - ``RX_CELLS``
     - cells admitted at input ``p`` in class ``c``. A cell that is admitted
       and then ended by a framing error is not counted here, only in
       ``FRAMING_ERRORS``.
   * - 1
     - ``TX_CELLS``
     - cells sent by output ``p`` in class ``c``
   * - 2
     - ``CONGESTION_DROPS``
     - lossy cells refused by admission
   * - 3
     - ``NODEST_DROPS``
     - cells without a destination that is up
   * - 4
     - ``QUARANTINE_DROPS``
     - cells dropped for a quarantined queue: cells behind a bad next pointer,
       and cells that arrive while their queue is quarantined
   * - 5
     - ``FLUSH_DROPS``
     - cells discarded by a port disable, at input ``p``, in output queue
       ``p``, or on the transmit side of ``p``
   * - 6
     - ``OQ_POISON_DROPS``
     - cells with an uncorrectable error dropped at output ``p``
   * - 7
     - unused
     - reads zero, and an access completes without ``pslverr``

Counter ``k`` of port ``p`` is at 0x8000 + 8 × (8 × ``p`` + ``k``).

.. list-table::
   :header-rows: 1

   * - k
     - Name
     - Counts
   * - 0
     - ``CRC_ERRORS``
     - header CRC mismatches
   * - 1
     - ``FRAMING_ERRORS``
     - framing errors
   * - 2
     - ``CLASS_ERRORS``
     - cells with a class error
   * - 3
     - ``PROTOCOL_ERRORS``
     - lossless cells above the reserve
   * - 4
     - ``DISABLED_DROPS``
     - cells received while ``port_up`` was low
   * - 5
     - ``TX_CREDIT_ERRORS``
     - downstream credits above ``TX_CREDITS``
   * - 6
     - ``EGRESS_POISON_DROPS``
     - cells with an uncorrectable error in the output queue
   * - 7
     - ``ECC_CORRECTED``
     - single-bit errors corrected at this port's input buffer and output
       queue

Register timing
~~~~~~~~~~~~~~~

Interrupt causes, error logs and the counters below follow their events by
a fixed number of cycles. In the table, cycle 0 is the event, and a read is
placed by the cycle in which its APB transfer starts (``psel`` first high).
A read returns the state of the cycle after its start, so "reads from
``n``" means that every read starting in cycle ``n`` or later shows the
effect and no read starting earlier does. The ``irq`` column gives the cycle
in which ``irq`` rises when the cause is enabled and ``irq`` was low. A write
completes in the cycle in which ``psel``, ``penable`` and ``pready`` are high.

.. list-table::
   :header-rows: 1
   :widths: 34 36 15 15

   * - Event (cycle 0)
     - Effect
     - Reads from
     - ``irq``
   * - first beat on ``rx_*`` of a lossless cell with no reserve left
     - ``IRQ_STATUS.PROTOCOL_ERROR``
     - 7
     - 9
   * - ignored credit on ``tx_credit_*``
     - ``IRQ_STATUS.TX_CREDIT_ERROR``
     - 2
     - 4
   * - write completing that takes the lossless reserves above
       ``IB_CELLS - IB_SPARE``
     - ``CONFIG_STATUS.RESERVE_OVERCOMMIT``, ``IRQ_STATUS.CONFIG_ERROR``
     - 1
     - 3
   * - output queue error in beat ``k`` of a cell, cycle 0 being the cycle in
       which its first beat leaves on ``tx_*`` (or would leave, for a cell
       dropped as poisoned)
     - ``IRQ_STATUS.ECC_CORRECTED`` or ``ECC_UNCORRECTABLE``, log 4 or 5
     - ``k`` − 2
     - ``k``
   * -
     - ``ECC_CORRECTED`` of the output
     - ``k`` − 3
     -
   * - the same, for a cell dropped as poisoned
     - ``EGRESS_POISON_DROPS`` of the output
     - 1
     -
   * - input buffer data error in the read-out of a unicast cell, cycle 0
       being the cycle in which the cell's lossless credit shows on
       ``rx_credit_*`` with no other credit of the input queued (two cycles
       after its last beat is read out)
     - ``IRQ_STATUS.ECC_CORRECTED`` or ``ECC_UNCORRECTABLE``, log 0 or 1
     - 0
     - 2
   * -
     - ``ECC_CORRECTED`` of the input
     - −1
     -
   * -
     - ``OQ_POISON_DROPS`` of the output and class, for an uncorrectable
       error
     - 0
     -
   * - buffer of a quarantined queue freed (by the reclaim walk or as an
       arrival drop), cycle 0 being the cycle in which its lossless credit
       shows, with no other credit of the input queued
     - ``QUARANTINE_DROPS`` of the input and class
     - −2
     -
   * - pointer read of an input buffer with an error, when no other pointer
       error of the input waits to be reported
     - ``IRQ_STATUS.ECC_CORRECTED`` or ``ECC_UNCORRECTABLE``, log 2 or 3
     - 3
     - 5
   * -
     - ``ECC_CORRECTED`` of the input
     - 2
     -
   * - write of one to a bit of ``IRQ_STATUS`` completing
     - the bit clears, and ``irq`` falls in cycle 2 if no enabled cause is
       left
     - 1
     -
   * - write of one to ``ECC_LOG_STATUS.VALID`` completing
     - the log empties
     - 1
     -

A pointer read is internal, so its row has no cycle at the pins. The free
list and the next pointers of an input can both report in one cycle, and
the input then reports one pointer error per cycle, so each row of a later
error moves a cycle later for every error ahead of it. A data error of a
multicast read-out and the poisoned read-out of a match for a quarantined
queue have no credit to show them at the pins, and no bound is given for
them from a pin event.

Clears follow from the table. An effect whose reads start from cycle
``n`` falls in the cycle of a clear that completes in cycle ``n``. Such an
effect survives the clear: the cause stays set, or the error is logged as
the first after the clear. Effects with reads from ``n − 1`` or earlier are
cleared. For example, a corrected error in beat 0 of an output-queue cell
whose first beat leaves in cycle ``T`` survives a clear of its log that
completes in cycle ``T − 2`` and is cleared by one that completes in cycle
``T − 1``.

The top-level tests check these rows at the pins on the 8-port build:
``counter_timing`` the protocol and credit errors, with a read one cycle
before the first allowed read and one on it, and the ``irq`` cycle;
``reserve_overcommit`` the configuration error and the ``irq`` fall after a
clear; ``ecc_log_clear_same_cycle`` the output-queue rows, by a clear moved
one cycle at a time across the four beats of a cell and by reads of
``ECC_CORRECTED`` planned around its first beat; ``ecc_oq_data`` and
``ecc_ib_data`` the ``irq`` cycle and one counter read of each data row;
``quarantine_owner_tag8`` one read of ``QUARANTINE_DROPS`` during a reclaim
walk. For ``EGRESS_POISON_DROPS`` and ``OQ_POISON_DROPS`` the tests check
only that reads started after the row's cycle count the drop. The pointer
rows are not checked at the pins.

Writes act on ``port_up`` and the transmit credit count as follows. With
cycle 0 the completion of the write:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Write
     - Effect
   * - ``PORT_CTRL.ENABLE`` set, or ``PORT_UP_MIN`` lowered, while
       ``port_up`` is low and no disable sequence runs
     - ``port_up`` rises in cycle 3, or once it has been low for the new
       ``PORT_UP_MIN`` cycles if that is later
   * - ``PORT_UP_MIN`` raised while ``port_up`` is low
     - holds ``port_up`` low until the new value is met, unless the old one
       let it rise by cycle 2
   * - ``TX_CREDITS``
     - loaded by every rise of ``port_up`` in cycle 1 or later

``port_up_min_runtime`` checks the rise after ``PORT_UP_MIN`` is raised or
lowered, and ``tx_credits_runtime`` a ``TX_CREDITS`` write completing one
cycle before a rise and one completing in the cycle of the rise.
