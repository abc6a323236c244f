Equalizer test plan
===================

Every top-level test of the equalizer is a case folder that the reference model
(``dv/eq/model/make_cases.py``) writes from a definition in ``dv/eq/tests/cases/``. The testbench
(``dv/eq/tb/``) plays the stimulus, models the downstream block and checks every output beat against the
model's expected file, bit for bit. Expected values come only from the model, which was written from
``doc/eq/interface.rst`` and ``doc/eq/design.rst`` without the RTL. The model has a bit-true form, which gives
the expected files, and a float64 form of the same algorithm, which the accuracy targets compare against. The
channel generator (``dv/eq/model/eq_channel.py``) draws the polarization rotation, first-order PMD, residual
dispersion, raised-cosine pulses at two samples per symbol with a random sampling phase, AWGN, laser phase
noise, frequency offset, a polarization rotation at a given rate and loss of signal.

Top-level cases
---------------

Register accesses run in idle input cycles between beats, so the model knows how many beats were accepted
before each of them. The access that runs in the first cycle after a reset completes in the same cycle as the
first beat and counts as made before it. The last column names the sink, which drives ``out_ready_i``.

============================= =================================================================== ==========
Case                          What it shows                                                       Sink
============================= =================================================================== ==========
centre_spike_back_to_back     The centre spike, frozen, passes noise-free input through delayed   always,
                              by two symbols, bit-exact in every lane, with lanes 46 and 47       latency
                              taking nothing from the next beat. The latency of every beat is
                              checked.
centre_spike_gapped           The same with gaps and random backpressure.                         random
cma_acquire_qpsk              CMA from the centre spike on a random channel, QPSK.                always
cma_acquire_16qam             The same in 16QAM.                                                  always
auto_switch_qpsk_freq         AUTO from CMA to DD under a frequency offset and phase noise.       always
auto_switch_16qam_freq        The same in 16QAM.                                                  always
register_switch_cma_dd_qpsk   A register write from CMA to DD after convergence.                  always
register_switch_cma_dd_16qam  The same in 16QAM, with DD's SNR against CMA's at equal step.        always
retarder_xy_phase             A retarder diag(e^(jπ/8), e^(-jπ/8)), X-Y phase brought together.   always
random_unitary_xy_phase       A random unitary channel, X-Y phase within the bound.               always
loss_of_signal_return         Many windows of zero input mid-stream, taps read back unchanged,    always
                              LOS_COUNT, and the output recovers when the signal returns.
pending_tap_write_and_reset   Tap writes refused inside a pending span, tap reset inside and      always
                              outside it, and a long input pause at a window end.
degeneracy_bad_start          Taps preloaded so that both outputs take one input polarization;    always
                              CMA reinitializes the Y row and counts it.
freeze_tap_read_write         FREEZE, tap reads and writes, refused writes, unmapped addresses    always
                              and writes to read-only registers.
modulation_switch             QPSK to 16QAM and back at window boundaries.                        always
all_zero_input                All-zero input: LOS windows, no tap movement, estimates held.       always
full_scale_input              Full-scale input drives the FIR and the output into saturation.     always
reset_mid_traffic             Resets with beats in flight, an access in the first cycle after     always
                              each reset, and a tap reset together with the first beat.
reset_under_backpressure      Resets while beats wait in the output buffer.                       random
gap_stall_same_a, _b, _c      One stimulus under three gap and stall patterns gives the same      always,
                              expected file (checked by the case writer) and the same output.     random,
                                                                                                  gap_stall
register_map                  Every register's reset value, readback, strobes and PSLVERR.        always
pol_rotation_50krad           A polarization rotation of 50 krad/s at 16 GBd, CMA then DD.        always
soak_mixed                    30,000 beats mixing backpressure, gaps, mode switches, freeze, tap  random
                              reads and writes, loss of signal, commands and six resets, under a
                              cycle watchdog.
============================= =================================================================== ==========

The testbench also checks at the ports that ``in_ready_o``, ``out_valid_o`` and ``PREADY`` are low in
reset and rise after the third edge of the release, that a waiting beat stays valid and stable, and that no
control output is unknown after reset. The scoreboard fails a reset segment that lost more beats than the
pipeline and the buffer can hold.

Targets
-------

``dv/eq/model/eq_targets.py`` measures the targets on the beats the RTL delivered (``received.txt``) in
every case whose definition names targets, and ``make test`` runs it after the simulations. The SNR is
measured after removing the carrier phase per block of symbols, a swap of the polarizations and a delay of a
few symbols, which the equalizer leaves free. The model-only targets run in
``dv/eq/model/test_targets_model.py`` on 100 random channels and on the tracking and DD cases.

Unit testbenches
----------------

=================== ======================================================================================
Testbench           What it checks
=================== ======================================================================================
tb_cpr_eq_ingress   handshake, history, window tags, report and last flags, settings copies, AUTO count and
                    restart, reset, against a cycle model in the testbench
