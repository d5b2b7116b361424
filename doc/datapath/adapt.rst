Tap store and adaptation (hd_adapt)
===================================

hd_adapt holds the butterfly taps and adapts them. For every equalizer output it forms one error
term per symbol, scales it by the step size and broadcasts it to the update lanes. The update lanes
are folded four to one like the filter lanes: the lane of path q and bank b updates tap k = 4b+f
in phase f of a slot, with one complex multiplier per lane. The large build has 64 update lanes and
the small build 8.

The tap store holds ``NPATH`` paths of ``NTAPS`` taps. Every component (real and imaginary) of a
tap is a 26-bit two's complement accumulator. The filter sees bits 25 to 8 as an 18-bit Q2.15 tap
on ``o_taps`` (1.0 = 2^15). The eight bits below are extra fraction bits, so that small steps do
not stall. A host write or a restart clears the extra bits of every tap it writes. In the formulas
below ``a`` is an accumulator component in units of its least significant bit (a unit tap is
2^23).

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_en``
     - in
     - Unit clock enable. Must only change between slots.
   * - ``i_cfg``
     - in
     - Committed ``cfg_adapt_t``. Its fields are sampled in phase 1 of a slot, so a commit applied
       at that slot start is included.
   * - ``i_order``
     - in
     - Committed constellation order, sampled with ``i_cfg``.
   * - ``i_mode``, ``i_track``
     - in
     - Mode of the update engine and tracking flag for the symbol of the current slot, sampled in
       phase 1.
   * - ``i_restart``
     - in
     - Restart pulse in phase 0 of a slot.
   * - ``i_restart_center``, ``i_restart_init``
     - in
     - Centre tap and initialization mode of that restart, sampled in phase 1 of the restart slot.
   * - ``i_trim``, ``i_snap_hold``
     - in
     - Bank trimmed (per path and bank) and snapshot hold, sampled in phase 1 of a slot.
   * - ``i_phase_taps``
     - in
     - ``o_phase_taps`` of the filter, the tap of each bank that the filter reads in the current phase.
   * - ``i_slot_start``, ``i_slot_valid``, ``i_slot_phase``, ``i_slot_count``
     - in
     - Slot timing and symbol count from the filter.
   * - ``i_reg_x``
     - in
     - Delayed regressor from the filter, one sample per polarization and bank in each phase.
   * - ``i_y_valid``, ``i_y``, ``i_y_meta``
     - in
     - Source of the CMA term from carrier recovery, five cycles ahead of the derotated error of the
       same symbol (see `Error term`_).
   * - ``i_err_valid``, ``i_err``, ``i_err_meta``
     - in
     - Derotated decision-directed error from carrier recovery. One is expected for every symbol.
   * - ``i_tap_we``, ``i_tap_path``, ``i_tap_idx``, ``i_tap_wdata``, ``o_tap_rdata``
     - in, out
     - Host tap access.
   * - ``o_taps``
     - out
     - Filter view of the taps.
   * - ``o_bank_energy``
     - out
     - Energy of each bank of four taps, one bank replaced per slot (see `Bank energy`_).
   * - ``o_sat``
     - out
     - Per path. A tap update or restart write saturated.
   * - ``o_sat_err``
     - out
     - Per output. The scaled error of a symbol was clamped.

Loop timing
-----------

Symbols are counted from 0 after a reset, and slot m is the slot of symbol m in the filter. W_m
denotes the taps that the filter reads in slot m (tap k in phase k mod 4).

The error of symbol n updates the taps in slot m = n + ``D_ADAPT`` (``D_ADAPT`` = 12), using the
regressor of symbol n. In phase f of slot m, ``i_reg_x[p][b]`` holds x_p(n - k/2) for tap
k = 4b+f (see the filter document), so path q updates tap k with x_{q mod 2}(n - k/2). The update of
tap k in phase f of a slot that starts in cycle S is written at the clock edge that ends cycle
S + f + 3. The filter has read the tap in cycle S + f, and the next slot reads it at the earliest in
cycle S + f + 4, so

    W_{m+1} = update(W_m, error of symbol m - D_ADAPT, regressor of symbol m - D_ADAPT)

