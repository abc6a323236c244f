Test plan
=========

Every top-level test is a case folder that the reference model (``dv/model/make_cases.py``) writes from a
definition in ``dv/tests/cases/``. The testbench (``dv/tb/``) plays the stimulus, models the demapper and
checks every output beat against the model's expected file, bit for bit. Expected values come only from the
model, which is written from "Alterf-CPR interface" and "Alterf-CPR design". Units with intricate arithmetic
also have unit testbenches in ``dv/unit/``, whose vectors are computed from the same documents.

Top-level cases
---------------

The last column names the testbench's demapper model (the sink), which drives ``out_ready``. In
``noise_free_qpsk`` the testbench also checks the latency of every beat.

======================= ======================================================================== ===============
Case                    What it shows                                                            Sink
======================= ======================================================================== ===============
noise_free_qpsk         Noise-free QPSK leaves error-free and bit-exact, with a fixed latency.   always, latency
random_qpsk_q9          QPSK at Q = 9 dB with phase noise, bit-exact against the model.          always
gaps_0_to_4             Idle gaps of 0 to 4 cycles around the near limit.                        always
gaps_stalled            The same stimulus with stalls inside the gaps gives the same output.     gap_stall
backpressure_random     Random ``out_ready``.                                                    random
wait_valid_sink         A demapper that raises ready only after valid.                           wait_valid
reset_mid_traffic       Reset with beats in flight, and a beat and an APB access in the first    always
                        cycle after reset.
reset_frame_status      A STATUS read in the first cycle after reset while the first beat        always
                        carries a frame start, and SYNC after that beat.
reset_held_transfers    Five resets in traffic with the next beat offered across the fall of     random
                        ``rst_ni``, and a read, a write, a STATUS read and a RESTART in their
                        access phase at the fall. Each is taken with the first beat after reset.
restart_mid_traffic     RESTART with traffic, twice in a row, with and without ``KEEP_DELTA``,   always
                        together with an APPLY, and in the first cycle after a reset.
all_zero                All-zero input for many beats.                                           always
negative_axis_crossing  The unwrapped phase crosses the negative real axis between lane 47 and   always
                        lane 0.
frame_starts            Frame starts in several lanes, two in one beat and a disagreeing one at  always
                        lane 8 (pilots at lanes 0, 8 and 40), with a spacing of 64.
apply_rules             APPLY while unsynchronized, APPLY without a frame start, CANCEL, the     always
                        PSLVERR cases and PSTRB.
monitors                Slip and pilot-error counters, the residual pilot error window, CLEAR,   always
                        window writes and RESTART, with common slips, single-polarization
                        offsets and an all-zero stretch.
window_strobes          Writes to ``MSPE_WINDOW`` with ``PSTRB[0]`` low keep W and restart a     always
                        window in progress.
lag_sweep               D of 0, 4 and 16, with β, D and the U shift switched at lanes 33 and 20. always
diff_qpsk               Differential decoding of precoded QPSK.                                  always
qam16_basic             16QAM, noise-free and at a moderate SNR.                                 always
mode_switch             QPSK to 16QAM and back at frame starts in lanes 0, 1 and 20, with new β, always
                        D and U shift at the same frame start.
regs_new                Reset values, readback, PSTRB and PSLVERR of the 16QAM, frequency-loop   always
                        and signal registers.
regs_all                Every register's reset value, readback, strobes and read-only and        always
                        unlisted addresses, then the APPLY, CANCEL and RESTART status rules.
freq_loop_acquire       Loop pull-in from Δ = 0 at 0.6 Rs/8.                                     always
freq_loop_edge          An offset of 0.98 Rs/8, from Δ = 0 and from a loaded Δ near the edge.    always
freq_loop_gaps_a/b/c    One stimulus under three gap patterns, with identical expected output.   always
freq_loop_backpressure  The same stimulus under random backpressure gives the same output.       random
freq_loop_zero_input    All-zero input for many beats with the loop on. Δ is held, no slip       always
                        occurs and the output recovers.
