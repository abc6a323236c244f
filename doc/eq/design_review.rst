Equalizer design review
=======================

The plan of the equalizer was reviewed before any design work by reviewers who had no part in it and who had
only the requirements and the plan. Its five faults (E1 to E5) were fixed in the plan. The detailed design,
with its arithmetic, window timing and register rules, then had a separate review before its RTL, again by
a reviewer who had only the requirements and the design documents. For every failing case the design was
changed unless the table gives the reason for none, and the last column names the test or run that covers
it.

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
   * - E1
     - The FIR as first written, y(n) = Σ h(k) x(2n - k + c), reads samples 2n + 5, so lanes 46 and 47 need
       four samples of the next beat. Waiting for them makes the latency depend on gaps, and the causal
       alternative puts the centre spike between symbols.
     - high
     - The causal form y(n) = Σ h(k) x(2n + 1 - k) with N - 2 samples of history. The centre tap lands on an
       even sample, and output lane n of beat m is symbol 48m + n - 2.
     - ``centre_spike_back_to_back`` and ``centre_spike_gapped``: noise-free input with the centre spike,
       back to back and with gaps, bit-exact against the input delayed by two symbols, lanes 46 and 47
       included; the FIR unit testbench.
   * - E2
     - θ = arg(Σ z^4) / 4 lands an eighth of a turn off, because correctly derotated QPSK and inner or outer
       16QAM symbols have a negative real fourth power. DD decisions then become coin tosses.
     - high
     - θ = arg(-S) / 4, the carrier recovery engine's sign convention.
     - ``auto_switch_qpsk_freq``, ``auto_switch_16qam_freq``, ``register_switch_cma_dd_qpsk`` and
       ``register_switch_cma_dd_16qam``: DD from a converged CMA state with a frequency offset and phase
       noise, output SNR does not fall at the switch; the error unit testbench.
   * - E3
     - CMA and per-polarization DD leave each output row's phase free. A retarder
       diag(e^(jπ/8), e^(-jπ/8)) gives outputs an eighth of a turn apart, and the carrier recovery engine's
       joint fourth-power estimate then cancels.
     - high
     - Each window the tap bank turns the Y row by a fraction of the mean X-Y phase difference, so Y follows
       X. The residual X-Y phase is a stated target.
     - ``retarder_xy_phase`` and ``random_unitary_xy_phase``, with the X-Y phase measured by the target check,
       and the model's X-Y phase test.
   * - E4
     - Leakage during a long loss of signal drives the taps to zero. Zero taps give zero error and zero
       gradient, so CMA never restarts when the signal returns.
     - high
     - No update, leakage included, in a window whose input power is below a threshold (counted). In CMA and
       AUTO the centre spike is reloaded when output power falls below a floor while input power is normal.
     - ``loss_of_signal_return``: many windows without signal mid-stream, taps unchanged (read back), output
       recovers, counters as the model says.
   * - E5
     - With G = K_u a pause lets window j + 1's update overwrite window j's pending one. A tap write or tap
       reset in the pending span is overwritten by a set formed from the old taps.
     - medium
     - G > K_u. Tap writes are refused with PSLVERR while an update is pending. A tap reset or a degeneracy
       reinitialization replaces the pending set and lands on the same beat.
     - ``pending_tap_write_and_reset``: tap write and tap reset in the pending span and a long input pause at
       a window end, against the model; the tap bank unit testbench.

