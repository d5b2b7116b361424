Verification plan
=================

The demodulator is verified at two levels. Each unit has its own testbench that is compared bit for
bit with the Python model ``hd_model``, and the whole block is exercised by the top-level testbench
``hd_tb`` with real signals, host traffic and a backpressured output. This document covers the
top-level testbench, the register block test, the review cases and the formal proofs. Every testbench is module-based
SystemVerilog with tasks and bus-functional models, and every test is driven by pytest through the
Verilator helper ``simrun``, which builds into ``build/<name>/`` and runs with random initial state
(``+verilator+rand+reset+2``) and assertions enabled.

Top-level testbench
-------------------

``hd_tb`` instantiates ``hd_top`` with the models below. The test itself is a host script written by
the pytest test and read by the testbench at run time (``+script=``), so the register encodings live
in one place and the testbench stays the same for every test.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Function
   * - ``hd_apb_bfm``
     - APB4 master with ``write(addr, data, strb, expect_err)`` and ``read(addr, data, expect_err)``.
       Inputs change one time step after the clock edge. Assertions check the setup and access
       phases, stable signals in the access phase and a known response.
   * - ``hd_tx_bfm``
     - One per polarization. Gray-mapped square QAM of every order from a PN randomizer (lengths 7,
       9, 15, 23 and 31, reset every ``pn_period`` symbols, for example 63, 255 or 256), idle
       (constant point) and missing (zero) tributaries. The waveform is a root-raised-cosine pulse
       (roll-off 0.2) or a pulse file written by ``hd_model.channel``. With a composite pulse file the
       transmitter sends a symbol-spaced impulse train that is filtered by the full channel response.
   * - ``hd_chan_bfm``
     - Sample clock offset by fractional resampling of the transmitter waveform, cross-polar
       coupling, a sample-spaced echo line read from a channel file, carrier offset, Wiener phase
       noise, tones, AWGN at a given Es/N0 (optionally shaped by a noise filter file), and
       quantization to 14-bit I/Q. A mute switch gives exact zeros. The echo line applies only the
       paths listed in the channel file, so a two-ray channel lists the direct path with its echo.
   * - ``hd_axis_sink_bfm``
     - One per polarization. TREADY at random with a given probability, random stall bursts and a
       hold-low switch. It records every beat and asserts the AXI4-Stream rules.

The testbench records every input sample with the reset state (``input.txt``), every beat
(``beats_h.txt``, ``beats_v.txt``), every host read marked for the record (``apb.txt``) and the
script events (``events.txt``) in the run folder. With ``+dump_stages`` it also records the stage
outputs on the top-level nets, which places a mismatch in a unit. With ``+apb_trace`` it records
every host transfer with the cycles of its setup phase and its last access cycle (``apb_trace.txt``),
including a transfer that the APB model gave up after 64 cycles without PREADY.

Invariants checked in every run:

* No symbol is lost or repeated. Consecutive beats have consecutive counts, a count step greater than
  one carries the gap flag, and after a reset the count restarts at 0 (or at a count with the gap
  flag).
* Every used LLR is non-zero and within +-31, and the LLRs above ``2(c+1)`` for the order code ``c``
  in TUSER are zero. TUSER bits 39 to 37 are zero.
* TVALID is never withdrawn, and TDATA and TUSER hold while TVALID is high and TREADY is low.
* PREADY is low while the hard reset is asserted.
* A cycle watchdog ends a run that hangs.

Comparison with the model
-------------------------

A test starts with the input muted. The host configures the block, loads the taps through the tap
window and commits, and then the testbench unmutes the input and writes ``CTRL.SRST``. The zeros fill
every delay line, so the model ``hd_model.chain.run`` can start from empty lines at the first cycle
after the software reset. The model receives the recorded input samples, the committed set, the taps
and the commits and restarts with their counts as read back over the bus. Beats are compared by
their TUSER count, all 72 TDATA bits and TUSER without the gap flag, which is checked separately.

After a reset in mid-traffic the datapath description leaves the equalizer line content undefined.
The block restarts from an empty line, and the tests compare every symbol after a reset against a
model that starts from empty lines, so the first symbols and the carrier loop that they feed are
covered too. If the line is ever kept across a reset, these tests fail on the first symbols after
it, and the comparison must then be limited to the symbols that the model marks as defined.

At every symbol rate the noise is limited to 1.5 times the symbol rate by a filter file, as the
tuner filter in front of the converter does. The timing unit has no decimation filter, so white noise
over the whole 480 MHz band would fold into the half-symbol samples and lower the MER by about
``10 log10(240 MHz / symbol rate)`` (3.4 dB at 110 Mbaud).

MER is taken at the rotator output against the decisions, over the same symbols (the second half of
the run unless a test says otherwise), both for the bit-true chain and for the floating-point chain
``hd_model.floatchain`` on the same input samples. ``test_qpsk_rates`` and ``test_every_order`` fail
when the bit-true MER is more than 1 dB below the floating-point one.

Decision judge
--------------

Where a top-level test judges decisions, it takes the hard decisions from the LLR signs of the beats,
aligns them with the symbols that the transmitter model wrote by cross-correlation, which also
resolves the quarter-turn ambiguity, and counts the symbols decided wrong. The slicer input of the
same symbols comes from the model, which the beats match bit for bit. In each block of 256 symbols
(the last block takes the remainder) the MER of the slicer input against the transmitted points gives
the symbol error rate of Gaussian error, ``1 - (1 - p)^2`` with the per-axis rate
``p = 2 (1 - 1/L) Q(sqrt(3 MER / (M - 1)))`` for ``M`` points and ``L`` levels per axis, and the
judge averages these rates. The rate is taken per block because it is convex in the MER, so a stretch
whose MER dips for a few hundred symbols has more errors than the rate at its mean MER gives. The
count of errors must lie between the count that the averaged rate divided by 1.25 falls below and
the count that the rate times 1.25 exceeds, each with a probability of 10^-4 (binomial). A symbol
sent at another order than the decisions' cannot be judged and stops the test.

The factor of 1.25 comes from the spread of correct runs. On the bit-true model of the 4096-QAM case
of ``test_every_order_dense_decisions`` (``model_dense_run`` of ``test_top.py`` with seeds 1 to 8,
both polarizations, 3,594 judged symbols each), the errors were 0.87 to 1.09 times the Gaussian
count. The 1024-QAM runs have 0 to 15 errors, where the binomial allowance decides. With the
outermost level of each axis pulled in by one level in the same decisions, the errors rise 1.29 to
2.29 times at 4096-QAM, and 12 of the 16 runs fail. The four that pass lie at an MER of 36.5 to
36.8 dB, where the slip adds only 37 to 51 % to the errors of the noise. At 1024-QAM every slipped
run fails. ``test_judge_fails_gain_slip`` runs seed 1, in which both polarizations fail with the slip
(456 and 438 errors against upper bounds of 349 and 360) and pass without it.

