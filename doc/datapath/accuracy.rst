Accuracy
========

The accuracy of the chain is given as the modulation error ratio (MER) at the rotator output,
measured against the slicer decisions over the second half of a run, after the loops have settled.
Every figure compares the bit-true chain with the floating-point chain on the same input samples
and the same symbols, so the difference between the two is the implementation loss of the fixed-point
arithmetic. The floating-point chain has the same loops, delays and table-free arithmetic as the
bit-true one, without rounding, saturation or table quantization. Its decision-feedback section
follows the modes, steps, delay, leakage and decimation of the bit-true section, but has no
error-propagation guard, so a symbol scheduled as HARD is always fed back as a decision.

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
     - -15.6 dB
     - 0.39 %
     - 124.6 mrad
     - -0.138 dB
     - -11.8 mrad
     - 32.95 dB
     - 36.58 dB
   * - 1024-QAM, 110 Mbaud, 36 dB, small build
     - -72.4 dB
     - -69.9 dB
     - -70.0 dB
     - -29.5 dB
     - 0.42 %
     - 21.2 mrad
     - +0.001 dB
     - +15.4 mrad
     - 32.43 dB
     - 33.89 dB

The small build at 1024-QAM runs with the 4096-QAM case's front-end settings and ``agc_target`` at
the mean energy of 1024-QAM (4,149,288). No MER target is set for that order, so the row is given
for reference.

The 4096-QAM and 1024-QAM rows were measured again on the current commit
(``scripts/accuracy.py --case QAM``), and the QPSK rows were not. The earlier figures of these
rows (37.05 and 37.16 dB, and 33.89 and 33.90 dB, with a phase jitter of 23.4 and 3.1 mrad) came
from an older commit. The commit before the floating-point section was added gives the same
1024-QAM row as above, so the change is older than the section of the floating-point chain. Its
cause was not looked into.
Now the bit-true carrier loop of both cases wanders (124.6 and 21.2 mrad of phase jitter), and the
bit-true MER falls 3.6 and 1.5 dB below the floating-point chain on this stimulus.

The RTL of the small build, with the decision-feedback section in place and ``DFE_CTRL`` at its
reset value (OFF), was run in ``test_accuracy_top.py::test_small_1024_mer`` (1024-QAM, 36 dB Es/N0,
12,000 symbols, fixed taps). Its 11,994 beats were bit-exact with the model:

.. list-table::
   :header-rows: 1

   * - Measure, second half of the run
     - MER
   * - Bit-true, against the decisions
     - 33.38 dB
   * - Bit-true, against the transmitted symbols
     - 33.37 dB
   * - Floating-point chain
     - 33.39 dB
   * - Wiener bound of the 32-tap equalizer
     - 34.87 dB

The fixed-point stages add less than -62 dB of error wherever the loops of the two chains follow
the same trajectory, as the front-end, Farrow and filter columns show. At 4096-QAM the AGC has not
finished acquiring from the input level of 1500 LSB in the second half of the run, and its output
is still 0.14 dB below the target, which alone limits the MER to about 36 dB. With the tracking
values of the next sections, the bit-true chain stays within 0.1 dB of the floating-point chain.

Loss budget
-----------

At 42 dB Es/N0 the noise alone limits 4096-QAM to about 42 dB, so the 39 dB target leaves about
3 dB for everything else. The loss budget shows where that margin goes. It starts from an ideal
floating-point receiver on the stimulus of the 4096-QAM case and adds one impairment per row,
keeping those above it. ``make accuracy`` prints it after the error budget, and
``scripts/accuracy.py --ladder`` prints it alone. Every MER is taken for polarization H over the
second half of the run.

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
     - The front-end loops of the column, one at a time
   * - Timing loop
     - Timing loop closed from the NCO start
   * - DD-LMS adaptation
     - DD-LMS from the same taps, as the MER difference of the whole floating-point chain with and
       without it
   * - Decision feedback, HARD
     - The section in HARD mode with DD-LMS from zero taps, as the MER difference of the whole chain
       with and without it

The first pair of columns uses the settings of the 4096-QAM case of the error budget
(``agc_target`` 2^22, ``agc_win`` 8, ``agc_step`` 10, ``iq_step`` 10, ``dc_shift`` 12) on
12,000 symbols, with DD-LMS at ``step_dd`` 2^-18 and the section at ``DFE_STEP_HARD`` 2^-16 from the
start. The second pair uses the tracking values of the next section on 36,000 symbols, with DD-LMS
and the section in tracking from symbol 12,000. Both were measured on the same commit.

