Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had
only the requirements and the plan, and again later against the plan and the
requirements. Each finding below is a concrete failing case. The table gives
its severity, the fix now in the specification and the test or run that covers
it. Tests are the names that ``make test`` runs and summarizes, which include
the Python checks ``ipnlms_float`` and ``cng_check``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At two channels of eight taps a pass lasts two cycles, so a second record
       reaches the tail while the first is still being processed. The record is
       lost, the channel never gets its scalars and the engine hangs.
     - Serious
     - A job starts only with a credit, returned when the tail takes the record.
       The per-channel ready bits reset to nothing outstanding.
     - ``small_wideband`` runs every channel wideband at two channels of
       eight taps for 300 frames and accounts for every Sout beat.
       ``frame_load_wb`` runs four frames of 32 wideband channels and holds
       ``FRAME_LOAD`` to the 36,000-cycle target, which bounds any wait for
       the credit. Every run at the shipped size holds each of its frames to
       the same target, ``slot_2000`` over 2,001 frames of mixed traffic. The
       job-credit assertion is bound in every top-level run.
   * - R2
     - RAM-held state after reset is garbage, so old coefficients and history
       leak into the first samples of a channel.
     - Serious
     - Reset, enable and mode change restart the channel: history is masked by
       a fill count, energy is zeroed and the coefficients are clear-pending.
     - Every top-level test starts from random initial state and compares
       every beat with the model from the first frame on. ``enable_disable``
       restarts channels by enable and mode changes in mid-traffic. The bound
       checkers of ``mh_dtd``, ``mh_tone`` and ``mh_nlp`` assert that no
       context word is read before it is written.
   * - R3
     - Subframe 1 beats that arrive before the strobe which makes a channel
       wideband are discarded as unexpected, so the first wideband frame
       outputs zeros.
     - Serious
     - Every beat is stored with a written bit and entries are sorted at the
       swap by the configuration that becomes active there.
     - ``mode_switch_all`` sends subframe 1 beats in the frame before every
       channel turns wideband, writes the switch in the last cycle before the
       strobe and reads no missing sample or unexpected entry after it. A
       write in T0 instead counts exactly one protocol error.
       ``enable_disable`` does the same for a late enable written in the last
       cycle before the strobe and for a channel enabled as wideband in
       mid-frame.
   * - R4
     - A disabled or narrowbanded channel replays stale output entries in its
       slots for ever.
     - Serious
     - Every valid bit of the new write half is cleared at each accepted strobe,
       and both halves at reset.
     - ``enable_disable`` disables a channel and turns another from wideband
       to narrowband, and the scoreboard fails on any beat in a slot that
       the model leaves empty.
   * - R5
     - A clear requested during double talk or a tone disable writes the taps
       of a frozen or disabled channel.
     - Serious
     - A clear only sets clear-pending. It is performed by the first pass that
       is neither disabled nor frozen. Precedence is disable, freeze, clear,
       adapt.
     - ``clear_while_frozen`` and ``clear_against_diverge`` hold a
       ``CH_CLEAR`` under ``CH_FREEZE``, ``dtd_diverge`` holds a divergence
       clear under ``CH_FREEZE``, and ``tone_release`` holds a ``CH_CLEAR``
       through a tone disable. ``clear_in_double_talk`` holds a ``CH_CLEAR``
       taken in confirmed double talk. ``dtd_echo_jump`` jumps the echo path
       in confirmed double talk and checks that no EPC or divergence is
       declared on a double-talk sample and that ``CH_L1`` does not move
       across held passes. The tap-write invariant checker runs in every
       top-level run, and ``make formal`` proves the invariant with the pass
       modes driven freely.
   * - R6
     - Background level measured while residual echo is present reads about
       14 dB high, so comfort noise is too loud.
     - Serious
     - Background and autocorrelations are taken only in near-end silence with
       the far end inactive for a whole tail.
     - ``cng_level`` measures the comfort-noise level against the plant's
       background on channels with far-end spurts at ERL 6 dB.
   * - R7
     - The frame budget omitted the tail of the last record, strobe
       registering and pass parity.
     - Minor
     - Budget corrected. The frame load is measured.
     - ``frame_load_wb`` measures the frame load of 32 wideband channels
       against its target.
   * - R8
     - A beat held across a stall completes late, so slots measured at the
       handshake move.
     - Minor
     - A slot is the cycle in which tvalid rises. Late handshakes are counted.
     - ``long_stall`` stalls the sinks for long stretches and checks the
       drops, the late handshakes and every later slot. The slot checker
       runs in every top-level run.
   * - R9
     - With a silent far end the correlation test never confirms double talk
       and ERLE tracking reports an echo-path change.
     - Minor
     - Adaptation freezes while the far end is inactive, the double-talk flag
       is clear and every tracker holds, and the correlation test confirms an
       echo estimate with no power.
     - ``clipped_near_silent_far`` checks that the passes hold and that
       ``CH_L1`` does not move. ``dtd_clipped_silent_far`` checks that no
       double talk, EPC or divergence is declared under the clipping.
   * - R10
     - At an ERL of 20 dB the conventional ERLE is capped near 30 dB by the
       near-end noise.
     - Minor
     - The target ERLE removes the plant's noise from the residual.
     - ``erle`` measures ERLE with the plant's near-end noise removed from
       the residual.
   * - R11
     - An asynchronous frame sync moves every slot by a cycle.
     - Minor
     - The strobe is synchronous and registered once.
     - In every top-level run the scoreboard measures each output slot from
       the cycle of the ``frame_strobe`` pulse at the port, and the slot
       checker holds every beat to the slot table.
   * - R12
     - Clearing a counter against its snapshot loses or repeats counts.
     - Minor
     - Superseded by S5, so counters have no clear.
     - ``port_errors`` and ``random_traffic`` compare every counter read
       with the model's count.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Normalizing by E(n)/L lets a proportionate filter diverge on pulse-like
       voiced speech. With seven pulses in the window a dominant tap is
       corrected about 18 times over.
     - Serious
     - The step uses the true x'Gx, formed from E(n) and the pass sum of
       ``|h| x^2``. The floating-point reference uses the same equations.
     - ``pulse_far_end`` converges on a pulse-train far end.
       ``ipnlms_float`` holds the fixed point of ``erle`` within 1 dB of the
       floating-point IPNLMS, which uses the same equations.
   * - S2
     - A 10 ms block with a single qualifying sample gives an unstable or flat
       comfort-noise filter.
     - Serious
     - Lag products count only when both samples qualify. A block below the
       minimum count of qualifying samples keeps the previous fit, and a
       reflection-coefficient guard gives a flat filter (see T4).
     - ``nlp`` (blocks below MIN_QUALIFY), ``refit`` (fails unless the guard
       trips at order 1 or 2 and at one of orders 3 to 6),
       ``cng_tone_background`` (an ill-conditioned tone background stays
       within 6 dB)
   * - S3
     - A gap in Sin drives the ERLE estimate negative and the divergence clear
       erases a converged filter.
     - Serious
     - Every tracker holds on a sample with a missing input.
     - ``dtd_sin_gap`` stops Sin for 300 ms on converged channels, finds no
       clear, EPC or divergence, and requires ERLE above 20 dB in the second
       10 ms after Sin returns.
   * - S4
     - A phase reversal in the middle of a Goertzel block cancels that block,
       so no reversal is ever seen.
     - Serious
     - A single weak block inside a tone is bridged by comparing the blocks on
       either side.
     - ``tone_detect`` puts the reversals of its 2100 Hz and 2110 Hz tones in
       the middle of a block and requires REVERSAL within 30 ms of the first
       one.
   * - S5
     - Clearing a live counter after reading its snapshot loses the events in
       between, or counts them twice.
     - Minor
     - Counters are free-running and have no clear.
     - ``port_errors`` and ``random_traffic`` compare every counter read
       with the model's count.

