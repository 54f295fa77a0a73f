Top-level test plan
===================

The top-level tests drive ``klt_top`` through a C++ harness under Verilator and
compare everything the block writes to host memory, and every counter it
exposes, with a transaction-level reference model. The model and the tests are
written from the interface specification alone. A disagreement between the
block and the model is settled by the specification.

Harness
-------

The harness runs one ``eval`` per clock edge at 390.625 MHz and starts every
test from random initial state (``+verilator+rand+reset+2``) with the seed given
by ``+seed``. Assertions are enabled from the end of the first reset. The
harness contains these components.

Before any test the harness resets the block once and reads ``CAPS``. The ports,
rules, streams and profiles it reports select one of the two shipped
configurations, whose ring and table sizes the model then takes, and a value
that matches neither fails the test. A harness compiled with ``KLT_REDUCED``
also fails unless ``CAPS`` reports the reduced configuration. Every test keeps
its rules, profiles and streams within the counts of the build.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Behaviour
   * - XGMII driver
     - one per port. Sends pcap frames with preamble, SFD, a computed FCS and
       /T/, starting /S/ in lane 0 or 4 only, no earlier than the frame's pcap
       time and with at least 12 idle bytes between frames, /T/ included
       (configurable). Injects a bad FCS, /E/ within a frame or in place of
       /T/, truncation by the next /S/, runts, oversize frames and local
       fault ordered sets. A test can queue raw receive words per port, which
       take the place of the driver's words, also during resets, and can keep
       the drivers sending while ``rst_ni`` is low.
   * - AXI4-Lite master
     - one access at a time, AW and W together, addresses and fields from
       ``klt_regs.h``. Logs the handshake cycle of every write, from which the
       model takes the time base settings. A written value reaches the time
       base two cycles after its handshake.
   * - Host memory
     - AXI4 write slave with configurable AW and W ready probability, write
       response latency and SLVERR injection on a chosen burst. Checks every
       burst: size 32 bytes, INCR, at most 16 beats, no 4 KB crossing, WLAST on
       the last beat, at most 16 bursts outstanding, ``ar_valid`` never high, and
       no valid output during reset.
   * - Ring reader
     - reads every entry below ``RING_PRODUCER`` of the record, snapshot and
       alarm rings and decodes them with the layouts of the export section.
   * - Latency probe
     - a module bound into ``klt_top`` that reports to the harness, by merger
       index, the cycle of every ``HupdUpdate`` item of the histogram engine,
       and the cycle of every ``alarm_set`` pulse of the tracker. It reads no
       state of a unit and drives nothing.
   * - Link reset
     - ``rst_link_ni`` is low from the start and released with ``rst_ni`` by
       the first reset. Later resets drive ``rst_ni`` alone, and a test drives
       ``rst_link_ni`` on its own.
   * - Transmit monitor
     - compares every transmit column of every port in every cycle with the
       model, as the output check of the pass-through section states, and
       prints the columns checked, forwarded and sent as Local Fault at the
       end of the test. A test that never enables forwarding still checks the
       Local Fault word on all eight ports.

Stimulus is written by ``dv/stim/klt_stim.py`` and ``dv/stim/klt_stim_paths.py``
(scapy) into ``dv/tests/cases/`` when a test starts. A pcap packet's time is
the earliest start of its frame in ns after the start of traffic. The message
format is defined by the test's extractor profiles.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Definition
   * - update
     - 12 bytes: length (2, big-endian), type 0x55, channel (1), sequence
       number (8, big-endian)
   * - order, ack, fill
     - 20 bytes: length, type 0x4F, 0x41 or 0x46, channel, sequence number
       (the cited update on an order), client order ID (8, big-endian)
   * - heartbeat
     - an update layout with type 0x48, not mapped, so a seq-only event
   * - feed lines
     - line A on even ports (UDP port 6000), line B on odd ports (UDP port
       6001), channel taken from the message
   * - order session 0
     - TCP, outbound on port 2 (destination port 9000), inbound on port 3
       (source port 9000)
   * - streams
     - 0 A/B, 1 B-leads, 2 tick-to-trade, 3 order-to-ack, 4 order-to-first-fill
       (3 in a build of four streams)

Model
-----

The model (``dv/model``) takes the frames as they went on the wire, with the
cycle of each /S/, and the register writes. It computes the time base exactly
(internal value in 2^-32 ns, increments, steps and slews as written, an
increment clamped to one unit, boundaries with the spacing rule), the timestamp
and key of every frame and message, the front-end verdict, header parsing and
rule matching, message extraction with TCP tracking (retransmission, gaps with
resynchronization, carry), the merge by key with the boundary tokens, the feed
rings and order table with every outcome of the tables section, exact bins,
per-interval histograms and statistics, the exact scan, the converted values,
the threshold alarms and the counters.

A TCP rule that changes at an applying boundary keeps its state for frames with
keys before the boundary key, and frames at or after it start from a new state,
as the flow table section gives for the outgoing and the new generation. Table
ages are taken from the event's key, as the tables section gives, with a
negative age live. A new interval length takes effect after the lead of the
time base section, counted from the cycle in which it reaches the time base, and
a step is held from the later of its arm and the last length switch. The
schedule computed ahead for either is compared from two cycles after it takes
effect, and the serial computation is used only when the time has passed both
multiples computed ahead. Steps and slews are decided in the order in which they
fire, each on the time that the earlier ones made, so a slew whose time a step
jumps over or brings back fires as the time base section gives. The model also
counts the cycles whose increment is
clamped to one unit. It does not model event drops, so a test that overloads
the block checks the accounting of its drops instead of a record-by-record
comparison.

The model keeps the time modulo 2^64 ns and follows the time arithmetic of the
time base section: a scheduled time is reached when the signed difference is
zero or positive, and the next multiple of an interval length past the wrap is
0. Latencies are the signed difference of two stored times modulo 2^56 (40.16
ns). Measurements and negatives of a stream at or above the build's stream
count are left out of the histograms and alarms. A test can request several
applies, and each one takes the shadow copies as the test wrote them to the
first boundary after the request. A rule that changes at an apply starts a new
TCP generation there.

The model follows the inline pass-through per source stream (a port at 25G,
a group at 100G) with the tracker, the open-frame limit and the switch rule of
the pass-through section. It takes every write to ``INLINE_CTRL`` and
``INLINE_STATUS`` by the cycle of its response. An OKAY response in cycle b
switches the source words from b - 4 on, so a source word is switched four
cycles after it arrives, once every response that can switch it has been
seen, and its transmit word is compared then. An OKAY response must come seven
cycles after the write's decision cycle w, which is the cycle after the
handshake unless the register block still waits for its synchronizers after
``rst_ni`` or for the previous handshake to close. The model takes that close
as five cycles after the previous response, because the request drops with the
response and each crossing takes two cycles. A write that loses its response
to ``rst_ni`` is loaded from w + 3 exactly when ``rst_ni`` was still high at
the end of w + 1 and the link domain was ready. The link domain is taken as
ready from five cycles after the release of ``rst_link_ni``. The model counts
the /S/ characters sent in frame start positions per transmit port, in total
and since the last release of ``rst_ni``, which gives the value that a read of
the forwarded-frame counter must return.

