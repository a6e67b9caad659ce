Formal proofs
=============

We prove six things with SymbiYosys: that the feed arbiter's message stream
is well framed, in order and free of duplicates, that the pair and limit
tables in the configuration unit switch banks only at their own stage's
commit pulse and that every stage read of them sees one whole entry of one
epoch, that
the decision log ring sends every record whole and in order and loses one
only by a counted overwrite of the oldest waiting record, that the order
builder sends the two or three beats of each group in leg order, ends every
burst with a last beat, cuts a burst under kill and names the pairs of a
good burst at its take, that the builder and
the log hold a message tag exactly while one of their decisions or outcomes
carries it, that every builder outcome names its decision's pair, and that the book's tag allocator hands out the first tag that
was free. These are the kind of property that simulation misses most
easily, because the failing case needs an unlikely alignment of two lines, a
bad verdict, a commit, a full ring or a kill in one particular cycle. The
arbiter, the builder and the log's outcome queues are proved at reduced
sizes, the pair tables, the ring and the tag allocator at the production
size. ``make formal`` runs every proof, the cover runs and the planted-bug
runs, and prints ``N passed, M failed``. It exits
non-zero if any run does not end as expected, and a run that times out,
errors or leaves the proof undecided counts as failed.

The Murphi model of the arbiter's ordering rules runs outside CI (``make
model``) and has its own section below.

How the proofs are built
------------------------

Each unit has a formal harness (``ut_arbiter_formal``, ``ut_cfg_pair_formal``,
``ut_ring_formal``, ``ut_burst_formal``, ``ut_bld_held_formal``,
``ut_log_held_formal``, ``ut_alloc_formal`` in ``formal/``) whose inputs are
free, apart from the assumptions listed below. The properties sit in a separate
module (``ut_arbiter_props``, ``ut_standby_props``, ``ut_cfg_pair_props``,
``ut_cfg_entry_props``,
``ut_ring_props``, ``ut_burst_props``, ``ut_held_props``, ``ut_alloc_props``)
with small monitors, such as the sequence of the open packet or a bitmap of
the sequences forwarded good. Yosys reads SystemVerilog through ``read_slang``,
which takes a clocked ``assert property`` of one expression but no
implication, so with ``FORMAL`` defined each property is one expression over
the monitors. Without ``FORMAL`` the same module states the same properties
as concurrent SVA with implications and ``until_with``, and the simulator
runs them (see `Simulation runs`_).

The proofs are k-induction with ``smtbmc`` and bitwuzla at depth 4 (3 for
the configuration unit's tables). Induction
alone fails on unreachable states, so the property modules also hold lemmas:
invariants that tie the monitors to the design's state (for example, the
expected sequence equals the last good sequence plus one plus everything
declared lost since). The lemmas are proved in the same run, so they are
claims about the design too, and the simulator checks them as well. A cover
run shows that the environment reaches every event the properties talk
about, and planted bugs show that the properties catch a real fault.

An ``abc pdr`` run without the lemmas, on the arbiter before its commit skid
was added, proved the properties at the small sizes too, but took 14
minutes, so the target uses induction.

Feed arbiter
------------

The harness drives both lines with any sequence of header, words and verdict
that the parser can produce. Both lines are free and independent, so the
proof covers any skew, reordering, repeats, corrupted sequence numbers, bad
verdicts of any kind and a reset in any cycle. The gap window and the commit
request are free in every cycle.

.. list-table:: Assumptions on the arbiter's inputs
   :header-rows: 1

   * - assumption
     - reason
   * - reset in the first cycle, no line event while in reset
     - the parsers share the reset
   * - per line at most one of header, word and verdict in a cycle, a
       header only between frames, words and a verdict only inside one
     - the parser's order
   * - at most ``MAX_FRAME_WORDS`` words per frame
     - the parser's frame size limit
   * - header sequence below ``SEQ_SPACE``
     - keeps the bitmap of forwarded sequences small
   * - verdict code at most ``VRD_RESET``
     - the verdict encoding
   * - word and verdict frame IDs equal the header's
     - the parser tags them so

.. list-table:: Arbiter sizes
   :header-rows: 1

   * - run
     - ``RING_WORDS``
     - ``MAX_FRAME_WORDS``
     - ``DESC_DEPTH``
     - ``TIME_W``
     - ``SEQ_SPACE``
   * - small (``prove_small``)
     - 4
     - 3
     - 2
     - 4
     - 8
   * - medium (``prove_medium``)
     - 16
     - 5
     - 4
     - 8
     - 16
   * - large (``prove_large``, ``make formal-large``)
     - 64
     - 12
     - 8
     - 16
     - 32

At the small size a second frame does not fit in the ring behind a first one
of three words, so ring-full refusals happen, and two descriptors are enough
for the captured copy plus one later packet. ``TIME_W`` only changes when the
window expires, and none of the properties depends on that.

.. list-table:: Arbiter properties
   :header-rows: 1

   * - property
     - statement
   * - ``a_good_unique``
     - no packet sequence is forwarded twice with a good ``TOK_FRAME_END``
   * - ``a_good_increasing``
     - sequences forwarded good strictly increase
   * - ``a_good_accounted``
     - each sequence forwarded good is the previous one plus one plus the
       counts of the ``TOK_LOSS`` tokens in between
   * - ``a_good_tracked``
     - a sequence forwarded good lies in the tracked space
   * - ``a_start_outside``
     - ``TOK_FRAME_START`` comes only outside a packet (the simulator's form
       says it is followed by no other start before a ``TOK_FRAME_END``)
   * - ``a_end_inside``, ``a_field_inside``
     - ``TOK_FRAME_END`` and ``TOK_FIELD`` come only inside a packet, so every
       start gets exactly one end before the next start
   * - ``a_frame_id_kept``, ``a_frame_id_counts``
     - tokens of a packet carry its frame ID, and frame IDs count up by one
   * - ``a_loss_outside``, ``a_loss_reported``
     - ``TOK_LOSS`` comes between packets with a non-zero count, and
       ``o_lost_valid`` and ``o_lost_count`` match it
   * - ``a_commit_boundary``
     - ``TOK_COMMIT`` never comes between two fields of one message
   * - ``a_commit_requested``, ``a_commit_acked``
     - a commit leaves only for a request, once per request, and
       ``o_commit_ack`` pulses exactly with it
   * - ``a_one_source``
     - at most one of the tokens that cannot wait (a live token, a replayed
       word already read, the end of a withdrawn replay) is due in a cycle
   * - ``b_ring_room``, ``b_queue_room``
     - a standby ring and its descriptor queue never overflow
   * - ``b_pop_queued``, ``b_read_written``
     - a buffer pops only a queued packet and the extractor reads only words
       already written
   * - ``b_no_collision``
     - the ring is never read and written at one address in one cycle
       (the RAM returns X there)

The output port carries one token a cycle by construction, so the property
for "never two tokens in one cycle" is stated on the sources that feed the
slot (``a_one_source``). A commit that takes the slot puts the token it
displaces in the skid, and the lemmas follow that token until it leaves.

The lemmas are ``h_*`` in ``ut_arbiter_props`` (stream monitors against the
forwarder), ``l_*`` in ``ut_arbiter_lemmas`` (forwarder state), ``s_*`` in
``ut_standby_props`` (queue pointers, contiguous and sorted descriptors, the
capture's reservation) and ``e_*`` in the harness (frames open on the line
while they are captured or forwarded live, queued sequences in the tracked
space). The ``e_*`` lemmas refer to the harness's model of the parser, so
only the proof checks them.

The cover run (``cover``, depth 14) reaches a good frame end, a withdrawn
packet, a replay, a dropped duplicate, a refused frame, a filled gap, a
window expiry, a commit and a good frame end after a ``TOK_LOSS``.

Pair and limit tables
---------------------

