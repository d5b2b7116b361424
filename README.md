# Hoima-DEMOD

Hoima-DEMOD is a blind-acquiring QAM demodulator for point-to-point microwave and E-band backhaul.
It takes two polarizations of complex baseband at 480 Msps, recovers timing and carrier, equalizes
with a 2x2 cross-polar butterfly of 64 half-symbol-spaced taps per path and delivers max-log LLRs
for QPSK to 4096-QAM at 6 to 110 Mbaud. It runs on one 480 MHz clock and is written in
SystemVerilog for the ASAP7 flow.

```
 s_axis[p] -> hd_front[p] -> hd_timing --(2 samples/symbol)--> hd_feq --> hd_carrier --> hd_dfe[p] --> hd_slicer --> hd_out[p] -> m_axis[p]
              DC, IQ, AGC    NCO, Farrow[p],                   2x2 FIR     rotator, FD,   16-tap         decisions,    elastic buffer,
                             Gardner, PI loop                  4:1 folded  DD PLL         feedback,      LLRs          AXI4-Stream
                                                                 ^ taps        ^     |    guard  |           |
                                                               hd_adapt <-- error, decisions, phase
                                                               (update engine, tap store)
              hd_acq: metrics, misconvergence detectors, mode sequence, restarts, lock
              hd_mon: MER, capture, tap snapshot      hd_pwr: clock enables, idle drain, trimming
              hd_regs: APB4, shadow registers and commit, interrupts, counters
```

## Features

| Area | What is built |
|---|---|
| Input | Two AXI4-Stream inputs, 14-bit I and Q, one sample per clock |
| Front end | DC removal and AGC with time constants up to 2^21 and 2^18 samples, blind IQ gain and phase correction with override, AGC to an RMS of 2,048 LSB, AGC step and window, IQ step and DC shift of their own while the sequencer tracks |
| Timing | 32-bit NCO with its increment held between half the programmed value and 2^31, cubic Farrow interpolator per polarization, Gardner detector over both polarizations, PI loop narrowed in programmed steps while the sequencer tracks, sequential reciprocal, 12 to 220 Msps half-symbol output |
| Equalizer | 2x2 butterfly, 64 taps per path (18-bit Q2.15), 64 complex MAC lanes folded four to one, exact sum with one final rounding |
| Adaptation | Whitening with the even-distance rule, CMA 2-2, stop-and-go DD and DD-LMS, step as shift and 4-bit mantissa per mode and for tracking, leakage, tap saturation with counted events, decimation 1 to 64, per-path freeze, one complex update multiplier per bank lane folded four to one, update lanes with a 17-bit scaled error, a 12-bit regressor and a 26-bit accumulator |
| Taps | Host access through an indirect window, restart initialization with the reflection of the kept row and automatic row choice from the bank energies of both outputs, bank energies walked one bank per slot by one squarer |
| Carrier | Rotator after the equalizer, ring-based frequency detector, fourth-power frequency estimator per polarization (block sums, block products, a serial 16-step CORDIC) run by the sequencer in CMA over a programmed ladder of up to four stages whose estimates load the loop frequency, decision-directed PLL with a loop delay of 8 symbols counted to the feedback section's output and a detector weighted by the decision level for pull-in at 256-QAM and above, hand-off between the two, 4,096-step sine table |
| Decision feedback | 16 symbol-spaced complex feedback taps per output polarization between the rotator and the slicer, modes OFF, SOFT (clipped output fed back, CMA update) and HARD (decisions fed back, DD-LMS update) chosen per sequencer state, the equalizer's CMA term, SAG gate and the sequencer's terms taken from the section output turned back into the equalizer frame wherever the section runs, the one-symbol loop closed in the four-cycle slot, step as shift and mantissa per mode, leakage, saturation counts, decimation, freeze, and an error-propagation guard with fallback, dwell and loss of lock |
| Slicer | Gray-mapped square QAM from 4 to 4,096 points, exact max-log LLRs by index arithmetic on six time-shared lanes, 6-bit LLRs with sign equal to the decision |
| Acquisition | Sequencer IDLE, SETTLE, WHITEN, CMA, SAG, DD, LOCKED, HOLDOFF with symbol timers, MSE and ring dispersion, single-ring, spectral-line and butterfly-determinant detectors, restarts through a centre list with a centre gain measured in the first whitening, lock, loss and hand-off thresholds scaled to the committed order, CMA step gears and pull-in, pre-hand-off and tracking carrier gain sets chosen per state, loss of lock, bounded restarts with ACQ_FAIL, hold-off and retry |
| Monitor | MER per polarization in 1/256 dB, 4,096-symbol constellation capture at four points, coherent tap snapshot of the equalizer and feedback taps that holds updates for 72 slots (12 in the small build) |
| Power | Unit and bank clock enables, idle mode that drains the pipelines and then stops every datapath clock including the front end and timing unit, gates that open during reset, trimming of outer banks from both ends after a hold count, a trial of every cut that takes it back when the MSE rises after it, regrowth at an edge whose energy rises, restore on an MSE rise over the level of the first trim, on restart and on probe, trimming stepped bit-exact in the model |
| Output | 2,048-symbol elastic buffer per polarization, prefetch FIFO, one beat per clock, full 32-bit symbol count, order, lock and gap flags in TUSER |
| Control | APB4 register map with shadow copies committed at a symbol count, interrupts, 46 saturating counters, capture window |
| Builds | Large (two polarizations, 64 taps, 4096-QAM) and small (one polarization, 32 taps, 1024-QAM) from one package |

The register map, ports and reset behaviour are in `doc/interface.rst`. The arithmetic of every
step is in `doc/datapath.rst`, and the test plan is in `doc/verification.rst`.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with eqy, yices and bitwuzla,
Verible, and Python 3 with NumPy, SciPy, pytest and pytest-xdist. `.ci/run` installs the Python
packages and runs the test command:

```
make check
```

`make check` runs these targets in this order, and you can run each alone:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds, waivers in `lint/waivers.vlt` |
| `make test` | Unit and top-level tests under pytest (`dv/tests`), bit-exact against the model in `dv/model`, with line, branch and cover point data written for `make coverage` |
| `make elab` | Yosys `read_slang` of each build: no latch outside the clock gate, no loop, no undriven or multiply driven net |
| `make coverage` | Line and branch coverage of the RTL and the test plan's cover bins from the last `make test`, exclusions in `dv/coverage_exclusions.tsv` |
| `make formal` | SymbiYosys proofs in `formal/`, one PASS or FAIL line per task |
| `make mutants` | The one-line mutants of `dv/mutants.tsv`, each applied to a copy and run against its test or proof |

The test workers and the mutant jobs follow the cores and the memory of the machine, and
testbench builds take a slot of 5 GB each (`HD_BUILD_SLOTS` overrides the count).

Longer runs have their own targets:

| Target | What it does |
|---|---|
| `make test-slow` | The tests marked slow (long stalls, counter saturation, full-length scenarios, long adaptation runs, the large-build unit cases of the equalizer, adaptation and monitor) |
| `make synth UNIT=<module>` | OpenROAD flow synthesis and static timing on ASAP7 at the slow corner |
| `make pnr UNIT=<module>`, `make pnr` | Layout of one unit, or of the units in `PNR_UNITS`, with setup and hold at both corners |
| `make gate` | A synthesized netlist started from X in Icarus Verilog, every control output known after reset |
| `make gate-top` | The small build's QPSK case with fixed taps on the netlist of `hd_top` in Verilator, every beat against the model, beside the same case on the RTL |
| `make accuracy` | Error budget of the chain and loss budget at 4096-QAM, one impairment at a time |
| `make test-accuracy` | 4096-QAM accuracy with DD-LMS from a CMA start, 100,000 symbols |
| `make target-acq`, `make target-robust` | Acquisition and robustness targets over 40 seeds on the bit-true model, with the linear and the decision-feedback bound of every acquisition seed, one process per core as the memory allows (`--jobs` sets the count) |
| `make power-enable`, `make power-toggle`, `make power-gating` | Power targets from Verilator VCDs |

## Measured results

Every figure below names the target or test that measured it.

CI. `.ci/run` was run on a clean clone with an empty HOME on the 8-core, 24 GB machine, beside two
unit syntheses and their gate checks in its first minutes. Every stage passed on one commit, in 50.2
minutes and 254 CPU-minutes: lint, `make test` (20.9 minutes), elab, `make coverage`, `make formal`
(3.8 minutes) and `make mutants` (23.9 minutes). The commits after that run change documents, the
README and the timing script of `make synth` only (the script was then run by `make synth
UNIT=hd_front`). No run pinned to two cores was made in this release.

