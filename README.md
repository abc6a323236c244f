# Alterf-CPR

Alterf-CPR is a dual-polarization carrier frequency and phase recovery engine for coherent optical
receivers, written in SystemVerilog for the ASAP7 PDK at 360 MHz. Each cycle it takes 48 X and 48 Y symbols
from the adaptive equalizer, removes the frequency offset, estimates the laser phase once for both
polarizations with a look-ahead finite-lag Wiener filter, corrects quadrant slips at pilots and hands the
derotated soft symbols and their hard decisions to the demapper a fixed 38 cycles later. Configuration sits
on an APB4 port. The estimator follows Taylor, "Phase Estimation Methods for Optical Coherent Detection Using
Digital Signal Processing", J. Lightwave Technol., 2009.

```
 equalizer                                                                           demapper
 ---------> ingress -> freq -> modrem -> wiener -> unwrap ---------> derot ---------------->
               |        |  ^      |                 ^   ^              ^
               |        |  +-- freq_est (loop update, signal flag) --+ |
               |        +------ symbol delay line ------+--------------+
               +------ pilot slots and sideband travel with the beat ------>
 APB4 -----> regs (shadowed settings, applied at a frame start) ---> every unit
```

The design is described in [Alterf-CPR design](doc/design.rst), the ports and registers in [Alterf-CPR
interface](doc/interface.rst), the tests in [Test plan](doc/test_plan.rst) and the review findings in [Design
review](doc/design_review.rst). Software finds the register map in `sw/include/cpr_regs.h`.

The repository also holds two of the engine's companion blocks, each in its own subtrees: a 2x2 butterfly
equalizer with CMA and DD adaptation (`rtl/eq/`, `dv/eq/`, `doc/eq/`, `syn/eq/`) and an overlap-save
chromatic-dispersion compensator (`rtl/cd/`, `dv/cd/`, `doc/cd/`, `syn/cd/`). They are described in the
sections "Butterfly equalizer" and "Dispersion compensator" below, and the checks of the three blocks run
together.

## Release 1.2

This repository holds release 1.2 and three changes made since. The equalizer's step is normalized by the
window's input power, with `STEP` resetting to 0x0200_0404, and the top of every block gates its handshake
and APB outputs with `rst_ni`, so that the assertion of the reset reaches the ports in step with the clock.
The engine's filter forms the multiply-adds of its late lanes over two stages, and the compensator's
multiply holds its active bank once per polarization, both to meet the clock with the same latency and
values. Apart from these, it holds the carrier recovery engine as released in 1.0, the butterfly equalizer as
released in 1.1 and the first release of the dispersion compensator. The engine's `ID` register reads
0x4350_5210 (revision 1.0 of the engine), the equalizer's 0x4551_5510 (revision 1.0 of the equalizer) and the
compensator's 0x4344_4310 (revision 1.0 of the compensator). The fields of each are described in the
interface documents. Each block's section says which figures were measured on the current RTL and which come
from an earlier release run, and the CI run below is on the current RTL. It does not include:

- a layout of a full build, which is synthesized and timed only (the specification leaves the full width to
  synthesis and routes a reduced build of each block: 12 lanes of the engine and the equalizer, N = 32 of the
  compensator)
- gate-level simulation with delays, because the netlists are simulated with cell models that have none
- the last companion block, a Gardner timing-recovery loop, which is planned
- fixes for the known issues listed at the end of each block's section

## Features

- 48 X and 48 Y symbols a cycle, 8-bit I and Q, valid and ready on both streams, fixed latency of 38 cycles,
  with gaps tagged near or far and a two-entry output buffer that stops the pipeline only when full.
- QPSK and 16QAM (inner and outer rings used for the estimate, Gray slicer per axis). Symbol settings switch
  exactly at the frame-start lane and estimator settings at the next beat.
- A frequency loop with a fourth-power differential estimator per beat and a signal threshold. Its updates
  are applied 18 accepted beats later, the gain runs from 2^-5 to 2^-12, and Δ is held modulo a quarter turn
  per symbol.
- A joint-polarization finite-lag Wiener filter with a run-time lag of 0 to 16 and look-ahead across near
  gaps. It uses Brent-Kung scans with β^(2^s) weights and one single-cycle beat loop, takes a 20-bit
  coefficient table from registers, carries six guard bits and stays within one output LSB of the direct form
  in the 48-lane build.
- A pipelined CORDIC root with the cycle count carried across lanes, and pilot-aided slip correction with a
  quadrant per polarization and up to three pilots a beat. Each pilot is judged as a common rotation of both
  polarizations or as a rotation of one of them, by the margin of the best pair of separate rotations over
  the best common one.
- Optional differential decoding of the quadrant bits.
- APB4 registers with shadow copies. APPLY switches them in at a frame start (at the next beat while
  unsynchronized), and CANCEL withdraws an APPLY that no beat is tagged with yet.
- RESTART, which clears the estimator state at a beat boundary and loads the applied Δ without stopping
  the stream.
- Monitors with saturating slip and pilot-error counters, the residual pilot error over a programmable window
  (mean squared phase error as a ratio of two sums), Δ readback and signal presence in STATUS.
- A 12-lane build (`cpr_top_layout`) from the same configuration struct.

## Running the checks

`make ci` is the test command. It runs the checks of the first table below and closes with a line
`N passed, M failed`. CI runs it through `.ci/run`, which first installs the Debian and Python packages it
needs. The checks run in six lanes side by side: the proofs, the equalizer's cases with their targets,
coverage and mutants, the same for the engine and for the compensator, the model self-tests, and lint with
the unit testbenches. Each check leaves its log under `build/results/`, and each step its wall and processor
time under `build/results/steps/`. A failing test listed in `dv/known_issues.txt`, `dv/eq/known_issues.txt`
or `dv/cd/known_issues.txt` is reported but does not fail the run.

