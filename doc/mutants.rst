Planted faults
==============

The unit tests are measured against 30 planted faults (mutants). Each one is a
one-line change to the RTL on a line drawn with ``shuf`` from the unit
sources, half in control logic and half in the datapath, using the first
operator of a fixed list that applies to the line. These are deliberate test
bugs. Each is applied only to a copy of the design under
``build/mutants/<id>/`` and never to ``rtl/`` itself.

Table
-----

``dv/mutants/mutants.tsv`` holds one row per fault with its id, file, line,
kind, operator, old text, new text and the test that catches it. The rows were
written by ``dv/mutants/draw.py`` and are kept as drawn. A row leaves the table
only if it no longer builds or its line is gone, and a later draw only adds
rows. The test column names one test from a ``tests.txt`` under ``dv/unit``.
It reads ``waived`` when ``dv/mutants/waivers.txt`` gives the reason, and at
most two rows may be waived. A ``-`` marks a fault that no test catches yet.

Running
-------

``make mutants`` runs ``dv/mutants/run.py`` over every row, four rows at a
time. For each row the script copies ``rtl/``, ``include/`` and ``dv/``, writes
the new text over the old line (found again by its text if the line has moved)
and runs the row's test in the copy through ``dv/run_tests.py`` at seed 1. A
fault is killed when the test fails, including by the testbench's cycle
watchdog. A build error, a wall-clock time-out, an unknown test name and a
``-`` are not kills. The target fails unless every row is killed or waived.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Option
     - Effect
   * - ``--find [AREA]``
     - runs every test of ``AREA`` (by default the unit of the row's file) on
       the faulty copy and lists the tests that fail, in ``tests.txt`` order
   * - ``--clean``
     - with ``--find``, runs the same tests on an unchanged copy
   * - ``-k PATTERNS``
     - with ``--find``, keeps only the tests that match one of these
       comma-separated patterns, so that only their builds are made
   * - ``--timeout S``
     - with ``--find``, limits each test to ``S`` seconds of wall clock
   * - ``--base REV``
     - copies the design as committed at ``REV`` instead of the working tree
   * - ``--rows N``, ``-j N``
     - rows run at once, and jobs given to the runner of each row

Results
-------

Every row was run with ``--find`` against the tests of its unit's main build,
and the survivors also against the unit's other builds (the reduced
conversion unit, the full-size histogram engine and the deep-event parser). The same tests pass on an unchanged copy. The test column holds the
first test in ``tests.txt`` order that fails on the fault. The killed rows were
then run again through the test column alone, as ``make mutants`` runs them,
with the design as committed, and all 25 were killed again. The target itself
was not run as a whole.

