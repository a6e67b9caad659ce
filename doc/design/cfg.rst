Configuration unit
==================

``ut_cfg`` is the block's APB slave. It holds every configuration table that
the decision path reads, in an active and a shadow bank, and switches them
under an epoch-tagged commit token that travels down the message stream with
the traffic. It also issues the table commands of the lookup, book and risk
units, owns the drain requests, the kill strobes and the interrupts,
programs the integrity monitor and the decision log, and keeps the 64-bit
statistics counters. A pair-table entry is a pair or, with its third leg
switched on, a basket, and both kinds share every table and rule below. The
register map is in the Registers section of the interface specification.

``ut_cfg`` itself captures each transfer, decodes its address, decides
errors and holds, and sequences the response. The state sits in submodules,
each of which serves one group of registers and is written only through a
decoded strobe from ``ut_cfg``.

.. list-table:: Submodules
   :header-rows: 1

   * - module
     - holds
   * - ``ut_cfg_regs``
     - global, line and drain registers, interrupt status and enable, the
       command registers with ``ut_cfg_cmd`` inside, and the read
       multiplexer of every plain register
   * - ``ut_cfg_commit``
     - the commit sequencer, ``EPOCH``, ``COMMIT_STATUS`` and the banked
       global risk values
   * - ``ut_cfg_mon``
     - the integrity monitor's enable, map rows and windows, the cause clear
       strobe, and the decision log's enable and level
   * - ``ut_cfg_pair``, ``ut_cfg_limit``
     - the pair and limit tables (below)
   * - ``ut_cfg_cmd``
     - the four table commands, below ``ut_cfg_regs``
   * - ``ut_stats``
     - the counters

Banked tables
-------------

Each table that a decision reads has an active bank and a shadow bank, a
select vector that says which bank is active per entry, and a pending vector
that marks the entries written since the last commit. Select and pending
vectors are flops, so a commit can switch any set of entries in one cycle.

.. list-table:: Tables
   :header-rows: 1

   * - table
     - entries
     - read by
     - stage storage (both banks)
     - switches on
   * - ``leg_cfg_t``
     - 256 pairs
     - book fan-out
     - 1R1W, 512 x 33
     - ``i_leg_commit``
   * - ``est_cfg_t``
     - 256 pairs
     - estimator
     - 1R1W, 512 x 94
     - ``i_est_commit``
   * - ``cmp_cfg_t``
     - 256 pairs
     - comparators
     - 1R1W, 512 x 32
     - ``i_cmp_commit``
   * - ``fsm_cfg_t``
     - 256 pairs
     - estimator, for the pair FSM
     - 1R1W, 512 x 115
     - ``i_fsm_commit``
   * - ``bucket_cfg_t``
     - 256 pairs
     - estimator, for risk
     - 1R1W, 512 x 32
     - ``i_lim_commit``
   * - ``inst_limit_t``
     - 1,024 slots
     - estimator, for risk, all three legs at once
     - three 1R1W, 2048 x 32 each
     - ``i_lim_commit``
   * - ``risk_global_cfg_t``
     - 1
     - pair FSM, for risk
     - flops, 2 x 120
     - ``i_lim_commit``