Tests. `make test` runs 645 tests (unit and top level, both builds, random initial state,
assertions on): 621 pass and 24 are expected failures, each with its reason in the test and in the
known issues below. The top-level runs compare every beat bit for bit with the closed-loop model
(equalizer, carrier, decision-feedback section, slicer, adaptation, sequencer and idle mode stepped
one symbol at a time), and judge the decisions against the transmitted symbols after lock.

The longest cases run CI-sized in `make test`, with the same checks and thresholds, and at full
length under `make test-slow`:

| Case | CI run | Full run |
|---|---|---|
| Acquisition scenarios of `test_acq_top.py` | Half the metric window and state timers, shorter stretches before the data turns independent | Reset timers |
| `test_acq_iid_lock` | Half the metric window and state timers, lock before 8,000 symbols, 6,000 compared | Lock before 16,000, 12,000 compared |
| `test_bring_up_from_qpsk` | 4,000 symbols at the dense order | 8,000 |
| `test_round_trip_4096` | 3,000 symbols at each order | 6,000 |
| `test_echo_8_symbols_256qam_locks` (expected failure) | Lock awaited for 15,000 symbols | 30,000 |
| `test_acq_schedule_top.py::test_fd_pull_in_256qam` (ring detector, expected failures) | 8,000 pull-in symbols | 16,000 |
| `test_fe_top.py::test_fd_pull_in_256qam` (estimator, expected failures) | 12,000 symbols at 110 Mbaud and 6,000 at 6 Mbaud, short SETTLE, no whitening | 60,000 symbols at the reset timers |
| `test_acq_order_switch_in_tracking[4096qam]` (expected failure) | Lock polled for 30,000 symbols | 60,000 |

The expected failures keep their strict marks in the CI run. The large-build variants of the unit
tests of `hd_adapt`, `hd_feq` and `hd_mon` (`test_adapt.py`, `test_feq.py` and `test_mon.py`) run
under `make test-slow` only, together with the five `test_adapt.py` cases that exist in the large
build alone (reflection of a spike and the automatic row choice), because the large top-level tests
run the same arrays and these two unit testbenches are the largest unit builds (8.5 CPU-minutes to
build with coverage). Their runs reach no RTL line or branch that the rest of `make test` misses: with
them added, `make coverage` lists the same uncovered points and counts 33 more branch points, which
only the large unit builds instrument and which they all hit. The mutant rows that name one of these
cases still run it (see `make mutants`). Simulation is 95 % of a top-level case (a third of it in the 64 update lanes), and the
large top-level testbench with coverage takes 9.3 CPU-minutes to build (6.0 minutes on four threads).
`make test` took 20.9 minutes on eight cores in the CI run above, against the ten minutes aimed at,
and its cases 140 CPU-minutes in all. The longest are `test_idle_periods_and_resets[28M]` (5.1
CPU-minutes), the two 256-QAM estimator cases at 6 Mbaud of `test_fe_top.py` (4.4 and 4.3) and the
four 6 Mbaud pull-ins of `test_carrier_top.py` (3.5 to 4.1 each). The full-length hold-off and retry case passed on the timing loop change alone and was not run
again after the merge with the sequencer's. H and V carry different data in every top-level test
unless the test says why they share it.

Coverage (`make coverage`, on the data of the `make test` above, with the exclusions of this release):
96.5 % of the RTL's lines (5,738 of 5,945) and 96.4 % of its branches (6,279 of 6,514) over both
builds. Three lines are excluded with their reasons, and two files that hold only instances
(`hd_carrier_gate.sv` and `hd_carrier_fe.sv`) are marked as files without points, an exclusion that
fails once Verilator places a point in them. Every one of the 81 cover bins of the test plan is
reached, and none is excluded.

Formal (`make formal`, in the same run): twelve SymbiYosys tasks pass, in 3.8 minutes on eight cores,
the sequencer bound, whose wrapper lets the estimator fields of `CAR_FE` vary, taking 226 s. The tasks prove, in every
reachable state, that the sequencer reaches a verdict within its bound at 4-bit timers and every
restart limit (`hd_acq_bound.sby`), that the elastic buffer keeps order, drops only when full, flags
every gap and makes progress at buffer depths of 4, 8 and 16 (`hd_out_order.sby`, k-induction on
queue invariants), that every saturating counter equals a full-width count that holds at 2^32 - 1
(`hd_regs_sat.sby`), and that mutants M31, M39 and M42 are equivalent to their units
(`hd_carrier_rot_mut.sby`, `hd_adapt_err_mut.sby`).

Mutants (`make mutants`, in the same run): the 80 rows of `dv/mutants.tsv` are deliberate test bugs,
each applied to a copy of the repository and run against the test it names. Before the mutants, the
stage runs each distinct test of the table once on an unchanged copy, and the rows of a test that
fails, errors or times out there get the verdict "baseline failed", which fails the stage and never
counts as a kill (`--no-baseline` skips this check). The stage took 23.9 minutes on eight cores, four
at a time, of which the baseline of 40 tests took 20.5 CPU-minutes. 72 mutants were killed by their
row's test, seven were proved equivalent (M03, M13, M30, M31 and M87 by a structural Yosys proof or
eqy, M39 and M42 in SymbiYosys), and M80 is waived with its reason in the table (a valid flag set
during reset that reaches only an accumulation which the next slot replaces, reasoned and not
proved). M12, M34 and M51 moved to the lines their text now sits on. M90 to M93 are drawn in the
frequency estimator and its run in the sequencer, and M91 is killed by a case written for it, a block
mean exactly at the 18-bit limit. Rows name the narrowest case that kills them, a small-build unit
case where one does. M07, M43, M82 and M84 need a large-build unit case, and M66 and M79 still build
the large top-level testbench.

Accuracy (`make accuracy`, the error budget in the accuracy section of `doc/datapath.rst`). The
fixed-point stages add less than -62 dB of error against the floating-point chain on the same samples
wherever the loops of the two chains follow the same trajectory:

| Case | MER bit-true | MER floating point |
|---|---|---|
| QPSK, 110 Mbaud, Es/N0 25 dB | 23.39 dB | 23.42 dB |
| QPSK, 28 Mbaud, Es/N0 25 dB | 24.93 dB | 24.92 dB |
| QPSK, 6 Mbaud, Es/N0 25 dB | 25.08 dB | 25.08 dB |
| QPSK, 110 Mbaud, small build | 23.41 dB | 23.44 dB |
| 1024-QAM, 110 Mbaud, Es/N0 36 dB, small build | 33.89 dB | 33.90 dB |
| 4096-QAM, 110 Mbaud, Es/N0 42 dB, fixed taps (target 39 dB) | 37.05 dB | 37.16 dB |

The two dense rows are from an earlier release. Run again in this release (`python3
scripts/accuracy.py --case QAM`), the 4096-QAM row gives 32.95 dB bit-true against 36.58 dB floating
point and the small build's 1024-QAM row 32.43 dB against 33.89 dB (see known issues).

The loss budget of `make accuracy` adds one impairment at a time to an ideal floating-point receiver
at 4096-QAM and 42 dB, which reaches 40.86 dB on the test stimulus. All fixed-point stages together
cost 0.02 dB, the carrier loop 0.08 dB, the DC notch 0.06 dB, the IQ correction 0.67 dB, the AGC
2.39 dB, the timing loop 1.63 dB and DD-LMS at 2^-18 1.32 dB. The AGC is the largest cost, because its
target of 2^22 sits 1 % above the mean energy of 4096-QAM and it settles slowly.
`test_top.py::test_4096_accuracy` now sets the AGC target at the order's mean energy, slow front-end
loops and the weighted DD detector for pull-in only, and reaches 37.17/35.48 dB bit-exact (floating
point 36.56/36.20 dB), short of 39 dB. `test_accuracy_top.py` brings the link up at QPSK and switches
to 1024-QAM and to 4096-QAM at a count taken from TUSER, and from 4096-QAM back to QPSK, with no
symbol lost or repeated, the order and LLR width changing at exactly the committed count and lock
held. The monitor then reads 38.3/39.8 dB at 4096-QAM and 38.2/39.7 dB at 1024-QAM, both at 42 dB, with
the timing loop narrowed in LOCKED (38.3/39.4 dB and 37.7/38.4 dB before the narrowing).
`scripts/accuracy.py --flag` runs the bit-true chain on the 4096-QAM case with the tracking flag
raised at symbol 3,000, as a lock would, and the reset values of the tracking AGC step and the
narrowing. It reaches 40.12 dB (seed 3) and 39.64 dB (seed 4) against 36.06 and 35.58 dB with the
flag low. With the other tracking values found in the floating-point chain as well (AGC window 10,
IQ step 14, DC shift 15, DD-LMS tracking at 2^-18 and the section in HARD, `scripts/accuracy.py
--tracking` and `--bit-true-tracking`), the floating-point chain reaches 41.44/41.12 dB on seeds 3
and 4 and the bit-true chain 41.42/41.09 dB, and 40.12/39.98 dB bit-true at the test plan's 22 Hz
linewidth. The section in HARD changes the MER by 0.01 dB on the flat channel, inside the 0.1 dB
allowed. These further values are not reset values of the block yet.

