// Nonlinear processor and comfort-noise tests

`include "mh_defs.vh"

// Cycle counts are longint and sizes int, and the mix is intended throughout
/* verilator lint_off WIDTHEXPAND */

package mh_tb_nlp_tests_pkg;

  import mh_ref_pkg::*;
  import mh_ref_nlp_pkg::*;
  import mh_plant_pkg::*;
  import mh_tb_pkg::*;
  import mh_tb_tests_pkg::*;

  localparam real CngLevelTarget = 2.0;
  localparam real ShapeTolerance = 0.1;
  localparam real ToneLevelBound = 6.0;
  localparam int MinNoiseSamples = 1000;
  localparam int WeightUnity = 65536;
  localparam int ImpulseLength = 4096;
  localparam real FullScaleSineDbm0 = 3.14;

  // Follows every Sout beat with the model's processor state and the plant's sample
  class mh_tb_cng_observer extends mh_tb_observer;
    mh_tb_traffic traffic;
    mh_tb_log log;
    mh_ref_result_t pending[MaxChannels][$];
    bit measuring;
    int attack[MaxChannels];
    int release_step[MaxChannels];
    int fade[MaxChannels];

    // Background from the plant, over every measured sample
    real bg_lag[MaxChannels][3];
    real bg_prev[MaxChannels][2];
    longint bg_count[MaxChannels];

    // Comfort noise on Sout, over runs of samples with the gate fully closed
    real cn_lag[MaxChannels][3];
    real cn_prev[MaxChannels][2];
    longint cn_run[MaxChannels];
    longint cn_count[MaxChannels];
    longint cn_saturated[MaxChannels];

    // Gate and crossfade events
    bit have_last[MaxChannels];
    mh_ref_result_t last[MaxChannels];
    longint closings[MaxChannels];
    longint opened_by_talk[MaxChannels];
    longint opened_by_far[MaxChannels];
    longint opened_by_off[MaxChannels];
    longint fades_out[MaxChannels];
    longint fades_in[MaxChannels];
    longint jumps[MaxChannels];
    longint sin_samples[MaxChannels];
    longint sin_mismatches[MaxChannels];
    longint index[MaxChannels];

    // Answer tone and reversal
    longint answer_at[MaxChannels];
    longint reversal_at[MaxChannels];
    bit noise_at_answer[MaxChannels];
    bit noise_at_reversal[MaxChannels];
    longint sin_from[MaxChannels];
    longint fit_from_frame[MaxChannels];

    // Refits closed while measuring, and the fits that the comfort noise played
    mh_ref_nlp models[MaxChannels];
    bit print_refits;
    longint block_fits[MaxChannels];
    real block_lag[MaxChannels][3];
    real block_lag_square[MaxChannels][3];
    real fit_lag[MaxChannels][3];
    real fit_lag_square[MaxChannels][3];
    longint cached_install[MaxChannels];
    real playing_fit_lag[MaxChannels][3];
    real expected_lag[MaxChannels][3];
    longint expected_count[MaxChannels];
    longint fits_played[MaxChannels];
    longint played_install[MaxChannels];

    function new(mh_tb_traffic traffic, mh_tb_log log);
      this.traffic = traffic;
      this.log = log;
      measuring = 1'b0;
      print_refits = $test$plusargs("REFITS");
      for (int c = 0; c < MaxChannels; c++) begin
        attack[c] = 16'h0200;
        release_step[c] = 16'h0800;
        fade[c] = 16'h0400;
        for (int k = 0; k < 3; k++) begin
          bg_lag[c][k] = 0.0;
          cn_lag[c][k] = 0.0;
        end
        bg_prev[c] = '{0.0, 0.0};
        cn_prev[c] = '{0.0, 0.0};
        bg_count[c] = 0;
        cn_run[c] = 0;
        cn_count[c] = 0;
        cn_saturated[c] = 0;
        have_last[c] = 1'b0;
        closings[c] = 0;
        opened_by_talk[c] = 0;
        opened_by_far[c] = 0;
        opened_by_off[c] = 0;
        fades_out[c] = 0;
        fades_in[c] = 0;
        jumps[c] = 0;
        sin_samples[c] = 0;
        sin_mismatches[c] = 0;
        index[c] = 0;
        answer_at[c] = -1;
        reversal_at[c] = -1;
        noise_at_answer[c] = 1'b0;
        noise_at_reversal[c] = 1'b0;
        sin_from[c] = -1;
        fit_from_frame[c] = -1;
        models[c] = null;
        block_fits[c] = 0;
        for (int k = 0; k < 3; k++) begin
          block_lag[c][k] = 0.0;
          block_lag_square[c][k] = 0.0;
          fit_lag[c][k] = 0.0;
          fit_lag_square[c][k] = 0.0;
          playing_fit_lag[c][k] = 0.0;
          expected_lag[c][k] = 0.0;
        end
        cached_install[c] = -1;
        expected_count[c] = 0;
        fits_played[c] = 0;
        played_install[c] = -1;
      end
    endfunction

    // Normalized lags 1 and 2 of the all-pole filter of a fit, from its impulse response
    function void lags_of_fit(int a[Order], output real lag[3]);
      real response[Order+1];
      real value;
      real power[3];
      foreach (response[i]) response[i] = 0.0;
      power = '{0.0, 0.0, 0.0};
      for (int n = 0; n < ImpulseLength; n++) begin
        value = (n == 0) ? 1.0 : 0.0;
        for (int i = 1; i <= Order; i++) value -= real'(a[i-1]) / 32768.0 * response[i];
        for (int i = Order; i > 1; i--) response[i] = response[i-1];
        response[1] = value;
        power[0] += value * value;
        power[1] += value * response[2];
        power[2] += value * response[3];
      end
      lag[0] = 1.0;
      lag[1] = power[1] / power[0];
      lag[2] = power[2] / power[0];
    endfunction

    // Log the block and the fit of every accepted refit
    function void log_refit(int channel);
      mh_ref_nlp_refit_t refit;
      real lag[3];
      real value;
      refit = models[channel].last_refit;
      if (refit.outcome != FitAccepted || refit.block[0] <= 0) return;
      lags_of_fit(refit.a, lag);
      block_fits[channel]++;
      for (int k = 1; k <= 2; k++) begin
        value = real'(refit.block[k]) / real'(refit.block[0]);
        block_lag[channel][k] += value;
        block_lag_square[channel][k] += value * value;
        fit_lag[channel][k] += lag[k];
        fit_lag_square[channel][k] += lag[k] * lag[k];
      end
      if (print_refits) begin
        log.note($sformatf(
            "channel %0d refit at frame %0d: count %0d, block lags %.3f %.3f, fit lags %.3f %.3f",
            channel, refit.frame, refit.count, real'(refit.block[1]) / real'(refit.block[0]),
            real'(refit.block[2]) / real'(refit.block[0]), lag[1], lag[2]));
      end
    endfunction

    // Track which fit each comfort-noise sample comes from
    function void follow_fit(int channel, mh_ref_result_t result);
      mh_ref_nlp model;
      model = models[channel];
      if (model.installs != cached_install[channel]) begin
        lags_of_fit(model.a, playing_fit_lag[channel]);
        cached_install[channel] = model.installs;
      end
      if (!playing(result)) return;
      if (played_install[channel] != model.installs) begin
        fits_played[channel]++;
        played_install[channel] = model.installs;
      end
      for (int k = 1; k <= 2; k++) expected_lag[channel][k] += playing_fit_lag[channel][k];
      expected_count[channel]++;
    endfunction

    virtual function void processed(int channel, int subframe, mh_ref_result_t result);
      pending[channel].push_back(result);
      if (!measuring || models[channel] == null) return;
      if (result.nlp.closed) log_refit(channel);
      follow_fit(channel, result);
    endfunction

    function real spread(real sum, real square, longint count);
      real mean;
      if (count < 2) return 0.0;
      mean = sum / real'(count);
      return $sqrt((square - real'(count) * mean * mean) / real'(count - 1));
    endfunction

    // Mean and spread of the refits and the lags the played fits predict
    function string refit_figures(int channel);
      longint n;
      n = block_fits[channel];
      if (n == 0 || expected_count[channel] == 0) return "no accepted refit while measuring";
      return $sformatf({"%0d accepted refits, block lag 1 %.3f (spread %.3f), lag 2 %.3f (spread %.3f), ",
                        "fit lag 1 %.3f (spread %.3f), lag 2 %.3f (spread %.3f); ",
                        "comfort noise drew on %0d fits, whose lags predict %.3f %.3f"},
                       n, block_lag[channel][1] / n,
                       spread(block_lag[channel][1], block_lag_square[channel][1], n),
                       block_lag[channel][2] / n,
                       spread(block_lag[channel][2], block_lag_square[channel][2], n),
                       fit_lag[channel][1] / n,
                       spread(fit_lag[channel][1], fit_lag_square[channel][1], n),
                       fit_lag[channel][2] / n,
                       spread(fit_lag[channel][2], fit_lag_square[channel][2], n),
                       fits_played[channel], expected_lag[channel][1] / expected_count[channel],
                       expected_lag[channel][2] / expected_count[channel]);
    endfunction

    function bit playing(mh_ref_result_t result);
      return result.nlp.w == 0 && result.nlp.fit;
    endfunction

    // Weights move by at most their step per sample
    function void check_ramps(int channel, mh_ref_result_t result);
      int step_w;
      int step_v;
      if (!have_last[channel]) return;
      step_w = result.nlp.w - last[channel].nlp.w;
      step_v = result.nlp.v - last[channel].nlp.v;
      if (step_w > release_step[channel] || -step_w > attack[channel] ||
          step_v > fade[channel] || -step_v > fade[channel]) begin
        jumps[channel]++;
      end
    endfunction

    function void count_events(int channel, mh_ref_result_t result);
      mh_ref_result_t previous;
      if (!have_last[channel]) return;
      previous = last[channel];
      if (!previous.nlp.gate && result.nlp.gate) closings[channel]++;
      if (previous.nlp.gate && !result.nlp.gate) begin
        if (!result.nlp.on) opened_by_off[channel]++;
        else if (result.dt) opened_by_talk[channel]++;
        else if (!result.far_active) opened_by_far[channel]++;
      end
      if (previous.nlp.v == WeightUnity && result.nlp.v < WeightUnity) fades_out[channel]++;
      if (previous.nlp.v == 0 && result.nlp.v > 0) fades_in[channel]++;
      if (!previous.answer && result.answer && answer_at[channel] < 0) begin
        answer_at[channel] = index[channel];
        noise_at_answer[channel] = playing(previous);
      end
      if (!previous.reversal && result.reversal && reversal_at[channel] < 0) begin
        reversal_at[channel] = index[channel];
        noise_at_reversal[channel] = playing(previous);
      end
    endfunction

    virtual function void delivered(int stream, mh_tb_entry_t entry, bit [15:0] data,
                                    longint cycle);
      mh_tb_sample_t sample;
      mh_ref_result_t result;
      int channel;
      real value;
      if (stream != Sout) return;
      channel = int'(entry.user[5:1]);
      if (pending[channel].size() == 0 || traffic.kept[channel].size() == 0) begin
        log.error($sformatf("Sout beat of channel %0d without a model result or plant sample",
                            channel));
        return;
      end
      result = pending[channel].pop_front();
      sample = traffic.kept[channel].pop_front();
      if (sample.sin != entry.d) begin
        log.error($sformatf("channel %0d sample %0d out of step with the plant", channel,
                            index[channel]));
      end
      check_ramps(channel, result);
      count_events(channel, result);

      // Sin through once both crossfades are over
      if (result.nlp.v == 0 && result.nlp.w == WeightUnity) begin
        sin_samples[channel]++;
        if (shortint'(data) != entry.d) sin_mismatches[channel]++;
        if (sin_from[channel] < 0) sin_from[channel] = index[channel];
      end
      if (result.nlp.fit && fit_from_frame[channel] < 0) begin
        fit_from_frame[channel] = index[channel];
      end

      if (measuring) begin
        // Background of the plant
        value = sample.noise;
        bg_lag[channel][0] += value * value;
        bg_lag[channel][1] += value * bg_prev[channel][0];
        bg_lag[channel][2] += value * bg_prev[channel][1];
        bg_prev[channel][1] = bg_prev[channel][0];
        bg_prev[channel][0] = value;
        bg_count[channel]++;

        // Comfort noise where the gate is fully closed
        if (playing(result)) begin
          value = real'(shortint'(data));
          cn_lag[channel][0] += value * value;
          if (cn_run[channel] >= 1) cn_lag[channel][1] += value * cn_prev[channel][0];
          if (cn_run[channel] >= 2) cn_lag[channel][2] += value * cn_prev[channel][1];
          cn_prev[channel][1] = cn_prev[channel][0];
          cn_prev[channel][0] = value;
          cn_run[channel]++;
          cn_count[channel]++;
          if (shortint'(data) == 16'sh7fff || shortint'(data) == 16'sh8000) cn_saturated[channel]++;
        end else begin
          cn_run[channel] = 0;
        end
      end
      last[channel] = result;
      have_last[channel] = 1'b1;
      index[channel]++;
    endfunction

    function real db(real value);
      if (value <= 0.0) return -999.0;
      return 10.0 * $log10(value);
    endfunction

    function real background_db(int channel);
      if (bg_count[channel] == 0) return -999.0;
      return db(bg_lag[channel][0] / real'(bg_count[channel]));
    endfunction

    function real noise_db(int channel);
      if (cn_count[channel] == 0) return -999.0;
      return db(cn_lag[channel][0] / real'(cn_count[channel]));
    endfunction

    function real background_lag(int channel, int lag);
      if (bg_lag[channel][0] <= 0.0) return 0.0;
      return bg_lag[channel][lag] / bg_lag[channel][0];
    endfunction

    function real noise_lag(int channel, int lag);
      if (cn_lag[channel][0] <= 0.0) return 0.0;
      return cn_lag[channel][lag] / cn_lag[channel][0];
    endfunction
  endclass

  // Shared setup of the processor tests
  virtual class mh_tb_nlp_test extends mh_tb_test;
    // Strobe period of the long comfort-noise runs at 2 channels of 8 taps
    localparam int SmallPeriod = 450;

    mh_tb_cng_observer cng;

    function new(string name);
      super.new(name);
    endfunction

    // Strobe period at 2 channels of 8 taps, unless +PERIOD is given. The three passes and a
    // refit, which ends within 254 cycles of its record, fit in it with room to spare
    // (cng_soft_seed still runs clean at 350), and a strobe that finds the engine busy fails the
    // run. The period sets the CPU time of these long runs.
    function void small_period();
      if ($test$plusargs("PERIOD=")) return;
      every_strobe_accepted = 1'b1;
      env.set_period(SmallPeriod);
    endfunction

    function void use_nlp_plant(int channel, int far_kind, real erl_db, real delay_ms,
                                bit wideband, real noise_db, int noise_kind);
      mh_plant_channel plant;
      use_plant(channel, far_kind, -15.0, erl_db, delay_ms, wideband, noise_db);
      plant = plant_of(channel);
      if (plant == null) return;
      plant.channel_cfg.noise_kind = noise_kind;
    endfunction

    // Spurt and pause lengths in seconds, with a first spurt of the shortest length
    function void set_spurts(int channel, real spurt_min, real spurt_max, real pause_min,
                             real pause_max);
      mh_plant_channel plant;
      plant = plant_of(channel);
      if (plant == null) return;
      plant.spurt_min_s = spurt_min;
      plant.spurt_max_s = spurt_max;
      plant.pause_min_s = pause_min;
      plant.pause_max_s = pause_max;
      plant.far_left = $rtoi(spurt_min * plant.fs);
    endfunction

    // Shorter spurts and pauses for the short tail of the mid set
    function void short_spurts(int channel);
      set_spurts(channel, 0.08, 0.16, 0.08, 0.16);
    endfunction

    function void observe();
      env.traffic.keep_samples = 1'b1;
      cng = new(env.traffic, env.log);
      for (int c = 0; c < env.num_channels; c++) cng.models[c] = model_of(c);
      env.frame.observer = cng;
    endfunction

    function mh_ref_nlp model_of(int channel);
      return env.frame.channel_model[channel].nlp;
    endfunction

    task run_frames(int count, string label);
      for (int f = 1; f <= count; f++) begin
        wait_frames(1);
        if (f % 800 == 0) note($sformatf("%s: %0d ms of %0d", label, f / 8, count / 8));
      end
    endtask

    function void report_refits(int channel);
      mh_ref_nlp nlp;
      nlp = model_of(channel);
      note($sformatf(
           "channel %0d refits: skipped %0d, R[0] zero %0d, rejected %0d, accepted %0d, installed %0d",
           channel, nlp.refits[FitSkipped], nlp.refits[FitZero], nlp.refits[FitRejected],
           nlp.refits[FitAccepted], nlp.installs));
      note($sformatf(
           "channel %0d: %0d seeds started by a drop of ps, longest drop %0d samples, %0d blocks with a seed sample",
           channel, nlp.drop_seeds, nlp.longest_low, nlp.seeded_blocks));
      note($sformatf("channel %0d: %s", channel, cng.refit_figures(channel)));
    endfunction

    // Level and shape of the comfort noise against the plant's background
    function void check_noise(int channel, string label, real level_limit, bit check_shape);
      real level;
      real lag_difference[3];
      level = cng.noise_db(channel) - cng.background_db(channel);
      for (int k = 1; k <= 2; k++) begin
        lag_difference[k] = cng.noise_lag(channel, k) - cng.background_lag(channel, k);
      end
      note($sformatf(
           "channel %0d (%s): background %.2f dB, comfort noise %.2f dB over %0d samples, difference %.2f dB",
           channel, label, cng.background_db(channel), cng.noise_db(channel),
           cng.cn_count[channel], level));
      note($sformatf(
           "channel %0d: normalized lags 1 and 2 of the background %.3f %.3f, of the comfort noise %.3f %.3f, differences %.3f %.3f",
           channel, cng.background_lag(channel, 1), cng.background_lag(channel, 2),
           cng.noise_lag(channel, 1), cng.noise_lag(channel, 2), lag_difference[1],
           lag_difference[2]));
      check(cng.cn_count[channel] >= MinNoiseSamples, $sformatf(
            "channel %0d: only %0d comfort-noise samples with the gate closed", channel,
            cng.cn_count[channel]));
      check(level <= level_limit && level >= -level_limit, $sformatf(
            "channel %0d: comfort noise %.2f dB from the background, limit %.1f dB", channel,
            level, level_limit));
      check(cng.cn_saturated[channel] == 0, $sformatf(
            "channel %0d: %0d comfort-noise samples at full scale", channel,
            cng.cn_saturated[channel]));
      if (check_shape) begin
        for (int k = 1; k <= 2; k++) begin
          check(lag_difference[k] <= ShapeTolerance && lag_difference[k] >= -ShapeTolerance,
                $sformatf("channel %0d: lag %0d of the comfort noise differs by %.3f, limit %.2f",
                          channel, k, lag_difference[k], ShapeTolerance));
        end
      end
      check(cng.jumps[channel] == 0, $sformatf(
            "channel %0d: %0d weight steps larger than the ramp", channel, cng.jumps[channel]));
    endfunction
  endclass

  // Comfort-noise level and shape at ERL 6 dB, far-end spurts, four channels
  class mh_tb_test_cng_level extends mh_tb_nlp_test;
    int settle;

    function new();
      super.new("cng_level");
    endfunction

    virtual function void configure();
      super.configure();
      settle = plusarg_int("SETTLE", 1600);
      frames = plusarg_int("FRAMES", 6400);
      if (!$test$plusargs("PERIOD=")) env.set_period(3500);
      set_watchdog(settle + frames + 8);
    endfunction

    virtual task run();
      bit [31:0] enable;
      bit [31:0] wideband;
      real delay[4];
      int kind[4];
      string name;

      if (!require_sizes(4, 1024, 64, 16)) return;
      wait_reset_done();

      // Channels 0 and 1 narrowband, 2 and 3 wideband, all at ERL 6 dB
      delay = '{10.0, 30.0, 20.0, 40.0};
      kind = '{NoiseColoured, NoiseWhite, NoiseColoured, NoiseColoured};
      enable = 32'h0F;
      wideband = 32'h0C;
      for (int c = 0; c < 4; c++) begin
        use_nlp_plant(c, FarSpurts, 6.0, delay[c], wideband[c], 40.0, kind[c]);
        set_spurts(c, 0.15, 0.3, 0.3, 0.45);
      end
      observe();
      set_channels(enable, wideband, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, enable);
      start_run();

      run_frames(settle, "settling");
      check_quiet("settled");
      cng.measuring = 1'b1;
      run_frames(frames, "measuring");
      check_quiet("end");

      for (int c = 0; c < 4; c++) begin
        name = $sformatf("%s, %s background", wideband[c] ? "wideband" : "narrowband",
                         (kind[c] == NoiseWhite) ? "white" : "coloured");
        report_refits(c);
        check(model_of(c).installs > 0, $sformatf("channel %0d: no refit was installed", c));
        check_noise(c, name, CngLevelTarget, 1'b1);
      end
    endtask
  endclass

  // Gate closing and opening with ramps, double talk, a register and a bypass fade
  class mh_tb_test_nlp_gating extends mh_tb_nlp_test;
    function new();
      super.new("nlp_gating");
    endfunction

    // Every event that the end checks count has been seen, channel 3 has faded back to the
    // residual, and channel 2 has closed its gate again since the release
    function bit all_seen(longint closed);
      for (int c = 0; c < 4; c++) begin
        if (cng.closings[c] == 0 || cng.opened_by_far[c] == 0) return 1'b0;
      end
      return cng.opened_by_talk[0] > 0 && cng.opened_by_talk[1] > 0 &&
          cng.last[3].nlp.v == WeightUnity && cng.closings[2] > closed;
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 6400);
      half_period();
      set_watchdog(frames + 808);
    endfunction

    virtual task run();
      bit [31:0] enable;
      bit [31:0] wideband;
      mh_plant_channel plant;
      int segment;
      int waited;
      longint closed;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Channels 0 and 1 with near-end speech, 2 and 3 with background only
      enable = 32'h0F;
      wideband = 32'h0A;
      for (int c = 0; c < 4; c++) begin
        use_nlp_plant(c, FarSpurts, 10.0, 1.0 + 0.5 * c, wideband[c], 45.0,
                      (c % 2 == 0) ? NoiseColoured : NoiseWhite);
        short_spurts(c);
      end
      observe();
      set_channels(enable, wideband, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, enable);
      start_run();

      // Converge and gate, then add near-end speech on channels 0 and 1
      segment = frames / 4;
      run_frames(segment, "gating");
      note("near-end speech on channels 0 and 1");
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        if (plant == null) return;
        plant.channel_cfg.near_kind = NearSpeech;
        plant.near_talker = new(32'(seed) * 17 + 32'(c), 4, wideband[c] ? 16000.0 : 8000.0,
                                dbfs_to_rms(-20.0));
        plant.near_talker.start_now();
      end
      run_frames(segment, "double talk");
      check_quiet("double talk");

      // The processor off for channel 2 while its gate is closed, and a bypass of channel 3
      for (int f = 0; f < 800; f++) begin
        if (cng.have_last[2] && cng.last[2].nlp.gate) break;
        wait_frames(1);
      end
      note("processor off on channel 2, canceller bypassed on channel 3");
      write_check(`MH_REG_CH_NLP_ENABLE, enable & ~32'h04);
      write_check(`MH_REG_CH_BYPASS, 32'h08);
      run_frames(segment, "processor off and bypass");
      note("processor on and bypass released");
      closed = cng.closings[2];
      write_check(`MH_REG_CH_NLP_ENABLE, enable);
      write_check(`MH_REG_CH_BYPASS, 32'h00);

      // End the last segment once everything it must show has happened
      for (waited = 0; waited < segment && !all_seen(closed); waited++) wait_frames(1);
      note($sformatf("released for %0d ms", waited / 8));
      check_quiet("end");

      for (int c = 0; c < 4; c++) begin
        note($sformatf(
             "channel %0d: %0d gate closings, opened by double talk %0d, by the far end %0d, by a register or tone %0d, fades out %0d and in %0d",
             c, cng.closings[c], cng.opened_by_talk[c], cng.opened_by_far[c],
             cng.opened_by_off[c], cng.fades_out[c], cng.fades_in[c]));
        check(cng.closings[c] > 0, $sformatf("channel %0d: the gate never closed", c));
        check(cng.opened_by_far[c] > 0, $sformatf(
              "channel %0d: the gate never opened at the end of far-end speech", c));
        check(cng.jumps[c] == 0, $sformatf(
              "channel %0d: %0d weight steps larger than the ramp", c, cng.jumps[c]));
        report_refits(c);
      end
      for (int c = 0; c < 2; c++) begin
        check(cng.opened_by_talk[c] > 0, $sformatf(
              "channel %0d: double talk never opened the gate", c));
      end
      check(cng.opened_by_off[2] > 0, "channel 2: the register never opened the gate");
      check(cng.fades_out[3] > 0 && cng.fades_in[3] > 0,
            "channel 3: the bypass did not fade out and back in");
      check(cng.sin_samples[3] > 0, "channel 3: Sout never reached Sin under the bypass");
      check(cng.sin_mismatches[3] == 0, $sformatf(
            "channel 3: %0d bypassed Sout samples differ from Sin", cng.sin_mismatches[3]));
    endtask
  endclass

  // Answer tone with phase reversals arriving while comfort noise plays
  class mh_tb_test_nlp_reversal extends mh_tb_nlp_test;
    localparam int Tone = 0;

    // Run the tone until its first reversal at 450 ms is past the 30 ms detection limit,
    // the 64-sample crossfade and 100 samples of Sin, and two blocks more
    localparam int ToneFrames = 8 * (450 + 30 + 20) + 64 + 100;
    int settle;
    int min_blocks;

    function new();
      super.new("nlp_reversal");
    endfunction

    virtual function void configure();
      super.configure();
      settle = plusarg_int("SETTLE", 1600);
      min_blocks = plusarg_int("MIN_BLOCKS", 5);
      frames = plusarg_int("FRAMES", ToneFrames);
      half_period();
      set_watchdog(settle + frames + 2008);
    endfunction

    virtual task run();
      mh_plant_channel plant;
      bit started;
      longint tone_index;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      use_nlp_plant(Tone, FarSpurts, 10.0, 1.0, 1'b0, 45.0, NoiseWhite);
      use_nlp_plant(1, FarSpurts, 10.0, 2.0, 1'b1, 45.0, NoiseColoured);
      short_spurts(Tone);
      short_spurts(1);
      observe();
      set_channels(32'h03, 32'h02, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, 32'h03);
      write_check(`MH_REG_CH_TONE_ENABLE, 32'h03);
      write_check(`MH_REG_TONE_TIMING, 32'h0032_2800 | 32'(min_blocks & 8'hFF));
      start_run();

      // Converge and fit, then start the tone on a frame where comfort noise plays
      run_frames(settle, "settling");
      plant = plant_of(Tone);
      if (plant == null) return;
      started = 1'b0;
      for (int f = 0; f < 2000 && !started; f++) begin
        wait_frames(1);
        if (cng.have_last[Tone] && cng.playing(cng.last[Tone])) begin
          plant.set_far_kind(FarAnswer);
          started = 1'b1;
        end
      end
      check(started, "comfort noise never played on the tone channel");
      if (!started) return;
      tone_index = cng.index[Tone] + env.traffic.kept[Tone].size();
      note($sformatf("answer tone starts at sample %0d while comfort noise plays", tone_index));
      run_frames(frames, "answer tone");
      check_quiet("end");

      note($sformatf(
           "ANSWER at sample %0d (comfort noise playing %0d), REVERSAL at sample %0d (comfort noise playing %0d), Sout = Sin from sample %0d",
           cng.answer_at[Tone], cng.noise_at_answer[Tone], cng.reversal_at[Tone],
           cng.noise_at_reversal[Tone], cng.sin_from[Tone]));
      check(cng.answer_at[Tone] >= tone_index, "the answer tone was not detected");
      check(cng.reversal_at[Tone] >= tone_index, "no phase reversal disabled the canceller");
      check(cng.noise_at_answer[Tone] || cng.noise_at_reversal[Tone],
            "comfort noise had stopped before the tone was detected");
      check(cng.sin_from[Tone] > cng.reversal_at[Tone], "Sout never crossfaded to Sin");
      check(cng.sin_samples[Tone] > 100, $sformatf(
            "only %0d samples of Sout = Sin after the reversal", cng.sin_samples[Tone]));
      check(cng.sin_mismatches[Tone] == 0, $sformatf(
            "%0d samples with both crossfades over differ from Sin", cng.sin_mismatches[Tone]));
      check(cng.jumps[Tone] == 0, $sformatf(
            "%0d weight steps larger than the ramp", cng.jumps[Tone]));
      report_refits(Tone);
    endtask
  endclass

  // CNG_FIT reads set from the frame after the first accepted refit is first used
  class mh_tb_test_cng_refit_timing extends mh_tb_nlp_test;
    function new();
      super.new("cng_refit_timing");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 400);
      set_watchdog(frames + 8);
    endfunction

    virtual task run();
      bit [31:0] state;
      longint read_frame[2];
      longint fit_frame[2];
      longint close_frame[2];
      mh_ref_nlp nlp;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Background only, so the first block with enough samples fits
      use_nlp_plant(0, FarSilence, 10.0, 1.0, 1'b0, 45.0, NoiseColoured);
      use_nlp_plant(1, FarSilence, 10.0, 1.0, 1'b1, 45.0, NoiseWhite);
      for (int c = 0; c < 2; c++) begin
        read_frame[c] = -1;
        fit_frame[c] = -1;
        close_frame[c] = -1;
      end
      observe();
      set_channels(32'h03, 32'h02, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, 32'h03);
      start_run();

      // Read CH_STATE in every frame, which the register model checks against the snapshot
      for (int f = 1; f <= frames; f++) begin
        wait_frames(1);
        wait_cycles(env.period / 2);
        for (int c = 0; c < 2; c++) begin
          nlp = model_of(c);
          if (fit_frame[c] < 0 && nlp.fit) begin
            fit_frame[c] = env.frame.frames_since_reset - 1;
            close_frame[c] = nlp.pending_fit.frame;
          end
          read(channel_reg(c, `MH_REG_CH_STATE), state);
          if (read_frame[c] < 0 && state[`MH_STATE_CNG_FIT]) begin
            read_frame[c] = env.frame.frames_since_reset - 1;
          end
        end
      end

      for (int c = 0; c < 2; c++) begin
        note($sformatf(
             "channel %0d: block closed in frame %0d, fit first used in frame %0d, CNG_FIT first read in frame %0d",
             c, close_frame[c], fit_frame[c], read_frame[c]));
        check(fit_frame[c] >= 0, $sformatf("channel %0d: no refit was installed", c));
        check(close_frame[c] % 80 == c, $sformatf(
              "channel %0d: the fit came from a block closed in frame %0d", c, close_frame[c]));
        check(fit_frame[c] == close_frame[c] + 1, $sformatf(
              "channel %0d: fit first used in frame %0d, block closed in frame %0d", c,
              fit_frame[c], close_frame[c]));
        check(read_frame[c] == fit_frame[c] + 1, $sformatf(
              "channel %0d: CNG_FIT first read in frame %0d, expected %0d", c, read_frame[c],
              fit_frame[c] + 1));
        report_refits(c);
      end
    endtask
  endclass

  // Ill-conditioned background: a pure tone with a floor 40 dB below it
  class mh_tb_test_cng_tone_background extends mh_tb_nlp_test;
    function new();
      super.new("cng_tone_background");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 4800);
      half_period();
      set_watchdog(frames + 8);
    endfunction

    virtual task run();
      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      use_nlp_plant(0, FarSpurts, 10.0, 1.0, 1'b0, 35.0, NoiseTone);
      use_nlp_plant(1, FarSpurts, 10.0, 2.0, 1'b1, 35.0, NoiseTone);
      short_spurts(0);
      short_spurts(1);
      observe();
      set_channels(32'h03, 32'h02, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, 32'h03);
      start_run();
      run_frames(frames / 4, "settling");
      cng.measuring = 1'b1;
      run_frames(frames - frames / 4, "measuring");
      check_quiet("end");
      for (int c = 0; c < 2; c++) begin
        report_refits(c);
        check(model_of(c).installs > 0, $sformatf("channel %0d: no refit was installed", c));
        check_noise(c, (c == 0) ? "narrowband tone" : "wideband tone", ToneLevelBound, 1'b0);
      end
    endtask
  endclass

  // Counts the records on which only a missing fit keeps the gate open
  class mh_tb_unfit_observer extends mh_tb_cng_observer;
    int threshold;
    longint unfit_open[MaxChannels];

    function new(mh_tb_traffic traffic, mh_tb_log log, int threshold);
      super.new(traffic, log);
      this.threshold = threshold;
      foreach (unfit_open[c]) unfit_open[c] = 0;
    endfunction

    virtual function void processed(int channel, int subframe, mh_ref_result_t result);
      super.processed(channel, subframe, result);
      if (result.nlp.on && result.far_active && !result.dt && !result.nlp.fit &&
          int'(result.erl) + int'(result.erle) >= threshold) begin
        unfit_open[channel]++;
      end
    endfunction
  endclass

  // Restarts of channels that hold a fit, one of them at the strobe that would install a new fit
  class mh_tb_test_cng_restart extends mh_tb_nlp_test;
    localparam int Switched = 0;
    localparam int Reenabled = 1;
    localparam int TalkFrames = 240;
    localparam int FitFrames = 400;
    localparam int DisabledFrames = 8;
    localparam int Attempts = 8;

    // Gate on the ERL alone, so that a channel gates long before it has reconverged
    localparam bit [31:0] GateOnErl = 32'h0400_0600;

    mh_tb_unfit_observer unfit;
    bit [31:0] enable;
    bit [31:0] wideband;

    function new();
      super.new("cng_restart");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 2400;
      half_period();
      set_watchdog(frames);
    endfunction

    function longint frame_now();
      return env.frame.frames_since_reset - 1;
    endfunction

    task wait_frame(longint number);
      while (frame_now() < number) wait_frames(1);
    endtask

    function void far_end(int kind);
      mh_plant_channel plant;
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        if (plant != null) plant.set_far_kind(kind);
      end
    endfunction

    task expect_fit(int channel, bit fit, bit gate, string label);
      expect_field(channel_reg(channel, `MH_REG_CH_STATE),
                   (32'h1 << `MH_STATE_CNG_FIT) | (32'h1 << `MH_STATE_NLP_GATE),
                   (32'(fit) << `MH_STATE_CNG_FIT) | (32'(gate) << `MH_STATE_NLP_GATE),
                   $sformatf("%s, channel %0d CNG_FIT and NLP_GATE", label, channel));
    endtask

    // CNG_FIT must read one from the frame after the one that first uses a fit
    task wait_fits(string label);
      longint used[2];
      longint seen[2];
      bit [31:0] state;
      used = '{-1, -1};
      seen = '{-1, -1};
      for (int f = 0; f < FitFrames && (seen[0] < 0 || seen[1] < 0); f++) begin
        wait_frames(1);
        wait_cycles(env.period / 2);
        for (int c = 0; c < 2; c++) begin
          if (used[c] < 0 && model_of(c).fit) used[c] = frame_now();
          read(channel_reg(c, `MH_REG_CH_STATE), state);
          if (seen[c] < 0 && state[`MH_STATE_CNG_FIT]) seen[c] = frame_now();
        end
      end
      for (int c = 0; c < 2; c++) begin
        note($sformatf(
             "%s: channel %0d fit first used in frame %0d, CNG_FIT first read in frame %0d",
             label, c, used[c], seen[c]));
        check(used[c] >= 0 && seen[c] == used[c] + 1, $sformatf(
              "%s: channel %0d fit used from frame %0d, CNG_FIT read from frame %0d", label, c,
              used[c], seen[c]));
      end
    endtask

    // Far-end speech, with CH_STATE read on the way while a channel has no fit
    task talk(string label);
      longint closings[2];
      longint unfit_open[2];
      for (int c = 0; c < 2; c++) begin
        closings[c] = cng.closings[c];
        unfit_open[c] = unfit.unfit_open[c];
      end
      far_end(FarWhite);
      for (int f = 1; f <= TalkFrames; f++) begin
        wait_frames(1);
        if (f % 40 != 0) continue;
        for (int c = 0; c < 2; c++) begin
          if (!model_of(c).fit) expect_fit(c, 1'b0, 1'b0, label);
        end
      end
      far_end(FarSilence);
      for (int c = 0; c < 2; c++) begin
        note($sformatf(
             "%s: channel %0d gate closed %0d times, %0d records held open for want of a fit",
             label, c, cng.closings[c] - closings[c], unfit.unfit_open[c] - unfit_open[c]));
      end
    endtask

    // Switch channel 0 to wideband at the strobe that would install its next fit
    task restart_against_fit();
      mh_ref_nlp nlp;
      longint close;
      int min_qualify;
      bit placed;

      nlp = model_of(Switched);
      min_qualify = int'(env.regs.active[`MH_REG_NLP_BACKGROUND][31:16]);
      if (min_qualify < 1) min_qualify = 1;
      placed = 1'b0;
      for (int attempt = 0; attempt < Attempts && !placed; attempt++) begin
        close = frame_now() + 2;
        while (close % PhaseFrames != Switched) close++;
        wait_frame(close - 1);
        if (nlp.count < min_qualify) continue;

        // Beats of the new mode go out one frame ahead of the strobe that activates it
        env.traffic.send_wideband[Switched] = 1'b1;
        wait_frames(1);
        placed = 1'b1;
      end
      check(placed, "channel 0 never had a block that would fit");
      if (!placed) return;
      check(nlp.fit && nlp.pending && nlp.pending_fit.frame == close, $sformatf(
            "channel 0 in frame %0d: fit %0d, refit waiting %0d from frame %0d", frame_now(),
            nlp.fit, nlp.pending, nlp.pending_fit.frame));
      expect_fit(Switched, 1'b1, 1'b0, "before the switch");
      wideband[Switched] = 1'b1;
      write_check(`MH_REG_CH_WIDEBAND, wideband);
      note($sformatf("channel 0 block closed in frame %0d, switched to wideband at the next strobe",
                     close));

      // The record of the closing frame still used the old fit, and the restart drops both
      wait_frames(1);
      check(!nlp.fit, "model: channel 0 holds a fit after its restart");
      expect_fit(Switched, 1'b1, 1'b0, "frame of the restart");
      wait_frames(1);
      expect_fit(Switched, 1'b0, 1'b0, "after the restart");
    endtask

    // Disable channel 1 and enable it again, with no refit waiting
    task restart_by_enable();
      mh_ref_nlp nlp;
      nlp = model_of(Reenabled);

      // Keep clear of the frames in which the channel closes a block
      while (frame_now() % PhaseFrames == Reenabled ||
             (frame_now() + 1) % PhaseFrames == Reenabled) begin
        wait_frames(1);
      end
      env.traffic.send_enable[Reenabled] = 1'b0;
      wait_frames(1);
      check(nlp.fit && !nlp.pending, $sformatf("channel 1 in frame %0d: fit %0d, refit waiting %0d",
                                               frame_now(), nlp.fit, nlp.pending));
      enable[Reenabled] = 1'b0;
      write_check(`MH_REG_CH_ENABLE, enable);
      wait_frames(DisabledFrames);
      expect_fit(Reenabled, 1'b1, 1'b0, "while disabled");
      env.traffic.send_enable[Reenabled] = 1'b1;
      wait_frames(1);
      enable[Reenabled] = 1'b1;
      write_check(`MH_REG_CH_ENABLE, enable);
      wait_frames(2);
      expect_fit(Reenabled, 1'b0, 1'b0, "after the enable");
      note($sformatf("channel 1 disabled for %0d frames and enabled again in frame %0d",
                     DisabledFrames, frame_now() - 1));
    endtask

    virtual task run();
      longint closings[2];
      longint unfit_open[2];

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Background only until both channels fit
      use_nlp_plant(Switched, FarSilence, 10.0, 1.0, 1'b0, 45.0, NoiseWhite);
      use_nlp_plant(Reenabled, FarSilence, 10.0, 2.0, 1'b1, 45.0, NoiseColoured);
      env.traffic.keep_samples = 1'b1;
      unfit = new(env.traffic, env.log, int'($signed(GateOnErl[15:0])));
      cng = unfit;
      for (int c = 0; c < env.num_channels; c++) cng.models[c] = model_of(c);
      env.frame.observer = cng;
      enable = 32'h03;
      wideband = 32'h02;
      set_channels(enable, wideband, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, enable);
      write_check(`MH_REG_NLP_GATE, GateOnErl);
      start_run();
      wait_fits("first fits");

      // Far-end speech closes the gate on the fit
      for (int c = 0; c < 2; c++) closings[c] = cng.closings[c];
      talk("speech on the first fits");
      for (int c = 0; c < 2; c++) begin
        check(cng.closings[c] > closings[c], $sformatf(
              "channel %0d: the gate never closed on its fit", c));
      end
      check_quiet("first fits");

      note("restart of channel 0 against a waiting fit");
      restart_against_fit();
      note("restart of channel 1 by an enable");
      restart_by_enable();

      // Both channels are fresh, so far-end speech must leave the gate open
      for (int c = 0; c < 2; c++) unfit_open[c] = unfit.unfit_open[c];
      talk("speech after the restarts");
      for (int c = 0; c < 2; c++) begin
        check(unfit.unfit_open[c] > unfit_open[c], $sformatf(
              "channel %0d: no record after the restart would have gated with a fit", c));
      end
      wait_fits("fits after the restarts");
      check_quiet("end");
      for (int c = 0; c < 2; c++) begin
        report_refits(c);
        check(cng.jumps[c] == 0, $sformatf(
              "channel %0d: %0d weight steps larger than the ramp", c, cng.jumps[c]));
      end
    endtask
  endclass

  // The 10 ms blocks follow the accepted strobes only, with ignored strobes before the first fit
  class mh_tb_test_cng_refit_phase extends mh_tb_nlp_test;
    localparam int Ignored = 3;
    localparam int FitLimit = 120;
    localparam int Narrow = 3;
    localparam int Wide = 6;

    // MIN_QUALIFY of 16, so that the second block of each channel fits
    localparam bit [31:0] BackgroundShort = 32'h0010_0008;

    function new();
      super.new("cng_refit_phase");
    endfunction

    virtual function void configure();
      super.configure();
      frames = FitLimit;
      set_watchdog(frames + 8);
    endfunction

    function longint frame_now();
      return env.frame.frames_since_reset - 1;
    endfunction

    virtual task run();
      int channel[2];
      longint read_frame[2];
      longint fit_frame[2];
      longint close_frame[2];
      longint ignored;
      bit [31:0] state;
      mh_ref_nlp nlp;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // A narrowband and a wideband channel on their background alone, numbered apart from
      // the frames in which the strobes are ignored
      channel = '{Narrow, Wide};
      use_nlp_plant(Narrow, FarSilence, 10.0, 1.0, 1'b0, 45.0, NoiseColoured);
      use_nlp_plant(Wide, FarSilence, 10.0, 1.0, 1'b1, 45.0, NoiseWhite);
      for (int k = 0; k < 2; k++) begin
        read_frame[k] = -1;
        fit_frame[k] = -1;
        close_frame[k] = -1;
      end
      observe();
      set_channels((32'h1 << Narrow) | (32'h1 << Wide), 32'h1 << Wide, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, (32'h1 << Narrow) | (32'h1 << Wide));
      write_check(`MH_REG_NLP_BACKGROUND, BackgroundShort);
      start_run();

      // Add a strobe inside the busy engine of each of the first frames
      ignored = env.frame.strobes_ignored;
      for (int k = 0; k < Ignored; k++) begin
        wait_frames(1);
        env.extra_strobe(env.frame.t0 + 10);
      end
      wait_frames(1);
      note($sformatf("%0d strobes ignored in frames 0 to %0d", env.frame.strobes_ignored - ignored,
                     Ignored - 1));
      check(env.frame.strobes_ignored - ignored == Ignored, $sformatf(
            "%0d of the %0d added strobes were ignored", env.frame.strobes_ignored - ignored,
            Ignored));
      expect_reg(`MH_REG_STROBE_ERR_COUNT, Ignored, "STROBE_ERR_COUNT after the added strobes");

      // Read CH_STATE in every frame until both channels read CNG_FIT
      for (int f = 0; f < FitLimit && (read_frame[0] < 0 || read_frame[1] < 0); f++) begin
        wait_frames(1);
        wait_cycles(env.period / 2);
        for (int k = 0; k < 2; k++) begin
          nlp = model_of(channel[k]);
          if (fit_frame[k] < 0 && nlp.fit) begin
            fit_frame[k] = frame_now();
            close_frame[k] = nlp.pending_fit.frame;
          end
          read(channel_reg(channel[k], `MH_REG_CH_STATE), state);
          if (read_frame[k] < 0 && state[`MH_STATE_CNG_FIT]) read_frame[k] = frame_now();
        end
      end

      // The first block is too short, so the second one fits, 80 accepted frames later
      for (int k = 0; k < 2; k++) begin
        note($sformatf(
             "channel %0d: block closed in frame %0d, fit first used in frame %0d, CNG_FIT first read in frame %0d",
             channel[k], close_frame[k], fit_frame[k], read_frame[k]));
        check(close_frame[k] == PhaseFrames + channel[k], $sformatf(
              "channel %0d: the first fit came from the block closed in frame %0d, expected %0d",
              channel[k], close_frame[k], PhaseFrames + channel[k]));
        check(fit_frame[k] == close_frame[k] + 1, $sformatf(
              "channel %0d: fit first used in frame %0d, block closed in frame %0d", channel[k],
              fit_frame[k], close_frame[k]));
        check(read_frame[k] == PhaseFrames + channel[k] + 2, $sformatf(
              "channel %0d: CNG_FIT first read in accepted frame %0d, expected %0d", channel[k],
              read_frame[k], PhaseFrames + channel[k] + 2));
        nlp = model_of(channel[k]);
        note($sformatf("channel %0d refits: skipped %0d, accepted %0d, installed %0d", channel[k],
                       nlp.refits[FitSkipped], nlp.refits[FitAccepted], nlp.installs));
      end
    endtask
  endclass

  // Background that appears after digital silence on Sin, at 2 channels of 8 taps
  class mh_tb_test_cng_after_silence extends mh_tb_nlp_test;
    localparam real FarDbm0 = -15.0;
    localparam real BackgroundDbm0 = -45.0;
    localparam real ErlDb = 6.0;
    localparam int SettleFrames = 4000;

    int silence;

    function new();
      super.new("cng_after_silence");
    endfunction

    virtual function void configure();
      super.configure();
      silence = plusarg_int("SILENCE", 8000);
      frames = plusarg_int("FRAMES", 12000);
      set_watchdog(silence + SettleFrames + frames + 8);
    endfunction

    function real to_dbm0(real level_db);
      if (level_db <= -999.0) return level_db;
      return level_db - 10.0 * $log10(FullScale * FullScale / 2.0) + FullScaleSineDbm0;
    endfunction

    virtual task run();
      mh_plant_channel plant;
      mh_ref_nlp nlp;

      if (!require_sizes(2, 8, 4, 2)) return;
      wait_reset_done();

      // Set up channel 0 narrowband and channel 1 wideband, far end on 0.2 s in every 0.5 s
      small_period();
      for (int c = 0; c < 2; c++) begin
        use_plant(c, FarSpurts, FarDbm0 - FullScaleSineDbm0, ErlDb, 0.25, c == 1,
                  FarDbm0 - BackgroundDbm0);
        plant = plant_of(c);
        if (plant == null) return;
        plant.channel_cfg.noise_kind = NoiseWhite;
        set_spurts(c, 0.2, 0.2, 0.3, 0.3);
      end

      // Silence the background, so that Sin carries exact zeros outside the echo
      for (int c = 0; c < 2; c++) plant_of(c).noise_rms = 0.0;
      observe();
      set_channels(32'h03, 32'h02, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, 32'h03);
      start_run();
      run_frames(silence, "digital silence");
      check_quiet("silence");

      // Switch the background on
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        plant.noise_rms = plant.far_rms * (10.0 ** ((BackgroundDbm0 - FarDbm0) / 20.0));
        nlp = model_of(c);
        note($sformatf("channel %0d: background on at %.1f dBm0, model bg %0d, seen %0d",
                       c, BackgroundDbm0, nlp.bg, nlp.seen));
      end
      run_frames(SettleFrames, "background settling");

      // Measure to the end
      for (int c = 0; c < 2; c++) begin
        nlp = model_of(c);
        note($sformatf("channel %0d: measuring from here, model bg %0d, seen %0d, installs %0d",
                       c, nlp.bg, nlp.seen, nlp.installs));
      end
      cng.measuring = 1'b1;
      run_frames(frames, "measuring");
      check_quiet("end");

      for (int c = 0; c < 2; c++) begin
        report_refits(c);
        note($sformatf("channel %0d: background %.2f dBm0, comfort noise %.2f dBm0", c,
                       to_dbm0(cng.background_db(c)), to_dbm0(cng.noise_db(c))));
        check_noise(c, (c == 0) ? "narrowband after silence" : "wideband after silence",
                    CngLevelTarget, 1'b0);
      end
    endtask
  endclass

  // Channel input from a scripted scene
  class mh_tb_speech_source extends mh_tb_data_source;
    mh_plant_scene script;

    function new(mh_plant_scene script);
      this.script = script;
    endfunction

    virtual function void next(output shortint rin, output shortint sin, output real echo,
                               output real noise);
      script.next(rin, sin, echo, noise);
    endfunction
  endclass

  // Hands every Sout beat to the script of its channel
  class mh_tb_speech_observer extends mh_tb_cng_observer;
    mh_plant_scene scripts[MaxChannels];

    function new(mh_tb_traffic traffic, mh_tb_log log);
      super.new(traffic, log);
      foreach (scripts[c]) scripts[c] = null;
    endfunction

    virtual function void delivered(int stream, mh_tb_entry_t entry, bit [15:0] data,
                                    longint cycle);
      int channel;
      channel = int'(entry.user[5:1]);
      if (stream == Sout && scripts[channel] != null && pending[channel].size() > 0 &&
          traffic.kept[channel].size() > 0) begin
        scripts[channel].measure(index[channel], traffic.kept[channel][0].noise,
                                 shortint'(data), playing(pending[channel][0]));
      end
      super.delivered(stream, entry, data, cycle);
    endfunction
  endclass

  // Near-end noise taken for the background by a seed, then far-end speech, at 2 channels of
  // 8 taps
  class mh_tb_test_cng_after_speech extends mh_tb_nlp_test;
    localparam real NarrowbandHz = 8000.0;

    mh_tb_speech_observer speech;
    mh_plant_speech_script script[2];
    int frame;
    bit [31:0] background;
    real speech_dbm0;
    int spurts;

    // NLP_BACKGROUND is written only when it differs from its reset value
    function new(string name = "cng_after_speech",
                 bit [31:0] background = `MH_RESET_NLP_BACKGROUND,
                 real speech_dbm0 = mh_plant_speech_script::DefaultSpeechDbm0,
                 int spurts = mh_plant_speech_script::Spurts);
      super.new(name);
      this.background = background;
      this.speech_dbm0 = speech_dbm0;
      this.spurts = spurts;
    endfunction

    virtual function void configure();
      super.configure();
      set_watchdog($rtoi((mh_plant_speech_script::TalkFromS + spurts *
                          mh_plant_speech_script::CycleS) * NarrowbandHz) + 8);
    endfunction

    // Run to a time in the script, one narrowband sample a frame
    task run_to(real seconds, string label);
      int target;
      target = int'(script[0].at(seconds));
      run_frames(target - frame, label);
      frame = target;
    endtask

    function void note_state(string label);
      mh_ref_nlp nlp;
      for (int c = 0; c < 2; c++) begin
        nlp = model_of(c);
        note($sformatf(
             "%s: channel %0d model bg %0d, seen %0d, low %0d, B %0d, installs %0d, drop seeds %0d",
             label, c, nlp.bg, nlp.seen, nlp.low, nlp.level, nlp.installs, nlp.drop_seeds));
      end
    endfunction

    function void judge(int channel, int first, int last, string label);
      mh_plant_speech_script measured;
      real difference;
      longint count;
      longint least;
      longint spurt_samples;
      measured = script[channel];
      difference = measured.difference_db(first, last);
      count = measured.comfort_samples(first, last);
      least = measured.least_samples(first, last);
      note($sformatf(
           "channel %0d, %s: background %.2f dBm0, comfort noise %.2f dBm0 over %0d samples, difference %.2f dB",
           channel, label, measured.reference_dbm0(first, last),
           measured.comfort_dbm0(first, last), count, difference));
      spurt_samples = 0;
      for (int k = first; k <= last; k++) spurt_samples += measured.noise_count[k];
      check(spurt_samples == (last - first + 1) * measured.at(mh_plant_speech_script::SpurtS),
            $sformatf("channel %0d, %s: %0d samples measured, %0d expected", channel, label,
                      spurt_samples,
                      (last - first + 1) * measured.at(mh_plant_speech_script::SpurtS)));
      check(count >= least, $sformatf(
            "channel %0d, %s: only %0d samples of comfort noise alone, at least %0d needed",
            channel, label, count, least));
      check(difference <= CngLevelTarget && difference >= -CngLevelTarget, $sformatf(
            "channel %0d, %s: comfort noise %.2f dB from the background, limit %.1f dB", channel,
            label, difference, CngLevelTarget));
    endfunction

    virtual task run();
      if (!require_sizes(2, 8, 4, 2)) return;
      wait_reset_done();

      // Set up channel 0 narrowband and channel 1 wideband on their scripts
      small_period();
      note($sformatf("speech at %.1f dBm0, NLP_BACKGROUND %s (SMOOTH %0d), %0d far-end spurts after it",
                     speech_dbm0, mh_tb_hex(background), background[7:0], spurts));
      for (int c = 0; c < 2; c++) begin
        mh_tb_speech_source source;
        script[c] = new(32'(seed) * 131 + 32'(c) * 1009 + 17, c == 1, env.max_taps, speech_dbm0,
                        spurts);
        source = new(script[c]);
        env.traffic.source[c] = source;
      end
      env.traffic.keep_samples = 1'b1;
      speech = new(env.traffic, env.log);
      cng = speech;
      for (int c = 0; c < env.num_channels; c++) begin
        cng.models[c] = model_of(c);
        speech.scripts[c] = script[c];
      end
      env.frame.observer = cng;
      if (background != `MH_RESET_NLP_BACKGROUND) write_check(`MH_REG_NLP_BACKGROUND, background);
      set_channels(32'h03, 32'h02, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, 32'h03);
      start_run();

      // Run the script, noting the model's background at each step
      frame = 0;
      run_to(mh_plant_speech_script::BackgroundFromS, "far-end spurts over silence");
      note_state("background and near-end noise on");
      run_to(mh_plant_speech_script::SpeechToS, "near-end noise");
      note_state("near-end noise off");
      run_to(mh_plant_speech_script::TalkFromS, "background alone");
      note_state("far end on");
      cng.measuring = 1'b1;
      run_to(mh_plant_speech_script::TalkFromS + mh_plant_speech_script::SpurtS,
             "first spurt after the speech");
      note_state("first spurt over");

      // Run past the last spurt, by one frame for a single spurt so that its last Sout beats
      // are delivered
      if (spurts > 1) run_to(real'(script[0].samples()) / NarrowbandHz, "later spurts");
      else run_frames(1, "end of the spurt");
      check_quiet("end");

      for (int c = 0; c < 2; c++) begin
        report_refits(c);
        judge(c, 0, 0, "first spurt after the speech");
        if (spurts > 1) judge(c, 1, spurts - 1, "later spurts");
        check(cng.jumps[c] == 0, $sformatf(
              "channel %0d: %0d weight steps larger than the ramp", c, cng.jumps[c]));
      end
    endtask
  endclass

  // Scenes on a narrowband channel 0 and a wideband channel 1, each pair played from a reset, at
  // 2 channels of 8 taps
  virtual class mh_tb_scene_test extends mh_tb_nlp_test;
    localparam int ResetCycles = 10;

    mh_tb_speech_observer speech;
    mh_plant_scene scene[2];
    int played;

    function new(string name);
      super.new(name);
      played = 0;
    endfunction


    function int unsigned script_seed(int channel);
      return 32'(seed) * 131 + 32'(channel) * 1009 + 17;
    endfunction

    // Stop the strobes and the traffic, let the last beats in and reset the block
    task reset_block();
      longint start;
      env.stop_strobes();
      env.traffic_on = 1'b0;
      wait_until(env.frame.last_slot_passed_at() + 4);
      while (env.source[Rin].queue.size() > 0 || env.source[Sin].queue.size() > 0 ||
             env.source[Rin].valid || env.source[Sin].valid) begin
        wait_cycles(64);
      end
      wait_apb_idle();
      start = env.now + 40;
      env.apply_reset(start, ResetCycles);
      wait_until(start + ResetCycles + 1);
      for (int c = 0; c < env.num_channels; c++) env.traffic.kept[c].delete();
    endtask

    function void note_state(string label);
      mh_ref_nlp nlp;
      for (int c = 0; c < 2; c++) begin
        nlp = model_of(c);
        note($sformatf("%s: channel %0d model bg %0d, seen %0d, low %0d, B %0d, Bf %0d",
                       label, c, nlp.bg, nlp.seen, nlp.low, nlp.level, nlp.fit_level));
      end
    endfunction

    // Play one scene on each channel from a reset, to the last Sout beat of the longer one
    task play(string label, bit [31:0] background, mh_plant_scene narrow, mh_plant_scene wide);
      mh_tb_speech_source source;
      longint length;
      longint first_turn;

      if (played > 0) reset_block();
      played++;
      scene[0] = narrow;
      scene[1] = wide;
      note($sformatf("%s: NLP_BACKGROUND %s from a reset", label, mh_tb_hex(background)));

      // Feed and observe both channels from their scenes
      for (int c = 0; c < 2; c++) begin
        source = new(scene[c]);
        env.traffic.source[c] = source;
      end
      env.traffic.keep_samples = 1'b1;
      speech = new(env.traffic, env.log);
      cng = speech;
      for (int c = 0; c < env.num_channels; c++) begin
        cng.models[c] = model_of(c);
        speech.scripts[c] = (c < 2) ? scene[c] : null;
      end
      env.frame.observer = cng;
      if (background != `MH_RESET_NLP_BACKGROUND) write_check(`MH_REG_NLP_BACKGROUND, background);
      set_channels(32'h03, 32'h02, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, 32'h03);

      // Run one narrowband sample a frame, and one frame more for the last Sout beats
      length = narrow.samples();
      if ((wide.samples() + 1) / 2 > length) length = (wide.samples() + 1) / 2;
      first_turn = narrow.windows[0].first;
      if ((wide.windows[0].first + 1) / 2 < first_turn) begin
        first_turn = (wide.windows[0].first + 1) / 2;
      end
      env.cycle_limit = env.now + (length + 8) * env.period + 20000;
      start_run();
      run_frames(int'(first_turn), label);
      note_state($sformatf("%s, first measured far-end talk", label));
      run_frames(int'(length - first_turn) + 1, label);
      check_quiet(label);
    endtask

    // Comfort noise of every measured stretch of far-end talk on both channels, with one error
    // per channel and check, so that every run reports its figures within the error limit
    function void judge(string label);
      mh_plant_scene measured;
      real difference;
      real worst;
      int outside;
      int thin;
      int short_measured;
      longint count;
      for (int c = 0; c < 2; c++) begin
        measured = scene[c];
        worst = 0.0;
        outside = 0;
        thin = 0;
        short_measured = 0;
        for (int k = 0; k < measured.windows.size(); k++) begin
          difference = measured.difference_db(k, k);
          count = measured.comfort_samples(k, k);
          note($sformatf(
               "%s, channel %0d, far end from %.3f s: background %.2f dBm0, comfort noise %.2f dBm0 over %0d of %0d samples, difference %.2f dB",
               label, c, real'(measured.windows[k].first) / measured.fs,
               measured.reference_dbm0(k, k), measured.comfort_dbm0(k, k), count,
               measured.window_samples(k, k), difference));
          if (measured.measured_samples(k, k) != measured.window_samples(k, k)) short_measured++;
          if (count < measured.least_samples(k, k)) thin++;
          if (difference > CngLevelTarget || difference < -CngLevelTarget) begin
            outside++;
            if (difference > worst || difference < -worst) worst = difference;
          end
        end
        check(outside == 0, $sformatf(
              "%s, channel %0d: comfort noise in %0d of %0d far-end stretches outside %.1f dB of the background, worst %.2f dB",
              label, c, outside, measured.windows.size(), CngLevelTarget, worst));
        check(thin == 0, $sformatf(
              "%s, channel %0d: too few samples of comfort noise alone in %0d far-end stretches",
              label, c, thin));
        check(short_measured == 0, $sformatf(
              "%s, channel %0d: %0d far-end stretches not measured over all their samples",
              label, c, short_measured));
        check(cng.jumps[c] == 0, $sformatf(
              "%s, channel %0d: %0d weight steps larger than the ramp", label, c, cng.jumps[c]));
      end
    endfunction
  endclass

  // Far-end turn 0.15 s after near-end speech 25 dB above the background, at SMOOTH 8 and 12
  class mh_tb_test_cng_turn_after_speech extends mh_tb_scene_test;
    // Nothing qualifies while the far end talks, so a longer turn would not move the level
    localparam real TurnS = 0.5;

    function new();
      super.new("cng_turn_after_speech");
    endfunction

    virtual task run();
      bit [31:0] background[2];
      mh_plant_turn_script narrow;
      mh_plant_turn_script wide;
      string label;

      if (!require_sizes(2, 8, 4, 2)) return;
      wait_reset_done();
      small_period();

      // Both scripts at both SMOOTH values
      background = '{32'h0040_0008, 32'h0040_000C};
      foreach (background[b]) begin
        for (int bursts = 0; bursts < 2; bursts++) begin
          label = $sformatf("SMOOTH %0d, ", background[b][7:0]);
          if (bursts == 1) label = {label, "four bursts of speech"};
          else label = {label, "one stretch of speech"};
          narrow = new(script_seed(0), 1'b0, env.max_taps, bursts == 1, TurnS);
          wide = new(script_seed(1), 1'b1, env.max_taps, bursts == 1, TurnS);
          play(label, background[b], narrow, wide);
          judge(label);
        end
      end
    endtask
  endclass

  // Soft near-end speech that a seed or the settling samples take, at SMOOTH 16
  class mh_tb_test_cng_soft_seed extends mh_tb_scene_test;
    localparam bit [31:0] Background = 32'h0040_0010;

    function new();
      super.new("cng_soft_seed");
    endfunction

    function string place_name(int place);
      case (place)
        mh_plant_soft_seed_script::AfterSilence: return "speech after digital silence";
        mh_plant_soft_seed_script::AtStart: return "speech at the start";
        default: return "speech in the settling samples";
      endcase
    endfunction

    virtual task run();
      mh_plant_soft_seed_script narrow;
      mh_plant_soft_seed_script wide;
      string label;

      if (!require_sizes(2, 8, 4, 2)) return;
      wait_reset_done();
      small_period();

      // Speech after digital silence, at the start and in the settling samples
      for (int place = mh_plant_soft_seed_script::AfterSilence;
           place <= mh_plant_soft_seed_script::InSettling; place++) begin
        label = place_name(place);
        narrow = new(script_seed(0), 1'b0, env.max_taps, place);
        wide = new(script_seed(1), 1'b1, env.max_taps, place);
        play(label, Background, narrow, wide);
        judge(label);
      end
    endtask
  endclass

  // Far-end turn 50 or 100 ms after 1.0 s of near-end syllables, past the trial samples, at
  // SMOOTH 8 and 12
  class mh_tb_test_cng_syllables extends mh_tb_scene_test;
    localparam real TurnS = 0.5;

    function new();
      super.new("cng_syllables");
    endfunction

    virtual task run();
      bit [31:0] background[2];
      real gap_s[2];
      mh_plant_syllable_script narrow;
      mh_plant_syllable_script wide;
      string label;

      if (!require_sizes(2, 8, 4, 2)) return;
      wait_reset_done();
      small_period();

      // A turn 50 ms after the syllables at SMOOTH 8, and 100 ms after them at SMOOTH 12
      background = '{32'h0040_0008, 32'h0040_000C};
      gap_s = '{0.05, 0.1};
      foreach (background[b]) begin
        label = $sformatf("SMOOTH %0d, turn %.0f ms after the syllables", background[b][7:0],
                          gap_s[b] * 1000.0);
        narrow = new(script_seed(0), 1'b0, env.max_taps, 1'b0, gap_s[b], TurnS);
        wide = new(script_seed(1), 1'b1, env.max_taps, 1'b0, gap_s[b], TurnS);
        play(label, background[b], narrow, wide);
        judge(label);
      end
    endtask
  endclass

  // Far-end turn 50 ms after 5 s of near-end speech, continuous and in bursts, at SMOOTH 8
  class mh_tb_test_cng_long_speech extends mh_tb_scene_test;
    localparam real TurnS = 0.5;
    localparam real GapS = 0.05;

    function new();
      super.new("cng_long_speech");
    endfunction

    virtual task run();
      mh_plant_long_speech_script narrow;
      mh_plant_long_speech_script wide;
      string label;

      if (!require_sizes(2, 8, 4, 2)) return;
      wait_reset_done();
      small_period();

      // Continuous speech, then bursts with pauses of 30 ms
      for (int bursts = 0; bursts < 2; bursts++) begin
        label = (bursts == 1) ? "5 s of speech in bursts" : "5 s of continuous speech";
        narrow = new(script_seed(0), 1'b0, env.max_taps, bursts == 1, GapS, TurnS);
        wide = new(script_seed(1), 1'b1, env.max_taps, bursts == 1, GapS, TurnS);
        play(label, `MH_RESET_NLP_BACKGROUND, narrow, wide);
        judge(label);
      end
    endtask
  endclass

  // Far-end turns 3.0 s and 6.0 s after the background rises by 20 dB and by 12 dB, at SMOOTH 8
  class mh_tb_test_cng_background_rise extends mh_tb_scene_test;
    localparam real TurnS = 0.5;

    function new();
      super.new("cng_background_rise");
    endfunction

    virtual task run();
      real rise_db[2];
      mh_plant_rise_script narrow;
      mh_plant_rise_script wide;
      string label;

      if (!require_sizes(2, 8, 4, 2)) return;
      wait_reset_done();
      small_period();

      // Both rises, each with both turns
      rise_db = '{20.0, 12.0};
      foreach (rise_db[r]) begin
        label = $sformatf("background rise of %.0f dB", rise_db[r]);
        narrow = new(script_seed(0), 1'b0, env.max_taps, rise_db[r], TurnS);
        wide = new(script_seed(1), 1'b1, env.max_taps, rise_db[r], TurnS);
        play(label, `MH_RESET_NLP_BACKGROUND, narrow, wide);
        judge(label);
      end
    endtask
  endclass

  function automatic mh_tb_test mh_tb_create_nlp_test(string name);
    case (name)
      "cng_level": begin
        mh_tb_test_cng_level test;
        test = new();
        return test;
      end
      "nlp_gating": begin
        mh_tb_test_nlp_gating test;
        test = new();
        return test;
      end
      "nlp_reversal": begin
        mh_tb_test_nlp_reversal test;
        test = new();
        return test;
      end
      "cng_refit_timing": begin
        mh_tb_test_cng_refit_timing test;
        test = new();
        return test;
      end
      "cng_tone_background": begin
        mh_tb_test_cng_tone_background test;
        test = new();
        return test;
      end
      "cng_restart": begin
        mh_tb_test_cng_restart test;
        test = new();
        return test;
      end
      "cng_refit_phase": begin
        mh_tb_test_cng_refit_phase test;
        test = new();
        return test;
      end
      "cng_after_silence": begin
        mh_tb_test_cng_after_silence test;
        test = new();
        return test;
      end
      "cng_after_speech": begin
        mh_tb_test_cng_after_speech test;
        test = new();
        return test;
      end
      "cng_loud_speech": begin
        mh_tb_test_cng_after_speech test;
        test = new("cng_loud_speech", 32'h0040_0006, -10.0, 1);
        return test;
      end
      "cng_soft_speech": begin
        mh_tb_test_cng_after_speech test;
        test = new("cng_soft_speech", 32'h0040_0007, -25.0, 1);
        return test;
      end
      "cng_turn_after_speech": begin
        mh_tb_test_cng_turn_after_speech test;
        test = new();
        return test;
      end
      "cng_soft_seed": begin
        mh_tb_test_cng_soft_seed test;
        test = new();
        return test;
      end
      "cng_syllables": begin
        mh_tb_test_cng_syllables test;
        test = new();
        return test;
      end
      "cng_long_speech": begin
        mh_tb_test_cng_long_speech test;
        test = new();
        return test;
      end
      "cng_background_rise": begin
        mh_tb_test_cng_background_rise test;
        test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
