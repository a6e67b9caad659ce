Top-level test plan
===================

The top-level testbench drives the whole block from its ports and checks it
against the transaction-level reference model. It is a plain SystemVerilog
module, ``tb_top``, with one bus-functional model per port group, an
invariant checker and a scoreboard. Each test is a task that brings the
block up over APB, plays a capture on the two feed lines and then drains.
``make test-top`` runs every test in its own simulator run and ``make
cov-top`` runs the same suite under Verilator for line and branch coverage.
One test runs with ``make tb-cases tb-run-NAME``, and its log is
``build/tb/NAME/sim.log``; ``TB_PLUSARGS=+DEBUG`` adds the model's pair
states and counters at the end.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - part
     - what it does
   * - feed driver (``ut_feed_bfm``, one per line)
     - plays the frames of a capture. Each frame has an earliest start cycle,
       so a capture sets the A/B skew per frame, and a test can add a skew
       to a whole line. Frames go out back to back,
       with random valid gaps at a set rate, or paced at exactly the 10GbE
       line rate (3,125 words per 3,600 cycles, 20 bytes between frames).
       The word cycles are fixed when the frame is scheduled, two frames
       ahead of the port, so the model gets each frame before its first
       word. Outside a frame the data, keep, last and err inputs carry
       random values.
   * - session engine (``ut_session_bfm``)
     - holds ``i_ord_ready`` high, random or at a set level, and collects
       beats into bursts, and each burst into groups at every leg a
       record, so a group is two records (a pair) or three (a basket). A
       burst's orders become live only at its last
       beat, and an aborted burst is dropped whole. Each live group gets
       reports on every leg after a set latency by a policy: full fills in
       any leg order, a rejected leg, partial fills, or short final fills.
       A policy can come from a queue of its own for one entry, and a plan
       gives the leg order and each leg's outcome. It keeps
       the positions that its fills produce. In its early mode it reports
       on every group of a burst from the cycle after the take of the
       burst's last beat, groups in random order and one report a cycle. It
       fills or refuses entries at random and fills exits, leaves an empty
       leg unreported, and 400 cycles later sends two reports whose order IDs
       are not outstanding. These choices come from the simulator's random
       stream, or from a generator of its own (xorshift) when the test gives
       it a seed, so that every simulator makes the same ones. A test can
       also raise ``i_ord_ready`` in chosen cycles only. A capture can set
       the report latency, spacing and jitter (``report_latency``,
       ``report_spacing``, ``report_jitter``), and the engine counts the
       cycles in which a report waits on the port with ``o_rpt_ready`` low.
   * - APB master (``ut_apb_bfm``)
     - one transfer at a time, with random ``pprot`` and, on reads, random
       ``pwdata`` and ``pstrb``
   * - scoreboard (``ut_tb_scoreboard``)
     - runs the reference model beside the design. Every frame, every APB
       access, every report and ``i_ord_ready`` in every cycle go to the
       model with their port cycles, so the model knows which groups a kill
       finds queued behind a stalled port and when each sent burst's last
       beat is taken. A
       frame cut by a reset reaches the model as the words that arrive after
       the reset, as the ports see them. Every burst the design sends, the
       reset flush included, must equal the model's burst for the same
       packet beat for beat, with the same abort flag, and bursts pair up in
       port order. A burst the model marks as cut by the kill switch must
       hold exactly the record beats the model loaded before its zero beat. Every APB read whose value the model knows is
       compared too. At the end of each test every counter is read, the
       position of every configured slot must equal both the model's and the
       session engine's, and its open buy and sell quantities the model's.
   * - decision-log reader (``ut_tb_log``)
     - takes the log stream with ``i_log_tready`` low half the time at
       random (or held, in the log tests), rebuilds each record from its
       eight beats and checks it against the model's (see `Decision log`_)
   * - invariants (``ut_tb_invariants``)
     - the checks listed below, in every test
   * - captures (``dv/tests/cases/top_cases.py``)
     - builds every test's frames with scapy from fixed seeds, at test time,
       into the build folder. A capture file holds the scenario's
       configuration (lines, groups, instruments, limits, pairs and fan-out)
       and the frames of both lines, and a pcap of each line is written
       beside it.

Reference model
---------------

The model (``ut_ref_model`` in ``ut_ref_pkg``) takes every input with the
port cycle in which it was seen and handles inputs in cycle order. The
scoreboard drives it as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - call
     - when and what
   * - ``reset(cycle)``
     - when reset starts, with the first cycle of ``i_rst_n`` high. Frames
       already given that start after it stay queued, and the flush burst is
       queued. A frame cut by the reset is given again as its tail, from the
       first valid word after the reset.
   * - ``init_done(cycle)``
     - with the cycle of the ``STATUS`` read that first saw ``INIT_DONE``.
       Without it the walks are taken as done 2,048 cycles after reset.
   * - ``feed_frame(frame)``
     - no later than the frame's first word, with the word cycles it will
       have. A driver that knows a frame only at its end calls
       ``feed_start(line, cycle)`` at the first word instead.
   * - ``apb_write``, ``apb_read``
     - in the access's ``pready`` cycle. A write returns the expected
       ``pslverr``, a read returns 1 when the value is known.
   * - ``report(rpt, cycle)``, ``ord_ready(cycle, ready)``
     - each report in its handshake cycle, and ``i_ord_ready`` in every
       cycle out of reset
   * - ``advance(cycle)``
     - every cycle. It handles the inputs stamped four cycles before the
       given one, so that an access given in its ``pready`` cycle after the
       scoreboard's own call is still handled in order.
   * - ``pop_burst``, ``pop_decision``, ``pop_warning``
     - every cycle: bursts in port order, every decision with its outcome,
       and the inputs whose outcome depends on timing the specification
       leaves open (a signal within 24 cycles of its pair's outcome, a risk
       result within four cycles of a kill that a legged pair, a pending
       timeout or risk's accounting check set, a frame near the walk's end)
   * - ``take_log``, ``message_tag``, ``message_epoch``
     - the records made since reset with their outcome cycles, and each
       message's tag, lanes and epoch
   * - ``set_counter``, ``mon_trip``, ``log_level_reached``
     - what the model cannot count itself: ``ST_LOG_OVERFLOW`` from the
       reader the test holds, ``ST_MONITOR_TRIPS`` and the kill from a trip a
       test provokes, and ``IRQ_LOG_LEVEL``

The model predicts the kill switch itself. A burst open when kill rises
ends killed and aborted in the first cycle the port register is free, after
the record beats loaded until then, and the scoreboard compares the design's
beats before the kill's zero beat with exactly those. A basket's group can
be cut after its leg a or its leg b. A pair freed by an outcome takes
signals again from the cycle that *Decision, risk and order builder*
(Rejects and aborts) gives, two cycles after a risk reject and one after a
builder outcome. Reads the model cannot know are left unknown: ``MON_NOW``,
``LOG_FILL``, ``COMMIT_STATUS``, ``EPOCH`` and ``STATUS`` for 400 cycles
after a commit, command results for a while after each command, and
``DRAINED`` for 24 cycles after a pair leaves ``PENDING``. It does not
model outcomes lost to a full monitor queue. The timing it assumes where
the documents give none is in the parameters at the top of
``ut_ref_model.svh``.

Each pair-table entry is a pair or a basket, as its ``BASKET`` bit in the
basket window says, and the model reads and writes that window with the
entry's banks and flags. A BBO reaches an entry once, with a mask of every
leg whose slot it names, so two legs on one instrument take one update and
one sample. The estimator samples only when every leg of the entry is
valid, with ``s = m_a - r(beta_b * m_b) - r(beta_c * m_c)`` as *Spread estimator arithmetic* gives it, and a change of
generation clears all three valid bits with the seeded bit. A basket's group
is three records in leg order. Leg c takes its side from the sign of
``beta_c`` as leg b does from ``beta``, risk checks every leg and counts
together the legs that share a slot and side, and the group stays pending
until all three legs have a final report. The legged test compares legs b
and c each with leg a, using the quantities kept with the group. A basket
occupies risk for three cycles and a pair for two, and a release takes the
report pipe one cycle a leg. ``ewma_check.py`` replays the model's
estimator against its own float64 and integer versions for pairs and
baskets (``make unit-refmodel``), with the mean within 2^-8 tick and the
variance within 1% at every k from 2 to 16 for both.

Every run starts the design from a random state (the simulator's two-state
random start on ``ut_t2t_top``) with assertions on and a fixed seed. A cycle
watchdog ends a run that goes past three million cycles as a failure.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - invariant
     - how it is checked
   * - every order traces to one unique, in-order message
     - the packet sequence and message index of every record must name a
       BBO message that had reached the port before the beat. No two
       unaborted groups name the same message and pair, unaborted bursts
       follow in increasing packet sequence, and groups of one burst in
       message order. Order IDs are unique since reset and carry their pair.
       Every beat of a burst carries the same sequence and frame ID, and the
       records of a group, two for a pair and three for a basket, come in
       leg order and agree.
   * - every order from a bad frame is aborted
     - an unaborted burst must end after a good copy of its packet has ended
       on one of the lines
   * - positions never exceed limits
     - after every fill the session engine's position in each instrument is
       within that instrument's limit, and the sum of the absolute positions
       within the gross limit
   * - every decision uses one epoch
     - the record's epoch must be one that the test committed, no commit
       that had finished before the message's first word may be newer than
       it, and it must be the model's epoch for that message. Entries must
       carry the leg sizes of their own epoch, which tests change with every
       commit, and an entry has three legs exactly when its epoch makes the
       pair a basket, with leg c's size of that epoch. In ``commit_random`` a group's epoch must also not be older
       than a commit written two or more message starts before its message
       (four cycles allowed for the pipeline).
   * - no beat after kill except the aborting one
     - while ``o_kill`` is high, the only beat accepted is one aborting
       last beat, except for a beat already on the port when kill rose
   * - ``o_kill`` follows every ``KILL`` write
     - a write that completes in cycle ``w`` changes ``o_kill`` from ``w + 1``
       and not before, as the model assumes for the log's order; each test
       prints how many writes were held to it
   * - port protocol
     - a held order beat does not change, abort comes only with last, the
       first burst to end after every reset ends with the flush beat (zero
       data, last and abort) and holds no beat from after the reset,
       ``o_rpt_ready`` is low, no order beat is offered and no APB transfer
       completes in reset (a registered output may still show its old value
       in the first reset cycle, which is noted in the log; that cycle is the
       one whose clock edge is the first seen with reset low, also at the
       start of the run). A held log beat
       does not change, ``o_log_tlast`` comes on beat 7 of each record and
       on no other, and ``o_log_tvalid`` is low in reset

