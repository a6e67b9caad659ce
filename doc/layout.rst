Layout
======

The block is laid out with the stock OpenROAD flow on the ASAP7 platform,
starting from our own synthesis netlist rather than the flow's synthesis.
``make pnr`` synthesizes the block at the layout size, runs the flow through
placement, clock tree, routing and the final report at both corners, proves
the routed netlist equal to the RTL, and then reads the flow's reports to
decide pass or fail. It runs outside CI. The tools behind each step are
listed in *Tools*.

Running it
----------

.. list-table::
   :header-rows: 1

   * - target
     - what it does
   * - ``pnr``
     - all the steps below, then the report; fails unless every check passes
   * - ``pnr-synth``
     - synthesis with the layout's size defines, into
       ``$(BUILD)/pnr/iN_pM/synth``
   * - ``pnr-flow``
     - the flow up to ``LAYOUT_STAGE`` (``finish`` by default)
   * - ``pnr-eqv``
     - equivalence of the routed netlist ``6_final.v`` with the RTL
   * - ``pnr-report``
     - ``syn/layout/layout_report.py`` on the run's folder
   * - ``pnr-near``
     - every setup path under a tenth of the period (278 ps) after
       placement, at each corner, with ideal clocks

``LAYOUT_INSTRUMENTS`` and ``LAYOUT_PAIRS`` pick the size (1,024 and 256 by
default). Any other size reaches ``ut_pkg`` through the defines
``UT_NUM_INSTRUMENTS`` and ``UT_NUM_PAIRS``, so every size is built from the
same config and SDC. For example::

   make pnr BUILD=build/me LAYOUT_INSTRUMENTS=64 LAYOUT_PAIRS=16

Settings
--------

``syn/layout/config.mk`` holds the flow's settings and
``syn/ut_t2t.sdc`` the constraints, which are those of synthesis (see
*Synthesis*, Constraints).

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``CORNERS``
     - ``WC BC``
     - slow (SS, 0.63 V, 100 C) and fast (FF, 0.77 V, 25 C) corners; the
       flow repairs and reports at both
   * - macros
     - every fakeram and fakeregfile of the platform, LEF and Liberty
     - the RAM wrappers choose among them; the platform has one nominal
       Liberty view of each macro, so both corners time the macros alike
   * - ``MACRO_PLACE_HALO``
     - 2 um each way
     - the platform's usual halo
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros are abstracts with no layout
   * - ``CORE_UTILIZATION``
     - 30 %
     - the first full-size run at 40 % failed global routing
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - hold repair leaves a little room at the fast corner
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/layout/signoff.tcl``
     - writes the worst setup and hold slack of each corner and the count
       of unrouted signal nets into ``6_signoff.rpt``

Pass criteria
-------------

``layout_report.py`` passes a run only when all of these hold, and fails it
when a report, a figure or a line it expects is missing or cannot be read:

* no signal net is left unrouted;
* the detailed router ends with no DRC violation, and its DRC report lists
  none;
* setup and hold slack are not negative at either corner, at 2,778 ps with
  propagated clocks and extracted parasitics;
* the equivalence check exits with 0.

Timing exceptions: none. The SDC has one clock and port delays only.

Sizes laid out
--------------

The requirements allow a block of more than 40,000 cells to be laid out at
reduced sizes or unit by unit. Ours is far past that at any size, because
the monitor, the decision log and the arbiter do not scale with the number
of instruments and pairs, and because arrays that shrink below 4,097 bits
leave their macros and become flops. For example, the full block at commit
9bc53ff synthesizes to 516,979 cells with 111,155 registers and 774 macros
(``make synth``), and the 64-instrument, 16-pair build to 488,379 cells with 117,487
registers and 187 macros (``make pnr-synth LAYOUT_INSTRUMENTS=64
LAYOUT_PAIRS=16``).

.. list-table::
   :header-rows: 1

   * - size (instruments, pairs)
     - RTL
     - netlist
     - furthest step
     - result
   * - 1,024, 256
     - before the monitor and the log
     - 275,171 cells, 674 macros, high effort
     - global routing
     - failed: 40 % core utilization left 2 % of the die over the routing
       capacity, beside a column of macros at the die edge. After
       clock tree synthesis setup met with 30.1 ps to spare, and every input
       missed hold by the clock insertion delay (worst -677.9 ps), which the
       virtual clock in the SDC has fixed since.
   * - 1,024, 256
     - the same, at 30 % utilization
     - the same
     - clock tree synthesis
     - stopped by hand once the monitor and the log had doubled the block,
       so that its result would no longer describe the design
   * - 64, 16
     - 9bc53ff
     - 488,379 cells, 187 macros, high effort
     - detailed routing
     - failed: 8,989 router DRC violations left (see Results)