Third review
------------

The nonlinear processor, the tail order and the detector rules were reviewed
against the requirements and the extended plan before the units were
integrated. Rows T7 and T8 were found while the detector was integrated at the
top level, and T9 in a later detector test.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A floored excitation has a mean of -0.5, which a low-pass fit amplifies
       by its DC gain. At a background of 52 squared units with a pole at 0.95
       the comfort noise reads 2.7 dB high.
     - Serious
     - The excitation is rounded.
     - ``cng_level`` (level on a coloured background), ``cng_check``
       (comfort-noise power within 0.5 dB of ``B/4096`` for every fit with
       ``g`` of 64 or more whose floating-point prediction error power is at
       least 1/16 of R[0])
   * - T2
     - Before the first refit of a channel whose far end talks first, the gate
       closes onto a filter with zero gain and Sout is digital silence.
     - Serious
     - The gate closes only once a refit has set the level.
     - ``nlp`` checks every Sout write and ``nlp_stat`` value against the
       processor model from each restart on. ``cng_refit_timing`` checks
       the frame from which the first fit is used.
   * - T3
     - At two channels of eight taps the engine can go idle before the
       processor has written the context of its last record, so a restart at
       the next strobe meets unfinished work.
     - Serious
     - ``nlp_busy`` covers every record from ``rec_taken`` to its last context
       write, and any refit it starts.
     - ``nlp`` checks that ``nlp_busy`` is high from the cycle after
       ``rec_taken`` and low within 200 cycles of the last record, or within
       the refit bound when the record closed a block. In
       ``make formal`` a cover reaches a first idle cycle that waited for
       ``nlp_busy``. The slot, write and bank proofs hold with ``nlp_busy``
       driven freely, and the progress proof with runs of ``nlp_busy`` of up
       to 4 cycles.
   * - T4
     - A background that falls to silence, or a block rejected by the guard,
       keeps the old comfort-noise level.
     - Minor
     - A block with enough qualifying samples always folds its ``bg`` into the
       level, with a flat filter when a step is rejected or the channel has no
       average yet.
     - ``nlp`` and ``refit`` check refits that fall back to a flat filter
       against their models, and ``refit`` includes R[0] = 0.
   * - T5
     - A zero FADE or RELEASE never finishes its switch, so a bypass never
       reaches Sin.
     - Minor
     - A zero step is taken as a whole step.
     - ``nlp`` draws random ramp and fade steps and checks every Sout against
       the model. Zero is drawn on purpose only for ATTACK, and a zero FADE
       or RELEASE comes up only by chance.
   * - T6
     - A unit that writes no flags for a missing record may omit its done
       pulse, which stalls the channel's next pass and the frame.
     - Minor
     - Every tail unit pulses done and stat once for every record.
     - Bound checkers of ``mh_dtd``, ``mh_tone`` and ``mh_nlp`` in every
       top-level run, and of ``mh_nlp`` in the processor bench
   * - T7
     - After a clear, the echo estimate is zero, so the correlation test
       confirms every Geigel hit. At an ERL of 6 to 8 dB the echo alone hits,
       so the channel stays frozen, and a top-level run of a 32-tap channel
       had not converged after 150 ms.
     - Serious
     - A hit is confirmed only once the channel's ERLE has reached TRAINED.
     - ``dtd_double_talk`` has a channel at ERL 6 dB whose echo alone trips
       the Geigel test, and its confirmations are held to the model.
       ``erle`` converges at ERL 6 to 20 dB.
   * - T8
     - A clear requested while a channel is held leaves it clear-pending with
       zero coefficients, so hits confirm and the clear waits for the
       hangover after the hold ends.
     - Minor
     - No hit is confirmed on a pass with zero coefficients.
     - ``clear_while_frozen`` holds a clear while frozen and while bypassed
       and compares every beat and register with the model.
   * - T9
     - A channel enabled ahead of its echo tracks ERLE on near-end noise
       alone. A single tracking sample in which the echo estimate cancels
       part of a small noise sample reads 6 dB, and the channel is trained.
       At an ERL of 6 dB the echo then passes the Geigel test against a
       small echo estimate and keeps the channel in confirmed double talk.
       ``dtd_clipped_silent_far`` run without its early clear showed this on
       its narrowband channel at ERL 6 dB (32 taps, 1.5 ms delay), which had
       not converged when the clipping began.
     - Serious
     - The ERLE peak counts only from the 2^TRACK-th tracking sample after
       the clearing pass.
     - ``dtd_clipped_silent_far`` runs from enable without an early clear,
       and reaches 20 dB ERLE before the clipping. ``dtd_fresh_delay``
       runs the case at the full tail, where the lockout does not appear.