Review of the detailed design
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - AUTO's count restarted at the first window after an update was formed. Formation comes 53 advancing
       cycles after a window's last beat, so with WINDOW.AUTO = 1 and a reload in window 0, window 1 ran DD
       on a continuous stream and CMA after a pause of 60 idle cycles, for the same accepted beats.
     - high
     - The restart event of a reload or reinitialization is raised at the window's report beat, which falls
       inside the next window whatever the gaps, so the count restarts from window j + 2.
     - ``gap_stall_same_a`` to ``_c`` (same stimulus under three gap patterns, identical output), and the
       ingress unit testbench.
   * - R2
     - The degeneracy test at lags + and - never fired at the default RHO = 128, because those sums have one
       term a pair while the powers have two. In a perfect lag-1 degeneracy at nominal QPSK,
       256 times the squared lag sum is 2.7e11 against RHO P_X P_Y = RHO 4.2e9.
     - high
     - The lag sums are doubled before the test.
     - The correlator unit testbench, with a Y row shifted by one symbol.
   * - R3
     - A tap write or tap reset that completes while an accepted beat waits in a stall would have reached
       that beat if the FIR read the accumulators when the pipeline moved on.
     - medium
     - The FIR's tap register is loaded only at acceptance, from the accumulators' next value. The interface
       says that a change during a stall reaches only later beats.
     - The tap bank unit testbench.
   * - R4
     - A floored step H - ((g + leak) >>> μ) walks every tap by half an LSB a window. At μ = 31 any negative
       gradient steps by -1, so the taps drift by a tenth of unity in 0.15 s at G = 64.
     - medium
     - The step, the leak and the X-Y turn are rounded.
     - The tap bank unit testbench at μ = 31 (taps stay put).
   * - R5
     - A Y row equal to the X row shifted by four taps (two symbols) still fits the taps, and lags of two
       symbols are not correlated, so that degeneracy goes unseen.
     - medium
     - None. The specification names lags -1, 0 and +1, and the subset pairs give those three. The
       acquisition target checks the end states of 100 random channels for degeneracy.
     - The model's acquisition test (``test_targets_model``).
   * - R6
     - The X-Y turn at XY_SHIFT = 0 and G = 64 is unstable. The turn lands 56 beats into the next window, and
       the magnitude of the loop's poles reaches 1.056.
     - low
     - XY_SHIFT = 0 acts as 1, which puts the poles at 0.75.
     - The tap bank unit testbench.
   * - R7
     - The differential u saturates per part above 64 LSB per axis, which biases ω (75 MHz at 70 LSB per axis
       and 10 degrees a symbol).
     - low
     - None in the arithmetic. The tracker is specified for outputs of up to 64 LSB per axis, and the R2 and DD
       levels are chosen in that range.
     - "Butterfly equalizer design", section "Frequency".
   * - R8
     - The fourth power's first product needs 21 bits, not 20 (v = (-512, -512) gives 2^19).
     - low
     - The width was corrected.
     - The error unit testbench at full scale and ``full_scale_input``.
   * - R9
     - Loss-of-signal windows used up AUTO's CMA windows, so a new channel after a long loss was met in DD with
       stale taps.
     - low
     - A loss-of-signal window is a restart event of AUTO's count.
     - ``loss_of_signal_return``.
   * - R10
     - The CMA error shift was placed in two registers.
     - low
     - The register map was corrected (``TRACK.CMA_SHIFT``).
     - ``register_map``.
   * - R11
     - LOS and FLOOR were called mean powers, but they compare per-beat sums over the subset lanes.
     - low
     - The wording was corrected.
     - ``loss_of_signal_return``.
   * - R12
     - The symbol offset of two holds only for 11 taps.
     - low
     - The offset is stated as (N - 3) / 4 symbols.
     - "Butterfly equalizer design", section "Butterfly FIR".
   * - R13
     - A 16-bit window count saturates after 11.7 ms at G = 64.
     - low
     - ``WINDOW_COUNT`` is 32 bits and wraps.
     - ``register_map``.

The reviewer also worked the latency budget against K (53 advancing cycles of 56, one fewer than with row
centring), the pending span across stalls and long pauses, every width of the arithmetic apart from the two
above, the CMA and DD gradient signs, the sign of the X-Y turn, the θ convention and the sign and range of the
frequency estimate, and found them sound. The reviewer did not simulate the accuracy, acquisition or tracking
targets.

Row-centring review
-------------------