at every symbol rate. The source of the CMA term of symbol n arrives 35 cycles after its slot
starts in the large build (33 in the small build), and its CMA term is queued four cycles later. The
derotated error arrives 40 cycles after the slot start (38 in the small build), finds the CMA term
in the queue, and its scaled error is written to the error queue four cycles later, at 44 cycles.
The source arrives after phase 1 of slot n + 8, so the mode, order and step sampled in phase 1 of
each slot are kept for 16 slots (``ADAPT_CTRL_DEPTH``). The queue entry of symbol m - ``D_ADAPT`` is read in phase 3 of slot m - 1 and held in a
register, so that the recoding of eps into radix-4 digits has a cycle of its own before phase 0 of
slot m. Phase 3 of slot n + ``D_ADAPT`` - 1 starts at least 47 cycles after slot n, so the entry is
always there when it is read. The read is tied to the slot count, not to a cycle count, so the loop
delay stays ``D_ADAPT`` symbols at every symbol rate.

Error term
----------

The error term of symbol n is formed per output p from the source y = ``i_y[p]`` and the derotated
error d = ``i_err[p]`` of that symbol. With ``EQ_CTRL.CMA_Y`` at its reset value 0, y is the
decision-feedback section output of p turned back into the equalizer frame by the carrier phase of
the symbol wherever the section of p runs (mode SOFT or HARD), and the equalizer output where it is
OFF. With ``CMA_Y`` set, y is always the equalizer output. The carrier page gives the turn-back. Both are 16-bit integers. The mode is ``i_mode``
as sampled in slot n. All shifts below are arithmetic, so floor(v / 2^s) is v >> s.

.. list-table:: Error per mode
   :header-rows: 1

   * - Mode
     - Error e (real and imaginary part)
   * - ``EQ_HOLD``
     - None. The symbol updates nothing.
   * - ``EQ_WHITEN``
     - e = y
   * - ``EQ_CMA``
     - e = c, the CMA error below
   * - ``EQ_SAG``
     - e.re = d.re if d.re and c.re have the same sign bit, otherwise 0. Likewise for e.im.
   * - ``EQ_DD``
     - e = d

The CMA error c is computed in three exact steps:

    P   = y.re^2 + y.im^2 - R2[order]
    Q   = floor((P + 2^9) / 2^10)
    c   = floor((y * Q + 2^11) / 2^12), for the real and imaginary part alike

P fits in 33 bits, Q in 23 bits and c in 26 bits, so none of them is clamped. The sign bit of zero
is 0, so in stop-and-go a zero CMA component passes a positive or zero DD component. ``order`` is the
committed ``ORDER`` for symbol n. R2 is E|s|^4 / E|s|^2 of the constellation with half level
spacing ``LEVEL_A``, rounded to the nearest integer, and is ``CMA_R2`` in the package.

The source follows the section because a CMA term of the equalizer output, with the section in
SOFT or HARD mode behind a strong echo, asks the butterfly to cancel the post-cursor that the
section already removes. CMA and SAG then end several dB below the floating-point chain, as the
acquisition budget of the sequencer section describes. Whitening symbols always run with the
section OFF, so their error is the equalizer output.

.. list-table:: R2 per order
   :header-rows: 1

   * - Order
     - QPSK
     - 16
     - 64
     - 256
     - 1024
     - 4096
   * - R2
     - 4,193,408
     - 5,542,733
     - 5,791,648
     - 5,846,743
     - 5,804,136
     - 5,812,045

Step and scaled error
---------------------

The step of symbol n is ``step_track`` when ``i_track`` was high in slot n, and otherwise the step
of the mode (``step_whiten``, ``step_cma``, ``step_sag`` or ``step_dd``), as committed for symbol
n. With mantissa M (0 to 15) and shift s (0 to 31) the scaled error is, per part,

    t   = e * M
    eps = sat17(floor((t * 2^16 + 2^s) / 2^(s+1)))

where sat17 clamps to -65536 and 65535. ``o_sat_err[p]`` is high for one cycle, 4 cycles after the
derotated error of the symbol arrives, when either part of eps was clamped. It is evaluated for every
symbol whose mode is not ``EQ_HOLD``. A mantissa of 0 gives eps = 0, but the slot still counts as an
update slot and leakage applies.

The mode, the tracking flag and the step therefore belong to the error symbol. When ``i_mode``
changes at symbol t, the slots up to t + ``D_ADAPT`` - 1 still apply errors and steps of the old
mode, and slot t + ``D_ADAPT`` is the first to apply the new one. Leakage, decimation, freeze, trim
and snapshot hold belong to the update slot.

In normalized units (signal and error divided by the 2,048 LSB RMS of the equalizer output), the
update below corresponds to an LMS step of M * 2^(3-s). The reset steps are therefore 2^-9 for
whitening, 2^-11 for CMA and stop-and-go, 2^-13 for decision-directed and 2^-15 for tracking.

