// Single-port RAM, ASAP7 macro body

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

  // Small arrays take the 256x64 macro, large ones the 2048x39 macro
  localparam integer AddrW = $clog2(DEPTH);
  localparam UseSmall = (DEPTH <= 1024) && (WIDTH <= 64);
  localparam integer MacroDepth = UseSmall ? 256 : 2048;
  localparam integer MacroAddrW = UseSmall ? 8 : 11;
  localparam integer MacroWidth = UseSmall ? 64 : 39;
  localparam integer Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam integer Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam integer RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam integer LineW = Columns * MacroWidth;

  // Split the address into macro row and macro word
  wire [AddrW+MacroAddrW-1:0] addr_wide = {{MacroAddrW{1'b0}}, addr};
  wire [MacroAddrW-1:0] macro_addr = addr_wide[MacroAddrW-1:0];
  wire [RowW-1:0] row = addr_wide[MacroAddrW+RowW-1:MacroAddrW];
  wire read = en & ~we;

  // Pad the write data to whole macros
  wire [LineW-1:0] line_wdata = {{(LineW - WIDTH) {1'b0}}, wdata};

  // Macros
  wire [LineW-1:0] row_rdata[0:Rows-1];

  genvar row_index;
  genvar column;
  generate
    for (row_index = 0; row_index < Rows; row_index = row_index + 1) begin : g_row
      localparam [RowW-1:0] RowId = row_index;
      for (column = 0; column < Columns; column = column + 1) begin : g_column
        if (UseSmall) begin : g_small
          fakeram_256x64 u_ram (
              .clk(clk),
              .ce_in(en & (row == RowId)),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(line_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out(row_rdata[row_index][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_large
          fakeram7_2048x39 u_ram (
              .clk(clk),
              .ce_in(en & (row == RowId)),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(line_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out(row_rdata[row_index][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end
  endgenerate

  // Register the read row
  //
  // The wrapper has no reset. read_reg is loaded in every cycle, so it is known
  // from the first clock edge on, and hold_reg only carries data.
  reg read_reg;
  reg [RowW-1:0] row_reg;

  always @(posedge clk) begin
    read_reg <= read;
    if (read) begin
      row_reg <= row;
    end
  end

  // Hold the last read word in flops, because the macro output is not defined
  // after a write or an idle cycle.
  reg  [WIDTH-1:0] hold_reg;
  wire [LineW-1:0] selected = row_rdata[row_reg];

  assign rdata = read_reg ? selected[WIDTH-1:0] : hold_reg;

  always @(posedge clk) begin
    hold_reg <= rdata;
  end

endmodule
