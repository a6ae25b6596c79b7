Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had
only the requirements and the plan, and again later against the plan and the
requirements. Each finding below is a concrete failing case. The table gives
its severity, the fix now in the specification and the test or run that covers
it. Tests are the ``make test`` test names.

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
     - ``small_wideband``, ``frame_load_wb``
   * - R2
     - RAM-held state after reset is garbage, so old coefficients and history
       leak into the first samples of a channel.
     - Serious
     - Reset, enable and mode change restart the channel: history is masked by
       a fill count, energy is zeroed and the coefficients are clear-pending.
     - ``basic`` and every test from random initial state, ``enable_disable``
   * - R3
     - Subframe 1 beats that arrive before the strobe which makes a channel
       wideband are discarded as unexpected, so the first wideband frame
       outputs zeros.
     - Serious
     - Every beat is stored with a written bit and entries are sorted at the
       swap by the configuration that becomes active there.
     - ``mode_switch_all``, ``enable_disable``
   * - R4
     - A disabled or narrowbanded channel replays stale output entries in its
       slots for ever.
     - Serious
     - Every valid bit of the new write half is cleared at each accepted strobe,
       and both halves at reset.
     - ``enable_disable``
   * - R5
     - A clear requested during double talk or a tone disable writes the taps
       of a frozen or disabled channel.
     - Serious
     - A clear only sets clear-pending. It is performed by the first pass that
       is neither disabled nor frozen. Precedence is disable, freeze, clear,
       adapt.
     - ``clear_while_frozen``, and the tap-write invariant checker in every
       top-level run. ``dtd_echo_jump`` for the echo-path jump during double
       talk and ``tone_release`` for a commanded clear during a tone disable.
   * - R6
     - Background level measured while residual echo is present reads about
       14 dB high, so comfort noise is too loud.
     - Serious
     - Background and autocorrelations are taken only in near-end silence with
       the far end inactive for a whole tail.
     - ``cng_level``
   * - R7
     - The frame budget omitted the tail of the last record, strobe
       registering and pass parity.
     - Minor
     - Budget corrected. The frame load is measured.
     - ``frame_load_wb``
   * - R8
     - A beat held across a stall completes late, so slots measured at the
       handshake move.
     - Minor
     - A slot is the cycle in which tvalid rises. Late handshakes are counted.
     - ``long_stall``, slot checker in every top-level run
   * - R9
     - With a silent far end the correlation test never confirms double talk
       and ERLE tracking reports an echo-path change.
     - Minor
     - Adaptation freezes while the far end is inactive, the double-talk flag
       is clear and every tracker holds, and the correlation test confirms an
       echo estimate with no power.
     - ``clipped_near_silent_far``, ``dtd_clipped_silent_far``
   * - R10
     - At an ERL of 20 dB the conventional ERLE is capped near 30 dB by the
       near-end noise.
     - Minor
     - The target ERLE removes the plant's noise from the residual.
     - ``erle``
   * - R11
     - An asynchronous frame sync moves every slot by a cycle.
     - Minor
     - The strobe is synchronous and registered once.
     - Slot checker in every top-level run
   * - R12
     - Clearing a counter against its snapshot loses or repeats counts.
     - Minor
     - Superseded by S5: counters have no clear.
     - ``port_errors``, ``random_traffic``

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
       voiced speech: with seven pulses in the window a dominant tap is
       corrected about 18 times over.
     - Serious
     - The step uses the true x'Gx, formed from E(n) and the pass sum of
       ``|h| x^2``. The floating-point reference uses the same equations.
     - ``pulse_far_end``, ``erle``
   * - S2
     - A 10 ms block with a single qualifying sample gives an unstable or flat
       comfort-noise filter.
     - Serious
     - Lag products count only when both samples qualify. A minimum count of
       qualifying samples and a reflection-coefficient guard keep the previous
       fit.
     - ``nlp`` (blocks below MIN_QUALIFY), ``refit`` (guard trips at every
       order), ``cng_tone_background``
   * - S3
     - A gap in Sin drives the ERLE estimate negative and the divergence clear
       erases a converged filter.
     - Serious
     - Every tracker holds on a sample with a missing input.
     - ``dtd_sin_gap``
   * - S4
     - A phase reversal in the middle of a Goertzel block cancels that block,
       so no reversal is ever seen.
     - Serious
     - A single weak block inside a tone is bridged by comparing the blocks on
       either side.
     - ``tone_detect`` (every reversal in the middle of a block)
   * - S5
     - Clearing a live counter after reading its snapshot loses the events in
       between, or counts them twice.
     - Minor
     - Counters are free-running and have no clear.
     - ``port_errors``, ``random_traffic``

