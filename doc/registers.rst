Registers
=========

Software reaches the block through one APB4 slave with 32-bit data and a
20-bit byte address. Every register is one aligned 32-bit word. Reserved bits
read as zero and are ignored on write. Addresses below are byte offsets from
the block's base.

The address space holds the global registers, the line configuration, the
drain vectors, the integrity monitor and decision log registers, the
counters, and six windows onto the banked tables: pair parameters, the
third leg of baskets and per-instrument position limits, each with a shadow
and an active window.

APB behaviour
-------------

The slave takes a transfer in its setup phase and completes it with
``pready`` in a later access cycle, so every transfer has at least one wait
state. ``prdata`` and ``pslverr`` are valid only in the cycle that ``pready``
is high. ``pprot`` is ignored. ``pstrb`` is ignored on reads.

.. list-table:: Wait states when nothing holds the transfer
   :header-rows: 1

   * - access
     - wait states
   * - global, line, drain and command registers
     - 1
   * - monitor and decision log registers
     - 1
   * - counters
     - 2
   * - pair or basket window read
     - 5
   * - pair or basket window write
     - 8
   * - limit window read or write
     - 3
   * - global risk registers
     - 1

A write takes effect in the cycle in which its transfer completes
(``pready`` high): from that cycle the new value drives the block's outputs,
and strobes (``KILL``, ``STAT_CLEAR``, the ``IRQ_STATUS`` clear,
``MON_CTRL.CAUSE_CLR``, command starts and the commit request) act in that
cycle. A register read returns
the state of the first access cycle (counters are described below). For
example, a write to ``GAP_WINDOW`` that completes
in cycle 10 drives ``o_gap_window`` from cycle 10 on, and a write of 1 to
``STAT_CLEAR`` that completes in cycle 10 zeroes every counter at the end of
cycle 10.

A transfer is held with ``pready`` low in these cases:

* an access to the pair windows, the basket windows, the limit windows, the
  global risk registers or a write to ``COMMIT`` or to a command register (``LK_CMD``, ``FO_CMD``,
  ``BK_CMD``, ``POS_CMD``) waits until every unit has finished its
  initialisation walk (``STATUS.INIT_DONE``);
* an access to the pair windows, the basket windows, the limit windows or the
  global risk registers, and a write to ``COMMIT``, waits while a commit is in flight
  (``COMMIT_STATUS.BUSY``), that is from the accepted ``COMMIT`` write until
  the commit has passed the risk stage.

All other registers answer from the first cycle after reset, before the
initialisation walk ends. No transfer completes while ``i_rst_n`` is low.
A transfer that the master holds through a reset, with ``psel`` and
``penable`` high, is taken again in the first cycle after reset as though its
setup phase fell in that cycle. It then waits and completes as above, and a
write takes effect when it completes. For example, a write to ``GAP_WINDOW``
held through a reset whose first cycle after reset is cycle 20 completes in
cycle 22, and ``GAP_WINDOW`` keeps its reset value until then.

A transfer completes with ``pslverr`` high and has no effect in these cases.
The read data of such a transfer is zero. A command start checks busy after
its wait for the initialisation walk, and every other error is decided
before any wait.

* The address is not listed in this document, or is not word aligned.
* A write to a read-only register or to an active window.
* A write whose ``pstrb`` is not ``4'b1111``.
* A write of an illegal field value: a pair's ``K`` outside 2 to 16, a
  line's ``VLAN_MODE`` of 3, or an ``LK_CMD`` operation other than 0 or 1.
* A write to a command register while that command is busy. Busy is
  sampled in the first access cycle, so a start in the cycle in which the
  previous command reports done is refused.

