Butterfly equalizer design
==========================

The equalizer is a 2x2 butterfly of fractionally spaced complex FIR filters. Each output polarization is
the sum of one filter on the X samples and one on the Y samples, so the four filters together undo a
polarization rotation, polarization-mode dispersion, residual chromatic dispersion and filtering. It sits
after the dispersion compensator and the timing recovery, which deliver two samples per symbol, and before
the carrier recovery engine, which takes one symbol per sample. It adapts by CMA, which needs no carrier
phase, or by DD, which needs one and gets it from a small carrier tracker of its own.

::

                 +-----------+    +-------------------+    +-----------+
   in beat ----->| ingress   |--->| butterfly FIR     |--->| output    |----> out beat
   2L X + 2L Y   | history,  |    | 4 filters, N taps |    | round,    |      L X + L Y symbols
   samples       | windows   |    | 2L outputs        |    | skid      |
                 +-----+-----+    +---------+---------+    +-----------+
                       |                    | subset outputs (L/3 per polarization)
                       |                    v
                       |          +-------------------+
                       |          | tracker and error |  frequency, beat phase, CMA or DD error
                       |          +---------+---------+
                       |  input windows     |  errors, rounded outputs, X-Y phase
                       +------------------> v
                                  +-------------------+    +-----------+
                                  | correlator        |--->| tap bank  |----> taps to the FIR
                                  | window sums       |    | update    |
                                  +-------------------+    +-----------+
   APB4 ----> registers and monitors (settings at window boundaries, tap access, counters)

The whole pipeline advances under one enable, as in the carrier recovery engine. The output stage holds a
two-entry buffer, and when it is full the stall register stops every unit in the next cycle, together with
``in_ready_o``. The data path takes 7 advancing cycles. The adaptation path hangs off it and runs in the
same advancing cycles, so what it computes depends on beats and not on cycles.

The control registers are cleared by the synchronized copy of ``rst_ni``. ``rst_ni`` itself also gates
``in_ready_o``, ``out_valid_o`` and the APB outputs at the top, so that an assertion in step with the clock
reaches the ports through a few gates that the constraints time against the output delays, whatever the depth
of the reset tree. The clears behind the gates change later in the same cycle, untimed, and are not seen at
the ports.

Units
-----

=================== =================== ============================================================ =========
Unit                Instance            Job                                                          Latency
=================== =================== ============================================================ =========
Ingress             ``cpr_eq_ingress``  handshake, N - 2 samples of history, beat count, window      1
                                        tags, the window's settings and AUTO's count
Butterfly FIR       ``cpr_eq_fir``      4N complex products per output in the three-multiply form,   4
                                        a carry-save tree per input polarization and sum, merged in
                                        the next stage
Output              ``cpr_eq_output``   rounding, saturation, two-entry buffer, stall request        2
Tracker and error   ``cpr_eq_error``    frequency, phase accumulator, beat phase, slicer, CMA or DD  32
                                        error, quantization
Correlator          ``cpr_eq_grad``     delay-matched input windows, gradient, window sums and the   8
                                        window's decisions
Tap bank            ``cpr_eq_taps``     accumulators, update, leakage, saturation, reload, Y-row     10
                                        reinitialization, X-Y alignment, row centring, pending span,
                                        tap access
Registers           ``cpr_eq_regs``     APB4 slave, settings, tap port, monitors, status             \-
=================== =================== ============================================================ =========

The tracker, correlator and tap bank budgets add up with the ingress and the FIR to 55 advancing cycles,
within K = 56, so an update is always formed before its report beat arrives.

Windows and settings
~~~~~~~~~~~~~~~~~~~~

