// Detector, NLP and tone configuration registers

`include "mh_defs.vh"

module mh_regs_tail (
    input wire clk,
    input wire rst_n,
    input wire frame_accept,

    input wire                      write_done,
    input wire [`MH_APB_ADDR_W-1:0] addr,
    input wire [`MH_APB_DATA_W-1:0] write_data,

    output reg                      read_hit,
    output reg [`MH_APB_DATA_W-1:0] read_data,

    output wire [31:0] cfg_dtd_geigel,
    output wire [31:0] cfg_dtd_ncc,
    output wire [31:0] cfg_epc_detect,
    output wire [31:0] cfg_epc_boost,
    output wire [31:0] cfg_diverge,
    output wire [31:0] cfg_fine_step,
    output wire [31:0] cfg_fine_rise,
    output wire [31:0] cfg_nlp_gate,
    output wire [31:0] cfg_nlp_ramp,
    output wire [31:0] cfg_nlp_background,
    output wire [31:0] cfg_nlp_cng,
    output wire [31:0] cfg_tone_coef,
    output wire [31:0] cfg_tone_block,
    output wire [31:0] cfg_tone_level,
    output wire [31:0] cfg_tone_timing,
    output wire [31:0] cfg_tone_rot_nb,
    output wire [31:0] cfg_tone_rot_wb,
    output wire [31:0] cfg_tone_release,
    output wire [31:0] cfg_tone_sine
);

  localparam integer DataW = `MH_APB_DATA_W;
  localparam integer AddrW = `MH_APB_ADDR_W;
  localparam integer Count = 19;

  // Register indices
  localparam integer DtdGeigel = 0;
  localparam integer DtdNcc = 1;
  localparam integer EpcDetect = 2;
  localparam integer EpcBoost = 3;
  localparam integer Diverge = 4;
  localparam integer NlpGate = 5;
  localparam integer NlpRamp = 6;
  localparam integer NlpBackground = 7;
  localparam integer NlpCng = 8;
  localparam integer ToneCoef = 9;
  localparam integer ToneBlock = 10;
  localparam integer ToneLevel = 11;
  localparam integer ToneTiming = 12;
  localparam integer ToneRotNb = 13;
  localparam integer ToneRotWb = 14;
  localparam integer ToneRelease = 15;
  localparam integer ToneSine = 16;
  localparam integer FineStep = 17;
  localparam integer FineRise = 18;

  // Addresses, field masks and reset values, index 0 in the low bits
  localparam [Count*AddrW-1:0] Addresses = {
    `MH_REG_FINE_RISE,
    `MH_REG_FINE_STEP,
    `MH_REG_TONE_SINE,
    `MH_REG_TONE_RELEASE,
    `MH_REG_TONE_ROT_WB,
    `MH_REG_TONE_ROT_NB,
    `MH_REG_TONE_TIMING,
    `MH_REG_TONE_LEVEL,
    `MH_REG_TONE_BLOCK,
    `MH_REG_TONE_COEF,
    `MH_REG_NLP_CNG,
    `MH_REG_NLP_BACKGROUND,
    `MH_REG_NLP_RAMP,
    `MH_REG_NLP_GATE,
    `MH_REG_DIVERGE,
    `MH_REG_EPC_BOOST,
    `MH_REG_EPC_DETECT,
    `MH_REG_DTD_NCC,
    `MH_REG_DTD_GEIGEL
  };

  localparam [Count*DataW-1:0] Masks = {
    `MH_MASK_FINE_RISE,
    `MH_MASK_FINE_STEP,
    `MH_MASK_TONE_SINE,
    `MH_MASK_TONE_RELEASE,
    `MH_MASK_TONE_ROT_WB,
    `MH_MASK_TONE_ROT_NB,
    `MH_MASK_TONE_TIMING,
    `MH_MASK_TONE_LEVEL,
    `MH_MASK_TONE_BLOCK,
    `MH_MASK_TONE_COEF,
    `MH_MASK_NLP_CNG,
    `MH_MASK_NLP_BACKGROUND,
    `MH_MASK_NLP_RAMP,
    `MH_MASK_NLP_GATE,
    `MH_MASK_DIVERGE,
    `MH_MASK_EPC_BOOST,
    `MH_MASK_EPC_DETECT,
    `MH_MASK_DTD_NCC,
    `MH_MASK_DTD_GEIGEL
  };

  localparam [Count*DataW-1:0] Resets = {
    `MH_RESET_FINE_RISE,
    `MH_RESET_FINE_STEP,
    `MH_RESET_TONE_SINE,
    `MH_RESET_TONE_RELEASE,
    `MH_RESET_TONE_ROT_WB,
    `MH_RESET_TONE_ROT_NB,
    `MH_RESET_TONE_TIMING,
    `MH_RESET_TONE_LEVEL,
    `MH_RESET_TONE_BLOCK,
    `MH_RESET_TONE_COEF,
    `MH_RESET_NLP_CNG,
    `MH_RESET_NLP_BACKGROUND,
    `MH_RESET_NLP_RAMP,
    `MH_RESET_NLP_GATE,
    `MH_RESET_DIVERGE,
    `MH_RESET_EPC_BOOST,
    `MH_RESET_EPC_DETECT,
    `MH_RESET_DTD_NCC,
    `MH_RESET_DTD_GEIGEL
  };

  reg [Count*DataW-1:0] shadow_reg;
  reg [Count*DataW-1:0] active_reg;

  integer index;

  // Write the shadows and copy them at the strobe
  genvar word;
  generate
    for (word = 0; word < Count; word = word + 1) begin : g_word
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_reg[word*DataW+:DataW] <= Resets[word*DataW+:DataW];
        end else if (write_done && addr == Addresses[word*AddrW+:AddrW]) begin
          shadow_reg[word*DataW+:DataW] <= write_data & Masks[word*DataW+:DataW];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          active_reg[word*DataW+:DataW] <= Resets[word*DataW+:DataW];
        end else if (frame_accept) begin
          active_reg[word*DataW+:DataW] <= shadow_reg[word*DataW+:DataW];
        end
      end
    end
  endgenerate

  // Read back the shadows
  always @(*) begin
    read_hit  = 1'b0;
    read_data = {DataW{1'b0}};
    for (index = 0; index < Count; index = index + 1) begin
      if (addr == Addresses[index*AddrW+:AddrW]) begin
        read_hit  = 1'b1;
        read_data = shadow_reg[index*DataW+:DataW];
      end
    end
  end

  // Drive the active configuration
  assign cfg_dtd_geigel = active_reg[DtdGeigel*DataW+:DataW];
  assign cfg_dtd_ncc = active_reg[DtdNcc*DataW+:DataW];
  assign cfg_epc_detect = active_reg[EpcDetect*DataW+:DataW];
  assign cfg_epc_boost = active_reg[EpcBoost*DataW+:DataW];
  assign cfg_diverge = active_reg[Diverge*DataW+:DataW];
  assign cfg_fine_step = active_reg[FineStep*DataW+:DataW];
  assign cfg_fine_rise = active_reg[FineRise*DataW+:DataW];
  assign cfg_nlp_gate = active_reg[NlpGate*DataW+:DataW];
  assign cfg_nlp_ramp = active_reg[NlpRamp*DataW+:DataW];
  assign cfg_nlp_background = active_reg[NlpBackground*DataW+:DataW];
  assign cfg_nlp_cng = active_reg[NlpCng*DataW+:DataW];
  assign cfg_tone_coef = active_reg[ToneCoef*DataW+:DataW];
  assign cfg_tone_block = active_reg[ToneBlock*DataW+:DataW];
  assign cfg_tone_level = active_reg[ToneLevel*DataW+:DataW];
  assign cfg_tone_timing = active_reg[ToneTiming*DataW+:DataW];
  assign cfg_tone_rot_nb = active_reg[ToneRotNb*DataW+:DataW];
  assign cfg_tone_rot_wb = active_reg[ToneRotWb*DataW+:DataW];
  assign cfg_tone_release = active_reg[ToneRelease*DataW+:DataW];
  assign cfg_tone_sine = active_reg[ToneSine*DataW+:DataW];

endmodule
