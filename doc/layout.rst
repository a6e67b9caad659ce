Layout
======

The block is laid out unit by unit with the stock OpenROAD flow on the ASAP7
platform, starting from our own synthesis of each unit rather than the
flow's synthesis. The units' syntheses add up to 560,953 cells and their
layouts to 251 macros (``make pnr-synth UNIT=name`` for each, the parser
counted twice), far more than the requirements allow in one layout (40,000 cells), and no
reduced size makes it small, because the monitor, the decision log and the
arbiter do not scale with the number of instruments and pairs. So every
module that the top level instantiates is laid out on its own, at full
size, from one config (``syn/layout/config.mk``) and one SDC
(``syn/ut_unit.sdc``). The top level itself holds instances and wires only.
Its little logic (statistics and interrupt event mapping, the joined
initialisation flag, the merged kill request, the order stall and the kill
output) sits in the status unit ``ut_event_map``, which is laid out too.

For each unit ``make pnr`` synthesizes the unit with the unit SDC, runs the
flow through placement, clock tree, routing and the final report at both
corners, proves the routed netlist equal to the unit's RTL, and reads the
flow's reports to decide pass or fail. It runs outside CI. The tools behind
each step are listed in *Tools*.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - contains
   * - ``ut_rx_parser``
     - one line's parser with its CRC (the top has two, laid out once)
   * - ``ut_feed_arbiter``
     - the arbiter with both standby buffers
   * - ``ut_inst_lookup``
     - the hashed instrument table and its command engine
   * - ``ut_book``
     - quotes, stale flags, speculative state and the fan-out
   * - ``ut_spread_est``
     - the estimator and the hysteresis comparators
   * - ``ut_pair_fsm``
     - the pair FSM, its report handling and scans
   * - ``ut_risk``
     - risk checks, totals, token buckets and the kill switch
   * - ``ut_order_builder``
     - the order builder
   * - ``ut_cfg``
     - registers, banked tables, commits, commands and the statistics
   * - ``ut_integrity_mon``
     - the stage-integrity monitor
   * - ``ut_audit``
     - the decision log
   * - ``ut_event_map``
     - the status unit described above, with no registers

Running it
----------

.. list-table::
   :header-rows: 1

   * - target
     - what it does
   * - ``pnr``
     - every unit, each as one job of the make ``-j`` pool, one verdict
       line per unit at the end; fails unless every unit passes
   * - ``pnr UNIT=name``
     - the steps below for one unit, then its report
   * - ``pnr-synth UNIT=name``
     - synthesis of the unit with the unit SDC, into
       ``$(BUILD)/pnr/name/synth``, then the worst input-to-output path
       and the boundary check; fails if an output that goes to another
       unit depends on an input in the same cycle
   * - ``pnr-flow UNIT=name``
     - the flow up to ``LAYOUT_STAGE`` (``finish`` by default), with
       ``LAYOUT_JOBS`` cores (6 by default)
   * - ``pnr-eqv UNIT=name``
     - equivalence of the routed netlist ``6_final.v`` with the unit's RTL
   * - ``pnr-report UNIT=name``
     - ``syn/layout/layout_report.py`` on the unit's folder
   * - ``pnr-near UNIT=name``
     - every setup path under a tenth of the period after placement, at
       each corner, with ideal clocks

Each report adds its verdict line, with the time and the commit, to
``$(BUILD)/pnr/results.log``, so the log keeps every run. For example::

   make pnr BUILD=build/me UNIT=ut_rx_parser

Without ``UNIT``, every unit of ``LAYOUT_UNITS`` is a job of the make
``-j`` pool, and each job runs synthesis, the flow and equivalence with
``LAYOUT_JOBS`` cores. The cores in use are then about the number of jobs
times ``LAYOUT_JOBS``, so on eight cores::

   make -j3 pnr LAYOUT_JOBS=2

