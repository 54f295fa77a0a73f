Export DMA
==========

The export DMA writes three rings in host memory through the 256-bit AXI4
master. Every ring entry is 32 bytes, one data beat. The host owns a consumer
index per ring and the DMA owns a producer index, so the host reads the entries
between the two and then advances its consumer index. The master uses the write
channels only.

.. list-table::
   :header-rows: 1
   :widths: 8 16 30 16 30

   * - Ring
     - Contents
     - Source
     - Queue
     - When it cannot take an entry
   * - 0
     - records
     - one per merged message, ``rec_valid_i``, ``rec_i``
     - ``Cfg.RecordFifoDepth`` (64)
     - dropped and counted
   * - 1
     - snapshots
     - beats of the histogram engine, ``snap_valid_i``, ``snap_ready_o``,
       ``snap_i``
     - 32
     - held back by ``snap_ready_o``
   * - 2
     - alarms
     - ``alarm_valid_i``, ``alarm_i``
     - ``Cfg.AlarmFifoDepth`` (16)
     - dropped and counted

Ring registers
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Behaviour
   * - ``base``
     - byte address of entry 0, a multiple of 32
   * - ``size_log2``
     - the ring holds 2^size_log2 entries (0 to 31)
   * - ``enable``
     - the ring takes entries and writes them while set
   * - ``consumer``
     - host consumer index, modulo 2^32
   * - ``producer`` (status)
     - number of entries written with an OKAY response since reset, modulo 2^32
   * - ``stopped`` (status, ``RING_STATUS`` bit 0)
     - set by an error response while the ring is enabled, reads 0 while the
       ring is disabled
   * - ``error_resp`` (status, ``RING_STATUS`` bits 5..4)
     - the last error response that the ring acted on (see `Write errors`_),
       kept until reset

Entry i of a ring lies at ``base + (i mod 2^size_log2) x 32``. The producer
index advances by the length of a burst in the cycle after its OKAY response is
accepted, in the order in which the ring's bursts were issued, so every entry
below the producer index is in memory. The ring is full when ``producer -
consumer`` equals the ring size, and the DMA never writes an entry at or beyond
``consumer + size``. The consumer index must lie between ``producer - size``
and ``producer``.

The DMA registers ``cfg_i`` at its input every cycle, also during reset, and
acts on the registered copy. A change of ``enable``, ``kind_en`` or
``outcome_en`` therefore takes effect one cycle after it appears on ``cfg_i``.
Base and size may change only while the ring is disabled and has no burst
outstanding, and not in the cycle in which ``enable`` is set. A new consumer
index reaches the full test two cycles after it appears on ``cfg_i`` and the
burst lengths three cycles after. The rules on base, size and the consumer index
also hold for ``cfg_i`` in the last cycle of reset, because the DMA acts on the
copy taken in that cycle.

Taking entries
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Condition when an entry is offered
     - Records and alarms
     - Snapshot beats
   * - ring disabled
     - discarded, not counted
     - taken and discarded, not counted
   * - record kind or outcome not enabled
     - discarded, not counted
     - not applicable
   * - ring stopped
     - dropped, counted
     - taken and dropped, counted
   * - ring full
     - dropped, counted
     - waits in the queue, then held back
   * - queue full
     - dropped, counted
     - held back
   * - otherwise
     - queued
     - queued

A record is offered when ``rec_valid_i`` is high and bits ``kind_en[kind]``
and ``outcome_en[outcome]`` of the registered export configuration are both
set. The ring full condition uses the producer index of the previous cycle.
Entries leave each queue in the order they came, so each ring holds a
subsequence of the entries offered to it, in order. ``snap_ready_o`` is low in
reset and in the first cycle after it. A record or alarm offered in the first
cycle after reset is taken when its ring was enabled on ``cfg_i`` in the last
cycle of reset.

Write bursts
------------

A burst carries consecutive entries of one ring. Its length is the smallest
of the entries queued and not yet in a burst, 16, the beats left to the next
4 KB boundary, the entries left to the ring's end and the free entries
(``consumer + size`` minus the next entry to write). A burst therefore never
crosses a 4 KB boundary or the ring's end. A ring issues a burst when:

1. its queue holds enough entries for the longest burst allowed at its
   position, or