Results
-------

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - make target
   * - worst setup slack after placement, ideal clocks, 64 and 16
     - 207.6 ps
     - ``pnr-flow`` (``3_detailed_place.rpt``)
   * - worst setup and hold slack over both corners after clock tree
       synthesis and repair, propagated clocks, 64 and 16
     - setup 8.7 ps, hold 13.2 ps, no failing endpoint
     - ``pnr-flow`` (``4_cts_final.rpt``, ``4_1_cts.json``)
   * - the same stage with the virtual clock aligned to the tree afterwards
     - WC setup -483.7 ps, BC hold -156.7 ps
     - the router on ``4_cts.odb``, by hand
   * - setup paths under 278 ps at WC after placement, full size, medium
       effort, 9bc53ff
     - 1,779 endpoints, worst -82.1 ps (configuration risk bank select into
       risk's gross check, fixed since in the configuration unit)
     - ``pnr-near``
   * - the same at BC
     - none
     - ``pnr-near``

The 64-instrument, 16-pair run of 9bc53ff (``make pnr LAYOUT_INSTRUMENTS=64
LAYOUT_PAIRS=16``) reached the end of detailed routing in about 40 minutes
of wall time on a machine shared with other runs (placement 12, clock tree
15, global routing 3, detailed routing 7). Global routing closed with no
edge short of tracks, but the detailed router stopped with 8,989
violations, because the count no longer fell. Most lie
on M4, the layer of the macro pins and of the PDN straps beside them:

.. list-table::
   :header-rows: 1

   * - violation
     - count
   * - metal spacing
     - 3,688
   * - end-of-line keep-out
     - 1,684
   * - end-of-line spacing
     - 1,571
   * - short
     - 985
   * - corner spacing
     - 608
   * - cut spacing
     - 431
   * - cut short
     - 22

The flow's final report then stopped at parasitic extraction, which refuses
a layout with faults, so the sign-off hook did not run and there
are no routed timing figures. ``make pnr-report`` fails this run for the
DRC count and for the missing ``6_signoff.rpt``.

Equivalence
-----------

``pnr-eqv`` writes a flat reference of the RTL with the same defines and
proves the routed netlist against it, with the macros compared at their
pins and the synthesis stages as hints. Only exit 0 passes. A routed
netlist has not been proved yet, because no run of the current RTL has
reached the end of routing. To try the check on a whole block, the
medium-effort synthesis netlist of 9bc53ff (529,191 cells) was run against
its RTL with the same job. The check gave no answer within its 2,400 s
wall budget (exit 2), which counts as a failure. A block of this size has to be
proved unit by unit, which is not set up yet.

Gate level
----------

``make gl-main`` runs the top-level test ``main_path`` on the synthesized
netlist, and ``make gl-reset`` starts the netlist from X with idle inputs,
holds reset for 16 cycles and then checks every control output
(``o_ord_valid``, ``o_ord_last``, ``o_ord_abort``, ``o_rpt_ready``,
``o_pready``, ``o_pslverr``, ``o_log_tvalid``, ``o_log_tlast``, ``o_kill``,
``o_irq``) in each of the next 6,000 cycles, which covers the initialisation
walks. It also checks that the outputs are unknown before the first clock
edge, so that a run that did not start from X fails, and that ``o_kill`` is
set after reset. Both take ``GL_NETLIST`` (``$(BUILD)/synth/ut_t2t_top.v``
by default). The RAM macros run on the models in ``syn/gl``: a read gives
its word in the next cycle and X in every other cycle, a read of the word
being written gives X, and a write under an unknown enable or address
spoils the whole array.

.. list-table::
   :header-rows: 1

   * - run on 9bc53ff
     - netlist
     - result
   * - ``make gl-main``
     - ``make synth`` (high effort)
     - passed, no error, first-group latencies 15 to 17 cycles
   * - ``make gl-reset``
     - ``make synth`` (high effort)
     - passed
   * - ``make gl-reset``
     - ``make synth SYNTH_EFFORT=medium``
     - passed

Known limits
------------

* In the 64 and 16 run the port delays' virtual clock was not aligned with
  the clock tree, so the ports were timed against a clock some 480 ps
  earlier than the registers' and hold repair padded every input path by
  that much. Its figures describe those constraints, not the intended ones.
  Aligning the clock on the saved clock-tree stage gave -483.7 ps of setup
  at WC and -156.7 ps of hold at BC, because the padding was already in.
  The next run aligns it right after the floorplan, before any repair.
* ``make pnr`` has not passed at any size. Routing was tried twice: at
  full size on the earlier netlist (global routing failed) and at 64 and 16
  on 9bc53ff (detailed routing left 8,989 violations). The best timing
  figures are those of clock tree synthesis above (8.7 ps setup, 13.2 ps
  hold, both corners, 64 and 16, with the unaligned port clock). The next
  things to try are a wider macro halo than 2 um, which gives the M4 pins
  room from the straps, and a lower density around the macros.
* The full-size block (over 500,000 cells and 774 macros) was not laid out
  after the monitor and the log came in, although the reduced run of
  similar size shows that one would reach the end of routing here in under
  an hour. The one full-size run, on the
  earlier 275,000-cell netlist, failed global routing at 40 % utilization.
  The config now asks for 30 %, which no full-size run has tried to the end.
* Reduced sizes do not make the block small (488,379 cells at 64 and 16),
  because many arrays turn into flops below the macro size. Laying out
  unit by unit from this config and SDC would need a port-level SDC for each
  unit and is not done.
* The routed-netlist equivalence check has not run, and on the whole
  synthesized block it ran out of time (exit 2).
* Both corners time the macros with their one Liberty view, which is
  nominal (0.7 V, 25 C). Paths into and out of the macros are therefore
  timed optimistically at the slow corner and pessimistically at the fast
  one, and synthesis has the same limit.
* The layout's DRC is that of the detailed router only. There is no
  sign-off DRC deck for ASAP7 beyond the flow's, and no LVS is run.
