Host and stream interface
=========================

The demodulator takes complex samples at 480 Msps on one AXI4-Stream slave per polarization and
delivers soft bits on one AXI4-Stream master per polarization. You control it through a 32-bit APB4
register block (``hd_regs``) with a 12-bit byte address. The large build has two polarizations (H
and V) and four equalizer paths (HH, HV, VH, VV). The small build has polarization H and path HH only.
Everything runs on the single clock ``i_clk``.

Ports
-----

``NPOL`` is 2 in the large build and 1 in the small build. Index ``p`` of a vector port is the
polarization (H = 0, V = 1).

================================  =========  ============  ==================================================
Port                              Direction  Width         Description
================================  =========  ============  ==================================================
``i_clk``                         in         1             Clock, 480 MHz, equal to the input sample rate
``i_rst_n``                       in         1             Synchronous hard reset, active low
``i_test_en``                     in         1             Scan test enable, opens every clock gate
``i_s_axis_tvalid``               in         NPOL          Input sample valid, expected high in every cycle
``i_s_axis_tdata``                in         NPOL x 32     Input sample, I and Q
``o_m_axis_tvalid``               out        NPOL          Output beat valid
``i_m_axis_tready``               in         NPOL          Output beat accepted
``o_m_axis_tdata``                out        NPOL x 72     Twelve 6-bit LLRs
``o_m_axis_tuser``                out        NPOL x 40     Symbol count, order, lock and gap flags
``i_psel``                        in         1             APB select
``i_penable``                     in         1             APB enable
``i_pwrite``                      in         1             APB write
``i_paddr``                       in         12            APB byte address
``i_pwdata``                      in         32            APB write data
``i_pstrb``                       in         4             APB write byte strobes
``i_pprot``                       in         3             APB protection type, ignored
``o_pready``                      out        1             APB ready
``o_prdata``                      out        32            APB read data
``o_pslverr``                     out        1             APB error response
``o_irq``                         out        1             Interrupt, active high level
================================  =========  ============  ==================================================

Sample input
------------

Each polarization has its own AXI4-Stream slave without TREADY. The block takes one sample per
polarization in every cycle.

=========  ======================================================================================
Bits       Content
=========  ======================================================================================
13:0       I, two's complement
15:14      Ignored (normally the sign extension of I)
29:16      Q, two's complement
31:30      Ignored (normally the sign extension of Q)
=========  ======================================================================================

You should keep TVALID high in every cycle. The block does not stall when it is low. Instead the cycle
is processed as a zero sample (I = Q = 0) and counted in ``SAT_COUNT[SAT_IN_GAP_H]`` or
``SAT_COUNT[SAT_IN_GAP_V]``, so the sample timing of the datapath never depends on TVALID.
Samples that arrive while the datapath is in reset (hard or software) are discarded.

Symbol output
-------------

Each polarization has an AXI4-Stream master that sends one beat per demodulated symbol. A beat can be
sent in every cycle while TREADY is high. Symbols wait in a 2048-entry elastic buffer. When the buffer
is full, new symbols are dropped, and every dropped symbol is counted in ``SAT_COUNT[OVF_OUT_H]`` or
``SAT_COUNT[OVF_OUT_V]`` and sets ``IRQ_STATUS.OVF_H`` or ``IRQ_STATUS.OVF_V``. The fill level is
readable in ``OUT_LEVEL``.

TDATA carries the log-likelihood ratios of the symbol bits. LLR ``k`` (``k`` = 0 to 11) is placed in
bits ``6k+5`` to ``6k``. Each LLR is a two's complement value in -31 to +31, and a positive value
means that the bit is 0. A symbol of order code ``c`` has ``2(c+1)`` bits, and the LLRs above them
are zero. Bit and level ordering, and the scaling by ``LLR_SCALE``, are given in the slicer section of
the datapath description.

=========  ===========  ===========================================================================
TUSER      Field        Content
=========  ===========  ===========================================================================
31:0       COUNT        Symbol count, all 32 bits. The first symbol after either reset has count 0.
34:32      ORDER        Order code of the symbol (0 = QPSK to 5 = 4096-QAM)
35         LOCK         Lock flag of the polarization in the symbol slot of this symbol
36         GAP          Set on the first beat after one or more dropped symbols
39:37      --           Zero
=========  ===========  ===========================================================================

Because the count is carried in full, you can detect dropped symbols and realign the two
polarizations even after a long stall of TREADY.

Register bus
------------

The register block is an APB4 slave with zero wait states, except for a ``TAP_DATA_I`` read (see
`Tap access`_) and a ``CAP_DATA_LO`` read (see `Capture access`_). A transfer takes two cycles (setup and access phase), and back-to-back transfers
are accepted.

* PREADY is low while ``i_rst_n`` is low and in the first cycle after ``i_rst_n`` rises. A transfer
  whose access phase falls in that time is extended until PREADY is high. After that PREADY is
  always high.
* Read data and the error response are decided in the setup phase and are registered, so PRDATA
  shows the value that the register held in the setup phase. A read never changes a register, with
  the exceptions of the tap and capture data registers described under `Tap access`_ and
  `Capture access`_.
* A write takes effect at the end of the access phase, so the new value is visible to a read whose
  setup phase is in the next cycle. This includes the tap write started by ``TAP_DATA_Q``.
* PSTRB enables the write of each byte. Bytes whose strobe is low keep their value. Action bits and
  W1C bits act only when their byte is strobed. A write with every strobe low changes nothing.
* PPROT is accepted and ignored. Every access is allowed.
* PSLVERR is asserted in the access phase, together with PREADY, for the cases in the table below.
  A transfer that answers PSLVERR has no wait states and changes nothing, and a read that answers
  PSLVERR returns zero.

=======================================================  =====================================
Access                                                   Response
=======================================================  =====================================
Read or write of an offset not in the register map       PSLVERR
Write to a register marked RO                            PSLVERR
Read of ``CAP_DATA_LO`` or ``CAP_DATA_HI`` while         PSLVERR
``CAP_STATUS.BUSY`` = 1 or ``STATUS.SRST_BUSY`` = 1
Read of ``TAP_DATA_I`` or write to ``TAP_DATA_Q``        PSLVERR
while ``STATUS.SRST_BUSY`` = 1
Write to ``COMMIT`` or ``COMMIT_COUNT`` while a commit   PSLVERR
is pending
Write to ``TAP_DATA_Q`` that the tap store refuses       PSLVERR
Any other access                                         OKAY
=======================================================  =====================================

These registers reach the tap store and the capture RAM, which are held in reset while
``STATUS.SRST_BUSY`` is 1, so such accesses are refused then. A ``TAP_DATA_I`` write and a
``TAP_DATA_Q`` read stay inside the register block and answer OKAY during a software reset. An access
whose setup phase comes after the last cycle of the software reset is served as usual.

Every register is a 32-bit word at a word-aligned offset. ``i_paddr[1:0]`` is ignored, so every
address of a word selects that word. Bits that are not listed in a field table read as zero and
ignore writes. A field narrower than 32 bits is zero-extended on read, even when it holds a signed
value, except for the tap data registers.

In the small build every entry of polarization V (and of paths HV, VH and VV) reads as zero and
ignores writes. Such a write answers as it would in the large build, so a write to a read-only entry
answers PSLVERR. This covers the second entry of every per-polarization register, ``TRIM_MASK[1]``
to ``TRIM_MASK[3]``, the counters of V events, ``EQ_FREEZE`` bits 3 to 1, ``DFE_CTRL`` bit 13, the V
fields of ``DFE_STATUS``, ``MON_CTRL.CAP_POL``, ``STATUS.LOCK_V`` and ``ACQ_STATUS.LOCK_V``. Only
bit 10 of ``TAP_ADDR.PATH`` is kept there, so the path reads as 0 or 4. The most significant bit of
``EQ_CTRL.CENTER``, ``TAP_ADDR.INDEX`` and each ``ACQ_CENTER`` entry also reads as zero there,
because the small build has 32 taps per path, and ``TRIM_MASK[0]`` has 8 bits for its 8 banks. The
eleven interrupt bits are kept in both builds.

Configuration and commit
------------------------

Every configuration register marked *shadowed* in the register map has two copies: the shadow that
you write and read, and the committed copy that the datapath uses. A write only changes the shadow.
You move all shadows into the committed set at once with a commit, and the change reaches the
datapath on an exact symbol.

To commit, you write ``COMMIT`` with ``GO`` = 1. With ``AT`` = 0 the commit is due at the next
symbol. With ``AT`` = 1 it is due at the symbol whose count you wrote into ``COMMIT_COUNT`` before.
The commit is pending from the cycle after the access phase. At every slot start of the equalizer
(one per symbol) the block checks whether the pending commit is due for the symbol of that slot,
whose count is ``n``:

* ``AT`` = 0: due at the first slot start.
* ``AT`` = 1: due when ``(n - COMMIT_COUNT) mod 2^32 < 2^31``.

At the slot start where it is due, the commit is applied. The committed set is loaded from the
shadows, symbol ``n`` is tagged, ``COMMIT_DONE`` is loaded with ``n`` and ``COMMIT.TAGGED`` is set.
If ``AT`` = 1 and ``n`` differs from ``COMMIT_COUNT``, the target was already in the past, so
``COMMIT.LATE`` and ``IRQ_STATUS.COMMIT_LATE`` are set. The sample-rate units (front end and timing
recovery) use the new values from the cycle after the commit is applied. The symbol-rate units
(adaptation, carrier recovery, slicer) switch when the tagged symbol reaches them, so symbol ``n`` and
every later symbol are processed with the new values and every earlier symbol with the old ones.

The commit stays pending until the tagged symbol has been written to the output buffer or dropped
there. Then ``COMMIT.PENDING`` and ``COMMIT.TAGGED`` clear and ``IRQ_STATUS.COMMIT_DONE`` is set.
Only one commit can be in flight. You should wait for ``COMMIT.PENDING`` = 0 (or the interrupt)
before you write ``COMMIT`` or ``COMMIT_COUNT`` again, because such a write answers PSLVERR while a
commit is pending. You can keep writing shadows while a commit is pending. Writes completed before
the slot start that applies the commit are part of it, and later writes wait for the next commit.

Registers marked *immediate* act at the end of the access phase without a commit. Read-only status
registers show the live value.

Control actions
---------------

Three actions reach the symbol datapath: ``CTRL.RESTART`` (tap restart), ``CTRL.CAPTURE`` (capture
into the capture RAM) and ``CTRL.SNAPSHOT`` (tap snapshot). Writing one of them with 1 makes it
pending, which ``STATUS.RESTART_PENDING``, ``STATUS.CAPTURE_PENDING`` and
``STATUS.SNAPSHOT_PENDING`` show. At the next slot start, which is at the earliest in the cycle after
the access phase, every pending action is issued and ``ACTION_COUNT`` is loaded with ``n + 1``,
where ``n`` is the count of that slot. Actions that are pending together are issued at the same slot
start. No action is issued during a software reset.