Comfort-noise shape and refit bound
-----------------------------------

These two faults were found in the top-level comfort-noise test after
integration. Their fixes changed the refit, which keeps a smoothed
autocorrelation per channel in its own RAM.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Each refit fitted one 10 ms block of 80 to 160 samples, and a gap in
       the far end plays the fit of the last block before it. The normalized
       lags of one 80-sample block of white noise scatter with a standard
       deviation of 0.11 around their true value. On seeds 1 to 3,
       ``cng_level`` measured lags of the comfort noise more than the limit
       of 0.1 away from those of the background, on a white background and on
       a coloured one. The arithmetic has no bias.
     - Serious
     - Every block with enough qualifying samples is normalized and folded
       into a recursive average with the shift 3, and the fit is taken from
       the average. The level is averaged separately (see L4).
     - ``cng_level`` holds the normalized lags 1 and 2 of the comfort noise
       within 0.1 of the background's. ``refit`` checks the average against
       the bench's own copy, and ``nlp`` its folding and restarts against
       the model.
   * - C2
     - The refit engine promised its result 1,000 cycles after its start,
       which comes 10 cycles after the closing record, so the bound of 1,000
       cycles from the record held only by the measured worst case.
     - Minor
     - The refit takes at most 238 cycles from its request plus one cycle for
       each of its six reciprocal requests, because the step computation
       holds the reciprocal for single cycles only. The bound from the record
       is 254 cycles.
     - Bound checkers of ``mh_nlp``, ``mh_nlp_refit`` and the reciprocal port
       of ``mh_norm`` in every top-level run

