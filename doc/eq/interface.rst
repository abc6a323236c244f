Butterfly equalizer interface
=============================

The equalizer takes the sample stream of one subcarrier at two samples per symbol, 96 X and 96 Y samples a
beat, and hands on 48 X and 48 Y symbols a beat at one sample per symbol, a fixed number of cycles later. It
adapts its four complex filters itself, by the constant-modulus algorithm (CMA) or decision-directed (DD),
and software sets it up, reads its monitors and reads or writes its taps over a 32-bit APB4 port. The output
values are defined bit for bit in "Butterfly equalizer design" (section "Arithmetic"), and a bit-true model of
that section gives the expected output of each test.

Ports
-----

The top (``cpr_eq_top``) takes one configuration struct and four type parameters. The defaults give the full
48-lane build. The 12-lane layout build (``cpr_eq_top_layout``) uses ``CPR_EQ_CFG_LAYOUT`` and the
``*_layout_t`` types of ``cpr_eq_beat_pkg``.

================ =================================== ==========================================================
Parameter        Default                             Meaning
================ =================================== ==========================================================
``CFG``          ``cpr_eq_pkg::CPR_EQ_CFG_DEFAULT``  ``lanes`` 48, ``taps`` 11, ``k_update`` 56
``in_beat_t``    ``cpr_eq_beat_pkg::in_beat_t``      input beat
``out_beat_t``   ``cpr_eq_beat_pkg::out_beat_t``     output beat
``apb_req_t``    ``cpr_eq_beat_pkg::apb_req_t``      APB4 request
``apb_resp_t``   ``cpr_eq_beat_pkg::apb_resp_t``     APB4 response
================ =================================== ==========================================================

The layout configuration has 12 lanes, 11 taps and the same ``k_update``. ``taps`` (N below) must satisfy
N mod 4 = 3, so that the centre tap falls on an even sample.

================ ========= ============== ==================================================================
Port             Direction Type           Description
================ ========= ============== ==================================================================
``clk_i``        in        logic          the single clock, 360 MHz
``rst_ni``       in        logic          reset, active low, asserted in step with ``clk_i`` (see "Reset")
``in_valid_i``   in        logic          input beat valid
``in_ready_o``   out       logic          input beat ready
``in_beat_i``    in        in_beat_t      input beat
``out_valid_o``  out       logic          output beat valid
``out_ready_i``  in        logic          output beat ready
``out_beat_o``   out       out_beat_t     output beat
``apb_req_i``    in        apb_req_t      APB4 request (PADDR, PPROT, PSEL, PENABLE, PWRITE, PWDATA, PSTRB)
``apb_resp_o``   out       apb_resp_t     APB4 response (PREADY, PRDATA, PSLVERR)
================ ========= ============== ==================================================================

Beats
~~~~~

The beats are packed structs, listed from the most significant field down. ``cplx8_t`` is ``{re, im}`` with
two signed 8-bit fields. Arrays are packed with element 0 in the least significant position. With 48 lanes
the input beat is 3,072 bits and the output beat 1,536 bits.

===================== ========================== ==========================================================
Field                 Type                       Meaning
===================== ========================== ==========================================================
``in_beat_t.y``       ``cplx8_t [2*LANES-1:0]``  Y samples, sample 0 the oldest
``in_beat_t.x``       ``cplx8_t [2*LANES-1:0]``  X samples
``out_beat_t.y``      ``cplx8_t [LANES-1:0]``    Y symbols, lane 0 the oldest
``out_beat_t.x``      ``cplx8_t [LANES-1:0]``    X symbols
===================== ========================== ==========================================================

Samples are numbered in the order they were accepted, so sample s of beat m is sample 2Lm + s of its
polarization, where L is the number of lanes. Cycles without an accepted beat carry no sample. Before the
first beat after reset every sample counts as zero, which is the history that the first beat's early lanes
see. Output lane n of beat m is symbol Lm + n - 2, because the centre tap of lane n falls on sample
2(Lm + n) - 4 ("Butterfly equalizer design", section "Butterfly FIR", gives the offset for other N). With the
centre spike loaded, lane n of output beat m therefore equals that sample.

