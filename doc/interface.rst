Interface specification
=======================

Urbana-T2T sits between the exchange-facing MAC and the order session engine.
It takes two redundant market-data lines, keeps one in-order message stream
from them, and sends two- and three-leg order groups to the session engine while the
frame that triggered them is still arriving. Software configures it over
APB, and the session engine reports fills back.

Everything runs on one clock, ``i_clk`` (360 MHz), with one synchronous
active-low reset, ``i_rst_n``. All inputs are sampled and all outputs change
on the rising edge of ``i_clk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 8 68

   * - port
     - dir
     - width
     - description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_a_valid``, ``i_b_valid``
     - in
     - 1
     - feed word valid
   * - ``i_a_data``, ``i_b_data``
     - in
     - 32
     - feed word, frame byte 0 of the word in bits [7:0]
   * - ``i_a_keep``, ``i_b_keep``
     - in
     - 4
     - valid bytes of the last word (bit n for byte n); all ones on other words
   * - ``i_a_last``, ``i_b_last``
     - in
     - 1
     - last word of the frame
   * - ``i_a_err``, ``i_b_err``
     - in
     - 1
     - MAC error for the frame, valid with ``last``
   * - ``o_ord_valid``
     - out
     - 1
     - order beat valid
   * - ``i_ord_ready``
     - in
     - 1
     - session engine takes the beat
   * - ``o_ord_data``
     - out
     - 512
     - one 64-byte order record, record byte 0 in bits [7:0]
   * - ``o_ord_last``
     - out
     - 1
     - last beat of a burst
   * - ``o_ord_abort``
     - out
     - 1
     - with ``last``: discard the whole burst
   * - ``i_rpt_valid``
     - in
     - 1
     - session report valid
   * - ``o_rpt_ready``
     - out
     - 1
     - report taken
   * - ``i_rpt_data``
     - in
     - 60
     - session report (see `Session reports`_)
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 20
     - APB byte address
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - APB data
   * - ``i_pstrb``
     - in
     - 4
     - APB write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB completion and error
   * - ``o_log_tvalid``, ``i_log_tready``, ``o_log_tdata`` (64), ``o_log_tlast``
     - out, in
     - 
     - decision log, AXI4-Stream master (see `Decision log`_)
   * - ``o_kill``
     - out
     - 1
     - kill switch state
   * - ``o_irq``
     - out
     - 1
     - level interrupt, see the register map

Feed lines
----------

Each line carries whole Ethernet frames from the destination MAC address
through the FCS, four bytes a word. There is no ready signal, because the
MAC cannot be stalled, so the block takes a word on every cycle on both
lines indefinitely. ``valid`` can drop inside a frame (a gap) and a new frame
can start in the cycle after ``last``. ``keep`` is meaningful only with
``last``. ``err`` is the MAC's own error flag for the frame and is sampled
with ``last``.

The frame and message formats, the header checks and the frame error rules
are specified in the feed protocol document (see *Feed protocol*). A frame
that fails a header check is dropped and counted by reason. A frame that
passes is parsed as it arrives, and its messages can act before its end. Its
verdict at ``last`` (FCS, MAC error, runt, truncation, UDP length, message
count, message format) decides whether what it did stands.

During reset, and until the initialisation walk after reset has finished,
words on both lines are ignored and each frame that starts in that time is
counted as an initialisation drop. After reset the first valid word on a
line is taken as the start of a frame, so a frame cut by the reset shows up
as a header drop or a bad frame and never acts.

The two lines carry the same packets, identified by a 64-bit packet
sequence. The arbitration rules (first copy wins, duplicates, standby
capture, gaps, the gap window and resynchronisation) are in *Feed arbiter*.

Order port
----------

A beat carries one 64-byte order record. A group is one record a leg, leg a
first, then leg b and, for a basket, leg c, so a pair's group is two beats
and a basket's three. Every group triggered by one frame goes out in one burst, which ends
with ``o_ord_last``. The final beat of a burst is held back until the
frame's verdict is known, so a burst can stay open for the length of a
frame. When another group of the same frame is decided meanwhile, the held
beat goes out as an ordinary beat and the new group continues the burst.

