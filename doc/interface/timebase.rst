Time base
=========

The time base keeps the block's time, a count of nanoseconds with 32 fraction
bits, and publishes it as 64.16 ns. It also keeps the tap time, applies
scheduled steps and slews, captures the time of PPS edges and marks interval
boundaries. Every output is a register.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Signal
     - Dir
     - Description
   * - ``pps_i``
     - in
     - pulse per second, asynchronous
   * - ``cfg_i``
     - in
     - increment, interval length, and the step and slew settings with their
       one-cycle arm inputs (``klt_tb_cfg_t``)
   * - ``apply_pending_i``
     - in
     - copied into the boundary token
   * - ``tb_o.now``
     - out
     - time, 64.16 ns
   * - ``tb_o.tap``
     - out
     - tap time, two columns of 1.28 ns per cycle
   * - ``tb_o.half_incr``
     - out
     - half of the increment in use, 16.16 ns
   * - ``tb_o.step_cnt``
     - out
     - number of steps taken, modulo 256
   * - ``tb_o.boundary``, ``tb_o.token``
     - out
     - one-cycle boundary pulse and its token (``klt_token_t``)
   * - ``status_o``
     - out
     - PPS capture, pending and active flags, interval number, skipped
       boundaries and clamped increments (``klt_tb_status_t``)

Counting
--------

Cycle 0 is the first cycle after the release of ``rst_ni``, and n counts
cycles from there. The time has an internal value A(n) in units of 2^-32 ns,
and ``now`` in cycle n is A(n) with its 16 lowest bits dropped. ``tap`` in cycle
n is 2n modulo 2^32, and it is never stepped or slewed.

The increment in use in cycle m is

E(m) = I(m - 1) + s(m),

where I(m - 1) is ``cfg_i.incr`` (8.32 ns) in the cycle before, taken as 2.56 ns
(0x2_8F5C_28F6) for m = 0, and s(m) is the slew offset while a slew is active in
cycle m and 0 otherwise. When I(m - 1) + s(m) is zero or negative, E(m) is 1
(2^-32 ns) instead, so the time never stands still or runs back. Each such
cycle m is counted in ``status_o.incr_clamped`` from cycle m + 1, saturating at
2^32 - 1. The internal value is A(n) = 0 for n <= 4 and

A(n + 1) = A(n) + E(n - 4) + P(n - 4) for n >= 4,

where P(m) is the step offset shifted into 2^-32 ns units when a step fires in
cycle m and 0 otherwise. All arithmetic is modulo 2^96. ``half_incr`` in cycle n
is floor(E(n - 4) / 2^17) for n >= 4 and 0 before. It is half of
``now(n + 1) - now(n)`` when no step is involved.

With the reset increment the published time drifts from an ideal 2.56 ns per
cycle by 5.6e-11 ns per cycle, which is below one unit of ``now`` over the first
270,000 cycles.

Steps and slews
---------------

A one-cycle ``cfg_i.step_arm`` in cycle a captures ``step_offset`` (signed
64.16 ns) and ``step_at`` (64.16 ns). The step is pending from cycle a + 1, and
it fires in the first cycle f >= a + 2 in which ``now(f)`` >= ``step_at``. When
the step fires in cycle f, the offset enters A(f + 5), and ``step_cnt`` is one
higher from cycle f + 5. A step armed with a time already reached fires in
cycle a + 2. Another arm replaces a pending step, also when it comes in the
cycle f - 1 in which the step would otherwise have been decided.

A one-cycle ``cfg_i.slew_arm`` captures ``slew_offset`` (signed 0.32 ns),
``slew_cycles`` and ``slew_at`` in the same way, and the slew fires by the same
rule. A slew that fires in cycle f is active in cycles f to f + slew_cycles - 1,
so it changes E for that many cycles. A slew of zero cycles does nothing, and a
slew that fires while another one is active replaces it.