Stream protocol
---------------

A beat is accepted in a cycle where ``in_valid_i`` and ``in_ready_o`` are both high, and delivered in a cycle
where ``out_valid_o`` and ``out_ready_i`` are both high. ``in_valid_i`` may fall again without a transfer.
``out_valid_o`` stays high and ``out_beat_o`` stable until the beat is delivered or ``rst_ni`` falls, which
takes the beat back. The downstream block may hold ``out_ready_i`` low until it sees ``out_valid_o``.

Every recursion of the equalizer (the taps, the frequency smoother, the phase accumulator, the window
counters and the monitors) advances only on accepted beats and is defined in beats. The output is therefore a
function of the accepted samples, the register writes and the beats at which they were made, and gaps and
stalls do not change it.

Latency and stalls
~~~~~~~~~~~~~~~~~~

The equalizer is one pipeline that advances as a whole, and a cycle without an accepted beat sends a bubble
down it. A beat accepted in cycle t is presented on ``out_valid_o`` in cycle t + 7, counting only cycles in
which the pipeline advanced (``cpr_eq_pkg::Latency``, within the specification's limit of 12).

The output stage is a two-entry buffer. The pipeline stops in a cycle if, and only if, the buffer held two
beats at the end of the previous cycle. ``in_ready_o`` is high in the cycles in which the pipeline advances and
low in the others. A low ``out_ready_i`` with an empty or half-full buffer costs nothing. Gaps and stalls lose,
duplicate or reorder nothing.

Accumulation windows
--------------------

Adaptation works in accumulation windows of G accepted beats, G = 2^(6 + ``WINDOW.GLOG``) from 64 to 1024.
Window 0 starts with the first beat accepted after reset, and each window starts with the beat after the last
beat of the one before. The length of a window is the G in effect at its first beat.

Settings
~~~~~~~~

The settings are the fields of ``CTRL``, ``R2``, ``DD_LEVEL``, ``STEP``, ``WINDOW``, ``TRACK``,
``TRACK_THRESHOLD``, ``RING``, ``LOS``, ``FLOOR``, ``RHO`` and ``CENTRE``. A window works under the register
values as they stand when its first beat is accepted, and a write that completes in the cycle of that
acceptance counts as made before it. While no beat has been accepted since reset, a write takes effect at
once. All beats of a window therefore pass through the filters, the tracker, the error and the correlator
under one set of settings.

Modes
~~~~~

``CTRL.MODE`` selects the error. In CMA every window uses the CMA error, in DD the DD error. In AUTO the
windows that are not frozen are counted. The first ``WINDOW.AUTO`` of them use CMA and the others DD. A
frozen window does not advance the count, and it uses CMA while fewer than ``WINDOW.AUTO`` windows have been
counted and DD after. The count starts again from zero at a window that starts in AUTO after a window that
did not, and at the first window that starts after a restart event. A restart event is a
``COMMAND.TAP_RESET`` write, or the report beat of a window that reloaded the centre spike, reinitialized
the Y row or was a loss of signal. The report beat of window j falls inside window j + 1, so such a window
restarts the count from window j + 2 on, whatever the gaps. The tracker runs in all modes, so that it has
settled when DD starts.

``CTRL.FREEZE`` holds the taps. A frozen window forms no update, its gradient is discarded and it starts no
pending span, while its monitors are reported as usual.

Tap updates
~~~~~~~~~~~

At the end of a window that is not frozen an update is formed from the window's gradient and the taps, as
"Butterfly equalizer design" describes in section "Update". It is applied to the tap set at the acceptance of
the window's *report beat*, which is beat K of the next window (K = ``k_update`` = 56, counting the first beat
of the next window as beat 0), so the first beat filtered with the new taps is that report beat. Because
G > K, at most one update is pending. The span from the acceptance of a window's last beat to the acceptance
of its report beat is the window's *pending span*, shown by ``STATUS.PENDING``. If the stream pauses inside
it, the update waits.

