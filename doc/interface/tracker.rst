Percentile tracker and conversion unit
======================================

The percentile tracker follows the histogram engine's output and keeps, for every
stream and each of the three configured percentiles, a moving marker and the
exact counts that decide threshold alarms. The conversion unit turns percentile
bins and the sum of log2 values into nanoseconds, for the exact scan at every
interval end and for a host request on a live marker. Both units use one clock
and the block reset. Neither stalls the histogram engine.

Percentiles
-----------

A percentile is configured as a fraction q in 0.24 fixed point (``PCT_Q``,
held by the tracker, see "Configuration"). For a stream with N samples in the current interval the rank
is q*N in 32.24 fixed point, exact. The tracker adds q to the rank on every
update of the stream, which gives the same value unless an apply-now restarted
the rank within the interval (see "Configuration"). The percentile's bin is the
lowest bin m with cum(m-1) < rank <= cum(m), where cum(m) is the number of
samples in bins 0 to m. When the rank is zero (no sample yet, or q = 0) the
percentile is not defined.

Histogram engine interface
--------------------------

The engine presents at most one item per cycle on ``hupd_valid_i``/``hupd_i``
(``klt_hupd_t``) in the order of its pipeline, without backpressure. The
tracker takes every item.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Item
     - Use
   * - ``HupdUpdate``
     - ``stream``, ``bin``, ``count`` (the stream's count after this update),
       ``word_counts`` (the eight counts of the bin's word after this update),
       ``key``, ``ts``, ``msg_idx`` and ``interval`` of one counted sample
   * - ``HupdSwap``
     - the boundary token. A new interval starts with the item that follows
       it. With ``apply`` = 1 the shadow configuration becomes active for
       every update after the swap (see "Configuration").
   * - ``HupdProbe``
     - answer to a probe: ``stream``, ``word``, ``probe_tag`` and
       ``word_counts``, the eight counts of the word including every update
       before the answer in this order

Probes are issued on ``probe_valid_o``/``probe_ready_i``/``probe_o``
(``klt_probe_t``). ``probe_o`` holds while ``probe_valid_o`` is high and
``probe_ready_i`` is low, and ``probe_valid_o`` does not depend on
``probe_ready_i``. The tag is the percentile index. Up to four probes can be
outstanding per stream and percentile, and every accepted probe must be
answered, in any cycle after it was accepted. Updates for a stream at or above
``Cfg.NumStreams`` are ignored.

Moving markers
--------------

Each marker caches one counter word (eight adjacent bins, the window) and keeps
the number of samples below the window and up to its top. An update below the
window increments the count below, an update inside it increments its cached
bin, and an update above it changes neither. The marker is the bin inside the
window that satisfies the percentile rule. When the rule places the percentile
below the window, the marker rests on the window's lowest bin, and when it
places it above, on the highest bin. The tracker then starts a run of probes
toward the percentile.

For every stream the tracker also keeps one bit per word, which is set when a
sample of the current interval lands in the word. Each probe of a run asks for
the nearest word with its bit set beyond the last word asked for, so the words
passed over hold no sample. A run starts with a single probe, which is sent
only when every probe of the marker's earlier run has been answered. Once the
answer to a probe of the run has moved the window and the percentile still lies
beyond it, up to four probes of the marker are outstanding.

An answer is taken when the percentile lies beyond the window on the side of
the answer's word, and no word between the window and that word holds a sample
at the answer's place in the order. A taken answer replaces the window and
adjusts the counts exactly, so the window counts always equal the histogram's.
Any other answer is dropped. The run ends when an answer in its direction is
dropped, when a taken answer brings the percentile into the window, or when no
word beyond holds a sample. An evaluation that finds the percentile on the
other side of the window turns the run around. A marker whose rank is zero
keeps its last position and starts no run.

An update outside the window is taken in the same way as an answer for its
own word. When, after the update, the percentile lies beyond the window on the
update's side and no word between the window and the update's word holds a
sample, the window moves to the update's word with the ``word_counts`` it
carries. A marker therefore follows a jump to a far sample (a new maximum
that becomes the p99.9) with that sample itself, without waiting for a probe,
and an update just ahead of a swap is in the snapshot of its interval.

The markers as they stood when a swap was processed, after every update ahead
of it, are kept in the snapshot (see "Snapshot read"). The histogram engine's
exact scan compares them with its bins and counts the misses (see the
histogram engine section).

Placement
---------

After reset every marker is unplaced. The next update of a stream places each
unplaced marker of the stream, with the window on the update's word. That
update is then the stream's only sample in the interval, so the window is
exact from the start and the marker is the update's bin.

At a swap the markers keep their windows and positions, every count restarts
at zero with the new copy, and every word bit is cleared. A swap with
``apply`` = 1 and ``apply_now_i`` make a marker unplaced when the shadow q of
its percentile differs from the active one, and the markers whose q stays the
same keep their windows.

Threshold alarms
----------------

Each stream and percentile has an alarm configuration (``klt_thresh_t``):
threshold bin T, hysteresis bin H, minimum count and enable, set by
``THRESH_CTRL(s, p)`` and ``THRESH_MIN_COUNT(s, p)``. Exact counts of the current interval's samples
below T and below H are kept. After every update of the stream, with N its
count:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Condition
   * - fire
     - armed, enable set, count below T < rank, and N >= minimum count.
       Firing disarms.
   * - re-arm
     - not firing, and count below H >= rank (the percentile is below H)

Every flag is armed after reset, at every swap, and at ``apply_now_i``. The
percentile reaches the threshold exactly when the count below T falls under
the rank, so an alarm fires on the update that makes the exact percentile reach
T, or on the first later update at which the minimum count is met.

For an update presented in cycle c the decision is made in cycle c + 2, and
``alarm_set_o[s][p]`` pulses for one cycle in cycle c + 3. The alarm record
follows in cycle c + 10 or later on ``alarm_valid_o``/``alarm_o``, one record a
cycle, without backpressure.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Record field
     - Value
   * - ``stream``, ``pct``
     - stream and percentile index
   * - ``interval``
     - interval number of the update
   * - ``threshold``
     - threshold bin T in force
   * - ``marker``
     - moving marker after the update
   * - ``count``
     - the stream's count N after the update
   * - ``ts``, ``key``, ``msg_idx``
     - of the message that closed the measurement
   * - ``ident``
     - zero

Several percentiles can fire on one update. Their records are queued per
percentile (four entries each) and leave in round-robin order. A record that
finds its queue full is lost and counted as ``alarm_drop``, while its
``alarm_set_o`` pulse is still given.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Counter
     - Increment
   * - ``alarm``
     - one per alarm record sent
   * - ``alarm_drop``
     - one per alarm record lost, up to three in one cycle

Configuration
-------------

The tracker holds the percentiles (``PCT_Q``) and the alarm configuration of
every stream (``THRESH_CTRL``, ``THRESH_MIN_COUNT``) in a shadow copy, which
the host reads and writes, and an active copy, which the updates use. The q
copies are flops. The thresholds of a stream form one 159-bit row (three
``klt_thresh_t``), and each copy of the rows is a 1R1W RAM of
``Cfg.NumStreams`` rows with a valid bit per row in flops. A row whose valid bit
is clear reads as zero, so a partial write merges onto zero. Reset clears every
valid bit and sets both q copies to the ``PCT_Q`` reset values.

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Signal
     - Dir
     - Description
   * - ``tb_i``
     - in
     - time base output, ``boundary`` with ``token.apply`` is the applying
       pulse P
   * - ``apply_now_i``
     - in
     - apply-now pulse of the register block
   * - ``cfg_wr_valid_i``, ``cfg_wr_ready_o``, ``cfg_wr_i``
     - in, out, in
     - host write (``klt_cfg_wr_t``), taken when valid and ready are high
   * - ``cfg_rd_valid_i``, ``cfg_rd_ready_o``, ``cfg_rd_addr_i``
     - in, out, in
     - host read request (``klt_cfg_addr_t``), taken when valid and ready are
       high
   * - ``cfg_rd_rvalid_o``, ``cfg_rd_rdata_o``
     - out
     - read answer, one cycle, in request order
   * - ``snap_rd_valid_i``, ``snap_rd_stream_i``
     - in
     - snapshot read of one stream by the histogram engine
   * - ``snap_rd_rvalid_o``, ``snap_rd_data_o``
     - out
     - snapshot answer (``klt_pct_snap_t``), one cycle

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 52

   * - ``space``
     - ``entry``
     - ``word``
     - Register
   * - 0
     - stream s
     - 2p
     - ``THRESH_CTRL(s, p)``: threshold bin in bits 9:0, hysteresis bin in
       bits 25:16, enable in bit 31
   * - 0
     - stream s
     - 2p + 1
     - ``THRESH_MIN_COUNT(s, p)``
   * - 1
     - 0
     - p
     - ``PCT_Q(p)`` in bits 23:0

Other addresses are not sent by the register block. A write to one changes
nothing and a read of one returns zero. Bits not listed read as zero.

Host accesses
~~~~~~~~~~~~~

A write changes only the bytes whose strobe is set and takes effect in the
shadow copy. A read returns the shadow copy. A read taken in cycle c answers
with ``cfg_rd_rvalid_o`` in cycle c + 3 at full size and c + 2 at the reduced
size, whose RAM reads take one cycle less. Requests are served one per cycle in the order they
are taken, and a read sees every write taken before it. When a read and a write
are offered in the same cycle the read is taken first, so ``cfg_wr_ready_o`` is
low in any cycle with ``cfg_rd_valid_i`` high. A write and an update of the same
stream in one cycle do not interact, because the write changes only the shadow
copy.

Both ready outputs are high except in these cases:

* in the cycle of the applying pulse P, decoded from ``tb_i``;
* from P until the swap with ``apply`` = 1 reaches the tracker (the hold);
* while the copy below runs.

A write taken before P therefore joins that apply, and a write that is offered
in P or later waits and misses it. Both ready outputs are low during reset.

Apply
~~~~~

When a ``HupdSwap`` with ``apply`` = 1 is presented in cycle S, the active q
takes the shadow q at the end of S, and the copy of every shadow row into the
active RAM starts. It reads one stream per cycle from S + 1 on. An update of a
stream that is not yet copied reads the shadow row itself, which copies that
stream in the same read. An update presented before S therefore uses the old
configuration and every update presented after S the new one, whatever the
copy's progress. The copy ends after exactly ``Cfg.NumStreams`` cycles (64 at
full size), and both ready outputs are high again from S + ``Cfg.NumStreams`` +
1.

The hold therefore lasts from P to S + ``Cfg.NumStreams`` + 1. S follows P by
the boundary token's path: the merger releases the token once every port's
watermark has passed the boundary key (see the merger section), and then
passes the feed store, the order table, the binner and the histogram engine,
whose input queue can hold up to 63 entries ahead of it (see the latency budget
in the interface specification).

``apply_now_i`` in cycle A makes the active q take the shadow q at the end of A
and starts the same copy from A + 1. A copy already running is left to finish,
because the shadow copy has not changed since it started. This also holds for an
applying swap that arrives during a copy started by apply-now, so the ready
outputs then return when that copy ends, before S + ``Cfg.NumStreams`` + 1.
``apply_now_i`` also restarts every rank and every count that the tracker keeps
at zero and re-arms every flag, as a swap does, without changing the snapshot. It is meant for a time without traffic. N, the
histogram's count, is not restarted by ``apply_now_i``, so the minimum count and
the alarm record's count include samples taken before it. The
ranks and counts of an interval use the q that was active at its start, or
after its last apply-now.

Snapshot read
-------------

When a swap is processed the tracker captures, in one cycle, the markers of
every stream and the active q that governed the finished interval (the q in
force before the swap's own apply). The capture happens in cycle c + 9 for a
``HupdSwap`` presented in cycle c. After reset the snapshot holds zero markers
and the ``PCT_Q`` reset values.

A read (``snap_rd_valid_i`` for one cycle, with ``snap_rd_stream_i``) is
answered with ``snap_rd_rvalid_o`` for one cycle and ``snap_rd_data_o`` holding
q and the stream's three markers. It is answered two cycles after the request
when no swap is in flight, and otherwise two cycles after the capture of the
last swap presented up to the cycle of the request, so a read never returns the
markers of an earlier interval. A read must not be issued while an earlier one
is unanswered. A stream number not below ``Cfg.NumStreams`` reads zero markers.

Host marker request
-------------------

A pulse on ``host_marker_valid_i`` requests the live marker of
(``host_marker_stream_i``, ``host_marker_pct_i``). Pulses are ignored until the
answer of the current request has been taken. The request is served in the
cycle after the pulse, in a lane of its own beside any histogram item of that
cycle, so the load does not delay it. The answer appears on
``host_conv_valid_o``/``host_conv_o`` (``klt_conv_req_t``) ten cycles after
that, in cycle c + 11 for a pulse in cycle c, and holds until
``host_conv_ready_i``. It reflects every item presented up to cycle c and none
presented later.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``stream``, ``pct``
     - as requested
   * - ``empty``
     - the stream has no sample in the current interval, or the stream number
       is not below ``Cfg.NumStreams``
   * - ``bin``
     - the marker's bin m
   * - ``rank``
     - the tracker's rank, q*N unless an apply-now came within the interval
   * - ``below``
     - cum(m-1)
   * - ``bin_count``
     - the count of bin m

With a zero rank the bin is the marker's last position and ``below`` and
``bin_count`` are zero. A marker bin that holds no sample is sent with
``bin_count`` = 0, and its converted value is the bin's lower edge. When the percentile lies outside the window, ``bin`` is
the window edge and the converted value is clamped to that bin (see below).

Conversion
----------

The conversion unit computes, for every exact scan result (``klt_scan_res_t``
on ``scan_valid_i``/``scan_ready_o``), the geometric mean and the three
percentile values, and for every host request (``klt_conv_req_t`` on
``host_valid_i``/``host_ready_o``) one percentile value. Each value is a
``klt_conv_val_t``, with ``value`` in 30.16 ns and the flags ``empty``,
``underflow`` and ``overflow``.

The log2 value is L = sum_log2 / N for the geometric mean (``sum_log2`` has 18
fraction bits), and for a percentile in bin m, with 1 <= m <= 960,

::

  L = (m - 1)/32 + f/32,  f = (rank - below) / bin_count

with f limited to the range 0 to 1, and f = 0 when ``bin_count`` is zero. The
value is 2^L truncated to 16 fraction bits. The division is done by a
pipelined linear vectoring divider, one quotient bit per stage, which gives
f with 24 fraction bits and the mean log2 with 18. L is split into its integer
and fraction, 2^fraction is computed by a binary hyperbolic rotation CORDIC of
18 stages (iterations 1 to 16 with 4 and 13 repeated, started from the gain
constant), and the integer part is applied as a shift. The method follows
"Low-Complexity Nth Root and Power Computation using Binary Hyperbolic CORDIC",
Section II (linear vectoring for the division) and Section III-A (the binary
hyperbolic functions, whose x + y gives 2^z). The relative error of a value
is below 1e-4.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case (first that applies)
     - Result
   * - N = 0 (scan), or ``empty`` (host)
     - ``empty``, value 0
   * - percentile bin 0
     - ``underflow``, value 0
   * - percentile bin 961 or above
     - ``overflow``, value all ones (2^30 - 2^-16 ns)
   * - L >= 30 (also a mean sum at or above N * 2^24)
     - ``overflow``, value all ones
   * - otherwise
     - 2^L

Scan results and host requests share the datapath. A scan result uses four
consecutive slots (mean, percentiles 0, 1, 2) unless a host request waits, in
which case the two requesters take turns slot by slot. A host request is
therefore taken in the cycle in which ``host_valid_i`` rises or in the next
one, whatever the scan load. ``scan_ready_o`` is high when no scan result is
being issued and fewer than four are in flight. ``host_ready_o`` depends on
``host_valid_i`` in the same cycle. A host answer appears on
``host_rsp_valid_o``/``host_rsp_o`` for one cycle, 50 cycles after its
handshake. The scan's ``klt_conv_res_t`` appears on ``res_valid_o``/``res_o``
for one cycle, in scan order, with the scan result copied unchanged into
``res_o.scan``. Neither output has backpressure.

Results RAM
-----------

Every scan result of a stream below ``Cfg.NumStreams`` is written, in the cycle
of ``res_valid_o``, into that stream's row of the results RAM, which therefore
holds the last interval's results. A read on ``res_rd_valid_i`` with
``res_rd_addr_i`` = stream * 16 + word answers on ``res_rd_rvalid_o`` and
``res_rd_data_o`` exactly three cycles later, with ``res_rd_tag_i`` of the
read returned unchanged on ``res_rd_rtag_o``. One read can start every cycle.
A read in the cycle of a row's write returns the new row. A row that has not
been written since reset, and an address whose stream is not below
``Cfg.NumStreams``, reads as zero.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Contents
   * - 0
     - interval number
   * - 1
     - sample count N
   * - 2
     - geometric mean, value bits 31:0
   * - 3
     - geometric mean, value bits 45:32 in bits 13:0, ``empty`` in bit 29,
       ``underflow`` in bit 30, ``overflow`` in bit 31
   * - 4, 5
     - percentile 0, as words 2 and 3
   * - 6, 7
     - percentile 1, as words 2 and 3
   * - 8, 9
     - percentile 2, as words 2 and 3
   * - 10 + p
     - percentile p: exact bin in bits 9:0, stored marker in bits 25:16,
       miss flag in bit 31
   * - 13
     - stream number in bits 5:0, bit 31 set
   * - 14, 15
     - zero

Bits not listed read as zero.