Access types in the tables: RW read and write, RO read only, W1C write one to
clear, WS write-only strobes (they read as zero unless stated).

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields and side effects
   * - 0x000
     - ``ID``
     - RO
     - 0x55543254
     - block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - see fields
     - [0] ``INIT_DONE``, every unit has finished its walk; [1]
       ``COMMIT_BUSY``, same as ``COMMIT_STATUS.BUSY``; [2] ``KILL``, the
       kill switch state
   * - 0x010
     - ``GAP_WINDOW``
     - RW
     - 1024
     - [23:0] gap window of the feed arbiter, in cycles
   * - 0x014
     - ``PEND_TIMEOUT``
     - RW
     - 0xFFFFFF
     - [23:0] pending-fill timeout of the pair FSM, in cycles
   * - 0x018
     - ``FSM_CTRL``
     - RW
     - 1
     - [0] ``KILL_ON_LEGGED``, a legged pair trips the kill switch
   * - 0x020
     - ``KILL``
     - WS, RO
     - see fields
     - write: [0] ``SET`` sends a one-cycle set to the kill switch, [1]
       ``CLR`` sends a one-cycle clear; with both bits set only the set is
       sent. Read: [0] the kill switch state, which is 1 after reset.
   * - 0x024
     - ``GROSS``
     - RO
     - 0
     - [31:0] gross position held by the risk unit, 0xFFFF_FFFF when it
       is 2^32 - 1 or more
   * - 0x030
     - ``COMMIT``
     - RW
     - 0
     - [15:0] ``EPOCH``. A write requests a commit with this epoch number
       (see Commits). Reads return the epoch of the last ``COMMIT`` write.
   * - 0x034
     - ``COMMIT_STATUS``
     - RO
     - 0
     - [0] ``BUSY``, a commit is in flight; [1] ``REFUSED``, the last
       ``COMMIT`` write was refused
   * - 0x038
     - ``EPOCH``
     - RO
     - 0
     - [15:0] epoch in force, the epoch of the last commit that passed the
       risk stage
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 0
     - one bit per interrupt source (below); an event sets its bit, a write
       of one clears it, and an event in the same cycle as the clear wins
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same layout; ``o_irq`` is high while any bit is set in both
   * - 0x048
     - ``STAT_CLEAR``
     - WS
     - 0
     - [0] zeroes every counter; reads as zero

.. list-table:: Interrupt sources
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - ``KILL``
     - the kill switch rises (the kill set by reset raises nothing)
   * - 1
     - ``GAP_LOSS``
     - the arbiter declares a gap lost
   * - 2
     - ``LEGGED``
     - a pair ends legged
   * - 3
     - ``PEND_TIMEOUT``
     - a pending pair timed out
   * - 4
     - ``COMMIT_DONE``
     - a commit has passed the risk stage
   * - 5
     - ``COMMIT_REFUSED``
     - a ``COMMIT`` write was refused
   * - 6
     - ``DRAINED``
     - some pair has both its drain request and its drained status set,
       where it did not in the previous cycle
   * - 7
     - ``LOOKUP_DONE``
     - an instrument-table command finished
   * - 8
     - ``FANOUT_DONE``
     - a fan-out write finished
   * - 9
     - ``MONITOR``
     - the integrity monitor found at least one new violation in a cycle
   * - 10
     - ``LOG_LEVEL``
     - the decision log's fill reached ``LOG_LEVEL``, or ``LOG_LEVEL`` was
       lowered to the fill or under it (Decision log, Ring, fill and
       overflow)

Global risk values
------------------

These four registers are banked like a table entry (see Banked tables). The
shadow copy is at 0x060 and the active copy, read only, at 0x070. Reset
clears both banks.

.. list-table::
   :header-rows: 1

   * - offset (shadow, active)
     - name
     - fields
   * - 0x060, 0x070
     - ``RISK_BAND``
     - [31:0] price band around the mid, in ticks
   * - 0x064, 0x074
     - ``RISK_MAX_QTY``
     - [23:0] maximum order size
   * - 0x068, 0x078
     - ``RISK_GROSS_LIMIT``
     - [31:0] gross position limit
   * - 0x06C, 0x07C
     - ``RISK_BUCKET``
     - [15:0] ``RATE``, [31:16] ``BURST`` of the global order-rate bucket

Commands
--------

