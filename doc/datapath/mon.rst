Monitor (hd_mon)
================

The monitor measures the modulation error ratio (MER) of each polarization
from the slicer decisions, and it owns the capture RAM, a one-port RAM of
4,096 words of 36 bits behind ``hd_ram_sp``. The RAM holds either a
constellation capture of 4,096 consecutive symbols or a snapshot of every tap.
You start a capture or a snapshot with ``CTRL.CAPTURE`` or ``CTRL.SNAPSHOT``
and read the result through ``CAP_ADDR`` and ``CAP_DATA_LO``/``CAP_DATA_HI``.

Ports
-----

=================== ====== ====================================================
Port                Dir    Description
=================== ====== ====================================================
``i_en``            in     Unit clock enable (``en_mon`` from ``hd_pwr``)
``i_cfg``           in     Committed ``cfg.mon``
``i_slot_start``,   in     Slot timing and count of the equalizer
``i_slot_valid``,
``i_slot_phase``,
``i_slot_count``
``i_taps``          in     Tap bus of the tap store (18-bit view)
``i_dfe_taps``      in     Feedback taps of the decision-feedback sections
``i_eq_*``          in     Equalizer output ``eq_valid``, ``eq_y``, ``eq_meta``
``i_rot_*``         in     Rotator output ``rot_valid``, ``rot_z``, ``rot_meta``
``i_dec_*``         in     Slicer output ``dec_valid``, ``dec``, ``dec_err``,
                           ``dec_meta``
``i_capture``,      in     Actions from ``hd_regs``, one-cycle pulses in the
``i_snapshot``             slot-start cycle of the symbol they act on
``i_cap_rd``,       in     Host read of the capture word at ``i_cap_addr``
``i_cap_addr``
``o_cap_rdata``,    out    Read data, valid in the cycle of ``o_cap_rvalid``
``o_cap_rvalid``
``o_cap_busy``      out    A capture or snapshot is in progress
``o_snap_hold``     out    Tap updates are held (to ``hd_adapt`` and ``hd_dfe``)
``o_mer``,          out    MER and the window means per polarization
``o_mer_err``,
``o_mer_sig``
``o_capture_done``, out    One-cycle pulses at the end of a capture or snapshot
``o_snapshot_done``
``o_sat``           out    MER accumulator or mean clamped, per polarization
=================== ====== ====================================================

MER
---

The MER of polarization ``p`` is taken over windows of ``2^W`` symbols, where
``W`` is ``MON_CTRL.MER_WIN`` (0 to 15). Every symbol that leaves the slicer
counts. For a symbol with decision ``d`` and slicer error ``e = z - d`` (both
16-bit, from ``dec`` and ``dec_err``) the monitor forms

``E = e.re^2 + e.im^2`` and ``S = d.re^2 + d.im^2``

exactly, and adds them to two 40-bit unsigned accumulators. Each addition
saturates at ``2^40 - 1``. When either accumulator of the polarization
clamps, ``o_sat[p]`` is high for one cycle, 5 cycles after ``dec_valid`` of
the symbol. The counter is ``SAT_MER_H`` or ``SAT_MER_V``.

A window closes with the symbol whose count ``n`` satisfies
``n mod 2^W = 2^W - 1``. That symbol is still added. The monitor then loads

``MER_ERR = min(ACC_E >> W, 2^32 - 1)`` and ``MER_SIG = min(ACC_S >> W, 2^32 - 1)``

(the mean powers in LSB squared, truncated) and clears both accumulators, so
the next symbol starts a new window. The symbol count restarts at 0 after
either reset, so the first window is complete.

A mean can only clamp in the first window after a shorter ``W`` is
committed, because that window holds every symbol since the last one closed
(see Window length changes). A clamped mean is counted like an accumulator
clamp, with ``o_sat[p]`` high for the closing symbol and the counter
``SAT_MER_H`` or ``SAT_MER_V``. A symbol raises ``o_sat[p]`` for one cycle at
most, whether its accumulation, a mean or both clamped. When only a mean
clamped, the pulse comes 6 cycles after ``dec_valid`` of the closing symbol,
one cycle later than an accumulator clamp, and when the accumulation clamped
as well, only the pulse at 5 cycles is given. The MER is computed from the
clamped means, so it reads low when ``MER_SIG`` is clamped.

MER in dB
~~~~~~~~~

The MER is computed from the two means, so you can recompute it from
``MER_ERR`` and ``MER_SIG``. The logarithm uses a leading-one detector and a
table of 128 entries:

