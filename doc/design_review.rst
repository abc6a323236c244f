Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had no part in it and who had only the
requirements and the plan. The second and third reviews covered later changes to the plan in the same way.
The last section covers the changes that reached the RTL without a review of their own, and it also lists the
cases that were tried there and held. For every failing case the design was changed unless the table gives
the reason for none, and the last column names the test or run that covers it.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The equalizer settles Y a quarter turn from X. The fourth power cannot see it, and with one joint
       quadrant Y stays wrong forever.
     - high
     - A slip quadrant per polarization, applied after the final multiply by swapping and negating. A
       polarization alone is corrected when the same rotation is seen at two consecutive pilots.
     - Unit test of the slip corrector (``tb_cpr_unwrap``) and the ``target_pol_*`` cases. Three of the
       twelve offsets were corrected one or two pilots late until the judgement of entries 14 and 15
       replaced the agreement test of entry 9.
   * - 2
     - At Q = 9 dB a QPSK pilot is wrong about once in 200, so a rule that needs both polarizations to agree
       misses about 1 percent of real slips at the first pilot.
     - high
     - The common rotation is the quadrant of the sum of the two derotated pilot vectors.
     - ``target_slips_p32`` (200 slips) and ``target_slips_p64`` (100 slips).
   * - 3
     - A frequency update applied a fixed number of cycles after its beat lands on a beat that depends on the
       gaps, so bit-true expected values cannot match, and μ = 2^-3 is unstable.
     - high
     - Each update is applied exactly K = 18 accepted beats later through a register queue, with μ at most
       2^-5.
     - ``freq_loop_gaps_a``, ``_b``, ``_c`` and ``freq_loop_backpressure``, whose expected files are
       identical.
   * - 4
     - Look-ahead waiting counted in pipeline cycles makes a stall inside an input gap change the soft
       values, which no model can predict.
     - high
     - The ingress counts idle input cycles, stalled or not, and tags a beat near when there were at most
       GAP_SLACK. Beat m uses beat m + 1 exactly when that beat is near.
     - ``gaps_0_to_4`` and ``gaps_stalled``, which must give identical output.
   * - 5
     - On all-zero input the arg is whatever the CORDIC returns, so the frequency estimate drifts and pilots
       count false slips.
     - high
     - The arg of zero is 0. Below a signal threshold a beat contributes nothing to the frequency loop and its
       pilots are not judged.
     - ``all_zero`` and ``freq_loop_zero_input``.
   * - 6
     - APPLY with no following frame start leaves every shadow write refused until reset.
     - medium
     - A pending APPLY can be cancelled until a beat is tagged, and while the engine is unsynchronized APPLY
       takes effect at the next accepted beat.
     - ``apply_rules``.
   * - 7
     - After an estimator-settings switch, the beat before it would look ahead into scans made with the new
       β, and a new U shift would leave the state at the old scale.
     - high
     - The beat before the switch is finished without look-ahead, and the state is rescaled by the U-shift
       difference with saturation.
     - ``lag_sweep`` switches β, D and the U shift at frame starts in lanes 33 and 20, and ``mode_switch``
       switches QPSK and 16QAM with them. The filter's one-LSB comparison with the direct form across a
       switch is run on the model only.
   * - 8
     - With one multiply or one add per stage each scan level takes two cycles and the total latency
       reaches 46 to 53 cycles.
     - high
     - A stage may be one fused multiply-add, one wide add or two CORDIC iterations. The filter takes 16
       cycles and the engine 38.
     - Latency checked by ``noise_free_qpsk``. Timing at 360 MHz by ``make synth``, where the filter still
       misses the clock with ideal clocks and no buffer repair (a listed known issue).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 9
     - Y slips by half a turn while X is right. The two pilot vectors cancel, the summed decision is random,
       and three times in four both quadrants move, which spoils X too. Recovery has no bound.
     - high
     - An agreement test on the two pilot vectors. When they disagree no common rotation is taken, and each
       polarization is corrected alone at the second consecutive pilot with the same rotation.
     - ``tb_cpr_unwrap`` and the ``target_pol_*`` cases. The agreement test passed falsely on about 13
       percent of pilots for a quarter-turn offset at Q = 9 dB, so three of twelve offsets were corrected
       late. It was replaced by the choice between the best common rotation and the best pair of own
       rotations (entries 14 and 15), and all twelve ``target_pol_*`` cases now meet their target, with the
       ``target_offsets_*`` cases and the model's Monte Carlo self-test beside them.
   * - 10
     - Near the edge of the range the frequency loop can settle Rs/4 away. Pilots 32 or 64 symbols apart
       then see whole turns and every monitor looks healthy.
     - high
     - Δ is held modulo a quarter turn per symbol, in [-Rs/8, Rs/8), so a wrong-sign pull wraps back into
       range and the next pilot corrects the remaining quadrant.
     - ``freq_loop_edge`` in the RTL, and the model's self-test over five starts at 0.98 and 0.99 Rs/8.
   * - 11
     - A switch from 16QAM to QPSK at a frame start in lane 1 applies the QPSK terms with the smaller 16QAM
       U shift for the rest of that beat, and the filter state overflows.
     - high
     - From the frame-start lane to the end of that beat the larger of the old and new U shifts is used.
     - ``mode_switch`` (16QAM to QPSK at lane 1) and ``tb_cpr_modrem``.
   * - 12
     - A demapper that waits for out_valid before raising out_ready deadlocks a rule that stops the pipeline
       whenever out_ready is low.
     - high
     - The pipeline stops only when the two-entry output buffer is full.
     - ``wait_valid_sink``.
   * - 13
     - A resynchronizing frame start at lane 8 puts pilots at lanes 0, 8 and 40, one more than
       ceil(LANES/32) slots hold, and a slip waits 63 symbols for the next pilot.
     - high
     - ceil(LANES/32) + 1 pilot slots, judged in lane order.
     - ``frame_starts``.