``ut_cfg_pair`` and ``ut_cfg_limit`` are sized by ``NUM_PAIRS`` and
``NUM_INSTRUMENTS`` in ``ut_pkg`` and have no size parameters of their own,
so we prove them at the production size of 256 pairs and 1,024 slots.
The tables are flipped by the commit sequencer itself, ``ut_cfg_commit``,
with its six pulses (fan-out, estimator, comparators, pair FSM, limits and
buckets, risk). The sequencer passes each pulse to its table only while
that pulse is outstanding, and its busy flag, which holds software off,
stays up until all six have come. The sequencer also holds the global risk
values, which the limit pulse switches together with the bucket table. The
harness plays the rest of ``ut_cfg``: it writes ``COMMIT`` only when no
software access is in flight and no commit is busy, and starts an access,
or a write of a global risk value, only while none is busy. The limit pulse
also flips the limit table, whose three stage read ports (legs a, b and c)
are free in every cycle after its walk.

.. list-table:: Assumptions on the pair tables' inputs
   :header-rows: 1

   * - assumption
     - reason
   * - reset in the first cycle, no access or stage read in reset
     - one reset domain
   * - a software access to either table starts only when none is in
       flight, after that table's initialisation walk and while the
       sequencer is not busy
     - ``ut_cfg`` holds pair, basket and limit accesses with ``pready``
       while the commit is busy, and APB takes one transfer at a time
   * - ``COMMIT`` is written only when the sequencer is not busy, no access
       is in flight and both walks are done
     - APB takes one transfer at a time, and ``COMMIT`` writes wait too
   * - a global risk value is written only while the sequencer is not busy,
       and never in the cycle of a ``COMMIT`` write
     - ``ut_cfg`` holds those writes like pair accesses
   * - a table's pulse comes no earlier than every earlier table's pulse, and
       two may come in one cycle; risk's pulse may come at any time
     - the commit token passes the stages in order, and the book and the
       estimator each send two pulses at once
   * - no stage read of a table before its initialisation walk ends
     - frames are dropped until then
   * - the watched entry and slot are free in the first cycle and fixed
       afterwards
     - the data properties hold for any one entry and slot
   * - the structural flags are cleared exactly in the cycle after an
       accepted ``COMMIT`` write
     - ``ut_cfg`` registers the accept into the clear

.. list-table:: Pair table properties
   :header-rows: 1

   * - property
     - statement
   * - ``c_select_at_pulse``
     - a table's bank select vector changes only in the cycle after its own
       stage's commit pulse
   * - ``c_pending_held``
     - a table's pending vector does not change while its stage's commit is
       outstanding, so the pulse switches exactly the entries the commit
       carried
   * - ``c_select_agree``
     - with no commit outstanding, all five tables have the same select
       vector
   * - ``c_read_write_apart``
     - after the walk, no stage read and table write meet at one RAM
       address in one cycle
   * - ``c_global_at_limit_pulse``
     - the global risk values change only in the cycle after the limit
       pulse, the bucket table's own, and then take what the shadow held
   * - ``c_entry_stage_read``
     - a stage read of the watched entry returns, in the fan-out, estimator
       and pair FSM tables, the fields of the model's active entry for that
       table: ``ENABLE``, ``WEIGHTED``, ``BASKET``, ``SLOT_A``, ``SLOT_B``
       and ``SLOT_C``; ``BASKET``, ``BETA``, ``BETA_C`` and ``GEN``;
       ``BASKET``, ``SIZE``, ``BETA_NEG`` and ``BETA_C_NEG``
   * - ``c_entry_sw_read``
     - a software read of the watched entry returns those fields, and
       ``STATE``, as the register description gives them, in both windows
       and both banks
   * - ``c_entry_struct``
     - the watched entry's structural flag is the model's, which a shadow
       write sets from the register description's rule (``WEIGHTED``,
       either leg, ``BASKET``, ``SLOT_C``, ``BETA`` or ``BETA_C`` differs
       from the active entry) and an accepted commit clears
   * - ``c_entry_refused``
     - no ``COMMIT`` write is accepted while the model holds a structural
       change of the watched entry and the entry is not drained
   * - ``c_limit_stage_read``
     - a read of the watched slot on any of the three limit ports returns
       the model's active limit
   * - ``c_limit_sw_read``
     - a software read of the watched slot's limit returns the model's
       shadow or active value

The model behind the last six sits in ``ut_cfg_entry_props``. It follows
one entry and one slot from software's writes alone: a shadow write merges
its field into the shadow, or into a copy of the active entry when the
entry is not pending, derives ``GEN`` and the structural flag from the
merged shadow and the active entry as the register description does, and
each table's flip makes the shadow that table's active entry. Because the model switches a table's entry whole, a read that
returned a basket field of one epoch and a pair field of another, or leg c's
limit from another epoch than legs a and b, fails.

Together these give the epoch rule of the configuration unit at the tables:
a stage that reads an entry between two of its pulses reads the same bank,
software only ever writes the other one, and the bank holds the whole entry
of one commit, basket fields and ``WEIGHTED`` included. A ``WEIGHTED``
change is never half applied: the fan-out stage sees it with the entry's
legs, and the estimator sees the ``GEN`` that it moved, each at its own
pulse, and a commit cannot carry it past an undrained entry. The global risk values, which
the pair FSM samples a cycle after the limit and bucket reads, switch in
step with the bucket table. The lemmas are ``h_banks`` (a
table whose pulse has passed holds the switched selects of one still
waiting), ``h_idle_in_commit``, ``h_entry_banks`` and ``h_limit_banks``
(every copy's active bank of the watched entry or slot holds the model's
active value, its other bank the shadow while pending, and the walks leave
zeros), plus ``e_access``, ``e_flight`` and ``e_struct_in_commit`` on the harness
(a write of the watched entry in flight carries the model's request and
merge, with the model's ``GEN`` and structural flag from ``S_RND`` on, the
sequencer stays within its states, and no write runs and no structural flag
is set while a commit is busy, past the cycle that clears the flags). The proof is k-induction of depth 3.

Two abstractions keep the proof within its time limit. The RAM wrappers are
replaced by stand-ins (``ut_ram_1r1w_watch.sv``, ``ut_ram_1p_watch.sv``) that
keep only two words, which the harness pins to the two banks of the watched
entry or slot, and return free data for every other address. No property
depends on another entry's data, and the select, pending and port
properties do not depend on data at all, so the stand-ins only add
behaviour. The script also deletes the multipliers of the shadow-write
sequencer and leaves their products free, because no property reads
``THETA2``, ``QTY_B`` or ``QTY_C``. The unit testbenches run the real
wrappers and multipliers with the same properties bound in.

The initialisation walks take 512 and 2,048 cycles, more than a bounded run
can afford, so the cover run (with yices, which reaches the covers several
times faster than bitwuzla here) and the planted-bug runs start from the state
that the walks leave (walks done, sequencer idle, select and pending vectors
cleared, no commit busy, the watched entry and slot zero in every copy).
The proof itself starts from reset. The cover run (depth 16) reaches a
completed shadow write, a stage read between two pulses of one commit, a
bucket select switched by the limit pulse, global risk values switched by
it, a commit that the limit pulse ends after risk's has come, an estimator
read of the watched entry as a basket after a commit, and a read of a new
limit on leg c's port, a fan-out read of the watched entry as weighted after a
commit, and a commit refused over the watched entry's structural change.

The planted bugs of ``make formal`` check the select and global-value
properties (task ``bmc``). The data properties have a task of their own,
``bmc_entry`` (depth 12, the properties of ``ut_cfg_entry_props`` alone),
which ``make formal`` does not run. By hand, a third limit port that reads
with leg a's select bit (``{sel_r[i_rd_slot[0]], i_rd_slot[l]}``) failed
``c_limit_stage_read`` after 52 s. An estimator table whose ``BASKET`` copy
is never written failed ``c_entry_stage_read`` at step 10, but only after
about 17 minutes, so such runs are far too slow for the target. The same bug fails ``c_entry_stage_read`` and ``h_entry_banks``
in ``make unit-cfg_props`` and the unit testbench's own read checks.