Ingress counts the beats of the window in progress. When it accepts a window's first beat it takes a copy of
the register settings, works out whether the window uses the DD error (from the mode and AUTO's count), and
tags the beat. Every unit downstream keeps its own copy, which it loads from ingress's copy when the tagged
beat reaches it. A window is at least 64 beats long and the deepest unit is less than 64 advancing cycles
behind ingress, so ingress's copy never changes while a tagged beat is still on its way. Ingress also flags
the acceptance of a window's last beat, which opens the pending span, and of beat K of a window, the report
beat of the window before it.

Before the first beat the copy follows the registers in every cycle, which is how a setting takes effect at
once.

The tracker and error unit is 32 advancing cycles deep, so the last beats of one window are still inside it
when the first beat of the next one enters. It therefore keeps two banks of settings and each beat carries
the bit of its bank, so that every beat finishes under its own window's settings. A bank is loaded only when
no beat of its old window is left in the unit, which holds because a window is at least 64 beats long.

The correlator and the tap bank decide a window only after the first beat of the next window has reached
them. The correlator therefore copies the window's settings into the window's result at the edge at which it
takes the window's sums, which is the earliest edge at which the next window's first beat can load its own
copy, and every decision (LOS, floor and reload, degeneracy with ``RHO`` and the mode, step, leakage, turn
and move) reads the copy that the result carries. The only other setting that the tap bank reads is the
freeze of a window at its last beat, when ingress's copy still belongs to that window.

Tap bank
~~~~~~~~

The tap bank forms a window's update in the ten cycles after the window's result arrives, one stage a
cycle, and keeps it as the pending set until the report beat. The copies of the window's step settings are
loaded from the result at the edge that takes it, so they add no stage. The row-centring rules run beside
stages 1 to 4, the move is decided in stage 6, and both take their limits and their eligibility from the
result. A ``TAP_RESET`` inside the pending span only marks the span, and the report beat then loads the
centre spike in place of the pending set.

===== ================ ==================================================================================
Cycle Stage            Work
===== ================ ==================================================================================
1     leakage          rnd(H, λ), r g by the low and high three bits of r, and L_c E_X and L_d E_X E_Y by
                       10-bit chunks of E_X and E_X E_Y
2     scaled           the two halves of r g added, rnd(leak, μ), and the chunks' products added in pairs
3     rounded terms    r g shifted by s and its rounding bit, H - rnd(leak, μ), rule 1, and L_d E_X E_Y
                       added whole
4     step             H - rnd(leak, μ) - floor(r g / 2^s) - the rounding bit, in 39 bits, and rule 2
5     stepped taps     saturation, hold or reload
6     turn products    D H in two halves of H, and the move decided
7     turn sum         the halves added
8     rounded turn     rnd(D H, 15 + t)
9     Y row            rebuilt or turned, and the move copied to every tap
10    move             the moved filters take H(k + 2) or H(k - 2), zeros in the two vacated taps
===== ================ ==================================================================================

The step is spread over five stages so that none of them holds more than one carry chain of the step's
width. r g has 38 bits. Its halves take the low and the high three bits of r, both unsigned, times the
signed gradient, and the high half is added three places up. The rounding bit of rnd(r g, s) is bit s - 1 of
r g sign-extended, and 0 for s = 0. It is kept apart in cycle 3 and subtracted together with the floor in
cycle 4, so the shift's stage needs no increment. The difference is taken in 39 bits, which holds every
value of its terms, and then saturated to the accumulator's 24 bits. The result equals the saturation of
H - (rnd(r g, s) + rnd(leak, μ)). Every tap keeps a copy of r and s for each part (re and im), kept apart
through synthesis, because a single copy per tap drove both parts' products and shifters and was the latest
path of the bank.

A window that moves a row pulses ``moved_o`` in cycle 10, and the correlator then skips the next window's
degeneracy test.

The centroids are measured by ``cpr_eq_centroid`` inside the tap bank. It starts in the cycle after the
acceptance of the last beat of a window that is not frozen and reads the FIR's tap register, which holds
still until the window's report beat. The cycles below count from the acceptance of that last beat, for
N = 11 or 15, whose centroid quotients have 11 bits.

=================== ====================================================================================
Cycle               Work
=================== ====================================================================================
1 to N              tap positions k - 2 to k + 2 of all four filters read, with k = cycle - 1 and zeros
                    outside the filter, and g(k) formed for every part
2 to N + 1          q = trunc(g / 256), squared
3 to N + 2          e_r(k), the sum of a row's four squares
4 to N + 3          (k - c) e_r(k)
5 to N + 4          E_r and M_r summed
N + 5               a copy of the sums for each product, ``|M_X|``, and both dividers loaded with
                    256 ``|M_r|`` and E_r
N + 6               M_Y E_X, M_X E_Y and E_X E_Y by halves of the first factor (the low half unsigned,
                    the high half with the sign of M) and 5-bit quarters of the second
N + 7 to N + 10     the halves joined and the quarters added in pairs, then whole, then D_c, then ``|D_c|``
N + 6 to N + 16     one quotient bit a cycle
N + 17              the sign, and 0 for a row without energy, give X_c and Y_c
=================== ====================================================================================

The smoothing reads five positions at once through five tap multiplexers rather than a sliding window, so the
walk needs no fill cycles. Their selects come from a one-hot register that walks with k, to keep a decode of
the count out of the stage. The products read copies of the sums, one for each product, because a sum bit
that drives all of them was the latest path of the tap bank. The division towards zero is the floor plus one for a negative g with a nonzero
fraction, which keeps it to an 8-bit increment in front of the square. The results hold from cycle N + 18 (29
for N = 11) until the next start. The window's result reaches the tap bank no sooner than 45 cycles after the
last beat, because ingress, the FIR, the error unit and the correlator take 45 advancing cycles and an
advancing cycle is never shorter than a clock cycle. An assertion checks that the measurement is complete in
every forming stage.

Arithmetic
----------

Every value is an integer. rnd(v, s) = floor((v + 2^(s-1)) / 2^s) for s > 0 and v for s = 0, which rounds
half up. sat(v, w) clamps v to the signed range of w bits, -2^(w-1) to 2^(w-1) - 1. ``>>>`` is an arithmetic
shift, which floors. A complex product is formed in full, (a + jb)(c + jd) = (ac - bd) + j(ad + bc), and
conj negates the imaginary part. An operation on a complex value acts on both parts.

Butterfly FIR
~~~~~~~~~~~~~

With x(i) and y(i) the input samples by sample number (zero before the first beat after reset) and T_f(k) the
12-bit taps, the full-precision outputs of lane n of beat m are

::

   Y_X(m, n) = sum over k = 0 .. N-1 of  T_XX(k) x(2Lm + 2n + 1 - k) + T_XY(k) y(2Lm + 2n + 1 - k)
   Y_Y(m, n) = sum over k = 0 .. N-1 of  T_YX(k) x(2Lm + 2n + 1 - k) + T_YY(k) y(2Lm + 2n + 1 - k)

The sum reads N - 2 samples of the previous beat at most, and nothing of the next, so lane L - 1 is complete
when its own beat arrives. The centre tap c = (N - 1) / 2 multiplies sample 2Lm + 2n + 1 - c, which is even
because N mod 4 = 3. It is sample 2(Lm + n - (N - 3) / 4), so output lane n of beat m is symbol
Lm + n - (N - 3) / 4, which for N = 11 is Lm + n - 2.

A tap is T = sat(rnd(H, 12), 12) of its 24-bit accumulator H, so unity is 1024. Y needs 25 bits. The output
symbol is o = sat(rnd(Y, 10), 8).

Subset
~~~~~~

Errors and gradients use the subset lanes 6i and 6i + 1, i = 0 .. L/6 - 1, in the order 0, 1, 6, 7, 12, ...
(subset index j gives lane 6 floor(j / 2) + j mod 2). For each subset lane and polarization the tracker takes
p = sat(rnd(Y, 8), 10), which is the output in quarter output LSB.

Fourth power
~~~~~~~~~~~~

The tracker raises complex values v of 10-bit parts to the fourth power in one fixed way, pow4(v):

::

   a = v * v                          (parts of up to 21 bits)
   w = sat(rnd(a, 7), 12)
   b = w * w
   pow4(v) = rnd(b, 8)                (parts of up to 17 bits)

A fourth-power sum over the beat is sat(sum, 20). For QPSK at the nominal level (45 per axis) a term is
about 990 in magnitude.

In 16QAM only symbols of the inner and outer rings take part. A symbol p is on the inner ring when
``|p|^2`` < 16 ``RING.INNER`` and on the outer ring when ``|p|^2`` >= 16 ``RING.OUTER``. In QPSK every symbol takes
part.

Frequency
~~~~~~~~~

For pair i of polarization P (subset symbols 2i and 2i + 1) the differential is d = p(2i + 1) conj p(2i),
reduced to u = sat(rnd(d, 8), 10). Note that u saturates its parts once ``|p|`` passes about 90 output LSB, so the
tracker is specified for outputs of up to 64 LSB per axis, which covers the nominal 45 with room for noise.
R2 and the DD levels are chosen within that range. The pair takes part when both its symbols do. The beat's frequency sum is
E = sat(sum of pow4(u) over the pairs that take part, both polarizations, 20). A smoother of 30-bit parts
follows it across beats with the shift a = ``TRACK.SMOOTH``:

::

   F = F + (((E << 8) - F) >>> a)

ω is a 16-bit signed value in 2^-18 turn a symbol. When ``|Fr|`` + ``|Fi|`` >= ``TRACK_THRESHOLD`` for
(Fr, Fi) = F >>> 8, ω is the CORDIC angle of (Fr, Fi) (see "CORDIC"), and otherwise it keeps its value. F is
updated by the beat before ω is taken, so ω of beat m already includes beat m. F and ω are 0 after reset.

Phase accumulator and beat phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Φ is an 18-bit phase in 2^-18 turn, 0 after reset. Beat m uses its own ω, with lane angle
φ0(n) = (Φ + n ω) mod 2^18 for output lane n, and then Φ = (Φ + L ω) mod 2^18.

A phase φ rotates through the engine's sine and cosine table at index i = rnd(φ, 8) mod 1024, which gives
(c, s) with amplitude 2047. Derotation by φ is

::

   rot(v, φ) = ( rnd(v.re c + v.im s, 11),  rnd(v.im c - v.re s, 11) )

For each subset symbol r = rot(p, φ0(n)), and for each polarization the beat phase sum is
S = sat(sum of pow4(sat(r, 10)) over the symbols that take part, 20). When ``|Sr|`` + ``|Si|`` >= ``TRACK_THRESHOLD``,
θ = the CORDIC angle of (-Sr, -Si), and otherwise θ keeps its value (0 after reset). The minus sign is
there because a correctly derotated QPSK symbol, and a 16QAM symbol of the inner or outer ring, has a negative
real fourth power. θ is in 2^-18 turn, within plus or minus an eighth of a turn. The carrier phase of lane n
is φ(n) = (φ0(n) + θ) mod 2^18 for its polarization.

The X-Y phase difference of the beat is δ = θ_X - θ_Y taken as a signed 16-bit value (its low 16 bits), which
wraps it to plus or minus an eighth of a turn.

CORDIC
~~~~~~

The angle of a 20-bit vector is the one of the carrier recovery engine's CORDIC ("Alterf-CPR design", section
"Root and cycle count"), kept at its full 16-bit z: 0 for a zero vector, else z read as a signed 16-bit
number. In 2^-16 turn this is the angle. Taken as 2^-18 turn it is a quarter of the angle, which is the
fourth root that ω and θ need.

