Test plan
=========

Every top-level test is a case folder written by the reference model (``dv/model/make_cases.py``) from a
definition in ``dv/tests/cases/``. The testbench (``dv/tb/``) plays the stimulus, models the demapper and
checks every output beat against the model's expected file, bit for bit. Expected values come only from the
model, which is written from ``doc/interface.rst`` and ``doc/design.rst``. Units with intricate arithmetic
also have unit testbenches in ``dv/unit/`` whose vectors are computed from the same documents.

Top-level cases
---------------

======================= ==================================================================== ===============
Case                    What it shows                                                        Sink
======================= ==================================================================== ===============
noise_free_qpsk         noise-free QPSK leaves error-free and bit-exact, latency fixed       always, latency
random_qpsk_q9          QPSK at Q = 9 dB with phase noise, bit-exact against the model       always
gaps_0_to_4             idle gaps of 0 to 4 cycles around the near limit                     always
gaps_stalled            the same stimulus with stalls inside the gaps, same output           gap_stall
backpressure_random     random ``out_ready``                                                 random
wait_valid_sink         a demapper that raises ready only after valid                        wait_valid
reset_mid_traffic       reset with beats in flight, a beat and an APB access in the          always
                        first cycle after reset
all_zero                all-zero input for many beats                                        always
negative_axis_crossing  the unwrapped phase crosses the negative real axis between           always
                        lane 47 and lane 0
frame_starts            frame starts in several lanes, a disagreeing one at lane 8           always
                        (pilots at lanes 0, 8 and 40), two in one beat, spacing 64
apply_rules             APPLY while unsynchronized, APPLY without frame start, CANCEL,       always
                        PSLVERR cases, PSTRB
lag_sweep               D of 0, 4 and 16, β, D and U shift switched at lanes 33 and 20       always
diff_qpsk               differential decoding of precoded QPSK                               always
qam16_basic             16QAM, noise-free and at a moderate SNR                              always
mode_switch             QPSK to 16QAM and back at frame starts in lanes 0, 1 and 20,         always
                        with new β, D and U shift at the same frame start
regs_new                reset values, readback, PSTRB and PSLVERR of the 16QAM,              always
                        frequency-loop and signal registers
freq_loop_acquire       loop pull-in from Δ = 0 at 0.6 Rs/8                                  always
freq_loop_edge          offset at 0.98 Rs/8 from Δ = 0 and from a loaded Δ near the edge     always
freq_loop_gaps_a/b/c    one stimulus under three gap patterns, identical expected output     always
freq_loop_backpressure  the same stimulus under random backpressure, same output             random
freq_loop_zero_input    all-zero input for many beats with the loop on: Δ held, no           always
                        slips, output recovers
restart_on_shift_switch RESTART and a U-shift change of 8 up or down on one beat, 3 and      always
                        40 cycles behind the previous beat: the cleared state wins
beta_max_shift_rescale  every ``BETA`` at its largest value, so the state saturates before   always
                        a U-shift increase and after a decrease
soak_random_mix_qpsk    30,000 beats of QPSK frame runs with every setting, APPLY, CANCEL,   random
                        RESTART, CLEAR, refused access and six resets at random points
                        (seed ``soak_qpsk_first``)
soak_random_mix_16qam   the same mix with runs switching between QPSK and 16QAM and the      random
                        slicer settings changed (seed ``soak_16qam_first``)
======================= ==================================================================== ===============

The model refuses to write the four ``freq_loop_gaps``/``backpressure`` cases unless their expected files
are identical, so a pass of all four shows that gaps and stalls do not change the output.

