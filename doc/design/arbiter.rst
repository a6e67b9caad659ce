Feed arbiter
============

The feed arbiter merges the two parsed lines (A and B) into one in-order
message stream. It forwards one packet at a time, chosen by packet sequence,
and it keeps a standby buffer per line so that a packet delivered good by
either line is not lost when the other line's copy turns out bad or when
forwarding falls behind. We forward a packet cut-through, either live from
its parser or from a standby buffer, and end it with a verdict token once
its frame has ended.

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
three arrives per line per cycle.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``RING_WORDS``
     - 1024
     - standby buffer words per line (one message word each)
   * - ``MAX_FRAME_WORDS``
     - 364
     - message words of the largest frame, (1472 - 16) / 4
   * - ``DESC_DEPTH``
     - 16
     - packet descriptors per line

State
-----

The arbiter holds the following state. Everything is reset.

* ``expected``: the sequence of the next packet to forward, and a flag that
  says whether it is known. While a packet is in flight, ``expected`` is that
  packet's sequence, and it advances by one when the packet ends good.
* ``mode``: ``RESYNC`` or ``NORMAL``. Reset enters ``RESYNC`` with
  ``expected`` unknown.
* The forwarder: idle, forwarding live from line A or B, or replaying the
  head packet of line A's or B's standby buffer.
* Per line, a standby buffer: a ring of ``RING_WORDS`` message words and a
  queue of up to ``DESC_DEPTH`` packet descriptors (sequence, message count,
  words written, verdict pending, good or bad). The sequences in one line's
  queue strictly increase from head to tail. Only the tail can have a
  pending verdict, because a line starts its next frame only after the
  previous verdict.
* The gap timer and the output frame ID, a 16-bit counter that increments
  for every ``TOK_FRAME_START``.

Ordering rules
--------------

The rules are evaluated every cycle on the state at the start of the cycle.
When both lines present a header in the same cycle, line A's is taken first
and line B's header sees its effect (a tie goes to line A).

Starting a packet
~~~~~~~~~~~~~~~~~

The forwarder starts a packet only when it is idle. In ``NORMAL`` mode it
takes the first of these that holds:

1. The head of line A's queue has sequence ``expected``: replay it.
2. The head of line B's queue has sequence ``expected``: replay it.
3. Line A presents a header with sequence ``expected``: forward it live.
4. Line B presents a header with sequence ``expected``: forward it live.

A buffered packet is replayed whether or not its verdict is known yet.