``o_ord_abort`` is meaningful only with ``o_ord_last``. When it is set, the
session engine discards the whole burst. A burst is aborted when its frame
turns out bad (FCS or MAC error, runt, truncation, length or count mismatch,
or when its packet is withdrawn) and when the kill switch fires while it is
open. A burst cut short by the kill switch ends at the next beat, which need
not complete a group.

``o_ord_valid``, ``o_ord_data``, ``o_ord_last`` and ``o_ord_abort`` hold
while ``o_ord_valid`` is high and ``i_ord_ready`` is low. The session engine
may hold ``i_ord_ready`` low for any time. Bursts go out in frame order, and
the groups of one burst in decision order.

After every reset, before any group, the block sends one beat with
``o_ord_last`` and ``o_ord_abort`` set and the data zero. It ends any burst
that the session engine still holds open from before the reset, and it has
no effect when none is open.

Order record
~~~~~~~~~~~~

All fields are little-endian. Bytes not listed are zero.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - content
   * - 0-3
     - order ID
     - ``pair << 24 | serial``, where the serial counts the pair's decisions
       from zero after reset
   * - 4
     - leg
     - 0 for leg a, 1 for leg b, 2 for leg c
   * - 5
     - side
     - 0 buy, 1 sell
   * - 6
     - action
     - 0 enter long spread, 1 enter short spread, 2 exit, 3 drain exit
   * - 8-11
     - instrument ID
     - the feed's 32-bit instrument ID
   * - 12-15
     - quantity
     - unsigned, in lots
   * - 16-19
     - price
     - signed ticks, the leg's ask for a buy and its bid for a sell
   * - 20-21
     - pair
     - pair number
   * - 22-23
     - epoch
     - configuration epoch of the decision
   * - 24-31
     - packet sequence
     - sequence of the packet that carried the decisive message
   * - 32-33
     - message index
     - index of the decisive message in its packet
   * - 34-35
     - frame ID
     - forwarded-frame number of that packet
   * - 36-37
     - slot
     - the leg's book slot

Session reports
---------------

The session engine reports on every leg that it received in a burst that
ended without abort. A report is taken when ``i_rpt_valid`` and
``o_rpt_ready`` are both high, at most one a cycle. ``o_rpt_ready`` is low
during reset and the initialisation walk, and it drops while the pair FSM's
report queue is full (for example while risk has no free cycle to apply
position updates). The session engine holds a report until it is taken.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 31:0
     - order ID
     - as in the order record
   * - 55:32
     - quantity
     - lots filled by this report (zero for a reject or a plain final)
   * - 56
     - leg, low bit
     - with bit 59, the leg number: 0 for leg a, 1 for leg b, 2 for leg c
   * - 57
     - final
     - no more reports follow for this leg
   * - 58
     - reject
     - the leg was refused (final)
   * - 59
     - leg, high bit
     - set only for leg c, so an engine that never sends a basket leaves it
       low

A report whose leg number is 3, or 2 on a pair's group, names no leg of an
outstanding group and is dropped like any other unmatched report.

A leg can get any number of fill reports, and exactly one final report.

Every group of a burst that ended without abort becomes outstanding when the
session engine takes the burst's last beat (``o_ord_valid``,
``i_ord_ready`` and ``o_ord_last`` high, ``o_ord_abort`` low), and the
session engine may report on it from the next cycle on. The group stays
outstanding until every one of its legs has had its final report taken, even
while the block is still processing that last final report. A report
on an outstanding group is never lost. The block either takes it and applies
it, or holds ``o_rpt_ready`` low until it can, however many groups the burst
had and whatever else the block reports meanwhile. An exchange's round trip
is far longer than the burst's outcomes take inside the block, so only an
engine that refuses a leg on its own comes near this bound.

A report is dropped, and counts once in ``ST_RPT_UNMATCHED`` (statistics
event 43), when in the cycle it is taken its order ID names no outstanding
group, or names one whose leg has already had its final report taken. So
are a report taken in the same cycle as its burst's last beat, a report on
an aborted or rejected group and a report on a leg of quantity zero, which
is final from the start. A dropped report changes nothing else. What an
applied report does to the pair's state, positions and open quantities is
specified in *Decision, risk and order builder*.

