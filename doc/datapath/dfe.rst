Decision feedback (hd_dfe)
==========================

The decision-feedback section sits between the carrier rotator and the slicer, one section per
output polarization. It subtracts from the rotated equalizer output ``r`` the post-cursor echo of the
symbols already decided, so that an echo which a linear equalizer can only partly invert is removed
without noise enhancement:

    z(n) = r(n) - sum over k = 1 .. DFE_TAPS of b[k] * f(n - k)

``DFE_TAPS`` is 16 in both builds. The taps ``b[k]`` are complex Q2.15 values like the equalizer taps.
The section is diagonal, so each output feeds back only its own symbols. Everything downstream takes
``z``: the slicer (decisions, error and LLRs), the carrier's phase detector and its derotated error
for the adaptation unit, the sequencer's metrics and detectors, and the monitor's MER. The CMA term
and SAG gate of the adaptation unit and the sequencer's terms of the equalizer output (energy,
kurtosis, ring dispersion and lag-one correlation) take ``z`` turned back into the equalizer frame
by the carrier phase, as long as ``EQ_CTRL.CMA_Y`` is 0. Symbols with the section OFF give them
``y``, so a run with the section OFF behaves as a block without it.

The ring frequency detector stays ahead of the section. It selects its symbols on the rotator input
and forms its fourth power from the rotator output ``r``, because it runs before any decision can be
trusted.

Because the section works in the decision frame after the rotator, a constant carrier offset turns an
echo into a constant feedback tap, so the section can work while the carrier loop pulls in.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_en``
     - in
     - Unit clock enable from the power unit. Changes only between slots.
   * - ``i_cfg``, ``i_order``, ``i_leak_shift``, ``i_decim_m1``
     - in
     - Committed ``cfg_dfe_t``, order and the ``EQ_CTRL`` fields ``LEAK_SHIFT`` and ``DECIM_M1``.
       The section keeps an active copy, loaded while ``i_rst_n`` is low and at a symbol with
       ``meta.tag = 1``, as the slicer does.
   * - ``i_slot_start``, ``i_slot_valid``, ``i_slot_phase``, ``i_slot_count``
     - in
     - Slot timing and symbol count from the filter.
   * - ``i_mode``, ``i_track``
     - in
     - Equalizer mode and tracking flag of the slot's symbol, sampled in phase 1 as the adaptation
       unit samples them, and kept until that symbol reaches the section.
   * - ``i_restart``
     - in
     - Restart pulse in phase 0 of the slot of symbol ``s``.
   * - ``i_snap_hold``
     - in
     - Snapshot hold, sampled in phase 1 of the slot of symbol ``m``, applied to the update after
       symbol ``m``.
   * - ``i_valid``, ``i_r``, ``i_meta``
     - in
     - Rotated equalizer output from the carrier unit, at most every 4 cycles.
   * - ``o_valid``, ``o_z``, ``o_meta``
     - out
     - Section output to the slicer, a fixed number of cycles after ``i_valid``.
   * - ``o_on``
     - out
     - Per polarization, with ``o_valid``. The effective mode of the output symbol was not OFF.
   * - ``i_tap_we``, ``i_tap_pol``, ``i_tap_idx``, ``i_tap_wdata``, ``o_tap_rdata``
     - in, out
     - Host tap access, with the timing of the adaptation unit's tap port.
   * - ``o_taps``
     - out
     - The 18-bit feedback taps, for the snapshot.
   * - ``o_mode``, ``o_fallback``, ``o_trips``
     - out
     - Per polarization: effective mode of the last symbol, guard in fallback, run of trips.
   * - ``o_guard_trip``, ``o_guard_loss``
     - out
     - Per polarization: one-cycle pulse at a trip, and the loss of lock request.
   * - ``o_sat``, ``o_sat_tap``
     - out
     - Per polarization: ``z`` clamped, and a tap or a scaled error clamped in an update.

Feedback modes
--------------

The fed-back value ``f(n)`` is always in the units of ``z`` (LSB, mean symbol energy 2^22), so a tap
keeps its meaning from one mode to the next and across an order change.