Third review
------------

The changes made to close the clock (the CORDIC stages, the slip corrector's pipeline and the filter's beat
loop), the new pilot judgement and the filter's wider arithmetic were reviewed before their RTL, in the same
way, by a reviewer who had only the requirements and the changed design. The reviewer also checked by
simulation that the restructured CORDIC gives the same angles as the specified iterations (2.2 million random
vectors and every corner pair), that no value of the new widths can wrap, and that the latency stays at 38
cycles.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - Noise gives X an own rotation of 1 at a pilot judged common, which leaves a pending difference of 1.
       A common quarter-turn slip before the next pilot then confirms it, the common judgement is vetoed, X
       moves alone and Y is corrected a pilot interval late. About 0.5 percent of common slips at Q = 9 dB.
     - high
     - A pilot whose two own rotations agree is always judged common. A confirmation only vetoes a common
       judgement that the margin test would give.
     - ``test_pilot_judgement_common_slips_monte_carlo`` (40,000 events a size), ``target_slips_p32`` and
       ``target_slips_p64``.
   * - 15
     - After a quarter-turn offset of one polarization, the other one is moved at the first pilot in about
       1.5 percent of events, when noise leaves the pair's margin below the threshold.
     - medium
     - None. One pilot cannot always tell the two events apart, and a larger margin would miss common slips.
       The specification states the limit of 2 percent.
     - ``test_pilot_judgement_single_polarization_monte_carlo`` and the ``target_offsets_*`` cases. In
       ``target_offsets_mid_p64`` 2 of 84 offsets (2.4 percent) move the other polarization, a listed known
       issue, because 84 offsets cannot tell the rule's 1.9 percent from the limit.
   * - 16
     - With 18-bit coefficients the filter is 1.6 output LSB from the direct form at β = 255/256 with a
       constant full-scale U, whatever the guard bits, because of the table's rounding.
     - medium
     - 20-bit coefficients (``BETA`` bits 19:0) and six guard bits.
     - ``test_filter_within_one_lsb_of_direct_form``, whose grid now includes constant full-scale U. It
       checks the 48-lane build only. The 12-lane build is 1.55 LSB off in the same case, because its loop
       gain 1/(1 - β^12) is about 22 (a listed known issue).
   * - 17
     - A RESTART and an APPLY that changes the U shift land on one beat, and both the cleared state and the
       rescaled copy claim the start of the beat loop.
     - medium
     - The restart's cleared state takes precedence.
     - ``restart_on_shift_switch`` and the filter's unit vectors.
   * - 18
     - The rescaled copy of a saturated state could round the wide sum instead of the saturated state
       (2^26 + 1000 with a shift larger by one).
     - low
     - The copy rounds the saturated state, as the switch rule says.
     - ``beta_max_shift_rescale`` and the filter's unit vectors.
   * - 19
     - The restructured CORDIC text did not say where a zero vector is handled, and without the special case
       (0, 0) gives an angle of 1136.
     - low
     - The fold stage flags a zero vector and the last stage gives 0.
     - ``tb_cpr_unwrap`` and ``all_zero``.
   * - 20
     - The text said the pair's margin is 0 exactly when the own rotations agree, which is false on the axes.
     - low
     - Sentence corrected.
     - none needed
   * - 21
     - The interface still gave the filter state as 24 bits.
     - low
     - Corrected.
     - none needed
   * - 22
     - Without any offset, noise alone moves a quadrant at about 5e-5 of pilots at Q = 9 dB, so a slip count
       of zero cannot be expected.
     - low
     - The rate is stated in the specification.
     - ``test_pilot_judgement_single_polarization_monte_carlo`` prints it.

