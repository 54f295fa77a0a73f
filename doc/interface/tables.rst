Feed store and order table
==========================

The feed store and the order table pair the merged events and turn them into
measurements. Every event leaves the merger, passes the feed store and then the
order table, and leaves the order table as exactly one record (every event but a
boundary token) and at most one measurement. Both units are read-modify-write
pipelines that take one event per cycle without backpressure. They handle every
event as if the events before it had completed, whatever the distance between
them, so the A and B copies of an update, an order and the update it cites, or
an order and its acknowledgment may follow each other in consecutive cycles.

Pipeline
--------

An event presented to the feed store in cycle c is presented to the order table
in cycle c + 4, and its record and measurement leave the order table in cycle
c + 8. The latency is fixed and does not depend on the event or on traffic.
A boundary token leaves on the measurement output in cycle c + 8 with
``token``, ``apply`` and ``interval`` as it entered, in order with the
measurements around it, and produces no record.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Signal
     - Dir
     - Description
   * - ``in_valid_i``, ``in_i``
     - in
     - merged event (``klt_merged_t``) of the feed store, at most one per cycle
   * - ``out_valid_o``, ``out_o``
     - out
     - feed store result (``klt_feed_out_t``), the order table's input
   * - ``meas_valid_o``, ``meas_o``
     - out
     - measurement or token (``klt_meas_t``) to the binner
   * - ``rec_valid_o``, ``rec_o``
     - out
     - record (``klt_record_t``) to the binner, one per non-token event
   * - ``init_done_o``
     - out
     - set when the unit's initialization sweep has finished
   * - ``cnt_o``
     - out
     - counter increments, valid in one cycle each (feed store per channel)
   * - ``tb_i``
     - in
     - tap time, used by the scrub only
   * - ``cfg_i``
     - in
     - applied ``FEED_AGE_LIMIT``, ``ORDER_AGE_LIMIT`` and ``ORDER_SALT``

Both units register ``cfg_i`` at their input every cycle, also during reset.
After an apply in cycle A the new settings appear on ``cfg_i`` in cycle A + 1.
The order table hashes with the new salt and ages with the new limit in every
cycle from A + 2 on. The feed store takes the age limit one cycle ahead of a
decision, so its decisions use the new limit from cycle A + 3 on. This holds
for every event, including events already in the pipeline.

A cycle without an input event is an idle slot, in which the unit scrubs one
entry. The merger leaves at least one idle slot in every 256 cycles, and the
tables rely on that bound (see `Aging`_).

After reset each unit clears its RAMs with an initialization sweep, one entry
address per cycle (the feed store 16,384 cycles for all four rings at once, the
order table 4,096 cycles for all ways of one set at once, and 256 and 64 in the
reduced configuration). It then sets ``init_done_o``. No event other than a
boundary token may be presented before that. A reset in mid-traffic abandons
every event in the pipeline without a record, and the sweep starts again. An
event may be presented in the first cycle in which ``init_done_o`` is set.

Feed store
----------

Each of the four feed channels has a ring of ``Cfg.RingDepth`` entries, 16,384
in the full configuration and 256 in the reduced one. The feed store works on
the low 32 bits of the sequence number only. The low log2(``Cfg.RingDepth``)
bits select the entry (bits 13..0, or bits 7..0 in the reduced configuration)
and the remaining bits up to bit 31 are the entry's tag. Tags are compared modulo
their width as signed differences, so a tag is newer than another when their
difference is positive and below half the tag range.

An entry holds its tag, the stored time (40.16), the line of the stored time,
the age stamp (key bits 31..10 of the first arrival), the lines seen, a valid
bit, an expired mark and a seq-only mark. An entry is *never written* until the
first arrival after initialization writes it. A written entry is *live* when it
carries no expired mark and its age is within ``FEED_AGE_LIMIT`` (see
`Aging`_). Otherwise it is *dead*.

Updates and seq-only events
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An update or a seq-only event (a message mapped to seq-only, or of an unmapped type, on a feed rule)
looks up the entry of its channel and sequence number. The first matching row
decides.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Entry found
     - Outcome
     - Effect
   * - live, same tag, this line already seen
     - duplicate
     - none
   * - live, same tag, other line, entry and event both updates
     - measured or negative
     - A/B difference closed (below), line marked seen
   * - live, same tag, other line, entry or event seq-only
     - none
     - line marked seen, no measurement
   * - live, newer tag
     - stale
     - none, the entry is kept
   * - never written, dead, or older tag
     - stored or late fill
     - first arrival: the entry is written with this event's tag, time, line
       and age stamp, one line seen, and the seq-only mark if the event is
       seq-only

