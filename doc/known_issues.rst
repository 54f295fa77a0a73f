Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found by tests, probes or reasoning. Tests named here are also
listed in ``dv/known_issues.txt``, so ``make test`` runs and reports them
without failing the suite. Planted faults named ``mutant-<id>`` there are
reported by ``make mutants`` without failing it.

Failing tests and surviving planted faults
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - ``top_long_frame`` fails
     - On one port, 1,522-byte frames of six-byte messages, with the other
       seven ports at full load. The parser's event-queue assertion
       ``a_transit_room`` fires on the short-frame ports while the merger holds
       them behind the long frame, and the merger counts 45 skew exclusions
       where none are expected (DR-15). No event, record or histogram entry is
       lost and the late count is 0. The cause is not yet found. Draining 245
       committed events takes about 245 cycles after the frame ends, which the
       384-cycle skew may not cover.
   * - planted fault m17 survives
     - The histogram statistics pipeline leaving reset with an update pending
       is visible only with a reset shorter than two clock edges during an
       update. No test does that yet.
   * - planted fault m22 survives
     - A parser forwarding entry pinned until its own frame starts needs a
       test with ten TCP rules and one answered frame held while nine others
       commit. No test does that yet.
   * - planted faults m04 and m15 waived
     - Both are argued unobservable in ``doc/mutants.rst``, but neither has a
       completed equivalence proof (the equivalence runs timed out).

Missed targets and steps not run
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - 2.56 ns not met at full size
     - ``make synth`` (one attempt): 2,008,157 cells, 2,109 register-file
       tiles, worst negative slack -374 ps before layout (the synthesis
       layout estimate misses by 81 ps). Worst slack per unit: parser -374
       (extractor plan to window data), export -345 (write response input to
       the producer index), flow table -261 (match to generation), tracker
       -176 (before its window state moved into a RAM, and it now meets the
       clock alone with 38 ps to spare), register block -108 (counter write-subtract), time base -51 (slew
       activation compare), merger -38, histogram engine -21. The other units
       meet the clock. Hold was not timed.
   * - layout, equivalence and netlist simulation not run
     - No ``make pnr`` target exists yet, so no layout at the reduced
       configuration, no equivalence check of a netlist against the RTL, and
       no top-level test of the synthesized netlist started from unknown state
       were run.
   * - parser latency budget row
     - The parser takes a mean of 23 and at most 30 cycles from the last word
       of a one-message frame to the event being visible, against the 22-cycle
       row that also covers the front end. The end-to-end figure is met:
       ``top_full_load`` measures 88 cycles from the last byte to the alarm
       interrupt against the 96-cycle target.
   * - write response bound 250 cycles
     - Records are sustained at full load, also during a snapshot, while write
       responses come within 250 cycles. The plan's figure of about 300 cycles
       was not met (``export_snap_load_slow``).
   * - area
     - The tracker keeps its window counts in a RAM and in a copy of it for
       the host lane, but still has about 71,000 registers. A parser instance
       is about 80,000 cells. Moving the per-stream statistics into RAM is not
       done.
   * - register counter timing
     - ``klt_sat_counter`` adds the increment and subtracts a host write in one
       cycle, which is the register block's worst path.

Weaknesses and limits
---------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - aging at the exact limit
     - The tables judge an entry's age against the tap time of the cycle in
       which the event reaches them, not against the event's key. An outcome
       at an age exactly equal to the limit therefore depends on pipeline
       timing.
   * - alarm ring entry
     - An alarm record (``klt_alarm_t``, 300 bits) does not fit a 256-bit
       entry, so the entry leaves out the key and bits 79 to 64 of the time.
       The message index links it to its record.
   * - table configuration at apply
     - The feed and order tables take new age limits and the hash salt from
       the cycle after an apply, also for events already in the pipeline. The
       salt should only be changed with apply-now on an idle block.
   * - rule change and TCP state
     - The last frames of a changed rule that are still served from the
       outgoing rule set receive a zero TCP state.
   * - histogram probes
     - Probes are accepted only in slots without a bin update. Updates are
       never delayed, as required, but probes get fewer slots than the plan
       allows.
   * - front end limits
     - A gap below the 25G minimum with /S/ in lane 4 of the word that holds /T/
       ends the previous frame as truncated. A frame with no bytes is counted
       as a runt and gives no verdict. An oversize frame is cut after the word
       in which it passes the maximum, and its reported length saturates at
       16,383.
   * - time base limits
     - Increment plus slew is not checked to stay positive. A PPS edge close
       to a clock edge can be captured one cycle late. A boundary multiple
       reached while the schedule is recomputed (133 cycles after a step or a
       length change) fires late.
   * - register-file models
     - The simulation models of the platform's register files assume
       active-high enables, a write mask bit of 1 to write and a read of the
       old word on a same-edge write. The macros' Liberty files do not state
       these.
   * - reduced configuration
     - The reduced configuration holds 64 events per port, so a frame with
       more than 64 messages loses the excess there.
   * - results window
     - A results RAM reply that arrives after the register block's 64-cycle
       time-out could be taken by the next read of the window.
   * - top-level gaps
     - Order-table overflow, host conversion, slews, per-packet sequence
       numbers, VLAN rule matching, restarting a stopped ring and error
       responses on the snapshot and alarm rings are tested only in the unit
       testbenches, not at the top level. The marker miss rate is printed, not
       asserted, at the top level.
   * - proofs
     - The merger and export proofs are bounded at 13 and 11 cycles. The
       merger proof keeps keys within 16 columns of the tap time, so the quiet
       spell past 2^31 columns is covered by simulation only. The export is
       proved at bursts of 4 and 4 outstanding. The histogram forwarding proof
       is not written.
