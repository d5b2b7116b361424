Butterfly equalizer filter (hd_feq)
===================================

The filter is a 2x2 butterfly of complex FIR paths, folded four to one so
that a symbol takes exactly four clock cycles (a slot). Every path holds
``NTAPS`` half-symbol-spaced taps. Output H is the sum of paths HH (on input
H) and HV (on input V), and output V is the sum of paths VH (on input H) and
VV (on input V). The small build has path HH only.

.. list-table:: Build sizes
   :header-rows: 1

   * - Build
     - Paths
     - Taps per path
     - Banks per path
     - MAC lanes
     - Latency ``LAT``
   * - Large
     - 4
     - 64
     - 16
     - 64
     - 14 cycles
   * - Small
     - 1
     - 32
     - 8
     - 8
     - 12 cycles

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_hs_strobe``, ``i_hs_last``, ``i_hs_data``
     - in
     - Half-symbol samples from timing recovery. ``i_hs_last`` marks the
       on-time sample that completes a pair.
   * - ``i_taps``
     - in
     - Q2.15 taps from the tap store, read as described below.
   * - ``o_phase_taps``
     - out
     - Per path and bank, tap 4b+f of bank b in phase f, the tap that the
       bank's MAC lane reads. The bank energy walk of ``hd_adapt`` takes it.
   * - ``i_bank_en``
     - in
     - Per path and bank. A bank that is low contributes zero and its MAC
       lane is not clocked.
   * - ``i_commit_arm``
     - in
     - Sampled at ``o_slot_start`` into the symbol's ``meta.tag``.
   * - ``o_slot_start``, ``o_slot_valid``, ``o_slot_phase``
     - out
     - Slot timing. ``o_slot_start`` is high in phase 0, ``o_slot_valid`` in
       phases 0 to 3.
   * - ``o_slot_count``
     - out
     - Count of the symbol in the current slot. Between slots it already
       shows the count of the next symbol.
   * - ``o_reg_x``
     - out
     - Delayed regressor for the adaptation.
   * - ``o_valid``, ``o_y``, ``o_meta``, ``o_sat``
     - out
     - One output per slot. ``o_y`` and ``o_meta`` are valid only while
       ``o_valid`` is high, and ``o_sat`` is low in every other cycle.

Staging and slots
-----------------

Each polarization has a two-entry staging register. A strobe with
``i_hs_last`` low writes entry 0 (the mid-symbol sample x(n-1/2)), a strobe
with ``i_hs_last`` high writes entry 1 (the on-time sample x(n)) and completes
the pair. If the completing strobe is in cycle t, the delay line shifts by two
samples at the clock edge at the end of cycle t+1 and the slot of symbol n
starts in cycle S = t+2. The delay line never moves inside a slot.

Because timing recovery delivers pairs at least four cycles apart, a slot
always ends before the next one starts and the staging never holds more than
one pending pair. Assertions in the RTL check both.

Delay line
----------

Position k of the delay line of a polarization holds x(n - k/2) during the
slot of symbol n, for k = 0 to ``NTAPS + 2*D_ADAPT - 1`` (87 in the large
build, 55 in the small build). Position 0 holds the on-time sample x(n) and
position 1 the mid-symbol sample x(n-1/2).

The delay line reads as zero until filled after either reset. Every pair
position (k = 2j and 2j+1) has a fill bit that is cleared by ``i_rst_n`` and
shifted in with each pair. Position k is therefore filled from the slot of
symbol floor(k/2) onwards, counting symbols from 0 after the reset, and reads
as zero before that, both for the filter and for ``o_reg_x``. The sample
registers themselves are not reset. The filter behaves exactly as if the line
had been filled with zeros at the reset, so you can compare every symbol from
count 0 with a model that starts from zeros. In the formulas below, x(t) is
zero for t < -1/2 (x(-1/2) is the first sample after the reset).

In phase f (cycle S+f) of a slot, ``o_reg_x[pol][b]`` shows position
``2*D_ADAPT + 4*b + f`` of that polarization's line, that is
x(n - D_ADAPT - (4b+f)/2), or zero while that position is not yet filled.
The output is a multiplexer on the delay line, so you must sample it inside
the cycle it belongs to.

Arithmetic
----------

In phase f, the MAC lane of path q and bank b multiplies tap k = 4b+f of path
q with delay line position k of the path's input polarization. The tap and
the bank enable are both sampled in cycle S+f. A tap of phase f that is
written at the clock edge ending cycle S+f is therefore first used in the
next slot. A lane whose bank is disabled or whose position is not yet filled
is not clocked in that phase and adds zero.

All arithmetic is exact up to the final rounding. With x and w the complex
sample and tap in integer units, the output of polarization p for symbol n is

.. math::

   A_p(n) = 2^{14} + \sum_{q \in \{2p, 2p+1\}} \; \sum_{k=0}^{NTAPS-1}
            e_q[\lfloor k/4 \rfloor] \; w_q[k] \, x_{q \bmod 2}(n - k/2)

