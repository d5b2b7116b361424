Accuracy
========

The accuracy of the chain is given as the modulation error ratio (MER) at the rotator output,
measured against the slicer decisions over the second half of a run, after the loops have settled.
Every figure compares the bit-true chain with the floating-point chain on the same input samples
and the same symbols, so the difference between the two is the implementation loss of the fixed-point
arithmetic. The floating-point chain has the same loops, delays and table-free arithmetic as the
bit-true one, without rounding, saturation or table quantization.

The block has no decimation filter, so its input must be band-limited by the down-converter. The
test stimulus limits its noise to 1.5 times the symbol rate at every rate. Without that limit the
resampler folds the noise of the whole 480 MHz band into the half-symbol rate, which costs about
3.4 dB at 110 Mbaud.

Error budget
------------

``make accuracy`` runs the cases below through both chains and prints this table. The stage columns
give the error power of each bit-true stage against the floating-point stage, relative to the
signal power, for polarization H over the second half of the run. The timing jitter is the standard
deviation of the on-time strobe instants around a fitted line, in symbols, and the phase jitter the
standard deviation of the carrier phase around a fitted line. The output power is the mean power of
the bit-true front-end output against ``agc_target``. The phase offset is the angle of the rotator
output against the transmitted symbols, modulo 90 degrees, so it shows a carrier loop that settled
away from the true lock. The stimulus is shaped QAM with a roll-off of 0.2, a carrier offset of
2 kHz and band-limited noise.

.. list-table::
   :header-rows: 1

   * - Case
     - Front end
     - Farrow
     - Filter
     - Rotator
     - Timing jitter
     - Phase jitter
     - Output power
     - Phase offset
     - MER bit-true
     - MER floating point
   * - QPSK, 110 Mbaud, 25 dB
     - -72.1 dB
     - -65.0 dB
     - -66.0 dB
     - -63.3 dB
     - 0.52 %
     - 10.3 mrad
     - -0.004 dB
     - +0.3 mrad
     - 23.39 dB
     - 23.42 dB
   * - QPSK, 28 Mbaud, 25 dB
     - -72.2 dB
     - -70.4 dB
     - -70.4 dB
     - -64.6 dB
     - 0.36 %
     - 7.9 mrad
     - -0.011 dB
     - -0.3 mrad
     - 24.93 dB
     - 24.92 dB
   * - QPSK, 6 Mbaud, 25 dB
     - -72.1 dB
     - -70.4 dB
     - -70.3 dB
     - -64.6 dB
     - 0.30 %
     - 8.6 mrad
     - +0.006 dB
     - 0.0 mrad
     - 25.08 dB
     - 25.08 dB
   * - QPSK, 110 Mbaud, 25 dB, small build
     - -72.1 dB
     - -65.0 dB
     - -66.0 dB
     - -62.9 dB
     - 0.52 %
     - 10.2 mrad
     - -0.004 dB
     - +0.2 mrad
     - 23.41 dB
     - 23.44 dB
   * - 4096-QAM, 110 Mbaud, 42 dB
     - -72.0 dB
     - -70.2 dB
     - -70.1 dB
     - -35.6 dB
     - 0.39 %
     - 23.4 mrad
     - -0.138 dB
     - -1.7 mrad
     - 37.05 dB
     - 37.16 dB
   * - 1024-QAM, 110 Mbaud, 36 dB, small build
     - -72.4 dB
     - -69.9 dB
     - -70.0 dB
     - -63.4 dB
     - 0.42 %
     - 3.1 mrad
     - +0.001 dB
     - -0.1 mrad
     - 33.89 dB
     - 33.90 dB

The small build at 1024-QAM runs with the 4096-QAM case's front-end settings and ``agc_target`` at
the mean energy of 1024-QAM (4,149,288). No MER target is set for that order, so the row is given
for reference.

The fixed-point stages add less than -62 dB of error wherever the loops of the two chains follow
the same trajectory. At 4096-QAM the two carrier loops drift apart, which the rotator column shows,
while the MER of the two chains stays within 0.2 dB. In that case the AGC has not finished
acquiring from the input level of 1500 LSB in the second half of the run, and its output is still
0.14 dB below the target, which alone limits the MER to about 36 dB at 4096-QAM.

