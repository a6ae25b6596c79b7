// Nonlinear processor record datapath

`include "mh_defs.vh"

module mh_nlp_path #(
    parameter integer MAX_TAPS = 1024
) (
    input wire clk,

    // Context words
    input  wire                          load_valid,
    input  wire [`MH_NLP_WORD_IDX_W-1:0] load_word,
    input  wire [    `MH_NLP_WORD_W-1:0] load_data,
    input  wire                          close_clear,
    input  wire [`MH_NLP_WORD_IDX_W-1:0] write_word,
    output reg  [    `MH_NLP_WORD_W-1:0] write_data,

    // Sequence
    input wire                      calc_valid,
    input wire                      mix_valid,
    input wire [`MH_NLP_STEP_W-1:0] step,

    // Record
    input wire [               `MH_SAMPLE_W-1:0] rec_e,
    input wire [               `MH_SAMPLE_W-1:0] rec_d,
    input wire                                   rec_missing,
    input wire                                   rec_disable,
    input wire                                   rec_wideband,
    input wire                                   rec_fresh,
    input wire                                   rec_fit,
    input wire                                   far,
    input wire                                   double_talk,
    input wire [                 `MH_ERLE_W-1:0] erle,
    input wire                                   nlp_off,
    input wire                                   nlp_enable,
    input wire [             `MH_APB_DATA_W-1:0] cfg_nlp_gate,
    input wire [             `MH_APB_DATA_W-1:0] cfg_nlp_ramp,
    input wire [`MH_NLP_BACKGROUND_SMOOTH_W-1:0] cfg_smooth,
    input wire [`MH_NLP_BACKGROUND_SMOOTH_W-1:0] cfg_settle_smooth,

    // Block handed to the refit
    output wire [`MH_NLP_ACF_W*(`MH_NLP_ORDER+1)-1:0] block_acf,
    output wire [                `MH_NLP_COUNT_W-1:0] block_count,
    output wire [                `MH_NLP_POWER_W-1:0] block_bg,
    output wire                                       block_seeded,

    // Results
    output wire [`MH_SAMPLE_W-1:0] sout,
    output wire                    gate
);

  localparam integer Order = `MH_NLP_ORDER;
  localparam integer SampleW = `MH_SAMPLE_W;
  localparam integer AcfW = `MH_NLP_ACF_W;
  localparam integer PowerW = `MH_NLP_POWER_W;
  localparam integer CountW = `MH_NLP_COUNT_W;
  localparam integer SeenW = `MH_NLP_SEEN_W;
  localparam integer SmoothW = `MH_NLP_BACKGROUND_SMOOTH_W;
  localparam integer LowW = `MH_NLP_LOW_W;
  localparam integer StaleW = `MH_NLP_STALE_W;
  localparam integer QuietW = `MH_NLP_QUIET_W;
  localparam integer SpanW = `MH_NLP_SPAN_W;
  localparam integer BaseMantW = `MH_NLP_BASE_MANT_W;
  localparam integer BaseShiftW = `MH_NLP_BASE_SHIFT_W;
  localparam integer BaseCodeW = BaseMantW + BaseShiftW;
  localparam integer LfsrW = `MH_NLP_LFSR_W;
  localparam integer CoefW = `MH_NLP_COEF_W;
  localparam integer NoiseW = `MH_NLP_NOISE_W;
  localparam integer NoiseFracW = `MH_NLP_NOISE_FRAC_W;
  localparam integer NoiseHighW = NoiseW - NoiseFracW;
  localparam integer GainW = `MH_NLP_GAIN_W;
  localparam integer LevelW = `MH_NLP_LEVEL_W;
  localparam integer WeightW = `MH_NLP_WEIGHT_W;
  localparam integer WordW = `MH_NLP_WORD_W;
  localparam integer StepW = `MH_NLP_STEP_W;
  localparam integer WordIdxW = `MH_NLP_WORD_IDX_W;
  localparam integer LagW = `MH_NLP_LAG_W;
  localparam integer OpAW = GainW + 1;
  localparam integer OpBW = SampleW + 1;
  localparam integer OpLowW = NoiseFracW + 1;
  localparam integer ProdW = OpAW + OpBW;
  localparam integer ProdLowW = CoefW + OpLowW;
  localparam integer SquareW = 2 * SampleW - 1;
  localparam integer PowerShift = 6;
  localparam integer LeakShift = 6;
  localparam integer SilenceW = 7;
  localparam integer DiffW = PowerW + 1;
  localparam integer QualifyShift = 3;
  localparam integer LevelShift = 11;
  localparam integer LevelDropShift = LevelShift - QualifyShift;
  localparam integer LevelPadW = PowerW - LevelDropShift - LevelW;
  localparam integer NearShift = 1;
  localparam integer AwayShift = 1;
  localparam integer NearDropShift = LevelShift - NearShift;
  localparam integer NearPadW = PowerW - NearDropShift - LevelW;
  localparam integer BasePadW = PowerW - LevelW - LevelDropShift;
  localparam integer BoundShift = 14;
  localparam integer BoundPadW = LevelW - (PowerW - BoundShift);
  localparam integer ExcShift = 16;
  localparam integer ExcW = 24;
  localparam integer FeedW = 40;
  localparam integer FeedLowW = 30;
  localparam integer FeedSumW = FeedW + NoiseFracW;
  localparam integer FeedShift = 15;
  localparam integer FeedRoundW = FeedSumW - FeedShift;
  localparam integer NoiseSumW = FeedRoundW + 1;
  localparam integer RoundSumW = NoiseW + 1;
  localparam integer WeightFracW = 16;
  localparam integer MixW = SampleW + WeightFracW;
  localparam integer DbW = `MH_DB_W;
  localparam integer ThresholdW = DbW + 1;

  // Register fields
  localparam integer FieldW = 16;
  localparam integer ThresholdLsb = 0;
  localparam integer FadeLsb = 16;
  localparam integer AttackLsb = 0;
  localparam integer ReleaseLsb = 16;
  localparam integer ErleLsb = `MH_ERLE_ERLE_LSB;
  localparam integer ErlLsb = `MH_ERLE_ERL_LSB;

  localparam [QuietW-1:0] QuietMax = {QuietW{1'b1}};
  localparam [QuietW-1:0] TapsWide = MAX_TAPS[QuietW-1:0];
  localparam [QuietW-1:0] TapsNarrow = TapsWide >> 1;
  localparam [SeenW-1:0] SeenMax = {SeenW{1'b1}};
  localparam [SeenW-1:0] SeedCount = 128;
  localparam [SeenW-1:0] SettleCount = 1023;
  localparam [SeenW-1:0] TrialBase = 1007;
  localparam [SmoothW-1:0] TrialShiftMin = 4;
  localparam [StaleW-1:0] StaleMax = {StaleW{1'b1}};
  localparam [SpanW-1:0] SpanMax = {SpanW{1'b1}};
  localparam [LowW-1:0] RunNarrow = {1'b0, {(LowW - 1) {1'b1}}};
  localparam [LowW-1:0] RunWide = {LowW{1'b1}};
  localparam [CountW-1:0] CountMax = {CountW{1'b1}};
  localparam [WeightW-1:0] WeightOne = 17'h10000;
  localparam [LfsrW-1:0] LfsrTaps = 32'h8020_0003;
  localparam integer LfsrSteps = 16;
  localparam [FeedLowW-1:0] FeedHalf = 30'd16384;
  localparam [ProdW-1:0] ExcitationHalf = 42'd32768;
  localparam [RoundSumW-1:0] NoiseHalf = 23'd32;
  localparam [WeightFracW-1:0] MixHalf = 16'h8000;
  localparam signed [NoiseSumW-1:0] NoiseMax = 32'sd2097151;
  localparam signed [NoiseSumW-1:0] NoiseMin = -32'sd2097152;
  localparam signed [RoundSumW-NoiseFracW-1:0] SampleMax = 17'sd32767;
  localparam signed [RoundSumW-NoiseFracW-1:0] SampleMin = -17'sd32768;

  // Context words and their fields
  localparam integer CountLsb = AcfW;
  localparam integer HqLsb = CountLsb + CountW;
  localparam integer SeededLsb = HqLsb + Order;
  localparam integer HeldLsb = SeededLsb + 1;
  localparam integer AwayLsb = HeldLsb + 1;
  localparam integer TakenLsb = AwayLsb + 1;
  localparam integer FallLsb = TakenLsb + 1;
  localparam integer SpanLsb = FallLsb + 1;
  localparam integer HistoryLsb = AcfW;
  localparam integer NoiseFracLsb = HistoryLsb + SampleW;
  localparam integer WeightVLsb = PowerW;
  localparam integer QuietLsb = PowerW;
  localparam integer LowLsb = QuietLsb + QuietW;
  localparam integer WeightWLsb = LfsrW;
  // base keeps its leading bits (x >> k) below the shift k
  localparam integer BaseLsb = WeightWLsb + WeightW;
  localparam integer LevelLsb = GainW;
  localparam integer NoiseLowTaps = 4;
  localparam integer SeenLsb = NoiseHighW * (Order - NoiseLowTaps);
  localparam integer StaleLsb = SeenLsb + SeenW;
  localparam integer CoefLowTaps = 3;
  localparam [WordIdxW-1:0] WordHead = 0;
  localparam [WordIdxW-1:0] WordAcfLast = 6;
  localparam [WordIdxW-1:0] WordBackground = 7;
  localparam [WordIdxW-1:0] WordPower = 8;
  localparam [WordIdxW-1:0] WordLfsr = 9;
  localparam [WordIdxW-1:0] WordNoiseLow = 10;
  localparam [WordIdxW-1:0] WordNoiseHigh = 11;
  localparam [WordIdxW-1:0] WordCoefLow = 12;
  localparam [WordIdxW-1:0] WordCoefHigh = 13;
  localparam [WordIdxW-1:0] WordGain = 14;

  // Calculation steps
  localparam [StepW-1:0] CalcLeak = 0;
  localparam [StepW-1:0] CalcBaseDecode = 0;
  localparam [StepW-1:0] CalcQuiet = 1;
  localparam [StepW-1:0] CalcPower = 2;
  localparam [StepW-1:0] CalcQualify = 3;
  localparam [StepW-1:0] CalcExcursion = 3;
  localparam [StepW-1:0] CalcFeedFirst = 4;
  localparam [StepW-1:0] CalcHeld = 4;
  localparam [StepW-1:0] CalcSnap = 4;
  localparam [StepW-1:0] CalcBackground = 5;
  localparam [StepW-1:0] CalcSeen = 6;
  localparam [StepW-1:0] CalcBaseCode = 7;
  localparam [StepW-1:0] CalcFeedLast = 9;
  localparam [StepW-1:0] CalcRound = 10;
  localparam [StepW-1:0] CalcAcfFirst = 10;
  localparam [StepW-1:0] CalcAcfLast = 15;
  localparam [StepW-1:0] CalcNoise = 11;
  localparam [StepW-1:0] CalcCount = 12;
  localparam [StepW-1:0] CalcShift = 16;
  localparam [StepW-1:0] OpGain = 1;
  localparam [StepW-1:0] OpCoefFirst = 2;
  localparam [StepW-1:0] OpCoefLast = 7;
  localparam [StepW-1:0] OpHistoryFirst = 8;
  localparam [StepW-1:0] OpHistoryLast = 13;

  // Mix steps
  localparam [StepW-1:0] MixLoss = 0;
  localparam [StepW-1:0] MixWeights = 1;
  localparam [StepW-1:0] MixOpResidual = 2;
  localparam [StepW-1:0] MixResidual = 4;
  localparam [StepW-1:0] MixDifference = 5;
  localparam [StepW-1:0] MixOpOutput = 6;
  localparam [StepW-1:0] MixOutput = 8;

  integer k;
  integer lane;

  // Context fields
  reg signed [AcfW-1:0] acf_reg[0:Order];
  reg [CountW-1:0] count_reg;
  reg [SeenW-1:0] seen_reg;
  reg [LowW-1:0] low_reg;
  reg [StaleW-1:0] stale_reg;
  reg held_reg;
  reg away_reg;
  reg taken_reg;
  reg fall_reg;
  reg [SpanW-1:0] span_reg;
  reg [BaseCodeW-1:0] base_code_reg;
  reg seeded_reg;
  reg [Order:1] hq_reg;
  reg signed [SampleW-1:0] he_reg[1:Order];
  reg [PowerW-1:0] bg_reg;
  reg [WeightW-1:0] v_reg;
  reg [PowerW-1:0] ps_reg;
  reg [QuietW-1:0] quiet_reg;
  reg [LfsrW-1:0] lfsr_reg;
  reg [WeightW-1:0] w_reg;
  reg signed [NoiseW-1:0] noise_reg[1:Order];
  reg signed [CoefW-1:0] coef_reg[1:Order];
  reg [GainW-1:0] gain_reg;
  reg [LevelW-1:0] fit_level_reg;

  // Working values
  reg [PowerW-1:0] ps_leak_reg;
  reg [PowerW-1:0] base_reg;
  reg snap_reg;
  reg rise_reg;
  reg [SquareW-1:0] esq_reg;
  reg fq_reg;
  reg above_reg;
  reg near_reg;
  reg q_reg;
  reg drop_reg;
  reg [SmoothW-1:0] trial_shift_reg;
  reg [SmoothW-1:0] settled_shift_reg;
  reg [SmoothW-1:0] shift_reg;
  reg signed [DiffW-1:0] diff_reg;
  reg signed [DiffW-1:0] base_diff_reg;
  // The background adds the shifted difference modulo 2^43 (PowerW bits).
  // The sum lies between bg and ps, so the top bit is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [DiffW-1:0] shifted_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ExcW-1:0] excitation_reg;
  reg signed [FeedW-1:0] feed_reg;
  reg signed [FeedLowW-1:0] feed_low_reg;
  reg signed [FeedRoundW-1:0] feed_round_reg;
  reg signed [NoiseW-1:0] cf_reg;
  reg signed [SampleW-1:0] cn_reg;
  reg signed [OpBW-1:0] ed_reg;
  reg loss_ok_reg;
  reg on_reg;
  reg gate_reg;
  reg signed [SampleW-1:0] res_reg;
  reg signed [OpBW-1:0] rc_reg;
  reg signed [SampleW-1:0] sout_reg;

  // Shared multiplier
  reg signed [OpAW-1:0] op_a_next;
  reg signed [OpBW-1:0] op_b_next;
  reg signed [OpLowW-1:0] op_low_next;
  reg signed [OpAW-1:0] op_a_reg;
  reg signed [OpBW-1:0] op_b_reg;
  reg signed [OpLowW-1:0] op_low_reg;
  reg signed [ProdW-1:0] prod_reg;
  reg signed [ProdLowW-1:0] prod_low_reg;

  wire signed [SampleW-1:0] e_value = rec_e;
  wire signed [SampleW-1:0] d_value = rec_d;
  wire [QuietW-1:0] taps = rec_wideband ? TapsWide : TapsNarrow;
  wire [FieldW-1:0] threshold = cfg_nlp_gate[ThresholdLsb+:FieldW];
  wire [FieldW-1:0] fade_field = cfg_nlp_gate[FadeLsb+:FieldW];
  wire [FieldW-1:0] attack_field = cfg_nlp_ramp[AttackLsb+:FieldW];
  wire [FieldW-1:0] release_field = cfg_nlp_ramp[ReleaseLsb+:FieldW];
  wire [DbW-1:0] erl_db = erle[ErlLsb+:DbW];
  wire [DbW-1:0] erle_db = erle[ErleLsb+:DbW];

  // A zero step is taken as a whole step, which switches in one sample
  wire [WeightW-1:0] fade = (fade_field == {FieldW{1'b0}}) ? WeightOne : {1'b0, fade_field};
  wire [WeightW-1:0] attack = (attack_field == {FieldW{1'b0}}) ? WeightOne : {1'b0, attack_field};
  wire [WeightW-1:0] release_step = (release_field == {FieldW{1'b0}}) ? WeightOne : {1'b0, release_field};

  // Decisions and sums
  wire signed [ThresholdW-1:0] loss = $signed(
      {erl_db[DbW-1], erl_db}
  ) + $signed(
      {erle_db[DbW-1], erle_db}
  );
  wire gate_now = on_reg && rec_fit && far && !double_talk && loss_ok_reg;
  wire [WeightW-1:0] v_start = rec_fresh ? (rec_disable ? {WeightW{1'b0}} : WeightOne) : v_reg;
  wire [WeightW:0] v_up = {1'b0, v_start} + {1'b0, fade};
  wire [WeightW:0] w_up = {1'b0, w_reg} + {1'b0, release_step};

  // Seed, settling and trial samples, tested on seen before its update
  wire seed = seen_reg < SeedCount;
  wire settle = seen_reg < SettleCount;
  wire trial = seen_reg != SeenMax;

  // Operand of the trial shift
  wire [SeenW-1:0] trial_span = seen_reg - TrialBase;

  // Run thresholds on ps after its update and the level as the record found it
  // Test 2*ps and 8*ps against Bf << 11 as ps >> 10 and ps >> 8 against Bf.
  // Each pair agrees exactly, because Bf << 10 and Bf << 8 have no bits below
  // 2^10 and 2^8.
  wire ps_below_near = ({ps_reg, {NearShift{1'b0}}} < {{NearShift{1'b0}}, bg_reg}) ||
      (ps_reg[PowerW-1:NearDropShift] < {{NearPadW{1'b0}}, fit_level_reg});
  wire ps_below_far = ({ps_reg, {QualifyShift{1'b0}}} < {{QualifyShift{1'b0}}, bg_reg}) ||
      (ps_reg[PowerW-1:LevelDropShift] < {{LevelPadW{1'b0}}, fit_level_reg});

  // Excursion tests, on base as the record found it
  // Test Bf << 11 against 8*base as Bf << 8 against base, exactly as above.
  wire excursion = fq_reg && !seed;
  wire ps_over_bg = ps_reg > bg_reg;
  wire bg_within = {{AwayShift{1'b0}}, bg_reg} <= {ps_reg, {AwayShift{1'b0}}};
  wire base_known = base_reg != {PowerW{1'b0}};
  wire ps_over_base = ps_reg > base_reg;
  wire ps_away = {{AwayShift{1'b0}}, ps_reg} > {base_reg, {AwayShift{1'b0}}};
  wire bg_over_base = bg_reg > base_reg;
  wire level_over_base = ({{QualifyShift{1'b0}}, bg_reg} > {base_reg, {QualifyShift{1'b0}}}) ||
      ({{BasePadW{1'b0}}, fit_level_reg, {LevelDropShift{1'b0}}} > base_reg);

  // Start, fall and end of an excursion
  // A calm sample takes base from bg, which leaves 2*base above ps, so the
  // start tests the base as found on the other samples. taken is set only
  // while away, so the start and the fall exclude each other.
  wire calm = excursion && !away_reg && !settle && !ps_over_bg && bg_within;
  wire away_start = excursion && !away_reg && !calm && base_known && ps_away;
  wire fall_start = excursion && taken_reg && !fall_reg && ps_below_far && level_over_base;
  wire away_end = excursion && away_reg && !fall_start && !ps_over_base;
  wire snap = fall_start || (away_end && (span_reg == SpanMax) && bg_over_base);

  // Hold test and seed limits of a far-quiet sample
  wire held_next = !seed && !fall_reg && (above_reg || (held_reg && !near_reg));
  wire run_sample = fall_reg || (drop_reg && !away_reg);
  wire [LowW-1:0] run = rec_wideband ? RunWide : RunNarrow;
  wire fall_end = fall_reg && (low_reg == run);
  wire fall_again = fall_end && ({{QualifyShift{1'b0}}, ps_reg} > {bg_reg, {QualifyShift{1'b0}}});
  wire seed_keep = fall_again || (stale_reg == StaleMax);
  wire seed_start = (bg_reg[PowerW-1:SilenceW] == {(PowerW - SilenceW) {1'b0}}) ||
      (!away_reg && (low_reg == run)) || seed_keep;

  // Drop the rounding remainders. Both mixes are convex, so the bits above
  // the sample only repeat its sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FeedSumW-1:0] feed_summed = $signed(
      {feed_reg, {NoiseFracW{1'b0}}}
  ) + $signed(
      {{(FeedSumW - FeedLowW) {feed_low_reg[FeedLowW-1]}}, feed_low_reg}
  );
  wire signed [ProdW-1:0] excitation_rounded = prod_reg + ExcitationHalf;
  wire signed [RoundSumW-1:0] noise_rounded = $signed({cf_reg[NoiseW-1], cf_reg}) + NoiseHalf;
  wire signed [ProdW-1:0] res_sum = prod_reg + $signed(
      {{(ProdW - MixW) {d_value[SampleW-1]}}, d_value, MixHalf}
  );
  wire signed [ProdW-1:0] sout_sum = prod_reg + $signed(
      {{(ProdW - MixW) {cn_reg[SampleW-1]}}, cn_reg, MixHalf}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // Lag of the step's product, counted modulo eight
  wire [LagW-1:0] acf_lag = step[LagW-1:0] - (CalcAcfFirst[LagW-1:0] - 1'b1);
  wire [LagW-1:0] coef_lag = step[LagW-1:0] - (OpCoefFirst[LagW-1:0] - 1'b1);
  wire [LagW-1:0] history_lag = step[LagW-1:0] - (OpHistoryFirst[LagW-1:0] - 1'b1);


  // Find the highest set bit
  function [SmoothW-1:0] msb_index;
    input [SeenW-1:0] value;
    integer i;
    begin
      msb_index = {SmoothW{1'b0}};
      for (i = 1; i < SeenW; i = i + 1) begin
        if (value[i]) begin
          msb_index = i[SmoothW-1:0];
        end
      end
    end
  endfunction

  // Clear every bit of a level below its nine leading bits
  function [PowerW-1:0] lead_bits;
    input [PowerW-1:0] value;
    integer i;
    begin
      lead_bits = value;
      for (i = 0; i < PowerW - BaseMantW; i = i + 1) begin
        if (|(value >> (i + BaseMantW))) begin
          lead_bits[i] = 1'b0;
        end
      end
    end
  endfunction

  // Pack base as its leading bits and their shift
  function [BaseCodeW-1:0] base_encode;
    input [PowerW-1:0] value;
    integer i;
    begin
      base_encode = {{BaseShiftW{1'b0}}, value[BaseMantW-1:0]};
      for (i = BaseMantW; i < PowerW; i = i + 1) begin
        if (value[i]) begin
          base_encode = {i[BaseShiftW-1:0] - (BaseMantW[BaseShiftW-1:0] - 1'b1),
                         value[i-:BaseMantW]};
        end
      end
    end
  endfunction

  // Step the noise generator sixteen times
  function [LfsrW-1:0] lfsr_advance;
    input [LfsrW-1:0] value;
    integer i;
    reg [LfsrW-1:0] state;
    begin
      state = value;
      for (i = 0; i < LfsrSteps; i = i + 1) begin
        state = (state >> 1) ^ (state[0] ? LfsrTaps : {LfsrW{1'b0}});
      end
      lfsr_advance = state;
    end
  endfunction

  // Load context words
  always @(posedge clk) begin
    if (load_valid) begin
      case (load_word)
        WordHead: begin
          acf_reg[0] <= load_data[AcfW-1:0];
          count_reg  <= load_data[CountLsb+:CountW];
          hq_reg     <= load_data[HqLsb+:Order];
          seeded_reg <= load_data[SeededLsb];
          held_reg   <= load_data[HeldLsb];
          away_reg   <= load_data[AwayLsb];
          taken_reg  <= load_data[TakenLsb];
          fall_reg   <= load_data[FallLsb];
          span_reg   <= load_data[SpanLsb+:SpanW];
        end
        WordBackground: begin
          bg_reg <= load_data[PowerW-1:0];
          v_reg  <= load_data[WeightVLsb+:WeightW];
        end
        WordPower: begin
          ps_reg    <= load_data[PowerW-1:0];
          quiet_reg <= load_data[QuietLsb+:QuietW];
          low_reg   <= load_data[LowLsb+:LowW];
        end
        WordLfsr: begin
          lfsr_reg      <= load_data[LfsrW-1:0];
          w_reg         <= load_data[WeightWLsb+:WeightW];
          base_code_reg <= load_data[BaseLsb+:BaseCodeW];
        end
        WordNoiseLow: begin
          for (k = 1; k <= NoiseLowTaps; k = k + 1) begin
            noise_reg[k][NoiseW-1:NoiseFracW] <= load_data[NoiseHighW*(k-1)+:NoiseHighW];
          end
        end
        WordNoiseHigh: begin
          for (k = NoiseLowTaps + 1; k <= Order; k = k + 1) begin
            noise_reg[k][NoiseW-1:NoiseFracW] <= load_data[NoiseHighW*(k-NoiseLowTaps-1)+:NoiseHighW];
          end
          seen_reg  <= load_data[SeenLsb+:SeenW];
          stale_reg <= load_data[StaleLsb+:StaleW];
        end
        WordCoefLow: begin
          for (k = 1; k <= CoefLowTaps; k = k + 1) begin
            coef_reg[k] <= load_data[CoefW*(k-1)+:CoefW];
          end
        end
        WordCoefHigh: begin
          for (k = CoefLowTaps + 1; k <= Order; k = k + 1) begin
            coef_reg[k] <= load_data[CoefW*(k-CoefLowTaps-1)+:CoefW];
          end
        end
        WordGain: begin
          gain_reg      <= load_data[GainW-1:0];
          fit_level_reg <= load_data[LevelLsb+:LevelW];
        end
        default: begin
          if (load_word <= WordAcfLast) begin
            acf_reg[load_word[LagW-1:0]] <= load_data[AcfW-1:0];
            he_reg[load_word[LagW-1:0]] <= load_data[HistoryLsb+:SampleW];
            noise_reg[load_word[LagW-1:0]][NoiseFracW-1:0] <= load_data[NoiseFracLsb+:NoiseFracW];
          end
        end
      endcase
    end

    // Start the next block
    if (close_clear) begin
      for (k = 0; k <= Order; k = k + 1) begin
        acf_reg[k] <= {AcfW{1'b0}};
      end
      count_reg  <= {CountW{1'b0}};
      hq_reg     <= {Order{1'b0}};
      seeded_reg <= 1'b0;
      if (away_reg && ((count_reg != {CountW{1'b0}}) || held_reg) &&
          (span_reg != SpanMax)) begin
        span_reg <= span_reg + 1'b1;
      end
    end

    // Update the autocorrelations
    if (calc_valid && (step >= CalcAcfFirst) && (step <= CalcAcfLast) && q_reg && hq_reg[acf_lag]) begin
      acf_reg[acf_lag] <= acf_reg[acf_lag] + prod_reg[AcfW-1:0];
    end
    if (calc_valid && (step == CalcCount) && q_reg) begin
      acf_reg[0] <= acf_reg[0] + $signed({{(AcfW - SquareW) {1'b0}}, esq_reg});
      count_reg  <= (count_reg == CountMax) ? CountMax : count_reg + 1'b1;
    end

    // Background level
    if (calc_valid && (step == CalcLeak)) begin
      lfsr_reg <= lfsr_advance(lfsr_reg);
      if (!rec_missing) begin
        if (far) begin
          quiet_reg <= {QuietW{1'b0}};
        end else if (quiet_reg != QuietMax) begin
          quiet_reg <= quiet_reg + 1'b1;
        end
      end
    end
    if (calc_valid && (step == CalcPower) && !rec_missing) begin
      ps_reg <= ps_leak_reg + {prod_reg[PowerW-PowerShift-1:0], {PowerShift{1'b0}}};
    end

    // Follow an excursion above the background
    if (calc_valid && (step == CalcExcursion)) begin
      if (calm) begin
        base_reg <= lead_bits(bg_reg);
      end
      if (away_start) begin
        away_reg <= 1'b1;
        span_reg <= {SpanW{1'b0}};
      end
      if (fall_start) begin
        fall_reg <= 1'b1;
        low_reg  <= {LowW{1'b0}};
      end
      if (away_end) begin
        away_reg  <= 1'b0;
        taken_reg <= 1'b0;
        fall_reg  <= 1'b0;
      end
    end

    // Hold the sample, and snap bg to base ahead of its step
    if (calc_valid && (step == CalcHeld) && fq_reg) begin
      held_reg <= held_next;
    end
    if (calc_valid && (step == CalcSnap) && snap_reg) begin
      bg_reg <= base_reg;
    end

    // Step bg, which does not rise while it falls back
    if (calc_valid && (step == CalcBackground)) begin
      if (fq_reg && seed) begin
        bg_reg <= ps_reg;
      end else if (q_reg && !(fall_reg && rise_reg)) begin
        bg_reg <= bg_reg + shifted_reg[PowerW-1:0];
      end
      if ((fq_reg && settle) || snap_reg) begin
        seeded_reg <= 1'b1;
      end
    end

    // Count the run or the fall and the samples since a qualifying one
    // Neither count passes its limit, because reaching it ends the fall or
    // restarts the seed, and both clear the count.
    if (calc_valid && (step == CalcBackground) && fq_reg) begin
      low_reg   <= run_sample ? low_reg + 1'b1 : {LowW{1'b0}};
      stale_reg <= q_reg ? {StaleW{1'b0}} : stale_reg + 1'b1;
    end

    // End the fall and count far-quiet samples since the seed started
    // Take the count one step after the background update, so that the tests
    // read the new bg from its register rather than from the adder. A start by
    // the stale limit or at the end of a fall keeps the excursion and base.
    if (calc_valid && (step == CalcSeen) && fq_reg) begin
      if (fall_end) begin
        fall_reg <= 1'b0;
        low_reg  <= {LowW{1'b0}};
      end
      if (away_reg && (stale_reg == StaleMax)) begin
        taken_reg <= 1'b1;
      end
      if (seed_start) begin
        seen_reg  <= {SeenW{1'b0}};
        stale_reg <= {StaleW{1'b0}};
        low_reg   <= {LowW{1'b0}};
        fall_reg  <= 1'b0;
        if (!seed_keep) begin
          away_reg  <= 1'b0;
          taken_reg <= 1'b0;
          base_reg  <= {PowerW{1'b0}};
        end
      end else if (seen_reg != SeenMax) begin
        seen_reg <= seen_reg + 1'b1;
      end
    end

    // Unpack base for the record and pack it again after the seed count
    if (calc_valid && (step == CalcBaseDecode)) begin
      base_reg <= {{(PowerW - BaseMantW) {1'b0}}, base_code_reg[BaseMantW-1:0]} <<
          base_code_reg[BaseMantW+:BaseShiftW];
    end
    if (calc_valid && (step == CalcBaseCode)) begin
      base_code_reg <= base_encode(base_reg);
    end

    // Crossfade weights
    // The targets are 0 and 65536 and the weights never leave that range, so
    // each update is one step clamped at its target.
    if (mix_valid && (step == MixWeights)) begin
      if (rec_disable) begin
        v_reg <= (v_start > fade) ? v_start - fade : {WeightW{1'b0}};
      end else begin
        v_reg <= (v_up > {1'b0, WeightOne}) ? WeightOne : v_up[WeightW-1:0];
      end
      if (gate_now) begin
        w_reg <= (w_reg > attack) ? w_reg - attack : {WeightW{1'b0}};
      end else begin
        w_reg <= (w_up > {1'b0, WeightOne}) ? WeightOne : w_up[WeightW-1:0];
      end
    end

    // Shift the error and noise histories
    if (calc_valid && (step == CalcShift)) begin
      for (k = Order; k > 1; k = k - 1) begin
        he_reg[k]    <= he_reg[k-1];
        noise_reg[k] <= noise_reg[k-1];
      end
      he_reg[1]    <= e_value;
      noise_reg[1] <= cf_reg;
      hq_reg       <= {hq_reg[Order-1:1], q_reg};
    end
  end

  // Select the multiplier operands
  // Operands chosen in step i reach prod_reg at the end of step i+1, so the
  // product is used in step i+2. A feedback product is split at the fraction
  // of the filter state, and the low multiplier takes the fraction bits.
  always @(*) begin
    op_a_next   = {{(OpAW - SampleW) {e_value[SampleW-1]}}, e_value};
    op_b_next   = {{(OpBW - SampleW) {e_value[SampleW-1]}}, e_value};
    op_low_next = {OpLowW{1'b0}};
    if (calc_valid || mix_valid) begin
      if (mix_valid && (step == MixOpResidual)) begin
        op_a_next = $signed({{(OpAW - WeightW) {1'b0}}, v_reg});
        op_b_next = ed_reg;
      end else if (mix_valid && (step == MixOpOutput)) begin
        op_a_next = $signed({{(OpAW - WeightW) {1'b0}}, w_reg});
        op_b_next = rc_reg;
      end else if (calc_valid && (step == OpGain)) begin
        op_a_next = $signed({{(OpAW - GainW) {1'b0}}, gain_reg});
        op_b_next = {lfsr_reg[SampleW-1], lfsr_reg[SampleW-1:0]};
      end else if (calc_valid && (step >= OpCoefFirst) && (step <= OpCoefLast)) begin
        op_a_next   = {{(OpAW - CoefW) {coef_reg[coef_lag][CoefW-1]}}, coef_reg[coef_lag]};
        op_b_next   = {noise_reg[coef_lag][NoiseW-1], noise_reg[coef_lag][NoiseW-1:NoiseFracW]};
        op_low_next = {1'b0, noise_reg[coef_lag][NoiseFracW-1:0]};
      end else if (calc_valid && (step >= OpHistoryFirst) && (step <= OpHistoryLast)) begin
        op_b_next = {he_reg[history_lag][SampleW-1], he_reg[history_lag]};
      end
    end
  end

  always @(posedge clk) begin
    op_a_reg     <= op_a_next;
    op_b_reg     <= op_b_next;
    op_low_reg   <= op_low_next;
    prod_reg     <= op_a_reg * op_b_reg;
    prod_low_reg <= $signed(op_a_reg[CoefW-1:0]) * op_low_reg;
  end

  // Background level and comfort noise
  always @(posedge clk) begin
    if (calc_valid) begin
      case (step)
        CalcLeak: begin
          ps_leak_reg <= ps_reg - (ps_reg >> LeakShift);
          ed_reg <= $signed({e_value[SampleW-1], e_value}) - $signed({d_value[SampleW-1], d_value});
        end
        CalcQuiet: begin
          fq_reg <= !rec_missing && (quiet_reg >= taps);
          trial_shift_reg <= TrialShiftMin + msb_index(trial_span);
        end
        CalcPower: begin
          esq_reg <= prod_reg[SquareW-1:0];
          if (trial && (cfg_smooth > trial_shift_reg)) begin
            settled_shift_reg <= trial_shift_reg;
          end else begin
            settled_shift_reg <= cfg_smooth;
          end
        end
        CalcQualify: begin
          above_reg <= ({{QualifyShift{1'b0}}, ps_reg} > {bg_reg, {QualifyShift{1'b0}}}) ||
              (rec_fit && !settle &&
              ({{BoundPadW{1'b0}}, ps_reg[PowerW-1:BoundShift]} > fit_level_reg));
          near_reg <= ({{NearShift{1'b0}}, ps_reg} <= {bg_reg, {NearShift{1'b0}}});
          drop_reg <= fq_reg && !seed && (trial ? ps_below_near : ps_below_far);
          snap_reg <= snap;
          rise_reg <= snap ? ps_over_base : ps_over_bg;
          diff_reg <= $signed({1'b0, ps_reg}) - $signed({1'b0, bg_reg});
          base_diff_reg <= $signed({1'b0, ps_reg}) - $signed({1'b0, base_reg});
          // Choose the shift a step ahead, so that a register drives the
          // amount of the barrel shift.
          shift_reg <= settle ? cfg_settle_smooth : settled_shift_reg;
          excitation_reg <= excitation_rounded[ExcW+ExcShift-1:ExcShift];
        end
        CalcFeedFirst: begin
          q_reg <= fq_reg && (seed || !held_next);
          shifted_reg <= (snap_reg ? base_diff_reg : diff_reg) >>> shift_reg;
          feed_reg <= prod_reg[FeedW-1:0];
          feed_low_reg <= {{(FeedLowW - ProdLowW) {prod_low_reg[ProdLowW-1]}}, prod_low_reg} +
              FeedHalf;
        end
        CalcRound: begin
          feed_round_reg <= feed_summed[FeedSumW-1:FeedShift];
        end
        CalcNoise: begin
          cf_reg <= saturate_noise({{(NoiseSumW - ExcW) {excitation_reg[ExcW-1]}}, excitation_reg} -
              {feed_round_reg[FeedRoundW-1], feed_round_reg});
        end
        CalcCount: begin
          cn_reg <= saturate_sample(noise_rounded[RoundSumW-1:NoiseFracW]);
        end
        default: begin
          if ((step > CalcFeedFirst) && (step <= CalcFeedLast)) begin
            feed_reg <= feed_reg + prod_reg[FeedW-1:0];
            feed_low_reg <= feed_low_reg + {{(FeedLowW - ProdLowW) {prod_low_reg[ProdLowW-1]}}, prod_low_reg};
          end
        end
      endcase
    end
  end

  // Clamp the comfort-noise sum to the filter state
  function [NoiseW-1:0] saturate_noise;
    input signed [NoiseSumW-1:0] value;
    begin
      if (value > NoiseMax) begin
        saturate_noise = NoiseMax[NoiseW-1:0];
      end else if (value < NoiseMin) begin
        saturate_noise = NoiseMin[NoiseW-1:0];
      end else begin
        saturate_noise = value[NoiseW-1:0];
      end
    end
  endfunction

  // Clamp the rounded comfort noise to a sample
  function [SampleW-1:0] saturate_sample;
    input signed [RoundSumW-NoiseFracW-1:0] value;
    begin
      if (value > SampleMax) begin
        saturate_sample = SampleMax[SampleW-1:0];
      end else if (value < SampleMin) begin
        saturate_sample = SampleMin[SampleW-1:0];
      end else begin
        saturate_sample = value[SampleW-1:0];
      end
    end
  endfunction

  // Output mix

  always @(posedge clk) begin
    if (mix_valid) begin
      case (step)
        MixLoss: begin
          loss_ok_reg <= loss >= $signed({threshold[FieldW-1], threshold});
          on_reg <= nlp_enable && !nlp_off && !rec_disable;
        end
        MixWeights: begin
          gate_reg <= gate_now;
        end
        MixResidual: begin
          res_reg <= res_sum[MixW-1:WeightFracW];
        end
        MixDifference: begin
          rc_reg <= $signed({res_reg[SampleW-1], res_reg}) - $signed({cn_reg[SampleW-1], cn_reg});
        end
        MixOutput: begin
          sout_reg <= sout_sum[MixW-1:WeightFracW];
        end
        default: begin
        end
      endcase
    end
  end

  // Pack context words
  always @(*) begin
    write_data = {WordW{1'b0}};
    case (write_word)
      WordHead: begin
        write_data[AcfW-1:0] = acf_reg[0];
        write_data[CountLsb+:CountW] = count_reg;
        write_data[HqLsb+:Order] = hq_reg;
        write_data[SeededLsb] = seeded_reg;
        write_data[HeldLsb] = held_reg;
        write_data[AwayLsb] = away_reg;
        write_data[TakenLsb] = taken_reg;
        write_data[FallLsb] = fall_reg;
        write_data[SpanLsb+:SpanW] = span_reg;
      end
      WordBackground: begin
        write_data[PowerW-1:0] = bg_reg;
        write_data[WeightVLsb+:WeightW] = v_reg;
      end
      WordPower: begin
        write_data[PowerW-1:0] = ps_reg;
        write_data[QuietLsb+:QuietW] = quiet_reg;
        write_data[LowLsb+:LowW] = low_reg;
      end
      WordLfsr: begin
        write_data[LfsrW-1:0] = lfsr_reg;
        write_data[WeightWLsb+:WeightW] = w_reg;
        write_data[BaseLsb+:BaseCodeW] = base_code_reg;
      end
      WordNoiseLow: begin
        for (lane = 1; lane <= NoiseLowTaps; lane = lane + 1) begin
          write_data[NoiseHighW*(lane-1)+:NoiseHighW] = noise_reg[lane][NoiseW-1:NoiseFracW];
        end
      end
      WordNoiseHigh: begin
        for (lane = NoiseLowTaps + 1; lane <= Order; lane = lane + 1) begin
          write_data[NoiseHighW*(lane-NoiseLowTaps-1)+:NoiseHighW] =
              noise_reg[lane][NoiseW-1:NoiseFracW];
        end
        write_data[SeenLsb+:SeenW] = seen_reg;
        write_data[StaleLsb+:StaleW] = stale_reg;
      end
      default: begin
        if (write_word <= WordAcfLast) begin
          write_data[AcfW-1:0] = acf_reg[write_word[LagW-1:0]];
          write_data[HistoryLsb+:SampleW] = he_reg[write_word[LagW-1:0]];
          write_data[NoiseFracLsb+:NoiseFracW] = noise_reg[write_word[LagW-1:0]][NoiseFracW-1:0];
        end
      end
    endcase
  end

  // Hand the block to the refit
  genvar lag;
  generate
    for (lag = 0; lag <= Order; lag = lag + 1) begin : g_block
      assign block_acf[lag*AcfW+:AcfW] = acf_reg[lag];
    end
  endgenerate

  assign block_count = count_reg;
  assign block_bg = bg_reg;
  assign block_seeded = seeded_reg;
  assign sout = sout_reg;
  assign gate = gate_reg;

endmodule