Two more bugs were run by hand with ``bmc_entry``, each in a copy, and are
not in the target. A structural compare that leaves ``WEIGHTED`` out, so
that neither ``STRUCT`` nor ``GEN`` moves with it, and a ``CTRL`` merge
that never stores ``WEIGHTED`` both failed ``c_entry_struct`` at step 7,
after 71 s and 65 s of the engine's time. Both also fail ``make unit-cfg``
(936 and 6,606 failed checks).

Decision log ring
-----------------

``ut_audit_ring`` takes its sizes from ``ut_pkg`` (``LOG_DEPTH``, 256 records
of 512 bits) and has no parameters of its own, so we prove it at the
production size. The harness writes free records in any cycle, drives a free
``i_tready`` and interrupt level, and can reset the ring in any cycle after
the first. The properties look only at the write port, the log port,
``o_fill`` and ``o_overflow``.

We name each record by its index among the writes since reset. The monitor
keeps the number of records written, the index of the oldest record that has
neither started nor been discarded, and the index of the record on the port,
which it takes from the oldest in the first cycle the record's beat 0 is on
the port. Every ``o_overflow`` pulse moves the oldest index on by one. To
check data without a copy of the ring, the proof picks one record index at
reset, free (the watched record), and keeps what was written at that index.
Because the index is free, the proof for the watched record holds for every
record. The simulator keeps every waiting record instead and checks all of
them.

.. list-table:: Assumptions on the ring's inputs
   :header-rows: 1

   * - assumption
     - reason
   * - reset in the first cycle
     - one reset domain
   * - fewer than 2^64 - 1 writes since reset
     - keeps the 64-bit record indices of the monitor from wrapping (that
       many writes take 1,600 years at 360 MHz)

.. list-table:: Ring properties
   :header-rows: 1

   * - property
     - statement
   * - ``r_in_order``
     - while the watched record is the one due on the port, every beat on the
       port is that record's beat at the monitor's beat count. So records
       leave in the order they were written and whole, and a record is
       skipped only when an ``o_overflow`` pulse has counted it while it was
       the oldest not started
   * - ``r_fill_exact``
     - ``o_fill`` equals the records written less those started and those
       discarded
   * - ``r_overflow_full``
     - ``o_overflow`` comes only with a write into a ring whose fill is 256
   * - ``r_last_at_seven``
     - ``o_tlast`` is set on the eighth beat of a record and on no other
   * - ``r_record_whole``
     - a record stays on the port until its last beat is taken, and a new
       record starts at beat 0
   * - ``r_beat_held``
     - data and ``o_tlast`` hold while ``o_tvalid`` is high and ``i_tready``
       low

``r_fill_exact`` also fixes the start timing of the interface specification
(*Decision log*), because the fill must drop in the cycle the record's beat 0
is first on the port. The lemmas (``q_*``) tie the write and read pointers, the fill,
the staged record in the RAM's output register, the watched record's slot in
the RAM and the port register to the monitor.

An overflow needs 256 writes from reset, more than a bounded run can afford.
The cover run (depth 12) and the ring's planted-bug runs (depth 5) therefore
start from any state in which every property and lemma holds, taken as an
assumption in the first cycle, with the reset free after it. The cover run
reaches an overflow, an overflow while a record is staged and another is on
the port, a last beat taken in the cycle a staged record starts, and the
watched record leaving. Every cover is reached in the first step. A second
cover run from reset (``ring_cover_reset``, depth 24) sends record 1 whole as
the watched record (step 20) and starts record 0's successor in the cycle its
last beat is taken (step 12).

Order builder bursts
--------------------

``ut_order_builder`` is proved with a 4-entry decision queue
(``QUEUE_DEPTH`` 4, ``QUEUE_RESERVE`` 1, ``RESULT_DEPTH`` 2) and four pairs
(``UT_NUM_PAIRS``). The harness sends free decisions, frame ends and commit
tokens, a free kill and a free ``i_ord_ready``, and can reset the builder in
any cycle after the first. A decision's ``basket`` flag is free, so pairs
and baskets mix in any order. The properties read the order port, the kill
input, the pairs of a good burst (``o_sent_valid``, ``o_sent_pairs``) and
the burst state (``state_r``, ``flush_r``, the held beat ``hold_r``, a
basket's leg b ``leg_b_r``, ``burst_frame_r``, the pairs of the open burst
``open_pairs_r`` and the flag of a good burst waiting for its take
``sent_wait_r``), and the harness reads the decision queue. The record
carries no leg count, so the harness makes a decision a basket exactly when
bit 0 of its order ID is set, and the properties read a group's leg count
from the order ID of its leg-a beat (``BASKET_FROM_ID``). Only the
properties read the order ID this way. The builder takes the leg count from
the decision's ``basket`` flag and a group's pair from its ``pair`` field,
and keeps both with the group. Order IDs are
free, so every sequence of pairs and baskets is still covered. In the
simulator, where the testbenches choose order IDs freely, ``ut_burst_props``
takes the count from the builder instead: the ``basket`` flag of the queue
head in the cycle the group's first beat is loaded (``hold_load``).
Neither reads the rest of the outcome path. The harness also reads the
builder's flag of a frame with an accepted decision (``frame_group_r``) for
the queue lemma below.

At the port, a burst is the run of beats taken from one beat after a last
beat up to the next last beat. The monitor keeps whether a burst is open,
how many legs of the open group are still due (two after a basket's leg a,
one after a pair's), the next leg number and the group's order ID, the frame
ID of the burst's first beat, and whether the reset flush beat is still due.
A zero-data beat with last and abort is the kill's cut (or the flush). It
also keeps the pairs named by the leg-a beats taken in the open burst (record
bytes 20 and 21), which is the reference for ``o_sent_pairs``. For example, a
good burst whose groups are for pairs 1 and 3 ends when the port takes its
last beat in cycle 40, and in cycle 41 ``o_sent_valid`` must be high with
``o_sent_pairs`` 4'b1010.

.. list-table:: Assumptions on the builder's inputs
   :header-rows: 1

   * - assumption
     - reason
   * - reset in the first cycle, no decision or token while in reset
     - risk shares the reset
   * - decisions and frame ends carry the frame ID of a harness counter,
       which each frame end moves on by one
     - risk passes a frame's decisions and then its frame end
   * - decision kind is never 3
     - the encoding
   * - no push into a full queue
     - risk's tokens fit in the reserve (the builder's own
       ``a_queue_room`` assertion)
   * - a decision is a basket exactly when bit 0 of its order ID is set
     - the properties' reference for a group's leg count; order IDs are
       otherwise free

.. list-table:: Burst properties
   :header-rows: 1

   * - property
     - statement
   * - ``b_group_order``
     - after a group's leg-a beat the next beats taken are its leg b and, for
       a basket, its leg c, with the same order ID, or the kill's cut. Only
       a group's last leg may carry last. Any other beat is leg a without
       last, or the cut. So a good burst ends on a group's last leg
   * - ``b_kill_cut``
     - a beat loaded into the port register in a cycle with ``i_kill`` high
       is the kill's cut (or the flush beat)
   * - ``b_one_frame``
     - every beat of an open burst but the cut carries the frame ID of the
       burst's first beat
   * - ``b_idle_closed``
     - while the builder is in ``B_IDLE`` after the flush, the port's burst
       is closed or its last beat is on the port
   * - ``b_flush_first``
     - the first beat taken after reset is the flush beat (zero data, last
       and abort)
   * - ``b_abort_open``
     - an abort beat is taken only inside an open burst, or as the flush, so
       an abort never follows a burst whose last beat was taken
   * - ``b_abort_last``
     - ``o_ord_abort`` is set only with ``o_ord_last``
   * - ``b_port_hold``
     - data, last and abort hold while ``o_ord_valid`` is high and
       ``i_ord_ready`` low
   * - ``b_sent_pairs``
     - in the cycle after the port takes a good burst's last beat,
       ``o_sent_valid`` is high and ``o_sent_pairs`` has exactly the pairs of
       the burst's leg-a beats
   * - ``b_sent_at_take``
     - ``o_sent_valid`` is high in no other cycle

