Time base
=========

The time base keeps the block's time, a count of nanoseconds with 32 fraction
bits, and publishes it as 64.16 ns. It also keeps the tap time, applies
scheduled steps and slews, captures the time of PPS edges and marks interval
boundaries. Every input except ``pps_i`` is registered on entry, and every
output is a register except the pending and active flags of ``status_o``, which
follow the firing decision of the same cycle. The cycle figures below count
from the cycle in which ``cfg_i`` and ``apply_pending_i`` carry a value.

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

E(m) = I(m - 2) + s(m),

where I(m - 2) is ``cfg_i.incr`` (8.32 ns) two cycles before, taken as 2.56 ns
(0x2_8F5C_28F6) for m = 0 and m = 1, and s(m) is the slew offset while a slew is
active in cycle m and 0 otherwise. When I(m - 2) + s(m) is zero or negative, E(m) is 1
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

Time arithmetic
---------------

Because A is kept modulo 2^96, the time wraps from 2^64 ns to 0, and ``now``
and every time derived from it are taken modulo 2^64 ns. T(n) denotes the
integer nanoseconds of ``now(n)`` (bits 79..16). Three rules compare and
extend times across the wrap.

A scheduled time X (64.16 ns) is reached in cycle n when ``now(n)`` - X,
taken modulo 2^80 in units of 2^-16 ns, is below 2^79, that is, when the
difference read as a signed 64.16 value is zero or positive. A time less than
2^63 ns behind the current time therefore counts as reached, and a time
2^63 ns or more behind counts as ahead.

An integer time X (ns) is reached by an integer time T when T - X modulo 2^64
is below 2^63, and X lies above T when it is not reached by T, that is, when
T - X read as a signed 64-bit value is negative.

The multiples of an interval length L are counted modulo 2^64. For an integer
time T and L >= 1, let K = (floor(T / L) + 1) x L, computed without a limit
on width. The next multiple N(T, L) is K when K is below 2^64, and 0 when K
is 2^64 or more. Because 2^64 counts as the multiple 0, the last interval
before the wrap ends at the wrap and is 2^64 mod L ns long, shorter than L
unless L divides 2^64. For L = 1,000,000 ns the last multiple below the wrap
is 18,446,744,073,709,000,000, the interval that starts there lasts 551,616
ns, and the next one runs from 0 to 1,000,000 ns. The multiple after a
boundary B is N(B, L), so the multiple after 0 is L.

Steps and slews
---------------

A one-cycle ``cfg_i.step_arm`` in cycle a captures ``step_offset`` (signed
64.16 ns) and ``step_at`` (64.16 ns). The step is pending from cycle a + 1. Let
p be the later of a and the last cycle in which a new interval length took
effect (see Interval boundaries). The step fires in the first cycle f >= p + 135
in which ``step_at`` is reached. The hold of 135 cycles gives the time base
the time to compute the boundary schedule after the step before the step becomes
visible. When the step fires in cycle f, the offset enters A(f + 5), and
``step_cnt`` is one higher from cycle f + 5. A step armed with a time already
reached (less than 2^63 ns behind) fires in cycle p + 135. Another arm replaces a pending step, also when
it comes in the cycle f - 1 in which the step would otherwise have been decided.

A one-cycle ``cfg_i.slew_arm`` in cycle a captures ``slew_offset`` (signed
0.32 ns), ``slew_cycles`` and ``slew_at``. The slew is pending from cycle
a + 1 and fires in the first cycle f >= a + 4 in which ``slew_at`` is reached.
The hold of 4 cycles gives the time base the time to compare ``slew_at`` and
to form the slewed increment before the firing cycle. A slew armed with a time
already reached (less than 2^63 ns behind) fires in cycle a + 4. Another arm
replaces a pending slew and starts the hold again, also when it comes in the
cycle f - 1 in which the slew would otherwise have been decided. The replaced
slew never fires, and the new one fires no earlier than 4 cycles after its own
arm.

A slew that fires in cycle f is active in cycles f to f + slew_cycles - 1, so
it changes E for that many cycles. An arm has no effect on a slew that is
already active. A slew that fires while another one is active replaces it, so
the earlier slew is active for the last time in cycle f - 1 and its remaining
cycles are dropped. A slew of zero cycles is never active. It changes no
increment, but when it fires during another slew it ends that slew in the same
way.

The decisions of cycle n compare ``step_at`` and ``slew_at`` with ``now(n)``,
and neither decision depends on the other. A step that fires in cycle g moves
``now`` from cycle g + 5, so a slew decided in cycles g to g + 4 sees the time
before the step, and a slew decided from cycle g + 5 on sees the stepped time.
A step and a slew can fire in the same cycle f. A(f + 5) then takes both the
step offset P(f) and the first slewed increment E(f).

