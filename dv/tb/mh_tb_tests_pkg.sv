// Mahina-LEC top-level tests

`include "mh_defs.vh"

// Cycle counts are longint and sizes int, and the mix is intended throughout
/* verilator lint_off WIDTHEXPAND */

package mh_tb_tests_pkg;

  import mh_ref_pkg::*;
  import mh_plant_pkg::*;
  import mh_tb_pkg::*;

  localparam bit [31:0] IrqAll = 32'h0000_07FF;
  localparam int ShippedFirst = 64;
  localparam int ShippedPitch = 720;
  localparam longint LoadBudget = 34770;
  localparam real ErleTarget = 30.0;
  localparam real FullScaleSineDbm0 = 3.14;
  localparam real ConvergedErle = 20.0;
  localparam real PulseErleTarget = 20.0;
  localparam real PulseGrowthDb = 6.0;
  localparam real DominantTap = 0.5;

  function automatic int popcount(bit [31:0] value);
    int count;
    count = 0;
    for (int i = 0; i < 32; i++) count += value[i];
    return count;
  endfunction

  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  virtual class mh_tb_test;
    string name;
    mh_tb_env env;
    longint unsigned seed;
    mh_tb_rng rng;
    int frames;
    longint base_frames;
    bit [31:0] config_enable[longint];
    bit [31:0] config_wideband[longint];
    longint delivery_mark[2][MaxEntries];
    longint quiet_reserve;
    bit every_strobe_accepted;

    function new(string name);
      this.name = name;
      every_strobe_accepted = 1'b0;
      frames = 0;
      base_frames = 0;
      quiet_reserve = 120;
    endfunction

    pure virtual task run();

    // Frame count and watchdog, after the environment exists
    virtual function void configure();
      rng = new(seed ^ 64'h5EED_0000_7E57_0000);
      env.set_period(longint'(plusarg_int("PERIOD", int'(env.period))));
    endfunction

    // Halve the default period for long runs on a few channels, unless +PERIOD is given. At the
    // mid sizes the half period still holds the engine's worst case of six passes a frame.
    function void half_period();
      if (!$test$plusargs("PERIOD=")) env.set_period(env.period / 2);
    endfunction

    // Strobe period for a fixed mode mix, unless +PERIOD is given: every pass with its gap,
    // plus the tail and a comfort-noise refit, which may end 1,000 cycles after its record
    function void fit_period(bit [31:0] enable, bit [31:0] wideband);
      longint engine;
      if ($test$plusargs("PERIOD=")) return;
      every_strobe_accepted = 1'b1;
      engine = 1200;
      for (int c = 0; c < env.num_channels; c++) begin
        if (enable[c]) engine += wideband[c] ? 2 * (env.max_taps / 2 + 32) : env.max_taps / 4 + 32;
      end
      env.set_period(((engine + 499) / 500) * 500);
    endfunction

    function void set_watchdog(longint frame_count);
      env.cycle_limit = (frame_count + 6) * env.period + 20000;
    endfunction

    function void note(string message);
      env.log.note(message);
    endfunction

    function void fail(string message);
      env.log.error(message);
    endfunction

    function void check(bit ok, string message);
      if (!ok) fail(message);
    endfunction

    function bit [31:0] channel_mask();
      return env.regs.channel_mask;
    endfunction

    // Fail early when the build does not have the sizes the test is written for
    function bit require_sizes(int num_channels, int max_taps, int slot_first, int slot_pitch);
      if (env.num_channels == num_channels && env.max_taps == max_taps &&
          env.slot_first == slot_first && env.slot_pitch == slot_pitch) begin
        return 1'b1;
      end
      env.log.fatal($sformatf(
                    "test needs NUM_CHANNELS=%0d MAX_TAPS=%0d SLOT_FIRST=%0d SLOT_PITCH=%0d",
                    num_channels,
                    max_taps,
                    slot_first,
                    slot_pitch
                    ));
      return 1'b0;
    endfunction

    // Waiting
    // Sleep to the falling edge before the target cycle, then sync to the model's tick. Waiting
    // on the tick event every cycle costs more than the design itself.
    task wait_until(longint cycle);
      if (env.now >= cycle) return;
      env.wake_cycle = cycle;
      env.schedule();
      /* verilator lint_off ZERODLY */
      #((2 * cycle - 2) * HalfPeriod - $time);
      /* verilator lint_on ZERODLY */
      @(env.cycle_done);
    endtask

    task wait_cycles(longint cycles);
      wait_until(env.now + cycles);
    endtask

    task wait_frames(int count);
      longint target;
      longint t0;
      target = env.frame.frames_accepted + count;
      while (env.frame.frames_accepted < target) begin
        t0 = env.coming_t0();
        if (t0 >= env.now) wait_until(t0 + 1);
        else wait_cycles(256);
      end
    endtask

    task wait_done(mh_tb_apb_op op);
      while (!op.done) wait_cycles((env.apb.queue.size() > 0) ? 2 * env.apb.queue.size() : 1);
    endtask

    task wait_reset_done();
      wait_until(env.reset_to + 1);
    endtask

    task wait_apb_idle();
      while (env.apb.busy()) wait_cycles(1);
    endtask

    // Register access
    task write(bit [11:0] addr, bit [31:0] data);
      mh_tb_apb_op op;
      op = env.queue_apb(1'b1, addr, data, -1);
      wait_done(op);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      mh_tb_apb_op op;
      op = env.queue_apb(1'b0, addr, 0, -1);
      wait_done(op);
      data = op.rdata;
    endtask

    // Write whose access phase completes in the given cycle
    task write_at(bit [11:0] addr, bit [31:0] data, longint target);
      mh_tb_apb_op op;
      wait_apb_idle();
      if (target < env.now + 2) begin
        fail($sformatf("cannot place a write at cycle %0d any more", target));
        return;
      end
      op = env.queue_apb(1'b1, addr, data, target);
      wait_done(op);
      check(op.done_cycle == target, $sformatf(
            "write to %s completed in cycle %0d, wanted %0d",
            mh_tb_hex(
                32'(addr)
            ),
            op.done_cycle,
            target
            ));
    endtask

    task expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] value;
      read(addr, value);
      check(value == expected, $sformatf(
            "%s: read %s, expected %s", what, mh_tb_hex(value), mh_tb_hex(expected)));
    endtask

    task expect_field(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
      bit [31:0] value;
      read(addr, value);
      check((value & mask) == (expected & mask), $sformatf(
            "%s: read %s, expected %s under %s",
            what,
            mh_tb_hex(
                value
            ),
            mh_tb_hex(
                expected
            ),
            mh_tb_hex(
                mask
            )
            ));
    endtask

    // Write and read back a shadowed register
    task write_check(bit [11:0] addr, bit [31:0] data);
      write(addr, data);
      expect_reg(addr, data & env.regs.sh_mask[addr], $sformatf(
                 "readback of %s", mh_tb_hex(32'(addr))));
    endtask

    function bit [11:0] channel_reg(int channel, bit [11:0] offset);
      return env.regs.channel_addr(channel, offset);
    endfunction

    task read_config(string label);
      bit [31:0] value;
      foreach (env.regs.sh_mask[addr]) read(addr, value);
      read(`MH_REG_CH_CLEAR, value);
      read(`MH_REG_IRQ_ENABLE, value);
    endtask

    // Read every status and channel word at the end of the frame, when the engine is idle
    task check_quiet(string label);
      bit [11:0] addrs[$];
      mh_tb_apb_op ops[$];
      longint start;

      env.regs.status_words(addrs);
      for (int c = 0; c < env.num_channels; c++) begin
        for (int word = 0; word < 8; word++) addrs.push_back(channel_reg(c, 12'(4 * word)));
      end

      // Finish the reads before the next strobe, leaving time for a few more
      wait_apb_idle();
      start = env.now;
      if (env.strobes_on && env.next_t0() - 2 * addrs.size() - 16 - quiet_reserve > start) begin
        start = env.next_t0() - 2 * addrs.size() - 16 - quiet_reserve;
      end
      wait_until(start);

      // Queue every read so they run back to back
      foreach (addrs[i]) ops.push_back(env.queue_apb(1'b0, addrs[i], 0, -1));
      wait_done(ops[$]);
      foreach (ops[i]) begin
        if (addrs[i] == `MH_REG_STATUS) begin
          check(!ops[i].rdata[1], $sformatf(
                "%s: STATUS.ENGINE_BUSY set at the end of the frame", label));
        end
      end
    endtask

    // Data sources
    function void use_plant(int channel, int far_kind, real far_dbfs, real erl_db, real delay_ms,
                            bit wideband, real noise_db);
      mh_plant_cfg_t cfg;
      mh_tb_plant_source plant;
      cfg.far_kind = far_kind;
      cfg.far_dbfs = far_dbfs;
      cfg.erl_db = erl_db;
      cfg.delay_ms = delay_ms;
      cfg.wideband = wideband;
      cfg.noise_db = noise_db;
      cfg.near_kind = NearNone;
      cfg.near_dbfs = -100.0;
      plant = new(32'(seed) * 131 + 32'(channel) * 1009 + 17, cfg, env.max_taps);
      env.traffic.source[channel] = plant;
    endfunction

    function mh_plant_channel plant_of(int channel);
      mh_tb_plant_source source;
      if (!$cast(source, env.traffic.source[channel])) begin
        env.log.fatal($sformatf("channel %0d has no plant", channel));
        return null;
      end
      return source.plant;
    endfunction


    // Program the channel bitmaps and let the traffic follow them
    task set_channels(bit [31:0] enable, bit [31:0] wideband, bit [31:0] freeze, bit [31:0] bypass);
      write_check(`MH_REG_CH_ENABLE, enable);
      write_check(`MH_REG_CH_WIDEBAND, wideband);
      write_check(`MH_REG_CH_FREEZE, freeze);
      write_check(`MH_REG_CH_BYPASS, bypass);
      env.traffic.send_enable   = enable;
      env.traffic.send_wideband = wideband;
    endtask

    // First strobe one period out, with a full interval of beats before it
    task start_run();
      env.start_strobes(env.now + env.period);
      env.start_traffic();
      base_frames = env.frame.frames_accepted;
      note($sformatf("strobes every %0d cycles from cycle %0d", env.period, env.strobe_next));
    endtask

    function longint frame_number();
      return env.frame.frames_accepted - base_frames;
    endfunction

    // Expected outputs per frame, from the configuration the test made active
    function void expect_config_at(longint strobe, bit [31:0] enable, bit [31:0] wideband);
      config_enable[strobe]   = enable;
      config_wideband[strobe] = wideband;
    endfunction

    function void config_of(longint strobe, output bit [31:0] enable, output bit [31:0] wideband);
      longint latest;
      enable   = 0;
      wideband = 0;
      latest   = -1;
      foreach (config_enable[key]) begin
        if (key <= strobe && key > latest) begin
          latest   = key;
          enable   = config_enable[key];
          wideband = config_wideband[key];
        end
      end
    endfunction

    function void mark_deliveries();
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < MaxEntries; k++) delivery_mark[s][k] = env.frame.beats_per_entry[s][k];
      end
    endfunction

    // Outputs of frame m carry the samples processed with the configuration of strobe m-1
    function void check_deliveries(string label);
      bit [31:0] enable;
      bit [31:0] wideband;
      longint expected;
      longint seen;
      config_of(frame_number() - 1, enable, wideband);
      for (int s = 0; s < 2; s++) begin
        for (int c = 0; c < env.num_channels; c++) begin
          for (int sub = 0; sub < 2; sub++) begin
            expected = (enable[c] && (sub == 0 || wideband[c])) ? 1 : 0;
            seen = env.frame.beats_per_entry[s][2*c+sub] - delivery_mark[s][2*c+sub];
            check(seen == expected, $sformatf(
                  "%s: %s channel %0d subframe %0d sent %0d beats in frame %0d, expected %0d",
                  label,
                  (s == Sout) ? "Sout" : "Rout",
                  c,
                  sub,
                  seen,
                  frame_number(),
                  expected
                  ));
          end
        end
      end
      mark_deliveries();
    endfunction

    function bit [11:0] random_addr();
      bit [11:0] globals[$];
      int pick;
      env.regs.status_words(globals);
      foreach (env.regs.sh_mask[addr]) globals.push_back(addr);
      pick = int'(rng.below(10));
      if (pick < 5) return globals[rng.below(globals.size())] | 12'(rng.below(4));
      if (pick < 8) return channel_reg(int'(rng.below(env.num_channels)), 12'(4 * rng.below(8)));
      if (pick < 9) return 12'h02C + 12'(rng.below(4)) * 12'h010;
      return 12'(rng.next());
    endfunction

    // Random value for a shadowed or other register, kept in a sane range for the step
    function void random_write(output bit [11:0] addr, output bit [31:0] data);
      int pick;
      pick = int'(rng.below(16));
      data = rng.next();
      case (pick)
        0, 1: begin
          addr = `MH_REG_CH_ENABLE;
          data = data & rng.next() & rng.next() | (rng.next() & rng.next());
        end
        2: addr = `MH_REG_CH_WIDEBAND;
        3: begin
          addr = `MH_REG_CH_FREEZE;
          data = data & rng.next() & rng.next();
        end
        4: begin
          addr = `MH_REG_CH_BYPASS;
          data = data & rng.next() & rng.next();
        end
        5: begin
          addr = `MH_REG_CH_CLEAR;
          data = data & rng.next();
        end
        6: begin
          addr = `MH_REG_MU;
          data = 32'(rng.range(32'h0800, 32'hA000));
        end
        7: begin
          addr = `MH_REG_ALPHA;
          data = 32'(rng.range(0, 32'hFFFF));
        end
        8: begin
          addr = `MH_REG_DELTA;
          data = data >> rng.below(24);
        end
        9: begin
          addr = `MH_REG_EPS;
          data = data >> rng.range(8, 31);
        end
        10: begin
          addr = `MH_REG_FAR_FLOOR;
          data = data >> rng.range(12, 31);
        end
        11: addr = `MH_REG_DTD_GEIGEL + 12'(4 * rng.below(7));
        12: addr = `MH_REG_NLP_GATE + 12'(4 * rng.below(4));
        13: addr = `MH_REG_TONE_COEF + 12'(4 * rng.below(7));
        14: addr = `MH_REG_IRQ_ENABLE;
        default: addr = random_addr();
      endcase
    endfunction

    // Common end checks
    virtual task finish();
      longint pending;

      // Wait for the load check of the last accepted frame
      pending = env.load_check.t0;
      if (pending >= 0) begin
        wait_until(pending + env.load_check.bound);
        while (env.load_check.t0 == pending) wait_cycles(2);
      end
      if (env.load_check.enabled()) begin
        note($sformatf(
             "frame load: %0d frames checked against %0d cycles, largest FRAME_LOAD %0d in the frame from T0 %0d, %0d frames cut by a reset",
             env.load_check.frames_checked,
             env.load_check.bound,
             env.load_check.load_max,
             env.load_check.load_max_t0,
             env.load_check.frames_cut
             ));
        check(env.load_check.frames_checked + env.load_check.frames_cut ==
              env.frame.frames_accepted, $sformatf(
              "frame load checked in %0d of %0d accepted frames",
              env.load_check.frames_checked,
              env.frame.frames_accepted
              ));
      end

      note($sformatf(
           "%0d beats compared, %0d delivered, %0d dropped, %0d late, %0d reads, %0d writes",
           env.frame.beats_compared,
           env.frame.beats_delivered[Sout] + env.frame.beats_delivered[Rout],
           env.frame.beats_dropped[Sout] + env.frame.beats_dropped[Rout],
           env.frame.beats_late[Sout] + env.frame.beats_late[Rout],
           env.reads_checked,
           env.writes_done
           ));
      note($sformatf(
           "%0d input beats sent, %0d samples processed, %0d strobes sent, %0d accepted, %0d ignored",
           env.traffic.beats_sent,
           env.frame.samples_processed,
           env.strobe_pulses,
           env.frame.frames_accepted,
           env.frame.strobes_ignored
           ));
      note($sformatf("models ran in %0d of %0d cycles", env.ticks, env.now));
      note($sformatf(
           "slot variation %0d cycles, largest deviation from the slot table %0d cycles over %0d beats",
           env.frame.slot_variation(),
           env.frame.slot_deviation_max,
           env.frame.slots_measured
           ));
      check(env.frame.slot_deviation_max == 0, "an output beat left outside its slot");
      check(!every_strobe_accepted || env.frame.strobes_ignored == 0,
            "a strobe was ignored, so the period is too short for the engine");
      check(env.frame.beats_compared > 0, "no output beat was compared");
      check(env.reads_checked > 0, "no register read was checked");
    endtask
  endclass

  // A few channels of each mode, every beat and register checked
  class mh_tb_test_basic extends mh_tb_test;
    function new();
      super.new("basic");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 6);
      set_watchdog(frames);
    endfunction

    virtual task run();
      bit [31:0] enable;
      bit [31:0] wideband;
      bit [31:0] freeze;
      bit [31:0] bypass;
      int middle;
      int last;
      longint samples;

      wait_reset_done();
      note("reading reset values");
      expect_reg(`MH_REG_ID, `MH_ID_VALUE, "ID");
      expect_reg(`MH_REG_CONFIG, {20'h0, 4'($clog2(env.max_taps)), 8'(env.num_channels)}, "CONFIG");
      read_config("reset values");
      check_quiet("after reset");

      // Pick the channel mix
      middle = env.num_channels / 2;
      last = env.num_channels - 1;
      enable = 0;
      wideband = 0;
      freeze = 0;
      bypass = 0;
      enable[0] = 1'b1;
      enable[1] = 1'b1;
      wideband[1] = 1'b1;
      enable[middle] = 1'b1;
      freeze[middle] = 1'b1;
      enable[last] = 1'b1;
      wideband[last] = 1'b1;
      if (env.num_channels >= 4) begin
        enable[2]   = 1'b1;
        wideband[2] = 1'b1;
        bypass[2]   = 1'b1;
      end
      use_plant(0, FarWhite, -20.0, 10.0, 4.0, 1'b0, 40.0);
      use_plant(1, FarSpeech, -18.0, 15.0, 12.0, 1'b1, 45.0);
      use_plant(last, FarWhite, -12.0, 6.0, 30.0, 1'b1, 50.0);

      note("programming the channels");
      set_channels(enable, wideband, freeze, bypass);
      write_check(`MH_REG_MU, 32'h0000_6000);
      write_check(`MH_REG_DELTA, 32'h0000_8000);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      expect_reg(`MH_REG_IRQ_ENABLE, IrqAll, "IRQ_ENABLE");
      expect_field(`MH_REG_STATUS, 32'h1, 32'h1, "STATUS.PENDING after shadow writes");
      expect_config_at(1, enable, wideband);

      start_run();
      mark_deliveries();
      for (int f = 1; f <= frames; f++) begin
        wait_frames(1);
        note($sformatf("frame %0d of %0d", f, frames));
        if (f == 1) expect_field(`MH_REG_STATUS, 32'h1, 32'h0, "STATUS.PENDING after the strobe");
        check_quiet($sformatf("frame %0d", f));
        check_deliveries("basic");
      end

      // Explicit totals
      samples = popcount(enable) + popcount(enable & wideband);
      check(env.frame.beats_delivered[Sout] == (frames - 1) * samples, $sformatf(
            "%0d Sout beats, expected %0d", env.frame.beats_delivered[Sout], (frames - 1) * samples
            ));
      check(env.frame.beats_delivered[Rout] == (frames - 1) * samples, $sformatf(
            "%0d Rout beats, expected %0d", env.frame.beats_delivered[Rout], (frames - 1) * samples
            ));
      expect_reg(`MH_REG_FRAME_COUNT, 32'(frames), "FRAME_COUNT");
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 0, "STROBE_ERR_COUNT");
      expect_reg(`MH_REG_PROTOCOL_COUNT, 0, "PROTOCOL_COUNT");
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 0, "UNDERRUN_FLAGS");
      expect_reg(`MH_REG_DROP_FLAGS, 0, "DROP_FLAGS");
    endtask
  endclass

  // Mixed modes with faults, stalls and register writes at any time
  class mh_tb_test_random_traffic extends mh_tb_test;
    function new();
      super.new("random_traffic");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 40);
      set_watchdog(frames);
    endfunction

    task random_read();
      bit [31:0] value;
      read(random_addr(), value);
    endtask

    // Idle with random reads until the cycle before a planned write
    task reads_until(longint cycle);
      while (env.now + 10 < cycle) begin
        if (rng.chance(300)) random_read();
        else
          wait_cycles(rng.range(1, int'((cycle - env.now - 10 < 300) ? cycle - env.now - 10 : 300)
                      ));
      end
    endtask

    task placed_write(longint target);
      bit [11:0] addr;
      bit [31:0] data;
      random_write(addr, data);
      write_at(addr, data, target);
      if ((addr & 12'hFFC) == `MH_REG_CH_ENABLE) env.traffic.send_enable = data;
      if ((addr & 12'hFFC) == `MH_REG_CH_WIDEBAND) env.traffic.send_wideband = data;
    endtask

    // Writes and reads at random cycles up to the quiet window
    task frame_writes();
      longint targets[$];
      longint last;
      int count;

      last  = env.next_t0() - env.traffic.tail - 40;
      count = rng.range(0, 3);
      for (int i = 0; i < count; i++) begin
        if (last > env.now + 40)
          targets.push_back(env.now + 20 + longint'(rng.below(int'(last - env.now - 40))));
      end
      targets.sort();
      for (int i = 1; i < targets.size(); i++) begin
        if (targets[i] < targets[i-1] + 2) targets[i] = targets[i-1] + 2;
      end
      foreach (targets[i]) begin
        reads_until(targets[i]);
        placed_write(targets[i]);
      end
      reads_until(last);
    endtask

    virtual task run();
      bit [31:0] enable;
      bit [31:0] wideband;
      bit [31:0] clear;
      longint stall_from;
      int stream;
      bit in_frame;

      wait_reset_done();
      enable   = rng.next() | rng.next();
      wideband = rng.next();
      for (int c = 0; c < env.num_channels; c += 3) begin
        use_plant(c, (c % 2 == 1) ? FarSpeech : FarWhite, -10.0 - real'(c % 12),
                  6.0 + real'(c % 15), real'(c % 8), 1'b0, 40.0);
      end
      set_channels(enable & channel_mask(), wideband & channel_mask(), rng.next() & rng.next(),
                   rng.next() & rng.next() & rng.next());
      write(`MH_REG_IRQ_ENABLE, rng.next());
      env.traffic.missing_permille = 8;
      env.traffic.duplicate_permille = 8;
      env.traffic.illegal_permille = 250;
      env.traffic.unexpected_permille = 30;
      env.sink[Sout].ready_permille = 850;
      env.sink[Rout].ready_permille = 900;
      start_run();

      in_frame = 1'b0;
      for (int f = 1; f <= frames; f++) begin
        if (!in_frame) wait_frames(1);
        in_frame = 1'b0;
        if (f % 5 == 1) note($sformatf("frame %0d of %0d", f, frames));

        // Occasional long stall
        if (rng.chance(300)) begin
          stall_from = env.now + longint'(rng.below(int'(env.last_slot_offset())));
          stream = rng.range(0, 1);
          env.sink[stream].add_stall(stall_from, stall_from + rng.range(
                                     2 * env.slot_pitch + 10, 8 * env.slot_pitch + 50));
        end

        frame_writes();
        check_quiet($sformatf("frame %0d", f));

        // Clear some flags where no event is near
        if (rng.chance(400)) begin
          clear = rng.next();
          case (rng.below(
              4
          ))
            0: write(`MH_REG_IRQ_STATUS, clear);
            1: write(`MH_REG_UNDERRUN_FLAGS, clear);
            2: write(`MH_REG_OVERRUN_FLAGS, clear);
            default: write(`MH_REG_DROP_FLAGS, clear);
          endcase
        end

        // A write in the last cycle before the strobe or in the strobe cycle
        if (f < frames) begin
          case (rng.below(
              3
          ))
            0: placed_write(env.next_t0() - 1);
            1: begin
              placed_write(env.next_t0());
              in_frame = 1'b1;
            end
            default: ;
          endcase
        end
      end
      note($sformatf(
           "port faults: %0d missing samples, %0d duplicate beats, %0d swaps with unexpected entries, %0d illegal beats",
           env.frame.samples_missing,
           env.frame.beats_duplicate,
           env.frame.swaps_unexpected,
           env.frame.beats_illegal
           ));
      check(env.frame.beats_dropped[Sout] + env.frame.beats_dropped[Rout] > 0,
            "the stalls dropped nothing");
      check(env.num_channels >= MaxChannels || env.frame.beats_illegal > 0,
            "no beat for an illegal channel was sent");
    endtask
  endclass

  // Reset in a pass, during an output stall and before a strobe, then a transfer in the first cycle
  class mh_tb_test_reset_mid_traffic extends mh_tb_test;
    localparam int InT0 = 3;
    bit [31:0] enable;
    bit [31:0] wideband;
    longint load;
    bit in_t0;

    // With in_t0 set, every reset falls in T0 of a strobe that would be accepted
    function new(string name = "reset_mid_traffic", bit in_t0 = 1'b0);
      super.new(name);
      this.in_t0 = in_t0;
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 3);
      set_watchdog(4 * frames + 12);
    endfunction

    task program_channels();
      set_channels(enable, wideband, 0, 0);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
    endtask

    task traffic_frames(int count);
      bit [31:0] value;
      for (int f = 0; f < count; f++) begin
        wait_frames(1);
        note($sformatf("frame %0d after the last reset", f + 1));
        repeat (20) begin
          wait_cycles(rng.range(10, 200));
          read(random_addr(), value);
        end
        check_quiet("traffic frame");
      end
    endtask

    function string case_name(int kind);
      case (kind)
        0: return "during a pass";
        1: return "during an output stall";
        InT0: return "in T0";
        default: return "in the cycle before a strobe";
      endcase
    endfunction

    // Slot of a random valid entry of the read half, so a beat is loaded there
    function int stalled_entry();
      int entries[$];
      for (int k = 0; k < 2 * env.num_channels; k++) begin
        if (env.frame.read_half[Sout][k].valid && env.frame.read_half[Rout][k].valid)
          entries.push_back(k);
      end
      if (entries.size() == 0) return -1;
      return entries[rng.below(entries.size())];
    endfunction

    task reset_in_traffic(int kind, bit write_first);
      longint t0;
      longint start;
      longint length;
      longint released;
      longint stall_from;
      longint slot;
      int entry;
      bit hit;
      string detail;
      mh_tb_apb_op first;
      mh_tb_apb_op second;
      bit [31:0] value;

      // Take the pass length from the last frame, which had the same channel mix
      read(`MH_REG_FRAME_LOAD, value);
      load = longint'(value[15:0]);
      if (load < 8 || load > env.period / 2) begin
        fail($sformatf("FRAME_LOAD %0d gives no pass window for the reset", load));
        load = 8;
      end
      wait_frames(1);
      t0 = env.frame.t0;
      length = write_first ? rng.range(3, 6) : rng.range(12, 30);

      // Choose the first reset cycle
      case (kind)
        0: begin
          start = t0 + rng.range(2, int'(load) - 1);
          stall_from = start - 30;
        end
        1: begin
          entry = stalled_entry();
          if (entry < 0) begin
            fail("no valid output entry to stall");
            return;
          end
          slot = env.frame.slot_cycle(entry);
          stall_from = slot - rng.range(1, 8);
          start = slot + rng.range(1, env.slot_pitch - 2);
        end
        InT0: begin
          start = env.next_t0();
          stall_from = start - 30;
          if (write_first) length = 1;
        end
        default: begin
          start = env.next_t0() - 1;
          stall_from = start - 30;
        end
      endcase
      released = start + length;

      // Stall the outputs into the reset before anything waits
      env.sink[Sout].add_stall(stall_from, released);
      env.sink[Rout].add_stall(stall_from, released);

      // Register traffic up to the reset
      while (env.now < start - 40) begin
        wait_cycles(rng.range(1, 20));
        read(random_addr(), value);
      end
      wait_apb_idle();

      // Keep a beat waiting on each input
      env.add_beat(Rin, start + 1, 0, 0, 16'(rng.next()));
      env.add_beat(Sin, start + 1, 0, 0, 16'(rng.next()));

      // Hold an APB transfer in its access phase through the reset
      if (write_first) begin
        first  = env.queue_apb(1'b1, `MH_REG_MU, 32'h0000_5A5A, start + 1);
        second = env.queue_apb(1'b0, `MH_REG_MU, 0, -1);
      end else begin
        first  = env.queue_apb(1'b0, `MH_REG_MU, 0, start + 1);
        second = env.queue_apb(1'b1, `MH_REG_DELTA, 32'h0000_1234, -1);
      end
      env.apply_reset(start, length);

      // Confirm the case from the models in the last cycle before the reset
      wait_until(start);
      case (kind)
        0: hit = start >= t0 + 2 && start < t0 + load;
        1: hit = env.frame.out_valid[Sout] && env.frame.out_valid[Rout] &&
            !env.sink[Sout].ready && !env.sink[Rout].ready && start > slot;
        InT0: hit = env.last_strobe_pulse == start - 1 && start >= env.frame.last_slot_passed_at();
        default: hit = env.last_strobe_pulse == start;
      endcase
      if (kind == 1) detail = $sformatf(", entry %0d held since its slot T0+%0d", entry, slot - t0);
      else if (kind == 2) detail = $sformatf(", the next T0 is T0+%0d", start + 1 - t0);
      else if (kind == InT0) detail = $sformatf(", frame_strobe was high in cycle %0d", start - 1);
      else detail = "";
      note($sformatf("reset %s at T0+%0d (cycle %0d, FRAME_LOAD %0d) for %0d cycles%s",
                     case_name(kind), start - t0, start, load, length, detail));
      check(hit, $sformatf("reset at cycle %0d missed its case (%s)", start, case_name(kind)));
      wait_until(released + 1);

      // First cycle after reset
      check(env.accept_cycle[Rin] == released, $sformatf(
            "Rin beat accepted in cycle %0d, expected the first cycle after reset %0d",
            env.accept_cycle[Rin],
            released
            ));
      check(env.accept_cycle[Sin] == released, $sformatf(
            "Sin beat accepted in cycle %0d, expected the first cycle after reset %0d",
            env.accept_cycle[Sin],
            released
            ));
      check(first.done && first.done_cycle == released, $sformatf(
            "APB transfer held through reset completed in cycle %0d, expected %0d",
            first.done_cycle,
            released
            ));
      wait_done(second);
      check(second.done_cycle == released + 2, $sformatf(
            "APB transfer after reset completed in cycle %0d, expected %0d",
            second.done_cycle,
            released + 2
            ));
      if (write_first) begin
        check(second.rdata == 32'h0000_5A5A, $sformatf(
              "MU read %s after the reset write", mh_tb_hex(second.rdata)));
      end else begin
        check(first.rdata == 32'h0000_4000, $sformatf(
              "MU read %s in the first cycle after reset", mh_tb_hex(first.rdata)));
      end

      // Reset state before the next strobe
      expect_reg(`MH_REG_FRAME_COUNT, 0, "FRAME_COUNT after reset");
      expect_reg(channel_reg(0, `MH_REG_CH_STATE), 0, "CH_STATE after reset");

      // The strobe of a reset T0 is neither accepted nor counted as ignored
      if (kind == InT0) begin
        expect_reg(`MH_REG_IRQ_STATUS, 0, "IRQ_STATUS after a reset in T0");
        expect_reg(`MH_REG_STROBE_ERR_COUNT, 0, "STROBE_ERR_COUNT after a reset in T0");
      end
      program_channels();
      check_quiet("after reset");
    endtask

    virtual task run();
      int kind;
      bit write_first;

      wait_reset_done();
      enable   = 32'h0000_00F7 & channel_mask();
      wideband = 32'h0000_0036 & channel_mask();
      use_plant(0, FarWhite, -15.0, 10.0, 2.0, 1'b0, 45.0);
      use_plant(1, FarWhite, -15.0, 12.0, 3.0, 1'b1, 45.0);
      program_channels();
      start_run();
      traffic_frames(frames);

      // Every case once, or three resets in T0, in an order and with transfers that follow the seed
      for (int i = 0; i < 3; i++) begin
        kind = in_t0 ? InT0 : int'((seed + longint'(i)) % 3);
        write_first = ((seed + longint'(i)) % 2) == 0;
        if (write_first) note({"reset ", case_name(kind), ", with a write just after it"});
        else note({"reset ", case_name(kind), ", with a read just after it"});
        reset_in_traffic(kind, write_first);
        traffic_frames(frames);
      end
      expect_reg(`MH_REG_FRAME_COUNT, 32'(frames), "FRAME_COUNT since the last reset");
    endtask
  endclass

  // Every channel between narrowband and wideband at one strobe
  class mh_tb_test_mode_switch_all extends mh_tb_test;
    function new();
      super.new("mode_switch_all");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 10;
      set_watchdog(frames);
    endfunction

    task expect_clean(string label, bit [31:0] protocol);
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 0, {label, ": UNDERRUN_FLAGS"});
      expect_reg(`MH_REG_PROTOCOL_COUNT, protocol, {label, ": PROTOCOL_COUNT"});
      for (int c = 0; c < env.num_channels; c++) begin
        expect_reg(channel_reg(c, `MH_REG_CH_UNDERRUN_COUNT), 0, $sformatf(
                   "%s: CH_UNDERRUN_COUNT of channel %0d", label, c));
      end
    endtask

    virtual task run();
      bit [31:0] all;
      bit in_frame;

      wait_reset_done();
      all = channel_mask();
      for (int c = 0; c < env.num_channels; c += 4) begin
        use_plant(c, FarWhite, -15.0, 6.0 + real'(c % 15), 1.0 + real'(c), 1'b0, 50.0);
      end
      set_channels(all, 0, 0, 0);
      expect_config_at(1, all, 0);
      start_run();
      mark_deliveries();

      // Beats of capture frame k are sorted at strobe k+1 and sent from strobe k
      in_frame = 1'b0;
      for (int f = 1; f <= frames; f++) begin
        if (!in_frame) wait_frames(1);
        in_frame = 1'b0;
        note($sformatf("frame %0d of %0d", f, frames));
        case (f)
          1: env.traffic.send_wideband = all;
          4: env.traffic.send_wideband = 0;
          6: env.traffic.send_wideband = all;
          default: ;
        endcase
        check_quiet($sformatf("frame %0d", f));
        check_deliveries($sformatf("frame %0d", f));
        case (f)
          // Wideband from strobe 3, written in its T0-1
          2: begin
            write_at(`MH_REG_CH_WIDEBAND, all, env.next_t0() - 1);
            expect_config_at(3, all, all);
          end
          3: expect_clean("after the switch to wideband", 0);

          // Narrowband from strobe 6, written in its T0-1
          5: begin
            write_at(`MH_REG_CH_WIDEBAND, 0, env.next_t0() - 1);
            expect_config_at(6, all, 0);
          end
          6: expect_clean("after the switch to narrowband", 0);

          // Written in T0 of strobe 8, so wideband from strobe 9 and one swap with unexpected beats
          7: begin
            write_at(`MH_REG_CH_WIDEBAND, all, env.next_t0());
            expect_config_at(9, all, all);
            in_frame = 1'b1;
          end
          8: expect_clean("after the write in T0", 1);
          default: ;
        endcase
      end
      expect_clean("end", 1);
    endtask
  endclass

  // Narrowband and wideband channels side by side, every switch moving channels each way
  class mh_tb_test_mode_mix extends mh_tb_test;
    localparam int Switches = 6;

    bit [31:0] all;
    bit [31:0] wideband;
    bit [31:0] mix[Switches+1];
    int illegal_next;
    longint illegal_sent;
    bit [31:0] illegal_seen;

    function new();
      super.new("mode_mix");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 3 * Switches + 3);
      set_watchdog(frames);
    endfunction

    // A mix with both modes that moves channels each way
    function bit [31:0] next_mix(bit [31:0] previous);
      bit [31:0] value;
      do value = rng.next() & all;
      while (value == 0 || value == all || (value & ~previous) == 0 || (previous & ~value) == 0);
      return value;
    endfunction

    // First cycle from the given one that is two cycles clear of every queued input beat
    function longint free_cycle(longint cycle);
      bit clash;
      longint queued;
      do begin
        clash = 1'b0;
        for (int s = 0; s < 2; s++) begin
          foreach (env.source[s].queue[i]) begin
            queued = env.source[s].queue[i].cycle;
            if (queued >= cycle - 2 && queued <= cycle + 2) clash = 1'b1;
          end
        end
        if (clash) cycle++;
      end while (clash);
      return cycle;
    endfunction

    // Beats for channel numbers the block does not have, on one stream each and on both in one cycle
    task illegal_beats();
      longint cycle;
      int channel;
      if (env.num_channels >= MaxChannels) return;
      for (int kind = 0; kind < 3; kind++) begin
        channel = illegal_next;
        illegal_next = (illegal_next + 1 < MaxChannels) ? illegal_next + 1 : env.num_channels;
        illegal_seen[channel] = 1'b1;
        cycle = free_cycle(env.now + rng.range(20, int'(env.period / 2)));
        if (kind != 1) begin
          env.add_beat(Rin, cycle, channel, rng.range(0, 1), 16'(rng.next()));
          illegal_sent++;
        end
        if (kind != 0) begin
          env.add_beat(Sin, cycle, channel, rng.range(0, 1), 16'(rng.next()));
          illegal_sent++;
        end
      end
    endtask

    task expect_clean(string label);
      expect_reg(`MH_REG_CH_WIDEBAND, wideband, {label, ": CH_WIDEBAND"});
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 0, {label, ": UNDERRUN_FLAGS"});
      expect_reg(`MH_REG_PROTOCOL_COUNT, 32'(illegal_sent), {label, ": PROTOCOL_COUNT"});
      for (int c = 0; c < env.num_channels; c++) begin
        expect_reg(channel_reg(c, `MH_REG_CH_UNDERRUN_COUNT), 0, $sformatf(
                   "%s: CH_UNDERRUN_COUNT of channel %0d", label, c));
      end
    endtask

    virtual task run();
      bit [31:0] value;
      bit [31:0] written;
      int step;
      string summary;

      wait_reset_done();
      all = channel_mask();
      illegal_next = env.num_channels;
      illegal_sent = 0;
      illegal_seen = 0;
      mix[0] = 32'h5555_5555 & all;
      wideband = mix[0];
      for (int i = 1; i <= Switches; i++) mix[i] = next_mix(mix[i-1]);
      for (int c = 0; c < env.num_channels; c++) begin
        use_plant(c, (c % 3 == 2) ? FarSpeech : FarWhite, -14.0 - real'(c % 6), 6.0 + real'(c % 13),
                  1.0 + real'(c % 4), mix[0][c], 45.0);
      end
      summary = "";
      foreach (mix[i]) summary = {summary, " ", mh_tb_hex(mix[i])};
      note({"wideband bitmaps in turn:", summary});

      // Bits above the channel count are written as ones and must read as zero
      set_channels(32'hFFFF_FFFF, mix[0] | ~all, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, 32'hFFFF_FFFF);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      expect_config_at(1, all, mix[0]);
      start_run();
      mark_deliveries();

      // Switch i is written in T0-1 of strobe 3i, with its beats from the interval before it
      for (int f = 1; f <= frames; f++) begin
        wait_frames(1);
        note($sformatf("frame %0d of %0d", f, frames));
        step = f / 3 + 1;
        if (f % 3 == 1 && step <= Switches) env.traffic.send_wideband = mix[step];
        illegal_beats();
        check_quiet($sformatf("frame %0d", f));
        check_deliveries($sformatf("frame %0d", f));
        if (f % 3 == 2 && step <= Switches) begin
          written = mix[step] | (rng.next() & ~all);
          write_at(`MH_REG_CH_WIDEBAND, written, env.next_t0() - 1);
          expect_config_at(3 * step, all, mix[step]);
          wideband = mix[step];
        end
        if (f % 3 == 0) expect_clean($sformatf("frame %0d", f));
      end

      // Channel words above the channel count are unmapped
      for (int c = env.num_channels; c < MaxChannels; c++) begin
        read(channel_reg(c, `MH_REG_CH_STATE), value);
      end
      expect_clean("end");
      check(env.frame.beats_illegal == illegal_sent, $sformatf(
            "model saw %0d illegal beats of %0d sent", env.frame.beats_illegal, illegal_sent));
      check(env.num_channels >= MaxChannels || illegal_seen == ~all,
            "not every illegal channel number was sent");
      note($sformatf("%0d beats for illegal channels %0d to %0d", illegal_sent, env.num_channels,
                     MaxChannels - 1));
    endtask
  endclass

  // Late enable, disable and a wideband channel going narrowband in mid-traffic
  class mh_tb_test_enable_disable extends mh_tb_test;
    function new();
      super.new("enable_disable");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 16;
      set_watchdog(frames);
    endfunction

    virtual task run();
      bit [31:0] enable;
      bit [31:0] wideband;
      bit in_frame;

      wait_reset_done();
      if (env.num_channels < 8) begin
        env.log.fatal("test needs NUM_CHANNELS of 8 or more");
        return;
      end
      for (int c = 0; c < 8; c++) begin
        use_plant(c, FarWhite, -16.0, 8.0 + real'(c), real'(c), 1'b0, 45.0);
      end
      enable   = 32'h0F;
      wideband = 32'h0C;
      set_channels(enable, wideband, 0, 0);
      expect_config_at(1, enable, wideband);
      start_run();
      mark_deliveries();

      // A change active at strobe k needs its beats from strobe k-1 and its write before T0 of k
      in_frame = 1'b0;
      for (int f = 1; f <= frames; f++) begin
        if (!in_frame) wait_frames(1);
        in_frame = 1'b0;
        note($sformatf("frame %0d of %0d", f, frames));
        case (f)
          // Late enable of channel 5 at strobe 4
          2: env.traffic.send_enable[5] = 1'b1;

          // Wideband channel 6 enabled by writes in mid-frame, active at strobe 6
          4: begin
            env.traffic.send_enable[6]   = 1'b1;
            env.traffic.send_wideband[6] = 1'b1;
          end
          5: begin
            enable[6]   = 1'b1;
            wideband[6] = 1'b1;
            wait_cycles(env.period / 2);
            write(`MH_REG_CH_WIDEBAND, wideband);
            write(`MH_REG_CH_ENABLE, enable);
            expect_config_at(6, enable, wideband);
          end

          // Channel 1 disabled at strobe 8
          6: env.traffic.send_enable[1] = 1'b0;
          7: begin
            enable[1] = 1'b0;
            wait_cycles(rng.range(100, int'(env.period / 2)));
            write(`MH_REG_CH_ENABLE, enable);
            expect_config_at(8, enable, wideband);
          end

          // Channel 3 from wideband to narrowband at strobe 10
          8: env.traffic.send_wideband[3] = 1'b0;

          // Channel 2 disabled by a write in T0 of strobe 12, so from strobe 13
          11: env.traffic.send_enable[2] = 1'b0;

          // Channel 1 enabled again at strobe 14
          12: env.traffic.send_enable[1] = 1'b1;
          13: begin
            enable[1] = 1'b1;
            write(`MH_REG_CH_ENABLE, enable);
            expect_config_at(14, enable, wideband);
          end
          default: ;
        endcase

        check_quiet($sformatf("frame %0d", f));
        check_deliveries($sformatf("frame %0d", f));
        expect_reg(`MH_REG_UNDERRUN_FLAGS, 0, "UNDERRUN_FLAGS");
        expect_reg(`MH_REG_PROTOCOL_COUNT, 0, "PROTOCOL_COUNT");

        case (f)
          3: begin
            enable[5] = 1'b1;
            write_at(`MH_REG_CH_ENABLE, enable, env.next_t0() - 1);
            expect_config_at(4, enable, wideband);
          end
          9: begin
            wideband[3] = 1'b0;
            write_at(`MH_REG_CH_WIDEBAND, wideband, env.next_t0() - 1);
            expect_config_at(10, enable, wideband);
          end
          11: begin
            enable[2] = 1'b0;
            write_at(`MH_REG_CH_ENABLE, enable, env.next_t0());
            expect_config_at(13, enable, wideband);
            in_frame = 1'b1;
          end
          default: ;
        endcase
      end
    endtask
  endclass

  // Records the last delivered data of each entry
  class mh_tb_last_beat_observer extends mh_tb_observer;
    bit [15:0] data[2][MaxEntries];
    longint cycle_seen[2][MaxEntries];
    mh_tb_entry_t entry_seen[2][MaxEntries];

    virtual function void delivered(int stream, mh_tb_entry_t entry, bit [15:0] data,
                                    longint cycle);
      this.data[stream][entry.user]  = data;
      cycle_seen[stream][entry.user] = cycle;
      entry_seen[stream][entry.user] = entry;
    endfunction
  endclass

  // Missing, duplicate, illegal and unexpected beats, flags, W1C and irq
  class mh_tb_test_port_errors extends mh_tb_test;
    mh_tb_last_beat_observer beats;
    bit [31:0] underrun_expected[MaxChannels];

    function new();
      super.new("port_errors");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 16;
      set_watchdog(frames);
    endfunction

    // Remove the last queued beat of one entry
    function bit remove_beat(int stream, int channel, int subframe);
      for (int i = env.source[stream].queue.size() - 1; i >= 0; i--) begin
        if (env.source[stream].queue[i].user == {5'(channel), 1'(subframe)}) begin
          env.source[stream].queue.delete(i);
          return 1'b1;
        end
      end
      fail($sformatf("no queued beat for channel %0d subframe %0d", channel, subframe));
      return 1'b0;
    endfunction

    // A cycle after the generated beats of this interval and before the quiet check
    function longint spare_cycle(int index);
      return env.next_t0() - env.traffic.tail + 20 + 8 * index;
    endfunction

    task next_frame();
      wait_frames(1);
      note($sformatf("frame %0d", frame_number()));
    endtask

    task clear_irq();
      write(`MH_REG_IRQ_STATUS, IrqAll);
      wait_cycles(4);
      check(!env.irq_prev, "irq still high after clearing every status bit");
    endtask

    // W1C of one status bit in the cycle its set lands, and one cycle later
    task set_against_clear(int bit_index, bit use_overrun);
      longint event_cycle;
      longint offset;
      bit [31:0] value;

      // Measure when irq follows the set
      next_frame();
      write(`MH_REG_IRQ_ENABLE, 32'h1 << bit_index);
      clear_irq();
      env.irq_rise = -1;
      if (use_overrun) begin
        event_cycle = spare_cycle(0);
        env.add_beat(Rin, event_cycle, 0, 0, 16'h0101);
        wait_until(event_cycle + 80);
      end else begin
        next_frame();
        event_cycle = env.frame.t0;
        wait_cycles(80);
      end
      // The register changes one cycle after the beat's handshake or at the end of T0, and
      // irq follows two cycles later
      offset = env.irq_rise - event_cycle;
      note($sformatf("irq rose %0d cycles after the event that sets bit %0d", offset, bit_index));
      if (offset != (use_overrun ? 3 : 2)) begin
        fail($sformatf(
             "irq rose %0d cycles after the event that sets bit %0d, expected %0d",
             offset,
             bit_index,
             use_overrun ? 3 : 2
             ));
        return;
      end

      // A W1C completing in the cycle in which the set lands must lose
      next_frame();
      clear_irq();
      if (use_overrun) begin
        event_cycle = spare_cycle(0);
        env.add_beat(Rin, event_cycle, 0, 0, 16'h0202);
      end else begin
        event_cycle = env.next_t0();
      end
      write_at(`MH_REG_IRQ_STATUS, 32'h1 << bit_index, event_cycle + offset - 2);
      wait_cycles(8);
      read(`MH_REG_IRQ_STATUS, value);
      check(value[bit_index], $sformatf(
            "IRQ_STATUS bit %0d cleared by a W1C in the cycle of its set", bit_index));
      check(env.irq_prev, "irq low after a W1C lost against a set");

      // One cycle later the clear wins
      next_frame();
      clear_irq();
      if (use_overrun) begin
        event_cycle = spare_cycle(0);
        env.add_beat(Rin, event_cycle, 0, 0, 16'h0303);
      end else begin
        event_cycle = env.next_t0();
      end
      write_at(`MH_REG_IRQ_STATUS, 32'h1 << bit_index, event_cycle + offset - 1);
      wait_cycles(8);
      read(`MH_REG_IRQ_STATUS, value);
      check(!value[bit_index], $sformatf(
            "IRQ_STATUS bit %0d still set after a W1C one cycle after its set", bit_index));
      check(!env.irq_prev, "irq high after the W1C");
    endtask

    virtual task run();
      bit [31:0] enable;
      bit [31:0] wideband;
      bit [31:0] protocol;
      bit [31:0] value;

      wait_reset_done();
      if (env.num_channels >= MaxChannels || env.num_channels < 8) begin
        env.log.fatal("test needs NUM_CHANNELS from 8 to 31");
        return;
      end
      beats = new();
      env.frame.observer = beats;
      enable = 32'h1F;
      wideband = 32'h08;
      set_channels(enable, wideband, 0, 0);
      env.traffic.lead = 200;
      start_run();
      next_frame();
      check_quiet("start");
      next_frame();

      // Missing Rin, missing Sin, both, and a missing subframe 1
      void'(remove_beat(Rin, 0, 0));
      void'(remove_beat(Sin, 1, 0));
      void'(remove_beat(Rin, 2, 0));
      void'(remove_beat(Sin, 2, 0));
      void'(remove_beat(Rin, 3, 1));
      check_quiet("missing beats sent");
      next_frame();
      check_quiet("missing beats sorted");
      for (int c = 0; c < 4; c++) begin
        expect_reg(channel_reg(c, `MH_REG_CH_UNDERRUN_COUNT), 1, $sformatf(
                   "CH_UNDERRUN_COUNT of channel %0d", c));
      end
      expect_reg(channel_reg(4, `MH_REG_CH_UNDERRUN_COUNT), 0, "CH_UNDERRUN_COUNT of channel 4");
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 32'h0F, "UNDERRUN_FLAGS");
      expect_field(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_UNDERRUN, 32'h1 << `MH_IRQ_UNDERRUN,
                   "IRQ_STATUS.UNDERRUN");
      expect_reg(`MH_REG_PROTOCOL_COUNT, 0, "PROTOCOL_COUNT");
      check(!env.irq_prev, "irq high with IRQ_ENABLE clear");

      // W1C of some flags, a zero write, and irq against IRQ_ENABLE
      next_frame();
      write(`MH_REG_UNDERRUN_FLAGS, 32'h03);
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 32'h0C, "UNDERRUN_FLAGS after W1C of bits 0 and 1");
      write(`MH_REG_UNDERRUN_FLAGS, 32'h00);
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 32'h0C, "UNDERRUN_FLAGS after a zero W1C");
      write(`MH_REG_IRQ_ENABLE, 32'h1 << `MH_IRQ_UNDERRUN);
      wait_cycles(3);
      check(env.irq_prev, "irq low with UNDERRUN set and enabled");
      write(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_UNDERRUN);
      wait_cycles(3);
      check(!env.irq_prev, "irq high after UNDERRUN was cleared");
      write(`MH_REG_IRQ_ENABLE, 0);

      // Duplicates: Rin of channel 0 twice, and both streams of channel 1 in one cycle
      env.add_beat(Rin, spare_cycle(0), 0, 0, 16'h1234);
      env.add_beat(Rin, spare_cycle(1), 1, 0, 16'h2345);
      env.add_beat(Sin, spare_cycle(1), 1, 0, 16'h3456);
      check_quiet("duplicate beats");
      expect_reg(channel_reg(0, `MH_REG_CH_OVERRUN_COUNT), 1, "CH_OVERRUN_COUNT of channel 0");
      expect_reg(channel_reg(1, `MH_REG_CH_OVERRUN_COUNT), 2, "CH_OVERRUN_COUNT of channel 1");
      expect_reg(`MH_REG_OVERRUN_FLAGS, 32'h03, "OVERRUN_FLAGS");
      expect_field(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_OVERRUN, 32'h1 << `MH_IRQ_OVERRUN,
                   "IRQ_STATUS.OVERRUN");

      // Illegal channels: one beat, then one on each stream in the same cycle
      next_frame();
      env.add_beat(Rin, spare_cycle(0), env.num_channels, 0, 16'h0BAD);
      env.add_beat(Rin, spare_cycle(1), 31, 1, 16'h0BAD);
      env.add_beat(Sin, spare_cycle(1), 31, 1, 16'h0BAD);
      check_quiet("illegal beats");
      expect_reg(`MH_REG_PROTOCOL_COUNT, 3, "PROTOCOL_COUNT after three illegal beats");
      expect_field(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_PROTOCOL, 32'h1 << `MH_IRQ_PROTOCOL,
                   "IRQ_STATUS.PROTOCOL");

      // Unexpected entries count once per swap
      next_frame();
      env.add_beat(Rin, spare_cycle(0), 0, 1, 16'h1111);
      env.add_beat(Sin, spare_cycle(1), 0, 1, 16'h2222);
      env.add_beat(Rin, spare_cycle(2), 6, 0, 16'h3333);
      check_quiet("unexpected beats sent");

      // The later duplicate is the sample that leaves
      check(beats.data[Rout][0] == 16'h1234, $sformatf(
            "Rout of channel 0 is %h, expected 1234", beats.data[Rout][0]));
      check(beats.data[Rout][2] == 16'h2345, $sformatf(
            "Rout of channel 1 is %h, expected 2345", beats.data[Rout][2]));
      next_frame();
      check_quiet("unexpected beats sorted");
      expect_reg(`MH_REG_PROTOCOL_COUNT, 4,
                 "PROTOCOL_COUNT after one swap with unexpected entries");
      expect_reg(channel_reg(6, `MH_REG_CH_UNDERRUN_COUNT), 0, "CH_UNDERRUN_COUNT of channel 6");

      // Hardware set against W1C in the same cycle
      set_against_clear(`MH_IRQ_FRAME, 1'b0);
      set_against_clear(`MH_IRQ_OVERRUN, 1'b1);
      write(`MH_REG_IRQ_ENABLE, 0);
      next_frame();
      check_quiet("end");
      read(`MH_REG_PROTOCOL_COUNT, value);
      protocol = value;
      check(protocol == 4, $sformatf("PROTOCOL_COUNT %0d at the end, expected 4", protocol));
    endtask
  endclass

  // Beats in the cycle before an accepted strobe and in its T0
  class mh_tb_test_strobe_edge_beats extends mh_tb_test;
    localparam int Wide = 3;
    localparam int Narrow = 4;
    localparam int Edge = 3;
    mh_tb_last_beat_observer beats;
    longint edge_t0;
    bit [15:0] rin_old;
    bit [15:0] sin_old;
    bit [15:0] rin_new;
    bit [15:0] sin_first;
    bit [15:0] sin_second;
    bit [15:0] rin_narrow;
    bit [15:0] overrun_before[2];

    function new();
      super.new("strobe_edge_beats");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 6;
      set_watchdog(frames);
    endfunction

    function bit [15:0] sample();
      return 16'(rng.range(-8000, 8000));
    endfunction

    // Feed the hand-driven entries, skipping those already placed
    function void feed(longint first, bit skip_wide0_rin, bit skip_wide0_sin, bit skip_narrow_rin,
                       bit skip_narrow_sin);
      if (!skip_wide0_rin) env.add_beat(Rin, first, Wide, 0, sample());
      if (!skip_wide0_sin) env.add_beat(Sin, first + 4, Wide, 0, sample());
      env.add_beat(Rin, first + 8, Wide, 1, sample());
      env.add_beat(Sin, first + 12, Wide, 1, sample());
      if (!skip_narrow_rin) env.add_beat(Rin, first + 16, Narrow, 0, sample());
      if (!skip_narrow_sin) env.add_beat(Sin, first + 20, Narrow, 0, sample());
    endfunction

    function longint middle(longint t0);
      return t0 + env.period / 2;
    endfunction

    // Split pair on Rin of (Wide, 0) and an overrun pair on Sin of (Narrow, 0) from T0 on
    task edge_beats();
      longint t0;
      t0 = env.next_t0();
      edge_t0 = t0;
      rin_old = sample();
      sin_old = sample();
      rin_new = sample();
      sin_first = sample();
      sin_second = sample();
      rin_narrow = sample();
      env.regs.settle(env.now - 1);
      overrun_before[0] = env.regs.overrun_count[Wide];
      overrun_before[1] = env.regs.overrun_count[Narrow];

      // Old capture half
      feed(middle(env.frame.t0), 1'b1, 1'b1, 1'b0, 1'b0);
      env.add_beat(Rin, t0 - 1, Wide, 0, rin_old);
      env.add_beat(Sin, t0 - 1, Wide, 0, sin_old);

      // New capture half
      env.add_beat(Rin, t0, Wide, 0, rin_new);
      env.add_beat(Sin, t0, Narrow, 0, sin_first);
      env.add_beat(Sin, t0 + 1, Narrow, 0, sin_second);
      feed(middle(t0), 1'b1, 1'b0, 1'b1, 1'b1);
      env.add_beat(Rin, middle(t0) + 16, Narrow, 0, rin_narrow);
      note($sformatf("beats in T0-1 and T0 of the strobe at cycle %0d", t0));

      check_quiet("before the edge strobe");

      // Confirm the cycles of acceptance
      wait_until(t0);
      check(env.accept_cycle[Rin] == t0 - 1 && env.accept_cycle[Sin] == t0 - 1, $sformatf(
            "beats for T0-1 accepted in cycles %0d and %0d, expected %0d",
            env.accept_cycle[Rin],
            env.accept_cycle[Sin],
            t0 - 1
            ));
      wait_until(t0 + 1);
      check(env.frame.t0 == t0, $sformatf("the strobe at cycle %0d was not accepted", t0));
      check(env.accept_cycle[Rin] == t0 && env.accept_cycle[Sin] == t0, $sformatf(
            "beats for T0 accepted in cycles %0d and %0d, expected %0d",
            env.accept_cycle[Rin],
            env.accept_cycle[Sin],
            t0
            ));
      wait_until(t0 + 2);
      check(env.accept_cycle[Sin] == t0 + 1, $sformatf(
            "duplicate Sin beat accepted in cycle %0d, expected %0d", env.accept_cycle[Sin], t0 + 1
            ));
    endtask

    // Compare a delivered beat and the model's inputs of its sample
    function void expect_beat(int stream, int entry, longint after, bit [15:0] value, bit use_sin,
                              string what);
      bit [15:0] seen;
      seen = use_sin ? 16'(beats.entry_seen[stream][entry].d) : beats.data[stream][entry];
      check(beats.cycle_seen[stream][entry] > after && seen == value, $sformatf(
            "%s: %s entry %0d carried %h in cycle %0d, expected %h after cycle %0d",
            what,
            (stream == Sout) ? "Sout" : "Rout",
            entry,
            seen,
            beats.cycle_seen[stream][entry],
            value,
            after
            ));
    endfunction

    virtual task run();
      bit [31:0] enable;
      bit [31:0] wideband;
      bit in_frame;

      wait_reset_done();
      if (env.num_channels < 8) begin
        env.log.fatal("test needs NUM_CHANNELS of 8 or more");
        return;
      end
      beats = new();
      env.frame.observer = beats;
      enable = 32'h1F;
      wideband = 32'h1 << Wide;
      set_channels(enable, wideband, 0, 0);
      write(`MH_REG_IRQ_ENABLE, IrqAll);

      // Random traffic on the other channels, hand-placed beats on these two
      env.traffic.send_enable = enable & ~(32'h1 << Wide) & ~(32'h1 << Narrow);
      env.traffic.send_wideband = 0;
      start_run();
      feed(env.now + 40, 1'b0, 1'b0, 1'b0, 1'b0);

      in_frame = 1'b0;
      for (int f = 1; f <= frames; f++) begin
        if (!in_frame) wait_frames(1);
        in_frame = 1'b0;
        note($sformatf("frame %0d of %0d", f, frames));
        if (f == Edge) begin
          edge_beats();
          in_frame = 1'b1;
          continue;
        end
        if (f != Edge + 1) feed(middle(env.frame.t0), 1'b0, 1'b0, 1'b0, 1'b0);
        check_quiet($sformatf("frame %0d", f));

        // Check the halves the edge beats went to
        if (f == Edge + 1) begin
          expect_reg(channel_reg(Wide, `MH_REG_CH_OVERRUN_COUNT), 32'(overrun_before[0]),
                     "CH_OVERRUN_COUNT after a pair split by the strobe");
          expect_reg(channel_reg(Narrow, `MH_REG_CH_OVERRUN_COUNT), 32'(overrun_before[1]) + 1,
                     "CH_OVERRUN_COUNT after a pair from T0 on");
          expect_field(`MH_REG_OVERRUN_FLAGS, (32'h1 << Wide) | (32'h1 << Narrow),
                       32'h1 << Narrow, "OVERRUN_FLAGS after the edge strobe");
        end
        if (f == Edge + 2) begin
          expect_beat(Rout, 2 * Wide, edge_t0 + env.period, rin_old, 1'b0, "beat in T0-1");
          expect_beat(Sout, 2 * Wide, edge_t0 + env.period, sin_old, 1'b1, "beat in T0-1");
        end
        if (f == Edge + 3) begin
          expect_beat(Rout, 2 * Wide, edge_t0 + 2 * env.period, rin_new, 1'b0, "beat in T0");
          expect_beat(Rout, 2 * Narrow, edge_t0 + 2 * env.period, rin_narrow, 1'b0,
                      "Rin after the T0 pair");
          expect_beat(Sout, 2 * Narrow, edge_t0 + 2 * env.period, sin_second, 1'b1,
                      "later beat of the T0 pair");
        end
      end

      // The hand-placed entries were never missing
      env.regs.settle(env.now - 1);
      check(env.regs.underrun_count[Wide] == 0 && env.regs.underrun_count[Narrow] == 0,
            "a hand-placed entry was missing");
      expect_reg(channel_reg(Wide, `MH_REG_CH_UNDERRUN_COUNT), 0, "CH_UNDERRUN_COUNT");
      expect_reg(channel_reg(Narrow, `MH_REG_CH_UNDERRUN_COUNT), 0, "CH_UNDERRUN_COUNT");
    endtask
  endclass

  // Early strobes are ignored and a missing strobe stalls the schedule
  class mh_tb_test_strobe_errors extends mh_tb_test;
    bit [31:0] enable;
    bit [31:0] wideband;

    function new();
      super.new("strobe_errors");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 16;
      set_watchdog(frames);
    endfunction

    function bit remove_beat(int stream, int channel, int subframe);
      for (int i = env.source[stream].queue.size() - 1; i >= 0; i--) begin
        if (env.source[stream].queue[i].user == {5'(channel), 1'(subframe)}) begin
          env.source[stream].queue.delete(i);
          return 1'b1;
        end
      end
      fail($sformatf("no queued beat for channel %0d subframe %0d", channel, subframe));
      return 1'b0;
    endfunction

    task next_frame();
      wait_frames(1);
      note($sformatf("frame %0d", frame_number()));
    endtask

    virtual task run();
      longint early;
      longint t0;
      longint last;
      longint missing;
      bit [31:0] overrun_before[MaxChannels];
      bit [31:0] frame_count;
      bit [31:0] value;

      wait_reset_done();
      enable   = 32'h07;
      wideband = 32'h02;
      set_channels(enable, wideband, 0, 0);
      write(`MH_REG_IRQ_ENABLE, 32'h1 << `MH_IRQ_STROBE_ERR);
      env.traffic.lead = env.slot_first + 3 * env.slot_pitch + 50;
      last = env.last_slot_offset();
      start_run();
      next_frame();
      next_frame();
      check_quiet("normal frames");

      // Early strobe among the slots, with a beat in its T0
      next_frame();
      t0 = env.frame.t0;
      early = t0 + env.slot_first + 3 * env.slot_pitch;
      env.extra_strobe(t0 + 2);
      env.extra_strobe(early - 1);
      void'(remove_beat(Sin, 2, 0));
      env.add_beat(Sin, early, 2, 0, 16'h4321);
      env.traffic.send_enable = 0;
      wait_until(early + 1);
      check(env.accept_cycle[Sin] == early, "the beat in the ignored T0 was not accepted then");
      check_quiet("early strobes");
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 2, "STROBE_ERR_COUNT");
      expect_reg(`MH_REG_FRAME_COUNT, 3, "FRAME_COUNT");
      expect_field(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_STROBE_ERR, 32'h1 << `MH_IRQ_STROBE_ERR,
                   "IRQ_STATUS.STROBE_ERR");
      check(env.irq_prev, "irq low with STROBE_ERR set and enabled");
      write(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_STROBE_ERR);
      next_frame();
      check_quiet("after the early strobes");
      expect_reg(channel_reg(2, `MH_REG_CH_UNDERRUN_COUNT), 0,
                 "CH_UNDERRUN_COUNT of channel 2 with its Sin beat in the ignored T0");

      // Exact acceptance boundary, with every channel off from strobe 5 so the engine is idle
      write(`MH_REG_CH_ENABLE, 0);
      next_frame();
      next_frame();
      check(frame_number() == 6, "strobe count is off");
      env.stop_strobes();
      t0 = env.frame.t0;
      env.extra_strobe(t0 + last - 1);
      env.extra_strobe(t0 + last + 5);
      wait_until(t0 + last + 8);
      check(env.frame.t0 == t0 + last + 6, "strobe after the last slot was not accepted");
      t0 = env.frame.t0;
      env.extra_strobe(t0 + last);
      wait_until(t0 + last + 3);
      check(env.frame.t0 == t0 + last + 1,
            "strobe in the first cycle after the last slot was not accepted");
      wait_cycles(env.period / 2);
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 3, "STROBE_ERR_COUNT after the boundary strobes");
      expect_reg(`MH_REG_FRAME_COUNT, 8, "FRAME_COUNT after the boundary strobes");

      // Resume normal traffic
      write(`MH_REG_CH_ENABLE, enable);
      env.traffic.send_enable = enable;
      start_run();
      next_frame();
      next_frame();
      check_quiet("resumed");

      // Missing strobe: the capture frame runs on and every entry is written twice
      next_frame();
      for (int c = 0; c < env.num_channels; c++) begin
        read(channel_reg(c, `MH_REG_CH_OVERRUN_COUNT), value);
        overrun_before[c] = value;
      end
      read(`MH_REG_FRAME_COUNT, frame_count);
      missing = env.strobe_next;
      env.suppress_strobe(missing);
      note($sformatf("no strobe at cycle %0d", missing));
      wait_until(missing + env.period / 2);
      check_quiet("missing strobe");
      check(env.frame.t0 < missing, "a strobe was accepted where none was sent");
      expect_reg(`MH_REG_FRAME_COUNT, frame_count, "FRAME_COUNT with the strobe missing");
      for (int c = 0; c < env.num_channels; c++) begin
        expect_reg(channel_reg(c, `MH_REG_CH_OVERRUN_COUNT),
                   overrun_before[c] + (enable[c] ? 2 * (1 + wideband[c]) : 0), $sformatf(
                   "CH_OVERRUN_COUNT of channel %0d after the missing strobe", c));
      end
      next_frame();
      check_quiet("after the missing strobe");
      next_frame();
      check_quiet("end");
      expect_reg(`MH_REG_FRAME_COUNT, frame_count + 2, "FRAME_COUNT at the end");
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 3, "STROBE_ERR_COUNT at the end");
    endtask
  endclass

  // Long and random output stalls: drops and late handshakes, slots unmoved
  class mh_tb_test_long_stall extends mh_tb_test;
    bit [31:0] enable;
    bit [31:0] wideband;
    bit [31:0] late_sout_base;
    bit [31:0] late_rout_base;
    bit [31:0] drops_base;

    function new();
      super.new("long_stall");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 14);
      set_watchdog(frames);
    endfunction

    function bit entry_valid(int entry);
      return enable[entry/2] && (entry % 2 == 0 || wideband[entry/2]);
    endfunction

    function longint slot(int entry);
      return env.frame.t0 + env.slot_first + entry * env.slot_pitch;
    endfunction

    task read_counts(output bit [31:0] late_sout, output bit [31:0] late_rout,
                     output bit [31:0] drops);
      bit [31:0] value;
      read(`MH_REG_LATE_SOUT_COUNT, late_sout);
      read(`MH_REG_LATE_ROUT_COUNT, late_rout);
      drops = 0;
      for (int c = 0; c < env.num_channels; c++) begin
        read(channel_reg(c, `MH_REG_CH_DROP_COUNT), value);
        drops += value;
      end
    endtask

    // Compare the frame's late and drop counts with the stall placed in it
    task expect_counts(string label, bit [31:0] late_sout, bit [31:0] late_rout, bit [31:0] drops);
      bit [31:0] late_sout_now;
      bit [31:0] late_rout_now;
      bit [31:0] drops_now;
      read_counts(late_sout_now, late_rout_now, drops_now);
      check(
          late_sout_now - late_sout_base == late_sout, $sformatf(
          "%s: %0d late Sout beats, expected %0d", label, late_sout_now - late_sout_base, late_sout
          ));
      check(
          late_rout_now - late_rout_base == late_rout, $sformatf(
          "%s: %0d late Rout beats, expected %0d", label, late_rout_now - late_rout_base, late_rout
          ));
      check(drops_now - drops_base == drops, $sformatf(
            "%s: %0d drops, expected %0d", label, drops_now - drops_base, drops));
    endtask

    virtual task run();
      int valid_entries;
      longint samples;
      longint delivered;
      bit [31:0] late_sout;
      bit [31:0] late_rout;
      bit [31:0] drops;

      wait_reset_done();
      enable   = channel_mask();
      wideband = 32'h5555_5555 & channel_mask();
      set_channels(enable, wideband, 0, 0);
      start_run();
      samples = popcount(enable) + popcount(enable & wideband);

      for (int f = 1; f <= frames; f++) begin
        wait_frames(1);
        note($sformatf("frame %0d of %0d", f, frames));
        case (f)
          // Sout held from before slot 0 to just after slot 3
          3: env.sink[Sout].add_stall(slot(0) - 5, slot(3) + 1);

          // Both streams held over the whole slot table
          4: begin
            env.sink[Sout].add_stall(slot(0) - 2, slot(2 * env.num_channels - 1) + 3);
            env.sink[Rout].add_stall(slot(0) - 2, slot(2 * env.num_channels - 1) + 3);
          end

          // A stall across the strobe
          5: begin
            env.sink[Sout].add_stall(slot(2 * env.num_channels - 1) - 2 * env.slot_pitch,
                                     env.next_t0() + env.slot_first + 2 * env.slot_pitch);
          end

          // One cycle of stall in the slot cycle
          7: env.sink[Rout].add_stall(slot(2), slot(2) + 1);

          // Random stalls from here on
          9: begin
            env.sink[Sout].ready_permille = 500;
            env.sink[Rout].ready_permille = 700;
          end
          default: ;
        endcase
        read_counts(late_sout_base, late_rout_base, drops_base);
        check_quiet($sformatf("frame %0d", f));
        case (f)
          3: begin
            valid_entries = 0;
            for (int k = 1; k <= 3; k++) valid_entries += entry_valid(k);
            expect_counts("stall over three slots", 1, 0, valid_entries);
          end
          4: expect_counts("stall over the frame", 1, 1, 32'(2 * (samples - 1)));
          7: expect_counts("one cycle of stall", 0, 1, 0);
          default: ;
        endcase
      end

      // Every processed sample is either delivered or counted as dropped
      env.sink[Sout].ready_permille = 1000;
      env.sink[Rout].ready_permille = 1000;
      wait_frames(1);
      check_quiet("drained");
      read_counts(late_sout, late_rout, drops);
      delivered = env.frame.beats_delivered[Sout] + env.frame.beats_delivered[Rout];
      note($sformatf(
           "%0d beats delivered, %0d dropped, %0d late", delivered, drops, late_sout + late_rout));
      check(delivered + drops == 2 * samples * frames, $sformatf(
            "%0d delivered and %0d dropped, expected %0d samples on two streams",
            delivered,
            drops,
            2 * samples * frames
            ));
      check(env.frame.slot_variation() == 0, "a slot moved under stalls");
    endtask
  endclass

  // Smallest sizes, every channel wideband, many frames
  class mh_tb_test_small_wideband extends mh_tb_test;
    function new();
      super.new("small_wideband");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 300);
      set_watchdog(frames);
    endfunction

    virtual task run();
      bit [31:0] all;
      bit [31:0] load;
      bit [31:0] load_max;
      longint samples;

      if (!require_sizes(2, 8, 4, 2)) return;
      wait_reset_done();
      all = channel_mask();
      use_plant(0, FarWhite, -15.0, 6.0, 0.25, 1'b1, 50.0);
      use_plant(1, FarWhite, -15.0, 12.0, 0.1, 1'b1, 50.0);
      set_channels(all, all, 0, 0);
      expect_config_at(1, all, all);
      start_run();
      mark_deliveries();
      load_max = 0;
      for (int f = 1; f <= frames; f++) begin
        wait_frames(1);
        if (f % 50 == 0) note($sformatf("frame %0d of %0d", f, frames));
        if (f % 25 == 0) begin
          env.sink[Sout].ready_permille = (f % 50 == 0) ? 1000 : 600;
          env.sink[Rout].ready_permille = (f % 50 == 0) ? 1000 : 700;
        end
        if (f % 10 == 0 || f == frames) begin
          check_quiet($sformatf("frame %0d", f));
          read(`MH_REG_FRAME_LOAD, load);
          if (load > load_max) load_max = load;
        end
      end
      note($sformatf("largest FRAME_LOAD %0d cycles in a %0d-cycle frame", load_max, env.period));
      check(load_max > 0 && load_max < env.period, "FRAME_LOAD out of range");
      expect_reg(`MH_REG_FRAME_COUNT, 32'(frames), "FRAME_COUNT");
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 0, "STROBE_ERR_COUNT");
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 0, "UNDERRUN_FLAGS");
      samples = 2 * popcount(all);
      check(
          env.frame.beats_delivered[Sout] + env.frame.beats_dropped[Sout] == (frames - 1) * samples,
          "Sout beats lost");
    endtask
  endclass

  // Strobes against the engine's busy time at the smallest sizes
  class mh_tb_test_busy_strobe extends mh_tb_test;
    localparam longint IgnoredOffset = 40;
    localparam longint Margin = 50;
    localparam longint AcceptGap = 60;

    bit [31:0] all;
    longint frames_sent;

    function new();
      super.new("busy_strobe");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 10;
      set_watchdog(frames);
    endfunction

    // Remove the last queued beat of an entry and return its data
    function bit take_beat(int stream, int channel, int subframe, output bit [15:0] data);
      data = 0;
      for (int i = env.source[stream].queue.size() - 1; i >= 0; i--) begin
        if (env.source[stream].queue[i].user == {5'(channel), 1'(subframe)}) begin
          data = env.source[stream].queue[i].data;
          env.source[stream].queue.delete(i);
          return 1'b1;
        end
      end
      fail($sformatf("no queued beat for channel %0d subframe %0d", channel, subframe));
      return 1'b0;
    endfunction

    function mh_tb_apb_op read_at(bit [11:0] addr, longint target);
      if (target < env.now + 2) fail($sformatf("cannot place a read at cycle %0d any more", target));
      return env.queue_apb(1'b0, addr, 0, target);
    endfunction

    task check_busy(mh_tb_apb_op op, bit expected, string label);
      wait_done(op);
      check(op.done_cycle == op.target, $sformatf(
            "%s: STATUS read completed in cycle %0d, wanted %0d", label, op.done_cycle, op.target));
      check(op.rdata[1] == expected, $sformatf(
            "%s: STATUS.ENGINE_BUSY read %0d in cycle %0d, expected %0d",
            label,
            op.rdata[1],
            op.done_cycle,
            expected
            ));
    endtask

    task next_frame();
      wait_frames(1);
      frames_sent++;
      note($sformatf("frame %0d at T0 %0d", frame_number(), env.frame.t0));
    endtask

    // Close a frame: quiet register check and one beat per entry
    task close_frame(string label);
      check_quiet(label);
      check_deliveries(label);
    endtask

    task read_load(string label, output longint load);
      bit [31:0] value;
      read(`MH_REG_FRAME_LOAD, value);
      load = longint'(value[15:0]);
      note($sformatf("%s: FRAME_LOAD %0d cycles", label, load));
    endtask

    virtual task run();
      longint load;
      longint t0;
      longint ignored_t0;
      longint accepted_t0;
      bit [15:0] data;
      mh_tb_apb_op early_read;
      mh_tb_apb_op late_read;

      if (!require_sizes(2, 8, 4, 2)) return;
      wait_reset_done();
      all = channel_mask();
      frames_sent = 0;
      use_plant(0, FarWhite, -15.0, 6.0, 0.25, 1'b1, 50.0);
      use_plant(1, FarWhite, -15.0, 12.0, 0.1, 1'b1, 50.0);
      set_channels(all, all, 0, 0);
      write(`MH_REG_IRQ_ENABLE, 32'h1 << `MH_IRQ_STROBE_ERR);
      expect_config_at(1, all, all);

      // Keep the beats of each interval clear of the engine's busy time
      env.traffic.lead = int'(env.period / 4);
      start_run();

      // Settle on the nominal schedule
      next_frame();
      check_quiet("frame 1");
      mark_deliveries();
      for (int f = 2; f <= 3; f++) begin
        next_frame();
        close_frame($sformatf("frame %0d", f));
      end
      read_load("frame 3", load);
      check(IgnoredOffset > env.last_slot_offset(), "ignored strobe is not after the last slot");
      if (load < IgnoredOffset + Margin) begin
        fail($sformatf("FRAME_LOAD %0d leaves less than %0d cycles after the strobe at T0+%0d",
                       load, Margin, IgnoredOffset));
        return;
      end
      env.frame.busy_cycles = load;

      // Strobe inside the busy time, with a Sin beat in its T0
      next_frame();
      t0 = env.frame.t0;
      ignored_t0 = t0 + IgnoredOffset;
      note($sformatf("strobe at T0+%0d, cycle %0d, engine busy to T0+%0d", IgnoredOffset,
                     ignored_t0, load));
      if (take_beat(Sin, 1, 1, data)) env.add_beat(Sin, ignored_t0, 1, 1, data);
      early_read = read_at(`MH_REG_STATUS, ignored_t0 - 10);
      late_read = read_at(`MH_REG_STATUS, ignored_t0 + 10);
      env.extra_strobe(ignored_t0 - 1);
      check_busy(early_read, 1'b1, "before the busy strobe");
      check_busy(late_read, 1'b1, "after the busy strobe");
      check(env.accept_cycle[Sin] == ignored_t0, "the beat in the ignored T0 was not accepted then");
      check(env.frame.t0 == t0, "the model took the strobe inside the busy time");
      close_frame("busy strobe");
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 1, "STROBE_ERR_COUNT after the busy strobe");
      expect_reg(`MH_REG_FRAME_COUNT, 32'(frames_sent), "FRAME_COUNT after the busy strobe");
      expect_field(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_STROBE_ERR, 32'h1 << `MH_IRQ_STROBE_ERR,
                   "IRQ_STATUS.STROBE_ERR");
      check(env.irq_prev, "irq low with STROBE_ERR set and enabled");
      write(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_STROBE_ERR);
      read_load("frame 4", load);
      check(load >= IgnoredOffset + Margin, $sformatf(
            "FRAME_LOAD %0d of the frame with the busy strobe ends within %0d cycles of it",
            load,
            Margin
            ));
      env.frame.busy_cycles = load;

      // Early strobe once the engine is idle, fed with its own beats
      next_frame();
      t0 = env.frame.t0;
      accepted_t0 = t0 + load + AcceptGap;
      note($sformatf("strobe at T0+%0d, cycle %0d", load + AcceptGap, accepted_t0));
      check(t0 + env.traffic.lead > accepted_t0 + 2,
            "the interval beats start before the early strobe");
      env.traffic.make_interval(env.now + 2, accepted_t0 - 2, env.source[Rin], env.source[Sin]);
      early_read = read_at(`MH_REG_STATUS, accepted_t0 - 10);
      env.extra_strobe(accepted_t0 - 1);
      check_busy(early_read, 1'b0, "before the early strobe");
      wait_until(accepted_t0 + 2);
      check(env.frame.t0 == accepted_t0, "the model ignored the strobe after the busy time");
      check_deliveries("frame 5");
      frames_sent++;
      close_frame("early strobe");
      expect_reg(`MH_REG_FRAME_COUNT, 32'(frames_sent), "FRAME_COUNT after the early strobe");
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 1, "STROBE_ERR_COUNT after the early strobe");

      // Back on the nominal schedule
      while (frames_sent < frames) begin
        next_frame();
        close_frame($sformatf("frame %0d", frame_number()));
      end
      expect_reg(`MH_REG_FRAME_COUNT, 32'(frames_sent), "FRAME_COUNT at the end");
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 1, "STROBE_ERR_COUNT at the end");
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 0, "UNDERRUN_FLAGS at the end");
      expect_reg(`MH_REG_OVERRUN_FLAGS, 0, "OVERRUN_FLAGS at the end");
    endtask
  endclass

  // Frame load with every channel wideband at the shipped sizes
  class mh_tb_test_frame_load_wb extends mh_tb_test;
    function new();
      super.new("frame_load_wb");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 4);
      set_watchdog(frames);
    endfunction

    virtual task run();
      bit [31:0] all;
      bit [31:0] load;
      longint passes;
      longint pass_sum;

      if (!require_sizes(ShippedChannels, ShippedTaps, ShippedFirst, ShippedPitch)) return;
      wait_reset_done();
      all = channel_mask();
      for (int c = 0; c < env.num_channels; c += 2) begin
        use_plant(c, FarWhite, -15.0, 6.0 + real'(c % 10), real'(c), 1'b1, 50.0);
      end
      set_channels(all, all, 0, 0);
      start_run();
      passes   = 2 * popcount(all);
      pass_sum = passes * env.max_taps / 2;
      for (int f = 1; f <= frames; f++) begin
        wait_frames(1);
        check_quiet($sformatf("frame %0d", f));
        read(`MH_REG_FRAME_LOAD, load);
        note($sformatf(
             "frame %0d: FRAME_LOAD %0d cycles, %0d above the %0d cycles of %0d passes, budget %0d, target %0d",
             f,
             load,
             longint'(load) - pass_sum,
             pass_sum,
             passes,
             LoadBudget,
             LoadTarget
             ));
        check(load <= LoadTarget, $sformatf("FRAME_LOAD %0d above the target %0d", load, LoadTarget
              ));
        check(load > pass_sum, $sformatf("FRAME_LOAD %0d below the pass time %0d", load, pass_sum));
      end
    endtask
  endclass

  // Detector, tone and processor results of the model over a run
  class mh_tb_tail_tally extends mh_tb_observer;
    mh_tb_frame frame;
    bit [31:0] talkers;
    longint talk_samples;
    longint talk_frames;
    longint talk_frame_last;
    longint talker_frames;
    longint talker_frame_last;
    longint nlp_disables;
    longint canceller_disables;
    longint gate_samples;
    longint noise_samples;
    bit tone_off_last[MaxChannels];
    bit reversal_last[MaxChannels];

    // Processor channels, each followed from its last restart, clear, bypass or processor disable
    bit [31:0] watched;
    longint settle_frames;
    longint gate_records[MaxChannels];
    longint mixed_records[MaxChannels];
    longint noise_records[MaxChannels];
    longint restarts_seen[MaxChannels];
    longint clears_seen[MaxChannels];
    longint steady_since[MaxChannels];
    longint steady_longest[MaxChannels];
    bit steady_gated[MaxChannels];
    longint steady_misses[MaxChannels];

    function new(mh_tb_frame frame, bit [31:0] talkers, bit [31:0] watched = 0,
                 longint settle_frames = 0);
      this.frame = frame;
      this.talkers = talkers;
      this.watched = watched;
      this.settle_frames = settle_frames;
      talk_samples = 0;
      talk_frames = 0;
      talk_frame_last = -1;
      talker_frames = 0;
      talker_frame_last = -1;
      nlp_disables = 0;
      canceller_disables = 0;
      gate_samples = 0;
      noise_samples = 0;
      for (int c = 0; c < MaxChannels; c++) begin
        tone_off_last[c] = 1'b0;
        reversal_last[c] = 1'b0;
        gate_records[c] = 0;
        mixed_records[c] = 0;
        noise_records[c] = 0;
        restarts_seen[c] = 0;
        clears_seen[c] = 0;
        steady_since[c] = 0;
        steady_longest[c] = 0;
        steady_gated[c] = 1'b0;
        steady_misses[c] = 0;
      end
    endfunction

    // End the channel's undisturbed stretch at the given frame
    function void end_steady(int channel, longint now);
      longint length;
      length = now - steady_since[channel];
      if (length > steady_longest[channel]) steady_longest[channel] = length;
      if (settle_frames > 0 && length >= settle_frames && !steady_gated[channel]) begin
        steady_misses[channel]++;
      end
      steady_since[channel] = now;
      steady_gated[channel] = 1'b0;
    endfunction

    function void watch_processor(int channel, mh_ref_result_t result);
      bit disturbed;
      disturbed = frame.restarts[channel] != restarts_seen[channel] ||
          frame.clear_requests[channel] != clears_seen[channel] || result.diverge_event ||
          !result.nlp.on;
      restarts_seen[channel] = frame.restarts[channel];
      clears_seen[channel] = frame.clear_requests[channel];
      if (disturbed) end_steady(channel, frame.frames_accepted);

      if (result.nlp.gate) begin
        gate_records[channel]++;
        steady_gated[channel] = 1'b1;
      end
      if (result.nlp.w < 65536) mixed_records[channel]++;
      if (result.nlp.w == 0) noise_records[channel]++;
    endfunction

    virtual function void processed(int channel, int subframe, mh_ref_result_t result);
      bit reversal;
      if (result.dt) begin
        talk_samples++;
        if (frame.frames_accepted != talk_frame_last) talk_frames++;
        talk_frame_last = frame.frames_accepted;
        if (talkers[channel] && frame.frames_accepted != talker_frame_last) talker_frames++;
        if (talkers[channel]) talker_frame_last = frame.frames_accepted;
      end

      // Count rising edges, since a tone holds its flags for many samples
      reversal = result.reversal && result.tone_off;
      if (result.tone_off && !tone_off_last[channel]) nlp_disables++;
      if (reversal && !reversal_last[channel]) canceller_disables++;
      tone_off_last[channel] = result.tone_off;
      reversal_last[channel] = reversal;

      if (result.nlp.gate && result.nlp.fit) gate_samples++;
      if (result.nlp.w == 0 && result.nlp.fit) noise_samples++;
      if (watched[channel]) watch_processor(channel, result);
    endfunction
  endclass

  // Slot stability over 2,000 frames of mixed traffic
  class mh_tb_test_slot_2000 extends mh_tb_test;
    localparam int EdgeBefore = 0;
    localparam int EdgeAt = 1;
    localparam int EdgeAfter = 2;
    localparam int TalkFarFrame = 600;
    localparam int TalkNearFrame = 700;
    localparam real NearDbfs = -10.0;
    localparam real ToneDbfs = -12.0;
    localparam real ReversalMs = 100.0;
    localparam bit [31:0] ToneTiming = 32'h000C_0803;
    localparam int SilenceFirstFrame = 800;
    localparam int SilenceLastFrame = 1000;

    // The whole run is 250 ms, so a processor channel counts as settled after 200 ms without a
    // restart, clear, bypass or processor disable. That is room for a first fit, which needs
    // 64 ms of far-quiet samples and one 10 ms block, and for a talk spurt after it.
    localparam int SettledFrames = 1600;

    bit [31:0] enable;
    bit [31:0] wideband;
    bit [31:0] freeze;
    bit [31:0] bypass;
    bit [31:0] nlp_enable;
    bit [31:0] tone_enable;
    bit [31:0] voice;
    bit [31:0] voice_wideband;
    bit [31:0] voice_nlp;
    bit [31:0] voice_tone;
    int talk_channels[$];
    int tone_channels[$];
    int tone_paths[$];
    int tone_frames[$];
    int noise_channels[$];
    int talk_start_frames[$];
    bit [31:0] processors;
    mh_tb_tail_tally tally;
    mh_tb_apb_op placed[$];
    longint edge_reads[3];
    longint edge_writes[3];
    longint toggles[string];
    longint long_stalls;

    function new();
      super.new("slot_2000");
      foreach (edge_reads[i]) begin
        edge_reads[i]  = 0;
        edge_writes[i] = 0;
      end
      long_stalls = 0;

      // Voice channels keep their enable and mode for the whole run
      talk_channels = '{3, 11, 19};
      tone_channels = '{5, 13, 21};
      tone_paths = '{ToneRin, ToneRin, ToneSin};
      tone_frames = '{760, 300, 500};
      noise_channels = '{1, 9, 17, 25, 29};
      voice_wideband = 32'h0200_2A00;
      voice = 0;
      voice_tone = 0;
      foreach (talk_channels[i]) voice[talk_channels[i]] = 1'b1;
      foreach (tone_channels[i]) voice_tone[tone_channels[i]] = 1'b1;
      foreach (noise_channels[i]) voice[noise_channels[i]] = 1'b1;
      voice = voice | voice_tone;
      voice_nlp = voice;
      processors = 0;
      foreach (noise_channels[i]) processors[noise_channels[i]] = 1'b1;
      processors[tone_channels[0]] = 1'b1;
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 2000);
      set_watchdog(frames + frames / 8);
    endfunction

    function void count(string what);
      if (!toggles.exists(what)) toggles[what] = 0;
      toggles[what]++;
    endfunction

    function bit bitmap_register(bit [11:0] addr);
      bit [11:0] word;
      word = addr & 12'hFFC;
      return word == `MH_REG_CH_ENABLE || word == `MH_REG_CH_WIDEBAND ||
          word == `MH_REG_CH_FREEZE || word == `MH_REG_CH_BYPASS || word == `MH_REG_CH_CLEAR ||
          word == `MH_REG_CH_NLP_ENABLE || word == `MH_REG_CH_TONE_ENABLE;
    endfunction

    function bit tail_register(bit [11:0] addr);
      bit [11:0] word;
      word = addr & 12'hFFC;
      return env.regs.sh_mask.exists(word) && word >= `MH_REG_DTD_GEIGEL &&
          word <= `MH_REG_TONE_SINE;
    endfunction

    // Detector, processor and tone settings under which the voice channels still work. The
    // tone registers that tune the filters keep their reset values.
    function bit [31:0] tail_value(bit [11:0] addr);
      case (addr & 12'hFFC)
        `MH_REG_DTD_GEIGEL: return {16'(rng.range(100, 400)), 16'(rng.range('h3000, 'h5000))};
        `MH_REG_DTD_NCC: begin
          return {8'(rng.range(3, 6)), 4'(rng.range(7, 10)), 4'(rng.range(5, 8)),
                  16'(rng.range('hA000, 'hE000))};
        end
        `MH_REG_EPC_DETECT: return {16'(rng.range(200, 800)), 16'(rng.range('h0400, 'h0A00))};
        `MH_REG_EPC_BOOST: return {16'(rng.range(400, 3200)), 16'(rng.range('h4000, 'hC000))};
        `MH_REG_DIVERGE: return {16'(rng.range(400, 1600)), 16'(-rng.range('h0400, 'h0800))};
        RegFineStep: return {16'(rng.range(512, 2048)), 16'(rng.range('h0C00, 'h3000))};
        RegFineRise: return {16'h0000, 16'(rng.range('h0040, 'h0180))};
        `MH_REG_NLP_GATE: return {16'(rng.range('h0100, 'h0800)), 16'(rng.range('h0A00, 'h1200))};
        `MH_REG_NLP_RAMP: return {16'(rng.range('h0400, 'h1000)), 16'(rng.range('h0100, 'h0400))};
        `MH_REG_NLP_BACKGROUND: return {16'(rng.range(16, 64)), 8'h00, 8'(rng.range(4, 10))};
        `MH_REG_NLP_CNG: return {16'h0000, 16'(rng.next())};
        `MH_REG_TONE_LEVEL: return {16'(rng.range('h3000, 'h5000)), 16'(rng.range('h1800, 'h2400))};
        `MH_REG_TONE_TIMING: begin
          return {8'h00, 8'(rng.range(12, 13)), 8'(rng.range(7, 8)), 8'(rng.range(2, 4))};
        end
        `MH_REG_TONE_RELEASE: return 32'(rng.range(15, 40));
        default: return env.regs.sh_reset[addr&12'hFFC];
      endcase
    endfunction

    function bit [11:0] tail_addr();
      bit [11:0] words[$];
      words = '{`MH_REG_DTD_GEIGEL, `MH_REG_DTD_NCC, `MH_REG_EPC_DETECT, `MH_REG_EPC_BOOST,
                `MH_REG_DIVERGE, RegFineStep, RegFineRise, `MH_REG_NLP_GATE, `MH_REG_NLP_RAMP,
                `MH_REG_NLP_BACKGROUND, `MH_REG_NLP_CNG, `MH_REG_TONE_LEVEL, `MH_REG_TONE_TIMING,
                `MH_REG_TONE_RELEASE, `MH_REG_TONE_COEF, `MH_REG_TONE_BLOCK, `MH_REG_TONE_ROT_NB,
                `MH_REG_TONE_ROT_WB, `MH_REG_TONE_SINE};
      return words[rng.below(words.size())];
    endfunction

    // One channel's enable, mode, freeze, bypass or clear, a W1C or another register
    function void config_write(output bit [11:0] addr, output bit [31:0] data);
      int channel;
      do channel = int'(rng.below(env.num_channels)); while (voice[channel]);
      case (rng.below(
          12
      ))
        0: begin
          enable[channel] = rng.chance(850);
          addr = `MH_REG_CH_ENABLE;
          data = enable;
          env.traffic.send_enable = enable;
          count("enable");
        end
        1: begin
          wideband[channel] = rng.chance(500);
          addr = `MH_REG_CH_WIDEBAND;
          data = wideband;
          env.traffic.send_wideband = wideband;
          count("wideband");
        end
        2: begin
          freeze[channel] = rng.chance(200);
          addr = `MH_REG_CH_FREEZE;
          data = freeze;
          count("freeze");
        end
        3: begin
          bypass[channel] = rng.chance(150);
          addr = `MH_REG_CH_BYPASS;
          data = bypass;
          count("bypass");
        end
        4: begin
          addr = `MH_REG_CH_CLEAR;
          data = 32'h1 << channel;
          count("clear");
        end
        5: begin
          case (rng.below(
              4
          ))
            0: addr = `MH_REG_IRQ_STATUS;
            1: addr = `MH_REG_UNDERRUN_FLAGS;
            2: addr = `MH_REG_OVERRUN_FLAGS;
            default: addr = `MH_REG_DROP_FLAGS;
          endcase
          data = rng.next();
          count("W1C");
        end
        6: begin
          if (rng.chance(500)) begin
            nlp_enable = (rng.next() & ~voice | voice_nlp) & channel_mask();
            addr = `MH_REG_CH_NLP_ENABLE;
            data = nlp_enable;
            count("nlp_enable");
          end else begin
            tone_enable = (rng.next() & rng.next() & ~voice | voice_tone) & channel_mask();
            addr = `MH_REG_CH_TONE_ENABLE;
            data = tone_enable;
            count("tone_enable");
          end
        end
        7: begin
          addr = tail_addr();
          data = tail_value(addr);
          count("detector");
        end
        default: begin
          // Redraw a zero FAR_FLOOR. It makes silence count as far-end talk on every channel, so
          // no processor sees a far-quiet sample and none can fit its comfort noise.
          do random_write(addr, data);
          while (bitmap_register(addr) || ((addr & 12'hFFC) == `MH_REG_FAR_FLOOR && data == 0));
          if (tail_register(addr)) data = tail_value(addr);
          count("other");
        end
      endcase
    endfunction

    // Transfer that must complete in the given cycle
    function void place(bit write, longint target);
      bit [11:0] addr;
      bit [31:0] data;
      if (write) config_write(addr, data);
      else begin
        addr = random_addr();
        data = 0;
      end
      placed.push_back(env.queue_apb(write, addr, data, target));
    endfunction

    // Random transfers over the frame, then the strobe edge_cycle
    task frame_transfers(longint t0);
      longint targets[$];
      longint first;
      longint last;
      longint edge_cycle;
      int kind;

      first = env.now + 4;
      last  = t0 - 4;
      if (last > first) begin
        repeat (rng.range(0, 10)) targets.push_back(first + longint'(rng.below(int'(last - first))));
      end
      targets.sort();
      for (int i = 1; i < targets.size(); i++) begin
        if (targets[i] < targets[i-1] + 2) targets[i] = targets[i-1] + 2;
      end
      foreach (targets[i]) if (targets[i] <= last) place(rng.chance(300), targets[i]);

      // One transfer in T0-1 or T0, sometimes another just after
      if (t0 - 1 > env.now + 3) begin
        kind = rng.chance(500) ? EdgeBefore : EdgeAt;
        edge_cycle = (kind == EdgeBefore) ? t0 - 1 : t0;
        if (rng.chance(400)) begin
          place(1'b1, edge_cycle);
          edge_writes[kind]++;
        end else begin
          place(1'b0, edge_cycle);
          edge_reads[kind]++;
        end
        if (rng.chance(300)) begin
          place(1'b0, edge_cycle + 2);
          edge_reads[EdgeAfter]++;
        end
      end

      // Every transfer completes in its cycle
      if (placed.size() > 0) wait_until(placed[$].target + 1);
      foreach (placed[i]) begin
        check(placed[i].done && placed[i].done_cycle == placed[i].target, $sformatf(
              "transfer to %s completed in cycle %0d, wanted %0d",
              mh_tb_hex(
                  32'(placed[i].addr)
              ),
              placed[i].done_cycle,
              placed[i].target
              ));
      end
      placed.delete();
    endtask

    // Far-end spurts that start with a pause long enough for a first comfort-noise fit
    function void noise_plant(int channel, real erl_db);
      mh_plant_channel plant;
      use_plant(channel, FarSpurts, -15.0, erl_db, 2.0 + real'(channel % 5), voice_wideband[channel],
                45.0);
      plant = plant_of(channel);
      if (plant == null) return;
      plant.spurt_min_s = 0.05;
      plant.spurt_max_s = 0.08;
      plant.pause_min_s = 0.05;
      plant.pause_max_s = 0.1;
      plant.far_on = 1'b0;
      plant.far_left = $rtoi(0.09 * plant.fs);
    endfunction

    // Far end silent from the restart, then a talker with its own spurts and pauses over a
    // white or coloured background
    function void talker_plant(int index);
      mh_tb_plant_source source;
      int channel;
      channel = noise_channels[index];
      use_plant(channel, FarSilence, -15.0, 20.0, 2.0 + real'(channel % 5), voice_wideband[channel],
                45.0);
      if (index % 2 == 1 && $cast(source, env.traffic.source[channel])) begin
        source.cfg.noise_kind = NoiseColoured;
        source.build();
      end
      talk_start_frames.push_back(rng.range(SilenceFirstFrame, SilenceLastFrame));
    endfunction

    function void voice_plants();
      foreach (noise_channels[i]) talker_plant(i);
      foreach (talk_channels[i]) begin
        use_plant(talk_channels[i], FarWhite, -15.0, 8.0, 4.0, voice_wideband[talk_channels[i]],
                  45.0);
      end
      noise_plant(tone_channels[0], 12.0);
      for (int i = 1; i < tone_channels.size(); i++) begin
        use_plant(tone_channels[i], FarWhite, -15.0, 10.0, 3.0, voice_wideband[tone_channels[i]],
                  45.0);
      end
    endfunction

    // Far-end speech after training, near-end speech over it, the far-end talkers of the
    // processor channels, and the answer tones
    function void voice_events(int f);
      mh_plant_channel plant;
      int channel;
      foreach (noise_channels[i]) begin
        if (f != talk_start_frames[i]) continue;
        plant = plant_of(noise_channels[i]);
        if (plant == null) return;
        plant.set_far_kind(FarSpeech);
        plant.far_talker.start_now();
      end
      foreach (talk_channels[i]) begin
        channel = talk_channels[i];
        plant = plant_of(channel);
        if (plant == null) return;
        if (f == TalkFarFrame) begin
          plant.set_far_kind(FarSpeech);
          plant.far_talker.start_now();
        end
        if (f == TalkNearFrame) begin
          plant.channel_cfg.near_kind = NearSpeech;
          plant.near_talker = new(32'(seed) * 17 + 32'(channel), 4, plant.fs,
                                  dbfs_to_rms(NearDbfs));
          plant.near_talker.start_now();
        end
      end
      foreach (tone_channels[i]) begin
        if (f != tone_frames[i]) continue;
        channel = tone_channels[i];
        plant = plant_of(channel);
        if (plant == null) return;
        if (tone_paths[i] == ToneSin) plant.set_far_kind(FarSilence);
        plant.start_tone(tone_paths[i], AnswerHz, ToneDbfs, ReversalMs, 0.0);
        note($sformatf("answer tone with reversals every %.0f ms on %s of channel %0d",
                       ReversalMs, (tone_paths[i] == ToneSin) ? "Sin" : "Rin", channel));
      end
    endfunction

    virtual task run();
      longint target;
      longint t0;
      int stream;
      int first_tone;
      bit [31:0] talkers;
      string summary;
      string written;
      string unwritten;
      mh_tb_reg_kind_e kind;
      longint writes;
      int settled;

      if (!require_sizes(ShippedChannels, ShippedTaps, ShippedFirst, ShippedPitch)) return;
      wait_reset_done();
      enable = (rng.next() | rng.next()) & channel_mask();
      wideband = rng.next() & channel_mask();
      freeze = rng.next() & rng.next() & rng.next() & channel_mask();
      bypass = rng.next() & rng.next() & rng.next() & channel_mask();
      for (int c = 0; c < env.num_channels; c += 8) begin
        use_plant(c, FarWhite, -15.0, 10.0, 5.0, 1'b0, 45.0);
      end

      // Voice channels with double talk, answer tones and comfort noise
      first_tone = tone_frames[0];
      foreach (tone_frames[i]) if (tone_frames[i] < first_tone) first_tone = tone_frames[i];
      enable = enable | voice;
      wideband = wideband & ~voice | voice_wideband;
      freeze = freeze & ~voice;
      bypass = bypass & ~voice;
      nlp_enable = (rng.next() & ~voice | voice_nlp) & channel_mask();
      tone_enable = (rng.next() & rng.next() & ~voice | voice_tone) & channel_mask();
      voice_plants();
      talkers = 0;
      foreach (talk_channels[i]) talkers[talk_channels[i]] = 1'b1;
      tally = new(env.frame, talkers, processors, SettledFrames);
      env.frame.observer = tally;
      note($sformatf(
           "voice channels %s: double talk from frame %0d, answer tones from frame %0d, far-end talkers on processor channels %s from frames %0d to %0d",
           mh_tb_hex(voice), TalkNearFrame, first_tone, mh_tb_hex(processors), SilenceFirstFrame,
           SilenceLastFrame));
      set_channels(enable, wideband, freeze, bypass);
      write_check(`MH_REG_CH_NLP_ENABLE, nlp_enable);
      write_check(`MH_REG_CH_TONE_ENABLE, tone_enable);
      write_check(`MH_REG_TONE_TIMING, ToneTiming);
      write(`MH_REG_IRQ_ENABLE, rng.next());

      // Port faults and beats at the strobe edge
      env.traffic.missing_permille = 3;
      env.traffic.duplicate_permille = 4;
      env.traffic.exact_duplicate = voice;
      env.traffic.unexpected_permille = 15;
      env.traffic.edge_permille = 300;
      env.sink[Sout].ready_permille = 990;
      env.sink[Rout].ready_permille = 995;
      start_run();
      wait_frames(1);

      for (int f = 1; f <= frames; f++) begin
        t0 = env.next_t0();
        voice_events(f);

        // Long stall now and then, sometimes across a strobe
        if (rng.chance(20)) begin
          target = env.now + longint'(rng.below(int'(env.last_slot_offset())));
          stream = rng.range(0, 1);
          env.sink[stream].add_stall(target, target + (rng.chance(100) ? rng.range(
                                     20000, 70000) : rng.range(100, 5000)));
          long_stalls++;
        end

        frame_transfers(t0);
        if (env.now < t0 + 1) wait_until(t0 + 1);
        if (f % 100 == 0) begin
          note($sformatf(
               "frame %0d of %0d, slot variation so far %0d cycles, largest FRAME_LOAD %0d, %0d frames with double talk, %0d and %0d tone disables, %0d gated samples",
               f,
               frames,
               env.frame.slot_variation(),
               env.load_check.load_max,
               tally.talk_frames,
               tally.nlp_disables,
               tally.canceller_disables,
               tally.gate_samples
               ));
        end
        if (f % 250 == 0) check_quiet($sformatf("frame %0d", f));
      end

      // Name the traffic that the run contained
      note($sformatf(
           "port faults: %0d missing samples, %0d duplicate beats, %0d swaps with unexpected entries, %0d illegal beats",
           env.frame.samples_missing,
           env.frame.beats_duplicate,
           env.frame.swaps_unexpected,
           env.frame.beats_illegal
           ));
      note($sformatf(
           "strobe edge: %0d input beats in T0-1, %0d in T0; reads %0d in T0-1, %0d in T0, %0d just after; writes %0d in T0-1, %0d in T0",
           env.beats_before_t0,
           env.beats_at_t0,
           edge_reads[EdgeBefore],
           edge_reads[EdgeAt],
           edge_reads[EdgeAfter],
           edge_writes[EdgeBefore],
           edge_writes[EdgeAt]
           ));
      summary = "";
      foreach (toggles[what]) summary = {summary, $sformatf(" %s %0d", what, toggles[what])};
      note($sformatf("register writes by kind:%s; %0d long stalls", summary, long_stalls));
      note($sformatf(
           "model results: %0d frames with double talk (%0d on the near-talker channels, %0d samples), tone disables of the NLP %0d and of the canceller %0d, %0d samples with the gate closed and a fit in use, %0d of them with the residual faded out",
           tally.talk_frames,
           tally.talker_frames,
           tally.talk_samples,
           tally.nlp_disables,
           tally.canceller_disables,
           tally.gate_samples,
           tally.noise_samples
           ));

      // Report every processor channel and check the settled ones
      settled = 0;
      for (int c = 0; c < env.num_channels; c++) begin
        if (!processors[c]) continue;
        tally.end_steady(c, env.frame.frames_accepted);
        if (tally.steady_longest[c] >= SettledFrames) settled++;
        note($sformatf(
             "processor channel %0d: %0d samples with the gate closed, %0d with comfort noise in Sout (%0d with comfort noise alone), %0d fits installed, longest undisturbed stretch %0d frames",
             c,
             tally.gate_records[c],
             tally.mixed_records[c],
             tally.noise_records[c],
             env.frame.channel_model[c].nlp.installs,
             tally.steady_longest[c]
             ));
        check(tally.steady_misses[c] == 0, $sformatf(
              "processor channel %0d stayed undisturbed for %0d frames or more without closing its gate",
              c, SettledFrames));
      end
      check(settled > 0, $sformatf(
            "no processor channel stayed undisturbed for %0d frames, so no gate was judged",
            SettledFrames));

      // Fail when a kind of voice or sink traffic never happened
      check(tally.talker_frames > 0 && tally.nlp_disables > 0 && tally.canceller_disables > 0 &&
            tally.noise_samples > 0,
            "the run lacked double talk, a tone disable or comfort noise alone in Sout");
      check(long_stalls > 0 && env.frame.beats_dropped[Sout] + env.frame.beats_dropped[Rout] > 0 &&
            env.frame.beats_late[Sout] + env.frame.beats_late[Rout] > 0,
            "the run lacked a long stall, a dropped sample or a late handshake");

      // Count the writes of every writable register of the map
      written = "";
      unwritten = "";
      for (int word = 0; word < 'h400; word += 4) begin
        kind = env.regs.kind(12'(word));
        if (kind == RegRo || kind == RegUnmapped) continue;
        writes = env.writes_by_word.exists(12'(word)) ? env.writes_by_word[12'(word)] : 0;
        written = {written, $sformatf(" 0x%03h %0d", word, writes)};
        if (writes == 0) unwritten = {unwritten, $sformatf(" 0x%03h", word)};
      end
      note($sformatf("writes by writable register:%s", written));
      check(unwritten == "", {"writable registers never written:", unwritten});

      note($sformatf(
           "maximum slot variation over %0d frames: %0d cycles", frames, env.frame.slot_variation()
           ));
      check(env.frame.slot_variation() == 0, "slot variation is not zero");
      check(env.frame.samples_missing > 0 && env.frame.beats_duplicate > 0 &&
            env.frame.swaps_unexpected > 0 && env.beats_at_t0 > 0 && env.beats_before_t0 > 0,
            "the run lacked a kind of port fault");
      check(edge_reads[EdgeBefore] > 0 && edge_reads[EdgeAt] > 0 && edge_writes[EdgeBefore] > 0 &&
            edge_writes[EdgeAt] > 0, "the run lacked a transfer at the strobe edge");
    endtask
  endclass

  // One register read around the cycle in which an event changes it
  class mh_tb_probe;
    string what;
    bit [11:0] addr;
    int bit_index;
    longint update;
    bit unchanged;
    int increment;
    mh_tb_apb_op first;
    mh_tb_apb_op second;

    function new(string what, bit [11:0] addr, int bit_index, longint update, bit unchanged,
                 int increment = 1);
      this.what = what;
      this.addr = addr;
      this.bit_index = bit_index;
      this.update = update;
      this.unchanged = unchanged;
      this.increment = increment;
    endfunction

    // Reads in u-2 and u must agree, reads in u-1 and u+1 must show the event
    function longint first_cycle();
      return unchanged ? update - 2 : update - 1;
    endfunction
  endclass

  // Every counter, flag and IRQ_STATUS bit read in the cycle unchanged, of and after its update
  class mh_tb_test_event_timing extends mh_tb_test;
    localparam int Overrun = 2;
    localparam int Underrun = 3;
    localparam int Disabled = 7;
    localparam int Rounds = 16;
    localparam int DetectorRounds = 48;
    localparam int DetectorKinds = 6;

    // Detector settings that raise events on random traffic: tracking powers of one sample,
    // so the ERLE peak counts from the first tracking sample, EPC on any ERLE drop, divergence
    // on the second tracking sample after every clear, never trained, so never double talk,
    // and 2-sample tone blocks that qualify on any signal
    localparam bit [31:0] NccNeverTrained = 32'hFF06_C000;
    localparam bit [31:0] EpcOnAnyDrop = 32'h0001_0000;
    localparam bit [31:0] DivergeEarly = 32'h0002_7FFF;
    localparam bit [31:0] ToneShortBlocks = 32'h0000_0202;
    localparam bit [31:0] ToneAnySignal = 32'h0000_0001;
    localparam bit [31:0] ToneAnyInterval = 32'h00FF_0101;

    // Filters tuned to 1 kHz, with the phase advance of a 2-sample block, so that every
    // field of the tuning words differs from its reset value and steers the tone events
    localparam bit [31:0] Tone1kCoef = 32'h7642_5A82;
    localparam bit [31:0] Tone1kSine = 32'h30FC_5A82;
    localparam bit [31:0] Tone1kRotNb = 32'h7FFF_0000;
    localparam bit [31:0] Tone1kRotWb = 32'h5A82_5A82;
    localparam int ToneEven = 4;
    localparam int ToneOdd = 5;
    localparam int ToneLong = 6;
    localparam int ToneNarrow = Overrun;

    mh_tb_probe probes[$];
    int judged;
    int detector_rounds;
    bit covered[DetectorKinds][2];

    function new();
      super.new("event_timing");
      judged = 0;
      detector_rounds = 0;
      foreach (covered[k, p]) covered[k][p] = 1'b0;
    endfunction

    virtual function void configure();
      super.configure();
      frames = Rounds + DetectorRounds + 3;
      set_watchdog(frames);
    endfunction

    // Counter, then flag register if any, then IRQ_STATUS, chosen by the round
    function void add(int round, string what, bit [11:0] counter, bit [11:0] flags, int channel,
                      int irq_bit, longint update);
      bit [11:0] addrs[$];
      int bits[$];
      int pick;
      mh_tb_probe probe;
      addrs.push_back(counter);
      bits.push_back(-1);
      if (flags != 0) begin
        addrs.push_back(flags);
        bits.push_back(channel);
      end
      addrs.push_back(`MH_REG_IRQ_STATUS);
      bits.push_back(irq_bit);
      pick = (round / 2) % addrs.size();
      probe = new(what, addrs[pick], bits[pick], update, round % 2 == 1);
      probes.push_back(probe);
    endfunction

    // Events that the model found in the last processed frame, per detector register
    function int detector_pending(int kind);
      case (kind)
        0: return int'(env.regs.epc_pending);
        1: return int'(env.regs.diverge_pending);
        2: return int'(env.regs.detector_irq_pending[`MH_IRQ_EPC]);
        3: return int'(env.regs.detector_irq_pending[`MH_IRQ_DIVERGE]);
        4: return int'(env.regs.detector_irq_pending[`MH_IRQ_TONE_ANSWER]);
        default: return int'(env.regs.detector_irq_pending[`MH_IRQ_TONE_REVERSAL]);
      endcase
    endfunction

    // Probe one detector register, preferring one whose event is pending and whose read pair
    // of this parity has not yet seen it
    function void add_detector(int round, longint update);
      bit unchanged;
      int kind;
      int pick;
      string names[DetectorKinds];
      bit [11:0] addrs[DetectorKinds];
      int bits[DetectorKinds];
      mh_tb_probe probe;
      names = '{"EPC_COUNT", "DIVERGE_COUNT", "IRQ_STATUS.EPC", "IRQ_STATUS.DIVERGE",
                "IRQ_STATUS.TONE_ANSWER", "IRQ_STATUS.TONE_REVERSAL"};
      addrs = '{`MH_REG_EPC_COUNT, `MH_REG_DIVERGE_COUNT, `MH_REG_IRQ_STATUS, `MH_REG_IRQ_STATUS,
                `MH_REG_IRQ_STATUS, `MH_REG_IRQ_STATUS};
      bits = '{-1, -1, `MH_IRQ_EPC, `MH_IRQ_DIVERGE, `MH_IRQ_TONE_ANSWER, `MH_IRQ_TONE_REVERSAL};
      unchanged = round % 2 == 1;
      pick = -1;
      for (int i = 0; i < DetectorKinds; i++) begin
        kind = (round / 2 + i) % DetectorKinds;
        if (pick < 0 && detector_pending(kind) > 0 && !covered[kind][unchanged]) pick = kind;
      end
      for (int i = 0; i < DetectorKinds; i++) begin
        kind = (round / 2 + i) % DetectorKinds;
        if (pick < 0 && detector_pending(kind) > 0) pick = kind;
      end
      if (pick < 0) pick = (round / 2) % DetectorKinds;
      probe = new({"detector event ", names[pick]}, addrs[pick], bits[pick], update, unchanged,
                  detector_pending(pick));
      probes.push_back(probe);
      if (detector_pending(pick) > 0) covered[pick][unchanged] = 1'b1;
    endfunction

    function bit detector_covered();
      foreach (covered[k, p]) if (!covered[k][p]) return 1'b0;
      return 1'b1;
    endfunction

    function bit remove_beat(int stream, int channel, int subframe);
      for (int i = env.source[stream].queue.size() - 1; i >= 0; i--) begin
        if (env.source[stream].queue[i].user == {5'(channel), 1'(subframe)}) begin
          env.source[stream].queue.delete(i);
          return 1'b1;
        end
      end
      fail($sformatf("no queued beat for channel %0d subframe %0d", channel, subframe));
      return 1'b0;
    endfunction

    function void judge(mh_tb_probe probe);
      bit [31:0] old_value;
      bit [31:0] new_value;
      string label;
      old_value = probe.first.rdata;
      new_value = probe.second.rdata;
      judged++;
      label = $sformatf("%s, %s read in cycles %0d and %0d around the update at the end of %0d",
                        probe.what, mh_tb_hex(32'(probe.addr)), probe.first.done_cycle,
                        probe.second.done_cycle, probe.update);
      check(probe.first.done_cycle == probe.first_cycle() &&
            probe.second.done_cycle == probe.first_cycle() + 2, {label, ": reads off their cycles"});
      if (probe.bit_index < 0) begin
        check(new_value == old_value + (probe.unchanged ? 0 : probe.increment), $sformatf(
              "%s: %0d then %0d, expected an increase of %0d", label, old_value, new_value,
              probe.unchanged ? 0 : probe.increment));
      end else begin
        check(!old_value[probe.bit_index] &&
              new_value[probe.bit_index] == (!probe.unchanged && probe.increment > 0), $sformatf(
              "%s: bit %0d read %0d then %0d", label, probe.bit_index,
              old_value[probe.bit_index], new_value[probe.bit_index]));
      end
    endfunction

    // Tone disabler bits for a round: two channels that alternate, so one of them enters
    // fresh at every strobe and raises ANSWER, one that stays on for three rounds in four,
    // long enough to raise REVERSAL, and a narrowband one that stays on for seven rounds
    // in eight, because its 2-sample blocks take two frames each
    function bit [31:0] tone_enable(int round);
      bit [31:0] value;
      value = 0;
      value[(round % 2 == 0) ? ToneEven : ToneOdd] = 1'b1;
      value[ToneLong] = round % 4 != 3;
      value[ToneNarrow] = round % 8 != 7;
      return value;
    endfunction

    virtual task run();
      longint t0;
      longint x;
      longint slot[4];
      bit [31:0] enable;
      int round;
      bit detector_round;

      wait_reset_done();
      if (env.num_channels != 8) begin
        env.log.fatal("test needs NUM_CHANNELS=8");
        return;
      end
      // Make the overrun channel a narrowband tone channel, which uses the NB tuning fields
      enable = channel_mask() & ~(32'h1 << Disabled);
      set_channels(enable, enable & ~(32'h1 << ToneNarrow), 0, 0);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      write_check(`MH_REG_DTD_NCC, NccNeverTrained);
      write_check(`MH_REG_EPC_DETECT, EpcOnAnyDrop);
      write_check(`MH_REG_DIVERGE, DivergeEarly);
      write_check(`MH_REG_TONE_BLOCK, ToneShortBlocks);
      write_check(`MH_REG_TONE_LEVEL, ToneAnySignal);
      write_check(`MH_REG_TONE_TIMING, ToneAnyInterval);
      write_check(`MH_REG_TONE_COEF, Tone1kCoef);
      write_check(`MH_REG_TONE_SINE, Tone1kSine);
      write_check(`MH_REG_TONE_ROT_NB, Tone1kRotNb);
      write_check(`MH_REG_TONE_ROT_WB, Tone1kRotWb);
      write_check(`MH_REG_CH_TONE_ENABLE, tone_enable(0));
      env.traffic.lead = 400;
      start_run();
      wait_frames(2);

      round = 0;
      while (round < Rounds || (round < Rounds + DetectorRounds && !detector_covered())) begin
        detector_round = round >= Rounds;
        t0 = env.frame.t0;
        x = env.next_t0();
        if (env.now + 10 > t0 + 250) fail($sformatf("round %0d starts late, in cycle %0d", round, env.now));
        wait_until(t0 + 240);
        for (int k = 0; k < 4; k++) slot[k] = x + env.slot_first + k * env.slot_pitch;
        note($sformatf("round %0d, strobe at T0 %0d", round, x));

        // Clear every status bit and flag, and move the tone disabler on
        void'(env.queue_apb(1'b1, `MH_REG_IRQ_STATUS, IrqAll, t0 + 250));
        void'(env.queue_apb(1'b1, `MH_REG_UNDERRUN_FLAGS, '1, t0 + 252));
        void'(env.queue_apb(1'b1, `MH_REG_OVERRUN_FLAGS, '1, t0 + 254));
        void'(env.queue_apb(1'b1, `MH_REG_DROP_FLAGS, '1, t0 + 256));
        void'(env.queue_apb(1'b1, `MH_REG_CH_TONE_ENABLE, tone_enable(round + 1), t0 + 258));

        // Ignored strobe while slots are pending, illegal channel, duplicate beat
        probes.delete();
        env.extra_strobe(t0 + 300);
        add(round, "strobe error", `MH_REG_STROBE_ERR_COUNT, 0, 0, `MH_IRQ_STROBE_ERR, t0 + 301);
        if (round < 12) begin
          env.add_beat(Sin, x - 1500, env.num_channels + round, round % 2, 16'h0BAD);
          add(round, "illegal channel", `MH_REG_PROTOCOL_COUNT, 0, 0, `MH_IRQ_PROTOCOL, x - 1499);
        end
        env.add_beat(Rin, x - 800, Overrun, 0, 16'(rng.next()));
        add(round, "duplicate beat", channel_reg(Overrun, `MH_REG_CH_OVERRUN_COUNT),
            `MH_REG_OVERRUN_FLAGS, Overrun, `MH_IRQ_OVERRUN, x - 799);

        // Events of the strobe itself, one kind per round, then the detector events
        if (detector_round) begin
          add_detector(round, x);
          detector_rounds++;
        end else if (round < 6) begin
          add(round, "accepted strobe", `MH_REG_FRAME_COUNT, 0, 0, `MH_IRQ_FRAME, x);
        end else if (round < 12) begin
          void'(remove_beat(Rin, Underrun, 0));
          add(round, "missing sample", channel_reg(Underrun, `MH_REG_CH_UNDERRUN_COUNT),
              `MH_REG_UNDERRUN_FLAGS, Underrun, `MH_IRQ_UNDERRUN, x + 1);
        end else begin
          env.add_beat(Rin, x - 1200, Disabled, 0, 16'h0EE0);
          add(round, "unexpected entry", `MH_REG_PROTOCOL_COUNT, 0, 0, `MH_IRQ_PROTOCOL, x + 1);
        end

        // A stall over two slots drops the second sample and makes the first late
        env.sink[Sout].add_stall(slot[0], slot[1] + 10);
        add(round, "Sout drop", channel_reg(0, `MH_REG_CH_DROP_COUNT), `MH_REG_DROP_FLAGS, 0,
            `MH_IRQ_DROP, slot[1]);
        add(round, "late Sout", `MH_REG_LATE_SOUT_COUNT, 0, 0, `MH_IRQ_LATE, slot[1] + 11);
        env.sink[Rout].add_stall(slot[2], slot[3] + 10);
        add(round, "Rout drop", channel_reg(1, `MH_REG_CH_DROP_COUNT), `MH_REG_DROP_FLAGS, 1,
            `MH_IRQ_DROP, slot[3]);
        add(round, "late Rout", `MH_REG_LATE_ROUT_COUNT, 0, 0, `MH_IRQ_LATE, slot[3] + 11);

        // Queue the reads in cycle order, with the status clear between the two stalls
        foreach (probes[i]) begin
          if (probes[i].what == "Rout drop") begin
            void'(env.queue_apb(1'b1, `MH_REG_IRQ_STATUS, IrqAll, x + 150));
          end
          probes[i].first  = env.queue_apb(1'b0, probes[i].addr, 0, probes[i].first_cycle());
          probes[i].second = env.queue_apb(1'b0, probes[i].addr, 0, probes[i].first_cycle() + 2);
        end
        wait_until(x + 240);
        foreach (probes[i]) judge(probes[i]);
        round++;
      end
      note($sformatf("%0d register pairs read around their update, %0d of them detector registers",
                     judged, detector_rounds));
      check(judged == 7 * round + 12, "a probe was not judged");
      foreach (covered[k, p]) begin
        check(covered[k][p], $sformatf(
              "detector register %0d never seen changing with the reads %s", k,
              p ? "two cycles before and in its update cycle" : "before and after its update"));
      end
      check_quiet("end");
    endtask
  endclass

  // ERLE per 10 ms window from the delivered Sout beats, with a text dump
  class mh_tb_erle_observer extends mh_tb_observer;
    mh_tb_traffic traffic;
    mh_tb_log log;
    int fd[MaxChannels];
    longint index[MaxChannels];
    int window_length[MaxChannels];
    int in_window[MaxChannels];
    real echo_power[MaxChannels];
    real residual_power[MaxChannels];
    real sin_power[MaxChannels];
    real error_power[MaxChannels];
    real erle_db[MaxChannels][$];
    real ratio_db[MaxChannels][$];

    function new(mh_tb_traffic traffic, mh_tb_log log);
      this.traffic = traffic;
      this.log = log;
      for (int c = 0; c < MaxChannels; c++) begin
        fd[c] = 0;
        index[c] = 0;
        window_length[c] = 80;
        in_window[c] = 0;
        echo_power[c] = 0.0;
        residual_power[c] = 0.0;
        sin_power[c] = 0.0;
        error_power[c] = 0.0;
      end
    endfunction

    function real db(real numerator, real denominator);
      if (denominator <= 0.0) return 99.0;
      if (numerator <= 0.0) return -99.0;
      return 10.0 * $log10(numerator / denominator);
    endfunction

    virtual function void delivered(int stream, mh_tb_entry_t entry, bit [15:0] data,
                                    longint cycle);
      mh_tb_sample_t sample;
      int channel;
      real error;
      real residual;
      if (stream != Sout) return;
      channel = int'(entry.user[5:1]);
      if (traffic.kept[channel].size() == 0) begin
        log.error($sformatf("Sout beat of channel %0d without a plant sample", channel));
        return;
      end
      sample = traffic.kept[channel].pop_front();
      if (sample.rin != entry.x || sample.sin != entry.d) begin
        log.error($sformatf(
                  "channel %0d sample %0d out of step with the plant", channel, index[channel]));
      end

      // Residual echo leaves out the noise the plant added to Sin
      error = real'(shortint'(data));
      residual = error - sample.noise;
      echo_power[channel] += sample.echo * sample.echo;
      residual_power[channel] += residual * residual;
      sin_power[channel] += real'(sample.sin) * real'(sample.sin);
      error_power[channel] += error * error;
      if (fd[channel] != 0) begin
        $fdisplay(fd[channel], "%0d %0d %0d %.6f %.6f %0d %0d %0d", index[channel], sample.rin,
                  sample.sin, sample.echo, sample.noise, shortint'(data), entry.mode, entry.mu_eff);
      end
      index[channel]++;
      in_window[channel]++;
      if (in_window[channel] == window_length[channel]) begin
        erle_db[channel].push_back(db(echo_power[channel], residual_power[channel]));
        ratio_db[channel].push_back(db(sin_power[channel], error_power[channel]));
        in_window[channel] = 0;
        echo_power[channel] = 0.0;
        residual_power[channel] = 0.0;
        sin_power[channel] = 0.0;
        error_power[channel] = 0.0;
      end
    endfunction
  endclass

  // ERLE target at a reduced size: four channels, 1.2 s of white noise far end at -11.86 dBm0
  class mh_tb_test_erle extends mh_tb_test;
    mh_tb_erle_observer erle;
    string dump_dir;
    real far_dbfs;
    real erl[4];
    real delay[4];
    bit [31:0] wideband;
    int run_frames;

    function new(string name = "erle");
      super.new(name);
      far_dbfs = -15.0;
      erl = '{6.0, 20.0, 6.0, 20.0};
      delay = '{10.0, 40.0, 40.0, 25.0};
      wideband = 32'h0C;
      run_frames = 9600;
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", run_frames);
      set_watchdog(frames + 4);
    endfunction

    virtual task run();
      bit [31:0] enable;
      bit [31:0] mu;
      bit [31:0] ka;
      bit [31:0] delta;
      bit [31:0] eps;
      int first_window;
      real worst;
      real mean_erle;
      real mean_ratio;
      int count;
      bit dumping;
      string mode_name;

      if (!require_sizes(4, 1024, 64, 16)) return;
      wait_reset_done();

      // Start four channels on their plants
      enable = 32'h0F;
      fit_period(enable, wideband);
      note($sformatf("white far end at %.2f dBm0 (%.2f dBFS), near-end noise 50 dB below it",
                     far_dbfs + FullScaleSineDbm0, far_dbfs));
      for (int c = 0; c < 4; c++)
        use_plant(c, FarWhite, far_dbfs, erl[c], delay[c], wideband[c], 50.0);
      env.traffic.keep_samples = 1'b1;
      erle = new(env.traffic, env.log);
      env.frame.observer = erle;
      for (int c = 0; c < 4; c++) erle.window_length[c] = wideband[c] ? 160 : 80;

      // Register defaults, read back for the dump header
      set_channels(enable, wideband, 0, 0);
      read(`MH_REG_MU, mu);
      read(`MH_REG_ALPHA, ka);
      read(`MH_REG_DELTA, delta);
      read(`MH_REG_EPS, eps);
      dumping = $value$plusargs("DUMPDIR=%s", dump_dir);
      for (int c = 0; c < 4; c++) begin
        if (dumping) begin
          erle.fd[c] = $fopen($sformatf("%s/%s_ch%0d.txt", dump_dir, name, c), "w");
          if (erle.fd[c] == 0) fail($sformatf("cannot open the dump in %s", dump_dir));
          else begin
            $fdisplay(
                erle.fd[c], "# channel %0d wideband %0d taps %0d mu %0d ka %0d delta %0d eps %0d",
                c, wideband[c], wideband[c] ? env.max_taps : env.max_taps / 2, mu, ka, delta, eps);
          end
        end
      end
      if (!dumping) note("no +DUMPDIR given, so no sample dump is written");

      start_run();
      for (int f = 1; f <= frames + 2; f++) begin
        wait_frames(1);
        if (f % 800 == 0) begin
          note($sformatf("%0d ms of %0d", f / 8, frames / 8));
          for (int c = 0; c < 4; c++) begin
            if (erle.erle_db[c].size() > 0) begin
              note($sformatf(
                   "  channel %0d: ERLE %.1f dB, Sin/e %.1f dB in the last 10 ms",
                   c,
                   erle.erle_db[c][$],
                   erle.ratio_db[c][$]
                   ));
            end
          end
        end
      end
      for (int c = 0; c < 4; c++) if (erle.fd[c] != 0) $fclose(erle.fd[c]);

      // Every window from 1 s on must reach the target
      first_window = 100;
      for (int c = 0; c < 4; c++) begin
        if (erle.erle_db[c].size() <= first_window) begin
          fail($sformatf(
               "channel %0d has %0d windows, too few to reach 1 s", c, erle.erle_db[c].size()));
          continue;
        end
        worst = 999.0;
        mean_erle = 0.0;
        mean_ratio = 0.0;
        count = 0;
        for (int w = first_window; w < erle.erle_db[c].size(); w++) begin
          if (erle.erle_db[c][w] < worst) worst = erle.erle_db[c][w];
          mean_erle += erle.erle_db[c][w];
          mean_ratio += erle.ratio_db[c][w];
          count++;
        end
        mean_erle  = mean_erle / count;
        mean_ratio = mean_ratio / count;
        mode_name  = wideband[c] ? "wideband" : "narrowband";
        note($sformatf(
             "channel %0d (%s, ERL %.0f dB, delay %.0f ms): ERLE after 1 s mean %.1f dB, lowest window %.1f dB, Sin/e %.1f dB",
             c,
             mode_name,
             erl[c],
             delay[c],
             mean_erle,
             worst,
             mean_ratio
             ));
        check(worst >= ErleTarget, $sformatf(
              "channel %0d ERLE %.1f dB below %.0f dB after 1 s", c, worst, ErleTarget));
      end
    endtask
  endclass

  // ERLE target at the low end of the far-end range, -25 dBm0, for 1.3 s
  class mh_tb_test_erle_low extends mh_tb_test_erle;
    function new();
      super.new("erle_low");
      far_dbfs = -25.0 - FullScaleSineDbm0;
      erl = '{6.0, 20.0, 12.0, 15.0};
      delay = '{40.0, 10.0, 25.0, 40.0};
      wideband = 32'h0A;
      run_frames = 10400;
    endfunction
  endclass

  // ERLE windows with their energies, the largest |e| and clipped Sin samples
  class mh_tb_echo_observer extends mh_tb_erle_observer;
    real window_echo[MaxChannels];
    real window_residual[MaxChannels];
    int window_peak[MaxChannels];
    real echo_sum[MaxChannels][$];
    real residual_sum[MaxChannels][$];
    int peak[MaxChannels][$];
    longint clipped[MaxChannels];

    function new(mh_tb_traffic traffic, mh_tb_log log);
      super.new(traffic, log);
      for (int c = 0; c < MaxChannels; c++) begin
        window_echo[c] = 0.0;
        window_residual[c] = 0.0;
        window_peak[c] = 0;
        clipped[c] = 0;
      end
    endfunction

    virtual function void delivered(int stream, mh_tb_entry_t entry, bit [15:0] data,
                                    longint cycle);
      mh_tb_sample_t sample;
      int channel;
      int error;
      int completed;
      real residual;
      if (stream != Sout) return;
      channel   = int'(entry.user[5:1]);
      completed = erle_db[channel].size();

      // Take the plant sample before the ERLE observer consumes it
      if (traffic.kept[channel].size() > 0) begin
        sample   = traffic.kept[channel][0];
        residual = real'(shortint'(data)) - sample.noise;
        window_echo[channel] += sample.echo * sample.echo;
        window_residual[channel] += residual * residual;
      end
      error = int'(shortint'(data));
      if (error < 0) error = -error;
      if (error > window_peak[channel]) window_peak[channel] = error;
      if (entry.d == 16'sh7FFF || entry.d == 16'sh8000) clipped[channel]++;
      super.delivered(stream, entry, data, cycle);

      if (erle_db[channel].size() > completed) begin
        echo_sum[channel].push_back(window_echo[channel]);
        residual_sum[channel].push_back(window_residual[channel]);
        peak[channel].push_back(window_peak[channel]);
        window_echo[channel] = 0.0;
        window_residual[channel] = 0.0;
        window_peak[channel] = 0;
      end
    endfunction

    function int windows(int channel);
      return erle_db[channel].size();
    endfunction

    // Echo over residual energy of windows first .. last
    function real erle_over(int channel, int first, int last);
      real echo;
      real residual;
      echo = 0.0;
      residual = 0.0;
      if (first < 0) first = 0;
      for (int w = first; w <= last && w < windows(channel); w++) begin
        echo += echo_sum[channel][w];
        residual += residual_sum[channel][w];
      end
      return db(echo, residual);
    endfunction

    function real lowest(int channel, int first, int last);
      real result;
      result = 999.0;
      if (first < 0) first = 0;
      for (int w = first; w <= last && w < windows(channel); w++) begin
        if (erle_db[channel][w] < result) result = erle_db[channel][w];
      end
      return result;
    endfunction

    function int peak_over(int channel, int first, int last);
      int result;
      result = 0;
      if (first < 0) first = 0;
      for (int w = first; w <= last && w < windows(channel); w++) begin
        if (peak[channel][w] > result) result = peak[channel][w];
      end
      return result;
    endfunction
  endclass

  // Pulse-train far end on a single dominant tap, MU 0.5
  class mh_tb_test_pulse_far_end extends mh_tb_test;
    mh_tb_echo_observer echo;

    function new();
      super.new("pulse_far_end");
    endfunction

    virtual function void configure();
      super.configure();
      frames = plusarg_int("FRAMES", 4000);
      set_watchdog(frames + 4);
    endfunction

    virtual task run();
      bit [31:0] enable;
      bit [31:0] wideband;
      real level[4];
      real delay[4];
      mh_plant_channel plant;
      int count;
      int step;
      real late_erle;
      real late_lowest;
      real settled_lowest;
      string trace;
      string mode_name;

      if (!require_sizes(4, 1024, 64, 16)) return;
      wait_reset_done();

      // Channels 0 and 1 narrowband, 2 and 3 wideband
      level = '{-20.0, -26.0, -22.0, -28.0};
      delay = '{5.0, 23.0, 12.0, 38.0};
      enable = 32'h0F;
      wideband = 32'h0C;
      fit_period(enable, wideband);
      for (int c = 0; c < 4; c++) begin
        use_plant(c, FarPulse, level[c], 6.0, delay[c], wideband[c], 50.0);
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_single_tap(delay[c], DominantTap);
        note($sformatf(
             "channel %0d: pulses of %.0f every %0d samples, tap %.2f after %0d samples",
             c,
             plant.pulse_height,
             plant.pitch_samples,
             DominantTap,
             plant.delay_samples
             ));
      end
      env.traffic.keep_samples = 1'b1;
      echo = new(env.traffic, env.log);
      env.frame.observer = echo;
      for (int c = 0; c < 4; c++) echo.window_length[c] = wideband[c] ? 160 : 80;

      set_channels(enable, wideband, 0, 0);
      write_check(`MH_REG_MU, 32'h0000_8000);
      start_run();

      // Report each 50 ms
      for (int f = 1; f <= frames + 2; f++) begin
        wait_frames(1);
        if (f % 400 == 0) begin
          note($sformatf("%0d ms of %0d", f / 8, frames / 8));
          for (int c = 0; c < 4; c++) begin
            count = echo.windows(c);
            note($sformatf(
                 "  channel %0d: ERLE %.1f dB, largest |e| %0d in the last 50 ms",
                 c,
                 echo.erle_over(
                     c, count - 5, count - 1
                 ),
                 echo.peak_over(
                     c, count - 5, count - 1
                 )
                 ));
          end
        end
      end
      check_quiet("end");

      // Converged in the last 100 ms, never diverging after the first 50 ms
      for (int c = 0; c < 4; c++) begin
        count = echo.windows(c);
        mode_name = wideband[c] ? "wideband" : "narrowband";
        if (count < 20) begin
          fail($sformatf("channel %0d has only %0d ERLE windows", c, count));
          continue;
        end
        trace = "";
        for (step = 0; step + 5 <= count; step += 5) begin
          trace = {trace, $sformatf(" %.1f", echo.erle_over(c, step, step + 4))};
        end
        late_erle = echo.erle_over(c, count - 10, count - 1);
        late_lowest = echo.lowest(c, count - 10, count - 1);
        settled_lowest = echo.lowest(c, 5, count - 1);
        note($sformatf("channel %0d (%s) ERLE per 50 ms, dB:%s", c, mode_name, trace));
        note($sformatf(
             "channel %0d: last 100 ms ERLE %.1f dB, lowest window %.1f dB; lowest window after 50 ms %.1f dB; largest |e| %0d, after 50 ms %0d",
             c,
             late_erle,
             late_lowest,
             settled_lowest,
             echo.peak_over(
                 c, 0, count - 1
             ),
             echo.peak_over(
                 c, 5, count - 1
             )
             ));
        check(late_lowest >= PulseErleTarget, $sformatf(
              "channel %0d ERLE %.1f dB in a window of the last 100 ms, below %.0f dB",
              c,
              late_lowest,
              PulseErleTarget
              ));
        check(settled_lowest >= -PulseGrowthDb, $sformatf(
              "channel %0d residual %.1f dB above the echo in a window after 50 ms",
              c,
              -settled_lowest
              ));
      end
    endtask
  endclass

  // Full-scale clipped Sin under far-end silence after a converged start
  class mh_tb_test_clipped_near_silent_far extends mh_tb_test;
    mh_tb_echo_observer echo;
    int converge;

    function new();
      super.new("clipped_near_silent_far");
    endfunction

    virtual function void configure();
      super.configure();
      converge = plusarg_int("CONVERGE", 4000);
      frames   = plusarg_int("FRAMES", 200);
      half_period();
      set_watchdog(converge + frames + 8);
    endfunction

    virtual task run();
      bit [31:0] enable;
      bit [31:0] wideband;
      bit [31:0] state;
      bit [31:0] l1;
      bit [31:0] held_l1[4];
      bit dropped[4];
      int drop_frame[4];
      longint clipped_base[4];
      int window_base[4];
      real erl[4];
      real delay[4];
      mh_plant_channel plant;
      int count;
      int drop_limit;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Channels 0 and 1 narrowband, 2 and 3 wideband
      erl = '{6.0, 12.0, 10.0, 20.0};
      delay = '{1.0, 2.0, 1.5, 3.0};
      enable = 32'h0F;
      wideband = 32'h0C;
      for (int c = 0; c < 4; c++) begin
        use_plant(c, FarWhite, -15.0, erl[c], delay[c], wideband[c], 50.0);
      end
      env.traffic.keep_samples = 1'b1;
      echo = new(env.traffic, env.log);
      env.frame.observer = echo;
      for (int c = 0; c < 4; c++) echo.window_length[c] = wideband[c] ? 160 : 80;
      set_channels(enable, wideband, 0, 0);
      start_run();

      // Converge on white noise
      for (int f = 1; f <= converge; f++) begin
        wait_frames(1);
        if (f % 800 == 0) begin
          note($sformatf("converging, %0d ms of %0d", f / 8, converge / 8));
          for (int c = 0; c < 4; c++) begin
            count = echo.windows(c);
            note(
                $sformatf(
                "  channel %0d: ERLE %.1f dB in the last 10 ms", c, echo.lowest(c, count - 1, count)
                ));
          end
        end
      end
      check_quiet("converged");
      for (int c = 0; c < 4; c++) begin
        count = echo.windows(c);
        note($sformatf(
             "channel %0d converged: lowest ERLE %.1f dB over the last 100 ms",
             c,
             echo.lowest(
                 c, count - 10, count - 1
             )
             ));
        check(echo.lowest(c, count - 10, count - 1) >= ConvergedErle, $sformatf(
              "channel %0d did not converge before the silent stretch", c));
      end

      // Silence the far end and start clipped near-end speech
      for (int c = 0; c < 4; c++) begin
        plant = plant_of(c);
        if (plant == null) return;
        plant.set_far_kind(FarSilence);
        plant.set_near_kind(NearClipped);
        clipped_base[c] = echo.clipped[c];
        window_base[c] = echo.windows(c);
        dropped[c] = 1'b0;
        drop_frame[c] = 0;
        held_l1[c] = 0;
      end
      note($sformatf("far end silent and near end clipped for %0d frames", frames));

      // Wait for FAR_ACTIVE to drop and keep CH_L1 from then on
      for (int f = 1; f <= frames; f++) begin
        wait_frames(1);
        for (int c = 0; c < 4; c++) begin
          if (dropped[c]) continue;
          read(channel_reg(c, `MH_REG_CH_STATE), state);
          if (!state[`MH_STATE_FAR_ACTIVE]) begin
            read(channel_reg(c, `MH_REG_CH_L1), l1);
            dropped[c] = 1'b1;
            drop_frame[c] = f;
            held_l1[c] = l1;
            note($sformatf(
                 "channel %0d: FAR_ACTIVE dropped in frame %0d of the stretch, CH_L1 %s",
                 c,
                 f,
                 mh_tb_hex(
                     l1
                 )
                 ));
          end
        end
        if (f % 50 == 0) note($sformatf("frame %0d of %0d of the stretch", f, frames));
      end
      check_quiet("end of the stretch");

      // The first silent sample is drawn in frame 1 of the stretch, processed in frame 2 and seen
      // in a snapshot one frame later, and the history is all silence L samples on
      drop_limit = env.max_taps / 2 + 2;
      for (int c = 0; c < 4; c++) begin
        check(dropped[c], $sformatf("channel %0d: FAR_ACTIVE never dropped", c));
        check(drop_frame[c] <= drop_limit, $sformatf(
              "channel %0d: FAR_ACTIVE dropped in frame %0d, expected by frame %0d",
              c,
              drop_frame[c],
              drop_limit
              ));
        read(channel_reg(c, `MH_REG_CH_STATE), state);
        check(!state[`MH_STATE_FAR_ACTIVE], $sformatf(
              "channel %0d: FAR_ACTIVE set at the end of the stretch", c));
        check(state[`MH_STATE_MODE_LSB+:`MH_MODE_W] == `MH_MODE_HOLD, $sformatf(
              "channel %0d: MODE %0d at the end of the stretch, expected HOLD",
              c,
              state[`MH_STATE_MODE_LSB+:`MH_MODE_W]
              ));
        read(channel_reg(c, `MH_REG_CH_L1), l1);
        check(held_l1[c] != 0, $sformatf("channel %0d: CH_L1 zero when the far end stopped", c));
        check(l1 == held_l1[c], $sformatf(
              "channel %0d: CH_L1 %s after the stretch, %s when the far end went inactive",
              c,
              mh_tb_hex(
                  l1
              ),
              mh_tb_hex(
                  held_l1[c]
              )
              ));
        count = echo.windows(c);
        note($sformatf(
             "channel %0d: %0d clipped Sin samples, largest |Sout| %0d, CH_STATE %s, CH_L1 %s",
             c,
             echo.clipped[c] - clipped_base[c],
             echo.peak_over(
                 c, window_base[c], count - 1
             ),
             mh_tb_hex(
                 state
             ),
             mh_tb_hex(
                 l1
             )
             ));
        check(echo.clipped[c] > clipped_base[c], $sformatf(
              "channel %0d: no full-scale Sin sample in the stretch", c));
      end
    endtask
  endclass

  // Clear commanded while frozen or bypassed, performed on release
  class mh_tb_test_clear_while_frozen extends mh_tb_test;
    localparam bit [31:0] Targets = 32'h03;
    localparam int Control = 2;

    mh_tb_echo_observer echo;
    int converge;
    int hold;
    bit [31:0] wideband;

    function new();
      super.new("clear_while_frozen");
    endfunction

    virtual function void configure();
      super.configure();
      converge = plusarg_int("CONVERGE", 1200);
      hold = plusarg_int("HOLD", 160);
      frames = 3 * converge + 6 * hold + 20;
      half_period();
      set_watchdog(frames);
    endfunction

    task run_frames(int count, string label);
      for (int f = 1; f <= count; f++) begin
        wait_frames(1);
        if (f % 800 == 0) note($sformatf("%s, %0d ms of %0d", label, f / 8, count / 8));
      end
    endtask

    function bit [1:0] mode_of(bit [31:0] state);
      return state[`MH_STATE_MODE_LSB+:`MH_MODE_W];
    endfunction

    // CH_STATE fields and CH_L1 of one channel
    task expect_channel(int channel, bit [1:0] mode, bit clear_pending, bit disabled, string label,
                        output bit [31:0] l1);
      bit [31:0] state;
      read(channel_reg(channel, `MH_REG_CH_STATE), state);
      read(channel_reg(channel, `MH_REG_CH_L1), l1);
      check(mode_of(state
            ) == mode && state[`MH_STATE_CLEAR_PENDING] == clear_pending &&
                state[`MH_STATE_DISABLED] == disabled,
            $sformatf(
            "%s: channel %0d CH_STATE %s, expected MODE %0d CLEAR_PENDING %0d DISABLED %0d",
            label,
            channel,
            mh_tb_hex(
                state
            ),
            mode,
            clear_pending,
            disabled
            ));
    endtask

    // Held channels keep CH_L1 from the first held pass to the last
    task hold_stretch(bit bypass, string label);
      bit [31:0] first_l1[2];
      bit [31:0] l1;
      bit [31:0] control_l1;

      write(bypass ? `MH_REG_CH_BYPASS : `MH_REG_CH_FREEZE, Targets);
      wait_frames(2);
      for (int c = 0; c < 2; c++) begin
        expect_channel(c, `MH_MODE_HOLD, 1'b0, bypass, {label, ", first held pass"}, first_l1[c]);
        check(first_l1[c] != 0, $sformatf("%s: channel %0d CH_L1 zero while held", label, c));
      end
      expect_channel(Control, `MH_MODE_ADAPT, 1'b0, 1'b0, label, control_l1);
      run_frames(hold, label);
      for (int c = 0; c < 2; c++) begin
        expect_channel(c, `MH_MODE_HOLD, 1'b0, bypass, {label, ", last held pass"}, l1);
        check(l1 == first_l1[c], $sformatf(
              "%s: channel %0d CH_L1 %s after %0d held frames, %s at the start",
              label,
              c,
              mh_tb_hex(
                  l1
              ),
              hold,
              mh_tb_hex(
                  first_l1[c]
              )
              ));
        note($sformatf("%s: channel %0d CH_L1 %s held for %0d frames", label, c, mh_tb_hex(l1), hold
             ));
      end
    endtask

    // A pending clear uses zero coefficients and writes nothing while held
    task clear_stretch(bit bypass, bit with_hold, string label);
      bit [31:0] l1;
      if (with_hold) write(bypass ? `MH_REG_CH_BYPASS : `MH_REG_CH_FREEZE, Targets);
      write(`MH_REG_CH_CLEAR, Targets);
      expect_reg(`MH_REG_CH_CLEAR, Targets, {label, ": CH_CLEAR before the strobe"});
      wait_frames(2);
      expect_reg(`MH_REG_CH_CLEAR, 0, {label, ": CH_CLEAR after the strobe"});
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        for (int c = 0; c < 2; c++) begin
          expect_channel(c, `MH_MODE_HOLD_ZERO, 1'b1, bypass, label, l1);
          check(l1 == 0, $sformatf(
                "%s: channel %0d CH_L1 %s with zero coefficients", label, c, mh_tb_hex(l1)));
        end
        expect_channel(Control, `MH_MODE_ADAPT, 1'b0, 1'b0, label, l1);
        if (repeat_index == 0) run_frames(hold, label);
      end
      note($sformatf("%s: CLEAR_PENDING held for %0d frames", label, hold));
    endtask

    // The first pass after the release clears, so a narrowband snapshot shows it
    task release_and_reconverge(bit bypass, string label);
      bit [31:0] l1;
      bit [31:0] state;
      int start[2];
      int count;
      real erle_before;
      string trace;

      for (int c = 0; c < 2; c++) start[c] = echo.windows(c);
      write(bypass ? `MH_REG_CH_BYPASS : `MH_REG_CH_FREEZE, 0);
      wait_frames(2);
      expect_channel(0, `MH_MODE_CLEAR, 1'b0, 1'b0, {label, ", first pass after release"}, l1);
      check(l1 == 0, $sformatf("%s: channel 0 CH_L1 %s after the clear", label, mh_tb_hex(l1)));
      read(channel_reg(1, `MH_REG_CH_STATE), state);
      check(!state[`MH_STATE_CLEAR_PENDING] && mode_of(state) == `MH_MODE_ADAPT, $sformatf(
            "%s: wideband channel 1 CH_STATE %s after the release, expected ADAPT with no clear pending",
            label,
            mh_tb_hex(
                state
            )
            ));
      run_frames(converge, {label, ", reconverging"});
      check_quiet(label);
      for (int c = 0; c < 2; c++) begin
        count = echo.windows(c);
        trace = "";
        for (int w = start[c]; w < count && w < start[c] + 10; w++) begin
          trace = {trace, $sformatf(" %.1f", echo.erle_db[c][w])};
        end
        note($sformatf("%s: channel %0d ERLE per 10 ms from the release, dB:%s", label, c, trace));
        erle_before = echo.erle_over(c, start[c] - 1, start[c] - 1);
        note($sformatf(
             "%s: channel %0d ERLE %.1f dB in the 10 ms before the release, %.1f dB in the 10 ms after, %.1f dB in the last 100 ms (lowest window %.1f dB)",
             label,
             c,
             erle_before,
             echo.erle_over(
                 c, start[c] + 1, start[c] + 1
             ),
             echo.erle_over(
                 c, count - 10, count - 1
             ),
             echo.lowest(
                 c, count - 10, count - 1
             )
             ));
        check(echo.lowest(c, count - 10, count - 1) >= ConvergedErle, $sformatf(
              "%s: channel %0d did not reconverge, lowest ERLE %.1f dB in the last 100 ms",
              label,
              c,
              echo.lowest(
                  c, count - 10, count - 1
              )
              ));
      end
    endtask

    virtual task run();
      bit [31:0] enable;
      int count;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Channel 0 narrowband and 1 wideband under test, channel 2 keeps adapting
      enable   = 32'h07;
      wideband = 32'h02;
      use_plant(0, FarWhite, -15.0, 8.0, 1.0, 1'b0, 50.0);
      use_plant(1, FarWhite, -18.0, 12.0, 2.0, 1'b1, 50.0);
      use_plant(Control, FarWhite, -15.0, 10.0, 1.5, 1'b0, 50.0);
      env.traffic.keep_samples = 1'b1;
      echo = new(env.traffic, env.log);
      env.frame.observer = echo;
      for (int c = 0; c < 3; c++) echo.window_length[c] = wideband[c] ? 160 : 80;
      set_channels(enable, wideband, 0, 0);
      start_run();

      run_frames(converge, "converging");
      check_quiet("converged");
      for (int c = 0; c < 3; c++) begin
        count = echo.windows(c);
        note($sformatf(
             "channel %0d converged: ERLE %.1f dB over the last 100 ms",
             c,
             echo.erle_over(
                 c, count - 10, count - 1
             )
             ));
      end

      note("freeze, then a clear while frozen");
      hold_stretch(1'b0, "frozen");
      clear_stretch(1'b0, 1'b0, "frozen with a clear");
      release_and_reconverge(1'b0, "freeze released");

      note("bypass and a clear at the same strobe");
      clear_stretch(1'b1, 1'b1, "bypassed with a clear");
      release_and_reconverge(1'b1, "bypass released");

      note("bypass alone");
      hold_stretch(1'b1, "bypassed");
      write(`MH_REG_CH_BYPASS, 0);
      run_frames(hold, "bypass released without a clear");
      check_quiet("end");
      count = echo.windows(Control);
      note($sformatf(
           "control channel %0d: ERLE %.1f dB over the last 100 ms",
           Control,
           echo.erle_over(
               Control, count - 10, count - 1
           )
           ));
    endtask
  endclass

  // Keeps every model record with the number of the frame that processed it
  class mh_tb_record_log extends mh_tb_observer;
    mh_tb_frame frame;
    mh_ref_result_t records[MaxChannels][$];
    longint frame_of[MaxChannels][$];

    function new(mh_tb_frame frame);
      this.frame = frame;
    endfunction

    virtual function void processed(int channel, int subframe, mh_ref_result_t result);
      records[channel].push_back(result);
      frame_of[channel].push_back(frame.frames_accepted);
    endfunction

    // Records of the channel in the given frame
    function void of_frame(int channel, longint number, ref mh_ref_result_t found[$]);
      found.delete();
      foreach (records[channel][n]) begin
        if (frame_of[channel][n] == number) found.push_back(records[channel][n]);
      end
    endfunction
  endclass

  // CH_CLEAR written in the frame whose last record declares divergence, with and without a freeze
  class mh_tb_test_clear_against_diverge extends mh_tb_test;
    // Divergence on the tenth tracking sample after every clear, long before the channel trains
    localparam bit [31:0] DivergeAlways = 32'h000A_7FFF;
    localparam int SearchFrames = 40;
    localparam int HoldFrames = 3;

    mh_tb_record_log log_of;
    bit [31:0] wideband;
    int met;

    function new();
      super.new("clear_against_diverge");
      met = 0;
    endfunction

    virtual function void configure();
      super.configure();
      frames = 4 * (SearchFrames + HoldFrames + 6) + 40;
      half_period();
      set_watchdog(frames);
    endfunction

    function bit [1:0] mode_of(bit [31:0] state);
      return state[`MH_STATE_MODE_LSB+:`MH_MODE_W];
    endfunction

    function string mode_name(int mode);
      case (mode)
        ModeAdapt: return "ADAPT";
        ModeClear: return "CLEAR";
        ModeHold: return "HOLD";
        default: return "HOLD_ZERO";
      endcase
    endfunction

    // Modes of the channel's records in one frame, first to last
    function string modes_in(int channel, longint number);
      mh_ref_result_t found[$];
      string text;
      log_of.of_frame(channel, number, found);
      text = "";
      foreach (found[n]) text = {text, (n > 0) ? " " : "", mode_name(found[n].mode)};
      return text;
    endfunction

    task expect_state(int channel, bit [1:0] mode, bit clear_pending, string label);
      bit [31:0] state;
      bit [31:0] l1;
      read(channel_reg(channel, `MH_REG_CH_STATE), state);
      read(channel_reg(channel, `MH_REG_CH_L1), l1);
      check(mode_of(state) == mode && state[`MH_STATE_CLEAR_PENDING] == clear_pending, $sformatf(
            "%s: channel %0d CH_STATE %s, expected MODE %s and CLEAR_PENDING %0d", label, channel,
            mh_tb_hex(state), mode_name(int'(mode)), clear_pending));
      if (mode != `MH_MODE_ADAPT) begin
        check(l1 == 0, $sformatf("%s: channel %0d CH_L1 %s, expected zero", label, channel,
                                 mh_tb_hex(l1)));
      end
    endtask

    // Divergences the model declared in one frame, over every channel
    function int divergences(longint number);
      mh_ref_result_t found[$];
      int total;
      total = 0;
      for (int c = 0; c < env.num_channels; c++) begin
        log_of.of_frame(c, number, found);
        foreach (found[n]) total += found[n].diverge_event;
      end
      return total;
    endfunction

    // Wait for a frame whose last record of the channel declares divergence
    task find_divergence(int channel, output longint number);
      mh_ref_result_t found[$];
      number = -1;
      for (int f = 0; f < SearchFrames && number < 0; f++) begin
        wait_frames(1);
        log_of.of_frame(channel, env.frame.frames_accepted, found);
        if (found.size() > 0 && found[$].diverge_event) number = env.frame.frames_accepted;
      end
    endtask

    task meet(int channel, bit frozen);
      string label;
      longint diverged;
      longint cleared;
      bit [31:0] count_before;
      bit [31:0] count_after;
      bit [31:0] mask;
      mh_ref_result_t found[$];
      int clears;

      label = $sformatf("channel %0d", channel);
      if (frozen) label = {label, ", frozen"};
      mask = 32'h1 << channel;
      find_divergence(channel, diverged);
      if (diverged < 0) begin
        fail($sformatf("%s: no divergence on the last record of a frame in %0d frames", label,
                       SearchFrames));
        return;
      end
      read(`MH_REG_DIVERGE_COUNT, count_before);

      // Request the clear, and freeze, before the strobe that posts the divergence
      if (frozen) write_check(`MH_REG_CH_FREEZE, mask);
      write(`MH_REG_CH_CLEAR, mask);
      expect_reg(`MH_REG_CH_CLEAR, mask, {label, ": CH_CLEAR before the strobe"});
      note($sformatf("%s: divergence in frame %0d (%s), CH_CLEAR written in the same frame", label,
                     diverged, modes_in(channel, diverged)));
      wait_frames(1);
      expect_reg(`MH_REG_CH_CLEAR, 0, {label, ": CH_CLEAR after the strobe"});
      read(`MH_REG_DIVERGE_COUNT, count_after);
      check(count_after - count_before == divergences(diverged), $sformatf(
            "%s: DIVERGE_COUNT %0d after the strobe, %0d before, %0d divergences in frame %0d",
            label, count_after, count_before, divergences(diverged), diverged));

      // Hold the clear, then release the freeze
      if (frozen) begin
        for (int f = 0; f < HoldFrames; f++) begin
          wait_frames(1);
          expect_state(channel, `MH_MODE_HOLD_ZERO, 1'b1, {label, ", held"});
        end
        write_check(`MH_REG_CH_FREEZE, 0);
        wait_frames(1);
      end
      cleared = env.frame.frames_accepted;

      // One clearing pass, then adaptation
      log_of.of_frame(channel, cleared, found);
      check(found.size() > 0 && found[0].mode == ModeClear, $sformatf(
            "%s: frame %0d runs %s, expected a CLEAR pass first", label, cleared,
            modes_in(channel, cleared)));
      wait_frames(1);
      expect_state(channel, wideband[channel] ? `MH_MODE_ADAPT : `MH_MODE_CLEAR, 1'b0,
                   {label, ", after the clearing frame"});
      wait_frames(1);
      expect_state(channel, `MH_MODE_ADAPT, 1'b0, {label, ", one frame later"});
      clears = 0;
      for (longint number = diverged + 1; number <= cleared + 1; number++) begin
        log_of.of_frame(channel, number, found);
        foreach (found[n]) clears += (found[n].mode == ModeClear);
      end
      check(clears == 1, $sformatf("%s: %0d clearing passes for one divergence and one CH_CLEAR",
                                   label, clears));
      note($sformatf("%s: frames %0d to %0d run %s | %s", label, cleared, cleared + 1,
                     modes_in(channel, cleared), modes_in(channel, cleared + 1)));
      met++;
    endtask

    virtual task run();
      bit [31:0] enable;

      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Channel 0 narrowband and 1 wideband, white far end
      enable = 32'h03;
      wideband = 32'h02;
      use_plant(0, FarWhite, -15.0, 10.0, 1.0, 1'b0, 50.0);
      use_plant(1, FarWhite, -15.0, 12.0, 2.0, 1'b1, 50.0);
      log_of = new(env.frame);
      env.frame.observer = log_of;
      set_channels(enable, wideband, 0, 0);
      write_check(`MH_REG_DIVERGE, DivergeAlways);
      start_run();
      wait_frames(4);

      for (int index = 0; index < 4; index++) meet(index % 2, index >= 2);
      check_quiet("end");
      check(met == 4, $sformatf("%0d of 4 clears met a divergence clear", met));
    endtask
  endclass

  // Reset in mid-traffic after every port event, then a reset with every port used just after it
  class mh_tb_test_reset_after_faults extends mh_tb_test;
    localparam int Short = 0;
    localparam int Twice = 1;
    localparam int Unused = 6;
    localparam int First = 3;
    localparam int ResetCycles = 1;
    bit [31:0] enable;
    bit [31:0] wideband;
    mh_tb_last_beat_observer beats;

    function new();
      super.new("reset_after_faults");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 10;
      set_watchdog(frames);
    endfunction

    function longint slot(int entry);
      return env.frame.slot_cycle(entry);
    endfunction

    // A cycle after the generated beats of this interval and before the quiet check
    function longint spare_cycle(int index);
      return env.next_t0() - env.traffic.tail + 20 + 8 * index;
    endfunction

    function void remove_beat(int stream, int channel, int subframe);
      for (int i = env.source[stream].queue.size() - 1; i >= 0; i--) begin
        if (env.source[stream].queue[i].user == {5'(channel), 1'(subframe)}) begin
          env.source[stream].queue.delete(i);
          return;
        end
      end
      fail($sformatf("no queued beat for channel %0d subframe %0d", channel, subframe));
    endfunction

    // Move queued beats out of first .. last, so that placed beats keep their cycles
    function void clear_window(longint first, longint last);
      mh_tb_beat_t moved[$];
      for (int s = 0; s < 2; s++) begin
        moved.delete();
        for (int i = env.source[s].queue.size() - 1; i >= 0; i--) begin
          if (env.source[s].queue[i].cycle >= first && env.source[s].queue[i].cycle <= last) begin
            moved.push_back(env.source[s].queue[i]);
            env.source[s].queue.delete(i);
          end
        end
        foreach (moved[i]) env.source[s].add(last + 1 + 4 * i, moved[i].user, moved[i].data);
      end
    endfunction

    // Every word must read non-zero, so that the reset has something to clear
    task expect_raised(bit [11:0] addr, string what);
      bit [31:0] value;
      read(addr, value);
      check(value != 0, $sformatf("%s reads zero before the reset", what));
    endtask

    // Every counter, flag and channel word that an event can set reads zero
    task expect_cleared(string label);
      bit [11:0] words[$];
      env.regs.status_words(words);
      words.push_back(`MH_REG_CH_ENABLE);
      words.push_back(`MH_REG_CH_WIDEBAND);
      foreach (words[i]) begin
        if (words[i] == `MH_REG_ID || words[i] == `MH_REG_CONFIG || words[i] == `MH_REG_STATUS ||
            words[i] == `MH_REG_FRAME_LOAD) begin
          continue;
        end
        expect_reg(words[i], 0, $sformatf("%s: %s", label, mh_tb_hex(32'(words[i]))));
      end
      expect_field(`MH_REG_STATUS, 32'h1, 0, {label, ": STATUS.PENDING"});
      for (int c = 0; c < env.num_channels; c++) begin
        expect_reg(channel_reg(c, `MH_REG_CH_STATE), 0, $sformatf("%s: CH_STATE of %0d", label, c));
        expect_reg(channel_reg(c, `MH_REG_CH_POWER), 0, $sformatf("%s: CH_POWER of %0d", label, c));
        expect_reg(channel_reg(c, `MH_REG_CH_L1), 0, $sformatf("%s: CH_L1 of %0d", label, c));
        expect_reg(channel_reg(c, `MH_REG_CH_UNDERRUN_COUNT), 0, $sformatf(
                   "%s: CH_UNDERRUN_COUNT of %0d", label, c));
        expect_reg(channel_reg(c, `MH_REG_CH_OVERRUN_COUNT), 0, $sformatf(
                   "%s: CH_OVERRUN_COUNT of %0d", label, c));
        expect_reg(channel_reg(c, `MH_REG_CH_DROP_COUNT), 0, $sformatf(
                   "%s: CH_DROP_COUNT of %0d", label, c));
      end
      check(!env.irq_prev, {label, ": irq high"});
    endtask

    // Raise every port event in frames 1 and 2
    task raise_events();
      longint t0;

      // Missing, duplicate, illegal and unexpected beats, and an early strobe
      t0 = env.frame.t0;
      remove_beat(Rin, Short, 0);
      env.add_beat(Rin, spare_cycle(0), Twice, 0, 16'h1357);
      env.add_beat(Rin, spare_cycle(1), env.num_channels, 0, 16'h0BAD);
      env.add_beat(Sin, spare_cycle(1), 31, 1, 16'h0BAD);
      env.add_beat(Rin, spare_cycle(2), Unused, 0, 16'h2468);
      env.extra_strobe(t0 + 2);
      check_quiet("events sent");

      // Drops and late handshakes on both streams
      wait_frames(1);
      env.sink[Sout].add_stall(slot(2), slot(4) + 1);
      env.sink[Rout].add_stall(slot(6), slot(6) + 1);
      check_quiet("events sorted and stalled");
      expect_raised(`MH_REG_STROBE_ERR_COUNT, "STROBE_ERR_COUNT");
      expect_raised(`MH_REG_PROTOCOL_COUNT, "PROTOCOL_COUNT");
      expect_raised(`MH_REG_LATE_SOUT_COUNT, "LATE_SOUT_COUNT");
      expect_raised(`MH_REG_LATE_ROUT_COUNT, "LATE_ROUT_COUNT");
      expect_raised(`MH_REG_UNDERRUN_FLAGS, "UNDERRUN_FLAGS");
      expect_raised(`MH_REG_OVERRUN_FLAGS, "OVERRUN_FLAGS");
      expect_raised(`MH_REG_DROP_FLAGS, "DROP_FLAGS");
      expect_raised(channel_reg(Short, `MH_REG_CH_UNDERRUN_COUNT), "CH_UNDERRUN_COUNT");
      expect_raised(channel_reg(Twice, `MH_REG_CH_OVERRUN_COUNT), "CH_OVERRUN_COUNT");
      expect_raised(channel_reg(1, `MH_REG_CH_DROP_COUNT), "CH_DROP_COUNT");
      expect_raised(channel_reg(0, `MH_REG_CH_POWER), "CH_POWER");
      expect_field(`MH_REG_IRQ_STATUS, 32'h7F, 32'h7F, "IRQ_STATUS before the reset");
      check(env.irq_prev, "irq low before the reset");
    endtask

    // Reset for one cycle in a slot whose beat drops, with an overrun and an illegal beat in the
    // cycle before and a strobe pulse in the reset cycle. The counts of all three events would
    // change at the end of the reset cycle, so the reset must win over each of them. In the reset
    // cycle itself both sinks are ready with a Sout beat held, a beat waits on each input and a
    // read is in its access phase, and none of them may complete before the next cycle.
    task reset_with_events_in_flight();
      longint start;
      longint released;
      mh_tb_apb_op held_read;

      wait_frames(1);
      start = slot(6);
      released = start + ResetCycles;
      clear_window(start - 40, released + 2);
      env.sink[Sout].add_stall(slot(4), start);
      env.add_beat(Rin, start - 30, Twice, 0, 16'h1111);
      env.add_beat(Rin, start - 1, Twice, 0, 16'h2222);
      env.add_beat(Sin, start - 1, env.num_channels + 1, 0, 16'h0BAD);
      env.add_beat(Rin, start, Short, 0, 16'h3333);
      env.add_beat(Sin, start, Short, 0, 16'h4444);
      env.extra_strobe(released - 1);
      wait_apb_idle();
      held_read = env.queue_apb(1'b0, `MH_REG_PROTOCOL_COUNT, 0, start);
      env.apply_reset(start, ResetCycles);
      wait_until(start);
      check(env.frame.out_valid[Sout] && env.frame.out_entry[Sout].user == 6'd4,
            "Sout beat of entry 4 not held into the reset");
      check(env.accept_cycle[Rin] == start - 1 && env.accept_cycle[Sin] == start - 1,
            "the beats of the cycle before the reset were not taken then");
      note($sformatf(
           "reset at T0+%0d (cycle %0d) for %0d cycle, strobe pulse in cycle %0d",
           start - env.frame.t0,
           start,
           ResetCycles,
           released - 1
           ));
      wait_until(released + 1);
      check(env.accept_cycle[Rin] == released && env.accept_cycle[Sin] == released, $sformatf(
            "beats offered in the reset cycle taken in cycles %0d and %0d, expected %0d",
            env.accept_cycle[Rin],
            env.accept_cycle[Sin],
            released
            ));
      check(held_read.done && held_read.done_cycle == released && held_read.rdata == 0, $sformatf(
            "PROTOCOL_COUNT read in the reset cycle completed in cycle %0d with %s, expected %0d with 0",
            held_read.done_cycle,
            mh_tb_hex(
                held_read.rdata
            ),
            released
            ));
      check(!env.frame.any_accepted, "the model took the strobe pulse of the last reset cycle");
      expect_cleared("after the reset");
    endtask

    // Strobe pulse, beat on each input and CH_ENABLE write all in the first cycle after reset
    task reset_then_first_cycle();
      longint start;
      longint released;
      bit [15:0] rin_data;
      bit [15:0] sin_data;
      mh_tb_apb_op enable_write;

      env.stop_strobes();
      env.traffic_on = 1'b0;
      wait_until(env.frame.last_slot_passed_at() + 4);
      while (env.source[Rin].queue.size() > 0 || env.source[Sin].queue.size() > 0 ||
             env.source[Rin].valid || env.source[Sin].valid) begin
        wait_cycles(64);
      end
      wait_apb_idle();
      start = env.now + 40;
      released = start + 2;
      rin_data = 16'(rng.range(-12000, 12000));
      sin_data = 16'(rng.range(-12000, 12000));
      env.extra_strobe(released);
      env.add_beat(Rin, released, First, 0, rin_data);
      env.add_beat(Sin, released, First, 0, sin_data);
      enable_write = env.queue_apb(1'b1, `MH_REG_CH_ENABLE, 32'h1 << First, released);
      env.apply_reset(start, released - start);
      note($sformatf(
           "reset in cycles %0d to %0d, every port used in cycle %0d", start, released - 1, released
           ));

      wait_until(released + 2);
      check(env.accept_cycle[Rin] == released && env.accept_cycle[Sin] == released, $sformatf(
            "beats of the first cycle after reset taken in cycles %0d and %0d, expected %0d",
            env.accept_cycle[Rin],
            env.accept_cycle[Sin],
            released
            ));
      check(
          enable_write.done && enable_write.done_cycle == released, $sformatf(
          "CH_ENABLE write completed in cycle %0d, expected %0d", enable_write.done_cycle, released
          ));
      check(env.frame.any_accepted && env.frame.t0 == released + 1,
            "the model did not take the strobe of the first cycle after reset");
      expect_reg(`MH_REG_FRAME_COUNT, 1, "FRAME_COUNT after the strobe of the first cycle");
      expect_field(`MH_REG_STATUS, 32'h1, 0, "STATUS.PENDING after that strobe");

      // Carry on with channel First alone
      env.traffic.send_enable   = 32'h1 << First;
      env.traffic.send_wideband = 0;
      env.start_strobes(released + env.period);
      env.start_traffic();
      check_quiet("frame 1 after the reset");
      wait_frames(1);
      check_quiet("frame 2 after the reset");
      check(
          beats.cycle_seen[Rout][2*First] > released + env.period &&
            beats.data[Rout][2*First] == rin_data,
          $sformatf(
          "Rout of channel %0d carried %h in cycle %0d, expected the Rin beat %h of cycle %0d",
          First,
          beats.data[Rout][2*First],
          beats.cycle_seen[Rout][2*First],
          rin_data,
          released
          ));
      check(
          beats.cycle_seen[Sout][2*First] > released + env.period &&
            16'(beats.entry_seen[Sout][2*First].d) == sin_data,
          $sformatf(
          "Sout of channel %0d came from Sin %h, expected the Sin beat %h of cycle %0d",
          First,
          16'(beats.entry_seen[Sout][2*First].d),
          sin_data,
          released
          ));
      expect_reg(`MH_REG_CH_ENABLE, 32'h1 << First, "CH_ENABLE written in the first cycle");
      expect_reg(channel_reg(First, `MH_REG_CH_UNDERRUN_COUNT), 0, "CH_UNDERRUN_COUNT");
      expect_reg(`MH_REG_PROTOCOL_COUNT, 0, "PROTOCOL_COUNT");
      expect_reg(`MH_REG_FRAME_COUNT, 2, "FRAME_COUNT");
      wait_frames(1);
      check_quiet("frame 3 after the reset");
    endtask

    virtual task run();
      wait_reset_done();
      if (env.num_channels < 8) begin
        env.log.fatal("test needs NUM_CHANNELS of 8 or more");
        return;
      end
      beats = new();
      env.frame.observer = beats;
      enable = 32'h3F;
      wideband = 32'h0A;
      use_plant(0, FarWhite, -15.0, 10.0, 2.0, 1'b0, 45.0);
      use_plant(First, FarWhite, -15.0, 12.0, 3.0, 1'b1, 45.0);
      set_channels(enable, wideband, 0, 0);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      start_run();
      wait_frames(1);
      note("raising every port event");
      raise_events();
      note("reset with events in flight");
      reset_with_events_in_flight();
      set_channels(enable, wideband, 0, 0);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      for (int f = 1; f <= 3; f++) begin
        wait_frames(1);
        check_quiet($sformatf("frame %0d after the first reset", f));
      end
      note("reset with an access on every port in the first cycle after it");
      reset_then_first_cycle();
    endtask
  endclass

  // Output register at the edges of a slot: a stalled beat taken in the cycle before the next
  // slot lets that slot load, one cycle later the next sample drops
  class mh_tb_test_stall_slot_edges extends mh_tb_test;
    mh_tb_last_beat_observer beats;
    bit [31:0] late_base[2];
    bit [31:0] drop_base[MaxChannels];

    function new();
      super.new("stall_slot_edges");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 8;
      set_watchdog(frames);
    endfunction

    function longint slot(int entry);
      return env.frame.slot_cycle(entry);
    endfunction

    task read_base();
      read(`MH_REG_LATE_SOUT_COUNT, late_base[Sout]);
      read(`MH_REG_LATE_ROUT_COUNT, late_base[Rout]);
      for (int c = 0; c < env.num_channels; c++) begin
        read(channel_reg(c, `MH_REG_CH_DROP_COUNT), drop_base[c]);
      end
    endtask

    // Late counts of both streams and the drops of one channel, all others unchanged
    task expect_counts(string label, int late_sout, int late_rout, int channel, int drops);
      bit [31:0] value;
      read(`MH_REG_LATE_SOUT_COUNT, value);
      check(
          value - late_base[Sout] == late_sout, $sformatf(
          "%s: LATE_SOUT_COUNT rose by %0d, expected %0d", label, value - late_base[Sout], late_sout
          ));
      read(`MH_REG_LATE_ROUT_COUNT, value);
      check(
          value - late_base[Rout] == late_rout, $sformatf(
          "%s: LATE_ROUT_COUNT rose by %0d, expected %0d", label, value - late_base[Rout], late_rout
          ));
      for (int c = 0; c < env.num_channels; c++) begin
        read(channel_reg(c, `MH_REG_CH_DROP_COUNT), value);
        check(value - drop_base[c] == ((c == channel) ? drops : 0), $sformatf(
              "%s: CH_DROP_COUNT of channel %0d rose by %0d, expected %0d",
              label,
              c,
              value - drop_base[c],
              (c == channel) ? drops : 0
              ));
      end
    endtask

    task expect_delivery(int stream, int entry, longint cycle, string label);
      check(beats.cycle_seen[stream][entry] == cycle, $sformatf(
            "%s: %s entry %0d taken in cycle T0+%0d, expected T0+%0d",
            label,
            (stream == Sout) ? "Sout" : "Rout",
            entry,
            beats.cycle_seen[stream][entry] - env.frame.t0,
            cycle - env.frame.t0
            ));
    endtask

    virtual task run();
      bit [31:0] all;

      wait_reset_done();
      if (env.num_channels < 8) begin
        env.log.fatal("test needs NUM_CHANNELS of 8 or more");
        return;
      end
      beats = new();
      env.frame.observer = beats;
      all = channel_mask();
      set_channels(all, all, 0, 0);
      expect_config_at(1, all, all);
      start_run();
      mark_deliveries();
      wait_frames(1);
      check_quiet("frame 1");
      read_base();

      // Sout beat 2 taken in the cycle before slot 3 loads beat 3 there
      wait_frames(1);
      env.sink[Sout].add_stall(slot(2), slot(3) - 1);
      wait_until(slot(3) + 2);
      expect_delivery(Sout, 2, slot(3) - 1, "stall to the cycle before the next slot");
      expect_delivery(Sout, 3, slot(3), "stall to the cycle before the next slot");
      check_quiet("frame 2");
      check_deliveries("frame 2");
      expect_counts("stall to the cycle before the next slot", 1, 0, 0, 0);
      read_base();

      // Rout beat 6 taken in slot 7 itself, so sample 7 drops
      wait_frames(1);
      env.sink[Rout].add_stall(slot(6), slot(7));
      wait_until(slot(7) + 2);
      expect_delivery(Rout, 6, slot(7), "stall through the cycle before the next slot");
      check_quiet("frame 3");
      expect_counts("stall through the cycle before the next slot", 0, 1, 3, 1);
      read_base();

      // Both streams drop subframe 1 of channel 5 in one cycle
      wait_frames(1);
      env.sink[Sout].add_stall(slot(10), slot(11) + 1);
      env.sink[Rout].add_stall(slot(10), slot(11) + 1);
      wait_until(slot(11) + 3);
      expect_delivery(Sout, 10, slot(11) + 1, "both streams stalled over slot 11");
      expect_delivery(Rout, 10, slot(11) + 1, "both streams stalled over slot 11");
      check_quiet("frame 4");
      expect_counts("both streams stalled over slot 11", 1, 1, 5, 2);
      expect_field(`MH_REG_DROP_FLAGS, 32'h1 << 5, 32'h1 << 5, "DROP_FLAGS of channel 5");
      expect_field(`MH_REG_IRQ_STATUS, 32'h1 << `MH_IRQ_DROP, 32'h1 << `MH_IRQ_DROP,
                   "IRQ_STATUS.DROP");
      read_base();

      // A stall in the cycle before a slot with the register empty, and one in the slot cycle
      wait_frames(1);
      env.sink[Sout].add_stall(slot(12) - 1, slot(12));
      env.sink[Rout].add_stall(slot(14), slot(14) + 1);
      wait_until(slot(14) + 3);
      expect_delivery(Sout, 12, slot(12), "stall in the cycle before the slot");
      expect_delivery(Rout, 14, slot(14) + 1, "stall in the slot cycle");
      check_quiet("frame 5");
      expect_counts("stalls of one cycle", 0, 1, 0, 0);

      // Every sample of the frames after the first is delivered or counted as dropped
      for (int f = 6; f <= frames; f++) begin
        wait_frames(1);
        check_quiet($sformatf("frame %0d", f));
      end
      check(env.frame.beats_dropped[Sout] == 1 && env.frame.beats_dropped[Rout] == 2, $sformatf(
            "model dropped %0d Sout and %0d Rout beats, expected 1 and 2",
            env.frame.beats_dropped[Sout],
            env.frame.beats_dropped[Rout]
            ));
    endtask
  endclass

  // Input beats at full rate on both streams, across accepted and ignored strobes
  class mh_tb_test_input_burst extends mh_tb_test;
    localparam int Twice = 1;
    localparam int Repeats = 3;
    localparam int IllegalCycles = 4;
    bit [31:0] enable;
    bit [31:0] wideband;
    bit [5:0] entries[$];
    mh_tb_last_beat_observer beats;
    bit [15:0] last_rin;
    bit [15:0] last_sin;

    function new();
      super.new("input_burst");
    endfunction

    virtual function void configure();
      super.configure();
      frames = 9;
      set_watchdog(frames);
    endfunction

    function bit [15:0] draw();
      return 16'(rng.range(-10000, 10000));
    endfunction

    // Entries from first to last of the expected list, one per cycle on both streams
    function void burst(longint cycle, int first, int last, bit reverse);
      int index;
      for (int i = 0; i <= last - first; i++) begin
        index = reverse ? last - i : first + i;
        env.add_beat(Rin, cycle + i, entries[index][5:1], entries[index][0], draw());
        env.add_beat(Sin, cycle + i, entries[index][5:1], entries[index][0], draw());
      end
    endfunction

    function longint middle();
      return env.frame.t0 + env.period / 2;
    endfunction

    task expect_overruns(string label, int channel, int count);
      for (int c = 0; c < env.num_channels; c++) begin
        expect_reg(channel_reg(c, `MH_REG_CH_OVERRUN_COUNT), (c == channel) ? count : 0, $sformatf(
                   "%s: CH_OVERRUN_COUNT of channel %0d", label, c));
      end
    endtask

    // Every beat of a burst is taken in the cycle it is offered
    task expect_taken(longint cycle, string label);
      wait_until(cycle + 1);
      check(env.accept_cycle[Rin] == cycle && env.accept_cycle[Sin] == cycle, $sformatf(
            "%s: last beats taken in cycles %0d and %0d, expected %0d",
            label,
            env.accept_cycle[Rin],
            env.accept_cycle[Sin],
            cycle
            ));
    endtask

    virtual task run();
      int count;
      int half;
      longint t0;
      longint swap_t0;
      longint ignored;

      wait_reset_done();
      if (env.num_channels < 8) begin
        env.log.fatal("test needs NUM_CHANNELS of 8 or more");
        return;
      end
      beats = new();
      env.frame.observer = beats;
      enable = channel_mask();
      wideband = 32'h5555_5555 & channel_mask();
      for (int c = 0; c < env.num_channels; c++) begin
        entries.push_back({5'(c), 1'b0});
        if (wideband[c]) entries.push_back({5'(c), 1'b1});
      end
      count = entries.size();
      half  = count / 2;
      set_channels(enable, wideband, 0, 0);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      expect_config_at(1, enable, wideband);

      // The testbench sends no beats of its own
      env.traffic.send_enable = 0;
      start_run();
      mark_deliveries();
      burst(env.now + 40, 0, count - 1, 1'b0);
      expect_taken(env.now + 40 + count - 1, "first burst");

      // Frame 1: every entry back to back, in reverse order
      wait_frames(1);
      burst(middle(), 0, count - 1, 1'b1);
      expect_taken(middle() + count - 1, "reverse burst");
      check_quiet("frame 1");

      // Frames 2 and 3: one unbroken burst from T0-half to T0+half-1 of strobe 3
      wait_frames(1);
      swap_t0 = env.next_t0();
      burst(middle(), 0, half - 1, 1'b0);
      burst(swap_t0 - (count - half), half, count - 1, 1'b0);
      burst(swap_t0, 0, half - 1, 1'b0);
      check_quiet("frame 2");
      check_deliveries("frame 2");
      expect_taken(swap_t0 - 1, "burst up to the strobe");
      wait_frames(1);
      check(env.frame.t0 == swap_t0, $sformatf("strobe at cycle %0d not accepted", swap_t0));
      expect_taken(swap_t0 + half - 1, "burst from the strobe");
      burst(middle(), half, count - 1, 1'b0);
      check_quiet("frame 3");
      check_deliveries("frame 3");
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 0, "UNDERRUN_FLAGS after the burst across the strobe");
      expect_overruns("burst across the strobe", 0, 0);

      // Frame 4: a burst, the same entry three more times on both streams, then illegal beats
      wait_frames(1);
      t0 = middle();
      burst(t0, 0, count - 1, 1'b0);
      for (int i = 0; i < Repeats; i++) begin
        last_rin = draw();
        last_sin = draw();
        env.add_beat(Rin, t0 + count + i, Twice, 0, last_rin);
        env.add_beat(Sin, t0 + count + i, Twice, 0, last_sin);
      end
      for (int i = 0; i < IllegalCycles; i++) begin
        env.add_beat(Rin, t0 + count + Repeats + i, env.num_channels + i, i % 2, 16'h0BAD);
        env.add_beat(Sin, t0 + count + Repeats + i, 31 - i, 0, 16'h0BAD);
      end
      expect_taken(t0 + count + Repeats + IllegalCycles - 1, "repeats and illegal beats");
      check_quiet("frame 4");
      expect_overruns("three repeats on both streams", Twice, 2 * Repeats);
      expect_reg(`MH_REG_OVERRUN_FLAGS, 32'h1 << Twice, "OVERRUN_FLAGS");
      expect_reg(`MH_REG_PROTOCOL_COUNT, 2 * IllegalCycles, "PROTOCOL_COUNT after illegal beats");

      // Frame 5: a burst across the T0 of a strobe that comes during the slots
      wait_frames(1);
      ignored = env.frame.t0 + env.slot_first + 2 * env.slot_pitch;
      env.extra_strobe(ignored - 1);
      burst(ignored - half, 0, count - 1, 1'b0);
      expect_taken(ignored - half + count - 1, "burst across an ignored strobe");
      check(env.frame.t0 == ignored - env.slot_first - 2 * env.slot_pitch,
            "the model took the strobe during the slots");
      check_quiet("frame 5");
      expect_reg(`MH_REG_STROBE_ERR_COUNT, 1, "STROBE_ERR_COUNT");

      // Frame 6 sends the samples of frame 4, the last repeat among them
      wait_frames(1);
      burst(middle(), 0, count - 1, 1'b0);
      check_quiet("frame 6");
      check(
          beats.data[Rout][2*Twice] == last_rin &&
            16'(beats.entry_seen[Sout][2*Twice].d) == last_sin,
          $sformatf(
          "channel %0d left with Rin %h and Sin %h, expected the last repeat %h and %h",
          Twice,
          beats.data[Rout][2*Twice],
          16'(beats.entry_seen[Sout][2*Twice].d),
          last_rin,
          last_sin
          ));

      // Frames 7 to 9: plain bursts, and every sample delivered
      for (int f = 7; f <= frames; f++) begin
        wait_frames(1);
        if (f < frames) burst(middle(), 0, count - 1, rng.chance(500));
        check_quiet($sformatf("frame %0d", f));
      end
      expect_reg(`MH_REG_UNDERRUN_FLAGS, 0, "UNDERRUN_FLAGS at the end");
      expect_overruns("end", Twice, 2 * Repeats);
      check(
          env.frame.beats_delivered[Sout] == (frames - 1) * count &&
            env.frame.beats_delivered[Rout] == (frames - 1) * count,
          $sformatf(
          "%0d Sout and %0d Rout beats delivered, expected %0d each",
          env.frame.beats_delivered[Sout],
          env.frame.beats_delivered[Rout],
          (frames - 1) * count
          ));
    endtask
  endclass

  function automatic mh_tb_test mh_tb_create_test(string name);
    case (name)
      "basic": begin
        mh_tb_test_basic test;
        test = new();
        return test;
      end
      "random_traffic": begin
        mh_tb_test_random_traffic test;
        test = new();
        return test;
      end
      "reset_mid_traffic": begin
        mh_tb_test_reset_mid_traffic test;
        test = new();
        return test;
      end
      "mode_switch_all": begin
        mh_tb_test_mode_switch_all test;
        test = new();
        return test;
      end
      "mode_mix": begin
        mh_tb_test_mode_mix test;
        test = new();
        return test;
      end
      "enable_disable": begin
        mh_tb_test_enable_disable test;
        test = new();
        return test;
      end
      "port_errors": begin
        mh_tb_test_port_errors test;
        test = new();
        return test;
      end
      "strobe_edge_beats": begin
        mh_tb_test_strobe_edge_beats test;
        test = new();
        return test;
      end
      "strobe_errors": begin
        mh_tb_test_strobe_errors test;
        test = new();
        return test;
      end
      "long_stall": begin
        mh_tb_test_long_stall test;
        test = new();
        return test;
      end
      "small_wideband": begin
        mh_tb_test_small_wideband test;
        test = new();
        return test;
      end
      "busy_strobe": begin
        mh_tb_test_busy_strobe test;
        test = new();
        return test;
      end
      "frame_load_wb": begin
        mh_tb_test_frame_load_wb test;
        test = new();
        return test;
      end
      "event_timing": begin
        mh_tb_test_event_timing test;
        test = new();
        return test;
      end
      "slot_2000": begin
        mh_tb_test_slot_2000 test;
        test = new();
        return test;
      end
      "erle": begin
        mh_tb_test_erle test;
        test = new();
        return test;
      end
      "erle_low": begin
        mh_tb_test_erle_low test;
        test = new();
        return test;
      end
      "pulse_far_end": begin
        mh_tb_test_pulse_far_end test;
        test = new();
        return test;
      end
      "clipped_near_silent_far": begin
        mh_tb_test_clipped_near_silent_far test;
        test = new();
        return test;
      end
      "clear_while_frozen": begin
        mh_tb_test_clear_while_frozen test;
        test = new();
        return test;
      end
      "clear_against_diverge": begin
        mh_tb_test_clear_against_diverge test;
        test = new();
        return test;
      end
      "reset_after_faults": begin
        mh_tb_test_reset_after_faults test;
        test = new();
        return test;
      end
      "stall_slot_edges": begin
        mh_tb_test_stall_slot_edges test;
        test = new();
        return test;
      end
      "input_burst": begin
        mh_tb_test_input_burst test;
        test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