restart_on_shift_switch RESTART and a U-shift change of 8 up or down on one beat, 3 and 40       always
                        cycles behind the previous beat. The cleared state wins.
beta_max_shift_rescale  Every ``BETA`` at its largest value, so that the state saturates before  always
                        a U-shift increase and after a decrease.
soak_random_mix_qpsk    30,000 beats of QPSK frame runs with every setting, APPLY, CANCEL,       random
                        RESTART, CLEAR, refused accesses and six resets at random points (seed
                        ``soak_qpsk_first``).
soak_random_mix_16qam   The same mix with runs switching between QPSK and 16QAM and the slicer   random
                        settings changed (seed ``soak_16qam_first``).
======================= ======================================================================== ===============

The model writes the four ``freq_loop_gaps`` and ``freq_loop_backpressure`` cases only if their expected files
are identical. A pass of all four therefore shows that gaps and stalls do not change the output.

The two soak cases are not scripted. The model draws them from a named seed, whose number is the CRC-32 of
the name. It plans frame runs of 60 to 400 beats, each starting in a random lane with a spacing of 32 or 64,
its own pilot table and, in the 16QAM case, its own modulation, and adds common slips, single-polarization
offsets, second frame-start bits and a few stray ones. Before each beat it may draw idle cycles (none in half
the beats, otherwise 1 or 2, 3 to 8, 9 to 40 or up to 160), register reads, an APPLY of new estimator settings
and DIFF, a CANCEL before or after tagging, a refused shadow write or second APPLY, a write of some byte lanes
only, RESTART (alone or with CLEAR, APPLY or CANCEL), CLEAR, or a new ``MSPE_WINDOW``. The symbol settings in
the shadow registers always describe the frame run whose frame start comes next. The APPLY of a new run is
written at a random beat between the last frame start of the old run and the first of the new one, after a
CANCEL of any other APPLY still waiting. Six resets fall right after a beat with others in flight. The first
beat after each goes with one access in the first cycle out of reset, and then every setting is programmed
again. The demapper is random throughout, so the model checks monitor, ``DELTA_NOW`` and ``STATUS`` reads
only on the bits that it can predict without knowing the stalls.

In ``reset_held_transfers`` each reset falls at the edge that accepts a beat, and the testbench keeps
``in_valid`` high with the next beat for one to all edges of the reset. The definition gives that number or
lets the model draw it from the case's seed. The testbench then lowers ``in_valid`` for the rest of the reset
and offers the same beat again from the release on. The access that goes with that beat starts its setup phase
half a cycle before the edge of the fall, once ``in_ready`` shows that the beat before is taken there, so that
it is in its access phase when ``rst_ni`` falls. The testbench requires it to complete with as many wait
states as reset cycles plus three, together with the first beat after reset, and the model then treats both as
it treats the first beat and access after any reset. At every rising edge while ``rst_ni`` is low, the
testbench checks that ``in_ready_o``, ``out_valid_o``, the whole APB response and the flags of the output beat
are low.

The testbench runs register accesses only in the idle cycles before a beat, two cycles each, except for the
access held through a reset in ``reset_held_transfers``. A beat that follows an access is therefore always far,
and no other access completes in the cycle of an accepted beat. The soak does not cover those two cases. Each soak case takes about 20 seconds under the simulator and about 50
seconds under Verilator.

Target checks
-------------

These cases are checked bit for bit like the others. In addition, ``dv/model/check_targets.py`` measures one
of the specification's targets on the beats the RTL delivered (``received.txt``). ``make test`` records each
measurement as ``top/<case>/target`` and prints its table into the log of that check.