Only one constant is taken from the block: the cycle in which the time base
leaves reset, found from a ``TB_TIME``/``TB_TAP`` read at start-up, because the
depth of the reset synchronizer is not specified. It must lie within four
cycles of the release of ``rst_ni``.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - records
     - count and order equal to the model's enabled records. Every field is
       compared: kind, outcome, port, line, rule, channel, ``meas_valid``,
       stream and bin of measurements, interval, insert status of orders,
       step count, timestamp and latency.
   * - counters
     - every front-end, parser, merger, feed, order, histogram drop and record
       write counter equals the model. Probe, scrub, link-fault and stale
       write-back counts are not predicted. A frame with a bad verdict is
       still parsed for the counters, as the parser section requires.
   * - live statistics
     - ``LIVE_*`` of streams 0 to 5 of the build after traffic: count,
       negatives, minimum, maximum and sum exact, sum of log2 within N x 2^-12.
   * - results window
     - after a snapshot, the 16 words of streams 0 to 7 read through
       ``RES_ADDR``/``RES_DATA``: interval, count, stream word and exact bins
       exact, values within 0.1%. Streams beyond the build's count read zero.
   * - snapshots
     - for every finished interval: header times, every bin exact, trailer
       statistics as above, rank, bin, below and bin count of the scan exact,
       geometric mean and percentile values within 0.1%, ``miss`` consistent
       with marker and bin. The marker miss counter ``CNT(448)`` must equal the
       number of ``miss`` flags set in the trailers, empty streams included, and a run
       with a truncated snapshot or a dropped snapshot entry fails this check.
       The whole check is made by the 100G random runs and by the tests of the
       Tests table other than ``top_tcp_short_ip`` and
       ``top_event_queue_overflow``. ``top_tcp_short_ip`` and the tests of the
       100G ports compare only the bins, count and negative count of each
       finished interval and do not check ``CNT(448)``.
   * - NumPy
     - ``dv/top/pct_check.py`` recomputes every exported bin and every
       percentile bin from the records with ``numpy.percentile`` (inverted CDF)
       and from the rank rule, and both must equal the scan.
   * - alarms
     - every alarm record equal to the model's in stream, percentile,
       threshold, count, interval, merger index and time. A marker more than
       one bin from the exact percentile is printed.
   * - invariants
     - per-port timestamps in the records never decrease between steps, no
       order is inserted twice unless its entry had aged out by the key of the
       second, and the snapshot counts equal the binned records of each
       interval.
   * - markers
     - in the random runs, the tracked marker of a stream and percentile with
       samples is within one bin of the scan's bin at 99% or more of the
       interval ends of the run, and a run without an interval end fails. Each
       miss is printed with its interval, stream, percentile, marker bin and
       scan bin. The start of a probe run while probes of the marker's earlier
       run are unanswered is tested by the tracker's unit tests
       ``klt_pct_tracker_probe_turn`` and ``klt_pct_tracker_probe_inherit``.
   * - transmit columns
     - in every cycle, each 4-byte column at 25G and each lane word at 100G
       equal to the model's, which is the partner's receive column of two
       cycles before or the Local Fault word, switched only at a switch
       point. Every OKAY response to an inline write in the cycle the model
       gives.
   * - measurement latency
     - for every binned measurement, from the cycle of the last byte of its
       closing message at the port to its alarm decision, two cycles after its
       ``HupdUpdate`` (tracker section). The limit is 96 cycles. Every model
       measurement must have exactly one update, and every model alarm an
       ``alarm_set`` pulse three cycles after its update. The test prints the
       distribution in cycles.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and purpose
   * - ``top_regs``
     - reset value, read/write pattern and byte strobes of every register in
       the header, read-only and unmapped addresses, counter clamp, CTRL
       commands, interrupt enable and clear, correction write while enabled,
       time and tap rate, an access in the first cycle after two resets, and a
       reset restoring every register
   * - ``top_pps``
     - three PPS pulses: ``TB_PPS_TIME`` is the time of the cycle that
       samples the last rising edge, ``TB_PPS_COUNT`` is 3 and the PPS
       interrupt is raised
   * - ``top_live_refused``
     - after one A/B pair, a live request for stream 0 and one for stream 1
       while the first is busy. The second sets ``REFUSED`` and the answer
       carries stream 0's count with one ``LIVE_DONE``. The next accepted
       request clears ``REFUSED`` and answers for stream 1.
   * - ``top_single_ab``
     - one update on line A and its B copy 300 ns later
   * - ``top_feed_mix``
     - two channels with several messages per packet, gaps, duplicates, B
       leading, missing B copies, heartbeats, a bad FCS and an /E/ frame
   * - ``top_orders``
     - a feed and one TCP session with orders, acks, partial fills,
       retransmissions with full and partial overlap and messages cut across
       segments
   * - ``top_feed_orders``
     - the two above together
   * - ``top_tcp_gap``
     - a TCP gap resynchronized at a message boundary and a gap into the middle
       of a message (skipped and counted)
   * - ``top_tcp_back_to_back``
     - 40 segments of one session at the minimum gap, each ending inside a
       message, one of them with a bad FCS and sent again at once: no gap, no
       loss
   * - ``top_ab_lead``
     - A leads by 300 ns on 90% of the messages and B by 40 ns on the rest,
       with a +20 ns correction on line A: A and B wins and the B-leads stream
   * - ``top_errors``
     - bad FCS, /E/, truncation, runt and oversize frames among good ones
   * - ``top_pow2``
     - with a 4 ns increment, A/B differences of exactly 4 ns to 65,536 ns:
       every power of two lands in its octave's first bin
   * - ``top_seq_wrap``
     - a sequence number 16,384 above a stored one takes its entry; the old B
       copy is stale and an order citing the old number is expired
   * - ``top_negative_step``
     - a backward step of 50 us between an order and its ack: the ack is
       negative, counted and not binned, and the step count shows in the
       records
   * - ``top_step_boundary``
     - a step of +50 ns at 999,800 ns, so that the time reaches the 1 ms
       boundary 54 cycles after the step becomes visible, with A/B pairs every
       40 ns across the boundary. The boundary must come in the first cycle
       whose time is at or past 1 ms, and every pair must be counted in the
       interval of its key.
   * - ``top_slew_clamp``
     - an increment of 0.25 ns and a slew of -0.4 ns per cycle for 30,000
       cycles, with A/B pairs 100 ns apart before, during and after it. Under
       the slew the increment is clamped to one unit of 2^-32 ns, so four
       ``TB_TIME`` samples 5,000 cycles apart move by at most one unit of
       2^-16 ns, pairs during the slew are measured at zero, and every record
       matches the model. ``TB_INCR_CLAMPED``, polled under the slew and read
       after it, follows the model's count, which ends at the 30,000 cycles of
       the slew.
   * - ``top_interval_lead``
     - from reset, with A/B pairs across 60 us. A 60 us length requested 20
       cycles before the last cycle that allows it gives the first boundary in
       the first cycle at 60 us. A 50 us length requested 60 cycles before
       120 us leaves the old boundary at 120 us on time, and one of 70 us
       requested a single cycle too late for 210 us skips that multiple and
       takes 280 us. The later boundaries fall within the
       spacing rule, so ``TB_BOUNDARIES_SKIPPED`` is polled around each
       multiple and must count at 120, 150, 200 and 280 us, never at 210 or
       250 us, within three cycles of the model.
   * - ``top_interval_edge``
     - a 60 us length requested in the last cycle whose switch comes before
       the time reaches 60 us. The time reaches 60 us in the cycle after the
       switch, and the boundary, whose end time is read from the snapshot,
       comes one cycle later.
   * - ``top_interval_serial``
     - a 100 ns length requested as the time reaches 50 us. The time passes
       both multiples computed ahead during the lead, so the first boundary
       comes from the serial computation, 133 cycles after the switch, and
       the later ones are skipped by the spacing rule.
   * - ``top_step_late``
     - three steps under A/B pairs every 100 ns: one armed 250 ns before its
       time, one with its time 1 us in the past, and one with its time in the
       past armed 40 cycles after a request for 10 us intervals. The first
       two fire after the hold from their arm, the third after the hold from
       the length switch. ``TB_STATUS`` shows each step pending until it
       fires and ``TB_TIME`` samples equal the model. The third step carries
       the time past the new schedule's first boundary, which comes in the
       cycle the step becomes visible, to 60 cycles before 100 us, and the
       100 us boundary follows on time although the step's time lies 99 us
       back.
   * - ``top_order_before_b``
     - an order cites an update between its A and B copies
   * - ``top_aging``
     - age limits of 5 units (6.55 us): an order and an ack that find dead
       entries are expired, a B copy after the limit is a new first arrival
   * - ``top_age_limit``
     - age limits of 5 units, with the second event of each pair at age 4, 5
       and 6 computed from the keys of the two events: an order citing an
       update, a B copy, an ack and a repeated order. The events at age 5 have
       keys 50 columns before the end of their unit and those at age 6 keys
       52 columns into theirs. The test checks the ages from the model's keys,
       then the outcomes of the age table of the tables section (measured,
       measured and expired, or stored for the B copy, and duplicate,
       duplicate and inserted for the repeated order).
   * - ``top_swap_inflight``
     - 700 us intervals, A/B pairs with equal differences every 40 ns
       straddling the first boundary: every measurement is counted once in the
       interval of its key
   * - ``top_apply``
     - new streams on both feed rules (5 and 6, or the last two streams of a
       smaller build) and a new p50 written to the shadow
       copies and applied at the first boundary: records before the boundary
       key use the old streams, later ones the new, and each snapshot uses its
       interval's percentiles
   * - ``top_tcp_apply``
     - 700 us intervals, with the order rule's stream changed at the first
       boundary while its session holds a cut order. The segment that
       completes it starts a few cycles before the boundary, so it is parsed
       with the outgoing rule set and must see the committed TCP state with
       the carry. Later segments use the new generation, which starts without
       state. All six orders are measured, the first three in stream 2 and
       interval 0 and the last three in stream 5 and interval 1, with no
       framing error and no carry dropped.
   * - ``top_marker_miss``, ``top_marker_miss_reduced``
     - 200 us intervals from time base zero on both configurations. Ten acks
       come about 20 us after their orders and five 1.6 to 4.3 us after theirs,
       in five different words. Thirteen orders are sent between P - 170 and
       P - 100 cycles of the boundary P, and one exchange frame with its /S/
       at P - 60 carries 34 acks of unknown orders and then their acks, so the
       p50 of the order-to-ack stream falls through the five words in the last
       13 updates before the swap. The p99 and p99.9 rest on the largest
       sample, no other stream has samples and only interval 0 ends, so the
       snapshots must hold exactly one miss flag, for the p50 of the
       order-to-ack stream in interval 0 with its marker above the exact bin,
       and ``CNT(448)`` must be 1. The model does not predict markers.
   * - ``top_time_wrap``
     - a step scheduled 20 us ahead that lands 40 us before the 2^64 ns wrap,
       a 100 us interval length requested after it, whose first multiple is the
       wrap, and a +30 us step armed before the wrap for 20 us after it, with
       A/B pairs, orders and acks on both sides of the wrap. The boundary must
       come in the first cycle past the wrap and the second step at 20 us, the
       100 us multiple is skipped by the spacing rule, and ``TB_TIME``,
       ``TB_STATUS`` and ``TB_BOUNDARIES_SKIPPED`` follow the model. Records,
       snapshot, live statistics and interval numbers are compared in full.
   * - ``top_rule_hold``
     - 100 us intervals, an apply at the first boundary with frames in flight
       on six ports, one of them a 1,486-byte frame of 60 updates, a write to
       rule 1 whose handshake comes in the cycle after the boundary and a
       second write to rule 0 right behind it. The first must be answered at
       once, and the second and a read of rule 0 after it within the
       long-frame hold of the registers section. The read must return the
       applied value, and the first write must read back and take effect at
       the next apply (800 us), not before.
   * - ``top_rule_hold_full``
     - 100 us intervals and three 1,522-byte frames of 245 updates back to
       back on every port, the last keyed about 20 cycles before the first
       boundary, so that every event queue is full of events keyed before it
       and drops the rest. A rule write whose handshake comes in the cycle
       after the applying boundary must be answered at once, and a second
       write right behind it within the registers section's hold for full
       event queues and payload buffers of six-byte messages. The test prints
       the hold (B valid of the second write less two cycles, from the
       boundary). Records on each port are the sent messages in order less
       the counted drops, with no late event and no skew exclusion.
   * - ``top_thresh_hold_full``
     - the frames of ``top_rule_hold_full``, an apply that writes a threshold
       of every stream and moves the A/B streams to the last two, and 100
       one-update A/B frames on every port over the 9 us after the boundary,
       so that updates of streams not yet copied reach the tracker during its
       copy. A threshold write whose handshake comes in the cycle after the
       applying boundary must be answered at once, and a second write right
       behind it within the registers section's tracker hold for full event
       queues and payload buffers of six-byte messages, and not before the
       long-frame hold. The test prints the hold as ``top_rule_hold_full``
       does, checks the records as it does, and requires an update of a stream
       not yet copied in the last ``Cfg.NumStreams`` + 1 cycles of the hold.
       The swap that the hold gives (its end less ``Cfg.NumStreams`` + 1
       cycles) must fall after the last update of the old A/B streams and
       before the first of the new ones.
   * - ``top_thresh_apply``
     - new thresholds of the A/B stream applied at the first boundary, with
       same-bin A/B pairs every 40 ns on both sides of the boundary key. Each
       setting alarms on every other update, so alarms fall close to the key on
       both sides, and every alarm record, with its threshold and count, must
       equal the model's, which takes the old copy before the key and the new
       one after it.
   * - ``top_cfg_readback``
     - random values within the field widths, whole and with random strobes, in
       every rule, profile, percentile and threshold word of the build. All
       words read back before an apply at a boundary, after it (with a rule
       write in the cycle after the boundary and reads at once), and after an
       apply-now with every port disabled. Every answer must come with the
       usual timing of the registers section or, during a hold, within its
       hold for an idle block or an apply-now.
   * - ``top_swap_load``
     - 700 us intervals, full-load bursts on all ports across two
       boundaries: exact histograms of every interval and the NumPy check
   * - ``top_full_load``
     - eight ports of back-to-back 64-byte frames with write responses after
       250 cycles and alarms on the A/B stream at the 3,000th, 5,000th and
       5,990th sample: nothing dropped, the delay from the last byte of the
       message named by the first alarm record to ``irq_o`` at most 98 cycles
       (96 plus the status and interrupt registers), and the measurement
       latency of all 6,000 measurements, the three alarms among them
   * - ``top_conv_load``
     - the traffic of ``top_full_load`` with a ``CONV_REQ`` for p1 of the A/B
       stream in mid-traffic and a second request while ``BUSY`` is set. The
       second request must set ``REFUSED`` and leave the request in progress
       and its fields alone. Every ``CONV_STATUS`` read whose AR handshake
       comes 64 cycles or more after the request must show ``DONE``. The
       answer must match the model's interpolated percentile within 0.1% for
       the histogram as it stood in some cycle between the request and the
       answer, and no second answer may follow.
   * - ``top_long_frame``
     - 24 frames of 1,522 bytes (one VLAN tag, FCS included) on port 0, each
       holding 245 six-byte updates after a 2-byte count, one every 2,000
       cycles, while ports 1 to 7 carry back-to-back 64-byte frames: no late
       event, no skew exclusion, no event FIFO, histogram or record drop, and
       every record and counter as in the model
   * - ``top_long_frame2``
     - as ``top_long_frame`` with 20 long frames each on ports 0 and 2
       (channels 0 and 1), one every 4,000 cycles per port and 2,000 cycles
       apart between the ports, and full load on the other six ports
   * - ``top_long_frame8``
     - full load on every port, with 24 long frames 2,000 cycles apart taking
       the ports in turn (ports 2j and 2j + 1 carry the same updates as
       lines A and B), with the checks of ``top_long_frame``
   * - ``top_long_overload``
     - six back-to-back long frames on every port, about ten events per cycle
   * - ``top_long_overload2``
     - 12 long frames on each of ports 0 and 2, one every 600 cycles, with
       full load on the others
   * - ``top_event_queue_overflow``
     - one 1,522-byte frame of 1,472 one-byte updates on port 0, sequence
       numbers taken from a 4-byte packet sequence, with the block otherwise
       idle: port 0 has exactly ``Cfg.EventFifoDepth`` records, ``messages`` =
       1,472 (as in the model), ``fifo_drop`` = 1,472 less the records of port
       0, no frame is rolled back, and the records kept match the model's first
       ones, of which the model must hold at least as many; also at the reduced
       size. The parser's unit test ``parser_event_overflow`` checks the same
       counts.
   * - ``top_reset_traffic``
     - reset in mid-traffic with the host memory reset alongside, an access in
       the first cycle after it, then new traffic compared in full
   * - ``top_random``
     - random feed and order traffic with frame errors in three bursts at
       100 us, 600 us and 1,300 us of time base time, with 700 us intervals,
       AXI ready probability 0.6 and 0.7, write responses after 1 to 250
       cycles and a snapshot timeout of 2^17 cycles: every check above,
       the markers included, over two interval ends
   * - ``top_random_seed2``, ``top_random_seed3``
     - as ``top_random`` with other stimulus seeds (``+case_seed``)
   * - ``top_single_ab_reduced``, ``top_feed_orders_reduced``
     - ``top_single_ab`` and ``top_feed_orders`` on the reduced configuration,
       built with ``KLT_REDUCED``
   * - ``top_random_reduced``
     - ``top_random`` on the reduced configuration with the first two bursts
       only (``+case=random_short``), so the markers are checked over one
       interval end, the one that the second burst crosses
   * - ``top_random_errors``
     - as ``top_random`` with a SLVERR on one record burst: the ring stops
       with the error status and interrupt, the records before it are
       correct, every counter but the ring writes and the record ring's drops
       equals the model, and the snapshots and markers are checked as in
       ``top_random``
   * - ``top_path_order_overflow``
     - six orders whose keys share one set of the order table, then an order
       in another set, a repeated order, acks and a fill, and a seventh order
       in the full set. The first four are inserted and the others in that set
       overflow, also after acks, which leave their entries live. The ack of an
       overflowed order is unmatched. Insert status, outcomes and order table
       counters are checked against values worked out from the set index rule.
   * - ``top_path_order_reuse``
     - age limits of 5 units, four orders filling one set, and at 20 us two
       more orders in that set and acks of five of them. The new orders are
       inserted in ways 0 and 1, so the acks of the first two old orders are
       unmatched, the ack of the third is expired and the acks of the new
       orders are measured.
   * - ``top_path_host_conv``
     - 300 A/B pairs with log-uniform differences from 20 ns to 5 us, then
       ``CONV_REQ`` for percentiles 0 to 2 of the A/B stream once the traffic
       has stopped. Each answer must be within 0.1% of the model's
       interpolated percentile of the current interval, with no flag and with
       ``DONE`` and the ``CONV_DONE`` interrupt. A request for an empty stream
       answers ``empty`` and 0, and a request for percentile 3 changes
       nothing.
   * - ``top_path_slew``
     - A/B pairs 100 ns apart, and a slew of +0.25 ns per cycle for 10,000
       cycles scheduled 30 us ahead. ``TB_STATUS`` shows the slew pending,
       active and done. ``TB_TIME`` moves by the cycle count times the
       increment plus the offset under the slew and by the increment after it,
       within one unit of 2^-16 ns. Pairs wholly under the slew measure
       between 107 and 112.5 ns and the others between 97.5 and 102.5 ns.
   * - ``top_path_slew_replace``
     - a slew of +0.25 ns per cycle for 20,000 cycles, a slew of -0.125 ns
       per cycle for 3,000 cycles fired under it, and then a slew of zero
       cycles. ``TB_TIME`` moves at the increment plus the offset in force
       over 2,000 cycles under each slew, and at the plain increment once the
       second slew has ended, although the first one's cycles have not run
       out, and after the zero-cycle slew. ``TB_STATUS`` shows no active slew
       at those times.
   * - ``top_slew_hold``
     - A/B pairs every 100 ns while ten slews are armed: one with its time
       reached, one firing under it, one replaced by an arm in the cycle
       before it fires, one armed in the firing cycle of the one before, two
       arms three cycles apart, and a zero-cycle slew ending an active one.
       Every record timestamp and latency, ``TB_STATUS`` polled after each arm
       and ``TB_TIME`` at the end must equal the model, so a firing one cycle
       early or late shows as a timestamp difference of the slew offset.
   * - ``top_slew_step``
     - A/B pairs every 100 ns while five slews meet five steps: a backward step
       that takes the time below a slew's time after the slew has fired, a
       forward step over a pending slew's time, a step and a slew firing in
       the same cycle, and two slews whose hold ends in the cycle in which a
       backward and then a forward step becomes visible. The model must show
       each case as built (the first slew fires once at the first passing, the
       second and the last where the step becomes visible, the fourth only
       when the time reaches its time again, and the time moving by the step
       plus the slewed increment in one cycle). Every record, ``TB_STATUS``
       polled throughout, ``TB_TIME`` after each case and ``TB_STEP_COUNT``
       must equal the model.
   * - ``top_udp_long_fcs``, ``top_udp_long_echar``, ``top_udp_long_trunc``
     - 12 frames on each line with updates of 100 and 60 bytes, where every
       other A copy ends with a bad CRC, an /E/ past the first 32 bytes of its
       first message or a truncation by the next frame's /S/. No message of
       those frames is seen on line A, each counts its front-end flag and one
       ``rollback``, and with a bad CRC or an /E/ ``messages`` and
       ``framing_err`` count as for good frames. With a truncation, 42 bytes
       into the first message, each bad frame counts 0 or 1 in ``messages``
       and in ``framing_err``. Every record and every counter that the parser
       section specifies must match the model, or lie within its range.
   * - ``top_udp_trunc_cuts``
     - eight line A frames truncated by the next frame's /S/: inside the IPv4
       header, inside the UDP header, inside a length field, 17 bytes into a
       60-byte message, 186 bytes into an unmapped 200-byte message and 46
       bytes into a 60-byte one, on a message boundary, and past the end of
       the IPv4 total length. ``messages``, ``unmapped`` and ``framing_err``
       must lie within the ranges of the parser section for short UDP
       frames, which the test states by hand and the model must give too, with
       two ``ip_bad_cksum``, six ``rollback`` and no event of those frames
       seen.
   * - ``top_udp_short_ip``
     - eight line A frames whose IPv4 total length and header checksum claim a
       further 60-byte update behind the update that the frame cuts. Six are
       cut 70 bytes into a 100-byte update or 250 bytes into a 300-byte one
       and end with a good FCS, a bad CRC or an /E/ in place of /T/, and two
       are cut 20 bytes into a 100-byte update and end with a good FCS or an
       /E/. The /E/ is delivered as a data byte and moves the cut one byte
       on. None of the cut updates is seen, also in the long frames whose
       lookup is answered before they end, and each frame counts one
       ``rollback`` whatever its verdict. ``messages`` and ``framing_err``
       must lie within the ranges of the parser section for short UDP frames
       (8 to 14 and 2 to 8 with the eight plain frames), which the test
       states by hand and the model must give too.
   * - ``top_tcp_short_ip``
     - one order session on port 2 whose segments carry 18 orders, each
       citing a line A update, with the acknowledgments on port 3. The IPv4
       total length of some segments ends before the frame: behind two orders
       with an order-like tail, five bytes into an order in a minimum frame
       with Ethernet padding, ten bytes into an order with junk in its place,
       and inside the TCP header. The parser section makes the tail and the
       padding no payload, the order cut by the total length a carried
       message completed by the next segment, and the cut header one
       ``ip_bad_cksum``. Four segments are short, their total length claiming
       more than the frame holds: cut with 14 bytes of an order delivered,
       with an order ending in the bytes taken as the FCS (0 or 1 in
       ``messages`` and ``framing_err``), while a carried order is completed
       in it, and ahead of the expected sequence number. Each is rolled back
       and leaves the stream as it was, with no TCP tracking count, and the
       same bytes sent again are measured. Every record and counter must
       match the model or lie within its range, and by hand four
       ``rollback``, one ``ip_bad_cksum``, no TCP tracking count and every
       order recorded once.
   * - ``top_path_packet_seq``
     - a profile with a 4-byte packet sequence number ahead of the first
       message, big-endian at offset 0 on line A and little-endian at offset 2
       on line B, with a heartbeat inside a packet, a gap of five and a
       repeated packet. Every message gets the packet sequence plus its
       index, and channel 2 counts 8 stored, 5 A/B measured, one gap of 5
       missing and 3 duplicates.
   * - ``top_path_vlan``
     - rules on outer VLAN 100 and 200 and eight frames: one tag 100, tags
       0x88A8 200 and 0x8100 100, one tag 200, tags 300 and 100, no tag,
       three tags, two 0x8100 tags 100 and 200, and one 0x88A8 tag 100. The
       fourth and fifth frames count ``no_rule``, the sixth ``non_ip``, and
       the others match by their outer tag.
   * - ``top_path_ring_restart``
     - SLVERR on the fourth record burst: the ring stops with the error status
       and interrupt, and ``stopped`` reads 0 once ``enable`` is cleared. After
       ``DMA_IDLE`` the ring is enabled again and the next traffic is written
       from the old producer index over the failed entries. Records offered to
       the disabled ring are discarded without a count. A DECERR on the one
       burst of a ring disabled while it is outstanding is kept in the error
       status and raises the interrupt, but the ring is not stopped when it is
       enabled again. Every entry below the
       producer is compared with the model.
   * - ``top_path_ring_errors``
     - records filtered out, alarms at the 20th and 150th A/B sample and a
       150 us interval. The alarm burst gets EXOKAY, so the alarm ring stops
       with the error status and interrupt and the second alarm is dropped and
       counted. The third burst of the first snapshot gets SLVERR. The
       snapshot ring stops, the entries below its producer are the header and
       bins of the model's snapshot, and the beats written and dropped account
       for all 8,514 beats within the 32-entry queue. The results window still
       holds the interval's conversion results. The alarm ring is then
       restarted, and the two alarms of the next interval are written from
       entry 0 and match the model.