The 4096-QAM figures at 42 dB Es/N0 against the 39 dB target, MER of H/V:

| Run | Measured | Target |
|---|---|---|
| `pytest dv/tests/test_top.py::test_4096_accuracy` (RTL, fixed start, sequencer off) | 36.91/36.75 dB, floating point 36.79/35.94 dB (missed, expected failure) | 39 dB, within 0.3 dB of floating point |
| `pytest dv/tests/test_accuracy_top.py::test_bring_up_from_qpsk[4096qam]` (RTL, QPSK bring-up, tracking in LOCKED) | 38.3/39.8 dB (missed on H) | 39 dB |
| `pytest dv/tests/test_accuracy_top.py::test_phase_noise_4096` (RTL, 22 Hz) | 36.52/35.57 dB (missed, expected failure) | 39 dB |
| `python3 scripts/accuracy.py --bit-true-tracking` (bit-true model, every tracking value) | 41.42 dB (seed 3), 41.09 dB (seed 4), and 41.31 dB (seed 3) when run again on the sources of this release, cause not looked into | 39 dB |
| `python3 scripts/accuracy.py --bit-true-tracking --linewidth 22` | 40.12 dB (seed 3), 39.98 dB (seed 4) | 39 dB |
| `pytest dv/tests/test_accuracy_top.py::test_small_1024_mer` (small build, 1024-QAM, 36 dB, section OFF) | 33.38 dB against decisions, 33.37 dB against the transmitted symbols, floating point 33.39 dB, Wiener bound 34.87 dB (1.5 dB below the bound, missed, expected failure) | within 0.3 dB of floating point, at most 1 dB below the Wiener bound |

The top-level tests check the same bound on their own runs: `test_qpsk_rates` and
`test_every_order` fail when the bit-true MER is more than 1 dB below the floating-point chain on
the same samples.

