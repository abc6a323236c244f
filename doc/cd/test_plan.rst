Dispersion compensator test plan
================================

Each top-level test of the compensator is a case folder that the reference model
(``dv/cd/model/make_cases.py``) writes from a definition in ``dv/cd/tests/cases/``. The testbench plays the
stimulus, models the downstream block and checks each delivered beat against the model's expected file, bit
for bit. Expected values come only from the model, which was written from *Dispersion compensator interface*
and *Dispersion compensator design* without the RTL. ``make_cases.py --out DIR [names]`` writes the full
build's cases, and with ``CPR_CD_BUILD=layout`` in the environment those of the layout build. It writes the
whole set in about 15 seconds on two cores.

Reference model
---------------

``dv/cd/model/cd_arith.py`` is the bit-true arithmetic of "Dispersion compensator design", sections
"Arithmetic" and "Chirp generator": the radix-4 transforms with their shifts, the spectral multiply, the
output rounding and saturation, and the generator's phase recursion, table and window. It is vectorized over
beats and raises an error whenever a layer's value leaves its word width, so no case can pass through a
wrapped value. The unit testbenches and the target checks use the same module. It also holds the float64
forms of the same overlap-save and of the exact chirp.

``dv/cd/model/cd_model.py`` plays beats and register accesses in stimulus order. The history, the bank of
each beat (set by where the APPLY is placed among the beats) and the output follow from the order alone.
BUSY, PENDING, the moment a beat's saturation count is added and the visibility of a power window depend on
cycles, and the model keeps a timeline on which every line takes its shortest time and the pipeline advances
in every cycle. Between beats under an always-ready sink this timeline is the real one, so those outcomes are
exact to the cycle. Otherwise a beat may wait for ``in_ready_o`` and the pipeline may stop, and the model
gives an outcome only where it is certain:

* PENDING is 0 once ``load_delay`` beats have been accepted since the APPLY (each acceptance is an advancing
  cycle), and 1 while fewer cycles than that have passed with no beat in between.
* A saturation count has been added once ``latency`` - 1 further beats have been accepted.
* BUSY is 0 and a power window shows once the shortest timeline has passed N + 5 and 3 cycles, because that
  timeline gives lower bounds for the distance of any two lines.

A read whose outcome is not certain has those bits cleared in its mask. An access whose refusal is not certain
stops the case writer, so the definitions place requests that BUSY or PENDING could refuse only where the
outcome is known.

Self-tests
~~~~~~~~~~

``dv/cd/model/test_arith.py`` compares both transforms of both builds with NumPy's FFT on random full-scale
blocks, within a bound worked out from the rounding of each twiddle layer and the 10-bit twiddles, and the
rms error within twice its statistical value. It drives full-scale patterns aligned to every bin, impulses
and banks of parts ±1024 aligned to the spectrum through the whole data path, checks the reset bank as a delay
of P/2 within one LSB, the generator against the reset bank, its phases against A f^2 + B f modulo 2^32 for
every f and eight chirps, and its coefficients against the exact chirp and window within the table's
quantization (π + 1.8 LSB).

``dv/cd/model/test_model.py`` checks the model's register rules on scripts worked by hand from the
interface: reset values, strobes and reserved bits, every refusal, the index step and wrap, the PENDING span
and the load cycle (both builds), PENDING read every two cycles at both parities, the BUSY span and the
request in its last cycle, CHIRP and EDGE written while BUSY, the APPLY tag, SAT_COUNT with CLEAR one cycle
before, in and after the adding cycle, the power windows and their cycle offset, a LOG above 10, the beats
that a reset cuts off, and the certainty rules under backpressure and during traffic. Both test files run in
about 1 second.

Top-level cases
---------------

Most cases run their accesses between beats. Cases with ``"accesses": "during_traffic"`` (for a whole case, or
from a reset on) run them during traffic, placed before a beat and aimed at an acceptance, a stall or a gap, as
in the equalizer's plan. In a script the last access before a beat aims at that beat, and the other aims are
drawn from a seed. Before a reset and at the end, the case writer drains the pipeline (idle cycles between
beats, reads of ``ID`` during traffic), so every accepted beat is expected, except in ``reset_mid_traffic``,
where the always-ready sink lets the model know exactly which beats the reset cuts off.

