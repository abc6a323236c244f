Dispersion compensator interface
================================

The compensator removes the chromatic dispersion of the fibre from the sample stream of one subcarrier. It
takes 96 X and 96 Y samples a beat, filters both polarizations with the same frequency response by
overlap-save (N = 128 point transforms, P = 32 samples of overlap) and hands on 96 X and 96 Y samples a beat
a fixed number of cycles later. Software fills the coefficient bank, directly or through the built-in chirp
generator, over a 32-bit APB4 port. The output values are defined bit for bit in "Dispersion compensator
design" (section "Arithmetic"), and a bit-true model of that section gives the expected output of each test.

Ports
-----

The top (``cpr_cd_top``) takes one configuration struct and three type parameters. The defaults give the
full build. The layout build (``cpr_cd_top_layout``) uses ``CPR_CD_CFG_LAYOUT`` and ``beat_layout_t``.

================ ================================== ============================================================
Parameter        Default                            Meaning
================ ================================== ============================================================
``CFG``          ``cpr_cd_pkg::CPR_CD_CFG_DEFAULT`` ``samples`` (M) 96, ``points`` (N) 128, ``history`` (P) 32
``beat_t``       ``cpr_cd_beat_pkg::beat_t``        input and output beat
``apb_req_t``    ``cpr_cd_beat_pkg::apb_req_t``     APB4 request
``apb_resp_t``   ``cpr_cd_beat_pkg::apb_resp_t``    APB4 response
================ ================================== ============================================================

The layout configuration has M = 24, N = 32 and P = 8. Both builds have P = N/4 and M = N - P, and N is 128
or 32.

================ ========= ============== ==================================================================
Port             Direction Type           Description
================ ========= ============== ==================================================================
``clk_i``        in        logic          the single clock, 360 MHz
``rst_ni``       in        logic          reset, active low, asserted in step with ``clk_i`` (see "Reset")
``in_valid_i``   in        logic          input beat valid
``in_ready_o``   out       logic          input beat ready
``in_beat_i``    in        beat_t         input beat
``out_valid_o``  out       logic          output beat valid
``out_ready_i``  in        logic          output beat ready
``out_beat_o``   out       beat_t         output beat
``apb_req_i``    in        apb_req_t      APB4 request (PADDR, PPROT, PSEL, PENABLE, PWRITE, PWDATA, PSTRB)
``apb_resp_o``   out       apb_resp_t     APB4 response (PREADY, PRDATA, PSLVERR)
================ ========= ============== ==================================================================

Beats
~~~~~

A beat is a packed struct ``{y, x}`` of two arrays ``cplx8_t [M-1:0]``, sample 0 the oldest and in the least
significant position. ``cplx8_t`` is ``{re, im}`` with two signed 8-bit fields. The full build's beat is
3,072 bits wide. Input and output beats have the same type.

Samples are numbered in the order they were accepted, so sample j of the m-th accepted beat (m = 0, 1, ...
from reset) is sample n = Mm + j of its polarization. Samples before the first accepted beat count as zero.

Output relation
---------------

Each polarization is filtered alone, with the same coefficients for X and Y. For beat m the compensator forms
the block of N samples x(Mm - P) to x(Mm + M - 1), takes its N-point DFT, multiplies bin k by the active
bank's coefficient H(k), takes the inverse DFT and keeps outputs P to N - 1 as output samples 0 to M - 1 of
beat m. Up to rounding, output sample n of a polarization is therefore

    y(n) = sum over i = 0 to P of h(i) x(n - i),   h = IDFT(H),

provided that h(i) is small for i > P. Taps beyond P wrap around the block and reach samples of the same
beat that lie later in time, differently for each sample position, so the coefficients should keep the
response inside P + 1 taps. The band window of the chirp generator keeps most of it there, but not all. A
band-limited chirp rings beyond its group-delay span, and at the range edges (±5,000 ps/nm with E = 39)
1.55 percent of the response's energy (-18.1 dB) lies beyond tap P, 1.27 percent (-19.0 dB) with E = 36. An
impulse of 127 in the last sample of a beat then puts up to 4 LSB on earlier samples of the same beat. The
accuracy targets below count this leak.

The arithmetic is fixed point, and "Dispersion compensator design", section "Arithmetic", gives each
rounding. Only the last step saturates, to 8 bits, and saturated components are counted in ``SAT_COUNT``.
No internal value wraps for any input and any bank whose components lie within the coefficient range.

