Feed arbiter
============

The feed arbiter merges the two parsed lines (A and B) into one in-order
message stream. It forwards one packet at a time, chosen by packet sequence,
either live from its parser or from a standby buffer. Each line has its own
standby buffer, a ring of message words with a queue of packet descriptors,
so a packet delivered good by either line is not lost when the other line's
copy turns out bad or when forwarding falls behind. A shared extractor
replays the head packet of either buffer, and every forwarded packet ends
with its verdict.

In normal operation both lines deliver the same packets a few cycles apart.
The first copy of the expected packet goes out live, one cycle behind its
parser, and the later copy is captured in its own line's buffer. When the
live copy ends good, the captured copy is discarded as a duplicate. When it
ends bad, the packet is withdrawn and the captured copy is replayed in its
place. Packets that arrive on either line while a packet is in flight are
captured too, and forwarded in sequence once the forwarder gets to them.

Interface
---------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_hdr_valid[1:0]``, ``i_hdr``
     - in
     - packet header per line (index 0 is line A): line frame ID,
       sequence, message count
   * - ``i_field_valid[1:0]``, ``i_field``
     - in
     - message words of that line's current frame, in order
   * - ``i_vrd_valid[1:0]``, ``i_vrd``
     - in
     - frame verdict, once per header, after the frame's last word
   * - ``i_gap_window[23:0]``
     - in
     - gap window in cycles
   * - ``i_commit_req``, ``i_commit_epoch``, ``o_commit_ack``
     - in, in, out
     - commit insertion
   * - ``o_tok_valid``, ``o_tok``
     - out
     - message stream, at most one token a cycle, registered
   * - ``o_lost_valid``, ``o_lost_count``
     - out
     - number of packets declared lost, with each ``TOK_LOSS``
   * - ``o_stat[7:0]``
     - out
     - one-cycle events, see `Statistics`_

Every line obeys the parser's order: a header, the frame's words, then its
verdict, and the next header only after that verdict. At most one of the
three arrives per line per cycle. Assertions in the RTL check both.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``RING_WORDS``
     - 1024
     - standby ring words per line, one message word each (60 bits)
   * - ``MAX_FRAME_WORDS``
     - 364
     - message words of the largest frame, (1472 - 16) / 4
   * - ``DESC_DEPTH``
     - 128
     - packet descriptors per line

A frame reserves its message count times 8 words (the BBO size), capped at
``MAX_FRAME_WORDS``. A ring therefore always has room for two maximum frames,
and for many more small ones. The queue has one descriptor for every 8 ring
words, so the ring's words run out first for every frame that carries a
message, and the queue binds only for packets without messages (a 64-byte
frame has no room for one).

The descriptors' sequences (64 bits each, 8,192 bits a line) sit in a
one-read one-write RAM behind the RAM wrapper, and the other fields in
flops. The buffer keeps the head descriptor, the next head's sequence, the
tail's sequence and the capture's length and first word in registers of
their own. Every decision of the arbiter reads these copies, so the queue's
size adds no multiplexer and no RAM read to the header decision and the
loss count. A pop loads the next descriptor into the head copy, with any
write of the same cycle applied to it. The RAM is read in every cycle two
entries past the next head, so the sequence after the next one is ready for
a pop in the following cycle, and a capture written in the cycle of that
read is forwarded from a register.

The head's age (see `Gap and window`_) is a register too, so the window
compare starts from a register and not from a 32-bit subtraction. The age
counts up by one every cycle, and is 1 in the cycle after a capture or a
verdict of the head is written. A pop takes the new head's age from the next
head's verdict time, which the buffer keeps in a register of its own, so the
subtraction reads no descriptor. The counter and the ages wrap at 2^32
alike. This works only because the cycle counter steps by exactly one every
cycle and is reset together with the buffers, which an assertion checks.

The sizes are parameters of ``ut_feed_arbiter``, as is the width of its
cycle counter (``TIME_W``, 32). The values above are the defaults, and
smaller ones are used only by the formal proofs. ``RING_WORDS`` and
``DESC_DEPTH`` must be powers of two.

State
-----

The arbiter holds the following state, all of it reset.

