Test plan
=========

The block is checked against one transaction-level reference model, written
from the specification without reference to the RTL. The model computes every
channel's Sout, Rout, pass mode and statistics sample by sample, bit-exact. A
transaction layer around it models the frame schedule, the slot table, the
input sorting, the output registers under the sink's stalls and the register
file. The top-level scoreboard compares every Sout and Rout beat (data, TUSER
and the cycle in which TVALID rises) and every register read with these models.
Port, detector and tone events reach the register model at the cycle that the
specification gives for each of them, so every read and the ``irq`` level in
every cycle are compared exactly, in traffic as well as in quiet stretches.

Only the filter with the coefficient and history memory, the nonlinear
processor and its refit engine have a testbench of their own, because their
pipeline timing, saturation corners and refits are hard to reach from the
ports. The filter bench checks every record field against its own pass model.
The processor bench plays the other tail units and the shared reciprocal around
``mh_nlp`` and checks every Sout write and ``nlp_stat`` value against the
processor model of the reference channel. The refit bench drives
``mh_nlp_refit`` alone and keeps its own copy of every channel's smoothed
autocorrelation.

Every run starts from random initial state (Verilator ``--x-initial unique``
with ``+verilator+rand+reset+2``) with all bound checkers and assertions on.
Seeds are fixed, so every run repeats exactly.

Stimulus
--------

The plant stands in for the analog side. Each channel has a far-end source
(white noise, a speech-like source, a pulse train or silence), a hybrid modelled as a sparse
echo path with a pure delay of up to 40 ms and a short dispersive tail scaled to
an ERL of 6 to 20 dB, a near-end talker (speech-like or full-scale clipped) and
near-end noise at a set level below the far end. The far end can also send
white-noise spurts with pauses (0.15 to 0.3 s and 0.3 to 0.45 s in
``cng_level``, 0.08 to 0.16 s each on the mid set), or a 2100 Hz answer tone
whose phase reverses every 450 ms. The near-end noise is white, coloured (white
noise through the fixed filter 1/(1 - 1.1 z^-1 + 0.4 z^-2), whose normalized
lags 1 and 2 are 0.786 and 0.464) or a 1 kHz tone with a floor 40 dB below it.
The APB master writes at random cycles, including the last cycle before a
strobe and the strobe cycle. The output sinks stall at random and for long
stretches.

Parameter sets
--------------

.. list-table::
   :header-rows: 1

   * - Set
     - NUM_CHANNELS
     - MAX_TAPS
     - SLOT_FIRST
     - SLOT_PITCH
     - Strobe period
     - Used for
   * - ship
     - 32
     - 1024
     - 64
     - 720
     - 48,000
     - Timing targets, mode switches
   * - mid
     - 8
     - 64
     - 32
     - 64
     - 7,000 (1,500, 3,500 or 4,000 in the long runs)
     - Protocol, error and reset tests
   * - small
     - 2
     - 8
     - 4
     - 2
     - 2,500 (450 in ``cng_after_silence``, ``cng_after_speech``,
       ``cng_loud_speech``, ``cng_soft_speech`` and the scene tests from
       ``cng_turn_after_speech`` to ``cng_background_rise``)
     - Smallest legal size (credit and tail overrun), comfort noise after
       digital silence, after near-end speech and after a background rise
   * - erle
     - 4
     - 1024
     - 64
     - 16
     - 4,000 (3,500 in ``cng_level``)
     - Convergence and the floating-point comparison
   * - odd
     - 5
     - 64
     - 37
     - 61
     - 5,000
     - A channel count that is not a power of two

The ERLE runs use four channels, a short slot table and a strobe period fitted
to their mode mix (two narrowband and two wideband channels, with room for the
tail and a comfort-noise refit) because a second of channel time at the shipped
frame length would take too long in simulation. The channel arithmetic does not
depend on the number of channels, the slot table or the strobe period, and the
runs fail if any strobe is ignored.
The comfort-noise level runs on the same set, because the full 64 ms tail sets
how long the far end must be quiet before the background is taken. The other
processor tests run on the mid set, where the short tail converges in tens of
milliseconds and the far end counts as quiet 4 ms after it stops.
``cng_after_silence`` and ``cng_after_speech`` need about 3 s of channel time,
so they run on the small set, where the far end counts as quiet within 1 ms.
The shipped tails of 512 and 1,024 taps wait 64 ms. ``selftest`` therefore
runs the inputs of ``cng_after_speech`` and of the five scene tests
(``cng_turn_after_speech``, ``cng_soft_seed``, ``cng_syllables``,
``cng_long_speech`` and ``cng_background_rise``) on the reference model alone
at the shipped size as well. These comfort-noise tests at the small set run
with a strobe period of 450 cycles. Their three passes and a refit, which ends
within 254 cycles of its record, leave the engine idle before the next strobe
(``cng_soft_seed`` still runs without an ignored strobe or a late beat at 350
cycles), and each of them fails if any strobe is ignored.

The odd set has five channels, an odd slot offset and an odd slot pitch, so
that no channel field, bitmap or slot can rely on a power of two. TUSER channel
numbers 5 to 31 name channels that the block does not have, and their channel
words at 0x4A0 and above are unmapped. ``random_traffic`` sends a beat for such
a channel in about one frame interval in four and fails when a run carries
none. ``mode_mix`` sends beats for every one of the 27 numbers, on one stream
and on both in one cycle, and reads one word of each of these channels.

The processor bench runs with 4 channels of 16 taps (``nlp``) and with 32
channels of 8 taps (``nlpwide``), so that every frame phase from 0 to 31 closes
a block. The filter bench runs with 32 channels of 1,024 taps (``unit``) and
with 2 channels of 8 taps (``unitsmall``), and the refit bench with 32 channels
(``unitrefit``). The set ``model`` is the reference model's self-test, which
uses no RTL.

