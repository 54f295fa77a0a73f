Log binner and histogram engine
===============================

The log binner maps every measurement to its bin and its log2 value at one
measurement per cycle. The histogram engine counts binned measurements in two
copies of the histograms, one per interval, keeps per-stream statistics,
answers the percentile tracker's probes and live statistics requests, and at
every interval end scans the finished copy exactly, clears it and streams it to
the export as a snapshot. Both units run on the block clock and reset, and
neither applies backpressure upstream.

Log binner
----------

Every cycle the binner takes one measurement (``in_valid_i``, ``in_i``,
``klt_meas_t``) and one record (``rec_valid_i``, ``rec_i``, ``klt_record_t``)
and presents them exactly 23 cycles later on ``out_valid_o``/``out_o``
(``klt_binned_t``) and ``rec_valid_o``/``rec_o``. Order is kept, and tokens,
measurements with only ``neg_en`` and idle cycles pass with the same delay.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Output field
     - Value
   * - ``bin_en``
     - ``in_i.bin_en`` of a measurement, 0 for a token
   * - ``bin``
     - bin of ``latency`` when binned, else 0
   * - ``log2``
     - log2 of ``latency`` in ns, 5.18 unsigned, when binned, else 0
   * - other fields
     - copied from ``in_i``

The bin follows the rule of the interface specification (section "Bins and
percentiles") exactly, for every latency. The log2 value of a latency L in
[1 ns, 2^30 ns) is within 2^-12 of log2 L. A power of two 2^k gives exactly k.
Underflow gives 0 and overflow gives 30.0. A binned latency must not be
negative.

A record leaves with the measurement that entered in the same cycle. When that
measurement is binned (``in_valid_i``, ``bin_en`` and not ``token``), the
record's ``bin`` field is replaced by the measurement's bin. Every other record
leaves unchanged.

The logarithm follows "Low-Complexity Generic VLSI Architecture Design
Methodology for Nth Root and Nth Power Computations", section III-A (equations
30 and 36). The latency is normalized by its leading one to 2^e * m with m in
[1, 2), and a binary hyperbolic vectoring CORDIC on x = m + 1, y = m - 1 gives
log2 m = 2z. It runs iterations 1 to 16, with 4 and 13 repeated, on 24
fraction bits. The sub-bin implied by z is then compared with a table of the
32 sub-bin edges 2^(j/32), rounded up to the 45 fraction bits of m, and moved
by one where the compare disagrees, so the bin does not depend on the CORDIC's
error. The CORDIC result alone feeds the sums of log2.

Histogram engine ports
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Description
   * - ``in_valid_i``, ``in_i``
     - in
     - binned measurement or boundary token from the binner
   * - ``snap_timeout_i``
     - in
     - export wait limit in cycles (``EXPORT_SNAP_TIMEOUT``), registered at
       the input
   * - ``probe_valid_i``, ``probe_ready_o``, ``probe_i``
     - in, out, in
     - tracker probes (``klt_probe_t``)
   * - ``hupd_valid_o``, ``hupd_o``
     - out
     - updates, swaps and probe answers for the tracker, no backpressure
   * - ``snap_rd_valid_o``, ``snap_rd_stream_o``
     - out
     - read of one stream's percentile snapshot in the tracker
   * - ``snap_rd_rvalid_i``, ``snap_rd_data_i``
     - in
     - the snapshot's q and markers (``klt_pct_snap_t``)
   * - ``scan_valid_o``, ``scan_ready_i``, ``scan_o``
     - out, in, out
     - one exact scan result per stream per interval (``klt_scan_res_t``)
   * - ``conv_valid_i``, ``conv_i``
     - in
     - conversion results, one per scan result, in order, no backpressure
   * - ``snap_valid_o``, ``snap_ready_i``, ``snap_o``
     - out, in, out
     - snapshot beats for the export (``klt_snap_beat_t``)
   * - ``live_req_valid_i``, ``live_req_stream_i``
     - in
     - live statistics request
   * - ``live_rsp_valid_o``, ``live_rsp_o``
     - out
     - live statistics of the current copy (``klt_stats_t``)
   * - ``init_done_o``
     - out
     - both copies cleared after reset
   * - ``cnt_o``
     - out
     - counter increments (``klt_hist_cnt_t``), one cycle after the event

