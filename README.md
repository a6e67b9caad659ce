# Urbana-T2T

Release 1.0.

A cut-through statistical-arbitrage tick-to-trade path for 10GbE market data,
written in SystemVerilog. It sits between the exchange-facing MAC and the
order session engine, takes two redundant 32-bit feed lines on one 360 MHz
clock, and sends two-leg orders while the frame that triggered them is still
arriving. A frame that turns out bad aborts its orders on the last beat. An
integrity monitor watches every stage of the path and trips the kill switch
when a trigger takes a path or a time it should not, and a decision log
streams one record per decision with the timestamps of its stages.

```
 feed A -> ut_rx_parser --+                                   +-> ut_inst_lookup
                          +-> ut_feed_arbiter -> messages ----+-> ut_book (quotes, stale, fan-out)
 feed B -> ut_rx_parser --+   (sequence, gaps, standby)                 |
                                                                 ut_spread_est + ut_hyst_cmp
                                                                        |
                                    session reports ----------> ut_pair_fsm
                                                                        |
                                                                 ut_risk (kill switch) <-- kill request --+
                                                                        |                                 |
                                                                 ut_order_builder -> order port (512 bit) |
                                                                                                          |
 stage events of every unit above --------------------------------> ut_integrity_mon --------------------+
                                                                        | checked events, timestamps
 risk rejects, builder outcomes ----------------------------------> ut_audit (log ring) -> AXI4-Stream log
 APB -> ut_cfg (registers, banked tables, epoch commits, commands, counters) -> every unit
```

## Features

- Ethernet, one 802.1Q tag, IPv4 with options and UDP parsed at 32 bits a
  cycle, with a multicast group filter, CRC-32 and per-reason drop counters.
  Every message field leaves one cycle after its last byte. Frames longer
  than the Ethernet maximum (1,518 bytes, 1,522 tagged) end with their own
  verdict and counter, and their orders are aborted.
- A/B arbitration by packet sequence: first copy wins, ties go to line A,
  per-line standby rings of 1,024 words and 128 packets replay a withdrawn
  packet or forward a captured successor, a configurable gap window, and
  resynchronisation after loss.
- Two-way hashed instrument table with an 8-entry stash, updated by APB
  commands without disturbing lookups.
- Book of 1,024 instruments with stale flags, speculative quotes and trading
  status that a bad frame undoes, and fan-out to four pairs.
- EWMA mean and variance of the spread for 256 pairs, bit-exact to the
  specified fixed-point formats, with same-pair forwarding at one update a
  cycle and speculative state per frame.
- Hysteresis entry and exit without square root or divide, a per-pair FSM
  that waits for both legs' final reports, risk checks on both legs (band,
  size, per-instrument and gross limits with open quantity, two token
  buckets, kill switch) and a 512-bit order port with per-frame bursts. A
  decision from a standby copy replayed after a bad first copy is taken as
  the first good copy's would have been.
- Epoch-tagged configuration: banked tables that flip as a commit token
  passes the stage that reads them, drain and refused structural commits.
- Stage-integrity monitor: a free-running 64-bit timestamp, per-stage
  timestamping FIFOs, a programmable transition map and min/max window per
  stage, a bounded deadline scan, tag-reuse and queue-full checks, a latched
  first cause and a kill request within 10 cycles of the violating event.
- Decision log: one 8-beat record per decision (sent, aborted by frame or
  kill, rejected by risk or the builder) with its message, pair, epoch,
  action, outcome and the timestamps of its stages, in a 256-record ring
  streamed on AXI4-Stream, with overflow counting and a fill interrupt.
- 64-bit counters for frames, drops, bad and long frames per line, gaps,
  lost packets, duplicates, aborts and rejects by reason, orders, commits,
  monitor violations, log records and log overflow.

The specification is in doc/: interface.rst (ports, order record, reports,
decision log, reset), feed_protocol.rst, registers.rst, estimator.rst,
design.rst and the unit documents in doc/design/ (among them monitor.rst and
audit.rst). The design review and its coverage are in doc/design_review.rst,
the test plan in doc/testplan.rst, synthesis and layout in
doc/synthesis.rst and doc/layout.rst.

## Running

The test command, which `.ci/run` calls after installing what it uses
(make and git from Debian, scapy and NumPy from PyPI), is

```
make lint elab test mutants formal cov-top
```

