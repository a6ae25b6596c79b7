// ASAP7 fakeram_256x64 model for gate-level runs

module fakeram_256x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [63:0] wd_in,
    output reg [63:0] rd_out
);

  localparam integer Words = 256;
  localparam integer Width = 64;

  reg [Width-1:0] memory[0:Words-1];
  integer word;

  // Clear every word to unknown
  task corrupt_all;
    begin
      for (word = 0; word < Words; word = word + 1) begin
        memory[word] = {Width{1'bx}};
      end
    end
  endtask

  // Read, write or corrupt
  //
  // The liberty times reads and writes only, so rd_out is made unknown after a
  // write or an idle cycle. An unknown control corrupts every word it may write.
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {Width{1'bx}};
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx) ? {Width{1'bx}} : memory[addr_in];
    end else if (we_in === 1'b0) begin
      rd_out <= {Width{1'bx}};
    end else begin
      if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
        memory[addr_in] <= wd_in;
      end else if (^addr_in !== 1'bx) begin
        memory[addr_in] <= {Width{1'bx}};
      end else begin
        corrupt_all;
      end
      rd_out <= {Width{1'bx}};
    end
  end

endmodule