When a copy on the other line has an earlier timestamp than the stored time
(compared as a signed difference modulo 2^40 ns), the entry's stored time and
line are replaced by those of this copy. A later order therefore measures from
the earliest copy. The seq-only mark is set by the first arrival only.

The A/B difference is d = t_B - t_A, where t_B is the timestamp of the line B
copy and t_A that of the line A copy, both corrected and taken from the stored
time or the event as the arrival order gives. The outcome is measured for
d >= 0 and negative for d < 0. A positive d counts an A win, a negative d a B
win, and d = 0 neither.

Per channel the highest first-arrival sequence number is kept (32 bits). With
delta = seq - highest modulo 2^32 as a signed value, a first arrival is:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Condition
     - Outcome
     - Highest and gap count
   * - first one on the channel since reset
     - stored
     - highest = seq, no gap
   * - delta > 1
     - stored
     - highest = seq, one gap of delta - 1 missing messages
   * - delta = 1
     - stored
     - highest = seq
   * - delta = 0
     - stored
     - unchanged (the entry of the highest was dead)
   * - delta < 0
     - late fill
     - unchanged

Stale, duplicate and late-fill arrivals never change the highest.

Tick-to-trade lookup
~~~~~~~~~~~~~~~~~~~~

An order whose rule has ``stream_a_en`` set looks up the entry of its cited
channel and sequence number. An order whose rule has no tick-to-trade stream
performs no lookup and its outcome is none. This is the only way for an order
to cite nothing, so a rule whose profile has no sequence field must leave
``stream_a_en`` clear.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Entry found
     - Outcome
     - Latency
   * - never written
     - missing
     - none
   * - live, same tag, seq-only
     - missing
     - none
   * - live, same tag, update
     - measured or negative
     - order time - stored time
   * - any other (dead, or another tag, older or newer)
     - expired
     - none

The lookup changes nothing in the ring, so an order never affects a later
arrival or lookup.

Ring cover
~~~~~~~~~~

An entry is overwritten by the arrival of the sequence number ``Cfg.RingDepth``
higher, and an order that cites the old one then finds a newer tag and is
expired. A ring therefore covers the last ``Cfg.RingDepth`` messages of its
channel, which in time is ``Cfg.RingDepth`` / R for a channel of R messages per
second. The table gives R for a channel that fills a port with 32-byte messages,
once counting 32 bytes of the wire per message and once with the messages
carried 46 to a 1,522-byte UDP frame, which takes 1,542 bytes of the wire with
preamble and gap (33.5 bytes per message). Frame overhead lowers R, so the first
figure of each port rate is the shorter cover.

.. list-table::
   :header-rows: 1
   :widths: 16 30 18 18 18

   * - Port rate
     - Wire bytes per message
     - R
     - Cover, 16,384 entries
     - Cover, 65,536 entries
   * - 25 Gb/s
     - 32
     - 97.7 M/s
     - 168 us
     - 671 us
   * - 25 Gb/s
     - 33.5 (1,522-byte frames)
     - 93.2 M/s
     - 176 us
     - 703 us
   * - 100 Gb/s
     - 32
     - 390.6 M/s
     - 41.9 us
     - 168 us
   * - 100 Gb/s
     - 33.5 (1,522-byte frames)
     - 372.9 M/s
     - 43.9 us
     - 176 us

A channel on a 100G port can thus carry four times the messages of one on a 25G
port, and the same ring covers a quarter of the time. The shipped full
configuration keeps 16,384 entries. A product whose feeds need the 25G cover at
100G builds the full configuration with ``Cfg.RingDepth`` = 65,536. The entry
index is then sequence bits 15..0 and the tag bits 31..16, the initialization
sweep takes 65,536 cycles, and the rings hold four times the entries. The
scrub then visits every feed entry within 256K idle slots (172 ms at one idle
slot in 256 cycles), still far below the 2.7 s after which an age would read as
negative, and the order table has used 61,444 idle slots when an event presented
in the first cycle of the feed store's ``init_done_o`` reaches it. Every other
rule of this section is unchanged. ``Cfg.RingDepth`` must be a power of two.

