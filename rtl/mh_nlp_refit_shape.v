// Comfort-noise autocorrelation average

`include "mh_defs.vh"

module mh_nlp_refit_shape #(
    parameter integer NUM_CHANNELS = 32
) (
    input wire clk,
    input wire rst_n,

    // Block of the refit
    input  wire                                       load,
    input  wire [                       `MH_CH_W-1:0] load_channel,
    input  wire [`MH_NLP_ACF_W*(`MH_NLP_ORDER+1)-1:0] load_acf,
    input  wire                                       load_shaped,
    input  wire [                `MH_NLP_POWER_W-1:0] load_bg,
    output wire                                       shaped,
    output wire                                       level_zero,

    // Steps, one lag per cycle from lag 0
    input  wire                                       check,
    input  wire                                       normalize,
    input  wire                                       store,
    input  wire [                  `MH_NLP_LAG_W-1:0] lag,
    output wire [`MH_NLP_AVG_W*(`MH_NLP_ORDER+1)-1:0] average,

    // Smoothed level, read and written in word 7 of the channel
    input  wire                       level_read,
    input  wire                       level_write,
    output wire [`MH_NLP_POWER_W-1:0] level
);

  localparam integer ChW = `MH_CH_W;
  localparam integer Lags = `MH_NLP_ORDER + 1;
  localparam integer AcfW = `MH_NLP_ACF_W;
  localparam integer LagW = `MH_NLP_LAG_W;
  localparam integer LeadW = 6;
  localparam integer NormTop = 22;
  localparam integer NormW = 25;
  localparam integer AlignW = AcfW + NormTop;
  localparam integer AvgW = `MH_NLP_AVG_W;
  localparam integer DiffW = NormW + 1;
  localparam integer AvgShift = 3;
  localparam integer LevelW = `MH_NLP_POWER_W;
  localparam integer LevelDiffW = LevelW + 1;
  localparam integer LevelShift = 2;
  localparam integer RamW = LevelW;
  localparam [LagW-1:0] LevelWord = 3'd7;
  localparam integer Depth = NUM_CHANNELS << LagW;
  localparam integer AddrW = $clog2(Depth);

  integer                      slot;

  // Block
  reg         [       ChW-1:0] channel_reg;
  reg         [ Lags*AcfW-1:0] acf_reg;
  reg                          shaped_reg;
  reg                          keep_reg;
  reg         [     LeadW-1:0] lead_reg;
  reg         [     NormW-1:0] block_reg;
  reg                          block_valid_reg;

  // RAM port
  wire        [      LagW-1:0] word;
  wire        [  ChW+LagW-1:0] addr_full;
  wire        [     AddrW-1:0] addr;
  wire        [      RamW-1:0] stored;
  reg         [      RamW-1:0] store_data;

  // Level fold
  reg         [    LevelW-1:0] bg_reg;
  reg         [    LevelW-1:0] level_reg;
  reg         [    LevelW-1:0] level_base_reg;
  reg         [    LevelW-1:0] level_step_reg;
  reg                          level_valid_reg;
  reg                          level_blend_reg;

  // Difference stage
  wire signed [      AvgW-1:0] old_value;
  reg signed  [      AvgW-1:0] base_reg;
  reg signed  [     DiffW-1:0] diff_reg;
  reg                          blend_valid_reg;

  // Sum stage
  reg         [ Lags*AvgW-1:0] average_reg;

  // Keep only the live bits. The alignment drops the bits above r[i], and the
  // sum stays between the old value and the block lag, so its top bits repeat
  // the sign. A quarter of the level difference fits the level's own width,
  // and the level is added modulo its width.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [    AlignW-1:0] aligned;
  wire signed [     DiffW-1:0] step;
  wire signed [     DiffW-1:0] blended;
  wire signed [LevelDiffW-1:0] level_step;
  /* verilator lint_on UNUSEDSIGNAL */

  // Leading one of R[0]
  function [LeadW-1:0] lead_index;
    input [AcfW-1:0] value;
    integer bit_index;
    begin
      lead_index = {LeadW{1'b0}};
      for (bit_index = 0; bit_index < AcfW; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead_index = bit_index[LeadW-1:0];
        end
      end
    end
  endfunction

  // Latch the block
  // A sum of squares is never negative, so a negative R[0] is taken as zero.
  assign level_zero = acf_reg[AcfW-1] || (acf_reg[AcfW-1:0] == {AcfW{1'b0}});

  always @(posedge clk) begin
    if (load) begin
      channel_reg <= load_channel;
      acf_reg     <= load_acf;
      shaped_reg  <= load_shaped;
    end else if (normalize) begin
      acf_reg <= {{AcfW{1'b0}}, acf_reg[Lags*AcfW-1:AcfW]};
    end
    if (check) begin
      lead_reg <= lead_index(acf_reg[AcfW-1:0]);
      keep_reg <= level_zero;
    end
  end

  // Normalize one lag per cycle
  // R[i] << 22 >>> lead equals the right shift by lead - 22 for a large R[0]
  // and the exact left shift by 22 - lead for a small one.
  assign aligned = $signed({acf_reg[AcfW-1:0], {NormTop{1'b0}}}) >>> lead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      block_valid_reg <= 1'b0;
      blend_valid_reg <= 1'b0;
    end else begin
      block_valid_reg <= normalize;
      blend_valid_reg <= block_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (normalize) begin
      block_reg <= aligned[NormW-1:0];
    end
  end

  // Address one lag of the channel, or its level
  assign word = (level_read || level_write) ? LevelWord : lag;
  assign addr_full = {channel_reg, word};
  assign addr = addr_full[AddrW-1:0];

  always @(*) begin
    store_data = {RamW{1'b0}};
    for (slot = 0; slot < Lags; slot = slot + 1) begin
      if (lag == slot[LagW-1:0]) begin
        store_data = {{(RamW - AvgW) {1'b0}}, average_reg[slot*AvgW+:AvgW]};
      end
    end
    if (level_write) begin
      store_data = level_reg;
    end
  end

  mh_ram_sp #(
      .DEPTH(Depth),
      .WIDTH(RamW)
  ) u_average (
      .clk(clk),
      .en(((normalize || level_read) && shaped_reg) || store || level_write),
      .we(store || level_write),
      .addr(addr),
      .wdata(store_data),
      .rdata(stored)
  );

  // Take the difference to the stored average
  // A channel without an average starts from zero and takes the whole block,
  // and a silent block adds nothing.
  assign old_value = shaped_reg ? $signed(stored[AvgW-1:0]) : {AvgW{1'b0}};

  always @(posedge clk) begin
    if (block_valid_reg) begin
      base_reg <= old_value;
      diff_reg <= keep_reg ? {DiffW{1'b0}} : $signed(
          {block_reg[NormW-1], block_reg}
      ) - $signed(
          {{(DiffW - AvgW) {old_value[AvgW-1]}}, old_value}
      );
    end
  end

  // Add the shifted difference
  assign step = shaped_reg ? (diff_reg >>> AvgShift) : diff_reg;
  assign blended = $signed({{(DiffW - AvgW) {base_reg[AvgW-1]}}, base_reg}) + step;

  always @(posedge clk) begin
    if (blend_valid_reg) begin
      average_reg <= {blended[AvgW-1:0], average_reg[Lags*AvgW-1:AvgW]};
    end
  end

  // Fold the block's level into the smoothed level
  // A channel without an average takes the block's level as it stands.
  always @(posedge clk) begin
    if (!rst_n) begin
      level_valid_reg <= 1'b0;
      level_blend_reg <= 1'b0;
    end else begin
      level_valid_reg <= level_read && shaped_reg;
      level_blend_reg <= level_valid_reg;
    end
  end

  assign level_step = ($signed({1'b0, bg_reg}) - $signed({1'b0, stored})) >>> LevelShift;

  always @(posedge clk) begin
    if (load) begin
      bg_reg    <= load_bg;
      level_reg <= load_bg;
    end else if (level_blend_reg) begin
      level_reg <= level_base_reg + level_step_reg;
    end
    if (level_valid_reg) begin
      level_base_reg <= stored;
      level_step_reg <= level_step[LevelW-1:0];
    end
  end

  assign shaped  = shaped_reg;
  assign average = average_reg;
  assign level   = level_reg;

endmodule