The first three say together that every burst ends with a last beat. A
burst cannot run into another frame's groups, the builder never drops a
burst without its last beat, and the flush beat closes whatever a reset cut.
The last two say that the FSM learns of exactly the groups that became
outstanding, one cycle after the take, and never of a group of an aborted
burst or of a burst still waiting on the port.

The lemmas (``g_*``) state what each burst state leaves on the port. In
``B_LEG_B`` a basket's leg a is on the port, ``leg_b_r`` is its leg b and
the held beat its leg c. In ``B_HOLD`` the beat before the held one (leg a
of a pair, leg b of a basket) is on the port or taken and the held beat is
the group's last leg, in ``B_RELEASE`` the held beat is on the port or
taken, and in ``B_IDLE`` the port holds a burst's last beat or nothing of an
open burst.
``g_open_pairs`` ties ``open_pairs_r`` to the monitor: empty in ``B_IDLE``,
and otherwise the pairs of the leg-a beats taken plus that of a leg-a beat
still on the port. ``g_sent_wait`` says that ``sent_wait_r`` is set exactly
while a good last beat is on the port, and that ``o_sent_pairs`` then already
holds the burst's pairs. ``e_queue_frames`` in the harness holds the queue's
count and pointers, that only decisions and frame ends are queued, that a
queued decision is followed by an entry of its own frame (or, as the newest
entry, by the frame still arriving, with the builder's ``frame_group_r``
set), that an open burst's frame is at the head (or still arriving when the
queue is empty), that in ``B_RELEASE`` the head is a decision, and that a
queued decision is a basket exactly when its order ID is odd. ``g_hold``
also ties the held beat's leg to its order ID. Because the builder drops commits
and the end of a frame none of whose decisions got in, the queued frame IDs
can skip frames, so the lemma ties each entry to its neighbour rather than
to a count of frame ends. An earlier form that counted frame ends failed a
bounded run from reset at step 5: a decision and its frame end wait behind
a held port, the decision is killed, and the next, empty frame's end is
dropped.
The harness compares the burst state by its encoding (``B_IDLE`` 0,
``B_HOLD`` 1, ``B_RELEASE`` 2, ``B_LEG_B`` 3).

The proof is k-induction at depth 4, so it holds for groups of two and three
records in any mix and for bursts of any length. The cover run (depth 16,
from reset) reaches a good burst of two groups, a burst aborted by its
frame, a kill cut after a whole group, after a pair's leg a, after a
basket's leg a and after its leg b, a basket's leg c released as an
ordinary beat, a good burst of two groups that ends on leg c, a queue
reject, and ``o_sent_pairs`` naming two pairs. The builder's planted-bug
runs start from reset at depth 10.

Five more planted bugs on the basket path were run by hand with the same
bounded check (depth 10, from reset), each failing as it should: leg c sent
before leg b, leg b in place of leg c as the held beat, a basket started as
a pair, a pair made to wait for a leg b, all caught by ``b_group_order``,
and a basket's leg b sent under kill, caught by ``b_kill_cut``. They are
not yet rows of ``formal/run_proofs.py``.

Held message tags
-----------------

The book gives each BBO message a tag and skips the tags that the builder and
the log hold (*Interface specification*, Decision log, Message tags). Three
proofs cover this: one on the builder's held set, one on the log's, and one
on the allocator in the book. The status unit joins the two held sets with an
OR and no register, so the two unit proofs together give the set the book
reads. Each proof is k-induction at depth 4, so its result is unbounded.

Each unit counts per tag with ``ut_tag_hold``. Checking that count against a
second count of the same ports would only repeat the design, so the harness
instead lists every place in the unit where a decision or an outcome can sit,
with the tag it has there, and the property says that a tag's bit is set if
and only if one of those places holds an entry of that tag. In the builder
the places are the decision queue (decisions only, since frame ends carry no
tag), the member FIFO's RAM between its pointers and its head register, and
the outcome register while ``o_out_valid`` is high. In the log they are the
input register of the builder's outcome and, for each of the two outcome
queues, the RAM between its pointers, the read in flight and the three-entry
head buffer. A risk reject in its input register is not held yet, which is
the ``t_out + 2`` of the specification's table. Together with the counter,
this means a decision holds its tag from the cycle after it reaches the
builder until its outcome cycle, its outcome holds the tag in the log from
the next cycle until it leaves the queue, and nothing else holds a tag.

The builder harness also proves that every outcome names its decision's
pair (``p_out_pair``). The builder keeps each member's pair beside its order
ID rather than cutting it from the ID, whose layout is the FSM's. The
harness's order IDs are free, so it assumes that a decision carries its pair
in the low ``PAIR_W`` bits of its order ID and checks every outcome against
those bits. With four pairs that is bits 1 and 0, well away from the top two
bits that the builder read before it kept the pair, and the planted bug
``member_pair_from_id`` puts that read back and fails. In the simulator the
harness reads the top bits instead, because the testbenches number their
decisions as the FSM does.

As for the ring, the proof picks one tag at the start, free and fixed (the
watched tag), and the properties speak of that tag only. Because the tag is
free, the result holds for every tag. The simulator checks all 128 tags in
every cycle.

The builder is proved at the burst proof's sizes (queue 4, reserve 1, result
queue 2, four pairs, so the member FIFO has four entries). The log's queues
are proved with 4 entries instead of the 128 of ``AUD_QUEUE_DEPTH``. That
depth is a package constant with no override, so the harness sets the
``DEPTH`` of the two FIFO instances with ``defparam`` and reads
``ut_audit_queue`` unchanged. In the log harness the enable, both outcome
streams, the monitor's progress and the timestamp are free, so entries leave
whenever the head logic lets them. The allocator is proved at its production
size of 128 tags with a free held set in every cycle.

.. list-table:: Assumptions of the held-tag proofs
   :header-rows: 1

   * - proof
     - assumption
     - reason
   * - all
     - reset in the first cycle
     - one reset domain
   * - builder
     - no decision in reset, decision kind never 3
     - risk shares the reset, the encoding
   * - builder
     - no push into a full queue, no member into a full member FIFO
     - the builder's own ``a_queue_room`` and ``a_member_room`` assertions
   * - builder
     - a decision's pair is the low ``PAIR_W`` bits of its order ID
     - the reference for ``p_out_pair``; order IDs are otherwise free
   * - builder, log
     - at most four decisions or outcomes of the watched tag in the unit,
       counting those arriving (in the log, a reject in its input register
       counts)
     - one decision a fan-out lane, and the counts are 3 bits
   * - allocator
     - no header in the first three cycles after reset
     - frames are dropped until the initialisation walks end, over 1,000
       cycles after reset
   * - allocator
     - headers at least three cycles apart
     - as close as a BBO cut after its header and the next frame's first
       BBO can come

.. list-table:: Held-tag properties
   :header-rows: 1

   * - property
     - statement
   * - ``t_held`` (builder, log)
     - the watched tag's bit of ``o_tag_held`` is set exactly when one of
       the unit's places holds an entry of that tag
   * - ``p_out_pair`` (builder)
     - every outcome on ``o_out`` names the pair in its order ID's low bits,
       which is its decision's pair
   * - ``t_next_rule``
     - at a header, ``o_next`` is the first tag after the previous header's
       tag, counting modulo 128, whose bit in ``i_held`` was clear three
       cycles before, or the tag after the previous one when every other tag
       was held. After reset the previous tag counts as 127, so the first BBO
       takes tag 0 unless tag 0 was held
   * - ``t_free_tag``
     - a header never takes a tag that was held three cycles before while
       another tag than the previous one was free

