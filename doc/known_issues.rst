Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found by tests, probes or reasoning. Tests named here are also
listed in ``dv/known_issues.txt``, so ``make test`` runs and reports them
without failing the suite. Planted faults named ``mutant-<id>`` there are
reported by ``make mutants`` without failing it.

Failing tests
-------------

Under the team's simulator (``make test SIM=poppy``), which draws other random
initial states and stimulus from the same seed, the test below fails:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - ``timebase_random``
     - The random draw puts the time within about 300,000 ns of the 2^64 ns
       wrap, where the next multiple of the interval length wraps too, and the
       assertion ``a_first_above_base`` of the length prediction fires. The
       time base does not define its behaviour across the 64-bit wrap.

``make test SIM=poppy`` was run once on every test at an earlier revision.
Eight top-level tests failed there only because the harness wrote the
percentile check inputs into the Verilator build folder, and one because it
expected no status change for a refused conversion request. Both were fixed,
and those tests, the one above and every test added after that run passed or
failed as stated here on the final revision.

Missed targets and steps not passed
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - 2.56 ns not met at full size
     - ``make synth`` after two rounds of pipelining: worst slack -391 ps,
       total negative slack -47.8 ns, 1,827,111 cells (down from 2,001,137)
       and 2,149 register-file tiles. Worst slack per unit: parser -391
       (extractor context to the segment position, ``u_extract.ctx_q`` to
       ``pos_q``, and the header stage ``u_hdr.pos_q`` to ``lanes_q``), time
       base -175 (interval length from the register block into the length
       prediction remainder), merger -134 (last released key), export -84
       (ring configuration from the register block into the free-space base),
       conversion unit -62 (one divider stage), feed store -40 (counter
       outputs), register block -7 (counter sum). The flow table, front end,
       order table, binner, histogram engine and tracker meet the clock. The
       best figure of the parser was -235 ps, before it took sixteen frame
       descriptors for the long-frame envelope. Every unit meets the clock
       when synthesized alone (``make synth-unit``), so the misses are mostly
       paths between units and the whole design's wire estimate. No timing
       exception beyond the PPS and reset false paths was added. Hold is not
       timed at full size.
   * - layout of the reduced units
     - At revision 99b6541 the feed store and export meet setup at WC and hold
       at BC with no router DRC. The parser and histogram engine route with no
       DRC and meet setup, but miss hold at BC by 1.7 ps (one macro
       write-data pin, a path that met after global routing) and 6.2 ps
       (``u_scan.scan_q``, where the rows are too full for the hold repair
       after global routing). The flow table fails pin placement (18,402 pins
       for 17,792 places). The register block, time base, front end, merger,
       order table, binner, conversion unit and tracker were laid out on an
       earlier revision only, where the register block was stopped in
       placement and the others met every check.
   * - whole block not laid out
     - The reduced block synthesizes to about 1.19 million cells with 203
       register-file macros, so layout, equivalence and netlist simulation are
       done unit by unit or on the synthesized netlist only.
   * - equivalence of routed netlists
     - ``make eqcheck`` proves the synthesized and the routed netlist of each
       unit of the reduced configuration equal to its RTL. At revision 99b6541
       the routed netlists of the feed store, parser, histogram engine and
       export were proven. A unit that has not been laid out fails its routed
       proof, as the flow table does. The whole block was not proven in one
       piece.
   * - netlist simulation
     - ``make netsim`` starts the synthesized reduced block from unknown state
       and every control output is known after reset. It was run on the same
       earlier revision as the layout and not repeated. top_single_ab (4 of
       1,409 checks) and top_feed_orders (8 of 6,089) fail because the
       top-level harness and model assume the full configuration (64 streams),
       so live-statistics reads of streams 4 and 5 land on streams 0 and 1.
       The reduced RTL fails the same checks in the same way.
   * - area
     - ``make synth`` reports about 453,000 flops at full size, with nearly
       as many hold multiplexers (AO32 cells), because the library's flops
       have no enable. A trial of ``make synth`` with the synthesis tool's
       clock gating, on an earlier revision, cut the cells from 1.93 to 1.36
       million but worsened the worst slack from -274 to -421 ps, so it is not
       used. Flop arrays above 4,096 bits that remain: the register
       block's rule shadow and applied copies (11,328 bits each), threshold
       shadow and applied copies (10,176 bits each) and counter sums (11,288
       bits), because every shadow copy is applied in one cycle and every
       counter saturates with a same-cycle subtract; the flow table's held rule
       set (11,328 bits), because all rules are matched every cycle; the
       histogram engine's input queue (64 by 282 bits); the export's record and
       snapshot queues (64 and 32 entries of 256 bits); the tracker's word
       occupancy bits (8,192). The last three were not moved into RAM.

Weaknesses and limits
---------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - alarm ring entry
     - An alarm record (``klt_alarm_t``, 300 bits) does not fit a 256-bit
       entry, so the entry leaves out the key and bits 79 to 64 of the time.
       The message index links it to its record.
   * - table configuration at apply
     - The order table takes a new age limit and hash salt from the second
       cycle after an apply and the feed store a new age limit from the third,
       also for events already in the pipeline. The salt should only be changed
       with apply-now on an idle block.
   * - table key window
     - Aging by key assumes that every event reaches the order table within
       32,768 columns of its key, which the scrub margin covers. The unit tests
       tables_scrub_hazard, tables_order_scrub_hazard, tables_age_limit,
       tables_scrub_margin, tables_random and tables_reset, with their reduced
       and tile-model variants, present events up to about 444,000 columns
       after their keys, although they pass. Only tables_aging, tables_wrap and
       tables_overflow check the window.
   * - markers with few samples
     - A moving marker that is placed at a stream's first sample of an
       interval can end the interval far from the exact scan when many samples
       of a new range arrive just before the boundary (top_interval_lead and
       top_interval_edge print a marker at bin 23 against a scan at bin 264).
       The 99% target is asserted only in the random runs, where it holds.
   * - apply-now and the tracker
     - An apply-now restarts the tracker's counts but does not clear the
       histogram, so it is meant only for a block without traffic.
   * - front end limits
     - A gap below the 25G minimum with /S/ in lane 4 of the word that holds /T/
       ends the previous frame as truncated. A frame with no bytes is counted
       as a runt and gives no verdict. An oversize frame is cut after the word
       in which it passes the maximum, and its reported length saturates at
       16,383.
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
   * - planted fault m39
     - The fault sets ``cnt_rd_region_q`` in the register block to 1 at reset.
       It survives every register block test and cannot be caught, because
       every read loads the flag in ``RdSample`` before ``RdMux`` uses it, and
       ``rd_in_range_q`` is low until then. No formal proof was run. It is
       listed here because both waivers are taken.
   * - planted fault m40
     - The fault narrows the cast of the length step of the parser's field end
       from 17 to 15 bits. The step is sign-extended from 8 bits, so the value
       is unchanged, and a Yosys equivalence check of ``klt_parser_position``
       proved the faulty unit equal to the original. It is listed here
       because both waivers are taken.
   * - proofs
     - The merger and export proofs are bounded at 13 and 11 cycles. The
       merger proof keeps keys within 16 columns of the tap time, so the quiet
       spell past 2^31 columns is covered by simulation only. The export is
       proved at bursts of 4 and 4 outstanding. The histogram forwarding proof
       is not written.
