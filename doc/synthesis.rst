Synthesis and layout
====================

The block is synthesized and laid out unit by unit with the OpenROAD flow scripts on the ASAP7 PDK.
Yosys reads the RTL through the slang front end, keeps the unit hierarchy and maps to the ASAP7 RVT
standard cells. The two wrappers are replaced by their cell versions in ``syn/``.
``hd_clock_gate`` becomes the ASAP7 integrated clock gate, and ``hd_ram_sp`` places
``fakeram7_2048x39`` macros above its size threshold. OpenSTA then times the synthesized netlist,
and the layout flow takes the same netlist through placement, clock tree and routing. One
configuration (``syn/config.mk``) and one set of constraints (``syn/constraints.sdc``) serve every
unit. Every figure in this section is from the large build (``HD_LARGE``) unless it names the
small build.

Running a unit
--------------

You synthesize and time one unit from the repository root:

.. code-block:: sh

   make synth UNIT=hd_slicer

The target calls ``syn/Makefile``, which writes everything to ``build/syn/<unit>_HD_LARGE``. It
prints the area, the cell count, the worst setup slack and the total negative slack. The full
timing report is ``logs/asap7/<unit>_HD_LARGE/base/timing.log`` in that folder, with the three
worst paths.

Yosys infers the quarter-wave sine table of the carrier recovery (``hd_sincos_rom``, 1,024 words
of 16 bits) as a ROM, and the flow refuses an inferred memory above 4,096 bits. ``syn/config.mk``
therefore raises the limit to 16,384 bits. The limit only admits the table, which is mapped to
cells like any other logic. The elastic buffer and the capture RAM stay on macros, because they
sit behind the RAM wrapper.

Constraints
-----------

=====================  ==================================================================
Item                   Setting
=====================  ==================================================================
Clock                  ``i_clk``, 2,083 ps (480 MHz), ideal in synthesis, propagated
                       after the clock tree
Input delay            833 ps maximum (40 percent of the period) and 20 ps minimum on
                       every data input, ``i_rst_n`` included, from the reference flop
Output delay           833 ps maximum and 20 ps minimum on every output, from the
                       reference flop
Reference flop         The first register clock pin of the unit in name order
Corners                WC (ASAP7 RVT SS libraries) and BC (FF libraries), each for setup
                       and hold
Wire load              None in synthesis, extracted parasitics in the layout
=====================  ==================================================================

The port delays count from the clock edge at the reference flop (``-reference_pin``), not from
the ideal edge at ``i_clk``. In the block the flops of the neighbouring unit sit on the same clock
tree, so a port sees the clock as late as the flops behind it. Before the clock tree is built the
reference flop has the ideal clock and nothing changes. After it, the input and output delays move
with the tree latency at each corner, and the hold repair only covers the skew between the
reference flop and the other flops. The reference is chosen by name so that every run of a unit
picks the same flop. The written SDC of each layout step names it.

The I/O budget assumes that ports are registered on both sides. A path that runs combinationally
from an input port to an output port therefore gets only 417 ps in a unit run. In the block such a
path ends in a register of the neighbouring unit and has most of the cycle. ``hd_regs`` has three
ports of this kind (``o_restart``, ``o_capture``, ``o_snapshot``). The tap write ports
(``o_tap_we``, ``o_dfe_tap_we``, ``o_tap_wdata``) and the tap address are driven from flops.

Results
-------

Cells include flops, clock gates and RAM macros. Area is the Yosys cell area in square
micrometres and includes the macros. Slack is the worst setup slack at the WC corner, and the
depth of the worst path is counted in cells, buffers included.