Tap update
----------

Path q adds into output p = floor(q / 2) and reads input polarization q mod 2. With eps the scaled
error of output p and x = x_{q mod 2}(n - k/2), the lane takes the regressor as
x' = floor(x / 2^4), the top 12 bits of each part, and updates each part of tap k of path q as

    D.re = floor((eps.re * x'.re + eps.im * x'.im + 2^6) / 2^7)
    D.im = floor((eps.im * x'.re - eps.re * x'.im + 2^6) / 2^7)
    L    = floor(a / 2^LEAK_SHIFT) if LEAK_SHIFT > 0, otherwise 0
    a'   = sat26(a - L - D)

where sat26 clamps to -2^25 and 2^25 - 1, the 18-bit tap range with all extra fraction bits kept.
This is the gradient step w = w - mu * e * conj(x). ``LEAK_SHIFT`` is ``EQ_CTRL.LEAK_SHIFT`` of slot
m, and ``LEAK_SHIFT`` = 0 turns leakage off. Leakage is computed on the whole accumulator, real and
imaginary part separately. ``o_sat[q]`` is high for one cycle, in cycle S + 8, when at least one
part of one tap of path q was clamped in the slot that started in cycle S.

Each lane forms the two sums inside D from three products instead of four:

    eps.re * x'.re + eps.im * x'.im = eps.re * (x'.re - x'.im) + (eps.re + eps.im) * x'.im
    eps.im * x'.re - eps.re * x'.im = eps.re * (x'.re - x'.im) + (eps.im - eps.re) * x'.re

The identities are exact, so D is the same for every input. The three factors eps.re,
eps.re + eps.im and eps.im - eps.re are formed once per output and slot and recoded there into
radix-4 digits, and x'.re - x'.im is formed once per polarization and bank. A lane therefore holds
only the selection of the partial products, their carry-save tree and the tap arithmetic.

Widths
~~~~~~

With eps.re and eps.im between -2^16 and 2^16 - 1 and x'.re and x'.im between -2^11 and 2^11 - 1,
each sum inside D lies within plus or minus 2^28 and fits in 30 bits with its rounding constant,
so D lies between -2^21 and 2^21 and fits in 23 bits. The factors eps.re + eps.im and
eps.im - eps.re need 18 bits (9 radix-4 digits) and x'.re - x'.im needs 13. Leakage moves a toward
zero and never past it, so a - L stays in the range of a, and a - L - D lies within plus or minus
(2^25 + 2^21). It therefore fits in 27 bits before sat26, and a clamp is seen as a difference
between its two top bits. The only clamps of the lane are those of eps (counted by ``o_sat_err``)
and of the taps (counted by ``o_sat``). The regressor is truncated and D is rounded without a
clamp, because neither can leave its range.

Lane widths
~~~~~~~~~~~

The update lanes hold most of the cells of hd_adapt, so their widths are cut to what the accuracy
at 4096-QAM needs. There the tracking step is smallest. With ``STEP_TRACK`` at mantissa 1 and
shift 18 the scaled error is about a quarter of the DD error, a few LSB, so its resolution decides
the cost of a cut. The regressor and the accumulator fraction have bits to spare there. Every cut
drops low bits of a full-resolution lane and keeps the range, so the clamps of eps and of the taps
lie at the same values in tap units.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Full-resolution lane
     - Lane
   * - Scaled error eps
     - 18 bits
     - 17 bits, LSB of 2 full-resolution LSB
   * - Radix-4 digits per eps factor
     - 10
     - 9
   * - Regressor sample in the lane
     - 16 bits
     - 12 bits, the top bits of x (floor)
   * - Sum of two products
     - 35 bits
     - 30 bits
   * - Gradient term D
     - 27 bits
     - 23 bits, rounded at the accumulator LSB
   * - Tap accumulator
     - 30 bits, 12 extra fraction bits
     - 26 bits, 8 extra fraction bits

D is rounded at the accumulator LSB. A coarser D gains nothing, because with leakage off the bits
of a below the LSB of D never change, so it costs the same MER as the same cut of the fraction and
saves fewer cells. The model engine (``LaneWidths`` in ``hd_model.adapt``) takes the widths as
parameters, with these as its defaults, and keeps the accumulator in units of the full-resolution
lane with the low bits zero. The cells of the lane and of the full-resolution lane are given in the
results of the synthesis page.

