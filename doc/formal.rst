Formal proofs
=============

The event merger, the export DMA, the FIFOs, the histogram engine's
counting and the frame dealer are proved with SymbiYosys at small sizes, where
requests meet after a few cycles. Each proof has a folder
in ``dv/formal`` holding a harness module, its ``.sby`` file and a random
testbench. The harness instantiates the unit with a reduced configuration,
models the units around it, states their contract as assumptions and states
every property as an assertion. ``make formal`` runs every proof and then every
harness testbench under the second simulator, whose command is kept with the
other tool commands in ``tools/``. It fails when a proof fails, ends with an
error or is left undecided, or when a testbench fails. The whole run took 11
minutes 28 seconds on two cores of a heavily loaded machine, of which the frame
dealer's proofs took 6 minutes 12 seconds, and the work
folders go to ``build/formal``.

Yosys reads the sources with ``read_slang``, which takes immediate assertions
and a clocked ``assert property`` of one expression. Each property is therefore
computed as a signal in the harness and asserted in that form under the
``FORMAL`` define. The same property is also written as concurrent SVA in the
other branch of the define, and the harness testbench runs it with random
legal stimulus, reset in mid-traffic and a reference of its own. Those
testbenches are listed in ``dv/formal/tests.txt`` and run in ``make test``
under Verilator as well. ``read_slang`` defines ``SYNTHESIS``, so the units' own
assertions take part in the simulations only.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 18 38 14 14 16

   * - Proof (task)
     - Size
     - Engine
     - Depth
     - Result
   * - fifo (depth1, depth3, depth4)
     - ``klt_fifo`` with 3-bit words and 1, 3 or 4 entries
     - abc pdr
     - unbounded
     - proved
   * - fifo (head2, head3, head4)
     - ``klt_fifo`` with a registered head, 3-bit words and 2, 3 or 4 entries
     - abc pdr
     - unbounded
     - proved
   * - fifo (ram4, ram5)
     - ``klt_fifo_ram`` with 3-bit words and 4 or 5 entries, one-cycle RAM
       reads
     - abc pdr
     - unbounded
     - proved
   * - fifo (ram4_read2, ram5_read2, ram6_read2)
     - ``klt_fifo_ram`` with 3-bit words and 4, 5 or 6 entries, two-cycle RAM
       reads
     - abc pdr
     - unbounded
     - proved
   * - merger (order)
     - two ports, skew 4 cycles (8 columns), one idle slot in 8 cycles
     - smtbmc bitwuzla
     - 13 cycles
     - no failure
   * - merger (strict)
     - as order, with no port ever left out
     - smtbmc bitwuzla
     - 13 cycles
     - no failure
   * - export (any_restart)
     - bursts of at most 4 beats, 4 outstanding, record queue 4, alarm
       queue 2, snapshot queue 8, rings of 1 to 8 entries
     - smtbmc bitwuzla
     - 11 cycles
     - no failure
   * - export (slow_restart)
     - as any_restart, with a ring enabled again no earlier than two cycles
       after its error flush ends
     - smtbmc bitwuzla
     - 11 cycles
     - no failure
   * - hist (counts)
     - two streams, input queue of 4 entries, one tracked stream and bin
     - abc bmc3
     - 12 cycles
     - no failure
   * - hist (others)
     - as counts
     - abc bmc3
     - 20 cycles
     - no failure

   * - dealer (deliver)
     - 16-word buffer per parser (``DealBufBytes`` = 128), 4 frame slots
       (``PayloadBufDepth`` = 32), two-cycle bank reads
     - smtbmc bitwuzla
     - 14 cycles
     - no failure
   * - dealer (room)
     - 8-word buffer per parser (``DealBufBytes`` = 64), 4 frame slots,
       two-cycle bank reads
     - smtbmc bitwuzla
     - 16 cycles
     - no failure
   * - dealer (hint)
     - as deliver
     - smtbmc bitwuzla
     - 15 cycles
     - no failure
   * - dealer (wrap)
     - as room, cover of a ring wrap
     - smtbmc bitwuzla
     - 13 cycles
     - reached in cycle 12

A bounded proof shows that no assertion fails in the stated number of cycles
from reset. In every proof but the dealer's, reset may be asserted again in any
cycle, so every state reachable within the depth after a mid-traffic reset is
covered too. The dealer's proofs assert reset in cycle 0 only (see its
section), so its resets in traffic rest on the simulation twin and the unit
tests.