Loss budget
-----------

At 42 dB Es/N0 the noise alone limits 4096-QAM to about 42 dB, so the 39 dB target leaves about
3 dB for everything else. The loss budget shows where that margin goes. It starts from an ideal
floating-point receiver on the stimulus of the 4096-QAM case and adds one impairment per row,
keeping those above it. ``make accuracy`` prints it after the error budget, and
``scripts/accuracy.py --ladder`` prints it alone. Every MER is taken for polarization H over the
second half of the 12,000 symbols.

The ideal receiver has a fixed front-end gain that puts the filter output on the slicer grid, no
DC notch and no IQ correction, an open timing loop at the best strobe phase, the matched-filter
taps before rounding, and the carrier phase of a line fitted to the transmitted symbols. The
strobe phase is searched for on the MER against the transmitted symbols (0.5125 symbols after the
NCO start for seed 3), because the MER of 4096-QAM drops by about 4 dB for an offset of 1 % of a
symbol. The rows then add, in order:

.. list-table::
   :header-rows: 1

   * - Row
     - Impairment added
   * - Taps at 18 bits
     - Matched-filter taps rounded to Q2.15
   * - Data at 16 bits
     - Front-end, Farrow and filter outputs rounded and clamped to 16 bits
   * - Sine table and rotator
     - Fitted phase taken at 24 bits through the 17-bit sine table, rotator output rounded
   * - Carrier loop
     - DD loop with the case gains instead of the fitted phase
   * - Detector rounding
     - DD detector output rounded as in the RTL
   * - DC notch, IQ correction, AGC loop
     - The front-end loops of the case, one at a time
   * - Timing loop
     - Timing loop closed from the NCO start
   * - DD-LMS adaptation
     - DD-LMS with ``step_dd`` 2^-18 from the same taps, as the MER difference of the
       floating-point chain with and without it

The first pair of columns uses the settings of the 4096-QAM case of the error budget
(``agc_target`` 2^22, ``agc_win`` 8, ``agc_step`` 10, ``iq_step`` 10, ``dc_shift`` 12). The
second pair was measured with the same rows and an earlier tracking schedule: ``agc_target`` at the
order's energy, ``agc_win`` 6 and ``agc_step`` 6 at the start, ``agc_win`` 8 and ``agc_step`` 9 from
symbol 1,000, and ``agc_win`` 10, ``agc_step`` 12, ``iq_step`` 14, ``dc_shift`` 15 and
``dd_weight`` 0 from symbol 3,000. Its DD-LMS row was not measured.

.. list-table::
   :header-rows: 1

   * - Receiver
     - MER, case settings
     - Cost
     - MER, tracking schedule
     - Cost
   * - Ideal receiver
     - 40.86 dB
     - +0.00 dB
     - 40.86 dB
     - +0.00 dB
   * - Taps at 18 bits
     - 40.86 dB
     - +0.00 dB
     - 40.86 dB
     - +0.00 dB
   * - Data at 16 bits
     - 40.86 dB
     - +0.00 dB
     - 40.86 dB
     - +0.00 dB
   * - Sine table and rotator
     - 40.84 dB
     - +0.02 dB
     - 40.84 dB
     - +0.02 dB
   * - Carrier loop
     - 40.76 dB
     - +0.08 dB
     - 40.76 dB
     - +0.08 dB
   * - Detector rounding
     - 40.76 dB
     - +0.00 dB
     - 40.76 dB
     - +0.00 dB
   * - DC notch
     - 40.70 dB
     - +0.06 dB
     - 40.75 dB
     - +0.01 dB
   * - IQ correction
     - 40.03 dB
     - +0.67 dB
     - 38.62 dB
     - +2.13 dB
   * - AGC loop
     - 37.64 dB
     - +2.39 dB
     - 39.32 dB
     - -0.70 dB
   * - Timing loop
     - 36.01 dB
     - +1.63 dB
     - 38.32 dB
     - +1.00 dB
   * - DD-LMS adaptation
     - 34.69 dB
     - +1.32 dB
     - not measured
     - --