100G ports
----------

A driver per port group sends one 32-byte word per cycle on the group's four
lanes, with /S/ in byte 0 of a lane and /T/ in any byte. A deficit idle count
keeps the gap at 12 bytes on average and at least 8, so back-to-back 64-byte
frames alternate spans of 80 and 88 bytes and every word with a /T/ also holds
the next /S/. The driver makes each error of the wide front end section with
/S/ in any lane, including the word that ends two frames, and a monitor decodes
every driven word by the section's delineation rules and compares it with the
driver's own record of the frames, so that a fault of the stimulus fails as a
check. The lanes of a group are routed from this driver or from its four 25G
drivers, and a test can switch them while both are idle. The group's mode is
changed through ``PORT_GROUP_MODE`` and ``PORT_GROUP_STATUS``, and the model
takes the cycle of the change from a probe of the dealer's mode output.

The model follows the wide front end (delineation, checks, cut, verdicts,
counters, keys K(S) + (b >= 2), block times and the offset of bytes 4 to 7)
and the dealer (the decision bytes and cycle, the hash, the held, used and
wait figures, 64 frames per parser, the reader's spacing and the pairing of
verdicts), so the frames dealt to each parser and its counters are predicted
exactly. It does not know the parsers' payload levels and checks the wait
limit as though each level were 0. A frame that is not a
TCP segment and meets the level limit of one parser is placed on another, so
where traffic can meet that limit the model cannot tell which parser takes such
a frame, and a test then compares the frames dealt summed over the group's
parsers. A test whose traffic can meet the level limit with no parser left
takes the frames that the dealer dropped from the records and checks the drop
counter against them.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and purpose
   * - ``top_wide_udp_feed``
     - a UDP feed on the 100G port 0 dealt over all four parsers, with a rule
       for port 0 and a rule left over for port 1 that no record may hit
       (HG-1), and a burst of 64 to 400-byte frames whose placement follows
       the lengths; also at the reduced size
   * - ``top_wide_compact``
     - frames of six-byte messages in every byte position, /S/ in each lane
       and a static correction, every timestamp against the model and the
       per-port order check (HG-3)
   * - ``top_wide_keys``
     - 100G frames on port 0 against 25G frames on port 4 one cycle before,
       in and after the same cycle, with keys worked out from the wire and the
       release order checked (HG-6)
   * - ``top_wide_errors``
     - every error of the wide front end with /S/ in each lane, twelve words
       that end two frames, link faults, and no count on ports 1 to 3 (HG-7)
   * - ``top_wide_tcp``
     - order sessions with retransmissions, gaps and carried messages on the
       100G port with acknowledgments on port 4, and on port 5 with
       acknowledgments on the 100G port; also at the reduced size
   * - ``top_wide_tcp_headers``
     - sessions whose VLAN tags and IPv4 options place the TCP ports anywhere
       the dealer reads them
   * - ``top_wide_tcp_options``
     - back-to-back segments with the TCP ports past the first 48 bytes and
       a message cut at every boundary (HG-12)
   * - ``top_wide_ab``
     - line A on the 100G port with line B on a 25G port, and the reverse
   * - ``top_wide_step``
     - a negative time-base step between the messages of one 100G frame
   * - ``top_wide_both``
     - both groups in 100G mode with a feed each
   * - ``top_wide_tcp_short``
     - the segments of ``top_tcp_short_ip`` on the 100G port, dealt by the
       dealer, with the line A updates on port 4 and the acknowledgments on
       port 5, and the same checks summed over the group's four parsers
   * - ``top_wide_late_order``
     - the case of design review finding HG-22: on the 100G port, 13
       back-to-back segments of one session, each a skipped 64-byte message
       and 100 one-byte acknowledgments, hold one parser for about 120 cycles
       each, so its later segments commit more than the skew after their
       keys, while three sessions of 20-byte orders on the other parsers go
       on for 8 us. Every record must match one of the model's, each used
       once, and every counter but the merger's two must match the model.
       The model does not predict which events are late, because that
       depends on the cycle in which the parser is first left out. The test
       therefore checks the rule instead: the other parsers' records keep
       key order, the slow parser's keep their own order, every record of
       the slow parser released after a record with a later key counts as
       late, the late events counter lies between that number and the slow
       parser's records, and a release while a port was left out is counted.
   * - ``top_wide_load_full``
     - both groups at 100G with 64-byte one-message UDP frames at line rate:
       nothing lost, every measurement within 104 cycles, distribution
       printed; also at the reduced size
   * - ``top_wide_load_mixed``
     - group 0 at 100G and ports 4 to 7 at the 25G full load: nothing lost,
       104 cycles on port 0 and 96 on the 25G ports
   * - ``top_wide_load_sizes``
     - frames of 64 to 1,522 bytes of 32-byte messages at line rate on a 100G
       port (two stimulus seeds): no dealer drop and no late event
   * - ``top_wide_load_overflow``
     - TCP sessions that hash to one parser above one 25G port's rate: frames
       dropped whole, the drop counter equal to them, and every placed frame
       measured
   * - ``top_wide_load_sessions``
     - sessions of one host pair above 25 Gb/s together, spread by their ports
       without a drop, and one session above 25 Gb/s whose drops are counted
       (HG-2)
   * - ``top_wide_load_mode``
     - both mode changes with a backlogged TCP session, the port enabled by a
       write that takes effect in the first cycle of the new mode, and a mode
       write while a port of the group is enabled, which is ignored (HG-5)
   * - ``top_wide_load_reset``
     - a reset in mid-traffic in 100G mode, both groups back to 25G through
       it, and an access in the first cycle after it
   * - ``top_wide_load_limit``
     - a parser kept at its payload limit by segments of short messages:
       frames over the limit dropped and counted, and no late event (HG-8)
   * - ``top_wide_deal_long_short``
     - port 0 at 100G with ``max_len`` 2,040 (R = 256): 58 2,036-byte A
       frames 500 cycles apart, each followed by a 66-byte B frame with the
       copy of one of its updates, 215 + 7k cycles later for k = 0 to 11 and
       then 255 to 300 cycles later in steps of one. The cycles in which the
       long frame's parser fails the wait limit for the short frame are
       therefore met wherever they fall in that range, which the test does not
       observe. Every frame must be placed
       (no dealer drop, 116 frames dealt over the four parsers) and every B
       copy measured. Records and counters are compared with the model, which
       takes every frame as placed and sums the group's parsers. Also at the
       reduced size.

