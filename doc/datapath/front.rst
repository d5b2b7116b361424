Front end
=========

The front end (``hd_front``) conditions the received samples of one polarization before timing
recovery. One instance is placed per polarization. It runs on every clock cycle with its enable high,
so sample *n* is the input of the *n*-th such cycle after the datapath reset is released (the first
cycle is 0), whether or not the input stream carried data in that cycle. Three stages are placed in series:

1. DC removal on I and Q.
2. IQ gain and phase imbalance correction with a blind estimator.
3. Digital AGC with a power detector at its output.

Every estimator runs in a closed loop with a fixed delay in samples, given below. All arithmetic is
integer two's complement. In this section ``a >> k`` is an arithmetic shift right (floor division by
``2^k``), ``a << k`` is a multiplication by ``2^k``, and ``clamp(a, lo, hi)`` limits ``a`` to the
closed range. No intermediate value wraps for any input, including -8192 on both axes.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Width
     - Meaning
   * - ``i_en``
     - 1
     - Unit enable from ``hd_pwr``. Low stops every register, and the input of that cycle is lost.
   * - ``i_valid``
     - 1
     - Input TVALID. A cycle with ``i_valid`` low is processed as a zero sample on both axes.
   * - ``i_re``, ``i_im``
     - 14
     - Input I and Q, two's complement.
   * - ``i_track``
     - 1
     - Tracking flag of the sequencer (``o_track`` of ``hd_acq``), high while the sequencer is in
       LOCKED. It follows the sequencer state, not the lock flags ``STATUS.LOCK_H`` and
       ``STATUS.LOCK_V``. It selects the tracking settings and gates the hold of
       ``agc_freeze_locked``.
   * - ``o_valid``
     - 1
     - Low during reset and the pipeline fill, then high in every cycle with ``i_en`` high.
   * - ``o_data``
     - 2 x 16
     - Output sample ``y`` (``re`` = I, ``im`` = Q), two's complement.
   * - ``o_agc_gain``
     - 16
     - AGC gain code ``gq``, log2 of the gain, signed with 11 fractional bits.
   * - ``o_iq_gain``, ``o_iq_phase``
     - 16
     - IQ estimates ``eg``, ``ep``, signed with 15 fractional bits.
   * - ``o_power``
     - 26
     - Mean power at the AGC output, unsigned, saturated at 2^26 - 1.
   * - ``o_sat_dc``, ``o_sat_iq``, ``o_sat_agc``
     - 1
     - Saturation flags of the three stages, one per output sample.
   * - ``o_in_gap``
     - 1
     - The output sample came from an input cycle with ``i_valid`` low.

Configuration
-------------

The front end registers the committed configuration ``cfg.front`` once before use.

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - Field
     - Width
     - Meaning
   * - ``dc_en``
     - 1
     - Enables DC removal. While low the DC estimate is held at zero.
   * - ``dc_shift``
     - 4
     - DC time constant, ``2^(dc_shift + 6)`` samples.
   * - ``iq_en``
     - 1
     - Enables IQ correction. While low the estimates are held at zero and the stage passes
       the sample unchanged.
   * - ``iq_ovr``
     - 1
     - Freezes the estimates and applies ``iq_gain_ovr`` and ``iq_phase_ovr`` instead.
   * - ``iq_step``
     - 4
     - IQ estimator step, ``2^-iq_step``.
   * - ``iq_gain_ovr``, ``iq_phase_ovr``
     - 16
     - Override coefficients, same format as ``o_iq_gain`` and ``o_iq_phase``.
   * - ``agc_en``
     - 1
     - Enables the AGC. While low the gain code is held at zero (gain 1.0).
   * - ``agc_freeze``
     - 1
     - Holds the gain code. The power detector keeps running.
   * - ``agc_freeze_locked``
     - 1
     - Holds the gain code while ``i_track`` is high, in the same way as ``agc_freeze``. It is
       driven by ``PWR_CTRL.AGC_FREEZE_LOCKED``.
   * - ``agc_win``
     - 4
     - Power detector window, ``2^agc_win`` samples.
   * - ``agc_step``
     - 4
     - AGC loop step, ``2^-(agc_step + 4)``.
   * - ``agc_target``
     - 26
     - Target mean power of the output, ``|y|^2`` in output LSB squared (2^22 gives an RMS of
       2048 LSB for the complex sample).
   * - ``agc_step_track``, ``agc_win_track``, ``iq_step_track``, ``dc_shift_track``
     - 4
     - Tracking settings (register ``FRONT_TRACK``), used in place of ``agc_step``, ``agc_win``,
       ``iq_step`` and ``dc_shift`` while ``i_track`` is high.