Errors
~~~~~~

CMA, with R2 = ``R2.QPSK`` or ``R2.QAM16``:

::

   e = p (|p|^2 - 16 R2)
   e_q = sat(rnd(e, TRACK.CMA_SHIFT), 8)

DD: z = rot(p, φ(n)) is sliced per axis. In QPSK the decision is D = 4 ``DD_LEVEL.QPSK`` with the sign of
the axis (0 counts as positive). In 16QAM, with A = 4 ``DD_LEVEL.QAM16``, it is A with the sign of the axis
when the magnitude of the axis is below 2A, and 3A with that sign otherwise. The decision d is turned forward
by the carrier phase and taken from p:

::

   t = ( rnd(d.re c - d.im s, 11),  rnd(d.re s + d.im c, 11) )     with (c, s) of φ(n)
   e_q = sat(p - t, 8)

Since p = rot(p, -φ) up to rounding, this is the error (z - d) e^(jφ) turned back. A window uses the CMA
error or the DD error as its mode says. For square constellations a quarter-turn error of θ turns the
decision with it and leaves e unchanged, so the tracker needs no quadrant.

Correlator and window sums
~~~~~~~~~~~~~~~~~~~~~~~~~~

Over the beats of a window, with e_X and e_Y the quantized errors of subset lane n and x, y the input
samples:

::

   g_XX(k) = sum of e_X conj x(2Lm + 2n + 1 - k)        g_XY(k) = sum of e_X conj y(2Lm + 2n + 1 - k)
   g_YX(k) = sum of e_Y conj x(2Lm + 2n + 1 - k)        g_YY(k) = sum of e_Y conj y(2Lm + 2n + 1 - k)

The window also sums

========== ====================================================================================
Sum        Terms, over every beat of the window and every subset lane n
========== ====================================================================================
W_E        ``|e_X|^2`` + ``|e_Y|^2``
P_in       ``|x(2Lm + 2n + 1)|^2`` + ``|y(2Lm + 2n + 1)|^2``, the newest input sample of the lane
P_X, P_Y   ``|o_X|^2`` and ``|o_Y|^2`` of the output symbols
``C_0``    o_X(n) conj o_Y(n)
``C_+``    o_X(6i + 1) conj o_Y(6i), once per pair
``C_-``    o_X(6i) conj o_Y(6i + 1), once per pair
Δ          δ, once per beat
========== ====================================================================================

and keeps ω of its last beat. With γ = log2 G:

* The window is a loss of signal (LOS) when (P_in >> γ) < ``LOS``. P_in >> γ is the input power of one beat,
  summed over the subset lanes.
* The step's normalization is taken from P = P_in >> γ, held at 2^20 - 1 (only an input of -128 - 128j in
  every subset sample of a 48-lane window reaches 2^20), or 1 when it is 0. p is the position of the leading
  one of P, u is the four bits below it (zeros below bit 0), and r = round(768 / (16.5 + u)) comes from a
  16-entry table, from 47 at u = 0 down to 24 at u = 15. r 2^(11 - p) stands for 1.5 2^16 / P within -3.6
  and +4.0 percent.
