Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found by tests, probes or reasoning. A test of ``make test``
that fails is listed here and in ``dv/known_issues.txt``, so ``make test`` runs
and reports it without failing the suite.

Failing tests
-------------

No test of ``make test`` fails at revision b184508 under Verilator (399
passed in the coverage pass of .ci/run). The whole suite under the team's
simulator was last run at revision 1cc1e9a (``make test SIM=poppy``, 355
passed). Two of the tracker's random unit tests fail at
seeds other than the one that ``make test`` uses (see below).

Missed targets and steps not passed
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - full-size timing
     - ``make synth`` on the RTL of revision 7e046bb gives +30.0 ps by the
       path report but misses 2.56 ns by 1.0 ps by the synthesis tool's layout
       estimate. Both worst paths are in the 25G front end (``crc_q`` to
       ``crc_tail_q``, the eight-byte CRC step of a word), a one-cycle
       recurrence whose RTL is that of release 1.1, where it met. On the RTL of
       revision 05594c8 a higher synthesis effort gave +10 ps by the estimate
       but -227.2 ps by the path report, so the default effort is kept. This
       stands against release 1.2.
   * - changed units alone by the layout estimate
     - ``make synth-unit`` on the RTL of revision 7e046bb meets the +150 ps
       set for a changed unit by the path report in every unit changed since
       release 1.1, but not by the layout estimate in three of them: the
       parser at +76 ps (worst path from ``req_ptr_q`` to the output
       ``lk_req_valid_o``), the histogram engine at +134 ps (``p2_q`` to
       ``probe_q``) and the tracker at +67 ps (the marker rows' read pick to
       the write data of their register files). Forms of the tracker's
       expressions that are equal in function, and changes elsewhere in the
       unit, move its figure by up to 200 ps, so its margin follows from how
       the synthesis tool treats the unit rather than from the path itself.
   * - equivalence proof of the inline unit
     - ``make pnr-unit UNIT=klt_inline`` on the current RTL meets timing at
       the reduced configuration (9,105 cells, WC setup +1,254.9 ps, BC hold
       +5.0 ps, no router DRC, every net routed). ``make eqcheck-unit
       UNIT=klt_inline`` ends undecided (exit 2) for both netlists, because
       the equivalence checker's rule on reset and clock nets finds the output
       flop of the unit's own reset synchronizer without a partner of its own
       in the reference. A proof with that rule switched off would not count,
       because glitches on resets are then not looked for. Every other unit
       takes a reset synchronized outside it, and ``make eqcheck``, which
       includes the inline unit, therefore fails.
   * - steps not yet run on the current RTL
     - The layout (``make pnr``) and equivalence proofs (``make eqcheck``) of
       the flow table and the wide front end, whose RTL changed after revision
       c8a1bd0, the netlist simulation with forwarding on, a formal proof of
       the inline unit and ``make test SIM=poppy`` over the whole suite have
       not been run on the current RTL. The other units changed since release
       1.1 are laid out and proven equal (see the README, Layout). Release 1.2
       is not declared until these hold.
   * - tracked markers in two short runs
     - Over the tracker's five random unit tests at seeds 1 to 5 under both
       simulators on revision 941e28f, 43,037 of 43,050 interval ends (99.97%)
       have the marker within one bin of the exact scan. Two runs of the
       reduced configuration under Verilator stay below 99% and fail at
       those seeds: klt_pct_tracker_reduced_basic at seed 4 (190 of 192,
       98.96%, stream 2 at the 99.9th percentile with the marker at bin 448
       and the exact bin at 141, and stream 3 at 944 against 942) and
       klt_pct_tracker_reduced_reset at seed 5 (59 of 60, 98.33%, 848 against
       674). In the first, the percentile falls from about bin 448 to bin 141
       in the last updates before the swap, and the probe issued three cycles
       before it cannot return in time. The two runs give the same misses on
       the RTL of revision 7e046bb. ``make test`` runs these tests at seed 1,
       where they pass.
   * - CI time on two cores
     - .ci/run on a clean clone of b184508 with an empty HOME, pinned to two
       cores, passed every step (399 passed, 0 failed, coverage 99.3% of lines
       and 99.2% of branches, 21 proof tasks and 10 simulation twins passed,
       34 planted faults killed, 2 proven and 1 waived) in 34 minutes (2,070
       s), over the half hour that the requirements aim at. The builds share a
       compiler cache and run two at a time beside the tests, and no test,
       proof or planted fault is left out of CI to shorten it. The top-level
       tests alone need about 27 minutes on two cores (measured on revision
       c8a1bd0), so the half hour is not reached without a faster top-level
       model.
   * - dealer storage
     - Each dealer buffer keeps every 8-byte word with its 80-bit time and
       flags in 150-bit entries, 600 Kbit for the eight buffers at full size
       and 300 Kbit at the reduced size, against the 256 Kbit that the plan
       budgets (design review finding HG-24). A time per frame with a
       per-word offset would save most of it and was not taken.
   * - whole block not laid out
     - The reduced block synthesizes to 1,288,481 cells with 330 register-file
       macros (``make UNIT=klt_top layout-synth`` on the RTL of revision
       7e046bb), so layout and the equivalence of routed netlists are done unit
       by unit, and the netlist simulation runs on the synthesized netlist of
       the whole reduced block.
   * - area
     - ``make synth`` reports the flops at full size (see the README), with
       nearly as many hold multiplexers (AO32 cells), because the library's
       flops have no enable. Clock gating by the synthesis tool is not used,
       because it cuts the cells by about a third but worsens the worst slack. Flop arrays above 4,096 bits that remain: the flow
       table's two banks of rules and profiles (13,360 bits each), because
       every rule is matched every cycle and the outgoing bank serves frames
       keyed before the boundary key; the register block's counters (two
       16-bit halves and one pending carry each, about 11,000 bits), because
       every counter saturates with a same-cycle subtract; the tracker's
       threshold-marker counts (64 streams, three percentiles, a threshold and
       a hysteresis count of 32 bits), which every update compares; the
       tracker's word occupancy bits (8,192) and snapshot capture (1,920 bits
       of markers and 72 bits of percentiles, taken in one cycle at the swap).
       The histogram engine's input queue and the export's record and snapshot
       queues are held in register files behind a registered head, because the
       FIFO builds its body from register files above 4,096 bits.
   * - arrays across unit borders
     - The only per-stream or per-rule array that crosses a unit border is the
       tracker's alarm status to the register block (``alarm_set``, 64
       streams by 3 percentiles, 192 bits), which the ``ALARM_STATUS``
       registers need in the cycle of each alarm. The rules, profiles,
       percentiles and thresholds cross only the one-word host ports, the
       snapshot markers a per-stream read of 102 bits, and the counters one
       increment bit (or width) per counter. Per-port buses (the port
       configuration of 47 bits per port, the watermarks of 32 bits per port)
       remain.

