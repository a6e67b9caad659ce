# Urbana-T2T

Release 1.1, with depth-weighted mid prices and seven design repairs added
since: exits held to the position and gross limits, positions exact to the
ends of their range, rejected decisions that no longer delay the next
order, also while fills or software access keep risk's update engine
busy, an instrument table that keeps 1,024 instruments through deletes
and inserts, a bad frame end that waits for the last fan-out check, no APB
completion in reset, and unit constraints that name the block's ports. On
the repaired RTL every unit test, planted fault and proof of CI passes, and
every top-level test and coverage run but `latency_skid_long`, a listed
known issue: a first group right behind a message of more than eight beats
leaves one cycle late when a commit's skid falls ahead of it. `make synth`
meets the clock at both efforts, and every unit whose RTL or constraints
changed passes `make pnr` at both corners. Release 1.2 is not named,
because CI takes more CPU time than the requirements' aim of about 120
minutes on this machine (Measured results, Known issues).

A cut-through statistical-arbitrage tick-to-trade path for 10GbE market data,
written in SystemVerilog. It sits between the exchange-facing MAC and the
order session engine, takes two redundant 32-bit feed lines on one 360 MHz
clock, and sends two- and three-leg orders while the frame that triggered them is still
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
- Two-way hashed instrument table of 2,048 entries a way with an 8-entry
  stash, updated by APB commands without disturbing lookups, which keeps
  1,024 random instrument IDs through any run of deletes and inserts that
  was tried.
- Book of 1,024 instruments with stale flags, speculative quotes and trading
  status that a bad frame undoes, and fan-out to four pair-table entries.
- Three-leg baskets: any of the 256 pair-table entries can be a basket,
  s = mid_a - beta_b * mid_b - beta_c * mid_c, with leg c's slot, hedge
  ratio and size in the same banked, epoch-tagged entry. One fan-out update
  writes every leg on the instrument, three leg-valid bits keep a new leg
  from being read before its first quote, the estimator still takes one
  update a cycle, and a basket group is three records, sent in leg order.
  A two-leg entry behaves as before.
- Depth-weighted mid prices: a banked `WEIGHTED` bit per pair-table entry
  makes every leg of the entry use its last BBO's size-weighted mid
  (bid + ask) + (ask - bid) * (bq - aq) / (bq + aq), with the weight formed
  in the book from a generated reciprocal table in the two cycles before
  the ask price, within 2^-9 of the exact ratio, and carried to the
  estimator as two carry-save vectors. The change adds no cycle, a plain
  entry is bit-exact to release 1.1, and risk's band and the order prices
  stay on the quotes.
- EWMA mean and variance of the spread for 256 pairs, bit-exact to the
  specified fixed-point formats, with same-pair forwarding at one update a
  cycle and speculative state per frame.
- Hysteresis entry and exit without square root or divide, a per-entry FSM
  that waits for every leg's final report, risk checks on every leg of
  entries and exits (band, size, per-instrument and gross limits with open
  quantity, exact to the ends of the signed 32-bit range, two token buckets
  for entries, kill switch) and a 512-bit order port with per-frame bursts.
  A rejected decision lets the next one start a cycle after it. A decision
  from a standby copy replayed after a bad first copy is taken as the first
  good copy's would have been.
- Epoch-tagged configuration: banked tables that flip as a commit token
  passes the stage that reads them, drain and refused structural commits.
- Registered unit boundaries: no output of a unit that goes to another unit
  depends on an input of that unit in the same cycle. Tables are read from
  the unit that already holds the key, a cycle ahead of the stage that uses
  them, and the pair-update stream runs on credits, so the latency stays as
  it was. `make pnr-synth` checks every unit for such paths.
- A bad frame's reservations are taken back in risk in one step at its
  frame end, so a decision right behind it starts at once.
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

The test command is

```
make lint elab test mutants formal cov-top
```

