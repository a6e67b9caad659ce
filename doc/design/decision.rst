Decision, risk and order builder
================================

The end of the path has three units in a row. The pair FSM (``ut_pair_fsm``)
turns comparator signals into decisions of two legs, or three for a basket,
and keeps every pair's position from the session engine's reports. Risk (``ut_risk``) checks each
decision against prices, sizes, positions and order rates and holds the kill
switch. The order builder (``ut_order_builder``) writes each passed decision
as one 64-byte record a leg onto the 512-bit order port, two records for a
pair and three for a basket, and groups the records of one frame into one
burst. Decisions flow forward without backpressure.
Outcomes flow back to the FSM: risk rejects on ``o_rej``, the builder's
sent, aborted and rejected groups on ``o_out``, and the pairs of a good
burst on ``o_sent_pairs`` after its last beat is taken. The FSM sends fills and
releases of open quantity to risk on ``o_pos``.

Every group has an order ID, ``pair << 24 | serial``. The serial is a 24-bit
count of the pair's decisions, zero after reset, so the first decision of
pair 5 after reset is ``0x0500_0000`` and its second ``0x0500_0001``.

Pair FSM
--------

A pair-table entry is a pair (legs a and b) or, with ``BASKET`` set, a
basket (legs a, b and c). The FSM treats both alike, and in this section a
pair means an entry of either kind unless a basket is named. A basket's
third leg is carried along with the other two everywhere: its quantity is
held and reported like theirs, its side follows ``beta_c_neg`` as leg b's
follows ``beta_neg``, and its group ends only when all three legs are done.
The logic sits in ``ut_pair_fsm`` (the decision and its two stages),
``ut_fsm_entries`` (the state flops of every pair and their updates),
``ut_fsm_store`` (the RAMs), ``ut_fsm_reports`` with ``ut_fsm_hedge`` (the
report pipe) and ``ut_fsm_scan`` (cooldowns and timeouts).

States
~~~~~~

A pair is in one of five states.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - FLAT
     - no position, nothing outstanding
   * - LONG
     - holds a long spread (or what is left of one)
   * - SHORT
     - holds a short spread
   * - PENDING
     - one group is outstanding; the state before it (FLAT, LONG or SHORT)
       is kept
   * - COOLDOWN
     - no position; entries are refused until the cooldown has run

Beside the state, a pair keeps its held quantities ``held_a``, ``held_b``
and ``held_c`` (lots held on each leg, never negative, ``held_c`` zero for a
pair), a legged flag, the basket flag, ``beta_neg`` and ``beta_c_neg`` of
its last entry, and its outstanding order ID. Reset puts every pair in FLAT
with nothing held and its serial at zero.

Signals
~~~~~~~

Every ``PK_UPD`` signal is acted on in the cycle it arrives, from the
pair's state at that cycle. Let ``ok`` be ``sampled && tradable && warm``.

.. list-table::
   :header-rows: 1

   * - pair state
     - condition
     - decision
   * - FLAT
     - ``sig`` is ``SIG_ENTER_LONG`` or ``SIG_ENTER_SHORT``, ``ok``, no drain
       request
     - ``ACT_ENTER_LONG`` or ``ACT_ENTER_SHORT``
   * - LONG or SHORT
     - drain requested, ``sampled && tradable``
     - ``ACT_DRAIN_EXIT``
   * - LONG or SHORT
     - no drain request, ``sig == SIG_EXIT``, ``ok``
     - ``ACT_EXIT``
   * - any other
     -
     - none

A decision puts the pair in PENDING, counts its serial up, and leaves the
FSM as a ``DK_DEC`` on ``o_dec`` in the next cycle. ``PK_FRAME_END`` and
``PK_COMMIT`` leave as ``DK_FRAME_END`` and ``DK_COMMIT`` in the next cycle,
in stream order, with their ``fend``, ``epoch`` and ``trace``. Decisions are
taken only after the FSM's initialisation walk.

The FSM has no table read port. The estimator reads the pair's
``fsm_cfg_t``, the limits of every leg's slot and the pair's bucket a cycle
ahead, and the entries arrive with the signal. The global risk values
(``risk_global_cfg_t``) come straight from cfg's active flops on
``i_risk_gcfg``, and the FSM samples them in the signal's cycle.

.. list-table::
   :header-rows: 1

   * - input
     - valid with
     - used for
   * - ``i_fsm_rd_data``
     - every ``PK_UPD``
     - the entry's ``basket``, quantities, ``beta_neg`` and ``beta_c_neg``;
       ``qty_a``, ``qty_b``, ``qty_c`` (zero for a pair), ``hedge_tol`` and
       ``cooldown`` are kept with the group
   * - ``i_lim_rd_data[0]`` to ``i_lim_rd_data[2]``
     - every ``PK_UPD``
     - ``rcfg.limit`` of the decision, for leg a's slot, leg b's and leg
       c's (passed on for a pair too)
   * - ``i_bkt_rd_data``
     - every ``PK_UPD``
     - ``rcfg.bucket`` of the decision
   * - ``i_risk_gcfg``
     - every cycle
     - ``rcfg.global_cfg`` of the decision (band, ``max_qty``,
       ``gross_limit`` and the global bucket)

The FSM registers all four with the signal, so ``o_dec`` comes from
registers and from its own serial and held-quantity RAMs, never from an
input in the same cycle. Risk checks everything in ``rcfg`` and reads no
value of its own. The estimator's limit pulse flips the limit and bucket
tables and switches the global values in cfg as the commit token passes its
read stage, a cycle before the token reaches the FSM. So every signal behind
a ``PK_COMMIT`` brings entries of the new bank and sees the new global
values, and every signal ahead of it the old ones. For example, when two
signals reach the FSM in cycles 100 and 102 with the token between them in
cycle 101, the limit pulse comes in cycle 100, and cfg's active global
values change from cycle 101 on. The first decision carries the old values
and the second the new ones, even when risk takes the second right behind
the token. The report pipe and the scan need no read of their own, because
the group keeps the quantities, the tolerance and the cooldown it was
decided with (see `Session reports`_ and `Cooldown and pending timeout`_).
Outside a ``PK_UPD`` the four inputs carry no meaning for the decision, and
in a token's decision ``rcfg`` carries none either.

Decision content
~~~~~~~~~~~~~~~~

Leg 0 is leg a, leg 1 is leg b and leg 2 is leg c. Each leg carries the
slot and instrument ID of ``sig.leg``, the mid ``bid + ask`` in half ticks,
and a price: the leg's ask for a buy and its bid for a sell. A basket's
decision has ``basket`` set and all three legs. A pair's has ``basket``
clear and leg c all zero, whatever the signal and the table entry hold for
leg c. An entry takes ``basket`` from the table entry and an exit from the
entry it closes, so a basket exits as a basket.

.. list-table::
   :header-rows: 1

   * - action
     - leg a
     - leg b
     - leg c (basket)
   * - ``ACT_ENTER_LONG``
     - buy ``qty_a``
     - sell ``qty_b``, or buy when ``beta_neg``
     - sell ``qty_c``, or buy when ``beta_c_neg``
   * - ``ACT_ENTER_SHORT``
     - sell ``qty_a``
     - buy ``qty_b``, or sell when ``beta_neg``
     - buy ``qty_c``, or sell when ``beta_c_neg``
   * - ``ACT_EXIT``, ``ACT_DRAIN_EXIT`` from LONG
     - sell ``held_a``
     - buy ``held_b``, or sell when the entry's ``beta_neg`` was set
     - buy ``held_c``, or sell when the entry's ``beta_c_neg`` was set
   * - ``ACT_EXIT``, ``ACT_DRAIN_EXIT`` from SHORT
     - buy ``held_a``
     - sell ``held_b``, or buy when the entry's ``beta_neg`` was set
     - sell ``held_c``, or buy when the entry's ``beta_c_neg`` was set

An exit can have legs of quantity zero (a legged pair or basket). Such a
leg is sent like any other, counts as final from the start, and reports for
it are dropped and counted as unmatched. An entry with a leg of quantity
zero is refused with ``REJ_SIZE``.

Session reports
~~~~~~~~~~~~~~~

A group is outstanding from the take of its burst's last beat. In the
cycle after the take the builder names the pairs of every member of the
burst on ``o_sent_pairs`` with ``o_sent_valid`` (both from registers), and
the FSM counts each of those pairs as sent from that cycle on. A report
(``rpt_t``) taken in cycle ``t`` belongs to an outstanding group when, in
cycle ``t``, the pair named by ``order_id[31:24]`` is sent (marked, or named
by ``o_sent_valid`` in that cycle) and the lowest bit of ``order_id`` is that
of the pair's outstanding group, and when, as the report pipe processes it,
the pair is still PENDING, ``order_id`` equals the pair's outstanding order
ID and the report's leg has not had its final report. The report's leg is
the number in its bits 59 and 56 (``rpt_leg()``). A pair's leg c counts as
final from the start and leg 3 names no leg, so a report for leg 2 on a
pair's group, or for leg 3, never matches. Reports are processed
in the order they were taken, so the second part sees exactly the reports
taken before this one. Any other report is dropped and pulses ``o_stat[3]``
(``ST_RPT_UNMATCHED``) when the pipe processes it.

For an accepted report, let ``open`` be the leg's open quantity (ordered
quantity minus what this group has filled on the leg). The report fills
``fill = min(qty, open)``, or nothing when ``reject`` is set. An entry adds
``fill`` to the leg's held quantity and an exit subtracts it. The FSM sends
one position update for the report: ``fill_qty = fill`` and, when the
report is final (``final_rpt`` or ``reject``), ``release_qty = open - fill``.
An update with both quantities zero is not sent.

The pair leaves PENDING when every leg has had its final report, in any
order. Its next state comes from the held quantities after the last report:

* all zero: COOLDOWN, not legged;
* otherwise LONG after ``ACT_ENTER_LONG`` or an exit from LONG, SHORT after
  ``ACT_ENTER_SHORT`` or an exit from SHORT, legged when the legs are out of
  tolerance.

The legs are within tolerance when, for ``x`` = b and, in a basket, for
``x`` = c,

``|held_x * qty_a - held_a * qty_x| <= hedge_tol * qty_a``

with ``qty_a``, ``qty_b``, ``qty_c`` and ``hedge_tol`` from the
configuration that the group was decided with. A commit that changes them
while the group is outstanding does not change its test. This is the test
``|held_x - held_a * qty_x / qty_a| <= hedge_tol`` without a divide, where
``qty_x / qty_a`` stands for the rounded ``|beta|`` of leg x that the
configuration unit used. For example, with ``qty_a = 100``, ``qty_b = 150``
and ``hedge_tol = 10``, fills of 100 and 138 are legged (``|13800 - 15000| =
1200 > 1000``) and 100 and 141 are not. A basket with quantities (100, 200,
100) and the same tolerance is within it at fills of (100, 190, 90), since
both legs are exactly 1000 off, and legged at (100, 190, 89). A pair's
``qty_c`` and ``held_c`` are zero, so its leg c test always holds.

