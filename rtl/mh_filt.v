// Single-pass IPNLMS datapath

`include "mh_defs.vh"

module mh_filt #(
    parameter integer MAX_TAPS = 1024
) (
    input wire clk,
    input wire rst_n,

    // Job bus
    input wire                    job_valid,
    input wire [    `MH_CH_W-1:0] job_channel,
    input wire                    job_subframe,
    input wire                    job_wideband,
    input wire [`MH_SAMPLE_W-1:0] job_rin,
    input wire [`MH_SAMPLE_W-1:0] job_sin,
    input wire                    job_missing,

    // Step scalars
    input wire [`MH_STEP_A_W-1:0] step_a,
    input wire [`MH_STEP_B_W-1:0] step_b,
    input wire [ `MH_SHIFT_W-1:0] step_shift,
    input wire [  `MH_MODE_W-1:0] step_mode,
    input wire                    step_disable,

    // Memory bus
    input  wire [`MH_SAMPLE_W-1:0] mem_oldest,
    input  wire                    mem_rd_valid,
    input  wire                    mem_rd_last,
    input  wire [  `MH_COEF_W-1:0] mem_coef0,
    input  wire [  `MH_COEF_W-1:0] mem_coef1,
    input  wire [`MH_SAMPLE_W-1:0] mem_hist0,
    input  wire [`MH_SAMPLE_W-1:0] mem_hist1,
    output wire                    coef_wr_valid,
    output wire [    `MH_CH_W-1:0] coef_wr_channel,
    output wire [  `MH_PAIR_W-1:0] coef_wr_pair,
    output wire [  `MH_COEF_W-1:0] coef_wr_data0,
    output wire [  `MH_COEF_W-1:0] coef_wr_data1,

    // Record bus
    output wire                      rec_valid,
    input  wire                      rec_ready,
    output wire                      rec_taken,
    output wire [      `MH_CH_W-1:0] rec_channel,
    output wire                      rec_subframe,
    output wire                      rec_wideband,
    output wire [  `MH_SAMPLE_W-1:0] rec_rin,
    output wire [  `MH_SAMPLE_W-1:0] rec_sin,
    output wire [  `MH_SAMPLE_W-1:0] rec_oldest,
    output wire [  `MH_SAMPLE_W-1:0] rec_y,
    output wire [  `MH_SAMPLE_W-1:0] rec_e,
    output wire [  `MH_SAMPLE_W-1:0] rec_sout,
    output wire [      `MH_L1_W-1:0] rec_l1,
    output wire [`MH_WEIGHTED_W-1:0] rec_weighted,
    output wire [  `MH_SAMPLE_W-1:0] rec_max_abs,
    output wire                      rec_missing,
    output wire [    `MH_MODE_W-1:0] rec_mode,
    output wire                      rec_disable
);

  localparam integer CoefW = `MH_COEF_W;
  localparam integer SampleW = `MH_SAMPLE_W;
  localparam integer ChannelW = `MH_CH_W;
  localparam integer ModeW = `MH_MODE_W;
  localparam integer ProductW = CoefW + SampleW;
  localparam integer TapWeightedW = 2 * SampleW;
  localparam integer PairCountW = $clog2(MAX_TAPS / 2);

  // Cycles from the read of a pair to its write-back. It must be odd so that
  // the write-back falls on the bank pair that is not being read. It follows
  // from the lane depth, because the lanes register the new coefficient in
  // stage WriteLatency - 3.
  localparam integer WriteLatency = 9;
  localparam integer WriteStage = WriteLatency - 3;
  localparam integer ProductStage = WriteStage + 1;

  integer stage;

  // Pass context
  reg [ChannelW-1:0] pass_channel_reg;
  reg pass_subframe_reg;
  reg pass_wideband_reg;
  reg [SampleW-1:0] pass_rin_reg;
  reg [SampleW-1:0] pass_sin_reg;
  reg pass_missing_reg;
  reg step_load_reg;
  reg oldest_load_reg;
  reg [`MH_STEP_A_W-1:0] step_a_reg;
  reg [`MH_STEP_B_W-1:0] step_b_reg;
  reg [`MH_SHIFT_W-1:0] step_shift_reg;
  reg [ModeW-1:0] pass_mode_reg;
  reg pass_disable_reg;
  reg [SampleW-1:0] oldest_reg;
  reg [PairCountW-1:0] pair_count_reg;

  // Pair hold
  reg [CoefW-1:0] hold_coef0_reg;
  reg [CoefW-1:0] hold_coef1_reg;
  reg [SampleW-1:0] hold_hist0_reg;
  reg [SampleW-1:0] hold_hist1_reg;

  // Stage flags, stage 0 being the pair hold
  reg [ProductStage:0] stage_valid_reg;
  reg [ProductStage:0] stage_first_reg;
  reg [ProductStage:0] stage_last_reg;
  reg [ModeW-1:0] stage_mode_reg[0:ProductStage];
  reg [ChannelW-1:0] stage_channel_reg[0:ProductStage];
  reg [PairCountW-1:0] stage_pair_reg[0:ProductStage];

  wire [SampleW-1:0] odd_input;
  wire sel_update;
  wire sel_keep;
  wire [ModeW-1:0] write_mode;
  wire [ProductW-1:0] product0;
  wire [ProductW-1:0] product1;
  wire [CoefW-1:0] coef_abs0;
  wire [CoefW-1:0] coef_abs1;
  wire [SampleW-1:0] sample_abs0;
  wire [SampleW-1:0] sample_abs1;
  wire [TapWeightedW-1:0] weighted_high0;
  wire [TapWeightedW-1:0] weighted_high1;
  wire [SampleW-1:0] weighted_low0;
  wire [SampleW-1:0] weighted_low1;

  // Latch the job in cycle J
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_channel_reg  <= {ChannelW{1'b0}};
      pass_subframe_reg <= 1'b0;
      pass_wideband_reg <= 1'b0;
      pass_missing_reg  <= 1'b0;
    end else if (job_valid) begin
      pass_channel_reg  <= job_channel;
      pass_subframe_reg <= job_subframe;
      pass_wideband_reg <= job_wideband;
      pass_missing_reg  <= job_missing;
    end
  end

  always @(posedge clk) begin
    if (job_valid) begin
      pass_rin_reg <= job_rin;
      pass_sin_reg <= job_sin;
    end
  end

  // Latch the scalars in J+1 and x(n-L) in J+2
  always @(posedge clk) begin
    if (!rst_n) begin
      step_load_reg <= 1'b0;
      oldest_load_reg <= 1'b0;
      pass_mode_reg <= `MH_MODE_HOLD_ZERO;
      pass_disable_reg <= 1'b0;
    end else begin
      step_load_reg   <= job_valid;
      oldest_load_reg <= step_load_reg;
      if (step_load_reg) begin
        pass_mode_reg <= step_mode;
        pass_disable_reg <= step_disable;
      end
    end
  end

  always @(posedge clk) begin
    if (step_load_reg) begin
      step_a_reg <= step_a;
      step_b_reg <= step_b;
      step_shift_reg <= step_shift;
    end
    if (oldest_load_reg) begin
      oldest_reg <= mem_oldest;
    end
  end

  // Number the pairs of the pass
  always @(posedge clk) begin
    if (!rst_n) begin
      pair_count_reg <= {PairCountW{1'b0}};
    end else if (job_valid) begin
      pair_count_reg <= {PairCountW{1'b0}};
    end else if (mem_rd_valid) begin
      pair_count_reg <= pair_count_reg + 1'b1;
    end
  end

  // Hold each pair for one cycle
  // The odd tap's update input x(n-2t-2) only arrives with the next pair, so
  // both taps of a pair enter the lanes one cycle after their data.
  always @(posedge clk) begin
    hold_coef0_reg <= mem_coef0;
    hold_coef1_reg <= mem_coef1;
    hold_hist0_reg <= mem_hist0;
    hold_hist1_reg <= mem_hist1;
  end

  // Advance the stage flags
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {(ProductStage + 1) {1'b0}};
      stage_first_reg <= {(ProductStage + 1) {1'b0}};
      stage_last_reg  <= {(ProductStage + 1) {1'b0}};
      for (stage = 0; stage <= ProductStage; stage = stage + 1) begin
        stage_mode_reg[stage] <= `MH_MODE_HOLD_ZERO;
        stage_channel_reg[stage] <= {ChannelW{1'b0}};
        stage_pair_reg[stage] <= {PairCountW{1'b0}};
      end
    end else begin
      stage_valid_reg <= {stage_valid_reg[ProductStage-1:0], mem_rd_valid};
      stage_first_reg <= {stage_first_reg[ProductStage-1:0], (pair_count_reg == 0)};
      stage_last_reg <= {stage_last_reg[ProductStage-1:0], mem_rd_last};
      stage_mode_reg[0] <= pass_mode_reg;
      stage_channel_reg[0] <= pass_channel_reg;
      stage_pair_reg[0] <= pair_count_reg;
      for (stage = 1; stage <= ProductStage; stage = stage + 1) begin
        stage_mode_reg[stage] <= stage_mode_reg[stage-1];
        stage_channel_reg[stage] <= stage_channel_reg[stage-1];
        stage_pair_reg[stage] <= stage_pair_reg[stage-1];
      end
    end
  end

  // Pick the odd tap's update input
  assign odd_input  = stage_last_reg[0] ? oldest_reg : mem_hist0;

  // Decode the mode for the write-back stage
  assign sel_update = (stage_mode_reg[WriteStage-1] == `MH_MODE_ADAPT);
  assign sel_keep   = (stage_mode_reg[WriteStage-1] == `MH_MODE_HOLD);

  mh_filt_lane u_lane0 (
      .clk(clk),
      .step_a(step_a_reg),
      .step_b(step_b_reg),
      .step_shift(step_shift_reg),
      .in_coef(hold_coef0_reg),
      .in_input(hold_hist1_reg),
      .in_sample(hold_hist0_reg),
      .sel_update(sel_update),
      .sel_keep(sel_keep),
      .coef_new(coef_wr_data0),
      .product(product0),
      .coef_abs(coef_abs0),
      .sample_abs(sample_abs0),
      .weighted_high(weighted_high0),
      .weighted_low(weighted_low0)
  );

  mh_filt_lane u_lane1 (
      .clk(clk),
      .step_a(step_a_reg),
      .step_b(step_b_reg),
      .step_shift(step_shift_reg),
      .in_coef(hold_coef1_reg),
      .in_input(odd_input),
      .in_sample(hold_hist1_reg),
      .sel_update(sel_update),
      .sel_keep(sel_keep),
      .coef_new(coef_wr_data1),
      .product(product1),
      .coef_abs(coef_abs1),
      .sample_abs(sample_abs1),
      .weighted_high(weighted_high1),
      .weighted_low(weighted_low1)
  );

  // Write back in ADAPT and CLEAR passes
  assign write_mode = stage_mode_reg[WriteStage];
  assign coef_wr_valid = stage_valid_reg[WriteStage] &
      ((write_mode == `MH_MODE_ADAPT) | (write_mode == `MH_MODE_CLEAR));
  assign coef_wr_channel = stage_channel_reg[WriteStage];
  assign coef_wr_pair = {{(`MH_PAIR_W - PairCountW) {1'b0}}, stage_pair_reg[WriteStage]};

  mh_filt_acc u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid_reg[ProductStage]),
      .in_first(stage_first_reg[ProductStage]),
      .in_last(stage_last_reg[ProductStage]),
      .in_channel(stage_channel_reg[ProductStage]),
      .in_mode(stage_mode_reg[ProductStage]),
      .product0(product0),
      .product1(product1),
      .coef_abs0(coef_abs0),
      .coef_abs1(coef_abs1),
      .sample_abs0(sample_abs0),
      .sample_abs1(sample_abs1),
      .weighted_high0(weighted_high0),
      .weighted_high1(weighted_high1),
      .weighted_low0(weighted_low0),
      .weighted_low1(weighted_low1),
      .pass_subframe(pass_subframe_reg),
      .pass_wideband(pass_wideband_reg),
      .pass_rin(pass_rin_reg),
      .pass_sin(pass_sin_reg),
      .pass_oldest(oldest_reg),
      .pass_missing(pass_missing_reg),
      .pass_disable(pass_disable_reg),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_taken(rec_taken),
      .rec_channel(rec_channel),
      .rec_subframe(rec_subframe),
      .rec_wideband(rec_wideband),
      .rec_rin(rec_rin),
      .rec_sin(rec_sin),
      .rec_oldest(rec_oldest),
      .rec_y(rec_y),
      .rec_e(rec_e),
      .rec_sout(rec_sout),
      .rec_l1(rec_l1),
      .rec_weighted(rec_weighted),
      .rec_max_abs(rec_max_abs),
      .rec_missing(rec_missing),
      .rec_mode(rec_mode),
      .rec_disable(rec_disable)
  );

endmodule