For a restart, the filter has already read its taps for symbol ``n`` when they are rewritten, so
symbol ``n + 1`` is the first one filtered with the restarted taps. The tap store initializes the
taps as set by ``EQ_CTRL.INIT_MODE`` and ``EQ_CTRL.CENTER`` as committed for symbol ``n``, so a
commit applied at the same slot start is included. The capture and the snapshot are handled by the
monitor, which sets ``IRQ_STATUS.CAPTURE_DONE`` or ``IRQ_STATUS.SNAPSHOT_DONE`` when it has
finished.

``CTRL.START`` and ``CTRL.STOP`` set and clear the sequencer running flag (``STATUS.RUNNING``). The
flag decides whether the tap store accepts host writes (see `Tap access`_) and lets the
acquisition sequencer run when ``ACQ_CTRL.SEQ_EN`` is 1 (see `Acquisition`_). It does not load
``ACTION_COUNT``. ``CTRL.IDLE`` requests idle mode and is shown in ``STATUS.IDLE`` (see
`Idle mode`_).

Tap access
----------

You reach the equalizer taps and the feedback taps of the decision-feedback sections through a
window of three registers. ``TAP_ADDR`` selects the path and the tap index. Paths 0 to 3 are the
equalizer paths HH, HV, VH and VV with ``NTAPS`` taps each. Paths 4 and 5 are the feedback taps of
polarizations H and V, where index ``k`` (0 to 15) selects ``b[k + 1]``. Taps are complex Q2.15
values with 18 bits per part (1.0 = 32768).

``TAP_ADDR`` keeps only addresses that exist. A written path of 6 or 7 is stored as 4 or 5, and with
path 4 or 5 only bits 3 to 0 of the index are kept. In the small build every equalizer path is
stored as 0 and every feedback path as 4.

To read a tap, you read ``TAP_DATA_I`` and then ``TAP_DATA_Q``. The read of ``TAP_DATA_I`` returns
the real part of the addressed tap, sign-extended to 32 bits, and at the same time stores the
imaginary part of the same tap. The next read of ``TAP_DATA_Q`` returns that stored imaginary part,
so the two halves always belong together even while the taps adapt.

To write a tap, you write the real part to ``TAP_DATA_I`` and then the imaginary part to
``TAP_DATA_Q``. The ``TAP_DATA_I`` write only loads a staging register. The ``TAP_DATA_Q`` write loads
a second staging register and writes both staged parts into the addressed tap. Bits 17 to 0 of the
written data are used in both registers.

The tap store refuses the write, and ``TAP_DATA_Q`` answers PSLVERR, while the sequencer is running
(``STATUS.RUNNING`` = 1) and the addressed path is not frozen. An equalizer path is frozen by its
bit of the committed ``EQ_FREEZE``, and a feedback path by the bit of its polarization in the
committed ``DFE_CTRL.FREEZE``. During a software reset the tap store refuses every write, and a
``TAP_DATA_I`` read is refused as well (see `Register bus`_). The check uses the state in the setup
phase. A refused write changes neither the tap nor the staging registers nor the address, and a
refused read leaves the stored imaginary part and the address unchanged. An accepted write of a
feedback tap also clears the extra fraction bits of its accumulator.

When ``TAP_ADDR.AUTO_INC`` is 1, the address advances after every ``TAP_DATA_Q`` read and after every
accepted ``TAP_DATA_Q`` write that has at least one strobe set. On an equalizer path the index
counts up to ``NTAPS - 1`` and then wraps to 0, and at the wrap the path advances to the next path
(after VV back to HH). On a feedback path the index wraps after 15, and the path alternates between
4 and 5. In the small build the path stays HH or 4. A full path is read with one ``TAP_ADDR`` write
followed by ``NTAPS`` (or 16) pairs of ``TAP_DATA_I`` and ``TAP_DATA_Q`` reads.

The tap address is held in registers that drive the tap store directly. The address is updated at
the end of the access phase, and the tap store registers the addressed tap one cycle later. A
``TAP_DATA_I`` read that answers OKAY therefore has exactly one wait state. PREADY is low in the
first cycle of the access phase, while the tap store registers the tap at the address of the setup
phase, and rises in the next cycle with the real part in PRDATA and the imaginary part stored. A
``TAP_DATA_Q`` read and every tap write answer without wait states. The tap write is decided in the
setup phase of the ``TAP_DATA_Q`` write and reaches the tap at the end of its access phase, together
with the address update, so a read of the same tap that follows immediately returns the written
value.

Acquisition
-----------

The acquisition sequencer runs while ``ACQ_CTRL.SEQ_EN`` is 1 and ``STATUS.RUNNING`` is 1. It sets
the equalizer mode, the carrier detector and the tap restarts on its own, and declares lock per
polarization. Each attempt passes through the states SETTLE, WHITEN, CMA, SAG and DD and ends in
LOCKED or, after ``ACQ_CTRL.MAX_RESTARTS`` counted restarts, in HOLDOFF with the ACQ_FAIL interrupt.
With ``AUTO_RETRY`` = 1 a new attempt starts when ``ACQ_T_HOLDOFF`` has passed. The states, metrics,
detectors and the verdict bound are given in the datapath document, section "Acquisition sequencer
(hd_acq)".

The lock flags appear in ``STATUS.LOCK_H`` and ``STATUS.LOCK_V`` as soon as the sequencer changes
them, and each change sets the LOCK or LOSS interrupt one cycle later. The TUSER lock bit of a beat
is the flag of that symbol's own slot, so the first beat with the bit set is the first symbol
filtered after lock was declared. While ``SEQ_EN`` is 0 the flags stay 0 and ``EQ_CTRL.MODE``,
``CAR_CTRL.FD_EN`` and ``CTRL.RESTART`` act directly, as without a sequencer. A ``CTRL.RESTART``
also reaches the taps while the sequencer runs, and it leaves the sequencer state unchanged.

After idle mode the sequencer confirms lock in DD before it reports LOCKED again, so you see LOSS
and then LOCK around an idle period that starts in LOCKED.

The error-propagation guard of a decision-feedback section can also end the lock of its
polarization. With ``DFE_GUARD.LOSS`` above 0, a run of that many guard trips while tracking clears
the lock flag ``ACQ_DELAY`` (32) symbols later, and LOSS is raised as for a loss on MSE. When neither
flag is left set, the sequencer acquires again from SETTLE.

Bring-up at 1024-QAM and 4096-QAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

You bring a link up at 1024-QAM or 4096-QAM by acquiring at QPSK and then switching the order at a
symbol count that you choose:

1. Acquire with ``ORDER`` at QPSK while the far end sends QPSK, and wait for both lock flags.
2. Read the count of a recent beat from TUSER. Write ``ORDER``, ``AGC_TARGET`` at the mean energy of the new order
   (4,152,330 for 4096-QAM and 4,149,288 for 1024-QAM), slow front-end loops in ``FRONT_CTRL``
   (``AGC_STEP`` 12, ``IQ_STEP`` 14, ``DC_SHIFT`` 15) and ``COMMIT_COUNT``, the count read plus a
   margin that covers the latency of your software. Then commit with ``AT`` = 1.
3. Let the far end start the new order at that symbol or later.

The beat with the committed count is the first one with the new order in TUSER and the LLR width of
that order. The QPSK level 1448 lies 34 LSB from the nearest 1024-QAM level (1482) and 5 LSB from
the nearest 4096-QAM level (1443). QPSK symbols that arrive after the switch therefore still fall in
the decision cell of that point, while dense symbols decided at QPSK do not. Each such QPSK symbol
adds 2,312 (2 x 34^2) to the slicer MSE at 1024-QAM, more than half of the reset loss threshold of
that order (3,833), and 50 at 4096-QAM.
To go back down, switch the far end to QPSK first, at or before the committed symbol. The tests
use a margin of 3,000 symbols at 110 Mbaud and switch the transmitter 1,000 symbols after the commit
on the way up and 1,000 symbols before it on the way down. With the reset value of ``AGC_TARGET``
and the QPSK loop settings, the MER at 4096-QAM stayed between 29.5 and 35.5 dB and the lock was
lost at the thresholds of the order.

Monitor
-------

The monitor measures the MER of each polarization over windows of ``2^MER_WIN`` symbols of the
slicer output. ``MER[p]`` holds the MER in units of 1/256 dB as a signed 16-bit value, and
``MER_ERR[p]`` and ``MER_SIG[p]`` hold the mean error power and the mean decision power of the same
window in LSB squared. The three registers change together when a window closes and are zero after
either reset until the first window closes. The arithmetic is in the monitor section of the datapath
description. A change of ``MON_CTRL.MER_WIN`` takes effect at the symbol tagged by its commit.

Capture
-------

The capture RAM holds 4,096 words of 36 bits. You fill it in one of two ways:

* ``CTRL.CAPTURE`` records 4,096 consecutive symbols of polarization ``MON_CTRL.CAP_POL`` at point
  ``MON_CTRL.CAP_POINT`` (0 equalizer output, 1 rotator output, 2 slicer error, 3 decision). The
  first symbol recorded is the one whose count ``ACTION_COUNT`` shows, and symbol
  ``ACTION_COUNT + a`` goes to address ``a``. The word holds the real part in bits 31:16, the
  imaginary part in bits 15:0 and bits 3 to 0 of the symbol count in bits 35:32.
* ``CTRL.SNAPSHOT`` copies every tap. Tap ``k`` of path ``q`` goes to address ``q * NTAPS + k``,
  and feedback tap ``b[k + 1]`` of polarization ``p`` follows at address
  ``NPATH * NTAPS + 16p + k`` (addresses 256 to 287 in the large build, 32 to 47 in the small
  build). The real part is in bits 35:18 and the imaginary part in bits 17:0 (18-bit Q2.15 each).
  Equalizer and feedback updates are held in the 72 slots (12 in the small build) that follow the
  slot of the action, four taps being copied per slot, so every copied tap belongs to the same set
  and the symbols processed in those slots all use it. Updates due in those slots are dropped.

Both actions take the committed ``MON_CTRL`` as it stands when the action is issued.
``CAP_STATUS.BUSY`` is 1 from the cycle after the action until the last word is written, and then
``IRQ_STATUS.CAPTURE_DONE`` or ``IRQ_STATUS.SNAPSHOT_DONE`` is set. At 110 Mbaud a capture takes about
17,900 cycles, and a snapshot takes its 72 held slots and a few cycles.

The RAM is not reset, so a word that neither a capture nor a snapshot wrote since power-up is
undefined. Reads work in idle mode.

Capture access
--------------

The capture RAM holds 4096 words of 36 bits and is read through a window of three registers.
``CAP_ADDR`` selects the word. A read of ``CAP_DATA_LO`` fetches the word from the RAM, returns its
bits 31 to 0 and stores bits 35 to 32. The next read of ``CAP_DATA_HI`` returns the stored bits, so
both halves belong to the same word. When ``CAP_ADDR.AUTO_INC`` is 1, the address advances after
every ``CAP_DATA_HI`` read that answers OKAY, and it wraps from 4095 to 0.