.. list-table::
   :header-rows: 1

   * - Code
     - Mode
     - f(n)
   * - 0
     - OFF
     - 0. The section is bypassed (``z = r``), its taps hold and its clocks stop
   * - 1
     - SOFT
     - ``z(n)`` clamped per axis to the outermost level and rounded to a multiple of 16
   * - 2, 3
     - HARD
     - The hard decision ``d(n)`` of ``z(n)``

With ``L`` levels per axis and half level spacing ``A`` of the order of symbol ``n`` (see the slicer
section), per axis:

    SOFT:  c = min(max(z, -(L-1)A), (L-1)A),   f = ((c + 8) >> 4) * 16
    HARD:  f = d = (2i + 1 - L) A,              i from the slicer's decision rule

The decision of HARD mode is the slicer's decision, computed by the same package function, so the
fed-back point and the slicer's ``d`` are always equal. SOFT mode makes the section a recursive
filter that needs no correct decisions. It is stable only while the recursion is, so it can cancel a
post-cursor weaker than the reference symbol and never a stronger one.

A symbol in OFF mode clears the feedback history, so ``f(m) = 0`` for every ``m <= n`` as seen by the
symbols after it. A section that leaves OFF therefore starts from an empty history.

Output
------

With ``B_n`` the taps used for symbol ``n`` (18-bit parts ``b.re``, ``b.im``) and ``f`` the history,
the sum is exact:

    s.re = sum of (b[k].re * f(n-k).re - b[k].im * f(n-k).im)
    s.im = sum of (b[k].re * f(n-k).im + b[k].im * f(n-k).re)
    z    = sat16(r - ((s + 2^14) >> 15))            per axis

``o_sat[p]`` is set for a symbol whose ``z`` was clamped on either axis. In OFF mode ``z = r`` and
nothing saturates. Each fed-back value has at most 13 bits and each product at most 31, so the
39-bit sum of 32 products is exact.

Schedule of modes
-----------------

The mode of a symbol follows the equalizer mode and tracking flag of its slot (the values that the
adaptation unit samples for that symbol), through the fields of ``DFE_CTRL``:

.. list-table::
   :header-rows: 1

   * - Equalizer mode of the symbol
     - Scheduled mode
   * - any, with the tracking flag set
     - ``MODE_TRACK``
   * - ``EQ_HOLD``
     - ``MODE_HOLD``
   * - ``EQ_WHITEN``
     - OFF
   * - ``EQ_CMA``
     - ``MODE_CMA``
   * - ``EQ_SAG``
     - ``MODE_SAG``
   * - ``EQ_DD``
     - ``MODE_DD``

The effective mode is the scheduled mode, except that a scheduled HARD becomes ``DFE_CTRL.FALLBACK``
(0 OFF, 1 SOFT, 2 and 3 SOFT) while the guard of that polarization is in fallback. The
committed ``DFE_CTRL`` fields and steps switch at the tagged symbol, as the slicer's order does.

For blind acquisition behind a strong echo, set ``MODE_CMA`` to SOFT and ``MODE_SAG``, ``MODE_DD`` and
``MODE_TRACK`` to HARD, with ``FALLBACK`` at SOFT. SOFT feedback needs no correct decision, so it can
cancel the post-cursor while CMA opens the eye, and HARD feedback takes over once SAG can trust its
decisions. ``MODE_HOLD`` stays OFF, so the section is bypassed in IDLE, SETTLE and HOLDOFF. The reset
value of ``DFE_CTRL`` is 0, which leaves the section OFF in every state, so you program the
modes with the rest of the acquisition settings. The steps and state timers of the 256-QAM target,
and why they were chosen, are given in the acquisition budget of the sequencer section.

Tap update
----------

The feedback taps follow DD-LMS in HARD mode and the CMA 2-2 gradient of ``z`` in SOFT mode, both in
the decision frame. The error of symbol ``n`` updates the taps between symbol ``m = n + D_DFE`` and
``m + 1`` (``D_DFE`` = 4), with the history of symbol ``n``:

    B_{m+1}[k] = update(B_m[k], error of symbol n, f(n - k))