Every window has a report beat, frozen or not. The window's monitors (``ERROR_POWER``, ``OMEGA``,
``STATUS.LOS``, the counters and ``WINDOW_COUNT``) change at its acceptance.

Taps
~~~~

The equalizer keeps 4N tap accumulators, each a 24-bit signed real and imaginary part with unity at 2^22.
The FIR uses the rounded top bits of each, so the tap set that filters a beat is the one in the accumulators
when that beat is accepted, including a change made in the same cycle. A change made while that beat waits in
a stall reaches only the beats accepted after it. After reset and after a tap reset the accumulators hold the
centre spike, with h_XX(c) = h_YY(c) = 2^22 for c = (N - 1) / 2 and all other taps 0.

Software reaches the accumulators through ``TAP_INDEX``, ``TAP_RE`` and ``TAP_IM``. Tap index f N + k
selects tap k of filter f, where f is 0 for XX, 1 for XY, 2 for YX and 3 for YY. Filter XY takes the Y input
into the X output, and filter YX the X input into the Y output. A read returns the accumulator as it stands.
A write is accepted only while the window in progress is frozen (before the first beat, while ``CTRL.FREEZE``
is set) and no update is pending. It changes the accumulator at once, so the first beat accepted after it
is filtered with the new value. Any other write to ``TAP_RE`` or ``TAP_IM`` answers ``PSLVERR`` and changes
nothing.

``COMMAND.TAP_RESET`` loads the centre spike. Outside a pending span it loads the accumulators at once.
Inside one it replaces the pending update, so that the spike lands at the report beat and no update formed
from the old taps loads over it. It replaces only the taps of the update. The window's loss of signal,
reload, reinitialization and move are still reported and counted at its report beat.

Row centring
~~~~~~~~~~~~

CMA can settle a row one or more symbols early or late, and the carrier recovery engine downstream needs the
X and Y outputs on the same symbol. Each window that is not frozen therefore measures the tap-energy centroid
of the X row (filters XX and XY) and of the Y row (filters YX and YY) on the taps as they stand after the
window's last beat is accepted, which are the taps that its update starts from. The taps are smoothed by a
short binomial filter first, so that the part of the taps outside the signal band, which adaptation does not
move, does not pull the centroids towards the centre tap. When ``CTRL.CENTRE`` is set and the window's update
steps the taps (it is not a loss of signal, a reload or a reinitialization), the update also moves whole rows
by two taps, which is one symbol:

* If the X row's centroid lies more than ``CENTRE.TC`` from the centre tap, both rows move two taps towards
  the centre, so both outputs move by one symbol together.
* Otherwise, if the Y row's centroid differs from the X row's by more than ``CENTRE.TD``, the Y row alone
  moves two taps towards the X row's centroid.

A move fills the two vacated taps of each filter with zeros and is part of the window's update, so it lands at
the report beat with the rest. At most one move is made a window, and a move of both rows counts once. The
report beat of a window that moved a row counts it in ``SHIFT_COUNT``, and the next window is not tested for
degeneracy, as after a reinitialization. Both hold also when a ``TAP_RESET`` in the pending span replaced the
update. A move is not a restart event of AUTO. ``CENTROID`` shows both centroids of the last reported window
that was not frozen. "Butterfly equalizer design" gives the measurement bit for bit in section "Row
centring".

The rule is specified for a differential group delay of up to 0.3 symbol, which is 0.6 tap. Correctly aligned
rows have centroids about the group delay apart, and rows a symbol apart come no closer than about two taps
less the group delay, so ``CENTRE.TD`` of one tap leaves about 0.4 tap of margin each way (the model's
figures are in "Butterfly equalizer design", section "Row centring"). The X row's centroid can sit anywhere
within a symbol of the centre, because it follows the channel's delay. Near half a symbol it sits near one tap
off centre, and a rotation sweeps it by up to the group delay. ``CENTRE.TC`` is therefore 1.5 taps after
reset. A move then lands at least half a tap inside the limit on the other side, and a sweep of 0.6 tap cannot
move the rows back. A row may sit up to 1.5 taps (three quarters of a symbol) off centre, which leaves the
outer taps on that side for residual dispersion. Both limits have a floor of one tap (see "Fields"), because a
smaller limit would move a row back and forth in each window.