The judge checks that the decisions agree with the slicer input, not that the slicer input is good.
A lock on the wrong polarization or a constellation slipped by the equalizer lowers the MER against
the transmitted symbols as much as it raises the errors, and such a run passes. The tests that must
catch a misconverged lock judge its windows against the rates of the acquisition section instead.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 26 54 10 10

   * - Test
     - Stimulus and checks
     - Build
     - Where
   * - ``test_qpsk_rates``
     - QPSK at 110, 28 and 6 Mbaud, +200, -200 and +200 ppm, 2 kHz carrier offset, Es/N0 25 dB, flat
       channel, matched-filter taps loaded over APB, timing and carrier loops closed. Beats bit-exact,
       MER above 12 dB and at most 1 dB below the floating-point chain, and the decisions of the
       second half pass the decision judge. Every output delivers one
       unbroken run of counts after the reset, with no gap flag. The small build runs the 110 Mbaud
       case.
     - both
     - CI
   * - ``test_every_order``
     - Order codes 0 to 5 at 110 Mbaud, Es/N0 40 dB, flat channel, fixed taps, 4,500 symbols. The
       carrier loop is closed by a commit after 1,500 symbols, once the AGC and timing have settled.
       Beats bit-exact, TUSER order is the effective code (code 5 gives 4 in the small build), MER at
       most 1 dB below the floating-point chain over the last 40 % of the run. The decisions of the
       last 40 % pass the decision judge, QPSK to 256-QAM here and the dense orders in
       ``test_every_order_dense_decisions``, which runs order codes 4 and 5 over 9,000 symbols with
       the front end of the dense orders: ``AGC_TARGET`` at the order's mean energy, ``AGC_WIN`` 8,
       ``AGC_STEP`` 8, ``IQ_STEP`` 13 and ``DC_SHIFT`` 15 from the start, ``AGC_STEP`` 10 committed
       with the carrier loop at 1,500 symbols, and ``AGC_STEP`` 12 and ``IQ_STEP`` 14 at 4,000
       symbols. ``test_judge_fails_gain_slip`` shows on the model that the judge fails a gain slip.
     - both
     - CI
   * - ``test_backpressure_order_change``
     - Random TREADY with stalls of up to 6,000 cycles, overflow on both polarizations, then an order
       change from 4096-QAM to QPSK at a count taken from TUSER plus 2,600 under backpressure. Beats
       bit-exact, first QPSK beat has exactly the target count, dropped symbols in TUSER equal the
       overflow counters.
     - large
     - CI
   * - ``test_resets_mid_traffic``
     - Random taps, random TREADY. Software reset and later hard reset in mid-traffic, each followed by
       an APB access in the first cycle after it. Taps read back unchanged after both resets. Beats
       bit-exact in all three stretches, the last one on the reset values of the register map.
     - large
     - CI
   * - ``test_srst_in_commit_flight``
     - Measures the flight of a commit tag, then repeats a commit with a software reset started 0 to
       59 cycles after the tagged slot. Every stretch must run on the committed set (order, LLR scale,
       carrier gain and start frequency), bit-exact, and ``COMMIT.PENDING`` must clear.
     - large
     - CI
   * - ``test_srst_between_slots_6mbaud``
     - Software reset 20 cycles after a slot start at 6 Mbaud, between two slots. Output restarts at
       count 0 with the committed configuration, bit-exact.
     - large
     - CI
   * - ``test_long_stall_reduced``, ``test_long_stall_full``
     - TREADY low for 6,000 (CI) or 70,000 (slow) symbol times at 110 Mbaud. Exactly 2,048 kept
       symbols from the oldest one, then the gap beat with its full 32-bit count, which equals the
       oldest kept count plus 2,048 plus the counted drops. Beats bit-exact.
     - large
     - CI, slow
   * - ``test_srst_with_offered_beat``
     - Software reset with a beat offered, TREADY low and about 500 symbols buffered. The offered beat
       completes unchanged, the next beat has count 0 without gap, the new stretch is bit-exact.
     - large
     - CI
   * - ``test_srst_top.py``
     - QPSK at 110 Mbaud with the taps held, the sequencer stopped and the capture RAM filled by a
       snapshot. After a software reset written in cycle t, a ``CAP_DATA_LO`` and ``CAP_DATA_HI``
       read, a ``TAP_DATA_I`` and ``TAP_DATA_Q`` read pair on path 4 and a ``TAP_DATA_I`` and
       ``TAP_DATA_Q`` write pair on path HH index 5 and on path 4 index 2 start in each of t+1 to
       t+9, all with auto increment, and the write pair also with its ``TAP_DATA_Q`` write in t+1
       and t+2. Every transfer must complete, and its PSLVERR, read data and wait states, the window
       addresses and the taps and capture words read back after the reset must equal
       ``registers.HostWindows`` replayed over the bus trace of the run (``+apb_trace``).
       ``STATUS.SRST_BUSY`` read in t+1 to t+10 must match the placement.
     - both
     - CI
   * - ``test_singular_restart_auto``
     - Taps with both outputs on V loaded over APB, ``INIT_AUTO`` committed, ``CTRL.RESTART``. The taps
       read back over APB must equal ``adapt.init_taps`` (``INIT_KEEP_V``, including a saturated
       negation), and the beats across the restart are bit-exact with ``ACTION_COUNT``.
     - large
     - CI
   * - ``test_4096_accuracy``
     - 4096-QAM at 110 Mbaud, Es/N0 42 dB, flat channel, matched-filter taps, with the AGC target at
       the order's mean energy, slow front-end loops and the weighted DD detector for the first 3,000
       symbols. Beats bit-exact, MER at least 39 dB and at most 0.3 dB below the floating-point chain.
       Expected to fail (see the accuracy section of the datapath description).
     - large
     - CI
   * - ``test_accuracy_top.py``
     - ``test_bring_up_from_qpsk``: lock at QPSK, then commit 1024-QAM or 4096-QAM with the AGC target
       and tracking values at a count taken from TUSER. ``test_round_trip_4096``: QPSK to 4096-QAM and
       back. Both check that no count is lost or repeated, that the order and the LLR width change at
       exactly the committed count and that both lock flags stay set. They compare every beat with
       the model, which takes each switch with its front-end values at the committed count, and they
       pass the locked QPSK decisions through the decision judge, and the locked decisions at
       1024-QAM and 4096-QAM from 2,000 symbols after the transmitter switch until it switches back.
       ``test_phase_noise_4096``: 4096-QAM tracking under Wiener phase noise at 22 Hz at 110 Mbaud,
       beats bit-exact, MER at least 39 dB (expected to fail).
     - large
     - CI
   * - ``test_accuracy_top.py::test_small_1024_mer``
     - 1024-QAM at 110 Mbaud, Es/N0 36 dB, 2 kHz carrier offset, flat channel, matched-filter taps,
       the AGC target at the order's mean energy and slow DC and AGC loops, 12,000 symbols. Beats
       bit-exact, MER over the second half within 0.3 dB of the floating-point chain, and the MER
       against the transmitted symbols at most 1 dB below the Wiener bound of the 32-tap equalizer on
       the run, with the carrier offset taken off its input. Expected to fail, see its reason.
     - small
     - CI
   * - ``test_adapt_top.py``
     - ``test_mode_sequence_bit_exact``: 256-QAM, two-ray echo -6 dB at 3 symbols, 0.2 % carrier
       offset, WHITEN, CMA, SAG and DD committed in turn, beats and final taps bit-exact.
       ``test_whiten_notches_tone``: whitening against a tone 10 dB above the data, the tone is
       notched, the reference taps stay at 2^15 and the odd-distance taps at zero.
       ``test_small_cma_then_dd``: 1024-QAM at Es/N0 35 dB on the small build, from a centre spike,
       CMA and then DD committed in turn. Beats bit-exact, MER after DD within 0.3 dB of the
       floating-point chain, and the same MER taken against the transmitted symbols at most 1 dB below
       the Wiener bound of the 32-tap T/2 equalizer. The bound is solved directly (least-squares MMSE
       at the best delay) on the output of the floating-point front end and timing loop for the run's
       samples. Expected to fail, see its reason.
       ``test_echo_256qam_converges`` and ``test_accuracy_4096qam`` (``make test-accuracy``) are slow
       and expected to fail.
     - both
     - CI, slow
   * - ``test_mon_top.py``
     - MER registers against the model's windows, a capture read word for word, a tap snapshot during
       CMA at 110 and 6 Mbaud with beats bit-exact before and after, and idle entry and exit with
       TREADY high, low and random while a beat is offered.
     - large
     - CI
   * - ``test_mon_status_top.py``
     - ``BANK_ENERGY`` of every bank read five times over 600 cycles after random taps are written in
       hold mode, against the energies of the written taps. One-symbol MER windows committed after
       2,000 QPSK symbols in one window, so the mean signal power clamps at 2^32 - 1, with the MER
       registers, ``SAT_MER`` and every beat against the model.
     - both
     - CI
   * - ``test_pwr.py``
     - Power control alone: idle drain and restart at several strobe gaps, trimming and restore, and
       ``test_idle_top``, ten idle exits at the top level with beats in order and a software reset
       in idle mode. The locked stretches between idle periods are about 300 beats, shorter than
       the judge windows, so ``test_idle_top`` judges them whole, at least 1,000 locked beats per
       polarization.
     - both
     - CI
   * - ``test_pwr_top.py``
     - Trimming through a rain fade (design review R2) and idle mode with every clock stopped and
       lock confirmed again, in the power wrapper (see `Power`_)
     - large
     - CI
   * - ``test_agc_lock_top.py``
     - QPSK at 60 Mbaud with ``AGC_WIN`` 5, ``AGC_STEP`` 6 and ``PWR_CTRL.AGC_FREEZE_LOCKED`` set, the
       sequencer locking from the short windows of ``test_idle_top``, and the input raised by 0.7 dB
       for 400 cycles while locked. ``AGC_GAIN`` is read 64 times in lock and must equal the model's
       held gain, and every beat is bit-exact. The model's gain must stay fixed in LOCKED and move
       when the bit is clear.
     - both
     - CI
   * - ``test_regs``
     - Register block alone (``hd_regs_tb``): reset values and access types of every register, NI and
       unmapped offsets, PSTRB, every PSLVERR case except the windows refused during a software reset
       (``test_srst_top.py``), W1C against a simultaneous event, counter clear
       against a simultaneous event, long counter runs, commit at the next symbol, at a count, late,
       across the count wrap, refused while pending, shadow writes around the commit slot, software
       reset before and after the tag, ``RESTART`` and its ``ACTION_COUNT``, software reset length and
       restart, tap window with auto increment and refused writes, a tap read right after a tap
       write with and without auto increment, PREADY and the first access after a hard reset.
     - both
     - CI
   * - ``test_counter_saturation``
     - One counter event held for 2^32 + 3 cycles; the counter must read 2^32 - 1.
     - large
     - slow

CI runs ``make test``, which leaves out the tests marked slow, and ``make test-slow`` runs them. You
can run one file with ``pytest -s dv/tests/test_top.py`` to see the progress of every run.