After reset the bank holds the pure delay H(k) = exp(-j 2π (P/2) f_k / N), so output sample n equals input
sample n - P/2 (n - 16 in the full build, n - 4 in the layout build) to within one LSB. The difference comes
from the rounding of the transforms and is reproduced by the bit-true model.

Stream protocol
---------------

A beat is accepted in a cycle where ``in_valid_i`` and ``in_ready_o`` are both high, and delivered in a cycle
where ``out_valid_o`` and ``out_ready_i`` are both high. ``in_valid_i`` may fall again without a transfer.
``out_valid_o`` stays high and ``out_beat_o`` stable until the beat is delivered or ``rst_ni`` falls, which
takes the beat back. The downstream block may hold ``out_ready_i`` low until it sees ``out_valid_o``.

The compensator is one pipeline that advances as a whole. In an *advancing cycle* all stages move one slot on,
and a cycle without an accepted beat sends a bubble. ``in_ready_o`` is high in the advancing cycles and only
in them. A beat enters the output buffer at the end of its 17th advancing cycle in the full build (13th in the
layout build), counting its acceptance as the first, and is presented on ``out_valid_o`` from the next cycle
unless an older beat is still waiting in the buffer. With the pipeline advancing in every cycle, a beat
accepted in cycle t is presented in cycle t + 17 (``cpr_cd_pkg::latency``, within the specification's limit
of 24).

The output stage is a two-entry buffer. The pipeline stops in a cycle if, and only if, the buffer held two
beats at the end of the previous cycle. A low ``out_ready_i`` with an empty or half-full buffer costs nothing.
Gaps and stalls lose, duplicate or reorder nothing, and because the history and the monitors advance only on
accepted beats, the output depends only on the accepted samples and on the bank that filters each beat.

Coefficients
------------

Banks
~~~~~

The *active bank* holds N complex coefficients H(0) to H(N - 1), one per DFT bin, and filters the stream. The
*shadow bank* has the same size and is not read by the data path. Software writes the shadow bank through
``COEF_DATA`` or has the chirp generator fill it, and ``COMMAND.APPLY`` copies the whole shadow bank into the
active bank. Both banks can be read.

A coefficient is a pair of signed 12-bit parts with unity at 2^10. Each part must lie within [-1024, 1024],
which is the *coefficient range*. A write outside it is refused, which keeps both banks within range.

Bin k holds frequency f_k = k for k < N/2 and f_k = k - N for k >= N/2, in units of the bin spacing
fs/N, where fs is the sample rate.

Chirp and band window
~~~~~~~~~~~~~~~~~~~~~

The chirp generator writes

    H(k) = W(f_k) exp(j 2π (a f_k^2 + b f_k)),   b = -P/(2N) turns per bin,

into the shadow bank. The linear term delays the stream by P/2 samples, which centres the response in the
P + 1 taps. The chirp a, in turns per squared bin, is ``CHIRP`` / 2^32 as a signed number.

In the terms of the block, H(k) delays bin f by P/2 - 2aN f samples. The front end is taken to map the
optical frequency f0 + f to baseband frequency +f (I + jQ proportional to the signal field times the
conjugate of the local oscillator), and a bin at frequency f holds f = f_k fs/N. A fibre of accumulated
dispersion D·L (ps/nm) at wavelength λ then multiplies the spectrum by exp(jπ D L λ^2 f^2 / c). Its group
delay -D L λ^2 f / c falls with f for positive D·L, because higher frequencies travel faster in standard
single-mode fibre. The compensator applies the inverse, so

    a = -D L λ^2 fs^2 / (2 c N^2),

negative for the positive D·L of standard single-mode fibre. For example +5,000 ps/nm at 1550 nm,
fs = 32 GS/s (16 GBd at two samples per symbol) and N = 128 give a = -1.2522e-3, so ``CHIRP`` = -5,378,022
(0xFFAD_F01A), and -5,000 ps/nm gives ``CHIRP`` = 5,378,022. The layout build's N = 32 gives 16 times these.
A front end with the opposite mapping needs the opposite sign. Because the bit-true phase is exact, a is
rounded only once, into ``CHIRP``.

