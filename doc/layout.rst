Layout
======

The block is laid out unit by unit with the stock OpenROAD flow on the ASAP7
platform, starting from our own synthesis of each unit rather than the
flow's synthesis. The units' syntheses add up to 518,264 cells and 312
macros (``make pnr-synth UNIT=name`` for each, the parser counted twice,
before the RAM tile choice counted the halo, which leaves 243 macros),
far more than the requirements allow in one layout (40,000 cells), and no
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

A unit port that is also a port of the block (reset, the order port, the
session reports, the log port, APB, ``o_kill`` and ``o_irq``) faces the
MAC, the session engine, the log reader or the host, not another unit. It
keeps the budget that the block's own SDC gives that port (700 ps for reset,
the session inputs and every output, 1,000 ps for APB, 40 ps and -20 ps
minimum), and not the split between two units. This matters for a path
that the interface specifies as combinational, such as reset to
``o_log_tvalid`` (*Interface specification*, Log port in reset).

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

Each row comes from the steps of ``make pnr UNIT=name`` (``pnr-synth``,
``pnr-flow``, ``pnr-eqv``, ``pnr-report``) on a machine shared with other
work. Cells and macros are those of the routed unit without fill and taps,
utilization counts cells and macros against the core area, and slack is the
worst at each corner, setup before hold, with propagated clocks after
extraction. The per-run verdict lines are kept in
``$(BUILD)/pnr/results.log``.

The builder, the FSM, risk, the book, the log and the status unit were run
on the final RTL (commits b295d32 and d6fc5b0, which differ only outside
these units) with the block-port budget, three units at a time with 3 cores
each. The parser, the arbiter, the lookup, the estimator, the
configuration unit and the monitor were run earlier, one at a time with 6
cores, on the same RTL of those units but before the block-port budget was
added. That budget only loosens port constraints (inputs arrive earlier,
outputs are due later and the hold margins are smaller), so they were not
run again.

The lookup, the book and the configuration unit changed macros when the
RAM tile choice began to count the rows' halo (*Synthesis*, RAM macros), so
their rows below come from a new run with ``make -j3 pnr
LAYOUT_UNITS="ut_cfg ut_book ut_inst_lookup" LAYOUT_JOBS=1``, three units
at a time on one core each. The flow took 43 s for the lookup, 5.6 minutes
for the book and 9.8 minutes for the configuration unit. The lookup and the
book came out as before (the book on its input-to-output paths only). The
configuration unit now misses hold at BC, see Failing units.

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
     - 4,497
     - 0
     - 1,632
     - 35.9
     - 120.7 / 11.6
     - 666.7 / 13.6
     - 0
     - exit 0
     - pass
   * - ``ut_event_map``
     - 626
     - 0
     - 162
     - 29.9
     - 113.7 / 10.0
     - 196.5 / 10.0
     - 0
     - exit 0
     - pass
   * - ``ut_inst_lookup``
     - 5,719
     - 8
     - 20,960
     - 30.4
     - 486.3 / 48.8
     - 792.4 / 36.2
     - 0
     - exit 0
     - pass
   * - ``ut_order_builder``
     - 27,184
     - 6
     - 14,736
     - 34.5
     - 412.9 / 29.3
     - 756.7 / 16.8
     - 0
     - exit 0
     - pass
   * - ``ut_feed_arbiter``
     - 84,639
     - 18
     - 52,484
     - 32.2
     - 166.7 / 19.3
     - 594.8 / 23.0
     - 0
     - exit 0
     - pass
   * - ``ut_cfg``
     - 93,049
     - 55
     - 106,786
     - 32.2
     - 134.9 / 32.7
     - 470.7 / -153.0
     - 0
     - exit 0
     - fail
   * - ``ut_integrity_mon``
     - 158,416
     - 0
     - 68,620
     - 32.6
     - 380.3 / 45.5
     - 667.7 / 20.1
     - 0
     - exit 0
     - pass
   * - ``ut_pair_fsm``
     - 87,248
     - 22
     - 51,353
     - 33.2
     - -607.6 / -6.4
     - -511.6 / -64.9
     - 0
     - exit 0
     - fail
   * - ``ut_audit``
     - 49,831
     - 56
     - 66,989
     - 32.6
     - 187.4 / 52.0
     - 726.3 / 10.2
     - 0
     - exit 0
     - pass
   * - ``ut_spread_est``
     - 35,688
     - 28
     - 39,554
     - 32.1
     - -668.7 / 48.1
     - -532.8 / -17.0
     - 0
     - exit 0
     - fail
   * - ``ut_risk``
     - 47,984
     - 42
     - 53,842
     - 32.8
     - -824.1 / 15.0
     - -620.5 / -21.0
     - 0
     - exit 0
     - fail
   * - ``ut_book``
     - 88,045
     - 8
     - 79,975
     - 31.8
     - -795.3 / 47.8
     - -593.2 / -38.1
     - 0
     - exit 0
     - fail

The arbiter's first run, before the pin column and the via bar, was
stopped in detailed routing with 1,842 violations after five iterations,
1,635 of them at the register-file macro pins. The second run, with both,
is the one in the table.