100G random runs
----------------

The random runs mix every kind of 100G traffic over 400 us of wire time with
the stimulus seed fixed in the suite (``+case_seed``). Feed frames of 64 to
1,522 bytes are filled exactly with 1 to 16 updates of 12 bytes or more,
started after random gaps of at least the minimum, and sent as A and B copies
with gaps, duplicates, lost copies and B copies that lead. Four TCP order
sessions send orders in segments of one to six, cut inside an order,
retransmitted in part and once lost, and get acknowledgments and fills back
on the other kind of port. Frames of a channel of their own carry one front
end error each (bad CRC, runt, oversize, /E/ inside or in place of /T/, idle
in place of /T/, a misplaced /S/, truncation by /S/ in a chosen lane) with
/S/ in a random lane, and half of the other 100G frames wait for a random
start lane. Sequence words are sent on the 100G lanes in mid-traffic, and
ports 0, 4 and 5 have a static correction.

The model does not follow the parsers' payload levels, so the runs keep clear
of the dealer's wait limit (see the dealer section, Limits and rates). Each
100G port is paced by a token bucket of 0.5 words per cycle and 200 words,
counting a frame's words with its preamble and gap, and a frame that would
overdraw it is sent later. A parser takes the slowest frames, 64-byte ones,
at 0.6 words per cycle, so even with every frame on one parser its queued
words and level stay below the bucket's 200 words plus those of the last
commit, and with a reservation of 191 words (``max_len`` 1,522) below the
510-word limit. Drops by the dealer's free space, which the reduced
configuration meets with long frames, are predicted by the model and checked.
A frame holds at most 16 messages, so that the events of the four frames
that a 25G port can commit while a long 100G frame holds the merger fit the
reduced event RAM of 64 events.

