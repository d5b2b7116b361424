Carrier recovery
================

Each output polarization has its own second-order phase-locked loop. The
rotator turns the equalizer output ``y`` by the phase of a numerically
controlled oscillator (NCO), the slicer decides the rotated symbol ``z``, and
one of two detectors drives a proportional-integral loop filter:

* The ring-based frequency detector (FD mode) works before the eye opens. It
  takes only symbols whose energy falls near a ring whose points all lie at odd
  multiples of 45 degrees, removes the modulation with the fourth power, and
  drives the integrator from the phase difference of two such symbols. The
  fourth power of the same symbol also gives a phase error.
* The decision-directed phase detector (DD mode) compares ``z`` with the
  slicer decision ``d`` and is used once the eye is open.

Every detector output is applied to the loop exactly ``D_CAR = 8`` symbols
later, so the loop behaves the same at every symbol rate and with any idle
cycles between symbols.

All arithmetic below is integer. ``sat16(x)`` clamps to -32768 .. 32767 and
``x >> n`` is an arithmetic shift (floor).

Ports
-----

================== ====== ==================================================
Port               Dir    Meaning
================== ====== ==================================================
``i_valid``        in     one symbol on ``i_y``, ``i_meta`` (at most every 4 cycles)
``o_valid``        out    rotated symbol ``o_z``, 10 cycles after ``i_valid``
``i_dec_valid``    in     slicer decision ``i_dec``, error ``i_dec_err = sat16(z - d)``
``o_err_valid``    out    derotated error ``o_err``, 4 cycles after ``i_dec_valid``
``i_dfe_valid``    in     section output ``i_dfe_z`` of the symbol ``i_dfe_meta``
``i_dfe_on[p]``    in     section of ``p`` not OFF for that symbol
``o_src_valid``    out    source of the CMA term ``o_src``, ``o_src_meta``, 4 cycles after ``i_dfe_valid``
``i_cma_y``        in     committed ``EQ_CTRL.CMA_Y``
``i_order``        in     committed slicer order (``cfg.slicer.order``)
``i_slot_start``   in     phase 0 of the equalizer slot of symbol ``i_slot_count``
``i_slot_count``   in     count of the symbol in the current slot
``i_fd_mode``      in     detector of the slot's symbol, 1 for FD and 0 for DD
``i_car_set``      in     gain set of the slot's symbol from the sequencer (``car_set_e``)
``i_fe_ctl``       in     estimator control word of the slot's symbol (``car_fe_ctl_t``)
``i_restart``      in     loop restart, a pulse with ``i_slot_start``
``i_restart_keep`` in     keep flag per polarization, with ``i_restart``
``o_freq[p]``      out    loop integrator, frequency word (24-bit signed)
``o_phase[p]``     out    NCO phase, top 16 bits
``o_sat_rot[p]``   out    rotator output saturated, with ``o_valid``
``o_sat_loop[p]``  out    loop integrator clamped, one cycle per symbol
``o_sat_err[p]``   out    derotated error clamped, with ``o_err_valid``
``o_sat_fd[p]``    out    frequency detector clamped, with the queue push (cycle 22 + ``DEC_DELAY``)
``o_sat_fe[p]``    out    estimator square or block mean clamped, in cycle 19 of a symbol with ``acc``
================== ====== ==================================================

In the small build ``o_freq[1]`` and ``o_phase[1]`` are zero.

Configuration
-------------

================ =====================================================
Field            Use
================ =====================================================
``loop_en``      1 closes the loop
``freeze``       1 holds the loop filter
``fd_en``        detector selected while the sequencer is disabled
``kp``           proportional gain, ``kp.mant * 2^-kp.shift``
``ki``           integral gain, ``ki.mant * 2^-ki.shift``
``kf``           frequency gain, ``kf.mant * 2^-kf.shift``
``fd_span``      largest distance in symbols of a detector pair
``fd_ring_tol``  ring tolerance, in 1/64 of the squared half level spacing
``freq_init``    integrator start value, same units as ``o_freq``
``dd_weight``    1 weights the DD detector by the decision level
``order``        slicer order, selects the ring table
================ =====================================================

The carrier keeps an active copy of these fields and of ``i_order``. It is
loaded while ``i_rst_n`` is low and when a symbol with ``meta.tag = 1``
arrives, and the tagged symbol already uses the new values. Orders above the
largest order of the build act as that order, as in the slicer.