The refit with its average was later worked through against the
specification for a channel whose average holds no block yet (with R[0] above
zero and equal to zero), a block below MIN_QUALIFY, full-scale blocks of 80
and 160 samples against the widths of R, S, the Levinson-Durbin accumulator
and ``g``, a restart by enable or by a change of the wideband bit while a fit
of the old rate waits for its strobe, a reset during a refit, and a refit
whose reciprocal requests meet the step computation of the next record. None
of these cases failed.

Misadjustment under near-end noise
----------------------------------

This fault was found by ``dtd_fresh_delay`` once the settling count of T9 was
in place. Its fix added the fine step to the detector and ``mh_norm``.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - At MU = 0.25 the coefficients keep a misadjustment of about
       mu/(2-mu) of the near-end noise power. With the noise 30 dB below
       the far end at ERL 6 dB, the narrowband channel of
       ``dtd_fresh_delay`` fell below 30 dB in its lowest 10 ms window after
       1 s, with no double talk and model and RTL in agreement.
     - Minor
     - Once the tracking ERLE has not risen by more than FINE_RISE for
       FINE_STEP.TIME tracking samples, the step drops to MU_FINE
       (three eighths of MU at reset) until a clear, divergence or
       echo-path change. The raised step wins over it.
     - ``dtd_fresh_delay`` reaches 30.6 and 30.4 dB in the lowest window
       after 1 s at that noise level. ``dtd_fine`` reads ``CH_STATE.FINE``
       against the model through a clear, an echo-path change and a
       ``MU_FINE`` above MU, and checks that the step of every sample follows
       the flags. ``ipnlms_float`` takes the step of every sample from the
       dumps of ``erle``.

The fine step was later worked through against the specification for a
change of FINE_STEP or FINE_RISE at a strobe in the middle of a count, a
clear requested while the channel is held and then performed, a bypass or a
tone disable on the record that sets the flag, an echo-path change while the
flag is set, an echo-path change and a divergence on one sample, a reset, and
a channel disabled and enabled again. None of these cases failed.

Comfort-noise level over quiet and low-pass backgrounds
-------------------------------------------------------

