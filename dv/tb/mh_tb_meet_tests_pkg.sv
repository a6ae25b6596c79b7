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

  // Register header, through the functions of its testbench side
  import "DPI-C" function int mh_header_register_count();
  import "DPI-C" function string mh_header_register_name(input int index);
  import "DPI-C" function int mh_header_register_address(input int index);
  import "DPI-C" function int mh_header_register_has_reset(input int index);
  import "DPI-C" function int mh_header_register_reset(input int index);
  import "DPI-C" function int mh_header_channel_word_count();
  import "DPI-C" function string mh_header_channel_word_name(input int index);
  import "DPI-C" function int mh_header_channel_word_offset(input int index);
  import "DPI-C" function int mh_header_channel_word_address(input int index, input int channel);
  import "DPI-C" function int mh_header_field_count();
  import "DPI-C" function string mh_header_field_register(input int index);
  import "DPI-C" function string mh_header_field_name(input int index);
  import "DPI-C" function int mh_header_field_shift(input int index);
  import "DPI-C" function int mh_header_field_mask(input int index);
  import "DPI-C" function int mh_header_constant_count();
  import "DPI-C" function string mh_header_constant_name(input int index);
  import "DPI-C" function int mh_header_constant_value(input int index);

  typedef enum int {
    SpecRo,
    SpecRw,
    SpecSh,
    SpecW1c
  } mh_tb_spec_access_e;

  // One register of the specification's tables, with its fields as lsb and width pairs
  typedef struct {
    string name;
    bit [11:0] addr;
    mh_tb_spec_access_e access;
    bit bitmap;
    bit has_reset;
    bit [31:0] reset_value;
    int lsb[$];
    int width[$];
  } mh_tb_spec_reg_t;

  function automatic bit [31:0] mh_tb_field_mask(int lsb, int width);
    return 32'((64'h1 << width) - 1) << lsb;
  endfunction

  // Register tables of the specification, typed from its Registers section
  class mh_tb_spec_map;
    mh_tb_spec_reg_t globals[$];
    mh_tb_spec_reg_t channel_words[$];
    int num_channels;
    int log2_taps;
    bit [31:0] channel_mask;

    function new(int num_channels, int max_taps);
      this.num_channels = num_channels;
      log2_taps = $clog2(max_taps);
      channel_mask = (num_channels >= 32) ? 32'hFFFF_FFFF : ((32'h1 << num_channels) - 1);

      // Global registers
      add(globals, "ID", 12'h000, SpecRo, 1'b0, 1'b1, 32'h4D48_4C43, "");
      add(globals, "CONFIG", 12'h004, SpecRo, 1'b0, 1'b0, 0, "0:8 8:4");
      add(globals, "STATUS", 12'h008, SpecRo, 1'b0, 1'b1, 0, "0:1 1:1");
      add(globals, "IRQ_STATUS", 12'h00C, SpecW1c, 1'b0, 1'b1, 0,
          "0:1 1:1 2:1 3:1 4:1 5:1 6:1 7:1 8:1 9:1 10:1");
      add(globals, "IRQ_ENABLE", 12'h010, SpecRw, 1'b0, 1'b1, 0,
          "0:1 1:1 2:1 3:1 4:1 5:1 6:1 7:1 8:1 9:1 10:1");
      add(globals, "FRAME_COUNT", 12'h014, SpecRo, 1'b0, 1'b1, 0, "");
      add(globals, "FRAME_LOAD", 12'h018, SpecRo, 1'b0, 1'b1, 0, "0:16");
      add(globals, "STROBE_ERR_COUNT", 12'h01C, SpecRo, 1'b0, 1'b1, 0, "");
      add(globals, "PROTOCOL_COUNT", 12'h020, SpecRo, 1'b0, 1'b1, 0, "");
      add(globals, "LATE_SOUT_COUNT", 12'h024, SpecRo, 1'b0, 1'b1, 0, "");
      add(globals, "LATE_ROUT_COUNT", 12'h028, SpecRo, 1'b0, 1'b1, 0, "");
      add(globals, "EPC_COUNT", 12'h02C, SpecRo, 1'b0, 1'b1, 0, "");
      add(globals, "UNDERRUN_FLAGS", 12'h030, SpecW1c, 1'b1, 1'b1, 0, "");
      add(globals, "OVERRUN_FLAGS", 12'h034, SpecW1c, 1'b1, 1'b1, 0, "");
      add(globals, "DROP_FLAGS", 12'h038, SpecW1c, 1'b1, 1'b1, 0, "");
      add(globals, "DIVERGE_COUNT", 12'h03C, SpecRo, 1'b0, 1'b1, 0, "");
      add(globals, "CH_ENABLE", 12'h040, SpecSh, 1'b1, 1'b1, 0, "");
      add(globals, "CH_WIDEBAND", 12'h044, SpecSh, 1'b1, 1'b1, 0, "");
      add(globals, "CH_FREEZE", 12'h048, SpecSh, 1'b1, 1'b1, 0, "");
      add(globals, "CH_BYPASS", 12'h04C, SpecSh, 1'b1, 1'b1, 0, "");
      add(globals, "CH_NLP_ENABLE", 12'h050, SpecSh, 1'b1, 1'b1, 0, "");
      add(globals, "CH_TONE_ENABLE", 12'h054, SpecSh, 1'b1, 1'b1, 0, "");
      add(globals, "CH_CLEAR", 12'h058, SpecSh, 1'b1, 1'b1, 0, "");
      add(globals, "MU", 12'h060, SpecSh, 1'b0, 1'b1, 32'h0000_4000, "0:16");
      add(globals, "ALPHA", 12'h064, SpecSh, 1'b0, 1'b1, 32'h0000_8000, "0:16");
      add(globals, "DELTA", 12'h068, SpecSh, 1'b0, 1'b1, 32'h0001_0000, "");
      add(globals, "EPS", 12'h06C, SpecSh, 1'b0, 1'b1, 32'h0000_2000, "");
      add(globals, "FAR_FLOOR", 12'h070, SpecSh, 1'b0, 1'b1, 32'h0000_2000, "");

      // Detector and NLP registers
      add(globals, "DTD_GEIGEL", 12'h080, SpecSh, 1'b0, 1'b1, 32'h00C8_4000, "0:16 16:16");
      add(globals, "DTD_NCC", 12'h084, SpecSh, 1'b0, 1'b1, 32'h0696_C000, "0:16 16:4 20:4 24:8");
      add(globals, "EPC_DETECT", 12'h088, SpecSh, 1'b0, 1'b1, 32'h0190_0600, "0:16 16:16");
      add(globals, "EPC_BOOST", 12'h08C, SpecSh, 1'b0, 1'b1, 32'h0640_8000, "0:16 16:16");
      add(globals, "DIVERGE", 12'h090, SpecSh, 1'b0, 1'b1, 32'h0320_FA00, "0:16 16:16");
      add(globals, "FINE_STEP", 12'h094, SpecSh, 1'b0, 1'b1, 32'h0400_1800, "0:16 16:16");
      add(globals, "FINE_RISE", 12'h098, SpecSh, 1'b0, 1'b1, 32'h0000_0080, "0:16");
      add(globals, "NLP_GATE", 12'h0A0, SpecSh, 1'b0, 1'b1, 32'h0400_1200, "0:16 16:16");
      add(globals, "NLP_RAMP", 12'h0A4, SpecSh, 1'b0, 1'b1, 32'h0800_0200, "0:16 16:16");
      add(globals, "NLP_BACKGROUND", 12'h0A8, SpecSh, 1'b0, 1'b1, 32'h0040_0008, "0:8 16:16");
      add(globals, "NLP_CNG", 12'h0AC, SpecSh, 1'b0, 1'b1, 32'h0000_0001, "0:16");
      add(globals, "TONE_COEF", 12'h0C0, SpecSh, 1'b0, 1'b1, 32'h56E3_F5F5, "0:16 16:16");
      add(globals, "TONE_BLOCK", 12'h0C4, SpecSh, 1'b0, 1'b1, 32'h0000_A050, "0:8 8:8");
      add(globals, "TONE_LEVEL", 12'h0C8, SpecSh, 1'b0, 1'b1, 32'h4000_1FE1, "0:16 16:16");
      add(globals, "TONE_TIMING", 12'h0CC, SpecSh, 1'b0, 1'b1, 32'h0032_2805, "0:8 8:8 16:8");
      add(globals, "TONE_ROT_NB", 12'h0D0, SpecSh, 1'b0, 1'b1, 32'h0000_7FFF, "0:16 16:16");
      add(globals, "TONE_ROT_WB", 12'h0D4, SpecSh, 1'b0, 1'b1, 32'h0000_7FFF, "0:16 16:16");
      add(globals, "TONE_RELEASE", 12'h0D8, SpecSh, 1'b0, 1'b1, 32'h0000_0019, "0:16");
      add(globals, "TONE_SINE", 12'h0DC, SpecSh, 1'b0, 1'b1, 32'h5DFE_7F9B, "0:16 16:16");

      // Per-channel words, at their offsets, read as zero before the first pass
      add(channel_words, "CH_STATE", 12'h00, SpecRo, 1'b0, 1'b1, 0,
          "0:1 1:1 2:1 3:2 5:1 6:1 7:1 8:1 9:1 10:1");
      add(channel_words, "CH_POWER", 12'h04, SpecRo, 1'b0, 1'b1, 0, "");
      add(channel_words, "CH_L1", 12'h08, SpecRo, 1'b0, 1'b1, 0, "");
      add(channel_words, "CH_ERLE", 12'h0C, SpecRo, 1'b0, 1'b1, 0, "0:16 16:16");
      add(channel_words, "CH_UNDERRUN_COUNT", 12'h10, SpecRo, 1'b0, 1'b1, 0, "0:16");
      add(channel_words, "CH_OVERRUN_COUNT", 12'h14, SpecRo, 1'b0, 1'b1, 0, "0:16");
      add(channel_words, "CH_DROP_COUNT", 12'h18, SpecRo, 1'b0, 1'b1, 0, "0:16");
      add(channel_words, "CH_TONE", 12'h1C, SpecRo, 1'b0, 1'b1, 0, "0:1 1:1");
    endfunction

    // Fields are given as "lsb:width" pairs
    function void add(ref mh_tb_spec_reg_t registers[$], input string name, input bit [11:0] addr,
                      input mh_tb_spec_access_e access, input bit bitmap, input bit has_reset,
                      input bit [31:0] reset_value, input string fields);
      mh_tb_spec_reg_t entry;
      int lsb;
      int width;
      int position;
      entry.name = name;
      entry.addr = addr;
      entry.access = access;
      entry.bitmap = bitmap;
      entry.has_reset = has_reset;
      entry.reset_value = reset_value;
      position = 0;
      while (position < fields.len()) begin
        if ($sscanf(fields.substr(position, fields.len() - 1), "%d:%d", lsb, width) != 2) break;
        entry.lsb.push_back(lsb);
        entry.width.push_back(width);
        while (position < fields.len() && fields[position] != " ") position++;
        position++;
      end
      registers.push_back(entry);
    endfunction

    // Bits that hold a value: the fields, the channel bits of a bitmap, or the whole word
    function bit [31:0] defined_bits(mh_tb_spec_reg_t entry);
      bit [31:0] mask;
      if (entry.bitmap) return channel_mask;
      if (entry.lsb.size() == 0) return 32'hFFFF_FFFF;
      mask = 0;
      foreach (entry.lsb[i]) mask |= mh_tb_field_mask(entry.lsb[i], entry.width[i]);
      return mask;
    endfunction

    function bit [31:0] reset_of(mh_tb_spec_reg_t entry);
      if (entry.name == "CONFIG") return {20'h0, 4'(log2_taps), 8'(num_channels)};
      return entry.reset_value;
    endfunction

    function int find(string name);
      foreach (globals[i]) if (globals[i].name == name) return i;
      return -1;
    endfunction

    function int find_channel_word(string name);
      foreach (channel_words[i]) if (channel_words[i].name == name) return i;
      return -1;
    endfunction

    // Listed register at a word address, as a global index, or 1000 plus the word index
    function int lookup(bit [11:0] addr);
      int channel;
      foreach (globals[i]) if (globals[i].addr == addr) return i;
      if (addr >= 12'h400 && addr < 12'h800) begin
        channel = int'((addr - 12'h400) >> 5);
        if (channel >= num_channels) return -1;
        foreach (channel_words[i]) if (channel_words[i].addr == (addr & 12'h01F)) return 1000 + i;
      end
      return -1;
    endfunction

    function mh_tb_spec_reg_t entry_at(int index);
      return (index >= 1000) ? channel_words[index-1000] : globals[index];
    endfunction
  endclass

  // The register map word by word: header, reset values, unlisted addresses, access types
  class mh_tb_test_register_map extends mh_tb_test;
    mh_tb_spec_map spec;
    bit [11:0] mapped[$];
    bit [11:0] read_only[$];
    bit [11:0] unlisted[$];

    function new();
      super.new("register_map");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 12;
      set_watchdog(frames);
    endfunction

    // Sort every word address of the APB space by the specification's tables
    function void sort_addresses();
      int index;
      for (int word = 0; word < 1024; word++) begin
        index = spec.lookup(12'(4 * word));
        if (index < 0) unlisted.push_back(12'(4 * word));
        else begin
          mapped.push_back(12'(4 * word));
          if (spec.entry_at(index).access == SpecRo) read_only.push_back(12'(4 * word));
        end
      end
    endfunction

    // Header against the specification's tables
    function void check_header();
      int index;
      int found;
      int fields_seen[string];
      string reg_name;
      string owner;
      bit [31:0] mask;
      bit [31:0] shift;
      mh_tb_spec_reg_t entry;

      for (int i = 0; i < mh_header_register_count(); i++) begin
        reg_name = mh_header_register_name(i);
        index = spec.find(reg_name);
        check(index >= 0, $sformatf("header register %s is not in the specification", reg_name));
        if (index < 0) continue;
        entry = spec.globals[index];
        check(12'(mh_header_register_address(i)) == entry.addr &&
              mh_header_register_address(i) < 32'h1000, $sformatf(
              "header address of %s is %s, the specification gives %s", reg_name,
              mh_tb_hex(32'(mh_header_register_address(i))), mh_tb_hex(32'(entry.addr))));
        if (mh_header_register_has_reset(i) != 0) begin
          check(entry.has_reset && 32'(mh_header_register_reset(i)) == entry.reset_value,
                $sformatf("header reset of %s is %s, the specification gives %s", reg_name,
                          mh_tb_hex(32'(mh_header_register_reset(i))),
                          mh_tb_hex(entry.reset_value)));
        end else begin
          check(!entry.has_reset, $sformatf("header has no reset value for %s", reg_name));
        end
      end
      check(mh_header_register_count() == spec.globals.size(), $sformatf(
            "header lists %0d global registers, the specification %0d",
            mh_header_register_count(), spec.globals.size()));

      // Channel words through the offset and address macros of every channel slot
      for (int i = 0; i < mh_header_channel_word_count(); i++) begin
        reg_name = mh_header_channel_word_name(i);
        index = spec.find_channel_word(reg_name);
        check(index >= 0, $sformatf("header channel word %s is not in the specification",
                                    reg_name));
        if (index < 0) continue;
        check(12'(mh_header_channel_word_offset(i)) == spec.channel_words[index].addr, $sformatf(
              "header offset of %s is %s", reg_name,
              mh_tb_hex(32'(mh_header_channel_word_offset(i)))));
        for (int c = 0; c < MaxChannels; c++) begin
          check(mh_header_channel_word_address(i, c) ==
                32'h400 + 32'h20 * c + 32'(spec.channel_words[index].addr), $sformatf(
                "header address of %s of channel %0d is %s", reg_name, c,
                mh_tb_hex(32'(mh_header_channel_word_address(i, c)))));
        end
      end
      check(mh_header_channel_word_count() == spec.channel_words.size(),
            "header and specification list different channel words");

      // Every header field is a field of its register, and no field is missing
      for (int i = 0; i < mh_header_field_count(); i++) begin
        owner = mh_header_field_register(i);
        mask = 32'(mh_header_field_mask(i));
        shift = 32'(mh_header_field_shift(i));
        index = spec.find(owner);
        if (index >= 0) entry = spec.globals[index];
        else begin
          index = spec.find_channel_word(owner);
          check(index >= 0, $sformatf("header field %s of unknown register %s",
                                      mh_header_field_name(i), owner));
          if (index < 0) continue;
          entry = spec.channel_words[index];
        end
        found = 0;
        foreach (entry.lsb[k]) begin
          if (shift == 32'(entry.lsb[k]) && mask == mh_tb_field_mask(entry.lsb[k], entry.width[k]))
            found++;
        end
        check(found == 1, $sformatf("header field %s_%s (shift %0d, mask %s) is not a field of the specification",
                                    owner, mh_header_field_name(i), shift, mh_tb_hex(mask)));
        fields_seen[owner] = fields_seen.exists(owner) ? fields_seen[owner] + 1 : 1;
      end
      foreach (spec.globals[i]) begin
        entry = spec.globals[i];
        owner = (entry.name == "IRQ_ENABLE") ? "IRQ_STATUS" : entry.name;
        check(entry.lsb.size() == (fields_seen.exists(owner) ? fields_seen[owner] : 0), $sformatf(
              "%s has %0d fields in the specification and %0d in the header", entry.name,
              entry.lsb.size(), fields_seen.exists(owner) ? fields_seen[owner] : 0));
      end
      foreach (spec.channel_words[i]) begin
        entry = spec.channel_words[i];
        check(entry.lsb.size() == (fields_seen.exists(entry.name) ? fields_seen[entry.name] : 0),
              $sformatf("%s has %0d fields in the specification and %0d in the header",
                        entry.name, entry.lsb.size(),
                        fields_seen.exists(entry.name) ? fields_seen[entry.name] : 0));
      end

      // Constants
      for (int i = 0; i < mh_header_constant_count(); i++) begin
        reg_name = mh_header_constant_name(i);
        case (reg_name)
          "CH_BASE": mask = 32'h400;
          "CH_STRIDE": mask = 32'h20;
          "CHANNEL_BIT_5": mask = 32'h20;
          "IRQ_ALL": mask = 32'h7FF;
          "MODE_ADAPT": mask = 0;
          "MODE_CLEAR": mask = 1;
          "MODE_HOLD": mask = 2;
          "MODE_HOLD_ZERO": mask = 3;
          default: begin
            fail($sformatf("header constant %s has no value in the specification", reg_name));
            continue;
          end
        endcase
        check(32'(mh_header_constant_value(i)) == mask, $sformatf(
              "header constant %s is %s, the specification gives %s", reg_name,
              mh_tb_hex(32'(mh_header_constant_value(i))), mh_tb_hex(mask)));
      end
      note($sformatf("header: %0d registers, %0d channel words, %0d fields and %0d constants checked",
                     mh_header_register_count(), mh_header_channel_word_count(),
                     mh_header_field_count(), mh_header_constant_count()));
    endfunction

    // The testbench's register model must hold the same shadowed registers
    function void check_model();
      bit [31:0] mask;
      foreach (spec.globals[i]) begin
        if (spec.globals[i].access != SpecSh || spec.globals[i].name == "CH_CLEAR") continue;
        mask = spec.defined_bits(spec.globals[i]);
        check(env.regs.sh_mask.exists(spec.globals[i].addr) &&
              env.regs.sh_mask[spec.globals[i].addr] == mask &&
              env.regs.sh_reset[spec.globals[i].addr] == spec.globals[i].reset_value, $sformatf(
              "register model differs from the specification for %s", spec.globals[i].name));
      end
    endfunction

    // Read a list of words back to back
    task read_all(bit [11:0] addrs[$], output mh_tb_apb_op ops[$]);
      ops.delete();
      wait_apb_idle();
      foreach (addrs[i]) ops.push_back(env.queue_apb(1'b0, addrs[i], 0, -1));
      wait_done(ops[$]);
    endtask

    task write_all(bit [11:0] addrs[$], bit [31:0] data, output mh_tb_apb_op ops[$]);
      ops.delete();
      wait_apb_idle();
      foreach (addrs[i]) ops.push_back(env.queue_apb(1'b1, addrs[i], data, -1));
      wait_done(ops[$]);
    endtask

    // Every word after reset: reset values where listed, PSLVERR and zero elsewhere
    task sweep_reset();
      bit [11:0] every[$];
      mh_tb_apb_op ops[$];
      mh_tb_spec_reg_t entry;
      int index;
      int errors;
      for (int word = 0; word < 1024; word++) every.push_back(12'(4 * word));
      read_all(every, ops);
      errors = 0;
      foreach (ops[i]) begin
        index = spec.lookup(ops[i].addr);
        if (index < 0) begin
          if (!ops[i].slverr || ops[i].rdata != 0) errors++;
          if (!ops[i].slverr || ops[i].rdata != 0) fail($sformatf(
              "read of unlisted %s: pslverr %0d, data %s", mh_tb_hex(32'(ops[i].addr)),
              ops[i].slverr, mh_tb_hex(ops[i].rdata)));
          continue;
        end
        entry = spec.entry_at(index);
        if (ops[i].slverr) fail($sformatf("read of %s at %s with pslverr", entry.name,
                                          mh_tb_hex(32'(ops[i].addr))));
        if (entry.has_reset || entry.name == "CONFIG") begin
          check(ops[i].rdata == spec.reset_of(entry), $sformatf(
                "%s at %s reads %s after reset, the specification gives %s", entry.name,
                mh_tb_hex(32'(ops[i].addr)), mh_tb_hex(ops[i].rdata),
                mh_tb_hex(spec.reset_of(entry))));
        end
      end
      note($sformatf("reset sweep: %0d listed words, %0d unlisted words with PSLVERR",
                     mapped.size(), unlisted.size()));
    endtask

    // Writes to unlisted and read-only words change nothing that a read shows
    task sweep_writes();
      mh_tb_apb_op earlier[$];
      mh_tb_apb_op later[$];
      mh_tb_apb_op ops[$];
      int changed;
      int errors;

      read_all(mapped, earlier);
      errors = 0;
      write_all(unlisted, 32'hFFFF_FFFF, ops);
      foreach (ops[i]) if (!ops[i].slverr) errors++;
      write_all(unlisted, 32'h0000_0000, ops);
      foreach (ops[i]) if (!ops[i].slverr) errors++;
      check(errors == 0, $sformatf("%0d writes to unlisted words completed without PSLVERR",
                                   errors));
      errors = 0;
      write_all(read_only, 32'hFFFF_FFFF, ops);
      foreach (ops[i]) if (ops[i].slverr) errors++;
      check(errors == 0, $sformatf("%0d writes to read-only words completed with PSLVERR",
                                   errors));
      read_all(mapped, later);
      changed = 0;
      foreach (earlier[i]) begin
        if (earlier[i].rdata != later[i].rdata) begin
          changed++;
          fail($sformatf("%s read %s before the writes to unlisted and read-only words and %s after",
                         mh_tb_hex(32'(earlier[i].addr)), mh_tb_hex(earlier[i].rdata),
                         mh_tb_hex(later[i].rdata)));
        end
      end
      note($sformatf("%0d unlisted words written twice and %0d read-only words written, %0d listed words unchanged",
                     unlisted.size(), read_only.size(), mapped.size() - changed));
    endtask

    // Every shadowed register holds exactly its defined bits, and reads back the shadow
    task sweep_shadow();
      mh_tb_spec_reg_t entry;
      bit [31:0] kept;
      bit [31:0] value;
      foreach (spec.globals[i]) begin
        entry = spec.globals[i];
        if (entry.access != SpecSh || entry.name == "CH_CLEAR") continue;
        read(entry.addr, kept);
        write(entry.addr, 32'hFFFF_FFFF);
        read(entry.addr, value);
        check(value == spec.defined_bits(entry), $sformatf(
              "%s reads %s after a write of all ones, expected %s", entry.name,
              mh_tb_hex(value), mh_tb_hex(spec.defined_bits(entry))));
        write(entry.addr, 0);
        read(entry.addr, value);
        check(value == 0, $sformatf("%s reads %s after a write of zero", entry.name,
                                    mh_tb_hex(value)));
        write(entry.addr, kept);
      end

      // CH_CLEAR gathers requests, and a zero write keeps them
      write(`MH_REG_CH_CLEAR, 32'h0000_0002);
      write(`MH_REG_CH_CLEAR, 32'h0000_0008);
      write(`MH_REG_CH_CLEAR, 32'h0000_0000);
      read(`MH_REG_CH_CLEAR, value);
      check(value == 32'h0000_000A, $sformatf(
            "CH_CLEAR reads %s after writes of bits 1, 3 and none, expected 0x0000000A",
            mh_tb_hex(value)));
      write(`MH_REG_CH_CLEAR, 32'hFFFF_FFFF);
      read(`MH_REG_CH_CLEAR, value);
      check(value == channel_mask(), $sformatf(
            "CH_CLEAR reads %s after a write of all ones, expected the channel bits %s",
            mh_tb_hex(value), mh_tb_hex(channel_mask())));
      expect_field(`MH_REG_STATUS, 32'h1, 32'h1, "STATUS.PENDING after the shadow writes");
    endtask

    // RW takes effect at once, W1C clears only the bits written as one
    task sweep_status();
      bit [31:0] value;
      bit [31:0] set;
      bit [31:0] low;
      bit [11:0] w1c[$];

      write(`MH_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
      expect_reg(`MH_REG_IRQ_ENABLE, IrqAll, "IRQ_ENABLE after a write of all ones");
      check(env.irq_prev, "irq low with status bits set and every enable written");
      write(`MH_REG_IRQ_ENABLE, 0);
      wait_cycles(2);
      check(!env.irq_prev, "irq high with IRQ_ENABLE written zero");

      w1c = '{`MH_REG_IRQ_STATUS, `MH_REG_UNDERRUN_FLAGS, `MH_REG_OVERRUN_FLAGS,
              `MH_REG_DROP_FLAGS};
      foreach (w1c[i]) begin
        read(w1c[i], set);
        check(set != 0, $sformatf("%s has no bit set to clear", mh_tb_hex(32'(w1c[i]))));
        write(w1c[i], 0);
        expect_reg(w1c[i], set, $sformatf("%s after a W1C of no bits", mh_tb_hex(32'(w1c[i]))));
        low = set & -set;
        write(w1c[i], low);
        expect_reg(w1c[i], set & ~low, $sformatf("%s after a W1C of its lowest set bit",
                                                 mh_tb_hex(32'(w1c[i]))));
        write(w1c[i], 32'hFFFF_FFFF);
        expect_reg(w1c[i], 0, $sformatf("%s after a W1C of all ones", mh_tb_hex(32'(w1c[i]))));
      end
      write(`MH_REG_IRQ_ENABLE, IrqAll);
    endtask

    // Writes other than shadowed ones leave STATUS.PENDING clear
    task check_pending_clear();
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      write(`MH_REG_IRQ_STATUS, 32'h0000_0000);
      write(`MH_REG_UNDERRUN_FLAGS, 32'h0000_0000);
      write(`MH_REG_FRAME_COUNT, 32'hFFFF_FFFF);
      write(`MH_REG_STATUS, 32'hFFFF_FFFF);
      write(12'h05C, 32'hFFFF_FFFF);
      write(12'hFFC, 32'hFFFF_FFFF);
      expect_field(`MH_REG_STATUS, 32'h1, 32'h0,
                   "STATUS.PENDING after writes to RW, W1C, read-only and unlisted words");
    endtask

    virtual task run();
      bit [31:0] enable;
      longint stall_from;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      spec = new(env.num_channels, env.max_taps);
      sort_addresses();
      check_header();
      check_model();

      note("reading every word after reset");
      sweep_reset();

      // Traffic with faults, so that counters, flags and snapshots hold values
      enable = 32'h0000_003B;
      set_channels(enable, 32'h0000_0012, 32'h0000_0008, 0);
      write_check(`MH_REG_MU, 32'h0000_5000);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      env.traffic.missing_permille = 60;
      env.traffic.duplicate_permille = 60;
      env.traffic.illegal_permille = 300;
      env.traffic.unexpected_permille = 100;
      env.sink[Sout].ready_permille = 800;
      start_run();
      wait_frames(2);

      // A stall over three slots of the third frame drops two Sout samples
      stall_from = env.next_t0() + env.slot_first;
      env.sink[Sout].add_stall(stall_from, stall_from + 3 * env.slot_pitch + 10);
      wait_frames(2);
      check_quiet("traffic");

      // Stop the strobes, so that only APB writes could change a register
      env.stop_strobes();
      wait_cycles(env.period);
      note("writing every unlisted and read-only word");
      sweep_writes();
      note("writing every shadowed register with all ones and zero");
      sweep_shadow();
      sweep_status();

      // The shadow values and every clear take effect at the next strobe
      env.traffic.missing_permille = 0;
      env.traffic.duplicate_permille = 0;
      env.traffic.illegal_permille = 0;
      env.traffic.unexpected_permille = 0;
      start_run();
      wait_frames(1);
      expect_reg(`MH_REG_CH_CLEAR, 0, "CH_CLEAR after the strobe took the requests");
      expect_field(`MH_REG_STATUS, 32'h1, 32'h0, "STATUS.PENDING after the strobe");
      check_pending_clear();
      wait_frames(2);
      check_quiet("end");
    endtask
  endclass

  // Shadow copies and STATUS across ignored and accepted strobes, and the exact cycles in which
  // ENGINE_BUSY, FRAME_LOAD and the statistics snapshots change
  class mh_tb_test_status_timing extends mh_tb_test;
    localparam bit [31:0] EnableShort = 32'h0000_000F;
    localparam bit [31:0] EnableLong = 32'h0000_001F;
    localparam int PollMargin = 60;

    longint load_of[bit [31:0]];
    longint loads_seen;

    function new();
      super.new("status_timing");
      loads_seen = 0;
    endfunction

    virtual function void configure();
      super.configure();
      frames = 24;
      set_watchdog(frames);
    endfunction

    function mh_tb_apb_op read_at(bit [11:0] addr, longint target);
      return env.queue_apb(1'b0, addr, 0, target);
    endfunction

    function mh_tb_apb_op write_op(bit [11:0] addr, bit [31:0] data, longint target);
      return env.queue_apb(1'b1, addr, data, target);
    endfunction

    task settle(mh_tb_apb_op op, string label);
      wait_done(op);
      check(op.done_cycle == op.target, $sformatf("%s completed in cycle %0d, wanted %0d", label,
                                                  op.done_cycle, op.target));
    endtask

    function void expect_pending(mh_tb_apb_op op, bit expected, string label);
      check(op.rdata[`MH_STATUS_PENDING] == expected, $sformatf(
            "%s: STATUS.PENDING read %0d in cycle %0d, expected %0d", label,
            op.rdata[`MH_STATUS_PENDING], op.done_cycle, expected));
    endfunction

    function void expect_busy(mh_tb_apb_op op, bit expected, string label);
      check(op.rdata[`MH_STATUS_ENGINE_BUSY] == expected, $sformatf(
            "%s: STATUS.ENGINE_BUSY read %0d in cycle %0d, expected %0d", label,
            op.rdata[`MH_STATUS_ENGINE_BUSY], op.done_cycle, expected));
    endfunction

    // Program the mix of the next strobe
    task next_mix(bit [31:0] enable);
      write_check(`MH_REG_CH_ENABLE, enable);
    endtask

    // A write before an ignored strobe in the busy time stays in the shadow and keeps PENDING
    task shadow_across_ignored();
      longint t0;
      longint x;
      mh_tb_apb_op ops[$];
      bit [31:0] load;

      wait_frames(1);
      t0 = env.frame.t0;
      x = env.next_t0();
      note($sformatf("writes of MU, CH_FREEZE and CH_CLEAR before an ignored strobe at T0+40 of the frame from %0d",
                     t0));
      ops.push_back(write_op(`MH_REG_MU, 32'h0000_2000, t0 + 20));
      ops.push_back(write_op(`MH_REG_CH_FREEZE, 32'h0000_0008, t0 + 22));
      ops.push_back(read_at(`MH_REG_STATUS, t0 + 24));
      ops.push_back(write_op(`MH_REG_CH_CLEAR, 32'h0000_0002, t0 + 26));
      env.extra_strobe(t0 + 40);
      ops.push_back(read_at(`MH_REG_STATUS, t0 + 44));
      ops.push_back(read_at(`MH_REG_MU, t0 + 46));
      ops.push_back(read_at(`MH_REG_CH_CLEAR, t0 + 48));
      ops.push_back(read_at(`MH_REG_STATUS, x - 2));
      ops.push_back(read_at(`MH_REG_STATUS, x + 1));
      ops.push_back(read_at(`MH_REG_CH_CLEAR, x + 3));
      foreach (ops[i]) settle(ops[i], $sformatf("transfer %0d around the ignored strobe", i));
      expect_pending(ops[2], 1'b1, "after the writes");
      expect_pending(ops[4], 1'b1, "after the ignored strobe");
      expect_busy(ops[4], 1'b1, "after the ignored strobe");
      check(ops[5].rdata == 32'h0000_2000, $sformatf("MU reads %s after the ignored strobe",
                                                     mh_tb_hex(ops[5].rdata)));
      check(ops[6].rdata == 32'h0000_0002, $sformatf(
            "CH_CLEAR reads %s after the ignored strobe, expected the request still pending",
            mh_tb_hex(ops[6].rdata)));
      expect_pending(ops[7], 1'b1, "before the next accepted strobe");
      expect_pending(ops[8], 1'b0, "after the accepted strobe");
      check(ops[9].rdata == 0, $sformatf("CH_CLEAR reads %s after the accepted strobe took it",
                                         mh_tb_hex(ops[9].rdata)));
      check(env.frame.strobes_ignored == 1 && env.frame.t0 == x,
            "the strobe at T0+40 was not the one ignored");
      read(`MH_REG_FRAME_LOAD, load);
      note($sformatf("FRAME_LOAD %0d of the frame with the ignored strobe", load[15:0]));
      check(load[15:0] > 41, "the engine was idle at the ignored strobe");
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 1, "STROBE_ERR_COUNT after the ignored strobe");
      write(`MH_REG_CH_FREEZE, 0);
    endtask

    // PENDING is cleared by the strobe after a write in T0-1, and kept by a write in T0
    task pending_at_t0();
      longint x;
      mh_tb_apb_op ops[$];
      wait_frames(1);
      x = env.next_t0();
      ops.push_back(write_op(`MH_REG_MU, 32'h0000_3000, x - 1));
      ops.push_back(read_at(`MH_REG_STATUS, x + 1));
      foreach (ops[i]) settle(ops[i], "transfer around a write in T0-1");
      expect_pending(ops[1], 1'b0, "after a write in T0-1");
      ops.delete();
      x = env.next_t0();
      ops.push_back(write_op(`MH_REG_MU, 32'h0000_4000, x));
      ops.push_back(read_at(`MH_REG_STATUS, x + 2));
      ops.push_back(read_at(`MH_REG_MU, x + 4));
      x = x + env.period;
      ops.push_back(read_at(`MH_REG_STATUS, x - 1));
      ops.push_back(read_at(`MH_REG_STATUS, x + 1));
      foreach (ops[i]) settle(ops[i], "transfer around a write in T0");
      expect_pending(ops[1], 1'b1, "after a write in T0");
      check(ops[2].rdata == 32'h0000_4000, $sformatf("MU reads %s after a write in T0",
                                                     mh_tb_hex(ops[2].rdata)));
      expect_pending(ops[3], 1'b1, "in the last cycle before the strobe after a write in T0");
      expect_pending(ops[4], 1'b0, "after the strobe that follows a write in T0");
    endtask

    // Poll STATUS every other cycle from T0 + parity, and place the first idle cycle
    task measure(bit [31:0] enable, int parity, bit [31:0] following);
      longint x;
      longint idle_read;
      longint window;
      mh_tb_apb_op ops[$];
      bit [31:0] load;
      bit [31:0] mix;

      x = env.next_t0();
      mix = env.regs.shadow[`MH_REG_CH_ENABLE];
      window = load_of.exists(mix) ? load_of[mix] + PollMargin : env.period / 4;
      for (longint c = x + parity; c <= x + window; c += 2) begin
        ops.push_back(read_at(`MH_REG_STATUS, c));
      end
      wait_done(ops[$]);
      idle_read = -1;
      foreach (ops[i]) begin
        if (ops[i].done_cycle != ops[i].target) fail("STATUS poll off its cycle");
        if (idle_read < 0 && !ops[i].rdata[`MH_STATUS_ENGINE_BUSY]) idle_read = ops[i].done_cycle;
      end
      expect_busy(ops[0], 1'b1, $sformatf("T0+%0d", parity));
      check(idle_read > x, $sformatf("ENGINE_BUSY never cleared within T0+%0d", window));
      next_mix(following);
      read(`MH_REG_FRAME_LOAD, load);
      check(x + load[15:0] == idle_read || x + load[15:0] == idle_read - 1, $sformatf(
            "FRAME_LOAD %0d, but STATUS read busy in cycle T0+%0d and idle in T0+%0d", load[15:0],
            idle_read - 2 - x, idle_read - x));
      if (load_of.exists(mix)) begin
        check(load_of[mix] == longint'(load[15:0]), $sformatf(
              "FRAME_LOAD %0d with channels %s, %0d before with the same mix", load[15:0],
              mh_tb_hex(mix), load_of[mix]));
      end
      load_of[mix] = longint'(load[15:0]);
      loads_seen++;
      note($sformatf("channels %s: ENGINE_BUSY first reads 0 in T0+%0d (polled from T0+%0d), FRAME_LOAD %0d",
                     mh_tb_hex(mix), idle_read - x, parity, load[15:0]));
    endtask

    // Reads at the exact cycles around the first idle cycle, after a frame of the other mix
    task exact(int kind, bit [31:0] following);
      longint x;
      longint load;
      longint previous;
      bit [31:0] mix;
      mh_tb_apb_op ops[$];
      mh_tb_apb_op power[$];

      x = env.next_t0();
      mix = env.regs.shadow[`MH_REG_CH_ENABLE];
      load = load_of[mix];
      previous = load_of[mix ^ EnableShort ^ EnableLong];

      // Channel 0's snapshot around the strobe
      if (kind == 0) begin
        power.push_back(read_at(channel_reg(0, `MH_REG_CH_POWER), x - 1));
        power.push_back(read_at(channel_reg(0, `MH_REG_CH_POWER), x + 1));
      end else if (kind == 1) begin
        power.push_back(read_at(channel_reg(0, `MH_REG_CH_POWER), x - 2));
        power.push_back(read_at(channel_reg(0, `MH_REG_CH_POWER), x));
        power.push_back(read_at(channel_reg(0, `MH_REG_CH_POWER), x + 2));
      end
      case (kind)
        0: begin
          ops.push_back(read_at(`MH_REG_STATUS, x + load - 1));
          ops.push_back(read_at(`MH_REG_FRAME_LOAD, x + load + 1));
        end
        1: begin
          ops.push_back(read_at(`MH_REG_FRAME_LOAD, x + load));
          ops.push_back(read_at(`MH_REG_STATUS, x + load + 2));
        end
        default: begin
          ops.push_back(read_at(`MH_REG_FRAME_LOAD, x + load - 2));
          ops.push_back(read_at(`MH_REG_STATUS, x + load));
        end
      endcase
      foreach (power[i]) settle(power[i], "CH_POWER read around the strobe");
      foreach (ops[i]) settle(ops[i], "read around the first idle cycle");
      case (kind)
        0: begin
          expect_busy(ops[0], 1'b1, "T0 + FRAME_LOAD - 1");
          check(ops[1].rdata[15:0] == 16'(load), $sformatf(
                "FRAME_LOAD reads %0d in T0 + FRAME_LOAD + 1, expected the new %0d",
                ops[1].rdata[15:0], load));
          check(power[1].rdata != power[0].rdata,
                "CH_POWER read the same in T0-1 and T0+1, so the snapshot check is void");
        end
        1: begin
          check(ops[0].rdata[15:0] == 16'(previous), $sformatf(
                "FRAME_LOAD reads %0d in T0 + FRAME_LOAD, expected the old %0d",
                ops[0].rdata[15:0], previous));
          expect_busy(ops[1], 1'b0, "T0 + FRAME_LOAD + 2");
          check(power[1].rdata == power[0].rdata, "CH_POWER changed before the end of T0");
          check(power[2].rdata != power[1].rdata,
                "CH_POWER read the same in T0 and T0+2, so the snapshot check is void");
        end
        default: begin
          check(ops[0].rdata[15:0] == 16'(previous), $sformatf(
                "FRAME_LOAD reads %0d in T0 + FRAME_LOAD - 2, expected the old %0d",
                ops[0].rdata[15:0], previous));
          expect_busy(ops[1], 1'b0, "T0 + FRAME_LOAD");
        end
      endcase
      next_mix(following);
    endtask

    virtual task run();
      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      for (int c = 0; c < 5; c++) begin
        use_plant(c, FarWhite, -12.0 - 2.0 * c, 8.0 + c, 1.0 + c, 1'b0, 45.0);
      end
      set_channels(EnableShort, 0, 0, 0);
      env.traffic.send_enable = EnableLong;
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      start_run();
      wait_frames(2);

      note("shadow writes before an ignored strobe");
      shadow_across_ignored();
      note("STATUS.PENDING around T0");
      pending_at_t0();
      check_quiet("after the shadow cases");

      // Two frames of each mix, polled from T0 and from T0+1
      note("measuring the busy time of each mix");
      wait_frames(1);
      measure(EnableShort, 0, EnableShort);
      measure(EnableShort, 1, EnableLong);
      measure(EnableLong, 0, EnableLong);
      measure(EnableLong, 1, EnableShort);

      // Alternate the mixes so that FRAME_LOAD changes at every first idle cycle
      note("reading around the first idle cycle of alternating mixes");
      for (int i = 0; i < 6; i++) begin
        exact(i / 2, (i % 2 == 0) ? EnableLong : EnableShort);
      end
      check(load_of[EnableShort] != load_of[EnableLong], "both mixes have the same load");
      check_quiet("end");
    endtask
  endclass

  // A 16-bit channel counter wraps at its width, with both streams overrunning one entry
  class mh_tb_test_counter_wrap extends mh_tb_test;
    localparam int Channel = 2;
    localparam longint Cycles = 32800;

    function new();
      super.new("counter_wrap");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 4;
      set_watchdog(frames + 8);
    endfunction

    virtual task run();
      longint start;
      longint wrap;
      mh_tb_apb_op ops[$];

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      write(`MH_REG_IRQ_ENABLE, 32'h1 << `MH_IRQ_OVERRUN);

      // One beat per stream and cycle for one entry before the first strobe
      start = env.now + 20;
      for (longint i = 0; i < Cycles; i++) begin
        env.add_beat(Rin, start + i, Channel, 0, 16'(rng.next()));
        env.add_beat(Sin, start + i, Channel, 0, 16'(rng.next()));
      end
      note($sformatf("%0d cycles of beats for channel %0d on both streams from cycle %0d", Cycles,
                     Channel, start));

      // The count after the handshakes of cycles start .. c-2 is 2*(c-2-start)
      wrap = start + 2 + 32768;
      ops.push_back(env.queue_apb(1'b0, channel_reg(Channel, `MH_REG_CH_OVERRUN_COUNT), 0,
                                  wrap - 1));
      ops.push_back(env.queue_apb(1'b0, channel_reg(Channel, `MH_REG_CH_OVERRUN_COUNT), 0,
                                  wrap + 1));
      ops.push_back(env.queue_apb(1'b1, `MH_REG_OVERRUN_FLAGS, 32'hFFFF_FFFF, wrap + 3));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_OVERRUN_FLAGS, 0, wrap + 5));
      ops.push_back(env.queue_apb(1'b0, channel_reg(Channel, `MH_REG_CH_OVERRUN_COUNT), 0,
                                  start + Cycles + 4));
      foreach (ops[i]) begin
        wait_done(ops[i]);
        check(ops[i].done_cycle == ops[i].target, "a transfer around the wrap missed its cycle");
      end
      note($sformatf("CH_OVERRUN_COUNT reads %s in cycle %0d, %s in cycle %0d and %s at the end",
                     mh_tb_hex(ops[0].rdata), ops[0].done_cycle, mh_tb_hex(ops[1].rdata),
                     ops[1].done_cycle, mh_tb_hex(ops[4].rdata)));
      check(ops[0].rdata == 32'h0000_FFFE, $sformatf(
            "CH_OVERRUN_COUNT reads %s before the wrap, expected 0x0000FFFE",
            mh_tb_hex(ops[0].rdata)));
      check(ops[1].rdata == 32'h0000_0002, $sformatf(
            "CH_OVERRUN_COUNT reads %s after the wrap, expected 0x00000002 (no saturation)",
            mh_tb_hex(ops[1].rdata)));
      check(ops[3].rdata == 32'h1 << Channel, $sformatf(
            "OVERRUN_FLAGS reads %s after a W1C while overruns go on", mh_tb_hex(ops[3].rdata)));
      check(ops[4].rdata == 32'((2 * (Cycles - 1)) % 65536), $sformatf(
            "CH_OVERRUN_COUNT reads %s after %0d overruns", mh_tb_hex(ops[4].rdata),
            2 * (Cycles - 1)));
      expect_field(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_OVERRUN, 32'h1 << `MH_IRQ_OVERRUN,
                   "IRQ_STATUS.OVERRUN");

      // The last beat of the entry is the one processed
      set_channels(32'h1 << Channel, 0, 0, 0);
      start_run();
      for (int f = 1; f <= frames; f++) begin
        wait_frames(1);
        check_quiet($sformatf("frame %0d", f));
      end
    endtask
  endclass

  // Detector events against W1C writes, restarts, clears, ignored strobes and reset at the
  // strobe that posts them
  class mh_tb_test_detector_posting extends mh_tb_test;
    localparam int FrameLimit = 120;
    localparam int ToneEven = 4;
    localparam int ToneOdd = 5;
    localparam int ToneLong = 6;
    localparam int ToneNarrow = 2;
    localparam int NumDetectorBits = 4;

    // Settings of event_timing that raise every detector event on random traffic
    localparam bit [31:0] NccNeverTrained = 32'hFF06_C000;
    localparam bit [31:0] EpcOnAnyDrop = 32'h0001_0000;
    localparam bit [31:0] DivergeEarly = 32'h0002_7FFF;
    localparam bit [31:0] ToneShortBlocks = 32'h0000_0202;
    localparam bit [31:0] ToneAnySignal = 32'h0000_0001;
    localparam bit [31:0] ToneAnyInterval = 32'h00FF_0101;

    int detector_bits[NumDetectorBits];
    bit lost[NumDetectorBits];
    bit won[NumDetectorBits];
    bit [31:0] enable;
    bit [31:0] wideband;
    int round;

    function new();
      super.new("detector_posting");
      detector_bits = '{`MH_IRQ_EPC, `MH_IRQ_DIVERGE, `MH_IRQ_TONE_ANSWER, `MH_IRQ_TONE_REVERSAL};
      foreach (lost[i]) begin
        lost[i] = 1'b0;
        won[i] = 1'b0;
      end
      round = 0;
    endfunction

    virtual function void configure();
      super.configure();
      frames = FrameLimit + 12;
      set_watchdog(frames);
    endfunction

    function bit [31:0] tone_enable(int count);
      bit [31:0] value;
      value = 0;
      value[(count % 2 == 0) ? ToneEven : ToneOdd] = 1'b1;
      value[ToneLong] = count % 4 != 3;
      value[ToneNarrow] = count % 8 != 7;
      return value;
    endfunction

    // Detector bits whose events the next accepted strobe posts
    function bit [31:0] pending_bits();
      bit [31:0] bits;
      bits = 0;
      foreach (detector_bits[i]) begin
        bits[detector_bits[i]] = env.regs.detector_irq_pending[detector_bits[i]];
      end
      return bits;
    endfunction

    function bit all_placed();
      foreach (lost[i]) if (!lost[i] || !won[i]) return 1'b0;
      return 1'b1;
    endfunction

    // Move the tone disabler on for the next strobe
    function void queue_tone_step(longint target);
      round++;
      void'(env.queue_apb(1'b1, `MH_REG_CH_TONE_ENABLE, tone_enable(round), target));
    endfunction

    // A W1C in T0 of the posting strobe loses, one in T0 + 1 wins
    task w1c_round();
      longint x;
      bit [31:0] bits;
      bit win;
      mh_tb_apb_op ops[$];
      x = env.next_t0();
      bits = pending_bits();
      win = round % 2 == 1;
      queue_tone_step(x - 200);
      ops.push_back(env.queue_apb(1'b1, `MH_REG_IRQ_STATUS, IrqAll, x - 100));
      ops.push_back(env.queue_apb(1'b1, `MH_REG_IRQ_STATUS, bits, win ? x + 1 : x));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_IRQ_STATUS, 0, x + 3));
      foreach (ops[i]) begin
        wait_done(ops[i]);
        check(ops[i].done_cycle == ops[i].target, "a status transfer missed its cycle");
      end
      foreach (detector_bits[i]) begin
        if (!bits[detector_bits[i]]) continue;
        if (win) begin
          check(!ops[2].rdata[detector_bits[i]], $sformatf(
                "IRQ_STATUS bit %0d still set after a W1C in T0 + 1 of its posting strobe",
                detector_bits[i]));
          won[i] = 1'b1;
        end else begin
          check(ops[2].rdata[detector_bits[i]], $sformatf(
                "IRQ_STATUS bit %0d cleared by a W1C in T0 of its posting strobe",
                detector_bits[i]));
          lost[i] = 1'b1;
        end
      end
    endtask

    // Read a count in the cycle before and after a strobe's posting
    task counts_around(longint x, output bit [31:0] epc_before, output bit [31:0] epc_after,
                       output bit [31:0] diverge_before, output bit [31:0] diverge_after);
      mh_tb_apb_op ops[$];
      ops.push_back(env.queue_apb(1'b0, `MH_REG_EPC_COUNT, 0, x - 2));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_DIVERGE_COUNT, 0, x));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_EPC_COUNT, 0, x + 2));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_DIVERGE_COUNT, 0, x + 4));
      foreach (ops[i]) wait_done(ops[i]);
      epc_before = ops[0].rdata;
      diverge_before = ops[1].rdata;
      epc_after = ops[2].rdata;
      diverge_after = ops[3].rdata;
    endtask

    // Wait for a frame with EPC and divergence events to post
    task frame_with_events(string label);
      for (int f = 0; f < 40; f++) begin
        if (env.regs.epc_pending > 0 && env.regs.diverge_pending > 0) return;
        wait_frames(1);
      end
      fail({"no frame with EPC and divergence events for ", label});
    endtask

    // Every channel restarts and is cleared at the strobe that posts its events
    task restart_at_posting();
      longint x;
      int unsigned epc;
      int unsigned diverge;
      bit [31:0] epc_before;
      bit [31:0] epc_after;
      bit [31:0] diverge_before;
      bit [31:0] diverge_after;
      frame_with_events("the restart");
      x = env.next_t0();
      epc = env.regs.epc_pending;
      diverge = env.regs.diverge_pending;
      wideband = wideband ^ enable;
      write(`MH_REG_CH_WIDEBAND, wideband);
      write(`MH_REG_CH_CLEAR, enable);
      env.traffic.send_wideband = wideband;
      counts_around(x, epc_before, epc_after, diverge_before, diverge_after);
      note($sformatf("%0d EPC and %0d divergence events posted at a strobe that restarts and clears every channel",
                     epc, diverge));
      check(epc_after == epc_before + epc && diverge_after == diverge_before + diverge, $sformatf(
            "EPC_COUNT %0d to %0d and DIVERGE_COUNT %0d to %0d at a restarting strobe, expected increases of %0d and %0d",
            epc_before, epc_after, diverge_before, diverge_after, epc, diverge));
    endtask

    // An ignored strobe posts nothing, and the next accepted one posts the events
    task ignored_strobe();
      longint t0;
      longint x;
      int unsigned epc;
      int unsigned diverge;
      mh_tb_apb_op ops[$];
      bit [31:0] epc_before;
      bit [31:0] epc_after;
      bit [31:0] diverge_before;
      bit [31:0] diverge_after;
      frame_with_events("the ignored strobe");
      t0 = env.frame.t0;
      x = env.next_t0();
      epc = env.regs.epc_pending;
      diverge = env.regs.diverge_pending;
      ops.push_back(env.queue_apb(1'b1, `MH_REG_IRQ_STATUS, IrqAll, t0 + 480));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_EPC_COUNT, 0, t0 + 490));
      env.extra_strobe(t0 + 500);
      ops.push_back(env.queue_apb(1'b0, `MH_REG_EPC_COUNT, 0, t0 + 503));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_DIVERGE_COUNT, 0, t0 + 505));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_IRQ_STATUS, 0, t0 + 507));
      foreach (ops[i]) wait_done(ops[i]);
      check(ops[4].rdata[`MH_IRQ_STROBE_ERR], "the strobe at T0 + 501 was not ignored");
      check(ops[2].rdata == ops[1].rdata, $sformatf(
            "EPC_COUNT went from %0d to %0d at an ignored strobe", ops[1].rdata, ops[2].rdata));
      check((ops[4].rdata & pending_bits()) == 0, $sformatf(
            "IRQ_STATUS %s after an ignored strobe, with detector events waiting",
            mh_tb_hex(ops[4].rdata)));
      counts_around(x, epc_before, epc_after, diverge_before, diverge_after);
      check(epc_before == ops[2].rdata && diverge_before == ops[3].rdata,
            "a detector count moved between the ignored and the accepted strobe");
      check(epc_after == epc_before + epc && diverge_after == diverge_before + diverge, $sformatf(
            "EPC_COUNT %0d to %0d and DIVERGE_COUNT %0d to %0d at the accepted strobe, expected increases of %0d and %0d",
            epc_before, epc_after, diverge_before, diverge_after, epc, diverge));
    endtask

    // A reset between the frame that declares events and their strobe discards them
    task reset_discards();
      longint t0;
      longint x;
      mh_tb_apb_op ops[$];
      frame_with_events("the reset");
      t0 = env.frame.t0;
      note($sformatf("reset at T0+600 with %0d EPC and %0d divergence events waiting",
                     env.regs.epc_pending, env.regs.diverge_pending));
      wait_apb_idle();
      env.apply_reset(t0 + 600, 10);
      x = env.next_t0();
      wait_until(t0 + 612);
      ops.push_back(env.queue_apb(1'b0, `MH_REG_EPC_COUNT, 0, x + 2));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_DIVERGE_COUNT, 0, x + 4));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_IRQ_STATUS, 0, x + 6));
      ops.push_back(env.queue_apb(1'b0, `MH_REG_FRAME_COUNT, 0, x + 8));
      foreach (ops[i]) wait_done(ops[i]);
      check(ops[3].rdata == 1, $sformatf("FRAME_COUNT reads %0d after the first strobe since reset",
                                         ops[3].rdata));
      check(ops[0].rdata == 0 && ops[1].rdata == 0, $sformatf(
            "EPC_COUNT %0d and DIVERGE_COUNT %0d after the first strobe since reset",
            ops[0].rdata, ops[1].rdata));
      check((ops[2].rdata & 32'h0000_0780) == 0, $sformatf(
            "IRQ_STATUS %s after the first strobe since reset", mh_tb_hex(ops[2].rdata)));
    endtask

    virtual task run();
      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      enable = channel_mask() & ~32'h80;
      wideband = enable & ~(32'h1 << ToneNarrow);
      set_channels(enable, wideband, 0, 0);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      write_check(`MH_REG_DTD_NCC, NccNeverTrained);
      write_check(`MH_REG_EPC_DETECT, EpcOnAnyDrop);
      write_check(`MH_REG_DIVERGE, DivergeEarly);
      write_check(`MH_REG_TONE_BLOCK, ToneShortBlocks);
      write_check(`MH_REG_TONE_LEVEL, ToneAnySignal);
      write_check(`MH_REG_TONE_TIMING, ToneAnyInterval);
      write_check(`MH_REG_CH_TONE_ENABLE, tone_enable(0));
      start_run();
      wait_frames(2);

      // W1C against the posting of each detector bit, in T0 and in T0 + 1
      while (!all_placed() && frame_number() < FrameLimit) begin
        wait_frames(1);
        if (pending_bits() != 0) w1c_round();
        else queue_tone_step(env.next_t0() - 200);
      end
      foreach (detector_bits[i]) begin
        check(lost[i] && won[i], $sformatf(
              "IRQ_STATUS bit %0d: W1C in T0 %s, in T0 + 1 %s", detector_bits[i],
              lost[i] ? "placed" : "never placed", won[i] ? "placed" : "never placed"));
      end
      note($sformatf("every detector bit met a W1C in T0 and in T0 + 1 of its posting strobe by frame %0d",
                     frame_number()));
      check_quiet("after the W1C rounds");

      restart_at_posting();
      wait_frames(1);
      ignored_strobe();
      check_quiet("after the ignored strobe");
      reset_discards();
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
      "register_map": begin
        mh_tb_test_register_map test;
        test = new();
        return test;
      end
      "status_timing": begin
        mh_tb_test_status_timing test;
        test = new();
        return test;
      end
      "counter_wrap": begin
        mh_tb_test_counter_wrap test;
        test = new();
        return test;
      end
      "detector_posting": begin
        mh_tb_test_detector_posting test;
        test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