A change of the configuration takes effect in mid-stream without a pause, and the estimators keep
their state across it. Each step reads the registered copy at its own pipeline position, so a new
set reaches the steps at different samples. Count only cycles with ``i_en`` high, let sample *n* be
the one presented in cycle *n*, and let *c* be the first such cycle in which ``i_cfg`` carries the new
set. In the block this is the cycle after the slot start that applies the commit, as the commit
rules of the host interface give. The set is then used from the sample given below.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Step
     - Fields
     - First sample with the new set
   * - DC input term ``(x << 22) >> s``
     - ``dc_shift``
     - *c* + 1
   * - DC estimate update
     - ``dc_en``, ``dc_shift`` (decay term)
     - *c*
   * - IQ coefficient choice
     - ``iq_en``, ``iq_ovr``, ``iq_gain_ovr``, ``iq_phase_ovr``
     - *c* - 1
   * - IQ error scaling ``e >> k``
     - ``iq_step``
     - *c* - 8
   * - IQ accumulator update
     - ``iq_en``, ``iq_ovr``
     - *c* - 9
   * - Power input term ``(pw << 8) >> w``
     - ``agc_win``
     - *c* - 12
   * - Power mean update
     - ``agc_win`` (decay term)
     - *c* - 13
   * - AGC loop error
     - ``agc_target``
     - *c* - 15
   * - AGC step ``err << (15 - k)``
     - ``agc_step``
     - *c* - 16
   * - Log gain update
     - ``agc_en``, ``agc_freeze``, ``agc_freeze_locked``
     - *c* - 17

``i_track`` is registered together with the configuration. A change of ``i_track`` first seen in
cycle *c* therefore acts like a commit of ``agc_step``, ``agc_win``, ``iq_step`` and ``dc_shift`` in
that cycle, with the tracking or the normal values, and each step takes the new value from the sample
in the table above. The AGC step switches from sample *c* - 16, the IQ error scaling from *c* - 8, the
power input term from *c* - 12 and its decay term from *c* - 13, and the DC input term from *c* + 1
and its decay term from *c*. With tracking values equal to the normal ones the output does not change.
With ``agc_freeze_locked`` set, the same change also starts or ends the hold of the gain, like a
commit of ``agc_freeze`` in cycle *c*.

Note that the DC update of sample *c* combines the old ``dc_shift`` in its input term with the new
one in its decay term, and that the power mean update of sample *c* - 13 does the same with
``agc_win``. The output is bit-exact through a change under these rules, including changes that
follow each other by fewer cycles than the pipeline is deep.

Number formats
--------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 58

   * - Signal
     - Width
     - Fraction bits
     - Range
   * - ``x`` (input)
     - 14 signed
     - 0
     - -8192 .. 8191
   * - ``dc`` (DC estimate)
     - 36 signed
     - 22
     - stays within the input range, never clamped
   * - ``d`` (after DC removal)
     - 16 signed
     - 2
     - clamped to -32768 .. 32767
   * - ``u`` (after IQ correction)
     - 16 signed
     - 2
     - clamped to -32768 .. 32767
   * - ``acc_g``, ``acc_p`` (IQ accumulators)
     - 31 signed
     - 30
     - clamped to -2^30 .. 2^30 - 1
   * - ``y`` (output)
     - 16 signed
     - 0
     - clamped to -32768 .. 32767
   * - ``pacc`` (power accumulator)
     - 40 unsigned
     - 8
     - never exceeds 2^39
   * - ``err`` (AGC loop error)
     - 14 signed
     - 12
     - limited below at -8192
   * - ``lg`` (AGC log gain)
     - 35 signed
     - 31
     - clamped to -4 * 2^31 .. 8 * 2^31 - 1

