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
cycles, and the model keeps a timeline on which each line takes its shortest time and the pipeline advances
in each cycle. Between beats under an always-ready sink this timeline is the real one, so those outcomes are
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
rms error within twice its statistical value. It drives full-scale patterns aligned to each bin, impulses
and banks of parts ±1024 aligned to the spectrum through the whole data path, checks the reset bank as a delay
of P/2 within one LSB, the generator against the reset bank, its phases against A f^2 + B f modulo 2^32 for
every f and eight chirps, and its coefficients against the exact chirp and window within the table's
quantization (π + 1.8 LSB).

``dv/cd/model/test_model.py`` checks the model's register rules on scripts worked by hand from the
interface: reset values, strobes and reserved bits, each refusal, the index step and wrap, the PENDING span
and the load cycle (both builds), PENDING read every two cycles at both parities, the BUSY span and the
request in its last cycle, CHIRP and EDGE written while BUSY, the APPLY tag, SAT_COUNT with CLEAR one cycle
before, in and after the adding cycle, the power windows and their cycle offset, a LOG above 10, the beats
that a reset cuts off, and the certainty rules under backpressure and during traffic. Both test files run in
about 1 second.

Case folders
------------

A case folder holds ``stim.txt``, ``expect.txt``, ``case.cfg`` and ``model_checks.txt``. ``expect.txt`` has
one delivered beat a line and ``X`` at each reset, and the testbench writes the beats it received to
``received.txt`` in the same form. A beat is ``beat_t`` in hexadecimal, ``$bits(beat_t)/4`` digits with
sample 0 of X in the least significant position. ``model_checks.txt`` holds the model's checks of the case
(PASS, FAIL or SKIP and a line each), which the testbench does not read.

Stimulus
~~~~~~~~

Numbers in ``stim.txt`` are hexadecimal except IDLE, CYCLES, ERR and BEAT, which are decimal. Lines starting
with ``#`` are comments.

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
``X CYCLES HOLD SPAN``                  a reset as above, across whose fall the next beat stays offered for
                                        HOLD of its cycles and, with SPAN 1, the next access is held
``E IDLE``                              the end, IDLE cycles after the last line
======================================= ====================================================================

Each reset segment, the power-on reset included, starts in the first cycle in which ``in_ready_o`` is high,
three edges after the release. A segment uses either between-beat or during-traffic lines, and a segment that
mixes the two fails. Between beats, each line starts in the cycle after the previous line ended, so that an
always-ready sink gives the cycle-exact register outcomes that the model writes. A B line offers its beat IDLE
cycles after its start and ends in the cycle in which the beat is accepted, a W or R line presents its setup
phase in its first cycle and completes in the next, and a C line takes CYCLES cycles. During traffic, an
access is placed by the number of beats accepted before it and aimed at an accept, stall or gap cycle, and the
source holds a beat back only while an access placed before it is outstanding. The testbench prints how many
accesses of each aim completed in each kind of cycle.

A leading W or R line presents its setup phase in the last reset cycle, which is the last cycle of the
synchronizer, so that it completes in the first cycle after reset. A leading beat without idle cycles is
offered from the release on, which checks that no beat is taken in reset, and is accepted in the first cycle
after reset. A beat accepted before that cycle fails the case. A refused read expects zero data under a full
mask.

The long form of the X line offers transfers across the fall of ``rst_ni``, which the testbench lowers just
after a rising edge. The segment before it must end with a beat that has no access placed before it, so that
the cycle in which that beat is accepted is free for a setup phase. From the fall on, the first beat of the
next segment stays offered for HOLD cycles of the reset (0 to CYCLES), is then withdrawn and is offered again
at its place in the next segment. With SPAN 1 the first line of the next segment must be an access. It sets
up in the cycle of the last beat, so that it is in its access phase when ``rst_ni`` falls, and it stays there
until it completes in the first cycle after reset, as a leading access does. Neither transfer can be
accepted in reset, so the model plays the line as a plain X line, and the stimulus fails the case if
``in_ready_o`` or PREADY is high at a reset edge while it offers them.

Case settings
~~~~~~~~~~~~~

``case.cfg`` holds ``key=value`` lines, and a plusarg of the same key overrides a line. An unknown key or
value fails the case.

================= ======= =========================================================================
Key               Default Meaning
================= ======= =========================================================================
``sink``          always  ``always``, ``random`` (ready with probability ``ready_pct``), ``wait_valid``
                          (ready only after valid, after 0 to 3 cycles) or ``gap_stall`` (low ready
                          aimed at idle input cycles, which the case must reach at least once)
