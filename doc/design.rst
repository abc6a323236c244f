Alterf-CPR design
=================

Alterf-CPR recovers carrier frequency and phase for one digital subcarrier of a dual-polarization coherent
receiver. Each cycle it takes a beat of 48 X and 48 Y symbols, removes the frequency offset, estimates the
laser phase once for both polarizations with the finite-lag Wiener filter of Taylor, "Phase Estimation Methods
for Optical Coherent Detection Using Digital Signal Processing" (J. Lightwave Technol., 2009), resolves the
fourfold ambiguity and any cycle slip at pilots, and hands the derotated symbols and their decisions to the
demapper at a fixed latency. We cite the paper below by section and equation.

::

   in beat -> ingress -> freq -> modrem -> wiener -> unwrap -> derot -> out beat
                |          | ^        |                  ^ ^        ^
                |          | +-- freq_est (update) --+---+ |        |
                |          |          (signal flag) -+     |        |
                |          +--- symbol delay line ---------+--------+
                +--- pilot slots, masks and apply tags travel with the beat --->
   APB4 -> regs (shadow settings, APPLY) -> every unit

Units
-----

=============== ============ ===================================================================== =======
Unit            Instance     Job                                                                   Cycles
=============== ============ ===================================================================== =======
Ingress         cpr_ingress  input register, handshake, near tag, pilot counter and slots, tags    1
Frequency       cpr_freq     phase accumulator, ramp table, update queue, complex multiply         3
Mod. removal    cpr_modrem   fourth power, 16QAM ring classes, joint X plus Y term U               3
Freq. error     cpr_freq_est differential sum, signal flag, arg, loop update (beside the filter)   3, 11
Wiener filter   cpr_wiener   forward and backward scans, the beat loop, look-ahead window          16
Unwrap          cpr_unwrap   arg by CORDIC, cycle count, phase estimate, pilot judgement           11
Derotation      cpr_derot    complex multiply, quadrants, slicers, differential decoding, buffer   4
Registers       cpr_regs     APB4 slave, shadow settings, APPLY, RESTART                           off path
Monitors        cpr_monitors slip and pilot-error counters, residual pilot error window            off path
=============== ============ ===================================================================== =======

The pipeline advances as a whole under one enable. The stall register is replicated once per unit and once
for the symbol delay line, so that no enable net fans out across the whole engine. Each unit carries the beat
sideband (``info_t``) through its own stages and keeps its own copy of the settings it uses, loading it when
a tagged beat reaches it. The symbol delay line carries the frequency-derotated symbols beside the estimator,
with one tap for the pilot judgement in unwrap and one for the final derotation.

The control registers are cleared by the synchronized copy of ``rst_ni``. ``rst_ni`` itself also gates
``in_ready_o``, ``out_valid_o``, the APB outputs and the flags of the output beat at the top, so that an
assertion in step with the clock reaches the ports through a few gates that the constraints time against the
output delays, whatever the depth of the reset tree. The clears behind the gates change later in the same
cycle, untimed, and are not seen at the ports.

Arithmetic
----------

This section is the bit-true definition of the engine. The reference model implements it in integers, and the
RTL must agree with it bit for bit. ``rnd(v, s)`` is ``(v + 2^(s-1)) >> s`` for s > 0 and v for s = 0, where
``>>`` is an arithmetic shift (floor). ``sat(v, w)`` clips v to the signed w-bit range. ``mulr(a, b)`` is
``rnd(a * b, 20)`` for a signed a and a 20-bit unsigned coefficient b. Symbol n is lane k of beat m with
n = 48 m + k (N m + k with N lanes). Every recursion advances only on accepted beats.

Sine and cosine
~~~~~~~~~~~~~~~

One table serves the frequency derotator, the pilot judgement and the final derotation. For a 10-bit turn
index i, with quadrant a = i[9:8], offset r = i[7:0] and T[r] = floor(2047 cos(2 pi r / 1024) + 0.5) for r = 0
to 256:

===== ============= =============
a     cos           sin
===== ============= =============
0     T[r]          T[256 - r]
1     -T[256 - r]   T[r]
2     -T[r]         -T[256 - r]
3     T[256 - r]    -T[r]
===== ============= =============

``scripts/gen_cos_table.py`` writes T into ``rtl/cpr_cos_table.sv``.

Frequency derotation
~~~~~~~~~~~~~~~~~~~~

