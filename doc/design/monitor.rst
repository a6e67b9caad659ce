Integrity monitor
=================

``ut_integrity_mon`` watches the decision path from the side. Every unit on
the path raises a stage event when a message or a pair update passes one of
its stages, and the monitor checks each trigger's sequence of stages against
a programmable transition map and the time between two stages against a
programmable window. A trigger that stops moving is caught by a deadline
scan. Any violation requests the kill switch and latches its cause for
software. The monitor only observes: it drives nothing on the trigger path
except the kill request, and it never stalls a unit.

The method is the one of *SHIELD: A Software Hardware Design Methodology for
Security and Reliability of MPSoCs*, section 4.1 (Architectural Template), and
the checker described after it. Each monitored source pushes into a
timestamping FIFO that attaches the cycle count at push, and checkers compare
each entry against a control-flow map and a minimum and maximum time. Here the
sources are the twelve stages of the path, and the checkers work on the
path's triggers.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_ev[NUM_STAGES]`` (``stage_ev_t``)
     - in
     - one event per stage and cycle, indexed by ``stage_e``
   * - ``i_ord_stall``
     - in
     - ``o_ord_valid && !i_ord_ready`` at the order port, same cycle
   * - ``i_cfg`` (``mon_cfg_t``)
     - in
     - enable, transition map and windows
   * - ``i_cause_clr``
     - in
     - one-cycle pulse, clears the latched cause
   * - ``o_cause`` (``mon_cause_t``)
     - out
     - first violation since reset or the last clear
   * - ``o_vio``
     - out
     - a cycle with at least one new violation
   * - ``o_kill_req``
     - out
     - one-cycle request to set the kill switch, equal to ``o_vio``
   * - ``o_now[63:0]``
     - out
     - free-running timestamp
   * - ``o_chk[NUM_STAGES]`` (``stage_chk_t``)
     - out
     - every event with its timestamp
   * - ``o_chk_through[63:0]``
     - out
     - every event with a timestamp up to this value has appeared on ``o_chk``

Stages and triggers
-------------------

A BBO message gets a 7-bit tag when its header reaches the book. The book
hands tags out in order modulo 128 and skips every tag that a decision of an
earlier message still holds, from risk's pass until the log has read the
decision's timestamps. The interface specification gives the exact rule
(*Decision log*, Message tags). In ordinary traffic a tag therefore comes
back after 128 messages, 1,024 cycles at line rate, and a group that waits
at the order port keeps its tag for as long as it waits. The first four
stages concern the whole message and are recorded once per message. At
fan-out each pair update of the message becomes a trigger of its own, named
by the tag and the fan-out lane, and the last eight stages are recorded per
trigger.

.. list-table::
   :header-rows: 1

   * - stage
     - level
     - reference cycle (the event's timestamp)
     - tap
   * - INGRESS
     - message
     - port cycle of the message's header word
     - 3
   * - LOOKUP
     - message
     - lookup result for the instrument field
     - 1
   * - FIELD
     - message
     - port cycle of the ask price word (the decisive field)
     - 3
   * - BOOK
     - message
     - mid computed and book written, or the frame end that cut the message
     - 4
   * - FANOUT
     - lane
     - the lane's pair update first valid on the pair stream
     - 1
   * - ESTIMATE
     - lane
     - the update taken by the estimator
     - 1
   * - COMPARE
     - lane
     - the comparator signal leaves the estimator
     - 1
   * - DECIDE
     - lane
     - the FSM's output cycle for the signal
     - 0
   * - RISK
     - lane
     - risk's pass or reject
     - 1
   * - ORDER
     - lane
     - the decision leaves the builder's queue (first beat loaded, or
       removed as a kill reject)
     - 1
   * - BEAT
     - lane
     - the group's first beat is taken by the port
     - 1
   * - VERDICT
     - lane
     - the builder reports the outcome
     - 0

The units define their events and reference cycles in *Instrument lookup and
book*, Stage events, *Estimator pipeline*, Stage events, and *Decision, risk
and order builder*, Stage events. The tap is the number of cycles from the
reference cycle to the cycle in which the event is valid at ``i_ev``. For
INGRESS and FIELD it includes the two cycles from the port to the arbiter's
output, because those two stages are stamped at the port. The taps are the
constant ``STAGE_TAP`` in ``ut_mon_pkg``, and ``MAX_TAP`` is the largest of
them (4).