For example, a burst of three groups whose last beat is taken in cycle 500
has all three groups outstanding from cycle 501. A reject on leg b of the
third group taken in cycle 501 is applied, and the same report taken in
cycle 500 is dropped and counted.

APB
---

The APB4 slave has a 20-bit byte address and 32-bit data. Accesses are
32-bit, so ``i_pstrb`` must be all ones on a write, and ``i_pprot`` is
ignored. Every transfer has at least one wait state. Accesses to the
configuration tables and the command registers also wait until the
initialisation walk after reset has finished, and accesses to the banked
tables wait while a commit is in flight. No transfer completes while
``i_rst_n`` is low. The register map, every register's reset value, the wait
rules and the ``o_pslverr`` rules are in *Register map*.

Status outputs
--------------

``o_kill`` is the kill switch. Software sets and clears it, and the risk unit,
the pair FSM (a pending timeout, or a legged pair when configured) and the
integrity monitor (any violation, see *Integrity monitor*) set it. Reset
leaves it set. While it is set no group starts on the order port and
every decision is rejected.

``o_irq`` is a level, the OR of the enabled interrupt status bits.

Decision log
------------

The decision log writes one record for every decision that reached risk,
once the decision's outcome is known, and sends the records to session
software as an AXI4-Stream master. A record is eight 64-bit beats, beat 0
first, with ``o_log_tlast`` high on beat 7 and on no other beat. The port has
no other sideband signals. A record holds the decision's message, pair,
epoch, action, outcome and reason, and the timestamps of the stages its
trigger passed, taken from the integrity monitor as a 64-bit base and
16-bit deltas. The unit is ``ut_audit`` (see *Decision log* in the design
documents).

Records and their order
~~~~~~~~~~~~~~~~~~~~~~~

Every decision that the pair FSM sends to risk gets exactly one outcome
(*Decision, risk and order builder*, Rejects and aborts), and each outcome
writes one record:

* a risk reject, with outcome 3 and risk's reason, including
  ``REJ_RISK_QUEUE``;
* a builder outcome, which is sent (0), aborted by its frame (1), aborted by
  the kill switch (2) or rejected by the builder (3, with ``REJ_BUILD_QUEUE``
  or ``REJ_KILL``).

A group counts as sent once the session engine has taken the last beat of
its burst (``o_ord_valid``, ``i_ord_ready`` and ``o_ord_last`` high,
``o_ord_abort`` low).

Records leave in the order of their outcome cycles, which are the cycles in
which risk presents the reject and the builder presents the outcome. When a
risk reject and a builder outcome fall in the same cycle, the reject's record
comes first. Builder outcomes keep the builder's order. ``serial`` numbers
the records written since reset, from 0 and without gaps, so a gap in the
serials read from the port shows records that a full ring discarded.

``LOG_CTRL.ENABLE`` (reset 1) is sampled in the outcome cycle. An outcome
in a cycle with ``ENABLE`` clear writes no record and takes no serial.
Records already in the ring still leave on the port.

Record layout
~~~~~~~~~~~~~

The record is ``log_rec_t`` in ``ut_pkg``. Beat n is bits ``64n+63:64n`` of
the packed record and leaves as ``o_log_tdata[63:0]``. Reserved bits are
zero.