Order table
-----------

The order table has 4,096 sets of four ways (64 sets in the reduced
configuration), all four ways read at once. An entry holds the session (6
bits), the client order ID (64 bits), the order time (40.16), the age stamp
(key bits 31..10 of the order), an acked flag, a filled flag, a valid bit and an
expired mark. It is live when valid, unmarked and within ``ORDER_AGE_LIMIT``.

Set index
~~~~~~~~~

With S the number of set-index bits (12, or 6 in the reduced configuration),
the 70-bit key K = {session, order ID} (session in bits 69..64) is XORed with
the salt pattern {salt[5:0], salt[31:0], salt[31:0]}. The set index is the XOR
of the S-bit chunks of the result, chunk j being bits S*j+S-1..S*j, and the last
chunk is padded with zeros above bit 69. Equivalently, bit b of the set index
is the parity of the salted key bits at positions i with i mod S = b.

Orders, acknowledgments and fills
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every order inserts, whatever its tick-to-trade outcome. The insert status goes
into the record's ``ins`` field.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Set state
     - ``ins``
     - Effect
   * - a live entry with the same key
     - duplicate
     - none
   * - no such entry, some way not live
     - inserted
     - lowest such way written, flags clear
   * - all four ways live
     - overflow
     - none

An acknowledgment or a fill looks for its key among the four ways.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Entry found
     - Outcome
     - Effect
   * - live, flag (acked or filled) clear
     - measured or negative
     - latency = its time - order time, flag set
   * - live, acked, for an acknowledgment
     - duplicate
     - none
   * - live, filled, for a fill
     - subsequent fill
     - none
   * - no live entry, a dead entry with the key
     - expired
     - none
   * - no entry with the key
     - unmatched
     - none

The flags are independent, so a fill may come before the acknowledgment. A
negative latency comes from a time-base step between the two messages. It is
reported as negative, never as expired, because ages are measured in tap time.

Aging
-----

An age is taken from the key of the event that finds the entry, never from the
cycle in which the event reaches the unit. With K the event's key and s the
entry's age stamp (key bits 31..10 of the event that wrote the entry), the age
is (K >> 10) - s modulo 2^22, read as a signed number. An entry is dead when
its age is greater than the limit. An age of exactly the limit is live, and a
negative age, which an event released late can see, is live as well. The
limits are in age-stamp units of 1,310.72 ns and must not exceed 2^20.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Age
     - Order lookup in the feed store
     - Copy on the other line
     - Acknowledgment or fill
     - Order with the same key
   * - limit - 1
     - measured
     - measured
     - measured
     - duplicate
   * - limit
     - measured
     - measured
     - measured
     - duplicate
   * - limit + 1
     - expired
     - first arrival
     - expired
     - inserted

The table assumes an update entry with the same tag and an order entry whose
flags are clear.

In every idle slot the unit reads one entry and marks it expired when it is
valid, unmarked and dead by the scrub's own age, keeping its tag or key. The
scrub has no key, so its age is ((T >> 10) - 32) - s, where T is ``tb_i.tap``
in the cycle in which the idle slot reaches the unit (cycle c for the feed
store, c + 4 for the order table). An event must reach the order table no more
than 32,768 columns after its key. Any event behind the scrub then has a key
K >= T - 32,768, so its own age of a marked entry is also above the limit, and
no outcome depends on the scrub. The delay is bounded by the time to extract a
full payload buffer, which decides when a port commits (about 8,200 columns from
the key, for one-byte messages), by full event FIFOs on all eight ports (2,048
events, about 4,100 columns) and, at 100G, by the wide front end and the
dealer's pipeline (about 30 columns, because the dealer queue shares the payload
buffer's limit). That is about 12,400 columns in all. Every test of the tables testbench checks this window
for every event, and moves the tap time far ahead only while no event is in the
units.

The feed store walks index by index and, within an index, channel 0 to 3. The
order table walks set by set and, within a set, way 0 to 3. Both walks start at
entry 0 when the unit's own sweep ends. When the first event after reset is
presented in the first cycle of the feed store's ``init_done_o``, the order
table has used 12,292 idle slots (196 in the reduced configuration) by the time
that event reaches it. The walk visits every entry within 64K idle slots in the
feed store and 16K in the order table (43 ms and 11 ms at one idle slot in 256
cycles), so an entry is marked long before its age reaches 2^21 and would read
as negative. A marked entry is free for the next first arrival or insert.

