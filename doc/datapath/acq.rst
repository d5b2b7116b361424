Acquisition sequencer (hd_acq)
==============================

The acquisition sequencer chooses the mode of the equalizer update, the
detector of the carrier loop and the moment of every tap restart, and it
declares lock. It watches the equalizer output and the slicer error through
leaky averages, one set per polarization, and checks them once per metric
window. Misconvergence detectors restart the taps with the centre tap moved
along a programmed list. The number of restarts in one attempt is bounded,
so every attempt ends in lock or in a reported failure within a bound given
by the registers.

The sequencer is a state machine that takes exactly one step per symbol
slot. Its decisions depend only on the symbol sequence, never on the number
of idle cycles between symbols, so you can model it symbol by symbol.

Ports
-----

======================= ========= ============ ==================================================
Port                    Direction Width        Description
======================= ========= ============ ==================================================
``i_rst_n``             in        1            Datapath reset, synchronous, active low
``i_test_en``           in        1            Forces the clock gates of the unit open
``i_en``                in        1            Unit clock enable (from ``hd_pwr``)
``i_cfg``               in        cfg_t        Committed configuration
``i_run``               in        1            ``STATUS.RUNNING``
``i_idle``              in        1            ``CTRL.IDLE``
``i_host_restart``      in        1            ``CTRL.RESTART`` pulse, in the slot-start cycle
``i_slot_start``        in        1            First cycle of a symbol slot
``i_slot_valid``        in        1            Cycle inside a symbol slot
``i_slot_phase``        in        2            Phase of the slot, 0 to 3
``i_slot_count``        in        32           Count of the symbol of the slot
``i_taps``              in        ctap_t       Taps as read by the filter (large build only)
``i_eq_valid``          in        1            Strobe of y
``i_eq_y``              in        NPOL x 32    Source of the CMA term y
``i_eq_meta``           in        33           Count and commit tag of y
``i_dec_valid``         in        1            Slicer error strobe
``i_dec_err``           in        NPOL x 32    Slicer error e = z - d
``i_dec_meta``          in        33           Count and commit tag of e
``i_llr_valid``         in        1            Strobe of the symbol entering the output unit
``i_llr_meta``          in        33           Count of that symbol
``i_dfe_valid``         in        1            Decision-feedback output strobe
``i_dfe_count``         in        32           Count of that symbol
``i_guard_loss``        in        NPOL         Loss of lock pulse of each guard
``o_eq_mode``           out       eq_mode_e    Update mode of the slot (``eq_mode``)
``o_track``             out       1            Tracking step sizes, AGC step and timing narrowing (``acq_track``)
``o_fd_mode``           out       1            1 selects the ring frequency detector (``car_fd_mode``)
``o_step_cma``          out       step_t       CMA step of the slot
``o_car_set``           out       car_set_e    Carrier gain set of the slot
``o_fe_ctl``            out       car_fe_ctl_t Frequency estimator control word of the slot
``o_restart``           out       1            Restart pulse in the slot-start cycle (``acq_restart``)
``o_restart_keep``      out       NPOL         Keep flags of that restart, 0 without a restart
``o_restart_center``    out       TAP_IDX_W    Centre tap of that restart
``o_restart_init``      out       init_mode_e  Initialization mode of that restart
``o_restart_gain``      out       NPOL x 2     Centre tap value of that restart, 1 to 3
``o_lock``              out       NPOL         Lock flags of the current slot (``status.lock``)
``o_lock_stream``       out       NPOL         Lock flags of the symbol on ``i_llr_meta`` (``acq_lock``)
``o_mse``               out       NPOL x 24    MSE of the last window (``acq_mse``)
``o_mse_valid``         out       1            Pulse when ``o_mse`` is updated
``o_disp``              out       NPOL x 24    Ring dispersion of the last window
``o_state``             out       acq_state_e  Current state
``o_restarts``          out       4            Restarts in the current attempt
``o_fail``              out       1            Failure pulse (``hw_event.acq_fail``)
``o_sat``               out       NPOL         Metric saturation events (``SAT_ACQ_METRIC_H/V``)
======================= ========= ============ ==================================================

Symbol steps
------------

The step of symbol ``n`` is taken in the last cycle (phase 3) of the slot of
``n``. It decides the state and the outputs for the slot of ``n + 1``, and
those outputs hold from the cycle after phase 3 through the end of slot
``n + 1``. A restart decided by the step of ``n`` is issued as a pulse in
the slot-start cycle of ``n + 1``, so, following the tap store's restart
rule, symbol ``n + 2`` is the first one filtered with the new taps. The
carrier loop restarts with the same pulse. Timing recovery is never
restarted.

The step of ``n`` uses the registers as committed for symbol ``n``, the
level of ``STATUS.RUNNING`` in its own cycle, and the window results whose
last symbol is ``n - ACQ_DELAY`` (``ACQ_DELAY`` = 32). The delay is fixed in
symbols and covers the pipeline from the slot to the slicer error and the
comparisons at the fastest symbol rate, and an assertion checks that every
window result is ready before its step.

The state timer ``T`` counts the slots spent in the current state,
including slot ``n``, at the step of ``n``. It is 1 in the first slot of a
state and saturates at 2^24 - 1. A state whose limit register holds ``X``
times out at the step where ``T >= X``, so it lasts exactly ``max(X, 1)``
slots unless something else ends it first.

Metrics
-------

Every metric is a leaky average over ``2^k`` symbols. For a per-symbol term
``x``, a sum ``S`` (reset to zero) is updated once per symbol as

``S = S - (S >> k) + x``

and the metric value is ``M = S >> k``. The shift ``k`` is
``max(ACQ_CTRL.METRIC_WIN, 5)``, and the window length is ``W = 2^k``.
Symbol ``m`` ends a window when its count has the low ``k`` bits all ones.
The metric values after that symbol form the window result of ``m``.

Each stream takes ``k``, the order and the comparison registers as
committed for the symbol it processes, switching at the tagged symbol like
the rest of the datapath. In the small build order code 5 counts as 4.
The widths below hold for every input. A value limited by ``min(...)`` or
``sat`` is a saturation. ``o_sat`` of a polarization pulses for every symbol
of the equalizer stream, every symbol of the error stream and every
determinant check with a saturation there, and pulses that fall in one cycle
count once.

Terms of the equalizer output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the block ``y`` is the source of the CMA term from the carrier unit, which
comes with the derotated error of the symbol. It is the equalizer output, or,
wherever the decision-feedback section runs and ``EQ_CTRL.CMA_Y`` is 0, the
section output turned back into the equalizer frame (see the carrier page).
For each polarization, with ``y = (yr, yi)`` that value for symbol ``m`` and
``y'`` that of symbol ``m - 1`` (zero before the first symbol after a reset):