===================================== ==============================================================================
Case                                  Target
===================================== ==============================================================================
target_accuracy_lw0 .. lw16           QPSK at Q = 9 dB, with linewidth times symbol time 0, 4e-4, 8e-4, 1.2e-3 and
                                      1.6e-3, D 16 and 8,000 beats. The Q derived from the RTL's BER must lie within
                                      0.3 dB of the float64 model, and the bursts of 11 or more bit errors must
                                      equal those of the bit-true model.
target_slips_p32                      200 common slips of 1, 2 and 3 quarter turns at Q = 9 dB, P 32 and D 16. Each
                                      must be corrected and flagged within P + D symbols.
target_slips_p64                      100 more at P 64 and D 8.
target_pol_start_{x,y}{1,2,3}         X or Y alone is offset from the first symbol. It must be corrected at the
                                      second pilot, and the other polarization must never be wrong.
target_pol_mid                        Six single-polarization offsets mid-stream, under the same rule.
target_offsets_start_p32_x1 .. p64_y3 One polarization, X or Y, is offset from the first symbol by 1, 2 or 3 quarter
                                      turns, at P 32 (D 16) and P 64 (D 8). These are twelve cases of one offset
                                      each.
target_offsets_mid_p32, _p64          36 offsets each, X and Y in turn, of 1, 2 and 3 quarter turns, moved across
                                      every position relative to the pilots. Every offset must be corrected and
                                      flagged by the fourth pilot at or after it. Over the 84 offsets of the group,
                                      at least 95 percent must be corrected by the second pilot, and at most 2
                                      percent may put the other polarization into the wrong quadrant for a pilot
                                      interval. The check of target_offsets_mid_p64 measures these shares on all
                                      fourteen cases.
target_qam16_accuracy_lw0 .. lw16     16QAM at Q = 5.72 dB on the inner-ring scale (BER 2e-2 with a known phase),
                                      linewidth times symbol time 0 to 1.6e-3, D 16 and 4,000 beats, with β from eq.
                                      (12) of Taylor, "Phase Estimation Methods for Optical Coherent Detection Using
                                      Digital Signal Processing". The RTL's Q must lie within 0.3 dB of the float64
                                      model, and the bursts must equal those of the bit-true model.
target_qam16_diff                     Differential 16QAM at linewidth 1e-4. Its Q must lie within 0.3 dB of the
                                      float64 model, and its BER within a factor of two of the known-phase
                                      differential BER.
target_diff_qpsk_coherent             QPSK at Q = 9 dB, zero linewidth and plain data. Its Q must lie within 0.3 dB
                                      of the float64 model, and it is the reference for the next case.
target_diff_qpsk_ratio                The same bits and noise, precoded and differentially decoded. The ratio of its
                                      BER to that of the coherent run must lie within 2 plus or minus four standard
                                      deviations of the error counts.
target_freq_acquire_*                 Offsets of plus and minus 0.3, 0.6, 0.9 and 0.98 Rs/8 from Δ = 0, two from a Δ
                                      loaded at the far edge and one at GAIN 2. From beat 40/μ on, the quadrant must
                                      be right from the second pilot after that beat, and the BER must be at most
                                      twice the known-phase figure.
===================================== ==============================================================================

A pilot interval counts as being in the right quadrant when at least three quarters of its symbols carry the
transmitted quadrant. An offset counts as corrected at the pilot from which every later interval up to the
next offset is right.

Pilot judgement figures
-----------------------

The model's self-test also measures the pilot judgement on its own, with the same function the model uses
for the engine. It runs in ``make test-model`` and is recorded as ``model/pilot_judgement``. The pilot vectors
come from a bit-true run of the model at Q = 9 dB, P 32, D 16 and linewidth times symbol time 1e-4 without
slips. Each event is a window of 12 consecutive pilots of that run, and one window starts at each of 40,000
pilots. The first four pilots of a window are judged unchanged, so that the pending differences start as noise
left them. From the fifth pilot on, both polarizations (a common slip) or one of them are turned by 1, 2 or 3
quarter turns. We use 40,000 events because the rule lies within a few tenths of a percent of two of its
limits, and 10,000 events would leave a sampling error of about 0.14 percent. The test also prints, for
information, the common slips that meet a pending difference equal to them.

