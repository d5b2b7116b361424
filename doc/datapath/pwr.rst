Power control (hd_pwr)
======================

``hd_pwr`` drives one clock enable per unit and one per tap bank. Inside each
symbol-rate unit every stage sits behind a clock gate opened by the unit
enable and the stage's own valid, so between slots the stages are already
stopped. The unit enables add idle mode on top of that, and the bank enables
add trimming of outer tap banks in tracking mode. Every enable is a register,
and every enable is forced high while the datapath reset is active, so a hard
or software reset reaches every flop behind a closed gate.

Ports
-----

========================= ====== ==============================================
Port                      Dir    Description
========================= ====== ==============================================
``i_cfg``                 in     Committed ``cfg.pwr``
``i_idle``                in     ``CTRL.IDLE`` from ``hd_regs``
``i_hs_strobe``,          in     Half-symbol strobes of the timing unit
``i_hs_last``
``o_src_open``            out    Strobes pass to the equalizer staging
``i_slot_valid``,         in     Slot timing and count of the equalizer
``i_slot_phase``,
``i_slot_count``
``i_*_valid``             in     Unit boundary valids, used by assertions only
``i_track``               in     ``acq_track``: the sequencer is in LOCKED
``i_mse``,                in     ``acq_mse`` per polarization and its update
``i_mse_valid``                  pulse
``i_restart``,            in     ``acq_restart`` and its centre tap
``i_restart_center``
``i_bank_energy``         in     ``bank_energy`` from ``hd_adapt``
``o_en_front`` to         out    Unit enables (front, timing, feq, adapt,
``o_en_out``                     carrier, dfe, slicer, acq, mon, out)
``o_bank_en``             out    MAC and update lane enable per path and bank
``o_trim``                out    Trimmed banks, per path and bank
========================= ====== ==============================================

Idle mode
---------

Idle mode stops the clock of every datapath unit and keeps every register. The
valid chains of the symbol-rate units run on the free clock, so an enable that
fell while a symbol was in flight would lose it. ``hd_pwr`` therefore closes the
source of new symbols first, waits until the symbol-rate pipeline is empty,
lowers the symbol-rate enables and then, one cycle later, the sample-rate
enables (``o_en_front`` and ``o_en_timing``). On exit the sample-rate enables
rise first, the symbol-rate enables one cycle later, and the source opens last.

The source is the path from the timing unit to the equalizer staging
register. In ``hd_top`` the strobe into ``hd_feq`` is ``hs_strobe`` ANDed
with ``o_src_open``. The source always closes and opens in the cycle after a
strobe with ``hs_last`` high, so a symbol pair is never split. Pairs that the
timing unit emits while the source is closed are discarded. The symbol count
continues without a gap, and the first symbol after idle mode has the next
count.

==========  ========================================================================
State       Behaviour
==========  ========================================================================
``RUN``     Every enable high, source open. Goes to ``CLOSE`` when ``i_idle`` is high
``CLOSE``   Waits for a strobe with ``hs_last`` high. The source is closed from the
            next cycle on, and the state goes to ``DRAIN``. Goes back to ``RUN``
            if ``i_idle`` falls first
``DRAIN``   Counts ``PWR_DRAIN_CYCLES`` (64) cycles with every enable still high,
            then lowers the symbol-rate enables and goes to ``STOP``. Goes to
            ``WAKE`` if ``i_idle`` falls first
``STOP``    Lowers the sample-rate enables and goes to ``IDLE``
``IDLE``    Every unit enable low, source closed. Goes to ``START`` when ``i_idle``
            is low, raising the sample-rate enables
``START``   Raises the symbol-rate enables and goes to ``WAKE``
``WAKE``    Every unit enable high. Counts ``PWR_WAKE_CYCLES`` (16) cycles and
            takes the first strobe with ``hs_last`` high from the last of them on.
            The source is open from the next cycle on, and the state goes to ``RUN``
==========  ========================================================================

The last pair admitted before the close starts its slot two cycles after the
close. With the decision-feedback section in the path, the last register change
of a symbol-rate unit comes 47 cycles after the close (``valid_r`` of
``hd_slicer``), so the 64 drain cycles leave a margin of 17 cycles.
``make power-gating`` measures this in every idle period and fails when a
change comes at or after the edge at which the enables fall.
``PWR_DRAIN_CYCLES`` and ``PWR_WAKE_CYCLES`` are in
``hd_pkg``. Entry takes the time to the next pair boundary plus 67 cycles from
the ``CTRL`` write, and the exit takes 19 cycles plus the time to the next pair
boundary.

