Decision log
============

``ut_audit`` turns every decision outcome into one 512-bit record and sends
the records out on the log port. It listens to the integrity monitor's
checked events and keeps, for every tag and lane, the latest timestamp of
each stage. An outcome waits in a queue until the monitor has passed
every event up to the outcome's cycle, then a five-stage pipeline reads the
history, works out the deltas and writes the record into a RAM ring. The
read side copies the oldest record out of the ring into a port register and
sends it as eight beats. The port's behaviour, the record layout and the
overflow rule are specified in the interface specification (*Decision
log*).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - description
   * - ``i_cfg``
     - in
     - ``log_cfg_t``: ``enable`` and ``irq_level``, from ``LOG_CTRL`` and
       ``LOG_LEVEL``
   * - ``i_rej_valid``, ``i_rej``
     - in
     - risk's ``o_rej_valid`` and ``o_rej``, connected straight
   * - ``i_out_valid``, ``i_out``
     - in
     - the builder's ``o_out_valid`` and ``o_out``, connected straight
   * - ``i_chk``
     - in
     - the monitor's checked events, one per stage a cycle, index ``stage_e``
   * - ``i_chk_through``
     - in
     - every event with a timestamp up to this value has been on ``i_chk``
   * - ``i_now``
     - in
     - the monitor's free-running timestamp
   * - ``o_log_tvalid``, ``i_log_tready``, ``o_log_tdata``, ``o_log_tlast``
     - out, in
     - the log port
   * - ``o_fill``
     - out
     - records in the ring not yet started, 0 to 256, to ``LOG_FILL``
   * - ``o_stat_record``, ``o_stat_overflow``
     - out
     - counter pulses for ``ST_LOG_RECORDS`` and ``ST_LOG_OVERFLOW``
   * - ``o_irq_ev``
     - out
     - pulse that sets ``IRQ_LOG_LEVEL``
   * - ``o_tag_held``
     - out
     - ``msg_tag_vec_t``, the tags of outcomes waiting in the queues, to the
       book

The outcome ports must come straight from risk and the builder, with no
register between, because the log takes the outcome's cycle from ``i_now``
in the cycle the outcome is on its port. That value is the verdict stage's
timestamp for a builder outcome, and it orders the records.

Stage history
-------------

Each stage from ingress to first beat has a table of full 64-bit timestamps,
written by every event of that stage on ``i_chk`` (registered once) at the
event's tag, or at ``{tag, lane}`` for the lane stages. The verdict stage
needs no table, because its timestamp is the outcome's cycle.

.. list-table::
   :header-rows: 1

   * - stages
     - tables
     - shape each
     - RAM
   * - ingress, lookup, field, book
     - 4
     - 128 x 64, by tag
     - ``ut_ram_1r1w``, one 128x64 register-file macro
   * - fan-out, estimate, compare, decide, risk, order, first beat
     - 7
     - 512 x 64, by tag and lane
     - ``ut_ram_1r1w``, four 128x64 register-file macros

That is 32 register-file macros and 256 Kbit, and the two outcome queues
below add eight more. We store whole timestamps because the register-file
macro is 64 bits wide, so a narrower entry would not take fewer macros, and
because whole timestamps let the pipeline tell a stage of this decision
from a stale entry. Every event of a stage comes from one unit, so
each table sees at most one write a cycle, and the build pipeline uses the
read port at most once a cycle.

A table entry is never cleared. An entry belongs to the decision being
logged when its timestamp lies from the ingress timestamp to the outcome's
cycle. Entries left by the previous message with the same tag are older
than the new ingress, and entries of a lane that had no decision are never
read. So we need no valid bits and no clearing when a tag comes back. The
one hazard is a tag that comes back before the record has read its entries:
the new message's ingress would overwrite the old one. The queue therefore
reports the tags of its waiting outcomes on ``o_tag_held``, and the book
skips them (see Outcome queues).

