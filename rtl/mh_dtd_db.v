// Detector ERL and ERLE in dB

`include "mh_defs.vh"

module mh_dtd_db #(
    parameter integer STEP_W = 6
) (
    input  wire                              clk,
    input  wire       [          STEP_W-1:0] step,
    input  wire       [    `MH_DTD_LG_W-1:0] lg,
    input  wire       [2*`MH_DTD_MANT_W+1:0] product,
    output reg signed [    `MH_DTD_MANT_W:0] operand_a,
    output reg signed [    `MH_DTD_MANT_W:0] operand_b,
    output wire       [        `MH_DB_W-1:0] erle,
    output wire       [        `MH_DB_W-1:0] erl
);

  localparam integer StepW = STEP_W;

  // Each part of the detector uses only some steps of the shared schedule.
  /* verilator lint_off UNUSEDPARAM */
  `include "mh_dtd_steps.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LgW = `MH_DTD_LG_W;
  localparam integer MulW = `MH_DTD_MANT_W + 1;
  localparam integer MulPW = 2 * MulW;
  localparam integer DbW = `MH_DB_W;
  localparam integer DbShift = 16;
  localparam integer ScaledW = MulPW - DbShift;
  localparam [MulW-1:0] DbScale = 17'd49321;
  localparam [MulPW-1:0] DbRound = 34'h0_0000_8000;
  localparam signed [ScaledW-1:0] DbMax = 18'sd32767;
  localparam signed [ScaledW-1:0] DbMin = -18'sd32768;

  reg  [LgW-1:0] lg_pds_reg;
  reg  [LgW-1:0] lg_pes_reg;
  reg  [LgW-1:0] lg_px_reg;
  reg  [DbW-1:0] erle_reg;
  reg  [DbW-1:0] erl_reg;
  wire [DbW-1:0] db_value;

  // Round and saturate a dB product to Q8.8
  // The rounding bits below the result are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function [DbW-1:0] db_round;
    input [MulPW-1:0] value;
    reg [MulPW-1:0] rounded;
    reg signed [ScaledW-1:0] scaled;
    begin
      rounded = value + DbRound;
      scaled  = $signed(rounded[MulPW-1:DbShift]);
      if (scaled > DbMax) begin
        db_round = DbMax[DbW-1:0];
      end else if (scaled < DbMin) begin
        db_round = DbMin[DbW-1:0];
      end else begin
        db_round = scaled[DbW-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Select multiplier operands
  always @(*) begin
    case (step)
      StepMulErle: begin
        operand_a = {1'b0, lg_pds_reg} - {1'b0, lg_pes_reg};
        operand_b = DbScale;
      end
      StepMulErl: begin
        operand_a = {1'b0, lg_px_reg} - {1'b0, lg_pds_reg};
        operand_b = DbScale;
      end
      default: begin
        operand_a = {MulW{1'b0}};
        operand_b = {MulW{1'b0}};
      end
    endcase
  end

  // Convert the tracking powers
  assign db_value = db_round(product);

  always @(posedge clk) begin
    if (step == StepLgPds) begin
      lg_pds_reg <= lg;
    end
    if (step == StepLgPes) begin
      lg_pes_reg <= lg;
    end
    if (step == StepLgPx) begin
      lg_px_reg <= lg;
    end
    if (step == StepErle) begin
      erle_reg <= db_value;
    end
    if (step == StepErl) begin
      erl_reg <= db_value;
    end
  end

  assign erle = erle_reg;
  assign erl  = erl_reg;

endmodule