* The output is low when the mode is CMA or AUTO and (P_X >> γ) < ``FLOOR`` or (P_Y >> γ) < ``FLOOR``.
* The window is degenerate when it uses the CMA error, ``RHO`` is not 0, the report of the window before it
  carried neither a reinitialization nor a move (see "Row centring"), and for some lag l, 256 (c.re^2 + c.im^2) > ``RHO`` (P_X >> γ)(P_Y >> γ), where
  c = C_0 >>> γ for lag 0 and c = (2 C_l) >>> γ for lags + and -, whose sums have one term a pair where
  the powers have two.
* The mean X-Y difference is Δ >>> γ, a signed 16-bit value.

A frozen window makes only the LOS decision.

Update
~~~~~~

An update of a window that is not frozen is formed from the accumulators H as they stand after the window's
last beat, with μ = ``STEP.MU_CMA`` or ``STEP.MU_DD`` for the window's error and λ = ``STEP.LAMBDA``:

1. LOS: no change, leakage included. Counted in ``LOS_COUNT``.
2. Otherwise, low output: the centre spike (the window *reloads*). Counted in ``RELOAD_COUNT``.
3. Otherwise every tap steps, with leak = 0 when λ = 0 and rnd(H, λ) otherwise:

   ::

      H = sat(H - rnd(r g, s) - rnd(leak, μ), 24)        s = max(p + μ + γ - 17, 0)

   The gradient g sums G beats and grows with the input power times the output power, so the step divides
   it by G and by the input power, 1.5 2^(22 - μ) g / (G P). The product r g takes 38 bits and s runs from 0
   to 43. The loop gain of a window then depends on neither the input level, the window length nor the
   number of subset lanes, except below P = 2^(17 - μ - γ), where s stays at 0 and a weaker input gets a
   smaller gain.

   An update lands at beat K of the next window, so that window is still measured mostly on the old taps.
   Such a loop is stable only below a gain of G / K, which is 8/7 at G = 64, and it rings before it settles
   from a gain of about 0.27. The factor 1.5 puts the CMA gain of the strongest mode in QPSK, the overall
   output power, at about 0.75 to 0.8, so the edge is a factor of 1.4 away, and still meets the acquisition
   target. DD and 16QAM have lower gains. The CMA gain grows in proportion to R2 2^(16 - c), with c =
   ``TRACK.CMA_SHIFT``, so a larger R2 needs one more step of μ for each doubling. P sums both
   polarizations, so when the X input carries ρ times the power of the Y input, the rows fed by X see up to
   2ρ / (1 + ρ) times the gain, and at the reset settings the loop stays stable up to about 3.5 dB of
   imbalance. The step is rounded, not floored, so that a large μ leaves the taps where they are instead of
   walking them down by half an LSB a window.

   Then, if the window is degenerate, the Y row is rebuilt from the stepped X row by the unitary
   constraint, H_YY(k) = conj H_XX(N - 1 - k) and H_YX(k) = -conj H_XY(N - 1 - k), each part saturated to 24
   bits (the window *reinitializes*, counted in ``DEGEN_COUNT``). Otherwise, when ``CTRL.XY_ALIGN`` is set,
   the Y row turns by the window's mean X-Y difference D:

   ::

      H.re = sat(H.re - rnd(D H.im, 15 + t), 24)
      H.im = sat(H.im + rnd(D H.re, 15 + t), 24)

   with t = max(``STEP.XY_SHIFT``, 1) and both right-hand sides taken from the stepped value. A positive D
   means the X output leads, and the step turns the Y output towards it. The factor 2^-15 stands in for
   2π 2^-18, so the step is about 1.27 2^-t of D. The turn of one window lands at the report beat, so most
   of the next window is still measured on the old taps. With G = 64 a step of 1.27 D would overshoot and
   grow, which is why t is at least 1.
