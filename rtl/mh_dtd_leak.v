// Detector leaky integrator

`include "mh_defs.vh"

module mh_dtd_leak (
    input  wire                         clk,
    input  wire [  `MH_DTD_POWER_W-1:0] power,
    input  wire [`MH_DTD_PRODUCT_W-1:0] product,
    input  wire [  `MH_DTD_SHIFT_W-1:0] shift,
    output wire [  `MH_DTD_POWER_W-1:0] power_next
);

  localparam integer PowerW = `MH_DTD_POWER_W;
  localparam integer ProductW = `MH_DTD_PRODUCT_W;

  // Stage registers
  reg signed [  PowerW-1:0] power_1_reg;
  reg signed [  PowerW-1:0] leak_1_reg;
  reg signed [ProductW-1:0] product_1_reg;
  reg signed [  PowerW-1:0] kept_2_reg;
  reg signed [ProductW-1:0] product_2_reg;
  reg signed [  PowerW-1:0] power_3_reg;

  // Shift out the leak
  always @(posedge clk) begin
    power_1_reg   <= power;
    leak_1_reg    <= $signed(power) >>> shift;
    product_1_reg <= product;
  end

  // Subtract the leak
  always @(posedge clk) begin
    kept_2_reg    <= power_1_reg - leak_1_reg;
    product_2_reg <= product_1_reg;
  end

  // Add the new product
  always @(posedge clk) begin
    power_3_reg <= kept_2_reg + {{(PowerW - ProductW) {product_2_reg[ProductW-1]}}, product_2_reg};
  end

  assign power_next = power_3_reg;

endmodule