.. list-table::
   :header-rows: 1
   :widths: 8 10 16 66

   * - beat
     - bits
     - field
     - content
   * - 0
     - 63:0
     - ``seq``
     - packet sequence of the decisive message
   * - 1
     - 63:0
     - ``ts_base``
     - timestamp of the message's ingress stage
   * - 2
     - 15:0
     - ``msg_idx``
     - index of the decisive message in its packet
   * - 2
     - 23:16
     - ``pair``
     - pair number
   * - 2
     - 39:24
     - ``epoch``
     - configuration epoch of the decision
   * - 2
     - 41:40
     - ``action``
     - 0 enter long spread, 1 enter short spread, 2 exit, 3 drain exit
   * - 2
     - 43:42
     - ``outcome``
     - 0 sent, 1 aborted by frame, 2 aborted by kill, 3 rejected
   * - 2
     - 47:44
     - ``reason``
     - reject reason (``reject_e``): 1 kill, 2 band, 3 size, 4 position,
       5 gross, 6 global rate, 7 pair rate, 8 risk queue, 9 builder queue;
       0 for outcomes 0 to 2
   * - 2
     - 49:48
     - ``lane``
     - fan-out lane of the trigger
   * - 2
     - 56:50
     - ``tag``
     - monitor tag of the message
   * - 2
     - 58:57
     - ``legs``
     - leg count of the decision's group, 2 for a pair and 3 for a basket
   * - 2
     - 63:59
     - reserved
     -
   * - 3
     - 31:0
     - ``order_id``
     - the group's order ID, as in the order record
   * - 3
     - 47:32
     - ``frame_id``
     - forwarded-frame number of the packet
   * - 3
     - 63:48
     - ``d_lookup``
     - delta of the lookup stage
   * - 4
     - 15:0, 31:16, 47:32, 63:48
     - ``d_field``, ``d_book``, ``d_fanout``, ``d_estimate``
     - deltas of the decisive field, book, fan-out and estimate stages
   * - 5
     - 15:0, 31:16, 47:32, 63:48
     - ``d_compare``, ``d_decide``, ``d_risk``, ``d_order``
     - deltas of the compare, decide, risk and order stages
   * - 6
     - 15:0, 31:16
     - ``d_beat``, ``d_verdict``
     - deltas of the first-beat and verdict stages
   * - 6
     - 63:32
     - reserved
     -
   * - 7
     - 63:0
     - ``serial``
     - record number since reset

``seq``, ``msg_idx``, ``frame_id``, ``tag`` and ``lane`` come from the
decision's trace, ``epoch``, ``action`` and ``legs`` from the decision, and
``order_id`` and ``pair`` from the outcome.

Timestamps
~~~~~~~~~~

Timestamps count ``i_clk`` cycles. Cycle 0 is the first cycle after reset
with ``i_rst_n`` high, the same count that ``MON_NOW`` reads. A stage's
timestamp is the cycle of its reference event below, which the units place
with their tap delays (see *Integrity monitor*). The message stages are
found by the record's tag, the lane stages by tag and lane.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - stage
     - kind
     - reference cycle
   * - ingress
     - message
     - the port cycle that carried the last byte of the message's header
       word, taken as the cycle its token leaves the arbiter minus 2
   * - lookup
     - message
     - the lookup result of its instrument field
   * - field
     - message
     - the port cycle that carried the last byte of the ask price word,
       taken in the same way
   * - book
     - message
     - the book write of the message
   * - fan-out
     - lane
     - the lane's pair update first enters the pair stream
   * - estimate
     - lane
     - the estimator takes the pair update
   * - compare
     - lane
     - the comparator signal leaves the estimator (``o_sig_valid``)
   * - decide
     - lane
     - the FSM's output cycle of the decision
   * - risk
     - lane
     - risk's pass or reject (``o_dec_valid`` or ``o_rej_valid``)
   * - order
     - lane
     - the group leaves the builder's queue
   * - first beat
     - lane
     - the group's first beat is taken (``o_ord_valid`` and ``i_ord_ready``)
   * - verdict
     - lane
     - the builder presents the outcome (``o_out_valid``)

``ts_base`` is the ingress timestamp. Each delta is the stage's timestamp
minus ``ts_base``, or 0xFFFE when that is 0xFFFE or more. A delta is 0xFFFF
when the trigger did not reach the stage. A stage counts as reached when
the log holds an event of that stage for the record's tag (and lane) with a
timestamp from ``ts_base`` to the outcome cycle, both included. The log keeps
the latest event of each stage for each tag and lane. The verdict stage is
the outcome cycle itself for a builder outcome, and is never reached by a
risk reject.