The tests marked gate (``dv/tests/test_gate_top.py``) run outside both targets, under ``make
gate-top``, because they need a synthesized netlist. They run the small build's QPSK case of
``test_qpsk_rates`` on the netlist of ``hd_top`` with the same script and the same checks, and once
more on the RTL. The netlist keeps no internal nets for the testbench to read, so the gate build of
``hd_tb`` (``HD_GATE``) rebuilds the datapath reset from the host bus as the register map defines
it. It drops the stage record, the script steps that watch internal nets (``SLOT``, ``TAG``,
``FLIGHT``, ``TAGSRST``, ``SLOTSRST``), which fail there, and the power record. The RTL run checks
the rebuilt reset against ``o_dp_rst_n`` of the register block in every cycle
(``+check_dp_rebuild``). A rebuild that ends one cycle early, applied to a copy of the testbench,
fails that run at the software reset. The synthesis page gives the netlist, the cell models and the
results.

Acquisition
-----------

The acquisition tests (``dv/tests/test_acq_top.py``) run the sequencer at the top level on the
channels where blind equalization is known to fail, and the carrier tests
(``dv/tests/test_carrier_top.py``) check the frequency detector and the hand-off to the DD detector.
The frequency estimator tests (``dv/tests/test_fe_top.py``) set ``CAR_FE.EN`` and keep every other
register at its reset value unless they say otherwise. They check the frequency word after each load
against the true offset, the DD lock, and the restarts, software reset and idle entry of design
review F1, with every beat compared with the model.
A software reset clears ``STATUS.RUNNING``, and the slot in which a later ``CTRL.START`` takes effect
is known only to a cycle. Each scenario therefore starts the stream with ``ACQ_CTRL.SEQ_EN`` = 0,
writes ``CTRL.START`` after the software reset, and then commits ``SEQ_EN`` = 1. The model turns the
sequencer on at the tagged symbol read from ``COMMIT_DONE``. The host reads ``ACQ_STATUS`` every 2,000
symbols, and the test prints the trace. A test that waits for lock polls ``STATUS`` until both lock flags
are set. The test gives the poll one read for every two cycles of its limit, because a read takes at
least two cycles, so a lock is awaited for the whole limit.

Unless a test says otherwise, the scenarios use 16-QAM at 110 Mbaud and an Es/N0 of 30 dB with these
sequencer settings:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Field
     - Value
   * - ``SEQ_EN``, ``AUTO_RETRY``
     - 1, 1
   * - ``MAX_RESTARTS``, ``METRIC_WIN``, ``LOCK_WINDOWS``, ``LOSS_WINDOWS``
     - 8, 10, 3, 3
   * - ``ACQ_T_SETTLE``, ``ACQ_T_WHITEN``, ``ACQ_T_CMA``, ``ACQ_T_SAG``, ``ACQ_T_DD``, ``ACQ_T_HOLDOFF``
     - 1,000, 1, 20,000, 10,000, 10,000, 1,000 symbols
   * - Other ``ACQ_*`` registers
     - Reset values

The V transmitter has its own randomizer seed, so the two polarizations carry independent data and
the judge below can tell an output that locked on the wrong polarization.

Whitening is skipped (``ACQ_T_WHITEN`` = 1) except in the tone case, because on a channel without a
narrowband interferer the half-symbol-spaced prediction lowers the output power and brings the
butterfly close to singular before CMA starts.

The unit test of the sequencer (``dv/tests/test_acq.py``) drives ``hd_acq`` with recorded symbol
streams and compares the outputs of every slot with the model, including the CMA step and the
carrier gain set. These cases cover the loop schedule and the scaled thresholds:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Stimulus and check
   * - ``test_schedule_bit_exact``
     - 256-QAM points at an MSE near 3,600 with ``GEAR_EN`` and ``CAR_SCHED`` set, both builds. Every
       gear is taken in CMA, the sets PULL, LOW and TRACK all occur, and HOST follows a commit of
       ``CAR_SCHED`` = 0 in LOCKED
   * - ``test_thresholds_follow_order``
     - 4096-QAM with the reset thresholds. An MSE near 450 locks and one near 1,250 ends the lock,
       and with QPSK committed before the rise the lock is kept
   * - ``test_threshold_scale_matches_package``
     - The per-order scale ``ACQ_MSE_SCALE`` of ``hd_pkg`` equals the model's

Misconverged lock
~~~~~~~~~~~~~~~~~

A lock is false when it is declared on a misconverged equalizer. ``hd_model.judge`` decides this in
two ways:

* From a tap snapshot and the known channel. The combined response of the channel (transmit pulse,
  echoes and cross-polar coupling) and the taps is formed at symbol spacing for 32 sampling phases
  over a symbol, and the most open one is kept, so a closed verdict never depends on the timing
  estimate. The eye of an output is open when its largest cursor comes from its own polarization and
  the power of all other cursors, crosstalk included, is below it by at least the ratio at which the
  symbol error rate of the order, with the interference taken as Gaussian, equals the judge rate.
* From the beats. The LLR signs of every beat with the lock flag set give the decisions. They are
  aligned with the transmitted symbols of their own polarization by cross-correlation, which also
  resolves the quarter-turn ambiguity, and compared in windows of 2,048 beats. The last window of a
  stretch ends with the stretch, so its tail is judged too. A window whose decision error rate is
  above the judge rate counts as a false lock. A stretch shorter than a window is aligned together
  with the beats before it, up to 256 beats in all, and judged whole. It counts as false when its
  errors exceed both the judge rate and the count that a correct lock, erring at a third of the judge
  rate, exceeds with a probability of 10^-4. At a judge rate of 0.01, a stretch of 64 beats may hold
  3 errors. Symbols that the transmitter sent at another order are left out of the alignment and
  count as errors, so a run with an order switch is judged one order at a time.

The acquisition, decision-feedback, idle and power tests judge their locked beats for a false lock at
these rates, because most of those beats lie beyond the stretch that the model runs, and the decision
judge alone passes a lock on the wrong polarization (see `Decision judge`_). The judge rate is 0.01 for QPSK and 16-QAM, 0.1 for
64-QAM and 0.5 for 256-QAM. The higher rates
leave room for the decision errors of a correct lock at 30 dB Es/N0, where the bit-true chain
reaches an MSE of about 0.5 % of the symbol energy (23 dB), which gives 256-QAM a symbol error rate
near 0.25. A misconverged equalizer stays above 0.8. The dense orders are judged at 40 and 42 dB
Es/N0, 1024-QAM at 0.15 and 4096-QAM at 0.5, which ``test_acq_order_switch_in_tracking`` uses. The
tone case uses 0.1 at 16-QAM, because the
notch that removes the tone also removes part of the signal spectrum and leaves an MSE of 2.3 to 2.9 %
of the symbol energy (acquisition sequencer, section Centre gain), which gives a correct lock up to
about 1.3 % decision errors.

The transmitter model writes every symbol it sends (``tx_h.txt``, ``tx_v.txt``), so both checks
need no knowledge of the RTL.

Scenarios
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Stimulus
     - Pass rule
   * - ``test_scenario_stimulus``
     - PN reset period 63, a missing tributary on H, two idle tributaries of period 15 on V, a switch
       to independent data, and a 20 dB fade of 500 symbols
     - The recorded symbols show each feature and the input power drops by 20 +- 1 dB in the fade
   * - ``test_acq_iid_lock``
     - Independent data, flat channel, at 110 Mbaud and at 60 Mbaud (exactly eight samples per
       symbol, an integer resampling ratio)
     - Both polarizations lock within 16,000 symbols, no false lock, beats bit-exact with the model
       for the first 12,000 symbols
   * - ``test_acq_misconvergence_then_iid``
     - PN reset randomizer of period 63, 255 or 256 symbols, idle tributaries (Q bits from a
       randomizer of period 15) or missing tributaries (two label bits fixed at 0), then independent
       data from transmitter symbol 30,000 (slow). The CI run switches at symbol 15,000 with
       ``METRIC_WIN`` 9 and every state timer halved
     - No false lock, both polarizations lock within 200,000 symbols after the data turns
       independent, beats bit-exact for the first 12,000 symbols
   * - ``test_acq_cw_tone``
     - Independent data with a CW tone 10 dB above the signal at 0.21 times the symbol rate,
       whitening for 8,000 symbols (slow), ``ACQ_MSE_LOCK`` 0x28F5C (4 %) and ``ACQ_MSE_LOSS``
       0x33333 (5 %), above the MSE that the notch leaves. The CI run whitens for 4,000 symbols with
       ``METRIC_WIN`` 9 and every other state timer halved as well
     - No false lock at the judge rate of 0.1, both polarizations lock within 200,000 symbols,
       beats bit-exact for the first 12,000 symbols
   * - ``test_acq_both_outputs_on_one_polarization``
     - Polarizations rotated by 42 degrees and the weak one sent 6 dB down (gain 0.5), once with
       H strong and once with V strong. Both receiver ports then carry mostly the strong
       polarization, so CMA from a centre spike pulls both outputs onto it. ``EQ_CTRL.INIT_MODE``
       is committed as INIT_AUTO
     - Before the first restart for a singular butterfly both outputs carry the strong
       polarization (normalized correlation above 0.9 in the bit-true chain). Both lock after the
       restart with no false lock, so each output is on its own polarization. Beats bit-exact for
       the whole run
   * - ``test_acq_qpsk_both_outputs_on_one_polarization``
     - The H case above at QPSK, where the ring detector is off and only the determinant detector
       can stop a lock on the misconverged eye
     - As above, with the QPSK judge rate
   * - ``test_acq_echo_beyond_span``
     - Echo of -6 dB at 40 symbols, beyond the 32-symbol span, two restarts allowed, run for the
       verdict bound plus 4,000 symbols
     - No lock is declared. ``IRQ_STATUS.ACQ_FAIL`` is set, HOLDOFF is read within the verdict bound
       plus 1,000 symbols (the state is read every 500 symbols) and only after two restarts, and a new
       attempt follows the hold-off
   * - ``test_acq_deep_fade_loss_and_reacquisition``
     - Lock, then a 25 dB flat fade of 12,000 symbols
     - Lock before the fade, loss within LOSS_WINDOWS + 2 windows of its start, lock again after it, no
       false lock outside the stretch from 200 symbols before the fade to 200 symbols after the
       declared loss
   * - ``test_acq_order_switch_in_tracking``
     - Lock at 4096-QAM and 42 dB with lock and loss thresholds of 600 and 900 (``ACQ_MSE_LOCK``
       39,401 and ``ACQ_MSE_LOSS`` 59,101), then an order
       change to QPSK committed at the count of the last beat plus 3,000, with the transmitter
       switched about 1,000 symbols earlier. The same from 64-QAM at 33 dB with the reset thresholds
     - The first QPSK beat has exactly the target count, the lock flag stays set from 1,000 symbols
       after the commit is written, the counts run on with no symbol lost or repeated, and neither
       lock is false
   * - ``test_acq_resets_under_traffic``
     - Random taps, lock, software reset in mid-traffic, ``CTRL.START`` again, lock again, hard reset
       in mid-traffic, each reset followed by an APB access in the first cycle after it
     - Lock before each reset with no false lock, ``ACQ_STATUS`` shows IDLE or SETTLE after the
       software reset, and after the hard reset the sequencer is off (``ACQ_STATUS.STATE`` 0, no
       lock)
   * - ``test_acq_fail_holdoff_and_retry``
     - No signal for 30,000 symbols, then independent data, two restarts allowed, ``ACQ_T_CMA`` and
       ``ACQ_T_SAG`` 3,000, ``ACQ_T_DD`` 5,000 and hold-off 2,000 symbols, lock awaited for 200,000
       symbols (slow). The CI run sends no signal for 15,000 symbols, sets ``METRIC_WIN`` to 9, halves
       every state timer, reads the state every 500 symbols and awaits lock for 60,000 symbols
     - ``HOLDOFF`` is reached and left again, ``IRQ_STATUS.ACQ_FAIL`` is set, the final lock is not
       false

