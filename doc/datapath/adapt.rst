Tap store and restart initialization (hd_adapt)
===============================================

The tap store holds the butterfly taps for ``NPATH`` paths of ``NTAPS`` taps
each. Every component (real and imaginary) is a 30-bit two's complement word.
The filter sees bits 29 to 12 as an 18-bit Q2.15 tap on ``o_taps`` (1.0 =
2^15). The twelve bits below are extra fraction bits for the tap updates.
A host write or an initialization clears the extra bits of every tap it
writes. The taps are registers and are read by the filter without delay.

.. list-table:: Tap word
   :header-rows: 1

   * - Bits
     - Content
   * - 29:12
     - Tap as used by the filter (signed, Q2.15)
   * - 11:0
     - Extra fraction bits

Host access
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``i_tap_we``
     - One-cycle write pulse. The tap at ``i_tap_path``, ``i_tap_idx`` takes
       ``i_tap_wdata`` at the end of that cycle, whatever the freeze setting.
   * - ``o_tap_rdata``
     - Register that shows, one cycle later, the 18-bit tap addressed by
       ``i_tap_path`` and ``i_tap_idx``. A write in cycle t is visible in
       cycle t+2 if the address is held.

Permission checks (freeze or stopped sequencer) belong to the register block.
If the filter reads a tap in the cycle it is written, it sees the old value.

Restart initialization
----------------------

A restart (``i_restart``) arrives in phase 0 of the slot of symbol s. The new
taps are written at the clock edge that ends phase 3 of the same slot, so the
filter still reads the old taps for symbol s and symbol s+1 is the first one
filtered with the new taps. The mode and the centre c are
``cfg.init_mode`` and ``cfg.center`` as committed for symbol s (a commit
applied at the start of slot s is included). The rows are taken from the
18-bit taps as they stand before the write.

.. list-table:: Initialization modes (large build)
   :header-rows: 1

   * - Mode
     - Rows written
     - New values
   * - ``INIT_CENTER``
     - all
     - Every tap zero, then HH[c] = VV[c] = 2^15
   * - ``INIT_KEEP_H``
     - VH, VV
     - VV[k] = conj(HH[2c-k]), VH[k] = -conj(HV[2c-k])
   * - ``INIT_KEEP_V``
     - HH, HV
     - HH[k] = conj(VV[2c-k]), HV[k] = -conj(VH[2c-k])
   * - ``INIT_AUTO``
     - as chosen
     - ``INIT_KEEP_V`` if E(HV) > E(HH), otherwise ``INIT_KEEP_H``

A written tap is zero where 2c-k is outside 0 to ``NTAPS - 1``. conj(w)
negates the imaginary part and -conj(w) negates the real part. A negation of
-2^17 gives 2^17-1. The kept row is not written and keeps its extra fraction
bits. In the small build every mode acts as ``INIT_CENTER`` (HH[c] = 2^15,
every other tap zero) and ``o_sat`` stays low.

``o_sat[q]`` is high for one cycle, in the cycle after the write, when a
negation written to path q saturated. Only taps that fall inside the line are
checked.

Energy comparison for INIT_AUTO
-------------------------------

E(q) is the exact sum of ``re^2 + im^2`` over the 64 18-bit taps of path q,
and the comparison is strict, so equal energies keep the H row. Because the
write must land three cycles after the restart, the sums are not computed
from the restart slot. Instead they are formed during every slot from the
taps as the filter reads them (tap k in phase k mod 4) and the result is kept
in a register. A restart in slot s therefore uses the taps that the filter
read for the previous slot (s-1). If the taps did not change between the two
slots, this equals a comparison of the taps at the restart.

The sums run only while ``INIT_AUTO`` is committed, to save power, and the
result is only updated by a slot in which all four phases ran with
``INIT_AUTO``. A commit is applied at a slot start, after phase 0 of that
slot has been read, so commit ``INIT_AUTO`` at least two slots before the
restart that needs it. After a reset the stored result selects
``INIT_KEEP_H`` until a comparison has completed.

If a host write and an initialization reach the same row in one cycle, the
initialization value is stored. Host writes to other rows are not affected.

Reset and clock gating
----------------------

The taps are not reset, and their contents after a hard reset are undefined
(random in simulation). Write them by host access or with an ``INIT_CENTER``
restart before the filter output is used. Every write is blocked while
``i_rst_n`` is low, so the taps keep their values through a software reset.
The restart request, the copied mode and centre, the comparison result and
``o_sat`` are reset by ``i_rst_n``.

Each path has its own clock gate, opened only in a cycle that writes the path
(and during reset). A host write or an initialization opens the gate whatever
the state of ``i_en``, so no write is lost while the unit clock enable is low.
Note that the energy comparison for ``INIT_AUTO`` runs only while ``i_en`` is
high.

The inputs for the adaptation (``i_err_valid``, ``i_err``, ``i_err_meta``,
``i_reg_x``, ``i_bank_en``) are not used yet.

Adaptation rules for the modes not built yet
--------------------------------------------

The update lanes, the error terms and the mode sequence are not built in this release, and
``EQ_CTRL.MODE`` values other than hold have no effect. The following rules are fixed for them
now, because the rest of the chain and the test plan depend on them:

* The error of symbol n updates the taps in the slot of symbol n + ``D_ADAPT`` with the regressor
  ``o_reg_x`` of symbol n, and the filter reads the old value of a tap in the cycle it is updated.
* In whitening the reference tap (the centre tap ``c`` of each direct path) never changes. Only
  taps at an even distance from it (``k - c`` even, whole-symbol spacing) adapt. The taps at an odd
  distance are held at zero and released on entry to CMA. Half-symbol-spaced neighbours of the
  reference would otherwise predict it from the band-limited input and cancel most of the wanted
  signal before CMA starts.
* A restart for a singular butterfly uses ``INIT_AUTO``, so the row that carries its own
  polarization is kept.