The integrator is loaded from ``freq_init`` during reset. At a tagged symbol it
is reloaded only when the committed ``freq_init`` differs from the one in the
active copy. A commit that changes other fields, such as the gains or the
slicer order, leaves the tracked frequency in place. To restart the loop at a
new frequency, write a different ``freq_init`` and commit.

Phase and frequency words
-------------------------

The NCO phase ``phi`` is 24 bits wide and wraps, one full turn being ``2^24``.
The integrator ``integ`` is 32-bit signed with 8 fraction bits. Its upper 24
bits ``integ >> 8`` are the frequency in phase LSBs per symbol, which is what
``o_freq`` and ``freq_init`` hold. ``o_phase`` is ``phi >> 8``.

Sine and cosine table
---------------------

The table contains a quarter wave at half-step offsets::

    T[k] = round(65535 * sin(2*pi*(k + 0.5) / 4096)),   k = 0 .. 1023

No entry lies within 10^-6 of a rounding tie, so any double-precision
evaluation gives the same table. The top 12 bits of the phase,
``p = phi >> 12``, select the angle ``2*pi*(p + 0.5) / 4096``, which limits the
phase quantization error to ``pi/4096`` (0.77 mrad). With the quadrant
``h = p >> 10`` and ``k = p & 1023``, the 17-bit signed cosine and sine are:

=== ================ ================
h   cos              sin
=== ================ ================
0   ``T[1023-k]``    ``T[k]``
1   ``-T[k]``        ``T[1023-k]``
2   ``-T[1023-k]``   ``-T[k]``
3   ``T[k]``         ``-T[1023-k]``
=== ================ ================

The table is generated by a script that is kept beside the RTL and is the only
generated part of the design.

Rotator
-------

With ``c`` and ``s`` taken from the phase ``phi_n`` of symbol ``n``::

    z.re = sat16((y.re*c - y.im*s + 2^15) >> 16)
    z.im = sat16((y.re*s + y.im*c + 2^15) >> 16)

``o_sat_rot[p]`` is set for the symbol when either part was clamped.

DD phase detector
-----------------

The detector uses the slicer error ``e = i_dec_err`` and the decision ``d`` of
the same symbol. Its raw output is ``Im(d * conj(z))``, which equals
``Im(d * conj(e))`` because ``Im(d * conj(d)) = 0``, as long as the error is
not saturated::

    p0 = (e.re*d.im - e.im*d.re + 2^5) >> 6      (24-bit signed)

With ``dd_weight`` at 0, ``pd = p0``. With ``dd_weight`` at 1, the raw output
is weighted by the level of the decision. With the half level spacing ``a`` of
the order, ``m`` is the larger level index of the decision,
``m = max(|d.re|, |d.im|) / a`` (odd), and::

    pd = (p0 * Q[m] + 2^7) >> 8                  (24-bit signed, no clamp needed)

The weight table ``Q`` of the order is::

    Q[m] = round(256 * N / max(m, c)^2)
    N    = sum(i^2 + j^2) / sum((i^2 + j^2) / max(|i|, |j|, c)^2)

where both sums run over every point ``(i, j)`` of the order, ``i`` and ``j``
being odd levels. ``N`` keeps the mean gain of the weighted detector equal to
that of the raw one. The weight stops growing below the level ``c``, which is 5
from 256-QAM up. Below 256-QAM ``c`` is the largest level of the order, so the
table is 256 throughout and ``pd = p0``. The package holds the table as
``CAR_DD_WEIGHT[order][(m - 1) / 2]``, generated by
``scripts/gen_car_weight.py``:

========= ==================================================================
Order     ``Q[m]`` for ``m = 1, 3, 5, 7, 9, ...``
========= ==================================================================
QPSK      256
16-QAM    256, 256
64-QAM    256, 256, 256, 256
256-QAM   1358, 1358, 1358, 693, 419, 281, 201, 151
1024-QAM  5285, 5285, 5285, 2696, 1631, ... 157, 137
4096-QAM  21010, 21010, 21010, 10719, 6484, ... 141, 132
========= ==================================================================

The script also checks that ``pd`` fits 24 bits for the largest error of
every level, so no clamp is needed.

The sign is chosen so that positive gains close a negative feedback loop. When
``z`` leads ``d`` by ``theta`` radians, ``pd`` is negative and the NCO phase
decreases. The mean symbol energy is about ``2^22`` for every order, so on
average ``pd = -2^16 * theta`` at every order.

