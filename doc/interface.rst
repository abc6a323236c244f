Alterf-CPR interface
====================

The engine sits between the adaptive equalizer and the soft demapper. In each cycle the equalizer can hand
it one beat of 48 X and 48 Y symbols, and a fixed number of cycles later the engine hands the same symbols to
the demapper, derotated and sliced, with a slip flag and two pilot error flags for the beat. Software sets the
engine up and reads its monitors over a 32-bit APB4 port. What follows is what a testbench sees at these
ports. The output values themselves are defined bit for bit in the design document (section "Arithmetic"),
and a bit-true model of that section gives the expected output of every test.

Ports
-----

The top (``cpr_top``) takes one configuration struct and five type parameters. The defaults give the full
48-lane build. The 12-lane layout build (``cpr_top_layout``) uses ``CPR_CFG_LAYOUT`` and the ``*_layout_t``
types of ``cpr_beat_pkg``.

================ ============================== ===============================================================
Parameter        Default                        Meaning
================ ============================== ===============================================================
``CFG``          ``cpr_pkg::CPR_CFG_DEFAULT``   lanes 48, ``d_max`` 16, ``gap_slack`` 2, ``k_delay`` 18
``in_beat_t``    ``cpr_beat_pkg::in_beat_t``    input beat
``out_beat_t``   ``cpr_beat_pkg::out_beat_t``   output beat
``info_t``       ``cpr_beat_pkg::info_t``       sideband carried down the pipeline (internal)
``apb_req_t``    ``cpr_beat_pkg::apb_req_t``    APB4 request
``apb_resp_t``   ``cpr_beat_pkg::apb_resp_t``   APB4 response
================ ============================== ===============================================================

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

The beats are packed structs, and the tables list their fields from the most significant bit down.
``cplx8_t`` is ``{re, im}`` with two signed 8-bit fields, so ``re`` is the upper byte. Arrays are packed with
lane 0 in the least significant position. With 48 lanes the input beat is 1,584 bits and the output beat
2,019 bits.

Input beat (``in_beat_t``):

================= ======================= ==============================================================
Field             Type                    Meaning
================= ======================= ==============================================================
``frame_start``   ``logic [LANES-1:0]``   bit k marks lane k as the first symbol of a pilot frame
``y``             ``cplx8_t [LANES-1:0]`` Y-polarization symbols
``x``             ``cplx8_t [LANES-1:0]`` X-polarization symbols
================= ======================= ==============================================================

Output beat (``out_beat_t``):

================= ======================= ==============================================================
Field             Type                    Meaning
================= ======================= ==============================================================
``slip``          ``logic``               a quadrant correction was made at a pilot of this beat
``pilot_error_y`` ``logic``               a Y pilot of this beat was judged in error
``pilot_error_x`` ``logic``               an X pilot of this beat was judged in error
``pilot_mask``    ``logic [LANES-1:0]``   bit k set where lane k carries a pilot known to the engine
``frame_start``   ``logic [LANES-1:0]``   the input frame-start vector of the same beat
``hard_y``        ``hard_t [LANES-1:0]``  Y hard decisions, 4 bits a symbol
``hard_x``        ``hard_t [LANES-1:0]``  X hard decisions
``soft_y``        ``cplx8_t [LANES-1:0]`` Y derotated symbols
``soft_x``        ``cplx8_t [LANES-1:0]`` X derotated symbols
================= ======================= ==============================================================

Lane k of an output beat is always lane k of the input beat that produced it. While ``out_valid_o`` is low,
``slip``, both pilot error flags, ``pilot_mask`` and ``frame_start`` are 0 from the first cycle of reset on,
and the symbol fields hold no defined value.

A hard decision is sliced from the soft output of its lane as follows.

===== =============================== ===============================================
Bit   QPSK                            16QAM
===== =============================== ===============================================
0     1 when the in-phase value < 0   as for QPSK
1     1 when the quadrature value < 0 as for QPSK
2     0                               1 when the in-phase magnitude > ``QAM.SLICE``
3     0                               1 when the quadrature magnitude > ``QAM.SLICE``
===== =============================== ===============================================

This is Gray mapping for QPSK, and Gray mapping per axis for 16QAM. Reading bits 2 and 0 of the in-phase
axis, for example, the levels -3, -1, +1 and +3 give 11, 01, 00 and 10. With differential decoding, bits 1 and
0 carry the quadrant difference of the design document instead, and bits 3 and 2 are unchanged.