Carrier tests
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Stimulus
     - Pass rule
   * - ``test_fd_pull_in_cma_then_dd``, ``test_fd_pull_in_cma_then_dd_6m``,
       ``test_fd_pull_in_cma_then_dd_6m_full``
     - 16-QAM, 30 dB, carrier offset of +1 % and -1 % of the symbol rate at 110 and 6 Mbaud, CMA
       with the frequency detector (span 8, ring tolerance 128, ``kf`` 1/4, ``kp`` 2, ``ki``
       13/512), then ``kf`` 1/128 for 600 symbols, then DD with the DD detector, each by a commit.
       The pull-in and DD stretches last 8,000 and 3,000 symbols at 110 Mbaud. At 6 Mbaud they last
       3,000 and 1,500 symbols in CI and 6,000 and 3,000 symbols in the slow case.
     - ``CAR_FREQ`` within 5 % of the offset at the hand-off, DD MER above 20 dB after it, beats
       bit-exact with the model through both commits
   * - ``test_fd_bit_exact_256qam``
     - 256-QAM, 30 dB, 110 Mbaud, a 1 % carrier offset on a flat and on a two-ray channel, CMA with
       the frequency detector from the start, the CMA step written by the host, 4,000 symbols
     - Every beat bit-exact with the model. The pull-in figure is judged by
       ``test_fd_pull_in_256qam`` on the same runs
   * - ``test_front_top.py``
     - 64-QAM at 110 Mbaud and 30 dB with a small carrier offset, each DC, IQ and AGC field of the
       front end committed in mid-stream, 400 symbols apart (the AGC group on the small build too)
     - Every beat bit-exact with the model, which applies each field at the committed sample
   * - ``test_phase_noise_linewidth_in_model``
     - Bit-true carrier loop, 4096-QAM, 42 dB, Wiener phase noise at the linewidth and loop gains
       that the carrier recovery description gives (22 Hz at 110 Mbaud)
     - MER of at least 39 dB, and below 39 dB at four times the linewidth, worst of four seeds
   * - ``test_phase_noise_top``
     - The same at the top level with matched-filter taps
     - MER of at least 39 dB, beats bit-exact with the model

Target runs
~~~~~~~~~~~

``make target-acq`` measures the acquisition target: 256-QAM, 110 Mbaud, 30 dB, a carrier offset
drawn up to 1 % of the symbol rate, and 40 seeds that each draw a two-ray echo 1 to 10 symbols
late at -6 to -1 dB with a random phase, plus the nonminimum-phase echo 1 dB above the direct path.
Pass is a DD lock within 60,000 symbols in at least 38 of 40 seeds. All 41 channels run in one pass,
spread over parallel processes. For every channel it prints the linear MMSE bound, the bound with
the decision-feedback section fed the transmitted symbols and the first locked symbol of each
polarization, and it ends with a table by echo delay and level, the count against 38 of 40, the
misses with their two bounds and the run time. A run that leaves out a seed or the nonminimum-phase
echo does not pass. The run sets the lock and loss thresholds to 12,000 and 16,000 at 256-QAM (``ACQ_MSE_LOCK`` 48,615 and
``ACQ_MSE_LOSS`` 64,819), below 16,448 (2^22/(M - 1)), because a point spread evenly over a grid cell
already has an MSE of 1/(M - 1) of the symbol energy (0.39 % at 256-QAM). The hand-off threshold is
24,576 (``ACQ_MSE_DD`` 99,562), above the MSE that SAG leaves at 256-QAM. Fixed matched taps settle near
7,200 on a clean channel at 30 dB, so a lower threshold could never be met.

``make target-robust`` runs 40 seeds for each misconvergence case at 16-QAM, 110 Mbaud and 30 dB on
a flat channel. The PN reset cases (periods 63, 255 and 256) send periodic data for 30,000 symbols
and then independent data, and the tone case sends independent data with a CW tone 10 dB above the
signal throughout. A case passes with at most one false lock in 40 seeds and a correct lock within
200,000 symbols after the data turns independent.

Both targets run the bit-true model for the 40 seeds. ``test_acq_target_top.py`` shows seeds 0 and 3
of the acquisition target on the RTL with the target's echo, offset and register settings: every beat
of the first 20,000 symbols of both polarizations matches the model, through SETTLE, WHITEN, CMA and
SAG. The robustness cases are shown on the RTL by the PN and tone scenarios above, which use the same
stimulus.

Decision feedback
-----------------

The top-level tests of the decision-feedback section are in ``dv/tests/test_dfe_top.py``. Each one
compares every beat that it checks bit for bit with ``hd_model.chain.run``, which steps the section
one symbol at a time with the equalizer, carrier, slicer, adaptation and sequencer. Feedback taps
written through the tap window reach the model as ``dfe_taps`` actions. Unless the table says
otherwise, the runs use 110 Mbaud and the large build.

With the section SOFT or HARD, the adaptation and the sequencer in these runs take the source of
the CMA term, the section output turned back by the carrier phase. The unit test
``test_carrier.py::test_carrier_cma_source`` compares that source with ``chain.section_cma_input``
of the model over 1,200 symbols in both builds, with ``EQ_CTRL.CMA_Y`` at 0 and 1, a phase that
turns through every quadrant and a burst of full-scale inputs that clamps the turned-back value.

