Formal proofs
=============

We prove two things with SymbiYosys: that the feed arbiter's message stream
is well framed, in order and free of duplicates, and that the pair tables in
the configuration unit switch banks only at their own stage's commit pulse.
Both are the kind of property that simulation misses most easily, because
the failing case needs an unlikely alignment of two lines, a bad verdict and
a commit. The arbiter is proved at reduced sizes, the pair tables at the
production size. ``make formal`` runs every proof, the cover runs and the
planted-bug runs, and prints ``N passed, M failed``. It exits non-zero if any
run does not end as expected, and a run that times out, errors or leaves the
proof undecided counts as failed.

How the proofs are built
------------------------

Each unit has a formal harness (``formal/arbiter/ut_arbiter_formal.sv``,
``formal/cfg/ut_cfg_pair_formal.sv``) whose inputs are free, apart from the
assumptions listed below. The properties sit in a separate module
(``ut_arbiter_props``, ``ut_standby_props``, ``ut_cfg_pair_props``) with small
monitors, such as the sequence of the open packet or a bitmap of the
sequences forwarded good. Yosys reads SystemVerilog through ``read_slang``,
which takes a clocked ``assert property`` of one expression but no
implication, so with ``FORMAL`` defined each property is one expression over
the monitors. Without ``FORMAL`` the same module states the same properties
as concurrent SVA with implications and ``until_with``, and the simulator
runs them (see `Simulation runs`_).

The proofs are k-induction with ``smtbmc`` and bitwuzla at depth 4. Induction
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

Pair tables
-----------

``ut_cfg_pair`` is sized by ``NUM_PAIRS`` in ``ut_pkg`` and has no size
parameters of its own, so we prove it at the production size of 256 pairs.
The harness plays the part of ``ut_cfg``: it accepts a commit only when no
software access is in flight, passes each stage's pulse to the table only
while that stage's commit is outstanding, and holds software accesses until
every stage has pulsed.

.. list-table:: Assumptions on the pair tables' inputs
   :header-rows: 1

   * - assumption
     - reason
   * - reset in the first cycle, no access or stage read in reset
     - one reset domain
   * - a software access starts only when none is in flight, after the
       initialisation walk and while no commit is outstanding
     - ``ut_cfg`` holds pair accesses with ``pready`` from the accepted
       commit until risk's pulse
   * - a commit is accepted only when none is outstanding and no access is in
       flight
     - APB takes one transfer at a time, and ``COMMIT`` writes wait too
   * - a stage pulses only after every earlier stage has pulsed
     - the commit token passes the stages in order
   * - no stage read before the initialisation walk ends
     - frames are dropped until then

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

Together these give the epoch rule of the configuration unit at the tables:
a stage that reads an entry between two of its pulses reads the same bank,
and software only ever writes the other one. The lemmas are ``h_banks`` (a
table whose pulse has passed holds the switched selects of one still
waiting) and ``h_idle_in_commit``, plus ``e_access`` on the harness.

The initialisation walk takes 512 cycles, more than a bounded run can
afford, so the cover run and the planted-bug runs start from the state that
the walk leaves (walk done, sequencer idle, select and pending vectors
cleared). The proof itself starts from reset. The cover run (depth 16)
reaches a completed shadow write, a stage read between two pulses of one
commit, and a select switched by risk's pulse.

Planted bugs
------------

These are deliberate test bugs. ``formal/run_proofs.py`` applies each one to
a copy of its file in the build folder and runs a bounded check (depth 14
for the arbiter, 12 for the pair tables) on the properties alone, without
the lemmas. The run passes when the check fails with a counterexample.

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
     - ``b_read_written``
   * - ``shadow_write_to_active_bank``
     - table writes address ``sel`` instead of ``!sel``
     - ``c_read_write_apart``
   * - ``select_flips_on_struct_clear``
     - the select vectors also flip on ``i_struct_clear``
     - ``c_select_at_pulse``

Results
-------

.. list-table:: ``make formal`` (two runs at a time)
   :header-rows: 1

   * - run
     - engine
     - sizes
     - depth
     - result
     - seconds
   * - ``arbiter_prove_small``
     - smtbmc bitwuzla, k-induction
     - small
     - 4
     - proved, unbounded
     - 5.4
   * - ``arbiter_prove_medium``
     - smtbmc bitwuzla, k-induction
     - medium
     - 4
     - proved, unbounded
     - 17.4
   * - ``arbiter_cover``
     - smtbmc bitwuzla, cover
     - small
     - 14
     - every cover reached
     - 42.2
   * - ``cfg_prove``
     - smtbmc bitwuzla, k-induction
     - 256 pairs
     - 4
     - proved, unbounded
     - 19.7
   * - ``cfg_cover``
     - smtbmc bitwuzla, cover
     - 256 pairs
     - 16
     - every cover reached
     - 24.6
   * - planted bugs
     - smtbmc bitwuzla, bounded
     - small, 256 pairs
     - 14, 12
     - all five caught
     - 2.9 to 22.5 each

The whole target took 91 seconds with two runs at a time (149 seconds in an
earlier run while the machine was busy with other jobs). ``make formal-large`` proves the
arbiter at the large sizes in 109 seconds.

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
  flags and stage pulses. Here ``c_select_agree``, ``h_banks`` and
  ``h_idle_in_commit`` check the ordering and the access hold that the proof
  takes as assumptions. It also fails if no commit switches an entry.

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
     - 303 switching
     -
     -
     -
     - 0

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
* For the pair tables, the harness assumes what ``ut_cfg`` provides (the
  access hold, pulses in stage order). The proof does not cover ``ut_cfg``
  itself, the limit table, the global risk values, or the stages that raise
  the pulses as the token passes. The simulator checks the ordering and the
  hold on the unit tests' traffic only.
* The select rule and the write address together keep a stage's data for an
  entry fixed between its pulses. The data read back from the RAM is not
  itself compared across reads.
* The cover and planted-bug runs of the pair tables start after the walk, so
  a fault that needs the walk itself shows only in the proof.
