Dispersion compensator design review
====================================

The plan of the compensator was reviewed independently before any design work, against the requirements and
the plan alone. Findings C1, C3 and C4 concern the compensator and were fixed in the plan. C2 concerns the row
centring of the equalizer and is kept in the equalizer review table. The detailed design (the interface and
design documents, the configuration package and the ports of the top) was then reviewed separately before its
RTL, again against the requirements and those documents alone. The arithmetic and the generator were checked
with a bit-true NumPy model written from the design document, and the control rules, the stage timing and the
area on paper. For each failing case the design was changed unless the table gives the reason for none, and
the last column names the test or run that covers it.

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
   * - C1
     - The chirp written into all N bins has a group delay that spans far more than P samples, so taps beyond
       P wrap. An impulse in the last lane puts its tail on the first lanes of the same beat, and the block
       filters each lane differently. A reference of the same algorithm reproduces the wrap, so no test
       against it would see it.
     - high
     - A band window with an edge register and a short taper limits the chirp to the signal band. The range
       is ±5,000 ps/nm, and the penalty is measured against an ideal float64 compensation of the same 8-bit
       input over a long FFT. The detailed review found that the window leaves part of the response beyond
       P (D1 below).
     - ``impulse_first_lane_*`` and ``impulse_last_lane_*`` at both range edges, bit-exact against the model,
       with the output outside the P + 1 taps checked. The eight penalty cases at ±5,000 ps/nm and roll-off
       0.1 and 0.2 against the ideal compensation.
   * - C2
     - Equalizer row centring (recorded in the equalizer review table).
     - high
     - In the equalizer's plan.
     - The equalizer's centring cases.
   * - C3
     - The wording "a full buffer stops the pipeline, and in_ready one cycle later" allows a beat to be
       accepted while the pipeline is stopped with its input register full, which loses a beat at the start
       of every stall.
     - low
     - The stall is registered once, so the pipeline and ``in_ready_o`` stop together one cycle after the
       buffer fills, and the second buffer entry takes the beat already on its way.
     - The stream-order proof of the compensator, ``backpressure_every_phase`` and the three gap and stall
       patterns that must give identical output.
   * - C4
     - APPLY with no traffic running stays pending until a beat arrives, so software that waits for PENDING
       to clear hangs, and a corrected GENERATE or shadow write is refused meanwhile.
     - medium
     - The APPLY tag rides on the pipeline slot of the first advancing cycle, beat or bubble, so the load
       happens a fixed number of advancing cycles after the write whether or not traffic runs.
     - ``apply_input_idle``: PENDING read every two cycles clears exactly at the stated cycle, and the next
       beat uses the new bank. The bank-load proof.

Detailed design review
----------------------

The review confirmed the following and found no fault in them:

* The radix-4 recursion with its signs, twiddles and bin mapping computes the DFT in both directions with a
  total scale of 1/N, and the twiddle counts are right.
* The stated word widths hold the exact maxima of the forward transform over the 8-bit inputs and the bounds
  of the inverse transform over all banks within range.
* The recursion and start values of the generator are exact modulo 2^32, a zero chirp with an edge of N/2
  writes the reset bank bit for bit, and the taper weights are right.
* The overlap-save indexing and the P/2 delay are right.
* Both accuracy targets are met, with 33.9 dB and 39.8 dB of output error ratio at 1/8 and 1/4 of full scale
  and penalties of 0.004 to 0.024 dB.
* The APPLY tag, the load at the eighth advancing cycle and one bank a beat are right.
* The shadow bank cannot change between an APPLY and its load, and PENDING and BUSY always end.
* The registered stall prevents buffer overflow.
* The latency and the cycle offsets of the monitors are right.

The stage timing and the area were estimated only. The spectral multiply is the tightest stage
and fits only if synthesis merges the products and the rounding into one adder tree, which ``make cd-synth``
checks.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - At +5,000 ps/nm with E = 39, an impulse of 127 in lane 95 of a beat: 1.5 percent of the generated
       response's energy lies beyond tap P, because a band-limited chirp rings beyond its group-delay span,
       and lanes 0 to 62 of the same beat receive taps 33 to 95 at up to 4 LSB (twenty of them at 1 LSB or
       more). An impulse in lane 0 gets no such early copy. The interface claimed that the window keeps the
       response inside P + 1 taps. Tapers of 3 to 11 bins leave 1.3 to 1.5 percent, and cutting the response
       to P + 1 taps in software raises the error against the ideal compensation from -36 dB to -27 dB.
     - medium
     - No change to the generator, whose accuracy meets both targets with the leak (penalty at most 0.05 dB
       in the model). The interface now states the leak (1.55 percent at E = 39, 1.27 percent at E = 36, up
       to 4 LSB), and the accuracy targets count it.
     - The impulse cases check the output against the model bit for bit and check that nothing lies outside
       the P + 1 taps. The latter fails at the range edges and is listed as a known issue with its figure.
       The penalty cases measure the effect on data.
   * - D2
     - The fibre's factor exp(-jπ D L λ^2 f^2 / c) has a group delay that rises with f in the frequency
       convention of the block (forward DFT with exp(-j2πnk/N), bin f delayed by P/2 - 2aN f). In standard
       fibre higher frequencies arrive earlier, so with the usual front end (I + jQ proportional to the
       signal field times the conjugate of the local oscillator) a positive chirp for positive D·L doubles the
       dispersion. The tests built the channel from the same formula, so no test could see it.
     - medium
     - The interface states the front end's mapping, the fibre's factor exp(jπ D L λ^2 f^2 / c) with its
       group delay, and a = -D L λ^2 fs^2 / (2 c N^2), negative for standard fibre (``CHIRP`` = -5,378,022 at
       +5,000 ps/nm), and says that the opposite mapping needs the opposite sign.
     - The channel generator applies the dispersion by the interface's factor, and the model's test checks
       that its group delay falls with frequency for positive D·L and that the channel and the chirp of the
       register value cancel.
   * - D3
     - The design document said that in the reset state 99.85 percent of the components of full-scale
       random input equal the delayed input. A model following the text gives 99.993 percent. The figure
       came from a first script that rounded the negative window products half up, which is not the
       arithmetic as written.
     - low
     - The figure was replaced by the bit-true model's.
     - The model's self-test of the reset state, and ``reset_state_pure_delay``.
   * - D4
     - A ``COMMAND`` write of APPLY with ``PSTRB`` 0x2 while PENDING is high: one rule refused it with
       ``PSLVERR`` and another said a write with ``PSTRB[0]`` low does nothing.
     - low
     - A ``COMMAND`` write with ``PSTRB[0]`` low writes no command bit, so it does nothing and answers
       without ``PSLVERR``, also while BUSY or PENDING. The refusal rules name ``PSTRB[0]`` high, and the case
       is in "Requests that meet".
     - The refused-access case and the register unit testbench.