.. list-table::
   :header-rows: 1

   * - Receiver
     - MER, case settings
     - Cost
     - MER, tracking values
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
     - +0.01 dB
   * - Carrier loop
     - 40.74 dB
     - +0.09 dB
     - 40.75 dB
     - +0.10 dB
   * - Detector rounding
     - 40.75 dB
     - -0.01 dB
     - 40.74 dB
     - +0.00 dB
   * - DC notch
     - 40.69 dB
     - +0.06 dB
     - 40.74 dB
     - +0.00 dB
   * - IQ correction
     - 40.02 dB
     - +0.67 dB
     - 40.72 dB
     - +0.02 dB
   * - AGC loop
     - 35.69 dB
     - +4.33 dB
     - 40.56 dB
     - +0.16 dB
   * - Timing loop
     - 36.27 dB
     - -0.58 dB
     - 40.24 dB
     - +0.32 dB
   * - DD-LMS adaptation
     - 36.88 dB
     - -0.61 dB
     - 41.24 dB
     - -1.00 dB
   * - Decision feedback, HARD
     - 36.83 dB
     - +0.05 dB
     - 41.26 dB
     - -0.01 dB

The ideal receiver stays 1.1 dB below the noise limit because of the stimulus and the resampler.
The transmit pulse is truncated to 8 symbols on either side, which leaves -48.7 dB of intersymbol
interference after the matched filter, and the cubic Farrow interpolator adds about -52 dB at
110 Mbaud. The fixed-point arithmetic together costs 0.02 dB, and the carrier loop at the case gains
costs about 0.1 dB.

With the case settings the AGC loop costs most, because its target of 2^22 is 1 % above the mean
energy of 4096-QAM (4,152,330) and at ``agc_step`` 10 it has not settled within the run. The outer
points are then decided on their neighbours and pull the DD detector, so the rows below the AGC
follow a different carrier trajectory and their differences are not costs of their own. The
earlier figures of this column (2.39 dB for the AGC and 1.63 dB for the timing loop) came from an
older commit. The carrier-loop row of this column gives the same MER within 0.01 dB on the commit
before the section was added to the floating-point chain, so the change is not caused by that
section.

With the tracking values every loop costs less than 0.35 dB and the loops together 0.6 dB. DD-LMS
in tracking then gains 1.0 dB over the matched-filter taps, because it removes part of the
intersymbol interference of the truncated pulse and the interpolator. The section in HARD mode on
the flat channel costs nothing within 0.01 dB, inside the 0.1 dB that the specification allows.
The error budget compares the bit-true chain with this one stage by stage, so quantization of the
slicer error and of the feedback sum is not a row here.

Tracking values
---------------

The floating-point chain reaches 41 dB at 4096-QAM and 42 dB Es/N0 on the flat channel with the
tracking values below. The chain acquires with the values of the tests (``ACQUIRE_4096`` and
``TRACKING_SCHEDULE`` of the top-level accuracy tests: ``agc_target`` at the order's mean energy,
``agc_win`` 8, ``agc_step`` 8, ``iq_step`` 13, ``dc_shift`` 15, the case's timing and carrier gains
and ``dd_weight`` 1 until symbol 3,000). The tracking values are then committed at the symbols
given. ``scripts/accuracy.py`` holds them (``TRACKING_FRONT``, ``TIMING_STEPS``, ``TRACKING_ADAPT``
and ``TRACKING_DFE``), and they are proposed as the reset values of the tracking registers.

.. list-table::
   :header-rows: 1

   * - Field
     - Acquisition
     - Tracking
     - From symbol
   * - ``dd_weight``
     - 1
     - 0
     - 3,000
   * - ``agc_win``, ``agc_step``
     - 8, 8
     - 10, 12
     - 3,000
   * - ``iq_step``, ``dc_shift``
     - 13, 15
     - 14, 15
     - 3,000
   * - Timing ``kp``, ``ki``
     - 1, 2^-10
     - 1/2 and 2^-12, 1/4 and 2^-14, 1/8 and 2^-16
     - 3,000, 6,000, 9,000
   * - Carrier ``kp``, ``ki``
     - 4/2, 13/512
     - 4/2, 13/512
     - --
   * - Equalizer ``STEP_TRACK``, ``DECIM_M1``
     - --
     - 2^-18, 0
     - 12,000
   * - ``MODE_TRACK``, ``DFE_STEP_TRACK``
     - --
     - HARD, 2^-18
     - 12,000

The floating-point chain sets the tracking flag from symbol 12,000 with DD-LMS, as the sequencer
does in LOCKED. The equalizer and section steps are the reset values of ``STEP_TRACK`` and
``DFE_STEP_TRACK``. ``MODE_TRACK`` resets to OFF, which on the flat channel gives the same MER
within 0.01 dB as HARD. ``scripts/accuracy.py --tracking`` adds the values one group at a time and gives
the MER of H over the last 12,000 of 36,000 symbols for seeds 3 and 4 (``make accuracy`` prints the
same table):

