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

   synth: PASS: worst setup slack 14.2 ps at 2778 ps, 502886 cells, 112655 registers, area 154839.5 um2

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

RAM macros
----------

``ut_ram_1p`` and ``ut_ram_1r1w`` keep an array of up to 4,096 bits in
flops. With ``UT_RAM_MACROS`` defined, a larger one is built as a grid of
one platform macro: single-port arrays on the fakeram macros and 1R1W
arrays on the fakeregfile macros. The grid has a row for every macro depth
and a column for every macro width that the array needs. A register after
the macros selects the row that was read and holds the word, so a tiled
wrapper reads in one cycle, as the behavioural array does.

``ut_ram_tile_pkg`` lists every macro of both families with its depth, its
width and its outline from the platform's LEF. ``pick`` takes the macro
whose grid covers the array in the least area and, among equals, in the
fewest macros. The area of a macro is its outline grown by the room that
the layout keeps free around it, 4 um on each side across and 2 um above
and below, so a 512 x 8 macro (4.18 x 42.0 um) counts as 12.18 x 46.0 um.
Unused words and bits cost their share of that area.

That room is the rows' halo of the layout config (``MACRO_ROWS_HALO_X`` and
``MACRO_ROWS_HALO_Y``). The layout cuts the standard cell rows that far
from every macro, so no cell is ever placed there. The placement halo
(``MACRO_PLACE_HALO``, 6 um across and 4 um up and down) is not kept free
by the router's macro placer. In a floorplan of the lookup with 24 macros
of 512 x 8 (``make pnr-flow UNIT=ut_inst_lookup LAYOUT_STAGE=floorplan`` on
commit dad1b98), it set two macros 0.26 um apart across, where their pin
edges face away from each other, and stacked others 0.31 um apart, while
the nearest row was 4.02 um from a macro across and 2.12 um above or below.
The package holds the halo as two constants, and ``make macro-table`` fails
when they differ from the layout config. Where two macros nearly abut, their
halos overlap, so the figure overstates the area of a tight column a little.

Counted by outline alone, narrow macros won where they cost more in the
layout. The pair table's software copy (512 x 267) took 34 macros of
512 x 8 (5,969 um2 of outline) rather than 16 of 256 x 34 (6,001 um2), but
with the halo the 34 take 19,050 um2 and the 16 take 12,461 um2. It now
takes 10 macros of 256 x 64, which take 11,371 um2 with the halo.

The table gives the macros of every wrapper before the change (``make
synth`` on commit dad1b98) and after it (``make synth``). Tiles are rows x
columns of one array, and ``[*]`` merges the copies of a generate loop that
are tiled alike. The area is given as the LEF outline and with the rows'
halo on every side.