lays out three units at a time. The units start largest first (the monitor,
the configuration unit, the book), because a unit's flow took 3.7 to 19.5
minutes in the runs below and the run should not end on a large one. Each
unit writes its steps to ``$(BUILD)/pnr/name/pnr.log`` and prints one line
as it starts and one with its verdict as it ends. A failing unit does not stop the others. The run
closes with the verdict line of every unit in the order of
``LAYOUT_UNITS``, and fails if any unit has not passed. Without ``-j`` the
units run one after another.

Constraints
-----------

The unit SDC has the 2,778 ps clock on ``i_clk`` and separate minimum and
maximum delays on every other port. The delays come from a budget of the
path between two neighbouring units, from a register in one to a register
in the other:

.. list-table::
   :header-rows: 1

   * - part of the path
     - share of the period
     - time (ps)
   * - sending unit, register to output port
     - 45 %
     - 1,250
   * - route between the units
     - 10 %
     - 278
   * - receiving unit, input port to register
     - 45 %
     - 1,250

So every input gets a maximum delay of 1,528 ps (the sending share and the
route), and every output a maximum delay of 1,528 ps (the route and the
receiving share). The two unit shares are equal because the units drive
their outputs from logic as well as from registers (read muxes, gated
valids) and take their inputs into logic, and neither side is lighter as a
rule. The route gets a tenth (278 ps), meant for a buffered wire of a few
hundred microns between neighbouring units. That share is an allowance,
not a figure measured on an assembled block.

The hold budget is 30 ps: an output must not change until 30 ps after the
clock edge (output minimum delay -30 ps), so every input can be taken as
stable until then (input minimum delay 30 ps).

The status unit has no registers. It is glue between units and lies within
the route's share, so its inputs arrive at 1,250 ps and its outputs are due
at 1,528 ps, which leaves it 278 ps. The SDC picks this case when the unit
has no registers.

The port delays refer to a virtual clock of the same period, which
follows the latency of the unit's clock tree from the floorplan on (see
*Tools*), because the neighbouring units sit on the same tree. There are no
timing exceptions, and no clock uncertainty is set. The block's own SDC
(``syn/ut_t2t.sdc``) is unchanged and still serves ``make synth`` and
runs of the whole block.

A unit port that the top level wires straight to a port of the block
faces the MAC, the session engine, the log reader or the host, not another
unit. It keeps the budget that the block's own SDC gives that port (400 ps
for the feeds, 700 ps for reset, the session inputs and every output,
1,000 ps for APB, 40 ps and -20 ps minimum), and not the split between two
units. This matters for a path that the interface specifies as
combinational, such as reset to ``o_log_tvalid`` (*Interface
specification*, Log port in reset). Every unit also has ``i_rst_n`` from the
block.

.. list-table:: Unit ports with the block's budget, besides ``i_rst_n``
   :header-rows: 1

   * - unit
     - ports
   * - ``ut_rx_parser``
     - ``i_valid``, ``i_data``, ``i_keep``, ``i_last``, ``i_err`` (feed A or B)
   * - ``ut_pair_fsm``
     - ``i_rpt_valid``, ``i_rpt``, ``o_rpt_ready``
   * - ``ut_order_builder``
     - ``o_ord_valid``, ``i_ord_ready``, ``o_ord_data``, ``o_ord_last``,
       ``o_ord_abort``
   * - ``ut_audit``
     - ``o_log_tvalid``, ``i_log_tready``, ``o_log_tdata``, ``o_log_tlast``
   * - ``ut_cfg``
     - the APB ports and ``o_irq``
   * - ``ut_event_map``
     - ``i_ord_ready``, ``o_kill``

The SDC lists these ports unit by unit, because a name does not tell them
apart. For example, ``ut_cfg.o_irq`` drives the block's ``o_irq`` while
``ut_pair_fsm.o_irq`` goes to the status unit, and ``ut_risk.o_kill`` goes
to three units while the status unit drives the block's ``o_kill``. The
status unit's ``i_ord_valid`` reads the block's ``o_ord_valid``, which the
order builder drives, so it gets the budget of an input from another unit.
The list must follow the top level's wiring. A listed port that the unit
does not have raises an error in the SDC, which stops the layout flow.
Synthesis only reports it as a warning in the output of ``make pnr-synth``.

