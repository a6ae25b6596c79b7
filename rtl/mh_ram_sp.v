// Single-port RAM, simulation body

module mh_ram_sp #(
    parameter integer DEPTH = 8192,
    parameter integer WIDTH = 24
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Write, or read with one cycle of latency
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        memory[addr] <= wdata;
      end else begin
        rdata_reg <= memory[addr];
      end
    end
  end

  assign rdata = rdata_reg;

endmodule
