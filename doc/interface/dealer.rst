Frame dealer
============

Each port group (ports 4g to 4g+3) has one frame dealer between its front ends
and its four parsers. In 25G mode the dealer connects each lane front end to
its own parser. In 100G mode it takes the frames of the group's wide front end,
which arrive at up to 32 bytes per cycle, and deals each frame whole to one of
the four parsers. Each parser then sees its share of the frames in the 25G
front-end format, one 8-byte word per cycle, so the parser needs no change for
100G traffic.

A TCP segment goes to the parser given by a hash of its IPv4 addresses and TCP
ports, so every segment of a session is handled in order by one parser. Every
other frame goes to the parser with the lowest held figure among those it fits
(see Free space and placement). The frames of each
parser wait in a buffer of ``Cfg.DealBufBytes`` until the parser takes them. A
frame that cannot be placed is dropped whole and counted.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Description
   * - ``tb_i``
     - in
     - time base outputs, of which ``tap`` is used
   * - ``cfg_i``
     - in
     - settings of port 4g, of which ``max_len`` is used
   * - ``mode_req_i``
     - in
     - requested mode of the group, 0 for 25G and 1 for 100G
   * - ``mode_o``
     - out
     - mode in effect, a register
   * - ``fe_word_valid_i[i]``, ``fe_word_i[i]``, ``fe_start_i[i]``,
       ``fe_verdict_valid_i[i]``, ``fe_verdict_i[i]``
     - in
     - frame outputs of the front end of port 4g+i
   * - ``fe_busy_i[i]``
     - in
     - port 4g+i's front end holds a frame
   * - ``wide_blocks_i``
     - in
     - blocks of the wide front end (``klt_fwide_t``), block i from lane i
   * - ``wide_start_i``
     - in
     - start record of the frame whose ``sof`` block is in the same cycle
   * - ``wide_verdict_valid_i[1:0]``, ``wide_verdict_i[1:0]``
     - in
     - up to two verdicts per cycle, slot 0 for the earlier frame
   * - ``wide_busy_i``
     - in
     - the wide front end holds a frame
   * - ``word_valid_o[i]``, ``word_o[i]``, ``start_o[i]``,
       ``verdict_valid_o[i]``, ``verdict_o[i]``
     - out
     - frame inputs of parser 4g+i, in the front-end format
   * - ``wm_o[i]``
     - out
     - watermark hint of parser 4g+i (``klt_deal_wm_t``)
   * - ``parser_busy_i[i]``
     - in
     - parser 4g+i holds a frame or a TCP write-back
   * - ``parser_level_i[i]``
     - in
     - payload-buffer words that parser 4g+i holds (its ``level_o``)
   * - ``cnt_o``
     - out
     - counter increments (``klt_deal_cnt_t``), each valid for one cycle

Cycle numbers below are those of the dealer's own ports. A block, start record
or verdict "arrives" in the cycle in which it is present at the wide inputs.

Modes
-----

``mode_o`` is 0 after reset. It takes the value of ``mode_req_i`` at the end of
a cycle in which the two differ and all of these are low in that cycle:
``fe_busy_i``, ``wide_busy_i``, ``parser_busy_i`` and the dealer's own busy
state. The dealer is busy from the cycle after a ``sof`` block arrives until the
cycle in which that frame's verdict is presented to its parser or, for a dropped
frame, discarded.

In 25G mode (``mode_o`` = 0) ``word_valid_o``, ``word_o``, ``start_o``,
``verdict_valid_o`` and ``verdict_o`` of parser i equal the inputs of front end
i in the same cycle, through a multiplexer with no register. ``wm_o[i].hold``
is 0, ``cnt_o`` is zero and the wide inputs are ignored.

In 100G mode (``mode_o`` = 1) the lane front-end inputs are ignored, every
parser output comes from a register of the dealer, and ``wm_o[i].hold`` is 1.

