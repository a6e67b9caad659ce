Planted faults
==============

The planted faults (mutants) measure whether the unit testbenches catch real
RTL bugs. Each row of ``dv/mutants/mutants.tsv`` is a deliberate test bug: a
one-line change to one RTL file, named by file, line, old text and new text,
together with the unit test that must catch it. A fault is only ever applied
to a copy of the repository. The RTL itself never holds a fault, and no
define or parameter switches one on.

The table
---------

.. list-table::
   :header-rows: 1

   * - column
     - meaning
   * - ``id``
     - row number, never reused
   * - ``unit``
     - unit whose files the row was drawn from
   * - ``file``, ``line``
     - the changed line
   * - ``kind``
     - ``control`` or ``data`` (see below)
   * - ``operator``
     - the change, for example ``eq-to-ne`` or ``zero-to-one``
   * - ``old``, ``new``
     - the line before and after the change, without its indent
   * - ``test``
     - make target that must fail with the fault in place (see Running)
   * - ``waiver``
     - empty, or a one-sentence reason why the row may survive
   * - ``proof``
     - empty, or the eqy configuration that proves the row equivalent

Drawing rows
------------

Rows are drawn by ``scripts/mutants.py draw`` from a list of RTL files. The
script collects every line that holds one of its operators (``==``, ``!=``,
``&&``, ``||``, ``<``, ``>=``, a spaced ``+`` or ``-``, ``1'b1``, ``1'b0``,
a logical ``!`` and a spaced ``&``), leaving out comments, declarations,
preprocessor lines and assertion blocks. A line is a control line when it
holds ``if``, ``case``, ``else``, a handshake or state word (``valid``,
``ready``, ``busy``, ``full`` and the like) or a logical ``&&`` or ``||``,
and a data line otherwise.

Control and data lines are shuffled separately with ``shuf``, which reads
its randomness from a byte stream seeded by ``--seed`` (the seed plus one
for data lines), so a draw can be repeated exactly. Half of the rows,
rounded up, come from control lines. On each drawn line the first operator
of the script's fixed list is changed. As an example::

   python3 scripts/mutants.py draw --unit book --test unit-book --count 4 \
       rtl/book/ut_book.sv rtl/book/ut_book_issue.sv

With ``--since COMMIT`` only lines that were added after that commit (by
``git diff``) are candidates, so a later draw covers the logic that came in
since the last one.

The table is committed before any run. A row leaves it only if its fault
does not build or its line is gone (``scripts/mutants.py prune`` removes
the rows that the last report marks so), and later draws only add rows with
new IDs. Old and new texts are never edited.

Rows 20 and 22 left the table when risk took its global values from the
decision and moved its position engine into its own module: the size check
no longer reads ``i_gcfg``, and ``e1_valid_r`` no longer stands in
``ut_risk.sv``, so both lines are gone. Their logic is covered by the new
risk rows 46 to 49 only where those rows' lines fall.

Row 21 left the table when risk's S1 stopped comparing the write port's
slot with each leg's. Those compares now run in the start cycle, against
the slots that the leg b reservation and the engine hold a cycle ahead, so
the row's line is gone. Rows 46, 48 and 49 name their lines in
``ut_risk_engine.sv`` as they stand after the engine's held write was added.

A third draw took rows 46 to 59 from the lines added since the second
(``--since f513338``, seed 7): four in risk (its engine, the take-back and
the buckets), one each in the book's tag allocator, the held-tag counters,
the status unit, the builder, the estimator, the book's boundary, the
configuration unit's commit and the arbiter's replay start, and two in the
pair FSM. Eleven of them are control lines. The status unit's row was drawn
against ``make test-status``, the top-level tests that read the counters and
interrupts it maps.

Rows 14 and 39 left the table when the estimator and the FSM's report pipe
took a third leg. Row 14's line, which cleared leg b's valid bit in the
prior record, became a loop over the legs, and row 39's release read enable
now names a different signal, so both lines are gone. Row 53's line moved
unchanged from ``ut_pair_fsm.sv`` into the FSM's entry module
``ut_fsm_entries.sv`` when the FSM was split, and the row follows it there.

A fourth draw took rows 60 to 67 over risk's check stage, which had no row
since rows 20 to 22 left. The script drew over the whole of ``ut_risk.sv``
with seed 1, and the first four control rows and the first four data rows,
in the script's order, that fall on the check stage (the entry, limit and
band functions and S1's checks up to the pass) were kept. A fifth draw took
rows 68 to 79 from the lines that three-leg baskets added (``--since
d78a63e``, seed 1): two each in the configuration unit, the book, the
estimator, the FSM and the builder, then one in risk and a third in the
FSM, each of those two drawn alone with ``--count 1``, which takes a control
line, because only four of the first ten were control lines. So half of
the twelve rows are control lines.