============ ============================================================ ==========
Term         Definition                                                   Width
============ ============================================================ ==========
``u``        ``yr^2 + yi^2``                                               32 bits
``w``        ``min(u >> 9, 65535)``                                        16 bits
``x_pow``    ``w``                                                         16 bits
``x_kurt``   ``(w * w) >> 8``                                              24 bits
``t``        ``(u + B) >> 8``                                              25 bits
``j``        ``min((t * RINV) >> 24, J)``                                  10 bits
``dist``     ``u - (j * G + B)``                                           33 bits, signed
``a``        ``min(|dist| >> 9, 65535)``                                   16 bits
``x_disp``   ``(a * a) >> 8``                                              24 bits
``x_cr``     ``sat((yr * yr' + yi * yi') >> 9)``                           17 bits, signed
``x_ci``     ``sat((yi * yr' - yr * yi') >> 9)``                           17 bits, signed
============ ============================================================ ==========

``sat`` clamps to -65536 to 65535. The limit of ``j`` at ``J`` only picks the
outermost ring and is not a saturation. The mean symbol energy of 2^22 gives
``w`` about 8,192. The ring grid has squared radii ``(8j + 2) * a0^2`` for
``j = 0`` to ``J``, where ``a0`` is the half level spacing of the order, so
``j`` picks the nearest one. The grid is exact up to 16-QAM. At 64-QAM and
above it also contains a few radii that carry no point, and the rings are so
dense relative to the mean energy that the dispersion cannot tell an open eye
from a closed one. The MSE check in SAG decides there.

================ ============ ========== ========= ===== =======
Order            ``G``        ``B``      ``RINV``  ``J`` ``X``
================ ============ ========== ========= ===== =======
QPSK (0)         16,773,632   4,193,408  256       0     0
16-QAM (1)       3,359,232    839,808    1,278     2     20,972
64-QAM (2)       798,848      199,712    5,376     12    24,966
256-QAM (3)      197,192      49,298     21,780    56    25,906
1024-QAM (4)     48,672       12,168     88,243    240   26,138
4096-QAM (5)     12,168       3,042      352,972   992   26,195
================ ============ ========== ========= ===== =======

``G = 8 a0^2``, ``B = 2 a0^2``, ``RINV = floor(2^32 / G)``,
``J = ((L - 1)^2 - 1) / 4`` with ``L`` levels per axis, and ``X`` is the
excess kurtosis of the constellation, ``E|s|^4 / (E|s|^2)^2 - 1``, times
2^16 and rounded.

Term of the slicer error
~~~~~~~~~~~~~~~~~~~~~~~~

For each polarization, with ``e = (er, ei)`` the slicer error of symbol
``m``: ``x_mse = min(er^2 + ei^2, 2^24 - 1)``. The MSE is in squared LSBs of
the 16-bit symbol scale.

The three MSE thresholds are scaled to the order of the stream, so one
register value serves every order and an order commit needs no threshold
write. With ``S`` the scale of the order from the table below, a register
value ``V`` stands for the MSE ``(V * S) >> 16``:

``Lk = (ACQ_MSE_LOCK * S) >> 16``, ``Ls = (ACQ_MSE_LOSS * S) >> 16`` and
``Ld = (ACQ_MSE_DD * S) >> 16``.

From 64-QAM up, ``S`` follows the squared level spacing ``a0^2`` relative to
64-QAM, ``round(2^16 * a0^2 / 316^2)``. QPSK and 16-QAM keep the scale of
64-QAM, because their decision cells are so wide that a threshold scaled
with them would pass a misconverged eye (a QPSK lock threshold at the
fraction of the cell that suits 4096-QAM lies near 20 % of the mean symbol
energy). A register value is therefore an MSE in squared LSBs at QPSK to
64-QAM.

================ ========= =====================================================
Order            ``S``     Reset thresholds ``Lk``, ``Ls``, ``Ld``
================ ========= =====================================================
QPSK to 64-QAM   65,536    41,943, 62,915, 83,886
256-QAM          16,177    10,353, 15,530, 20,706
1024-QAM         3,993     2,555, 3,833, 5,111
4096-QAM         998       638, 958, 1,277
================ ========= =====================================================

Note that an error spread evenly over a decision cell already has an MSE of
``2^22 / (M - 1)`` for an order of ``M`` points (66,576 at 64-QAM, 16,448 at
256-QAM and 1,024 at 4096-QAM), so a random signal passes any higher lock or
loss threshold. The reset values of ``ACQ_MSE_LOCK`` and ``ACQ_MSE_LOSS``
stay below it at every order. ``ACQ_MSE_DD`` only gates the hand-off from SAG
and lies above it from 64-QAM up, because SAG at 256-QAM leaves an MSE
above that of a random point.

Window values
~~~~~~~~~~~~~

The window result of ``m`` holds, per polarization, ``P``, ``K``, ``D``,
``E``, ``Cr`` and ``Ci``, the metric values of ``x_pow``, ``x_kurt``,
``x_disp``, ``x_mse``, ``x_cr`` and ``x_ci``. ``o_mse`` is loaded with
``E`` when the slicer error of ``m`` has been added, with a one-cycle pulse
on ``o_mse_valid``, and ``o_disp`` with ``D`` when the equalizer output of
``m`` has been added.

Comparisons
-----------

All comparisons are made by cross-multiplication and use the registers and
order committed for symbol ``m``, except ``ACQ_DET_FRAC``, which is taken as
committed for symbol ``m + 1``. Products are exact.

================= ================================================================ ==========================
Result            Rule                                                             Meaning
================= ================================================================ ==========================
good              ``E < Lk``                                                        MSE below lock threshold
bad               ``E > Ls``                                                        MSE above loss threshold
high              ``E > Ld``                                                        MSE above hand-off
                                                                                    threshold
open              ``D * 2^16 < h * P``, ``h = (ACQ_DISP_OPEN * P) >> 16``           eye open, normalized
                                                                                    dispersion below
                                                                                    ``ACQ_DISP_OPEN / 2^24``
ring              ``Tk > 0`` and ``K * 2^8 < g * P``,                               single fuzzy ring
                  ``Tk = (ACQ_KURT_FRAC * X) >> 16``,
                  ``g = ((2^16 + Tk) * P) >> 16``
line              ``ACQ_LINE_FRAC > 0`` and ``Cr^2 + Ci^2 > Lp^2``,                 capture on a spectral line
                  ``Lp = (ACQ_LINE_FRAC * P) >> 16``
================= ================================================================ ==========================

The ring detector fires when the excess kurtosis of ``|y|`` falls below the
fraction ``ACQ_KURT_FRAC / 2^16`` of the order's own excess kurtosis. It is
off for QPSK, whose points lie on one ring. The line detector fires when
``|E[y(m) conj(y(m-1))]|`` is above the fraction ``ACQ_LINE_FRAC / 2^16`` of
``E|y|^2``.

Singular butterfly
~~~~~~~~~~~~~~~~~~

The large build also checks the determinant of the 2x2 butterfly response.
During the slot of symbol ``m + 1`` the unit reads every tap as the filter
reads it (tap ``k`` in phase ``k mod 4``), which gives the taps filtered for
symbol ``m + 1``. For each path ``q`` (HH, HV, VH, VV) it forms the sums at
DC and at a quarter of the half-symbol rate,

``A_q = sum_k w_q[k]`` and ``Q_q = sum_k (-j)^k w_q[k]``,

both exact, and then for each of the two sums separately:

