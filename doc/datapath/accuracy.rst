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
standard deviation of the carrier phase around a fitted line. The stimulus is shaped QAM with a
roll-off of 0.2, a carrier offset of 2 kHz and band-limited noise.

.. list-table::
   :header-rows: 1

   * - Case
     - Front end
     - Farrow
     - Filter
     - Rotator
     - Timing jitter
     - Phase jitter
     - MER bit-true
     - MER floating point
   * - QPSK, 110 Mbaud, 25 dB
     - -72.3 dB
     - -70.5 dB
     - -70.5 dB
     - -65.0 dB
     - 0.48 %
     - 9.9 mrad
     - 23.68 dB
     - 23.68 dB
   * - QPSK, 28 Mbaud, 25 dB
     - -72.3 dB
     - -70.5 dB
     - -70.5 dB
     - -64.9 dB
     - 0.36 %
     - 7.9 mrad
     - 24.92 dB
     - 24.91 dB
   * - QPSK, 6 Mbaud, 25 dB
     - -72.2 dB
     - -70.3 dB
     - -70.2 dB
     - -64.4 dB
     - 0.31 %
     - 8.6 mrad
     - 25.06 dB
     - 25.05 dB
   * - QPSK, 110 Mbaud, 25 dB, small build
     - -72.3 dB
     - -70.6 dB
     - -70.6 dB
     - -64.8 dB
     - 0.90 %
     - 17.6 mrad
     - 20.03 dB
     - 20.03 dB
   * - 4096-QAM, 110 Mbaud, 42 dB
     - -72.3 dB
     - -70.4 dB
     - -70.4 dB
     - -29.6 dB
     - 0.40 %
     - 14.2 mrad
     - 36.83 dB
     - 36.42 dB

The fixed-point stages add less than -64 dB of error wherever the loops of the two chains follow
the same trajectory. At 4096-QAM the two carrier loops drift apart by a few tens of milliradians,
which the rotator column shows, while the MER of the two chains stays within 0.4 dB. The loss that
remains against Es/N0 is therefore a property of the loops, not of the arithmetic.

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

Known limits
------------

At 4096-QAM and 42 dB Es/N0 the floating-point chain itself reaches about 36.5 dB with the loop
settings of the tests, so the target of 39 dB is not met, and the cause is not fully isolated. The
floating-point chain was run without noise at 4096-QAM and 110 Mbaud with the timing gains narrowed
to ``kp`` 2^-2 and ``ki`` 2^-12 after acquisition:

.. list-table::
   :header-rows: 1

   * - Front end
     - MER over the last quarter
   * - DC removal, IQ correction and AGC all off
     - 43.4 dB
   * - DC removal only (``dc_shift`` 15)
     - 43.4 dB
   * - IQ correction only (``iq_step`` 14)
     - 36.4 dB
   * - AGC only (``agc_win`` 12, ``agc_step`` 15)
     - 35.3 dB
   * - All three with the settings of the 4096-QAM case
     - 36.7 dB

The output gain of the front end varies by less than -65 dB over blocks of 256 samples in these
runs, so the loss that the IQ correction and the AGC add is not gain noise, and it needs further
study. Without noise the floor with every front-end loop off still depends on the timing phase and
lies between 35 and 41 dB with the wide timing gains of the tests, because the Gardner detector's
self-noise sets the timing jitter. The small build is 3.6 dB below the large build at QPSK because
its timing detector averages one polarization instead of two, which doubles the timing jitter. The
tests therefore double its timing gains, and give every loop 4,000 symbols at 110 Mbaud to acquire
before the MER half of the run.