.. list-table::
   :header-rows: 1

   * - instance
     - before macro
     - before tiles
     - before count
     - before um2
     - before um2 with halo
     - after macro
     - after tiles
     - after count
     - after um2
     - after um2 with halo
   * - ``u_arbiter.g_line[*].u_standby.u_ring``
     - ``fakeregfile_128x64``
     - 8 x 1, 2 arrays
     - 16
     - 4494.3
     - 9842.2
     - ``fakeregfile_128x64``
     - 8 x 1, 2 arrays
     - 16
     - 4494.3
     - 9842.2
   * - ``u_arbiter.g_line[*].u_standby.u_seq``
     - ``fakeregfile_128x64``
     - 1 x 1, 2 arrays
     - 2
     - 561.8
     - 1230.3
     - ``fakeregfile_128x64``
     - 1 x 1, 2 arrays
     - 2
     - 561.8
     - 1230.3
   * - ``u_audit.u_history.g_lane[*].u_table``
     - ``fakeregfile_128x64``
     - 4 x 1, 7 arrays
     - 28
     - 7865.1
     - 17223.8
     - ``fakeregfile_128x64``
     - 4 x 1, 7 arrays
     - 28
     - 7865.1
     - 17223.8
   * - ``u_audit.u_history.g_msg[*].u_table``
     - ``fakeregfile_128x64``
     - 1 x 1, 4 arrays
     - 4
     - 1123.6
     - 2460.5
     - ``fakeregfile_128x64``
     - 1 x 1, 4 arrays
     - 4
     - 1123.6
     - 2460.5
   * - ``u_audit.u_queue.u_out_fifo.u_ram``
     - ``fakeregfile_128x64``
     - 1 x 4
     - 4
     - 1123.6
     - 2460.5
     - ``fakeregfile_128x64``
     - 1 x 4
     - 4
     - 1123.6
     - 2460.5
   * - ``u_audit.u_queue.u_rej_fifo.u_ram``
     - ``fakeregfile_128x64``
     - 1 x 4
     - 4
     - 1123.6
     - 2460.5
     - ``fakeregfile_128x64``
     - 1 x 4
     - 4
     - 1123.6
     - 2460.5
   * - ``u_audit.u_ring.u_ring``
     - ``fakeregfile_128x64``
     - 2 x 8
     - 16
     - 4494.3
     - 9842.2
     - ``fakeregfile_128x64``
     - 2 x 8
     - 16
     - 4494.3
     - 9842.2
   * - ``u_book.u_fanout.u_ram``
     - ``fakeram_512x8``
     - 2 x 5
     - 10
     - 1755.6
     - 5602.8
     - ``fakeram_256x64``
     - 4 x 1
     - 4
     - 2809.0
     - 4548.5
   * - ``u_book.u_ram``
     - ``fakeram7_256x32``
     - 4 x 7
     - 28
     - 9831.4
     - 21071.7
     - ``fakeram7_256x256``
     - 4 x 1
     - 4
     - 11172.0
     - 14520.0
   * - ``u_builder.u_members.u_ram``
     - ``fakeregfile_128x64``
     - 2 x 3
     - 6
     - 1685.4
     - 3690.8
     - ``fakeregfile_128x64``
     - 2 x 3
     - 6
     - 1685.4
     - 3690.8
   * - ``u_cfg.u_limit.u_soft_ram``
     - ``fakeram7_256x32``
     - 8 x 1
     - 8
     - 2809.0
     - 6020.5
     - ``fakeram7_2048x39``
     - 1 x 1
     - 1
     - 3387.0
     - 4833.1
   * - ``u_cfg.u_limit.u_stage_ram``
     - ``fakeregfile_128x64``
     - 16 x 1
     - 16
     - 4494.3
     - 9842.2
     - ``fakeregfile_128x64``
     - 16 x 1
     - 16
     - 4494.3
     - 9842.2
   * - ``u_cfg.u_pair.u_bkt_ram``
     - ``fakeregfile_128x64``
     - 4 x 1
     - 4
     - 1123.6
     - 2460.5
     - ``fakeregfile_128x64``
     - 4 x 1
     - 4
     - 1123.6
     - 2460.5
   * - ``u_cfg.u_pair.u_cmp_ram``
     - ``fakeregfile_128x64``
     - 4 x 1
     - 4
     - 1123.6
     - 2460.5
     - ``fakeregfile_128x64``
     - 4 x 1
     - 4
     - 1123.6
     - 2460.5
   * - ``u_cfg.u_pair.u_est_ram``
     - ``fakeregfile_128x64``
     - 4 x 2
     - 8
     - 2247.2
     - 4921.1
     - ``fakeregfile_128x64``
     - 4 x 2
     - 8
     - 2247.2
     - 4921.1
   * - ``u_cfg.u_pair.u_fsm_ram``
     - ``fakeregfile_128x64``
     - 4 x 2
     - 8
     - 2247.2
     - 4921.1
     - ``fakeregfile_128x64``
     - 4 x 2
     - 8
     - 2247.2
     - 4921.1
   * - ``u_cfg.u_pair.u_leg_ram``
     - ``fakeregfile_128x64``
     - 4 x 1
     - 4
     - 1123.6
     - 2460.5
     - ``fakeregfile_128x64``
     - 4 x 1
     - 4
     - 1123.6
     - 2460.5
   * - ``u_cfg.u_pair.u_soft_ram``
     - ``fakeram_512x8``
     - 1 x 34
     - 34
     - 5969.0
     - 19049.5
     - ``fakeram_256x64``
     - 2 x 5
     - 10
     - 7022.4
     - 11371.2
   * - ``u_est.u_state``
     - ``fakeregfile_128x64``
     - 4 x 7
     - 28
     - 7865.1
     - 17223.8
     - ``fakeregfile_128x64``
     - 4 x 7
     - 28
     - 7865.1
     - 17223.8
   * - ``u_fsm.u_held_dec_ram``
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
   * - ``u_fsm.u_held_rpt_ram``
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
   * - ``u_fsm.u_ref_ram``
     - ``fakeregfile_128x64``
     - 2 x 3
     - 6
     - 1685.4
     - 3690.8
     - ``fakeregfile_128x64``
     - 2 x 3
     - 6
     - 1685.4
     - 3690.8
   * - ``u_fsm.u_rel_ram``
     - ``fakeregfile_128x64``
     - 4 x 2
     - 8
     - 2247.2
     - 4921.1
     - ``fakeregfile_128x64``
     - 4 x 2
     - 8
     - 2247.2
     - 4921.1
   * - ``u_fsm.u_scan.u_timer_ram``
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
   * - ``u_fsm.u_serial_ram``
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
   * - ``u_lookup.g_way[*].u_ram``
     - ``fakeram_512x8``
     - 2 x 6, 2 arrays
     - 24
     - 4213.4
     - 13446.7
     - ``fakeram_256x64``
     - 4 x 1, 2 arrays
     - 8
     - 5617.9
     - 9097.0
   * - ``u_risk.u_buckets.u_tat_ram``
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
     - 561.8
     - 1230.3
   * - ``u_risk.u_pos_ram0``
     - ``fakeregfile_128x64``
     - 8 x 2
     - 16
     - 4494.3
     - 9842.2
     - ``fakeregfile_128x64``
     - 8 x 2
     - 16
     - 4494.3
     - 9842.2
   * - ``u_risk.u_pos_ram1``
     - ``fakeregfile_128x64``
     - 8 x 2
     - 16
     - 4494.3
     - 9842.2
     - ``fakeregfile_128x64``
     - 8 x 2
     - 16
     - 4494.3
     - 9842.2
   * - ``u_risk.u_undo.u_log``
     - ``fakeregfile_128x64``
     - 4 x 2
     - 8
     - 2247.2
     - 4921.1
     - ``fakeregfile_128x64``
     - 4 x 2
     - 8
     - 2247.2
     - 4921.1
   * - total
     -
     -
     - 320
     - 85251.9
     - 198060.6
     -
     -
     - 243
     - 90681.8
     - 177239.1

