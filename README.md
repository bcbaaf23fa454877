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

- Echo canceller with 80 taps behind a programmable bulk delay, transposed ternary add/subtract on
  coefficients rounded from 24-bit saturating delayed-LMS accumulators, gear-shifted steps, leakage, freeze and
  transmit-activity gating. A one-pole tail section with a register-set pole and an adapted gain continues the
  filter past its last tap for the coupling high-pass. The gain leaks in the low bits of its accumulator, 4096
  times slower than a tap, so leakage can stay on in full-duplex tracking. At a master slip the taps shift by
  one and a correction unit at the output keeps every estimate exact while the taps change only by the shift;
  tracking updates follow the bubbles of forward slips.
- Front end with ADC clip detection, offset loop, echo subtraction, baseline-wander loop in two modes (echo
  residual during training, slicer error while tracking) and a digital AGC with blind and decision-directed
  modes.
- FFE with 16 taps, 10-bit data by 16-bit coefficients, registered multipliers and an anchored main tap.
- DFE with 12 taps, tap 1 by look-ahead over three precomputed candidates, taps 2 to 12 pipelined.
- Power-of-two loop steps of every loop (echo taps, tail gain, FFE, DFE, AGC, offset, wander) rounded to
  nearest with ties away from zero in one shared step scaler, so a zero-mean error gives a zero-mean step at
  every shift.
- Timing recovery with a Mueller-Muller detector on the FFE input, a second-order loop, a modular phase
  register, a one-step-per-clock slew limiter, master coarse phase search, wrap hysteresis and slips. In
  full-duplex tracking both roles hold their frequency and the code follows a reference that moves only when
  the filtered detector error leaves a dead band, at once or after a dwell, so a still far end leaves the
  code still. The slave's reference turns at its held frequency, which each correction nudges. The
  frequency is clipped to a window around the frequency held at a warm start, or around 0 after a
  training failure, which clears the frequency in both roles.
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
for `make synth` and `make pnr` OpenSTA, OpenROAD-flow-scripts and the IHP SG13G2 PDK in `$PDK_ROOT`, and
Icarus Verilog for the gate-level checks of `make pnr`.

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
| `make formal-ec_slip` | Bounded proof of the echo canceller's slip correction, not part of `make formal` (3.5 minutes) |
| `make coverage` | Line and branch coverage of `rtl/` and the test plan's cover points, merged from the runs of `make test` |
| `make mutants` | Planted one-line faults (deliberate test bugs) applied to copies, each against its test |
| `make accept` | The acceptance runs of 1e6 symbols and the ERLE runs at mismatched corners, with the list of missed figures |
| `make synth` | Full-size synthesis and static timing at the slow and fast corners |
| `make pnr` | OpenROAD flow unit by unit, sign-off of each routed unit at both corners, gate-level reset checks, and the datapath test on the flow's synthesized reduced top |
| `make gls` | The gate-level datapath test alone, on the reduced top synthesized with the `make synth` recipe |

`make accept` is not part of CI. It runs use case 1 on all eight profiles in both roles with 1e6 symbols each,
the slave at +200 and -200 ppm with 1e6 symbols, the 1e6-symbol steady state after a cold start
(`test-top-disturb-long`), the master's slow drift over 1e6 symbols, its two net code revolutions each
way, its frequency held over 2e7 symbols on a still round trip and its lock point 10 codes beyond the wrap
over 1e6 symbols (`test-top-drift-long`), the four holdover cases over 1e6 symbols
(`test-top-holdover-long`), the ERLE runs with the coupling corner 20 % off the programmed one and the
disturbance sweep of 36 cases (`test-top-disturb-sweep-full`) and the third seed of the slave's relink after
failed trainings (`relink-acq-s3`). Each use case 1 record is also checked against the model run from the restart defaults (`restart_steady-*`). Without
those checks and the long forms added since, the whole set took 69 minutes with `JOBS=3` on a shared 8-core
machine, and a use case 1 run about 6 minutes. The restart checks of the 1e6-symbol records have not been
timed, and the 2e7-symbol run alone took 55 core-minutes. Give it all the cores you
have (`make accept JOBS=8`). `make test` keeps a shortened run of each of them: the same use case 1 cases
with 1e5 symbols (`steady_short-*`), `ppm_short-*`, `loss_none` and seven cases of the sweep
(`test-top-disturb-sweep`). It checks the restart defaults on one short record per role (`len15_con4`) and
runs the ERLE runs at the programmed corner on the shortest and a longest cable of each role (`len01_con2`
and `len15_con4` for the master, `len01_con2` and `len15_con3` for the slave) and at three mismatched
corners. `make accept` runs the restart checks of all 16 short records and all 48 ERLE runs. The 14 restart
checks and 12 of the 13 ERLE runs that left `make test` took 8.9 and about 16 core-minutes of an idle CI run,
and the 13th (`erle-slave-len10_con3-corner_p20`) 76 core-seconds of a shared one. `relink-acq-s3` took 29
core-seconds in a full `make test` with three jobs on a shared machine, and left to pay for the echo-only line
cases and the longer cover schedule that came with the transmit density, about 12 core-seconds.