The ideal receiver stays 1.1 dB below the noise limit because of the stimulus and the resampler.
The transmit pulse is truncated to 8 symbols on either side, which leaves -48.7 dB of intersymbol
interference after the matched filter, and the cubic Farrow interpolator adds about -52 dB at
110 Mbaud. The fixed-point arithmetic together costs 0.02 dB, and the carrier loop at the case gains
costs less than 0.1 dB.

With the case settings the AGC loop costs most. Its target of 2^22 is 1 % above the mean energy of
4096-QAM (4,152,330), and at ``agc_step`` 10 it settles too slowly from the input level. In blocks of
1,000 symbols the gain of the rotator output against the transmitted symbols was 1.013 to 1.025 for
seed 4, which alone limits the MER to 32 to 38 dB. The outer points are then decided on their
neighbours and pull the DD detector, whose phase moved by about 20 mrad from block to block. The IQ
correction at ``iq_step`` 10 costs 0.7 dB and the timing loop 1.6 dB.

With the earlier schedule the three front-end loops together cost 1.4 dB instead of 3.1 dB. In that column the AGC loop wins back 0.7 dB of the 2.1 dB lost in the IQ row,
so the IQ row also carries a gain error that the fixed gain of the rows above it does not follow.
This was not examined further. The timing loop, closed from the NCO start, then costs most
(1.0 dB), and DD-LMS at ``step_dd`` 2^-18 cost 1.3 dB with the case settings.

Tracking schedule
-----------------

The DD detector is weighted for pull-in and raw for tracking, and the front-end loops of a dense
order must be slow and aimed at the energy of the order. The sequencer's tracking schedule is to set
these values. Until it does, the tests set them in one place (``ACQUIRE_4096`` and
``TRACKING_SCHEDULE`` of the top-level accuracy tests):

.. list-table::
   :header-rows: 1

   * - Symbol
     - Settings
   * - 0
     - ``agc_target`` at the mean energy of the order (4,152,330 for 4096-QAM), ``agc_win`` 8,
       ``agc_step`` 8, ``iq_step`` 13, ``dc_shift`` 15, ``dd_weight`` 1
   * - 3,000
     - ``dd_weight`` 0

The timing and carrier gains keep the values of the case, and the front-end settings are not
changed during the run. A commit of any front-end field in mid-stream is bit-exact between the RTL
and the model, as ``test_front_top.py`` checks for the DC, IQ and AGC fields, so a schedule can also
slow the front-end loops after acquisition. The loss budget was measured with an earlier schedule
that acquired with ``agc_win`` 6 and ``agc_step`` 6 and moved to ``agc_step`` 9 at symbol 1,000 and
to ``agc_win`` 10, ``agc_step`` 12, ``iq_step`` 14 and ``dc_shift`` 15 at symbol 3,000.

The timing loop should be narrowed after acquisition as well, in steps, as the next section shows.

The top-level test ``test_top.py::test_4096_accuracy`` runs the schedule above on the 4096-QAM case
(12,000 symbols, fixed matched-filter taps). Its beats are bit-exact with the model (24,026 beats),
but the target is not met:

.. list-table::
   :header-rows: 1

   * - Settings
     - MER bit-true, H and V
     - MER floating point, H and V
   * - Case settings of the error budget
     - 33.38 dB, 36.97 dB
     - 35.40 dB, 34.60 dB
   * - Schedule above
     - 37.17 dB, 35.48 dB
     - 36.56 dB, 36.20 dB

With the stimulus of the loss budget, the floating-point chain reached 38.4 and 38.8 dB (seeds 3
and 4) with the earlier schedule that slows the AGC in mid-stream, and 36.6 dB for both seeds with
the fixed front end of the schedule above. A schedule that slows the AGC in mid-stream would
therefore gain about 2 dB, but none has been run on the RTL yet.

The block now applies both changes by itself while the sequencer is in LOCKED. The front end takes
the AGC step of ``AGC_TRACK`` (reset 12), and the timing loop is narrowed in ``TIM_NARROW_STEPS``
steps (reset 3) of ``TIM_NARROW_PERIOD`` symbols (reset 3,000), as the front end and timing
sections describe. ``scripts/accuracy.py --tracking`` runs the bit-true chain on the 4096-QAM case
with the schedule above for 24,000 symbols and raises the tracking flag at symbol 3,000, as a lock
would, with every other register at its reset value. The MER is taken over the second half, and both
polarizations carry the same waveform:

.. list-table::
   :header-rows: 1

   * - Run
     - MER, seed 3
     - MER, seed 4
   * - Tracking flag low
     - 36.06 dB
     - 35.58 dB
   * - Tracking flag high
     - 40.12 dB
     - 39.64 dB
   * - Tracking AGC step only (no narrowing)
     - 39.05 dB
     - 38.73 dB
   * - Narrowing only (AGC step 8 kept)
     - 36.89 dB
     - 35.59 dB

The slower AGC gives most of the gain, and the narrowing adds about 1 dB once the AGC is slow. The
sequencer does not yet lock at 4096-QAM, so in the block these values reach 4096-QAM only after a
bring-up at a lower order. ``test_top.py::test_4096_accuracy`` runs with the sequencer off and does
not use them.

The same values hold lock through order switches. A host that acquires at QPSK commits the order,
its lock thresholds, ``agc_target`` at the order's mean energy and ``agc_step`` 12, ``iq_step`` 14
and ``dc_shift`` 15 at one symbol (see the bring-up section of the host interface). In the tests of
that procedure the monitor measured 38.3 and 39.8 dB at 4096-QAM (38.3 and 39.6 dB in the round
trip) and 38.2 and 39.7 dB at 1024-QAM, both at 42 dB Es/N0 with the sequencer's DD-LMS tracking and
the timing loop narrowed in LOCKED. Before the narrowing the same tests gave 38.3 and 39.4 dB at
4096-QAM and 37.7 and 38.4 dB at 1024-QAM. The host commits ``agc_step`` 12 in this procedure, the
same step as the reset value of ``AGC_TRACK``, so only the narrowing is new in these runs.

Timing loop bandwidth
---------------------

A narrower timing loop lowers the timing jitter, but only once it has settled, and it settles from
the state that the wide acquisition loop leaves in its integrator. ``make accuracy`` prints the
floating-point MER of the 4096-QAM case against the noise bandwidth of the timing section
(``scripts/accuracy.py --bandwidth`` prints it alone). The run has 36,000 symbols of the loss-budget
stimulus (seed 3), the front-end gain fixed at the value that puts the filter output on the grid, no
DC notch or IQ correction, the matched-filter taps and the carrier phase fitted to the transmitted
symbols, so the timing loop is the only loop. It acquires with the case gains (``kp`` 1, ``ki``
2^-10) and is narrowed by halving ``kp`` and quartering ``ki`` per step, which keeps the damping at
1.3. The steps are taken either one at a time at symbols 3,000, 6,000, 9,000 and 12,000, or all at
once at symbol 3,000. The jitter is the standard deviation of the on-time strobe instants around a
fitted line, in symbols, and both figures are taken over the second half. The detector slope was
1.30 x 10^7 per symbol.

.. list-table::
   :header-rows: 1

   * - ``kp``
     - ``ki``
     - Noise bandwidth
     - Jitter, in steps
     - MER, in steps
     - Jitter, at once
     - MER, at once
   * - 1
     - 2^-10
     - 1.9 x 10^-3
     - 0.415 %
     - 39.10 dB
     - 0.415 %
     - 39.10 dB
   * - 1/2
     - 2^-12
     - 9.5 x 10^-4
     - 0.250 %
     - 40.09 dB
     - 0.250 %
     - 40.09 dB
   * - 1/4
     - 2^-14
     - 4.7 x 10^-4
     - 0.163 %
     - 40.46 dB
     - 0.164 %
     - 40.45 dB
   * - 1/8
     - 2^-16
     - 2.4 x 10^-4
     - 0.109 %
     - 40.49 dB
     - 0.151 %
     - 38.60 dB
   * - 1/16
     - 2^-18
     - 1.2 x 10^-4
     - 0.066 %
     - 38.99 dB
     - 0.247 %
     - 24.89 dB

