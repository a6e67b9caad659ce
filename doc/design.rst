Design overview
===============

The block is one pipeline on one clock. Two parsers turn the feed lines into
tagged message fields, the arbiter merges them into one in-order message
stream, and the stream drives the instrument lookup and the book. The book
fans each price update out to the pairs that use the instrument, the
estimator updates each pair's spread statistics and the comparators decide
whether a pair should enter or exit. A pair-table entry is a pair of two
legs or a basket of three. The pair FSM turns a signal into a decision on
every leg of the entry, risk checks it, and the order builder sends it to the session
engine. The configuration unit owns every table that a decision reads and
everything software sees. Beside the path, the integrity monitor watches a
timestamped event from every stage of it and trips the kill switch when a
trigger takes a path or a time it should not, and the decision log writes
one record per decision with the timestamps of its stages.

::

   feed A -> ut_rx_parser --+
                            +-> ut_feed_arbiter -> message stream --+--> ut_inst_lookup
   feed B -> ut_rx_parser --+                                       |          | slot
                                                                    +--> ut_book (quotes, stale, fan-out)
                                                                               | pair updates
                                                                          ut_spread_est + ut_hyst_cmp
                                                                               | signals
                                                                          ut_pair_fsm <-- session reports
                                                                               | decisions
                                                                          ut_risk (kill switch)
                                                                               | passed decisions
                                                                          ut_order_builder --> order port
   APB -> ut_cfg (registers, banked tables, commits, commands, counters) --> every unit

   stage events of every unit --> ut_integrity_mon --> kill request to ut_risk
                                        | checked events with timestamps
   risk rejects, builder outcomes --> ut_audit (decision log ring) --> AXI4-Stream log port

Streams between the units
-------------------------

Every stream is in order and carries tokens as well as data, so that events
that must stay ordered with the data travel with it. No stream between the
arbiter and the FSM can be stalled except at one point. The estimator holds
pair-update records in its skid buffer while an update waits for another
update of the same pair that is too close ahead, and the book pauses its
queue when it has no credit left (*Estimator pipeline*).

.. list-table::
   :header-rows: 1

   * - stream
     - from, to
     - record
     - tokens
   * - line fields
     - parser to arbiter
     - ``line_field_t``, plus a header pulse and a verdict per frame
     - none
   * - message stream
     - arbiter to lookup and book
     - ``msg_tok_t``
     - frame start (sequence), frame end (verdict), commit (epoch), loss
   * - lookup results
     - lookup to book
     - ``lk_res_t``, exactly ``LOOKUP_LAT`` (two) cycles after each instrument field
     - none
   * - pair updates
     - book to estimator
     - ``pupd_t``
     - frame end, commit
   * - signals
     - estimator to FSM
     - ``sig_t``
     - frame end, commit
   * - decisions
     - FSM to risk to builder
     - ``dec_t``
     - frame end, commit
   * - outcomes
     - risk and builder to FSM
     - ``risk_rej_t``, ``bld_out_t``
     - none
   * - position updates
     - FSM to risk
     - ``pos_upd_t``
     - none
   * - stage events
     - every unit on the path to the monitor
     - ``stage_ev_t``, one per stage a cycle
     - none
   * - checked events
     - monitor to decision log
     - ``stage_chk_t`` with its timestamp, one per stage a cycle
     - none
   * - decision outcomes
     - risk and builder to the decision log
     - ``risk_rej_t``, ``bld_out_t`` with the decision's ``dec_info_t``
     - none

The records are defined in ``ut_pkg``.

Unit boundaries
---------------

Every unit boundary is registered. No output of a unit that goes to another
unit depends on an input of that unit in the same cycle: each such output is
driven from registers or RAM macro outputs through logic that reads no input
port. A path between two units therefore starts at a register in one and ends
at a register in the other, and the route between them is the only wire the
two share in that cycle. Ports of the block (the feeds, the order port, the
session reports, APB, the log port, ``o_kill`` and ``o_irq``) keep the
budgets of the block's own constraints, and the status unit, which has no
registers, stays the glue between units that it is. ``make pnr-synth
UNIT=name`` reports the worst input-to-output path of a unit from the timing
report of synthesis and fails if one ends at an output that goes to another
unit.