``make macro-table`` prints this table from the netlists, for example::

   make macro-table MACRO_RUNS="before=OLD/ut_t2t_top.v after=NEW/ut_t2t_top.v" MACRO_TABLE_FLAGS=--rst

The block went from 320 macros to 243. Their outline grew from 85,252 um2
to 90,682 um2 (6%), and their area with the halo fell from 198,061 um2 to
177,239 um2 (11%). Five arrays in three units changed:

* the lookup ways (1,024 x 43, two arrays) from 2 x 6 macros of 512 x 8 to
  4 x 1 of 256 x 64 each;
* the book's fan-out table (1,024 x 36) from 2 x 5 macros of 512 x 8 to
  4 x 1 of 256 x 64;
* the book's instrument table (1,024 x 224) from 4 x 7 macros of 256 x 32
  to 4 x 1 of 256 x 256;
* the pair table's software copy (512 x 267) from 1 x 34 macros of 512 x 8
  to 2 x 5 of 256 x 64;
* the limit table's software copy (2,048 x 32) from 8 x 1 macros of
  256 x 32 to a single 2,048 x 39.

Every 1R1W array stays on register files of 128 x 64. Before this, the
choice counted the outline without halo, and before that the bits alone,
which put most arrays of 33 to 46 bits on stacks of 32 x 46 register files
(788 macros in all).

Unit and top-level simulations build the wrappers as behavioural arrays,
so ``make unit-common`` checks the tiles on their own. It drives six tiled
wrappers on the gate-level macro models of ``syn/gl`` beside behavioural
wrappers of the same shape, with random reads, writes and idle cycles, and
compares the read data after every cycle. The shapes are single-port
1,024 x 36 (4 x 1 of 256 x 64), 1,024 x 224 (4 x 1 of 256 x 256), 512 x 267
(2 x 5 of 256 x 64) and 2,048 x 32 (one 2,048 x 39), and 1R1W 512 x 404
(4 x 7 of 128 x 64) and 1,024 x 60 (8 x 1 of 128 x 64). The gate-level runs
below use the tiles of the whole block.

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