Row centring moves whole rows of taps by one symbol, so that CMA cannot leave the X and Y outputs a symbol
or more apart. Its detailed design was reviewed before its RTL by a reviewer who had only the requirements,
the plan of the equalizer and the two design documents, and who worked the cases by hand and ran the rule
alone in a short script. The review of the plan had already found C2 (below). Each later finding changed the
design documents as the table says.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C2
     - With half a symbol of differential group delay, correctly aligned rows have centroids up to one tap
       apart and rows a symbol apart can be as close as one tap, so a Y limit of 1.5 taps leaves a Y row
       skewed and a lower limit moves aligned rows while a rotation sweeps them.
     - high
     - The Y limit is one tap after reset, and the rule and its target are specified for a group delay of
       up to 0.3 symbol (0.4 tap of margin each way). Larger group delays are reported, not bounded.
     - ``test_row_centring`` (model, 100 channels up to 0.3 symbol and the 50 krad/s case),
       ``test_cma_acquisition`` (reports the skewed channels), ``centring_y_late``,
       ``centring_dgd_no_shift``.
   * - R14
     - With an X limit of one tap the X test has no hysteresis. A channel delay near half a symbol puts the
       X centroid near one tap off centre. A move at +1 tap plus a little lands at -1 tap plus a little,
       and a small dip then moves the rows back. A script of the rule alone, with a 50 krad/s sweep of
       0.6 tap, made about 500 moves in 20,000 windows.
     - high
     - The X limit is 1.5 taps after reset (``CENTRE.TC`` = 6), so a move lands at least half a tap
       inside the limit on the other side and a sweep of 0.6 tap cannot move the rows back.
     - ``centring_dgd_no_shift`` (one sample of extra delay, 0.3 symbol of group delay, a slow rotation),
       ``test_row_centring`` (channel delays across a symbol).
   * - R15
     - A limit below one tap moves a row back and forth in every window, because a move changes the
       centroid by two taps. The degeneracy test then never runs again.
     - medium
     - Values of ``TC`` and ``TD`` below 4 act as 4.
     - Model self-test of the limits, ``register_map``.
   * - R16
     - The correlator and the tap bank decide window j after the first beat of window j + 1 has reached
       them, so a setting loaded from that beat could steer window j's decision.
     - medium
     - Each decision of a window uses the settings of that window, which travel with its result (stated in
       "Butterfly equalizer interface", section "Requests that meet").
     - ``soak_mixed``, whose settings writes run during traffic at random beats, some of them in the last
       beats of a window, and the correlator's unit testbench, with neighbouring windows whose settings
       differ.
   * - R17
     - The two documents disagreed on whether the window after a replaced move is tested for degeneracy.
     - low
     - The window after a report that carried a move or a reinitialization is not tested, whether or not a
       ``TAP_RESET`` replaced the update.
     - Model self-test of the skip.
   * - R18
     - ``SHIFT_COUNT`` could be read as counting two for a move of both rows.
     - low
     - It counts windows that moved a row.
     - ``centring_x_off_centre``.
   * - R19
     - D named both the X-Y phase difference and the centroid difference, the moves were written on the
       rounded taps, and the text said a row of zero energy never moves.
     - low
     - The centroid difference is D_c, the moves act on the accumulators H, and a row of zero energy never
       causes a move but moves with the X row.
     - Model self-tests of the rule.
   * - R20
     - The stated widths hold only for N = 11, and the widths of D_c and of the products were not given.
     - low
     - N is limited to 15 by the configuration check, and the widths are stated for that limit.
     - Elaboration of both builds.

The reviewer also checked and found sound, for the measure on the raw taps that the design then had: the
widths at N = 11, the sign conventions, ties and zero energy, limits of 63, rows at the edge of the span, the
mirror of a reinitialization followed by a move, the Y test's margin, the claim that the taps cannot change
between a window's last beat and its report beat, the latency budget of 54 advancing cycles, the order of
step, turn, move and tap reset, and the counters. The reviewer left open whether tap energy in the
out-of-band part of the filters can reach the margin, which R21 below answers.