============= ====================================================================
Value         Definition
============= ====================================================================
``s_q``       ``sat16(sum >> 3)`` per component, 16 bits signed
``Dt``        ``s_HH * s_VV - s_HV * s_VH``, complex
``d``         ``Dt >> 16`` per component, 18 bits signed
``dd``        ``dr^2 + di^2``
``nH``        ``(|s_HH|^2 + |s_HV|^2) >> 16``
``nV``        ``(|s_VH|^2 + |s_VV|^2) >> 16``
``gd``        ``(ACQ_DET_FRAC * nH) >> 16``
============= ====================================================================

The butterfly is singular at that frequency when ``dd < gd * nV``, and the
detector fires when it is singular at both frequencies. A unit centre tap
on both direct paths gives ``s`` = 4,096, ``d`` = 256, ``dd`` = 65,536 and
``nH = nV`` = 256, so with ``ACQ_DET_FRAC`` = 0x8000 the butterfly counts as
singular once ``dd`` falls below 32,768. A saturated tap sum raises
``o_sat`` of the output row (H for HH and HV, V for VH and VV). The small
build has no determinant, and the detector never fires there.

States
------

With ``ACQ_CTRL.SEQ_EN`` = 1 the outputs follow the state of the slot.

=========== ============== ============ ============== ===================
State       ``o_eq_mode``  ``o_track``  ``o_fd_mode``  Limit
=========== ============== ============ ============== ===================
IDLE        EQ_HOLD        0            FD_EN          none
SETTLE      EQ_HOLD        0            FD_EN          ``ACQ_T_SETTLE``
WHITEN      EQ_WHITEN      0            FD_EN          ``ACQ_T_WHITEN``
CMA         EQ_CMA         0            FD_EN          ``ACQ_T_CMA``
SAG         EQ_SAG         0            0              ``ACQ_T_SAG``
DD          EQ_DD          0            0              ``ACQ_T_DD``
LOCKED      EQ_DD          1            0              none
HOLDOFF     EQ_HOLD        0            FD_EN          ``ACQ_T_HOLDOFF``
=========== ============== ============ ============== ===================

FD_EN is ``CAR_CTRL.FD_EN`` as committed, and 0 while ``CAR_FE.EN`` is set. The sequencer keeps a restart
count ``R`` (``o_restarts``), a list index ``L`` into the eight entries of
``ACQ_CENTER0`` and ``ACQ_CENTER1``, and per polarization a count ``G`` of
consecutive good windows and a count ``B`` of consecutive bad windows, both
saturating at 15.

A step evaluates a window when symbol ``n - ACQ_DELAY`` ended a window and
``T >= W + ACQ_DELAY`` with ``W`` of that window, which means the whole
window lies inside the current state. ``LOCK_WINDOWS`` and ``LOSS_WINDOWS`` of 0 count as 1.

The step of ``n`` applies the first rule that matches:

1. ``SEQ_EN`` = 0 or ``STATUS.RUNNING`` = 0: go to IDLE.
2. IDLE: go to SETTLE with ``R`` = 0 and ``L`` = 0.
3. SETTLE, on timeout: go to WHITEN with an attempt restart.
4. WHITEN, on timeout: go to CMA.
5. CMA, SAG or DD, evaluating a window where the butterfly detector fires:
   butterfly restart.
6. CMA, SAG or DD, evaluating a window where the ring or line detector of
   any polarization fires: moving restart.
7. CMA evaluating a window where every polarization is open: go to SAG.
8. SAG evaluating a window where no polarization is high: go to DD.
9. DD evaluating a window where every polarization's ``G``, counted with
   this window, reaches ``LOCK_WINDOWS``: go to LOCKED with every lock flag
   set.
10. CMA, SAG or DD, on timeout: moving restart.
11. LOCKED: see below.
12. HOLDOFF, on timeout with ``AUTO_RETRY`` = 1: go to SETTLE with ``R`` = 0
    and ``L`` = 0. Without ``AUTO_RETRY`` the state is kept until rule 1
    applies.

A step that matches none of these stays in its state. If it stays in DD and
evaluates a window, it updates ``G`` of every polarization (plus one if good,
else zero). Every restart and every change of state restarts ``T`` and
clears ``G`` and ``B``. Rule 1 leaves ``R`` and ``L`` as they are, so
``o_restarts`` keeps the count of the last attempt until the next one
starts. The lock flags are 0 in every
state but LOCKED.

Restarts
~~~~~~~~

================= =========================== ====================== ===========
Restart           Centre                      Init mode              Next state
================= =========================== ====================== ===========
attempt           entry 0 (``L`` = 0)         INIT_CENTER            WHITEN
moving            entry ``(L + 1) mod 8``     INIT_CENTER            WHITEN
butterfly         entry ``L`` (unchanged)     INIT_AUTO              CMA
================= =========================== ====================== ===========

A moving restart sets ``L`` to ``(L + 1) mod 8``, so the list wraps after
entry 7. Every restart with INIT_CENTER writes the centre tap of each direct
path with the gain of its polarization (see `Centre gain`_), which is 1 for
the attempt restart. The butterfly restart keeps the centre, because the tap store
reflects the rows about it, and INIT_AUTO keeps the row that carries its own
polarization. Moving and butterfly restarts count against the bound. If
``R < MAX_RESTARTS`` the restart is issued and ``R`` is incremented.
Otherwise no restart is issued, ``o_fail`` pulses for one cycle in the
slot-start cycle of ``n + 1`` and the sequencer goes to HOLDOFF. The attempt
restart is not counted.

Centre gain
~~~~~~~~~~~

The sequencer keeps a gain ``Ap`` per polarization, 1, 2 or 3, which is the
value of the centre tap that a moving restart writes on the direct path of
that polarization (HH for H, VV for V), in units of 1.0. A reset and every
attempt restart set ``Ap`` to 1. While ``R`` = 0, every step taken in WHITEN
that evaluates a window sets ``Ap`` from the power ``P`` of that window,
whatever rule the step applies:

======================================== ========
Condition                                ``Ap``
======================================== ========
``6 * P < 2^13``                         3
otherwise ``5 * P < 2^14``               2
otherwise                                1
======================================== ========

Because ``R`` = 0 only before the first counted restart, the gain is measured
in the first whitening of the attempt, which always starts from a unit centre
tap, and it then holds for the rest of the attempt. The gain exists because
the AGC sets the power of signal and interference together. With a CW tone
10 dB above the data, whitening notches the tone but leaves the signal about
10 dB below the mean symbol energy (``P`` near 1,000 instead of 8,192). CMA
and stop-and-go then raise the gain along the input correlation, which
favours the residual tone by its power ratio, so they capture the tone again
and the line detector restarts the attempt. A whitening that starts from a
centre tap of 3.0 ends near the mean symbol energy, and CMA then shrinks the
taps, which pushes the tone down further. When the whitening is shorter than
``W + ACQ_DELAY`` slots no window is evaluated in it, and ``Ap`` stays 1.

The butterfly restart writes no centre value, and a host restart writes 1.0.
``o_restart_gain`` follows the rules of ``o_restart_center``.

