Parser
======

The block has eight parsers, one for each port. A parser takes the frames that its
port group's dealer presents, which in 25G mode are the words of its own front
end and in 100G mode whole frames of the group's 100G port. It decodes the
Ethernet, VLAN, IPv4 and UDP or TCP headers, asks the flow table for the
frame's rule, extracts the messages of the payload with the rule's profile and
writes one event per message into its event FIFO. Events are written
speculatively and become visible to the merger only when the frame's CRC
verdict is good. For TCP rules the parser tracks the stream's expected
sequence number and carries a message cut at a segment end into the next
segment. Frames are handled strictly in arrival order: the extraction of a
frame starts after the previous frame of the parser has been committed or
rolled back, so every frame sees the committed TCP state of all earlier frames
of its parser. The parser sees a 100G frame as it sees a 25G one, and it takes
the port number of each frame from the frame's start record.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Description
   * - ``word_valid_i``, ``word_i``
     - in
     - frame words (``klt_fword_t``); frame byte i of a word in bits 8i+7:8i,
       ``nbytes`` valid bytes (1 to 8) in the ``eof`` word, ``ts`` the time of
       the column of lanes 0 to 3
   * - ``start_i``
     - in
     - ``key``, ``step_cnt``, ``port`` and ``upper_offset`` of the frame,
       sampled with ``sof``; ``upper_offset`` is added to the time of lanes 4
       to 7 (half an increment at 25G, an eighth at 100G)
   * - ``verdict_valid_i``, ``verdict_i``
     - in
     - one verdict per frame, in frame order, after its ``eof``; only
       ``good`` is used
   * - ``tb_i``
     - in
     - ``tap`` for the watermark
   * - ``deal_wm_i``
     - in
     - dealer's hold (``klt_deal_wm_t``); while ``hold`` is 1 the watermark
       stays at or before ``key`` (see Watermark)
   * - ``lk_req_valid_o``, ``lk_req_ready_i``, ``lk_req_o``
     - out, in, out
     - one lookup per frame with valid UDP or TCP headers, held until
       accepted
   * - ``lk_rsp_valid_i``, ``lk_rsp_i``
     - in
     - one answer per lookup, in request order, at any later cycle
   * - ``wb_valid_o``, ``wb_ready_i``, ``wb_o``
     - out, in, out
     - TCP state write-back, held until accepted
   * - ``ev_valid_o``, ``ev_ready_i``, ``ev_o``
     - out, in, out
     - committed events (``klt_event_t``), first word visible
   * - ``watermark_o``
     - out
     - smallest key the parser can still make visible
   * - ``busy_o``
     - out
     - the parser holds a frame or a write-back (see Busy)
   * - ``level_o``
     - out
     - payload buffer words held (see Busy and level)
   * - ``cnt_o``
     - out
     - counter increments, one cycle each

Neither the front end nor the dealer waits for the parser. A frame that
arrives while sixteen frames of the parser are in flight, or whose words no longer fit the payload
buffer (``Cfg.PayloadBufDepth`` words of 8 bytes, counting every word of
every frame from its first word until it is committed), yields no events and
counts ``fifo_drop`` once.

Headers
-------

Byte offsets below count from the first byte of the destination MAC address.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Header
     - Rule
   * - Ethernet
     - EtherType at byte 12. 0x8100 and 0x88A8 are VLAN tags; up to two are
       skipped. The lookup's VLAN is the 12-bit ID of the first tag
       (``vlan_valid`` = 0 and ``vlan_id`` = 0 without a tag). The EtherType
       after the tags must be 0x0800.
   * - IPv4
     - Version 4, IHL of 5 or more, options skipped. The ones' complement sum
       of the IHL x 4 header bytes must be 0xFFFF. MF set or a fragment offset
       other than 0 makes a fragment.
   * - UDP
     - Protocol 17, payload after the 8-byte header.
   * - TCP
     - Protocol 6, payload after the data offset (5 or more 32-bit words).
       SYN is bit 1 of byte 13 of the TCP header.
   * - Payload end
     - IPv4 header start plus the total length, or the first FCS byte (the
       frame length less 4) when that comes first (see Short frames).
       Ethernet padding and the FCS are never payload.