* ``expected``: the sequence of the next packet to forward, and a flag that
  says whether it is known. While a packet is in flight, ``expected`` is that
  packet's sequence, and it advances by one when the packet ends good.
* ``mode``: ``RESYNC`` or ``NORMAL``. Reset enters ``RESYNC`` with
  ``expected`` unknown.
* The forwarder: idle, forwarding live from line A or B, or replaying the
  head packet of line A's or B's queue.
* Per line, a ring and a queue of descriptors (sequence, message count,
  first ring word, words written, verdict pending or good). The sequences in
  one queue strictly increase from head to tail. Only the tail can have a
  pending verdict, because a line starts its next frame only after the
  previous verdict.
* A 32-bit cycle counter, and per descriptor the cycle in which its good
  verdict arrived.
* The output frame ID, a 16-bit counter that increments with every
  ``TOK_FRAME_START``.

Ordering rules
--------------

The rules are evaluated every cycle on the state at the start of the cycle.
When both lines present a header in the same cycle, line A's is taken first
and line B's header sees its effect, so a tie goes to line A.

Starting a packet
~~~~~~~~~~~~~~~~~

The forwarder starts a packet only when it is idle. In ``NORMAL`` mode it
takes the first of these that holds:

1. The head of line A's queue has sequence ``expected``: replay it.
2. The head of line B's queue has sequence ``expected``: replay it.
3. Line A presents a header with sequence ``expected``: forward it live.
4. Line B presents a header with sequence ``expected``: forward it live.

A buffered packet is replayed whether or not its verdict is known yet, and
the replay waits for words that have not been written. A head whose frame
gets a bad verdict in the same cycle is removed in that cycle, so it is not
a candidate, neither here nor for resynchronisation.