The read side of ``hd_out`` (buffer reads, prefetch FIFO and output register)
is never gated, so the output buffer keeps draining in idle mode and an
offered beat is neither repeated nor withdrawn. ``en_out`` gates only its
write side. Commits and control actions wait for the next slot start, which
comes after the exit.

Input samples in idle mode
~~~~~~~~~~~~~~~~~~~~~~~~~~

The input streams have no TREADY, so the block cannot hold the source back. An
input sample presented in a cycle in which ``o_en_front`` is low is not
registered and is lost, whatever TVALID is, and it is not counted as a gap.
``hd_front`` and ``hd_timing`` stop and restart on the same clock edge and carry
no state outside their gated clocks, so together they behave exactly as if the
lost samples had never arrived. The DC, IQ and AGC estimators, the NCO phase and
increment, the reciprocal divider, the loop filter and the Farrow pipeline all
continue from their values at the stop.

Number the input samples by the cycles after reset in which ``o_en_front`` is
high. This sample index is the one the front end and timing sections use, and
the bit-true model runs the two units on it. A strobe of sample index ``m``
appears in the cycle that carries index ``m``. The pairs discarded by the closed
source are dropped after the timing unit, before the symbol count.

Every event output of the two units (strobes, ``o_valid``, gap and saturation
flags) is ANDed with the unit enable, so a held output is seen by
``hd_feq``, ``hd_pwr`` and the event counters once, in the cycle in which its
unit runs.

Lock after idle mode
~~~~~~~~~~~~~~~~~~~~

The timing loop restarts from the phase and the integrator it had at the stop,
while the channel may have moved during idle mode. The sequencer sees ``i_idle``
as well. If it was in LOCKED it goes back to DD with the lock flags clear at its
next step and reports LOCKED again only after its lock windows have passed on
symbols from after the exit, so the timing loop has had those windows to settle.

Resets in idle mode
~~~~~~~~~~~~~~~~~~~

A synchronous reset does not reach a flop whose clock gate is closed, and the
enables of ``hd_pwr`` are registers that the reset raises only at its first
edge. Every clock gate of the datapath therefore ORs its enable with the
inverted datapath reset (``| ~i_rst_n``), so the gates open in every cycle in
which the reset is asserted and the first reset edge reaches every flop. The
reset also returns the state to ``RUN`` and raises every enable. If
``CTRL.IDLE`` is still set when a software reset ends, the block enters idle
mode again through ``CLOSE`` and ``DRAIN``. Assertions in ``hd_front`` and
``hd_timing`` check after each reset edge that their control state holds its
reset value, and ``hd_pwr`` checks that every enable is high after it.

Gating check
~~~~~~~~~~~~

No symbol may reach a unit whose enable is low. Concurrent assertions in
``hd_pwr`` check this at every unit boundary: an admitted strobe, ``eq_valid``,
``rot_valid``, ``dec_valid``, ``err_valid`` and ``llr_valid`` are never high
while the enable of the receiving unit is low. They also check the order of
the enables: the sample-rate enables fall only when the symbol-rate enables
were already low, and the symbol-rate enables rise only when the sample-rate
enables were already high.

The rule that no register of a unit changes while its enable is low is
checked in two ways. ``hd_front`` and ``hd_timing`` carry an assertion that
every register of the unit is stable in the cycle after one with the enable
low. A Verilator VCD of the whole block (``make power-gating``) checks
``hd_feq``, ``hd_adapt``, ``hd_carrier``, ``hd_slicer`` and ``hd_mon`` (without
its host read path) over three idle periods at 110 Mbaud.

Bank enables and trimming
-------------------------

``o_bank_en[q][b]`` enables the MAC lane of bank ``b`` of path ``q`` in
``hd_feq`` and its update lane in ``hd_adapt``. It is the inverse of
``o_trim[q][b]``. A trimmed bank contributes exactly zero to the filter, its
taps are held at zero by ``hd_adapt`` and its clocks stop. ``TRIM_MASK[q]``
shows ``o_trim`` of path ``q``.

Decision slots
~~~~~~~~~~~~~~