Where a test judges decisions, it passes the LLR signs and the slicer input of the model through the
decision judge (see `Decision judge`_).

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Stimulus
     - Pass rule
   * - ``test_fixed_feedback_two_ray``
     - Fixed matched taps in ``EQ_HOLD`` with the carrier loop open, feedback taps equal to the
       echo gain written before the start, HARD feedback for ``EQ_HOLD`` symbols, 4,000 symbols.
       16-QAM at 30 dB with an echo 4 symbols late at -6 dB, and 256-QAM at 40 dB with an echo
       3 symbols late at -10 dB
     - Beats bit-exact, model MER over the second half at least 6 dB above the same model
       with the section off, feedback taps read back unchanged, decisions from count 1,000 pass
       the decision judge
   * - ``test_small_build_256qam_two_ray``
     - The 256-QAM case above on the small build
     - As above
   * - ``test_feedback_tap_window``
     - Random feedback taps written before the start and read back, a second random set over the
       full 18-bit range written and read back in OFF mode, one tap of V read alone through
       ``TAP_ADDR.PATH`` 5, then HARD committed at a count
     - Both sets read back exactly, the V tap from its own path, beats bit-exact before and after
       the switch to HARD
   * - ``test_resets_with_feedback_taps``
     - QPSK, random feedback taps, HARD in ``EQ_HOLD``, random TREADY on H, a software reset and
       later a hard reset in mid-traffic
     - Feedback taps read back unchanged after both resets, beats bit-exact in all three stretches,
       the last one on the reset values
   * - ``test_snapshot_with_feedback``
     - 16-QAM, echo 4 symbols late at -6 dB, feedback taps at half the echo gain, DD with HARD
       feedback committed at count 200, snapshot at about count 300
     - Snapshot words equal the model's equalizer and feedback taps of the held slot, no update in
       the hold, the feedback taps moved before the snapshot, beats bit-exact
   * - ``test_snapshot_in_locked``
     - The same channel under the sequencer, HARD feedback in DD and tracking, snapshot 1,000
       symbols after both lock flags are set
     - Snapshot taken in LOCKED with the section in HARD and its taps adapted away from zero,
       snapshot words equal the model's, beats bit-exact for the whole run, decisions from the
       later lock on passing the decision judge
   * - ``test_reset_values_256qam``
     - 256-QAM at 30 dB, carrier offset +1 % of the symbol rate, an echo 8 symbols late at -1 dB or
       the nonminimum-phase echo 3 symbols late at +1 dB. Only ``ORDER`` and the data of both tap
       stores are written before the start. After ``CTRL.START`` the host only reads. 20,000
       symbols, and 60,000 in ``test_reset_values_256qam_full`` (slow)
     - Beats bit-exact for the whole run. Every polarization that locks has no false lock window, its
       locked decisions pass the decision judge from its first locked beat on, and then both must
       have locked. Expected to fail while the reset values do not acquire at 256-QAM
   * - ``test_echo_8_symbols_256qam_locks``
     - The echo 8 symbols late with the settings of the acquisition target and the blind schedule
       of the section (SOFT in CMA, HARD in SAG, DD and tracking, guard at ``WIN`` 10 and ``TRIP``
       8) written before the start, and ``SEQ_EN`` committed after it, 30,000 symbols
     - The first 12,000 symbols bit-exact, no locked window above 1 % decision errors, DD lock
       declared on both polarizations. Expected to fail (no lock within the run)
   * - ``test_guard_trip_in_locked``
     - 16-QAM, echo 3 symbols late at -10 dB, HARD feedback in DD and tracking, guard at ``WIN`` 6,
       ``TRIP`` 4 and ``DWELL`` 1,000, SOFT fallback, a surge of the signal by 4 dB for 400 symbols
       in LOCKED
     - Guard counter raised and ``IRQ_STATUS.GUARD`` set, no guard in fallback at the end, LOCKED
       held with no restart, decisions from 3,000 symbols after the surge passing the decision
       judge, beats bit-exact. Expected to fail (lock lost after the surge)
   * - ``test_guard_trip_256qam_in_locked``
     - The same at 33 dB with the guard at ``WIN`` 10 and ``TRIP`` 8, the order switched to 256-QAM
       after lock (lock and loss thresholds 12,000 and 16,000 at 256-QAM) and the surge well after the
       switch
     - As above at 256-QAM, the order changing at exactly the committed count. Expected to fail
       (trips in normal tracking, lock lost after the surge)
   * - ``test_guard_held_loses_lock``, ``test_guard_held_loses_lock_and_reacquires``
     - 16-QAM, guard at ``LOSS`` 2 and ``DWELL`` 256, ``ACQ_MSE_LOSS`` at its largest value so that
       only the guard can end the lock, a fade of 25 dB for 3,000 symbols in LOCKED. The run ends
       7,000 symbols after the fade, or 41,000 in the slow case
     - At least two trips per polarization, ``IRQ_STATUS.GUARD`` set, decisions from the later lock
       to the fade passing the decision judge, the lock flag dropped inside the fade after a loss
       request in the model, beats bit-exact. The slow case also needs both locks set again at the
       end with no false lock
   * - ``test_order_switch_with_feedback``
     - QPSK at 42 dB, echo 5 symbols late at -14 dB, HARD feedback in DD and tracking. After lock,
       4096-QAM and then QPSK are committed at a count, the transmitter following each time
       (``up_and_down``), and in ``round_trip`` a third switch back to 4096-QAM
     - Beats bit-exact, QPSK decisions from the later lock to the first switch passing the decision
       judge, no symbol lost or repeated, the order changing at exactly each committed count, lock
       held, ``b[5]`` at least half the echo gain at every later switch and at the end, and the
       decisions of every QPSK stretch after a switch passing the judge. Both cases are expected to
       fail (lock lost at 4096-QAM)

Power
-----

The power tests run the block inside ``hd_power_tb``, a wrapper around ``hd_tb`` that adds what the
checks of power control need. It reports every change of the trim mask and every sequencer restart
with its slot count, reports the unit enables seen high in every idle period, can change the channel
model in mid-run (``+rain=``), and opens the VCD windows of the power targets. The host script, the
records and the invariants are those of ``hd_tb``. The tests are in ``dv/tests/test_pwr_top.py``,
and they use 16-QAM at 110 Mbaud and 30 dB with the sequencer settings of the acquisition scenarios
unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Stimulus
     - Pass rule
   * - ``test_rain_fade_restores_cross_banks``
     - Cross-polar coupling -45 dB, ``TRIM_EN`` 1, ``TRIM_THRESH`` 0x20, ``RELEASE_MSE`` 0x8000
       (0.78 % of the symbol energy), ``PROBE_INTERVAL`` 0xFFFFFF, ``RETRIM_WINDOWS`` 4,
       ``ACQ_MSE_LOSS`` 0x28F5C (4 %), tracking step 2^-11 and MER windows of 1,024 symbols. 2,000
       cycles after every bank of both cross paths is trimmed in tracking, the coupling steps to
       -20 dB and an echo of -20 dB arrives 26 samples (12 half-symbol taps) late
     - The banks 12 taps either side of the reference tap are trimmed on both direct paths at the
       step. Every bank restored within 2,176 symbols of the step (two windows and two decision
       intervals). No restart and no cleared lock flag from the first lock on, no LOSS interrupt,
       ``ACQ_STATUS`` in LOCKED at every read. MER of each polarization more than 3 dB lower after
       the step, and at the end within 1 dB of its value before the step. Beats bit-exact with the
       model up to the first trim decision
   * - ``test_idle_stops_every_clock_and_relocks``
     - Lock, sinks held for 400 symbols, ``CTRL.IDLE`` set, sinks released inside idle mode, idle
       mode left after 4,500 cycles, lock again
     - Every unit enable (front end, timing, equalizer, adaptation, carrier, slicer, sequencer,
       monitor, output write side) low from the second cycle of the idle period to its end. At
       least 100 beats per polarization delivered inside idle mode, counts without loss or repeat
       through it. ``ACQ_STATUS`` LOCKED before idle mode, DD inside it (the step after the
       request leaves LOCKED) and 500 symbols after the exit. The lock flag clear on every beat
       after the exit until at least three metric windows (3,072 symbols) later, then set again.
       Beats delivered before the idle request bit-exact. The locked beats of every stretch of at
       least 64 beats, each aligned on its own, number at least 1,000 per polarization with decision
       errors below the judge rate
   * - ``test_mon_top.py::test_idle_with_offered_beat``
     - Idle entry with a beat on offer and TREADY high, low and random (design review R4)
     - No beat lost, repeated or changed, no gap flag across idle mode

The model has no trimming, so the rain-fade test compares beats with the model only up to the first
trim decision and checks the rules of the power section of the datapath description after it. The
idle test compares only the beats delivered before the idle request.

Power targets
~~~~~~~~~~~~~

``scripts/power.py`` measures the power targets on the large build. It elaborates the block with
Yosys (``read_slang``, ``proc``) and takes from the netlist every flop bit (each ``$dff`` and the
small arrays that the netlist keeps as memories, but not the RAM behind ``hd_ram_sp``, which maps to
macros) and the clock gate of each. It then builds ``hd_power_tb`` with a Verilator configuration
that traces only the names that carry flop bits, the latched gate enables and the idle controls.
The four toggle runs take about 15 minutes on a built testbench, the three enable runs about seven
minutes together and the gating run about two.

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Target
     - Run
     - Figure and limit
   * - ``power-toggle``
     - 16-QAM at 110 Mbaud and 30 dB with the sequencer, -20 dB cross-polar coupling, on a flat
       channel and on a two-ray channel (-6 dB at 3 symbols). The CMA run holds the sequencer in
       CMA (``ACQ_DISP_OPEN`` 0, ``ACQ_T_CMA`` 0xFFFFFF). The tracking run locks, commits
       ``DECIM_M1`` 7 with ``TRIM_EN`` 1 and waits 4,096 symbols. Each window is 20,000 symbols
     - Flop toggles per symbol in tracking over those in CMA, at most 35 %. A run fails if more
       than 1 % of its window falls outside its phase
   * - ``power-enable``
     - Three runs of 2,000 symbols at 28 Mbaud: QPSK with fixed taps and the sequencer off (its
       metrics run), and the flat channel of the toggle runs with the sequencer held in CMA and in
       tracking at decimation 8 with trimming. The unit gate of ``hd_timing`` (NCO, divider, loop
       filter and input delay line) runs at the sample rate and is left out
     - Flop-weighted mean of the clock-gate enables of ``hd_timing`` (interpolator), ``hd_feq``,
       ``hd_adapt``, ``hd_carrier``, ``hd_slicer``, ``hd_acq``, ``hd_mon`` and ``hd_out``, at
       most 30 %
   * - ``power-gating``
     - QPSK at 110 Mbaud, three idle periods of 3,000 cycles
     - No register of ``hd_front``, ``hd_timing``, ``hd_feq``, ``hd_adapt``, ``hd_carrier``,
       ``hd_slicer``, ``hd_acq`` or ``hd_mon`` (without its host read path) changes while its
       enable is low, each of them changes while running, and the last register change of a
       symbol-rate unit after the source closes comes before the edge at which ``en_feq`` falls