In ``RESYNC`` mode no header is forwarded live. The forwarder looks at the
lower of the two queue heads (line A's on equal sequences). It waits while
that head's sequence is below ``expected`` (it is about to be discarded) or
its verdict is pending. When the head's verdict is good, the arbiter
resynchronises on it. If ``expected`` is known and lower than the head's
sequence, ``TOK_LOSS`` is sent first with the difference as the lost count.
Then ``expected`` takes the head's sequence, the mode becomes ``NORMAL`` and
the head is replayed. After reset ``expected`` is unknown, so the first
packet is taken with no loss declared and nothing is promised about the
packets before it.

Headers
~~~~~~~

A header that does not start a live packet is handled as follows, in order:

1. If ``expected`` is known and the sequence is below it, the frame is a
   duplicate and is dropped (``o_stat[1]``).
2. If the line's queue is not empty and the sequence is not above the
   queue's tail, the frame is dropped (``o_stat[2]``). A line that repeats a
   packet, or delivers one after a later one, is refused this way while the
   later one is still queued.
3. If the queue has a free descriptor and the ring has room for the frame's
   reservation, the frame is captured. A descriptor is appended and every
   word of the frame is written to the ring.
4. Otherwise the frame is dropped because no buffer could take it
   (``o_stat[2]``).

A copy of the packet in flight (sequence equal to ``expected``) and every
later packet are therefore captured on both lines while forwarding is busy
or behind, and forwarded later in sequence. The ring's used space runs from
the head descriptor's first word to the write pointer.

Verdicts
~~~~~~~~

* Live packet: the verdict ends it with ``TOK_FRAME_END``. A good verdict
  advances ``expected``. A bad verdict withdraws the packet (``o_stat[3]``)
  and leaves ``expected`` where it was.
* Buffered packet being replayed: a good verdict lets the replay finish.
  The replay reads the verdict from its descriptor, so its
  ``TOK_FRAME_END`` leaves no earlier than the cycle after the verdict, and
  the forwarder stays busy until then. A
  bad verdict stops the replay at once, even between two words, sends
  ``TOK_FRAME_END`` with the error, withdraws the packet and removes its
  descriptor. If no ``TOK_FRAME_START`` has left yet, nothing is sent.
* Buffered packet not being replayed: a good verdict is stored. A bad
  verdict removes the descriptor (it is the line's tail) and gives its ring
  words back. It is not counted as withdrawn because it was never forwarded.
* A frame with more words than its reservation keeps only the reserved
  words and is treated as bad with ``VRD_MSG_COUNT`` if its verdict says
  good. The parser's message count check makes this unreachable in practice.

Anything a bad frame's header did is thereby undone. A live or replayed
packet is withdrawn, and a captured one disappears before it can open a gap
or become a resynchronisation target. A corrupted sequence field is covered
by the same rules: a frame that looks like the expected packet is withdrawn
at its end, and one that looks like a later packet never opens a gap.

Discarding buffered duplicates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When ``expected`` is known, a queue head with a lower sequence that is not
being replayed is discarded, one per line per cycle (``o_stat[1]``). If that
frame is still being written, the rest of its words and its verdict are
ignored. The captured copy of a packet that ended good goes this way.

Gap and window
~~~~~~~~~~~~~~

A gap is open in a cycle when the mode is ``NORMAL``, the forwarder is idle
and starts nothing, and at least one queue head has a good verdict and a
sequence above ``expected``. A captured packet with a pending
verdict does not open a gap.

The window runs from the good verdict of the packet beyond the gap, not from
the moment the forwarder reaches the gap. A head's age is the number of
cycles since the cycle of its good verdict, so it is 1 in the cycle after
the verdict. The window expires in a cycle when a gap is open and one of the
heads that open it has an age of at least ``i_gap_window``. A window of zero
or one therefore expires as soon as the gap opens. For example, with a
window of 300 cycles, a gap that the forwarder reaches 250 cycles after the
packet beyond it ended good expires 50 cycles later. A gap reached behind a
backlog thus waits at most one window in total, and the backlog does not
grow by a second window. A header that fills the gap in the
cycle in which the window would expire starts its packet, and the window
does not expire.

Expiry sets ``RESYNC`` mode (``o_stat[7]``), and the resynchronisation rule
then picks the lowest buffered packet. The lost count is the number of
sequences skipped, so a gap of one packet sends ``TOK_LOSS`` with data 1.
Because every packet above ``expected`` that arrives while a gap is open is
captured, a packet delivered good before the window expired is never
declared lost, unless its line's queue or ring was full or the line
delivered it out of order.

A gap holds every later packet in the queues, so the window sets how much a
line must buffer. Each line can hold 128 packets and 1,024 words. A line
refuses a packet once its buffer holds ``N`` packets that arrived during the
gap, where ``N`` is 128 or what the ring's words allow. The window must
therefore expire, and the first replayed packet leave its queue, before the
next header. With a frame every ``P`` cycles, ``d`` cycles from a frame's
header to its verdict, and no backlog in the forwarder, no packet is refused
when the window is at most

    ``W = N * P - d - r``

cycles, where ``r`` runs from the expiry to the pop of the first replayed
packet, 6 cycles for a packet without messages and its word count more for
others. Minimum-size frames (64 bytes, no message) arrive at 10GbE line rate
every 24.2 cycles, taken as 24, and the parser's header comes 3 cycles
before the verdict, so the longest window for them is 3,063 cycles. ``make unit-arbiter`` drives
these frames with the header 2 cycles before the verdict, so its limit is
3,064 cycles (``window_min_frames``). With 3,065 cycles line B refuses the
129th packet, which line A still captures and forwards, and with 3,066 cycles
both lines refuse it in the same cycle and it is declared lost. Any backlog
the forwarder already has when the gap opens comes off the window.

Larger frames fill the ring's words before the queue, and their windows are
shorter, down to about 150 cycles for the largest frames. The figures below
follow from the rule above at 10GbE line rate, untagged. Only the
minimum-size row was run.

.. list-table::
   :header-rows: 1

   * - frame
     - packets a line can hold
     - frame period (cycles)
     - longest window (cycles, about)
   * - 64 bytes, no message
     - 128 (queue)
     - 24.2, taken as 24
     - 3,063
   * - one BBO (94 bytes)
     - 128 (ring and queue)
     - 32.8
     - 4,180
   * - two BBOs (126 bytes)
     - 64 (ring)
     - 42.0
     - 2,650
   * - eight BBOs (318 bytes)
     - 16 (ring)
     - 97.3
     - 1,420
   * - 45 BBOs (1,502 bytes)
     - 2 (ring)
     - 438
     - 150

A longer window still works, but packets that find a full buffer are dropped
(``o_stat[2]``, one pulse a cycle even when both lines refuse) and are
declared lost at the next expiry.

A gap is filled when a packet starts in ``NORMAL`` mode in the cycle after a
gap was open (``o_stat[6]``). Either line can fill it, live or from its
buffer. Every gap that opens either fills or expires.

Output tokens
-------------

.. list-table::
   :header-rows: 1

   * - token
     - fields
   * - ``TOK_FRAME_START``
     - ``data`` sequence, ``msg_idx`` message count, ``frame_id`` new frame ID
   * - ``TOK_FIELD``
     - ``frame_id``, ``msg_idx``, ``mtype``, ``field``, ``last``, word in
       ``data[31:0]``
   * - ``TOK_FRAME_END``
     - ``frame_id``, verdict in ``data[3:0]``
   * - ``TOK_LOSS``
     - ``data`` lost count, ``frame_id`` the last frame ID sent (0 after
       reset)
   * - ``TOK_COMMIT``
     - ``data`` the epoch, zero extended, ``frame_id`` the last frame ID sent

Fields that a token does not use are zero. The first packet after reset has
frame ID 0. ``o_lost_valid`` pulses with every ``TOK_LOSS`` and
``o_lost_count`` carries its count. The lost count is the difference of two
64-bit sequences, so it never needs to saturate.

Output slot
~~~~~~~~~~~

One token leaves per cycle. A token held in the skid (see `Commit
insertion`_) always has the slot. Otherwise a waiting ``TOK_COMMIT`` at a
message boundary takes it, and after that the order is:

1. a token of the live packet (start, word or end),
2. the end of a replayed packet withdrawn in this cycle,
3. a replayed word read in the previous cycle,
4. ``TOK_LOSS``,
5. the start of a replayed packet,
6. the end of a replayed packet.

The first three cannot wait. When the skid or a commit has the slot, such a
token goes into the skid, and the last three wait for a free slot.

Latency
~~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - cycles
   * - live header to its ``TOK_FRAME_START``
     - 1
   * - live word to its ``TOK_FIELD``
     - 1
   * - live verdict to its ``TOK_FRAME_END``
     - 1
   * - any of these three while the skid is full
     - 2
   * - bad live verdict to the ``TOK_FRAME_START`` of the replayed copy
     - 2
   * - bad live verdict to the first word of the replayed copy
     - 3
   * - word of a replay that has caught up with its line
     - 3
   * - replay rate
     - 1 token a cycle
   * - buffered verdict to the start of a resynchronised packet
     - 3, plus 1 for ``TOK_LOSS``

A replay that starts in normal mode sends its ``TOK_FRAME_START`` in the
cycle in which the idle forwarder picks it, and reads its first word in the
same cycle. So when line A's live copy ends bad in cycle v and line B has
captured the packet, the withdrawal is on ``o_tok`` in v + 1, the forwarder
is idle and picks line B's head in v + 1, the replay's start is on ``o_tok``
in v + 2, and its first word is there in v + 3 if line B presented that word
in cycle v or earlier. If line B's copy then fails in cycle w while the
replay still lags the line, its words are on ``o_tok`` from v + 3 to w and
its withdrawal in w + 1, so it carries w - v - 2 words. A replay that has
caught up with its line and fails in cycle w sends the fields that the line
presented up to cycle w - 3 (the last on ``o_tok`` in w), drops those of
w - 2 and w - 1, and has its withdrawal on ``o_tok`` in w + 1, a cycle
later when the skid is full. A start that finds
the slot taken by the skid or a commit waits for the next free slot. After
resynchronisation the start leaves a cycle after the head is picked, behind
its ``TOK_LOSS`` if there is one, because the lost count is formed from
registers.

A packet replayed after a withdrawal, or after resynchronisation, starts
from the buffer up to one maximum frame (about 370 cycles) behind its line.
The next packets are then replayed too, until the forwarder is idle when a
header arrives. The forwarder gains the line's idle time on every frame (at
least 13% of it at 10GbE, plus the gap between frames), so the lag shrinks
by roughly 50 cycles per maximum frame. The ring needs one maximum frame for
the packet being replayed and one for the frame being written, which is why
it holds two.

Commit insertion
~~~~~~~~~~~~~~~~

While ``i_commit_req`` is high and no ack has been given for it, one
``TOK_COMMIT`` is placed in the output slot of the first cycle, from the one
in which the request is first seen, that is at a message boundary with the
skid empty. A cycle is at a message boundary when the last ``TOK_FIELD`` sent
before it had ``last`` set, or no ``TOK_FIELD`` has been sent since the last
``TOK_FRAME_START`` or ``TOK_FRAME_END``. The commit takes that slot whatever
else is due, so it goes out at the first message boundary of the forwarded
stream, live or replayed, however the words are spaced. The token is on
``o_tok`` in the next cycle, ``o_commit_ack`` pulses with it, and no further
commit is sent until ``i_commit_req`` has been low for a cycle.

A token that cannot wait (a live start, word or end, a replayed word, or the
end of a withdrawn replay) goes into a one-entry skid when the commit takes
its slot, and leaves one cycle later than it would have. While the skid is
full, every such token passes through it, so the stream runs one cycle late
until a cycle in which none is due empties the skid. No token is ever delayed
by more than one cycle. In a live packet that cycle is the next one in which
the forwarded line presents nothing. The gap after a verdict gives one, unless
the other line's packet starts live in the very next cycle, and then the
delay carries on into that packet. In a replay the read after the held word
waits a cycle, so the skid empties at once and the commit costs the replay
one slot.

For example, take a live packet of BBO messages whose words arrive back to
back, and a request that is first seen while word 3 of a message is
presented. Words 3 to 7 leave as usual, one cycle after the parser presents
them. In the cycle in which the next message's first word is presented,
``TOK_COMMIT`` takes the slot, and that word and every later one leave two
cycles after the parser presents them, until the parser's next idle cycle.
When the port is paced evenly at 10GbE line rate, as the testbenches pace
it, at most seven words come back to back, so the delay lasts at most seven
words. With words back to back for a whole frame it lasts until the frame's
end.

A request that arrives while the skid is still full waits until the skid
empties and then takes the next boundary. That needs two commits within one
run of back-to-back words. The configuration unit raises its next request
only after the previous token has passed risk, which takes longer than any
such run at line rate, so there every commit goes out at the first boundary.

Statistics
----------

.. list-table::
   :header-rows: 1

   * - bit
     - event
   * - 0
     - a packet starts (``TOK_FRAME_START``), live or replayed
   * - 1
     - a duplicate is dropped, at its header or from a queue head
   * - 2
     - a frame is refused at its header by the line-order rule or for lack
       of room
   * - 3
     - a forwarded packet is withdrawn (bad ``TOK_FRAME_END``)
   * - 4
     - a replayed packet starts
   * - 5
     - a gap opens (first cycle of a gap)
   * - 6
     - a gap is filled
   * - 7
     - the gap window expires

Each bit is one pulse per cycle. Events of the same kind on both lines in one
cycle (two duplicates, say) give one pulse, so bits 1 and 2 can undercount.
Bits 0 and 3 pulse in the cycle their token is on ``o_tok``, a cycle later
when the token passed through the skid.

Model checking
--------------

The ordering rules were model-checked in Murphi with rumur before the RTL
was written (``make -C model``). The model (``model/arbiter_msg.m``) works at
message level: each line sends headers and verdicts of packets 0 to NP - 1,
with faults chosen by the checker (loss, a bad frame, a bad frame with any
corrupted header sequence, a repeated packet, two packets swapped). The
arbiter handles each header and verdict in one atomic step, and replay start,
replay end, discards, expiry and resynchronisation are separate steps, so
every interleaving of the two lines is explored (skew, ties, overlap). A
verdict or header that the arbiter's state does not expect is an error, and
a state with no enabled step is a deadlock.

The model checks that a packet is never forwarded good twice, that no packet
is forwarded good ahead of a lower one that was neither forwarded nor
declared lost, and that a forwarded packet is never declared lost. With at
most one fault in a run, it also checks that nothing is declared lost and
that every packet is forwarded by the end. With the window able to expire
at any time, only the ordering, uniqueness and deadlock checks apply. In
single-fault runs the window expires only when both lines are done, which
stands for a window longer than the skew.

.. list-table::
   :header-rows: 1

   * - run
     - packets
     - descriptors
     - faults
     - expiry
     - start
     - states
     - result
   * - single8
     - 8
     - 128
     - 1
     - after the lines
     - known
     - 1,590,351
     - no error
   * - multi5
     - 5
     - 128
     - 3
     - any time
     - known
     - 978,709
     - no error
   * - reset5
     - 5
     - 128
     - 3
     - any time
     - after reset
     - 1,073,661
     - no error
   * - onebuf
     - 3
     - 1
     - 1
     - after the lines
     - known
     - 575
     - counterexample (expected)
   * - twobuf
     - 4
     - 2
     - 1
     - after the lines
     - known
     - 1,988
     - counterexample (expected)

The runs with 128 descriptors take up to a minute and a half each, and their
times are in *Formal proofs* (Murphi model of the arbiter). ``make -C model
counterexamples`` reproduces the two counterexample runs.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

The model has no time, words or ring. A frame is a header and a verdict, a
replay takes any number of steps, and buffer capacity is counted in
descriptors. It does not model commits, statistics, the extractor's read
pipeline, frame IDs or the reservation of ring words. The window is either
unbounded or free to expire at any moment. The arbiter reads and writes its
state in the same cycle (the RAM read of the extractor is the only
multi-cycle path, and it touches no ordering state), so no separate model of
a pipeline was needed. The extractor's hazards (a bad verdict while a read is
in flight, a commit at a message boundary) are covered by directed tests.
The model's buffers have the queue's 128 descriptors, but a sorted queue of
unique sequences never holds more than NP + 1 of them, so a full queue and
the register copies of the head are outside it. The copies are checked
against the descriptors by a lemma of the formal proofs (``s_copies``) and
by assertions in simulation.