In ``RESYNC`` mode no header is forwarded live. The forwarder looks at the
lower of the two queue heads (line A's on equal sequences). When that head's
verdict is good, the arbiter resynchronises on it: if ``expected`` is known
and lower than the head's sequence, ``TOK_LOSS`` is sent first with the
difference as the lost count, then ``expected`` takes the head's sequence,
the mode becomes ``NORMAL`` and the head is replayed. While the lowest head's
verdict is pending the arbiter waits for it. After reset ``expected`` is
unknown, so the first packet is taken with no loss declared.

Headers
~~~~~~~

A header that does not start a live packet is handled as follows, in order:

1. If ``expected`` is known and the sequence is below it, the header is a
   duplicate and its frame is dropped (``o_stat[1]``).
2. If the line's queue is not empty and the sequence is not above the
   queue's tail, the frame is dropped (``o_stat[2]``). This catches a
   packet that the line itself delivers out of order after a later one.
3. If the queue has a free descriptor and the ring has at least
   ``MAX_FRAME_WORDS`` free words, the frame is captured: a descriptor is
   appended and every word of the frame is written to the ring.
4. Otherwise the frame is dropped because no buffer could take it
   (``o_stat[2]``).

A copy of the packet in flight (sequence equal to ``expected``) and any
later packet are therefore captured on both lines while forwarding is busy
or behind, and forwarded later in sequence.

Words written in ring address order wrap at ``RING_WORDS``. The ring's used
space runs from the head descriptor's first word to the write pointer.

Verdicts
~~~~~~~~

* Live packet: the verdict ends it with ``TOK_FRAME_END``. A good verdict
  advances ``expected``. A bad verdict withdraws the packet (``o_stat[3]``)
  and leaves ``expected`` where it was.
* Captured packet being replayed: the verdict is stored. A bad verdict stops
  the replay at once, sends ``TOK_FRAME_END`` with the error, withdraws the
  packet and removes its descriptor. A good verdict lets the replay finish.
* Captured packet not being replayed: a good verdict is stored. A bad
  verdict removes the descriptor (it is the line's tail) and gives its ring
  words back. It is not counted as withdrawn because it was never
  forwarded.

Anything a bad frame's header did is therefore undone: a live or replayed
packet is withdrawn, and a captured one disappears before it can open a gap
or become a resynchronisation target.

Discarding buffered duplicates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When ``expected`` is known, a queue head with a lower sequence that is not
being replayed is discarded, one per line per cycle (``o_stat[1]``). If that
frame is still being written, the rest of its words and its verdict are
ignored. A captured copy of a packet that ended good goes this way.

Gap and window
~~~~~~~~~~~~~~

A gap is open in a cycle when the mode is ``NORMAL``, the forwarder is idle
and starts nothing, and at least one queue head has a good verdict (its
sequence is then above ``expected``). The gap timer counts the cycles in
which a gap is open and clears in any cycle where it is not. The window
expires in the cycle when a gap is open and the timer is at least
``i_gap_window``. A window of zero expires in the first cycle of the gap.
Expiry sets ``RESYNC`` mode, and the resynchronisation rule above then picks
the lowest buffered packet. The lost count is the number of sequences
skipped, so a gap of one packet sends ``TOK_LOSS`` with data 1.

A gap is filled when, in the cycle after a gap was open, a packet starts in
``NORMAL`` mode (``o_stat[6]``). Either line can fill it.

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
     - ``data`` lost count, ``frame_id`` the last frame ID sent
   * - ``TOK_COMMIT``
     - ``data`` the epoch, zero extended

Fields that a token does not use are zero. ``o_lost_valid`` pulses with every
``TOK_LOSS``, and ``o_lost_count`` carries its count. The lost count is the
difference of two 64-bit sequences, so it never needs to saturate.

A live packet's ``TOK_FRAME_START`` leaves the cycle after its header, each
word the cycle after the parser presents it, and ``TOK_FRAME_END`` the cycle
after its verdict. A replayed packet sends one token a cycle from the
buffer. A word can be replayed from the cycle after it was written, so a
replay that has caught up with its line runs two cycles behind live.

Commit insertion
~~~~~~~~~~~~~~~~

While ``i_commit_req`` is high and no ack has been given for it, one
``TOK_COMMIT`` is sent in the first cycle that is at a message boundary and
free. A cycle is at a message boundary when the last ``TOK_FIELD`` sent had
``last`` set, or no ``TOK_FIELD`` has been sent since the last
``TOK_FRAME_START``, or no packet is in flight. A live token always takes its
cycle, so during a live packet the commit waits for a boundary cycle in which
the parser presents nothing. ``o_commit_ack`` pulses in the cycle the token
leaves. While a commit waits during a replay, the replay reads every other
cycle so that it can stop exactly at the next boundary.

The worst case is a live packet whose words arrive back to back without a
gap between messages. The commit then waits for that packet's
``TOK_FRAME_END`` and goes out in the cycle after it (about 370 cycles after
the request for a maximum frame at line rate).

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
     - a frame is dropped at its header because no buffer could take it
   * - 3
     - a forwarded packet is withdrawn (bad ``TOK_FRAME_END``)
   * - 4
     - a packet starts from a standby buffer
   * - 5
     - a gap opens (first cycle of a gap)
   * - 6
     - a gap is filled
   * - 7
     - the gap window expires