tb_cpr_eq_fir       every output of the FIR against ``fir_vectors.py`` with stalls, bubbles and a reset,
                    extreme taps and samples
tb_cpr_eq_error     the tracker's recursions and the errors over sequences of beats against
                    ``error_vectors.py``, with window boundaries that change settings, QPSK and 16QAM, CMA and
                    DD, held estimates and zero input
tb_cpr_eq_grad      window sums and decisions against ``grad_vectors.py``, windows of 64 to 1024 beats, LOS,
                    reload, reinitialization and the skip after it
tb_cpr_eq_taps      the update, saturation at both ends, pending spans, tap reset inside and outside them, tap
                    writes and reports against ``taps_vectors.py``
tb_cpr_eq_regs      every register, all strobe patterns, PSLVERR rules, reports with CLEAR in the same
                    cycle, counter saturation and resets in mid-transfer, against a model in the testbench
=================== ======================================================================================

Formal
------

``make formal`` runs the equalizer's proofs beside the engine's, each written as a clocked assertion of one
expression for SymbiYosys and as concurrent SVA in the simulation run of the same harnesses
(``formal/eq/tb_cpr_eq_fv.sv``).

======================= ===========================================================================
Run                     Property
======================= ===========================================================================
cpr_eq_order.prove      Unbounded, on a skeleton with the real ingress, stall rule and output unit and a
                        two-stage stand-in for the FIR: two freely chosen beats are each delivered exactly
                        once, in order, with every sample in place.
cpr_eq_taps.prove       Unbounded, on the tap bank driven by the real ingress: pending spans never overlap,
                        at most one load a window, a load only at an accepted beat.
cpr_eq_taps.changes     Unbounded: the accumulators change only at a report-beat load, an accepted write or a
                        tap reset outside a pending span.
cpr_eq_taps.adapt       Unbounded: at most one change from adaptation between two window boundaries.
cpr_eq_top_order.prove  Unbounded, on the real 12-lane top: the port rules in and after reset.
cpr_eq_top_order.bmc    Bounded to 20 cycles on the real 12-lane top with the centre spike: every lane in
                        place, each marked beat delivered once and in order, the latency of 7, at most 8
                        beats in flight.
``*.cover``             The harnesses reach their interesting states within the depth of the run.
======================= ===========================================================================

The bounded run covers every input sequence of 20 cycles from reset. They are 4 cycles of reset and release,
the latency of 7, the 2 entries of the output buffer and 7 more for gaps, stalls and further resets, which is
enough to fill the pipeline and the buffer with beats and bubbles in any order and to stall with a marked beat
in any stage. Longer traffic rests on the unbounded proof of the skeleton, whose ingress, stall rule and output
unit are those of the top. Each step past 16 takes about twice as long as the one before. The cover run
reaches a delivery while the input is stalled, the delivery bound and the delivery of the second marked beat
by step 12, and a cover point that is not reached within its 30 steps fails the run.

The runs of the 12-lane top keep only the logic that their checks read. The script splits every bus into
single bits before it deletes everything outside the cone of the checks, because a check that reads one bit
of a bus would otherwise keep the drivers of all its bits, which here would bring in the tracker, the error
unit, the correlator and the tap bank. Deleting logic outside the cone changes no value that a check reads.
What remains for the bounded runs is the ingress's sample registers and valid flag, the FIR's datapath and
valid flags, the output unit, the stall registers, the reset synchronizer, the ready flag of the register
port and the harness, about 7,400 flip-flops. The port rules of ``cpr_eq_top_order.prove`` keep 33.

The bounded runs also drive the FIR's tap copies with the centre spike, and this is the one restriction of
the design in them. It holds within the bound, because at most 16 beats are accepted, fewer than the 64 of
the shortest window, so no update is applied, and the registers are only read, so no tap is written or
reset. A beat reaches the output only through copies that were loaded from the bank as it entered the FIR,
and the simulation run of the harness checks the copies against the spike there. The script then folds the
products by the spike. It leaves the flip-flops alone while doing so, so that a register without a reset
starts from any value, as it does in silicon.

On the 8-core machine, shared with other jobs, ``cpr_eq_top_order.prove`` took 66 s, ``bmc`` 210 s and
``cover`` 162 s. About 1.5 minutes of each data run go to reading and cutting the design.

Coverage and mutants
--------------------

``make coverage`` runs the top-level cases under Verilator from a random initial state with line and branch
coverage of ``rtl/eq`` against 90 percent, and checks the cover points of ``dv/eq/tb/cover_points.txt``.
``dv/eq/coverage_exclusions.txt`` lists no exclusion. ``make mutants`` plants each row of
``dv/eq/mutants.tsv``, deliberate test bugs drawn by ``scripts/mutants.py``, in a copy of the RTL and runs the
row's test against it.