The band window W keeps the chirp to the signal band. Across the whole sampled band the chirp's group delay
spans far more than P samples (about 40 samples at 5,000 ps/nm in the full build), and the taps it would put
beyond P wrap around the block. W is one for ``|f|`` <= E, where E is ``EDGE``, follows a short raised-cosine
taper over the next three bins (weights 219/256, 128/256 and 37/256 at ``|f|`` = E + 1, E + 2, E + 3) and is
zero from E + 4 on. Software sets E to the first bin at or beyond the edge of the signal band, E = ceil((1 +
ρ) Rs / 2 / (fs/N)) for symbol rate Rs and roll-off ρ, which is 36 for ρ = 0.1 and 39 for ρ = 0.2 at 16 GBd in
the full build. Within that band the group delay spreads over about 25 samples at ±5,000 ps/nm, which leaves
room inside P = 32 for most of the ringing (see "Output relation"). An ``EDGE`` of N/2 or more sets W to one
everywhere, and with ``CHIRP`` = 0 the generator then writes the reset bank, the pure delay.

The specified range is ±5,000 ps/nm at 16 GBd, two samples per symbol and a roll-off up to 0.2, with E set as
above, in the full build. The layout build (N = 32, P = 8) has no specified range, because it exists for
layout and gate-level checks, and its tests use chirps and edges from the same formulas. Lower symbol rates
need fewer samples of spread, because the spread scales with the square of the symbol rate.

GENERATE
~~~~~~~~

A ``COMMAND.GENERATE`` write that is not refused starts the generator with the values of ``CHIRP`` and
``EDGE`` in that cycle. ``STATUS.BUSY`` reads 1 from the next cycle for N + 4 cycles, so a GENERATE
completing in cycle t leaves BUSY high in cycles t + 1 to t + N + 4 and low from t + N + 5. The generator runs
whether or not beats stream. When BUSY falls, the shadow bank holds the generated coefficients, written in an
order that is not specified. While BUSY is high, a write or read of the shadow bank through ``COEF_DATA``, an
APPLY and another GENERATE are refused. Writes of ``CHIRP`` and ``EDGE`` are accepted and reach the next
GENERATE.

APPLY
~~~~~

A ``COMMAND.APPLY`` write that is not refused tags the pipeline slot that enters the pipeline in the first
advancing cycle from the cycle in which the write completes, whether that slot holds a beat or a
bubble. A write completing in the cycle in which a beat is accepted therefore tags that beat, and the beat is
filtered with the new bank. When the tagged slot reaches the spectral multiply, the active bank is loaded
from the shadow bank. Each beat is therefore filtered by one bank only, the old bank for the beats accepted
before the tagged slot and the new bank for all later beats.

The load happens at the end of the eighth advancing cycle of the full build (the sixth of the layout build),
counting the cycle that takes the tag as the first (``cpr_cd_pkg::load_delay``). Bubbles advance too, so the
load does not wait for traffic, and only a full output buffer delays it. ``STATUS.PENDING`` reads 1 from the
cycle after the APPLY write through the cycle of the load. With the pipeline advancing in each cycle, an
APPLY completing in cycle t loads at the end of cycle t + 7 and PENDING reads 0 again from cycle t + 8. While
PENDING is high, a write of the shadow bank, a GENERATE and another APPLY are refused. Reads of either bank
are allowed and show the banks as they stand, so a read of the active bank in the cycle of the load returns
the old coefficient.

Registers
---------

The register port is a 32-bit APB4 slave. It answers each access with ``PREADY`` high in its access phase,
except in reset. ``PADDR`` is a byte address and its two low bits are ignored. ``PPROT`` is ignored. Writes
honour ``PSTRB``, and a byte lane whose strobe is low keeps its old value, except for ``COEF_DATA`` (see
below). Reserved bits read as zero and ignore writes. A refused access answers ``PSLVERR``, changes nothing
and reads as zero. ``PSLVERR`` is low outside the access phase.

Register map
~~~~~~~~~~~~

=========== ================= ====== ====================================================================
Offset      Name              Access Description
=========== ================= ====== ====================================================================
0x000       ``ID``            RO     block and revision, 0x4344_4310
0x004       ``COMMAND``       WO     APPLY, GENERATE and counter clear, reads as zero
0x008       ``CHIRP``         RW     chirp a of the generator
0x00C       ``EDGE``          RW     band edge E of the generator
0x010       ``POWER_WINDOW``  RW     length of the input power window
0x020       ``COEF_INDEX``    RW     bank and bin reached through ``COEF_DATA``
0x024       ``COEF_DATA``     RW     coefficient at ``COEF_INDEX``
0x030       ``STATUS``        RO     generator busy, apply pending, started
0x034       ``BEAT_COUNT``    RO     accepted beats since reset, modulo 2^32
0x038       ``SAT_COUNT``     RO     saturated output components
0x040       ``POWER_X``       RO     X input power of the last complete window
0x044       ``POWER_Y``       RO     Y input power of the last complete window
0x048       ``POWER_COUNT``   RO     complete power windows since reset, modulo 2^32
=========== ================= ====== ====================================================================

