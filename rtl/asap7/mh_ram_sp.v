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

  localparam integer AddrW = $clog2(DEPTH);
  localparam integer MacroDepth = 2048;
  localparam integer MacroAddrW = 11;
  localparam integer MacroWidth = 39;
  localparam integer Macros = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam integer SelectW = (Macros > 1) ? $clog2(Macros) : 1;
  localparam integer PadW = MacroWidth - WIDTH;

  // Split the address into macro select and macro word
  wire [AddrW+MacroAddrW-1:0] addr_wide = {{MacroAddrW{1'b0}}, addr};
  wire [MacroAddrW-1:0] macro_addr = addr_wide[MacroAddrW-1:0];
  wire [SelectW-1:0] select = addr_wide[MacroAddrW+SelectW-1:MacroAddrW];
  wire read = en & ~we;

  // Tie unused data bits to zero
  wire [MacroWidth-1:0] macro_wdata;
  generate
    if (PadW > 0) begin : g_pad
      assign macro_wdata = {{PadW{1'b0}}, wdata};
    end else begin : g_full
      assign macro_wdata = wdata;
    end
  endgenerate

  // Macros
  wire [MacroWidth-1:0] macro_rdata[0:Macros-1];

  genvar index;
  generate
    for (index = 0; index < Macros; index = index + 1) begin : g_macro
      localparam [SelectW-1:0] MacroId = index;

      fakeram7_2048x39 u_ram (
          .clk(clk),
          .ce_in(en & (select == MacroId)),
          .we_in(we),
          .addr_in(macro_addr),
          .wd_in(macro_wdata),
          .rd_out(macro_rdata[index])
      );
    end
  endgenerate

  // Register the read select
  //
  // The wrapper has no reset. read_reg is loaded in every cycle, so it is known
  // from the first clock edge on, and hold_reg only carries data.
  reg read_reg;
  reg [SelectW-1:0] select_reg;

  always @(posedge clk) begin
    read_reg <= read;
    if (read) begin
      select_reg <= select;
    end
  end

  // Hold the last read word in flops, because the macro output is not defined
  // after a write or an idle cycle.
  reg [WIDTH-1:0] hold_reg;
  wire [MacroWidth-1:0] selected = macro_rdata[select_reg];

  assign rdata = read_reg ? selected[WIDTH-1:0] : hold_reg;

  always @(posedge clk) begin
    hold_reg <= rdata;
  end

endmodule