An event carries ``last`` when the path ends with it. The units drive lane 0
on message-level events. The checks ignore the lane of a message-level event
and report lane 0 for it, while ``o_chk`` passes every event on as it was
pushed, lane included.

Message tags
------------

The book hands a BBO message a held tag only when every tag but the current
one is held, that is with 127 tags held at once. The builder and the log
cannot hold that many under the specification's traffic, whatever the
backpressure of the order port and the log port. Only a message that
decides can hold a tag, and deciding messages come at most one every 8
cycles, because the decisive field is the sixth word of a 32-byte BBO. A
message holds its tag while one of its decisions is in one of these places.

.. list-table::
   :header-rows: 1

   * - place
     - most messages
     - why
   * - builder's queue
     - 6
     - a decision is taken only while the queue holds at most 5 entries, so
       it never holds more than 6 decisions
   * - members of the open burst, with its held last beat
     - 45
     - a burst has the groups of one frame, and a frame carries at most 45
       BBO messages ((1,472 - 16) / 32)
   * - members of ended bursts not yet reported, and their outcomes in the
       log's queue
     - see below
     - reported one a cycle from the take of the last beat
   * - rejects in the log's queues
     - 2
     - an outcome leaves the log's queue 6 cycles after it arrives when
       nothing older waits, and one message's rejects arrive within 8
       cycles, so they span 15 cycles
   * - in all
     - 53
     -

A burst is reported only after its last beat is taken, and no later burst
can start before that take, because the last beat occupies the port. So
while the port holds the last beat of a burst of 45 messages for any time,
the builder holds those 45, the queue's 6, and nothing of the later messages
but rejects that leave within 15 cycles. That is the peak. Once the beat is
taken, the 45 messages' members are reported at least one every 2 cycles
(rejects take at most every other slot of ``o_out``, since risk passes at
most one decision every 2 cycles), at most 4 members a message, so at least
one message is released every 8 cycles while at most one new message can
start to hold a tag. The log reads one outcome a cycle in timestamp order.
When it falls behind (members at one a cycle and risk rejects at one every
2 cycles), it still releases the old burst's messages at least one every 6
cycles, faster than new messages arrive. The count therefore falls from 53
once the port moves. Baskets change none of the terms: a basket is one
decision and one member like a pair, and a message of baskets has fewer
members, so it is reported sooner.

The bound is worked out, not proved. ``make unit-tags_props`` runs the
book's allocator, the builder and the log's queues on the specification's
traffic (a message every 8 cycles, frames of 45 messages with every group of
the mix deciding, risk at its own rate for pairs and baskets, the monitor at
its own pace) with the port held for 50 to 2,000 cycles at the last beat of
about half the bursts. It fails if the held count ever exceeds 53 or reaches
127, or stays below 45. It held at most 49 tags with four pairs a message,
50 with two baskets, 49 with two pairs and a basket, and 52 with one pair or
basket a message, where the queue's six decisions belong to six messages.
Its random part holds the monitor's progress back for hundreds of cycles,
which the monitor never does, and reaches 92 tags that way, still below 127
and with no tag handed out held.

Timestamps
----------

``o_now`` is zero in the first cycle after reset and counts every cycle. An
event that is valid at ``i_ev[s]`` in cycle P is pushed in that cycle with
the timestamp T = P - ``STAGE_TAP[s]``, which is its reference cycle. The
units' outputs are reset, so no event can be valid in the first cycle after
reset, and a testbench must not push an event earlier than its tap after
reset.

Each stage has its own timestamping FIFO of ``MAX_TAP - STAGE_TAP[s] + 1``
registers. One event goes in and one comes out every cycle, so it is never
full, and its output in cycle T + ``CHK_DELAY`` (``CHK_DELAY`` =
``MAX_TAP + 1`` = 5) holds the events of every stage whose timestamp is T. We
call this the aligned cycle of T. It puts events of all stages back in the
order of their timestamps, whatever their taps.

In its aligned cycle every event appears on ``o_chk[s]`` with its timestamp,
whether the monitor is enabled or not and whatever its check finds.
``o_chk_through`` is ``o_now - CHK_DELAY``, and zero while ``o_now`` is
below ``CHK_DELAY``.

Records
-------

The monitor keeps one record per tag and one per trigger.

A message record is IDLE after reset. Every message-level event stores its
stage and timestamp in it and sets its state, whatever the state was before:
IDLE after an event with ``last``, FANNED after BOOK without ``last``, and
LIVE after any other. FANNED means that the message path is done and the
record is kept only as the starting point of its lanes.