Decision log
------------

The model writes one record for every outcome it predicts: a risk reject
at its result cycle, and each builder outcome, with the message tag it
counted for the message and the trigger's fan-out lane. The model hands
out tags as *Interface specification*, Decision log, Message tags, gives
them, skipping a tag that a decision holds from risk's pass until the log
takes its outcome. Its holds end within a few cycles of the design's, so a
tag given within four cycles of the end of its last hold raises a warning.
Records are expected in the order of their outcome
cycles, a risk reject first in a tie. The model times a burst's end by
when its last beat is loaded, so the testbench places the builder's
outcomes from what it saw at the port: the members of a sent burst two
cycles after the port took the burst's last beat and one a cycle, in their
order in the design's burst, and those of an aborted burst a cycle after the
port first offered the aborting beat. The builder reports one outcome a
cycle, queue rejects first, then kill rejects, then members, so a reject in
a member's cycle moves the members that remain on by a cycle.

The model follows the cycles of the outcomes that depend on the kill switch
and on risk's input queue, so the records are compared in order with no
allowance, and any record read out of its place fails the test. The kill
switch is kept as a list of changes, each with the first cycle in which
``o_kill`` has its new value. A ``KILL`` write that completes in cycle ``w``
changes it from ``w + 1`` (the strobe acts in the completion cycle and
``o_kill`` is a register), and a monitor trip from the cycle the testbench
saw ``o_kill`` rise. Risk rejects a decision for kill when ``o_kill`` is
high in the cycle before its result. The builder model runs cycle by cycle
and reads ``o_kill`` in the cycle it loads a beat. While kill is set, an open
burst ends with an aborting beat loaded in the first cycle the port register
is free (empty, or its beat taken in that cycle), and once no burst is open
the queue loses one entry a cycle from the next cycle on. A decision removed
in cycle ``u`` is a kill reject on ``o_out`` in ``u + 1``, and a builder queue
reject arriving in ``u`` takes that slot, so the removal waits a cycle. A
risk queue reject leaves in the first cycle after its arrival that carries
no checked result and no earlier queue reject. The model counts the
entries still in risk's queue at the end of the arrival cycle, decisions
and tokens (frame ends and commits) alike, so one that starts in that
cycle has freed its entry. Risk and the engine are modelled a cycle at a
time. A decision at the head starts when no decision is in S1 and no
passed basket presents its result, and starts early whenever one is in S1,
whatever the engine does. The early start stands when the
decision ahead presents a reject in the next cycle, and its entry frees
then. Otherwise it is dropped and the decision starts again as before. A
token starts in order in any cycle but one with a basket in S1, and never
early. ``make unit-refmodel`` checks the early-start example of *Decision,
risk and order builder* (Timing and initialisation) and its variants at the
cycles the text gives, the queue rejects behind passing pairs, and sixteen
rejected pairs that start one a cycle with no queue reject. It runs the
same four pairs with the engine kept busy by four updates, and four
rejected baskets behind which the engine waits, and the results stay two
cycles after each arrival. The builder's queue
reject counts its entries the same way, and a head that loads its first
beat, is taken as a frame end or is removed for kill in the arrival cycle
does not count.
``basket_backlog`` reaches 12 risk queue rejects and
``kill_mid_burst`` four kill rejects and six kill aborts, all in exact
order. A legged pair sets ``o_kill`` from ``s + 10``, where ``s`` is the
cycle in which the report pipe processed the group's last final report,
when ``KILL_ON_LEGGED`` was set in ``s + 8`` (a write takes effect in its
completion cycle). A pending timeout sets it from two cycles after the scan
visit that judges it, and risk's accounting check from two cycles after the
engine's write. The model's engine starts a position update taken on
``i_pos`` in cycle ``u`` in the first cycle from ``u + 1`` on in which it
holds no other update, no decision starts normally and no basket starts
early. It writes the update in the first later cycle that carries no
reservation write, except that it never writes in the S1 cycle of a pair
that started early beside it and stood, so an idle engine writes in
``u + 2``. Software reads and reloads, which take the engine first in the
design, are left out of the model's engine. A bad frame's reservations are
taken back as its frame end leaves risk in cycle ``e``. Checks with S1 in
``e`` or later see them gone, an engine write in ``e`` is still judged with
them, and the take-back never sets the kill switch. Every kill source thus
has its stated cycle. ``make unit-refmodel`` checks the legged kill with
``KILL_ON_LEGGED`` cleared in ``s + 8`` and in ``s + 9``, and the accounting
kill from ``u + 4``, ``u + 5`` after a normal decision start in ``u + 1`` and
``u + 6`` with a reservation write in ``u + 2`` as well. With real decisions
around the update it checks each case of the accounting kill's timing in
*Kill switch* and the engine example of Timing and initialisation, where a
pair that starts early in ``u + 1`` beside the engine and stands delays the
write to ``u + 3`` when it is rejected and to ``u + 5`` when it passes,
and a basket in its place keeps the engine out until ``u + 2``. It also
checks a release
written in the take-back's cycle ``e`` and in ``e + 1``, of which only the
second finds too little open quantity. Two readings are the model's own where the specification is
silent: a frame end that passes the queue without a beat under kill takes
its cycle like a removal, and a decision that arrives at an empty queue
with kill set is removed in its arrival cycle.

At the end of every test the reader waits for the stream to go quiet and
then compares every record read with the model's, field by field (serial,
packet, message, pair, legs, epoch, action, outcome, reason, tag, lane, order ID,
frame ID and the reserved bits). The records read must be the model's with
at most one run of records missing, the ones a full ring discarded, and
that count must be what the test expects (zero except in ``log_overflow``)
and what ``ST_LOG_OVERFLOW`` reads. ``LOG_FILL`` must then read zero. A
reset ends a run of records early, so the records read before it must only
be a prefix of the model's.

The timestamps of each record are checked against the ports as *Interface
specification*, Decision log, Timestamps against the ports, gives them:

* every stage up to risk is reached, the stages from the field on come in
  time order, a risk reject reaches no builder stage, a builder outcome
  reaches the verdict, a builder queue reject reaches neither order nor
  first beat, and a group that reached the port reaches both;
* the first-beat stage is reached exactly when the testbench saw the
  group's first beat taken, and ``ts_base + d_beat`` is that cycle counted
  from the first cycle after reset;
* for a group on a live copy with the port ready, ``d_beat - d_field`` is
  the latency the testbench measured, and ``ts_base`` is the port cycle of
  the last byte of the message's header word. After a commit under traffic
  the arbiter's skid may hold both a cycle later, which is counted. A
  message whose ``FIELD`` stamp is the one held a cycle is marked, and its
  first group counts as held by the skid in the latency figures.

The reader also compares each record's decide stage with the cycle in which
the model has the FSM put the decision out, and prints the count and every
record that differs. This measures the model's own timing and fails
nothing, because the latency from the book to the FSM is the design's. The
model lets an update wait behind every valid fan-out lane ahead of it,
forwarded or not, because the book reads one valid lane's leg entry a cycle
(*Instrument lookup and book*). Run over the 64 tests of ``TB_TESTS`` with
``make tb-run-NAME``, all 10,408 records agreed.

Integrity monitor and counters
------------------------------

Every test runs with the monitor at its reset values, which the model takes
from *Integrity monitor*, Reset values, and compares with every read of a
map row or window. At the end of every test the testbench reads
``MON_CAUSE``, both cause timestamps, ``MON_CTRL``, every map row and
window, ``LOG_CTRL``, ``LOG_LEVEL``, every counter from 0 to 43, the
lost-packet counter and every per-line drop counter, and compares each with
the model's value. The cause must be zero and so must the trip counter,
except in the monitor tests, where the expected trips are stated below.
Long frames count per line from the model's parser, log records from the
model's outcomes, and log overflow as above.

Latency
-------

For every group of an unaborted burst, the testbench takes the cycles from
the port cycle that carried its message's decisive ask price byte (on a good
copy of the packet) to the group's first beat, when ``i_ord_ready`` was high
throughout. The first group of a message is its first group on the port, so
the first order beat of each message that sends one is measured, whatever
risk rejected ahead of it. A message whose first group on the port came
while ``i_ord_ready`` was low gives no first sample, and its later groups
count as later groups. The first group of a message and the later groups of
the same message are counted apart, and so are orders from a replayed standby copy,
because those wait for the failed frame's end. A good copy counts as
replayed when its first word came before a bad copy of the packet had
ended, so that it was captured while the bad copy was forwarded, or when
the test made it wait behind the replay of the packet before
(``replay_slot_taken``). A good copy that starts after every bad copy has ended is forwarded live and counts
with the others, as the frame right behind a bad frame does. ``make
test-top`` prints the maximum and the median of each over every test, and
again for pair groups and basket groups apart. A first group also counts
as behind a long message when the message before it in the packet sent
groups of more than eight beats in all, which the port cannot send within
that message's eight cycles. A first group counts as held by the skid when
the decision log shows its message's decisive field a cycle late (see
`Decision log`_), which happens when a commit token went in ahead of the
message and the words up to the decisive one came back to back. ``make
test-top`` prints both kinds apart (``behind_long`` and ``skid``). The
target of 20 cycles for the first group is checked in ``latency``,
``latency_mixed``, ``latency_weighted``, ``multi_trigger``,
``reject_early_start``, ``reject_engine_busy``, ``reject_engine_apb`` and the three ``behind_bad`` tests, for pairs and baskets alike, for first groups behind
a long message and for first groups held by the skid. ``latency_skid_long``
checks it where the two meet and misses it (see `Known issues`_).

The samples come from these frame layouts. ``latency`` has untagged and
tagged frames with none, one or ten IP option words, and the trigger first,
in the middle or last in its frame, on each fan-out lane. ``multi_trigger``
has five triggers in one maximum-size frame. The ``behind_bad`` tests put a
good frame on line A 5 idle words after a frame that failed FCS on the same
line. That is 20 bytes, the Ethernet minimum of a 12-byte gap and an 8-byte
preamble, and no capture uses a shorter gap between frames. Both frames are
untagged, tagged, untagged with one IP option word, or tagged with four, one
layout a round, so the next decisive byte comes 26, 27, 27 and 31 cycles
after the bad frame's last word. The bad frame's passed groups come from its
last messages, so that its decisions are still in risk when its end arrives.
The other tests add the layouts of their own captures.