These faults were found by ``cng_level_low``, which missed the 2 dB target in
6 of its 24 cases, all with a background through a one-pole low-pass filter at
0.99: +3.89 and +2.75 dB at -80 dBm0, +2.34 dB at -70 dBm0 wideband, and
-4.21, -2.81 and -3.37 dB at -60 and -40 dBm0. The block and the model agreed
on every sample. The fixes changed the specified arithmetic of the processor
and the refit, and with them every case is within -1.23 to +1.33 dB (seed 1).

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - ``ps`` averages 64 samples, so over a background with a pole at 0.99 it
       exceeds twice its mean in about 30% of the far-quiet samples. The
       qualification at 3 dB dropped that upper tail, and ``bg`` read 2 to
       3.6 dB low.
     - Serious
     - A far-quiet sample qualifies up to 9 dB above ``bg``.
     - ``cng_level_low``, ``cng_level``
   * - L2
     - At -80 dBm0 ``ps`` is about 170 units, so the floor of the leak added
       up to 0.75 dB, and the floor of the step toward ``ps`` with SMOOTH 8
       moved ``bg`` down by one unit whenever ``ps`` was below it but up only
       when ``ps`` was 256 units above it.
     - Serious
     - ``ps`` and ``bg`` carry 6 fractional bits (43 bits).
     - ``cng_level_low``
   * - L3
     - The filter state was rounded to 16 bits at every sample, and a
       low-pass fit amplifies that rounding noise by up to 1/rho. At -80 and
       -70 dBm0 it added 2 to 7 dB. ``g`` was 1 to 3 at -80 dBm0 with a
       low-pass fit, so its floor alone cost up to 4 dB.
     - Serious
     - The excitation and the filter state carry 6 fractional bits, only the
       output is rounded to 16 bits, and ``g`` has 24 bits instead of 19.
       The square root takes 5 more cycles, so a refit ends at most 254
       cycles after its closing record.
     - ``cng_level_low``, ``cng_check`` (comfort-noise power of each fit
       against ``B/4096``), ``refit``
   * - L4
     - ``bg`` follows only the last few hundred samples, and the fit played
       through a far-end spurt took the value at the end of the last block
       before it. Over a background with a pole at 0.99 that value scatters
       by 2 dB and more from block to block.
     - Serious
     - The refit folds ``bg`` of every block with enough qualifying samples
       into a smoothed level ``B`` with the shift 2, held with ``S``, and
       takes the gain from ``B``.
     - ``cng_level_low``, ``refit`` and ``cng_check`` (the chain of ``B``
       across refits)

Background after silence, x'Gx precision and unit budgets
---------------------------------------------------------

