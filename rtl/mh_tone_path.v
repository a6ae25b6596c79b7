// Tone disabler Goertzel path

`include "mh_defs.vh"

module mh_tone_path (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [ `MH_TONE_STEP_W-1:0] step,
    input  wire [ `MH_TONE_WORD_W-1:0] context_word,
    input  wire                        load_state,
    input  wire                        load_energy,
    input  wire                        load_phasor,
    input  wire [    `MH_SAMPLE_W-1:0] sample,
    input  wire [`MH_TONE_FIELD_W-1:0] coef,
    input  wire [`MH_TONE_FIELD_W-1:0] sine,
    input  wire [`MH_TONE_COUNT_W-1:0] block,
    input  wire [`MH_TONE_FIELD_W-1:0] level_abs,
    input  wire [`MH_TONE_FIELD_W-1:0] level_rel,
    input  wire [`MH_TONE_FIELD_W-1:0] rot_cos,
    input  wire [`MH_TONE_FIELD_W-1:0] rot_sin,
    input  wire [`MH_TONE_COUNT_W-1:0] min_blocks,
    input  wire [`MH_TONE_COUNT_W-1:0] rev_min,
    input  wire [`MH_TONE_COUNT_W-1:0] rev_max,
    input  wire                        block_end,
    output wire [ `MH_TONE_WORD_W-1:0] state_word,
    output wire [ `MH_TONE_WORD_W-1:0] energy_word,
    output wire [ `MH_TONE_WORD_W-1:0] phasor_word,
    output wire                        signal,
    output wire                        detected,
    output wire                        reversed
);

  localparam integer StepW = `MH_TONE_STEP_W;
  localparam integer WordW = `MH_TONE_WORD_W;
  localparam integer SampleW = `MH_SAMPLE_W;
  localparam integer FieldW = `MH_TONE_FIELD_W;
  localparam integer CountW = `MH_TONE_COUNT_W;
  localparam integer StateW = 24;
  localparam integer EnergyW = 38;
  localparam integer SquareW = 31;
  localparam integer MulW = 25;
  localparam integer ProdW = 2 * MulW;
  localparam integer FeedbackW = 28;
  localparam integer FeedbackShift = 14;
  localparam integer HoldW = 32;
  localparam integer Rot2W = 34;
  localparam integer Rot2ShiftW = 18;
  localparam integer Rot2Shift = 15;
  localparam integer PowerW = 48;
  localparam integer PowerSplit = 10;
  localparam integer GainShift = 14;
  localparam integer RealShift = 15;
  localparam integer CrossSplit = 24;
  localparam integer ReW = 40;
  localparam integer ReFullW = 41;
  localparam integer ShiftW = 5;
  localparam integer BitlenW = 6;
  localparam [BitlenW-1:0] ZBits = 6'd15;
  localparam integer TurnW = 33;
  localparam integer TurnSplit = 16;
  localparam integer TurnHighW = TurnW - TurnSplit;
  localparam integer PartW = 42;
  localparam integer GainUpperW = 39;
  localparam integer GainW = GainUpperW + CrossSplit;
  localparam integer StrongShift = 17;
  localparam integer AbsNW = 24;
  localparam integer AbsNNW = 32;
  localparam integer RelNW = 24;
  localparam integer EnergySplit = 19;
  localparam integer EnergyHighW = EnergyW - EnergySplit;
  localparam integer LimitLowW = RelNW + EnergySplit;
  localparam integer LimitW = 62;
  localparam integer LimitUpperW = LimitW - EnergySplit;
  localparam integer RelShift = 3;
  localparam integer RelW = GainW + RelShift;
  localparam integer RelSplit = 33;
  localparam integer FlipLowW = 34;
  localparam integer FlipW = 36;
  localparam integer LoudShift = 4;
  localparam integer PadPhasorW = WordW - 2 * FieldW - CountW;
  localparam integer PadFieldW = StateW - FieldW;
  localparam integer PadCountW = StateW - CountW;
  localparam integer PadTurnW = StateW - TurnSplit;

  localparam [CountW-1:0] CountMax = {CountW{1'b1}};
  localparam [StateW-1:0] StateMax = {1'b0, {(StateW - 1) {1'b1}}};
  localparam [StateW-1:0] StateMin = {1'b1, {(StateW - 1) {1'b0}}};
  localparam [HoldW-1:0] HoldRound = 32'd16384;
  localparam [Rot2W-1:0] Rot2Round = 34'd16384;

  // Multiplier operations, each named by the step that issues it
  // A product lands in prod_reg two steps after its issue, and a register
  // loaded from it can be an operand three steps after the issue.
  localparam [StepW-1:0] OpAbsN = 6'd1;
  localparam [StepW-1:0] OpRotCosCos = 6'd2;
  localparam [StepW-1:0] OpRotSinSin = 6'd3;
  localparam [StepW-1:0] OpFeedback = 6'd4;
  localparam [StepW-1:0] OpSquare = 6'd5;
  localparam [StepW-1:0] OpRotCosSin = 6'd6;
  localparam [StepW-1:0] OpPower1 = 6'd7;
  localparam [StepW-1:0] OpPower2 = 6'd8;
  localparam [StepW-1:0] OpCross = 6'd9;
  localparam [StepW-1:0] OpReal = 6'd10;
  localparam [StepW-1:0] OpImag = 6'd11;
  localparam [StepW-1:0] OpTurnRealCos = 6'd12;
  localparam [StepW-1:0] OpTurnImagSin = 6'd13;
  localparam [StepW-1:0] OpTurnRealSin = 6'd14;
  localparam [StepW-1:0] OpTurnImagCos = 6'd15;
  localparam [StepW-1:0] OpRelN = 6'd16;
  localparam [StepW-1:0] OpCrossHigh = 6'd17;
  localparam [StepW-1:0] OpCrossLow = 6'd18;
  localparam [StepW-1:0] OpAbsNN = 6'd19;
  localparam [StepW-1:0] OpLimitLow = 6'd20;
  localparam [StepW-1:0] OpLimitHigh = 6'd21;
  localparam [StepW-1:0] OpFlipRealLow = 6'd22;
  localparam [StepW-1:0] OpFlipImagLow = 6'd23;
  localparam [StepW-1:0] OpFlipRealHigh = 6'd24;
  localparam [StepW-1:0] OpFlipImagHigh = 6'd25;
  localparam [StepW-1:0] OpNone = {StepW{1'b1}};

  // Steps without a product
  localparam [StepW-1:0] StepBase = 6'd5;
  localparam [StepW-1:0] StepRotate = 6'd9;
  localparam [StepW-1:0] StepLoud = 6'd10;
  localparam [StepW-1:0] StepMagnitude = 6'd14;
  localparam [StepW-1:0] StepShift = 6'd15;
  localparam [StepW-1:0] StepNormalize = 6'd16;
  localparam [StepW-1:0] StepGain = 6'd21;
  localparam [StepW-1:0] StepStrong = 6'd22;
  localparam [StepW-1:0] StepRelSplit = 6'd24;
  localparam [StepW-1:0] StepQualify = 6'd25;
  localparam [StepW-1:0] StepTrack = 6'd28;

  // Context of the path
  reg signed  [     StateW-1:0] s1_reg;
  reg signed  [     StateW-1:0] s2_reg;
  reg         [    EnergyW-1:0] energy_reg;
  reg         [     CountW-1:0] run_reg;
  reg                           weak_reg;
  reg         [     FieldW-1:0] prev_real_reg;
  reg         [     FieldW-1:0] prev_imag_reg;
  reg         [     CountW-1:0] since_reg;

  // Multiplier
  reg         [      StepW-1:0] mul_op_reg;
  reg         [      StepW-1:0] prod_op_reg;
  reg signed  [       MulW-1:0] mul_a_reg;
  reg signed  [       MulW-1:0] mul_b_reg;
  reg signed  [      ProdW-1:0] prod_reg;
  reg         [       MulW-1:0] mul_a_next;
  reg         [       MulW-1:0] mul_b_next;

  // Products kept for later steps
  reg         [      HoldW-1:0] hold_reg;
  reg         [     FieldW-1:0] rot2_cos_reg;
  reg         [     FieldW-1:0] rot2_sin_reg;
  reg         [     FieldW-1:0] turn_cos_reg;
  reg         [     FieldW-1:0] turn_sin_reg;
  reg         [      AbsNW-1:0] abs_n_reg;
  reg         [     AbsNNW-1:0] abs_nn_reg;
  reg         [      RelNW-1:0] rel_n_reg;
  reg         [     PowerW-1:0] power_reg;
  reg         [     PowerW-1:0] cross_reg;
  reg signed  [        ReW-1:0] real_reg;
  reg signed  [        ReW-1:0] imag_reg;
  reg         [      TurnW-1:0] turn_real_reg;
  reg         [      TurnW-1:0] turn_imag_reg;
  reg         [      PartW-1:0] high_reg;
  reg         [      PartW-1:0] low_reg;
  reg         [      GainW-1:0] gain_reg;
  reg         [     LimitW-1:0] limit_reg;

  // Phasor and tests
  reg         [        ReW-1:0] magnitude_reg;
  reg         [     ShiftW-1:0] shift_reg;
  reg         [     FieldW-1:0] z_real_reg;
  reg         [     FieldW-1:0] z_imag_reg;
  reg         [   FlipLowW-1:0] flip_low_reg;
  reg         [      FlipW-1:0] flip_high_reg;
  reg                           flip_reg;
  reg                           loud_reg;
  reg                           strong_reg;
  reg                           rel_high_greater_reg;
  reg                           rel_high_equal_reg;
  reg                           rel_low_at_least_reg;
  reg                           qualify_reg;
  reg                           signal_reg;
  reg                           detected_reg;
  reg                           reversed_reg;

  // Intermediate values
  reg         [  FeedbackW-1:0] base_reg;
  wire        [  FeedbackW-1:0] state_sum;
  wire                          state_fits;
  wire        [     StateW-1:0] state_next;
  wire        [LimitUpperW-1:0] limit_upper;
  wire        [       RelW-1:0] rel_left;
  wire        [       RelW-1:0] rel_right;
  wire        [    BitlenW-1:0] bitlen;
  wire                          rel;

  // Drop the bits that the value ranges leave empty. The Goertzel sum drops
  // its carry bit, the rotation rounding keeps bits 32 to 15, and re, G and
  // the shifted phasor fit their fields.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [    FeedbackW:0] state_carry;
  wire        [      Rot2W-1:0] rot2_cos_full;
  wire        [      Rot2W-1:0] rot2_sin_full;
  wire        [    ReFullW-1:0] real_full;
  wire        [      PartW-1:0] gain_upper;
  wire        [    BitlenW-1:0] shift_full;
  wire signed [        ReW-1:0] real_shifted;
  wire signed [        ReW-1:0] imag_shifted;
  wire        [      FlipW-1:0] flip_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [     CountW-1:0] min_run;

  // Tracking decisions
  reg         [     CountW-1:0] run_next;
  reg                           weak_next;
  reg         [     CountW-1:0] since_next;
  reg                           flip_found;
  reg                           in_window;
  wire        [     CountW-1:0] run_step;
  wire        [     CountW-1:0] since_step;

  // Extend a field to a multiplier operand
  function [MulW-1:0] signed_operand;
    input [FieldW-1:0] value;
    begin
      signed_operand = {{(MulW - FieldW) {value[FieldW-1]}}, value};
    end
  endfunction

  function [MulW-1:0] unsigned_operand;
    input [StateW-1:0] value;
    begin
      unsigned_operand = {{(MulW - StateW) {1'b0}}, value};
    end
  endfunction

  function [MulW-1:0] state_operand;
    input [StateW-1:0] value;
    begin
      state_operand = {{(MulW - StateW) {value[StateW-1]}}, value};
    end
  endfunction

  // Clamp a rounded rotation to 16 bits
  function [FieldW-1:0] saturate_rotation;
    input [Rot2ShiftW-1:0] value;
    begin
      if (value[Rot2ShiftW-1:FieldW-1] == {(Rot2ShiftW - FieldW + 1) {1'b0}}) begin
        saturate_rotation = value[FieldW-1:0];
      end else if (value[Rot2ShiftW-1:FieldW-1] == {(Rot2ShiftW - FieldW + 1) {1'b1}}) begin
        saturate_rotation = value[FieldW-1:0];
      end else if (value[Rot2ShiftW-1]) begin
        saturate_rotation = {1'b1, {(FieldW - 1) {1'b0}}};
      end else begin
        saturate_rotation = {1'b0, {(FieldW - 1) {1'b1}}};
      end
    end
  endfunction

  // Magnitude of a 40-bit value, 2^39 for the most negative one
  function [ReW-1:0] magnitude;
    input [ReW-1:0] value;
    begin
      magnitude = value[ReW-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // Number of significant bits
  function [BitlenW-1:0] bit_length;
    input [ReW-1:0] value;
    integer bit_index;
    begin
      bit_length = {BitlenW{1'b0}};
      for (bit_index = 0; bit_index < ReW; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_length = bit_index[BitlenW-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // Load the context
  always @(posedge clk) begin
    if (load_state) begin
      s1_reg <= context_word[StateW-1:0];
      s2_reg <= context_word[2*StateW-1:StateW];
    end else if (prod_op_reg == OpFeedback) begin
      s1_reg <= state_next;
      s2_reg <= s1_reg;
    end
  end

  always @(posedge clk) begin
    if (load_energy) begin
      energy_reg <= context_word[EnergyW-1:0];
    end else if (prod_op_reg == OpSquare) begin
      energy_reg <= energy_reg + {{(EnergyW - SquareW) {1'b0}}, prod_reg[SquareW-1:0]};
    end
  end

  always @(posedge clk) begin
    if (load_energy) begin
      run_reg  <= context_word[EnergyW+:CountW];
      weak_reg <= context_word[EnergyW+CountW];
    end else if ((step == StepTrack) && block_end) begin
      run_reg  <= run_next;
      weak_reg <= weak_next;
    end
  end

  always @(posedge clk) begin
    if (load_phasor) begin
      prev_real_reg <= context_word[FieldW-1:0];
      prev_imag_reg <= context_word[2*FieldW-1:FieldW];
      since_reg     <= context_word[2*FieldW+:CountW];
    end else if ((step == StepTrack) && block_end) begin
      since_reg <= since_next;
      if (qualify_reg) begin
        prev_real_reg <= z_real_reg;
        prev_imag_reg <= z_imag_reg;
      end
    end
  end

  // Select the operands of each step
  always @(*) begin
    mul_a_next = {MulW{1'b0}};
    mul_b_next = {MulW{1'b0}};
    case (step)
      OpAbsN: begin
        mul_a_next = unsigned_operand({{PadFieldW{1'b0}}, level_abs});
        mul_b_next = unsigned_operand({{PadCountW{1'b0}}, block});
      end
      OpRotCosCos: begin
        mul_a_next = signed_operand(rot_cos);
        mul_b_next = signed_operand(rot_cos);
      end
      OpRotSinSin: begin
        mul_a_next = signed_operand(rot_sin);
        mul_b_next = signed_operand(rot_sin);
      end
      OpFeedback: begin
        mul_a_next = signed_operand(coef);
        mul_b_next = state_operand(s1_reg);
      end
      OpSquare: begin
        mul_a_next = signed_operand(sample);
        mul_b_next = signed_operand(sample);
      end
      OpRotCosSin: begin
        mul_a_next = signed_operand(rot_cos);
        mul_b_next = signed_operand(rot_sin);
      end
      OpPower1: begin
        mul_a_next = state_operand(s1_reg);
        mul_b_next = state_operand(s1_reg);
      end
      OpPower2: begin
        mul_a_next = state_operand(s2_reg);
        mul_b_next = state_operand(s2_reg);
      end
      OpCross: begin
        mul_a_next = state_operand(s1_reg);
        mul_b_next = state_operand(s2_reg);
      end
      OpReal: begin
        mul_a_next = signed_operand(coef);
        mul_b_next = state_operand(s2_reg);
      end
      OpImag: begin
        mul_a_next = unsigned_operand({{PadFieldW{1'b0}}, sine});
        mul_b_next = state_operand(s2_reg);
      end
      OpTurnRealCos: begin
        mul_a_next = signed_operand(prev_real_reg);
        mul_b_next = signed_operand(turn_cos_reg);
      end
      OpTurnImagSin: begin
        mul_a_next = signed_operand(prev_imag_reg);
        mul_b_next = signed_operand(turn_sin_reg);
      end
      OpTurnRealSin: begin
        mul_a_next = signed_operand(prev_real_reg);
        mul_b_next = signed_operand(turn_sin_reg);
      end
      OpTurnImagCos: begin
        mul_a_next = signed_operand(prev_imag_reg);
        mul_b_next = signed_operand(turn_cos_reg);
      end
      OpCrossHigh: begin
        mul_a_next = signed_operand(coef);
        mul_b_next = state_operand(cross_reg[PowerW-1:CrossSplit]);
      end
      OpCrossLow: begin
        mul_a_next = signed_operand(coef);
        mul_b_next = unsigned_operand(cross_reg[CrossSplit-1:0]);
      end
      OpRelN: begin
        mul_a_next = unsigned_operand({{PadFieldW{1'b0}}, level_rel});
        mul_b_next = unsigned_operand({{PadCountW{1'b0}}, block});
      end
      OpAbsNN: begin
        mul_a_next = unsigned_operand(abs_n_reg);
        mul_b_next = unsigned_operand({{PadCountW{1'b0}}, block});
      end
      OpLimitLow: begin
        mul_a_next = unsigned_operand(rel_n_reg);
        mul_b_next =
            unsigned_operand({{(StateW - EnergySplit) {1'b0}}, energy_reg[EnergySplit-1:0]});
      end
      OpLimitHigh: begin
        mul_a_next = unsigned_operand(rel_n_reg);
        mul_b_next =
            unsigned_operand({{(StateW - EnergyHighW) {1'b0}}, energy_reg[EnergyW-1:EnergySplit]});
      end
      OpFlipRealLow: begin
        mul_a_next = signed_operand(z_real_reg);
        mul_b_next = unsigned_operand({{PadTurnW{1'b0}}, turn_real_reg[TurnSplit-1:0]});
      end
      OpFlipImagLow: begin
        mul_a_next = signed_operand(z_imag_reg);
        mul_b_next = unsigned_operand({{PadTurnW{1'b0}}, turn_imag_reg[TurnSplit-1:0]});
      end
      OpFlipRealHigh: begin
        mul_a_next = signed_operand(z_real_reg);
        mul_b_next = {
          {(MulW - TurnHighW) {turn_real_reg[TurnW-1]}}, turn_real_reg[TurnW-1:TurnSplit]
        };
      end
      OpFlipImagHigh: begin
        mul_a_next = signed_operand(z_imag_reg);
        mul_b_next = {
          {(MulW - TurnHighW) {turn_imag_reg[TurnW-1]}}, turn_imag_reg[TurnW-1:TurnSplit]
        };
      end
      default: begin
        mul_a_next = {MulW{1'b0}};
        mul_b_next = {MulW{1'b0}};
      end
    endcase
  end

  // Multiply
  always @(posedge clk) begin
    if (!rst_n) begin
      mul_op_reg  <= OpNone;
      prod_op_reg <= OpNone;
    end else begin
      mul_op_reg  <= step;
      prod_op_reg <= mul_op_reg;
    end
  end

  always @(posedge clk) begin
    mul_a_reg <= mul_a_next;
    mul_b_reg <= mul_b_next;
    prod_reg  <= mul_a_reg * mul_b_reg;
  end

  // Run the Goertzel recursion
  // The rounding bit enters as the carry of one adder, with sample - s2
  // formed a step earlier.
  assign state_carry = {base_reg, 1'b1} + {prod_reg[FeedbackShift+:FeedbackW], prod_reg[FeedbackShift-1]};
  assign state_sum = state_carry[FeedbackW:1];
  assign state_fits = (state_sum[FeedbackW-1:StateW-1] == {(FeedbackW - StateW + 1) {1'b0}})
      || (state_sum[FeedbackW-1:StateW-1] == {(FeedbackW - StateW + 1) {1'b1}});
  assign state_next = state_fits ? state_sum[StateW-1:0] :
      state_sum[FeedbackW-1] ? StateMin : StateMax;

  always @(posedge clk) begin
    if (step == StepBase) begin
      base_reg <= {{(FeedbackW - SampleW) {sample[SampleW-1]}}, sample}
          - {{(FeedbackW - StateW) {s2_reg[StateW-1]}}, s2_reg};
    end
  end

  // Round the two-block rotation
  // The rounding constant of rc^2 - rs^2 is added to rc^2 when it is kept.
  assign rot2_cos_full = {{(Rot2W - HoldW) {hold_reg[HoldW-1]}}, hold_reg} - prod_reg[Rot2W-1:0];
  assign rot2_sin_full = {prod_reg[Rot2W-2:0], 1'b0} + Rot2Round;

  // Take each product under its tag
  // G = 2^14 * power - c * cross is formed as 2^24 * high + low, with power
  // split at bit 10 and cross at bit 24, so every adder stays within 42 bits.
  always @(posedge clk) begin
    case (prod_op_reg)
      OpAbsN: abs_n_reg <= prod_reg[AbsNW-1:0];
      OpRotCosCos: hold_reg <= prod_reg[HoldW-1:0] + HoldRound;
      OpRotSinSin: rot2_cos_reg <= saturate_rotation(rot2_cos_full[Rot2Shift+:Rot2ShiftW]);
      OpRotCosSin: rot2_sin_reg <= saturate_rotation(rot2_sin_full[Rot2Shift+:Rot2ShiftW]);
      OpPower1: power_reg <= prod_reg[PowerW-1:0];
      OpPower2: power_reg <= power_reg + prod_reg[PowerW-1:0];
      OpCross: cross_reg <= prod_reg[PowerW-1:0];
      OpReal: real_reg <= real_full[ReW-1:0];
      OpImag: imag_reg <= prod_reg[ReW-1:0];
      OpTurnRealCos: hold_reg <= prod_reg[HoldW-1:0];
      OpTurnImagSin: turn_real_reg <= {hold_reg[HoldW-1], hold_reg} - prod_reg[TurnW-1:0];
      OpTurnRealSin: hold_reg <= prod_reg[HoldW-1:0];
      OpTurnImagCos: turn_imag_reg <= {hold_reg[HoldW-1], hold_reg} + prod_reg[TurnW-1:0];
      OpCrossHigh: begin
        high_reg <= {{(PartW - PowerW + PowerSplit) {1'b0}}, power_reg[PowerW-1:PowerSplit]}
            - prod_reg[PartW-1:0];
      end
      OpCrossLow: begin
        low_reg <= {{(PartW - PowerSplit - GainShift) {1'b0}}, power_reg[PowerSplit-1:0], {GainShift{1'b0}}}
            - prod_reg[PartW-1:0];
      end
      OpRelN: rel_n_reg <= prod_reg[RelNW-1:0];
      OpAbsNN: abs_nn_reg <= prod_reg[AbsNNW-1:0];
      OpLimitLow: limit_reg <= {{(LimitW - LimitLowW) {1'b0}}, prod_reg[LimitLowW-1:0]};
      OpLimitHigh: limit_reg <= {limit_upper, limit_reg[EnergySplit-1:0]};
      // Only the sign of zr * wr + zi * wi is kept, formed from the 16-bit low
      // halves of wr and wi and then their high halves.
      OpFlipRealLow: flip_low_reg <= prod_reg[FlipLowW-1:0];
      OpFlipImagLow: flip_low_reg <= flip_low_reg + prod_reg[FlipLowW-1:0];
      OpFlipRealHigh: begin
        flip_high_reg <= prod_reg[FlipW-1:0]
            + {{(FlipW - FlipLowW + TurnSplit) {flip_low_reg[FlipLowW-1]}}, flip_low_reg[FlipLowW-1:TurnSplit]};
      end
      OpFlipImagHigh: flip_reg <= flip_sum[FlipW-1];
      default: begin
      end
    endcase
  end

  assign real_full = {{(ReFullW - StateW - RealShift) {s1_reg[StateW-1]}}, s1_reg, {RealShift{1'b0}}}
      - prod_reg[ReFullW-1:0];
  assign limit_upper = prod_reg[LimitUpperW-1:0]
      + {{(LimitUpperW - LimitLowW + EnergySplit) {1'b0}}, limit_reg[LimitLowW-1:EnergySplit]};
  assign flip_sum = flip_high_reg + prod_reg[FlipW-1:0];

  // Pick the rotation for the flip test
  always @(posedge clk) begin
    if (step == StepRotate) begin
      turn_cos_reg <= weak_reg ? rot2_cos_reg : rot_cos;
      turn_sin_reg <= weak_reg ? rot2_sin_reg : rot_sin;
    end
  end

  // Normalize the block phasor
  assign bitlen = bit_length(magnitude_reg);
  assign shift_full = bitlen - ZBits;
  assign real_shifted = real_reg >>> shift_reg;
  assign imag_shifted = imag_reg >>> shift_reg;

  always @(posedge clk) begin
    if (step == StepMagnitude) begin
      magnitude_reg <= magnitude(real_reg) | magnitude(imag_reg);
    end
    if (step == StepShift) begin
      shift_reg <= (bitlen > ZBits) ? shift_full[ShiftW-1:0] : {ShiftW{1'b0}};
    end
    if (step == StepNormalize) begin
      z_real_reg <= real_shifted[FieldW-1:0];
      z_imag_reg <= imag_shifted[FieldW-1:0];
    end
  end

  // Assemble G and test the levels
  // 8G and REL * N * E are compared as two 33-bit halves in successive steps.
  assign gain_upper = high_reg + {{CrossSplit{low_reg[PartW-1]}}, low_reg[PartW-1:CrossSplit]};
  assign rel_left = {gain_reg, {RelShift{1'b0}}};
  assign rel_right = {{(RelW - LimitW) {1'b0}}, limit_reg};
  assign rel = rel_high_greater_reg || (rel_high_equal_reg && rel_low_at_least_reg);

  always @(posedge clk) begin
    if (step == StepLoud) begin
      loud_reg <= energy_reg >= {{(EnergyW - AbsNW - LoudShift) {1'b0}}, abs_n_reg, {LoudShift{1'b0}}};
    end
    if (step == StepGain) begin
      gain_reg <= {gain_upper[GainUpperW-1:0], low_reg[CrossSplit-1:0]};
    end
    if (step == StepStrong) begin
      strong_reg <= gain_reg[GainW-1:StrongShift] >= {{(GainW - StrongShift - AbsNNW) {1'b0}}, abs_nn_reg};
    end
    if (step == StepRelSplit) begin
      rel_high_greater_reg <= rel_left[RelW-1:RelSplit] > rel_right[RelW-1:RelSplit];
      rel_high_equal_reg   <= rel_left[RelW-1:RelSplit] == rel_right[RelW-1:RelSplit];
      rel_low_at_least_reg <= rel_left[RelSplit-1:0] >= rel_right[RelSplit-1:0];
    end
    if (step == StepQualify) begin
      qualify_reg <= strong_reg && rel;
      signal_reg  <= (strong_reg && rel) || loud_reg;
    end
  end

  // Track the tone and its reversals
  assign run_step = (run_reg == CountMax) ? CountMax : run_reg + 1'b1;
  assign since_step = (since_reg == CountMax) ? CountMax : since_reg + 1'b1;
  assign min_run = (min_blocks == {CountW{1'b0}}) ? {{(CountW - 1) {1'b0}}, 1'b1} : min_blocks;

  always @(*) begin
    run_next   = run_reg;
    weak_next  = weak_reg;
    since_next = since_reg;
    flip_found = 1'b0;
    in_window  = 1'b0;
    if (qualify_reg && (run_reg == {CountW{1'b0}})) begin
      run_next   = {{(CountW - 1) {1'b0}}, 1'b1};
      since_next = {CountW{1'b0}};
    end else if (qualify_reg) begin
      flip_found = flip_reg;
      run_next   = run_step;
      since_next = since_step;
      if (flip_reg) begin
        in_window  = (since_step >= rev_min) && (since_step <= rev_max);
        since_next = {CountW{1'b0}};
      end
    end else if ((run_reg != {CountW{1'b0}}) && !weak_reg) begin
      weak_next  = 1'b1;
      since_next = since_step;
    end else begin
      run_next   = {CountW{1'b0}};
      weak_next  = 1'b0;
      since_next = {CountW{1'b0}};
    end
    if (qualify_reg) begin
      weak_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (step == StepTrack) begin
      detected_reg <= run_next >= min_run;
      reversed_reg <= flip_found && in_window && (run_next >= min_run);
    end
  end

  // Write back, with the filter and energy cleared after a block
  assign state_word = block_end ? {WordW{1'b0}} : {s2_reg, s1_reg};
  assign energy_word = {1'b0, weak_reg, run_reg, block_end ? {EnergyW{1'b0}} : energy_reg};
  assign phasor_word = {{PadPhasorW{1'b0}}, since_reg, prev_imag_reg, prev_real_reg};
  assign signal = signal_reg;
  assign detected = detected_reg;
  assign reversed = reversed_reg;

endmodule
