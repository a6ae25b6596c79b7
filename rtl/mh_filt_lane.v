// Pass pipeline tap lane

`include "mh_defs.vh"

module mh_filt_lane (
    input wire clk,

    // Step scalars of the pass
    input wire [`MH_STEP_A_W-1:0] step_a,
    input wire [`MH_STEP_B_W-1:0] step_b,
    input wire [ `MH_SHIFT_W-1:0] step_shift,

    // Tap operands
    input wire [  `MH_COEF_W-1:0] in_coef,
    input wire [`MH_SAMPLE_W-1:0] in_input,
    input wire [`MH_SAMPLE_W-1:0] in_sample,

    // Mode select, aligned with the write-back stage
    input wire sel_update,
    input wire sel_keep,

    output wire [             `MH_COEF_W-1:0] coef_new,
    output wire [`MH_COEF_W+`MH_SAMPLE_W-1:0] product,
    output wire [             `MH_COEF_W-1:0] coef_abs,
    output wire [           `MH_SAMPLE_W-1:0] sample_abs,
    output wire [         2*`MH_SAMPLE_W-1:0] weighted_high,
    output wire [           `MH_SAMPLE_W-1:0] weighted_low
);

  localparam integer CoefW = `MH_COEF_W;
  localparam integer SampleW = `MH_SAMPLE_W;
  localparam integer ScaledW = CoefW + `MH_STEP_B_W;
  localparam integer ProductW = CoefW + SampleW;
  localparam integer ShiftedW = ProductW + 1;
  localparam integer SumW = ShiftedW + 1;
  localparam integer HalfW = SumW - 1;
  localparam integer GainShift = 16;
  localparam integer CoefFrac = 23;
  localparam integer WeightedW = 2 * SampleW;
  localparam integer LowProductW = CoefFrac + SampleW;

  // Operand delays in cycles
  localparam integer InputDelay = 3;
  localparam integer CoefDelay = 5;
  localparam integer SampleDelay = 6;

  localparam [CoefW-1:0] CoefMax = {1'b0, {(CoefW - 1) {1'b1}}};
  localparam [CoefW-1:0] CoefMin = {1'b1, {(CoefW - 1) {1'b0}}};
  localparam signed [SumW-1:0] RoundBit = 1;

  integer stage;

  reg [CoefW-1:0] magnitude_reg;
  reg [CoefW-1:0] scaled_reg;
  reg [CoefW-1:0] gain_reg;
  reg [ProductW-1:0] step_product_reg;
  reg [ShiftedW-1:0] shifted_reg;
  reg [CoefW-1:0] coef_new_reg;
  reg [ProductW-1:0] product_reg;
  reg [CoefW-1:0] coef_abs_reg;
  reg [SampleW-1:0] sample_abs_reg;
  reg [SampleW-1:0] product_high_reg;
  reg [CoefFrac-1:0] product_low_reg;
  reg [SampleW-1:0] sample_abs_line_reg;
  reg [WeightedW-1:0] weighted_high_reg;
  reg [SampleW-1:0] weighted_low_reg;

  reg [CoefW-1:0] coef_line_reg[0:CoefDelay-1];
  reg [SampleW-1:0] input_line_reg[0:InputDelay-1];
  reg [SampleW-1:0] sample_line_reg[0:SampleDelay-1];

  wire [CoefW-1:0] magnitude_next;
  wire signed [ScaledW-1:0] scaled_full;
  wire signed [CoefW:0] gain_sum;
  wire gain_in_range;
  wire [CoefW-1:0] gain_next;
  wire signed [ProductW-1:0] step_product_next;
  wire signed [ShiftedW-1:0] shifted_next;
  wire signed [SumW-1:0] coef_sum;
  wire [HalfW-1:0] coef_half;
  wire coef_in_range;
  wire [CoefW-1:0] coef_adapted;
  wire [CoefW-1:0] coef_new_next;
  wire signed [ProductW-1:0] product_next;
  wire [ProductW-1:0] product_magnitude;
  wire [WeightedW-1:0] weighted_high_next;
  wire [LowProductW-1:0] weighted_low_full;
  wire unused_bits;

  // Operand delay lines
  always @(posedge clk) begin
    coef_line_reg[0]   <= in_coef;
    input_line_reg[0]  <= in_input;
    sample_line_reg[0] <= in_sample;
    for (stage = 1; stage < CoefDelay; stage = stage + 1) begin
      coef_line_reg[stage] <= coef_line_reg[stage-1];
    end
    for (stage = 1; stage < InputDelay; stage = stage + 1) begin
      input_line_reg[stage] <= input_line_reg[stage-1];
    end
    for (stage = 1; stage < SampleDelay; stage = stage + 1) begin
      sample_line_reg[stage] <= sample_line_reg[stage-1];
    end
  end

  // Take the coefficient magnitude
  assign magnitude_next = in_coef[CoefW-1] ? (~in_coef + 1'b1) : in_coef;

  // Scale the magnitude by B
  assign scaled_full = $signed(step_b) * $signed({1'b0, magnitude_reg});

  // Add A and saturate the gain
  assign gain_sum = $signed(step_a) + $signed(scaled_reg);
  assign gain_in_range = (gain_sum[CoefW] == gain_sum[CoefW-1]);
  assign gain_next = gain_in_range ? gain_sum[CoefW-1:0] : (gain_sum[CoefW] ? CoefMin : CoefMax);

  // Multiply the gain by the update input
  assign step_product_next = $signed(gain_reg) * $signed(input_line_reg[InputDelay-1]);

  // Shift by s, keeping one fraction bit for the rounding
  assign shifted_next = $signed({step_product_reg, 1'b0}) >>> step_shift;

  // Round and add to the stored coefficient
  // The rounding half rides in as a carry. With w = 2v >>> s, the sum
  // (2h + w + 1) >>> 1 equals h + r for every s, including s = 0.
  assign coef_sum = $signed(
      {{(SumW - CoefW - 1) {coef_line_reg[CoefDelay-1][CoefW-1]}}, coef_line_reg[CoefDelay-1], 1'b0}
  ) + $signed(
      {shifted_reg[ShiftedW-1], shifted_reg}
  ) + RoundBit;
  assign coef_half = coef_sum[SumW-1:1];
  assign coef_in_range = (&coef_half[HalfW-1:CoefW-1]) | ~(|coef_half[HalfW-1:CoefW-1]);
  assign coef_adapted = coef_in_range ? coef_half[CoefW-1:0] :
      (coef_half[HalfW-1] ? CoefMin : CoefMax);

  // Select the coefficient of the pass mode
  assign coef_new_next = sel_update ? coef_adapted :
      (sel_keep ? coef_line_reg[CoefDelay-1] : {CoefW{1'b0}});

  // Multiply the new coefficient by the sample
  assign product_next = $signed(coef_new_reg) * $signed(sample_line_reg[SampleDelay-1]);

  // Weight the sample magnitude
  // |p| is split at bit 23 so that each part gets its own multiplier, and the
  // accumulator adds the parts. Dropping the low product's bits below 2^23
  // keeps the sum exact, because the high product has no bits there.
  assign product_magnitude = product_reg[ProductW-1] ? (~product_reg + 1'b1) : product_reg;
  assign weighted_high_next = product_high_reg * sample_abs_line_reg;
  assign weighted_low_full = product_low_reg * sample_abs_line_reg;

  // Update pipeline
  always @(posedge clk) begin
    magnitude_reg <= magnitude_next;
    scaled_reg <= scaled_full[ScaledW-1:GainShift];
    gain_reg <= gain_next;
    step_product_reg <= step_product_next;
    shifted_reg <= shifted_next;
    coef_new_reg <= coef_new_next;
  end

  // Product pipeline
  always @(posedge clk) begin
    product_reg <= product_next;
    coef_abs_reg <= coef_new_reg[CoefW-1] ? (~coef_new_reg + 1'b1) : coef_new_reg;
    sample_abs_reg <= sample_line_reg[SampleDelay-1][SampleW-1] ?
        (~sample_line_reg[SampleDelay-1] + 1'b1) : sample_line_reg[SampleDelay-1];
    product_high_reg <= product_magnitude[CoefFrac+SampleW-1:CoefFrac];
    product_low_reg <= product_magnitude[CoefFrac-1:0];
    sample_abs_line_reg <= sample_abs_reg;
    weighted_high_reg <= weighted_high_next;
    weighted_low_reg <= weighted_low_full[LowProductW-1:CoefFrac];
  end

  // Drop the bits below each shift and the top bit of |p|, which never exceeds 2^38
  assign unused_bits = &{
    1'b0,
    scaled_full[GainShift-1:0],
    coef_sum[0],
    product_magnitude[ProductW-1],
    weighted_low_full[CoefFrac-1:0]
  };

  assign coef_new = coef_new_reg;
  assign product = product_reg;
  assign coef_abs = coef_abs_reg;
  assign sample_abs = sample_abs_reg;
  assign weighted_high = weighted_high_reg;
  assign weighted_low = weighted_low_reg;

endmodule