The small build's 1024-QAM case of the table also runs at the top level
(`pytest dv/tests/test_accuracy_top.py::test_small_1024_mer`, fixed matched taps, 2 kHz carrier
offset, 12,000 symbols of the testbench's own stimulus). With every beat bit-exact, the MER over the
second half is 33.40 dB against the decisions and 33.39 dB against the transmitted symbols, and the
floating-point chain reaches 33.34 dB on the same samples, which meets the 0.3 dB target. The Wiener
bound of the 32-tap T/2 equalizer on that run is 35.17 dB. These figures were measured on the RTL
before the decision-feedback section was merged. With the section in place the case gives the
figures of the table above, and it is an expected failure, because the test plan allows the MER
against the transmitted symbols at most 1 dB below the Wiener bound (see known issues).

Acquisition and robustness (`test_acq_top.py`, `test_carrier_top.py`, bit-exact with the model):
the sequencer locks on independent 16-QAM data at 110 Mbaud and at an exactly integer resampling ratio
(60 Mbaud), after PN-reset randomizers of period 63, 255 and 256 once the data turns independent, on
idle and missing tributaries, with a CW tone 10 dB above the data (whitening, then restarts with the
centre gain, judged at a decision error rate of 0.1), and again after a deep fade, with no lock
declared on a misconverged equalizer. With the polarizations rotated by 42 degrees and either one
sent 6 dB weaker, both outputs first converge on the strong one, the determinant detector restarts,
the restart keeps the row that the bank energies of both outputs choose, and both outputs lock on
their own polarization (both cases pass). An order commit from 64-QAM to QPSK at a count taken from
TUSER gives the first QPSK beat at exactly that count, keeps lock and loses no symbol. With a -6 dB
echo 40 symbols late no lock is declared and each attempt ends in HOLDOFF within the verdict bound.
The frequency detector pulls in +1 % and -1 % of the symbol rate at 110 and 6 Mbaud at QPSK with the
equalizer in CMA and then DD when H and V carry the same data, and in two of the four cases when
they carry different data. With `CAR_CTRL.DD_WEIGHT` set, the DD loop alone pulls in from beyond the
raw detector's false lock and reaches 29.98/29.76 dB at 256-QAM and 30 dB, 35.77/35.78 dB at 1024-QAM
and 36 dB, and 41.81/41.78 dB at 4096-QAM and 42 dB
(`test_carrier.py::test_carrier_dd_high_order_pull_in`).

The 40-seed targets ran on the bit-true model:

| Target | Result | Target |
|---|---|---|
| `make target-acq`: 256-QAM, 110 Mbaud, 30 dB, offset up to 1 %, two-ray echoes 1 to 10 symbols at -6 to -1 dB and the nonminimum-phase echo | 0 of 40 seeds lock within 60,000 symbols (missed) and the nonminimum-phase echo does not lock, with the section in the schedule of this release, the hand-off threshold `ACQ_MSE_DD` at 24,576 and the CMA term taken from the section output, then a setting of the model only (`python3 scripts/acq_target.py acq --jobs 3`, all 41 channels in one run of 17.5 minutes). 28 seeds end their last attempt in DD, 3 in SAG and 9 in CMA, and the nonminimum-phase echo in CMA. Without `ACQ_MSE_DD` every seed ended in CMA or SAG (59.2 minutes at a machine load of about 20), and with the section OFF 0 of 40 locked in the previous release | 38 of 40 |
| `make target-robust`, PN periods 63, 255 and 256, 16-QAM | 0 false locks in 40 seeds each, and every seed locks after the data turns independent | at most 1 false lock per case |
| `make target-robust`, CW tone 10 dB above the data | 36 of 40 seeds judged false at a decision error rate of 1 % (worst 3.8 %), seed 21 without lock (missed) | at most 1 false lock |

`make target-acq` prints a budget for every seed from the floating-point chain: the Wiener (MMSE)
bound of the 64-tap T/2 butterfly at the best delay, the same with the decision-feedback section fed
the transmitted symbols (DFE bound), and the MER of a floating-point blind schedule on an ideal
carrier. DD can declare lock only above the hand-off threshold of 24.54 dB (the MER whose slicer MSE
equals the lock threshold of 12,000 at 256-QAM). The run of `make target-acq` with the section OFF
(the settings before this release) locked 0 of 40 seeds and missed the nonminimum-phase echo. Its
budget gives 15 seeds (2, 3, 6, 11, 20, 22, 24, 25, 26, 29, 30, 32, 35, 36 and 38) a linear bound
above the threshold, from 25.21 to 27.50 dB, and each of them is a miss that the design owes. The
other 25 seeds lie below it, down to 13.71 dB (seed 13), and the nonminimum-phase echo has a linear
bound of 17.25 dB. The DFE bound is above the threshold on all 40 seeds (25.40 to 28.45 dB) and on
the nonminimum-phase echo (27.53 dB).

`make target-acq` runs the section SOFT in CMA and HARD from SAG on, with one step per state,
because the RTL sequencer has no step gears. The float blind schedule with those settings (`python3
scripts/acq_target.py acq --schedule`) brings 17 of 40 seeds to the threshold (0, 2, 3, 6, 16, 22,
24, 25, 26, 29, 30, 32, 33, 35, 36, 38 and 39), against 14 with the earlier float schedule, whose
step gears the RTL does not have. Seeds 11 and 20 have a linear bound above the threshold and end
the float schedule at 23.0 and 24.0 dB, and the nonminimum-phase echo ends at 9.0 dB.

The bit-true model with the same settings, the CMA term taken from the section output and the
hand-off threshold `ACQ_MSE_DD` at 24,576 locked none of the 40 seeds and missed the nonminimum-phase echo (`python3
scripts/acq_target.py acq --jobs 3`, which is `make target-acq` with three processes, 17.5 minutes on
the shared 8-core machine). SAG now hands off, and 28 seeds end their last attempt in DD without
lock, 3 in SAG and 9 in CMA. An earlier run of this release without `ACQ_MSE_DD` (59.2 minutes at a
load of about 20) ended every channel in CMA or SAG. The 15 seeds with a linear bound above the
hand-off threshold (2, 3, 6, 11, 20, 22, 24, 25, 26, 29, 30, 32, 35, 36 and 38, 25.21 to 27.50 dB)
are misses that the design owes, and every seed and the nonminimum-phase echo has a DFE bound above
it (25.40 to 28.45 dB). The causes are listed in the known issues below and described in the budget
section of `doc/datapath/acq.rst`: the early end of CMA, and the carrier loop, whose ring detector
has no usable output at the MER of blind CMA. The CMA term ahead of the section, which kept the
bit-true DD from converging, was then taken from the section output in the model only. The RTL now
does the same at the reset value of `EQ_CTRL.CMA_Y`, and the model follows that reset value, so the
model settings of `make target-acq` are empty. `make target-acq` was not run again after this
change. At 256-QAM it runs the same arithmetic as in the run above, and at 16-QAM (`make
target-robust`) the section's symbols now also give the CMA term from the section output.

A study of the schedule on the bit-true model (`python3 scripts/acq_target.py study`, two processes)
shows where the blind schedule stands. With the carrier pinned to the true offset (the integrator
loaded with the true word, the integral path and the ring detector off), the best schedule found,
`fast-long` (CMA step gears of 2^-14, 2^-14, 2^-15 and 2^-16 with every dispersion gear at 0x8000,
hand-off to DD at a slicer MSE of 17,700, `STEP_SAG` 2^-13, `STEP_DD` 2^-14, `T_SAG` and `T_DD`
30,000), locks 20 of the 40 seeds at symbols 30,752 to 58,400 (median 45,088) with no false window
(`study --schedule-name fast-long --ideal-carrier`, 18.8 minutes). Of the 15 seeds whose linear bound
lies above the hand-off threshold, 14 lock and seed 29 misses. Every echo of -2.5 dB or stronger
misses, echoes 7 to 10 symbols late lock in 2 of 14 seeds, and the nonminimum-phase echo misses. With
the carrier loop running, the same schedule locks none of 8 seeds, because the frequency words of the
ring detector bear no relation to the offset. Started with a known residual, the chain locks only
when the frequency word is within about 200 to 400 of the true one (2^24 per cycle). On the
floating-point CMA output of 8 seeds (13.97 to 16.49 dB), a fourth-power delay-and-multiply estimator
at a lag of 8 symbols pulls in within about 15,000 symbols but ends 3.5 to 8.4 % off the offset, and
only a periodogram of z^4 over 4,096 symbols comes within 20 words (`python3 scripts/acq_target.py
fd4`, a synthetic rotation of the equalizer output). None of these estimators is in the RTL, and no
reset value was changed, because no schedule with the carrier loop running was shown to acquire.

The robustness figures in the table are from the previous release, with the section OFF, and were
made in several runs, each with part of the seeds. With the section in the schedule of this release
at 16-QAM as well, `python3 scripts/acq_target.py robust --minutes 8` finished 3 seeds of PN period
63 and 2 each of periods 255 and 256, with no false lock and every seed locked after the data turns
independent, and 1 seed of the tone case, which did not lock within 200,000 symbols (7 restarts).
The other seeds were not run, and `make target-robust` has no idle-tributary case.
`test_acq_target_top.py` runs seeds 0 and 3 of the target setup on the RTL with the section SOFT in
CMA and HARD from SAG on, and with the CMA term from the section output both are bit-exact over
20,000 symbols (40,000 beats each, no mismatch, `pytest -n 2 dv/tests/test_acq_target_top.py`). SAG
hands off to DD at symbol 16,416 and 18,464, and neither seed locks within the run.

The CMA term, the SAG gate and the sequencer's terms come from the section output turned back by the
carrier phase wherever the section runs. `pytest -n 2 -m "not slow" dv/tests/test_dfe_top.py` gives
8 passes and the 7 expected failures of the known issues, the same outcomes as before the change,
with every compared beat bit-exact (21 minutes). `test_carrier.py::test_carrier_cma_source` compares
the source with the model in both builds, with `EQ_CTRL.CMA_Y` at 0 and 1, and `test_carrier.py`,
`test_adapt.py`, `test_dfe.py`, `test_dfe_model.py`, `test_regs.py` and `test_header.py` pass. The four
cases of `test_carrier_cma_source` are new and not in the counts of `make test` above. With the
section OFF, `test_adapt_top.py` (2 passes and the expected failure of `test_small_cma_then_dd`),
`test_acq_top.py::test_acq_iid_lock[110M]` (lock at symbol 8,224, as before) and
`test_acq_top.py::test_acq_order_switch_in_tracking[64qam]` pass with every beat bit-exact, and
both cases of `test_idle_top.py` pass. The
derotated error reaches the engine 40 cycles after its slot starts, so a CMA term started from it
would miss the read of slot n + `D_ADAPT` - 1 at 47 cycles. The carrier unit therefore turns the
section output back as it leaves the section, the source reaches the engine at 35 cycles and its CMA
term is queued before the error arrives, and `D_ADAPT` stays at 12.

Power, at 16-QAM, Es/N0 30 dB and -20 dB cross-polar coupling, with the trimming rule of this
release at the reset values of `TRIM_PACE` and `RESTORE_THRESH`, `TRIM_THRESH` 32 and `RELEASE_MSE`
32,768, and different data on H and V:

| Target | Run | Measured | Target |
|---|---|---|---|
| `make power-toggle` | Flop toggles per symbol in tracking with update decimation 8 against CMA, 110 Mbaud, 20,000 symbols, flat channel (50 of 64 banks trimmed from count 10,272, before the window, never restored or taken back) | 45.1 % (missed) | at most 35 % |
| `make power-toggle` | The same on a two-ray channel (42 of 64 banks trimmed at count 16,416 and taken back by the trial at 18,464, before the window, so no bank is trimmed in it) | 60.7 % (missed) | at most 35 % |
| `make power-enable` | Cycles with datapath enables high at 28 Mbaud, flop-weighted: fixed taps, CMA, tracking | 7.7 %, 16.3 %, 8.7 % | at most 30 % |
| `make power-gating` | Registers of `hd_front`, `hd_timing`, `hd_feq`, `hd_adapt`, `hd_carrier`, `hd_dfe`, `hd_slicer`, `hd_acq` and `hd_mon` that change during three idle periods | none | none |
| `make power-gating` | Cycles from the close of the source to the last register change of a symbol-rate unit, against the 64 drain cycles | 47 (`valid_r` of `hd_slicer`), a margin of 17 | below 64 |

The toggle counts come from a Verilator VCD of every flop of the elaborated netlist, streamed through
a pipe into a counter (`scripts/vcd_toggles.c`), so no dump is kept. Toggles per symbol by unit on
the flat channel (`make power-toggle`):

| Unit | CMA | Tracking | Tracking against the whole of CMA |
|---|---|---|---|
| `hd_feq` | 13,418 | 6,551 | 12.2 % |
| `hd_adapt` | 23,800 | 1,405 | 2.6 % |
| `hd_timing` | 4,804 | 4,811 | 9.0 % |
| `hd_front` (two) | 4,332 | 4,338 | 8.1 % |
| `hd_acq` | 3,080 | 3,029 | 5.7 % |
| `hd_slicer` | 1,802 | 1,735 | 3.2 % |
| `hd_carrier` | 1,584 | 1,588 | 3.0 % |
| `hd_dfe` | 375 | 378 | 0.7 % |
| `hd_mon`, `hd_out`, `hd_regs`, `hd_pwr` | 358 | 335 | 0.6 % |
| All | 53,553 | 24,171 | 45.1 % |

The units that do not depend on the trimmed banks make 16,215 toggles per symbol in tracking, 30.3 %
of CMA on their own, and the filter still makes 48.8 % of its own CMA toggles with 14 banks on. On
the two-ray channel the trial takes the only cut back, so the filter keeps 98.1 % of its CMA toggles
and the whole is 32,550 against 53,629. With the trial judged on the larger MSE at 1.25 times (the
first commit of this rule) the same cut stayed, 22 banks ran and the two-ray figure was 48.1 %. The
best figure, 45.1 % on the flat channel, misses 35 % (see known issues). `doc/verification.rst` gives
the two-ray column.

`test_pwr_top.py` covers design review R2. The cross banks are trimmed at count 10,272, and a rain
fade at count 10,730 raises the coupling from -45 to -20 dB and adds a -20 dB echo. The MSE rise
restores every bank 566 symbols after the fade, with no restart and no loss of lock. The retrim at
count 17,440 leaves banks 6 to 11 of the direct paths and banks 7 and 8 of the cross paths
(`f03f fe7f fe7f f03f`). Two windows later the MSE of H has risen by 17 % over its value at the cut
while the larger MSE of V has risen by 8 %, so the trial takes the cut back at count 19,488. The MER
then ends at 28.16 and 28.39 dB against 28.32 and 28.46 dB before the fade, and every one of the
75,034 beats and all four trim mask changes match the model.

Before the merge with the tracking changes of this release, the same retrim left V 1.49 dB below its
MER before the fade. No bank stayed trimmed or regrew late there either: the restore on the MSE rise
fired, and the loss came from the retrim itself. Each cross bank it cut lies below `TRIM_THRESH`, but
together they still cancel part of the -20 dB term. The rule of the release before (restore above
`RELEASE_MSE` alone, every low bank cut at once) has no way back from such a cut short of the MSE
passing `RELEASE_MSE`, and it was not stepped on the input of this run. With the tracking changes alone and a trial judged
on the larger MSE of the two polarizations at 1.25 times its value, the cut stayed and the MER ended
0.84 and 0.70 dB below, because the cleaner polarization's rise was hidden. The trial now judges each
polarization against its own MSE at the cut, at 1.125 times at the reset `TRIM_PACE.RISE` of 0.

`test_idle_top.py` runs eight idle periods at 110 and 28
Mbaud with every output beat bit-exact with the model, every unit enable checked against the idle
state table in every cycle, and a hard and a software reset in idle mode.

Synthesis on ASAP7 at the slow corner and 2,083 ps (`make synth`). The integrated large build
(`make synth UNIT=hd_top`, about 1 h 40 min beside other work, run on earlier sources, before the
narrower update lanes, the estimator, the register changes, the refusal of the capture and tap
windows during a software reset, the AGC hold while locked and the MER mean clamp) is 1,860,555
cells, 98,512 flops, 774 clock gates and eight RAM macros, 255,473 square micrometres, before
placement. Every data path that the software reset does not start meets 480 MHz, with a worst slack of
+82.0 ps (from `i_psel` into `o_prdata`), so the APB path into the tap registers of the 64 update lanes,
which failed by 180.9 ps in the run before, now passes with the tap write issued from flops. The paths
from the software reset flop fail by up to 671.6 ps (-8,382,157 ps in total), because the datapath
reset that it gates drives every datapath flop through one unbuffered AND gate before placement, like
`i_rst_n`, whose paths are left out as well (see known issues). The cells per unit in that run:

| Unit | Cells |
|---|---|
| hd_adapt | 719,390 |
| hd_feq | 450,003 |
| hd_dfe | 216,238 |
| hd_acq | 113,097 |
| hd_carrier | 112,396 |
| hd_timing | 62,567 |
| hd_front (both) | 50,987 |
| hd_mon | 43,563 |
| hd_slicer | 41,015 |
| hd_regs | 28,454 |
| hd_pwr | 18,863 |
| hd_out (both) | 3,994 and 8 RAM macros |

The small build of `hd_top` (`make synth UNIT=hd_top BUILD_DEFINE=HD_SMALL`, 23 minutes, run on the
sources before this release's changes to `hd_regs`, the CMA source and the trimming) is 512,958
cells, 38,789 flops, 319 clock gates and five RAM macros, 82,579 square micrometres, and meets
480 MHz on every path before placement, with a worst setup slack of +135.8 ps.

`doc/synthesis.rst` gives the cells of every unit. The units below were synthesized alone
(`make synth UNIT=...`). `hd_regs`, `hd_front` and `hd_mon` were run on the sources of this release.
`hd_carrier`, `hd_feq` and `hd_adapt_lane` were run on the sources before the refusal of the capture
and tap windows, the AGC hold and the MER mean clamp, which change none of them. The others were run
on earlier sources (`hd_dfe` before the change to the CMA source, and `hd_acq` before the estimator
run and the tracking settings):

| Unit | Cells | Worst setup slack (ps) |
|---|---|---|
| hd_regs | 29,949 | 102.1 (from `i_psel` into `o_prdata`), with the refusal of the capture and tap windows during a software reset (29,746 cells and +115.3 ps on the sources before it, and 28,532 cells and +98.0 ps before the estimator registers and the write decode in the setup phase, in the same flow) |
| hd_front | 25,647 | 363.6, with the tracking settings and the AGC hold while locked (25,266 cells and +363.6 ps on the sources before them) |
| hd_timing | 62,038 | 69.6 |
| hd_acq | 113,274 | 61.2 |
| hd_carrier | 142,057 | 163.3 (register to register, in the estimator's fourth power), with the estimator and the gain-set lookup registered; 113,307 cells and -267.0 ps from `i_meta` before |
| hd_slicer | 42,795 | 197 |
| hd_mon | 43,805 | 594.3, with the MER mean clamp (41,010 cells and +636 ps on earlier sources) |
| hd_pwr | 5,445 | 671 |
| hd_feq (carry-save products) | 465,518 | 302.8 (the port-to-port path from `i_taps` to `o_phase_taps`); 447,110 cells and the same slack on the sources before the shared carry-save and recoding modules, in the same flow |
| hd_dfe (both polarizations) | 222,211 | 58.9 |
| hd_adapt_lane (one of 64) | 7,049 | 155, with the 17-bit error, 12-bit regressor and 26-bit accumulator (8,893 cells and +85 ps at the earlier widths) |
| hd_adapt_err | 33,432 | 625 |
| hd_adapt_energy | 7,355 | 839 |
| hd_out | 1,996 and 3 RAM macros | 342 |

Layout (`make pnr UNIT=...`) with the port delays referenced to the clock tree, every net routed and
no router DRC violation. Every layout below ran on earlier sources: both runs of `hd_regs` before the
write decode in the setup phase, the estimator registers and the refusal of the capture and tap
windows, and `hd_front` before the tracking settings and the AGC hold while locked:

| Unit | Cells after layout | WC setup / hold (ps) | BC setup / hold (ps) |
|---|---|---|---|
| hd_out | 2,558 and 3 RAM macros | 324.2 / 16.4 | 373.6 / 19.2 |
| hd_pwr | 6,809 | 275.1 / 50.7 | 774.1 / 36.5 |
| hd_regs | 28,118 | -6.8 / 57.4 (missed, -103.7 ps in total) | 224.6 / 35.4 |
| hd_regs, counter clear registered | 30,329 | -27.0 / 43.4 (missed, -198.9 ps in total) | 256.2 / 27.5 |
| hd_front | 24,664 | 234.1 / 21.8 | 325.5 / 21.2 |

`hd_out` and `hd_pwr` took about 45 minutes each and `hd_regs` 86 minutes and 12.9 GB, on a shared
machine. `hd_front` (one instance) took 40 minutes with two threads (`make pnr UNIT=hd_front
NUM_CORES=2`) at 41 % utilization. The die of `hd_pwr` is set by its 1,828 pins. The failing paths of `hd_regs` run from the
APB address (`i_paddr`, 833 ps of input delay) into the clear of the saturation counters in
`hd_regs_sat`. The clear is now decoded from a registered address, and `make synth UNIT=hd_regs`
finds no path from `i_paddr` into a counter. The layout run again on that change (75 minutes with two
threads) has no path into a counter clear, and misses WC setup by 27.0 ps on other paths from `i_paddr`,
through the read multiplexer into `o_prdata` and through the shadow write enables. After these two attempts the miss is listed with its best figure (-6.8 ps). No other unit
has been laid out to the end, and the units above 40,000 cells are not laid out (see known issues).

Gate level (`make gate`): the synthesized netlists of `hd_out`, `hd_regs`, `hd_pwr` and `hd_mon`
and the routed netlist of `hd_out` leave reset from X with every control output known, those of
`hd_regs` and `hd_mon` on the sources of this release. The first
`hd_out` netlist did not, and the output word is now cleared in reset. The netlist of the small
build of `hd_top` (`make synth UNIT=hd_top BUILD_DEFINE=HD_SMALL`, 512,958 cells, 38,789 flops, 319
clock gates and 5 RAM macros) passes the same check (`make gate GATE_UNIT=hd_top
BUILD_DEFINE=HD_SMALL`, 1 minute 45 seconds, peak 5.2 GB). `make gate-top` has no result yet,
because the Verilator build of that netlist did not complete (see known issues). Its RTL run passes
with 2,994 beats equal to the model.

## Known issues

| Item | Reason |
|---|---|
| Acquisition target (`make target-acq`) not met: 0 of 40 seeds lock (target 38 of 40), with the section OFF and with the section in the schedule of this release | Fifteen seeds have a linear bound above the 24.54 dB hand-off threshold and all 40 a DFE bound above it. With the one-step schedule the float chain brings 17 seeds to the threshold, and every echo of -2.5 dB or stronger or later than 7 symbols stays below it, as does the nonminimum-phase echo. The bit-true chain locks none, with 28 seeds ending in DD, for the reasons below. The best schedule of the model study locks 20 of 40 with the carrier pinned to the true offset and none of 8 with the carrier loop running (see the results above) |
| The hand-off threshold `ACQ_MSE_DD` is not yet shown to bring 256-QAM to DD in the bit-true chain | SAG stays at an MSE of 17,500 to 20,000 even with the carrier pinned, above the loss threshold of 16,000. Rule 8 now compares with `ACQ_MSE_DD` (reset 20,706 at 256-QAM, 24,576 in `make target-acq`), and the run of `make target-acq` of this release with it locked no seed (see the results above). With the CMA term formed from the section output in the model, the dispersion of z opens after 5,000 to 7,000 symbols of CMA and SAG then stays above an MSE of 17,200, so the sequencer also needs a longer CMA before SAG |
| The CMA term from the section output (`EQ_CTRL.CMA_Y` at its reset value 0) is shown bit-exact in the RTL but not yet shown to acquire the target's channels | On seed 0, with the schedule forced by the host and the carrier loop open, the model with the term ahead of the section ends CMA, SAG and DD at 13.1, 16.6 and 16.8 dB against 16.5, 22.5 and 26.6 dB in the float budget, and with the term from the section output it reaches 26.5 dB (`python3 scripts/acq_target.py compare`, run before the RTL change). The RTL now forms the term, the gate of SAG and the sequencer's terms from the section output turned back by `hd_carrier_derot`, bit-exact with the model in `test_carrier.py::test_carrier_cma_source`, `test_dfe_top.py` and `test_acq_target_top.py` (seeds 0 and 3 reach DD within 20,000 symbols and do not lock). `make target-acq` and `make target-robust` were not run on this change. `make formal` (with `hd_adapt_err_mut.sby` on the 16 control entries) and `make mutants` ran on it in the CI run above |
| The turn-back of the section output has multipliers of its own | `hd_carrier_derot` adds four 16 by 17 bit multipliers per polarization, 9,923 cells for each polarization (`make synth UNIT=hd_carrier`). Sharing the multipliers of the error path was not tried |
| The fourth-power frequency estimator does not yet bring 256-QAM to lock from the reset values (`test_fe_top.py::test_fd_pull_in_256qam`, eight cases, and `test_fe_pull_in_small_256qam`, strict expected failures) | The estimator itself lands within tens of words of the offset (2^24 per cycle per symbol): on the flat channel at 30 dB and +-1 % the ladder (3,6), (6,5), (9,3) left 13 to 66 words on both polarizations, except one run whose first stage left 40,542 words and put V 65,536 words off, beyond the range of the second stage. The reset ladder is now (3,7), (5,6), (7,4), (9,3), which the float study chose for that reason, and whose top-level runs are those of `make test` above. What stops the lock is the blind schedule: CMA hands off at the first window after the ladder, because the reset `ACQ_DISP_OPEN` counts every window as open, and DD stays at a slicer MSE of 16,700 to 18,800 against a lock threshold of 10,353. In the bit-true model the flat channel locked at symbols 53,280 and 51,232 with `GEAR_EN`, `ACQ_T_DD` 0x20000, `STEP_DD` 2^-15 x 1, the ladder (3,7), (5,5), (9,3) and a start of 16,000. The float study of the sequencer page finds 16 of 40 target seeds at best with a schedule the sequencer can run, and recommends the section output as the estimator's input (9 of 410 runs above 500 words against 50 on the rotator output), a start of 12,000 and pull-in gains without an integral path. None of these is built or a reset value yet, and `CAR_FE.EN` resets to 0 |
| `make target-acq` was not timed on free cores | The run of this branch took 59.2 minutes on three processes with the machine at a load of about 20. Its channels took 10,538 s in all, which suggests about 22 minutes on eight free cores. The count of processes follows the cores and the available memory (1.5 GB each, against a measured peak of 0.8 GB) |
| The loop schedule of the sequencer (`ACQ_SCHED.GEAR_EN` and `CAR_SCHED`) is off at reset and is checked only in the unit test of `hd_acq` | `test_acq.py::test_schedule_bit_exact` compares the gear step and gain set of every slot with the model. No top-level test runs the schedule through `hd_adapt` and `hd_carrier`, and no schedule values have been found that acquire the target's channels, so the reset values keep the earlier behaviour |
| `RELEASE_MSE` of the trimming is an absolute MSE while the sequencer thresholds are scaled to the order | Its reset value of 32,768 lies above the reset loss threshold from 256-QAM up (15,530 at 256-QAM, 958 at 4096-QAM), so there a restore of trimmed banks cannot come before the loss of lock unless the host commits a lower value with the order |
| Frequency detector pull-in at 256-QAM (`test_acq_schedule_top.py::test_fd_pull_in_256qam[flat-full]` and `[two_ray-full]`, and their CI runs `[flat-ci]` and `[two_ray-ci]`, expected failures) | With the detector running in CMA at 256-QAM and 30 dB, the frequency words after 12,000 symbols are -76,163 and -20,273 on the flat channel and +9,426 and +36,051 on the two-ray channel (direct path and echo), against -167,772 for the 1 % offset, in the RTL and the model alike (`test_fd_bit_exact_256qam[flat]` and `[two_ray]` pass). The ring detector has no usable output at the MER that CMA reaches at 256-QAM (see the carrier row above) |
| `test_carrier_top.py::test_fd_pull_in_cma_then_dd[plus1pct-6M]` (expected failure, different data on H and V) | The frequency word read at the hand-off was 1.117 of the offset on H against the 5 % the test asks, before the section was merged. At `kf` = 1/8 the word swings between 0.63 and 1.29 of the offset, and 600 symbols at 1/128 move it by less than a tenth of that. `[minus1pct-110M]`, an expected failure before, passes with the section in place (words 165,152 and 162,236 against 167,772, DD MER 22.8/22.2 dB). Shortened to 3,000 pull-in symbols, `[plus1pct-6M]` read words within 5 % but a DD MER of 10.5 dB on H in the earlier release. On the sources of this release (the change that moved it, most likely the narrower update lanes, was not isolated) that CI run (`test_fd_pull_in_cma_then_dd_6m[plus1pct-6M]`) passes, at words of -164,674 and -165,201 against -167,772 and a DD MER of 20.3/20.5 dB against the 20 dB of the check, every beat bit-exact, so its expected-failure mark was removed. The full-length case runs under `make test-slow` (`test_fd_pull_in_cma_then_dd_6m_full[plus1pct-6M]`) and was not run |
| Tone case of `make target-robust` with the section on: seed 0 does not lock within 200,000 symbols | Found in a run stopped after 8 minutes that reached only this seed of the case. The cause has not been looked into, and the other 39 seeds were not run with the section on |
| Tone case of `make target-robust` judged false in 36 of 40 seeds | The sequencer restarts with a centre gain of 2 or 3 measured in the first whitening, and the link then locks. The notch leaves an MSE of 2.3 to 2.9 % and decision error rates of 1.4 to 3.8 %, so the 1 % judge cannot tell this noisy correct lock from a misconverged one. The top-level tone test judges at 0.1 and passes |
| 4096-QAM accuracy target (39 dB at 42 dB Es/N0) not met in the RTL: `test_top.py::test_4096_accuracy` (36.91/36.75 dB bit-exact, floating point 36.79/35.94 dB), `test_accuracy_top.py::test_phase_noise_4096` (36.52/35.57 dB at the test plan's 22 Hz), `test_carrier_top.py::test_phase_noise_top` (fixed taps, 34.36/34.13 dB) and `make test-accuracy` are expected failures | The best RTL figure at 4096-QAM is 38.3/39.8 dB, from the bring-up at QPSK with the tracking AGC step and the timing loop narrowed in LOCKED (`test_accuracy_top.py::test_bring_up_from_qpsk[4096qam]`). `test_4096_accuracy` and the phase-noise cases run with the sequencer off, so neither the narrowing nor the tracking AGC step acts in them, and the sequencer does not lock blindly at 4096-QAM. The bit-true model reaches 41.42/41.09 dB with every tracking value of the accuracy page and 40.12/39.98 dB at 22 Hz. Those values are not all reset values, and the float budget shows that such a test must run about 15,000 symbols before it measures |
| Order switch at 4096-QAM under the sequencer (`test_acq_order_switch_in_tracking[4096qam]` and its CI run `[4096qam-ci]`, expected failures) | No lock at 4096-QAM: SAG stays at an MSE of 1,300 to 2,900, above `ACQ_MSE_LOSS` 900. The host bring-up of `test_accuracy_top.py` (acquire at QPSK, then commit the order with the AGC target and the tracking values) switches both ways and holds lock |
| Lock of 1024- and 4096-QAM with the scaled reset thresholds is shown only in the unit test of `hd_acq` | `test_acq.py::test_thresholds_follow_order` checks the scaled thresholds bit-exact on synthetic errors. The top-level order switch tests still write their earlier thresholds, converted to the new register values, and were not run with the reset values |
| Two-ray 256-QAM with host-forced WHITEN, CMA, SAG, DD misses the symbol error limit (`test_adapt_top.py::test_echo_256qam_converges`, slow, expected failure) | With the direct path and the echo, DD reaches 27.49/27.33 dB, equal to the floating-point chain, with 2.09 %/2.34 % symbol errors against the 1 % the test asks, and 120,034 beats bit-exact. The short CI version (`test_mode_sequence_bit_exact`) is bit-exact |
| `test_adapt_top.py::test_small_cma_then_dd` expected failure | After CMA and DD at 1024-QAM and 35 dB the MER against the transmitted symbols is 24.1 dB, 6.6 dB below the 30.7 dB Wiener bound of the run, and the floating-point chain reaches 24.3 dB. Most decisions are wrong at that MER, so DD does not improve on CMA. The MER against the decisions reads 29.8 dB, because the slicer hides the errors that cross a decision boundary |
| Frequency detector capture at 1024- and 4096-QAM | In the model a 1 % offset is not pulled in within 60,000 symbols at 42 dB, because only the inner rings stand clear of the noise |
| Power toggle target missed on both channels (`make power-toggle`, 45.1 % flat, the best figure, and 60.7 % two-ray against 35 %) | On the two-ray channel the trial takes back the cut of 42 banks, because the MSE of one polarization rises by more than 1/8 after it, and the trial share cannot be set looser than 1/8 (it follows `TRIM_PACE.RISE`, whose smallest value is 0). With the 50 banks of the flat channel trimmed and no restore in the window, the units that trimming does not reach make 30.3 % of the CMA toggles on their own (16,215 per symbol, 9.0 % in `hd_timing`, 8.1 % in the two front ends and 5.7 % in `hd_acq`), and `hd_feq` stays at 48.8 % of its own CMA toggles (12.2 % of the CMA whole). Reaching 35 % needs fewer toggles in those units in tracking (for example a delay line written in place instead of shifted, or the acquisition metrics other than the MSE stopped in LOCKED), which is not built |
| After a cut is taken back, no bank is trimmed until the next restore | In the rain-fade case every bank stays on from count 19,488 to the end, because the test sets `PROBE_INTERVAL` to its largest value. At the reset `PROBE_INTERVAL` of 65,536 symbols trimming starts again after the next probe, and a cut that costs MER again is taken back again after two windows. The toggle cost of a taken-back cut was not measured, and the trial may also take back a cut on a window whose MSE rises for another reason |
| `hd_adapt_energy` is 7,355 cells, not a few thousand | The walk now takes the filter's per-phase tap of each bank and chooses one bank of 64 (12,868 cells before). What is left is mostly the 64 bank registers of 24 bits (1,536 flops) and the squarer (1,633 cells) |
| `hd_pwr` was not synthesized or laid out again with the trimming rule of this release | The figures above (5,445 cells alone, 5,452 in `hd_top`, 6,809 after layout) are of the earlier rule. The new rule adds 348 flop bits (eight 24-bit edge bases, eight 4-bit hold counts, the 24-bit base, the 64-bit last cut, the 24-bit MSE at the cut and the trial state) and the comparators of the edge energies |
| Mutant M83 moved to the new bank selection loop of `hd_adapt_energy` (`i <= NWALK`) and was not run | Its kill by `test_energy_walk[large]` is not shown on the new line |
| Trimming decisions in the model are exact only when the MSE windows end on counts with n mod 64 = 63 | The model hands a window to the trimming state at the end of slot e + 32, as `doc/datapath/pwr.rst` states |
| The chain model runs the closed loop again for every edge of the sequencer's tracking flag | The front end and the timing unit take the flag, so `chain.run` with the sequencer reruns the sample-rate units and the closed loop until the cycles of the edges settle. A pass stops within 1,024 symbols of a new edge, so a run with one lock costs about one extra pass up to the lock, and a run that locks and loses lock several times costs more |
| Top-level runs that are compared bit for bit through a long stretch of narrowing are few | `test_acq_iid_lock` compares 12,000 symbols and locks at 8,224, so it covers the first narrowing step only. `test_acq_fail_holdoff_and_retry` ends about 15 symbols after its lock. `test_pwr_top.py::test_idle_stops_every_clock_and_relocks` compares 9,214 symbols per polarization through a lock, an idle period that leaves LOCKED and a new lock at 13,344, so it covers both edges of the flag with idle mode. The unit test `test_timing.py::test_narrowing` checks every step and the return to the acquisition gains. The other tests that run the sequencer into LOCKED (`test_acq_top.py`, `test_carrier_top.py`, `test_dfe_top.py`, `test_idle_top.py` and others) were not run on this change |
| The floating-point chain and the error budget of `make accuracy` have no tracking flag | `floatchain.run` models neither the tracking AGC step nor the narrowing, and `make accuracy` gave the same rows before and after this change |
| The reset values do not acquire: `DFE_CTRL` resets to 0 (every state OFF), `ACQ_SCHED` and `CAR_FE.EN` to 0 and `ACQ_CTRL.SEQ_EN` to 0 (`test_dfe_top.py::test_reset_values_256qam[echo_8]` and `[nonminimum_phase]`, and `test_fe_top.py::test_fd_pull_in_256qam`, expected failures) | The architecture asks that the reset values acquire the target's channels with no host write. No schedule that does has been found (see the estimator row above), so these reset values stay as they were |
| The estimator at 16- and 64-QAM (`test_fe_top.py::test_fe_pull_in_orders`, 16- and 64-QAM at +-1 %, strict expected failures) | QPSK at +-1 % locks at symbol 15,392 with the estimate within 2 words. At 16-QAM the ladder lands within 13 words, but H stays in SAG at an MSE of 267,000 to 311,000 for 10,000 symbols, so SAG never hands off. At 64-QAM the line detector of H fires in CMA about every 4,000 symbols, and each of those restarts clears the word and drops the run, so the last stage is never reached. The ring detector stays the reset choice for these orders |
| The shared carry-save module costs `hd_feq` 18,408 cells (`make synth UNIT=hd_feq`: 465,518 against 447,110 cells on the sources before it, slack +302.8 ps in both) | `hd_feq_tree` now reduces its rows through `hd_csa`, the module that the update lanes use, in place of its own reduction, and each tree's two `hd_csa` instances come to 7,827 cells. The netlist of `hd_feq_lane` with the shared recoder is the same as before in a plain Yosys run. Where the cells come from inside the tree was not found |
| `hd_acq` was not synthesized after the estimator run and the tracking settings | A generic gate-depth count gave 38 levels against 36 before, from the committed registers through the control word into the carrier. The OpenROAD flow was not run on it |
| Two tests are named `test_fd_pull_in_256qam` | The ring detector's case in `test_acq_schedule_top.py` (the CI run of the long-case table above) and the estimator's in `test_fe_top.py`. Both are expected failures |
| `test_dfe_top.py::test_echo_8_symbols_256qam_locks[full]` and its CI run `[ci]` (expected failures) | With the target's settings written by the host, no lock within 30,000 symbols on a -1 dB echo 8 symbols late: the sequencer is in CMA after two restarts |
| The guard trips in normal HARD tracking and after a short surge (`test_dfe_top.py::test_guard_trip_in_locked` and `test_guard_trip_256qam_in_locked`, expected failures) | After a 400-symbol surge of +4 dB at 16-QAM the guard trips again at every return to ARMED and lock is lost on the MSE. At 256-QAM it trips in normal tracking even at `WIN` 10 and `TRIP` 8, as the guard study of the decision-feedback page predicts, because the clamp count does not separate error propagation from normal operation. Reacquisition after a held guard took 29,747 symbols and three restarts, against 9,248 for the first lock |
| Lock lost at 4096-QAM with HARD feedback (`test_dfe_top.py::test_order_switch_with_feedback[up_and_down]` and `[round_trip]`, expected failures) | Both polarizations lose lock on the MSE 3,200 and 4,200 symbols after the transmitter switches to 4096-QAM behind a -14 dB echo at 42 dB, in the RTL and the model alike. The tests commit only the order and the thresholds and keep the QPSK front-end loop settings, with which the chain reaches only 27.5 to 33.6 dB at 4096-QAM. The bit-true model run on the recorded input samples with the front-end tracking values committed with the order holds lock to the end, with H 0.2 dB inside the threshold. The feedback taps were never in place in these runs (`|b[5]|` 0.006), because the linear equalizer takes the echo while the section is OFF, so an order switch with the feedback taps in place is not shown |
| The nonminimum-phase hand-over of design review D1 is not built | The float chain has not shown a schedule that passes with it. The nonminimum-phase echo ends the float blind schedule at 9.0 dB |
| `test_accuracy_top.py::test_small_1024_mer` (expected failure) | With every beat bit-exact, the MER against the transmitted symbols is 33.37 dB, 1.5 dB below the 34.87 dB Wiener bound of the 32-tap equalizer on the run, and the test plan allows 1 dB. The case runs with fixed matched taps rather than the Wiener taps, which is a likely part of the gap, not measured |
| The decision judge sees only decisions that disagree with the slicer input | The top-level decision judge holds the errors within 1.25 times the Gaussian symbol error rate at the MER against the transmitted symbols (verification plan, section Decision judge). A fault that moves the slicer input itself, such as a lock on the wrong polarization, lowers that MER with the errors and passes, so the lock windows of the acquisition, idle and power tests keep the fixed rates per order (0.15 at 1024-QAM and 0.5 at 4096-QAM rest on few runs). At 4096-QAM a one-level slip of the outermost levels passed in 4 of 16 model runs of 3,594 symbols, all at an MER of 36.5 to 36.8 dB. A locked stretch shorter than 256 beats is aligned together with the beats before it, locked or not, so a short correct lock right after a misconverged stretch can be judged false |
| The raw DD detector false-locks more often at 4096-QAM with the loop delay of 8 symbols | In the carrier unit's phase-noise case the model gives 40.3/25.1, 40.4/33.9 and 32.5/37.1 dB on three seeds without `DD_WEIGHT`. The case now runs with `DD_WEIGHT` set (40.10/40.05 dB in the RTL) |
| Verilator 5.052 sign-extends a zero-extended function argument | In `function automatic logic signed [31:0] f(input logic [7:0] low); return 32'($signed({1'b0, low})); endfunction`, a call `f(x[7:0])` with `x[7:0] = 8'h80` returns `ffffff80` in a Verilator build and `00000080` with `-fno-inline` and in Icarus Verilog 13. The same expression on a part-select of a wider argument, or outside a function, is right. The RTL therefore extends every narrower or sign-changing argument at the call (`hd_dfe_err` passes `signed'({1'b0, z[7:0]})` into a 9-bit signed argument), and a search of every call with slang's width warnings found no other call that passes a narrower value. Two calls that pass an unsigned value of equal width through a cast (`hd_carrier_fd`, the ring index, and the step of the feedback registers) are left as they are |
| `hd_dfe` was synthesized on the sources before the CMA source moved | `make synth UNIT=hd_dfe` gives 222,211 cells and +58.9 ps with the leak shift fix and the CMA multiply of this release. The CMA source then added the section output to the ports of `hd_dfe`, and the unit was not synthesized again |
| `TAG_FLIGHT` in `dv/tb/hd_cover_regs.sv` is set by hand (46) | `test_srst_in_commit_flight` now reads it and fails when the measured flight of a commit tag is longer, so bins cannot go missing silently, but the number must be raised by hand when the flight grows |
| The sequencer bound proof is close to its time limit on a loaded machine | `hd_acq_bound_prove` took 856 s against its 900 s limit with three proofs at once on a machine at load 17 to 24. With the CMA gears in the sequencer it passed in 447 s (`python3 formal/run.py hd_acq_bound --jobs 2`, its cover task beside it, load 22 to 25) |
| The software reset misses 480 MHz in the integrated synthesis before placement (-671.6 ps, `make synth UNIT=hd_top`) | The datapath reset is `i_rst_n` gated by the software reset flop of `hd_regs`, and before placement one AND gate drives it into nearly every flop of the block (400 fF, 1.3 ns). The flow's timing leaves `i_rst_n` out for this reason, and `syn/report_timing.tcl` now also reports the paths without the software reset flop. Whether the buffer tree of placement closes the path in one cycle is not shown, because the block is not laid out as a whole. A registered copy of the datapath reset per unit would cut the path and is not built |
| Area | The integrated block is 1.86 million cells (`make synth UNIT=hd_top` on the sources at the start of this release, before the narrower lanes and the estimator), of which `hd_adapt` has 719,390 (64 update lanes), `hd_feq` 450,003 and `hd_dfe` 216,238. That is well above the budget of about 1.5 million. The update lanes now use a 17-bit scaled error, a 12-bit regressor and a 26-bit accumulator, which take a lane from 8,893 to 7,049 cells (`make synth UNIT=hd_adapt_lane`), about 118,000 cells over the 64 lanes, and cost 0.01 dB at 4096-QAM in the bit-true model. The frequency estimator adds about 14,000 cells per polarization (`hd_carrier` 142,057 cells against 113,307), against the few thousand of the budget: its two squarers, the block product multiplier and the 40- and 44-bit sums are the largest parts |
| `hd_regs` misses WC setup in layout after two attempts (best -6.8 ps, `make pnr UNIT=hd_regs`, both on earlier sources), and only `hd_out`, `hd_pwr` and `hd_front` pass | The first layout missed by 6.8 ps (-103.7 ps in total) from `i_paddr` into the clear of the saturation counters. With the clear decoded into a flop, the second misses by 27.0 ps (-198.9 ps in total) from `i_paddr` into `o_prdata` and into the shadow write enables, and routes with no DRC and meets hold at both corners. The APB inputs carry 833 ps of input delay, so the address decode has about 1.25 ns. Every register write is now decoded into flops in the setup phase (`make synth UNIT=hd_regs` +115.3 ps), while a read still decodes `i_paddr` in the setup phase, because PRDATA is registered there without a wait state. No third layout was run. The units above 40,000 cells are not laid out, and the whole block, at 1.86 million cells, cannot be laid out on this flow in one piece |
| No gate-level top-level test of `hd_top` (`make gate-top`) | The Verilator build of the small build's netlist (512,958 cells) did not complete. Verilator ran for 15 minutes at 4.8 GB without writing any C++, with the sequential cells of `dv/gate/asap7_seq_cells.v`, and profiler samples after 10 and 14 minutes were almost all in one loop that walks a linked list. An earlier run with the PDK's own sequential cells was in the same loop after 13 minutes. Both runs were stopped. On single units Verilator's module inlining grows about with the square of the cell count (6.8 s on `hd_slicer`, 32,871 cells, and 75.8 s on `hd_dfe`, 112,327 cells), and whether the whole netlist builds, and in what time, is not known |
| The netlist of the large build of `hd_top` (1.86 million cells) has not been simulated | Neither the reset check nor a top-level test was run on it. The reset check passes on the small build's netlist |
| The gate build of `hd_tb` leaves out every probe of internal nets | The stage record, the script steps `SLOT`, `TAG`, `FLIGHT`, `TAGSRST` and `SLOTSRST` (which fail in that build) and the power record are not available, and the assertions inside the RTL, the cover points of `hd_cover*.sv` and the power wrapper `hd_power_tb` do not run on a netlist. The datapath reset is rebuilt from the host bus, and only the RTL run checks the rebuild against the register block |
| The flop and the clock gate of the gate-level test are plain models (`dv/gate/asap7_seq_cells.v`) | Verilator turns the UDP tables of the PDK's sequential models into processes triggered by every input of every instance, which doubled the C++ of the slicer's part of the netlist (52 MB against 27 MB). The reset check in Icarus keeps the PDK's models |
| `.ci/run` cannot finish within 120 minutes on two cores | The run of this release took 254 CPU-minutes (50.2 minutes on eight cores), so two cores need at least 127 minutes. `make test` takes 140 CPU-minutes of it and `make mutants` most of the rest. A run pinned to two cores two releases ago took 78.1 minutes, so it used at most 156 CPU-minutes |
| `make test` is twice the ten minutes aimed at | 20.9 minutes on eight cores and 140 CPU-minutes in all (see the test results above). The acquisition scenarios of `test_acq_top.py` and the 6 Mbaud pull-ins of `test_fe_top.py` and `test_carrier_top.py` take most of it |
| `test_agc_lock_top.py` raises the input level once while locked, not in turns every 400 cycles | The channel model of the testbench has one fade window, so the case raises the level by 0.7 dB for 400 cycles and lowers it again. The hold is checked on 64 `AGC_GAIN` reads in lock and on every beat |
| A symbol whose MER accumulation and window mean both clamp is not reached in a committed test | The monitor section gives one `o_sat` pulse for such a symbol, 5 cycles after `dec_valid`, and one 6 cycles after it for a mean clamp alone. `test_mon_status_top.py` reaches the mean clamp alone and checks the count of `SAT_MER`. The monitor unit testbench expects every pulse 5 cycles after `dec_valid`, and no unit case clamps a mean |
| The carry pipeline of `hd_acq_terms` takes the power `u` on to stage 13, two stages after its last use | The 32 bits of `carry13_r` that carry it drive nothing and are waived in `lint/waivers.vlt` |
| Buffer order proved at depths 4, 8 and 16, not at the shipped 2,048 | The k-induction invariants grow with the depth |
| One mutant waived (M80) | See the mutant results above. It is not proved equivalent |
| `test_regs.py::test_counter_saturation` and `test_top.py::test_long_stall_full` (slow) not completed | Both are slow. `formal/hd_regs_sat.sby` proves saturation of every counter, and the slow test would add only the path through `hd_regs` |
| The row choice of `INIT_AUTO` weighs the bank energies of both outputs | It assumes that each input port carries more of its own polarization. In a model study near a 45 degree rotation one seed of the H case kept V at its second restart and ended unseparated, a seed that the earlier rule handled |
| The error budget of `make accuracy` reads lower at the dense orders than in the earlier release | `python3 scripts/accuracy.py --case QAM` gives 32.95 dB bit-true against 36.58 dB floating point at 4096-QAM (phase jitter 124.6 mrad) and 32.43 dB against 33.89 dB for the small build's 1024-QAM row. The commit before this release's changes gives the same 1024-QAM row. The cause was not looked into. The raw DD detector's false lock with the loop delay of 8 symbols is a likely one, not confirmed |