A slew fires at most once, in the first cycle f >= a + 4 in which ``now(f)``
has reached ``slew_at``, whether the time got there by counting or by a step. A
forward step that carries the time from below ``slew_at`` to past it fires a
pending slew in cycle g + 5, or in cycle a + 4 when that is later, although the
time never equalled ``slew_at``. When a backward step makes the time pass
``slew_at`` a second time, the slew has already fired at the first passing, and
the second passing has no effect. A slew whose time was reached before cycle
a + 4 but is no longer reached in cycle a + 4, because a backward step became
visible in between, waits until the time reaches ``slew_at`` again. This is the
one exception to the rule that a slew armed with a time already reached fires
in cycle a + 4. A step armed in cycles g to g + 4, while an earlier step that
fired in cycle g is not yet visible, waits in the same way when that step takes
the time back below its ``step_at``.

``status_o.step_pending`` and ``status_o.slew_pending`` are high from the cycle
after the arm to the cycle before the firing cycle. When a pending step or slew
is replaced, the flag stays high without a gap until the later one fires.
``status_o.slew_active`` is high in the cycles in which a slew is active, from
the firing cycle on.

PPS capture
-----------

``pps_i`` passes a two-stage synchronizer, and only its rising edges count.
When ``pps_i`` is sampled high at the end of cycle e after being sampled low in
cycle e - 1 (or at the release of reset), ``status_o.pps_time`` becomes
``now(e)`` and ``status_o.pps_count`` increments, both from cycle e + 3.
The capture is the time as it stands and wraps with it, so a capture after the
wrap reads below one taken before it. The
synchronizer delay is compensated by capturing a copy of the time that is two
cycles old. Because the input is asynchronous, a real edge near the clock edge
can be taken one cycle later, which shifts the capture by one increment. The
pulse must be high for at least one cycle and low for at least one cycle
between edges.

Interval boundaries
-------------------

The interval length L in force is given in ns (34 bits), and L = 0 disables
boundaries. The time base keeps the next boundary B, which is always a multiple
of L counted modulo 2^64 as in Time arithmetic.

A new length requested on ``cfg_i.interval_len`` takes effect 134 cycles after
the request, so that its first boundary can be computed ahead while the old
length stays in force. A lead starts in every cycle c in which
``interval_len`` differs from its value in the previous cycle (the value before
cycle 0 counts as 0), and, while a lead runs, in each cycle f to f + 5 of a step
that fires in cycle f. From cycle c the time base computes M = N(T(c), L') for
the requested length L', and its successor M' = N(M, L'). In cycle
s = c + 134, unless another lead starts in that cycle, the new length takes
effect: L becomes L', and B becomes M if M lies above T(s), otherwise M' if M'
lies above T(s). A boundary of
the new schedule can be reached from cycle s + 2, or from s + 3 when a boundary
is reached in cycle s + 1.

Until cycle s the old length and its schedule stay in force. In cycle s + 1 the
old B is still compared, also when the new B is computed serially. A boundary
of the old length that falls in the lead is therefore reached on time, and a
multiple of L' reached before cycle s is no boundary. A new length whose first
boundary is to be the multiple X must be requested in a cycle c with
``now(c + 134)`` below X, which is at least 134 cycles (343 ns at 2.56 ns per
cycle) before the time reaches X. When L' is 0, no boundary comes after cycle
s + 1. When neither M nor M' lies above T(s), which needs the time to advance by
more than L' during the lead, B is computed serially in cycle s.

The serial computation finds N(T(t), L) for a cycle t. It is a remainder taken one bit at a
time, so the new B is not compared before cycle t + 133, and another serial start
during the computation starts it again. Besides the case above, it is used in
the cycle t = f + 5 in which a step becomes visible, unless the step's schedule
was computed ahead.

The schedule after a step is computed ahead. From cycle p (the later of the
arm and the last length switch, as in Steps and slews) the time base takes the
step's start time S, which is ``now(p)`` when ``step_at`` is reached in cycle p
and ``step_at`` otherwise, and finds B_s = N(T_s, L), where T_s is the integer
nanoseconds of S + ``step_offset`` modulo 2^80 (64.16 ns). This takes 140
cycles. The hold makes t = f + 5 at least p + 140, so B_s is always ready when
the step becomes visible. B becomes B_s if B_s lies above T(t), otherwise
N(B_s, L) if that lies above T(t), and a boundary can be reached from cycle
t + 2, or from t + 3 when a boundary is reached in cycle t + 1. The step fires
no earlier than ``step_at`` and than cycle p, so ``now(t)`` is at or past
S + ``step_offset``, and the value taken is N(T(t), L) unless the time advanced
by more than L between S and cycle f. Only then is the serial computation used
after a step, and a boundary that falls in the 133 cycles after the step is
late.

The time reaches B in the first cycle n, no earlier than that, in which B is
reached by T(n). B then becomes N(B, L), and the next boundary can be reached no
earlier than cycle n + 4. A boundary at 0 is reached when the time wraps. Because a step keeps the old B until its own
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
     - ``apply_pending_i`` in cycle n - 1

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
taken from ``cfg_i`` from cycle 0 on. The length in force is 0 after reset, so a
nonzero interval length starts a lead in cycle 0 and takes effect in cycle 134.
