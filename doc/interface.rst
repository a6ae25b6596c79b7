Mahina-LEC interface specification
==================================

Mahina-LEC cancels line echo on up to 32 channels in one clock domain. Each
channel has a 64 ms tail: 512 taps at 8 kHz (narrowband) or 1,024 taps at
16 kHz (wideband). Far-end samples (Rin) and near-end samples (Sin) enter on two
AXI4-Stream slaves, and the echo-cancelled near end (Sout) and the unchanged far
end (Rout) leave on two AXI4-Stream masters. A fixed frame schedule, locked to
an 8 kHz frame strobe, places every output beat at a constant offset from the
strobe. Configuration and statistics use a 32-bit APB slave.

This document states everything that is visible at the ports and registers, the
arithmetic that makes Sout bit-exact, and the ports and timing of each unit.
All numbers are in clock cycles of ``clk`` unless a unit is given.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Shipped
     - Legal values
     - Meaning
   * - ``NUM_CHANNELS``
     - 32
     - 2 to 32
     - Channels
   * - ``MAX_TAPS``
     - 1024
     - power of two, 8 to 1024
     - Wideband taps. Narrowband uses ``MAX_TAPS/2``.
   * - ``SLOT_FIRST``
     - 64
     - 4 to 65535
     - Offset of slot 0 after the internal strobe
   * - ``SLOT_PITCH``
     - 720
     - 2 to 65535
     - Cycles between consecutive output slots

``NUM_CHANNELS`` need not be a power of two. The offset of the last slot,
``SLOT_FIRST + (2*NUM_CHANNELS - 1)*SLOT_PITCH``, must be below 65,536.
``SLOT_PITCH`` must be at least 2 because a slot is the cycle in which
``tvalid`` rises, and a beat taken in its slot leaves ``tvalid`` low for one
cycle before the next slot. The tap count of a channel is ``L = MAX_TAPS`` when
it is wideband and ``L = MAX_TAPS/2`` when it is narrowband, and ``lg`` is
``log2(L)``. Port widths never change with the parameters.

An illegal parameter set stops elaboration. For each rule that the set breaks,
``mh_lec`` instantiates a module that is defined nowhere, so the simulator,
linter or synthesis tool fails and names that module:

.. list-table::
   :header-rows: 1

   * - Rule
     - Missing module
   * - Range of ``NUM_CHANNELS``
     - ``mh_lec_illegal_num_channels``
   * - Range of ``MAX_TAPS``, power of two
     - ``mh_lec_illegal_max_taps``
   * - Range of ``SLOT_FIRST``
     - ``mh_lec_illegal_slot_first``
   * - Range of ``SLOT_PITCH``
     - ``mh_lec_illegal_slot_pitch``
   * - Offset of the last slot
     - ``mh_lec_illegal_slot_table``

You must keep the frame strobe period, counted from one T0 to the next, at or
above two limits: the offset of the last slot plus one cycle, and one cycle
more than the largest ``FRAME_LOAD`` that your channel configuration produces. The block ignores a
strobe that comes earlier (see Frame schedule).

Top-level ports
---------------

The top level is ``mh_lec``. Every port is synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 384 MHz in the target
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset, synchronous to ``clk``
   * - ``frame_strobe``
     - in
     - 1
     - One-cycle frame pulse, synchronous to ``clk``
   * - ``s_rin_tvalid``, ``s_rin_tready``
     - in, out
     - 1, 1
     - Far-end input handshake
   * - ``s_rin_tdata``
     - in
     - 16
     - Far-end sample, two's complement
   * - ``s_rin_tuser``
     - in
     - 6
     - ``{channel[4:0], subframe}``
   * - ``s_sin_tvalid``, ``s_sin_tready``, ``s_sin_tdata``, ``s_sin_tuser``
     - in, out, in, in
     - 1, 1, 16, 6
     - Near-end input, same layout
   * - ``m_sout_tvalid``, ``m_sout_tready``
     - out, in
     - 1, 1
     - Echo-cancelled output handshake
   * - ``m_sout_tdata``, ``m_sout_tuser``
     - out
     - 16, 6
     - Sout sample and ``{channel, subframe}``
   * - ``m_rout_tvalid``, ``m_rout_tready``, ``m_rout_tdata``, ``m_rout_tuser``
     - out, in, out, out
     - 1, 1, 16, 6
     - Far-end pass-through, same layout
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB control
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address. Bits [1:0] are ignored.
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, valid while ``s_apb_pready`` is high in the access phase
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1, 1
     - Transfer complete and error
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set

Subframe 0 of a channel is the first sample of its frame and subframe 1 the
second. A narrowband channel uses subframe 0 only.

Reset
-----

The block has one clock and one reset, so a reset of ``rst_n`` resets the whole
block. In every cycle in which ``rst_n`` is low, ``s_rin_tready``,
``s_sin_tready``, ``m_sout_tvalid``, ``m_rout_tvalid``, ``s_apb_pready`` and
``irq`` are low. These outputs are gated with ``rst_n`` so that they are low
from the first cycle of reset, although the registers behind them clear at the
clock edge. No transfer completes on any port while ``rst_n`` is low.

The block has no reset synchronizer or reset register of its own, and ``rst_n``
drives the synchronous reset of its flops directly. You must deliver ``rst_n``
from your own reset synchronizer on ``clk`` through a buffered reset tree, so
that it arrives no later than 30 percent of the clock period after the edge.

Reset clears every control register, counter, flag, pointer and per-channel
state, and both halves of the input and output buffers become empty. RAM
contents are not reset. Every channel becomes clear-pending, and its history and
far-end energy are empty, so no RAM word written before reset is ever used.

In the first cycle with ``rst_n`` high every port is fully operational. A beat
offered in that cycle is accepted (``tready`` is high), and an APB access whose
access phase falls in that cycle completes with no wait state. The output
streams have nothing to send until two strobes have been accepted.

Frame schedule
--------------

``frame_strobe`` is registered once. The registered pulse is the internal
strobe, and the cycle in which it is high is called T0. T0 is therefore exactly
one cycle after the cycle in which ``frame_strobe`` was high.

A strobe is accepted when, in cycle T0, both of these hold:

* the engine is idle (every job of the previous frame has finished and written
  its outputs), and
* the slot timer has passed the last slot of the previous frame, or no frame
  has been accepted since reset.

At an accepted strobe the following happens at the end of T0, all together:

* the capture half of each input buffer becomes the processing half,
* the output buffer halves swap, and every valid bit of the half that becomes
  the engine's write half is cleared,
* the shadow configuration is copied to the active configuration,
* the slot timer restarts, so that slot 0 of the new frame is at
  ``T0 + SLOT_FIRST``,
* per-channel statistics are snapshotted, and ``FRAME_COUNT`` increments.

A strobe that arrives while the engine is busy or while slots of the previous
frame are still to come is ignored. The frame continues on the old timing,
``STROBE_ERR_COUNT`` increments and ``IRQ_STATUS.STROBE_ERR`` is set. A missing
strobe simply stalls the schedule: nothing is processed and no slot is emitted
until the next accepted strobe. With a strobe every 48,000 cycles neither
happens at the shipped parameters.

Samples captured between accepted strobes k and k+1 are processed after strobe
k+1 and leave in their slots after strobe k+2. Beats accepted after reset and
before the first accepted strobe are processed after the first strobe like any
other frame.

Slot table
~~~~~~~~~~

The slot of channel ``c``, subframe ``s`` is

    ``slot(c, s) = T0 + SLOT_FIRST + (2*c + s) * SLOT_PITCH``

Every channel owns two slots whatever its mode or enable, so a configuration
change never moves another channel's slot. With the shipped parameters the last
slot is at ``T0 + 45,424``. The slot timer has passed the last slot from cycle
``T0 + SLOT_FIRST + (2*NUM_CHANNELS - 1)*SLOT_PITCH + 1`` on.

A beat's slot is the cycle in which its ``tvalid`` rises, that is the first
cycle in which the output register holds it. Sout and Rout of one sample share
the slot, each on its own stream.

Sample input ports
------------------

``s_rin`` and ``s_sin`` are always ready outside reset. Every beat is accepted in
the cycle in which ``tvalid`` is high. A beat for a channel below
``NUM_CHANNELS`` is written into the capture half of its stream's input buffer at
entry ``(channel, subframe)`` and sets that entry's written bit, whatever the
channel's configuration. A beat accepted in cycle T0 of an accepted strobe is
written into the new capture half. A beat accepted in cycle T0 of an ignored
strobe is written into the current capture half.

A second beat for an entry that is already written in the same capture frame
replaces the first. It increments the channel's ``CH_OVERRUN_COUNT``, sets the
channel's bit in ``OVERRUN_FLAGS`` and sets ``IRQ_STATUS.OVERRUN``. When both
streams overrun the same channel in one cycle the count increases by two.

A beat whose channel is ``NUM_CHANNELS`` or above is discarded. It increments
``PROTOCOL_COUNT`` (by two when both streams carry one in the same cycle) and
sets ``IRQ_STATUS.PROTOCOL``.

Sorting at the swap
~~~~~~~~~~~~~~~~~~~

Entries are sorted in the cycle after T0 using the configuration that became
active at that strobe, never the configuration at the time a beat arrived. The
expected entries are subframe 0 of every enabled channel and subframe 1 of every
enabled wideband channel.

* An expected entry that was written is used.
* An expected entry that was not written is taken as zero. The sample is marked
  missing. The channel's bit in ``UNDERRUN_FLAGS`` and ``IRQ_STATUS.UNDERRUN``
  are set. ``CH_UNDERRUN_COUNT`` increments once for each missing sample, where
  a sample is missing if its Rin, its Sin or both were not written.
* A written entry that is not expected is dropped. If any such entry exists,
  ``PROTOCOL_COUNT`` increments by exactly one for that swap and
  ``IRQ_STATUS.PROTOCOL`` is set.