What the models found
~~~~~~~~~~~~~~~~~~~~~

* With one descriptor per line (a one-frame buffer) a single fault loses a
  packet that the other line delivered. In the trace, line A sends packet 1
  ahead of 0 and line B sends 0, 1 and 2. Packet 1 then sits in both
  buffers, both lines' copies of 2 arrive before the forwarder has replayed
  it, and both are refused. The long replay case in the test list is the
  same failure with real timing.
* With two descriptors the same happens with four packets. Because replay
  time is unbounded in the model, any finite buffer fails there, so the
  buffer size rests on the timing argument in `Latency`_ and on the
  simulation tests, not on the model. The passing runs have more
  descriptors than packets.

What the random tests found
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Long random runs with more seeds than the suite found two faults in the
first RTL, which the message model could not show because it takes one
event per step.

* A buffered head whose frame failed in the very cycle the forwarder picked
  it for replay was replayed after the buffer had removed it. The forwarder
  then sent a packet start built from a stale descriptor. The head is now
  ignored in that cycle (test replay_head_fails_at_start).
* The window used to count from the cycle the forwarder found the gap.
  Behind a backlog that meant a second window of waiting, during which the
  lines filled their queues and packets were dropped. The window now runs
  from the verdict of the packet beyond the gap (test gap_behind_backlog).