A path that enters a unit and leaves it in the same cycle without a
register (a ready that depends on the incoming valid, a read address passed
on to the table that answers it) gets less than nothing from this budget:
1,528 ps at the input and 1,528 ps at the output are more than the period.
No unit has such a path to another unit, because every unit boundary is
registered (*Design overview*, Unit boundaries). ``make pnr-synth`` checks
this after each unit's synthesis from the timing report of synthesis and
fails on any input-to-output path that ends at an output going to another
unit. The status unit, which has no registers, is the one exception: it is
route glue and its paths lie within the route's share.

Settings
--------

``syn/layout/config.mk`` holds the flow's settings. ``UNIT`` names the
module, which becomes the flow's design name, so every unit runs from the
same file.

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
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros are abstracts with no layout
   * - ``CORE_UTILIZATION``
     - 30 %
     - the first full-size run at 40 % failed global routing beside a
       column of macros
   * - ``PLACE_DENSITY``
     - 0.60
     - the platform's value
   * - ``MACRO_PLACE_HALO``
     - 6 um across, 4 um up and down
     - the macro pins sit on M4 along one side, one on every track, and
       each wire that leaves them needs room to climb to M5 before it meets
       other wires; 2 um left the detailed router with thousands of M4
       spacing and end-of-line violations at the pins
   * - ``MACRO_ROWS_HALO_X``, ``MACRO_ROWS_HALO_Y``
     - 4 um, 2 um
     - no rows, and so no cells or rails, within this distance of a macro;
       wider across, where the pins are
   * - ``PDN_TCL``
     - ``syn/layout/pdn.tcl``
     - the platform's grid (rails on M1 and M2, straps on M5 and M6) with a
       macro grid whose halo is the rows' halo: the rails and their via
       stacks from M2 to M5 stop that far from each macro, so no M3 or M4
       pad of a stack lands among the pin wires, which caused the shorts
       and spacing faults at the straps; the M5 straps over a macro reach
       its own M4 power pins
   * - ``POST_MACRO_PLACE_TCL``
     - ``syn/layout/macro_hook.tcl``
     - three changes after macro placement, below
   * - pin column on an M5 track
     - each macro moves by less than 0.048 um
     - the pins are M4 squares no wider than a wire, so a via lands on one
       only where an M5 track crosses its middle; the placer aligns them
       to the M4 tracks only
   * - no M4-M5 via in a macro's pin strip
     - a V4 obstruction over the 0.1 um strip inside the pin edge
     - the register-file macros leave this strip free on M4, and the
       router dropped vias of passing nets there, 0.013 um from the ends of
       the macro's M4 power rails (3,727 of the 5,207 violations left after
       five iterations in the estimator's first run); the pins are then
       reached by an M4 stub from outside
   * - ``MACRO_DENSITY_RING``, ``MACRO_DENSITY_MAX``
     - 6 um, 40 %
     - a soft placement blockage in a ring around each macro keeps the
       cells there sparse, so their own pins leave tracks free for the
       macro's wires; a hard one failed the placement check, because the
       taps beside the macros lie in it
   * - ``DETAILED_ROUTE_END_ITERATION``
     - 20
     - a unit whose violations no longer fall ends in minutes rather than
       an hour; the units that closed did so within a few iterations
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps, 25 ps for the configuration unit
     - hold repair leaves a little room at the fast corner. The
       configuration unit's table read data leave its RAM tiles through
       their row multiplexers, and their hold at BC fell by about 15 ps
       between global and detailed routing, to -4.7 ps with 10 ps
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/layout/signoff.tcl``
     - writes cells, macros, core area, utilization, the worst setup and
       hold slack of each corner and the count of unrouted signal nets
       into ``6_signoff.rpt``

Pass criteria
-------------

``layout_report.py`` passes a unit only when all of these hold, and fails it
when a report, a figure or a line it expects is missing or cannot be read:

* no signal net is left unrouted;
* the detailed router ends with no DRC violation, and its DRC report lists
  none;
* setup and hold slack are not negative at either corner, at 2,778 ps with
  propagated clocks and extracted parasitics;
* the equivalence check exits with 0;
* the unit-boundary check after its synthesis passed
  (``inout_verdict.txt``).

Results
-------

Every unit passes with this config and SDC unchanged. The repairs of the
risk checks and starts, the instrument table, the book's flags and the APB
response changed the RTL of risk, the lookup, the book and the
configuration unit, and the constraints now name each unit's block ports
(Constraints), which changed the budgets of the configuration unit, the
pair FSM, risk and the parser. Five of those rows come from ``make -k -j2
pnr LAYOUT_JOBS=2 LAYOUT_UNITS="ut_cfg ut_pair_fsm ut_book ut_rx_parser"``
on commit ca48a4a and ``make pnr LAYOUT_JOBS=2 LAYOUT_UNITS=ut_inst_lookup``
on commit 50f99a5, whose RTL of each laid-out unit is the final one, each
passing at the first attempt. Risk's row comes from ``make pnr
UNIT=ut_risk LAYOUT_JOBS=4`` on commit 0729e48, whose risk RTL is that of
41dc228, passing at the first attempt. In that RTL an early start never
waits for the update engine, which reads through the third position RAM
copy and holds one write cycle beside a pair's early start.
The run took 11 min 46 s of wall time, of which the flow took 7 min 39 s
and the equivalence check 2 min 59 s. The other six units' files and
budgets did not change. The estimator's row comes from ``make -k -j3 pnr
LAYOUT_JOBS=2 LAYOUT_UNITS="ut_book ut_spread_est ut_cfg"`` on commit
89bd86c, the weighted mid's final RTL, and the rest are those of release
1.1: ten units from one run of ``make -k -j3 pnr LAYOUT_JOBS=2`` on commit
90021e3, and the arbiter and the decision log from ``make -k -j2 pnr
LAYOUT_JOBS=2 LAYOUT_UNITS="ut_feed_arbiter ut_audit"`` on commit 0f0ffc7.
No unit needed a second attempt.
These runs shared this 8-core machine with simulation and synthesis jobs,
so their wall times are not comparable with the earlier runs. Each unit's
boundary check printed ``inout: PASS``: no unit has an input-to-output path
to another unit, and the status unit's paths are its glue. Cells and
macros are those of the routed unit without fill and taps, utilization
counts cells and macros against the core area, and slack is the worst at
each corner, setup before hold, with propagated clocks after extraction.
The per-run verdict lines are kept in ``$(BUILD)/pnr/results.log``.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - core (um2)
     - util. (%)
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - router DRC
     - equivalence
     - verdict
   * - ``ut_rx_parser``
     - 4,459
     - 0
     - 1,608
     - 35.8
     - 752.6 / 10.9
     - 977.7 / 14.3
     - 0
     - exit 0
     - pass
   * - ``ut_event_map``
     - 626
     - 0
     - 162
     - 29.9
     - 113.7 / 10
     - 196.5 / 10
     - 0
     - exit 0
     - pass
   * - ``ut_inst_lookup``
     - 6,181
     - 16
     - 39,748
     - 30.3
     - 463.3 / 43.8
     - 754.1 / 24.8
     - 0
     - exit 0
     - pass
   * - ``ut_order_builder``
     - 31,153
     - 6
     - 16,406
     - 34.6
     - 374.1 / 19.7
     - 743.7 / 15.2
     - 0
     - exit 0
     - pass
   * - ``ut_feed_arbiter``
     - 83,415
     - 18
     - 52,497
     - 31.8
     - 174.6 / 23.8
     - 624.9 / 26.6
     - 0
     - exit 0
     - pass
   * - ``ut_cfg``
     - 122,187
     - 83
     - 143,211
     - 33.2
     - 44.5 / 72.3
     - 439.3 / 23.2
     - 0
     - exit 0
     - pass
   * - ``ut_integrity_mon``
     - 157,479
     - 0
     - 68,478
     - 32.4
     - 378.7 / 25.3
     - 700.4 / 11.8
     - 0
     - exit 0
     - pass
   * - ``ut_pair_fsm``
     - 108,413
     - 28
     - 62,038
     - 34.2
     - 44.7 / 32.9
     - 226 / 10.4
     - 0
     - exit 0
     - pass
   * - ``ut_audit``
     - 49,359
     - 56
     - 67,101
     - 32.5
     - 464.6 / 51
     - 753.1 / 6.3
     - 0
     - exit 0
     - pass
   * - ``ut_spread_est``
     - 56,321
     - 40
     - 58,173
     - 32.4
     - 58 / 46.7
     - 496.5 / 6.9
     - 0
     - exit 0
     - pass
   * - ``ut_risk``
     - 96,789
     - 50
     - 77,987
     - 33.4
     - 190.9 / 43.5
     - 586.1 / 17.6
     - 0
     - exit 0
     - pass
   * - ``ut_book``
     - 93,252
     - 8
     - 82,127
     - 31.9
     - 87.3 / 45.4
     - 534.3 / 26.2
     - 0
     - exit 0
     - pass

