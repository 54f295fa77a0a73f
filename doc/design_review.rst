Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it, from the requirements and the plan alone. Each finding below is a
concrete case that broke the plan. The plan was changed as stated, and the last
column names the test or run that covers the case. A second review of the plan
added the findings SR-1 to SR-6. The move of the flow rules, profiles,
percentiles and thresholds from the register block into the flow table and the
tracker was reviewed the same way, by two reviewers working from the
requirements, the interface specification and the proposed change, and added
the findings CR-1 to CR-10. The timing rework (a hold for the slew, a
registered head for the parser's answers, a registered probe pick, counters
and statistics sums with registered carries, forwarding decided a stage early)
and the move of the large queues into register files were reviewed by one
reviewer from the same documents, and added the findings TR-1 to TR-13. The
second timing rework (the time base's reach decided from registered flags, the
parser's length loop on split distances, the order table's forwarding take
registered a cycle ahead) was reviewed the same way and added the findings
TR-14 to TR-18. The 100GbE ports (a wide front end and a frame dealer per port
group) were reviewed from the requirements and the plan, which added HG-1 to
HG-8 before design work, and then from the requirements, the plan and the new
and changed sections of the specification, by one reviewer who had no part in
them, which added HG-9 to HG-25. The dealer's placement on every parser that a
frame fits (HG-26) was reviewed the same way from the requirements, the plan and
the dealer section, which added HG-27 to HG-30. The inline pass-through
was reviewed from the requirements and the plan, which added IL-1 to IL-5
before design work, and then from the requirements, the plan and the new
sections of the specification by one reviewer who had no part in them, which
added IL-6 to IL-12.