Every trimming decision is made at the end of phase 3 of a slot whose count
``n`` satisfies ``n mod 64 = 31``, and the new mask is first used by symbol
``n + 1``. These slots are called decision slots below. A pulse of
``i_mse_valid`` sets a window flag, and the next decision slot consumes it.
The decision is symbol-exact at every symbol rate as long as the sequencer's
windows end on counts with ``n mod 64 = 63`` and ``i_mse_valid`` comes within
32 slots of the last symbol of the window. The bank energies used are the ones
``hd_adapt`` presents in phase 3 of the decision slot.

At a decision slot with the window flag set, the first matching rule applies:

#. If any bank is trimmed and the largest ``i_mse`` of the two polarizations is above both
   ``RELEASE_MSE`` and the restore level, every bank is restored.
#. If the retrim counter is not zero, it counts down by one.
#. If the last cut is on trial, two windows have ended since it and the ``i_mse`` of either
   polarization is above its undo level, the banks of that cut are restored and trimming is
   stopped (see below).
#. If ``TRIM_EN`` is 1 and ``i_track`` is high, trimming is evaluated.

MSE levels
~~~~~~~~~~

At every evaluation with no bank trimmed, the largest ``i_mse`` is kept as the base B, so B is the
MSE of the window in which the first bank of a trimming pass is cut. With r = ``TRIM_PACE.RISE``
the two levels are

    restore level = B + (B >> r),  trim level = B + (B >> (r + 1))

The reset value r = 0 restores at twice the base and stops further trims at 1.5 times the base.
A third level judges each cut on its own. An evaluation that trims any bank keeps the ``i_mse`` of
each polarization in its window as C[p], the banks it trimmed as the last cut, and puts the cut on
trial. The window count of the trial counts ``i_mse_valid`` pulses from the cut on, up to two. At
the first decision with the window flag set after two pulses, the cut is taken back if the
``i_mse`` of either polarization is above its

    undo level = C[p] + (C[p] >> (r + 3))

and is otherwise kept. A decision that keeps a cut evaluates with the cut still on trial, and the
trial ends after it. That decision therefore cuts no bank and clears the hold count of every low
edge. Each polarization is judged against its own level,
because a cut of cross banks can raise the MSE of the cleaner polarization by a larger share while
the largest MSE hardly moves. The first window after a cut still holds 32 symbols
from before it, so only the second one judges it. Taking a cut back restores its banks with zero
taps, clears the hold counts, makes every end fresh and stops trimming, so no bank is trimmed
again until the next restore. This keeps a cut of many small banks whose energies are each below
``TRIM_THRESH`` but which together still cancel a cross-polar term (after a rain fade at -20 dB
coupling, for example) from costing more than about 0.5 dB at r = 0. The
levels follow the channel, which a fixed release level does not. On the two-ray channel of the power
runs the MSE in tracking lies between 28,000 and 48,000 with no bank trimmed, above the
``RELEASE_MSE`` of 32,768 that suits a flat channel, so a fixed level alone restored every trim one
window later. ``RELEASE_MSE`` still sets the floor of the restore level, so a rain fade on a clean
channel restores the banks as soon as the MSE passes it.

Evaluation
~~~~~~~~~~

A bank is low when its energy is below ``TRIM_THRESH``, except the reference bank ``c / 4`` of a
direct path (HH and VV), where ``c`` is the centre tap of the last restart. Each path has two ends,
and the edge bank of an end is the outermost bank that is not trimmed. Each end has a hold count, a
fresh flag and an edge base E0. At an evaluation every end of every path takes the first of these
steps that applies:

#. The path has no bank left: the hold count is cleared and the end is fresh.
#. Regrowth. The end is not fresh, a trimmed bank lies outside the edge bank, and the edge energy E
   has reached ``E0 + (E0 >> r) + RESTORE_THRESH``. The trimmed bank just outside is restored, the
   hold count is cleared and the end becomes fresh.
#. The edge bank is low, and a cut is on trial, trimming is stopped, or any bank is trimmed with the
   MSE above the trim level. The hold count is cleared.
#. The edge bank is low and the hold count plus one reaches ``TRIM_PACE.HOLD``. The edge bank and the
   low banks inside it are trimmed, up to ``TRIM_PACE.STEP`` banks in all (0 for no limit) and never
   past a bank that is not low. The hold count is cleared and the end becomes fresh.
#. The edge bank is low: the hold count counts up.
#. Otherwise the hold count is cleared.

An end that was fresh and is not made fresh again takes its edge energy as E0, so E0 is the energy
of the edge bank at the first evaluation after it became the edge. All ends are evaluated on the
mask before the decision, and the new mask is the old one with the trimmed banks set and the
restored banks cleared. A cross path (HV and VH) has no reference bank, so all of its banks are
trimmed when all are low. A trimmed bank keeps its taps until the next update slot writes them with
zero, and the filter leaves it out from the first symbol of the new mask.