The two soak cases are drawn from a named seed, whose number is the CRC-32 of the name, instead of being
scripted. The model plans frame runs of 60 to 400 beats, each starting in a random lane with spacing 32 or 64,
its own pilot table and, in the 16QAM case, its own modulation, and adds common slips, single-polarization
offsets, second frame-start bits and a few stray ones. Before each beat it may then draw idle cycles (none in
half the beats, 1 or 2, 3 to 8, 9 to 40 or up to 160), register reads, an APPLY of new estimator settings and
DIFF, a CANCEL before or after tagging, a refused shadow write or second APPLY, a write of some byte lanes
only, RESTART (alone or with CLEAR, APPLY or CANCEL), CLEAR, or a new ``MSPE_WINDOW``. The symbol settings in
the shadow registers always describe the frame run whose frame start comes next, and the APPLY of a new run is
written at a random beat between the last frame start of the old run and the first of the new one, after a
CANCEL of any other APPLY still waiting. Six resets fall right after a beat with others in flight, and the
first beat after each goes with one access in the first cycle out of reset, after which every setting is
programmed again. The demapper is random throughout, so the model checks monitor, ``DELTA_NOW`` and ``STATUS``
reads only on the bits that it can predict without knowing the stalls.

The testbench runs register accesses only in the idle cycles before a beat, two cycles each, so a beat that
follows an access is always far and no access completes in the cycle of an accepted beat. The soak does not
cover those two cases.

Each soak case takes about 20 seconds under the simulator, its build included (``make check-one``), and
about 50 seconds under Verilator as ``make verilator-steps`` runs it. Writing both adds about 75 seconds to
``make cases``.

Target checks
-------------

These cases are bit-exact like the others, and in addition ``dv/model/check_targets.py`` measures a target
of the specification on the beats the RTL delivered (``received.txt``). ``make test`` records each as
``top/<case>/target`` and prints its table into the check's log.

============================== ======================================================================================
Case                           Target
============================== ======================================================================================
target_accuracy_lw0 .. lw16    QPSK at Q = 9 dB, linewidth times symbol time 0, 4e-4, 8e-4, 1.2e-3 and 1.6e-3, D 16,
                               8,000 beats: the RTL's BER-derived Q within 0.3 dB of the float64 model, and bursts
                               of 11 or more bit errors equal to the bit-true model's
target_slips_p32               200 common slips of 1, 2 and 3 quarter turns at Q = 9 dB, P 32, D 16: each
                               corrected and flagged within P + D symbols
target_slips_p64               100 more at P 64, D 8
target_pol_start_{x,y}{1,2,3}  X or Y alone offset from the first symbol: corrected at the second pilot, the other
                               polarization never wrong
target_pol_mid                 six single-polarization offsets mid-stream, under the same rule
target_offsets_start_p32_x1    one polarization offset from the first symbol by 1, 2 or 3 quarter turns, X and Y,
.. p64_y3                      at P 32 (D 16) and P 64 (D 8): twelve cases of one offset each
target_offsets_mid_p32, _p64   36 offsets each, X and Y in turn, 1, 2 and 3 quarter turns, moved across every
                               position relative to the pilots. Every offset is corrected and flagged by the
                               fourth pilot at or after it. Over the 84 offsets of the group at least 95 percent
                               are corrected by the second pilot and at most 2 percent put the other polarization
                               into the wrong quadrant for a pilot interval (measured by the check of
                               target_offsets_mid_p64 on all fourteen cases)
target_qam16_accuracy_lw0      16QAM at Q = 5.72 dB on the inner-ring scale (BER 2e-2 with a known phase),
.. lw16                        linewidth times symbol time 0 to 1.6e-3, D 16, β from eq. (12), 4,000 beats: RTL Q
                               within 0.3 dB of the float64 model, bursts equal to the bit-true model's
target_qam16_diff              differential 16QAM at linewidth 1e-4: within 0.3 dB of the float64 model and
                               within a factor of two of the known-phase differential BER
target_diff_qpsk_coherent      QPSK at Q = 9 dB, zero linewidth, plain data: within 0.3 dB of the float64 model,
                               and the reference for the next case
target_diff_qpsk_ratio         the same bits and noise, precoded and differentially decoded: BER ratio to the
                               coherent run within 2 plus or minus four standard deviations of the error counts