We keep the latency by doing work earlier, not by adding stages. A table that
a stage reads is addressed from a register of the unit that already holds the
key, one cycle ahead of the stage, and its data lands in the unit that uses
it together with the record it belongs to. Flow control uses credits, so no
ready travels back through a unit in the cycle it is asked for.

.. list-table::
   :header-rows: 1

   * - boundary
     - driven from registers of
     - timing
   * - pair updates, book to estimator
     - the book
     - the book sends a record (a pair update, a frame end or a commit
       token) only while it holds a credit. It starts with
       ``PUPD_CREDITS`` (three) and gets one back for every
       ``o_pupd_credit`` pulse, which the estimator raises from a register
       when a record leaves its skid buffer of the same depth, and it may
       spend a credit in the cycle its pulse arrives. A record on
       ``o_pupd`` is always taken, and one that finds the skid empty and no
       hazard issues in the cycle it arrives, so the stream keeps one
       record a cycle.
   * - estimator and comparator tables
     - the book
     - read and commit strobes leave with the pair update that needs them;
       the data reach the estimator one cycle later
   * - pair, limit and bucket tables
     - the estimator
     - read one cycle before the signal leaves, from the estimator's own
       pipeline register of the pair and every leg's slot (``pupd_t``
       carries them from the book's leg read). The data reach the FSM with
       the signal, and the FSM hands the limits and the bucket values to
       risk inside the decision (``risk_cfg_t``), together with the global
       risk values that it samples in the same cycle. The limit table has
       two read ports, one for each leg. ``o_fsm_commit`` and
       ``o_lim_commit`` flip the pair table, and the limit, bucket and
       global risk values, as the commit token passes the same stage.
   * - decisions, FSM to risk and risk to the builder
     - the FSM, risk
     - from their output registers. Risk reads no table and no global
       value of its own, so a decision right behind a commit token is
       checked against the epoch that its own values came from.
       ``o_risk_commit``, from a register as the token leaves risk, puts
       the commit in force.

Speculation
-----------

Only one packet is forwarded at a time, so at most one frame is ever
speculative. Everything a frame does is undone when its verdict is bad: the
book marks every slot the frame touched stale and restores their trading
status, the estimator discards the frame's pair-state changes, and the
order builder aborts the frame's burst. The FSM returns every pair that
decided in the frame to its previous state when the builder reports the
abort.

Configuration epochs
--------------------

Software writes shadow copies of the banked tables and then writes COMMIT
with an epoch number. The arbiter puts a commit token into the message
stream at the next message boundary, and each table flips to its new bank
as the token passes the one stage that reads that table. A decision
therefore sees exactly one epoch, and it carries that epoch into its order
record. See *Configuration unit*.

Monitoring and the decision log
-------------------------------

Every BBO message gets a monitor tag when it reaches the book, and the tag
travels in ``trace_t`` with the message's pair updates, signals and
decisions. The fan-out lane extends it, so one pair update is one trigger,
and the four lanes of a message are checked apart. Each unit raises a
registered stage event as a trigger passes one of its stages. The monitor
timestamps the events, checks each transition against a programmable map
and each stage's time against a window, and asks risk to set the kill
switch on any violation. It only observes, so it adds no cycle to the path.
The decision log takes the checked events and every decision's outcome and
writes one record per decision. See *Integrity monitor* and *Decision log*.

Latency
-------

Cycle 0 is the port cycle that carries the decisive ask price's last byte.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
     - ends at
   * - parser field assembly and arbiter register
     - 2
     - 2
   * - book: weight, mid vectors, book write, first pair update
     - 1
     - 3
   * - fan-out of the fourth pair
     - 3
     - 6
   * - estimator and comparators
     - 8
     - 14
   * - FSM decision
     - 1
     - 15
   * - risk
     - 2
     - 17
   * - builder to the registered first beat
     - 2
     - 19

The registered unit boundaries keep every step's count. The estimator
and comparator tables are read with the pair update that the book sends,
the pair, limit and bucket tables at the estimator's last stage, a cycle
before the signal, and the FSM and risk drive their results from registers
in the same cycles in which they used to leave through logic.

