Registers
=========

The host reaches the block through an AXI4-Lite slave with 32-bit data and a
byte address. The C header ``klt_regs.h`` gives every offset, field and counter
index below under the same names with the prefix ``KLT_``.

Bus behaviour
-------------

Every register is 32 bits wide and aligned. Address bits 1 and 0 and the
protection bits are ignored. Bits that a register does not list read as zero,
and writes to them are ignored. The slave holds one write and one read at a
time. AW and W can arrive in either order or together. A write takes effect at
the end of the cycle after the later of its AW and W handshakes, and its B
response is valid in the cycle after that. The units see a register's new value
on their ``cfg_i`` from the cycle after the write takes effect. A read samples
the register file in the cycle after its AR handshake, and its R response is
valid in the third cycle after that handshake, except for ``RES_DATA`` (see the
results window), the registers held by the tracker and a read that waits for a
unit (see "Settings held by other units"). A read whose AR handshake comes in the
same cycle as the later write handshake, or earlier, returns the value before
that write. Reads and writes proceed independently, except that a read of a
register held by the flow table or the tracker waits for the earlier writes to
that unit (see "Settings held by other units").

Byte strobes are honoured. On a read/write register the bytes whose strobe is
low keep their value. On a write-one-to-clear, write-one-to-set or command
register a byte whose strobe is low is taken as zero, and so is a byte of the
value subtracted from a counter.

An access to an address that no register occupies, including the unused words
inside a rule, profile or threshold block and the entries beyond the
configuration's rule, profile and stream counts, gets a SLVERR response. Such a
read returns zero and such a write changes nothing, and neither reaches the flow
table or the tracker. A write to a read-only register is ignored with an OKAY
response.

While ``rst_ni`` is low the AW, W and AR ready outputs and the B and R valid
outputs are low. In the first cycle after the release every ready output is
high and every register holds its reset value, so an access can start at once.