The loss was measured with ``scripts/accuracy.py --lane-widths --jobs 2``. It runs the bit-true
chain of the tracking case (4096-QAM, 42 dB Es/N0, every tracking value, DD-LMS from symbol 12,000,
MER of H over the last third of 36,000 symbols) on seeds 3 and 4, with one width cut at a time and
then together, against the full-resolution lane. ``--lane-step 20`` runs the same with ``STEP_TRACK`` at shift 20. The full-resolution lane
gives 41.31 dB and 41.09 dB at shift 18, and 41.13 dB and 40.82 dB at shift 20. The loss is the drop
of the mean MER of the two seeds:

.. list-table::
   :header-rows: 1

   * - Cut
     - 1 bit
     - 2 bits
     - 3 bits
     - 4 bits
   * - Scaled error
     - 0.01 dB
     - 0.01 dB
     - 0.03 dB
     - 0.45 dB
   * - Regressor
     - 0.00 dB
     - 0.01 dB
     - 0.01 dB
     - 0.01 dB
   * - Gradient term, rounded above the accumulator LSB
     - 0.01 dB
     - 0.01 dB
     - 0.01 dB
     - 0.01 dB
   * - Accumulator fraction
     - 0.01 dB
     - 0.01 dB
     - 0.01 dB
     - 0.01 dB

.. list-table::
   :header-rows: 1

   * - Cuts together (error, regressor, fraction)
     - Loss, shift 18
     - Loss, shift 20
   * - 1, 4, 4 (the lane)
     - 0.01 dB
     - 0.04 dB
   * - 2, 4, 4
     - 0.01 dB
     - 0.37 dB
   * - 3, 4, 4
     - 0.04 dB
     - 0.57 dB
   * - 3, 4, 4 and the gradient term 4 bits above the accumulator LSB
     - 0.70 dB
     - 0.57 dB

A cut of 3 error bits meets 0.1 dB at shift 18 and removes a second digit row, but it loses 0.57 dB
when ``STEP_TRACK`` is set to shift 20, a step that the accuracy section lists as a tracking option.
The lane therefore cuts one error bit. If ``STEP_TRACK`` were limited to shift 18 or below, the
cut of 3 bits would be the narrower choice.

The same study runs DD-LMS at 256-QAM (36 dB Es/N0, the loops and schedule of the tracking case,
step mantissa 1 and shift 15 from symbol 3,000) from the matched-filter taps with a post-cursor of
-30 dB put into tap 38 of HH and VV. Convergence is measured as the symbols from the DD-LMS start
until the MER of a block of 500 symbols first comes within 1 dB of the final MER of the full-resolution
lane, and as the MER of the first 2,000 symbols. Every cut and combination above gave 1,500
symbols, 30.61 dB and a final MER of 35.80 dB, the same as the full-resolution lane. Without DD-LMS the
MER stays near 28.8 dB. At this step the scaled error is about twice the DD error, so the check
shows that the cuts do not slow convergence but is not sensitive to the error resolution.

The study was run on the bit-true model only. It did not cover the phase-noise case, leakage
(``LEAK_SHIFT`` above 0 on the narrower accumulator), acquisition with whitening, CMA and
stop-and-go, or the small build. The figures of the accuracy page were measured with the
full-resolution lane.


Update slots
------------

Slot m applies an update only when all of the following hold:

* slot m is not blanked (see `Restart`_),
* the decimation counter is 0 in slot m,
* the mode of symbol m - ``D_ADAPT`` is not ``EQ_HOLD``,
* ``i_snap_hold`` is low in slot m.

In an update slot, every path q whose ``EQ_FREEZE`` bit is clear in slot m updates every tap of its
banks. A bank with ``i_trim`` high is written with zero instead of being updated. A frozen path
changes in no slot, whatever the trim. In every other slot the update lanes are clock-gated and no
tap changes, except by a host write or a restart.

The decimation counter is 0 after a reset and stays 0 in blanked slots. In every other slot m it
advances to 0 if it is at or above ``EQ_CTRL.DECIM_M1`` of slot m, and to its value plus one
otherwise. With N = ``DECIM_M1`` + 1, the counter is 0 in the first slot after the blanking of a
reset or restart, and then in every N-th slot. The counter advances in every unblanked slot, whatever the mode,
freeze, trim and snapshot hold, so a dropped update is never deferred.

Whitening
---------

