Test plan
=========

Every top-level test is a case folder written by the reference model (``dv/model/make_cases.py``) from a
definition in ``dv/tests/cases/``. The testbench (``dv/tb/``) plays the stimulus, models the demapper and
checks every output beat against the model's expected file, bit for bit. Expected values come only from the
model, which is written from ``doc/interface.rst`` and ``doc/design.rst``. Units with intricate arithmetic
also have unit testbenches in ``dv/unit/`` whose vectors are computed from the same documents.

Top-level cases
---------------

===================== ================================================================ ===================
Case                  What it shows                                                    Sink
===================== ================================================================ ===================
noise_free_qpsk       noise-free QPSK leaves error-free and bit-exact, latency fixed   always, latency
random_qpsk_q9        QPSK at Q = 9 dB with phase noise, bit-exact against the model   always
gaps_0_to_4           idle gaps of 0 to 4 cycles around the near limit                 always
gaps_stalled          the same stimulus with stalls inside the gaps, same output       gap_stall
backpressure_random   random ``out_ready``                                             random
wait_valid_sink       a demapper that raises ready only after valid                    wait_valid
reset_mid_traffic     reset with beats in flight, a beat and an APB access in the      always
                      first cycle after reset
all_zero              all-zero input for many beats                                    always
negative_axis_crossing the unwrapped phase crosses the negative real axis between      always
                      lane 47 and lane 0
frame_starts          frame starts in several lanes, a disagreeing one at lane 8       always
                      (pilots at lanes 0, 8 and 40), two in one beat, spacing 64
apply_rules           APPLY while unsynchronized, APPLY without frame start, CANCEL,   always
                      PSLVERR cases, PSTRB
lag_sweep             D of 0, 4 and 16, and β, D and U shift switched at lane 20       always
===================== ================================================================ ===================

Planned
-------

These belong to parts that are not built yet or to targets not yet measured:

* QPSK accuracy at Q = 9 dB over linewidth times symbol time 0 to 1.6e-3, the RTL's BER-derived Q within
  0.3 dB of the float64 model, and bursts of 11 or more bit errors counted alike.
* At least 200 injected common slips at Q = 9 dB, each corrected within one pilot interval plus D symbols.
* X and Y rotated alone by 1, 2 and 3 quadrants, at start and mid-stream, corrected at the second
  consecutive pilot.
* The filter within one output LSB of a serial direct-form filter in double precision, for D from 0 to 16.
* Differential decoding, 16QAM and its mode switches (including a switch from 16QAM to QPSK at lane 1), the
  frequency loop (edge of range from Δ = 0 at 0.98 Rs/8, three gap patterns giving identical output), the
  monitors and the restart control.
* Formal proofs of lane order across gaps and stalls and of at most one correction per pilot interval.
