// Detector shared multiplier

`include "mh_defs.vh"

module mh_dtd_mul #(
    parameter integer STEP_W = 6
) (
    input  wire                               clk,
    input  wire        [          STEP_W-1:0] step,
    input  wire        [    `MH_SAMPLE_W-1:0] sin,
    input  wire        [    `MH_SAMPLE_W-1:0] y,
    input  wire        [    `MH_SAMPLE_W-1:0] rin,
    input  wire        [    `MH_SAMPLE_W-1:0] e,
    input  wire        [ `MH_DTD_FIELD_W-1:0] theta,
    input  wire        [    `MH_SAMPLE_W-1:0] max_abs,
    input  wire signed [    `MH_DTD_MANT_W:0] ncc_operand_a,
    input  wire signed [    `MH_DTD_MANT_W:0] ncc_operand_b,
    input  wire signed [    `MH_DTD_MANT_W:0] db_operand_a,
    input  wire signed [    `MH_DTD_MANT_W:0] db_operand_b,
    output wire        [2*`MH_DTD_MANT_W+1:0] product
);

  localparam integer StepW = STEP_W;

  // Each part of the detector uses only some steps of the shared schedule.
  /* verilator lint_off UNUSEDPARAM */
  `include "mh_dtd_steps.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SampleW = `MH_SAMPLE_W;
  localparam integer MulW = `MH_DTD_MANT_W + 1;
  localparam integer MulPW = 2 * MulW;

  reg signed [ MulW-1:0] mul_a_next;
  reg signed [ MulW-1:0] mul_b_next;
  reg signed [ MulW-1:0] mul_a_reg;
  reg signed [ MulW-1:0] mul_b_reg;
  reg signed [MulPW-1:0] mul_p_reg;

  // Select the operands
  // Operands picked in step t are multiplied in step t+1, and the product is
  // read in step t+2.
  always @(*) begin
    case (step)
      StepMulDd, StepMulDs: begin
        mul_a_next = {sin[SampleW-1], sin};
        mul_b_next = {sin[SampleW-1], sin};
      end
      StepMulYy: begin
        mul_a_next = {y[SampleW-1], y};
        mul_b_next = {y[SampleW-1], y};
      end
      StepMulYd: begin
        mul_a_next = {y[SampleW-1], y};
        mul_b_next = {sin[SampleW-1], sin};
      end
      StepMulXx: begin
        mul_a_next = {rin[SampleW-1], rin};
        mul_b_next = {rin[SampleW-1], rin};
      end
      StepMulEe: begin
        mul_a_next = {e[SampleW-1], e};
        mul_b_next = {e[SampleW-1], e};
      end
      StepMulTheta: begin
        mul_a_next = {1'b0, theta};
        mul_b_next = {1'b0, max_abs};
      end
      StepMulT2, StepMulMa, StepMulHigh, StepMulLow: begin
        mul_a_next = ncc_operand_a;
        mul_b_next = ncc_operand_b;
      end
      StepMulErle, StepMulErl: begin
        mul_a_next = db_operand_a;
        mul_b_next = db_operand_b;
      end
      default: begin
        mul_a_next = {MulW{1'b0}};
        mul_b_next = {MulW{1'b0}};
      end
    endcase
  end

  // Multiply
  always @(posedge clk) begin
    mul_a_reg <= mul_a_next;
    mul_b_reg <= mul_b_next;
    mul_p_reg <= mul_a_reg * mul_b_reg;
  end

  assign product = mul_p_reg;

endmodule