What the top-level tests found
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A replay picked by the idle forwarder in normal mode used to send its
  ``TOK_FRAME_START`` only in the next cycle, so every replay after a
  withdrawal ran a cycle behind these rules, and one withdrawn while it
  lagged its line carried a word fewer. The top-level tests of a trigger
  packet that fails on both lines found it by the lookup misses they count.
  The start now leaves in the cycle it is picked, with the first read
  (test replay_start_after_withdrawal).

Decisions
~~~~~~~~~

* A tie goes to line A, and line B's header in the same cycle sees the
  packet A started.
* ``expected`` advances at a good end, not at the start, so a copy of the
  packet in flight compares equal and is captured.
* Queue heads come before live headers, so a packet captured earlier is
  never overtaken by a later copy.
* The first packet after reset or expiry is taken only once its verdict is
  good, which keeps ``TOK_LOSS`` exact at the cost of that packet's latency.
* Resynchronisation takes the lowest buffered packet rather than the next
  header, so packets captured during the gap are not thrown away.
* Only a queue head with a good verdict opens a gap. A captured frame with a
  corrupted, higher sequence could otherwise open a gap that expires before
  the frame's verdict shows it was bad.
* A queue stays sorted by refusing a line's own out-of-order frames. A
  packet that one line delivers late is then taken only live or from the
  other line.