The model's first run of ``test_row_centring`` then showed the measure on the raw taps failing, and the
measure was changed to the smoothed taps. A second reviewer with the same documents reviewed that change
before its RTL and found R22 to R25.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R21
     - On the raw taps, 13 of 100 channels with a group delay up to 0.3 symbol ended a symbol apart in the
       bit-true model, with the centroids of skewed pairs only 0.3 to 1.0 tap apart. The out-of-band part of
       the centre spike gets no gradient, stays at the centre tap of both rows and pulls both centroids
       towards the centre. The plan defines the centroid on the raw taps, so this departs from its formula.
     - high
     - The taps are smoothed by the binomial kernel 1 4 6 4 1, which has a fourfold zero at half the sample
       rate, before their energy is taken.
     - ``test_row_centring`` and ``test_cma_acquisition`` (model), the ``centring_*`` cases.
   * - R22
     - The design's stage table of the centroid unit still described the raw measure read one position a
       cycle.
     - medium
     - The unit reads five positions a cycle and forms the smoothed taps in a separate stage, and the
       table follows it.
     - The tap bank's unit testbench, spikes at every position and full-scale rows.
   * - R23
     - A floor after the smoothing makes q(-g) differ from -q(g), so the measure depends on the row's phase,
       which CMA leaves free. A row a symbol late read 8.36 taps and its negation 8.43, and over all phases
       the reading moved by 0.2 tap at half the nominal gain.
     - medium
     - The division by 256 rounds towards zero.
     - The tap bank's unit testbench, a row and its negation.
   * - R24
     - The margin argument assumed the ideal measure. A move changes a smoothed centroid by 1.66 to 2.36
       taps rather than two, and aligned pairs read up to 0.63 tap apart at 0.3 symbol of group
       delay.
     - low
     - ``test_row_centring`` reports the largest aligned distance, the smallest skewed one and the change of
       the centroid at each move, as the bit-true model measures them.
     - ``test_row_centring``, ``centring_dgd_no_shift``.
   * - R25
     - The review record listed the raw measure's checks as if they held for the new one.
     - low
     - This section says which measure each check was made on.
     - This document.

The second reviewer also checked and found sound: q stays within 8 bits for every tap, the widths of E, M
and D_c are unchanged, a spike at positions 2 to 8 reads its own position and at 1 and 9 within 0.03 tap, a
row without smoothed energy never causes a move, the Y test's margin at the nominal gain, the X test's
hysteresis after a move, and the figures given for the kernel (40 percent of the band outside the signal at
a roll-off of 0.2, 1.4 percent of the power kept at the band edge).

Reset assertion review
----------------------

The neighbours of the equalizer run on the same clock and are not reset with it, but the assertion of
``rst_ni`` reached the ports through the synchronizer and the reset tree at any point of the cycle, untimed.
The mend (assertion in step with the clock, ports gated by ``rst_ni``, release through the synchronizer) was
reviewed twice by reviewers who had only the requirements, the interfaces and the changed design, the second
time after the gating replaced a check through the clear arcs.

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
     - The reset rows of the layout check (``make eq-pnr``).
   * - 2
     - No step of the layout flow times the clear arcs, so the reset tree (about 835 ps through 11 buffer
       levels in the compensator) was sized for slope only, and the margin at the ports was whatever the layout
       gave.
     - medium
     - The top gates the handshake and APB outputs with ``rst_ni`` itself, so the assertion reaches them
       through a few gates on an ordinary timed path that every step of the flow sees. The constraints false-
       path only the release.
     - The reset rows of the layout check (``make eq-pnr``).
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
     - ``reset_fall_mid_transfer``, with cover points for a beat and for a read and a write offered at the
       first edge after the fall.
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
     - ``make eq-pnr``, and a static timing run of the synthesized compensator without the gates, which lists
       36 such outputs.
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

Normalized step review
----------------------

With a step that was a fixed shift of the gradient, the loop gain of a window grew with the input power, the
window length and the subset size, and the reset step rang at unity gain (45 LSB per axis), because an update
lands at beat K of the next window and that window still measures the old taps. No fixed shift covered the
project's channels at 33.5 LSB and unity gain with margin. The step was therefore normalized by the window's
input power, and that design was reviewed before its RTL by a reviewer who had only the requirements, the
plan of the equalizer and the two design documents, and who worked the cases in a short script. The design
then had the factor 1.75 in place of 1.5.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The shift held n + μ only, so a window of 2^10 beats had 16 times the gain of the default 2^6 and rang,
       and the 12-lane build, with a quarter of the subset, had a quarter of the gain.
     - high
     - The shift is p + μ + log2 G - 17, and the per-beat power P already removes the subset size.
     - The tap bank's unit vectors with window lengths 2^6 to 2^10, and ``cma_unity_gain`` in both builds.
   * - 2
     - The table r = round(896 / (16 + u)) took u as the low end of its interval, so r 2^(11 - p) stood for
       1.75 2^16 / P within -1.3 and +6.5 percent, a bias towards the ringing edge.
     - medium
     - The table takes the interval's middle, 16.5 + u, and now stands for 1.5 2^16 / P within -3.6 and +4.0
       percent.
     - The model's scalar check of the step, ``test_normalized_step_against_scalar_integers``.
   * - 3
     - P_in >> log2 G of a 48-lane window reaches 2^20 when every subset sample is -128 - 128j, which wraps to
       0 in 20 bits and then takes the largest step.
     - medium
     - P is held at 2^20 - 1.
     - The gradient unit's vectors, with a window of that input, and the model's scalar check at 2^20.
   * - 4
     - An input range up to 64 LSB per axis was proposed. There the acquisition target was missed in both
       forms of the model (92 and 83 of 100 channels with the first table).
     - medium
     - The range in the interface ends at 48 LSB per axis.
     - ``test_cma_acquisition_range`` at the range's ends.
   * - 5
     - The input range was stated without a run that measures it.
     - medium
     - The model's target tests acquire 100 random channels at each end of the range in both of its forms.
     - ``test_cma_acquisition_range`` (``make test``).
   * - 6
     - The tap bank's header, the test plan and "Targets" still described the fixed step and a 12-lane
       ``STEP`` of its own.
     - low
     - Rewritten for the normalized step, with one ``STEP`` reset for both builds.
     - None needed.
   * - 7
     - The design document gave loop-gain figures for QPSK, 16QAM and DD that no run or derivation in the
       project supported.
     - low
     - Dropped.
     - None needed.