where e is 1 for an enabled bank and 0 otherwise. Real and imaginary parts are
computed separately as ``Re = wr*xr - wi*xi`` and ``Im = wr*xi + wi*xr``.

.. list-table:: Widths
   :header-rows: 1

   * - Quantity
     - Width
     - Note
   * - Sample x
     - 16, signed
     - integer
   * - Tap w
     - 18, signed
     - Q2.15, 1.0 = 2^15
   * - Partial product row
     - 19, sign bit inverted
     - one per radix-4 digit of the sample and product
   * - Lane output (Re or Im)
     - 35, unsigned, as sum and carry
     - exact, offset by 2L (see below)
   * - Adder tree output
     - 35 + log2(leaves), 40 (large) or 38 (small), unsigned, as sum and carry
     - exact, offset by 2L per leaf
   * - Accumulator
     - 44
     - cannot overflow, so the order of summation does not matter

The output is

``y = saturate16(A >> 15)``

with an arithmetic (floor) shift, so together with the 2^14 in A the result
is rounded to nearest with halves rounded up (towards plus infinity).
Saturation clamps to -32768 and 32767 for the real and imaginary part
separately. ``o_sat[p]`` is high with ``o_valid`` when either part of output
p was clamped. In the small build the sum runs over path HH only.

A tap of 1.0 (2^15) at position 0 of a direct path, with every other tap at
zero, passes x(n) through unchanged.

Multipliers and adder tree
--------------------------

Each MAC lane registers its sample and tap and recodes both parts of the
sample into eight radix-4 digits from -2 to 2. A digit selects zero, the tap
or twice the tap, inverted when the digit is negative, which gives one 19-bit
row per digit and product. The +1 that completes the negation is placed in a
free low bit of the next row, and the last one in a row of its own. The real
part is formed from the digits of xr with wr and the negated digits of xi
with wi, and the imaginary part from the digits of xr with wi and of xi with
wr, so every part has 18 rows and no subtraction.

The sign bit of every row is inverted instead of being extended. Every row is
then a positive number, and the rows of one product sum to the product plus
the offset

.. math::

   L = 2^{18} \sum_{j=0}^{7} 4^j = 2^{18} \cdot 21845

which does not depend on the operands. A lane that is not valid gets zero
digits, so its rows sum to exactly 2L per part. Carry-save adders (3:2)
reduce the 18 rows of each part to a sum and a carry of 35 bits in the cycle
after the operand register. The lane has no carry-propagate adder and no
register after its operands.

The tree of an output takes the sum and carry of every lane of its two paths
as rows (64 in the large build, 16 in the small build) and continues the 3:2
reduction. Its first six levels (five in the small build) run in the same
cycle as the lane and leave 7 rows per part in the large build and 3 in the
small build for the middle register. The remaining levels reduce them to a
sum and a carry, which are registered. Because every
row is positive and the total fits in the tree width, no carry is lost.

The accumulator adds the sum and the carry of the tree in each phase. Instead
of 2^14 it starts each slot from

.. math::

   2^{14} - 4 \cdot 2 \, N_{leaf} \, L \bmod 2^{44}

which takes back the offsets of every lane over the four phases (N_leaf is 32
in the large build and 8 in the small build). All sums are taken modulo
2^44, and A fits in 44 bits, so the result is exact. The only carry-propagate
adder of the datapath is the accumulator.

.. list-table:: Pipeline, for phase f of the slot that starts in cycle S
   :header-rows: 1

   * - Register
     - Loaded at the end of cycle
     - Contents
   * - Lane operands
     - S+f
     - x and w, when the lane is valid
   * - Tree middle
     - S+f+1
     - 7 rows (large) or 3 rows (small) per part and output
   * - Tree output
     - S+f+2
     - sum and carry per part and output
   * - Accumulator
     - S+f+3
     - A, complete after phase 3
   * - Output stages
     - S+7 to S+LAT-1
     - saturated output, 7 stages (large) or 5 (small)

The datapath needs fewer cycles than ``LAT``, and the saturated output
(2 times 32 bits and the saturation flags) is the narrowest place to hold it,
so the output stages make up the difference.

Latency and output
------------------

``o_valid`` is high in cycle S + ``LAT`` for the slot that started in cycle S,
exactly once per slot. ``o_meta.count`` is the symbol count (0 for the first
symbol after a reset, then +1 per slot, wrapping at 2^32) and ``o_meta.tag``
is ``i_commit_arm`` as sampled in cycle S. The output does not depend on the
number of idle cycles between slots.

Reset and clock gating
----------------------

The valid bits, the fill bits of the delay line, the slot phase, the staging
status, the symbol count and the metadata queue are reset by ``i_rst_n``, so
symbols still in the pipeline when a reset starts produce no output. Sample,
tap and pipeline registers are not reset, and the fill bits hide the old
contents of the line. Every pipeline stage sits behind its own clock gate,
opened by ``(i_en & stage valid) | ~i_rst_n``. The MAC lane gates are per path and
bank. ``i_en`` must only change between slots, because a stage that is not
clocked inside a slot loses its data.