Each command has a register that starts it and a busy bit. A start while the
command is busy gets ``pslverr``. Results are latched when the command ends
and hold until the next one ends. Reset clears every command register,
busy bit and result.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - offset
     - name
     - access
     - fields and side effects
   * - 0x080
     - ``LK_KEY``
     - RW
     - [31:0] instrument ID for the next instrument-table command
   * - 0x084
     - ``LK_CMD``
     - RW
     - [1:0] ``OP`` (0 insert, 1 delete), [25:16] ``SLOT``. A write starts
       the command with ``LK_KEY``.
   * - 0x088
     - ``LK_STATUS``
     - RO
     - [0] ``BUSY``; [6:4] ``RESULT`` of the last command (0 ok, 1 full,
       2 duplicate, 3 absent, 4 slot out of range)
   * - 0x090
     - ``FO_CMD``
     - RW
     - [9:0] ``SLOT``, [13:12] ``LANE``, [23:16] ``PAIR``, [31] ``ENABLE``.
       A write starts a fan-out entry write.
   * - 0x094
     - ``FO_STATUS``
     - RO
     - [0] ``BUSY``
   * - 0x0A0
     - ``BK_CMD``
     - RW
     - [9:0] ``SLOT``. A write starts a book entry read.
   * - 0x0A4
     - ``BK_STATUS``
     - RO
     - [0] ``BUSY``
   * - 0x0A8 to 0x0C4
     - ``BK_INST_ID``, ``BK_BID``, ``BK_ASK``, ``BK_BID_QTY``,
       ``BK_ASK_QTY``, ``BK_STATE``, ``BK_SEQ_LO``, ``BK_SEQ_HI``
     - RO
     - the last book entry read; ``BK_STATE`` holds the trading state in
       [1:0] and the stale flag in [2]
   * - 0x0D0
     - ``POS_CMD``
     - RW
     - [9:0] ``SLOT``, [31] ``WRITE``. A write starts a position read, or
       with ``WRITE`` set a position reload with ``POS_WDATA``.
   * - 0x0D4
     - ``POS_WDATA``
     - RW
     - [31:0] signed position for a reload
   * - 0x0D8
     - ``POS_STATUS``
     - RO
     - [0] ``BUSY``
   * - 0x0DC, 0x0E0, 0x0E4
     - ``POS_POSITION``, ``POS_OPEN_BUY``, ``POS_OPEN_SELL``
     - RO
     - the last position read; the open quantities are in [23:0]

Line configuration
------------------

Line A's block starts at 0x100 and line B's at 0x140. The values are not
banked. A parser takes its line's values at each frame start, so a change
made over several writes can be seen half applied by one frame. Disable the
line first when that matters. Reset clears every field, which disables both
lines.

.. list-table::
   :header-rows: 1

   * - offset in block
     - name
     - access
     - fields
   * - 0x00
     - ``LINE_CTRL``
     - RW
     - [0] ``ENABLE``; [2:1] ``VLAN_MODE`` (0 none, 1 required, 2
       optional); [27:16] ``VLAN_ID``
   * - 0x04
     - ``LINE_UDP_PORT``
     - RW
     - [15:0] UDP destination port
   * - 0x08
     - ``LINE_GROUP_VALID``
     - RW
     - [7:0] one valid bit per multicast group
   * - 0x20 to 0x3C
     - ``LINE_GROUP0`` to ``LINE_GROUP7``
     - RW
     - [31:0] IPv4 multicast group address

Drain
-----

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x200 to 0x21C
     - ``DRAIN_REQ0`` to ``DRAIN_REQ7``
     - RW
     - word n bit b requests a drain of pair 32n + b; reset 0
   * - 0x220 to 0x23C
     - ``DRAINED0`` to ``DRAINED7``
     - RO
     - word n bit b is the drained status of pair 32n + b

Integrity monitor registers
---------------------------