Reset assertion review
----------------------

The neighbours of the engine run on the same clock and are not reset with it, but the assertion of ``rst_ni``
reached the ports through the synchronizer and the reset tree at any point of the cycle, untimed. The mend
(assertion in step with the clock, ports gated by ``rst_ni``, release through the synchronizer) was reviewed
twice by reviewers who had only the requirements, the interfaces and the changed design, the second time after
the gating replaced a check through the clear arcs.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With the assertion timed through the flip-flops' clear arcs, PRDATA and PSLVERR carried the check,
       although the APB master reads them only with PREADY high. The routed compensator met it by 11.7 ps, and
       its placed netlist missed it by 270 ps.
     - medium
     - ``rst_ni`` gates the APB outputs, ``in_ready_o`` and ``out_valid_o`` directly (entry 2).
     - The reset rows of the layout check (``make pnr``).
   * - 2
     - No step of the layout flow times the clear arcs, so the reset tree (about 835 ps through 11 buffer
       levels in the compensator) was sized for slope only, and the margin at the ports was whatever the layout
       gave.
     - medium
     - The top gates the handshake and APB outputs with ``rst_ni`` itself, so the assertion reaches them
       through a few gates on an ordinary timed path that every step of the flow sees. The constraints false-
       path only the release.
     - The reset rows of the layout check (``make pnr``).
   * - 3
     - The rule set no minimum low time. A pulse that ends before the next edge can clear the synchronizer
       partly while the neighbours see the ports high again at that edge.
     - medium
     - ``rst_ni`` stays low across at least the next rising edge (interface, section "Reset").
     - None possible in simulation, which has no delays. The interface states it.
   * - 4
     - No top-level case offered a beat or an APB access across the fall. The stream source lowered
       ``in_valid_i`` with ``rst_ni`` and the APB master was idle.
     - low
     - A reset line can hold the next beat offered across the fall and an access in its access phase, which the
       low PREADY holds until the first cycle after the release.
     - ``reset_held_transfers``, with cover points for a beat and for a read and a write offered at the first
       edge after the fall.
   * - 5
     - A beat waiting in the output buffer with ``out_ready_i`` low disappears at the edge after the fall,
       although the stream rules said that ``out_valid_o`` stays high until the beat is delivered.
     - medium
     - The stream rules say that a fall of ``rst_ni`` takes the waiting beat back.
     - The interface, and the testbench's port rules, which stop at reset.
   * - 6
     - The first form of the layout check took one worst slack from ``rst_ni`` to all outputs, so a single
       output left ungated would still pass.
     - medium
     - The check finds through the clear arcs every output that the clears behind the gates can change, and
       fails on any of them without a timed path from ``rst_ni``.
     - ``make pnr``, and a static timing run of the synthesized compensator without the gates, which lists 36
       such outputs.
   * - 7
     - A release just after an edge, inside the synchronizer's removal window, can be taken one edge early, and
       the interface gave only the third edge or later.
     - low
     - The interface gives the second to the fourth edge.
     - None possible in simulation.

The reviewers found sound: no gated output can pulse at the release, because every value behind the gates is
already 0 while the internal reset is low; the data fields of the output beat come from registers without
reset and do not change at the fall; an access completed at the edge before the fall counts as made before the
reset, and one still waiting is held by the low PREADY; synthesis cannot remove the gates, because ``rst_ni``
is a primary input; the formal harnesses and the port assertions of the testbenches stay true; and the budget
of 555 ps in, a few gates and 555 ps out leaves about 1.4 ns at the slow corner.

Late-lane retiming review
-------------------------

