// Pass accumulator and result record

`include "mh_defs.vh"

module mh_filt_acc (
    input wire clk,
    input wire rst_n,

    // Pair flags, aligned with the products
    input wire                  in_valid,
    input wire                  in_first,
    input wire                  in_last,
    input wire [  `MH_CH_W-1:0] in_channel,
    input wire [`MH_MODE_W-1:0] in_mode,

    // Tap results
    input wire [`MH_COEF_W+`MH_SAMPLE_W-1:0] product0,
    input wire [`MH_COEF_W+`MH_SAMPLE_W-1:0] product1,
    input wire [             `MH_COEF_W-1:0] coef_abs0,
    input wire [             `MH_COEF_W-1:0] coef_abs1,
    input wire [           `MH_SAMPLE_W-1:0] sample_abs0,
    input wire [           `MH_SAMPLE_W-1:0] sample_abs1,

    // Weighted magnitudes, two cycles after the products
    input wire [2*`MH_SAMPLE_W-1:0] weighted_high0,
    input wire [2*`MH_SAMPLE_W-1:0] weighted_high1,
    input wire [  `MH_SAMPLE_W-1:0] weighted_low0,
    input wire [  `MH_SAMPLE_W-1:0] weighted_low1,

    // Pass context
    input wire                    pass_subframe,
    input wire                    pass_wideband,
    input wire [`MH_SAMPLE_W-1:0] pass_rin,
    input wire [`MH_SAMPLE_W-1:0] pass_sin,
    input wire [`MH_SAMPLE_W-1:0] pass_oldest,
    input wire                    pass_missing,
    input wire                    pass_disable,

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
  localparam integer PairProductW = ProductW + 1;
  localparam integer PairCoefW = CoefW + 1;
  localparam integer TapWeightedW = 2 * SampleW;
  localparam integer PairWeightedW = TapWeightedW + 1;
  localparam integer AccW = `MH_ACC_W;
  localparam integer L1W = `MH_L1_W;
  localparam integer WeightedW = `MH_WEIGHTED_W;
  localparam integer CoefFrac = 23;
  localparam integer RoundedW = AccW + 1 - CoefFrac;

  localparam [AccW-1:0] AccMax = {1'b0, {(AccW - 1) {1'b1}}};
  localparam [AccW-1:0] AccMin = {1'b1, {(AccW - 1) {1'b0}}};
  localparam [SampleW-1:0] SampleMax = {1'b0, {(SampleW - 1) {1'b1}}};
  localparam [SampleW-1:0] SampleMin = {1'b1, {(SampleW - 1) {1'b0}}};
  localparam signed [AccW:0] RoundHalf = 1 <<< (CoefFrac - 1);

  // Pair stage
  reg pair_valid_reg;
  reg pair_first_reg;
  reg pair_last_reg;
  reg [ChannelW-1:0] pair_channel_reg;
  reg [ModeW-1:0] pair_mode_reg;
  reg [PairProductW-1:0] pair_product_reg;
  reg [PairCoefW-1:0] pair_coef_abs_reg;
  reg [SampleW-1:0] pair_sample_max_reg;

  // Accumulate stage
  reg sum_valid_reg;
  reg sum_first_reg;
  reg sum_last_reg;
  reg [ChannelW-1:0] sum_channel_reg;
  reg [ModeW-1:0] sum_mode_reg;
  reg [AccW-1:0] acc_reg;
  reg [L1W-1:0] l1_reg;
  reg [SampleW-1:0] max_abs_reg;

  // Rounding stage
  reg round_valid_reg;
  reg round_first_reg;
  reg round_last_reg;
  reg [ChannelW-1:0] round_channel_reg;
  reg [ModeW-1:0] round_mode_reg;
  reg [PairWeightedW-1:0] pair_weighted_reg;
  reg [SampleW-1:0] y_reg;
  reg [WeightedW-1:0] weighted_reg;

  // Record register
  reg rec_valid_reg;
  reg [ChannelW-1:0] rec_channel_reg;
  reg rec_subframe_reg;
  reg rec_wideband_reg;
  reg [SampleW-1:0] rec_rin_reg;
  reg [SampleW-1:0] rec_sin_reg;
  reg [SampleW-1:0] rec_oldest_reg;
  reg [SampleW-1:0] rec_y_reg;
  reg [SampleW-1:0] rec_e_reg;
  reg [SampleW-1:0] rec_sout_reg;
  reg [L1W-1:0] rec_l1_reg;
  reg [WeightedW-1:0] rec_weighted_reg;
  reg [SampleW-1:0] rec_max_abs_reg;
  reg rec_missing_reg;
  reg [ModeW-1:0] rec_mode_reg;
  reg rec_disable_reg;

  wire signed [PairProductW-1:0] pair_product_next;
  wire [SampleW-1:0] pair_sample_max_next;
  wire [AccW-1:0] acc_base;
  wire signed [AccW:0] acc_sum;
  wire [AccW-1:0] acc_next;
  wire [L1W-1:0] l1_base;
  wire [SampleW-1:0] max_abs_next;
  wire signed [AccW:0] acc_rounded;
  wire [RoundedW-1:0] y_wide;
  wire y_in_range;
  wire [SampleW-1:0] y_next;
  wire [PairWeightedW-1:0] pair_weighted_next;
  wire [WeightedW-1:0] weighted_base;
  wire [WeightedW-1:0] weighted_next;
  wire signed [SampleW:0] error_wide;
  wire [SampleW-1:0] error_next;
  wire unused_bits;

  // Add the two taps of a pair
  assign pair_product_next = $signed(product0) + $signed(product1);
  assign pair_sample_max_next = (sample_abs0 > sample_abs1) ? sample_abs0 : sample_abs1;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
      pair_first_reg <= 1'b0;
      pair_last_reg <= 1'b0;
      pair_channel_reg <= {ChannelW{1'b0}};
      pair_mode_reg <= `MH_MODE_ADAPT;
    end else begin
      pair_valid_reg <= in_valid;
      pair_first_reg <= in_first;
      pair_last_reg <= in_last;
      pair_channel_reg <= in_channel;
      pair_mode_reg <= in_mode;
    end
  end

  always @(posedge clk) begin
    pair_product_reg <= pair_product_next;
    pair_coef_abs_reg <= {1'b0, coef_abs0} + {1'b0, coef_abs1};
    pair_sample_max_reg <= pair_sample_max_next;
  end

  // Accumulate with saturation
  assign acc_base = pair_first_reg ? {AccW{1'b0}} : acc_reg;
  assign acc_sum = $signed(
      {acc_base[AccW-1], acc_base}
  ) + $signed(
      {{(AccW + 1 - PairProductW) {pair_product_reg[PairProductW-1]}}, pair_product_reg}
  );
  assign acc_next = (acc_sum[AccW] == acc_sum[AccW-1]) ? acc_sum[AccW-1:0] :
      (acc_sum[AccW] ? AccMin : AccMax);
  assign l1_base = pair_first_reg ? {L1W{1'b0}} : l1_reg;
  assign max_abs_next = (pair_first_reg || pair_sample_max_reg > max_abs_reg) ?
      pair_sample_max_reg : max_abs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
      sum_first_reg <= 1'b0;
      sum_last_reg <= 1'b0;
      sum_channel_reg <= {ChannelW{1'b0}};
      sum_mode_reg <= `MH_MODE_ADAPT;
    end else begin
      sum_valid_reg <= pair_valid_reg;
      sum_first_reg <= pair_first_reg;
      sum_last_reg <= pair_last_reg;
      sum_channel_reg <= pair_channel_reg;
      sum_mode_reg <= pair_mode_reg;
    end
  end

  always @(posedge clk) begin
    if (pair_valid_reg) begin
      acc_reg <= acc_next;
      l1_reg <= l1_base + {{(L1W - PairCoefW) {1'b0}}, pair_coef_abs_reg};
      max_abs_reg <= max_abs_next;
    end
  end

  // Round the echo estimate
  assign acc_rounded = $signed(acc_reg) + RoundHalf;
  assign y_wide = acc_rounded[AccW:CoefFrac];
  assign y_in_range = (&y_wide[RoundedW-1:SampleW-1]) | ~(|y_wide[RoundedW-1:SampleW-1]);
  assign y_next = y_in_range ? y_wide[SampleW-1:0] : (y_wide[RoundedW-1] ? SampleMin : SampleMax);

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
      round_first_reg <= 1'b0;
      round_last_reg <= 1'b0;
      round_channel_reg <= {ChannelW{1'b0}};
      round_mode_reg <= `MH_MODE_ADAPT;
    end else begin
      round_valid_reg <= sum_valid_reg;
      round_first_reg <= sum_first_reg;
      round_last_reg <= sum_last_reg;
      round_channel_reg <= sum_channel_reg;
      round_mode_reg <= sum_mode_reg;
    end
  end

  // Add the four partial products of a pair
  assign pair_weighted_next = {1'b0, weighted_high0} + {1'b0, weighted_high1} +
      {{(PairWeightedW - SampleW) {1'b0}}, weighted_low0} +
      {{(PairWeightedW - SampleW) {1'b0}}, weighted_low1};

  always @(posedge clk) begin
    pair_weighted_reg <= pair_weighted_next;
    y_reg <= y_next;
  end

  // Sum the weighted magnitudes
  assign weighted_base = round_first_reg ? {WeightedW{1'b0}} : weighted_reg;
  assign weighted_next = weighted_base + {{(WeightedW - PairWeightedW) {1'b0}}, pair_weighted_reg};

  always @(posedge clk) begin
    if (round_valid_reg) begin
      weighted_reg <= weighted_next;
    end
  end

  // Form the error
  assign error_wide = $signed({pass_sin[SampleW-1], pass_sin}) - $signed({y_reg[SampleW-1], y_reg});
  assign error_next = (error_wide[SampleW] == error_wide[SampleW-1]) ? error_wide[SampleW-1:0] :
      (error_wide[SampleW] ? SampleMin : SampleMax);

  // Load the record on the last pair
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 1'b0;
    end else if (round_valid_reg && round_last_reg) begin
      rec_valid_reg <= 1'b1;
    end else if (rec_ready) begin
      rec_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_channel_reg <= {ChannelW{1'b0}};
      rec_subframe_reg <= 1'b0;
      rec_wideband_reg <= 1'b0;
      rec_missing_reg <= 1'b0;
      rec_mode_reg <= `MH_MODE_ADAPT;
      rec_disable_reg <= 1'b0;
    end else if (round_valid_reg && round_last_reg) begin
      rec_channel_reg <= round_channel_reg;
      rec_subframe_reg <= pass_subframe;
      rec_wideband_reg <= pass_wideband;
      rec_missing_reg <= pass_missing;
      rec_mode_reg <= round_mode_reg;
      rec_disable_reg <= pass_disable;
    end
  end

  always @(posedge clk) begin
    if (round_valid_reg && round_last_reg) begin
      rec_rin_reg <= pass_rin;
      rec_sin_reg <= pass_sin;
      rec_oldest_reg <= pass_oldest;
      rec_y_reg <= y_reg;
      rec_e_reg <= error_next;
      rec_sout_reg <= pass_disable ? pass_sin : error_next;
      rec_l1_reg <= l1_reg;
      rec_weighted_reg <= weighted_next;
      rec_max_abs_reg <= max_abs_reg;
    end
  end

  // Rounding bits below the sample
  assign unused_bits = &{1'b0, acc_rounded[CoefFrac-1:0]};

  assign rec_valid = rec_valid_reg;
  assign rec_taken = rec_valid_reg & rec_ready;
  assign rec_channel = rec_channel_reg;
  assign rec_subframe = rec_subframe_reg;
  assign rec_wideband = rec_wideband_reg;
  assign rec_rin = rec_rin_reg;
  assign rec_sin = rec_sin_reg;
  assign rec_oldest = rec_oldest_reg;
  assign rec_y = rec_y_reg;
  assign rec_e = rec_e_reg;
  assign rec_sout = rec_sout_reg;
  assign rec_l1 = rec_l1_reg;
  assign rec_weighted = rec_weighted_reg;
  assign rec_max_abs = rec_max_abs_reg;
  assign rec_missing = rec_missing_reg;
  assign rec_mode = rec_mode_reg;
  assign rec_disable = rec_disable_reg;

endmodule