2. it has had entries waiting for 8 cycles without a burst and fewer than 8
   bursts are outstanding, or
3. it has had entries waiting for 64 cycles.

A burst is issued only in a cycle in which no address is presented on AW, so
at most one burst is issued in two cycles, with the alarm ring first, then
records, then snapshots. At most ``Cfg.AxiMaxOutstanding`` (16) bursts are
outstanding, counted from issue to the cycle after the write response. A burst is issued only when all its entries are queued, so its
data beats, which follow the bursts in issue order, never wait for an entry
still to come.

Because the data beats follow the issue order, a snapshot burst delays every
burst issued after it. A snapshot burst is therefore issued only while all of
the following hold:

- the record queue holds fewer than 16 entries, including those of issued
  bursts not yet sent;
- at most one issued burst still has data beats to send;
- no other snapshot burst is outstanding;
- fewer than 15 bursts are outstanding.

Records thus keep the write channel and 15 of the 16 outstanding bursts, and
the snapshot takes the bandwidth that is left. A snapshot that waits too long
is truncated by the histogram engine's export timeout.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - AXI field
     - Value
   * - ``aw.id``
     - ring number
   * - ``aw.addr``
     - address of the burst's first entry
   * - ``aw.len``
     - beats - 1 (0 to 15)
   * - ``aw.size``, ``aw.burst``
     - 5 (32 bytes), INCR
   * - ``aw.cache``, ``aw.prot``
     - 0011 (normal, non-cacheable, bufferable), 010 (unprivileged,
       non-secure, data)
   * - ``aw.lock``, ``aw.qos``
     - 0
   * - ``w.strb``
     - all ones
   * - ``w.last``
     - on the burst's last beat
   * - ``b_ready``, ``r_ready``
     - high except in reset and the first cycle after it
   * - ``ar_valid``
     - always low

Every AXI output is a register, and no AXI input reaches an output or the
burst logic in the cycle in which it arrives. ``aw_ready`` only clears the
address register, and ``w_ready`` only moves the data beats through a two-entry
register slice. Write responses are registered at the edge and take effect one
cycle after they are accepted. The data beats of a burst may be presented
before its address is accepted.
Write responses of different rings may come in any order. Responses of one
ring must come in issue order, as AXI requires for one ID.

The interconnect and memory must return every write response within 250
cycles of the burst's last data beat. Record throughput at full load (0.76
beats per cycle) is sustained under that bound, also while a snapshot is
written. Slower responses use up the outstanding bursts, and records are then
dropped and counted.

Write errors
------------

A response other than OKAY (SLVERR, DECERR or EXOKAY) stops its ring. The
response is kept in ``error_resp``, ``error_o[ring]`` pulses for one cycle and
``stopped`` is set. The producer index stays where it was, and the responses of
the ring's other outstanding bursts change nothing. The stopped ring issues no
burst, and entries offered to it are dropped and counted.

The host restarts a stopped ring by clearing ``enable``, waiting for
``idle_o``, and setting ``enable`` again. Entries queued when the ring was
disabled are discarded. Writing resumes at the producer index, over the
entries of the failed bursts, and the producer index keeps counting from its
old value. An error response of a ring that is disabled is kept in
``error_resp`` and pulses ``error_o`` but does not set ``stopped``.

Disabling and idle
------------------

When ``enable`` is cleared the ring issues no further burst. Bursts already
issued complete with all their data beats, and their OKAY responses still
advance the producer index. Entries queued but not in a burst are discarded
once the ring's issued beats have been sent.

``idle_o`` is high when no burst is outstanding, that is no address, data beat
or write response is pending. Entries may still wait in a queue. The block may
be reset while the host stays up only after this sequence: clear ``enable`` of
all three rings, then wait for ``idle_o``. The reset input is also the
interconnect's ARESETn, so a reset in the middle of a burst resets the attached
interconnect port with the DMA. A reset clears the queues, the producer indices
and every status bit.

Record entry
------------