A missing sample is processed with the zero, and its error is never used to
adapt (the channel's next pass is frozen).

Sample output ports
-------------------

Each output stream has a one-entry output register. For slot ``(c, s)`` the
output buffer entry ``(c, s)`` of the read half is examined in cycle
``slot(c, s) - 1``. If the entry is valid, it is loaded into the output register
at the end of that cycle when the register is empty or when its beat is being
accepted (``tvalid`` and ``tready`` high) in that cycle. Otherwise the new
sample is dropped, the channel's ``CH_DROP_COUNT`` increments, its bit in
``DROP_FLAGS`` is set and ``IRQ_STATUS.DROP`` is set. When both streams drop
the same channel's sample in one cycle the count increases by two. An invalid
entry sends nothing and counts nothing.

``tvalid`` is never withdrawn before its handshake. A beat whose handshake
happens after its slot cycle is a late handshake and increments
``LATE_SOUT_COUNT`` or ``LATE_ROUT_COUNT`` and sets ``IRQ_STATUS.LATE``. A
downstream stall therefore costs only the samples whose slots pass while it
lasts, and never moves any later slot.

Entries of the output buffer carry their own valid bits, set by the engine when
it writes the entry, so slots follow the mode with which each sample was
processed. A disabled channel and subframe 1 of a narrowband channel send
nothing.

Processing
----------

Job order
~~~~~~~~~

After an accepted strobe the engine runs one job per expected entry. Round 0
takes subframe 0 of every enabled channel in increasing channel order. Round 1
takes subframe 1 of every enabled wideband channel in increasing channel order.
Every enabled channel runs its full pass every sample, whether it adapts, is
frozen or is bypassed, so the frame's cycle count depends only on the mode mix,
and by one cycle on the parity of T0, because jobs start on even cycles of a
free-running parity bit.
The engine is idle once Sout and Rout of the last job are in the output buffer,
the step scalars of every job of the frame have been written and no comfort
noise refit is in progress. Its first idle cycle is the latest of the cycle
after the last ``sout_wr_valid``, the second cycle after the last
``step_done`` of the frame and the cycle after ``nlp_busy`` was last high.
In a frame without jobs (no channel enabled) the first idle cycle is T0 + 2.
``FRAME_LOAD`` holds the number of cycles from T0 to the first idle cycle of the
last accepted frame.

Channel restart and clear
~~~~~~~~~~~~~~~~~~~~~~~~~

A channel restarts when the strobe makes it enabled while it was disabled, or
changes the wideband bit of an enabled channel. Reset restarts every channel. A
restart empties the channel's history (every past far-end sample reads as zero),
sets its far-end energy to zero, sets its missing and far-end-active flags to
their reset values and makes it clear-pending.

A clear is requested by a restart, by a ``CH_CLEAR`` command (at the strobe that
activates it) and by divergence in the double-talk detector. A request sets the
channel's clear-pending flag. While the flag is set every pass treats all
coefficients as zero and writes nothing, until the first pass that is neither
disabled nor frozen, which writes zero to every tap of the channel's current
length and clears the flag.

Pass modes
~~~~~~~~~~

Each pass has one mode, decided from the active configuration and the channel
state when the pass starts. The order of precedence is disable, freeze, clear,
adapt.

* The pass is disabled when ``CH_BYPASS`` is set (or the tone disabler has
  disabled the canceller).
* The pass is frozen when ``CH_FREEZE`` is set, when the previous sample of the
  channel was missing, when the far end is inactive, or when double talk is
  confirmed.

.. list-table::
   :header-rows: 1

   * - Disabled or frozen
     - Clear-pending
     - Mode
     - Coefficient used
     - Written
   * - no
     - no
     - ADAPT
     - updated ``h``
     - updated ``h``
   * - no
     - yes
     - CLEAR
     - 0
     - 0
   * - yes
     - no
     - HOLD
     - stored ``h``
     - nothing
   * - yes
     - yes
     - HOLD_ZERO
     - 0
     - nothing

The record of a disabled pass carries ``rec_sout`` = d(n), and every other
record carries e(n). Sout itself comes from the nonlinear processor, which
crossfades between e(n) and d(n) when the canceller is switched on or off (see
Nonlinear processor). Rout is always Rin(n) of the same sample, or zero if Rin
was missing.

Arithmetic
----------

Notation: ``x(n)`` is the far-end sample (Rin) and ``d(n)`` the near-end sample
(Sin) of sample n of a channel, both 16-bit two's complement. A missing input is
zero. Coefficients ``h_l`` are 24-bit two's complement, Q1.23. ``>>>`` is an
arithmetic right shift (floor). ``sat_N(v)`` clamps v to the N-bit two's
complement range. All intermediate values are exact integers unless a step says
otherwise.

History
~~~~~~~

Each channel keeps a ring of its last L far-end samples and a fill count. The
fill count is the number of samples written since the last restart, saturating
at L. When sample n is processed the ring first gives up ``x(n-L)``, which is
zero unless the fill count before writing ``x(n)`` is L, and then stores
``x(n)``. During the pass ``x(n-l)`` for ``l = 0 .. L-1`` is the stored sample,
or zero when ``l`` is not below the fill count after writing ``x(n)``.

Pass
~~~~

The pass of sample n uses the step scalars ``A`` (24-bit signed), ``B`` (16-bit
signed) and ``s`` (0 to 63) that the tail computed from sample n-1. For each tap
``l = 0 .. L-1``, with ``u_l = x(n-1-l)`` (so ``u_{L-1} = x(n-L)``):

In mode ADAPT::

    m_l  = |h_l|                           24-bit unsigned, |-2^23| = 2^23
    t_l  = B * m_l                         exact
    g_l  = sat_24(A + (t_l >>> 16))
    v_l  = g_l * u_l                       exact
    r_l  = (v_l + 2^(s-1)) >>> s           for s > 0;  r_l = v_l for s = 0
    h'_l = sat_24(h_l + r_l)               written back

In mode CLEAR and HOLD_ZERO ``h'_l = 0``; in HOLD ``h'_l = h_l``. Then::

    p_l  = h'_l * x(n-l)                   exact, 40-bit
    q_l  = (|p_l| * |x(n-l)|) >> 23        exact, unsigned

The two products of cycle t (taps 2t and 2t+1) are added together and then into
the accumulator, which starts at zero and saturates at every step::

    acc  = sat_48(acc + p_2t + p_2t+1)     for t = 0 .. L/2-1
    y(n) = sat_16((acc + 2^22) >>> 23)
    e(n) = sat_16(d(n) - y(n))

The pass also forms::

    N(n) = sum of |h'_l|                   34-bit unsigned, the L1 norm
    Q(n) = sum of q_l                      41-bit unsigned, sum of |h| x^2
    M(n) = max of |x(n-l)|                 16-bit unsigned, |-2^15| = 2^15

Far-end energy
~~~~~~~~~~~~~~

Each channel keeps its far-end energy exactly::

    E(n) = E(n-1) + x(n)^2 - x(n-L)^2      41-bit unsigned, x(n-L) as above

The far end is active for sample n when ``(E(n) >> lg) >= FAR_FLOOR``. A
restart sets E to zero.

Reciprocal
~~~~~~~~~~

One shared pipelined reciprocal serves both reciprocals of every sample. For an
unsigned input D (up to 48 bits, a zero input is taken as 1) it returns a
mantissa ``r`` (16 bits) and an exponent ``k`` (0 to 47) with
``1/D ~= r * 2^-(16+k)``::

    k   = index of the most significant one of D
    m   = bits [47:32] of (D << (47 - k))           in [2^15, 2^16)
    i   = bits [14:9] of m
    r0  = floor(2^31 / (2^15 + 512*i + 256))        64-entry seed table
    r1  = min(floor(r0 * (2^32 - m*r0) / 2^31), 65535)
    r   = min(floor(r1 * (2^32 - m*r1) / 2^31), 65535)

``2^32 - m*r`` is never negative for these values, because ``m*r0`` and
``m*r1`` stay below ``2^32``.

Step scalars
~~~~~~~~~~~~

After sample n of a channel, the tail computes ``A``, ``B`` and ``s`` for the
channel's next pass. The update that the next pass applies is the true IPNLMS
update for sample n:

    ``h_l += mu * e(n) * x(n-l) * g_l / (x(n)' G x(n) + delta)``

with ``g_l = (1-alpha)/(2L) + (1+alpha)|h_l| / (2||h||_1 + eps)``. The
normalization is formed from E(n) and Q(n) rather than from ``E(n)/L``, because
``E(n)/L`` equals ``x'Gx`` only on average for white input and lets the update
grow without bound on pulse-like speech.

The registers give ``MU`` (Q0.16), ``KA = ALPHA.KA`` (Q0.16, equal to
``(1-alpha)/2``), ``KB = 65536 - KA``, ``DELTA`` and ``EPS``. The scalars use the
configuration that is active when the record of sample n is processed, and the
values N(n), Q(n), E(n), e(n) of sample n. ``norm(V)`` for ``V > 0`` gives the
16-bit mantissa ``V >> (j-15)`` if ``j >= 15``, else ``V << (15-j)``, where j is
the index of the most significant one of V. ``shift(V, j)`` is ``V << j`` for
``j >= 0`` and ``V >> -j`` (floor) for ``j < 0``::

    D1      = N(n) + EPS                                      35-bit
    (r1,k1) = recip(D1)
    term1   = (KA * E(n)) >> (16 + lg)
    term2   = 0 if Q(n) = 0, else
              shift(((KB * norm(Q)) >> 16) * r1, jq - k1 - 8)   jq = MSB index of Q
    P       = min(term1 + term2, 2^48 - 1)
    D2      = min(P + DELTA, 2^48 - 1)
    (r2,k2) = recip(D2)
    ua      = (((MU * KA) >> 16) * r2) >> 16
    ub      = (((((MU * KB) >> 16) * r1) >> 16) * r2) >> 16
    Va      = ua * |e(n)|,   ea = 7 - k2 - lg
    Vb      = ub * |e(n)|,   eb = 23 - k1 - k2

The shared shift makes the larger scalar use its whole width. With ``ja`` and
``jb`` the MSB indices of Va and Vb, a zero value giving no limit::

    s = min(22 - ja - ea, 14 - jb - eb), clamped to 0 .. 63;  s = 63 when both are zero
    A = sign(e) * min(shift(Va, ea + s), 2^23 - 1)
    B = sign(e) * min(shift(Vb, eb + s), 2^15 - 1)

``sign(e)`` is -1 for negative e(n) and +1 otherwise, and the shifts act on the
magnitudes, so the scalars round toward zero. The term1 and term2 values saturate
at ``2^48 - 1`` when a left shift would exceed it.

The channel adapts on its next pass only when sample n was not missing and the
far end was active for sample n (the double-talk detector can freeze it too).

Tail timing
~~~~~~~~~~~

Every tail unit takes one pass record at a time and finishes it within 200
cycles. The step scalars and the decisions for the channel's next pass are
written within 128 cycles of the record. The job sequencer starts a pass only
when the scalars of its channel are ready, so an early pass waits rather than
using stale scalars. At the shipped parameters this wait only happens when a
channel's two wideband passes are adjacent in the job order.

Tail order
----------

Four tail units work on every record: ``mh_norm``, the double-talk detector,
the tone disabler and the nonlinear processor. Their results for sample n of a
channel are defined in this order, whatever the order in which the hardware
produces them:

#. ``mh_norm`` updates E(n) and the far-end activity ``far`` of sample n.
#. The double-talk detector processes the record with ``far`` and the pass mode
   of sample n. It gives ``dt``, ERL, ERLE, the raised-step and fine flags
   and any divergence clear.
#. The tone disabler processes the record. It gives ANSWER and REVERSAL.
#. ``mh_norm`` computes the step scalars for the next pass, with ``mu_eff``
   from the raised-step and fine flags as they were before step 2.
#. The nonlinear processor forms Sout(n) from the record, ``far``, ``dt``, ERL,
   ERLE after step 2 and the tone flags after step 3.

The mode of the channel's next pass is then decided from the flags after all
five steps (see Pass modes).

Detectors
---------

The double-talk detector (``mh_dtd``) freezes adaptation during double talk,
raises or resets it on echo-path changes and divergence, and lowers the step
once the channel has converged. The tone disabler (``mh_tone``) switches off
the nonlinear processor or the whole canceller for modem and fax calls.

Double-talk detector
~~~~~~~~~~~~~~~~~~~~

``mh_dtd`` decides for every sample of a channel whether the near end is
talking over the echo, and it tracks the channel's ERL and ERLE, echo-path
changes, divergence and convergence. It reads the pass record of sample n and
the far-end activity that ``mh_norm`` computes for the same sample:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Source
     - Meaning
   * - ``d``, ``x``
     - ``rec_sin``, ``rec_rin``
     - d(n) and x(n), zero when missing
   * - ``y``, ``e``
     - ``rec_y``, ``rec_e``
     - y(n) and e(n) of the pass
   * - ``M``
     - ``rec_max_abs``
     - M(n), 16-bit unsigned
   * - ``mode``
     - ``rec_mode``
     - Mode of the pass of sample n
   * - ``far``
     - ``mh_norm``
     - 1 when ``(E(n) >> lg) >= FAR_FLOOR``

A record uses the configuration that is active when it is taken. A record whose
Rin or Sin was missing changes nothing in the detector, so the flags, the
statistics, the raised-step count, ``level`` and ``flat`` of the previous
sample stay as they were.
A missing record of a fresh channel reports the statistics of the initial
context, so ``CH_ERLE`` reads zero after a restart until the first record that
is not missing.

Powers are smoothed by a leaky integrator with shift S (0 to 15)::

    leak(P, v, S) = P - (P >>> S) + v

A steady input v leaves P between ``2^S * v`` and ``2^S * v + 2^S - 1``. Since
every v is a product of two samples, an unsigned power stays below 2^46 and a
signed one below 2^46 in magnitude, so the widths below never overflow.

The detector processes a record that is not missing in this order::

    # detector powers, every record
    Pd  = leak(Pd,  d*d, SMOOTH)                 46-bit unsigned
    Py  = leak(Py,  y*y, SMOOTH)                 46-bit unsigned
    Pyd = leak(Pyd, y*d, SMOOTH)                 47-bit signed

    # Geigel test confirmed by NCC
    hit     = (|d| << 15) >= THETA * M           |-2^15| = 2^15
    trained = peak >= TRAINED * 256 and mode != CLEAR and mode != HOLD_ZERO
                                                 signed, peak before this record
    if far = 0:                                 hang = 0,         dt = 0
    elif hit and trained and ncc(Pyd, Pd, Py):  hang = HANGOVER,  dt = 1
    elif hang > 0:                              hang = hang - 1,  dt = 1
    else:                                       dt = 0

    # raised step
    if boost > 0: boost = boost - 1

    # restart tracking after a clearing pass, break runs on double talk
    if mode = CLEAR: Pes = Pds, peak = -2^15, settle = 0, epc_run = 0, div_run = 0,
                     level = -2^15, flat = 0
    if dt = 1:       epc_run = 0, div_run = 0

    # tracking sample
    if far = 1 and dt = 0 and mode = ADAPT:
        Px   = leak(Px,  x*x, TRACK)             46-bit unsigned
        Pds  = leak(Pds, d*d, TRACK)             46-bit unsigned
        Pes  = leak(Pes, e*e, TRACK)             46-bit unsigned
        erle = dB(Pds, Pes)
        settle  = min(settle + 1, 65535)
        if settle >= 2^TRACK: peak = max(peak, erle)     16-bit signed
        if erle - level > RISE: level = erle, flat = 0   exact, signed
        else:                   flat = min(flat + 1, 65535)
        epc_run = min(epc_run + 1, 65535) if peak - erle > DROP, else 0
        div_run = min(div_run + 1, 65535) if erle < LIMIT, else 0
        epc     = epc_run > 0 and epc_run >= HOLD
        diverge = div_run > 0 and div_run >= DIVERGE.TIME
        if epc:     boost = EPC_BOOST.TIME, peak = erle, epc_run = 0,
                    level = erle, flat = 0
        if diverge: peak = -2^15, epc_run = 0, div_run = 0,
                    level = -2^15, flat = 0

    # fine step, from the state after this record
    fine = settle >= 2^TRACK and flat >= FINE_STEP.TIME

``hang``, ``settle``, ``epc_run``, ``div_run``, ``boost`` and ``flat`` are
16-bit unsigned, and ``level`` is 16-bit signed dB Q8.8 like ``peak``.
``settle`` counts the tracking samples since the last clearing pass. A peak of
-2^15 means that no ERLE has been counted since the last restart, clear or
divergence. ``level`` is the ERLE at its last rise, and ``flat`` counts the
tracking samples since then.

Double talk
^^^^^^^^^^^

``dt`` is the channel's double-talk flag. It freezes the channel's next pass
and is reported as ``CH_STATE.DOUBLE_TALK``. A confirmed hit keeps the flag set
for HANGOVER further samples. The flag is clear while the far end is inactive,
because those passes are frozen anyway and a Geigel hit on far-end silence
would otherwise reach into the next far-end burst.

A hit is confirmed only once the channel is trained, that is once its ERLE has
reached TRAINED dB since the last restart, clear or divergence (an echo-path
change restarts the peak from the current ERLE), and only on a record whose
pass used the stored coefficients. Before that the echo estimate
carries too little of the echo to tell echo from near-end speech, and a
confirmed hit would freeze the very adaptation that trains it. At an ERL of
6 dB the echo itself often reaches the Geigel threshold, so without this rule
a cleared channel can stay frozen for many frames. A clear-pending pass has
y = 0 in the same way, so a clear requested while the channel is held is
performed at the first pass after the hold, not delayed by false double talk.

The peak follows ERLE only from the 2^TRACK-th tracking sample after the
clearing pass on (the 512th at the reset value of TRACK). A restarted channel
starts its tracking powers from zero, so its first tracking samples give the
ratio of a handful of products. When the channel is enabled before its echo
arrives, these products are near-end noise alone, and a single one can pass
TRAINED. At an ERL of 6 dB the echo that arrives later then passes the Geigel
test while the echo estimate is still small, and the channel stays in
confirmed double talk for a long time. The same wait follows every clear and
divergence. Note that an ERLE that the peak does not count still drives
``CH_ERLE`` and the divergence run.

The cross-correlation test ``Pyd^2 <= NCC_T2 * Pd * Py / 2^16`` is made on
16-bit mantissas. ``norm(V)`` and the MSB index are as in Step scalars::

    a = |Pyd|
    if a = 0:                 ncc = 1
    elif Pd = 0 or Py = 0:    ncc = 0
    else:
        ma, md, my = norm(a), norm(Pd), norm(Py)     MSB indices ja, jd, jy
        lhs = ma * ma                                 32-bit
        rhs = NCC_T2 * md * my                        48-bit
        k   = 16 + 2*ja - jd - jy
        ncc = (lhs << k) <= rhs        for k >= 0
        ncc = lhs <= (rhs << -k)       for k < 0

The comparison is exact on these integers. Because lhs lies in
``[2^30, 2^32)`` and rhs is below 2^48, ncc is 0 for every k >= 18 and 1 for
every k <= -32 with a nonzero rhs, so k can be clamped to that range. The
mantissa truncation moves the threshold by less than 2^-12 of its value. An echo
estimate with no power gives a = 0 and confirms.

ERL and ERLE
^^^^^^^^^^^^

ERLE is the ratio of Sin power to error power and ERL the ratio of Rin power to
Sin power, both from the tracking powers and in signed dB Q8.8::

    lg(V)    = 1024*j + LOG2_TABLE[i]          V = 0 is taken as 1, j = MSB index,
                                               i = bits [14:9] of norm(V)
    dB(U, V) = sat_16(((lg(U) - lg(V)) * 49321 + 2^15) >>> 16)
    ERLE     = dB(Pds, Pes)
    ERL      = dB(Px, Pds)

``lg`` is log2 in Q6.10. The constant 49321 is ``10*log10(2) * 2^14``, rounded.
``LOG2_TABLE[i]`` is ``round(1024 * log2(1 + (2i+1)/128))``, the value at the
middle of each mantissa interval::

      11   34   57   79  100  122  143  164
     184  204  224  244  264  283  302  320
     339  357  375  393  411  428  445  462
     479  495  512  528  544  560  576  591
     607  622  637  652  667  681  696  710
     724  738  752  766  780  793  807  820
     833  846  859  872  885  898  910  922
     935  947  959  971  983  995 1007 1018

The result differs from ``10*log10(U/V)`` by less than 0.08 dB inside the Q8.8
range. ``CH_ERLE`` holds ``{ERL, ERLE}`` computed after every record, so it
holds its value whenever the tracking powers hold. Note that this is the
conventional ERLE, which near-end noise caps. It is not the figure used for the
ERLE target.

Echo-path change and divergence
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

An echo-path change is declared when ERLE stays more than DROP below its own
peak for HOLD consecutive tracking samples. Samples that are not tracking
samples neither count nor break the run, except that double talk and a
clearing pass break it.
The declaration starts the raised step, and it sets ``IRQ_STATUS.EPC`` and
increments ``EPC_COUNT`` at the next accepted strobe (see Event timing). The
peak restarts from the current ERLE, so a second declaration needs a further
drop.

While ``boost`` is nonzero the channel's raised-step flag is set and reads as
``CH_STATE.EPC``. ``mh_norm`` samples the flag when it takes the channel's next
record and computes that record's step scalars with ``mu_eff`` in place of
``MU``::

    mu_eff = max(MU, MU_EPC)     raised-step flag set
    mu_eff = min(MU, MU_FINE)    fine flag set and raised-step flag clear
    mu_eff = MU                  otherwise

A declaration on sample n therefore raises the scalars of samples n+1 to
n+TIME, counting only records that were not missing. The fine flag is
described in Fine step.

Divergence is declared when ERLE stays below LIMIT for DIVERGE.TIME consecutive
tracking samples. It requests a clear of the channel, which sets its
clear-pending flag and is performed by the rules in Channel restart and clear.
It also sets ``IRQ_STATUS.DIVERGE`` and increments ``DIVERGE_COUNT`` at the
next accepted strobe. When both are declared on one sample, both take effect
and the divergence assignments come last.

The clearing pass that follows sets the tracking error power equal to the Sin
power, so ERLE reads 0 dB and rises again as the filter reconverges. An
echo-path jump during double talk is therefore found only after the double talk
ends. Near-end speech that the detector misses also lowers the conventional
ERLE, and an echo-path change can be declared within a few hundred samples of
the end of a long double-talk period. Its only effect is a raised step for
TIME samples.

Fine step
^^^^^^^^^

Near-end noise leaves a misadjustment in the coefficients that grows with the
step. At MU = 0.25 it holds the ERLE with the noise removed near 32 dB when
the noise is 24 dB below the echo. The detector therefore lowers the step
once ERLE has stopped rising. ``level`` follows ERLE upward in steps of more
than RISE, and ``flat`` counts the tracking samples since the last such step.
The fine flag is set after a record when ``settle >= 2^TRACK`` and
``flat >= FINE_STEP.TIME``, and it reads as ``CH_STATE.FINE``. ``mh_norm``
samples it together with the raised-step flag and uses ``min(MU, MU_FINE)``
as ``mu_eff`` (see Echo-path change and divergence). The raised step wins when
both flags are set.

A clearing pass and a divergence restart ``level`` from -2^15, so the fine
flag stays clear for at least 2^TRACK tracking samples. An echo-path change
restarts ``level`` from the current ERLE and clears ``flat``, so the raised
step runs first and the fine step returns only after TIME tracking samples
without a rise. ERLE falling never clears the flag, and a small echo-path
change that is not declared is tracked at the fine step.

At the reset values the fine step is three eighths of the reset MU, and it
starts after 1,024 tracking samples (128 ms narrowband, 64 ms wideband) in
which ERLE has not risen by more than 0.5 dB. The conventional ERLE that drives
the rule is capped by the noise, so on a noisy channel it levels off before the
filter has converged, and TIME must be long enough to let the fast step finish.
The lower misadjustment raises the conventional ERLE a little, which can clear
the flag again for TIME samples. Setting MU_FINE to MU or above switches the
fine step off.

Note that ERLE from the tracking powers rises no faster than ``Pes`` forgets,
which is about 4.3 dB per 2^TRACK tracking samples. On a quiet channel that
converges quickly, ERLE therefore keeps rising by more than RISE for about
``ERLE / 4.3 * 2^TRACK`` tracking samples, and the fine flag is set only TIME
tracking samples after that. A narrowband channel that levels off near 40 dB
sets it after about 5,800 tracking samples (0.7 s).

Tone disabler
~~~~~~~~~~~~~

``mh_tone`` looks for the 2100 Hz answer tone on both paths of every channel
whose ``CH_TONE_ENABLE`` bit is set. A tone without phase reversals disables
the channel's nonlinear processor (``CH_TONE.ANSWER``). A tone with phase
reversals also disables the canceller (``CH_TONE.REVERSAL``): the channel's
passes are disabled, so Sout = Sin and no coefficient is written. The channel
is released once neither path has carried a signal for TONE_RELEASE blocks.

Each channel has one Goertzel filter on Rin (input ``rec_rin``) and one on Sin
(input ``rec_sin``). A missing sample enters as the zero it carries, and the
tone disabler does not hold on it, so the block timing stays aligned. The
coefficient ``c`` (``TONE_COEF``, signed), the sine ``q`` (``TONE_SINE``,
unsigned), the block length ``N`` (``TONE_BLOCK``) and the rotation ``(rc, rs)``
(``TONE_ROT_NB`` or ``TONE_ROT_WB``) are the narrowband or wideband values,
chosen by ``rec_wideband``. An N below 2 is taken as 2.

Goertzel filters
^^^^^^^^^^^^^^^^

For every record, each path with input u does::

    s0 = sat_24(u + ((c * s1 + 2^13) >>> 14) - s2)
    s2 = s1
    s1 = s0                                      24-bit signed
    E  = E + u*u                                 38-bit unsigned

and then the channel does ``count = count + 1`` (8-bit). When count reaches N
or more, the record closes a block and count returns to zero. For each path the
block gives, from its final states::

    G  = 2^14 * (s1*s1 + s2*s2) - c * s1 * s2     63-bit unsigned, never negative
    re = s1 * 2^15 - c * s2                       40-bit signed
    im = q * s2                                   40-bit signed
    k  = max(0, bitlen(max(|re|, |im|)) - 15)
    z  = (re >>> k, im >>> k)                     two 16-bit signed values

    strong  = G >= (ABS * N * N) << 17
    rel     = 8 * G >= REL * N * E
    qualify = strong and rel
    signal  = qualify or E >= (ABS * N) << 4

after which s1, s2 and E of both paths return to zero. ``bitlen(v)`` is the
number of significant bits of v (zero for v = 0).

Up to rounding, G is ``2^14 * |X|^2``, where X is the block's DFT at the filter
frequency w, and ``(re + j*im) / 2^15`` is ``X * exp(j*w*(N-1))``, whose
constant factor cancels between blocks. For a tone of amplitude A at frequency
w, ``|X|`` is about ``A*N/2``. So strong holds when the tone's mean power
``A^2/2`` is at least ``16*ABS``, rel holds when the tone carries at least
``REL/2^16`` of the block's energy, and signal holds when the block's mean
power is at least ``16*ABS``.

Tone and reversals
^^^^^^^^^^^^^^^^^^

A phase reversal is a sign change of the block phasor after the expected phase
advance has been removed. For the current z and the z' of the previous
qualifying block of the same path::

    wr   = z'r * rc - z'i * rs                    33-bit signed
    wi   = z'r * rs + z'i * rc
    flip = (zr * wr + zi * wi) < 0                50-bit signed sum

When one weak block lies between the two, the rotation of two blocks is used::

    rc2 = sat_16((rc*rc - rs*rs + 2^14) >>> 15)
    rs2 = sat_16((2*rc*rs + 2^14) >>> 15)

Each path keeps ``run`` (8-bit), ``weak`` (1 bit), ``since`` (8-bit) and ``z'``.
At every block end it does::

    flip = valid = 0
    if qualify and run = 0:           run = 1, since = 0
    elif qualify:
        flip  = test with (rc2, rs2) if weak = 1, else with (rc, rs)
        run   = min(run + 1, 255)
        since = min(since + 1, 255)
        if flip: valid = (REV_MIN <= since <= REV_MAX), since = 0
    elif run > 0 and weak = 0:        weak = 1, since = min(since + 1, 255)
    else:                             run = 0, weak = 0, since = 0
    if qualify:                       weak = 0, z' = z

    detected = run >= max(MIN_BLOCKS, 1)
    reversed = flip and valid and detected

The first qualifying block starts a tone and is not tested. A single block that
fails the tone test inside a tone does not restart the tone and is bridged by
comparing the blocks on either side of it, which also finds a reversal in the
middle of a block. A second such block ends the tone. A reversal counts only
when it comes REV_MIN to REV_MAX blocks after the previous reversal, or after
the start of the tone for the first one.

The channel then combines its two paths::

    ANSWER   = ANSWER or detected_rin or detected_sin
    REVERSAL = REVERSAL or reversed_rin or reversed_sin
    quiet    = 0 if signal_rin or signal_sin, else min(quiet + 1, 65535)
    if (ANSWER or REVERSAL) and quiet >= max(TONE_RELEASE, 1):
        ANSWER = 0, REVERSAL = 0, quiet = 0

``quiet`` is 16-bit unsigned. A record on which ANSWER goes from 0 to 1 is a
TONE_ANSWER event, and one on which REVERSAL does is a TONE_REVERSAL event.
Each sets its ``IRQ_STATUS`` bit at the next accepted strobe (see Event
timing). ``CH_TONE`` reports both after every record. The release waits for the absence of any
signal rather than of the tone, because modem or fax data follows the answer
tone and the canceller must stay disabled while it lasts.

The channel's NLP is disabled while ANSWER or REVERSAL is set, and its passes
are disabled while REVERSAL is set. Both outputs are masked with the active
``CH_TONE_ENABLE`` bit, so clearing the bit releases the channel at the strobe
that activates it. While the bit is clear the channel's records change nothing
in the tone disabler, ANSWER and REVERSAL are held at zero and the channel is
kept fresh.

Default tone settings
^^^^^^^^^^^^^^^^^^^^^

The reset values tune both filters to 2100 Hz with a 10 ms block, which places
the tone on bin 21 at both rates:

.. list-table::
   :header-rows: 1

   * - Value
     - Narrowband (8 kHz)
     - Wideband (16 kHz)
     - Computed as
   * - N
     - 80
     - 160
     - 10 ms of samples
   * - c
     - -2571 (0xF5F5)
     - 22243 (0x56E3)
     - ``round(2*cos(w) * 2^14)``, ``w = 2*pi*2100/rate``
   * - q
     - 32667 (0x7F9B)
     - 24062 (0x5DFE)
     - ``round(2*sin(w) * 2^14)``
   * - (rc, rs)
     - (32767, 0)
     - (32767, 0)
     - ``cos(w*N)``, ``sin(w*N)`` in Q1.15, saturated. ``w*N`` is 42 pi.

ABS is 8161 (0x1FE1). Taking a full-scale sine as +3.14 dBm0, a -33 dBm0 sine
has a mean power of 130,570 squared sample units, which is 16 times ABS. REL is
0x4000, so a block qualifies when the tone carries a quarter of its energy. A
reversal in the middle half of a block then fails the tone test and is bridged,
and one nearer the block edge is seen between neighbouring blocks. REV_MIN and
REV_MAX (40 and 50 blocks) bracket the 450 ms +/- 25 ms reversal interval of the
V.25 answer tone, with room for the block quantization. TONE_RELEASE is 25
blocks (250 ms).

With the defaults, the consecutive-block test tolerates a frequency offset
below 25 Hz and the bridged test one below 12.5 Hz, because the residual
advance must stay under 90 degrees.

ABS must be nonzero. With ABS = 0 a silent block qualifies and signals, so a
channel raises ANSWER on silence and is never released. The configuration is
read when the record is taken. A record that raises ANSWER or REVERSAL and
releases it again (possible only after a change of MIN_BLOCKS or TONE_RELEASE)
leaves the flag clear and sets no status bit.

Detector context
~~~~~~~~~~~~~~~~

Both units keep their per-channel state in a single-port RAM behind the
``mh_ram_sp`` wrapper, with ``DEPTH = 8*NUM_CHANNELS``. ``WIDTH`` is 64 in
``mh_dtd`` and 48 in ``mh_tone``. Word w of channel c is at address
``8*c + w``. The flags that the pass-mode lookup and ``mh_norm`` read are
flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - Word
     - Contents
   * - mh_dtd
     - 0 to 5
     - ``Pd``, ``Py``, ``Pyd``, ``Px``, ``Pds``, ``Pes`` in bits [46:0]
   * - mh_dtd
     - 6
     - [15:0] ``hang``, [31:16] ``peak``, [47:32] ``epc_run``, [63:48]
       ``level``
   * - mh_dtd
     - 7
     - [15:0] ``div_run``, [31:16] ``boost``, [47:32] ``settle``, [63:48]
       ``flat``
   * - mh_dtd
     - flops
     - ``dt``, raised-step and fine flags per channel, fresh per channel
   * - mh_tone
     - 0, 3
     - Rin, Sin: [23:0] ``s1``, [47:24] ``s2``
   * - mh_tone
     - 1, 4
     - Rin, Sin: [37:0] ``E``, [45:38] ``run``, [46] ``weak``
   * - mh_tone
     - 2, 5
     - Rin, Sin: [15:0] ``z'r``, [31:16] ``z'i``, [39:32] ``since``
   * - mh_tone
     - 6
     - [7:0] ``count``, [23:8] ``quiet``
   * - mh_tone
     - flops
     - ANSWER and REVERSAL per channel, fresh per channel

Reset marks every channel fresh, and ``chan_restart`` marks the channels it
names. The record of a fresh channel uses the initial context instead of
reading the RAM, writes every word it uses and clears the fresh bit. The
initial context is zero in every field except ``peak`` and ``level``, which
are -2^15. A missing record leaves a fresh ``mh_dtd`` channel fresh, because
the detector ignores it. The restart pulse also clears the channel's ``dt``,
raised-step, fine, ANSWER and REVERSAL flops, so the first pass after a
restart is neither frozen nor disabled by a detector. If a restart names the channel whose record is in
progress, the unit discards that record's writes and events and the channel
stays fresh.

Each unit takes one record at a time, starting in the cycle of ``rec_taken``.
It writes its flags for the channel's next pass and pulses its done signal no
later than 120 cycles after ``rec_taken``, and it has finished the record,
context writes included, no later than 200 cycles after it. ``mh_norm``
delivers the far-end activity of the record (``norm_far_valid``) no later than
16 cycles after ``rec_taken``.

Detector signals
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Description
   * - ``norm_far_valid``, ``norm_far_active``
     - norm
     - dtd
     - Pulse with the far-end activity of the record in progress
   * - ``dtd_idle``, ``tone_idle``
     - dtd, tone
     - norm
     - High when the unit can take a record. ``rec_ready`` is the AND of these
       and of ``mh_norm``'s own readiness.
   * - ``dtd_done``, ``tone_done``
     - dtd, tone
     - norm
     - One-cycle pulse when the unit's flags for the record's channel are
       written
   * - ``dtd_freeze``
     - dtd
     - norm, nlp
     - Bitmap of ``dt``
   * - ``dtd_boost``
     - dtd
     - norm
     - Bitmap of the raised-step flag
   * - ``dtd_fine``
     - dtd
     - norm
     - Bitmap of the fine flag
   * - ``dtd_clear_valid``, ``dtd_clear_channel``
     - dtd
     - norm
     - Divergence clear request, one-cycle pulse no later than ``dtd_done``
   * - ``dtd_epc``, ``dtd_diverge``
     - dtd
     - regs
     - One-cycle event pulses
   * - ``dtd_stat_valid``, ``dtd_stat_channel``, ``dtd_stat_erle``
     - dtd
     - regs, nlp
     - ``{ERL, ERLE}`` after every record (32 bits)
   * - ``tone_disable``
     - tone
     - norm
     - Bitmap of REVERSAL masked with ``cfg_tone_enable``
   * - ``tone_nlp_off``
     - tone
     - nlp
     - Bitmap of ANSWER or REVERSAL masked with ``cfg_tone_enable``
   * - ``tone_answer``, ``tone_reversal``
     - tone
     - regs
     - One-cycle event pulses
   * - ``tone_stat_valid``, ``tone_stat_channel``, ``tone_stat_tone``
     - tone
     - regs
     - ``{REVERSAL, ANSWER}`` after every record (2 bits)

Nonlinear processor
-------------------

``mh_nlp`` forms every Sout sample. It mixes the residual e(n) with Sin when the
canceller is switched on or off, suppresses residual echo while the far end
talks alone, and fills the suppressed signal with comfort noise shaped like the
near end's background. It reads the record of sample n and the results of the
other tail units for the same sample:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Source
     - Meaning
   * - ``e``, ``d``
     - ``rec_e``, ``rec_sin``
     - e(n) and d(n), zero when missing
   * - ``dis``
     - ``rec_disable``
     - The pass of sample n was disabled
   * - ``missing``
     - ``rec_missing``
     - Rin or Sin of sample n was missing
   * - ``far``
     - ``mh_norm``
     - Far-end activity of sample n
   * - ``dt``, ``ERL``, ``ERLE``
     - ``mh_dtd``
     - Double-talk flag and dB figures after the record
   * - ``off``
     - ``mh_tone``
     - ANSWER or REVERSAL after the record, masked with ``CH_TONE_ENABLE``
   * - ``en``
     - ``CH_NLP_ENABLE``
     - The channel's NLP enable bit
   * - ``L``
     - ``rec_wideband``
     - Tap count of the channel

The processor keeps, per channel:

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Meaning
   * - ``ps``
     - 43-bit unsigned
     - Short-term power of e
   * - ``bg``
     - 43-bit unsigned
     - Background level, in the units of ``ps``
   * - ``seen``
     - 14-bit unsigned
     - Far-quiet samples since the last seed start (below), saturating at
       16383
   * - ``low``
     - 10-bit unsigned
     - Far-quiet samples in the current run with ``ps`` below the run
       threshold, or since ``bg`` fell back to ``base`` (below)
   * - ``stale``
     - 14-bit unsigned
     - Far-quiet samples since the last qualifying sample
   * - ``held``
     - 1 bit
     - A far-quiet sample has been above the bound since ``ps`` was last
       within 3 dB of ``bg``, the seed started or a fall began
   * - ``base``
     - 15-bit float
     - Background level before the current excursion, in the units of ``ps``
       with all but its nine leading bits cleared, or 0 while none is known
       (below)
   * - ``away``, ``taken``, ``fall``
     - 1 bit each
     - An excursion is in progress, a seed started by ``stale`` took its level,
       and ``bg`` has fallen back to ``base`` from that level
   * - ``span``
     - 5-bit unsigned
     - Blocks with a qualifying or held sample closed since the excursion
       began, saturating at 31
   * - ``seeded``
     - 1 bit
     - The current 10 ms block holds a seed or settling sample, or a fall or
       return to ``base``
   * - ``quiet``
     - 11-bit unsigned
     - Consecutive samples with the far end inactive, saturating at 2047
   * - ``he[1..6]``, ``hq[1..6]``
     - 16-bit signed, 1 bit
     - The last six e values and whether each qualified
   * - ``R[0..6]``
     - 40-bit signed
     - Autocorrelation sums of the current 10 ms block
   * - ``S[0..6]``, ``B``, ``shaped``
     - 24-bit signed, 43-bit unsigned, 1 bit
     - Smoothed autocorrelation of the background, with ``S[0]`` in
       ``[2^22, 2^23)``, smoothed background level in the units of ``ps``,
       and whether they hold a value
   * - ``count``
     - 8-bit unsigned
     - Qualifying samples of the current block, saturating at 255
   * - ``lfsr``
     - 32 bits
     - Noise generator
   * - ``c[1..6]``
     - 22-bit signed
     - Past comfort-noise samples, with 6 fractional bits
   * - ``a[1..6]``, ``g``, ``Bf``, ``fit``
     - 21-bit signed, 24-bit unsigned, 32-bit unsigned, 1 bit
     - The fit in effect: predictor in Q5.15, excitation gain, ``B >> 11`` of
       the refit that computed it, and whether a refit has succeeded since the
       restart
   * - ``v``, ``w``
     - 17-bit unsigned, 0 to 65536
     - Canceller weight and residual weight

``leak`` is the leaky integrator of the double-talk detector. The initial
context of a fresh channel is zero in every field except ``lfsr``, which is
``(channel << 16) | SEED`` with a zero SEED taken as 1, ``w``, which is 65536,
and ``v``, which takes the target value of the channel's first record (below).

Every record
~~~~~~~~~~~~

The processor handles each record in this order::

    # close the block (first record of the channel in a frame of its phase)
    if close:
        hand R[0..6], count, bg and seeded to the refit
        span = min(span + 1, 31) if away and (count > 0 or held)
        R[0..6] = 0, count = 0, hq[1..6] = 0, seeded = 0

    # background and autocorrelation, skipped for a missing sample
    if not missing:
        ps    = leak(ps, e*e << 6, 6)
        quiet = 0 if far, else min(quiet + 1, 2047)
        fq    = quiet >= L
        seed  = seen < 128
        settle = seen < 1023
        trial = seen < 16383
        shift = min(SMOOTH, 4)                    if settle
                min(SMOOTH, 4 + msb(seen - 1007)) if trial and not settle
                SMOOTH                            otherwise
        level = max(bg, Bf << 11)
        snap  = 0
        again = 0

        # excursions above the background and the fall back to base
        if fq and not seed:
            if not away and not settle and ps <= bg and bg <= 2*ps:
                base = lead9(bg)
            if not away and base > 0 and ps > 2*base:
                away = 1, span = 0
            elif taken and not fall and 8*ps < level and level > 8*base:
                bg = base, fall = 1, low = 0, snap = 1
            elif away and ps <= base:
                if span = 31 and bg > base:  bg = base, snap = 1
                away = 0, taken = 0, fall = 0

        above = ps > 8*bg or (fit and not settle and (ps >> 14) > Bf)
        if fq:
            held = 0 if seed or fall, 1 if above, 0 if ps <= 2*bg, else held
        q     = fq and (seed or not held)
        drop  = fq and not seed and not away and (2*ps if trial, else 8*ps) < level
        if fq and seed:                       bg = ps
        elif q and not (fall and ps > bg):    bg = bg + ((ps - bg) >>> shift)
        if fq:
            low   = low + 1 if fall or drop, else 0
            if fall and low = run:
                fall = 0, low = 0, again = (ps > 8*bg)
            stale = 0 if q, else stale + 1
            taken = 1 if away and stale = 16383
            keep  = again or stale = 16383
            start = bg < 2^7 or (not away and low = run) or keep
            if start:
                seen = 0, stale = 0, low = 0, fall = 0
                if not keep:  away = 0, taken = 0, base = 0
            else:
                seen = min(seen + 1, 16383)
            seeded = 1 if settle or snap
        if q:
            R[0] = R[0] + e*e
            R[k] = R[k] + e*he[k]     for k = 1 .. 6 with hq[k] = 1
            count = min(count + 1, 255)
    else:
        q = 0
    he[6..2] = he[5..1], hq[6..2] = hq[5..1], he[1] = e, hq[1] = q

    # comfort noise
    repeat 16 times:
        lfsr = (lfsr >> 1) xor (0x80200003 if lfsr[0] = 1, else 0)
    u   = lfsr[15:0] as a signed value
    x   = (g * u + 2^15) >>> 16
    fb  = sum of a[i] * c[i] for i = 1 .. 6                 exact
    cf  = sat_22(x - ((fb + 2^14) >>> 15))
    cn  = sat_16((cf + 2^5) >>> 6)
    c[6..2] = c[5..1], c[1] = cf

    # decisions
    on   = en and not off and not dis
    gate = on and fit and far and not dt and (ERL + ERLE >= THRESHOLD)
    vt   = 0 if dis, else 65536
    wt   = 0 if gate, else 65536
    v    = min(v + FADE, vt) if v < vt, else max(v - FADE, vt)
    w    = min(w + RELEASE, wt) if w < wt, else max(w - ATTACK, wt)

    # output
    res  = (v*e + (65536 - v)*d + 2^15) >>> 16
    Sout = (w*res + (65536 - w)*cn + 2^15) >>> 16

``ps - bg`` is a signed difference and ``>>>`` floors it, so a background above
``ps`` falls by at least one unit per qualifying sample. ``lead9(x)`` is x
with every bit below its nine leading bits cleared (x itself below 2^9), so
``base`` is stored as the 9-bit value ``x >> k`` and the 6-bit shift k. A FADE, ATTACK or
RELEASE of zero is taken as 65536, which switches in one sample. The excitation
x and the filter state carry 6 fractional bits, and only the output cn is
rounded to 16 bits. A 16-bit state would add its rounding noise at every
sample, and the gain of a low-pass fit would raise that noise above a quiet
background. The excitation and the output are rounded rather than floored,
because a mean offset in x would be amplified by the DC gain of a low-pass
fit. ERL + ERLE is a
17-bit signed sum compared with the signed THRESHOLD. Both mixes are convex, so
Sout never leaves the 16-bit range.

A missing sample holds the background level, the autocorrelations and the
counters, and it breaks the lag products across it. The noise generator, the
filter and both weights advance on every record, so the comfort noise never
stalls. With ``en`` clear and the canceller enabled, ``v`` and ``w`` stay at
65536 and Sout equals e(n) exactly. A disabled pass gives Sout = d(n) once
``v`` has reached zero.

Gating and crossfades
~~~~~~~~~~~~~~~~~~~~~

``w`` is the weight of the residual against the comfort noise. While the far
end talks alone, with the combined loss ERL + ERLE at or above THRESHOLD and
a comfort-noise level known from a refit, the gate closes and ``w`` falls by ATTACK per sample, so the residual echo fades
into comfort noise. Near-end speech (double talk), the end of far-end activity,
a register or a tone turning the processor off opens the gate, and ``w`` rises
by RELEASE per sample. ``v`` is the weight of e(n) against d(n). When a pass is
disabled (``CH_BYPASS`` or a tone reversal), ``v`` falls by FADE per sample, so
Sout crossfades from the residual to Sin, and it rises again by FADE when the
canceller comes back. An answer tone that starts while comfort noise plays
switches the processor off once it is detected, so Sout crossfades from comfort
noise to the residual, and its first valid phase reversal then disables the
canceller, so Sout crossfades to Sin.

Background level
~~~~~~~~~~~~~~~~

``ps`` settles at 4,096 times the mean power of e, so ``ps`` and ``bg`` carry 6
fractional bits. These bits keep the floor of the leak and of the step toward
``ps`` from biasing a background of a few units of power. A sample is
far-quiet when the far end has been inactive for at least L consecutive
samples, so no echo is left in e(n). The background never moves while the far
end is active or has been within the last L samples, and a missing sample
holds it. The tests of a record use ``ps`` after its update and ``bg``,
``seen``, ``base`` and the fit as the record found them, except that the bound,
``held`` and the step use ``bg`` after a fall or return to ``base`` in the same
record. ``held`` is updated
before ``q`` is formed, and ``low`` and ``stale`` before ``start``, which also
uses ``bg`` after its update.

A far-quiet sample is above the bound when ``ps`` is more than eight times
``bg`` (9 dB above it) or, after the settling samples (below) and while a fit
is in effect, more than eight times the level of that fit (``ps >> 14`` above
``Bf``). Such a sample is near-end speech or a rise of the background. It sets
``held``, and every far-quiet sample from then on is held until ``ps`` comes
back within 3 dB of ``bg``. A far-quiet sample qualifies as background unless
it is held, and qualifying samples move ``bg`` toward ``ps`` with the shift of
the record. Samples that do not qualify leave ``bg`` where it is, so near-end
speech above the bound does not raise the level. The 3 dB keeps out the tail
of each burst, in which ``ps`` falls through the bound with its time constant
of 64 samples. The bound against the fit keeps ``bg`` from climbing with the
onset of speech when SMOOTH is small and ``bg`` would follow ``ps`` nearly as
fast as ``ps`` rises.

The bound is wide because ``ps`` averages only 64 samples. Over a strongly
low-pass background (a pole at 0.99) it often exceeds twice its mean, and a
bound at 3 dB would reject about 30% of such samples and hold ``bg`` 2 to
3.6 dB low.

Excursions
^^^^^^^^^^

Speech below the bound still qualifies. The rising flank of a syllable is
below it until ``ps`` is 9 dB up, and a seed can take speech that goes on
without a pause (below). The processor therefore remembers the level from
before each excursion and returns to it when the near end does. Outside an
excursion and after the settling samples, ``base`` takes ``bg`` on every
far-quiet sample with ``ps`` at or below ``bg`` but not more than 3 dB below
it, so it holds the level before the flank of the next burst and never the
bottom of a dip. A far-quiet sample with ``ps`` more than twice ``base`` (3
dB) starts an excursion (``away``), and a later one with ``ps`` at or below
``base`` ends it. If 31 blocks with a qualifying or held sample have closed
since the excursion began and ``bg`` has risen above ``base``, that sample
sets ``bg`` back to ``base``. A block without a qualifying sample counts only
while a sample is held, so a far-end turn, which leaves ``bg`` where it is,
does not count. Syllables, which dip to within a few dB of the background
between them but seldom to ``base``, therefore leave no trace once the speech
stops. The 31 blocks (310 ms) keep the peaks of a strongly low-pass background
from pulling ``bg`` down to their start. A seed start clears ``base``, except
one that ``stale`` or the end of a fall starts (below), and no excursion
starts until the first far-quiet sample after the settling samples sets it
again, so a seed that lands in a dip of ``ps`` never becomes the level to
return to.

A seed that ``stale`` starts during an excursion keeps ``away`` and ``base``
and sets ``taken``, because its level may be speech. When ``ps`` then falls
more than 9 dB below the larger of ``bg`` and the level of the fit, and that
level is more than 9 dB above ``base``, ``bg`` falls to ``base`` at once
(``fall``). ``ps`` falls with its time constant of 64 samples, so after speech
25 dB above the background it is still 16 dB up at that moment, and for the
next ``run`` far-quiet samples, or until ``ps`` comes back to ``base``, every
far-quiet sample qualifies while ``bg`` follows ``ps`` only downward. The
blocks of the fall therefore refit at once, and the comfort noise of a far-end
turn that begins 50 ms after the speech has the level of the background. If
``ps`` is still more than 9 dB above ``bg`` at the end of those samples, the
fall was a pause or a dip of the new level, and the seed starts again with
``away``, ``taken`` and ``base`` kept.

A fall to ``base`` and a return to it set ``seeded``, so the refit of their
block starts ``B`` and ``S`` again (Refit) and the comfort noise does not
keep the excursion's level in its average. ``base`` keeps the nine leading
bits of ``bg``, which resolves the level to 0.02 dB, and 0 stands for no level.

Seeds
^^^^^

A restart starts the seed. The first 128 far-quiet samples after the seed
starts are seed samples, in which ``bg`` follows ``ps`` directly. The first
1,023, seed samples included, are settling samples, in which the shift is at
most 4, so that ``bg`` reaches a ``ps`` that was still falling when the seed
started. Every block that holds a settling sample starts ``B`` and ``S`` again
at its refit (Refit). The first 16,383 (2 s narrowband, 1 s wideband) are
trial samples. After the settling samples their shift is at most
``4 + msb(seen - 1007)``, which is 8 at first and grows by one each time the
count of samples after the settling samples doubles, to 17. With SMOOTH above
8, the level that the settling samples left, which they took from ``ps`` over
a few dozen samples, therefore moves toward the mean of the background faster
than the shift SMOOTH would move it.

The seed starts again on a far-quiet sample that:

* leaves ``bg`` below 2^7,
* ends a run of ``run`` far-quiet samples with ``ps`` below the run
  threshold outside an excursion, where ``run`` is 511 for a narrowband
  channel and 1,023 for a wideband one (64 ms), or
* brings ``stale`` to 16,383, so that 2 s narrowband or 1 s wideband of
  far-quiet samples have passed without a qualifying one, or
* ends a fall with ``ps`` more than 9 dB above ``bg`` (above).

The run threshold is taken from the larger of ``bg`` and the level of the fit
in effect (``Bf << 11``, which is 0 while no fit is in effect). A trial sample
is below it when ``ps`` is more than 3 dB below that level, and a later sample
when ``ps`` is more than 9 dB below it. Only a far-quiet sample that is not
below the threshold breaks the run. Far-end activity and missing samples hold
the run, ``stale`` and the excursion, as they hold ``bg``.

A seed takes whatever the near end sends for the background, and the settling
samples follow it, so near-end speech at the seed becomes the level. After a
restart or digital silence no excursion is in progress, and the trial run
corrects that once the speech stops, 64 ms after ``ps`` has fallen 3 dB below
the level, by starting the seed again on the background itself. After the
trial samples the run needs 9 dB, so that the dips of ``ps`` over a low-pass
background, which can last for the whole run, do not start the seed. There
it catches a background that falls by more than 9 dB.

A background that rises by more than 9 dB is held, and the ``stale`` limit
takes it after 2 s narrowband and 1 s wideband. Near-end speech that goes on
as long without a pause in which ``ps`` falls within 3 dB of ``bg`` is taken in
the same way, and the fall returns the level to ``base`` when it stops. A
change of the background by less than 9 dB is followed with the shift of the
record, that is with a time constant of 2^SMOOTH far-quiet samples after the
trial samples. After a fall of 6 to 9 dB the level comes within 2 dB after 1.6
to 2.5 times 2^SMOOTH far-quiet samples, and after such a rise after 0.7 to
0.9 times 2^SMOOTH (about 13 to 20 s and 6 to 7 s narrowband at SMOOTH 16).
A rise of less than 9 dB that is taken within an excursion of 31 blocks or
more is undone when ``ps`` comes back to ``base``.

The test against 2^7 catches digital silence. Such a level is a mean power of e
below 1/32 of a squared unit, which in practice only an idle or muted codec
gives, where ``ps`` settles at 63 or below. A higher floor would let the dips
of a quiet low-pass background, which the settling samples follow, start the
seed. During digital silence the seed starts again on every far-quiet sample,
so a background that appears after it is followed directly for its first 128
far-quiet samples (16 ms narrowband, 8 ms wideband), as after a restart.

A block that holds a seed or settling sample, or a fall or return to ``base``,
clears ``shaped`` at its refit, so the first block with enough qualifying
samples from then on starts ``B`` and ``S`` from the level and shape of the
new background (Refit). The comfort noise therefore takes the level of a white
background that appears after digital silence from the first block that closes
after its seed, which is within 30 ms narrowband and 20 ms wideband. With
SMOOTH 42 or more a qualifying sample after the trial samples never raises
``bg``. Far-end activity delays every step above by its length plus 64 ms,
because the L samples after it are not far-quiet.

Refit
~~~~~

Frames are numbered from zero by the accepted strobes since reset, and the
phase of frame k is ``k mod 80``. The 10 ms block of channel c closes at the
channel's first record in every frame whose phase is c. That record hands the
block to the refit and starts the next block, so at most one channel refits per
frame, and the blocks of a channel are 80 frames long. The refit runs in the
background. A block with enough qualifying samples is folded into the channel's
smoothed autocorrelation ``S`` and its ``bg`` into the smoothed level ``B``,
and a new fit is computed from ``S`` and installed with the level of ``B``. A
block with too few qualifying samples changes nothing but ``shaped`` (below). The new fit is used
from the channel's first record after the next accepted strobe, whatever the
time at which the refit finishes.

The shape is taken from the average rather than from the block alone, because
one block of 80 to 160 samples estimates each normalized lag with a standard
deviation of about 0.1. The average has a time constant of 8 qualifying blocks.
The level is averaged too, with a time constant of 4 qualifying blocks, because
``bg`` follows only the last few hundred samples. Over a strongly low-pass
background its value at the end of one block can be 2 dB or more away from
the mean power.

The refit of a block with R, count, bg and seeded does::

    if seeded:  shaped = 0
    if count < max(MIN_QUALIFY, 1):   keep the previous fit, S and B, and stop
    flat = 0

    # fold the level into B
    B = B + ((bg - B) >>> 2) if shaped, else bg

    # normalize the block and fold it into S (R[0] = 0 leaves S unchanged)
    if R[0] > 0:
        j      = MSB index of R[0]
        r[i]   = R[i] >>> (j - 22) if j >= 22, else R[i] << (22 - j)    i = 0 .. 6
        S[i]   = S[i] + ((r[i] - S[i]) >>> 3) if shaped, else r[i]     i = 0 .. 6
        shaped = 1

    # Levinson-Durbin on S (flat while S holds no value)
    if not shaped:  flat = 1, skip to the gain
    r[i] = S[i]                                                         i = 0 .. 6
    r[0] = r[0] + (r[0] >> 9)
    E = r[0], rho = 65536, a[1..6] = 0
    for m = 1 .. 6:
        acc     = r[m] + ((sum of a[i] * r[m-i] for i = 1 .. m-1) + 2^14) >>> 15
        (rr,kk) = recip(E)
        kq      = -((acc * rr + 2^kk) >>> (kk + 1))
        if kq <= -32768 or kq >= 32768:   flat = 1, skip to the gain
        a[i]    = sat_21(a[i] + ((kq * a[m-i] + 2^14) >>> 15))  for i = 1 .. m-1,
                  all from the values before this step
        a[m]    = kq
        f       = (2^30 - kq*kq) >> 14
        E       = (E * f) >> 16
        rho     = (rho * f) >> 16

    # excitation gain
    if flat:  a[1..6] = 0, rho = 65536
    g = isqrt((3 * B * rho) >> 14)
    install a[1..6], g and Bf = B >> 11, fit = 1

``recip`` is the shared reciprocal of Step scalars, reached through the
low-priority port, and ``isqrt`` is the integer square root (floor).
``r[i] - S[i]`` is a 25-bit signed difference and ``>>> 3`` floors it, so
every ``S[i]`` stays between its old value and ``r[i]``, and ``S[0]`` stays in
``[2^22, 2^23)``. In the same way ``bg - B`` is a 44-bit signed difference, and
``B`` stays between its old value and ``bg``. A block that holds a seed or
settling sample clears ``shaped`` even when it has too few qualifying samples,
so the next block that qualifies starts both averages. ``kq`` is the reflection
coefficient in Q1.15,
``rho`` is the prediction error power relative to ``r[0]`` in Q0.16, and
``acc`` is below 2^31 in magnitude. The guard on ``kq`` keeps the all-pole
filter stable, because every reflection coefficient of an accepted fit has a
magnitude below one. A rejected reflection coefficient gives a flat filter, and
the level still comes from ``B``. A block with R[0] = 0 is refit from the
unchanged ``S``, or with a flat filter while ``shaped`` is clear, and its
``bg`` is folded into ``B`` all the same, so a background that falls to silence
is still followed. A fresh channel has ``g = 0``, a flat filter, ``fit`` and
``shaped`` clear, and its gate stays open until its first refit, so the
residual passes rather than silence. Its first block with enough qualifying
samples and R[0] > 0 starts both averages. While ``shaped`` is clear, ``B``
holds no value from an earlier block, and the gain comes from the block's own
``bg``.

The refit updates ``S``, ``B`` and ``shaped`` when it runs, not at the next
strobe. A restart of the channel discards a refit that is in progress or
waiting for its strobe, and the channel starts again with ``shaped`` clear.

The level follows from the uniform excitation u, whose variance is 2^30/3.
Counted in output units, the excitation x then has the power
``B * rho / 2^28``, and the all-pole filter divides it by ``rho / 65536``, so
the comfort noise has the power ``B / 4096``. That is the mean power of e(n)
during qualifying samples, averaged over the last few blocks. ``g`` resolves
the level to better than 0.3 dB at -80 dBm0 over a low-pass background with
``rho`` near 0.01.

Processor timing
~~~~~~~~~~~~~~~~

``mh_nlp`` writes Sout no later than 180 cycles after ``rec_taken`` and has
finished the record, context writes included, no later than 200 cycles after
it. The refit of a block is finished no more than 1,000 cycles after the record
that closed it. ``nlp_busy`` rises in the cycle after ``rec_taken`` of every
record and stays high until the record's context writes and any refit that it
started are finished. ``nlp_busy`` is one of the conditions of the engine's
idle state, so every record and every refit ends within the frame in which it
starts, and a restart never meets the processor's unfinished work.

``mh_nlp`` registers its configuration buses (``cfg_nlp_enable`` and the NLP
configuration) once before they reach the record datapath and the refit
engine. The active configuration changes only at the end of T0, and the first
record of a frame is taken at T0 + 2 or later, so every record and every refit
uses the configuration that became active at the frame's strobe.

Frame 0 is the frame that the first accepted strobe after reset starts, so the
block of channel c first closes at its first record after accepted strobe
c + 1.

The processor takes a record only while ``nlp_idle`` is high. From the cycle of
``rec_taken`` on it takes the first ``norm_far_valid``, ``dtd_stat_valid`` and
``tone_done`` pulse of the record, in any order. It reads ``dtd_freeze`` at the
bit of ``dtd_stat_channel`` in the cycle of ``dtd_stat_valid``, and
``tone_nlp_off`` at the bit of the record's channel in the cycle of
``tone_done``. The configuration is read while the record is in progress, up
to its Sout. Counted from the cycle of ``rec_taken``, with ``f``, ``t_d`` and
``t_t`` the cycles of the three pulses, the ports show:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ``nlp_idle`` low
     - 1
   * - ``nlp_busy`` high
     - 1, until 11 cycles after ``sout_wr_valid`` or, for a record that closes
       a block, until the cycle in which the refit finishes, whichever is later
   * - Refit request of a closed block
     - 10
   * - ``sout_wr_valid`` and ``nlp_stat_valid``
     - ``max(43, f + 27, t_d + 10, t_t + 10)``
   * - ``nlp_idle`` high again
     - 12 cycles after ``sout_wr_valid``

The refit bound follows from the design. The refit is requested in cycle 10
and, with every reciprocal request taken at once, finishes within 238 cycles
of its request:

.. list-table::
   :header-rows: 1

   * - Refit step
     - Cycles
   * - Check the block, normalize it and update ``S`` and ``B``
     - 19
   * - Levinson-Durbin order 1
     - 29
   * - Levinson-Durbin order m, for m = 2 .. 6
     - 28 + m, 160 in all
   * - Excitation gain and square root, one root bit per cycle
     - 30

Each order waits 14 cycles for its reciprocal, so the reciprocal latency
dominates the order. The step computation never holds the reciprocal in two
consecutive cycles (see Reciprocal ports), so each of the six requests waits at
most one cycle. A refit therefore finishes no more than 10 + 238 + 6 = 254
cycles after the record that closed it.

Every closing record starts a refit, also for a block with too few qualifying
samples. A refit that installs a fit is held until the next accepted strobe,
and ``nlp_idle`` is low in the 4 cycles after that strobe while the fit is
stored in the channel's context. A restart of the channel in that time
discards the fit.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Variation of any output slot
     - 0 cycles over 2,000 frames of mixed traffic
   * - Frame load, all 32 channels wideband
     - at most 36,000 of the 48,000 cycles of a frame
   * - ERLE after 1 s of white-noise far end
     - at least 30 dB
   * - Fixed-point ERLE against a floating-point IPNLMS
     - within 1 dB in every 10 ms window

The ERLE target applies to sparse echo paths with up to 40 ms of pure delay,
an ERL of 6 to 20 dB and near-end noise 50 dB below the far end, and to a
white far end at any level from -25 to -10 dBm0. The fixed-point target applies
under the same conditions. The floating-point IPNLMS adapts on the passes where
the block adapted, with the block's ``mu_eff``, and its error is rounded to a
whole sample, as Sout carries it, before its ERLE is measured. Windows in
which the floating-point residual echo is below two squared sample units per
sample are not compared, because there the rounding of each output to a whole
sample decides the difference. ERLE is
measured before any nonlinear processing as the ratio of echo power to residual
echo power over 10 ms windows, where the residual echo is e(n) minus the
near-end noise that entered Sin. Leaving the noise out keeps the figure from
being capped by the echo-to-noise ratio, which is only 30 dB at an ERL of 20 dB.
The conventional ratio of Sin power to error power is reported as well.

Registers
---------

All registers are 32 bits wide and word aligned. Undefined bits read as zero and
ignore writes. An access to an address that is not listed completes with
``s_apb_pslverr`` high, a write to it has no effect and a read returns zero.
Writes to read-only registers are ignored without an error. Every transfer
completes with no wait state outside reset.

Access types: RO read-only; RW read-write, effective at once; SH shadowed
read-write, effective at the next accepted strobe; W1C write one to clear.

Shadowed registers
~~~~~~~~~~~~~~~~~~

A write to an SH register updates its shadow copy at the end of the cycle in
which the APB access phase completes. The shadow is copied to the active copy at
the end of cycle T0 of every accepted strobe. A write that completes in cycle
T0-1 or earlier takes effect at that strobe. A write that completes in cycle T0
takes effect at the next accepted strobe. Reads return the shadow value.
``STATUS.PENDING`` is set by every completed SH write and cleared at the end of
T0 of an accepted strobe, unless an SH write completes in T0 itself.

Status and counters
~~~~~~~~~~~~~~~~~~~

Interrupt status bits are sticky and write-one-to-clear. FRAME is set by every
accepted strobe, STROBE_ERR by every ignored one, the port error bits by the
events of Sample input ports and Sample output ports, and DIVERGE, EPC,
TONE_ANSWER and TONE_REVERSAL by the detectors. The channel flags in
``UNDERRUN_FLAGS``, ``OVERRUN_FLAGS`` and ``DROP_FLAGS`` are sticky and
write-one-to-clear in the same way.

Event counters are free-running, wrap at their width and have no clear.
Software reads a counter at intervals and takes the difference, which never
loses or repeats an event. Counters are read live.

Event timing
^^^^^^^^^^^^

Every register that an event changes (the event's counter, the channel's
counter, the channel's flag and the ``IRQ_STATUS`` bit) changes at the end of
one cycle, cycle t + N. Here t is the cycle of the event at the ports and N is
given in the table. An APB read whose access phase is in cycle t + N or earlier
returns the value before the event, and a read in cycle t + N + 1 or later
returns the value after it.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle t
     - N
     - Registers changed
   * - Strobe accepted
     - ``frame_strobe`` high (T0 - 1)
     - 1
     - ``FRAME_COUNT``, ``IRQ_STATUS.FRAME``
   * - Strobe ignored
     - ``frame_strobe`` high (T0 - 1)
     - 1
     - ``STROBE_ERR_COUNT``, ``IRQ_STATUS.STROBE_ERR``
   * - Duplicate beat (overrun)
     - The beat's handshake
     - 1
     - ``CH_OVERRUN_COUNT``, ``OVERRUN_FLAGS``, ``IRQ_STATUS.OVERRUN``
   * - Beat for a channel at or above ``NUM_CHANNELS``
     - The beat's handshake
     - 1
     - ``PROTOCOL_COUNT``, ``IRQ_STATUS.PROTOCOL``
   * - Missing sample (underrun)
     - ``frame_strobe`` high for the accepted strobe whose swap sorts it
     - 2
     - ``CH_UNDERRUN_COUNT``, ``UNDERRUN_FLAGS``, ``IRQ_STATUS.UNDERRUN``
   * - Unexpected entry
     - ``frame_strobe`` high for the accepted strobe whose swap sorts it
     - 2
     - ``PROTOCOL_COUNT``, ``IRQ_STATUS.PROTOCOL``
   * - Output sample dropped
     - ``slot(c, s) - 1``, the cycle in which the entry is examined
     - 1
     - ``CH_DROP_COUNT``, ``DROP_FLAGS``, ``IRQ_STATUS.DROP``
   * - Late handshake
     - The late handshake
     - 1
     - ``LATE_SOUT_COUNT`` or ``LATE_ROUT_COUNT``, ``IRQ_STATUS.LATE``
   * - Echo-path change declared
     - ``frame_strobe`` high for the first accepted strobe after the record
     - 1
     - ``EPC_COUNT``, ``IRQ_STATUS.EPC``
   * - Divergence declared
     - ``frame_strobe`` high for the first accepted strobe after the record
     - 1
     - ``DIVERGE_COUNT``, ``IRQ_STATUS.DIVERGE``
   * - TONE_ANSWER or TONE_REVERSAL event
     - ``frame_strobe`` high for the first accepted strobe after the record
     - 1
     - ``IRQ_STATUS.TONE_ANSWER`` or ``IRQ_STATUS.TONE_REVERSAL``

Events whose registers change at the end of the same cycle all take effect,
and a counter then increases by their total. For example, beats for an illegal
channel on both streams in cycle T0 of an accepted strobe that also finds an
unexpected entry increase ``PROTOCOL_COUNT`` by three at the end of T0 + 1.

A write to ``IRQ_STATUS`` or to a flag register takes effect at the end of the
cycle of its access phase. When it clears a bit that an event sets at the end
of the same cycle, the bit stays set. A W1C write whose access phase is in
cycle t + N therefore loses against the event, and one in cycle t + N + 1
clears the bit.

``irq`` is registered. Outside reset, ``irq`` in cycle c is the OR of
``IRQ_STATUS & IRQ_ENABLE`` as a read in cycle c - 1 would return them. An
event whose bit is enabled therefore raises ``irq`` in cycle t + N + 2, and
``irq`` follows a write to ``IRQ_STATUS`` or ``IRQ_ENABLE`` whose access phase
is in cycle a from cycle a + 2 on.

``FRAME_LOAD`` changes at the end of the engine's first idle cycle of a frame.
A read of ``STATUS`` in cycle c returns ``ENGINE_BUSY`` = 1 when c is T0 of an
accepted strobe or any later cycle before that frame's first idle cycle.

The detector events (the last three rows) are collected while the engine
processes a frame and are posted together at the next accepted strobe, at the
end of T0 with ``FRAME_COUNT`` and the statistics snapshots. The detectors
declare every event of a frame before the engine becomes idle, and a strobe is
accepted only when it is idle, so every event of a frame is posted at the
strobe that starts the next frame. A counter then increases by the number of its events in the
frame (several channels, or both samples of a wideband channel, can declare in
one frame), and a status bit is set when the frame had at least one of its
events. An ignored strobe posts nothing, and the events wait for the next
accepted strobe.

Posting follows the rules above, so a W1C write of the bit in cycle T0 of the
posting strobe loses against the event. A reset discards the events that are
not yet posted. A channel restart or clear at the posting strobe, or the
clearing pass that follows a divergence, does not withdraw an event that was
collected. Only the events of a record whose channel restarts while the record
is in progress are discarded (see Detector context), and they are never
collected.

Per-channel statistics (``CH_STATE``, ``CH_POWER``, ``CH_L1``, ``CH_ERLE``,
``CH_TONE``) are snapshots taken at the end of T0 of each accepted strobe, so a
read sees the values left by the last processed frame. The snapshot holds, for
each channel, the values after the channel's last processed sample.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D484C43
     - Block identifier
   * - 0x004
     - CONFIG
     - RO
     - parameters
     - [7:0] NUM_CHANNELS, [11:8] log2(MAX_TAPS)
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] PENDING, [1] ENGINE_BUSY
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - [0] STROBE_ERR, [1] PROTOCOL, [2] UNDERRUN, [3] OVERRUN, [4] DROP,
       [5] LATE, [6] FRAME, [7] DIVERGE, [8] EPC, [9] TONE_ANSWER,
       [10] TONE_REVERSAL
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - [10:0] one enable per IRQ_STATUS bit
   * - 0x014
     - FRAME_COUNT
     - RO
     - 0
     - [31:0] accepted strobes
   * - 0x018
     - FRAME_LOAD
     - RO
     - 0
     - [15:0] cycles from T0 to engine idle in the last finished frame
   * - 0x01C
     - STROBE_ERR_COUNT
     - RO
     - 0
     - [31:0] ignored strobes
   * - 0x020
     - PROTOCOL_COUNT
     - RO
     - 0
     - [31:0] protocol errors
   * - 0x024
     - LATE_SOUT_COUNT
     - RO
     - 0
     - [31:0] late handshakes on Sout
   * - 0x028
     - LATE_ROUT_COUNT
     - RO
     - 0
     - [31:0] late handshakes on Rout
   * - 0x02C
     - EPC_COUNT
     - RO
     - 0
     - [31:0] echo-path changes declared
   * - 0x030
     - UNDERRUN_FLAGS
     - W1C
     - 0
     - One bit per channel
   * - 0x034
     - OVERRUN_FLAGS
     - W1C
     - 0
     - One bit per channel
   * - 0x038
     - DROP_FLAGS
     - W1C
     - 0
     - One bit per channel
   * - 0x03C
     - DIVERGE_COUNT
     - RO
     - 0
     - [31:0] divergences declared
   * - 0x040
     - CH_ENABLE
     - SH
     - 0
     - One bit per channel
   * - 0x044
     - CH_WIDEBAND
     - SH
     - 0
     - One bit per channel
   * - 0x048
     - CH_FREEZE
     - SH
     - 0
     - One bit per channel, freezes adaptation
   * - 0x04C
     - CH_BYPASS
     - SH
     - 0
     - One bit per channel, disables the canceller (Sout = Sin)
   * - 0x050
     - CH_NLP_ENABLE
     - SH
     - 0
     - One bit per channel, enables the nonlinear processor
   * - 0x054
     - CH_TONE_ENABLE
     - SH
     - 0
     - One bit per channel, enables the tone disabler
   * - 0x058
     - CH_CLEAR
     - SH
     - 0
     - Writing one requests a coefficient clear of that channel at the next
       accepted strobe. Reads return the requests not yet taken. A write of
       zero bits leaves pending requests set.
   * - 0x060
     - MU
     - SH
     - 0x4000
     - [15:0] step size, Q0.16
   * - 0x064
     - ALPHA
     - SH
     - 0x8000
     - [15:0] KA = (1-alpha)/2, Q0.16
   * - 0x068
     - DELTA
     - SH
     - 0x00010000
     - [31:0] regularization, in squared sample units
   * - 0x06C
     - EPS
     - SH
     - 0x00002000
     - [31:0] L1 regularization, in Q1.23 coefficient units
   * - 0x070
     - FAR_FLOOR
     - SH
     - 0x00002000
     - [31:0] far-end activity floor on ``E >> lg``

Unmapped addresses in 0x000 to 0x0FF and in 0x100 to 0x3FF return PSLVERR.
Addresses 0x800 to 0xFFF are unmapped.

Detector and NLP registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

These registers are shadowed configuration of the double-talk detector, the
nonlinear processor and the tone disabler, and they take effect at the next
accepted strobe like the other SH registers.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x080
     - DTD_GEIGEL
     - 0x00C8_4000
     - [15:0] THETA, Geigel threshold factor, Q1.15; [31:16] HANGOVER, samples
   * - 0x084
     - DTD_NCC
     - 0x0696_C000
     - [15:0] NCC_T2, squared correlation threshold, Q0.16; [19:16] SMOOTH,
       detector power shift; [23:20] TRACK, tracking power shift; [31:24]
       TRAINED, ERLE in whole dB from which Geigel hits are confirmed (128 or
       more is never reached by the signed peak, so no hit is confirmed)
   * - 0x088
     - EPC_DETECT
     - 0x0190_0600
     - [15:0] DROP, ERLE drop in dB, unsigned Q8.8; [31:16] HOLD, consecutive
       tracking samples
   * - 0x08C
     - EPC_BOOST
     - 0x0640_8000
     - [15:0] MU_EPC, Q0.16; [31:16] TIME, records of raised step
   * - 0x090
     - DIVERGE
     - 0x0320_FA00
     - [15:0] LIMIT, signed ERLE in dB, Q8.8; [31:16] TIME, consecutive
       tracking samples below the limit
   * - 0x094
     - FINE_STEP
     - 0x0400_1800
     - [15:0] MU_FINE, Q0.16; [31:16] TIME, tracking samples without an ERLE
       rise before the fine step
   * - 0x098
     - FINE_RISE
     - 0x0000_0080
     - [15:0] RISE, ERLE rise in dB, unsigned Q8.8
   * - 0x0A0
     - NLP_GATE
     - 0x0400_1200
     - [15:0] THRESHOLD, ERL plus ERLE in dB, signed Q8.8; [31:16] FADE, step
       of the canceller crossfade, Q0.16 per sample
   * - 0x0A4
     - NLP_RAMP
     - 0x0800_0200
     - [15:0] ATTACK, step toward comfort noise, Q0.16 per sample; [31:16]
       RELEASE, step back to the residual
   * - 0x0A8
     - NLP_BACKGROUND
     - 0x0040_0008
     - [7:0] SMOOTH shift; [31:16] MIN_QUALIFY, samples per 10 ms block
   * - 0x0AC
     - NLP_CNG
     - 0x0000_0001
     - [15:0] LFSR seed (a zero seed is taken as 1)
   * - 0x0C0
     - TONE_COEF
     - 0x56E3_F5F5
     - [15:0] NB Goertzel coefficient 2cos(w), signed Q2.14; [31:16] WB
       coefficient
   * - 0x0C4
     - TONE_BLOCK
     - 0x0000_A050
     - [7:0] NB block length; [15:8] WB block length, samples (below 2 taken
       as 2)
   * - 0x0C8
     - TONE_LEVEL
     - 0x4000_1FE1
     - [15:0] ABS, minimum mean tone power in units of 16 squared sample
       units; [31:16] REL, minimum share of the block energy in the tone, Q0.16
   * - 0x0CC
     - TONE_TIMING
     - 0x0032_2805
     - [7:0] MIN_BLOCKS (0 taken as 1); [15:8] REV_MIN, blocks; [23:16]
       REV_MAX, blocks
   * - 0x0D0
     - TONE_ROT_NB
     - 0x0000_7FFF
     - [15:0] cos, [31:16] sin of the expected phase advance per NB block,
       signed Q1.15
   * - 0x0D4
     - TONE_ROT_WB
     - 0x0000_7FFF
     - [15:0] cos, [31:16] sin of the expected phase advance per WB block,
       signed Q1.15
   * - 0x0D8
     - TONE_RELEASE
     - 0x0000_0019
     - [15:0] blocks without signal on either path before release (0 taken
       as 1)
   * - 0x0DC
     - TONE_SINE
     - 0x5DFE_7F9B
     - [15:0] NB 2sin(w), unsigned Q2.14; [31:16] WB

Per-channel registers
~~~~~~~~~~~~~~~~~~~~~

Channel c has eight words at ``0x400 + 0x20*c``. Channels at or above
``NUM_CHANNELS`` are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - CH_STATE
     - RO snapshot
     - [0] CLEAR_PENDING, [1] FAR_ACTIVE, [2] MISSING (last sample),
       [4:3] MODE of the last pass, [5] DISABLED, [6] DOUBLE_TALK, [7] EPC,
       [8] NLP_GATE, [9] CNG_FIT, [10] FINE
   * - 0x04
     - CH_POWER
     - RO snapshot
     - ``E >> lg`` of the last sample
   * - 0x08
     - CH_L1
     - RO snapshot
     - ``N >> 2`` of the last pass
   * - 0x0C
     - CH_ERLE
     - RO snapshot
     - [15:0] ERLE, [31:16] ERL, signed dB Q8.8
   * - 0x10
     - CH_UNDERRUN_COUNT
     - RO live
     - [15:0] missing samples
   * - 0x14
     - CH_OVERRUN_COUNT
     - RO live
     - [15:0] duplicate beats
   * - 0x18
     - CH_DROP_COUNT
     - RO live
     - [15:0] dropped output samples
   * - 0x1C
     - CH_TONE
     - RO snapshot
     - [0] ANSWER, [1] REVERSAL

The MODE field uses 0 ADAPT, 1 CLEAR, 2 HOLD and 3 HOLD_ZERO. EPC and FINE are
the detector's raised-step and fine flags after the last record. NLP_GATE is the
processor's ``gate`` and CNG_FIT its ``fit`` after the last record. DISABLED is
set when the last pass was disabled (``CH_BYPASS`` or a tone reversal).
``CH_STATE``,
``CH_POWER`` and ``CH_L1`` of a channel that has not yet been processed since
reset read zero.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - SH write against the strobe
     - A write completed in T0-1 takes effect at that strobe, one completed in T0
       at the next.
   * - W1C write against a hardware set of the same bit
     - The bit stays set when the write's access phase is in cycle t + N of the
       event.
   * - Register read against an event
     - A read whose access phase is in cycle t + N of the event (see Event
       timing) returns the value before the event, and a read one cycle later
       returns the value after it.
   * - Snapshot against a statistics update
     - Updates happen only while the engine runs, and the strobe is accepted only
       when it is idle, so they never meet.
   * - Input beat in cycle T0
     - Written to the new capture half if the strobe is accepted.
   * - Two beats for one entry in one frame
     - The later one is kept and the overrun is counted.
   * - Slot while the output register holds an unaccepted beat
     - The new sample is dropped and counted.
   * - Reciprocal requests of the step computation and of the NLP refit in
       one cycle
     - The step computation is served. The refit request waits.
   * - ``CH_CLEAR`` against a divergence clear
     - Both set the same flag, so one clear is performed.
   * - Clear request against the pass that performs a clear
     - The flag stays set, so a second clear follows at the next adapting pass.
   * - Comfort-noise refit against a record of the same channel
     - The record uses the previous fit. The new fit is used from the channel's
       first record after the next accepted strobe.
   * - Restart of a channel against a finished refit not yet in use
     - The restart wins. The channel is fresh, and its gate stays open until
       its next successful refit.

Unit interfaces
---------------

The top level instantiates the units and the RAM wrappers and has no logic of
its own. Every signal below is synchronous to ``clk``. Channel fields are
``[4:0]`` and channel bitmaps ``[31:0]`` whatever ``NUM_CHANNELS`` is. Bits of a
bitmap at or above ``NUM_CHANNELS`` are zero.

Job bus
~~~~~~~

``mh_frame`` starts one job at a time. A job starts in cycle J, which is always
an even cycle of the engine's free-running parity bit, with a one-cycle pulse on
``job_valid``. A job starts only when ``job_credit`` is available, the channel's
scalars are ready and at least two cycles after T0. Reset makes the credit
available and marks the scalars of every channel ready, because no pass is
outstanding after reset and every channel is clear-pending, so its first pass
applies no step scalars.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Description
   * - ``job_valid``
     - frame
     - mem, filt, norm
     - One-cycle start pulse in cycle J
   * - ``job_channel``, ``job_subframe``, ``job_wideband``
     - frame
     - mem, filt, norm
     - The job's entry and mode
   * - ``job_rin``, ``job_sin``
     - frame
     - mem, filt
     - x(n) and d(n), zero when missing
   * - ``job_missing``
     - frame
     - filt
     - Rin or Sin of this sample was missing
   * - ``step_a``, ``step_b``, ``step_shift``
     - norm
     - filt
     - Scalars of the job's channel, valid in cycle J+1
   * - ``step_mode``, ``step_disable``
     - norm
     - filt
     - Pass mode and disable flag, valid in cycle J+1
   * - ``step_done``, ``step_done_channel``
     - norm
     - frame
     - One-cycle pulse when a channel's next scalars are written
   * - ``chan_restart``
     - regs
     - mem, norm, dtd, tone, nlp
     - Bitmap, one-cycle pulse in cycle T0+1 of an accepted strobe
   * - ``chan_clear``
     - regs
     - norm
     - Bitmap, one-cycle pulse in cycle T0+1 of an accepted strobe

``mh_norm`` sets the clear-pending flag of every channel in ``chan_restart`` or
``chan_clear`` and clears it when it answers a job with mode CLEAR. It also
clears, for channels in ``chan_restart``, the far-end energy, the scalars (to
zero, with s = 63) and the adapt flag.

Memory bus
~~~~~~~~~~

``mh_mem`` runs the history gap and the pass reads on its own from the job. In
cycle J it reads ``x(n-L)``, and in cycle J+1 it writes ``x(n)`` and advances
the channel's write pointer and fill count. Pair t of the pass (taps 2t and
2t+1) is read in cycle ``J + 2 + t`` for ``t = 0 .. L/2-1`` and its data is
valid in cycle ``J + 4 + t``.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Description
   * - ``mem_oldest``
     - mem
     - filt
     - Masked x(n-L), valid in cycle J+2
   * - ``mem_rd_valid``, ``mem_rd_last``
     - mem
     - filt
     - Pair data valid, and last pair of the pass
   * - ``mem_coef0``, ``mem_coef1``
     - mem
     - filt
     - Stored h of taps 2t and 2t+1
   * - ``mem_hist0``, ``mem_hist1``
     - mem
     - filt
     - Masked x(n-2t) and x(n-2t-1)
   * - ``coef_wr_valid``, ``coef_wr_channel``, ``coef_wr_pair``
     - filt
     - mem
     - Write-back of pair t (``coef_wr_pair`` is 9 bits, taps 2t and 2t+1)
   * - ``coef_wr_data0``, ``coef_wr_data1``
     - filt
     - mem
     - New h of taps 2t and 2t+1

Coefficient tap l of channel c is held in coefficient bank ``l mod 4`` at word
``c*MAX_TAPS/4 + l/4``. History ring index a is in history bank ``a mod 4`` at
word ``c*MAX_TAPS/4 + a/4``. Sample ``x(n-l)`` is at ring index
``(w - l) mod L``, where w is the index at which x(n) was written. Pair t reads
coefficient banks ``{0,1}`` when t is even and ``{2,3}`` when t is odd. The
write-back of pair t happens in cycle ``J + 2 + t + W``, where ``W`` is odd and
fixed in ``mh_filt`` (``W = 9``), so a write-back always falls on the bank pair that is not
being read. No bank sees two accesses in one cycle.

Record bus
~~~~~~~~~~

``mh_filt`` holds the result of a pass in a record register until the tail takes
it (``rec_valid`` and ``rec_ready`` high). ``rec_taken`` is high in the cycle of
that handshake. The credit of the job sequencer (one job outstanding) is
returned by ``rec_taken``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``rec_valid``, ``rec_ready``, ``rec_taken``
     - 1 each
     - Handshake
   * - ``rec_channel``, ``rec_subframe``, ``rec_wideband``
     - 5, 1, 1
     - Entry and mode of the pass
   * - ``rec_rin``, ``rec_sin``, ``rec_oldest``
     - 16 each
     - x(n), d(n), masked x(n-L)
   * - ``rec_y``, ``rec_e``, ``rec_sout``
     - 16 each
     - y(n), e(n), and Sout (d(n) when disabled, else e(n))
   * - ``rec_l1``, ``rec_weighted``, ``rec_max_abs``
     - 34, 41, 16
     - N(n), Q(n), M(n)
   * - ``rec_missing``, ``rec_mode``, ``rec_disable``
     - 1, 2, 1
     - Flags of the pass

Output write
~~~~~~~~~~~~

``mh_frame`` writes Rout of a job into its output buffer when the job starts and
Sout when ``sout_wr_valid`` arrives from ``mh_nlp`` with ``sout_wr_channel``,
``sout_wr_subframe`` and ``sout_wr_data``. Both set their entry's valid bit in
the write half.

Events and statistics
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Description
   * - ``frame_accept``
     - frame
     - High in cycle T0 of an accepted strobe
   * - ``frame_reject``
     - frame
     - High in cycle T0 of an ignored strobe
   * - ``frame_load_valid``, ``frame_load``
     - frame
     - Pulse at the first idle cycle of a frame, with the cycle count
   * - ``engine_busy``
     - frame
     - High from T0 of an accepted strobe until the engine is idle
   * - ``underrun_map``, ``underrun_valid``
     - frame
     - 64 bits, bit ``2c+s`` for a missing sample, with a pulse in the sort
       cycle
   * - ``unexpected_valid``
     - frame
     - Pulse in the sort cycle when any unexpected entry exists
   * - ``overrun_rin_valid``, ``overrun_rin_channel`` and the same for Sin
     - frame
     - Duplicate beat
   * - ``illegal_rin``, ``illegal_sin``
     - frame
     - Beat for a channel at or above NUM_CHANNELS
   * - ``drop_sout_valid``, ``drop_sout_channel`` and the same for Rout
     - frame
     - Dropped output sample
   * - ``late_sout``, ``late_rout``
     - frame
     - Late handshake
   * - ``stat_valid``, ``stat_channel``
     - norm
     - Statistics of a processed sample
   * - ``stat_power``, ``stat_l1``, ``stat_state``
     - norm
     - 32, 32 and 9 bits, the CH_POWER value, the CH_L1 value, and CH_STATE
       bits [7:0] with FINE in bit 8

``mh_regs`` provides the active configuration as ``cfg_enable``,
``cfg_wideband``, ``cfg_freeze``, ``cfg_bypass`` (bitmaps), ``cfg_mu``,
``cfg_ka``, ``cfg_delta``, ``cfg_eps`` and ``cfg_far_floor``. The detector
fields are provided as ``cfg_<register>`` buses of the register's width.

Reciprocal ports
~~~~~~~~~~~~~~~~

``mh_norm`` contains the shared reciprocal. Its own step computation has
priority. The low-priority port serves the comfort-noise refit:
``lp_recip_req`` and ``lp_recip_in`` (48 bits) request a reciprocal.
``lp_recip_ready`` is high in every cycle in which the step computation does not
use the reciprocal, and a request is taken in a cycle in which both are high.
The step computation uses the reciprocal in two single cycles of every record,
at least 16 cycles apart, so ``lp_recip_ready`` is never low in two consecutive cycles
outside reset.
``lp_recip_valid`` pulses 12 cycles after the take with ``lp_recip_mant``
(16 bits) and ``lp_recip_exp`` (6 bits), in the order the requests were taken.

Tail unit ports
~~~~~~~~~~~~~~~

Every tail unit has ``clk`` and ``rst_n``, reads the record bus signals it
needs (``rec_taken``, ``rec_channel``, ``rec_subframe``, ``rec_wideband``,
``rec_rin``, ``rec_sin``, ``rec_y``, ``rec_e``, ``rec_max_abs``,
``rec_missing``, ``rec_mode``, ``rec_disable``) and ``chan_restart``. Each
configuration bus is named ``cfg_`` and the register name in lower case, and
carries the whole 32-bit active register (``cfg_dtd_geigel``,
``cfg_dtd_ncc``, ``cfg_epc_detect``, ``cfg_epc_boost``, ``cfg_diverge``,
``cfg_fine_step``, ``cfg_fine_rise``, ``cfg_nlp_gate``, ``cfg_nlp_ramp``,
``cfg_nlp_background``, ``cfg_nlp_cng``, ``cfg_tone_coef``,
``cfg_tone_block``, ``cfg_tone_level``, ``cfg_tone_timing``,
``cfg_tone_rot_nb``, ``cfg_tone_rot_wb``, ``cfg_tone_release``,
``cfg_tone_sine``). The channel bitmaps
``cfg_nlp_enable`` and ``cfg_tone_enable`` are 32 bits. The remaining ports
are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Inputs
     - Outputs
   * - ``mh_dtd``
     - ``norm_far_valid``, ``norm_far_active``, the DTD, EPC, DIVERGE and
       FINE configuration
     - ``dtd_idle``, ``dtd_done``, ``dtd_freeze``, ``dtd_boost``,
       ``dtd_fine``, ``dtd_clear_valid``, ``dtd_clear_channel``, ``dtd_epc``,
       ``dtd_diverge``, ``dtd_stat_valid``, ``dtd_stat_channel``,
       ``dtd_stat_erle``
   * - ``mh_tone``
     - ``cfg_tone_enable`` and the TONE configuration
     - ``tone_idle``, ``tone_done``, ``tone_disable``, ``tone_nlp_off``,
       ``tone_answer``, ``tone_reversal``, ``tone_stat_valid``,
       ``tone_stat_channel``, ``tone_stat_tone``
   * - ``mh_nlp``
     - ``frame_accept``, ``norm_far_valid``, ``norm_far_active``,
       ``dtd_stat_valid``, ``dtd_stat_channel``, ``dtd_stat_erle``,
       ``dtd_freeze``, ``tone_done``, ``tone_nlp_off``, ``cfg_nlp_enable``,
       the NLP configuration, ``lp_recip_ready``, ``lp_recip_valid``,
       ``lp_recip_mant``, ``lp_recip_exp``
     - ``nlp_idle``, ``nlp_busy``, ``lp_recip_req``, ``lp_recip_in``,
       ``sout_wr_valid``, ``sout_wr_channel``, ``sout_wr_subframe``,
       ``sout_wr_data``, ``nlp_stat_valid``, ``nlp_stat_channel``,
       ``nlp_stat_state``
   * - ``mh_norm``
     - ``dtd_idle``, ``tone_idle``, ``nlp_idle``, ``dtd_done``,
       ``tone_done``, ``dtd_freeze``, ``dtd_boost``, ``dtd_fine``,
       ``dtd_clear_valid``, ``dtd_clear_channel``, ``tone_disable``,
       ``cfg_epc_boost``, ``cfg_fine_step``,
       ``lp_recip_req``, ``lp_recip_in``
     - ``norm_far_valid``, ``norm_far_active``, ``lp_recip_ready``,
       ``lp_recip_valid``, ``lp_recip_mant``, ``lp_recip_exp``
   * - ``mh_frame``
     - ``nlp_busy``, and ``sout_wr_*`` from ``mh_nlp``
     -
   * - ``mh_regs``
     - ``dtd_epc``, ``dtd_diverge``, ``dtd_stat_*``, ``tone_answer``,
       ``tone_reversal``, ``tone_stat_*``, ``nlp_stat_*``
     - every ``cfg_`` bus above

Every tail unit pulses its done and stat signals exactly once for every record
it takes, including a missing record and a record of a channel whose tone
disabler is not enabled, which change nothing else.
``dtd_stat_valid``, ``dtd_epc`` and ``dtd_diverge`` pulse in the cycle of
``dtd_done`` or earlier, and ``dtd_freeze`` already shows the record's ``dt``
in that cycle. ``dtd_done`` and ``dtd_stat_valid`` still pulse for a record
whose writes and events a restart discards, because ``mh_norm`` waits for
``dtd_done``. ``tone_answer`` and ``tone_reversal`` pulse in the cycle of
``tone_done`` or earlier.
``tone_stat_valid`` pulses in the cycle of ``tone_done`` or earlier, and
``tone_nlp_off`` and ``tone_disable`` already show the record's flags in the
cycle of ``tone_done``. ``mh_norm`` pulses ``step_done`` only after both
``dtd_done`` and ``tone_done`` of the record, so the channel's next pass sees
their flags, and it takes a divergence clear that arrives by ``dtd_done``
before it answers the channel's next job.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Description
   * - ``nlp_idle``
     - nlp
     - norm
     - High when the processor can take a record
   * - ``nlp_busy``
     - nlp
     - frame
     - High while a record or a refit is in progress (see Processor timing)
   * - ``sout_wr_valid``, ``sout_wr_channel``, ``sout_wr_subframe``,
       ``sout_wr_data``
     - nlp
     - frame
     - Sout of a record, one-cycle pulse
   * - ``nlp_stat_valid``, ``nlp_stat_channel``, ``nlp_stat_state``
     - nlp
     - regs
     - ``{fit, gate}`` of the record (2 bits), in the cycle of
       ``sout_wr_valid``

Refit engine ports
~~~~~~~~~~~~~~~~~~

``mh_nlp`` contains the refit engine ``mh_nlp_refit`` (parameter
``NUM_CHANNELS``), which has its own testbench. The engine holds ``S`` and
``B`` of every channel in its own RAM, and ``mh_nlp`` holds the ``shaped``
flags. Besides ``clk``, ``rst_n`` and the low-priority reciprocal port, it
has:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``start``
     - in
     - 1
     - Request of a refit, only while ``busy`` is low
   * - ``start_channel``
     - in
     - 5
     - Channel of the block
   * - ``start_acf``
     - in
     - 280
     - ``R[0..6]``, 40 bits each, ``R[0]`` in the low bits
   * - ``start_count``, ``start_bg``
     - in
     - 8, 43
     - ``count`` and ``bg`` of the block
   * - ``start_min_qualify``
     - in
     - 16
     - MIN_QUALIFY
   * - ``start_shaped``
     - in
     - 1
     - ``shaped`` of the channel before the refit, clear when ``seeded`` is
       set for the block
   * - ``busy``
     - out
     - 1
     - High from the cycle after ``start`` to the cycle of ``done``
   * - ``done``
     - out
     - 1
     - One-cycle pulse at the end of every refit
   * - ``done_channel``
     - out
     - 5
     - ``start_channel`` of the refit
   * - ``done_ok``
     - out
     - 1
     - The refit installs a fit (every outcome except too few samples)
   * - ``done_coef``, ``done_gain``, ``done_level``
     - out
     - 126, 24, 32
     - ``a[1..6]``, 21 bits each, ``a[1]`` in the low bits, ``g`` and ``Bf``
   * - ``done_shaped``
     - out
     - 1
     - ``shaped`` of the channel after the refit

The engine reads ``S`` and ``B`` of the channel only when ``start_shaped`` is
set, so the RAM needs no initial value. With every reciprocal request taken at
once, ``done`` comes 238 cycles after ``start`` for a fit with six orders, and
each cycle in which a request waits for ``lp_recip_ready`` adds one cycle.

RAM wrapper
~~~~~~~~~~~

``mh_ram_sp`` is the single-port RAM wrapper with parameters ``DEPTH`` and
``WIDTH`` and ports ``clk``, ``en``, ``we``, ``addr``, ``wdata`` and ``rdata``.
A read in cycle t returns data in cycle t+1. A write does not change
``rdata``. ``addr`` has ``$clog2(DEPTH)`` bits. ``DEPTH`` need not be a power of
two, and no caller presents an address at or above it. The synthesis body builds
the array from ``fakeram_256x64`` macros when it has at most 1,024 words of at
most 64 bits, and from ``fakeram7_2048x39`` macros otherwise, with an address
decode and a registered select.
