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
  in which the watermark moves past its key.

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

A port is left out of the release rule while ``tb_i.tap - watermark_i[p]``,
taken modulo 2^32 and sampled in the previous cycle, is positive and greater
than 2 x ``Cfg.MergerSkewCycles`` columns (768 at the shipped size). This keeps
a port that holds a long frame from stalling the others. A port that holds an
event is never left out, because its held event takes part in the order.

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
       that holds no event is left out

Reset
-----

In reset and in the first cycle after it ``ev_ready_o`` is low and nothing is
released. Held events, the held token, L, ``interval`` and ``msg_idx`` are
cleared, so the parsers' FIFOs must be reset with the merger.

Verification
------------

The testbench models eight ports whose frames commit 5 to 40 cycles after they
start, each with one to three events, and checks every release against a
reference of the order above: per-port FIFO order and content, key and port
order of in-order releases, token position and interval, ``msg_idx`` and the
counters. Every run ends by advancing the watermarks until every event has left.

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