Every record, counter, live statistic and snapshot is compared with the model,
per-port timestamps must not decrease, and nothing may be lost past the dealer
(late events, skew exclusions, FIFO, histogram and ring drops are zero). The
snapshots are compared in full and the tracked markers must meet their target,
both by the rules of the snapshots and markers checks (see Checks). Because
boundaries are at least 262,144 cycles apart (time base section), a run has
one interval end, where the markers of 12 to 15 stream and percentile pairs
with samples are compared, so a single miss fails the target. The results
window and the NumPy check are not run here. The 100G ports' frame, truncation
and link fault counters are also checked against the driven wire, every lane
must start a frame and every parser of a 100G group must get one. The runs
print the frames and records of each port, the errors of each kind, the
messages, the cycles simulated, each marker miss and the count of misses
against the interval ends compared. The host memory accepts every beat at
once.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and purpose
   * - ``top_wide_random``
     - group 0 at 100G with group 1 at 25G: channels 0 and 1 with A on port
       0 and B on port 4, channel 2 with A on port 5 and B on port 0,
       sessions 0 and 1 ordering on port 0 with acknowledgments on port 6,
       sessions 2 and 3 ordering on port 7 with acknowledgments on port 0
   * - ``top_wide_random_both``
     - both groups at 100G with ports 4 to 7 replaced by the 100G port 4,
       and front end errors on both 100G ports
   * - ``top_wide_random_reduced``
     - ``top_wide_random`` on the reduced configuration