A lane record has a live bit and a used bit. INGRESS clears both for all four
lanes of its tag. A lane event sets used, sets live unless it carries
``last``, and stores its stage and timestamp.

A tag is live while its message record is LIVE or any of its lanes is live.
FANNED is not live.

The previous stage of an event is found as follows.

* INGRESS has none and is not checked against the map or a window.
* A message-level event takes the message record's stage if the record is
  LIVE. Otherwise it has no previous stage.
* A lane event takes the lane's stage if the lane is live. If the lane has
  not been used since INGRESS and the message record is LIVE or FANNED, it
  takes the message record's stage (normally BOOK). This is the first lane
  event. Otherwise it has no previous stage.

Every event updates its record as above, whether or not its check finds a
violation, and a lane event never changes the message record.

Checks
------

Each event except INGRESS is checked in this order, and the first failing
check is its one violation.

#. No previous stage: ``VIO_MAP``.
#. Transition: ``PREV_OK`` of the event's stage must have the bit of the
   previous stage set, else ``VIO_MAP``.
#. Window: the elapsed time E is the event's timestamp minus the previous
   stage's timestamp. E below ``MIN`` of the event's stage gives
   ``VIO_EARLY``, E above its ``MAX`` gives ``VIO_LATE``. Both bounds are
   inclusive, so E = ``MIN`` and E = ``MAX`` pass.
#. End: an event with ``last`` at a stage whose ``END_OK`` is clear gives
   ``VIO_MAP``.

INGRESS is checked for reuse and end only. If its tag is live, it gives
``VIO_TAG_REUSE``, and the old records are overwritten as above. Otherwise an
INGRESS with ``last`` at a stage whose ``END_OK`` is clear gives ``VIO_MAP``.

Order port
~~~~~~~~~~

ORDER, BEAT and VERDICT can be held up by the session engine. A first beat
waits for ``i_ord_ready``, a sent group's outcome waits for its last beat to
be taken, and a group waiting in the builder's queue behind a stalled burst
leaves the queue late for the same reason. For these three stages E counts
from the later of the previous stage's timestamp and the last cycle at or
before the event's timestamp in which ``i_ord_stall`` was high. A stall in
the event's own cycle gives E = 0. A window on these stages therefore
measures only the time since the port last held the group up, and it never
trips because ``i_ord_ready`` was low. The same rule applies to the deadline
of a trigger waiting for one of these stages (below).

No rule of the monitor counts beats, so a basket's three-beat group needs no
change here, only wider windows where a configuration is tight. With the
port never stalled since the previous stage, the times are these.

.. list-table::
   :header-rows: 1

   * - stage
     - E without a stall
     - why
   * - ORDER after RISK
     - 0 to 18 (0 to 12 with pairs only)
     - a decision is taken while the builder's queue holds at most 5
       entries; each group ahead loads its beats one a cycle (3 for a
       basket: leg a, leg b and the release of leg c), and a basket whose
       leg a is on the port adds 2 more
   * - BEAT after ORDER
     - exactly 1
     - the first beat is on the port in the cycle after it is loaded, and a
       stall until its take moves the start to the cycle before the take
   * - VERDICT after RISK
     - 0 or 1
     - a queue reject is on ``o_out`` in the cycle after it arrives, and a
       stall in that cycle gives 0

ORDER's 18 is the case of five baskets queued behind a basket whose leg a
waits on the port: leg b, the release of leg c, five times three beats, and
then the group's own leg a, each one cycle after the last stall. VERDICT
after BEAT waits for the frame's end and for the burst's other members to
be reported one a cycle, which the document of the builder gives (*Decision,
risk and order builder*, Outcomes). The reset maxima are far above all of
these. ``make unit-mon`` runs pair and basket groups through an order builder
into the monitor with the port held at random, against ORDER [0, 18], BEAT
[1, 1] and VERDICT [0, 2,000] and against the reset configuration, with no
violation. The longest ORDER wait it saw was 17 cycles.

Elapsed times of 65,536 cycles and more compare as larger than every
``MAX``.

Deadline
--------

A live trigger (a LIVE message record or a live lane) that waits at stage p
is expired once, for every stage q whose ``PREV_OK`` has bit p set, the time
since p as q would measure it exceeds ``MAX`` of q. INGRESS is never such a
q. The time counts from the trigger's timestamp, or under the order port
rule for q = ORDER, BEAT or VERDICT. A trigger at a stage that no map row
allows as previous is expired at its first scan visit.

