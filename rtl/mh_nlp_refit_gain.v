// Comfort-noise excitation gain

`include "mh_defs.vh"

module mh_nlp_refit_gain (
    input wire clk,

    // Radicand (3 * B * rho) >> 14 from two partial products
    input  wire                              triple_load,
    input  wire [         `MH_NLP_RHO_W-1:0] rho,
    output wire [           `MH_NLP_RHO_W:0] triple,
    input  wire                              low_valid,
    input  wire                              high_valid,
    input  wire [`MH_NLP_GAIN_PRODUCT_W-1:0] product,

    // Square root, one bit per step
    input  wire                      root_clear,
    input  wire                      root_step,
    output wire [`MH_NLP_GAIN_W-1:0] root
);

  localparam integer RhoW = `MH_NLP_RHO_W;
  localparam integer TripleW = RhoW + 1;
  localparam integer BgW = `MH_NLP_POWER_W;
  localparam integer BgSplit = 24;
  localparam integer BgHighW = BgW - BgSplit;
  localparam integer GainShift = 14;
  localparam integer GainLowW = BgSplit + TripleW - GainShift;
  localparam integer GainHighW = BgHighW + TripleW;
  localparam integer GainHighShift = BgSplit - GainShift;
  localparam integer GainW = `MH_NLP_GAIN_W;
  localparam integer RadW = 2 * GainW;
  localparam integer RemW = GainW + 1;

  reg  [TripleW-1:0] triple_reg;
  reg  [   RadW-1:0] radicand_reg;
  reg  [  GainW-1:0] root_reg;
  reg  [   RemW-1:0] rem_reg;
  wire [   RemW+1:0] root_shift;
  wire [   RemW+1:0] root_trial;
  wire               root_fits;

  // The remainder never needs its two top bits after a step.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   RemW+1:0] root_rest;
  /* verilator lint_on UNUSEDSIGNAL */

  // Triple rho
  always @(posedge clk) begin
    if (triple_load) begin
      triple_reg <= {1'b0, rho} + {rho, 1'b0};
    end
  end

  // Place the partial products, then shift two bits out per root step
  // The high part of B is weighted by 2^24, so its product lands exactly 10
  // bits up and the low part alone carries the shifted-out bits.
  always @(posedge clk) begin
    if (low_valid) begin
      radicand_reg <= {{(RadW - GainLowW) {1'b0}}, product[GainShift+:GainLowW]};
    end else if (high_valid) begin
      radicand_reg <= radicand_reg + {{(RadW - GainHighW - GainHighShift) {1'b0}},
                                      product[GainHighW-1:0], {GainHighShift{1'b0}}};
    end else if (root_step) begin
      radicand_reg <= {radicand_reg[RadW-3:0], 2'b00};
    end
  end

  // Take the square root one bit per step
  assign root_shift = {rem_reg, radicand_reg[RadW-1:RadW-2]};
  assign root_trial = {1'b0, root_reg, 2'b01};
  assign root_fits  = root_shift >= root_trial;
  assign root_rest  = root_fits ? (root_shift - root_trial) : root_shift;

  always @(posedge clk) begin
    if (root_clear) begin
      root_reg <= {GainW{1'b0}};
      rem_reg  <= {RemW{1'b0}};
    end else if (root_step) begin
      root_reg <= {root_reg[GainW-2:0], root_fits};
      rem_reg  <= root_rest[RemW-1:0];
    end
  end

  assign triple = triple_reg;
  assign root   = root_reg;

endmodule