The case names are those of "Dispersion compensator test plan", section "Top-level cases", and a name that
changes there is changed here.

Reset assertion review
----------------------

The neighbours of the compensator run on the same clock and are not reset with it, but the assertion of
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
     - The reset rows of the layout check (``make cd-pnr``).
   * - 2
     - No step of the layout flow times the clear arcs, so the reset tree (about 835 ps through 11 buffer
       levels in the compensator) was sized for slope only, and the margin at the ports was whatever the layout
       gave.
     - medium
     - The top gates the handshake and APB outputs with ``rst_ni`` itself, so the assertion reaches them
       through a few gates on an ordinary timed path that every step of the flow sees. The constraints false-
       path only the release.
     - The reset rows of the layout check (``make cd-pnr``).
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
     - ``reset_transfers_across_fall``, with cover points for a beat and for a read and a write offered at the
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
     - ``make cd-pnr``, and a static timing run of the synthesized compensator without the gates, which lists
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

Bank copy review
----------------

With ideal clocks and no buffer repair, one product bit of the multiply missed the clock by 8.2 ps, on a path
from an active-bank flip-flop that drove about 100 loads. The mend holds the active bank once per
polarization. It was reviewed twice before its RTL by reviewers who had only the requirements, the interface
and the design document. The first review covered a negated copy for the Y products, the second the plain
copies that replaced it. The arithmetic was checked in exact integer scripts, exhaustively for 16-bit and
14-bit spectrum parts against every bank value from -1024 to 1024.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Bit 0 of -H always equals bit 0 of H, loads at the same edge and resets to the same value, so
       synthesis may join the negated copy's bit 0 with the bank's, and bit 0 starts most of the late paths.
     - medium
     - Each copy is declared ``keep``. With that, the negation serves no purpose, and the second copy holds
       the bank as written.
     - The register count of ``make cd-synth``, which holds both copies (3,072 flip-flops more than one bank).
   * - 2
     - The text gave no reset value for the copy. Reset to anything but the pure delay, the Y output is wrong
       after a reset, while the read-back shows the pure delay.
     - medium
     - Both copies reset to the pure delay.
     - ``reset_mid_traffic``, ``reset_state_pure_delay`` and the assertion that the copies are equal.
   * - 3
     - No check sees the Y copy directly, because the read-back shows the X copy. Under the reset bank its
       two lowest bits are 0 in every part, and in a model of the multiply 47 percent of single stuck-at
       faults of the copy left the Y output unchanged for 64 beats of one random or generated bank.
     - medium
     - An assertion checks in every cycle out of reset that the two copies are equal. The weakness of the
       output comparisons is listed among the known issues.
     - ``a_bank_copies_equal`` in every simulation of the multiply, and the bit-exact cases with generated
       banks (``target_*``, ``apply_with_beat``), which compare Y.
   * - 4
     - "Equal in every cycle" fails a correct design before its reset: X does not equal X in a 4-state run,
       and in a 2-state run from random values the copies differ until the reset.
     - low
     - The text and the assertion say "out of reset".
     - The testbenches, which start from random values and from X.
   * - 5
     - Under another register policy, or with the attribute on the always block or on rows of one array,
       equal bits of the copies may still be joined, and the equivalence check passes either way.
     - low
     - Each copy has its own declaration with the attribute.
     - The register count of ``make cd-synth``.
   * - 6
     - The area section kept the two-bank flip-flop count and the areas of the single bank.
     - low
     - The section gives 9,216 bank flip-flops and the area of ``make cd-synth`` on the new RTL.
     - ``make cd-synth``.

The reviewers found sound: the products with -H and digits of the opposite sign equal those with H for every
16-bit and 14-bit spectrum part and every bank value within ±1024 (134,283,264 and 33,570,816 pairs); no
value outside ±1024 can reach the active bank; both copies follow every load, also an APPLY with the input
idle, a load delayed by stalls and a reset in the middle of an APPLY, because they share one load enable; the
shadow bank cannot change during a load; the read-back is unchanged; the equivalence checker pairs the kept
copies by name and needs no setting of its own; and the latency stays as it was.