A frame is counted by the first check that it fails and then ignored (no
lookup, no events). The checks run in the order of the table below, except
that the TCP data offset and the payload start are checked last.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Frames
   * - ``non_ip``
     - 16 bytes or fewer, a third VLAN tag, or an EtherType other than 0x0800
   * - ``ip_bad_cksum``
     - wrong version, IHL below 5, bad header checksum, a frame that ends
       (FCS included) before the 8-byte word holding the last header byte the
       parser reads (byte 13 of a TCP header, byte 3 of a UDP header, the last
       IPv4 header byte otherwise), a TCP data offset below 5, or a payload
       start beyond the payload end
   * - ``ip_fragment``
     - MF set or non-zero fragment offset
   * - ``non_udp_tcp``
     - any other IP protocol

A frame whose UDP or TCP header ends inside its FCS therefore counts
``ip_bad_cksum`` and is not a framing error. For example, a 40-byte frame plus
FCS with an IPv4 total length of 40 has its payload start at byte 42 and its
payload end at byte 40. Because the frame length is known only at its end, the
lookup of a frame is sent only once the frame is known to extend at least 4
bytes past its payload start, or has ended.

The lookup request carries the port of the start record, the frame key, the
VLAN, the IPv4 addresses, the protocol and both L4 ports. Lookups are sent in frame order,
and at most four frames can have a lookup sent and not yet be committed or
rolled back. A further lookup waits until the oldest of them retires. An
answer with ``hit`` = 0 or with role ``RoleNone`` counts ``no_rule``, and the
frame yields no events. The headers are counted at decision time, whatever
the frame's CRC verdict.

Messages
--------

Fields of a profile (``klt_field_t``) are read at ``offset`` bytes from the
start of the message, ``width`` bytes (1 to 8), big-endian when
``big_endian`` is 1 and little-endian otherwise. A field of width 0 reads as
0. Every field must lie within the first 32 bytes of a message and within the
message. Bytes of a field that lie beyond the message are undefined.

On a UDP rule the first message starts ``first_offset`` bytes after the
payload start. On a TCP rule ``first_offset`` is not used: the payload is a
byte stream and a message starts where the previous one ends. Messages are
then framed one after the other:

- with a length field of width 0 the message length is ``min_len``;
- otherwise the length is the field value plus the signed ``len_adjust``, and
  it is a framing error when the field value is 2^16 or more, or the length is
  below ``min_len`` or below 1;
- a message whose length runs past the payload end, or whose length field
  does, is a framing error on a UDP rule and a cut message on a TCP rule;
- on a framing error the rest of the packet is skipped and ``framing_err`` is
  counted once.

The type field selects the kind: the first valid ``type_map`` entry whose
``value`` equals the field value, taken as an unsigned number, gives it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Role
     - Messages
   * - feed
     - ``KindUpdate`` or ``KindSeqOnly`` as mapped. A type that is not mapped,
       or is mapped to another kind, gives ``KindSeqOnly`` and counts
       ``unmapped``.
   * - order
     - ``KindOrder``, ``KindAck`` or ``KindFill`` as mapped. Any other type is
       skipped and counts ``unmapped``.

``seq_per_packet`` = 1 replaces the sequence field by the packet sequence
plus the message index. The packet sequence is read at ``pkt_seq_offset``
bytes after the payload start with ``pkt_seq_width`` bytes and
``pkt_seq_big_endian``, and it must end before the first message starts. The
index counts every framed message of the packet from 0, skipped ones
included.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``kind``
     - as above
   * - ``port``
     - ``port`` of the frame's start record (4g for a frame of group g's 100G
       port)
   * - ``rule``
     - the answer's rule
   * - ``line_b``, ``session``
     - from the rule's action
   * - ``channel``
     - the low two bits of the channel field when ``channel_from_field`` is
       1, else the action's channel
   * - ``seq``, ``order_id``
     - the sequence and client order ID fields (64 bits, zero-extended)
   * - ``key``, ``step_cnt``
     - of the frame that holds the message's last byte
   * - ``ts``
     - time of the 4-byte column of the message's first byte: the word's
       ``ts``, plus the frame's ``upper_offset`` for lanes 4 to 7. For a
       message completed from a carry it is the column of the first new byte
       of the completing segment.
   * - ``stream_a/b/c``, ``_en``
     - from the rule's action

All events of a frame are written in message order. They become visible when
the verdict is good and the frame is not short (see Short frames). Otherwise they are removed and ``rollback`` counts the frame. The FIFO
holds ``Cfg.EventFifoDepth`` events, visible or not. An event that finds it
full is dropped and counts ``fifo_drop``, and the frame's later events may
still be kept once entries have been read out. ``messages`` counts every event
written, including those later rolled back.