These registers program the integrity monitor and show the first violation
it has found. What the monitor checks is given in *Integrity monitor*,
Checks and Deadline, and the reset values of the map rows and windows in its
Reset values. The map and windows are not banked, and a write drives the
monitor from the cycle in which the transfer completes.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 10 52

   * - offset
     - name
     - access
     - reset
     - fields and side effects
   * - 0x300
     - ``MON_CTRL``
     - RW, WS
     - 1
     - [0] ``ENABLE``, the monitor raises violations. Write: [1]
       ``CAUSE_CLR`` sends a one-cycle clear of the latched cause, and
       reads as zero.
   * - 0x304
     - ``MON_CAUSE``
     - RO
     - 0
     - [0] ``VALID``; [3:1] ``KIND``; [7:4] ``STAGE``; [14:8] ``TAG``,
       the message tag; [17:16] ``LANE``
   * - 0x308, 0x30C
     - ``MON_TS_PREV_LO``, ``MON_TS_PREV_HI``
     - RO
     - 0
     - timestamp of the trigger's previous stage in the latched cause
   * - 0x310, 0x314
     - ``MON_TS_EVENT_LO``, ``MON_TS_EVENT_HI``
     - RO
     - 0
     - timestamp of the event in the latched cause
   * - 0x318, 0x31C
     - ``MON_NOW_LO``, ``MON_NOW_HI``
     - RO
     - 0
     - the monitor's free-running timestamp
   * - 0x340 + 4s, s from 0 to 11
     - ``MON_MAP0`` to ``MON_MAP11``
     - RW
     - *Integrity monitor*, Reset values
     - transition map row of stage s: [11:0] ``PREV_OK``, bit r set when
       stage r may come just before stage s; [16] ``END_OK``, a path may
       end with stage s
   * - 0x380 + 4s, s from 0 to 11
     - ``MON_WIN0`` to ``MON_WIN11``
     - RW
     - *Integrity monitor*, Reset values
     - latency window of stage s in cycles: [15:0] ``MIN``, [31:16]
       ``MAX``

.. list-table:: Stage numbers and violation kinds
   :header-rows: 1

   * - ``STAGE``
     - stage
     - ``STAGE``
     - stage
     - ``KIND``
     - violation
   * - 0
     - ingress
     - 6
     - compare
     - 1
     - transition not in the map
   * - 1
     - lookup
     - 7
     - decide
     - 2
     - early, below the stage's ``MIN``
   * - 2
     - decisive field
     - 8
     - risk
     - 3
     - late, above the stage's ``MAX``
   * - 3
     - book
     - 9
     - order
     - 4
     - deadline expired
   * - 4
     - fan-out
     - 10
     - first beat
     - 5
     - monitor FIFO full
   * - 5
     - estimate
     - 11
     - verdict
     - 6
     - tag reused while live

``MON_CAUSE`` and the two cause timestamps show the cause that the monitor
holds in the transfer's first access cycle. The monitor latches the first
violation after reset or after a clear, and later violations leave it
unchanged. After reset and after a clear every field reads zero. A
``CAUSE_CLR`` write that completes in the same cycle as a new violation
leaves that violation latched, because the clear applies to the cause held
before that cycle.

The three timestamps are 64 bits wide and follow the counters' read rule
(see Counters): a read of ``MON_TS_PREV_LO``, ``MON_TS_EVENT_LO`` or
``MON_NOW_LO`` copies the high word of the same value into the holding
register that the counters use, and a read of any of their high words
returns that register. ``MON_NOW_LO`` returns the timestamp of the first
access cycle. The timestamp is zero in the first cycle after reset and
counts every cycle, so a ``MON_NOW_LO`` read whose first access cycle is the
100th cycle after reset returns 99 and leaves 0 in the holding register.

A write to ``ENABLE``, a map row or a window that completes in cycle t is
seen by the monitor from cycle t on. Which events it applies to follows
from the cycle in which the monitor checks an event (*Integrity monitor*,
Enable and configuration), and the latch and clear rules are in its
Violations, cause and kill. Every cycle in which the monitor reports new
violations sets ``IRQ_STATUS.MONITOR`` and counts once in event 38, however
many violations it reports in that cycle.

Decision log registers
----------------------

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 10 52

   * - offset
     - name
     - access
     - reset
     - fields and side effects
   * - 0x3C0
     - ``LOG_CTRL``
     - RW
     - 1
     - [0] ``ENABLE``, the log writes a record for every decision outcome
   * - 0x3C4
     - ``LOG_LEVEL``
     - RW
     - 128
     - [8:0] fill level at which ``IRQ_LOG_LEVEL`` is raised
   * - 0x3C8
     - ``LOG_FILL``
     - RO
     - 0
     - [8:0] records in the ring that have not started on the log port,
       0 to 256, as in the transfer's first access cycle

A write to ``LOG_CTRL`` or ``LOG_LEVEL`` that completes in cycle t is seen
by the log from cycle t on, so an outcome in cycle t already uses the new
``ENABLE``. What a record holds, when one is written and how the ring
overflows are given in Decision log. Events 41 and 42 count the records
written and the records lost to overflow, as that section defines them.