Note that the notch also removes the part of the signal spectrum around the
tone, which the 32-symbol span cannot restore. In the model at 16-QAM and
30 dB the MSE after lock stayed between 2.3 % and 2.9 % of the mean symbol
energy with the tone 10 dB above the data, so ``ACQ_MSE_LOCK`` and
``ACQ_MSE_LOSS`` must lie above that (and below the 6.7 % of a random
signal) for the link to lock in that case. Use ``ACQ_MSE_LOCK`` = 0x28F5C
(4 %) and ``ACQ_MSE_LOSS`` = 0x33333 (5 %) there. With these values and
``ACQ_T_WHITEN`` = 8,000, four seeds of the model locked between symbols
34,800 and 64,600, after one or two moving restarts.

CMA gears
~~~~~~~~~

With ``ACQ_SCHED.GEAR_EN`` set, the sequencer chooses the CMA step itself in four
gears, from a large step that opens the eye quickly to a small one whose
excess error is low. Gear 0 is taken at every entry to CMA and at every
restart. A step in CMA that evaluates a window, applies none of the rules
that leave CMA or restart, and finds the dispersion of every polarization below the level of the
current gear moves to the next gear. Gear 3 is the last. The rule is the
``open`` comparison with the gear's level in place of ``ACQ_DISP_OPEN``:

``D * 2^16 < ((ACQ_DISP_GEARg * P) >> 16) * P``

with ``g`` the gear of the step that evaluates the window (gear 2 is used
for gear 3). The comparison is made for the three levels at every window,
so the window need not lie in one gear. In gear ``g`` the step of every CMA
update is the step of gear ``g`` in ``ACQ_STEP_GEAR0`` and
``ACQ_STEP_GEAR1`` in place of ``STEP_CMA``, and ``o_step_cma`` carries it.
The gears leave the state timer alone, so the verdict bound below is
unchanged. Without ``GEAR_EN``, and with the sequencer off, ``o_step_cma``
is the committed ``STEP_CMA``, so a host-forced CMA runs at that step.

For Gaussian error at 256-QAM the dispersion is about 217,000 at an MER of
10 dB, 90,000 at 12 dB, 62,000 at 14 dB and 35,000 at 16 dB, in the units of
``ACQ_DISP_OPEN``.

With ``GEAR_EN`` set, rule 7 also needs the last gear, so CMA never hands off
to SAG before it has run at least one window in gear 3.

Frequency estimator run
~~~~~~~~~~~~~~~~~~~~~~~

With ``CAR_FE.EN`` and ``SEQ_EN`` set, the sequencer runs the fourth-power
estimator of the carrier section in place of the ring detector. It sends the
control word ``ctl`` of each slot on ``o_fe_ctl`` and keeps a run state: the
stage ``s`` (0 to ``CAR_FE.LAST``), the symbol ``c`` within the stage, a gap
count ``g`` and a flag ``done``. With ``B`` and ``N`` the fields of stage
``s`` in ``CAR_FE_STAGES``, a stage has ``2^(B+N)`` symbols.

* A run starts in CMA, at the first slot whose state timer ``T`` is at least
  ``CAR_FE.START`` while ``done`` is 0 and no stage runs. That slot is symbol
  ``c = 0`` of stage 0.
* Each symbol of a stage has ``acc`` set and ``b = B``. It has
  ``block_end`` set when the low ``B`` bits of ``c`` are all ones,
  ``first_block`` when ``c >> B`` is 0, and ``stage_end`` when
  ``c = 2^(B+N) - 1``.
* The ``CAR_FE_GAP - 1`` slots after ``stage_end`` carry no ``acc``. The next
  slot carries ``load``. If ``s`` was the last stage, ``done`` is set in that
  slot. Otherwise the same slot is ``c = 0`` of stage ``s + 1``.
* ``quiet`` is set in every slot while ``done`` is 0, the load slot of the
  last stage included.

With ``CAR_FE.EN`` or ``SEQ_EN`` clear, every field of ``o_fe_ctl`` is 0.

A restart of any kind, a change to IDLE, the entry to idle mode and a
software reset drop a running stage or gap, so the run starts again from
stage 0 when the start rule next holds. Every restart and a change to IDLE
also clear ``done``, while idle mode leaves it, so a run that has ended is
not repeated after an idle period. With ``CAR_FE.EN`` set, rule 7 also needs
``done``, so CMA never hands off to SAG before the last stage has loaded, and
``o_fd_mode`` is 0 in every state, so the loop runs the DD detector once it
is no longer quiet, with the gains of the carrier schedule.

The word of a slot is formed from the run state of that slot and the registers committed for it,
like ``o_fd_mode``, and the step of the slot advances the run. ``b`` carries ``B`` in every slot
with ``acc`` set and is 0 in the others. A host restart drops the run from the slot of its own pulse,
so the start rule can start a new run in that same slot, and a restart of the sequencer drops it from
the slot of its pulse, the one after its step. A step with ``CAR_FE.EN`` clear drops the run and
clears ``done``. Once started, a run goes on in every state until one of these events drops it, so
it also goes on in HOLDOFF after a failure.