Inline forwarding
-----------------

The forwarding tests step the block themselves and keep the receive and
transmit words of every cycle, so each test checks the transmit ports twice:
through the monitor of every top-level test, and against an expectation of its
own, written from the pass-through section, that tracks every source stream
with the switch rule and the open-frame count, takes each OKAY response to an
``INLINE_CTRL`` write from b - 4 on and refuses a mode change by the section's
rule. The directed cases also give the first switch point of each case by
hand, and the tests assert it. Each test asserts that the monitor saw
forwarded columns and switches where it means to make them, and that its own
expectation agrees with the model, ``INLINE_CTRL`` and ``INLINE_STATUS``. A
frame is held open across a write by raw receive words, so that the first
switch point falls in the words sent after the response.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and purpose
   * - ``top_inline_full_load``
     - the run of ``top_full_load`` with every transmit port forwarding from
       before the first frame: every check and latency figure of that test,
       D measured as the one delay at which every transmit word equals the
       partner's receive word, /S/ in byte 0 and byte 4, no switch during the
       load, and each forwarded-frame counter equal to the partner's frames
   * - ``top_inline_wide_full_load``
     - the run of ``top_wide_load_full`` in 100G inline mode with both groups
       forwarding, with the same checks and /S/ in every lane
   * - ``top_inline_phases``
     - at 25G, writes on idle sources switching at word b - 4, each port by
       its own enable bit; on and off at every frame end byte with /S/ in byte
       0 or 4 of the same or the next word, an ordered set before /S/ in one
       word, /S/ that truncates an open frame, words without frame data, a
       column that begins with /E/ or /T/ and a misplaced /S/; a frame without
       end switched after 2,048 words and then at once (IL-5, IL-6)
   * - ``top_inline_wide_phases``
     - the same in 100G inline mode at every byte of the 32-byte word and
       every lane, the four ports of a group switching in one cycle at one
       lane, and the enable bits without effect at 100G (IL-5, IL-7)
   * - ``top_inline_errors``
     - bad CRC, /E/ inside, error ends, truncation, runts, oversize frames,
       ordered sets and error words at 25G, and at 100G also misplaced /S/ and
       empty frames with /S/ in every lane: forwarded unchanged, no switch,
       and every /S/ counted, two or four in a word among them
   * - ``top_inline_dark``
     - frames cut by /E/ and followed by Local Fault or /E/ words: a disable
       written inside the frame takes effect at the first dark word, the
       inline mode changes both ways while dark, and enables and disables take
       effect at b - 4 while dark (IL-4)
   * - ``top_inline_mode``
     - the groups' measurement mode changed under forwarding at 25G and at
       100G without a switch or an altered word, mode changes refused whole
       while a port is enabled or still forwards a frame, the refusal boundary
       between a port that stops at word b - 5 and one that stops at b - 4,
       the mode and its enables in one write under traffic, the open-frame
       count from a mode change, and the host's sequence back to 25G
       (IL-9, IL-10)

