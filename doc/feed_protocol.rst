Feed protocol
=============

The market data arrives as UDP multicast on two redundant lines, A and B,
each a stream of whole Ethernet frames. Every frame carries one packet of our
own protocol: a 16-byte packet header and then a run of fixed-layout
messages. This page defines the frames, the packet and the messages, and it
states what a line parser reports for each frame, cycle by cycle, so that a
model can predict every output of ``ut_rx_parser`` from the port stream
alone.

The port
--------

A line delivers a frame from the first byte of the destination MAC address
through the last byte of the FCS, four bytes a word. Byte 0 of the frame is
``i_data[7:0]`` of the first word, byte 1 is ``i_data[15:8]``, and so on.
We call the byte positions of a word lanes 0 to 3.

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``i_valid``
     - the word is taken in this cycle. It can drop anywhere inside a frame
       and between frames.
   * - ``i_data[31:0]``
     - four frame bytes, lane 0 in the low byte
   * - ``i_keep[3:0]``
     - bytes present on the last word, one of ``0001``, ``0011``, ``0111``
       and ``1111``. It is ignored on other words, which always hold four
       bytes.
   * - ``i_last``
     - last word of the frame. The next valid word starts a new frame, which
       may be in the very next cycle.
   * - ``i_err``
     - the MAC's error flag for the frame, read only with ``i_last``

There is no ready signal. The parser takes a word on every cycle on both
lines, with no limit on how long this goes on. ``i_data``, ``i_keep``,
``i_last`` and ``i_err`` are ignored while ``i_valid`` is low.

Frame layout
------------

Ethernet, IPv4 and UDP header fields are in network order (big-endian), as
usual. Our own packet header and messages are little-endian.

.. list-table::
   :header-rows: 1

   * - part
     - bytes
     - contents
   * - Ethernet header
     - 14, or 18 with a tag
     - destination MAC, source MAC, an optional 802.1Q tag (TPID ``0x8100``
       and a TCI whose low 12 bits are the VID), EtherType ``0x0800``
   * - IPv4 header
     - ``IHL * 4``
     - 20 bytes plus options
   * - UDP header
     - 8
     - source port, destination port, length, checksum
   * - packet header
     - 16
     - first part of the UDP payload
   * - messages
     - as counted
     - rest of the UDP payload
   * - padding
     - any
     - Ethernet padding after the UDP payload, ignored
   * - FCS
     - 4
     - the usual Ethernet CRC-32 of every byte before it, least significant
       byte first

The UDP checksum and the IPv4 options are not interpreted. Options are
skipped by the IHL.

Packet header
-------------

.. list-table::
   :header-rows: 1

   * - payload bytes
     - field
   * - 0 to 7
     - sequence, u64. It counts packets, so the next packet carries this one's
       sequence plus one.
   * - 8 and 9
     - message count, u16
   * - 10 to 15
     - reserved

Messages
--------

Every message starts with a 4-byte word: byte 0 is the type, byte 1 holds
flags (ignored) and bytes 2 and 3 the message length in bytes (u16). The
length of every type is fixed.

.. list-table::
   :header-rows: 1

   * - type
     - value
     - bytes
     - layout (byte offset in the message)
   * - BBO
     - 1
     - 32
     - 4 instrument ID (u32), 8 bid quantity (u32), 12 ask quantity (u32),
       16 bid price (s32 ticks), 20 ask price (s32 ticks), 24 exchange
       timestamp (u64)
   * - trade
     - 2
     - 24
     - 4 instrument ID (u32), 8 quantity (u32), 12 price (s32 ticks),
       16 timestamp (u64)
   * - status
     - 3
     - 16
     - 4 instrument ID (u32), 8 trading state (u8), 9 to 15 reserved
   * - heartbeat
     - 4
     - 8
     - 4 reserved

The trading state is 0 halted, 1 open, 2 closed and 3 auction. Any other
value is read as halted.

A field is one 4-byte word of a message. Field ``n`` covers message bytes
``4n`` to ``4n + 3`` and is named by the ``FLD_*`` constants of ``ut_pkg``
(field 0 is the type, flags and length word, ``FLD_HDR``). A 64-bit
timestamp is two fields, low word first.

The Ethernet header is 14 or 18 bytes and everything after it comes in
multiples of four, so every message starts at lane 2 of a port word and
every field straddles two port words. For example, in an untagged frame with
a 20-byte IPv4 header the count field is bytes 50 and 51 (lanes 2 and 3 of
word 12), the first message starts at byte 58, and a BBO in that place has
its ask price in bytes 78 to 81, completed by lanes 0 and 1 of word 20.