The fetch adds wait states to the ``CAP_DATA_LO`` read. The request leaves the register block in the
first cycle of the access phase, and PREADY stays low until the data have arrived and been
registered. The RAM answers 1 to 4 cycles after the request, so a read that answers OKAY has 2 to 5
wait states. Every other register except ``TAP_DATA_I``, ``CAP_DATA_HI`` included, answers without
wait states.

While a capture or a snapshot runs (``CAP_STATUS.BUSY`` = 1) and during a software reset
(``STATUS.SRST_BUSY`` = 1), reads of ``CAP_DATA_LO`` and ``CAP_DATA_HI`` are refused (see
`Register bus`_). A refused read fetches nothing, returns zero and leaves the address and the stored
bits unchanged. The check uses the state in the setup phase.

Idle mode
---------

``CTRL.IDLE`` = 1 requests idle mode, and ``CTRL.IDLE`` = 0 ends it. On the request the block stops
passing new symbols into the equalizer at the next symbol boundary, lets the symbols in flight run
through to the output buffer, stops the clocks of the symbol-rate units and then those of the front
end and timing recovery. Every unit keeps all its state. No symbol is lost or repeated. The output
stream keeps draining the buffer in idle mode, and an offered beat is neither repeated nor withdrawn.
Input samples that arrive while the front end is stopped are lost (the inputs have no TREADY) and are
not counted as gaps. The front end and timing recovery continue after the exit as if those samples
had never arrived. At the exit the clocks of the front end and timing recovery start first, then
those of the symbol-rate units, and symbols enter the equalizer again from the first symbol boundary
after 16 cycles. The symbol count continues without a gap, so the first beat after idle mode carries
the count after the last beat before it. Commits and control actions written in idle mode wait for
the first slot after the exit.

Entry takes the time to the next symbol boundary plus 67 cycles from the ``CTRL`` write, and the
exit 19 cycles plus the time to the next symbol boundary. A hard or software reset in idle mode
resets the whole datapath as usual, because every clock gate opens while the reset is asserted.
When the software reset ends with ``CTRL.IDLE`` still 1, the block enters idle mode again.

Trimming
--------

In tracking, with ``PWR_CTRL.TRIM_EN`` = 1, the block switches off outer tap banks whose energy is
below ``TRIM_THRESH``, working inward from both ends of each path. The outermost bank still on at an
end must be low at ``TRIM_PACE.HOLD`` decisions in a row before it is trimmed, together with the low
banks behind it (at most ``TRIM_PACE.STEP`` of them). The bank that holds the centre tap of a direct
path is never trimmed. A trimmed bank has zero taps, is not updated and its clocks stop.
``TRIM_MASK[q]`` shows the trimmed banks of path ``q`` (bit ``b`` for bank ``b``, taps ``4b`` to
``4b + 3``).

The MSE of the window in which the first bank is trimmed is kept as the base. Every bank is restored
when the MSE of either polarization rises above both ``RELEASE_MSE`` and ``base + (base >>
TRIM_PACE.RISE)``, at every restart, when the block leaves tracking, and every ``PROBE_INTERVAL``
symbols while any bank is trimmed. Between the two levels the trimmed banks stay as they are, and no
further bank is trimmed once the MSE is above ``base + (base >> (RISE + 1))``. Each cut is on trial
for two windows. If the MSE of either polarization then lies above ``C + (C >> (RISE + 3))``, where
C is the MSE of that polarization in the window in which the cut was made, its banks come back and no
bank is trimmed again until the next restore. A single trimmed bank
comes back when the energy of the bank inside it rises by ``RESTORE_THRESH`` and the same share over
its energy when it became the outermost bank. After a restore trimming waits
``PWR_CTRL.RETRIM_WINDOWS`` metric windows before it is evaluated again. ``RELEASE_MSE`` should be
set below the loss threshold that ``ACQ_MSE_LOSS`` gives at the committed order, so that a restore
comes before loss of lock. Unlike that threshold, ``RELEASE_MSE`` is not scaled to the order.
Trimming decisions are made once every 64 symbols, and the rules are in the power section of the
datapath description.

Interrupts
----------

``o_irq`` is high while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. A status bit is set
by its event, independent of the enable, and stays set until you clear it by writing 1 to it.

==============  ===  ===========================================================================
Bit             Pos  Set by
==============  ===  ===========================================================================
OVF_H           0    A symbol of polarization H was dropped at the output buffer
OVF_V           1    A symbol of polarization V was dropped at the output buffer
COMMIT_DONE     2    A commit completed (tagged symbol at the output buffer, or software reset)
COMMIT_LATE     3    A commit in ``AT`` mode was applied after its target count
LOCK            4    A lock flag of either polarization went from 0 to 1
LOSS            5    A lock flag of either polarization went from 1 to 0
ACQ_FAIL        6    An acquisition attempt reached ``ACQ_CTRL.MAX_RESTARTS`` and gave up
CAPTURE_DONE    7    The monitor finished a capture
SNAPSHOT_DONE   8    The monitor finished a snapshot
SAT             9    Any of the saturation and overflow events of ``SAT_COUNT`` 0 to 41, 44 and 45
GUARD           10   An error-propagation guard tripped (``SAT_COUNT`` 42 or 43)
==============  ===  ===========================================================================

Saturation counters
-------------------

Every saturation and overflow point of the datapath has a 32-bit counter ``SAT_COUNT[i]`` at offset
``0x400 + 4i``. The counter advances by one in every cycle in which its event occurs (at most once
per sample or symbol of the unit) and stops at ``2^32 - 1``. A write of any value with at least one
strobe set clears it. ``SAT_SUMMARY`` bit ``i`` is 1 while ``SAT_COUNT[i]`` is not zero, for
counters 0 to 31, and ``SAT_SUMMARY_HI`` bit ``i - 32`` does the same for counters 32 to 45.
Counters 42 and 43 count the trips of the error-propagation guards, which set ``IRQ_STATUS.GUARD``
instead of ``IRQ_STATUS.SAT``.

=====  ==================  ============================================
Index  Name                Event
=====  ==================  ============================================
0      SAT_IN_GAP_H        Input cycle with TVALID low, H
1      SAT_IN_GAP_V        Input cycle with TVALID low, V
2      SAT_FRONT_DC_H      DC removal saturated, H
3      SAT_FRONT_DC_V      DC removal saturated, V
4      SAT_FRONT_IQ_H      IQ correction saturated, H
5      SAT_FRONT_IQ_V      IQ correction saturated, V
6      SAT_FRONT_AGC_H     AGC output saturated, H
7      SAT_FRONT_AGC_V     AGC output saturated, V
8      SAT_TIM_NCO         NCO increment clamped
9      SAT_TIM_LOOP        Timing loop filter saturated
10     SAT_FARROW_H        Interpolator output saturated, H
11     SAT_FARROW_V        Interpolator output saturated, V
12     SAT_FEQ_H           Equalizer output saturated, H
13     SAT_FEQ_V           Equalizer output saturated, V
14     SAT_TAP_HH          Tap update or restart saturated, path HH
15     SAT_TAP_HV          Tap update or restart saturated, path HV
16     SAT_TAP_VH          Tap update or restart saturated, path VH
17     SAT_TAP_VV          Tap update or restart saturated, path VV
18     SAT_ERR_H           Derotated decision error clamped, carrier, H
19     SAT_ERR_V           Derotated decision error clamped, carrier, V
20     SAT_CAR_ROT_H       Rotator output saturated, H
21     SAT_CAR_ROT_V       Rotator output saturated, V
22     SAT_CAR_LOOP_H      Carrier loop saturated, H
23     SAT_CAR_LOOP_V      Carrier loop saturated, V
24     SAT_LLR_H           LLR clipped at +-31, H
25     SAT_LLR_V           LLR clipped at +-31, V
26     SAT_ACQ_METRIC_H    Acquisition metric saturated, H
27     SAT_ACQ_METRIC_V    Acquisition metric saturated, V
28     SAT_MER_H           MER accumulator or mean clamped, H
29     SAT_MER_V           MER accumulator or mean clamped, V
30     OVF_OUT_H           Symbol dropped at the output buffer, H
31     OVF_OUT_V           Symbol dropped at the output buffer, V
32     SAT_DEC_ERR_H       Decision error clamped, slicer, H
33     SAT_DEC_ERR_V       Decision error clamped, slicer, V
34     SAT_UPD_ERR_H       Adaptation error clamped after step scaling, H
35     SAT_UPD_ERR_V       Adaptation error clamped after step scaling, V
36     SAT_CAR_FD_H        Frequency detector output clamped, H
37     SAT_CAR_FD_V        Frequency detector output clamped, V
38     SAT_DFE_H           Decision-feedback output clamped, H
39     SAT_DFE_V           Decision-feedback output clamped, V
40     SAT_DFE_TAP_H       Feedback tap or scaled error clamped, H
41     SAT_DFE_TAP_V       Feedback tap or scaled error clamped, V
42     DFE_GUARD_H         Error-propagation guard tripped, H
43     DFE_GUARD_V         Error-propagation guard tripped, V
44     SAT_CAR_FE_H        Frequency estimator square or block mean clamped, H
45     SAT_CAR_FE_V        Frequency estimator square or block mean clamped, V
=====  ==================  ============================================



Resets
------

The hard reset ``i_rst_n`` is synchronous and active low. It resets every register of the block to
the reset value in the register map, both shadow and committed copies, clears every counter and
interrupt bit, ends any commit or restart request, and resets the whole datapath. The first transfer
after a hard reset reads the reset values, and the first symbol out of the equalizer has count 0.

The software reset is started by writing ``CTRL.SRST`` = 1. It holds the datapath reset low for
exactly 8 cycles, starting in the cycle after the access phase, and ``STATUS.SRST_BUSY`` is 1 for
these cycles. Another ``SRST`` write during the software reset starts the 8 cycles again. The software
reset resets the front end, timing recovery, equalizer, adaptation, carrier recovery and slicer, and
flushes the output buffers. It does not reset the register block, so every register keeps its value,
with these exceptions:

* ``STATUS.RUNNING`` is cleared, also when the same write sets ``START``.
* A commit that has been applied (``COMMIT.TAGGED`` = 1) is complete. ``COMMIT.PENDING`` clears and
  ``IRQ_STATUS.COMMIT_DONE`` is set. This also holds for a commit applied in the cycle of the
  ``SRST`` access phase.
* A commit that has not been applied stays pending and is applied at the first due slot start after
  the reset. A pending restart likewise stays pending.

During the software reset every symbol-rate unit loads its active settings from the committed set,
so the datapath restarts with the last committed configuration. The symbol count restarts at 0. The
taps are not reset, so you should request a restart if you need defined taps.

===================  =========================================  =========================================
Port                 While ``i_rst_n`` is low                   During a software reset
===================  =========================================  =========================================
PREADY               Low, and low for one more cycle after the  High, transfers complete with zero wait
                     release                                    states
