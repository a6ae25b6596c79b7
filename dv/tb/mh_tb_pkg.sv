// Mahina-LEC testbench components

`include "mh_defs.vh"

// Cycle counts are longint and sizes int, and the mix is intended throughout
/* verilator lint_off WIDTHEXPAND */

package mh_tb_pkg;

  import mh_ref_pkg::*;
  import mh_plant_pkg::*;

  localparam int MaxChannels = `MH_MAX_CHANNELS;
  localparam int MaxEntries = 2 * `MH_MAX_CHANNELS;
  localparam int NumIrq = `MH_IRQ_W;
  localparam int MaxErrorsShown = 10;
  localparam int HalfPeriod = 1;

  // Shipped sizes and the frame load target at them
  localparam int ShippedChannels = 32;
  localparam int ShippedTaps = 1024;
  localparam longint LoadTarget = 36000;

  // Stream indices of the input and output pairs
  localparam int Rin = 0;
  localparam int Sin = 1;
  localparam int Sout = 0;
  localparam int Rout = 1;

  // Fine-step registers
  localparam bit [11:0] RegFineStep = 12'h094;
  localparam bit [11:0] RegFineRise = 12'h098;

  typedef enum int {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } mh_tb_apb_phase_e;

  typedef enum int {
    RegUnmapped,
    RegRo,
    RegRw,
    RegSh,
    RegW1c,
    RegClear
  } mh_tb_reg_kind_e;

  // Port values seen in one cycle
  typedef struct {
    bit        rst_n;
    bit        rst_prev;
    bit        frame_strobe;
    bit        strobe_prev;
    bit        in_valid[2];
    bit        in_ready[2];
    bit [15:0] in_data[2];
    bit [5:0]  in_user[2];
    bit        out_valid[2];
    bit        out_ready[2];
    bit [15:0] out_data[2];
    bit [5:0]  out_user[2];
    bit        psel;
    bit        penable;
    bit        pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [31:0] prdata;
    bit        pready;
    bit        pslverr;
    bit        irq;
  } mh_tb_ports_t;

  // Values the testbench drives in the next cycle
  typedef struct {
    bit        rst_n;
    bit        frame_strobe;
    bit        in_valid[2];
    bit [15:0] in_data[2];
    bit [5:0]  in_user[2];
    bit        out_ready[2];
    bit        psel;
    bit        penable;
    bit        pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
  } mh_tb_drive_t;

  typedef struct {
    longint    cycle;
    bit [5:0]  user;
    bit [15:0] data;
  } mh_tb_beat_t;

  // Output buffer entry with what the model knows about its sample
  typedef struct {
    bit        valid;
    bit [15:0] data;
    bit [5:0]  user;
    int        mode;
    shortint   x;
    shortint   d;
    bit        missing;
    int        mu_eff;
  } mh_tb_entry_t;

  typedef enum int {
    EffectIrqClear,
    EffectIrqEnable,
    EffectFlagClear,
    EffectIrqSet,
    EffectUnderrun,
    EffectOverrun,
    EffectDrop,
    EffectProtocol,
    EffectLate,
    EffectStrobeError,
    EffectEpc,
    EffectDiverge,
    EffectFrame
  } mh_tb_effect_e;

  // Register change at the end of one cycle. Software writes sort ahead of hardware sets of
  // the same cycle, so a set wins.
  typedef struct {
    longint        cycle;
    bit            software;
    mh_tb_effect_e kind;
    int            index;
    bit [31:0]     value;
  } mh_tb_effect_t;

  typedef struct {
    shortint rin;
    shortint sin;
    real     echo;
    real     noise;
  } mh_tb_sample_t;

  function automatic string mh_tb_hex(bit [31:0] value);
    return $sformatf("0x%08h", value);
  endfunction

  // Seeded xorshift64* generator, so runs repeat on any simulator
  class mh_tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'hD1B5_4A32_D192_ED03;
      state = state ^ (state >> 31);
      if (state == 0) state = 64'h1;
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(below(32'(high - low + 1)));
    endfunction

    function bit chance(int permille);
      return below(1000) < permille;
    endfunction
  endclass

  // Error log shared by every component
  class mh_tb_log;
    longint now;
    int errors;
    string first_error;
    int max_errors;
    bit abort;

    function new();
      now = 0;
      errors = 0;
      first_error = "";
      if (!$value$plusargs("MAXERRORS=%d", max_errors)) max_errors = 20;
      abort = 1'b0;
    endfunction

    function void error(string message);
      if (errors == 0) first_error = $sformatf("cycle %0d: %s", now, message);
      errors++;
      if (errors <= MaxErrorsShown) $display("[%0d] ERROR %s", now, message);
      if (errors >= max_errors) abort = 1'b1;
    endfunction

    function void fatal(string message);
      error(message);
      abort = 1'b1;
    endfunction

    function void note(string message);
      $display("[%0d] %s", now, message);
      $fflush();
    endfunction
  endclass

  class mh_tb_apb_op;
    bit            write;
    bit     [11:0] addr;
    bit     [31:0] wdata;
    longint        target;
    bit            done;
    bit     [31:0] rdata;
    bit            slverr;
    longint        done_cycle;
    bit            side;

    function new(bit write, bit [11:0] addr, bit [31:0] wdata, longint target);
      this.write = write;
      this.addr = addr;
      this.wdata = wdata;
      this.target = target;
      side = 1'b0;
      done = 1'b0;
      rdata = 0;
      slverr = 1'b0;
      done_cycle = -1;
    endfunction
  endclass

  // APB master with optional completion cycle per transfer
  class mh_tb_apb_master;
    mh_tb_apb_op queue[$];
    mh_tb_apb_op current;
    mh_tb_apb_phase_e phase;
    mh_tb_log log;
    bit psel;
    bit penable;
    bit pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;

    // One transfer that completes in side_from or later, in a gap that no queued one needs
    mh_tb_apb_op side;
    longint side_from;

    function new(mh_tb_log log);
      this.log = log;
      current = null;
      side = null;
      side_from = -1;
      phase = ApbIdle;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = 0;
      pwdata = 0;
    endfunction

    function bit busy();
      return phase != ApbIdle || queue.size() > 0;
    endfunction

    // Return the transfer that completed in the sampled cycle
    function mh_tb_apb_op sample (bit pready);
      mh_tb_apb_op finished;
      finished = null;
      if (phase == ApbAccess && pready) begin
        finished = current;
        current = null;
        phase = ApbIdle;
      end
      return finished;
    endfunction

    function void drive(longint next_cycle, mh_tb_rng rng);
      case (phase)
        ApbSetup: phase = ApbAccess;
        ApbIdle: begin
          if (queue.size() > 0) begin
            if (queue[0].target < 0 || queue[0].target == next_cycle + 1) begin
              current = queue.pop_front();
              phase   = ApbSetup;
            end else if (queue[0].target <= next_cycle) begin
              log.error($sformatf(
                        "APB transfer to %s missed its completion cycle %0d",
                        mh_tb_hex(
                            32'(queue[0].addr)
                        ),
                        queue[0].target
                        ));
              current = queue.pop_front();
              phase   = ApbSetup;
            end
          end

          // Start the side transfer only if the queued one needs neither of its cycles
          if (phase == ApbIdle && side != null && next_cycle + 1 >= side_from &&
              (queue.size() == 0 || queue[0].target >= next_cycle + 3)) begin
            current = side;
            current.side = 1'b1;
            side = null;
            phase = ApbSetup;
          end
        end
        default:  ;
      endcase

      psel = phase != ApbIdle;
      penable = phase == ApbAccess;

      // Address, direction and data hold from setup through access, even unused read data
      if (phase == ApbSetup) begin
        pwrite = current.write;
        paddr  = current.addr;
        pwdata = current.write ? current.wdata : rng.next();
      end else if (phase == ApbIdle) begin
        pwrite = rng.chance(500);
        paddr  = 12'(rng.next());
        pwdata = rng.next();
      end
    endfunction
  endclass

  // Engine idle within the load target of every accepted frame at the shipped size. STATUS is
  // read no earlier than T0 plus the target, so an idle engine there proves the bound, and the
  // FRAME_LOAD read that follows it must then hold the load of that frame.
  class mh_tb_load_check;
    mh_tb_apb_master apb;
    mh_tb_log log;
    longint bound;
    longint t0;
    longint idle_cycle;
    mh_tb_apb_op status_read;
    mh_tb_apb_op load_read;
    longint frames_checked;
    longint frames_cut;
    longint load_max;
    longint load_max_t0;

    function new(mh_tb_apb_master apb, mh_tb_log log, longint bound);
      this.apb = apb;
      this.log = log;
      this.bound = bound;
      t0 = -1;
      idle_cycle = -1;
      status_read = null;
      load_read = null;
      frames_checked = 0;
      frames_cut = 0;
      load_max = -1;
      load_max_t0 = -1;
    endfunction

    function bit enabled();
      return bound > 0;
    endfunction

    // Drop the frame that a reset cuts short
    function void reset();
      if (t0 >= 0) frames_cut++;
      t0 = -1;
      status_read = null;
      load_read = null;
      apb.side = null;
    endfunction

    // Queue the STATUS read of a newly accepted frame
    function void accept(longint cycle);
      if (!enabled()) return;
      if (t0 >= 0) begin
        log.error($sformatf("frame load from T0 %0d not read back before the next T0 %0d", t0,
                            cycle));
      end
      t0 = cycle;
      load_read = null;
      status_read = new(1'b0, `MH_REG_STATUS, 0, -1);
      apb.side = status_read;
      apb.side_from = cycle + bound;
    endfunction

    // Judge STATUS, then FRAME_LOAD
    function void completed(mh_tb_apb_op op);
      longint load;
      if (op == status_read) begin
        status_read = null;
        if (op.rdata[1]) begin
          log.error($sformatf(
                    "engine still busy at T0+%0d of the frame from T0 %0d, above the load target %0d",
                    op.done_cycle - t0,
                    t0,
                    bound
                    ));
          frames_checked++;
          t0 = -1;
          return;
        end
        idle_cycle = op.done_cycle;
        load_read = new(1'b0, `MH_REG_FRAME_LOAD, 0, -1);
        apb.side = load_read;
        apb.side_from = -1;
      end else if (op == load_read) begin
        load_read = null;
        load = longint'(op.rdata[15:0]);
        if (load > bound) begin
          log.error($sformatf("FRAME_LOAD %0d of the frame from T0 %0d above the load target %0d",
                              load, t0, bound));
        end
        if (load < 2 || t0 + load > idle_cycle) begin
          log.error($sformatf(
                    "FRAME_LOAD %0d of the frame from T0 %0d, but STATUS read idle at T0+%0d",
                    load,
                    t0,
                    idle_cycle - t0
                    ));
        end
        if (load > load_max) begin
          load_max = load;
          load_max_t0 = t0;
        end
        frames_checked++;
        t0 = -1;
      end
    endfunction
  endclass

  // AXI4-Stream source, one beat per cycle at most, in cycle order
  class mh_tb_source;
    mh_tb_beat_t queue[$];
    bit valid;
    bit [15:0] data;
    bit [5:0] user;

    function new();
      valid = 1'b0;
      data  = 0;
      user  = 0;
    endfunction

    function void add(longint cycle, bit [5:0] user, bit [15:0] data);
      mh_tb_beat_t beat;
      int index;
      beat.cycle = cycle;
      beat.user = user;
      beat.data = data;
      index = queue.size();
      while (index > 0 && queue[index-1].cycle > cycle) index--;
      queue.insert(index, beat);
    endfunction

    function void sample (bit ready);
      if (valid && ready) valid = 1'b0;
    endfunction

    function void drive(longint next_cycle, mh_tb_rng rng);
      mh_tb_beat_t beat;
      if (!valid && queue.size() > 0 && queue[0].cycle <= next_cycle) begin
        beat  = queue.pop_front();
        valid = 1'b1;
        data  = beat.data;
        user  = beat.user;
      end else if (!valid) begin
        data = 16'(rng.next());
        user = 6'(rng.next());
      end
    endfunction
  endclass

  // AXI4-Stream sink with random ready runs and forced stalls
  class mh_tb_sink;
    int ready_permille;
    int mean_stall;
    longint stall_from[$];
    longint stall_to[$];
    bit ready;
    bit random_ready;
    longint next_toggle;

    function new();
      ready_permille = 1000;
      mean_stall = 1;
      ready = 1'b1;
      random_ready = 1'b1;
      next_toggle = 0;
    endfunction

    // Hold tready low in cycles from .. to-1
    function void add_stall(longint from, longint to);
      int index;
      index = stall_from.size();
      while (index > 0 && stall_from[index-1] > from) index--;
      stall_from.insert(index, from);
      stall_to.insert(index, to);
    endfunction

    // Random runs of ready and stall, so the busy fraction matches ready_permille
    function void draw_run(longint next_cycle, mh_tb_rng rng);
      longint mean_ready;
      random_ready = !random_ready;
      if (random_ready) begin
        mean_ready = longint'(mean_stall) * ready_permille / (1000 - ready_permille);
        if (mean_ready < 1) mean_ready = 1;
        next_toggle = next_cycle + 1 + longint'(rng.below(32'(2 * mean_ready - 1)));
      end else begin
        next_toggle = next_cycle + 1 + longint'(rng.below(32'(2 * mean_stall - 1)));
      end
    endfunction

    function void drive(longint next_cycle, mh_tb_rng rng);
      while (stall_to.size() > 0 && stall_to[0] <= next_cycle) begin
        void'(stall_from.pop_front());
        void'(stall_to.pop_front());
      end
      if (ready_permille < 1000 && next_cycle >= next_toggle) draw_run(next_cycle, rng);
      if (stall_from.size() > 0 && stall_from[0] <= next_cycle) ready = 1'b0;
      else if (ready_permille >= 1000) ready = 1'b1;
      else ready = random_ready;
    endfunction

    // Next cycle in which ready may change
    function longint next_change();
      longint soonest;
      soonest = -1;
      if (ready_permille < 1000) soonest = next_toggle;
      if (stall_from.size() > 0) begin
        if (soonest < 0 || stall_from[0] < soonest) soonest = stall_from[0];
        if (stall_to[0] < soonest) soonest = stall_to[0];
      end
      return soonest;
    endfunction
  endclass

  // Register map, shadow and active configuration, flags and counters
  class mh_tb_regs;
    int num_channels;
    int log2_taps;
    bit [31:0] channel_mask;
    longint now;
    mh_tb_log log;

    bit [31:0] shadow[bit [11:0]];
    bit [31:0] active[bit [11:0]];
    bit [31:0] sh_mask[bit [11:0]];
    bit [31:0] sh_reset[bit [11:0]];
    bit [31:0] clear_requests;
    bit pending;
    bit [NumIrq-1:0] irq_enable;
    bit [NumIrq-1:0] irq_status;
    bit [31:0] frame_count;
    bit [31:0] strobe_error_count;
    bit [31:0] protocol_count;
    bit [31:0] late_count[2];
    bit [31:0] underrun_flags;
    bit [31:0] overrun_flags;
    bit [31:0] drop_flags;
    bit [15:0] underrun_count[MaxChannels];
    bit [15:0] overrun_count[MaxChannels];
    bit [15:0] drop_count[MaxChannels];
    bit [31:0] snap_state[MaxChannels];
    bit [31:0] snap_power[MaxChannels];
    bit [31:0] snap_l1[MaxChannels];
    bit [31:0] snap_erle[MaxChannels];
    bit [31:0] snap_tone[MaxChannels];
    bit [31:0] epc_count;
    bit [31:0] diverge_count;

    // Detector and tone events of the last processed frame, posted at the next accepted strobe
    int unsigned epc_pending;
    int unsigned diverge_pending;
    bit [NumIrq-1:0] detector_irq_pending;

    // Changes that events and W1C writes make at the end of a later cycle
    mh_tb_effect_t effects[$];

    function new(int num_channels, int max_taps, mh_tb_log log);
      this.num_channels = num_channels;
      this.log2_taps = $clog2(max_taps);
      this.log = log;
      channel_mask = (num_channels >= 32) ? 32'hFFFF_FFFF : ((32'h1 << num_channels) - 1);
      now = 0;

      // Shadowed configuration
      define_sh(`MH_REG_CH_ENABLE, channel_mask, 0);
      define_sh(`MH_REG_CH_WIDEBAND, channel_mask, 0);
      define_sh(`MH_REG_CH_FREEZE, channel_mask, 0);
      define_sh(`MH_REG_CH_BYPASS, channel_mask, 0);
      define_sh(`MH_REG_CH_NLP_ENABLE, channel_mask, 0);
      define_sh(`MH_REG_CH_TONE_ENABLE, channel_mask, 0);
      define_sh(`MH_REG_MU, 32'h0000_FFFF, 32'h0000_4000);
      define_sh(`MH_REG_ALPHA, 32'h0000_FFFF, 32'h0000_8000);
      define_sh(`MH_REG_DELTA, 32'hFFFF_FFFF, 32'h0001_0000);
      define_sh(`MH_REG_EPS, 32'hFFFF_FFFF, 32'h0000_2000);
      define_sh(`MH_REG_FAR_FLOOR, 32'hFFFF_FFFF, 32'h0000_2000);

      // Detector, NLP and tone configuration
      define_sh(`MH_REG_DTD_GEIGEL, 32'hFFFF_FFFF, 32'h00C8_4000);
      define_sh(`MH_REG_DTD_NCC, 32'hFFFF_FFFF, 32'h0696_C000);
      define_sh(`MH_REG_EPC_DETECT, 32'hFFFF_FFFF, 32'h0190_0600);
      define_sh(`MH_REG_EPC_BOOST, 32'hFFFF_FFFF, 32'h0640_8000);
      define_sh(`MH_REG_DIVERGE, 32'hFFFF_FFFF, 32'h0320_FA00);
      define_sh(RegFineStep, 32'hFFFF_FFFF, 32'h0400_1800);
      define_sh(RegFineRise, 32'h0000_FFFF, 32'h0000_0080);
      define_sh(`MH_REG_NLP_GATE, 32'hFFFF_FFFF, 32'h0400_1200);
      define_sh(`MH_REG_NLP_RAMP, 32'hFFFF_FFFF, 32'h0800_0200);
      define_sh(`MH_REG_NLP_BACKGROUND, 32'hFFFF_00FF, 32'h0040_0008);
      define_sh(`MH_REG_NLP_CNG, 32'h0000_FFFF, 32'h0000_0001);
      define_sh(`MH_REG_TONE_COEF, 32'hFFFF_FFFF, 32'h56E3_F5F5);
      define_sh(`MH_REG_TONE_BLOCK, 32'h0000_FFFF, 32'h0000_A050);
      define_sh(`MH_REG_TONE_LEVEL, 32'hFFFF_FFFF, 32'h4000_1FE1);
      define_sh(`MH_REG_TONE_TIMING, 32'h00FF_FFFF, 32'h0032_2805);
      define_sh(`MH_REG_TONE_ROT_NB, 32'hFFFF_FFFF, 32'h0000_7FFF);
      define_sh(`MH_REG_TONE_ROT_WB, 32'hFFFF_FFFF, 32'h0000_7FFF);
      define_sh(`MH_REG_TONE_RELEASE, 32'h0000_FFFF, 32'h0000_0019);
      define_sh(`MH_REG_TONE_SINE, 32'hFFFF_FFFF, 32'h5DFE_7F9B);
      reset();
    endfunction

    function void define_sh(bit [11:0] addr, bit [31:0] mask, bit [31:0] reset_value);
      sh_mask[addr]  = mask;
      sh_reset[addr] = reset_value;
    endfunction

    function void reset();
      foreach (sh_reset[addr]) begin
        shadow[addr] = sh_reset[addr];
        active[addr] = sh_reset[addr];
      end
      clear_requests = 0;
      pending = 1'b0;
      irq_enable = 0;
      irq_status = 0;
      frame_count = 0;
      strobe_error_count = 0;
      protocol_count = 0;
      late_count[0] = 0;
      late_count[1] = 0;
      underrun_flags = 0;
      overrun_flags = 0;
      drop_flags = 0;
      for (int c = 0; c < MaxChannels; c++) begin
        underrun_count[c] = 0;
        overrun_count[c] = 0;
        drop_count[c] = 0;
        snap_state[c] = 0;
        snap_power[c] = 0;
        snap_l1[c] = 0;
        snap_erle[c] = 0;
        snap_tone[c] = 0;
      end
      epc_count = 0;
      diverge_count = 0;
      epc_pending = 0;
      diverge_pending = 0;
      detector_irq_pending = 0;
      effects.delete();
    endfunction

    // Global words that software polls
    function void status_words(ref bit [11:0] words[$]);
      words.push_back(`MH_REG_ID);
      words.push_back(`MH_REG_CONFIG);
      words.push_back(`MH_REG_STATUS);
      words.push_back(`MH_REG_IRQ_STATUS);
      words.push_back(`MH_REG_IRQ_ENABLE);
      words.push_back(`MH_REG_FRAME_COUNT);
      words.push_back(`MH_REG_FRAME_LOAD);
      words.push_back(`MH_REG_STROBE_ERR_COUNT);
      words.push_back(`MH_REG_PROTOCOL_COUNT);
      words.push_back(`MH_REG_LATE_SOUT_COUNT);
      words.push_back(`MH_REG_LATE_ROUT_COUNT);
      words.push_back(`MH_REG_EPC_COUNT);
      words.push_back(`MH_REG_DIVERGE_COUNT);
      words.push_back(`MH_REG_UNDERRUN_FLAGS);
      words.push_back(`MH_REG_OVERRUN_FLAGS);
      words.push_back(`MH_REG_DROP_FLAGS);
      words.push_back(`MH_REG_CH_CLEAR);
    endfunction

    function bit [11:0] channel_addr(int channel, bit [11:0] offset);
      return 12'(`MH_REG_CH_BASE + channel * `MH_REG_CH_STRIDE) + offset;
    endfunction

    function mh_tb_reg_kind_e kind(bit [11:0] addr);
      bit [11:0] word;
      int channel;
      word = addr & 12'hFFC;
      if (sh_mask.exists(word)) return RegSh;
      case (word)
        `MH_REG_ID, `MH_REG_CONFIG, `MH_REG_STATUS, `MH_REG_FRAME_COUNT, `MH_REG_FRAME_LOAD,
        `MH_REG_STROBE_ERR_COUNT, `MH_REG_PROTOCOL_COUNT, `MH_REG_LATE_SOUT_COUNT,
        `MH_REG_LATE_ROUT_COUNT, `MH_REG_EPC_COUNT, `MH_REG_DIVERGE_COUNT:
        return RegRo;
        `MH_REG_IRQ_STATUS, `MH_REG_UNDERRUN_FLAGS, `MH_REG_OVERRUN_FLAGS, `MH_REG_DROP_FLAGS:
        return RegW1c;
        `MH_REG_IRQ_ENABLE: return RegRw;
        `MH_REG_CH_CLEAR: return RegClear;
        default: ;
      endcase
      if (word >= `MH_REG_CH_BASE && word < 12'h800) begin
        channel = int'((word - `MH_REG_CH_BASE) >> 5);
        if (channel < num_channels) return RegRo;
      end
      return RegUnmapped;
    endfunction

    // Value that a read returns now
    function bit [31:0] value(bit [11:0] addr);
      bit [11:0] word;
      bit [11:0] offset;
      int channel;
      word = addr & 12'hFFC;
      if (sh_mask.exists(word)) return shadow[word];
      case (word)
        `MH_REG_ID: return `MH_ID_VALUE;
        `MH_REG_CONFIG: return {20'h0, 4'(log2_taps), 8'(num_channels)};
        `MH_REG_STATUS: return {31'h0, pending};
        `MH_REG_IRQ_STATUS: return 32'(irq_status);
        `MH_REG_IRQ_ENABLE: return 32'(irq_enable);
        `MH_REG_FRAME_COUNT: return frame_count;
        `MH_REG_FRAME_LOAD: return 0;
        `MH_REG_STROBE_ERR_COUNT: return strobe_error_count;
        `MH_REG_PROTOCOL_COUNT: return protocol_count;
        `MH_REG_LATE_SOUT_COUNT: return late_count[Sout];
        `MH_REG_LATE_ROUT_COUNT: return late_count[Rout];
        `MH_REG_EPC_COUNT: return epc_count;
        `MH_REG_DIVERGE_COUNT: return diverge_count;
        `MH_REG_UNDERRUN_FLAGS: return underrun_flags;
        `MH_REG_OVERRUN_FLAGS: return overrun_flags;
        `MH_REG_DROP_FLAGS: return drop_flags;
        `MH_REG_CH_CLEAR: return clear_requests;
        default: ;
      endcase
      if (kind(word) != RegRo) return 0;
      channel = int'((word - `MH_REG_CH_BASE) >> 5);
      offset  = word & 12'h01C;
      case (offset)
        `MH_REG_CH_STATE: return snap_state[channel];
        `MH_REG_CH_POWER: return snap_power[channel];
        `MH_REG_CH_L1: return snap_l1[channel];
        `MH_REG_CH_ERLE: return snap_erle[channel];
        `MH_REG_CH_TONE: return snap_tone[channel];
        `MH_REG_CH_UNDERRUN_COUNT: return 32'(underrun_count[channel]);
        `MH_REG_CH_OVERRUN_COUNT: return 32'(overrun_count[channel]);
        `MH_REG_CH_DROP_COUNT: return 32'(drop_count[channel]);
        default: return 0;
      endcase
    endfunction

    // Bits whose value the model does not predict
    function bit [31:0] unpredicted(bit [11:0] addr);
      bit [11:0] word;
      word = addr & 12'hFFC;
      if (word == `MH_REG_FRAME_LOAD) return 32'h0000_FFFF;
      if (word == `MH_REG_STATUS) return 32'h0000_0002;
      return 0;
    endfunction

    // Compare a completed read with the registers as they stand in its access phase
    function bit check_read(bit [11:0] addr, bit [31:0] rdata, bit slverr);
      bit [31:0] expected;
      bit [31:0] mask;
      bit error_expected;
      error_expected = kind(addr) == RegUnmapped;
      if (slverr != error_expected) begin
        log.error(
            $sformatf(
            "APB read %s: pslverr %0d, expected %0d", mh_tb_hex(32'(addr)), slverr, error_expected
            ));
        return 1'b0;
      end
      settle(now - 1);
      expected = value(addr);
      mask = ~unpredicted(addr);
      if (((rdata ^ expected) & mask) == 0) return 1'b1;
      log.error($sformatf(
                "APB read %s returned %s, expected %s",
                mh_tb_hex(
                    32'(addr)
                ),
                mh_tb_hex(
                    rdata
                ),
                mh_tb_hex(
                    expected
                )
                ));
      return 1'b0;
    endfunction

    // Post the detector and tone events of the last frame at the end of T0
    function void post_detector();
      if (epc_pending != 0) at(now, 1'b0, EffectEpc, 0, epc_pending);
      if (diverge_pending != 0) at(now, 1'b0, EffectDiverge, 0, diverge_pending);
      for (int i = 0; i < NumIrq; i++) begin
        if (detector_irq_pending[i]) at(now, 1'b0, EffectIrqSet, i, 0);
      end
      epc_pending = 0;
      diverge_pending = 0;
      detector_irq_pending = 0;
    endfunction

    // Queue a change made at the end of the given cycle
    function void at(longint cycle, bit software, mh_tb_effect_e kind, int index, bit [31:0] value);
      mh_tb_effect_t effect;
      int position;
      effect.cycle = cycle;
      effect.software = software;
      effect.kind = kind;
      effect.index = index;
      effect.value = value;
      position = effects.size();
      while (position > 0 && (effects[position-1].cycle > cycle ||
                              (effects[position-1].cycle == cycle && software &&
                               !effects[position-1].software))) begin
        position--;
      end
      effects.insert(position, effect);
    endfunction

    // Apply every change made at the end of the given cycle or earlier
    function void settle(longint last);
      while (effects.size() > 0 && effects[0].cycle <= last) apply(effects.pop_front());
    endfunction

    // Cycle of the next queued change, or -1
    function longint next_effect();
      return (effects.size() > 0) ? effects[0].cycle : -1;
    endfunction

    function void apply(mh_tb_effect_t effect);
      int channel;
      channel = effect.index;
      case (effect.kind)
        EffectIrqClear: irq_status = irq_status & ~effect.value[NumIrq-1:0];
        EffectIrqEnable: irq_enable = effect.value[NumIrq-1:0];
        EffectFlagClear: begin
          case (12'(effect.index))
            `MH_REG_UNDERRUN_FLAGS: underrun_flags = underrun_flags & ~effect.value;
            `MH_REG_OVERRUN_FLAGS: overrun_flags = overrun_flags & ~effect.value;
            default: drop_flags = drop_flags & ~effect.value;
          endcase
        end
        EffectIrqSet: irq_status[effect.index] = 1'b1;
        EffectUnderrun: begin
          underrun_flags[channel] = 1'b1;
          underrun_count[channel]++;
          irq_status[`MH_IRQ_UNDERRUN] = 1'b1;
        end
        EffectOverrun: begin
          overrun_flags[channel] = 1'b1;
          overrun_count[channel]++;
          irq_status[`MH_IRQ_OVERRUN] = 1'b1;
        end
        EffectDrop: begin
          drop_flags[channel] = 1'b1;
          drop_count[channel]++;
          irq_status[`MH_IRQ_DROP] = 1'b1;
        end
        EffectProtocol: begin
          protocol_count++;
          irq_status[`MH_IRQ_PROTOCOL] = 1'b1;
        end
        EffectLate: begin
          late_count[effect.index]++;
          irq_status[`MH_IRQ_LATE] = 1'b1;
        end
        EffectStrobeError: begin
          strobe_error_count++;
          irq_status[`MH_IRQ_STROBE_ERR] = 1'b1;
        end
        EffectEpc: epc_count = epc_count + effect.value;
        EffectDiverge: diverge_count = diverge_count + effect.value;
        default: begin
          frame_count++;
          irq_status[`MH_IRQ_FRAME] = 1'b1;
        end
      endcase
    endfunction

    function bit irq_level();
      return (irq_status & irq_enable) != 0;
    endfunction

    // irq in cycle now follows the registers as a read in the cycle before sees them
    function void check_irq(bit irq);
      settle(now - 2);
      if (irq == irq_level()) return;
      log.error($sformatf(
                "irq is %0d, expected %0d (IRQ_STATUS %s, IRQ_ENABLE %s)",
                irq,
                irq_level(),
                mh_tb_hex(
                    32'(irq_status)
                ),
                mh_tb_hex(
                    32'(irq_enable)
                )
                ));
    endfunction

    // Hardware events, at the cycle of the event at the ports plus its latency
    function void set_irq(int index);
      at(now + 1, 1'b0, EffectIrqSet, index, 0);
    endfunction

    // Sorted in T0 + 1 of the strobe whose pulse came in T0 - 1
    function void underrun_event(int channel);
      at(now + 1, 1'b0, EffectUnderrun, channel, 0);
    endfunction

    function void overrun_event(int channel);
      at(now + 1, 1'b0, EffectOverrun, channel, 0);
    endfunction

    function void drop_event(int channel);
      at(now + 1, 1'b0, EffectDrop, channel, 0);
    endfunction

    // An illegal beat in its handshake cycle, or an unexpected entry found in T0
    function void protocol_event();
      at(now + 1, 1'b0, EffectProtocol, 0, 0);
    endfunction

    function void late_event(int stream);
      at(now + 1, 1'b0, EffectLate, stream, 0);
    endfunction

    // Called in T0, one cycle after the pulse
    function void reject_strobe();
      at(now, 1'b0, EffectStrobeError, 0, 0);
    endfunction

    // Copy shadow to active at the end of T0 and return the clears taken
    function bit [31:0] accept_strobe();
      bit [31:0] taken;
      post_detector();
      foreach (shadow[addr]) active[addr] = shadow[addr];
      taken = clear_requests;
      clear_requests = 0;
      pending = 1'b0;
      at(now, 1'b0, EffectFrame, 0, 0);
      return taken;
    endfunction

    function void snapshot(int channel, mh_ref_result_t result);
      snap_state[channel] = result.state;
      snap_power[channel] = result.power;
      snap_l1[channel] = result.l1_reg;
      snap_erle[channel] = {16'(result.erl), 16'(result.erle)};
      snap_tone[channel] = {30'h0, result.reversal, result.answer};
    endfunction

    // Detector events of one processed sample
    function void detector_events(mh_ref_result_t result);
      if (result.epc_event) begin
        epc_pending++;
        detector_irq_pending[`MH_IRQ_EPC] = 1'b1;
      end
      if (result.diverge_event) begin
        diverge_pending++;
        detector_irq_pending[`MH_IRQ_DIVERGE] = 1'b1;
      end
      if (result.answer_event) detector_irq_pending[`MH_IRQ_TONE_ANSWER] = 1'b1;
      if (result.reversal_event) detector_irq_pending[`MH_IRQ_TONE_REVERSAL] = 1'b1;
    endfunction

    // W1C and enable writes change the registers at the end of their access phase
    function void write_early(bit [11:0] addr, bit [31:0] data);
      bit [11:0] word;
      word = addr & 12'hFFC;
      case (kind(
          word
      ))
        RegW1c: begin
          if (word == `MH_REG_IRQ_STATUS) at(now, 1'b1, EffectIrqClear, 0, data);
          else at(now, 1'b1, EffectFlagClear, int'(word), data);
        end
        RegRw: at(now, 1'b1, EffectIrqEnable, 0, data);
        default: ;
      endcase
    endfunction

    // Shadow writes, applied after the strobe copy of the same cycle
    function void write_late(bit [11:0] addr, bit [31:0] data);
      bit [11:0] word;
      word = addr & 12'hFFC;
      case (kind(
          word
      ))
        RegSh: begin
          shadow[word] = data & sh_mask[word];
          pending = 1'b1;
        end
        RegClear: begin
          clear_requests = clear_requests | (data & channel_mask);
          pending = 1'b1;
        end
        default: ;
      endcase
    endfunction

    function mh_ref_cfg_t active_cfg();
      mh_ref_cfg_t cfg;
      cfg.mu = active[`MH_REG_MU];
      cfg.ka = active[`MH_REG_ALPHA];
      cfg.delta = active[`MH_REG_DELTA];
      cfg.eps = active[`MH_REG_EPS];
      cfg.far_floor = active[`MH_REG_FAR_FLOOR];
      cfg.dtd_geigel = active[`MH_REG_DTD_GEIGEL];
      cfg.dtd_ncc = active[`MH_REG_DTD_NCC];
      cfg.epc_detect = active[`MH_REG_EPC_DETECT];
      cfg.epc_boost = active[`MH_REG_EPC_BOOST];
      cfg.diverge = active[`MH_REG_DIVERGE];
      cfg.fine_step = active[RegFineStep];
      cfg.fine_rise = active[RegFineRise];
      cfg.nlp_gate = active[`MH_REG_NLP_GATE];
      cfg.nlp_ramp = active[`MH_REG_NLP_RAMP];
      cfg.nlp_background = active[`MH_REG_NLP_BACKGROUND];
      cfg.nlp_cng = active[`MH_REG_NLP_CNG];
      cfg.tone_coef = active[`MH_REG_TONE_COEF];
      cfg.tone_block = active[`MH_REG_TONE_BLOCK];
      cfg.tone_level = active[`MH_REG_TONE_LEVEL];
      cfg.tone_timing = active[`MH_REG_TONE_TIMING];
      cfg.tone_rot_nb = active[`MH_REG_TONE_ROT_NB];
      cfg.tone_rot_wb = active[`MH_REG_TONE_ROT_WB];
      cfg.tone_release = active[`MH_REG_TONE_RELEASE];
      cfg.tone_sine = active[`MH_REG_TONE_SINE];
      cfg.nlp_enable = active[`MH_REG_CH_NLP_ENABLE];
      cfg.tone_enable = active[`MH_REG_CH_TONE_ENABLE];
      return cfg;
    endfunction
  endclass

  // Hook for tests that follow delivered beats
  class mh_tb_observer;
    virtual function void delivered(int stream, mh_tb_entry_t entry, bit [15:0] data,
                                    longint cycle);
    endfunction

    // Model result of every processed sample, in job order
    virtual function void processed(int channel, int subframe, mh_ref_result_t result);
    endfunction
  endclass

  // Frame schedule, sorting, reference channels, output buffer and slot checks
  class mh_tb_frame;
    int num_channels;
    int max_taps;
    int slot_first;
    int slot_pitch;
    mh_tb_regs regs;
    mh_tb_log log;
    mh_tb_observer observer;
    mh_ref_channel channel_model[MaxChannels];

    bit capture_written[2][MaxEntries];
    bit [15:0] capture_data[2][MaxEntries];
    mh_tb_entry_t write_half[2][MaxEntries];
    mh_tb_entry_t read_half[2][MaxEntries];
    mh_ref_result_t live[MaxChannels];
    bit live_valid[MaxChannels];

    bit any_accepted;
    longint t0;
    int next_slot;

    // Engine busy time after T0, zero to accept on the slot timer alone
    longint busy_cycles;

    bit out_valid[2];
    mh_tb_entry_t out_entry[2];
    longint out_slot[2];

    // Counts over the whole run, kept across resets
    longint frames_accepted;
    longint frames_since_reset;
    longint strobes_ignored;
    longint samples_processed;
    longint samples_missing;
    longint beats_duplicate;
    longint beats_illegal;
    longint swaps_unexpected;
    longint beats_delivered[2];
    longint beats_dropped[2];
    longint beats_late[2];
    longint beats_per_entry[2][MaxEntries];
    longint beats_compared;
    longint restarts[MaxChannels];
    longint clear_requests[MaxChannels];

    // Slot measurement from the port strobe
    bit dut_prev_valid[2];
    bit dut_prev_handshake[2];
    longint slot_offset_min[2][MaxEntries];
    longint slot_offset_max[2][MaxEntries];
    longint slot_deviation_max;
    longint slots_measured;

    function new(int num_channels, int max_taps, int slot_first, int slot_pitch, mh_tb_regs regs,
                 mh_tb_log log);
      this.num_channels = num_channels;
      this.max_taps = max_taps;
      this.slot_first = slot_first;
      this.slot_pitch = slot_pitch;
      this.regs = regs;
      this.log = log;
      observer = null;
      busy_cycles = 0;
      for (int c = 0; c < MaxChannels; c++) channel_model[c] = new(max_taps, c);
      frames_accepted = 0;
      strobes_ignored = 0;
      samples_processed = 0;
      samples_missing = 0;
      beats_duplicate = 0;
      beats_illegal = 0;
      swaps_unexpected = 0;
      beats_compared = 0;
      slot_deviation_max = 0;
      slots_measured = 0;
      foreach (restarts[c]) begin
        restarts[c] = 0;
        clear_requests[c] = 0;
      end
      for (int s = 0; s < 2; s++) begin
        beats_delivered[s] = 0;
        beats_dropped[s] = 0;
        beats_late[s] = 0;
        for (int k = 0; k < MaxEntries; k++) begin
          beats_per_entry[s][k] = 0;
          slot_offset_min[s][k] = -1;
          slot_offset_max[s][k] = -1;
        end
      end
      reset();
    endfunction

    function void reset();
      mh_tb_entry_t empty;
      empty = '{default: 0};
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < MaxEntries; k++) begin
          capture_written[s][k] = 1'b0;
          capture_data[s][k] = 0;
          write_half[s][k] = empty;
          read_half[s][k] = empty;
        end
        out_valid[s] = 1'b0;
        out_entry[s] = empty;
        out_slot[s] = 0;
        dut_prev_valid[s] = 1'b0;
        dut_prev_handshake[s] = 1'b0;
      end
      for (int c = 0; c < MaxChannels; c++) begin
        channel_model[c].restart(1'b0);
        channel_model[c].nlp.reset();
        restarts[c]++;
        live_valid[c] = 1'b0;
      end
      frames_since_reset = 0;
      any_accepted = 1'b0;
      t0 = 0;
      next_slot = 2 * num_channels;
    endfunction

    function longint slot_cycle(int entry);
      return t0 + slot_first + entry * slot_pitch;
    endfunction

    function longint last_slot_passed_at();
      return t0 + slot_first + (2 * num_channels - 1) * slot_pitch + 1;
    endfunction

    // Strobe in cycle T0, returns whether it is accepted
    function bit strobe(longint cycle);
      bit [31:0] old_enable;
      bit [31:0] old_wideband;
      bit [31:0] enable;
      bit [31:0] wideband;
      bit [31:0] freeze;
      bit [31:0] bypass;
      bit [31:0] clears;
      bit processing_written[2][MaxEntries];
      bit [15:0] processing_data[2][MaxEntries];
      mh_ref_cfg_t cfg;
      mh_ref_result_t result;
      bit unexpected;
      bit expected;
      bit missing;
      shortint x;
      shortint d;
      int entry;

      if (any_accepted && (cycle < last_slot_passed_at() || cycle < t0 + busy_cycles)) begin
        regs.reject_strobe();
        strobes_ignored++;
        return 1'b0;
      end

      // Snapshot the statistics of the last processed samples
      for (int c = 0; c < num_channels; c++) if (live_valid[c]) regs.snapshot(c, live[c]);

      // Activate the shadow configuration
      old_enable = regs.active[`MH_REG_CH_ENABLE];
      old_wideband = regs.active[`MH_REG_CH_WIDEBAND];
      clears = regs.accept_strobe();
      enable = regs.active[`MH_REG_CH_ENABLE];
      wideband = regs.active[`MH_REG_CH_WIDEBAND];
      freeze = regs.active[`MH_REG_CH_FREEZE];
      bypass = regs.active[`MH_REG_CH_BYPASS];
      cfg = regs.active_cfg();

      // Swap the input and output halves
      processing_written = capture_written;
      processing_data = capture_data;
      read_half = write_half;
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < MaxEntries; k++) begin
          capture_written[s][k]  = 1'b0;
          write_half[s][k].valid = 1'b0;
        end
      end
      any_accepted = 1'b1;
      t0 = cycle;
      next_slot = 0;
      frames_accepted++;

      // Install finished refits and number the frame, then restart and clear channels
      for (int c = 0; c < num_channels; c++) channel_model[c].nlp.strobe(frames_since_reset);
      frames_since_reset++;
      for (int c = 0; c < num_channels; c++) begin
        if (enable[c] && (!old_enable[c] || old_wideband[c] != wideband[c])) begin
          channel_model[c].restart(wideband[c]);
          restarts[c]++;
        end
        if (clears[c]) begin
          channel_model[c].request_clear();
          clear_requests[c]++;
        end
      end

      // Sort the entries and run the jobs in order
      unexpected = 1'b0;
      for (int s = 0; s < 2; s++) begin
        for (int c = 0; c < num_channels; c++) begin
          entry = 2 * c + s;
          expected = enable[c] && (s == 0 || wideband[c]);
          if (!expected) begin
            if (processing_written[Rin][entry] || processing_written[Sin][entry]) unexpected = 1'b1;
            continue;
          end
          missing = !(processing_written[Rin][entry] && processing_written[Sin][entry]);
          x = processing_written[Rin][entry] ? shortint'(processing_data[Rin][entry]) : 16'sh0;
          d = processing_written[Sin][entry] ? shortint'(processing_data[Sin][entry]) : 16'sh0;
          if (missing) begin
            regs.underrun_event(c);
            samples_missing++;
          end
          channel_model[c].process(x, d, missing, freeze[c], bypass[c], cfg, result);
          regs.detector_events(result);
          if (observer != null) observer.processed(c, s, result);
          if (result.mode < 0 || result.mode > 3) begin
            log.error($sformatf("reference model returned mode %0d", result.mode));
          end
          write_half[Sout][entry] = '{
              1'b1,
              16'(result.sout),
              6'(entry),
              result.mode,
              x,
              d,
              missing,
              int'(result.mu_eff)
          };
          write_half[Rout][entry] = '{
              1'b1,
              16'(x),
              6'(entry),
              result.mode,
              x,
              d,
              missing,
              int'(result.mu_eff)
          };
          live[c] = result;
          live_valid[c] = 1'b1;
          samples_processed++;
        end
      end
      if (unexpected) begin
        regs.protocol_event();
        swaps_unexpected++;
      end
      return 1'b1;
    endfunction

    function void beat(int stream, bit [5:0] user, bit [15:0] data);
      int channel;
      channel = int'(user[5:1]);
      if (channel >= num_channels) begin
        regs.protocol_event();
        beats_illegal++;
        return;
      end
      if (capture_written[stream][user]) begin
        regs.overrun_event(channel);
        beats_duplicate++;
      end
      capture_written[stream][user] = 1'b1;
      capture_data[stream][user] = data;
    endfunction

    function void measure_slot(int stream, bit [5:0] user, longint cycle);
      longint offset;
      longint deviation;
      int entry;
      if (!any_accepted) return;
      entry = int'(user);
      offset = cycle - (t0 - 1);
      deviation = offset - (slot_first + 1 + entry * slot_pitch);
      if (deviation < 0) deviation = -deviation;
      if (deviation > slot_deviation_max) slot_deviation_max = deviation;
      if (slot_offset_min[stream][entry] < 0 || offset < slot_offset_min[stream][entry]) begin
        slot_offset_min[stream][entry] = offset;
      end
      if (offset > slot_offset_max[stream][entry]) slot_offset_max[stream][entry] = offset;
      slots_measured++;
    endfunction

    // Widest spread of one slot's offset from the port strobe
    function longint slot_variation();
      longint widest;
      widest = 0;
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < MaxEntries; k++) begin
          if (slot_offset_min[s][k] >= 0 && slot_offset_max[s][k] - slot_offset_min[s][k] > widest)
          begin
            widest = slot_offset_max[s][k] - slot_offset_min[s][k];
          end
        end
      end
      return widest;
    endfunction

    function string stream_name(int stream);
      return (stream == Sout) ? "m_sout" : "m_rout";
    endfunction

    // Compare both output streams and advance their output registers
    function void outputs(mh_tb_ports_t ports, longint cycle, bit contiguous);
      bit examine;
      bit handshake;
      mh_tb_entry_t entry;

      examine = any_accepted && next_slot < 2 * num_channels && cycle == slot_cycle(next_slot) - 1;
      if (!contiguous) begin
        dut_prev_valid[0] = 1'b0;
        dut_prev_valid[1] = 1'b0;
      end
      for (int s = 0; s < 2; s++) begin
        // Compare with the model's output register
        if (ports.out_valid[s] != out_valid[s]) begin
          log.error($sformatf(
                    "%s_tvalid is %0d, expected %0d%s",
                    stream_name(
                        s
                    ),
                    ports.out_valid[s],
                    out_valid[s],
                    out_valid[s] ? $sformatf(
                        " (channel %0d subframe %0d, slot %0d)",
                        out_entry[s].user[5:1],
                        out_entry[s].user[0],
                        out_slot[s]
                    ) : ""
                    ));
        end else if (out_valid[s]) begin
          beats_compared++;
          if (ports.out_data[s] != out_entry[s].data || ports.out_user[s] != out_entry[s].user) begin
            log.error($sformatf(
                      "%s beat is data %h tuser %h, expected data %h tuser %h",
                      stream_name(
                          s
                      ),
                      ports.out_data[s],
                      ports.out_user[s],
                      out_entry[s].data,
                      out_entry[s].user
                      ));
          end
        end

        // Measure the slot as the design presents it
        if (ports.out_valid[s] && (!dut_prev_valid[s] || dut_prev_handshake[s])) begin
          measure_slot(s, ports.out_user[s], cycle);
        end
        dut_prev_valid[s] = ports.out_valid[s];
        dut_prev_handshake[s] = ports.out_valid[s] && ports.out_ready[s];

        // Handshake
        handshake = out_valid[s] && ports.out_ready[s];
        if (handshake) begin
          beats_delivered[s]++;
          beats_per_entry[s][out_entry[s].user]++;
          if (cycle > out_slot[s]) begin
            regs.late_event(s);
            beats_late[s]++;
          end
          if (observer != null) observer.delivered(s, out_entry[s], ports.out_data[s], cycle);
          out_valid[s] = 1'b0;
        end

        // Load or drop at the cycle before the slot
        if (examine) begin
          entry = read_half[s][next_slot];
          if (entry.valid) begin
            if (!out_valid[s]) begin
              out_valid[s] = 1'b1;
              out_entry[s] = entry;
              out_slot[s]  = cycle + 1;
            end else begin
              regs.drop_event(int'(entry.user[5:1]));
              beats_dropped[s]++;
            end
          end
        end
      end
      if (examine) next_slot++;
    endfunction
  endclass

  // Per-channel sample generators
  virtual class mh_tb_data_source;
    pure virtual function void next(output shortint rin, output shortint sin, output real echo,
                                    output real noise);

    virtual function void set_wideband(bit wideband);
    endfunction
  endclass

  // Independent uniform samples up to a peak
  class mh_tb_random_source extends mh_tb_data_source;
    mh_tb_rng rng;
    int peak;

    function new(bit [63:0] seed, int peak);
      rng = new(seed);
      this.peak = peak;
    endfunction

    function shortint draw();
      int value;
      value = int'(rng.below(32'(2 * peak + 1))) - peak;
      if (value > 32767) value = 32767;
      if (value < -32768) value = -32768;
      return shortint'(value);
    endfunction

    virtual function void next(output shortint rin, output shortint sin, output real echo,
                               output real noise);
      rin   = draw();
      sin   = draw();
      echo  = 0.0;
      noise = 0.0;
    endfunction
  endclass

  // Hybrid plant, rebuilt at the new rate when the channel changes mode
  class mh_tb_plant_source extends mh_tb_data_source;
    mh_plant_cfg_t cfg;
    mh_plant_channel plant;
    int unsigned seed;
    int tail_taps;

    function new(int unsigned seed, mh_plant_cfg_t cfg, int max_taps);
      this.seed = seed;
      this.cfg  = cfg;
      tail_taps = max_taps;
      build();
    endfunction

    function void build();
      plant = new(seed, cfg);
      if (tail_taps < 1024) plant.set_tail_taps(cfg.wideband ? tail_taps : tail_taps / 2);
    endfunction

    virtual function void next(output shortint rin, output shortint sin, output real echo,
                               output real noise);
      real near_talk;
      plant.next(rin, sin, echo, noise, near_talk);
    endfunction

    virtual function void set_wideband(bit wideband);
      if (cfg.wideband == wideband) return;
      cfg.wideband = wideband;
      seed = seed + 7919;
      build();
    endfunction
  endclass

  // Builds one frame interval of input beats with optional faults
  class mh_tb_traffic;
    int num_channels;
    mh_tb_rng rng;
    mh_tb_log log;
    mh_tb_data_source source[MaxChannels];
    bit [31:0] send_enable;
    bit [31:0] send_wideband;
    bit [31:0] drop_sin;
    bit [31:0] exact_duplicate;
    int missing_permille;
    int duplicate_permille;
    int illegal_permille;
    int unexpected_permille;
    int edge_permille;
    int lead;
    int tail;
    longint edge_first;
    longint edge_last;
    bit keep_samples;
    mh_tb_sample_t kept[MaxChannels][$];
    longint beats_sent;

    function new(int num_channels, mh_tb_rng rng, mh_tb_log log);
      this.num_channels = num_channels;
      this.rng = rng;
      this.log = log;
      send_enable = 0;
      send_wideband = 0;
      drop_sin = 0;
      exact_duplicate = 0;
      missing_permille = 0;
      duplicate_permille = 0;
      illegal_permille = 0;
      unexpected_permille = 0;
      edge_permille = 0;
      lead = 1;
      tail = 0;
      edge_first = -1;
      edge_last = -1;
      keep_samples = 1'b0;
      beats_sent = 0;
      for (int c = 0; c < MaxChannels; c++) begin
        mh_tb_random_source random_source;
        random_source = new(64'(rng.next()) << 8 | 64'(c), 32767);
        source[c] = random_source;
      end
    endfunction

    function void shuffle(ref mh_tb_beat_t beats[$]);
      mh_tb_beat_t swap;
      int other;
      for (int i = beats.size() - 1; i > 0; i--) begin
        other = int'(rng.below(32'(i + 1)));
        swap = beats[i];
        beats[i] = beats[other];
        beats[other] = swap;
      end
    endfunction

    // Spread the beats over first .. last, one per cycle at most
    function void place(ref mh_tb_beat_t beats[$], input longint first, input longint last,
                        input mh_tb_source target);
      longint window;
      longint spacing;
      window = last - first + 1;
      if (beats.size() == 0) return;
      if (window < beats.size()) begin
        log.error($sformatf("%0d beats do not fit in %0d cycles", beats.size(), window));
        return;
      end
      shuffle(beats);
      spacing = window / beats.size();
      foreach (beats[i]) begin
        target.add(first + i * spacing + longint'(rng.below(32'(spacing))), beats[i].user,
                   beats[i].data);
      end
      beats_sent += beats.size();
    endfunction

    function void push(ref mh_tb_beat_t beats[$], input int channel, input int subframe,
                       input bit [15:0] data);
      mh_tb_beat_t beat;
      beat.cycle = 0;
      beat.user  = {5'(channel), 1'(subframe)};
      beat.data  = data;
      beats.push_back(beat);
    endfunction

    function void make_interval(longint first, longint last, mh_tb_source rin, mh_tb_source sin);
      mh_tb_beat_t rin_beats[$];
      mh_tb_beat_t sin_beats[$];
      mh_tb_sample_t sample;
      int subframes;
      int channel;

      for (int c = 0; c < num_channels; c++) begin
        if (send_enable[c]) begin
          source[c].set_wideband(send_wideband[c]);
          subframes = send_wideband[c] ? 2 : 1;
          for (int s = 0; s < subframes; s++) begin
            source[c].next(sample.rin, sample.sin, sample.echo, sample.noise);
            if (drop_sin[c]) sample.sin = 0;
            if (keep_samples) kept[c].push_back(sample);
            if (!rng.chance(missing_permille)) push(rin_beats, c, s, 16'(sample.rin));
            if (!drop_sin[c] && !rng.chance(missing_permille)) push(sin_beats, c, s, 16'(sample.sin));
            // Repeat the sample itself on channels whose far-end pauses must stay silent
            if (rng.chance(duplicate_permille)) begin
              if (rng.chance(500)) begin
                push(rin_beats, c, s, exact_duplicate[c] ? 16'(sample.rin) : 16'(rng.next()));
              end else begin
                push(sin_beats, c, s, exact_duplicate[c] ? 16'(sample.sin) : 16'(rng.next()));
              end
            end
          end
          if (!send_wideband[c] && rng.chance(unexpected_permille)) begin
            push(rin_beats, c, 1, 16'(rng.next()));
            push(sin_beats, c, 1, 16'(rng.next()));
          end
        end else if (rng.chance(unexpected_permille)) begin
          push(rin_beats, c, 0, 16'(rng.next()));
          push(sin_beats, c, 0, 16'(rng.next()));
        end
      end

      // Beats for channels the block does not have
      if (num_channels < MaxChannels && rng.chance(illegal_permille)) begin
        channel = rng.range(num_channels, MaxChannels - 1);
        if (rng.chance(500)) push(rin_beats, channel, rng.range(0, 1), 16'(rng.next()));
        else push(sin_beats, channel, rng.range(0, 1), 16'(rng.next()));
      end

      // Move a beat to T0 or to the cycle before the next strobe
      if (edge_permille > 0 && edge_first >= 0) begin
        move_to_edge(rin_beats, rin);
        move_to_edge(sin_beats, sin);
      end

      place(rin_beats, first, last, rin);
      place(sin_beats, first, last, sin);
    endfunction

    function void move_to_edge(ref mh_tb_beat_t beats[$], input mh_tb_source target);
      int index;
      if (beats.size() == 0 || !rng.chance(edge_permille)) return;
      index = int'(rng.below(32'(beats.size())));
      target.add(rng.chance(500) ? edge_first : edge_last, beats[index].user, beats[index].data);
      beats.delete(index);
      beats_sent++;
    endfunction
  endclass

  // Ties the components to the ports, one call per clock cycle
  class mh_tb_env;
    int num_channels;
    int max_taps;
    int slot_first;
    int slot_pitch;
    mh_tb_log log;
    mh_tb_rng rng;
    mh_tb_regs regs;
    mh_tb_frame frame;
    mh_tb_traffic traffic;
    mh_tb_apb_master apb;
    mh_tb_load_check load_check;
    mh_tb_source source[2];
    mh_tb_sink sink[2];
    longint now;
    event cycle_done;

    // Nominal strobe schedule, with suppressed and extra pulses
    bit strobes_on;
    bit traffic_on;
    longint period;
    longint strobe_next;
    longint suppress[$];
    longint extra[$];
    longint strobe_pulses;
    longint last_strobe_pulse;

    longint reset_from;
    longint reset_to;
    longint cycle_limit;

    // The top calls tick only on port activity or at next_call, and wake_cycle is the test's
    longint next_call;
    longint wake_cycle;
    longint last_tick;
    longint ticks;
    mh_tb_ports_t ports;
    mh_tb_drive_t drive;
    bit irq_expected;

    // Observations for tests
    longint irq_rise;
    bit irq_prev;
    longint reads_checked;
    longint writes_done;
    longint writes_by_word[bit [11:0]];
    longint accept_cycle[2];
    longint beats_at_t0;
    longint beats_before_t0;

    function new(int num_channels, int max_taps, int slot_first, int slot_pitch, bit [63:0] seed);
      this.num_channels = num_channels;
      this.max_taps = max_taps;
      this.slot_first = slot_first;
      this.slot_pitch = slot_pitch;
      log = new();
      rng = new(seed);
      regs = new(num_channels, max_taps, log);
      frame = new(num_channels, max_taps, slot_first, slot_pitch, regs, log);
      traffic = new(num_channels, rng, log);
      apb = new(log);

      // Hold every mode mix to the all-wideband target, because that mix is the heaviest
      load_check = new(apb, log, (num_channels == ShippedChannels && max_taps == ShippedTaps) ?
                       LoadTarget : 0);
      for (int s = 0; s < 2; s++) begin
        source[s] = new();
        sink[s]   = new();
      end
      now = 0;
      strobes_on = 1'b0;
      traffic_on = 1'b0;
      period = default_period();
      strobe_next = -1;
      strobe_pulses = 0;
      last_strobe_pulse = -1;
      reset_from = 0;
      reset_to = 8;
      cycle_limit = 64'd4_000_000;
      next_call = 0;
      ticks = 0;
      irq_expected = 1'b0;
      wake_cycle = -1;
      last_tick = -1;
      irq_rise = -1;
      irq_prev = 1'b0;
      reads_checked = 0;
      writes_done = 0;
      accept_cycle[Rin] = -1;
      accept_cycle[Sin] = -1;
      beats_at_t0 = 0;
      beats_before_t0 = 0;
      traffic.tail = int'(period / 8);
    endfunction

    function void set_period(longint cycles);
      period = cycles;
      traffic.tail = int'(period / 8);
    endfunction

    // Last slot plus the quiet read window, or the engine's worst case at small sizes
    function longint default_period();
      longint engine;
      longint slots;
      longint quiet;
      longint result;
      if (num_channels == ShippedChannels && max_taps == ShippedTaps) return 48000;
      engine = 2 * num_channels * ((max_taps / 2 + 32 > 360) ? max_taps / 2 + 32 : 360) + 800;
      slots  = slot_first + (2 * num_channels - 1) * slot_pitch + 2;
      quiet  = 2 * (16 + 8 * num_channels) + 80 + 64;
      result = ((engine > slots) ? engine : slots) + quiet;
      return ((result + 499) / 500) * 500;
    endfunction

    function longint last_slot_offset();
      return slot_first + (2 * num_channels - 1) * slot_pitch;
    endfunction

    // Cycle of the next nominal T0
    function longint next_t0();
      return strobe_next + 1;
    endfunction

    // Earliest T0 still to come, counting a pulse already driven, or -1
    function longint coming_t0();
      longint earliest;
      if (last_strobe_pulse >= 0 && last_strobe_pulse + 1 >= now) return last_strobe_pulse + 1;
      earliest = strobes_on ? strobe_next + 1 : -1;
      if (extra.size() > 0 && (earliest < 0 || extra[0] + 1 < earliest)) earliest = extra[0] + 1;
      return earliest;
    endfunction

    function void start_strobes(longint first_pulse);
      strobes_on  = 1'b1;
      strobe_next = first_pulse;
    endfunction

    function void stop_strobes();
      strobes_on = 1'b0;
    endfunction

    // Beats up to the first strobe, then one interval per nominal strobe
    function void start_traffic();
      longint last;
      traffic_on = 1'b1;
      traffic.edge_first = -1;
      last = strobe_next - traffic.tail;
      if (strobes_on && last > now + 2) begin
        traffic.make_interval(now + 2, last, source[Rin], source[Sin]);
      end
    endfunction

    function void suppress_strobe(longint pulse);
      suppress.push_back(pulse);
    endfunction

    function void extra_strobe(longint pulse);
      int index;
      index = extra.size();
      while (index > 0 && extra[index-1] > pulse) index--;
      extra.insert(index, pulse);
    endfunction

    function void apply_reset(longint from, longint cycles);
      reset_from = from;
      reset_to   = from + cycles;
    endfunction

    function void add_beat(int stream, longint cycle, int channel, int subframe, bit [15:0] data);
      source[stream].add(cycle, {5'(channel), 1'(subframe)}, data);
    endfunction

    function mh_tb_apb_op queue_apb(bit write, bit [11:0] addr, bit [31:0] data, longint target);
      mh_tb_apb_op op;
      op = new(write, addr, data, target);
      apb.queue.push_back(op);
      return op;
    endfunction

    function void consider(longint cycle);
      if (cycle < now) cycle = now;
      if (cycle < next_call) next_call = cycle;
    endfunction

    // Earliest cycle whose tick cannot be skipped; now is the cycle just driven
    function void schedule();
      longint change;
      next_call = cycle_limit;
      if (frame.out_valid[Sout] || frame.out_valid[Rout]) consider(now);
      if (frame.any_accepted && frame.next_slot < 2 * num_channels) begin
        consider(frame.slot_cycle(frame.next_slot) - 1);
      end
      for (int s = 0; s < 2; s++) begin
        if (source[s].valid) consider(now);
        else if (source[s].queue.size() > 0) consider(source[s].queue[0].cycle - 1);
        change = sink[s].next_change();
        if (change >= 0) consider(change - 1);
      end
      if (strobes_on) consider(strobe_next - 1);
      if (extra.size() > 0) consider(extra[0] - 1);
      if (reset_from >= now) consider(reset_from - 1);
      if (reset_to >= now) consider(reset_to - 1);
      if (apb.phase != ApbIdle) consider(now);
      else if (apb.queue.size() > 0) begin
        if (apb.queue[0].target < 0) consider(now);
        else consider(apb.queue[0].target - 2);
      end
      if (apb.side != null) consider(apb.side_from - 2);
      if (wake_cycle >= now) consider(wake_cycle - 1);

      // The tick after a register change sets the irq expected from the next cycle on
      if (regs.next_effect() >= 0) consider(regs.next_effect() + 1);
    endfunction

    function void check_ports(mh_tb_ports_t ports);
      if (!ports.rst_n) begin
        if (ports.in_ready[Rin] || ports.in_ready[Sin]) log.error("tready high during reset");
        if (ports.out_valid[Sout] || ports.out_valid[Rout]) log.error("tvalid high during reset");
        if (ports.pready) log.error("s_apb_pready high during reset");
        if (ports.irq) log.error("irq high during reset");
        return;
      end
      if (!ports.in_ready[Rin]) log.error("s_rin_tready low outside reset");
      if (!ports.in_ready[Sin]) log.error("s_sin_tready low outside reset");
      if (ports.psel && ports.penable && !ports.pready) log.error("APB wait state outside reset");
    endfunction

    function void tick(longint cycle);
      mh_tb_apb_op finished;
      longint next_cycle;
      bit [11:0] word;

      now = cycle;
      ticks++;
      log.now  = now;
      regs.now = now;
      check_ports(ports);
      finished = apb.sample(ports.psel && ports.penable && ports.pready);

      if (!ports.rst_n) begin
        regs.reset();
        frame.reset();
        load_check.reset();
      end else begin
        regs.check_irq(ports.irq);

        // Completed APB transfer: read check, then W1C and RW effects
        if (finished != null) begin
          finished.done = 1'b1;
          finished.done_cycle = now;
          finished.slverr = ports.pslverr;
          if (finished.write) begin
            if (ports.pslverr != (regs.kind(finished.addr) == RegUnmapped)) begin
              log.error($sformatf(
                        "APB write %s: pslverr %0d", mh_tb_hex(32'(finished.addr)), ports.pslverr));
            end
            regs.write_early(finished.addr, finished.wdata);
            writes_done++;
            word = finished.addr & 12'hFFC;
            writes_by_word[word] = writes_by_word.exists(word) ? writes_by_word[word] + 1 : 1;
          end else begin
            finished.rdata = ports.prdata;
            void'(regs.check_read(finished.addr, ports.prdata, ports.pslverr));
            if (!finished.side) reads_checked++;
          end
        end

        // Strobe registered in the previous cycle
        if (ports.strobe_prev && ports.rst_prev) begin
          if (frame.strobe(now)) load_check.accept(now);
        end

        // Judge a load read after the strobe, so that one open at the next T0 counts as missed
        if (finished != null && finished.side) load_check.completed(finished);

        for (int s = 0; s < 2; s++) begin
          if (ports.in_valid[s] && ports.in_ready[s]) begin
            frame.beat(s, ports.in_user[s], ports.in_data[s]);
            accept_cycle[s] = now;
            if (ports.strobe_prev) beats_at_t0++;
            if (ports.frame_strobe) beats_before_t0++;
          end
        end

        frame.outputs(ports, now, last_tick == now - 1);

        if (finished != null && finished.write) regs.write_late(finished.addr, finished.wdata);
      end

      if (ports.irq && !irq_prev) irq_rise = now;
      irq_prev  = ports.irq;
      last_tick = now;
      for (int s = 0; s < 2; s++) source[s].sample(ports.in_valid[s] && ports.in_ready[s]);

      // Drive the next cycle
      next_cycle = now + 1;
      drive.rst_n = !(next_cycle >= reset_from && next_cycle < reset_to);
      drive.frame_strobe = 1'b0;
      if (strobes_on && next_cycle == strobe_next) begin
        drive.frame_strobe = 1'b1;
        foreach (suppress[i]) if (suppress[i] == next_cycle) drive.frame_strobe = 1'b0;
        if (traffic_on) begin
          traffic.edge_first = next_cycle + 1;
          traffic.edge_last  = next_cycle + period;
          traffic.make_interval(next_cycle + 1 + traffic.lead, next_cycle + period - traffic.tail,
                                source[Rin], source[Sin]);
        end
        strobe_next = strobe_next + period;
      end
      while (extra.size() > 0 && extra[0] <= next_cycle) begin
        if (extra[0] == next_cycle) drive.frame_strobe = 1'b1;
        void'(extra.pop_front());
      end
      if (drive.frame_strobe) begin
        strobe_pulses++;
        last_strobe_pulse = next_cycle;
      end
      for (int s = 0; s < 2; s++) begin
        source[s].drive(next_cycle, rng);
        drive.in_valid[s] = source[s].valid;
        drive.in_data[s]  = source[s].data;
        drive.in_user[s]  = source[s].user;
        sink[s].drive(next_cycle, rng);
        drive.out_ready[s] = sink[s].ready;
      end
      apb.drive(next_cycle, rng);
      drive.psel = apb.psel;
      drive.penable = apb.penable;
      drive.pwrite = apb.pwrite;
      drive.paddr = apb.paddr;
      drive.pwdata = apb.pwdata;

      if (now >= cycle_limit) log.fatal($sformatf("watchdog: no end after %0d cycles", now));
      now = next_cycle;
      schedule();
      regs.settle(now - 2);
      irq_expected = regs.irq_level();
      ->cycle_done;
    endfunction
  endclass

endpackage