The reference of ``t_next_rule`` in ``ut_alloc_props`` is a plain loop over
the 127 candidates, written apart from the allocator's rotate-and-group
search. For example, with tag 5 taken last and tags 6 to 9 held three
cycles before the next header, that header must take tag 10.

The lemmas are ``k_count`` in ``ut_held_props`` (the builder's count of the
watched tag equals the number of places holding it), ``e_queue`` and
``e_members`` in the builder's harness (queue count and pointers, only
decisions and frame ends queued, a decision at the head in ``B_RELEASE``,
member FIFO count, pointers and head flags), ``e_pairs`` there (every queued
decision, every member between the member FIFO's pointers and its head
keeps the pair of its order ID), ``e_rej_fifo`` and
``e_out_fifo`` in the log's harness (RAM count and pointers, head buffer and
read in flight at most three), ``e_count`` and ``e_rej_tracked``,
``e_out_tracked`` for the log's count, and ``k_base`` in ``ut_alloc_props``
(the allocator's current tag is the last one handed out).

The log's count is not summed over its RAMs, because a lemma that counted the
watched tag over every RAM slot made the induction slow. With the sum the log
proof took 56 s at 4 entries, with the trackers below 31 s at 4 entries and
72 s at 16, and neither form finished within 10 minutes at 128 entries (all
on this machine under other load). Instead ``ut_fifo_watch`` gives each entry of
the watched tag in a queue's RAM a tracker that holds its address from its
write to its read, and the lemmas compare slots and trackers one by one:
every tracker points at a stored entry of the watched tag, no two trackers
point at one slot, and every stored entry of the watched tag has a tracker.
The count lemma then adds the trackers to the entries outside the RAMs.

The cover runs start from reset. ``tags_bld_cover`` (depth 16) reaches a
member of the watched tag sent while another decision of the tag is in the
builder, a kill reject and a queue reject of the watched tag, and a
decision taken with the queue at its limit because the head leaves in its
arrival cycle (``c_taken_at_limit``, step 5).
``tags_log_cover`` (depth 16) reaches an outcome of the watched tag read
while another waits (step 6) and one lost to a full queue (step 10).
``tags_alloc_cover`` (depth 12) reaches a header that skips a held tag, one
that finds no tag free, one that wraps past 127 while skipping, and a
header three cycles after the previous one that skips (step 8). The
planted-bug runs are bounded: the builder's and the allocator's start from
reset at depth 10, and the log's at depth 6 from any state in which every
property and lemma holds, because a full queue needs more cycles from reset.

Planted bugs
------------

These are deliberate test bugs. ``formal/run_proofs.py`` applies each one to
a copy of its file in the build folder and runs a bounded check on the
properties alone, without the lemmas. The depth is 14 for the arbiter, 12 for
the pair tables, 10 for the builder's bursts, its held tags and the
allocator, 6 for the log's held tags and 5 for the ring (the last two from
the states described in `Held message tags`_ and `Decision log ring`_). The
run passes when the check fails with a
counterexample. The target prints the properties that failed, and the last
column below is what the latest run printed. A bounded check stops at the
first failing step, so a bug that breaks two properties may show either.

.. list-table::
   :header-rows: 1

   * - name
     - change
     - caught by
   * - ``live_end_keeps_expected``
     - a live packet that ends good does not advance ``exp_r``
     - ``a_good_unique``, ``a_good_increasing``, ``a_good_accounted``
   * - ``commit_ignores_boundary``
     - ``commit_go`` drops ``!msg_open_r``
     - ``a_commit_boundary``
   * - ``read_past_written``
     - ``rd_avail`` uses ``<=``
     - ``b_no_collision``, ``b_read_written``
   * - ``shadow_write_to_active_bank``
     - table writes address ``sel`` instead of ``!sel``
     - ``c_read_write_apart``
   * - ``select_flips_on_struct_clear``
     - the select vectors also flip on ``i_struct_clear``
     - ``c_pending_held``, ``c_select_at_pulse``
   * - ``commit_ends_at_risk``
     - the sequencer's busy flag follows risk's pulse alone
     - ``c_pending_held``
   * - ``globals_switch_at_risk``
     - the global risk values switch on risk's pulse instead of the limit
       pulse
     - ``c_global_at_limit_pulse``
   * - ``ring_discard_keeps_staged``
     - an overflow reads the slot just overwritten (``rd_addr`` is always
       ``rd_ptr_r``)
     - ``r_in_order``
   * - ``ring_fill_counts_discard``
     - the fill also grows on an overwriting write
     - ``r_fill_exact``
   * - ``ring_full_early``
     - the ring counts as full at 255
     - ``r_overflow_full``
   * - ``ring_last_early``
     - ``o_tlast`` on the seventh beat
     - ``r_last_at_seven``
   * - ``ring_record_cut_short``
     - the port register empties after the seventh beat
     - ``r_record_whole``
   * - ``ring_beat_without_ready``
     - the beat count advances without ``i_tready``
     - ``r_beat_held``
   * - ``held_beat_is_leg_a``
     - the held beat is built from leg a
     - ``b_group_order``
   * - ``leg_c_before_leg_b``
     - a basket's second beat is the held leg c instead of leg b
     - ``b_group_order``
   * - ``basket_leg_c_dropped``
     - the held beat of a basket is built from leg b, so leg c is never sent
     - ``b_group_order``
   * - ``basket_starts_as_pair``
     - a basket group goes from leg a straight to the held beat
     - ``b_group_order``
   * - ``leg_b_ignores_kill``
     - the kill switch is not seen while a basket's leg b is sent
     - ``b_kill_cut``
   * - ``good_end_continues_burst``
     - a good frame end does not end the burst, so the end token is sent
       as a group and the next frame's groups join the burst
     - ``b_group_order``
   * - ``good_end_without_last``
     - a good frame end sends the held beat without last
     - ``b_idle_closed``
   * - ``kill_in_hold_sends_nothing``
     - a kill after a group's leg a sends no cut
     - ``b_idle_closed``
   * - ``flush_without_abort``
     - the reset flush beat has last but no abort
     - ``b_flush_first``, ``b_group_order``, ``b_kill_cut``
   * - ``idle_kill_sends_abort``
     - a kill reject with no burst open also sends a cut
     - ``b_abort_open``
   * - ``abort_drops_last``
     - an aborting beat goes out without last
     - ``b_abort_last``, ``b_flush_first``, ``b_kill_cut``
   * - ``port_ignores_ready``
     - the port register loads whether or not the beat was taken
     - ``b_port_hold``
   * - ``aborted_pairs_kept``
     - an aborted burst leaves its pairs in ``open_pairs_r``, so they join the
       next good burst's
     - ``b_sent_pairs``
   * - ``sent_at_burst_end``
     - ``o_sent_valid`` follows the load of a good last beat instead of its
       take
     - ``b_sent_at_take``
   * - ``queue_reject_not_counted``
     - the builder's tag count leaves out decisions that the queue rejects,
       whose outcome still counts down
     - ``t_held``
   * - ``member_pair_from_id``
     - a member's outcome takes its pair from the top bits of its order ID
     - ``p_out_pair``
   * - ``held_from_old_count``
     - ``ut_tag_hold`` sets the held bit from the count before this cycle's
       changes, a cycle late
     - ``t_held``
   * - ``lost_outcome_stays_held``
     - a builder outcome lost to a full queue does not release its tag
     - ``t_held``
   * - ``pop_releases_other_head``
     - a read from one outcome queue releases the tag at the other queue's
       head
     - ``t_held``
   * - ``current_tag_is_candidate``
     - the allocator's search also considers the current tag
     - ``t_next_rule``
   * - ``last_free_of_group``
     - each group of 16 gives its last free tag instead of its first
     - ``t_next_rule``
   * - ``held_not_registered``
     - the allocator's copy of the held set is always empty
     - ``t_free_tag``, ``t_next_rule``

