Dispersion compensator design
=============================

The compensator is an overlap-save filter in the frequency domain. Each accepted beat becomes one block of
N samples per polarization, the last P samples of the previous beat followed by the M new ones. Both blocks
are transformed by fully parallel N-point FFTs, multiplied bin by bin by the active coefficient bank and
transformed back, and the last M outputs of each block leave as the output beat. The first P outputs are
discarded, because circular convolution wraps the filter's tail into them. The full build has N = 128,
P = 32 and M = 96, and the layout build N = 32, P = 8 and M = 24.

::

              +---------+   +--------+   +---------+   +---------+   +--------+
   in beat -->| ingress |-->| FFT    |-->| multiply|-->| IFFT    |-->| output |--> out beat
   M X + M Y  | history |   | X and Y|   | by H(k) |   | M kept  |   | round, |
              +----+----+   +--------+   +----^----+   +---------+   | buffer |
                   |  APPLY tag rides the slot  |                    +--------+
                   +----------------------------+ active bank loaded from the shadow bank
                                                 ^
   APB4 --> regs and monitors --> coef: shadow bank, chirp generator, APPLY and GENERATE

All units sit in one pipeline that advances as a whole. The top registers the stop request of the output
buffer once per unit. The pipeline and ``in_ready_o`` then stop together one cycle after the buffer fills, and
the second buffer entry takes the beat that was already on its way. Each unit carries the slot's sideband
(``info_t``: valid and the APPLY tag) in reset flip-flops next to its data registers, which are not reset.

The control registers are cleared by the synchronized copy of ``rst_ni``. ``rst_ni`` itself also gates
``in_ready_o``, ``out_valid_o`` and the APB outputs at the top, so that an assertion in step with the clock
reaches the ports through a few gates that the constraints time against the output delays, whatever the depth
of the reset tree. The clears behind the gates change later in the same cycle, untimed, and are not seen at
the ports.

Pipeline
--------

A stage holds at most one layer of constant multiplications with the adds around it, two butterfly layers, or
one general complex multiply with its rounding. The full build takes 17 advancing cycles from acceptance to
presentation.

============= ================= ====== ======================================================================
Unit          Instance          Cycles Stages
============= ================= ====== ======================================================================
Ingress       ``u_ingress``     1      block of P history and M new samples per polarization
FFT           ``u_fft_x/y``     6      per radix-4 step: two butterfly layers, then the twiddle layer (the
                                       last twiddle layer shares its cycle with the radix-2 layer)
Multiply      ``u_mult``        2      radix-4 recoding, then partial products, sums and rounding
IFFT          ``u_ifft_x/y``    6      as the FFT, with conjugated twiddles, pruned to the M kept outputs
Output        ``u_output``      2      rounding and saturation, then the two-entry buffer
============= ================= ====== ======================================================================

The layout build's transforms have two radix-4 steps and take 4 cycles each, 13 in all.

Arithmetic
----------

This section defines the output bit for bit. All adds and subtracts are exact. The only rounding is

    round_s(v) = floor((v + 2^(s-1)) / 2^s),

a right shift by s with the half rounded up, applied to the real and imaginary parts separately.

Transform
~~~~~~~~~

The N-point transform of a block v(0) to v(N - 1) is a radix-4 decimation in frequency with a last radix-2
layer, since N = 128 = 4^3 x 2 and N = 32 = 4^2 x 2. A radix-4 step works on each sub-sequence of length L
(L = N in the first step, then L/4 in each step after) with R = L/4. For n = 0 to R - 1 it takes
a = v(n), b = v(n + R), c = v(n + 2R), d = v(n + 3R) and forms two butterfly layers

    t0 = a + c,   t1 = a - c,   t2 = b + d,   t3 = b - d
    y0 = t0 + t2,   y1 = t1 + σ j t3,   y2 = t0 - t2,   y3 = t1 - σ j t3

with σ = -1 for the forward transform and σ = +1 for the inverse. The twiddle layer then gives

    u_q(n) = round_s(y_q x Wq(L, n q)),   q = 0 to 3,

where Wq(L, e) = round(1024 cos(2π e/L)) + σ j round(1024 sin(2π e/L)) is the twiddle with 10 fractional
bits (round to the nearest integer, which is never a tie), the complex product is exact, and s is the step's
shift from the schedule below. Each u_q is a sub-sequence of length R for the next step. Trivial twiddles
(e a multiple of L/4) go through the same formula, so their outputs are rounded like the others whenever s is
not 10. After the last radix-4 step the sub-sequences have length 2, and the radix-2 layer gives
v(0) + v(1) and v(0) - v(1).

With exact arithmetic the result is X(k) = sum over n of v(n) exp(σ j 2π n k / N). The output of sub-sequence
u_q of the first step holds the bins k with k mod 4 = q, the second step splits on the next base-4 digit of k,
and the radix-2 layer gives the top bit. Bin k = q1 + 4 q2 + 16 q3 + 64 c (full build) is therefore the output
of branch q1 of the first step, q2 of the second, q3 of the third and c of the radix-2 layer, and the layout
build has k = q1 + 4 q2 + 16 c. The RTL wires the outputs to their bins, so that all arrays on the ports are
in natural order.