The weight removes the false lock points of the raw detector. A point of
level ``m`` is decided on its own grid position only while the rotation stays
below about ``1/m`` radians. Beyond that angle the outer points are decided on
a neighbour and pull the wrong way, and because the raw output of a point grows
with ``m^2``, they outweigh the inner points. The table below gives the mean
detector output of 4096-QAM at 42 dB Es/N0 against a fixed rotation, in units
of ``2^16`` over 40,000 symbols (an ideal detector gives minus the rotation
in radians):

========= ============ ============
Rotation  Raw ``p0``   Weighted
========= ============ ============
10 mrad   -0.0083      -0.0090
20 mrad   -0.0015      -0.0060
30 mrad   +0.0025      -0.0015
40 mrad   -0.0014      -0.0024
60 mrad   +0.0003      -0.0013
100 mrad  -0.0020      -0.0016
========= ============ ============

The raw detector has a stable zero near 37 mrad. Started 40 mrad from the
lock, the model of the carrier alone, with ``kp`` 4/2 and ``ki`` 13/512,
settles there with an MER of 28.2 dB in both runs of 8,000 symbols, and in one
of two runs started 100 mrad from the lock. With the weighted detector it
reaches 41.7 to 41.8 dB in all ten runs from starts between 0 and 0.6 rad. The
raw detector of 256-QAM at 30 dB and of 1024-QAM at 36 dB has false zeros near
0.1 and 0.06 rad, which the weight also removes.

The weight raises the detector noise, because the inner points carry more
weight and their wrong decisions move the phase the most. The weight is
limited at ``c = 5`` for that reason: with ``1/m^2`` down to ``m = 1``, a
single wrong decision of an inner point moves the phase by tens of
milliradians and can start a slip. At 4096-QAM and 42 dB the steady MER of the
carrier alone is 0.1 to 0.2 dB lower than with the raw detector at the same
gains, and the integrator jitter is about 1.8 times as large at 38 dB. In one
run of the top-level 4096-QAM accuracy test (fixed taps, AGC still settling),
the weight kept on for the whole run lowered the MER from 36.4 and 36.8 dB to
29.7 and 32.1 dB.

