// Detector correlation test

`include "mh_defs.vh"

module mh_dtd_ncc #(
    parameter integer STEP_W = 6
) (
    input  wire                               clk,
    input  wire       [           STEP_W-1:0] step,
    input  wire       [  `MH_DTD_FIELD_W-1:0] ncc_t2,
    input  wire       [   `MH_DTD_MANT_W-1:0] mant,
    input  wire       [   `MH_DTD_LEAD_W-1:0] lead,
    input  wire                               zero,
    input  wire       [`MH_DTD_PRODUCT_W-1:0] product,
    output reg signed [     `MH_DTD_MANT_W:0] operand_a,
    output reg signed [     `MH_DTD_MANT_W:0] operand_b,
    output wire                               ncc
);

  localparam integer StepW = STEP_W;

  // Each part of the detector uses only some steps of the shared schedule.
  /* verilator lint_off UNUSEDPARAM */
  `include "mh_dtd_steps.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MantW = `MH_DTD_MANT_W;
  localparam integer LeadW = `MH_DTD_LEAD_W;
  localparam integer ProductW = `MH_DTD_PRODUCT_W;
  localparam integer HalfW = ProductW / 2;
  localparam integer MulW = MantW + 1;
  localparam integer RhsW = 48;
  localparam integer AlignW = RhsW + 1;
  localparam integer KW = 9;
  localparam integer LeftW = 5;
  localparam integer RightW = 6;
  localparam signed [KW-1:0] KBase = 16;
  localparam signed [KW-1:0] KLeftLimit = 18;
  localparam signed [KW-1:0] KRightLimit = -32;
  localparam [RightW-1:0] RightMax = 6'd32;

  // Mantissas and MSB indices
  reg        [   MantW-1:0] md_reg;
  reg        [   MantW-1:0] my_reg;
  reg        [   MantW-1:0] ma_reg;
  reg        [   LeadW-1:0] jd_reg;
  reg        [   LeadW-1:0] jy_reg;
  reg        [   LeadW-1:0] ja_reg;
  reg                       pd_zero_reg;
  reg                       py_zero_reg;
  reg                       a_zero_reg;

  // Products and alignment
  reg        [ProductW-1:0] tm_reg;
  reg        [ProductW-1:0] lhs_reg;
  reg        [ProductW-1:0] rhs_high_reg;
  reg        [    RhsW-1:0] rhs_reg;
  reg signed [      KW-1:0] k_reg;
  reg        [  AlignW-1:0] left_reg;
  reg                       lost_reg;
  reg                       k_over_reg;
  reg                       ncc_reg;
  wire       [  RightW-1:0] right_amount;
  wire       [ProductW-1:0] lost_bits;

  // Select multiplier operands
  always @(*) begin
    case (step)
      StepMulT2: begin
        operand_a = {1'b0, ncc_t2};
        operand_b = {1'b0, md_reg};
      end
      StepMulMa: begin
        operand_a = {1'b0, ma_reg};
        operand_b = {1'b0, ma_reg};
      end
      StepMulHigh: begin
        operand_a = {1'b0, tm_reg[ProductW-1:HalfW]};
        operand_b = {1'b0, my_reg};
      end
      StepMulLow: begin
        operand_a = {1'b0, tm_reg[HalfW-1:0]};
        operand_b = {1'b0, my_reg};
      end
      default: begin
        operand_a = {MulW{1'b0}};
        operand_b = {MulW{1'b0}};
      end
    endcase
  end

  // Collect the operands
  always @(posedge clk) begin
    if (step == StepMdOut) begin
      md_reg      <= mant;
      jd_reg      <= lead;
      pd_zero_reg <= zero;
    end
    if (step == StepMyOut) begin
      my_reg      <= mant;
      jy_reg      <= lead;
      py_zero_reg <= zero;
    end
    if (step == StepMaOut) begin
      ma_reg     <= mant;
      ja_reg     <= lead;
      a_zero_reg <= zero;
    end
    if (step == StepTm) begin
      tm_reg <= product;
    end
    if (step == StepK) begin
      k_reg <= KBase + $signed({{(KW - LeadW - 1) {1'b0}}, ja_reg, 1'b0}) -
          $signed({{(KW - LeadW) {1'b0}}, jd_reg}) - $signed({{(KW - LeadW) {1'b0}}, jy_reg});
    end
    if (step == StepLhs) begin
      lhs_reg <= product;
    end
    if (step == StepRhsHigh) begin
      rhs_high_reg <= product;
    end
    if (step == StepRhs) begin
      rhs_reg <= {rhs_high_reg, {HalfW{1'b0}}} + {{(RhsW - ProductW) {1'b0}}, product};
    end
  end

  // Align the two sides
  // A right shift of lhs is exact when no one is shifted out, and otherwise
  // the comparison becomes strict. Beyond the clamps the outcome no longer
  // depends on k.
  assign right_amount = (k_reg <= KRightLimit) ? RightMax : {RightW{1'b0}} - k_reg[RightW-1:0];
  assign lost_bits = lhs_reg << (RightMax - right_amount);

  always @(posedge clk) begin
    if (step == StepAlign) begin
      k_over_reg <= (k_reg >= KLeftLimit);
      if (k_reg >= 0) begin
        left_reg <= {{(AlignW - ProductW) {1'b0}}, lhs_reg} << k_reg[LeftW-1:0];
        lost_reg <= 1'b0;
      end else begin
        left_reg <= {{(AlignW - ProductW) {1'b0}}, lhs_reg} >> right_amount;
        lost_reg <= (lost_bits != {ProductW{1'b0}});
      end
    end
  end

  // Compare
  always @(posedge clk) begin
    if (step == StepCompare) begin
      if (a_zero_reg) begin
        ncc_reg <= 1'b1;
      end else if (pd_zero_reg || py_zero_reg || k_over_reg) begin
        ncc_reg <= 1'b0;
      end else if (lost_reg) begin
        ncc_reg <= (left_reg < {1'b0, rhs_reg});
      end else begin
        ncc_reg <= (left_reg <= {1'b0, rhs_reg});
      end
    end
  end

  assign ncc = ncc_reg;

endmodule