A second reviewer with the same documents then linearized the float form of the update on QPSK and 16QAM
with raised-cosine pulses on an identity channel and ran the delayed loop with noise and the error's
saturation. With the factor 1.75 that gave a CMA gain of 0.86 to 0.95 for the strongest mode in QPSK, 0.63
to 0.67 in 16QAM and 0.46 to 0.49 for DD.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 8
     - The CMA gain grows in proportion to R2 2^(16 - ``CMA_SHIFT``), which the normalization leaves out.
       With the reset ``STEP`` and ``R2.QPSK`` = 6050 the output power swings by 40 percent and never settles.
     - high
     - The interface states the dependence and that a larger R2 needs one more step of ``MU_CMA`` for each
       doubling. The design keeps R2 out of the step, because R2 and the step shifts are both registers.
     - Not tested. Every case runs at the reset R2.
   * - 9
     - At the factor 1.75 the gain was 83 percent of the edge of 8/7. The loop rang, with poles at 0.91, and
       took about 50 windows to settle to 1 percent after a step in gain.
     - medium
     - The factor is 1.5, a gain of about 0.75 to 0.8 and a factor of 1.4 from the edge. The factor 1.25 was
       also run, and missed the acquisition target in the bit-true model (97 of 100 channels at 33.5 LSB).
     - ``test_cma_acquisition``, ``test_cma_acquisition_range`` and ``cma_unity_gain``.
   * - 10
     - P sums both polarizations, so the rows fed by the stronger input get up to 2ρ / (1 + ρ) times the gain.
       At the factor 1.75 a power ratio of 1.8 dB reached the edge.
     - medium
     - The factor 1.5 moves that edge to about 3.5 dB, which the design document states.
     - Not tested. The channels of the cases and of the model's tests are unitary.
   * - 11
     - A ``MU_CMA`` below 4 with G = 64 gives a CMA gain above the edge, and no document said so.
     - low
     - The interface says it.
     - None needed.
   * - 12
     - The range gave no channel, criterion or test, so it could not be verified.
     - medium
     - The interface gives the range as the acquisition target of "Targets" met from reset with ``RHO`` = 32.
     - ``test_cma_acquisition_range``.
   * - 13
     - P reads the newest sample of each subset lane only, so an input with energy on the other samples alone
       reads as a loss of signal.
     - low
     - None. A band-limited input at two samples a symbol has the same power on both samples, and the LOS
       rule reads the same sample.
     - None.
   * - 14
     - The widths of r g and s were not stated.
     - low
     - The design document states them (38 bits, and 0 to 43).
     - The tap bank's unit vectors, with μ up to 31 and windows up to 2^10.
   * - 15
     - The plan of the equalizer still gives the fixed step.
     - low
     - None in the plan. The design documents are the reference for the step, and this section records the
       change.
     - None.
   * - 16
     - The design document used g for both log2 G and the gradient, and n and f for two things each.
     - low
     - log2 G is γ in the window sums, and the leading one and its fraction are p and u.
     - None needed.
   * - 17
     - The 12-lane build has the same gain a window on a quarter of the subset symbols, so its steady state is
       noisier (16QAM CMA at 17 dB reached 17.78 dB against 18.26 dB in the full build, float form).
     - low
     - "Targets" says that the targets are measured in the full build and that the 12-lane taps are noisier.
     - None.

