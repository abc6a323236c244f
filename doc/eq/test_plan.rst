Equalizer test plan
===================

Each top-level test of the equalizer is a case folder that the reference model
(``dv/eq/model/make_cases.py``) writes from a definition in ``dv/eq/tests/cases/``. The testbench
(``dv/eq/tb/``) plays the stimulus, models the downstream block and checks each output beat against the
model's expected file, bit for bit. Expected values come only from the model, which was written from
*Butterfly equalizer interface* and *Butterfly equalizer design* without the RTL. The model has a bit-true form, which gives
the expected files, and a float64 form of the same algorithm, which the accuracy targets compare against. The
channel generator (``dv/eq/model/eq_channel.py``) draws the polarization rotation, first-order PMD, residual
dispersion, raised-cosine pulses at two samples per symbol with a random sampling phase, AWGN, laser phase
noise, frequency offset, a polarization rotation at a given rate and loss of signal.

Top-level cases
---------------

Every register access of a case is placed by the number of beats accepted before it, as the specification
counts it. An access placed before beat m completes after the cycle in which beat m - 1 is accepted and no later
than the cycle in which beat m is accepted, and the model applies it between those two beats. Its expected
values therefore do not depend on where in that span it completes.

Most cases run their accesses between beats, in idle input cycles ahead of the beat, and the case writer
lengthens the gap so that they fit. The access that runs in the first cycle after a reset completes in the
same cycle as the first beat and counts as made before it.

