// Comfort-noise refit engine

`include "mh_defs.vh"

module mh_nlp_refit #(
    parameter integer NUM_CHANNELS = 32
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        start,
    input  wire [                        `MH_CH_W-1:0] start_channel,
    input  wire [ `MH_NLP_ACF_W*(`MH_NLP_ORDER+1)-1:0] start_acf,
    input  wire [                 `MH_NLP_COUNT_W-1:0] start_count,
    input  wire [                 `MH_NLP_POWER_W-1:0] start_bg,
    input  wire [`MH_NLP_BACKGROUND_MIN_QUALIFY_W-1:0] start_min_qualify,
    input  wire                                        start_shaped,
    output wire                                        busy,
    output wire                                        done,
    output wire [                        `MH_CH_W-1:0] done_channel,
    output wire                                        done_ok,
    output wire [    `MH_NLP_COEF_W*`MH_NLP_ORDER-1:0] done_coef,
    output wire [                  `MH_NLP_GAIN_W-1:0] done_gain,
    output wire [                 `MH_NLP_LEVEL_W-1:0] done_level,
    output wire                                        done_shaped,
    output wire                                        lp_recip_req,
    output wire [                  `MH_RECIP_IN_W-1:0] lp_recip_in,
    input  wire                                        lp_recip_ready,
    input  wire                                        lp_recip_valid,
    input  wire [                `MH_RECIP_MANT_W-1:0] lp_recip_mant,
    input  wire [                 `MH_RECIP_EXP_W-1:0] lp_recip_exp
);

  localparam integer ChW = `MH_CH_W;
  localparam integer MantW = `MH_RECIP_MANT_W;

  // Block handed over by the processor
  localparam integer Order = `MH_NLP_ORDER;
  localparam integer Lags = Order + 1;
  localparam integer CountW = `MH_NLP_COUNT_W;
  localparam integer QualifyW = `MH_NLP_BACKGROUND_MIN_QUALIFY_W;
  localparam integer BgW = `MH_NLP_POWER_W;

  // Normalized autocorrelation, r[0] in [2^22, 2^23) before the correction
  localparam integer NormW = 25;
  localparam integer AvgW = `MH_NLP_AVG_W;
  localparam integer CorrectShift = 9;

  // Levinson-Durbin values
  localparam integer FracBits = 15;
  localparam integer CoefW = `MH_NLP_COEF_W;
  localparam integer ReflW = `MH_NLP_REFL_W;
  localparam integer SumW = 48;
  localparam integer AccW = 32;
  localparam integer HalfW = AccW / 2;
  localparam integer QuotProdW = `MH_NLP_QUOT_PRODUCT_W;
  localparam integer UpdateProdW = ReflW + CoefW;
  localparam integer SquareW = 2 * FracBits;
  localparam integer FactorShift = 14;
  localparam integer FactorW = 17;
  localparam integer EnergyW = `MH_NLP_FIT_ENERGY_W;
  localparam integer RhoW = `MH_NLP_RHO_W;
  localparam integer ScaleShift = 16;
  localparam integer OrderW = `MH_NLP_LAG_W;
  localparam integer IndexW = `MH_NLP_LAG_W;

  // Shared multiplier, 25 x 25 signed
  localparam integer MulW = 25;
  localparam integer ProdW = 2 * MulW;

  // Excitation gain
  localparam integer GainW = `MH_NLP_GAIN_W;
  localparam integer TripleW = RhoW + 1;
  localparam integer BgSplit = 24;
  localparam integer BgHighW = BgW - BgSplit;
  localparam integer LevelW = `MH_NLP_LEVEL_W;
  localparam integer LevelShift = BgW - LevelW;
  localparam integer GainProdW = `MH_NLP_GAIN_PRODUCT_W;
  localparam integer RootCountW = 5;
  localparam [RootCountW-1:0] RootLast = GainW[RootCountW-1:0] - 1'b1;

  // Constants
  localparam [RhoW-1:0] RhoOne = 17'h1_0000;
  localparam [OrderW-1:0] OrderFirst = 3'd1;
  localparam [OrderW-1:0] OrderLast = Order[OrderW-1:0];
  localparam [IndexW-1:0] IndexFirst = 3'd1;
  localparam [IndexW-1:0] IndexLast = Order[IndexW-1:0];

  // Multiplier product kinds
  localparam integer KindW = 4;
  localparam [KindW-1:0] KindDot = 4'd0;
  localparam [KindW-1:0] KindQuotLow = 4'd1;
  localparam [KindW-1:0] KindQuotHigh = 4'd2;
  localparam [KindW-1:0] KindSquare = 4'd3;
  localparam [KindW-1:0] KindUpdate = 4'd4;
  localparam [KindW-1:0] KindEnergy = 4'd5;
  localparam [KindW-1:0] KindRho = 4'd6;
  localparam [KindW-1:0] KindGainLow = 4'd7;
  localparam [KindW-1:0] KindGainHigh = 4'd8;

  // Sequencer states
  localparam integer StateW = 5;
  localparam [StateW-1:0] StateIdle = 5'd0;
  localparam [StateW-1:0] StateCheck = 5'd1;
  localparam [StateW-1:0] StateNormalize = 5'd2;
  localparam [StateW-1:0] StateCorrect = 5'd3;
  localparam [StateW-1:0] StateOrder = 5'd4;
  localparam [StateW-1:0] StateDot = 5'd5;
  localparam [StateW-1:0] StateDotDrain = 5'd6;
  localparam [StateW-1:0] StateAcc = 5'd7;
  localparam [StateW-1:0] StateRecipWait = 5'd8;
  localparam [StateW-1:0] StateQuotHigh = 5'd9;
  localparam [StateW-1:0] StateQuotDrain = 5'd10;
  localparam [StateW-1:0] StateShift = 5'd11;
  localparam [StateW-1:0] StateGuard = 5'd12;
  localparam [StateW-1:0] StateSquare = 5'd13;
  localparam [StateW-1:0] StateUpdate = 5'd14;
  localparam [StateW-1:0] StateEnergy = 5'd15;
  localparam [StateW-1:0] StateRho = 5'd16;
  localparam [StateW-1:0] StateEnergyDrain = 5'd17;
  localparam [StateW-1:0] StateTriple = 5'd18;
  localparam [StateW-1:0] StateGainLow = 5'd19;
  localparam [StateW-1:0] StateGainHigh = 5'd20;
  localparam [StateW-1:0] StateGainDrain = 5'd21;
  localparam [StateW-1:0] StateRoot = 5'd22;
  localparam [StateW-1:0] StateDone = 5'd23;
  localparam [StateW-1:0] StateFlat = 5'd24;
  localparam [StateW-1:0] StateBlend = 5'd25;
  localparam [StateW-1:0] StateStore = 5'd26;

  integer                       slot;
  integer                       lag_slot;

  // Sequencer
  reg         [     StateW-1:0] state_reg;
  reg         [     StateW-1:0] state_next;
  reg         [     OrderW-1:0] order_reg;
  reg         [     IndexW-1:0] index_reg;
  reg         [ RootCountW-1:0] root_count_reg;
  reg                           ok_reg;
  wire                          shaped;
  reg                           shaped_out_reg;
  wire                          qualify_fail;
  wire                          level_zero;
  wire                          guard_ok;
  wire                          pipe_idle;
  wire                          index_end;

  // Block
  reg         [        ChW-1:0] channel_reg;
  reg         [     CountW-1:0] count_reg;
  reg         [   QualifyW-1:0] qualify_reg;
  wire        [        BgW-1:0] level;

  // Levinson-Durbin state
  reg         [ Lags*NormW-1:0] r_reg;
  wire        [Order*CoefW-1:0] coef_reg;
  wire        [Order*CoefW-1:0] base_reg;
  reg         [    EnergyW-1:0] energy_reg;
  reg         [       RhoW-1:0] rho_reg;
  reg         [    FactorW-1:0] factor_reg;
  reg signed  [       SumW-1:0] sum_reg;
  reg         [       AccW-1:0] acc_reg;
  wire        [      ReflW-1:0] refl;
  wire        [  Lags*AvgW-1:0] average;
  wire        [       AvgW-1:0] average_first;
  wire        [      NormW-1:0] r_first_corrected;

  // Operands picked by index
  reg         [      CoefW-1:0] coef_index;
  reg         [      NormW-1:0] r_lag;
  reg         [      NormW-1:0] r_order;
  reg         [      CoefW-1:0] base_lag;

  // Reciprocal of E
  wire                          have;
  wire        [      MantW-1:0] mant;

  // Shared multiplier and its product tags
  reg signed  [       MulW-1:0] mul_a_reg;
  reg signed  [       MulW-1:0] mul_b_reg;
  reg signed  [       MulW-1:0] mul_a_next;
  reg signed  [       MulW-1:0] mul_b_next;
  reg                           issue_next;
  reg         [      KindW-1:0] kind_next;
  reg                           issue_valid_reg;
  reg         [      KindW-1:0] issue_kind_reg;
  reg         [     IndexW-1:0] issue_index_reg;
  reg                           product_valid_reg;
  reg         [      KindW-1:0] product_kind_reg;
  reg         [     IndexW-1:0] product_index_reg;
  wire                          take_dot;
  wire                          take_quot_low;
  wire                          take_quot_high;
  wire                          take_square;
  wire                          take_update;
  wire                          take_energy;
  wire                          take_rho;
  wire                          take_gain_low;
  wire                          take_gain_high;

  // Excitation gain
  wire        [    TripleW-1:0] triple;
  wire        [      GainW-1:0] root;

  // Keep only the live bits of these values. Products stay below 2^48, and the
  // rounding, scaling and root steps drop their low or high bits on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [      ProdW-1:0] product_reg;
  wire signed [       SumW-1:0] acc_full;
  wire        [      SquareW:0] square_left;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sign-extend a coefficient to a multiplier operand
  function signed [MulW-1:0] coef_operand;
    input [CoefW-1:0] value;
    begin
      coef_operand = {{(MulW - CoefW) {value[CoefW-1]}}, value};
    end
  endfunction

  // Check the block
  assign qualify_fail = (count_reg == {CountW{1'b0}}) ||
      ({{(QualifyW - CountW) {1'b0}}, count_reg} < qualify_reg);

  // Pick operands by order and index
  always @(*) begin
    coef_index = {CoefW{1'b0}};
    r_lag      = {NormW{1'b0}};
    r_order    = {NormW{1'b0}};
    base_lag   = {CoefW{1'b0}};
    for (slot = 1; slot <= Order; slot = slot + 1) begin
      if (index_reg == slot[IndexW-1:0]) begin
        coef_index = coef_reg[(slot-1)*CoefW+:CoefW];
      end
      if ((order_reg - index_reg) == slot[IndexW-1:0]) begin
        r_lag    = r_reg[slot*NormW+:NormW];
        base_lag = base_reg[(slot-1)*CoefW+:CoefW];
      end
      if (order_reg == slot[OrderW-1:0]) begin
        r_order = r_reg[slot*NormW+:NormW];
      end
    end
  end

  // Advance the sequencer
  assign pipe_idle = !issue_valid_reg && !product_valid_reg;
  assign index_end = (index_reg + 1'b1) == order_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      StateIdle: begin
        if (start) begin
          state_next = StateCheck;
        end
      end
      StateCheck: begin
        if (qualify_fail) begin
          state_next = StateDone;
        end else begin
          state_next = (level_zero && !shaped) ? StateFlat : StateNormalize;
        end
      end
      StateNormalize: begin
        if (index_reg == IndexLast) begin
          state_next = StateBlend;
        end
      end
      StateBlend: begin
        if (index_reg == {IndexW{1'b0}}) begin
          state_next = StateStore;
        end
      end
      StateStore: begin
        if (index_reg == IndexLast) begin
          state_next = StateCorrect;
        end
      end
      StateCorrect: begin
        state_next = StateOrder;
      end
      StateOrder: begin
        state_next = (order_reg == OrderFirst) ? StateAcc : StateDot;
      end
      StateDot: begin
        if (index_end) begin
          state_next = StateDotDrain;
        end
      end
      StateDotDrain: begin
        if (pipe_idle) begin
          state_next = StateAcc;
        end
      end
      StateAcc: begin
        state_next = StateRecipWait;
      end
      StateRecipWait: begin
        if (have) begin
          state_next = StateQuotHigh;
        end
      end
      StateQuotHigh: begin
        state_next = StateQuotDrain;
      end
      StateQuotDrain: begin
        if (pipe_idle) begin
          state_next = StateShift;
        end
      end
      StateShift: begin
        state_next = StateGuard;
      end
      StateGuard: begin
        state_next = guard_ok ? StateSquare : StateFlat;
      end
      StateSquare: begin
        state_next = (order_reg == OrderFirst) ? StateEnergy : StateUpdate;
      end
      StateUpdate: begin
        if (index_end) begin
          state_next = StateEnergy;
        end
      end
      StateEnergy: begin
        if (pipe_idle) begin
          state_next = StateRho;
        end
      end
      StateRho: begin
        state_next = StateEnergyDrain;
      end
      StateEnergyDrain: begin
        if (pipe_idle) begin
          state_next = (order_reg == OrderLast) ? StateTriple : StateOrder;
        end
      end
      StateFlat: begin
        state_next = StateTriple;
      end
      StateTriple: begin
        state_next = StateGainLow;
      end
      StateGainLow: begin
        state_next = StateGainHigh;
      end
      StateGainHigh: begin
        state_next = StateGainDrain;
      end
      StateGainDrain: begin
        if (pipe_idle) begin
          state_next = StateRoot;
        end
      end
      StateRoot: begin
        if (root_count_reg == RootLast) begin
          state_next = StateDone;
        end
      end
      default: begin
        state_next = StateIdle;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= StateIdle;
    end else begin
      state_reg <= state_next;
    end
  end

  // Count orders, lags and root bits
  always @(posedge clk) begin
    if (!rst_n) begin
      order_reg      <= OrderFirst;
      index_reg      <= {IndexW{1'b0}};
      root_count_reg <= {RootCountW{1'b0}};
    end else begin
      case (state_reg)
        StateCheck: begin
          index_reg <= {IndexW{1'b0}};
        end
        StateNormalize, StateStore, StateDot, StateUpdate: begin
          index_reg <= index_reg + 1'b1;
        end
        StateBlend: begin
          if (index_reg != {IndexW{1'b0}}) begin
            index_reg <= index_reg + 1'b1;
          end
        end
        StateCorrect: begin
          order_reg <= OrderFirst;
        end
        StateOrder, StateSquare: begin
          index_reg <= IndexFirst;
        end
        StateEnergyDrain: begin
          if (pipe_idle && (order_reg != OrderLast)) begin
            order_reg <= order_reg + 1'b1;
          end
        end
        StateGainDrain: begin
          root_count_reg <= {RootCountW{1'b0}};
        end
        StateRoot: begin
          root_count_reg <= root_count_reg + 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // Record the outcome on entry to the done state
  always @(posedge clk) begin
    if (!rst_n) begin
      ok_reg <= 1'b0;
    end else if ((state_reg != StateDone) && (state_next == StateDone)) begin
      ok_reg <= (state_reg == StateRoot);
    end
  end

  // Keep the shaped flag after the refit
  always @(posedge clk) begin
    if (!rst_n) begin
      shaped_out_reg <= 1'b0;
    end else if ((state_reg == StateIdle) && start) begin
      shaped_out_reg <= start_shaped;
    end else if ((state_reg == StateCheck) && !qualify_fail && !level_zero) begin
      shaped_out_reg <= 1'b1;
    end
  end

  // Latch the block
  always @(posedge clk) begin
    if ((state_reg == StateIdle) && start) begin
      channel_reg <= start_channel;
      count_reg   <= start_count;
      qualify_reg <= start_min_qualify;
    end
  end

  // Normalize the block and fold it into the channel's average
  mh_nlp_refit_shape #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_shape (
      .clk(clk),
      .rst_n(rst_n),
      .load((state_reg == StateIdle) && start),
      .load_channel(start_channel),
      .load_acf(start_acf),
      .load_shaped(start_shaped),
      .load_bg(start_bg),
      .shaped(shaped),
      .level_zero(level_zero),
      .check(state_reg == StateCheck),
      .normalize(state_reg == StateNormalize),
      .store(state_reg == StateStore),
      .lag(index_reg),
      .average(average),
      .level_read((state_reg == StateBlend) && (index_reg != {IndexW{1'b0}})),
      .level_write(state_reg == StateCorrect),
      .level(level)
  );

  // Load the average with r[0] corrected
  assign average_first = average[AvgW-1:0];
  assign r_first_corrected = {1'b0, average_first} + {1'b0, average_first >> CorrectShift};

  always @(posedge clk) begin
    if (state_reg == StateCorrect) begin
      for (lag_slot = 1; lag_slot < Lags; lag_slot = lag_slot + 1) begin
        r_reg[lag_slot*NormW+:NormW] <= {
          average[lag_slot*AvgW+AvgW-1], average[lag_slot*AvgW+:AvgW]
        };
      end
      r_reg[NormW-1:0] <= r_first_corrected;
    end
  end

  // Take the reciprocal of E and form kq
  mh_nlp_refit_recip u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .request(state_reg == StateOrder),
      .energy(energy_reg),
      .lp_recip_req(lp_recip_req),
      .lp_recip_in(lp_recip_in),
      .lp_recip_ready(lp_recip_ready),
      .lp_recip_valid(lp_recip_valid),
      .lp_recip_mant(lp_recip_mant),
      .lp_recip_exp(lp_recip_exp),
      .have(have),
      .mant(mant),
      .low_valid(take_quot_low),
      .high_valid(take_quot_high),
      .product(product_reg[QuotProdW-1:0]),
      .scale(state_reg == StateShift),
      .negate(state_reg == StateGuard),
      .guard_ok(guard_ok),
      .refl(refl)
  );

  // Select multiplier operands
  always @(*) begin
    issue_next = 1'b0;
    kind_next  = KindDot;
    mul_a_next = {MulW{1'b0}};
    mul_b_next = {MulW{1'b0}};
    case (state_reg)
      StateDot: begin
        issue_next = 1'b1;
        kind_next  = KindDot;
        mul_a_next = coef_operand(coef_index);
        mul_b_next = r_lag;
      end
      StateRecipWait: begin
        issue_next = have;
        kind_next  = KindQuotLow;
        mul_a_next = {{(MulW - HalfW) {1'b0}}, acc_reg[HalfW-1:0]};
        mul_b_next = {{(MulW - MantW) {1'b0}}, mant};
      end
      StateQuotHigh: begin
        issue_next = 1'b1;
        kind_next  = KindQuotHigh;
        mul_a_next = {{(MulW - HalfW) {acc_reg[AccW-1]}}, acc_reg[AccW-1:HalfW]};
        mul_b_next = {{(MulW - MantW) {1'b0}}, mant};
      end
      StateSquare: begin
        issue_next = 1'b1;
        kind_next  = KindSquare;
        mul_a_next = {{(MulW - ReflW) {refl[ReflW-1]}}, refl};
        mul_b_next = {{(MulW - ReflW) {refl[ReflW-1]}}, refl};
      end
      StateUpdate: begin
        issue_next = 1'b1;
        kind_next  = KindUpdate;
        mul_a_next = {{(MulW - ReflW) {refl[ReflW-1]}}, refl};
        mul_b_next = coef_operand(base_lag);
      end
      StateEnergy: begin
        issue_next = pipe_idle;
        kind_next  = KindEnergy;
        mul_a_next = {{(MulW - EnergyW) {1'b0}}, energy_reg};
        mul_b_next = {{(MulW - FactorW) {1'b0}}, factor_reg};
      end
      StateRho: begin
        issue_next = 1'b1;
        kind_next  = KindRho;
        mul_a_next = {{(MulW - RhoW) {1'b0}}, rho_reg};
        mul_b_next = {{(MulW - FactorW) {1'b0}}, factor_reg};
      end
      StateGainLow: begin
        issue_next = 1'b1;
        kind_next  = KindGainLow;
        mul_a_next = {{(MulW - BgSplit) {1'b0}}, level[BgSplit-1:0]};
        mul_b_next = {{(MulW - TripleW) {1'b0}}, triple};
      end
      StateGainHigh: begin
        issue_next = 1'b1;
        kind_next  = KindGainHigh;
        mul_a_next = {{(MulW - BgHighW) {1'b0}}, level[BgW-1:BgSplit]};
        mul_b_next = {{(MulW - TripleW) {1'b0}}, triple};
      end
      default: begin
      end
    endcase
  end

  // Multiply
  always @(posedge clk) begin
    mul_a_reg   <= mul_a_next;
    mul_b_reg   <= mul_b_next;
    product_reg <= mul_a_reg * mul_b_reg;
  end

  // Carry each product's kind and index
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg   <= 1'b0;
      issue_kind_reg    <= KindDot;
      issue_index_reg   <= {IndexW{1'b0}};
      product_valid_reg <= 1'b0;
      product_kind_reg  <= KindDot;
      product_index_reg <= {IndexW{1'b0}};
    end else begin
      issue_valid_reg   <= issue_next;
      issue_kind_reg    <= kind_next;
      issue_index_reg   <= index_reg;
      product_valid_reg <= issue_valid_reg;
      product_kind_reg  <= issue_kind_reg;
      product_index_reg <= issue_index_reg;
    end
  end

  assign take_dot = product_valid_reg && (product_kind_reg == KindDot);
  assign take_quot_low = product_valid_reg && (product_kind_reg == KindQuotLow);
  assign take_quot_high = product_valid_reg && (product_kind_reg == KindQuotHigh);
  assign take_square = product_valid_reg && (product_kind_reg == KindSquare);
  assign take_update = product_valid_reg && (product_kind_reg == KindUpdate);
  assign take_energy = product_valid_reg && (product_kind_reg == KindEnergy);
  assign take_rho = product_valid_reg && (product_kind_reg == KindRho);
  assign take_gain_low = product_valid_reg && (product_kind_reg == KindGainLow);
  assign take_gain_high = product_valid_reg && (product_kind_reg == KindGainHigh);

  // Form acc from the inner product
  // The rounding bit 2^14 sits below r[m] << 15, so it is placed by
  // concatenation and the whole step is one add.
  assign acc_full = sum_reg + {{(SumW - NormW - FracBits) {r_order[NormW-1]}}, r_order, 1'b1,
                               {(FracBits - 1) {1'b0}}};

  always @(posedge clk) begin
    if (state_reg == StateOrder) begin
      sum_reg <= {SumW{1'b0}};
    end else if (take_dot) begin
      sum_reg <= sum_reg + product_reg[SumW-1:0];
    end
    if (state_reg == StateAcc) begin
      acc_reg <= acc_full[FracBits+:AccW];
    end
  end

  // Update the predictor
  mh_nlp_refit_coef u_coef (
      .clk(clk),
      .clear((state_reg == StateCorrect) || (state_reg == StateFlat)),
      .install(state_reg == StateSquare),
      .order(order_reg),
      .refl(refl),
      .update_valid(take_update),
      .update_index(product_index_reg),
      .product(product_reg[UpdateProdW-1:0]),
      .coef(coef_reg),
      .base(base_reg)
  );

  // Scale E and rho by f
  assign square_left = {1'b1, {SquareW{1'b0}}} - {1'b0, product_reg[SquareW-1:0]};

  always @(posedge clk) begin
    if (take_square) begin
      factor_reg <= square_left[SquareW:FactorShift];
    end
    if (state_reg == StateCorrect) begin
      energy_reg <= r_first_corrected[EnergyW-1:0];
    end else if (take_energy) begin
      energy_reg <= product_reg[ScaleShift+:EnergyW];
    end
    if ((state_reg == StateCorrect) || (state_reg == StateFlat)) begin
      rho_reg <= RhoOne;
    end else if (take_rho) begin
      rho_reg <= product_reg[ScaleShift+:RhoW];
    end
  end

  // Form g from the smoothed level and rho
  mh_nlp_refit_gain u_gain (
      .clk(clk),
      .triple_load(state_reg == StateTriple),
      .rho(rho_reg),
      .triple(triple),
      .low_valid(take_gain_low),
      .high_valid(take_gain_high),
      .product(product_reg[GainProdW-1:0]),
      .root_clear(state_reg == StateGainDrain),
      .root_step(state_reg == StateRoot),
      .root(root)
  );

  assign busy = (state_reg != StateIdle);
  assign done = (state_reg == StateDone);
  assign done_channel = channel_reg;
  assign done_ok = ok_reg;
  assign done_coef = coef_reg;
  assign done_gain = root;
  assign done_level = level[BgW-1:LevelShift];
  assign done_shaped = shaped_out_reg;

endmodule