.. list-table::
   :header-rows: 1
   :widths: 12 9 9 7 9 54

   * - Unit
     - Cells
     - Area
     - Flops
     - Slack (ps)
     - Worst path
   * - ``hd_regs``
     - 29,949
     - 3,856
     - 4,276
     - 102
     - ``i_psel`` through the read data multiplexer into ``o_prdata``, 28 cells
   * - ``hd_front``
     - 25,647
     - 3,254
     - 1,721
     - 364
     - ``i_en`` to the enable of the IQ accumulator ``acc_g_r``, 2 cells and the port's input
       delay
   * - ``hd_timing``
     - 62,545
     - 8,200
     - 5,148
     - 70
     - ``i_cfg`` (integral gain) to ``u_loop/integ_mul_r`` through the integral gain product
       of the loop filter
   * - ``hd_carrier``
     - 142,057
     - 17,840
     - 9,299
     - 163.3
     - ``s_re_r13`` of the frequency estimator through the sum ``s.re + s.im`` into the partial
       products of the square of ``s`` (``u_mul_u``), register to register. The estimator has about 13,600 cells per polarization, of which
       6,290 lie outside its three multipliers. The gains of the symbol's set are registered in stage 0, so
       the lookup from ``i_meta`` (-267.0 ps before) no longer limits the unit
   * - ``hd_slicer``
     - 42,795
     - 5,675
     - 3,586
     - 197
     - ``i_cfg`` (order) to the offset register of the first axis stage
   * - ``hd_dfe``
     - 220,307
     - 27,578
     - 13,409
     - 111
     - ``count_r`` through the error queue read of ``hd_dfe_err`` into the partial products
       ``part_a_r`` of the update lanes, 43 cells
   * - ``hd_acq``
     - not counted
     - 12,397
     - about 7,600
     - 0.2
     - Not recorded
   * - ``hd_feq``
     - 465,518
     - 61,100
     - not recorded
     - 302.8
     - ``i_taps`` to the ``o_phase_taps`` port. On the sources before the shared carry-save and
       recoding modules the same flow gives 447,110 cells and the same path and slack, and an
       earlier run before ``o_phase_taps`` gave 446,556 cells and +758 ps
   * - ``hd_feq_lane`` (one of 64)
     - 6,012
     - 697
     - 69
     - 464
     - ``x_r`` through the digits, the row selection and the 3:2 levels to ``o_re_carry``,
       charged 833 ps of output delay in the unit run
   * - ``hd_feq_tree`` (one of 2)
     - 15,577
     - 2,389
     - 684
     - 743
     - ``i_im`` (the lane outputs, charged 833 ps of input delay) through the first six 3:2
       levels into ``im_mid_r``
   * - ``hd_adapt_lane`` (one of 64)
     - 7,049
     - 878
     - 383
     - 155
     - ``i_leak_shift`` (a register of ``hd_adapt`` in the block) through the leakage shift and the
       tap subtraction into a tap register, 25 cells, charged 833 ps of input delay in the unit run
   * - ``hd_adapt_energy``
     - 7,355
     - 1,281
     - 1,736
     - 839
     - ``i_rst_n`` through the zero load of the shared energy bus into ``energy_r``, 9 cells. The
       worst path from the walk is ``i_walk`` (833 ps of input delay) through the bank selection
       into ``tap_r``, 846 ps. The bank registers take 1,536 of the flops and the squarer 1,633
       cells. The unit was 12,868 cells while it chose among all 256 taps itself, and 203,508 with
       128 squarers before that
   * - ``hd_adapt_err``
     - 33,432
     - 4,340
     - 3,547
     - 625
     - ``c_r`` (the equalizer output) through the CMA product of y and Q into ``cma_d_r``,
       29 cells
   * - ``hd_out``
     - 1,869
     - 10,419
     - 703
     - 358
     - ``i_rst_n`` to ``o_tvalid``, 2 cells. The three RAM macros take 10,062 of the area.
   * - ``hd_pwr``
     - 5,445
     - 646
     - 115
     - 671
     - ``i_cfg`` (trim setting) to ``o_trim``
   * - ``hd_mon``
     - 43,805
     - 11,340
     - 1,891
     - 594
     - ``i_slot_count`` to the capture start ``cap_start_r``, 14 cells

The ``hd_timing`` figure before the reciprocal became sequential was 69,628 cells and 6,732 flops
with 70 ps of slack, the sequential divider alone went from 7,515 cells to 905, and the shared mu
multiplier saved another 2,700 cells. ``hd_slicer`` was 108,245 cells and 6,147 flops with 2 ps of
slack before its LLR multipliers were shared over the slot. ``hd_carrier`` was 62,856 cells without
the frequency detector, 121,786 cells with -92 ps once the detector was added and before its
once-per-symbol arithmetic was folded, and 81,059 cells with +21 ps before the gain sets of the
sequencer and the turn-back of the section output.

The ``hd_feq_lane`` and ``hd_feq_tree`` rows were measured with ``make synth UNIT=hd_feq_lane`` and
``make synth UNIT=hd_feq_tree``, whose default parameters are those of the large build. Before the
lanes formed their products in carry-save form, the same targets gave 8,556 cells, 1,102 um2,
482 flops and 814 ps of slack for the lane, which then registered its outputs. The lane and the
first tree levels share one cycle, so each unit run charges 833 ps of port delay to its half of a
path that has the whole period in the block.