The detector and tone tests run at the mid set with two to eight channels
enabled, so that the strobe period can be cut to 1,500, 3,500 or 4,000 cycles
and a second of channel time stays within about two minutes. The tone tests use
the reset tone settings, with 10 ms blocks, and the mid tail of 4 ms. Each tone
phase ends two blocks after the last decision that its checks judge. A tone
without reversals therefore lasts 530 ms, past the last block in which a first
reversal could count (REV_MAX blocks after its first block), and a release is
awaited for 290 ms after the tone, 20 ms beyond the 27-block limit.
``dtd_fresh_delay`` runs at the erle set, because a 40 ms delay needs the full
64 ms tail.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Set
     - Checks
   * - ``selftest``
     - model
     - Reference model against vectors from an independent implementation of
       the specification's arithmetic, among them a detector trace with a TIME
       of 8 samples in which the fine flag comes and goes, and the fine-step
       rule against cases worked by hand: a rise, a flat run to TIME, a fall,
       records that are missing or not tracking, a rise of exactly RISE,
       restarts by a clearing pass, a divergence and an echo-path change, and
       ``mu_eff`` in the step scalars with ``MU_FINE`` below, equal to and
       above MU and under a raised step. The dB conversion is held under
       0.08 dB from ``10*log10(U/V)`` inside the Q8.8 range, for every pair of
       powers of two and their neighbours and for both corners of every pair
       of mantissa intervals at every MSB distance, taken at the highest MSB
       indices, where the error of all 46-bit inputs peaks. The test also
       plays the input of ``cng_after_speech`` into two model channels at the
       shipped size, a narrowband channel 0 of 512 taps and a wideband
       channel 1 of 1,024 taps, with the frames numbered from the strobe that
       enables both. It runs four cases over a background at -45 dBm0, with
       ``NLP_BACKGROUND`` at its reset value (SMOOTH 8) and speech at
       -20 dBm0, at 0x0040_0006 (SMOOTH 6) and speech at -10 dBm0, and at
       0x0040_0007 (SMOOTH 7) and speech at -25 dBm0, and a fourth over a
       background at -70 dBm0, at 0x0040_000C (SMOOTH 12) and speech at
       -10 dBm0. Each run applies the checks of ``cng_after_speech``. The
       speech is at least 20 dB above the background in every case, so each
       channel must also start the seed again after a trial run of 511
       samples narrowband and 1,023 wideband. In the first spurt after the
       speech the levels differ by +0.11, +0.17, +0.13 and +0.08 dB over 1,473
       narrowband samples and by +0.04, +0.10, +0.10 and -0.45 dB over 3,070
       wideband samples, in the order above. Over the later spurts they
       differ by -0.22, -0.37, -0.30 and -0.02 dB narrowband and by -0.24,
       -0.21, -0.23 and -0.39 dB wideband. In the same way the test plays the four runs of
       ``cng_turn_after_speech`` with the far-end turn 2 s long, and the
       three runs of ``cng_soft_seed`` with a fourth, in which the speech
       comes from 1.0 to 1.4 s over a background that Sin has carried from
       the start, with the far-end spurts at 0 to 0.2 s and 0.5 to 0.7 s. It
       then plays a random conversation at SMOOTH 8 and at SMOOTH 12. After
       the first second of ``cng_turn_after_speech``, near-end turns of
       about 1 to 3 s (bursts of 0.15 to 0.8 s of white noise, each 15 to
       35 dB above the background, with pauses of 20 to 200 ms) alternate
       with far-end turns of 1 to 2 s, each of which starts 0.1 to 0.4 s
       after the last burst. Each channel has seven far-end turns drawn from
       a fixed seed. Finally it plays the inputs of ``cng_syllables``,
       ``cng_long_speech`` and ``cng_background_rise`` with two seeds of the
       noise and the echo path, with far-end turns of 2 s (1 s after the
       background rise) and with more cases than the RTL runs. The syllables run at
       SMOOTH 8, 10 and 12, each with the turn 50 ms and 100 ms after them,
       and once more at SMOOTH 12 from 1.0 s, within the trial samples, with
       the turn 100 ms after them. The 5 s of speech, continuous and in
       bursts, are each followed by the turn after 50 ms and after 150 ms.
       The background rises by 12 dB and by 20 dB. Every far-end turn and
       spurt of these runs is judged as in ``cng_turn_after_speech``, and
       each failed judgement fails the self-test
   * - ``filt_mem``
     - unit, unitsmall
     - Pass arithmetic, modes, saturation, fill masking and memory bus timing,
       at 1,024 and 8 taps
   * - ``basic``
     - mid, ship, odd
     - Reset values of every register, then a narrowband, a wideband, a frozen
       and a bypassed channel for six frames with every beat and register read
       compared, and the totals of Sout and Rout beats and the error counters
       at the end
   * - ``random_traffic``
     - mid, odd
     - Random modes, freezes and bypasses, random and long stalls, register
       writes at random cycles and in T0-1 and T0, missing, duplicate, illegal
       and unexpected beats, commanded clears and W1C writes of the flags. Below
       32 channels a quarter of the frames carry one beat for an illegal
       channel, and the test fails when none was sent. The stalls must drop at least
       one sample
   * - ``reset_mid_traffic``
     - mid, odd
     - Reset during a pass, during a stalled output beat and from the cycle in
       which ``frame_strobe`` is high, each once, with a beat on each input and
       an APB access waiting through the reset. Both beats and the access
       complete in the first cycle after reset and a second access two cycles
       later. ``MU`` reads its reset value or the value written in that first
       cycle, ``FRAME_COUNT`` and ``CH_STATE`` read zero, and traffic resumes.
       The bound checkers hold the ports quiet during reset
   * - ``reset_in_t0``
     - mid
     - Three resets that start in T0 of a strobe that would be accepted, a
       single-cycle one whenever a write follows it and 12 to 30 cycles
       otherwise. Quiet ports during reset, an access on every port in the
       first cycle after it, and ``FRAME_COUNT``, ``IRQ_STATUS`` and
       ``STROBE_ERR_COUNT`` read zero after it, so the strobe of that T0 leaves
       no trace. Every beat and read of the three frames after each reset is
       held to the model
   * - ``reset_after_faults``
     - mid
     - Every port event before a reset: missing, duplicate, illegal and
       unexpected beats, an ignored strobe, and drops and late handshakes on
       both streams, each counter and flag read non-zero. Then a one-cycle
       reset in the cycle after a slot examination that drops a sample,
       with an overrun and an illegal beat in the cycle before it, so that
       all three counts would change at the end of the reset cycle. In that
       cycle a Sout beat is held with both sinks ready, a beat waits on each
       input, a read of ``PROTOCOL_COUNT`` is in its access phase and
       ``frame_strobe`` is high. The beats and the read complete in the first
       cycle after reset, the read returns zero, no T0 follows the pulse, and
       every counter, flag, ``IRQ_STATUS`` bit, ``CH_STATE``, ``CH_POWER`` and
       ``CH_L1`` reads zero, the events in flight included. A second reset is
       followed in its first cycle by a strobe pulse, a beat on each input
       and a ``CH_ENABLE`` write. The strobe is accepted with that write, and
       the two beats leave as the channel's Rout and as the Sin of its Sout
       two strobes later, with no underrun
   * - ``stall_slot_edges``
     - mid
     - A stalled beat taken in the cycle before the next slot, so that the
       next beat loads there and ``tvalid`` stays high, and a stall one cycle
       longer, which drops the next sample. Both streams stalled over one
       slot, which counts two drops for its channel and sets its
       ``DROP_FLAGS`` bit and ``IRQ_STATUS.DROP``, a stall in the cycle before
       a slot with the output register empty, which changes nothing, and one
       in the slot cycle, which is late only. The handshake cycle of each
       beat and the late and per-channel drop counts of every case are exact
   * - ``input_burst``
     - mid
     - Beats on both inputs in every cycle of a burst: every expected entry
       back to back, in order and reversed, one unbroken burst from six cycles
       before T0 to five after it, which splits between the capture halves
       with no overrun or underrun, and one across T0 of an ignored strobe. An
       entry repeated on both streams in three consecutive cycles counts six
       overruns and its last repeat leaves, and illegal beats on both streams
       in four consecutive cycles count eight protocol errors. Every beat is
       taken in the cycle in which it is offered, and every sample leaves
   * - ``strobe_edge_beats``
     - mid
     - Beats of one entry in T0-1 and in T0 of an accepted strobe, which go to
       different capture halves and count no overrun, and two Sin beats of one
       entry in T0 and T0 + 1, which count one overrun and of which the later
       is kept. Each beat is found in the output of its own frame
   * - ``enable_disable``
     - mid
     - A late enable, a wideband channel enabled by writes in mid-frame, a
       disable and a later enable again, and a wideband channel turned
       narrowband, with writes in mid-frame, in T0-1 and in T0. Every frame
       sends exactly the beats of its configuration, with no missing sample or
       protocol error
   * - ``port_errors``
     - mid
     - Exact counters, flags and interrupts for missing, duplicate, illegal and
       unexpected beats, the later duplicate kept, W1C of some bits and of
       none, ``irq`` against ``IRQ_ENABLE``, and a W1C in the cycle of a set
       (lost) and one cycle later (wins)
   * - ``event_timing``
     - mid
     - Each counter, channel flag and ``IRQ_STATUS`` bit read in pairs around
       its update, once in the cycles before and after it (the reads must
       differ) and once two cycles before and in the cycle of it (they must
       agree), for accepted and ignored strobes, illegal channels, duplicate
       beats, missing samples, unexpected entries, drops and late Sout and Rout
       handshakes. Detector settings that declare EPC and divergence on random
       traffic, and 2-sample tone blocks on channels whose ``CH_TONE_ENABLE``
       bit toggles, then post detector and tone events at every strobe, and
       ``EPC_COUNT``, ``DIVERGE_COUNT`` and the four detector bits of
       ``IRQ_STATUS`` are each read around their update at the end of T0 until
       every one has been read with both pairs at a strobe that posts its
       event. The tone filters are tuned to 1 kHz, so every field of
       ``TONE_COEF``, ``TONE_SINE``, ``TONE_ROT_NB`` and ``TONE_ROT_WB``
       differs from its reset value, and a narrowband channel keeps its tone
       disabler on for seven rounds in eight beside the three wideband ones.
       A design that kept the reset tuning would raise other tone events and
       disable other passes than the model
   * - ``strobe_errors``
     - mid
     - Two early strobes ignored, counted and flagged, a Sin beat in T0 of an
       ignored strobe kept, the acceptance boundary (a strobe whose T0 is the
       last slot cycle is ignored, one a cycle later is accepted), and a
       missing strobe, which stalls the schedule and makes every beat of the
       longer capture frame an overrun
   * - ``long_stall``
     - mid
     - Stalls over three slots, over the whole slot table on both streams,
       across a strobe and for one cycle in a slot, then random stalls. Late
       and drop counts are exact for each stall, every processed sample is
       delivered or counted as dropped, and no slot moves
   * - ``small_wideband``
     - small
     - Both channels wideband at the smallest size for 300 frames with
       stretches of random stalls. The run must not deadlock, ``FRAME_LOAD``
       stays within the frame, and every Sout sample is delivered or dropped
   * - ``busy_strobe``
     - small
     - A strobe after the last slot but while the engine is busy is ignored,
       and one after the engine is idle is accepted, with
       ``STATUS.ENGINE_BUSY`` read before each of them
   * - ``register_map``
     - mid
     - The register header against the register tables of the
       specification, which the test carries. A small C++ file includes the
       header and hands its addresses, reset values, fields and constants to
       the test, so every register and channel word must sit at its address
       with its reset value and fields, and no field may be missing on either
       side. Every word of the APB space is read after reset: listed words
       give their reset values, and every other word gives ``PSLVERR`` and
       zero. After four frames of traffic with faults, with the strobes
       stopped, every unlisted word is written with all ones and with zero and
       every read-only word with all ones. The unlisted writes end with
       ``PSLVERR`` and the read-only ones without it, and no listed word reads
       differently afterwards. Every shadowed register written with all ones
       reads exactly its defined bits, and zero after a write of zero.
       ``CH_CLEAR`` gathers requests and keeps them through a zero write,
       ``IRQ_ENABLE`` keeps its eleven bits, and every W1C register keeps its
       bits on a zero write and clears exactly the bits written as one. Writes
       to RW, W1C, read-only and unlisted words leave ``STATUS.PENDING`` clear
   * - ``status_timing``
     - mid
     - Writes of ``MU``, ``CH_FREEZE`` and ``CH_CLEAR`` before a strobe that
       is ignored while the engine is busy. ``STATUS.PENDING`` stays set and
       ``CH_CLEAR`` still reads the request after the ignored strobe, the
       passes after it are held to the model with the old configuration, and
       the next accepted strobe clears PENDING and takes the request.
       PENDING reads zero in T0 + 1 after a write in T0-1, and stays set
       until the next strobe after a write in T0. ``STATUS`` is polled every
       other cycle from T0 and from T0 + 1 for two channel mixes, which places
       the first idle cycle at exactly T0 + ``FRAME_LOAD``. With the mixes
       alternating, so that ``FRAME_LOAD`` changes in every frame,
       ``ENGINE_BUSY`` reads one in T0 + ``FRAME_LOAD`` - 1 and zero in
       T0 + ``FRAME_LOAD``, ``FRAME_LOAD`` reads the old load in
       T0 + ``FRAME_LOAD`` and the new one a cycle later, and ``CH_POWER``
       keeps its snapshot through T0 and reads the new one in T0 + 1
   * - ``counter_wrap``
     - mid
     - Both streams send a beat for one entry in each of 32,800 cycles before
       the first strobe, so ``CH_OVERRUN_COUNT`` passes 65,535. It reads
       0xFFFE and then 0x0002 across the wrap, with no saturation, and a W1C
       of ``OVERRUN_FLAGS`` loses against the overruns of the same cycles. The
       last beat of the entry is the one processed at the first strobe. The
       other counters are too wide, or count too few events per frame, to
       wrap in a simulation
   * - ``detector_posting``
     - mid
     - The detector and tone settings of ``event_timing`` raise EPC,
       divergence, ANSWER and REVERSAL events on random traffic. Each of the
       four ``IRQ_STATUS`` bits meets a W1C in T0 of the strobe that posts it,
       which leaves the bit set, and one in T0 + 1, which clears it. Events
       posted at a strobe that restarts and clears every channel still raise
       ``EPC_COUNT`` and ``DIVERGE_COUNT`` by the events of the frame. An
       ignored strobe between a frame's events and their posting moves no
       count or bit, and the next accepted strobe posts them all. A reset with
       events waiting leaves both counts and the detector bits at zero after
       the first strobe since reset
   * - ``mode_switch_all``
     - ship
     - All 32 channels switch to wideband and back to narrowband at one strobe,
       each time with the write in T0-1, and to wideband again with the write
       in T0, which takes effect a strobe later with one swap of unexpected
       entries. No sample is missing after a switch
   * - ``mode_mix``
     - odd
     - Narrowband and wideband channels side by side with the processor on,
       and six writes of ``CH_WIDEBAND`` in T0-1, each of which moves channels
       both ways at one strobe and sets bits above the channel count, which
       must read as zero. Every beat's data, TUSER and slot is held to the
       model, every frame sends exactly the beats of its mode mix, and no
       switch leaves an underrun. ``PROTOCOL_COUNT`` equals the beats sent
       for illegal channels
   * - ``frame_load_wb``
     - ship
     - ``FRAME_LOAD`` of 32 wideband channels in four frames against the
       36,000-cycle target
   * - ``slot_2000``
     - ship
     - Slot variation over 2,000 frames of mixed traffic: missing and
       duplicate beats on both streams, unexpected entries, beats in T0-1 and
       T0, enable, mode, freeze, bypass, clear, ``CH_NLP_ENABLE`` and
       ``CH_TONE_ENABLE`` of random channels, random reads and writes including
       T0-1 and T0, writes of the detector, NLP and tone registers within
       working ranges, random and long output stalls. A random ``FAR_FLOOR``
       write is never zero, because a zero floor counts silence as far-end talk
       on every channel. ``FINE_STEP`` takes a ``MU_FINE`` of 0x0C00 to 0x3000
       and a TIME of 512 to 2,048, and ``FINE_RISE`` a RISE of 0.25 to 1.5 dB.
       The tone registers that tune the filters to 2100 Hz are written with
       their reset values, because the tone channels need that tuning, and
       ``event_timing`` covers other values. At 32 channels every TUSER channel
       number is legal, so this run has no illegal beats. The test fails when
       a writable register of the map was never written, and it prints the
       number of writes of each. Eleven channels keep their mode and carry
       near-end speech over far-end speech (three), an answer tone reversing every 100
       ms with the reversal window of ``TONE_TIMING`` near 8 to 12 blocks
       (three, one of them after far-end spurts that start with a 90 ms pause),
       or a far end that is silent for 100 to 125 ms and then carries the
       speech-like talker, over a white or coloured background (five). All
       eleven run with ``CH_NLP_ENABLE``, and the five and the spurt channel
       are followed as processor channels. The summary gives the frames with
       double talk, the tone disables of the NLP and of the canceller, and the
       samples with the gate closed and a fit in use, all from the model. For
       each processor channel it gives the samples with the gate closed and
       with comfort noise in Sout. The test fails when a processor channel goes
       1,600 frames (200 ms) without a restart, clear, divergence, bypass or
       processor disable and never closes its gate in that time, and when no
       processor channel has such a stretch. It also fails when the run lacks
       double talk on a near-talker channel, a tone disable of the NLP or of
       the canceller, comfort noise alone in Sout, a long stall, a dropped
       sample or a late handshake. As in every run at the shipped size, the
       testbench reads ``STATUS`` no earlier than T0 + 36,000 of every
       accepted frame and ``FRAME_LOAD`` after it, and fails when the engine
       is still busy or the frame's load is above the 36,000-cycle target. The
       progress lines and the summary give the largest ``FRAME_LOAD`` seen
   * - ``erle``
     - erle
     - Two narrowband and two wideband channels at ERL 6 and 20 dB, with pure
       delays of 10 to 40 ms and near-end noise 50 dB below the far end, for
       1.2 s of white noise at -15 dBFS. With a full-scale sine taken as
       +3.14 dBm0 this is -11.86 dBm0. Every 10 ms window from 1 s on must
       reach the 30 dB target. The run writes one sample dump per channel for
       ``ipnlms_float``. Each dump line carries the sample's pass mode and
       ``mu_eff``, because when and how fast the channel adapts is a detector
       decision and not filter arithmetic
   * - ``erle_low``
     - erle
     - The ``erle`` measurement at the low end of the far-end range, -25 dBm0
       (-28.14 dBFS). Channels 0 and 2 are narrowband and 1 and 3 wideband,
       with pure delays of 40, 10, 25 and 40 ms and ERLs of 6, 20, 12 and 15
       dB, and near-end noise 50 dB below the far end, for 1.3 s of white
       noise. Every 10 ms window from 1 s on must reach 30 dB, and
       ``ipnlms_float_low`` checks the dumps
   * - ``pulse_far_end``
     - erle
     - Pulse trains on a single tap of 0.5 at delays of 5 to 38 ms, at MU 0.5
       for 0.5 s, a far end on which E(n)/L normalization diverges. Every 10 ms
       window of the last 100 ms must reach 20 dB ERLE, and no window after the
       first 50 ms may have a residual more than 6 dB above the echo
   * - ``clipped_near_silent_far``
     - mid
     - Full-scale clipped Sin under far-end silence on two narrowband and two
       wideband channels that have converged to 20 dB ERLE. ``FAR_ACTIVE``
       drops within 34 frames, ``CH_STATE`` reads HOLD at the end, ``CH_L1``
       keeps its value from the end of the far end, and every Sout beat is held
       to the model
   * - ``clear_while_frozen``
     - mid
     - A narrowband and a wideband channel beside one that keeps adapting.
       ``CH_L1`` holds over 160 frozen and 160 bypassed frames, a ``CH_CLEAR``
       while frozen and one written with a bypass are held (HOLD_ZERO,
       CLEAR_PENDING and a zero ``CH_L1``), the first pass after the release
       clears, and both channels reconverge to 20 dB ERLE
   * - ``clear_in_double_talk``
     - mid
     - ``CH_CLEAR`` taken while confirmed double talk holds a narrowband and a
       wideband channel, with at least 100 samples of hangover still to come.
       Every pass until the double talk ends is HOLD_ZERO and follows a frozen
       sample, and the channel reads HOLD_ZERO with CLEAR_PENDING, a zero
       ``CH_L1`` and an unchanged ``CH_ERLE`` in every frame of that stretch,
       with no EPC or divergence and no tap of the model changed. The first
       pass that is neither disabled nor frozen is the CLEAR pass, the next
       one adapts and ``CLEAR_PENDING`` then reads zero. A tap write in the
       held stretch changes nothing at the ports, because the CLEAR pass
       overwrites every tap, so the tap-write invariant checker is what
       catches it
   * - ``clear_against_diverge``
     - mid
     - ``CH_CLEAR`` written in a frame whose last record of the channel
       declares divergence, on a narrowband and a wideband channel, once
       adapting and once with ``CH_FREEZE`` set in the same frame and cleared
       three frames later. ``DIVERGE`` is 0x000A_7FFF, so the tenth tracking
       sample after every clear declares divergence and the channel never
       trains. ``DIVERGE_COUNT`` rises by the frame's divergences, ``CH_CLEAR``
       reads zero after the strobe, held passes read HOLD_ZERO with
       CLEAR_PENDING and a zero ``CH_L1``, and exactly one clearing pass
       follows, read back as CLEAR (narrowband) or ADAPT (wideband) without
       CLEAR_PENDING and then ADAPT
   * - ``meet_channel``
     - mid
     - Requests that meet: a restart at the strobe that would install a new
       fit, a restart of a channel that plays a fit, ``CH_CLEAR`` at the strobe
       after a divergence, ``CH_CLEAR`` written again in T0, ``CH_CLEAR`` with
       a restart at the strobe whose frame closes the channel's block, three
       protocol errors at the end of one cycle, and a W1C of ``UNDERRUN_FLAGS``
       in the cycle of its set. Every beat and register read is held to the
       model
   * - ``dtd_double_talk``
     - mid
     - Near-end speech over far-end speech on a narrowband and a wideband
       channel: every pass after a double-talk sample is held, every run lasts
       at least the hangover, ``CH_L1`` holds across held passes,
       ``CH_STATE.DOUBLE_TALK`` reads one in more than a fifth of the frames of
       near-end speech, at most 1% double-talk samples in single talk and on a
       channel without a near talker, and ERLE at least 10 dB once the double
       talk ends. A further channel without a near talker follows a talking
       channel in record order and has an ERL of 6 dB, so its echo alone trips
       the Geigel test and its NCC decisions are held to the model. It is
       exempt from the single-talk limit
   * - ``dtd_echo_jump``
     - mid
     - Echo-path jump during confirmed double talk: no coefficient written
       while held, no EPC or divergence on a double-talk sample, and 20 dB ERLE
       again after the double talk ends (time printed)
   * - ``dtd_epc``
     - mid
     - Echo-path jump without double talk at MU 1/32, first with ``MU_EPC``
       equal to MU, then with the reset ``EPC_BOOST``: EPC declared, the raised
       step used, and 20 dB ERLE reached sooner with it (both times printed).
       Each trial ends once both channels are back at 20 dB, or 400 ms after
       the jump
   * - ``dtd_diverge``
     - mid
     - Path inverted at half gain under a zero step: divergence declared, the
       clear held while ``CH_FREEZE`` is set and performed by the first active
       pass, ``DIVERGE_COUNT`` and ``IRQ_STATUS.DIVERGE``, reconvergence
   * - ``dtd_fine``
     - mid
     - Narrowband and wideband channels converging at the reset settings, with
       near-end noise 30 dB below the far end so that the detector ERLE levels
       off near 20 dB: ``CH_STATE.FINE`` read at the end of every frame until
       it reads one on both, and every sample's ``mu_eff`` follows the
       raised-step and fine flags of the sample before (MU,
       ``min(MU, MU_FINE)`` or ``max(MU, MU_EPC)``). On the wideband channel a
       ``CH_CLEAR`` drops the flag, which returns no sooner than TIME samples
       later. ``MU_FINE`` above MU keeps the flag and the step at MU. An
       echo-path jump on the wideband channel declares EPC, which drops the
       flag and raises the step, and the flag returns no sooner than TIME
       samples after the declaration. With a TIME of 16 a second jump brings
       the flag back while the raised step runs, ``CH_STATE`` reads EPC and
       FINE together and the raised step is used
   * - ``dtd_fine_config``
     - mid
     - A narrowband channel stops tracking once ``FAR_FLOOR`` is raised to
       0xFFFF_FFFF, and a register write then lets the fine flag rise on a
       HOLD record. With TRACK 2 and a TIME of 1,000 the channel is trained
       until settle reaches 4 and flat 6, and TIME is then lowered to 1. After
       a clear it is trained with TRACK 6 and TIME 0 until settle reaches 10,
       and TRACK is then lowered to 2. The model must raise the flag on the
       first record that uses the new value, ``CH_STATE.FINE`` is read in
       every frame against the model, and the detector checker must accept
       both rises
   * - ``dtd_clipped_silent_far``
     - mid
     - Full-scale clipped Sin under far-end silence at ERL 6 to 12 dB, on
       channels trained from enable to 20 dB ERLE before the clipping: held
       passes, ``CH_L1`` and ``CH_ERLE`` unchanged, no double talk, EPC or
       divergence, Sout = Sin once the echo has left, and 20 dB ERLE over the
       last 50 ms of the 100 ms after the far end returns. The length of the
       false double talk in the first far-end burst after the clipping is
       printed from the model
   * - ``dtd_fresh_delay``
     - erle
     - Channels enabled ahead of a 40 ms echo at ERL 6 dB, narrowband and
       wideband, with near-end noise 50 dB and 30 dB below the far end and the
       detector at its reset settings: every 10 ms window from 1 s on at least
       30 dB ERLE (printed per window), with the detector ERLE before the echo
       arrives and the double talk of the first second printed from the model
   * - ``dtd_sin_gap``
     - mid
     - Sin beats stop for 300 ms on converged channels while Rin goes on: every
       sample missing, every pass after one held, no clear, EPC or divergence,
       and ERLE back above 20 dB in the second 10 ms after Sin returns
   * - ``tone_detect``
     - mid
     - Answer tone at -12 dBm0 on Rin (narrowband) and Sin (wideband): 2100 Hz
       and 2110 Hz with reversals every 450 ms in the middle of a block, so
       that the bridged test finds them, 2120 Hz with one reversal at a block
       edge 445 ms in, found by the consecutive-block test, and 2080 Hz without
       reversals. ANSWER within 80 ms, REVERSAL within 30 ms of the first
       reversal and never without one, passes disabled with Sout = Sin,
       release 25 to 27 blocks after the tone. ``CH_TONE`` of every tone
       channel is read every 10 ms against the model, so an ANSWER or
       release of the block one block away from the model's fails
   * - ``tone_reject``
     - mid
     - No ANSWER for tones 150 Hz off frequency (narrowband and wideband), 7 dB
       under the level threshold or 25 ms long, and no REVERSAL for reversals
       every 300 ms or 600 ms, with ``CH_TONE`` read once per 10 ms block
   * - ``tone_release``
     - mid
     - Reversals at block edges on Sin (narrowband) and Rin (wideband), release
       timing, ``CH_TONE_ENABLE`` cleared under a reversal releases at its
       strobe, and a ``CH_CLEAR`` during the disable stays pending, writes no
       tap and is performed by the first active pass after the release
   * - ``tone_threshold``
     - mid
     - 2100 Hz tone on Rin at -33 dBm0, the level threshold, for 120 ms on
       eight narrowband channels that enter their 10 ms blocks at eight
       consecutive phases: ``CH_TONE.ANSWER`` read 100 ms into the tone and
       after it as the model decides, no REVERSAL, and release within 290 ms
       of the tone end
   * - ``dtd_boundary``
     - mid
     - A step of zero keeps y at zero, so with TRAINED and TRACK at zero every
       Geigel hit on a tracked channel is confirmed. Hits at ``|d|`` = M/2
       exactly (THETA 0.5) and one step below it, of both signs, with d and x
       at -32768 so that ``|d|`` and M are 2^15, and a full-scale far-end sample
       that is in M at the last tap of the window and out of it one sample
       later. HANGOVER of 3, 0, 1 and 65,535, with a hit in the last
       hangover sample and one right after a run, and a far end that falls
       silent under the hangover. ``FAR_FLOOR`` equals E >> lg of one channel
       and is one above that of another, and a channel turns wideband and
       back. ``CH_STATE`` of six channels is read in every frame, and the runs
       of DOUBLE_TALK and of a cleared FAR_ACTIVE must have exactly the
       lengths that the specification gives (31 frames after each switch).
       ``CH_POWER`` reads E >> lg of a full window, 2^30 at full scale
   * - ``tone_boundary``
     - mid
     - Four settings, each from fresh tone channels. Block patterns on which
       G, 8G and E fall exactly on ABS, REL and the signal floor, with the
       narrowband filter at fs/4 (c = 0) and 4-sample blocks, then ABS and REL
       one above them. A full-scale DC block on the wideband filter (c =
       0x7FFF, 128 samples) saturates both states, so G = 2^46 and 8G =
       REL*N*E exactly at ABS 32,768 and REL 32 on the negative rail, while
       the positive rail falls short of ABS. A flip in every block with
       reversal windows of 1 to 1, 2 to 255 and 0 to 0, a rotation that makes
       the flip product exactly zero, MIN_BLOCKS 0, a block length of 1 and
       TONE_RELEASE 0. ``CH_TONE`` of eight channels is read in every frame,
       and the channels that show ANSWER and REVERSAL, and ANSWER at the end
       of each setting, must be those that the specification gives
   * - ``nlp``
     - nlp, nlpwide
     - Every Sout write, its ``nlp_stat`` value and timing against the
       processor model, with the far-end, detector and tone results at random
       delays within their budgets, the reciprocal stalled at random, gating,
       ramps, fades, missing samples, restarts, resets inside a record or
       refit, and refits that fit, fall back to a flat filter or are skipped.
       Blocks are folded into a channel's average, start a new one after a
       restart, and a silent block after a white background on a restarted
       channel is refit from the average. That background lasts past the
       settling samples of the restart. Sout within 180 cycles of
       ``rec_taken``, ``nlp_idle`` again within 200, and ``nlp_busy`` high
       from the cycle after ``rec_taken`` and low within 200 cycles of the
       last record. While the step computation
       holds the reciprocal for two single cycles per record, a refit with no
       record after it ends within 254 cycles of its closing record, and within
       1,000 under random reciprocal stalls. It also writes every refit with
       the averages ``S`` and ``B`` before and after it for ``cng_check``.
       The port timing table of the specification is checked in every cycle.
       Sout comes exactly ``max(43, f + 27, t_d + 10, t_t + 10)`` cycles after
       ``rec_taken``. ``nlp_idle`` is low from the cycle after ``rec_taken``
       until 12 cycles after Sout and in the 4 cycles after a strobe that
       stores a held fit, and high in every other cycle. ``nlp_busy`` is high
       until 11 cycles after Sout and, for a sixth-order refit, until 248
       cycles after ``rec_taken`` plus one for every cycle in which a
       reciprocal request waited, and low otherwise unless a shorter refit may
       still run. Each of the three
       results comes in the cycle of ``rec_taken`` in about one record in
       seven, and ``dtd_freeze`` and ``tone_nlp_off`` carry random bits except
       for the record's own bit in the cycle of its pulse. At a channel's
       129th far-quiet sample after a restart, the first to which the
       bound applies, e(n) is about 30 times the background's rms, so the
       sample sets ``held``. One
       phase runs with FADE, ATTACK and RELEASE at zero, and sets MIN_QUALIFY
       at each strobe to the count of the block that the frame will close or
       one above it.

       On every record of every phase the bench works out the background
       fields from the model's fields before the record (zero after a
       restart) by its own reading of the pseudo-code. ``ps``, ``quiet``,
       ``held``, the qualifying decision, ``bg``, ``base``, ``away``,
       ``taken``, ``fall``, ``span``, ``low``, ``stale``, ``seen`` and
       ``seeded`` must all equal the model's. The run fails unless some
       record reaches each case that decides a rule: a sample above
       ``8*bg``, one above the bound of the fit alone, that bound waived in
       the settling samples and with no fit, a held sample more than 3 dB
       above ``bg`` and a release within 3 dB, a far-quiet sample that does
       not qualify, a trial sample after the settling samples whose shift is
       below SMOOTH, a sample between 3 and 9 dB below the level of the run at
       ``seen`` 16,382 and at 16,383, ``seen`` held at 16,383, a seed from
       ``stale`` at 16,383 narrowband and wideband, ``stale`` held by
       far-end activity and by a missing sample, a seed from a trial run and
       from a run 9 dB down, and a seed from a run of 511 narrowband and of
       1,023 wideband. The excursion cases are required as well: a far-quiet
       sample with no excursion while ``base`` is 0, a sample more than 3 dB
       below ``bg`` that leaves ``base`` alone, an excursion started by ``ps``
       above twice ``base``, a sample below the run threshold that is left
       out of the run during an excursion, an excursion that ends before 31
       blocks with ``bg`` above ``base`` and one that ends after 31 blocks
       with ``bg`` set back to ``base``, a block closed during an excursion
       with no qualifying or held sample, a seed from ``stale`` that keeps
       the excursion, a fall of ``bg`` to ``base``, a qualifying sample above
       ``bg`` that leaves ``bg`` alone during a fall, a fall that ends after
       ``run`` far-quiet samples with ``ps`` within 9 dB of ``bg``, and one
       that ends with ``ps`` more than 9 dB above ``bg`` and starts the seed
       again.

       The last phase restarts four channels, two narrowband and two
       wideband, with a fast attack and the other units' results within 30
       cycles, and runs until each channel has done its part, within 40,000
       frames. A channel that has done its part gets no more records. The
       first narrowband channel takes near-end speech 40 dB or
       more above its white background into a seed, and then gated far-end
       talk and the background alone, in five parts:

       * At the reset settings, a run held by up to 40 samples of far-end
         activity and one to six missing samples and then held at 510 with
         missing samples until the record that closes the channel's block, a
         run broken by a burst 10 dB above the speech, then one that starts
         the seed and is followed by missing samples until the record that
         closes the block, so that the close lands on the first seed sample,
         and a run broken by a restart. The speech then goes on until a fit
         of it is in effect.
       * With MIN_QUALIFY at 65535, a restart into speech. No fit may be in
         effect after it, every speech sample after the seed must qualify,
         and the run after the speech is below ``bg`` alone.
       * With SMOOTH at 12, a restart on the background alone until a fit of
         it is in effect.
       * With MIN_QUALIFY at 65535, so that this fit stays, silence until a
         seed starts and speech in that seed. The speech must qualify in the
         settling samples and must not after them, and the run after it is
         below ``bg`` alone with the nonzero ``Bf`` of the background.
       * With SMOOTH at 0, where ``bg`` follows ``ps`` exactly, a restart
         into speech, far-end talk of 1 to 20 samples and a run below
         ``Bf << 11`` alone.

       The second narrowband channel and the first wideband channel put a
       sample 40 times the background's rms on the first far-quiet sample after
       the settling samples once ``base`` is set, and raise the background by
       20 dB. That sample must start an excursion. No sample may qualify and
       ``bg`` must not move until the seed starts, which must be on exactly the
       far-quiet sample that the bench counts as the 16,383rd since the one
       that set ``held``, in both modes. Far-end activity of 5 to 40 samples
       and one to six missing samples are laid over each count. Once the
       settling samples of that seed are over and 150 to 300 more frames have
       passed, the background is lowered to 4 dB above its level before the
       excursion, which must make ``bg`` fall back to ``base``. The background
       then rises to 18 dB above that level while the fall lasts, so the end of
       the fall must start the seed again with ``away`` and ``taken`` still
       set. After the settling samples of this seed and another 150 to 300
       frames, the background is lowered to 4 dB above the old level once more.
       ``bg`` must fall back to ``base`` again, and this fall must end after
       ``run`` far-quiet samples with the excursion still in progress and no
       seed start.

       The second wideband channel stays on its background until ``seen`` is
       within 150 of 16,383 and then falls by 7 dB. Its last trial
       sample must count in the run and its first later sample must not, and
       both must be between 3 and 9 dB down. Every far-quiet sample of the fall
       must count in the run exactly when ``ps`` is more than 3 dB (trial
       samples) or 9 dB (later samples) below the level. ``seen`` must then
       stay at 16,383 for 300 frames. The background falls by another 30 dB,
       and the run 9 dB down must start the seed with ``seen`` at 16,383. After
       the settling samples the channel takes four bursts 20 dB above the
       background with pauses of 170 to 260 frames. Once SMOOTH is 8 or more,
       the background then rises by 6 dB, which must start an excursion with
       no held sample. Far-end talk of 200 to 300 frames follows, so that a
       block closes during the excursion with no qualifying or held sample.
       The background stays up until 160 frames after 31 blocks have counted,
       or for at most 4,000 frames, and then falls by 9 dB, to 3 dB below its
       level before the rise. The sample that ends the excursion must set
       ``bg`` back to ``base``.

       On all four channels a held run must start on a sample above one of
       the two bounds, taken on ``bg`` after any fall or return to ``base`` in
       the same record. No sample may then qualify, and ``bg`` must not move
       until ``ps`` is within 3 dB of the ``bg`` at the start of the run or a
       fall ends it. A fall or return to ``base`` during the run sets the
       ``bg`` that the run is held against. The sample that releases a held
       run must qualify.

       The bench sorts every run sample by whether its run value was below
       ``bg``, below ``Bf << 11`` or both, and a run whose samples were not
       all of one kind counts as mixed. The run fails unless a run below
       ``bg`` alone, one below ``Bf << 11`` alone and a mixed one started a
       seed, as did a run below ``bg`` alone with a nonzero ``Bf`` in effect
       and one with no fit, a run through far-end activity and one through a
       missing sample. It also needs a run broken by speech, a restart inside
       a run, a block closed on each of the two aimed samples, a held run
       released within 3 dB and one ended by a seed, both stale runs with
       their far-end activity and missing samples, both falls and the seed
       start between them on each stale channel, and the return to ``base``
       on the second wideband channel. With seed 1 at ``nlp`` the phase takes
       21,407 frames. The run also fails unless it has gate decisions with
       ERL + ERLE exactly at THRESHOLD and one below it, and
       beyond the 16-bit range, on records that would otherwise gate, each
       weight moving in one sample with a zero step, blocks closed with their
       count at MIN_QUALIFY and one below it, and a restart at the strobe that
       stores the channel's held fit. The bench fails when ``+TEST`` is
       missing or names another test.
   * - ``refit``
     - unitrefit
     - Every refit of ``mh_nlp_refit`` against the bench's own reading of the
       refit pseudo-code on 32 channels: ``a[1..6]``, ``g``, ``done_ok``,
       ``done_shaped`` and the number of reciprocal requests, with the
       bench's own copy of ``S`` and ``B`` of every channel. ``done_level``
       must equal the bench's ``B >> 11`` on every refit that installs a fit,
       and the run fails unless it was checked, was nonzero and reached
       2^31. Blocks are white,
       coloured, resonant, sinusoidal or constant signals with and without
       qualifying gaps, arbitrary lag sets, lags that put ``kq`` on both sides
       of the guard, and R[0] = 0 on an empty and on a filled average, with
       averages restarted at random, five reciprocal ready policies and resets
       inside a refit. A sixth-order fit is done exactly 238 cycles after
       ``start`` plus one cycle for every cycle in which a request waits, and
       no other refit takes longer. Fits on averages of whole signal blocks are
       held to a floating-point Levinson-Durbin (prediction error power within
       1%, each coefficient within 0.05, ``g`` within 1%)
   * - ``cng_check``
     - Python
     - Every refit of the ``nlp`` runs repeated bit-exactly in Python,
       including the smoothed autocorrelation and level, which must carry over
       from the channel's previous refit unless a restart cleared them. A
       floating-point average of the same blocks, scaled by the same powers of
       two, stays within 9 units of the fixed one, and a floating-point
       Levinson-Durbin on it agrees with the fit (each coefficient within 0.005
       and the prediction error power within 0.1 dB when it is at least 1/16 of
       R[0]). Every accepted filter is stable, and the comfort-noise power of
       the fit is within 0.5 dB of ``B/4096`` when ``g`` is 64 or more and the
       floating-point prediction error power is at least 1/16 of R[0]
   * - ``ipnlms_float``
     - Python
     - The floating-point IPNLMS in NumPy and SciPy on the four sample dumps
       of ``erle``. It normalizes by the true x'Gx + delta of Step scalars in
       double precision. It adapts on exactly the passes whose dumped mode is
       ADAPT, with the ``mu_eff`` dumped for the sample before, zeroes its
       coefficients on a CLEAR pass and takes the estimate as zero on
       HOLD_ZERO. The dumped modes and steps come from the reference model,
       which the scoreboard holds to every Sout beat of the block. The update
       uses the unrounded float error. For the measurement the estimate is
       rounded half up to a whole sample and saturated, as the block forms
       the e(n) that Sout carries. Both ERLEs leave out the plant's near-end
       noise and must agree within 1 dB in every 10 ms window. A window in
       which no echo has reached Sin yet has no ERLE and is not compared.
       Windows whose floating-point residual echo is below two squared sample
       units per sample are compared as well, although the Performance section
       leaves them out. The check fails when it finds fewer than four dumps
   * - ``ipnlms_float_low``
     - Python
     - The same check on the four sample dumps of ``erle_low``
   * - ``cng_level``
     - erle
     - Comfort-noise level target at ERL 6 dB with far-end spurts and pauses,
       two narrowband and two wideband channels. The background power is the
       mean square of the plant's near-end noise, and the comfort-noise power
       is the mean square of Sout over the samples where the model's residual
       weight ``w`` is 0 and a fit is in use, both over 0.8 s after 0.2 s. The
       two must agree within 2 dB, and the normalized lags 1 and 2 of Sout
       there must be within 0.1 of the background's. The log also gives, per
       channel, the mean and spread of the lags of every block and fit refit
       while measuring, and the lags that the fits heard in Sout predict
       (``+REFITS`` lists every refit). With seed 1 the levels differ by -0.16
       to +0.76 dB and the largest lag difference is -0.081, at lag 2 of the
       narrowband coloured channel
   * - ``cng_level_low``
     - nlpwide
     - Comfort-noise level target at low background levels, on the processor
       bench. Each of 24 channels carries one case: -80, -70, -60 or -40 dBm0
       (a full-scale sine taken as +3.14 dBm0), white noise or white noise
       through a one-pole low-pass filter with its pole at 0.9 or 0.99, and
       narrowband or wideband. e(n) is the rounded background alone. The far
       end talks in spurts and pauses of 80 to 160 ms each, after a first
       pause of 100 ms, with no double talk and ERL plus ERLE at 36 dB while it
       talks. The two powers are taken as in ``cng_level`` over 0.8 s after
       0.2 s and must agree within 2 dB, and every Sout write must equal the
       processor model. The log also gives ``B/4096`` of the fits heard, which
       separates the level tracking from the excitation arithmetic. With seed
       1 the white and 0.9 cases are within -0.40 to +1.12 dB and the 0.99
       cases within -1.27 to +1.38 dB. A 0.8 s window of a background with a
       pole at 0.99 holds few independent stretches, and over seeds 1 to 3 the
       differences of these cases scatter by about 0.9 dB (standard
       deviation), from -1.27 to +1.87 dB. Seeds 2 and 3, which are not in the
       test list, meet the target as well. In seeds 1 to 3 no run and no
       stale limit starts a seed, so no fall occurs, and the longest run is
       657 samples (seed 1, against 450 and 418 samples in seeds 2 and 3).
       Every low-pass channel starts excursions (83, 99 and 96 over the 16
       low-pass channels in seeds 1 to 3), and one of them, on the narrowband
       channel at -60 dBm0 with a pole at 0.99 in seed 1, ends with ``bg``
       set back to ``base``
   * - ``nlp_gating``
     - mid
     - The gate closes on far-end speech and opens at its end and on double
       talk, the processor switched off by ``CH_NLP_ENABLE`` and a bypass that
       fades Sout to Sin and back. No weight moves by more than its ramp step in
       one sample, and a bypassed Sout equals Sin once the fade is over. The
       run has four phases of 200 ms, and the last one ends early once every
       event that the checks count has been seen, channel 3 has faded back
       and channel 2 has closed its gate again with the processor back on
   * - ``nlp_reversal``
     - mid
     - An answer tone with phase reversals, started while comfort noise plays,
       switches the processor off and disables the canceller, and Sout
       crossfades to Sin and then equals it. The gate is fully open long
       before the first reversal, 450 ms into the tone
   * - ``reversal_in_comfort_noise``
     - mid
     - A 2100 Hz tone on Rin that reverses every 100 ms starts while comfort
       noise alone plays on a narrowband and a wideband channel, with
       ``TONE_TIMING`` at REV_MIN 8, REV_MAX 12 and MIN_BLOCKS 8 and the
       RELEASE field of ``NLP_RAMP`` at 64. ANSWER opens the gate, and the
       test fails unless the first valid reversal comes while the residual
       weight is still below one, and the log gives that weight for each
       channel. From ANSWER on the residual weight rises by RELEASE in every
       sample, from the first disabled pass the canceller weight falls by
       FADE, and the delivered Sout equals Sin from the sample at which both
       ramps end and differs from it in at least one sample before
   * - ``cng_refit_timing``
     - mid
     - The first accepted refit of a narrowband and a wideband channel comes
       from the block closed in a frame of the channel's phase, is used from
       the next frame, and ``CH_STATE.CNG_FIT`` reads one from the frame after
   * - ``cng_refit_phase``
     - mid
     - A strobe is added inside the busy engine in each of frames 0 to 2, and
       all three must be ignored. A narrowband channel 3 and a wideband
       channel 6 on their background alone, with MIN_QUALIFY at 16, must then
       take their first fit from the block closed in accepted frame 80 + c,
       and ``CH_STATE.CNG_FIT`` must first read one in accepted frame 82 + c,
       so the blocks follow the accepted strobes only
   * - ``cng_tone_background``
     - mid
     - A pure tone with a low floor as background, which gives an
       ill-conditioned fit. The comfort noise never reaches full scale and
       stays within 6 dB of the background
   * - ``cng_restart``
     - mid
     - A narrowband and a wideband channel fit their background and then gate
       far-end speech on the fit, with the ``NLP_GATE`` threshold at 6 dB so
       that the ERL alone closes the gate. The narrowband channel is switched
       to wideband at the strobe that would install the refit it has just
       finished, and the wideband channel is disabled for eight frames and
       enabled again with no refit waiting. ``CH_STATE.CNG_FIT`` reads one
       before each restart, also while the channel is disabled, and zero from
       the frame after the restart. Further far-end speech leaves both gates
       open on records that would have gated with a fit, and ``CNG_FIT`` reads
       one again from the frame after the next fit is first used
   * - ``cng_after_silence``
     - small
     - Comfort-noise level target for a background that appears after digital
       silence. A narrowband and a wideband channel are enabled at one strobe
       with ``CH_NLP_ENABLE`` set and every other register at its reset value.
       The far end sends white noise at -15 dBm0 for 0.2 s of every 0.5 s,
       and Sin carries its echo at an ERL of 6 dB. For the first 1.0 s Sin
       carries nothing else, so it holds exact zeros whenever no echo is
       present, and from then on it carries the echo plus white noise at
       -45 dBm0. The two powers are taken as in ``cng_level`` from 0.5 s after
       the background appears to the end of the run, 1.5 s later, and must
       agree within 2 dB. The run fails with fewer than 1,000 samples of
       comfort noise alone on either channel. With seed 1 the levels differ
       by +0.02 dB over 4,428 narrowband samples and +0.03 dB over 9,239
       wideband samples
   * - ``cng_after_speech``
     - small
     - Comfort-noise level target after near-end speech that the seed of the
       background level takes for the background. The registers and channels
       are set as in ``cng_after_silence``, and times count each channel's
       own samples from its first record. Up to 1.0 s the far end sends white
       noise at -15 dBm0 from 0 to 0.2 s and from 0.5 to 0.7 s, and Sin
       carries its echo at an ERL of 6 dB and nothing else. The path has a
       10 ms pure delay, which the plant cuts to 0.25 ms to fit the tails of
       the set. From 1.0 s Sin also carries white noise at -45 dBm0, and
       from 1.0 to 1.4 s near-end white noise at -20 dBm0 on top of it while
       the far end is silent. From 1.6 s to 3.1 s the far end talks for
       0.2 s of every 0.5 s. In each spurt the background power is the mean
       square of the plant's background and the comfort-noise power is the
       mean square of Sout over the samples where the model's residual
       weight ``w`` is 0 and a fit is in use. The two must agree within 2 dB
       in the first spurt after the speech (1.6 to 1.8 s) and over the two
       later spurts together. The run fails when comfort noise alone covers
       less than half of the spurts' samples (800 narrowband and 1,600
       wideband samples a spurt), because the level must be judged on the
       spurt as a whole and 800 samples measure it to about 0.2 dB. With seed 1
       the levels in the first spurt differ by +0.11 dB over 1,473
       narrowband samples and +0.04 dB over 3,073 wideband samples, and by
       -0.21 and -0.24 dB over the later spurts. The log gives the seeds that
       a drop of ``ps`` started (one on each channel here) and the longest
       run of such samples, which ``cng_level``, ``cng_level_low`` and
       ``nlp`` report as well
   * - ``cng_loud_speech``
     - small
     - The input of ``cng_after_speech`` with the near-end speech at -10 dBm0
       and ``NLP_BACKGROUND`` written to 0x0040_0006 (SMOOTH 6) before the
       channels are enabled, judged on the first spurt after the speech, where
       the run ends. With seed 1 the levels differ by +0.17 dB over 1,473
       narrowband samples and +0.10 dB over 3,073 wideband samples, and each
       channel starts the seed again once after a trial run (511 samples
       narrowband, 1,023 wideband)
   * - ``cng_soft_speech``
     - small
     - As ``cng_loud_speech``, with the speech at -25 dBm0 and
       ``NLP_BACKGROUND`` at 0x0040_0007 (SMOOTH 7). With seed 1 the levels
       differ by +0.13 dB over 1,473 narrowband samples and +0.10 dB over
       3,073 wideband samples
   * - ``cng_turn_after_speech``
     - small
     - Comfort-noise level target in a far-end turn that follows near-end
       speech. Each of four runs starts from a reset, sets
       ``NLP_BACKGROUND`` and enables a narrowband and a wideband channel at
       one strobe with ``CH_NLP_ENABLE`` set. The other registers keep their
       reset values, and times count each channel's own samples from its
       first record. Sin carries white noise at -45 dBm0 throughout. The far
       end sends white noise at -15 dBm0 from 0 to 0.2 s and from 0.5 to
       0.7 s, and Sin carries its echo at an ERL of 6 dB, with the plant of
       ``cng_after_speech``. Near-end white noise at -20 dBm0 is added from
       1.0 to 2.0 s, or in the second script in four bursts of 0.6 s with
       pauses of 0.1 s, from 1.0 to 3.7 s. The far end talks again from
       0.15 s after the speech. Its turn is defined as 2 s long, but no
       sample qualifies as background while the far end talks, so the level
       cannot change during the turn, and the test ends it after 0.5 s. Both
       scripts run with ``NLP_BACKGROUND`` at 0x0040_0008 (SMOOTH 8) and at
       0x0040_000C (SMOOTH 12). The comfort-noise power is the mean square of
       Sout over the samples of the turn where the model's residual weight
       ``w`` is 0 and a fit is in use, and the background power is the mean
       square of the plant's background over the same samples. The two must
       agree within 2 dB on each channel in each run, and comfort noise alone
       must cover at least half of the turn. With seed 1 the levels differ by
       +0.44, +0.32, +0.29 and +0.20 dB narrowband and by -0.05, -0.09, -0.12
       and -0.01 dB wideband (one stretch and four bursts at SMOOTH 8, then at
       SMOOTH 12)
   * - ``cng_soft_seed``
     - small
     - Comfort-noise level target after near-end white noise at -39 dBm0,
       6 dB above a white background at -45 dBm0, that a seed or the
       settling samples take for the background, with ``NLP_BACKGROUND`` at
       0x0040_0010 (SMOOTH 16). Runs, plant and measurement are as in
       ``cng_turn_after_speech``. The speech lasts 0.4 s, and from 0.2 s
       after its end the far end talks for 0.2 s in every 0.5 s. The first
       run places far-end spurts over digital silence from 0 to 0.2 s and
       from 0.5 to 0.7 s and starts the background and the speech at 1.0 s.
       The second starts both at the channel's first record. The third
       starts the background there and the speech 800 far-quiet samples
       after the seed start, at sample L + 800 for a channel of L taps
       (1,312 narrowband and 1,824 wideband at the shipped size). The spurts
       0.2, 0.7 and 1.2 s after the speech are judged one by one and must
       each be within 2 dB. Comfort noise alone must cover at least half of
       each spurt, except in the first spurt of the second and third runs,
       where the far end has not talked before and the canceller converges
       during the spurt. There at least 160 samples are needed, which
       measure the power of Gaussian noise to about 0.5 dB. With seed 1 the
       18 spurts are within -0.56 to +0.43 dB
   * - ``cng_syllables``
     - small
     - Comfort-noise level target in a far-end turn that follows near-end
       speech with a syllable envelope. Runs, plant and measurement are as
       in ``cng_turn_after_speech``, with the background at -45 dBm0
       throughout and the far-end spurts from 0 to 0.2 s and from 0.5 to
       0.7 s. From 3.5 s, after the trial samples of both modes, near-end
       white noise is added for 1.0 s at -30 dBm0 - 7.5 (1 + cos(2 pi 4 t))
       dB, t seconds into it. It peaks 15 dB above the background four
       times a second and comes down to the background level between the
       peaks, starting and ending there. The far-end turn starts 50 ms
       after the speech with ``NLP_BACKGROUND`` at 0x0040_0008 (SMOOTH 8),
       and 100 ms after it at 0x0040_000C (SMOOTH 12). It is cut to 0.5 s as
       in ``cng_turn_after_speech``, and the levels must agree within 2 dB
       on each channel in each run
   * - ``cng_long_speech``
     - small
     - Comfort-noise level target in a far-end turn that starts 50 ms after
       5 s of near-end speech, with ``NLP_BACKGROUND`` at its reset value
       (SMOOTH 8). Runs, plant, background, spurts and measurement are as
       in ``cng_syllables``. Near-end white noise at -20 dBm0 is added from
       1.0 to 6.0 s, continuous in the first run and in the second in bursts
       of 0.5 s with pauses of 30 ms, the last burst cut at 6.0 s. The far
       end talks for 0.5 s from 6.05 s, and the levels must agree within
       2 dB on each channel in each run
   * - ``cng_background_rise``
     - small
     - Comfort-noise level target after the background rises by more than
       9 dB, with ``NLP_BACKGROUND`` at its reset value (SMOOTH 8). Runs,
       plant and measurement are as in ``cng_turn_after_speech``. The
       background is at -65 dBm0 up to 1.5 s and 20 dB higher from then on
       in the first run, 12 dB higher in the second. The far end sends
       spurts from 0 to 0.2 s, 0.5 to 0.7 s and 1.0 to 1.2 s and talks
       again for 0.5 s from 4.5 s and from 7.5 s, 3.0 s and 6.0 s after the
       rise. The background power is taken over the samples of each turn,
       so it is the new background, and in both turns the comfort noise
       must be within 2 dB of it on each channel