The second reviewer also found sound: the table's error over every P below 2^20, the clamp at full scale, the
step formula against its float form, the ratio of rounded to exact steps (0.97 to 1.01 for μ up to 12), the
ring limit of G / K with complex poles from a gain of 0.27, DD's lower gain, the dead zone of the leak now
rounded on its own, and P and g taken from the same window, so that partial and LOS-edge windows are
normalized alike. The reviewer did not read the RTL or the tests, did not try channels with PMD or
dispersion, DD under a frequency offset, or the interplay with the X-Y turn, row centring and AUTO, and did
not look at timing.

Retimed step review
-------------------

Synthesis with ideal clocks put the step's product r g and its rounded shift 277 ps past the clock, so the
step was spread over one more forming stage, with copies of r and s per part, the rounding bit subtracted in
the next stage and the centroid's products split by halves of their first factor. The changed design was
reviewed before its RTL landed against the requirements, the interface and the design document only, and the
cases were worked in exact integer scripts.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The rounding bit was not defined at the ends of s. Read past the top of r g as 0, s = 43 with
       r g = -47,000 steps by -1 instead of 0, and a bit index taken as s - 1 in six bits reads the sign at
       s = 0.
     - medium
     - The bit is bit s - 1 of r g sign-extended, and 0 for s = 0.
     - The tap bank's unit vectors (μ 0 to 31, windows 2^6 to 2^10, P from 0 to 2^20 - 1), its assertion
       against the unsplit step, and the deliberate test bug that reads the bit one place high.
   * - 2
     - "Subtracted as the carry" allows a carry-in of the bit itself, one LSB off in every tap.
     - medium
     - The text says the bit is subtracted together with the floor.
     - As for 1.
   * - 3
     - The width of the difference in cycle 4 was not given. 38 bits wrap at H = -2^23, r g = 2^37 - 1,
       s = 0, although no reachable r g (36 bits) gets there.
     - low
     - The difference has 39 bits.
     - As for 1.
   * - 4
     - The high three bits of r (3 to 5) read as signed make 5 into -3, and the same holds for the low half
       of M in the centroid's products.
     - low
     - Every low part is unsigned, and only the top part of a signed factor carries the sign.
     - As for 1, and the row-centring profiles of the tap bank's unit testbench.
   * - 5
     - The budget leaves one advancing cycle. Reading "decide only after the first beat of the next window"
       as a later arrival, or loading the per-tap copies through a register of their own, takes it, and
       both together load an incomplete pending set at G = 64 without gaps.
     - medium
     - The copies load from the result at the edge that takes it. The sum of the budgets stays checked
       against K in the top.
     - The top's static check, the tap bank's assertion that the update is formed before its report beat,
       and the back-to-back cases with G = 64.
   * - 6
     - The centroid's pair stage now also joins the halves, so it adds more partial products than before.
     - low
     - None needed. The stage has 821 ps of slack in the tap bank's synthesis with ideal clocks.
     - None.
   * - 7
     - A ``TAP_RESET`` that wrote the spike into the pending set during the stages would be overwritten by
       stage 10.
     - low
     - The text says that the reset marks the span and the report beat loads the spike.
     - ``pending_tap_write_and_reset`` and the tap bank's unit testbench.
   * - 8
     - "Runs beside the first four stages" disagrees with the move decided in stage 6.
     - low
     - The rules run in stages 1 to 4 and the move is decided in stage 6.
     - None.
   * - 9
     - Synthesis can merge the per-part copies of r and s, which hold equal values, and undo the fix.
     - low
     - The copies are kept apart through synthesis.
     - None.

The review found sound: rnd(v, s) as floor plus bit s - 1 for negative v, the new order of the step equal to
the old over 7.3 million cases with H at both ends, r g at its extremes and s from 0 to 43, H - rnd(leak, μ)
within 24 bits for every H, λ and μ, no overlap of two windows' updates, the moved_o pulse a cycle later
still falling inside the next window, and the centroid's schedule ending at N + 17, at least 13 cycles before
the first forming stage reads it. It did not read the RTL, the model or the tests, and did not look at the
synthesis timing of the new stages.
