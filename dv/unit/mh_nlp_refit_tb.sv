// Refit engine unit testbench

`include "mh_defs.vh"

module mh_nlp_refit_tb;

  localparam int Lags = 7;
  localparam int Order = 6;
  localparam int AcfW = 40;
  localparam int CoefW = 21;
  localparam int GainW = 24;
  localparam int BgW = 43;
  localparam int LevelShift = 2;
  localparam int LevelW = 32;
  localparam int FitLevelShift = 11;
  localparam int Channels = 32;
  localparam int RecipLatency = 12;
  localparam int FitCycles = 238;
  localparam int DoneLimit = 1000;
  localparam int HangLimit = 4000;
  localparam int MaxErrors = 20;
  localparam int MaxSamples = 160;
  localparam int Burn = 64;
  localparam int RandomBlocks = 400;
  localparam int ResetBlocks = 12;
  localparam int FloatPrints = 4;

  // Float comparison limits, for blocks with a prediction gain below 20 dB.
  // The spec truncates f to 16 bits, which lowers E by up to 1/f per order, so
  // the fixed coefficients drift from the float ones by several 2^-9 on
  // resonant blocks. The primary check is therefore the prediction error power
  // of the fixed predictor on the float autocorrelation, which is flat around
  // the optimum. The coefficient limit only catches gross slips, and g carries
  // the floor of isqrt on top of the relative limit.
  localparam real PowerTolerance = 0.01;
  localparam real CoefTolerance = 0.05;
  localparam real GainTolerance = 0.01;
  localparam real RhoFloor = 0.01;

  // Ready policies of the reciprocal port
  localparam int ReadyAlways = 0;
  localparam int ReadyRandom = 1;
  localparam int ReadyLongStall = 2;
  localparam int ReadyPeriodic = 3;
  localparam int ReadyHold = 4;
  localparam int ReadyPolicies = 5;
  localparam int StallMax = 40;

  // Refit outcomes
  localparam int OutcomeFit = 0;
  localparam int OutcomeCount = 1;
  localparam int OutcomeFlat = 2;
  localparam int OutcomeGuard = 3;
  localparam int Outcomes = 4;

  // Signal shapes
  localparam int ShapeWhite = 0;
  localparam int ShapeAr = 1;
  localparam int ShapeSine = 2;
  localparam int ShapeConstant = 3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Engine ports
  logic start;
  logic [`MH_CH_W-1:0] start_channel;
  logic [279:0] start_acf;
  logic [7:0] start_count;
  logic [BgW-1:0] start_bg;
  logic [15:0] start_min_qualify;
  logic start_shaped;
  wire busy;
  wire done;
  wire [`MH_CH_W-1:0] done_channel;
  wire done_ok;
  wire [125:0] done_coef;
  wire [GainW-1:0] done_gain;
  wire [LevelW-1:0] done_level;
  wire done_shaped;
  wire lp_recip_req;
  wire [`MH_RECIP_IN_W-1:0] lp_recip_in;
  logic lp_recip_ready;
  wire lp_recip_valid;
  wire [`MH_RECIP_MANT_W-1:0] lp_recip_mant;
  wire [`MH_RECIP_EXP_W-1:0] lp_recip_exp;

  mh_nlp_refit dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_channel(start_channel),
      .start_acf(start_acf),
      .start_count(start_count),
      .start_bg(start_bg),
      .start_min_qualify(start_min_qualify),
      .start_shaped(start_shaped),
      .busy(busy),
      .done(done),
      .done_channel(done_channel),
      .done_ok(done_ok),
      .done_coef(done_coef),
      .done_gain(done_gain),
      .done_level(done_level),
      .done_shaped(done_shaped),
      .lp_recip_req(lp_recip_req),
      .lp_recip_in(lp_recip_in),
      .lp_recip_ready(lp_recip_ready),
      .lp_recip_valid(lp_recip_valid),
      .lp_recip_mant(lp_recip_mant),
      .lp_recip_exp(lp_recip_exp)
  );

  // Run state
  longint cycle;
  int seed;
  string test_name;
  int error_count;
  string first_error;
  longint unsigned rng_state;
  int ready_policy;
  int stall_left;
  int request_age;

  // Statistics and corners reached
  int outcome_count[Outcomes];
  int guard_orders[Order+1];
  int float_checked;
  int float_printed;
  int left_shifts;
  int right_shifts;
  int exact_shifts;
  int gain_zero;
  int gain_large;
  int back_to_back;
  int resets_in_refit;
  int boundary_hits;
  int folds;
  int fresh_starts;
  int restarted_chains;
  int zero_from_average;
  int long_chains;
  int exact_timings;
  int level_checks;
  int level_nonzero;
  int level_top;
  longint stall_cycles;
  longint max_latency;
  real max_coef_error;
  real max_power_error;
  real max_gain_error;

  // Monitor state
  int done_count;
  longint start_cycle;
  longint done_cycle;
  logic got_ok;
  logic [125:0] got_coef;
  logic [GainW-1:0] got_gain;
  logic [LevelW-1:0] got_level;
  logic [`MH_CH_W-1:0] got_channel;
  logic got_shaped;
  int takes;
  int waits;
  longint busy_age;

  // Smoothed autocorrelation and level of every channel, as the engine should hold them
  bit shaped[Channels];
  longint smoothed[Channels][Lags];
  longint level[Channels];
  bit chain_physical[Channels];
  int chain_length[Channels];

  function automatic void fail(string message);
    error_count++;
    if (error_count == 1) first_error = message;
    if (error_count <= MaxErrors) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Random numbers from a seeded xorshift
  function automatic longint unsigned draw();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic longint draw_range(longint low, longint high);
    return low + longint'(draw() % longint'(high - low + 1));
  endfunction

  function automatic real draw_real();
    return real'(draw() >> 11) / 9007199254740992.0;
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Reference arithmetic, from the specification text only

  function automatic int msb_index(longint unsigned value);
    int index = 0;
    for (int b = 0; b < 64; b++) if (value[b]) index = b;
    return index;
  endfunction

  // recip of Step scalars
  function automatic void recip_model(input longint unsigned denominator, output longint mant,
                                      output int exponent);
    longint unsigned value, m, segment, r0, r1, r;
    value = (denominator == 0) ? 64'd1 : denominator;
    exponent = msb_index(value);
    m = ((value << (47 - exponent)) >> 32) & 64'hFFFF;
    segment = (m >> 9) & 64'h3F;
    r0 = (64'd1 << 31) / (64'd32768 + 64'd512 * segment + 64'd256);
    if (m * r0 >= (64'd1 << 32)) fail("recip model: m*r0 reached 2^32");
    r1 = (r0 * ((64'd1 << 32) - m * r0)) >> 31;
    if (r1 > 65535) r1 = 65535;
    if (m * r1 >= (64'd1 << 32)) fail("recip model: m*r1 reached 2^32");
    r = (r1 * ((64'd1 << 32) - m * r1)) >> 31;
    if (r > 65535) r = 65535;
    mant = longint'(r);
  endfunction

  function automatic longint sat21(longint value);
    if (value > 64'sd1048575) return 64'sd1048575;
    if (value < -64'sd1048576) return -64'sd1048576;
    return value;
  endfunction

  // Integer square root by float estimate and correction, unlike the RTL
  function automatic longint isqrt_model(longint value);
    longint root;
    root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  // Refit pseudo-code, one line of the specification at a time
  function automatic int refit_model(input longint acf[Lags], input int count, input longint bg,
                                     input int min_qualify, inout bit shaped_now,
                                     inout longint average[Lags], inout longint level_now,
                                     output longint coef[Order],
                                     output longint gain, output int guard_order, output int lead,
                                     output longint kq_seen[Order+1]);
    longint r[Lags];
    longint normalized;
    longint a[Order+1];
    longint previous[Order+1];
    longint energy, rho, sum, acc, mant, kq, factor, radicand;
    int exponent, outcome;

    gain = 0;
    guard_order = 0;
    lead = -1;
    foreach (kq_seen[m]) kq_seen[m] = 0;
    foreach (coef[i]) coef[i] = 0;
    if (count < ((min_qualify > 1) ? min_qualify : 1)) return OutcomeCount;
    outcome = OutcomeFit;
    rho = 65536;
    foreach (a[i]) a[i] = 0;

    // Fold the level, with the flag from before the refit
    level_now = shaped_now ? level_now + ((bg - level_now) >>> LevelShift) : bg;

    // Normalize and fold into the average, which R[0] = 0 leaves alone
    if (acf[0] > 0) begin
      lead = msb_index(acf[0]);
      for (int i = 0; i < Lags; i++) begin
        normalized = (lead >= 22) ? (acf[i] >>> (lead - 22)) : (acf[i] <<< (22 - lead));
        average[i] = shaped_now ? average[i] + ((normalized - average[i]) >>> 3) : normalized;
      end
      shaped_now = 1'b1;
    end

    // Flat filter until the average holds a block
    if (!shaped_now) begin
      outcome = OutcomeFlat;
    end else begin
      if (average[0] < (64'sd1 <<< 22) || average[0] >= (64'sd1 <<< 23))
        fail($sformatf("model: S[0] = %0d outside [2^22, 2^23)", average[0]));
      r = average;
      r[0]   = r[0] + (r[0] >> 9);
      energy = r[0];
    end

    // Levinson-Durbin
    for (int m = 1; m <= Order && outcome == OutcomeFit; m++) begin
      sum = 0;
      for (int i = 1; i < m; i++) sum += a[i] * r[m-i];
      acc = r[m] + ((sum + (64'sd1 <<< 14)) >>> 15);
      if (acc >= (64'sd1 <<< 31) || acc <= -(64'sd1 <<< 31)) fail("model: |acc| reached 2^31");
      recip_model(longint'(energy), mant, exponent);
      kq = -((acc * mant + (64'sd1 <<< exponent)) >>> (exponent + 1));
      kq_seen[m] = kq;
      if (kq <= -32768 || kq >= 32768) begin
        guard_order = m;
        outcome = OutcomeGuard;
        break;
      end
      previous = a;
      for (int i = 1; i < m; i++) begin
        a[i] = sat21(previous[i] + ((kq * previous[m-i] + (64'sd1 <<< 14)) >>> 15));
      end
      a[m] = kq;
      factor = ((64'sd1 <<< 30) - kq * kq) >> 14;
      energy = (energy * factor) >> 16;
      rho = (rho * factor) >> 16;
    end

    // Excitation gain
    if (outcome != OutcomeFit) begin
      foreach (a[i]) a[i] = 0;
      rho = 65536;
    end
    radicand = (3 * level_now * rho) >> 14;
    gain = isqrt_model(radicand);
    for (int i = 1; i <= Order; i++) coef[i-1] = a[i];
    return outcome;
  endfunction

  // Float Levinson-Durbin on the same regularized autocorrelation
  function automatic void float_model(input longint acf[Lags], output real coef[Order],
                                      output real rho);
    real r[Lags];
    real a[Order+1];
    real previous[Order+1];
    real energy, acc, k;
    foreach (r[i]) r[i] = real'(acf[i]);
    r[0] = r[0] * (1.0 + 1.0 / 512.0);
    foreach (a[i]) a[i] = 0.0;
    energy = r[0];
    rho = 1.0;
    for (int m = 1; m <= Order; m++) begin
      acc = r[m];
      for (int i = 1; i < m; i++) acc += a[i] * r[m-i];
      k = -acc / energy;
      previous = a;
      for (int i = 1; i < m; i++) a[i] = previous[i] + k * previous[m-i];
      a[m] = k;
      energy = energy * (1.0 - k * k);
      rho = rho * (1.0 - k * k);
    end
    for (int i = 1; i <= Order; i++) coef[i-1] = a[i];
  endfunction

  // Prediction error power of a predictor, relative to the regularized R[0]
  function automatic real error_power(input longint acf[Lags], input real coef[Order]);
    real r[Lags];
    real a[Order+1];
    real power;
    foreach (r[i]) r[i] = real'(acf[i]);
    r[0] = r[0] * (1.0 + 1.0 / 512.0);
    a[0] = 1.0;
    for (int i = 1; i <= Order; i++) a[i] = coef[i-1];
    power = 0.0;
    for (int i = 0; i <= Order; i++) begin
      for (int j = 0; j <= Order; j++) power += a[i] * a[j] * r[(i>j)?i-j : j-i];
    end
    return power / r[0];
  endfunction

  // Test blocks

  class Block;
    string label;
    longint acf[Lags];
    int count;
    longint bg;
    int min_qualify;
    int channel;
    bit physical;
    bit restart;
  endclass

  // Accumulate lag products as the processor does, with holes that break lags
  function automatic void accumulate(input int signal[MaxSamples], input bit qualify[MaxSamples],
                                     input int length, Block block);
    foreach (block.acf[k]) block.acf[k] = 0;
    block.count = 0;
    for (int t = 0; t < length; t++) begin
      if (qualify[t]) begin
        block.acf[0] += longint'(signal[t]) * signal[t];
        if (block.count < 255) block.count++;
        for (int k = 1; k < Lags; k++) begin
          if (t >= k && qualify[t-k]) block.acf[k] += longint'(signal[t]) * signal[t-k];
        end
      end
    end
  endfunction

  // Multiply a predictor polynomial by a pole pair or a single pole
  function automatic void add_pair(inout real poly[Order+1], input real radius, input real angle);
    real next[Order+1];
    real c1, c2;
    c1 = -2.0 * radius * $cos(angle);
    c2 = radius * radius;
    foreach (next[i]) begin
      next[i] = poly[i];
      if (i >= 1) next[i] += c1 * poly[i-1];
      if (i >= 2) next[i] += c2 * poly[i-2];
    end
    poly = next;
  endfunction

  function automatic void add_pole(inout real poly[Order+1], input real pole);
    real next[Order+1];
    foreach (next[i]) begin
      next[i] = poly[i];
      if (i >= 1) next[i] -= pole * poly[i-1];
    end
    poly = next;
  endfunction

  // Build a 16-bit signal of a given shape and peak
  function automatic void make_signal(input int shape, input real poly[Order+1], input real peak,
                                      input real frequency, input int length,
                                      output int signal[MaxSamples]);
    real raw[Burn+MaxSamples];
    real largest, value;
    largest = 0.0;
    for (int t = 0; t < Burn + length; t++) begin
      case (shape)
        ShapeSine: value = $sin(frequency * t + 0.3);
        ShapeConstant: value = 1.0;
        default: begin
          value = draw_real() + draw_real() + draw_real() - 1.5;
          if (shape == ShapeAr) begin
            for (int i = 1; i <= Order; i++) if (t >= i) value -= poly[i] * raw[t-i];
          end
        end
      endcase
      raw[t] = value;
      if (t >= Burn && magnitude(value) > largest) largest = magnitude(value);
    end
    if (largest == 0.0) largest = 1.0;
    foreach (signal[t]) signal[t] = 0;
    for (int t = 0; t < length; t++) begin
      value = $floor(raw[Burn+t] * peak / largest + 0.5);
      if (value > 32767.0) value = 32767.0;
      if (value < -32768.0) value = -32768.0;
      signal[t] = int'(value);
    end
  endfunction

  function automatic Block signal_block(string label, int shape, real poly[Order+1], real peak,
                                        real frequency, int length, real hole_rate);
    Block block = new();
    int signal[MaxSamples];
    bit qualify[MaxSamples];
    make_signal(shape, poly, peak, frequency, length, signal);
    foreach (qualify[t]) qualify[t] = (draw_real() >= hole_rate);
    accumulate(signal, qualify, length, block);
    block.label = label;
    block.bg = draw_range(0, (64'd1 << BgW) - 1) >> draw_range(0, 30);
    block.min_qualify = int'(draw_range(0, 8));
    block.channel = int'(draw_range(0, 31));
    block.physical = (hole_rate == 0.0);
    return block;
  endfunction

  function automatic Block acf_block(string label, longint values[Lags], int count, int min_qualify,
                                     longint bg);
    Block block = new();
    block.label = label;
    block.acf = values;
    block.count = count;
    block.min_qualify = min_qualify;
    block.bg = bg;
    block.channel = int'(draw_range(0, 31));
    block.physical = 1'b0;
    return block;
  endfunction

  // Random lags within R[0], mostly not positive definite
  function automatic Block arbitrary_block();
    longint values[Lags];
    int bits_used;
    bits_used = int'(draw_range(0, 38));
    values[0] = (bits_used == 0) ? 1 :
        draw_range(64'sd1 <<< (bits_used - 1), (64'sd1 <<< bits_used) - 1);
    for (int k = 1; k < Lags; k++) begin
      values[k] = draw_range(-values[0], values[0]);
      if (draw_range(0, 3) == 0) values[k] = values[k] / 16;
    end
    return acf_block(
        "arbitrary",
        values,
        int'(draw_range(
            1, 255
        )),
        int'(draw_range(
            0, 4
        )),
        draw_range(
            0, (64'd1 << BgW) - 1)
    );
  endfunction

  // A random stable AR source with a random length, level and hole rate
  function automatic Block random_signal_block();
    real poly  [Order+1];
    int  pairs;
    foreach (poly[i]) poly[i] = (i == 0) ? 1.0 : 0.0;
    pairs = int'(draw_range(0, 3));
    for (int p = 0; p < pairs; p++) add_pair(poly, 0.3 + 0.65 * draw_real(), 3.14159 * draw_real());
    if (draw_range(0, 1) == 1) add_pole(poly, 1.8 * draw_real() - 0.9);
    return signal_block(
        "random source",
        ShapeAr,
        poly,
        real'(draw_range(
            1, 32767
        )),
        0.0,
        int'(draw_range(
            Lags, MaxSamples
        )),
        (draw_range(
            0, 2) == 0) ? 0.2 * draw_real() : 0.0
    );
  endfunction

  // kq of one order as a function of its own lag, which no earlier order reads
  function automatic longint kq_at(Block block, int order, longint lag_value, output bit reached);
    longint coef[Order];
    longint gain;
    longint kq_seen[Order+1];
    int guard_order, lead, outcome;
    bit fresh;
    longint average[Lags];
    longint level_now;
    fresh = 1'b0;
    foreach (average[i]) average[i] = 0;
    level_now = 0;
    block.acf[order] = lag_value;
    outcome = refit_model(block.acf, block.count, block.bg, block.min_qualify, fresh, average,
                          level_now, coef, gain, guard_order, lead, kq_seen);
    reached = (outcome == OutcomeFit) || (outcome == OutcomeGuard && guard_order >= order);
    return kq_seen[order];
  endfunction

  // Search the lag that puts kq of an order exactly on a target value
  // kq never rises with its lag, so a bisection finds the lowest lag with kq at
  // or below the target.
  function automatic bit boundary_block(Block base, int order, longint target, Block found);
    longint low, high, middle;
    bit reached;
    found.acf = base.acf;
    found.count = base.count;
    found.min_qualify = base.min_qualify;
    found.bg = base.bg;
    found.channel = base.channel;
    found.physical = 1'b0;
    found.restart = 1'b1;
    found.label = $sformatf("kq = %0d at order %0d", target, order);
    low = -base.acf[0];
    high = base.acf[0];
    if (kq_at(found, order, high, reached) > target || !reached) return 1'b0;
    if (kq_at(found, order, low, reached) < target) return 1'b0;
    while (high - low > 1) begin
      middle = low + (high - low) / 2;
      if (kq_at(found, order, middle, reached) <= target) high = middle;
      else low = middle;
    end
    if (kq_at(found, order, high, reached) != target) return 1'b0;
    found.acf[order] = high;
    return 1'b1;
  endfunction

  // Reciprocal port, served by the specification's recip with its latency

  logic [RecipLatency:1] answer_valid;
  logic [`MH_RECIP_MANT_W-1:0] answer_mant[RecipLatency+1];
  logic [`MH_RECIP_EXP_W-1:0] answer_exp[RecipLatency+1];

  always @(posedge clk) begin
    longint mant;
    int exponent;
    recip_model(longint'(lp_recip_in), mant, exponent);
    if (!rst_n) begin
      answer_valid <= '0;
    end else begin
      answer_valid <= {answer_valid[RecipLatency-1:1], lp_recip_req && lp_recip_ready};
    end
    answer_mant[1] <= mant[`MH_RECIP_MANT_W-1:0];
    answer_exp[1]  <= exponent[`MH_RECIP_EXP_W-1:0];
    for (int stage = 2; stage <= RecipLatency; stage++) begin
      answer_mant[stage] <= answer_mant[stage-1];
      answer_exp[stage]  <= answer_exp[stage-1];
    end
  end

  assign lp_recip_valid = answer_valid[RecipLatency];
  assign lp_recip_mant  = answer_mant[RecipLatency];
  assign lp_recip_exp   = answer_exp[RecipLatency];

  // Drive ready by policy, low in reset as the shared reciprocal is
  always @(posedge clk) begin
    if (!rst_n) begin
      lp_recip_ready <= 1'b0;
      stall_left  = 0;
      request_age = 0;
    end else begin
      case (ready_policy)
        ReadyRandom: lp_recip_ready <= (draw_range(0, 99) >= 40);
        ReadyLongStall: begin
          if (stall_left > 0) begin
            stall_left--;
            lp_recip_ready <= 1'b0;
          end else if (draw_range(0, 9) < 3) begin
            stall_left = int'(draw_range(0, StallMax - 1));
            lp_recip_ready <= 1'b0;
          end else begin
            lp_recip_ready <= 1'b1;
          end
        end
        ReadyPeriodic: begin
          if (stall_left > 0) begin
            stall_left--;
            lp_recip_ready <= 1'b0;
          end else begin
            stall_left = StallMax;
            lp_recip_ready <= 1'b1;
          end
        end
        // Hold every request off for StallMax cycles
        ReadyHold: begin
          request_age = lp_recip_req ? request_age + 1 : 0;
          lp_recip_ready <= (request_age >= StallMax);
        end
        default: lp_recip_ready <= 1'b1;
      endcase
    end
  end

  // Monitor the engine
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      busy_age = 0;
    end else begin
      if (start) begin
        start_cycle = cycle;
        takes = 0;
        waits = 0;
      end
      if (lp_recip_req && lp_recip_ready) takes++;
      if (lp_recip_req && !lp_recip_ready) begin
        stall_cycles++;
        waits++;
      end
      busy_age = busy ? busy_age + 1 : 0;
      if (busy_age == HangLimit) begin
        fail($sformatf("engine busy for %0d cycles", HangLimit));
        finish_run();
      end
      if (done) begin
        done_cycle = cycle;
        got_ok = done_ok;
        got_coef = done_coef;
        got_gain = done_gain;
        got_level = done_level;
        got_channel = done_channel;
        got_shaped = done_shaped;
        done_count++;
      end
    end
  end

  // Scramble the start fields, which the engine must have latched
  task automatic scramble_inputs();
    start_channel <= 5'(draw());
    start_acf <= {draw(), draw(), draw(), draw(), draw()};
    start_count <= 8'(draw());
    start_bg <= BgW'(draw());
    start_min_qualify <= 16'(draw());
    start_shaped <= 1'(draw());
  endtask

  // Forget the averages, as a restart or a reset of the processor does
  function automatic void clear_chain(int channel);
    shaped[channel] = 1'b0;
    chain_physical[channel] = 1'b1;
    chain_length[channel] = 0;
    foreach (smoothed[channel][i]) smoothed[channel][i] = 0;
    level[channel] = 0;
  endfunction

  task automatic drive_start(Block block);
    logic [279:0] packed_acf;
    foreach (block.acf[k]) packed_acf[k*AcfW+:AcfW] = block.acf[k][AcfW-1:0];
    start <= 1'b1;
    start_channel <= block.channel[`MH_CH_W-1:0];
    start_acf <= packed_acf;
    start_count <= block.count[7:0];
    start_bg <= block.bg[BgW-1:0];
    start_min_qualify <= block.min_qualify[15:0];
    start_shaped <= shaped[block.channel];
  endtask

  // Run one refit and compare it with the model
  task automatic run_block(Block block, int gap);
    longint expected_coef [Order];
    longint expected_gain;
    longint expected_level;
    int outcome, guard_order, lead, previous_done, expected_takes;
    bit installs;
    bit shaped_before;
    bit shaped_after;
    longint average[Lags];
    longint level_after;
    longint latency;
    longint got;
    real float_coef[Order];
    real fixed_coef[Order];
    real float_rho, float_gain, error;

    longint kq_seen[Order+1];

    // Restart the channel's average now and then, as a restart of the channel does
    if (block.restart && shaped[block.channel]) restarted_chains++;
    if (block.restart) clear_chain(block.channel);
    shaped_before = shaped[block.channel];
    shaped_after = shaped_before;
    average = smoothed[block.channel];
    level_after = level[block.channel];
    outcome = refit_model(
        block.acf,
        block.count,
        block.bg,
        block.min_qualify,
        shaped_after,
        average,
        level_after,
        expected_coef,
        expected_gain,
        guard_order,
        lead,
        kq_seen
    );
    outcome_count[outcome]++;
    if (outcome != OutcomeCount && block.acf[0] > 0) begin
      if (shaped_before) folds++;
      else fresh_starts++;
      chain_physical[block.channel] = shaped_before ? chain_physical[block.channel] &&
          block.physical : block.physical;
      chain_length[block.channel] = shaped_before ? chain_length[block.channel] + 1 : 1;
      if (chain_length[block.channel] == 16) long_chains++;
    end
    if (outcome != OutcomeCount && block.acf[0] <= 0 && shaped_before) zero_from_average++;
    if (outcome == OutcomeGuard) guard_orders[guard_order]++;
    if (lead >= 0 && lead < 22) left_shifts++;
    if (lead == 22) exact_shifts++;
    if (lead > 22) right_shifts++;
    installs = (outcome != OutcomeCount);
    if (installs && expected_gain == 0) gain_zero++;
    if (installs && expected_gain >= (64'd1 << (GainW - 1))) gain_large++;
    expected_takes = (outcome == OutcomeFit) ? Order : (outcome == OutcomeGuard) ? guard_order : 0;

    if (gap > 0) begin
      repeat (gap) @(posedge clk);
    end else begin
      back_to_back++;
    end
    previous_done = done_count;
    drive_start(block);
    @(posedge clk);
    start <= 1'b0;
    scramble_inputs();
    wait (done_count != previous_done);
    shaped[block.channel] = shaped_after;
    smoothed[block.channel] = average;
    level[block.channel] = level_after;

    // Compare with the model
    latency = done_cycle - start_cycle;
    if (latency > max_latency) max_latency = latency;
    if (latency > DoneLimit)
      fail($sformatf("%s: done %0d cycles after start", block.label, latency));
    if (outcome == OutcomeFit) begin
      exact_timings++;
      if (latency != FitCycles + waits) begin
        fail($sformatf("%s: six-order fit done %0d cycles after start with %0d waits, expected %0d",
                       block.label, latency, waits, FitCycles + waits));
      end
    end else if (latency > FitCycles + waits) begin
      fail($sformatf("%s: done %0d cycles after start with %0d waits, above %0d", block.label,
                     latency, waits, FitCycles + waits));
    end
    if (got_shaped != shaped_after)
      fail($sformatf("%s: done_shaped %0d, expected %0d", block.label, got_shaped, shaped_after));
    if (got_channel != block.channel[`MH_CH_W-1:0])
      fail($sformatf("%s: done_channel %0d, expected %0d", block.label, got_channel, block.channel
           ));
    if (takes != expected_takes)
      fail($sformatf("%s: %0d reciprocal requests, expected %0d", block.label, takes, expected_takes
           ));
    if (got_ok != installs) begin
      fail($sformatf(
           "%s: done_ok %0d, model outcome %0d (guard order %0d)",
           block.label,
           got_ok,
           outcome,
           guard_order
           ));
    end else if (installs) begin
      for (int i = 0; i < Order; i++) begin
        got = longint'($signed(got_coef[i*CoefW+:CoefW]));
        if (got != expected_coef[i]) begin
          fail($sformatf("%s: a[%0d] = %0d, expected %0d", block.label, i + 1, got, expected_coef[i]
               ));
        end
      end
      if (longint'(got_gain) != expected_gain) begin
        fail($sformatf("%s: g = %0d, expected %0d", block.label, got_gain, expected_gain));
      end

      // Check Bf, which the processor installs with the fit
      expected_level = level_after >> FitLevelShift;
      level_checks++;
      if (got_level != 0) level_nonzero++;
      if (expected_level >= (64'd1 << (LevelW - 1))) level_top++;
      if (longint'(got_level) != expected_level) begin
        fail($sformatf("%s: done_level %0d, expected B >> 11 = %0d (B = %0d)", block.label,
                       got_level, expected_level, level_after));
      end
    end

    // Hold the fit against the float predictor on the same average
    if (outcome == OutcomeFit && chain_physical[block.channel]) begin
      float_model(average, float_coef, float_rho);
      if (float_rho >= RhoFloor) begin
        float_checked++;
        foreach (fixed_coef[i]) fixed_coef[i] = real'(expected_coef[i]) / 32768.0;
        error = error_power(average, fixed_coef) / float_rho - 1.0;
        if (error > max_power_error) max_power_error = error;
        if (error > PowerTolerance) begin
          fail($sformatf(
               "%s: prediction error power %0.5f against float %0.5f",
               block.label,
               error_power(
                   average, fixed_coef
               ),
               float_rho
               ));
        end
        float_gain = $sqrt(3.0 * real'(level_after) * float_rho * 65536.0 / 16384.0);
        error = magnitude(real'(expected_gain) - float_gain) - 1.0;
        if (error / float_gain > max_gain_error) max_gain_error = error / float_gain;
        if (error > GainTolerance * float_gain) begin
          fail($sformatf("%s: g = %0d against float %0.1f", block.label, expected_gain, float_gain
               ));
        end
        if (float_printed < FloatPrints) begin
          $display("  %s, prediction gain %0.1f dB", block.label, -10.0 * $log10(float_rho));
          $display("    lag   fixed a[i]   float a[i]");
        end
        for (int i = 0; i < Order; i++) begin
          error = magnitude(fixed_coef[i] - float_coef[i]);
          if (error > max_coef_error) max_coef_error = error;
          if (error > CoefTolerance) begin
            fail($sformatf(
                 "%s: a[%0d] = %0.5f against float %0.5f",
                 block.label,
                 i + 1,
                 fixed_coef[i],
                 float_coef[i]
                 ));
          end
          if (float_printed < FloatPrints) begin
            $display("    %0d    %10.5f   %10.5f", i + 1, fixed_coef[i], float_coef[i]);
          end
        end
        if (float_printed < FloatPrints) begin
          $display("    g      %10d   %10.1f", expected_gain, float_gain);
        end
        float_printed++;
      end
    end
  endtask

  // Abort a refit by reset and start the next one in the first cycle after it
  task automatic reset_in_refit(Block block, Block next);
    drive_start(block);
    @(posedge clk);
    start <= 1'b0;
    repeat (int'(draw_range(1, 300))) @(posedge clk);
    if (busy) resets_in_refit++;
    rst_n <= 1'b0;
    repeat (int'(draw_range(1, 3))) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < Channels; c++) clear_chain(c);
    run_block(next, 0);
  endtask

  task automatic finish_run();
    $display(
        "outcomes: fit %0d, count %0d, flat %0d, guard %0d (orders 1..6: %0d %0d %0d %0d %0d %0d)",
        outcome_count[OutcomeFit], outcome_count[OutcomeCount], outcome_count[OutcomeFlat],
        outcome_count[OutcomeGuard], guard_orders[1], guard_orders[2], guard_orders[3],
        guard_orders[4], guard_orders[5], guard_orders[6]);
    $display("averages: %0d started, %0d folds, %0d restarted, %0d reached 16 blocks",
             fresh_starts, folds, restarted_chains, long_chains);
    $display("refits of R[0] = 0 from the average %0d", zero_from_average);
    $display("normalization: left %0d, none %0d, right %0d; g = 0 %0d, g >= 2^23 %0d", left_shifts,
             exact_shifts, right_shifts, gain_zero, gain_large);
    $display("float checks %0d, largest excess error power %0.5f, a error %0.5f, g error %0.5f",
             float_checked, max_power_error, max_coef_error, max_gain_error);
    $display("  (limits %0.3f, %0.3f, %0.3f plus one step of g)", PowerTolerance, CoefTolerance,
             GainTolerance);
    $display(
        "longest refit %0d cycles, request stall cycles %0d, back-to-back starts %0d, resets in a refit %0d",
        max_latency, stall_cycles, back_to_back, resets_in_refit);
    $display("six-order fits timed against %0d cycles plus waits: %0d", FitCycles, exact_timings);
    $display("done_level checked on %0d fits, %0d of them nonzero, %0d at 2^31 or above",
             level_checks, level_nonzero, level_top);
    if (error_count == 0) begin
      $display("TEST refit PASSED (%0d refits, %0d cycles)", done_count, cycle);
      $finish;
    end else begin
      $display("TEST refit FAILED: %0d errors, first at: %s", error_count, first_error);
      $fatal(1, "refit failed");
    end
  endtask

  // Hand-picked blocks
  task automatic run_directed();
    real flat[Order+1];
    real poly[Order+1];
    longint values[Lags];
    Block block;

    foreach (flat[i]) flat[i] = (i == 0) ? 1.0 : 0.0;
    $display("[%0d] directed blocks", cycle);

    // White and coloured sources
    run_block(signal_block("white", ShapeWhite, flat, 30000.0, 0.0, MaxSamples, 0.0), 2);
    poly = flat;
    add_pole(poly, 0.9);
    run_block(signal_block("one pole at 0.9", ShapeAr, poly, 20000.0, 0.0, MaxSamples, 0.0), 0);
    poly = flat;
    add_pole(poly, -0.8);
    run_block(signal_block("one pole at -0.8", ShapeAr, poly, 8000.0, 0.0, MaxSamples, 0.0), 1);
    poly = flat;
    add_pair(poly, 0.9, 0.25 * 3.14159);
    run_block(signal_block("resonance 0.9 at pi/4", ShapeAr, poly, 12000.0, 0.0, MaxSamples, 0.0),
              3);
    poly = flat;
    add_pair(poly, 0.85, 0.2 * 3.14159);
    add_pair(poly, 0.8, 0.6 * 3.14159);
    add_pole(poly, 0.5);
    run_block(signal_block("sixth order", ShapeAr, poly, 25000.0, 0.0, MaxSamples, 0.0), 0);
    poly = flat;
    add_pair(poly, 0.99, 0.1 * 3.14159);
    run_block(signal_block("resonance 0.99", ShapeAr, poly, 32000.0, 0.0, MaxSamples, 0.0), 0);

    // Near-singular blocks
    run_block(signal_block("sine", ShapeSine, flat, 20000.0, 0.3 * 3.14159, MaxSamples, 0.0), 0);
    run_block(signal_block("constant", ShapeConstant, flat, 1000.0, 0.0, MaxSamples, 0.0), 0);
    values = '{
        64'sd1 <<< 35,
        64'sd1 <<< 35,
        64'sd1 <<< 35,
        64'sd1 <<< 35,
        64'sd1 <<< 35,
        64'sd1 <<< 35,
        64'sd1 <<< 35
    };
    run_block(acf_block("equal lags", values, 100, 10, 64'd1000000), 1);
    values = '{1, 1, 1, 1, 1, 1, 1};
    run_block(acf_block("R[0] = 1, equal lags", values, 1, 1, 64'd5000), 0);
    values = '{1, -1, 1, -1, 1, -1, 1};
    run_block(acf_block("R[0] = 1, alternating", values, 1, 0, 64'd5000), 0);

    // R[0] = 0 after a block of the same channel, and on an empty average
    block = signal_block("white before R[0] = 0", ShapeWhite, flat, 3000.0, 0.0, MaxSamples, 0.0);
    block.channel = 5;
    run_block(block, 0);
    values = '{0, 0, 0, 0, 0, 0, 0};
    block = acf_block("zero R[0] on an average", values, 50, 4, 64'd12345);
    block.channel = 5;
    run_block(block, 0);
    block = acf_block("zero R[0] on an empty average", values, 50, 4, 64'd12345);
    block.channel = 6;
    block.restart = 1'b1;
    run_block(block, 0);

    // Blocks that keep the previous fit
    values = '{64'sd5000000, 64'sd100000, 0, 0, 0, 0, 0};
    run_block(acf_block("count below MIN_QUALIFY", values, 5, 6, 64'd12345), 0);
    run_block(acf_block("count at MIN_QUALIFY", values, 6, 6, 64'd12345), 0);
    run_block(acf_block("count zero, MIN_QUALIFY zero", values, 0, 0, 64'd12345), 0);
    run_block(acf_block("MIN_QUALIFY above 255", values, 255, 300, 64'd12345), 0);
    values = '{1000, 900, -900, 0, 0, 0, 0};
    run_block(acf_block("guard at order 2", values, 100, 1, 64'd12345), 0);
    values = '{64'sd1000000000, 64'sd999000000, 64'sd999000000, -64'sd999000000, 0, 0, 0};
    run_block(acf_block("guard at order 3", values, 100, 1, 64'd12345), 2);

    // Level and gain extremes
    values = '{
        (64'sd1 <<< 38) - 1,
        -((64'sd1 <<< 38) - 1),
        (64'sd1 <<< 37),
        0,
        -(64'sd1 <<< 36),
        0,
        0
    };
    run_block(acf_block("largest R[0]", values, 255, 0, (64'd1 << BgW) - 1), 0);
    values = '{64'sd4194304, 64'sd2097152, 0, 0, 0, 0, 0};
    run_block(acf_block("R[0] = 2^22", values, 20, 20, (64'd1 << BgW) - 1), 0);
    // Restart the channel so that its level is the block's own
    values = '{64'sd4194304, 64'sd2097152, 0, 0, 0, 0, 0};
    block = acf_block("zero background", values, 20, 20, 0);
    block.restart = 1'b1;
    run_block(block, 0);
    values = '{64'sd1073741824, 0, 0, 0, 0, 0, 0};
    block = acf_block("flat spectrum, full background", values, 20, 1, (64'd1 << BgW) - 1);
    block.restart = 1'b1;
    run_block(block, 0);
    run_block(signal_block("white, full background", ShapeWhite, flat, 100.0, 0.0, 40, 0.0), 0);
  endtask

  // Blocks with kq on both sides of the guard, from strongly coloured prefixes
  task automatic run_boundary();
    longint targets[4] = '{32767, 32768, -32767, -32768};
    Block base;
    Block found;
    bit hit;
    $display("[%0d] guard boundary blocks", cycle);
    foreach (targets[t]) begin
      hit = 1'b0;
      for (int attempt = 0; attempt < 200 && !hit; attempt++) begin
        base = random_signal_block();
        base.count = 200;
        base.min_qualify = 1;
        found = new();
        hit = boundary_block(base, int'(draw_range(2, Order)), targets[t], found);
        if (hit) run_block(found, int'(draw_range(0, 2)));
      end
      if (hit) boundary_hits++;
      else $display("  no block found with kq = %0d", targets[t]);
    end
  endtask

  // Random blocks under every ready policy
  task automatic run_random(int blocks);
    Block block;
    $display("[%0d] %0d random blocks", cycle, blocks);
    for (int n = 0; n < blocks; n++) begin
      if (n % (blocks / ReadyPolicies) == 0) begin
        ready_policy = (n / (blocks / ReadyPolicies)) % ReadyPolicies;
        $display("[%0d] ready policy %0d, %0d refits so far, %0d errors", cycle, ready_policy,
                 done_count, error_count);
      end
      case (int'(draw_range(
          0, 3
      )))
        0: block = arbitrary_block();
        default: block = random_signal_block();
      endcase
      if (draw_range(0, 15) == 0) block.min_qualify = int'(draw_range(0, 65535));
      if (draw_range(0, 1) == 0) block.channel = int'(draw_range(0, 3));
      block.restart = (draw_range(0, 29) == 0);
      run_block(block, (draw_range(0, 2) == 0) ? 0 : int'(draw_range(1, 20)));
    end
  endtask

  initial begin
    // Refuse a run that names no test or another one
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (test_name == "") begin
      $display("TEST FAILED: no test named, give +TEST=refit to mh_nlp_refit_tb");
      $fatal(1, "no test named");
    end else if (test_name != "refit") begin
      $display("TEST %s FAILED: no such test in mh_nlp_refit_tb, which runs refit only", test_name);
      $fatal(1, "unknown test");
    end

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    void'(draw());
    $display("mh_nlp_refit_tb: seed %0d", seed);

    // Testbench state never relies on initial values either
    cycle = 0;
    error_count = 0;
    done_count = 0;
    takes = 0;
    stall_cycles = 0;
    max_latency = 0;
    max_coef_error = 0.0;
    max_power_error = 0.0;
    max_gain_error = 0.0;
    float_checked = 0;
    float_printed = 0;
    left_shifts = 0;
    right_shifts = 0;
    exact_shifts = 0;
    gain_zero = 0;
    gain_large = 0;
    back_to_back = 0;
    resets_in_refit = 0;
    boundary_hits = 0;
    folds = 0;
    fresh_starts = 0;
    restarted_chains = 0;
    zero_from_average = 0;
    long_chains = 0;
    exact_timings = 0;
    level_checks = 0;
    level_nonzero = 0;
    level_top = 0;
    waits = 0;
    for (int c = 0; c < Channels; c++) clear_chain(c);
    foreach (outcome_count[i]) outcome_count[i] = 0;
    foreach (guard_orders[i]) guard_orders[i] = 0;
    ready_policy = ReadyAlways;
    start = 1'b0;
    scramble_inputs();

    // Leave reset
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Directed blocks with an always-ready port, then with every request held off
    run_directed();
    ready_policy = ReadyHold;
    run_directed();

    // Random blocks
    run_boundary();
    run_random(RandomBlocks);

    // Reset in the middle of a refit
    $display("[%0d] reset in a refit", cycle);
    ready_policy = ReadyLongStall;
    for (int n = 0; n < ResetBlocks; n++)
    reset_in_refit(random_signal_block(), random_signal_block());

    // Corners that the run must have reached
    repeat (20) @(posedge clk);
    if (outcome_count[OutcomeFit] == 0) fail("no Levinson-Durbin fit accepted");
    if (outcome_count[OutcomeCount] == 0) fail("no block failed the count check");
    if (outcome_count[OutcomeFlat] == 0) fail("no block with R[0] = 0 met an empty average");
    if (zero_from_average == 0) fail("no block with R[0] = 0 was refit from the average");
    if (fresh_starts == 0 || folds == 0 || restarted_chains == 0 || long_chains == 0)
      fail("an average was never started, folded, restarted or kept for 16 blocks");
    if (exact_timings == 0) fail("no six-order fit was timed");
    if (guard_orders[1] + guard_orders[2] == 0 || guard_orders[3] + guard_orders[4] +
        guard_orders[5] + guard_orders[6] == 0) begin
      fail("guard not tripped at both early and late orders");
    end
    if (left_shifts == 0 || exact_shifts == 0 || right_shifts == 0)
      fail("a normalization direction was never used");
    if (gain_zero == 0 || gain_large == 0) fail("g never reached zero or 2^23");
    if (level_checks == 0) fail("done_level was never checked");
    if (level_nonzero == 0) fail("done_level was never nonzero");
    if (level_top == 0) fail("done_level never reached 2^31");
    if (float_checked < 20)
      fail($sformatf("only %0d fits held against the float predictor", float_checked));
    if (boundary_hits != 4)
      fail($sformatf("kq placed on %0d of 4 guard boundaries", boundary_hits));
    if (stall_cycles == 0) fail("lp_recip_ready never held a request");
    if (back_to_back == 0) fail("no start in the cycle after done");
    if (resets_in_refit == 0) fail("no reset arrived during a refit");
    finish_run();
  end

  // Whole-run limit
  initial begin
    #(2 * 64'd2_000_000);
    $display("TEST refit FAILED: run did not finish in 2,000,000 cycles");
    $fatal(1, "refit timeout");
  end

endmodule