In a clean clone with an empty HOME, `.ci/run` took 26 minutes (1,547 s in `make ci`) on 8 cores shared with
other runs, within the 60 minutes that CI allows for the three blocks, and ended with 610 passed and 10
failed. The failures are the listed known issues, the engine's one, the equalizer's 12-lane acquisition at 48
LSB per axis and the compensator's eight impulse checks. The proofs' lane was the longest (26 minutes). The
model tests took 19 minutes, 17 of them the equalizer's, the equalizer's lane 18 minutes (cases 10.8, targets
0.9, coverage 4.4 and mutants 1.5 minutes) and the compensator's lane 8 minutes (cases 2.5, targets 0.4,
coverage 4.5 and mutants 0.6 minutes). The peak memory of a step was 3.2 GB.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the engine's full build (`cpr_top`) and 12-lane build (`cpr_top_layout`), on the equalizer's (`cpr_eq_top`, `cpr_eq_top_layout`) and on the compensator's (`cpr_cd_top`, `cpr_cd_top_layout`), with the waivers in `lint/` |
| `make elab` | synthesis reads the six builds and refuses latches, loops, undriven and multiply driven nets |
| `make test` | the three blocks: model self-tests, unit testbenches, every top-level case under the simulator and the target checks (`make eq-test` and `make cd-test` run one block's alone) |
| `make coverage` | the top-level cases of each block under Verilator from a random initial state, with line and branch coverage of `rtl/`, `rtl/eq/` and `rtl/cd/` against 90 percent |
| `make formal` | SymbiYosys proofs of the engine's stream order (on the 12-lane top and a 4-lane skeleton), pilot judgement and ingress slots, of the equalizer's stream order and one update a window, and of the compensator's stream order and bank load, and a simulation of the same harnesses |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, `dv/eq/mutants.tsv` and `dv/cd/mutants.tsv` on copies of the RTL |

The longer flows and a few extra checks are run by hand, outside CI:

| Target | What it runs |
| --- | --- |
| `make test-verilator` | the top-level cases under Verilator, from a random initial state |
| `make synth` | synthesis of the engine's full 48-lane build at the slow corner, area per unit, slack and filter multiplies |
| `make eq-synth` | synthesis of the equalizer's 48-lane build at the slow corner, area per unit, slack and products |
| `make pnr` | synthesis and layout of the engine's 12-lane build at the slow and fast corners, with a check of the flow's reports |
| `make equiv` | equivalence of the engine's 12-lane netlist (by default the synthesized one, `EQUIV_NETLIST` for the routed one) to its RTL |
| `make gls` | seven of the engine's 12-lane cases on the RTL and then on a 12-lane netlist (`GLS_NETLIST`), every flip-flop starting at X |
| `make eq-pnr` | synthesis and layout of the equalizer's 12-lane build at the slow and fast corners, with the same check of the flow's reports |
| `make eq-equiv` | equivalence of the equalizer's 12-lane netlist (by default the one the router starts from, `EQ_EQUIV_NETLIST` for the routed one) to its RTL |
| `make eq-gls` | eight of the equalizer's 12-lane cases on the RTL and then on a 12-lane netlist (`EQ_GLS_NETLIST`), every flip-flop starting at X |
| `make cd-synth` | synthesis of the compensator's full build at the slow corner, area per unit, slack per unit and twiddle products per transform |
| `make cd-pnr` | synthesis and layout of the compensator's layout build (N = 32) at the slow and fast corners, with the same check of the flow's reports |
| `make cd-equiv` | equivalence of the compensator's layout netlist (by default the one the router starts from, `CD_EQUIV_NETLIST` for the routed one) to its RTL |
| `make cd-gls` | seven of the compensator's layout-build cases on the RTL and then on a layout netlist (`CD_GLS_NETLIST`), every flip-flop starting at X |
| `make format-check` | Verible formatting of `rtl/` and `dv/` |

The tools behind each step and their versions are listed in [tools/README.rst](tools/README.rst).

## Measured results

The engine's RTL has changed since release 1.0 in its top, which gates the handshake and APB outputs and the
output beat's flags with `rst_ni`, and in the filter, whose late lanes form their multiply-adds over two
stages with the same latency and values. Every figure below was measured by the make target named in its
row, on the current RTL where the row says so and otherwise in the release run of 1.0 or 1.1. Neither change
alters the function of any beat, so the accuracy figures of those runs stand, and every case of `make test`
reruns in CI.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency | fixed, at most 40 cycles | 38 cycles for every beat (`noise_free_qpsk`) | `make test` |
| QPSK accuracy, Q 9 dB, linewidth × T 0 / 4e-4 / 8e-4 / 1.2e-3 / 1.6e-3 | RTL Q within 0.3 dB of the float64 model | -0.006 / -0.004 / +0.009 / +0.005 / -0.008 dB | `make test` (`target_accuracy_*`) |
| Bursts of 11 or more bit errors | counted alike for RTL and model | equal in every target case (111 and 67 in the slip cases) | `make test` |
| Common slips at Q 9 dB | every slip corrected within P + D symbols | 200 of 200 at the first pilot (P 32, D 16, worst 31 symbols), 100 of 100 (P 64, D 8) | `make test` (`target_slips_*`) |
| Common slips missed at the first pilot, model, 40,000 events a size | under 0.1 percent | 0.070 / 0.010 / 0.083 percent (1, 2, 3 quarter turns) | `make test` (`model/test_model`) |
| Single-polarization offsets, model, 40,000 events a case | by the 2nd pilot at least 95 percent, by the 4th 99.9, other polarization moved at most 2 | 98.8 to 98.9 / 99.98 / at most 1.93 percent | `make test` (`model/test_model`) |
| Single-polarization offsets in the RTL, 12 start cases and 72 mid-stream | the same limits | 84 of 84 by the second pilot, 2 of 84 moved the other polarization (known issue), and the seven `target_pol_*` cases (12 offsets) all met | `make test` (`target_offsets_*`, `target_pol_*`) |
| 16QAM accuracy, BER 2e-2 with a known phase, linewidth × T 0 to 1.6e-3 | RTL Q within 0.3 dB of the float64 model | -0.022 / -0.023 / -0.030 / +0.012 / -0.010 dB | `make test` (`target_qam16_accuracy_*`) |
| Differential QPSK, zero linewidth | BER about twice the coherent BER | ratio 2.003 (limit 2 ± 0.165 from the error counts), 0.74 dB | `make test` (`target_diff_qpsk_ratio`) |
| Frequency loop pull-in, ±0.3 to ±0.98 Rs/8 | within about 40/μ beats | 11 of 11 cases, at most 122 beats at μ = 2^-5 (bound 1,280) and 330 at 2^-7 (bound 5,120) | `make test` (`target_freq_acquire_*`) |
| Filter against the serial direct form, 48 lanes | within one output LSB | at most 0.75 LSB over β up to 255/256, D 0 to 16, noisy, noise-free and constant full-scale input, gaps near and far | `make test` (`model/test_model`, `model/filter_lsb_noise_free`) |
| Standard-cell area, 48 lanes | under 0.45 mm2 | 0.2475 mm2 (filter 0.121), 1.69 million cells, current RTL | `make synth` |
| Filter multiplies | at most 10 per symbol per polarization | 7.08 (680 a beat, 14.17 per lane for both polarizations), current RTL | `make synth` |
| Clock, 48 lanes, slow corner | 360 MHz | met by +30.0 ps with the placement estimate of synthesis, on the late lanes' product stage of the filter. Missed by 185.3 ps with ideal clocks and no buffer repair, in the filter's beat loop (known issue). Current RTL | `make synth` |
| Layout, 12 lanes, WC and BC at 360 MHz | every net routed, no router DRC violation, no negative setup or hold slack | 404,519 cells from synthesis and 455,165 after layout, 0.0638 mm2 at 58.8 percent utilization, current RTL. All 525,995 nets routed with 0 DRC violations. WC setup +280.6 ps and hold +49.9 ps, BC setup +987.8 ps and hold +19.8 ps. The assertion of `rst_ni` reaches the 63 outputs it gates with setup and hold slack of +868.3 and +311.9 ps at WC and +1269.0 and +204.8 ps at BC, and no output is changed by a flip-flop's clear without such a timed path. It took 1.1 min of synthesis and 16.4 min of layout on 3 threads, with a peak of 6.1 GB in detailed routing, on a machine shared with other runs | `make pnr` |
| Equivalence of the routed 12-lane netlist | proved | proved equal to its RTL (the checker's exit 0) in 16 minutes on 4 threads, current RTL, on a machine shared with other runs | `make equiv` (`EQUIV_NETLIST=build/pnr/out/cpr_top_layout.v EQUIV_STAGES=build/pnr/out/stages`) |
| Gate-level simulation, 12 lanes | the model's cases pass on the netlist, control outputs known after reset from X | seven cases (`noise_free_qpsk`, `reset_mid_traffic`, `restart_mid_traffic`, `backpressure_random`, `qam16_basic`, `frame_starts`, `reset_held_transfers`) pass on the RTL and on the routed netlist of the layout above (455,165 cells), current RTL, every flip-flop starting at X. The testbench checks that every control output, the output beat's flags and lane vectors included, is known once reset is released. 16 of 16 checks passed, the netlist runs in 30 s with two at a time | `make gls` (`GLS_NETLIST=build/pnr/out/cpr_top_layout.v`) |
| Mixed use, 30,000 beats a case | bit-exact against the model, no hang (cycle watchdog) | both soak cases pass, each with random backpressure and gaps, settings, APPLY, CANCEL, RESTART, CLEAR, refused accesses and six resets | `make test` (`soak_random_mix_*`) |
| Line and branch coverage of `rtl/`, cover points | 90 percent each, every cover point | 97.4 percent of lines (1,574 of 1,616), 96.2 percent of branches (758 of 788), no exclusions, 32 of 32 cover points, current RTL | `make coverage` |
| Formal proofs | lane order, nothing lost or duplicated, at most one correction per pilot | unbounded: stream order on the 4-lane skeleton, the pilot judgement at 12 and 48 lanes, the ingress slots at 48 lanes and the port rules of the 12-lane top; bounded to 54 cycles on the 12-lane top: each beat delivered exactly once, in order, lanes in place, and within 38 cycles while `out_ready` is high (known issue) | `make formal` |
| Mutants | every deliberate test bug caught, at most two waived | 40 rows: 39 caught, 1 waived as equivalent (`wiener.1.1`, reason in the table). Six of the rows, added for release 1.1, were drawn in parts of the slip corrector (pilot judgement, confirmation, margin test, quadrant update) and of the filter's beat loop (start select, saturation). All 40 were rerun for release 1.1, and the seven rows of the filter on the current RTL | `make mutants` |

Per unit, `make synth` gives the following area and worst slack with ideal clocks and no buffer repair, on
the current RTL. The run took 2.6 minutes on 4 threads with a peak of 6.1 GB, on a machine shared with other
runs.

| Unit | Area (mm2) | Worst slack, ideal clocks |
| --- | --- | --- |
| filter | 0.121 | -185.3 ps (413 endpoints, the beat loop's start select into the loop and its copy, the lag term and the late lanes' products) |
| unwrap | 0.030 | -27.6 ps (6 endpoints, CORDIC stages) |
| modulation removal | 0.023 | -72.1 ps (35 endpoints) |
| final derotation | 0.021 | met |
| symbol delay lines | 0.026 | met |
| frequency derotator | 0.016 | met |
| frequency estimator | 0.009 | +127.9 ps |
| ingress | 0.001 | met |
| registers and monitors | 0.001 | met |

These slacks move by up to about 100 ps between runs of logically similar RTL.

## Layout

The 12-lane build (`cpr_top_layout`) is synthesized as in `make synth`, with no module kept apart, and placed
and routed by the stock OpenROAD flow for ASAP7 with the constraints of `syn/cpr.sdc`, at the slow (WC) and
fast (BC) corners. The flow's settings are in `syn/layout/`. The core is sized for 55 percent utilization
before repair, with a placement density of 0.65. `make pnr` fails unless every net is routed, the router
leaves no DRC violation, and setup and hold are met at both corners at 360 MHz. The constraints false-path
only the release of `rst_ni`, and the check also fails when its assertion misses setup or hold at an output it
gates, or when a flip-flop's clear can change an output that has no timed path from `rst_ni`. It leaves the
routed netlist, its constraints, parasitics and reports in `build/pnr/out`, and the figures in
`build/pnr/out/summary.txt`. The whole 12-lane build is routed in one run. In this build every lane of the
filter is formed in the beat loop's cycle (D_MAX is N - 1), so the late lanes' two stages are timed only in
the 48-lane build of `make synth`.

## Butterfly equalizer

The repository also holds the first companion block, a 2x2 butterfly equalizer with constant-modulus (CMA) and
decision-directed (DD) adaptation. It is usable alone: its own top (`cpr_eq_top`, 48 lanes, and
`cpr_eq_top_layout`, 12 lanes), configuration struct, file list (`rtl/eq/cpr_eq.f`), APB4 registers
(`sw/include/cpr_eq_regs.h`), tests and documents, and it shares only the generic leaf modules of `rtl/`
(reset synchronizer, delay line, output buffer, CORDIC and sine table) with the engine. Each cycle it takes 96
X and 96 Y samples at two samples per symbol and hands 48 X and 48 Y symbols on a fixed 7 cycles later. The
design is described in [Butterfly equalizer design](doc/eq/design.rst), the ports and registers in [Butterfly
equalizer interface](doc/eq/interface.rst), the tests in [Equalizer test plan](doc/eq/test_plan.rst) and the
review findings in [Equalizer design review](doc/eq/design_review.rst).

```
 timing recovery                                                              carrier recovery
 ------------> ingress ----> butterfly FIR (4 x 11 taps) ----> output -------------------->
                  |                 |  subset lanes 6i, 6i+1
                  |                 v
                  |          tracker and error (frequency, beat phase, CMA or DD error)
                  |                 |
                  +--- windows ---> correlator (gradient and window sums) ---> tap bank ---+
                                                                                          |
                  taps, loaded at the acceptance of each beat <---------------------------+
 APB4 -----> registers (settings at window boundaries, tap port, monitors)
```

### Features

- 96 X and 96 Y samples a beat in, 48 X and 48 Y symbols out, 8-bit I and Q, valid and ready on both
  streams, fixed latency of 7 cycles, and a two-entry output buffer that stops the pipeline only when full.
- Four complex filters of 11 taps at half the symbol period in the causal form, with 9 samples of history,
  so that output lane n of beat m is symbol 48m + n - 2. The products use the three-multiply form and are
  summed in carry-save trees.
- CMA, DD and AUTO (CMA for a set number of windows, then DD), QPSK and 16QAM, with CMA radii, DD levels,
  step shifts, leakage and window length of 64 to 1,024 beats from registers. Every recursion advances on
  accepted beats only, so gaps and stalls do not change the output.
- An open-loop carrier tracker on the adaptation subset (a sixth of the lanes): a smoothed differential
  fourth-power frequency estimate over ±Rs/8, a phase accumulator and a per-beat phase θ = arg(-S)/4 per
  polarization, with QPSK partitioning in 16QAM.
- One tap update a window from 24-bit accumulators, its step divided by the window's length and input power,
  applied at a fixed beat (56) of the next window, with rounding, saturation, leakage, freeze, tap reset, a
  loss-of-signal guard, a centre-spike reload when an output dies, Y-row reinitialization by the unitary
  constraint when the outputs correlate at lags -1, 0 or +1, and a turn of the Y row towards the X phase.
- Row centring, which keeps the X and Y outputs on the same symbol for the carrier recovery engine. Each
  window measures the tap-energy centroid of both rows on taps smoothed by a 1 4 6 4 1 kernel, and moves
  both rows, or the Y row alone, by one symbol when the X row is more than 1.5 taps off centre or the rows
  are more than a tap apart. The limits are registers, and both centroids and a count of moves can be read.
- Tap read at any time and tap write while frozen with no update pending, error power, counters of
  degeneracy, loss of signal, reloads, row moves and windows, the frequency estimate and the accepted-beat
  count.

### Measured results

Every figure below was measured on the current RTL, with its normalized step and its reset gates, by the make
target named in its row.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency | fixed, at most 12 cycles | 7 cycles for every beat (`centre_spike_back_to_back`, `gap_stall_same_a`) | `make test` |
| Centre spike, noise-free | output equals the input delayed by two symbols | bit-exact in every lane, back to back and with gaps and backpressure | `make test` (`centre_spike_*`) |
| Accuracy, QPSK and 16QAM | converged output SNR of the RTL within 0.3 dB of the float64 model | RTL minus float64 from -0.02 to -0.21 dB over the 14 cases with an SNR target, the largest in `register_switch_cma_dd_16qam` | `make test` (`eq_targets.py`) |
| CMA acquisition, model, 100 random channels | within 3,840 beats on at least 99 of 100, no degenerate end state | 100 of 100 in the float64 model (median 1,141 and at most 3,392 beats) and 99 of 100 in the bit-true model (median 1,195 beats, the last channel at 4,011), no degenerate end state. No channel ends with the outputs a symbol apart (DGD up to 0.5 symbol). Rows moved 24 times on 22 channels in each model, all before beat 3,840. `cma_acquire_qpsk` and `cma_acquire_16qam` converge in the RTL | `make test` (`test_cma_acquisition`) |
| CMA acquisition across the input range, model, 100 random channels a level | the same at 32 and 48 LSB per axis QPSK | 100 of 100 at both levels in the float64 model, 99 of 100 at 32 and 100 of 100 at 48 LSB in the bit-true model (at most 3,840 beats at 48), no degenerate end state; 0.55 percent of the input samples clip at 48 LSB | `make test` (`test_cma_acquisition_range`) |
| CMA from reset at unity gain, 45 LSB per axis QPSK | the cost mean((\|o\|^2 - R2)^2) / R2^2 of each polarization stays below 0.02 | 0.0041 (X) and 0.0040 (Y) over the last 400 of 2,500 beats in the RTL, bit-exact against the model | `make test` (`cma_unity_gain`) |
| X-Y delay, model, 100 random channels with DGD up to 0.3 symbol and the tracking runs | outputs on the same symbol on all, no row move after convergence | met. No channel ends with the outputs a symbol apart in either model. Rows moved 14 times on 13 channels in the bit-true model and 15 times on 14 channels in the float64 model, all in windows that end by beat 3,648. Aligned pairs end with centroids at most 0.61 tap apart (0.63 in float64), the windows that moved a Y row saw 1.00 to 1.63 taps, and a move changed the moved row's centroid by 1.89 to 2.02 taps. The twelve tracking runs of each model (three channels, CMA and DD, 50 krad/s and still) end on the same symbol without a move | `make test` (`test_row_centring`) |
| X-Y delay, RTL | outputs on the same symbol | 0 symbols in the four `centring_*` cases: a Y row loaded a symbol late is moved back in the first window, an X row two taps off centre moves both rows, a Y row two symbols late is moved to lag 0 and reinitialized, and 0.3 symbol of DGD with half a sample of sampling offset and a 50 krad/s rotation over 8,000 beats makes no move | `make test` (`centring_*`) |
| Polarization rotation of 50 krad/s at 16 GBd | at most 0.5 dB penalty, CMA and DD | at most 0.13 dB in the model (three channels, CMA and DD); 0.05 dB (CMA) and 0.06 dB (DD) in the RTL | `make test` (`pol_rotation_50krad`, `test_targets_model`) |
| DD against CMA, 16QAM, equal step | DD's steady-state SNR above CMA's | +0.72 to +0.87 dB in the bit-true model (three channels); +8.71 dB in the RTL case, whose CMA stretch is shorter | `make test` (`register_switch_cma_dd_16qam`, `test_targets_model`) |
| DD across frequency offset and linewidth | works at ±Rs/8 and linewidth × T up to 1e-4 | DD converges and ends above its CMA start at offsets of -Rs/8, -Rs/16, 0, +Rs/16 and +Rs/8 with linewidth × T 1e-4 (model) | `make test` (`test_targets_model`) |
| X-Y output phase difference, modulo a quarter turn | within 3 degrees | at most 0.28 degrees over 100 channels (bit-true model); 0.04 and -0.10 degrees in the RTL cases | `make test` (`retarder_xy_phase`, `random_unitary_xy_phase`, `test_targets_model`) |
| Mixed use, 30,000 beats | bit-exact against the model, no hang (cycle watchdog) | `soak_mixed` passes with random backpressure, gaps, mode switches with row centring on and off, random centring limits, freeze, tap reads and writes, loss of signal, commands, refused accesses and six resets. Its 2,700 register accesses run while beats stream and complete in the cycle of an accepted beat, in stall cycles and in gap cycles | `make test` |
| Register accesses during traffic | placed by the accepted-beat count | ten cases (`soak_mixed`, `freeze_tap_read_write`, `pending_tap_write_and_reset`, `register_switch_cma_dd_*`, `modulation_switch`, `gap_stall_same_*`, `reset_fall_mid_transfer`) run their accesses while beats stream, bit-exact against the model, and every cover point of an access completing in an accept, stall or gap cycle, at a window's last beat and at a report beat is hit | `make test` |
| Standard-cell area, 48 lanes | under 0.5 mm2 | 0.451 mm2 (FIR 0.246, correlator 0.112, tracker and error 0.050, tap bank 0.038, output 0.003, ingress 0.002, registers 0.0003), 3.24 million cells | `make eq-synth` |
| Clock, 48 lanes, slow corner | 360 MHz | met by +8.0 ps with the placement estimate of synthesis (in the correlator), missed with ideal clocks and no buffer repair by 168.8 ps in the FIR's product stage, 17.5 ps in a θ CORDIC stage of the tracker and 11.2 ps in the correlator (known issue) | `make eq-synth` |
| Layout, 12 lanes, WC and BC at 360 MHz | every net routed, no router DRC violation, no negative setup or hold slack | 1,053,264 cells from synthesis and 1,174,781 after layout, 0.1573 mm2 at 53.4 percent utilization on a die of 547 µm square. All 1,355,888 nets routed with 0 DRC violations. WC setup +156.1 ps and hold +44.4 ps, BC setup +1020.6 ps and hold +19.8 ps. The assertion of `rst_ni` reaches the 36 outputs it gates with setup and hold slack of +1035.5 and +303.4 ps at WC and +1328.2 and +205.4 ps at BC, and no output is changed by a flip-flop's clear without such a timed path. The run took 1.3 min of synthesis and 11.9 min of layout on 7 threads, with a peak of 13.0 GB in detailed routing | `make eq-pnr` |
| Equivalence of the routed 12-lane netlist | proved | not proved on the current RTL (known issue). With the strict rule of the engine's check, and again with the relaxed rule, under which an x of the RTL may take any value in the netlist, the run on 8 threads ended without an answer when its three hours ran out (exit 2), which fails | `make eq-equiv EQ_EQUIV_THREADS=8` (`EQ_EQUIV_NETLIST=build/eq/pnr/out/cpr_eq_top_layout.v EQ_EQUIV_STAGES=build/eq/pnr/out/stages`) |
| Gate-level simulation, 12 lanes | the model's cases pass on the netlist, control outputs known after reset from X | eight cases (`centre_spike_back_to_back`, `reset_mid_traffic`, `reset_under_backpressure`, `gap_stall_same_a`, `register_map`, `cma_acquire_qpsk`, `reset_fall_mid_transfer`, `cma_unity_gain`) pass on the RTL and on the routed netlist of the layout above (1,174,781 cells), every flip-flop starting at X. A monitor bound to the top checks that `in_ready_o`, `out_valid_o`, PREADY, PSLVERR at the end of an access, PRDATA at the end of a read and every lane of a valid output beat are known once reset is released. 20 of 20 checks passed, the netlist was built and run in 131 s with two runs at a time | `make eq-gls` (`EQ_GLS_NETLIST=build/eq/pnr/out/cpr_eq_top_layout.v`) |
| Line and branch coverage of `rtl/eq`, cover points | 90 percent each, every cover point | 98.4 percent of lines (1,571 of 1,597) and 95.0 percent of branches (437 of 460) of `rtl/eq`, no exclusions, 56 of 56 cover points | `make coverage` |
| Formal proofs | stream order with nothing lost or duplicated, one update a window | unbounded: stream order on a skeleton with the real ingress, stall rule and output unit, the port rules of the 12-lane top, and on the tap bank no overlapping pending spans, changes only at report beats, writes and tap resets, at most one adaptation change and at most one row move a window; bounded to 20 cycles on the 12-lane top, which covers reset, the latency, both buffer entries and seven cycles of gaps and stalls: every lane in place, each beat delivered once and in order, latency 7 | `make formal` |
| Mutants | every deliberate test bug caught, at most two waived | 45 rows across the seven units and the centroid unit, five of them in the step's normalization, 44 caught, 1 waived as equivalent (`eq_taps.4.3`, reason in the table) | `make mutants` |

Per unit, `make eq-synth` gives the following area and worst slack with ideal clocks and no buffer repair. The
run took 3.6 minutes on 4 threads and 10.2 GB, on a machine shared with other runs.

| Unit | Area (mm2) | Worst slack, ideal clocks |
| --- | --- | --- |
| FIR | 0.246 | -168.8 ps (643 endpoints, the product stage, from the tap copies) |
| correlator | 0.112 | -11.2 ps (1 endpoint, the degeneracy limit's products) |
| tracker and error | 0.050 | -17.5 ps (1 endpoint, a stage of a θ CORDIC) |
| tap bank | 0.038 | +54.4 ps (the Y row's turn product) |
| output | 0.003 | met |
| ingress | 0.002 | met |
| registers and monitors | 0.0003 | met |

### Layout of the equalizer

The equalizer's 12-lane build (`cpr_eq_top_layout`) goes through the same flow as the engine's. `make eq-pnr`
synthesizes it as a whole, with no module kept apart, and places and routes it with the stock OpenROAD flow
for ASAP7 at the slow (WC) and fast (BC) corners. The constraints are those of `make eq-synth`
(`syn/eq/cpr_eq.sdc`), which give every port a minimum and a maximum delay and false-path only the release of
`rst_ni`, so that its assertion is timed to the outputs it gates. The flow's settings are in
`syn/eq/layout/config.mk`. The core is sized for 50 percent utilization before repair, with a placement
density of 0.60. That is a little below the engine's settings, because the FIR's carry-save trees need more
pins per area. The layout's figures are written by the engine's hook (`syn/layout/final_checks.tcl`) and
judged by the engine's check.

`make eq-pnr` fails unless every net is routed, the router leaves no DRC violation, and setup and hold are met
at both corners at 360 MHz. As in the engine's layout, it also fails when the assertion of `rst_ni` misses
setup or hold at an output it gates, or when a flip-flop's clear can change an output that has no timed path
from `rst_ni`. Its summary (`build/eq/pnr/out/summary.txt`) gives the cells after synthesis and
after layout, the area and utilization, the worst setup and hold slack per corner, the run time and the peak
memory of the flow. When a slack is negative, it also names the worst endpoints and the units that hold
them. The routed netlist, its constraints, parasitics and reports and the stages of the synthesis are left in
`build/eq/pnr/out`.

`make eq-equiv` checks a 12-lane netlist against its RTL, by default the netlist the router starts from. The
routed one is checked with

```
make eq-equiv EQ_EQUIV_NETLIST=build/eq/pnr/out/cpr_eq_top_layout.v EQ_EQUIV_STAGES=build/eq/pnr/out/stages
```

Only a proof passes, and a run that ends without an answer fails. The check uses 4 threads
(`EQ_EQUIV_THREADS`) and stops itself after three hours (`EQ_EQUIV_WALL_S`). As in the engine's check, an x
of the RTL must stay an x in the netlist, unless `EQUIV_GOLDEN_X=dont_care` relaxes that rule so that such an
x may take any value in the netlist.

`make eq-gls` writes eight of the model's cases at 12 lanes (`centre_spike_back_to_back`, `reset_mid_traffic`,
`reset_under_backpressure`, `gap_stall_same_a`, `register_map`, `cma_acquire_qpsk`, `reset_fall_mid_transfer`
and `cma_unity_gain`) and runs them on the
RTL and then on a netlist, by default the one the router starts from (`EQ_GLS_NETLIST` names the routed one).
Every flip-flop of the netlist starts at X, because the cell models have no initial values. A monitor in
`dv/eq/gls/` is bound to the top in both runs. From the first release of reset on, it fails a case when
`in_ready_o`, `out_valid_o` or PREADY is unknown at a clock edge, when PSLVERR is unknown at the end of an
access or PRDATA at the end of a read, or when a lane of a valid output beat is unknown. Every case must also
print the monitor's closing line, so that a run without the monitor fails. The cell models have no delays, so
this checks function and reset behaviour, not timing.

### Known issues of the equalizer

- `make eq-synth` meets 360 MHz with the placement estimate of synthesis by only +8.0 ps, in the correlator
  (the error to the gradient's pair terms), and misses it with ideal clocks and no buffer repair: by 168.8 ps
  at 643 endpoints of the FIR's product stage, by 17.5 ps at one endpoint of a θ CORDIC stage of the tracker
  and by 11.2 ps at one endpoint of the correlator's degeneracy limit. The tap bank meets it by +54.4 ps since
  its step takes one more forming stage. These figures move by up to about 100 ps between runs of logically
  similar RTL (in the previous run the FIR's stage was at -131.6 ps, the CORDIC stage at +49.4 ps and the
  correlator's limit at -29.4 ps, and in the one before the correlator's limit was at -88.0 ps). No attempt
  has been made on the CORDIC stage or the correlator's limit. Two attempts were made on the FIR in an
  earlier release. A tap copy for every lane and a sample copy for every lane and output polarization took
  the FIR from -371 ps to -102 ps in its first whole-design run, and landed. Radix-4 recoding of the samples
  in the copy stage, with the partial products formed by hand, then met the FIR's product stage by +185 ps in
  a whole-design run, but the bounded proof of the 12-lane top no longer finished within its time limit,
  because the recoded products do not fold with the proof's constant taps, and the FIR's placement-estimate
  figure fell from +45.3 to +5.8 ps, so it did not land. The best figure of the landed FIR is therefore
  -102 ps. The routed 12-lane build meets the clock at both corners (`make eq-pnr`).
- Before placement the reset tree is not yet buffered, so the floorplan repair of `make eq-pnr` sees false
  recovery violations on the clears and upsizes gates, as in the engine's layout. The routed result meets
  recovery and removal at both corners. The smallest margin of the layout is the BC hold slack (+19.8 ps).
- The routed 12-lane netlist of the current RTL is not proved equal to its RTL. The strict check
  (`make eq-equiv`) on 8 threads ended without an answer when its three hours ran out (exit 2), with a peak of
  12.4 GB. The guide that synthesis writes from its stages had used up its share of the run after 2.3 hours,
  and the check then started again without it. A second run with the relaxed rule (`EQUIV_GOLDEN_X=dont_care`)
  also ended without an answer after three hours. The tap bank's turn no longer reads a bit past the end of
  its word, so synthesis reports no such read in the reference. The netlist of release 1.1, before the
  normalized and the retimed step, was proved with the relaxed rule in 20 minutes. The eight gate-level cases
  pass on this netlist, which checks its function from X on those cases but is no proof. As in the engine's
  check, the glitch rule is off, so glitches on the clock and reset nets are not checked. Gate-level
  simulation uses cell models without delays.
- `soak_mixed` makes no row move. Its random tap writes do not leave a row far enough off centre, so moves
  meeting the rest of the traffic are covered only by the four `centring_*` cases and the model's tests.
- The acquisition target is met at its limit in the bit-true model of the full build at 32 and 33.5 LSB per
  axis: 99 of 100 channels, where one (seed 65) settles after 4,096 beats at 32 LSB
  (`test_cma_acquisition_range`) and after 4,011 at 33.5 LSB (`test_cma_acquisition`, both `make test`). In
  the 12-lane build the bit-true model acquires 98 of 100 at 48 LSB per axis, 99 at 32 and 45 LSB, and the
  float64 model 99 to 100 (`eq_model/test_acquisition_layout`, listed in `dv/eq/known_issues.txt`). The
  targets are specified for the full build.
- No target covers 16QAM acquisition across the input range. A model probe outside the project's tests, with
  a final SNR of 18 dB as its criterion, found 77 and 73 of 100 random 16QAM channels at 32 and 48 LSB rms
  per axis settled within 3,840 beats, against 86 and 79 with the step factor of 1.75. Most of the others
  settle later, and five or six end with one polarization below 5 dB. `cma_acquire_16qam` converges in the
  RTL.
- The CMA gain grows with `R2` 2^(16 - `TRACK.CMA_SHIFT`) and with an imbalance of the X and Y input powers,
  which "Butterfly equalizer interface" (section "Fields") and "Butterfly equalizer design" (section
  "Update") state. No case or model test runs a larger `R2`, a smaller
  `CMA_SHIFT` or an unequal input power, so those limits come from the design's analysis alone.

## Dispersion compensator

The second companion block is an overlap-save chromatic-dispersion compensator. It sits first in the
subcarrier's chain, after the ADC and the subcarrier split, and removes the bulk dispersion of the fibre,
which is the same for both polarizations. It is usable alone: its own top (`cpr_cd_top`, 96 samples a beat,
and `cpr_cd_top_layout`, 24 samples), configuration struct, file list (`rtl/cd/cpr_cd.f`), APB4 registers
(`sw/include/cpr_cd_regs.h`), tests and documents, and it shares only the generic leaf modules of `rtl/`
(reset synchronizer, output buffer and sine table) with the other blocks. Each cycle it takes 96 X and 96 Y
samples and hands 96 X and 96 Y samples on a fixed 17 cycles later. The design is described in [Dispersion
compensator design](doc/cd/design.rst), the ports and registers in [Dispersion compensator
interface](doc/cd/interface.rst), the tests in [Dispersion compensator test plan](doc/cd/test_plan.rst) and
the review findings in [Dispersion compensator design review](doc/cd/design_review.rst).

```
              +---------+   +--------+   +----------+   +---------+   +--------+
   in beat -->| ingress |-->| FFT    |-->| multiply |-->| IFFT    |-->| output |--> out beat
   96 X, 96 Y | history |   | X and Y|   | by H(k)  |   | 96 kept |   | round, |    96 X, 96 Y
              +----+----+   +--------+   +----^-----+   +---------+   | buffer |
                   |  APPLY tag rides the slot  |                     +--------+
                   +----------------------------+ active bank loaded from the shadow bank
   APB4 --> registers and monitors --> coefficients: shadow bank, chirp generator, APPLY, GENERATE
```

### Features

- 96 X and 96 Y samples a beat in and out, 8-bit I and Q, valid and ready on both streams, fixed latency of
  17 cycles, and a two-entry output buffer that stops the pipeline only when full.
- Overlap-save with N = 128 point transforms and P = 32 samples of history from the previous accepted beat,
  so that the input is filtered by the first 33 taps of the response, which the coefficients centre 16
  samples late. Taps beyond the 33rd wrap within the beat (see the known issues).
- Fully parallel radix-4 transforms with a last radix-2 layer and constant twiddles (204 non-trivial twiddle
  products per transform), a fixed rounding schedule and word widths that hold every value for any 8-bit
  input and any coefficient within range. Only the output saturates, and its saturated parts are counted.
- Active and shadow banks of 128 complex 12-bit coefficients. APPLY copies the shadow bank into the active
  bank at the pipeline slot it tags, beat or bubble, so every beat is filtered by one bank and the load does
  not wait for traffic.
- A chirp generator that writes the dispersion response exp(j 2π (a f^2 + b f)) under a band window with a
  three-bin taper, one bin a cycle, with an exact phase recursion on 32-bit words. The chirp and the band
  edge are registers, and ±5,000 ps/nm at 16 GBd is the specified range.
- Indirect read and write of both banks with auto-increment, range checks on written coefficients, input
  power per polarization over a window of 1 to 1,024 beats, a saturation counter, the accepted-beat count,
  STATUS (busy, pending, started) and PSLVERR for every refused access.
- A layout build (`cpr_cd_top_layout`, N = 32) from the same configuration struct.

### Measured results

Every figure below was measured on the current RTL by the make target named in its row. The RTL changed
after release 1.2 in its top, which gates the handshake and APB outputs with `rst_ni`, and in the multiply,
which holds the active bank once per polarization.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency | fixed, at most 24 cycles | 17 cycles for every beat, checked by the testbench's slot model in every case under every sink | `make cd-test` |
| Reset state | a pure delay of P/2 samples | output equals the input delayed by 16 samples within one LSB, bit-exact against the model (`reset_state_pure_delay`) | `make cd-test` |
| Impulse response in the first and last lane at ±5,000 ps/nm (design review C1) | bit-exact, nothing outside the P + 1 taps | bit-exact against the model in X and Y. Outside the 33 taps the output reaches 3 LSB (first lane) and 4 LSB (last lane) of a 22 LSB peak, the leak of the band-limited chirp that the interface states (known issue) | `make cd-test` (`impulse_*`) |
| Fixed point, input rms 1/8 and 1/4 of full scale, 0 and ±5,000 ps/nm | output error at least 30 dB below the signal | 33.57 to 33.80 dB at 1/8 and 39.46 to 39.81 dB at 1/4 over the ten target cases | `make cd-test` (`target_*`) |
| Penalty, QPSK at Q = 9 dB and 16QAM at BER 2e-2, ±5,000 ps/nm, roll-off 0.1 and 0.2 | BER-derived Q within 0.2 dB of the ideal compensation | -0.019 to +0.029 dB (standard errors 0.004 to 0.014 dB), 1,200 beats a case | `make cd-test` (`target_*`) |
| Gaps and stalls | identical output | three gap and stall patterns of one stimulus give identical output (`gap_stall_same_*`), and backpressure fills the buffer at every phase (`backpressure_every_phase*`, design review C3) | `make cd-test` |
| APPLY with the input idle (design review C4) | PENDING clears after the stated cycles | PENDING read every two cycles falls exactly at the eighth advancing cycle, and the next beat uses the new bank (`apply_input_idle`) | `make cd-test` |
| Mixed use, 30,000 beats | bit-exact against the model, no hang (cycle watchdog) | `soak_mixed` passes with random backpressure and gaps, 211 APPLY, 80 GENERATE, direct bank writes and reads, 177 refused accesses and six resets, its accesses completing in accept, stall and gap cycles | `make cd-test` |
| Standard-cell area, full build | under 0.3 mm2 | 0.185 mm2 (spectral multiply 0.067, inverse transforms 0.029 each, forward transforms 0.023 each, output 0.006, registers 0.004, ingress 0.002, coefficients 0.002), 1.28 million cells and 142,482 flip-flops | `make cd-synth` |
| Twiddle products | counted per transform | 204 non-trivial products in each of the four transforms, 52 of them multiples of exp(jπ/4), counted in the word-level design | `make cd-synth` |
| Clock, full build, slow corner | 360 MHz | met in both views: by +125.0 ps with the placement estimate of synthesis, and by +17.3 ps with ideal clocks and no buffer repair, on the multiply's product stage | `make cd-synth` |
| Layout, N = 32, WC and BC at 360 MHz | every net routed, no router DRC violation, no negative setup or hold slack | 224,274 cells from synthesis and 255,111 after layout, 0.0352 mm2 at 54.0 percent utilization on a die of 259.6 µm square. All 308,981 nets routed with 0 DRC violations. WC setup +318.9 ps and hold +61.2 ps, BC setup +1060.7 ps and hold +21.3 ps. The assertion of `rst_ni` reaches the 36 outputs it gates with setup and hold slack of +905.9 and +200.8 ps at WC and +1293.8 and +153.0 ps at BC, and no output is changed by a flip-flop's clear without such a timed path. The run took 0.5 min of synthesis and 10.1 min of layout on 3 threads, with a peak of 3.4 GB in detailed routing, on a machine shared with other runs | `make cd-pnr` |
| Equivalence of the routed layout netlist | proved | proved equal to its RTL (the checker's exit 0) with the strict x rule in 3.6 minutes on 3 threads, on a machine shared with other runs | `make cd-equiv` (`CD_EQUIV_NETLIST=build/cd/pnr/out/cpr_cd_top_layout.v CD_EQUIV_STAGES=build/cd/pnr/out/stages`) |
| Gate-level simulation, N = 32 | the model's cases pass on the netlist, control outputs known after reset from X | seven cases (`reset_state_pure_delay`, `reset_mid_traffic`, `reset_under_backpressure`, `register_map`, `apply_with_beat`, `gap_stall_same_a`, `reset_transfers_across_fall`) pass on the RTL and on the routed netlist of the layout above (255,111 cells), every flip-flop starting at X. A monitor bound to the top checks that `in_ready_o`, `out_valid_o`, PREADY, PSLVERR at the end of an access, PRDATA at the end of a read and every sample of a valid output beat are known once reset is released. 18 of 18 checks passed, the netlist runs in 15 s | `make cd-gls` (`CD_GLS_NETLIST=build/cd/pnr/out/cpr_cd_top_layout.v`) |
| Line and branch coverage of `rtl/cd`, cover points | 90 percent each, every cover point | 91.2 percent of lines (487 of 534) and 92.3 percent of branches (181 of 196), no exclusions, 50 of 50 cover points. Most missed lines are the bodies of constant functions (the transforms' index maps and schedule, the multiply's digit tables), which run only at elaboration | `make coverage` |
| Formal proofs | stream order with nothing lost or duplicated, the bank load at the tagged slot | unbounded: stream order, latency and the buffer's stall rule on a skeleton with the real ingress, stall register and output unit and a delay line for the transforms; the reset release, stall and delivery rules at the ports of the layout top; APPLY, PENDING, BUSY, the refusals, the shadow bank held while PENDING and the load at the sixth advancing cycle on the layout top, with APB accesses chosen by the solver (bank contents followed for bins 0, 21 and 31). Bounded to 21 cycles on the layout top, which covers reset, the latency of 13, both buffer entries and three cycles more: beats of constant value pass the real transforms in order and in place | `make formal` |
| Mutants | every deliberate test bug caught, at most two waived | 30 rows across the six units, 18 of them in control logic, 29 caught by the unit testbenches, 1 waived as equivalent (`cd_fft.1.4`, reason in the table) | `make mutants` |

Per unit, `make cd-synth` gives the following area and worst slack. The run took 95 s on 3 threads and
2.4 GB, on a machine shared with other runs.

| Unit | Area (mm2) | Placement estimate | Ideal clocks, no buffer repair |
| --- | --- | --- | --- |
| spectral multiply | 0.067 | not among the paths listed | +17.3 ps (the product stage, from a copy of the active bank) |
| inverse transforms, each | 0.029 | -15.5 ps from the multiply's output register to the module's port, -28.4 ps on the output register to the module's port (see known issues) | +74.4 ps (the first twiddle stage) |
| forward transforms, each | 0.023 | -17.6 ps on the output register to the module's port (see known issues) | +118.8 ps |
| output | 0.006 | not among the paths listed | +447.1 ps |
| registers and monitors | 0.004 | +680.4 ps | +320.2 ps |
| ingress | 0.002 | not among the paths listed | +774.1 ps |
| coefficients | 0.002 | +379.2 ps | +259.0 ps |

The whole build meets the placement estimate by +125.0 ps. The estimate report lists only the latest paths of
each kind, so a unit without a listed path has no figure in that view.

The multiply's first stage registers the radix-4 digits of each spectrum part, and its second stage forms
the partial products from the active bank by hand, which synthesis would otherwise build as multiples that
drive 20 to 50 loads each. The active bank is held once per polarization, so that each bank bit drives the
partial products of one polarization only. The general twiddles of the inverse transforms use three constant
products, with the sum of the data's parts registered in the butterfly stage.

### Layout of the compensator

The compensator's layout build (`cpr_cd_top_layout`, 24 samples a beat, N = 32 and P = 8) goes through the same
flow as the other blocks. `make cd-pnr` synthesizes it as a whole, with no module kept apart, and places and
routes it with the stock OpenROAD flow for ASAP7 at the slow (WC) and fast (BC) corners. The constraints are
those of `make cd-synth` (`syn/cd/cpr_cd.sdc`), which give every port a minimum and a maximum delay and
false-path only the release of `rst_ni`, so that its assertion is timed to the outputs it gates. The flow's
settings are in `syn/cd/layout/config.mk`, with the core sized for 50 percent utilization before repair and a
placement density of 0.60. `make cd-pnr` fails unless every net is routed, the router leaves no DRC violation,
and setup and hold are met at both corners at 360 MHz, and on the same checks of the assertion of `rst_ni` as
the other blocks' layouts. Its summary and the routed netlist, constraints, parasitics, reports and synthesis stages are left in
`build/cd/pnr/out`.

`make cd-equiv` checks a layout netlist against its RTL, by default the netlist the router starts from. The
routed one is checked with

```
make cd-equiv CD_EQUIV_NETLIST=build/cd/pnr/out/cpr_cd_top_layout.v CD_EQUIV_STAGES=build/cd/pnr/out/stages
```

Only a proof passes, and a run that ends without an answer fails. `make cd-gls` writes seven of the model's
cases for the layout build and runs them on the RTL and then on a netlist (`CD_GLS_NETLIST` names the routed
one), every flip-flop of the netlist starting at X, with the monitor of `dv/cd/gls/` bound to the top.

### Known issues of the compensator

- The response of the generated bank does not fit inside P + 1 taps at the range edges. A band-limited chirp
  rings beyond its group-delay span, and at ±5,000 ps/nm 1.55 percent of the response's energy (E = 39)
  lies beyond tap 32, which wraps onto earlier samples of the same beat. In the impulse cases the output
  outside the 33 taps reaches 3 LSB for an impulse in the first lane and 4 LSB in the last lane, against the
  1 LSB of rounding that a response inside the taps would leave, so the eight `cd_model/impulse_*/*_taps`
  checks fail (listed in `dv/cd/known_issues.txt`). Tapers of 3 to 11 bins leave 1.3 to 1.5 percent, and a
  response cut to 33 taps raises the error against the ideal compensation from -36 to -27 dB. The penalty
  cases, which count the leak, stay within 0.03 dB of the ideal compensation.
- In the placement estimate of `make cd-synth`, the module sections of the transforms list -15.5 ps and
  -28.4 ps (inverse) and -17.6 ps (forward) on paths between a register and the module's port, judged
  against the port budget that synthesis gives a module built apart. At the top these registers feed the
  output unit's rounding stage and the transforms' first registers directly, and the whole build meets the
  estimate by +125.0 ps.
- With ideal clocks and no buffer repair, the multiply's product stage meets 360 MHz by only 17.3 ps. Its
  latest paths start at a copy of the active bank, which drives about 50 loads without buffers in this
  view, and end in a carry chain that synthesis sizes by the placement estimate. This view moves by tens of
  ps between runs of logically similar RTL.
- No output comparison sees the Y copy of the active bank directly, because the read-back shows the X copy.
  A fault in its low bits can leave the Y output unchanged for many beats (in a model of the multiply, 47
  percent of single stuck-at faults of the copy did for 64 beats of one bank), so the assertion that the two
  copies are equal is the check that finds it.
- As in the other blocks' checks, the equivalence check runs with the glitch rule off, so glitches on the
  clock and reset nets are not checked, and gate-level simulation uses cell models without delays.
- The testbench counts a saturated output part as a part at -128 or 127, and a
  refusal that only BUSY or PENDING explains by elimination. The 2^32 wrap of `BEAT_COUNT` is not reached by
  any test, and `SAT_COUNT`'s saturation is reached only in the register unit's testbench, which starts the
  counter near its end.

## Known issues of the engine

- With ideal clocks and no buffer repair, the 48-lane netlist of `make synth` misses 360 MHz in the filter
  (-185.3 ps), modulation removal (-72.1 ps) and the unwrap CORDIC (-27.6 ps). In the filter the latest paths
  run from the beat loop's start select through the loop's multiply-add into the state, its rescaled copy and
  the start selects, which must all settle in one cycle. A bare multiply-add of the filter misses by 100 to
  150 ps in this view, so moving selects out of its way cannot close it. The restructured CORDIC stages met
  with +182 ps when the unit was synthesized alone, and a one-hot form of modulation removal's switch-lane
  select cost more than it saved. The placement estimate of synthesis meets the clock by +30.0 ps, and the
  routed 12-lane build meets it at both corners.
- In `target_offsets_mid_p64/target`, 2 of the 84 single-polarization offsets of the RTL cases (2.4 percent,
  limit 2) move the good polarization for one pilot interval. The rule does this in about 1.9 percent of quarter-turn
  offsets at Q = 9 dB (model, 40,000 events), so the limit is met with little margin and a group of 84 offsets
  cannot tell 1.9 from 2 percent.
- In the 12-lane build the filter exceeds one output LSB of the direct form at β = 255/256 with a constant
  full-scale U (1.55 LSB at U = +2047, D = 0), because its beat loop multiplies the 20-bit table's rounding by
  1/(1 - β^12), about 22, against about 6 at 48 lanes. The model's self-test checks the 48-lane build only.
- Stream order on the 12-lane top is proved to a depth of 54 cycles (bounded model check), not without a bound.
  The unbounded proof did not converge, and beyond 54 cycles the result rests on the unbounded proof of the
  4-lane skeleton and the argument that every unit stage advances under the same enable.
- Before placement the reset tree is not yet buffered, so the floorplan repair of the layout flow sees a false
  recovery violation of about 16 ns and resizes 58,193 gates (+0.1 percent of area). The routed result meets
  recovery. The smallest margin of the layout is the BC hold slack (+19.8 ps).
- The equivalence check runs with the glitch rule of the checker off, because with it on the checker gives no
  answer at the reset synchronizer. The function of the netlist is proved, but glitches on the clock and reset nets
  are not checked. If `make equiv` reaches its own time limit, only the checker's parent process is stopped.
- Gate-level simulation uses the cell models without delays, so it checks function and reset behaviour, not
  timing.
- Under Verilator the flip-flops start from random values, and a flip-flop behind the synchronized reset is
  reset only by a falling edge of that reset or by a clock edge. When the synchronizer's output starts at 0,
  it never falls, so those flip-flops hold random values until the first clock edge, and the reset checks at
  that edge fail (for example `a_pready_low_in_reset`). A reset in silicon acts on its level, and the 4-state
  simulator and gate-level runs see the X to 0 edge, so this is a gap of the 2-state simulation alone. The
  Verilator runs of `make coverage` use seed 1, for which the output starts at 1. With seeds 4, 5, 8, 9, 10
  and 41, `noise_free_qpsk` fails at the first clock edge in this way.
- Two kinds of access are not checked at the top level. The testbench runs register accesses only in idle
  cycles before a beat, so apart from the access held through a reset in `reset_held_transfers`, which
  completes with the first beat after the reset, no access completes in the cycle of an accepted beat (for
  example a CANCEL or CLEAR against the beat it races). The model cannot predict the answer to a CANCEL or shadow write in the
  cycles where an APPLY may be finishing, so the soak cases leave those cycles out.