The ``hd_adapt_lane`` row was measured with ``make synth UNIT=hd_adapt_lane`` at the lane widths of
the adaptation page (17-bit scaled error, 12-bit regressor, 26-bit accumulator). With the
full-resolution lane (18-bit scaled error, 16-bit regressor, 30-bit accumulator) the same target
gave 8,893 cells, 1,111 um2, 443 flops and 85 ps of slack, on the path from ``i_eps_digits`` into
``im_sum_r``. The narrower lane is 1,844 cells (21 percent) smaller, or about 118,000 cells over the
64 lanes of the large build.

The ``hd_feq`` row was measured with ``make synth UNIT=hd_feq`` on the carry-save version, and the
paths between registers were then reported with OpenSTA ``report_checks`` on the same netlist. The
whole path from ``x_r`` of a lane through the lane and the first six tree levels into ``re_mid_r``
has 773 ps of slack at 27 cells, and the worst path into the accumulator has 1,196 ps. The same
target on the version before, whose lanes registered their products, gave 610,899 cells, 80,015 um2,
41,448 flops and 760 ps of slack on the same port path, and its worst path between registers ran
from ``x_r`` through the lane multiplier into the product register ``ir_r`` with 814 ps
(24 cells). The carry-save version is therefore 164,343 cells (27 percent), 25,894 um2
(32 percent) and 29,258 flops smaller. Both runs predate the rise of ``D_ADAPT`` from 10 to 12
symbols, which lengthens each delay line by four samples.

The ``hd_adapt_err`` row was measured with ``make synth UNIT=hd_adapt_err``, and the paths that end
in eps were reported with ``report_checks`` on the same netlist. Every one of them meets 480 MHz.
The scaled error reaches the eps fields of the error file from ``u_r`` with 1,199 ps of slack,
``i_read_count`` reaches the eps read register with 771 ps, and that register reaches the
``o_read_eps`` port with 1,152 ps. Before the entry of the next update slot was read and registered
in the slot before, the path from ``i_read_count`` to ``o_read_eps`` ran port to port and had
-39 ps of slack in the same target.

The ``hd_regs``, ``hd_front`` and ``hd_mon`` rows were measured with ``make synth`` on the sources
of this release, with the refusal of the capture and tap windows during a software reset, the AGC
hold while locked and the MER mean clamp. The ``hd_pwr`` row and ``hd_out``, with its output word
cleared in reset, 1,996 cells with 342 ps, were measured on earlier sources, where ``hd_regs`` gave
22,967 cells with 124 ps of slack.

Before the refusal, the estimator registers and the write decode in the setup phase,
``make synth UNIT=hd_regs`` gave 27,847 cells, 3,636 um2, 3,942 flops and 111 ps, after the tap write
and the counter clear were registered. The tap write enable, the staged imaginary part and the feedback
write enable are flops of ``hd_regs_tap`` now, and the clear of the saturation counters is decoded
into a flop and a registered counter index in the setup phase. The same target on the sources just
before that change gave 27,676 cells, 3,618 um2, 3,934 flops and 134.0 ps, also on the counter read
path. There the worst path into a counter ran from ``i_paddr[4]`` into the low bits with 739.4 ps
before placement, and the tap write left the unit port to port from ``i_paddr[4]`` to ``o_tap_we``
with 145.3 ps. With the change, no path runs from ``i_paddr`` into a counter, the worst path from
any input into the low bits of a counter has 983.4 ps, and ``o_tap_we`` leaves a flop with 1,151.8 ps.
These path figures were reported with ``report_checks`` on the netlists of the two runs. The
23 ps between the two counter read paths lie inside ``hd_regs_sat``, whose RTL did not change, and
come from a different mapping of its read multiplexer. A run with the counter index loaded only in
the setup phase, which adds six flop enables to the setup decode, gave 27,589 cells and 94.8 ps on
the same path.

Before the commit arm was registered, ``make synth UNIT=hd_regs`` gave 19,377 cells, 2,864 flops,
an area of 2,565 and a slack of -63 ps, on the path from ``i_slot_count`` to ``o_commit_arm``
through the distance to ``COMMIT_COUNT`` (11 cells). ``o_commit_arm`` is now a flop.

The unit gained 21 registers and six saturation counters in the same change. With a 32-bit
incrementer in every counter it came to 24,406 cells and 3,085 flops. Sharing one incrementer among
the counters, which keep seven low bits and a pending carry each, brought it to the figures in the
table. The counter block, now including the counter read multiplexer, has 9,109 cells.