Schedule and widths
~~~~~~~~~~~~~~~~~~~

The forward transform starts from the 8-bit samples and gains two fractional bits at its first twiddle
layer, so that the rounding of the early layers, whose error the later layers amplify, stays small. It gives
them back at the later layers, where the signal is large. The forward transform is not scaled, and its output
is the unnormalized DFT in input units. The inverse transform divides by 4 at each of its first two twiddle
layers, and the output rounding divides by the remaining 8, which is 1/N in all for the full build.

=============== ==================== ==================== ===================================================
Build           Forward shifts       Inverse shifts       Output
=============== ==================== ==================== ===================================================
N = 128         8, 11, 11            12, 12, 10           round_3, then saturate to [-128, 127]
N = 32          8, 12                12, 10               round_3, then saturate to [-128, 127]
=============== ==================== ==================== ===================================================

The spectral multiply is Z(k) = round_10(X(k) x H(k)), the exact complex product of the forward output and the
12-bit coefficient. Output sample j of the beat is inverse output P + j, rounded and saturated. For the
layout build the total scale is 1/4 x 1 x 1/8 = 1/32.

Each value fits the signed word widths below for any 8-bit input and any bank within the coefficient range,
and the RTL asserts this at each layer. The forward widths are the exact maxima of the linear maps from the
box of 8-bit inputs, plus the rounding error. The inverse widths come from the bound ``|value|`` <= g sqrt(S)
N x 256 for a value that sums S products with twiddle gain g, because the Cauchy-Schwarz inequality and
Parseval's theorem limit the sum of ``|X(k)|`` over any S bins to sqrt(S) N x 181 and no coefficient has a
magnitude above sqrt(2). The bound is reached only by an adversarial input and bank, but it costs only a bit
or two over typical values.

=============== ====== ==================================== ==================================================
Build           Input  Per step: butterflies, twiddles      Radix-2 output
=============== ====== ==================================== ==================================================
N = 128 forward 8      11, 13 / 15, 14 / 16, 15             16
N = 128 inverse 17     18, 16 / 17, 15 / 16, 16             16
N = 32 forward  8      11, 13 / 15, 13                      14
N = 32 inverse  15     16, 14 / 15, 15                      15
=============== ====== ==================================== ==================================================

With this schedule the bit-true model puts the output's error against a float64 overlap-save of the same
blocks at 33.5 to 33.8 dB below the signal for input at 1/8 of full scale and 39.5 to 39.8 dB at 1/4, over
QPSK and 16QAM, ±5,000 ps/nm and both roll-offs (``make cd-test-model``). Most of it is the output rounding
itself, which alone would allow 34.9 dB at 1/8 of full scale. In the reset state the output equals the input
delayed by P/2 samples to within one LSB, and exactly in all but a few components in 10,000 of full-scale
random input.

Chirp generator
~~~~~~~~~~~~~~~

The generator computes the phase φ(f) = a f^2 + b f in turns, modulo one, for f = -N/2 to N/2 - 1 with an
exact second-order recursion on 32-bit words that wrap, so it carries no rounding drift. With A = ``CHIRP`` as
a signed integer and B = -P/(2N) x 2^32 = -2^29 (both builds),

    φ(-N/2) = A N^2/4,   d(-N/2) = A (1 - N) + B,
    φ(f + 1) = φ(f) + d(f),   d(f + 1) = d(f) + 2A,

all modulo 2^32, where b f at f = -N/2 is P/4 turns, a whole number, and drops out. The phase goes to the
repository's quarter-wave sine and cosine table through the 10-bit index i = floor((φ + 2^21) / 2^22) mod
1024, which gives C = round(2047 cos(2π i/1024)) and S = round(2047 sin(2π i/1024)). The window weight w is
256 for ``|f|`` <= E, 219, 128 and 37 for ``|f|`` = E + 1, E + 2 and E + 3, and 0 beyond, where E is ``EDGE``
with values above N/2 taken as N/2. The coefficient of bin k = f mod N is

    H(k) = rnd9(w C) + j rnd9(w S),

where rnd9 divides by 2^9 and rounds half away from zero, so that the set is symmetric. With w = 256 this is
C/2 rounded away from zero, so ±2047 gives ±1024 and ±1447 gives ±724, and with A = 0 and E = N/2 the
generator writes the reset bank ``cpr_cd_pkg::delay_coef`` bit for bit.

The generator writes one coefficient a cycle into the shadow bank, with two cycles of phase recursion and
table ahead of the weight and one for the write, so a run takes N + 4 cycles. ``EDGE`` and ``CHIRP`` are
copied when the run starts.

Units
-----

Ingress
~~~~~~~