Requests that meet
~~~~~~~~~~~~~~~~~~

A register access that completes in the cycle in which a beat is accepted counts as made before that beat.
The table lists the outcomes where requests meet on one resource.

============================================================== ==========================================
Case                                                           Outcome
============================================================== ==========================================
settings write in the cycle of a window's first beat           the window uses the new value
tap write in the cycle of a beat's acceptance                  that beat is filtered with the new value
tap write in the cycle of the last beat of an adapting window  accepted, if the window in progress is frozen
                                                               (it cannot be, so it answers ``PSLVERR``)
tap write inside a pending span                                ``PSLVERR``, no change
``TAP_RESET`` in the cycle of a report beat                    the spike lands at that beat
``TAP_RESET`` in the cycle of a window's last beat             the spike loads at once, and the window's
                                                               update is formed from it
``CLEAR`` in the cycle of a report beat                        counters cleared, then the report counted
two ``TAP_RESET`` writes in one pending span                   the spike lands once, at the report beat
write of ``FREEZE`` inside a window                            takes effect at the next window
settings write in the last beats of a window                   the window's decisions use its own
                                                               settings, also those formed after the
                                                               next window's first beat
``CENTRE`` or ``CTRL.CENTRE`` write inside a window            takes effect at the next window
============================================================== ==========================================

Registers
---------

The register port is a 32-bit APB4 slave. It answers every access with ``PREADY`` high in its access phase,
except in reset. ``PADDR`` is a byte address and its two low bits are ignored. ``PPROT`` is ignored. Writes
honour ``PSTRB``, and a byte lane whose strobe is low keeps its old value. An access to an address that is not
listed below, and a write to a read-only register, answers ``PSLVERR`` and changes nothing. Reserved bits read
as zero and ignore writes.

Register map
~~~~~~~~~~~~

=========== ==================== ====== ====================================================================
Offset      Name                 Access Description
=========== ==================== ====== ====================================================================
0x000       ``ID``               RO     block and revision, 0x4551_5510
0x004       ``CTRL``             RW     mode, modulation, freeze, X-Y alignment, row centring
0x008       ``COMMAND``          WO     tap reset and counter clear, reads as zero
0x00C       ``R2``               RW     CMA radii
0x010       ``DD_LEVEL``         RW     DD decision levels
0x014       ``STEP``             RW     step sizes, leakage, X-Y step
0x018       ``WINDOW``           RW     window length and AUTO's CMA windows
0x01C       ``TRACK``            RW     frequency smoother and CMA error shift
0x020       ``TRACK_THRESHOLD``  RW     tracker hold threshold
0x024       ``RING``             RW     16QAM ring thresholds of the tracker
0x028       ``LOS``              RW     loss-of-signal threshold
0x02C       ``FLOOR``            RW     output power floor
0x030       ``RHO``              RW     degeneracy threshold
0x034       ``CENTRE``           RW     row-centring thresholds
0x040       ``TAP_INDEX``        RW     tap selected for ``TAP_RE`` and ``TAP_IM``
0x044       ``TAP_RE``           RW     real part of the selected tap accumulator
0x048       ``TAP_IM``           RW     imaginary part of the selected tap accumulator
0x050       ``STATUS``           RO     state
0x054       ``BEAT_COUNT``       RO     accepted beats since reset, modulo 2^32
0x058       ``ERROR_POWER``      RO     error power of the last reported window
0x05C       ``DEGEN_COUNT``      RO     Y-row reinitializations
0x060       ``LOS_COUNT``        RO     loss-of-signal windows
0x064       ``RELOAD_COUNT``     RO     centre-spike reloads
0x068       ``OMEGA``            RO     frequency estimate of the last reported window
0x06C       ``WINDOW_COUNT``     RO     reported windows
0x070       ``SHIFT_COUNT``      RO     windows that moved a row
0x074       ``CENTROID``         RO     tap-energy centroids of both rows
=========== ==================== ====== ====================================================================