The scan visits every tag once every 16 cycles. In cycle c every bank (see
below) visits row c mod 16, that is the message record and four lanes of the
tag with tag[6:3] = c mod 16 and tag[2:0] = the bank. It judges them at the
bank's time B, which is one less than the timestamp of the oldest event of
the bank not yet applied, or c - 6 when the bank has none. The events not yet
applied in cycle c are those in the bank's queue at the start of c and those
picked in c - 1, which are applied in c. B never passes an event the bank has not applied, so a trigger whose
next event is already waiting in the bank is never reported. A record that an
event of timestamp B + 1 has already updated is skipped.

An expired record raises ``VIO_DEADLINE`` with its own stage, and is retired:
a lane's live bit is cleared, a message record becomes IDLE. A later event of
the trigger then has no previous stage and gives ``VIO_MAP``. If several
records of one visit expire, all are retired and one violation is raised,
for the message record first, then lanes 0 to 3. If the bank applies an
event to the same record in the visit cycle, the event wins and the record is
not retired, but the violation stands.

Let X be the first timestamp at which a trigger is expired (for a trigger
outside the order port rule, its timestamp plus the largest ``MAX`` plus 1).
With an idle bank the scan finds it in a cycle from X + 6 to X + 21, and
``o_vio`` follows two cycles later. A busy bank adds the time it lags. The
scan uses no loop: each bank compares five records a cycle with narrow
timestamps.

The scan does not read the map and windows directly. Its limits (for each
stage p, the largest ``MAX`` among the stages that may follow p, kept apart
for the order port stages) are rebuilt by a sweep of 16 cycles. In a cycle c
with c mod 16 = q, for q from 1 to 11, the sweep reads ``PREV_OK`` and
``MAX`` of stage q. At the end of each cycle with c mod 16 = 15 the rebuilt
limits replace the old ones, so the scan uses them from the next cycle on.
Until cycle 16 after reset it uses the limits of ``MON_CFG_RESET``. A change
of the map or of a window therefore reaches the scan within 32 cycles.

Banks and timing
----------------

Checking a trigger needs its own record, and the stages of one trigger must
be applied in timestamp order. A table read and written by twelve checkers in
one cycle would need twelve ports, so the records are split by tag instead:
tag[2:0] selects one of eight banks, tag[6:3] the row in it. A bank holds the
message records and lane records of its 16 tags, applies its events in
timestamp order, and runs its part of the scan. At line rate a bank sees a
new message every 64 cycles with at most 36 events, but they come in bursts:
with every lane deciding, the compare, decide, risk, order and beat events of
one message bring about 20 events in 12 cycles. Two checkers per bank absorb
that.

In its aligned cycle, the events of timestamp T that belong to bank b go into
b's queue as one entry. The queue holds 8 entries. The pending events of a
bank are ordered by timestamp and then by stage (INGRESS first, VERDICT
last). Each cycle the bank picks the first pending event, and also the second
one if the two touch different records: their tags differ, or both are lane
events of one tag on different lanes. The second may come from the same entry
or from the next one. An entry leaves the queue with its last event. Two
events picked together are applied in the same cycle, each against the
records as they were before it, which gives the same result as one after the
other because they share no record.

For an event of timestamp T picked in cycle c\ :sub:`0` (c\ :sub:`0` >=
T + 6), alone or as one of a pair:

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - c\ :sub:`0`
     - picked from the queue
   * - c\ :sub:`0` + 1
     - record read and written (applied)
   * - c\ :sub:`0` + 2
     - checks, with the map and windows of this cycle
   * - c\ :sub:`0` + 3
     - merge of all banks, enable sampled
   * - c\ :sub:`0` + 4
     - ``o_vio``, ``o_kill_req`` and the new ``o_cause`` visible

With nothing older pending in its bank, c\ :sub:`0` = T + 6, so
``o_kill_req`` follows a violating event 10 cycles after its timestamp, which
is ``10 - STAGE_TAP[s]`` cycles after its push (6 for BOOK, 7 for INGRESS and
FIELD, 10 for DECIDE and VERDICT, 9 for the others). Each earlier event still
pending in the bank adds at most one cycle. The worst case is a full queue of
entries with every stage, 95 events ahead.