After reset the tables hold whatever the RAM held, which could fall inside
a window. For 512 cycles after reset a walk writes all ones into every entry
(the message tables take the first 128 addresses), and a timestamp of all
ones is never inside a window. The walk owns the write ports, so an event in
those cycles would be lost. None can come, because the feeds are dropped
until the initialisation walks end (risk's takes 1,024 cycles), and an
assertion checks it.

Outcome queues
--------------

A risk reject and a builder outcome can arrive in the same cycle, so each
source has its own queue of 128 entries (``ut_audit_fifo``). An entry holds
the outcome, the decision's ``dec_info_t``, the order ID and pair, a risk
flag, and the value of ``i_now`` in the outcome's cycle, 235 bits in all.
Outcomes are queued only when ``i_cfg.enable`` is set in their cycle. The
entry is registered once before its queue, because risk's reject settles
late in its cycle (it comes through a configuration RAM read).

Each queue is a 128 x 235 ``ut_ram_1r1w`` (four 128x64 register-file macros)
behind a head buffer of three entries. A RAM read goes out whenever the
buffer and the read in flight leave room, so the head can leave every cycle
and an entry reaches the head three cycles after its push, four after its
outcome. The RAM counts as
full at 128 entries even when a read leaves in that cycle, so a write never
meets a read of the same address.

One entry leaves a cycle. The queue head with the smaller timestamp goes
first, the risk queue's on a tie, which gives the record order of the
specification. A head may leave in cycle c only when its timestamp is at
most ``i_chk_through`` of cycle c-1 and less than ``i_now`` of cycle c-3.
The first condition means every event up to the outcome's cycle has been
written to the tables. The second means the outcome is at least four cycles
old, so every outcome from its cycle or earlier has reached the head buffer
of its queue, whatever the monitor reports, and comparing the two heads is
enough.
The compares are full 64-bit compares on registered copies of the inputs.

The queue keeps a count per tag of its outcomes (``ut_tag_hold``) and shows
the tags with a count above zero on ``o_tag_held``. A builder outcome counts
from the cycle after its outcome cycle, before the input register, so the
hold follows the builder's own without a gap (the builder clears its bit in
the same cycle). A risk reject counts from the input register, a cycle
later, to keep the late reject off the count's adders, and no other unit
holds its tag before it. An outcome stops counting in the cycle after it
leaves its queue for the build pipeline, which reads the history in the next
cycle, or after it is lost to a full queue. The book judges the holds three
cycles before a header, and the new message's ingress reaches the history
seven cycles after its own timestamp, so the next message with the tag is
written into the history at least seven cycles after the read, and the
record always reads its own message's timestamps. Outcomes in a cycle with
``i_cfg.enable`` clear are not counted, because they write no record.

An outcome that finds its queue's RAM full is lost and counted as an
overflow. A small counter collects ring overflows and
lost outcomes, up to three in a cycle, and ``o_stat_overflow`` pulses once a
cycle while it is not zero.

Build pipeline
--------------

The pipeline never stalls. Cycle c is the cycle in which the entry leaves
its queue.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - work
   * - c
     - select and pop the head, register the entry
   * - c+1
     - read the eleven tables at the entry's tag and ``{tag, lane}``
   * - c+2
     - register the eleven timestamps from the RAM outputs
   * - c+3
     - for each stage, subtract the ingress timestamp and compare with the
       outcome's cycle, in 16-bit parts; register whether the stage was
       reached, whether the difference is 0xFFFE or more, and its low 16 bits
   * - c+4
     - form the deltas, pack ``log_rec_t`` and number it with the serial
   * - c+5
     - write the record into the ring

The verdict delta uses the outcome's cycle in place of a table entry, and is
0xFFFF for a risk reject. The record's ``legs`` is 3 when the decision's
``basket`` flag (in ``dec_info_t``) is set and 2 otherwise, for builder
outcomes and risk rejects alike.

The subtract and compares of c+3 are the longest logic of the unit, so they
have the register of c+2 in front of them and the macro's access time is not
in series with them. A 64-bit subtract with its saturation test took most of
the cycle, so we split every timestamp into four 16-bit parts and no carry
runs further than one part. Each part gives its own 17-bit difference from
the ingress part. The record's delta is the low part's difference. The
stage lies before the ingress when the highest part that differs is below,
and after the outcome in the same way against the outcome's parts. The delta
is under 0xFFFE only when the high 48 bits of the full difference are zero,
that is when the stage's high parts exceed the ingress's by the low part's
borrow, 0 or 1. A difference of 1 over the high parts means the lowest of
them differs by 1 and the rest are equal, or it differs by -0xFFFF (0 after
0xFFFF) and the rest differ by 1. For example, an ingress at 0x1_FFFF and a
stage at 0x2_0003 give a low part of 0x0004 with a borrow, and high parts of
1 and 2, so the delta is 4.

The serial counts in two 32-bit halves, the high half adding the low half's
carry, to keep its chain short at medium effort as well.

Ring and read side
------------------

The ring is one ``ut_ram_1r1w`` of 256 x 512, sixteen 128x64 register-file
macros. That is less area than two 256x256 single-port macros, and it lets
the read side work while a burst of records is written in every cycle. A
write pointer, a read pointer and the fill count describe the ring. The read
pointer names the oldest record that has not started.

A read loads the RAM's output register with the record at the read pointer,
and a staged flag says that the output register holds it. A read goes out
whenever the ring holds a record and nothing is staged. When the port
register is empty, or beat 7 is taken in this cycle, a staged record starts:
it is copied into the 512-bit port register, the read pointer advances, the
fill drops and the next read goes out in the following cycle. The port
register is sent beat by beat from a 3-bit counter, so the record on the
port is a copy that no later write can reach.