.. list-table::
   :header-rows: 1

   * - Values
     - MER, seed 3
     - MER, seed 4
   * - Acquisition values of the tests
     - 37.17 dB
     - 35.24 dB
   * - AGC, IQ and DC tracking
     - 39.34 dB
     - 38.96 dB
   * - Timing loop narrowed in three steps
     - 40.52 dB
     - 40.04 dB
   * - DD-LMS tracking
     - 41.43 dB
     - 41.11 dB
   * - Decision feedback, HARD
     - 41.44 dB
     - 41.12 dB
   * - Wiener phase noise, 22 Hz
     - 40.14 dB
     - 40.07 dB

The slow AGC gains 2 to 4 dB, the timing loop 1.1 dB and DD-LMS 1.0 dB. The section in HARD mode
costs nothing on the flat channel.

The bit-true chain meets the same figures. ``scripts/accuracy.py --bit-true-tracking`` runs both
chains with every tracking value on the same samples. The bit-true chain has no tracking flag
without the sequencer, so both chains run DD-LMS and the section in DD mode from symbol 12,000 with
the tracking steps, which is the same arithmetic:

.. list-table::
   :header-rows: 1

   * - Seed
     - MER bit-true, H and V
     - MER floating point, H and V
   * - 3
     - 41.42 dB, 41.42 dB
     - 41.44 dB, 41.44 dB
   * - 4
     - 41.09 dB, 41.09 dB
     - 41.12 dB, 41.12 dB

The stimulus carries the same waveform on H and V, so both polarizations give the same MER.

``scripts/accuracy.py --variants`` changes one value at a time from the full set, for seed 3:

.. list-table::
   :header-rows: 1

   * - Change
     - MER, seed 3
   * - None (every tracking value)
     - 41.44 dB
   * - Equalizer tracking step 2^-20
     - 41.17 dB
   * - Equalizer tracking step 2^-22
     - 40.83 dB
   * - Section tracking step 2^-16
     - 41.46 dB
   * - Section tracking step 2^-20
     - 41.44 dB
   * - Carrier ``kp`` 1, ``ki`` 13/2048 from symbol 12,000
     - 41.51 dB
   * - The same at 22 Hz linewidth (40.14 dB with the case gains)
     - 38.01 dB
   * - Carrier ``kp`` 12/4, ``ki`` 10/128 from symbol 12,000, 22 Hz
     - 39.04 dB
   * - Run of 12,000 symbols, MER over the second half
     - 36.97 dB

Keep the carrier gains of the case in tracking. Narrower gains gain 0.07 dB without phase noise
but lose 2.1 dB at the linewidth of the test plan, and the wider gains of the carrier unit's
phase-noise case lose 1.1 dB there. Equalizer steps of 2^-20 and 2^-22 cost 0.3 and
0.6 dB, and the section step does not matter on the flat channel.

Note that the chain needs about 15,000 symbols to settle with these values, because each timing
step waits 3,000 symbols and DD-LMS starts at symbol 12,000. On a run of 12,000 symbols, as in
``test_top.py::test_4096_accuracy``, the MER over the second half is 36.97 dB for seed 3, so a test
of the tracking values must run longer and take its MER after the last step. Steps at 2,000, 4,000
and 6,000 symbols with DD-LMS from symbol 8,000 were tried in the floating-point chain to fit
12,000 symbols, and the MER of that window was lower still, so the steps were not moved closer.

Phase noise
~~~~~~~~~~~

The test plan runs the phase-noise case at a Wiener linewidth of 22 Hz at 110 Mbaud (linewidth
times the symbol period 2 x 10^-7, per-sample phase steps of ``sqrt(2 pi 22 / 480e6)`` radians, the
same oscillator on both polarizations). ``scripts/accuracy.py`` draws the phase walk from its own
generator, so the data and the noise of a seed stay the same. With every tracking value the
floating-point chain reaches 40.14 dB and 40.07 dB there (seeds 3 and 4), above the 39 dB target,
and the bit-true chain 40.12 dB and 39.98 dB (``scripts/accuracy.py --bit-true-tracking --linewidth
22``). The top-level test ``test_phase_noise_4096`` runs only the acquisition values, which is why
it stays near 36 dB.

Order switches
--------------

A host that acquires at QPSK and switches to a dense order commits the order, its lock thresholds,
``agc_target`` at the order's mean energy and the front-end tracking values at one symbol (see the
bring-up section of the host interface). In the tests of that procedure
(``test_accuracy_top.py``) the monitor measured 38.3 and 39.4 dB at 4096-QAM and 37.7 and 38.4 dB
at 1024-QAM, both at 42 dB Es/N0 with the sequencer's DD-LMS tracking.