``ready_pct``     100     percentage of ready cycles of the random sink
``seed``          1       seed of the sink's pattern and of the data on idle input cycles
``watchdog``      2000    cycles without progress before the case fails
``check_latency`` 0       1 also checks the latency in the scoreboard, with the ``always`` sink only
================= ======= =========================================================================

Channel input
~~~~~~~~~~~~~

A definition with a ``channel`` key takes its input samples from ``cd_channel.generate(params, beats, build,
seed)``, and its folder also holds ``inputs.npz`` (the samples with the channel's meta) and ``targets.json``
(the whole definition), from which ``dv/cd/model/cd_targets.py FOLDER`` measures the targets on
``received.txt``. Such a definition without a script sets CHIRP and EDGE from its ``setup``, generates and
applies the bank and plays each beat of the channel.

Testbench
---------

The top-level testbench ``tb_cpr_cd_top`` runs one case folder, given as ``+case_dir=FOLDER``, and prints
``TEST PASSED`` or ``TEST FAILED`` with the reason of the first failure. It is built from ``dv/cd/tb/tb.f``
after the RTL's file list. By default it instantiates ``cpr_cd_top``, and with ``+define+CPR_CD_TB_LAYOUT``
it instantiates ``cpr_cd_top_layout`` and reads layout cases. It runs in the simulator and in Verilator from
a random initial state (``+verilator+rand+reset+2``), which is how the coverage runs are made.

============== ============================ ===================================================================
Component      Module                       What it does and checks
============== ============================ ===================================================================
Stream source  ``cpr_cd_tb_stream_source``  Plays ``stim.txt``. It drives ``rst_ni``, the input stream and,
                                            through the APB4 master, the register port. Each access must
                                            complete with PREADY high, the expected PSLVERR and, for a read,
                                            the expected data under its mask. A line that cannot be parsed
                                            fails the case.
APB4 master    ``cpr_cd_tb_apb_master``     Drives the setup and access phases one cycle at a time, as the
                                            source steps it, and can leave an access phase standing across
                                            a reset.
Sink           ``cpr_cd_tb_sink``           Drives ``out_ready_i`` in the pattern that ``case.cfg`` names.
Scoreboard     ``cpr_cd_tb_scoreboard``     Compares each delivered beat with ``expect.txt`` bit for bit,
                                            prints the samples that differ and writes ``received.txt``. A
                                            reset may cut off only beats that were accepted and still in
                                            flight.
Port rules     ``cpr_cd_tb_port_rules``     Concurrent assertions at the ports and a slot model of the
                                            pipeline and the output buffer (see below).
Cover points   ``cpr_cd_tb_cover``          Cover properties at the ports, listed with their reasons in
                                            ``dv/cd/tb/cover_points.txt``.
============== ============================ ===================================================================

Port rules
~~~~~~~~~~

The slot model moves a valid bit through the latency of the build (``cpr_cd_pkg::latency``, 17 or 13
advancing cycles) in the cycles that the model takes to advance, and counts the beats in the two-entry
output buffer. In each cycle after reset it checks that ``in_ready_o`` is high if, and only if, the buffer
held fewer than two beats at the end of the previous cycle, and that ``out_valid_o`` is high if, and only
if, the buffer holds a beat. This checks the stop rule in both directions and the latency of each beat under
any sink. The assertions check the following:

* in reset ``in_ready_o``, ``out_valid_o`` and PREADY are low at every edge, the first after the fall
  included, and after the release they stay low for three edges and ``in_ready_o`` and PREADY are high
  after them
* in reset the whole APB response (PREADY, PSLVERR and PRDATA) is zero, also under a held access
* a beat waiting for ``out_ready_i`` keeps ``out_valid_o`` high and ``out_beat_o`` stable, and a valid
  beat has no unknown bit
* a stopped pipeline whose sink took nothing stays stopped in the next cycle
* ``in_ready_o``, ``out_valid_o`` and PREADY are known after reset
* PREADY is high in every access phase outside reset, PSLVERR is high only in an access phase, and
  PSLVERR and the read data are known at the end of an access

In a two-state run from a random state, a flip-flop reset by the synchronizer's output sees no falling
edge when that output starts low, and keeps its random value until the first clock edge. The first edge
of the power-on reset is therefore not checked, and all later edges of all resets are.

Watchdog
~~~~~~~~

The testbench counts the cycles in which something is outstanding (an offered beat, a register access, an
accepted beat not yet delivered, or expected beats after the end of the stimulus) and nothing moves (no
beat accepted or delivered, no access completed, no reset). When the count reaches ``watchdog`` the case
fails, and for a mutant this counts as a kill. Idle cycles with nothing outstanding, such as a long ``C``
line, are not counted.

Cover points
~~~~~~~~~~~~

``make coverage`` requires each cover point of ``dv/cd/tb/cover_points.txt`` to be hit. The points cover
input gaps of 0, 1, 2 and 3 or more cycles, a full output buffer, stalls with a beat waiting and inside an
input gap, a sink that waits for valid, all-zero and full-scale input, full-scale output, APPLY and GENERATE
accepted and refused, APPLY with an accepted beat, in a stopped cycle and with the input idle, PENDING and
BUSY read high and then low, shadow writes, active reads, the wrap of ``COEF_INDEX`` from N - 1 to 0, each
kind of refused access, a partial strobe write, an access and a beat in the first cycle after reset, a reset
in mid-traffic and with a beat waiting, a beat offered at the first edge after the fall of ``rst_ni`` and a
read and a write in their access phase at it, a change of ``POWER_COUNT``, a nonzero ``SAT_COUNT`` and CLEAR.

The cover module tells the kinds of refused access apart from the address, the write data and the
``COEF_INDEX`` writes it has seen, not from the design. A refusal that only BUSY or PENDING explains (a
single APPLY or GENERATE, an otherwise valid shadow write, or a shadow read) is counted as such, and a
saturated output part is counted as an output part at -128 or 127.

Top-level cases
---------------

Most cases run their accesses between beats. Cases with ``"accesses": "during_traffic"`` (for a whole case, or
from a reset on) run them during traffic, placed before a beat and aimed at an acceptance, a stall or a gap.
In a script the last access before a beat aims at that beat, and the other aims are
drawn from a seed. Before a reset and at the end, the case writer drains the pipeline (idle cycles between
beats, reads of ``ID`` during traffic), so that all accepted beats are expected. The exception is
``reset_mid_traffic``, where the always-ready sink tells the model which beats the reset cuts off.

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
apply_before_first_beat         APPLY before the first beat, and all beats use the new bank.   always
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
refused_accesses                Every PSLVERR case of the interface (unmapped offsets,         always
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
reset_transfers_across_fall     Six resets right after an accepted beat, with the next beat    random 40
                                offered across the fall for a drawn number of reset cycles
                                and, in four of them, a read (BEAT_COUNT, STATUS) or a write
                                (CHIRP, POWER_WINDOW) in its access phase at the fall. The
                                held access completes in the first cycle after reset, reads
                                reset values and its write survives, between beats and
                                during traffic. The resets last 1 to 6 cycles.
power_windows                   LOG 0, 1, 2, 3, 10 and 15 (acting as 10), a POWER_WINDOW       always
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
                                cases' definitions, full build only).
=============================== ============================================================== ============

Impulse response
~~~~~~~~~~~~~~~~

In the impulse cases the case writer looks at the model's output around each impulse, from the beat before
to two beats after, and checks each component outside the P + 1 taps that follow the impulse. Two bounds are
checked. The first is 1 LSB, the rounding that the interface allows for the reset bank, which is what a
response kept inside P + 1 taps would show. The second is the 4 LSB that "Output relation" states for the
leak of the band window at the range edges. The first fails in all eight impulses (3 LSB for an impulse in
the first lane, 4 LSB in the last, with a peak of 22 LSB in the response) and is listed in
``dv/cd/known_issues.txt``. The second passes. The layout build's P = 8 has no stated range, so neither
bound is checked there, and ``model_checks.txt`` says so.

Targets
-------

Two accuracy targets of "Dispersion compensator interface" are measured on each ``target_*`` case, in the full
build. ``dv/cd/model/cd_targets.py`` reads the case folder (``targets.json``, ``inputs.npz`` and the beats the
RTL delivered in ``received.txt``) and fails on a miss, on a missing or short ``received.txt``, on a line it
cannot parse and on a reset after the first beat. ``dv/cd/model/test_targets_model.py`` runs the same
measurements with the bit-true model's output in place of the RTL's, which shows that the model meets the
targets before any simulation.

The channel (``dv/cd/model/cd_channel.py``) sends random QPSK or 16QAM symbols on both polarizations at 16 GBd
with root-raised-cosine pulses at two samples per symbol (fs = 32 GS/s). The fibre multiplies the spectrum by
exp(jπ D L λ^2 f^2 / c) at 1550 nm (the convention of the interface) over one long FFT, and white Gaussian
noise is added after it. The noise variance per sample is Es divided by the stated Es/N0, which equals the SNR
at the output of a matched root-raised-cosine filter, and the pulse seen after that filter is a raised cosine.
QPSK runs at Q = 9 dB (Es/N0 = 9 dB) and 16QAM at the Es/N0 of a pre-FEC BER of 2e-2 with Gray mapping per
axis (12.71 dB). The sum is scaled so that each I and Q component has the stated rms against full scale 128,
then rounded and clipped to 8 bits. The case sets ``CHIRP`` and ``EDGE`` as section "Chirp and band window"
derives them, for example ``CHIRP`` = -5,378,022 at +5,000 ps/nm, and E = 36 for roll-off 0.1 and 39 for 0.2.

Fixed-point error
~~~~~~~~~~~~~~~~~

The reference is the float64 form of the same overlap-save: the same blocks of P history and M new samples
of the 8-bit input (zero history before the first beat), the exact chirp of the programmed ``CHIRP`` value
and the exact window of ``EDGE``, with no rounding. The error ratio is the power of that reference over the
power of the RTL output's difference from it, summed over all delivered samples of X and Y. The target is
at least 30 dB.

Q penalty
~~~~~~~~~

The ideal compensation takes the same 8-bit input, multiplies its spectrum over one long FFT by the exact
inverse of the applied dispersion and delays it by P/2 samples. It has no block, truncation or window, so
these count against the compensator. Both outputs then go through the same receiver:

* a matched root-raised-cosine filter over one long FFT,
* sampling at the known symbol centres, symbol k at output sample 2k + P/2,
* one complex gain per polarization over the measured range, fitted by least squares against the sent
  symbols (the receiver's phase and scale), and decisions with Gray bits per axis.

Bit errors are counted on both polarizations over output beats 4 to 1197 of the 1,200 played, which leaves
out the start, where both outputs see the zero samples before the stream. The BER gives Q = sqrt(2)
erfcinv(2 BER) in dB, for 16QAM as well, and the penalty is the ideal's Q less the RTL's. The target is a
penalty within ±0.2 dB. Because both outputs share the input and its noise, only the symbols decided
differently contribute to the uncertainty. A jackknife over 20 blocks of the measured range gives the
standard error, which is 0.005 to 0.017 dB with 1,200 beats (about 0.02 dB for QPSK across 12 seeds).

Target cases
~~~~~~~~~~~~

Each target case runs 1,200 beats with an always-ready sink, after GENERATE with the case's ``CHIRP`` and
``EDGE`` and an APPLY before the first beat. The figures are the bit-true model's, measured by ``make
cd-test-model``.

==================================== ====== ====== ======== === ======== ======= ======= ==========
Case                                 Format ps/nm  Roll-off rms Error dB Model Q Ideal Q Penalty dB
==================================== ====== ====== ======== === ======== ======= ======= ==========
``target_qpsk_plus5000_rolloff10``   QPSK   +5,000 0.1      1/8 33.55    9.009   9.059   +0.050
``target_qpsk_minus5000_rolloff10``  QPSK   -5,000 0.1      1/4 39.47    8.988   8.984   -0.004
``target_qpsk_plus5000_rolloff20``   QPSK   +5,000 0.2      1/4 39.49    9.029   9.044   +0.015
``target_qpsk_minus5000_rolloff20``  QPSK   -5,000 0.2      1/8 33.60    9.008   9.013   +0.005
``target_16qam_plus5000_rolloff10``  16QAM  +5,000 0.1      1/4 39.65    6.251   6.260   +0.009
``target_16qam_minus5000_rolloff10`` 16QAM  -5,000 0.1      1/8 33.74    6.215   6.233   +0.018
``target_16qam_plus5000_rolloff20``  16QAM  +5,000 0.2      1/8 33.77    6.196   6.231   +0.035
``target_16qam_minus5000_rolloff20`` 16QAM  -5,000 0.2      1/4 39.67    6.240   6.240   +0.000
``target_fixed_point_rms8``          16QAM  0      0.1      1/8 33.80    6.229   6.238   +0.008
``target_fixed_point_rms4``          16QAM  0      0.2      1/4 39.81    6.237   6.236   -0.001
==================================== ====== ====== ======== === ======== ======= ======= ==========

The model's test also runs shorter records (600 beats) at each 1,250 ps/nm from -5,000 to +5,000, both
roll-offs and input levels of 1/8, 3/16 and 1/4 in turn, for both formats. The error ratio stays between
33.6 and 39.8 dB and the penalty within ±0.04 dB. It checks as well that the fibre's response times the
compensator's float64 chirp of the rounded ``CHIRP`` value, without window, is the pure delay of P/2 samples
to within 2e-6 at each bin, and that the opposite sign leaves an error of order one, which fixes the sign
convention of channel and compensator.