Access types
------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RW
     - read/write
   * - RWS
     - read/write shadow copy, applied at the next applying boundary or at
       apply-now; a read returns the shadow copy
   * - RO
     - read-only
   * - W1C
     - read, write one to clear; a set event in the same cycle as the clear
       wins
   * - CMD
     - write-only command, the bits written as one act once and read as zero
   * - CNT
     - counter, a write subtracts the written value

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 16 40

   * - Offset
     - Name
     - Type
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x4B4C5441
     - block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010002
     - major version in bits 31..16, minor in 15..0
   * - 0x0008
     - ``CAPS``
     - RO
     - per ``Cfg``
     - ports (7..0), flow rules (15..8), streams (23..16), profiles (27..24),
       100G port groups present (28, always 1), inline pass-through
       present (29, always 1)
   * - 0x0010
     - ``CTRL``
     - CMD
     - 0
     - bit 0 ``APPLY``, bit 1 ``APPLY_NOW``
   * - 0x0014
     - ``STATUS``
     - RO
     - see fields
     - bit 0 ``INIT_DONE``, bit 1 ``APPLY_PENDING``, bit 2 ``DMA_IDLE``,
       bit 3 ``PORTS_DISABLED``
   * - 0x0018
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt causes, see below
   * - 0x001C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x0020
     - ``SCRATCH``
     - RW
     - 0
     - no effect
   * - 0x0100, 0x0104
     - ``TB_INCR_LO``, ``TB_INCR_HI``
     - RW
     - 0x8F5C28F6, 0x02
     - time base increment per cycle, 8.32 ns (bits 31..0 and 39..32)
   * - 0x0108, 0x010C
     - ``TB_INTERVAL_LO``, ``TB_INTERVAL_HI``
     - RW
     - 1,000,000, 0
     - interval length in ns, 34 bits (bits 31..0 and 33..32)
   * - 0x0110 to 0x0118
     - ``TB_STEP_OFFSET(0..2)``
     - RW
     - 0
     - signed step, 64.16 ns in three words (bits 31..0, 63..32, 79..64)
   * - 0x0120 to 0x0128
     - ``TB_STEP_AT(0..2)``
     - RW
     - 0
     - scheduled time of the step, 64.16 ns
   * - 0x0130
     - ``TB_SLEW_OFFSET``
     - RW
     - 0
     - signed 0.32 ns added to the increment per cycle while slewing
   * - 0x0134
     - ``TB_SLEW_CYCLES``
     - RW
     - 0
     - slew length in cycles
   * - 0x0138 to 0x0140
     - ``TB_SLEW_AT(0..2)``
     - RW
     - 0
     - scheduled time of the slew, 64.16 ns
   * - 0x0144
     - ``TB_ARM``
     - CMD
     - 0
     - bit 0 ``STEP``, bit 1 ``SLEW``
   * - 0x0148
     - ``TB_STATUS``
     - RO
     - 0
     - bit 0 step pending, bit 1 slew pending, bit 2 slew active
   * - 0x0150 to 0x0158
     - ``TB_TIME(0..2)``
     - RO
     - 
     - current time, 64.16 ns; a read of word 0 latches words 1 and 2 and
       ``TB_TAP``
   * - 0x015C
     - ``TB_TAP``
     - RO
     - 
     - tap time latched by the last read of ``TB_TIME(0)``
   * - 0x0160 to 0x0168
     - ``TB_PPS_TIME(0..2)``
     - RO
     - 0
     - time of the last PPS edge; a read of word 0 latches words 1 and 2
   * - 0x016C
     - ``TB_PPS_COUNT``
     - RO
     - 0
     - PPS edges since reset
   * - 0x0170
     - ``TB_STEP_COUNT``
     - RO
     - 0
     - steps taken since reset, modulo 256
   * - 0x0174
     - ``TB_INTERVAL_NUM``
     - RO
     - 0
     - number of the current interval
   * - 0x0178
     - ``TB_BOUNDARIES_SKIPPED``
     - RO
     - 0
     - boundaries ignored because they came too soon after the last one
   * - 0x017C
     - ``TB_INCR_CLAMPED``
     - RO
     - 0
     - cycles in which increment plus slew offset was zero or negative, so the
       increment was clamped to 2^-32 ns, saturating at 2^32 - 1
   * - 0x0200
     - ``FEED_AGE_LIMIT``
     - RWS
     - 1,000
     - feed ring age limit in 1,310.72 ns age-stamp units (21..0), applied
       as at most 2^20
   * - 0x0204
     - ``ORDER_AGE_LIMIT``
     - RWS
     - 100,000
     - order table age limit (21..0), same units and bound
   * - 0x0208
     - ``ORDER_SALT``
     - RWS
     - 0
     - order table hash salt
   * - 0x0300 to 0x0308
     - ``PCT_Q(0..2)``
     - RWS
     - see text
     - percentile q as a 0.24 fraction in bits 23..0
   * - 0x1000 + 0x20 s + 0x8 p
     - ``THRESH_CTRL(s, p)``
     - RWS
     - 0
     - threshold bin (9..0), hysteresis bin (25..16), enable (31)
   * - 0x1004 + 0x20 s + 0x8 p
     - ``THRESH_MIN_COUNT(s, p)``
     - RWS
     - 0
     - minimum stream count for an alarm
   * - 0x2000 + 0x20 r + 4 w
     - ``RULE(r, w)``
     - RWS
     - 0
     - flow rule r, words 0 to 6
   * - 0x3000 + 0x80 f + 4 w
     - ``PROFILE(f, w)``
     - RWS
     - 0
     - extractor profile f, words 0 to 4 and 8 to 15
   * - 0x4000 + 0x10 n
     - ``PORT_CTRL(n)``
     - RW
     - 0
     - bit 0 ``ENABLE``
   * - 0x4004 + 0x10 n
     - ``PORT_MAX_LEN(n)``
     - RW
     - 1,522
     - maximum frame length in bytes, 14 bits
   * - 0x4008 + 0x10 n
     - ``PORT_CORR_PS(n)``
     - RW
     - 0
     - signed static timestamp correction in ps
   * - 0x4080
     - ``PORT_GROUP_MODE``
     - RW
     - 0
     - bit g requests 100G mode for port group g (1..0)
   * - 0x4084
     - ``PORT_GROUP_STATUS``
     - RO
     - 0
     - bit g is set while group g runs in 100G mode (1..0)
   * - 0x4090
     - ``INLINE_CTRL``
     - RW
     - see text
     - ``ENABLE`` of transmit port q in bit q (7..0), ``MODE_100G`` (8);
       held in the link domain
   * - 0x4094
     - ``INLINE_STATUS``
     - RO, W1C
     - see text
     - ``LINK_READY`` (0), ``LINK_RESET`` (1, W1C), ``MODE_100G`` in effect
       (2), ``FORWARDING`` of transmit port q in bit 8 + q (15..8)
   * - 0x5000 + 0x40 k
     - ``RING_BASE_LO(k)``
     - RW
     - 0
     - ring base address bits 31..0
   * - 0x5004 + 0x40 k
     - ``RING_BASE_HI(k)``
     - RW
     - 0
     - ring base address bits 63..32
   * - 0x5008 + 0x40 k
     - ``RING_SIZE_LOG2(k)``
     - RW
     - 0
     - log2 of the ring size in 32-byte entries, 5 bits
   * - 0x500C + 0x40 k
     - ``RING_CTRL(k)``
     - RW
     - 0
     - bit 0 ``ENABLE``
   * - 0x5010 + 0x40 k
     - ``RING_CONSUMER(k)``
     - RW
     - 0
     - consumer index, written by the host
   * - 0x5014 + 0x40 k
     - ``RING_PRODUCER(k)``
     - RO
     - 0
     - producer index
   * - 0x5018 + 0x40 k
     - ``RING_STATUS(k)``
     - RO
     - 0
     - bit 0 stopped, bits 5..4 the last error response that the ring acted
       on, kept until reset
   * - 0x50C0
     - ``EXPORT_KIND_EN``
     - RW
     - 0xFF
     - record ring, one enable per message kind code
   * - 0x50C4
     - ``EXPORT_OUTCOME_EN``
     - RW
     - 0xFFFF
     - record ring, one enable per outcome code
   * - 0x50C8
     - ``EXPORT_SNAP_TIMEOUT``
     - RW
     - 4,096
     - snapshot bus wait limit in cycles
   * - 0x6000
     - ``LIVE_REQ``
     - RW
     - 0
     - stream number (5..0); a write starts a request
   * - 0x6004
     - ``LIVE_STATUS``
     - RO
     - 0
     - bit 0 ``DONE``, bit 1 ``BUSY``, bit 2 ``REFUSED``
   * - 0x6008 to 0x6030
     - ``LIVE_*``
     - RO
     - 0
     - live statistics, see below
   * - 0x6040
     - ``CONV_REQ``
     - RW
     - 0
     - stream (5..0), percentile (9..8); a write starts a request
   * - 0x6044
     - ``CONV_STATUS``
     - RO
     - 0
     - bit 0 ``DONE``, bit 1 ``BUSY``, bit 2 ``REFUSED``
   * - 0x6048, 0x604C
     - ``CONV_VALUE_LO``, ``CONV_VALUE_HI``
     - RO
     - 0
     - converted value, 30.16 ns in 46 bits (bits 31..0 and 45..32)
   * - 0x6050
     - ``CONV_FLAGS``
     - RO
     - 0
     - bit 0 underflow, bit 1 overflow, bit 2 empty
   * - 0x6080
     - ``RES_ADDR``
     - RW
     - 0
     - results word address, 12 bits
   * - 0x6084
     - ``RES_DATA``
     - RO
     - 
     - results word at ``RES_ADDR``
   * - 0x7000 + 0x8 p + 4 h
     - ``ALARM_STATUS(p, h)``
     - W1C
     - 0
     - alarm of stream 32 h + i and percentile p in bit i
   * - 0x8000 + 4 i
     - ``CNT(i)``
     - CNT
     - 0
     - counter i, see the counter table