The ``hd_dfe`` row was measured with ``make synth UNIT=hd_dfe`` on both sections of the large
build, before the leak term of the tap update was made an arithmetic shift, which was not
synthesized again. The unit has 199 clock gates. Every path meets the clock at the WC corner, so the one-symbol
loop keeps its register per cycle (decision offset and reciprocal, level pick, first-tap product,
subtract) without a change. Before the settings carry and the host read register were gated by mode
and by address, the same target gave 219,908 cells, 13,452 flops, 181 clock gates, an area of
27,550 and a slack of 102 ps, on the path from the history length register into the partial
products of the pre-sum (43 cells).

No unit contains a latch, and Yosys and OpenSTA report no multiply driven net and no
combinational loop. The clock gates are the only latch-based cells.

Whole block
-----------

``make synth UNIT=hd_top`` was run on the integrated large build at the start of this release, before
the narrower update lanes, the frequency estimator and the register changes. It took about 100 minutes
on a machine shared with other jobs. The figures are before placement, so no net is buffered for its
fanout.

=========================================  ==========================================================
Item                                       Result
=========================================  ==========================================================
Cells                                      1,860,555
Flops                                      98,512
Clock gates                                774
RAM macros                                 8 (``fakeram7_2048x39``)
Area                                       255,473 square micrometres
Worst setup slack, all paths               -1,568.8 ps, from ``i_rst_n`` into ``hd_acq_avg``
Worst setup slack, data paths              -671.6 ps, from the software reset flop into ``hd_acq_avg``
Worst setup slack, without software reset  +82.0 ps, from ``i_psel`` into ``o_prdata``
=========================================  ==========================================================

The cells by unit, in the same run:

=====================  ==========
Unit                   Cells
=====================  ==========
``hd_adapt``           719,390
``hd_feq``             450,003
``hd_dfe``             216,238
``hd_acq``             113,097
``hd_carrier``         112,396
``hd_timing``          62,567
``hd_front`` (both)    50,987
``hd_mon``             43,563
``hd_slicer``          41,015
``hd_regs``            28,454
``hd_pwr``             18,863
``hd_out`` (both)      3,994
=====================  ==========

Every path that neither reset starts meets 480 MHz, and the APB path into the tap registers of the 64
update lanes, which failed by 180.9 ps in the run before, passes now that the tap write is issued from
flops in the access phase. The software reset flop of ``hd_regs`` gates ``i_rst_n`` into the datapath
reset, and before placement that AND gate drives nearly every flop of the block through one net
(400 fF, 1.3 ns), which gives -671.6 ps. ``i_rst_n`` is left out of the data paths for the same
reason, and ``syn/report_timing.tcl`` reports the paths without the software reset flop as a third
figure. The buffer tree of placement is expected to close this net, but that is not shown, because
the whole block is not laid out.

Layout
------

You lay out one unit, or the list of units one after the other, from the repository root:

.. code-block:: sh

   make pnr UNIT=hd_out
   make pnr

The target runs the flow from synthesis to the final database in ``build/pnr/<unit>_HD_LARGE``.
``syn/report_layout.tcl`` then reads the final database with its extracted parasitics and times
setup and hold at both corners, and ``scripts/pnr_report.py`` prints the figures and decides. The
check fails when a net is left without wires, when the detailed router ends with a violation, when
the setup or hold slack is negative at WC or BC, or when one of these figures is missing from the
logs. A plain ``make pnr`` runs the units of ``PNR_UNITS`` in the Makefile and names the units that
failed at the end. The flow takes ``NUM_CORES`` threads, all the cores by default.

==========================  ===============================================================
Setting                     Value
==========================  ===============================================================
Floorplan of ``hd_out``     Die of 130 by 200 um, core of 120 by 190 um, for three macro
                            columns of 166.6 um