The restart keeps the frequency integrator where the estimate is still
valid. With ``CAR_FE.EN`` set, ``o_restart_keep[p]`` is 1 for a moving
restart that the ring detector or a timeout started, and for H in a
butterfly restart. It is 0 for V in a butterfly restart, for a moving restart
in whose window the line detector of either polarization fired (the estimate
may be the tone's), for the attempt restart and for a host restart. With
``CAR_FE.EN`` clear it is always 0.

Carrier schedule
~~~~~~~~~~~~~~~~

With ``ACQ_SCHED.CAR_SCHED`` set, the sequencer also chooses the carrier
loop's gains and detector weight for every slot, in place of the committed
``CAR_GAIN``, ``CAR_FD.KF`` and ``CAR_CTRL.DD_WEIGHT``. It sends the set
of the slot on ``o_car_set``, and the carrier unit takes the gains of that
set from its own committed copy of the registers for the slot's symbol:

=============================== ========== ============== ============== ============== ==========
State                           Set        kp             ki             kf             DD_WEIGHT
=============================== ========== ============== ============== ============== ==========
CMA in gears 0 to 2, and the    PULL (1)   ``CAR_GAIN``   ``CAR_GAIN``   ``CAR_FD``     1
states before CMA
CMA in gear 3, SAG and DD       LOW (2)    ``CAR_GAIN``   ``CAR_GAIN``   ``CAR_KF_LOW`` 1
LOCKED                          TRACK (3)  ``CAR_TRACK``  ``CAR_TRACK``  ``CAR_KF_LOW`` 0
=============================== ========== ============== ============== ============== ==========

The frequency gain is lowered in the last CMA gear because the pair
difference of the ring detector must be averaged down for at least 400
symbols before the DD detector takes over, and gear 3 lasts at least one
window. The weighted DD detector pulls in from beyond the raw detector's
false lock, and the raw detector tracks with less self-noise once the eye
is open. With ``CAR_SCHED`` clear, or with the sequencer off, the set is
HOST (0) and the committed values apply. The unit samples the set of each slot with its
detector mode and looks it up by the count of the arriving symbol, so the gains of a symbol are
those of its own slot.

Lock and loss
~~~~~~~~~~~~~

In LOCKED each window evaluation updates ``G`` and ``B`` of every
polarization. ``B`` counts consecutive bad windows, and ``G`` consecutive
good ones. A set lock flag clears when its ``B`` reaches ``LOSS_WINDOWS``,
and a clear one sets again when its ``G`` reaches ``LOCK_WINDOWS``. When no
flag is left set after the step, the sequencer goes to SETTLE with ``R`` = 0
and ``L`` = 0 and acquires again. A polarization that fades alone therefore
drops its flag while the other keeps tracking.

The error-propagation guard of a decision-feedback section can also clear a
flag. The step of slot ``n`` takes the guard's request after symbol
``n - ACQ_DELAY``, in every step and not only at windows. In LOCKED a
polarization with the request loses its flag and its ``G`` is cleared, and
when no flag is left set the sequencer goes to SETTLE as above. In every other
state the request is ignored. The section pulses the request after symbol
``m`` on ``i_guard_loss`` in the cycle after ``i_dfe_valid`` of ``m`` (with
``i_dfe_count`` = ``m``), and the sequencer keeps it by count for
``2 * ACQ_DELAY`` symbols.

When ``CTRL.IDLE`` has been 1 in any cycle since the previous step, the step
in LOCKED goes to DD with the flags clear and evaluates no window, so lock is
confirmed again after idle mode before it is reported.

``o_lock`` carries the flags of the current slot and feeds ``STATUS.LOCK_H``
and ``STATUS.LOCK_V``, whose changes raise the LOCK and LOSS interrupts.
``o_lock_stream`` carries the flags of the slot of the symbol on
``i_llr_meta`` in the cycle of ``i_llr_valid``, so the TUSER lock bit of a
beat is the flag of that symbol's own slot.

Channels the equalizer cannot open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An echo later than the span of the equalizer cannot be cancelled, and its
power adds to the MSE like noise. An echo 6 dB below the direct path carries
a quarter of the signal power and leaves an MSE near 25 % of the mean symbol
energy, far above any usable ``ACQ_MSE_LOCK``. No window is then good, so no
lock is declared, and every attempt ends with ``o_fail`` after
``MAX_RESTARTS`` counted restarts, within the verdict bound below. HOLDOFF follows, and with ``AUTO_RETRY`` a new
attempt starts after it. An echo beyond the span that is weak enough to
leave the MSE below ``ACQ_MSE_LOCK`` only lowers the MER, and lock follows
as on a clean channel. The same holds for a strong echo inside the span that
the linear equalizer cannot invert well enough.

Acquisition budget at 256-QAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make target-acq`` prints a float budget for every channel of the target
beside the bit-true result. The channel, the noise at 30 dB and the front
end and timing loop of the floating-point chain give the half-symbol samples
of both polarizations at zero carrier offset. The bound is the least-squares
Wiener (MMSE) solution of the 64-tap T/2 butterfly over about 46,000 symbols with
the transmitted symbols known, taken at the best equalizer delay, and it is
given as the MER of the worse polarization, ``10 log10(Es / MMSE)``. The
same samples then drive a float CMA from a centre spike through four step
gears, followed by SAG and DD on an ideal carrier, with the update delay of
the chain. The MER after each stage is measured over its last 2,048 symbols
after the best complex gain and delay.

The noise is limited to 1.5 times the symbol rate by the filter of the
top-level testbench, so Es/N0 is 30 dB in the band that the down-converter
passes, as the specification assumes.

DD can only declare lock when the slicer MSE stays below ``Lk``
for ``LOCK_WINDOWS`` windows. The hand-off threshold is the MER whose
slicer MSE equals ``Lk`` for Gaussian error, with the decision
errors folded back into the cells. For 256-QAM and ``Lk`` =
12,000 (``ACQ_MSE_LOCK`` = 48,615) it is 24.54 dB, so a channel whose bound lies below it cannot lock
at that threshold whatever the loops do. A channel above it can lock only
if CMA and SAG bring the eye close enough to the bound for DD to finish.

Beside the linear bound, ``make target-acq`` prints three figures of the decision-feedback section
(see the decision-feedback section) with its 16 symbol-spaced taps:

* DFE: the joint MMSE of the butterfly and the section, fed with the transmitted symbols, at the
  best decision delay.
* blind: the same at the reference symbol that the float CMA settles on, which is the delay that a
  blind start reaches.
* SOFT: the MSE of the recursion that feeds back its own output, with the feedback taps of the
  blind solution and feed-forward taps refitted for the recursion, or unstable when a root of the
  recursion lies outside the unit circle. It is a reachable figure, not an optimum.

The budget of the 40 seeds and the nonminimum-phase echo is summarized below, with every figure
taken on the worse polarization. The blind end is the MER at the end of the float blind schedule
(see `Blind schedule with decision feedback`_), and the last column counts the seeds that end at or
above the hand-off threshold. The bounds are from ``make target-acq`` with the section OFF, and the
last two columns from ``python3 scripts/acq_target.py acq --schedule``, which runs the schedule alone
on the same samples.

================ ============= ============= ============= ============= ============
Echo delay       Echo level    Linear bound  DFE bound     Blind end     Seeds above
================ ============= ============= ============= ============= ============
1 to 4 symbols   -6 to -4 dB   26.4 to 27.5  27.5 to 28.2  26.3 to 27.1  4 of 4
1 to 4 symbols   -4 to -2.5 dB 25.9 to 27.4  27.3 to 28.4  23.0 to 26.8  4 of 6
1 to 4 symbols   -2.5 to -1 dB 16.4 to 24.4  27.4 to 27.9  16.0 to 17.9  0 of 3
4 to 7 symbols   -6 to -4 dB   24.5 to 27.1  26.9 to 28.4  25.5 to 26.6  5 of 5
4 to 7 symbols   -4 to -2.5 dB 22.8 to 25.7  26.8 to 28.2  25.3 to 26.3  4 of 4
4 to 7 symbols   -2.5 to -1 dB 16.6 to 22.1  26.5 to 27.7  16.6 to 21.1  0 of 4
7 to 10 symbols  -6 to -4 dB   20.2 to 23.9  25.9 to 27.9  19.9 to 24.4  0 of 6
7 to 10 symbols  -4 to -2.5 dB 17.1 to 19.3  25.4 to 27.6  18.3 to 24.3  0 of 4
7 to 10 symbols  -2.5 to -1 dB 13.7 to 16.2  26.6 to 27.4  13.5 to 18.1  0 of 4
================ ============= ============= ============= ============= ============

With the noise in the band, 15 seeds have a linear bound at or above the hand-off threshold, and the
others lie down to 13.7 dB for a -1.7 dB echo 8.8 symbols late. The DFE bound lies between 25.4
and 28.5 dB and the blind figure between 24.8 and 27.6 dB on every seed, so the section lifts every
channel of the set above the threshold when its decisions are right. The SOFT
figure reaches the threshold on 32 seeds. The nonminimum-phase echo has a linear bound of 17.3 dB, a
DFE bound of 27.5 dB and an unstable SOFT recursion, as the echo is stronger than the direct path.

The float CMA alone, through its four gears and then SAG and DD at 2^-16, reaches at most 20.9 dB
(seed 25), so with the linear equalizer and that schedule no seed reaches the threshold.

Blind schedule with decision feedback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The feedback mode of every symbol follows the sequencer state through the mode fields of
``DFE_CTRL`` (see the decision-feedback section). The RTL sequencer has one equalizer step per state
and ``DFE_CTRL`` one feedback mode per state, so ``make target-acq`` programs the schedule below at
256-QAM. The float budget runs the same steps and modes for the lengths of the state timers, from a
centre spike on the same samples as the bound, with the update delays of the chain and an ideal
carrier.

========= ============== ============= ============== ================
State     Equalizer step Feedback mode Feedback step  Timer (symbols)
========= ============== ============= ============== ================
CMA       2^-14          SOFT          2^-13          24,000
SAG       2^-14          HARD          2^-14          18,000
DD        2^-15          HARD          2^-14          16,000
LOCKED    2^-18          HARD          2^-18
========= ============== ============= ============== ================

In register terms this is ``MODE_CMA`` = 1, ``MODE_SAG``, ``MODE_DD`` and ``MODE_TRACK`` = 2,
``FALLBACK`` = 1, ``DFE_STEP_SOFT`` = 2^-13 and ``DFE_STEP_HARD`` = 2^-14, with ``EQ_STEP_TRACK``,
``DFE_STEP_TRACK`` and the guard at their reset values. The guard is left off, because no threshold
of its statistic separates error propagation from correct feedback (see the decision-feedback
section). ``CAR_CTRL.DD_WEIGHT`` is left clear, because setting it changed nothing in the bit-true
runs described below.

An earlier float schedule changed the step and the feedback mode inside each state (CMA with the
section OFF for 4,000 symbols and then SOFT in three gears, SAG and DD with HARD feedback in two gears
each). It brought 14 of the 40 seeds to the hand-off threshold, but the RTL cannot run it. The
one-step schedule was chosen among five variants of the float budget on eight seeds, run with the
schedule edited in ``DFE_SCHEDULE``. The table gives the MER at the end of each variant:

* A, the schedule above.
* B, as A with DD at 2^-16.
* C, as B with CMA at 2^-13 and every feedback step at 2^-13.
* D, as B with the section OFF in CMA.
* E, as B with CMA for 8,000 symbols, SAG for 24,000 and DD for 20,000.

==== ======= ======= ============ ====== ====== ====== ====== ======
Seed Delay   Level   Linear bound A      B      C      D      E
==== ======= ======= ============ ====== ====== ====== ====== ======
0    6.73    -4.65   24.52        26.57  25.75  18.84  15.84  23.94
6    5.84    -4.28   25.21        26.41  24.23  19.09  15.43  21.97
8    3.94    -1.06   16.40        15.99  16.00  16.24  10.61  10.94
11   2.16    -3.50   26.17        23.01  21.22  18.40  19.93  22.28
13   8.78    -1.72   13.71        14.70  14.93  14.84  7.66   10.15
20   3.52    -3.69   26.07        23.98  22.46  18.93  18.76  20.16
25   2.45    -6.00   27.50        27.13  26.56  19.24  26.45  26.67
33   4.99    -3.16   22.84        26.22  24.81  19.31  15.42  18.83
==== ======= ======= ============ ====== ====== ====== ====== ======

SOFT feedback in CMA is needed on every seed but 25, the weakest echo, and the shorter CMA of E
loses 1.8 to 6.0 dB on six of the eight seeds. Steps of 2^-13 hold every seed below 19.4 dB. DD at
2^-15 ends six seeds 0.6 to 2.2 dB higher than at 2^-16, and seeds 8 and 13, whose strong echoes
hold them near 15 dB, gain nothing from it.

Over the 40 seeds, 17 end this schedule at or above the hand-off threshold (seeds 0, 2, 3, 6, 16, 22,
24, 25, 26, 29, 30, 32, 33, 35, 36, 38 and 39), at 25.3 to 27.1 dB, against 14 with the earlier gear
schedule. Seeds 11 and 20 have a linear bound above the threshold but end at 23.0 and 24.0 dB,
although the gear schedule reached both. Every echo of -2.5 dB or stronger, and every echo later
than 7 symbols, ends between 13.5 and 24.4 dB, far below its DFE bound, and the nonminimum-phase
echo ends at 9.0 dB. The schedule is therefore 21 seeds short of the target even in the
floating-point chain.

The bit-true chain does not follow the float budget, for the three reasons below. They were found
on seeds 0 and 2 with the schedule above.

* SAG did not hand off to DD while rule 8 required the slicer MSE of every polarization to be at
  or below ``ACQ_MSE_LOSS`` (16,000 at 256-QAM, just below the 16,448 of a random point). Even with the
  carrier pinned (zero offset, detector off, ``KI`` = 0), SAG at 2^-14 or 2^-15 stays at an MSE of
  17,500 to 20,000 for the whole of ``ACQ_T_SAG``, so every attempt times out in SAG and restarts.
  The float SAG ends these seeds at 21.5 and 22.0 dB, and the float DD, entered on time, takes them
  to 26.3 and 26.6 dB. ``ACQ_MSE_LOSS`` cannot be raised, because it also declares the loss of lock,
  so the hand-off now has a threshold of its own, ``ACQ_MSE_DD``, set to 24,576 at 256-QAM by
  ``make target-acq``. With the CMA term taken from the section output (see below) and
  the carrier pinned, single runs of the bit-true model on seeds 0 and 2 still did not lock. The
  dispersion of ``z`` opens after 5,000 to 7,000 symbols of CMA, with or without the CMA gears, and
  SAG then stays above an MSE of 17,200. With ``ACQ_MSE_LOSS`` at 18,000 for a trial, DD
  followed and stayed at 16,500 to 18,500. Forced by the host after 24,000 symbols of CMA instead,
  SAG ends seed 0 at 21.3 dB and DD reaches 26.4 and 26.7 dB, with the carrier loop closed from the
  phase that CMA left (``KP`` 4 x 2^-1, ``KI`` 0). The sequencer therefore needs a longer CMA before
  SAG as well as a hand-off threshold of its own.
* CMA and SAG worked against the section while ``hd_adapt`` formed the CMA term, and the sign that
  gates SAG, from the equalizer output ``y`` ahead of the section, and the sequencer took its terms
  from ``y`` too, whereas the float budget forms them from the section output ``z``. A CMA term of
  ``y`` asks the butterfly to cancel the post-cursor that the section already removes, so CMA ends
  3.4 dB lower on seed 0 and SAG nearly 6 dB lower (see `CMA term behind the section`_). The block
  now takes the term from ``z`` at the reset value of ``EQ_CTRL.CMA_Y``, and ``CMA_Y`` set gives
  the earlier behaviour. This is also why DD did not converge in an earlier trial with ``ACQ_MSE_LOSS`` raised
  to 24,576. SAG then handed off about 2,000 symbols after it started, from an eye near 16 dB, and
  DD stayed at an MSE of 16,900 to 20,000, because DD at 256-QAM cannot open an eye that closed.
* The carrier loop does not acquire, and no schedule of its gains can make it acquire. The ring
  frequency detector has no usable output at the MER that blind CMA reaches at 256-QAM (see
  `Frequency detector at 256-QAM`_).

CMA term behind the section
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``python3 scripts/acq_target.py compare`` runs the float budget and the bit-true model stage by
stage on the same half-symbol samples, those of the bit-true front end and timing loop at zero
offset. The schedule is forced by the host: CMA with SOFT feedback for 24,000 symbols from a centre
spike, then SAG for 18,000 and DD for 16,000 symbols with HARD feedback, with the steps of the table
above. The carrier loop is open, and both chains turn the taps onto the transmitted phase at the end
of CMA. The MER of H and V at the end of each stage, in dB:

==== ===== ============= ============= ============= =============
Seed Stage Float         Float ahead   Bit-true      Bit-true z
==== ===== ============= ============= ============= =============
0    CMA   16.50, 15.77  13.37, 13.34  13.13, 13.08  16.17, 15.43
0    SAG   22.45, 21.52  16.57, 16.26  16.64, 16.32  21.97, 21.79
0    DD    26.61, 26.88  16.75, 16.72  16.78, 16.79  26.53, 26.89
2    CMA   16.05, 15.97  15.18, 15.49  14.98, 15.30  15.84, 15.77
2    SAG   21.73, 22.25  21.13, 21.37  20.82, 21.83  20.89, 22.44
2    DD    26.29, 26.65  25.24, 25.48  25.12, 25.70  26.21, 26.62
==== ===== ============= ============= ============= =============

Float ahead is the float budget with the CMA term taken ahead of the section, as ``hd_adapt`` takes
it with ``CMA_Y`` set, and it follows the bit-true chain within 0.5 dB at every stage. The widths and roundings of the
taps, the accumulators, the steps, the DD error and the section, and the update delays, are
therefore not the cause. Bit-true is the model with ``CMA_Y`` set, and bit-true z the model at the
reset value of ``CMA_Y``, which follows the float budget within 0.1 dB at the end of DD. The table
was measured before the RTL took the term from ``z``, with the model's earlier setting of the same
arithmetic, and was not run again.

With ``EQ_CTRL.CMA_Y`` at its reset value 0, the block and the model turn ``z`` back into the
equalizer frame with the rotator's phase (rounded and clamped like the derotated error) for every
polarization whose section is not OFF. The update engine takes that value in place of ``y`` for its
CMA term and its SAG gate, and the sequencer for its terms. Symbols with the section OFF, and so
every WHITEN symbol, still take ``y``, so a run with the section OFF is unchanged. The carrier unit
turns the section output back as it leaves the section, 35 cycles after the slot start, so the CMA
term is queued before the derotated error of the symbol arrives at 40 cycles and ``D_ADAPT`` did not
have to change. The sequencer's terms come 22 cycles later than from the equalizer output, well
inside the 32 symbols of ``ACQ_DELAY``.

Frequency detector at 256-QAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``python3 scripts/acq_target.py fd`` feeds the model's ring detector (``fd_span`` 8,
``fd_ring_tol`` 128) with 32,000 random 256-QAM symbols plus Gaussian error, either turned by a
frequency word of 136,930 per symbol (the 0.82 % of seed 2) or not turned:

========= ====== ================= ================= ==================
MER       Pairs  Mean, turned      Mean, not turned  Spread of one pair
========= ====== ================= ================= ==================
no error  2,134  -11,717           0                 1,632
30 dB     993    -2,308            -249              24,767
20 dB     861    -1,369            1,710             26,472
16 dB     947    -1,161            -980              26,978
========= ====== ================= ================= ==================

At 30 dB the mean stands 2.9 standard errors from zero after 32,000 symbols, which agrees with the
capture in 47,000 to 52,000 symbols on ideal equalizer output given in the carrier section. At 20
and 16 dB the turned and the still symbols cannot be told apart, because the energy of a noisy
symbol no longer selects the diagonal points. Blind CMA ends seeds 0 and 2 between 13 and 16.5 dB
(table above), and the float CMA of the budget reaches at most 20.9 dB on any seed, so during CMA the
detector gives the loop noise and no pull. A schedule of ``KP``, ``KI`` and ``KF`` only scales that
output. In single runs of the bit-true model on seed 2 (-0.82 %) with the CMA term from ``z``, the
frequency words stayed within 45,000 of zero against the 136,930 needed, or ran away from it, with
each of these settings:

* the model's CMA gears and carrier schedule (``KF`` 2^-4, then ``KF_LOW`` 2^-8 from the last gear
  on), with the detector on the rotator output,