The toggle VCD of a 20,000-symbol window of the large build is far too large to keep, so the
simulation writes it into a named pipe and ``scripts/vcd_toggles.c`` counts the bit toggles of
every traced name while the wrapper's ``window`` signal is high. The script then sums the toggles
of the flop bits per unit and reports how many flop bits the VCD carried. Verilator ignores
``$dumpoff``, so the enable and gating figures also count only inside the window or the idle
periods that the VCD itself marks. The front end and the timing unit are judged by their own
enables, which fall one cycle after ``en_feq`` and rise one cycle before it.

The toggle runs set ``TRIM_THRESH`` to 0x20 and ``RELEASE_MSE`` to 0x8000. At the reset values
(0x100 and 0x147AE) the first pass trims each direct path down to its reference bank, and the
tracking run on the flat channel lost lock.

Results
~~~~~~~

These results are from the large build with the decision-feedback section and the trimming rule
with hysteresis and the trial of each cut, at the reset values of ``TRIM_PACE`` and
``RESTORE_THRESH``.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Target
     - Result
     - Limit
   * - ``power-toggle``, flat
     - 24,171 toggles per symbol in tracking against 53,553 in CMA, 45.1 %. 50 of 64 banks are
       trimmed at count 10,272, before the window, and none is restored or taken back in it
       (``TRIM_MASK`` f83f, fe7f, fe7f, f83f)
     - 35 %, missed
   * - ``power-toggle``, two-ray
     - 32,550 against 53,629, 60.7 %. 42 banks are trimmed at count 16,416 (e01f, fe7f, fc7f,
       803f), and the trial takes the cut back at count 18,464 because the MSE of one polarization
       rose by more than 1/8, so no bank is trimmed in the window
     - 35 %, missed
   * - ``power-enable``
     - 7.7 % of cycles with fixed taps, 16.3 % in CMA and 8.7 % in tracking, flop-weighted over the
       clock gates
     - 30 %, met
   * - ``power-gating``
     - No register changed in the nine units during three idle periods. The last register change
       of a symbol-rate unit comes 47 cycles after the close (``valid_r`` of ``hd_slicer``), 17
       cycles before the enables fall
     - none may change, and the last change before the enables fall

Every one of the 98,772 flop bits was in the toggle VCDs. Toggles per symbol by unit:

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 18 18 18

   * - Unit
     - Flop bits
     - Flat, CMA
     - Flat, tracking
     - Two-ray, CMA
     - Two-ray, tracking
   * - ``hd_adapt``
     - 35,608
     - 23,800
     - 1,405
     - 23,725
     - 2,972
   * - ``hd_feq``
     - 12,524
     - 13,418
     - 6,551
     - 13,516
     - 13,258
   * - ``hd_timing``
     - 5,494
     - 4,804
     - 4,811
     - 4,777
     - 4,779
   * - ``hd_front`` (two)
     - 3,510
     - 4,332
     - 4,338
     - 4,388
     - 4,371
   * - ``hd_acq``
     - 8,717
     - 3,080
     - 3,029
     - 3,082
     - 3,065
   * - ``hd_slicer``
     - 3,926
     - 1,802
     - 1,735
     - 1,812
     - 1,786
   * - ``hd_carrier``
     - 6,964
     - 1,584
     - 1,588
     - 1,592
     - 1,593
   * - ``hd_dfe``
     - 13,772
     - 375
     - 378
     - 375
     - 376
   * - ``hd_mon``, ``hd_out`` (two), ``hd_regs``, ``hd_pwr``
     - 8,257
     - 358
     - 335
     - 362
     - 349

The units other than the filter and the update engine run once per symbol in both modes and make
16,215 toggles per symbol in flat tracking, 30.3 % of CMA on their own. Trimming and decimation
cannot lower that floor, and the filter keeps 48.8 % of its CMA toggles with 14 banks on in flat
tracking, so the target needs fewer toggles in those units in tracking. On the two-ray channel no
bank is trimmed in the window, and the filter keeps 98.1 %.

Register block test
-------------------

``hd_regs_tb`` drives the non-APB inputs of ``hd_regs`` as a small environment: slot starts with
their counts, the tag-done pulse, the status inputs and the saturation events. A small tap store
answers the tap window one cycle after the address, as ``hd_adapt`` does. The expected values come
from the register map and the commit, reset and conflict rules of the host interface description. A
script step can be placed in a given cycle of the next transfer, so a hardware event can meet the
access phase exactly. The test also checks every software reset length, the slot counts at which
restarts are issued and the wait states of every transfer.

The counter saturation at 2^32 - 1 cannot be reached by a write, because a write clears the counter.
The default selection checks exact counting over 100,000 events and the clear rules, and the slow
test holds one event for 2^32 + 3 cycles.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Covered by
   * - Every order code, both builds
     - ``test_every_order``
   * - Symbol rates 6, 28, 110 Mbaud and +-200 ppm
     - ``test_qpsk_rates``
   * - Overflow with gap flag, TREADY random, bursty and held low
     - ``test_backpressure_order_change``, ``test_long_stall_*``
   * - Commit at a count, late commit, commit across the count wrap
     - ``test_backpressure_order_change``, ``test_regs``
   * - Software reset in every cycle of a tag's flight
     - ``test_srst_in_commit_flight`` (cycles 2 and later), ``test_regs`` (cycles 0, 1 and 7)
   * - Software reset between slots, with an offered beat, in mid-traffic
     - ``test_srst_between_slots_6mbaud``, ``test_srst_with_offered_beat``, ``test_resets_mid_traffic``
   * - Hard reset in mid-traffic, access in the first cycle after each reset
     - ``test_resets_mid_traffic``, ``test_regs``
   * - Restart modes through the tap window
     - ``test_singular_restart_auto``

Coverage
--------

``make test`` builds every testbench with Verilator line and branch coverage (``--coverage-line``)
and covergroups (``--coverage-user``), and every simulation run writes its own data file into
``build/coverage/``, named after its testbench folder. The recipe clears that folder first, so the
data always belong to one run of the suite. ``dv/coverage.vlt`` turns line coverage off for the
testbench files, so only the RTL under ``rtl/`` is counted. ``make coverage`` then merges the files
of both builds and of every unit testbench with ``verilator_coverage`` and prints the line and
branch coverage of each RTL file, the total and every cover bin. It runs no simulation itself, so
you must run ``make test`` first. If you run single tests with ``HD_COVERAGE=1`` set, their data
files are added to the folder. The mutant runs always build without coverage.

``make coverage`` fails when:

* the folder holds no data file, or a file is empty or has a line that is not a coverage point,
* ``verilator_coverage`` fails,
* the total line or branch coverage of the RTL is under 90 %,
* a cover bin was never hit and is not excluded, or a covergroup has no data at all,
* an exclusion matches no line or more than one, matches a line without coverage points, or
  names points that the runs hit.

Branch coverage counts both arms of every ``if``, ``case`` item and conditional operator. The
uncovered lines and branches are written to ``build/coverage_report/missed.txt``.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage_exclusions.tsv``, one a line, with the RTL file, a text
that exactly one line of the file contains and the reason. When that line opens a ``begin``, the
exclusion covers the block up to its ``end``. A cover bin is excluded with ``bin`` in place of the
file name. The text is matched rather than a line number, so an edit that moves the line keeps the
exclusion, and an edit that removes it fails the target. Only points that were not hit are
excluded.

Verilator 5.052 never counts a block of a function that ends in ``return``: its line point and its
branch stay at 0 when the block is taken. A function of that shape is therefore excluded only where
a test shows the path taken, and a function written with one ``return`` at its end is counted
normally.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reason
   * - ``default`` of ``hd_sincos_rom`` and ``hd_mon_log_rom``
     - The case lists every address
   * - ``default`` state of ``hd_acq_seq``
     - The state register holds only the eight encodings of ``acq_state_e`` after reset
   * - ``default`` product store of ``hd_acq_cmp``
     - The operation counter stops after ``OP_GP1``, so a valid product always carries a listed
       operation
   * - Centre gains 3 and 2 in ``gain_of`` of ``hd_acq_cmp``
     - Not counted by the tool (see above). ``test_acq.py::test_centre_gain`` checks both gains
       against the model

The two tables are about 1,150 of the line points, and the datapath reaches only the addresses
that its signals pass through. ``test_cover_tables.py`` therefore reads all 1,024 and 128 entries
in a small testbench and compares them with ``hd_model.carrier.TABLE`` and
``hd_model.mon.LOG_TABLE``. Because the tables weigh so much in the line total, you should read the
per-file figures as well.

Cover point groups
~~~~~~~~~~~~~~~~~~