Results
-------

.. list-table:: ``make formal JOBS=1`` (one run at a time)
   :header-rows: 1

   * - run
     - engine
     - sizes
     - depth
     - result
     - seconds
     - CPU seconds
   * - ``arbiter_prove_small``
     - smtbmc bitwuzla, k-induction
     - small
     - 4
     - proved, unbounded
     - 6.1
     - 6
   * - ``arbiter_prove_medium``
     - smtbmc bitwuzla, k-induction
     - medium
     - 4
     - proved, unbounded
     - 17.2
     - 17
   * - ``arbiter_cover``
     - smtbmc bitwuzla, cover
     - small
     - 14
     - every cover reached
     - 40.3
     - 40
   * - ``cfg_prove``
     - smtbmc bitwuzla, k-induction
     - 256 pairs, 1,024 slots
     - 3
     - proved, unbounded
     - 65.4
     - 70
   * - ``cfg_cover``
     - smtbmc yices, cover
     - 256 pairs, 1,024 slots
     - 16
     - every cover reached
     - 22.2
     - 20
   * - ``ring_prove``
     - smtbmc bitwuzla, k-induction
     - 256 records
     - 4
     - proved, unbounded
     - 4.8
     - 4
   * - ``ring_cover``
     - smtbmc bitwuzla, cover
     - 256 records
     - 12
     - every cover reached
     - 1.1
     - 0
   * - ``ring_cover_reset``
     - smtbmc bitwuzla, cover
     - 256 records
     - 24
     - every cover reached
     - 1.4
     - 1
   * - ``burst_prove``
     - smtbmc bitwuzla, k-induction
     - queue 4, 4 pairs, pairs and baskets
     - 4
     - proved, unbounded
     - 5.0
     - 5
   * - ``burst_cover``
     - smtbmc bitwuzla, cover
     - queue 4, 4 pairs, pairs and baskets
     - 16
     - every cover reached
     - 20.0
     - 18
   * - ``tags_bld_prove``
     - smtbmc bitwuzla, k-induction
     - queue 4, 4 pairs, pairs and baskets
     - 4
     - proved, unbounded
     - 36.6
     - 32
   * - ``tags_bld_cover``
     - smtbmc bitwuzla, cover
     - queue 4, 4 pairs, pairs and baskets
     - 16
     - every cover reached
     - 11.0
     - 10
   * - ``tags_log_prove``
     - smtbmc bitwuzla, k-induction
     - queues of 4
     - 4
     - proved, unbounded
     - 48.2
     - 49
   * - ``tags_log_cover``
     - smtbmc bitwuzla, cover
     - queues of 4
     - 16
     - every cover reached
     - 20.8
     - 21
   * - ``tags_alloc_prove``
     - smtbmc bitwuzla, k-induction
     - 128 tags
     - 4
     - proved, unbounded
     - 9.5
     - 15
   * - ``tags_alloc_cover``
     - smtbmc bitwuzla, cover
     - 128 tags
     - 12
     - every cover reached
     - 13.0
     - 16
   * - planted bugs, arbiter
     - smtbmc bitwuzla, bounded
     - small
     - 14
     - all three caught
     - 7.0 to 92.3 each, a range taken together with the pair tables'
       runs before the basket window
     - not recorded
   * - planted bugs, pair and limit tables
     - smtbmc bitwuzla, bounded
     - 256 pairs, 1,024 slots
     - 12
     - all four caught
     - 35.0 to 102.4 each
     - 27 to 84 each
   * - planted bugs, ring
     - smtbmc bitwuzla, bounded
     - 256 records
     - 5
     - all six caught
     - 0.8 to 2.2 each
     - 0 to 2 each
   * - planted bugs, builder bursts
     - smtbmc bitwuzla, bounded
     - queue 4, 4 pairs
     - 10
     - fourteen of fourteen caught
     - 2.6 to 15.9 each
     - 2 to 14 each
   * - planted bugs, builder's held tags
     - smtbmc bitwuzla, bounded
     - queue 4, 4 pairs
     - 10
     - all three caught
     - 4.7 to 16.9 each
     - 3 to 14 each
   * - planted bugs, log's held tags
     - smtbmc bitwuzla, bounded
     - queues of 4
     - 6
     - both caught
     - 5.5 and 10.0
     - 5 and 10
   * - planted bugs, allocator
     - smtbmc bitwuzla, bounded
     - 128 tags
     - 10
     - all three caught
     - 8.6 to 9.3 each
     - 10 to 11 each

The depth of a k-induction run is its induction length, and its result holds
for every number of cycles. The depth of a cover or planted-bug run is the
number of cycles it explores, and its result says nothing beyond them.

The four builder rows above and the builder's planted bugs were run again
after the builder kept each member's pair and took the queue-limit rule of
risk, one run at a time with ``formal/run_proofs.py --only``, on this
machine at a load average of about 20 on eight cores. The log's held tags
and the ring were run again after the basket change in the same way, at a
load average of about 45 to 50, which is why their wall time is well above
their CPU time. The log's and the ring's runs all passed, in 95.7 s
(``tags_log_prove``), 54.2 s, 26.4 s, 2.7 s and 3.0 s, and their planted
bugs were all caught. The other rows are from one run of the whole target
(44 passed, none failed) before the basket change,
on this machine with other jobs on it, at a load average that fell from about
18 to about 5 on eight cores during the run. It took 6 min 59 s of wall time
and 7 min 31 s of CPU time, and its largest process used 0.31 GB. The CPU
seconds are those that sby reports for the run's own processes. A proof runs
its base case and its induction step as two processes, so its CPU time can
exceed its wall time. In that run every proof stayed well within the
240-second limit of a run, the longest being ``tags_log_prove`` at 48 s.
Under the load of the later runs ``tags_bld_prove`` took 129.9 s of wall
time, more than half the limit, for 55 s of CPU time.
An earlier run of the arbiter and pair-table proofs alone on a quiet machine
took 91 seconds, with 5.4 to 42.2 seconds a proof. The configuration unit's
rows (``cfg_prove``, ``cfg_cover`` and its four planted bugs) are newer:
they come from ``formal/run_proofs.py --jobs 1 --only NAME`` on the version
with ``WEIGHTED``, one run at a time at a load average of about 7 to 13 on
eight cores, and the whole target has not been run again since. The planted
bugs took 33.7 s (``shadow_write_to_active_bank``), 75.7 s
(``select_flips_on_struct_clear``), 43.7 s (``commit_ends_at_risk``) and
15.6 s (``globals_switch_at_risk``), all well within the 240-second
limit. ``make formal-large``
proves the arbiter at the large sizes in 109 seconds (quiet machine).

Simulation runs
---------------

The simulator runs the same property modules, in their concurrent SVA form.

* ``make unit-arbiter_props`` drives two arbiters, one at the small formal
  sizes and one at the production sizes, with the same random parser traffic:
  400 episodes of up to 52 packets per line with missing, bad, corrupted,
  repeated and swapped frames, skew of up to 30 cycles, random commits and
  windows, and a reset in mid-traffic in about a quarter of the episodes.
  Every property and lemma except the ``e_*`` ones is checked on both. The run
  also fails if either arbiter never forwards, withdraws, declares a loss,
  commits, replays, expires a window or refuses a frame.
* ``make unit-cfg_props`` runs the configuration unit's own tests with
  ``ut_cfg_pair_props`` bound into ``ut_cfg``, using its outstanding-commit
  flags and stage pulses, and its global risk values and their shadow. Here
  ``c_select_agree``, ``h_banks`` and ``h_idle_in_commit`` check the
  ordering and the access hold that the proof takes as assumptions. It also
  fails if no commit switches an entry or the global risk values.
  ``ut_cfg_entry_props`` is bound three times, on entries 3, 4 and 5 and
  slots 7, 1 and 12, with the real RAM wrappers and multipliers, and the run
  fails if a watched entry is never read as a basket or as weighted, or a
  watched slot never read on leg c's port with a nonzero limit.