FIFO
----

Every unit instantiates ``klt_fifo``, which holds up to 4,096 bits
(``klt_pkg::RamFlopMaxBits``) in flops and builds ``klt_fifo_ram`` above
that. The flop form reads its array through a multiplexer, or, with
``RegisteredHead`` set, keeps the oldest entry in a register of its own and
writes the rest through a one-hot pointer. ``klt_fifo_ram`` keeps one head
register per cycle of RAM read latency plus one. Every shipped FIFO above
4,096 bits reads its RAM in two cycles.

The proofs cover the plain flop form, the registered head and the
register-file FIFO. At proof sizes ``klt_fifo`` would choose flops, so the
harness instantiates ``klt_fifo_ram`` directly and sets its ``Latency``
parameter, which the RAM wrapper takes in place of the latency of its size.
With a two-cycle read and 4 to 6 entries, the head has three slots and the RAM
holds up to 3 entries, so pushes that bypass the RAM, reads in flight and
flushes meet in every order. The choice by size within ``klt_fifo`` is not
proved. It is exercised by the unit and top-level tests at the shipped sizes.

All forms take the same harness and the same properties. The harness tracks
one token. Its value is chosen while in reset, and the assumption is that it
is pushed at most once until the next reset. When the token is pushed, the
harness records how many entries are ahead of it and counts them down as they
are popped.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - count
     - ``count_o`` equals pushes less pops since reset or the last flush
   * - full and empty
     - ``push_ready_o`` is low exactly when the count equals the depth, and
       ``pop_valid_o`` is high exactly when the count is not zero
   * - token order
     - a pop shows the token value only when every entry pushed before the
       token has been popped, so the token is never duplicated or reordered
   * - token not lost
     - the pop that follows the last entry ahead of the token shows the token
   * - entries ahead
     - while the token is held, fewer entries are ahead of it than are held

A flush discards every entry, including a push in the same cycle.

Event merger
------------

The merger is proved with two ports and a ``klt_cfg_t`` whose skew is 4
cycles and whose scrub period is 8 cycles. Events carry their port and a
per-port sequence number. The environment keeps the merger's contract:

- tap time starts at 16 columns and advances by 2 every cycle, so keys wrap
  through zero within the depth;
- an event offered and not taken is offered again unchanged;
- the keys of one port never decrease, and a watermark never decreases;
- an event that becomes visible has a key at or after its port's watermark of
  the previous cycle;
- every watermark and every offered key lies within 16 columns before tap
  time;
- a boundary comes only while no token is held, and its key is the tap time;
- in the strict task, no port lags tap time by more than the skew.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - order
     - every release that is not late comes at or after the previous one in
       key order, with the token before events of its key and events of one
       key by ascending port
   * - release rule
     - when an item is released in order, every other port holds an event
       that comes after it, or has a watermark past it (at or past it for the
       token), or is left out for lagging
   * - port order
     - the events of each port leave in the order they were taken, each
       exactly once, and only events that were taken
   * - token
     - the token is released once per boundary, with the boundary's key, and
       never late
   * - tracked event
     - an event chosen by the environment is released no later than 8 cycles
       after every other port's watermark has passed its key, not counting
       cycles that release a late event
   * - no late event
     - in the strict task, no event is released late

Export DMA
----------

The export proof has three rings whose base is a multiple of 32 bytes and
whose size is 1 to 8 entries, so both the 4 KB boundary and the ring end fall
within a few bursts. Ring enables change freely. The host keeps its consumer
index between ``producer - size`` and ``producer`` and only advances it, and
base and size stay fixed until the next reset. The block registers its settings
also in reset and acts on the copy of the last reset cycle, so these rules
apply from that cycle on. The interconnect raises AW and W ready
at will and answers a burst of a ring only after its address and last data
beat have been accepted, in order per ring, with OKAY or an error.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - address held
     - AW valid and payload stay unchanged until AW ready
   * - data held
     - W valid and payload stay unchanged until W ready
   * - burst length
     - ``aw.len`` is below the longest burst (here 4 beats, 16 at full size)
   * - 4 KB boundary
     - no burst crosses a 4 KB boundary
   * - ring end
     - no burst runs past the end of its ring
   * - free space
     - no burst writes at or beyond ``consumer + size``
   * - address
     - every burst starts at ``base + (index mod size) x 32``, where the index
       is the model's next entry of the ring, rewound to the producer index
       when an error flush ends
   * - outstanding
     - bursts presented or accepted and not yet answered never exceed the
       limit (here 4, 16 at full size)
   * - data beats
     - every data beat belongs to a burst whose address is accepted or
       presented, and ``w.last`` marks exactly the beat given by ``aw.len``
   * - producer
     - the producer index advances only on an OKAY response, by the length of
       the ring's oldest outstanding burst, and not during an error flush

