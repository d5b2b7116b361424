Timing recovery
===============

The timing unit (``hd_timing``) turns the 480 Msps stream from the front end into
half-symbol samples at 12 to 220 Msps. One numerically controlled oscillator (NCO)
decides where every output sample lies between two input samples. One cubic Farrow
interpolator per polarization computes the sample there. A Gardner timing error
detector (TED) compares each pair of output samples and steers the NCO through a
proportional-integral (PI) loop filter.

Everything is defined on the input sample index. The NCO, the loop and the input
delay line move once per input sample, and every delay in the loop is a fixed
number of samples. A sample-indexed model therefore reproduces the output of the
RTL exactly, including the cycle in which each output strobe appears.

All arithmetic below is on integers. ``floor(a / 2^k)`` is an arithmetic right
shift, and no intermediate value wraps unless the text says so.

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Port
     - Width
     - Description
   * - ``i_en``
     - 1
     - Unit enable from ``hd_pwr``. Low stops every register of the unit.
   * - ``i_valid``
     - 1
     - Input sample valid, high from sample 11 on. Only an assertion reads it.
   * - ``i_data[p]``
     - 2 x 16
     - Input sample of polarization ``p``, real and imaginary part.
   * - ``i_track``
     - 1
     - Tracking flag of the sequencer (``o_track`` of ``hd_acq``), high in LOCKED. It narrows
       the loop (see `Narrowing`_).
   * - ``o_strobe``
     - 1
     - Asserted for one cycle with every half-symbol output sample.
   * - ``o_last``
     - 1
     - Asserted with the on-time sample, the second sample of a pair.
   * - ``o_data[p]``
     - 2 x 16
     - Output sample, valid while ``o_strobe`` is asserted.
   * - ``o_integ``
     - 32
     - Loop integrator, two's complement.
   * - ``o_sat_nco``
     - 1
     - Asserted in every sample in which the NCO increment is clamped.
   * - ``o_sat_loop``
     - 1
     - Asserted for one cycle when a loop update saturates.
   * - ``o_sat_farrow[p]``
     - 1
     - Asserted with ``o_strobe`` when the output sample of polarization ``p`` saturated.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``inc``
     - Nominal NCO increment, ``round(2^32 * f_hs / 480 MHz)`` for a half-symbol
       rate ``f_hs``. Twice the symbol rate, so 6 Mbaud gives ``inc = 107374182``
       and 110 Mbaud gives ``inc = 1968526677``.
   * - ``loop_en``
     - 1 closes the loop. 0 clears the loop output ``u`` and the integrator.
   * - ``freeze``
     - 1 holds the integrator. The proportional path stays active.
   * - ``kp``, ``ki``
     - Proportional and integral gain, ``mant * 2^-shift`` (``step_t``), used for
       acquisition.
   * - ``narrow_steps``
     - Number of narrowing steps while tracking, 0 to 15. 0 keeps ``kp`` and ``ki``.
   * - ``narrow_period``
     - Symbols (on-time strobes) between narrowing steps, 0 acts as 1.

The unit reads the committed configuration directly, so a commit takes effect in
the sample after it is applied. The reciprocal of ``inc`` follows a change 23
samples later, or later still after two changes in quick succession (see
`Reciprocal`_). The cycles in which the loop reads ``kp``, ``ki``,
``freeze`` and ``loop_en`` are given under `Loop filter`_.

Sample index and start
----------------------

Sample ``m`` is the input presented in the ``m``-th cycle after reset, counting
from 0 at the first cycle with ``i_rst_n`` high, whatever ``i_valid`` is.
Cycles with ``i_en`` low are not counted (see `Power`_). The
output strobe cycles given below use the same index. The unit expects
``i_valid`` high from sample 32 on, and an assertion checks this. The front end
asserts it from sample 11.

The NCO stays at zero for the first 32 samples, so the first reciprocal is
ready before the first output sample. Samples 0 to 31 still enter the delay line.

NCO
---

The NCO is a 32-bit phase accumulator ``a``. With ``a(32) = 0``, every sample
``n >= 32`` performs

.. code-block:: text

   s      = a(n) + I(n)
   wrap   = (s >= 2^32)
   a(n+1) = s mod 2^32

The total increment ``I(n)`` is registered. It uses the configuration and the
loop output ``u`` of the previous sample:

.. code-block:: text

   I(n) = clamp(inc(n-1) - u(n-1), floor(inc(n-1) / 2), 2^31)

``u`` is the loop output defined under `Loop filter`_, zero after reset. When
either bound of the clamp is applied, ``o_sat_nco`` is asserted in sample ``n``
(only for ``n >= 32``). The upper bound keeps two output samples at least two
input samples apart. The lower bound is never above the upper one.

The lower bound keeps the strobes coming at half the programmed rate or more.
The loop is updated only on strobes, so an increment of 0 would stop the loop
for good. This can happen at signal onset after a long stretch of noise, when
the AGC gain is far too high and the detector drives both loop terms to their
limits, so that ``u`` exceeds ``inc``. With the bound in place the detector
keeps running and ``u`` returns as soon as the error does. The bound does not
act in lock, because the integrator holds at most ``2^23`` of the increment
and the bound is ``inc / 2`` away from the nominal increment, which is far
beyond any sample clock offset. It only clips transients of the proportional
path, and every clipped sample is counted by ``o_sat_nco``.

Fractional interval
-------------------

A wrap in sample ``n`` places one output sample between ``x(n)`` and ``x(n+1)``.
With the residue ``r = a(n+1)`` (``0 <= r < I(n)``) the output instant is
``n + 1 - r / I(n)``. The unit takes the fraction as a backward distance ``mu``
from the base sample ``b = n + 1``, so the output sample is ``x(b - mu)``.

No divider sits in the sample path. ``mu`` is the residue times the reciprocal
``R`` of the programmed increment:

.. code-block:: text

   inc_c = clamp(inc, 2^26, 2^31)
   R     = floor(2^48 / inc_c)                      23 bits unsigned
   mu    = min(floor(floor(r / 2^10) * R / 2^22), 65535)

``mu`` is unsigned with 16 fractional bits (65536 would be 1.0). The loop
correction is not part of the reciprocal, so ``mu`` is off by the relative
correction, a few parts in 10^4, which the loop absorbs.

Reciprocal
----------

``R`` comes from one sequential restoring divider that produces one quotient bit
per cycle. Because ``inc`` changes only on a commit, the divider is idle nearly
all the time.

A division starts in sample ``m`` when the divider is idle and either ``m`` is
the first sample after reset or ``inc_c(m)`` differs from the divisor of the
last division. It takes ``inc_c(m)`` as its divisor and runs for 23 cycles. Its
quotient replaces ``R`` for every wrap in sample ``m + 23`` and later, and the
divider is idle again from sample ``m + 24``. Until then the previous ``R``
stays in use, so wraps between the commit and sample ``m + 23`` are
interpolated with the reciprocal of the old increment.

After a single commit, ``R`` for a wrap in sample ``n`` is therefore computed
from ``inc(n - 23)``. When ``inc`` changes again while a division runs, the new
value waits until that division ends, and its division starts in the first
idle sample. A value that is replaced before the divider becomes idle is never
divided. After reset the first division starts in sample 0, so ``R`` is valid
from sample 23, before the NCO starts.

Farrow interpolator
-------------------

Each real lane (real and imaginary part of each polarization) runs the same
arithmetic on the four samples around the base:

.. code-block:: text

   vm1 = x(b + 1)   v0 = x(b)   v1 = x(b - 1)   v2 = x(b - 2)

The cubic Lagrange interpolant through these points, evaluated at ``mu``, is
computed with coefficients scaled by 6 and a Horner scheme with two guard bits:

.. code-block:: text

   C1 = -2*vm1 - 3*v0 + 6*v1 - v2
   C2 =  3*vm1 - 6*v0 + 3*v1
   C3 =   -vm1 + 3*v0 - 3*v1 + v2

   t3 = floor(C3 * mu / 2^14)
   h2 = t3 + 4*C2
   t2 = floor(h2 * mu / 2^16)
   h1 = t2 + 4*C1
   t1 = floor(h1 * mu / 2^16)
   q  = t1 * 174763                        174763 = round(2^20 / 6)
   d  = floor((q + 2^21) / 2^22)
   y  = v0 + d

``y`` is saturated to -32768..32767, and ``o_sat_farrow[p]`` is asserted with the
strobe when the real or the imaginary part of polarization ``p`` saturated.
``mu = 0`` gives ``y = v0`` exactly.