The error per effective mode of symbol ``n``:

.. list-table::
   :header-rows: 1

   * - Mode
     - Error e
   * - OFF
     - None. The symbol updates nothing
   * - SOFT
     - The CMA error of ``z`` as in the adaptation section (``P``, ``Q``, ``c`` with ``R2`` of the order)
   * - HARD
     - ``e = z - d``, 17-bit, never clamped

A symbol whose equalizer mode is ``EQ_HOLD`` updates nothing either. The step of symbol ``n`` is
``DFE_STEP_TRACK`` when its tracking flag is set, and otherwise ``DFE_STEP_SOFT`` or
``DFE_STEP_HARD`` by its effective mode. The scaled error, the product with the conjugate of the
fed-back value and the accumulator follow the adaptation section with ``x`` replaced by ``f(n - k)``,
except for the sign, because the section subtracts its sum:

    eps  = sat18(((e * M) * 2^16 + h) >> s)               per part, h = 2^(s-1), and 0 for s = 0
    D.re = (eps.re * f.re + eps.im * f.im + 2^7) >> 8
    D.im = (eps.im * f.re - eps.re * f.im + 2^7) >> 8
    a'   = sat30(a - L + D),  L = a >> LEAK_SHIFT if LEAK_SHIFT > 0, otherwise 0

Every tap part is a 30-bit accumulator whose bits 29 to 12 are the 18-bit tap. ``LEAK_SHIFT`` is
``EQ_CTRL.LEAK_SHIFT`` of symbol ``m``, like the freeze and the decimation, while the mode, the
step and the order belong to the error symbol ``n``. ``o_sat_tap[p]`` is set for an update in which
a part of a tap of section ``p`` or ``eps`` was clamped. The flag is raised only for an update that
is applied, and it is counted with the tap saturation of the section.

The update between symbols ``m`` and ``m + 1`` is applied only when all of these hold:

* ``m`` is not blanked (see `Restart and reset`_),
* the section's decimation counter is 0 at ``m``,
* symbol ``n = m - D_DFE`` is in SOFT or HARD and its equalizer mode is not ``EQ_HOLD``,
* the section is not frozen (``DFE_CTRL.FREEZE`` bit of the polarization, as committed for ``m``),
* the snapshot hold of the slot of symbol ``m`` is low.

The decimation counter follows the rule of the adaptation section with ``EQ_CTRL.DECIM_M1`` of
symbol ``m``, counted over unblanked symbols: 0 at the first symbol after a blanking, then every
N-th symbol.

Restart and reset
-----------------

A restart in the slot of symbol ``s`` (the sequencer's restart or the host's ``CTRL.RESTART``) clears
every feedback tap, with its extra fraction bits, the history and the guard. Symbol ``s + 1`` is the
first one whose ``z`` uses the cleared taps and history. Symbols ``s + 1`` to ``s + D_DFE`` are
blanked, so the first update uses the error of symbol ``s + 1``.

The taps and the history values are data and are not reset. After a hard reset you must restart, or
write the taps through the tap window, before you select a mode other than OFF. The active copy of the
configuration, the guard and the blanking and decimation counters are reset, and the first
``D_DFE`` symbols after a reset are blanked. The length of the history is control state and is reset
too, so the first symbols after a reset see an empty history (``f(m) = 0`` for every ``m`` before the
reset), as after an OFF symbol.

Error-propagation guard
-----------------------

A wrong hard decision fed back pushes the next symbols towards neighbouring points, and their slicer
error stays small, so the MSE hardly moves while the symbol error rate rises many times. A burst
ends, like the echo that drives it, with residuals that fall outside the outermost level. The guard
therefore counts, per polarization, the symbols in HARD mode whose decision was clamped on either
axis (``z`` below ``-L A`` or at or above ``L A``), over windows of ``2^WIN`` such symbols
(``DFE_GUARD.WIN``, values below 4 act as 4).