Histogram engine
----------------

The engine is proved with ``NumStreams`` = 2 and ``HistQueueDepth`` = 4, so
three measurements and a token can wait in the queue. Two streams is the
smallest size that the RAM wrapper accepts for the statistics RAMs, and the
queue lets updates issue back to back. While in reset the harness picks a
stream and a bin, which stay fixed until the next reset. It counts the accepted
updates of that bin and of that stream in each interval. A measurement is
accepted when ``cnt_o.drop`` does not report it in the next cycle, and a token
closes the interval of the measurements presented before it. These counts are
compared with what leaves the engine: the tracker records, the live statistics
and the snapshot.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - update count
     - an update record of the tracked stream and word carries in the tracked
       lane of ``word_counts`` the number of update records of the tracked bin
       since the last swap record, itself included when it is for that bin
   * - probe count
     - a probe answer for the tracked stream and word carries that number
   * - no extra
     - the update records of the tracked bin, and of the tracked stream, since
       the last swap record never outnumber the accepted updates of their
       interval
   * - interval total
     - every swap record follows a token, and at the swap record the update
       records of the closed interval equal its accepted updates, for the bin
       and for the stream
   * - record word
     - the ``word`` of an update record is bits 9:3 of its ``bin``
   * - stream count
     - the ``count`` of an update record of the tracked stream is the number
       of update records of the stream in the interval, itself included
   * - snapshot
     - a bins beat of the tracked stream and word carries in the tracked lane
       the accepted updates of the interval that its snapshot covers
   * - live count
     - a live response for the tracked stream has the stream's count after
       every update record sent three or more cycles before the response
   * - drop
     - a drop is reported only for a measurement that the engine would
       queue, never for a token, and against its ``stream`` when it is binned

Update count, no extra and interval total together state that every accepted
update is counted exactly once, in its own interval, across swaps with
updates of the same word in flight and with probes and live reads between
them, and that a dropped update is never counted. The live rule follows from
the interface timing. An update record leaves four cycles after its issue slot
and a live response six cycles after its own slot, and a swap taken in the
live read's own slot acts after the read.

The environment keeps the contract of the units around the engine:

- a token is presented only after the swap record of the previous one, so at
  most one token waits;
- a refused probe is held unchanged, and probes and live requests name a
  stream below ``NumStreams``;
- one live request is outstanding at a time;
- ``scan_ready_i``, ``snap_ready_i``, ``snap_timeout_i`` and the conversion
  delay are free in every cycle.

The proof abstracts the following, and nothing else:

- The RAM wrapper is replaced by a proof model that stores exactly the word at
  the tracked address (the tracked counter word in both banks of both copies,
  the tracked stream in the statistics RAMs), with the wrapper's read
  latency and read-before-write behaviour. A read of any other address
  returns a new free value. At the proof size the update queue is a flop
  FIFO, so every queued measurement is followed.
- The initialization sweep is skipped. The proof script gives the engine's
  initialization flag a reset value of 1, so ``init_done_o`` is set from
  reset, and the RAM model clears its word while reset is asserted. This is
  the state that an idle sweep leaves. Traffic during the sweep is covered by the twin only.
- ``latency``, ``log2``, ``key``, ``ts``, ``msg_idx`` and ``interval`` of the
  measurements are zero. They reach only the sums, the minimum and maximum
  and record fields that no property reads.
- The conversion stand-in answers each scan result with its stream and zero
  values. A percentile snapshot read is answered with zeros two cycles
  later.