If the queue already holds 8 entries at the start of the aligned cycle, the
entry is dropped and raises ``VIO_FIFO_FULL`` with the stage, tag and lane of
its lowest stage and its timestamp. Its events still appear on ``o_chk`` but
never reach the records, so the triggers involved usually raise a map
violation later too. ``o_vio`` follows in cycle T + 7. A bank fills its
queue only when it receives more events than it can pick for a while, for
example many events of one record in a row, and ordinary traffic does not.

Violations, cause and kill
--------------------------

A violation reaches the merge from one of three places in a bank: a dropped
entry, an event check, or the scan. ``o_vio`` is high in a cycle after a
merge that had at least one violation, and ``o_kill_req`` with it. Several
violations in one merge count as one cycle of ``o_vio``, and the trip counter
counts such cycles.

When several arrive in one merge, the first in this order is latched: bank 0
to 7, and within a bank the dropped entry, then the first and the second
picked event's check, then the scan. The cause is latched only if none is
held, or if ``i_cause_clr`` is high in the merge cycle. A clear without a new violation sets ``o_cause`` to
all zeros in the next cycle. Later violations are counted but leave the cause
alone until software clears it.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``kind``
     - the violation
   * - ``stage``
     - the event's stage, the stage of a dropped entry's first event, or the
       stage at which an expired trigger waits
   * - ``tag``, ``lane``
     - the trigger (lane 0 for the message level). For tag reuse, the lane
       of the live record that gives ``ts_prev`` (0 if it is the message
       record).
   * - ``ts_prev``
     - the previous stage's timestamp. For tag reuse the live record's
       (message record first, then the lowest live lane). For a deadline the
       waiting stage's. Zero when there is none and for a dropped entry. Not
       exact when it lies more than 131,071 cycles before ``ts_event``.
   * - ``ts_event``
     - the event's timestamp, or B for a deadline

Enable and configuration
------------------------

``ENABLE`` gates violations only. With it clear, the merge raises nothing and
latches nothing, and everything else runs as before: records follow events,
the scan retires expired triggers, and events appear on ``o_chk``. Setting it
again does not report what happened meanwhile.

Map rows and windows are read from ``i_cfg`` in the check cycle of each
event, so a configuration change applies to events picked from two cycles
before it on. The scan follows the sweep described under *Deadline*.

Reset values
------------

``ut_mon_pkg::MON_CFG_RESET`` allows exactly the transitions that the design
makes and ends a path where the design can end it. Every ``MIN`` is 0. The
maxima are loose enough that stalls, replays, aborts, kills and line rate
with four pairs or baskets an instrument stay inside them, and tight enough that a
trigger stuck anywhere is found within about 16,400 cycles.

