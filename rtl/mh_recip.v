// Pipelined reciprocal

`include "mh_defs.vh"

module mh_recip #(
    parameter integer TAG_W = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        in_valid,
    input  wire [           TAG_W-1:0] in_tag,
    input  wire [  `MH_RECIP_IN_W-1:0] in_data,
    output wire                        out_valid,
    output wire [           TAG_W-1:0] out_tag,
    output wire [`MH_RECIP_MANT_W-1:0] out_mant,
    output wire [ `MH_RECIP_EXP_W-1:0] out_exp
);

  localparam integer InW = `MH_RECIP_IN_W;
  localparam integer MantW = `MH_RECIP_MANT_W;
  localparam integer ExpW = `MH_RECIP_EXP_W;
  localparam integer Stages = 12;
  localparam integer IndexW = 6;
  localparam integer ProdW = 2 * MantW;
  localparam integer CorrW = 25;
  localparam integer FineW = 18;
  localparam integer FracShift = 31;
  localparam integer StepW = MantW + CorrW + 1;
  localparam integer StepHighW = StepW - FracShift;
  localparam integer FineStepW = MantW + FineW;
  localparam integer FineHighW = FineStepW - FracShift;
  localparam [ExpW-1:0] LeadTop = InW[ExpW-1:0] - 1'b1;
  localparam [ProdW:0] One = 33'h0_8000_0000;
  localparam [MantW-1:0] MantMax = {MantW{1'b1}};

  integer                    bit_index;

  // Valid and tag pipeline
  reg     [        Stages:1] valid_reg;
  reg     [TAG_W*Stages-1:0] tag_reg;

  // Input and leading one
  reg     [         InW-1:0] value1_reg;
  reg     [         InW-1:0] value2_reg;
  reg     [        ExpW-1:0] exp2_reg;
  reg     [        ExpW-1:0] lead_next;

  // Normalized mantissa and seed
  reg     [       MantW-1:0] mant3_reg;
  reg     [        ExpW-1:0] exp3_reg;
  reg     [       MantW-1:0] mant4_reg;
  reg     [        ExpW-1:0] exp4_reg;
  reg     [       MantW-1:0] seed4_reg;
  wire    [       MantW-1:0] seed_value;

  // First Newton step
  reg     [       MantW-1:0] mant5_reg;
  reg     [        ExpW-1:0] exp5_reg;
  reg     [       MantW-1:0] seed5_reg;
  reg     [       ProdW-1:0] prod5_reg;
  reg     [       MantW-1:0] mant6_reg;
  reg     [        ExpW-1:0] exp6_reg;
  reg     [       MantW-1:0] seed6_reg;
  reg     [       CorrW-1:0] corr6_reg;
  reg     [       MantW-1:0] mant7_reg;
  reg     [        ExpW-1:0] exp7_reg;
  reg     [       MantW-1:0] seed7_reg;
  reg     [   StepHighW-1:0] step7_reg;
  reg     [       MantW-1:0] mant8_reg;
  reg     [        ExpW-1:0] exp8_reg;
  reg     [       MantW-1:0] first8_reg;
  wire    [         MantW:0] first_sum;

  // Second Newton step
  reg     [        ExpW-1:0] exp9_reg;
  reg     [       MantW-1:0] first9_reg;
  reg     [       ProdW-1:0] prod9_reg;
  reg     [        ExpW-1:0] exp10_reg;
  reg     [       MantW-1:0] first10_reg;
  reg     [       FineW-1:0] corr10_reg;
  reg     [        ExpW-1:0] exp11_reg;
  reg     [       MantW-1:0] first11_reg;
  reg     [   FineHighW-1:0] step11_reg;
  reg     [        ExpW-1:0] exp12_reg;
  reg     [       MantW-1:0] recip12_reg;
  wire    [         MantW:0] final_sum;

  // Keep only the live bits of these intermediates. The shifted-out mantissa
  // bits, the fraction below 2^-31 and the correction bits beyond its proven
  // range are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [         InW-1:0] aligned;
  wire    [         ProdW:0] corr6_full;
  wire    [       StepW-1:0] step7_full;
  wire    [         ProdW:0] corr10_full;
  wire    [   FineStepW-1:0] step11_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Carry valid and tag
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Stages{1'b0}};
      tag_reg   <= {(TAG_W * Stages) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[Stages-1:1], in_valid};
      tag_reg   <= {tag_reg[TAG_W*(Stages-1)-1:0], in_tag};
    end
  end

  // Take a zero input as one
  always @(posedge clk) begin
    value1_reg <= (in_data == {InW{1'b0}}) ? {{(InW - 1) {1'b0}}, 1'b1} : in_data;
  end

  // Find the leading one
  always @(*) begin
    lead_next = {ExpW{1'b0}};
    for (bit_index = 0; bit_index < InW; bit_index = bit_index + 1) begin
      if (value1_reg[bit_index]) begin
        lead_next = bit_index[ExpW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    value2_reg <= value1_reg;
    exp2_reg   <= lead_next;
  end

  // Normalize to 16 bits
  assign aligned = value2_reg << (LeadTop - exp2_reg);

  always @(posedge clk) begin
    mant3_reg <= aligned[InW-1-:MantW];
    exp3_reg  <= exp2_reg;
  end

  // Look up the seed
  mh_recip_seed u_seed (
      .index(mant3_reg[MantW-2-:IndexW]),
      .seed (seed_value)
  );

  always @(posedge clk) begin
    mant4_reg <= mant3_reg;
    exp4_reg  <= exp3_reg;
    seed4_reg <= seed_value;
  end

  // Refine the seed once
  // The correction 2^31 - m*r0 stays within +-2^24 for every mantissa, so 25
  // bits hold it and the product that follows is 25x17.
  assign corr6_full = One - {1'b0, prod5_reg};
  assign step7_full = $signed({1'b0, seed6_reg}) * $signed(corr6_reg);
  assign first_sum  = {1'b0, seed7_reg} + {{(MantW + 1 - StepHighW) {step7_reg[StepHighW-1]}}, step7_reg};

  always @(posedge clk) begin
    mant5_reg  <= mant4_reg;
    exp5_reg   <= exp4_reg;
    seed5_reg  <= seed4_reg;
    prod5_reg  <= mant4_reg * seed4_reg;

    mant6_reg  <= mant5_reg;
    exp6_reg   <= exp5_reg;
    seed6_reg  <= seed5_reg;
    corr6_reg  <= corr6_full[CorrW-1:0];

    mant7_reg  <= mant6_reg;
    exp7_reg   <= exp6_reg;
    seed7_reg  <= seed6_reg;
    step7_reg  <= step7_full[StepW-1:FracShift];

    mant8_reg  <= mant7_reg;
    exp8_reg   <= exp7_reg;
    first8_reg <= first_sum[MantW] ? MantMax : first_sum[MantW-1:0];
  end

  // Refine again
  // After the first step m*r1 never exceeds 2^31, so the correction is
  // non-negative and below 2^18.
  assign corr10_full = One - {1'b0, prod9_reg};
  assign step11_full = first10_reg * corr10_reg;
  assign final_sum   = {1'b0, first11_reg} + {{(MantW + 1 - FineHighW) {1'b0}}, step11_reg};

  always @(posedge clk) begin
    exp9_reg    <= exp8_reg;
    first9_reg  <= first8_reg;
    prod9_reg   <= mant8_reg * first8_reg;

    exp10_reg   <= exp9_reg;
    first10_reg <= first9_reg;
    corr10_reg  <= corr10_full[FineW-1:0];

    exp11_reg   <= exp10_reg;
    first11_reg <= first10_reg;
    step11_reg  <= step11_full[FineStepW-1:FracShift];

    exp12_reg   <= exp11_reg;
    recip12_reg <= final_sum[MantW] ? MantMax : final_sum[MantW-1:0];
  end

  assign out_valid = valid_reg[Stages];
  assign out_tag   = tag_reg[TAG_W*Stages-1-:TAG_W];
  assign out_mant  = recip12_reg;
  assign out_exp   = exp12_reg;

endmodule