target_freq_acquire_*          offsets of plus and minus 0.3, 0.6, 0.9 and 0.98 Rs/8 from Δ = 0, two from a Δ loaded
                               at the far edge, one at GAIN 2: from beat 40/μ on, right quadrant from the second
                               pilot past it and BER at most twice the known-phase figure
============================== ======================================================================================

A pilot interval counts as being in the right quadrant when at least three quarters of its symbols carry the
transmitted quadrant, and an offset counts as corrected at the pilot from which every later interval up to the
next offset is right.

Pilot judgement figures
-----------------------

The model's self-test measures the pilot judgement itself, with the function the model uses for the engine, in
``make test-model`` (recorded as ``model/pilot_judgement``). The pilot vectors come from a bit-true run of the
model at Q = 9 dB, P 32, D 16 and linewidth times symbol time 1e-4 without slips, and every event is a window of
12 consecutive pilots of that run, one window starting at each of 40,000 pilots. The first four pilots of a
window are judged as they are, so that the pending differences start as noise left them. From the fifth on,
both polarizations (a common slip) or one of them is turned by 1, 2 or 3 quarter turns. The rule lies within a
few tenths of a percent of two of its limits, where 10,000 events would leave a sampling error of about 0.14
percent. The test also prints common slips met by a pending difference equal to them, for information.

=============================================================== ====================
Measure, per size and polarization, over 40,000 events          Target
=============================================================== ====================
common slip not corrected on both polarizations at its first    under 0.1 percent
pilot
single-polarization offset corrected by its second pilot        at least 95 percent
the same, by its fourth pilot                                   at least 99.9 percent
the other polarization's quadrant moved at any of the four      at most 2 percent
pilots from the offset on
=============================================================== ====================

Formal proofs
-------------

``make formal`` runs SymbiYosys on four harnesses in ``formal/``. Each property is also written as
concurrent SVA, and ``tb_cpr_fv`` runs the same harnesses for 200,000 random cycles in the simulator. There
the 12-lane top is reset every 4,000 cycles in mid-traffic, and the testbench also compares the frame-start
vector of every delivered beat with that of the accepted beat in the same place.

The stream proofs of the shipped 12-lane top, ``cpr_top_layout``, watch only its ports. The frame-start vector
of a beat leaves the engine unchanged, so the harness ``cpr_top_order`` uses it as a tag and leaves the
symbols free. Any frame-start vector is legal at the input, since only the lowest bit acts. The design is read
with ``SYNTHESIS`` defined and split into single bits, and everything outside the cone of the checks is
deleted before the proof. That leaves the reset, stall, valid and sideband registers and the output buffer,
about 600 flip-flops with the harness's own, and no datapath. The register port only reads, following APB4
timing, and ``rst_ni`` may fall in any cycle. Two tagging schemes are used, each with its own assumptions:

* Marks. Two watched beats, picked freely among the accepted beats, carry a one-hot vector, the first in lane
  T and a later one in lane U. No other accepted beat sets lane T or U, and its other lanes are free.
* Counts. The accepted beat with index W carries a free vector V and no other accepted beat carries V.

T, U, W and V are free constants. The bounds come from the interface. A beat accepted in cycle t is shown in
the 38th cycle after t that advances the pipeline, and a cycle with ``out_ready`` high makes the next cycle
advance. While a beat is in flight and ``out_ready`` is high without a delivery, the buffer is empty and the
pipeline advances, so the oldest beat is delivered in the 38th cycle at the latest. A given beat can need
one cycle more, because the first cycle of such a run may still be a stall.

================================ ================================================================ ===========
Harness                          Property                                                         Result
================================ ================================================================ ===========
``cpr_top_order.prove``          ``in_ready`` and ``out_valid`` are low in reset and for three    unbounded
(12 lanes, whole top)            edges after its release, and ``in_ready`` is high in the first   (abc pdr)
                                 cycle after; ``out_ready`` high makes ``in_ready`` high in the
                                 next cycle; a shown beat stays, with its frame-start vector,
                                 until it is delivered