Inline pass-through resets and registers
----------------------------------------

These tests drive each reset alone while the pass-through forwards, with the
transmit monitor on in every cycle. Settings are read back through
``INLINE_CTRL`` and ``INLINE_STATUS`` and compared with the values that the
register section gives for the phase of the reset, and with the model.
Forwarded-frame counts are taken from the model, or from the /S/ characters of
raw receive words for the sweeps, and counted from the first cycle after the
``rst_ni`` release, which is the first cycle in which the register port takes
an access. A raw word holds one or two short frames (/S/, two data bytes and
/T/ in a column), and each port runs its own phase of a seven-word pattern, so
one reset meets seven phases of the increments at once. The filler frames carry
an ethertype that no rule takes.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and purpose
   * - ``top_inline_rst_traffic``
     - ``rst_ni`` in mid-traffic with every 25G port forwarding and the
       drivers sending through the reset: no transmit column changes, the
       settings and status read back unchanged, ``CNT(464 + q)`` restarts and
       counts exactly, only discards are counted before the ports are
       enabled, and new traffic is then compared in full
   * - ``top_inline_wide_rst_traffic``
     - the same with both groups at 100G, measured and forwarded
   * - ``top_inline_link_reset``
     - ``rst_link_ni`` in mid-traffic at 25G and at 100G: Local Fault from the
       first cycle of the reset until the ports are enabled again, both
       inline writes answered SLVERR two cycles after their handshake while
       the link domain is held, ``LINK_RESET`` and its interrupt status set,
       ``irq_o`` four cycles after the reset asserts, both cleared, and the
       measured traffic compared in full
   * - ``top_inline_rst_sweep``
     - ``rst_ni`` first low in each of cycles h to h + 9 of an
       ``INLINE_CTRL`` write at 25G and at 100G and of an ``INLINE_STATUS``
       clear: the old word up to h + 2 and the new one from h + 3, whole, with
       the forwarding state to match, and the counters exact through seven
       phases of increments
   * - ``top_inline_link_sweep``
     - ``rst_link_ni`` first low in each of cycles h to h + 9 of an
       ``INLINE_CTRL`` write: SLVERR in h + k + 3 up to h + 5, OKAY in h + 8
       after it, the settings cleared in every case, and increments cut in
       seven phases, where an /S/ cut by the reset is neither sent nor counted
   * - ``top_inline_first_cycle``
     - a write in the first cycle after ``rst_ni`` answered OKAY nine cycles
       after its handshake and applied, a strobed one that keeps the enables
       that the link domain holds, a ``LINK_RESET`` clear, reads in the first
       and third cycles, writes refused during ``rst_link_ni``, and a read
       and a write in each of the twelve cycles after its release, refused
       until ``LINK_READY`` is seen in L + 7 (IL-1)
   * - ``top_inline_regs``
     - ``VERSION``, the ``CAPS`` bit, the values after the first reset, the
       ``LINK_RESET`` interrupt after ``rst_ni``, byte strobes of both
       registers at 25G and 100G, refused mode changes, ``FORWARDING`` at
       both modes, the counters against the model with a subtracting and a
       clamping write, and the header's names against the register map