PRDATA, PSLVERR      Zero from the cycle after the reset is     Normal
                     applied
Capture and tap      Reset to their reset values                Capture data reads, ``TAP_DATA_I`` reads
windows                                                         and ``TAP_DATA_Q`` writes are refused
                                                                with PSLVERR and change nothing (see
                                                                `Register bus`_)
Input TDATA, TVALID  Samples discarded                          Samples discarded, not counted as gaps
Output TVALID        Low from the first reset cycle, and an     An offered beat stays unchanged until it
                     offered beat is lost                       is accepted. New symbols follow it when
                                                                the reset ends
Output TDATA, TUSER  Not valid                                  Unchanged while the offered beat waits
``o_irq``            Low from the first cycle after the reset   Follows ``IRQ_STATUS`` and ``IRQ_ENABLE``
                     is applied
===================  =========================================  =========================================

Concurrent host and hardware events
-----------------------------------

These rules apply when a host access and a hardware event meet on the same register, counter or tap.
"In one cycle" means the access phase of the write and the event are in the same clock cycle.

============================================================  ===================================================
Case                                                          Outcome
============================================================  ===================================================
Counter event and counter clear in one cycle                  The clear wins and the event is counted, so the
                                                              counter reads 1
Counter at ``2^32 - 1`` and an event                          The counter stays at ``2^32 - 1``
Interrupt event and W1C of the same bit in one cycle          The event wins and the bit stays 1
``COMMIT`` written while a commit is pending                  PSLVERR, nothing changes
``COMMIT_COUNT`` written while a commit is pending            PSLVERR, nothing changes
``COMMIT`` write and a slot start in one cycle                The commit is applied at a later slot start
``COMMIT`` write in the cycle before a slot start             The commit is applied at that slot start
Shadow write in the cycle in which a commit is applied        The shadow takes the value, the commit does not
                                                              include it
Shadow write while a commit is pending, before it is applied  The commit includes it
``SRST`` write after the commit was applied, or in the cycle  The commit completes (``IRQ_STATUS.COMMIT_DONE``)
in which it is applied
``SRST`` write while the commit waits for its slot            The commit stays pending
``RESTART``, ``CAPTURE`` or ``SNAPSHOT`` written while the    One action is issued
same action is pending
Action write and a slot start in one cycle                    The action is issued at a later slot start
Several actions pending at one slot start                     All are issued in the same cycle, and
                                                              ``ACTION_COUNT`` is loaded once
``SRST`` write while an action is pending                     The action stays pending and is issued at
                                                              the first slot start after the reset
``SRST`` write while a software reset runs                    The 8 reset cycles start again
``START`` and ``STOP`` in one write                           The sequencer is stopped
``TAP_DATA_Q`` write while the path adapts (running, not      PSLVERR, tap, staging and address unchanged
frozen)
Host tap write and a filter read of that tap in one cycle     The filter uses the old value
Host tap write and an adaptation update of that tap at the    The host value is stored and that update is lost.
same clock edge                                               Freeze the path first to write a predictable value
Host tap write before the update of that tap in the same      The update is applied to the host value
slot
``TAP_DATA_I`` read while the taps adapt                      Real and imaginary parts are taken in the same
                                                              cycle
Commit applied between the setup and the access phase of a    The check uses the committed ``EQ_FREEZE`` and
``TAP_DATA_Q`` write                                          ``DFE_CTRL.FREEZE`` of the setup phase
Capture data read whose setup phase is in the cycle of a      The read returns the word as it was before the
``CAPTURE`` or ``SNAPSHOT`` action                            capture or snapshot writes it
``CAPTURE`` written while a capture or snapshot runs          Ignored, ``CAPTURE_DONE`` is not set
``SNAPSHOT`` written while a snapshot holds updates           Ignored, ``SNAPSHOT_DONE`` is not set
``SNAPSHOT`` written while a capture runs                     The capture stops without ``CAPTURE_DONE`` and
                                                              the snapshot runs
``CAPTURE`` and ``SNAPSHOT`` in one write                     The snapshot runs and the capture is ignored
Tap write while a snapshot runs                               Words copied after the write show the new tap
``RESTART`` while a snapshot runs                             Words copied after each tap is rewritten show the
                                                              restarted tap. The feedback taps are cleared
                                                              25 to 30 cycles after the start of the
                                                              restart's slot (monitor section, Concurrent
                                                              actions)
Commit of a new ``MON_CTRL`` while a capture runs             The running capture keeps its point and
                                                              polarization
``IDLE`` set while a capture or snapshot runs                 The capture or snapshot continues after the exit
                                                              from idle mode, with the same symbols
``CAP_DATA_LO`` or ``CAP_DATA_HI`` read while a capture or    PSLVERR, the address is unchanged
snapshot runs
Capture or snapshot starting while a ``CAP_DATA_LO`` read     The read completes with the fetched word
waits for its word
============================================================  ===================================================

Register block connections
--------------------------

Inside the top level the register block (``hd_regs``) drives the configuration and control of the
datapath. You only need this section if you connect or test the block on its own. Every signal is
synchronous to ``i_clk``, and "combinational" means that the output follows its inputs in the same
cycle.

===================  =========  ==========================================================================
Signal               Direction  Behaviour
===================  =========  ==========================================================================
``o_dp_rst_n``       out        Datapath reset, active low. Low while ``i_rst_n`` is low (combinational)
                                and in the 8 cycles after the access phase of a ``CTRL.SRST`` write.
``o_srst``           out        High in those 8 cycles only (registered).
``o_idle``           out        ``CTRL.IDLE`` (registered).
``o_run``            out        ``STATUS.RUNNING`` (registered).
``o_cfg``            out        Committed set (``cfg_t``, registered). It changes in the cycle after a
                                commit is applied.
``i_slot_start``     in         First cycle of an equalizer slot.
``i_slot_valid``,    in         Slot in progress and its phase (0 to 3). The last phase tells that a
``i_slot_phase``                slot starting in the next cycle has the count ``i_slot_count + 1``.
``i_slot_count``     in         Count of the symbol of the slot, and between slots the count of the next
                                one. It steps at the end of phase 3.
``o_commit_arm``     out        Registered. In a cycle with ``i_slot_start`` it is high when a commit is
                                pending, not yet applied, due for the count of that slot and no software
                                reset is in progress. The check is made in the cycle before, from the
                                count that the slot will have. The commit is applied in a cycle with
                                ``i_slot_start`` and ``o_commit_arm`` both high. In other cycles the
                                value has no meaning.
``i_tag_done``       in         The tagged symbol reached the output buffer. It completes an applied
                                commit and is ignored otherwise.
``o_restart``,       out        Combinational. High in the cycle with ``i_slot_start`` in which a pending
``o_capture``,                  action is issued (never during a software reset).
``o_snapshot``
``i_status``         in         Live status for the read-only registers. ``lock`` also sets the LOCK
                                and LOSS interrupts one cycle after it changes. ``cap_busy`` makes
                                capture data reads answer PSLVERR.
``i_hw_event``       in         One-cycle pulses (``hw_event_t``) that set ``ACQ_FAIL``,
                                ``CAPTURE_DONE`` and ``SNAPSHOT_DONE`` in ``IRQ_STATUS``.
``i_sat``            in         One bit per counter, counted in every cycle in which it is high. The
                                guard trip bits set ``GUARD`` and the others ``SAT``.
``o_tap_path``,      out        Registered. The tap address that ``TAP_ADDR`` holds. Bit 2 of the path
``o_tap_idx``                   selects the feedback taps, and bit 0 then the polarization.
``i_tap_rdata``,     in         The equalizer tap and the feedback tap at the address presented in the
``i_dfe_tap_rdata``             previous cycle (registered in the tap store and in the section). A
                                ``TAP_DATA_I`` read takes the one of the addressed path in its first
                                access cycle, with PREADY low.
``o_tap_we``,        out        Registered. One-cycle write pulse in the access phase of an accepted
``o_dfe_tap_we``,               ``TAP_DATA_Q`` write with at least one strobe set, on ``o_tap_we`` for an
``o_tap_wdata``                 equalizer path and on ``o_dfe_tap_we`` for a feedback path. ``re`` is
                                the staged real part, ``im`` the written imaginary part merged by
                                strobes into the staged one. ``o_tap_path`` and ``o_tap_idx`` give the
                                addressed tap, which is the address of the setup phase.
``o_cap_rd``,        out        Registered. One-cycle read request of capture word ``o_cap_addr`` in the
``o_cap_addr``                  first access cycle of a ``CAP_DATA_LO`` read that is not refused.
``i_cap_rdata``,     in         The requested word, with a one-cycle ``i_cap_rvalid`` pulse 1 to 4
``i_cap_rvalid``                cycles after ``o_cap_rd``. PREADY rises in the cycle after the pulse.
===================  =========  ==========================================================================

The register fields map to the members of ``cfg_t`` by name: field ``FIELD`` of a register of unit
``u`` drives ``cfg.u.field`` (lower case). A ``*_MANT`` and ``*_SHIFT`` pair drives the ``mant`` and
``shift`` of one ``step_t``. The table lists the registers of each unit and the members that are
named differently.

=============  ==========================================  ===========================================
``cfg`` part   Registers                                   Members named differently
=============  ==========================================  ===========================================
``front``      FRONT_CTRL, AGC_TARGET, IQ_GAIN_OVR,        ``agc_target`` (TARGET), ``iq_gain_ovr``
               IQ_PHASE_OVR, FRONT_TRACK                   (GAIN), ``iq_phase_ovr`` (PHASE),
                                                           ``agc_step_track``, ``agc_win_track``,
                                                           ``iq_step_track``, ``dc_shift_track``
                                                           (AGC_STEP, AGC_WIN, IQ_STEP, DC_SHIFT of
                                                           FRONT_TRACK), ``agc_freeze_locked``
                                                           (AGC_FREEZE_LOCKED of PWR_CTRL)
``timing``     TIM_CTRL, TIM_INC, TIM_NARROW_STEPS,        ``kp``, ``ki`` (KP_*, KI_*),
               TIM_NARROW_PERIOD                           ``narrow_steps`` (STEPS),
                                                           ``narrow_period`` (PERIOD)
``adapt``      EQ_CTRL, EQ_FREEZE, STEP_WHITEN, STEP_CMA,  ``step_whiten`` to ``step_track`` (MANT and
               STEP_SAG, STEP_DD, STEP_TRACK               SHIFT of the step registers)
``carrier``    CAR_CTRL, CAR_GAIN, CAR_FD, CAR_FREQ_INIT,  ``kp``, ``ki``, ``kf``, ``freq_init`` (FREQ),
               CAR_TRACK, CAR_KF_LOW, CAR_FE,              ``kp_track``, ``ki_track`` (KP_*, KI_* of
               CAR_FE_STAGES                               CAR_TRACK), ``kf_low`` (KF_* of CAR_KF_LOW),
                                                           ``fe_en``, ``fe_last``, ``fe_start`` (EN,
                                                           LAST, START of CAR_FE), ``fe_stage[s].b``
                                                           and ``fe_stage[s].n`` (Bs and Ns of
                                                           CAR_FE_STAGES)