The counts task checks the first four properties to 12 cycles and the others
task the rest to 20, with reset in cycle 0 and again in any cycle. Records
first appear in cycle 6, so 12 cycles cover a token presented as late as
cycle 6 with updates of the bin before and after it, all in flight across the
swap, and probes of the word answered around it. The first bins beat of a
scan leaves 15 cycles after its token at the earliest, so 20 cycles reach the
snapshot words 0 to 3 of stream 0 only. The two tasks run side by side and
took 1 minute 7 seconds on two cores of a loaded machine. With the newest
write left out of the forwarding in a copy of the engine, the counts task
fails at cycle 8.

Frame dealer
------------

The dealer is proved with ``PayloadBufDepth`` = 32, so each parser has four
frame slots and a wait limit of 30 words. The deliver and hint tasks use
``DealBufBytes`` = 128, a ring of 16 words per parser in four banks of 4. The
room task and the wrap cover use ``DealBufBytes`` = 64, a ring of 8 words in
four banks of 2, because the ring of 16 words does not wrap within a depth that
the run time allows. The group always has four parsers. ``max_len`` is free
in every cycle, so reservations run from one word to more than the buffer, and
drops for room, for the wait limit (levels up to 32 words) and for slots all
occur within a few frames. Frames arrive one a cycle, two can end in one cycle,
and verdicts come 1 to 12 cycles after the last block, two a cycle.

The proof reads the package with ``RamFlopMaxBits`` lowered to 256, which the
script writes from the package itself. The banks (4 or 2 entries of 150 bits)
and the start queues (4 entries of 155 bits) then take the register-file forms and
two-cycle reads of the shipped size, and the verdict and decision queues stay
in flops as they do at full size. The harness fails to elaborate if the banks
would read in one cycle.

The proof starts in the state that reset leaves after 34 idle cycles. The
script loads the dealer's ``max_len`` history and peaks with one free value and
its mode with a free value while reset is asserted, and the harness's own
``max_len`` history starts with the same value. Reset is asserted in cycle 0
only. The following is abstracted, and nothing else:

- The header decode is cut, so the TCP flag and hash of every lane are free in
  every cycle and every classification of every frame is covered.
- Words carry two data bits and no timestamp, and start records carry their key
  only. The dealer moves these fields without reading them once the decode is
  cut, and two bits tell the watched word from every other.
- Tap time starts at 0xFFFFFFC0 and wraps through zero within the depth. Keys
  are compared by difference only, so this start stands for every start.
- The lane front-end inputs are zero. The 25G pass-through is checked by the
  unit tests.

The environment keeps the contract of the wide front end and of the parsers
(Frame dealer and 100G front end sections of the interface specification):

- blocks of a frame in consecutive lanes and cycles from ``sof`` to ``eof``,
  no other valid lane, at most one ``sof`` a cycle, ``nbytes`` 8 except 1 to 8
  at ``eof``;
- a frame has at most floor(M / 8) + 1 words, where M is the largest
  ``max_len`` of the 30 cycles up to its ``sof`` block, because the front end
  takes ``max_len`` no earlier than 29 cycles before that block and cuts the
  frame there;
- keys never decrease, and a key lies between tap time less 98 columns and tap
  time plus one in its ``sof`` cycle, because the ``sof`` block comes at most
  49 cycles after /S/ and the key is the tap time of /S/ or one more;
- one verdict per frame in frame order, after its ``eof`` block and at most 12
  cycles after it, slot 1 only with slot 0;
- ``wide_busy_i`` is high while a frame is open or owes its verdict, and no
  block or verdict arrives in 25G mode;
- ``parser_level_i`` is at most ``PayloadBufDepth``, and the busy inputs and
  ``mode_req_i`` are free.