A commit can hold the message stream one cycle in the arbiter's skid (see
*Feed arbiter*, Commit insertion), which adds one cycle to the first step and
uses the budget's spare cycle. The worst case is then 20 while the message
ahead took at most eight beats. Behind a message of more than eight beats
the skid's cycle comes on top of that message's backlog, and a first group
can leave in cycle 21, one past the target (see `Throughput`_). The measured
figures are in the README, from ``make test-top``.

Throughput
~~~~~~~~~~

A BBO message takes 8 cycles of the feed at line rate, so the groups that
one message decides must fit in 8 cycles of risk and 8 beats of the order
port. A pair's group takes 2 risk cycles and 2 beats, and a basket's 3 and 3,
so a message with ``p`` pair groups and ``b`` basket groups needs
``2p + 3b`` of each. The mixes that fit are those with ``2p + 3b`` at most 8:
up to four pairs, two pairs and a basket (7), a pair and two baskets (8), and
two baskets (6). Within them every message's first group keeps the budget
above at line rate (see the table below for the one case that costs lane 0
a cycle).

A message with more (three baskets or three pairs and a basket, 9; two pairs
and two baskets, 10; a pair and three baskets, 11; four baskets, 12) leaves
the excess ``2p + 3b - 8`` to the next message. A message's groups reach
risk from its first decision on, in its own cycle ``s`` = 12 to 15 (lane 0
to 3 deciding first), and keep risk, and a few cycles later the port, busy up to
its cycle ``s + 2p + 3b``, which is cycle ``s - 8 + 2p + 3b`` of the next
message. A message with ``k`` groups has its first decision at cycle
``16 - k`` at the latest. The next message's first group reaches risk in its
own cycle 12 (lane 0) to 15 (lane 3) and waits until risk is free, so its
first beat comes at cycle ``s - 4 + 2p + 3b`` or at its own time, whichever
is later. The table gives the latest first beat of the next message's first
group with the port ready and no other backlog.

.. list-table::
   :header-rows: 1

   * - groups of the message before
     - beats and risk cycles
     - first beat of the next message's first group
   * - a pair and two baskets, first decision on lane 1
     - 8
     - 17 (lane 0), 19 (lane 3)
   * - any other mix that fits
     - 8 or fewer
     - 16 (lane 0), 19 (lane 3), as without the message before
   * - three pairs and a basket
     - 9
     - 17 (lane 0), 19 (lane 3)
   * - three baskets (first decision in cycle 13 at the latest)
     - 9
     - 18 (lane 0), 19 (lane 3)
   * - two pairs and two baskets
     - 10
     - 18 (lane 0), 19 (lane 3)
   * - a pair and three baskets
     - 11
     - 19
   * - four baskets
     - 12
     - 20

A single message beyond 8 beats therefore delays the next message's first
group by at most 4 cycles (lane 0), to cycle 20 at the latest without a
commit. A commit whose token goes in ahead of such a message holds both
messages a cycle in the arbiter's skid, and behind four baskets the next
first group then leaves in cycle 21, one past the target. The top-level
test ``latency_skid_long`` (``make test-top``) measures 21 in that case and
fails on it as a listed known issue. With the token between the two
messages only the second one's field is held, and the first group still
leaves in cycle 20 (``latency_weighted``). Messages beyond
8 beats in a row add up: the backlog grows by ``2p + 3b - 8`` a message and
shrinks by ``8 - 2p - 3b`` a message that fits. Two four-basket messages in
a row put the third message's first group at cycle 24, and a run of them
fills risk's and the builder's queues until decisions are refused
(``REJ_RISK_QUEUE``, ``REJ_BUILD_QUEUE``). Groups after a message's first
are not held to the target, and their latency is reported apart from it.
These figures are worked out from the cycle counts of risk and the builder.
The top-level test ``latency_mixed`` (``make test-top``) runs messages of 2
to 12 beats, among them a four-basket message right before one that fires a
pair, and holds every first group to the 20-cycle target.

Unit documents
--------------

* *Feed protocol* and *Line parser*
* *Feed arbiter*
* *Instrument lookup and book*
* *Spread estimator arithmetic* and *Estimator pipeline*
* *Decision, risk and order builder*
* *Configuration unit* and *Register map*
* *Integrity monitor*
* *Decision log*
