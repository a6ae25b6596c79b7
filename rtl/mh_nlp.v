// Nonlinear processor and comfort noise

`include "mh_defs.vh"

module mh_nlp #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer MAX_TAPS = 1024
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [`MH_MAX_CHANNELS-1:0] chan_restart,
    input wire                        frame_accept,

    // Record
    input  wire                    rec_taken,
    input  wire [    `MH_CH_W-1:0] rec_channel,
    input  wire                    rec_subframe,
    input  wire                    rec_wideband,
    input  wire [`MH_SAMPLE_W-1:0] rec_sin,
    input  wire [`MH_SAMPLE_W-1:0] rec_e,
    input  wire                    rec_missing,
    input  wire                    rec_disable,
    output wire                    nlp_idle,
    output wire                    nlp_busy,

    // Other tail units
    input wire                        norm_far_valid,
    input wire                        norm_far_active,
    input wire                        dtd_stat_valid,
    input wire [        `MH_CH_W-1:0] dtd_stat_channel,
    input wire [      `MH_ERLE_W-1:0] dtd_stat_erle,
    input wire [`MH_MAX_CHANNELS-1:0] dtd_freeze,
    input wire                        tone_done,
    input wire [`MH_MAX_CHANNELS-1:0] tone_nlp_off,

    // Configuration
    input wire [`MH_MAX_CHANNELS-1:0] cfg_nlp_enable,
    input wire [  `MH_APB_DATA_W-1:0] cfg_nlp_gate,
    input wire [  `MH_APB_DATA_W-1:0] cfg_nlp_ramp,
    // Reserved register bits are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `MH_APB_DATA_W-1:0] cfg_nlp_background,
    input wire [  `MH_APB_DATA_W-1:0] cfg_nlp_cng,
    /* verilator lint_on UNUSEDSIGNAL */

    // Low-priority reciprocal
    output wire                        lp_recip_req,
    output wire [  `MH_RECIP_IN_W-1:0] lp_recip_in,
    input  wire                        lp_recip_ready,
    input  wire                        lp_recip_valid,
    input  wire [`MH_RECIP_MANT_W-1:0] lp_recip_mant,
    input  wire [ `MH_RECIP_EXP_W-1:0] lp_recip_exp,

    // Sout and statistics
    output wire                       sout_wr_valid,
    output wire [       `MH_CH_W-1:0] sout_wr_channel,
    output wire                       sout_wr_subframe,
    output wire [   `MH_SAMPLE_W-1:0] sout_wr_data,
    output wire                       nlp_stat_valid,
    output wire [       `MH_CH_W-1:0] nlp_stat_channel,
    output wire [`MH_NLP_STATE_W-1:0] nlp_stat_state
);

  localparam integer Channels = `MH_MAX_CHANNELS;
  localparam integer ChW = `MH_CH_W;
  localparam integer SampleW = `MH_SAMPLE_W;
  localparam integer Order = `MH_NLP_ORDER;
  localparam integer AcfW = `MH_NLP_ACF_W;
  localparam integer CountW = `MH_NLP_COUNT_W;
  localparam integer PowerW = `MH_NLP_POWER_W;
  localparam integer LfsrW = `MH_NLP_LFSR_W;
  localparam integer CoefW = `MH_NLP_COEF_W;
  localparam integer GainW = `MH_NLP_GAIN_W;
  localparam integer LevelW = `MH_NLP_LEVEL_W;
  localparam integer WeightW = `MH_NLP_WEIGHT_W;
  localparam integer WordW = `MH_NLP_WORD_W;
  localparam integer WordIdxW = `MH_NLP_WORD_IDX_W;
  localparam integer StepW = `MH_NLP_STEP_W;
  localparam integer ErleW = `MH_ERLE_W;
  localparam integer DataW = `MH_APB_DATA_W;
  localparam integer CoefSetW = CoefW * Order;
  localparam integer CoefHalfW = CoefSetW / 2;
  localparam integer AcfSetW = AcfW * (Order + 1);
  localparam integer WordsPerChannel = 1 << WordIdxW;
  localparam integer Depth = WordsPerChannel * NUM_CHANNELS;
  localparam integer AddrW = $clog2(Depth);
  localparam integer PhaseW = 7;
  localparam [PhaseW-1:0] PhaseLast = 79;
  localparam [Channels-1:0] ChannelMask = {Channels{1'b1}} >> (Channels - NUM_CHANNELS);

  // Configuration fields
  localparam integer SmoothLsb = `MH_NLP_BACKGROUND_SMOOTH_LSB;
  localparam integer SmoothW = `MH_NLP_BACKGROUND_SMOOTH_W;
  localparam integer QualifyLsb = `MH_NLP_BACKGROUND_MIN_QUALIFY_LSB;
  localparam integer QualifyW = `MH_NLP_BACKGROUND_MIN_QUALIFY_W;
  localparam integer SeedLsb = `MH_NLP_CNG_SEED_LSB;
  localparam integer SeedW = `MH_NLP_CNG_SEED_W;
  localparam [DataW-1:0] ResetBackground = `MH_RESET_NLP_BACKGROUND;
  localparam [DataW-1:0] ResetCng = `MH_RESET_NLP_CNG;
  localparam [SmoothW-1:0] SettleSmoothMax = 4;
  localparam [SmoothW-1:0] ResetSmooth = ResetBackground[SmoothLsb+:SmoothW];
  localparam [SmoothW-1:0] ResetSettleSmooth =
      (ResetSmooth > SettleSmoothMax) ? SettleSmoothMax : ResetSmooth;

  // Record sequence
  localparam integer StateW = 3;
  localparam [StateW-1:0] StIdle = 3'd0;
  localparam [StateW-1:0] StLoad = 3'd1;
  localparam [StateW-1:0] StCalc = 3'd2;
  localparam [StateW-1:0] StMix = 3'd3;
  localparam [StateW-1:0] StWrite = 3'd4;
  localparam [StateW-1:0] StStore = 3'd5;

  localparam [StepW-1:0] LoadReadLast = 14;
  localparam [StepW-1:0] LoadStart = 9;
  localparam [StepW-1:0] LoadLast = 15;
  localparam [StepW-1:0] CalcLast = 16;
  localparam [StepW-1:0] MixLast = 8;
  localparam [StepW-1:0] WriteLast = 11;
  localparam [StepW-1:0] StoreLast = 2;

  // Context words
  localparam [WordIdxW-1:0] WordLfsr = 9;
  localparam [WordIdxW-1:0] WordFitFirst = 12;
  localparam [WordIdxW-1:0] WordCoefHigh = 13;
  localparam [WordIdxW-1:0] WordGain = 14;
  localparam [WeightW-1:0] WeightOne = 17'h10000;

  // Sequence state
  reg  [      StateW-1:0] state_reg;
  reg  [      StateW-1:0] state_next;
  reg  [       StepW-1:0] step_reg;
  reg  [       StepW-1:0] step_next;
  wire                    stall;
  wire                    in_record;
  wire                    step_end;

  // Record in progress
  reg  [         ChW-1:0] channel_reg;
  reg                     subframe_reg;
  reg                     wideband_reg;
  reg  [     SampleW-1:0] sin_reg;
  reg  [     SampleW-1:0] e_reg;
  reg                     missing_reg;
  reg                     disable_reg;
  reg                     fresh_rec_reg;
  reg                     fit_rec_reg;
  reg                     far_got_reg;
  reg                     far_reg;
  reg                     dtd_got_reg;
  reg                     dt_reg;
  reg  [       ErleW-1:0] erle_reg;
  reg                     tone_got_reg;
  reg                     off_reg;
  wire [         ChW-1:0] tone_channel;

  // Channel flags
  reg  [    Channels-1:0] fresh_reg;
  reg  [    Channels-1:0] fit_reg;
  reg  [    Channels-1:0] shaped_reg;
  reg  [    Channels-1:0] shaped_mask;
  reg  [    Channels-1:0] unshaped_mask;
  reg  [    Channels-1:0] first_reg;
  reg  [    Channels-1:0] taken_mask;
  reg  [    Channels-1:0] stored_mask;
  reg  [      PhaseW-1:0] phase_reg;
  wire                    close_now;

  // Refit hand-over
  reg                     close_reg;
  reg  [         ChW-1:0] refit_channel_reg;
  reg                     refit_drop_reg;
  wire                    refit_start;
  wire                    refit_busy;
  wire                    refit_done;
  wire [         ChW-1:0] refit_done_channel;
  wire                    refit_done_ok;
  wire [    CoefSetW-1:0] refit_done_coef;
  wire [       GainW-1:0] refit_done_gain;
  wire [      LevelW-1:0] refit_done_level;
  wire                    refit_done_shaped;
  wire                    refit_keep;
  wire                    refit_accept;
  wire [     AcfSetW-1:0] block_acf;
  wire [      CountW-1:0] block_count;
  wire [      PowerW-1:0] block_bg;
  wire                    block_seeded;
  wire                    start_shaped;

  // Finished fit waiting for its strobe
  reg                     hold_valid_reg;
  reg                     hold_armed_reg;
  reg  [         ChW-1:0] hold_channel_reg;
  reg  [    CoefSetW-1:0] hold_coef_reg;
  reg  [       GainW-1:0] hold_gain_reg;
  reg  [      LevelW-1:0] hold_level_reg;
  wire                    store_end;

  // Context RAM
  wire                    ram_en;
  wire                    ram_we;
  wire [       AddrW-1:0] ram_addr;
  reg  [       WordW-1:0] ram_wdata;
  wire [       WordW-1:0] ram_rdata;
  reg  [         ChW-1:0] ram_channel;
  reg  [    WordIdxW-1:0] ram_word;
  wire [ChW+WordIdxW-1:0] ram_addr_full;
  wire                    load_valid;
  wire [    WordIdxW-1:0] load_word;
  reg  [       WordW-1:0] load_data;
  wire [       WordW-1:0] write_data;
  wire [       LfsrW-1:0] lfsr_seed;

  // Datapath results
  wire [     SampleW-1:0] sout;
  wire                    gate;

  // Output registers
  reg                     sout_valid_reg;

  // Configuration copies
  reg  [    Channels-1:0] cfg_enable_reg;
  reg  [       DataW-1:0] cfg_gate_reg;
  reg  [       DataW-1:0] cfg_ramp_reg;
  reg  [    QualifyW-1:0] cfg_qualify_reg;
  reg  [     SmoothW-1:0] cfg_smooth_reg;
  reg  [     SmoothW-1:0] cfg_settle_smooth_reg;
  wire [     SmoothW-1:0] smooth_field;
  wire [     SmoothW-1:0] settle_smooth;
  reg  [       SeedW-1:0] cfg_seed_reg;
  wire [       SeedW-1:0] seed_field;
  wire [       SeedW-1:0] cfg_seed;

  // Step through a record
  // Calculation waits for the far-end flag, and the mix for the detector and
  // tone results, which can arrive in any order.
  assign stall = ((state_reg == StCalc) && (step_reg == {StepW{1'b0}}) && !far_got_reg) ||
      ((state_reg == StMix) && (step_reg == {StepW{1'b0}}) && !(dtd_got_reg && tone_got_reg));

  assign in_record = (state_reg == StLoad) || (state_reg == StCalc) || (state_reg == StMix);

  assign step_end = ((state_reg == StLoad) && (step_reg == LoadLast)) ||
      ((state_reg == StCalc) && (step_reg == CalcLast)) ||
      ((state_reg == StMix) && (step_reg == MixLast)) ||
      ((state_reg == StWrite) && (step_reg == WriteLast)) ||
      ((state_reg == StStore) && (step_reg == StoreLast));

  always @(*) begin
    state_next = state_reg;
    step_next  = step_reg + 1'b1;
    if (stall) begin
      step_next = step_reg;
    end else if (state_reg == StIdle) begin
      step_next = {StepW{1'b0}};
      if (rec_taken) begin
        state_next = StLoad;
      end else if (hold_valid_reg && hold_armed_reg) begin
        state_next = StStore;
      end
    end else if (step_end) begin
      step_next = {StepW{1'b0}};
      case (state_reg)
        StLoad:  state_next = StCalc;
        StCalc:  state_next = StMix;
        StMix:   state_next = StWrite;
        default: state_next = StIdle;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= StIdle;
      step_reg  <= {StepW{1'b0}};
    end else begin
      state_reg <= state_next;
      step_reg  <= step_next;
    end
  end

  // Latch the record
  always @(posedge clk) begin
    if (!rst_n) begin
      channel_reg   <= {ChW{1'b0}};
      subframe_reg  <= 1'b0;
      wideband_reg  <= 1'b0;
      sin_reg       <= {SampleW{1'b0}};
      e_reg         <= {SampleW{1'b0}};
      missing_reg   <= 1'b0;
      disable_reg   <= 1'b0;
      fresh_rec_reg <= 1'b0;
      fit_rec_reg   <= 1'b0;
    end else if (rec_taken) begin
      channel_reg   <= rec_channel;
      subframe_reg  <= rec_subframe;
      wideband_reg  <= rec_wideband;
      sin_reg       <= rec_sin;
      e_reg         <= rec_e;
      missing_reg   <= rec_missing;
      disable_reg   <= rec_disable;
      fresh_rec_reg <= fresh_reg[rec_channel] || chan_restart[rec_channel];
      fit_rec_reg   <= fit_reg[rec_channel] && !chan_restart[rec_channel];
    end
  end

  // Latch the other tail units' results
  // A result may arrive in the cycle of rec_taken, so that cycle loads the
  // pulse instead of clearing the flag.
  assign tone_channel = rec_taken ? rec_channel : channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      far_got_reg  <= 1'b0;
      far_reg      <= 1'b0;
      dtd_got_reg  <= 1'b0;
      dt_reg       <= 1'b0;
      erle_reg     <= {ErleW{1'b0}};
      tone_got_reg <= 1'b0;
      off_reg      <= 1'b0;
    end else begin
      if (rec_taken) begin
        far_got_reg <= norm_far_valid;
        far_reg     <= norm_far_active;
      end else if (in_record && norm_far_valid && !far_got_reg) begin
        far_got_reg <= 1'b1;
        far_reg     <= norm_far_active;
      end

      if (rec_taken) begin
        dtd_got_reg <= dtd_stat_valid;
        dt_reg      <= dtd_freeze[dtd_stat_channel];
        erle_reg    <= dtd_stat_erle;
      end else if (in_record && dtd_stat_valid && !dtd_got_reg) begin
        dtd_got_reg <= 1'b1;
        dt_reg      <= dtd_freeze[dtd_stat_channel];
        erle_reg    <= dtd_stat_erle;
      end

      if (rec_taken) begin
        tone_got_reg <= tone_done;
        off_reg      <= tone_nlp_off[tone_channel];
      end else if (in_record && tone_done && !tone_got_reg) begin
        tone_got_reg <= 1'b1;
        off_reg      <= tone_nlp_off[tone_channel];
      end
    end
  end

  // Track the frame phase and each channel's first record
  assign close_now = (phase_reg == {{(PhaseW - ChW) {1'b0}}, rec_channel}) && !first_reg[rec_channel];

  // The phase resets to the last value, so the first accepted strobe starts
  // frame zero.
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PhaseLast;
      first_reg <= {Channels{1'b0}};
    end else if (frame_accept) begin
      phase_reg <= (phase_reg == PhaseLast) ? {PhaseW{1'b0}} : phase_reg + 1'b1;
      first_reg <= {Channels{1'b0}};
    end else if (rec_taken) begin
      first_reg[rec_channel] <= 1'b1;
    end
  end

  // Keep the fresh and fit flags
  // A restart wins over the record that clears the fresh flag and over a fit
  // stored in the same cycle.
  always @(*) begin
    taken_mask  = {Channels{1'b0}};
    stored_mask = {Channels{1'b0}};
    if (rec_taken) begin
      taken_mask[rec_channel] = 1'b1;
    end
    if (store_end && hold_valid_reg) begin
      stored_mask[hold_channel_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= ChannelMask;
      fit_reg   <= {Channels{1'b0}};
    end else begin
      fresh_reg <= ((fresh_reg & ~taken_mask) | chan_restart) & ChannelMask;
      fit_reg   <= (fit_reg | stored_mask) & ~chan_restart & ChannelMask;
    end
  end

  // Keep the shaped flags
  // A refit that a restart discards leaves the flag as the restart set it.
  assign refit_keep = refit_done && !refit_drop_reg && !chan_restart[refit_channel_reg];

  always @(*) begin
    shaped_mask   = {Channels{1'b0}};
    unshaped_mask = {Channels{1'b0}};
    if (refit_keep) begin
      shaped_mask[refit_done_channel]   = refit_done_shaped;
      unshaped_mask[refit_done_channel] = !refit_done_shaped;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shaped_reg <= {Channels{1'b0}};
    end else begin
      shaped_reg <= ((shaped_reg & ~unshaped_mask) | shaped_mask) & ~chan_restart & ChannelMask;
    end
  end

  // Hand a closed block to the refit
  // A block that holds a settling sample starts the averages again.
  assign refit_start = (state_reg == StLoad) && (step_reg == LoadStart) && close_reg && !refit_busy;
  assign start_shaped = shaped_reg[refit_channel_reg] && !block_seeded;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_reg         <= 1'b0;
      refit_channel_reg <= {ChW{1'b0}};
      refit_drop_reg    <= 1'b0;
    end else begin
      if (rec_taken) begin
        close_reg <= close_now;
      end else if ((state_reg == StLoad) && (step_reg == LoadStart)) begin
        close_reg <= 1'b0;
      end

      if (rec_taken && close_now) begin
        refit_channel_reg <= rec_channel;
        refit_drop_reg    <= chan_restart[rec_channel];
      end else if (nlp_busy && chan_restart[refit_channel_reg]) begin
        refit_drop_reg <= 1'b1;
      end
    end
  end

  mh_nlp_refit #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_refit (
      .clk(clk),
      .rst_n(rst_n),
      .start(refit_start),
      .start_channel(refit_channel_reg),
      .start_acf(block_acf),
      .start_count(block_count),
      .start_bg(block_bg),
      .start_min_qualify(cfg_qualify_reg),
      .start_shaped(start_shaped),
      .busy(refit_busy),
      .done(refit_done),
      .done_channel(refit_done_channel),
      .done_ok(refit_done_ok),
      .done_coef(refit_done_coef),
      .done_gain(refit_done_gain),
      .done_level(refit_done_level),
      .done_shaped(refit_done_shaped),
      .lp_recip_req(lp_recip_req),
      .lp_recip_in(lp_recip_in),
      .lp_recip_ready(lp_recip_ready),
      .lp_recip_valid(lp_recip_valid),
      .lp_recip_mant(lp_recip_mant),
      .lp_recip_exp(lp_recip_exp)
  );

  // Hold a finished fit until the next strobe, then store it
  // The record path leaves the RAM to the store, and no record is taken until
  // the fit is in place, so the channel's first record after the strobe uses it.
  // A restart in T0+1 drops the hold after the store has been chosen, so the
  // store still writes the dropped fit. Its fit flag stays clear, so no record
  // loads those words.
  assign refit_accept = refit_keep && refit_done_ok;
  assign store_end = (state_reg == StStore) && (step_reg == StoreLast);

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_armed_reg <= 1'b0;
    end else if (refit_accept) begin
      hold_valid_reg <= 1'b1;
      hold_armed_reg <= 1'b0;
    end else if (store_end || (hold_valid_reg && chan_restart[hold_channel_reg])) begin
      hold_valid_reg <= 1'b0;
      hold_armed_reg <= 1'b0;
    end else if (frame_accept && hold_valid_reg) begin
      hold_armed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (refit_accept) begin
      hold_channel_reg <= refit_done_channel;
      hold_coef_reg    <= refit_done_coef;
      hold_gain_reg    <= refit_done_gain;
      hold_level_reg   <= refit_done_level;
    end
  end

  assign nlp_busy = in_record || (state_reg == StWrite) || refit_busy;
  assign nlp_idle = rst_n && (state_reg == StIdle) && !(hold_valid_reg && hold_armed_reg);

  // Address the context RAM
  always @(*) begin
    ram_channel = channel_reg;
    ram_word    = step_reg[WordIdxW-1:0];
    ram_wdata   = write_data;
    if (state_reg == StStore) begin
      ram_channel = hold_channel_reg;
      ram_word    = WordFitFirst + step_reg[WordIdxW-1:0];
      case (ram_word)
        WordFitFirst: ram_wdata = {{(WordW - CoefHalfW) {1'b0}}, hold_coef_reg[CoefHalfW-1:0]};
        WordCoefHigh:
        ram_wdata = {{(WordW - CoefHalfW) {1'b0}}, hold_coef_reg[CoefSetW-1:CoefHalfW]};
        WordGain: ram_wdata = {{(WordW - LevelW - GainW) {1'b0}}, hold_level_reg, hold_gain_reg};
        default: ram_wdata = write_data;
      endcase
    end
  end

  assign ram_addr_full = {ram_channel, ram_word};
  assign ram_addr = ram_addr_full[AddrW-1:0];
  assign ram_we = (state_reg == StWrite) || (state_reg == StStore);
  assign ram_en = ram_we || ((state_reg == StLoad) && (step_reg <= LoadReadLast) &&
      ((step_reg[WordIdxW-1:0] < WordFitFirst) ? !fresh_rec_reg : fit_rec_reg));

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

  // Register the configuration
  // The active configuration changes only at the end of T0 and no record is
  // taken before T0+2, so every record sees the copy settled. The copy gives
  // the configuration from mh_regs a whole cycle to the record datapath.
  assign seed_field = cfg_nlp_cng[SeedLsb+:SeedW];
  assign cfg_seed = (seed_field == {SeedW{1'b0}}) ? {{(SeedW - 1) {1'b0}}, 1'b1} : seed_field;

  // Clamp SMOOTH for the settling samples once per configuration, which keeps
  // the compare out of the barrel shift's path.
  assign smooth_field = cfg_nlp_background[SmoothLsb+:SmoothW];
  assign settle_smooth = (smooth_field > SettleSmoothMax) ? SettleSmoothMax : smooth_field;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_enable_reg        <= {Channels{1'b0}};
      cfg_gate_reg          <= `MH_RESET_NLP_GATE;
      cfg_ramp_reg          <= `MH_RESET_NLP_RAMP;
      cfg_qualify_reg       <= ResetBackground[QualifyLsb+:QualifyW];
      cfg_smooth_reg        <= ResetSmooth;
      cfg_settle_smooth_reg <= ResetSettleSmooth;
      cfg_seed_reg          <= ResetCng[SeedLsb+:SeedW];
    end else begin
      cfg_enable_reg        <= cfg_nlp_enable & ChannelMask;
      cfg_gate_reg          <= cfg_nlp_gate;
      cfg_ramp_reg          <= cfg_nlp_ramp;
      cfg_qualify_reg       <= cfg_nlp_background[QualifyLsb+:QualifyW];
      cfg_smooth_reg        <= smooth_field;
      cfg_settle_smooth_reg <= settle_smooth;
      cfg_seed_reg          <= cfg_seed;
    end
  end

  // Load context words, or the initial context of a fresh channel
  assign load_valid = (state_reg == StLoad) && (step_reg != {StepW{1'b0}});
  assign load_word  = step_reg[WordIdxW-1:0] - 1'b1;
  assign lfsr_seed  = {{(LfsrW - SeedW - ChW) {1'b0}}, channel_reg, cfg_seed_reg};

  always @(*) begin
    load_data = ram_rdata;
    if (load_word >= WordFitFirst) begin
      if (!fit_rec_reg) begin
        load_data = {WordW{1'b0}};
      end
    end else if (fresh_rec_reg) begin
      load_data = {WordW{1'b0}};
      if (load_word == WordLfsr) begin
        load_data[LfsrW-1:0] = lfsr_seed;
        load_data[LfsrW+:WeightW] = WeightOne;
      end
    end
  end

  // Record datapath
  mh_nlp_path #(
      .MAX_TAPS(MAX_TAPS)
  ) u_path (
      .clk(clk),
      .load_valid(load_valid),
      .load_word(load_word),
      .load_data(load_data),
      .close_clear(close_reg && (state_reg == StLoad) && (step_reg == LoadStart)),
      .write_word(step_reg[WordIdxW-1:0]),
      .write_data(write_data),
      .calc_valid((state_reg == StCalc) && !stall),
      .mix_valid((state_reg == StMix) && !stall),
      .step(step_reg),
      .rec_e(e_reg),
      .rec_d(sin_reg),
      .rec_missing(missing_reg),
      .rec_disable(disable_reg),
      .rec_wideband(wideband_reg),
      .rec_fresh(fresh_rec_reg),
      .rec_fit(fit_rec_reg),
      .far(far_reg),
      .double_talk(dt_reg),
      .erle(erle_reg),
      .nlp_off(off_reg),
      .nlp_enable(cfg_enable_reg[channel_reg]),
      .cfg_nlp_gate(cfg_gate_reg),
      .cfg_nlp_ramp(cfg_ramp_reg),
      .cfg_smooth(cfg_smooth_reg),
      .cfg_settle_smooth(cfg_settle_smooth_reg),
      .block_acf(block_acf),
      .block_count(block_count),
      .block_bg(block_bg),
      .block_seeded(block_seeded),
      .sout(sout),
      .gate(gate)
  );

  // Write Sout and the statistics
  always @(posedge clk) begin
    if (!rst_n) begin
      sout_valid_reg <= 1'b0;
    end else begin
      sout_valid_reg <= (state_reg == StMix) && (step_reg == MixLast);
    end
  end

  assign sout_wr_valid = sout_valid_reg;
  assign sout_wr_channel = channel_reg;
  assign sout_wr_subframe = subframe_reg;
  assign sout_wr_data = sout;
  assign nlp_stat_valid = sout_valid_reg;
  assign nlp_stat_channel = channel_reg;
  assign nlp_stat_state[`MH_NLP_STATE_GATE] = gate;
  assign nlp_stat_state[`MH_NLP_STATE_FIT] = fit_rec_reg;

endmodule