The last column names the sink, which drives ``out_ready_i``.

=============================== ============================================================== ============
Case                            What it shows                                                  Sink
=============================== ============================================================== ============
impulse_first_lane_plus5000,    The generated bank at +5,000 and -5,000 ps/nm (E = 39), an     always,
impulse_first_lane_minus5000,   impulse of 127 in sample 0 (first lane) or sample M - 1 (last  latency
impulse_last_lane_plus5000,     lane) of a beat, in X and in Y. The output is the block's
impulse_last_lane_minus5000     impulse response. The model also checks the output outside
                                the P + 1 taps of the response (see below).
reset_state_pure_delay          Random full-scale input through the reset bank equals the      always,
                                input delayed by P/2 within one LSB (checked in the model)     latency
                                and the model exactly.
all_zero_input                  Zero input through the reset bank, a chirp bank and a bank of  always
                                parts ±1024: zero output, no saturation, zero power windows.
full_scale_saturation           Full-scale input with banks of parts ±1024: only the output    always
                                saturates, and SAT_COUNT with CLEAR one cycle before, in and
                                after the cycle that adds a beat's count, and reads in the
                                cycle before and in the cycle in which the count shows.
coef_direct_random              Random banks written through COEF_INDEX and COEF_DATA, read    always
                                back from the shadow and, after APPLY, the active bank.
generate_chirps                 GENERATE at ten chirps and edges (range edges, half the        always
                                range, zero, the extreme codes, edges 0, 36, 39, N/2 - 1,
                                N/2, N/2 + 1 and 255), each shadow bank read back against the
                                generator's, then APPLY and traffic.
apply_before_first_beat         APPLY before the first beat: every beat uses the new bank.    always
apply_mid_stream                APPLY between beats, PENDING in the next cycles, a second      always
                                APPLY refused, GENERATE while the stream runs.
apply_with_beat                 APPLY during traffic aimed at an accepted beat, a gap and a    always
                                stall: the beat after the placement is the first with the new
                                bank.
apply_input_idle                APPLY with the input idle. STATUS read every two cycles from   always
                                the second and from the third cycle after the APPLY clears
                                exactly at the stated cycle, and the next beat uses the new
                                bank. Shadow write, GENERATE and APPLY in the load cycle are
                                refused and in the next cycle accepted, the active bank read
                                in the load cycle is old, and requests in the last BUSY cycle
                                are refused and one cycle later accepted.
refused_accesses                Every PSLVERR case of the interface (unmapped offsets,        always
                                read-only writes, APPLY with GENERATE, index N or more,
                                writes to the active bank, partial strobes, parts outside
                                [-1024, 1024], shadow read while BUSY), requests while BUSY
                                and while PENDING, and the accepted requests of "Requests
                                that meet" (CHIRP and EDGE while BUSY reaching the next
                                GENERATE, COEF_INDEX while BUSY or PENDING, COMMAND with
                                PSTRB[0] low while BUSY or PENDING).
register_map                    Reset values of every register and both banks, readback,       always
                                every strobe pattern, and the refusals.
registers_during_traffic        The register sweeps during traffic, with stall, gap and        always
                                accept aims, APPLY and GENERATE among the beats.
gap_stall_same_a, _b, _c        One stimulus under three gap and stall patterns gives the      always,
                                same expected file (checked by the case writer) and the same   random 40,
                                output.                                                        gap_stall
backpressure_every_phase,       APPLY every 9 to 13 beats under heavy backpressure with        random 30,
backpressure_every_phase_wait   random gaps, between beats and during traffic, so that the     wait_valid
                                buffer fills with the tagged slot at every stage between
                                ingress and multiply and with beats and bubbles in every
                                order. The output does not depend on where the pipeline
                                stopped.
reset_mid_traffic               Resets with beats in flight, while BUSY and while PENDING      always
                                (banks and status back to reset, the next beats a pure
                                delay), an access in the first cycle after a reset, between
                                beats and together with the first beat during traffic.
