// Step scalar sequencer

`include "mh_defs.vh"

module mh_norm_step #(
    parameter integer MAX_TAPS = 1024
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire                        rec_wideband,
    input  wire [    `MH_SAMPLE_W-1:0] rec_rin,
    input  wire [    `MH_SAMPLE_W-1:0] rec_oldest,
    input  wire [    `MH_SAMPLE_W-1:0] rec_e,
    input  wire [        `MH_L1_W-1:0] rec_l1,
    input  wire [  `MH_WEIGHTED_W-1:0] rec_weighted,
    input  wire [    `MH_ENERGY_W-1:0] energy_old,
    input  wire [        `MH_MU_W-1:0] cfg_mu,
    input  wire [        `MH_KA_W-1:0] cfg_ka,
    input  wire [                31:0] cfg_delta,
    input  wire [                31:0] cfg_eps,
    input  wire [                31:0] cfg_far_floor,
    output wire                        busy,
    output wire                        recip_req,
    output wire [  `MH_RECIP_IN_W-1:0] recip_in,
    input  wire                        recip_valid,
    input  wire [`MH_RECIP_MANT_W-1:0] recip_mant,
    input  wire [ `MH_RECIP_EXP_W-1:0] recip_exp,
    output wire                        done,
    output wire [    `MH_ENERGY_W-1:0] energy_new,
    output wire                        far_valid,
    output wire                        far_active,
    output wire [                31:0] power,
    output wire [    `MH_STEP_A_W-1:0] scalar_a,
    output wire [    `MH_STEP_B_W-1:0] scalar_b,
    output wire [     `MH_SHIFT_W-1:0] scalar_shift
);

  localparam integer SampleW = `MH_SAMPLE_W;
  localparam integer EnergyW = `MH_ENERGY_W;
  localparam integer L1W = `MH_L1_W;
  localparam integer WeightedW = `MH_WEIGHTED_W;
  localparam integer RecipW = `MH_RECIP_IN_W;
  localparam integer MantW = `MH_RECIP_MANT_W;
  localparam integer ExpW = `MH_RECIP_EXP_W;
  localparam integer AW = `MH_STEP_A_W;
  localparam integer BW = `MH_STEP_B_W;
  localparam integer ShiftW = `MH_SHIFT_W;
  localparam integer MuW = `MH_MU_W;
  localparam integer KaW = `MH_KA_W;
  localparam integer WideW = 32;
  localparam integer PowerW = 32;
  localparam integer LgMax = $clog2(MAX_TAPS);
  localparam integer LgW = 4;

  // Shared multiplier
  localparam integer MulAW = 24;
  localparam integer MulBW = 16;
  localparam integer MulPW = MulAW + MulBW;
  localparam integer SquareW = 2 * SampleW - 1;
  localparam integer EnergySplit = 24;
  localparam integer EnergyHighW = EnergyW - EnergySplit;
  localparam integer ProdLowW = KaW + EnergySplit;
  localparam integer ProdHighW = KaW + EnergyHighW;
  localparam integer KaEnergyW = ProdHighW + 1;
  localparam integer KaEnergyFullW = KaEnergyW + EnergySplit;

  // Normalization terms
  localparam integer TermW = 48;
  localparam integer D1W = L1W + 1;
  localparam integer KbW = KaW + 1;
  localparam integer LeadW = 6;
  localparam integer AmountW = 7;
  localparam integer ValueW = 32;
  localparam integer SignedW = 9;
  localparam [TermW-1:0] TermMax = {TermW{1'b1}};
  localparam [KbW-1:0] KbOne = 17'h1_0000;

  // Scalar limits and exponent offsets
  localparam [AW-2:0] AMagMax = {(AW - 1) {1'b1}};
  localparam [BW-2:0] BMagMax = {(BW - 1) {1'b1}};
  localparam [ShiftW-1:0] ShiftMax = {ShiftW{1'b1}};
  localparam signed [SignedW-1:0] OffsetA = 15;
  localparam signed [SignedW-1:0] OffsetB = -9;
  localparam [LeadW-1:0] QAmountBase = 24;
  localparam [LgW-1:0] LgWide = LgMax[LgW-1:0];
  localparam [LgW-1:0] LgNarrow = LgMax[LgW-1:0] - 1'b1;

  // Sequence steps
  localparam integer StepW = 6;
  localparam [StepW-1:0] StepPrepare = 6'd0;
  localparam [StepW-1:0] StepRecipL1 = 6'd1;
  localparam [StepW-1:0] StepSquareOld = 6'd2;
  localparam [StepW-1:0] StepAddRin = 6'd3;
  localparam [StepW-1:0] StepSubOld = 6'd4;
  localparam [StepW-1:0] StepMuKa = 6'd5;
  localparam [StepW-1:0] StepMuKb = 6'd6;
  localparam [StepW-1:0] StepProdLow = 6'd7;
  localparam [StepW-1:0] StepProdHigh = 6'd8;
  localparam [StepW-1:0] StepKbQ = 6'd9;
  localparam [StepW-1:0] StepTerm1 = 6'd10;
  localparam [StepW-1:0] StepWaitR1 = 6'd11;
  localparam [StepW-1:0] StepMulQ = 6'd12;
  localparam [StepW-1:0] StepMulUb1 = 6'd13;
  localparam [StepW-1:0] StepTerm2 = 6'd14;
  localparam [StepW-1:0] StepSumP = 6'd15;
  localparam [StepW-1:0] StepD2 = 6'd16;
  localparam [StepW-1:0] StepRecipP = 6'd17;
  localparam [StepW-1:0] StepWaitR2 = 6'd18;
  localparam [StepW-1:0] StepMulUa = 6'd19;
  localparam [StepW-1:0] StepMulUb = 6'd20;
  localparam [StepW-1:0] StepUa = 6'd21;
  localparam [StepW-1:0] StepUb = 6'd22;
  localparam [StepW-1:0] StepMulVb = 6'd23;
  localparam [StepW-1:0] StepVa = 6'd24;
  localparam [StepW-1:0] StepVb = 6'd25;
  localparam [StepW-1:0] StepLimitA = 6'd26;
  localparam [StepW-1:0] StepLimitB = 6'd27;
  localparam [StepW-1:0] StepShift = 6'd28;
  localparam [StepW-1:0] StepAmount = 6'd29;
  localparam [StepW-1:0] StepMagnitude = 6'd30;
  localparam [StepW-1:0] StepSign = 6'd31;
  localparam [StepW-1:0] StepDone = 6'd32;
  localparam [StepW-1:0] StepIdle = 6'd33;

  // Sequencer
  reg        [          StepW-1:0] step_reg;
  reg                              r1_ready_reg;
  reg                              r2_ready_reg;
  wire                             advance;

  // Record and configuration
  reg                              wideband_reg;
  reg        [        SampleW-1:0] rin_reg;
  reg        [        SampleW-1:0] oldest_reg;
  reg        [        SampleW-1:0] err_reg;
  reg        [            L1W-1:0] l1_reg;
  reg        [      WeightedW-1:0] weighted_reg;
  reg        [        EnergyW-1:0] energy_old_reg;
  reg        [            MuW-1:0] mu_reg;
  reg        [            KaW-1:0] ka_reg;
  reg        [          WideW-1:0] delta_reg;
  reg        [          WideW-1:0] eps_reg;
  reg        [          WideW-1:0] floor_reg;

  // Prepared operands
  reg        [        SampleW-1:0] rin_abs_reg;
  reg        [        SampleW-1:0] oldest_abs_reg;
  reg        [        SampleW-1:0] err_abs_reg;
  reg        [            D1W-1:0] d1_reg;
  reg        [            KbW-1:0] kb_reg;
  reg        [          LeadW-1:0] q_lead_reg;
  reg                              q_zero_reg;
  reg        [          MantW-1:0] q_norm_reg;
  wire       [            LgW-1:0] lg;

  // Multiplier
  reg        [          MulAW-1:0] mul_a_reg;
  reg        [          MulBW-1:0] mul_b_reg;
  reg        [          MulPW-1:0] mul_p_reg;
  reg        [          MulAW-1:0] mul_a_next;
  reg        [          MulBW-1:0] mul_b_next;

  // Energy and term1
  reg        [        EnergyW-1:0] energy_sum_reg;
  reg        [        EnergyW-1:0] energy_new_reg;
  reg                              far_valid_reg;
  reg                              far_active_reg;
  reg        [         PowerW-1:0] power_reg;
  reg        [       ProdLowW-1:0] prod_low_reg;
  reg        [      ProdHighW-1:0] prod_high_reg;
  reg        [      KaEnergyW-1:0] ka_energy_reg;
  reg        [          TermW-1:0] term1_reg;
  wire       [        EnergyW-1:0] energy_scaled;
  wire       [  KaEnergyFullW-1:0] ka_energy_full;

  // Reciprocal results
  reg        [          MantW-1:0] r1_reg;
  reg        [           ExpW-1:0] k1_reg;
  reg        [          MantW-1:0] r2_reg;
  reg        [           ExpW-1:0] k2_reg;

  // Term2 and the denominators
  reg        [          MantW-1:0] mu_ka_reg;
  reg        [          MantW-1:0] mu_kb_reg;
  reg        [          MantW-1:0] kb_q_reg;
  reg        [        AmountW-1:0] q_amount_reg;
  reg        [          TermW-1:0] term2_reg;
  reg        [          MantW-1:0] ub_first_reg;
  reg        [          TermW-1:0] sum_p_reg;
  reg        [          TermW-1:0] d2_reg;
  wire       [            TermW:0] sum_p_full;
  wire       [            TermW:0] d2_full;

  // Scalars
  reg        [          MantW-1:0] ua_reg;
  reg        [          MantW-1:0] ub_reg;
  reg        [         ValueW-1:0] va_reg;
  reg        [         ValueW-1:0] vb_reg;
  reg signed [        SignedW-1:0] base_a_reg;
  reg signed [        SignedW-1:0] base_b_reg;
  reg signed [        SignedW-1:0] limit_a_reg;
  reg signed [        SignedW-1:0] limit_b_reg;
  reg        [          LeadW-1:0] va_lead_reg;
  reg        [          LeadW-1:0] vb_lead_reg;
  reg                              va_zero_reg;
  reg                              vb_zero_reg;
  reg        [         ShiftW-1:0] shift_reg;
  reg        [        AmountW-1:0] amount_a_reg;
  reg        [        AmountW-1:0] amount_b_reg;
  reg                              over_a_reg;
  reg                              over_b_reg;
  reg        [             AW-2:0] a_mag_reg;
  reg        [             BW-2:0] b_mag_reg;
  reg        [             AW-1:0] a_value_reg;
  reg        [             BW-1:0] b_value_reg;
  reg signed [        SignedW-1:0] limit_next;
  reg        [         ShiftW-1:0] shift_next;

  // Drop the bits that these shifts always clear or push out. The term1
  // shift leaves at most 40 significant bits, and the mantissa and scalar
  // shifts keep only their low bits by construction.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [  KaEnergyFullW-1:0] term1_full;
  wire       [WeightedW+MantW-2:0] q_aligned;
  wire       [      ValueW+AW-3:0] a_aligned;
  wire       [      ValueW+BW-3:0] b_aligned;
  /* verilator lint_on UNUSEDSIGNAL */

  // Leading one of a value up to 41 bits
  function [LeadW-1:0] lead_index;
    input [WeightedW-1:0] value;
    integer bit_index;
    begin
      lead_index = {LeadW{1'b0}};
      for (bit_index = 0; bit_index < WeightedW; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead_index = bit_index[LeadW-1:0];
        end
      end
    end
  endfunction

  // Magnitude of a sample, 2^15 for the most negative one
  function [SampleW-1:0] magnitude;
    input [SampleW-1:0] value;
    begin
      magnitude = value[SampleW-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // Advance the step counter
  assign busy = (step_reg != StepIdle);
  assign advance = ((step_reg != StepWaitR1) || r1_ready_reg) && ((step_reg != StepWaitR2) || r2_ready_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= StepIdle;
    end else if (start) begin
      step_reg <= StepPrepare;
    end else if (busy && advance) begin
      step_reg <= step_reg + 1'b1;
    end
  end

  // Catch both reciprocal results
  always @(posedge clk) begin
    if (!rst_n) begin
      r1_ready_reg <= 1'b0;
      r2_ready_reg <= 1'b0;
    end else if (start) begin
      r1_ready_reg <= 1'b0;
      r2_ready_reg <= 1'b0;
    end else if (recip_valid) begin
      r1_ready_reg <= 1'b1;
      r2_ready_reg <= r1_ready_reg;
    end
  end

  always @(posedge clk) begin
    if (recip_valid && !r1_ready_reg) begin
      r1_reg <= recip_mant;
      k1_reg <= recip_exp;
    end
    if (recip_valid && r1_ready_reg) begin
      r2_reg <= recip_mant;
      k2_reg <= recip_exp;
    end
  end

  // Latch the record
  always @(posedge clk) begin
    if (start) begin
      wideband_reg   <= rec_wideband;
      rin_reg        <= rec_rin;
      oldest_reg     <= rec_oldest;
      err_reg        <= rec_e;
      l1_reg         <= rec_l1;
      weighted_reg   <= rec_weighted;
      energy_old_reg <= energy_old;
      mu_reg         <= cfg_mu;
      ka_reg         <= cfg_ka;
      delta_reg      <= cfg_delta;
      eps_reg        <= cfg_eps;
      floor_reg      <= cfg_far_floor;
    end
  end

  // Prepare operands
  assign lg = wideband_reg ? LgWide : LgNarrow;
  assign q_aligned = {weighted_reg, {(MantW - 1) {1'b0}}} >> q_lead_reg;

  always @(posedge clk) begin
    if (step_reg == StepPrepare) begin
      rin_abs_reg    <= magnitude(rin_reg);
      oldest_abs_reg <= magnitude(oldest_reg);
      err_abs_reg    <= magnitude(err_reg);
      d1_reg         <= {1'b0, l1_reg} + {{(D1W - WideW) {1'b0}}, eps_reg};
      kb_reg         <= KbOne - {1'b0, ka_reg};
      q_lead_reg     <= lead_index(weighted_reg);
      q_zero_reg     <= (weighted_reg == {WeightedW{1'b0}});
    end
    if (step_reg == StepRecipL1) begin
      q_norm_reg <= q_aligned[MantW-1:0];
    end
  end

  // Select multiplier operands
  // Operands picked in step t are multiplied in step t+1, and the product is
  // read from mul_p_reg in step t+2.
  always @(*) begin
    case (step_reg)
      StepRecipL1: begin
        mul_a_next = {{(MulAW - SampleW) {1'b0}}, rin_abs_reg};
        mul_b_next = rin_abs_reg;
      end
      StepSquareOld: begin
        mul_a_next = {{(MulAW - SampleW) {1'b0}}, oldest_abs_reg};
        mul_b_next = oldest_abs_reg;
      end
      StepAddRin: begin
        mul_a_next = {{(MulAW - KaW) {1'b0}}, ka_reg};
        mul_b_next = mu_reg;
      end
      StepSubOld: begin
        mul_a_next = {{(MulAW - KbW) {1'b0}}, kb_reg};
        mul_b_next = mu_reg;
      end
      StepMuKa: begin
        mul_a_next = energy_new_reg[EnergySplit-1:0];
        mul_b_next = ka_reg;
      end
      StepMuKb: begin
        mul_a_next = {{(MulAW - EnergyHighW) {1'b0}}, energy_new_reg[EnergyW-1:EnergySplit]};
        mul_b_next = ka_reg;
      end
      StepProdLow: begin
        mul_a_next = {{(MulAW - KbW) {1'b0}}, kb_reg};
        mul_b_next = q_norm_reg;
      end
      StepMulQ: begin
        mul_a_next = {{(MulAW - MantW) {1'b0}}, kb_q_reg};
        mul_b_next = r1_reg;
      end
      StepMulUb1: begin
        mul_a_next = {{(MulAW - MantW) {1'b0}}, mu_kb_reg};
        mul_b_next = r1_reg;
      end
      StepMulUa: begin
        mul_a_next = {{(MulAW - MantW) {1'b0}}, mu_ka_reg};
        mul_b_next = r2_reg;
      end
      StepMulUb: begin
        mul_a_next = {{(MulAW - MantW) {1'b0}}, ub_first_reg};
        mul_b_next = r2_reg;
      end
      StepUb: begin
        mul_a_next = {{(MulAW - MantW) {1'b0}}, ua_reg};
        mul_b_next = err_abs_reg;
      end
      StepMulVb: begin
        mul_a_next = {{(MulAW - MantW) {1'b0}}, ub_reg};
        mul_b_next = err_abs_reg;
      end
      default: begin
        mul_a_next = {MulAW{1'b0}};
        mul_b_next = {MulBW{1'b0}};
      end
    endcase
  end

  // Multiply
  always @(posedge clk) begin
    mul_a_reg <= mul_a_next;
    mul_b_reg <= mul_b_next;
    mul_p_reg <= mul_a_reg * mul_b_reg;
  end

  // Update the far-end energy
  assign energy_scaled = wideband_reg ? (energy_new_reg >> LgMax) : (energy_new_reg >> (LgMax - 1));

  always @(posedge clk) begin
    if (step_reg == StepAddRin) begin
      energy_sum_reg <= energy_old_reg + {{(EnergyW - SquareW) {1'b0}}, mul_p_reg[SquareW-1:0]};
    end
    if (step_reg == StepSubOld) begin
      energy_new_reg <= energy_sum_reg - {{(EnergyW - SquareW) {1'b0}}, mul_p_reg[SquareW-1:0]};
    end
    if (step_reg == StepMuKb) begin
      far_active_reg <= (energy_scaled >= {{(EnergyW - WideW) {1'b0}}, floor_reg});
      power_reg <= energy_scaled[PowerW-1:0];
      // E(n) sums at most L squares of at most 2^30, so E >> lg stays below
      // 2^31 and this clamp cannot fire.
      // verilator coverage_off
      if (energy_scaled[EnergyW-1:PowerW] != {(EnergyW - PowerW) {1'b0}}) begin
        power_reg <= {PowerW{1'b1}};
      end
      // verilator coverage_on
    end
  end

  // Announce the far-end activity
  always @(posedge clk) begin
    if (!rst_n) begin
      far_valid_reg <= 1'b0;
    end else begin
      far_valid_reg <= (step_reg == StepMuKb);
    end
  end

  // Form term1 from KA * E
  // The 57-bit product is taken as two partial products so that no stage
  // adds more than 34 bits.
  assign ka_energy_full = {ka_energy_reg, prod_low_reg[EnergySplit-1:0]};
  assign term1_full = wideband_reg ? (ka_energy_full >> (KaW + LgMax)) :
      (ka_energy_full >> (KaW + LgMax - 1));

  always @(posedge clk) begin
    if (step_reg == StepMuKa) begin
      mu_ka_reg <= mul_p_reg[2*MantW-1:MantW];
    end
    if (step_reg == StepMuKb) begin
      mu_kb_reg <= mul_p_reg[2*MantW-1:MantW];
    end
    if (step_reg == StepProdLow) begin
      prod_low_reg <= mul_p_reg[ProdLowW-1:0];
    end
    if (step_reg == StepProdHigh) begin
      prod_high_reg <= mul_p_reg[ProdHighW-1:0];
    end
    if (step_reg == StepKbQ) begin
      kb_q_reg <= mul_p_reg[2*MantW-1:MantW];
      ka_energy_reg <= {1'b0, prod_high_reg} +
          {{(KaEnergyW - (ProdLowW - EnergySplit)) {1'b0}}, prod_low_reg[ProdLowW-1:EnergySplit]};
    end
    if (step_reg == StepTerm1) begin
      term1_reg <= term1_full[TermW-1:0];
    end
  end

  // Form term2 and the two denominators
  assign sum_p_full = {1'b0, term1_reg} + {1'b0, term2_reg};
  assign d2_full = {1'b0, sum_p_reg} + {{(TermW + 1 - WideW) {1'b0}}, delta_reg};

  always @(posedge clk) begin
    if (step_reg == StepMulQ) begin
      q_amount_reg <= {1'b0, QAmountBase} + {1'b0, k1_reg} - {1'b0, q_lead_reg};
    end
    if (step_reg == StepTerm2) begin
      term2_reg <= q_zero_reg ? {TermW{1'b0}} :
          ({mul_p_reg[ValueW-1:0], {(TermW - ValueW) {1'b0}}} >> q_amount_reg);
    end
    if (step_reg == StepSumP) begin
      ub_first_reg <= mul_p_reg[2*MantW-1:MantW];
      sum_p_reg <= sum_p_full[TermW] ? TermMax : sum_p_full[TermW-1:0];
    end
    if (step_reg == StepD2) begin
      d2_reg <= d2_full[TermW] ? TermMax : d2_full[TermW-1:0];
    end
  end

  // Exponent offsets of the two scalars
  always @(posedge clk) begin
    if (step_reg == StepMulUa) begin
      base_a_reg <= OffsetA + $signed(
          {{(SignedW - ExpW) {1'b0}}, k2_reg}
      ) + $signed(
          {{(SignedW - LgW) {1'b0}}, lg}
      );
      base_b_reg <= OffsetB + $signed(
          {{(SignedW - ExpW) {1'b0}}, k1_reg}
      ) + $signed(
          {{(SignedW - ExpW) {1'b0}}, k2_reg}
      );
    end
  end

  // Form the scaled products
  always @(posedge clk) begin
    if (step_reg == StepUa) begin
      ua_reg <= mul_p_reg[2*MantW-1:MantW];
    end
    if (step_reg == StepUb) begin
      ub_reg <= mul_p_reg[2*MantW-1:MantW];
    end
    if (step_reg == StepVa) begin
      va_reg <= mul_p_reg[ValueW-1:0];
    end
    if (step_reg == StepVb) begin
      vb_reg <= mul_p_reg[ValueW-1:0];
    end
  end

  // Find the shared shift
  always @(*) begin
    if (va_zero_reg) begin
      limit_next = limit_b_reg;
    end else if (vb_zero_reg) begin
      limit_next = limit_a_reg;
    end else begin
      limit_next = (limit_a_reg < limit_b_reg) ? limit_a_reg : limit_b_reg;
    end

    if (va_zero_reg && vb_zero_reg) begin
      shift_next = ShiftMax;
    end else if (limit_next < 0) begin
      shift_next = {ShiftW{1'b0}};
    end else if (limit_next > $signed({{(SignedW - ShiftW) {1'b0}}, ShiftMax})) begin
      shift_next = ShiftMax;
    end else begin
      shift_next = limit_next[ShiftW-1:0];
    end
  end

  always @(posedge clk) begin
    if (step_reg == StepVb) begin
      va_zero_reg <= (va_reg == {ValueW{1'b0}});
      va_lead_reg <= lead_index({{(WeightedW - ValueW) {1'b0}}, va_reg});
    end
    if (step_reg == StepLimitA) begin
      vb_zero_reg <= (vb_reg == {ValueW{1'b0}});
      vb_lead_reg <= lead_index({{(WeightedW - ValueW) {1'b0}}, vb_reg});
      limit_a_reg <= base_a_reg - $signed({{(SignedW - LeadW) {1'b0}}, va_lead_reg});
    end
    if (step_reg == StepLimitB) begin
      limit_b_reg <= base_b_reg - $signed({{(SignedW - LeadW) {1'b0}}, vb_lead_reg});
    end
    if (step_reg == StepShift) begin
      shift_reg <= shift_next;
    end
  end

  // Scale and limit the scalars
  // The amount wraps when it would be negative, which only happens with the
  // limit exceeded or a zero product, where the shifted value is not used.
  assign a_aligned = {va_reg, {(AW - 2) {1'b0}}} >> amount_a_reg;
  assign b_aligned = {vb_reg, {(BW - 2) {1'b0}}} >> amount_b_reg;

  always @(posedge clk) begin
    if (step_reg == StepAmount) begin
      amount_a_reg <= base_a_reg[AmountW-1:0] - {1'b0, shift_reg};
      amount_b_reg <= base_b_reg[AmountW-1:0] - {1'b0, shift_reg};
      over_a_reg <= !va_zero_reg && ($signed(
          {{(SignedW - ShiftW) {1'b0}}, shift_reg}
      ) > limit_a_reg);
      over_b_reg <= !vb_zero_reg && ($signed(
          {{(SignedW - ShiftW) {1'b0}}, shift_reg}
      ) > limit_b_reg);
    end
    if (step_reg == StepMagnitude) begin
      a_mag_reg <= over_a_reg ? AMagMax : a_aligned[AW-2:0];
      b_mag_reg <= over_b_reg ? BMagMax : b_aligned[BW-2:0];
    end
    if (step_reg == StepSign) begin
      a_value_reg <= err_reg[SampleW-1] ? (~{1'b0, a_mag_reg} + 1'b1) : {1'b0, a_mag_reg};
      b_value_reg <= err_reg[SampleW-1] ? (~{1'b0, b_mag_reg} + 1'b1) : {1'b0, b_mag_reg};
    end
  end

  // Reciprocal requests
  assign recip_req = (step_reg == StepRecipL1) || (step_reg == StepRecipP);
  assign recip_in = (step_reg == StepRecipL1) ? {{(RecipW - D1W) {1'b0}}, d1_reg} : d2_reg;

  assign done = (step_reg == StepDone);
  assign energy_new = energy_new_reg;
  assign far_valid = far_valid_reg;
  assign far_active = far_active_reg;
  assign power = power_reg;
  assign scalar_a = a_value_reg;
  assign scalar_b = b_value_reg;
  assign scalar_shift = shift_reg;

endmodule