.. list-table:: Stages reached by each outcome
   :header-rows: 1
   :widths: 40 60

   * - outcome
     - deltas that are 0xFFFF
   * - risk reject
     - ``d_order``, ``d_beat``, ``d_verdict``
   * - builder reject, ``REJ_BUILD_QUEUE``
     - ``d_order``, ``d_beat``
   * - builder reject, ``REJ_KILL``
     - ``d_beat``, and ``d_order`` unless the builder raises the order
       stage when it removes the group (*Decision, risk and order builder*)
   * - sent, aborted by frame, aborted by kill
     - none
   * - any, when the monitor lost an event of the trigger
     - the stage of the lost event

Message tags
~~~~~~~~~~~~

Every BBO message gets a 7-bit tag when its header reaches the book, and the
monitor and the log find the message's stages by it. The first BBO after
reset takes tag 0. Every later BBO takes the first tag after the previous
BBO's tag, counting modulo 128, that is not held. Each decision holds the
tag of its message as the table gives, with both ends included. ``t_risk``
is the risk stage's timestamp, ``t_out`` the outcome cycle and ``t_log``
the cycle in which the log takes the outcome out of its queue.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - decision
     - holds its tag
   * - passed by risk, ``ENABLE`` set at ``t_out``
     - from ``t_risk + 1`` to ``t_log``
   * - passed by risk, ``ENABLE`` clear at ``t_out``
     - from ``t_risk + 1`` to ``t_out``
   * - rejected by risk, ``ENABLE`` set at ``t_out``
     - from ``t_out + 2`` to ``t_log``
   * - rejected by risk, ``ENABLE`` clear at ``t_out``
     - never

``t_log`` is 5 cycles before the record is written into the ring (see
`Flow control`_), which is ``t_out + 6`` when no earlier record waits. A
builder outcome lost to a full queue (see `Ring, fill and overflow`_) holds
its tag only to ``t_out + 1``, and a lost risk reject does not hold it.

The book judges the holds as they were in cycle ``T - 1``, where ``T`` is
the ingress timestamp of the message that takes the new tag. A tag that is
held in that cycle is skipped. If every tag but the previous BBO's is held,
the next one in order is taken anyway, and the monitor reports the reuse.
That needs decisions of more than 126 messages waiting at once, far more
than the builder's queue of 8, one frame's burst (at most 45 BBO messages)
and the log's queues hold in any traffic that keeps the monitor within 40
cycles.

As a result, a group that waits at the order port keeps its tag for as long
as the port holds it up, and no later message takes the tag until the
group's record has read its timestamps. Backpressure alone therefore never
makes the monitor report a tag reuse, and a record's timestamps always
belong to its own message. When every outcome comes within about 1,000
cycles of its message, as in traffic without long backpressure, no tag is
held when its turn comes at line rate, and the tags count BBO messages
modulo 128. Under long backpressure the tags of the waiting groups are
skipped, once or several times, and the tags of later messages step past
them.

Timestamps against the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three stages can be placed from what a testbench sees at the ports. Let
``P_h`` be the port cycle that carries the last byte of the message's header
word, ``P_f`` the port cycle that carries the last byte of its ask price, and
``B`` the cycle in which the group's first beat is taken.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - value
     - equals
   * - ``ts_base + d_beat``
     - ``B``, for every record that reached the first-beat stage
   * - ``ts_base``
     - ``P_h`` for a packet forwarded live with the arbiter's skid empty,
       and ``P_h + 1`` with the skid full
   * - ``ts_base + d_field``
     - ``P_f`` and ``P_f + 1`` in the same cases
   * - ``d_field``
     - ``P_f - P_h`` when both words leave with the skid in the same state
       (5 for a message whose words arrive back to back)
   * - ``d_beat - d_field``
     - ``B - P_f`` with the skid empty, which is the measured latency from
       the decisive byte to the first beat when the beat is taken in the
       cycle it is first presented, and one less with the skid full

The ingress and field stages are stamped two cycles before their tokens
leave the arbiter, which are the parser's field assembly and the arbiter's
output register (*Line parser* and *Feed arbiter*, Latency). A replayed
packet leaves the arbiter later than its port cycles, and its two stamps
are still the arbiter output cycle minus 2, so for it only the first row
holds. The other stages are internal, and their units' documents give their
distance from the ports.