Header checks
-------------

The parser checks each frame's headers as they arrive, in the order below.
The first check that fails drops the frame with that reason. A check is made
only once every byte it reads has arrived, the FCS bytes included, because a
cut-through parser cannot tell them apart before ``last``. When a frame ends
before a check's bytes, that check and all after it are not made, and the
frame is dropped as ``DROP_RUNT_HDR`` unless an earlier check failed. Offsets
below are frame bytes for an untagged frame. A tag moves every offset from
the EtherType on by 4, and ``H`` is the IP header length, ``IHL * 4``.
Column ``r`` is the reason's number, which indexes the drop counters of
*Registers*.

.. list-table::
   :header-rows: 1

   * - order
     - reason
     - r
     - the frame is dropped when
     - last byte read
   * - 1
     - ``DROP_INIT``
     - 11
     - ``i_init_done`` is low in the cycle of the first word
     - 0
   * - 2
     - ``DROP_DISABLED``
     - 10
     - ``i_cfg.enable`` is low in the cycle of the first word
     - 0
   * - 3
     - ``DROP_NOT_MCAST``
     - 1
     - the group bit of the destination MAC (bit 0 of byte 0) is clear
     - 0
   * - 4
     - ``DROP_VLAN``
     - 2
     - the frame is tagged and the mode is ``VLAN_NONE``, or it is untagged
       and the mode is ``VLAN_REQUIRED``, or it is tagged and its VID differs
       from ``i_cfg.vlan_id`` (modes ``VLAN_REQUIRED`` and ``VLAN_OPTIONAL``)
     - 13, or 15 for the VID
   * - 5
     - ``DROP_ETHERTYPE``
     - 3
     - the EtherType after at most one tag is not ``0x0800``. A second tag
       fails here.
     - 13
   * - 6
     - ``DROP_IP_VERSION``
     - 4
     - the version is not 4 or the IHL is under 5
     - 14
   * - 7
     - ``DROP_IP_FRAG``
     - 6
     - MF is set or the fragment offset is not zero
     - 21
   * - 8
     - ``DROP_IP_PROTO``
     - 7
     - the protocol is not UDP (17)
     - 23
   * - 9
     - ``DROP_GROUP``
     - 9
     - the destination address equals no group table entry whose valid bit
       is set
     - 33
   * - 10
     - ``DROP_IP_CSUM``
     - 5
     - the ones' complement sum of the whole IP header, options included, is
       not ``0xFFFF``
     - 13 + H
   * - 11
     - ``DROP_UDP_PORT``
     - 8
     - the UDP destination port differs from ``i_cfg.udp_port``
     - 17 + H
   * - 12
     - ``DROP_RUNT_HDR``
     - 12
     - no check above failed, and the frame's last word comes at or before
       the word that holds the count field
     - last byte of the frame

The count field always ends in lane 3. A frame must go on for at least one
more byte after it to get a header, so a header is never reported in the
same cycle as its frame's verdict. Such a short frame would be a runt anyway.

The fourth ``vlan_mode`` encoding behaves as ``VLAN_NONE``. The DF flag and
the reserved flag of IPv4 are ignored. Group addresses are compared as 32-bit
numbers in network order (239.1.1.1 is ``0xEF010101``).

Configuration
-------------

``i_cfg`` and ``i_init_done`` are sampled in the cycle of a frame's first
word, and the sampled configuration is used for the whole frame. A change
in the middle of a frame therefore applies from the next frame on.

Header pulse and fields
-----------------------

A frame that passes every check gets one header pulse, one cycle after the
port cycle of the word that holds the count field. It carries the sequence,
the count, and the line's frame ID. The frame ID is 8 bits, counts frames that
got a header, wraps, and starts at 0 after reset.

The messages are then walked through the UDP payload, whose end is given by
the UDP length (``udp_len - 8`` payload bytes). Starting after the packet
header, with message index 0, each message start (slot) is handled in turn.

1. If ``count`` messages have been walked, the walk ends. It ends as a count
   error when payload bytes remain.
2. Otherwise, if no payload bytes remain, the walk ends as a count error
   (fewer messages than the count).
3. Otherwise, if the type is unknown, the length field differs from the
   type's length, or the message would run past the payload end, the walk
   ends as a format error. With fewer than 4 payload bytes left this is
   always the case, whatever the bytes after the payload hold.