Every test runs with seed 1. ``random_traffic`` and ``reset_mid_traffic``
also run with seeds 2 and 3, and ``strobe_edge_beats``, ``port_errors``,
``long_stall``, ``busy_strobe``, ``refit`` and ``nlp`` (on the nlp set) with
seed 2. ``erle_low`` runs with seed 3 alone, the one of seeds 1 to 6 whose
plant is most sensitive to the rounding of Q(n). A seed is given after the set
in the Makefile's test list, as in ``random_traffic@mid:2``.

``cng_check``, ``ipnlms_float`` and ``ipnlms_float_low`` are Python checks
that ``make test`` runs on the dumps once the simulations have finished. They
are not in the Makefile's test list, but the summary counts them like tests.

Assertions
----------

Bound checkers carry the protocol rules and the invariants in every top-level
run, and each unit testbench binds the checkers of its own units:

* AXI4-Stream rules on all four streams and APB rules on the register port.
* Output slots never move.
* Every tap of an active channel is written exactly once per pass, and no tap of
  a frozen or disabled channel is written.
* No coefficient or history bank sees two accesses in one cycle.
* The job credit, the tail's one-record-at-a-time rule, the 128-cycle scalar
  budget and the 200-cycle record budget.
* No context word of the double-talk detector, the tone disabler or the
  nonlinear processor is read before the channel's record has written it since
  the channel last became fresh (the bound checkers of ``mh_dtd``, ``mh_tone``
  and ``mh_nlp``), and no word of the refit engine's average RAM, ``B``
  included, is read before it has been written since reset.