While in reset the harness picks a frame (by its number since reset) and a
word within it. It records the frame's start record, that word, its length and
the verdict with the same number. The counter increments give the frame's
decision, its parser P and the number of frames placed on P before it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property (task)
     - Statement
   * - framing (deliver)
     - at every parser, a word outside a frame has ``sof`` and a word inside
       one has not
   * - placed only (deliver)
     - a parser never sees more ``sof`` words than frames placed on it
   * - word (deliver)
     - the word of the watched frame's position at P is the recorded word,
       with ``sof``, ``eof``, ``nbytes`` and data, so every word is presented
       once, in order, and only for placed frames
   * - length (deliver)
     - the ``eof`` word of the watched frame at P is its last recorded word
   * - start (deliver)
     - ``start_o[P]`` is the recorded start record from the watched frame's
       ``sof`` word until the next ``sof`` word at P
   * - verdict (deliver)
     - the verdict at P with the watched frame's number is its recorded verdict
   * - verdict timing (deliver)
     - a verdict at a parser comes after an ``eof`` word still without one, and
       every verdict of earlier frames is presented no later than the next
       ``sof`` word
   * - decision (deliver, room)
     - one decision per frame, six cycles after its ``sof`` block
   * - room (room)
     - the words of frames placed on a parser that arrived ten or more cycles
       ago, less the words presented, never exceed the buffer's 8 words, and
       no word is presented earlier than ten cycles after it arrived
   * - ring (room)
     - the buffer's own count of words written and not yet started never
       exceeds 8, which shows an over-admitted frame as soon as it is written
   * - floor (hint)
     - from the fourth cycle after reset, ``wm_o[i].key`` is never after tap
       time less 104 columns, which covers every frame whose ``sof`` block
       has not yet arrived or arrived up to 3 cycles ago
   * - watched key (hint)
     - from the watched frame's ``sof`` block until the cycle after its
       ``sof`` word at P, ``wm_o[i].key`` is never after its key, at every
       parser before the decision and at P after it

The room property counts arrivals ten cycles back because a block is written
six cycles after it arrives and presented three cycles after its read
starts, so it compares the ring's contents of three cycles before against its
size exactly.

The ``sof`` word of a frame whose ``sof`` block arrives in cycle 1 is
presented in cycle 11 at the earliest, and its decision is known in cycle 6.
The deliver task at 14 cycles (cycles 0 to 13) therefore reaches the first
frame of each parser up to its third word, its start record and the verdict of
a frame of up to two words, with placement, drops and the pairing of earlier verdicts in
flight. A second frame on one parser is presented 10 cycles after the first at
the earliest, so the deliver and hint tasks would need 22 cycles to reach it.
That depth was not run, because each cycle past 14 took one to two minutes on
one core in the room task. The room task at 16 cycles on the ring of 8 words exercises
reservations, ``max_len`` changes, the unused part returned at ``eof`` and the
ring wrap. The wrap task counts the words that the dealer's write masks put
into each ring and covers a ninth word in one ring, which it reaches in cycle
12, so the ring property is checked across a wrap in the last four cycles of
the room task. The room property compares arrivals ten cycles back and sees an
overrun only late in the depth, so the ring property reads the buffer's own
count as well. On the ring of 16 words, a copy of the dealer with its room
check widened by 8 words failed the ring property in cycle 14, while the room
property alone showed no failure within the depth. The hint task at 15 cycles covers all three terms of
the hint and their hand-over for frames arriving in the first cycles: the
floor up to 3 cycles after the ``sof`` block, the frame still to be dealt from
4 to 9 cycles after it, and the parser's queue from the start record's push
to the cycle after the ``sof`` word.

The proofs are bounded. Each task was also run by k-induction (SymbiYosys
mode ``prove``) at 6 cycles, and the induction step fails from states that
reset never reaches: on the decision timing in the deliver task, on the ring
property in the room task and on the floor property in the hint task. The
harness holds no invariants that tie its counters, delay lines and decision
queue to the dealer's pipeline, queues and ring pointers, so deeper induction
was not tried.

``make formal`` runs the four tasks two at a time. In the whole run on two
cores of a heavily loaded machine the solver took 2 minutes 30 seconds for the
deliver task, 5 minutes 21 seconds for the room task, 1 minute 33 seconds for
the wrap task and 1 minute 14 seconds for the hint task, and the dealer's
proofs took 6 minutes 12 seconds in all. In a run on the same two cores with
the room task on the ring of 16 words and no wrap task, they took 4 minutes 57
seconds.