4. Otherwise the message is good and its fields are emitted, and the walk
   moves to the next slot with the next index.

When the UDP length is under 24 no message is walked. Nothing of a message
that ends the walk is emitted, and nothing after it either. A frame that
ends first simply stops the walk.

Each field of a good message leaves one cycle after the port cycle of the
word that carries its last byte, with:

.. list-table::
   :header-rows: 1

   * - ``o_field`` member
     - value
   * - ``frame_id``
     - the frame ID of the header pulse
   * - ``msg_idx``
     - message index in the packet, from 0
   * - ``mtype``
     - message type
   * - ``field``
     - field number in the message, from 0
   * - ``last``
     - set on the message's last field
   * - ``data``
     - the four message bytes, little-endian (message byte ``4n`` in bits
       ``[7:0]``)

A field whose last byte would be on the frame's last word is not emitted.
This only happens in a frame that is cut short, because a whole frame ends
with the FCS after its payload.

Verdict
-------

A frame that got a header gets exactly one verdict, one cycle after the port
cycle of its last word, after all of its fields. The verdict is the first of
these that applies.

.. list-table::
   :header-rows: 1

   * - order
     - verdict
     - condition
   * - 1
     - ``VRD_MAC_ERR``
     - ``i_err`` is set with ``i_last``
   * - 2
     - ``VRD_FCS``
     - the last 4 bytes are not the CRC-32 of the bytes before them
   * - 3
     - ``VRD_LONG``
     - the frame is over 1,518 bytes, or over 1,522 bytes with an 802.1Q
       tag, FCS included
   * - 4
     - ``VRD_RUNT``
     - the frame is under 64 bytes, FCS included
   * - 5
     - ``VRD_TRUNC``
     - the frame, FCS included, is shorter than the Ethernet header (14
       bytes, or 18 with a tag) plus the IP total length plus 4
   * - 6
     - ``VRD_UDP_LEN``
     - the UDP length differs from the IP total length minus ``IHL * 4``, or
       is under 24
   * - 7
     - ``VRD_MSG_FORMAT``
     - the walk ended as a format error
   * - 8
     - ``VRD_MSG_COUNT``
     - the walk ended as a count error
   * - 9
     - ``VRD_GOOD``
     - none of the above

When the frame is whole and both lengths agree, the walk always ends inside
the frame, so the last two rules are always decided. Padding after the UDP
payload is ignored. The parser never reports ``VRD_RESET``.

A long frame is refused at its last word, like every other bad frame, and
not at the word that passes the limit. Until then its fields are emitted as
usual, also past the limit when its IP length is larger. The verdict is
kept at the frame end because every unit behind the parser already undoes
a frame at its verdict, and a verdict in mid-frame would need a second way
to end a frame. Orders that a long frame's messages set off are therefore
aborted at its last word, as for a bad FCS.

Line outputs
------------

Every output is registered, so an event decided by the port word of cycle
``c`` is seen in cycle ``c + 1``.

.. list-table::
   :header-rows: 1

   * - output
     - pulses one cycle after
   * - ``o_drop_valid``, ``o_drop_reason``
     - the word holding the last byte that the failed check reads, or the
       last word for ``DROP_RUNT_HDR``. Once per dropped frame.
   * - ``o_hdr_valid``, ``o_hdr``
     - the word holding the count field
   * - ``o_field_valid``, ``o_field``
     - the word holding the field's last byte
   * - ``o_vrd_valid``, ``o_vrd``
     - the last word of a frame with a header
   * - ``o_frame_done``
     - the last word of every frame, dropped or not
   * - ``o_frame_bad``
     - the last word of a frame with a header and a verdict other than
       ``VRD_GOOD``
   * - ``o_frame_long``
     - the last word of a frame with a header and verdict ``VRD_LONG``
       (always with ``o_frame_bad``)

A dropped frame shows only its drop and ``o_frame_done``. ``o_hdr``,
``o_vrd`` and ``o_drop_reason`` hold their values between pulses.

Reset
-----

The parser forgets any frame in progress when it is reset. After reset the
first valid word is taken as the start of a frame, even when the MAC is in
the middle of one. The rest of a frame cut by reset is therefore parsed as a
frame of its own. It is almost always dropped at the header, and if it
passes the header checks its verdict is bad, because its FCS does not match.
It is never seen as a good frame unless its tail happens to form a valid
frame with a correct CRC-32. Words are ignored in the cycles where reset is
asserted, and a frame can start in the first cycle after reset.