* Double talk rises only on a trained channel, and neither it nor the fine
  flag rises before the adapting records since the last clearing pass reach
  2^TRACK. The fine flag also needs FINE_STEP.TIME adapting records since the
  last clear, echo-path change or divergence. Each bound uses the smallest
  value among the records of its stretch. For the fine flag these are all
  records that were not missing, because the record that raises the flag
  need not adapt, and for double talk only the adapting ones.
* The handshakes, one-cycle pulses and time limits of every unit interface,
  among them the 120-cycle flag limit of the detectors, the processor's
  180-cycle Sout limit, the refit bound of 238 cycles plus one for each
  waiting reciprocal request, and the reciprocal port that is never busy in
  two consecutive cycles.
* The processor's configuration copy equals the active configuration in every
  record and refit, every closed block finds the refit engine free, and no
  strobe is accepted while a held fit is being stored.
* The processor's background tracker, on the state inside ``mh_nlp``: the
  bound, ``held`` and the qualifying decision, the shift of each record, the
  run and ``stale`` counts and the seed starts that they make, every step of
  an excursion (``base``, ``away``, ``taken``, ``fall``, ``span`` and the
  return to ``base``), a ``bg`` that never rises during a fall, the end of a
  fall and the seed that it may start again, and a ``base`` that keeps only
  its nine leading bits and is unpacked exactly from its stored form.
