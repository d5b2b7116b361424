Output unit
===========

Each polarization has its own output unit (``hd_out``). It takes one symbol of
soft bits per symbol slot from the slicer, holds it in an elastic buffer of
2,048 symbols and sends it on an AXI4-Stream master port. The buffer absorbs
the difference between the symbol rate and the rate at which your sink accepts
beats. When the buffer is full, new symbols are dropped and counted, and the
first symbol kept after the drops carries a gap flag.

Ports
-----

============== ========= ===== ==============================================
Port           Direction Width Description
============== ========= ===== ==============================================
``i_rst_n``    in        1     Hard reset, synchronous, active low
``i_srst``     in        1     Software reset in progress
``i_test_en``  in        1     Forces every clock gate of the unit open
``i_en``       in        1     Clock enable of the write side (from ``hd_pwr``)
``i_valid``    in        1     Symbol strobe, at most one per symbol slot
``i_llr``      in        72    12 LLRs of 6 bits
``i_order``    in        3     Order code of the symbol
``i_lock``     in        1     Lock flag of the polarization
``i_meta``     in        33    Symbol count and commit tag
``o_tvalid``   out       1     AXI4-Stream TVALID
``i_tready``   in        1     AXI4-Stream TREADY
``o_tdata``    out       72    AXI4-Stream TDATA
``o_tuser``    out       40    AXI4-Stream TUSER
``o_overflow`` out       1     One-cycle pulse per dropped symbol
``o_tag_done`` out       1     One-cycle pulse when a tagged symbol is written
                               or dropped
``o_level``    out       12    Number of symbols held
============== ========= ===== ==============================================

Stream format
-------------

A beat carries exactly one symbol. LLR *k* (*k* = 0 to 11) is placed in
TDATA[6k+5:6k] as a two's complement value. LLRs that the order does not use
are zero, as delivered by the slicer.

========== =====================================================
TUSER bits Content
========== =====================================================
[31:0]     Symbol count, all 32 bits
[34:32]    Order code
[35]       Lock flag of this polarization
[36]       Gap flag
[39:37]    Zero
========== =====================================================

The port follows the AXI4-Stream rules. Once TVALID is asserted it stays high
until the cycle in which TREADY is high, and TDATA and TUSER do not change
while TVALID is high and TREADY is low. You can accept a beat in every cycle.
TLAST, TKEEP and TSTRB are not used.

Elastic buffer
--------------

The buffer is a one-port RAM of 2,048 words of 109 bits, followed by a
prefetch FIFO of four words and the output register. A buffer word contains
TDATA in bits [71:0] and TUSER[36:0] in bits [108:72].

An arriving symbol is registered in the cycle it arrives and written to the
RAM in the next cycle. The write always has the RAM port in its cycle. The
RAM is read in the other cycles whenever it holds a symbol and the prefetch
FIFO has room for the read data, and the read data enters the FIFO one cycle
later. The output register is loaded from the FIFO head when it is empty or
when its beat is accepted. The RAM read decision depends only on registered
state, so TREADY has no combinational path to the RAM.

With an empty buffer and TREADY high, a symbol is accepted on the port five cycles
after the cycle in which ``i_valid`` is high. After a stall, the unit sends a
beat every cycle while the FIFO holds data, and it drains the RAM at up to
three symbols in four cycles while symbols arrive at the fastest symbol rate.

Fill level and overflow
-----------------------

``o_level`` counts the symbols held in the RAM, in the prefetch FIFO and in
the output register, including a symbol that is waiting for its RAM write and
one whose RAM read is in flight. A symbol is counted from the cycle after it
arrives up to and including the cycle of its handshake. The level never
exceeds 2,048.

The buffer is full when ``o_level`` equals 2,048 in the cycle in which a
symbol arrives. A beat accepted in that same cycle does not make room for the
symbol. A symbol that arrives at a full buffer is dropped, and
``o_overflow`` pulses in the following cycle. Symbols that are kept leave in
the order in which they arrived, and each leaves exactly once.

The gap flag (TUSER[36]) is set on the first beat after one or more dropped
symbols, which is the first symbol written after the drops. Every other beat
has the gap flag clear. The symbol count in TUSER tells you how many symbols
were lost.

``o_tag_done`` pulses in the cycle after a symbol with ``meta.tag`` set
arrives, whether the symbol is written or dropped.

Resets
------

================= =============================================================
Reset             Effect
================= =============================================================
Hard reset        TVALID goes low in the first reset cycle, because it is
(``i_rst_n`` low) masked by the reset. Every symbol held is discarded, the
                  gap flag is cleared and ``o_level`` reads zero from the
                  cycle after the first reset edge.
Software reset    The RAM pointers, the prefetch FIFO and a pending gap flag
(``i_srst`` high) are cleared in every cycle of the reset. A beat offered on
                  the port when the reset begins is kept unchanged until its
                  handshake, which can happen during or after the reset. No
                  new beat is offered during the reset. ``o_level`` reads one
                  while the kept beat waits and zero otherwise.
================= =============================================================

Symbols that arrive while ``i_srst`` is high are ignored. The datapath is in
reset during a software reset, so none are expected. The first symbol after
a software reset is accepted in the first cycle with ``i_srst`` low and
leaves behind the kept beat.

Clock gating
------------

The unit uses three kinds of gated clocks. The input register runs only in
cycles with ``i_en`` and ``i_valid`` high. Each prefetch FIFO entry runs only
when it is written, and the output register runs only when it is loaded.
Every gate is also open during a hard reset. The pointers, counters and flags
run on the free clock.

``i_en`` gates only the write side. You must not assert ``i_valid`` while
``i_en`` is low. The read side keeps draining the buffer while the unit is
idle, so a beat that has been offered is never repeated or withdrawn.

The clock gate (``hd_clock_gate``) latches ``i_en | i_test_en`` while the
clock is low and outputs the clock ANDed with the latched enable. It is the
only latch in the design. The synthesis version places the ASAP7 integrated
clock-gate cell ``ICGx1_ASAP7_75t_R`` with ``i_test_en`` on its SE pin.

RAM wrapper
-----------

``hd_ram_sp`` is a one-port RAM with a synchronous read. A cycle with ``i_ce``
and ``i_we`` high writes ``i_wdata``, and a cycle with ``i_ce`` high and
``i_we`` low reads, with the data on ``o_rdata`` in the next cycle only. The
contents are not reset. In synthesis, arrays larger than 4,096 bits are mapped
onto ``fakeram7_2048x39`` macros, sliced in width in 39-bit columns and
stacked in depth in blocks of 2,048 words. The 2,048 x 109 output buffer uses
three macros, and the 4,096 x 36 capture RAM uses two. An array above the
threshold but shallower than 2,048 words still takes whole macros. Smaller
arrays are built from flops.

Clock enables
-------------

``i_en`` comes from ``hd_pwr``, which lowers it only after the symbol
pipelines have drained in idle mode (see the power control section). The read
side of the buffer is never gated by it.