The estimator reads the pair, limit and bucket entries of a pair update one
cycle before its signal leaves, from the slots and the pair it holds in its
pipeline, and the data travel on with the signal (the FSM's entry) and
inside the decision (the limits and the bucket). So it also sends the
commit pulses of those tables, ``i_fsm_commit`` and ``i_lim_commit``, in
the same cycle as the token passes that read stage. The global risk values
(band, ``max_qty``, ``gross_limit`` and the global bucket) are not read at
that stage. The FSM samples ``o_risk_gcfg`` in the signal's cycle, one
cycle after the read, and puts the values into the decision beside the
limits. They switch on ``i_lim_commit`` as well, so the decision's limits,
bucket and global values always come from one epoch.

Every stage table is one 1R1W RAM that holds both banks, addressed as
``{select[entry], entry}``. The limit table has three, written together and
read with one select vector, one for each leg (``i_lim_rd_slot[0]`` is leg
a's slot and ``o_lim_rd_data[0]`` its limit, index 2 is leg c). The
estimator reads all three in the same cycle, for a pair as for a basket, so
risk gets every leg's limit in the decision's start cycle. A stage read in
cycle t uses the select bit of cycle t, and its data comes back in cycle
t+1. The stage owns the read port
outright, so a read is served in every cycle. The write port belongs to
software, and software only ever writes the shadow half ``{!select[entry],
entry}``. A stage read and a shadow write therefore never touch the same
address, even for the same entry in the same cycle, which matters because the
RAM returns undefined data for that case.

Software needs to read the tables too, both for register reads and for the
copy on first write, and it must not take a stage's read cycle. We keep a
second copy for software: one single-port RAM of 512 x 322 that holds the
whole pair record (all five pair tables plus the raw thresholds) for both
banks, and one single-port RAM of 2048 x 32 for the limits. Every shadow
write goes to every copy. This doubles the pair storage and makes four
copies of the limit table, which we accept because it keeps the stage path
free of arbitration.

The five pair tables have their own select and pending vectors, because they
switch at different stages. A shadow write to any field of a pair sets the
pair's pending bit in all five, and the copy on first write copies the whole
record, so outside a commit the five select vectors of a pair always agree.
An assertion checks this whenever software reaches the tables.

Shadow writes
~~~~~~~~~~~~~

A pair write is a read-modify-write of the whole record, run by a small
sequencer in ``ut_cfg_pair``:

1. Read the active record from the software copy.
2. Read the shadow record. The base is the shadow if the pair is pending,
   otherwise the active record, which is the copy on first write. Merge the
   written field into the base and take ``|beta|`` and ``|beta_c|``.
3. Derive ``theta_in2``, ``theta_out2``, ``beta_neg``, ``beta_c_neg``,
   ``gen`` and the structural flag, and form ``size`` times each byte of
   ``|beta|`` and of ``|beta_c|``.
4. Add each pair of products, round and saturate ``qty_b`` and ``qty_c``.
5. Write the record to the shadow half of all five stage tables and the
   software copy, and set the pending bits.

The derived values therefore always match the rest of the shadow entry they
sit in, and they switch with it. For example, with ``SIZE = 1000`` and
``BETA = 0xE000`` (-2.0) the shadow gets ``qty_b = 2000`` and ``beta_neg =
1``, and the estimator and the FSM see the new β and the new quantities from
the same commit. A limit write replaces the whole 32-bit entry, so it needs
no read and is written in one cycle. The global risk values are flops and are
merged in place. They are kept as an active copy and a shadow copy rather
than two banks and a select. The limit pulse copies the shadow over the
active copy, so the shadow always holds what the next commit makes active
and needs no pending flag, and ``o_risk_gcfg`` comes straight from the
active flops.

The two sizes have their own multipliers side by side, so a write still
takes eight wait states whichever window it goes to.

A shadow read returns the value the entry will have after the next commit:
the shadow bank if the entry is pending, the active bank otherwise. This is
what makes a read after a partial write consistent with the copy on first
write.

Basket window
~~~~~~~~~~~~~

Leg c's fields are part of the pair entry. ``SLOT_C`` and ``BASKET`` sit in
``leg_cfg_t``, ``BETA_C`` and ``BASKET`` in ``est_cfg_t``, and the derived
``QTY_C``, ``BETA_C_NEG`` and ``BASKET`` in ``fsm_cfg_t``, so they live in the
same RAM words as the pair fields of those tables, behind the same select
and pending bits. A commit therefore switches the whole entry of a table in
one cycle, and there is no separate basket table that could switch on its
own. The ``BASKET`` bit is kept in three tables because three stages read
it, and every shadow write sets all three copies from the one merged record.
An assertion checks that they agree whenever the record is written.

``ut_cfg`` decodes the basket window (0x1A000 to 0x1BFFF) next to the pair
window and hands it to ``ut_cfg_pair`` as the same entry with word numbers
16 to 18 (``PW_LEG_C``, ``PW_BETA_C``, ``PW_QTY_C``), so a basket access runs
the same sequencer, with the same wait states, the same first-write copy of
the whole record and the same ``PENDING`` and ``STRUCT`` flags as a pair
access. Word 3 of a basket block is unmapped, ``QTY_C`` is read only, and
the range check of ``K`` applies only to the pair window. The unit passes
``SLOT_C`` and ``BETA_C`` on unchanged while ``BASKET`` is clear, and the
reading stages ignore them then.

For example, the butterfly of the register description (``LEGS`` =
0x0004_0003, ``BETA`` = 0x2000, ``LEG_C`` = 0x0001_0005, ``BETA_C`` =
0xF000, ``SIZE`` = 100) puts ``qty_b`` = 200, ``qty_c`` = 100 and
``beta_c_neg`` = 1 into the shadow half of the pair FSM's table, and the
estimator sees ``BETA_C`` and the FSM sees the sizes from the same commit.

The wider records changed the RAM tiles only where the tile choice of the
wrappers moved by itself. The five stage tables keep their tile counts
(128 x 64 register files). The software copy went from 267 to 321 bits (322 with ``WEIGHTED``), and
the wrapper now builds it from six 256 x 128 macros instead of ten 256 x 64
ones. The third limit copy adds 16 register files of 128 x 64. With ``make
macro-table`` on the netlist of ``make pnr-synth UNIT=ut_cfg`` the unit
holds 83 macros, 33,162 um2 of outline and 64,636 um2 with the rows' halo,
of which the three limit copies take 48 macros and 29,527 um2.

Weighted mids
~~~~~~~~~~~~~

``WEIGHTED`` (``CTRL[1]``) sits in ``leg_cfg_t`` next to ``ENABLE``, so it
lives in the leg table's RAM word with the entry's slots and ``BASKET``. The
book reads it with the legs at its fan-out read, from the bank of the
update's epoch, and it switches with them at ``i_leg_commit``. A shadow write
of ``CTRL`` merges both bits into the record, and a read of ``CTRL``
returns both from the shadow or the active record like any other field.
The bit made the leg table one bit wider (33) and the software copy 322
bits. Both still fit the tiles they had, and ``make macro-table`` on the
netlist of ``make pnr-synth UNIT=ut_cfg`` gives the same 83 macros and
areas as below.

A change of ``WEIGHTED`` is structural like a change of β. It sets the
entry's structural flag, so it needs a drained entry, and it moves ``gen``,
so the estimator reseeds the entry and never mixes plain and weighted mids
in one mean and variance. For example, a drained pair with ``CTRL`` = 0x1
and active ``gen`` 7 that is written ``CTRL`` = 0x3 gets ``gen`` 8 and its
structural flag in the shadow, and after the commit the book sends
weighted mid vectors for its legs while the estimator starts the entry
afresh.

Reseed generation
~~~~~~~~~~~~~~~~~

The estimator clears a pair's leg state when the pair's ``gen`` changes. The
shadow's ``gen`` is the active ``gen`` plus one when the shadow's enable,
``WEIGHTED``, any leg, ``BASKET``, β or β_c differs from the active entry,
and equal to the active ``gen`` otherwise. It is recomputed on every write, so writing a leg and then writing
the old value back leaves ``gen`` unchanged and no reseed happens. Changes to
k, the thresholds, the warm-up length or the seed variance keep ``gen``, so μ
and v carry over. ``gen`` is eight bits and wraps, and since it only has to
differ from the previous value, the wrap is harmless.

Commit
------

Software writes the shadows and then writes ``COMMIT`` with an epoch number.
In the cycle the write is decoded we check every pair for a pending
structural change (``WEIGHTED``, a leg, ``BASKET``, β or β_c differs from
the active entry, flagged per pair in a flop vector when the shadow was
written) on a pair that is not drained
(``i_drained``). If there is one, the commit is refused: status, interrupt
and counter record it and nothing else changes. The pending shadows stay as
written, so software can drain the pair and commit again.

Otherwise the commit is accepted. ``o_commit_req`` rises with
``o_commit_epoch`` and holds until ``i_commit_ack``. The arbiter inserts the
token at the next message boundary (an idle stream counts as one), and the
token then travels in order past each reading stage. Each stage pulses its
commit input as the token passes, and in that cycle its tables do ``select
^= pending`` and clear ``pending``. There are six pulses.

.. list-table:: Commit pulses
   :header-rows: 1

   * - pulse
     - sent by
     - switches
   * - ``i_leg_commit``
     - book, at the leg read
     - ``leg_cfg_t``
   * - ``i_est_commit``, ``i_cmp_commit``
     - book, with the token on its pair-update output
     - ``est_cfg_t``, ``cmp_cfg_t``
   * - ``i_fsm_commit``, ``i_lim_commit``
     - estimator, a cycle before the token leaves on its signal output
     - ``fsm_cfg_t``; ``inst_limit_t``, ``bucket_cfg_t`` and the global
       risk values
   * - ``i_risk_commit``
     - risk, as the token leaves it
     - no table, ``EPOCH`` takes the new epoch

The commit ends in the cycle its last outstanding pulse arrives, which in
stream order is risk's, and ``EPOCH`` shows it in force from the same pulse.
Then ``COMMIT_STATUS.BUSY`` clears, ``COMMIT_DONE`` is set and the commit is
counted. A unit testbench can send the pulses in another order, and the
commit still ends only when all six have come, while each pulse switches its
own tables at once.

From the accepted write until the commit ends, every access to the pair,
basket and limit windows and the global risk registers, and any further ``COMMIT``
write, waits with ``pready`` low. That is what keeps each stage's pending
vector unchanged between the accept and that stage's pulse, so every stage
switches exactly the entries that the commit carried. A commit pulse that
arrives while no commit is outstanding for that stage is ignored, and an
assertion flags it.

Epoch consistency
~~~~~~~~~~~~~~~~~

A decision reads each table once, at the stage that reads it, and the token
flips each table exactly as it passes that stage. The pair FSM's entry, the
limits and the bucket are read at the same estimator stage and flip in the
same cycle, and what the FSM and risk use of them is what that stage read.
The global risk values switch with the limit pulse at the end of the cycle
in which the token is at that stage. The FSM samples them a cycle after the
read, so a signal that left the stage ahead of the token still sees the old
values and one behind it the new values. Risk takes all of them from the
decision, so a decision right behind the token is checked wholly against the
new epoch even while risk still works on decisions ahead of it. Every
message that entered the stream before the token therefore reads the old
bank at every stage, and every message behind it reads the new one. The
token enters only between messages, so a decision uses exactly one epoch,
that of the last ``TOK_COMMIT`` that left the arbiter before its message's
first field.

Which side of a message the token falls on is decided to the cycle.
``o_commit_req`` rises in the cycle in which the ``COMMIT`` write completes
(``pready`` high), and the arbiter sees it in that cycle. The arbiter places
the token in the output slot of the first cycle from then on that is at a
message boundary with its skid empty (see *Feed arbiter*, Commit insertion).
The cycle in which a message's first field is due for the slot is such a
boundary. If the request is seen by then, the token takes that slot and the
field goes into the skid and leaves one cycle later, behind the token. For a
live message that cycle is the one after the port cycle carrying the first
field's last byte, because the parser presents a field one cycle after it
completes. With the skid empty, a decision therefore uses the new epoch when
the ``COMMIT`` write completes in or before that cycle, and the old epoch
when it completes later. In the second case the token waits for the
boundary behind the message, and the next message uses the new epoch, so a
commit is in force within two message boundaries of the ``COMMIT`` write.

For example, take a live BBO message whose first field (``FLD_HDR``) has its
last byte on the port in cycle 100, so the arbiter is presented the field in
cycle 101. A ``COMMIT`` write completing in cycle 101 puts the token on
``o_tok`` in cycle 102 and the field in cycle 103, and the decision uses the
new epoch. A write completing in cycle 102 finds the field already on
``o_tok``, and the decision uses the old epoch. A request that finds the
skid full waits for it to empty, as the arbiter's document describes, and is
then placed by the same rule.

Configuration is not speculative. A token inside a frame that later fails
(bad FCS, duplicate, lost to a gap) still takes effect, because the
verdict only undoes the frame's market data, not the commit.

Commands
--------

``ut_cfg_cmd`` runs the four table commands. A start captures the command's
operands (``LK_KEY`` for a lookup command, ``POS_WDATA`` for a reload) so
that software can rewrite those registers while the command runs. The
lookup start is a one-cycle ``o_lk_cmd_valid`` pulse, sent only while
``i_lk_cmd_busy`` is low, and the lookup raises its busy in the next cycle,
so ``LK_STATUS.BUSY`` is the pending start or the lookup's busy. The
fan-out, book and position commands hold their valid and operands until
their done pulse and drop valid in the next cycle. Results are latched at
done.

Drain
-----

``DRAIN_REQ`` drives ``o_drain_req`` directly, one bit per pair, and software
sets and clears it. The pair FSM reports ``i_drained``, which is readable in
``DRAINED``. ``IRQ_DRAINED`` is set when any pair has both its request and
its drained status set, where it did not in the previous cycle, so software
gets the interrupt both when a requested pair drains and when it requests a
pair that is already drained. A structural commit is legal once every pair
that it changes structurally is drained.

Reset
-----

Reset is synchronous and covers the whole unit. It clears every select and
pending vector, the structural flags, the commit state (epoch 0, no request),
the interrupt status and enable, every command and its result, the drain
requests and the counters, and it sets the global registers to the reset
values of the register map. The monitor's map rows and windows take
``MON_CFG_RESET``, and the monitor and the log come out of reset enabled, so
they run in the first cycle after reset. The kill switch itself sits in the
risk unit, which sets it at reset. We reset the kill edge detector to one,
so this raises no ``IRQ_KILL``.

After reset both units' walks start. ``ut_cfg_pair`` writes zeros to all 512
rows of every pair RAM and ``ut_cfg_limit`` to all 2,048 rows of all three
limit RAMs, so both banks of every pair are disabled and every limit is zero. The
limit walk is the longer, so ``o_init_done`` rises 2,048 cycles after reset.
``i_init_done`` is the AND of every unit's walk. Until it is high, table
accesses, ``COMMIT`` writes and command starts wait. Every other register
answers from the first cycle after reset. Stage reads during the walk return
undefined data, which is harmless because the feeds' frames are dropped
until every walk is done.

Counters
--------

``ut_stats`` keeps every counter in flops because all of them can move in
the same cycle. Events and the clear strobe pass one register stage first,
which keeps the counters off the other units' event logic, and since both
are delayed alike the clear still drops exactly the events of its own cycle.

Each event counter and each drop-reason counter has its own incrementer and
counts in two 32-bit halves. A flag beside the lower half is set when the
lower half becomes all ones (it is computed from the value 0xFFFFFFFE, so it
needs no compare after the adder), and the next event steps the upper half
in the same cycle as the lower half wraps. Both halves therefore always hold
the same count, and no path carries through 64 bits. An assertion checks
every flag against its lower half. At the synthesis tool's
default effort a single 64-bit incrementer took most of the clock, and one
shared by a line's 16 drop counters, behind their select, missed the margin
we keep on paths off the trigger path (a tenth of the period).

The lost count is added in two 32-bit halves, the upper half a cycle after
the lower with its carry, because it adds a 64-bit value rather than one. A
read takes the lower half from a copy delayed by that cycle, so both halves
always hold the same losses and the count shows a loss one cycle later than
the other counters. The read port is registered, and ``ut_cfg`` keeps the
high-word holding register for the low-then-high read rule.

When requests meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - stage read and shadow write of the same entry in one cycle
     - different RAM addresses, the read gets the active entry
   * - limit reads of legs a, b and c in one cycle, some on one slot
     - three copies, one select vector, all three see the same epoch
   * - stage read in the cycle of that table's commit pulse
     - the read gets the old bank, reads from the next cycle get the new one
   * - shadow write and a commit pulse
     - cannot meet, shadow writes wait until the commit has ended
   * - risk's pulse while another pulse is outstanding
     - ``EPOCH`` takes the new epoch at once, and the commit ends with the
       last pulse
   * - the FSM sampling the global risk values in the cycle of the limit
       pulse
     - it gets the old values, from the next cycle on the new ones
   * - software read and stage read of one table
     - separate copies, both are served
   * - ``COMMIT`` write while a commit is in flight
     - waits until the first commit has ended, then is checked
   * - ``COMMIT`` write and a change of ``i_drained``
     - ``i_drained`` is sampled in the cycle the write is decoded
   * - ``COMMIT`` write and the decisive message's first field
     - the decision uses the new epoch if the write completes no later than
       the cycle in which the arbiter is presented the first field (skid
       empty), and the old epoch otherwise (see `Epoch consistency`_)
   * - commit token inside a frame that fails
     - the commit still takes effect
   * - interrupt event and its ``IRQ_STATUS`` clear in one cycle
     - the event wins, the bit stays set
   * - counter event and ``STAT_CLEAR`` in one cycle
     - the clear wins, the event is not counted
   * - several events in one cycle
     - each counter counts its own, all are kept
   * - a commit counter event from the top level and this unit's own, in one
       cycle
     - counted once
   * - command start and the previous command's done in one cycle
     - the start gets ``pslverr``
   * - ``LK_KEY`` or ``POS_WDATA`` written while its command runs
     - the running command keeps the value captured at its start
   * - ``KILL`` write with both set and clear
     - only the set is sent
   * - line configuration write and a parser's frame start
     - the order is free, the frame takes whichever value it samples
   * - reset while a commit is in flight
     - the commit is lost, both banks are cleared by the walk, epoch is 0
   * - ``CAUSE_CLR`` write and a new monitor violation in one cycle
     - the new violation stays latched
   * - map row, window or ``MON_CTRL.ENABLE`` write and a monitor check
     - the monitor sees the new value from the completion cycle
   * - ``LOG_CTRL`` write and a decision outcome in one cycle
     - the outcome uses the new ``ENABLE``
   * - timestamp low read, another 64-bit low read, then the timestamp's
       high read
     - the high read returns the second value's high word, because all
       64-bit reads share one holding register

Monitor and log registers
-------------------------

``ut_cfg_mon`` keeps the monitor's configuration (``mon_cfg_t``) and the
log's (``log_cfg_t``) in flops and drives them straight to ``o_mon_cfg``
and ``o_log_cfg``. They are not banked, because the monitor and the log
only observe the decision path. Reset loads ``MON_CFG_RESET`` from the
monitor's package, so the reset values live in one place, and sets the log's
enable and a level of 128. A write with ``CAUSE_CLR`` set sends a one-cycle
``o_mon_cause_clr`` in the completion cycle, as the kill strobes do. The
cause, the timestamp and the log's fill are inputs, read in the first access
cycle like every other status.

The three 64-bit timestamps use the counters' holding register, which now
lives beside the transfer sequencer. A low-word read of a timestamp loads
the holding register with the high word of the same value, and a high-word
read returns it. Sharing one register keeps a single rule for software: read
low, then high, with no other 64-bit read in between.

Timing
------

The unit's own paths are off the trigger path, so we keep at least a tenth
of the period (278 ps) on each of them at the synthesis tool's default
effort, where the trigger path may use the whole cycle. (The stage reads
are on it, but their data leave the RAM wrappers straight for the reading
units.) Three register stages exist
for that reason alone:

* the counters count in 32-bit halves stepped together (see Counters);
* a pair, basket or limit window access reaches its table one cycle after the
  decode, which adds one wait state to those accesses;
* the structural flags of an accepted commit clear one cycle after the
  accept, which no access can see.

The global risk values leave as a plain register (see Shadow writes), so
the FSM takes them into its decision register with no select in front.

.. list-table:: Unit synthesis at the default effort, slow corner, 23f1615
   :header-rows: 1

   * - clock
     - worst slack (ps)
     - worst path
   * - 2,778 ps
     - 205.4
     - request address register to the position reload word
   * - 2,500 ps
     - 2.8
     - pair sequencer, ``|beta|`` byte to its product

The synthesis tool spends the time a path does not need on area, so at
2,778 ps the slack of a path says little about how fast it can be built. The
same monitor register path showed 295.0 ps in one run and 188.4 ps in the
next, after a change elsewhere in the unit. We therefore also synthesize the unit at 2,500 ps,
the period less a tenth, where every path meets. That run is what shows the
margin.

Both come from ``make synth TOP=ut_cfg RTL_F=rtl/cfg/cfg_unit.f
SYNTH_EFFORT=medium``, which synthesizes this unit alone with the block's
constraints (``SYNTH_SDC`` pointing at a copy of them with
``clock_period`` set to 2500 for the second row). The target's summary step
refuses a period other than 2,778 ps, so the second figure is read from
``estimate.txt``. Only ``i_clk`` and ``i_rst_n`` get port delays in these
runs, and the reset paths, which the router's reset tree decides, met in
both. The block-level run (``make synth``, *Synthesis*) decides.

With the unit constraints of the layout, which give every input from
another unit 55 % of the period, ``make pnr-synth UNIT=ut_cfg`` on 23f1615
met the clock with 4.1 ps to spare (estimate, the same ``|beta|`` product
path), with the limit reads from ``i_lim_rd_slot`` at +153.7 ps, and printed
``inout: PASS``, because no output depends on an input in the same cycle.
On c5fea1a, where ``i_lim_commit`` also switches the global risk values, the
same run met the clock with 59.6 ps to spare (estimate, the ``|beta|``
product path again), with ``i_lim_commit`` into the limit table's pending
flags at +70.8 ps, and printed ``inout: PASS``. On 848b0ae, with the basket
window and the third limit port, it met the clock with 8.8 ps to spare
(estimate, 70,074 cells, 42,310.5 um2), the latest path being the
``|beta_c|`` byte product beside the ``|beta|`` one, and again printed
``inout: PASS`` (the same figures again on bda4cf0, after a merge that left
this unit unchanged). The runs at 2,500 ps in the table above have not been
repeated on the basket version.

Verification
------------

``make unit-cfg`` runs the unit testbench (``dv/unit/cfg``) against a
register model written from the register map and this page. The testbench
drives the arbiter's ack and the six stage pulses itself and reads all eight
stage read ports (the three limit ports among them) with random indices in
every cycle, comparing each read with the model's bank for that table,
basket fields included. It covers
reads and writes of every register kind, every ``pslverr`` case, the wait
states, banking with copy on first write, the derived values (including β =
-8 and saturation of ``qty_b``), ``gen`` wrap, commit flow, a commit whose
pulses come two in a cycle and with risk's in each position among the others
(status, ``EPOCH`` and the interrupt read between pulses, and a pair and a
limit write held until the last pulse), the global risk values switching at
the limit pulse and not at risk's (with risk's pulse ahead of the limit
pulse and behind it, checked against the written value as well as the
model), the hold-off of shadow writes and of a second commit, a refused
structural commit, drain and its interrupt, counters with a clear under
traffic, kill strobes, interrupts, the four commands including busy
refusals, back-to-back transfers, stray stage pulses (with the assertion
that flags them switched off), reset with an access in the first cycle after
it, and reset in the middle of a commit with counter and interrupt events
running. The unit starts from a random two-state state.

For the basket window the testbench writes and reads both windows of
random entries in both banks, in the banking, commit-flow and random tests,
and runs these directed tests: ``QTY_C`` over ten values of ``BETA_C`` and
six sizes (β_c = -8 and saturation among them) and the butterfly of the
register description checked against its stated values; ``GEN`` and
``STRUCT`` for ``BASKET``, ``SLOT_C`` and ``BETA_C`` each on its own and put
back; the first-write copy from either window into the other; a commit
refused for each of the three fields on an undrained pair, with a pair
field and a limit written beside it and nothing applied, then the same
change accepted once the pair is drained; the commit switching each table's
basket fields together with its pair fields at that table's pulse, read
between every pair of pulses; the three limit ports on distinct slots, on
one slot and across a commit; and reset clearing both banks of entries
that were baskets. A check at the end fails the run unless leg c's limit
port read a value that differed from both other ports' more than 100
times.

For ``WEIGHTED`` the random writes of ``CTRL`` in the banking, commit-flow
and random tests set and clear it along with ``ENABLE``, and every leg
table read is compared with the model's bit. A directed test writes it on
its own and with ``ENABLE`` and checks ``STATE`` and ``GEN`` against the
model (structural, one added to ``GEN`` also when both bits change, both
cleared again when it is put back), checks that the bits above [1] are
ignored, has a commit refused while the pair is not drained with nothing
applied, and then commits with the pair drained, the pulses sent one at a
time and the leg table read between them, so the bit must appear at the
fan-out pulse and not before, and the estimator's ``gen`` at its own pulse.
It ends with the register description's example and leaves entries 3 to
5 weighted, so that the property run reads its watched entries as weighted
whatever the seed.

For the monitor and log registers the testbench drives the cause, the
timestamp and the fill as free stimulus that changes while transfers run,
and the model takes them as they were in each transfer's first access cycle.
It checks ``o_mon_cfg`` and ``o_log_cfg`` against the model in every cycle,
the reset values of the whole 0x300 block (also after a reset in the middle
of a commit), random writes and reads of every word in the block including
the holes, the shared low-then-high rule across timestamps and counters,
the cause clear strobe in the completion cycle of its write, and the
``pslverr`` cases. Events 39 to 42 are driven alone and then with all
others. The model samples every counter in the transfer's setup cycle (the
lost count a cycle earlier), so counters are also read while events arrive.
To count across the carry between the halves, the testbench forces five
counters (events 0, 21 and 42, and two drop counters) to just below it, with
the model's counts to match, and reads them under traffic 30 times.