* The register file: the read-back of every register, W1C against a set in
  the same cycle, shadow copies that change only at an accepted strobe,
  ``STATUS.PENDING``, the detector event counters and ``irq``.

Mutants
-------

``make mutants`` applies each one-line fault of the mutant table to a copy of the
RTL and runs the test named in its row. These are deliberate faults that
never enter the product. A mutant is killed when its test fails or the
testbench's cycle watchdog ends it. A run that only the wall-clock limit
ends counts as a survivor. A build error is not a kill. ``make mutants``
reports a row that does not build, or whose line is gone, as not run and
not counted, and the row stays in the table as a record. A mutant that no
test can kill is proved equivalent with eqy instead, from a script in ``dv/mutants``
named after its row, and is then not simulated. At most two rows are waived,
each with its reason in ``dv/mutants/waivers.txt``.

The table holds 31 rows (M01 to M31) over the eight units, 18 of them in
control logic and 13 in data paths. M05 and M30 are proved equivalent. M05
changes only the reset value of a staged input sample that is never used before
its valid bit is set, and M30 widens a sign extension that its function
truncates again. M12 is the one waived row. It makes a loop in a reset branch
count downwards for ever, so the simulator hangs at time zero before any test
or watchdog can run. M18 is reported as gone, because its line was rewritten
with the read path of the register file.