``cpr_cd_ingress`` registers each accepted beat together with the P history samples per polarization, which
are the last P samples of the previous accepted beat and zero after reset. In an advancing cycle without a
beat the slot is a bubble and the history stays. The unit counts accepted beats, sets STARTED and writes the
APPLY tag of the coefficient unit into the slot's sideband.

Transforms
~~~~~~~~~~

``cpr_cd_fft`` is one generic fully parallel transform, parameterized by N, the number of kept outputs and the
direction, with the schedule and widths of ``cpr_cd_pkg``. The twiddles are constants, and synthesis turns
each product into a few shifted adds. Radix 4 needs twiddles only after every second butterfly layer, and the
full build has 204 non-trivial twiddle products per transform, 52 of them multiples of exp(jπ/4) that cost one
constant (1/sqrt(2)) for both parts. Radix 2 would need twiddles after each layer, and a stage would then hold
only one butterfly layer. The layout build has 28 non-trivial twiddles per transform, 12 of them multiples of
exp(jπ/4).

A general twiddle (c + js) takes three constant products instead of four. The butterfly stage also registers
the sum x + y of each output x + jy that meets a general twiddle. The twiddle stage then forms the real part
as c (x + y) - (c + s) y and the imaginary part as c (x + y) + (s - c) x. Where s has fewer signed digits than
c, s (x + y) is shared instead. The result is exact, so the transform is bit for bit the same. With four
products each butterfly bit fed two of them, and the twiddle stage of the inverse transform missed the clock
with ideal clocks and no buffer repair. The sums add about 2,300 flip-flops per transform in the full build.

The inverse transform of the full build keeps bins 32 to 127. Its radix-2 layer and output registers are built
only for those bins, which saves 32 of the 128 radix-2 adds (8 of 32 in the layout build). The twiddle layer
before it is built in full, because each of its outputs still feeds a kept bin.

Spectral multiply
~~~~~~~~~~~~~~~~~

``cpr_cd_mult`` holds the active bank in flip-flops, read in full each cycle. Its first stage recodes each
spectrum part into radix-4 digits (-2 to 2, each held as a sign, a one and a two select), 8 digits for the
full build's 16-bit parts and 7 for the layout build's 14-bit parts. The second stage forms the partial
products of the digits with the bank by hand, each a select of 0, H or 2H that is inverted for a negative
digit, and sums them with the rounding constant in one tree per part. The recoding does not depend on the
bank, so it can sit ahead of the load. The products are formed in the second stage because the active bank is
loaded from the shadow bank at the advancing edge at which the tagged slot enters the first stage. The slot
ahead of it leaves the first stage at the same edge, with its products formed from the old bank, and the
tagged slot's products are formed one cycle later from the new one. The unit reports the load to the
coefficient unit, which clears PENDING.

We form the partial products by hand because, with the multiplies written as products, synthesis derived
its multiples from the bank in the second stage. Each of those nets drove 20 to 50 loads, and the stage missed
the clock with ideal clocks and no buffer repair.

The active bank is held twice, one copy for each polarization. Both copies load at the same edge and reset to
the pure delay, and the X copy also serves the read-back. Each bank bit then drives the partial products of
one polarization only, half the loads it would drive otherwise. Each copy is declared ``keep`` on its own,
because synthesis otherwise joins registers that hold equal values from reset on, and an assertion checks in
every cycle out of reset that the copies are equal.

Output
~~~~~~

``cpr_cd_output`` rounds and saturates the kept inverse outputs to 8 bits, counts the saturated components of
each valid slot and hands the beat to the repository's two-entry output buffer (``cpr_skid``), whose
``full_next`` flag is the pipeline's stall request. The count goes to the registers at the edge at which the
beat enters the buffer.

Coefficients
~~~~~~~~~~~~

``cpr_cd_coef`` holds the shadow bank, takes ``COEF_DATA`` writes from the registers and runs the generator.
It keeps BUSY and PENDING, and an APPLY that completes in a stopped cycle waits in a flag until the next
advancing cycle, where the ingress takes the tag. Because the registers refuse each request that BUSY or
PENDING rules out, the shadow bank cannot change between an APPLY and its load.

Registers and monitors
~~~~~~~~~~~~~~~~~~~~~~

``cpr_cd_regs`` is the APB4 slave. It decodes the map, checks each refusal rule of the interface in the
access cycle, reads both banks through one multiplexer and keeps ``SAT_COUNT``. The input power monitor sums
re^2 + im^2 of the accepted samples straight from the input port in three clock cycles (group sums, the beat's
total, the window accumulator) that run whether or not the pipeline advances, so its timing depends only on
the acceptance cycle.

Area
----

The full build comes to 0.185 mm2 of standard cells in ``make cd-synth``, against the limit of 0.3 mm2. The
four transforms take 0.103 mm2 and the 256 general complex multiplies of the spectral multiply 0.067 mm2. The
pipeline holds about 140,000 flip-flops, most of them in the transform stages, and the shadow bank and the
two copies of the active bank add 9,216.
The report gives the area per unit and the twiddle count.