In the reduced configuration the rule, profile and stream ranges end at 16
rules, 4 profiles and 4 streams, and the addresses beyond them, including
``ALARM_STATUS(p, 1)`` and ``CNT(384 + s)`` for s of 4 or more, are unmapped.

Control and status
------------------

Writing 1 to ``CTRL.APPLY`` sets ``APPLY_PENDING``. The time base then marks the
next interval boundary as applying. In the cycle of that boundary's pulse P, in
which its token leaves the time base with ``apply`` set, ``APPLY_PENDING``
clears, the table settings are copied to their applied copy and the flow table
and the tracker start their own apply. The applied table settings are visible
from the next cycle. A shadow write that takes effect in P or later misses that
apply. The time base takes the apply flag of a boundary from ``APPLY_PENDING``
in the cycle P - 1, so an apply request that takes effect in P - 1 or in P
leaves ``APPLY_PENDING`` set, and the following boundary applies.

Writing 1 to ``CTRL.APPLY_NOW`` applies every shadow copy at once when
``PORTS_DISABLED`` is set (every port's ``ENABLE`` is 0). The applied table
settings and the one-cycle apply-now pulse to the other units appear in the
cycle after the write takes effect, and a pending apply is cleared. While any
port is enabled the command is ignored. Writing both bits at once acts as
``APPLY_NOW`` when it is accepted and as ``APPLY`` otherwise.

The shadowed settings are the flow rules and extractor profiles, which the flow
table holds, the percentiles and thresholds, which the tracker holds, and the
table settings (``FEED_AGE_LIMIT``, ``ORDER_AGE_LIMIT``, ``ORDER_SALT``), which
stay in the register block. The order table uses the applied table settings
from the second cycle after the apply, and the feed store uses the age limit
for its decisions from the third, for every event they handle from then on,
including events still in the pipeline with earlier keys. A changed
salt loses the orders in the table, so it should only be changed with apply-now
on an idle block.

The age limit fields hold 22 bits and read back as written, but the tables
accept a limit of at most 2^20 (``KLT_AGE_LIMIT_MAX``). A larger value is
applied as 2^20.

``INIT_DONE`` is set once the tables have finished their initialization sweep
after reset. ``DMA_IDLE`` is set while the export DMA has no burst outstanding.

Settings held by other units
----------------------------

``RULE`` and ``PROFILE`` are kept by the flow table, and ``PCT_Q``,
``THRESH_CTRL`` and ``THRESH_MIN_COUNT`` by the tracker, each in a pending
(shadow) and an active copy. The register block decodes the address and passes
every access of a mapped word to its unit with the byte strobes. Only one word
crosses to each unit per cycle. A unit refuses host accesses while it applies,
from the pulse cycle P until its new copy is in place (the hold). Outside a
hold a write to such a register takes effect and is answered with the usual
timing, and a read of the flow table answers with the usual timing. A read of
the tracker answers two cycles later than a read of a local register, or one
cycle later in the reduced configuration.

Each of the two units has a one-entry write buffer in the register block. A
write that the unit refuses is taken into the buffer and answered at once, and
the buffer passes it on when the hold ends. Let E be the first cycle after the
hold. A second write to the same unit while the buffer is full is taken and
answered with B valid in E + 2, and the slave takes no other write until then.
Because the slave holds one write at a time, that write also holds back every
later write to any register, including ``IRQ_STATUS`` and ``ALARM_STATUS``.
Reads of other registers are not affected.

Accesses to one unit reach it in the order of their handshakes, and a read
whose AR handshake comes in the same cycle as the later handshake of a write
comes first. A read therefore returns every write to the same unit whose
handshake came before it, also when that write still waits in the buffer, and
none that came after it. A write after a waiting read is still answered at
once, since it goes to the buffer.

A held read of the flow table has R valid in E + 2, one cycle later for each
write to the same unit taken before it (buffered or held), and a held read of
the tracker two cycles later than that, or one cycle later in the reduced
configuration. The holds from P are about as follows. The hold of the flow table lasts until every port's
watermark has passed the boundary key and the pending copy has been loaded,
which is about four cycles after the watermarks. The hold of the tracker lasts
until the swap with ``apply`` has passed its update stage and the 64 streams
have been copied (see the tracker section). The watermarks pass the boundary
key once the last event with an earlier key has left the parser's event queue,
so the holds depend on the traffic in flight at P.

At worst every port has frames with keys before the boundary key still to be
extracted at P. The last of them ends at most 191 cycles after P (``max_len``
of 1,522 bytes) and reaches the parser within the front end's 48 cycles. From
then on every uncommitted frame of the port lies in its payload buffer of 4,096
bytes, which the parser extracts at one message per cycle plus about 8 cycles
per frame without waiting for the merger. That takes about 700 cycles for
six-byte messages and about 4,000 cycles for one-byte messages, so every frame
with an earlier key has committed by P + T_C, with T_C about 940 or 4,240
cycles. Events released before P + T_C do not count against the hold, however
often the event queues refilled, and each queue then holds at most 256 events.
The merger releases those 8 x 256 events at 255 per 256 cycles in 2,056
cycles, and the watermarks, the release and the load add about 12 cycles. A
larger ``max_len`` adds its further wire time at 8 bytes per cycle.

For the tracker the table adds the two events per port that the merger can
still hold, the token's path from the merger to the histogram update (about 60
cycles by the latency budget), up to 63 entries of the histogram engine's queue
and the copy of 65 cycles. The bounds are derived from these figures and from
the parser and merger sections. A measured figure names the top-level test
(``make test``) that gives it.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Traffic at P
     - Flow table hold
     - Tracker hold
   * - idle block
     - 10 cycles
     - 200 cycles
   * - one 1,522-byte frame of six-byte messages keyed just before the
       boundary key, other ports loaded (merger section, Long frames)
     - 540 cycles
     - 730 cycles
   * - full event queues and payload buffers of six-byte messages on eight
       ports, keyed before the boundary key
     - 3,010 cycles (7.7 us), measured 2,497 (``top_rule_hold_full``)
     - 3,220 cycles (8.2 us), measured 2,587 (``top_thresh_hold_full``)
   * - the same with one-byte messages
     - 6,310 cycles (16.2 us)
     - 6,520 cycles (16.7 us)

