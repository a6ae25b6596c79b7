// Refit reflection coefficient

`include "mh_defs.vh"

module mh_nlp_refit_recip (
    input wire clk,
    input wire rst_n,

    // Reciprocal of E, one per order
    input  wire                            request,
    input  wire [`MH_NLP_FIT_ENERGY_W-1:0] energy,
    output wire                            lp_recip_req,
    output wire [      `MH_RECIP_IN_W-1:0] lp_recip_in,
    input  wire                            lp_recip_ready,
    input  wire                            lp_recip_valid,
    input  wire [    `MH_RECIP_MANT_W-1:0] lp_recip_mant,
    input  wire [     `MH_RECIP_EXP_W-1:0] lp_recip_exp,
    output wire                            have,
    output wire [    `MH_RECIP_MANT_W-1:0] mant,

    // acc * rr from two partial products, then kq
    input  wire                              low_valid,
    input  wire                              high_valid,
    input  wire [`MH_NLP_QUOT_PRODUCT_W-1:0] product,
    input  wire                              scale,
    input  wire                              negate,
    output wire                              guard_ok,
    output wire [        `MH_NLP_REFL_W-1:0] refl
);

  localparam integer RecipW = `MH_RECIP_IN_W;
  localparam integer MantW = `MH_RECIP_MANT_W;
  localparam integer ExpW = `MH_RECIP_EXP_W;
  localparam integer EnergyW = `MH_NLP_FIT_ENERGY_W;
  localparam integer QuotW = 48;
  localparam integer ProdW = `MH_NLP_QUOT_PRODUCT_W;
  localparam integer HalfW = ProdW - MantW;
  localparam integer ReflW = `MH_NLP_REFL_W;
  localparam [QuotW-1:0] QuotOne = {{(QuotW - 1) {1'b0}}, 1'b1};
  localparam [ReflW-1:0] ReflMin = 16'h8000;

  reg                    req_reg;
  reg                    waiting_reg;
  reg                    have_reg;
  reg        [MantW-1:0] mant_reg;
  reg        [ ExpW-1:0] exp_reg;
  wire                   take;
  reg signed [QuotW-1:0] quot_reg;
  reg        [QuotW-1:0] scaled_reg;
  reg        [ReflW-1:0] refl_reg;
  wire       [ ExpW-1:0] quot_shift;

  // Request one reciprocal per order
  // A request is raised only after the previous result has arrived, so at
  // most one is outstanding and E holds still until it is taken.
  assign take = req_reg && lp_recip_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_reg     <= 1'b0;
      waiting_reg <= 1'b0;
      have_reg    <= 1'b0;
    end else begin
      if (request) begin
        req_reg <= 1'b1;
      end else if (take) begin
        req_reg <= 1'b0;
      end

      if (take) begin
        waiting_reg <= 1'b1;
      end else if (lp_recip_valid) begin
        waiting_reg <= 1'b0;
      end

      if (request) begin
        have_reg <= 1'b0;
      end else if (waiting_reg && lp_recip_valid) begin
        have_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (waiting_reg && lp_recip_valid) begin
      mant_reg <= lp_recip_mant;
      exp_reg  <= lp_recip_exp;
    end
  end

  // Divide by E and guard the reflection coefficient
  assign quot_shift = exp_reg + 1'b1;
  assign guard_ok = ((scaled_reg[QuotW-1:ReflW-1] == {(QuotW - ReflW + 1) {1'b0}}) ||
                     (scaled_reg[QuotW-1:ReflW-1] == {(QuotW - ReflW + 1) {1'b1}})) &&
      (scaled_reg[ReflW-1:0] != ReflMin);

  always @(posedge clk) begin
    if (low_valid) begin
      quot_reg <= {{(QuotW - ProdW) {1'b0}}, product} + (QuotOne << exp_reg);
    end else if (high_valid) begin
      quot_reg <= quot_reg + {product, {HalfW{1'b0}}};
    end
    if (scale) begin
      scaled_reg <= quot_reg >>> quot_shift;
    end
    if (negate) begin
      refl_reg <= ~scaled_reg[ReflW-1:0] + 1'b1;
    end
  end

  assign lp_recip_req = req_reg;
  assign lp_recip_in = {{(RecipW - EnergyW) {1'b0}}, energy};
  assign have = have_reg;
  assign mant = mant_reg;
  assign refl = refl_reg;

endmodule
