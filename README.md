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

Results are filled in only from the make targets named beside them.

## Known issues

The list is kept below, one line and a reason each.