.. list-table::
   :header-rows: 1

   * - stage
     - ``PREV_OK``
     - ``END_OK``
     - ``MAX``
   * - INGRESS
     - none (not used)
     - 0
     - 0 (not used)
   * - LOOKUP
     - INGRESS
     - 1 (lookup miss)
     - 1,023
   * - FIELD
     - LOOKUP
     - 0
     - 1,023
   * - BOOK
     - INGRESS, LOOKUP, FIELD
     - 1 (no lane, or cut by the frame's end)
     - 1,023
   * - FANOUT
     - BOOK
     - 0
     - 1,023
   * - ESTIMATE
     - FANOUT
     - 0
     - 1,023
   * - COMPARE
     - ESTIMATE
     - 0
     - 255
   * - DECIDE
     - COMPARE
     - 1 (no decision)
     - 255
   * - RISK
     - DECIDE
     - 1 (reject)
     - 1,023
   * - ORDER
     - RISK
     - 0
     - 4,095
   * - BEAT
     - ORDER
     - 0
     - 4,095
   * - VERDICT
     - RISK, ORDER, BEAT
     - 1
     - 16,383

VERDICT after RISK is a decision that the builder's full queue refused, and
VERDICT after ORDER a queued decision flushed as a kill reject. VERDICT after
BEAT waits for the frame's verdict, which can come a whole maximum-size frame
later, hence the large ``MAX``.

Reset
-----

Reset is synchronous. While ``i_rst_n`` is low, events are not pushed and
every register returns to its reset value: the FIFOs and queues are empty,
every message record is IDLE, every lane is neither live nor used, the stall
history holds no stall, and ``o_vio``, ``o_kill_req`` and ``o_cause`` are
zero. In the first cycle after reset ``o_now`` is zero, ``o_chk`` carries no
event and ``o_chk_through`` is zero. The first event can be pushed in the
second cycle. A reset in mid-traffic forgets every trigger, so stages that
arrive after it for triggers from before it find no previous stage. The
block's reset clears every unit at once and the units raise no such events.

Example
-------

A BBO with tag 21 (bank 5, row 2) fans out to four lanes at line rate with
the reset configuration. The table lists the timestamps of its events.

.. list-table::
   :header-rows: 1

   * - T
     - events
     - what the bank applies
   * - 100
     - INGRESS
     - record LIVE at INGRESS, lanes cleared
   * - 105
     - LOOKUP, FIELD
     - LOOKUP (E = 5), then FIELD (E = 0)
   * - 107
     - BOOK
     - E = 2, record FANNED at BOOK
   * - 108 to 111
     - FANOUT and ESTIMATE of lanes 0 to 3, one lane a cycle
     - each FANOUT takes BOOK as previous (E = 1 to 4), its ESTIMATE follows
       in the same cycle with E = 0
   * - 116
     - COMPARE lane 0
     - E = 8 from ESTIMATE
   * - 117
     - COMPARE lane 1, DECIDE lane 0 (last)
     - lane 1 COMPARE first, then lane 0 DECIDE, which ends lane 0
   * - 118, 119
     - COMPARE lanes 2 and 3, DECIDE lanes 1 and 2
     - same pattern
   * - 120
     - DECIDE lane 3 (to risk)
     - lane 3 waits at DECIDE

In cycle 117 two lanes of one tag pass two different stages. Each lane checks
against its own record, so COMPARE finds ESTIMATE and DECIDE finds COMPARE,
and nothing is raised in whichever order the two arrive. The events of T =
117 go into bank 5's queue in their aligned cycle 122 as one entry. The entry
of T = 116 is picked in 122, and COMPARE lane 1 and DECIDE lane 0 are picked
together in 123 because they are on different lanes. The FANOUT and ESTIMATE
of one lane at T = 108 share a record, so they are picked in two cycles.
If lane 3's RISK never comes, its record at DECIDE expires at timestamp
120 + 1,023 + 1 = 1,144 (RISK's ``MAX`` is the only one that follows
DECIDE), and the scan finds it in the first cycle from 1,150 on with
c mod 16 = 2, which is 1,154. ``o_vio`` follows in 1,156 with stage DECIDE,
lane 3, ``ts_prev`` 120 and ``ts_event`` 1,148 (B in the visit cycle).

Sizes
-----

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - message record
     - state 2, stage 2, old 1, timestamp 17 bits
   * - lane record
     - live, used, old, stage 3, timestamp 17 bits
   * - records of one bank
     - 16 x 22 + 64 x 23 = 1,824 bits, flops
   * - queue of one bank
     - 8 entries of 131 bits
   * - checkers
     - two per bank
   * - timestamping FIFOs
     - 1 to 5 registers a stage
   * - kill request after a violating event
     - T + 10 with an idle bank
   * - deadline found
     - X + 6 to X + 21 with an idle bank

Inside the monitor timestamps keep their low 17 bits, which is enough because
no live record is judged more than 65,536 plus a few cycles after its
timestamp without the scan marking it old, and an old record compares as
larger than every window. The cause's 64-bit timestamps are rebuilt from
``o_now``. Each bank's records stay in flops, below the size at which tables
go through the RAM wrappers, because they are read and written every cycle
and scanned five at a time.

Limits
------

* A trigger still live when its tag comes back raises ``VIO_TAG_REUSE``.
  Because the book skips the tags of decisions waiting in the builder or
  the log, backpressure at the order port never causes it. It still catches
  a trigger stuck upstream of risk for a whole round of tags, and the case
  in which the book finds no free tag, which the specification's traffic
  cannot produce (see `Message tags`_).
* The deadline is found within a bound, not at an exact cycle, and an event
  that arrives after its trigger's expiry but before the scan finds it is
  reported as ``VIO_LATE`` instead of ``VIO_DEADLINE`` and ``VIO_MAP``.
* The records and queues hold about 23,000 bits in flops. They stay below the
  RAM threshold one bank at a time, but together they make the monitor one of
  the larger units.
* A reset forgets every trigger in flight, as described under *Reset*.

Verification
------------

``make unit-mon`` runs the monitor's own testbench, which was written from
this document with a model of its own and compares every output in every
cycle. ``make test-top`` runs every top-level test with the monitor enabled
at its reset values and reads the latched cause at the end.