Input queue
-----------

Tokens and measurements with ``bin_en`` or ``neg_en`` enter a queue of
``Cfg.HistQueueDepth`` (64) entries. Other inputs are ignored, and so is
``bin_en`` for a ``stream`` at or above ``Cfg.NumStreams`` and ``neg_en`` for
such a ``neg_stream``. Probes and live requests must name a stream below
``Cfg.NumStreams``. A measurement
that arrives while 63 or more entries are queued is dropped and counted once
against ``stream`` (with ``bin_en``) or ``neg_stream`` (without). The last
entry is kept for the boundary token, so a token is never dropped. This holds
because boundaries are at least ``Cfg.MinBoundaryCycles`` apart, so at most
one token can wait in the queue.

The engine takes one entry per cycle from the queue once ``init_done_o`` is
set. The queue only fills during the initialization sweep or when a token
waits for a scan (see "Interval swap"). With an empty queue a measurement
presented in cycle c gives its ``HupdUpdate`` in cycle c + 5, so no update
ever waits for a probe.

Counting
--------

Every entry taken from the queue acts on the current copy in queue order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Entry
     - Effect
   * - ``bin_en``
     - bin ``bin`` of ``stream`` +1, saturating at 2^32-1. The stream's
       statistics are updated and a ``HupdUpdate`` is sent.
   * - ``neg_en``
     - ``neg_count`` of ``neg_stream`` +1, saturating. Both actions apply when
       both flags are set (a B-leads sample).
   * - ``token``
     - interval swap, see below

Counter words hold bins 8w to 8w+7 of one stream. Each copy is split into two
banks by word parity, each a RAM written as whole words. Consecutive updates
of one word, at any distance, see each other's increments, and no increment
crosses copies.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Statistic
     - Width
     - Meaning, per stream and copy
   * - ``count``
     - 32
     - binned samples, saturating at 2^32-1
   * - ``neg_count``
     - 32
     - negative samples counted against the stream, saturating
   * - ``min_lat``, ``max_lat``
     - 56
     - smallest and largest binned latency, latency bits 55:0 (40.16 ns).
       A cleared copy reads ``min_lat`` all ones and ``max_lat`` 0.
   * - ``sum_lat``
     - 96
     - sum of latency bits 55:0, 16 fraction bits
   * - ``sum_log2``
     - 64
     - sum of ``log2``, 18 fraction bits

Tracker records
---------------

