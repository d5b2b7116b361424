Slicer and soft demapper
========================

The slicer takes the rotated symbol ``z`` of each polarization from the carrier
loop and produces two results. The hard decision ``d`` and the slicer error
``z - d`` go back to the carrier loop on a short path. The max-log LLRs of every
bit go to the output buffer on a longer path. Each axis (I and Q) is sliced on
its own as a Gray-mapped PAM, so everything below is written for one axis with
input ``y`` (``z.re`` or ``z.im``, 16-bit two's complement).

Ports
-----

=============== ====== ===================================================
Port            Dir    Meaning
=============== ====== ===================================================
``i_valid``     in     one symbol on ``i_z``, ``i_meta`` (at most every 4 cycles)
``o_dec_valid`` out    decision of one symbol, 5 cycles after ``i_valid``
``o_dec``       out    decided point ``d`` per polarization
``o_dec_err``   out    ``z - d`` per polarization, saturated to 16 bits
``o_dec_meta``  out    ``i_meta`` of the symbol
``o_valid``     out    LLRs of one symbol, 13 cycles after ``i_valid`` (11 in the small build)
``o_llr``       out    12 LLRs per polarization, 6-bit, +-31
``o_order``     out    order code used for the symbol
``o_meta``      out    ``i_meta`` of the symbol
``o_sat``       out    one or more LLRs of the polarization saturated
``o_sat_err``   out    slicer error of the polarization clamped
=============== ====== ===================================================

``o_sat[p]`` is high together with ``o_valid`` and ``o_sat_err[p]`` together
with ``o_dec_valid``. Each is counted once per symbol.

Configuration
-------------

The slicer keeps an active copy of ``order`` and ``llr_scale``. The copy is
loaded from the committed set while ``i_rst_n`` is low and when a symbol with
``meta.tag = 1`` arrives. The tagged symbol is already sliced with the new
values. The order code and the scale of each symbol travel with it through the
pipeline, so a commit never affects a symbol that arrived earlier.

The effective order code ``o`` is the programmed code limited to
``MAX_ORDER_CODE`` (5 in the large build, 4 in the small build). Codes above it,
including the unused codes 6 and 7, are sliced as the highest order of the
build. ``o_order`` carries the effective code.

Per-order constants
-------------------

With ``m = o + 1`` bits per axis and ``L = 2^m`` levels, level ``i``
(0 to ``L-1``) has the value ``v(i) = (2i + 1 - L) * A``.

===== ====== ==== ====== ====== ======== ====
Code  Points L    A      L*A    R        S
===== ====== ==== ====== ====== ======== ====
0     4      2    1448   2896   23       32
1     16     4    648    2592   51       30
2     64     8    316    2528   104      28
3     256    16   157    2512   209      26
4     1024   32   78     2496   421      24
5     4096   64   39     2496   841      22
===== ====== ==== ====== ====== ======== ====

``R = ceil(2^16 / (2A))`` is the reciprocal used by the decision, and
``S = 32 - 2o`` is the LLR scale shift.

Hard decision
-------------

The decision is the nearest level, clamped at the outermost levels. A value
exactly halfway between two levels decides the upper level. You can compute it
as::

    u  = y + L*A                       (17-bit signed)
    uc = min(max(u, 0), 2*L*A - 1)     (13-bit unsigned)
    i  = floor(uc / (2A))              (0 .. L-1)
    d  = (2i + 1 - L) * A

The hardware has no divider. It forms ``q = (uc * R) >> 16``, which is either
``floor(uc / (2A))`` or one more, and subtracts one when ``uc < q * 2A``. The
result equals the formula above for every input. The rule is kept in the
package as three functions, one per pipeline stage (``dec_offset``,
``dec_quotient`` and ``dec_pick``), which the decision-feedback section calls
too. ``dec_pick`` also gives ``d`` as ``q * 2A - (L - 1) A``, or
``q * 2A - (L + 1) A`` after the correction, so no multiply by the level follows.

The slicer error per axis is ``e = y - d`` (17-bit signed) and goes out as
``o_dec_err = sat16(e)``, clamped to -32768 .. 32767. ``o_sat_err[p]`` is
asserted when either axis was clamped. Because ``d`` is the nearest level, the
error of a 16-bit input always fits, so you should never see this flag. ``o_dec``
holds ``d`` for both axes and always fits in 13 bits.

The Gray label of the axis is ``g = i ^ (i >> 1)``. Symbol bit ``b_k`` for
``k < m`` is bit ``m-1-k`` of the I label, and ``b_(m+k)`` is bit ``m-1-k`` of
the Q label.

LLR
---

LLR ``k`` of a polarization belongs to axis I for ``k < m`` and to axis Q for
``m <= k < 2m``, in both cases to label bit ``j = m-1-(k mod m)``. LLRs ``k >= 2m``
are zero.

The competing level ``c_b`` is the level nearest to ``y`` whose label bit ``j``
differs from the decided one. It follows from the decided index without a
search::

    ib = (i with bits j-1..0 cleared) - 1      if bit j of i is 1
    ib = (i with bits j-1..0 cleared) + 2^j    if bit j of i is 0

With ``c = v(i)`` (equal to ``d``) and ``cb = v(ib)`` the raw max-log metric is
the exact integer::

    M = (c - cb) * (2y - c - cb)     (0 <= M < 2^28)

``M`` is never negative, because ``c`` is the nearest level. It is zero only when
``y`` lies exactly halfway between ``c`` and ``cb``.

The metric is scaled by the 16-bit unsigned ``llr_scale[o]`` of the symbol and
rounded half up::

    r   = (M * llr_scale[o] + 2^(S-1)) >> S      (S = 32 - 2o)
    mag = min(r, 31)
    mag = 1 if mag == 0
    LLR = +mag if the decided label bit is 0, else -mag

A positive LLR means bit 0. The LLR saturates when ``r > 31``, and then
``o_sat[p]`` is set for the symbol. LLRs ``k >= 2m`` never saturate. Because a
zero is sent as +-1, the sign of every LLR equals the hard decision.

The hardware computes ``M`` as ``4 * (A*delta) * (A*delta + s*e)`` with
``delta = |i - ib|`` and ``s = +1`` when bit ``j`` of ``i`` is 1, else -1. The
product and the shift use ``M/4`` and ``S - 2``, which gives the same ``r``.

Scale setting
-------------

The shift ``S`` makes ``llr_scale = 4096`` a usable default. A symbol that lies
on its level then gives ``|LLR| = 8`` for QPSK and 6 for the other orders on the
least reliable bits. For calibrated LLRs, set ``llr_scale[o]`` proportional to
``1/sigma^2``, where ``sigma^2`` is the noise variance per axis. The true
max-log LLR is ``M / (2 sigma^2)``, so ``llr_scale[o] = 2^(S-1) / sigma^2``
gives it in units of one LSB.

Pipeline and latency
--------------------

Each axis has its own datapath up to the decision. The LLR multipliers are
shared: one set of six LLR lanes serves the axes of a symbol one after the
other, in the order I and Q of polarization 0, then I and Q of polarization 1.
Axis ``a`` enters the lanes ``5 + a`` cycles after ``i_valid``. Its stage 5
registers hold until then, because the next symbol is at least 4 cycles later.

================ ================================================ ==============
Stage            Work                                             Cycle
================ ================================================ ==============
input            order and scale selection, ``u``, clamp          0
reciprocal       ``uc * R``                                       1
correction       compare with ``q * 2A``, index ``i``, ``d``      2
level            ``A * delta`` per bit                            3
error            ``o_dec``, ``o_dec_err``, ``A*delta + s*e``      4
lane select      one axis into the LLR lanes                      5 + a
metric           ``M / 4`` in two multiplier stages               5 + a, 6 + a
scale            partial products with ``llr_scale``              7 + a
round            sum and rounding constant                        8 + a
output           shift, saturation, zero rule, sign and mapping   12
================ ================================================ ==============

The first axes wait in a hold register until the last axis leaves the lanes.
The output stage then maps all of them to LLR positions in one cycle.

``o_dec_valid`` is asserted 5 cycles after ``i_valid`` and ``o_valid`` 13 cycles
after it. The small build has two axes, so its output stage is cycle 10 and
``o_valid`` follows 11 cycles after ``i_valid``. Every stage register is behind its own clock gate, enabled by
``(i_en & stage valid) | ~i_rst_n``. The valid bits and the active copy are
reset, and the data registers are not.

The lanes rely on the symbol spacing. You must never assert ``i_valid`` twice
within 4 cycles, because a symbol would then overwrite the stage 5 registers of
one that has not yet been through the lanes.

Checks
------

The module carries concurrent assertions that every used LLR has the sign of
its decided bit and is within +-31, that unused LLRs are zero, that the metric
term ``A*delta + s*e`` is never negative, that symbols are at least 4 cycles
apart, that the last axis leaves the LLR lanes as its symbol reaches the output
stage, and that symbol counts leave both outputs in the order they arrived.