``cpr_top_order.bmc``            marks: the first watched beat is shown exactly once, with        depth 54
(12 lanes, whole top)            exactly its vector, first in the 38th advancing cycle after its  (abc bmc3)
                                 acceptance; the second is shown only after the first was
                                 delivered; with ``out_ready`` held high the first is delivered
                                 within 39 cycles
``cpr_top_order.bmc_counts``     counts: the delivered beat with index W carries V and no other   depth 54
(12 lanes, whole top)            delivered beat does; ``out_valid`` is never high with nothing in (abc bmc3)
                                 flight; at most 40 beats are in flight; with a beat in flight
                                 and ``out_ready`` held high a beat is delivered within 38 cycles
``cpr_stream_order`` (4 lanes,   beats leave in order, each exactly once, lane k at lane k, with  unbounded
ingress, 3-stage delay, output   any input gaps, any ``out_ready`` and reset mid-traffic; every   (abc pdr)
buffer, the top's stall rule)    push is taken; with ``out_ready`` high no more than 4 cycles
                                 pass without a delivery
``cpr_slip`` (12 and 48 lanes)   a quadrant changes only at a lane with a valid pilot slot, so at unbounded
                                 most once per pilot; bubbles change nothing; the slip flag is    (abc pdr)
                                 set exactly on beats whose quadrants moved
``cpr_ingress_slots`` (48 lanes) pilot slots are packed, in rising lane order, within the beat,   unbounded
                                 match the pilot mask, and bubbles carry none                     (abc pdr)
================================ ================================================================ ===========

A bounded run covers every input sequence of 54 cycles from reset: 4 cycles of reset and release, the
latency of 38, the 2 entries of the output buffer and 10 cycles of input gaps, stalls and further resets in
any arrangement. Up to about a dozen beats reach the output in that time. ``cpr_top_order.cover`` shows that
the checks are not vacuous: within 50 cycles both watched beats and the beat with index 2 are delivered, a
beat is delivered while the input is stalled, and the bound of 38 cycles is reached exactly. That of a watched
beat is reached to within one cycle, because its last cycle needs a full buffer first and so more than 80
cycles.

The order, latency and progress checks of the top were not proved without a bound. PDR stayed at frames 42 to
45 on them for more than ten minutes with either scheme, also with the marks in fixed lanes and after merging
equivalent registers first, while it proved the port rules of ``cpr_top_order.prove`` in about a minute.
Bounded model checking takes about twice as long for every step past 50, and the 54th step alone took about a
minute, so the depth is 54. For longer traffic the result rests on the 4-lane skeleton, whose proof is
unbounded, and on the argument that every unit stage is the same enabled shift register and that the stall
depends only on the output buffer.

With two jobs ``make formal`` passed all 12 runs in 9 minutes 35 seconds of wall time. The runs of the top
took 73 s (``prove``), 155 s (``bmc``), 163 s (``bmc_counts``) and 120 s (``cover``), and the longest run
is ``cpr_slip.prove_full`` at 383 s.

Coverage
--------

``make coverage`` builds the top-level testbench under Verilator with line coverage (which also counts the
arms of every ``if``, ``case`` and ``?:``), runs every case from a random initial state and compares the
merged totals of ``rtl/`` with the 90 percent goal. ``dv/coverage_exclusions.txt`` holds the exclusions, and
it is empty. The same run counts the testbench's cover points, which watch only the top's ports: idle gaps of
0 to 4 or more cycles, a stall inside an input gap, a full output buffer, a demapper waiting for valid,
frame starts in lane 0, a middle lane, the last lane and twice in a beat, beats with 0 to 3 pilots, the slip
and pilot-error flags, 16QAM outer decisions, and the APB and reset cases. ``dv/tb/cover_points.txt`` lists
each with its reason and the cases that hit it, and the run fails if one is missed.

The reset points come only from ``reset_mid_traffic`` and ``restart_mid_traffic``, and no APB access is
under way while ``rst_ni`` itself is low, so an access held through the reset pulse itself is not covered.