The whole block was synthesized with the constraints and libraries above
and ``SYNTH_THREADS=4``. The row marked "bits" is main at commit 33f1125
with the earlier macro choice, and the rows marked "area" carry the choice
by outline area, before the halo was counted (see RAM macros). The area is
the synthesis figure, standard cells plus the macros' Liberty areas.

.. list-table::
   :header-rows: 1

   * - make call
     - macro choice
     - worst setup slack (ps)
     - cells
     - registers
     - macros
     - area (um2)
     - latest path
   * - ``make synth SYNTH_EFFORT=medium``
     - bits
     - 90.9
     - 528,946
     - 112,680
     - 788
     - 167,351.4
     - monitor timestamp to a risk bucket gap (``u_mon.now_r`` to
       ``u_risk.u_buckets.s3_gap_taken_r``)
   * - ``make synth SYNTH_EFFORT=medium``
     - area
     - 40.3
     - 516,494
     - 112,655
     - 312
     - 155,228.0
     - decision log record builder, timestamp to stage delta
       (``u_audit.u_build.ts_r`` to ``delta_r``)
   * - ``make synth``
     - area
     - 14.2
     - 502,886
     - 112,655
     - 312
     - 154,839.5
     - risk position update to leg b exposure (``u_risk.e1_upd_r`` to
       ``s2_exposure_b_r``)

On the final RTL (commit d6fc5b0: the tag allocator and its counters,
the early-report and take-back changes in the decision units, and the
status unit) the same two calls gave these figures, and the gate-level runs
below were made again on its high-effort netlist.

.. list-table::
   :header-rows: 1

   * - make call
     - worst setup slack (ps)
     - cells
     - registers
     - macros
     - area (um2)
     - latest path
   * - ``make synth SYNTH_EFFORT=medium``
     - 34.9
     - 531,774
     - 115,246
     - 320
     - 159,309.2
     - decision log record builder, timestamp to stage delta
       (``u_audit.u_build.ts_r`` to ``delta_r``)
   * - ``make synth``
     - 10.0
     - 522,811
     - 116,539
     - 320
     - 159,429.9
     - a standby buffer's head to the arbiter's age compare
       (``hd_good_at_r`` to ``o_head_age``)

The eight macros more than before are the 512-deep log of reservations in
risk's take-back.

With the halo in the tile choice (see RAM macros) the same RTL gave these
figures:

.. list-table::
   :header-rows: 1

   * - make call
     - worst setup slack (ps)
     - cells
     - registers
     - macros
     - area (um2)
     - latest path
   * - ``make synth SYNTH_EFFORT=medium``
     - 22.0
     - 531,827
     - 115,248
     - 243
     - 164,657.8
     - the same log builder path as above
   * - ``make synth``
     - 1.2
     - 522,525
     - 116,546
     - 243
     - 164,927.3
     - the same standby buffer path as above

At high effort the area grew by 5,497 um2, nearly all of it the macros'
outline (5,430 um2), because the synthesis area counts the outline and not
the halo. Neither latest path has a RAM in it, and their 8.8 ps and 12.9 ps
less slack are within the spread between runs of a changed netlist
described below. Both netlists have the same macros.

At medium effort the new choice saves 12,452 cells and 12,123 um2 (7%).
The cells were not traced. The likely source is the row selects, which
shrink from up to 64 rows to at most 16. The tiles' RTL holds 37 fewer
row-number bits for them, against 25 registers fewer in the netlist. None of
the three latest paths passes through a RAM, and every macro of the
platform has the same clock-to-output delay in its Liberty view (218 ps).
The log builder's path has the same RTL in both medium runs and came out
at 93.2 ps before and 40.3 ps after, which shows how far the estimate moves
between runs of a changed netlist.

On commit 04ec113 ``make synth`` failed. The block's estimate missed the
clock by 77 ps, on risk's engine slot register into leg a's reserved
record (``u_risk.u_engine.e1_slot_r`` to ``u_risk.s2_new_a_r``). With
risk's fix in Timing fixes below (commit c99d237) it passes:

.. list-table::
   :header-rows: 1

   * - make call
     - worst setup slack (ps)
     - cells
     - registers
     - macros
     - area (um2)
     - latest path
   * - ``make synth``
     - 0.3
     - 545,074
     - 121,367
     - 251
     - 170,597.7
     - the same standby buffer path as above

The block's own estimate meets the clock with 11 ps to spare there, on the
log builder's path (``u_audit.u_build.ts_r`` to ``delta_r``), and no path
of risk is among its four latest.

The final RTL (commit 1f3a13a, whose later changes to the builder and its
package leave the netlist as it was) gave the same high-effort figures, and
at medium effort:

.. list-table::
   :header-rows: 1

   * - make call
     - worst setup slack (ps)
     - cells
     - registers
     - macros
     - area (um2)
     - latest path
   * - ``make synth SYNTH_EFFORT=medium``
     - 4.9
     - 564,541
     - 121,367
     - 251
     - 171,093.1
     - the same standby buffer path as above; the block's own estimate
       meets the clock with 43 ps to spare on the log builder's path
   * - ``make synth``
     - 0.3
     - 545,074
     - 121,367
     - 251
     - 170,597.7
     - as above

``make gl-main`` and ``make gl-reset`` passed on the high-effort netlist
of 1f3a13a: ``main_path`` with no error and first-group latencies of 15 to
17 cycles, and every control output known in the 6,000 cycles after reset.

At commit 9bc53ff, before the last timing fixes, the block gave 40.3 ps, 529,191 cells, 111,155 registers and 167,775.9 um2
at medium effort, and 25.5 ps, 516,979 cells and 167,464.7 um2 at high
effort, with 774 macros. The monitor and the log doubled the block, from
about 275,000 cells to over 500,000. High effort can come out behind
medium in slack, although it also builds at medium and keeps the better
result. It judges by period and area together, so a small loss of slack
for less area is expected.

The gate-level runs took the high-effort netlist of the area choice, again
the high-effort netlist of the final RTL, and the high-effort netlist with
the halo in the tile choice, each time with the same results:

.. list-table::
   :header-rows: 1

   * - make call
     - result
   * - ``make gl-reset``
     - passed, every control output known in the 6,000 cycles after reset
   * - ``make gl-main``
     - passed with no error, first-group latencies 15 to 17 cycles and
       later groups 18 to 20, the same as the RTL's ``main_path`` run

Three-leg baskets
~~~~~~~~~~~~~~~~~

With baskets the block grew by about 32,000 cells and 42 macros, mostly
the estimator's second hedge multiplier and wider pair state, the FSM's
three-leg records, risk's third position copy and the configuration unit's
third limit copy. The first ``make synth`` on the basket RTL missed the
clock by 14 ps in the block's own estimate, on leg c's hedge product
(``u_est.u_beta_c``, a 16 x 33 product in one cycle). The estimator then
formed both hedge products as radix-4 rows in its idle mid stage
(``ut_booth_mult``), and the miss moved to the new mean (7 ps, from the
decay shift ``k`` to ``mu_r``). With the shift decoded and the mean's base
chosen a stage earlier the block met the clock at high effort, by 0.5 ps
on the multiplier's row sum, and missed by 3.4 ps on the same row sum at
medium effort (the multiplier module's own estimate, from a sign bit
``neg_r`` to ``prod_r``).

The hedge multiplier now forms radix-8 rows instead (*Estimator pipeline*,
Pipeline): six rows of precomputed multiples with no negation ones, in place
of eight rows and eight sign bits. Both efforts then meet the clock, and
neither estimate lists the multiplier any more. Synthesis no longer keeps
``ut_booth_mult`` as a module of its own, and its paths lie within the
block's estimate, whose four latest paths were the log builder's.
From two runs on the estimator's change alone, side by side with two
threads each, ``make synth`` met the clock by 2.7 ps and ``make synth
SYNTH_EFFORT=medium`` by 15.4 ps, both on the arbiter's standby buffer
(``ut_standby_buffer``, the head's age from ``hd_good_at_r`` to
``o_head_age``), with the block's own estimate at +52.6 and +102.2 ps on the
log builder's timestamp deltas (``ts_r`` to ``delta_r``).

Release 1.1
~~~~~~~~~~~

