Event merger
============

The event merger takes the committed events of the eight parsers and releases
them as one stream in key order, at most one per cycle. A port's watermark
tells the merger the smallest key that the port can still commit, so an event
is released only when no port can still produce an event that belongs before
it. The boundary token of the time base is ordered with the events by its key,
so every event is released either before or after it. Downstream units apply no
backpressure.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Signal
     - Dir
     - Description
   * - ``ev_valid_i[p]``, ``ev_i[p]``
     - in
     - head of port p's event FIFO (``klt_event_t``), first word visible
   * - ``ev_ready_o[p]``
     - out
     - pops the head of port p's FIFO when ``ev_valid_i[p]`` is also high
   * - ``watermark_i[p]``
     - in
     - smallest key that port p can still commit
   * - ``tb_i``
     - in
     - ``tap`` (tap time), ``boundary`` (one-cycle pulse) and ``token``
   * - ``out_valid_o``, ``out_o``
     - out
     - released event or token (``klt_merged_t``)
   * - ``cnt_o``
     - out
     - counter increments, valid in one cycle each

Order
-----

Keys are compared modulo 2^32. Key a is before key b when the signed 32-bit
difference a - b is negative, so every key in use must lie within 2^31 columns
of the others. Items are released in this order:

1. smaller key first;
2. on equal keys, the boundary token first, then events by ascending port
   number;
3. events of one port in FIFO order.

Each port may hold up to two events taken from its FIFO, and only the first of
them competes. An event of port q with key k is released when it is the first
of all held events and of a held token, and when for every other port p that
holds no event and is not left out (see `Skew and late events`_), k is before
the watermark ``W[p]``. A token with key K needs K equal to or before
``W[p]`` instead, because events with a key equal to the boundary key belong
to the new interval. ``W[p]`` is ``watermark_i[p]`` as sampled in the previous
cycle.

The parsers must keep this contract, on which the order depends:

- the keys of one port never decrease;
- ``watermark_i[p]`` never decreases;
- ``watermark_i[p]`` never passes the key of an event of port p that is not yet
  visible at ``ev_i[p]``, so an event becomes visible no later than the cycle
  in which the watermark moves past its key;
- ``watermark_i[p]`` shows the departure of the last visible event of a frame
  from the parser's event queue at most three cycles after the event is first
  visible at ``ev_i[p]``.

Released items
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``token``
     - 1 for the boundary token
   * - ``apply``
     - the token's ``apply`` flag, 0 for events
   * - ``late``
     - 1 for an event released out of order (see `Skew and late events`_)
   * - ``interval``
     - for the token, its own interval number; for an event, the interval of
       the last released token (0 until the first token after reset)
   * - ``msg_idx``
     - number of events released since reset before this one, modulo 2^32;
       a token carries the index of the next event and does not advance it
   * - ``event_data``
     - the event as it came from the FIFO; for the token, ``kind`` is
       ``KindToken``, ``key`` is the boundary key, ``ts`` the boundary time and
       every other field is 0

An event with a key before the boundary key is therefore released before the
token and carries the old interval. An event with a key equal to or after the
boundary key is released after it and carries the new interval, unless it is
late.

The token is captured in the cycle of ``tb_i.boundary`` and held until
released. Only one token is held. Boundaries come at least
``Cfg.MinBoundaryCycles`` cycles apart, far longer than any release delay, so a
second boundary never arrives while a token is held.

Skew and late events
--------------------

A port is left out of the release rule when both of these hold:

- ``tb_i.tap - watermark_i[p]``, taken modulo 2^32 and sampled two cycles
  earlier, is positive and greater than 2 x ``Cfg.MergerSkewCycles`` columns
  (2,048 at both shipped sizes);
- the port has held no event in the current cycle and the three cycles
  before it.

This keeps a port that is stuck on one frame from stalling the others. A port
that holds an event is never left out, because its held event takes part in
the order. The second condition is needed because a port's watermark reaches
the merger several cycles after the port's last held event has gone. Without
it, a port that has just released an old frame would be left out on its stale
watermark.

The merger keeps the last released key L and the port rank of that release.
An event at the head of a port is late when its key is before L, or equal to L
while a higher port has released an event with that key. A late event is
released at once, ahead of the in-order choice, with ``late`` = 1. Several late
heads go lowest port first. A late event does not change L and carries the
interval current at its release.