The cover points of the table above are covergroups in three testbench files. Each is bound into
the module that it observes, and only in coverage builds, so no testbench or RTL file changes for
them. The files that observe ``hd_regs`` and ``hd_adapt`` are also bound into the unit testbenches
of those modules, so ``test_regs`` and ``test_adapt`` count too. ``get_coverage()`` returns 0 in
Verilator, so the bins are read from the data files.

Every bind is compiled with ``default_nettype none``. A signal name in a bind that the target
module does not declare would otherwise become an implicit net, and the testbench builds turn the
warning off. After ``hd_regs`` was split into submodules, ``cg_commit``, ``cg_srst_flight`` and
``cg_first_access`` watched such nets for this reason and missed cases that the tests reach.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Covergroup
     - File, bound into
     - Bins
   * - ``cg_order``
     - ``dv/tb/hd_cover.sv``, ``hd_tb``
     - TUSER order code of the beats, 0 to 5 in the large build and 0 to 4 in the small one
   * - ``cg_rate``
     - ``hd_cover.sv``
     - Symbol rate 6, 28 and 110 Mbaud, and clock offset -200 and +200 ppm, of the channel model
       at the 1,000th beat of a run
   * - ``cg_ready``, ``cg_gap``
     - ``hd_cover.sv``
     - TREADY random and bursty while beats are accepted. A gap beat after drops under random,
       bursty and held-low TREADY, taken from the sink pattern at the first drop of the run that
       the gap beat ends. Drops go on for a few cycles after the pattern changes while the buffer
       is full, so a later drop would name the pattern that followed
   * - ``cg_srst``, ``cg_hard_reset``
     - ``hd_cover.sv``
     - Software reset between slots (slots at least 16 cycles apart, none in the request cycle),
       with a beat offered and more than one symbol buffered, and in mid-traffic (a beat in the
       last 64 cycles). Hard reset in mid-traffic
   * - ``cg_commit``
     - ``dv/tb/hd_cover_regs.sv``, ``hd_regs``
     - Commit at the next symbol, at a count, late, and at a count that the slot count reaches
       after wrapping
   * - ``cg_srst_flight``
     - ``hd_cover_regs.sv``
     - Software reset request in each cycle 0 to 45 of a tag's flight, counted from the slot start
       that applies the commit (46 cycles at 110 Mbaud in the large build, as
       ``test_srst_in_commit_flight`` measures)
   * - ``cg_first_access``
     - ``hd_cover_regs.sv``
     - APB access in the first cycle after a hard reset and after a software reset
   * - ``cg_restart``
     - ``dv/tb/hd_cover_adapt.sv``, ``hd_adapt``
     - Restart with each of ``INIT_CENTER``, ``INIT_KEEP_H``, ``INIT_KEEP_V`` and ``INIT_AUTO``

Measured coverage
~~~~~~~~~~~~~~~~~

The coverage flow has not yet been measured on a whole ``make test``. The figures below are those
that ``make coverage`` printed for the runs that completed on a shared machine, where the
testbench builds waited for memory: 124 runs of the unit testbenches of ``hd_acq``,
``hd_carrier``, ``hd_front``, ``hd_out``, ``hd_pwr``, ``hd_regs``, ``hd_slicer``, ``hd_timing`` and
the two tables, from ``test_acq.py``, ``test_cover_acq.py``, ``test_carrier.py``,
``test_front.py``, ``test_out.py``, ``test_pwr.py``, ``test_regs.py``, ``test_slicer.py``,
``test_timing.py`` and ``test_cover_tables.py``, some of them only in part. ``make coverage``
failed on them, because 14 RTL files (``hd_top``, ``hd_adapt`` and its seven submodules,
``hd_feq`` and its two submodules, ``hd_mon`` and ``hd_mon_mer``) and seven covergroups had no
data, and 33 bins of ``cg_srst_flight`` were not hit.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``make coverage``
     - Lines
     - Branches
   * - Total of the 35 files with data
     - 3,839 of 3,961, 96.9 %
     - 2,331 of 2,354, 99.0 %
   * - Limit on the total over every RTL file
     - 90 %
     - 90 %
   * - Files with the lowest line coverage
     - ``hd_regs_sat`` 62.5 %, ``hd_regs_shadow`` 79.9 %, ``hd_timing_loop`` 85.4 %
     -

The register and gap covergroups were measured apart from the run above, with ``HD_COVERAGE=1``
on ``test_regs.py`` (both builds) and on ``test_srst_in_commit_flight``,
``test_backpressure_order_change``, ``test_resets_mid_traffic`` and ``test_long_stall_reduced``,
then read with ``scripts/coverage.py``. The tag flight was 38 cycles before the decision-feedback
section joined the chain and is 46 cycles with it. ``test_srst_in_commit_flight`` reads
``TAG_FLIGHT`` from ``hd_cover_regs`` and fails when the flight it measures is longer, because the
cycles past the bins would otherwise go uncounted. The table gives the runs with the section.
``test_srst_in_commit_flight`` was run again with ``TAG_FLIGHT`` = 46 and hit cycles 2 to 45, and
``test_regs.py`` was not run again with that value.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Covergroup
     - Bins hit
     - Hit by
   * - ``cg_commit``
     - 4 of 4
     - ``test_regs`` (all four), ``test_backpressure_order_change`` (at a count)
   * - ``cg_first_access``
     - 2 of 2
     - ``test_regs`` (both), ``test_resets_mid_traffic`` (both)
   * - ``cg_srst_flight``
     - 46 of 46
     - ``test_regs`` (cycles 0, 1 and 7), ``test_srst_in_commit_flight`` (cycles 2 to 45)
   * - ``cg_gap``
     - 3 of 3
     - ``test_backpressure_order_change`` (random and bursty), ``test_long_stall_reduced`` (held)

``test_cover_acq.py`` adds the sequencer settings at the edges of their fields, bit-exact against
the model: a ``METRIC_WIN`` below its minimum in both builds, ``ACQ_T_SETTLE`` and ``ACQ_T_WHITEN``
of 0, and an order code of 7.

Cost
~~~~

The test scenario ``random`` of ``hd_out_tb`` (the case of ``test_out.py::test_random``) took
293 ms without coverage and 392 ms with it, the mean of 15 alternating runs of each build on a
loaded machine, so coverage made it about 1.3 times slower. Both runs wrote the same beat record.
The slowdown of a top-level case has not been measured, because no top-level testbench was built
with coverage. The coverage build of the adaptation testbench (``adapt3_large``) produced 239 MB
of C++, and its compile was stopped by the machine's memory limit after 37 minutes while other
builds ran beside it. If the coverage builds prove too large for ``make test``, they can be limited
to the unit testbenches and the small build, or collected in a separate run of the suite.

Review cases
------------

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Case
     - Test
     - Status
   * - R2
     - Rain fade after the cross banks are trimmed in tracking: banks restored, MER back, no
       reacquisition
     - ``test_pwr_top.py::test_rain_fade_restores_cross_banks``
   * - R3
     - Order change at a count taken from TUSER under backpressure
     - ``test_backpressure_order_change``
   * - R4
     - Idle entry and exit with TREADY high, low and random while a beat is offered
     - ``test_mon_top.py::test_idle_with_offered_beat``
   * - R5
     - Software reset in each cycle of a commit tag's flight
     - ``test_srst_in_commit_flight``
   * - R8
     - Gap flag on the first beat after each run of drops
     - ``test_backpressure_order_change``, ``test_long_stall_*``
   * - R9
     - Flop toggles per symbol in tracking against CMA on a flat and a two-ray channel, per unit
     - ``make power-toggle`` (see `Power targets`_)
   * - F1
     - A restart during and after the estimator's ladder keeps the frequency word, a restart on a
       line capture clears it, and a software reset or an idle entry in mid-stage starts the ladder
       again
     - ``test_fe_top.py::test_fe_restart_keeps_word``, ``test_fe_line_restart_clears_word``,
       ``test_fe_software_reset_in_stage``, ``test_fe_idle_in_stage``
   * - S1
     - Singular butterfly with both outputs on V restarted with ``INIT_AUTO``
     - ``test_singular_restart_auto``
   * - S2
     - Software reset between slots at 6 Mbaud reaches every flop
     - ``test_srst_between_slots_6mbaud``
   * - S3
     - In whitening only taps at an even distance from the reference tap adapt, the others stay at
       zero and are released on entry to CMA
     - ``test_adapt.py::test_whiten_then_cma``, ``test_adapt_top.py::test_whiten_notches_tone``
   * - S4
     - 70,000-symbol stall at 110 Mbaud, full 32-bit count on the gap beat
     - ``test_long_stall_reduced`` in CI, ``test_long_stall_full`` slow
   * - S5
     - Software reset while a beat is offered with TREADY low and symbols are buffered
     - ``test_srst_with_offered_beat``

Formal proofs
-------------

The proofs run in SymbiYosys, which reads the SystemVerilog sources through ``read_slang``. Each
proof has a wrapper in ``formal/`` that drives the unit from free inputs, registered as a synchronous
driver would present them, and states every property as one expression over registered state. Where
induction needs facts about the registers inside the unit, the wrapper reads them by hierarchical
reference or a module bound into the unit states them, and these invariants are proved together with
the property. The RTL is not edited for a proof.