The cases ``soak_mixed``, ``freeze_tap_read_write``, ``pending_tap_write_and_reset``,
``register_switch_cma_dd_qpsk``, ``register_switch_cma_dd_16qam``, ``modulation_switch``,
``reset_fall_mid_transfer`` and ``gap_stall_same_a``, ``_b`` and ``_c`` run their accesses during traffic (``"accesses": "during_traffic"`` in
the definition). The beats keep their own gaps, and each access completes in the cycle of an accepted beat, in
a stall cycle (``in_ready_o`` low, with or without a beat waiting) or in a gap cycle (no beat offered while the
pipeline advances). Its stimulus line names the beat it is placed before and the kind of cycle it aims at. The
source holds a beat back only while an access placed before it is outstanding, and never otherwise waits for
the register port. A stall is aimed at only when it is certain, which is when the pipeline stopped in the
cycle before and the sink took nothing, because the full output buffer then stays full. When the aimed kind
does not come within the placement span, for example because the sink never stalls, the access completes
anyway, and the testbench prints how many accesses of each aim completed in each kind of cycle. In a script
the last access before a beat aims at that beat, so that the requests that meet (a tap reset with a report
beat or with a window's last beat, a tap write with a beat) run as the specification lists them. A step can
set its own aim (``"aim"``), and the soak draws every aim at random. Drain reads before each reset keep every
accepted beat expected in these cases.

The last column names the sink, which drives ``out_ready_i``.

============================= =================================================================== ==========
Case                          What it shows                                                       Sink
============================= =================================================================== ==========
centre_spike_back_to_back     The centre spike, frozen, passes noise-free input through delayed   always,
                              by two symbols, bit-exact in all lanes, with lanes 46 and 47        latency
                              taking nothing from the next beat. The latency of each beat is
                              checked.
centre_spike_gapped           The same with gaps and random backpressure.                         random
cma_acquire_qpsk              CMA from the centre spike on a random channel, QPSK.                always
cma_acquire_16qam             The same in 16QAM.                                                  always
cma_unity_gain                CMA from reset on QPSK at 45 LSB per axis, with roll-off 0.2, no    always
                              rotation, PMD or dispersion, 2 LSB of noise per component and a
                              small frequency offset, so the centre spike is already the best
                              equalizer. RHO = 32 is the only setting off its reset value, in
                              both builds. The CMA cost ``mean((|o|^2 - R2)^2) / R2^2`` of
                              each polarization over the last 400 output beats must stay below
                              0.02, where the noise alone gives about 0.004. The case runs 2,500
                              beats, and 5,000 at 12 lanes.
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
degeneracy_bad_start          Taps preloaded so that both outputs take one input polarization.    always
                              CMA reinitializes the Y row and counts it.
freeze_tap_read_write         FREEZE, tap reads and writes, refused writes, unmapped addresses    always
                              and writes to read-only registers.
modulation_switch             QPSK to 16QAM and back at window boundaries.                        always
all_zero_input                All-zero input: LOS windows, no tap movement, estimates held.       always
full_scale_input              Full-scale input drives the FIR and the output into saturation.     always
reset_mid_traffic             Resets with beats in flight, an access in the first cycle after     always
                              each reset, and a tap reset together with the first beat.
reset_under_backpressure      Resets while beats wait in the output buffer.                       random
reset_fall_mid_transfer       Six resets in traffic under backpressure, with beats in flight. In  random
                              five of them the next beat is offered from the fall on, for a
                              random number of the reset's edges, and in five an access is in
                              its access phase at the fall (reads of STATUS and BEAT_COUNT,
                              writes of STEP, CTRL and COMMAND). Neither is taken in reset. The
                              access completes in the first cycle after the release, together
                              with the beat.
gap_stall_same_a, _b, _c      One stimulus under three gap and stall patterns gives the same      always,
                              expected file (checked by the case writer) and the same output.     random,
                                                                                                  gap_stall
register_map                  Reset values, readback, strobes and PSLVERR of all registers.       always
pol_rotation_50krad           A polarization rotation of 50 krad/s at 16 GBd, CMA then DD.        always
centring_y_late               A Y row loaded one symbol late by tap writes while frozen. Row      always
                              centring moves it back in the first window, whose report beat
                              shows SHIFT_COUNT 1, and nothing moves after that. The outputs end
                              on the same symbol.
centring_x_off_centre         An X row loaded two taps late moves both rows, and the window after always
                              it moves the Y row back to the X row. After a freeze and a tap
                              reset the same with the X row two taps early, so four moves in all,
                              one of each kind, and the outputs end on the same symbol.
centring_dgd_no_shift         0.3 symbol of DGD, half a sample of sampling phase offset and a     always
                              50 krad/s rotation over 8,000 beats make no move at all
                              (SHIFT_COUNT read at 4,000 and 8,000 beats), with the outputs on
                              the same symbol.
centring_lag2_degenerate      A Y row equal to the X row two symbols late, a lag that the         always
                              degeneracy test does not look at, is moved to lag 0 in two windows.
                              The next window is skipped and the one after it reinitializes the
                              Y row.
soak_mixed                    30,000 beats mixing backpressure, gaps, mode switches, freeze, tap  random
                              reads and writes, loss of signal, commands and six resets, under a
                              cycle watchdog.
============================= =================================================================== ==========

Stimulus file
~~~~~~~~~~~~~

The case writer gives the testbench ``stim.txt``, ``expect.txt`` (one output beat a line, and ``X`` at each
reset) and ``case.cfg`` (the sink and the watchdog). Numbers in ``stim.txt`` are hexadecimal except for counts
and the error flag. Lines starting with ``#`` are comments.

============================================ ===================================================================
Line                                         Meaning
============================================ ===================================================================
``B IDLE BEAT``                              a beat, offered after IDLE idle cycles that follow the acceptance of
                                             the beat before
``W ADDR DATA STRB ERR``                     a write between beats, with its expected PSLVERR
``R ADDR DATA MASK ERR``                     a read between beats, with its expected data under MASK
``W ADDR DATA STRB ERR BEAT AIM``            a write during traffic, placed before beat BEAT of the reset
                                             segment (counted from 0) and aimed at ``accept``, ``stall`` or
                                             ``gap``
``R ADDR DATA MASK ERR BEAT AIM``            a read during traffic, as above
``X CYCLES``                                 a reset held for CYCLES cycles
``X CYCLES OFFER SPAN``                      the same, with the first beat of the next segment offered at the
                                             first OFFER edges of the reset (0 to CYCLES), and with SPAN 1
                                             the access that follows in its access phase at the fall
``E IDLE``                                   the end, IDLE cycles after the last beat
============================================ ===================================================================

A reset falls with the clock, just after the edge that ends its segment. When its line offers the next beat,
the source presents that beat from the fall on. If it withdraws the beat before the release, it presents it
again from the release, so the beat is accepted once, in the first cycle after the reset. An access across the
fall is the one access placed before that beat. Its setup phase runs in the cycle that accepts the last beat
of the segment. When the register port is busy in that cycle, the setup phase gets a cycle of its own, which
delays the fall by one cycle, and the case writer counts that cycle when it works out the beats cut off in
flight. The access completes in the first cycle after the release, so the model applies it after the reset,
like any access there.

The testbench also checks at the ports that ``in_ready_o``, ``out_valid_o`` and ``PREADY`` are low at every
edge while ``rst_ni`` is low and rise after the third edge of the release, that a waiting beat stays valid and
stable, that a stopped pipeline stays stopped in the next cycle when the sink took nothing, and that no
control output is unknown after reset. Every access during traffic must complete within its placement span.
The scoreboard fails a reset segment that lost more beats than the pipeline and the buffer can hold.

Targets
-------

``dv/eq/model/eq_targets.py`` measures the targets on the beats the RTL delivered (``received.txt``) in
each case whose definition names targets, and ``make test`` runs it after the simulations. The SNR is
measured after removing the carrier phase per block of symbols, a swap of the polarizations and a delay of a
few symbols, which the equalizer leaves free. The X-Y delay is the difference of the delays found for the
two outputs, and the ``centring_*`` cases require it to be zero.

In ``cma_unity_gain`` the check measures the CMA cost instead. The expected file of that case must not
diverge either, so ``test_cma_unity_gain_case_keeps_its_cost`` in ``dv/eq/model/test_cases_model.py``
holds the bit-true and the float64 output of the case to the same limit, in both builds.

The model-only targets run in ``dv/eq/model/test_targets_model.py``, every one on the float64 and on the
bit-true model:

============================ ==================================================================================
Test                         What it measures
============================ ==================================================================================
test_cma_acquisition         CMA from the centre spike on 100 random channels (DGD up to 0.5 symbol): settling
                             time, final SNR and degenerate end states, and the channels that end with the
                             outputs a symbol or more apart, with their DGD and row moves
test_cma_acquisition_range   CMA acquisition as in test_cma_acquisition on 100 random channels at each of two
                             QPSK input levels, 32 and 48 LSB rms per axis at the symbol instants
test_cma_acquisition_layout  The same in the 12-lane build at 32, 45 and 48 LSB rms per axis, recorded on its
                             own as ``eq_model/test_acquisition_layout``
test_xy_phase                X-Y output phase difference at the end of the 100 runs of test_cma_acquisition
test_row_centring            X-Y delay at the end of 100 further random channels with DGD up to 0.3 symbol,
                             and the row moves made by windows that end after the acquisition bound of 3,840
                             beats, on these channels and on the tracking runs
test_rotation_penalty        SNR penalty of a 50 krad/s rotation against a still polarization, CMA and AUTO
test_dd_above_cma_16qam      DD against CMA in 16QAM at equal step
test_dd_frequency_offset     DD at frequency offsets up to ±Rs/8 with linewidth × T of 1e-4
============================ ==================================================================================

Every run has CTRL.XY_ALIGN and CTRL.CENTRE set, as after reset. ``make test`` records test_row_centring
on its own (``eq_model/test_row_centring``) and the rest of the model's tests together.

Unit testbenches
----------------

=================== ======================================================================================
Testbench           What it checks
=================== ======================================================================================
tb_cpr_eq_ingress   handshake, history, window tags, report and last flags, settings copies, AUTO count and
                    restart, reset, against a cycle model in the testbench
tb_cpr_eq_fir       all outputs of the FIR against ``fir_vectors.py`` with stalls, bubbles and a reset,
                    extreme taps and samples
tb_cpr_eq_error     the tracker's recursions and the errors over sequences of beats against
                    ``error_vectors.py``, with window boundaries that change settings, QPSK and 16QAM, CMA and
                    DD, held estimates and zero input
tb_cpr_eq_grad      window sums and decisions against ``grad_vectors.py``, windows of 64 to 1024 beats, LOS,
                    reload, reinitialization, the degeneracy compare at equality and just above it at
                    each lag, the skip after a reinitialization or a move, and neighbouring windows whose
                    settings differ
tb_cpr_eq_taps      the update, saturation at both ends, pending spans, tap reset inside and outside them, tap
                    writes and reports against ``taps_vectors.py``, and row centring on written profiles:
                    both rules in both directions, ties, limits below four, rows without energy, also
                    after smoothing of small negative taps, negative centroids, a unity spike at every
                    position, rows at full scale of either sign, a row and its negation, a move replaced
                    by a tap reset, no move in frozen, LOS, reload, reinitialized or centring-off windows,
                    and the ``moved_o`` pulse
tb_cpr_eq_regs      all registers and strobe patterns, PSLVERR rules, reports with CLEAR in the same
                    cycle, counter saturation, ``CENTROID`` held by reports of frozen windows and resets in
                    mid-transfer, against a model in the testbench
=================== ======================================================================================

Formal
------

``make formal`` runs the proofs of the equalizer beside those of the engine. Each property is written as a
clocked assertion of one expression for SymbiYosys, and as concurrent SVA in the simulation run of the same
harnesses (``formal/eq/tb_cpr_eq_fv.sv``).

======================= ========= =========================== ===============================================
Run                     Depth     Harness                     Property
======================= ========= =========================== ===============================================
cpr_eq_order.prove      unbounded Skeleton with the real      Two freely chosen beats are each delivered
                                  ingress, stall rule and     once, in order, with all samples in place.
                                  output unit, and a
                                  two-stage stand-in for the
                                  FIR
cpr_eq_taps.prove       unbounded Tap bank driven by the real Pending spans do not overlap, a window has at
                                  ingress                     most one load, and a load comes only at an
                                                              accepted beat.
cpr_eq_taps.changes     unbounded Tap bank driven by the real The accumulators change only at a report-beat
                                  ingress                     load, an accepted write or a tap reset outside
                                                              a pending span.
cpr_eq_taps.adapt       unbounded Tap bank driven by the real At most one change from adaptation between two
                                  ingress                     window boundaries.
cpr_eq_taps.moves       unbounded Tap bank driven by the real At most one row move between two window
                                  ingress, with results as    boundaries.
                                  the correlator gives them
cpr_eq_top_order.prove  unbounded Real 12-lane top            The port rules in and after reset.
cpr_eq_top_order.bmc    20 cycles Real 12-lane top with the   All lanes in place, each marked beat delivered
                                  centre spike                once and in order, the latency of 7, and at
                                                              most 8 beats in flight.
``*.cover``             bounded   All of the above            The harnesses reach their interesting states
                                                              within the depth of the run.
======================= ========= =========================== ===============================================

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
``dv/eq/coverage_exclusions.txt`` holds no exclusion. ``make mutants`` plants each row of
``dv/eq/mutants.tsv``, a one-line RTL fault drawn by ``scripts/mutants.py``, in a copy of the RTL and runs the
row's test against it.

The top-level cases step only windows with an input power per beat between about 4,300 and 490,000. Their step
shift is 4 or more, except in a stretch of ``full_scale_input`` that steps with 2 in the full build and 0 in
the 12-lane build. The step of weaker inputs and the input power held at 2^20 - 1 are reached by the unit
testbenches of the tap bank and the correlator only.