.. list-table:: Intermediate widths (signed, large enough that nothing wraps)
   :header-rows: 1

   * - Value
     - Bits
   * - ``C1``, ``C2``, ``C3``
     - 20
   * - ``t3``
     - 22
   * - ``h2``, ``t2``
     - 23
   * - ``h1``, ``t1``
     - 24
   * - ``q``
     - 43
   * - ``d``
     - 21

Output
------

The output sample of a wrap in sample ``n`` appears on ``o_data`` with
``o_strobe`` in cycle ``n + 18``. ``o_last`` alternates from one strobe to the
next. It is 0 on the first strobe after reset (a mid-symbol sample) and 1 on the
second (the on-time sample of the pair).

Timing error detector
---------------------

The detector runs once per pair. Symbol ``k`` has the mid-symbol sample
``z(k - 1/2)`` and the on-time sample ``z(k)``, where ``z`` is the output of
the interpolator. For every pair except the first after reset, which has no
previous on-time sample, the error is

.. code-block:: text

   e = sum over p of  (Re z_p(k-1) - Re z_p(k)) * Re z_p(k-1/2)
                    + (Im z_p(k-1) - Im z_p(k)) * Im z_p(k-1/2)

The large build sums both polarizations, the small build uses polarization H.
``e`` is at most 35 bits signed. A late sampling instant gives ``e < 0``.

Loop filter
-----------

For every error ``e`` the loop performs, with ``kp = (kp_m, kp_s)`` and
``ki = (ki_m, ki_s)``:

.. code-block:: text

   p     = sat32(floor(kp_m * e / 2^kp_s))
   istep = floor(ki_m * e * 2^8 / 2^ki_s)
   integ = sat32(integ + istep)                 loop_en = 1 and freeze = 0
   integ = integ                                loop_en = 1 and freeze = 1
   integ = 0                                    loop_en = 0
   u     = p + floor(integ / 2^8)               loop_en = 1
   u     = 0                                    loop_en = 0

``sat32`` clamps to -2^31..2^31-1. ``integ`` carries 8 fractional bits of the
increment LSB and is read on ``o_integ``. ``u`` and ``integ`` hold their values
between updates, and both are zero after reset.

The update of an on-time strobe in cycle ``c`` runs as follows, where ``integ(m)``
and ``u(m)`` are the register values seen in cycle ``m``:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Action
   * - ``c + 5``
     - ``kp``, ``ki`` and ``freeze`` are read for this update.
   * - ``c + 7``
     - ``integ(c + 8)`` is written from ``integ(c + 7)``, unless ``loop_en`` is 0.
   * - ``c + 8``
     - ``u(c + 9) = p + floor(integ(c + 8) / 2^8)``, unless ``loop_en`` is 0.
       ``o_sat_loop`` is asserted if ``loop_en`` was 1 in cycle ``c + 7`` and
       either ``sat32`` clamped.

``loop_en`` acts in every cycle. When it is 0 in cycle ``m``, ``integ(m + 1)`` and
``u(m + 1)`` are 0 and no update is written in cycle ``m``.

The NCO subtracts ``u`` from ``inc``. A positive ``e`` (early sampling) therefore
slows the NCO down, and in lock ``floor(integ / 2^8)`` settles near
``inc - 2^32 * f_hs_actual / f_sample_actual``. A sample clock that runs 200 ppm
fast gives a positive ``integ`` of about ``256 * 2e-4 * inc``.

Loop bandwidth
~~~~~~~~~~~~~~

The loop is linear near lock. Let ``K_d`` be the detector slope, the mean of ``e`` per symbol of
timing offset, which grows with the signal power and depends on the pulse shape. Per symbol the
proportional path then corrects ``k1 = kp * K_d / inc`` of a timing offset and the integral path
adds ``k2 = ki * K_d / inc``, where ``kp`` and ``ki`` stand for ``mant * 2^-shift``. The loop has
the natural frequency ``omega_n = sqrt(k2)`` in radians per symbol, the damping
``zeta = k1 / (2 * sqrt(k2))`` and the noise bandwidth ``B_L * T = (k1 + k2 / k1) / 4`` in units of
the symbol rate.