Measurements
------------

Every stream number comes from the rule of the event that closes the
measurement. ``meas_valid_o`` is set for a token and for a measurement with
``bin_en`` or ``neg_en`` set. A measurement carries the closing event's
``key``, ``ts``, ``msg_idx`` and ``interval``.

.. list-table::
   :header-rows: 1
   :widths: 26 14 30 30

   * - Closing event
     - Outcome
     - Binned (``bin_en``, ``stream``, ``latency``)
     - Negative count (``neg_en``, ``neg_stream``)
   * - update, A/B
     - measured
     - ``stream_a_en``, ``stream_a``, d
     - no
   * - update, A/B
     - negative
     - ``stream_b_en``, ``stream_b``, \|d\|
     - ``stream_a_en``, ``stream_a``
   * - order
     - measured
     - 1, ``stream_a``, latency
     - no
   * - order
     - negative
     - no
     - 1, ``stream_a``
   * - acknowledgment
     - measured
     - ``stream_a_en``, ``stream_a``, latency
     - no
   * - acknowledgment
     - negative
     - no
     - ``stream_a_en``, ``stream_a``
   * - fill
     - measured
     - ``stream_b_en``, ``stream_b``, latency
     - no
   * - fill
     - negative
     - no
     - ``stream_b_en``, ``stream_b``

A measurement that is counted only as negative carries the signed latency in
``latency``. An outcome of measured or negative whose stream enable is clear
produces no measurement, and the record shows it with ``meas_valid`` = 0.
Latencies are exact while the true difference is under 2^39 ns.

Records
-------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``kind``, ``port``, ``rule``, ``line_b``, ``channel``, ``session``
     - from the event
   * - ``outcome``
     - updates and seq-only events: the feed store outcome; orders: the
       tick-to-trade outcome; acknowledgments and fills: the order table
       outcome; other kinds: none
   * - ``ins``
     - orders: insert status; other kinds: none
   * - ``meas_valid``
     - the event produced a measurement
   * - ``stream``
     - ``stream`` of the measurement when binned, else its ``neg_stream``,
       else 0
   * - ``latency``
     - the signed latency (for an A/B pair the signed d), saturated to
       signed 31.16, when the outcome is measured or negative, else 0
   * - ``bin``
     - 0 (the binner fills it in)
   * - ``interval``
     - low 16 bits of the event's interval
   * - ``ts``
     - low 64 bits (48.16) of the event's timestamp
   * - ``step_cnt``
     - low 4 bits of the event's step count
   * - ``cited_seq``
     - orders: low 16 bits of the cited sequence number; other kinds: 0
   * - ``ident``
     - updates and seq-only events: sequence number; other kinds: client
       order ID

Counters
--------

Each counter adds one per event in the case given, except the missing-messages
counter, which adds the gap size saturated to 65,535 per gap. Counters of the
feed store belong to the channel of the event (the cited channel for an order).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Increments on
   * - stored, late fills
     - first arrivals with that outcome
   * - A/B measured
     - every A/B difference closed, of either sign
   * - A wins, B wins
     - d > 0, d < 0
   * - duplicates, stale
     - arrivals with that outcome
   * - gaps, missing messages
     - first arrivals with delta > 1
   * - tick-to-trade measured
     - orders whose lookup closed a latency, of either sign
   * - tick-to-trade expired, missing
     - orders with that outcome
   * - scrubbed (feed and order)
     - entries marked expired by the scrub
   * - inserted, duplicate orders, overflow
     - orders with that insert status
   * - acks measured, fills measured
     - acknowledgments and fills that closed a latency, of either sign
   * - duplicate acks, subsequent fills, unmatched, expired
     - acknowledgments and fills with that outcome
   * - negative
     - acknowledgments and fills whose latency was negative

Limits
------

Sequence numbers that differ only above bit 31 share an entry and a tag, and a
tag is judged older or newer modulo 2^18 (2^24 in the reduced configuration)
ring laps. Gap tracking wraps at 2^32. A change of ``ORDER_SALT`` moves keys to
other sets, so the orders already in the table are no longer found and are left
to age out.