.. list-table::
   :header-rows: 1
   :widths: 8 30 9 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Two back-to-back TCP segments of one session on one port. The second
       segment's lookup reads the stream state before the first commits, sees
       a false gap, drops the carry and misframes.
     - critical
     - A TCP rule names exactly one port. Extraction waits for the commit of
       the port's earlier frames of the same rule and uses the committed state.
     - parser_tcp_dr1 (back-to-back segments at minimum gap with a carried message, segment n bad), top_tcp_back_to_back
   * - DR-2
     - Full load on 64 streams with 1 ms intervals. Markers restarting at each
       swap climbed one bin per probe, probes took update slots, the queue
       overflowed and the latency target was missed.
     - critical
     - Probes take a slot without a bin update, or the bank that the update
       does not read, and never delay an update. Markers keep their positions
       across a swap with zero cached counts, and a probe run passes empty
       counter words.
     - klt_hist_engine_probes (probes offered every cycle at full load, some taken beside an update, update latency constant), klt_pct_tracker_jump, top_swap_load
   * - DR-3
     - 10,000 samples at or below bin 400, p99 threshold at bin 405, then 102
       samples at bin 500. The exact p99 reaches bin 500 on the 102nd update
       but a one-bin marker is far behind, so the alarm is late.
     - critical
     - Alarms fire from exact threshold markers compared with the rank after
       every update, with a second marker at the hysteresis bin.
     - klt_pct_tracker_dr3 (alarm on exactly the 102nd update at bin 500)
   * - DR-4
     - At 1 ms intervals and full load, measurements whose messages preceded
       the boundary were counted in the next interval, a stream reassigned at
       the boundary got old samples, and a late TCP write-back overwrote a
       reset state.
     - major
     - The boundary key is a token released in key order. Rules are selected
       by frame key. Rule generations drop stale write-backs. Each interval's
       scan uses the percentiles of its own interval.
     - top_swap_inflight, top_apply, flow_boundary, klt_hist_engine_swap, and
       the histogram proof (every accepted update counted exactly once in its
       interval, with same-bin updates in flight across a swap, probes and
       live reads, bounded at 12 and 20 cycles) with its twin formal_hist
   * - DR-5
     - A leads by 300 ns on 90% of messages and B by 40 ns on 10%. Binning the
       loser's lag gave +40 ns for the B-leads samples, and a correction on A
       made the lag negative and unbinned.
     - major
     - d = t_B - t_A from corrected times. A negative d is counted as the
       stream's negative and its magnitude binned in an optional B-leads
       stream. The sign credits the win count.
     - tables_ab_mixed, top_ab_lead
   * - DR-6
     - 100 updates on A, then on B, and one order gave 101 records. The first
       arrivals never reached the host.
     - major
     - One record per merged message with its outcome, enabled per kind and
       outcome.
     - every top-level traffic test compares the record ring with the model message for message; top_feed_mix
   * - DR-7
     - A -1 s step made every stored age negative, an entry 2^40 ns old read
       as 300 ns old, and a B copy 16K messages late overwrote a newer entry.
     - critical
     - Ages in tap time from age stamps, a scrub in idle slots, and first
       arrivals written only over invalid, aged or older-tag entries.
     - tables_wrap, tables_aging, tables_negative, top_negative_step, top_seq_wrap, top_aging
   * - DR-8
     - A reset in mid-burst left the interconnect expecting the rest of the
       old burst.
     - critical
     - ``rst_ni`` is also ARESETn of both AXI interfaces. Software quiesces
       the DMA before a reset of the block alone.
     - export_reset, top_reset_traffic, regs_reset (access in the first cycle after reset)
   * - DR-9
     - No mapped event for 3 s. The last released key left the comparison
       window and events were released in commit order.
     - major
     - The last released key is raised to the minimum watermark every cycle.
     - merger_gap (tap time advanced by 3 x 2^30 columns)
   * - DR-10
     - Read-modify-write tables need 1R1W RAMs that the platform offers only
       as 128x64 register files.
     - critical
     - The wrapper tiles register files with a registered read mux, and the
       budget counts two-cycle reads.
     - ram_tiled (tiled macros against the behavioural model), make synth (tile count and read-path timing)
   * - DR-11
     - L = 1024 ns landed in bin 320, because vectoring never rotates by zero,
       and samples near every sub-bin edge landed one bin off.
     - major
     - The CORDIC's sub-bin is corrected against a table of the 32 exact edges.
     - klt_binner_powers, klt_binner_edges, klt_binner_sweep, top_pow2
   * - DR-12
     - Partial fills were counted as duplicates.
     - minor
     - Later fills count as subsequent fills.
     - tables_fills
   * - DR-13
     - A change of static correction made a port's timestamps decrease.
     - minor
     - The correction is writable only while the port is disabled.
     - fe_correction, regs_corr
   * - DR-14
     - Clearing a counter by a write lost increments between read and write.
     - minor
     - A write subtracts the written value, saturating at zero.
     - regs_counters
   * - DR-15
     - 1,522-byte frames of 6-byte messages outlasted the skew.
     - minor
     - The skew is 1,024 cycles, which covers a long frame's wait for its own
       commit. A port is left out only after four cycles without an event,
       and the event queue tracks a quarter of its depth in committed frames
       plus one shared spare entry. The parser holds sixteen frames in
       flight, enough for the short frames behind a long one on its own
       port. The merger section states the long-frame
       load that is absorbed without loss and where overload drops are
       counted.
     - top_long_frame, top_long_frame2, top_long_frame8, top_long_overload, top_long_overload2, merger_evq_envelope, merger_evq_overload_one, merger_evq_overload_two, merger_evq_overload_all
   * - DR-16
     - Samples 310, 310, 300, 300 at p50 allowed several marker bins.
     - minor
     - One rule, cum(m-1) < qN <= cum(m), for scan, tracker and model.
     - klt_hist_engine_dr16, klt_pct_tracker_dr16
   * - DR-17
     - Eight outstanding bursts capped record bandwidth.
     - minor
     - 16 outstanding bursts, and an integration bound on write response
       latency.
     - export_bandwidth (0.76 records per cycle, 250-cycle responses, no drop)
   * - DR-18
     - A resync after a TCP gap could lock onto a byte in mid-message.
     - minor
     - A resync is accepted only when message lengths chain exactly to the
       segment end.
     - parser_tcp_seq, parser_tcp_random (resync accepted and refused)
   * - SR-1
     - q = 0.99, threshold 1 us, minimum count 100, every latency 2 us. The
       percentile reaches the threshold at the first sample, when the count is
       below the minimum, and no later transition occurs, so the slowest
       stream never alarms.
     - major
     - An armed flag per percentile. The alarm fires when armed, at or above
       the threshold and at or above the minimum count. Firing disarms, and
       the hysteresis or a new interval re-arms.
     - klt_pct_tracker_slow (alarm at exactly the minimum count)
   * - SR-2
     - B's port has a -100 ns correction. An update arrives on A at 1000 ns
       and on B at 1050 ns (950 corrected). A stays stored, and an order at
       1400 ns measures 400 ns instead of 450 ns.
     - major
     - When the second copy has an earlier corrected time, it replaces the
       stored time and line.
     - tables_ab_mixed (correction that reverses arrival order), top_ab_lead
   * - SR-3
     - A -5 us step just after a boundary brings the time back to the same
       boundary about 1,950 cycles later, and the engine swaps back to a copy
       the scan has not cleared.
     - major
     - The time base ignores a boundary fewer than 262,144 cycles of tap time
       after the last accepted one, and counts it.
     - timebase_spacing, timebase_step_boundary
   * - SR-4
     - On one port, a 1,460-byte segment of rule R, a 64-byte frame of rule S
       and a 64-byte frame of R. The third frame's lookup precedes the first
       frame's commit, and the wait applied only to the previous frame.
     - major
     - The wait covers every earlier uncommitted frame of the port with the
       same rule.
     - parser_tcp_dr1 (1,460-byte segment of rule R, 64-byte frame of rule S, then R)
   * - SR-5
     - A slot holds sequence 5 and an order cites the lost sequence 16,389 on
       the same slot, reported missing where the requirements ask for
       expired. An entry just past its age limit reported expired or missing
       depending on where the scrub was.
     - major
     - The scrub marks entries expired and keeps their tags and keys. Any
       other tag reports expired, and missing is left for entries never
       written.
     - tables_wrap, tables_scrub_hazard, tables_order_scrub_hazard, tables_aging, tables_age_limit, tables_scrub_margin, top_seq_wrap, top_age_limit
   * - SR-6
     - A feed numbers administrative messages that the profile does not map.
       Skipping them counted a gap for every one.
     - major
     - On feed rules an unmapped message becomes a sequence-only event that
       takes part in gap and duplicate tracking and closes no measurement.
     - tables_seq_only, parser_basic (unmapped feed type), parser_udp_random
   * - CR-1
     - Every port is disabled and an apply is pending. APPLY_NOW takes effect
       in the cycle in which an applying boundary arrives, or during the
       outgoing period after it. The flow table flips its banks at the
       boundary and flips them back at the apply-now, so the old rules become
       active and the load copies them over the new ones. In the tracker an
       apply-now during the copy reverted the streams not yet copied.
     - critical
     - The flow table never flips while an outgoing period or load is owed.
       An apply-now then releases the outgoing set and finishes the load. The
       tracker's apply copies a shadow copy that no host write can change
       until the copy ends, and an apply-now during a copy lets it finish.
     - flow_now_in_hold, klt_pct_tracker_apply_edges
   * - CR-2
     - Software writes a threshold a few cycles after APPLY_DONE. The write
       reaches the pending copy before the boundary token reaches the tracker,
       so it joins an apply that it should miss, and a read-modify-write in
       flight at the switch could meet an update's read of the same word.
     - major
     - Tracker writes and reads are held from the applying pulse until the
       swap has passed and the copy has finished.
     - klt_pct_tracker_apply_hold, top_thresh_apply
   * - CR-3
     - A rule write accepted in the pulse cycle lands in the bank that becomes
       active and escapes the generation compare, so the rule keeps its TCP
       state under a new definition.
     - major
     - The flow table's host port is closed in the pulse cycle itself, from
       the time base's boundary and apply bits.
     - flow_hold, flow_host
   * - CR-4
     - TCP rule 9 names profile 2. Only PROFILE(2,2) is changed and applied.
       A dirty bit per written rule leaves rule 9 with its generation and a
       carry framed by the old profile.
     - major
     - At the flip every rule and the profile named by its new action are
       compared with the outgoing bank, without dirty bits.
     - flow_profile_change, top_tcp_apply
   * - CR-5
     - The scan needs stream 0's percentiles a few cycles after the swap,
       before the tracker has taken its snapshot, and after the first swap
       following reset it would read storage never written.
     - major
     - The tracker answers a snapshot read only once the capture of the
       latest swap it has received is done, and the scan waits for the
       answer.
     - klt_hist_engine tests with the snapshot stand-in, klt_pct_tracker_cfg_ports
   * - CR-6
     - A snapshot written into a RAM one stream per cycle records, for a
       stream copied late, a marker already moved by the new interval, which
       the scan counts as a false miss.
     - major
     - The markers and q are captured in flops in one cycle at the swap and
       read through a multiplexer.
     - klt_pct_tracker_cfg_ports (snapshot reads against the model's markers)
   * - CR-7
     - A reset cannot clear a threshold RAM. A partial-strobe write in the
       first cycle after reset merged onto power-up contents, and ENABLE
       could read back as 1.
     - major
     - A valid bit per RAM word in flops, reset to zero. An invalid word reads
       as zero and a partial write merges onto zero.
     - klt_pct_tracker_reduced_cfg_ports, klt_pct_tracker_cfg_ports
   * - CR-8
     - A read and a write of one rule are both held and released together, and
       the read returns the new value although its address came first. The
       tracker could read a word before its own pending write had landed.
     - major
     - The register block sends owner accesses in handshake order, the read
       first on a tie, and the tracker forwards a pending write to a later
       read.
     - regs_owner, regs_owner_reduced, klt_pct_tracker_cfg_ports
   * - CR-9
     - The hold bounds were understated, and a held write blocks every
       register write. A tracker copy through free read cycles could take
       16,384 cycles at full load, and a lone write could wait 256 cycles.
     - major
     - Separate shadow and active threshold RAMs with a copy of at most 64
       cycles at the swap, a one-entry write buffer per owner in the register
       block, and every bound stated in the register section.
     - regs_owner (buffer and B timing), flow_hold, top_rule_hold
   * - CR-10
     - The engine's copies held q = 0 after reset, so scans before the first
       apply gave bin 0. With the tracker's snapshot they use the PCT_Q reset
       values, a change the host can see.
     - minor
     - Stated in the histogram specification and followed by the model.
     - klt_hist_engine tests, top_random
   * - TR-1
     - A slew fires and is active for 1,000 cycles, and a second slew is
       armed 10 cycles later for a time 1 s ahead. With one copy of the slew
       fields the active slew takes the second offset and count at once.
     - major
     - The armed slew and the active slew keep separate registers. An arm has
       no effect on an active slew, which the time base section states.
     - timebase_slew_overlap, timebase_slew_replace, top_slew_hold
   * - TR-2
     - The increment changes while a slew is active. If only the slewed sum
       takes an extra registered stage, the change reaches the time a cycle
       later during a slew than outside one.
     - minor
     - The rule E(m) = I(m-2) + s(m) is kept. The slewed sum is split at its
       first slice, whose carry is registered, so every candidate takes the
       same two cycles.
     - timebase_random, timebase_clamp, top_slew_clamp
   * - TR-3
     - A backward step makes the time fall below a slew's scheduled time one
       cycle after it had passed it. A compare registered from the earlier
       time fires the slew a cycle early.
     - minor
     - No change needed. The reach compare is registered from the
       time that is published in the next cycle, as the step's compare is,
       so it decides on the time of the firing cycle.
     - timebase_random, timebase_step_random (slews and steps at random,
       every cycle checked against the testbench's model). No directed test
       puts a slew time across a backward step.
   * - TR-4
     - A slew is armed, its time corrected and armed again inside the hold,
       or in the cycle before it would fire. The outcome of an arm inside the
       hold and of a zero-cycle slew over an active one was not specified.
     - minor
     - Another arm replaces a pending slew and starts the 4-cycle hold again,
       also in the cycle before the firing. A zero-cycle slew ends an active
       one. The time base section states both.
     - timebase_slew_rearm, timebase_slew_overlap, top_slew_hold
   * - TR-5
     - A counter split into halves with a registered carry is read with the
       carry pending, or takes a subtract-on-write that borrows from the high
       half, or saturates through the pending carry, and returns or keeps a
       value that differs from the exact clamped count.
     - major
     - The read adds the pending carry after the read mux, a borrow is taken
       in the same cycle by choosing between two high-half sums, and the
       clamp is decided on the whole count every cycle.
     - regs_counters_model (reads and subtracts with a carry pending,
       subtracts beside increments, saturation at both ends)
   * - TR-6
     - A slot is the only requester and starts a run. Its group is picked in
       one cycle and the slot in the next, and the probe issues a cycle later.
       If the slot stayed eligible until the issue it would be picked twice,
       and a marker could pass the limit of four outstanding probes.
     - major
     - No double pick: a picked slot is masked at both levels until its
       outstanding count shows at the issue. The live request is checked at
       the issue, so a marker stopped or turned after its pick sends nothing.
     - klt_pct_tracker_probe_pick (one requester, a stop 1 to 6 cycles after
       the run starts, at most four outstanding checked every cycle),
       klt_pct_tracker_probe_turn (a turn around the pick, also under
       backpressure), klt_pct_tracker_probe_inherit (a run started while the
       earlier run's probes are outstanding), the assertions
       a_first_probe_alone and a_first_no_burst
   * - TR-7
     - Two updates of one bin, an interval token, then a third update of that
       bin. A forwarding decision taken before the token could add the third
       update to the old copy's pending word.
     - critical
     - No change needed. Every slot takes its copy bit when it is issued,
       and both forwarding compares use the copy bits the slots carry, so an
       update behind the token never matches one ahead of it.
     - hist_swap_forward (same word at distances 1 to 4 on each side of a
       token, also a token held for the scan, both copies checked lane by
       lane), the histogram proof
   * - TR-8
     - An update decides to forward from the update ahead of it, and the queue
       is then held for a cycle, so the decision is used a cycle late.
     - critical
     - No change needed. The decision is taken on slots already issued and
       the pipeline behind the issue slot never stalls, so a held head only
       inserts an empty slot and issue distance equals pipeline distance.
     - hist_forward_hold (forced live reads, held tokens and the end of the
       init sweep between same-word updates at distances 1 to 4)
   * - TR-9
     - A register-file queue with read latency 2 and one head register pops
       at most every other cycle, so the histogram engine's queue never drains
       at full load.
     - critical
     - The head holds one entry more than the RAM's read latency, and a read
       is issued whenever a head slot is free, so pops run one per cycle.
     - fifo_ram_tiled, fifo_ram_behavioral (random push, pop and flush in
       lockstep with a queue model and a flop FIFO), top_full_load
   * - TR-10
     - A push into a queue with a read in flight overtakes the older entry if
       it bypasses the RAM, and a bypass that waits for an empty RAM adds two
       cycles of latency.
     - critical
     - A push goes straight into the head only when the RAM holds no entry
       and a head slot is free, and head slots are filled in queue order, so
       an idle queue keeps the flop FIFO's latency and order holds.
     - fifo_ram_tiled, fifo_ram_behavioral, the FIFO proofs at a one-cycle and a
       two-cycle read
   * - TR-11
     - The histogram engine drops what it cannot queue by the queue's count.
       A count of the RAM alone admits entries that the head already holds
       and loses the entry kept for the token.
     - major
     - count_o counts the RAM, the reads in flight and the head, and equals
       the flop FIFO's count for every push and pop sequence, which an
       assertion checks.
     - fifo_ram_tiled, fifo_ram_behavioral (count and ready compared with a
       flop FIFO every cycle), the FIFO proof
   * - TR-12
     - A ring is disabled and its queue flushed while a read is in flight.
       The read lands in the head after the flush and a discarded record is
       written once the ring is enabled again.
     - major
     - A flush drops every read in flight and clears the head.
     - fifo_ram_tiled, fifo_ram_behavioral (flushes with reads in flight),
       top_path_ring_restart
   * - TR-13
     - The parser's event queue is far above 4,096 bits. A flop FIFO
       refusing such sizes stops the build unless every such queue is listed.
     - minor
     - The parser's event queue is already a RAM behind the wrapper. The
       only flop FIFO above 4,096 bits was the histogram engine's queue,
       which moved to the register-file FIFO with the export's two queues.
     - make lint and make elab on both configurations
   * - TR-14
     - A step or slew time 4096.5 ns is compared with a time of 4096.0 ns
       in halves of the nanoseconds only. The fraction borrows through an
       equal low word, the halves read "reached", and the step fires a cycle
       early.
     - major
     - Each 80-bit reach is built from five registered flags (fraction
       above, low above, low not below, high above, high not below), and the
       borrow into the high word is taken from the low word's flags as the
       fraction decides. Assertions compare both reaches with the full
       80-bit subtract every cycle.
     - timebase_reach_fraction (fractions above, at and below the coming
       nanosecond, and a time 2^31 ns behind), a_step_reached and
       a_slew_reached in every time base test
   * - TR-15
     - A UDP rule without a length field has a minimum length of 8 and the
       payload holds 19 bytes. At the third message the fit is -5, whose
       low 16 bits read as a large positive fit, so the message is accepted
       from FCS bytes instead of counting a framing error.
     - critical
     - The sign and bit 16 of the fit come from its resolved upper half and
       are merged after the two byte compares, and the length bounds are
       merged the same way. Assertions check every decision input against a
       full-width position every cycle.
     - parser_fit_sign (payloads of 8k to 8k + 7 bytes without a length
       field, adjusts of +4 ending in FF, FF FF and FF FF 00, a
       resynchronized TCP segment)
   * - TR-16
     - A new frame's first length byte is in the window before its flow
       table answer. The length selects decode the old ring position in the
       cycle after the start, so the first length is read from the previous
       frame's bytes.
     - critical
     - The one-hot selects load every cycle from the decode of the ring
       position's next value, from the start, an advance or a hold, and an
       assertion compares them with the decode of the ring position every
       cycle.
     - parser_late_answers (answers 20 to 60 cycles late, first offsets 0
       and 12, TCP overlaps of 1 to 63 bytes, carried messages)
   * - TR-17
     - A payload-buffer full flag registered from the write pointer misses
       the word written in the cycle before, so the next word of the frame
       overwrites the oldest frame.
     - critical
     - Does not apply to the design as built. The full flag was not moved
       to a register, because the path met with margin after the length
       loop was reworked.
     - parser_long_burst, top_long_overload, top_long_overload2
   * - TR-18
     - A UDP frame with a good FCS carries 292 bytes and its IPv4 total
       length claims 388. A message decided early against the IPv4 end runs
       past the first FCS byte, and its event becomes visible under the good
       verdict, although the payload ends at the first FCS byte.
     - major
     - Every UDP frame that ends before its IPv4 total length is a short
       frame, whatever its verdict. None of its events becomes visible, it
       counts one rollback, and its message and framing counts lie in the
       ranges of the parser section (Short UDP frames).
     - parser_short_ip (unit), top_udp_short_ip, top_udp_trunc_cuts
   * - HG-1
     - A 100G port deals its frames over four parsers. The flow table matched
       the port mask against the index of the parser that asked, so three
       frames in four missed a rule for port 0, and a rule left over for port
       1 caught parser 1's frames.
     - critical
     - The port number travels in each frame's start record (4g at 100G) and
       the flow table matches the mask against it. Answers and write-backs
       stay routed by the parser index.
     - flow_port_field (unit), top_wide_udp_feed (leftover rule for port 1
       never hit)
   * - HG-2
     - Four order sessions between one pair of hosts hashed by their addresses
       alone share one parser, which fills its buffer and drops two frames in
       three.
     - critical
     - The dealer's hash takes the IPv4 addresses and the TCP ports. A session,
       and the sessions that hash to one parser, get at most one 25G port's
       rate, a limit stated in the dealer section.
     - top_wide_load_sessions, top_wide_load_overflow
   * - HG-3
     - Bytes 4 to 7 of a 100G block were offset by half an increment, so a
       message in byte 4 was stamped later than the next one in byte 2 of the
       following block.
     - major
     - Each block keeps its own wire time, and the start record carries the
       offset of bytes 4 to 7 (half an increment at 25G, an eighth at 100G),
       which the parser adds.
     - fe100_lanes (unit), top_wide_compact (six-byte messages, /S/ in each
       lane, every timestamp against the model)
   * - HG-4
     - A 16K-entry ring covers 44 us of a 100G feed of 32-byte messages, so a
       slow strategy's order cites an overwritten entry.
     - major
     - The ring stays at the required 16K entries. The feed store section
       states the cover as a function of the message rate, and
       ``Cfg.RingDepth`` builds 64K-entry rings.
     - tables_ring64k_* (the feed store's unit tests at 65,536 entries)
   * - HG-5
     - Parser 0 still holds uncommitted segments of a session when the group
       changes to 100G. The next segment hashes to another parser, reads the
       old expected number and counts a false gap.
     - major
     - The mode changes only when the group's front ends, dealer buffers and
       parsers hold no frame and no TCP write-back is outstanding, and a
       status bit shows the mode in effect.
     - top_wide_load_mode (both directions, backlogged session, port enabled
       in the first cycle after the change)
   * - HG-6
     - The key of a 100G frame was written as 2K(S) + (b >= 2), although the
       tap time already counts columns.
     - minor
     - The key is K(S) + (b >= 2).
     - fe100_lanes (unit), top_wide_keys
   * - HG-7
     - An /S/ in lane 1 truncates frame A and a /T/ in lane 3 ends the runt B
       in the same word. A front end with one verdict slot loses one verdict
       and hangs a parser.
     - minor
     - The wide front end has two verdict slots, and the dealer pairs both in
       frame order.
     - fe100_two_verdicts (unit), dealer_verdicts (unit), top_wide_errors
   * - HG-8
     - A frame waits in the dealer buffer and then in the parser's payload
       buffer, past the merger's skew, so events turn late without a drop.
     - minor
     - The dealer places a frame on a parser only while the words queued for
       that parser in the dealer, the parser's payload level and the frame's
       reservation fit ``Cfg.PayloadBufDepth``. The merger section derives
       that every frame then commits within the skew.
     - parser_skew_wait (unit), top_wide_load_limit
   * - HG-9
     - Frames to one parser were two idle cycles apart, so a frame of n words
       took its parser n + 2 cycles. At line rate each parser receives one
       frame in (L + 20) / 8 cycles, so the parsers fell behind for every
       length L with L mod 8 of 1, 2 or 3 (65-byte and 1,522-byte streams).
     - major
     - Frames to one parser are one idle cycle apart, the shortest gap a 25G
       front end also produces, with first words at least 10 cycles apart. A
       frame then takes max(n + 1, 10) cycles, below its share of the line
       rate at every length.
     - parser_dealer_rate (unit), dealer_long1522 (unit), top_wide_load_sizes
   * - HG-10
     - The used and wait figures counted a frame at its full reservation (191
       words at a maximum length of 1,522) until after its last block, so a
       parser holding one 64-byte frame looked nearly full. Alternating
       1,518-byte and 64-byte frames at line rate lost frames with capacity
       to spare.
     - major
     - Earlier frames count by their word count from the pipeline and the
       buffer, and the reservation counts only for the frame being decided.
     - dealer_alternate (unit)
   * - HG-11
     - Eight frames per parser in the start-record and verdict queues dropped
       a burst of 64-byte frames queued behind three long frames at line
       rate, with capacity to spare.
     - major
     - The queues hold ``Cfg.PayloadBufDepth`` / 8 = 64 frames per parser.
     - dealer_burst (unit)
   * - HG-12
     - A TCP segment whose ports lie past byte 47 (IPv4 options) was dealt by
       free space, so one session's segments met two parsers. The second
       segment read the state before the first committed, counted a false gap
       and lost the carried message.
     - major
     - The decision is taken from bytes that cover two VLAN tags and the
       longest IPv4 header, so every IPv4 TCP segment that is not a fragment
       is dealt by the hash.
     - top_wide_tcp (segments with their ports past the first 48 bytes)
   * - HG-13
     - A front end was busy for frames it does not accept, so with the group's
       ports disabled and 64-byte frames at line rate no cycle had every front
       end idle, and a mode change never took effect.
     - major
     - A front end is busy for a frame before its decision only while the port
       is enabled, and after it only when the frame was accepted.
     - fe_disabled, fe100_disabled (unit), top_wide_load_mode
   * - HG-14
     - The bound on the maximum length at 100G did not follow the placement
       rule. At 4,096 bytes no frame was ever placed, and half the buffer was
       one word short of what long frames at line rate need.
     - minor
     - The dealer section derives the bounds from the reservation and the
       placement rule.
     - dealer_max_len, dealer_reduced_long (unit)
   * - HG-15
     - A discard by a lane front end in the last cycles before a change to
       100G was counted on ports 4g+1 to 4g+3 after the change, which the
       register section said never happens.
     - minor
     - Increments caused by words presented before a mode change are counted
       on their own port after it, as the register and front-end sections
       state.
     - top_wide_load_mode (counters against the model)
   * - HG-16
     - The parser's busy output could fall for a cycle between a TCP commit and
       the offer of its write-back, and a mode change in that cycle left the
       write-back outstanding.
     - minor
     - Busy stays high until the frame is committed or rolled back and, for a
       TCP segment, until its write-back is accepted.
     - parser_busy_wb (unit, write-back port held not ready)
   * - HG-17
     - The 100G latency figure was explained by the dealer's decision and the
       wire, which does not match the dealer timing.
     - minor
     - The latency section derives the 104 cycles from the watermark floor,
       which the release waits for in both modes.
     - top_wide_load_full, top_wide_load_mixed (every measurement against its
       target, distribution printed)
   * - HG-18
     - The tables section bounded the delay from key to the order table with
       a merger skew of 768 columns, and left out the payload buffer.
     - minor
     - The bound is restated from the payload buffer, the event queues and the
       100G pipeline.
     - the window check of the tables testbench
   * - HG-19
     - A negative time-base step inside a frame lowers the timestamps of its
       later blocks, while every event of the frame carries the step count of
       its /S/, so the per-port order could not be checked from the events.
     - minor
     - Both front-end sections state the order rule by column: timestamps never
       decrease unless a negative step was taken between the two columns.
     - fe100_step (unit), top_wide_step
   * - HG-20
     - The dealer drop counter was described as counting lack of room only.
     - minor
     - It counts every frame that the dealer drops whole, for any reason.
     - dealer_overflow, dealer_wait_limit (unit), top_wide_load_overflow
   * - HG-21
     - The merger section's message accounting had no form for a port served by
       four parsers and a dealer that drops whole frames.
     - minor
     - The merger section gives the 100G form.
     - top_wide_load_overflow, top_wide_load_sessions
   * - HG-22
     - A long frame of one-byte messages on one parser of a 100G port lags past
       the skew while the other three parsers release later frames of the
       same port, so the port's records leave key order.
     - minor
     - Stated in the merger section: late events can reorder the events of a
       100G port, and the per-port order check skips late events. The merger
       is unchanged.
     - top_wide_late_order
   * - HG-23
     - A TCP rule that matches two sessions sends them to two parsers at 100G,
       whose write-backs then race on one rule's state.
     - minor
     - The flow table section requires a TCP rule to match the segments of
       exactly one session in one direction.
     - none; a configuration rule
   * - HG-24
     - The dealer stores every 8-byte word with its 80-bit time in 150-bit
       entries, 600 Kbit at full size against the 256 Kbit that the plan
       budgets.
     - minor
     - Open. The storage figure is stated in the dealer section, and a time
       per frame with a per-word offset was not taken.
     - ``make synth-unit UNIT=klt_port_dealer`` (tiles and area)
   * - HG-25
     - The parser's level can be two cycles old, so the word presented in the
       cycle before a decision was in neither term, and a frame placed at the
       limit could overflow the payload buffer by one word.
     - minor
     - The dealer compares with ``Cfg.PayloadBufDepth`` - 2.
     - dealer_parser_level (unit, parser held at its limit)
   * - HG-26
     - Group 0 at 100G with ``max_len`` 2,040 (R = 256). Once parser 0 has
       started every word of a 2,036-byte frame, all four parsers hold no
       waiting word, so a 66-byte frame 264 cycles after the long frame's /S/
       was offered to parser 0, failed the wait limit there on the long
       frame's words in its payload level, and was dropped while parsers 1 to
       3 were empty.
     - major
     - The fit checks are made on every parser. A frame that is not a TCP
       segment is placed on the parser with the lowest held figure among those
       it fits, and is dropped only when it fits none.
     - dealer_long_short, dealer_reduced_long_short (unit),
       top_wide_deal_long_short, top_wide_deal_long_short_reduced
   * - HG-27
     - The dealer section named the choice among parsers three ways (by free
       space, the emptiest parser, the lowest held figure), and these give
       different parsers when a parser's last words of a frame are still being
       written.
     - minor
     - The held figure is the one rule, and the other passages refer to it.
     - none; a document change
   * - HG-28
     - A 64-byte frame that fits the parser of a backlogged TCP session ties at
       no held word with three idle parsers and is placed on it, so it
       waits behind that parser's work, and frames that are not TCP segments
       can take room there that a later segment within its rate needs.
     - minor
     - Limits and rates states both effects. The choice by the held figure is
       kept, because the model cannot follow the parsers' levels.
     - none; a document change
   * - HG-29
     - The hash section still said a frame is offered to parser h, the merger
       section said the dealer drops a frame that exceeds the wait limit, and
       the fit rule read "its free space" as the frame's.
     - minor
     - The passages state placement on parser h only, the other parsers tried
       for a frame that is not a TCP segment, and the figures of parser i.
     - none; a document change
   * - HG-30
     - No directed test placed a frame away from the parser with the lowest
       held figure except through the wait limit, and the top-level model
       does not follow the parsers' levels.
     - minor
     - A directed unit test spills a frame past a parser that fails on each
       check in turn, on a tie, and for a TCP segment whose parser is full.
     - dealer_spill, dealer_reduced_spill (unit)
   * - IL-1
     - The host writes the enables in the first cycle after ``rst_ni``
       releases, and the pass-through's own copy of the reset releases a
       cycle later, so the write is answered and dropped. A write during
       ``rst_link_ni`` or just after it is answered OKAY and never applied.
     - major
     - The inline host port has a request and an acknowledge, the write
       response waits for the acknowledge, and a write while the link domain
       is not ready is answered SLVERR at once.
     - top_inline_first_cycle, regs_inline_rst and regs_inline_link_reset
       (unit)
   * - IL-2
     - ``rst_ni`` falls just before the edge at which the register block
       presents enables 0xFF, so some enable bits take the new value and some
       the old. ``rst_link_ni`` asserts during a forwarded-frame increment and
       the counter takes a mix of bits.
     - major
     - The settings word waits in flops without reset, only the request
       crosses through a synchronizer, and one synchronized strobe loads the
       word. Status and counts cross as levels and one-cycle pulses.
     - top_inline_rst_sweep, top_inline_link_sweep
   * - IL-3
     - After power-up or a link reset with the host driver down, every
       transmit port sends idles, so both neighbours report link up and
       link-state failover never fires.
     - major
     - A port whose forwarding is off sends the Local Fault ordered set, and
       a sticky status bit with an interrupt reports a reset of the link
       domain.
     - the transmit monitor in every top-level test, top_inline_link_reset
   * - IL-4
     - A forwarded source fails at byte 300 of a frame and then delivers /E/
       and continuous Local Fault. The frame stays open for ever, so a
       disable never takes effect and every mode write is ignored.
     - minor
     - A word that carries no frame data closes an open frame for switching.
     - top_inline_dark, inline_dark (unit)
   * - IL-5
     - At 25G the enable changes at an /S/ in byte 4, so the word carries the
       old state in bytes 0 to 3 and the new one in bytes 4 to 7, which is
       neither the source word nor the idle word that the plan's check
       demanded.
     - minor
     - The output is checked per 4-byte column at 25G and per lane word at
       100G, each equal to the source's or the Local Fault pattern, with the
       boundary only at a switch point.
     - top_inline_phases, top_inline_wide_phases, the transmit monitor
   * - IL-6
     - A 64-byte frame with /S/ in byte 0 puts its /T/ in byte 0 of a word.
       That word's columns begin with /T/ and /I/, so it counted as a word
       without frame data, and a disable took effect at its start and sent
       the frame without its /T/.
     - major
     - A column that begins with /T/ counts as frame data.
     - top_inline_phases, inline_term_first (unit)
   * - IL-7
     - At 100G the plan's Local Fault lane word had data in bytes 4 to 7, and
       the 25G word had a second ordered set in byte 4. Neither encodes as a
       valid block at 100G, so a 100G neighbour sees errors and never a fault.
     - major
     - One Local Fault word for both modes: the ordered set in bytes 0 to 3
       and four idles, sent from the first cycle of the link reset.
     - the transmit monitor in every top-level test, top_inline_wide_phases
   * - IL-8
     - A source that sends /S/ and then data without end never gives a switch
       point, so a disable and every mode change are blocked until a link
       reset.
     - minor
     - A frame open for 2,048 words after the word of its /S/ is closed for
       switching.
     - inline_open_limit (unit)
   * - IL-9
     - A write of enables 0xFF with a mode change while a port still forwards
       had its mode refused but its enables taken, so the write was answered
       OKAY and applied by half.
     - minor
     - A refused mode change ignores the whole write, and the specification
       gives the host's sequence for a mode change.
     - top_inline_mode, inline_mode_refused (unit)
   * - IL-10
     - At a mode change the first transmit word after the load comes from a
       source word switched under the old mode, which the output check read
       in the new mode's form.
     - minor
     - A transmit word is checked in the columns of the mode that switched its
       source word, and the Local Fault word no longer depends on the mode.
     - top_inline_mode
   * - IL-11
     - The map gave 0 as the reset value of ``INLINE_STATUS``, which reads
       0x00000003 once the link domain is ready after its reset, and
       ``INLINE_CTRL`` keeps its value across ``rst_ni``.
     - minor
     - The map refers to the text, which gives the values after each reset.
     - top_inline_regs
   * - IL-12
     - The Reset section said every signal between the reset domains passes
       through a synchronizer, while the pass-through section loads the
       settings word whole without one.
     - minor
     - The Reset section refers to the list of crossings, stated once.
     - none; a document change
