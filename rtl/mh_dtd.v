// Double-talk detector

`include "mh_defs.vh"

module mh_dtd #(
    parameter integer NUM_CHANNELS = 32
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [`MH_MAX_CHANNELS-1:0] chan_restart,
    input  wire                        rec_taken,
    input  wire [        `MH_CH_W-1:0] rec_channel,
    input  wire [    `MH_SAMPLE_W-1:0] rec_rin,
    input  wire [    `MH_SAMPLE_W-1:0] rec_sin,
    input  wire [    `MH_SAMPLE_W-1:0] rec_y,
    input  wire [    `MH_SAMPLE_W-1:0] rec_e,
    input  wire [    `MH_SAMPLE_W-1:0] rec_max_abs,
    input  wire                        rec_missing,
    input  wire [      `MH_MODE_W-1:0] rec_mode,
    input  wire                        norm_far_valid,
    input  wire                        norm_far_active,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_dtd_geigel,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_dtd_ncc,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_epc_detect,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_epc_boost,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_diverge,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_fine_step,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_fine_rise,
    output wire                        dtd_idle,
    output wire                        dtd_done,
    output wire [`MH_MAX_CHANNELS-1:0] dtd_freeze,
    output wire [`MH_MAX_CHANNELS-1:0] dtd_boost,
    output wire [`MH_MAX_CHANNELS-1:0] dtd_fine,
    output wire                        dtd_clear_valid,
    output wire [        `MH_CH_W-1:0] dtd_clear_channel,
    output wire                        dtd_epc,
    output wire                        dtd_diverge,
    output wire                        dtd_stat_valid,
    output wire [        `MH_CH_W-1:0] dtd_stat_channel,
    output wire [  `MH_DTD_STAT_W-1:0] dtd_stat_erle
);

  localparam integer Channels = `MH_MAX_CHANNELS;
  localparam integer ChW = `MH_CH_W;
  localparam integer SampleW = `MH_SAMPLE_W;
  localparam integer ModeW = `MH_MODE_W;
  localparam integer PowerW = `MH_DTD_POWER_W;
  localparam integer ProductW = `MH_DTD_PRODUCT_W;
  localparam integer ShiftW = `MH_DTD_SHIFT_W;
  localparam integer MantW = `MH_DTD_MANT_W;
  localparam integer LeadW = `MH_DTD_LEAD_W;
  localparam integer LgW = `MH_DTD_LG_W;
  localparam integer WordW = `MH_DTD_WORD_W;
  localparam integer Words = `MH_DTD_WORDS;
  localparam integer FieldW = `MH_DTD_FIELD_W;
  localparam integer Depth = Words * NUM_CHANNELS;
  localparam integer AddrW = $clog2(Depth);
  localparam integer WordIndexW = $clog2(Words);
  localparam integer ChAddrW = AddrW - WordIndexW;

  // Configuration fields
  localparam integer ThetaLsb = `MH_DTD_GEIGEL_THETA_LSB;
  localparam integer HangoverLsb = `MH_DTD_GEIGEL_HANGOVER_LSB;
  localparam integer NccT2Lsb = `MH_DTD_NCC_NCC_T2_LSB;
  localparam integer NccShiftLsb = `MH_DTD_NCC_SMOOTH_LSB;
  localparam integer NccTrackLsb = `MH_DTD_NCC_TRACK_LSB;
  localparam integer NccTrainedLsb = `MH_DTD_NCC_TRAINED_LSB;
  localparam integer TrainedW = `MH_DTD_NCC_TRAINED_W;
  localparam integer DropLsb = `MH_EPC_DETECT_DROP_LSB;
  localparam integer HoldLsb = `MH_EPC_DETECT_HOLD_LSB;
  localparam integer BoostTimeLsb = `MH_EPC_BOOST_TIME_LSB;
  localparam integer LimitLsb = `MH_DIVERGE_LIMIT_LSB;
  localparam integer DivergeTimeLsb = `MH_DIVERGE_TIME_LSB;
  localparam integer FineTimeLsb = `MH_FINE_STEP_TIME_LSB;
  localparam integer RiseLsb = `MH_FINE_RISE_RISE_LSB;
  localparam integer DbFracW = 8;

  // Multiplier widths
  localparam integer MulW = MantW + 1;
  localparam integer MulPW = 2 * MulW;
  localparam [FieldW-1:0] PeakNone = 16'h8000;
  localparam [FieldW-1:0] CountMax = 16'hFFFF;

  // Step schedule, shared with the correlation test and the dB conversion
  // Not every step of the shared schedule is used here.
  localparam integer StepW = 6;
  /* verilator lint_off UNUSEDPARAM */
  `include "mh_dtd_steps.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Context words
  localparam [WordIndexW-1:0] WordPd = 3'd0;
  localparam [WordIndexW-1:0] WordPy = 3'd1;
  localparam [WordIndexW-1:0] WordPyd = 3'd2;
  localparam [WordIndexW-1:0] WordPx = 3'd3;
  localparam [WordIndexW-1:0] WordPds = 3'd4;
  localparam [WordIndexW-1:0] WordPes = 3'd5;
  localparam [WordIndexW-1:0] WordRuns = 3'd6;

  // Sequencer
  reg         [     StepW-1:0] step_reg;
  wire                         busy;
  wire                         far_ready;
  wire                         advance;
  wire                         read_step;
  wire                         write_step;
  wire        [WordIndexW-1:0] write_offset;
  wire        [WordIndexW-1:0] word;

  // Channel flags
  wire        [  Channels-1:0] fresh;

  // Record and configuration
  reg         [       ChW-1:0] channel_reg;
  reg         [   SampleW-1:0] rin_reg;
  reg         [   SampleW-1:0] sin_reg;
  reg         [   SampleW-1:0] sin_abs_reg;
  reg         [   SampleW-1:0] y_reg;
  reg         [   SampleW-1:0] e_reg;
  reg         [   SampleW-1:0] max_abs_reg;
  reg                          missing_reg;
  reg         [     ModeW-1:0] mode_reg;
  reg                          fresh_record_reg;
  reg         [    FieldW-1:0] theta_reg;
  reg         [    FieldW-1:0] hangover_reg;
  reg         [    FieldW-1:0] ncc_t2_reg;
  reg         [  TrainedW-1:0] trained_db_reg;
  reg         [    ShiftW-1:0] smooth_reg;
  reg         [    ShiftW-1:0] track_shift_reg;
  reg         [    FieldW-1:0] drop_reg;
  reg         [    FieldW-1:0] hold_reg;
  reg         [    FieldW-1:0] boost_time_reg;
  reg         [    FieldW-1:0] limit_reg;
  reg         [    FieldW-1:0] diverge_time_reg;
  reg         [    FieldW-1:0] fine_time_reg;
  reg         [    FieldW-1:0] rise_reg;

  // Restart and far-end activity of the record
  reg                          restart_seen_reg;
  reg                          far_seen_reg;
  reg                          far_reg;
  wire                         far_now;
  wire                         restarted;
  wire                         commit;

  // Context
  reg         [    PowerW-1:0] pd_reg;
  reg         [    PowerW-1:0] py_reg;
  reg         [    PowerW-1:0] pyd_reg;
  reg         [    PowerW-1:0] px_reg;
  reg         [    PowerW-1:0] pds_reg;
  reg         [    PowerW-1:0] pes_reg;
  reg         [    FieldW-1:0] hang_reg;
  reg         [    FieldW-1:0] peak_reg;
  reg         [    FieldW-1:0] epc_run_reg;
  reg         [    FieldW-1:0] div_run_reg;
  reg         [    FieldW-1:0] boost_reg;
  reg         [    FieldW-1:0] settle_reg;
  reg         [    FieldW-1:0] level_reg;
  reg         [    FieldW-1:0] flat_reg;
  reg         [    PowerW-1:0] px_track_reg;
  reg         [    PowerW-1:0] pds_track_reg;
  reg         [    PowerW-1:0] pes_track_reg;

  // Context RAM
  wire                         ram_en;
  wire                         ram_we;
  wire        [     AddrW-1:0] ram_addr;
  reg         [     WordW-1:0] ram_wdata;

  // Bits 63:47 of the power words are written as zero and never read back.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [     WordW-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Shared multiplier
  wire        [     MulPW-1:0] mul_product;
  wire        [  ProductW-1:0] mul_low;

  // Leaky integrator and mantissa pipes
  reg         [    PowerW-1:0] leak_power;
  reg         [    ShiftW-1:0] leak_shift;
  wire        [    PowerW-1:0] leak_out;
  reg         [    PowerW-1:0] mant_in;
  wire        [     MantW-1:0] mant_out;
  wire        [     LeadW-1:0] lead_out;
  wire                         zero_out;
  wire        [       LgW-1:0] lg_out;

  // Geigel and NCC
  reg                          hit_reg;
  reg         [    PowerW-1:0] abs_pyd_reg;
  wire signed [      MulW-1:0] ncc_operand_a;
  wire signed [      MulW-1:0] ncc_operand_b;
  wire                         ncc;
  reg                          trained_reg;

  // Decision and tracking
  reg                          dt_reg;
  reg                          track_reg;
  reg                          settled_reg;
  wire        [    FieldW-1:0] settle_mask;
  wire signed [      MulW-1:0] db_operand_a;
  wire signed [      MulW-1:0] db_operand_b;
  wire        [    FieldW-1:0] erle;
  wire        [    FieldW-1:0] erl;
  reg                          epc_reg;
  reg                          diverge_reg;
  wire                         decide;
  wire                         hang_active;
  wire                         epc_now;
  wire                         diverge_now;
  wire signed [    FieldW+1:0] peak_drop;
  wire                         epc_grow;
  wire                         div_grow;
  wire signed [    FieldW+1:0] level_rise;
  wire                         rise_grow;
  wire                         boost_now;
  wire                         fine_now;

  // Magnitude of a sample, 2^15 for the most negative one
  function [SampleW-1:0] magnitude;
    input [SampleW-1:0] value;
    begin
      magnitude = value[SampleW-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // Saturating run increment
  function [FieldW-1:0] run_increment;
    input [FieldW-1:0] value;
    begin
      run_increment = (value == CountMax) ? CountMax : value + 1'b1;
    end
  endfunction

  // Step through the record
  assign busy = (step_reg != StepIdle);
  assign far_ready = far_seen_reg || norm_far_valid;
  assign advance = (step_reg != StepDecide) || far_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= StepIdle;
    end else if (rec_taken) begin
      step_reg <= StepRead;
    end else if (busy && advance) begin
      step_reg <= (step_reg == StepLast) ? StepIdle : step_reg + 1'b1;
    end
  end

  // Latch the record and its configuration
  always @(posedge clk) begin
    if (rec_taken) begin
      channel_reg      <= rec_channel;
      rin_reg          <= rec_rin;
      sin_reg          <= rec_sin;
      sin_abs_reg      <= magnitude(rec_sin);
      y_reg            <= rec_y;
      e_reg            <= rec_e;
      max_abs_reg      <= rec_max_abs;
      missing_reg      <= rec_missing;
      mode_reg         <= rec_mode;
      fresh_record_reg <= fresh[rec_channel] || chan_restart[rec_channel];
      theta_reg        <= cfg_dtd_geigel[ThetaLsb+:FieldW];
      hangover_reg     <= cfg_dtd_geigel[HangoverLsb+:FieldW];
      ncc_t2_reg       <= cfg_dtd_ncc[NccT2Lsb+:FieldW];
      smooth_reg       <= cfg_dtd_ncc[NccShiftLsb+:ShiftW];
      track_shift_reg  <= cfg_dtd_ncc[NccTrackLsb+:ShiftW];
      trained_db_reg   <= cfg_dtd_ncc[NccTrainedLsb+:TrainedW];
      drop_reg         <= cfg_epc_detect[DropLsb+:FieldW];
      hold_reg         <= cfg_epc_detect[HoldLsb+:FieldW];
      boost_time_reg   <= cfg_epc_boost[BoostTimeLsb+:FieldW];
      limit_reg        <= cfg_diverge[LimitLsb+:FieldW];
      diverge_time_reg <= cfg_diverge[DivergeTimeLsb+:FieldW];
      fine_time_reg    <= cfg_fine_step[FineTimeLsb+:FieldW];
      rise_reg         <= cfg_fine_rise[RiseLsb+:FieldW];
    end
  end

  // Watch for a restart of the channel in progress
  always @(posedge clk) begin
    if (!rst_n) begin
      restart_seen_reg <= 1'b0;
    end else if (rec_taken) begin
      restart_seen_reg <= chan_restart[rec_channel];
    end else if (busy && chan_restart[channel_reg]) begin
      restart_seen_reg <= 1'b1;
    end
  end

  assign restarted = restart_seen_reg || chan_restart[channel_reg];
  assign commit = !missing_reg && !restarted;

  // Catch the far-end activity from mh_norm
  always @(posedge clk) begin
    if (!rst_n) begin
      far_seen_reg <= 1'b0;
      far_reg      <= 1'b0;
    end else if (rec_taken) begin
      far_seen_reg <= 1'b0;
    end else if (busy && norm_far_valid) begin
      far_seen_reg <= 1'b1;
      far_reg      <= norm_far_active;
    end
  end

  assign far_now = norm_far_valid ? norm_far_active : far_reg;

  // Read the context, or skip the reads for a fresh or restarted channel
  assign read_step = (step_reg < StepRead + StepWords);
  assign write_step = (step_reg >= StepWrite) && (step_reg <= StepLast);
  assign write_offset = step_reg[WordIndexW-1:0] - StepWrite[WordIndexW-1:0];
  assign word = write_step ? write_offset : step_reg[WordIndexW-1:0];
  assign ram_en = (read_step && !fresh_record_reg && !restarted) || (write_step && commit);
  assign ram_we = write_step;
  assign ram_addr = {channel_reg[ChAddrW-1:0], word};

  always @(*) begin
    case (word)
      WordPd:   ram_wdata = {{(WordW - PowerW) {1'b0}}, pd_reg};
      WordPy:   ram_wdata = {{(WordW - PowerW) {1'b0}}, py_reg};
      WordPyd:  ram_wdata = {{(WordW - PowerW) {1'b0}}, pyd_reg};
      WordPx:   ram_wdata = {{(WordW - PowerW) {1'b0}}, px_reg};
      WordPds:  ram_wdata = {{(WordW - PowerW) {1'b0}}, pds_reg};
      WordPes:  ram_wdata = {{(WordW - PowerW) {1'b0}}, pes_reg};
      WordRuns: ram_wdata = {level_reg, epc_run_reg, peak_reg, hang_reg};
      default:  ram_wdata = {flat_reg, settle_reg, boost_reg, div_run_reg};
    endcase
  end

  mh_ram_sp #(
      .DEPTH(Depth),
      .WIDTH(WordW)
  ) u_context (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Multiply one operand pair per step
  mh_dtd_mul #(
      .STEP_W(StepW)
  ) u_mul (
      .clk(clk),
      .step(step_reg),
      .sin(sin_reg),
      .y(y_reg),
      .rin(rin_reg),
      .e(e_reg),
      .theta(theta_reg),
      .max_abs(max_abs_reg),
      .ncc_operand_a(ncc_operand_a),
      .ncc_operand_b(ncc_operand_b),
      .db_operand_a(db_operand_a),
      .db_operand_b(db_operand_b),
      .product(mul_product)
  );

  assign mul_low = mul_product[ProductW-1:0];

  // Feed the leaky integrator
  always @(*) begin
    case (step_reg)
      StepLeakPd: begin
        leak_power = pd_reg;
        leak_shift = smooth_reg;
      end
      StepLeakPy: begin
        leak_power = py_reg;
        leak_shift = smooth_reg;
      end
      StepLeakPyd: begin
        leak_power = pyd_reg;
        leak_shift = smooth_reg;
      end
      StepLeakPx: begin
        leak_power = px_reg;
        leak_shift = track_shift_reg;
      end
      StepLeakPds: begin
        leak_power = pds_reg;
        leak_shift = track_shift_reg;
      end
      default: begin
        leak_power = pes_reg;
        leak_shift = track_shift_reg;
      end
    endcase
  end

  mh_dtd_leak u_leak (
      .clk(clk),
      .power(leak_power),
      .product(mul_low),
      .shift(leak_shift),
      .power_next(leak_out)
  );

  // Feed the mantissa and log2 pipe
  always @(*) begin
    case (step_reg)
      StepMantPd, StepMantPy: mant_in = leak_out;
      StepMantA: mant_in = abs_pyd_reg;
      StepMantPds: mant_in = pds_reg;
      StepMantPes: mant_in = pes_reg;
      StepMantPx: mant_in = px_reg;
      default: mant_in = {PowerW{1'b0}};
    endcase
  end

  mh_dtd_mant u_mant (
      .clk(clk),
      .value(mant_in),
      .mant(mant_out),
      .lead(lead_out),
      .zero(zero_out),
      .lg(lg_out)
  );

  // Hold the tracking powers until the decision
  always @(posedge clk) begin
    if (step_reg == StepPxOut) begin
      px_track_reg <= leak_out;
    end
    if (step_reg == StepPdsOut) begin
      pds_track_reg <= leak_out;
    end
    if (step_reg == StepPesOut) begin
      pes_track_reg <= leak_out;
    end
  end

  // Take |Pyd| and the Geigel hit
  always @(posedge clk) begin
    if (step_reg == StepAbs) begin
      abs_pyd_reg <= leak_out[PowerW-1] ? (~leak_out + 1'b1) : leak_out;
    end
    if (step_reg == StepHit) begin
      hit_reg <= ({1'b0, sin_abs_reg, {(SampleW - 1) {1'b0}}} >= mul_low);
    end
  end

  mh_dtd_ncc #(
      .STEP_W(StepW)
  ) u_ncc (
      .clk(clk),
      .step(step_reg),
      .ncc_t2(ncc_t2_reg),
      .mant(mant_out),
      .lead(lead_out),
      .zero(zero_out),
      .product(mul_low),
      .operand_a(ncc_operand_a),
      .operand_b(ncc_operand_b),
      .ncc(ncc)
  );

  // Compare the peak with TRAINED
  // The peak still holds its value from before the record until StepTrack,
  // which lets the comparison be registered ahead of the decision. TRAINED is
  // unsigned and needs a bit above the peak's sign. A pass with zero
  // coefficients has no echo estimate, so it never counts as trained.
  always @(posedge clk) begin
    if (step_reg == StepCompare) begin
      trained_reg <= ($signed({peak_reg[FieldW-1], peak_reg}) >=
                      $signed({1'b0, trained_db_reg, {DbFracW{1'b0}}})) &&
          (mode_reg != `MH_MODE_CLEAR) && (mode_reg != `MH_MODE_HOLD_ZERO);
    end
  end

  // Decide double talk
  assign decide = (step_reg == StepDecide) && far_ready;
  assign hang_active = (hang_reg != {FieldW{1'b0}});

  always @(posedge clk) begin
    if (decide) begin
      dt_reg    <= far_now && ((hit_reg && trained_reg && ncc) || hang_active);
      track_reg <= !missing_reg && far_now && (mode_reg == `MH_MODE_ADAPT);
    end
    if (step_reg == StepTrack) begin
      track_reg <= track_reg && !dt_reg;
    end
  end

  // Convert the tracking powers to dB
  mh_dtd_db #(
      .STEP_W(StepW)
  ) u_db (
      .clk(clk),
      .step(step_reg),
      .lg(lg_out),
      .product(mul_product),
      .operand_a(db_operand_a),
      .operand_b(db_operand_b),
      .erle(erle),
      .erl(erl)
  );

  // Count 2^TRACK tracking samples before the peak
  assign settle_mask = {FieldW{1'b1}} << track_shift_reg;

  always @(posedge clk) begin
    if (step_reg == StepSettle) begin
      settled_reg <= ((settle_reg & settle_mask) != {FieldW{1'b0}});
    end
  end

  // Find echo-path change and divergence
  assign peak_drop = $signed(
      {{2{peak_reg[FieldW-1]}}, peak_reg}
  ) - $signed(
      {{2{erle[FieldW-1]}}, erle}
  );
  assign epc_grow = (peak_drop > $signed({2'b00, drop_reg}));
  assign div_grow = ($signed(erle) < $signed(limit_reg));
  assign level_rise = $signed(
      {{2{erle[FieldW-1]}}, erle}
  ) - $signed(
      {{2{level_reg[FieldW-1]}}, level_reg}
  );
  assign rise_grow = (level_rise > $signed({2'b00, rise_reg}));
  assign epc_now = track_reg && (epc_run_reg != {FieldW{1'b0}}) && (epc_run_reg >= hold_reg);
  assign diverge_now = track_reg && (div_run_reg != {FieldW{1'b0}}) &&
      (div_run_reg >= diverge_time_reg);

  always @(posedge clk) begin
    if (step_reg == StepDeclare) begin
      epc_reg     <= epc_now;
      diverge_reg <= diverge_now;
    end
  end

  // Update the context in record order
  always @(posedge clk) begin
    // Load from the RAM, or the initial context for a fresh channel
    if (step_reg == StepLoadPd) begin
      pd_reg <= fresh_record_reg ? {PowerW{1'b0}} : ram_rdata[PowerW-1:0];
    end
    if (step_reg == StepLoadPy) begin
      py_reg <= fresh_record_reg ? {PowerW{1'b0}} : ram_rdata[PowerW-1:0];
    end
    if (step_reg == StepLoadPyd) begin
      pyd_reg <= fresh_record_reg ? {PowerW{1'b0}} : ram_rdata[PowerW-1:0];
    end
    if (step_reg == StepLoadPx) begin
      px_reg <= fresh_record_reg ? {PowerW{1'b0}} : ram_rdata[PowerW-1:0];
    end
    if (step_reg == StepLoadPds) begin
      pds_reg <= fresh_record_reg ? {PowerW{1'b0}} : ram_rdata[PowerW-1:0];
    end
    if (step_reg == StepLoadPes) begin
      pes_reg <= fresh_record_reg ? {PowerW{1'b0}} : ram_rdata[PowerW-1:0];
    end
    if (step_reg == StepLoadRuns) begin
      hang_reg    <= fresh_record_reg ? {FieldW{1'b0}} : ram_rdata[FieldW-1:0];
      peak_reg    <= fresh_record_reg ? PeakNone : ram_rdata[FieldW+:FieldW];
      epc_run_reg <= fresh_record_reg ? {FieldW{1'b0}} : ram_rdata[2*FieldW+:FieldW];
      level_reg   <= fresh_record_reg ? PeakNone : ram_rdata[3*FieldW+:FieldW];
    end
    if (step_reg == StepLoadBoost) begin
      div_run_reg <= fresh_record_reg ? {FieldW{1'b0}} : ram_rdata[FieldW-1:0];
      boost_reg   <= fresh_record_reg ? {FieldW{1'b0}} : ram_rdata[FieldW+:FieldW];
      settle_reg  <= fresh_record_reg ? {FieldW{1'b0}} : ram_rdata[2*FieldW+:FieldW];
      flat_reg    <= fresh_record_reg ? {FieldW{1'b0}} : ram_rdata[3*FieldW+:FieldW];
    end

    // Smooth the detector powers
    if (step_reg == StepMantPd) begin
      pd_reg <= leak_out;
    end
    if (step_reg == StepMantPy) begin
      py_reg <= leak_out;
    end
    if (step_reg == StepAbs) begin
      pyd_reg <= leak_out;
    end

    // Run the hangover
    if (decide && !missing_reg) begin
      if (!far_now) begin
        hang_reg <= {FieldW{1'b0}};
      end else if (hit_reg && trained_reg && ncc) begin
        hang_reg <= hangover_reg;
      end else if (hang_active) begin
        hang_reg <= hang_reg - 1'b1;
      end
    end

    // Count down the raised step, restart after a clear, break runs on double talk
    if ((step_reg == StepTrack) && !missing_reg) begin
      if (boost_reg != {FieldW{1'b0}}) begin
        boost_reg <= boost_reg - 1'b1;
      end
      if (mode_reg == `MH_MODE_CLEAR) begin
        pes_reg    <= pds_reg;
        peak_reg   <= PeakNone;
        settle_reg <= {FieldW{1'b0}};
        level_reg  <= PeakNone;
        flat_reg   <= {FieldW{1'b0}};
      end
      if ((mode_reg == `MH_MODE_CLEAR) || dt_reg) begin
        epc_run_reg <= {FieldW{1'b0}};
        div_run_reg <= {FieldW{1'b0}};
      end
      if (track_reg && !dt_reg) begin
        px_reg     <= px_track_reg;
        pds_reg    <= pds_track_reg;
        pes_reg    <= pes_track_reg;
        settle_reg <= run_increment(settle_reg);
      end
    end

    // Follow the ERLE peak once the tracking powers have settled
    if ((step_reg == StepPeak) && track_reg && settled_reg && ($signed(
            erle
        ) > $signed(
            peak_reg
        ))) begin
      peak_reg <= erle;
    end

    // Count the runs
    if ((step_reg == StepRuns) && track_reg) begin
      epc_run_reg <= epc_grow ? run_increment(epc_run_reg) : {FieldW{1'b0}};
      div_run_reg <= div_grow ? run_increment(div_run_reg) : {FieldW{1'b0}};
    end

    // Follow ERLE upward and count the samples since its last rise
    if ((step_reg == StepRuns) && track_reg) begin
      if (rise_grow) begin
        level_reg <= erle;
        flat_reg  <= {FieldW{1'b0}};
      end else begin
        flat_reg <= run_increment(flat_reg);
      end
    end

    // Act on the declarations, divergence last
    if ((step_reg == StepDeclare) && epc_now) begin
      boost_reg   <= boost_time_reg;
      peak_reg    <= erle;
      epc_run_reg <= {FieldW{1'b0}};
      level_reg   <= erle;
      flat_reg    <= {FieldW{1'b0}};
    end
    if ((step_reg == StepDeclare) && diverge_now) begin
      peak_reg    <= PeakNone;
      epc_run_reg <= {FieldW{1'b0}};
      div_run_reg <= {FieldW{1'b0}};
      level_reg   <= PeakNone;
      flat_reg    <= {FieldW{1'b0}};
    end
  end

  // Lower the step once the powers have settled and ERLE has stayed flat
  assign fine_now  = settled_reg && (flat_reg >= fine_time_reg);

  // Keep the flags of every channel and report the record
  assign boost_now = (boost_reg != {FieldW{1'b0}});

  mh_dtd_flags #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .STEP_W(StepW)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .chan_restart(chan_restart),
      .step(step_reg),
      .commit(commit),
      .record_channel(channel_reg),
      .record_dt(dt_reg),
      .record_boost(boost_now),
      .record_fine(fine_now),
      .record_epc(epc_reg),
      .record_diverge(diverge_reg),
      .erle(erle),
      .erl(erl),
      .fresh(fresh),
      .freeze(dtd_freeze),
      .boost(dtd_boost),
      .fine(dtd_fine),
      .done(dtd_done),
      .epc(dtd_epc),
      .diverge(dtd_diverge),
      .stat_valid(dtd_stat_valid),
      .stat_channel(dtd_stat_channel),
      .stat_erle(dtd_stat_erle)
  );

  assign dtd_idle = rst_n && !busy;
  assign dtd_clear_valid = dtd_diverge;
  assign dtd_clear_channel = dtd_stat_channel;

endmodule
