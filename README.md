# Hoima-DEMOD

Hoima-DEMOD is a blind-acquiring QAM demodulator for point-to-point microwave and E-band backhaul.
It takes two polarizations of complex baseband at 480 Msps, recovers timing and carrier, equalizes
with a 2x2 cross-polar butterfly of 64 half-symbol-spaced taps per path and delivers max-log LLRs
for QPSK to 4096-QAM at 6 to 110 Mbaud. It runs on one 480 MHz clock and is written in
SystemVerilog for the ASAP7 flow.

```
 s_axis[p] -> hd_front[p] -> hd_timing --(2 samples/symbol)--> hd_feq --> hd_carrier --> hd_slicer --> hd_out[p] -> m_axis[p]
              DC, IQ, AGC    NCO, Farrow[p],                   2x2 FIR     rotator, PLL   decisions,    elastic buffer,
                             Gardner, PI loop                  4:1 folded      ^     |    LLRs          AXI4-Stream
                                                                 ^ taps        +-----+ decisions
                                                               hd_adapt (tap store, restart initialization)
              hd_regs: APB4, shadow registers and commit, interrupts, counters    hd_pwr: clock enables
```

## Features

| Area | What is built |
|---|---|
| Input | Two AXI4-Stream inputs, 14-bit I and Q, one sample per clock |
| Front end | DC removal, blind IQ gain and phase correction with override, digital AGC to an RMS of 2,048 LSB |
| Timing | 32-bit NCO, cubic Farrow interpolator per polarization, Gardner detector over both polarizations, PI loop, 12 to 220 Msps half-symbol output |
| Equalizer | 2x2 butterfly, 64 taps per path (18-bit Q2.15), 64 complex MAC lanes folded four to one, exact sum with one final rounding |
| Taps | Host access through an indirect window, restart initialization with the reflection of the kept row and automatic row choice |
| Carrier | Rotator after the equalizer, decision-directed PLL with a loop delay of 6 symbols, 4,096-step sine table |
| Slicer | Gray-mapped square QAM from 4 to 4,096 points, exact max-log LLRs by index arithmetic, 6-bit LLRs with sign equal to the decision |
| Output | 2,048-symbol elastic buffer per polarization, prefetch FIFO, one beat per clock, full 32-bit symbol count, order, lock and gap flags in TUSER |
| Control | APB4 register map with shadow copies committed at a symbol count, interrupts, one saturating counter per saturation point |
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

Longer runs have their own targets: `make test-slow`, `make formal` and
`make synth UNIT=<module>` (OpenROAD flow, ASAP7, slow corner).

## Measured results

Synthesis and static timing per unit, large build, ASAP7 slow corner (WC), 2,083 ps clock, no
placement, measured with `make synth UNIT=<module>`. The full table and what was not run are in
`doc/synthesis.rst`.

| Unit | Cells | Flops | Worst setup slack (ps) |
|---|---|---|---|
| hd_regs | 19,442 | 2,864 | -96 (port-to-port path, see known issues) |
| hd_front | 25,210 | 1,696 | 884 |
| hd_timing | 69,811 | 6,732 | 187 |
| hd_carrier | 62,856 | 3,988 | 95 |
| hd_slicer | 108,245 | 6,147 | 2 |
| hd_out | 1,869 and 3 RAM macros | 703 | 358 |
| hd_pwr | 72 | 1 | 1,120 |

`make test` (227 tests, about 4 minutes on 8 cores) runs every unit against the bit-true model, and the top-level QPSK, every-order,
backpressure, order-change and reset tests bit-exact against the model of the whole chain, from
random initial state. The QPSK tests (Es/N0 25 dB, a carrier offset of 2 kHz, a root-raised-cosine matched filter loaded
as fixed taps) report these MER figures:

| Case | MER from decisions, H and V | MER of the floating-point chain, H and V |
|---|---|---|
| 110 Mbaud, +200 ppm, large build | 20.9 dB, 21.2 dB | 18.5 dB, 18.6 dB |
| 28 Mbaud, -200 ppm, large build | 21.2 dB, 21.2 dB | 16.2 dB, 16.1 dB |
| 6 Mbaud, +200 ppm, large build | 16.6 dB, 16.5 dB | 11.0 dB, 11.0 dB |
| 110 Mbaud, +200 ppm, small build | 17.8 dB | 11.8 dB |