and `.ci/run` gives the same targets to one `make -k -j` call (see Run time
below) after installing what it uses (make and git from Debian, scapy and
NumPy from PyPI).

| target | what it does |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the shipped build (rtl/ut_t2t.f), and a Verible format check; waivers with reasons in rtl/lint/verilator.vlt |
| `elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `test` | every unit testbench (`make unit-NAME`) and the top-level suite (`make test-top`) |
| `mutants` | the planted one-line faults, each applied to a copy and run against its test |
| `test-top-NAME` | the top-level suite cut to the one test NAME, with the suite's verdict rule (the planted faults of the log and the status unit use it) |
| `formal` | SymbiYosys proofs of the arbiter's ordering and dedup, the pair tables' epoch flips, the log ring, the builder's bursts and sent pairs, the held message tags and the tag allocator, with cover and planted-bug runs |
| `cov-top` | line and branch coverage of the top-level suite under Verilator, against a 90% target |
| `synth` | full-size synthesis at the slow corner (outside CI), `SYNTH_EFFORT=medium` for the tool's default effort |
| `macro-table` | the RAM macros of the synthesized netlist by wrapper instance, with their outline area from the platform's LEF and that area with the layout's halo (outside CI) |
| `pnr` | layout unit by unit at both corners, equivalence of each routed unit and the report check (outside CI, doc/layout.rst); `pnr UNIT=name` runs one unit |
| `gl-main`, `gl-reset` | the synthesized netlist in the simulator: the main top-level test, and every control output known after reset from X (outside CI) |
| `model` | the Murphi models of the arbiter (Debian package rumur, outside CI) |
| `props-planted` | the property testbenches against planted faults, each applied to a copy (outside CI) |

The tools behind each step and their versions are listed in tools/README.rst.

### Run time

`.ci/run` gives the six targets to one `make -k -j$(nproc) -Otarget` call,
with `cov-top` named first. Unit testbenches, top-level tests, coverage
compiles and runs, and planted faults are all jobs of that one make pool, so
a machine with two cores runs two at a time and one with eight runs eight.
Each list starts with its longest tests (`TB_LONG` in dv/tb/top.mk,
`LONG_UNITS` in scripts/mutants.py). The proofs run one at a time on the one
job that make gives them (`FORMAL_JOBS`), because each has a time limit in
wall time. The coverage target builds the testbench eight times, each build
with a group of seven to eleven tests (`TB_COV_TESTS_A` to `_H`), because the
C++ compiler's time and memory for the coroutine that holds the tests grow
faster than its size. The eight coroutine files compile at -O0 in two
chains of four (`TB_COV_CHAINS`), so at most two at once, while the RTL and
testbench classes of every build compile at -O1 beside them in the pool,
which halves the random tests' coverage runs. Only the RTL carries coverage
counters (dv/tb/cov.vlt).
Every coverage run gets the same verdict as a top-level test: it fails
unless it passes or is a listed known issue that ran to its end. The
captures of the top-level tests are made once a build folder and read by
the tests, the coverage runs and the planted faults. The planted faults of
the log and the status unit each run the one top-level test that kills them
(`test-top-NAME`). With `-k` a failing target does not stop the others, and
the run ends with each runner's counts and their sum, and with the number
of runs of listed failing tests, which count neither as passed nor as
failed. Any target still runs alone, with `JOBS` (every core by default)
jobs of its own.

A clean clone of commit 7c9225f (the final RTL; after it only the risk
unit bench's shared tasks, the captures' shared set-up of two tests and
this README changed) passed `.ci/run` with `CI=true` and an empty HOME
in 28 min 35 s of wall time and 191 minutes of CPU time (10,913 s user and
550 s system) on this 8-core machine, with a two-job run of risk's planted
faults beside it for a few minutes: 19 unit testbenches, 88 top-level
tests, 88 coverage runs, 91 planted faults killed (13 more rows proved
equivalent and one waived) and 51 formal runs, 337 passed and 0 failed in
all, and the two runs of the listed known issue `latency_skid_long`
failing as listed. The largest process took 5.9 GB. The memory in use on
the machine was not sampled in this run. After the later changes, `make
unit-risk` passed with the same 179,191 checks, risk's 18 planted faults
were all killed again, and the two tests' captures were compared packet
for packet with those of 7c9225f and found equal. The run before, on
commit 3e2c84d, took 23 min 46 s and 164 minutes of CPU time with nothing
else running, and the weighted mid's final runs took 166 to 199 minutes,
so the two new top-level tests and their coverage runs (about 1.5 CPU
minutes) are small against the spread between runs on this machine.

This machine appears slower than the one that measured release 1.1 (98
minutes of CPU time, 23 min 35 s on 8 cores, and 90 minutes of CPU time in
48 min 28 s on two cores). A two-core run was not made here. At 191
minutes of CPU time it would take over an hour and a half on two such
cores.

Each step measured alone for release 1.1, on the earlier machine under
other load (so CPU time is the figure to compare):

| step | CPU time | memory |
| --- | --- | --- |
| `make lint` | 9.0 s | 0.1 GB |
| `make elab` | 1.1 s | 0.06 GB |
| every unit testbench (`make units`) | 2.5 min | |
| the top-level suite (`make test-top`) | 10.8 min | 0.52 to 0.74 GB a test |
| `make mutants` | 5.7 min | |
| `make formal` | 7 min 31 s | 0.3 GB |
| `make cov-top` | 67 min | 5.1 GB, a coroutine compile |
| `make cov-top`, verilating one group | 17 s | 0.4 GB |
| `make cov-top`, compiling one group's coroutine file | 1.8 to 3.2 min | up to 5.1 GB |
| `make cov-top`, coverage run of `commit_random_baskets` | 4.6 to 5.2 min | 0.13 GB |
| captures (`make tb-cases`) | 31 s | |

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

The figures come from the final RTL. The test, coverage, fault, proof and
latency figures are those of the CI run under Run time,
the synthesis, gate-level and layout figures are in doc/synthesis.rst and
doc/layout.rst, and the accuracy figures are those of the unit testbenches'
own runs on the same RTL. The latency rows take the first group of each
message that reaches the port, so a message whose first decisions risk
rejects counts from the first group it sends, and split them by the logs'
tags. The backlog tests are `basket_backlog`,
`risk_queue_tokens` and `report_burst`, whose messages of eight basket
groups build a backlog on purpose.

| figure | target | measured | command |
| --- | --- | --- | --- |
| decisive byte to first order beat, first group of a message, plain pairs, messages that fit eight beats | at most 20 cycles | max 20, median 17 (8,401 samples) | `make test-top` |
| the same, plain baskets | at most 20 cycles | max 19, median 16 (2,426 samples) | `make test-top` |
| the same, weighted pairs | at most 20 cycles | max 20, median 18 (635 samples) | `make test-top` |
| the same, weighted baskets | at most 20 cycles | max 19, median 16 (1,025 samples) | `make test-top` |
| the same, behind three decisions that risk rejects for size or a bucket, pairs and baskets | at most 20 cycles | max 18, median 18 (6 samples) | `make test-top` (reject_early_start) |
| the same, with fills keeping risk's update engine busy through every chain of three rejects | at most 20 cycles | max 18, median 18 (86 samples, 40 of them behind a chain) | `make test-top` (reject_engine_busy) |
| the same, with software position reads and reloads at the engine through every chain | at most 20 cycles | max 18, median 18 behind the 72 chains; max 19, median 18 over all 144 first groups of the test | `make test-top` (reject_engine_apb) |
| the same, first groups that the commit skid held (every kind) | at most 20 cycles | max 20, median 18 (158 samples; `latency_weighted` requires the skid to hold its timed first groups) | `make test-top` |
| first group right behind a message of more than eight beats | at most 20 cycles | max 20, median 20 (21 samples) without a commit skid; with the skid ahead, max 21 (9 samples, plain and weighted pairs, `latency_skid_long`): missed by one cycle, a listed known issue | `make test-top` |
| the same, the backlog tests | at most 20 cycles | max 32, median 24 (154 samples): missed, outside the mixes that fit a message's eight cycles (Known issues) | `make test-top` |
| later groups of the same message (reported separately) | none | pairs max 25, median 19 (3,886 samples); baskets max 26, median 19 (684), outside the backlog tests | `make test-top` |
| first group right behind a bad frame, minimum gap, 1, 8 and 180 passed groups | at most 20 cycles, no `REJ_RISK_QUEUE` | within 20 in every round, no queue reject | `make test-top` (behind_bad_1, _8, _max) |
| BBO every 8 cycles, every instrument in four pairs | no drop | no drop, no estimator stall | `make test-top` (line_rate), `make unit-est` |
| BBO every 8 cycles, every instrument a leg of four baskets | no drop | no drop: every drop, stall and queue counter zero | `make test-top` (basket_line_rate) |
| BBO every 8 cycles, every instrument a leg of four weighted entries | no drop | no drop: every drop, stall and queue counter zero | `make test-top` (weighted_line_rate) |
| instrument table at 1,024 random IDs, deletes and inserts one at a time | every insert with fewer than 1,024 keys succeeds | no `LKR_FULL` in 100 key sets of 100,000 replacements (the table's Python model, run by hand), in 12 key sets of 6,000 (`make unit-lookup`) and in 1,500 with lookups in flight (`make test-top`, lookup_churn) | `make unit-lookup`, `make test-top` |
| positions and gross position against their limits, entries and exits, every top-level test | never past a limit | never past, `exit_limits` and `wide_limits` included | `make test-top` |
| mean error against float64 after warm-up, k = 2 to 16 | 2^-8 tick | pairs worst 1.855e-3 half tick, baskets 1.857e-3, weighted pairs 1.855e-3, weighted baskets 1.865e-3 (all k = 16) | `make unit-est` |
| variance error against float64 after warm-up, k = 2 to 16 | 1% | pairs worst 8.3e-6 relative, baskets 1.6e-5, weighted pairs 1.7e-5, weighted baskets 1.3e-5 (all k = 2) | `make unit-est` |
| weight against the exact ratio (bq - aq) / (bq + aq) | 2^-9 | worst 5.499 units of 2^-12 (50,946 weights, every leading-one position, sums at powers of two, lopsided and random books) | `make unit-weight` |
| weighted mid against the exact float64 size-weighted mid | 2^-8 tick up to four-tick spreads, (ask - bid) * 2^-10 tick beyond | every mid of the weight testbench and of every weighted top-level test within (ask - bid) * 2^-10 tick; weight testbench worst 0.00244 tick up to four ticks, 0.675 of the bound beyond; the estimator testbench's 814,981 mids worst 0.00249 tick up to four ticks | `make unit-weight`, `make test-top` (wmid check of each weighted test), `make unit-est` |
| decisions from mixed epochs, 10,000 random commits at line rate | zero | zero epoch errors, every burst agrees with the model: pairs alone, with baskets mixed in, and with weighted entries mixed in | `make test-top` (commit_random, commit_random_baskets, commit_random_weighted) |
| decision log records against the model, every top-level test | every record, in order | every record matches field by field and in the model's exact order, in all 89 tests | `make test-top` |
| monitor violations in ordinary traffic, reset configuration | zero | zero in every top-level test, `hold_long`'s long port holds included | `make test-top` |
| kill request after a monitor violation | a stated number of cycles | 10 cycles after the event's timestamp with its bank idle | `make unit-mon` |
| held message tags | fewer than 127 | at most 53 by the stated bound, 52 reached | `make unit-tags_props` |
| RTL line and branch coverage, top-level suite, every coverage run passing | 90% | lines 96.3% (4,435 of 4,605), branches 93.8% (2,219 of 2,366); 88 runs pass and the listed known issue fails as listed | `make cov-top` |
| planted faults | every row killed or proved equivalent, at most two waived | 105 rows: 91 killed, 13 proved equivalent (proofs run by hand with `formal/mutants/prove.py`, each record current), row 105 waived with its reason (doc/mutants.rst) | `make mutants` |
| proofs, covers and planted bugs of the formal target | every run passes | 51 runs pass: proofs (k-induction, unbounded), covers and planted bugs | `make formal` |
| worst setup slack, slow corner, before layout | 0 ps or more at 2,778 ps | +5.7 ps at high effort, +64.9 ps at medium, the tool's default | `make synth`, `make synth SYNTH_EFFORT=medium` |
| cells, registers, RAM macros, area after synthesis (high effort) | none | 593,339, 130,846, 305, 197,907 um2 | `make synth` |
| synthesized netlist, main top-level test and reset from X | pass | both pass on the high-effort netlist, and `make gl-reset` also checks that the six control outputs driven by flops are unknown before the first edge | `make gl-main`, `make gl-reset` |
| layout at both corners, every changed unit | routed, no DRC violation, no negative slack, routed netlist equivalent, registered boundary | risk, the lookup, the book, the configuration unit, the pair FSM and the parser pass on the final RTL and constraints (risk at WC +190.9 ps setup, +43.5 ps hold, at BC +586.1 ps setup, +17.6 ps hold); tightest of these: +10.4 ps hold at BC (pair FSM), +44.5 ps setup at WC (configuration unit) | `make pnr`, doc/layout.rst |
| CI run on 8 cores | about 30 minutes, about 120 CPU-minutes, under 16 GB | 28 min 35 s of wall time; 191 min of CPU time: missed; largest process 5.9 GB (the memory in use on the machine was not sampled in this run) | `.ci/run` |
| CI run on 2 cores | within two hours | not run on this machine (Known issues) | `taskset -c 0,1 .ci/run` |

The six units whose RTL or constraints the repairs changed (risk, the
lookup, the book, the configuration unit, the pair FSM and the parser)
were laid out again on the final RTL, each ending with a `PASS` verdict
line, risk last on commit 0729e48, whose risk RTL is the final one. The
other six units' files and budgets did not change, and their
rows are those of the weighted mid and of release 1.1 (doc/layout.rst).

The block is laid out unit by unit because it synthesizes to over 580,000
cells and 305 macros, far past the 40,000 cells beyond which the
requirements allow it. Each module that the top level instantiates is laid
out from one config and one SDC, whose port delays come from a stated
budget of the path between two units.

## Known issues

1. The units were never put back together. Each is timed against its
   budget only, so nothing has timed the assembled block after layout, and
   the whole synthesized block's equivalence gave no answer within 2,400 s
   in an earlier attempt (each routed unit is proved on its own).
2. The layout's margins are thin in places: the decision log meets hold at
   BC by 6.3 ps, the estimator by 6.9 ps, the pair FSM by 10.4 ps and the
   parser by 10.9 ps at WC, with a hold repair margin of 10 ps (25 ps for
   the configuration unit), and the configuration unit and the pair FSM
   meet setup at WC by 44.5 and 44.7 ps. The
   virtual clock of the port delays takes one latency for both corners,
   which pads input paths with hold buffers and makes outputs from RAM
   tiles tight; a latency per corner was not tried (doc/layout.rst).
3. The log port carries one 8-beat record every 8 cycles. Four decisions a
   message at line rate fill the 256-record ring after 85 messages; the
   overflow is counted and the serials show the gap.
4. A message whose groups take more than eight beats of the port (three or
   four baskets, or two baskets and a pair) delays the next message's first
   group. One such message delays it to cycle 20 at most, unless a commit's
   token goes in ahead of it: the arbiter's skid then adds its cycle, and
   the next first group leaves in cycle 21, one past the target. The failing
   test `latency_skid_long` measures 21 in all eight of its rounds, plain
   and weighted pairs alike, and is a listed known issue. Back-to-back
   messages of four baskets build a backlog: in `basket_backlog`,
   `risk_queue_tokens`, which sends the same traffic, and the busy frames of
   `report_burst`, first groups leave up to 32 cycles after their decisive
   byte. The architecture holds the
   20-cycle target only while a message's groups fit its eight cycles. The
   suite-wide first-group figure of `make test-top` includes those samples.
5. The tag bound is argued, not proved: at most 53 message tags can be
   held at once (45 of one frame's burst, 6 in the builder's queue, 2 in
   the log's queues) against 127 for exhaustion, and `make
   unit-tags_props` reaches 52 on the specification's traffic (monitor
   document, Message tags). If every tag but the current one were held,
   the book would still hand out the next tag and only an assertion would
   report it.
6. The integrity monitor is large: 157,479 cells in its own layout, because
   its per-bank records are flops.
7. The deadline check finds a stuck trigger within a bound (6 to 21 cycles
   after expiry with its bank idle), and cooldowns and pending timeouts end
   within the FSM's scan window, not at an exact cycle. Both bounds are
   stated (a cooldown of L cycles ends L + 1 to L + 2 * NUM_PAIRS - 1
   cycles after it starts, a pending timeout `pend_timeout + 3` to
   `pend_timeout + 2 * NUM_PAIRS + 1` cycles after the take), and `make
   unit-fsm` reaches both ends of each.
8. Proofs are at small sizes. The builder is proved at a queue of four and
   four pairs, with its properties reading a group's leg count from the
   order ID (the builder itself takes the leg count and the pair from the
   decision), the log's held tags at queues of four, and the ring alone.
   The configuration proof runs on stand-ins of the RAM wrappers that keep
   the watched entry, with the derived sizes' products left free, and does
   not compare the derived sizes. The held tags are tied to the units'
   queues, not to the times the specification gives. The Murphi model's
   128-descriptor queues never fill, so it says nothing of a full queue.
   The first packet after reset or a resynchronisation is forwarded only
   after its frame ends.
9. Several sentences of the specification were written from the design's
   behaviour, because the specification was silent: the order of a pair's
   two waiting releases (record 0 first), the cycle in which a session
   report reaches the pair (s + 9), the cycle from which a pair held behind
   a release takes signals again, the cycles in which a legged pair, a
   pending timeout and risk's accounting check set the kill switch, a
   commit token's arrival at risk, the position engine's write cycle and
   the take-back of a bad frame's reservations, and the cycle in which a
   session report's position update enters the queue to risk (three cycles
   after the report, with the reports of those cycles counted against the
   queue's room; the reference model had it one cycle after the report and
   disagreed with the design under one random stream, which
   `commit_random_seed21` now keeps). The design's cycles were
   judged sensible and kept, and unit checks now hold each one to its
   sentence (*Decision, risk and order builder*).
10. Risk's accounting check sets the kill switch two cycles after the
    engine's write (`w + 2`), so a decision checked in `w + 1` can still
    pass after the shortfall. A release of a bad frame's own group written
    in exactly the cycle in which that frame's end leaves risk passes the
    accounting check, and the slot's open quantity then wraps below zero
    when the take-back subtracts the frame's quantity. The pair FSM never
    sends such a release, and a unit test shows the case.
11. The reference model's position engine leaves out software reads and
    reloads, which the specification lets go ahead of a queued update. Its
    4-entry `i_pos` queue frees an entry when the engine starts, a cycle
    that the specification does not state. Models that free it a cycle
    later or at the engine's write both fail `report_burst`, so the design
    frees it as the model does. No top-level test reaches the engine's
    write cycle, the take-back's cycle or the legged kill's `s + 8` setting
    with a kill at stake; those are checked in the model's self-test and the
    unit benches only. Frame-end tokens cannot reach risk's queue limit with
    a decision behind them, so `risk_queue_tokens` tests commit tokens only.
12. The RAM tiles are chosen by the macros' outline with the layout's rows'
    halo around each one, but without the pin rows and straps, and two
    macros that abut each count their whole halo. The halo is held twice,
    in the layout config and in the tile package, and only
    `make macro-table` compares the two.
13. Risk's check stage has fault rows 60 to 67, its basket occupancy one
    (78) and its input queue's register storage two (92, 93), but the
    start-cycle compares, the engine's next write, the registered take-back
    flags and the order of the reservation writes have none.
14. Baskets keep pairs as they were at the ports, with three differences
    inside: risk writes a slot that both legs of a pair name once, where it
    wrote it twice, so only the position engine's timing moves; a pair on
    one slot updates leg a alone while a basket updates every matching leg;
    and a change of `SLOT_C` or `BETA_C` is structural even while `BASKET`
    is clear, so it needs a drained entry and restarts its warm-up.
15. A basket's three final reports that arrive back to back are processed
    nine cycles apart, so the basket takes signals again 27 cycles after
    the first, where a pair takes 18.
16. `reports_early` draws the session model's early-mode report outcomes
    from the simulator's random stream, so its coverage run under
    Verilator picks other outcomes than `make test-top` does.
    `basket_reports_early` draws them from a seeded generator of the
    testbench and picks the same outcomes under both.
17. The equivalence proofs of planted faults are run by hand, outside CI
    (row 75 alone takes 32 minutes on two or three jobs). `make mutants`
    only checks that each proof row's record matches the files as they
    stand, so a change to any file that a proof reads, the shared package
    included, fails that row until its proof is run again (Planted faults,
    Proofs of today's RTL). With a RAM left as a memory in the harness, a
    control fault of row 93's file that never writes one entry passed, so
    row 93 is proved with its storage mapped to registers. The other rows'
    harnesses keep their RAMs as memories, and failing controls were run
    for rows 12, 13, 24 and 101 only.
18. `make synth` meets the clock by 5.7 ps at high effort and 64.9 ps at
    medium on the repaired RTL, the high-effort path inside risk
    (`s1_dec_r` to `s2_pass_r`). Synthesis trades the time that a path does
    not need for area, so its worst figure lies near zero on whichever path
    it falls, and a small RTL change can move a path across it, as the
    standby buffer's head age and the log builder's deltas did during
    release 1.1 (doc/synthesis.rst). Risk's own `make pnr-synth` estimate
    meets the clock with 0.0 ps to spare, though its layout meets setup at
    WC by 190.9 ps.
19. CI misses its CPU time: 191 minutes on the final commit (164 on the
    one before, 166 to 199 for the weighted mid's) on this machine against
    about 120 (`.ci/run`,
    Run time), after two attempts (two chains of
    coroutine compiles, which brought the wall time from 44 minutes to 23
    to 28.5, and no coverage counters in the testbench, a few per cent of
    CPU time). A two-core machine of this speed would need about an hour
    and a half or more, near the two-hour limit, and no two-core run was
    made.
    Most of the CPU time is the eight coverage builds, which compile the
    whole RTL once each, and the coverage runs of the four 10,000-commit
    random tests. Verilator could not keep the tests as separate functions
    in one build, because they use the testbench's module variables. So
    release 1.2 is not named.
20. Weighted mids: the weight's bound of 2^-9 is checked over every book
    with both quantities below 2^13 (`make lint`, the table's generator)
    and on sampled books above that (every leading-one position, sums at
    and below each power of two, lopsided books), not over all 2^64 books;
    the worst error seen is 5.5 units of 2^-12. The weight bench never drives
    a book with exactly one quantity zero, which issues no update. Only the
    book's random test with weighted entries does.
    `weighted_bad_frame` cannot show a bad copy's mids being kept, because
    the good copy carries the same BBOs, so it sees a restore error only
    through later decisions. The estimator's stored 45-bit leg a mid is
    checked through the mean, variance and decisions, not read directly.
21. `report_burst` reaches the report-pipe case of item 9 on purpose: 26
    session reports in a row while busy basket decisions hold risk's write
    port, so that reports wait for room in the queue to risk, with counts of
    those waits that must be above zero. Copies of the model with the old
    rule, or with the update entering one cycle after its report, failed
    it. `commit_random_seed21` stays, as another random stream that reached
    the case first.
22. The reference model's unit bench (`make unit-refmodel`) takes about
    3.3 minutes of CPU time and 0.63 GB of memory, most of it the bit-exact
    Python replay of the model's 6.4 million estimator updates and the
    generation of its samples.
23. `weighted_extremes` drives prices, quantities, hedge ratios and k to
    the ends of their ranges, but the top level shows the spread only
    through decisions, so its cover points of `s`, `e` and the threshold
    products come from the reference model's replay of the same updates. A
    model with its threshold products cut to 61 bits changed no decision
    there, so that width is not shown by any top-level test. No bad frame
    is sent at the extremes.
24. Risk's update engine gives way to a basket's early start, so a run of
    rejected baskets that start one a cycle keeps fills, releases and
    software access waiting until it ends. `reject_engine_busy` tests an
    engine that always has an update waiting at the chain, so the fill
    pattern's phase changes nothing there and a partly busy engine is not
    tested. In `reject_engine_apb` software can hold the engine for at most
    one early start a chain, which would cost one cycle and leave the
    latency within its target, so only its check that every decision of a
    chain starts in its arrival cycle would show an early start that waits
    for the engine. The engine's held write beside a
    pair's early start is compared between the design and a model cycle by
    cycle only in the risk unit bench and the model's self-test, because
    the top-level scoreboard compares bursts and log records, and in the
    design the masked engine compare of that cycle is caught only by an
    assertion. The specification does not state the order of a software
    read and a reload waiting together, or the cycles of their done
    pulses, and the unit bench assumes both.
25. The instrument table's churn figure holds for random IDs: 100 key sets
    of 100,000 replacements each at 1,024 keys gave no `LKR_FULL` in the
    table's Python model, run by hand, and the stash never held more than
    one key. IDs chosen to share both of their way entries still overflow
    from the eleventh such key. A delete that tries every stashed key again
    can take up to 885 cycles by the document's count, against 464 seen.
26. A frame end and a loss reach the book's stale and status flags three
    cycles after their token, so that the fourth fan-out lane of a message
    cut right after its ask price is checked before them. A software book
    read answered in the second cycle after the token still shows the flags
    as they were. The fixed delay relies on a lookup result arriving at
    least two cycles before the ask price, as the monitor's book window
    does.
27. Risk takes a position limit above 2^31 - 1 as 2^31 - 1 and refuses a
    leg that would carry a slot's open quantity past 2^24 - 1, rather than
    widening the records, and `GROSS` reads at most 2^32 - 1. The
    open-quantity refusal is tested in the risk unit bench and the model's
    self-test, and no top-level test takes a slot's open quantity near
    2^24.
28. The unit constraints list each unit's block ports by hand from the top
    level's wiring, and nothing checks the list against the wiring. A
    missing port stops the router, but synthesis reports it only as a
    warning.
29. `make gl-reset` checks the start from X on the six control outputs that
    come from flops. The other four are gated with `i_rst_n` and are low
    from time zero. `make gl-main` checks the netlist at its ports only, and
    leaves out the testbench's check of the book's pair-update stream.
30. A register write whose completion cycle falls in a reset has already
    acted inside the configuration unit in that cycle. The reset undoes it,
    and the transfer held through the reset completes again after it. This
    was reasoned for every register and tested for `GAP_WINDOW`, `ID` and a
    limit-window write.
31. The arbiter's sentence on a caught-up replay stopped by its bad verdict
    (*Feed arbiter*, Latency) was read from the RTL, not measured by a test.