.. list-table::
   :header-rows: 1

   * - State
     - Behaviour
   * - ARMED
     - At the end of each window, a count above ``DFE_GUARD.TRIP`` trips the guard: it enters
       FALLBACK, the trip pulse sets ``IRQ_STATUS.GUARD`` and increments the guard counter of the
       polarization, and the run of trips grows by one. A window at or below the threshold ends the
       run (set to 0).
   * - FALLBACK
     - The effective mode is ``DFE_CTRL.FALLBACK``, and the taps keep adapting in that mode. After
       ``DFE_DWELL`` symbols the guard returns to ARMED with a new window, so the return is judged by
       the trip rule again.

Only symbols scheduled as HARD advance the guard's window and dwell. While the run of trips reaches
``DFE_GUARD.LOSS`` (0 never) with the tracking flag set, the section reports a loss of lock to the
sequencer, which handles it as a loss of lock on MSE. The guard is enabled by ``DFE_GUARD.EN``. It is
cleared to ARMED with an empty window and a zero run whenever the feedback taps are cleared (restart)
and by either reset.

The guard takes each symbol after its decision, so its state after symbol ``n`` governs symbol
``n + 1``:

* A window ends with the symbol that brings its length to ``2^WIN``. A trip there makes
  ``n + 1`` the first symbol in FALLBACK.
* The dwell counts the symbols scheduled as HARD from ``n + 1`` on. The one that brings the count
  to ``DFE_DWELL`` is the last in FALLBACK, and a ``DFE_DWELL`` of 0 acts as 1.
* The run of trips saturates at 15.
* While ``DFE_GUARD.EN`` is low the guard is held cleared, so it never trips, never falls back and
  requests no loss of lock.
* The loss request after symbol ``n`` is set when the run is at or above a nonzero
  ``DFE_GUARD.LOSS`` and the tracking flag of ``n`` is set. A restart in the slot of ``n`` clears it.

The sequencer takes the loss request of symbol ``n - ACQ_DELAY`` in its step of symbol ``n``, as it
takes the window results. In LOCKED, a polarization with the request loses its lock and its count
of good windows is cleared. When no polarization is left locked, the sequencer returns to SETTLE,
as it does after a loss of lock on MSE. In every other state the request is ignored.

Choosing the trip threshold
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``python3 scripts/acq_target.py guard`` measures the guard's statistic in the floating-point chain
at 256-QAM and 30 dB on a -1 dB echo 10 symbols late, the hardest corner of the acquisition target
for the section. Its linear bound is 9.1 dB and its decision-feedback bound
26.5 dB. Both sections start from the joint MMSE taps and track with DD at 2^-18, once with the
transmitted symbols fed back and once with the decisions (HARD). The run with the transmitted
symbols shows normal operation without propagation, at 25.5 dB. With HARD feedback the MER falls to
19.4 dB and the median symbol error rate rises from 2.9 % to 23 %. The table gives the statistics
per window of 1,024 symbols. A large error has ``|e| > 0.75 A`` on either axis.

