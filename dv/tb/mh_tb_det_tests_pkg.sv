// Detector and tone tests

`include "mh_defs.vh"

// Cycle counts are longint and sizes int, and the mix is intended throughout
/* verilator lint_off WIDTHEXPAND */

package mh_tb_det_tests_pkg;

  import mh_ref_pkg::*;
  import mh_plant_pkg::*;
  import mh_tb_pkg::*;
  import mh_tb_tests_pkg::*;

  localparam real Reconverged = 20.0;
  localparam real ProtectedErle = 10.0;
  localparam real AnswerLevelDbfs = -15.14;
  localparam real AnswerHz = 2100.0;
  localparam real ReversalMs = 450.0;
  localparam real AnswerLimitMs = 80.0;
  localparam real ReversalLimitMs = 30.0;
  localparam real ReleaseLimitMs = 270.0;
  localparam real RevMaxMs = 500.0;
  localparam real BlockMarginMs = 20.0;
  localparam int Hangover = 200;
  localparam int FadeSamples = 100;
  localparam int ProgressFrames = 800;
  localparam int PassCycles = 360;
  localparam int FrameOverhead = 1104;

  // What the model computed for one sample of a channel
  typedef struct {
    int mode;
    bit dt;
    bit raised_step;
    bit raised;
    bit fine;
    bit fine_step;
    bit far_active;
    bit disabled;
    bit clear_pending;
    bit missing;
    bit answer;
    bit reversal;
    bit epc;
    bit diverge;
    bit answer_event;
    bit reversal_event;
    int unsigned mu_eff;
    shortint erle;
    shortint erl;
    shortint x;
    shortint d;
    shortint sout;
    longint unsigned l1;
  } mh_tb_det_sample_t;

  // Keeps every model result next to the ERLE windows of the delivered beats
  class mh_tb_det_observer extends mh_tb_echo_observer;
    mh_tb_det_sample_t samples[MaxChannels][$];

    function new(mh_tb_traffic traffic, mh_tb_log log);
      super.new(traffic, log);
    endfunction

    virtual function void processed(int channel, int subframe, mh_ref_result_t result);
      mh_tb_det_sample_t sample;
      sample.mode = result.mode;
      sample.dt = result.dt;
      sample.raised_step = result.raised_step;
      sample.raised = result.raised;
      sample.fine = result.fine;
      sample.fine_step = result.fine_step;
      sample.far_active = result.far_active;
      sample.disabled = result.disabled;
      sample.clear_pending = result.clear_pending;
      sample.missing = result.missing;
      sample.answer = result.answer;
      sample.reversal = result.reversal;
      sample.epc = result.epc_event;
      sample.diverge = result.diverge_event;
      sample.answer_event = result.answer_event;
      sample.reversal_event = result.reversal_event;
      sample.mu_eff = result.mu_eff;
      sample.erle = result.erle;
      sample.erl = result.erl;
      sample.x = result.x;
      sample.d = result.d;
      sample.sout = result.sout;
      sample.l1 = result.l1;
      samples[channel].push_back(sample);
    endfunction

    function int count(int channel);
      return samples[channel].size();
    endfunction

    function int events(int channel, int first, int last, bit diverge_kind);
      int total;
      total = 0;
      for (int n = first; n < last && n < count(channel); n++) begin
        total += diverge_kind ? samples[channel][n].diverge : samples[channel][n].epc;
      end
      return total;
    endfunction

    function int double_talk(int channel, int first, int last);
      int total;
      total = 0;
      for (int n = first; n < last && n < count(channel); n++) total += samples[channel][n].dt;
      return total;
    endfunction

    // First sample from first on where the flag is set, or -1
    function int first_set(int channel, int first, bit reversal_kind);
      for (int n = first; n < count(channel); n++) begin
        if (reversal_kind ? samples[channel][n].reversal : samples[channel][n].answer) return n;
      end
      return -1;
    endfunction

    // A held pass keeps the L1 norm of the pass before it, and one with a clear pending
    // sees zero coefficients
    function int held_changes(int channel, int first, int last);
      int total;
      total = 0;
      for (int n = (first < 1) ? 1 : first; n < last && n < count(channel); n++) begin
        if (samples[channel][n].mode == ModeHoldZero && samples[channel][n].l1 != 0) total++;
        if (samples[channel][n].mode == ModeHold && samples[channel][n-1].mode != ModeHoldZero &&
            samples[channel][n].l1 != samples[channel][n-1].l1) begin
          total++;
        end
      end
      return total;
    endfunction
  endclass

  // Shared set-up and measurement of the detector and tone tests
  virtual class mh_tb_det_test extends mh_tb_test;
    mh_tb_det_observer watch;
    bit [31:0] enable;
    bit [31:0] wideband;
    int passes;

    function new(string name);
      super.new(name);
    endfunction

    // Period for a known number of passes per frame, unless +PERIOD is given
    function void period_for(int pass_count);
      longint cycles;
      if ($test$plusargs("PERIOD=")) return;
      cycles = longint'(pass_count) * PassCycles + FrameOverhead;
      cycles = ((cycles + 499) / 500) * 500;
      if (cycles < env.period) env.set_period(cycles);
    endfunction

    function int sample_rate(int channel);
      return wideband[channel] ? 16000 : 8000;
    endfunction

    function real ms_of(int channel, longint samples);
      return 1000.0 * real'(samples) / real'(sample_rate(channel));
    endfunction

    function int samples_of(int channel, real ms);
      return int'(ms * real'(sample_rate(channel)) / 1000.0);
    endfunction

    function int frames_of(real ms);
      return int'(ms * 8.0);
    endfunction

    function void plant_channel(int channel, int far_kind, real erl_db, real delay_ms,
                                real near_dbfs);
      mh_plant_cfg_t cfg;
      mh_tb_plant_source plant;
      cfg.far_kind = far_kind;
      cfg.far_dbfs = -15.0;
      cfg.erl_db = erl_db;
      cfg.delay_ms = delay_ms;
      cfg.wideband = wideband[channel];
      cfg.noise_db = 50.0;
      cfg.near_kind = NearNone;
      cfg.near_dbfs = near_dbfs;
      plant = new(32'(seed) * 131 + 32'(channel) * 1009 + 17, cfg, env.max_taps);
      env.traffic.source[channel] = plant;
    endfunction

    // Observer, channel bitmaps and the first strobe
    task start(bit [31:0] tone_enable);
      env.traffic.keep_samples = 1'b1;
      watch = new(env.traffic, env.log);
      env.frame.observer = watch;
      for (int c = 0; c < env.num_channels; c++) watch.window_length[c] = wideband[c] ? 160 : 80;
      set_channels(enable, wideband, 0, 0);
      if (tone_enable != 0) write_check(`MH_REG_CH_TONE_ENABLE, tone_enable);
      start_run();
    endtask

    task run_frames(int count, string label);
      for (int f = 1; f <= count; f++) begin
        wait_frames(1);
        if (f % ProgressFrames == 0) begin
          note($sformatf("%s, %0d ms of %0d", label, f / 8, count / 8));
        end
      end
    endtask

    // Sleep to the quiet end of the frame
    task frame_end(int reads);
      longint target;
      target = env.next_t0() - 40 - 4 * reads - quiet_reserve;
      if (target > env.now) wait_until(target);
    endtask

    task read_channel(int channel, output bit [31:0] state, output bit [31:0] l1);
      read(channel_reg(channel, `MH_REG_CH_STATE), state);
      read(channel_reg(channel, `MH_REG_CH_L1), l1);
    endtask

    function bit [1:0] mode_of(bit [31:0] state);
      return state[`MH_STATE_MODE_LSB+:`MH_MODE_W];
    endfunction

    // First 10 ms window from first on with ERLE at or above level, or -1
    function int window_reaching(int channel, int first, real level);
      for (int w = first; w < watch.windows(channel); w++) begin
        if (watch.erle_db[channel][w] >= level) return w;
      end
      return -1;
    endfunction

    function string erle_trace(int channel, int first, int count);
      string trace;
      trace = "";
      for (int w = first; w < first + count && w < watch.windows(channel); w++) begin
        trace = {trace, $sformatf(" %.1f", watch.erle_db[channel][w])};
      end
      return trace;
    endfunction

    function real last_erle(int channel, int windows);
      int count;
      count = watch.windows(channel);
      return watch.erle_over(channel, count - windows, count - 1);
    endfunction

    // Passes after a double-talk sample are frozen, and runs last the hangover
    function void check_hangover(int channel, int first, int last, string label);
      int run;
      int short_runs;
      int unfrozen;
      run = 0;
      short_runs = 0;
      unfrozen = 0;
      for (int n = first; n < last && n < watch.count(channel); n++) begin
        if (n > first && watch.samples[channel][n-1].dt &&
            watch.samples[channel][n].mode != ModeHold &&
            watch.samples[channel][n].mode != ModeHoldZero) begin
          unfrozen++;
        end
        if (watch.samples[channel][n].dt) begin
          run++;
        end else begin
          if (run > 0 && run <= Hangover && watch.samples[channel][n].far_active &&
              n - run > first && watch.samples[channel][n-run-1].far_active) begin
            short_runs++;
          end
          run = 0;
        end
      end
      check(unfrozen == 0, $sformatf(
            "%s: channel %0d adapted on %0d passes after a double-talk sample",
            label, channel, unfrozen));
      check(short_runs == 0, $sformatf(
            "%s: channel %0d ended %0d double-talk runs before the %0d-sample hangover",
            label, channel, short_runs, Hangover));
    endfunction
  endclass

  // Near-end speech over far-end speech freezes adaptation for the hangover
  class mh_tb_test_dtd_double_talk extends mh_tb_det_test;
    localparam int Loud = 2;
    localparam int Control = 3;
    int converge;
    int single;
    int talk;
    int after;

    function new();
      super.new("dtd_double_talk");
    endfunction

    virtual function void configure();
      super.configure();
      converge = plusarg_int("CONVERGE", 1200);
      single = plusarg_int("SINGLE", 400);
      talk = plusarg_int("TALK", 2400);
      after = plusarg_int("AFTER", 800);
      frames = converge + single + talk + after;
      half_period();
      set_watchdog(frames);
    endfunction

    virtual task run();
      bit [31:0] state;
      bit [31:0] l1;
      bit [31:0] last_l1;
      int held_reads;
      int held_moved;
      int dt_reads;
      int talk_start[4];
      int talk_end[4];
      int after_window[4];
      int single_dt;
      int window_start;
      mh_plant_channel plant;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Channel 0 narrowband and 1 wideband get a near talker, channels 2 and 3 never do
      // Channel 2 is placed right after a talking channel, and its 6 dB echo reaches the
      // Geigel threshold often, so its NCC decisions are exercised throughout.
      enable = 32'h0F;
      wideband = 32'h02;
      plant_channel(0, FarWhite, 10.0, 1.0, -6.0);
      plant_channel(1, FarWhite, 12.0, 2.0, -6.0);
      plant_channel(Loud, FarWhite, 6.0, 1.5, -100.0);
      plant_channel(Control, FarWhite, 10.0, 1.5, -100.0);
      start(0);

      // Converge on white noise, then change to far-end speech
      run_frames(converge, "converging on white noise");
      for (int c = 0; c < 4; c++) begin
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_far_kind(FarSpeech);
      end
      run_frames(single, "far-end speech alone");
      check_quiet("converged");
      for (int c = 0; c < 4; c++) begin
        note($sformatf("channel %0d converged: ERLE %.1f dB over the last 100 ms", c,
                       last_erle(c, 10)));
        talk_start[c] = watch.count(c);
      end
      window_start = watch.windows(0);

      // Near end talks over the far end
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_near_kind(NearSpeech);
        plant.near_talker.start_now();
      end
      note($sformatf("near-end speech on channels 0 and 1 for %0d frames", talk));
      held_reads = 0;
      held_moved = 0;
      dt_reads = 0;
      last_l1 = 0;
      for (int f = 1; f <= talk; f++) begin
        wait_frames(1);
        read_channel(0, state, l1);
        if (state[`MH_STATE_DOUBLE_TALK]) dt_reads++;
        if (mode_of(state) == `MH_MODE_HOLD && f > 1) begin
          held_reads++;
          if (l1 != last_l1) held_moved++;
        end
        last_l1 = l1;
        if (f % ProgressFrames == 0) note($sformatf("double talk, %0d ms of %0d", f / 8, talk / 8));
      end
      // Measure the protected filter on white noise again
      for (int c = 0; c < 4; c++) begin
        plant = plant_of(c);
        plant.set_near_kind(NearNone);
        plant.set_far_kind(FarWhite);
        talk_end[c] = watch.count(c);
        after_window[c] = watch.windows(c);
      end
      note($sformatf(
           "channel 0 read DOUBLE_TALK in %0d of %0d frames, MODE HOLD in %0d, CH_L1 moved in %0d of them",
           dt_reads, talk, held_reads, held_moved));
      check(held_moved == 0, "channel 0: CH_L1 changed across a held pass");
      check(dt_reads > talk / 5, $sformatf(
            "channel 0: DOUBLE_TALK in only %0d of %0d frames of near-end speech", dt_reads, talk));

      run_frames(after, "far-end white noise alone");
      check_quiet("end");

      // Judge the model's decisions, which the scoreboard held the design to
      for (int c = 0; c < 4; c++) begin
        check_hangover(c, 1, watch.count(c), "double talk");
        check(watch.held_changes(c, 1, watch.count(c)) == 0, $sformatf(
              "channel %0d: a held pass changed the coefficients", c));
        single_dt = watch.double_talk(c, talk_start[c] - samples_of(c, 100.0), talk_start[c]) +
            watch.double_talk(c, talk_end[c] + samples_of(c, 100.0), watch.count(c));
        note($sformatf(
             "channel %0d: %0d double-talk samples of %0d with near speech, %0d in single talk; ERLE %.1f dB before, %.1f dB from 30 ms after the end",
             c, watch.double_talk(c, talk_start[c], talk_end[c]), talk_end[c] - talk_start[c],
             single_dt, watch.erle_over(c, window_start - 10, window_start - 1),
             watch.erle_over(c, after_window[c] + 3, watch.windows(c) - 1)));
        note($sformatf(
             "channel %0d ERLE per 10 ms after the double talk, dB:%s; %0d double-talk samples, %0d EPC, %0d divergences",
             c, erle_trace(c, after_window[c], 10),
             watch.double_talk(c, talk_end[c], watch.count(c)),
             watch.events(c, talk_end[c], watch.count(c), 1'b0),
             watch.events(c, talk_end[c], watch.count(c), 1'b1)));
        // Skip the loud-echo channel, whose echo alone trips the Geigel test
        if (c != Loud) begin
          check(single_dt <= (watch.count(c) - talk_end[c]) / 100, $sformatf(
                "channel %0d: %0d double-talk samples in far-end single talk", c, single_dt));
        end
        // The first windows still hold near-end speech in flight and the hangover
        check(watch.erle_over(c, after_window[c] + 3, watch.windows(c) - 1) >= ProtectedErle,
              $sformatf("channel %0d: ERLE %.1f dB after the double talk, the filter was not protected",
                        c, watch.erle_over(c, after_window[c] + 3, watch.windows(c) - 1)));
      end
      for (int c = 0; c < 2; c++) begin
        check(watch.double_talk(c, talk_start[c], talk_end[c]) > (talk_end[c] - talk_start[c]) / 5,
              $sformatf("channel %0d: near-end speech was seldom confirmed as double talk", c));
      end
      check(watch.double_talk(Control, 0, watch.count(Control)) <= watch.count(Control) / 100,
            "control channel: double talk without a near talker");
    endtask
  endclass

  // Echo-path jump during double talk: frozen while it lasts, reconverged after
  class mh_tb_test_dtd_echo_jump extends mh_tb_det_test;
    int converge;
    int talk;
    int recover;

    function new();
      super.new("dtd_echo_jump");
    endfunction

    virtual function void configure();
      super.configure();
      converge = plusarg_int("CONVERGE", 1200);
      talk = plusarg_int("TALK", 1600);
      recover = plusarg_int("RECOVER", 2400);
      frames = converge + talk + recover + 400;
      half_period();
      set_watchdog(frames);
    endfunction

    virtual task run();
      bit [31:0] state;
      bit [31:0] l1;
      bit [31:0] last_l1;
      int held_reads;
      int held_moved;
      int jump_sample[2];
      int end_sample[2];
      int end_window[2];
      int reached;
      int waited;
      bit both;
      mh_plant_channel plant;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      enable = 32'h03;
      wideband = 32'h02;
      plant_channel(0, FarWhite, 10.0, 1.0, -6.0);
      plant_channel(1, FarWhite, 12.0, 2.0, -6.0);
      start(0);

      run_frames(converge, "converging");
      check_quiet("converged");
      for (int c = 0; c < 2; c++) begin
        note($sformatf("channel %0d converged: ERLE %.1f dB over the last 100 ms", c,
                       last_erle(c, 10)));
        check(last_erle(c, 10) >= Reconverged, $sformatf("channel %0d did not converge", c));
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_near_kind(NearSpeech);
        plant.near_talker.start_now();
      end

      // Jump both paths once both channels are frozen by double talk
      waited = 0;
      both = 1'b0;
      while (!both && waited < 800) begin
        wait_frames(1);
        waited++;
        both = watch.samples[0][$].dt && watch.samples[1][$].dt;
      end
      check(both, "double talk was never confirmed on both channels");
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        plant.jump_path(32'(seed) * 7 + 32'(c) + 101);
        jump_sample[c] = watch.count(c);
      end
      note($sformatf("echo paths jumped %0d frames into the double talk", waited));

      // Keep CH_L1 while the pass is held
      held_reads = 0;
      held_moved = 0;
      last_l1 = 0;
      for (int f = 1; f <= talk; f++) begin
        wait_frames(1);
        read_channel(0, state, l1);
        if (mode_of(state) == `MH_MODE_HOLD && f > 1) begin
          held_reads++;
          if (l1 != last_l1) held_moved++;
        end
        last_l1 = l1;
      end
      note($sformatf("channel 0: MODE HOLD in %0d of %0d frames after the jump, CH_L1 moved in %0d",
                     held_reads, talk, held_moved));
      check(held_moved == 0, "channel 0: CH_L1 changed across a held pass after the jump");
      check(held_reads > 0, "channel 0: no held pass after the jump");

      // End the double talk and measure the reconvergence
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        plant.set_near_kind(NearNone);
        end_sample[c] = watch.count(c);
        end_window[c] = watch.windows(c);
      end
      run_frames(recover, "reconverging after the double talk");
      check_quiet("end");
      for (int c = 0; c < 2; c++) begin
        check(watch.held_changes(c, jump_sample[c], end_sample[c]) == 0, $sformatf(
              "channel %0d: a held pass wrote coefficients during the double talk", c));
        check_hangover(c, 1, watch.count(c), "echo jump");
        reached = window_reaching(c, end_window[c] + 1, Reconverged);
        note($sformatf("channel %0d ERLE per 10 ms from the end of the double talk, dB:%s", c,
                       erle_trace(c, end_window[c], 40)));
        note($sformatf(
             "channel %0d: %0d EPC and %0d divergences after the jump, ERLE %.0f dB reached %0d ms after the double talk ended, %.1f dB in the last 100 ms",
             c, watch.events(c, jump_sample[c], watch.count(c), 1'b0),
             watch.events(c, jump_sample[c], watch.count(c), 1'b1), Reconverged,
             (reached < 0) ? -1 : 10 * (reached - end_window[c]), last_erle(c, 10)));
        check(reached >= 0, $sformatf(
              "channel %0d did not reconverge to %.0f dB after the double talk", c, Reconverged));
        for (int n = jump_sample[c]; n < watch.count(c); n++) begin
          if (watch.samples[c][n].dt && (watch.samples[c][n].epc || watch.samples[c][n].diverge)) begin
            fail($sformatf("channel %0d sample %0d: EPC or divergence declared on double talk", c, n));
          end
        end
      end
    endtask
  endclass

  // Echo-path change without double talk: reconvergence with MU alone, then with the raised step
  class mh_tb_test_dtd_epc extends mh_tb_det_test;
    localparam bit [31:0] SlowMu = 32'h0000_0800;
    localparam bit [31:0] BoostEqual = 32'h0640_0800;
    localparam bit [31:0] BoostOn = 32'h0640_8000;
    int converge;
    int measure;
    int reach[2][2];
    int epc_count[2][2];
    int raised_count[2][2];

    function new();
      super.new("dtd_epc");
    endfunction

    virtual function void configure();
      super.configure();
      converge = plusarg_int("CONVERGE", 1200);
      measure = plusarg_int("MEASURE", 3200);
      frames = 2 * (converge + measure + 200);
      half_period();
      set_watchdog(frames);
    endfunction

    function bit both_reconverged(int jump_window[2]);
      for (int c = 0; c < 2; c++) begin
        if (window_reaching(c, jump_window[c] + 2, Reconverged) < 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Converge on path A with MU 0.25 and EPC held off, slow the step, let EPC back in and
    // jump to path B
    task trial(int index, bit [31:0] boost, string label);
      mh_plant_channel plant;
      bit [31:0] value;
      int jump_sample[2];
      int jump_window[2];
      int found;

      write_check(`MH_REG_EPC_BOOST, boost);
      write_check(`MH_REG_EPC_DETECT, 32'hFFFF_0600);
      write_check(`MH_REG_MU, 32'h0000_4000);
      for (int c = 0; c < 2; c++) begin
        plant = plant_of(c);
        if (plant == null) return;
        plant.jump_path(32'(seed) * 7 + 32'(c) + 11);
      end
      run_frames(converge, {label, ", converging on path A"});
      write_check(`MH_REG_MU, SlowMu);
      run_frames(200, {label, ", MU 1/32"});
      write_check(`MH_REG_EPC_DETECT, 32'h0190_0600);
      wait_frames(2);
      check_quiet({label, ", converged"});
      for (int c = 0; c < 2; c++) begin
        note($sformatf("%s: channel %0d ERLE %.1f dB on path A", label, c, last_erle(c, 10)));
        check(last_erle(c, 10) >= Reconverged, $sformatf(
              "%s: channel %0d did not converge on path A", label, c));
        check(!watch.samples[c][$].raised, $sformatf(
              "%s: channel %0d still has a raised step before the jump", label, c));
        plant = plant_of(c);
        plant.jump_path(32'(seed) * 7 + 32'(c) + 23);
        jump_sample[c] = watch.count(c);
        jump_window[c] = watch.windows(c);
      end

      // Measure until both channels are back at 20 dB, or up to the measure limit
      for (int f = 1; f <= measure && !both_reconverged(jump_window); f++) begin
        wait_frames(1);
        if (f % ProgressFrames == 0) begin
          note($sformatf("%s, after the jump to path B, %0d ms of %0d", label, f / 8, measure / 8));
        end
      end
      check_quiet({label, ", end"});
      for (int c = 0; c < 2; c++) begin
        found = window_reaching(c, jump_window[c] + 2, Reconverged);
        reach[index][c] = (found < 0) ? -1 : 10 * (found - jump_window[c]);
        epc_count[index][c] = watch.events(c, jump_sample[c], watch.count(c), 1'b0);
        raised_count[index][c] = 0;
        for (int n = jump_sample[c]; n < watch.count(c); n++) begin
          if (watch.samples[c][n].mu_eff != SlowMu) raised_count[index][c]++;
        end
        note($sformatf("%s: channel %0d ERLE per 10 ms after the jump, dB:%s", label, c,
                       erle_trace(c, jump_window[c], 50)));
        note($sformatf(
             "%s: channel %0d declared %0d EPC, %0d samples used the raised step, ERLE %.0f dB reached %0d ms after the jump",
             label, c, epc_count[index][c], raised_count[index][c], Reconverged, reach[index][c]));
      end
      read(`MH_REG_EPC_COUNT, value);
      note($sformatf("%s: EPC_COUNT %0d", label, value));
    endtask

    virtual task run();
      bit [31:0] status;
      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      enable = 32'h03;
      wideband = 32'h02;
      plant_channel(0, FarWhite, 10.0, 1.0, -100.0);
      plant_channel(1, FarWhite, 12.0, 2.0, -100.0);
      start(0);

      // MU_EPC equal to MU never raises the step, so the first trial runs on MU alone
      trial(0, BoostEqual, "MU alone");
      trial(1, BoostOn, "raised step");
      frame_end(2);
      read(`MH_REG_IRQ_STATUS, status);
      check(status[`MH_IRQ_EPC], "IRQ_STATUS.EPC not set after the echo-path changes");

      for (int c = 0; c < 2; c++) begin
        note($sformatf(
             "channel %0d (%s): %.0f dB reached %0d ms after the jump with MU alone, %0d ms with the raised step",
             c, wideband[c] ? "wideband" : "narrowband", Reconverged, reach[0][c], reach[1][c]));
        check(raised_count[0][c] == 0, $sformatf(
              "channel %0d: the step was raised with MU_EPC equal to MU", c));
        check(epc_count[1][c] > 0, $sformatf("channel %0d: no EPC declared after the jump", c));
        check(raised_count[1][c] > 0, $sformatf("channel %0d: the raised step was never used", c));
        check(reach[1][c] >= 0, $sformatf("channel %0d: no reconvergence with the raised step", c));
        check(reach[1][c] >= 0 && (reach[0][c] < 0 || reach[1][c] < reach[0][c]), $sformatf(
              "channel %0d: the raised step did not reconverge faster (%0d ms against %0d ms)", c,
              reach[1][c], reach[0][c]));
      end
    endtask
  endclass

  // Divergence requests a clear that the first active pass performs
  class mh_tb_test_dtd_diverge extends mh_tb_det_test;
    int converge;
    int hold;

    function new();
      super.new("dtd_diverge");
    endfunction

    virtual function void configure();
      super.configure();
      converge = plusarg_int("CONVERGE", 1200);
      hold = plusarg_int("HOLD", 40);
      frames = converge + 100 + 2400 + hold + 2000;
      half_period();
      set_watchdog(frames);
    endfunction

    virtual task run();
      mh_plant_channel plant;
      bit [31:0] state;
      bit [31:0] l1;
      bit [31:0] value;
      int jump_sample[2];
      int diverge_sample[2];
      int clear_sample[2];
      int release_sample;
      int expected;
      int waited;
      int reached;
      int start_window;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      enable = 32'h03;
      wideband = 32'h02;
      plant_channel(0, FarWhite, 10.0, 1.0, -100.0);
      plant_channel(1, FarWhite, 12.0, 2.0, -100.0);
      start(0);
      run_frames(converge, "converging");
      check_quiet("converged");

      // A zero step still adapts and tracks but cannot follow, and EPC is held off, so an
      // inverted path at half gain keeps ERLE near -9.5 dB until divergence is declared
      write_check(`MH_REG_MU, 0);
      write_check(`MH_REG_EPC_DETECT, 32'hFFFF_0600);
      run_frames(100, "zero step");
      for (int c = 0; c < 2; c++) begin
        note($sformatf("channel %0d converged: ERLE %.1f dB", c, last_erle(c, 10)));
        plant = plant_of(c);
        if (plant == null) return;
        plant.scale_path(-0.5);
        jump_sample[c] = watch.count(c);
        diverge_sample[c] = -1;
      end

      // Freeze channel 0 from the strobe after its divergence
      waited = 0;
      while (diverge_sample[0] < 0 && waited < 2400) begin
        wait_frames(1);
        waited++;
        for (int c = 0; c < 2; c++) begin
          for (int n = jump_sample[c]; diverge_sample[c] < 0 && n < watch.count(c); n++) begin
            if (watch.samples[c][n].diverge) diverge_sample[c] = n;
          end
        end
      end
      if (diverge_sample[0] < 0) begin
        fail("channel 0 never diverged after the inverted path");
        return;
      end
      write(`MH_REG_CH_FREEZE, 32'h01);
      note($sformatf("channel 0 diverged %.1f ms after the inversion, frozen for %0d frames",
                     ms_of(0, diverge_sample[0] - jump_sample[0]), hold));
      wait_frames(2);
      for (int f = 0; f < hold; f++) begin
        read_channel(0, state, l1);
        check(state[`MH_STATE_CLEAR_PENDING] && mode_of(state) == `MH_MODE_HOLD_ZERO && l1 == 0,
              $sformatf("frozen after divergence: CH_STATE %s CH_L1 %s, expected HOLD_ZERO, clear pending, zero L1",
                        mh_tb_hex(state), mh_tb_hex(l1)));
        wait_frames(1);
      end
      release_sample = watch.count(0);
      write(`MH_REG_CH_FREEZE, 0);
      write_check(`MH_REG_MU, 32'h0000_4000);
      write_check(`MH_REG_EPC_DETECT, 32'h0190_0600);
      wait_frames(2);
      read_channel(0, state, l1);
      check(mode_of(state) == `MH_MODE_CLEAR && !state[`MH_STATE_CLEAR_PENDING] && l1 == 0,
            $sformatf("first pass after the release: CH_STATE %s CH_L1 %s, expected CLEAR",
                      mh_tb_hex(state), mh_tb_hex(l1)));
      start_window = watch.windows(0);
      run_frames(2000, "reconverging after the clear");
      check_quiet("end");

      // The clear waits for the first pass that is neither frozen nor disabled
      for (int c = 0; c < 2; c++) begin
        clear_sample[c] = -1;
        if (diverge_sample[c] < 0) begin
          fail($sformatf("channel %0d never diverged", c));
          continue;
        end
        for (int n = diverge_sample[c] + 1; n < watch.count(c); n++) begin
          if (watch.samples[c][n].mode == ModeClear) begin
            clear_sample[c] = n;
            break;
          end
          check(watch.samples[c][n].mode == ModeHoldZero && watch.samples[c][n].l1 == 0, $sformatf(
                "channel %0d sample %0d: mode %0d while the clear was pending", c, n,
                watch.samples[c][n].mode));
        end
        check(clear_sample[c] > 0, $sformatf("channel %0d: divergence clear never performed", c));
        expected = -1;
        for (int n = (c == 0) ? release_sample : diverge_sample[c] + 1; n < watch.count(c); n++) begin
          if (!watch.samples[c][n-1].dt && !watch.samples[c][n-1].missing &&
              watch.samples[c][n-1].far_active) begin
            expected = n;
            break;
          end
        end
        check(clear_sample[c] == expected, $sformatf(
              "channel %0d: clear at sample %0d, the first active pass is %0d", c, clear_sample[c],
              expected));
        reached = window_reaching(c, (c == 0) ? start_window : 0, Reconverged);
        note($sformatf(
             "channel %0d: divergence %.1f ms after the inversion, clear %0d samples later, ERLE %.1f dB in the last 100 ms",
             c, ms_of(c, diverge_sample[c] - jump_sample[c]), clear_sample[c] - diverge_sample[c],
             last_erle(c, 10)));
        check(last_erle(c, 10) >= Reconverged, $sformatf(
              "channel %0d did not reconverge after the divergence clear", c));
      end
      read(`MH_REG_DIVERGE_COUNT, value);
      check(value >= 2, $sformatf("DIVERGE_COUNT %0d after two divergences", value));
      read(`MH_REG_IRQ_STATUS, value);
      check(value[`MH_IRQ_DIVERGE], "IRQ_STATUS.DIVERGE not set");
    endtask
  endclass

  // Full-scale clipped Sin under far-end silence writes nothing and declares nothing
  class mh_tb_test_dtd_clipped_silent_far extends mh_tb_det_test;
    int converge;
    int silent;

    function new();
      super.new("dtd_clipped_silent_far");
    endfunction

    // The smoothed Sin power of the loud near end decays slowly, so the detector confirms
    // Geigel hits on the echo of the returning far end until it has
    function void report_false_talk(int channel, int first);
      int last;
      int flagged;
      last = -1;
      flagged = 0;
      for (int n = first; n < first + samples_of(channel, 500.0) && n < watch.count(channel); n++) begin
        if (watch.samples[channel][n].dt) begin
          last = n;
          flagged++;
        end
      end
      note($sformatf(
           "channel %0d: false double talk in the first far-end burst after the loud near end lasts %.1f ms (%0d samples flagged)",
           channel, (last < 0) ? 0.0 : ms_of(channel, last - first + 1), flagged));
    endfunction

    virtual function void configure();
      super.configure();
      converge = plusarg_int("CONVERGE", 1200);
      silent = plusarg_int("SILENT", 1600);
      frames = converge + silent + 900;
      half_period();
      set_watchdog(frames);
    endfunction

    virtual task run();
      mh_plant_channel plant;
      bit [31:0] state;
      bit [31:0] l1;
      bit [31:0] erle_reg;
      bit [31:0] held_l1;
      bit [31:0] held_erle;
      bit [31:0] epc_before;
      bit [31:0] diverge_before;
      bit [31:0] value;
      bit inactive;
      int start_sample[3];
      int quiet_sample[3];
      int clipped[3];
      int wrong_sout[3];
      int stray[3];
      int return_sample[3];
      shortint held_model_erle;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      enable = 32'h07;
      wideband = 32'h02;
      plant_channel(0, FarWhite, 10.0, 1.0, -100.0);
      plant_channel(1, FarWhite, 12.0, 2.0, -100.0);
      plant_channel(2, FarWhite, 6.0, 1.5, -100.0);
      start(0);

      run_frames(converge, "converging from enable");
      check_quiet("converged");

      for (int c = 0; c < 3; c++) begin
        note($sformatf("channel %0d converged: ERLE %.1f dB over 100 ms, %.1f dB over the last 30 ms",
                       c, last_erle(c, 10), last_erle(c, 3)));
        check(last_erle(c, 3) >= Reconverged, $sformatf(
              "channel %0d was not trained before the clipping", c));
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_far_kind(FarSilence);
        plant.set_near_kind(NearClipped);
        start_sample[c] = watch.count(c);
      end

      // Read the counters once the events of the last frame before the silence are posted.
      // The frame in progress was sent before the change, and its events reach the registers
      // at the second strobe from now.
      wait_frames(2);
      read(`MH_REG_EPC_COUNT, epc_before);
      read(`MH_REG_DIVERGE_COUNT, diverge_before);

      // Once FAR_ACTIVE drops, CH_L1 and CH_ERLE hold and DOUBLE_TALK stays clear
      inactive = 1'b0;
      for (int f = 1; f <= silent; f++) begin
        wait_frames(1);
        read_channel(0, state, l1);
        read(channel_reg(0, `MH_REG_CH_ERLE), erle_reg);
        if (inactive) begin
          check(l1 == held_l1 && erle_reg == held_erle && mode_of(state) == `MH_MODE_HOLD &&
                !state[`MH_STATE_DOUBLE_TALK] && !state[`MH_STATE_EPC], $sformatf(
                "frame %0d of the silence: CH_STATE %s CH_L1 %s CH_ERLE %s, held %s and %s", f,
                mh_tb_hex(state), mh_tb_hex(l1), mh_tb_hex(erle_reg), mh_tb_hex(held_l1),
                mh_tb_hex(held_erle)));
        end else if (!state[`MH_STATE_FAR_ACTIVE]) begin
          inactive = 1'b1;
          held_l1 = l1;
          held_erle = erle_reg;
          note($sformatf("channel 0: FAR_ACTIVE dropped in frame %0d, CH_L1 %s, CH_ERLE %s", f,
                         mh_tb_hex(l1), mh_tb_hex(erle_reg)));
        end
        if (f % ProgressFrames == 0) note($sformatf("silence, %0d ms of %0d", f / 8, silent / 8));
      end
      check(inactive, "channel 0: FAR_ACTIVE never dropped");

      // Far-end inactive passes hold, declare nothing and send Sin once the echo has left
      for (int c = 0; c < 3; c++) begin
        quiet_sample[c] = -1;
        clipped[c] = 0;
        wrong_sout[c] = 0;
        stray[c] = 0;
        for (int n = start_sample[c]; n < watch.count(c); n++) begin
          if (quiet_sample[c] < 0 && !watch.samples[c][n].far_active) begin
            quiet_sample[c] = n;
            held_model_erle = watch.samples[c][n].erle;
          end
          if (quiet_sample[c] < 0) continue;
          if (watch.samples[c][n].d == 16'sh7FFF || watch.samples[c][n].d == 16'sh8000) clipped[c]++;
          if (n > quiet_sample[c] && (watch.samples[c][n].mode != ModeHold ||
              watch.samples[c][n].dt || watch.samples[c][n].epc || watch.samples[c][n].diverge ||
              watch.samples[c][n].erle != held_model_erle)) begin
            stray[c]++;
          end
          if (n >= quiet_sample[c] + (wideband[c] ? env.max_taps : env.max_taps / 2) &&
              watch.samples[c][n].sout != watch.samples[c][n].d) begin
            wrong_sout[c]++;
          end
        end
        note($sformatf(
             "channel %0d: far end inactive %.1f ms into the silence, %0d clipped Sin samples, %0d passes off HOLD or with a detector event, %0d Sout samples not equal to Sin",
             c, ms_of(c, quiet_sample[c] - start_sample[c]), clipped[c], stray[c], wrong_sout[c]));
        check(quiet_sample[c] >= 0, $sformatf("channel %0d: far end never went inactive", c));
        check(clipped[c] > 0, $sformatf("channel %0d: no full-scale Sin sample", c));
        check(stray[c] == 0, $sformatf("channel %0d: a far-silent pass adapted or declared", c));
        check(wrong_sout[c] == 0, $sformatf("channel %0d: Sout did not carry Sin", c));
        check(watch.held_changes(c, start_sample[c], watch.count(c)) == 0, $sformatf(
              "channel %0d: coefficients changed in a held pass", c));
      end
      wait_frames(1);
      read(`MH_REG_EPC_COUNT, value);
      check(value == epc_before, $sformatf("EPC_COUNT moved from %0d to %0d under far-end silence",
                                           epc_before, value));
      read(`MH_REG_DIVERGE_COUNT, value);
      check(value == diverge_before, "DIVERGE_COUNT moved under far-end silence");

      // The held taps cancel at once when the far end returns
      for (int c = 0; c < 3; c++) begin
        plant = plant_of(c);
        plant.set_near_kind(NearNone);
        plant.set_far_kind(FarWhite);
        return_sample[c] = watch.count(c) + (wideband[c] ? 2 : 1);
      end
      run_frames(800, "far end back");
      check_quiet("end");
      for (int c = 0; c < 3; c++) begin
        note($sformatf("channel %0d: ERLE %.1f dB over the last 50 ms with the far end back", c,
                       last_erle(c, 5)));
        report_false_talk(c, return_sample[c]);
        check(last_erle(c, 5) >= Reconverged, $sformatf(
              "channel %0d lost its coefficients under the clipped near end", c));
      end
    endtask
  endclass

  // Sin beats stop on converged channels while Rin goes on
  class mh_tb_test_dtd_sin_gap extends mh_tb_det_test;
    int converge;
    int gap;

    function new();
      super.new("dtd_sin_gap");
    endfunction

    virtual function void configure();
      super.configure();
      converge = plusarg_int("CONVERGE", 1200);
      gap = plusarg_int("GAP", 2400);
      frames = converge + gap + 400;
      half_period();
      set_watchdog(frames);
    endfunction

    virtual task run();
      bit [31:0] diverge_before;
      bit [31:0] value;
      int gap_start[2];
      int gap_end[2];
      int return_window[2];
      int gap_window[2];
      int missing;
      int off_hold;
      int cleared;
      real erle_before;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      enable = 32'h03;
      wideband = 32'h02;
      plant_channel(0, FarWhite, 10.0, 1.0, -100.0);
      plant_channel(1, FarWhite, 12.0, 2.0, -100.0);
      start(0);
      run_frames(converge, "converging");
      check_quiet("converged");

      // The traffic for the coming frame is already placed, so the gap starts one frame later
      env.traffic.drop_sin = 32'h03;
      for (int c = 0; c < 2; c++) begin
        gap_start[c] = watch.count(c) + (wideband[c] ? 2 : 1);
        gap_window[c] = watch.windows(c);
      end

      // Read the count once the last frame before the gap has posted its events
      run_frames(2, "Sin beats missing");
      read(`MH_REG_DIVERGE_COUNT, diverge_before);
      run_frames(gap - 2, "Sin beats missing");
      env.traffic.drop_sin = 0;
      for (int c = 0; c < 2; c++) gap_end[c] = watch.count(c) + (wideband[c] ? 2 : 1);
      wait_frames(2);
      for (int c = 0; c < 2; c++) return_window[c] = watch.windows(c);
      run_frames(400, "Sin back");
      check_quiet("end");

      // Missing samples hold the taps and the detector, and the pass after one is frozen
      for (int c = 0; c < 2; c++) begin
        missing = 0;
        off_hold = 0;
        cleared = 0;
        for (int n = gap_start[c]; n < watch.count(c); n++) begin
          missing += watch.samples[c][n].missing;
          if (watch.samples[c][n-1].missing && watch.samples[c][n].mode != ModeHold) off_hold++;
          if (watch.samples[c][n].mode == ModeClear || watch.samples[c][n].clear_pending) cleared++;
        end
        erle_before = watch.erle_over(c, gap_window[c] - 10, gap_window[c] - 1);
        note($sformatf(
             "channel %0d: %0d missing samples, ERLE %.1f dB before the gap, %.1f dB in the second 10 ms after Sin returned",
             c, missing, erle_before, watch.erle_over(c, return_window[c] + 1, return_window[c] + 1)));
        check(missing == gap_end[c] - gap_start[c], $sformatf(
              "channel %0d: %0d missing samples, expected %0d", c, missing,
              gap_end[c] - gap_start[c]));
        check(off_hold == 0, $sformatf("channel %0d: %0d passes after a missing sample not held", c,
                                       off_hold));
        check(cleared == 0, $sformatf("channel %0d: a clear was requested across the gap", c));
        check(watch.events(c, gap_start[c], watch.count(c), 1'b1) == 0 &&
              watch.events(c, gap_start[c], watch.count(c), 1'b0) == 0, $sformatf(
              "channel %0d: divergence or EPC declared across the gap", c));
        check(watch.held_changes(c, gap_start[c], watch.count(c)) == 0, $sformatf(
              "channel %0d: a held pass wrote coefficients", c));
        check(watch.erle_over(c, return_window[c] + 1, return_window[c] + 1) >= Reconverged,
              $sformatf("channel %0d: ERLE not back within 10 ms of Sin returning", c));
      end
      read(`MH_REG_DIVERGE_COUNT, value);
      check(value == diverge_before, "DIVERGE_COUNT moved across the Sin gap");
    endtask
  endclass

  // Channels enabled before a 40 ms echo at ERL 6 dB arrives, with quiet and louder near-end
  // noise, must still reach the ERLE target within 1 s
  class mh_tb_test_dtd_fresh_delay extends mh_tb_det_test;
    localparam real ErlDb = 6.0;
    localparam real DelayMs = 40.0;
    localparam int TargetWindow = 100;
    real noise_db[4];

    function new();
      super.new("dtd_fresh_delay");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 9600);
      set_watchdog(frames + 4);
    endfunction

    // Longest run of double-talk samples from first on
    function int longest_double_talk(int channel, int first, int last);
      int run;
      int longest;
      run = 0;
      longest = 0;
      for (int n = first; n < last && n < watch.count(channel); n++) begin
        run = watch.samples[channel][n].dt ? run + 1 : 0;
        if (run > longest) longest = run;
      end
      return longest;
    endfunction

    // Highest detector ERLE, in dB, over the samples before the echo reaches Sin
    function real erle_before_echo(int channel);
      int highest;
      highest = -32768;
      for (int n = 0; n < samples_of(channel, DelayMs) && n < watch.count(channel); n++) begin
        if (watch.samples[channel][n].erle > highest) highest = watch.samples[channel][n].erle;
      end
      return real'(highest) / 256.0;
    endfunction

    virtual task run();
      int first_target;
      int first_dt;
      int second;
      real worst;
      real mean;

      if (!require_sizes(4, 1024, 64, 16)) return;
      wait_reset_done();

      // Channels 0 and 1 narrowband, 2 and 3 wideband, each at both noise levels
      enable = 32'h0F;
      wideband = 32'h0C;
      noise_db = '{50.0, 30.0, 50.0, 30.0};
      fit_period(enable, wideband);
      for (int c = 0; c < 4; c++) begin
        use_plant(c, FarWhite, -15.0, ErlDb, DelayMs, wideband[c], noise_db[c]);
      end
      start(0);
      run_frames(frames + 2, "white noise far end from enable");
      check_quiet("end");

      // Every window from 1 s on must reach the target
      for (int c = 0; c < 4; c++) begin
        if (watch.windows(c) <= TargetWindow) begin
          fail($sformatf("channel %0d has %0d windows, too few to reach 1 s", c, watch.windows(c)));
          continue;
        end
        worst = watch.lowest(c, TargetWindow, watch.windows(c) - 1);
        mean = 0.0;
        for (int w = TargetWindow; w < watch.windows(c); w++) mean += watch.erle_db[c][w];
        mean = mean / (watch.windows(c) - TargetWindow);
        first_target = window_reaching(c, 0, ErleTarget);
        first_dt = -1;
        for (int n = 0; first_dt < 0 && n < watch.count(c); n++) begin
          if (watch.samples[c][n].dt) first_dt = n;
        end
        second = sample_rate(c);
        note($sformatf("channel %0d (%s, noise %.0f dB below the far end) ERLE per 10 ms from 1 s, dB:%s",
                       c, wideband[c] ? "wideband" : "narrowband", noise_db[c],
                       erle_trace(c, TargetWindow, watch.windows(c) - TargetWindow)));
        note($sformatf(
             "channel %0d: ERLE after 1 s mean %.1f dB, lowest window %.1f dB, %.0f dB first reached in the window at %0d ms",
             c, mean, worst, ErleTarget, (first_target < 0) ? -1 : 10 * first_target));
        note($sformatf(
             "channel %0d: detector ERLE up to %.1f dB before the echo arrived; %0d double-talk samples in the first second, the first at %.1f ms, longest run %.1f ms",
             c, erle_before_echo(c), watch.double_talk(c, 0, second),
             (first_dt < 0) ? -1.0 : ms_of(c, first_dt), ms_of(c, longest_double_talk(c, 0, second))));
        check(worst >= ErleTarget, $sformatf(
              "channel %0d ERLE %.1f dB below %.0f dB after 1 s", c, worst, ErleTarget));
      end
    endtask
  endclass

  // Fine step on converged channels: CH_STATE.FINE read every frame, the step it selects,
  // and its restart by a clear, by MU_FINE above MU and by an echo-path change
  class mh_tb_test_dtd_fine extends mh_tb_det_test;
    localparam bit [31:0] ResetMu = 32'h0000_4000;
    localparam bit [31:0] ResetMuEpc = 32'h0000_8000;
    localparam bit [31:0] ResetFineStep = 32'h0400_1800;
    localparam bit [31:0] FineAboveMu = 32'h0400_8000;
    localparam bit [31:0] FineShortTime = 32'h0010_1800;
    localparam real NoiseDb = 30.0;
    localparam int Restarted = 1;
    int limit;

    function new();
      super.new("dtd_fine");
    endfunction

    virtual function void configure();
      super.configure();
      limit = plusarg_int("LIMIT", 9600);
      frames = 6 * limit + 600;
      half_period();
      set_watchdog(frames);
    endfunction

    // Read CH_STATE of both channels at the end of every frame until FINE reads `want` on
    // every channel of `which`, or the limit, and return the frames waited
    task wait_fine(bit [31:0] which, bit want, string label, output int waited);
      bit [31:0] state;
      bit done;
      waited = 0;
      done = 1'b0;
      while (!done && waited < limit) begin
        wait_frames(1);
        waited++;
        frame_end(2);
        done = 1'b1;
        for (int c = 0; c < 2; c++) begin
          read(channel_reg(c, `MH_REG_CH_STATE), state);
          if (which[c] && state[StateFine] != want) done = 1'b0;
        end
        if (waited % ProgressFrames == 0) note($sformatf("%s, %0d ms", label, waited / 8));
      end
      check(done, $sformatf("%s: CH_STATE.FINE did not read %0d within %0d frames", label, want,
                            limit));
    endtask

    // Step of sample n from the flags after sample n-1, against the model's mu_eff
    function int check_steps(int channel, int first, int last, bit [31:0] fine_step,
                             string label);
      int unsigned mu_fine;
      int unsigned expected;
      int fine_count;
      int wrong;
      mu_fine = fine_step & 32'hFFFF;
      fine_count = 0;
      wrong = 0;
      for (int n = (first < 1) ? 1 : first; n < last && n < watch.count(channel); n++) begin
        if (watch.samples[channel][n-1].raised) expected = (ResetMuEpc > ResetMu) ? ResetMuEpc : ResetMu;
        else if (watch.samples[channel][n-1].fine) expected = (mu_fine < ResetMu) ? mu_fine : ResetMu;
        else expected = ResetMu;
        if (watch.samples[channel][n].mu_eff != expected) wrong++;
        if (watch.samples[channel][n].mu_eff == mu_fine && mu_fine != ResetMu) fine_count++;
      end
      check(wrong == 0, $sformatf("%s: channel %0d has %0d samples whose step does not follow the flags",
                                  label, channel, wrong));
      return fine_count;
    endfunction

    // Detector ERLE every 50 ms from the given sample on
    function string detector_trace(int channel, int first);
      string trace;
      trace = "";
      for (int n = first; n < watch.count(channel); n += samples_of(channel, 50.0)) begin
        trace = {trace, $sformatf(" %.1f", real'(watch.samples[channel][n].erle) / 256.0)};
      end
      return trace;
    endfunction

    // First sample from first on whose fine flag is `want`, or -1
    function int first_fine(int channel, int first, bit want);
      for (int n = first; n < watch.count(channel); n++) begin
        if (watch.samples[channel][n].fine == want) return n;
      end
      return -1;
    endfunction

    virtual task run();
      mh_plant_channel plant;
      bit [31:0] state;
      int waited;
      int mark[2];
      int on_sample[2];
      int clear_sample;
      int jump_sample;
      int epc_sample;
      int fine_count;
      int window;
      int both_sample;
      bit both_read;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Noise 30 dB below the far end caps the detector ERLE near 20 dB, where it levels off
      // within about half a second
      enable = 32'h03;
      wideband = 32'h02;
      use_plant(0, FarWhite, -15.0, 10.0, 1.0, 1'b0, NoiseDb);
      use_plant(1, FarWhite, -15.0, 12.0, 2.0, 1'b1, NoiseDb);
      start(0);

      // Converge at the reset settings until FINE reads one on both channels
      wait_fine(32'h03, 1'b1, "converging at MU", waited);
      note($sformatf("CH_STATE.FINE read one on both channels %0d ms after enable", waited / 8));
      for (int c = 0; c < 2; c++) begin
        note($sformatf("channel %0d detector ERLE every 50 ms from enable, dB:%s", c,
                       detector_trace(c, 0)));
        on_sample[c] = first_fine(c, 0, 1'b1);
        if (on_sample[c] < 0 || on_sample[c] + 1 >= watch.count(c)) begin
          fail($sformatf("channel %0d: the model never set the fine flag", c));
          return;
        end
        window = on_sample[c] / (wideband[c] ? 160 : 80);
        fine_count = check_steps(c, 0, watch.count(c), ResetFineStep, "reset settings");
        note($sformatf(
             "channel %0d (%s): fine flag from sample %0d (%.1f ms), ERLE %.1f dB in that 10 ms window, detector ERLE %.1f dB, step 0x%04h then 0x%04h, %0d samples at the fine step",
             c, wideband[c] ? "wideband" : "narrowband", on_sample[c], ms_of(c, on_sample[c]),
             (window < watch.windows(c)) ? watch.erle_db[c][window] : -99.0,
             real'(watch.samples[c][on_sample[c]].erle) / 256.0,
             watch.samples[c][on_sample[c]].mu_eff, watch.samples[c][on_sample[c]+1].mu_eff,
             fine_count));
        check(fine_count > 0, $sformatf("channel %0d never used the fine step", c));
      end
      check_quiet("fine step on");

      // Clear the wideband channel, which restarts the rule, and wait for the flag to return
      clear_sample = watch.count(Restarted);
      write(`MH_REG_CH_CLEAR, 32'(1 << Restarted));
      wait_frames(2);
      frame_end(1);
      read(channel_reg(Restarted, `MH_REG_CH_STATE), state);
      check(!state[StateFine], $sformatf("channel %0d: CH_STATE %s after the clear, FINE still set",
                                        Restarted, mh_tb_hex(state)));
      for (int n = clear_sample; n < watch.count(Restarted); n++) begin
        if (watch.samples[Restarted][n].mode == ModeClear) begin
          clear_sample = n;
          break;
        end
      end
      check(watch.samples[Restarted][clear_sample].mode == ModeClear && !watch.samples[Restarted][clear_sample].fine,
            $sformatf("channel %0d: no clearing pass that dropped the fine flag", Restarted));
      wait_fine(32'(1 << Restarted), 1'b1, "reconverging after the clear", waited);
      on_sample[Restarted] = first_fine(Restarted, clear_sample, 1'b1);
      note($sformatf(
           "channel %0d: FINE read one again %0d ms after the clear, flag set %.1f ms after the clearing pass",
           Restarted, waited / 8, ms_of(Restarted, on_sample[Restarted] - clear_sample)));
      check(on_sample[Restarted] - clear_sample > 1024, $sformatf(
            "channel %0d: fine flag %0d samples after the clearing pass, within TIME of its first rise",
            Restarted, on_sample[Restarted] - clear_sample));
      void'(check_steps(Restarted, clear_sample, watch.count(Restarted), ResetFineStep, "after the clear"));

      // MU_FINE above MU keeps the flag but not the lower step
      for (int c = 0; c < 2; c++) mark[c] = watch.count(c);
      write_check(RegFineStep, FineAboveMu);
      wait_frames(2);
      for (int c = 0; c < 2; c++) begin
        void'(check_steps(c, 1, mark[c], ResetFineStep, "before MU_FINE above MU"));
        mark[c] = watch.count(c);
      end
      run_frames(200, "MU_FINE above MU");
      frame_end(2);
      for (int c = 0; c < 2; c++) begin
        read(channel_reg(c, `MH_REG_CH_STATE), state);
        fine_count = 0;
        for (int n = mark[c]; n < watch.count(c); n++) fine_count += watch.samples[c][n].fine;
        check(check_steps(c, mark[c], watch.count(c), FineAboveMu, "MU_FINE above MU") == 0,
              $sformatf("channel %0d: a step other than MU with MU_FINE above MU", c));
        check(fine_count > 0, $sformatf("channel %0d: fine flag never set with MU_FINE above MU", c));
        note($sformatf("channel %0d with MU_FINE above MU: CH_STATE %s, %0d of %0d samples with the fine flag, all at MU",
                       c, mh_tb_hex(state), fine_count, watch.count(c) - mark[c]));
      end
      write_check(RegFineStep, ResetFineStep);
      wait_fine(32'h03, 1'b1, "fine step back", waited);
      wait_frames(2);

      // Jump the echo path of the wideband channel, whose EPC restarts the flag behind the
      // raised step
      for (int c = 0; c < 2; c++) mark[c] = watch.count(c);
      plant = plant_of(Restarted);
      if (plant == null) return;
      plant.jump_path(32'(seed) * 7 + 41);
      jump_sample = watch.count(Restarted);
      epc_sample = -1;
      waited = 0;
      while (epc_sample < 0 && waited < limit) begin
        wait_frames(1);
        waited++;
        for (int n = jump_sample; epc_sample < 0 && n < watch.count(Restarted); n++) begin
          if (watch.samples[Restarted][n].epc) epc_sample = n;
        end
      end
      if (epc_sample < 0) begin
        fail($sformatf("channel %0d: no echo-path change declared after the jump", Restarted));
        return;
      end
      wait_frames(1);
      frame_end(1);
      read(channel_reg(Restarted, `MH_REG_CH_STATE), state);
      note($sformatf("channel %0d: EPC %.1f ms after the jump, CH_STATE %s", Restarted,
                     ms_of(Restarted, epc_sample - jump_sample), mh_tb_hex(state)));
      check(state[`MH_STATE_EPC] && !state[StateFine], $sformatf(
            "channel %0d: CH_STATE %s after the echo-path change, expected EPC without FINE",
            Restarted, mh_tb_hex(state)));
      check(!watch.samples[Restarted][epc_sample].fine && watch.samples[Restarted][epc_sample].raised,
            $sformatf("channel %0d: the echo-path change left the fine flag or raised no step", Restarted));
      check(watch.samples[Restarted][epc_sample+1].mu_eff == ResetMuEpc, $sformatf(
            "channel %0d: step 0x%04h after the echo-path change", Restarted,
            watch.samples[Restarted][epc_sample+1].mu_eff));
      wait_fine(32'(1 << Restarted), 1'b1, "reconverging after the jump", waited);
      on_sample[Restarted] = first_fine(Restarted, epc_sample, 1'b1);
      note($sformatf("channel %0d: fine flag %.1f ms after the echo-path change", Restarted,
                     ms_of(Restarted, on_sample[Restarted] - epc_sample)));
      check(on_sample[Restarted] - epc_sample >= 1024, $sformatf(
            "channel %0d: fine flag %0d samples after the echo-path change, sooner than TIME",
            Restarted, on_sample[Restarted] - epc_sample));
      for (int c = 0; c < 2; c++) begin
        void'(check_steps(c, mark[c], watch.count(c), ResetFineStep, "after the jump"));
        note($sformatf("channel %0d: ERLE %.1f dB over the last 100 ms", c, last_erle(c, 10)));
        check(last_erle(c, 10) >= Reconverged, $sformatf("channel %0d did not converge", c));
      end

      // A TIME of 16 samples brings the fine flag back while the raised step still runs
      write_check(RegFineStep, FineShortTime);
      wait_frames(2);
      for (int c = 0; c < 2; c++) mark[c] = watch.count(c);
      plant.jump_path(32'(seed) * 7 + 59);
      both_read = 1'b0;
      waited = 0;
      while (!both_read && waited < limit) begin
        wait_frames(1);
        waited++;
        frame_end(1);
        read(channel_reg(Restarted, `MH_REG_CH_STATE), state);
        both_read = state[`MH_STATE_EPC] && state[StateFine];
      end
      check(both_read, $sformatf(
            "channel %0d: CH_STATE never read EPC and FINE together with TIME 16 after a jump",
            Restarted));
      both_sample = -1;
      for (int n = mark[Restarted]; both_sample < 0 && n + 1 < watch.count(Restarted); n++) begin
        if (watch.samples[Restarted][n].raised && watch.samples[Restarted][n].fine) both_sample = n;
      end
      if (both_sample >= 0) begin
        note($sformatf("channel %0d: EPC and FINE read together %0d ms after the second jump, step 0x%04h after the first sample with both",
                       Restarted, waited / 8, watch.samples[Restarted][both_sample+1].mu_eff));
        check(watch.samples[Restarted][both_sample+1].mu_eff == ResetMuEpc, $sformatf(
              "channel %0d: step 0x%04h with both flags set, the raised step must win", Restarted,
              watch.samples[Restarted][both_sample+1].mu_eff));
      end
      for (int c = 0; c < 2; c++) begin
        void'(check_steps(c, mark[c], watch.count(c), FineShortTime, "with TIME 16"));
      end
      write_check(RegFineStep, ResetFineStep);
      check_quiet("end");
    endtask
  endclass

  // Fine flag raised by a FINE_STEP or DTD_NCC write on a channel whose records do not track
  class mh_tb_test_dtd_fine_config extends mh_tb_det_test;
    localparam int Watched = 0;
    localparam bit [31:0] NccTrack2 = 32'h0626_C000;
    localparam bit [31:0] NccTrack6 = 32'h0666_C000;
    localparam bit [31:0] NccReset = 32'h0696_C000;
    localparam bit [31:0] FineTime1000 = 32'h03E8_1800;
    localparam bit [31:0] FineTime1 = 32'h0001_1800;
    localparam bit [31:0] FineTime0 = 32'h0000_1800;
    localparam bit [31:0] FineReset = 32'h0400_1800;
    localparam bit [31:0] FloorReset = 32'h0000_2000;
    localparam bit [31:0] FloorNever = 32'hFFFF_FFFF;
    localparam int HeldFrames = 2;
    localparam real NoiseDb = 30.0;
    int limit;

    function new();
      super.new("dtd_fine_config");
    endfunction

    virtual function void configure();
      super.configure();
      limit = plusarg_int("LIMIT", 400);
      frames = 2 * limit + 4 * HeldFrames + 20;
      period_for(1);
      set_watchdog(frames);
    endfunction

    // Run one frame and read CH_STATE at its end, where the read is held to the model
    task next_frame(output bit [31:0] state);
      wait_frames(1);
      frame_end(1);
      read(channel_reg(Watched, `MH_REG_CH_STATE), state);
    endtask

    function string detector_state();
      mh_ref_det_pkg::mh_ref_dtd dtd;
      dtd = env.frame.channel_model[Watched].dtd;
      return $sformatf("settle %0d, flat %0d, fine %0d", dtd.settle, dtd.flat, dtd.fine_step());
    endfunction

    // Train from the sample `first` on until the model reaches both counts, and return whether
    // it did within the limit
    task train(int first, int settle, int flat, string label, output bit reached);
      mh_ref_det_pkg::mh_ref_dtd dtd;
      bit [31:0] state;
      bit cleared;
      int waited;
      dtd = env.frame.channel_model[Watched].dtd;
      reached = 1'b0;
      cleared = 1'b0;
      waited = 0;
      while (!reached && waited < limit) begin
        next_frame(state);
        waited++;
        for (int n = first; !cleared && n < watch.count(Watched); n++) begin
          cleared = watch.samples[Watched][n].mode == ModeClear;
        end
        reached = cleared && dtd.settle >= settle && dtd.flat >= flat;
      end
      note($sformatf("%s: %0d frames, %s", label, waited, detector_state()));
      check(reached, $sformatf("%s: settle %0d and flat %0d not reached within %0d frames", label,
                               settle, flat, limit));
      check(!dtd.fine_step(), $sformatf("%s: fine flag already set", label));
    endtask

    // Raise FAR_FLOOR above every energy, so that the channel's records stop tracking
    task stop_tracking(string label);
      mh_ref_det_pkg::mh_ref_dtd dtd;
      bit [31:0] state;
      int unsigned settle;
      int unsigned flat;
      int first;
      dtd = env.frame.channel_model[Watched].dtd;
      settle = dtd.settle;
      flat = dtd.flat;
      first = watch.count(Watched);
      write_check(`MH_REG_FAR_FLOOR, FloorNever);
      for (int f = 0; f <= HeldFrames; f++) next_frame(state);
      for (int n = first; n < watch.count(Watched); n++) begin
        check(!watch.samples[Watched][n].far_active && !watch.samples[Watched][n].fine,
              $sformatf("%s: sample %0d far-end active or fine", label, n));
      end
      check(dtd.settle == settle && dtd.flat == flat, $sformatf(
            "%s: %s after the far end went inactive, expected settle %0d, flat %0d", label,
            detector_state(), settle, flat));
      check(!state[StateFine], $sformatf("%s: CH_STATE %s with FINE set", label, mh_tb_hex(state)));
    endtask

    // Write one register and expect the fine flag on the first record that uses it
    task raise(bit [11:0] addr, bit [31:0] value, string label);
      bit [31:0] state;
      int first;
      first = watch.count(Watched);
      write_check(addr, value);
      next_frame(state);
      if (first >= watch.count(Watched) || first < 1) begin
        fail($sformatf("%s: no record after the write", label));
        return;
      end
      note($sformatf("%s: sample %0d, %s", label, first, detector_state()));
      check(watch.samples[Watched][first].mode == ModeHold, $sformatf(
            "%s: sample %0d has mode %0d, expected HOLD", label, first,
            watch.samples[Watched][first].mode));
      check(!watch.samples[Watched][first-1].fine && watch.samples[Watched][first].fine,
            $sformatf("%s: the model does not raise the fine flag on sample %0d", label, first));
      next_frame(state);
      check(state[StateFine], $sformatf("%s: CH_STATE %s, expected FINE", label,
                                        mh_tb_hex(state)));
    endtask

    // Count the adapting records of the model from the sample `first` on
    function int adapting_since(int first);
      int total;
      total = 0;
      for (int n = first; n < watch.count(Watched); n++) begin
        total += watch.samples[Watched][n].mode == ModeAdapt;
      end
      return total;
    endfunction

    virtual task run();
      bit reached;
      int first;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Keep the echo 20 dB down, so that no Geigel hit starts a hangover that stalls the
      // training
      enable = 32'h01;
      wideband = 32'h00;
      use_plant(Watched, FarWhite, -15.0, 20.0, 1.0, 1'b0, NoiseDb);
      write_check(`MH_REG_DTD_NCC, NccTrack2);
      write_check(RegFineStep, FineTime1000);
      start(0);

      // Lower TIME from 1000 to 1 while the channel does not track
      train(0, 4, 6, "TRACK 2, TIME 1000", reached);
      if (!reached) return;
      note($sformatf("TRACK 2, TIME 1000: %0d adapting records since enable", adapting_since(0)));
      stop_tracking("TIME lowered");
      raise(RegFineStep, FineTime1, "TIME lowered to 1");

      // Clear the channel and let it track again with TRACK 6 and TIME 0
      wait_frames(1);
      first = watch.count(Watched);
      write_check(`MH_REG_FAR_FLOOR, FloorReset);
      write_check(`MH_REG_DTD_NCC, NccTrack6);
      write_check(RegFineStep, FineTime0);
      write(`MH_REG_CH_CLEAR, 32'(1 << Watched));
      train(first, 10, 0, "TRACK 6, TIME 0", reached);
      if (!reached) return;
      check(env.frame.channel_model[Watched].dtd.settle == 10, $sformatf(
            "TRACK 6, TIME 0: %s, expected settle 10", detector_state()));
      note($sformatf("TRACK 6, TIME 0: %0d adapting records since the clear",
                     adapting_since(first)));

      // Lower TRACK from 6 to 2 while the channel does not track
      stop_tracking("TRACK lowered");
      raise(`MH_REG_DTD_NCC, NccTrack2, "TRACK lowered to 2");

      // Restore the reset settings
      write_check(`MH_REG_FAR_FLOOR, FloorReset);
      write_check(`MH_REG_DTD_NCC, NccReset);
      write_check(RegFineStep, FineReset);
      wait_frames(2);
      check_quiet("end");
    endtask
  endclass

  // One tone scenario of a channel
  typedef struct {
    int path;
    real hz;
    real dbfs;
    real reversal_ms;
    real duration_ms;
    bit answer;
    bit reversal;
  } mh_tb_tone_case_t;

  virtual class mh_tb_tone_test extends mh_tb_det_test;
    // Keep a tone without reversals on through the last block in which a first reversal can
    // count, REV_MAX blocks after the first tone block, and two blocks more
    localparam real WatchedToneMs = 10.0 + RevMaxMs + BlockMarginMs;

    mh_tb_tone_case_t cases[MaxChannels];
    bit [31:0] masked;
    int tone_start[MaxChannels];
    int tone_end[MaxChannels];

    function new(string name);
      super.new(name);
    endfunction

    function void tone_case(int channel, int path, real hz, real dbfs, real reversal_ms,
                            real duration_ms, bit answer, bit reversal);
      cases[channel] = '{path, hz, dbfs, reversal_ms, duration_ms, answer, reversal};
      enable[channel] = 1'b1;
      masked[channel] = 1'b0;
    endfunction

    // Wait until the tones will start at this sample of a 10 ms block of channel 0, which
    // must be narrowband, so that every reversal falls at the same place in its block
    task align_blocks(int phase);
      while ((watch.count(0) + 1) % 80 != phase) wait_frames(1);
    endtask

    // Far end silent, tones on their paths from the next sample
    task start_tones();
      mh_plant_channel plant;
      for (int c = 0; c < env.num_channels; c++) begin
        if (!enable[c]) continue;
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_far_kind(FarSilence);
        plant.start_tone(cases[c].path, cases[c].hz, cases[c].dbfs, cases[c].reversal_ms,
                         cases[c].duration_ms);
        tone_start[c] = watch.count(c) + (wideband[c] ? 2 : 1);
        tone_end[c] = tone_start[c] + samples_of(c, cases[c].duration_ms);
        note($sformatf(
             "channel %0d (%s): %.0f Hz at %.1f dBm0 on %s for %.0f ms, reversals %s",
             c, wideband[c] ? "wideband" : "narrowband", cases[c].hz, cases[c].dbfs + 3.14,
             (cases[c].path == ToneRin) ? "Rin" : "Sin", cases[c].duration_ms,
             (cases[c].reversal_ms > 0.0) ? $sformatf("every %.0f ms", cases[c].reversal_ms) : "none"));
      end
    endtask

    // The flags the tone should raise, when, and the pass disable that follows
    function void judge(int channel);
      int answer_at;
      int reversal_at;
      int first_reversal;
      int disabled_run;
      int wrong_sout;
      int unexpected;
      answer_at = watch.first_set(channel, tone_start[channel], 1'b0);
      reversal_at = watch.first_set(channel, tone_start[channel], 1'b1);
      first_reversal = tone_start[channel] + samples_of(channel, cases[channel].reversal_ms);
      note($sformatf("channel %0d: ANSWER at %.1f ms, REVERSAL at %.1f ms after the tone start",
                     channel, (answer_at < 0) ? -1.0 : ms_of(channel, answer_at - tone_start[channel]),
                     (reversal_at < 0) ? -1.0 : ms_of(channel, reversal_at - tone_start[channel])));
      check((answer_at >= 0) == cases[channel].answer, $sformatf(
            "channel %0d: ANSWER %s, expected %s", channel, (answer_at >= 0) ? "set" : "never set",
            cases[channel].answer ? "set" : "never set"));
      check((reversal_at >= 0) == cases[channel].reversal, $sformatf(
            "channel %0d: REVERSAL %s, expected %s", channel,
            (reversal_at >= 0) ? "set" : "never set", cases[channel].reversal ? "set" : "never set"));
      if (answer_at >= 0 && cases[channel].answer) begin
        check(ms_of(channel, answer_at - tone_start[channel]) <= AnswerLimitMs, $sformatf(
              "channel %0d: ANSWER %.1f ms after the tone start", channel,
              ms_of(channel, answer_at - tone_start[channel])));
      end
      if (reversal_at >= 0 && cases[channel].reversal) begin
        check(reversal_at >= first_reversal &&
              ms_of(channel, reversal_at - first_reversal) <= ReversalLimitMs,
              $sformatf("channel %0d: REVERSAL %.1f ms after the first reversal", channel,
                        ms_of(channel, reversal_at - first_reversal)));
      end

      // Disabled passes follow REVERSAL, and Sout is Sin once the crossfade is over
      disabled_run = 0;
      wrong_sout = 0;
      unexpected = 0;
      for (int n = tone_start[channel]; n < watch.count(channel); n++) begin
        if (watch.samples[channel][n].disabled != watch.samples[channel][n-1].reversal) unexpected++;
        disabled_run = watch.samples[channel][n].disabled ? disabled_run + 1 : 0;
        if (disabled_run > FadeSamples && watch.samples[channel][n].sout != watch.samples[channel][n].d)
        begin
          wrong_sout++;
        end
      end
      if (masked[channel]) unexpected = 0;
      check(unexpected == 0, $sformatf(
            "channel %0d: %0d passes whose disable does not follow REVERSAL", channel, unexpected));
      check(wrong_sout == 0, $sformatf(
            "channel %0d: %0d disabled samples with Sout not equal to Sin", channel, wrong_sout));
    endfunction

    // Release by the record that closes the 25th to 27th block after the end of the tone
    function void judge_release(int channel);
      int last;
      real delay;
      last = -1;
      for (int n = tone_start[channel]; n < watch.count(channel); n++) begin
        if (watch.samples[channel][n].answer || watch.samples[channel][n].reversal) last = n;
      end
      if (last < 0) return;
      delay = ms_of(channel, last + 1 - tone_end[channel]);
      note($sformatf("channel %0d: released %.1f ms after the end of the tone", channel, delay));
      check(last + 1 < watch.count(channel), $sformatf("channel %0d was never released", channel));
      check(delay >= 250.0 - ms_of(channel, 1) - 0.01 && delay <= ReleaseLimitMs, $sformatf(
            "channel %0d: release %.1f ms after the tone, expected 25 to 27 quiet blocks", channel,
            delay));
    endfunction

    task read_tones();
      bit [31:0] value;
      for (int c = 0; c < env.num_channels; c++) begin
        if (enable[c]) read(channel_reg(c, `MH_REG_CH_TONE), value);
      end
    endtask
  endclass

  // Answer tone with and without reversals on Rin and Sin, narrowband and wideband, on and off
  // frequency
  class mh_tb_test_tone_detect extends mh_tb_tone_test;
    localparam int ToneMs = int'(WatchedToneMs);

    // Offsets inside the tolerance of the consecutive-block test (25 Hz) and of the bridged
    // test (12.5 Hz)
    localparam real ConsecutiveOffsetHz = 20.0;
    localparam real BridgedOffsetHz = 10.0;

    // The tones start in the middle of a block, so a reversal 445 ms in falls on a block edge
    // and is seen between neighbouring blocks
    localparam real EdgeReversalMs = 445.0;

    function new();
      super.new("tone_detect");
    endfunction

    virtual function void configure();
      super.configure();
      frames = frames_of(plusarg_int("TONE_MS", ToneMs) + ReleaseLimitMs + 50.0) + 180;
      period_for(6);
      set_watchdog(frames);
    endfunction

    virtual task run();
      bit [31:0] value;
      int tone_ms;
      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      tone_ms = plusarg_int("TONE_MS", ToneMs);
      enable = 0;
      wideband = 32'h0C;
      tone_case(0, ToneRin, AnswerHz + ConsecutiveOffsetHz, AnswerLevelDbfs, EdgeReversalMs,
                tone_ms, 1'b1, 1'b1);
      tone_case(1, ToneRin, AnswerHz + BridgedOffsetHz, AnswerLevelDbfs, ReversalMs, tone_ms, 1'b1,
                1'b1);
      tone_case(2, ToneSin, AnswerHz - ConsecutiveOffsetHz, AnswerLevelDbfs, 0.0, tone_ms, 1'b1,
                1'b0);
      tone_case(3, ToneSin, AnswerHz, AnswerLevelDbfs, ReversalMs, tone_ms, 1'b1, 1'b1);
      for (int c = 0; c < 4; c++) plant_channel(c, FarWhite, 10.0, 1.0, -100.0);
      start(enable);
      run_frames(100, "far end before the tone");
      align_blocks(40);
      start_tones();

      for (int f = 1; f <= frames_of(tone_ms + ReleaseLimitMs + BlockMarginMs); f++) begin
        wait_frames(1);
        if (f % 80 == 0) read_tones();
        if (f % 400 == 0) note($sformatf("tone, %0d ms", f / 8));
      end
      check_quiet("end");
      for (int c = 0; c < 4; c++) begin
        judge(c);
        judge_release(c);
      end
      read(`MH_REG_IRQ_STATUS, value);
      check(value[`MH_IRQ_TONE_ANSWER] && value[`MH_IRQ_TONE_REVERSAL], $sformatf(
            "IRQ_STATUS %s, expected TONE_ANSWER and TONE_REVERSAL", mh_tb_hex(value)));
    endtask
  endclass

  // Tones off frequency, too short, too weak or with reversals outside the window
  class mh_tb_test_tone_reject extends mh_tb_tone_test;
    // Hold the tones until the reversal at 600 ms is past its detection time, and watch
    // 50 ms after they end
    localparam real ToneMs = 600.0 + ReversalLimitMs + BlockMarginMs;
    localparam real TailMs = 50.0;

    function new();
      super.new("tone_reject");
    endfunction

    virtual function void configure();
      super.configure();
      frames = frames_of(ToneMs + TailMs + 50.0) + 100;
      period_for(7);
      set_watchdog(frames);
    endfunction

    virtual task run();
      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      enable = 0;
      wideband = 32'h20;
      tone_case(0, ToneRin, 2250.0, AnswerLevelDbfs, 0.0, ToneMs, 1'b0, 1'b0);
      tone_case(1, ToneSin, AnswerHz, -43.14, 0.0, ToneMs, 1'b0, 1'b0);
      tone_case(2, ToneRin, AnswerHz, AnswerLevelDbfs, 0.0, 25.0, 1'b0, 1'b0);
      tone_case(3, ToneRin, AnswerHz, AnswerLevelDbfs, 300.0, ToneMs, 1'b1, 1'b0);
      tone_case(4, ToneSin, AnswerHz, AnswerLevelDbfs, 600.0, ToneMs, 1'b1, 1'b0);
      tone_case(5, ToneRin, 1950.0, AnswerLevelDbfs, 0.0, ToneMs, 1'b0, 1'b0);
      for (int c = 0; c < 6; c++) plant_channel(c, FarWhite, 10.0, 1.0, -100.0);
      start(enable);
      run_frames(100, "far end before the tone");
      start_tones();
      for (int f = 1; f <= frames_of(ToneMs + TailMs); f++) begin
        wait_frames(1);
        if (f % 80 == 0) read_tones();
        if (f % 400 == 0) note($sformatf("tone, %0d ms", f / 8));
      end
      check_quiet("end");
      for (int c = 0; c < 6; c++) judge(c);
    endtask
  endclass

  // Release timing, CH_TONE_ENABLE cleared under a reversal, CH_CLEAR during the disable
  class mh_tb_test_tone_release extends mh_tb_tone_test;
    localparam int Cleared = 0;
    localparam int Unmasked = 3;

    // Read REVERSAL two blocks after its detection time
    localparam real ReadMs = ReversalMs + ReversalLimitMs + BlockMarginMs;
    localparam real ToneMs = WatchedToneMs;
    int converge;

    function new();
      super.new("tone_release");
    endfunction

    virtual function void configure();
      super.configure();
      converge = plusarg_int("CONVERGE", 1000);
      frames = converge + frames_of(ToneMs + ReleaseLimitMs + BlockMarginMs) + 800 + 880;
      period_for(6);
      set_watchdog(frames);
    endfunction

    virtual task run();
      mh_plant_channel plant;
      bit [31:0] state;
      bit [31:0] l1;
      bit [31:0] value;
      int clear_sample;
      int unmask_sample;
      int first_active;
      int reach;
      int window_mark;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      enable = 0;
      wideband = 32'h06;
      tone_case(Cleared, ToneSin, AnswerHz, AnswerLevelDbfs, ReversalMs, ToneMs, 1'b1, 1'b1);
      tone_case(1, ToneRin, AnswerHz, AnswerLevelDbfs, ReversalMs, ToneMs, 1'b1, 1'b1);
      tone_case(2, ToneRin, AnswerHz, AnswerLevelDbfs, 0.0, ToneMs, 1'b1, 1'b0);
      tone_case(Unmasked, ToneRin, AnswerHz, AnswerLevelDbfs, ReversalMs, ToneMs, 1'b1, 1'b1);
      for (int c = 0; c < 4; c++) plant_channel(c, FarWhite, 10.0, 1.0, -100.0);
      start(enable);
      run_frames(converge, "converging before the tone");
      check_quiet("converged");
      align_blocks(0);
      start_tones();
      run_frames(frames_of(ReadMs), "tone");
      check_quiet("after the first reversal");
      wait_frames(1);
      for (int c = 0; c < 4; c++) begin
        read(channel_reg(c, `MH_REG_CH_TONE), value);
        check(value[1] == cases[c].reversal, $sformatf(
              "channel %0d: CH_TONE %s %.0f ms after the first reversal", c, mh_tb_hex(value),
              ReadMs - ReversalMs));
      end

      // Clear channel 0 while disabled and take channel 3 out of the tone disabler
      clear_sample = watch.count(Cleared);
      unmask_sample = watch.count(Unmasked);
      write(`MH_REG_CH_CLEAR, 32'(1 << Cleared));
      write(`MH_REG_CH_TONE_ENABLE, enable & ~(32'h1 << Unmasked));
      masked[Unmasked] = 1'b1;
      wait_frames(2);
      read_channel(Cleared, state, l1);
      check(state[`MH_STATE_CLEAR_PENDING] && state[`MH_STATE_DISABLED] &&
            mode_of(state) == `MH_MODE_HOLD_ZERO && l1 == 0, $sformatf(
            "channel %0d after CH_CLEAR under the tone: CH_STATE %s CH_L1 %s", Cleared,
            mh_tb_hex(state), mh_tb_hex(l1)));
      read(channel_reg(Unmasked, `MH_REG_CH_STATE), state);
      read(channel_reg(Unmasked, `MH_REG_CH_TONE), value);
      check(!state[`MH_STATE_DISABLED] && value == 0, $sformatf(
            "channel %0d after CH_TONE_ENABLE cleared: CH_STATE %s CH_TONE %s", Unmasked,
            mh_tb_hex(state), mh_tb_hex(value)));
      check(watch.samples[Unmasked][unmask_sample].disabled == 0 &&
            watch.samples[Unmasked][unmask_sample].answer == 0 &&
            watch.samples[Unmasked][unmask_sample-1].disabled == 1, $sformatf(
            "channel %0d: the disable did not end at the strobe that cleared CH_TONE_ENABLE",
            Unmasked));

      // Let the tones end and the channels release, far end still silent
      run_frames(frames_of(ToneMs - ReadMs + ReleaseLimitMs + BlockMarginMs),
                 "tone end and release");
      check_quiet("released");
      read_channel(Cleared, state, l1);
      check(state[`MH_STATE_CLEAR_PENDING] && mode_of(state) == `MH_MODE_HOLD_ZERO &&
            !state[`MH_STATE_DISABLED], $sformatf(
            "channel %0d released under far-end silence: CH_STATE %s, expected HOLD_ZERO pending",
            Cleared, mh_tb_hex(state)));
      for (int c = 0; c < 3; c++) judge_release(c);
      for (int c = 0; c < 4; c++) judge(c);

      // The far end returns, and its first active pass performs the clear
      for (int c = 0; c < 3; c++) begin
        plant = plant_of(c);
        plant.set_far_kind(FarWhite);
      end

      // Stop once the cleared channel has reconverged, or after 100 ms
      window_mark = watch.windows(Cleared);
      for (int f = 1; f <= 800 && window_reaching(Cleared, window_mark, Reconverged) < 0; f++) begin
        wait_frames(1);
      end
      check_quiet("end");
      first_active = -1;
      for (int n = clear_sample; n < watch.count(Cleared); n++) begin
        if (watch.samples[Cleared][n].mode == ModeHoldZero) continue;
        first_active = n;
        break;
      end
      check(first_active > 0 && watch.samples[Cleared][first_active].mode == ModeClear, $sformatf(
            "channel %0d: first pass after the disable and the silence has mode %0d, expected CLEAR",
            Cleared, (first_active > 0) ? watch.samples[Cleared][first_active].mode : -1));
      check(watch.held_changes(Cleared, tone_start[Cleared], watch.count(Cleared)) == 0, $sformatf(
            "channel %0d: a held pass wrote coefficients", Cleared));
      reach = window_reaching(Cleared, window_mark, Reconverged);
      note($sformatf(
           "channel %0d: clear performed %.1f ms after the command, ERLE %.0f dB %0d ms after the far end returned",
           Cleared, ms_of(Cleared, first_active - clear_sample), Reconverged,
           (reach < 0) ? -1 : 10 * (reach - window_mark)));
      check(reach >= 0, $sformatf("channel %0d did not reconverge after the clear", Cleared));
    endtask
  endclass

  // Answer tone on Rin at exactly the level threshold, entering its blocks at eight phases
  class mh_tb_test_tone_threshold extends mh_tb_tone_test;
    localparam real ThresholdDbfs = AnswerLevelDbfs - 21.0;
    localparam int AnswerBit = 0;

    // Read ANSWER two blocks after its detection time, two blocks before the tone ends
    localparam real ReadMs = AnswerLimitMs + BlockMarginMs;
    localparam real ToneMs = ReadMs + BlockMarginMs;

    function new();
      super.new("tone_threshold");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 100 + 80 + 8 + frames_of(ToneMs + ReleaseLimitMs + BlockMarginMs) + 100;
      period_for(8);
      set_watchdog(frames);
    endfunction

    // Compare CH_TONE.ANSWER of every channel with the model
    task read_answers();
      bit [31:0] value;
      bit expected;
      for (int c = 0; c < 8; c++) begin
        read(channel_reg(c, `MH_REG_CH_TONE), value);
        expected = watch.samples[c][watch.count(c)-1].answer;
        check(value[AnswerBit] == expected, $sformatf(
              "channel %0d: CH_TONE.ANSWER reads %0d, the model has %0d", c, value[AnswerBit],
              expected));
      end
    endtask

    virtual task run();
      mh_plant_channel plant;
      int answered;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();
      enable = 0;
      wideband = 0;
      for (int c = 0; c < 8; c++) begin
        tone_case(c, ToneRin, AnswerHz, ThresholdDbfs, 0.0, ToneMs, 1'b0, 1'b0);
        plant_channel(c, FarWhite, 10.0, 1.0, -100.0);
      end
      start(enable);
      run_frames(100, "far end before the tone");

      // Start one channel per frame, so each block sees the tone from its own phase
      // The 80-sample period of 2100 Hz repeats in every block, so each channel gives the
      // same tone statistics block after block, and a rounding error in the Goertzel
      // recursion settles the threshold decision for the whole tone.
      align_blocks(36);
      for (int c = 0; c < 8; c++) begin
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_far_kind(FarSilence);
        plant.start_tone(cases[c].path, cases[c].hz, cases[c].dbfs, 0.0, cases[c].duration_ms);
        tone_start[c] = watch.count(c) + 1;
        wait_frames(1);
      end
      note($sformatf("2100 Hz at %.2f dBm0 on Rin of channels 0 to 7 for %.0f ms",
                     ThresholdDbfs + 3.14, ToneMs));

      // Read ANSWER of every channel inside the tone, and again once every channel must have
      // been released
      run_frames(frames_of(ReadMs), "tone at the threshold");
      read_answers();
      run_frames(frames_of(ToneMs - ReadMs + ReleaseLimitMs + BlockMarginMs), "tone ended");
      check_quiet("end");
      read_answers();

      // Report the model's decisions, which the scoreboard held the design to
      answered = 0;
      for (int c = 0; c < 8; c++) begin
        if (watch.first_set(c, tone_start[c], 1'b0) >= 0) answered++;
        note($sformatf("channel %0d: ANSWER %s", c,
                       (watch.first_set(c, tone_start[c], 1'b0) >= 0) ? "set" : "never set"));
        check(watch.first_set(c, tone_start[c], 1'b1) < 0, $sformatf(
              "channel %0d: REVERSAL without a reversal", c));
        // Check only that the tone is released, because at this level a tone block may
        // not count as a signal, which starts TONE_RELEASE before the tone ends.
        check(!watch.samples[c][watch.count(c)-1].answer, $sformatf(
              "channel %0d: ANSWER still set %.0f ms after the tone", c,
              ReleaseLimitMs + BlockMarginMs));
      end
      note($sformatf("%0d of 8 channels raised ANSWER at the threshold", answered));
    endtask
  endclass

  // Sample pairs repeated from two lists, one pair per sample
  class mh_tb_pattern_source extends mh_tb_data_source;
    shortint rin[$];
    shortint sin[$];
    int index;

    function new();
      rin = '{16'sd0};
      sin = '{16'sd0};
      index = 0;
    endfunction

    function void set(shortint rin_values[$], shortint sin_values[$]);
      rin = rin_values;
      sin = sin_values;
    endfunction

    virtual function void next(output shortint rin_sample, output shortint sin_sample,
                               output real echo, output real noise);
      rin_sample = rin[index%rin.size()];
      sin_sample = sin[index%sin.size()];
      echo = 0.0;
      noise = 0.0;
      index++;
    endfunction
  endclass

  // Lengths of the runs of ones after the first one, with "+" for a run still open at the end
  function automatic string mh_tb_runs(bit values[$], bit ones, output int open_length);
    string text;
    int run;
    bit started;
    text = "";
    run = 0;
    started = 1'b0;
    open_length = 0;
    foreach (values[i]) begin
      if (values[i] == ones && (ones || started)) begin
        run++;
      end else if (run > 0) begin
        text = {text, (text == "") ? "" : " ", $sformatf("%0d", run)};
        run = 0;
      end
      if (values[i]) started = 1'b1;
    end
    if (run > 0) begin
      text = {text, (text == "") ? "" : " ", "+"};
      open_length = run;
    end
    return text;
  endfunction

  // Geigel test, hangover and far-end floor at their exact boundaries
  class mh_tb_test_dtd_boundary extends mh_tb_det_test;
    localparam int Level = 20000;
    localparam int Samples = 720;
    localparam int Watched = 6;
    localparam int Switched = 5;
    localparam int WideFrom = 200;
    localparam int WideUntil = 300;
    localparam int PhaseStart[3] = '{300, 400, 500};
    localparam int PhaseHangover[3] = '{0, 1, 65535};
    localparam int OpenRun = 150;

    mh_tb_pattern_source pattern[Watched];
    bit double_talk[Watched][$];
    bit far_active[Watched][$];

    function new();
      super.new("dtd_boundary");
    endfunction

    virtual function void configure();
      super.configure();
      frames = Samples + 16;
      period_for(8);
      set_watchdog(frames);
    endfunction

    // Far end of one level with near-end hits at the given samples
    function void drive_channel(int channel, int far, int events[$], int values[$]);
      shortint x[$];
      shortint d[$];
      for (int n = 0; n < Samples + 40; n++) begin
        x.push_back(shortint'(far));
        d.push_back(16'sd0);
      end
      foreach (events[i]) d[events[i]] = shortint'(values[i]);
      if (channel == 2) x[200] = -16'sd32768;
      if (channel == 3) begin
        for (int n = 260; n < 290; n++) x[n] = 16'sd0;
        for (int n = 600; n < 630; n++) x[n] = 16'sd0;
      end
      pattern[channel] = new();
      pattern[channel].set(x, d);
      env.traffic.source[channel] = pattern[channel];
    endfunction

    task read_states();
      bit [31:0] state;
      for (int c = 0; c < Watched; c++) begin
        read(channel_reg(c, `MH_REG_CH_STATE), state);
        double_talk[c].push_back(state[`MH_STATE_DOUBLE_TALK]);
        far_active[c].push_back(state[`MH_STATE_FAR_ACTIVE]);
      end
    endtask

    // Compare the runs of the reads with the runs that the stimulus must give
    function void judge(int channel, string talk_runs, string quiet_runs);
      string seen;
      int open_length;
      seen = mh_tb_runs(double_talk[channel], 1'b1, open_length);
      note($sformatf("channel %0d: double-talk runs '%s', expected '%s'", channel, seen, talk_runs));
      check(seen == talk_runs, $sformatf("channel %0d: double-talk runs '%s', expected '%s'",
                                         channel, seen, talk_runs));
      if (open_length > 0) begin
        check(open_length >= OpenRun, $sformatf(
              "channel %0d: open double-talk run of %0d reads, expected at least %0d", channel,
              open_length, OpenRun));
      end
      seen = mh_tb_runs(far_active[channel], 1'b0, open_length);
      note($sformatf("channel %0d: far-end inactive runs '%s', expected '%s'", channel, seen,
                     quiet_runs));
      check(seen == quiet_runs, $sformatf("channel %0d: far-end inactive runs '%s', expected '%s'",
                                          channel, seen, quiet_runs));
    endfunction

    virtual task run();
      int phase;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Zero step, so y = 0 and the detector sees the Geigel test and hangover alone
      write_check(`MH_REG_MU, 32'h0);
      write_check(`MH_REG_DTD_NCC, 32'h0000_C000);
      write_check(`MH_REG_DTD_GEIGEL, 32'h0003_4000);
      write_check(`MH_REG_FAR_FLOOR, 32'(Level * Level));

      // Hits at the threshold |d| = M/2, one below it and at full scale
      drive_channel(0, Level,
              '{110, 120, 130, 133, 140, 144, 150, 160, 170, 320, 322, 323, 330, 420, 430, 432,
                440, 441, 510},
              '{10000, 9999, -10000, 10000, 10000, 10000, 32767, -32768, -9999, 10000, 10000,
                -10000, 9999, 10000, 10000, 10000, 10000, 10000, 10000});
      drive_channel(1, -32768, '{110, 120, 130, 140, 150, 160, 510},
              '{16383, 16384, -16384, -32768, 32767, -16383, -32768});

      // Full-scale far-end sample at 200, which is in M for L samples
      drive_channel(2, Level, '{205, 226, 231, 232}, '{16384, 16383, 16383, 10000});

      // Far end silent for 30 samples twice, which ends every hangover
      drive_channel(3, Level, '{250, 259, 262, 300, 321, 510}, '{10000, 10000, 32767, 32767, 10000, 10000});

      // Far end one step below the floor
      drive_channel(4, Level - 1, '{110, 510}, '{32767, 32767});
      drive_channel(5, Level, '{0}, '{0});

      enable = 32'h3F;
      wideband = 0;
      start(0);

      phase = 0;
      for (int f = 0; f < frames; f++) begin
        wait_frames(1);
        read_states();

        // Change HANGOVER in quiet stretches
        if (phase < 3 && pattern[0].index >= PhaseStart[phase] - 3) begin
          write_check(`MH_REG_DTD_GEIGEL, (32'(PhaseHangover[phase]) << 16) | 32'h4000);
          note($sformatf("HANGOVER %0d from sample %0d", PhaseHangover[phase], pattern[0].index));
          phase++;
        end

        // Switch channel 5 to wideband and back, with the beats one frame ahead
        if (f == WideFrom || f == WideUntil) begin
          wideband[Switched] = (f == WideFrom);
          env.traffic.send_wideband[Switched] = wideband[Switched];
          wait_frames(1);
          read_states();
          f++;
          write_check(`MH_REG_CH_WIDEBAND, wideband);
          note($sformatf("channel %0d %s from the next strobe", Switched,
                         wideband[Switched] ? "wideband" : "narrowband"));
        end
      end

      check_quiet("end");
      judge(0, "4 7 8 4 4 1 2 2 4 3 +", "");
      judge(1, "4 4 4 4 +", "");
      judge(2, "4 4", "");
      judge(3, "4 1 1 90", "61 61");
      judge(4, "", "");
      judge(5, "", "31 31");
      foreach (far_active[4][i]) begin
        check(!far_active[4][i], "channel 4: far end active one step below the floor");
      end

      // E >> lg of a full window
      expect_reg(channel_reg(0, `MH_REG_CH_POWER), 32'(Level * Level), "channel 0 CH_POWER");
      expect_reg(channel_reg(1, `MH_REG_CH_POWER), 32'h4000_0000, "channel 1 CH_POWER");
      expect_reg(`MH_REG_EPC_COUNT, 0, "EPC_COUNT");
      expect_reg(`MH_REG_DIVERGE_COUNT, 0, "DIVERGE_COUNT");
    endtask
  endclass

  // Goertzel thresholds, phase flip and tone timing at their exact boundaries
  class mh_tb_test_tone_boundary extends mh_tb_det_test;
    localparam int Channels = 8;
    localparam int Answer = `MH_TONE_STATE_ANSWER;
    localparam int Reversal = `MH_TONE_STATE_REVERSAL;

    mh_tb_pattern_source pattern[Channels];
    bit [7:0] answer_seen;
    bit [7:0] reversal_seen;
    bit [7:0] answer_last;

    function new();
      super.new("tone_boundary");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 90 + 60 + 200 + 150 + 4 * 5;
      period_for(10);
      set_watchdog(frames);
    endfunction

    function void use_pattern(int channel, bit on_sin, int a, int b, int c, int d);
      shortint values[$];
      shortint zeros[$];
      values = '{shortint'(a), shortint'(b), shortint'(c), shortint'(d)};
      zeros = '{16'sd0};
      if (on_sin) pattern[channel].set(zeros, values);
      else pattern[channel].set(values, zeros);
    endfunction

    task read_tones();
      bit [31:0] value;
      for (int c = 0; c < Channels; c++) begin
        read(channel_reg(c, `MH_REG_CH_TONE), value);
        answer_seen[c] |= value[Answer];
        reversal_seen[c] |= value[Reversal];
        answer_last[c] = value[Answer];
      end
    endtask

    // Run one setting from fresh tone channels and compare what CH_TONE showed
    task phase(string label, bit [31:0] block, bit [31:0] level, bit [31:0] timing,
               bit [31:0] release_blocks, bit [7:0] tones, int length, bit floor_case,
               bit [7:0] answer, bit [7:0] reversal, bit [7:0] answer_end);
      write(`MH_REG_CH_TONE_ENABLE, 0);
      write_check(`MH_REG_TONE_BLOCK, block);
      write_check(`MH_REG_TONE_LEVEL, level);
      write_check(`MH_REG_TONE_TIMING, timing);
      write_check(`MH_REG_TONE_RELEASE, release_blocks);
      wait_frames(3);
      write_check(`MH_REG_CH_TONE_ENABLE, 32'(tones));
      answer_seen = 0;
      reversal_seen = 0;
      answer_last = 0;
      for (int f = 0; f < length; f++) begin
        wait_frames(1);
        read_tones();

        // End the tone on channel 4, or on channels 4 and 5 with E at the signal floor and below
        if (f == 40) begin
          if (floor_case) begin
            use_pattern(4, 1'b0, 512, 512, 0, 0);
            use_pattern(5, 1'b0, 511, 512, 0, 0);
          end else begin
            use_pattern(4, 1'b0, 0, 0, 0, 0);
          end
        end
      end
      note($sformatf("%s: ANSWER seen %02h, REVERSAL seen %02h, ANSWER at the end %02h", label,
                     answer_seen, reversal_seen, answer_last));
      check(answer_seen == answer, $sformatf("%s: ANSWER seen on %02h, expected %02h", label,
                                             answer_seen, answer));
      check(reversal_seen == reversal, $sformatf("%s: REVERSAL seen on %02h, expected %02h", label,
                                                 reversal_seen, reversal));
      check(answer_last == answer_end, $sformatf("%s: ANSWER at the end on %02h, expected %02h",
                                                 label, answer_last, answer_end));
    endtask

    virtual task run();
      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Narrowband filters at fs/4 with 4-sample blocks and a flip per block, wideband ones near
      // DC with 128-sample blocks and a rotation of 90 degrees
      write_check(`MH_REG_TONE_COEF, 32'h7FFF_0000);
      write_check(`MH_REG_TONE_SINE, 32'h4000_4000);
      write_check(`MH_REG_TONE_ROT_NB, 32'h7FFF_FFFF);
      write_check(`MH_REG_TONE_ROT_WB, 32'h7FFF_0000);
      for (int c = 0; c < Channels; c++) begin
        pattern[c] = new();
        env.traffic.source[c] = pattern[c];
      end

      // A full-scale DC block saturates both states at a rail
      pattern[6].set('{-16'sd32768}, '{16'sd0});
      pattern[7].set('{16'sd0}, '{16'sd32767});
      use_pattern(0, 1'b0, 1024, 0, 0, 0);
      use_pattern(1, 1'b0, 1023, 0, 0, 0);
      use_pattern(2, 1'b1, 2048, 0, 1, 0);
      use_pattern(3, 1'b1, 2048, 0, -1, 0);
      use_pattern(4, 1'b0, 2048, 0, 0, 0);
      use_pattern(5, 1'b0, 2048, 0, 0, 0);

      enable = 32'hFF;
      wideband = 32'hC0;
      start(0);
      wait_frames(2);

      // G and 8G at ABS and REL exactly on channel 0, E at the signal floor on channel 4
      phase("ABS 8192, REL 0x8000, MIN_BLOCKS 0, reversal window 1 to 1", 32'h8004, 32'h8000_2000,
            32'h0001_0100, 32'd3, 8'h3F, 90, 1'b1, 8'h39, 8'h39, 8'h19);

      // One unit above ABS and REL, and a reversal window that starts after the flips
      use_pattern(4, 1'b0, 2048, 0, 0, 0);
      use_pattern(5, 1'b0, 2048, 0, 0, 0);
      phase("ABS 8193, REL 0x8001, reversal window 2 to 255", 32'h8004, 32'h8001_2001,
            32'h00FF_0201, 32'd3, 8'h3F, 60, 1'b0, 8'h08, 8'h00, 8'h08);

      // Rail states: G = 2^46 and 8G = REL*N*E on the negative rail, G below it on the other
      use_pattern(3, 1'b1, 8192, 0, -1, 0);
      use_pattern(4, 1'b0, 8192, 0, 0, 0);
      phase("ABS 32768, REL 32, TONE_RELEASE 0", 32'h8004, 32'h0020_8000, 32'h00FF_0101, 32'd0,
            8'hD8, 200, 1'b0, 8'h58, 8'h18, 8'h48);

      // Block length 1 taken as 2, REL one above the rail case, reversal window 0 to 0
      pattern[0].set('{16'sd800}, '{16'sd0});
      pattern[1].set('{16'sd600}, '{16'sd0});
      phase("N 1, ABS 32768, REL 33, reversal window 0 to 0", 32'h8001, 32'h0021_8000,
            32'h0000_0001, 32'd3, 8'hC3, 150, 1'b0, 8'h01, 8'h00, 8'h01);
      check_quiet("end");
    endtask
  endclass

  function automatic mh_tb_test mh_tb_det_create_test(string name);
    case (name)
      "dtd_double_talk": begin
        mh_tb_test_dtd_double_talk test;
        test = new();
        return test;
      end
      "dtd_echo_jump": begin
        mh_tb_test_dtd_echo_jump test;
        test = new();
        return test;
      end
      "dtd_epc": begin
        mh_tb_test_dtd_epc test;
        test = new();
        return test;
      end
      "dtd_diverge": begin
        mh_tb_test_dtd_diverge test;
        test = new();
        return test;
      end
      "dtd_sin_gap": begin
        mh_tb_test_dtd_sin_gap test;
        test = new();
        return test;
      end
      "dtd_clipped_silent_far": begin
        mh_tb_test_dtd_clipped_silent_far test;
        test = new();
        return test;
      end
      "dtd_fine": begin
        mh_tb_test_dtd_fine test;
        test = new();
        return test;
      end
      "dtd_fresh_delay": begin
        mh_tb_test_dtd_fresh_delay test;
        test = new();
        return test;
      end
      "dtd_fine_config": begin
        mh_tb_test_dtd_fine_config test;
        test = new();
        return test;
      end
      "tone_detect": begin
        mh_tb_test_tone_detect test;
        test = new();
        return test;
      end
      "tone_reject": begin
        mh_tb_test_tone_reject test;
        test = new();
        return test;
      end
      "tone_release": begin
        mh_tb_test_tone_release test;
        test = new();
        return test;
      end
      "tone_threshold": begin
        mh_tb_test_tone_threshold test;
        test = new();
        return test;
      end
      "dtd_boundary": begin
        mh_tb_test_dtd_boundary test;
        test = new();
        return test;
      end
      "tone_boundary": begin
        mh_tb_test_tone_boundary test;
        test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