``slicer``     ORDER, LLR_SCALE[0] to LLR_SCALE[5]         ``llr_scale[k]`` (SCALE of LLR_SCALE[k])
``acq``        ACQ_CTRL, ACQ_T_SETTLE to ACQ_DET_FRAC,     ``t_settle`` to ``det_frac`` and ``mse_dd``
               ACQ_CENTER0, ACQ_CENTER1, ACQ_MSE_DD,       (VALUE of the register of that name),
               ACQ_SCHED, ACQ_STEP_GEAR0, ACQ_STEP_GEAR1,  ``center_list[k]`` (entry ``k``),
               ACQ_DISP_GEAR0 to ACQ_DISP_GEAR2            ``step_gear[g]`` (MANT and SHIFT of gear
                                                           ``g``), ``disp_gear[g]`` (VALUE of
                                                           ACQ_DISP_GEARg)
``mon``        MON_CTRL                                    None
``pwr``        PWR_CTRL (except AGC_FREEZE_LOCKED),        ``trim_thresh``, ``release_mse``,
               TRIM_THRESH, RELEASE_MSE, PROBE_INTERVAL,   ``probe_interval``, ``restore_thresh``
               RESTORE_THRESH, TRIM_PACE                   (VALUE), ``trim_hold``, ``trim_step``,
                                                           ``trim_rise`` (HOLD, STEP, RISE)
``dfe``        DFE_CTRL, DFE_STEP_SOFT, DFE_STEP_HARD,     ``step_soft`` to ``step_track`` (MANT and
               DFE_STEP_TRACK, DFE_GUARD, DFE_DWELL        SHIFT of the step registers), ``guard_en``,
                                                           ``guard_win``, ``guard_loss``,
                                                           ``guard_trip`` (fields of ``DFE_GUARD``),
                                                           ``guard_dwell`` (DWELL)
=============  ==========================================  ===========================================

Register map
------------

Access codes: RO is read-only, RW is read and write, W1C is write 1 to clear, and WO is an action bit
that acts when written with 1 and reads as zero. ``[p]`` is a polarization at
``base + 4p``, ``[q]`` a path at ``base + 4q`` and ``[i]`` a counter at ``base + 4i``. The reset
column gives the large build. The small build differs in ``BUILD``, ``EQ_CTRL``, ``ACQ_CENTER0`` and
``ACQ_CENTER1``, as given in their field tables.

======  ==================  ======  =========  ==========  ========================================
Offset  Register            Access  Update     Reset       Content
======  ==================  ======  =========  ==========  ========================================
0x000   ID                  RO      --         0x48440001  Block identifier
0x004   BUILD               RO      --         0x00541040  Build sizes
0x008   CTRL                RW      immediate  0x00000000  Actions and idle request
0x00C   STATUS              RO      --         0x00000000  Running, reset and lock state
0x010   COMMIT              RW      immediate  0x00000000  Commit request and state
0x014   COMMIT_COUNT        RW      immediate  0x00000000  Target count of a commit in AT mode
0x018   COMMIT_DONE         RO      --         0x00000000  Count of the last tagged symbol
0x01C   ACTION_COUNT        RO      --         0x00000000  Count of the last control action
0x020   SYMBOL_COUNT        RO      --         --          Count of the current equalizer slot
0x024   IRQ_STATUS          W1C     immediate  0x00000000  Interrupt status
0x028   IRQ_ENABLE          RW      immediate  0x00000000  Interrupt enable
0x02C   SAT_SUMMARY         RO      --         0x00000000  Non-zero saturation counters 0 to 31
0x030   SAT_SUMMARY_HI      RO      --         0x00000000  Non-zero saturation counters 32 to 45
0x040   FRONT_CTRL          RW      shadowed   0x0A61A1C1  Front end control
0x044   AGC_TARGET          RW      shadowed   0x00400000  AGC target power
0x048   IQ_GAIN_OVR         RW      shadowed   0x00000000  IQ gain override
0x04C   IQ_PHASE_OVR        RW      shadowed   0x00000000  IQ phase override
0x050   AGC_GAIN[p]         RO      --         --          AGC gain
0x058   IQ_GAIN[p]          RO      --         --          IQ gain estimate
0x060   IQ_PHASE[p]         RO      --         --          IQ phase estimate
0x068   AGC_POWER[p]        RO      --         --          Power at the AGC output
0x070   FRONT_TRACK         RW      shadowed   0x0000FEAC  Front-end loop settings while tracking
0x080   TIM_CTRL            RW      shadowed   0x0A102101  Timing loop control and gains
0x084   TIM_INC             RW      shadowed   0x75555555  Nominal NCO increment
0x088   TIM_INTEG           RO      --         --          Timing loop integrator
0x08C   TIM_NARROW_STEPS    RW      shadowed   0x00000003  Timing loop narrowing steps
0x090   TIM_NARROW_PERIOD   RW      shadowed   0x00000BB8  Symbols between narrowing steps
0x100   EQ_CTRL             RW      shadowed   0x00002000  Equalizer mode and restart settings
0x104   EQ_FREEZE           RW      shadowed   0x00000000  Per-path freeze
0x108   STEP_WHITEN         RW      shadowed   0x000000C1  Whitening step
0x10C   STEP_CMA            RW      shadowed   0x000000E1  CMA step
0x110   STEP_SAG            RW      shadowed   0x000000E1  SAG step
0x114   STEP_DD             RW      shadowed   0x00000101  Decision-directed step
0x118   STEP_TRACK          RW      shadowed   0x00000121  Tracking step
0x120   TAP_ADDR            RW      immediate  0x00000000  Tap window address
0x124   TAP_DATA_I          RW      immediate  0x00000000  Tap real part
0x128   TAP_DATA_Q          RW      immediate  0x00000000  Tap imaginary part
0x12C   BANK_ENERGY         RO      --         --          Energy of the addressed bank
0x180   CAR_CTRL            RW      shadowed   0x00000001  Carrier loop control
0x184   CAR_GAIN            RW      shadowed   0x00710001  Carrier loop gains
0x188   CAR_FD              RW      shadowed   0x00A10840  Frequency detector settings
0x18C   CAR_FREQ_INIT       RW      shadowed   0x00000000  Initial carrier frequency
0x190   CAR_FREQ[p]         RO      --         --          Carrier frequency
0x198   CAR_PHASE[p]        RO      --         --          Carrier phase
0x1A0   CAR_TRACK           RW      shadowed   0x00BD0024  Carrier tracking gains
0x1A4   CAR_KF_LOW          RW      shadowed   0x00000081  Frequency gain before the hand-off
0x1A8   CAR_FE              RW      shadowed   0x0400000C  Frequency estimator control
0x1AC   CAR_FE_STAGES       RW      shadowed   0x39476573  Frequency estimator stages
0x1C0   ORDER               RW      shadowed   0x00000000  Constellation order code
0x1C4   LLR_SCALE[0]        RW      shadowed   0x00001000  LLR scale, QPSK
0x1C8   LLR_SCALE[1]        RW      shadowed   0x00001000  LLR scale, 16-QAM
0x1CC   LLR_SCALE[2]        RW      shadowed   0x00001000  LLR scale, 64-QAM
0x1D0   LLR_SCALE[3]        RW      shadowed   0x00001000  LLR scale, 256-QAM
0x1D4   LLR_SCALE[4]        RW      shadowed   0x00001000  LLR scale, 1024-QAM
0x1D8   LLR_SCALE[5]        RW      shadowed   0x00001000  LLR scale, 4096-QAM
0x200   ACQ_CTRL            RW      shadowed   0x00033A82  Acquisition control
0x204   ACQ_T_SETTLE        RW      shadowed   0x00001000  Settle time
0x208   ACQ_T_WHITEN        RW      shadowed   0x00004000  Whitening time
0x20C   ACQ_T_CMA           RW      shadowed   0x00010000  CMA time
0x210   ACQ_T_SAG           RW      shadowed   0x00010000  SAG time
0x214   ACQ_T_DD            RW      shadowed   0x00008000  Decision-directed time
0x218   ACQ_T_HOLDOFF       RW      shadowed   0x00000400  Holdoff time
0x21C   ACQ_MSE_LOCK        RW      shadowed   0x0000A3D7  Lock threshold
0x220   ACQ_MSE_LOSS        RW      shadowed   0x0000F5C3  Loss threshold
0x224   ACQ_DISP_OPEN       RW      shadowed   0x00100000  Eye opening threshold
0x228   ACQ_KURT_FRAC       RW      shadowed   0x00004000  Kurtosis fraction
0x22C   ACQ_LINE_FRAC       RW      shadowed   0x00002000  Line fraction
0x230   ACQ_DET_FRAC        RW      shadowed   0x00008000  Detection fraction
0x234   ACQ_CENTER0         RW      shadowed   0x18241C20  Restart centers 0 to 3
0x238   ACQ_CENTER1         RW      shadowed   0x102C1428  Restart centers 4 to 7
0x240   ACQ_STATUS          RO      --         --          Acquisition state
0x244   ACQ_MSE[p]          RO      --         --          Acquisition MSE
0x24C   ACQ_DISP[p]         RO      --         --          Acquisition dispersion
0x258   ACQ_MSE_DD          RW      shadowed   0x000147AE  Hand-off threshold from SAG to DD
0x25C   ACQ_SCHED           RW      shadowed   0x00000000  Loop schedule enables
0x260   ACQ_STEP_GEAR0      RW      shadowed   0x00F100E1  CMA steps of gears 0 and 1
0x264   ACQ_STEP_GEAR1      RW      shadowed   0x01110101  CMA steps of gears 2 and 3
0x268   ACQ_DISP_GEAR0      RW      shadowed   0x00040000  Dispersion to leave gear 0
0x26C   ACQ_DISP_GEAR1      RW      shadowed   0x00020000  Dispersion to leave gear 1
0x270   ACQ_DISP_GEAR2      RW      shadowed   0x00010000  Dispersion to leave gear 2
0x280   MON_CTRL            RW      shadowed   0x0000000A  Monitor control
0x284   MER[p]              RO      --         --          MER
0x28C   MER_ERR[p]          RO      --         --          MER error power
0x294   MER_SIG[p]          RO      --         --          MER signal power
0x2A0   CAP_ADDR            RW      immediate  0x00000000  Capture read address
0x2A4   CAP_DATA_LO         RO      --         --          Capture data, low word
0x2A8   CAP_DATA_HI         RO      --         --          Capture data, high bits
0x2AC   CAP_STATUS          RO      --         --          Capture state
0x2C0   PWR_CTRL            RW      shadowed   0x00000400  Power control
0x2C4   TRIM_THRESH         RW      shadowed   0x00000020  Bank trimming threshold
0x2C8   RELEASE_MSE         RW      shadowed   0x00008000  Trimming release threshold
0x2CC   PROBE_INTERVAL      RW      shadowed   0x00010000  Trimming probe interval
0x2D0   RESTORE_THRESH      RW      shadowed   0x00000100  Edge energy rise that restores a bank
0x2D4   TRIM_PACE           RW      shadowed   0x00000002  Trimming hold, step and rise
0x2E0   TRIM_MASK[q]        RO      --         --          Trimmed banks of a path
0x300   OUT_LEVEL[p]        RO      --         --          Output buffer fill level
0x340   DFE_CTRL            RW      shadowed   0x00000000  Decision-feedback modes and freeze
0x344   DFE_STEP_SOFT       RW      shadowed   0x000000E1  Feedback step in SOFT mode
0x348   DFE_STEP_HARD       RW      shadowed   0x00000101  Feedback step in HARD mode
0x34C   DFE_STEP_TRACK      RW      shadowed   0x00000121  Feedback step while tracking
0x350   DFE_GUARD           RW      shadowed   0x00100080  Error-propagation guard
0x354   DFE_DWELL           RW      shadowed   0x00001000  Guard fallback dwell
0x358   DFE_STATUS          RO      --         --          Decision-feedback state
0x400   SAT_COUNT[i]        RW      immediate  0x00000000  Saturation and overflow counters
======  ==================  ======  =========  ==========  ========================================