* ``make unit-ring_props`` drives two rings, one alone with random records
  and the one inside ``ut_audit`` with random risk rejects and builder
  outcomes (from 600 cycles after each reset, once the history walk is done)
  and a monitor that has passed every cycle. It runs 40 episodes of 6,000
  cycles, each with its own write rate and ready rate and long port stalls,
  and a reset in mid-traffic in about a quarter of them. ``ut_ring_props`` is
  bound into every ``ut_audit_ring`` and checks every record on the port
  against a copy of what was written, and every lemma. The run also fails if
  either ring sends no record or never overflows.
* ``make unit-builder`` runs the builder's own tests with ``ut_burst_props``
  bound into ``ut_order_builder``, so every property and lemma, the sent
  pairs among them, is checked on its bursts of pairs and baskets, frame
  aborts, kills at every beat of a basket group, backpressure and resets.
* ``make unit-tags_props`` closes the loop of the message tags at the
  production sizes: the allocator harness, the builder harness (queue 8, 256
  pairs), the log harness (queues of 128) and the status unit's join. The
  allocator gives each header a tag, each message sends zero to four
  decisions 16 cycles later, which risk passes to the builder or rejects
  (0 to 50 percent, or 90 percent in about a quarter of the episodes), and
  frames of one to four messages end good or bad, some with a commit. The
  order port stalls for up to 3,000 cycles, the monitor's progress stalls
  for up to 3,000 cycles (cut short once more than 90 tags are held, so that
  a tag never comes round while its message is still on its way to risk),
  and the log is switched off and the kill set now and then. It runs 16
  episodes of 10,000 cycles with a reset in mid-traffic in about a quarter
  of them, and headers three cycles apart where the traffic allows.
  ``ut_held_props`` checks all 128 tags in every cycle on the builder, the
  log and the joined set, with the counts as lemmas, and ``ut_alloc_props``
  checks every header. The run also fails if no header comes three cycles
  after the previous one, no header skips a held tag, a header finds no tag
  free, any outcome kind never occurs, or the log never reads, loses an
  outcome or loses a reject. A quarter of its decisions are baskets. Four
  more episodes run the specification's traffic for the held-tag bound
  (*Integrity monitor*, Message tags), one a group mix, and fail if the
  count of held tags passes the bound or stays below one frame's 45.

.. list-table:: ``make unit-arbiter_props`` events and ``make unit-cfg_props``
   :header-rows: 1

   * - run
     - good ends
     - withdrawn
     - losses
     - commits
     - replays
     - expiries
     - refusals
     - failures
   * - arbiter, small sizes
     - 6,162
     - 146
     - 1,441
     - 2,922
     - 3,665
     - 1,447
     - 3,395
     - 0
   * - arbiter, production sizes
     - 7,493
     - 156
     - 654
     - 2,842
     - 4,584
     - 666
     - 1,087
     - 0
   * - configuration unit tests
     -
     -
     -
     - 321 switching an entry, 39 switching the global risk values
     -
     -
     -
     - 0

.. list-table:: ``make unit-ring_props``, ``make unit-builder`` and ``make unit-tags_props``
   :header-rows: 1

   * - run
     - events
     - failures
   * - ring alone
     - 14,136 records sent, 109,180 overflows, 146,790 stalled cycles
     - 0
   * - ring in the log unit
     - 12,657 records sent, 138,517 overflows, 130,039 stalled cycles;
       6,305 records with 2 legs and 6,352 with 3, each matching its outcome
     - 0
   * - builder unit tests
     - 622 groups sent, 74 frame aborts, 77 kill aborts, 50 queue rejects,
       45 kill rejects, sent pairs checked at 62 takes, 193 basket groups,
       kill cuts of a basket group after its leg a 6 times, after its leg b
       10 times and after its released leg c 3 times
     - 0
   * - message tags (``make unit-tags_props``)
     - 29,081 headers (4,776 three cycles after the previous one), 1,061
       held tags skipped, none that found every tag held, at most 92 tags
       held at once in the random episodes. 40,351 decisions passed and
       20,694 rejected by risk. 12,909 sent, 3,454 frame aborts, 46 kill
       aborts, 23,437 builder rejects. 51,574 outcomes read by the log,
       2,563 outcomes and 2,762 rejects lost. 236,693 cycles checked. On
       the specification's traffic (106 frames of 45 messages, 33 port
       stalls at a waiting last beat) at most 49 tags held with four pairs a
       message, 50 with two baskets, 49 with two pairs and a basket and 52
       with one group, against the bound of 53
     - 0

``make unit-tags_props`` takes about 8 s of wall time and 32 s of CPU time
(the simulator runs several threads) and up to 1 GB. ``ut_burst_props`` is
bound into its builder as well, so the burst properties also run on its
traffic.

Planted faults in the simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are deliberate test bugs too. ``make props-planted`` (outside CI,
``scripts/props_planted.py``) copies the repository into the build folder
once for each, applies the change there and runs the test. A fault counts as
caught only when the test fails on an assertion of the named property. A
build error, a pass or a failure elsewhere counts as not caught. The latest
run caught all nine in 50 s of wall time with two at a time.

.. list-table::
   :header-rows: 1

   * - name
     - change
     - test
     - caught by
   * - ``held_from_old_count``
     - ``ut_tag_hold`` sets the held bit a cycle late
     - ``unit-tags_props``
     - ``t_held``
   * - ``queue_reject_not_counted``
     - the builder's count leaves out queue rejects
     - ``unit-tags_props``
     - ``t_held``
   * - ``lost_outcome_stays_held``
     - a lost builder outcome keeps its tag in the log
     - ``unit-tags_props``
     - ``t_held``
   * - ``pop_releases_other_head``
     - a read from one log queue releases the other queue's head tag
     - ``unit-tags_props``
     - ``t_held``
   * - ``join_drops_log``
     - the status unit passes only the builder's held set to the book
     - ``unit-tags_props``
     - ``t_held`` of the joined set
   * - ``last_free_of_group``
     - each group of 16 gives its last free tag
     - ``unit-tags_props``
     - ``t_next_rule``
   * - ``held_not_registered``
     - the allocator's copy of the held set is always empty
     - ``unit-tags_props``
     - ``t_free_tag``
   * - ``aborted_pairs_kept``
     - an aborted burst's pairs join the next good burst's
     - ``unit-builder``
     - ``b_sent_pairs``
   * - ``sent_at_burst_end``
     - ``o_sent_valid`` follows the load of the last beat, not its take
     - ``unit-builder``
     - ``b_sent_at_take``

The formal planted bug ``current_tag_is_candidate`` is not in this list,
because it shows only when every tag but the current one is held, which the
random traffic never reaches.

Murphi model of the arbiter
---------------------------

The arbiter's ordering rules also have a message-level Murphi model
(``model/arbiter_msg.m``), which the design document describes (*Feed
arbiter*, Model checking). Two lines send the headers and verdicts of packets
0 to NP - 1 with faults chosen by the checker, and the model checks that no
packet is forwarded good twice or ahead of a lower one that was neither
forwarded nor declared lost, that no forwarded packet is declared lost, and
that nothing deadlocks. With one fault in a run it also checks that every
packet is forwarded and none is declared lost. ``make model`` runs it with
rumur (the Debian package), compiled with ``-O2 -mcx16`` on two threads, and
fails if a run finds an error or takes more than five minutes. It is not
part of CI.

The standby queues have the RTL's 128 descriptors. The packet counts are cut
down to what finishes in a few minutes. On an idle machine six packets with
three faults took 185 seconds (expiry at any time) and 272 seconds (start
after reset), close to the five-minute limit, so the target runs five.

