// Requests that meet

`include "mh_defs.vh"

// Cycle counts are longint and sizes int, and the mix is intended throughout
/* verilator lint_off WIDTHEXPAND */

package mh_tb_meet_tests_pkg;

  import mh_ref_pkg::*;
  import mh_ref_nlp_pkg::*;
  import mh_plant_pkg::*;
  import mh_tb_pkg::*;
  import mh_tb_tests_pkg::*;
  import mh_tb_det_tests_pkg::*;
  import mh_tb_nlp_tests_pkg::*;

  // Channel requests that meet at one strobe or in one pass
  class mh_tb_test_meet_channel extends mh_tb_nlp_test;
    localparam int Waiting = 0;
    localparam int Fitted = 1;
    localparam int Diverging = 2;
    localparam int Repeated = 3;
    localparam int Restarted = 4;
    localparam int Unexpected = 5;
    localparam int Missing = 6;
    localparam int Illegal = 9;
    localparam int DivergeClears = 3;
    localparam int FrameLimit = 200;

    // MIN_QUALIFY of 16, so the first block after a silent start refits, and a
    // divergence on the second tracking sample after every clear
    localparam bit [31:0] BackgroundShort = 32'h0010_0008;
    localparam bit [31:0] DivergeEarly = 32'h0002_7FFF;

    bit [31:0] enable;
    bit [31:0] wideband;
    longint restart_waiting_frame;
    longint restart_fitted_frame;
    int diverge_clears;
    bit repeat_done;
    bit restart_clear_done;
    bit protocol_done;
    bit flag_done;

    function new();
      super.new("meet_channel");
      restart_waiting_frame = -1;
      restart_fitted_frame = -1;
      diverge_clears = 0;
      repeat_done = 1'b0;
      restart_clear_done = 1'b0;
      protocol_done = 1'b0;
      flag_done = 1'b0;
    endfunction

    virtual function void configure();
      super.configure();
      frames = FrameLimit;
      half_period();
      set_watchdog(frames);
    endfunction

    function bit finished();
      return restart_waiting_frame >= 0 && restart_fitted_frame >= 0 &&
          diverge_clears >= DivergeClears && repeat_done && restart_clear_done && protocol_done &&
          flag_done;
    endfunction

    // Toggle a channel's wideband bit, which restarts it at the next strobe
    task toggle_wideband(int channel);
      wideband[channel] = !wideband[channel];
      write_check(`MH_REG_CH_WIDEBAND, wideband);
      env.traffic.send_wideband = wideband;
    endtask

    // A restart at the strobe that would install the channel's new fit
    task restart_waiting();
      mh_ref_nlp nlp;
      nlp = model_of(Waiting);
      if (restart_waiting_frame >= 0 || !nlp.pending) return;
      note($sformatf("frame %0d: channel %0d refit waits for its strobe, restarting the channel",
                     frame_number(), Waiting));
      toggle_wideband(Waiting);
      restart_waiting_frame = frame_number();
    endtask

    // The restart wins, so the channel reads no fit after it
    task check_discarded();
      bit [31:0] state;
      read(channel_reg(Waiting, `MH_REG_CH_STATE), state);
      check(!state[`MH_STATE_CNG_FIT], $sformatf(
            "channel %0d reads CNG_FIT after its restart discarded the waiting fit", Waiting));
    endtask

    // A restart of a channel that plays a fit
    task restart_fitted();
      if (restart_fitted_frame >= 0 || !model_of(Fitted).fit) return;
      note($sformatf("frame %0d: channel %0d has a fit, restarting the channel", frame_number(),
                     Fitted));
      toggle_wideband(Fitted);
      restart_fitted_frame = frame_number();
    endtask

    // CH_CLEAR at the strobe after a divergence, so the clearing pass finds both
    task clear_after_divergence();
      if (diverge_clears >= DivergeClears || frame_number() < 8) return;
      if (!env.frame.channel_model[Diverging].clear_pending_flag) return;
      note($sformatf("frame %0d: channel %0d diverged, requesting a clear as well", frame_number(),
                     Diverging));
      write(`MH_REG_CH_CLEAR, 32'h1 << Diverging);
      diverge_clears++;
    endtask

    // A clear request written again in T0, while the first one is taken
    task clear_in_t0();
      bit [31:0] value;
      longint t0;
      if (repeat_done || frame_number() < 12) return;
      note($sformatf("frame %0d: CH_CLEAR of channel %0d before and in T0", frame_number(),
                     Repeated));
      write(`MH_REG_CH_CLEAR, 32'h1 << Repeated);
      t0 = env.next_t0();
      write_at(`MH_REG_CH_CLEAR, 32'h1 << Repeated, t0);
      wait_until(t0 + 4);
      read(`MH_REG_CH_CLEAR, value);
      check(value[Repeated], "CH_CLEAR written in T0 is not pending after the strobe");
      wait_frames(1);
      read(`MH_REG_CH_CLEAR, value);
      check(!value[Repeated], "CH_CLEAR written in T0 is still pending a strobe later");
      repeat_done = 1'b1;
    endtask

    // A clear and a restart of one channel at the strobe whose frame closes its block
    task clear_with_restart();
      if (restart_clear_done || frame_number() % PhaseFrames != Restarted) return;
      if (frame_number() < PhaseFrames) return;
      note($sformatf("frame %0d: CH_CLEAR and a restart of channel %0d at one strobe",
                     frame_number(), Restarted));
      write(`MH_REG_CH_CLEAR, 32'h1 << Restarted);
      toggle_wideband(Restarted);
      restart_clear_done = 1'b1;
    endtask

    // Remove the queued Rin beat of one entry, so the next swap finds it missing
    function bit remove_rin(int channel);
      for (int i = env.source[Rin].queue.size() - 1; i >= 0; i--) begin
        if (env.source[Rin].queue[i].user == {5'(channel), 1'b0}) begin
          env.source[Rin].queue.delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // W1C of a channel flag in the cycle in which a missing sample sets it
    task flag_against_clear();
      bit [31:0] value;
      longint t0;
      if (flag_done || frame_number() < 30) return;
      t0 = env.next_t0();
      if (env.now + 20 > t0 || !remove_rin(Missing)) return;
      note($sformatf("frame %0d: UNDERRUN_FLAGS cleared in cycle %0d, as the swap sets it",
                     frame_number(), t0 + 1));
      write_at(`MH_REG_UNDERRUN_FLAGS, 32'h1 << Missing, t0 + 1);
      read(`MH_REG_UNDERRUN_FLAGS, value);
      check(value[Missing], "UNDERRUN_FLAGS cleared by a W1C in the cycle of its set");
      write(`MH_REG_UNDERRUN_FLAGS, 32'h1 << Missing);
      read(`MH_REG_UNDERRUN_FLAGS, value);
      check(!value[Missing], "UNDERRUN_FLAGS still set after a later W1C");
      flag_done = 1'b1;
    endtask

    // Illegal beats on both streams in T0 of a strobe that also sorts an unexpected entry
    task protocol_three();
      bit [31:0] count_before;
      bit [31:0] count_after;
      longint t0;
      mh_tb_apb_op first;
      mh_tb_apb_op second;
      if (protocol_done || frame_number() < 24) return;
      t0 = env.next_t0();
      if (env.now + 20 > t0 - 1200) return;
      note($sformatf("frame %0d: three protocol errors land at the end of cycle %0d",
                     frame_number(), t0 + 1));
      env.add_beat(Rin, t0 - 1200, Unexpected, 1, 16'h0E0E);
      env.add_beat(Rin, t0, Illegal, 0, 16'h0BAD);
      env.add_beat(Sin, t0, Illegal, 1, 16'h0BAD);
      wait_apb_idle();
      first  = env.queue_apb(1'b0, `MH_REG_PROTOCOL_COUNT, 0, t0 + 1);
      second = env.queue_apb(1'b0, `MH_REG_PROTOCOL_COUNT, 0, t0 + 3);
      wait_done(second);
      count_before = first.rdata;
      count_after  = second.rdata;
      check(first.done_cycle == t0 + 1 && second.done_cycle == t0 + 3,
            "PROTOCOL_COUNT reads off their cycles");
      check(count_after == count_before + 3, $sformatf(
            "PROTOCOL_COUNT read %0d in T0 + 1 and %0d in T0 + 3, expected an increase of 3",
            count_before, count_after));
      protocol_done = 1'b1;
    endtask

    virtual task run();
      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Silent far ends for the refits, a talking one for the divergence
      use_nlp_plant(Waiting, FarSilence, 10.0, 1.0, 1'b0, 45.0, NoiseWhite);
      use_nlp_plant(Fitted, FarSilence, 10.0, 1.0, 1'b0, 45.0, NoiseColoured);
      use_plant(Diverging, FarWhite, -15.0, 10.0, 1.0, 1'b0, 50.0);
      enable = 32'h7F;
      wideband = 32'h00;
      set_channels(enable, wideband, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, 32'h03);
      write_check(`MH_REG_NLP_BACKGROUND, BackgroundShort);
      write_check(`MH_REG_DIVERGE, DivergeEarly);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      start_run();

      // Place each case as the model reaches its state
      while (frame_number() < FrameLimit && !finished()) begin
        wait_frames(1);
        wait_cycles(200);
        restart_waiting();
        restart_fitted();
        clear_after_divergence();
        clear_in_t0();
        clear_with_restart();
        protocol_three();
        flag_against_clear();
        if (frame_number() % 20 == 0) check_quiet($sformatf("frame %0d", frame_number()));
      end
      wait_frames(3);
      check_quiet("end");
      if (restart_waiting_frame >= 0) check_discarded();

      // Every case must have been placed, and the restarts must have won
      check(restart_waiting_frame >= 0, "no refit of channel 0 waited for its strobe");
      check(restart_fitted_frame >= 0, "channel 1 never had a fit");
      check(diverge_clears == DivergeClears, $sformatf(
            "only %0d clears met a divergence", diverge_clears));
      check(repeat_done && restart_clear_done && protocol_done && flag_done,
            "a register case was not placed");
      note($sformatf("channel 0 restarted in frame %0d, channel 1 in frame %0d, %0d clears met a divergence",
                     restart_waiting_frame, restart_fitted_frame, diverge_clears));
      for (int c = Waiting; c <= Fitted; c++) begin
        note($sformatf("channel %0d refits: skipped %0d, accepted %0d, installed %0d", c,
                       model_of(c).refits[FitSkipped], model_of(c).refits[FitAccepted],
                       model_of(c).installs));
      end
    endtask
  endclass

  // CH_CLEAR taken while confirmed double talk holds the channel
  class mh_tb_test_clear_in_double_talk extends mh_tb_det_test;
    localparam int HangLeft = 100;
    localparam int TrainLimit = 1600;
    localparam int TalkLimit = 1600;
    localparam int AfterFrames = 40;

    // Sample index of the first pass with the request taken, and of the clearing pass
    int requested[2];
    int cleared[2];
    int snapshot_count[2];
    bit [31:0] erle_baseline[2];
    bit baseline_read[2];
    int held_reads[2];
    bit done_reading[2];
    int coef_before[2][$];
    int coef_changes[2];

    function new();
      super.new("clear_in_double_talk");
      for (int c = 0; c < 2; c++) begin
        requested[c] = -1;
        cleared[c] = -1;
        snapshot_count[c] = 0;
        erle_baseline[c] = 0;
        baseline_read[c] = 1'b0;
        held_reads[c] = 0;
        done_reading[c] = 1'b0;
        coef_changes[c] = 0;
      end
    endfunction

    virtual function void configure();
      super.configure();
      enable = 32'h03;
      wideband = 32'h02;
      fit_period(enable, wideband);
      frames = TrainLimit + TalkLimit + AfterFrames;
      set_watchdog(frames);
    endfunction

    // Trained once the detector's peak has reached TRAINED, so Geigel hits can be confirmed
    function bit trained(int channel);
      return env.frame.channel_model[channel].dtd.peak >=
          int'(env.regs.active[`MH_REG_DTD_NCC] >> 24) * 256;
    endfunction

    // Held now, with most of the hangover still to come
    function bit held_long(int channel);
      return watch.count(channel) > 0 && watch.samples[channel][$].dt &&
          env.frame.channel_model[channel].dtd.hang >= HangLeft;
    endfunction

    // Request the clear and keep the model's taps
    task request_clear(int channel);
      mh_ref_channel model;
      model = env.frame.channel_model[channel];
      requested[channel] = watch.count(channel);
      coef_before[channel].delete();
      for (int l = 0; l < model.taps; l++) coef_before[channel].push_back(model.coef(l));
      write(`MH_REG_CH_CLEAR, 32'h1 << channel);
      note($sformatf(
           "frame %0d: CH_CLEAR of channel %0d in double talk, hangover %0d, first pass with it sample %0d",
           frame_number(), channel, model.dtd.hang, requested[channel]));
    endtask

    // The model writes no tap while the clear is held
    function void follow_coefficients(int channel);
      mh_ref_channel model;
      model = env.frame.channel_model[channel];
      if (requested[channel] < 0 || !model.clear_pending_flag) return;
      foreach (coef_before[channel][l]) begin
        if (model.coef(l) != coef_before[channel][l]) coef_changes[channel]++;
      end
    endfunction

    // The snapshot of the last sample of the frame before, against the held stretch
    task read_stretch(int channel);
      bit [31:0] state;
      bit [31:0] l1;
      bit [31:0] erle;
      int last;
      last = snapshot_count[channel] - 1;
      snapshot_count[channel] = watch.count(channel);
      if (requested[channel] < 0 || done_reading[channel] || last < requested[channel] - 1) return;
      read_channel(channel, state, l1);
      read(channel_reg(channel, `MH_REG_CH_ERLE), erle);
      if (last == requested[channel] - 1) begin
        check(state[`MH_STATE_DOUBLE_TALK], $sformatf(
              "channel %0d: CH_STATE %s before the clear, expected DOUBLE_TALK", channel,
              mh_tb_hex(state)));
        erle_baseline[channel] = erle;
        baseline_read[channel] = 1'b1;
      end else if (watch.samples[channel][last].mode == ModeHoldZero) begin
        held_reads[channel]++;
        check(mode_of(state) == `MH_MODE_HOLD_ZERO && state[`MH_STATE_CLEAR_PENDING], $sformatf(
              "channel %0d: CH_STATE %s in the held stretch, expected HOLD_ZERO with CLEAR_PENDING",
              channel, mh_tb_hex(state)));
        check(l1 == 0, $sformatf("channel %0d: CH_L1 %s with the clear pending", channel,
                                 mh_tb_hex(l1)));
        check(!baseline_read[channel] || erle == erle_baseline[channel], $sformatf(
              "channel %0d: CH_ERLE %s in the held stretch, %s before the clear", channel,
              mh_tb_hex(erle), mh_tb_hex(erle_baseline[channel])));
      end else begin
        check(!state[`MH_STATE_CLEAR_PENDING], $sformatf(
              "channel %0d: CH_STATE %s after the clearing pass, expected no CLEAR_PENDING", channel,
              mh_tb_hex(state)));
        done_reading[channel] = 1'b1;
      end
    endtask

    // The held stretch and its clearing pass, from the model's records
    function void judge(int channel);
      mh_tb_det_sample_t held_from;
      mh_tb_det_sample_t sample;
      mh_tb_det_sample_t previous;
      int first;
      int unfrozen;
      int moved;
      first = requested[channel];
      if (first < 1) return;
      held_from = watch.samples[channel][first-1];
      check(held_from.dt && held_from.far_active && !held_from.missing, $sformatf(
            "channel %0d: the sample before the clear had no confirmed double talk", channel));
      for (int n = first; n < watch.count(channel); n++) begin
        if (watch.samples[channel][n].mode != ModeHoldZero) begin
          cleared[channel] = n;
          break;
        end
      end
      if (cleared[channel] < 0) begin
        fail($sformatf("channel %0d: no pass after the clear request left HOLD_ZERO", channel));
        return;
      end

      // Every held pass follows a frozen sample, sees zero taps and moves no tracker
      unfrozen = 0;
      moved = 0;
      for (int n = first; n < cleared[channel]; n++) begin
        sample = watch.samples[channel][n];
        previous = watch.samples[channel][n-1];
        if (!previous.dt && previous.far_active && !previous.missing) unfrozen++;
        if (sample.l1 != 0 || sample.epc || sample.diverge || sample.erle != held_from.erle ||
            sample.erl != held_from.erl) begin
          moved++;
        end
      end
      check(unfrozen == 0, $sformatf(
            "channel %0d: %0d passes neither frozen nor disabled kept the clear pending", channel,
            unfrozen));
      check(moved == 0, $sformatf(
            "channel %0d: %0d held passes with taps, an event or a moved ERLE or ERL", channel,
            moved));

      // The first pass after the double talk clears, and the next one adapts
      sample = watch.samples[channel][cleared[channel]];
      previous = watch.samples[channel][cleared[channel]-1];
      check(sample.mode == ModeClear && sample.l1 == 0 && !sample.clear_pending, $sformatf(
            "channel %0d: pass %0d after the held stretch has mode %0d, L1 %0d, clear pending %0d",
            channel, cleared[channel], sample.mode, sample.l1, sample.clear_pending));
      check(!previous.dt && previous.far_active && !previous.missing, $sformatf(
            "channel %0d: the clearing pass followed a frozen sample", channel));
      if (cleared[channel] + 1 < watch.count(channel)) begin
        check(watch.samples[channel][cleared[channel]+1].mode == ModeAdapt, $sformatf(
              "channel %0d: the pass after the clearing pass does not adapt", channel));
      end
      check(cleared[channel] - first > HangLeft, $sformatf(
            "channel %0d: only %0d held passes before the clear", channel,
            cleared[channel] - first));
      check(coef_changes[channel] == 0, $sformatf(
            "channel %0d: the model's taps changed %0d times while the clear was held", channel,
            coef_changes[channel]));
      check(held_reads[channel] > 0 && baseline_read[channel] && done_reading[channel], $sformatf(
            "channel %0d: the held stretch was not read back (%0d reads)", channel,
            held_reads[channel]));
      note($sformatf(
           "channel %0d: %0d passes held with the clear pending (%.1f ms), cleared at sample %0d, CH_STATE read %0d times in the stretch",
           channel, cleared[channel] - first, ms_of(channel, cleared[channel] - first),
           cleared[channel], held_reads[channel]));
    endfunction

    virtual task run();
      mh_plant_channel plant;
      int waited;
      bit finished;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      plant_channel(0, FarWhite, 10.0, 1.0, -6.0);
      plant_channel(1, FarWhite, 12.0, 2.0, -6.0);
      start(0);

      // Train both channels on the far end alone
      waited = 0;
      while (!(trained(0) && trained(1)) && waited < TrainLimit) begin
        wait_frames(1);
        waited++;
      end
      check(trained(0) && trained(1), "the channels never trained");
      if (!(trained(0) && trained(1))) return;
      note($sformatf("trained after %0d frames, ERLE %.1f and %.1f dB over the last 10 ms", waited,
                     last_erle(0, 1), last_erle(1, 1)));

      // Near-end speech over the far end
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_near_kind(NearSpeech);
        plant.near_talker.start_now();
        snapshot_count[c] = watch.count(c);
      end

      // Clear each channel while double talk holds it, and read the stretch that follows
      finished = 1'b0;
      for (int f = 0; f < TalkLimit && !finished; f++) begin
        wait_frames(1);
        for (int c = 0; c < 2; c++) begin
          follow_coefficients(c);
          read_stretch(c);
          if (requested[c] < 0 && held_long(c)) request_clear(c);
        end
        finished = done_reading[0] && done_reading[1];
      end
      check(finished, "a clear was not requested in double talk or not performed");

      run_frames(AfterFrames, "after the clears");
      check_quiet("end");
      for (int c = 0; c < 2; c++) judge(c);
    endtask
  endclass

  // Keeps each delivered Sout with the model's result for its sample
  class mh_tb_crossfade_observer extends mh_tb_cng_observer;
    mh_ref_result_t results[MaxChannels][$];
    shortint sout[MaxChannels][$];
    shortint sin[MaxChannels][$];

    function new(mh_tb_traffic traffic, mh_tb_log log);
      super.new(traffic, log);
    endfunction

    virtual function void delivered(int stream, mh_tb_entry_t entry, bit [15:0] data,
                                    longint cycle);
      int channel;
      channel = int'(entry.user[5:1]);
      if (stream == Sout && pending[channel].size() > 0) begin
        results[channel].push_back(pending[channel][0]);
        sout[channel].push_back(shortint'(data));
        sin[channel].push_back(entry.d);
      end
      super.delivered(stream, entry, data, cycle);
    endfunction
  endclass

  // The first valid reversal of an answer tone arrives while comfort noise still plays
  class mh_tb_test_reversal_in_comfort_noise extends mh_tb_nlp_test;
    localparam int BlockPhase = 40;
    localparam int FitLimit = 400;
    localparam int ToneLimit = 2400;
    localparam int SinSamples = 64;
    localparam real ReversalEveryMs = 100.0;

    // MIN_QUALIFY of 16, a gate threshold of 6 dB that the ERL alone passes, a RELEASE of 64
    // (1,024 samples from the residual weight 0 to 1), and a first reversal 8 to 12 blocks
    // after the tone start, with ANSWER from the 8th block
    localparam bit [31:0] BackgroundShort = 32'h0010_0008;
    localparam bit [31:0] GateLow = 32'h0400_0600;
    localparam bit [31:0] SlowRelease = 32'h0040_0200;
    localparam bit [31:0] ShortReversals = 32'h000C_0808;
    localparam int Fade = 32'h0400;
    localparam int ReleaseStep = 32'h0040;

    mh_tb_crossfade_observer trace;
    bit [31:0] enable;
    bit [31:0] wideband;
    int tone_start[2];

    function new();
      super.new("reversal_in_comfort_noise");
    endfunction

    virtual function void configure();
      super.configure();
      enable = 32'h03;
      wideband = 32'h02;
      fit_period(enable, wideband);
      frames = 2 * FitLimit + ToneLimit;
      set_watchdog(frames);
    endfunction

    function int rate(int channel);
      return wideband[channel] ? 16 : 8;
    endfunction

    // Comfort noise alone in Sout after the last record
    function bit playing_now(int channel);
      return model_of(channel).fit && model_of(channel).w == 0;
    endfunction

    // Enough delivered samples to see Sout settle on Sin
    function bit settled(int channel);
      mh_ref_result_t result;
      int index;
      index = trace.results[channel].size();
      if (index < tone_start[channel] + SinSamples + 2) return 1'b0;
      result = trace.results[channel][index-SinSamples-1];
      return result.reversal && result.nlp.v == 0 && result.nlp.w == WeightUnity;
    endfunction

    // Judge the tone flags, both ramps and Sout of one channel
    function void judge(int channel);
      mh_ref_result_t result;
      int answer_at;
      int reversal_at;
      int sin_from;
      int weight;
      int ramp_errors;
      int expected;
      int mixed;
      int mismatches;
      int count;

      count = trace.results[channel].size();
      answer_at = -1;
      reversal_at = -1;
      for (int n = tone_start[channel]; n < count; n++) begin
        if (answer_at < 0 && trace.results[channel][n].answer) answer_at = n;
        if (reversal_at < 0 && trace.results[channel][n].reversal) reversal_at = n;
      end
      check(answer_at > tone_start[channel], $sformatf("channel %0d: no ANSWER", channel));
      check(reversal_at > answer_at, $sformatf("channel %0d: no REVERSAL after ANSWER", channel));
      if (answer_at <= tone_start[channel] || reversal_at <= answer_at) return;

      // Comfort noise alone at ANSWER, and still in Sout at the reversal
      result = trace.results[channel][answer_at-1];
      check(result.nlp.fit && result.nlp.w == 0, $sformatf(
            "channel %0d: residual weight %0d before ANSWER, expected comfort noise alone",
            channel, result.nlp.w));
      result = trace.results[channel][reversal_at];
      weight = result.nlp.w;
      check(result.nlp.fit && weight < WeightUnity && result.nlp.v == WeightUnity, $sformatf(
            "channel %0d: residual weight %0d and canceller weight %0d at the reversal, expected comfort noise still playing",
            channel, weight, result.nlp.v));

      // The residual weight rises by RELEASE from ANSWER, and the canceller weight falls by
      // FADE from the first disabled pass
      ramp_errors = 0;
      for (int n = answer_at; n < count; n++) begin
        result = trace.results[channel][n];
        expected = trace.results[channel][n-1].nlp.w + ReleaseStep;
        if (expected > WeightUnity) expected = WeightUnity;
        if (result.nlp.w != expected || !result.tone_off) ramp_errors++;
        if (n > reversal_at) begin
          expected = trace.results[channel][n-1].nlp.v - Fade;
          if (expected < 0) expected = 0;
          if (result.nlp.v != expected || !result.disabled) ramp_errors++;
        end
      end
      check(ramp_errors == 0, $sformatf("channel %0d: %0d weight steps off their ramps", channel,
                                        ramp_errors));

      // Sout is Sin from the sample at which both ramps end, and a mix before it
      sin_from = reversal_at + (WeightUnity + Fade - 1) / Fade;
      expected = reversal_at + (WeightUnity - weight + ReleaseStep - 1) / ReleaseStep;
      if (expected > sin_from) sin_from = expected;
      mismatches = 0;
      mixed = 0;
      for (int n = sin_from; n < count; n++) begin
        if (trace.sout[channel][n] != trace.sin[channel][n]) mismatches++;
      end
      for (int n = reversal_at; n < sin_from; n++) begin
        if (trace.sout[channel][n] != trace.sin[channel][n]) mixed++;
      end
      note($sformatf(
           "channel %0d: ANSWER %.1f ms and REVERSAL %.1f ms after the tone start, residual weight %.3f at the reversal, Sout = Sin from %.1f ms",
           channel, real'(answer_at - tone_start[channel]) / rate(channel),
           real'(reversal_at - tone_start[channel]) / rate(channel),
           real'(weight) / WeightUnity, real'(sin_from - tone_start[channel]) / rate(channel)));
      check(count - sin_from >= SinSamples, $sformatf(
            "channel %0d: only %0d samples after the crossfade", channel, count - sin_from));
      check(mismatches == 0, $sformatf(
            "channel %0d: %0d samples after the crossfade differ from Sin", channel, mismatches));
      check(mixed > 0, $sformatf("channel %0d: Sout equals Sin throughout the crossfade",
                                 channel));
    endfunction

    virtual task run();
      mh_plant_channel plant;
      int waited;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Far ends silent, so the first blocks fit the background
      use_nlp_plant(0, FarSilence, 10.0, 1.0, 1'b0, 45.0, NoiseWhite);
      use_nlp_plant(1, FarSilence, 10.0, 2.0, 1'b1, 45.0, NoiseColoured);
      env.traffic.keep_samples = 1'b1;
      trace = new(env.traffic, env.log);
      cng = trace;
      for (int c = 0; c < env.num_channels; c++) cng.models[c] = model_of(c);
      cng.release_step[0] = ReleaseStep;
      cng.release_step[1] = ReleaseStep;
      env.frame.observer = cng;
      set_channels(enable, wideband, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, enable);
      write_check(`MH_REG_CH_TONE_ENABLE, enable);
      write_check(`MH_REG_NLP_BACKGROUND, BackgroundShort);
      write_check(`MH_REG_NLP_GATE, GateLow);
      write_check(`MH_REG_NLP_RAMP, SlowRelease);
      write_check(`MH_REG_TONE_TIMING, ShortReversals);
      start_run();

      // Wait for a fit of each background
      waited = 0;
      while (!(model_of(0).fit && model_of(1).fit) && waited < FitLimit) begin
        wait_frames(1);
        waited++;
      end
      check(model_of(0).fit && model_of(1).fit, "no comfort-noise fit on the silent far ends");
      if (!(model_of(0).fit && model_of(1).fit)) return;
      note($sformatf("both channels fitted after %0d frames, far-end white noise follows", waited));

      // Far-end white noise closes the gate, so comfort noise replaces the residual
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_far_kind(FarWhite);
      end
      waited = 0;
      while (!(playing_now(0) && playing_now(1)) && waited < FitLimit) begin
        wait_frames(1);
        waited++;
      end
      check(playing_now(0) && playing_now(1), "comfort noise never played alone");
      if (!(playing_now(0) && playing_now(1))) return;

      // Start the tones in the middle of a 10 ms block, so the reversal is bridged
      while ((model_of(0).records + 1) % 80 != BlockPhase) wait_frames(1);
      check(playing_now(0) && playing_now(1), "comfort noise stopped before the tone");
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        plant.start_tone(ToneRin, mh_plant_pkg::AnswerHz, mh_tb_det_tests_pkg::AnswerLevelDbfs,
                         ReversalEveryMs, 0.0);
        tone_start[c] = int'(model_of(c).records) + (wideband[c] ? 2 : 1);
      end
      note($sformatf("answer tone reversing every %.0f ms starts at samples %0d and %0d",
                     ReversalEveryMs, tone_start[0], tone_start[1]));

      // Run until Sout has followed Sin for a while on both channels
      waited = 0;
      while (!(settled(0) && settled(1)) && waited < ToneLimit) begin
        wait_frames(1);
        waited++;
        if (waited % 400 == 0) note($sformatf("answer tone, %0d ms", waited / 8));
      end
      check(settled(0) && settled(1), "Sout did not settle on Sin during the tone");
      check_quiet("end");
      for (int c = 0; c < 2; c++) judge(c);
      check(cng.jumps[0] == 0 && cng.jumps[1] == 0, "a weight stepped further than its ramp");
    endtask
  endclass

  function automatic mh_tb_test mh_tb_create_meet_test(string name);
    case (name)
      "meet_channel": begin
        mh_tb_test_meet_channel test;
        test = new();
        return test;
      end
      "reset_in_t0": begin
        mh_tb_test_reset_mid_traffic test;
        test = new("reset_in_t0", 1'b1);
        return test;
      end
      "clear_in_double_talk": begin
        mh_tb_test_clear_in_double_talk test;
        test = new();
        return test;
      end
      "reversal_in_comfort_noise": begin
        mh_tb_test_reversal_in_comfort_noise test;
        test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
