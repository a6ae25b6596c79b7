// Refit engine checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_nlp_refit_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      start,
    input wire [      `MH_CH_W-1:0] start_channel,
    input wire [             279:0] start_acf,
    input wire [               7:0] start_count,
    input wire [              42:0] start_bg,
    input wire [              15:0] start_min_qualify,
    input wire                      start_shaped,
    input wire                      busy,
    input wire                      done,
    input wire [      `MH_CH_W-1:0] done_channel,
    input wire                      done_ok,
    input wire [             125:0] done_coef,
    input wire [              23:0] done_gain,
    input wire [              31:0] done_level,
    input wire                      done_shaped,
    input wire                      lp_recip_req,
    input wire [`MH_RECIP_IN_W-1:0] lp_recip_in,
    input wire                      lp_recip_ready,
    input wire                      lp_recip_valid,
    input wire                      average_en,
    input wire                      average_we,
    input wire [      `MH_CH_W+2:0] average_addr,
    input wire [              42:0] average_wdata
);

  localparam integer Lags = 7;
  localparam integer AcfW = 40;
  localparam integer RecipLatency = 12;
  localparam integer AgeW = 11;
  localparam [AgeW-1:0] DoneCycles = 238;
  localparam [AgeW-1:0] SkipCycles = 2;
  localparam [AgeW-1:0] AgeMax = {AgeW{1'b1}};
  localparam integer AverageWords = 1 << (`MH_CH_W + 3);
  localparam [2:0] LevelWord = 3'd7;
  localparam integer LevelShift = 11;

  // Refit in progress
  reg  [        AgeW-1:0] age;
  reg  [    `MH_CH_W-1:0] started_channel;
  reg                     started_shaped;
  reg                     started_thin;
  reg                     started_level;
  reg  [        AgeW-1:0] waited;
  reg                     acf_bounded;

  // Reciprocal requests in flight
  wire                    take;
  reg                     outstanding;
  reg  [  RecipLatency:1] taken_pipe;

  // Words of the average RAM written since reset
  reg  [AverageWords-1:0] average_written;

  // Smoothed level B of each channel as written, and Bf expected at done
  reg  [            42:0] stored_level    [0:31];
  reg  [            31:0] expected_level;

  // Every lag of an autocorrelation is bounded by R[0]
  always @(*) begin
    longint first;
    longint lagged;
    first = $signed(start_acf[AcfW-1:0]);
    acf_bounded = (first >= 0);
    for (int lag = 1; lag < Lags; lag++) begin
      lagged = $signed(start_acf[lag*AcfW+:AcfW]);
      if ((lagged > first) || (-lagged > first)) begin
        acf_bounded = 1'b0;
      end
    end
  end

  // Age the refit from its start, and count the cycles its requests wait
  always @(posedge clk) begin
    if (!rst_n) begin
      age <= {AgeW{1'b0}};
      waited <= {AgeW{1'b0}};
      started_channel <= {`MH_CH_W{1'b0}};
      started_shaped <= 1'b0;
      started_thin <= 1'b0;
      started_level <= 1'b0;
    end else if (start) begin
      age <= 1;
      waited <= {AgeW{1'b0}};
      started_channel <= start_channel;
      started_shaped <= start_shaped;
      started_thin <= (start_count == 8'd0) || ({8'd0, start_count} < start_min_qualify);
      started_level <= !start_acf[AcfW-1] && (start_acf[AcfW-1:0] != {AcfW{1'b0}});
    end else if (busy) begin
      if (age != AgeMax) begin
        age <= age + 1'b1;
      end
      if (lp_recip_req && !lp_recip_ready && (waited != AgeMax)) begin
        waited <= waited + 1'b1;
      end
    end
  end

  // Fold the block's level into B as the refit must, from the last B written
  always @(posedge clk) begin
    longint old_level;
    longint new_level;
    if (start) begin
      old_level = {21'd0, stored_level[start_channel]};
      new_level = {21'd0, start_bg};
      if (start_shaped) begin
        new_level = old_level + ((new_level - old_level) >>> 2);
      end
      expected_level <= new_level[LevelShift+:32];
    end
  end

  // Track the request in flight
  assign take = lp_recip_req && lp_recip_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      taken_pipe  <= {RecipLatency{1'b0}};
    end else begin
      taken_pipe <= {taken_pipe[RecipLatency-1:1], take};
      if (take) begin
        outstanding <= 1'b1;
      end else if (lp_recip_valid) begin
        outstanding <= 1'b0;
      end
    end
  end

  // Track written words of the average RAM
  always @(posedge clk) begin
    if (!rst_n) begin
      average_written <= {AverageWords{1'b0}};
    end else if (average_en && average_we) begin
      average_written[average_addr] <= 1'b1;
    end
  end

  // Keep the last B written per channel
  always @(posedge clk) begin
    if (average_en && average_we && (average_addr[2:0] == LevelWord)) begin
      stored_level[average_addr[`MH_CH_W+2:3]] <= average_wdata;
    end
  end

  // The average and level of a channel are read only after they are written
  a_average_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (average_en && !average_we) |-> average_written[average_addr]);

  // Start and done
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy);

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) (busy && !done) |=> busy);

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy ##1 !busy);

  // The derived count holds under any ready pattern, one more cycle for each
  // cycle in which a request waited
  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> (age <= DoneCycles + waited));

  a_skip_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) (busy && started_thin) |-> (age <= SkipCycles));

  // A thin block changes nothing, and any other block leaves an average
  a_skip_not_ok :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (done_ok == !started_thin));

  a_shaped_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (done_shaped == (started_shaped || (!started_thin && started_level))));

  a_done_channel :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (done_channel == started_channel));

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) (done && done_ok) |-> !$isunknown(
      {done_coef, done_gain, done_level}
  ));

  // Bf is B >> 11 after the fold
  a_done_level :
  assert property (@(posedge clk) disable iff (!rst_n) (done && done_ok) |-> (done_level == expected_level));

  // The processor hands over sums of lag products, which Cauchy-Schwarz bounds
  // by R[0]. The datapath widths rely on it.
  a_start_acf_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> acf_bounded);

  // Reciprocal port
  // A request is raised only while no earlier one awaits its result, so at
  // most one is outstanding, and it is held with its input until taken.
  a_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) lp_recip_req |-> busy);

  a_req_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) lp_recip_req |-> !outstanding);

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lp_recip_req && !lp_recip_ready) |=> (lp_recip_req && $stable(
      lp_recip_in
  )));

  a_valid_matched :
  assert property (@(posedge clk) disable iff (!rst_n) lp_recip_valid |-> (outstanding && taken_pipe[RecipLatency]));

  a_idle_nothing_due :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> (!outstanding && !lp_recip_req));

  // Reset leaves the engine idle
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> (!busy && !done && !lp_recip_req));

endmodule

bind mh_nlp_refit mh_nlp_refit_sva u_refit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .start_channel(start_channel),
    .start_acf(start_acf),
    .start_count(start_count),
    .start_bg(start_bg),
    .start_min_qualify(start_min_qualify),
    .start_shaped(start_shaped),
    .busy(busy),
    .done(done),
    .done_channel(done_channel),
    .done_ok(done_ok),
    .done_coef(done_coef),
    .done_gain(done_gain),
    .done_level(done_level),
    .done_shaped(done_shaped),
    .lp_recip_req(lp_recip_req),
    .lp_recip_in(lp_recip_in),
    .lp_recip_ready(lp_recip_ready),
    .lp_recip_valid(lp_recip_valid),
    .average_en(u_shape.u_average.en),
    .average_we(u_shape.u_average.we),
    .average_addr(u_shape.addr_full),
    .average_wdata(u_shape.u_average.wdata)
);