With every stage disabled the output equals the input, sign-extended to 16 bits.

DC removal
----------

The DC estimate of each axis is a first-order low-pass filter of the input. Sample *n* is corrected
with the estimate ``dc[n]``, which contains the samples 0 to *n* - 1, so the DC loop has no extra
delay. With ``s = dc_shift + 6``::

   dc[0]   = 0
   dc[n+1] = dc[n] - (dc[n] >> s) + ((x[n] << 22) >> s)      if dc_en, else 0
   r[n]    = (dc[n] + 2^19) >> 20
   d[n]    = clamp(4 * x[n] - r[n], -32768, 32767)

The shifts floor both terms separately, which keeps ``dc`` inside the input range without a clamp.
``r`` is the estimate rounded half up to 2 fractional bits. ``o_sat_dc`` is set when ``d`` of either
axis was clamped. With ``dc_en`` low, ``d[n] = 4 * x[n]``.

IQ imbalance correction
-----------------------

The I axis passes unchanged. The Q axis receives a gain correction and a share of I that cancels the
phase error::

   u_i[n] = d_i[n]
   t[n]   = cg[n] * d_q[n] + cp[n] * d_i[n] + 2^14
   u_q[n] = clamp(d_q[n] + (t[n] >> 15), -32768, 32767)

The coefficients ``cg`` and ``cp`` (signed, 15 fractional bits) are chosen per sample:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Mode
     - ``cg[n]``, ``cp[n]``
   * - ``iq_en`` = 0
     - 0, 0 (so ``u = d``)
   * - ``iq_en`` = 1, ``iq_ovr`` = 1
     - ``iq_gain_ovr``, ``iq_phase_ovr``
   * - ``iq_en`` = 1, ``iq_ovr`` = 0
     - ``acc_g[n-8] >> 15``, ``acc_p[n-8] >> 15``

The estimator drives the output to equal power on both axes and to zero correlation. With
``k = iq_step``::

   acc_g[0] = acc_p[0] = 0
   e_g[n] = u_i[n]^2 - u_q[n]^2
   e_p[n] = u_i[n] * u_q[n]
   acc_g[n+1] = clamp(acc_g[n] + (e_g[n] >> k), -2^30, 2^30 - 1)
   acc_p[n+1] = clamp(acc_p[n] - (e_p[n] >> k), -2^30, 2^30 - 1)

The subtraction in ``acc_p`` is applied after the shift. While ``iq_en`` is low both accumulators are
set to zero (``acc[n+1] = 0``), and while ``iq_ovr`` is high they hold (``acc[n+1] = acc[n]``).
Any index below 0 reads the reset value 0. ``o_sat_iq`` is set when ``u_q`` was clamped or when either
accumulator was clamped in its update by the same sample.

The correction of sample *n* uses the accumulators that contain the updates of samples 0 to *n* - 9,
so the IQ loop delay is 8 samples beyond the immediate update. The loop gain scales with the input
power. For a per-axis input RMS of 1448 LSB (complex RMS 2048) the gain estimate settles with a time
constant of about ``2^(iq_step + 4)`` samples and the phase estimate with ``2^(iq_step + 5)``. On a
noise-like signal at that level the gain estimate fluctuates by about ``2^-((iq_step + 5) / 2)`` RMS,
so a slower step gives a cleaner correction. You should keep ``iq_step`` at 4 or above at this level,
and raise it by one for every 6 dB of extra input power.

AGC
---

Gain application
~~~~~~~~~~~~~~~~

The gain code ``gq = lg >> 20`` is a log2 gain with 11 fractional bits. It is split into an integer
part ``gi = gq >> 11`` (-4 .. 7) and a fraction ``f = gq & 2047``, and the applied linear gain is
``(2048 + f) / 2048 * 2^gi``. For each axis::

   g[n]   = lg[n-12] >> 20
   m      = 2048 + (g[n] & 2047)
   s      = 13 - (g[n] >> 11)                  (6 .. 17)
   q      = u[n] * m
   y[n]   = clamp(((q >> (s - 1)) + 1) >> 1, -32768, 32767)

