// Detector mantissa and log2

`include "mh_defs.vh"

module mh_dtd_mant (
    input  wire                       clk,
    input  wire [`MH_DTD_POWER_W-1:0] value,
    output wire [ `MH_DTD_MANT_W-1:0] mant,
    output wire [ `MH_DTD_LEAD_W-1:0] lead,
    output wire                       zero,
    output wire [   `MH_DTD_LG_W-1:0] lg
);

  localparam integer PowerW = `MH_DTD_POWER_W;
  localparam integer MantW = `MH_DTD_MANT_W;
  localparam integer LeadW = `MH_DTD_LEAD_W;
  localparam integer LgW = `MH_DTD_LG_W;
  localparam integer FractionW = 10;
  localparam integer IndexW = 6;
  localparam integer IndexLsb = MantW - 1 - IndexW;
  localparam integer AlignW = PowerW + MantW - 1;
  localparam [PowerW-1:0] One = 1;

  // Leading one
  reg  [PowerW-1:0] value_1_reg;
  reg  [ LeadW-1:0] lead_1_reg;
  reg               zero_1_reg;

  // Mantissa
  reg  [ MantW-1:0] mant_2_reg;
  reg  [ LeadW-1:0] lead_2_reg;
  reg               zero_2_reg;

  // Log2 in Q6.10
  reg  [   LgW-1:0] lg_3_reg;

  // The shift leaves the mantissa in the low bits, so the bits above it are
  // always zero and are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AlignW-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */

  // Index of the most significant one
  function [LeadW-1:0] lead_index;
    input [PowerW-1:0] bits;
    integer bit_index;
    begin
      lead_index = {LeadW{1'b0}};
      for (bit_index = 0; bit_index < PowerW; bit_index = bit_index + 1) begin
        if (bits[bit_index]) begin
          lead_index = bit_index[LeadW-1:0];
        end
      end
    end
  endfunction

  // Fraction of log2 at the middle of each mantissa interval
  function [FractionW-1:0] log2_table;
    input [IndexW-1:0] index;
    begin
      case (index)
        6'd0: log2_table = 10'd11;
        6'd1: log2_table = 10'd34;
        6'd2: log2_table = 10'd57;
        6'd3: log2_table = 10'd79;
        6'd4: log2_table = 10'd100;
        6'd5: log2_table = 10'd122;
        6'd6: log2_table = 10'd143;
        6'd7: log2_table = 10'd164;
        6'd8: log2_table = 10'd184;
        6'd9: log2_table = 10'd204;
        6'd10: log2_table = 10'd224;
        6'd11: log2_table = 10'd244;
        6'd12: log2_table = 10'd264;
        6'd13: log2_table = 10'd283;
        6'd14: log2_table = 10'd302;
        6'd15: log2_table = 10'd320;
        6'd16: log2_table = 10'd339;
        6'd17: log2_table = 10'd357;
        6'd18: log2_table = 10'd375;
        6'd19: log2_table = 10'd393;
        6'd20: log2_table = 10'd411;
        6'd21: log2_table = 10'd428;
        6'd22: log2_table = 10'd445;
        6'd23: log2_table = 10'd462;
        6'd24: log2_table = 10'd479;
        6'd25: log2_table = 10'd495;
        6'd26: log2_table = 10'd512;
        6'd27: log2_table = 10'd528;
        6'd28: log2_table = 10'd544;
        6'd29: log2_table = 10'd560;
        6'd30: log2_table = 10'd576;
        6'd31: log2_table = 10'd591;
        6'd32: log2_table = 10'd607;
        6'd33: log2_table = 10'd622;
        6'd34: log2_table = 10'd637;
        6'd35: log2_table = 10'd652;
        6'd36: log2_table = 10'd667;
        6'd37: log2_table = 10'd681;
        6'd38: log2_table = 10'd696;
        6'd39: log2_table = 10'd710;
        6'd40: log2_table = 10'd724;
        6'd41: log2_table = 10'd738;
        6'd42: log2_table = 10'd752;
        6'd43: log2_table = 10'd766;
        6'd44: log2_table = 10'd780;
        6'd45: log2_table = 10'd793;
        6'd46: log2_table = 10'd807;
        6'd47: log2_table = 10'd820;
        6'd48: log2_table = 10'd833;
        6'd49: log2_table = 10'd846;
        6'd50: log2_table = 10'd859;
        6'd51: log2_table = 10'd872;
        6'd52: log2_table = 10'd885;
        6'd53: log2_table = 10'd898;
        6'd54: log2_table = 10'd910;
        6'd55: log2_table = 10'd922;
        6'd56: log2_table = 10'd935;
        6'd57: log2_table = 10'd947;
        6'd58: log2_table = 10'd959;
        6'd59: log2_table = 10'd971;
        6'd60: log2_table = 10'd983;
        6'd61: log2_table = 10'd995;
        6'd62: log2_table = 10'd1007;
        default: log2_table = 10'd1018;
      endcase
    end
  endfunction

  // Find the leading one, taking zero as one
  always @(posedge clk) begin
    zero_1_reg  <= (value == {PowerW{1'b0}});
    value_1_reg <= (value == {PowerW{1'b0}}) ? One : value;
    lead_1_reg  <= lead_index(value);
  end

  // Align the mantissa to [2^15, 2^16)
  assign aligned = {value_1_reg, {(MantW - 1) {1'b0}}} >> lead_1_reg;

  always @(posedge clk) begin
    mant_2_reg <= aligned[MantW-1:0];
    lead_2_reg <= lead_1_reg;
    zero_2_reg <= zero_1_reg;
  end

  // Look up the fraction
  always @(posedge clk) begin
    lg_3_reg <= {lead_2_reg, log2_table(mant_2_reg[IndexLsb+:IndexW])};
  end

  assign mant = mant_2_reg;
  assign lead = lead_2_reg;
  assign zero = zero_2_reg;
  assign lg   = lg_3_reg;

endmodule