====================================================================================== =====================
Measure, per size and polarization, over 40,000 events                                 Target
====================================================================================== =====================
common slip not corrected on both polarizations at its first pilot                     under 0.1 percent
single-polarization offset corrected by its second pilot                               at least 95 percent
the same, by its fourth pilot                                                          at least 99.9 percent
the other polarization's quadrant moved at any of the four pilots from the offset on   at most 2 percent
====================================================================================== =====================

Formal proofs
-------------

``make formal`` runs SymbiYosys on four harnesses in ``formal/``. Each property is also written as
concurrent SVA, and ``tb_cpr_fv`` runs the same harnesses for 200,000 random cycles in the simulator. In that
run the 12-lane top is reset every 4,000 cycles in mid-traffic, and the testbench also compares the
frame-start vector of every delivered beat with that of the accepted beat in the same place.

The stream proofs of the shipped 12-lane top, ``cpr_top_layout``, watch only its ports. The frame-start vector
of a beat passes through the engine unchanged, so the harness ``cpr_top_order`` uses it as a tag and leaves
the symbols free. Any frame-start vector is legal at the input, because only the lowest bit acts. The design
is read with ``SYNTHESIS`` defined and split into single bits, and everything outside the cone of the checks
is deleted before the proof. What remains is the reset, stall, valid and sideband registers and the output
buffer, about 600 flip-flops including those of the harness, and no datapath. The register port only reads,
following APB4 timing, and ``rst_ni`` may fall in any cycle. We use two tagging schemes, each with its own
assumptions:

* Marks. Two watched beats, picked freely among the accepted beats, carry a one-hot vector, the first in lane
  T and a later one in lane U. No other accepted beat sets lane T or U, and its other lanes are free.
* Counts. The accepted beat with index W carries a free vector V, and no other accepted beat carries V.

T, U, W and V are free constants. The bounds come from the interface. A beat accepted in cycle t is shown in
the 38th cycle after t that advances the pipeline, and a cycle with ``out_ready`` high makes the next cycle
advance. While a beat is in flight and ``out_ready`` is high without a delivery, the buffer is empty and the
pipeline advances, so the oldest beat is delivered in the 38th cycle at the latest. A given beat can need one
cycle more, because the first cycle of such a run may still be a stall.

============================== ======================================================================== ===========
Harness                        Property                                                                 Result
============================== ======================================================================== ===========
``cpr_top_order.prove``        12 lanes, whole top. ``in_ready`` and ``out_valid`` are low in reset and unbounded
                               for three edges after its release, and ``in_ready`` is high in the first (abc pdr)
                               cycle after that. ``out_ready`` high makes ``in_ready`` high in the next
                               cycle. A shown beat stays, with its frame-start vector, until it is
                               delivered.
``cpr_top_order.bmc``          12 lanes, whole top, marks. The first watched beat is shown exactly      depth 54
                               once, with its vector unchanged, first in the 38th advancing cycle after (abc bmc3)
                               its acceptance. The second is shown only after the first was delivered.
                               With ``out_ready`` held high the first is delivered within 39 cycles.
``cpr_top_order.bmc_counts``   12 lanes, whole top, counts. The delivered beat with index W carries V,  depth 54
                               and no other delivered beat does. ``out_valid`` is never high with       (abc bmc3)
                               nothing in flight. At most 40 beats are in flight. With a beat in flight
                               and ``out_ready`` held high, a beat is delivered within 38 cycles.
``cpr_stream_order``           4 lanes with the ingress, a 3-stage delay, the output buffer and the     unbounded
                               top's stall rule. Beats leave in order, each exactly once and lane k at  (abc pdr)
                               lane k, with any input gaps, any ``out_ready`` and reset mid-traffic.
                               Every push is taken. With ``out_ready`` high no more than 4 cycles pass
                               without a delivery.