Stream protocol
---------------

A beat is accepted in a cycle where ``in_valid_i`` and ``in_ready_o`` are both high, and delivered in a cycle
where ``out_valid_o`` and ``out_ready_i`` are both high. The usual valid and ready rules hold on both sides,
with one relaxation at the input. Once ``in_valid_i`` is high it may fall again without a transfer, because
the engine does not depend on it staying high. ``out_valid_o`` stays high and ``out_beat_o`` stable until the
beat is delivered or ``rst_ni`` falls, which takes the beat back. The demapper may hold ``out_ready_i`` low
until it sees ``out_valid_o``.

Symbols are numbered in the order they were accepted. Cycles without an accepted beat carry no symbol, so the
phase estimate, the frequency accumulator, the cycle count, the slip quadrants and the pilot counter advance
only on accepted beats.

Latency and stalls
~~~~~~~~~~~~~~~~~~

The engine is one pipeline that advances as a whole, and a cycle without an accepted beat sends a bubble down
it. A beat accepted in cycle t is presented on ``out_valid_o`` in cycle t + L, counting only cycles in which
the pipeline advanced. L is fixed, and L = 38 in both builds (``cpr_pkg::Latency``, within the
specification's limit of 40).

The output stage is a two-entry buffer. The pipeline stops in a cycle exactly when the buffer held two beats
at the end of the previous cycle, and nothing else stops it. A low ``out_ready_i`` with an empty or half-full
buffer therefore costs nothing, and a demapper that waits for ``out_valid_o`` before raising ``out_ready_i``
cannot deadlock the link. ``in_ready_o`` is high exactly in the cycles in which the pipeline advances. We call
a stopped cycle a stall. Gaps and stalls lose, duplicate or reorder nothing.

Gaps and the near tag
~~~~~~~~~~~~~~~~~~~~~

The phase estimate of a beat looks up to D symbols into the next beat when it can. For this the engine counts
the idle input cycles before each accepted beat, which are the cycles with ``in_valid_i`` low since the
previous accepted beat, whether the engine was stalled in them or not. A cycle with ``in_valid_i`` high and
``in_ready_o`` low is not idle. A beat is *near* when there were at most ``GAP_SLACK`` (2) idle cycles before
it. The first beat after reset is not near.

The phase estimate of beat m uses the symbols of beat m+1 exactly when beat m+1 is near, does not switch the
estimator settings (see "Settings") and carries no restart (see "Restart"). Otherwise beat m is finished from
its own symbols alone. The output of the engine is therefore a function of the accepted symbols, their near
tags, the register writes and the points at which settings were applied, and stalls do not change it.

Pilots and frames
-----------------

Upstream frame synchronization marks the first symbol of each pilot frame with a frame-start bit. That symbol
is pilot 0 of the frame. Pilots then follow every P symbols of the same polarization (P = 32 or 64, set by
``MODE.PILOT_SPACING``), and pilot j of a frame is expected to carry entry j mod 64 of the pilot table. A
table entry holds a 2-bit X value and a 2-bit Y value, and value v stands for the QPSK symbol at angle
45 + 90 v degrees.

From reset until the first frame start the engine is *unsynchronized*. It estimates phase but knows no
pilots, so ``pilot_mask`` is zero and no pilot is judged. It is synchronized from the first frame start on,
including the pilots of that beat.

Only the lowest-lane frame-start bit of a beat is acted on. A frame start restarts the pilot count at its
lane whether or not it agrees with the running count, so a frame start that disagrees resynchronizes the
count. Pilots of the old count at lower lanes of the same beat still stand, and those at the frame-start lane
or above are dropped. A beat can therefore hold up to ceil(LANES/32) + 1 pilots, and all of them are used.
With 48 lanes that is 3. For example, with P = 32 and the old count due at lanes 0 and 32, a frame start at
lane 8 leaves pilots at lanes 0, 8 and 40, and the old pilot at lane 32 is dropped.

Pilot judgement and slip correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each polarization has a slip quadrant, 0 after reset, which rotates its output symbols by a multiple of a
quarter turn. At each known pilot the engine compares both derotated pilots with their table values. Pilots
are decided in lane order, so a second pilot of a beat is judged with the first one's correction in force.
The decision rule is given in the design document. Its outcomes at the ports are:

* a common correction moves both quadrants from the pilot's lane on and sets ``slip`` for the beat,
* a correction of one polarization alone, made when the same own rotation of that polarization is seen at two
  consecutive pilots and the polarizations disagree at the second, also sets ``slip``,
* a pilot whose own rotation differs from the common rotation taken, or is not 0 when none is taken, sets
  ``pilot_error_x`` or ``pilot_error_y``.

Quadrants change only at pilots, at most once per polarization per pilot.

A pilot cannot always tell a common slip from an offset of one polarization, because a noisy vector can lie
near the edge between two quadrants. The rule favours the common slip, so an offset of one polarization now
and then moves the other one for one pilot interval, within the limit that the design document sets. Noise
alone also passes for a slip now and then, and ``SLIP_COUNT`` and ``PILOT_ERRORS`` advance slowly even on a
clean link.

Registers
---------

The register port is a 32-bit APB4 slave. It answers every access with ``PREADY`` high in its access phase,
except in reset. ``PADDR`` is a byte address and its two low bits are ignored. ``PPROT`` is ignored. Writes
honour ``PSTRB``, and a byte lane whose strobe is low keeps its old value. An access to an address that is not
listed below answers ``PSLVERR`` and changes nothing. A write to ``ID``, ``STATUS`` or a monitor register is
ignored and answers OKAY. Reserved bits read as zero and ignore writes.

Register map
~~~~~~~~~~~~

=========== ================== ====== ====================================================================
Offset      Name               Access Description
=========== ================== ====== ====================================================================
0x000       ``ID``             RO     block and revision
0x004       ``CTRL``           WO     actions, reads as zero
0x008       ``STATUS``         RO     engine state
0x010       ``MODE``           RW     symbol settings, shadowed
0x014       ``EST``            RW     estimator settings, shadowed
0x018       ``DELTA``          RW     frequency offset, shadowed (estimator group)
0x01C       ``FREQ``           RW     frequency loop, shadowed (estimator group)
0x020       ``RING_INNER``     RW     16QAM inner-ring threshold, shadowed (symbol group)
0x024       ``RING_OUTER``     RW     16QAM outer-ring threshold, shadowed (symbol group)
0x028       ``QAM``            RW     16QAM outer-ring shift and slicer threshold, shadowed (symbol group)
0x02C       ``SIGNAL``         RW     signal threshold, shadowed (estimator group)
0x030       ``MSPE_WINDOW``    RW     monitor window, not shadowed
0x040       ``SLIP_COUNT``     RO     pilots at which a quadrant correction was made
0x044       ``PILOT_ERRORS``   RO     polarization pilots judged in error
0x048       ``MSPE_NUM``       RO     residual pilot error, numerator of the last window
0x04C       ``MSPE_DEN``       RO     residual pilot power, denominator of the last window
0x050       ``MSPE_PILOTS``    RO     judged pilots in the last window
0x054       ``DELTA_NOW``      RO     frequency offset used for the last accepted beat
0x100-0x1BC ``BETA[1..48]``    RW     filter coefficient table, shadowed (estimator group)
0x200-0x2FC ``PILOT[0..63]``   RW     pilot table, shadowed (symbol group)
=========== ================== ====== ====================================================================

``BETA[j]`` sits at 0x100 + 4 (j - 1) and ``PILOT[i]`` at 0x200 + 4 i. In the layout build ``BETA`` has 12
entries and 0x130 to 0x1BC are unmapped.

``ID``:

===== ========== =========================================================================
Bits  Field      Description
===== ========== =========================================================================
3:0   MINOR      minor revision, 0 in release 1.0
7:4   MAJOR      major revision, 1 in release 1.0
31:8  BLOCK      0x435052, "CPR" in ASCII
===== ========== =========================================================================

Release 1.0 therefore reads 0x4350_5210. Software should check ``BLOCK`` and ``MAJOR``. A change of ``MINOR``
keeps the register map and the behaviour at the ports, and a change of ``MAJOR`` may change either.

``CTRL``:

===== ========== =========================================================================
Bits  Field      Description
===== ========== =========================================================================
0     APPLY      1 requests that the shadow settings be applied at the next frame start
1     CANCEL     1 withdraws a pending APPLY that no beat has been tagged with yet
2     RESTART    1 restarts the estimator at the next accepted beat (see "Restart")
3     CLEAR      1 clears the slip and pilot-error counters and the monitor window
31:4  reserved
===== ========== =========================================================================

The action bits act only when ``PSTRB[0]`` is high.

``STATUS``:

===== =============== ======================================================================
Bits  Field           Description
===== =============== ======================================================================
0     SYNC            a frame start has been seen since reset and since the last restart beat
1     APPLY_PENDING   an APPLY is in progress (see "Settings")
2     APPLY_TAGGED    the pending APPLY has been tagged to a beat and can no longer be cancelled
3     SIGNAL          the last beat through the frequency estimator reached the ``SIGNAL`` threshold
4     RESTART_PENDING a RESTART has been written and no beat has been tagged with it yet
31:5  reserved
===== =============== ======================================================================

``MODE`` (symbol settings):

===== ================= ===== ===============================================================
Bits  Field             Reset Description
===== ================= ===== ===============================================================
0     MOD               0     0: QPSK, 1: 16QAM
1     DIFF              0     1: differential decoding of the quadrant bits
3:2   reserved
4     PILOT_SPACING     0     0: a pilot every 32 symbols, 1: every 64
31:5  reserved
===== ================= ===== ===============================================================

``EST`` (estimator settings):

===== ========= ===== ======================================================================
Bits  Field     Reset Description
===== ========= ===== ======================================================================
4:0   LAG       0     Wiener filter lag D, 0 to 16 (0 to 11 in the layout build), and larger
                      values are taken as the maximum
7:5   reserved
11:8  U_SHIFT   8     right shift of the joint fourth-power term, 0 to 15
31:12 reserved
===== ========= ===== ======================================================================

``DELTA`` (estimator settings):

===== ========= ===== ======================================================================
Bits  Field     Reset Description
===== ========= ===== ======================================================================
21:0  DELTA     0     frequency offset removed, two's complement, in units of 2^-24 turn per
                      symbol, so the range is -1/8 to +1/8 turn per symbol (plus or minus Rs/8)
31:22 reserved
===== ========= ===== ======================================================================

``FREQ`` (estimator settings):

===== ========== ===== =====================================================================
Bits  Field      Reset Description
===== ========== ===== =====================================================================
0     LOOP       0     1: the frequency loop updates Δ, 0: Δ is held
3:1   reserved
6:4   GAIN       0     loop gain μ = 2^-(5 + GAIN)
7     reserved
8     KEEP_DELTA 0     0: the beat that switches the estimator settings loads Δ from
                       ``DELTA``, 1: Δ carries on from the loop
31:9  reserved
===== ========== ===== =====================================================================

Every APPLY switches the estimator settings too, so with ``KEEP_DELTA`` at its reset value an APPLY made only
to change ``MODE`` reloads Δ from ``DELTA`` and the loop has to pull in again. While the loop runs, software
should therefore set ``KEEP_DELTA`` before any APPLY that is not meant to move Δ.

``QAM`` (symbol settings):

===== ============== ===== ==================================================================
Bits  Field          Reset Description
===== ============== ===== ==================================================================
2:0   OUTER_SHIFT    6     right shift of an outer-ring fourth power before the joint sum
7:3   reserved
14:8  SLICE          30    16QAM slicer threshold on the magnitude of a soft output component
31:15 reserved
===== ============== ===== ==================================================================

The remaining settings have one field each, and the bits above it are reserved.

=============== ===== ========== ===== ===============================================================
Register        Bits  Field      Reset Description
=============== ===== ========== ===== ===============================================================
``RING_INNER``  16:0  RING_INNER 5400  inner-ring threshold on the power of a frequency-derotated
                                       symbol, in the units of the design document
``RING_OUTER``  16:0  RING_OUTER 12600 outer-ring threshold, in the same units
``SIGNAL``      15:0  SIGNAL     16    signal threshold, in units of 2^12 of the beat's differential
                                       sum
``BETA[j]``     19:0  BETA       0     round(2^20 β^j), an unsigned fraction
``PILOT[i]``    1:0   X          0     X value of pilot table entry i
``PILOT[i]``    3:2   Y          0     Y value of pilot table entry i
``MSPE_WINDOW`` 3:0   W          8     the window holds 2^W judged pilots
=============== ===== ========== ===== ===============================================================

The reset values of ``U_SHIFT`` and ``SIGNAL`` are meant for QPSK at 45 LSB per axis, where the joint term of
a lane is 500. 16QAM at 15 and 45 LSB per axis, the levels that the reset ring thresholds are made for (see
the design document, section "16QAM modulation removal"), needs ``U_SHIFT`` = 2 and can keep ``SIGNAL`` at 16.
A lane with two outer symbols then has the same joint term of 500. With the reset U shift the joint terms of
16QAM are only a few LSB, so no beat reaches the signal threshold, no pilot is judged and the quadrant is
never resolved.

Software computes β from linewidth and SNR with eq. (12) of Taylor, "Phase Estimation Methods for Optical
Coherent Detection Using Digital Signal Processing" (J. Lightwave Technol., 2009), and clamps it to at most
255/256 so that the filter state does not saturate.

A monitor window closes at the end of the first beat in which its count of judged pilots reaches 2^W. Writing
``MSPE_WINDOW`` restarts the window in progress. It is not shadowed, so it can be written while an APPLY is
pending.

Monitors (read only, reset 0):

================= ====== ===========================================================================
Register          Bits   Description
================= ====== ===========================================================================
``SLIP_COUNT``    15:0   pilots at which a common or a single-polarization correction was made,
                         saturating at 65535
``PILOT_ERRORS``  15:0   judged pilots in error, X and Y counted apart, saturating at 65535
``MSPE_NUM``      31:0   sum over the last closed window of (vi - vr)^2 of both corrected pilot vectors
``MSPE_DEN``      31:0   sum over the same window of (vr + vi)^2
``MSPE_PILOTS``   15:0   judged pilots in that window
``DELTA_NOW``     21:0   Δ used for the last accepted beat, in the format of ``DELTA``
================= ====== ===========================================================================

The mean squared phase error in rad^2 is ``MSPE_NUM`` / ``MSPE_DEN`` to first order, because a corrected
pilot vector v lies near 45 degrees and its angle error ε has tan ε = (vi - vr)/(vr + vi). Software does the
division. The counters, the window sums and the window count are cleared by ``CTRL.CLEAR`` and by reset, and
not by RESTART. A beat is counted as it leaves the unwrap unit, so a read made at least L cycles after the
last accepted beat, with no stall in between, sees all beats.

Settings
--------

Software writes the shadow registers and then sets ``CTRL.APPLY``. Reads of a shadowed register return the
shadow value. The settings in use are copies held by the units, and they change only through APPLY. There are
two groups:

* symbol settings (``MODE``, ``PILOT``, ``RING_INNER``, ``RING_OUTER``, ``QAM``) switch exactly at the
  frame-start symbol, lane by lane,
* estimator settings (``EST``, ``DELTA``, ``FREQ``, ``SIGNAL``, ``BETA``) switch at the first beat that starts
  at or after the frame-start symbol, which is the frame-start beat itself when the frame starts in lane 0,
  and otherwise the next accepted beat.

An APPLY written in cycle t is seen by beats accepted from cycle t + 1 on. While the engine is synchronized,
the first such beat that carries a frame start is *tagged* with the switch. While it is unsynchronized, the
first such beat is tagged whether or not it carries a frame start, and both groups switch at its lane 0.
The state before the beat decides. A beat that carries the first frame start after reset or after a restart
is therefore tagged as for an unsynchronized engine, and both groups switch at its lane 0.

Take, for example, a synchronized engine with a frame start in lane 20 of the first beat after the APPLY. The
symbol settings hold from lane 20 of that beat, and the estimator settings from lane 0 of the next accepted
beat. That beat is the one that switches the estimator settings, so the frame-start beat is finished without
look-ahead, because its successor is filtered with other coefficients. When the U shift changes, the filter
state is rescaled as the new set loads (see the design document, section "Wiener filter").

``STATUS.APPLY_PENDING`` is set by the APPLY write and clears once the beat that switches the estimator
settings has passed the last unit that loads them. ``STATUS.APPLY_TAGGED`` is set when the first beat is
tagged and clears with ``APPLY_PENDING``.

Restart
~~~~~~~

``CTRL.RESTART`` restarts the estimator without touching the registers, the settings in use or the stream. A
RESTART written in cycle t tags the first beat accepted from cycle t + 1 on. Each unit clears its own
estimator state as the tagged beat reaches it, so the tagged beat is the first one processed from the cleared
state:

* the engine is unsynchronized from that beat on, until the next frame start (which may lie in the same
  beat), and pilots of the old count are dropped,
* the frequency accumulator Φ is 0, Δ is loaded from the ``DELTA`` setting in use (the value last applied,
  or the new one when the tagged beat also switches the estimator settings) whatever ``KEEP_DELTA`` says,
  the frequency-loop updates of earlier beats are dropped whenever they arrive, the tagged beat's own update
  is first used K + 1 beats later, and lane 0 of the tagged beat pairs with zero,
* the filter state is 0, and the beat before the tagged one is finished without look-ahead,
* the cycle count, the previous angle, both slip quadrants, both pending differences and the differential
  decoding references are 0.

Beats in flight are delivered as usual, and the ports keep accepting transfers throughout, so a beat and an
APB access in the first cycle after the RESTART write are accepted. A RESTART written while one is pending
has no effect. Settings applied by APPLY stay in use, and an APPLY still pending when the tagged beat arrives
takes effect at that beat as for an unsynchronized engine. An estimator switch owed from a frame start above
lane 0 in the previous beat lands on the tagged beat as usual.

Rules where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~

======================================================== ==================================================
Case                                                     Outcome
======================================================== ==================================================
write to a shadowed register while APPLY_PENDING         ``PSLVERR``, register unchanged
write to ``CTRL`` with APPLY while APPLY_PENDING         no effect, OKAY
write to ``CTRL`` with CANCEL while pending, not tagged  APPLY withdrawn, both status bits clear
write to ``CTRL`` with CANCEL after tagging              ``PSLVERR``, the apply goes ahead
CANCEL in the same cycle as the tagging beat             the apply goes ahead, the write answers OKAY
write to ``CTRL`` with CANCEL and nothing pending        no effect, OKAY
write to ``CTRL`` with both APPLY and CANCEL             taken as CANCEL alone
write to ``CTRL`` with RESTART and APPLY or CANCEL       each acts as if written alone, so RESTART and
                                                         CLEAR act even when a refused CANCEL answers
                                                         ``PSLVERR``
RESTART in the cycle in which a pending one tags a beat  no effect, OKAY
CLEAR in the same cycle as a counted beat                the counters and window read 0 afterwards
write to ``MSPE_WINDOW`` in the cycle a beat is counted  the beat counts in the old window with the old W
write to ``MSPE_WINDOW`` with every strobe low           the window in progress still restarts
APPLY, and no frame start ever follows                   stays pending, CANCEL withdraws it
======================================================== ==================================================

Reset
-----

``rst_ni`` resets every control register asynchronously, and its release is synchronized inside the engine with
two flip-flops. While the engine is in reset ``in_ready_o``, ``out_valid_o`` and ``PREADY`` are low, and no
transfer is accepted. ``in_ready_o`` and ``PREADY`` go high after the third rising edge of ``clk_i`` that
follows the rise of ``rst_ni`` (the second or the fourth when the rise comes within the synchronizer's removal
or recovery window of an edge), and a beat or an APB access presented in that first cycle is accepted. An APB
access that is under way while the engine is in reset is held by the low ``PREADY`` and completes in that
first cycle.

While the neighbours run, ``rst_ni`` must be asserted synchronously to ``clk_i``. It falls between 56 ps and
555 ps after a rising edge of ``clk_i`` (0.02 and 0.2 of the period at 360 MHz) and stays low across at least
the next rising edge. ``rst_ni`` clears ``in_ready_o``, ``out_valid_o``, the APB outputs and the flags of
``out_beat_o`` through gates within the same cycle, so the neighbours see them low at the next edge and no
transfer is made into logic that is in reset. A beat or an APB access completed at the edge before the fall
counts as made before the reset. The release may come at any time after that edge, because it reaches the
logic only through the synchronizer. While the neighbours are themselves held in reset, as at power-up,
``rst_ni`` may fall at any time.

A reset loses the beats in flight and returns every register and setting to its reset value. The engine is
then unsynchronized (see "Pilots and frames"). The datapath registers are not reset, and they carry no state
that reaches the outputs after the first L accepted beats.