A start is decided in the cycle before the record's beat 0 is on the port.
When a write finds the fill at 256 and no start in the same cycle, the write
goes to the slot under the read pointer, which is the oldest waiting record,
and both pointers advance. The staged record is gone with it, so the same
cycle reads the next oldest, one slot past the write, and the flag stays
set. The port therefore never waits on a discard, and a read and a write
never meet at one address. A start in the cycle of a write leaves room for
that write, so nothing is discarded.

``o_log_tvalid`` is the port register's valid flag gated with ``i_rst_n``,
so the port is idle in every reset cycle, including the first, before the
synchronous reset has cleared the flag.

Timing of a record
------------------

Let k be the first cycle in which ``i_chk_through`` is at least the outcome's
cycle. With no other outcome waiting, the record is written into the ring in
cycle k+6 and counts in the fill from k+7. When the port is idle, the read
goes out in k+7 and beat 0 is on the port in k+9. The monitor's
``o_chk_through`` trails ``o_now`` by ``CHK_DELAY`` (5) cycles (*Integrity
monitor*, Timestamps), so k is the outcome's cycle plus 5, the record is
written 11 cycles after its outcome and reaches an idle port 3 cycles
later.

The queues are sized for the worst the decision units can send. Builder
outcomes come at most one a cycle, and a burst has at most 256 members
because a pair has one group open at a time. Risk rejects come at most one
every two cycles over any long stretch. When a burst's 256 members meet
rejects at that rate, the pipeline takes one a cycle in timestamp order, so
after t cycles the builder queue holds the last t/3 cycles of its outcomes
and the risk queue half as many: at most 86 and 43, plus what arrives while
the monitor lags (L cycles adds L and L/2). The queues therefore lose
nothing while ``i_chk_through`` stays within 40 cycles of ``i_now``.

The ring's depth is ``LOG_DEPTH``, 256 records. The port carries one record
every 8 cycles, and four decisions a message at one BBO message every 8
cycles write four, so the ring grows by three records every 8 cycles and an
empty ring lasts 85 such messages (680 cycles). That covers two maximum-size
frames of BBO messages (45 each) and the first part of a third, but no
sustained rate above one decision a message. A ring that covered a longer
run would need more macros (each further 256 records is sixteen more), and only
a wider port would cover a sustained four.

Interrupt and counters
----------------------

``o_irq_ev`` is registered. It is high in the cycle after the fill first
reaches ``i_cfg.irq_level`` (not 0), or after the level is lowered to the
fill or under it. ``o_stat_record`` is high in the cycle of each ring write.

Assertions
----------

Each module ends with its assertions. ``ut_audit`` checks the port: data
and ``o_log_tlast`` hold while ``o_log_tvalid`` is high and
``i_log_tready`` low, ``o_log_tvalid`` is low in reset, and a record stays on
the port until beat 7 is taken. The queue checks that one entry leaves a
cycle, in timestamp order, and only once the monitor has passed it, and
that ``i_now`` steps by one. Each outcome FIFO checks its count against its
pointers, its head buffer's room, and push and pop against full and empty.
The history checks that no event and no read comes during its walk. The
builder checks that serials step by one from zero, that a risk reject has
no verdict delta, and that no reached stage lies after the verdict. The
ring checks the fill against its pointers and its depth, that a read never
meets the write's slot, that a staged record is still the oldest, and that
the beat count rests at zero between records.

Known limits
------------

* The ring covers bursts of decisions, not a sustained rate above one
  decision a message (see Timing of a record).
* The timestamps rely on the book skipping the tags on ``o_tag_held``. A
  book that took a held tag anyway (only when every tag is held, which the
  book's assertion reports and the specification's traffic cannot bring
  about, see *Integrity monitor*, Message tags) would give the waiting
  record the new message's timestamps.
* Outcomes beyond 128 per source waiting for the monitor are lost, and
  counted as overflows. That needs the monitor more than 40 cycles behind
  in the worst traffic (see Timing of a record).
* The history walk relies on the feeds being dropped for at least 512
  cycles after reset. An event in that time is not recorded, and the
  assertion in ``ut_audit_history`` reports it.
* The history, the queues and the ring take 56 register-file macros, which
  is most of the unit's area.
* Only the record builder has a testbench of its own (``make
  unit-audit_build``). It drives the builder with 416 sets of stage
  timestamps, twice, and compares every field of each record with the
  deltas that a separate program works out from the specification's rule.
  The sets hold deltas of 0, 0xFFFD, 0xFFFE and more, carries across each
  part boundary, stages before the ingress and after the outcome, stages
  never written and risk rejects. It also moves the serial to just below
  the carry into its high half and to just below its wrap. The top-level
  suite (``make test-top``) checks every record against the reference
  model, and ``make unit-ring_props`` checks the ring and the leg count of
  every record that the unit sends against the outcome it came from (12,657
  records, 6,305 of pairs and 6,352 of baskets, in its latest run).