Counters
--------

Every counter is 64 bits wide, counts up and wraps. The low word is at the
counter's address and the high word at the address plus 4. A read of any
low word also copies that counter's high word into a holding register, and a
read of any high word returns the holding register, so a low read followed by
a high read gives one consistent 64-bit value. The monitor's timestamps share
this holding register. It is zero after reset. A low-word read returns the
count of events up to and including the cycle before the transfer's setup
cycle. Counters are read only. A write of one to ``STAT_CLEAR`` zeroes every
counter in the cycle that completes the transfer, and events in that cycle
are not counted. Reset zeroes every counter. The lost-packet counter lags
by one more cycle: a read includes the losses up to two cycles before its
setup cycle. The commit counters (events 36 and 37) count this unit's own
commits as well as any event that the top level feeds to them.

.. list-table::
   :header-rows: 1

   * - address
     - counter
   * - 0x1000 + 8n, n from 0 to 43
     - event n of the statistics list below
   * - 0x1200
     - lost packets: the arbiter's lost count is added at each loss
   * - 0x1400 + 0x80 l + 8r
     - header drops of line l (0 is A) with drop reason r, r from 0 to 15

.. list-table:: Statistics events
   :header-rows: 1

   * - n
     - event
     - n
     - event
   * - 0
     - line A frames
     - 22
     - pending timeouts
   * - 1
     - line A bad frames
     - 23
     - risk rejects: kill
   * - 2
     - line A frames dropped by a header check other than ``DROP_INIT``
     - 24
     - risk rejects: band
   * - 3
     - line A frames dropped in init
     - 25
     - risk rejects: size
   * - 4
     - line B frames
     - 26
     - risk rejects: position
   * - 5
     - line B bad frames
     - 27
     - risk rejects: gross
   * - 6
     - line B frames dropped by a header check other than ``DROP_INIT``
     - 28
     - risk rejects: global rate
   * - 7
     - line B frames dropped in init
     - 29
     - risk rejects: pair rate
   * - 8
     - packets forwarded
     - 30
     - risk rejects: risk queue full
   * - 9
     - duplicate packets
     - 31
     - builder rejects: queue full
   * - 10
     - packets dropped while busy
     - 32
     - orders sent
   * - 11
     - packets withdrawn
     - 33
     - bursts (the reset flush beat is not counted)
   * - 12
     - packets replayed
     - 34
     - bursts aborted by a frame
   * - 13
     - gaps opened
     - 35
     - bursts aborted by kill
   * - 14
     - gaps filled
     - 36
     - commits done
   * - 15
     - gaps expired
     - 37
     - commits refused
   * - 16
     - lookup misses
     - 38
     - integrity monitor trips (cycles with a new violation)
   * - 17
     - invalid book updates
     - 39
     - line A frames longer than the Ethernet maximum
   * - 18
     - fan-out drops
     - 40
     - line B frames longer than the Ethernet maximum
   * - 19
     - estimator stalls
     - 41
     - decision log records written
   * - 20
     - decisions
     - 42
     - decision log records lost to overflow
   * - 21
     - pairs legged
     - 43
     - session reports for an order ID that is not outstanding

Banked tables
-------------

The pair parameters, the per-instrument position limits and the global risk
values each have an active bank, which the decision path reads, and a shadow
bank, which software writes. Software reads either. A read of the shadow
returns the value the entry will take at the next commit: the shadow bank if
the entry has been written since the last commit, the active bank otherwise.
The first write to an entry after a commit copies the whole active entry
into the shadow before the written field is changed, so a partial change
never brings back an older value. An entry written since the last commit is
pending, and the next accepted commit makes its shadow active.

Pair window
~~~~~~~~~~~