These faults were found after the block had been laid out. B1, B2 and B5 to B10
changed the specified arithmetic, B3 the layout constraints and B4 a bound
checker.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A channel whose Sin is digitally silent for its first 128 far-quiet
       samples keeps ``bg`` at zero. No later sample qualifies against a zero
       ``bg``, which then rises by about 1/4096 per far-quiet sample, so a
       background of -45 dBm0 that appears after 1 s of silence played as
       silence for 11 s narrowband and 6 s wideband.
     - Serious
     - A far-quiet sample that leaves ``bg`` below 2^7 sets ``seen`` to
       zero, so a background after digital silence is taken from ``ps`` for
       its first 128 far-quiet samples, as after a restart.
     - ``cng_after_silence`` (within 2 dB from 0.5 s after the background
       appears), ``nlp``
   * - B2
     - ``q_l`` dropped the fraction of ``|h_l x(n-l)|`` before the second
       product, so every tap with ``|h_l x(n-l)|`` below one sample unit
       added nothing to Q(n). At a white far end of -25 dBm0 the fixed-point
       ERLE lagged the floating-point IPNLMS by up to 1.22 dB in a 10 ms
       window during convergence.
     - Serious
     - ``q_l = (|p_l| * |x(n-l)|) >> 23``, formed by two partial products in
       the existing weighting stage, so the record keeps its cycle.
     - ``erle_low`` and ``ipnlms_float`` at -25 dBm0, ``erle`` at -15 dBFS,
       ``filt_mem``
   * - B3
     - The unit runs excluded every path from a unit input to a unit output.
       Besides ``rec_ready`` to ``rec_taken`` in ``mh_filt``, that removed the
       idle flags through ``mh_norm``, ``nlp_busy`` through ``mh_frame``, and
       the active channel configuration through ``mh_frame`` and ``mh_tone``,
       which were then timed only before placement by ``make synth``.
     - Serious
     - Each feed-through port has its own arrival time, split along its
       chain, and no path is excluded.
     - ``make pnr`` of every unit at both corners
   * - B4
     - ``a_fine_rise_flat`` and ``a_fine_rise_settled`` took the smallest
       FINE_STEP.TIME and TRACK from adapting records only. A legal write of
       either field followed by a record that does not adapt raised the fine
       flag as specified, and the checker stopped the run.
     - Minor
     - The bounds take the configuration of every record that is not
       missing. The counts stay on adapting records.
     - ``dtd_fine_config``
   * - B5
     - Near-end speech in the seed samples after a restart or after digital
       silence set ``bg`` at the speech level, where it kept qualifying, and
       the blocks folded it into ``B``. Once the speech stopped, ``bg`` fell
       with the shift SMOOTH and ``B`` a quarter of the way per block, so a
       far-end spurt 0.2 s after 0.4 s of speech 25 dB above a -45 dBm0
       background got comfort noise 8.7 dB (narrowband) and 4.6 dB (wideband)
       above the background.
     - Serious
     - A long run of far-quiet samples with ``ps`` more than 9 dB below the
       level starts the seed again, and a block that holds a seed sample
       clears ``shaped`` at its refit, so the next qualifying block starts
       ``B`` and ``S`` from the new level.
     - ``cng_after_speech`` at the small size and on the model alone at the
       shipped size in ``selftest``, ``nlp`` and ``nlpwide`` (seeds started
       by a drop)
   * - B6
     - The run of B5 compared ``ps`` with ``bg`` alone. With SMOOTH 6, ``bg``
       followed ``ps`` too closely for the 9 dB to build up, while ``B``
       still held the speech level, so the same input with speech at
       -10 dBm0 got +12.2 dB (narrowband) and +11.0 dB (wideband) in the
       first spurt, and with SMOOTH 7 and speech at -25 dBm0 +2.3 dB
       narrowband.
     - Serious
     - The run compares ``ps`` with the larger of ``bg`` and the level of the
       fit in effect (``Bf``, ``B >> 11`` of its refit), and it is 511
       samples long, so the dips of a low-pass background do not complete
       it.
     - ``cng_loud_speech`` and ``cng_soft_speech`` at the small size, the
       same inputs in ``selftest`` at the shipped size, ``nlp`` and
       ``nlpwide`` (runs below ``Bf`` alone), ``refit`` (``done_level``)
   * - B7
     - After speech 50 dB or more above the background, the seed that the
       run started took ``ps`` while it was still falling. With a large
       SMOOTH, ``bg`` stayed there: +3.3 dB 1.95 s after speech 55 dB above
       the background at SMOOTH 16, and +6.9 dB after 60 dB.
     - Serious
     - The first 1,023 far-quiet samples after a seed start are settling
       samples, which move ``bg`` with a shift of at most 4 and mark their
       block as seeded, so ``B`` and ``S`` start from a settled level.
     - ``selftest`` (speech 60 dB above a -70 dBm0 background at SMOOTH 12),
       ``nlp`` and ``nlpwide``
   * - B8
     - Conversation after a restart in near-end speech: near-end turns of 1
       to 3 s (bursts 15 to 35 dB above the background, pauses of 20 to
       200 ms) alternate with far-end turns. The rise of ``bg`` by about
       1/4096 per far-quiet sample above the bound and the tails of the
       bursts that still qualified raised ``bg`` and ``B`` by less than the
       9 dB that the run needed. A far-end turn 0.15 s after 1 s of speech
       25 dB above a -45 dBm0 background got +3.5 to +3.8 dB narrowband at
       SMOOTH 8 and +7.8 to +8.5 dB at SMOOTH 12, and in a model of the
       specification up to half of the far-end turns of a conversation
       missed 2 dB at SMOOTH 12.
     - Serious
     - A far-quiet sample above the bound leaves ``bg`` unchanged and sets
       ``held``, and no sample qualifies until ``ps`` is back within 3 dB
       of ``bg``. After the settling samples the bound also applies against
       the level of the fit in effect, so that a fast ``bg`` cannot climb
       with the onset of speech. A background that rises by more than 9 dB
       is taken by the ``stale`` limit: 4 s of far-quiet samples without a
       qualifying one start the seed.
     - ``cng_turn_after_speech`` (both scripts at SMOOTH 8 and 12),
       ``selftest`` (the same at the shipped size and a random conversation
       at SMOOTH 8 and 12), ``nlp`` and ``nlpwide`` (``held``, the bound
       against the fit, ``stale``)
   * - B9
     - The settling samples follow the near end whatever it sends, and a
       seed takes it directly. At SMOOTH 12 or more, speech in them left
       ``bg`` where they ended, and it returned from there with the shift
       SMOOTH. 0.4 s of speech 6 dB above a -45 dBm0 background that a seed
       or the settling samples took left +5.6 to +7.8 dB in far-end spurts
       0.2 to 1.2 s after it at SMOOTH 16, and a restart in speech 30 dB
       above the background that ended 538 to 698 far-quiet samples after
       the seed start left +8.6 dB 1 s later.
     - Serious
     - The first 16,383 far-quiet samples after a seed start are trial
       samples, in which a run of 64 ms with ``ps`` more than 3 dB below the
       level starts the seed again. After the settling samples their shift
       grows from 8 with the count (``4 + msb(seen - 1007)``), so that a level
       left by the settling samples does not stay at a large SMOOTH.
     - ``cng_soft_seed`` (the 0.4 s cases at the seed, after digital
       silence and in the settling samples, SMOOTH 16), ``selftest`` (the
       same and the settled case at the shipped size), ``nlp`` and
       ``nlpwide`` (trial threshold and shift). The restart in speech that
       ends in the settling samples was run on a model only (within 1.7 dB)
   * - B10
     - With the settling samples, the dips of ``bg`` over a quiet low-pass
       background (a pole at 0.99, -86 to -90 dBm0) fell below the 2^10
       floor of digital silence and started the seed 3 to 4 times as often,
       and the level was more than 2 dB off 48% of the time against 21%.
     - Minor
     - The floor is 2^7. During digital silence ``ps`` settles at 63 or
       below, so it still starts the seed on every far-quiet sample.
     - ``cng_after_silence`` and ``nlp`` (digital silence), a model run of
       the quiet case (not a test of the list)