`make mutants` applies 26 one-line mutants, which are deliberate test bugs, to copies of the
repository: 23 are caught by their tests, two survivors are proved equivalent with eqy and one
is waived with its reason in `dv/mutants.tsv`.

`make formal` proves with SymbiYosys that the elastic buffer keeps order and loses nothing but
counted drops, at a buffer depth of 4 (`formal/hd_out_order.sby`, about 15 minutes). The proof at
depth 8 did not finish within an hour.

## Known issues

| Item | Reason |
|---|---|
| Adaptation modes (whitening, CMA 2-2, stop-and-go, DD-LMS), step sizes, leakage, decimation and per-path freeze of updates | Not built yet. The taps are fixed, loaded by the host or by a restart. The rules fixed for them are in the adaptation section of `doc/datapath.rst` |
| Acquisition sequencer, lock metrics, misconvergence detectors, restarts and loss of lock (hd_acq) | Not built yet. The lock flag in TUSER and `STATUS` is always 0, and the LOCK, LOSS and ACQ_FAIL interrupts are never set |
| Monitor (MER, constellation capture, tap snapshot) | Not built yet. Its registers answer PSLVERR |
| Idle mode and trimming of outer tap banks | Not built yet. `CTRL.IDLE` is stored but every clock enable stays on, because dropping an enable in mid-pipeline loses symbols in flight (the valid chains run ungated) |
| Ring-based frequency detector | Not built yet. `CAR_FD` and `CAR_CTRL.FD_EN` have no effect |
| Acquisition, accuracy, robustness and power targets of the specification | Not measured, because they need the adaptation modes and the sequencer |
| hd_regs misses -96 ps at unit level on `i_slot_count` to `o_commit_arm` | The port is combinational by the interface, so the unit run leaves it only 417 ps. In the block both ends are registers. A registered arm needs an interface change with hd_feq |
| hd_slicer has 2 ps of slack after synthesis | Placement will likely take it. The path starts at the order field of the configuration |
| hd_feq, hd_adapt and hd_top not synthesized | Each run was projected past 30 minutes on this machine. No placement, routing, hold analysis or `make pnr` has been run |
| Formal proof of buffer order at depth 8 undecided | Stopped after an hour. RAM backpressure is covered by simulation only |
| Counter saturation at 2^32-1 (`test_regs.py::test_counter_saturation`) and the 70,000-symbol stall (`test_top.py::test_long_stall_full`) | Marked slow (`make test-slow`). The saturation test failed in an earlier run because the testbench cut its event count to 32 bits. That is fixed, and the test has not been run since |
| Small build decision MER below the large build at the same settings (about 12 dB against 26 dB at 40 dB Es/N0, 110 Mbaud) | Seen in development runs, bit-exact with the model, cause not found |
| The floating-point chain reports a lower MER than the bit-true decisions in the QPSK tests | The two figures are computed on different points of the chain and have not been reconciled, so the accuracy target against the floating-point model is not measured yet |
| Top-level tests do not yet use echoes, phase noise, tones, cross-polar coupling, idle or missing tributaries or PN reset periods | The channel and transmitter models support them. They become relevant with adaptation |
| A front-end configuration change in mid-stream is not bit-exact between the document, the model and the RTL | The tests keep the front-end configuration fixed within a run |
| The `INIT_AUTO` row choice uses the tap energies of the slot before the restart | `INIT_AUTO` must be committed at least two slots before a restart, and a tap written in the last slot is not seen |
| The slicer has one multiplier per LLR and axis, with no time sharing over the four-cycle slot | Area, not function |
| The reciprocal of the timing increment is a fully pipelined divider of about 2,000 flops | A sequential divider would do, because the increment changes rarely |
| `IN_POWER` reports the power at the AGC output | The register name suggests the input power |
| Several registers lack the `_r` suffix, and a few modules (hd_front_mul, hd_timing_recip, hd_clock_gate) have no assertions | Style, found by review |