Example
~~~~~~~

A group of pair 0x2A, decided on the fourth message (index 3) of packet 452
in forwarded frame 17, entered long in epoch 5 on lane 2 of tag 0x25 and was
sent. The last byte of its message's header word was on the feed port at
cycle 8,000, and the record is the tenth written since reset.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - beat
     - ``o_log_tdata``
     - fields
   * - 0
     - ``0x0000_0000_0000_01C4``
     - ``seq`` 452
   * - 1
     - ``0x0000_0000_0000_1F40``
     - ``ts_base`` 8,000
   * - 2
     - ``0x0496_0000_052A_0003``
     - ``msg_idx`` 3, ``pair`` 0x2A, ``epoch`` 5, ``action`` 0,
       ``outcome`` 0, ``reason`` 0, ``lane`` 2, ``tag`` 0x25, ``legs`` 2
   * - 3
     - ``0x0005_0011_2A00_0007``
     - ``order_id`` 0x2A00_0007, ``frame_id`` 17, ``d_lookup`` 5
   * - 4
     - ``0x0008_0008_0007_0005``
     - ``d_field`` 5, ``d_book`` 7, ``d_fanout`` 8, ``d_estimate`` 8
   * - 5
     - ``0x0014_0013_0011_0010``
     - ``d_compare`` 16, ``d_decide`` 17, ``d_risk`` 19, ``d_order`` 20
   * - 6
     - ``0x0000_0000_008C_0016``
     - ``d_beat`` 22, ``d_verdict`` 140
   * - 7
     - ``0x0000_0000_0000_0009``
     - ``serial`` 9

The first beat was taken at cycle 8,022, and the ask price's last byte was on
the feed port at cycle 8,005, so the measured latency is 17 cycles, the
difference of ``d_beat`` and ``d_field``. The verdict came at cycle 8,140,
when the frame had ended good and its burst's last beat had been taken.

Flow control
~~~~~~~~~~~~

A beat is taken in a cycle with ``o_log_tvalid`` and ``i_log_tready`` high.
``o_log_tdata`` and ``o_log_tlast`` hold while ``o_log_tvalid`` is high and
``i_log_tready`` is low, and the reader may hold ``i_log_tready`` low for any
time. Once beat 0 of a record is on the port, ``o_log_tvalid`` stays high
until beat 7 has been taken, and nothing that the log writes later changes
or discards that record. The next record can follow in the cycle after beat
7 is taken. When the reader takes every beat the port carries one record
every 8 cycles.

The record of an outcome in cycle t is written into the ring in cycle t+11,
or in the cycle after the previous record's write when that is later. The
11 cycles are the integrity monitor's ``CHK_DELAY`` of 5 (*Integrity
monitor*, Timestamps) and 6 of the log's own. When the ring is empty and the
port idle, the record's beat 0 is on the port 3 cycles after the write.

Ring, fill and overflow
~~~~~~~~~~~~~~~~~~~~~~~

Written records wait in a ring of 256 (``LOG_DEPTH``) until they start on the
port. A record starts in the first cycle in which its beat 0 is on the port.
The fill (``LOG_FILL``) is the number of records written and not started. A
record counts from the cycle after it is written and stops counting in the
cycle in which it starts, so the record on the port is never part of the
fill.

When a record is written in cycle t while the fill is 256, and no record
starts in cycle t+1, the oldest record that has not started is discarded, the
fill stays at 256, and the overflow counter (``ST_LOG_OVERFLOW``) counts one.
A record that starts in cycle t+1 leaves room for the new one. The record
on the port is never discarded. Every record written counts in
``ST_LOG_RECORDS``, including those later discarded, so the records written
are those read from the port, those discarded, and those still in the ring
or on the port.

Outcomes wait for the monitor in a queue of 128 for each source (risk, and
the builder) until their stages have been checked. An outcome that finds
its queue full is lost before it takes a serial. It counts in
``ST_LOG_OVERFLOW`` all the same, at most a few cycles later when several
are lost together. No outcome is lost while the integrity monitor passes
every event within 40 cycles of its timestamp.