4. Then, if the window moves a row (see "Row centring"), the moved filters of the result shift by two taps.
5. A ``TAP_RESET`` inside the window's pending span replaces the result with the centre spike.

The LOS window is counted even when frozen. ``WINDOW_COUNT`` counts every window.

A window whose update reloaded or reinitialized, and a window that was a loss of signal, raise a restart
event of AUTO's count at its report beat (see "Butterfly equalizer interface", section "Modes").

Row centring
~~~~~~~~~~~~

Every window that is not frozen measures both rows on the FIR taps T as they stand after its last beat is
accepted. The taps cannot change between that acceptance and the window's report beat, because the window
is then pending, so these are the taps that its update starts from.

The taps are smoothed before their energy is taken. About 40 percent of the band of the fractionally spaced
filters lies outside the signal (above 0.6 of the symbol rate at a roll-off of 0.2, against half the sample
rate at 1.0), and the adaptation gets no gradient there. Without leakage the out-of-band part of the centre
spike therefore stays at the centre tap of both rows, holds about a third of each row's energy, and pulls
both centroids towards the centre, so that rows a symbol apart showed centroids less than a tap apart in the
model. The binomial kernel 1 4 6 4 1 has a fourfold zero at half the sample rate and keeps about 1.4 percent
of the power at the band edge, so the measure follows the in-band response. For each part, with T taken as
zero outside 0 .. N-1:

::

   g(k) = T(k - 2) + 4 T(k - 1) + 6 T(k) + 4 T(k + 1) + T(k + 2)
   q(k) = trunc(g(k) / 256)                                                  (8 bits)

The division rounds towards zero, so that q(-g) = -q(g) and the measure does not depend on the phase of a
row, which CMA leaves free and the X-Y turn changes every window. With row X made of filters XX and XY and
row Y of filters YX and YY, and c = (N - 1) / 2:

::

   e_r(k) = q_r1(k).re^2 + q_r1(k).im^2 + q_r2(k).re^2 + q_r2(k).im^2        k = 0 .. N-1
   E_r = sum over k of e_r(k)                                                (unsigned, 20 bits)
   M_r = sum over k of (k - c) e_r(k)                                        (signed, 24 bits)

The centroid of row r is c + M_r / E_r taps, but only the readback divides. With the limits
L_c = max(``CENTRE.TC``, 4) and L_d = max(``CENTRE.TD``, 4) in quarter taps, all taken from the window's own
settings, a window moves a row when ``CTRL.CENTRE`` of the window is set and its update steps (it is neither a
loss of signal, nor a reload, nor a reinitialization):

1. If 4 ``|M_X|`` > L_c E_X, all four filters move. With M_X > 0 every accumulator of a filter becomes
   H(k) = H(k + 2), and with M_X < 0 it becomes H(k) = H(k - 2), an accumulator outside 0 .. N-1 reading as
   zero.
2. Otherwise, with the centroid difference D_c = M_Y E_X - M_X E_Y, if 4 ``|D_c|`` > L_d E_X E_Y, filters YX and
   YY move, to H(k + 2) when D_c > 0 and to H(k - 2) when D_c < 0.

A larger k is an older sample, so a positive M means the row's output is late, and the move to H(k + 2)
makes it one symbol earlier. Every test is strict, so equality moves nothing. A row whose E is 0 never causes
a move, because its test compares 0 with 0, but it moves with the X row under rule 1 (its taps may still be
nonzero below the resolution of q). For N up to 15, which the configuration check enforces, D_c fits
42 signed bits and L_d E_X E_Y 46 bits.