``status_o.step_pending`` and ``status_o.slew_pending`` are high from the cycle
after the arm to the cycle before the firing cycle. ``status_o.slew_active`` is
high in the cycles in which the slew is active.

PPS capture
-----------

``pps_i`` passes a two-stage synchronizer, and only its rising edges count.
When ``pps_i`` is sampled high at the end of cycle e after being sampled low in
cycle e - 1 (or at the release of reset), ``status_o.pps_time`` becomes
``now(e)`` and ``status_o.pps_count`` increments, both from cycle e + 3. The
synchronizer delay is compensated by capturing a copy of the time that is two
cycles old. Because the input is asynchronous, a real edge near the clock edge
can be taken one cycle later, which shifts the capture by one increment. The
pulse must be high for at least one cycle and low for at least one cycle
between edges.

Interval boundaries
-------------------

``cfg_i.interval_len`` gives the interval length L in ns (34 bits). L = 0
disables boundaries. The time base keeps the next boundary B, which is always a
multiple of L.

B is computed anew, as the smallest multiple of L above the integer nanoseconds
of ``now(t)``, in two kinds of cycle t: a cycle in which ``interval_len``
differs from its value in the previous cycle (the value before cycle 0 counts
as 0), and the cycle f + 5 in which a step becomes visible. The computation is
a serial remainder, so B is not compared before cycle t + 133. Another such
cycle during the computation starts it again.

A step that is armed early enough has its B computed before it becomes
visible. From its arm in cycle a, the time base finds the smallest multiple of
L above the integer nanoseconds of ``step_at + step_offset`` (B_s), which takes
137 cycles. Let p be the later of a and the last cycle in which
``interval_len`` changed. When the step becomes visible in cycle t = f + 5 with
t >= p + 137, ``interval_len`` does not change in cycle t, and B_s or B_s + L
lies above the integer nanoseconds of ``now(t)``, B is compared from cycle
t + 2 instead of t + 133, or from t + 3 when a boundary was reached in cycle t.
B has the same value as after a serial computation.
Because the step fires within one increment of ``step_at`` and the time never
decreases, ``now(t)`` is at least ``step_at + step_offset``, and the first of
B_s and B_s + L above it is the smallest multiple above it. A boundary that
falls in the 133 cycles after such a step is therefore reached on time. A step
armed with a time already reached
fires in cycle a + 2 and keeps the serial computation.

The time reaches B in the first cycle n, no earlier than that, with
``now(n)`` >= B. B then advances by L, and the next boundary can be reached no
earlier than cycle n + 4. Because a step keeps the old B until its own
recomputation, a step that carries the time past B reaches it in cycle f + 5.

A boundary reached in cycle n is accepted when no boundary has been accepted
since reset, or when the last accepted one was in cycle n - 262,144
(``Cfg.MinBoundaryCycles``) or earlier. An accepted boundary gives, in cycle n:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Value
   * - ``tb_o.boundary``
     - 1, for this cycle only
   * - ``tb_o.token.key``
     - ``tap(n)``, the boundary key
   * - ``tb_o.token.time_at``
     - ``now(n)``
   * - ``tb_o.token.interval``, ``status_o.interval``
     - the number of the interval that starts, one more than before (0
       after reset)
   * - ``tb_o.token.apply``
     - ``apply_pending_i`` in cycle n

A boundary that is not accepted gives no pulse. ``status_o.boundaries_skipped``
increments from cycle n, saturating at 2^32 - 1, and the interval runs on to
the next multiple.

A backward step that brings the time below the boundary just accepted makes the
time base reach that multiple a second time, and the spacing rule skips it when
it comes within 262,144 cycles.

Reset
-----

``rst_ni`` sets the time, the tap time, the step count, the interval number, the
skipped and clamped counts and the PPS capture to zero, drops pending and active steps and
slews, and clears the boundary schedule. The interval length and increment are
taken from ``cfg_i`` from cycle 0 on, so a nonzero interval length starts a new
computation of B in cycle 0.