Fields
~~~~~~

================= ====== =========== ========== ================================================================
Register          Bits   Field       Reset      Description
================= ====== =========== ========== ================================================================
``ID``            31:8   BLOCK       0x434443   the block ("CDC")
``ID``            7:4    MAJOR       1          major revision
``ID``            3:0    MINOR       0          minor revision
``COMMAND``       0      APPLY       0          copy the shadow bank into the active bank (see "APPLY")
``COMMAND``       1      GENERATE    0          run the chirp generator (see "GENERATE")
``COMMAND``       2      CLEAR       0          clear ``SAT_COUNT``
``CHIRP``         31:0   CHIRP       0          a in 2^-32 turn per squared bin, signed
``EDGE``          7:0    EDGE        N/2        E in bins, values above N/2 act as N/2
``POWER_WINDOW``  3:0    LOG         10         2^LOG accepted beats a window, values above 10 act as 10
``COEF_INDEX``    7:0    INDEX       0          bin k. An index of N or more makes ``COEF_DATA`` answer
                                                ``PSLVERR``
``COEF_INDEX``    16     ACTIVE      0          1 selects the active bank, 0 the shadow bank
``COEF_DATA``     15:0   RE          \-         real part, the 12-bit value sign-extended
``COEF_DATA``     31:16  IM          \-         imaginary part, the 12-bit value sign-extended
``STATUS``        0      BUSY        0          the generator runs
``STATUS``        1      PENDING     0          an APPLY waits for its load
``STATUS``        2      STARTED     0          a beat has been accepted since reset
``BEAT_COUNT``    31:0   COUNT       0          accepted beats
``SAT_COUNT``     31:0   COUNT       0          saturated output components, saturating at 2^32 - 1
``POWER_X``       31:0   POWER       0          sum of re^2 + im^2 over the X samples of the window
``POWER_Y``       31:0   POWER       0          the same for Y
``POWER_COUNT``   31:0   COUNT       0          complete windows
================= ====== =========== ========== ================================================================

``EDGE`` and ``POWER_WINDOW`` read back as written, also where a value acts as a smaller one. Because
``COMMAND`` bits are actions, a write with all three bits low does nothing. A write whose ``PSTRB[0]`` is
low also does nothing and answers without ``PSLVERR``, whatever its data and whether or not BUSY or PENDING is
high, because the command bits are not written. ``CLEAR`` can be combined with either command, and it is
refused with it.

A ``COEF_DATA`` read returns the entry at ``COEF_INDEX.INDEX`` of the selected bank. A write stores RE and IM
in the shadow bank at that index. After each ``COEF_DATA`` access that is not refused, INDEX steps to the next
bin and wraps from N - 1 to 0. A bank is therefore read or written with one ``COEF_INDEX`` write and N data
accesses.

Refused accesses
~~~~~~~~~~~~~~~~

These accesses answer ``PSLVERR``:

* any access to an offset not in the map, and any write to ``ID``, ``STATUS``, ``BEAT_COUNT``,
  ``SAT_COUNT``, ``POWER_X``, ``POWER_Y`` or ``POWER_COUNT``
* a ``COMMAND`` write with ``PSTRB[0]`` high and APPLY and GENERATE both set
* a ``COMMAND`` write with ``PSTRB[0]`` high and APPLY or GENERATE set while BUSY or PENDING is high
* a ``COEF_DATA`` access while INDEX is N or more
* a ``COEF_DATA`` write with ACTIVE set, with ``PSTRB`` other than 0xF, while BUSY or PENDING is high, or
  with RE or IM, read as a signed 16-bit number, outside [-1024, 1024]
* a ``COEF_DATA`` read with ACTIVE clear while BUSY is high

Monitors
~~~~~~~~

``BEAT_COUNT`` and ``STATUS.STARTED`` change at the end of the cycle in which a beat is accepted.

``SAT_COUNT`` counts output components (each I and each Q of X and Y) that saturated in rounding. A beat's
count is added at the end of the advancing cycle in which it enters the output buffer, which is its
(latency)-th advancing cycle counting the acceptance as the first. With the pipeline advancing in each
cycle, a beat accepted in cycle t is counted at the end of cycle t + 16 of the full build.