Every other offset answers PSLVERR. ``SAT_COUNT`` covers ``0x400`` to ``0x4B4``.

Fields
------

The meaning of the datapath settings (units, loop equations, time constants) is given in the unit
sections of the datapath description. A step or gain field of type ``step_t`` has a 4-bit mantissa
``MANT`` and a 5-bit ``SHIFT``, and its value is ``MANT * 2^-SHIFT`` (``MANT`` = 0 gives zero).

ID (0x000)
~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   VALUE       RO      0x48440001  Block identifier
=====  ==========  ======  ==========  ================================================

BUILD (0x004)
~~~~~~~~~~~~~

The value is 0x00541040 in the large build and 0x01410820 in the small build.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
7:0    NTAPS       RO      64          Taps per path (32 in the small build)
15:8   NBANK       RO      16          Banks per path (8)
19:16  NPATH       RO      4           Equalizer paths (1)
22:20  MAX_ORDER   RO      5           Highest order code (4)
24     SMALL       RO      0           1 in the small build
=====  ==========  ======  ==========  ================================================

CTRL (0x008)
~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
0      START       WO      0           Set the sequencer running flag
1      STOP        WO      0           Clear the sequencer running flag
2      SRST        WO      0           Start a software reset of the datapath
3      IDLE        RW      0           Idle request
4      CAPTURE     WO      0           Request a capture at the next slot
5      SNAPSHOT    WO      0           Request a tap snapshot at the next slot
6      RESTART     WO      0           Request a tap restart at the next slot
=====  ==========  ======  ==========  ================================================

``IDLE`` shares byte 0 with the action bits, so every write that strobes byte 0 also writes
``IDLE``. To keep the idle request while you issue an action, you write the action together with
``IDLE`` = 1.

STATUS (0x00C)
~~~~~~~~~~~~~~

=====  ================  ======  ==========  ================================================
Bits   Field             Access  Reset       Description
=====  ================  ======  ==========  ================================================
0      RUNNING           RO      0           Sequencer running flag
1      IDLE              RO      0           Copy of ``CTRL.IDLE``
2      SRST_BUSY         RO      0           Software reset in progress
3      RESTART_PENDING   RO      0           A restart waits for its slot
4      CAPTURE_PENDING   RO      0           A capture waits for its slot
5      SNAPSHOT_PENDING  RO      0           A snapshot waits for its slot
8      LOCK_H            RO      0           Lock flag of polarization H
9      LOCK_V            RO      0           Lock flag of polarization V
=====  ================  ======  ==========  ================================================

COMMIT (0x010)
~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
0      GO          WO      0           Request a commit
1      AT          RW      0           0 commits at the next symbol, 1 at ``COMMIT_COUNT``
8      PENDING     RO      0           A commit is in flight
9      TAGGED      RO      0           The commit in flight has been applied
10     LATE        RO      0           The last applied commit missed its target count
=====  ==========  ======  ==========  ================================================

``AT`` is written together with ``GO``, so one write with 0x3 requests a commit at the count in
``COMMIT_COUNT``. ``LATE`` clears when the next commit is requested.

COMMIT_COUNT (0x014)
~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   COUNT       RW      0           Target symbol count of a commit in ``AT`` mode
=====  ==========  ======  ==========  ================================================

COMMIT_DONE (0x018)
~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   COUNT       RO      0           Count of the symbol tagged by the last commit
=====  ==========  ======  ==========  ================================================

ACTION_COUNT (0x01C)
~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   COUNT       RO      0           First symbol that saw the last control action
=====  ==========  ======  ==========  ================================================

SYMBOL_COUNT (0x020)
~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   COUNT       RO      --          Symbol count shown by the equalizer. During a
                                       slot it is the count of that slot's symbol,
                                       between slots the count of the next symbol.
=====  ==========  ======  ==========  ================================================

IRQ_STATUS (0x024) and IRQ_ENABLE (0x028)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both registers have the bit layout of the interrupt table under `Interrupts`_. ``IRQ_STATUS`` is
W1C and ``IRQ_ENABLE`` is RW, and both reset to 0.

=====  ==============  ======  ==========  ================================================
Bits   Field           Access  Reset       Description
=====  ==============  ======  ==========  ================================================
0      OVF_H           W1C     0           See `Interrupts`_
1      OVF_V           W1C     0
2      COMMIT_DONE     W1C     0
3      COMMIT_LATE     W1C     0
4      LOCK            W1C     0
5      LOSS            W1C     0
6      ACQ_FAIL        W1C     0
7      CAPTURE_DONE    W1C     0
8      SNAPSHOT_DONE   W1C     0
9      SAT             W1C     0
10     GUARD           W1C     0
=====  ==============  ======  ==========  ================================================

SAT_SUMMARY (0x02C)
~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   NONZERO     RO      0           Bit ``i`` is 1 while ``SAT_COUNT[i]`` is not zero
=====  ==========  ======  ==========  ================================================

SAT_SUMMARY_HI (0x030)
~~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
13:0   NONZERO     RO      0           Bit ``i`` is 1 while ``SAT_COUNT[32 + i]`` is not zero
=====  ==========  ======  ==========  ================================================

FRONT_CTRL (0x040)
~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
0      DC_EN       RW      1           DC removal enable
7:4    DC_SHIFT    RW      12          DC time constant, ``2^(DC_SHIFT + 6)`` samples
8      IQ_EN       RW      1           IQ imbalance correction enable
9      IQ_OVR      RW      0           Use the IQ override values
15:12  IQ_STEP     RW      10          IQ estimator step, ``2^-IQ_STEP``
16     AGC_EN      RW      1           AGC enable
17     AGC_FREEZE  RW      0           Hold the AGC gain (see also
                                       ``PWR_CTRL.AGC_FREEZE_LOCKED``)
23:20  AGC_WIN     RW      6           Power window, ``2^AGC_WIN`` samples
27:24  AGC_STEP    RW      10          AGC loop step, ``2^-(AGC_STEP + 4)``
=====  ==========  ======  ==========  ================================================

AGC_TARGET (0x044)
~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
25:0   TARGET      RW      0x400000    Target output power in LSB squared (RMS 2048)
=====  ==========  ======  ==========  ================================================

IQ_GAIN_OVR (0x048)
~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   GAIN        RW      0           IQ gain override, signed, both polarizations
=====  ==========  ======  ==========  ================================================

IQ_PHASE_OVR (0x04C)
~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   PHASE       RW      0           IQ phase override, signed, both polarizations
=====  ==========  ======  ==========  ================================================

AGC_GAIN (0x050 + 4p)
~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   GAIN        RO      --          AGC gain of polarization ``p``
=====  ==========  ======  ==========  ================================================

IQ_GAIN (0x058 + 4p)
~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   GAIN        RO      --          IQ gain in use for polarization ``p``
=====  ==========  ======  ==========  ================================================

IQ_PHASE (0x060 + 4p)
~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   PHASE       RO      --          IQ phase in use for polarization ``p``
=====  ==========  ======  ==========  ================================================

AGC_POWER (0x068 + 4p)
~~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
25:0   POWER       RO      --          Mean power at the AGC output of polarization
                                       ``p``, on the scale of ``AGC_TARGET``
=====  ==========  ======  ==========  ================================================

FRONT_TRACK (0x070)
~~~~~~~~~~~~~~~~~~~

The front end uses these settings in place of the ones of ``FRONT_CTRL`` while the sequencer is in
LOCKED, and returns to ``FRONT_CTRL`` when it leaves LOCKED.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    AGC_STEP    RW      12          AGC loop step, same scale as
                                       ``FRONT_CTRL.AGC_STEP``
7:4    AGC_WIN     RW      10          AGC power window, same scale as
                                       ``FRONT_CTRL.AGC_WIN``
11:8   IQ_STEP     RW      14          IQ estimator step, same scale as
                                       ``FRONT_CTRL.IQ_STEP``
15:12  DC_SHIFT    RW      15          DC removal shift, same scale as
                                       ``FRONT_CTRL.DC_SHIFT``
=====  ==========  ======  ==========  ================================================

TIM_CTRL (0x080)
~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
0      LOOP_EN     RW      1           Close the timing loop
1      FREEZE      RW      0           Hold the integrator
11:8   KP_MANT     RW      1           Proportional gain mantissa
16:12  KP_SHIFT    RW      2           Proportional gain shift
23:20  KI_MANT     RW      1           Integral gain mantissa
28:24  KI_SHIFT    RW      10          Integral gain shift
=====  ==========  ======  ==========  ================================================

TIM_INC (0x084)
~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   INC         RW      0x75555555  Nominal NCO increment, ``round(2^32 f_hs / 480 MHz)``
                                       for the half-symbol rate ``f_hs`` (reset value
                                       for 110 Mbaud)
=====  ==========  ======  ==========  ================================================

TIM_INTEG (0x088)
~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   INTEG       RO      --          Timing loop integrator
=====  ==========  ======  ==========  ================================================

TIM_NARROW_STEPS (0x08C)
~~~~~~~~~~~~~~~~~~~~~~~~

While the sequencer is in LOCKED, the timing loop halves ``kp`` and quarters ``ki`` once every
``TIM_NARROW_PERIOD`` symbols, until it has done so ``STEPS`` times. When the sequencer leaves
LOCKED, the loop returns to the gains of ``TIM_CTRL`` at once. 0 turns the narrowing off.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    STEPS       RW      3           Number of narrowing steps
=====  ==========  ======  ==========  ================================================

TIM_NARROW_PERIOD (0x090)
~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   PERIOD      RW      3000        Symbols between narrowing steps, 0 acts as 1
=====  ==========  ======  ==========  ================================================