The extractor decides a UDP message once its length field and its first 32
bytes are in, against the payload end of the IPv4 total length, so the event
of a message longer than 32 bytes can be written before the frame has ended.
A frame with a CRC error, an /E/ or a truncation counts ``messages``,
``unmapped`` and ``framing_err`` as a frame of the same bytes with a good
verdict would, and the front end counts it by its flag (``crc_err``,
``err_char`` or ``truncated``).

Short frames
~~~~~~~~~~~~

A UDP frame or TCP segment is short when its first FCS byte (the frame length
less 4) comes before the end of its IPv4 total length. Its payload then ends at the first
FCS byte, which is called the cut below. A frame can be short whatever its
verdict. A truncation or a control character other than /T/ can end it early,
and the IPv4 total length can claim more bytes than a frame with a good CRC
carries.

None of the events of a short frame becomes visible, also when its verdict is
good. The events already written are removed and ``rollback`` counts the frame
once. A short TCP segment is handled as a segment with a bad verdict: its
stream state stays as it was, no write-back is made, and ``tcp_retrans``,
``tcp_gap``, ``tcp_carry_drop`` and ``tcp_resync_fail`` are not counted. A
carry held for the stream therefore waits for the next segment, which is
normally the same bytes sent again. A short frame that fails a header check or
gets no usable rule is not extracted (see Headers), and a segment skipped
whole as a retransmission is not extracted either, so these yield no event and
are not rolled back.

A short frame is counted as if its IPv4 total length ended at the cut. The
messages that end at or before the cut count ``messages`` and ``unmapped``. In
a UDP frame a message or length field that the cut splits is a framing error.
In a TCP segment it is a cut message, which counts nothing. A message
that was decided before the end of the frame was known was checked against the
IPv4 total length instead, and it counts as in a whole frame even when it runs
past the cut. Whether that happened depends on when the flow table answered,
so the count is a range. Messages are framed in order from the payload start
against the IPv4 total length, and one that runs past the cut can have been
decided early only when its length field and its first 32 bytes (all of its
bytes when it is shorter) were delivered, the four bytes taken as FCS included.
A delivered length field that makes a framing error against the IPv4 total
length can likewise have been decided early.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Counter
     - Lowest count
     - Highest count
   * - ``messages``, ``unmapped``
     - as if the IPv4 total length ended at the cut
     - the lowest count plus that of every message past the cut that can have
       been decided early
   * - ``framing_err``
     - as if the IPv4 total length ended at the cut, or 0 when a message or
       framing error past the cut can have been decided early
     - as if the IPv4 total length ended at the cut, or 1 when a message or
       framing error past the cut can have been decided early

In a TCP segment the lowest ``framing_err`` count is always the one as if the
IPv4 total length ended at the cut. A message decided early that runs past the
cut leaves the position beyond the payload end, which counts the framing error
of the highest count.

For messages longer than four bytes with valid length fields, the count is
therefore exact when the cut falls on a message boundary, inside a length field,
or inside a message whose first 32 bytes were not all delivered. For example,
in a UDP frame a cut 42 bytes into a first message of 100 bytes counts 0 or 1 in ``messages``
and 0 or 1 in ``framing_err``, and a cut 17 bytes into a 60-byte message that
follows a 33-byte one counts exactly 1 in each.

TCP tracking
------------

The state of a TCP rule (``klt_tcp_state_t``) is read from the lookup answer
or, when this parser has committed a newer state of the same rule and
generation that the flow table may not show yet, from the parser's own copy.
S is the segment's sequence number, L its payload length from the IPv4 total
length, E the expected number, and comparisons are signed 32-bit differences.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Handling
   * - SYN
     - E becomes S + 1. A carry is dropped (``tcp_carry_drop``). Any payload
       is parsed in order from its first byte.
   * - state not valid
     - E becomes S and the payload is parsed in order from its first byte.
   * - L = 0
     - the state is unchanged
   * - S = E
     - in order: a carry is completed first
   * - S < E
     - ``tcp_retrans``. With S + L at or below E the segment is skipped and the
       state is unchanged. Otherwise the first E - S bytes are skipped and the
       rest is in order.
   * - S > E
     - ``tcp_gap``; a carry is dropped (``tcp_carry_drop``) and the segment is
       resynchronized
   * - after the segment
     - E becomes S + L (S + L + 1 with SYN), unless the segment was skipped

A resynchronized segment takes its first byte as the start of a message. It is
accepted only when every message is valid and the last one ends exactly at
the payload end. Otherwise its events are removed even with a good verdict,
``tcp_resync_fail`` is counted and the next in-order segment is resynchronized
as well. A framing error in a resynchronized segment counts only
``tcp_resync_fail``. After a framing error in an in-order segment the events
framed before it are kept, nothing more is counted, and the next in-order
segment is resynchronized.