The order-switch cases of ``test_dfe_top.py`` switch from QPSK to 4096-QAM with the section in
HARD mode behind a -14 dB echo 5 symbols late, and commit only the order and the lock thresholds
(``ACQ_MSE_LOSS`` 900, which is 0.9 x 2^22 / 4095). The front end keeps the QPSK settings of the
tests (``agc_target`` 2^22, ``agc_win`` 6, ``agc_step`` 6, ``iq_step`` 10, ``dc_shift`` 10).
Both polarizations lose lock on the MSE about 7,000 symbols after the switch, in the RTL and the
bit-true model alike.

``scripts/accuracy.py --order-switch`` runs the same switch in the floating-point chain on its own
stimulus (QPSK, then 4096-QAM from symbol 9,000, the receiver switched at symbol 8,000, DD-LMS and
the section in tracking with the steps of the tests). It prints the slicer MSE of H in blocks of
1,000 symbols, in squared LSBs like ``ACQ_MSE_LOSS``, with the front end kept as the tests keep it,
moved to ``TRACKING_FRONT`` and the order's energy with the order, and with the timing loop also
narrowed in three steps and the section at ``TRACKING_DFE``:

.. list-table::
   :header-rows: 1

   * - Front end and loops after the switch
     - Slicer MSE from symbol 9,000, seed 1
     - Slicer MSE from symbol 9,000, seed 2
   * - Kept (as in the tests)
     - 792 to 1,742, 13 of 14 blocks above 900
     - 1,020 to 1,375, 14 of 14 blocks above 900
   * - Moved to the tracking values
     - 577 to 732
     - 662 to 982, 2 of 14 blocks above 900
   * - Every tracking value
     - 465 to 620
     - 563 to 1,015, 2 of 14 blocks above 900

On this stimulus, with the front end kept, the MSE is above 900 from the first block after the
transmitter switch, because the chain with the QPSK front-end loops reaches only 33.8 to 37.2 dB at
4096-QAM. The threshold itself suits the order, since 900 corresponds to a slicer MER of 36.7 dB
and a chain at the 39 dB target has an MSE of 527. Behind the -14 dB echo the floating-point chain
with every tracking value stays at 36.2 to 39.5 dB per block, so its margin to the threshold there
is small.

The bit-true model was also run again on the input samples that the RTL run of
``test_order_switch_with_feedback`` recorded, with the same commits, and once with the front end
moved to ``TRACKING_FRONT`` and the order's energy in the commit of the order (these trial runs are
not kept as a target). The receiver switched at count 12,248. The transmitter switched near count
16,300, about 4,000 symbols later, because the test waits for the commit before it counts its
margin, so until then the 4096-QAM slicer decides QPSK points. The table gives the slicer MSE in
blocks of 1,000 symbols and the MER against the transmitted symbols:

.. list-table::
   :header-rows: 1

   * - Blocks
     - Slicer MSE, H and V
     - MER against the transmitted symbols, H and V
   * - 12,248 to 16,247, QPSK data
     - 750 to 818, 492 to 566
     - --
   * - 17,248 to 19,247, 4096-QAM data, front end kept
     - 1,059 to 1,150, 964 to 1,053
     - 27.5 to 31.1 dB, 33.0 to 33.6 dB
   * - 17,248 to 23,247, 4096-QAM data, front end moved
     - 738 to 856, 449 to 623
     - 35.8 to 36.9 dB, 38.0 to 39.3 dB

With the front end kept, the MSE rises above 900 as soon as the transmitter sends 4096-QAM, and
decisions fail, so the MER against the transmitted symbols is 3 to 9 dB below the slicer MER. The
sequencer then drops the lock after three bad windows, 3,200 and 4,200 symbols after the
transmitter switch. The MSE does not grow with time after that step, so the lock is lost because
the chain with the QPSK front-end loops is not accurate enough at 4096-QAM, and the threshold is
right for the order. With the front end moved, the bit-true chain on the same input holds the lock
to the end of the run, with H only 0.2 dB inside the threshold. The equalizer's main taps changed
by less than 0.05 % of their energy around the switch, and the feedback taps were never in place
(``|b[5]|`` 0.006 on both polarizations), because the linear equalizer took the echo in CMA and SAG,
where the section is OFF. These cases therefore do not show an order switch with the feedback taps
in place.

Tracking flag in the block
~~~~~~~~~~~~~~~~~~~~~~~~~~

The block now applies both changes by itself while the sequencer is in LOCKED. The front end takes
the AGC step of ``FRONT_TRACK`` (reset 12), and the timing loop is narrowed in ``TIM_NARROW_STEPS``
steps (reset 3) of ``TIM_NARROW_PERIOD`` symbols (reset 3,000), as the front end and timing
sections describe. ``scripts/accuracy.py --flag`` runs the bit-true chain on the 4096-QAM case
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
same step as the reset value of ``FRONT_TRACK.AGC_STEP``, so only the narrowing is new in these runs.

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