Verification
------------

The unit testbench (``dv/unit/arbiter``, run by ``make unit-arbiter``)
drives the arbiter with parser records and checks its output against a
packet-level reference model of these rules. The model records every frame
each line delivered and predicts which packets must be forwarded good and
which must be declared lost. The checker also holds that the output is well
framed, that frame IDs count up, that every good packet carries exactly the
words of its sequence, that good packets are unique and in order with
``TOK_LOSS`` accounting for every skipped sequence, that a withdrawn packet
came from a bad frame with that header, and that every commit request gets
one ``TOK_COMMIT`` at a message boundary. In the directed commit tests the
commit must take the first boundary after its request, and the live line's
tokens are followed through the skid as `Commit insertion`_ describes: a
commit that takes the slot of a due token delays it and every later one by
one cycle, up to the first cycle with none. A replay whose words are all
buffered must leave without an idle cycle there. In the strict tests every
packet that a line delivered good and in order must be forwarded. In the
relaxed tests a packet may be declared lost only if no line delivered it
good, in order, earlier than 3 cycles before its ``TOK_LOSS``.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - live_latency
     - single line, every token one cycle after its parser event
   * - tie_bad_fcs_a
     - both lines in the same cycles, line A's copies of two packets bad
   * - skew_loss_b_behind, skew_loss_a_behind
     - 90 cycles of skew, a loss on each line in turn
   * - loss_both_lines
     - one and then two packets lost on both lines, then traffic
   * - window_expiry_traffic
     - window of 40 cycles, eight losses on both lines under traffic
   * - window_zero
     - window of zero
   * - reset_mid_traffic
     - reset in the middle of frames, a header in the first cycle after it
   * - murphi_reorder_one_buffer
     - the one-descriptor counterexample
   * - murphi_long_bad_two_buffers
     - the two-descriptor counterexample, with a long bad frame on line B
   * - long_replay_small_packets
     - line A's 45-BBO packet fails at its end, single-BBO packets every
       33 cycles on both lines during the replay
   * - line_order_drop
     - a repeated and an older packet refused by the line-order rule
   * - replay_head_fails_at_start
     - line B's buffered copy fails two cycles before to two cycles after
       the cycle in which it would be replayed
   * - replay_start_after_withdrawal
     - line A's copy of a 12-BBO packet fails and line B's copy, 60 cycles
       behind, is replayed: start and first word in v + 2 and v + 3, one
       token a cycle, and in two of three rounds line B's copy fails too and
       its withdrawal leaves in w + 1 after w - v - 2 words
   * - gap_behind_backlog
     - a loss on both lines found behind a long replay, window of 380
       cycles, packets every 26 cycles
   * - window_boundary_in_time, window_boundary_late
     - the fill arrives in the expiry cycle (a live start wins, nothing
       lost) or one cycle later (one packet lost)
   * - window_exact_cycle
     - the exact expiry cycle of three gaps: the window raised and then
       lowered below the head's age while the gap is open, a head popped
       into a gap with a verdict older than the gap, and one already older
       than the window, which expires as the gap opens. A second arbiter
       with a 9-bit cycle counter must expire in the same cycles, and its
       counter wraps during the first gap
   * - count_overflow
     - a buffered copy with more words than its message count allows is
       replayed and withdrawn
   * - long_frame_copies
     - both copies of a packet over the Ethernet maximum with 400 words:
       the live one is withdrawn, the captured one keeps its 364 reserved
       words and is replayed and withdrawn, and a later good copy goes out
   * - queue_full
     - line A fills its 128 descriptors with packets without messages
       during a gap, line B supplies the packets A had to refuse
   * - ring_full
     - the same with packets of two BBOs, where the ring binds at 64
       packets
   * - window_min_frames, window_min_frames_plus_1,
       window_min_frames_plus_2
     - a gap on both lines with minimum-size frames every 24 cycles and
       windows of 3,064, 3,065 and 3,066 cycles: nothing refused, one refusal
       on line B with nothing lost, and one packet refused on both lines and
       lost
   * - bad_frames_in_gap
     - 40 large bad frames captured and removed while a gap holds the ring
   * - resync_corrupt_high, resync_corrupt_low
     - the first frame after reset has a corrupted sequence
   * - both_copies_bad
     - both copies bad, the second while it is replayed
   * - false_gap_corrupt_sequence
     - a corrupted higher sequence with a window of zero opens no gap
   * - commit_long_live, commit_long_live_full_rate
     - random commits during 45-BBO packets, with 10% of the words late by
       one to three cycles and at one word a cycle
   * - commit_live_back_to_back
     - one commit in each of twelve live 45-BBO packets whose words come
       back to back: on eight consecutive words of a message, on the
       header, in the idle cycle after it, in the gap before the packet and
       in its last message
   * - commit_live_line_rate
     - commits every 45 to 52 cycles during live 45-BBO packets paced at
       10GbE line rate
   * - commit_replay
     - one commit in each of eight replayed 45-BBO packets, on eight
       consecutive word positions
   * - random_single_1 to 3
     - 500 packets, skew up to 250 cycles, a fault on at most one line per
       packet, strict, with commits
   * - random_multi_1 to 3
     - 500 packets, faults on both lines, a window drawn from 0 to 400 cycles,
       relaxed, with commits