The weight is therefore meant for pull-in. Set ``dd_weight`` when DD starts at
256-QAM or above, and clear it once the phase error stays within about 20 mrad
(MER above the order's lock level), so that tracking uses the raw detector. At
64-QAM and below the table is flat, and ``dd_weight`` changes nothing.

Ring-based frequency detector
-----------------------------

Ring table
~~~~~~~~~~

With the half level spacing ``a`` of the order (``LEVEL_A``), the points of a
square constellation are ``a * (i + j*1j)`` with odd ``i`` and ``j``. A ring
of odd level ``i`` has the energy ``R = 2 * i^2 * a^2``. The table lists, for
every order, the rings on which every point satisfies ``|re| = |im|``, that is,
no other pair of odd levels of that order has the same energy. It holds at most
eight rings per order, the smallest ones:

========= =================================
Order     Ring levels ``i``
========= =================================
QPSK      1
16-QAM    1, 3
64-QAM    1, 3, 7
256-QAM   1, 3, 7, 9, 11, 13, 15
1024-QAM  1, 3, 7, 9, 11, 19, 21, 23
4096-QAM  1, 3, 7, 9, 11, 19, 21, 23
========= =================================

Every ring also carries a normalization gain, a 16-bit unsigned constant::

    G = round(2^21 / (sqrt(2) * i * a))

It scales a point of the ring to a modulus of ``2^12``. The package holds the
levels and gains (``CAR_RING_LEVEL``, ``CAR_RING_GAIN``) and derives the
energies from ``LEVEL_A``.

Ring selection
~~~~~~~~~~~~~~

The energy is taken from the rotator input, because the rotation does not
change it, and the selection then runs in parallel with the rotator::

    E = y.re^2 + y.im^2                       (32-bit unsigned)
    W = (fd_ring_tol * a^2) >> 6

Symbol ``n`` qualifies (``hit_n = 1``) when the carrier is in FD mode for it
and ``|E - R| <= W`` for a ring of the table, and it then uses that ring's
gain ``G``. Ring energies of one order are at least ``8 * a^2`` apart and
``W`` is below ``4 * a^2``, so at most one ring matches. The tolerance is a
fraction of the ring spacing, the same at every order.

Fourth power and phase error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a qualifying symbol, with ``z`` the rotator output of the same symbol::

    v.re = (z.re * G + 2^8) >> 9
    v.im = (z.im * G + 2^8) >> 9
    s.re = (v.re^2 - v.im^2 + 2^11) >> 12
    s.im = (v.re * v.im + 2^10) >> 11
    w.re = (s.re^2 - s.im^2 + 2^11) >> 12
    w.im = (s.re * s.im + 2^10) >> 11
    pe   = 4 * w.im

``w`` is the fourth power of ``z`` scaled to a modulus near ``2^12``. A point
of a table ring that leads its ideal position by ``theta`` gives
``w = -2^12 * exp(4j*theta)``, so ``pe = -2^16 * theta`` for small
``theta``: the same sign and gain as ``pd``, and the same lock points. A symbol
that does not qualify has ``pe = 0``.

Because ``E <= R + W < 3R``, the modulus of ``v`` stays below 7,200, that of
``s`` below 12,500 and that of ``w`` below 38,000, rotator rounding included. ``v`` therefore fits 14 bits,
``s`` 15 bits and ``w`` 17 bits (signed) with no clamp.

Pair difference
~~~~~~~~~~~~~~~

The detector keeps a reference ``w_ref`` and its age ``k``, the number of
symbols since the reference. Let ``span = min(fd_span, 16)``. For a qualifying
symbol with ``1 <= k <= span``::

    b.re = (w_ref.re * RECIP[k] + 2^11) >> 12
    b.im = (w_ref.im * RECIP[k] + 2^11) >> 12
    c    = w.re * b.im - w.im * b.re
    fd   = clamp((c + 2^7) >> 8, -2^17, 2^17 - 1)

with ``RECIP[k] = round(4096 / k)``::

    4096 2048 1365 1024 819 683 585 512 455 410 372 341 315 293 273 256

``c`` is ``-Im(w * conj(w_ref)) / k``. Over ``k`` symbols the fourth power
turns a residual frequency of ``df`` radians per symbol into an angle of
``4*k*df``, so ``fd`` is about ``-2^16 * sin(4*k*df) / k``, or ``-2^18 * df``
for small offsets. The sign matches ``pd``: a symbol stream whose phase
advances gives a negative ``fd`` and lowers the frequency. Division by ``k`` is a multiplication by the table entry,
and no arctangent is formed. The sign of ``fd`` is right as long as
``4*k*|df| < pi``, so with ``span`` set to 8 the detector pulls in offsets up
to 1/64 of the symbol rate (1.56 %), and with 12 up to 1.04 %.
Every other symbol has ``fd = 0``.

``o_sat_fd[p]`` is set for the symbol when the clamp acts. A pair of nominal
modulus gives at most ``|fd| = 2^16``, so the clamp acts only on symbols far
above their ring.

The reference and age are updated after every symbol::

    if hit_n:       w_ref = w_n, k = 1
    else:           k = min(k + 1, 31)

A symbol in DD mode sets ``k = 31`` after itself, and a restart (see below)
sets it before the restart symbol. No span reaches 31, so the next qualifying
symbol finds no partner and only becomes the new reference. After reset
``k = 31``.

Fourth-power frequency estimator
--------------------------------

The ring detector needs rings that stand apart, which blind CMA does not give
at 256-QAM. Each polarization therefore also has a feed-forward estimator that
measures the residual frequency of the rotator output over a list of stages
and adds each result to the loop integrator. The sequencer schedules it (see
the frequency estimator run in the acquisition sequencer section) and sends a
control word ``ctl`` with every slot, which the carrier holds by count like
the detector mode and applies when the symbol reaches the rotator:

=============== ===============================================================
Field           Meaning for symbol ``n``
=============== ===============================================================
``quiet``       the loop entry of ``n`` is ``(0, 0)``
``acc``         ``n`` belongs to a block of the running stage
``block_end``   ``n`` is the last symbol of its block
``first_block`` that block is the first of its stage
``stage_end``   ``n`` is the last symbol of the stage, always with ``block_end``
``b``           block length exponent ``B`` of the running stage, with every
                symbol that has ``acc`` set
``load``        the estimate of the last stage that ended is added to the
                integrator at ``n``
=============== ===============================================================

Fourth power
~~~~~~~~~~~~

With ``z`` the rotator output of a symbol with ``acc`` set::

    s.re = sat18((z.re^2 - z.im^2 + 2^11) >> 12)
    s.im = sat18((z.re * z.im + 2^10) >> 11)
    u.re = (s.re^2 - s.im^2 + 2^11) >> 12          (25-bit signed)
    u.im = (s.re * s.im + 2^10) >> 11              (25-bit signed)

``sat18`` clamps to -131072 .. 131071. At the mean symbol energy of 2^22 the
modulus of ``s`` is 1,024 and that of ``u`` 256, and ``s`` is clamped only
above 21 dB over the mean energy. ``u`` needs no clamp.

Blocks and products
~~~~~~~~~~~~~~~~~~~

The block sum ``A`` (40-bit signed) starts from zero at the first symbol of
every block and adds ``u`` of each symbol of the block. A block starts at a
symbol with ``acc`` set that follows a ``block_end`` or a symbol without
``acc``. At ``block_end`` the
block is reduced to its mean::

    a.re = sat18((A.re + 2^(B-1)) >> B)     (a = sat18(A) for B = 0)
    a.im = sat18((A.im + 2^(B-1)) >> B)

For the first block of a stage the product sum ``P`` (44-bit signed) is set
to zero and ``a`` is stored as ``a_prev``. For every later block::

    P.re = P.re + a.re * a_prev.re + a.im * a_prev.im
    P.im = P.im + a.im * a_prev.re - a.re * a_prev.im
    a_prev = a

``P`` sums ``a_k * conj(a_(k-1))`` over the ``2^N - 1`` pairs of the stage's
``2^N`` blocks and cannot overflow at ``N`` up to 7. A stage of one block
(``N`` = 0) leaves ``P`` at zero.

``o_sat_fe[p]`` is set for a symbol when ``s`` or ``a`` was clamped in it.

Angle
~~~~~

At ``stage_end`` the angle of ``P`` is found by a vectoring CORDIC that both
polarizations have of their own and that serves every stage. ``P`` is first
normalized. With ``L`` the bit length of ``max(|P.re|, |P.im|)`` (0 for
zero) and ``h = max(L - 16, 0)``::

    x0 = P.re >> h,   y0 = P.im >> h            (17-bit signed)

If ``x0 < 0`` the vector is turned by half a turn, ``x = -x0``, ``y = -y0``
and ``t = 2^23``, and otherwise ``x = x0``, ``y = y0`` and ``t = 0``. Then, for
``i = 0 .. 15``::

    if y >= 0:  x, y, t = x + (y >> i), y - (x >> i), t + T[i]
    else:       x, y, t = x - (y >> i), y + (x >> i), t - T[i]

with ``x`` and ``y`` 19-bit signed, ``t`` taken modulo ``2^24`` and
``T[i] = round(2^24 * atan(2^-i) / (2*pi))``::

    2097152 1238021 654136 332050 166669 83416 41718 20860
    10430 5215 2608 1304 652 326 163 81

``t``, read as a 24-bit signed value, is the angle of ``P`` in phase units
(``2^24`` per turn). When ``P`` is zero the iterations are skipped and
``t = 0``. The package holds the
table as ``CAR_FE_ATAN``.

Frequency word
~~~~~~~~~~~~~~

A residual of ``w`` phase units per symbol turns ``u`` by ``4w`` per symbol and
``P`` by ``4 * w * 2^B``, so the estimate is::

    delta = (t + 2^(B+1)) >> (B + 2)

with ``B`` of the stage that ended. ``delta`` is kept until the next
``stage_end``, and a restart leaves the estimator's state alone, and the symbol with ``load`` set lowers the integrator by it
(see `Loop filter and NCO`_). ``B`` of a stage must keep ``4 * w * 2^B`` inside
half a turn for the largest residual that the stage before can leave.

Timing
~~~~~~

The sequencer sets ``load`` on the symbol ``CAR_FE_GAP`` (16) symbols after
``stage_end``, and the next stage starts with that symbol, the first one
rotated at the new frequency. The fourth power takes the rotator output in
cycle 10 and the angle is ready within the gap at the highest symbol rate.

Loop filter and NCO
-------------------

Number the symbols ``n = 0, 1, 2, ...`` in the order they reach the rotator
after reset, independent of ``meta.count``. Symbol ``n`` leaves an entry
``(u, f)`` for the loop:

===== ========== =============
Mode  ``u``      ``f``
===== ========== =============
DD    ``pd_n``   0
FD    ``pe_n``   ``fd_n``
===== ========== =============

The rotator for symbol ``n`` uses::

    (u_n, f_n) = entry of symbol n-8, or (0, 0) if n < 8 or a restart
                 took place at a symbol r with n-8 < r <= n
    g_n    = u_n if (loop_en == 1 and freeze == 0) else 0
    h_n    = f_n if (loop_en == 1 and freeze == 0) else 0
    prop_n = (g_n * kp.mant) >> kp.shift
    inc_n  = ((g_n * ki.mant * 2^8) >> ki.shift)
           + ((h_n * kf.mant * 2^8) >> kf.shift)
    base_n = freq_init * 2^8    if n == 0, reload_n, or restart_n with keep_n = 0
           = integ_(n-1)        otherwise
    load_n = delta * 2^8        if ctl_n.load, loop_en == 1 and freeze == 0
           = 0                  otherwise
    integ_n = clamp(base_n + inc_n - load_n, -2^31, 2^31 - 1)
    step_n = ((integ_n >> 8) + prop_n) mod 2^24
    phi_n  = (phi_(n-1) + step_n) mod 2^24

with ``phi_(n-1)`` taken as 0 for ``n = 0`` and for a restart symbol.
``loop_en``, ``freeze``, ``kp``, ``ki``, ``kf`` and ``freq_init`` are the
active values for symbol ``n``. ``reload_n`` is true when symbol ``n`` is
tagged and its active ``freq_init`` differs from that of symbol ``n-1``.
``o_sat_loop[p]`` is set for symbol ``n`` when the clamp of ``integ_n`` acts.
The entry of a symbol with ``ctl.quiet`` set is ``(0, 0)`` whatever its mode.
In words: the detector output of symbol ``n`` first rotates symbol ``n + 8``,
and symbol 0 is rotated by ``freq_init``.

In FD mode the loop is a fourth-power PLL on the qualifying symbols, with the
pair difference added to the integrator. The mean phase-detector gain in FD
mode is the DD gain times the share of qualifying symbols (1 for QPSK, 1/2 for
16-QAM, 3/16 for 64-QAM, 7/64 for 256-QAM and less above), and ``fd`` adds
``kf * 0.098`` of the residual frequency to ``o_freq`` per pair. With the
8-symbol loop delay, keep that correction well below 1/8 per pair (``kf`` of 1
or less).

Detector selection
------------------

The mode of a symbol is sampled in the equalizer slot of that symbol, in the
cycle after ``i_slot_start``. In that cycle the committed configuration of a
commit applied at the same slot start is already visible, so with the
sequencer disabled, where ``i_fd_mode`` is the committed ``fd_en``, the tagged
symbol is the first one with the new mode. The carrier holds the mode for
eight slots, indexed by the low bits of the count, and applies it when the
symbol reaches the rotator.

A change of mode takes effect at a symbol boundary:

* Symbol ``m``, the first in its new mode, leaves the first entry of the new
  detector, which first acts on the rotation of symbol ``m + 8``.
* Entries already in the delay queue are applied with the loop filter as they
  were made, so no entry is read with the other detector's meaning.
* The switch leaves ``integ`` and ``phi`` untouched.

Both detectors have the same gain per radian and the same four lock points,
because the ring points are decision points, so the phase does not step at the
switch. The frequency word carries the jitter of the pair difference, which is
larger than that of the DD loop. When that jitter stops at the switch, the DD
loop settles from wherever the word happened to be. To keep that move within
the steady DD jitter, the hand-off follows this rule:

1. Pull in with the acquisition gain (``kf`` of 1/8 for QPSK).
2. Commit ``kf`` of 1/128 (mant 8, shift 10) at least 400 symbols before the
   switch, so the integrator averages the pair difference down.
3. Switch to DD.

The unit test checks the rule on QPSK at +1 % and -1 % of the symbol rate.
Switching to FD from DD clears the detector's reference, so the first FD pair
is formed from symbols that are both in FD mode.

Restart
-------

A restart pulse in the slot of symbol ``s`` restarts the loop at symbol
``r = s + 1``, the first symbol filtered with the restarted taps. The pulse
comes with a keep flag per polarization (``keep``). For symbol ``r`` the
integrator is loaded from the active ``freq_init`` where ``keep`` is 0 and
keeps its value where it is 1, the phase accumulator starts from zero, the detector reference is cleared, and the
entries of symbols before ``r`` are dropped (symbols ``r`` to ``r + 7`` read
zero entries). Apart from a kept integrator, symbol ``r`` therefore behaves
like symbol 0 after reset. The
carrier holds pending restarts by count like the mode, so a restart is never
lost or applied to another symbol, whatever the equalizer latency.

Capture
-------

The table gives the symbols after which the frequency word stays within 10 %
of a +1 % or -1 % offset of the symbol rate, from the model of the carrier
alone fed with ideal equalizer output. The settings were ``kp`` 10/4, ``ki``
10/256, ``fd_span`` 8 and ``fd_ring_tol`` 128, with ``kf`` 1/8 (1/16 for
256-QAM), and each run lasted 20,000 to 60,000 symbols.

========= ========= ==================== ==========================
Order     Es/N0     +1 %                 -1 %
========= ========= ==================== ==========================
QPSK      30 dB     157                  158
16-QAM    30 dB     346                  327
64-QAM    30 dB     19,672               29,589
256-QAM   30 dB     46,885               52,023
1024-QAM  42 dB     not within 60,000    not within 60,000
4096-QAM  42 dB     not within 60,000    not within 60,000
========= ========= ==================== ==========================

At 1024-QAM the word had covered 77 % and 84 % of the offset after 60,000
symbols. At 4096-QAM it had moved less than 10 %, because only the inner rings
stand clear of the noise at 42 dB, so a pair within 8 symbols forms about once
in 2,000 symbols. The sign of the pair difference is right at every order, as
the unit test checks.

Phase noise
-----------

The DD loop tracks Wiener phase noise whose linewidth times the symbol period
is up to 2e-7 (22 Hz at 110 Mbaud, 1.2 Hz at 6 Mbaud) with 4096-QAM at 42 dB
Es/N0, when you set ``kp`` to 12/4 and ``ki`` to 10/128. The model of the
carrier alone, fed with ideal equalizer output, then gives an MER between
40.7 and 41.0 dB in three runs of 12,000 symbols, and the unit test checks
39 dB on both polarizations. At 3e-7 the same gains let the loop slip by a
quarter turn in one run of three.

Derotated error
---------------

The error sent to the tap adaptation is turned back by the same phase that
rotated symbol ``n``::

    o_err.re = sat16((e.re*c + e.im*s + 2^15) >> 16)
    o_err.im = sat16((e.im*c - e.re*s + 2^15) >> 16)

``o_sat_err[p]`` is asserted for one cycle together with ``o_err_valid`` when
either part was clamped. ``o_err_meta`` is the ``i_dec_meta`` of the symbol.

Source of the CMA term
----------------------

The update engine and the sequencer take their CMA term, the gate of SAG and
the sequencer terms from ``o_src``. Where the section of ``p`` ran for the
symbol and ``CMA_Y`` was 0, the section output ``z`` is turned back into the
equalizer frame with the phase of that symbol::

    o_src.re = sat16((z.re*c + z.im*s + 2^15) >> 16)
    o_src.im = sat16((z.im*c - z.re*s + 2^15) >> 16)

Otherwise ``o_src`` is the equalizer output ``y`` of the symbol. ``CMA_Y`` is
taken with the tagged symbol of a commit, like the order. The section output
comes five cycles before the decision of its symbol, when the error path may
still hold the symbol before, so the turn-back reads the rotation store
through a pointer of its own that advances with ``i_dfe_valid``. Four more
multipliers per polarization form the products in cycles 1 and 2 after
``i_dfe_valid``, the sums are rounded in cycle 3, and ``o_src`` leaves in
cycle 4, five cycles ahead of ``o_err`` of the same symbol. ``y`` and
``CMA_Y`` are kept by count from ``i_valid`` in eight entries. In the block
the source of symbol ``n`` leaves 22 cycles after its ``i_valid``, and symbol
``n + 8`` replaces its entry at the earliest in cycle 32.

Pipeline and loop delay
-----------------------

Cycles count from ``i_valid`` of the symbol. A symbol arrives at most every
four cycles, so each polarization time-shares its arithmetic over the slot:
one table and two multipliers serve the rotator and the energy ``E``, two
multipliers serve the error derotation and the DD detector, two more find and
apply the detector weight, and the ring
scaling, the reference scaling and the cross product take one multiplier each,
one part per cycle.

================ ========================================================
Cycle            Work
================ ========================================================
0                queue pop, gains of the symbol's set registered
1                gain multiply and shifts, entry zeroed if the loop is open or dropped
2                integrator, load of the estimate
3                frequency step
4                phase accumulator, products ``y.re^2`` and ``y.im^2``
5                table read at ``k``, signed by the quadrant
6                table read at ``1023-k``, products with the first value
7                products with the second value, ring selection on ``E``
9                sums, rounding and saturation, ``o_z`` in cycle 10
10 to 12         ``v.re`` and ``v.im``, one per cycle
13 to 16         ``s`` and ``w``
14 and 15        pair decision, reference scaled by ``RECIP[k]``
17 to 21         cross product terms, difference, rounding and clamp of ``fd``
22               queue push
================ ========================================================

The estimator runs beside the detector, for symbols with ``acc`` only:

================ ========================================================
Cycle            Work
================ ========================================================
10 and 11        squares of ``z``, real part then imaginary part
13 and 14        ``s`` clamped, one part per cycle
14 and 15        squares of ``s``, giving ``u``
16 and 17        block sums ``A``
17 and 18        block means ``a`` at a block end
18 to 21         products with the block before, one term per cycle
19               ``o_sat_fe``
20 to 23         product sums ``P``
24 to 26         magnitude, shift and half turn of ``P`` at a stage end
27 to 42         CORDIC iterations
43               ``delta``, used by a load from cycle 44
================ ========================================================

Each polarization has two squarers, one for ``z`` and one for ``s``, and one
multiplier for the block products, each used in two or four consecutive
cycles of its symbol. The imaginary part of a square is formed as
``(2*re) * im``, so that both parts round at bit 12 with the same constant.
The CORDIC and its step count serve both stages of a run and take the angle
one iteration per cycle. A load symbol reaches the integrator 16 symbols after
the stage end, at the earliest in cycle 66 of the stage-end symbol, so the
estimate is ready with 22 cycles to spare at the highest symbol rate.

The table value read at ``k`` is the sine in quadrants 0 and 2 and the cosine
in quadrants 1 and 3, and the value read at ``1023-k`` takes the other role,
so each value is multiplied with both parts of ``y`` in its own cycle and the
sums swap their operands in odd quadrants.

The figures of this paragraph are for the carrier unit with the slicer right
after it, as in its unit testbench. The slicer returns the decision 5 cycles
after ``o_valid`` (cycle 15). The error path multiplies the error with the two stored table values in its cycles
0 and 1 and forms the raw detector products in cycle 2. The derotated error
leaves in cycle 4. The weight index is found in parallel: the larger part of
the decision is registered in cycle 0, multiplied by the reciprocal
``CAR_DD_RECIP = ceil(2^16 / 2a)`` of the order in cycles 1 and 2, which gives
``(m - 1) / 2`` in the top bits, and the weight is read from the table in cycle
3, or set to 256 when ``dd_weight`` is 0. The raw output is rounded in cycle 4
and multiplied by the weight in cycles 5 and 6, so the detector output is ready
in cycle 7 (cycle 22 of the symbol), the cycle of the queue push of the same
symbol. The entry of symbol ``n`` is written at the end of cycle 22.

In the block the decision-feedback section sits between the rotator and the
slicer and adds ``DFE_LATENCY`` (8) cycles, so the decision comes in cycle 23
and the detector output in cycle 30. ``hd_top`` therefore sets the parameter
``DEC_DELAY`` of ``hd_carrier`` to ``DFE_LATENCY``, which moves the queue push
to cycle ``22 + DEC_DELAY`` = 30 and carries the frequency detector result
through as many extra gated stages. Symbol ``n + D_CAR`` pops the entry at the
earliest in cycle 32, so the loop delay of 8 symbols holds at the highest
symbol rate with one cycle to spare. ``o_sat_fd`` comes with the push. The order and
``dd_weight`` of each symbol are held by count from its arrival to its
decision, like the mode, because a tagged symbol can change the active order
while earlier symbols are still in the error path.

Every stage register is behind a clock gate enabled by ``(i_en & stage valid) |
~i_rst_n``, the frequency detector stages and the energy products are only
enabled for symbols in FD mode (the testbench counts the ticks of the last
one), and the meta, the detector settings and their stage gates come from
``hd_pipe``. The estimator stages are only enabled for symbols with ``acc``,
the block mean and product stages only at block ends, and the angle steps only
after a stage end.

Checks
------

Concurrent assertions check that:

* the delay queue never overflows or underflows, and the entry popped by a
  symbol came from the symbol exactly ``D_CAR`` places earlier;
* ``D_CAR`` is at most 8 and the queue push of a symbol comes before the pop
  that reads it;
* the held DD detector output is pushed by the symbol that made it;
* the order used by the error path is the one held for the count of its
  decision, and the weighted output fits 24 bits;
* the ``c, s`` store of the error path never overflows or underflows;
* the mode and restart held for a count are used by the symbol of that count;
* the estimate of a stage is written before its load symbol reaches the
  integrator, and a stage ends only after the angle of the one before is done;
* the product sum holds still while its angle is taken, ``u`` fits 25 bits,
  ``P`` never overflows and the normalized vector fits 17 bits;
* symbols arrive at least 4 cycles apart.