The fill is above the level in a cycle when ``LOG_LEVEL`` (reset 128) is not
0 and the fill is at least ``LOG_LEVEL``. The log raises ``IRQ_LOG_LEVEL`` in
the cycle after each cycle in which the fill is above the level and was not
in the cycle before, so lowering ``LOG_LEVEL`` under the fill raises it too.
``LOG_LEVEL`` 0 never raises it. *Registers* gives the cycles between a register
access and the values the log sees.

The ring holds back a burst of records that the port cannot yet carry. With
a BBO message every 8 cycles and four decisions on every message, records
are written four times as fast as a reader taking every beat removes them,
so the fill grows by three every 8 cycles and an empty ring overflows after
85 such messages (680 cycles), about two maximum-size frames of BBO
messages. Sustained, the port carries one decision a message.

Log port in reset
~~~~~~~~~~~~~~~~~

``o_log_tvalid`` is low in every cycle in which ``i_rst_n`` is low and in the
first cycle after reset, and ``i_log_tready`` is ignored then. Reset
discards every record in the ring, the record on the port even when some of
its beats have been taken, and every outcome waiting for the monitor, and
sets the serial to 0. A reader that saw part of a record before a reset
must drop that part, because the next beat is beat 0 of a new record.

After reset the log clears its timestamp history for 512 cycles. No message
can reach the arbiter's output in that time, because the feeds are dropped
until the initialisation walks end and risk's walk alone takes 1,024
cycles.

Reset
-----

There is one clock domain, so a reset always covers the whole block. Reset:

* clears all control state, every queue and every burst in progress (the
  session engine learns of a cut burst from the flush beat above);
* leaves the kill switch set and every instrument stale;
* disables every pair in both configuration banks and sets the epoch to 0;
* clears every pair's seeded and leg-valid state, so every pair seeds and
  warms up again;
* starts the initialisation walks that clear the instrument table, the
  fan-out table and the positions and open quantities.

Until the walks are done, feed frames are dropped and counted, APB accesses
to the tables and commands wait and ``o_rpt_ready`` stays low. Software then reloads positions and
clears the kill switch. The walks take at most 4,096 cycles.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - both lines deliver the same sequence in the same cycle
     - line A's copy is forwarded; line B's copy is captured as standby
       (*Feed arbiter*)
   * - a commit and a message
     - the commit token enters the stream only between messages, and a
       decision uses the epoch of the last commit token that left the
       arbiter before its message's first field. For a live message with
       the arbiter's skid empty, that is the new epoch when the ``COMMIT``
       write completes no later than the cycle after the port cycle carrying
       the first field's last byte, and the old epoch otherwise
       (*Configuration unit*, Epoch consistency)
   * - a commit inside a frame that later fails
     - the commit still takes effect; configuration is not speculative
   * - a second COMMIT while one is in flight
     - the second write waits (``o_pready`` low) until the first has passed
       the last stage that reads configuration
   * - shadow writes during a commit
     - wait until the commit has passed the last stage that reads
       configuration
   * - a session report that ends a pair's pending state and a signal for
       the same pair in the same cycle
     - the order is free: the signal sees the pair before or after the
       report, and tests keep the two apart
   * - a decision from a standby copy replayed after its first copy's
       frame ended bad, and the groups of that bad frame
     - the decision is taken as the first good copy's would have been.
       Risk checks every decision that follows a bad frame end without the
       open quantity of the groups decided in that frame, whether their
       aborts have come back from the order port or not, so a replayed
       decision near a position or gross limit passes exactly when the
       first good copy's would have (*Decision, risk and order builder*,
       Risk)
   * - kill and a group about to start
     - kill wins: the group is rejected and never starts
   * - kill set and clear in the same cycle
     - set wins
   * - software table commands and lookups or fan-out reads
     - commands use only cycles the main path does not need, so the main
       path never waits; a command's completion time is free
   * - a command start while that command is busy
     - the start completes with ``o_pslverr`` and has no effect
   * - two APB accesses
     - APB is one transfer at a time; there is no ordering question

The arbiter, book, estimator, decision and configuration documents give the
remaining rules for their own state.

.. include:: registers.rst