Both targets end with a list of the missed figures of every failing test. A test listed in
`doc/known_issues.rst` is reported as known and does not fail the run only when it ended normally and
failed on the checks its entry names and on no other.

Every simulation build is a coverage build, so `make test` runs each test once and `make coverage` only merges
the data those runs left in the build folder. It runs `make test` first when the folder holds no test results.
The counters add about a quarter to the CPU time of a run (`make test-top-force` took 35 s on a build
without them and 43 to 44 s with them, both run side by side). The C++ of each build goes through ccache, whose cache sits
in the build folder and is shared with the mutant copies of `make mutants`.

## Measured results

Figures below were measured on this tree by the named make target. Open items, with the figures of every
failing test, are in `doc/known_issues.rst`. `make accept` has not been run on this tree, so no figure below
comes from a run of 1e6 symbols.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Fixed ideal coefficients, 1e5 symbols on two profiles per role: symbol errors | 0 | 0 | `test-top-fixed` |
| Same runs: slicer SNR, RTL minus NumPy model | within 0.5 dB | -0.01 to +0.00 dB (SNR 29.0 to 34.9 dB) | `test-top-fixed` |
| Use case 1 shortened to 1e5 symbols after the automatic start-up, eight profiles in both roles: symbol errors, slicer SNR | SER < 1e-5, >= 21 dB | 0 errors, 24.5 to 34.4 dB | `test-top-steady` |
| Same runs: RTL minus model slicer SNR, model started from the RTL's snapshot and fed the same ADC samples | within 0.5 dB | -0.08 to -0.00 dB | `test-top-steady` |
| Same records: RTL minus model slicer SNR, model started from the restart defaults on the same ADC samples (`restart_steady_short-*`) | within 0.5 dB | -0.41 to +0.26 dB | `test-top-steady` (`len15_con4`), `make accept` |
| Same records: RTL against the least-squares FFE and DFE optimum on the same samples | (reported) | 0.5 to 5.2 dB below | `test-top-steady` |
| Slave at +200 and -200 ppm, shortened to 1e5 symbols each, timing loop tracking: symbol errors | 0 | 0 | `test-top-ppm` |
| Same runs: slicer SNR, lock point against the model's Mueller-Muller prediction | >= 21 dB, 1 code | 33.1 dB, within 0.1 code | `test-top-ppm` |
| ERLE at the echo subtraction (canceller, tail section and wander correction, whole applied echo), 20 and 400 kHz corners | >= 40 dB | 49.5 and 56.0 dB (42.5 and 50.6 dB on the slicer input) | `test-top-echo` |
| ERLE at the 150 and 300 kHz corners, echo taps against the applied response | >= 40 dB, <= -35 dB | 49.8 and 57.9 dB, -50.2 and -60.4 dB | `test-top-corner` |
| ERLE at the echo subtraction in echo training, eight profiles in both roles, `EC_TAIL` from the corner | >= 40 dB | 46.1 to 58.4 dB (39.2 to 53.1 dB on the slicer input) | `test-top-erle` (two profiles per role), `make accept` |
| Same runs: 80 taps against the applied lags, SciPy Wiener solution against the applied echo | <= -35 dB | -50.2 to -61.7 dB, Wiener -62.9 to -76.9 dB | `test-top-erle`, `make accept` |
| Same runs: taps and tail together against the applied echo (model) | <= -35 dB | -43.7 to -58.3 dB | `test-top-erle`, `make accept` |
| Real corner 20 % above and below the programmed one, four cases: ERLE, taps and tail (model) | >= 40 dB, <= -35 dB | 49.4 to 56.8 dB, -43.5 to -54.7 dB | `test-top-erle` (three), `make accept` (the slave 20 % above) |
| ERLE at the echo subtraction in full-duplex tracking with leakage on, 4 and 400 kHz corners, both roles | >= 40 dB | 27.7 to 48.1 dB (three of four missed, limited by the estimate itself: the model's estimate alone gives 27.7 to 48.2 dB) | `test-top-leak` |
| Same, slave at +200 and -200 ppm on `len05_con2`: ERLE, code steps against the held frequency | >= 40 dB, 0 | 37.7 and 37.8 dB (missed, estimate alone 38.2 dB), 0 steps against the frequency | `test-top-leak` |
| Same six runs: slicer SNR, RTL minus model, tail gain against the model and the drift bound | >= 21 dB, 0.5 dB, as specified | 27.1 to 34.4 dB, -0.07 to -0.01 dB, met | `test-top-leak` |
| Slave cold start from random state at -200, 0 and +200 ppm: symbols to `link_ok` | <= 150,000 | 101,904 to 101,922 | `test-top-cold` |
| Link loss after a 20 dB burst, a 1 ms open cable and an echo-path step, both roles | <= 2,000 symbols | 546 to 681, retrain without reset | `test-top-disturb` |
| Same runs: `link_ok` after the schedule restarts | <= 150,000 symbols | 101,886 to 101,904 | `test-top-disturb` |
| Six cases of the disturbance sweep (burst in window 1 and in tracking, 0.1 ms open cable, both roles): loss, relink | <= 2,000, <= 150,000 symbols | 534 to 665, 101,885 to 101,903 from the schedule start | `test-top-disturb-sweep` |
| Role change after a loss at +/-200 ppm (DR-9): cold start, relink, slicer SNR | as specified, <= 150,000, >= 21 dB | met, 101,903, 31.4 and 31.5 dB | `test-top-role` |
| Forces out of range into every loop: stored value, saturation count, interrupt | as specified | met | `test-top-force` |
| Each reset alone in mid-traffic, every soft-reset error response, an access in the first cycle after each reset | as specified | met | `test-top-reset`, `test-top-regs` |
| Master slips: symbols lost on a forward slip, placeholders on a backward slip | 0, 1 | 0, 1 | `test-top-slip` |
| Master slips 0 to 12 cycles apart in alternating directions and random code walks across the wrap, forced taps and tail gain: echo estimate against the direct form of the shifted taps | exact | 0 wrong, three seeds | `test-top-slip2` |
| Master slips forward, backward and forward within a few cycles (or the mirror) with an echo window write between the last two, from `FORCE_PI` walks on HOLD: echo estimate against the direct form, writes of the value held and writes that change tap 79, g or another tap; the same slips with the echo loop in TRAIN at shift 31 and `EC_LEAK` at interval 1 to 4, shift 14 to 20 | exact, within the changes of tap 79 and g over 160 cycles | 29,944 estimates exact, 18,613 and 27,854 (9,848 leak steps) within the bound, three seeds each | `test-top-slip2` (`slip2_event`, `slip2_leak`) |
| Random code walks of -1, 0 and +1 steps per clock, mostly near the wrap, on forced taps and tail gain in both roles: echo estimate against the direct form of the shifted (master) or forced (slave) taps | exact | 0 wrong in 97,408 estimates with 5,662 master slips, four seeds (797,408 with 59,743 slips in `test-ec-long`) | `test-ec` |
| Alternating master slips 1 to 8 cycles apart with a force between the second and third, on HOLD with every force writing the value the coefficient holds, then in TRAIN with a zero step, leakage and forces that change tap 79, g or other taps: echo estimate against the direct form | exact, within the changes (echo canceller document, Master slips) | 30,351 exact, 40,540 within the bound (largest error 10 SAMPLE, largest bound 30 SAMPLE) | `test-ec` (`ec_slip_event`) |
| Master window 1 and slave HOLDOVER on our echo alone (507 LSB^2, 1 LSB rms noise, echo and wander loops frozen), transmitter stopped for 150, 154 and 158 symbols (slave 154), controls 0, 300 and 400 (slave 350): `TRAIN_FAIL`, `CNT_RETRAIN` and interrupt over 1,500 symbols after the resume | 0, 0, none | 0, 0, none in eight runs | `test-top-quiet` |
| Master window 1 on the same line with zero runs too short to drop `tx_active` (one of 28 at `MSE_CFG.SHIFT` 5, one of 24 at 4, eight of 31 and twelve of 16 at 7), window 1 entered at shift 0 before the echo reaches the average (625 LSB^2 on alternating symbols, shift 1 as the control), and random symbols alone at shifts 4 and 5 with dips of the average below `FAR_END_THRESH` / 2: `TRAIN_FAIL`, `CNT_RETRAIN` and interrupt over 1,500 symbols after the stimulus (4,000 after the hold-off for random symbols alone) | 0, 0, none | 0, 0, none in eight runs | `test-top-quiet` |
| Slave retrain after acquisition timeouts (`SEQ_TIMEOUT_ACQ` = 52) and after a qualification timeout at +100 ppm: blind acquisition after each start, `FREQ` after each failure, `link_ok` after the restarted schedule | MSE decay from the preset, 0, <= 150,000 symbols | met, met, 101,884 to 101,888 | `test-top-relink` |
| Training start after a soft reset that ended in manual mode, and after a manual entry with the other role: echo taps, tail gain and `FREQ` | cleared (cold start) | met | `test-top-start-cold` |
| Master started from IDLE inside a transmit window, then window 1 after a silent gap, and the same after a soft reset: `TRAIN_FAIL`, `CNT_RETRAIN` over 3,000 symbols of window 1 | 0, 0 | 0, 0 in four runs | `test-top-far-start` |
| Full-duplex tracking at gear shifts 12 and 2 to 6: `CNT_SAT_TR` | 0 | 0 | `test-top-fd-sat` |
| Master with the partner's holdover error at its limit (DR-7, DR-27), `len07_con4` and the noisy `len15_con4`: ERLE, slicer SNR, code changes in window 4 | >= 40 dB, >= 21 dB, 0 per 1e5 symbols | 41.9 to 49.4 dB, 28.3 to 31.6 dB, 0 | `test-top-holdover` |
| Master under a 4-code wander of the round trip: sampling phase, ERLE | within the timing document's bound (4.32 codes), >= 40 dB | 3.47 codes, 42.7 dB | `test-top-drift` |
| Master on a still round trip 0.3 code off its code for 2e5 symbols, then the same wander (DR-25): `FREQ` changes, `CNT_SAT_TR`, phase, ERLE | 0, 0, 4.32 codes, >= 40 dB | 0 in 802 reads, 0, 3.51 codes, 42.5 dB | `test-top-drift` |
| Master lock point 10 and 5.9 codes beyond the wrap at the end of window 2 (DR-26, DR-35): code changes in window 4, ERLE | 0, >= 40 dB | 0, 41.9 and 41.4 dB | `test-top-drift` |
| Slave at +200 and -200 ppm, burst after the link, and at -200 ppm under a 20,000-symbol burst in window 1 (DR-28): loss, relink, `FREQ` after the relink against the far end | <= 2,000, <= 150,000 symbols, 0.2 ppm | met, met, 0.96, 2.35 and 57.8 ppm off (missed) | `test-top-disturb`, `test-top-disturb-sweep` |
| Master drifting at 2 ppm across the wrap and back: ERLE 20,000 symbols after each slip | >= 40 dB | 39.6 and 40.4 dB (missed after the forward slip) | `test-top-drift` |
| Gate-level datapath test: netlist of the reduced top (16 echo and 8 FFE taps) against RTL, cycle for cycle | every output equal and known | passed, 3,296 cycles | `make gls` |
| Line and branch coverage of `rtl/`, test-plan cover points | 90 %, all | 98.5 %, 96.7 %, all 175 | `make coverage` |
| Mutants of every unit (deliberate test bugs) | killed, proved equivalent or waived | 30 of 30 (26 killed, M02, M20 and M32 proved equivalent, M10 waived) | `make mutants` |
| `.ci/run` on a clean clone with an empty HOME: wall time on eight cores, CPU time | < 30 min, <= 190 core-minutes | passed, 26.7 min and 177.1 core-minutes (172.2 user, 4.9 system) on an otherwise idle 8-core machine, on this tree before its last document commits (make test 173 passed, 9 known; test runs 101.1 core-minutes) | `.ci/run` |
| Cells and flops at full size (IHP SG13G2) | 60k to 90k (plan) | 136,730 cells, 12,909 flops (missed) | `make synth` |
| Echo canceller cells per tap, tail section included | <= 740 | 842 (missed) | `make synth` |
| Worst setup slack, slow corner, 14.88 ns, before placement | >= 0 | +1.43 ns | `make synth` |
| Worst hold slack, fast corner, ideal clocks before clock-tree synthesis | >= 0 after layout | -0.158 ns before layout, after layout see below | `make synth`, `make pnr` |

Cells per unit from `make synth`: echo canceller 67,382, FFE 31,073, DFE and slicer 11,772, register bank
8,089, sequencer 8,024, timing recovery 5,448, front end 5,016. Only the sequencer's RTL differs from the tree
before the transmit density, which gave 67,052 and 31,124 for the echo canceller and the FFE on the same
machine and tools. Why the mapping of those two units moved was not found.

### Layout

No top the parameters allow comes near the 40,000 cells up to which the requirements ask for a whole layout,
because the tail section, register bank, sequencer, front end and timing recovery do not shrink with the tap
counts. The layout flow's synthesis of the reduced top at 16 echo and 8 FFE taps gives 73,423 cells (`make pnr
PNR_UNITS=top`), and the front end, DFE and slicer, timing recovery, sequencer and register bank alone are
37,807 cells in `make synth`, before the tail section and any echo or FFE tap. `make pnr` therefore lays out
one unit at a time, all from `syn/config.mk` and `syn/constraint.sdc`. Every unit is laid out at full size
except the echo canceller and the FFE. The echo canceller is 67,382 cells whole and is laid out at 4 taps, which keep the full logic of a
tap (chain stage and coefficient bank), the whole tail section and the slip correction at its output. The FFE
is laid out at 8 taps, which keep the full logic of a tap (filter stage and coefficient adaptation). Whole, it
is 30,418 cells in the flow's synthesis, and the first iteration of its detailed routing was on course for more
than half an hour on four cores. The sequencer is laid out with its output buffer and the register bank with
its coefficient window and counters. `make pnr PNR_UNITS=timing_recovery` runs one unit and `PNR_UNITS=top`
only the synthesized reduced top.

Each unit sits in a flat-port wrapper `dfy_pnr_<unit>` in `syn/`, so its interface signals become ports. The
wrappers connect every bus through adapters, one module per interface type (`dfy_pnr_loop_ports`,
`dfy_pnr_err_ports` and so on). An adapter instance takes one modport of its bus and puts that modport's members
on flat ports. In the DFE and slicer wrapper, for example, `dfy_pnr_loop_ports` on `loop_bus.seq` drives mode,
shift and restart from the ports `loop_mode`, `loop_shift` and `loop_restart`, and a second instance on
`loop_bus.regs` drives freeze, force and readback requests and returns `loop_read_data`. An adapter maps one
modport rather than a whole bus because the flow's Yosys front end keeps the hierarchy, and there an interface
port must be connected through a modport. The AGC's proof wrapper in `dv/mutants/flat/` uses the same adapters.
The gate-level testbench cannot, because Icarus Verilog 13 does not take interface ports, so it connects the
routed netlist by port name.

A wrapper port is a net between two units, launched and captured by flops of the neighbouring unit on the
same clock tree. Those flops see the tree's insertion delay just as the unit's own flops do, so the port
delays of the unit layouts are shifted by an insertion delay figure set in `syn/constraint.sdc`. An input is
launched that much later, so its delay grows by the figure, and an output is captured that much later, so its
delay shrinks by it. The chip-level top keeps the delays from the ideal clock edge, and so do the chip's own
ports where they sit in a unit wrapper, because the logic outside the block launches and captures them
from the ideal edge: `adc_data` in the front end, `tx_symbol` in the echo canceller and the sequencer,
`role_master`, `rx_symbol`, `rx_valid` and `link_ok` in the sequencer, `rst_n` and the APB ports and `irq` in
the register bank, and `rst_n` and `timing_pi_code` in the timing recovery. `timing_pi_code` also feeds the
register bank, so its minimum delay stays the wrapper's, the stricter of the two.

A tree's insertion delay at the fast corner is only about half of that at the slow corner (0.78 and 0.43 ns in
the 8-tap FFE after clock-tree synthesis in `make pnr`, 0.42 and 0.19 ns in the front end), so no single figure lies near
both. The maximum delays take the slow corner's figure, 0.65 ns, because their setup checks bind at the slow
corner, and the minimum delays take the fast corner's, 0.35 ns, because their hold checks bind at the fast
corner.

| Port delay | `dfy_top` (`make synth`, reduced top) and chip ports in a wrapper | Other ports of a unit wrapper `dfy_pnr_<unit>` |
|---|---|---|
| Input, maximum | 4.0 ns | 4.65 ns |
| Input, minimum | 0.5 ns | 0.85 ns |
| Output, maximum | 4.0 ns | 3.35 ns |
| Output, minimum | 0.5 ns (`timing_pi_code` 0.15 ns) | 0.15 ns |

Take an input that drives a flop directly in a unit whose tree has 0.35 ns of insertion delay at the fast
corner. Its data can change 0.85 ns after the ideal edge, and the flop's clock arrives at 0.35 ns, so the hold
check sees the same 0.5 ns as a flop at the ideal edge of the top. With delays from the ideal edge, the data
arrived before the clock, and the flow added hold buffers on nearly every path from a port. At the corner where
a check does not bind, the figure is off by about the difference between the corners, which the slack there
(more than 5 ns of setup at the fast corner) absorbs.

A unit is signed off only if the mean clock arrival over its own register clock pins, measured with the
extracted parasitics, lies within 0.30 ns of the figure of each corner. That margin is what the port delays can
absorb, because the 0.5 ns minimum delay is about 0.35 ns above a flop's fastest clock-to-output.

The flow's own synthesis maps with the same ABC recipe as `make synth`, through the flow's canonicalize step
(`syn/synth_map.tcl`). With its own ABC scripts the flow gave about half as many cells again, and the
difference is the ABC script alone. The figures below are for the DFE and slicer wrapper. Only the last row
comes from a make target (`make pnr`). The others are single syntheses of the same wrapper by hand, with the
recipe or flow setting that the row names.

| Synthesis of the DFE and slicer wrapper | Cells |
|---|---|
| `make synth` recipe: default ABC script, hierarchy kept | 11,904 |
| Same, flattened before ABC | 11,809 |
| Same, ABC with the flow's `abc_area.script` | 17,703 |
| Flow as shipped: `abc_speed.script`, Kogge-Stone adders, buffering | 19,795 |
| Flow with ripple adders (`SYNTH_OPERATIONS_ARGS`) | 18,160 |
| Flow with `ABC_AREA=1` | 21,706 |
| Flow with `ABC_AREA=1` and ripple adders | 17,245 |
| Flow mapping with the `make synth` recipe (`make pnr`) | 11,806 |

The liberty corner (typical or slow) and the output load given to ABC changed the count by less than 0.1 %.

The sequencer and the register bank have 1,283 and 1,892 port bits. At the 40 % utilization of the other units
that is about one pin per micrometre of die edge, so they are laid out at 20 % and 15 %, which gives each
port bit about 2 um of edge.

Setup repair in the flow runs without its buffer move (`SETUP_MOVE_SEQUENCE` in `syn/config.mk`). The echo
canceller's layout also runs with a setup margin of 1.0 ns (`SETUP_SLACK_MARGIN`), because hold repair may
then place a delay cell only where the setup slack exceeds the margin by the cell's delay. Without it, hold
repair put its cells at the inputs of the coefficient flops, where the short path from the tap's own
register meets the long ones from the loop and configuration ports, and those cost up to 1.2 ns of setup
after global routing. In the
whole FFE that move chained 30 minimum-size buffers on one net after global routing, and the chain alone
cost 3.4 ns on a path from `loop_mode` into the coefficients.

A routed unit passes when its extracted parasitics give no negative setup or hold slack at the slow and the fast
corner, its mean clock insertion delay is within the margin given above at both corners, the router reports no DRC
violation, no signal net is left without wire, every port but the clock has a separate minimum and a maximum delay
in the final constraints, and its routed netlist, run in Icarus from X with inputs held at zero through reset, has
every control output known at the end of reset and every output known after 500 cycles of random inputs.
`syn/signoff_table.py` prints one row per unit and fails on a missing unit, report or figure and on a sign-off
line it cannot parse. Its hold buffer count is the sum of the flow's hold repair after clock-tree synthesis and
after global routing. The reduced top at 16 and 8 taps is only synthesized by the same flow. Its netlist runs the same check, followed by APB reads of five reset values
from the register map and a write and readback of `IRQ_ENABLE`, and then by the gate-level datapath test, which
must match the RTL cycle for cycle (test plan, gate-level datapath test).

| Unit | Commit | Cells | Area, utilization | Setup slow, fast | Hold slow, fast | DRC, unrouted | Hold buffers | Insertion delay slow, fast (mean) | Reset check | Make target |
|---|---|---|---|---|---|---|---|---|---|---|
| DFE and slicer (12 taps) | a48faac | stopped in detailed routing, no sign-off figure (known issues) | | | | | | | | `make pnr` |
| FFE (8 taps) | 7f32a31 | 18,934 | 234,065 um2, 47.8 % | +0.25, +5.90 ns | +0.32, +0.13 ns | 0, 0 | 946 | 0.63, 0.31 ns | passed | `make pnr` |
| Echo canceller (4 taps) | 5f10296 | 20,216 | 278,773 um2, 55.1 % | +0.88, +6.16 ns | +0.36, +0.10 ns | 0, 0 | 256 | 0.67, 0.33 ns | passed | `make pnr` |
| Front end | 5ce734c | 5,878 | 69,395 um2, 52.1 % | +0.12, +5.82 ns | +0.38, +0.14 ns | 0, 0 | 291 | 0.42, 0.19 ns | passed | `make pnr` |
| Timing recovery | 74c719b | 7,628 | 102,817 um2, 54.9 % | +0.51, +5.98 ns | +0.36, +0.16 ns | 0, 0 | 1,010 | 0.49, 0.22 ns | passed | `make pnr` |
| Start-up sequencer | 55f577f | 10,645 | 139,921 um2, 27.3 % | +0.29, +5.26 ns | +0.29, +0.13 ns | 0, 0 | 93 | 0.55, 0.25 ns | passed | `make pnr` |
| APB register bank | 5ce734c | 15,700 | 220,143 um2, 25.2 % | +1.57, +4.21 ns | +0.46, +0.14 ns | 0, 0 | 2,950 | 0.70, 0.32 ns | passed | `make pnr` |
| Reduced top, synthesized only | 16f7dc1 | 73,423 | | | | | | | passed, register reads as specified, datapath test passed (3,296 cycles) | `make pnr PNR_UNITS=top` |

The echo canceller at 4 taps, the timing recovery, the FFE at 8 taps, the front end, the sequencer and the
register bank are signed off. Each row names the commit whose RTL, wrapper and constraints it ran on. Since
then their RTL and wrappers have changed only in comments, the package only by the echo canceller's rounding
function and its constant, `syn/constraint.sdc` only in comments and `syn/config.mk` only by the settings of
other units. The FFE's wrapper has no chip port, so the chip-port delays leave its constraints as they were.
The DFE and slicer has no sign-off on this tree (known issues). Its earlier sign-off was on older RTL and
port delays and is not listed.
