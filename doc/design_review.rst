Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through it and reported only faults that they could show. A second reading of the
architecture and the requirements added the cases marked S, and a review of the decision-feedback
change by a reader who had no part in it added the cases marked D, and a review of the frequency
estimator change added the cases marked F. Every case is kept here with its
severity, the change it led to and the test or run that covers it. A case without a test says so.

.. list-table::
   :header-rows: 1
   :widths: 5 8 37 30 20

   * - ID
     - Severity
     - Failing case
     - Fix or reason for none
     - Covered by
   * - R1
     - high
     - 256-QAM at 30 dB SNR with a two-ray echo of -1 dB at 10 symbols. A linear equalizer spanning
       32 symbols reaches about 8.6 dB SINR, and no linear equalizer of any length reaches more than
       about 23 dB, so part of the acquisition target's channel set cannot lock correctly.
     - The decision-feedback section (``hd_dfe``) is part of the first release. The target stands and
       is measured as stated, with a table by echo delay and level.
     - ``make target-acq`` on the bit-true model, which prints the Wiener (MMSE) bound of the 64-tap
       T/2 butterfly and the bound with the section fed the transmitted symbols for every seed. 25 of
       the 40 seeds and the nonminimum-phase echo have a linear bound below the 24.54 dB that DD
       needs at 256-QAM, and every seed has a decision-feedback bound above it. The bit-true model
       locks none of the seeds that were run, with or without the section, so the target is missed
       (see the acquisition budget). At the top level, ``test_dfe_top.py::test_reset_values_256qam[echo_8]``
       runs a -1 dB echo 8 symbols late from the register reset values with no host write after the
       start, and ``test_echo_8_symbols_256qam_locks`` runs it with the target's settings written by
       the host. Both are expected failures.
   * - R2
     - high
     - Locked at 4096-QAM with the cross-path banks trimmed, a rain fade lowers the cross-polar
       discrimination. A trimmed bank reports zero energy, so it never comes back.
     - All banks are restored when the MSE rises above a release threshold, on restart and at a
       probe interval, and trimming is evaluated again later.
     - ``test_pwr.py::test_trimming`` at unit level (trim from both ends, restore on MSE, restart and
       probe) and ``test_pwr_top.py::test_rain_fade_restores_cross_banks`` at top level, at 16-QAM
       rather than 4096-QAM because the block does not lock at 4096-QAM in the scenarios.
   * - R3
     - high
     - An order change must name a symbol count, but under backpressure up to 2,048 symbols sit in the
       buffer, so a count taken from the host's own clock lands up to 2,048 symbols off.
     - Every beat carries its symbol count in TUSER, stored in the buffer word.
     - ``test_top.py::test_backpressure_order_change``: 4096-QAM to QPSK at a count taken from
       TUSER under random backpressure and overflow.
   * - R4
     - high
     - Idle mode entered while a beat is offered with TREADY high. Gated output flops repeat the
       beat in every cycle of idle.
     - The read side of hd_out is clocked only on a handshake or a load and is never stopped by idle
       or slot gating.
     - ``test_out.py::test_idle`` at unit level, ``test_pwr.py::test_idle_top``,
       ``test_mon_top.py::test_idle_with_offered_beat`` with TREADY high, low and random, and
       ``test_idle_top.py`` with every beat bit-exact after eight idle periods.
   * - R5
     - high
     - A software reset lands while a commit tag is between two units. The later unit stays on the old
       values, for example 4096-QAM decisions on a QPSK signal.
     - hd_regs keeps the last committed set, and every unit reloads its active copy from it during a
       software reset.
     - ``test_top.py::test_srst_in_commit_flight``: a software reset in each cycle of a tag's flight
       from the third on (46 cycles with the decision-feedback section), bit-exact against the model
       afterwards. ``test_regs.py`` places the reset in the first two cycles.
   * - R6
     - high
     - Restart for both outputs on one polarization reversed the H row end to end, moving the
       reference tap by an odd number of half symbols, so the V output sampled between symbols.
     - The V row is reflected about the reference tap, W_VV[k] = conj(W_HH[2c-k]) and
       W_VH[k] = -conj(W_HV[2c-k]), computed from the H row before anything is written.
     - ``test_adapt.py::test_init_mode`` and ``test_reflect_spike`` against the model.
       ``test_acq_top.py::test_acq_both_outputs_on_one_polarization[h]`` and ``[v]`` at top level.
   * - R7
     - medium
     - A tap snapshot held updates for a number of cycles started from an APB write, so the taps
       depended on the symbol rate and the APB timing and bit-true comparison failed.
     - Every control action that reaches the symbol datapath acts at a symbol boundary whose count is
       latched. A snapshot holds updates for exactly 64 slots (32 in the small build).
     - ``test_mon.py::test_monitor`` at two symbol rates and ``test_mon_top.py::test_snapshot_during_cma``
       at 110 and 6 Mbaud, bit-exact before and after the snapshot.
   * - R8
     - medium
     - With the buffer full, the gap flag went on the next beat sent, which was written about 2,050
       symbols before the drop, so the real gap went unflagged.
     - A gap-pending bit is set at the drop and stored with the next symbol written.
     - ``test_out.py::test_overflow_bursty`` and ``test_top.py::test_backpressure_order_change``.
   * - R9
     - medium
     - The toggle budget from the plan's own structure put tracking at 36 to 60 percent of
       acquisition, above the 35 percent target, and the flop count was low.
     - Filter registers are placed for toggles as well as timing, a per-unit toggle budget is kept in
       the specification, the measurement channels are stated and the flop budget is about 110,000.
     - ``make power-toggle`` gave 31.3 percent on the flat channel and 65.1 percent on the two-ray
       channel (missed), and ``make power-enable`` 9.5 to 20.9 percent at 28 Mbaud against 30 percent.
   * - R10
     - medium
     - Nested absolute values are not max-log LLRs. For the sign bit of 8-PAM the max-log values are
       1, 4, 9, 16 where the nested form gives 1, 3, 5, 7.
     - LLR = (c - c_b)(2y - c - c_b), with c_b found by index arithmetic on the decided level.
     - ``test_slicer.py::test_slicer_bruteforce`` against a brute-force max-log over every point of
       every order.
   * - S1
     - high
     - A singular butterfly with both outputs on transmitted V. Keeping the H row always and
       reflecting it into the V row swaps the two polarizations, and nothing detects it.
     - The restart keeps the V row when the bank energies of the last full pass weigh more on
       input V (paths HV and VV) than on input H (paths HH and VH), so both outputs take part in the
       choice (initialization mode AUTO).
     - ``test_adapt.py::test_auto_converged_on_v``, ``test_top.py::test_singular_restart_auto``
       (taps loaded and read back through the tap window) and
       ``test_acq_top.py::test_acq_both_outputs_on_one_polarization[v]``, where CMA pulls both
       outputs onto V through their own ports and both outputs lock on their own polarization after
       the restart.
   * - S2
     - high
     - Synchronous resets do not reach flops behind closed clock gates, for example a software reset
       in idle mode or between two slots at a low symbol rate.
     - Every clock-gate enable is forced on while the unit's reset is asserted, and the software
       reset is held for eight cycles.
     - ``test_top.py::test_srst_between_slots_6mbaud`` and ``test_resets_mid_traffic``, and
       ``test_dfe_top.py::test_resets_with_feedback_taps`` with random feedback taps.
   * - S3
     - medium
     - Whitening over half-symbol-spaced taps predicts the reference sample from its neighbours and
       cancels most of the wanted signal before CMA starts.
     - In whitening only taps at an even distance from the reference tap adapt. The others are held
       at zero and released on entry to CMA.
     - ``test_adapt.py::test_whiten_then_cma`` (reference fixed, odd taps held at zero and released)
       and ``test_adapt_top.py::test_whiten_notches_tone`` with a tone 10 dB above the data.
   * - S4
     - medium
     - A 16-bit symbol count in TUSER is ambiguous after an output stall longer than 65,536 symbols,
       so an order change placed from it can land 65,536 symbols off.
     - TUSER carries the full 32-bit count. The buffer word is 109 bits, within three 39-bit macros.
     - ``test_top.py::test_long_stall_reduced`` in CI. The 70,000-symbol stall
       (``test_long_stall_full``) runs under ``make test-slow`` and has not been run.
   * - S5
     - medium
     - A flush delayed until an offered beat completes discards the symbols that arrive after a
       software reset, with no count and no gap flag.
     - The buffer pointers and the prefetch FIFO are flushed during the reset. Only the offered beat
       is kept, and new symbols are accepted behind it when the reset ends.
     - ``test_out.py::test_soft_reset`` and ``test_top.py::test_srst_with_offered_beat``.
   * - D1
     - high
     - Nonminimum-phase echo 1 dB above the direct path at 30 dB. With correct feedback the bound is
       near 30 dB, but only with the weaker, earlier ray as the reference. SOFT feedback is unstable
       there, so CMA settles on the later ray and DD keeps that reference at the linear bound.
     - The float budget prints both bounds per channel. The hand-over that restarts with the
       reference k symbols earlier and seeds the feedback tap from the two dominant taps is not
       built, because the float chain has not yet shown a schedule that passes with it.
     - ``make target-acq`` prints the linear bound (17.3 dB), the decision-feedback bound (27.5 dB)
       and the unstable SOFT recursion of this echo, and the float blind schedule ends at 9.1 dB.
       ``test_dfe_top.py::test_reset_values_256qam[nonminimum_phase]`` runs it at the top level and
       is an expected failure.
   * - D2
     - high
     - A -1 dB echo 10 symbols late with HARD feedback. The symbol error rate rises from 1.2e-3 to
       1.6e-2 while the large-error count, the MSE and the MER hardly move, so a guard on large
       errors never trips on error propagation.
     - The guard counts clamped decisions over windows of 2^WIN symbols. Its statistic was measured
       against the true symbol error rate in the float chain, and no statistic that the section can
       observe separates propagation from normal operation on this channel window by window.
     - ``python3 scripts/acq_target.py guard``, with the table in the guard section of the
       decision-feedback page. ``test_dfe_top.py::test_guard_trip_256qam_in_locked`` (error burst in
       LOCKED at 256-QAM) is an expected failure, because the guard also trips in normal tracking.
   * - D3
     - high
     - The guard trips in a fade and never releases, because release was judged with frozen taps on
       the fallback's linear error. A restart cleared the taps but not the guard.
     - The fallback keeps adapting, release is a timed retry into HARD after ``DWELL`` symbols judged
       by the trip rule, ``LOSS`` trips in a row in LOCKED request loss of lock, and the guard is
       cleared with the taps on restart and software reset.
     - ``test_dfe_model.py::test_guard_disabled_and_restart_clear`` and
       ``test_sequencer_drops_lock_on_the_guard_request`` on the model.
       ``test_dfe_top.py::test_guard_held_loses_lock`` (held guard, loss of lock) passes, and its slow
       twin ``test_guard_held_loses_lock_and_reacquires`` relocked without a false lock.
       ``test_guard_trip_in_locked`` (16-QAM surge, recovery without restart) is an expected
       failure, because the guard trips again at every return to ARMED.
   * - D4
     - medium
     - SOFT fed back z in LSB and HARD an odd integer, so the same echo needed taps about 150 times apart
       and an order change needed a new set of taps. Feeding back the decided value put two
       multiplies and a divide in the one-symbol loop.
     - The fed-back value is in the units of z in every mode, and the loop product uses a first-tap
       product formed outside the loop, so the loop closes in the four-cycle slot.
     - ``make synth UNIT=hd_dfe``: 220,307 cells and +110.8 ps of slack at 480 MHz on the slow
       corner. Both cases of ``test_dfe_top.py::test_order_switch_with_feedback`` are expected
       failures, because lock is lost at
       4096-QAM with HARD feedback before the switch back. The feedback taps were not in place in
       these runs, so a switch with the taps in place is not shown.
   * - D5
     - medium
     - The snapshot held updates for 64 slots, too few for 256 feed-forward and 32 feedback taps, so
       the feedback taps came from other symbols. A misconverged-lock verdict on the feed-forward
       taps alone would call every lock that relies on the section a closed eye.
     - The hold is derived in ``hd_pkg`` from the total tap count, 72 slots in the large build and
       12 in the small one. The lock verdicts of the tests and the target runs count decision
       errors against the transmitted symbols, so they judge the output of both sections.
     - ``test_dfe_top.py::test_snapshot_with_feedback`` and ``test_snapshot_in_locked``, every
       snapshot word bit-exact with the model, the second in LOCKED with HARD feedback.
   * - F1
     - high
     - Nonminimum-phase echo at a 1 % offset: the estimator loads the integrator, the hand-over
       restarts and the carrier loop is reset with the taps, so SAG starts 167,772 units off against
       a pull-in of a few hundred. The seed of the feedback tap also carries the loop's turn.
     - With the estimator selected, a restart keeps the frequency integrator and clears the phase and
       the proportional path. A restart on a line capture clears it, a butterfly restart clears the V
       loop's, and a restart, an idle entry or a software reset drops a running stage, so the run
       starts again from stage 0. The hand-over with the turned-back seed is not built (see D1).
     - ``test_fe_top.py::test_fe_restart_keeps_word[during]`` and ``[after]``,
       ``test_fe_line_restart_clears_word``, ``test_fe_software_reset_in_stage`` and
       ``test_fe_idle_in_stage``, every beat bit-exact with the model. ``test_acq.py::test_fe_run`` and
       ``test_fe_restart_keep`` check the control words and keep flags of the sequencer unit, and the
       estimator cases of ``test_carrier.py`` the kept and cleared words of the carrier unit.
   * - F2
     - high
     - The threshold rule and the reachable-figure rule contradicted each other on a -1 dB echo 10
       symbols late, and compared the true MER with a threshold on the block's own MSE, which reads
       2 to 6 dB higher.
     - The threshold is set from the misconverged side with a stated margin, and every compared figure
       is stated in the slicer MSE that the block measures.
     - The float study of the sequencer page gives the lowest wrong state (14,733) and the reachable
       figures (6,138 to 11,630) and proposes 13,000 at 256-QAM. ``make target-acq`` prints the reach
       column. ``ACQ_MSE_LOCK`` keeps its reset value, and ``make target-acq`` was not run with the
       column.
   * - F3
     - high
     - A perfect estimator is at best a pinned carrier, the first stage must use blocks of at most 8
       symbols at 1 %, and the ladder takes thousands of symbols that the blind schedule must give up.
     - The ladder's bounds and length are in the plan, and the float chain chose the ladder and the
       schedule with the ladder's symbols taken from the 60,000.
     - Float study on all 41 channels in the sequencer page: the reset ladder (3,7), (5,6), (7,4), (9,3)
       leaves 9 of 410 runs above 500 words on the section output and 50 on the rotator output, and the
       best schedule the sequencer can run locks 16 of 40 seeds. ``test_fe_top.py::test_fd_pull_in_256qam``
       (bit-exact, expected failure) shows the ladder within tens of words on a flat channel without a
       lock. ``make target-acq`` with the estimator was not run.
   * - F4
     - medium
     - A tone 10 dB above the data: the Wiener bound over a 32-symbol span is near 15 dB, so a 1 %
       judge calls correct notches false at 16-QAM, while a rule that compares errors with the lock's
       own MER would excuse any lock.
     - A tone-case lock is correct only within 1 dB of the Wiener bound with the tone and with an error
       rate no higher than that bound gives. The case runs at 16-QAM, and the tone at 64- and 256-QAM
       is a listed limit.
     - Not covered yet: ``make target-robust`` still judges the tone case at a fixed error rate, and
       it was not run with the estimator.