``hupd_o`` carries one record per cycle at most, in the order the entries and
probes were taken. The tracker's section describes their use.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - ``kind``
     - Fields set by the engine
   * - ``HupdUpdate``
     - ``stream``, ``bin``, ``count`` (the stream's count after this update),
       ``word`` and ``word_counts`` (the updated word after the update),
       ``interval``, ``key``, ``ts``, ``msg_idx`` of the measurement
   * - ``HupdSwap``
     - ``interval`` (the new interval), ``apply`` of the token
   * - ``HupdProbe``
     - ``stream``, ``word``, ``probe_tag`` of the probe and ``word_counts``,
       the word's eight counts including every update before this record

Fields not listed are undefined.

A probe is accepted (``probe_ready_o``) in every cycle in which the engine
takes no bin update from the queue, and in a cycle in which it takes one whose
word lies in the other bank, that is when ``probe_i.word[0]`` differs from bit 3
of the update's ``bin``. A probe therefore never delays an update. Probes
accepted in the two previous cycles and answers waiting for a record slot
count against a limit of four, and ``probe_ready_o`` is low while the limit is
reached. It is also low during reset and the initialization sweep. It depends on
``probe_i.word`` but not on ``probe_valid_i``.

A probe accepted in cycle c reads the current copy in cycle c. Its answer is
sent in cycle c + 4 when no earlier answer waits and that cycle carries no
``HupdUpdate`` or ``HupdSwap``. Otherwise it waits for the first such cycle,
and answers leave in the order the probes were accepted. The answer's
``word_counts`` include every update sent before it, so a waiting answer
takes the increments of later updates of its word, and a swap sent before it
leaves it with the new copy's counts, which are zero. The count of accepted
probes goes to ``cnt_o.probes``.

Live statistics
---------------

A request (``live_req_valid_i`` with ``live_req_stream_i``) in cycle c takes
the first issue slot from cycle c + 1 on in which the engine takes no entry
with ``bin_en`` or ``neg_en`` from the queue. Its response appears on
``live_rsp_valid_o`` six cycles after that slot, so in cycle c + 7 when the
queue is idle. The response holds the stream's statistics in the current copy
including every entry taken from the queue before the slot and none after. A
request that has found no such slot in 16 cycles holds the queue for one slot,
which delays the entries behind it by one cycle. A request during the
initialization sweep waits for its end, and a later request replaces a waiting
one.

Interval swap
-------------

A token at the head of the queue is taken when no scan is running. Otherwise
it waits, and entries behind it queue up and may be dropped. Entries taken
before the token finish in the old copy, those after go to the new one. Taking
the token:

1. sends ``HupdSwap``;
2. makes the other copy current, with the token's ``interval`` and with its
   ``ts`` as start time, and stores the token's ``ts`` as the old copy's end
   time.

After reset copy 0 is current with interval 0 and start time 0.

Exact scan
----------

Five cycles after taking a token the engine scans the old copy. For each
stream 0 to ``Cfg.NumStreams``-1 in turn it first reads the stream's snapshot
in the tracker and waits for the answer. It then reads the stream's statistics
and the 128 words, writes each word back as zero, and computes for each
percentile p with the snapshot's q[p] and N = ``count``:

* rank = q[p] * N, exact in 32.24 (``klt_rank_t``);
* ``bin``, the lowest m with cum(m) >= rank, where cum(m) counts bins 0 to m,
  so cum(m-1) < rank <= cum(m) whenever rank > 0;
* ``below`` = cum(bin-1) and ``bin_count`` = count of ``bin``;
* ``marker`` = the snapshot's marker p and ``miss`` = \|marker - bin\| > 1.

The snapshot holds the q that was active in the tracker during the scanned
interval and the markers as they stood at its swap (see the tracker section).
Scans of intervals before the first apply therefore use the ``PCT_Q`` reset
values (p50, p99 and p99.9), not zero. The first snapshot read of a scan is
issued at least three cycles after the token's ``HupdSwap`` is presented, so it
cannot overtake it, and the tracker answers it once that swap has been captured,
about eight cycles later. Later reads of the scan are answered two cycles after
they are issued.

A rank of 0 (N = 0 or q = 0) gives bin 0, ``below`` 0 and the count of bin 0.
For N = 0 the conversion unit sets ``empty``. When no bin reaches the rank,
which needs saturated counters, ``bin`` is 1023, ``below`` is the total and
``bin_count`` 0. The result (``scan_o``) also carries the copy's interval,
the stream and its statistics, and it holds until ``scan_ready_i``. The
stream's statistics are cleared when its result is formed. The scan moves to
the next stream only after the conversion result of this one has arrived.

The next copy is therefore clear when the next token is taken. A scan takes
about 128 + 20 cycles plus the conversion turnaround per stream, plus the
export's wait, so boundaries must be further apart than that (about 12,000
cycles at full size plus the timeout).

Snapshot
--------

Each scan sends one snapshot on ``snap_valid_o``/``snap_ready_i``. Each beat
is one 32-byte entry of the snapshot ring, and the export writes its ``data``
field only. The beats are, in order:

1. one ``SnapHeader`` beat;
2. for each stream s from 0 to ``Cfg.NumStreams``-1, 128 ``SnapBins`` beats
   (``word`` 0 to 127) and then five ``SnapTrailer`` beats (``word`` 0 to 4);
3. one ``SnapEnd`` beat with ``last`` = 1.

The ``stream`` field gives s for bins and trailer beats and 0 otherwise.
A complete snapshot is 2 + 133 * ``Cfg.NumStreams`` entries. Bins beat w of
stream s holds bin 8w+i in bits 32i+31:32i.