``cpr_slip``                   12 and 48 lanes. A quadrant changes only at a lane with a valid pilot    unbounded
                               slot, and so at most once per pilot. Bubbles change nothing. The slip    (abc pdr)
                               flag is set on exactly those beats whose quadrants moved.
``cpr_ingress_slots``          48 lanes. Pilot slots are packed in rising lane order within the beat    unbounded
                               and match the pilot mask, and bubbles carry none.                        (abc pdr)
============================== ======================================================================== ===========

A bounded run covers every input sequence of 54 cycles from reset. The 54 cycles are 4 of reset and release,
the latency of 38, the 2 entries of the output buffer and 10 of input gaps, stalls and further resets in any
arrangement. Up to about a dozen beats reach the output in that time. ``cpr_top_order.cover`` shows
that the checks are not vacuous. Within 50 cycles both watched beats and the beat with index 2 are delivered,
a beat is delivered while the input is stalled, and the bound of 38 cycles is reached exactly. The bound of a
watched beat is reached to within one cycle, because its last cycle needs a full buffer first and so more
than 80 cycles.

The order, latency and progress checks of the top were not proved without a bound. PDR stayed at frames 42 to
45 on them for more than ten minutes with either scheme, also with the marks in fixed lanes and after merging
equivalent registers first, while it proved the port rules of ``cpr_top_order.prove`` in about a minute.
Bounded model checking takes about twice as long for every step past 50, and the 54th step alone took about a
minute, so the depth is 54. For longer traffic the result rests on the 4-lane skeleton, whose proof is
unbounded, and on the argument that every unit stage is the same enabled shift register and that the stall
depends only on the output buffer.

In the ``make ci`` run of this version on 8 cores, all 12 runs passed. The runs of the top took 143 s
(``prove``), 239 s (``bmc``), 269 s (``bmc_counts``) and 207 s (``cover``), and ``cpr_slip.prove_full`` took
148 s.

Coverage
--------

``make coverage`` builds the top-level testbench under Verilator with line coverage, which also counts the
arms of every ``if``, ``case`` and ``?:``. It runs every case from a random initial state and compares the
merged totals of ``rtl/`` with the 90 percent goal. The exclusions would be listed in
``dv/coverage_exclusions.txt``, which is empty. The same run counts the testbench's cover points, which watch
only the top's ports:

* idle gaps of 0 to 4 or more cycles, and a stall inside an input gap
* a full output buffer and a demapper waiting for valid
* frame starts in lane 0, in a middle lane, in the last lane and twice in a beat
* beats with 0 to 3 pilots
* the slip and pilot-error flags and 16QAM outer decisions
* the APB and reset cases

``dv/tb/cover_points.txt`` lists each point with its reason and the cases that hit it, and the run fails if
one is missed. The reset points come from the cases that reset the engine (``reset_mid_traffic``,
``restart_mid_traffic`` and the two soak cases). A beat offered and a read or a write in its access phase at
the first edge after a fall of ``rst_ni`` come from ``reset_held_transfers`` alone.

Unit testbenches
----------------

Each unit with intricate arithmetic or control has its own testbench in ``dv/unit/``, run by ``make test``
as ``unit/<unit>``. Most read stimulus and expected values that a script beside them computes from the
arithmetic of the design document. The register, ingress and monitor testbenches carry their own reference
in the testbench instead.

=============== ========================================================================================
Unit            What the testbench checks
=============== ========================================================================================
cpr_ingress     Handshake, near and far tags, the pilot counter and slots, APPLY and RESTART tags,
                against a per-symbol reference.
cpr_freq        Phase accumulator, ramp table, update queue and derotation, bit for bit.
cpr_freq_est    Differential sum, signal flag, CORDIC angle and loop update, bit for bit.
cpr_modrem      Fourth powers, ring classes, the joint term U and the U shift at a switch lane.
cpr_wiener      Scans, beat loop, rescale at a switch, restart and look-ahead window, bit for bit
                at 48 lanes.