Long frames
-----------

The long-frame tests follow the envelope of the merger section. One
1,522-byte frame of six-byte messages is taken at a time on any port, and the
next one once 1,320 cycles (seven other ports at full load) or 1,900 cycles
(every port at full load) have passed since the key of the previous one.
Inside the envelope (``top_long_frame``, ``top_long_frame2`` and
``top_long_frame8``) every record, counter and snapshot must match the model,
with no late event, no skew exclusion and no drop.

Beyond it (``top_long_overload`` and ``top_long_overload2``) the model does
not predict which events are dropped, so the tests check instead that no
assertion fires, that no event is late and no port is left out, that the
records of each port are its sent messages in wire order with some left out,
and that every message sent is either released as a record or covered by the
port's FIFO drops counter. A count in that counter stands for one event, or
for a frame dropped whole on arrival with all its messages.

Results
-------

The figures below come from the top-level tests, run with seed 1 on the
current design.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Measurement
     - Result
   * - measurement latency at full load, 6,000 measurements
     - 79 to 90 cycles (limit 96)
   * - its distribution in cycles (count)
     - 79 (1,493), 80 (6), 81 (1,481), 82 (18), 83 (1,469), 84 (31),
       85 (1,458), 86 (42), 88 (1), 90 (1)
   * - alarms at the 3,000th, 5,000th and 5,990th A/B sample
     - 85, 85 and 81 cycles
   * - last message byte of the first alarm to ``irq_o``
     - 88 cycles
   * - host conversion under full load, request to ``irq_o``
     - 65 cycles
   * - inline pass-through delay D measured at full load, 25G and 100G
     - 2 cycles (5.12 ns), every transmit word of the run
   * - tracked markers more than one bin from the scan
     - none in 30 interval ends in each of the four random runs
   * - tracked markers more than one bin from the scan in the 100G random
       runs
     - none in 15 interval ends in ``top_wide_random`` and
       ``top_wide_random_both`` and none in 12 in
       ``top_wide_random_reduced``

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Test
   * - every record outcome (stored, measured, negative, expired, missing,
       stale, unmatched, duplicate, subsequent fill, late fill)
     - ``top_feed_mix``, ``top_orders``, ``top_seq_wrap``, ``top_negative_step``
   * - every insert status, reuse of dead ways
     - ``top_orders``, ``top_path_order_overflow``, ``top_path_order_reuse``
   * - dead entries in both tables
     - ``top_aging``
   * - shadow apply at a boundary
     - ``top_apply``, ``top_tcp_apply``, ``top_thresh_apply``
   * - configuration access held after an apply, write taking effect at the
       next apply, read-back of every configuration word
     - ``top_rule_hold``, ``top_cfg_readback``
   * - time, boundary, step and latencies across the 2^64 ns wrap
     - ``top_time_wrap``
   * - carried TCP message across a rule change
     - ``top_tcp_apply``
   * - table lookups one unit below, at and above the age limit
     - ``top_age_limit``
   * - lookups and arrivals on entries marked by the scrub after their age
       stamps have wrapped and read young again
     - ``tables_stamp_wrap``, ``tables_feed_stamp_wrap`` (tables unit
       testbench)
   * - event FIFO drops under overload
     - ``top_long_overload``
   * - host conversion request, and one while busy
     - ``top_conv_load``
   * - A win, B win, B-leads stream
     - ``top_feed_mix``
   * - seq-only event (unmapped type on a feed rule)
     - ``top_feed_mix``
   * - TCP retransmission, partial overlap, carry, gap, resync failure
     - ``top_orders``, ``top_tcp_gap``
   * - each front-end error flag
     - ``top_errors``
   * - frame starting in lane 4
     - every test at the 12-byte gap
   * - interval swap, snapshot, NumPy check
     - ``top_swap_inflight``, ``top_swap_load``
   * - alarm record and interrupt, alarm late in a full-load run
     - ``top_full_load``
   * - power-of-two latency
     - ``top_pow2``
   * - negative latency from a time-base step
     - ``top_negative_step``
   * - step shortly before a boundary
     - ``top_step_boundary``
   * - interval length requested ahead of a multiple, at the last cycle of
       its lead, one cycle too late, and with an old boundary in the lead
     - ``top_interval_lead``, ``top_interval_edge``
   * - serial boundary computation after a lead
     - ``top_interval_serial``
   * - step armed inside its hold, with its time reached, and after a length
       switch
     - ``top_step_late``
   * - live request while one is outstanding
     - ``top_live_refused``
   * - increment clamped under a slew
     - ``top_slew_clamp``
   * - AXI backpressure, long write response, SLVERR
     - ``top_random``, ``top_random_errors``
   * - error responses on each ring, restart of a stopped or disabled ring
     - ``top_path_ring_restart``, ``top_path_ring_errors``
   * - slew, slew replaced, packet sequence numbers, one and two VLAN tags
     - ``top_path_slew``, ``top_path_slew_replace``, ``top_path_packet_seq``,
       ``top_path_vlan``
   * - reset in mid-traffic, access in the first cycle after reset
     - ``top_reset_traffic``, ``top_regs``
   * - each reset of the pass-through alone in mid-traffic, in every phase of
       an inline write and of the counter increments, and an access in the
       first cycle after each
     - ``top_inline_rst_traffic``, ``top_inline_wide_rst_traffic``,
       ``top_inline_link_reset``, ``top_inline_rst_sweep``,
       ``top_inline_link_sweep``, ``top_inline_first_cycle``
