Interface specification
=======================

Urbana-T2T sits between the exchange-facing MAC and the order session engine.
It takes two redundant market-data lines, keeps one in-order message stream
from them, and sends two-leg order groups to the session engine while the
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
     - 59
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
     - decision log, AXI4-Stream master (not built yet, held idle)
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

A beat carries one 64-byte order record. A two-leg group is two beats, leg a
first. Every group triggered by one frame goes out in one burst, which ends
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
     - 0 for leg a, 1 for leg b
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
     - leg
     - 0 for leg a, 1 for leg b
   * - 57
     - final
     - no more reports follow for this leg
   * - 58
     - reject
     - the leg was refused (final)

A leg can get any number of fill reports, and exactly one final report. A
report for an order ID that is not outstanding is ignored. What the reports
do to the pair's state, positions and open quantities is specified in
*Decision, risk and order builder*.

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

``o_kill`` is the kill switch. Software sets and clears it, and the risk unit
and the pair FSM set it (a pending timeout, or a legged pair when configured).
Reset leaves it set. While it is set no group starts on the order port and
every decision is rejected.

``o_irq`` is a level, the OR of the enabled interrupt status bits.

Decision log
------------

The decision log stream is not built yet. ``o_log_tvalid`` stays low and
``i_log_tready`` is ignored.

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