reset_under_backpressure        Resets while beats wait in the output buffer.                  random 35
power_windows                   LOG 0, 1, 2, 3, 10 and 15 (acting as 10), a POWER_WINDOW      always
                                write inside a window, the sums read in the second and third
                                cycle after a window's last beat, the largest sum of the full
                                build (3 x 2^30), BEAT_COUNT and STATUS.STARTED.
power_window_first_beat         POWER_WINDOW written in the cycle of a window's first beat     always
                                (during traffic, aimed at the acceptance) and inside a window.
soak_mixed                      30,000 beats from seed "soak_mixed" mixing gaps,               random 70
                                backpressure, APPLY, GENERATE, direct writes and reads of both
                                banks, refused accesses, CLEAR, POWER_WINDOW changes and six
                                resets, with segments between beats and during traffic.
target_*                        The accuracy targets on channel input (written by the target   always
                                cases' own definitions, full build only).
=============================== ============================================================== ============

Impulse response
~~~~~~~~~~~~~~~~

In the impulse cases the case writer looks at the model's output around each impulse, from the beat before
to two beats after, and checks every component outside the P + 1 taps that follow the impulse. Two bounds are
checked. The first is 1 LSB, the rounding that the interface allows for the reset bank, which is what a
response kept inside P + 1 taps would show. The second is the 4 LSB that "Output relation" states for the
leak of the band window at the range edges. The first fails in all eight impulses (3 LSB for an impulse in
the first lane, 4 LSB in the last, with a peak of 22 LSB in the response) and is listed in
``dv/cd/known_issues.txt``. The second passes. The layout build's P = 8 has no stated range, so neither
bound is checked there, and ``model_checks.txt`` says so.

Stimulus file
~~~~~~~~~~~~~

The case writer gives the testbench ``stim.txt``, ``expect.txt`` (one delivered beat a line, and ``X`` at each
reset) and ``case.cfg`` (the equalizer's keys ``sink``, ``ready_pct``, ``seed``, ``watchdog`` and
``check_latency``). A beat is ``beat_t`` in hexadecimal, ``$bits(beat_t)/4`` digits with sample 0 of X in the
least significant position. Numbers are hexadecimal except IDLE, CYCLES, ERR and BEAT, which are decimal.
Lines starting with ``#`` are comments. The testbench writes the beats it received to ``received.txt`` in the
same form.

======================================= ====================================================================
Line                                    Meaning
======================================= ====================================================================
``B IDLE BEAT``                         a beat, offered IDLE cycles after the line starts
``W ADDR DATA STRB ERR``                a write between beats, with its expected PSLVERR
``R ADDR DATA MASK ERR``                a read between beats, with its expected data under MASK
``W ADDR DATA STRB ERR BEAT AIM``       a write during traffic, placed before beat BEAT of the reset segment
                                        (counted from 0) and aimed at ``accept``, ``stall`` or ``gap``
``R ADDR DATA MASK ERR BEAT AIM``       a read during traffic, as above
``C CYCLES``                            CYCLES idle cycles, with no beat offered and no access
``X CYCLES``                            a reset held for CYCLES cycles
``E IDLE``                              the end, IDLE cycles after the last line
======================================= ====================================================================

Between beats, each line starts in the cycle after the previous line ended. A B line ends in the cycle in
which its beat is accepted, a W or R line presents its setup phase in its first cycle and completes in the
next, and a C line takes CYCLES cycles. After an X line the first line starts in the first cycle in which
``in_ready_o`` is high, and a W or R line there presents its setup phase in the last reset cycle, so that it
completes in that first cycle. A reset segment uses either between-beat or during-traffic lines. A refused
read expects zero data under a full mask. ``model_checks.txt`` holds the model's own checks of a case (PASS,
FAIL or SKIP and a line each), which the testbench does not read.

A definition with a ``channel`` key takes its input samples from ``cd_channel.generate(params, beats, build,
seed)``, and its folder also holds ``inputs.npz`` (the samples with the channel's meta) and ``targets.json``
(the whole definition), from which ``dv/cd/model/cd_targets.py FOLDER`` measures the targets on
``received.txt``. Such a definition without a script sets CHIRP and EDGE from its ``setup``, generates and
applies the bank and plays every beat of the channel.