Background tracker after speech
-------------------------------

The fixes of B8 and B9 were reviewed in the same way, against a behavioural
model of the specification written by a reviewer from its text alone. B11, B12 and
B15 changed the specification before the RTL was written. B12 and B13 were
fixed later by the excursions of the background tracker, and B14 is listed in
the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B11
     - The first trial run needed ``ps`` only 1 dB below the level, over 511
       samples in both modes. Over a steady background with a pole at 0.99
       at SMOOTH 8 the dips of ``ps`` completed such runs every 0.2 to 1 s,
       and every seed that they started began a new trial (30 starts in 30 s
       narrowband at -40 dBm0, 63 wideband). The level was more than 2 dB off
       33% of the time, against 26% with no trial run.
     - Serious
     - The trial threshold is 3 dB and the run is 64 ms in both modes (511
       samples narrowband, 1,023 wideband). In a model of the specification
       the same background started the seed once in 30 s narrowband and never
       wideband, and the level was off as often as with no trial run.
     - ``nlp`` and ``nlpwide`` (trial threshold and run length), a model run
       (not a test of the list)
   * - B12
     - With the ``stale`` limit at 2 s, near-end speech that went on for 2 s
       without a pause of about 46 ms started the seed, which took the
       speech. A far-end turn that began within 64 ms of the end of the
       speech played the speech level for its length (+18 dB after speech
       20 dB above the background, +48 dB after 50 dB, narrowband). A
       limit of 4 s moved the fault to longer speech (+22.5 dB 50 ms after
       5 s of speech 25 dB above the background) and left a background
       that rose by more than 9 dB at the old level for 4 s.
     - Serious
     - The seed that ``stale`` starts during an excursion keeps ``base``,
       the level from before the excursion, and when ``ps`` falls 9 dB
       below the speech level ``bg`` falls back to it at once and the blocks
       of the fall refit. The limit is 2 s narrowband and 1 s wideband, so a
       rise of the background is taken within that time.
     - ``cng_long_speech`` and ``cng_background_rise`` at 2 channels of 8
       taps, the same inputs on the model at the shipped size (``selftest``),
       ``nlp`` and ``nlpwide`` (the limit, the fall and its end)
   * - B13
     - Near-end speech with a syllable envelope (4 Hz, valleys 15 dB deep)
       12 to 15 dB above the background. ``bg`` follows the slow onsets
       within the bound, and ``B`` with them. A far-end turn 50 ms after 1 s
       of such speech got +11.6 dB at SMOOTH 8, and +6.3 to +10.1 dB at
       SMOOTH 8, 10 and 12 with the tracker that fixed B8 and B9.
     - Serious
     - An excursion that lasts 31 blocks or more returns ``bg`` to ``base``
       when ``ps`` comes back to it, so the level that the onsets built up is
       dropped when the speech stops. SMOOTH below 8 is still open (README
       known issues).
     - ``cng_syllables`` at 2 channels of 8 taps, the same inputs on the
       model at the shipped size (``selftest``), ``nlp`` and ``nlpwide`` (the
       return)
   * - B14
     - ``(ps - bg) >>> shift`` floors, so once ``2^shift`` exceeds
       ``ps - bg`` a qualifying sample no longer raises ``bg``, and ``bg``
       settles near the lower values of ``ps``. At -80 dBm0 and SMOOTH 14 the
       median level was 1.5 dB low over a white background, 3.1 dB with a
       pole at 0.9 and 8.7 dB with a pole at 0.99.
     - Minor
     - None (README known issues). It was there before B8 and B9.
     - None
   * - B15
     - The text said that every test of a record used the fields as the
       record found them, while the pseudo-code forms ``q`` from ``held`` and
       ``start`` from ``low`` and ``stale`` after their update.
     - Minor
     - The text states the order of the pseudo-code.
     - ``nlp`` (the bench follows the pseudo-code)