The top routes the group's lanes by ``mode_o``. A frame whose /S/ is presented
on the lanes in the cycle at whose end ``mode_o`` changes is lost, because the
new side never sees its /S/ and the old side sees idle from the next cycle on.
At a change to 100G the old side is a 25G front end, which sees a frame with
no byte. At a change to 25G the old side is the wide front end. With /S/ in
lane 3 it also sees a frame with no byte. With /S/ in lane 0, 1 or 2 it takes
the lanes after the /S/ lane as 24, 16 or 8 frame bytes and ends the frame at
the idle in the next word, so port 4g counts a runt with ``err_char``, as the
100G front end section sets out, and the dealer ignores its blocks and
verdict. Either way no parser sees the frame. Frames whose /S/ comes in a
later cycle are received by the new side. Because the switch waits for every
front end, dealer buffer and parser to be idle, no frame that started earlier
is cut by it.

Wide input
----------

The dealer relies on the wide front end for the following. Each frame delivers
its blocks in consecutive lanes and cycles, from the ``sof`` block to the
``eof`` block, with no invalid lane in between. At most one ``sof`` block
arrives per cycle. Every frame with a ``sof`` block gets exactly one verdict,
in frame order, at most 12 cycles after its ``eof`` block. A frame's ``sof``
block arrives at most 49 cycles after its /S/ was presented, and the front end
takes ``max_len`` for a frame no earlier than 29 cycles before the frame's
``sof`` block. The wide front end's own figures (first block 5 or 6 cycles
after /S/, verdict one cycle after the last block, ``max_len`` taken in cycle
S + 2) are well inside these bounds.

Assertions at the wide input check each of these rules that the dealer's ports
show: the framing of the blocks, one ``sof`` block per cycle, every verdict
after its frame's ``eof`` block and within 12 cycles of it, the ``sof`` block
no more than 98 columns behind the tap time (the frame's key is the tap time
of its /S/ column) and frame keys that never decrease within one spell of 100G
mode. Which frame a verdict belongs to and when ``max_len`` was taken are not
visible at the ports.

Decision
--------

A frame whose ``sof`` block arrives in cycle s is decided in cycle s + 5 from
its first 88 bytes (words 0 to 10), which arrive in cycles s to s + 3 at the
latest. Bytes that the frame does not deliver, because its ``eof`` block comes
first, are absent. Byte offsets count from the first byte of the destination
MAC address, and a field of several bytes is taken with its first byte as the
most significant.

A frame is a *TCP segment with its ports present* when all of these hold:

- The EtherType at byte 12 is 0x0800, or it is a VLAN tag (0x8100 or 0x88A8)
  and the one at byte 16 is 0x0800, or bytes 12 and 16 both hold a VLAN tag and
  the one at byte 20 is 0x0800. This gives the IPv4 header start E of 14, 18
  or 22. A third tag is not skipped.
- Byte E has version 4 in its upper four bits and an IHL of 5 or more in its
  lower four bits.
- The MF flag (bit 5 of byte E+6) is 0 and the fragment offset (bits 4 to 0 of
  byte E+6 and byte E+7) is 0.
- The protocol (byte E+9) is 6.
- Every byte from 0 to T+3 is delivered, where T = E + 4 x IHL is the first
  byte of the TCP ports.

T lies between 34 and 82 and T + 3 within the first 86 bytes, so every IHL
with up to two tags is covered. A fragment, and a segment that ends before its
ports, is dealt as a frame that is not a TCP segment. The IPv4 header checksum
is not checked.

Hash
----

For a TCP segment with its ports present, the source address s (bytes E+12 to
E+15), the destination address d (bytes E+16 to E+19), the source port p
(bytes T and T+1) and the destination port q (bytes T+2 and T+3) give the
parser index h:

.. code-block:: text

   h[k] = XOR over j = 0..15 of ( s[2j+k] ^ d[2j+k] )
        ^ XOR over j = 0..7  of ( p[2j+k] ^ q[2j+k] )      for k = 0, 1