.. list-table:: Header beat
   :header-rows: 1
   :widths: 18 82

   * - Bits
     - Field
   * - 31:0
     - interval number of the scanned copy
   * - 39:32
     - number of streams (``Cfg.NumStreams``)
   * - 47:40
     - layout version, 1
   * - 143:64
     - start time of the interval (64.16 ns, ``ts`` of the token that started
       it, 0 after reset)
   * - 223:144
     - end time (``ts`` of the token that ended it)
   * - 255:224
     - 0x4B4C5448

The trailer beats are built from the stream's conversion result
(``klt_conv_res_t``, its ``scan`` field as sent on ``scan_o``). A converted
value occupies a 64-bit slot: value (30.16 ns) in bits 45:0, ``underflow`` in
bit 48, ``overflow`` in bit 49 and ``empty`` in bit 50.

.. list-table:: Trailer beats
   :header-rows: 1
   :widths: 12 18 70

   * - Beat
     - Bits
     - Field
   * - 0
     - 31:0
     - ``count``
   * - 0
     - 63:32
     - ``neg_count``
   * - 0
     - 119:64
     - ``min_lat``
   * - 0
     - 183:128
     - ``max_lat``
   * - 0
     - 255:192
     - ``sum_log2``
   * - 1
     - 95:0
     - ``sum_lat``
   * - 1
     - 127:96
     - interval
   * - 1
     - 133:128
     - stream
   * - 1
     - 255:192
     - geometric mean slot
   * - 2 + p
     - 55:0
     - ``rank`` of percentile p
   * - 2 + p
     - 95:64
     - ``below``
   * - 2 + p
     - 127:96
     - ``bin_count``
   * - 2 + p
     - 137:128
     - ``bin``
   * - 2 + p
     - 153:144
     - ``marker``
   * - 2 + p
     - 160
     - ``miss``
   * - 2 + p
     - 255:192
     - percentile value slot

.. list-table:: End beat
   :header-rows: 1
   :widths: 18 82

   * - Bits
     - Field
   * - 31:0
     - interval number
   * - 39:32
     - streams written: streams whose fifth trailer beat the export took in
       this snapshot
   * - 40
     - truncated
   * - 255:224
     - 0x4B4C5445

Unlisted bits are 0. Note that a bins beat can hold the same values as a
header or end beat, so a host finds the end of a truncated snapshot from the
counts above and the end beat's mark together.

Export timeout
--------------

From the start of a snapshot until its end beat is queued, every cycle with
``snap_valid_o`` high and ``snap_ready_i`` low counts as a stall. A stall in
a cycle where the count already equals or exceeds ``snap_timeout_i`` truncates
the snapshot: ``snap_valid_o`` is low from the next cycle although no beat
was taken, every queued beat and every later beat of the snapshot is dropped,
and
``cnt_o.snap_truncated`` counts it once. The scan carries on, clears the copy
and sends its results to the conversion unit. The end beat is still offered,
with truncated = 1, and stalls no longer count. The scan does not wait for it,
so the next token is never held by the export. If it is still waiting when the
next snapshot times out, it is dropped with that snapshot.

A timeout of 0 truncates at the first stall cycle. It does not mean no
limit. ``EXPORT_SNAP_TIMEOUT`` resets to 4,096 cycles. The sum of the timeout
and the scan time must stay below the boundary spacing.

Reset and initialization
------------------------

After reset the engine clears every word of both copies, one word of each bank
per cycle, in ``Cfg.NumStreams`` * 64 cycles (4,096 at full size, 256 at the
reduced size), and then sets ``init_done_o``. The same sweep clears the
statistics of every stream in both copies. The queue, the scan and the
snapshot queue are reset directly, and no update in flight at a reset is
written after it, whatever the length of the reset. Measurements presented during
the sweep are queued, up to 63, and later ones are dropped and counted.
A reset in mid-traffic abandons every queued entry, the scan and any partly
sent snapshot.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Increment
     - Meaning
   * - ``drop``, ``drop_stream``
     - a measurement dropped at the queue, against that stream
   * - ``probes``
     - a probe accepted
   * - ``snap_truncated``
     - a snapshot cut by the export timeout
   * - ``marker_miss``
     - the number of ``miss`` flags set in a scan result (0 to 3), once per
       result as it is formed, whether or not its snapshot is written