Halving ``kp`` halves the bandwidth, and quartering ``ki`` with it keeps the damping. You should
acquire with a wide loop and narrow it after acquisition one such step at a time. A loop narrowed
in a single step keeps the frequency error that the integrator of the wide loop carried, and it
removes that error only at the rate of its own ``ki``. After the last step the loop needs about
``4 / (zeta * omega_n)`` symbols to settle. The accuracy section gives the measured jitter.

Narrowing
~~~~~~~~~

While ``i_track`` is high, the unit narrows the loop in the way described above. Two registers
count the steps taken ``k`` and the on-time strobes ``q`` since the last step. In every cycle ``m``:

.. code-block:: text

   k(m+1), q(m+1) = 0, 0                      i_track(m) = 0
   k(m+1), q(m+1) = k(m) + 1, 0               on-time strobe in m, k(m) < narrow_steps,
                                              q(m) + 1 >= narrow_period
   k(m+1), q(m+1) = k(m), q(m) + 1            on-time strobe in m, k(m) < narrow_steps,
                                              q(m) + 1 < narrow_period
   k(m+1), q(m+1) = k(m), q(m)                otherwise

The loop reads, in cycle ``c + 5`` of the update, the gains

.. code-block:: text

   j  = min(k, narrow_steps)
   kp = (kp_m, min(kp_s + j, 31))
   ki = (ki_m, min(ki_s + 2 * j, 31))

so each step halves ``kp`` and quarters ``ki`` and keeps the damping. When ``i_track`` falls, the
next update takes the acquisition gains again, and the integrator keeps its value, so the loop
keeps the frequency it tracked. Both counters are zero after reset.

The reset values (3 steps, 3,000 symbols apart) are those of the narrowing measured in the accuracy
section. They reach an eighth of the acquisition bandwidth 9,000 symbols after lock.

Fixed delays
------------

Together with the configuration reads under `Loop filter`_, the delays below are
the complete timing model.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - Path
     - Delay
   * - Reset to first NCO update
     - sample 32
   * - ``inc`` to the reciprocal ``R`` used by a wrap
     - 23 samples from the start of its division (see `Reciprocal`_)
   * - ``inc`` and ``u`` to the increment ``I``
     - 1 sample
   * - Wrap in sample ``n`` to ``o_strobe``
     - cycle ``n + 18``
   * - On-time strobe in cycle ``c`` to the new ``o_integ``
     - cycle ``c + 8``
   * - On-time strobe in cycle ``c`` to the new ``u``
     - cycle ``c + 9``
   * - On-time wrap in sample ``n`` to the first ``I`` that uses its error
     - sample ``n + 28``

In other words, ``u(m)`` for ``I(m + 1)`` includes the errors of all on-time
strobes in cycles ``c <= m - 9``, and ``o_integ`` in cycle ``m`` includes those
in cycles ``c <= m - 8``.

Reset state
-----------

.. list-table::
   :header-rows: 1

   * - State
     - After reset
   * - Accumulator ``a``, increment ``I``
     - 0
   * - ``u``, ``integ``
     - 0
   * - Narrowing step ``k`` and strobe count ``q``
     - 0
   * - Pair phase
     - next strobe is mid-symbol (``o_last = 0``)
   * - Detector
     - no previous on-time sample
   * - Divider
     - idle, a division starts in sample 0
   * - Delay line, Farrow pipeline, ``o_data``, ``R``
     - not reset

Power
-----

The whole unit runs on a clock gated by ``i_en | ~i_rst_n``. The Farrow
pipeline runs only on strobes, and each of its stages sits behind a second clock
gate enabled by ``(i_en & stage valid) | ~i_rst_n``. The NCO, the divider, the
loop and the input delay line are clocked in every cycle with ``i_en`` high.

With ``i_en`` low every register holds, so the unit stops as a whole and
continues from the same state. An input sample presented in a cycle with
``i_en`` low is not taken, and the sample index of `Sample index and start`_
counts only the cycles with ``i_en`` high. ``o_strobe``, ``o_last``,
``o_sat_nco``, ``o_sat_loop`` and ``o_sat_farrow`` are ANDed with ``i_en``, so
a strobe held by a stop is seen once, in the first cycle with ``i_en`` high.
``o_integ`` holds its value. The assertion on ``i_valid`` applies only in cycles
with ``i_en`` high. ``hd_pwr`` lowers ``i_en`` in idle mode, in the same cycles
as the front end enable.
