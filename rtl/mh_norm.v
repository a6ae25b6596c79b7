// Energy, pass decisions and step scalars

`include "mh_defs.vh"

module mh_norm #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer MAX_TAPS = 1024
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [                31:0] chan_restart,
    input  wire [                31:0] chan_clear,
    input  wire [                31:0] cfg_freeze,
    input  wire [                31:0] cfg_bypass,
    input  wire [        `MH_MU_W-1:0] cfg_mu,
    input  wire [        `MH_KA_W-1:0] cfg_ka,
    input  wire [                31:0] cfg_delta,
    input  wire [                31:0] cfg_eps,
    input  wire [                31:0] cfg_far_floor,
    input  wire [                31:0] cfg_epc_boost,
    input  wire [                31:0] cfg_fine_step,
    input  wire                        job_valid,
    input  wire [        `MH_CH_W-1:0] job_channel,
    output wire [    `MH_STEP_A_W-1:0] step_a,
    output wire [    `MH_STEP_B_W-1:0] step_b,
    output wire [     `MH_SHIFT_W-1:0] step_shift,
    output wire [      `MH_MODE_W-1:0] step_mode,
    output wire                        step_disable,
    output wire                        step_done,
    output wire [        `MH_CH_W-1:0] step_done_channel,
    input  wire                        rec_valid,
    output wire                        rec_ready,
    input  wire [        `MH_CH_W-1:0] rec_channel,
    input  wire                        rec_wideband,
    input  wire [    `MH_SAMPLE_W-1:0] rec_rin,
    input  wire [    `MH_SAMPLE_W-1:0] rec_oldest,
    input  wire [    `MH_SAMPLE_W-1:0] rec_e,
    input  wire [        `MH_L1_W-1:0] rec_l1,
    input  wire [  `MH_WEIGHTED_W-1:0] rec_weighted,
    input  wire                        rec_missing,
    input  wire [      `MH_MODE_W-1:0] rec_mode,
    input  wire                        rec_disable,
    input  wire                        dtd_idle,
    input  wire                        tone_idle,
    input  wire                        nlp_idle,
    input  wire                        dtd_done,
    input  wire                        tone_done,
    input  wire [                31:0] dtd_freeze,
    input  wire [                31:0] dtd_boost,
    input  wire [                31:0] dtd_fine,
    input  wire                        dtd_clear_valid,
    input  wire [        `MH_CH_W-1:0] dtd_clear_channel,
    input  wire [                31:0] tone_disable,
    output wire                        norm_far_valid,
    output wire                        norm_far_active,
    input  wire                        lp_recip_req,
    input  wire [  `MH_RECIP_IN_W-1:0] lp_recip_in,
    output wire                        lp_recip_ready,
    output wire                        lp_recip_valid,
    output wire [`MH_RECIP_MANT_W-1:0] lp_recip_mant,
    output wire [ `MH_RECIP_EXP_W-1:0] lp_recip_exp,
    output wire                        stat_valid,
    output wire [        `MH_CH_W-1:0] stat_channel,
    output wire [                31:0] stat_power,
    output wire [                31:0] stat_l1,
    output wire [     `MH_STATE_W-1:0] stat_state
);

  localparam integer Channels = `MH_MAX_CHANNELS;
  localparam integer ChW = `MH_CH_W;
  localparam integer EnergyW = `MH_ENERGY_W;
  localparam integer AW = `MH_STEP_A_W;
  localparam integer BW = `MH_STEP_B_W;
  localparam integer ShiftW = `MH_SHIFT_W;
  localparam integer ModeW = `MH_MODE_W;
  localparam integer StateW = `MH_STATE_W;
  localparam integer RecipW = `MH_RECIP_IN_W;
  localparam integer MantW = `MH_RECIP_MANT_W;
  localparam integer ExpW = `MH_RECIP_EXP_W;
  localparam integer StatW = 32;
  localparam integer MuW = `MH_MU_W;
  localparam [Channels-1:0] ChannelMask = {Channels{1'b1}} >> (Channels - NUM_CHANNELS);
  localparam [ChW:0] ChannelLimit = NUM_CHANNELS[ChW:0];
  localparam [ShiftW-1:0] ShiftRestart = {ShiftW{1'b1}};
  localparam TagStep = 1'b0;
  localparam TagLow = 1'b1;

  integer                        channel;

  // Channel state
  reg     [Channels*EnergyW-1:0] energy_reg;
  reg     [     Channels*AW-1:0] scalar_a_reg;
  reg     [     Channels*BW-1:0] scalar_b_reg;
  reg     [ Channels*ShiftW-1:0] scalar_shift_reg;
  reg     [        Channels-1:0] adapt_reg;
  reg     [        Channels-1:0] clear_pending_reg;
  reg     [        Channels-1:0] clear_pending_next;
  reg     [        Channels-1:0] clear_taken;
  reg     [        Channels-1:0] clear_diverge;

  // Pass decision
  reg     [              AW-1:0] step_a_reg;
  reg     [              BW-1:0] step_b_reg;
  reg     [          ShiftW-1:0] step_shift_reg;
  reg     [           ModeW-1:0] step_mode_reg;
  reg                            step_disable_reg;
  reg     [           ModeW-1:0] mode_next;
  wire                           job_disable;
  wire                           job_hold;
  wire                           job_pending;

  // Record in progress
  wire                           take;
  reg     [             ChW-1:0] channel_reg;
  reg                            missing_reg;
  reg     [           ModeW-1:0] mode_reg;
  reg                            disable_reg;
  reg     [           StatW-1:0] l1_quarter_reg;
  reg                            restart_seen_reg;
  wire                           write_back;
  wire                           write_channel;
  wire                           restart_any;
  wire    [             MuW-1:0] mu_epc;
  wire    [             MuW-1:0] mu_fine;
  reg     [             MuW-1:0] mu_eff;

  // Completion of every tail unit
  reg                            record_busy_reg;
  reg                            finish_seen_reg;
  reg                            dtd_seen_reg;
  reg                            tone_seen_reg;
  wire                           complete;

  // Step sequencer
  wire                           step_busy;
  wire                           step_recip_req;
  wire    [          RecipW-1:0] step_recip_in;
  wire                           step_recip_valid;
  wire                           step_finish;
  wire    [         EnergyW-1:0] step_energy;
  wire                           step_far_valid;
  wire                           step_far_active;
  wire    [           StatW-1:0] step_power;
  wire    [              AW-1:0] step_scalar_a;
  wire    [              BW-1:0] step_scalar_b;
  wire    [          ShiftW-1:0] step_scalar_shift;

  // Shared reciprocal
  wire                           recip_in_valid;
  wire                           recip_in_tag;
  wire    [          RecipW-1:0] recip_in_data;
  wire                           recip_out_valid;
  wire                           recip_out_tag;
  wire    [           MantW-1:0] recip_out_mant;
  wire    [            ExpW-1:0] recip_out_exp;

  // Completion and statistics
  reg                            step_done_reg;
  reg     [             ChW-1:0] step_done_channel_reg;
  reg                            stat_valid_reg;
  reg     [             ChW-1:0] stat_channel_reg;
  reg     [           StatW-1:0] stat_power_reg;
  reg     [           StatW-1:0] stat_l1_reg;
  reg     [          StateW-1:0] stat_state_reg;
  reg     [          StateW-1:0] state_next;

  // Decide the pass mode
  // Disable and freeze both hold the coefficients, so the order of precedence
  // reduces to hold ahead of clear.
  assign job_disable = cfg_bypass[job_channel] || tone_disable[job_channel];
  assign job_hold = job_disable || cfg_freeze[job_channel] || dtd_freeze[job_channel] ||
      !adapt_reg[job_channel];
  assign job_pending = clear_pending_reg[job_channel];

  always @(*) begin
    if (job_hold) begin
      mode_next = job_pending ? `MH_MODE_HOLD_ZERO : `MH_MODE_HOLD;
    end else begin
      mode_next = job_pending ? `MH_MODE_CLEAR : `MH_MODE_ADAPT;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_a_reg       <= {AW{1'b0}};
      step_b_reg       <= {BW{1'b0}};
      step_shift_reg   <= {ShiftW{1'b0}};
      step_mode_reg    <= `MH_MODE_ADAPT;
      step_disable_reg <= 1'b0;
    end else if (job_valid) begin
      step_a_reg       <= scalar_a_reg[job_channel*AW+:AW];
      step_b_reg       <= scalar_b_reg[job_channel*BW+:BW];
      step_shift_reg   <= scalar_shift_reg[job_channel*ShiftW+:ShiftW];
      step_mode_reg    <= mode_next;
      step_disable_reg <= job_disable;
    end
  end

  // Track clear requests
  // A request in the same cycle as the clearing answer wins, so a second
  // clear follows at the next adapting pass.
  always @(*) begin
    clear_taken = {Channels{1'b0}};
    if (job_valid && (mode_next == `MH_MODE_CLEAR)) begin
      clear_taken[job_channel] = 1'b1;
    end
    clear_diverge = {Channels{1'b0}};
    if (dtd_clear_valid) begin
      clear_diverge[dtd_clear_channel] = 1'b1;
    end
    clear_pending_next = (clear_pending_reg & ~clear_taken) |
        ((chan_restart | chan_clear | clear_diverge) & ChannelMask);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_pending_reg <= ChannelMask;
    end else begin
      clear_pending_reg <= clear_pending_next;
    end
  end

  // Take a record when every tail unit is idle
  assign rec_ready = rst_n && !record_busy_reg && dtd_idle && tone_idle && nlp_idle;
  assign take = rec_valid && rec_ready;

  // Wait for the scalars and for the detectors' flags
  assign complete = record_busy_reg && (step_finish || finish_seen_reg) &&
      (dtd_done || dtd_seen_reg) && (tone_done || tone_seen_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      record_busy_reg <= 1'b0;
      finish_seen_reg <= 1'b0;
      dtd_seen_reg    <= 1'b0;
      tone_seen_reg   <= 1'b0;
    end else if (take) begin
      record_busy_reg <= 1'b1;
      finish_seen_reg <= 1'b0;
      dtd_seen_reg    <= 1'b0;
      tone_seen_reg   <= 1'b0;
    end else if (complete) begin
      record_busy_reg <= 1'b0;
    end else if (record_busy_reg) begin
      finish_seen_reg <= finish_seen_reg || step_finish;
      dtd_seen_reg    <= dtd_seen_reg || dtd_done;
      tone_seen_reg   <= tone_seen_reg || tone_done;
    end
  end

  // Raise or lower the step by the detector's flags
  // The raised step wins when both flags are set.
  assign mu_epc  = cfg_epc_boost[`MH_EPC_BOOST_MU_EPC_LSB+:MuW];
  assign mu_fine = cfg_fine_step[`MH_FINE_STEP_MU_FINE_LSB+:MuW];

  always @(*) begin
    if (dtd_boost[rec_channel]) begin
      mu_eff = (mu_epc > cfg_mu) ? mu_epc : cfg_mu;
    end else if (dtd_fine[rec_channel]) begin
      mu_eff = (mu_fine < cfg_mu) ? mu_fine : cfg_mu;
    end else begin
      mu_eff = cfg_mu;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      channel_reg    <= rec_channel;
      missing_reg    <= rec_missing;
      mode_reg       <= rec_mode;
      disable_reg    <= rec_disable;
      l1_quarter_reg <= rec_l1[`MH_L1_W-1:2];
    end
  end

  // Drop the result of a channel restarted while its record is in progress,
  // because the restart has already emptied its history.
  always @(posedge clk) begin
    if (!rst_n) begin
      restart_seen_reg <= 1'b0;
    end else if (take) begin
      restart_seen_reg <= chan_restart[rec_channel];
      // A strobe is accepted only after the last step_done of the frame, and
      // the restart pulse follows the accept by one cycle, so the step unit is
      // never busy when a restart arrives.
      // verilator coverage_off
    end else if (step_busy && chan_restart[channel_reg]) begin
      restart_seen_reg <= 1'b1;
      // verilator coverage_on
    end
  end

  assign write_back = step_finish && !restart_seen_reg;

  // Compute the step scalars
  mh_norm_step #(
      .MAX_TAPS(MAX_TAPS)
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .start(take),
      .rec_wideband(rec_wideband),
      .rec_rin(rec_rin),
      .rec_oldest(rec_oldest),
      .rec_e(rec_e),
      .rec_l1(rec_l1),
      .rec_weighted(rec_weighted),
      .energy_old(energy_reg[rec_channel*EnergyW+:EnergyW]),
      .cfg_mu(mu_eff),
      .cfg_ka(cfg_ka),
      .cfg_delta(cfg_delta),
      .cfg_eps(cfg_eps),
      .cfg_far_floor(cfg_far_floor),
      .busy(step_busy),
      .recip_req(step_recip_req),
      .recip_in(step_recip_in),
      .recip_valid(step_recip_valid),
      .recip_mant(recip_out_mant),
      .recip_exp(recip_out_exp),
      .done(step_finish),
      .energy_new(step_energy),
      .far_valid(step_far_valid),
      .far_active(step_far_active),
      .power(step_power),
      .scalar_a(step_scalar_a),
      .scalar_b(step_scalar_b),
      .scalar_shift(step_scalar_shift)
  );

  // Update the channel state
  // A restart of one channel and the write-back of another can meet in one
  // cycle. The restart loop comes last, so that it wins for its own channel.
  assign write_channel = write_back && ({1'b0, channel_reg} < ChannelLimit);
  assign restart_any   = |(chan_restart & ChannelMask);

  always @(posedge clk) begin
    if (!rst_n) begin
      energy_reg       <= {(Channels * EnergyW) {1'b0}};
      scalar_a_reg     <= {(Channels * AW) {1'b0}};
      scalar_b_reg     <= {(Channels * BW) {1'b0}};
      scalar_shift_reg <= {Channels{ShiftRestart}};
      adapt_reg        <= {Channels{1'b0}};
    end else begin
      if (write_channel) begin
        energy_reg[channel_reg*EnergyW+:EnergyW]     <= step_energy;
        scalar_a_reg[channel_reg*AW+:AW]             <= step_scalar_a;
        scalar_b_reg[channel_reg*BW+:BW]             <= step_scalar_b;
        scalar_shift_reg[channel_reg*ShiftW+:ShiftW] <= step_scalar_shift;
        adapt_reg[channel_reg]                       <= step_far_active && !missing_reg;
      end
      if (restart_any) begin
        for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
          if (chan_restart[channel]) begin
            energy_reg[channel*EnergyW+:EnergyW]     <= {EnergyW{1'b0}};
            scalar_a_reg[channel*AW+:AW]             <= {AW{1'b0}};
            scalar_b_reg[channel*BW+:BW]             <= {BW{1'b0}};
            scalar_shift_reg[channel*ShiftW+:ShiftW] <= ShiftRestart;
            adapt_reg[channel]                       <= 1'b0;
          end
        end
      end
    end
  end

  // Share the reciprocal
  assign lp_recip_ready = rst_n && !step_recip_req;
  assign recip_in_valid = step_recip_req || (lp_recip_req && lp_recip_ready);
  assign recip_in_tag   = step_recip_req ? TagStep : TagLow;
  assign recip_in_data  = step_recip_req ? step_recip_in : lp_recip_in;

  mh_recip #(
      .TAG_W(1)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(recip_in_valid),
      .in_tag(recip_in_tag),
      .in_data(recip_in_data),
      .out_valid(recip_out_valid),
      .out_tag(recip_out_tag),
      .out_mant(recip_out_mant),
      .out_exp(recip_out_exp)
  );

  assign step_recip_valid = recip_out_valid && (recip_out_tag == TagStep);
  assign lp_recip_valid = recip_out_valid && (recip_out_tag == TagLow);
  assign lp_recip_mant = recip_out_mant;
  assign lp_recip_exp = recip_out_exp;

  // Report completion and statistics
  always @(*) begin
    state_next = {StateW{1'b0}};
    state_next[`MH_STATE_CLEAR_PENDING] = clear_pending_next[channel_reg];
    state_next[`MH_STATE_FAR_ACTIVE] = step_far_active;
    state_next[`MH_STATE_MISSING] = missing_reg;
    state_next[`MH_STATE_MODE_LSB+:ModeW] = mode_reg;
    state_next[`MH_STATE_DISABLED] = disable_reg;
    state_next[`MH_STATE_DOUBLE_TALK] = dtd_freeze[channel_reg];
    state_next[`MH_STATE_EPC] = dtd_boost[channel_reg];
    state_next[`MH_STATE_NORM_FINE] = dtd_fine[channel_reg];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_done_reg  <= 1'b0;
      stat_valid_reg <= 1'b0;
    end else begin
      step_done_reg  <= complete;
      stat_valid_reg <= complete;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_done_channel_reg <= {ChW{1'b0}};
      stat_channel_reg      <= {ChW{1'b0}};
      stat_power_reg        <= {StatW{1'b0}};
      stat_l1_reg           <= {StatW{1'b0}};
      stat_state_reg        <= {StateW{1'b0}};
    end else if (complete) begin
      step_done_channel_reg <= channel_reg;
      stat_channel_reg <= channel_reg;
      stat_power_reg <= step_power;
      stat_l1_reg <= l1_quarter_reg;
      stat_state_reg <= state_next;
    end
  end

  assign norm_far_valid = step_far_valid;
  assign norm_far_active = step_far_active;
  assign step_a = step_a_reg;
  assign step_b = step_b_reg;
  assign step_shift = step_shift_reg;
  assign step_mode = step_mode_reg;
  assign step_disable = step_disable_reg;
  assign step_done = step_done_reg;
  assign step_done_channel = step_done_channel_reg;
  assign stat_valid = stat_valid_reg;
  assign stat_channel = stat_channel_reg;
  assign stat_power = stat_power_reg;
  assign stat_l1 = stat_l1_reg;
  assign stat_state = stat_state_reg;

endmodule
