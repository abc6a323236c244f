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

The design is described in `doc/design.rst`, the ports and registers in `doc/interface.rst`, the tests in
`doc/test_plan.rst` and the review findings in `doc/design_review.rst`. Software finds the register map in
`sw/include/cpr_regs.h`.

## Features

- 48 X and 48 Y symbols a cycle, 8-bit I and Q, valid and ready on both streams, fixed latency of 38 cycles,
  with gaps tagged near or far and a two-entry output buffer that stops the pipeline only when full.
- QPSK and 16QAM (inner and outer rings used for the estimate, Gray slicer per axis), with symbol settings
  switched exactly at the frame-start lane and estimator settings at the next beat.
- Frequency loop: fourth-power differential estimator per beat, updates applied exactly 18 accepted beats
  later, gain 2^-5 to 2^-12, Δ held modulo a quarter turn per symbol, signal threshold.
- Joint-polarization finite-lag Wiener filter with run-time lag 0 to 16, look-ahead across near gaps,
  Brent-Kung scans with β^(2^s) weights and one single-cycle beat loop, coefficients from registers.
- Pipelined CORDIC root, cycle count across lanes, pilot-aided slip correction with per-polarization
  quadrants, up to three pilots a beat.
- Optional differential decoding of the quadrant bits.
- APB4 registers with shadowing, APPLY at a frame start, CANCEL, and APPLY while unsynchronized.
- RESTART, which clears the estimator state at a beat boundary and loads the applied Δ without stopping
  the stream.
- Monitors: saturating slip and pilot-error counters, the residual pilot error over a programmable window
  (mean squared phase error as a ratio of two sums), Δ readback, and signal presence in STATUS.
- A 12-lane build (`cpr_top_layout`) from the same configuration struct.

## Running the checks

`make ci` is the test command. It runs lint, elaboration, the simulation tests, coverage, the formal proofs
and the mutants, and closes with a line `N passed, M failed`. CI runs it through `.ci/run`, which first
installs the Debian and Python packages it needs. It takes about 14 minutes on 8 cores.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full build (`cpr_top`) and the 12-lane build (`cpr_top_layout`), with the waivers in `lint/` |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make test` | model self-test, unit testbenches, every top-level case under the simulator and the target checks |
| `make test-verilator` | the top-level cases under Verilator, from a random initial state |
| `make coverage` | the top-level cases under Verilator from a random initial state, with line and branch coverage of `rtl/` against 90 percent |
| `make formal` | SymbiYosys proofs of stream order and of the pilot judgement, and a simulation of the same harnesses |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` on copies of the RTL |
| `make synth` | synthesis of the full 48-lane build at the slow corner, area per unit, slack and filter multiplies (outside CI) |
| `make format-check` | Verible formatting of `rtl/` and `dv/` (outside CI) |

Each check leaves its log under `build/results/`. A failing test listed in `dv/known_issues.txt` is reported
but does not fail the run. The team tools, their versions and which step each runs are in
[tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency | fixed, at most 40 cycles | 38 cycles for every beat (`noise_free_qpsk`) | `make test` |
| QPSK accuracy, Q 9 dB, linewidth × T 0 / 4e-4 / 8e-4 / 1.2e-3 / 1.6e-3 | RTL Q within 0.3 dB of the float64 model | -0.006 / -0.004 / +0.022 / +0.005 / -0.008 dB | `make test` (`target_accuracy_*`) |
| Bursts of 11 or more bit errors | counted alike for RTL and model | equal in every target case (111 and 67 in the slip cases) | `make test` |
| Common slips at Q 9 dB | every slip corrected within P + D symbols | 200 of 200 (P 32, D 16, worst 31 symbols), 100 of 100 (P 64, D 8, worst 63) | `make test` (`target_slips_*`) |
| 16QAM accuracy, BER 2e-2 with a known phase, linewidth × T 0 to 1.6e-3 | RTL Q within 0.3 dB of the float64 model | -0.022 / -0.023 / -0.030 / +0.013 / -0.004 dB | `make test` (`target_qam16_accuracy_*`) |
| Differential QPSK, zero linewidth | BER about twice the coherent BER | ratio 2.04 (limit 2 ± 0.17 from the error counts), 0.76 dB | `make test` (`target_diff_qpsk_ratio`) |
| Frequency loop pull-in, ±0.3 to ±0.98 Rs/8 | within about 40/μ beats | 11 of 11 cases, at most 122 beats at μ = 2^-5 (bound 1,280) and 330 at 2^-7 (bound 5,120) | `make test` (`target_freq_acquire_*`) |
| Single-polarization offsets of 1, 2, 3 | corrected at the second pilot | 9 of 12 (known issue) | `make test` (`target_pol_*`) |
| Standard-cell area | under 0.45 mm2 | 0.220 mm2 (filter 0.101), 1.52 million cells | `make synth` |
| Filter multiplies | at most 10 per symbol per polarization | 7.06 (678 a beat, 14.1 per lane for both polarizations) | `make synth` |
| Line and branch coverage of `rtl/`, cover points | 90 percent each, every cover point | 97.6 percent of lines, 96.4 percent of branches, no exclusions, 29 of 29 cover points | `make coverage` |
| Formal proofs | lane order, nothing lost or duplicated, at most one correction per pilot | all unbounded proofs pass at 4 lanes (stream) and 12 and 48 lanes (pilot judgement) | `make formal` |
| Mutants | every deliberate test bug caught, at most two waived | 33 of 34 caught, 1 waived as equivalent (`wiener.1.1`, reason in the table) | `make mutants` |
| Clock, slow corner | 360 MHz | +62 ps worst slack with synthesis's placement estimate, -240 ps with ideal clocks and no buffer repair | `make synth` |

The per-unit area of `make synth` in mm2 is: filter 0.101, modulation removal 0.023, unwrap 0.023, final
derotation 0.021, symbol delay lines 0.026, frequency derotator 0.016, frequency estimator 0.009, ingress
0.001, registers and monitors 0.001. A run takes about 3.5 minutes on 8 threads.

## Known issues

- Three of the twelve single-polarization offsets are corrected a pilot or two late, or disturb the other
  polarization for two pilot intervals (`target_pol_start_y1`, `target_pol_start_y3`, `target_pol_mid`). The
  pilot agreement test passes falsely on about 13 percent of pilots for a quarter-turn offset at Q = 9 dB.
- On noise-free input at the largest pole (β = 255/256), the bit-true filter is 2.05 output LSB from the
  double-precision direct form, against a limit of one (`model/filter_lsb_noise_free`). With noise it stays
  within 0.92 LSB.
- With ideal clocks and no buffer repair, the synthesized netlist misses 360 MHz by 240 ps in the
  two-iteration CORDIC stages of the unwrap unit (best of two runs on the current RTL; the filter's beat
  loop missed by 230 ps in the run before). Synthesis's placement estimate meets the clock with 62 ps to
  spare. The layout run that would settle which view holds is not built, and a CORDIC stage of one
  iteration would cost latency that the 40-cycle limit leaves only two cycles for.
- The full top level is not proved formally. The proofs cover a 4-lane stream skeleton and the pilot
  judgement, and the step from the skeleton to the full top is an argument, not a proof.
- The place-and-route run (`make pnr`), equivalence of a routed netlist and gate-level simulation are not
  built.