Fields
~~~~~~

==================== ======= ================= ======== ============================================================
Register             Bits    Field             Reset    Description
==================== ======= ================= ======== ============================================================
``ID``               31:8    BLOCK             0x455155 the block ("EQU")
``ID``               7:4     MAJOR             1        major revision
``ID``               3:0     MINOR             0        minor revision
``CTRL``             1:0     MODE              0        0 CMA, 1 DD, 2 AUTO, 3 DD
``CTRL``             2       QAM16             0        16QAM, else QPSK
``CTRL``             3       FREEZE            0        hold the taps
``CTRL``             4       XY_ALIGN          1        turn the Y row towards the X phase each window
``CTRL``             5       CENTRE            1        row centring (see "Row centring")
``COMMAND``          0       TAP_RESET         0        load the centre spike (see "Taps")
``COMMAND``          1       CLEAR             0        clear the five counters
``R2``               15:0    QPSK              4050     CMA radius R2 for QPSK, output LSB squared
``R2``               31:16   QAM16             2970     CMA radius R2 for 16QAM
``DD_LEVEL``         7:0     QPSK              45       QPSK level per axis, output LSB
``DD_LEVEL``         15:8    QAM16             15       16QAM unit level a per axis (levels a and 3a)
``STEP``             4:0     MU_CMA            4        CMA step shift
``STEP``             12:8    MU_DD             4        DD step shift
``STEP``             20:16   LAMBDA            0        leakage shift, 0 for no leakage
``STEP``             27:24   XY_SHIFT          2        X-Y alignment step shift, 0 acts as 1
``STEP``             31:28   reserved          0
``WINDOW``           2:0     GLOG              0        G = 2^(6 + GLOG), values above 4 act as 4
``WINDOW``           15:8    AUTO              16       CMA windows of AUTO
``TRACK``            3:0     SMOOTH            4        frequency smoother shift
``TRACK``            12:8    CMA_SHIFT         16       CMA error shift
``TRACK_THRESHOLD``  19:0    THRESHOLD         64       least ``|re| + |im|`` of a fourth-power sum that moves ω or θ
``RING``             15:0    INNER             1100     inner ring when ``|p|^2 < 16 INNER``
``RING``             31:16   OUTER             3100     outer ring when ``|p|^2 >= 16 OUTER``
``LOS``              19:0    THRESHOLD         16       loss of signal when the window's input power per beat,
                                                        summed over the subset lanes, is below
``FLOOR``            19:0    THRESHOLD         64       reload when a polarization's output power per beat,
                                                        summed over the subset lanes, is below
``RHO``              7:0     RHO               128      degeneracy when ``|C|^2 > RHO/256 P_X P_Y``, 0 turns the
                                                        test off
``CENTRE``           5:0     TC                6        X row's centroid limit from the centre tap, quarter taps,
                                                        values below 4 act as 4
``CENTRE``           13:8    TD                4        limit of the Y row's centroid from the X row's, quarter
                                                        taps, values below 4 act as 4
``TAP_INDEX``        6:0     INDEX             0        f N + k. An index of 4N or more makes ``TAP_RE`` and
                                                        ``TAP_IM`` answer ``PSLVERR``
``TAP_RE``           31:0    VALUE             \-       reads the 24-bit part sign-extended, and a write takes bits
                                                        23:0
``TAP_IM``           31:0    VALUE             \-       as ``TAP_RE``
``STATUS``           1:0     MODE              0        ``CTRL.MODE`` of the window in progress
``STATUS``           2       DD                0        the window in progress uses the DD error
``STATUS``           3       FROZEN            0        the window in progress is frozen
``STATUS``           4       PENDING           0        inside a pending span
``STATUS``           5       LOS               0        the last reported window was a loss of signal
``STATUS``           6       STARTED           0        a beat has been accepted since reset
``OMEGA``            31:0    OMEGA             0        ω of the last beat of the last reported window, 2^-18 turn a
                                                        symbol, sign-extended