.. list-table:: ``make model``
   :header-rows: 1

   * - run
     - packets
     - descriptors
     - faults
     - expiry
     - start
     - states
     - seconds
     - result
   * - ``single8``
     - 8
     - 128
     - 1
     - after the lines
     - known
     - 1,590,351
     - 87
     - no error
   * - ``multi5``
     - 5
     - 128
     - 3
     - any time
     - known
     - 978,709
     - 45
     - no error
   * - ``reset5``
     - 5
     - 128
     - 3
     - any time
     - after reset
     - 1,073,661
     - 47
     - no error

The whole target took 3 minutes 24 seconds on a busy machine. ``make -C
model counterexamples`` still finds the two known counterexamples with one
and two descriptors (575 and 1,988 states), and the runs at today's sizes
found no new one.

A queue of 128 descriptors never fills in these runs. A line's queue is
sorted and holds each sequence once, so it never holds more than NP + 1
descriptors, and the runs with 128 descriptors reach exactly the states of
runs with NP + 1 (four packets gave 16,061, 233,603 and 260,893 states with
either). The model therefore says nothing about what happens when a queue or
the ring of 1,024 words is full. The counterexamples show that with replay
time unbounded any finite queue can lose a packet, so the queue's size rests
on the timing argument of the design document (*Feed arbiter*, Latency) and
on the simulation tests. The model has no time, words, commits, statistics or
frame IDs either (*Feed arbiter*, What the model leaves out).

What is not proved
------------------

* The arbiter is not proved at the production sizes. With 1,024 ring words,
  364-word frames, 16 descriptors, a 32-bit timer and ``SEQ_SPACE`` of 64,
  the induction step failed on ``b_ring_room`` in a run made before the
  commit skid was added, because the lemmas bound the ring's use only
  through neighbouring descriptors, and 16 of them can wrap the pointer
  arithmetic. A lemma on the sum of the queued words left that
  induction step unfinished after 25 minutes and stalled the large proof,
  so it is not kept. The production sizes run in the simulator only.
* Sequences stay below ``SEQ_SPACE``, so neither a wrap of the 64-bit
  sequence nor a loss count of more than ``SEQ_SPACE`` is covered.
* No progress property is proved: not that a packet delivered good by either
  line is forwarded, not that a loss is declared only when needed, and not
  that a commit leaves within a bound. The unit test and the Murphi model
  cover the first two, and the commit wait is bounded only by the frame
  length. The arbiter's own assertions that a waiting commit takes the first
  boundary and that the skid drains (``a_commit_first_boundary``,
  ``a_skid_drains``) run in the simulator only.
* The content of a forwarded packet (its words, in order) is not proved.
  ``make unit-arbiter`` checks it against the reference model.
* ``a_one_source`` and the lemmas read the arbiter's internal signals and
  compare its local enums by their encodings (``FWD_LIVE`` 1, ``FWD_REPLAY``
  2, ``RP_BODY`` 1). A change to those signals or encodings needs the
  harness, the testbench and the planted bugs updated, and a planted bug
  whose line is gone fails the target.
* For the pair and limit tables, the harness assumes what ``ut_cfg``
  provides (the access hold while the sequencer is busy, table pulses in
  stage order). The proof covers the commit sequencer's pulses and busy flag
  and when the global risk values switch, but not the rest of ``ut_cfg``
  (the address decode of the pair, basket and limit windows among it), the
  read-back of the global risk values, or the stages that raise the pulses
  as the token passes. The simulator checks the ordering and the hold on the
  unit tests' traffic only.
* The data properties follow a subset of the entry: ``ENABLE``,
  ``WEIGHTED``, ``BASKET``, the three slots, ``BETA``, ``BETA_C``, ``SIZE``,
  ``GEN`` and the two signs. ``K``, the thresholds and the other sizes share
  the same RAM words and selects but are not compared, and the derived ``QTY_B`` and
  ``QTY_C`` are left to the unit tests, because a multiplier in the model
  would slow the proof. The comparator and bucket tables are covered by the
  select properties only.
* ``e_flight`` names the sequencer's states by their encodings (``S_IDLE``
  0, ``S_MUL`` 3, ``S_RND`` 4, ``S_WR`` 5) and reads its request and record
  registers, and the data lemmas read the RAM wrappers' arrays
  (``g_array.mem_r``). A change to those needs the harness and the property
  testbench updated.
* The cover and planted-bug runs of the pair tables start after the walk, so
  a fault that needs the walk itself shows only in the proof.
* The ring is proved alone. The queues, the build pipeline and the counter
  that turns ring overflows into ``ST_LOG_OVERFLOW`` pulses are not, and
  neither is the fill interrupt. In the simulator the properties also run
  on the ring inside ``ut_audit``.
* The ring's cover and planted-bug runs start from states in which the
  properties and lemmas hold, not from reset, because an overflow needs 256
  writes. Such a state need not be reachable, so a counterexample there
  could in principle be spurious, and the covers only show that the events
  are consistent with the invariants. The proof itself starts from reset.
* The builder is proved with a 4-entry queue and four pairs, not the
  production 8 entries and 256 pairs, and the log's outcome queues with 4
  entries, not 128. The production sizes run in the simulator only.
* The burst proof leaves the rest of the outcome path open: the result FIFO,
  the outcomes on ``o_out`` and their order, and the stage events. The
  held-tag proof reads the member FIFO and ``o_out`` only as places where a
  decision sits, so it shows that every decision of the watched tag leaves
  the builder with one outcome of that tag, but not which outcome, nor that
  it names the same decision.
* No progress property is proved for the builder, neither that a burst's last
  beat goes out once its frame end reaches the head of the queue, nor that
  groups leave in decision order. The group order covers the leg and order
  ID of each beat only. The record bytes, the decision order and the beats
  under kill are checked by ``make unit-builder``.
* The builder's environment is assumed. Risk sends a frame's decisions
  before its frame end and never pushes into a full queue. The simulator
  checks only what the unit tests send.
* The builder's properties read ``state_r``, ``flush_r``, ``hold_r``,
  ``burst_frame_r``, ``open_pairs_r`` and ``sent_wait_r``, and the harness
  the queue's ``mem_r``, pointers and count, ``q_push``, ``q_full``,
  ``q_pop`` and ``frame_group_r``. A change to those names or to the burst
  state's encoding needs the harness, the bind file and the planted bugs
  updated.
* The room in the builder's member FIFO (``a_member_room``) and the rule of
  at most four decisions of a message at once are assumed, not proved. A
  tag handed out again while decisions of its earlier message are still in
  the builder or the log breaks that rule, and with it the 3-bit counts.
  The monitor reports such a reuse (``VIO_TAG_REUSE``).
* The held-tag proofs tie a hold to the units' ports and queues, not to the
  specification's ``t_risk`` and ``t_log``. Risk, which places its stage
  against the builder's arrival, and the log's build pipeline behind the
  queues are not in them.
* A message's tag is not held between the book and risk, as specified. The
  allocator proof says nothing about such tags in flight: one can be handed
  out again while its earlier message is still on the way to risk, when
  every other tag is held or the free tags come round faster than the
  message travels.
* The allocator judges holds three cycles old, as specified. A tag held
  only in the last three cycles before a header can be handed out, and one
  freed in those cycles is skipped. ``t_free_tag`` is stated against the
  held set of three cycles before.
* The join of the two held sets in ``ut_event_map`` is not in a proof.
  ``make unit-tags_props`` checks the joined set in every cycle.
* The held-tag harnesses read the builder's queue, member FIFO (its RAM
  ``g_array.mem_r``, pointers, ``stored_r``, ``head_valid_r``,
  ``head_fresh_r``), ``member_push``, ``member_full``, ``member_pop``,
  ``state_r`` and ``u_tag_hold.count_r``, and copy the layout of its private
  ``member_t``. The log's harness reads the queue's input registers, the two
  FIFOs' RAMs, pointers, counts, read flags, read data and head buffers, and
  ``u_tag_hold.count_r``, and the allocator's harness reads ``base_r``. A
  change to those needs the harnesses and the planted bugs updated.