* the same with the detector fed ``z`` in a trial change of the model, with ``KF`` at 2^-4 or 2^-6,
* the detector off, ``DD_WEIGHT`` set, and ``KI`` at 13 x 2^-7, or at 13 x 2^-5 with ``KP`` at
  8 x 2^-1 (the words then ran to 330,000),
* the target's gains with the offset cut to -0.2 %.

The target's offsets therefore need a frequency detector that works at 13 to 17 dB, or a frequency
estimate made after the eye has opened, before any gain schedule can help.

``make target-acq`` with this schedule and the CMA term from ``z`` (``python3 scripts/acq_target.py acq
--jobs 3``) locked none of the 40 seeds within 60,000 symbols and missed the nonminimum-phase echo.
Every channel ended in CMA or SAG, after one to three restarts on all seeds but 29 and 34, which used
all eight. ``make target-acq`` with the section OFF locked 0 of 40 seeds in the previous release.

Frequency estimator settings at 256-QAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The settings of the fourth-power estimator and of the blind schedule around it were chosen in the
floating-point chain on the 41 channels of ``make target-acq``, with the target's own stimulus and
carrier offsets. The chain runs the float front end, timing loop, butterfly, section, carrier loop and
estimator (``FrequencyLadder`` of the float model), and the sequencer is reduced to CMA, SAG and DD with
the window metrics, one attempt without restarts, and no ring, line or butterfly detector. A lock
counts when it comes within 60,000 symbols and no window around it has more than half of its
decisions wrong. These runs were made with a study script that is not kept in the repository, so the
table gives their settings in place of a command. Except where stated, CMA runs at 2^-14 with SOFT
feedback at 2^-13 and SAG at 2^-14 with HARD feedback at 2^-14, and after the last load the carrier
loop runs the weighted DD detector with ``KP`` 4 x 2^-1 and ``KI`` 0.