Third review
------------

The nonlinear processor, the tail order and the detector rules were reviewed
against the requirements and the extended plan before the units were
integrated. The last two rows were found while the detector was integrated at
the top level.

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
     - ``cng_level`` (coloured background), ``cng_check``
   * - T2
     - Before the first refit of a channel whose far end talks first, the gate
       closes onto a filter with zero gain and Sout is digital silence.
     - Serious
     - The gate closes only once a refit has set the level.
     - ``nlp``, ``cng_refit_timing``
   * - T3
     - At two channels of eight taps the engine can go idle before the
       processor has written the context of its last record, so a restart at
       the next strobe meets unfinished work.
     - Serious
     - ``nlp_busy`` covers every record from ``rec_taken`` to its last context
       write, and any refit it starts.
     - ``nlp``, ``make formal`` (idle cover with ``nlp_busy``)
   * - T4
     - A background that falls to silence, or a block rejected by the guard,
       keeps the old comfort-noise level.
     - Minor
     - A block with enough qualifying samples always sets the level, with a
       flat filter when a step is rejected or the channel has no average yet.
     - ``nlp``, ``refit``
   * - T5
     - A zero FADE or RELEASE never finishes its switch, so a bypass never
       reaches Sin.
     - Minor
     - A zero step is taken as a whole step.
     - ``nlp`` (random ramp steps, zero ATTACK included)
   * - T6
     - A unit that writes no flags for a missing record may omit its done
       pulse, which stalls the channel's next pass and the frame.
     - Minor
     - Every tail unit pulses done and stat once for every record.
     - Bound checkers of ``mh_dtd``, ``mh_tone`` and ``mh_nlp`` in every run
   * - T7
     - After a clear, the echo estimate is zero, so the correlation test
       confirms every Geigel hit. At an ERL of 6 to 8 dB the echo alone hits,
       and a 32-tap channel reached 0.6 dB ERLE after 150 ms.
     - Serious
     - A hit is confirmed only once the channel's ERLE has reached TRAINED.
     - ``dtd_double_talk``, ``erle``, ``basic``
   * - T8
     - A clear requested while a channel is held leaves it clear-pending with
       zero coefficients, so hits confirm and the clear waits for the
       hangover after the hold ends.
     - Minor
     - No hit is confirmed on a pass with zero coefficients.
     - ``clear_while_frozen``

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
       deviation of 0.11 around their true value, so ``cng_level`` measured
       lag 1 of the comfort noise at -0.242, -0.059 and +0.072 on seeds 1 to
       3 against a white background, and lag 2 up to 0.187 off on a coloured
       one, against a limit of 0.1. The arithmetic has no bias.
     - Serious
     - Every block with enough qualifying samples is normalized and folded
       into a recursive average with the shift 3, and the fit is taken from
       the average. The level still comes from ``bg``.
     - ``cng_level``, ``refit``, ``nlp``
   * - C2
     - The refit engine promised its result 1,000 cycles after its start,
       which comes 10 cycles after the closing record, so the bound of 1,000
       cycles from the record held only by the measured worst case.
     - Minor
     - The refit takes at most 233 cycles from its request plus one cycle for
       each of its six reciprocal requests, because the step computation
       holds the reciprocal for single cycles only. The bound from the record
       is 249 cycles.
     - Bound checkers of ``mh_nlp``, ``mh_nlp_refit`` and the reciprocal port
       of ``mh_norm`` in every top-level run