Simulation twins
----------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Harness and stimulus
   * - formal_fifo
     - 8-bit words, 3 entries, random push, pop and flush, 40 resets
   * - formal_fifo_head
     - as formal_fifo, with the registered head and 4 entries
   * - formal_fifo_ram
     - as formal_fifo, with the register-file FIFO of 5 entries and a
       one-cycle read
   * - formal_fifo_ram_read2
     - as formal_fifo_ram, with 6 entries and a two-cycle read
   * - formal_merger
     - two ports, skew 8 cycles, frames committing 2 to 6 cycles after they
       start and one in ten up to 40 cycles, so ports lag and late events
       occur, boundary tokens, a reset every 500 cycles and a drain at the end
   * - formal_merger_strict
     - skew 24 cycles, commits within 12 cycles, no late event allowed
   * - formal_export
     - bursts of 4, rings of 1 to 64 entries placed next to a 4 KB boundary
       or anywhere in a page, random ready, error responses, enables toggled
       with the slow restart, resets in mid-traffic and drains
   * - formal_export_restart
     - as formal_export without the slow restart, with more errors and a ring
       enabled again in the cycle after an error on it while disabled
   * - formal_hist
     - the proof size with the RAM wrapper itself and the full sweep, 8 resets
       of 2,500 cycles with traffic during the sweep, tokens whenever allowed,
       most bins in or next to the tracked word, out-of-range streams, random
       probes, live reads and ready inputs, and a reference histogram of its
       own that checks every lane of every bins beat. The snapshot timeout
       stays at 4,096 cycles, so no snapshot is truncated, because the second
       simulator fails the snapshot FIFO's hold assertion on the stall that
       truncates, which is also the FIFO's flush.

   * - formal_dealer
     - ``DealBufBytes`` = 1,024 (banks of 32 entries that read in two cycles as
       shipped) and ``PayloadBufDepth`` = 512, 120 resets of 1,500 cycles,
       frames of 1 word to the reservation with Ethernet, VLAN, IPv4, TCP and
       UDP headers, one-session runs of one-word frames that fill a parser's
       64 frame slots, ``max_len`` changed during frames, verdicts 1 to 12
       cycles late and two a cycle, random levels, busy inputs and mode
       requests. It prints and requires the watched frames placed, dropped and
       their verdicts checked, drops, frames dealt to each parser and by hash,
       a buffer within 4 words of full, ring wraps, a full start queue, two
       verdicts in one cycle, verdicts 12 cycles late, two verdicts owed by one
       parser, ``max_len`` changed in a frame, a frame ending and another
       starting in one cycle, and mode changes both ways. The environment
       assumptions are asserted on its stimulus.

Open faults
-----------

No proof fails. The dealer's twin found two faults, both fixed in the
dealer. The pairing queue held 8 verdicts, and verdicts that come 12 cycles
after their last block and then two a cycle overran it, so it now holds 16
(at most 14 wait at once). The count of frames held by the dealer was 8 bits
wide, and 64 frame slots on each of four parsers let it wrap, which allowed a
mode change while frames were queued. It now has room for every slot, the
pipeline and the decision queue. Both tasks of the export proof show no failure within 11
cycles. The any_restart task covers a ring that receives an error response
while it is disabled and is enabled again before its flush ends. The burst
limit computed in the cycle in which the flush ends is dropped, so no burst
starts from the old issue index.

Not proved
----------

- The histogram proof reaches only the first words of the first snapshot and
  one swap. Later scans, the clearing of a copy before its reuse, the
  statistics other than the count, the negative counts, the scan results and
  the rule for when a measurement is dropped are covered by the twin and the
  unit tests only.
- The merger is proved with two ports. Keys lie within 16 columns of tap
  time, so the raise of the last released key across a spell longer than 2^31
  columns is covered by simulation only.
- The export proof uses bursts of 4 and 4 outstanding. The limits of 16 are
  parameters of the same logic and are checked by the unit and top-level
  tests.
- The contents and order of the entries in host memory, the drop counters and
  the snapshot flow control are not proved.
- The dealer proofs are bounded, and the deliver and hint tasks reach the
  first frame of each parser only. The order of frames on one parser, the
  verdict rule at the next ``sof`` word, a full start queue, mode changes with
  traffic and reset in mid-traffic are covered by the twin and the unit tests
  only, as are the header decode and the hash. The ring wrap is proved for the
  ring property on the ring of 8 words only.
- A planted fault that keeps the verdicts owed to a parser as a flag instead of
  a count is neither proved reachable nor unreachable. The twin reaches two
  verdicts owed by one parser, and the flag form passed its properties with 40
  seeds. The argument is that the n-th verdict is paired no later than 14 cycles
  after the frame's ``sof`` block, while the next frame's ``sof`` word on that
  parser starts no earlier than 17 cycles after it, so the missing wait is never
  seen. The argument needs the pairing queue of 16.
- The bounded proofs say nothing about behaviour deeper than their depth.