Running
-------

``make mutants`` runs ``scripts/mutants.py run`` over the whole table, one
row per job. For each row the repository is copied to
``build/mutants/m<ID>`` (without ``build`` and ``.git``), the line is
checked against ``old`` and replaced, and the row's test runs in the copy.
One unit can be run alone, for example::

   python3 scripts/mutants.py run --unit book --jobs 4

A row's test is the shortest make target that exercises its unit and still
fails with the fault in place, because every row runs its test again. For
most rows that is the unit's testbench (``unit-NAME``). The log rows (41 to
44) and the status row (52) have no unit testbench, so they run one
top-level test, ``test-top-NAME``, which is ``make test-top`` cut to the
test NAME. Rows 41 to 44 run ``test-top-kill_mid_burst`` and row 52 runs
``test-top-four_pairs_limit``. Each of these was the shortest of the suites
they ran before (``make test-log`` and ``make test-status``) that failed
with the row's fault, and each passes on the clean RTL. The longer suites
still run in ``make test``.

When edits above a row's line have moved it, the script finds the newest
commit whose file holds the row's old text at the row's line and carries
that line through the diff from there to the working tree. So the fault
lands on the same statement, and a statement with the same text elsewhere
in the file is never taken. A row whose line was itself edited, or whose
fault does not build, counts as a failure of ``make mutants`` until the
row is pruned.

.. list-table::
   :header-rows: 1

   * - verdict
     - meaning
   * - killed
     - the test failed: a simulator error or fatal, a failed check, the
       testbench's cycle watchdog, or a failing post-run checker
   * - survived
     - the test passed with the fault in place
   * - survived, proved equivalent
     - the test passed, and the row's proof record matches today's files
   * - survived, proof out of date
     - the test passed, and the row has a proof column but no record of a
       proof of today's files, which fails like a plain survivor
   * - build error, row to be pruned
     - the copy did not compile, which is never a kill
   * - line gone, row to be pruned
     - the line no longer holds ``old``, usually because the RTL changed

A test that runs past the script's wall-clock limit (30 minutes a row)
stops the run with an error and is never a kill. The report goes to ``build/mutants/report.tsv``, and the
log of every row that was not killed to ``build/mutants/m<ID>.log``.

A survivor must get a new test that kills it, or be proved equivalent to
the original, which means that the fault changes nothing the unit's ports
show under their protocols, only power or a state that reset or the
protocol makes unreachable. At most two rows of the whole table may be waived, each with
its reason in the ``waiver`` column.

Equivalence proofs
------------------

A proof compares the original module (gold) with a copy that has the row
applied (gate) using eqy. ``formal/mutants/prove.py`` takes the row from the
table, writes the mutated copy under ``build/eqy/m<ID>`` (or under the
folder given by ``--work``), fills in the row's configuration
``formal/mutants/m<ID>.eqy`` and runs eqy::

   python3 formal/mutants/prove.py 24

The script exits non-zero unless eqy passes every partition, so a failed,
unknown, timed-out or crashed partition is no proof. Both designs are read
with ``read_slang`` and ``SYNTHESIS`` defined, so the assertions and the
simulation-only X of a RAM read that collides with a write are outside the
proof.

eqy pairs the nets of the two designs by name and proves each pair equal,
assuming that the state paired by name starts equal in both. The register
that a fault changes, and the logic between it and the output where its
effect is masked, are left unpaired. That part is proved sequentially with
the ``sby`` strategy and ``abc pdr``, from any start value in the gate and
an undefined one in the gold. We do not use eqy's ``sat`` strategy,
because on the row 12 control below it reported a pass for a partition
that ``abc pdr`` shows to differ.

eqy splits the design into one partition for every paired bit by default,
which gives the book about 2,500 partitions and a solver start for each.
Every configuration therefore joins the bits of a net into one partition
(``join *`` in its ``collect`` section). The solver and strategy are the
same, and a partition now proves a whole net at once, so the book has
about 200 to 400 partitions and its proofs finish in about two minutes on
three jobs.

``prove.py`` sets ``TMPDIR`` to ``/tmp`` for the solver, as ABC can hang
under a long one. After a full pass it writes the row's record to
``formal/mutants/proved.tsv``: a digest of the row's change and of every
file the proof reads (its configuration, the RTL files and harness it
names), the commit, the partition count, the strategy and the time. The
digest is taken before the run, so an edit made while it runs leaves the
record out of date. ``make mutants`` counts a survivor with a proof as
proved only while its record's digest matches the files as they stand,
and otherwise as failed with the verdict ``proof out of date``. It does not
run the proofs. The state of every proof can be listed without a run::

   python3 scripts/mutants.py proofs

Each proof wraps the module in a small harness under ``formal/mutants``
that states the protocol the fault hides behind. All other ports are
compared unchanged.