``LOG_TABLE[i] = round(4096 * log2(1 + i/128))`` for ``i`` = 0 to 127

For ``x > 0`` with its leading one at bit ``k`` (``2^k <= x < 2^(k+1)``),
``m`` is the seven bits below the leading one, ``m = floor(x * 2^(7-k)) - 128``,
with zeros shifted in when ``k < 7``. Then

``L(x) = 4096*k + LOG_TABLE[m]``

is ``log2(x)`` in units of ``2^-12``, truncated at the table. With
``D = L(MER_SIG) - L(MER_ERR)`` the result is

``MER = (D * 12330 + 2^15) >> 16``

a signed 16-bit value in units of 1/256 dB (12330 is
``round(10 * log10(2) * 256 / 4096 * 2^16)``). The special cases are:

================================= ==============
Means                             ``MER``
================================= ==============
``MER_ERR = 0``                   32767
``MER_ERR > 0``, ``MER_SIG = 0``  -32768
================================= ==============

The table truncates the mantissa, so ``L`` can read low by at most
0.011 in ``log2``, and the MER is within 0.04 dB of
``10 * log10(MER_SIG / MER_ERR)``.

``o_mer``, ``o_mer_err`` and ``o_mer_sig`` change together, 10 cycles after
``dec_valid`` of the closing symbol, and hold their values until the next
window closes. All three are zero after either reset until the first window
closes.

Window length changes
~~~~~~~~~~~~~~~~~~~~~

The monitor keeps its own copy of ``W``. It loads it from the committed set
while the datapath reset is active and when a symbol with ``meta.tag`` = 1
leaves the slicer, and that symbol already uses the new ``W``. Windows stay
aligned to the symbol count, so the first window after a change holds every
symbol since the last one that closed, and its sums are shifted by the new
``W``.

Capture
-------

A capture writes 4,096 consecutive symbols of one polarization at one point
of the datapath into the RAM. The point and the polarization are taken from
the committed ``MON_CTRL`` in the cycle of the action, so a commit applied at
the same slot start is not included.

========= ======================================= ===================
CAP_POINT Point                                   Valid
========= ======================================= ===================
0         Equalizer output ``y``                  ``eq_valid``
1         Rotator output ``z``                    ``rot_valid``
2         Slicer error ``z - d``                  ``dec_valid``
3         Decision ``d``                          ``dec_valid``
========= ======================================= ===================

When ``CTRL.CAPTURE`` acts in the slot of symbol ``n``, the capture takes
symbols ``n + 1`` to ``n + 4096``, which is the count that ``ACTION_COUNT``
shows. Symbol ``n + 1 + a`` is written to address ``a``. Symbols are
selected by the count in their metadata, so the captured set does not depend
on the symbol rate or on idle mode.

.. list-table:: Capture word
   :header-rows: 1

   * - Bits
     - Content
   * - 35:32
     - Bits 3 to 0 of the symbol count
   * - 31:16
     - Real part, two's complement
   * - 15:0
     - Imaginary part, two's complement

``CAP_DATA_LO`` returns bits 31:0 of the word and ``CAP_DATA_HI`` bits 35:32.
Each symbol is written in the cycle after its valid. ``o_cap_busy`` rises in
the cycle after the action and falls in the cycle after the write of address
4095. ``o_capture_done`` is high in that same cycle.

Tap snapshot
------------

A snapshot copies every tap into the RAM while tap updates are held, so the
copy is coherent and the adaptation stays symbol-indexed. When
``CTRL.SNAPSHOT`` acts in the slot of symbol ``n``, updates are held in the
slots of symbols ``n + 1`` to ``n + SNAP_SLOTS``. ``SNAP_SLOTS`` is the number
of slots that every tap needs at four per slot, 72 in the large build (256
equalizer and 32 feedback taps) and 12 in the small build (32 and 16). The
hold applies to the equalizer taps and to the feedback taps. An update due in
a held slot is dropped, not deferred. The slot of symbol ``n`` itself updates
normally.

``o_snap_hold`` rises in the cycle after phase 3 of slot ``n`` and falls in
the cycle after phase 3 of slot ``n + SNAP_SLOTS``, so it is high in every
cycle of the held slots and in the gaps between them. It is registered.

