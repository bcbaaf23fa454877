# Dobsonfly-EQ

Dobsonfly-EQ is the receive DSP of a 100 Mb/s single-pair automotive Ethernet PHY: full-duplex PAM3 at
66.67 MBd over up to 15 m of unshielded pair. It takes one 10-bit ADC sample and the local transmit symbol per
clock, cancels the local echo, equalizes the far-end signal, recovers its timing through a 7-bit
phase-interpolator code and hands ternary decisions with a valid flag and a link-quality flag to the PCS. It is
written in SystemVerilog for IHP SG13G2 and runs on one 66.67 MHz clock, the symbol clock.

```
             +---------------------------------------------------------------------------+
adc_data --->| front end: offset, - echo, AGC --> FFE 16 taps --> DFE 12 taps + slicer --->|--> rx_symbol, rx_valid
             |        ^        ^   wander  |            |            |   (look-ahead tap 1)  |--> link_ok
tx_symbol -->| echo canceller  |           +-> timing recovery (MM) -+--> pi_code          |--> pi_code
             | 80 taps, transposed <-------------- error bus <------------------------------|
             | sequencer (training, gears, MSE, quality, loss)    APB register bank <------>|<-> APB3, irq
             +---------------------------------------------------------------------------+
```

## Features

- Echo canceller with 80 taps behind a programmable bulk delay, transposed ternary add/subtract, 24-bit
  saturating delayed-LMS coefficients, gear-shifted steps, leakage, freeze, transmit-activity gating, and a
  one-tap shift with chain realignment at every master slip.
- Front end with ADC clip detection, offset loop, echo subtraction, baseline-wander loop in two modes (echo
  residual during training, slicer error while tracking) and a digital AGC with blind and decision-directed
  modes.
- FFE with 16 taps, 10-bit data by 16-bit coefficients, registered multipliers and an anchored main tap.
- DFE with 12 taps, tap 1 by look-ahead over three precomputed candidates, taps 2 to 12 pipelined.
- Timing recovery with a Mueller-Muller detector on the FFE input, a second-order loop, a modular phase
  register, a one-step-per-clock slew limiter, master coarse phase search, dead band, wrap hysteresis and slips.
- Start-up sequencer for both roles through the four training windows, gear schedules, MSE, quality and loss
  detection, retrain without reset, and a four-entry output elastic buffer for master slips.
- APB3 register bank with configuration, status, saturating counters, interrupt, per-loop freeze and force, and
  a coefficient snapshot that never mixes two instants. `include/dfy_regs.h` is the C view of the same map.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | The design (`rtl/dfy.f`), interfaces in `rtl/if/`, bound checkers in `rtl/chk/` (`rtl/chk/dfy_chk.f`) |
| `dv/` | Top-level testbench (`dv/tb/`), unit testbenches (`dv/ec/`, `dv/dfe/`, `dv/tr/`), NumPy reference model (`dv/model/`), proofs (`dv/formal/`), mutants (`dv/mutants/`), channel profiles and their generator (`dv/tests/cases/`, `dv/scripts/`) |
| `doc/` | Interface specification, microarchitecture and unit documents, test plan, design review, known issues |
| `syn/` | Synthesis, timing and layout scripts and constraints |
| `include/` | C register header |

## Running

The checks need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3 with NumPy and SciPy, and
for `make synth` and `make pnr` OpenSTA, OpenROAD-flow-scripts and the IHP SG13G2 PDK in `$PDK_ROOT`.

The test command, which CI runs through `.ci/run`, is:

```
make lint elab formal test coverage mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, with and without checkers |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Unit and top-level tests, with the closing line `N passed, N failed` |
| `make formal` | SymbiYosys proofs (look-ahead DFE, output buffer, slew limiter, register bank) |
| `make coverage` | The tests again on coverage builds: line and branch coverage of `rtl/` and the test plan's cover points |
| `make mutants` | Planted one-line faults (deliberate test bugs) applied to copies, each against its test |
| `make accept` | The acceptance runs of 1e6 symbols and the ERLE runs at mismatched corners, with the list of missed figures |
| `make synth` | Full-size synthesis and static timing at the slow and fast corners |
| `make pnr` | OpenROAD flow on the reduced top (16 echo taps, 8 FFE taps) |

`make accept` is not part of CI. It runs use case 1 on all eight profiles in both roles with 1e6 symbols each,
the slave at +200 and -200 ppm with 1e6 symbols, the 1e6-symbol steady state after a cold start
(`test-top-disturb-long`) and the ERLE runs with the coupling corner 20 % off the programmed one. It takes
about 70 core-minutes, most of it in the 16 use case 1 runs (2 min 40 s each, 1 min of that in the model), so
give it all the cores you have (`make accept JOBS=8`). `make test` keeps a shortened run of each of them: the
same cases with 1e5 symbols (`steady_short-*`, `ppm_short-*`, `loss_none`) and the ERLE runs at the programmed
corner on every profile. Both targets end with a list of the missed figures of every failing test. Measured
with `time` on a shared 8-core machine, a `steady_short` case takes about 45 s (half of it in the model), an
ERLE case 26 s and a `ppm_short` case 15 s, so these sets add about 20 core-minutes to `make test`, and their
one-case-per-role versions about 4 to `make coverage`.

## Measured results

Figures below were measured by the named make target on this repository. Open items are in
`doc/known_issues.rst`. The echo and use case 1 figures were taken with the echo canceller's tail section in
place. Of `make accept` we ran the ERLE runs and one use case 1 case, and the 1e6-symbol `ppm` runs were not
repeated.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Fixed ideal coefficients, 1e5 symbols on two profiles per role: symbol errors | 0 | 0 | `test-top-fixed` |
| Same runs: slicer SNR, RTL minus NumPy model | within 0.5 dB | -0.08 to +0.00 dB (SNR 29.0 to 34.9 dB) | `test-top-fixed` |
| Slave at +200 and -200 ppm, shortened to 1e5 symbols each, timing loop tracking: symbol errors | 0 | 0 (about 25 net wraps each) | `test-top-ppm` |
| Same runs: slicer SNR, lock point against the model's Mueller-Muller prediction | >= 21 dB, 1 code | 33.1 dB, -0.10 and +0.07 codes | `test-top-ppm` |
| ERLE (canceller, tail section and wander correction, whole applied echo), 400 and 20 kHz corners | >= 40 dB | 50.2 and 41.5 dB | `test-top-echo` |
| ERLE at the 150 and 300 kHz corners | >= 40 dB | 44.2 and 51.8 dB | `test-top-corner` |
| Echo taps against the applied response | <= -35 dB | -47.6 and -56.1 dB | `test-top-corner` |
| ERLE, eight profiles in both roles, `EC_TAIL` from the corner | >= 40 dB | 40.6 to 52.5 dB on 12 of 16, 4.3 to 29.3 dB at the 4 and 8 kHz corners (missed) | `test-top-erle` |
| Same runs: taps and tail against the applied echo (model), SciPy Wiener solution | <= -35 dB | -34.6 to -52.8 dB on the same 12 (one missed), Wiener -62.9 to -76.9 dB on all 16 | `test-top-erle` |
| Real corner 20 % above and below the programmed one, eight profiles in both roles: ERLE, taps and tail | >= 40 dB, <= -35 dB | both met on 19 of 32, ERLE 11.9 to 52.5 dB, misses at the 4, 8 and 20 kHz corners and one at -34.99 dB | `make accept` (4 of them also in `test-top-erle`) |
| Use case 1 shortened to 1e5 symbols, eight profiles in both roles: symbol errors, slicer SNR | SER < 1e-5, >= 21 dB | 0 errors and 23.9 to 33.9 dB on 13 of 16, no steady state on three (missed) | `test-top-steady` |
| Same runs: RTL minus model slicer SNR | within 0.5 dB | -0.60 to -4.67 dB (missed on all 13) | `test-top-steady` |
| Use case 1 at 1e6 symbols, `steady-slave-len07_con4` only: symbol error rate, slicer SNR, RTL minus model | < 1e-5, >= 21 dB, within 0.5 dB | 0, 31.2 dB, -1.57 dB (missed) | `make accept` (one case) |
| Slave cold start from random state at -200, 0 and +200 ppm: symbols to `link_ok` | <= 150,000 | 101,904 | `test-top-cold` |
| Steady state after the cold start, 1e5 symbols: errors and slicer SNR | 0, >= 21 dB | 0, 30.9 dB | `test-top-cold` |
| Master cold start: slicer SNR in window 4, code moves per 1e5 symbols | >= 21 dB | 31.3 dB, 0 | `test-top-cold` |
| Link loss after a 20 dB burst, a 1 ms open cable and an echo-path step | <= 2,000 symbols | 546, 681 and 609, retrain without reset | `test-top-disturb` |
| Master slips: symbols lost on a forward slip, placeholders on a backward slip | 0, 1 | 0, 1 | `test-top-slip` |
| Line and branch coverage of `rtl/`, test-plan cover points | 90 %, all | 98.0 %, 96.7 %, all 9 | `make coverage` |
| Cells and flops at full size (IHP SG13G2) | 60k to 90k (plan) | 151,289 cells, 12,081 flops (missed) | `make synth` |
| Worst setup slack, slow corner, 14.88 ns, before placement | >= 0 | +3.41 ns | `make synth` |
| Worst hold slack, fast corner, ideal clocks before clock-tree synthesis | >= 0 after layout | -0.158 ns (layout not run) | `make synth` |

Cells per unit from `make synth`: echo canceller 85,273, FFE 31,507, DFE and slicer 11,474, register bank
7,847, sequencer 7,412, front end 4,007, timing recovery 3,824. `make pnr` runs the stock OpenROAD flow on the
reduced top (16 echo taps, 8 FFE taps) from the same sources and constraints. That top is still about 76k
cells, so it has been taken through floorplan only and no layout has been routed.
