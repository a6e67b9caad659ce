Line parser
===========

``ut_rx_parser`` sits on one feed line and turns its frames into packet
headers, message fields and frame verdicts, as *Feed protocol* specifies. It
stores no frame. Every decision is made from the word on the port and a few
registers, and every output is one register stage after the port, so a
message field leaves one cycle after the port cycle that completes it. One
instance serves each line. The CRC-32 sits in ``ut_crc32``.

Interface
---------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_valid``, ``i_data[31:0]``, ``i_keep[3:0]``, ``i_last``, ``i_err``
     - in
     - the feed line, no ready
   * - ``i_cfg`` (``line_cfg_t``)
     - in
     - enable, VLAN mode and VID, UDP port, group table. Sampled at each
       frame start.
   * - ``i_init_done``
     - in
     - tables are ready. Sampled at each frame start.
   * - ``o_hdr_valid``, ``o_hdr`` (``pkt_hdr_t``)
     - out
     - line frame ID, sequence and count of a frame that passed its header
       checks
   * - ``o_field_valid``, ``o_field`` (``line_field_t``)
     - out
     - one message field
   * - ``o_vrd_valid``, ``o_vrd`` (``line_verdict_t``)
     - out
     - the frame's verdict, after its last field
   * - ``o_drop_valid``, ``o_drop_reason``
     - out
     - a header drop and its reason, for the per-line counters
   * - ``o_frame_done``, ``o_frame_bad``
     - out
     - end of every frame, and end of a frame with a header and a bad verdict
   * - ``o_frame_long``
     - out
     - with ``o_frame_bad`` when the verdict is ``VRD_LONG``, for the
       long-frame counter

Word positions
--------------

The parser follows a frame with a phase and a 4-bit word counter.

.. list-table::
   :header-rows: 1

   * - phase
     - counter
     - what the word holds
   * - ``PH_ETH``
     - 0 to 3
     - destination and source MAC, then the TPID or EtherType. While the
       tag is skipped the counter stays at 3, so the EtherType word is
       handled like an untagged frame's word 3.
   * - ``PH_IP``
     - 1 to IHL
     - the IP header after its first two bytes. Word ``IHL`` holds the last
       two header bytes and the UDP source port.
   * - ``PH_UDP``
     - 1 to 6
     - destination port and UDP length (1), then the packet header, with the
       count in word 4
   * - ``PH_MSG``
     - field number
     - lanes 0 and 1 complete one message field, lanes 2 and 3 start the next
   * - ``PH_TAIL``
     - none
     - the message walk has ended, and the words up to ``last`` only feed the
       CRC and the length checks
   * - ``PH_DROP``
     - none
     - the frame was dropped, waiting for ``last``

Because a message always starts at lane 2, a field is the previous word's
upper half and this word's lower half. We keep the upper half of every word
in ``prev_hi_r``, and the field register loads ``{i_data[15:0], prev_hi_r}``
directly from the port. The message type, length and remaining payload are
checked in the same cycle from registered state and the port's lower half.

Each header check is made on the word that holds the last byte it reads.
Checks that land on one word are ordered by priority in one if-else chain,
and checks on later words always come later in the drop order, so the first
failure in time is also the first in the specified order. On the last word,
a check that reads a lane past ``keep`` is not made.

Header checksum
---------------

The IP header starts at lane 2, so its 16-bit words are the halves of the
port words. We add the halves as they arrive, byte-swapped, which the ones'
complement sum allows, into a 21-bit sum with no end-around carry. The
carries are at most 31, so the folded sum is ``0xFFFF`` exactly when the low
16 bits equal the complement of the carries. That is a compare, not a second
adder, and it fits in the cycle of the header's last word.

CRC and frame end
-----------------

``ut_crc32`` updates a reflected CRC-32 register by four bytes each cycle and
also forms the 1, 2 and 3 byte updates, which ``keep`` selects on the last
word. The frame is good when the register including the FCS holds the
residue ``0xDEBB20E3``. This needs no knowledge of where the FCS starts,
which may straddle two words.

The length checks are prepared before ``last``:

* ``words_r`` counts words up to 16, so a runt is found from it and ``keep``.
* ``frame_words_r`` counts words up to 1,023 and saturates. With each count
  two flags are registered, saying whether the count equals or exceeds the
  whole words that fit before the last word of a longest frame (379
  untagged, 380 tagged, with the tag as seen so far). On the last word the
  frame is long when the second flag is set, or the first is and ``keep``
  shows more than 2 bytes. The compare is thus off the path from ``last`` to
  the verdict.
* ``need_r`` is loaded with the IP total length less 2 on the word that
  carries it. That is the number of bytes still owed after that word, FCS
  included, whether the frame is tagged or not. It counts down by 4 a word,
  and the frame is truncated when ``need_r`` exceeds the bytes on the last
  word.
* The UDP length check and the payload size for the message walk
  (``remaining_r``) are formed one word after the UDP length arrives.

The verdict is a priority chain over these, the CRC result and the walk's
two error flags, registered with the last word.

Message walk
------------

At each message start ``remaining_r`` holds the payload bytes left, and the
slot rules of *Feed protocol* are checked on the word that completes the
message's first field. A good message loads its type and last field number
and subtracts its length from ``remaining_r``. The walk ends on the
count, on an empty payload, or on a format error, and the parser moves to
``PH_TAIL``.

Timing and size
---------------

The longest paths run from the port through the header checks, the field
checks and the verdict chain into the output registers. Each is a compare or
a short add on the port data followed by a priority chain, with no carry
chain longer than 21 bits. The timing of record is that of ``make synth``
on the whole block (see *Synthesis*), where the latest path from the port
data, into the parser, has some 460 ps to spare. The configuration sampled
at frame start takes close to 300 flops.

Verification
------------

``make unit-parser`` runs the parser's own testbench, ``tb_parser``.
``dv/unit/parser/gen.py`` builds about 2,400 frames with scapy (fixed seed)
in ``dv/tests/cases/parser/frames.py`` and schedules them on the port with
valid gaps, back-to-back frames, idle cycles with random data, ``err`` set on
words that are not last, configuration changes in mid-frame, ``i_init_done``
low for some frame starts, and 14 resets in mid-frame. After a reset, the
tail of the cut frame sometimes goes on and a new frame always starts in the
first cycle after reset. The frames cover VLAN tags and modes, IP options,
groups inside and outside the table (and entries present but not valid), every
header drop reason, corrupted FCS, MAC errors, runts, truncation, bad UDP
lengths, bad message counts and formats, frames around the length limit
(tagged and untagged, one byte under it, at it, one to five bytes and one
word over, 64 bytes over, and about 2,600 and 9,000 bytes with BBOs all the
way, plus a long frame with a bad FCS and one with a MAC error), all four message types in mixed
layouts, extra Ethernet padding, single-bit corruptions of good frames and
random bytes. Runts, truncations and lengths are also cut within a few bytes
of each limit. The frames as sent are written to ``frames.pcap`` in the build
folder.

``dv/unit/parser/model.py`` is a byte-level model written from *Feed
protocol*. It segments the port stream into frames as the parser must (by
``last`` and by reset) and predicts, with its cycle, every header, field,
verdict, drop and frame end. The FCS is checked with Python's own CRC-32.
The generator fails when the stimulus misses any drop reason, verdict or
message type. The testbench compares every output pulse with the model in
the cycle it occurs, reports missing and unexpected pulses, and measures
each field's distance from the port cycle of its last byte.

.. list-table::
   :header-rows: 1

   * - result (``make unit-parser``)
     - value
   * - output pulses matched
     - 70,252 of 70,252
   * - fields checked
     - 63,952
   * - ``VRD_LONG`` verdicts
     - 16
   * - field latency after the last byte's port cycle
     - 1 cycle, minimum and maximum
   * - run time
     - under 10 s

The parser's assertions cover the legal ``keep`` patterns, header, field and
verdict order within a frame, frame IDs and message indices against the
current header, ``o_frame_bad`` and ``o_frame_long`` against the verdict,
and the walk running only after a header.

Limits
------

* The UDP checksum is not checked.
* A long frame is refused only at its last word. Its messages, including
  those past the maximum, are forwarded as they arrive, and whatever they
  set off is undone or aborted by the bad verdict. The IP and UDP length
  counters are 16 bits, and the runt and frame-length counters saturate.
* ``VRD_RESET`` is never produced by the parser.