Sessions between one pair of hosts that differ in a port are spread over the
parsers, and both directions of a session give the same h. The frame can be
placed on parser h only.

Free space and placement
------------------------

The reservation R of a frame decided in cycle d is floor(M / 8) + 1 words,
where M is the largest ``cfg_i.max_len`` presented in cycles d - 34 to d - 3.
R covers ``max_len`` rounded up to whole words and, when ``max_len`` is a
multiple of 8, the extra word of a frame that the front end cuts. The history
of ``max_len`` is set to 16,383 by reset, so frames decided in the first 34
cycles after reset get R = 2,048 and are dropped.

For parser i in cycle d, counting only frames placed on parser i in cycles
before d, each by its word count once its ``eof`` block has arrived (in cycle
d - 1 or earlier) and by its R before that:

- The *used* figure is the sum of those counts less the words presented to
  parser i before cycle d + 3. The free space is ``Cfg.DealBufBytes`` / 8 (512
  or 256 words) less the used figure.
- The *wait* figure is the same sum less the words presented to parser i
  before cycle d. It differs from the used figure only by the words whose read
  has started and that are not yet presented (at most three).
- The *slot* figure is the number of those frames whose verdict is presented
  in cycle d or later.
- The *held* figure is the number of words written into parser i's buffer
  before cycle d (blocks that arrived in cycle d - 7 or earlier) whose read
  has not started before cycle d.

Frames arrive one after another, so every frame placed before cycle d has
delivered its ``eof`` block by cycle d - 5, and the figures count the words of
earlier frames exactly. R stands only for the frame being decided.

A frame fits parser i when, in cycle d, parser i's free space is at least R,
parser i's wait figure plus ``parser_level_i[i]`` of cycle d plus R is at most
``Cfg.PayloadBufDepth`` - 2 (510 words, the wait limit) and parser i's slot
figure is below ``Cfg.PayloadBufDepth`` / 8 (64 frames, the shortest frames that the
wait limit admits). A frame that is a TCP segment with its ports present is
placed on parser h if it fits parser h, and is dropped otherwise, so the
segments of one session are never reordered. Any other frame is placed on the
parser with the lowest held figure in cycle d among the parsers it fits, the
lowest index on a tie, and is dropped only when it fits no parser.

The wait limit bounds the words of a frame and of everything ahead of it, in
the dealer buffer and in the parser's payload buffer together, by the size of
the payload buffer. The parser's payload buffer therefore never overflows
with a frame from the dealer, and the time from a frame's key to its commit
stays within the merger's skew (see the event merger's section). The parser's
level can miss the words presented in its last two cycles, which the two words
kept back cover. The limit is one constant of the dealer.

A dropped frame delivers nothing to any parser, and its verdict is discarded.
A placed frame is delivered whole. Its reservation of R words holds from its
decision until its ``eof`` block arrives, and its word count counts from then
on, so the unused part is returned with the ``eof`` block. A frame whose word
count exceeds its R breaks the wide input rules above. The assertions flag it
and the buffer contents are then undefined.

Delivery to the parsers
-----------------------

Every block is written into its parser's buffer six cycles after it arrives,
in its own word with its ``sof``, ``eof``, ``nbytes``, data and ``ts``
unchanged. Parser i's reader starts at most one word per cycle and presents it
at ``word_o[i]`` three cycles later with ``word_valid_o[i]`` = 1, in buffer
order. Every frame is therefore presented in its arrival order among the
frames of parser i, whole and unchanged, with its words in consecutive cycles.

The reader starts the first word of a frame in cycle t when all of these
hold:

- The word was written before cycle t.
- The previous frame's ``eof`` word was started in cycle t - 2 or earlier, so
  frames to one parser are separated by at least one idle cycle.
- The previous frame's ``sof`` word was started in cycle t - 10 or earlier.
- The previous frame's verdict was paired (below) before cycle t.