Four taps are copied per slot. In phase ``f`` of held slot ``j`` (``j`` = 0
for symbol ``n + 1``), the tap at address ``a = 4j + f`` is read from the tap
bus, and it is written to the RAM in the next cycle. Path ``q``, tap ``k``
goes to address ``q * NTAPS + k``, and feedback tap ``b[k + 1]`` of
polarization ``p`` to address ``NPATH * NTAPS + 16p + k``. The copy takes
every held slot. The other RAM addresses keep their contents. The copied taps
are the ones that process symbols ``n + 1`` to ``n + SNAP_SLOTS``.

.. list-table:: Snapshot word
   :header-rows: 1

   * - Bits
     - Content
   * - 35:18
     - Real part of the 18-bit tap, Q2.15
   * - 17:0
     - Imaginary part of the 18-bit tap, Q2.15

``o_cap_busy`` rises in the cycle after the action and falls in the cycle
after ``o_snap_hold`` falls. ``o_snapshot_done`` is high in that same cycle.

Host reads
----------

A host read (``i_cap_rd``) returns the word at ``i_cap_addr``. The request is
registered, and it uses the RAM port in the first cycle in which no capture or
snapshot write does. ``o_cap_rvalid`` follows two cycles after that, so a read
completes 3 cycles after ``i_cap_rd``, or 4 when a write takes the port in
the cycle after the request. A capture writes at most once per slot, and the
first snapshot write comes at least five cycles after the action, so a read
requested no later than two cycles after ``o_cap_busy`` rises still completes
within 4 cycles. ``hd_regs`` answers ``CAP_DATA_LO`` and ``CAP_DATA_HI`` with
PSLVERR while ``o_cap_busy`` is high and issues no read then. Host reads do not
depend on ``i_en``, so they are answered in idle mode.

Concurrent actions
------------------

=========================================== =================================================
Case                                        Outcome
=========================================== =================================================
``CAPTURE`` while ``o_cap_busy`` is high    Ignored, no interrupt
``SNAPSHOT`` while updates are held         Ignored, no interrupt
``SNAPSHOT`` while a capture is in progress The capture stops without ``CAPTURE_DONE`` and
                                            the snapshot starts. Addresses 0 to
                                            ``NPATH * NTAPS - 1`` hold taps, the rest keep
                                            the captured symbols
``CAPTURE`` and ``SNAPSHOT`` in one slot    The snapshot runs and the capture is ignored
Host tap write during a snapshot            The words copied after the write show the new
                                            tap, so the snapshot is not coherent
Restart during a snapshot                   Each word copied after its tap is rewritten
                                            shows the restarted tap, so the snapshot is not
                                            coherent. See below for the cycles
Commit with a new ``MER_WIN``               Takes effect at the tagged symbol, see above
=========================================== =================================================

Whether a ``SNAPSHOT`` is ignored depends only on the slots of the two
actions, so the held slots are fixed by the symbol counts alone.

A restart in the slot of symbol ``s`` rewrites the equalizer taps at the
clock edge that ends phase 3 of that slot. The feedback taps are cleared
later, when symbol ``s`` passes the decision-feedback section, so the
feedback words copied in the next few slots can still show the old taps.
The table gives the cycle from which the tap bus shows each cleared feedback
tap, with cycle 0 being phase 0 of slot ``s``. The cycle is ``LAT + 13`` to
``LAT + 16``, where ``LAT`` is the equalizer latency (14 cycles in the large
build, 12 in the small build), and it does not depend on the symbol rate.

======================================== =========== ===========
Feedback taps of both polarizations      Large build Small build
======================================== =========== ===========
``b[1]``, ``b[5]``, ``b[9]``, ``b[13]``  27          25
``b[4]``, ``b[8]``, ``b[12]``, ``b[16]`` 28          26
``b[3]``, ``b[7]``, ``b[11]``, ``b[15]`` 29          27
``b[2]``, ``b[6]``, ``b[10]``, ``b[14]`` 30          28
======================================== =========== ===========

A snapshot word takes the tap bus in the cycle of its phase, and a
``TAP_DATA_I`` read takes it in the first cycle of its access phase, so
either shows the cleared tap only from the cycle in the table on. At
110 Mbaud in the small build, for example, the feedback words copied in
slots ``s + 1`` to ``s + 5`` still show the old taps.

Reset and clock gating
----------------------

The datapath reset (hard or software) clears the accumulators, the window
means and MER, ends a capture or snapshot without a done pulse and lowers
``o_snap_hold`` and ``o_cap_busy``. The RAM contents are not reset. Every
register stage sits behind a clock gate opened by ``i_en`` and the stage's
own valid (or write), and every gate is open during reset. With ``i_en`` low
no flop of the unit changes.