EQ_CTRL (0x100)
~~~~~~~~~~~~~~~

The reset value is 0x00002000 in the large build and 0x00001000 in the small build.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
2:0    MODE        RW      0           0 hold, 1 whiten, 2 CMA, 3 SAG, 4 decision-directed
5:4    INIT_MODE   RW      0           Restart mode: 0 center, 1 keep H, 2 keep V, 3 auto
13:8   CENTER      RW      32          Center tap of a restart (16 in the small build)
21:16  DECIM_M1    RW      0           Update decimation minus one
27:24  LEAK_SHIFT  RW      0           Tap leakage shift
28     CMA_Y       RW      0           1 takes the CMA term, the SAG gate and the
                                       sequencer terms from the equalizer output for
                                       every symbol, 0 from the section output turned
                                       back by the carrier phase wherever the
                                       decision-feedback section runs
=====  ==========  ======  ==========  ================================================

EQ_FREEZE (0x104)
~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    FREEZE      RW      0           Bit ``q`` freezes path ``q`` (HH, HV, VH, VV)
=====  ==========  ======  ==========  ================================================

STEP_WHITEN, STEP_CMA, STEP_SAG, STEP_DD, STEP_TRACK (0x108 to 0x118)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The five step registers share one layout. Their reset shifts are 12, 14, 14, 16 and 18.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    MANT        RW      1           Step mantissa
8:4    SHIFT       RW      --          Step shift
=====  ==========  ======  ==========  ================================================

TAP_ADDR (0x120)
~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
5:0    INDEX       RW      0           Tap index, 0 to ``NTAPS - 1``, or 0 to 15 on a
                                       feedback path
10:8   PATH        RW      0           Path, 0 = HH, 1 = HV, 2 = VH, 3 = VV, 4 = feedback
                                       taps of H, 5 = feedback taps of V
16     AUTO_INC    RW      0           Advance the address after each ``TAP_DATA_Q`` access
=====  ==========  ======  ==========  ================================================

TAP_DATA_I (0x124)
~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
17:0   DATA        RW      0           Write: staged real part. Read: real part of the
                                       addressed tap, bits 31:18 copy bit 17. A
                                       read that is not refused adds one wait state.
=====  ==========  ======  ==========  ================================================

TAP_DATA_Q (0x128)
~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
17:0   DATA        RW      0           Write: imaginary part, writes the tap. Read: the
                                       imaginary part stored by the last ``TAP_DATA_I``
                                       read, bits 31:18 copy bit 17.
=====  ==========  ======  ==========  ================================================

The staging registers are not readable. The reset value applies to the staging registers and to the
stored imaginary part.

BANK_ENERGY (0x12C)
~~~~~~~~~~~~~~~~~~~

The register shows the energy of the bank of four taps that holds the tap addressed by
``TAP_ADDR``, which is bank ``TAP_ADDR.INDEX / 4`` of path ``TAP_ADDR.PATH``. The energy is
the sum of the squared real and imaginary parts of the four taps, shifted right by 14 and
saturated to 24 bits, so a single unit tap gives 65536. The adaptation measures one bank per
symbol slot in turn, so each bank is refreshed once every 64 slots (8 in the small build). The
register reads 0 while ``TAP_ADDR.PATH`` selects the feedback taps (4 or 5).

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
23:0   ENERGY      RO      --          Energy of the addressed bank
=====  ==========  ======  ==========  ================================================

CAR_CTRL (0x180)
~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
0      LOOP_EN     RW      1           Close the carrier loop
1      FREEZE      RW      0           Hold the loop integrator
2      FD_EN       RW      0           Frequency detector enable
3      DD_WEIGHT   RW      0           Weight the DD detector by the decision level
=====  ==========  ======  ==========  ================================================

CAR_GAIN (0x184)
~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    KP_MANT     RW      1           Proportional gain mantissa
8:4    KP_SHIFT    RW      0           Proportional gain shift
19:16  KI_MANT     RW      1           Integral gain mantissa
24:20  KI_SHIFT    RW      7           Integral gain shift
=====  ==========  ======  ==========  ================================================

CAR_FD (0x188)
~~~~~~~~~~~~~~

=====  ===========  ======  ==========  ================================================
Bits   Field        Access  Reset       Description
=====  ===========  ======  ==========  ================================================
7:0    FD_SPAN      RW      64          Largest pair distance in symbols, above 16 acts as 16
15:8   FD_RING_TOL  RW      8           Ring window, in 1/64 of the squared half level spacing
19:16  KF_MANT      RW      1           Frequency gain mantissa
24:20  KF_SHIFT     RW      10          Frequency gain shift
=====  ===========  ======  ==========  ================================================

CAR_FREQ_INIT (0x18C)
~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
23:0   FREQ        RW      0           Carrier frequency loaded at reset, signed
=====  ==========  ======  ==========  ================================================

CAR_FREQ (0x190 + 4p)
~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
23:0   FREQ        RO      --          Carrier frequency of polarization ``p``
=====  ==========  ======  ==========  ================================================

CAR_PHASE (0x198 + 4p)
~~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   PHASE       RO      --          Carrier phase of polarization ``p``
=====  ==========  ======  ==========  ================================================

CAR_TRACK (0x1A0)
~~~~~~~~~~~~~~~~~

The loop gains in LOCKED when ``ACQ_SCHED.CAR_SCHED`` is set, in the layout of ``CAR_GAIN``.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    KP_MANT     RW      4           Proportional gain mantissa
8:4    KP_SHIFT    RW      2           Proportional gain shift
19:16  KI_MANT     RW      13          Integral gain mantissa
24:20  KI_SHIFT    RW      11          Integral gain shift
=====  ==========  ======  ==========  ================================================

CAR_KF_LOW (0x1A4)
~~~~~~~~~~~~~~~~~~

The frequency gain from the last CMA gear on when ``ACQ_SCHED.CAR_SCHED`` is set.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    KF_MANT     RW      1           Frequency gain mantissa
8:4    KF_SHIFT    RW      8           Frequency gain shift
=====  ==========  ======  ==========  ================================================

CAR_FE (0x1A8)
~~~~~~~~~~~~~~

The frequency estimator run of the acquisition sequencer. It needs ``ACQ_CTRL.SEQ_EN``.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
0      EN          RW      0           Run the fourth-power estimator in CMA in place
                                       of the ring detector
3:2    LAST        RW      3           Index of the last stage of a run
31:16  START       RW      1024        CMA symbols before a run starts
=====  ==========  ======  ==========  ================================================

CAR_FE_STAGES (0x1AC)
~~~~~~~~~~~~~~~~~~~~~

Byte ``s`` describes stage ``s`` of a run, whose ``2^N`` blocks have ``2^B`` symbols each.

=======  ==========  ======  ==========  ================================================
Bits     Field       Access  Reset       Description
=======  ==========  ======  ==========  ================================================
3:0      B0          RW      3           Block length exponent of stage 0
6:4      N0          RW      7           Block count exponent of stage 0
11:8     B1          RW      5           Stage 1
14:12    N1          RW      6
19:16    B2          RW      7           Stage 2
22:20    N2          RW      4
27:24    B3          RW      9           Stage 3
30:28    N3          RW      3
=======  ==========  ======  ==========  ================================================

ORDER (0x1C0)
~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
2:0    ORDER       RW      0           Order code, 0 = QPSK to 5 = 4096-QAM
=====  ==========  ======  ==========  ================================================

Codes 6 and 7 are stored as written, and you must not use them. The small build treats code 5 as 4.

LLR_SCALE (0x1C4 + 4k)
~~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   SCALE       RW      --          LLR scale of order code ``k``
=====  ==========  ======  ==========  ================================================

Every scale resets to 4096, which puts a symbol that lies on its level at an LLR of 8 (QPSK) or 6
(the other orders) on the least reliable bits.

ACQ_CTRL (0x200)
~~~~~~~~~~~~~~~~

=====  ============  ======  ==========  ================================================
Bits   Field         Access  Reset       Description
=====  ============  ======  ==========  ================================================
0      SEQ_EN        RW      0           1 lets the sequencer drive the mode, 0 passes the host mode
1      AUTO_RETRY    RW      1           Start a new attempt after the holdoff
7:4    MAX_RESTARTS  RW      8           Counted restarts per attempt before ACQ_FAIL
11:8   METRIC_WIN    RW      10          Metric window, ``2^max(METRIC_WIN, 5)`` symbols
15:12  LOCK_WINDOWS  RW      3           Consecutive good windows for lock (0 counts as 1)
19:16  LOSS_WINDOWS  RW      3           Consecutive bad windows for loss (0 counts as 1)
=====  ============  ======  ==========  ================================================

ACQ_T_SETTLE to ACQ_DISP_OPEN (0x204 to 0x224)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the nine registers ``ACQ_T_SETTLE``, ``ACQ_T_WHITEN``, ``ACQ_T_CMA``, ``ACQ_T_SAG``,
``ACQ_T_DD``, ``ACQ_T_HOLDOFF``, ``ACQ_MSE_LOCK``, ``ACQ_MSE_LOSS`` and ``ACQ_DISP_OPEN`` holds one
24-bit unsigned field ``VALUE`` in bits 23:0. Times are state limits in symbol slots, and a limit of 0
acts as 1. ``ACQ_MSE_LOCK`` and ``ACQ_MSE_LOSS`` are slicer MSE thresholds, in squared LSBs of the
16-bit symbol scale (mean symbol energy 2^22) at QPSK to 64-QAM. The sequencer scales them to the
committed order with the table of the sequencer specification, so they follow the squared decision
distance from 64-QAM up and an order commit needs no new thresholds. The reset values stay below
the MSE of a random signal, 2^22 / (M - 1), at every order. ``ACQ_DISP_OPEN`` is the normalized ring dispersion below which the eye
counts as open, with 1.0 = 2^24. The reset values are in the register map.

ACQ_KURT_FRAC, ACQ_LINE_FRAC, ACQ_DET_FRAC (0x228 to 0x230)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each holds one 16-bit unsigned fraction ``VALUE`` in bits 15:0 (1.0 = 65536). ``ACQ_KURT_FRAC`` is the
fraction of the order's excess kurtosis below which a single fuzzy ring is detected, ``ACQ_LINE_FRAC``
the fraction of the mean symbol energy above which the lag-one autocorrelation counts as a spectral
line, and ``ACQ_DET_FRAC`` the fraction of the product of the squared row norms below which the
squared determinant of the butterfly counts as singular. A value of 0 turns the detector off.