With the builder, the pair FSM and risk's queue merged beside the
estimator (commit 90021e3), ``make synth SYNTH_EFFORT=medium`` missed by
10.2 ps on the same standby buffer output, and ``make synth`` met the clock
by 2.1 ps on the log builder's deltas. Both paths were fixed in the RTL
(*Feed arbiter* and *Decision log*). The standby buffer keeps the head's
age in a register that steps with the timestamp, so its output comes from a
flop, and the log builder forms each 64-bit difference and its compares in
16-bit parts, so no carry runs further than one part. The two runs of the
final RTL (commit 0f0ffc7), side by side with four threads each
(``SYNTH_THREADS=4`` and a ``SYNTH_DIR`` of each run's own):

.. list-table::
   :header-rows: 1

   * - make call
     - worst setup slack (ps)
     - cells
     - registers
     - macros
     - area (um2)
     - latest path
   * - ``make synth``
     - 0.9
     - 573,677
     - 128,675
     - 293
     - 189,260.1
     - risk's running totals (``s2_dec_r`` to ``u_totals.open_total_r``);
       the block's own estimate meets the clock with 1 ps to spare on the
       same path
   * - ``make synth SYNTH_EFFORT=medium``
     - 9.4
     - 598,062
     - 128,675
     - 293
     - 190,030.7
     - the standby buffer's capture check (``i_hdr`` to ``o_can_capture``)
       in its own estimate; the block's own estimate meets the clock with
       89 ps to spare, on the standby buffer's age register

So ``make synth`` passes at both efforts on the final RTL. As with every
run, synthesis trades the time a path does not need for area, so the worst
figure lies close to zero whichever path it falls on. ``make gl-main`` and
``make gl-reset`` pass on the high-effort netlist. The macros count every
RAM tile of the netlist (``cells.txt``), and ``make macro-table`` was not
run on it.

Depth-weighted mid prices
~~~~~~~~~~~~~~~~~~~~~~~~~

The weighted mid adds the book's weight pipeline, its reciprocal table and
the mid vectors, carries the two 45-bit vectors through the book's queue and
the estimator's skid buffer, and widens the estimator's stored leg a mid
and its hedge multipliers by twelve bits. The block grew by about 11,000
cells and 4 macros (the estimator's wider state record). Before the merge,
``make pnr-synth`` gave the book +5.4 ps at high effort and +2.7 ps at
medium, the estimator +4.7 ps at both and the configuration unit +13.7 and
+146.4 ps, with no input-to-output path in any of them
(*Instrument lookup and book*, *Estimator pipeline*). The two runs of the
merged RTL (commit 89bd86c), one after the other with three threads each:

.. list-table::
   :header-rows: 1

   * - make call
     - worst setup slack (ps)
     - cells
     - registers
     - macros
     - area (um2)
     - latest path
   * - ``make synth``
     - 0.2
     - 584,638
     - 130,010
     - 297
     - 191,833.7
     - risk's position engine (``walk_r`` to ``u_engine.held_next_r``); the
       block's own estimate meets the clock with 0 ps to spare
   * - ``make synth SYNTH_EFFORT=medium``
     - 65.9
     - 600,280
     - 130,010
     - 297
     - 191,997.1
     - the block's own estimate, from the monitor's timestamp to risk's
       bucket gap (``u_mon.now_r`` to ``u_risk.u_buckets.gap_global_r``)

Neither latest path lies in a unit that the weighted mid changed. The
high-effort margin is the thinnest yet, because synthesis again traded the
time it did not need for area up to the clock. ``make gl-main`` and ``make
gl-reset`` pass on the high-effort netlist.

Design repairs
~~~~~~~~~~~~~~

The repairs of risk (exits under every limit, exact checks, early starts),
the instrument table (ways of 2,048 entries), the book's flags and the APB
response added about 7,000 cells and 8 macros, the lookup's second row of
way tiles. Before the merge, ``make pnr-synth`` gave risk +2.4 ps at high
effort, the lookup +179.6 ps and the book +13.1 ps, with no input-to-output
path to another unit in any of them. The two runs of the repaired RTL
(commit 9154f96), each with other jobs on the machine:

.. list-table::
   :header-rows: 1

   * - make call
     - worst setup slack (ps)
     - cells
     - registers
     - macros
     - area (um2)
     - latest path
   * - ``make synth SYNTH_THREADS=4``
     - 18.2
     - 591,389
     - 130,846
     - 305
     - 197,903.6
     - from the monitor's timestamp to risk's bucket gap
       (``u_mon.now_r`` to ``u_risk.u_buckets.gap_global_r``)
   * - ``make synth SYNTH_EFFORT=medium SYNTH_THREADS=3``
     - 88.2
     - 602,058
     - 130,846
     - 305
     - 198,302.7
     - risk's S1 to its result register (``u_risk.s1_dec_r`` to
       ``u_risk.dec_valid_r``)

So ``make synth`` passes at both efforts on the repaired RTL. ``make
gl-main`` and ``make gl-reset`` were run on the high-effort netlist
(*Layout*, Gate level).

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

Early starts beside the update engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Risk's early starts never wait for its update engine. The engine
reads through the third position RAM copy instead, and holds one write
cycle beside a pair's early start. The block kept its registers and macros
and grew by about 2,000 cells. ``make pnr-synth UNIT=ut_risk``, run as part
of ``make pnr UNIT=ut_risk LAYOUT_JOBS=4``, gave risk 67,100 cells and met
the clock with 0.0 ps to spare, from the timestamp to the bucket gap
(``now_r`` to ``u_buckets.gap_global_r``), with no input-to-output path.
The two runs of commit 0729e48, whose risk RTL is that of 41dc228, one
after the other with two threads each and other jobs on the machine:

.. list-table::
   :header-rows: 1

   * - make call
     - worst setup slack (ps)
     - cells
     - registers
     - macros
     - area (um2)
     - latest path
   * - ``make synth SYNTH_THREADS=2``
     - 5.7
     - 593,339
     - 130,846
     - 305
     - 197,906.7
     - risk's S1 checks into the pass flag (``u_risk.s1_dec_r`` to
       ``u_risk.s2_pass_r``)
   * - ``make synth SYNTH_EFFORT=medium SYNTH_THREADS=2``
     - 64.9
     - 603,743
     - 130,846
     - 305
     - 198,304.8
     - the estimator's mean (``u_est.shift_lo_r`` to ``u_est.mu_r``)