Each time a group ends with the pair legged, ``o_irq[0]`` and ``o_stat[1]``
pulse in cycle ``s + 9``, where ``s`` is the cycle in which the report pipe
processes the group's last final report (see `Position updates and the
report port`_), and ``o_kill_req`` pulses with them when
``i_gcfg.kill_on_legged`` was set in cycle ``s + 8``. A legged pair takes
no entry (it is never FLAT) and keeps its exits, which close exactly the
held quantities.

Rejects and aborts
~~~~~~~~~~~~~~~~~~

Every decision gets exactly one outcome: a risk reject on ``i_rej``, or one
builder outcome on ``i_out``. They name the pair's outstanding group.

.. list-table::
   :header-rows: 1

   * - outcome
     - entry
     - exit
   * - risk reject (any reason, including ``REJ_RISK_QUEUE``)
     - COOLDOWN
     - back to LONG or SHORT
   * - ``OUT_REJECT`` (``REJ_BUILD_QUEUE`` or ``REJ_KILL``)
     - COOLDOWN, release as below
     - back to LONG or SHORT, release as below
   * - ``OUT_ABORT_FRAME``, ``OUT_ABORT_KILL``
     - FLAT, release as below
     - back to LONG or SHORT, release as below
   * - ``OUT_SENT``
     - no effect
     - no effect

Every outcome but ``OUT_SENT`` frees the pair. The pair was marked sent at
the take, and its ``OUT_SENT`` outcome can come after the reports have
already ended the group and the pair has moved on, so the FSM leaves it to
the log. A builder outcome on ``i_out`` in cycle ``t`` gives the new state
to signals from ``t + 1``. A risk reject on ``i_rej`` in cycle ``t`` gives it from ``t + 2``, because
the FSM registers risk rejects before it applies them (risk forms them late
in its result cycle). A risk reject needs nothing more, because risk
reserves open quantity only for decisions it passes. For a group that
passed risk and was then rejected or aborted by the builder, the FSM also
releases the group's open quantity when the group's frame ended good: one
position update per leg with ``release_qty`` equal to the leg's quantity,
two for a pair and three for a basket (legs of quantity zero send nothing).
The release runs behind, through the report pipe (see `Position updates and
the report port`_), and does not hold the pair. When the frame has not ended yet (a builder reject or a kill abort
can come back before it does), the release is held until the frame's
``PK_FRAME_END``. It goes ahead after a good end and is dropped after a bad
one, because risk takes back every reservation of a frame that ends bad (see
`Frames that end bad`_). Each group's reservation is therefore given back
exactly once, by the FSM for a good frame and by risk for a bad one.

A frame that ends bad frees its pairs sooner. No group decided in a frame
can be sent once the frame's ``PK_FRAME_END`` has ``fend.good`` clear,
because the builder aborts its burst. So in the cycle of that
``PK_FRAME_END``, every pair whose group was decided since the previous
``PK_FRAME_END``, and has had no outcome applied yet, goes back to the state
it was in before the decision (FLAT after an entry, LONG or SHORT after an
exit), for signals from the next cycle on. An outcome is applied in its
cycle on ``i_out``, or in the cycle after its cycle on ``i_rej``, and a pair
with an outcome applied in the cycle of the frame end itself is left to that
outcome. The group's own outcome arrives later. The FSM tells it from an
outcome of the pair's current group by the lowest bit of its serial
(``order_id[0]``) and changes nothing for it, neither the pair's state nor
open quantity. Such a group does not start a cooldown, even when risk
rejects it.

This is the case that redundant feeds exist for. Line A's copy of a packet
decides and then fails its check, and line B's copy of the same message is
replayed right behind A's frame end. The pair is already back in its
earlier state when B's signal arrives, however long A's abort takes to
come back from the order port, so B's signal decides exactly as it would
have if A's copy had never arrived. Risk then checks B's decision without
the open quantity of A's groups, since it takes their reservations back as
A's frame end leaves it, no later than B's check. For example, with A's bad
``PK_FRAME_END`` at the FSM in cycle 100, a ``SIG_ENTER_LONG`` for the pair
in cycle 101 is a decision on ``o_dec`` in cycle 102.

A release reads what it needs (quantities, slots and sides) from a release
record that the decision wrote. Each pair has two, used in turn by the
serial's lowest bit, so the pair's next decision cannot overwrite a record
that a release still needs. A record stays in use while its release waits
or is held for the frame end, and while a group freed by a bad frame end
waits for its outcome. A pair waits in one case only. When a group's
outcome arrives (or its frame ends bad) while the record that the pair's
next decision would write still belongs to the previous group, the pair
stays PENDING until that record is free, and takes signals again from the
first cycle in which it is (see `Position updates and the report port`_).
This needs two groups of one pair within the release backlog, which builds
up only while risk holds off position updates or many groups are released
at once, two groups of one pair that the builder rejects or the kill switch
aborts within one open frame (the pair then waits for the frame end), or a
group of a bad frame that waits long for its outcome.

Cooldown and pending timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scan sits in a module of its own (``ut_fsm_scan``). One scan visits
every pair in turn, one a cycle, so it comes back to a pair every
``NUM_PAIRS`` cycles. We count cycles from the first cycle after reset with
``i_rst_n`` high, which is cycle 0. Pair ``p`` is visited in the cycles
``t`` with ``t mod NUM_PAIRS == (p + 1) mod NUM_PAIRS``, and what a visit
changes is seen by signals from the next cycle on. A pair's timer starts at
the first visit that finds the pair in COOLDOWN, or at the first visit after
the take of its burst's last beat marked it sent, so a pending timeout never
counts cycles in which the burst was still waiting on the port.

A pair in COOLDOWN becomes FLAT at the first visit at which at least
``cooldown`` cycles have passed since its timer started, where ``cooldown``
comes from the configuration the group was decided with. With ``cooldown``
zero, that is the starting visit itself. For example, with 256 pairs, pair
5 is visited in cycles 6, 262, 518 and so on. If it is in COOLDOWN from
cycle 300, its timer starts at the visit in cycle 518. With ``cooldown``
zero it takes entries again from cycle 519, and with ``cooldown = 100``
from cycle 775, after the visit in cycle 774.

The bound on the cooldown follows from the scan in the same way as the
timeout's below. Let ``S`` be the first cycle in which signals see the pair
in COOLDOWN, ``L`` its ``cooldown`` and ``N`` the number of pairs. ``S`` is
``t + 1`` for a builder outcome in cycle ``t``, ``t + 2`` for a risk reject
in cycle ``t``, and ``r + 10`` for a last report taken in cycle ``r`` with
nothing ahead of it, or later while the pair waits for a release record
(see `Rejects and aborts`_). The timer starts at the first visit from ``S``
on, which falls in one of the ``N`` cycles ``S`` to ``S + N - 1``. The
ending visit is ``ceil(L / N) * N`` cycles after the start, between ``L``
and ``L + N - 1``, and signals see the pair FLAT from the cycle after it.
So the cooldown ends at least ``L + 1`` and at most ``L + 2 * N - 1``
cycles after ``S`` (at most ``N`` when ``L`` is zero), and the pair takes
no entry in the cycles ``S`` to ``S + L``. Both ends are reached. The
earliest needs ``L`` a multiple of ``N`` and the pair's visit in ``S``. The
latest needs ``L mod N == 1`` and the pair's visit in ``S - 1``, a cycle
before the pair is in COOLDOWN. For example, with 256 pairs and ``L =
257``, pair 5 in COOLDOWN from cycle 7 is passed over by the visit in cycle
6, starts its timer in cycle 262, ends at the visit in cycle 774 and takes
entries again from cycle 775, which is 768 cycles after ``S``. ``make
unit-fsm`` reaches the earliest end with ``L`` zero and ``N`` and the
latest with ``L`` one and ``N + 1``, each to the cycle.

A PENDING pair whose group was sent times out at the first visit at which
at least ``i_gcfg.pend_timeout`` cycles have passed since its timer started.
The timeout pulses ``o_irq[1]``, ``o_stat[2]`` and ``o_kill_req`` in the
cycle after that visit (``v + 1`` for a visit in cycle ``v``), once per
group; the pair stays PENDING and still ends on its reports.
``pend_timeout`` zero disables the check.

The bound on the timeout follows from the scan. Let ``T`` be the cycle in
which the port takes the burst's last beat, ``D`` the timeout and ``N`` the
number of pairs. The builder names the pair on ``i_sent_valid`` in ``T +
1``, so its sent flag is set from ``T + 2``, and the timer starts at the
first visit from ``T + 2`` on. That visit falls in one of the ``N`` cycles
``T + 2`` to ``T + N + 1``. The judging visit is the first one at least
``D`` cycles after the start, which is ``ceil(D / N) * N`` cycles after it,
between ``D`` and ``D + N - 1``. The pulse comes a cycle after the judging
visit, so a timeout pulses at least ``D + 3`` and at most ``D + 2 * N + 1``
cycles after the take. Both ends are reached. The earliest needs ``D`` a
multiple of ``N`` and the pair's visit in ``T + 2``. The latest needs ``D
mod N == 1`` and the pair's visit in ``T + 1``, a cycle before its flag is
set. For example, with 256 pairs and ``D = 257``, pair 5 taken in cycle 5 is
passed over by the visit in cycle 6, starts its timer in cycle 262, is
judged in cycle 774 and pulses in cycle 775, 770 cycles after the take.

A group is not timed out when the pair has left PENDING by its judging
visit. With the report pipe's latency below, a last report taken in cycle
``r`` with nothing ahead of it ends the group from ``r + 10``. So a last
report taken ten cycles before the judging visit still avoids the timeout,
and in the earliest case its group ends a cycle before the pulse would have
come. A report taken a cycle later is too late. ``make unit-fsm`` runs both
of these and the latest case, each to the cycle.

Drain
~~~~~

While ``i_drain_req[p]`` is high, pair ``p`` takes no entry, and if it holds
a position and is not PENDING it exits with ``ACT_DRAIN_EXIT`` at its next
``PK_UPD`` with ``sampled`` and ``tradable`` set, whatever the comparator
says. ``o_drained[p]`` is high, one cycle after the condition, while the
drain request is high and the pair is FLAT or COOLDOWN. A drain exit that
fills only in part leaves the pair in position, and it exits again at its
next sampled, tradable update.

Position updates and the report port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reports enter an 8-entry queue. ``o_rpt_ready`` is low until ``i_init_done``
and the FSM's own walk (256 cycles after reset) are done, and otherwise low
only while that queue is full. Reports are processed in order, one a cycle,
except that a report for a pair that still has a report or release in
process waits up to eight cycles, and reports wait while the position-update
queue to risk (8 entries) has no room. The queue fills when risk takes
updates more slowly than the pipe makes them. Risk's engine takes at most
one update every other cycle, none while decisions pass at its full rate
and leave it no free write cycle, and none while baskets start one a
cycle. A release takes precedence over a waiting
report and is processed in consecutive cycles, one per leg, so in two
cycles for a pair and three for a basket. It starts only when the
position-update queue has room for all of its updates. When several
releases wait, the lowest pair goes first, and of one pair's two releases
the one in record 0 (the group with the even serial). The release chosen
this way goes first even while its pair still holds back its next item (see
below). It then waits for that hold, and no other report or release is
processed meanwhile. A release only sends position updates and changes no
pair state. Its record is free from the cycle in which its last leg is
processed, and a pair that waits for the record takes signals again from
that cycle. A decision in that cycle writes the record in the next, after
the last leg has read it.

A report taken on the port in cycle ``t`` is processed in cycle ``t + 1`` at
the earliest. An item (a report or a release leg) processed in cycle ``s``
holds back the next item of its pair until cycle ``s + 9``. Signals and the
scan see a report's effect on the pair's state from cycle ``s + 9`` on, and
until then the pair is still PENDING. For example, when the two final
reports of a group are on the port in cycles 100 and 103 and nothing else
waits, they are processed in cycles 101 and 110, and the pair leaves
PENDING for signals from cycle 119. A pair that goes to COOLDOWN this way
starts its timer at the first visit in cycle 119 or later.

An item processed in cycle ``s`` puts its position update, if it has one,
into the queue to risk in cycle ``s + 3``, and the update can be on
``o_pos`` from ``s + 4``. The room that a report or a release needs is
counted in the cycle in which it would be processed. The count takes the
updates that the queue holds from earlier cycles and one more for every
item processed in the three cycles before, with or without an update,
because those updates are still being formed. An update that risk takes
in cycle ``u`` leaves the count from ``u + 1``. A report waits while the
count is 8, and a release while fewer places are left than it has legs.
For example, when 24 reports for twelve pairs (leg a of each, then leg b of
each) are taken one a cycle from cycle 100, with risk's queue empty and no
decision passing, they are processed in cycles 101 to 118 and then every
other cycle at risk's rate, the last in cycle 130.

The later legs of a release are not held back by its first, and the hold
counts from the last. For example, when releases of pair 1 wait in both
records and one of pair 31 in record 0, all from cycle 200 and with nothing
else in process, pair 1's record 0 release is processed in cycles 200 and
201. Its record 1 release waits for the hold and goes in cycles 210 and 211,
and pair 31's follows in cycles 212 and 213. Pair 31's record is free from
cycle 213, and a pair 31 kept PENDING for it takes signals again from that
cycle. Were pair 1 a basket, its releases would go in cycles 200 to 202 and
211 to 213, and pair 31's in 214 and 215.

The held quantities are stored twice, in two 1R1W RAMs of 256 x 72 that
take every write together. An exit reads the pair's quantities in the
cycle its signal arrives, and the report pipe can read any pair's in the
same cycle to apply a fill. A 1R1W RAM has one read port, so with a single
copy one of the two would have to wait a cycle.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``o_stat[0]``
     - a decision was issued (with its ``DK_DEC``)
   * - ``o_stat[1]``, ``o_irq[0]``
     - a group ended with its pair legged
   * - ``o_stat[2]``, ``o_irq[1]``
     - a pending timeout
   * - ``o_stat[3]``
     - a report was dropped (``ST_RPT_UNMATCHED``), a cycle after the pipe
       processed it
   * - ``o_kill_req``
     - one-cycle request to set the kill switch, from a register

Risk
----

Risk is split into six modules: ``ut_risk`` holds the checks, the position
store with its write port and the kill switch, ``ut_risk_queue`` the input
queue and the queue of queue rejects, ``ut_risk_engine`` the update engine
for fills, releases and software access, ``ut_risk_buckets`` the token
buckets, ``ut_risk_totals`` the gross position and open-quantity totals, and
``ut_risk_undo`` the per-slot flags that take a bad frame's reservations
back.

A decision has two legs (a pair) or three (a basket, ``basket`` set). Every
check runs on every leg of the decision. A pair's leg c is zero, and risk
ignores it.

Checks
~~~~~~

Risk takes decisions and tokens in order through an 8-entry input queue. A
passed pair's decision occupies risk for two cycles and a passed basket's
for three, so behind passed decisions risk starts at most one pair every
second cycle and one basket every third. A decision waiting behind a
rejected one starts in the cycle after it (see `Timing and
initialisation`_). A
decision that cannot start in its own cycle is rejected with
``REJ_RISK_QUEUE`` when six or more other entries, tokens included, are
still in the queue at the end of that cycle. An entry frees in the cycle in
which its decision or token starts, so a head that starts in the arrival
cycle does not count, and the new decision takes its entry. An early start
is the exception: its entry frees in the next cycle if the start stands,
and in the cycle in which the decision starts again if it is dropped. We
count this way because a queue that is written and read in one cycle
behaves so, and because a decision occupies risk, not the queue, from the
start that stands. Tokens are never rejected, and the last two entries are
kept for them.

For example, with one basket arriving every cycle from cycle 100 at an idle
unit, the baskets start in cycles 100, 103, 106 and so on. The basket that
arrives in cycle 109 finds six entries, but the one that arrived in cycle
103 starts in 109, so five stay and the new basket is taken (it starts in
127). The baskets that arrive in cycles 110 and 111 find six staying and are
rejected, and the one that arrives in cycle 112 is taken again.

The checks below run in this order, and the first that fails gives the
reject reason. Entries and exits take the same checks but the rate
buckets, which exits skip, and ``qty == 0``, which an exit may have.
``qty``, ``price`` and ``mid`` are the leg's.

.. list-table::
   :header-rows: 1

   * - reason
     - the decision fails when
   * - ``REJ_KILL``
     - the kill switch is set, or the initialisation walk is not done
   * - ``REJ_SIZE``
     - on any leg ``qty > max_qty``, or for an entry ``qty == 0``
   * - ``REJ_BAND``
     - on any leg ``|2 * price - mid| > 2 * band``
   * - ``REJ_POSITION``
     - on any leg, for a buy ``position + open_buy + qty + other > limit``,
       for a sell ``position - open_sell - qty - other < -limit``, or the
       open quantity on the leg's side plus ``qty + other`` is above
       2^24 - 1
   * - ``REJ_GROSS``
     - for an entry ``gross + open_total + qty_a + qty_b + qty_c >
       gross_limit`` (``qty_c`` only in a basket), for an exit the same sum
       over its legs that do not close, when there is at least one such leg
       of quantity above zero
   * - ``REJ_RATE_GLOBAL``
     - an entry, and the global bucket has no token
   * - ``REJ_RATE_PAIR``
     - an entry, and the pair's bucket has no token

The order is by check, not by leg. A reject on leg c ranks exactly as one on
leg a or b: a basket whose leg c is too large and whose leg a is out of band
is rejected with ``REJ_SIZE``, and one whose leg c is out of band and whose
leg a is over its limit with ``REJ_BAND``. The reject record names the
decision, not the leg.

``limit`` comes with the decision: ``rcfg.limit[0]``, ``rcfg.limit[1]`` and
``rcfg.limit[2]`` are the ``inst_limit_t`` of legs a, b and c, read by the
estimator ahead of the signal and handed on by the FSM (*Design overview*,
Unit boundaries). ``band``, ``max_qty`` and ``gross_limit`` come with the
decision as well, in ``rcfg.global_cfg``, which the FSM copies from the
configuration unit's global risk values in the signal's cycle. Risk has no
configuration input of its own. All arithmetic is exact. A position limit
is unsigned, and risk takes any value above 2^31 - 1 as 2^31 - 1, the
largest position that the signed 32-bit record holds. The gross limit is
unsigned and takes its whole 32 bits.

A slot's position is shared by every entry with a leg on it, so an exit can
open exposure as well as close it. For example, with a limit of 10 on X,
pair 0 sells 10 X and pair 1 then buys 20 X, so X holds +10. Pair 0's exit
buys 10 X, which would take X to 20, and risk rejects it with
``REJ_POSITION``. The pair goes back to LONG or SHORT, as after any risk
reject of an exit (`Rejects and aborts`_), and exits again at its next exit
signal or drain visit, which passes once X's position leaves room.

An exit leg *closes* when every fill it and the open orders on its side can
get moves its slot's position toward zero without crossing it: for a sell
``position - open_sell - qty - other >= 0``, for a buy ``position +
open_buy + qty + other <= 0``. Such a leg can only lower the gross
position, so it adds nothing to an exit's gross check, and an exit whose
legs all close passes that check whatever the gross position, even above
a limit that a commit has lowered. Its quantity still joins
``open_total`` when it passes. An entry's legs always count.

A slot's open quantities are held in 24 bits each, like an order's
quantity. A limit above 2^24 - 1 could otherwise let enough passed orders
on one slot carry the open quantity past that range, so the position
check also refuses a leg whose side's open quantity, with ``qty`` and
``other``, would pass 2^24 - 1. The open quantity is the one that enters the
exposure sum, so the take-back of a bad frame counts here as well.

S1 forms the close flag of each leg from the same exposure sum as its
position check, and the open-quantity sum and the gross room
``gross_limit - gross - open_total`` beside it, so only the sum of the
counted quantities, one compare and the test for a counted leg above zero
follow the flags.

``other`` is the sum of the quantities of the decision's other legs that
name the same slot and take the same side, and zero when there are none.
For example, a basket that buys 100 on slot 7 with legs a and c and sells
50 on slot 7 with leg b is checked on slot 7 as a buy of 200 (legs a and c)
and as a sell of 50 (leg b), so a limit of 150 rejects it for
``REJ_POSITION`` and a limit of 200 passes it. This applies to any two of
the three legs and to all three.

``gross`` is the sum of ``|position|`` over all slots, held exactly (42
bits), and ``open_total`` the sum of ``open_buy + open_sell`` over all
slots. Both include every decision
that risk passed before this one, because a passed decision reserves its
open quantity at once, so ten entries that reach risk in one frame cannot
together pass a gross limit that admits five. Open quantity that a bad frame
reserved is gone from both from the cycle the frame end leaves risk (see
`Frames that end bad`_).

Token buckets
~~~~~~~~~~~~~

Each bucket (one global, set by the decision's ``rcfg.global_cfg.bucket``,
and one per pair, set by its ``rcfg.bucket``) has a rate ``r`` and a burst
``b``. It gains one token every ``r`` cycles, continuously, up to ``b``
tokens, and an entry that passes takes one token from each enabled bucket.
A basket's entry takes one token from each, as a pair's does. ``r == 0``
disables the bucket, and ``b == 0`` with ``r != 0`` refuses every entry.
Exits take no token.

Exactly, a bucket with ``b >= 1`` keeps a time ``tat``, the reset cycle
after reset. With
``t`` the cycle in which risk presents a decision's result, the bucket has a
token when ``tat - t <= (b - 1) * r``, and an entry that passes sets
``tat = max(tat, t) + r``. For example, with ``r = 100`` and ``b = 2``, a
pair that has been idle passes entries at cycles 0 and 10, is refused at
cycle 20 (``tat = 200``) and can pass again from cycle 100.

The times are risk's own and the rates and bursts come with each decision,
so a commit that changes a bucket's ``r`` or ``b`` keeps its ``tat``. The
first entry behind the commit is judged with the new ``r`` and ``b``
against the time that the entries ahead of it left.

Pipeline
~~~~~~~~

A decision takes four cycles in risk counted from its start ``t``, and a
basket five. The outputs to the builder and the FSM are registers, and so is
every other output of the unit.

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - work
   * - ``t``
     - start
     - the decision leaves the queue (or bypasses it), every leg's record
       and the pair's bucket time are read, every leg's slot is compared
       with the other legs' slots and with the writes that S1 will see, the
       take-back flags are looked up, the decision is registered. An early
       start does the same in the S1 cycle of the decision ahead
   * - ``t + 1``
     - S1
     - every check on every leg and the reason, each slot's record as a
       pass would write it, both buckets' next times
   * - ``t + 2``
     - result
     - the pass on ``o_dec`` or the reject on ``o_rej``; the first slot's
       reservation is written and the buckets take their tokens
   * - ``t + 3``
     -
     - the second slot's reservation is written, and the decision's
       quantities join the open total
   * - ``t + 4``
     -
     - a basket's third slot's reservation is written

S1 is the long cycle: the position read, the exposure sums and the limit
compare, the gross sum and the bucket debts and depths all end in the
result registers. The start cycle does no arithmetic, because the decision
arrives from the FSM late in it. It reads, compares slots, looks up flags
and registers.

Storage and ordering
~~~~~~~~~~~~~~~~~~~~

Every slot has one record in the position store (``pos_rec_t``): the
position, the open quantities ``open_buy`` and ``open_sell``, and the frame
quantities ``frame_buy`` and ``frame_sell``, which are the part of the open
quantities that the latest frame to reserve on the slot added. The records
are held three times in 1R1W RAM (``u_pos_ram0`` to ``u_pos_ram2``), one
copy for each leg, so that a decision reads all its legs in its start cycle.
Every write goes to all three copies, one slot a cycle, so the copies always
hold the same records. The update engine reads through the third copy,
which only a basket's start reads, in cycles in which no decision starts
normally and no basket starts early, and software reads and reloads
(``i_pos_rd_*`` and ``i_pos_wr_*``) go through the engine, so they see the
three copies as one store.

A passed decision writes each of its slots once, in the cycles right after
its result, in leg order: the first slot in the result cycle, the next in
the cycle after, and a basket's third in the cycle after that. A leg whose
slot an earlier leg names is not written on its own. The first leg on the
slot writes the record with the reservations of every leg on it, because
they all read the same record. For example, a basket with legs a and c on
slot 7 and leg b on slot 9 writes slot 7 with both legs in its result cycle
and slot 9 in the next, and leaves the third cycle free. Packing the writes
this way means that no engine write can fall between S1 and a reservation
that S1 formed. Every reader watches the write port until its own write, so
no update is lost. A pair's reservations are written by the end of the next
decision's S1 at the latest, and so are a basket's, because a basket holds
the next decision off for a cycle longer.

S1 forms every new record from what it has read, so the reservation writes
carry registers only. S1 also takes the write of its own cycle, without
comparing slots there. In that cycle the port carries either the last
reservation of the decision ahead (leg b of a pair, leg c of a basket, when
its slot is named by no earlier leg) or an engine write, and both slots are
known a cycle early: the decision ahead holds its slots from its result
cycle to the end of the next decision's S1, and the engine's slot stays
put through every start cycle but one beside a pair's early start. Then
the engine writes nothing in that pair's S1, and the pair takes no engine
hit there. The start cycle compares each leg's slot with
both and S1 only picks one hit. A write in the start cycle itself, which
the RAM read does not return, is compared and registered there too. The
engine's write data is ready a cycle early as well. In every cycle the
engine registers the record it would write in the next one, formed from its
held record, any reservation written to its slot in this cycle and its
slot's take-back flag as it will stand, so S1 takes the engine's write from
that register. For example, with an update for slot 7 waiting behind a
passed decision's reservations, a decision on slot 7 that starts in cycle
10 gets its engine hit in cycle 10, and in cycle 11, while the engine
writes, S1 checks it against the register, which already holds the update
on top of the reservation written in cycle 10.

.. list-table::
   :header-rows: 1

   * - update
     - position
     - open quantity
     - frame quantity
   * - reservation of a passed decision (entry or exit), per leg
     - unchanged
     - ``+ qty`` on the leg's side
     - ``+ qty`` on the leg's side, from zero if the slot's frame
       quantities are not the open frame's
   * - ``o_pos`` update from the FSM
     - ``+ fill_qty`` for a buy, ``- fill_qty`` for a sell
     - ``- (fill_qty + release_qty)`` on its side
     - unchanged
   * - bad frame end, every slot that the frame reserved on
     - unchanged
     - ``- frame_buy``, ``- frame_sell``
     - zero
   * - software reload (``i_pos_wr_*``)
     - set to the written value
     - unchanged
     - unchanged

Open quantity never goes below zero. A position update that would take it
below zero leaves it (and the frame quantity on that side) at zero and sets
the kill switch, because it means the accounting has gone wrong. Every order
that passes keeps ``position + open_buy`` and ``position - open_sell``
within a limit of at most 2^31 - 1, so a fill can carry a position past the
signed 32-bit range only after such an update, or after a software reload
that leaves the open orders of a slot reaching past it. The position then
stops at the end of the range (2^31 - 1 or -2^31), and the sum of
``fill_qty`` and ``release_qty`` that the accounting check compares is
exact. A software reload is meant for use while the kill switch is set.
Position updates, software reads and reloads take the cycles that
reservations leave free, through a 4-entry queue for position updates;
``o_pos_ready`` is low while it is full. While pairs pass at the full rate
every write cycle is a reservation, and the updates wait. Baskets at the
full rate leave a write cycle free only where two legs share a slot.
``o_gross`` is ``gross`` up to 2^32 - 1 and 2^32 - 1 above it. A software
read answers with the record as it stands in the cycle the read completes.

Frames that end bad
~~~~~~~~~~~~~~~~~~~

A decision from a standby copy replayed after a bad first copy must be
taken as the first good copy's would have been. The first copy's groups
reserved open quantity when they passed, and their aborts come back from
the order port only after the burst's aborting beat, so the replay's check
would otherwise still count them. Risk therefore takes those reservations
back itself, in one cycle, as the bad frame end leaves it.

The frame quantities in each record, and two flags per slot in
``ut_risk_undo``, make that possible without a write per leg. A slot is
*in frame* from a reservation of the open frame until the next frame end.
A frame end clears every slot's in-frame flag in the cycle it is on
``o_dec``, and when ``fend.good`` is clear it sets the *voided* flag of
each of those slots instead. Readers subtract a voided slot's frame
quantities from its open quantities. The next write of a voided slot, a
reservation or an engine write, stores the record with them taken out and
clears the flag. The flags are 1,024 registers each, so a frame can reserve
on every slot. ``ut_risk_totals`` keeps the open frame's reserved total as
well and takes it off the open total in the same cycle.

For a bad frame end on ``o_dec`` in cycle ``e`` (started in ``e - 2``), the
take-back counts in every position and gross check whose S1 is in cycle
``e`` or later, while the update engine sees the voided flags from ``e + 1``
on. So an engine write in cycle ``e`` is judged by the accounting check
against open quantities that still hold the frame's reservations, and one
from ``e + 1`` on against open quantities without them, and a software read
answered on ``o_pos_rd_done`` in ``e + 1`` or earlier still shows them while
one answered from ``e + 2`` on does not. The take-back itself never sets the
kill switch.

The frame end leaves risk two cycles after it starts. A token starts no
earlier than the cycle after a pair's start and the second cycle after a
basket's, so the frame end leaves no earlier than the cycle of the last
reservation write of the decision ahead of it, and that write is taken
along. The first decision behind the frame end can start in the very next
cycle, and its S1 falls in the cycle in which the frame end leaves. S1 reads
the flags, the records and the open total as they stand at the end of that
cycle, so the decision is checked without the bad frame's reservations.
Every leg's flags are looked up in the start cycle as they will stand in
S1, and S1 adds only its own cycle's write and frame end. No decision waits
for a take-back, however many groups the frame passed, so none is rejected
with ``REJ_RISK_QUEUE`` because of one. The most a frame can pass is
``2 * NUM_PAIRS`` groups (512), because a pair's third decision in a frame
needs the release record of its first, which is held until the frame end.

For example, with one group of 10 lots a leg passed in the first copy and a
position limit of 10 on leg a, the bad frame end starts in cycle 100 and
leaves in cycle 102. The replayed decision arrives in cycle 101, starts at
once, is checked in cycle 102 against the open quantities without the
aborted group's 10 lots, and passes on ``o_dec`` in cycle 103, where it
would have failed ``REJ_POSITION``. Had the first copy been a basket that
started in cycle 99, the frame end arriving in cycle 100 would start in
cycle 101 and leave in cycle 103 together with leg c's write, and the
replay would start in cycle 102 and pass in cycle 104.

A good frame end only clears the in-frame flags, and the frame quantities
stay in the open quantities as ordinary reservations. The FSM never
releases a group of a frame that ended bad (see `Rejects and aborts`_), so
each reservation is given back once. The FSM does release a group of a
good frame as soon as it sees the frame end, which can be before that frame
end has left risk. Such a release lowers the open quantity of a slot that
is still in frame and leaves its frame quantities, which the good end then
turns into ordinary reservations like the others.

Kill switch
~~~~~~~~~~~

``o_kill`` is set by ``i_kill_set``, ``i_kill_req`` or risk's own accounting
check, and cleared only by ``i_kill_clr``. Set wins over clear in the same
cycle. Reset leaves it set. ``o_kill`` is a register, so it changes in the
cycle after the request. Risk's checks read it in S1, so a decision is
rejected with ``REJ_KILL`` when ``o_kill`` is high in the cycle
before its result. The builder reads ``o_kill`` in the same cycle as risk
does.

At the top the FSM's ``o_kill_req`` is on ``i_kill_req`` in the same cycle,
so ``o_kill`` is set from cycle ``s + 10`` for a legged group whose last
final report the report pipe processed in cycle ``s``, and from ``v + 2``
for a pending timeout judged at the visit in cycle ``v``. The accounting
check judges a position update in the cycle ``w`` in which the engine
writes its slot, and registers its result, so a shortfall sets ``o_kill``
from cycle ``w + 2``. The engine starts a position update taken on
``i_pos`` in cycle ``u`` in the first cycle from ``u + 1`` on in which it
holds no other operation, has no update ahead of it in its queue, has no
software read or reload waiting, and sees neither a normal decision start
nor a basket's early start, reads the slot in that cycle, and writes it in
the first cycle after the start in which no reservation is written and no
decision that started early beside it stands in S1. So an update taken by
an idle engine is written in ``u + 2`` and sets ``o_kill`` from ``u + 4``
unless a decision starts normally in ``u + 1``, a basket starts early
there, a pair that starts early there stands in S1 in ``u + 2``, or a
reservation is written in ``u + 2``. For example, with an
idle engine taking an update in cycle 100 and a pair on two slots starting
in cycle 101 and passing, the engine starts in 102, the pair's reservations
are written in 103 and 104, and, when no decision follows the pair, the
update is written in 105 (a shortfall sets ``o_kill`` from 107).

Timing and initialisation
~~~~~~~~~~~~~~~~~~~~~~~~~

Risk starts a decision in its arrival cycle when its queue is empty and no
decision holds it off, and presents the result two cycles after the start:
the decision on ``o_dec`` or the reject on ``o_rej``. A decision that
passes holds the next one off while its reservations are written, so
behind a pair passed from cycle ``t`` the next decision starts in ``t + 2``
at the earliest, and behind a basket in ``t + 3``. A rejected decision
reserves nothing, and the next one can start in ``t + 1``. A decision that
arrives while one holds risk waits in the queue. A decision still spends
two cycles in risk when it arrives at an idle unit, pair or basket.

A reject is known only at the end of S1, so the decision behind starts
early, before the outcome is known. In a cycle in which a decision stands
in S1, the decision at the head of the queue starts early. An early start
does everything a start does.
In the next cycle the result of the decision ahead is in registers. When it
is a reject, the early start stands and the decision goes on to S1. When it
is a pass, the early start is dropped. A dropped start forms no result,
writes nothing, takes no token and lets no queue reject out ahead of time,
and the decision is at the head again and starts as if it had never started
early. When every decision is a pair and passes, every early start is
dropped and risk runs exactly as it would without them. A basket's dropped early start still
keeps the update engine from starting in its cycle.

Exactly, a decision stands in S1 in cycle ``c`` when it started in
``c - 1`` and, if that start was early, the decision ahead of it presents a
reject in ``c``. In cycle ``c`` the decision at the head, which is a
decision whose early start was dropped when there is one, starts

* normally, when no decision stands in S1 in ``c`` and no passed basket
  presents its result in ``c``,
* early, when a decision stands in S1 in ``c``,
* not at all otherwise.

An early start never waits for the update engine. The engine gives way to
every normal start and to a basket's early start, which reads all three
RAM copies, as given in `Kill switch`_. Beside a pair's early start it
still starts, reading through the third copy, which a pair leaves free.
When that early start stands, the engine does not write in the pair's S1,
because S1 takes the engine's write from a register that is loaded a
cycle ahead and is not ready in the cycle after the engine's start. The
write then goes in the first later cycle in which no reservation is
written. For example, with an update waiting for an idle engine and two
pairs arriving at an idle unit in cycles 100 and 101, the first of which
is rejected, the first starts in 100, the second starts early in 101 with
the engine beside it and stands in S1 in 102, and the engine writes in 103
if the second is rejected too, or in 105, after the reservations of 103
and 104, if it passes. Had the second been a basket, the engine would
have started in 102, the cycle after the basket's early start, and with
no decision behind the basket it would write in 103 if the basket is
rejected.

For example, four pairs on one instrument that arrive at an idle unit in
cycles 100 to 103, of which the first three are rejected, start in 100, 101,
102 and 103, the last three early, and present their results in 102 to 105,
each two cycles after its arrival. Had the second passed, the third's early
start in 102 would be dropped in 103, and the third would start again in 103
and present its result in 105. The fourth would then start early in 104 and
present its result in 106 if the third is rejected, or start again in 105
and present it in 107 if the third passes. Behind a basket that arrives at
an idle unit in cycle 100 and passes, a decision arriving in cycle 101
starts early there, is dropped in 102, starts again in 103 and presents its
result in 105, and one arriving in cycle 103 starts on arrival.

Tokens follow in order, one a cycle, and start in any cycle except the
cycle in which a basket stands in S1. A token never passes a decision, so
none starts while a dropped decision waits to start again. Only decisions
start early. Queue rejects leave through a 4-entry queue in arrival order,
one in each cycle with no checked result (no pass and no checked reject, a
dropped start being neither), the first of them in the first such cycle
after its decision arrived. Risk so answers at most one decision a cycle.

At the top the FSM's ``o_dec`` is risk's ``i_dec``, so a ``DK_COMMIT``
reaches risk's input queue in the cycle after its ``PK_COMMIT`` reaches the
FSM, exactly as a ``DK_FRAME_END`` in its place would, and a commit token
takes the same cycles as a frame end from the message stream to risk.
``o_risk_commit`` is a register, high for one cycle in the token's S1 cycle,
the cycle after a ``DK_COMMIT`` starts and the cycle before it leaves on
``o_dec``. It only puts the commit in force: the configuration unit sets its
epoch register on it and ends the commit once every other pulse has come.
The limit and bucket tables and the global values flipped earlier, at the
estimator's limit pulse, so every decision behind the token already carries
the new bank's limits, bucket and global values in ``rcfg``, and every
decision ahead of it the old bank's. A decision right behind the token
starts in its arrival cycle like any other. For example, a ``DK_COMMIT``
that arrives at an idle unit in cycle 100 starts there, raises
``o_risk_commit`` in cycle 101 and is on ``o_dec`` in cycle 102. A decision
that arrives in cycle 101 starts in cycle 101, is checked in cycle 102 with
the values it brought, and its result is out in cycle 103.

After reset a walk zeroes every slot's record and every pair bucket (1,024
cycles), and ``o_init_done`` rises when it ends. Reset clears the flags of
``ut_risk_undo``.

A software read (``i_pos_rd_valid``) answers with ``o_pos_rd_done`` and
``o_pos_rd_data``, a reload (``i_pos_wr_valid``) with ``o_pos_wr_done``.
The requester drops its request in the cycle after the done pulse.

Order builder
-------------

Bursts
~~~~~~

Passed decisions and frame ends enter an 8-entry queue in order. A decision
that cannot start in its own cycle is rejected at once (``OUT_REJECT``,
``REJ_BUILD_QUEUE``) when six or more other entries, frame ends included,
are still in the queue at the end of that cycle. An entry frees in the cycle
in which it leaves the queue, so an entry that leaves in the decision's
arrival cycle (a group that starts its first beat, a frame end that is taken,
or a decision removed for kill) does not count, as in risk's input queue
(`Checks`_). For example, a decision that arrives while the queue holds six
entries is taken when the group at the head starts in that cycle, and
rejected when the port holds that group back.

The queue keeps what the records and outcomes need (``bld_entry_t`` in
``ut_bld_pkg``): every leg without its mid, and none of risk's values. An entry is 468 bits, so the eight entries
(3,744 bits) stay in flops below the size at which arrays go behind the RAM
wrappers. An elaboration check in the builder (simulation and lint builds)
fails if a change of the records or of ``QUEUE_DEPTH`` takes the queue past
4,096 bits.

A ``DK_COMMIT``, and a ``DK_FRAME_END`` whose frame has no decision that got
into the builder (every one since the previous frame end was rejected, or
there was none), need no beat and are dropped on arrival. So while the session engine holds
``i_ord_ready`` low, the queue holds at most the open burst's frame end, six
groups and one more frame end, however many frames pass, and no frame end
is ever rejected.

A group has one beat a leg, in leg order: leg a and leg b for a pair, and
then leg c for a basket (``basket`` set in the decision). The first group of
a frame starts a burst. The last beat of the latest group (leg b of a pair,
leg c of a basket) is held back. A basket's leg b goes out as an ordinary
beat right after its leg a, with the builder in ``B_LEG_B`` in between, and
only leg c is held. When another group of the same frame arrives, the held
beat goes out as an ordinary beat and the new group follows. When the
frame's ``DK_FRAME_END`` arrives, the held beat goes out with
``o_ord_last`` set and ``o_ord_abort`` set when ``fend.good`` is clear.

With the port ready, a basket that arrives at an idle builder in cycle
``t`` has leg a on the port in ``t + 1`` and leg b in ``t + 2``. A pair of
the same frame that arrives in ``t + 1`` then has its leg a on the port in
``t + 4``, after the released leg c in ``t + 3``, so the port carries one
beat every cycle. A queued ``DK_FRAME_END`` with no open
burst (its frame's groups were all rejected for kill) passes without a
beat.

Every beat holds its valid, data, last and abort until ``i_ord_ready``. The
beat that is loaded when the port register frees takes priority in this
order: the reset flush beat, a kill abort, a basket's leg b, the held beat
or the next group's first beat, and the frame's last beat.

Kill
~~~~

The kill switch is checked before every group's first beat. While it is
set:

* an open burst ends at the next beat loaded, which has ``o_ord_last`` and
  ``o_ord_abort`` set and zero data; the held beat and the rest of the
  current group are dropped, and every group whose first beat went out is
  reported ``OUT_ABORT_KILL``. The cut can come after any beat of a group,
  so a basket's group can end after its leg a (leg b and c dropped) or
  after its leg b (the held leg c dropped);
* once no burst is open, every decision at the head of the queue is
  removed and reported ``OUT_REJECT`` with ``REJ_KILL``, one a cycle,
  without waiting for the port. A decision removed in cycle ``u`` is on
  ``o_out`` in cycle ``u + 1``. A queue reject arriving in cycle ``u`` takes
  that slot, and the removal waits a cycle.

Outcomes
~~~~~~~~

Every group that started a first beat is a member of its burst, and every
member is reported once the burst has ended, in order. A good burst ends
when the session engine takes its last beat (``o_ord_valid``,
``i_ord_ready`` and ``o_ord_last`` high, ``o_ord_abort`` low), and its
members are reported ``OUT_SENT``. A burst aborted by its frame
(``OUT_ABORT_FRAME``) or by kill (``OUT_ABORT_KILL``) ends when its aborting
last beat is loaded into the port register, whether or not the port has
taken it. ``o_out`` carries one outcome a cycle, queue rejects first, then
kill rejects, then members. With a burst ended in cycle ``T`` and nothing
else on ``o_out``, its first member is on ``o_out`` in cycle ``T + 2`` and
the others follow one a cycle. Each reject on ``o_out`` in between delays
the members that remain by a cycle.

The FSM cannot wait for these outcomes before it takes reports, because the
last member of a long burst is reported many cycles after the take. So in
the cycle after the take the builder also raises ``o_sent_valid`` with
``o_sent_pairs``, one bit for the pair of every member of the burst. A pair
has at most one group in a burst, because it stays PENDING until its group
has had an outcome. The builder keeps the pairs of the open burst and, from
its frame end to the take, those of the good burst waiting on the port.

Every outcome carries the decision's trace, epoch, action and ``basket``
flag in ``info``, taken from the decision itself for rejects and kept with
each member for the others. The log writes its leg count from the flag.
The ``pair`` of an outcome is likewise the decision's own field, kept with
each member, and is not cut from the order ID, so it is right at every
``NUM_PAIRS`` and for any order ID a testbench chooses.

.. list-table::
   :header-rows: 1

   * - output
     - pulse
   * - ``o_stat[0]``
     - an ``OUT_SENT`` outcome
   * - ``o_stat[1]``
     - a burst's last beat is loaded (good or aborted)
   * - ``o_stat[2]``
     - a burst ended aborted by its frame
   * - ``o_stat[3]``
     - a burst ended aborted by kill
   * - ``o_stat[4]``
     - a ``REJ_BUILD_QUEUE`` reject

Reset flush
~~~~~~~~~~~

In the first cycle after reset the port register is loaded with one beat
that has ``o_ord_last`` and ``o_ord_abort`` set and zero data, so it is on
the port from the second cycle. No group starts before it.

Held tags
~~~~~~~~~

``o_tag_held`` (``msg_tag_vec_t``) has one bit per message tag, set while a
decision of that message is in the builder. The builder counts, for every
tag, the decisions that have arrived (``i_dec_valid`` with ``DK_DEC``)
against the outcomes it has presented on ``o_out``. Every decision gets
exactly one outcome, so the count covers the queue, the members of open
bursts and the members whose burst waits for the port or for its report,
whatever the session engine does. A decision that arrives in cycle ``t``
sets its bit from ``t + 1``, and its outcome in cycle ``u`` clears the bit
from ``u + 1`` if no other decision of the message is left. The book skips
the tags set here (*Instrument lookup and book*, Message tags).

A tag has at most four decisions, one per fan-out lane, and each count is
three bits, so the counts and the held set take 512 registers. Synthesis of
``ut_tag_hold`` on its own with one add and one remove port (``make synth
TOP=ut_tag_hold``, run by hand) gave 2,865 cells and met the period with
1,164 ps to spare. An assertion in ``ut_tag_hold`` checks that no count
leaves its range. ``make unit-builder`` compares ``o_tag_held`` in every
cycle with a count that the testbench keeps from the same ports, and holds
two frames' groups at a stalled port for 12,000 cycles with their tags held
throughout.

Order record
~~~~~~~~~~~~

A record is 64 bytes, little-endian, byte 0 in ``o_ord_data[7:0]``.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0-3
     - order ID
   * - 4
     - leg (0 for a, 1 for b, 2 for c)
   * - 5
     - side (0 buy, 1 sell)
   * - 6
     - action (``action_e``)
   * - 7
     - zero
   * - 8-11
     - instrument ID
   * - 12-15
     - quantity (unsigned 32-bit)
   * - 16-19
     - price (signed 32-bit ticks)
   * - 20-21
     - pair (unsigned 16-bit)
   * - 22-23
     - epoch
   * - 24-31
     - packet sequence
   * - 32-33
     - message index
   * - 34-35
     - frame ID
   * - 36-37
     - slot (unsigned 16-bit)
   * - 38-63
     - zero

Stage events
------------

The three units tell the integrity monitor when a trigger passes each of
their stages. A trigger is one pair update, named by ``trace.tag`` and
``trace.lane``, and every event carries those two fields. Each event output
is a register (``stage_ev_t``), valid for one cycle, with at most one event
per output a cycle. Each event register is loaded from signals the unit
already forms, so the events add no cycle and no logic depth to the path
from the signal to the order port.

The tap delay is the number of cycles from the stage's reference cycle to
the cycle in which the event is valid.

.. list-table::
   :header-rows: 1

   * - stage, output
     - raised for
     - reference cycle
     - tap delay
     - ``last``
   * - DECIDE, ``ut_pair_fsm.o_ev_decide``
     - every ``PK_UPD`` at the FSM input, decided or not
     - the cycle after the signal, when a decision is on ``o_dec``
     - 0
     - set unless the update became a decision
   * - RISK, ``ut_risk.o_ev_risk``
     - every decision risk answers: a pass, a checked reject or a queue
       reject
     - the cycle of ``o_dec_valid`` or ``o_rej_valid``
     - 1
     - set on a reject
   * - ORDER, ``ut_order_builder.o_ev_order``
     - every decision that leaves the builder's queue: its first beat is
       loaded into the port register, or it is removed as a kill reject
     - the cycle it leaves the queue
     - 1
     - never
   * - BEAT, ``ut_order_builder.o_ev_beat``
     - every group whose first beat the port takes
     - the cycle with ``o_ord_valid`` and ``i_ord_ready`` on that beat
     - 1
     - never
   * - VERDICT, ``ut_order_builder.o_ev_verdict``
     - every outcome on ``o_out``
     - the cycle of ``o_out_valid``
     - 0
     - always

So a trigger's path through these units is one of the following:

* DECIDE with ``last``, when the update decides nothing;
* DECIDE, RISK with ``last``, for a risk reject (checked or queue);
* DECIDE, RISK, VERDICT, for a builder queue reject (``REJ_BUILD_QUEUE``);
* DECIDE, RISK, ORDER, VERDICT, for a kill reject in the builder;
* DECIDE, RISK, ORDER, BEAT, VERDICT, for a group that reached the port
  (sent, or aborted by its frame or by kill).

With the latency of the next section, the fourth lane's signal at the FSM
in cycle 14 gives DECIDE in cycle 15, RISK in cycle 18 (result in 17), ORDER
in cycle 18 (the group leaves the queue in 17), and, with the first beat
taken in cycle 18, BEAT in cycle 19. A single-group burst closed by its
frame end and taken at once then gives VERDICT two cycles after the last
beat is taken.

Latency
-------

Cycle 0 is the port cycle that carries the decisive ask price's last byte.
The comparator's signal for the fourth fan-out lane is at the FSM input in
cycle 14.

.. list-table::
   :header-rows: 1

   * - step
     - cycle
   * - decision on ``o_dec`` (FSM)
     - 15
   * - result on ``o_dec`` (risk)
     - 17
   * - held beat of an open burst on the port, if any
     - 18
   * - first beat of the group on the port
     - 18 without a held beat, 19 with one

This holds with ``i_ord_ready`` high, risk and builder queues empty, no
pair started in risk in cycle 14 and no basket in cycle 13 or 14. Further
groups of the same message follow back to back, a pair's every second cycle
and a basket's every third, because a pair occupies risk for two cycles and
its group is two beats, and a basket three of each.

Assumptions at the boundaries
-----------------------------

The estimator presents the pair, limit and bucket entries of every
``PK_UPD`` together with the signal, read from the bank in force for that
signal. Cfg switches the global risk values on the estimator's limit pulse,
so the values on ``i_risk_gcfg`` in a signal's cycle are those of the
signal's epoch. Risk takes the limits, the bucket and the global values from
the decision. Software position requests drop their valid in the cycle after
the done pulse. A pair's two legs should name different instruments; when
they name the same one, risk still counts both legs against it.

Tokens leave the FSM and risk with ``kind``, ``epoch``, ``trace`` and
``fend`` set. Their other fields carry no meaning and are not zeroed.

Verification
------------

Each unit has a self-checking testbench in ``dv/unit`` with a reference
model written from this page, and one more runs the three units as a chain.
The three unit testbenches start their unit from a random state, apply reset
in mid-traffic and use the ports in the first cycle after it.

.. list-table::
   :header-rows: 1

   * - target
     - what it checks
   * - ``make unit-fsm``
     - every decision's content against the model; reports on entries and
       exits with one leg refused, partial fills and both report orders;
       legged pairs, their interrupt and kill request; every outcome kind
       for entries and exits with the release updates; ignored reports;
       negative hedge ratios and a commit; table entries that are valid only
       in the signal's cycle (noise in every other cycle) and the limits,
       bucket and global risk values in ``rcfg``; a decision in the cycle
       before a commit token and one in the cycle after it, with the global
       values switched at the token, each carrying its own; drain; a
       cooldown longer than two scan rounds; the pending timeout at the
       cycle the scan rules give and within its bound, and a second timeout;
       both ends of the bound to the cycle (the latest case, the earliest
       case, and a group that ends a cycle before the earliest timeout and
       gets none); every kill request against the timeouts and the legged
       groups with ``kill_on_legged``; quantities near 2^24; ``o_pos`` held
       off until reports back up; random traffic over 16 pairs with
       backpressure on ``o_pos``; a signal in the first cycle after a frame
       abort, a kill abort and a builder reject, on entries and exits; a
       second abort of one pair while risk holds off position updates, which
       keeps the pair pending until its first release is taken; a signal in
       the cycle after a bad frame end, on entries and exits, with the late
       outcome a frame abort or a risk reject, and a good frame end in
       between that keeps the pair pending; builder rejects and kill aborts
       before their frame end, whose releases wait for a good end and are
       dropped after a bad one; a report taken in the cycle of the take,
       dropped and counted, and the same report a cycle later, applied;
       OUT_SENT outcomes up to 40 cycles after the take, which change
       nothing; every dropped report counted on ``o_stat[3]`` against the
       model; a DECIDE event for every update, against the model; both ends
       of the cooldown bound to the cycle; baskets: all six orders of the
       three final reports, each after partial fills on every leg, with no
       leg, leg a, leg b or leg c refused, on entries and on their exits;
       legged baskets on leg b and on leg c at the tolerance and one lot
       past it, exactly hedged baskets and one with ``qty_c`` zero; a commit
       of new quantities while a basket is pending, with full fills and
       with fills in the new ratio; every outcome kind on basket entries and
       exits with three-leg releases; held basket releases after a good and
       a bad frame end; releases of four baskets and four pairs behind
       refused position updates; a drain exit of a basket; a pair and a
       basket held behind a release record, freed in the cycle of the
       release's last leg and deciding in that cycle; reports for leg 3 and
       for leg 2 on pairs; a pair's leg c quote and table fields, which its
       decision must not show; random traffic over eight pairs and eight
       baskets with backpressure on ``o_pos``
   * - ``make unit-risk``
     - every result and reason against the model at the cycle it appears;
       four pairs of one instrument crossing together (on leg a and on leg
       b) against a limit that one more lot would break; both legs on one
       instrument, on one side and on opposite sides; the gross case with
       ten pairs on twenty instruments, and again with quantities past
       sixteen bits; band edges with odd and even mids and on prices near a
       billion ticks; both token buckets, also with rates past eight bits,
       and four entries of one pair back to back; a commit between
       decisions, with the decision right behind it started on arrival and
       checked against the new global values; a commit token with a decision
       in the next cycle that the two banks judge differently on
       ``max_qty``, ``band``, ``gross_limit`` or the global rate, each way
       round, at an idle unit, queued behind a decision of the old bank, and
       right behind a bad frame end, queued and at an idle unit; position
       updates among decisions; a position update held behind a passed
       decision's two reservations on one of its slots, with a second
       decision on that slot, on either leg, two, three and four cycles
       behind the first;
       software reads and reloads; the accounting check; kill set and clear;
       the input queue; the ``info`` of every reject; a first copy at a
       position limit and at the gross limit that ends bad, its replay
       passing behind it and a third copy refused; bad frame ends after 1, 8
       and 512 passed groups (entries, exits with a zero leg, both legs on
       one slot), each followed in the next cycle by a replay that buys to
       its limit again, which must be answered two cycles after it arrives,
       and by 32 decisions at risk's full rate with none refused, with every
       slot of the frame against the model afterwards; position updates
       among the decisions of a frame that ends bad, and again on the
       voided slots among decisions; a good frame end with a decision right
       behind it and then a bad end; random rounds that end good or bad;
       every decision that arrives at an idle unit answered two cycles
       later; a RISK event a cycle after every result, and never two results
       in a cycle. Baskets: one that passes and each check failing on each
       leg alone (size too large, size zero, band, position limit); leg c of
       an exit held to size only; the reason order across legs; gross over
       three legs at the limit and one lot short; two legs on one slot for
       every two of the three legs and all three, on one side and on
       opposite sides, at the limit and one lot short, with one write per
       slot; one slot shared by two decisions in a row (basket then basket,
       basket then pair, pair then basket) on every leg of each, one to four
       cycles apart, at a limit that admits one; a decision and a token one,
       two and three cycles behind a basket and a pair, waiting as
       `Timing and initialisation`_ states; five baskets back to back; a bad
       frame of a basket, the replay right behind it passing and a third
       copy refused, binding on each leg and with two legs on one slot;
       random baskets and pairs on sixteen slots against the model; basket
       exits with shared slots among fills, releases and frame ends; a burst
       of baskets into the full queue. The engine's write cycle and the
       accounting kill two cycles later for an idle engine, behind a pair
       starting in ``u`` or ``u + 1``, a pair on one slot and a rejected
       pair; a replay whose S1 falls in a bad frame end's cycle ``e``,
       binding on gross and on position; a release written in ``e`` (no
       kill) and in ``e + 1`` (kill from ``e + 3``); software reads answered
       in ``e + 1`` and ``e + 2``. Reject chains of four pairs and of four
       baskets with the engine kept busy by updates, and again by software
       reads and reloads, every result two cycles after its arrival; the
       engine's write beside a pair's early start that stands (the pair
       rejected or passing) and behind a basket's early start; runs of
       passing pairs (also on one slot, and with a software read) whose
       engine cycles must equal those of the rule without early starts.
       Every reservation write is counted
       against one per slot of each passed decision in the model, and the
       three position copies are compared slot by slot
   * - ``make unit-builder``
     - every record byte against its own formatter, the legs of every group
       in order and a burst ending only on a group's last leg; bursts of
       several groups, good and bad frames; a burst with a group from every
       pair, and one with every other group a basket; kill at fourteen
       positions of a burst with groups queued, and at sixteen of a burst of
       baskets, which cuts basket groups after each of their three beats;
       random backpressure on every beat; mixed bursts of pairs and baskets
       with random backpressure, verdicts and kills; a basket's leg c held
       until the next group and until the frame end, good and bad; a basket,
       a pair and a basket back to back on a free port, one beat every
       cycle; the queue reject, with pairs and with baskets; the queue
       reject at its limit, six entries and the held port taking a beat with
       none leaving (rejected), then the head group starting in the arrival
       cycle (taken), then the port held again (rejected), each expected
       from the cycles the groups' first beats appear; the pair of every
       outcome against its decision's; every status pulse;
       the flush beat after reset, with a group in the first cycle after
       reset in mid-burst; no beat under kill but the aborting one;
       ``OUT_SENT`` only two or more cycles after the port took the last
       beat; ``o_sent_pairs`` in the cycle after every take of a good last
       beat, and ``o_sent_valid`` at no other time; the port held across 24 frames
       with groups, commits and frame ends behind an open burst; the
       ``info`` of every outcome;
       ORDER, BEAT and VERDICT events at their cycles
   * - ``make unit-decision``
     - latency from cycle 0 to the first beat through FSM, risk and builder,
       with the fourth lane deciding alone (frames of one to four messages,
       so most groups release a held beat), and with four pairs deciding on
       every message at the BBO message period; a round trip in which a
       session model fills every leg of sixteen entries and then of their
       exits, with the gross position checked after each; every trigger's
       five stage events, in order, each at its reference cycle; a frame
       whose first copy decides and ends bad, followed at once by its
       replayed copy, which must be sent, with the port free and with the
       port holding off the aborting beat; the same at a position limit with
       one group and at the gross limit with two, where the replay's first
       group must keep the latency target with the port free; an eight-group
       burst whose
       every leg is refused from the cycle after the take, last group first,
       with every pair ending in cooldown and no report counted as unmatched;
       for baskets, the fourth lane deciding alone as above, two baskets
       and two pairs and a basket deciding on every message at the BBO
       message period (on lanes that change from message to message, with
       every group's beats counted), a round trip over eight pairs and eight
       baskets, and the early refusals over a burst of four of each; a
       frame end and a commit token at risk's input in the cycle after the
       FSM, on risk's output two cycles later, and the commit pulse between

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - make target
   * - first beat, fourth lane alone, 60 messages
     - 20 (budget 19)
     - max 19, median 19
     - ``make unit-decision``
   * - first beat of a message, four groups every message, 32 messages
     - 20
     - max 16, median 16
     - ``make unit-decision``
   * - fourth group of a message, same run
     - reported only
     - max 22
     - ``make unit-decision``
   * - queue rejects at four groups every 8 cycles
     - none
     - none
     - ``make unit-decision``
   * - first beat, a basket on the fourth lane alone, 60 messages
     - 20 (budget 19)
     - max 19, median 19
     - ``make unit-decision``
   * - first beat of a message, two baskets every message, 32 messages
     - 20
     - max 18, median 17
     - ``make unit-decision``
   * - first beat of a message, two pairs and a basket every message, 32
       messages
     - 20
     - max 17, median 16
     - ``make unit-decision``
   * - last group of a message, same two runs
     - reported only
     - max 21 and 21
     - ``make unit-decision``
   * - queue rejects in those two runs
     - none
     - none
     - ``make unit-decision``
   * - first beat of a replay right behind its bad first copy, port free,
       one group at the position limit and two at the gross limit
     - 20
     - 18 and 17
     - ``make unit-decision``
   * - arrival to result, a decision that arrives at an idle unit, pair or
       basket
     - 2 cycles
     - 2 cycles for each of 1,819 decisions
     - ``make unit-risk``
   * - arrival to result, a decision that arrives one, two and three cycles
       behind a basket that started on arrival
     - 4, 3 and 2 cycles
     - 4, 3 and 2 cycles
     - ``make unit-risk``
   * - arrival to result, a decision that arrives in the cycle right behind
       a ``DK_COMMIT`` with risk's queue empty, also behind a bad frame end
       and a ``DK_COMMIT``
     - 2 cycles
     - 2 cycles for each of 17 decisions
     - ``make unit-risk``
   * - arrival to result, a replay in the cycle right behind a bad frame end
       after 1, 8 and 512 passed groups
     - 2 cycles (it starts on arrival)
     - 2 cycles for each
     - ``make unit-risk``
   * - queue rejects among 32 decisions at risk's full rate behind each of
       those frame ends
     - none
     - none
     - ``make unit-risk``

Timing of the units alone
~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit is synthesized and laid out alone with the unit constraints of
the layout (see *Layout*), which give each side of a boundary 45 % of the
period and the route between them 10 %. A path that enters a unit and
leaves it in the same cycle cannot meet them, so every output of the FSM,
risk and the builder that goes to another unit leaves from a register or a
RAM output (*Design overview*, Unit boundaries). The FSM takes its table
entries with the signal and registers them, and risk takes its limits,
bucket and global values inside the decision, so neither has a table read
port. The only input-to-output path left in the three units is
``i_init_done`` to ``o_rpt_ready`` in the FSM, which ends at a port of the
block and keeps the block's budget for it. ``make pnr-synth`` prints
``inout: PASS`` for all three, and their layouts are in *Layout*, Results.

Risk compares each leg's slot with the write port's slots and with the
other legs' slots and looks up its take-back flags in the decision's start
cycle, into registers, and the engine loads the record it would write next
into a register every cycle, so S1 only picks among registered values.
With baskets, ``make pnr-synth UNIT=ut_risk`` meets the clock with
+10.5 ps on the unit's latest path, from the engine's pending flag through
S1's write hit into leg a's reserved record, built from ripple carry
chains. Synthesis spends spare time on area once the clock is met, and its
estimate puts some 707 ps to spare on a build for speed. The unit has
61,830 cells and 22,499.9 um2, against 17,543.7 um2 for the two-leg RTL,
mostly the third copy's macros, and ``inout: PASS`` holds. The layout of
release 1.0 (*Layout*, Results) was not made again.

With baskets the builder alone synthesized with 17.4 ps to spare, in 22,638
cells with 5,996 registers (``make pnr-synth UNIT=ut_order_builder``), where
release 1.0's builder had 4.4 ps, 19,328 cells and 5,092 registers with the
same flow. The extra registers are the leg b record of a basket and the third
leg in the queue. The latest path started at ``i_dec`` and went through the
queue-head select into the pair's bit of ``open_pairs_r``. Since each member
keeps its pair and an entry that leaves in the arrival cycle frees its place,
the same target gives 1.8 ps to spare, 22,472 cells and 6,012 registers,
and ``inout: PASS``. The members are 164 bits wide, which still fits the
member FIFO's six 64-bit register-file macros (three side by side, two deep).
The latest path now runs from ``i_dec`` into the count of the result queue.
Synthesis closes such a unit at the clock and spends the rest on area, so
the small slack is no sign of a long path.

Known limits
~~~~~~~~~~~~

* The whole block is timed by ``make synth`` (see *Synthesis*). Risk's
  position engine and exposure sums are among the latest paths of the
  block there, on the path from the signal to the order port.
* Cooldowns and pending timeouts end within a window set by the scan, not at
  an exact cycle.
* The take-back keeps two flag registers per slot (2,048 in all) and widens
  each record by the two frame quantities (80 to 128 bits). The third RAM
  copy of the position store adds 16 macros to the 32 of the first two.
* Baskets at the full rate leave the update engine a write cycle only where
  two legs of a basket share a slot, so fills and releases wait behind a
  long run of baskets as they do behind pairs. A run of rejected baskets
  that start one a cycle keeps the engine from starting at all until it
  ends.
* A pair whose previous group's release record is still in use stays
  PENDING after its next group's outcome or bad frame end (see `Rejects
  and aborts`_), and signals in that time are ignored. That includes a
  pair whose two groups of one open frame were rejected by the builder or
  aborted by kill, which waits for the frame end.
* A group of a bad frame that risk rejects does not start a cooldown,
  because its pair was freed at the frame end, before the reject.
* Reports of one pair that reach the port back to back are processed nine
  cycles apart (see `Position updates and the report port`_). When a
  basket's three final reports arrive together, the last is processed 18
  cycles after the first, and the basket leaves PENDING for signals 27
  cycles after it, where a pair takes 9 and 18.
* The fault table has twenty-two rows in these units (19, 23, 24, 31, 39,
  40, 46 to 49, 51, 53 to 55 and 60 to 67), eight of them from the draw
  over the lines added since the previous draw (see *Planted faults*).
  Rows 20, 21 and 22 left the table because their lines are gone. Rows 60
  to 67 were drawn over risk's check stage (the entry, limit and band
  functions and S1's checks up to the pass). ``make unit-risk`` kills seven
  of them, and row 65, which runs S1's leg loop one past the last leg, only
  adds assignments past the end of the leg arrays and is proved equivalent
  by ``formal/mutants/prove.py 65``. The start-cycle compares, the engine's
  next write, the registered flags and risk's reservation writes have no
  row. Row 24 (the ID FIFO's ``head_fresh_r``) is proved equivalent by
  ``formal/mutants/prove.py 24``.
* ``make formal`` proves the order builder's bursts and sent pairs at a
  queue of four entries and four pairs, and the held-tag set of the
  builder and the log (see *Formal proofs*), but no property of the FSM
  and risk.
* ``make cov-top`` prints the block's total only. Read per file from its
  coverage data, one run with these units' RTL covered 867 of 878 line
  points and 360 of 370 branch points in ``rtl/decision``. Among the points
  the top-level suite leaves are the builder's queue reject, risk's gross
  and global-rate rejects, and a report that ends an exit leg with a
  partial fill. The unit testbenches check the first three. The top-level
  suite of that run did not yet have the replay test with the trigger early
  in the frame.