``make unit-cfg_props`` runs the same tests with the pair tables' bank
select properties bound in, among them that the global risk values change
only at the limit pulse and then to what the shadow held, and with the data
properties of ``ut_cfg_entry_props`` bound on entries 3, 4 and 5 and slots
7, 1 and 12. ``make formal`` proves both with the commit sequencer driving
the tables, on any one entry and slot (*Formal proofs*).

Known weaknesses
----------------

* The software copies double the pair storage, and with the three stage
  copies the limit storage is four times the table. Each limit copy uses
  half of every 128 x 64 register file it sits in.
* A change to ``SLOT_C`` or ``BETA_C`` is structural and moves ``GEN`` even
  while ``BASKET`` stays clear, as the register description states, so it
  needs a drained pair although the decision path ignores both fields then.
* A pair write takes eight wait states, and software that rewrites many
  pairs between commits is bounded by that, not by the stage path.
* A stage commit pulse that is never sent leaves the commit in flight and
  every table access waiting. The unit has no time-out for it.
* The model takes the reset values of the map rows and windows from
  ``ut_mon_pkg::MON_CFG_RESET``, which is what the register document
  specifies, rather than from the table in *Integrity monitor*. A package
  that disagrees with that table is not caught here.
* The unit testbench only checks that the cause, the timestamp and the fill
  are passed on as sampled. What the monitor does with a clear that meets a
  new violation, and when it uses a changed map row, is the monitor's own
  behaviour and is not tested here.
* The carry between counter halves is exercised on five counters only. The
  others are built by the same loop.
* The lost-packet counter shows a loss one cycle later than the others.
* The stage reads (by the book and the estimator) are on the trigger path,
  where a register stage would add a cycle, so their address takes 55 % of
  the period in the reading unit and reaches the RAM through the select
  vector's read in this one. Only ``make pnr-synth`` has timed them against
  the unit constraints; ``make pnr`` has not been run on this version.