The accumulator Φ is 24 bits of a turn, 0 after reset. Δ is the 22-bit signed setting, sign-extended to 24
bits. Beat m uses the Δ in force for it and the Φ reached before it. Lane k gets the phase
p = (Φ + k Δ) mod 2^24, and after the beat Φ advances by LANES Δ mod 2^24. A change of Δ does not restart Φ.
With the index i = rnd(p, 14) mod 1024 and (c, s) from the table, each input symbol x = (xr, xi) becomes

::

   x'r = rnd(xr c + xi s, 10)
   x'i = rnd(xi c - xr s, 10)

a 10-bit signed symbol in units of half an input LSB. Each component stays within plus or minus 362. No
saturation is needed here, and modulation removal relies on that bound.

Modulation removal (QPSK)
~~~~~~~~~~~~~~~~~~~~~~~~~

For each derotated symbol x' = (a, b), the square (a^2 - b^2, 2ab) is exact, and t = (rnd(a^2 - b^2, 6),
rnd(2ab, 6)) is a 13-bit complex value. Its square (tr^2 - ti^2, 2 tr ti) is again exact. With v_X and v_Y
those fourth powers of the X and the Y symbol of the same lane, the joint term is

::

   U = sat(rnd(-(v_X + v_Y), u_shift), 12)

componentwise, with ``u_shift`` the ``EST.U_SHIFT`` setting. The minus sign makes a correctly derotated QPSK
symbol give a positive real term, because the fourth power of a point at 45 degrees lies on the negative real
axis.

Wiener filter
~~~~~~~~~~~~~

The estimator is the finite-lag Wiener filter of Section IV, eq. (13), applied as a planar filter to U as in
eq. (15). With pole β and lag D its transfer function is

::

   H(z) = (1 - β) / (1 - β z^-1) * [ (1 - β) sum_{k=0..D-1} β^k z^k + β^D z^D ]

We use the equivalent two-sided form. With the causal sum F(n) = sum_{i>=0} β^i U(n-i) and the anticausal sum
B(x) = sum_{j=0..E-x} β^j U(x+j) up to a horizon E at or beyond n + D + 1,

::

   S(n) = F(n) + B(n) - U(n) + β^(D+1) [ F(n+D) - B(n+D+1) ]

and H(z) U(n) = g S(n) with g = (1 - β)/(1 + β). The terms of B past n + D cancel, so any horizon works, and
the positive scale g is dropped because only the angle of S is used. For D = 0 this is (1 + β) F(n), the
zero-lag filter.

The look-ahead recasting of Section V appears in how F is computed. Within a beat a prefix scan gives P(k) =
sum_{i=0..k} β^i U(48m + k - i) in stages whose weights are β^(2^s), which is the power-of-2 decomposition
of that section. Only lane 47 has feedback, and it reaches back one beat: F(48m + 47) = β^48 F(48m -
1) + P(47). The other lanes are computed from the previous beat's lane 47 by incremental block processing,
F(48m + k) = β^(k+1) F(48m - 1) + P(k). B is a suffix scan over the beat, L(k), plus the head of the next
beat: B(48m + k) = L(k) + β^(48-k) H'(0), where H'(i) is the backward sum over lanes i to D_MAX of beat m + 1.

Bit-true form. All filter values are integers in units of 2^-6 of the U LSB, the coefficient b[j] is
``BETA[j]`` (b[j] is β^j in units of 2^-20), and each polarization-joint component (real and imaginary) is
filtered alike. For beat m with N = LANES lanes (48 in the full build, 12 in the layout build):

1. Inputs: u[k] = U(Nm + k) * 64.

2. Scan: the Brent-Kung scan ``BK(x)`` of an array x of n entries runs, for s = 0, 1, ... while 2^(s+1) <= n,
   the up-sweep step x[k] += mulr(x[k - 2^s], b[2^s]) for every k = 2^(s+1) - 1 + a 2^(s+1) < n (a >= 0),
   and then, for s from the last up-sweep level down to 0, the down-sweep step x[k] += mulr(x[k - 2^s],
   b[2^s]) for every k = a 2^(s+1) + 2^s - 1 < n (a >= 1). Every step of one level reads the values left by
   the level before it.

3. Forward scan P = BK(u). Suffix scan L = reverse(BK(reverse(u))). Head scan H = reverse(BK(reverse(u[0 ..
   D_MAX]))), so H[i] = sum_{j=i..D_MAX} β^(j-i) u[j] with the scan's own rounding.