The move applies to the result of step 3, after the Y row was rebuilt or turned, and lands with the update
at the report beat. The window's report carries the move, which counts once in ``SHIFT_COUNT``, and the
correlator skips the degeneracy test of the next window, in which the move lands, even when a ``TAP_RESET``
replaced the update. The report of every window that is not frozen also carries the centroids for
``CENTROID``, X_c = trunc(256 M_X / E_X) and Y_c = trunc(256 M_Y / E_Y), each rounded towards zero and 0 when
its E is 0, in 2^-8 tap from the centre tap.

The float64 model applies the same rule to its unrounded taps smoothed by the same kernel and divided by 16,
with the centroids taken exactly and the limits L_c / 4 and L_d / 4 in taps.

The smoothing and the rounding move the figures of the interface's margin argument a little. A move changes
a row's centroid by about two taps but not exactly, because the dropped taps no longer cancel their
neighbours inside the kernel, and a spike at the first or last two positions reads up to a third of a tap
inwards. ``test_row_centring`` therefore reports the largest centroid distance of aligned pairs, the
smallest of skewed pairs, and the change of the centroid at each move, as the bit-true model measures
them.

CMA restores the gain that a small turn changes, and the turn moves only the Y row, so the X output keeps
its phase and Y follows it in every mode. Leakage keeps the taps of the out-of-band half of the fractionally
spaced filters from drifting, and the LOS rule keeps a long loss of signal from leaking the taps to zero,
from where CMA could not restart. A zero output in CMA is caught by the floor and reloaded.

Targets
-------

The specification's targets are measured by the tests named in the table. The SNR of an output is measured
against the transmitted symbols after taking out the carrier phase per block of symbols, a swap of the
polarizations and a delay of up to three symbols, which the equalizer leaves free (``dv/eq/model/eq_metrics.py``).
The acquisition bound and the X-Y bound are ours, because the specification leaves them to the design.

================================ ============================================ ====================================
Target                           Limit                                        Test
================================ ============================================ ====================================
Accuracy                         converged output SNR of the RTL within       ``eq_targets.py`` on every case with
                                 0.3 dB of the float64 model, QPSK and 16QAM  an SNR target (``make test``)
CMA acquisition                  SNR within 1 dB of its final value within    ``test_cma_acquisition``, model,
                                 3,840 beats (60 windows of 64) on at least   100 random channels at 33.5 LSB
                                 99 of 100 random channels, no degenerate     per axis, and
                                 end state in any                             ``test_cma_acquisition_range`` at
                                                                              32 and 48 LSB per axis
Tracking                         a polarization rotation of 50 krad/s at      ``pol_rotation_50krad`` (RTL) and
                                 16 GBd costs at most 0.5 dB, CMA and DD.     ``test_rotation_penalty`` (model)
                                 The rate is the angular speed of the Stokes
                                 vector on the Poincaré sphere
DD benefit                       in 16QAM at equal step, DD's steady-state    ``register_switch_cma_dd_16qam``
                                 SNR above CMA's                              (RTL), ``test_dd_above_cma_16qam``
DD range                         DD works at frequency offsets up to ±Rs/8    ``test_dd_frequency_offset`` (model)
                                 and linewidth times symbol time up to 1e-4   and the ``auto_switch_*`` cases
X-Y phase                        converged X-Y output phase difference within ``retarder_xy_phase``,
                                 3 degrees modulo a quarter turn              ``random_unitary_xy_phase``,
                                                                              ``test_xy_phase``
X-Y delay                        converged X and Y outputs on the same symbol ``test_row_centring``, model,
                                 on all of 100 random channels with a         100 random channels and the
                                 differential group delay up to 0.3 symbol,   50 krad/s tracking case, and the
                                 with no move after convergence, tracking     ``centring_*`` cases (RTL)
                                 included
================================ ============================================ ====================================

The settings that reach these figures are the reset values with ``RHO`` = 32 for acquisition (the reset value
of 128 catches only stronger correlations). The targets are measured in the full build. The 12-lane build
adapts with the same gain a window on a quarter of the subset symbols, so its taps are noisier once
converged.
