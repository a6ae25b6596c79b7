// Refit predictor coefficients

`include "mh_defs.vh"

module mh_nlp_refit_coef (
    input wire clk,

    // Clear, then one order at a time
    input  wire                                     clear,
    input  wire                                     install,
    input  wire [                `MH_NLP_LAG_W-1:0] order,
    input  wire [               `MH_NLP_REFL_W-1:0] refl,
    input  wire                                     update_valid,
    input  wire [                `MH_NLP_LAG_W-1:0] update_index,
    input  wire [`MH_NLP_REFL_W+`MH_NLP_COEF_W-1:0] product,
    output wire [ `MH_NLP_COEF_W*`MH_NLP_ORDER-1:0] coef,
    output wire [ `MH_NLP_COEF_W*`MH_NLP_ORDER-1:0] base
);

  localparam integer Order = `MH_NLP_ORDER;
  localparam integer IndexW = `MH_NLP_LAG_W;
  localparam integer FracBits = 15;
  localparam integer CoefW = `MH_NLP_COEF_W;
  localparam integer ReflW = `MH_NLP_REFL_W;
  localparam integer UpdateProdW = ReflW + CoefW;
  localparam integer UpdateW = UpdateProdW + 1;
  localparam integer UpdateOutW = UpdateW - FracBits;

  integer                   slot;

  reg     [Order*CoefW-1:0] coef_reg;
  reg     [Order*CoefW-1:0] base_reg;
  reg     [      CoefW-1:0] base_product;
  wire    [ UpdateOutW-1:0] update_value;
  wire    [      CoefW-1:0] update_sat;

  // The rounding drops the low bits of the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [    UpdateW-1:0] update_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the old coefficient of the product's index
  always @(*) begin
    base_product = {CoefW{1'b0}};
    for (slot = 1; slot <= Order; slot = slot + 1) begin
      if (update_index == slot[IndexW-1:0]) begin
        base_product = base_reg[(slot-1)*CoefW+:CoefW];
      end
    end
  end

  // Update the predictor from the values before the step
  assign update_sum = {{(UpdateW - UpdateProdW) {product[UpdateProdW-1]}}, product} +
      {{(UpdateW - CoefW - FracBits) {base_product[CoefW-1]}}, base_product, 1'b1,
       {(FracBits - 1) {1'b0}}};
  assign update_value = update_sum[UpdateW-1:FracBits];
  assign update_sat = (update_value[UpdateOutW-1:CoefW-1] == {(UpdateOutW - CoefW + 1) {1'b0}}) ||
      (update_value[UpdateOutW-1:CoefW-1] == {(UpdateOutW - CoefW + 1) {1'b1}}) ?
      update_value[CoefW-1:0] : {update_value[UpdateOutW-1], {(CoefW - 1) {!update_value[UpdateOutW-1]}}};

  always @(posedge clk) begin
    if (install) begin
      base_reg <= coef_reg;
    end
  end

  always @(posedge clk) begin
    for (slot = 1; slot <= Order; slot = slot + 1) begin
      if (clear) begin
        coef_reg[(slot-1)*CoefW+:CoefW] <= {CoefW{1'b0}};
      end else if (install && (order == slot[IndexW-1:0])) begin
        coef_reg[(slot-1)*CoefW+:CoefW] <= {{(CoefW - ReflW) {refl[ReflW-1]}}, refl};
      end else if (update_valid && (update_index == slot[IndexW-1:0])) begin
        coef_reg[(slot-1)*CoefW+:CoefW] <= update_sat;
      end
    end
  end

  assign coef = coef_reg;
  assign base = base_reg;

endmodule