ACQ_CENTER0 (0x234) and ACQ_CENTER1 (0x238)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two registers hold the list of eight center taps that the sequencer tries in turn, entries 0 to 3
in ``ACQ_CENTER0`` and 4 to 7 in ``ACQ_CENTER1``. Every attempt starts at entry 0, and after entry 7
the list wraps to entry 0. The large build resets the list to 32, 28, 36, 24,
40, 20, 44, 16 (0x18241C20 and 0x102C1428). The small build resets it to 16, 14, 18, 12, 20, 10, 22,
8 (0x0C120E10 and 0x08160A14).

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
5:0    ENTRY0      RW      --          Entry 0 (or 4)
13:8   ENTRY1      RW      --          Entry 1 (or 5)
21:16  ENTRY2      RW      --          Entry 2 (or 6)
29:24  ENTRY3      RW      --          Entry 3 (or 7)
=====  ==========  ======  ==========  ================================================

ACQ_STATUS (0x240)
~~~~~~~~~~~~~~~~~~

The state codes are 0 idle, 1 settle, 2 whiten, 3 CMA, 4 SAG, 5 decision-directed, 6 locked
and 7 holdoff.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    STATE       RO      --          Sequencer state
11:8   RESTARTS    RO      --          Restarts of the sequencer since it was started
16     LOCK_H      RO      0           Lock flag of polarization H, as ``STATUS.LOCK_H``
17     LOCK_V      RO      0           Lock flag of polarization V, as ``STATUS.LOCK_V``
=====  ==========  ======  ==========  ================================================

ACQ_MSE (0x244 + 4p)
~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
23:0   MSE         RO      --          Mean squared error of the last completed metric
                                       window of polarization ``p``, in squared LSBs
                                       of the 16-bit symbol scale
=====  ==========  ======  ==========  ================================================

ACQ_DISP (0x24C + 4p)
~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
23:0   DISP        RO      --          Dispersion of the last completed metric window
                                       of polarization ``p``, in the units of
                                       ``ACQ_DISP_OPEN``
=====  ==========  ======  ==========  ================================================

ACQ_MSE_DD (0x258)
~~~~~~~~~~~~~~~~~~

The register holds one 24-bit unsigned field ``VALUE`` in bits 23:0, in the units of
``ACQ_MSE_LOCK`` and scaled to the order in the same way. SAG hands off to DD at a window where the MSE of no polarization is above it.
Because it only gates the hand-off, you can set it above ``ACQ_MSE_LOSS`` and above the MSE of a
random signal, which SAG needs at 256-QAM and above.

ACQ_SCHED (0x25C)
~~~~~~~~~~~~~~~~~

The sequencer runs the loop schedule of the acquisition specification with these bits set. With
``SEQ_EN`` = 0 both are ignored and the committed steps and gains apply.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
0      GEAR_EN     RW      0           Step CMA through the gears of ``ACQ_STEP_GEAR0``
                                       and ``ACQ_STEP_GEAR1`` in place of ``STEP_CMA``
1      CAR_SCHED   RW      0           Choose the carrier gains and ``DD_WEIGHT`` by
                                       state in place of the committed ones
=====  ==========  ======  ==========  ================================================

ACQ_STEP_GEAR0 (0x260) and ACQ_STEP_GEAR1 (0x264)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two registers hold the CMA steps of gears 0 and 1 (``ACQ_STEP_GEAR0``) and of gears 2 and 3
(``ACQ_STEP_GEAR1``), each as a mantissa and a shift like ``STEP_CMA``. The reset steps are 2^-14,
2^-15, 2^-16 and 2^-17.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    MANT0       RW      --          Mantissa of gear 0 (or 2)
8:4    SHIFT0      RW      --          Shift of gear 0 (or 2)
19:16  MANT1       RW      --          Mantissa of gear 1 (or 3)
24:20  SHIFT1      RW      --          Shift of gear 1 (or 3)
=====  ==========  ======  ==========  ================================================

ACQ_DISP_GEAR0 to ACQ_DISP_GEAR2 (0x268 to 0x270)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each holds one 24-bit unsigned field ``VALUE`` in bits 23:0, the normalized ring dispersion below
which CMA leaves gear ``g`` for gear ``g + 1``, in the units of ``ACQ_DISP_OPEN``.

MON_CTRL (0x280)
~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    MER_WIN     RW      10          MER window, ``2^MER_WIN`` symbols
4      CAP_POL     RW      0           Polarization to capture
9:8    CAP_POINT   RW      0           Point to capture: 0 equalizer, 1 rotator, 2 slicer
                                       error, 3 decision
=====  ==========  ======  ==========  ================================================

MER (0x284 + 4p)
~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   VALUE       RO      --          MER of polarization ``p`` over the last window
=====  ==========  ======  ==========  ================================================

MER_ERR (0x28C + 4p)
~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   POWER       RO      --          Error power of polarization ``p`` over that window
=====  ==========  ======  ==========  ================================================

MER_SIG (0x294 + 4p)
~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   POWER       RO      --          Signal power of polarization ``p`` over that window
=====  ==========  ======  ==========  ================================================

CAP_ADDR (0x2A0)
~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
11:0   INDEX       RW      0           Capture word to read, 0 to 4095
16     AUTO_INC    RW      0           Advance the address after each ``CAP_DATA_HI`` read
=====  ==========  ======  ==========  ================================================

CAP_DATA_LO (0x2A4)
~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   DATA        RO      --          Bits 31 to 0 of the addressed capture word. The
                                       read fetches the word and adds wait states.
=====  ==========  ======  ==========  ================================================

CAP_DATA_HI (0x2A8)
~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    DATA        RO      0           Bits 35 to 32 of the word fetched by the last
                                       ``CAP_DATA_LO`` read
=====  ==========  ======  ==========  ================================================

CAP_STATUS (0x2AC)
~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
0      BUSY        RO      --          A capture or snapshot is in progress, and capture
                                       data reads answer PSLVERR
=====  ==========  ======  ==========  ================================================

PWR_CTRL (0x2C0)
~~~~~~~~~~~~~~~~

=====  =================  ======  ==========  ================================================
Bits   Field              Access  Reset       Description
=====  =================  ======  ==========  ================================================
0      TRIM_EN            RW      0           Bank trimming enable
1      AGC_FREEZE_LOCKED  RW      0           Hold the AGC gain while the sequencer is in
                                              LOCKED
11:8   RETRIM_WINDOWS     RW      4           Windows between trimming passes
=====  =================  ======  ==========  ================================================

``AGC_FREEZE_LOCKED`` acts in the front end (``cfg.front.agc_freeze_locked``). While it is set and
the sequencer is in LOCKED, the AGC of both polarizations holds its gain as with
``FRONT_CTRL.AGC_FREEZE``, and ``AGC_GAIN`` keeps the held value. The hold follows the sequencer state, not ``STATUS.LOCK_H`` and ``STATUS.LOCK_V``, and it starts and ends
with the tracking settings of ``FRONT_TRACK``. The sample at which it takes effect is given in the
datapath description, section "Front end", under "Gain update".

TRIM_THRESH, RELEASE_MSE, PROBE_INTERVAL (0x2C4 to 0x2CC)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each holds one 24-bit unsigned field ``VALUE`` in bits 23:0.

RESTORE_THRESH (0x2D0)
~~~~~~~~~~~~~~~~~~~~~~

It holds one 24-bit unsigned field ``VALUE`` in bits 23:0, in the units of the bank energies.

TRIM_PACE (0x2D4)
~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
3:0    HOLD        RW      2           Decisions in a row that an edge bank must be low
                                       before it is trimmed (0 and 1 trim at once)
11:8   STEP        RW      0           Most banks trimmed at one end in one decision,
                                       0 for no limit
18:16  RISE        RW      0           Shift of the rise share: a restore needs the
                                       MSE above ``base + (base >> RISE)``
=====  ==========  ======  ==========  ================================================

TRIM_MASK (0x2E0 + 4q)
~~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
15:0   BANKS       RO      --          Bit ``b`` is 1 while bank ``b`` of path ``q`` is
                                       trimmed (bits 7:0 in the small build)
=====  ==========  ======  ==========  ================================================

OUT_LEVEL (0x300 + 4p)
~~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
11:0   LEVEL       RO      0           Symbols in the output buffer of polarization ``p``
=====  ==========  ======  ==========  ================================================

DFE_CTRL (0x340)
~~~~~~~~~~~~~~~~

Each mode field selects the feedback mode of the symbols of one equalizer mode (0 OFF, 1 SOFT, 2
and 3 HARD). ``MODE_TRACK`` applies to every symbol with the tracking flag set, and whitening
symbols are always OFF. The decision-feedback section in the datapath description gives the modes.

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
1:0    MODE_HOLD   RW      0           Mode of ``EQ_HOLD`` symbols
3:2    MODE_CMA    RW      0           Mode of ``EQ_CMA`` symbols
5:4    MODE_SAG    RW      0           Mode of ``EQ_SAG`` symbols
7:6    MODE_DD     RW      0           Mode of ``EQ_DD`` symbols
9:8    MODE_TRACK  RW      0           Mode of symbols with the tracking flag set
11:10  FALLBACK    RW      0           Mode that replaces HARD while the guard is in
                                       fallback (0 OFF, 1 to 3 SOFT)
13:12  FREEZE      RW      0           Bit ``p`` holds the feedback taps of polarization
                                       ``p`` and allows host writes to them
=====  ==========  ======  ==========  ================================================

DFE_STEP_SOFT, DFE_STEP_HARD, DFE_STEP_TRACK (0x344 to 0x34C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The feedback steps have the format of ``STEP_WHITEN``. ``DFE_STEP_TRACK`` applies while the tracking
flag is set, and otherwise ``DFE_STEP_SOFT`` or ``DFE_STEP_HARD`` by the mode of the symbol. They
reset to the values of ``STEP_CMA``, ``STEP_DD`` and ``STEP_TRACK``.

DFE_GUARD (0x350)
~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
0      EN          RW      0           Guard enable
7:4    WIN         RW      8           Guard window, ``2^WIN`` HARD symbols, below 4
                                       acts as 4
11:8   LOSS        RW      0           Run of trips that requests a loss of lock while
                                       tracking, 0 never
31:16  TRIP        RW      16          Clamped decisions in a window above which the
                                       guard trips
=====  ==========  ======  ==========  ================================================

DFE_DWELL (0x354)
~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
23:0   DWELL       RW      4096        HARD symbols that the guard stays in fallback
=====  ==========  ======  ==========  ================================================

DFE_STATUS (0x358)
~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
1:0    MODE_H      RO      0           Effective mode of the last symbol of H
3:2    MODE_V      RO      0           Effective mode of the last symbol of V
4      FALLBACK_H  RO      0           Guard of H in fallback
5      FALLBACK_V  RO      0           Guard of V in fallback
11:8   TRIPS_H     RO      0           Run of trips of the guard of H
15:12  TRIPS_V     RO      0           Run of trips of the guard of V
=====  ==========  ======  ==========  ================================================

SAT_COUNT (0x400 + 4i)
~~~~~~~~~~~~~~~~~~~~~~

=====  ==========  ======  ==========  ================================================
Bits   Field       Access  Reset       Description
=====  ==========  ======  ==========  ================================================
31:0   COUNT       RW      0           Events of counter ``i``. A write clears it.
=====  ==========  ======  ==========  ================================================