Restore
~~~~~~~

A restore clears every bit of ``o_trim``, clears the hold counts, ends the trial of the last cut and
the stop of trimming, makes every end fresh and loads
the retrim counter with ``RETRIM_WINDOWS``, so trimming is evaluated again only after that many
further windows. The restored banks start from zero taps with updates on. Besides rule 1 above, a
restore happens at the end of phase 3 of:

* the slot of an ``acq_restart`` (the restarted taps are written at the same edge),
* the slot in which the probe counter reaches ``PROBE_INTERVAL``. The counter counts slots while any
  bank is trimmed and is cleared by every restore,
* any slot in which a bank is trimmed while ``i_track`` is low or ``TRIM_EN`` is 0.

A restore returns the cross-polar canceller when a rain fade lowers the cross-polar discrimination,
because the MSE rises above ``RELEASE_MSE`` (set below the loss threshold of the order) and the
restore level before loss of lock is declared. ``RELEASE_MSE`` is not scaled to the order like the
sequencer thresholds, so an order commit must carry a new value.

The hard and software resets clear ``o_trim``, the window flag, the hold counts, the base, the probe
counter and the retrim counter, make every end fresh, and load the reference bank from
``i_restart_center``.

Model
~~~~~

``hd_model.pwr.Trimming`` holds the same state and steps once per slot end. In the closed loop of the
chain the energies it sees are those published up to the slot before, an MSE window that ends with
symbol e reaches it at the end of slot e + 32, and the filter leaves the trimmed banks out from the
first symbol of the new mask. This is exact as long as the windows end on counts with
n mod 64 = 63.

Power measurements
------------------

Two make targets run the whole block in Verilator with a VCD dump and report
the figures that the requirements set.

================== ===========================================================  ==========
Target             Figure                                                       Limit
================== ===========================================================  ==========
``power-enable``   Flop-weighted mean of the clock-gate enables of the          30%
                   interpolator arithmetic of ``hd_timing``, ``hd_feq``,
                   ``hd_adapt``, ``hd_carrier``, ``hd_slicer``, ``hd_acq``,
                   ``hd_mon`` and ``hd_out`` at 28 Mbaud
``power-toggle``   Flop toggles per symbol in tracking with update decimation   35%
                   8, relative to CMA acquisition, over 20,000 symbols, on a
                   flat channel and on a two-ray channel, both with -20 dB
                   cross-polar coupling
================== ===========================================================  ==========

The enable figure weights each clock gate by the number of flops it clocks and
averages over every cycle of the run. ``hd_front`` and the input delay line of
the interpolator run at the sample rate by nature and are left out.

The enable runs use the large build at QPSK, with fixed taps and the update engine in hold, or
with the sequencer in CMA or in tracking. The toggle runs use 16-QAM at 110 Mbaud, Es/N0 30 dB,
-20 dB cross-polar coupling, ``TRIM_THRESH`` 32, ``RELEASE_MSE`` 32,768 and the reset values of the
other trimming registers. The runs of this release gave these results.

==================  ================================================  ==============================
Target              Run                                               Result
==================  ================================================  ==============================
``power-enable``    2,000 symbols at 28 Mbaud: fixed taps, CMA,       7.6%, 16.3%, 7.4% (limit 30%)
                    tracking
``power-gating``    Three idle periods of 3,000 cycles at 110 Mbaud   No register of the nine units
                                                                      changed
``power-toggle``    Flat channel, 50 of 64 banks trimmed              45.1% (limit 35%, missed)
``power-toggle``    Two-ray channel, 42 of 64 banks trimmed           48.2% (limit 35%, missed)
==================  ================================================  ==============================

On the flat channel CMA makes 53,550 flop toggles per symbol and tracking 24,173. In tracking the
units that trimming does not reach (``hd_front``, ``hd_timing``, ``hd_acq``, ``hd_carrier``,
``hd_dfe``, ``hd_slicer``, ``hd_mon`` and ``hd_out``) make about 16,300, and ``hd_feq`` makes 6,560
against 13,419 in CMA. Its delay line of 5,376 bits shifts in every symbol whatever the banks, and
the toggles inside ``hd_feq`` were not broken down further. ``hd_adapt`` falls to 5.9% of its CMA
toggles.