L is also raised each cycle to the floor, the first of these keys: the held
event of every port that holds one, and ``W[p]`` of every port that holds none
and is not left out. The floor is computed over four cycles from older values,
so it never passes a key that is still to be released in order. It is not
raised past the key of a held token. This keeps L within the comparison window
when no event arrives for longer than 2^31 columns.

Long frames
-----------

A frame of many short messages is a burst above the pipeline's rate of one
event per cycle. The parser extracts one message per cycle, and the frame's
events become visible together at its commit. Until the last of them has been
released, every event of the other ports with a later key waits in its own
event queue. The figures below are for the full configuration, with the frame
on one port and 64-byte one-message frames back to back on the other seven.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Quantity
     - Value
   * - wire time of a 1,522-byte frame (FCS included) with preamble and gap
     - 1,542 bytes at 8 bytes per cycle, 193 cycles
   * - six-byte messages in it (IPv4 and UDP without options, no VLAN tag)
     - M = 1,476 / 6 = 246
   * - extraction, one message per cycle after the header and lookup
     - commit at t_c, about 280 cycles after the frame's key
   * - release of the frame, 255 events per 256 cycles
     - last event at H = t_c + M, about 530 cycles after the key
   * - load of the other seven ports
     - 7 / 10.5 = 2/3 event per cycle
   * - events held per short-frame port at H
     - H / 10.5, about 51 (about 45 of them still in the event RAM)
   * - backlog of the seven ports at H
     - 7 x 51, about 355 events
   * - drain rate against the other ports' load
     - 255/256 - 2/3 = 0.33 event per cycle, so about 1,070 cycles
   * - recovery time R from the frame's key to an empty backlog
     - about 1,600 cycles (4.1 us)

The event-queue testbench, whose parser model commits such a frame about 270
cycles after its key, measures its last release 517 cycles after the key
(``make test``, test ``merger_evq_envelope``).

The port of the long frame can carry the same short frames before and after
it. The frames that follow it reach the parser from about 200 cycles after its
key, one every 10.5 cycles, and wait for its commit, because a port's frames
commit in order. Each of them holds a frame descriptor of the parser, so the
port needs 1 + (t_c - 200) / 10.5, about 10 descriptors. Their events add about
32 to the backlog at H, and the drain rate falls to 255/256 - 8/10.5 = 0.23
event per cycle, so R grows to about 2,200 cycles.

A second long frame does not need an empty backlog at its key. Until it
commits, no event with a later key can be released, so the merger spends that
time on the older backlog. The next long frame on any port can therefore start
R - t_c after the key of the previous one, about 1,320 cycles after it with the
other seven ports loaded and about 1,900 cycles after it with all eight loaded.

The block therefore takes one such frame on one port, and another one on any
port once R - t_c has passed, with nothing lost, no late event and no skew
exclusion. The queues are sized for it:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Resource
     - Needed
     - Full
     - Reduced
   * - event RAM per port (``Cfg.EventFifoDepth``)
     - M = 246 on the long port, 51 on the others
     - 256
     - 64
   * - frames in transit per port (``EventFifoDepth`` / 4)
     - 45
     - 64
     - 16
   * - frames in flight per port (parser descriptors)
     - about 10 on the long port
     - 16
     - 16
   * - skew (``Cfg.MergerSkewCycles``)
     - t_c, about 280 cycles, without a held event
     - 1,024
     - 1,024

While a port waits for its own frame to commit, its watermark stays at the
frame's key and it holds no event, so the skew must cover t_c. Once the frame
is visible, the port holds events until its last one has gone, so the
release time does not count against the skew. The skew is set well above t_c
so that overload, below, never leaves a port out either.

In the reduced configuration the event RAM holds 64 events, so a frame with
more than 64 messages loses the rest to event-queue drops.

A committed frame whose events have not all been moved from the event RAM to
the queue's output holds the port's watermark at its key. The event queue
tracks ``EventFifoDepth`` / 4 such frames. Further frames share one spare
entry that keeps the key of the oldest of them, which only holds the
watermark lower for a while. The port shows events throughout, so the spare
entry does not delay any release.

Overload
--------

Long frames more often than once per R, on one or several ports, are a legal
input. They are handled as follows:

- The merger never drops an event and never releases one late. Every port's
  oldest unfinished frame stays younger than the skew, because the parser
  extracts without waiting for the merger, and its payload buffer
  (``Cfg.PayloadBufDepth`` = 512 words) holds at most 4,096 bytes, that is
  about 700 cycles of six-byte messages.
