# Urbana-T2T

A cut-through statistical-arbitrage tick-to-trade path for 10GbE market data,
written in SystemVerilog. It sits between the exchange-facing MAC and the
order session engine, takes two redundant 32-bit feed lines on one 360 MHz
clock, and sends two-leg orders while the frame that triggered them is still
arriving.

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

Features are listed in doc/ with the tests that cover them; the state of each
is in the known-issues table below.

## Running

The test command is

```
make lint elab test
```

`.ci/run` installs what the checks use (scapy from PyPI, make and git from
Debian) and runs that command. `make model` runs the Murphi models of the
arbiter (Debian package rumur) outside CI. The tools behind each step and
their versions are listed in tools/README.rst.

## Layout

| folder | content |
| --- | --- |
| rtl/ | the design, one folder a unit, with `.f` file lists; rtl/ut_t2t.f is the shipped build |
| dv/unit/ | unit testbenches |
| dv/tb/ | the top-level testbench |
| dv/model/ | the transaction-level reference model |
| dv/tests/cases/ | scapy generators for the test captures |
| doc/ | specification and design documents (reStructuredText) |
| sw/ | the C register header |
| model/ | Murphi models of the arbiter |
| scripts/ | the mutant script |
| tools/ | tool bindings |

## Measured results

| figure | target | measured | command |
| --- | --- | --- | --- |
| worst setup slack, slow corner, estimate before layout | 0 ps or more at 2,778 ps | 8.2 ps | `make synth` |
| cells, registers, area after synthesis | none | 272,036, 59,971, 110,809 um2 | `make synth` |

The synthesis document says how these were obtained and what is left close
to the clock.

## Known issues

Not filled in yet.