The mutants that share a parameter set also share one build of the unmutated
RTL, made at the start with every generated C++ file compiled on its own. Each
mutant is still verilated from its own copy of the RTL, and only the generated
files that differ from that base build are compiled again. That is usually one
or two files of the design, and every file when the mutant changes the model's
header.

Coverage
--------

``make coverage`` reports Verilator line coverage, which counts every
statement block and every arm of an ``if`` or ``case``, and the functional
cover points below. The line and branch figures of every file under ``rtl/``
are folded over all parameter sets and instances, and every point that no run
reached is named. The report fails below 90% of lines or of branches, when a
cover point is not hit (each missed one is named), and when a test fails that
is not a known failure. A cover point that no test reaches yet is listed in
``KNOWN_UNHIT`` in the Makefile and among the known issues. The report
names it as a known miss, and notes it when a run does reach it, so that it
can leave the list. The list is empty at present. The merged data and
annotated sources are left in ``build/cov``.

Every test except ``slot_2000`` runs once for both its verdict and its coverage.
``make test COVERAGE=1`` runs the test list on instrumented binaries and writes
one coverage file per run. ``make coverage`` then reuses those runs as long as
their binaries are current, and runs the tests itself only when they are
missing or out of date. CI runs the tests in this way. Instrumentation adds
counters only, so a test passes or fails the same with and without
``COVERAGE=1``. The Makefile gives every test one of three binaries under
``COVERAGE=1``:

.. list-table::
   :header-rows: 1

   * - Tests
     - Binary
     - Coverage data
   * - Most tests
     - ``--coverage-line --coverage-user`` at ``-O1``, in ``build/cov``
     - Lines, branches and cover points
   * - The long runs listed in ``COV_USER``
     - ``--coverage-user`` at ``-O2``, in ``build/cov_user``
     - Cover points only
   * - ``slot_2000``, listed in ``COV_PLAIN``
     - The plain binary in ``build``
     - None

Both kinds of instrumentation cost CPU. On a loaded machine, ``tone_threshold``
took 118 s of CPU on its plain binary and 235 s on the binary with cover points
alone, run one after the other, so the cover points alone double a plain run.
The binary with line and branch counters as well was timed only side by side
with the cover-point binary, and no figure of it is kept here. The line and
branch counters add to the cover points, so a long run costs less with its
cover points alone. ``slot_2000`` stays plain, because the cover points alone
would double it in the same way, and the plain binaries of ``make test`` carry
no coverage for the same reason.

The line-coverage binaries are compiled at ``-O1``. This took the mid build
from 300 s to 177 s of CPU, and ``cng_restart`` took the same run time on it as
on the ``-O2`` binary, with the same coverage data.

A long run goes into ``COV_USER`` only when every line and branch point that it
reaches is also reached by a run that keeps its line data. This was last
checked on the test list of this release, on the RTL in which ``mh_nlp`` first
registered its configuration inputs, before that copy got its reset, the
register fields were named and ``mh_dtd_flags`` was split from ``mh_dtd``.
``make test COVERAGE=1 COV_USER=`` and ``make coverage
COV_USER=`` gave each of the 62 runs other than ``slot_2000`` its line data,
and a normal ``make test COVERAGE=1`` and ``make coverage`` ran in a second
build folder. Both merges gave 796 of 802 lines (99.3%), 925 of 944 branches
(98.0%) and all 82 cover points, and named the same 25 uncovered points. The
two merged files hold the same 518 cover-point entries with the same hit count
for each, and every run of ``COV_USER`` gave the same cover-point counts from
both kinds of binary. The 50 runs that keep their line data in a normal run
were also merged on their own from the first build folder. They reach every
line and branch point that all 62 reach, with the same counts as the normal
merge.

``dtd_epc`` and ``nlp_reversal`` are long runs as well but keep their line
data. Among the runs that keep it, only ``dtd_epc`` reaches the ``cond_else``
arm at line 255 of ``mh_norm.v``, which keeps the configured step while the
boost is set. ``nlp_reversal`` no longer reaches a point of
its own, because every line and branch point that it reaches is also reached by
another run that keeps its line data.

The check must be repeated when a test or the RTL changes in a way that could
move a line or branch point into one of these runs alone. Run ``make test
COVERAGE=1 COV_USER=`` and ``make coverage COV_USER=``, which give every test
except ``slot_2000`` its line data, and compare the uncovered points that the
report names with those of a normal run. ``erle_low`` was added to
``COV_USER`` without this check, because it runs the ``erle`` test with other
plants at a lower level. A point that only it reached would be reported as
missed, never as covered.

Lines that no input can reach are excluded in ``dv/coverage/exclusions.vlt``.
Every exclusion carries its reason there, and a line is excluded only when the
reason shows that it cannot be reached, never because no test reaches it yet.
The exclusions name source lines, so a change above an excluded line must move
its exclusion too.

.. list-table::
   :header-rows: 1

   * - Lines
     - Reason
   * - ``mh_recip.v``, both Newton clamps
     - Every one of the 32,768 normalized mantissas leaves both Newton sums
       below 2^16, which was checked over the whole table
   * - ``mh_norm.v``, the restart guard of a record in progress
     - A strobe is accepted only after the last ``step_done`` of the frame and
       the restart follows the accept by one cycle, so the step unit of
       ``mh_norm`` is idle then
   * - ``mh_norm_step.v``, the power clamp
     - E(n) sums at most L squares of at most 2^30, so E >> lg stays below 2^31
       and the clamp at 2^32 cannot fire

Cover points
------------

The cover points are ``cover property`` statements in
``dv/checkers/mh_cover_sva.sv``, bound to ``mh_lec`` in every top-level
testbench. They read the top-level ports and the unit interface signals of the
specification, so they follow the behaviour at those signals and not the
internals of a unit. The three refit points are the exception. They read the
ports of the refit engine inside ``mh_nlp`` (``u_nlp.u_refit``), because the
specification shows no refit at a unit port, and they must follow any rename
there. A point is hit when its property holds in at least one cycle of any
run. The unit testbenches do not carry these points.

A record's channel is taken from ``rec_channel`` at ``rec_taken``, because the
tail holds one record at a time, and the detector and tone pulses of that
record belong to it. A channel's processor state is ``{fit, gate}`` of its
last ``nlp_stat_valid``.