The result equals ``round(u * m / 2^s)`` with ties rounded up. ``o_sat_agc`` is set when ``y`` of
either axis was clamped, and also in the two cases given under Saturation flags. With the AGC
disabled, ``y = (u + 2) >> 2``.

Power detector
~~~~~~~~~~~~~~

The detector measures the output sample. With ``w = agc_win``::

   pw[n]     = y_i[n]^2 + y_q[n]^2
   pacc[0]   = 0
   pacc[n+1] = pacc[n] - (pacc[n] >> w) + ((pw[n] << 8) >> w)
   pm[n]     = min(pacc[n] >> 8, 2^26 - 1)

``pm`` is the reported mean power. The detector runs whether the AGC is enabled, frozen or disabled.

Loop error
~~~~~~~~~~

The loop error is the power deficit ``agc_target - pm`` scaled to the octave of the target, so one
octave of the target is worth 4096, as a log2 error with 12 fractional bits would be. With ``k`` the
position of the highest set bit of ``agc_target`` (0 for a target of 0)::

   err[n] = max(((agc_target - pm[n+1]) << 12) >> k, -8192)       (14 bits signed)

The error is linear in the measured power, so the loop settles where the mean of ``pm`` equals the
target, whatever the spread of ``pm`` around its mean. Near the target it has the slope of a log2
error. When the power is far above the target the error is limited at -8192 (two octaves), and the
largest positive error is 8191, reached without input.

Note that a log2 error must not be used here. The detector output of a QAM signal spreads around
its mean, and a piecewise-linear log2 has a kink at every power of two, so with the target at
2^22 the loop settles where the output power is too high by about 0.4 times the relative spread of
``pm``. On a noise-free 4096-QAM signal at 110 Mbaud this bias was measured as +1.2 % in power with
``agc_win`` 8 and ``agc_step`` 10, and as +3.2 % with both at 6.

Gain update
~~~~~~~~~~~

With ``k = agc_step``::

   lg[0]    = 0
   lg[n+1]  = clamp(lg[n] + (err[n] << (15 - k)), -4 * 2^31, 8 * 2^31 - 1)

While ``agc_en`` is low ``lg[n+1] = 0``. While ``agc_freeze`` is high, or
``PWR_CTRL.AGC_FREEZE_LOCKED`` is 1 and the tracking flag ``i_track`` is high (and ``agc_en`` high),
``lg[n+1] = lg[n]``. When a change of ``i_track`` is first seen in cycle *c*, the update of sample
*c* - 17 is the first to follow it, the same sample as for a commit of ``agc_freeze``.

Note that ``err[n]`` uses ``pm[n+1]``, the mean that already contains sample *n*. Sample *n* is
scaled with ``lg[n-12]``, which contains the updates of samples 0 to *n* - 13, so the AGC loop delay
is 12 samples beyond the immediate update.

Near the target the log gain moves by ``err * 2^-(agc_step + 16)`` (in log2 units) per sample, and
the output power twice as fast, so the loop time constant is about ``2^(agc_step + 3)`` samples.
To keep the loop stable you should set ``agc_step`` to at least ``agc_win - 1`` and at least 2.

Loop settings
~~~~~~~~~~~~~

Both the DC loop and the AGC also respond to the signal itself. The DC loop removes the
low-frequency content of the data, and the AGC follows the power of the last few symbols. Each adds
an error of roughly ``(480 MHz / symbol rate) * 2^-(time constant bits + 1)`` of the signal power, so
you should scale ``dc_shift`` and ``agc_step`` with the number of samples per symbol.

Once the sequencer tracks, the signal power no longer changes quickly, and slower loops add less
of this error. You should set the tracking settings of ``FRONT_TRACK`` a few steps above the ones of
``FRONT_CTRL``. Their reset values lie two to four steps above those of ``FRONT_CTRL``.

The gain noise of the AGC depends on its step, not on its window, as long as the window is shorter
than the loop time constant. At 110 Mbaud with 4096-QAM the output gain wanders by about 0.5 %
with ``agc_step`` 10, which limits the MER to about 45 dB. The IQ estimator behaves in the same
way, and with ``iq_step`` 10 its image was measured between -37 and -49 dB over blocks of 1,000
symbols. For 4096-QAM you should use ``agc_step`` and ``iq_step`` of 13 or more in tracking.