Floorplan of other units    40 percent core utilization
Placement density           0.5
Macro halo                  2 um
Hold margin                 20 ps at both corners
Repair buffer limit         The instance count (the flow's default is a fifth of it)
==========================  ===============================================================

With the port delays counted from the reference flop, the clock tree step of ``hd_regs`` found no
hold violation at either corner, and the inputs need no hold buffers for the tree latency. In a
unit with clock gates the reference flop can sit on either side of a gate, and the ports then see
the delay of the gate and its subtree as skew, so hold buffers on inputs or outputs can still be
needed.
``syn/repair_buffers.tcl`` raises the buffer limit of timing repair for that case. When the port
delays counted from the ideal edge, every input that a flop captures needed about 380 ps of hold
buffers at WC in ``hd_out`` and the default limit stopped the run in the clock tree step. A layout
of ``hd_regs`` under those constraints showed -169 ps of setup slack during repair and was not
finished.

Layout results
~~~~~~~~~~~~~~

Cells exclude fillers, taps and end caps and include hold buffers and RAM macros. Area and
utilization are those of the final database, macros included. WNS and TNS are in picoseconds on
the extracted parasitics, with TNS 0 where no endpoint fails.

.. list-table::
   :header-rows: 1
   :widths: 10 8 10 8 10 10 10 10 6 10 18

   * - Unit
     - Cells
     - Area (um2)
     - Util.
     - WC setup WNS / TNS
     - WC hold WNS / TNS
     - BC setup WNS / TNS
     - BC hold WNS / TNS
     - DRC
     - Routed nets
     - Target
   * - ``hd_out``
     - 4,510
     - 10,801
     - 47%
     - 28.3 / 0
     - 76.9 / 0
     - 240.0 / 0
     - 21.9 / 0
     - 0
     - 4,688 of 4,688
     - ``make pnr UNIT=hd_out``, pass

``hd_out`` has 1,996 cells after synthesis, so about 2,500 of the 4,510 are hold buffers on the
input ports. The worst setup path runs from ``i_rst_n`` to ``o_tvalid``, port to port, and the worst
hold paths end at the RAM macros. The run took 63 minutes on four threads of a loaded machine,
54 of them in the detailed router, and at most 5.2 GB. The ``hd_out`` row was measured with the port
delays counted from the ideal edge and has not been run again with the reference flop.

``make pnr UNIT=hd_regs`` with the reference flop passed the clock tree step with no hold violation
at either corner and one resized cell, and left the global routing step with 6.8 ps of setup slack
and no hold violation after repair (``5_1_grt.log``). The detailed router, on four threads of a
loaded machine, needed 33 minutes and 9.0 GB for its first pass, which ended with 9,764 violations
to be cleared by the following passes. The finished run missed setup at WC by 6.8 ps (-103.7 ps in
total) on paths from ``i_paddr`` through the address decode into the clear of the saturation
counters. The clear is now decoded from a registered address, and ``hd_regs`` has not been laid out
again since.

Units above 40,000 cells
~~~~~~~~~~~~~~~~~~~~~~~~

The units below exceed 40,000 cells in the large build and are not in ``PNR_UNITS``. They are to be
laid out in the small build (``make pnr UNIT=<unit> BUILD_DEFINE=HD_SMALL``, one polarization and
one equalizer path) or, where that is still too large, by their sub-units from the same
configuration (for example ``make pnr UNIT=hd_adapt_lane``). None of them has been laid out, and
their cell counts in the small build have not been measured.

=================  ==================  ==========================================================
Unit               Cells (synthesis)   Planned layout
=================  ==================  ==========================================================
``hd_mon``         43,805              Small build
``hd_slicer``      42,795              Small build
``hd_timing``      62,545              Small build
``hd_carrier``     142,057             Small build
``hd_acq``         not counted         Small build
``hd_feq``         465,518             Sub-units (``hd_feq_lane``, ``hd_feq_tree``)
``hd_adapt``       about 773,000       Sub-units (``hd_adapt_lane``, ``hd_adapt_err``, and
                                       ``hd_adapt_energy`` in the small build)
=================  ==================  ==========================================================

Gate-level check
----------------

``make gate`` simulates a synthesized netlist in Icarus Verilog with the ASAP7 RVT cell models of
the flow and a behavioural model of the RAM macro (``dv/gate/fakeram7_2048x39.v``). Every
register starts at X. The testbench holds ``i_rst_n`` low for 16 cycles with every other input
low, releases it and idles for 64 cycles, and checks at every step that each control output is
known. The control outputs of each top module are listed in ``dv/gate/gate_reset.py``. For
``hd_top`` they are ``o_m_axis_tvalid``, ``o_m_axis_tuser``, ``o_pready``, ``o_pslverr`` and
``o_irq``, which are every output of the block except the data words ``o_m_axis_tdata`` and
``o_prdata``. The target takes the netlist of ``hd_top`` from ``make synth`` by default.
``GATE_UNIT`` (or ``UNIT``) selects another module, ``BUILD_DEFINE`` the build whose netlist is
taken, and ``GATE_NETLIST`` another netlist file:

.. code-block:: sh

   make synth UNIT=hd_regs
   make gate UNIT=hd_regs
   make gate GATE_UNIT=hd_top BUILD_DEFINE=HD_SMALL

Each netlist was written by ``make synth UNIT=<module>``, and the cell count is that of the same run.
The netlists of ``hd_regs`` and ``hd_mon`` are of the sources of this release, the others of earlier
sources.

=========================  =========  ============================================================
Module                     Cells      Result
=========================  =========  ============================================================
``hd_out``                 1,996      Pass. The first netlist left ``o_tuser`` unknown after reset,
                                      because the output word loads X from the RAM macros while the
                                      clock gate runs in reset. The word is now cleared in reset.
``hd_regs``                29,949     Pass
``hd_pwr``                 5,445      Pass
``hd_mon``                 43,805     Pass
``hd_top``, small build    512,958    Pass, in 1 minute 45 seconds with a peak of 5.2 GB
=========================  =========  ============================================================

The routed netlist of ``hd_out`` (``6_final.v`` of ``make pnr``, with its hold buffers) passes as
well. The netlist of the small build of ``hd_top`` was written by ``make synth UNIT=hd_top
BUILD_DEFINE=HD_SMALL``, whose Yosys step took 21.6 minutes. It contains 512,958 cells, of which
38,789 are flops, 319 clock gates and 5 RAM macros. The netlist of the large build (1.82 million
cells) has not been simulated.

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` runs the small build's QPSK case of ``test_qpsk_rates`` (110 Mbaud, 200 ppm,
2 kHz carrier offset, Es/N0 25 dB, fixed centre taps, 3,000 symbols) with ``hd_tb`` around the
netlist of ``hd_top`` in Verilator, and compares every output beat with the model as the RTL test
does. It takes the netlist of ``make synth UNIT=hd_top BUILD_DEFINE=HD_SMALL`` unless
``GATE_NETLIST`` names another, and it fails on a netlist whose ports are not those of the small
build. The verification plan lists what the gate build of the testbench leaves out.

The combinational cells are the RVT models of the flow. The flop and the clock gate
(``DFFHQx4_ASAP7_75t_R`` and ``ICGx1_ASAP7_75t_R``, the only sequential cells in the netlists of
this release) come from ``dv/gate/asap7_seq_cells.v``. Verilator reads the UDP tables of the PDK's
sequential models and turns each one into processes triggered by every input of every instance. On
``hd_slicer`` of the same netlist (32,871 cells) that gave 52 MB of C++ against 27 MB with the two
plain models, so a build of the whole netlist with the PDK's sequential models was not pursued.

The Verilator build of the netlist has not completed. With the plain sequential models Verilator ran
for 15 minutes at 4.8 GB without writing any C++ and was stopped. Profiler samples taken after 10
and 14 minutes were almost all in one loop that walks a linked list. An earlier run with the PDK's
sequential models was in the same loop 12 minutes in and was stopped after 13 minutes. Verilator
alone (``--cc --timing``, no C++ compile) was then run on single units of the same netlist with the
plain models:

==================  ========  =========  ==================  ======
Unit                Cells     Total      Module inlining     C++
==================  ========  =========  ==================  ======
``hd_slicer``       32,871    85 s       6.8 s               27 MB
``hd_dfe``          112,327   241 s      75.8 s              91 MB
==================  ========  =========  ==================  ======

The inlining step grows about with the square of the cell count between the two units, and the C++
grows with the cell count. Whether the build of the whole netlist completes, and in what time, is
not known. Turning inlining off (``-fno-inline``) doubled the C++ of ``hd_slicer`` (54 MB) and was
not tried on the whole netlist. The gate-level top-level test therefore has no result yet. The RTL
run of the same case passes with 2,994 beats equal to the model and the rebuilt datapath reset equal
to the register block's in every cycle.

What is not covered
-------------------

The synthesis figures under Results come from static timing on unplaced netlists at the WC corner.
Only the units in the layout table have been placed, routed and timed for setup and hold at both
corners. The following was not run:

* The layout of ``hd_regs``, ``hd_pwr`` and ``hd_front``, and of every unit above 40,000 cells.
* Synthesis of the small build (``HD_SMALL``), except the netlist of ``hd_top`` that the gate-level
  check takes, whose timing is not reported here.
* ``hd_adapt`` on its own in synthesis. Its figures come from the run of ``hd_top`` only.
* The gate-level reset check on the netlist of the large build of ``hd_top``, and a completed
  top-level test on any netlist of ``hd_top``.
* KLayout DRC and LVS of the final layouts. The router's own DRC is the only layout check.