Excursions of the background
----------------------------

The fix of B12 and B13 was reviewed twice against an independent behavioural
model of the specification, written from its text alone, at the shipped tail
lengths, with white and one-pole low-pass backgrounds, steps of the background
and many shapes of near-end speech. B16 to B18 changed the specification
before the RTL was finished. The cases that remain open are in the README's
known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B16
     - ``base`` was also taken on seed samples, where ``bg`` equals ``ps``.
       Over a steady background with a pole at 0.99 a seed in a dip of
       ``ps`` left ``base`` several dB low, and every later return snapped
       ``bg`` down to it (4 to 10 dB low narrowband at SMOOTH 12 and 16).
     - Serious
     - ``base`` is taken only after the settling samples and only with
       ``ps`` within 3 dB below ``bg``. A seed start clears it, and no
       excursion starts while it is 0.
     - ``nlp`` and ``nlpwide`` (the calm rule and the cleared base),
       ``cng_level_low``
   * - B17
     - After a rise of a low-pass background by more than 9 dB, which the
       ``stale`` seed took, a dip of ``ps`` 9 dB below the new level fired
       the fall to the old ``base``, and the sample after the fall was held
       for another 2 s (20 dB low in some runs).
     - Serious
     - A fall that ends with ``ps`` still 9 dB above ``bg`` starts the seed
       again with the excursion kept (``again``).
     - ``nlp`` and ``nlpwide`` (the ``again`` seed)
   * - B18
     - ``span`` counted every block closed during an excursion, so a far-end
       turn of 310 ms or more let the next dip of ``ps`` to ``base`` snap
       ``bg`` down although nothing had raised it.
     - Minor
     - ``span`` counts only blocks with a qualifying or held sample.
     - ``nlp`` (a block closed while away with no qualifying or held
       sample)
