Synthesis
=========

``make synth`` synthesizes the full-size block (top ``ut_t2t_top``, file list
``rtl/ut_t2t.f``) at the slow corner of ASAP7 and times it at the 360 MHz
clock. ``UT_RAM_MACROS`` is defined, so every array of 4,096 bits or more is
built from the platform's fakeram and fakeregfile macros, and the macro file
list ``rtl/common/macros.f`` is read too. The standard cells are the RVT
libraries of the platform's WC corner (SS, 0.63 V, 100 C), and the macros
come from their own Liberty files in the platform's NLDM folder. Cells that
the platform bars from use are barred here too.

The run writes its netlist and reports into ``build/synth`` and prints one
line, for example::

   synth: PASS: worst setup slack 8.2 ps at 2778 ps, 272036 cells, 59971 registers, area 110808.9 um2

The target fails when the worst slack is negative, when a figure is missing
from the reports, or when the reports were timed at another period. The whole
run takes about two and a half minutes on eight threads. The synthesis tool
and its settings are listed in *Tools*.

Reports
-------

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``summary.txt``
     - period, worst setup slack and its path, cells, registers, area
   * - ``estimate.txt``
     - the latest paths of each kind (register or port to register or
       port) under the synthesis estimate of the layout
   * - ``results.txt``, ``cells.txt``, ``area.txt``
     - counts and area, in total and by cell
   * - ``paths.txt``, ``endpoints.txt``
     - ideal-clock timing of the netlist as written
   * - ``ut_t2t_top.v``
     - the gate netlist
   * - ``synth.log``
     - the run's messages

The worst slack is the one of the layout estimate: wire loads from a rough
placement, a clock tree and buffers at the ports and on large nets. The
ideal-clock timing in ``paths.txt`` leaves the large nets unbuffered (reset
and wide selects, for example), so its worst slack (over a nanosecond
negative) is recorded in ``summary.txt`` for
reference only and does not decide the result.

The last run, after the macro choice in ``ut_ram_tile_pkg`` was folded
into one function (same macros, same registers), printed 5.9 ps of slack,
271,886 cells and an area of 110,790.7 um2. Runs of nearly identical RTL
differ by a few picoseconds, as noted under Known limits.

Constraints
-----------

``syn/ut_t2t.sdc`` creates one clock on ``i_clk`` with a period of 2,778 ps
and sets separate minimum and maximum delays on every other port. It uses
OpenROAD's SDC commands only, so the router can read it as it is. OpenSTA
read it on the block's ports and found both delays on every port bit but
the clock. No clock uncertainty is set before layout.

.. list-table::
   :header-rows: 1

   * - ports
     - max (ps)
     - min (ps)
     - reason
   * - ``i_a_*``, ``i_b_*``
     - 400
     - 40
     - the MAC's clock-crossing FIFO drives them from flops, and the parser
       compares them in the same cycle
   * - ``i_ord_ready``, ``i_rpt_*``, ``i_log_tready``
     - 700
     - 40
     - the session engine drives them from flops across the floorplan
   * - APB inputs
     - 1,000
     - 40
     - the host's bridge decodes them first
   * - ``i_rst_n``
     - 700
     - 40
     - comes from the chip's reset synchronizer and is buffered in layout
   * - every output except APB
     - 700
     - -20
     - the neighbours register them after a route across the floorplan
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - 1,000
     - -20
     - they pass the host's read mux before its flops

Synthesis times setup only, so the minimum delays matter from layout on.

Results
-------

All runs below use the same constraints and libraries. The first two rows
are the design before the timing fixes below, the last two after them.
``make synth`` runs at the synthesis tool's high effort, because at the
default effort it built the wide sums of the design as ripple chains that
its own layout estimate then found late.

.. list-table::
   :header-rows: 1

   * - RTL
     - effort
     - worst setup slack (ps)
     - cells
     - registers
     - area (um2)
   * - before the fixes
     - default
     - -156.0
     - 280,529
     - 59,677
     - 110,942.1
   * - before the fixes
     - high
     - 10.6
     - 271,649
     - 59,441
     - 110,628.5
   * - after the fixes
     - default
     - -32.1
     - 280,197
     - 60,207
     - 111,070.9
   * - after the fixes (``make synth``)
     - high
     - 8.2
     - 272,036
     - 59,971
     - 110,808.9

The latest paths of the ``make synth`` run are the comparators' deviation
square (8.2 ps to spare), risk's leg a exposure after a position read
(13.1 ps) and the arbiter's loss count (16.9 ps). Small changes of the text
move these figures by some picoseconds either way. Two builds of text that
differed only in statement order and comments gave 14.5 and 13.6 ps at high
effort, and three builds of nearly the final text gave -15.1, -28.8 and
-32.1 ps at the default effort.

Timing fixes
------------

Every fix keeps the unit's cycle behaviour at its ports, with one exception
in the statistics noted below, so the block's latency budget (*Design
overview*, Latency) is unchanged.

.. list-table::
   :header-rows: 1

   * - unit
     - late path
     - fix
   * - statistics
     - the 64-bit lost-packet sum
     - added as two 32-bit halves with the carry registered between them.
       Reads see the count one cycle later than before.
   * - pair FSM report pipe
     - open quantity, then fill, then the new held quantity, three carry
       chains in a row
     - every sum is formed from flops in parallel and the fill compare only
       picks among them
   * - risk
     - leg a limit compare behind the position read and exposure sum
     - the exposure and the limit are registered and compared in S2, beside
       leg b
   * - risk
     - the pass result feeding the open-quantity total and the global bucket
       time
     - both take a pass from S3, and S1 adds the S3 values itself, so the
       checks see the same totals in the same cycles
   * - risk
     - global bucket debt, three 66-bit operands
     - the bucket's distance to the clock is kept in a register
   * - estimator comparators
     - a whole 16 x 46 threshold product in one cycle
     - two partial products are registered and the compare adds them
   * - estimator
     - forwarding selects decoded in front of the spread, deviation and
       variance muxes
     - decoded a stage ahead into one-hot selects, and the prior hedge
       product and mean are chosen a stage ahead too
   * - estimator
     - variance update with the prior shifted and masked by k in the same
       cycle
     - the prior's shifted and masked terms are formed a stage ahead

Known limits
------------

* At the default effort the fixed design still misses the clock, by 32.1 ps
  in the last run, on the report pipe's hedge difference (one 49-bit
  subtraction between two registers). It was not restructured, because the
  subtraction is already alone in its stage.
* The comparators' deviation square (a 28 x 28 product in one stage) and
  risk's exposure sums behind the position read are within 15 ps of the
  clock. Splitting the square would add an operand to the variance update,
  which is as close, so neither was changed.
* The slack of ``make synth`` is small. The synthesis estimate and a layout
  can part by about 3% of the period, and layout has not been run on this
  netlist, so the clock is not yet shown to be met after layout.
* The timing rests on the layout estimate with ideal clocks, and hold is not
  timed before layout.
* ``make synth`` is not part of the CI targets.