| target | what it does |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the shipped build (rtl/ut_t2t.f), and a Verible format check; waivers with reasons in rtl/lint/verilator.vlt |
| `elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `test` | every unit testbench (`make unit-NAME`) and the top-level suite (`make test-top`) |
| `mutants` | the planted one-line faults, each applied to a copy and run against its test |
| `formal` | SymbiYosys proofs of the arbiter's ordering and dedup at small sizes and of the pair tables' epoch flips |
| `cov-top` | line and branch coverage of the top-level suite under Verilator, against a 90% target |
| `synth` | full-size synthesis at the slow corner (outside CI), `SYNTH_EFFORT=medium` for the tool's default effort |
| `macro-table` | the RAM macros of the synthesized netlist by wrapper instance, with their outline area from the platform's LEF (outside CI) |
| `pnr` | layout at both corners, routed-netlist equivalence and the report check (outside CI, doc/layout.rst) |
| `gl-main`, `gl-reset` | the synthesized netlist in the simulator: the main top-level test, and every control output known after reset from X (outside CI) |
| `model` | the Murphi models of the arbiter (Debian package rumur, outside CI) |

The tools behind each step and their versions are listed in tools/README.rst.

## Layout

| folder | content |
| --- | --- |
| rtl/ | the design, one folder a unit, with `.f` file lists; rtl/ut_t2t.f is the shipped build |
| dv/unit/ | unit testbenches |
| dv/tb/ | the top-level testbench, bus-functional models and invariant checkers |
| dv/model/ | the transaction-level reference model |
| dv/tests/cases/ | scapy generators for the test captures (run at test time) |
| dv/mutants/ | the planted-fault table |
| doc/ | specification and design documents (reStructuredText) |
| sw/ | the C register header |
| syn/ | timing constraints, the layout config and its report script |
| formal/ | proofs and equivalence checks of surviving faults |
| model/ | Murphi models of the arbiter |
| scripts/ | the mutant script |
| tools/ | tool bindings |

## Measured results

| figure | target | measured | command |
| --- | --- | --- | --- |
| decisive byte to first order beat, first group of a message | at most 20 cycles | max 20, median 17 (3,394 samples) | `make test-top` |
| later groups of the same message (reported separately) | none | max 22, median 19 (1,274 samples) | `make test-top` |
| BBO every 8 cycles, every instrument in four pairs | no drop | no drop, no estimator stall | `make test-top` (line_rate), `make unit-est` |
| mean error against float64 after warm-up, k = 2 to 16 | 2^-8 tick | worst 1.86e-3 half tick (k = 16) | `make unit-est` |
| variance error against float64 after warm-up, k = 2 to 16 | 1% | worst 8.3e-6 relative (k = 2) | `make unit-est` |
| decisions from mixed epochs, 10,000 random commits at line rate | zero | zero epoch errors, every burst agrees with the model | `make test-top` (commit_random) |
| decision log records against the model, every top-level test | every record | every record matches field by field, stamps agree with the ports | `make test-top` |
| monitor violations in ordinary traffic, reset configuration | zero | zero in every top-level test | `make test-top` |
| kill request after a monitor violation | a stated number of cycles | 10 cycles after the event's timestamp with its bank idle | `make unit-mon` |
| RTL line and branch coverage, top-level suite | 90% | lines 95.0%, branches 92.0% | `make cov-top` |
| planted faults | every row killed or proved equivalent, at most two waived | 39 rows: 35 killed, 4 proved equivalent, none waived | `make mutants` |
| worst setup slack, slow corner, before layout | 0 ps or more at 2,778 ps | +25.5 ps at high effort, +40.3 ps at medium (the tool's default) | `make synth`, `make synth SYNTH_EFFORT=medium` |
| cells, registers, area after synthesis (high effort) | none | 516,979, 111,155, 167,465 um2 | `make synth` |
| synthesized netlist, main top-level test and reset from X | pass | both pass | `make gl-main`, `make gl-reset` |
| layout at both corners | routed, no DRC violation, no negative slack | not met: see known issue 1 | `make pnr` |

The synthesis, gate-level and layout figures are from the RTL of commit
9bc53ff, before the last timing fixes in the configuration unit, the book
and the decision log (doc/synthesis.rst, doc/layout.rst). Everything else is
from the final RTL.

## Known issues

1. `make pnr` has not passed at any size, after two attempts. The full
   block (over 500,000 cells and 774 macros) was not laid out after the
   monitor and the log came in. The earlier 275,000-cell netlist failed
   global routing at full size, and a build at 64 instruments and 16 pairs
   (488,379 cells, because small arrays become flops) left 8,989 DRC
   violations after detailed routing. Its best timing, after clock tree
   synthesis, was +8.7 ps setup and +13.2 ps hold over both corners. The
   sizes and the reasons are in doc/layout.rst.
2. No routed netlist exists, so routed-netlist equivalence has not run.
   Equivalence of the whole synthesized block gave no answer within 2,400 s,
   which counts as a failure. A unit-by-unit check is not set up.
3. Timing margin: a placement survey of the full block at the default
   effort found 1,779 endpoints with less than a tenth of the period
   (278 ps) at the slow corner, most on the trigger path. Off the trigger
   path the arbiter's lost count and expected-sequence increment keep less
   than that margin. The survey predates the last fixes.
4. A group held at the order port for about 1,024 cycles at line rate keeps
   its message tag live until the tag comes round again, and the monitor
   then reports a tag reuse, which sets the kill switch.
5. The log port carries one 8-beat record every 8 cycles. Four decisions a
   message at line rate fill the 256-record ring after 85 messages; the
   overflow is counted and the serials show the gap.
6. When risk checks the decision of a standby copy replayed after a bad
   first copy, it can still count the aborted group's open quantity, so near
   a position or gross limit the replayed decision can be rejected where a
   first good copy would have passed. It is never passed where the first
   copy would have been rejected.
7. A session report on a group that arrives before the builder has reported
   the group sent is ignored. The interface specification gives the bound
   (Session reports).
8. The integrity monitor is large: about 138,000 cells and 27,900 registers
   alone, a fifth of the block's area, because its per-bank records are flops.
9. The deadline check finds a stuck trigger within a bound (6 to 21 cycles
   after expiry with its bank idle), and cooldowns and pending timeouts end
   within the FSM's scan window, not at an exact cycle.
10. The arbiter is proved at small sizes only, and the Murphi model was not
    run again after the standby queue grew to 128 packets (it models three).
    The first packet after reset or a resynchronisation is forwarded only
    after its frame ends.
11. The reference model does not cover a pair that waits for its previous
    group's release record, and the testbench places builder outcomes in the
    log order from what it saw at the port, accepting a record up to four
    places later (the count is printed and was zero in every run).
