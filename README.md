# Urbana-T2T

A cut-through statistical-arbitrage tick-to-trade path for 10GbE market data,
written in SystemVerilog. It sits between the exchange-facing MAC and the
order session engine, takes two redundant 32-bit feed lines on one 360 MHz
clock, and sends two-leg orders while the frame that triggered them is still
arriving. A frame that turns out bad aborts its orders on the last beat.

```
 feed A -> ut_rx_parser --+                                   +-> ut_inst_lookup
                          +-> ut_feed_arbiter -> messages ----+-> ut_book (quotes, stale, fan-out)
 feed B -> ut_rx_parser --+   (sequence, gaps, standby)                 |
                                                                 ut_spread_est + ut_hyst_cmp
                                                                        |
                                    session reports ----------> ut_pair_fsm
                                                                        |
                                                                 ut_risk (kill switch)
                                                                        |
                                                                 ut_order_builder -> order port (512 bit)
 APB -> ut_cfg (registers, banked tables, epoch commits, commands, counters) -> every unit
```

## Features

- Ethernet, one 802.1Q tag, IPv4 with options and UDP parsed at 32 bits a
  cycle, with a multicast group filter, CRC-32 and per-reason drop counters.
  Every message field leaves one cycle after its last byte.
- A/B arbitration by packet sequence: first copy wins, ties go to line A,
  per-line standby rings replay a withdrawn packet or forward a captured
  successor, a configurable gap window, and resynchronisation after loss.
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
  buckets, kill switch) and a 512-bit order port with per-frame bursts.
- Epoch-tagged configuration: banked tables that flip as a commit token
  passes the stage that reads them, drain and refused structural commits.

The specification is in doc/: interface.rst (ports, order record, reports,
reset), feed_protocol.rst, registers.rst, estimator.rst, design.rst and the
unit documents in doc/design/. The design review and its coverage are in
doc/design_review.rst, the test plan in doc/testplan.rst.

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
| `mutants` | 30 planted one-line faults, each applied to a copy and run against its unit test |
| `formal` | SymbiYosys proofs of the arbiter's ordering and dedup at small sizes and of the pair tables' epoch flips |
| `cov-top` | line and branch coverage of the top-level suite under Verilator, against a 90% target |
| `synth` | full-size synthesis at the slow corner (outside CI) |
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
| syn/ | timing constraints |
| formal/ | proofs and equivalence checks of surviving faults |
| model/ | Murphi models of the arbiter |
| scripts/ | the mutant script |
| tools/ | tool bindings |

## Measured results

| figure | target | measured | command |
| --- | --- | --- | --- |
| decisive byte to first order beat, first group of a message | at most 20 cycles | max 20, median 17 (2,993 samples) | `make test-top` |
| later groups of the same message (reported separately) | none | max 23, median 19 | `make test-top` |
| BBO every 8 cycles, every instrument in four pairs | no drop | no drop, no estimator stall | `make test-top` (line_rate), `make unit-est` |
| mean error against float64 after warm-up, k = 2 to 16 | 2^-8 tick | worst 1.85e-3 half tick (k = 16) | `make unit-est` |
| variance error against float64 after warm-up, k = 2 to 16 | 1% | worst 8.4e-6 relative | `make unit-est` |
| decisions from mixed epochs, 10,000 random commits at line rate | zero | zero epoch errors, every burst agrees with the model | `make test-top` (commit_random) |
| RTL line and branch coverage, top-level suite | 90% | lines 93.1%, branches 91.4% | `make cov-top` |
| planted faults | 30, at most two waived | 27 killed, 3 proved equivalent, none waived | `make mutants` |
| worst setup slack, slow corner, before layout | 0 ps or more at 2,778 ps | +5.9 ps (last run; +8.2 ps on the run in doc/synthesis.rst) | `make synth` |
| cells, registers, area after synthesis | none | 271,886, 59,971, 110,791 um2 (last run) | `make synth` |

## Known issues

1. The integrity monitor and the decision log (audit ring and counters of
   monitor trips) are not built. `o_log_tvalid` stays low, and design review
   finding 9 has no design yet.
2. Place and route, equivalence of routed netlists, hold timing and
   gate-level simulation have not been run (`make pnr` is not written).
3. The first-group latency reaches the 20-cycle target exactly: the commit
   skid in the arbiter uses the last spare cycle.
4. The positive synthesis slack (+5.9 to +8.2 ps between runs) holds only at the synthesis tool's high
   effort; at its default effort the FSM report pipe's hedge difference
   misses by 15 to 32 ps (doc/synthesis.rst).
5. Each line's standby ring holds 16 packets, so a gap window longer than
   about 380 cycles with minimum-size frames can refuse packets that were
   delivered good. The first packet after reset or a resynchronisation is
   forwarded only after its frame ends.
6. When line A's copy of a triggering packet fails FCS early in the frame,
   the decision from line B's replayed copy is lost while the pair is still
   releasing its aborted entry.
7. The arbiter is proved at small sizes only; the production-size proof did
   not close (doc/formal.rst).
8. The parser does not refuse frames longer than the Ethernet maximum.
9. Cooldowns and pending timeouts end within a scan window of up to about
    516 cycles rather than at an exact cycle.