4. Broadcast and loop: F[k] = sat(mulr(f, b[k + 1]) + P[k], 27) for every k, where f is the state. Then f
   takes F[N - 1]. The state is 0 after reset.

5. Look-ahead is used when beat m + 1 is near and carries neither an estimator switch nor a restart. Its
   head scan H' and its F values F'[0 .. D_MAX - 1] are then taken, and for every lane k

   ::

      B[k]  = L[k] + mulr(H'[0], b[N - k])
      Fd    = F[k + D]              if k + D <= N - 1, else F'[k + D - N]
      Bd    = B[k + D + 1]          if k + D + 1 <= N - 1, else H'[k + D + 1 - N]
      S[k]  = F[k] + B[k] - u[k] + mulr(Fd - Bd, b[D + 1])

   Without look-ahead each lane uses the lag d = min(D, N - 1 - k) and H' = 0:

   ::

      B[k]  = L[k]
      Fd    = F[k + d]
      Bd    = L[k + d + 1]          if k + d + 1 <= N - 1, else 0
      S[k]  = F[k] + B[k] - u[k] + mulr(Fd - Bd, b[d + 1])

6. Output: the estimate is sat(rnd(S[k], 9), 20) for each component.

D is the lag set by ``EST.LAG``. Only F saturates. All other values fit their registers for any coefficient
table, because a scan spans at most N lanes. The output saturation does not act with these widths. When an
estimator switch changes the U shift from s_old to s_new, the state becomes f' = rnd(f, s_new - s_old) for a
larger shift and sat(f * 2^(s_old - s_new), 27) for a smaller one, before the switching beat is filtered. Here
f is the state as the previous beat left it, already saturated. A beat that carries a restart starts from 0,
also when it switches.

The filter carries six guard bits below the U LSB and 20-bit coefficients, so that it stays within one output
LSB of the serial direct form with the exact pole (``make test-model``). On a steady input the rounding errors
do not average out, because each beat repeats the same products, and the beat loop multiplies their sum by
up to 1 / (1 - β^48), about 6 at β = 255/256. This holds for the coefficients' own rounding too, and that
error grows with the amplitude of U, so at the largest pole and a full-scale U an 18-bit table alone would
exceed the limit. In the 12-lane build the factor is 1 / (1 - β^12), about 22, and there the same input
ends 1.55 LSB from the direct form, which is listed as a known issue.

The rescale of a switch is kept out of the beat loop, which holds only the multiply-add of step 4, its
saturation and a select. Beside the loop, a second multiply-add on lane N - 1 forms the next state already
rescaled for the U-shift change of the beat behind, with the half of rnd(f, s_new - s_old) placed in its
addend above the product's own rounding bit, where it gives the same result. When the loop's wide sum
saturates, the copy takes the rounded saturated value instead, and for a smaller shift the copy saturates on
its own top bits. In a gap the copy is refreshed from the held state. The switching beat then starts from the
copy instead of f, and a restarted beat from 0 whatever the copy holds.

Only lane N - 1, which feeds the loop, and lanes 0 to D_MAX - 1, which a beat lends to its predecessor as
look-ahead, are formed in the loop's cycle. At the edge that ends that cycle, the other lanes register the
start state s that the loop selected for the beat (0 for a restart, the rescaled copy for a switch and f
otherwise), and they spread their multiply-add over the next two stages: the rounded product mulr(s, b[k + 1])
in the first, and the addend P[k] and the saturation in the second. The rounded product fits 27 bits, and the
sum is formed in 28 bits before it saturates. These lanes reach their F row two stages after the loop, one
stage before the look-ahead window reads it, so the filter keeps its latency and its values are those of
step 4. In the 12-lane build D_MAX is N - 1, so every lane is formed in the loop's cycle.

The weight b[1] of the first scan level is registered one cycle before its beat reaches the filter, from an
estimator switch flag that modulation removal takes one stage ahead of its output. The coefficient table
cannot change while an APPLY is pending, so this is the weight the beat would have selected on arrival, and
no switch select sits in front of the first multipliers.

Root and cycle count
~~~~~~~~~~~~~~~~~~~~

The arg of the estimate (X0, Y0) is found by a CORDIC in vectoring mode. Zero gives an angle of 0. Otherwise
the start is X = X0, Y = Y0, z = 0 when X0 >= 0, and X = -X0, Y = -Y0, z = 2^15 when X0 < 0. Then for i = 0
to 11, with shifts being arithmetic:

::

   if Y >= 0:  X, Y, z = X + (Y >> i), Y - (X >> i), z + A[i]
   else:       X, Y, z = X - (Y >> i), Y + (X >> i), z - A[i]

with z taken mod 2^16 and A = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5 (atan(2^-i) in units of
2^-16 turn). The angle is φ = rnd(z, 4) mod 4096 read as a signed 12-bit value, in units of 2^-12 turn.

The unwrap unit and the frequency error estimator use the same CORDIC hardware. It folds in one stage, which
also flags a zero vector, runs two iterations in each of the next five, and ends with iteration 10 and the z
step of iteration 11. A two-iteration stage does not wait for the sign of the Y between its iterations. It
forms both outcomes of the second iteration directly from the stage's input as multi-operand sums, splitting
each shift of a sum as floor((a + b) / 2^k) = (a >> k) + (b >> k) + c, where c is the carry out of the low k
bits of a + b. One adder finds the sign of the middle Y in parallel, and that sign only selects. The last
stage likewise forms z + A[11] and z - A[11], with the rounding constant where the angle is rounded, selects
by the sign of the last Y, and gives 0 for a flagged zero vector. The result equals the one defined above.
X and Y need at most 22 bits, because the gain of about 1.65 keeps the vector below
1.65 * 2^19.5 < 2^21.

The cycle count of Section IV, eq. (18), counts crossings of the negative real axis. With d = φ(n) - φ(n-1),
the increment is +1 when d < -2048, -1 when d > 2048 and 0 otherwise, and c(n) = (c(n-1) + increment) mod 4.
Across the beat this is a prefix sum modulo 4, seeded by lane 47 of the previous accepted beat (φ and c are
0 after reset). The phase estimate, in units of 2^-14 turn, is θ(n) = (φ(n) + 4096 c(n)) mod 2^14.

Final derotation and slicing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With i = rnd(θ, 4) mod 1024 and (c, s) from the table, each derotated symbol x' = (a, b) becomes

::

   yr = sat(rnd(a c + b s, 12), 8)
   yi = sat(rnd(b c - a s, 12), 8)

where the saturation is symmetric, to -127 and +127. The soft output is y rotated by the slip quadrant q of
its polarization, which is y (-j)^q. So q = 0 gives (yr, yi), 1 gives (yi, -yr), 2 gives (-yr, -yi) and 3
gives (-yi, yr). The hard decision is sliced from the soft output as the interface document gives it (section
"Beats").

Pilot judgement
~~~~~~~~~~~~~~~

The quadrant of a vector v is 0 when vr >= 0 and vi >= 0, 1 when vr < 0 and vi >= 0, 2 when both are negative
and 3 when vr >= 0 and vi < 0. Rotations are done by swapping and negating, never by adding to a quadrant
number, because the two differ on the axes.

At a known pilot in lane k the engine forms y_X and y_Y of that lane as above, and removes the table values:
a0 = y_X (-j)^(p_X) and b0 = y_Y (-j)^(p_Y). With the current quadrants q_X and q_Y and the pending
differences d_X and d_Y,

::

   a  = a0 (-j)^(q_X),  b = b0 (-j)^(q_Y)
   rX = quadrant(a),  rY = quadrant(b),  rS = quadrant(a + b)
   D  = |ar| + |ai| + |br| + |bi| - |ar + br| - |ai + bi|
   P  = ar^2 + ai^2 + br^2 + bi^2
   g  = 16 when rX = 0 or rY = 0, otherwise 2
   cX = (rX != 0 and rX = d_X),  cY = (rY != 0 and rY = d_Y)
   common = (rX = rY) or (not cX and not cY and g D^2 <= P)

The judgement chooses between the best common rotation and the best pair of own rotations. For a vector in its
own quadrant, ``|vr| + |vi|`` is its projection on that quadrant's diagonal times the square root of 2. The
first four terms of D therefore score the pair (rX, rY), the last two score the common rotation rS, and D is
by how much the pair wins. D cannot be negative. It is 0 when rX = rY, and also when a component lies exactly
on an axis, and it is near 0 for a common slip. One polarization a quarter turn off gives D near 2A and a half
turn near 4A, where A is the pilot's component amplitude, whereas P is near 4A^2 (4.5A^2 at Q = 9 dB). With g
= 16 the pair must therefore win by about A/2, a quarter of the pilot amplitude in projection. A pair of two
different nonzero own rotations needs about 1.4A (g = 2), because a single-polarization offset leaves the
other polarization at 0, so such a pair is nearly always a common slip with one noisy pilot component.

If common, the rotation rS is taken for both polarizations. When rS is not 0, both quadrants become (q + rS)
mod 4 from lane k on and the beat's slip flag is set. A polarization whose own rotation differs from rS sets
its pilot error flag. D is the sum of what each polarization loses against its own rotation by taking rS. A
common rotation therefore does not move a polarization whose own vector disagrees with it by more than the
margin.

If not common, the polarizations disagree (for example one of them alone is rotated) and no common rotation is
taken. A polarization whose own rotation is not 0 sets its pilot error flag. If it also equals its pending
difference (cX or cY), that quadrant alone becomes (q_X + rX) mod 4, or (q_Y + rY) mod 4 for Y, from lane k on
and the slip flag is set.

After the corrections of the pilot, each pending difference becomes the own rotation under the new quadrant,
d_X = quadrant(a0 (-j)^(q_X')) and likewise d_Y. This is rX for a polarization that was not moved, 0 for one
moved by its own rotation, and quadrant(a (-j)^(rS)) after a common rotation, which is 0 unless its own
rotation differed from rS. A polarization alone thus moves only when the same own rotation is seen at two
consecutive pilots, counting a pilot at which a common rotation left it in disagreement. A pilot that confirms
a pending difference is judged common only when both own rotations agree. This keeps the pilot after a
single-polarization offset was first seen from rotating the other polarization, while a pending difference
that noise left in one polarization cannot split a common slip.

Pilots of one beat are judged in lane order, each with the quadrants and pending differences left by the one
before, so a beat can hold several corrections. Quadrants and pending differences are 0 after reset. A restart
beat is judged from that cleared state. A beat without signal and the beats before the first frame start judge
no pilot and leave both unchanged, so a loss of signal does not count false slips. The pilot components lie
within plus or minus 127, and all terms are exact integers (D <= 508, 16 D^2 < 2^22, P < 2^16).

Noise alone passes for a slip now and then. Without any offset at Q = 9 dB a quadrant moves at about one
judged pilot in 10^4 to 10^5, and the slip counter of a clean link is not expected to stay at zero.

The judgement must meet the limits below at Q = 9 dB, pilot spacing 32 and lag 16, each measured over at
least 10,000 events. Here Q is the per-component amplitude of the pilot values y_X and y_Y over the standard
deviation of their noise, 10^(9/20) = 2.818, with the pilot amplitude of the target cases (45 in both).

+----------------------------------------------------------+-----------------------------+
| Event and measure                                        | Limit                       |
+==========================================================+=============================+
| common slip of 1, 2 or 3 quarter turns, both quadrants   | at least 99.9 % of slips    |
| corrected at the first pilot after it                    |                             |
+----------------------------------------------------------+-----------------------------+
| one polarization offset by 1, 2 or 3 quarter turns, the  | at most 2 % of events       |
| other quadrant moved at any of the next four pilots      |                             |
+----------------------------------------------------------+-----------------------------+
| the same offset, corrected by the second pilot after it  | at least 95 % of events     |
+----------------------------------------------------------+-----------------------------+
| the same offset, corrected by the fourth pilot           | at least 99.9 % of events   |
+----------------------------------------------------------+-----------------------------+

16QAM modulation removal
~~~~~~~~~~~~~~~~~~~~~~~~

In 16QAM mode the power of each frequency-derotated symbol, p = a^2 + b^2, sorts it into a ring. Symbols
with p below ``RING_INNER`` are inner, those at or above ``RING_OUTER`` are outer, and the rest are middle. A
symbol that meets both tests (possible only when ``RING_INNER`` is above ``RING_OUTER``) counts as outer.
Inner and outer symbols lie on the diagonals, so their fourth power carries the phase as in QPSK. The fourth
power v of each symbol is computed as for QPSK and then replaced by rnd(v, ``OUTER_SHIFT``) for an outer
symbol and by 0 for a middle one, before the joint sum and the U shift. Pilots are sent at the outer-corner
amplitude, so they count as outer symbols.

As an example, take 16QAM levels of 15 and 45 input LSBs per axis, which are 30 and 90 in the half-LSB units
of a, b. The three rings then have the powers 1,800, 9,000 and 16,200, and the reset thresholds of 5,400 and
12,600 sit halfway between them.

The modulation is a symbol setting and switches at the frame-start lane f. The U shift is an estimator
setting and switches only at the next beat. Lanes f to N - 1 of the switching beat therefore use the larger
of the old and the new U shift, so that terms of the new modulation do not enter the filter at a scale that
is too large. This holds for every symbol switch at a lane above 0, whatever the modulations.

Differential decoding
~~~~~~~~~~~~~~~~~~~~~

Differential decoding is the differential logical detection of Section VII, which turns a cycle slip into a
single symbol error at the price of doubling the bit error rate. The quadrant number of a symbol is {bit 1,
bit 0 xor bit 1} of its hard decision, so the sign pairs (re, im) = (+, +), (-, +), (-, -) and (+, -) give 0,
1, 2 and 3. With differential decoding, bits 1 and 0 of lane k are replaced by the Gray bits of the difference
(q(n) - q(n - 1)) mod 4, where q(n - 1) is the quadrant of the previous symbol of the same polarization in
accepted order, whatever its lane, beat or pilot, and the Gray bits of a quadrant d are bit 0 = d[1] xor d[0]
and bit 1 = d[1]. The previous quadrant is tracked in both modes and is 0 after reset. The transmitter
precodes each data symbol against the symbol sent before it, pilots included, so the decoded pilot lanes carry
no data. For example, a symbol in quadrant 3 after one in quadrant 1 gives the difference 2, and bits 1 and 0
become 1 and 1.

Frequency loop
~~~~~~~~~~~~~~

The loop measures the residual offset on the joint terms. For beat m the differential sum is

::

   E = sum_{k=0..N-1} U(Nm + k) conj(U(Nm + k - 1))

computed exactly, where the term before lane 0 is lane N - 1 of the previous accepted beat (0 after reset).
The beat carries signal when ``|Er| + |Ei| >= SIGNAL * 2^12``. The arg of E is found by the CORDIC of "Root
and cycle count" from a normalized input. With ``M = max(|Er|, |Ei|)`` and s the number of bits of M above 19
(0 when M < 2^19), the CORDIC starts from (Er >> s, Ei >> s). Its 16-bit angle z, read as a signed number e in
units of 2^-16 turn, is the measurement. It is four times the residual offset per symbol, because the terms
are fourth powers.

The update u of beat m is 0 when the loop is off or the beat has no signal, and otherwise e * 2 for GAIN = 0,
e for GAIN = 1 and rnd(e, GAIN - 1) for larger gains. This is μ e / 4 in units of 2^-24 turn with
μ = 2^-(5 + GAIN). The loop and the threshold of beat m are those in force for beat m.

Each update is applied K = 18 accepted beats later and first used by beat m + K + 1, so the beat at which it
lands does not depend on gaps or stalls. With Δ(n) the offset used for beat n,

::

   Δ(m + K + 1) = Δ(m + K) + u(m)

where the addition wraps modulo 2^22. The wrap holds Δ in [-1/8, 1/8) turn per symbol, a quarter turn wide.
The fourth power cannot see a quarter-turn step, so a pull towards f - Rs/4 near the edge of the range lands
back inside it, and the next pilot corrects the quadrant that is left. A beat that switches the estimator
settings with ``KEEP_DELTA`` = 0 uses ``DELTA`` instead of Δ(n - 1) + u(n - K - 1), and the updates still
queued then go on being applied to the loaded value. After reset Δ is ``DELTA``'s reset value and no update is
queued.

A beat without signal adds a zero update, so a loss of signal does not walk Δ away. The loop is stable for μ
up to about 2^-4 with this delay, and 2^-5 is therefore the largest gain offered. A residual offset of f turns
per symbol is pulled in when ``|f| < 1/8``, less the noise margin of the measurement, and within about 40/μ
beats.

Residual pilot error
~~~~~~~~~~~~~~~~~~~~

At each judged pilot we take the vector of each polarization after the corrections made at that pilot. This
is a' = a (-j)^r after a common rotation r, a' = a (-j)^(rX) after a correction of X alone, and a' = a
otherwise, and likewise b' for Y. Over its judged pilots the beat forms two residual sums, the error sum of
(a'i - a'r)^2 + (b'i - b'r)^2 and the power sum of (a'r + a'i)^2 + (b'r + b'i)^2. It also counts its judged
pilots, its pilots with a correction and its polarization pilot errors. The monitors add these up as the
interface document describes (section "Registers").