In whitening the reference tap c is the centre of the latest restart (``i_restart_center``), or
``NTAPS`` / 2 after a reset before any restart. In an update slot whose error symbol was in
``EQ_WHITEN``:

* tap c of HH and VV is not changed, so the reference coefficient stays fixed, even in a trimmed
  bank,
* every tap at an odd distance from c (k - c odd) is written with zero on every path,
* every other tap is updated as above.

The rule belongs to the error symbol. The first update slot whose error symbol is in another mode
releases the odd taps. They start that update from zero (they were held there) and adapt normally,
and the reference tap adapts too. You should restart with ``INIT_CENTER`` before whitening, so that
the reference tap is 1.0 and the odd taps are zero from the first whitening symbol.

Bank energy
-----------

``o_bank_energy[q][b]`` is the energy of the four taps of bank b of path q as the filter read them
in one slot:

    E = floor((sum of re^2 + im^2 over taps 4b to 4b+3) / 2^14)

with re and im the 18-bit taps. A unit tap gives 65,536, and the largest value is 2^23, so the 24-bit
output is never clamped.

The energies are needed only once per metric window, so one squarer walks the banks in turn instead
of squaring every tap in every slot. Banks are numbered j = ``NBANK`` q + b (0 to 63 in the large
build, 0 to 7 in the small build). Slot m measures bank j = m mod (``NPATH`` ``NBANK``). In phase f
it squares tap 4b+f of path q, the tap that the filter reads in that phase, so the four taps come
from W_m. One tap is squared per cycle, and a full pass over the banks takes 64 slots in the large
build and 8 in the small build. The walk takes the tap from ``i_phase_taps``, which the filter
already selects by phase for its MAC lanes, so the unit itself only chooses one bank of 64. Its own
choice among all 256 taps was most of its area.

.. list-table:: Walk timing (slot m starts in cycle S)
   :header-rows: 1

   * - Cycle
     - Step
   * - S + f
     - Tap 4b+f of path q is selected and registered.
   * - S + f + 1
     - Its square is formed in carry-save form.
   * - S + f + 2
     - The square is added to the bank sum. Phase 0 starts a new sum.
   * - S + 5
     - The bank sum of the four phases is complete, and ``o_bank_energy[q][b]`` takes E at the end
       of this cycle.

Bank j therefore shows the energy of W_m from cycle S + 6 of slot m until cycle S'' + 6 of slot
m + 64 (m + 8 in the small build), which starts in cycle S''. Every other bank keeps its value.
After a reset every bank shows zero until the walk reaches it, and the first pass starts with
slot 0. The square of one tap is at most 2^35 and the sum of a bank is below 2^37, so the 38-bit
sum is exact.

Restart
-------

A restart (``i_restart``) arrives in phase 0 of the slot of symbol s. The new taps are written at the
clock edge that ends phase 3 of the same slot, so the filter still reads the old taps for symbol s
and symbol s+1 is the first one filtered with the new taps. The mode and the centre c are
``i_restart_init`` and ``i_restart_center`` as sampled in phase 1 of slot s, together with the centre
gain g (``i_restart_gain``, 1, 2 or 3 per polarization, where 0 counts as 1). The sequencer sets the
gain after the first whitening of an attempt, and a host restart carries 1. The rows are taken from
the 18-bit taps W_s.

.. list-table:: Initialization modes (large build)
   :header-rows: 1

   * - Mode
     - Rows written
     - New values
   * - ``INIT_CENTER``
     - all
     - Every tap zero, then HH[c] = g_H 2^15 and VV[c] = g_V 2^15
   * - ``INIT_KEEP_H``
     - VH, VV
     - VV[k] = conj(HH[2c-k]), VH[k] = -conj(HV[2c-k])
   * - ``INIT_KEEP_V``
     - HH, HV
     - HH[k] = conj(VV[2c-k]), HV[k] = -conj(VH[2c-k])
   * - ``INIT_AUTO``
     - as chosen
     - ``INIT_KEEP_V`` if the pass balance B is negative, otherwise ``INIT_KEEP_H``

A written tap is zero where 2c-k is outside 0 to ``NTAPS - 1``. conj(w) negates the imaginary part
and -conj(w) negates the real part. A negation of -2^17 gives 2^17-1. The kept row is not written
and keeps its extra fraction bits. In the small build every mode acts as ``INIT_CENTER`` (HH[c] =
g_H 2^15, every other tap zero). ``o_sat[q]`` is high for one cycle, in the cycle after the write, when a
negation written to path q saturated. Only taps that fall inside the line are checked.