With the placement estimate of synthesis, the path from the late lanes' start register through their
multiply-add and saturation into their F row missed the clock by 12.3 ps. The lanes now spread the
multiply-add over two stages, with the filter's latency and values unchanged. The changed design was reviewed
before its RTL by a reviewer who had only the requirements, the interface and the design document. The
arithmetic was worked in exact integer scripts (300,840 operand sets, many near both saturation limits), and
the loop, the late lanes and the window in a cycle model with random gaps and stalls.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The first text wrote the late product as mulr(f, b[k + 1]) and said only that the register is loaded
       at the loop's edge. Read literally, it holds the state f and not the start state that the loop selected.
       On a restart after f = 5,000,000 (β = 255/256, U = 500 in every lane), lane 16 must be 527,328, and f
       gives 5,205,472. A switch that raises the U shift by 8 must give 545,602 from the rescaled copy.
     - medium
     - The text names the start state s that the loop selected for the beat (0, the copy or f), registered at
       the edge that ends the loop's cycle.
     - ``restart_mid_traffic``, ``restart_on_shift_switch`` and ``beta_max_shift_rescale`` (48 lanes), and the
       filter's unit testbench.
   * - 2
     - The second stage's sum spans -73,400,241 to 73,397,174 and needs 28 bits. Formed in 27 bits, f =
       2^26 - 1, b = 2^20 - 1 and P = 2^22 give -62,914,625 instead of 67,108,863 (527 of the 300,840 sets).
     - low
     - The text gives the widths: the rounded product fits 27 bits, and the sum is formed in 28 bits before
       it saturates.
     - The filter's unit testbench, whose vectors saturate F with full-scale input and a pole near one.
   * - 3
     - The text did not say at which stage the window reads F, so "one stage before the window reads it"
       could not be checked from the text alone.
     - low
     - The filter's stage plan check fails the elaboration unless the late lanes land at least one stage
       before the window.
     - Elaboration of both builds (``make lint``, ``make elab``).
   * - 4
     - In the 12-lane build D_MAX is N - 1 = 11, so it has no late lanes, and ``make pnr``, the equivalence
       check of the routed netlist and the 12-lane cases never see the split.
     - low
     - The text says so. The split is timed by ``make synth`` and checked in the 48-lane cases.
     - ``make synth``, the 48-lane top-level cases and the filter's unit testbench.

The reviewer found sound: sat(mulr(s, b) + P, 27) with the product rounded in the first stage is step 4
exactly, and three two-stage forms matched it on every operand set; the rounded product stays within 27 bits
and needs no saturation of its own; a successor lends only F'[0] to F'[15], which are formed in the loop's
cycle; stalls and gaps between the two stages change nothing, because every stage advances together; a
restart or a switch on the beat or its neighbours reads only lane N - 1 and the copy, which the change does
not touch; and the latency stays at 16 cycles in the filter and 38 in the engine.

Review after the RTL
--------------------

