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

The fixed-point stages add less than -62 dB of error wherever the loops of the two chains follow
the same trajectory. At 4096-QAM the two carrier loops drift apart, which the rotator column shows,
while the MER of the two chains stays within 0.2 dB. In that case the AGC has not finished
acquiring from the input level of 1500 LSB in the second half of the run, and its output is still
0.14 dB below the target, which alone limits the MER to about 36 dB at 4096-QAM.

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
with ``dd_weight`` for pull-in. The tests of this document run with ``dd_weight`` at 0, so the
figures above and the expected failure of the 4096-QAM test hold as measured. The bit-true model was
run on the input samples of that test with the weight on for the first 2,000 symbols and off after
them, and gave 36.2 and 36.9 dB against 36.4 and 36.8 dB with the raw detector, because in that run
the raw loop did not settle on the false lock. With the weight for 2,000 symbols, the MER of
successive blocks of 1,000 symbols rose from 29 to 36 dB in the first 6,000 symbols to 38.0 and
38.5 dB (H) and 37.9 and 38.6 dB (V) in the last two full blocks, so the chain has not settled
within the run.

The same false locks made the high orders of the every-order test sensitive to any change of the
trajectory, because the bit-true and floating-point carrier loops could settle on different lock
points even though the front-end outputs agreed to -72 dB.

The timing detector of the small build sums one polarization instead of two, so its loop gain is
half that of the large build. With the same gain codes the small build acquired too slowly for the
runs and lost 3.6 dB at QPSK. The tests therefore double its timing gain mantissas, which gives the
same jitter and MER as the large build, and the every-order test gives the loops 4,000 symbols to
acquire before the half of the run in which the MER is taken.
