Synthesis
=========

``make synth`` synthesizes the full-size block (top ``ut_t2t_top``, file list
``rtl/ut_t2t.f``) at the slow corner of ASAP7 and times it at the 360 MHz
clock. ``UT_RAM_MACROS`` is defined, so every array of more than 4,096 bits is
built from the platform's fakeram and fakeregfile macros, and the macro file
list ``rtl/common/macros.f`` is read too. The standard cells are the RVT
libraries of the platform's WC corner (SS, 0.63 V, 100 C), and the macros
come from their own Liberty files in the platform's NLDM folder. Cells that
the platform bars from use are barred here too.

The run writes its netlist and reports into ``$(BUILD)/synth`` and prints
one line, for example::

   synth: PASS: worst setup slack 25.5 ps at 2778 ps, 516979 cells, 111155 registers, area 167464.7 um2

The target fails when the worst slack is negative, when a figure is missing
from the reports, or when the reports were timed at another period.
``SYNTH_EFFORT`` picks the synthesis effort: ``high`` is the default, and
``medium`` is the tool's own default effort. A run of the whole block took 343 s of CPU time at medium and 711 s at
high, in 3.7 and 6.1 GB. Unread RAM
macros are kept, and the inner stages of the run are written to ``stages``,
so that the layout's equivalence check can pair every macro and register
with the RTL (see *Layout*). The synthesis tool and its settings are listed
in *Tools*.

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
   * - ``stages``
     - the design at the inner stages of the run, hints for the equivalence
       check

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
and sets separate minimum and maximum delays on every other port. The port
delays refer to a virtual clock of the same period (``core_vclk``), which
the layout gives the latency of the clock tree, because the neighbours'
flops sit on the chip's tree too. Against the real clock's source every
input missed hold by the whole insertion delay in the first layout (up to
678 ps at the end of clock tree synthesis). The SDC uses OpenROAD's commands
only, so the router reads it as it is, and the router's ``check_setup``
found no unclocked or unconstrained point with it on the netlist of 9bc53ff.
No clock uncertainty is set.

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

The whole block with the integrity monitor and the decision log, at commit
9bc53ff, with the constraints and libraries above:

.. list-table::
   :header-rows: 1

   * - make call
     - worst setup slack (ps)
     - cells
     - registers
     - area (um2)
     - latest path
   * - ``make synth SYNTH_EFFORT=medium``
     - 40.3
     - 529,191
     - 111,155
     - 167,775.9
     - decision log record builder, timestamp to stage delta
   * - ``make synth``
     - 25.5
     - 516,979
     - 111,155
     - 167,464.7
     - the same path (u_audit.u_build.ts_r to delta_r)

The monitor and the log doubled the block, from about 275,000 cells to
over 500,000. High effort came out 15 ps behind the medium effort here,
although it also builds at medium and keeps the better result. It judges by
period and area together, so a small loss of slack for less area is
expected. Both figures lie within the few picoseconds by which runs of
nearly identical text differ (see Known limits).

The synthesis estimate names only four paths. The complete list of paths
with less than a tenth of the period (278 ps) to spare comes from the
placement stage of the layout: ``make pnr-flow LAYOUT_STAGE=place`` followed
by ``make pnr-near`` times every endpoint at both corners with placement
wires and ideal clocks. Both now take ``UNIT=name``, since the layout runs
unit by unit, and the figures below come from the earlier whole-block
flow. ``syn/layout/near_summary.py`` groups the result by
register. On the RTL before the monitor and the log, the medium-effort
netlist gave 398 such endpoints at the slow corner and none at the fast
one. The worst was the book's issue stage behind the configuration leg
read, at -113.1 ps, which the synthesis estimate had not shown. Those lists
went to the units' designers.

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

* The synthesis estimate can miss what placement finds. On the RTL before
  the monitor and the log, the high-effort netlist showed 7.8 ps to spare by
  the estimate and -295.3 ps on the book's issue path after placement. The
  estimate is therefore a first check only, and the layout's figures are
  the ones that count (see *Layout*).
* The slack of both efforts is small (25.5 and 40.3 ps), and runs of nearly
  identical text differ by some picoseconds either way.
* Because unread macros are kept, synthesis no longer shows a RAM whose
  outputs nothing reads. Such a RAM costs its full area in the netlist.
* The figures under Results were taken before the port delays moved to the
  virtual clock, with the same delay values on ``core_clk`` itself. Both
  efforts have not been run again since.
* Hold is not timed before layout.
* ``make synth`` is not part of the CI targets.