A message cut at the payload end keeps its first min(32, bytes seen) bytes
and the number of bytes still to come. The next in-order segment completes it
and the event takes the fields from the joined bytes, so a field may straddle
the cut. A message longer than 32 bytes is completed by skipping the remaining
bytes, and a message may span any number of segments.

The state written back after a committed segment encodes this as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``valid``, ``expected``
     - 1 and E
   * - ``carry_valid``, ``carry_len``
     - 1 and the bytes held (1 to 32) for a cut message; 1 and 0 when the next
       segment must be resynchronized; 0 otherwise
   * - ``carry_remaining``
     - bytes of the cut message still to come, or 0 while its length field
       is incomplete
   * - ``carry_bytes``
     - the held bytes, first byte in bits 7:0, unused bytes 0

Every TCP segment whose verdict is good and whose frame was not dropped
writes back its state, changed or not, in frame order, with the rule and
generation of its answer. A segment with a bad verdict changes nothing, and
its counters ``tcp_retrans``, ``tcp_gap``, ``tcp_carry_drop`` and
``tcp_resync_fail`` are counted only for good segments.

The parser keeps the state it has written back for a rule until no lookup that
may have been answered without it is still waiting. It relies on the flow
table showing an accepted write-back to every lookup accepted more than 8
cycles later. ``tcp_stale_wb`` counts a segment whose answer carries a
generation other than that of the parser's copy of the same rule, which
means the rule was redefined. The copy of the rule of the last committed TCP
segment is always kept.

Rule change at an apply
-----------------------