cpr_unwrap      CORDIC root, cycle count across lanes and beats, and the pilot judgement.
cpr_derot       Final derotation, quadrants, slicers, differential decoding and the output buffer.
cpr_regs        Every register and the APPLY, CANCEL, RESTART and error rules of the APB4 port.
cpr_monitors    Counters, saturation and the residual error window, against unbounded integers.
=============== ========================================================================================

Mutants
-------

``make mutants`` plants each deliberate test bug of ``dv/mutants/mutants.tsv`` in a copy of the RTL and runs
the test named in its row. The bugs are never switches in the product. A mutant counts as caught when the
test fails, including by the testbench's cycle watchdog, and a build error or a wall-clock time-out counts as
not caught. A row may be waived only as an equivalent mutant, with its reason in the table.

The rows are drawn by ``scripts/mutants.py draw`` from a numbered seed. It picks lines of a unit's files
at random, at least half of them from control lines (conditions, selects and reset registers) where it can,
and applies one operator from a fixed list to each: an inverted condition, a swapped ``+`` or ``-``, a
swapped comparison, a literal plus one, or a dropped term. The rows of a draw are committed before they are
run. A row leaves only if it does not build or its line is gone, and later draws only add rows.

A draw over a whole unit gave the slip corrector, which has 563 lines, and the filter's beat loop one row
each. Their parts are different functions that the unit testbenches must each catch, so the draws of seed 5
are restricted with ``--lines`` to one part of a file each. The line numbers are those of the files as drawn.

=========== ======================= =========================== ==============================================
Row         File                    Lines                       Part
=========== ======================= =========================== ==============================================
unwrap.5.1  ``cpr_slip.sv``         326-332, 334-336, 393-398   pilot judgement: agreement, move and error of
                                                                the common outcome, and the choice between a
                                                                common and an own judgement
unwrap.5.2  ``cpr_slip.sv``         312-315, 406, 409-420       confirmation of an own rotation at the second
                                                                pilot
unwrap.5.3  ``cpr_slip.sv``         129-149, 256-291, 333       margin test
unwrap.5.4  ``cpr_slip.sv``         307-311, 337-340, 399-404,  quadrant update and the state register
                                    429-441
wiener.5.1  ``cpr_wiener_loop.sv``  136-157, 251-258            start select of the beat loop
wiener.5.2  ``cpr_wiener_loop.sv``  48-53, 117-118, 124-127,    saturation of the loop state and of the
                                    239-245                     rescaled copy
=========== ======================= =========================== ==============================================

The six rows were run alone with ``scripts/mutants.py run --ids``, and each was caught by its unit
testbench's comparison with the vectors (in 27 seconds on 3 jobs). Three of them also tripped an assertion
of the RTL. The table now holds 40 rows: 39 caught and 1 waived as equivalent (``wiener.1.1``). The other 34
outcomes come from the last full run of ``make mutants``, which was not repeated.

Gate-level simulation
---------------------

``make gls`` runs seven top-level cases, written by the model for the 12-lane build, first on the RTL and then
on a 12-lane netlist, either that of synthesis or the routed one. Every flip-flop starts at X, and the
testbench checks that every control output and the output beat's flags are known once reset is released.
The cell models carry no delays, so the run checks function and reset, not timing.

The cases are written in beats, but frame starts are placed in symbols, so at 12 lanes a frame start
normally falls in another beat than at 48. The cases whose reads depend on a frame start in a given beat
(``restart_mid_traffic``, ``regs_all`` and ``regs_new``) set ``frames_by_beat`` in their channel. Their frame
starts and periods are then given for 48 lanes and scaled to the build, so that every frame start keeps its
beat, and ``regs_all`` adds beats before its APPLY until the next beat carries a frame start, because its
register sweep is shorter at 12 lanes. Their 48-lane files are unchanged by this, and all three cases can be
written for either build.