These changes were reviewed after their RTL had landed, on the RTL of release 1.0. Concrete cases were worked
through the design text and checked against the RTL and the tests. An entry with severity "none" records a
case that was tried and held. The filter's unit testbench and the top-level cases ``frame_starts``,
``lag_sweep``, ``restart_on_shift_switch``, ``restart_mid_traffic``, ``freq_loop_gaps_a`` and ``monitors``
were run on this RTL and passed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - The frequency error estimator is a unit of its own beside the filter. With beats back to back and the
       loop on, beat m leaves modulation removal 6 cycles after it entered the derotator, and its update
       leaves the estimator 11 cycles later. It is first needed 18 cycles after beat m, when beat m + 18
       enters and forms the offset of beat m + 19, so it is a cycle early. Gaps only make it wait longer in
       the queue. No failure found.
     - none
     - None needed.
     - The assertion ``a_loop_update_in_time`` of ``cpr_top``, ``tb_cpr_freq_est``,
       ``freq_loop_gaps_a`` (no gaps), ``freq_loop_backpressure`` and
       ``test_freq_loop_update_lands_k_plus_one_beats_later``.
   * - 24
     - The monitors are a unit of their own, and the mean squared phase error is given as two window sums
       that software divides. At the largest window (W = 15) with every pilot component saturated at 127, a
       window closes in the beat that brings its count to 2^15 and holds at most 32,770 judged pilots, each
       adding at most 2 * 254^2 = 129,032. A sum then reaches 4,228,378,640, below 2^32, so it cannot wrap.
       No failure found.
     - none
     - None needed.
     - ``monitors``, ``tb_cpr_monitors``, ``test_monitor_window_clear_and_saturation`` and the assertion
       ``a_window_sums_no_wrap``.
   * - 25
     - The signal test compares ``|Er| + |Ei|`` of the differential sum with the threshold, not the
       magnitude of E, so the threshold moves by up to 3 dB with the angle of E. A noise-free QPSK beat at
       amplitude 45 and the reset U shift has U = 500 in every lane and ``|E|`` = 48 * 500^2, near 2^23.5,
       against 2^16 for the reset threshold, so signal and loss of signal lie much more than 3 dB apart. No
       failure found.
     - none
     - None needed.
     - ``all_zero``, ``freq_loop_zero_input``, ``test_zero_input_holds_delta_and_counts_no_slip`` and
       ``test_status_signal_readback``.
   * - 26
     - RESTART was added. Cases tried on the RTL: an update of an earlier beat that reaches the derotator in
       the cycle the restart beat enters is dropped, and so is every later one, while the restart beat's own
       update is first used K + 1 beats later. A restart that also switches the estimator settings loads the
       new DELTA and starts the filter from 0 (entry 17). The beat before the restart beat is finished
       without look-ahead. An APPLY that is pending but not tagged is tagged to the restart beat, as for an
       unsynchronized engine. No failure found.
     - none
     - None needed.
     - ``restart_mid_traffic``, ``restart_on_shift_switch``, ``test_restart_equals_a_fresh_start``,
       ``test_restart_with_apply_loads_delta_despite_keep_delta`` and
       ``test_restart_pending_status_and_second_write``.
   * - 27
     - An estimator switch loads Δ from ``DELTA`` unless ``KEEP_DELTA`` is 1, and ``KEEP_DELTA`` resets to 0.
       With the loop locked at 0.05 turn per symbol and ``DELTA`` left at 0, an APPLY that changes only
       ``MODE`` also switches the estimator group. Δ then returns to 0 at that beat, and the loop has to pull
       in again (about 40/μ beats, 1,280 at μ = 2^-5) while the phase estimate is unusable. The updates of
       the 18 beats before the switch are still added to the loaded value, so a load during pull-in does not
       land exactly on ``DELTA``.
     - low
     - None in the RTL, which does what the interface specifies. The interface now tells software to set
       ``KEEP_DELTA`` before an APPLY that is not meant to move Δ while the loop runs.
     - ``freq_loop_edge`` and ``freq_loop_gaps_a``, which switch with ``KEEP_DELTA`` 0 and 1.
   * - 28
     - The plan allowed one frame-start bit a beat, and the engine acts on the lowest one. In
       ``frame_starts`` a beat that starts a frame at lane 3 also marks lane 30, and one that starts at lane
       0 also marks lane 47. Only lanes 3 and 0 restart the pilot count. No failure found.
     - none
     - None needed.
     - ``frame_starts`` and ``tb_cpr_ingress``.
   * - 29
     - The filter registers the first scan weight b[1] a cycle ahead, from modulation removal's early switch
       flag. Cases tried: a beat right behind the switching beat has its weight registered at the edge where
       the active set flips, and takes it from the register port, because the select also looks at the
       switching beat at the filter input. With a bubble in between, the follower takes the new active set.
       Under a stall the flag and the register hold together. A shadow write between APPLY and the switch is
       refused, so the register port holds still. No failure found. The one-hot selects of modulation
       removal that came with this change were taken out again and leave nothing behind.
     - none
     - None needed.
     - ``tb_cpr_wiener``, the assertions ``a_first_power_of_beat`` of the filter and
       ``a_shadow_stable_while_pending`` of the registers, ``lag_sweep``, ``mode_switch`` and
       ``restart_on_shift_switch``.
   * - 30
     - The output beat's flags, pilot mask and frame-start vector are held at 0 while ``out_valid_o`` is low.
       After release with every flip-flop at X, the gate is driven by the output buffer's occupancy, which is
       reset, so the flags are known. While a beat waits for ``out_ready_i`` they come unchanged from the head
       register and stay stable. No failure found.
     - none
     - None needed.
     - The top-level testbench's check of the control outputs after release, the six cases of ``make gls``,
       ``wait_valid_sink`` and ``backpressure_random``.
   * - 31
     - ``ID`` now reads 0x4350_5210, the block "CPR" in bits 31:8, major revision 1 and minor revision 0. The
       fields of the interface give exactly this value, and the RTL, the model, the register header and the
       tests agree on it. No failure found.
     - none
     - None needed.
     - ``apply_rules`` and ``tb_cpr_regs``.