A frame's ``sof`` word is thus presented no earlier than cycle s + 10. Words
after the ``sof`` word are started in consecutive cycles. ``start_o[i]`` takes
the frame's start record, exactly as it arrived with the ``sof`` block, in the
cycle of the ``sof`` word, and holds it until the next ``sof`` word of parser i.

Verdicts are paired with frames in order. The n-th verdict to arrive (slot 0
before slot 1 within a cycle) belongs to the n-th frame decided. Pairing takes
one verdict per cycle. The n-th verdict is paired in cycle max(v + 1, d + 1,
p + 1), where v is its arrival cycle, d the frame's decision cycle and p the
pairing cycle of the (n-1)-th verdict. The verdict of a dropped frame is then
discarded. The verdicts of parser i are presented unchanged at
``verdict_o[i]`` with ``verdict_valid_o[i]`` = 1, in frame order and at most
one per cycle, each in cycle max(e + 1, p + 2, q + 1), where e is the cycle of
the frame's ``eof`` word and q the cycle of the verdict of the frame before it
on parser i. This is no later than the next ``sof`` word of parser i.

Watermark hint
--------------

In 100G mode ``wm_o[i].key`` in cycle t is the oldest (by signed 32-bit
difference) of:

- ``tb_i.tap`` of cycle t - 3 less 98 columns (2 x ``Cfg.FePipeDepth`` + 2),
  which covers every frame whose ``sof`` block has not yet arrived
- the key of every frame whose ``sof`` block arrived in cycles t - 9 to t - 4,
  placed, dropped or not yet decided
- the key of every frame placed on parser i with its ``sof`` block in cycle
  t - 8 or earlier whose ``sof`` word is presented in cycle t - 1 or later

The hint therefore stays at or before the key of every frame that can still
reach parser i and that the parser does not yet hold, up to and including the
cycle after its ``sof`` word. The same figure is computed in 25G mode, where
``hold`` = 0 and the parser ignores it. In the first three cycles after reset
the key is 0.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Increment
   * - ``dealt[i]``
     - one per frame placed on parser i, in the cycle after its decision
   * - ``drop``
     - one per frame that the dealer drops whole, for any of the three reasons
       (free space below R, over the wait limit, no free slot), in the cycle
       after its decision

Limits and rates
----------------

A parser takes a frame of n words in at least max(n + 1, 10) cycles, which
is the rate of one 25G port. A TCP session, and all the sessions that hash to
one parser, therefore get at most one 25G port's rate, a quarter of the 100G
line rate. Traffic beyond it fills that parser's queue up to the wait limit,
and further segments for it are then dropped whole and counted. A frame that
is not a TCP segment and does not fit that parser is placed on another parser
that it fits. One that fits it can still be placed there, where it waits behind
that parser's backlog and takes room that a later segment of a session within
its rate then lacks.

Four parsers together take more than the line rate of every frame length from
64 bytes. A parser takes a frame of L bytes in max(ceil(L / 8) + 1, 10)
cycles, and its quarter of the wire brings one every (L + 20) / 8 cycles.

The placement rule bounds ``max_len``. Every frame is dropped when R exceeds
the dealer buffer or the wait limit, that is from ``max_len`` of 4,096 at full
size (2,048 at the reduced size) and from 4,080 for the wait limit. Short
frames at line rate also need R plus the parser's working level (about 30 words
for one-message frames) within the wait limit, and long frames at line rate
need R of at most half the dealer buffer, that is ``max_len`` of at most 2,047
at full size and 1,023 at the reduced size.

A frame's ``sof`` word reaches its parser ten cycles after the ``sof`` block
arrives when its parser is idle, and each later word one cycle after the one
before it.

Storage
-------

Each parser's buffer holds ``Cfg.DealBufBytes`` / 8 words (512 at full size,
256 at the reduced size) in four banks interleaved by word address, so the up
to four blocks of a cycle that go to one buffer always fall into different
banks. A bank is a ``klt_ram_1r1w`` of ``Cfg.DealBufBytes`` / 32 entries of 150
bits (data, ``ts``, ``sof``, ``eof`` and ``nbytes``) with a read latency of two
cycles. The buffer is a ring, written in frame order and read one word per
cycle. A flag per word marks ``eof`` words for the reader. The start records
of up to 64 frames per parser wait in a register-file FIFO and their verdicts
in a flop FIFO.