.. list-table::
   :header-rows: 1

   * - row
     - harness
     - what it restricts
   * - 12
     - ``book_protocol.sv``
     - drops a BBO ask price that no ID token has preceded since reset
   * - 13
     - ``book_read_view.sv``
     - shows ``o_bk_rd_data`` only in the cycle of ``o_bk_rd_done``,
       from the first reset on
   * - 24
     - ``id_fifo_view.sv``
     - shows ``o_rdata`` only while ``o_valid`` is set, from the first
       reset on, at the order builder's size (256 entries of 32 bits)
   * - 36
     - none
     - nothing: ``ut_mon_bank`` and ``ut_mon_ts_fifo`` are black boxes in
       both designs, and the monitor's own ports are compared unchanged
   * - 65
     - none
     - nothing: risk's queue, buckets, totals, take-back and engine and its
       RAMs are black boxes in both designs
   * - 71
     - none
     - nothing: the book's four submodules are black boxes in both designs,
       as for rows 12 and 13, and the book RAM is kept
   * - 75
     - none
     - nothing: ``ut_pair_fsm`` with its FIFOs, multipliers, store, reports,
       hedge test and release pick as black boxes in both designs
   * - 81
     - none
     - nothing: ``ut_booth_mult`` alone, at the estimator's hedge shape
       (16 x 45, rounded by 12 bits)
   * - 101, 102
     - none
     - nothing: ``ut_est_merge`` alone, which has no state
   * - 112, 113
     - ``book_state_view.sv``
     - shows the read ports of ``ut_book_state`` only from the first reset
       on, with the flags mapped to registers at 8 slots

In the book proofs ``ut_book_state``, ``ut_book_fanout``, ``ut_book_issue``
and ``ut_book_tags`` are black boxes in both designs. They are the same files
on both sides, and eqy proves their inputs equal, so only ``ut_book``'s own
logic and RAM are compared. The book RAM itself stays paired, so eqy checks
that both designs write it identically.

Each harness was also run against a version that must fail, and failed
(run by hand, not kept as a target): row 24 with a second fault that keeps
a fetch from marking the head fresh, row 13 without the read mask, and row
12 without the stream filter. The two book controls were run again after
the book's harnesses gained its credit, table strobe, stage event and held
tag ports, and eqy found partitions that differ in both (``decisive`` for
row 12, the read view for row 13). Both controls failed in the same
partitions again on today's book with the nets joined (commit b4571b0, one
of 180 and one of 375 partitions).

The surviving rows
------------------

Row 10 (``ut_book_issue.sv`` line 201, ``older != '0`` to ``older == '0``)
stops the count of held frame-end and commit records older than the
current BBO from going down, so every later lane of that BBO is dropped
once such a record has left. It is visible at the ports whenever a record
waits in the hold queue as a BBO starts. ``test_hold_release`` in
``tb_book.sv`` stalls the estimator and sends eleven records, three of
which spend the book's credits and wait in the estimator's skid buffer
while eight fill the queue. It then sends a commit that waits in the hold
queue and disables the pairs of lanes 0 to 2 of the next BBO, and resumes
the estimator at that BBO's ask price. The commit leaves while lane 0 fails
its leg check, so the book's rules admit lane 3 with no drop. With the
fault lane 3 is dropped and counted, and the test fails.

Row 12 (``ut_book.sv`` line 307) resets ``bbo_hit_r`` to one. The flag is
cleared by every ID token and rewritten by every lookup result, so the
fault only acts on an ask price that arrives after reset before any ID
token. The parser and the book share the block's one reset, and a BBO's ID
token always comes before its ask price, so such a token never reaches the
book.

Row 13 (``ut_book.sv`` line 525) turns the book RAM's enable on by default,
so the RAM reads the slot on ``i_bk_rd_slot`` in every cycle without a
write. Writes and the read of a software request are unchanged. Only the
RAM's power and ``o_bk_rd_data`` outside the ``o_bk_rd_done`` pulse change,
and the data is defined only with the pulse.

Row 24 (``ut_bld_id_fifo.sv`` line 51) resets ``head_fresh_r`` to one, so
during and just after reset the FIFO shows the RAM's read register on
``o_rdata`` and copies it into ``head_r``. Both happen while ``o_valid`` is low,
and the first fetch sets ``head_fresh_r`` in both designs. In the order
builder this reaches only ``o_out.order_id`` and ``o_out.pair`` while
``o_out_valid`` is low.

Row 65 (``ut_risk.sv`` line 354) runs S1's leg loop one past leg c, and
row 71 (``ut_book.sv`` line 477) the book's leg check loop likewise. The
extra pass only reads and writes past the end of three-entry arrays, which
changes nothing, and both are proved equivalent (see `Proofs of today's
RTL`_).