Pair p's shadow block is at 0x10000 + 0x40 p and its active block at
0x14000 + 0x40 p. Active blocks are read only. Offsets 0x3C of both are
unmapped. Reset clears every field of both banks, so every pair is disabled.

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 70

   * - offset
     - name
     - access
     - fields
   * - 0x00
     - ``CTRL``
     - RW
     - [0] ``ENABLE``; [1] ``WEIGHTED``, every leg of the entry uses the
       size-weighted mid of its instrument's BBO (*Spread estimator
       arithmetic*, Weighted mid); a change of ``WEIGHTED`` is structural
   * - 0x04
     - ``LEGS``
     - RW
     - [9:0] ``SLOT_A``, [25:16] ``SLOT_B``; a change is structural
   * - 0x08
     - ``BETA``
     - RW
     - [15:0] hedge ratio, signed Q4.12; a change is structural
   * - 0x0C
     - ``K``
     - RW
     - [4:0] decay shift, 2 to 16; any other value gets ``pslverr``
   * - 0x10
     - ``THETA``
     - RW
     - [7:0] ``THETA_IN``, [15:8] ``THETA_OUT``, unsigned Q4.4
   * - 0x14
     - ``SIZE``
     - RW
     - [23:0] leg a order quantity
   * - 0x18
     - ``HEDGE_TOL``
     - RW
     - [23:0] fill tolerance against the hedge ratio
   * - 0x1C
     - ``WARM``
     - RW
     - [15:0] warm-up length in samples
   * - 0x20
     - ``COOLDOWN``
     - RW
     - [15:0] cooldown in cycles
   * - 0x24
     - ``SEED_VAR``
     - RW
     - [31:0] seed variance, units of 2^-8 half tick squared
   * - 0x28
     - ``BUCKET``
     - RW
     - [15:0] ``RATE``, [31:16] ``BURST`` of the pair's order-rate bucket
   * - 0x2C
     - ``GEN``
     - RO
     - [7:0] configuration generation
   * - 0x30
     - ``THETA2``
     - RO
     - [15:0] ``THETA_IN2``, [31:16] ``THETA_OUT2``, unsigned Q8.8
   * - 0x34
     - ``QTY_B``
     - RO
     - [23:0] leg b order quantity; [31] ``BETA_NEG``
   * - 0x38
     - ``STATE``
     - RO
     - [0] ``PENDING``, [1] ``STRUCT``; the same in both windows

The read-only words are derived when a shadow field is written, from the
entry as it stands after the write:

* ``THETA_IN2 = THETA_IN * THETA_IN`` and ``THETA_OUT2 = THETA_OUT *
  THETA_OUT``;
* ``QTY_B = (SIZE * |BETA| + 2048) >> 12``, saturated to 0xFFFFFF;
* ``BETA_NEG`` is the sign bit of ``BETA``;
* ``GEN`` is the active entry's ``GEN`` plus one (modulo 256) when the
  shadow's ``ENABLE``, ``WEIGHTED``, ``SLOT_A``, ``SLOT_B`` or ``BETA``
  differs from the active entry's, and the active entry's ``GEN`` otherwise;
* ``STRUCT`` is set when the shadow's ``WEIGHTED``, ``SLOT_A``, ``SLOT_B``
  or ``BETA`` differs from the active entry's.

``PENDING`` is set by any shadow write to the pair and cleared by the next
accepted commit, as is ``STRUCT``.

A change of ``GEN`` makes the estimator reseed the entry (*Spread estimator
arithmetic*, Seeding and validity), so the mean and variance of an entry
never mix plain and weighted mids. ``ENABLE`` counts in ``GEN`` but not in
``STRUCT``, so a pair can be switched on or off without a drain.

For example, pair 5 is enabled on slots 3 and 4 with ``BETA`` = 0x1000
(1.0), and its active ``GEN`` reads 0x12. To switch it to weighted mids,
software drains the pair, writes ``CTRL`` = 0x3 (``ENABLE`` and
``WEIGHTED``) to 0x10140, and then commits. Until the commit the shadow
``CTRL`` reads 0x3, the active ``CTRL`` at 0x14140 reads 0x1, ``GEN`` at
0x1016C reads 0x13 and ``STATE`` reads 3. A commit written while the pair is
not drained is refused and changes nothing. Once the commit has passed the
risk stage, the active ``CTRL`` reads 0x3, the active ``GEN`` reads 0x13 and
``STATE`` reads 0. Going back to plain mids with ``CTRL`` = 0x1 is again a
structural change, which needs the pair drained and makes ``GEN`` 0x14.

Basket window
~~~~~~~~~~~~~