Narrowed in steps, the jitter falls with the bandwidth from 0.415 % to 0.066 % of a symbol, and the
MER rises by 1.4 dB up to an eighth of the case bandwidth. At a sixteenth the loop settles in about
19,000 symbols (four times ``1 / (zeta * omega_n)``), longer than the run leaves it, so the strobe
phase is still off its lock point and the MER falls although the jitter is lowest.

Narrowed at once, the loop loses up to 14 dB. The cause is the integrator of the wide loop. At the
case gains it wanders with a standard deviation of about 6 x 10^6 (about 23,000 increment LSB, or
1.2 x 10^-5 of the increment) in runs of the same setup, a frequency error that the large ``kp``
holds to a few tenths of a percent of a symbol. A loop narrowed at once keeps that error, turns it
into a phase offset larger by the ratio of the two ``kp`` values, and removes it only at the rate of
its small ``ki``. Narrowed one step at a time, each step starts from the smaller wander of the step
before. An earlier trial narrowed at once to ``kp`` 1/4 and ``ki`` 2^-12 at symbol 2,000, before the
wide loop had settled, which also halves the damping, and reported a fall of the MER from 39.9 dB to
34.0 dB. Run again with the setup of this section on 12,000 symbols, that change gave 40.19 dB
against 39.09 dB for the case gains, so the fall was not reproduced.

The bit-true timing loop on the same front-end output, rounded to 16 bits, gave the same MER and
jitter within 0.01 dB and 0.001 % at ``kp`` 1, 1/4 and 1/16 with the steps above, so neither the
resolution of the integrator and the NCO nor the gain codes are the cause.

Loop settings
-------------

The DC loop and the AGC respond to the signal itself. The DC notch removes the low-frequency content
of the data, and an AGC with a short time constant follows the power of the last few symbols. With
the earlier DC time constant of 2^12 samples, the notch alone limited the MER of a noise-free QPSK
signal from a freshly seeded PN23 randomizer to 26 dB. The DC shift and the AGC step now cover
time constants up to 2^21 and 2^18 samples, and you should keep both long against the symbol
period. The tests use these settings, with ``o`` the number of octaves below 110 Mbaud:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Time constant at 110 Mbaud
   * - ``dc_shift``
     - ``min(15, 10 + o)``
     - 2^16 samples (15,000 symbols)
   * - ``agc_win``
     - ``min(15, 6 + o)``
     - 64 samples
   * - ``agc_step``
     - ``min(15, 6 + o)``
     - 2^9 samples (117 symbols)

The 4096-QAM case uses ``dc_shift`` 12, ``agc_win`` 8 and ``agc_step`` 10.

Limits at 4096-QAM
------------------

At 4096-QAM and 42 dB Es/N0 the target of 39 dB is not met with the settings of the tests. Three
effects were found, and one of them is removed in the front end.

The AGC loop error was first formed as the difference of two piecewise-linear log2 values. With the
target at a power of two, the detector output spreads across the kink of the log2 curve, and the
loop settled with the output power too high. The bit-true front end was run on the noise-free
4096-QAM stimulus at 110 Mbaud (39,000 samples, RMS 2048 LSB), and the mean detector output over
the second half was compared with the target:

.. list-table::
   :header-rows: 1

   * - ``agc_win``, ``agc_step``
     - Relative spread of ``pm``
     - Log2 error
     - Linear error
   * - 8, 10
     - 5.6 %
     - +1.18 %
     - -0.10 %
   * - 6, 6
     - 11.6 %
     - +3.21 %
     - -0.27 %

The front end now uses the linear error of the front-end section, which settles at the target.
The front-end test ``test_agc_power_unbiased`` checks this on a noise-like input.

The earlier study of the floating-point chain without noise turned off one front-end loop at a
time. Its two low results have other causes than gain noise. Both cases were run again through
both chains with the linear error:

.. list-table::
   :header-rows: 1

   * - Front end
     - Front-end gain
     - Carrier phase
     - MER bit-true
     - MER floating point
   * - AGC only (``agc_win`` 12, ``agc_step`` 15)
     - 1.0065
     - +0.3 mrad
     - 38.08 dB
     - 37.48 dB
   * - IQ correction only (``iq_step`` 14)
     - 0.99995
     - +34.5 mrad
     - 36.19 dB
     - 36.11 dB