So ``make synth`` passes at both efforts. The high-effort run took 12 min
26 s of wall time and the medium one 3 min 43 s. ``make gl-main`` and
``make gl-reset`` pass on the high-effort netlist, with first-group
latencies of 15 to 17 cycles and later groups of 18 to 20 (*Layout*, Gate
level). The layout of risk meets setup at WC with 190.9 ps to spare.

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
   * - risk
     - the engine's slot register, through its slot's take-back flag, its
       pending write and the slot compare of the write port, into leg a's
       and leg b's reserved records in S1
     - the write-port hits of both legs, the engine's next write and both
       legs' take-back flags are formed in the start cycle and registered,
       so S1 only picks among registers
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
* The slack of both efforts is small (5.7 and 64.9 ps), and runs of
  nearly identical text differ by some picoseconds either way, by tens of
  picoseconds on a path far from the change.
* Because unread macros are kept, synthesis no longer shows a RAM whose
  outputs nothing reads. Such a RAM costs its full area in the netlist.
* The figures of 9bc53ff were taken before the port delays moved to the
  virtual clock, with the same delay values on ``core_clk`` itself. The
  runs of 33f1125 and of the area choice use the virtual clock.
* The tile choice counts the LEF outline only. The layout's 2 um halo, the
  pin rows and the power straps of each macro are not counted, so a grid
  of narrow macros can still win by a little. The pair table's software
  copy takes 34 macros of 512 x 8 where 16 of 256 x 34 would take 32 um2
  more. With the halo counted, that copy would take the 16, each lookup way
  4 of 256 x 64, the book 4 of 256 x 256 and the limit table's software
  copy one of 2048 x 39, fewer macros for more outline.
* A grid of one row (the pair table's software copy, the log's queues and
  message-stage tables, and the standby sequence tables) makes synthesis
  warn that the row select can index past the grid. The select register
  only ever holds 0, and until the first read loads it the output comes
  from the hold register.
* Hold is not timed before layout.
* ``make synth`` is not part of the CI targets.
