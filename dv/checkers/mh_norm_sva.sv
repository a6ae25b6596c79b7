// Normalization unit checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_norm_sva #(
    parameter integer NUM_CHANNELS = 32
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [          31:0] chan_restart,
    input wire [          31:0] chan_clear,
    input wire [          31:0] cfg_freeze,
    input wire [          31:0] cfg_bypass,
    input wire                  job_valid,
    input wire [  `MH_CH_W-1:0] job_channel,
    input wire [`MH_MODE_W-1:0] step_mode,
    input wire                  step_disable,
    input wire                  step_done,
    input wire [  `MH_CH_W-1:0] step_done_channel,
    input wire                  rec_valid,
    input wire                  rec_ready,
    input wire [  `MH_CH_W-1:0] rec_channel,
    input wire                  lp_recip_req,
    input wire                  lp_recip_ready,
    input wire                  lp_recip_valid,
    input wire                  stat_valid,
    input wire [  `MH_CH_W-1:0] stat_channel,
    input wire [          31:0] stat_power,
    input wire [          31:0] adapt,
    input wire                  step_recip_req,
    input wire                  dtd_idle,
    input wire                  tone_idle,
    input wire                  nlp_idle,
    input wire                  dtd_done,
    input wire                  tone_done,
    input wire [          31:0] dtd_freeze,
    input wire                  dtd_clear_valid,
    input wire [  `MH_CH_W-1:0] dtd_clear_channel,
    input wire [          31:0] tone_disable,
    input wire                  norm_far_valid
);

  localparam integer Channels = `MH_MAX_CHANNELS;
  localparam integer RecipLatency = 12;
  localparam integer AgeW = 8;
  localparam [AgeW-1:0] DoneLimit = 128;
  localparam [AgeW-1:0] IdleLimit = 200;
  localparam [AgeW-1:0] FarLimit = 16;
  localparam [AgeW-1:0] AgeMax = {AgeW{1'b1}};
  localparam [31:0] PowerMax = 32'h4000_0000;
  localparam [Channels-1:0] ChannelMask = {Channels{1'b1}} >> (Channels - NUM_CHANNELS);
  localparam [`MH_CH_W:0] ChannelCount = NUM_CHANNELS[`MH_CH_W:0];

  // Clear-pending flags modelled outside the unit
  reg  [  Channels-1:0] pending_model;
  reg  [  Channels-1:0] pending_cleared;
  reg  [  Channels-1:0] pending_diverge;
  wire                  look_hold;
  wire                  look_pending;

  // Lookup of the previous cycle
  reg                   looked_up;
  reg                   looked_hold;
  reg                   looked_pending;
  reg                   looked_bypass;
  reg  [`MH_MODE_W-1:0] looked_mode;

  // Record in progress
  wire                  take;
  reg                   waiting_done;
  reg                   waiting_idle;
  reg  [      AgeW-1:0] done_age;
  reg  [      AgeW-1:0] idle_age;
  reg  [  `MH_CH_W-1:0] taken_channel;
  reg                   dtd_seen;
  reg                   tone_seen;
  reg                   far_seen;

  // Low-priority reciprocal requests in flight
  wire                  lp_take;
  reg  [RecipLatency:1] lp_taken_pipe;

  // Predict each lookup
  assign look_hold = cfg_freeze[job_channel] || cfg_bypass[job_channel] || !adapt[job_channel] ||
      dtd_freeze[job_channel] || tone_disable[job_channel];
  assign look_pending = pending_model[job_channel];

  always @(*) begin
    pending_cleared = {Channels{1'b0}};
    if (job_valid && !look_hold && look_pending) begin
      pending_cleared[job_channel] = 1'b1;
    end
    pending_diverge = {Channels{1'b0}};
    if (dtd_clear_valid) begin
      pending_diverge[dtd_clear_channel] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_model <= ChannelMask;
    end else begin
      pending_model <= (pending_model & ~pending_cleared) |
          ((chan_restart | chan_clear | pending_diverge) & ChannelMask);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      looked_up      <= 1'b0;
      looked_hold    <= 1'b0;
      looked_pending <= 1'b0;
      looked_bypass  <= 1'b0;
    end else begin
      looked_up      <= job_valid;
      looked_hold    <= look_hold;
      looked_pending <= look_pending;
      looked_bypass  <= cfg_bypass[job_channel] || tone_disable[job_channel];
    end
  end

  always @(*) begin
    if (looked_hold) begin
      looked_mode = looked_pending ? `MH_MODE_HOLD_ZERO : `MH_MODE_HOLD;
    end else begin
      looked_mode = looked_pending ? `MH_MODE_CLEAR : `MH_MODE_ADAPT;
    end
  end

  // Age the record in progress
  assign take = rec_valid && rec_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_done  <= 1'b0;
      waiting_idle  <= 1'b0;
      done_age      <= {AgeW{1'b0}};
      idle_age      <= {AgeW{1'b0}};
      taken_channel <= {`MH_CH_W{1'b0}};
    end else if (take) begin
      waiting_done  <= 1'b1;
      waiting_idle  <= 1'b1;
      done_age      <= 1;
      idle_age      <= 1;
      taken_channel <= rec_channel;
    end else begin
      if (step_done) begin
        waiting_done <= 1'b0;
      end else if (waiting_done && (done_age != AgeMax)) begin
        done_age <= done_age + 1'b1;
      end
      if (rec_ready) begin
        waiting_idle <= 1'b0;
      end else if (waiting_idle && (idle_age != AgeMax)) begin
        idle_age <= idle_age + 1'b1;
      end
    end
  end

  // Track the other tail units on the record in progress
  always @(posedge clk) begin
    if (!rst_n) begin
      dtd_seen  <= 1'b0;
      tone_seen <= 1'b0;
      far_seen  <= 1'b0;
    end else if (take) begin
      dtd_seen  <= 1'b0;
      tone_seen <= 1'b0;
      far_seen  <= 1'b0;
    end else begin
      dtd_seen  <= dtd_seen || (waiting_done && dtd_done);
      tone_seen <= tone_seen || (waiting_done && tone_done);
      far_seen  <= far_seen || (waiting_done && norm_far_valid);
    end
  end

  // Track low-priority requests
  assign lp_take = lp_recip_req && lp_recip_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      lp_taken_pipe <= {RecipLatency{1'b0}};
    end else begin
      lp_taken_pipe <= {lp_taken_pipe[RecipLatency-1:1], lp_take};
    end
  end

  // Record handshake
  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (!waiting_done || step_done));

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) (waiting_done && !step_done) |-> !rec_ready);

  a_ready_all_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rec_ready |-> (dtd_idle && tone_idle && nlp_idle));

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_valid && !rec_ready) |=> (rec_valid && $stable(
      rec_channel
  )));

  a_record_channel :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> ({1'b0, rec_channel} < ChannelCount));

  // Step scalars in time
  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_done |-> (done_age <= DoneLimit));

  a_done_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_done |-> (waiting_done && (step_done_channel == taken_channel)));

  a_done_after_detectors :
  assert property (@(posedge clk) disable iff (!rst_n) step_done |-> (dtd_seen && tone_seen));

  a_far_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (waiting_done && !far_seen) |-> (done_age <= FarLimit));

  a_far_once :
  assert property (@(posedge clk) disable iff (!rst_n) norm_far_valid |-> (waiting_done && !far_seen));

  a_idle_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_idle |-> (idle_age <= IdleLimit));

  // Statistics with every record
  a_stat_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid == step_done);

  a_stat_channel :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> (stat_channel == step_done_channel));

  // The energy of L samples never exceeds L * 2^30, so a larger power means
  // the energy wrapped.
  a_power_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> (stat_power <= PowerMax));

  // Pass decisions
  a_job_channel :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> ({1'b0, job_channel} < ChannelCount));

  a_job_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_valid && waiting_done && !step_done) |-> (job_channel != taken_channel));

  a_clear_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (looked_up && (step_mode == `MH_MODE_CLEAR)) |-> (looked_pending && !looked_hold));

  a_mode :
  assert property (@(posedge clk) disable iff (!rst_n) looked_up |-> (step_mode == looked_mode));

  a_disable :
  assert property (@(posedge clk) disable iff (!rst_n) looked_up |-> (step_disable == looked_bypass));

  // Shared reciprocal
  a_step_priority :
  assert property (@(posedge clk) disable iff (!rst_n) step_recip_req |-> !lp_recip_ready);

  a_lp_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) lp_recip_valid == lp_taken_pipe[RecipLatency]);

  // Nothing is accepted in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> (!rec_ready && !lp_recip_ready));

endmodule

bind mh_norm mh_norm_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_norm_sva (
    .clk(clk),
    .rst_n(rst_n),
    .chan_restart(chan_restart),
    .chan_clear(chan_clear),
    .cfg_freeze(cfg_freeze),
    .cfg_bypass(cfg_bypass),
    .job_valid(job_valid),
    .job_channel(job_channel),
    .step_mode(step_mode),
    .step_disable(step_disable),
    .step_done(step_done),
    .step_done_channel(step_done_channel),
    .rec_valid(rec_valid),
    .rec_ready(rec_ready),
    .rec_channel(rec_channel),
    .lp_recip_req(lp_recip_req),
    .lp_recip_ready(lp_recip_ready),
    .lp_recip_valid(lp_recip_valid),
    .stat_valid(stat_valid),
    .stat_channel(stat_channel),
    .stat_power(stat_power),
    .adapt(adapt_reg),
    .step_recip_req(step_recip_req),
    .dtd_idle(dtd_idle),
    .tone_idle(tone_idle),
    .nlp_idle(nlp_idle),
    .dtd_done(dtd_done),
    .tone_done(tone_done),
    .dtd_freeze(dtd_freeze),
    .dtd_clear_valid(dtd_clear_valid),
    .dtd_clear_channel(dtd_clear_channel),
    .tone_disable(tone_disable),
    .norm_far_valid(norm_far_valid)
);