The tightest figures are the decision log's hold at BC (+6.3 ps), the
estimator's (+6.9 ps) and the status unit's (+10 ps at both corners), and
the configuration unit's setup at WC (+44.5 ps). The routed paths behind
them were not read.

Attempts on the registered boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the boundaries were registered, the pair FSM, risk, the book and
the estimator failed this flow after two attempts each, only on paths that
entered the unit and left it in the same cycle (FSM -607.6 ps WC setup and
-64.9 ps BC hold, risk -824.1 / -21.0, book -740.2 / -55.5, estimator
-668.7 / -17.0). With the boundaries registered, all four passed at the
first attempt (c2e77d9, with the figures of the table above for the FSM,
the book and the estimator). Two units needed a second one:

.. list-table::
   :header-rows: 1

   * - unit
     - first attempt
     - second attempt
   * - ``ut_cfg``
     - c2e77d9, with the wider RAM macros of the halo-aware tile choice:
       -4.7 ps hold at BC on ``o_lim_rd_data``, from the limit table's
       registered row select through the row multiplexer, with 10 ps of
       hold margin; every other figure met
     - b84e9e6, the same RTL with 25 ps of hold margin for this unit: pass,
       the figures of the table
   * - ``ut_order_builder``
     - c2e77d9: synthesis refused the input queue, whose entries had grown
       by the risk values of the decision to 5,200 bits, over the
       4,096-bit limit for memories
     - b84e9e6, the queue keeps the decision without the risk values, which
       end at risk: pass
   * - ``ut_risk``
     - b84e9e6: pass on its own; the whole block's synthesis then missed
       the clock by 77 ps on risk's path from the position engine's slot
       into a leg's reserved record
     - 1f3a13a, with the slot compares and the engine's next write moved
       into registers of the start cycle: pass

Equivalence
-----------

``pnr-eqv`` writes a flat reference of the unit's RTL and proves the routed
netlist against it, with the macros compared at their pins and the
synthesis stages as hints. Only exit 0 passes. In the run of the table
every unit was proved equal (exit 0), in 0.6 s for the status unit to
2 min 59 s for risk on four threads, where the whole synthesized block had
given no answer within 2,400 s in an earlier attempt. The flow itself took
32 s to 7 min 32 s of wall time a unit on two cores, and 7 min 39 s for
risk on four.

Earlier attempts
----------------

Before this flow the block was tried whole. The full-size netlist before
the monitor and the log (275,000 cells) failed global routing at 40 %
utilization, and a build at 64 instruments and 16 pairs (488,379 cells,
because arrays that shrink below 4,097 bits become flops) ended detailed
routing with 8,989 violations, most of them M4 spacing, end-of-line and
shorts at the macro pins and the straps beside them. The macro settings
above answer those.

Gate level
----------