Results from ``make unit-arbiter``: 41 passed, 0 failed. In the directed
commit tests every commit took the first boundary after its request, at most
9 cycles after it. At line rate the skid stayed full for at most 7 cycles in
a row, and with words back to back it stayed full up to the packet's end
(337 cycles). The longest wait from a request to its commit was 45 cycles, in
commit_long_live, where the request came while the skid was still full from
the previous commit.

Known limitations
~~~~~~~~~~~~~~~~~

* A packet that one line delivers after a later packet of the same line is
  refused while the later one is queued. If the other line loses that
  packet too, it is lost even though one line delivered it.
* A window longer than the buffers can cover (see `Gap and window`_) drops
  the packets that arrive once a line's ring or queue is full, even if they
  were delivered good. For frames of 45 BBOs that is any window above about
  150 cycles, because a line holds only two of them. Only the minimum-size
  case has been run.
* Apart from the sequences, the 128 descriptors of each line are flops
  (about 8,800 a line with a 32-bit timer), where 16 descriptors took about
  2,100. Synthesis of the arbiter alone at the tool's medium effort gave
  19,234 registers.
* Traffic above 10GbE line rate, with maximum frames back to back at one
  word a cycle, leaves little room after a withdrawal or resynchronisation.
  The full-rate commit test passes, but no margin has been measured.
* A request that arrives while the skid is full waits for it to empty. With
  words back to back for a whole frame, which is above 10GbE line rate, that
  can be the frame's end, about 370 cycles later, and such a commit can then
  miss the two-boundary figure. At line rate the configuration unit cannot
  issue commits that close together.
* The header decision uses 64-bit compares of the queue heads and of the
  expected sequence, and the expected sequence's increment is a 64-bit
  carry chain. The lost count is subtracted from registers while its token
  waits (expected holds the new head, and a base register keeps the value
  it replaced), in two halves with the upper one formed for both borrows,
  and a head's age is subtracted the same way. Synthesis of the arbiter
  alone (``make synth TOP=ut_feed_arbiter SYNTH_EFFORT=medium`` with a file
  list of the shared package, ``rtl/common/files.f`` and
  ``rtl/ingress/arbiter.f``), with the block's constraints, left
  89.5 ps of slack by its layout estimate, on the lost count into the token
  register. By ideal-clock timing the lost count, the expected sequence's
  increment and the header decision into the standby queue keep less than
  a tenth of the period (down to -25 ps), so these paths still need a
  register stage or a faster form. The paths were not taken through
  placement.