``SHIFT_COUNT``      15:0    COUNT             0        windows that moved a row, saturating
``CENTROID``         15:0    X                 0        X row's centroid less the centre tap, 2^-8 tap, signed
``CENTROID``         31:16   Y                 0        Y row's centroid less the centre tap, 2^-8 tap, signed
==================== ======= ================= ======== ============================================================

``MU_CMA`` and ``MU_DD`` shift a gradient step that is divided by the window's length and by its input power
per beat (see "Butterfly equalizer design", section "Update"). The loop gain of a window therefore depends on
neither the input level, the window length nor the build, except for an input power per beat below
2^(17 - μ - log2 G), with μ the step shift, where the gain falls with the input power. The CMA gain grows in
proportion to ``R2`` 2^(16 - ``TRACK.CMA_SHIFT``). The same shift also acts on the leakage term, which is not
normalized. With every register at its reset value but ``RHO`` = 32, CMA from the centre spike meets the
acquisition target of that document's section "Targets", which is measured in the full build, for QPSK inputs
of 32 to 48 LSB per axis at the symbol instants. The range includes unity gain at 45 LSB per axis. A
``MU_CMA`` below 4 with G = 64, or a larger ``R2`` without one more step of ``MU_CMA`` for each doubling, can
make CMA unstable.

Before the first beat, ``STATUS`` shows the register values, so MODE, DD (MODE 1, 3, or AUTO with
``WINDOW.AUTO`` = 0) and FROZEN follow ``CTRL`` at once. ``ERROR_POWER`` is the sum of the squared
quantized errors of both polarizations over the window's subset symbols. ``DEGEN_COUNT``, ``LOS_COUNT``,
``RELOAD_COUNT`` and ``SHIFT_COUNT`` saturate at 2^16 - 1 and ``WINDOW_COUNT`` wraps at 2^32.
``COMMAND.CLEAR`` and reset clear all five. ``BEAT_COUNT``, ``ERROR_POWER``, ``OMEGA`` and ``CENTROID`` are
not cleared by ``CLEAR``. ``COMMAND`` bits are actions, so a write with both bits low does nothing.

Reset
-----

``rst_ni`` resets every control register asynchronously, and its release is synchronized inside the equalizer
with two flip-flops. While the equalizer is in reset ``in_ready_o``, ``out_valid_o`` and ``PREADY`` are low,
and no transfer is accepted. ``in_ready_o`` and ``PREADY`` go high after the third rising edge of ``clk_i``
that follows the rise of ``rst_ni`` (the second or the fourth when the rise comes within the synchronizer's
removal or recovery window of an edge), and a beat or an APB access presented in that first cycle is accepted.
An APB access under way while the equalizer is in reset is held by the low ``PREADY`` and completes in that
first cycle.

While the neighbours run, ``rst_ni`` must be asserted synchronously to ``clk_i``. It falls between 56 ps and
555 ps after a rising edge of ``clk_i`` (0.02 and 0.2 of the period at 360 MHz) and stays low across at least
the next rising edge. ``rst_ni`` clears ``in_ready_o``, ``out_valid_o`` and the APB outputs through gates
within the same cycle, so the neighbours see them low at the next edge and no transfer is made into logic that
is in reset. A beat or an APB access completed at the edge before the fall counts as made before the reset.
The release may come at any time after that edge, because it reaches the logic only through the synchronizer.
While the neighbours are themselves held in reset, as at power-up, ``rst_ni`` may fall at any time.

A reset loses the beats in flight, returns every register, setting, tap accumulator, estimate and counter to
its reset value and clears the sample history. The datapath registers are not reset, and they carry no state
that reaches the outputs after the first 7 accepted beats.