.. list-table::
   :header-rows: 1

   * - Statistic per window
     - Correct feedback, median
     - Correct feedback, 99th percentile
     - HARD, median
     - HARD windows above that percentile
   * - Symbol errors
     - 30
     - 126
     - 238
     - 89 %
   * - Clamped decisions (the guard's count)
     - 3
     - 45
     - 18
     - 5 %
   * - Slicer MSE
     - 7,612
     - 12,065
     - 11,322
     - 37 %
   * - Large errors
     - 120
     - 250
     - 216
     - 29 %

On this channel the propagation does not come in bursts. It is the normal state of HARD mode, and
89 % of its windows have more errors than nearly every window with correct feedback. The clamp count
rises six times in the median, but the run with correct feedback has stretches of clamped decisions
of its own, so no threshold separates the two. With ``WIN`` = 10, a ``TRIP`` of 8 trips on 92 % of
the HARD windows and on 24 % of the windows with correct feedback, and a ``TRIP`` of 45 on 4 % and
1 %. Windows of 256 symbols separate no better (``TRIP`` = 2 trips on 71 % and 17 %). The MSE and the
large-error count do not separate the two either.

The clamp count therefore does not see this propagation on its own. Where HARD mode is kept on such
a channel, use ``WIN`` = 10 and ``TRIP`` = 8, so the guard spends most of its time in SOFT fallback.
SOFT is the better mode there, because the recursion built from the joint MMSE taps reaches 21.9 dB
against the 19.4 dB of HARD. None of the statistics that the section can observe told the two runs
apart window by window, and a statistic that does was not found.

Host access and snapshot
------------------------

The feedback taps are reached through the tap window with ``TAP_ADDR.PATH`` 4 (H) and 5 (V) and
``TAP_ADDR.INDEX`` 0 to 15 for ``b[1]`` to ``b[16]``. A write is refused while the sequencer runs and
the section is not frozen. A host write takes effect for the symbols whose section stage follows it
and clears the tap's extra fraction bits.

The tap snapshot copies the feedback taps after the equalizer taps, H section first, so ``b[k + 1]``
of section ``p`` is at address ``NPATH * NTAPS + 16 p + k``. The snapshot of
symbol ``n`` holds the equalizer updates and the section updates for ``SNAP_SLOTS`` symbols, the
number of slots that all taps need at four per slot (72 in the large build, 12 in the small build),
and copies ``W_(n+1)`` and ``B_(n+1)``. The hold of the slot of symbol ``m`` drops the section's
update between ``m`` and ``m + 1``, so the held updates are those after symbols ``n + 1`` to
``n + SNAP_SLOTS``.

Pipeline and latency
--------------------

``o_valid`` follows ``i_valid`` by 8 cycles in both builds, whatever the symbol spacing. Cycles in the
table count from ``i_valid`` of symbol ``n``. Symbols are at least 4 cycles apart, so the work of
one symbol on the taps and the history of the next is placed in the cycles before that symbol
arrives. Each section has four update lanes and four pre-sum lanes, folded four to one like the
adaptation unit's lanes. Lane ``j`` handles tap ``b[4j + 1]`` in phase 0, ``b[4j + 4]`` in phase 1,
``b[4j + 3]`` in phase 2 and ``b[4j + 2]`` in phase 3, so ``b[2]``, which needs the newest value
``f(n - 1)``, comes last.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Active configuration at a tagged symbol, slot inputs of the symbol read by count, scheduled
       mode, blanking and decimation. The scaled error of symbol ``n - D_DFE`` is read from the
       error queue.
   * - ``p`` to ``p + 2``
     - Update between ``n`` and ``n + 1``, phase ``p``: products of the scaled error with the history,
       gradient step, leakage, sum and saturation. The tap is written at the end of cycle ``p + 2``.
   * - ``3 + p`` to 10
     - Pre-sum over ``b[2]`` to ``b[16]`` for symbol ``n + 1``: taps of phase ``p`` read in cycle
       ``3 + p``, complex products, lane accumulators and two adder levels. The sum is held from
       cycle 11.
   * - 6
     - Effective mode from the guard's state after ``n - 1``, step, history length. First stage of
       ``b[1] * A`` for symbol ``n + 1``.
   * - 7
     - Output stage: ``z`` from ``r``, the pre-sum and the first-tap product. Second stage of
       ``b[1] * A``, or ``16 b[1]`` in SOFT mode.
   * - 8
     - ``o_valid``. Decision offset and reciprocal product (HARD) or SOFT value, guard step.
   * - 9
     - Decision correction, level index and ``d``. ``f(n)`` is written to the history. Guard
       state, trip and loss pulses.
   * - 10
     - First-tap product of symbol ``n + 1``: ``(b[1] A)`` times the level index, or ``(16 b[1])``
       times ``f(n) / 16``.
   * - 8 to 13
     - Error and step: squares, ``P`` and ``Q``, ``z Q`` and ``c`` (SOFT) or ``z - d`` (HARD), ``e M``,
       shift, rounding and saturation. The queue entry of ``n`` is written at the end of cycle 13.
   * - 6
     - ``o_sat_tap`` of the update after ``n``.

The loop closes in four registered steps, from ``z(n)`` in cycle 7 through the decision in cycles 8
and 9 and the product in cycle 10 to ``z(n + 1)``, which is formed no earlier than cycle 11. In HARD
mode the product is the complex ``b[1] A`` times the level index ``2i + 1 - L`` (at most 7 bits),
and the only full-width multiply in the loop's decision is the slicer's reciprocal. The first
update lane writes ``b[1]`` at the end of cycle 2, and ``b[1] * A`` is formed from it in cycles 6 and
7, before the next update can change it.

The error of symbol ``n`` is due for the update after symbol ``n + D_DFE``, at least 16 cycles after
``i_valid`` of ``n``, and the queue holds eight symbols. The update after symbol ``m`` writes tap
``b[k]`` at the end of cycle ``p + 2`` and the pre-sum of ``m + 1`` reads it in cycle ``3 + p``, which
is why the latency cannot be shorter than 8 cycles.

Host writes land at the end of their cycle. A write of ``b[k]`` in phase ``p`` is used by the
pre-sum of symbol ``n + 1`` when it lands before cycle ``3 + p`` of symbol ``n``, and a write of
``b[1]`` before cycle 6. If it lands with an update write of the same tap, the host value is kept.
A restart clears the taps at the update write of each phase of its symbol, and the restart wins
over a host write of the same cycle.

Clock gates
-----------

Every register of the section sits behind a clock gate whose enable is the unit enable ``i_en`` and
the valid of its own stage, so between symbols every section clock is stopped. Only the valid
chains and the two registers of the host read port (below) run on the free clock. The section's
own clocks also follow the mode of each symbol:

.. list-table::
   :header-rows: 1

   * - Group
     - Clocked for
   * - Carry of ``r``, ``meta``, count, scheduled mode, tracking flag, restart,
       ``DFE_GUARD.EN`` and ``DFE_GUARD.LOSS``, and the ``z`` output register
     - Every symbol. In OFF mode these registers are the bypass, which keeps the latency at 8 cycles
   * - Order, leakage shift, hold flag and the other ``DFE_CTRL``, step and guard fields
     - Symbols scheduled SOFT or HARD. For an OFF symbol the later stages read them as zero
   * - History length, effective mode and step, guard state, error queue flags
     - Every symbol, because an OFF symbol clears the history and a loss request can change
   * - Pre-sum lanes
     - Symbols not in OFF mode, with a history, and not restarted
   * - ``b[1]`` coefficient, decision and fed-back value, history entry, first-tap product, error
       and step stages
     - Symbols in SOFT or HARD mode (the CMA stages in SOFT mode only)
   * - Update lanes and taps
     - Updates that are applied, restarts and host writes. A tap register is clocked only when it
       is written
   * - Slot queue
     - Phases 0 and 1 of each slot

In OFF mode the section therefore holds its taps, its history values and its error queue, and only
the bypass and the small control registers are clocked. The host read register is reloaded only
when the tap address changes or a tap was written in the cycle before, so it returns the same value
as a register loaded in every cycle. Its address copy and write flag run on the free clock, so that
a read also works in idle mode.

Idle mode lowers ``i_en`` between slots, after the pipelines have drained, so every gate above
closes and every register keeps its value. The gates of the control registers are forced open
while ``i_rst_n`` is low, so a reset reaches them behind a closed unit enable.

Loop delays
-----------

The section adds a fixed latency (``DFE_LATENCY`` = 8 cycles in ``hd_pkg``), so the loops around it
are counted to its output. The carrier loop delay ``D_CAR`` is 8 symbols and the adaptation delay
``D_ADAPT`` is 12 symbols, both package constants. The carrier's DD detector output is ready 30
cycles after the carrier's ``i_valid``. ``hd_top`` sets the carrier's ``DEC_DELAY`` to
``DFE_LATENCY``, so the carrier pushes that output into its loop queue in cycle 30, before the pop
of ``n + D_CAR`` at 32 cycles. The derotated error of symbol ``n`` reaches the adaptation unit
40 cycles after its slot starts (38 in the small build), its queue entry is written 4 cycles later,
and it is read in phase 3 of slot ``n + D_ADAPT - 1``, at least 47 cycles after slot ``n`` starts.
The source of its CMA term leaves the carrier unit 35 cycles after the slot start, four cycles after
the section output, so its CMA term is queued before the error arrives.