.. list-table::
   :header-rows: 1
   :widths: 8 12 10 16 54

   * - Id
     - Unit
     - Kind
     - Operator
     - Result
   * - m01
     - regs
     - control
     - eq-to-ne
     - killed by ``regs_host``
   * - m02
     - regs
     - control
     - lt-to-le
     - killed by ``regs_basic``
   * - m03
     - parser
     - control
     - and-to-or
     - killed by ``parser_basic``
   * - m04
     - convert
     - control
     - and-to-or
     - waived, see below
   * - m05
     - parser
     - control
     - eq-to-ne
     - killed by ``parser_tcp_cut``
   * - m06
     - convert
     - control
     - eq-to-ne
     - killed by ``klt_convert_basic``
   * - m07
     - convert
     - control
     - and-to-or
     - killed by ``klt_convert_basic``
   * - m08
     - parser
     - control
     - and-to-or
     - killed by ``parser_basic``
   * - m09
     - parser
     - control
     - lt-to-le
     - killed by ``parser_tcp_cut``
   * - m10
     - parser
     - control
     - ne-to-eq
     - killed by ``parser_basic``
   * - m11
     - hist
     - control
     - or-to-and
     - killed by ``klt_hist_engine_basic``
   * - m12
     - merger
     - control
     - and-to-or
     - killed by ``merger_basic``
   * - m13
     - export
     - control
     - one-to-zero
     - killed by ``export_basic``
   * - m14
     - export
     - control
     - and-to-or
     - killed by ``export_basic``
   * - m15
     - convert
     - control
     - minus-to-plus
     - waived, see below
   * - m16
     - hist
     - data
     - plus-to-minus
     - killed by ``klt_hist_engine_basic``
   * - m17
     - hist
     - data
     - zero-to-one
     - survives, see below
   * - m18
     - flow
     - data
     - eq-to-ne
     - killed by ``flow_random``
   * - m19
     - hist
     - data
     - one-to-zero
     - killed by ``klt_hist_engine_basic``
   * - m20
     - convert
     - data
     - drop-not
     - killed by ``klt_convert_basic``
   * - m21
     - parser
     - data
     - and-to-or
     - killed by ``parser_basic``
   * - m22
     - parser
     - data
     - zero-to-one
     - survives, see below
   * - m23
     - hist
     - data
     - eq-to-ne
     - killed by ``klt_hist_engine_basic``
   * - m24
     - binner
     - data
     - minus-to-plus
     - killed by ``klt_binner_basic``
   * - m25
     - hist
     - data
     - plus-to-minus
     - killed by ``klt_hist_engine_basic``
   * - m26
     - tracker
     - data
     - or-to-and
     - killed by ``klt_pct_tracker_basic``
   * - m27
     - hist
     - data
     - eq-to-ne
     - killed by ``klt_hist_engine_basic``
   * - m28
     - flow
     - data
     - plus-to-minus
     - killed by ``flow_boundary``
   * - m29
     - hist
     - data
     - and-to-or
     - killed by ``klt_hist_engine_basic``
   * - m30
     - tracker
     - data
     - one-to-zero
     - killed by ``klt_pct_tracker_basic``

Of the 30 rows, 26 are killed, two are waived and two survive. The two
survivors are listed as known issues, and ``make mutants`` reports them
without failing until their tests are added.

Waived rows
-----------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Id
     - Reason
   * - m04
     - The conversion unit then loads ``host_rsp_o`` on every result instead of
       on host results only. The value differs only in cycles where
       ``host_rsp_valid_o`` is low, and the register block takes it only with
       ``host_rsp_valid_o``, so no read of ``CONV_VALUE`` can differ.
   * - m15
     - The cast of ``MaxOctave`` (30) widens from 5 to 15 bits. The unsigned
       compare with the 5-bit octave gives the same result for every input.

Neither waiver is backed by a completed equivalence proof of the unit. An eqy
run on the conversion unit did not finish its partitioning within 15 minutes.
A Yosys ``equiv_simple`` and ``equiv_induct`` run on m15 proved every matched
signal except 25 bits of the rotation sum, whose cone does not contain the
changed line, so ``equiv_status`` still failed. The same run on m04 did not
finish within 10 minutes. For m15, ``sat -prove`` on the changed compare alone
shows the old and new expressions equal for every octave.

Surviving rows
--------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Id
     - Test that would kill it
   * - m17
     - ``c_upd_q`` in the statistics pipeline leaves reset set, so the first
       cycles after reset write the middle and upper sum slices of the stream
       and copy held in the unreset stage registers. Those hold zero whenever reset
       spans two clock edges, because ``p1_q`` is reset. A test must pulse
       ``rst_ni`` low between two rising edges while an update is in the
       statistics pipeline, then add one update of latency L to that stream
       and read its sum. The sum must be L. With the fault it also holds part of
       the sum and latency from before the reset.
   * - m22
     - A frame that waits for a TCP write-back pins every forwarding entry
       written back meanwhile. With the fault those pins stay until the frame
       starts, instead of being released when its own answer (of another rule)
       arrives. The parser has nine forwarding entries. A
       test should hold one frame answered but not started while frames of
       nine other TCP rules commit (ten or more TCP rules enabled). The commit
       of the ninth must not wait and every message must come out. With the
       fault no entry is free, so the commit is expected to stall behind the
       pinned frame. This was not run, and the deep-event ``parser_perf``
       test passes with the fault.
