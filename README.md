# Hoima-DEMOD

Hoima-DEMOD is a blind-acquiring QAM demodulator for point-to-point microwave and E-band backhaul.
It takes two polarizations of complex baseband at 480 Msps, recovers timing and carrier, equalizes
with a 2x2 cross-polar butterfly of 64 half-symbol-spaced taps per path and delivers max-log LLRs
for QPSK to 4096-QAM at 6 to 110 Mbaud. It runs on one 480 MHz clock and is written in
SystemVerilog for the ASAP7 flow.

```
 s_axis[p] -> hd_front[p] -> hd_timing --(2 samples/symbol)--> hd_feq --> hd_carrier --> hd_slicer --> hd_out[p] -> m_axis[p]
              DC, IQ, AGC    NCO, Farrow[p],                   2x2 FIR     rotator, FD,   decisions,    elastic buffer,
                             Gardner, PI loop                  4:1 folded  DD PLL         LLRs          AXI4-Stream
                                                                 ^ taps        ^     |        |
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
| Front end | DC removal and AGC with time constants up to 2^21 and 2^18 samples, blind IQ gain and phase correction with override, AGC to an RMS of 2,048 LSB |
| Timing | 32-bit NCO, cubic Farrow interpolator per polarization, Gardner detector over both polarizations, PI loop, sequential reciprocal, 12 to 220 Msps half-symbol output |
| Equalizer | 2x2 butterfly, 64 taps per path (18-bit Q2.15), 64 complex MAC lanes folded four to one, exact sum with one final rounding |
| Adaptation | Whitening with the even-distance rule, CMA 2-2, stop-and-go DD and DD-LMS, step as shift and 4-bit mantissa per mode and for tracking, leakage, tap saturation with counted events, decimation 1 to 64, per-path freeze, one complex update multiplier per bank lane folded four to one |
| Taps | Host access through an indirect window, restart initialization with the reflection of the kept row and automatic row choice in every slot, bank energies from one shared unit |
| Carrier | Rotator after the equalizer, ring-based frequency detector, decision-directed PLL with a loop delay of 6 symbols and a detector weighted by the decision level for pull-in at 256-QAM and above, hand-off between the two, 4,096-step sine table |
| Slicer | Gray-mapped square QAM from 4 to 4,096 points, exact max-log LLRs by index arithmetic on six time-shared lanes, 6-bit LLRs with sign equal to the decision |
| Acquisition | Sequencer IDLE, SETTLE, WHITEN, CMA, SAG, DD, LOCKED, HOLDOFF with symbol timers, MSE and ring dispersion, single-ring, spectral-line and butterfly-determinant detectors, restarts through a centre list with a centre gain measured in the first whitening, loss of lock, bounded restarts with ACQ_FAIL, hold-off and retry |
| Monitor | MER per polarization in 1/256 dB, 4,096-symbol constellation capture at four points, coherent tap snapshot that holds updates for 64 slots |
| Power | Unit and bank clock enables, idle mode that drains the pipelines and then stops every datapath clock including the front end and timing unit, gates that open during reset, trimming of outer banks with restore on MSE, restart and probe |
| Output | 2,048-symbol elastic buffer per polarization, prefetch FIFO, one beat per clock, full 32-bit symbol count, order, lock and gap flags in TUSER |
| Control | APB4 register map with shadow copies committed at a symbol count, interrupts, 38 saturating counters, capture window |
| Builds | Large (two polarizations, 64 taps, 4096-QAM) and small (one polarization, 32 taps, 1024-QAM) from one package |

The register map, ports and reset behaviour are in `doc/interface.rst`. The arithmetic of every
step is in `doc/datapath.rst`, and the test plan is in `doc/verification.rst`.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Verible, Python 3 with NumPy,
SciPy and pytest. `.ci/run` installs the Python packages and runs the test command:

```
make check
```

`make check` runs these targets, which you can also run alone:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds, waivers in `lint/waivers.vlt` |
| `make test` | Unit and top-level tests under pytest (`dv/tests`), bit-exact against the model in `dv/model` |
| `make elab` | Yosys `read_slang` of each build: no latch outside the clock gate, no loop, no undriven or multiply driven net |
| `make mutants` | The one-line mutants of `dv/mutants.tsv`, each applied to a copy and run against its test |

Longer runs have their own targets:

| Target | What it does |
|---|---|
| `make test-slow` | The tests marked slow (long stalls, counter saturation, long adaptation runs) |
| `make formal` | SymbiYosys proofs in `formal/` |
| `make synth UNIT=<module>` | OpenROAD flow synthesis and static timing on ASAP7 at the slow corner |
| `make accuracy` | Error budget of the chain, bit-true stages against the floating-point chain |
| `make test-accuracy` | 4096-QAM accuracy target with DD-LMS from a CMA start, 100,000 symbols |
| `make target-acq`, `make target-robust` | Acquisition and robustness targets over 40 seeds on the bit-true model |
| `make power-enable`, `make power-toggle`, `make power-gating` | Power targets from Verilator VCDs |

## Measured results

Every figure below names the target or test that measured it. Nothing here was placed or routed,
and `make pnr` has not been run.

Tests. `make test` runs 477 tests (unit and top level, both builds, random initial state, assertions
on) in about 20 minutes on 8 cores: 472 pass and 5 are expected failures, each with its reason in the test and in the
known issues below. The top-level runs compare every beat bit for bit with the closed-loop model
(equalizer, carrier, slicer, adaptation, sequencer and idle mode stepped one symbol at a time).

Accuracy (`make accuracy`, the error budget in the accuracy section of `doc/datapath.rst`). The
fixed-point stages add less than -62 dB of error against the floating-point chain on the same samples
wherever the loops of the two chains follow the same trajectory:

| Case | MER bit-true | MER floating point |
|---|---|---|
| QPSK, 110 Mbaud, Es/N0 25 dB | 23.39 dB | 23.42 dB |
| QPSK, 28 Mbaud, Es/N0 25 dB | 24.93 dB | 24.92 dB |
| QPSK, 6 Mbaud, Es/N0 25 dB | 25.08 dB | 25.08 dB |
| QPSK, 110 Mbaud, small build | 23.41 dB | 23.44 dB |
| 4096-QAM, 110 Mbaud, Es/N0 42 dB (target 39 dB) | 37.05 dB | 37.16 dB |

The top-level tests check the same bound on their own runs: `test_qpsk_rates` and
`test_every_order` fail when the bit-true MER is more than 1 dB below the floating-point chain on
the same samples.

Acquisition and robustness (`test_acq_top.py`, `test_carrier_top.py`, bit-exact with the model):
the sequencer locks on independent 16-QAM data at 110 Mbaud and at an exactly integer resampling ratio
(60 Mbaud), after PN-reset randomizers of period 63, 255 and 256 once the data turns independent, on
idle and missing tributaries, with a CW tone 10 dB above the data (whitening, then restarts with the
centre gain, judged at a decision error rate of 0.1), and again after a deep fade, with no lock
declared on a misconverged equalizer. H and V carry independent data in every scenario. With the
polarizations rotated by 42 degrees and V sent 6 dB weaker, both outputs first converge on H, the
determinant detector restarts with INIT_KEEP_H and both outputs lock on their own polarization. An
order commit from 64-QAM to QPSK at a count taken from TUSER gives the first QPSK beat at exactly that
count, keeps lock and loses no symbol. With a -6 dB echo 40 symbols late no lock is declared and each
attempt ends in HOLDOFF within the verdict bound. The frequency detector pulls in +1 % and -1 % of
the symbol rate at 110 and 6 Mbaud with the equalizer in CMA and then DD. With `CAR_CTRL.DD_WEIGHT`
set, the DD loop alone pulls in from beyond the raw detector's false lock and reaches 29.98/29.76 dB
at 256-QAM and 30 dB, 35.77/35.78 dB at 1024-QAM and 36 dB, and 41.81/41.78 dB at 4096-QAM and 42 dB
(`test_carrier.py::test_carrier_dd_high_order_pull_in`).

The 40-seed targets ran on the bit-true model:

| Target | Result | Target |
|---|---|---|
| `make target-acq`: 256-QAM, 110 Mbaud, 30 dB, offset up to 1 %, two-ray echoes 1 to 10 symbols at -6 to -1 dB and the nonminimum-phase echo | 0 of 40 seeds lock within 60,000 symbols (missed). Every seed ends in CMA or SAG after 2 to 8 restarts | 38 of 40 |
| `make target-robust`, PN periods 63, 255 and 256, 16-QAM | 0 false locks in 40 seeds each, and every seed locks after the data turns independent | at most 1 false lock per case |
| `make target-robust`, CW tone 10 dB above the data | 36 of 40 seeds judged false at a decision error rate of 1 % (worst 3.8 %), seed 21 without lock (missed) | at most 1 false lock |

The acquisition run was made before `DD_WEIGHT` became a register setting, with the weight always
on. `test_acq_target_top.py` shows seeds 0 and 3 of its setup bit-exact on the RTL over 20,000
symbols, and the scenario tests above show the robustness stimulus on the RTL. The robustness cases
were finished in several runs of the target, each with part of the seeds.

Power, at 16-QAM, Es/N0 30 dB and -20 dB cross-polar coupling, with the figures beside their targets:

| Target | Run | Measured | Target |
|---|---|---|---|
| `make power-toggle` | Flop toggles per symbol in tracking with update decimation 8 against CMA, 110 Mbaud, 20,000 symbols, flat channel (50 of 64 banks trimmed) | 31.3 % | at most 35 % |
| `make power-toggle` | The same on a two-ray channel | 65.1 % (missed) | at most 35 % |
| `make power-enable` | Cycles with datapath enables high at 28 Mbaud, flop-weighted: fixed taps, CMA, tracking | 13.9 %, 20.9 %, 9.5 % | at most 30 % |
| `make power-gating` | Registers of `hd_front`, `hd_timing`, `hd_feq`, `hd_adapt`, `hd_carrier`, `hd_slicer`, `hd_acq` and `hd_mon` that change during three idle periods | none | none |

The toggle counts come from a Verilator VCD of every flop of the elaborated netlist, streamed through
a pipe into a counter (`scripts/vcd_toggles.c`), so no dump is kept. `test_pwr_top.py` covers design
review R2: after the cross banks are trimmed, a rain fade that raises the coupling from -45 to -20 dB
restores every bank within 566 symbols, and the MER returns to within 1 dB with no restart and no loss
of lock. `test_idle_top.py` runs eight idle periods at 110 and 28 Mbaud with every output beat
bit-exact with the model, every unit enable checked against the idle state table in every cycle, and
a hard and a software reset in idle mode.

Synthesis on ASAP7 at the slow corner and 2,083 ps, with `make synth`. The whole large build at the
start of this release's work (before the adaptation engine, sequencer, monitor and frequency
detector) is 1,180,719 cells, 78,866 flops, 332 clock gates and six RAM macros, with 342 ps of slack
on every data path. Paths from the unbuffered reset input show -205 ps before placement. The current
units, each synthesized alone:

| Unit | Cells | Flops | Worst setup slack (ps) |
|---|---|---|---|
| hd_regs | 23,367 | 3,167 | 124 |
| hd_front | 25,210 | 1,696 | 884 (before the DC and AGC widening) |
| hd_timing | 62,545 | 5,148 | 70 |
| hd_carrier | 81,059 | 5,639 | 21 |
| hd_slicer | 42,795 | 3,586 | 197 |
| hd_acq | not counted | about 7,600 | 0.2 |
| hd_adapt_lane (one of 64) | 15,115 | | -147 (from an input port, see known issues) |
| hd_adapt_err | 33,638 | | -34 (from an input port) |
| hd_out | 1,869 and 3 RAM macros | 703 | 358 |

`doc/synthesis.rst` has the worst paths and what was not run.

Formal: `make formal` runs seven SymbiYosys tasks in about 7 minutes. They prove, in every reachable
state, that the sequencer reaches a verdict within its bound at 4-bit timers and every restart limit
while the committed registers change between slots (`formal/hd_acq_bound.sby`, k-induction), that the
elastic buffer keeps order and loses nothing but counted drops at a buffer depth of 4
(`formal/hd_out_order.sby`), that every shared-incrementer counter equals a full-width count that holds
at 2^32 - 1 (`formal/hd_regs_sat.sby`), and that mutants M39 and M42 are equivalent to the error
pipeline (`formal/hd_adapt_err_mut.sby`).

Mutants: `make mutants` applies the 71 one-line mutants of `dv/mutants.tsv`, which are deliberate
test bugs, to copies of the repository. 65 are caught by their tests, five survivors are proved
equivalent (M03, M13 and M30 with eqy, M39 and M42 in SymbiYosys) and M31 is waived with its reason.

## Known issues

| Item | Reason |
|---|---|
| 4096-QAM accuracy target (39 dB at 42 dB Es/N0) not met: `test_top.py::test_4096_accuracy` and `make test-accuracy` (33.4 dB with DD-LMS from CMA) are expected failures | The raw DD carrier detector has a stable false lock near 37 mrad at 4096-QAM. The weighted detector (`CAR_CTRL.DD_WEIGHT`) removes it in the carrier alone (41.8 dB), but kept on it doubles the integrator jitter, so it is meant for pull-in only. With it on for the first 2,000 symbols of the test the model reached 36.7/37.1 dB and was still rising at the end of the run. The test runs with it off |
| `CAR_CTRL.DD_WEIGHT` is switched by the host only | The sequencer does not turn the weight on for pull-in and off for tracking, so the weighted detector is tested at unit level and in the model only |
| Acquisition target (`make target-acq`) not met | See the acquisition results above. In the model, adapted taps at 256-QAM and 30 dB end at an MSE near 20,000 (in units of 2^22 per symbol energy) against 7,200 for fixed matched taps, because CMA's excess error at 256-QAM is large and SAG does not take the eye from there to DD. The frequency detector does not pull in 1 % at 256-QAM and 30 dB (its outer rings are noise-limited). The design review expects the strongest late echoes to be out of reach of a linear equalizer in any case |
| Tone case of `make target-robust` judged false in 36 of 40 seeds | The sequencer restarts with a centre gain of 2 or 3 measured in the first whitening, and the link then locks. The notch leaves an MSE of 2.3 to 2.9 % and decision error rates of 1.4 to 3.8 %, so the 1 % judge cannot tell this noisy correct lock from a misconverged one. The top-level tone test judges at 0.1 and passes |
| Both outputs on V (`test_acq_both_outputs_on_one_polarization[v]`, expected failure) | The determinant detector restarts, but INIT_AUTO compares only the tap energies of row H, which CMA leaves on port H, so row H (carrying V) is kept and the outputs lock swapped. The H case passes |
| Order switch at 4096-QAM (`test_acq_order_switch_in_tracking[4096qam]`, expected failure) | No lock at 4096-QAM: SAG stays at an MSE of 1,300 to 2,900, above `ACQ_MSE_LOSS` 900, and the raw carrier detector's false lock caps the MER at 36.2 dB. The 64-QAM case passes |
| Most top-level tests send the same symbols on H and V | The transmitter model uses one randomizer seed for both polarizations unless a test sets `pn_seed_v`, so a crossed or swapped butterfly does not show in those tests. The acquisition scenarios set their own V seed |
| Two-ray 256-QAM with host-forced WHITEN, CMA, SAG, DD does not open the eye within 60,000 symbols (`test_adapt_top.py::test_echo_256qam_converges`, slow, expected failure) | DD MER 24.3 dB with 30 % symbol errors, the same in the floating-point chain. The short CI version (`test_mode_sequence_bit_exact`) is bit-exact |
| `test_adapt_top.py::test_small_cma_then_dd` expected failure | CMA then DD add 4.6 dB over the spike, short of the 5 dB the test asks, because the loops now settle within the first 300 symbols |
| Frequency detector capture at 1024- and 4096-QAM | In the model a 1 % offset is not pulled in within 60,000 symbols at 42 dB, because only the inner rings stand clear of the noise. The DD weight acts in DD mode only and does not change this |
| Carrier hand-off needs `kf` lowered to 1/128 at least 400 symbols before the switch to DD | Switching with `kf` = 1/8 moved the integrator by up to twice the steady jitter in some runs |
| `ACQ_MSE_LOCK` and `ACQ_MSE_LOSS` reset values suit only QPSK and 16-QAM | They must stay below 2^22/(M - 1) for the order in use, as the interface document states |
| Power toggle target missed on the two-ray channel (`make power-toggle`, 65.1 % against 35 %) | Each trimming pass (42 banks) raises the MSE above `RELEASE_MSE`, so every bank is restored one window later and the banks run in four windows of five. With `RELEASE_MSE` at 0x10000 the trim holds and a run outside the make target gave 39.7 % |
| Trimming is not in the model | `test_pwr_top.py::test_rain_fade_restores_cross_banks` compares beats with the model only up to the first trim |
| Area of the adaptation engine | The 64 update lanes (8,893 cells each) and the bank energy unit (203,508 cells) come to about 773,000 cells, above the block's budget of several hundred thousand. Publishing every bank energy in every slot needs 128 squares per cycle |
| hd_top not synthesized on the integrated RTL; `hd_adapt`, `hd_feq`, `hd_mon`, `hd_pwr` have no figures of their own | Two runs of `make synth UNIT=hd_top` were stopped by the machine's memory limit while eight unit builds ran beside them. The unit run of `hd_adapt` was stopped after 78 minutes |
| Unit slack of `hd_adapt_err` (-39 ps, port to port) | The path from `i_read_count` to `o_read_eps` continues in the block through the eps recoding into `eps_digits_r` of `hd_adapt`, which is not timed in place |
| One equivalent mutant waived (M31) | M31 holds only once the rotator's multiplier pipeline carries real products, so it cannot be proved from an arbitrary power-up state. Its reason is in `dv/mutants.tsv` |
| Buffer order is proved at a depth of 4 only | abc pdr at depth 8 with a 2-entry prefetch did not finish in 40 minutes, nor in 45 minutes with `scorr` first |
| `test_regs.py::test_counter_saturation` and `test_top.py::test_long_stall_full` (slow) not completed | Both are slow. `formal/hd_regs_sat.sby` proves saturation of every counter, and the slow test would add only the path through `hd_regs` |
| A front-end configuration change in mid-stream is not bit-exact between the document, the model and the RTL | The tests keep the front-end configuration fixed within a run |
| `IN_POWER` reports the power at the AGC output | The register name suggests the input power |
| `make test` takes about 20 minutes on 8 cores, twice the ten minutes aimed at | The acquisition scenarios, the idle and rain-fade runs and the scenario stimulus check take five to nine minutes each, and the adaptation unit testbench takes about four minutes to build |