The estimator leaves every seed within a few tens of words of its offset when its first stage is long
enough, when it takes the section output in place of the rotator output and when it runs at the end of
CMA. The first stage sets
the range of the next one: with 64 blocks of 8 symbols its error often exceeds the 32,768 words that a
stage of ``B`` = 6 can resolve, and the later stages then settle a multiple of 65,536 words away. The
rotator output still carries the post-cursor echo that the section removes, which doubles that error.
The DD loop that follows can pull in only about 250 words, and the integral path of the reset
``CAR_GAIN`` (``KI`` 2^-7) turns the detector noise of a 13 to 20 dB eye into a frequency walk of
thousands of words even from the exact frequency, so the pull-in gains must leave the integral path off.
Stopping the section for the run interrupts SOFT CMA and costs most of the locks, while the section in
SOFT needs no correction of its taps at the loads.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Settings of the run
   * - DD pull-in with ``KP`` 1 and ``KI`` 2^-7
     - none, 0 of 6 seeds lock from the exact frequency, and the word of the worse polarization ends
       1,357 to 9,520 away
     - seeds 0, 2, 3, 6, 25 and 33, CMA for 24,000 symbols with the carrier open at the true word plus
       the residual, loop closed at the entry to SAG, SAG for 18,000 symbols, DD at 2^-15 with HARD at
       2^-14
   * - DD pull-in with ``KP`` 4 x 2^-1 and ``KI`` 0
     - 250 words: 3 of 6 seeds lock at 100 words, 1 at 250, none at 500 to 4,000
     - as above
   * - Residual of the ladder (3,6), (6,5), (9,3) from CMA symbol 1,024, section OFF, rotator output
     - median 39,068 words, 247 of 410 above 500 words
     - recorded CMA output of the 41 channels turned by +1, -1, +0.5, -0.5 and +0.2 %, both
       polarizations
   * - Residual of the ladder (3,7), (5,6), (7,4), (9,3) from CMA symbol 12,000, section SOFT, section
       output
     - medians 7,400 to 8,800, 740 to 780, 102 and 19 words after the four stages, 95th percentile
       of the last stage 53 to 58 words, 9 of 410 above 500 words
     - as above
   * - The same ladder on the rotator output
     - 50 of 410 above 500 words
     - as above
   * - The same ladder in the closed chain
     - within 250 words on all 40 seeds (median of the worse polarization 32 words), nonminimum-phase
       echo 28,228 words on H
     - seeds' own offsets, ``KP`` 4 x 2^-1, ``KI`` 0, CMA and SAG for 24,000 and 18,000 symbols, DD at
       2^-15 with HARD at 2^-14
   * - Locks with the section SOFT through the run and its taps turned at each load
     - 10 of 40
     - as above
   * - Locks with the section OFF during the run
     - 2 of 40
     - as above, and the NCO phase also set from the last block of the run, a trial that changed
       nothing with the section SOFT
   * - Locks with the ladder (3,6), (6,5), (9,3) from CMA symbol 1,024 and the section OFF
     - 2 of 40, residual above 250 words on 31 seeds
     - as above, on the rotator output
   * - Locks with DD at 2^-14 and HARD at 2^-13
     - 18 of 40
     - as above, SAG ending on its timer
   * - Locks with DD at 2^-14 and HARD at 2^-13, taps not turned at the loads
     - 18 of 40, the same seeds
     - as above
   * - Locks with the sequencer's hand-offs, ``ACQ_MSE_DD`` 17,500
     - 14 of 40, and 14 with a lock threshold of 13,000
     - CMA until the first open window after the last load (``ACQ_DISP_OPEN`` 0x10000), SAG until a
       window at or below ``ACQ_MSE_DD`` or 24,000 symbols, DD at 2^-14 with HARD at 2^-13
   * - Locks with the sequencer's hand-offs, ``ACQ_MSE_DD`` 16,500, 17,000 and 18,000
     - 15, 16 and 3 of 40
     - as above
   * - Locks with ``ACQ_MSE_DD`` 17,000, taps not turned, lock threshold 13,000
     - 15 of 40, locks at symbols 46,112 to 58,400, nonminimum-phase echo missed
     - as above
   * - Lowest slicer MSE of a wrong state
     - 14,733 for a captured tone at the mean symbol energy, 15,190 for DD windows with more than half
       of their decisions wrong, 19,532 for such CMA windows
     - tone alone at gains 0.8 to 1.2, and the windows of the runs above
   * - Reachable slicer MSE
     - 6,138 to 11,630 on the 40 seeds, 84,092 for the nonminimum-phase echo
     - the reach figure of ``make target-acq``, computed alone for the 41 channels without the bit-true
       runs

The block resets ``CAR_FE_STAGES`` and ``CAR_FE.LAST`` to the ladder (3,7), (5,6), (7,4), (9,3)
of this table. The other settings of the table are not reset values yet: ``CAR_FE.START`` stays at
1,024, the estimator takes the rotator output, and ``CAR_GAIN``, the steps, timers and thresholds keep
their earlier reset values, because the schedule they belong to locks 16 of 40 seeds at best and has
not been run on the bit-true model.

The reach column of ``make target-acq`` is the slicer MSE of the worse polarization that the float
model reaches when both sections start from the joint MMSE taps and track with DD at 2^-18, over its
last 8,192 symbols, the better of HARD and SOFT feedback. It shows which channels can pass the lock
threshold at all. A lock threshold of 13,000 at 256-QAM lies 12 % below the lowest wrong state and 12 %
above the worst reachable figure, where 12,000 is only 3 % above it.

Verdict bound
-------------

Let ``t_x = max(ACQ_T_x, 1)`` and ``Tseg = t_WHITEN + t_CMA + t_SAG + t_DD``.
If the registers do not change, then from the first slot ``a`` of SETTLE the
sequencer takes a step that enters LOCKED or pulses ``o_fail`` no later than
the step of symbol ``a + Bnd - 1``, where

``Bnd = t_SETTLE + (MAX_RESTARTS + 1) * Tseg``,

unless rule 1 ends the attempt first. Between two restarts of one attempt
there are at most ``Tseg`` slots. HOLDOFF lasts ``t_HOLDOFF`` slots before an
automatic retry. If a committed ACQ register changes during an attempt, the
same bound holds counted from the slot of that change.

The bound depends only on the timer limits and not on their width, so it can
be proved with narrow timers. The RTL parameter ``TIMER_W`` (24 by default)
sets the width of the timer and the limits it compares, and the concurrent
assertion of the bound holds at every width.

Sequencer off
-------------

With ``SEQ_EN`` = 0 the unit passes the host setting through. The same holds
from a reset until the first step, whatever ``SEQ_EN`` is. ``o_eq_mode``
is ``EQ_CTRL.MODE``, ``o_fd_mode`` is ``CAR_CTRL.FD_EN``, both as committed,
``o_track`` and the lock flags are 0 and the state is IDLE. The change
between the two behaviours happens with the step, so the pass-through starts
in slot ``n + 1`` when the step of ``n`` sees ``SEQ_EN`` = 0. While the
sequencer is off, ``o_eq_mode`` and ``o_fd_mode`` follow the committed
registers directly, so a commit applied at the slot start of ``n`` shows
from the second cycle of slot ``n`` on. The metrics run in both cases.

Host restarts
~~~~~~~~~~~~~

A host restart is passed to ``o_restart`` in its own cycle whatever
``SEQ_EN`` is, with ``EQ_CTRL.CENTER`` and ``EQ_CTRL.INIT_MODE`` as
committed and a gain of 1. It does not change the state of the sequencer.
``o_restart_center``, ``o_restart_init`` and ``o_restart_gain`` keep their values until the
last cycle of the restart's slot. With a host restart they follow the
committed registers, which include a commit applied at the same slot start
from the second cycle of the slot on, so the tap store takes them in the
last cycle of the slot. If the sequencer
issues its own restart in the same slot, the host restart's centre and mode
are used and the sequencer's restart still counts.

Reset and clock gating
----------------------

Both resets clear the state (IDLE), the counters, the sums, the window
results, the stored previous symbol and the lock history, and the active
copies of the metric settings are loaded from the committed set during the
reset. The stream
pipelines run only in cycles that carry a symbol, and the tap sums and the
comparison sequence only after a window end.