Weaknesses and limits
---------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - 100G error traffic in the inline tests
     - With error frames sent back to back on a 100G port (random truncation
       cuts and lanes, empty frames, a misplaced /S/, idle in place of /T/),
       the harness's wide driver and its own check of the driven words
       disagreed (a 1,604-byte frame of group 1 at cycle 2,045 in lane 3 was
       read back as 67 bytes at cycle 2,096). Which of the two is wrong was
       not found. The 100G part of top_inline_errors therefore uses the order
       and spacing of the existing 100G error case, and the transmit monitor
       is not affected, since it compares words, not frames.
   * - mode change with unused enable bits
     - A change of the inline mode needs all eight enable bits at 0, also the
       bits of ports 4h + 1 to 4h + 3, which have no effect in 100G mode. The
       RTL, the model and the unit testbench follow this reading, but no
       top-level test leaves such a bit set before a mode change.
   * - full-size timing margin
     - Whole-design runs of ``make synth`` move paths whose RTL did not change
       by up to 230 ps, because the synthesis tool trades spare time for area,
       so a unit's margin in one run does not hold for the next. Hold is not
       timed at full size.
   * - alarm ring entry
     - An alarm record (``klt_alarm_t``, 300 bits) does not fit a 256-bit
       entry, so the entry leaves out the key and bits 79 to 64 of the time.
       The message index links it to its record.
   * - table configuration at apply
     - The order table takes a new age limit and hash salt from the second
       cycle after an apply and the feed store a new age limit from the third,
       also for events already in the pipeline. The salt should only be changed
       with apply-now on an idle block.
   * - markers near the percentile
     - A moving marker follows a jump of its percentile by moving its window
       to an update's own word when no sample lies between. It cannot do so
       when the percentile falls back through a dense bulk, where a probe must
       still move it, nor when the percentile drops across empty bins in the
       last cycles of an interval, where a probe issued a few cycles before
       the swap cannot return in time. The tracker's random unit tests at
       seeds 1 to 5 under both simulators (see the README for the figures)
       show misses with the marker above and, once, below the exact bin.
   * - apply-now and the tracker
     - An apply-now restarts the tracker's counts but does not clear the
       histogram, so it is meant only for a block without traffic.
   * - front end limits
     - A gap below the 25G minimum with /S/ in lane 4 of the word that holds /T/
       ends the previous frame as truncated. A frame with no bytes is counted
       as a runt and gives no verdict. A frame that passes the maximum is cut after
       the word in which it passes it, unless it ends in that word or with its
       ending character in lane 0 of the next, and its reported length
       saturates at 16,383.
   * - time base limits
     - A PPS edge close to a clock edge can be captured one cycle late. A
       boundary within 133 cycles after a step, or after a new length takes
       effect, fires late only when the time advances by more than the
       interval length while its schedule is computed ahead.
   * - register-file models
     - The simulation models of the platform's register files assume
       active-high enables, a write mask bit of 1 to write and a read of the
       old word on a same-edge write. The macros' Liberty files do not state
       these.
   * - reduced configuration
     - The reduced configuration holds 64 events per port, so a frame with
       more than 64 messages loses the excess there, counted.
   * - planted fault m04
     - Waived as unobservable at the register block, but its equivalence proof
       covers only the conversion unit, where the fault is visible.
   * - configuration holds
     - A write of a rule, profile, percentile or threshold after an applying
       boundary is held while its owner serves the outgoing copy and reloads
       its pending copy, up to about 3,010 cycles in the flow table with full
       event queues and payload buffers of six-byte messages, and about 6,310
       cycles with one-byte messages (the register section derives the bounds
       from the parser's and merger's figures, and ``top_rule_hold_full``
       measures 2,497 cycles). The tracker's bound for full event queues is
       3,220 cycles, and ``top_thresh_hold_full`` measures 2,587.
   * - FIFO size choice
     - The FIFO chooses flops or register files by its size. The proofs cover
       the flop forms and the register-file form (at a one-cycle and a
       two-cycle read) each built directly, and the choice itself is only
       exercised at the shipped sizes. The tiled register files are checked
       by the unit test fifo_ram_tiled only.
   * - tracker hold
     - ``top_thresh_hold_full`` measures the tracker's hold with every event
       queue full and the applied thresholds copied for all 64 streams, but it
       never fills the histogram engine's queue, and only four streams carry
       updates during the copy, so the queue term of the derived bound is not
       exercised. The measured figure is not a proof of the worst case.
   * - 100G drops by the payload level
     - The model cannot predict which frames the dealer drops by the parsers'
       payload level, because that level depends on the parsers' cycle
       timing. top_wide_load_overflow, top_wide_load_sessions and
       top_wide_load_limit take those frames from the missing records and
       check that they are dropped whole, counted once and never while the
       traffic stays within rate, so a dealer that drops more than its rule
       requires once it is overloaded would pass them. top_wide_load_limit
       fills the payload buffer to 455 of its 512 words and checks the late
       counter, not the wait against the skew. The model also cannot name
       the parser that takes a frame that the level limit moves (see the test
       plan, 100G ports).
   * - 100G frames dropped by a parser
     - The dealer places a frame by the words queued for a parser and the
       parser's payload level, not by the parser's sixteen frame descriptors.
       A backlog of 64-byte frames of three six-byte messages, which take a
       parser about 11 cycles each against one presented every 10, fills the
       descriptors long before 512 words, and the parser then drops the next
       frame at its first word and counts it as a FIFO drop, as a 25G port
       does under the same load. No event is late. A placement that also
       counted the parser's frames in flight was not taken.
   * - wide front end counter slots
     - Slot 1 of the wide front end's counter increments can carry the runt
       count of a frame with no byte beside the second verdict's counts. The
       register block adds both slots, so the counters are right.
   * - 100G port order with late events
     - A long frame of very short messages on one parser of a 100G port can
       lag past the skew while the group's other parsers release later frames
       of the same port, so the port's records leave key order (design review
       finding HG-22, stated in the merger section). ``top_wide_late_order``
       sends that case. The exported record carries no late flag and the
       model does not predict which events are late, so the test bounds the
       late events counter below by the records released after a record with
       a later key and above by all the records of the lagging parser, and it
       checks key order only for the other parsers' records. With seed 1 it
       counts 500 late events, exactly the records released after a later
       key, of 1,300 records of the lagging parser.
   * - ranges of short TCP segments in the model
     - The model widens the ``messages``, ``unmapped`` and ``framing_err``
       counts of a short TCP segment for messages framed after any carried
       message, as the parser section states. It gives no range for a carried
       message whose completion runs past the cut, or for a resynchronized
       segment, and the tests send neither as a short segment.
   * - 100G snapshot and marker checks
     - The 100G random tests compare every snapshot in full and assert the
       marker target, but boundaries must be at least 262,144 cycles apart and
       a run covers about 412 us of traffic, so each run ends one interval.
       The target then rests on 12 to 15 markers, and a single miss fails it.
       The other 100G tests compare only the bins and counts of the snapshots.
   * - 100G tests at the reduced size
     - top_wide_compact, top_wide_tcp_options, top_wide_step and
       top_wide_late_order are in ``make test`` at the full size only, because
       their expectations assume its figures. Run at the reduced size they
       fail where the block does what the specification states for that size:
       top_wide_compact and top_wide_step send frames of more messages than
       the 64-event queue holds, top_wide_tcp_options more back-to-back
       segments than a 2,048-byte dealer buffer takes, and top_wide_late_order
       uses profile 4, which the reduced flow table does not have, as well as
       frames of 100 messages.
   * - frame at a mode change
     - No test sends a frame whose /S/ comes in the cycle at whose end a
       group's mode changes, because that cycle is set by the wait for idle.
       What the dealer section (Modes) states for it, a lost frame and at a
       change to 25G a runt with ``err_char`` on port 4g when /S/ is in lane 0,
       1 or 2, rests on reading the wide front end's RTL and its section.
   * - dealer input bounds
     - The dealer relies on the wide front end's bounds (a verdict within 12
       cycles of the last block, the first block within 49 cycles of /S/, the
       maximum length sampled no earlier than 29 cycles before the first
       block). Assertions at the dealer's wide input check the framing of the
       blocks, one verdict per frame within 12 cycles of its last block, the
       first block within 49 cycles of the frame's key and keys in order. The
       pairing of a verdict with its own frame and the cycle in which the
       front end took the maximum length cannot be seen at the dealer's ports
       and are not asserted. A frame longer than its reservation is flagged by
       assertions only. Frames decided in the first 34 cycles after reset are dropped, as
       the dealer section states. The dealer's pairing queue of 16 verdicts is
       argued to hold at most 14 at once within those bounds, and an overrun
       fires an assertion, but its depth is not proven. A dealer that keeps the
       verdicts owed to a parser as a flag instead of a count passes the unit
       tests and the simulation twin at 40 seeds, although the twin reaches two
       verdicts owed by one parser. That difference is argued, not proven, to
       be unreachable within those bounds.
   * - FIFO drops and the two drop kinds
     - Event drops and frame drops share the FIFO drops counter, and the
       frames that a parser drops whole are not visible apart from it. The
       top-level accounting check therefore takes the frame drops as the FIFO
       drops less the event drops (messages less records), asserts that the
       event drops are at most the FIFO drops, and bounds the messages of the
       frames dropped whole by those of the frames that left no record. It
       does not assert that the frame drops so taken are at most the frames
       that left no record.
   * - marker misses of empty streams
     - A stream with no sample in an interval has exact bin 0 in its scan, so
       its miss flag is set whenever its marker stands above bin 1, and
       ``CNT(448)`` counts that flag as it counts every other
       (``top_rule_hold`` exports three such flags). The marker target in the
       README counts only streams with samples.
   * - marker miss check at the top level
     - The check that ``CNT(448)`` equals the miss flags of the exported
       snapshots runs in the shared snapshot comparison of the 25G tests, the
       100G random tests and ``top_marker_miss``. The other 100G and inline
       tests compare only the bins and counts of their snapshots and do not
       read ``CNT(448)``.
   * - hold margin after route
     - The parser, the histogram engine and the frame dealer repair hold with
       15 ps in hand after global routing, and detailed routing leaves them at
       +7.6, +1.7 and +5.1 ps at BC (RTL of revision 7e046bb, see the README,
       Layout). Hold is met, with less margin than the repair aims at.
   * - schedule lead
     - The time base's lead multiples are ready exactly two cycles before the
       length switch that uses them, and the prediction's 140 cycles after
       the step's arm against the 138 that its flags need. A slower multiple
       would leave a flag stale, which the assertions ``a_lead_above`` and
       ``a_prediction_ready`` report in simulation.
   * - register copies kept for timing
     - The merger's key copies and the front end's CRC state copy carry a keep
       attribute. A flow that ignores it joins each copy with its original,
       which loses the timing gain but leaves the function unchanged.
   * - time base reference models
     - The time base's unit testbench keeps its own cycle-level reference
       beside the transaction-level model, and the two can drift apart.
   * - first cycle of the first reset
     - The simulators apply an asynchronous reset on an edge of its net only.
       The internal synchronized reset can start low at time zero from a
       random initial state, with no edge, so flops behind it keep their
       random values until the first clock edge, and from some initial states
       (Verilator seeds 4, 8 and 9) the AXI4-Lite and AXI4 outputs can be valid
       in that one cycle. A flop with an asynchronous reset clears while its
       reset is low, so the harness samples the outputs from the first clock
       edge on, and the cycle before it is not checked.
   * - configuration registers without reset
     - The front end, the tables and the export copy their settings from the
       register block into registers of their own every cycle, also during
       reset, and these registers have no reset. They hold the reset values
       from the second cycle of a reset, which the reset synchronizer's
       length covers.
   * - proofs
     - The merger and export proofs are bounded at 13 and 11 cycles. The
       merger proof keeps keys within 16 columns of the tap time, so the quiet
       spell past 2^31 columns is covered by simulation only. The export is
       proved at bursts of 4 and 4 outstanding. The histogram proof is bounded
       at 12 and 20 cycles with two streams, a queue of four and a RAM model
       that stores only the tracked word, and leaves out scans after the
       first, clearing a copy before its reuse and statistics other than the
       count (see the formal section). Its simulation twin keeps the snapshot
       timeout long enough that no snapshot is truncated.
       The dealer's proofs are bounded, because k-induction fails from
       unreached states without invariants that the harness does not hold.
       The deliver and hint proofs run at 14 and 15 cycles with a 16-word
       buffer per parser and reach the first frame of each parser only. The
       room proof runs at 16 cycles with an 8-word buffer, whose ring wraps
       within the depth. The order of frames on one parser, the verdict rule
       at the next ``sof`` word, a full start queue, mode changes under
       traffic and reset in mid-traffic are covered by the twin and the unit
       tests only.