- An event written to a parser's event queue while it holds
  ``Cfg.EventFifoDepth`` events is dropped there. It counts one in that port's
  FIFO drops counter (index 128 + 16 n + 8). Events of one port that are kept
  leave in their order.
- A frame whose words do not all fit the payload buffer, or that arrives
  while sixteen frames of the port are in flight, yields no events and counts
  one in the same FIFO drops counter.

For each port n, over a run whose frames all have a good CRC and in which the
port's ``rollback`` counter stays zero, the messages are accounted for as
follows, where
``messages`` and ``fifo drops`` are the parser's counters, ``released`` is the
number of records of port n and ``frame drops`` is the number of frames
dropped whole:

- ``released`` = ``messages`` - event drops;
- ``fifo drops`` = event drops + frame drops;
- messages sent = ``messages`` + the messages of the frames dropped whole.

A port whose messages are shorter than six bytes can hold a frame unfinished
for longer than the skew. It is then left out and its later events are
released late, and counted in the late events counter (index 256).

100G ports
----------

The merger is the same in 100G mode. The four parsers of a 100G group commit
the port's frames into four event queues, which the merger orders by key like
those of any four ports, and frames of one port never share a key. Events keep
the port number 4g. What changes is how long a frame can take from its key to
its commit, because a 100G frame can wait in the dealer's buffer for its parser
and then in the parser's payload buffer. The skew stays at 2 x
``Cfg.MergerSkewCycles`` = 2,048 columns (1,024 cycles), which the 25G ports
rely on, and the dealer keeps both waits together within it.

A parser is left out when its watermark lags the tap time by more than 1,024
cycles while it holds no event, and its later events can then be released
late. The watermark follows its inputs three cycles later and the merger
samples it two cycles early, so every frame must have its first event held by
the merger within 1,019 cycles of its key.