Apply-now starts the same load in the units without waiting for watermarks,
and the hold then lasts two cycles in the flow table and 66 cycles in the
tracker. Writes still waiting at an apply-now reach the pending copy after it
and take effect at the next apply.

Interrupts
----------

``irq_o`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. It follows a change of either register by one cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Set by
   * - 0
     - ``ALARM``
     - any percentile alarm (the alarm also sets its ``ALARM_STATUS`` bit)
   * - 3..1
     - ``RING_ERROR(k)``
     - every cycle in which ring k reports an error response
   * - 4
     - ``APPLY_DONE``
     - an apply at a boundary or an accepted apply-now
   * - 5
     - ``PPS``
     - a PPS edge (``TB_PPS_COUNT`` changes)
   * - 6
     - ``LIVE_DONE``
     - live statistics arriving
   * - 7
     - ``CONV_DONE``
     - a host conversion result arriving
   * - 8
     - ``LINK_RESET``
     - ``INLINE_STATUS.LINK_RESET`` as seen by the register block rising
       from 0 to 1 (see Inline pass-through)

Inline pass-through
-------------------

``INLINE_CTRL`` and ``INLINE_STATUS`` belong to the link domain, which the
pass-through section describes. A read returns the link domain's settings and
state as the register block sees them through two-stage synchronizers, so a
read follows the link domain by two cycles and reads zero in the first two
cycles after ``rst_ni`` releases. Bits 7..0 and 8 of ``INLINE_CTRL`` read the
enables and the mode in effect. Neither register has a reset value of its own,
since ``rst_ni`` leaves the link domain as it is. After ``rst_link_ni`` and
once the link domain is ready, ``INLINE_CTRL`` reads 0 and ``INLINE_STATUS``
reads 0x00000003 (``LINK_READY`` and ``LINK_RESET``). An enable bit of ports 4h + 1 to 4h + 3 is kept
in 100G inline mode but has no effect there.

A write to either register is sent to the link domain through the host port.
A write to ``INLINE_CTRL`` loads the enables and the mode, and a byte whose
strobe is low keeps the value that ``INLINE_CTRL`` reads when the request is
raised. A write to ``INLINE_STATUS`` clears ``LINK_RESET`` when bit 1 is
written as 1 and changes no setting. Such a write is decided in the first
cycle w, from the cycle in which an ordinary write would take effect on, in
which the register block's synchronizers have settled (from the third cycle
after ``rst_ni`` releases) and the previous inline handshake has closed (its
acknowledge is seen low).

- If ``LINK_READY`` is seen low in cycle w, the write changes nothing and its
  SLVERR response is valid in cycle w + 1.
- Otherwise the request is raised and is high from cycle w + 1. The link
  domain loads the word in cycle w + 3 if it is ready then, and the OKAY
  response is valid in cycle b = w + 7, the cycle after the acknowledge is
  seen. The new settings switch the source words received from cycle b - 4 on.
- If ``LINK_READY`` is seen low while the response waits, because the link
  domain was reset, the response is SLVERR in the next cycle and the request
  drops, also when the acknowledge is seen in the same cycle. Such a write
  leaves no trace on the transmit ports.

Without waits, a write whose later handshake comes in cycle h is decided in
cycle w = h + 1 and answered in cycle h + 8. While the link domain is held in
reset a write is therefore answered at once with SLVERR and never waits on it.
A read of ``INLINE_CTRL`` that samples in cycle w + 6 or later sees the load
of cycle w + 3, and one that samples earlier sees the settings before it.

``LINK_RESET`` is set in the link domain by its reset and stays set until the
host clears it, so a reset of the link domain while ``rst_ni`` was also low is
still reported. The ``LINK_RESET`` interrupt status bit is set in the cycle in
which the register block sees ``LINK_RESET`` rise, and after ``rst_ni`` a
``LINK_RESET`` still set is seen to rise when the synchronizers settle.

The forwarded-frame counter of transmit port q (``CNT(464 + q)``) adds one for
each /S/ that the port sent in a frame start position, up to two in a cycle at
25G. It counts characters on the wire, not frames that the measurement path
accepts, so an /S/ that the front end takes as an error (at 100G, for example,
an /S/ in lane 1 right after a start in lane 3) is counted too. An /S/ sent in cycle c is the counter's increment in cycle c + 2 (see
Counters), so a read includes every /S/ sent at least three cycles before the
cycle in which the read samples. The counter is reset by ``rst_ni`` only, and
counts every /S/ sent from the first cycle after the release.

Time base
---------

The time base registers act at once on its inputs, without shadowing. Writing
1 to ``TB_ARM.STEP`` or ``TB_ARM.SLEW`` gives the time base a one-cycle arm
pulse, and it takes the step or slew with the offset, cycle count and
scheduled time held in the registers at that cycle. The software writes those
first. The increment is 8.32 ns, and its reset value is 2.56 ns.

Three rules of the time base delay what a write requests. A new interval
length takes effect 134 cycles after the write that changes it, a step fires no
earlier than 135 cycles after its arm or after a new length took effect (see the
time base specification, Interval boundaries), and a slew fires no earlier than
4 cycles after its arm (see the time base specification, Steps and slews). A length that changes both
``TB_INTERVAL_LO`` and ``TB_INTERVAL_HI`` takes effect 134 cycles after the
second of the two writes.

The time wraps from 2^64 ns to 0, and the scheduled step and slew times are
compared with it across the wrap. A scheduled time less than 2^63 ns behind the
time counts as reached, so software that arms a step for now should write the
current time rather than 0 (see the time base specification, Time
arithmetic).

A read of ``TB_TIME(0)`` returns bits 31..0 of the current time and latches bits
79..32 into ``TB_TIME(1)`` and ``TB_TIME(2)`` and the tap time into ``TB_TAP``,
all from the same cycle in which the read samples the register file.
``TB_PPS_TIME`` works the same way for the PPS capture.
Word 2 of a time holds bits 79..64 in its bits 15..0, sign-extended for the
step offset.

Ports
-----

``PORT_CTRL.ENABLE`` and ``PORT_MAX_LEN`` take effect at the next frame start of
the port. A write to ``PORT_CORR_PS`` is ignored while the port's ``ENABLE`` is 1,
because a change of correction under traffic would let the port's timestamps
decrease.

Port groups
~~~~~~~~~~~

Ports 4g to 4g+3 form port group g (g = 0, 1). A group runs either as four 25G
ports or as one 100G port numbered 4g. ``PORT_GROUP_MODE`` bit g requests 100G
mode for group g and ``PORT_GROUP_STATUS`` bit g shows the mode in effect. Both
groups leave reset in 25G mode.

A write to ``PORT_GROUP_MODE`` changes bit g only when ``PORT_CTRL(n).ENABLE``
is 0 for all four ports of group g in the cycle in which the write takes effect.
Otherwise bit g keeps its value, as a write to ``PORT_CORR_PS`` does while its
port is enabled, and the write is still answered with OKAY. The two bits are
judged apart, so one write can change one group and leave the other. A byte
whose strobe is low keeps its bits.

The requested mode goes to the port groups in the cycle after the write takes
effect. A group takes the new mode only when its lane front ends, its wide front
end, its dealer buffers and its four parsers hold no frame and no TCP write-back
of its parsers is outstanding. Committed events that still wait in the event
queues do not delay the change. ``PORT_GROUP_STATUS`` shows the mode register
of each group unregistered, so a read that samples the register file in the
first cycle of the new mode returns it.

Software must keep all four ports of the group disabled from the write until
the status bit shows the requested mode, and may then enable the port. An
``ENABLE`` write that takes effect in the cycle after the status bit changed is
already safe. If a port of the group is enabled before that, the change still
takes effect in the first cycle in which the group holds nothing, which can fall
between two frames of that port.

In 100G mode the enable, maximum length and static correction of port 4g are
those of the 100G port, and its front-end counters (index 16 n + j) count the
100G port. The settings of ports 4g+1 to 4g+3 are ignored, and their front-end
counters count nothing, because their front ends see idle. Increments caused by
words presented before the change are the exception. A frame that a lane front
end was still handling when the group changed to 100G (a discard, for example)
is still counted on its own port after the change. The settings stay
writable under the usual rules, so ``PORT_CORR_PS`` of such a port still follows
its own ``ENABLE`` bit, and ``PORTS_DISABLED`` still looks at all eight
``ENABLE`` bits. The parser counters stay per parser (index 128 + 16 n + j), so
each of the four parsers of a 100G port counts the frames dealt to it.

Flow rules
----------

Rule r occupies seven words. The fields mirror ``klt_rule_t``.

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 60

   * - Word
     - Field
     - Bits
     - Meaning
   * - 0
     - ``VALID``
     - 0
     - rule takes part in matching
   * - 0
     - ``VLAN_EN``
     - 1
     - the outer VLAN ID must equal ``VLAN_ID``
   * - 0
     - ``SPORT_EN``, ``DPORT_EN``
     - 2, 3
     - the L4 source or destination port must equal ``SPORT`` or ``DPORT``
   * - 0
     - ``PORT_MASK``
     - 15..8
     - bit n admits frames of port n
   * - 0
     - ``PROTO``
     - 23..16
     - IPv4 protocol, must be equal
   * - 1
     - ``VLAN_ID``
     - 11..0
     - outer VLAN ID
   * - 1
     - ``SRC_PLEN``, ``DST_PLEN``
     - 21..16, 29..24
     - prefix lengths, 0 matches any address, 32 and above the whole address
   * - 2, 3
     - ``SRC_IP``, ``DST_IP``
     - 31..0
     - IPv4 addresses
   * - 4
     - ``SPORT``, ``DPORT``
     - 15..0, 31..16
     - L4 ports
   * - 5
     - ``ROLE``
     - 1..0
     - 0 none, 1 feed, 2 order entry
   * - 5
     - ``PROFILE``
     - 6..4
     - extractor profile
   * - 5
     - ``CHANNEL``
     - 9..8
     - feed channel
   * - 5
     - ``CHANNEL_FROM_FIELD``, ``LINE_B``, ``INBOUND``
     - 12, 13, 14
     - channel taken from the message, line B, inbound order direction
   * - 5
     - ``SESSION``
     - 21..16
     - order session
   * - 6
     - ``STREAM_A``, ``STREAM_B``, ``STREAM_C``
     - 5..0, 13..8, 21..16
     - stream numbers
   * - 6
     - ``STREAM_A_EN``, ``STREAM_B_EN``, ``STREAM_C_EN``
     - 7, 15, 23
     - stream enables

Extractor profiles
------------------

Profile f occupies words 0 to 4 and 8 to 15 of a 32-word block. A field
descriptor takes 16 bits: offset in bits 4..0, width in bytes in bits 11..8 and
big-endian in bit 12.

.. list-table::
   :header-rows: 1
   :widths: 10 30 14 46

   * - Word
     - Field
     - Bits
     - Meaning
   * - 0
     - ``FIRST_OFFSET``
     - 10..0
     - payload offset of the first message
   * - 0
     - ``SEQ_PER_PACKET``, ``PKT_SEQ_BIG_ENDIAN``
     - 16, 17
     - sequence number from the packet header plus message index
   * - 0
     - ``PKT_SEQ_WIDTH``
     - 23..20
     - packet sequence width in bytes
   * - 1
     - ``PKT_SEQ_OFFSET``
     - 10..0
     - payload offset of the packet sequence number
   * - 1
     - ``LEN_ADJUST``
     - 23..16
     - signed adjustment added to the length field
   * - 1
     - ``MIN_LEN``
     - 31..24
     - minimum message length
   * - 2
     - length field, type field
     - 15..0, 31..16
     - field descriptors
   * - 3
     - channel field, sequence field
     - 15..0, 31..16
     - field descriptors
   * - 4
     - client order ID field
     - 15..0
     - field descriptor
   * - 8 + e
     - type map entry e: ``VALUE``, ``KIND``, ``VALID``
     - 15..0, 18..16, 31
     - type value, message kind (1 update, 2 order, 3 ack, 4 fill,
       5 seq-only), entry valid

Percentiles and thresholds
--------------------------

The reset values of ``PCT_Q`` are 0x800000 (p50), 0xFD70A4 (p99) and 0xFFBE77
(p99.9). ``THRESH_CTRL(s, p).ENABLE`` enables the alarm of percentile p of
stream s in the tracker. Threshold and hysteresis are bin numbers.

Export
------

Ring k is 0 for records, 1 for snapshots and 2 for alarms. ``RING_BASE``,
``RING_SIZE_LOG2`` and the ring's own settings (``EXPORT_KIND_EN`` and
``EXPORT_OUTCOME_EN`` for ring 0, ``EXPORT_SNAP_TIMEOUT`` for ring 1) change only
while the ring's ``ENABLE`` is 0, and a write at another time is ignored.
``RING_CONSUMER`` and ``RING_CTRL`` can be written at any time.
``RING_PRODUCER`` and ``RING_STATUS`` come from the export DMA.

Live statistics and host conversion
-----------------------------------

A write to ``LIVE_REQ`` while ``LIVE_STATUS.BUSY`` is 0 stores the stream,
clears ``DONE`` and ``REFUSED``, sets ``BUSY`` and sends one request to the
histogram engine. When the statistics return, ``BUSY`` clears, ``DONE`` sets,
the ``LIVE_DONE`` interrupt is raised and the holding registers take the
values. A write while ``BUSY`` is 1 is refused. It sets ``REFUSED`` and changes
nothing else, and the request in progress keeps its stream. ``REFUSED`` stays
set until the next accepted request.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Offset
     - Name
     - Value
   * - 0x6008
     - ``LIVE_COUNT``
     - samples binned
   * - 0x600C
     - ``LIVE_NEG_COUNT``
     - negative latencies
   * - 0x6010, 0x6014
     - ``LIVE_MIN(0..1)``
     - minimum latency, 40.16 ns (bits 31..0, 55..32)
   * - 0x6018, 0x601C
     - ``LIVE_MAX(0..1)``
     - maximum latency, 40.16 ns
   * - 0x6020 to 0x6028
     - ``LIVE_SUM(0..2)``
     - sum of latencies, 96 bits
   * - 0x602C, 0x6030
     - ``LIVE_SUM_LOG2(0..1)``
     - sum of log2, 64 bits

``CONV_REQ`` starts the conversion of a live tracked marker (stream and
percentile) to nanoseconds. A write while ``CONV_STATUS.BUSY`` is 0 and with a
percentile below 3 stores the fields, clears ``DONE`` and ``REFUSED``, sets
``BUSY`` and sends one request to the percentile tracker. When the converted
value returns, ``BUSY`` clears, ``DONE`` sets, the ``CONV_DONE`` interrupt is
raised and ``CONV_VALUE_LO``, ``CONV_VALUE_HI`` and ``CONV_FLAGS`` take the
result. Requests are not queued. A write while ``BUSY`` is 1, or with
percentile 3, is refused. It sets ``REFUSED`` and changes nothing else, and the
request in progress keeps its fields. ``REFUSED`` stays set until the next
accepted request.

The time to the answer does not depend on the load, because the tracker serves
the request beside the histogram updates and the conversion unit takes it
within one cycle of the scan results. Let H be the cycle of the later of the
write's AW and W handshakes. ``DONE`` and the ``CONV_DONE`` interrupt status
are set at the end of cycle H + 63 or H + 64, the latter when the request meets
a scan result in the conversion unit. A read of ``CONV_STATUS`` whose AR
handshake comes in cycle H + 64 or later therefore returns ``DONE`` = 1.

Results window
--------------

The conversion results of the last finished interval are read through a
window. A read of ``RES_DATA`` sends ``RES_ADDR`` to the conversion unit, holds
the R response until the word returns and then increments ``RES_ADDR`` (modulo
4,096), so consecutive reads walk the results. The word layout of the address
belongs to the conversion unit. When no word returns within 64 cycles the read
ends with SLVERR and zero data and ``RES_ADDR`` is not incremented.

Every read sent to the conversion unit carries a 4-bit tag, one more (modulo
16) than the tag of the read before it, and the word is taken only when it
returns with the tag of the read that waits. A word that returns after its read
has timed out is therefore dropped, and none of the next 15 reads takes it. The
conversion unit answers every read after exactly three cycles, so inside the
block no word returns later than that.

Alarm status
------------

An alarm of stream s and percentile p sets bit s mod 32 of
``ALARM_STATUS(p, s / 32)`` and the ``ALARM`` interrupt status bit.

Counters
--------

Every counter is 32 bits and saturates at 2^32 - 1. A write of value v changes
a count c with increment i in the same cycle to clamp(c + i - v, 0, 2^32 - 1),
so an increment is never lost. Counters reset to zero. The index i of a counter
gives its address 0x8000 + 4 i. Unlisted indices are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Index
     - Counters
   * - 16 n + j
     - port n front end: j = 0 frames, 1 bytes, 2 CRC errors, 3 runts,
       4 oversize, 5 error characters, 6 truncated, 7 link faults, 8 discards
   * - 16 n + 9, n = 0, 4
     - port n dealer: 100G frames dropped whole, for lack of free space, over
       the wait limit or without a free slot
   * - 128 + 16 n + j
     - port n parser: j = 0 non-IP, 1 IP checksum errors, 2 IP fragments,
       3 neither UDP nor TCP, 4 no rule, 5 messages, 6 framing errors,
       7 unmapped types, 8 FIFO drops, 9 rollbacks, 10 TCP retransmissions,
       11 TCP gaps, 12 TCP carry drops, 13 TCP resync failures,
       14 stale TCP write-backs
   * - 128 + 16 n + 15
     - port n parser: 100G frames dealt to the parser
   * - 256, 257
     - merger: late events, skew exclusions
   * - 272 + 16 c + j
     - feed channel c: j = 0 stored, 1 A/B measured, 2 A wins, 3 B wins,
       4 duplicates, 5 stale, 6 gaps, 7 missing messages, 8 late fills,
       9 tick-to-trade measured, 10 tick-to-trade expired,
       11 tick-to-trade missing, 12 scrubbed
   * - 336 + j
     - order table: j = 0 inserted, 1 duplicate orders, 2 overflow,
       3 acks measured, 4 fills measured, 5 duplicate acks,
       6 subsequent fills, 7 unmatched, 8 expired, 9 negative, 10 scrubbed
   * - 352, 353
     - histogram engine: probes, truncated snapshots
   * - 384 + s
     - histogram engine: updates of stream s dropped at the queue
   * - 448
     - histogram engine: marker misses found by the exact scan
   * - 449, 450
     - tracker: alarms, alarm records dropped
   * - 456 + k
     - export: entries of ring k dropped
   * - 460 + k
     - export: entries of ring k written
   * - 464 + q
     - transmit port q: frames forwarded (see Inline pass-through)

The byte counter adds the frame length, and the missing-messages counter adds
the size of the gap. Every other counter adds one per event, and one increment
can carry several events, such as the up to three ``miss`` flags of one scan
result or three lost alarm records. An increment reaches the counter one cycle
after the unit reports it.

A front-end counter of port 4g adds the increments of the lane front end of
port 4g and of both verdict slots of the wide front end of group g, all three
in the same cycle when they come together. The wide front end reports up to two
frames in one cycle, so one of these counters can grow by two (or, for the byte
counter, by the sum of both frame lengths) in a cycle. The dealer counters of
group g are those of port 4g (drops) and of the parsers 4g to 4g+3 (frames
dealt to parser 4g + i). They count frames of the 100G port only.