A pair-table entry becomes a basket when its third leg is switched on. The
third leg's fields sit in a window of their own, four words an entry, and
belong to the same entry as its pair window: they share its banks, its
``PENDING`` and ``STRUCT`` flags, its first-write copy and its commit. Entry
p's shadow block is at 0x1A000 + 0x10 p and its active block, read only, at
0x1B000 + 0x10 p. Offsets 0xC of both are unmapped. Reset clears every field
of both banks, so every entry starts as a pair.

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 70

   * - offset
     - name
     - access
     - fields
   * - 0x0
     - ``LEG_C``
     - RW
     - [9:0] ``SLOT_C``, [16] ``BASKET`` (the entry has a leg c); a change
       is structural
   * - 0x4
     - ``BETA_C``
     - RW
     - [15:0] leg c's hedge ratio, signed Q4.12; a change is structural
   * - 0x8
     - ``QTY_C``
     - RO
     - [23:0] leg c order quantity; [31] ``BETA_C_NEG``

``QTY_C`` and ``BETA_C_NEG`` are derived from ``SIZE`` and ``BETA_C`` as
``QTY_B`` and ``BETA_NEG`` are from ``SIZE`` and ``BETA``. The derived
``GEN`` and ``STRUCT`` of the pair window also count a difference in
``SLOT_C``, ``BASKET`` or ``BETA_C`` between the shadow and the active
entry. While ``BASKET`` is clear the decision path ignores ``SLOT_C`` and
``BETA_C``, and the entry behaves exactly as a pair. A change to ``SLOT_C``
or ``BETA_C`` still counts while ``BASKET`` stays clear, so it needs a
drained pair and makes the pair reseed.

For example, to turn a drained pair into a butterfly on slots 3, 4 and 5,
software writes ``LEGS`` = 0x0004_0003, ``BETA`` = 0x2000 (2.0),
``LEG_C`` = 0x0001_0005 and ``BETA_C`` = 0xF000 (-1.0) and then commits.
With ``SIZE`` = 100 the shadow reads ``QTY_B`` = 200 and ``QTY_C`` =
0x8000_0064 (100 with ``BETA_C_NEG`` set), and ``STATE`` reads 3 until the
commit.

Limit window
~~~~~~~~~~~~

Instrument slot s has its shadow position limit at 0x18000 + 4s and its
active limit, read only, at 0x19000 + 4s. A write replaces the whole entry.
Reset sets both banks to zero. A limit is unsigned and reads back as
written. Risk takes a limit above 2^31 - 1 (0x7FFF_FFFF) as 2^31 - 1, so no
trade takes a position past the signed 32-bit range of ``POS_WDATA`` and
``POS_POSITION``. ``RISK_GROSS_LIMIT`` is unsigned over its 32 bits.

Commits
-------

A write to ``COMMIT`` asks for the pending shadows to become active under the
epoch number written. If any pair is pending with ``STRUCT`` set and is not
drained, the commit is refused: ``COMMIT_STATUS.REFUSED`` and the
``COMMIT_REFUSED`` interrupt are set, the refused-commit counter counts,
and nothing changes, so the shadows and their pending bits stay as written.
Otherwise the commit is accepted: ``COMMIT_STATUS.BUSY`` is set,
``REFUSED`` is cleared, and a commit token enters the message stream at the
next message boundary. Each table switches as the token passes the stage
that reads it. When the token has passed the risk stage, ``BUSY`` clears,
``EPOCH`` takes the new epoch, the ``COMMIT_DONE`` interrupt is set and
the commits-done counter counts. A commit with nothing pending is accepted
and only changes the epoch.

Reset
-----

Reset sets every register to the value in its table, clears both banks of
every pair, limit and global risk entry (so every pair is disabled), clears
every pending and structural flag, sets ``EPOCH`` and ``COMMIT`` to 0,
clears the interrupt status and enable, every command, busy bit and result,
the drain requests and every counter. It enables the integrity monitor and
the decision log, and sets the map rows and windows to the values in
*Integrity monitor* and ``LOG_LEVEL`` to 128. The kill switch is held by the
risk unit, which sets it at reset, so ``KILL`` reads 1 afterwards without
raising the ``KILL`` interrupt. After reset the unit walks its table RAMs to
write the cleared banks, which takes about 2,048 cycles, and
``STATUS.INIT_DONE`` rises once every unit has finished its walk.