Reset
-----

``rst_ni`` clears every frame, pointer, queue and counter of the dealer and sets
``mode_o`` to 25G. Frames that have arrived and not been presented whole are
lost. During reset and after it, until the mode changes again, the parser
outputs equal the lane front-end inputs, whose front ends are reset with the
dealer. A frame whose blocks arrive in 100G mode without a ``sof`` block before
them is ignored up to its ``eof`` block.

Verification
------------

The dealer testbench drives the lane and wide inputs of one dealer and checks
every output in every cycle against a reference written from this section:
the parser outputs, the start records and verdicts, the watermark hint, the
counters and the mode. Wide frames carry Ethernet, VLAN, IPv4, TCP and UDP
headers with options, fragments and runts, and their keys lie 90 columns
behind the tap time, so the hint's floor and frame terms both decide. The
parser level is modelled as the words a parser holds until 20 cycles after a
frame's last word. Each test runs with assertions on and a fixed seed, under
both simulators, at full size unless named reduced.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - passthrough
     - 25G mode with random lane inputs, busy inputs and wide inputs. Every
       output equals its lane input in every cycle, also after a change within
       the cycle.
   * - mixed
     - 1,500 frames of TCP sessions (eight between one host pair, four with
       12 bytes of IPv4 options, four with two VLAN tags and 4 bytes of
       options), UDP, other EtherTypes, VLAN tags, IPv4 options, fragments and
       runts. Every session
       stays on one parser, and the eight sessions of one host pair reach at
       least three parsers (all four in the run).
   * - b2b64, long1522
     - 64-byte and 1,522-byte frames at line rate, no drop
   * - long
     - 1,500 frames of 64 to 1,522 bytes at line rate, no drop (reduced size:
       64 to 1,016 bytes with ``max_len`` 1,016)
   * - burst
     - three 1,518-byte frames then 60 of 64 bytes, 20 times at line rate, no
       drop
   * - alternate
     - 1,518-byte and 64-byte frames in turn at line rate, no drop
   * - overflow
     - ``max_len`` 200 bytes below the buffer, whole frames dropped and counted
   * - wait_limit
     - one TCP session at the line rate, drops at its parser only
   * - parser_level
     - parser levels of 300 to 520 words at random times, drops counted
   * - verdicts
     - frames of 1 to 16 bytes with two frame ends in one cycle, verdicts 1, 3
       and 12 cycles after the last block
   * - max_len
     - ``max_len`` lowered while a frame arrives, the reservation taken from
       its history
   * - mode
     - both directions, six times, with random busy inputs and frames in
       flight at the request
   * - reset
     - five resets in 100G traffic, the mode taken again after each, frames in
       the first 34 cycles dropped
   * - fill
     - frames of exactly R words, one at a time, with R of the buffer size,
       of the wait limit, one word below the wait limit and one word over
       each, for a UDP frame and a TCP segment, placed or dropped by the
       placement rule
   * - long_short
     - ``max_len`` 2,040 (R = 256), twelve pairs of a 2,036-byte UDP frame
       and a 66-byte UDP frame whose ``sof`` block follows 215 to 292 cycles
       later in steps of 7, at both sizes: every frame placed, no drop, and at
       least one short frame placed elsewhere because the parser with the
       lowest held figure refuses it on the wait limit
   * - spill
     - the parser with the lowest held figure refusing a frame on the wait
       limit, on frame slots (64 one-word frames waiting), on free space and in
       a tie, then a frame that every parser refuses and a TCP segment whose
       parser h refuses, at both sizes: each frame placed on the parser stated
       by the placement rule, or dropped whole and counted once