The dealer places a frame for parser i only while the words queued for i in its
buffer, the parser's payload level (``level_o``) and the new frame's own
reservation add up to at most ``Cfg.PayloadBufDepth`` - 2 (510 words), and
otherwise places it on another parser or drops it (see the dealer section,
Free space and placement). The level misses at most
the words of the last two cycles, so at the decision everything that the frame
waits for, itself included, is at most 512 words of parser i's frames. The parser works
through them at one message per cycle with 10 to 13 cycles between frames, or
at one word per cycle for longer messages. The slowest work per word comes with
six-byte messages, the shortest for which the skew covers the 25G ports (see
`Overload`_). The parser's unit testbench measures the most per word for
88-byte frames of seven such messages, 17.1 cycles for 11 words (test
``parser_msg_cost``). With 1.56 cycles per word the longest time from the key
to the first event held is as follows.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Part
     - Cycles
   * - /S/ to the frame's first block at the dealer (wide front end, 5 cycles,
       6 when /S/ is in lane 3)
     - 6
   * - first block to the first word presented to a parser with nothing
       queued (dealer, decision and read included)
     - 10
   * - header, lookup and first message of the first frame (38 measured with
       the testbench's flow table, plus arbitration)
     - 40
   * - work of 512 words at 1.56 cycles per word
     - 799
   * - last message to the first event held by the merger
     - 10
   * - total
     - 865

This leaves 154 cycles of the 1,019. The per-word figure also covers the
overhead of many frames. The 512 words hold at most 64 frames of 64 bytes, the
shortest frames that carry a message, and 64 such frames of three six-byte
messages take 64 x 11.0 = 706 cycles. The dealer presents frames at one word per
cycle with at least one idle cycle between them and first words at least 10
cycles apart, at most 1.25 cycles per word, so the presentation is never slower
than the work that the table counts. The parser's unit testbench places frames
of six-byte messages by ``level_o`` in this way and measures at most 766 cycles
from a frame's first word to its first event (test ``parser_skew_wait``).

For a 25G port, whose front end presents frames without a check, a frame can
find the payload buffer full of work at its last word. The sum is then 8
cycles to its first word, 191 for a 1,522-byte frame to arrive, at most 512 x
1.56 = 799 of work and 10 to the merger, 1,008 cycles in all, within the
1,019. The 16 frames that a parser holds at most keep the work below that
figure, because the slowest frames per word are short ones.

The check at the decision counts the parser's descriptors only through its
words. A backlog of short frames of six-byte messages (64-byte frames of three
messages take a parser 11.0 cycles against one presented every 10) can fill the
parser's 16 descriptors before its payload buffer, and the parser then drops
the next frame on arrival and counts it in its FIFO drops counter, as a 25G
port does under the same load. No event is released late in either case.

The messages of a 100G port 4g are accounted for over its four parsers, with
the counters of the `Overload`_ rules summed over parsers 4g to 4g + 3, over a
run whose frames all have a good CRC and in which none of the four parsers
rolls a frame back:

- ``released`` (records of port 4g) = the sum of ``messages`` less the event
  drops;
- the sum of ``fifo drops`` = the event drops + the frames dropped at the
  parsers;
- messages sent = the sum of ``messages`` + the messages of the frames dropped
  at the parsers + the messages of the frames that the dealer dropped, which
  port 4g's dealer drop counter (index 16 n + 9) counts.

A 100G port keeps its events in key order only while none of its parsers is
left out. When frames of messages shorter than six bytes hold one parser past
the skew, the other parsers of the group release their later events first, and
the left-out parser's events follow as late events. The port's records then
do not come in key or timestamp order, where a 25G port would keep its own
order and only count the lateness. The late events counter counts every such
event, and a check that one port's timestamps never decrease applies to the
events released in order and skips late ones.

Idle slot and throughput
------------------------

In one cycle of every ``Cfg.ScrubPeriod`` (256) nothing is released, so the
table scrubs always get a slot. The first such cycle is the 256th cycle after
reset ends. In every other cycle one item can be released.

An event visible at ``ev_i[p]`` in cycle t can be released at ``out_o`` in
cycle t + 2 at the earliest. The release waits for the other ports'
watermarks. With eight ports of back-to-back 64-byte one-message frames and a
verdict 22 cycles after the frame start, the testbench measured at most 10
cycles from the commit of an event to its release, against a budget of 16. The
worst case came with the frames of all eight ports in phase, so that eight
events with one key committed in the same cycle.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Increment
     - Meaning
   * - ``late``
     - one per late event released
   * - ``skew_excluded``
     - one per in-order release (event or token) made while at least one port
       is left out

Reset
-----

In reset and in the first cycle after it ``ev_ready_o`` is low and nothing is
released. Held events, the held token, L, ``interval`` and ``msg_idx`` are
cleared, so the parsers' FIFOs must be reset with the merger.

Verification
------------

The merger testbench models eight ports whose frames commit 5 to 40 cycles
after they start, each with one to three events, and checks every release
against a reference of the order above: per-port FIFO order and content, key
and port order of in-order releases, token position and interval, ``msg_idx``
and the counters. Every run ends by advancing the watermarks until every event
has left.

A second testbench puts the merger behind eight of the parser's event queues
at full size. Its parser model accepts frames into a 4,096-byte payload buffer
with sixteen descriptors, writes one message per cycle from 20 cycles after the
frame's start, commits 14 cycles after the frame's end at the earliest and
forms the watermark as the parser does. It checks the per-port order and
content of every release, the key order, and that every message sent is
released, dropped at an event queue or dropped with its frame.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - basic
     - random traffic at about 0.6 events per cycle with tokens, no late event
   * - ties
     - frames starting on several ports in one cycle, equal keys in port order
   * - skew
     - a port whose frame waits 700 cycles; late events only from that port,
       skew exclusions counted
   * - gap
     - a quiet spell in which tap time advances 3 x 2^30 columns, then traffic
       again with no late event
   * - token
     - a token every 60 cycles on average among random traffic
   * - fullload
     - a frame every 10 or 11 cycles on every port, first in random phases and
       then in phase (commit to release at most 16 cycles), then all ports
       backlogged (releases in 255 of 256 cycles)
   * - reset
     - four resets in mid-traffic, each followed by an event in the first cycle
   * - evq_envelope
     - a 1,522-byte frame of 246 six-byte messages on port 0 every 1,600
       cycles, full load on ports 1 to 7: nothing dropped, no late event, no
       skew exclusion
   * - evq_overload_one
     - such frames back to back on port 0, full load on ports 1 to 7: drops,
       all counted, no late event, no skew exclusion
   * - evq_overload_two
     - such frames every 600 cycles on ports 0 and 1, full load on the others,
       with the same checks
   * - evq_overload_all
     - such frames back to back on all eight ports, with the same checks