Failing units
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - attempts
     - what fails
   * - ``ut_pair_fsm``
     - two
     - only paths from an input to an output. The first run (RTL before
       the decision units' last changes) gave -718.5 ps at WC on the pair
       table's read data to the decision (``i_fsm_rd_data`` to ``o_dec``),
       the incoming signal to the table read address (``i_sig`` to
       ``o_fsm_rd_pair``) and reset to ``o_rpt_ready``, and -65.9 ps hold
       at BC on ``i_init_done`` to ``o_rpt_ready``. The second, on the
       final RTL with the block-port budget, gave -607.6 ps at WC and
       -64.9 ps hold at BC. Its worst paths into registers have +42.6 ps of
       setup at WC and +15.6 ps of hold at BC.
   * - ``ut_risk``
     - two
     - only paths from an input to an output: the limit table's read data
       to the reject and the passed decision (``i_lim_rd_data`` to
       ``o_rej`` and ``o_dec_valid``) and the decision to the table read
       slot. -851.9 ps at WC in the first run, -824.1 ps at WC and -21.0 ps
       hold at BC in the second. Its worst paths into registers have
       +212.7 ps of setup at WC and +14.5 ps of hold at BC.
   * - ``ut_book``
     - three
     - only paths from an input to an output: the incoming token to the
       statistics events and the leg table read request (``i_tok`` to
       ``o_stat`` and ``o_leg_rd_en``) and the leg table's read data to the
       statistics events. -801.1 ps at WC in the first run (RTL before the
       tag allocator), -740.2 ps at WC and -55.5 ps hold at BC in the
       second. Its worst paths into registers have +62.7 ps of setup at WC
       and +26.9 ps of hold at BC. The third run, with 8 macros instead of
       38, gave -795.3 ps at WC on the same paths and -38.1 ps hold at BC
       from ``i_pupd_ready`` to ``o_stat``.
   * - ``ut_cfg``
     - two with the present macros
     - hold at BC on paths from registers to output ports (the monitor's
       configuration ``o_mon_cfg``, ``o_risk_gcfg`` and ``o_prdata``), by
       up to 153.0 ps. The virtual clock takes one latency for both corners
       (391 ps, the late one), which the router warns of, while
       the unit's registers see 185 to 214 ps at BC, so thousands of
       endpoints need hold buffers. Hold repair placed 13,781 and left the
       rest, because they cost setup. A second run with
       ``PLACE_DENSITY=0.50`` on the command line (not in the config) got
       to -8.7 ps with 28,939 buffers, where hold repair reached its buffer
       limit. The same unit with its earlier macros (commit dad1b98, 86
       macros, same flow and constraints) passed with +11.1 ps of hold at
       BC after 28,454 buffers, also at that limit, so the unit's hold at
       BC was marginal before and the new floorplan tipped it.
   * - ``ut_spread_est``
     - two
     - the first run was stopped by hand in detailed routing with 5,207
       violations after five iterations, before the pin strip was barred
       to vias; the second routed clean, and only paths from an input to
       an output fail: the incoming update to the ready, the table read
       address and request and the commits (``i_pupd`` to
       ``o_pupd_ready``, ``o_cmp_rd_pair``, ``o_est_rd_en``), -668.7 ps
       at WC, -17.0 ps hold at BC; every path that ends at a register meets

The log unit failed its first run on one path, reset to the log's valid
(``i_rst_n`` to ``o_log_tvalid``, -476.3 ps at WC and -98.2 ps hold at BC),
which the interface specifies as combinational. With the block-port budget
it passes. The configuration unit had a failing path as well (the lookup's
busy to the command valid, -33.7 ps in its synthesis estimate), which was
taken out in the RTL. A start is refused while the lookup is busy and the
lookup only turns busy after the valid, so the pending start alone is the
valid. Its layout above is of that RTL.

Each remaining failing path is an input-to-output path of the kind
described under Constraints. Registering them would cost a cycle per
crossing, three between the signal and the order port, and the first group
of a message is already at the 20-cycle limit, so they are left as misses
after two attempts. A budget per interface, taken from the assembled
block's own timing, is the next step. Taking those paths out of the unit
constraints (a false path from every input to every output) made the FSM
and risk meet in synthesis (+12.6 ps and +4.5 ps), which shows that nothing
else in them misses.

The configuration unit misses for another reason, hold at BC on paths from
its registers to its outputs (see the table above). A virtual clock for
each corner, as the router's warning suggests, would give the port delays
the fast corner's own latency. It was not tried.

Equivalence
-----------

``pnr-eqv`` writes a flat reference of the unit's RTL and proves the routed
netlist against it, with the macros compared at their pins and the
synthesis stages as hints. Only exit 0 passes. Every unit that reached
the end of routing was proved equal (exit 0), in 6 s for the status unit
to 6.5 minutes for the pair FSM, where the whole synthesized block had
given no answer within 2,400 s. The flow itself took 3.7 to 19.5 minutes of
wall time a unit.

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

Known limits
------------

* The unit budget cannot be met by a path that runs from an input to an
  output of a unit without a register, and several units have such paths
  on their handshakes and table reads (see Results). A register on one
  side of each boundary would fix them, but on the trigger path each one
  adds a cycle to the decisive-byte-to-order latency, whose target of 20
  cycles is already reached, so the trigger path needs retiming rather than
  a plain pipeline stage.
* A unit is timed against the budget alone. The block as a whole, with the
  units side by side and the real wires between them, has not been laid
  out or timed, and no top-level assembly of the unit layouts exists.
* Hold repair padded input paths with buffers, up to 11 on one input of
  the pair FSM, because the virtual clock launches the inputs with an
  early arrival of the unit's tree. The padding costs those paths setup
  time at WC.
* The detailed router stops after 20 iterations. A unit that would have
  closed later is reported as failing.
* Both corners time the macros with their one Liberty view, which is
  nominal (0.7 V, 25 C). Paths into and out of the macros are therefore
  timed optimistically at the slow corner and pessimistically at the fast
  one, and synthesis has the same limit.
* The layout's DRC is that of the detailed router only. There is no
  sign-off DRC deck for ASAP7 beyond the flow's, and no LVS is run.