The largest number of groups that one frame can pass is 180. A frame at the
Ethernet maximum (1,518 bytes, 1,522 tagged) loses 62 bytes to the
Ethernet, IPv4 and UDP headers, the packet header and the FCS (66 tagged),
which leaves 1,456 bytes, or 45 BBO messages of 32 bytes. Up to four IP
option words still leave room for all 45. Each BBO message updates at most
four pairs, so a frame makes at most 180 decisions. They arrive four every
8 cycles, which is exactly risk's rate of one start every second cycle, and
with the port ready the builder sends one group every second cycle, so
neither queue fills and all 180 can pass. A builder queue reject, with the
port held, frees its pair before the frame ends, but a new decision still
needs a pair update of its own, so the bound stays at 180.

.. list-table:: Latency measured by ``make test-top`` (cycles)
   :header-rows: 1

   * - groups
     - samples
     - maximum
     - median
   * - first group of a message
     - 3,714
     - 20
     - 17
   * - later groups of the same message
     - 1,607
     - 22
     - 19
   * - orders from a replayed standby copy
     - 22
     - 200
     - 188

These figures are from ``make test-top`` on commit 1f3a13a, all 50 tests.
Copies forwarded live behind a bad copy count with the first groups, not
as replays (in ``fcs_after_start`` and ``commit_bad_frame`` line B's copy
starts after A's bad copy has ended). The ``behind_bad`` tests print the
group right behind each bad frame on its own:

.. list-table:: First group of the message right behind a bad frame (cycles)
   :header-rows: 1

   * - test
     - groups the bad frame passed
     - first group of the next frame
     - decisions rejected with ``REJ_RISK_QUEUE``
   * - ``behind_bad_1``
     - 1
     - 15 in every round
     - none
   * - ``behind_bad_8``
     - 8
     - 15 in every round
     - none
   * - ``behind_bad_max``
     - 180
     - 15 in every round
     - none

Before risk took a bad frame's reservations back in one step, the same
tests gave 15, 17 to 15, and 361 to 356 cycles, with 26 of 32 decisions a
round rejected with ``REJ_RISK_QUEUE`` in ``behind_bad_max``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - test
     - stimulus
     - cover points
   * - ``main_path``
     - six instruments in four pairs (one with a negative and one with a
       1.5 hedge ratio), both lines 20 cycles apart with random gaps, tagged
       and untagged frames, IP options, both filter groups, trades, status
       and heartbeats, frames for a group outside the filter and for another
       UDP port, an old packet delivered again on one line, entries and exits
       filled in full
     - a good burst, an exit
   * - ``tie_fcs``
     - both lines deliver every trigger packet in the same cycle, A's copy
       with a bad FCS
     - an aborted burst, the same packet sent good afterwards
   * - ``skew_loss``
     - B 150 cycles behind A, triggers lost on A then on B
     - orders from packets that only A, and only B, delivered
   * - ``loss_both``
     - a packet lost on both lines with a 600-cycle window, triggers before
       and after it, and a later packet that arrives before its predecessor
       on both lines
     - the gap window expires
   * - ``multi_trigger``
     - five triggering messages in one maximum-size frame, one of them
       reaching four pairs
     - a burst of several groups, a message with several groups, latency
       target
   * - ``fcs_after_start``
     - four entries early in a long frame whose A copy fails FCS and whose B
       copy comes 400 cycles later; then a packet with a MAC error on A and
       a corrupt payload on B
     - an aborted burst of several groups, aborted more than 100 cycles
       after its first beat
   * - ``bad_end_ask_pair``
     - instrument X in four pairs on fan-out lanes 0 to 3, leg b of pair k
       on Y_k. In two rounds line A's copy of a packet holds a status
       message that opens Y_3 and a BBO on X that crosses every pair, and
       ends one word after the word that completes the BBO's ask price, so
       the frame end follows the ask's field by one cycle. Line B's good
       copy comes 400 cycles later.
     - in the first round, a record of every entry aborted with line A's
       copy (checked on its own, beside the model's log)
   * - ``bad_end_ask_basket``
     - as ``bad_end_ask_pair`` with entry 3 a basket whose leg c is on an
       instrument of its own, which the status message opens
     - as ``bad_end_ask_pair``
   * - ``bad_end_ask_status``
     - as ``bad_end_ask_pair`` with X halted before the first round and the
       status message opening X itself
     - as ``bad_end_ask_pair``
   * - ``stale_leg``
     - an update on an instrument in three pairs, where one other leg has
       lost a side and one is crossed
     - a message on which only the pair with the fresh leg trades
   * - ``four_pairs_limit``
     - one instrument in four pairs crosses them all at once, with a limit
       of 25 lots against 10-lot legs
     - a position reject, a message with several groups
   * - ``reports``
     - one pair entering and exiting six times while the session engine
       answers with a rejected leg, partial fills, short fills and either leg
       first
     - every policy used, an exit, an exit of a legged pair with one leg
       empty
   * - ``kill_mid_burst``
     - five entries in one frame: the port stalls after the first beat and
       kill is set with groups queued; later, with the port running, kill is
       set while the last group's leg b is held for the frame's end
     - kill while a beat waits, two kill aborts, a burst cut inside a group
   * - ``backpressure``
     - ``i_ord_ready`` low 60% of cycles at random, several groups a frame,
       line B held 37 cycles behind A by its driver, reports after 40 to
       100 cycles
     - a burst of several groups
   * - ``line_rate``
     - 24 maximum-size frames of back-to-back BBO messages at line rate on
       both lines, 128 instruments each in four pairs
     - no packet, fan-out, estimator, risk-queue or builder-queue drop, and
       every packet forwarded
   * - ``commit_decisive``
     - a COMMIT write that completes from eight cycles before to four after
       each trigger's decisive byte, changing the pair's size
     - a commit inside the decisive message
   * - ``commit_random``
     - 10,000 commits of random sizes and thresholds, back to back, under
       1,330 maximum-size frames at line rate on both lines, 32 instruments
       each in four pairs
     - all 10,000 commits made while traffic runs
   * - ``commit_random_seed21``
     - ``commit_random`` under the simulator's seed 21, in which 24 reports
       of twelve groups reach the port one a cycle and fill the report
       pipe's queue to risk, and pair 38 ends its group a few cycles before
       its exit signal
     - as ``commit_random``
   * - ``reset_traffic``
     - reset for 600 cycles in the middle of frames on both lines while a
       burst is open at the session engine, then a new bring-up while
       traffic goes on
     - the flush beat ends the open burst, bursts after the reset
   * - ``reset_after``
     - in the first cycle after reset ends a frame starts on each line, an
       APB read starts, a report is presented and ``i_ord_ready`` toggles
     - the accesses in that cycle
   * - ``apb_reset_hold``
     - a write of 0x1234 to ``GAP_WINDOW`` and a read of ``ID``, each with
       ``i_rst_n`` low from the cycle after its first access cycle, for one
       to four cycles. The master holds ``psel`` and ``penable`` through
       the reset, as a bridge outside the block's reset does. Each transfer
       must complete after the reset, and the write must then read back.
       After each reset ``o_kill`` must be high and the walks must end, and
       the capture of ``main_path`` follows a new bring-up.
     - each transfer completing after its reset, for every length
   * - ``drain_commit``
     - a hedge-ratio change of a pair that holds a position (its exit
       threshold is zero, so it never exits on its own) is committed before
       and after the pair is drained
     - the refused commit, DRAINED clear while the entry is held, the drain
       exit, DRAINED set after it, the accepted commit
   * - ``apb_errors``
     - writes to unmapped, misaligned, read-only and active-bank addresses,
       illegal K, VLAN mode and lookup operation, a write without every
       strobe, and a read of an unmapped address, then traffic
     - every response compared with the model's
   * - ``status_irq``
     - KILL set and cleared over APB, a commit, with the KILL and
       COMMIT_DONE interrupts enabled and cleared in turn, then traffic
     - ``o_irq`` high and low, each time equal to the enabled status bits;
       ``o_kill`` following the writes
   * - ``table_updates``
     - under traffic, an instrument that is no longer quoted is deleted, and
       two new instruments, their fan-out entries, limits and a pair on them
       are added and committed; later quotes of the deleted instrument miss
     - the delete, both inserts, orders from the new pair
   * - ``lookup_churn``
     - 1,024 random instrument IDs on slots 0 to 1,023, then 1,500
       replacements, one every 400 cycles, each deleting the ID of a random
       slot from 16 up and inserting a new random ID there. Every command
       must end with ``LKR_OK``, as the table never holds more than 1,024
       keys. Frames of six BBOs every 500 cycles quote instruments that no
       replacement touches from 50 cycles before the frame to 200 after it,
       so every lookup must hit and the miss counter must stay at zero.
     - every replacement made
   * - ``latency``
     - one instrument in four pairs. Status messages leave one pair
       tradable at a time, so the deciding pair takes each fan-out lane in
       turn, in four frame layouts (untagged, tagged, one and ten option
       words) with the trigger first, in the middle and last in the frame.
     - latency target
   * - ``commit_bad_frame``
     - the ``fcs_after_start`` capture with every pair's size changed and
       committed by a ``COMMIT`` write that completes halfway through the
       frame whose A copy fails FCS. The commit must take effect, and every
       group from B's replayed copy must carry the new epoch.
     - the commit done inside the bad frame, the A copy's burst aborted,
       groups from the replayed copy
   * - ``drain_pending``
     - the ``drain_commit`` capture with every report held back by the
       session engine. Pair 0's drain is requested after its entry group is
       sent, and the reports are then let through. Every DRAINED read that
       shows the pair drained must find it FLAT or in COOLDOWN in the model
       with no live order at the session engine. A hedge-ratio change is
       committed once it drains.
     - DRAINED clear ten times while the reports are held and again while
       the drain exit is open, DRAINED set afterwards, the structural commit
       accepted, a drain exit
   * - ``k_beta_change``
     - the ``main_path`` capture with pair 2's k raised by two after the
       first burst, and its hedge ratio lowered by 0.5 once it has decided
       twice under the new k and drained, which reseeds it
     - decisions of pair 2 under the k epoch and under the hedge-ratio epoch
   * - ``tie_fcs_early``
     - as ``tie_fcs``, with the trigger as the first message of a 21-message
       frame, so that B's replayed copy reaches the pairs just after A's
       copy ended bad. B's copy must decide as a first good copy would.
     - every trigger packet aborted once and then sent from the replay
   * - ``long_frames``
     - six trigger frames on both lines, each on a pair of its own: at the
       Ethernet maximum (1,518 bytes untagged, 1,522 tagged), one word over
       each, and far over (1,982 untagged, 2,314 tagged), with the trigger
       as the third message
     - every over-long frame's burst aborted, both maximum-size frames
       sent, each line's long-frame counter equal to the frames the capture
       marks as long
   * - ``abort_causes``
     - five trigger frames on both lines, the trigger first, each turning
       bad after it: truncated (FCS still good), UDP length one word too
       long, message count one too high, a MAC error on A with a bad FCS on
       B, and a bad FCS on both. B's copy is still arriving when A's ends,
       so it is replayed and then withdrawn in turn.
     - an abort for each kind, and a second abort from the withdrawn
       replay of every packet
   * - ``log_overflow``
     - 200 maximum-size frames at line rate on 32 instruments with
       ``i_log_tready`` held low until the traffic is over, then read at
       random. The first record starts on the port at once and stays, the
       ring keeps the newest 256 of the rest, and the others are discarded.
     - the ring overflowed (512 records, 255 discarded)
   * - ``log_reset``
     - the ``reset_traffic`` capture with the log held until a record is
       waiting, three of its beats taken, and reset for 600 cycles. The
       reader is ready in the first cycle after reset, and no record may
       appear for 16 cycles.
     - a record cut by the reset, the reader ready in the first cycle
   * - ``log_disable``
     - the ``main_path`` capture with ``LOG_CTRL.ENABLE`` cleared after the
       third burst and set again after the sixth. Outcomes in that time
       write no record and take no serial, so the serials read stay
       without gaps and four of the ten decisions have no record.
     - decisions made while the log was disabled
   * - ``mon_late``, ``mon_early``, ``mon_map``, ``mon_beat_start``
     - the ``monitor`` capture: six rounds 6,000 cycles apart, each one
       trigger on an instrument that is leg a of two pairs of its own, on
       fan-out lanes 1 and 2, so that the cause's lane is not zero. In
       round 1 the stage is programmed just inside what the unit documents
       give, and must not trip: COMPARE's ``MAX`` at 8 (``mon_late``) and
       its ``MIN`` at 8 (``mon_early``), since COMPARE comes eight cycles
       after ESTIMATE, and BEAT's ``MAX`` at 1 (``mon_beat_start``), since
       the first beat is taken a cycle after the group leaves the queue. In
       round 2 it is just outside (7, 9 and 0), or ORDER's map row loses
       RISK (``mon_map``). The monitor must trip on the trigger's first
       event at the stage: the latched kind, stage, tag and lane are the
       ones the spec and the model give, the two timestamps are eight cycles
       apart for COMPARE, the BEAT cause carries the cycle the testbench saw
       the first beat taken and the ORDER cause the cycle before, ``o_kill``
       rises 10 to 18 cycles after the event, ``IRQ_STATUS.MONITOR`` is set,
       and the burst ends with the kill's abort beat. The reset value is restored, the cause and kill
       cleared, and the rest runs clean. The trip counter must equal the
       trigger's lanes for COMPARE and its groups on the port for ORDER and
       BEAT.
     - no trip inside the window, the trip, the burst cut by kill
   * - ``mon_disabled``
     - the ``monitor`` capture with ``MON_CTRL.ENABLE`` cleared and
       COMPARE's ``MAX`` at 7 throughout. Nothing may trip, the cause and
       trip counter stay zero, and every log record still carries its
       stages.
     - records read with no trip
   * - ``hold_long``
     - 80 maximum-size frames at line rate on both lines, 16 instruments each
       in four pairs, about one moving quote in 40 messages. After three
       bursts the session engine holds ``i_ord_ready`` low for 8,300 cycles,
       three times, 1,500 cycles apart, so held groups outlive a turn of the
       monitor's 128 tags. The monitor runs at its reset values. No kill may
       rise, the cause and the trip counter stay zero, and every burst and
       record must be the model's. The builder rejects the decisions made
       during a hold, and their releases queue up in the report pipe at the
       frame ends.
     - a beat waiting at the end of each hold (``hold_with_beat_waiting``),
       decisions made during each hold, a release that waits for the pipe
       longer than one pair's hold (``release_backlog``), no kill
   * - ``reports_early``
     - five pairs, each entering on one message of a frame and exiting on a
       later one, four rounds, with the session engine in its early mode:
       every group is filled or refused from the cycle after the take of
       its burst's last beat. Positions, open quantities, ``DRAINED`` with
       every pair's drain requested at the end, and counter 43 must be the
       model's.
     - a report on the third or a later group of a burst taken in the cycle
       after the take, reports for orders not outstanding counted, pairs
       in position and flat at the end, exits
   * - ``replay_at_limit``
     - one pair whose entries take both legs exactly to their limits of 10
       lots, three rounds. Line A's copy of each entry trigger fails FCS and
       B's copy, captured in the same cycle, is replayed at once. The
       replayed entry must be sent as a first good copy's would be.
     - every replayed entry sent at the limit (``replay_sent_at_limit``)
   * - ``release_wait``
     - one pair, two rounds. The port is held from before a trigger packet
       whose copies both turn bad (A by FCS, B's replay withdrawn) until
       after the next trigger. The first group waits on the port for its
       outcome while the replay's group ends bad, so the pair's next
       decision would need the first group's release record, and the pair
       must stay pending (*Decision, risk and order builder*, Rejects and
       aborts). The next trigger must decide nothing.
     - a group held on the port each round, an entry refused while the pair
       waits (``entry_refused_waiting``)
   * - ``release_wait_filler``
     - ``release_wait`` with trades and status messages instead of
       heartbeats behind each trigger, so the withdrawn replay also carries
       lookups and status changes that must leave no trace
     - as ``release_wait``
   * - ``behind_bad_1``, ``behind_bad_8``, ``behind_bad_max``
     - four rounds, one layout each. Line A carries a maximum-size frame
       whose last messages decide on 1, 8 and 180 pairs (one pair, two
       instruments in four pairs each, 45 instruments in four pairs each)
       and whose FCS is bad. The arbiter withdraws it and still expects its
       sequence, so the good frame 5 idle words behind it on line A carries
       that sequence and is forwarded live. Any other sequence would be
       captured and wait for a gap window. The good frame repeats the first
       trigger messages (one, two and eight of them), so the pairs that the
       bad frame end freed decide again at once. Line B has no copy of the
       bad frame, and its copy of the good one comes 30 cycles after A's.
       The bad frame must have passed the stated number of groups, the
       first group of the good frame's first message must leave within 20
       cycles, and no decision may be rejected with ``REJ_RISK_QUEUE``.
     - the bad frame's groups passed, a group from the first message behind
       it (``bad_frame_passed_groups``, ``group_behind_bad_frame``)
   * - ``release_wait_trades_1`` to ``release_wait_trades_4``
     - ``release_wait_filler`` with trades and status messages behind the
       next trigger as well, from seeds 301 to 304. Each seed gives its own
       mix, so the withdrawn replay is cut at a different message kind, and
       the lookup-miss counter must still be the model's.
     - as ``release_wait``
   * - ``report_edge``
     - pairs 0 and 1 on fan-out lanes 0 and 1 of one instrument enter on
       one trigger, two rounds, and the test sends their reports itself.
       Both first legs are filled at once. From the port cycle of the exit
       trigger's ask price and the latencies of *Design overview* (Latency)
       the test works out the cycle in which pair 0's exit signal reaches
       the FSM, and it times the last reports so that pair 0's signal comes
       9 cycles after its report is processed, the first cycle the report
       allows, and pair 1's, a cycle later, 8 cycles after its own, the last
       cycle the pair is still pending (*Decision, risk and order builder*,
       Position updates and the report port). Each report must be taken in
       its cycle, pair 0 must exit with its first beat 4 cycles after its
       signal, pair 1 must decide nothing on that packet, and every burst
       must be the model's. A report's effect a cycle early or late, in the
       design or the model, changes the exit orders.
     - both probes every round (``probe_first_free_cycle``,
       ``probe_last_pending_cycle``)
   * - ``cooldown_edge``
     - pair 37 alone, with a cooldown of 300 cycles, enters on one trigger
       in each of three rounds, and the session engine refuses both legs of
       every group, so each entry leaves the pair in COOLDOWN. From the
       cycles in which the refusals are taken the test works out the cycle
       ``v`` of the scan visit that ends the cooldown (*Decision, risk and
       order builder*, Cooldown and pending timeout, and Position updates
       and the report port). It then loads the round's trigger packet so
       that its entry signal reaches the FSM in ``v - 1``, ``v`` and
       ``v + 1`` in rounds 0, 1 and 2. The model must take no entry on the
       first two triggers and one on the third, which shows that the rounds
       straddle its boundary, and the design's entries on each trigger must
       be the model's. Copies of the test with every round a cycle later or
       a cycle earlier, not kept, failed against the model.
     - the two last cooldown cycles (``edge_last_cooldown_cycles``) and
       the first FLAT cycle (``edge_first_flat_cycle``)
   * - ``replay_caught_up``
     - ``report_edge`` with a replayed exit trigger. Line A's copy fails
       FCS, and line B's copy starts 13 words before A's last word, so B's
       header is captured in the cycle before A's verdict and its first
       field comes two cycles after it. The replay picks B's copy at once
       and then waits for every word, so the signal is timed from B's port
       cycle with the 3 cycles of a word of a replay that has caught up with
       its line (*Feed arbiter*, Latency).
     - both probes every round, replayed words sent as their line wrote
       them in the model (``model_caught_up_words``)
   * - ``replay_slot_taken``
     - ``report_edge`` with an exit packet that waits in standby. Line A's
       copy of the packet before it (eight BBOs) fails FCS and line B's,
       in the same cycles, is replayed, during which line A's copy of the
       exit packet is captured. Line B's header of the exit packet arrives
       in the cycle in which the forwarder is idle again, 67 cycles after
       A's verdict, and the test's ``COMMIT`` write completes in that cycle,
       so the commit token takes the output slot. The forwarder must pick
       A's queued copy and send its start in the next slot (*Feed arbiter*,
       Ordering rules and Output slot), and the signal is timed from that
       start. A live start of B's copy, or a start a cycle off, changes the
       exit orders and the replay counter.
     - the write completed in the idle cycle (``commit_in_idle_cycle``),
       both probes every round, B's header passed over in the model
       (``model_live_header_passed_over``)

Basket tests
~~~~~~~~~~~~

A pair-table entry with ``BASKET`` set sends three-leg groups, and the
tests below exercise it from the ports. ``tb_top`` writes the basket window
(``LEG_C`` and ``BETA_C``) only for entries that a capture marks as
baskets, so the bring-up of every pair-only test is what it was before. A
capture lists a basket as a ``basket`` line after its ``pair`` line (entry,
whether leg c is on at bring-up, ``SLOT_C`` and ``BETA_C``), and a fan-out
entry is added for leg c unless it shares a slot with leg a or b. Every
basket test checks, besides the scoreboard and the invariants, that each
entry group has the leg count of its entry in the group's epoch and that
all its legs carry that epoch's sizes (``check_group_sizes``).

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - test
     - stimulus
     - cover points
   * - ``basket_entry_exit``
     - two baskets, one of them a butterfly (hedge ratios 2 and -1), and a
       pair, eight rounds in which one leg (a, or leg c with twice the move)
       crosses and comes back. The session engine fills every leg, a to c,
       c first, half then the rest, b first, and b, c, a with legs b and c
       partly filled.
     - basket groups, basket exits, leg c filled, reported first and partly
       filled
   * - ``basket_leg_c_reject``
     - a basket (hedge tolerance 2, kill on legged off) and a pair that
       cross on the same messages, six rounds. The basket's entries get
       leg c refused after the other legs, refused first, filled short, and
       every leg refused, and its exits are filled.
     - leg c refused twice, ``LEGGED`` counted and its interrupt, an exit
       with leg c empty
   * - ``basket_stale_c``
     - one instrument is leg a of basket 0, pair 1 and basket 2. Before each
       of three triggers, basket 0's leg c loses a side, crosses or halts,
       and fresh quotes and an open status bring it back for a further
       round. Last, a packet is lost on both lines and the 600-cycle window
       expires, which leaves every instrument stale, and the next trigger
       refreshes instrument 0 alone, so its packet must trade nothing.
     - messages on which pair 1 or basket 2 trades and basket 0 does not,
       basket 0 trading with a fresh leg c, nothing traded after the
       expiry
   * - ``basket_same_inst``
     - a basket with legs a and c on one instrument and one with legs b and
       c on one instrument, each through a single fan-out entry, and a pair,
       six rounds. A second sample per message, or a spread from a half
       updated basket, changes the decisions that the model predicts.
     - groups with legs a and c, and b and c, on one instrument
   * - ``basket_bad_frame``
     - as ``fcs_after_start`` with two baskets and a pair: entries early in
       a long frame whose A copy fails FCS with B's copy 400 cycles later, a
       packet with a MAC error on A and a corrupt payload on B, and a frame
       whose baskets decide late and which fails on both lines
     - basket groups aborted, an abort after a whole basket group, an abort
       more than 100 cycles after the first beat, the packet sent good
       afterwards
   * - ``basket_limits``
     - one instrument is leg a of two baskets that share leg c and of two
       pairs, so every trigger makes four decisions in one burst. Leg c's
       instrument has a limit of 15 lots against 10-lot legs, which admits
       one basket. In the second phase the test raises that limit to 1,000
       and lowers the gross limit to 65, which admits both baskets (60) and
       neither pair.
     - a position reject, a gross reject, messages on which only some
       entries trade, both baskets on one message
   * - ``basket_commit_pending``
     - a basket entering with 100, 200 and 100 lots, three rounds. Its
       reports are held while the test commits new sizes (round 0), new
       sizes and a zero hedge tolerance (round 1) or a tolerance of 50
       (round 2), and the test then fills legs a and b in full and leg c 0, 2
       and 10 lots short. The legged test must use the quantities and
       tolerance that the group was decided with.
     - a commit while the basket is pending in every round, hedged in
       rounds 0 and 1, legged in round 2
   * - ``basket_struct_commit``
     - pair 0 trades while its future leg c trades in pair 1 and its mid
       wanders. In a quiet time the test drains pair 0, writes ``LEG_C``
       with ``BASKET`` and ``BETA_C``, and completes the commit 40 cycles
       ahead of a frame that quotes every leg, after which the basket warms
       up and trades.
     - the commit accepted and done before that frame, pair groups before
       it and basket groups after it
   * - ``basket_line_rate``
     - 60 maximum-size frames at line rate on both lines, 96 instruments
       each a leg of four of 128 baskets
     - no packet, fan-out, estimator, risk-queue or builder-queue drop,
       every packet forwarded
   * - ``commit_random_baskets``
     - ``commit_random`` with 36 instruments, each a leg of four of 24
       baskets and 36 pairs, and 10,000 commits of random sizes and
       thresholds of any entry
     - all 10,000 commits made under traffic, basket groups, bursts with
       pairs and baskets
   * - ``latency_mixed``
     - one instrument is leg a of pairs on fan-out lanes 0 and 2 and of
       baskets on lanes 1 and 3, and status messages pick ten sets of them
       (one entry, then up to all four, so that the groups of one message
       take 2 to 10 beats), in two layouts with the trigger first, in the
       middle and last in its frame. In four more rounds a message that
       fires four baskets (12 beats) comes right before one that fires a
       pair. Every first group must meet the 20-cycle target.
     - messages of more than eight beats, first groups of pairs and
       baskets, first groups right behind a message of more than eight
       beats
   * - ``basket_kill``
     - as ``kill_mid_burst`` with baskets as entries 1, 3 and 4 of the five,
       so that kill finds basket groups queued behind the stalled port, and
       later ends a burst whose last group, a basket's, waits with leg c
       held for the frame's end. Last, kill is set at the first beat of a
       frame whose five triggers are ten messages apart, so the later
       decisions reach risk with kill set. ``make tb-run-basket_kill``
       gave four risk kill rejects, four builder kill rejects and seven
       kill aborts, each one the model's.
     - kill with groups queued, kill aborts, a burst cut after leg b of a
       basket group, basket groups aborted, ``REJ_KILL`` counted after the
       first group
   * - ``basket_reports_early``
     - as ``reports_early`` with baskets as entries 1 and 3 of the five. The
       session engine's early mode picks, for a basket entry, a full fill
       in either order, leg c refused after or before the other legs, leg c
       filled short, leg b refused or every leg refused, and it leaves an
       empty leg of an exit unreported. The test seeds the engine's own
       generator, so the simulator and Verilator make the same choices.
     - a report on a basket group in the cycle after the take, leg c
       refused, an exit with leg c empty, entries flat and in position at
       the end
   * - ``basket_backlog``
     - eight instruments, each leg a of four baskets whose legs b and c are
       sixteen other instruments. One frame moves all eight in consecutive
       messages, so 32 basket decisions (96 beats and 96 risk cycles) come
       in 64 cycles, and a later frame moves them back, two rounds. Every
       outcome, risk queue rejects included, must be the model's. The
       latency of the first groups is printed and not checked, because the
       groups ahead of them take more than their messages' eight cycles.
     - a burst of eight or more basket groups, messages of more than eight
       beats
   * - ``build_queue_edge``
     - three instruments, each leg a of four pairs, move in consecutive
       messages of one frame, so twelve decisions reach the builder two
       cycles apart. The test holds ``i_ord_ready`` low from before the
       frame, so the first group takes the port register and the next six
       fill the queue. In round 0 the port stays low and the eighth
       decision finds six entries. In rounds 1 to 5 the port takes two
       beats in consecutive cycles, the first group's held leg b and then
       the second group's leg a, a cycle later each round, so that the
       second group leaves the queue in the arrival cycle of a later
       decision in some rounds. Besides the model, the test judges every
       decision by the builder's rule from the risk and order stages of
       the log records: rejected exactly when six or more entries stay at
       the end of its arrival cycle.
     - a decision finding six entries with none leaving, and five staying
       with one leaving in its arrival cycle
   * - ``risk_queue_tokens``
     - ``basket_backlog``'s traffic in eight frames, with a commit written
       at the decisive byte of the fourth to seventh trigger message, one
       more message each frame, so that its token waits in risk's queue
       while the queue is at its limit. Besides the model, the test judges
       every decision by risk's rule from the decide and risk stages of the
       log records and the epochs: a decision that finds five decisions and
       the token staying must be rejected, and one that finds four or fewer
       decisions must be taken. A frame-end token cannot be judged this
       way, because no decision of its own frame follows it and the next
       frame's first decision comes about 40 cycles later, when risk has
       emptied its queue of eight.
     - a decision finding five decisions and the token staying, and one
       finding six decisions
   * - ``report_burst``
     - ten pairs and two baskets, four entries on each of three instruments,
       enter on one frame, and the session engine answers every leg of the
       twelve groups one report a cycle from 40 cycles after the burst's last
       beat (the capture sets ``report_latency``): fills, partial fills on
       both legs and on leg c, short fills, refused legs, either leg first
       and leg c first, 26 reports in a row in all. The next frame moves
       eight busy instruments, two a message, each leg a of four baskets, so
       that their decisions hold risk's write port from the cycle in which
       the queue to risk is full by *Decision, risk and order builder*
       (Position updates and the report port) and the eighteenth report has
       gone. Every third message quotes the report entries' legs a at their
       old mids, each an exit signal for an entry whose group has ended.
       The reports processed before the hold, and so the entries that exit
       on those messages, follow from the cycle in which an update enters
       the queue (``s + 3``) and from the items that the room counts; the
       other reports wait about 100 cycles for room, then go one every
       other cycle. Two rounds, the second with every leg filled. Copies of
       the model with the rule it had before (an update in the queue from
       its own cycle and leaving a cycle later, the room counting updates
       only), and with the update entering a cycle after its item, not
       kept, failed the test: in both, pair 6 exits in the first round on
       message 2 of the busy frame, where in the design its last report is
       still waiting for room and it exits on message 17.
     - 24 or more of the report entries' reports taken in consecutive
       cycles (``reports_in_a_row``), ``o_rpt_ready`` low with a report on
       the port (``report_ready_low_waiting``), a report that the model
       holds for room (``report_waits_for_room``) for 32 cycles or more in a
       row (``report_waits_for_risk``) and one that takes the room's last
       place (``report_takes_last_place``), every report entry exited
       (``report_entries_exited``), leg c filled in part
   * - ``exit_limits``
     - pairs 0 and 1 share leg a on X, whose limit is 10, with sizes 10
       and 20 and a hedge ratio of 1.0. Pair 0 sells 10 X and pair 1 then
       buys 20 X, so X holds +10, and pair 0's exit would buy 10 X and take
       it to 20. Pair 1 exits, and pair 0 exits again, now closing. Pairs 2
       and 3 repeat this on X2 with a wide limit and a gross limit of 60,
       and pair 4 enters between them on instruments of its own, which
       takes gross to 60. Pair 2's exit then opens 10 on X2, and pair 4's
       exit closes both its legs at the limit
     - an exit rejected with ``REJ_POSITION`` and one with ``REJ_GROSS``
       (from the design's log records), an exit passed with every leg
       closing and gross at its limit (from the model)
   * - ``wide_limits``
     - every limit and the gross limit 0xFFFF_FFFF. With the kill switch
       set, X is reloaded to 2^31 - 6 before the traffic, to -2^31 later,
       and at last X, Y and U to 2^31 - 1, -2^31 and 100, which puts gross
       at 2^32 + 99. A pair on X and Y enters long after the first two
       reloads and exits after the second and third, and a pair on V and W
       enters after the third. ``GROSS`` is read after the last reload and
       at the end
     - an entry and an exit rejected with ``REJ_POSITION`` at the ends of
       the signed 32-bit range, an entry rejected with ``REJ_GROSS`` by
       gross past 2^32 - 1, a closing exit passed there, ``GROSS`` read
       as 0xFFFF_FFFF twice
   * - ``reject_early_start``
     - three sets of four entries, each on its own instrument X with leg a
       on lanes 0 to 3 and the other legs on instruments of their own. One
       BBO on X makes all four enter, and risk rejects the entries on lanes
       0 to 2, which reach it first: pairs by size (``RISK_MAX_QTY`` 20,
       sizes 30 and 10), pairs by their pair buckets (rate 1, burst 0), and
       baskets by size. The entry on lane 3 sends the message's first
       order. Four frame layouts
     - three size rejects ahead of a pair's first order, three bucket
       rejects ahead of a pair's, three size rejects ahead of a basket's,
       and the latency target on every first order
   * - ``reject_engine_busy``
     - four entries on X as in ``reject_early_start``, lanes 0 to 2
       refused by a rate-1, burst-0 pair bucket or by size and lane 3
       passing, in rounds of pairs and of baskets, 40 triggers, each in a
       frame of its own. Six other pairs hold 5,000-lot orders open, and
       the session model sends 1-lot fills on them in turn, six every nine
       cycles, from 150 cycles before to 150 cycles after each trigger,
       with the pattern's phase against the trigger drawn by the case's
       seed
     - the latency target on every first order, a position update in
       flight at every chain (worked out from the report cycles and the
       specification's shortest path from report to write), the report
       port held at every chain, ten chains of each kind, and no holder's
       order closing under the fills
   * - ``reject_engine_apb``
     - the three sets of ``reject_early_start``, 24 rounds of one trigger
       each. Position reads go back to back over APB from 60 cycles before
       each decisive byte to 40 after, alternating in every other round
       with reloads of two slots that no entry names (between +777 and
       -777, so the gross position stays). One command per trigger
       completes its ``POS_CMD`` write 9 to 17 cycles after the decisive
       byte, a cycle later each round
     - every decision of a chain presenting its result two cycles after
       its arrival (from the log's stamps), the latency target, every read
       equal to the model's position, an APB command outstanding over every
       chain, and a chain at every trigger

At the end of every basket test the active basket window of each basket is
read back. ``LEG_C`` and ``BETA_C`` must hold what the test wrote and
``QTY_C`` what the register map derives from ``SIZE`` and ``BETA_C``, and
the model compares each read as well. ``basket_struct_commit`` also reads
the shadow window before its commit.

The figures below come from ``make test-top`` on commit d9e96ca, all 64
tests of the suite. In ``latency_mixed`` and ``basket_line_rate`` every
first group, pair or basket, left within the 20-cycle target.
``basket_backlog`` does not check the target, and its figures are in the
known issues.

.. list-table:: Latency of the basket tests (cycles)
   :header-rows: 1

   * - test and groups
     - samples
     - maximum
     - median
   * - ``latency_mixed``, first group, pair
     - 80
     - 20
     - 15
   * - ``latency_mixed``, first group, basket
     - 56
     - 18
     - 16
   * - ``latency_mixed``, first group behind a message of more than eight
       beats
     - 8
     - 20
     - 20
   * - ``latency_mixed``, later groups, pair
     - 36
     - 21
     - 21
   * - ``latency_mixed``, later groups, basket
     - 120
     - 25
     - 20
   * - ``basket_line_rate``, first group (every entry a basket)
     - 108
     - 19
     - 17
   * - ``basket_line_rate``, later groups
     - 51
     - 25
     - 20
   * - whole suite, first group, pair
     - 5,033
     - 20
     - 17
   * - whole suite, first group, basket
     - 1,800
     - 31
     - 16
   * - whole suite, first group, basket, without ``basket_backlog``
     - 1,768
     - 19
     - 16

``basket_line_rate`` dropped nothing. The busy-drop, fan-out-drop,
estimator-stall, risk-queue, builder-queue, gap and bad-frame counters all
read zero, and every packet of line A was forwarded. The first groups
behind a message of more than eight beats met the target with no cycle to
spare, so that case is the one to watch when the builder changes.

The requirement's 10,000 random commits under line-rate traffic run in
``commit_random`` in about 15 seconds; the count is printed in its log.

Weighted-mid tests
~~~~~~~~~~~~~~~~~~

An entry with ``WEIGHTED`` set takes the size-weighted mid of each leg
(*Spread estimator arithmetic*, Weighted mid). A capture lists the bit as a
``weighted`` line after the entry's ``pair`` line (entry and bit), and
``tb_top`` writes it in ``CTRL`` with ``ENABLE``, so a capture without such
a line brings the block up as before. ``write_weighted`` changes the bit in
an entry's shadow for the next commit. The testbench keeps each entry's bit
per epoch, as it keeps ``BASKET``. Every BBO of these captures draws its
quantities from several book shapes (even and lopsided books, sums below
2^12, both sides at the 32-bit top, books that saturate the weight) and its
bid and ask one to three ticks from the mid, so the weighted mid moves with
every message.

The testbench watches the pair stream between the book and the estimator
(``pupd`` in ``ut_t2t_top``). For a ``PK_UPD`` record of an entry that is
weighted in the record's epoch, the mid ``(mid_vec[0] + mid_vec[1]) mod
2^45`` must equal the reference model's weighted mid for the quantities
of the BBO it sent (found by the record's packet sequence, message index
and quote). A plain entry's vectors must be
exactly ``bid <<< 12`` and ``ask <<< 12``, and frame-end and commit records
must carry zero vectors. These checks run in every test of the suite. For
each weighted update the testbench also writes bid, ask, both quantities
and the mid to ``wmid.txt`` in the run's folder, and after each run of the
tests below ``dv/model/wmid_check.py`` checks every line against the exact
float64 size-weighted mid: within ``(ask - bid) * 2^-10`` tick, the
specified bound, which is 2^-8 tick or less for quoted spreads up to four
ticks. The worst error up to four ticks is reported against 2^-8 tick. A
missing or empty file, or a failed check, fails the test. A weighted test
whose pair stream carries no weighted update fails in the testbench as
well. Every weighted
test also reads each entry's active ``CTRL`` at its end and runs the basket
tests' group checks (``check_group_sizes``).

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - test
     - stimulus
     - cover points
   * - ``weighted_pair``
     - two weighted pairs (one with a hedge ratio of -1) and a plain one,
       nine rounds in which one leg crosses and comes back. The risk band is
       two ticks, so a quote wider than four ticks on any leg gets its
       entry refused, which risk must judge around the plain mid.
     - weighted pair groups, weighted exits, a plain group, a band reject
   * - ``weighted_basket``
     - two weighted baskets (one a butterfly), a plain basket and a weighted
       pair, eight rounds
     - weighted basket groups and exits, a weighted pair group, a plain
       group
   * - ``weighted_shared_leg``
     - one instrument is leg a of a plain pair, a weighted pair, a weighted
       basket and a plain basket, one fan-out lane each. In every other
       round the trigger quotes its bid at the old mid and its ask two moves
       above it with a lopsided book, so its weighted mid moves about twice
       as far as its plain mid.
     - messages on which plain and weighted entries both trade, messages
       on which only the weighted ones trade, weighted pair and basket
       groups
   * - ``weighted_change``
     - a plain pair and two weighted ones trade. While weighted pair 1 is
       in an entry the test clears its ``WEIGHTED``, which must raise the
       shadow's ``GEN`` and ``STRUCT``, and the commit must be refused. In a
       quiet time the test drains pair 0 (plain) and pair 2 (weighted),
       swaps their bits and completes the commit 40 cycles ahead of a frame
       that quotes every leg. Each active ``GEN`` must have grown by one.
     - the refused and the accepted commit, the latter done before the
       frame, entries of both pairs before and after the change
   * - ``weighted_bad_frame``
     - a weighted pair, a weighted basket and a plain pair. A frame whose
       line A copy fails FCS, with B's copy 400 cycles later, quotes legs b
       and c wide and lopsided and then moves every leg a, and the triggers
       that follow move leg a alone, so their spreads read the stored mids
       of the other legs. Then a packet with a MAC error on A and a corrupt
       payload on B, and a frame that fails on both lines.
     - weighted groups aborted, weighted pair and basket groups, the packet
       sent good afterwards
   * - ``weighted_line_rate``
     - 40 maximum-size frames at line rate on both lines, 64 instruments
       each a leg of four of 32 weighted baskets and 80 weighted pairs
     - no packet, fan-out, estimator, risk-queue or builder-queue drop,
       every packet forwarded
   * - ``commit_random_weighted``
     - ``commit_random_baskets`` with every other entry weighted and
       quantities that move every message. The test keeps four entries
       drained, a new four every 1,000 commits, and one commit in eight
       also toggles ``WEIGHTED`` of one of them that reads drained.
     - all 10,000 commits under traffic, at least 50 toggles, weighted
       pair and basket groups, plain groups
   * - ``latency_weighted``
     - ``latency_mixed`` with every entry weighted, six sets of open entries
       in one layout and two rounds of four baskets ahead of a pair, in
       frames whose words come back to back. Every other trigger of the six
       sets gets a commit whose write completes 4, 5, 7, 8, 10 or 11 cycles
       before its decisive byte, while the message ahead of it is on the
       port, so the token goes in ahead of the trigger and the skid holds
       the trigger's fields. A trigger first in its frame has only header
       words ahead of it, during which the skid empties, so there only the
       write 4 cycles before holds it. The test reads the held messages
       from the decision log, and a held message whose groups lack the new
       epoch fails it. In the four-basket rounds the write completes with
       the basket message's decisive byte, so the token follows it. Every
       first group must meet the 20-cycle target.
     - timed commits whose token goes in ahead of the trigger, and first
       groups held by the skid (each on at least a third of the timed
       triggers), first groups of weighted pairs and baskets
   * - ``latency_skid_long``
     - four baskets, two weighted and two plain, decide in the message
       right before a pair's, as in the last rounds of ``latency_mixed``,
       in four layouts, with the pair plain in half of the eight rounds and
       weighted in the other half. Each round gets a commit whose write completes 5, 7, 9
       or 11 cycles before the basket message's decisive byte, so the skid
       holds both messages. Every first group is held to the 20-cycle
       target, and the test is a known issue.
     - basket messages held by the skid (six of eight), plain and weighted
       pairs' first groups behind them, held by the skid (three of four
       each)
   * - ``weighted_extremes``
     - a weighted pair and basket at ratios of -8.0 with a plain pair and
       basket on the same three instruments, the same at 8.0 - 2^-12 (leg c
       at -8.0) on three more, and two weighted baskets and a plain one with
       every leg on a seventh instrument, at k of 2 and 16 and two baskets
       with both thresholds at 255. Every BBO quotes one to three ticks
       inside the top or the bottom of the price range or across it, with
       books of 1 and 2^32 - 1 lots, 2^32 - 1 on both sides, and 1,048,574
       to 1 and its mirror. The band is 2^31 - 1 ticks, which refuses only a
       quote across the whole range, and after a commit in a quiet time
       2^31 ticks, which refuses none.
     - the weighted mids at both ends, also from a quote across the range,
       and every book shape; weighted spreads at both ends of the pair and
       basket ranges and plain spreads within 64 half ticks of them; a
       saturated deviation, baskets with ``|e|`` of 2^61 or more and both
       threshold products of 2^61 or more, and an entry of each kind of
       basket on such an ``e``; band rejects of weighted and plain entries
       across the range; groups of every kind a tick inside the band and
       across the range under the second band, and with a leg priced at
       each end of the range; weighted groups at each k and at each end of
       both ratios, a weighted exit, a plain group

``weighted_extremes`` takes the reach of the arithmetic from the reference
model, because the top level has no port for ``s`` or ``e``. The model
keeps every pair update with its mid (``keep_pair_mids``), and the test
replays them through the model's own estimator function for each entry and
counts the cover points from its ``s``, ``e``, ``d`` and threshold
products. The design's spread is only seen in its decisions, which the
scoreboard and the log check compare with the model's as in every test. A
plain mid cannot reach the ends of the range, because a valid BBO has its
bid below its ask, so only a weighted entry (whose mid is ``2 bid`` or ``2
ask`` with a saturated weight) meets the table's ends exactly. A pair's
``|e|`` stays below 2^61, so the 63 bits of ``e`` are needed only by
baskets. An entry at k = 16 that enters on a move across the range keeps
its position to the end of the test. Its mean moves by 2^20 half ticks or
more a sample, so the deviation stays saturated for thousands of samples
and the exit's threshold is never met. Its exits come from the moves of 64
ticks near the top.

The latency of first groups of weighted entries is reported per kind by
``make test-top`` (``first weighted_pair`` and ``first weighted_basket``),
and each weighted test that reports its own split prints it as
``LATENCY_SPLIT``, first groups held by the skid included
(``first_skid``).

.. list-table:: Latency of the skid tests, from ``make test-top-latency_weighted`` and ``make test-top-latency_skid_long`` (cycles)
   :header-rows: 1

   * - test and groups
     - samples
     - maximum
     - median
   * - ``latency_weighted``, first group, pair
     - 22
     - 20
     - 16
   * - ``latency_weighted``, first group, basket
     - 22
     - 19
     - 16
   * - ``latency_weighted``, first group held by the skid
     - 9
     - 20
     - 17
   * - ``latency_weighted``, first group behind a message of more than
       eight beats
     - 4
     - 20
     - 20
   * - ``latency_skid_long``, first group behind four baskets, held by the
       skid
     - 8
     - 21
     - 21
   * - ``latency_skid_long``, first group behind four baskets, without a
       commit
     - 8
     - 20
     - 20

In ``latency_weighted`` eight of the nine timed triggers of the six sets
had their decisive field held, and their first groups left 16 to 19 cycles
after the decisive byte. The ninth is the first message of its frame with
the write 5 cycles before, whose token went in ahead of it but whose skid
emptied in the header. The one held first group at 20 cycles is the pair
behind four baskets, whose token went in between the two messages, so the
skid did not delay the baskets. In ``latency_skid_long`` every pair's first
group behind a held basket message took 21 cycles, plain and weighted
alike.

Aborts
------

*Interface specification*, Order port, lists the causes that abort a burst.
Each has a top-level test that reaches it with orders already on the port.

.. list-table::
   :header-rows: 1

   * - cause
     - test and cover point
   * - bad FCS
     - ``tie_fcs``, ``tie_fcs_early``, ``fcs_after_start`` (an abort after
       several groups and more than 100 cycles), ``abort_causes``
       (``abort_fcs``)
   * - MAC error
     - ``abort_causes`` (``abort_mac_err``), ``fcs_after_start``
   * - runt
     - none, see below
   * - truncation
     - ``abort_causes`` (``abort_trunc``)
   * - length mismatch
     - ``abort_causes`` (``abort_udp_len``)
   * - count mismatch
     - ``abort_causes`` (``abort_count``)
   * - frame over the Ethernet maximum
     - ``long_frames`` (``long_frame_aborted``)
   * - withdrawn packet
     - ``abort_causes`` (``abort_withdrawn_replay``: a replayed copy whose
       own verdict is bad), and every live copy above, which the arbiter
       withdraws at its bad verdict
   * - kill switch mid-order
     - ``kill_mid_burst`` (``kill_inside_group``, ``burst_kill_abort``) and
       the four monitor tests (``mon_kill_cut_burst``)

A runt cannot carry an order. The smallest frame that holds a whole BBO
message is 94 bytes, so every frame that reaches a decisive field is over
the 64-byte minimum, and the runt verdict is left to the parser's own
testbench.

The requirements name three reasons for an abort: a frame that fails FCS,
one that turns out to be a duplicate, and one that loses its packet to a
gap. In this design they map as follows.

* A frame that fails FCS ends with a bad verdict, and so do the other
  damaged frames in the table. The arbiter withdraws the packet and the
  burst is aborted. The tests are those of the first rows.
* A duplicate is never forwarded. The arbiter drops a copy whose sequence
  is below the expected one at its header, and a second copy of the packet
  in flight is captured and then discarded once the first ends good, so a
  duplicate never reaches a decision and there is no order to abort.
  ``main_path`` sends an old packet again on one line and ``tie_fcs`` both
  copies in the same cycle, and the scoreboard finds no order from either.
* A packet lost to a gap is never forwarded either. The gap window holds
  the stream until the packet comes on the other line or the window
  expires, and expiry marks every instrument stale, so the next decision
  waits for fresh quotes. Orders are never built from a packet that a gap
  later takes away. ``loss_both`` (``gap_expired``) and ``skew_loss``
  reach both outcomes of a gap, and a bad copy replaced by a withdrawn
  replay is covered by ``abort_causes``.

Coverage
--------

``make cov-top`` builds the same testbench and design under Verilator with
line coverage, which counts every branch of an ``if`` or ``case`` as its
own point, runs the suite with ``TB_JOBS`` tests at a time, and prints the
RTL's line and branch figures from the merged data against the 90% target.
The build compiles the generated C++ without optimisation, because the test
tasks become one very large coroutine. With the log and monitor tests that
coroutine grew past what one build can compile in reasonable time and
memory (Verilator wrote a 124 MB C++ file for it, and its compilation did
not finish within 25 minutes on a loaded machine). The compiler's time and
memory grow faster than the file: two groups of about twenty tests took 7.6
to 10.4 minutes and up to 10.7 GB each, while a group of ten tests (32 MB)
took 1 min 47 s and 4.3 GB. So ``run_test`` puts its tests in eight groups,
each of which a define leaves out (``TB_SKIP_A`` to
``TB_SKIP_H``), and the coverage target builds eight times, each build with
one group, verilating first and compiling the C++ once Verilator has
exited. The coroutine files compile one at a time, each after the previous
group's, so that two of them never add up in memory. The group lists
(``TB_COV_TESTS_A`` to ``TB_COV_TESTS_H``) must together name exactly the
tests of the suite, each once, which the target checks, and a test asked of
a build that left it out fails. A new test goes into a group with few
tests. The simulator builds all groups.

A run of ``.ci/run`` on a fresh clone of the final RTL (8 cores), with two
groups, measured 95.4% of lines (3,916 of 4,103 points) and 92.5% of
branches (1,907 of 2,061) over all 40 tests of the suite. The whole run took
26 minutes, and its largest process was a coverage compile at 10.7 GB.
``make -j3 cov-top`` with the five groups gave the same figures in 14
minutes, with each coroutine compile at 3.5 to 4.2 GB and the whole target
at 4.2 GB at most. The ten tests added since then (``behind_bad_*``,
``release_wait_trades_*`` and the three probe tests) were placed two to a
group, so that each group now has ten. The fourteen basket tests form
groups F and G of seven each, and the two queue-boundary tests went into
G. ``report_burst`` went into F, which then had nine. The chain of
coroutine compiles starts with F and G, then A, because F
and A hold the longest runs (``commit_random_baskets`` and
``commit_random``). The nine weighted-mid tests form group H, which
starts the chain because it holds ``commit_random_weighted``.

``basket_reports_early`` used to miss its cover point
``exit_with_empty_leg_c`` under Verilator, whose random stream made the
session model's early mode pick other report outcomes than the
simulator's. It now seeds the session model's own generator, and ``make
tb-cov-run-basket_reports_early`` on the group G build made the same 40
choices as ``make tb-run-basket_reports_early`` and passed with the cover
point hit three times. ``reports_early`` still draws from the simulator's
random stream, which the README's known issues note. The README's Run time
section has the figures of the final run. On a machine
with two cores the coverage target will take several times longer.
The cover points above are checked by the tests
themselves in both simulators.

Known issues
------------

Failing tests stay in the suite. ``dv/tb/known_issues.txt`` lists each one
with a pattern, and ``make test-top`` passes a failing test as known only
when it ran to its end and every error line of its log matches that
pattern. ``make cov-top`` judges its runs by the same list, so a pattern
must match Verilator's ``%Error`` lines as well as the simulator's. A
design assertion fails a test even when the testbench's own checks pass.
Any other failure fails the target. A listed failure counts neither as
passed nor as failed in the target's closing count, and each target and
CI's totals print how many listed failures they saw. Each listed test also
gets a row here with its stimulus, the model's and the design's results, and the
suspect, which is the unit that the specification's division of work
points to, or the reference model where the design's result agrees with the
specification and the model's does not.

One test is listed, ``latency_skid_long``.

``lookup_churn``, ``bad_end_ask_pair``, ``bad_end_ask_basket``,
``bad_end_ask_status``, ``apb_reset_hold``, ``exit_limits``,
``wide_limits``, ``basket_limits`` and ``reject_early_start`` were listed
when they were written, against the instrument lookup, the book, the
configuration unit and risk. With those units repaired and the model
following risk's early starts, the gross check of exits that count no
quantity and the 24-bit open quantities, all nine pass in ``make test-top``
on commit a24d72e, where 86 tests passed and ``latency_skid_long`` was the
one listed failure. ``reject_engine_busy`` was listed when it was written, against risk,
where every first order of its chains left at 21 cycles. With early starts
that never wait for the update engine it passes at 18.

``latency_skid_long`` (see `Weighted-mid tests`_) times a commit so that
its token goes in ahead of a message whose four basket groups take 12
beats, in a frame whose words come back to back, so the arbiter's skid
holds that message and the pair's message right behind it. The pair's first
group leaves 21 cycles after its decisive byte in all eight rounds, plain
and weighted pairs alike, against the target of 20. Every order, log record,
counter and weighted mid agrees with the model, which does not predict the
port's cycles, so the test fails only on the latency line, whose pattern
the known-issues file gives. ``make tb-cov-run-latency_skid_long`` on the
group H build failed on the same line at 21 cycles. The suspect is the
latency budget of *Design overview* rather than a unit. The skid's
cycle and the backlog of a message beyond eight beats each fit the budget
alone (*Design overview*, Latency and Throughput), but together they take
the first group one cycle past it. ``latency_weighted`` puts the token
between the basket message and the pair's, where it delays only the pair's
decisive field, and that first group meets the target.

``build_queue_edge`` and ``risk_queue_tokens`` were listed when they were
written. In ``build_queue_edge`` (rounds 3 and 5, packet 29 pair 7 and
packet 43 pair 8) a decision arrived at the builder in the cycle in which
a group left the queue, with five other entries staying, and both the
design and the model rejected it with ``REJ_BUILD_QUEUE``, where *Decision,
risk and order builder* (Order builder, Bursts) now takes it. The builder
and the model were both brought to that rule, and the test passes. In
``risk_queue_tokens`` a commit token waited in risk's queue at its limit
(first in packet 14, pairs 17 and 18). The design rejected the decision
as the Checks section gives, while the model counted no tokens and took
it. The model now counts tokens, and the test passes.

``basket_backlog`` was listed until risk's input queue
was brought to the rule of the risk section (*Decision, risk and order
builder*, Checks), under which an entry frees in the cycle its decision
starts. The design had still counted that entry, so in packet 14 it
rejected entry 15 (message 5, fan-out lane 3), 22 and 27, which the model
takes, and took 18, 23 and 30, which the model rejects. With the queue
fixed the test passes with every outcome the model's. It still shows the
cost of such a backlog: first groups of the later messages leave up to 31
cycles after their decisive byte (median 28), against the 20-cycle target,
which the architecture holds only while a message's groups take at most
eight beats. That missed target stands in the known issues of the README,
and the suite-wide first-group figures of ``make test-top`` include these
samples.

All 63 other tests of the suite passed in ``make test-top`` on commit
d9e96ca. The basket tests failed only while the basket window was not
decoded, and three of them failed for faults of their own, which were
fixed in the tests: ``basket_entry_exit`` queued one report plan for three
entries that each asked for one, ``cover_bursts`` counted groups two beats
at a time, and ``basket_limits`` set a gross limit of 55, below the 60
lots of its two baskets. The tests that failed last before the baskets and
what made them pass:

* ``behind_bad_max`` (a good frame 5 idle words behind a bad one that
  passed 180 groups) left its first group 356 to 361 cycles after the
  decisive byte and rejected 26 of 32 decisions a round with
  ``REJ_RISK_QUEUE``, because risk held its starts while it took back the
  bad frame's reservations one leg a cycle. Risk now takes them back in
  one step at the frame end (*Decision, risk and order builder*).
* ``release_wait_trades_2`` and ``_3`` read the lookup-miss counter one
  lower than the model in each round (0x46 against 0x48, 0x4a against
  0x4c). The arbiter started a replay after a withdrawal a cycle later than
  its ordering rules give, so a replay withdrawn in turn forwarded one
  token fewer, here the instrument field of a trade or status message
  outside the table. The arbiter now starts it in the cycle the rules give
  (*Feed arbiter*, Ordering rules).
* ``hold_long`` differed from the model in six log records, because the
  model freed a pair's release record without the backlog of releases that
  builds up while risk holds off position updates. The model now steps the
  report pipe cycle by cycle as the specification states it.

``reports_early`` and ``replay_at_limit``, and ``reports`` and
``reset_after`` on event 43, failed against the RTL before the decision
units' fixes for early session reports, replayed decisions and a held order
port, and pass with them. ``hold_long`` tripped the builder's own queue
assertions before those fixes, and the monitor's tag reuse (``MON_CAUSE``
0x1D0D, then the kill switch) before the tag allocator that skips held
tags.

``hold_long`` then failed against the model in six log records. Pair 31
decided on packet 19 message 0 in the model and on message 15 in the
design, and packet 22 showed the same. Its exits during the hold were
rejected by the full builder queue two to a frame, so at each frame end
pairs 1, 2 and 31 had releases waiting in both records. The model freed a
release record two cycles after the frame end. *Decision, risk and order
builder* (Position updates and the report port) now states the order in
which waiting releases go (by pair, then record 0 first, and the chosen
release waits for its pair's hold with nothing passing it) and the cycle
from which a record is free. The model follows the report pipe cycle by
cycle, with the queue to risk and risk's free write cycles, and the test
passes. In this traffic the backlog comes from the release order and the
pair's hold alone. The queue to risk never held more than one update in
this test, so it does not check how the model lets a release wait for room
in that queue.

The lookup-miss counter that once read 0x39 against the model's 0x3a came
from a version of ``release_wait`` with trades and status messages that was
not kept. The four ``release_wait_trades`` seeds were added to find it
again, and two of them showed it, in the arbiter's replay start (see the
list above). With the arbiter fixed all four agree with the model.

``long_frames`` used to fail on the standby buffer's frame-size assertion
(``a_frame_size``), which fired on line B's captured copies of the 1,982-
and 2,314-byte frames although every burst and log record agreed with the
model. A line may carry such frames, so the assertion now checks only the
words the buffer writes, and the test passes.

``commit_random`` used to differ from the reference model in 20 bursts over
14 packets, in which pair decides. In packet 217, message 2, the model
decided an entry for pair 25 in the cycle in which the pair's last exit
report was on the port, and the design decided none. The model ended the
group and a zero cooldown in that same cycle, where *Decision, risk and
order builder* (Pair FSM, Cooldown and pending timeout) returns a pair to
FLAT only at a scan visit after it entered COOLDOWN, and the report
itself still had to pass the report queue. That document now gives the
scan's phase and the report latency as the design has them, the model
follows both, and all bursts agree. ``cooldown_edge`` now puts an entry signal in the
last two cycles of a cooldown and in the first cycle after it.

``commit_random`` under the simulator's seed 21 (and under the testbench's
earlier declaration order, which shifted its random stream the same way)
differed from the model in one burst and one log record. Pair 38 exited on
packet 1225, message 5 in the model and on message 10 in the design. The
24 reports of packet 1224's twelve groups reached the port one a cycle,
and the pipe's queue to risk filled. The model let an update leave for
risk a cycle after its item and counted only the updates made, so it
processed pair 38's last report in cycle 556923. The design puts an update
into the queue three cycles after its item and counts the items of those
three cycles against the room, so it processed the report in 556927, and
the pair was still PENDING when the message 5 signal came. *Decision, risk
and order builder* (Position updates and the report port) did not say when
an update enters the queue or what the room counts. It now states the
design's rule, the model follows it, and ``commit_random_seed21`` keeps the
case. It reaches it only by chance of its random stream, and its coverage
run under Verilator does not reach it, so ``report_burst`` now reaches it
on purpose, and both old rules fail that test.

The three probe tests (``report_edge``, ``replay_caught_up`` and
``replay_slot_taken``) were written for timings in which the model had been
read as drifting from the specification, and each passes against the
design. ``report_edge`` passes with the model's report effect as it was. The
model stamps a signal with the cycle of its decision on ``o_dec``, a cycle
after the signal reaches the FSM, so its effect from ``s + 10`` in those
stamps is the ``s + 9`` of *Decision, risk and order builder* at the FSM.
Copies of the model with the effect a cycle earlier or later, which were not
kept, failed the test. The model's arbiter did drift in two ways. It sent a
word of a replay that had caught up with its line a cycle early, two cycles
after the line presented it where *Feed arbiter* (Latency) gives three. And
when the output slot was taken in the forwarder's idle cycle, it skipped
the queued copy and started a live header of the same packet, where the
ordering rules pick the queue head and let its start wait for the slot. It
now follows both. A copy with the old arbiter model, not kept, failed
``replay_caught_up`` and ``replay_slot_taken`` against the design. The model
also used to hold risk's write port for a cycle per leg and eight more
after a bad frame end, which the one-step take-back of *Decision, risk and
order builder* (Frames that end bad) does not do, and it no longer holds it.
No top-level test reaches a position update in that window, so that change
is checked only by the suite still passing.

``o_rpt_ready`` used to stay high in the first cycle in which ``i_rst_n`` is
low, where the interface specification says it is low during reset. The
pair FSM now gates ready with the reset, and an assertion in the FSM
(``a_no_report_in_reset``) checks it in every test. The testbench's own note
on it is kept.