.. list-table::
   :header-rows: 1

   * - Group
     - Cover points
     - Hit when
   * - Required corner cases
     - ``c_corner_all_to_wideband``, ``c_corner_all_to_narrowband``
     - Every channel's ``cfg_wideband`` bit flips at one accepted strobe
   * -
     - ``c_corner_write_before_strobe``
     - A configuration write completes in T0-1 of an accepted strobe
   * -
     - ``c_corner_epc_after_double_talk``
     - A channel declares an echo-path change after a double-talk run has
       started on it, with no restart or earlier declaration in between. The
       echo-path jump itself is in the plant, so this is the nearest point
       that the ports show.
   * -
     - ``c_corner_clipped_sin_far_silent``
     - A record whose Sin beat was full scale (0x7FFF or 0x8000) has the far
       end inactive
   * -
     - ``c_corner_answer_in_comfort_noise``,
       ``c_corner_reversal_after_comfort_noise``
     - ANSWER is declared on a channel whose ``gate`` and ``fit`` are both
       set, and a phase reversal follows on a channel whose ``gate`` was set
       when its ANSWER was declared
   * - Event kinds
     - ``c_event_strobe_accepted``, ``c_event_strobe_ignored``,
       ``c_event_overrun_rin``, ``c_event_overrun_sin``,
       ``c_event_illegal_rin``, ``c_event_illegal_sin``,
       ``c_event_underrun``, ``c_event_unexpected``, ``c_event_drop_sout``,
       ``c_event_drop_rout``, ``c_event_late_sout``, ``c_event_late_rout``,
       ``c_event_epc``, ``c_event_diverge``, ``c_event_tone_answer``,
       ``c_event_tone_reversal``
     - The event's unit signal pulses
   * -
     - ``c_event_overrun_both``, ``c_event_illegal_both``,
       ``c_event_drop_both``
     - The event happens on both streams in one cycle (for the same channel
       where the event has one)
   * - Pass modes
     - ``c_mode_adapt``, ``c_mode_clear``, ``c_mode_hold``,
       ``c_mode_hold_zero``, ``c_mode_disabled``, ``c_mode_missing``
     - A record is taken with that mode, with ``rec_disable`` or with
       ``rec_missing``
   * - Detector
     - ``c_detector_double_talk_start``, ``c_detector_double_talk_end``,
       ``c_detector_boost_start``, ``c_detector_boost_end``,
       ``c_detector_fine_start``, ``c_detector_fine_end``,
       ``c_detector_diverge_clear``
     - A bit of ``dtd_freeze``, ``dtd_boost`` or ``dtd_fine`` rises or falls,
       and ``dtd_clear_valid`` pulses
   * -
     - ``c_detector_fine_with_boost``
     - A channel has its ``dtd_fine`` and ``dtd_boost`` bits set together
   * - Tone disabler
     - ``c_tone_disable_start``, ``c_tone_disable_end``,
       ``c_tone_nlp_off_start``, ``c_tone_nlp_off_end``,
       ``c_tone_state_answer``, ``c_tone_state_reversal``
     - A bit of ``tone_disable`` or ``tone_nlp_off`` rises or falls, and a
       ``tone_stat_tone`` with ANSWER or REVERSAL set
   * - Processor
     - ``c_processor_gate_close``, ``c_processor_gate_open``,
       ``c_processor_fit_gained``, ``c_processor_fit_lost``,
       ``c_processor_comfort_noise``
     - A channel's ``gate`` or ``fit`` changes between two of its records, and
       a record with both set
   * - Buffers
     - ``c_buffer_rin_full``, ``c_buffer_sin_full``
     - Every entry of the capture half was written when the strobe is accepted
   * -
     - ``c_buffer_rin_empty``, ``c_buffer_sin_empty``
     - No entry of the capture half was written at an accepted strobe other
       than the first after reset
   * -
     - ``c_buffer_output_full``, ``c_buffer_output_empty``
     - Every Sout entry, or none, of the write half was written by the next
       accepted strobe (other than the first after reset)
   * -
     - ``c_buffer_sout_register_held``, ``c_buffer_rout_register_held``
     - The output register holds a beat that is not accepted
   * - Reset
     - ``c_reset_in_t0``, ``c_reset_engine_busy``,
       ``c_reset_record_in_tail``, ``c_reset_during_slots``,
       ``c_reset_after_slots``, ``c_reset_output_stalled``
     - ``rst_n`` falls in T0, while the engine is busy, while ``nlp_busy`` is
       high, before the last slot of a frame, after the last slot with the
       engine idle, and while a Sout beat waits for ``m_sout_tready``
   * -
     - ``c_reset_then_rin``, ``c_reset_then_sin``, ``c_reset_then_apb``
     - A beat, or an APB access phase, in the first cycle after reset
   * - Requests that meet
     - ``c_meet_config_write_in_t0``
     - A configuration write completes in T0 (the write before T0 is
       ``c_corner_write_before_strobe``)
   * -
     - ``c_meet_w1c_against_frame``
     - A W1C of ``IRQ_STATUS.FRAME`` completes in T0, the cycle of its set
   * -
     - ``c_meet_read_in_t0``, ``c_meet_read_after_t0``
     - ``FRAME_COUNT`` is read in T0 and in T0 + 1
   * -
     - ``c_meet_rin_beat_in_t0``, ``c_meet_sin_beat_in_t0``
     - An input beat is accepted in T0 of an accepted strobe
   * -
     - ``c_meet_recip_refit_waits``
     - A refit request waits while the step computation uses the reciprocal
   * -
     - ``c_meet_clear_and_diverge``
     - A channel's CLEAR pass finds both a ``CH_CLEAR`` request and a
       divergence clear pending
   * -
     - ``c_meet_refit_against_record``
     - A record of the channel whose refit is running is taken
   * -
     - ``c_meet_restart_against_new_fit``
     - A channel restarts while a successful refit waits for its first record
   * -
     - ``c_meet_restart_at_close``
     - A refit starts for a channel that restarted at the last accepted strobe
   * -
     - ``c_meet_clear_write_in_t0``
     - A ``CH_CLEAR`` write completes in T0 for a channel whose earlier request
       that strobe takes
   * -
     - ``c_meet_clear_and_restart``
     - ``chan_clear`` and ``chan_restart`` name one channel in the same cycle
   * -
     - ``c_meet_protocol_three``
     - Illegal beats on both streams and an unexpected entry raise
       ``PROTOCOL_COUNT`` by three in one cycle

Every reset point counts a reset only after an edge at which ``rst_n`` was
high, because ``$past`` returns random power-on values at the first edge and
would otherwise count a reset at time zero.

Four points need directed stimulus. ``cng_restart`` reaches
``c_processor_fit_lost`` and ``c_meet_restart_against_new_fit``, and
``clear_against_diverge`` reaches ``c_meet_clear_and_diverge``. ``meet_channel``
reaches all three once more in one run, together with the four meeting points
listed just above. ``reset_in_t0`` alone reaches ``c_reset_in_t0``, because
``reset_mid_traffic`` resets in the cycle before T0.

The remaining rows of the specification's table of requests that meet are
covered by the event points, because two beats for one entry are an overrun
and a slot that finds the output register full is a drop. Two rows describe
requests that never meet in this design. Statistics updates and the snapshot
never meet, and a clear request never arrives in the cycle in which the pass
of its own channel starts or takes its mode. The invariant checker asserts both
(``a_snapshot_alone`` and ``a_clear_apart_from_pass``) instead of covering
them.

The bound checker of ``mh_nlp`` carries six cover points of its own on the
background tracker: ``c_excursion_start``, ``c_return_snap``,
``c_fall_after_stale_seed``, ``c_fall_timeout``, ``c_stale_start_away`` and
``c_fall_again``. ``make coverage`` checks only the points of the table above,
so a miss of these would not fail it, but ``nlp`` requires records that reach
the same cases and fails without them. With seed 1 at ``nlp`` they are hit 7,
1, 4, 4, 2 and 2 times.

Formal proofs
-------------

``make formal`` proves with SymbiYosys that output slots never move, that every
tap of an active channel is written exactly once per pass and no tap of a
frozen or disabled channel is written, and that no bank sees two accesses in
one cycle. The harness holds ``mh_frame``, ``mh_mem`` and ``mh_filt`` at two
channels of 8 taps with ``SLOT_FIRST`` 4 and ``SLOT_PITCH`` 2. It drives the
configuration, the restarts and the tail's side (pass modes, scalars,
``step_done``, ``rec_ready``, the Sout writes and ``nlp_busy``) from free
inputs, so the slot, write and bank proofs cover every decision sequence that
the tail can produce, with any delay. The write
and bank properties also run at 32 taps, because at 8 taps a pass ends before
its first write-back, so an even write-back latency would go unnoticed. A
progress property bounds every pass at 22 cycles and every gap between passes
at 10 cycles when the tail takes a record within 4 cycles, writes its Sout
within 4 and its scalars within 8, and holds ``nlp_busy`` for at most 4
cycles at a time. The proofs leave out ``mh_norm``, ``mh_regs``, the
detectors, the processor, data values and other slot tables. The same
properties run as concurrent assertions in every top-level simulation.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
   * - ``slots``
     - k-induction, depth 4
     - Unbounded proof
   * - ``writes``, ``writes_wide``
     - ``abc pdr``
     - Unbounded proof at 8 and 32 taps
   * - ``banks``, ``banks_wide``
     - ``abc pdr``
     - Unbounded proof at 8 and 32 taps
   * - ``progress``
     - ``abc pdr``
     - Unbounded proof
   * - ``cover``, ``cover_wide``
     - ``smtbmc`` cover, depth 50 and 24
     - Every cover statement is reached within its depth, so none of the
       proofs holds vacuously

The run fails when a task fails, ends undecided or leaves a cover statement
unreached.

Running in CI
-------------

``.ci/run`` runs ``make lint`` and ``make elab``, then ``make test
COVERAGE=1`` with ``make formal`` and ``make mutants`` alongside, then ``make
coverage``, and fails when any of them fails. The test run uses the
instrumented binaries, so every test is simulated once and ``make coverage``
reads the coverage files that the test run left, as long as the binaries are
current. ``slot_2000``, at the head of the list, runs on its plain binary and
starts as soon as that binary is built, in one job of its own beside the other
builds and tests. ``make formal`` runs its tasks one at a time on one core,
and ``make mutants`` runs with ``JOBS`` at half the cores, rounded up, because
``slot_2000`` holds one core for most of the test step.

A test that fails for a known reason is listed in ``KNOWN_FAIL`` in the
Makefile and among the known issues. The list is empty at present. Such a
test still runs and its failing checks are still printed, on a line of known
failures above the closing count, but it does not count as failed. The summary fails when such a test passes, so
that the list stays current, and when it did not run.

Corner cases
------------

The corner cases that the requirements name and the cases that the design
review worked through are covered as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - All channels switching between narrowband and wideband at one strobe
     - ``mode_switch_all``, and ``c_corner_all_to_wideband`` and
       ``c_corner_all_to_narrowband``
   * - An APB write in the last cycle before a strobe
     - ``mode_switch_all``, ``enable_disable``, ``random_traffic``,
       ``slot_2000`` and ``status_timing``, and ``c_corner_write_before_strobe``
   * - An echo-path jump during double talk
     - ``dtd_echo_jump``
   * - Full-scale clipped Sin under far-end silence
     - ``clipped_near_silent_far`` and ``dtd_clipped_silent_far``
   * - A phase reversal arriving while comfort noise plays
     - ``reversal_in_comfort_noise``, which fails unless the residual weight
       is still below one at the first valid reversal. ``nlp_reversal`` starts
       the tone while comfort noise plays, but its gate is open again before
       the reversal
   * - A 10 ms block in which only the last sample qualifies for the
       comfort-noise fit, after a louder sample that did not
     - ``nlp`` draws blocks with few qualifying samples and MIN_QUALIFY from 0
       up, and checks every refit against the model. This exact sequence is not
       drawn on purpose.
   * - Sin beats stop for several hundred milliseconds while Rin goes on, on a
       converged channel
     - ``dtd_sin_gap``
   * - A 2100 Hz answer tone reversing phase every 450 ms, with every reversal
       in the middle of an 80-sample block
     - ``tone_detect``
   * - A clear requested during confirmed double talk
     - ``clear_in_double_talk``