Row 81 (``ut_booth_mult.sv`` line 33) lets the sign correction's loop
take a term that lies exactly at the product's width. A one shifted that far
is already zero in the product's bits, so the constant and every product
are unchanged. ``prove.py 81 --jobs 1`` proved it equivalent in 4 minutes.
A control with the bound two lower, which drops one term of the constant,
failed in the partition of the row sum (run by hand, not kept as a target).

Row 75 (``ut_fsm_entries.sv`` line 390) sets a pair's armed flag at a new
decision instead of clearing it. The scan reads the flag only for a pair in
COOLDOWN, or PENDING with its group sent, and a decision leaves its pair
PENDING and unsent. Every way out of that state (the send, the end of a
release wait, the group's end) clears the flag in both designs, so the
decision's value is never read. ``formal/mutants/m75.eqy`` compares
``ut_pair_fsm`` at the product size (256 pairs) with the armed, state and
sent flags and the scan's reads of them left unpaired, so that the solver
sees how they relate. At 8 pairs the three partitions that hold the armed
flags proved equal and failed against a control that also keeps the flag
at the send.

The row was waived for a time, because its full-size proof with one
partition a bit (about 3,300) did not finish. With the nets joined it was
given one attempt with a budget of 40 minutes on three jobs::

   timeout 2400 python3 formal/mutants/prove.py 75 --jobs 3

It proved all 209 partitions equal in 33 minutes (1,998 s wall, 62 CPU
minutes) on the RTL of commit bfc0263. Nearly all of that time went to the
partition of ``u_entries.early_nxt``, the next value of the entries'
``early_r`` flags, whose model has about 9.4 million gates after mapping.
It took about 17 minutes to build and ``abc pdr`` then proved it in 7. The scan's results
that read the armed flags (``scan_timeout``, ``scan_cool_done`` and
``u_scan.o_arm``) proved in 2 to 6 minutes each. The row is now proved and
no longer waived.

Row 108 (``ut_risk_engine.sv`` line 77) cuts the fill to 23 bits in the
sum that the accounting check compares with the open quantity, so a fill of
2^23 lots or more looks 2^23 smaller. ``tb_risk.sv`` lets an exit reserve
2^23 + 3 lots on a buy of one slot and a sell of another. The buy is filled
by exactly its open quantity, which must leave the kill switch clear and
the open quantity at zero, and the sell by one lot more, which must set the
kill switch. With the fault the first fill leaves 2^23 open and the second
sets nothing, so both checks fail.

Row 111 (``ut_lookup_engine.sv`` line 153) ends the stash replay after a
delete at stash entry 0, so a stashed key in a later entry never goes back
to a way. ``tb_lookup.sv`` builds two groups of keys that share both of
their way entries, using its own copy of the hash over the matrices in
``ut_lookup_hash_pkg``. The second group is the first group's key
differences over another base, so it lands on other entries in both ways.
Group one holds its two way entries and stash entry 0, and group two holds
its own entries and stash entries 1 and 2. A delete of group two's way-0
key must put stash entry 1 back in a way, which leaves two keys stashed,
so six more keys of group one fit and the seventh is refused. With the
fault three keys stay stashed and the sixth insert is refused.

Rows 112 and 113 (``ut_book_state.sv`` lines 74 and 73) reset the delayed
loss and frame end flags to one, so the state sees a loss or a frame end in
the first cycle after reset. Reset leaves every slot stale, no slot touched
or dirty and no message effect pending, so a loss, a good end and a bad
end all leave the flags as reset left them. Both rows are proved at the
state's read ports from the first reset on (``book_state_view.sv``). The
reset is an input of the proof like any other, so a reset of one cycle is
included. The proof maps the flags to registers at 8 slots
(``UT_NUM_INSTRUMENTS``), because the fault does not depend on the slot
count and at 1,024 slots one attempt was stopped unfinished after 5
minutes. Two controls, each run by hand with a gold that resets
``stale_r`` to zero, failed in the view's one partition: row 112's fault
against that gold, and row 113's fault against a gold that also resets
``touched_r`` to ones.

Results
-------

The table below is the report of the planted faults in the run of
``.ci/run`` on a fresh clone of the final RTL of release 1.1 (commit
eba6458), which runs ``make mutants`` over the whole table. Where later
edits had moved a row's line, the line given is the one the script found
(see Running). Each proof row counted as proved because its record in
``formal/mutants/proved.tsv`` matched the files as they stood
(`Proofs of today's RTL`_).

.. list-table::
   :header-rows: 1

   * - row
     - unit
     - line
     - verdict
   * - 1
     - common
     - ``rtl/common/ut_mult.sv:33``
     - killed by ``unit-common``
   * - 2
     - parser
     - ``rtl/ingress/ut_rx_parser.sv:309``
     - killed by ``unit-parser``
   * - 3
     - parser
     - ``rtl/ingress/ut_rx_parser.sv:400``
     - killed by ``unit-parser``
   * - 5
     - arbiter
     - ``rtl/ingress/ut_feed_arbiter.sv:296``
     - killed by ``unit-arbiter``
   * - 6
     - arbiter
     - ``rtl/ingress/ut_standby_buffer.sv:360``
     - killed by ``unit-arbiter``
   * - 7
     - lookup
     - ``rtl/lookup/ut_lookup_engine.sv:243``
     - killed by ``unit-lookup``
   * - 8
     - lookup
     - ``rtl/lookup/ut_lookup_engine.sv:95``
     - killed by ``unit-lookup``
   * - 9
     - lookup
     - ``rtl/lookup/ut_lookup_engine.sv:220``
     - killed by ``unit-lookup``
   * - 10
     - book
     - ``rtl/book/ut_book_issue.sv:201``
     - killed by ``unit-book``
   * - 11
     - book
     - ``rtl/book/ut_book_issue.sv:136``
     - killed by ``unit-book``
   * - 12
     - book
     - ``rtl/book/ut_book.sv:307``
     - proved equivalent (``formal/mutants/m12.eqy``)
   * - 13
     - book
     - ``rtl/book/ut_book.sv:525``
     - proved equivalent (``formal/mutants/m13.eqy``)
   * - 15
     - est
     - ``rtl/est/ut_spread_est.sv:400``
     - killed by ``unit-est``
   * - 19
     - fsm
     - ``rtl/decision/ut_fsm_reports.sv:171``
     - killed by ``unit-fsm``
   * - 23
     - builder
     - ``rtl/decision/ut_order_builder.sv:154``
     - killed by ``unit-builder``
   * - 24
     - builder
     - ``rtl/decision/ut_bld_id_fifo.sv:51``
     - proved equivalent (``formal/mutants/m24.eqy``)
   * - 26
     - cfg
     - ``rtl/cfg/ut_cfg.sv:274``
     - killed by ``unit-cfg``
   * - 27
     - cfg
     - ``rtl/cfg/ut_cfg.sv:298``
     - killed by ``unit-cfg``
   * - 28
     - cfg
     - ``rtl/cfg/ut_cfg.sv:245``
     - killed by ``unit-cfg``
   * - 29
     - cfg
     - ``rtl/cfg/ut_cfg_regs.sv:286``
     - killed by ``unit-cfg``
   * - 30
     - cfg
     - ``rtl/cfg/ut_cfg_pair.sv:172``
     - killed by ``unit-cfg``
   * - 31
     - fsm
     - ``rtl/decision/ut_fsm_reports.sv:318``
     - killed by ``unit-fsm``
   * - 32
     - cfg
     - ``rtl/cfg/ut_cfg.sv:469``
     - killed by ``unit-cfg``
   * - 33
     - mon
     - ``rtl/mon/ut_mon_bank.sv:460``
     - killed by ``unit-mon``
   * - 34
     - mon
     - ``rtl/mon/ut_mon_bank.sv:583``
     - killed by ``unit-mon``
   * - 35
     - mon
     - ``rtl/mon/ut_mon_bank.sv:248``
     - killed by ``unit-mon``
   * - 36
     - mon
     - ``rtl/mon/ut_integrity_mon.sv:154``
     - proved equivalent (``formal/mutants/m36.eqy``)
   * - 37
     - mon
     - ``rtl/mon/ut_integrity_mon.sv:183``
     - killed by ``unit-mon``
   * - 40
     - fsm
     - ``rtl/decision/ut_fsm_reports.sv:153``
     - killed by ``unit-fsm``
   * - 41
     - audit
     - ``rtl/audit/ut_audit_fifo.sv:78``
     - killed by ``test-top-kill_mid_burst``
   * - 42
     - audit
     - ``rtl/audit/ut_audit_ring.sv:51``
     - killed by ``test-top-kill_mid_burst``
   * - 43
     - audit
     - ``rtl/audit/ut_audit_build.sv:49``
     - killed by ``test-top-kill_mid_burst``
   * - 44
     - audit
     - ``rtl/audit/ut_audit_ring.sv:86``
     - killed by ``test-top-kill_mid_burst``
   * - 45
     - arbiter
     - ``rtl/ingress/ut_feed_arbiter.sv:547``
     - killed by ``unit-arbiter``
   * - 46
     - risk
     - ``rtl/decision/ut_risk_engine.sv:256``
     - killed by ``unit-risk``
   * - 47
     - risk
     - ``rtl/decision/ut_risk_buckets.sv:90``
     - killed by ``unit-risk``
   * - 48
     - risk
     - ``rtl/decision/ut_risk_engine.sv:244``
     - killed by ``unit-risk``
   * - 49
     - risk
     - ``rtl/decision/ut_risk_engine.sv:201``
     - killed by ``unit-risk``
   * - 50
     - book
     - ``rtl/book/ut_book_tags.sv:97``
     - killed by ``unit-book``
   * - 51
     - builder
     - ``rtl/common/ut_tag_hold.sv:42``
     - killed by ``unit-builder``
   * - 52
     - status
     - ``rtl/top/ut_event_map.sv:103``
     - killed by ``test-top-four_pairs_limit``
   * - 53
     - fsm
     - ``rtl/decision/ut_fsm_entries.sv:318``
     - killed by ``unit-fsm``
   * - 54
     - fsm
     - ``rtl/decision/ut_fsm_reports.sv:370``
     - killed by ``unit-fsm``
   * - 55
     - builder
     - ``rtl/decision/ut_order_builder.sv:131``
     - killed by ``unit-builder``
   * - 56
     - est
     - ``rtl/est/ut_spread_est.sv:265``
     - killed by ``unit-est``
   * - 57
     - book
     - ``rtl/book/ut_book.sv:709``
     - killed by ``unit-book``
   * - 58
     - cfg
     - ``rtl/cfg/ut_cfg_commit.sv:85``
     - killed by ``unit-cfg``
   * - 59
     - arbiter
     - ``rtl/ingress/ut_feed_arbiter.sv:316``
     - killed by ``unit-arbiter``
   * - 60
     - risk
     - ``rtl/decision/ut_risk.sv:400``
     - killed by ``unit-risk``
   * - 61
     - risk
     - ``rtl/decision/ut_risk.sv:411``
     - killed by ``unit-risk``
   * - 62
     - risk
     - ``rtl/decision/ut_risk.sv:375``
     - killed by ``unit-risk``
   * - 63
     - risk
     - ``rtl/decision/ut_risk.sv:399``
     - killed by ``unit-risk``
   * - 64
     - risk
     - ``rtl/decision/ut_risk.sv:88``
     - killed by ``unit-risk``
   * - 65
     - risk
     - ``rtl/decision/ut_risk.sv:354``
     - proved equivalent (``formal/mutants/m65.eqy``)
   * - 66
     - risk
     - ``rtl/decision/ut_risk.sv:358``
     - killed by ``unit-risk``
   * - 67
     - risk
     - ``rtl/decision/ut_risk.sv:96``
     - killed by ``unit-risk``
   * - 68
     - cfg
     - ``rtl/cfg/ut_cfg.sv:277``
     - killed by ``unit-cfg``
   * - 69
     - cfg
     - ``rtl/cfg/ut_cfg_pair.sv:252``
     - killed by ``unit-cfg``
   * - 70
     - book
     - ``rtl/book/ut_book.sv:493``
     - killed by ``unit-book``
   * - 71
     - book
     - ``rtl/book/ut_book.sv:477``
     - proved equivalent (``formal/mutants/m71.eqy``)
   * - 72
     - est
     - ``rtl/est/ut_spread_est.sv:378``
     - killed by ``unit-est``
   * - 73
     - est
     - ``rtl/est/ut_spread_est.sv:471``
     - killed by ``unit-est``
   * - 74
     - fsm
     - ``rtl/decision/ut_fsm_entries.sv:247``
     - killed by ``unit-fsm``
   * - 75
     - fsm
     - ``rtl/decision/ut_fsm_entries.sv:390``
     - proved equivalent (``formal/mutants/m75.eqy``)
   * - 76
     - builder
     - ``rtl/decision/ut_order_builder.sv:275``
     - killed by ``unit-builder``
   * - 77
     - builder
     - ``rtl/decision/ut_order_builder.sv:283``
     - killed by ``unit-builder``
   * - 78
     - risk
     - ``rtl/decision/ut_risk.sv:181``
     - killed by ``unit-risk``
   * - 79
     - fsm
     - ``rtl/decision/ut_pair_fsm.sv:376``
     - killed by ``unit-fsm``
   * - 80
     - est
     - ``rtl/est/ut_booth_mult.sv:80``
     - killed by ``unit-est``
   * - 81
     - est
     - ``rtl/est/ut_booth_mult.sv:33``
     - proved equivalent (``formal/mutants/m81.eqy``)
   * - 82
     - est
     - ``rtl/est/ut_booth_mult.sv:84``
     - killed by ``unit-est``
   * - 83
     - est
     - ``rtl/est/ut_booth_mult.sv:77``
     - killed by ``unit-est``
   * - 84
     - builder
     - ``rtl/decision/ut_order_builder.sv:152``
     - killed by ``unit-builder``
   * - 85
     - builder
     - ``rtl/decision/ut_order_builder.sv:230``
     - killed by ``unit-builder``
   * - 86
     - fsm
     - ``rtl/decision/ut_fsm_reports.sv:291``
     - killed by ``unit-fsm``
   * - 87
     - fsm
     - ``rtl/decision/ut_fsm_reports.sv:315``
     - killed by ``unit-fsm``
   * - 88
     - arbiter
     - ``rtl/ingress/ut_standby_buffer.sv:272``
     - killed by ``unit-arbiter``
   * - 89
     - arbiter
     - ``rtl/ingress/ut_standby_buffer.sv:261``
     - killed by ``unit-arbiter``
   * - 90
     - audit
     - ``rtl/audit/ut_audit_build.sv:130``
     - killed by ``unit-audit_build``
   * - 91
     - audit
     - ``rtl/audit/ut_audit_build.sv:100``
     - killed by ``unit-audit_build``
   * - 92
     - risk
     - ``rtl/common/ut_fifo.sv:36``
     - killed by ``unit-risk``
   * - 93
     - risk
     - ``rtl/common/ut_fifo.sv:35``
     - proved equivalent (``formal/mutants/m93.eqy``)

73 rows are killed, 9 are proved equivalent and none is waived.

Rows 80 to 83, on the radix-8 hedge multiplier, were drawn with
``scripts/mutants.py draw --unit est --test unit-est --count 4 --since``
and the commit before the multiplier. They were tried by hand on copies before
the rows were committed: rows 80, 82 and 83 failed ``unit-est`` in the
multiplier's own checks, and row 81 passed it and is proved equivalent as
described above. The rows are kept exactly as the script drew them.

Rows 84 to 93 were drawn over the lines that the later changes of release
1.1 added (``--since a6c2875``): two each over the order builder's member
pair and queue rule (``unit-builder``), the pair FSM's single leg select
(``unit-fsm``), the standby buffer's head age (``unit-arbiter``), the log
builder's partwise deltas (``unit-audit_build``), and the register storage
of the FIFO wrapper that risk's input queue now uses (``unit-risk``). The
table was committed before any of them ran. ``scripts/mutants.py run
--unit`` for those five units then killed rows 84 to 92. Row 93 moves the
register storage's write loop one step past the last entry, whose write has
no target, so it changes nothing and survived. It is proved equivalent at
``ut_risk_queue`` with the storage mapped to registers (``memory`` rather
than ``memory -nomap``), because with the storage left as a memory the same
harness also passed a control that never writes the last entry, a real
fault. With the storage mapped that control fails (eqy exit 2, 129 s), and
row 93 is proved in 124 s on two jobs. The other proof rows keep their RAMs
unmapped, and their controls are those listed above (rows 12, 13 and 24).

Rows 94 to 104 were drawn over the lines that the weighted mid added
(``--since dd6c55f``, seed 1), each unit's files in a draw of its own:
four over the book's weight pipeline and mid vectors (``unit-weight``),
two asked over the book's own changes, of which the script found one line
(``unit-book``), four over the estimator's merge, spread and multiplier
files (``unit-est``) and two over the configuration unit's pair table
(``unit-cfg``). Six of the eleven are control lines. The table was
committed before any of them ran. ``make mutants`` killed nine of them.
Rows 101 and 102 move the bound of a leg loop in the estimator's merge one
step past leg c, whose store has no target, so they change nothing and
survived. Both are proved equivalent at ``ut_est_merge``, which holds no
state, in 5 and 6 s on two jobs. A control that stops the store loop one
leg early fails the same configuration (eqy exit 2, 11 s).

Rows 105 to 114 were drawn over the lines that repairs of risk, the lookup
engine, the book's flag state and the configuration unit's APB response
had rewritten, four over risk (``unit-risk``), three over the lookup engine
(``unit-lookup``), two over the book's flag state (``unit-book``) and one
over the configuration unit (``unit-cfg``). The table was committed before
any of them ran. Rows 105, 108, 111, 112 and 113 survived ``scripts/mutants.py
run`` for those four units. Rows 108 and 111 are now killed by new tests,
and rows 112 and 113 are proved equivalent (see `The surviving rows`_).
Row 105 holds the read enable of risk's second position copy high. That
copy is read in every start and its word is used only in S1, the cycle
after the start, so the fault changes no value that reaches an output. An
eqy proof at 8 slots and 4 pairs, with the RAM copies mapped to registers,
proved 131 of 134 partitions in 1,915 s and failed three (``pass1``,
``rej_r`` and ``resv_rec_r``) on a trace in which S1 holds a decision that
never started, which the design cannot reach. The row is waived with that
reason, the first waiver of the table. Rows 61 and 78 left the table,
because the early start in risk rewrote their lines.

The weighted mid changed the shared package, which every proof reads, so
every proof row was run again on its RTL. The book's proofs read the
weight pipeline and the mid vectors as two more black boxes, and row 81
now proves the multiplier at the estimator's shape of 16 x 45 with the
rounding constant.

Rows 115 to 118 were drawn over the lines that risk's early-start rule
added, where the update engine reads through the third position copy,
gives way to normal starts and to a basket's early start, and holds its
write in the cycle after a start beside a pair's early start::

   python3 scripts/mutants.py draw --unit risk --test unit-risk --count 4 \
       --since 70799a2 rtl/decision/ut_risk.sv rtl/decision/ut_risk_engine.sv

Commit 70799a2 holds risk's RTL as it stood before the rule, and the seed
is the default of 1. All four rows are control lines, because each of the
thirteen lines that the rule added and the script can change is one. The
table was committed before any of them ran.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
   * - 115
     - ``ut_risk_engine.sv:210``
     - ``!=`` to ``==`` in ``e1_write``, so the engine writes after a read
       and never after a reload or update
   * - 116
     - ``ut_risk_engine.sv:209``
     - ``&&`` to ``||`` in ``e1_port``, so the engine writes in every cycle
       in which it is not held, even with the port taken, and in the held
       cycle whenever the port is free
   * - 117
     - ``ut_risk_engine.sv:211``
     - ``==`` to ``!=`` in ``e1_done``, so a reload or update finishes
       without the port and a read waits for it
   * - 118
     - ``ut_risk.sv:702``
     - ``||`` to ``&&`` in ``mem2_ren``, so the third copy is read only
       when a basket start and the engine's start coincide, which risk's
       assertion on the engine's start rules out

After the testbench's phases for the rule were merged, ``scripts/mutants.py
run --unit risk --jobs 4`` killed all four rows in ``unit-risk``'s own
checks and reported 18 passed and 0 failed over the risk rows, with rows
65 and 93 proved and row 105 waived. A probe that keeps only the hold's
half of row 116 (``e1_port = i_port_free``) also fails ``unit-risk``, with
41 failed checks that include the testbench's prediction of the engine's
write cycle, so the new phases see the hold itself (run by hand, not kept
as a row).

No risk row left the table with the rule, because every earlier risk row's
line still holds its old text and the same run found none gone and none
that does not build. The rule gave the first copy's read enable the same
text as row 105's line, and the script follows row 105 to the second
copy's enable at line 258, as described in Running.

Proofs of today's RTL
~~~~~~~~~~~~~~~~~~~~~

The proofs are run by hand with ``formal/mutants/prove.py``, not by
``make mutants``, which only checks each record against the files as they
stand. Every proof below used the ``sby`` strategy alone with ``abc pdr``
at depth 4, with the bits of each net joined, beside other work on the
machine. The time is eqy's wall clock on the stated number of jobs, and
the commit is the one recorded in ``formal/mutants/proved.tsv``.

.. list-table::
   :header-rows: 1

   * - row
     - commit
     - partitions
     - jobs
     - time
     - result
   * - 12
     - 47d6440
     - 181
     - 1
     - 179 s
     - proved
   * - 13
     - 47d6440
     - 376
     - 1
     - 352 s
     - proved
   * - 24
     - 2a02564
     - 24
     - 1
     - 12 s
     - proved
   * - 36
     - 2a02564
     - 29
     - 1
     - 46 s
     - proved
   * - 65
     - e294515
     - 105
     - 1
     - 149 s
     - proved
   * - 71
     - 47d6440
     - 120
     - 1
     - 122 s
     - proved
   * - 75
     - 2a02564
     - 209
     - 2
     - 2,029 s
     - proved
   * - 81
     - f7fb4d4
     - 652
     - 1
     - 335 s
     - proved
   * - 93
     - 9154f96
     - 58
     - 1
     - 749 s
     - proved
   * - 101
     - df69f34 and the row's proof configuration
     - 10
     - 2
     - 5 s
     - proved
   * - 102
     - df69f34 and the row's proof configuration
     - 10
     - 2
     - 6 s
     - proved
   * - 112
     - 4a5b971
     - 1
     - 1
     - 3 s
     - proved
   * - 113
     - 4a5b971
     - 1
     - 1
     - 5 s
     - proved

Rows 24, 36, 75, 81, 101, 102, 112 and 113 read no file that has changed
since their records. Rows 12, 13, 71 and 93 were last run on the repaired
risk and book (commits 47d6440 and 9154f96 hold the same files as the
final RTL of release 1.1), and nothing they read has changed since. The
early-start rule changed ``ut_risk.sv`` and ``ut_risk_engine.sv``, which
row 65's proof reads, so it was run again on the rule's RTL (commit
e294515) with ``python3 formal/mutants/prove.py 65 --jobs 1``. It proved
105 partitions, one more than before. ``scripts/mutants.py proofs`` finds
every record current on the RTL and testbench of the rule.

Before the nets were joined, rows 12 and 13 had each been started once on
the basket book with one partition a bit, and both runs were stopped
unfinished after about a fifth of their partitions, none failed. Row 71
had taken 25 minutes on one job that way.