A TCP rule that is redefined at an applying boundary with boundary key K has
two generations for a while (see the flow table's rule sets at an apply).
Every segment of the rule is handled with the state that its answer carries,
as follows.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Segment key
     - Handling
   * - before K
     - answered from the outgoing set with the outgoing generation and the
       state committed by the segments before it, carry included. The segment
       is tracked as in normal operation, so a message carried into it is
       completed and its event carries the outgoing rule's action. Its
       write-back carries the outgoing generation and is seen by later
       segments with keys before K.
   * - K or after
     - answered from the applied set with the new generation. The first such
       segment gets a state with ``valid`` = 0 and is handled as "state not
       valid" above, so any carry of the outgoing generation is lost and
       the segment is parsed from its first payload byte. When the last TCP
       segment that the parser committed before it was of the same rule, it
       counts ``tcp_stale_wb`` once.

When the new definition names the same port, every segment of the session
with a key before K is handled before its first segment at or after K,
because one parser handles the session and its frames in key order.

Watermark
---------

``watermark_o`` is the oldest of these keys:

- the key of the oldest frame of the parser that is not yet committed or
  rolled back;
- the key of the oldest committed frame whose events have not all reached the
  FIFO output stage;
- the floor, ``tb_i.tap`` of the previous cycle less 2 x ``Cfg.FePipeDepth``
  + 2 columns (98 in the shipped configurations), which covers frames still in
  the 25G front end;
- ``deal_wm_i.key``, in the cycles in which ``deal_wm_i.hold`` is 1.

The watermark never decreases and is updated three cycles after its inputs
change, the dealer's key included. It passes the key of a committed frame at
most three cycles after the frame's last event is first visible at ``ev_o``,
as the merger requires. In the first two cycles after reset it is set to the
floor. A key older than the watermark, such as the dealer's key in the first
cycles of 100G mode, holds it where it is until the key passes it.

The parser's own first term covers a frame from the cycle after its ``sof``
word. In 100G mode the dealer must therefore keep, while ``hold`` is 1,
``deal_wm_i.key`` at or before the key of every frame that it has still to
present to this parser, including the one whose ``sof`` word it is presenting,
and of the frame whose ``sof`` word it presented in the previous cycle. It must
also keep it at or before the key of any frame of the group that it has not yet
dealt, and of frames still in the wide front end. The keys of the frames
presented to one parser must not decrease. In 25G mode ``hold`` is 0 and the
watermark is that of the 25G parser.

Busy and level
--------------

``busy_o`` is high in a cycle when the parser holds a frame whose ``sof`` word
was presented in an earlier cycle and that is not yet committed or rolled
back, including a frame whose decision has been made and whose events are
still being removed or released to the FIFO, or when a TCP write-back is
offered and not yet accepted. It is low otherwise. A committed TCP segment
offers its write-back from the cycle after its commit, and the frame counts up
to and including the commit cycle, so ``busy_o`` stays high from the cycle after the
``sof`` word until the write-back is accepted. In the ``sof`` word's own cycle
the front end or the dealer that presents it is busy. A frame dropped on arrival
does not count, and neither do committed events that wait in the event FIFO.
The dealer takes a new group mode only while the four parsers of the group are
not busy. ``busy_o`` is a function of registers.

``level_o`` is the number of payload buffer words that the parser holds, the
count that its own overflow check uses. A word is counted from the cycle after
it is presented until its frame is committed or rolled back, and the output is
registered, so ``level_o`` in cycle c counts every word presented up to cycle
c - 2 and may miss those of cycles c - 1 and c. It never exceeds
``Cfg.PayloadBufDepth``, and it is 0 from the second cycle in which
``busy_o`` is low. The dealer places frames by it (see the dealer section and
the event merger's 100G ports).

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Increment
   * - ``non_ip``, ``ip_bad_cksum``, ``ip_fragment``, ``non_udp_tcp``
     - one per ignored frame, see Headers
   * - ``no_rule``
     - one per answer without a usable rule
   * - ``messages``
     - one per event written, also when the full FIFO drops it
   * - ``framing_err``
     - one per packet with a framing error, any verdict, except in a
       resynchronized segment
   * - ``unmapped``
     - one per message with an unmapped type, any verdict
   * - ``fifo_drop``
     - one per event dropped at a full FIFO and one per frame dropped on
       arrival, also when both fall in one cycle
   * - ``rollback``
     - one per extracted frame with a bad verdict, and one per short frame
       with a good verdict
   * - ``tcp_retrans``, ``tcp_gap``, ``tcp_carry_drop``, ``tcp_resync_fail``
     - one per committed segment, see TCP tracking
   * - ``tcp_stale_wb``
     - one per TCP segment whose answer shows a newer generation

Performance
-----------

The extractor decides one message per cycle from a 48-byte window that takes
one 8-byte word per cycle. The messages of a frame that are 8 bytes or shorter
are therefore written on consecutive cycles, one per cycle (``messages``
increments in every cycle from the frame's first message to its last), and the
FIFO output, one event per cycle, is the only rate limit. A frame occupies the
extractor for about 8 cycles plus one per message beyond the words it reads,
and one-message 64-byte frames every 10.5 cycles are sustained, as are those
that the dealer presents in 100G mode every 10 cycles (8 words and two idle
cycles), and frames one idle cycle apart, with the verdict anywhere from one
cycle after the last word to the next frame's first word. When a frame
turns out to end before its IPv4 total length while its messages are decided,
the decisions pause for up to two cycles. Results of the unit testbench:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Result
   * - 1,458-byte segment of 243 six-byte messages, event output
     - 1.00 events per cycle
   * - 30 frames of 40 six-byte messages, then 12 of 100 one-byte messages,
       back to back, ``messages`` increments
     - every frame on consecutive cycles, 0.854 per cycle over the run, at
       most 10 cycles between frames
   * - one-message 64-byte frames, last word in to event visible (flow
       table answering 2 to 7 cycles after a request that is accepted with
       probability 0.75)
     - mean 23.0, max 30 cycles (seed 1)
   * - 600 one-message 64-byte frames every 10 cycles as the dealer presents
       them, verdict 1 to 2 cycles after the last word, or in the next first
       word's cycle (flow table as above)
     - no drop, 600 events, last word to event visible mean 23.7, max 30
       cycles (seed 1)
   * - 60 frames of 1,522 bytes (41 messages of 36 bytes) one idle cycle
       apart, then 300 one-message frames of 72 bytes every 10 cycles
     - no drop, every event
   * - 120 frames of 3 to 246 six-byte messages, each presented only when
       ``level_o`` shows room for it
     - first word to first event visible at most 766 cycles, watermark at
       most 693 cycles behind the tap time after four cycles without an
       event (seed 1)
   * - 80 backed-up frames each of M = 3, 4, 6, 7, 8, 20 and 246 six-byte
       messages
     - 11.0, 13.0, 16.1, 17.1, 18.1, 30.2 and 259.1 cycles per frame, at most
       1.552 cycles per word (M = 7, 88 bytes)

A 1,522-byte frame of six-byte messages carries up to 250 events, and none of
them is visible before the frame's verdict, so the full configuration holds 256
events per port. The reduced configuration used for layout keeps 64, and a frame
with more than 64 messages loses the excess there.