Entries are little-endian: bit 0 of the entry is bit 0 of the byte at the
entry's address. The record is ``klt_record_t`` as the tables and the binner
produce it.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Contents
   * - 2:0
     - ``kind``
     - message kind (``klt_kind_e``): 1 update, 2 order, 3 ack, 4 fill,
       5 seq-only
   * - 6:3
     - ``outcome``
     - outcome (``klt_outcome_e``): 0 none, 1 stored, 2 measured, 3 negative,
       4 expired, 5 missing, 6 stale, 7 unmatched, 8 duplicate (feed
       duplicates and duplicate acknowledgments), 9 subsequent fill,
       10 late fill
   * - 9:7
     - ``port``
     - receive port
   * - 10
     - ``line_b``
     - feed line B
   * - 16:11
     - ``rule``
     - flow rule
   * - 22:17
     - ``session``
     - order session
   * - 24:23
     - ``channel``
     - feed channel
   * - 30:25
     - ``stream``
     - stream of the measurement
   * - 31
     - ``meas_valid``
     - the message closed a measurement
   * - 47:32
     - ``interval``
     - interval number, low 16 bits
   * - 57:48
     - ``bin``
     - histogram bin of the measurement
   * - 59:58
     - ``ins``
     - order insert result (``klt_insert_e``): 0 none, 1 inserted,
       2 duplicate, 3 overflow
   * - 63:60
     - ``step_cnt``
     - time-base step count, low 4 bits
   * - 127:64
     - ``ts``
     - message timestamp, bits 63:0 of the 64.16 ns time
   * - 175:128
     - ``latency``
     - signed latency
   * - 191:176
     - ``cited_seq``
     - low 16 bits of the cited sequence number
   * - 255:192
     - ``ident``
     - sequence number or client order ID

Alarm entry
-----------

The alarm record ``klt_alarm_t`` is wider than an entry, so the entry leaves
out its tap-time key and bits 79:64 of its time.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Contents
   * - 5:0
     - ``stream``
     - stream
   * - 7:6
     - ``pct``
     - percentile index
   * - 17:8
     - ``threshold``
     - threshold bin
   * - 27:18
     - ``marker``
     - moving marker bin
   * - 59:28
     - ``count``
     - stream count
   * - 91:60
     - ``interval``
     - interval number
   * - 123:92
     - ``msg_idx``
     - merger index of the closing message
   * - 187:124
     - ``ts``
     - time of the closing message, bits 63:0 of the 64.16 ns time
   * - 251:188
     - ``ident``
     - zero
   * - 255:252
     - reserved
     - 0

Snapshot entry
--------------

A snapshot entry is the ``data`` field of one snapshot beat, bits 255:0, in
the order the histogram engine sends them. The layout of the beats is given in
the histogram engine's section.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Increment
     - Meaning
   * - ``ring_drop[r]``
     - one per entry of ring r dropped by the rules of `Taking entries`_
   * - ``ring_write[r]``
     - one per data beat of ring r accepted on the W channel, including beats
       of bursts that get an error response

Verification
------------

The testbench contains an AXI memory model with random ready signals and a
random or fixed write response latency, and a host model that reads every
entry below the producer index and matches it against the entries offered, in
order. The entries left out must equal the drop count. Every burst is checked
for length, size, strobes, its 4 KB page and its ring, and at most 16 bursts
may be outstanding.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - basic
     - all rings, rings that straddle 4 KB pages (page and ring-end splits
       counted), no drop
   * - bandwidth
     - records at 0.76 per cycle, write responses after 250 cycles, no record
       dropped
   * - snap_load
     - records at 0.76 per cycle and a snapshot beat offered every cycle,
       memory always ready with write responses after 2 cycles, no record
       dropped and snapshot entries written
   * - snap_load_slow
     - as snap_load with write responses after 250 cycles
   * - error
     - SLVERR on ring 0 stops it while the others run, restart by disable and
       enable, DECERR on ring 2
   * - full
     - consumers held: producers stop at the ring size, records dropped,
       snapshots held back, nothing written beyond the consumer
   * - filter
     - six random kind and outcome enable masks
   * - backpressure
     - snapshots offered every cycle with slow ready signals and responses
   * - reset
     - three resets in the middle of a burst with the memory model reset, a
       record in the first cycle after reset, then the quiesce sequence and a
       reset

Results of ``make test`` with seed 1 over 40,000 cycles:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Test
     - Records dropped
     - Snapshot beats per cycle
     - Record queue peak
   * - bandwidth
     - 0
     - none offered
     - 30
   * - snap_load
     - 0
     - 0.24
     - 30
   * - snap_load_slow
     - 0
     - 0.06
     - 30