Slot s and the ``D_ADAPT`` slots after it are blanked. They apply no update, because their errors
belong to symbols filtered with the old taps, so the first update after a restart is in slot
s + ``D_ADAPT`` + 1 with the error of symbol s + 1. Slots 0 to ``D_ADAPT`` - 1 after a reset are
blanked as well.

INIT_AUTO keeps the row of the polarization that both outputs carry. The restart is made because
the butterfly is singular, so both rows draw the same source from the two inputs. When each input
carries more of its own polarization than of the other, a row that separates H draws more energy
from input H than from input V, and the input that carries more tap energy over both outputs shows
which source is shared. Each row alone is a poor guide, because CMA from a centre spike leaves much
of every row on its own input. Note that the choice rests on that assumption and on how far CMA
has moved the rows when the detector fires, so near 45 degrees of polarization rotation it can
still keep the wrong row. The balance of one pass of the energy walk is

    B = sum of E over the banks of HH and VH - sum of E over the banks of HV and VV

which is the energy taken from input H minus the energy taken from input V, with E the published
bank energies of that pass. B is accumulated as the walk publishes each bank (one 31-bit signed
sum, cleared at bank 0) and kept in a register at the end of cycle S + 6 of the last slot of the
pass, one cycle after bank 63 is published. A restart in slot s uses B of the last pass that ended in slot s - 1 or
earlier. Before the first pass after a reset has ended, the register selects ``INIT_KEEP_H``.
Because B only changes at the end of a pass, the choice does not depend on the committed
``EQ_CTRL.INIT_MODE``, so a sequencer restart that asks for ``INIT_AUTO`` under another committed
mode finds it as current as a host restart under ``INIT_AUTO``. When the taps have not changed for
two passes before the restart, B is the balance of the bank energies of the taps themselves.

Host access
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``i_tap_we``
     - One-cycle write pulse. The tap at ``i_tap_path``, ``i_tap_idx`` takes ``i_tap_wdata`` at the
       end of that cycle, whatever the freeze setting.
   * - ``o_tap_rdata``
     - Register that shows, one cycle later, the 18-bit tap addressed by ``i_tap_path`` and
       ``i_tap_idx``. A write in cycle t is visible in cycle t+2 if the address is held.

Permission checks (freeze or stopped sequencer) belong to the register block. If the filter reads a
tap in the cycle it is written, it sees the old value.

.. list-table:: Writes that meet on one tap
   :header-rows: 1

   * - Case
     - Outcome
   * - Host write and update written at the same clock edge
     - The host value is stored and the update of that tap is lost
   * - Host write before the update write of the same slot
     - The update is applied to the host value (extra bits zero)
   * - Host write and restart write at the same clock edge
     - The restart value is stored for the rows the restart writes

An update can never meet a restart write, because the restart slot is blanked. Note that the freeze
is sampled per slot, so the updates of the slot before a freeze commit can still land up to two
cycles after the commit is applied. Wait for ``COMMIT_DONE`` before you write a newly frozen path.

Reset and clock gating
----------------------

The taps are not reset, and their contents after a hard reset are undefined (random in simulation).
Write them by host access or with an ``INIT_CENTER`` restart before the filter output is used.
Every write is blocked while ``i_rst_n`` is low, so the taps keep their values through a software
reset. The control state (restart request, sampled mode and centre, reference centre, blanking and
decimation counters, ``INIT_AUTO`` choice, bank energies, error queue valid bits and the saturation
outputs) is reset
by ``i_rst_n``.

Each path and bank of taps has its own clock gate, opened only in a cycle that writes it (and during
reset). A host write or an initialization opens the gate whatever the state of ``i_en``, so no write
is lost while the unit clock enable is low. Every update lane stage is gated by ``i_en`` and by the
lane being active in that phase of an update slot, so a lane is not clocked in a slot that is not
an update slot, in a trimmed bank (after its zero write), in a frozen path or between slots. The
error unit stages are gated by ``i_en`` and their valid bits, and the CMA stages run only for
symbols in ``EQ_CMA`` or ``EQ_SAG``. The energy walk, and with it the balance for ``INIT_AUTO``,
runs in every slot while ``i_en`` is high and holds its results while it is low. Each bank energy
register has its own clock gate, opened only in the cycle that publishes that bank and during
reset, when every bank loads zero. ``i_bank_en`` is not used, because ``i_trim`` carries the same
information with slot timing.