A slow loop must still settle within the run. The AGC starts at a gain of 1.0 and needs about five
time constants to remove a level error, and the detector fill at start-up adds roughly
``2^(agc_win - agc_step - 4)`` in log2 units to the gain, which the loop also removes at its own
rate. You should either acquire with a small ``agc_step`` and commit a larger one, or allow
``5 * 2^(agc_step + 3)`` samples before the accuracy is taken.

Timing
------

Loop delays
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Loop
     - Sample *n* is processed with
     - Which contains the samples
   * - DC
     - ``dc[n]``
     - 0 .. *n* - 1
   * - IQ
     - ``acc_g[n-8]``, ``acc_p[n-8]``
     - 0 .. *n* - 9
   * - AGC
     - ``lg[n-12]``
     - 0 .. *n* - 13

Latency and reset
~~~~~~~~~~~~~~~~~

Sample *n* presented at the input in cycle *c* appears on ``o_data`` in cycle *c* + 11, where only
cycles with ``i_en`` high are counted. After the reset is released, ``o_valid`` goes high in the 12th
such cycle (with sample 0) and stays high while ``i_en`` is high. The
estimators ``dc``, ``acc_g``, ``acc_p``, ``pacc`` and ``lg`` are reset to zero. Pipeline data is not
reset, and every flag is low while ``o_valid`` is low.

Status outputs
~~~~~~~~~~~~~~

In the cycle that ``o_data`` carries sample *n*, the status outputs show:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Value
   * - ``o_in_gap``
     - ``i_valid`` was low for sample *n*
   * - ``o_iq_gain``
     - ``acc_g[n+1] >> 15``
   * - ``o_iq_phase``
     - ``acc_p[n+1] >> 15``
   * - ``o_agc_gain``
     - ``lg[n-7] >> 20``
   * - ``o_power``
     - ``pm[n-4]``

Indices below 0 read the reset value 0.

Saturation flags
~~~~~~~~~~~~~~~~

Each flag is high for an output sample in which one or more of its events occurred.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Flag
     - Events for output sample *n*
   * - ``o_sat_dc``
     - ``d_i[n]`` or ``d_q[n]`` clamped
   * - ``o_sat_iq``
     - ``u_q[n]`` clamped, or ``acc_g[n+1]`` or ``acc_p[n+1]`` clamped
   * - ``o_sat_agc``
     - ``y_i[n]`` or ``y_q[n]`` clamped, ``lg[n-7]`` clamped or its error ``err[n-8]`` limited, or
       ``pm[n-4]`` limited at 2^26 - 1

An accumulator counts as clamped only when its update computed a value outside the range. With the
AGC disabled or its gain held (by ``agc_freeze``, or by ``agc_freeze_locked`` while ``i_track`` is
high), the log gain neither clamps nor flags a limited loop error. With the IQ estimator disabled or
overridden, its accumulators do not clamp.
A long run of ``o_sat_agc`` with the gain code at -8192 or 16383 means that the input is outside the
AGC range. Because the limit of the loop error is also flagged, ``o_sat_agc`` is high while an AGC
that is still acquiring sees more than two to three times the target power.

Clock enable
------------

Every register of the unit, the multipliers included, runs on a clock gated by
``i_en | ~i_rst_n`` (the AGC, ``hd_front_agc``, has a gate of its own with the same enable), so a
reset reaches every register even with ``i_en`` low. With ``i_en``
low the unit holds its whole state and the input sample of that cycle is not registered. After the
enable returns, the unit continues as if the samples of the stopped cycles had never arrived.
``hd_pwr`` lowers ``i_en`` only in idle mode.

``o_valid`` and the four flags are ANDed with ``i_en``, so an output sample held by a stop is
counted once, in the first cycle with ``i_en`` high. The status outputs (``o_agc_gain``,
``o_iq_gain``, ``o_iq_phase``, ``o_power``) hold their values while the unit is stopped.