With ``agc_step`` 15 the AGC time constant is 2^18 samples, longer than the 39,000-sample run, so
the gain never recovers from the windup while the detector fills. With the log2 error it stayed at
a gain code of 33 to 36 (1.7 % high, which alone limits 4096-QAM to 35.4 dB), and with the linear
error at 13 to 14. With the IQ correction only, the fitted image stayed below -63 dB and the
residual error after a gain and phase fit was -44 dB, but the carrier loop of both chains settled
at a constant phase near 35 mrad.

That offset is a false lock of the decision-directed phase detector, which the front end only
triggered by changing the trajectory. ``scripts/accuracy.py --phase-curve`` prints the mean
detector output against a fixed rotation of 4096-QAM at 42 dB:

.. list-table::
   :header-rows: 1

   * - Rotation
     - Detector output
     - MER
   * - 0 mrad
     - 0.00000
     - 42.0 dB
   * - 10 mrad
     - -0.00816
     - 38.1 dB
   * - 20 mrad
     - -0.00236
     - 35.4 dB
   * - 30 mrad
     - +0.00256
     - 35.8 dB
   * - 35 mrad
     - +0.00120
     - 36.2 dB
   * - 40 mrad
     - -0.00117
     - 36.2 dB
   * - 50 mrad
     - -0.00214
     - 35.4 dB

The raw detector restores the phase only within about 22 mrad of the true lock, and it has a
stable zero near 37 mrad, where the MER is 36.2 dB. Any phase excursion beyond 22 mrad during
acquisition, while the timing loop and the AGC are still settling, can leave the loop there.

With the linear error and the raw detector, the floating-point chain was run on the 4096-QAM case
of the error budget with the timing gear shift after 3,000 symbols, for two stimulus seeds and four
pairs of carrier gains (``kp``, ``ki``): (4/2, 13/512), (2/2, 1/256), (1, 1/64) and (4/2, 1/64).

.. list-table::
   :header-rows: 1

   * - Front end
     - MER, seed 3
     - MER, seed 4
   * - ``agc_step`` 10, ``iq_step`` 13
     - 35.6 to 36.6 dB
     - 34.9 to 36.4 dB
   * - ``agc_step`` 7, committed to 13 with the gear shift, ``iq_step`` 14
     - 34.5 to 35.6 dB
     - 36.5 to 40.0 dB

With ``agc_step`` 10 the AGC has not settled within the run and its gain noise is about 0.5 %.
With the AGC committed to a slow step after acquisition, the chain reaches 40 dB when the carrier
finds the true lock. In the runs below 37 dB that were examined, the carrier phase sat at a constant
offset of 15 to 37 mrad.

The carrier section describes a weighted DD detector without these false zeros, which is selected
with ``dd_weight`` for pull-in. The figures of this section were measured with ``dd_weight`` at 0
and the AGC target at 2^22, before the tracking schedule. The bit-true model was run on the input
samples of the 4096-QAM test of that time with the weight on for the first 2,000 or 4,000 symbols:

.. list-table::
   :header-rows: 1

   * - Weight
     - MER H
     - MER V
   * - off (as the test runs)
     - 33.4 dB
     - 37.0 dB
   * - on for 2,000 symbols
     - 36.7 dB
     - 37.1 dB
   * - on for 4,000 symbols
     - 34.1 dB
     - 36.3 dB

None of the runs settled on the false lock. The phase of each block of 1,000 symbols stayed within
3.1 mrad of the lock, and the MER of the blocks still rose to 35.2 to 38.6 dB in the last block, so
the chain has not settled within the 12,000 symbols of the test and the MER of the second half
depends on its trajectory.

The same false locks made the high orders of the every-order test sensitive to any change of the
trajectory, because the bit-true and floating-point carrier loops could settle on different lock
points even though the front-end outputs agreed to -72 dB.

The timing detector of the small build sums one polarization instead of two, so its loop gain is
half that of the large build. With the same gain codes the small build acquired too slowly for the
runs and lost 3.6 dB at QPSK. The tests therefore double its timing gain mantissas, which gives the
same jitter and MER as the large build, and the every-order test gives the loops 4,000 symbols to
acquire before the half of the run in which the MER is taken.