``make gl-main`` runs the top-level test ``main_path`` on the synthesized
netlist, with every check at the block's ports and none inside it (the
testbench's check of the book's pair-update stream is left out, because the
netlist keeps no such net), and ``make gl-reset`` starts the netlist from X with idle inputs,
holds reset for 16 cycles and then checks every control output
(``o_ord_valid``, ``o_ord_last``, ``o_ord_abort``, ``o_rpt_ready``,
``o_pready``, ``o_pslverr``, ``o_log_tvalid``, ``o_log_tlast``, ``o_kill``,
``o_irq``) in each of the next 6,000 cycles, which covers the initialisation
walks. It also checks that ``o_kill`` is set after reset, and that a run
that did not start from X fails: a quarter of a period after time zero,
before the first clock edge, the six control outputs that come from flops
alone (``o_ord_valid``, ``o_ord_last``, ``o_ord_abort``, ``o_log_tlast``,
``o_kill`` and ``o_irq``) must all be unknown. The other four
(``o_rpt_ready``, ``o_pready``, ``o_pslverr`` and ``o_log_tvalid``) are
gated with ``i_rst_n`` and are low from time zero, so that check leaves them
out. Both take ``GL_NETLIST`` (``$(BUILD)/synth/ut_t2t_top.v``
by default). The RAM macros run on the models in ``syn/gl``: a read gives
its word in the next cycle and X in every other cycle, a read of the word
being written gives X, and a write under an unknown enable or address
spoils the whole array.

.. list-table::
   :header-rows: 1

   * - run
     - netlist
     - result
   * - ``make gl-main``
     - ``make synth`` (high effort) of d6fc5b0, the final RTL
     - passed, no error, first-group latencies 15 to 17 cycles and later
       groups 18 to 20
   * - ``make gl-reset``
     - the same netlist
     - passed
   * - ``make gl-main``, ``make gl-reset``
     - ``make synth`` (high effort) with the halo in the RAM tile choice
       (*Synthesis*, RAM macros)
     - both passed, the same latencies
   * - ``make gl-reset``
     - ``make synth SYNTH_EFFORT=medium`` of 9bc53ff
     - passed
   * - ``make gl-main``, ``make gl-reset``
     - ``make synth`` (high effort) of 1f3a13a, the final RTL
     - both passed, first-group latencies 15 to 17 cycles
   * - ``make gl-main``, ``make gl-reset``
     - ``make synth`` (high effort) of 6586d7d, the repaired RTL, with the
       start-from-X check in ``make gl-reset``
     - both passed, no error, first-group latencies 15 to 17 cycles and
       later groups 18 to 20
   * - ``make gl-main``, ``make gl-reset``
     - ``make synth SYNTH_THREADS=2`` (high effort) of 0729e48, with risk's
       early starts beside the update engine
     - both passed, no error, first-group latencies 15 to 17 cycles and
       later groups 18 to 20

Known limits
------------

* The unit budget holds only because no path runs from an input of a unit
  to an output that goes to another unit. A new such path fails
  ``make pnr-synth`` before the flow starts.
* A unit is timed against the budget alone. The block as a whole, with the
  units side by side and the real wires between them, has not been laid
  out or timed, and no top-level assembly of the unit layouts exists.
* The virtual clock of the port delays takes one latency of the unit's
  tree for both corners. Hold repair therefore pads input paths with
  buffers (up to 11 on one input of the pair FSM), and outputs that leave
  RAM tiles need more hold margin than the rest (the configuration unit's
  25 ps). The padding costs those paths setup time at WC, and a latency
  per corner was not tried.
* The detailed router stops after 20 iterations. A unit that would have
  closed later is reported as failing.
* Both corners time the macros with their one Liberty view, which is
  nominal (0.7 V, 25 C). Paths into and out of the macros are therefore
  timed optimistically at the slow corner and pessimistically at the fast
  one, and synthesis has the same limit.
* The layout's DRC is that of the detailed router only. There is no
  sign-off DRC deck for ASAP7 beyond the flow's, and no LVS is run.