The input power is summed over windows of 2^LOG accepted beats, where LOG is ``POWER_WINDOW.LOG`` as it stands
when the window's first beat is accepted. Window 0 starts with the first beat accepted after reset, and each
window starts with the beat after the last beat of the one before. When the last beat of a window is accepted
in cycle t, ``POWER_X``, ``POWER_Y`` and ``POWER_COUNT`` change together at the end of cycle t + 2, so a read
completing in cycle t + 3 or later sees the new window, and one completing earlier sees the previous one. With
LOG = 10 the sums reach at most 3 x 2^30 in the full build and do not wrap.

Requests that meet
~~~~~~~~~~~~~~~~~~

============================================================== ============================================
Case                                                           Outcome
============================================================== ============================================
APPLY in the cycle of an accepted beat                         that beat is the first filtered by the new
                                                               bank
APPLY in a cycle in which the pipeline is stopped              the slot of the next advancing cycle is
                                                               tagged
APPLY with the input idle                                      a bubble is tagged, and the load happens
                                                               after the stated advancing cycles
read of the active bank in the cycle of the load               the old coefficient
shadow write, GENERATE or APPLY in the cycle of the load       refused, PENDING is still high
shadow write, GENERATE or APPLY in the cycle after the load    accepted
GENERATE, APPLY or shadow access in the last BUSY cycle        refused
``CLEAR`` in the cycle in which a beat's count is added        ``SAT_COUNT`` holds that beat's count
``POWER_WINDOW`` write inside a window                         takes effect at the next window
``POWER_WINDOW`` write in the cycle of a window's first beat   that window uses the new value
``CHIRP`` or ``EDGE`` write while BUSY                         accepted, used by the next GENERATE
``COEF_INDEX`` write while BUSY or PENDING                     accepted
``COMMAND`` write with ``PSTRB[0]`` low while BUSY or PENDING   nothing happens, no ``PSLVERR``
============================================================== ============================================

Accuracy
--------

The specification sets two accuracy targets for the full build, measured on the RTL's output by the
top-level target cases. Both hold for input levels from 1/8 to 1/4 of full scale (the rms of each I and Q
component against 128), dispersion from 0 to ±5,000 ps/nm at 16 GBd and two samples per symbol, roll-off 0.1
and 0.2, and ``CHIRP`` and ``EDGE`` set as in "Chirp and band window".

* The output's error against a float64 overlap-save of the same blocks, the same chirp and the same window
  (exact coefficients, no rounding) on the same 8-bit input is at least 30 dB below the output signal.
* For QPSK at Q = 9 dB and 16QAM at a pre-FEC BER of 2e-2, after an ideal matched filter and sampler, the
  BER-derived Q of the output is within 0.2 dB of that of an ideal float64 compensation of the same 8-bit
  input (the exact inverse of the dispersion over a long FFT), so that the block, the truncation, the wrap
  and the window count against it.

Reset
-----

``rst_ni`` resets all control registers asynchronously, and its release is synchronized inside the compensator
with two flip-flops. While the compensator is in reset ``in_ready_o``, ``out_valid_o`` and ``PREADY`` are low,
and no transfer is accepted. ``in_ready_o`` and ``PREADY`` go high after the third rising edge of ``clk_i``
that follows the rise of ``rst_ni`` (the second or the fourth when the rise comes within the synchronizer's
removal or recovery window of an edge), and a beat or an APB access presented in that first cycle is accepted.
An APB access under way while the compensator is in reset is held by the low ``PREADY`` and completes in that
first cycle.

While the neighbours run, ``rst_ni`` must be asserted synchronously to ``clk_i``. It falls between 56 ps and
555 ps after a rising edge of ``clk_i`` (0.02 and 0.2 of the period at 360 MHz) and stays low across at least
the next rising edge. ``rst_ni`` clears ``in_ready_o``, ``out_valid_o`` and the APB outputs through gates
within the same cycle, so the neighbours see them low at the next edge and no transfer is made into logic that
is in reset. A beat or an APB access completed at the edge before the fall counts as made before the reset.
The release may come at any time after that edge, because it reaches the logic only through the synchronizer.
While the neighbours are themselves held in reset, as at power-up, ``rst_ni`` may fall at any time.

A reset loses the beats in flight and a running generation, returns all registers, counters and both banks to
their reset values (the pure delay) and clears the history, so the first beat after reset sees P zero samples
before it. The data path registers are not reset, and they carry nothing that reaches the outputs after the
first latency advancing cycles.