``make formal`` calls ``formal/run.py``, which runs every task of every ``.sby`` file in ``formal/``,
as many at a time as there are cores, and prints one line per task with its verdict, its method and
its run time. Each task carries its own ``timeout`` option. A task that fails, runs out of time, ends
undecided or cannot start prints FAIL, and the target then fails. ``formal/run.py NAME`` runs the
tasks of one file. With two tasks at a time the twelve tasks of ``make formal`` took 6.3 minutes,
of which the verdict bound took 6.

.. list-table::
   :header-rows: 1
   :widths: 24 32 14 30

   * - Proof
     - Unit and parameters
     - Engine
     - Result
   * - ``hd_acq_bound.sby``, task ``prove``
     - ``hd_acq_seq``, ``TIMER_W`` = 4, every ``MAX_RESTARTS``, committed ACQ registers that change
       between slots
     - k-induction, bitwuzla
     - The verdict bound holds in every reachable state
   * - ``hd_acq_bound.sby``, task ``cover``
     - ``TIMER_W`` = 1, ``MAX_RESTARTS`` 0 or 1
     - yices
     - Lock, failure and failure after a restart are reached
   * - ``hd_out_order.sby``, tasks ``prove``, ``prove_ram``, ``prove_k8``, ``prove_k8_ram`` and
       ``prove_k16``
     - ``hd_out``, ``DEPTH`` = 4 and 8 with ``PF_DEPTH`` = 4 and 2, ``DEPTH`` = 16 with ``PF_DEPTH`` = 4
     - k-induction at depth 12, yices
     - Order, drops only when full, gap flag, level, tag and progress hold in every reachable state
   * - ``hd_out_order.sby``, task ``cover``
     - ``DEPTH`` = 4
     - yices
     - A kept N after a software reset and back-to-back beats are reached
   * - ``hd_regs_sat.sby``
     - ``hd_regs_sat``, large build, all 38 counters
     - k-induction, bitwuzla
     - Every counter equals a full-width count that holds at 2^32 - 1
   * - ``hd_adapt_err_mut.sby``
     - ``hd_adapt_err``, scan enable low
     - k-induction, bitwuzla
     - Mutants M39 and M42 are equivalent to the unit
   * - ``hd_carrier_rot_mut.sby``, tasks ``lemma`` and ``prove``
     - ``hd_carrier_rot`` with every clock free and the sine table cut loose
     - k-induction, bitwuzla
     - Mutant M31 is equivalent to the unit

Verdict bound
~~~~~~~~~~~~~

The wrapper counts the slots of an attempt as the sequencer description defines them, from the first
slot of SETTLE or from the first slot after a change of the committed set, and checks the count
against ``Bnd`` of the committed set at every slot start. Every detector, window, idle and run input
is free, as are the host restart, the gaps between slots and the committed ACQ registers, which can
change between slots.

The induction rests on a bound of the slots left in the attempt. For state ``x`` with timer ``T``
after ``R`` counted restarts it is

``left = max(t_x - T + 1, 1) + rest(x) + max(MAX_RESTARTS - R, 0) * Tseg``

where ``rest(x)`` is the sum of the limits of the states after ``x`` up to DD, or ``Tseg`` in SETTLE.
The count of the current slot plus ``left`` never exceeds ``Bnd + 1``. The wrapper builds the multiples
of ``Tseg`` by repeated addition, because yices did not finish the inductive step with a multiplier in
it within ten minutes. The proof uses 4-bit timers, so every limit from 0 to 15 is covered.

Output buffer
~~~~~~~~~~~~~

The wrapper marks one arriving symbol ``N`` and every symbol after it in the LLR bits, and keeps its
own count of the symbols held and of those older than ``N``. A beat of ``N`` must come once, only if
``N`` was kept, after every older symbol and before every newer one, and carry the gap flag exactly
when symbols were dropped just before it.

The proof is by k-induction, and the wrapper (parameter ``QUEUE_CHECK``) states the whole queue as an
invariant. Every held symbol sits in exactly one place, oldest first: the output
register, the prefetch entries from their read pointer on, the RAM word being read, the RAM words from
the read pointer on, and the word waiting for its write. The marks never decrease along this queue,
its length is the wrapper's count of held symbols, it holds ``N`` exactly when the wrapper expects it,
and the number of older symbols ahead of ``N`` matches. ``N`` carries the gap flag that the wrapper
recorded at its arrival. The wait for the first beat is bounded by the place of the oldest symbol
(at most 2 or 3 cycles in the RAM, 4 in the read, 5 in the prefetch entries). These invariants are
immediate assertions, so that induction also assumes them between clock edges. Depths 4 and 8 are
proved in under half a minute each and depth 16 in under 4 minutes on one core. Without the queue
invariants, abc pdr needs about 8 minutes at depth 4 and did not finish at depth 8 within 40
minutes.

Counter saturation
~~~~~~~~~~~~~~~~~~

Every counter of ``hd_regs_sat`` is compared with a full-width count that the wrapper keeps beside
it. That count clears with the event of the clear cycle counted and holds at 2^32 - 1. The proof
shows that the low bits, the carry and the high bits of each counter always add up to it, that a
read returns it and that the nonzero flag follows it. Reads come at most every other cycle, as the
APB setup phase ensures. The induction needs one more invariant: while a carry is pending,
``low + 2 d <= 125 + r``, where ``d`` is the number of counters the visitor must pass to reach this
one and ``r`` is 1 in the cycle after a read. The carry is therefore moved before the low bits wrap
again. The proof covers the counter unit, and the slow test ``test_counter_saturation`` adds the path
through ``hd_regs``.

Mutant equivalence
~~~~~~~~~~~~~~~~~~

A mutant that survives its test is proved equivalent to the original unit in one of two ways. When
the mutated line gives the same value for every value of the registers, ``scripts/mutants.py equiv``
proves it in Yosys with the registers of the two copies matched by name. ``equiv_struct -icells``
merges the identical logic of the copies first, so only the mutated cone goes to the SAT solver. When
that proof fails, the script tries eqy on the same pair. When the equivalence holds only in reachable states, a SymbiYosys proof binds a
module into the original unit or wraps it. It shows that in every reachable state the mutated
expression gives the value of the original one, or that a copy of the mutated register, loaded on the
same clock, never changes a value that leaves the stage. The original and the mutant, started from the
same state, therefore stay equal.

The rotator proof for M31 is split in two tasks. The task ``lemma`` shows, for every sample and every
table value other than -2^16, that the sum of the two partial products of ``hd_carrier_mul`` keeps
its top bit redundant. The task ``prove`` assumes this lemma on the multiplier's own inputs and shows
that the table registers never hold -2^16 once loaded and that both multiplier stages keep the top bit
redundant once they hold a product of loaded operands. The rotator has no reset, so the proof starts
from the first load of each register. Every clock of the unit is a free input and the sine table is
cut loose, so the proof holds for any order of the clock enables and any table contents.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Mutant
     - Unit
     - Status
   * - M03, M13, M30, M87
     - ``hd_feq``, ``hd_front``, ``hd_carrier_fd``, ``hd_dfe_sum``
     - Equivalent, ``scripts/mutants.py equiv``
   * - M39, M42
     - ``hd_adapt_err``
     - Equivalent, ``formal/hd_adapt_err_mut.sby``
   * - M31
     - ``hd_carrier_rot``
     - Equivalent, ``formal/hd_carrier_rot_mut.sby``

The reasons are given in the header of ``dv/mutants.tsv``. One mutant, M80, is waived there.

Mutants
-------

``dv/mutants.tsv`` holds 75 one-line mutants as old text, new text and the test that kills each
one. Most rows name one test case. Ten rows (M05, M07, M17, M40, M53, M54, M55, M60, M63 and M82)
name a whole test file, because the single case first chosen for them let the mutant survive and
the file kills it. M80 survives every test and is waived with its reason in the header of the table. ``make mutants`` first runs the equivalence proofs, then applies every other mutant to its
own copy of the repository under ``build/mutants/`` and runs its test case with ``pytest -x``. Each
distinct test of the table first runs once on an unchanged copy with the same command, environment
and time-out, and a row's mutant starts only after its test has passed there. The rows of a test
that fails, errors or times out on the unchanged copy get the verdict "baseline failed", which is a
failure of the stage and never a kill. ``test_mutants.py`` checks these verdicts on a small tree of
its own. A mutant counts as killed only when the test fails. A build error, a test that cannot start and the
wall-clock limit of 40 minutes per mutant are failures of the stage, never kills, while the
testbench's own cycle watchdog is a kill. A mutant proved equivalent runs no test, but its line must
still be present. The stage prints the test case that killed each mutant and its own run time.

Mutants run in parallel, one per core, but no more than the free memory allows at 4 GB per
testbench build (``MUTANT_JOBS`` overrides the count). The mutants that run at once share the cores
equally for their builds. The
builds of a mutant never carry coverage instrumentation, because the script removes every
``HD_COVERAGE`` variable from the environment of its tests.

Limits
------

The model has no trimming, so the rain-fade test is bit-exact only up to the first trim decision.
The toggle target is missed on the two-ray channel (see `Results`_). The acquisition target and the robustness target have only been run on a
few seeds of the bit-true model, as the README states.
