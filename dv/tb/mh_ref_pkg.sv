// Per-channel reference model

`include "mh_defs.vh"

package mh_ref_pkg;

  import mh_ref_det_pkg::*;
  import mh_ref_nlp_pkg::*;

  localparam int MaxTapsLimit = 1024;
  localparam int MinTaps = 8;
  localparam int FullShift = 63;

  localparam int ModeAdapt = 32'(`MH_MODE_ADAPT);
  localparam int ModeClear = 32'(`MH_MODE_CLEAR);
  localparam int ModeHold = 32'(`MH_MODE_HOLD);
  localparam int ModeHoldZero = 32'(`MH_MODE_HOLD_ZERO);
  localparam int StateFine = 10;

  localparam longint CoefMax = (64'sd1 <<< (`MH_COEF_W - 1)) - 1;
  localparam longint CoefMin = -(64'sd1 <<< (`MH_COEF_W - 1));
  localparam longint SampleMax = (64'sd1 <<< (`MH_SAMPLE_W - 1)) - 1;
  localparam longint SampleMin = -(64'sd1 <<< (`MH_SAMPLE_W - 1));
  localparam longint AccMax = (64'sd1 <<< (`MH_ACC_W - 1)) - 1;
  localparam longint AccMin = -(64'sd1 <<< (`MH_ACC_W - 1));
  localparam longint unsigned Limit48 = (64'd1 << 48) - 1;
  localparam longint unsigned StepAMax = (64'd1 << (`MH_STEP_A_W - 1)) - 1;
  localparam longint unsigned StepBMax = (64'd1 << (`MH_STEP_B_W - 1)) - 1;
  localparam longint unsigned FieldMask16 = 64'hFFFF;
  localparam int ProductShift = 23;
  localparam longint RoundHalf = 64'sd1 <<< 22;

  typedef struct {
    int unsigned mu;
    int unsigned ka;
    int unsigned delta;
    int unsigned eps;
    int unsigned far_floor;
    int unsigned dtd_geigel;
    int unsigned dtd_ncc;
    int unsigned epc_detect;
    int unsigned epc_boost;
    int unsigned diverge;
    int unsigned fine_step;
    int unsigned fine_rise;
    int unsigned nlp_gate;
    int unsigned nlp_ramp;
    int unsigned nlp_background;
    int unsigned nlp_cng;
    int unsigned tone_coef;
    int unsigned tone_block;
    int unsigned tone_level;
    int unsigned tone_timing;
    int unsigned tone_rot_nb;
    int unsigned tone_rot_wb;
    int unsigned tone_release;
    int unsigned tone_sine;
    bit [31:0] nlp_enable;
    bit [31:0] tone_enable;
  } mh_ref_cfg_t;

  typedef struct {
    shortint x;
    shortint d;
    shortint y;
    shortint e;
    shortint sout;
    int mode;
    bit disabled;
    bit missing;
    bit far_active;
    bit clear_pending;
    longint unsigned energy;
    longint unsigned l1;
    longint unsigned weighted;
    int unsigned max_abs;
    int unsigned power;
    int unsigned l1_reg;
    int unsigned state;
    int step_a;
    int step_b;
    int step_shift;
    bit dt;
    bit raised;
    bit raised_step;
    bit fine;
    bit fine_step;
    int unsigned mu_eff;
    shortint erl;
    shortint erle;
    bit answer;
    bit reversal;
    bit tone_off;
    bit tone_block_end;
    int tone_phasor[4];
    bit epc_event;
    bit diverge_event;
    bit answer_event;
    bit reversal_event;
    mh_ref_nlp_out_t nlp;
  } mh_ref_result_t;

  // Register reset values
  function automatic mh_ref_cfg_t mh_ref_default_cfg();
    mh_ref_cfg_t cfg;
    cfg.mu = 32'h0000_4000;
    cfg.ka = 32'h0000_8000;
    cfg.delta = 32'h0001_0000;
    cfg.eps = 32'h0000_2000;
    cfg.far_floor = 32'h0000_2000;
    cfg.dtd_geigel = 32'h00C8_4000;
    cfg.dtd_ncc = 32'h0696_C000;
    cfg.epc_detect = 32'h0190_0600;
    cfg.epc_boost = 32'h0640_8000;
    cfg.diverge = 32'h0320_FA00;
    cfg.fine_step = 32'h0400_1800;
    cfg.fine_rise = 32'h0000_0080;
    cfg.nlp_gate = 32'h0400_1200;
    cfg.nlp_ramp = 32'h0800_0200;
    cfg.nlp_background = 32'h0040_0008;
    cfg.nlp_cng = 32'h0000_0001;
    cfg.tone_coef = 32'h56E3_F5F5;
    cfg.tone_block = 32'h0000_A050;
    cfg.tone_level = 32'h4000_1FE1;
    cfg.tone_timing = 32'h0032_2805;
    cfg.tone_rot_nb = 32'h0000_7FFF;
    cfg.tone_rot_wb = 32'h0000_7FFF;
    cfg.tone_release = 32'h0000_0019;
    cfg.tone_sine = 32'h5DFE_7F9B;
    cfg.nlp_enable = 0;
    cfg.tone_enable = 0;
    return cfg;
  endfunction

  function automatic int mh_ref_msb(longint unsigned value);
    int index;
    index = 0;
    for (int bit_index = 63; bit_index > 0; bit_index--) begin
      if (value[bit_index]) begin
        index = bit_index;
        break;
      end
    end
    return index;
  endfunction

  function automatic longint mh_ref_sat(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Shift left for a positive amount, floor right otherwise, then clamp
  function automatic longint unsigned mh_ref_shift(longint unsigned value, int amount,
                                                   longint unsigned limit);
    longint unsigned shifted;
    if (value == 0) return 0;
    if (amount >= 0) begin
      if (mh_ref_msb(value) + amount >= 63) return limit;
      shifted = value << amount;
    end else if (amount <= -64) begin
      shifted = 0;
    end else begin
      shifted = value >> (-amount);
    end
    return (shifted > limit) ? limit : shifted;
  endfunction

  function automatic longint unsigned mh_ref_mantissa(longint unsigned value);
    int index;
    index = mh_ref_msb(value);
    return (index >= 15) ? (value >> (index - 15)) : (value << (15 - index));
  endfunction

  function automatic void mh_ref_recip(longint unsigned din, output int unsigned r,
                                       output int unsigned k);
    longint unsigned value;
    longint unsigned mantissa;
    longint unsigned index;
    longint unsigned seed;
    longint unsigned first;
    longint unsigned second;

    // Take a zero input as one
    value = din & Limit48;
    if (value == 0) value = 1;
    k = mh_ref_msb(value);

    // Seed from the table, then two Newton steps
    mantissa = ((value << (47 - k)) >> 32) & FieldMask16;
    index = (mantissa >> 9) & 64'h3F;
    seed = (64'd1 << 31) / ((64'd1 << 15) + 512 * index + 256);
    first = (seed * ((64'd1 << 32) - mantissa * seed)) >> 31;
    if (first > FieldMask16) first = FieldMask16;
    second = (first * ((64'd1 << 32) - mantissa * first)) >> 31;
    if (second > FieldMask16) second = FieldMask16;
    r = int'(second);
  endfunction

  // Reciprocal port of the nonlinear processor's refit
  class mh_ref_recip_port extends mh_ref_nlp_recip;
    virtual function void recip(longint unsigned value, output int unsigned mantissa,
                                output int unsigned exponent);
      mh_ref_recip(value, mantissa, exponent);
    endfunction
  endclass

  function automatic void mh_ref_step(mh_ref_cfg_t cfg, int log_taps, longint unsigned l1,
                                      longint unsigned weighted, longint unsigned energy, int error,
                                      output int step_a, output int step_b, output int step_shift);
    longint unsigned mu;
    longint unsigned ka;
    longint unsigned kb;
    int unsigned r1;
    int unsigned k1;
    int unsigned r2;
    int unsigned k2;
    longint unsigned term1;
    longint unsigned term2;
    longint unsigned power;
    longint unsigned divisor;
    longint unsigned ua;
    longint unsigned ub;
    longint unsigned magnitude;
    longint unsigned va;
    longint unsigned vb;
    int a_magnitude;
    int b_magnitude;
    int weighted_msb;
    int ea;
    int eb;
    int limit;

    mu = longint'(cfg.mu) & FieldMask16;
    ka = longint'(cfg.ka) & FieldMask16;
    kb = 65536 - ka;

    // L1 reciprocal
    mh_ref_recip(l1 + longint'(cfg.eps), r1, k1);

    // Normalization x'Gx + delta
    term1 = (ka * energy) >> (16 + log_taps);
    if (term1 > Limit48) term1 = Limit48;
    term2 = 0;
    if (weighted != 0) begin
      weighted_msb = mh_ref_msb(weighted);
      term2 = mh_ref_shift(((kb * mh_ref_mantissa(weighted)) >> 16) * r1,
                           weighted_msb - int'(k1) - 8, Limit48);
    end
    power = term1 + term2;
    if (power > Limit48) power = Limit48;
    divisor = power + longint'(cfg.delta);
    if (divisor > Limit48) divisor = Limit48;
    mh_ref_recip(divisor, r2, k2);

    // Unshifted scalars
    ua = (((mu * ka) >> 16) * r2) >> 16;
    ub = (((((mu * kb) >> 16) * r1) >> 16) * r2) >> 16;
    magnitude = (error < 0) ? -longint'(error) : longint'(error);
    va = ua * magnitude;
    vb = ub * magnitude;
    ea = 7 - int'(k2) - log_taps;
    eb = 23 - int'(k1) - int'(k2);

    // Shared shift
    if (va == 0 && vb == 0) begin
      step_shift = FullShift;
    end else begin
      limit = FullShift;
      if (va != 0) limit = 22 - mh_ref_msb(va) - ea;
      if (vb != 0 && (va == 0 || 14 - mh_ref_msb(vb) - eb < limit)) begin
        limit = 14 - mh_ref_msb(vb) - eb;
      end
      step_shift = (limit < 0) ? 0 : (limit > FullShift) ? FullShift : limit;
    end

    // Signed scalars, rounded toward zero
    a_magnitude = int'(mh_ref_shift(va, ea + step_shift, StepAMax));
    b_magnitude = int'(mh_ref_shift(vb, eb + step_shift, StepBMax));
    step_a = (error < 0) ? -a_magnitude : a_magnitude;
    step_b = (error < 0) ? -b_magnitude : b_magnitude;
  endfunction

  function automatic int mh_ref_update_tap(int coef, int step_a, int step_b, int step_shift,
                                           int sample);
    longint magnitude;
    longint gain;
    longint product;
    longint rounded;
    magnitude = (coef < 0) ? -longint'(coef) : longint'(coef);
    gain = mh_ref_sat(longint'(step_a) + ((longint'(step_b) * magnitude) >>> 16), CoefMin, CoefMax);
    product = gain * longint'(sample);
    if (step_shift == 0) rounded = product;
    else rounded = (product + (64'sd1 <<< (step_shift - 1))) >>> step_shift;
    return int'(mh_ref_sat(longint'(coef) + rounded, CoefMin, CoefMax));
  endfunction

  // The channel class belongs in its package's file
  // verilator lint_off DECLFILENAME
  class mh_ref_channel;
    // verilator lint_on DECLFILENAME
    int index;
    int wideband_taps;
    bit wideband;
    int taps;
    int log_taps;
    int coef_mem[MaxTapsLimit];
    int history[MaxTapsLimit];
    int window[MaxTapsLimit+1];
    int write_index;
    int fill;
    longint unsigned energy;
    bit missing_flag;
    bit far_active_flag;
    bit clear_pending_flag;
    bit adapt_flag;
    int step_a;
    int step_b;
    int step_shift;
    mh_ref_dtd dtd;
    mh_ref_tone tone;
    mh_ref_nlp nlp;

    function new(int max_taps, int channel = 0);
      mh_ref_recip_port reciprocal;
      if (max_taps < MinTaps || max_taps > MaxTapsLimit || (max_taps & (max_taps - 1)) != 0) begin
        $fatal(1, "mh_ref_channel: MAX_TAPS %0d is not a power of two from 8 to 1024", max_taps);
      end
      index = channel;
      wideband_taps = max_taps;
      dtd = new();
      tone = new();
      reciprocal = new();
      nlp = new(channel, max_taps, reciprocal);
      foreach (coef_mem[l]) coef_mem[l] = 0;
      foreach (history[l]) history[l] = 0;
      write_index = 0;
      restart(1'b0);
    endfunction

    function void restart(bit wideband);
      this.wideband = wideband;
      taps = wideband ? wideband_taps : wideband_taps / 2;
      log_taps = $clog2(taps);
      write_index = 0;
      fill = 0;
      energy = 0;
      missing_flag = 1'b0;
      far_active_flag = 1'b0;
      adapt_flag = 1'b0;
      clear_pending_flag = 1'b1;
      step_a = 0;
      step_b = 0;
      step_shift = FullShift;
      dtd.restart();
      tone.restart();
      nlp.restart();
    endfunction

    function void request_clear();
      clear_pending_flag = 1'b1;
    endfunction

    function int coef(int l);
      if (l < 0 || l >= wideband_taps) $fatal(1, "mh_ref_channel: tap %0d out of range", l);
      return coef_mem[l];
    endfunction

    // Overwrite a stored coefficient, as a RAM preload would
    function void load_coef(int l, int value);
      if (l < 0 || l >= wideband_taps) $fatal(1, "mh_ref_channel: tap %0d out of range", l);
      coef_mem[l] = int'(mh_ref_sat(longint'(value), CoefMin, CoefMax));
    endfunction

    function void process(shortint x, shortint d, bit missing, bit freeze, bit bypass,
                          mh_ref_cfg_t cfg, output mh_ref_result_t r);
      int mode;
      int mask;
      int oldest;
      int h_new;
      int sample;
      longint product;
      longint pair_sum;
      longint acc;
      longint unsigned l1;
      longint unsigned weighted;
      int unsigned max_abs;
      int unsigned magnitude;
      shortint y;
      shortint e;
      shortint sout;
      bit disabled;
      bit frozen;
      bit raised_step;
      bit fine_step;
      mh_ref_cfg_t step_cfg;
      mh_ref_dtd_out_t detector;
      mh_ref_tone_out_t tone_result;
      mh_ref_nlp_in_t nlp_in;
      mh_ref_nlp_cfg_t nlp_cfg;
      mh_ref_nlp_out_t nlp_out;

      // Decide the pass mode
      disabled = bypass || (tone.reversal && cfg.tone_enable[index]);
      frozen = freeze || !adapt_flag || dtd.dt;
      if (disabled || frozen) mode = clear_pending_flag ? ModeHoldZero : ModeHold;
      else mode = clear_pending_flag ? ModeClear : ModeAdapt;

      // Give up x(n-L), then store x(n)
      mask = taps - 1;
      write_index = (write_index + 1) & mask;
      oldest = (fill == taps) ? history[write_index] : 0;
      history[write_index] = int'(x);
      if (fill < taps) fill++;

      // Gather the masked window x(n-l) for l = 0 .. L
      for (int l = 0; l < fill; l++) window[l] = history[(write_index-l)&mask];
      for (int l = fill; l < taps; l++) window[l] = 0;
      window[taps] = oldest;

      // Run the pass
      acc = 0;
      pair_sum = 0;
      l1 = 0;
      weighted = 0;
      max_abs = 0;
      for (int l = 0; l < taps; l++) begin
        case (mode)
          ModeAdapt: begin
            h_new = mh_ref_update_tap(coef_mem[l], step_a, step_b, step_shift, window[l+1]);
            coef_mem[l] = h_new;
          end
          ModeClear: begin
            h_new = 0;
            coef_mem[l] = 0;
          end
          ModeHold: h_new = coef_mem[l];
          default:  h_new = 0;
        endcase

        sample  = window[l];
        product = longint'(h_new) * longint'(sample);
        pair_sum += product;
        if (l[0]) begin
          acc = mh_ref_sat(acc + pair_sum, AccMin, AccMax);
          pair_sum = 0;
        end

        l1 += (h_new < 0) ? -longint'(h_new) : longint'(h_new);
        magnitude = (sample < 0) ? -sample : sample;
        weighted += ((product < 0 ? -product : product) * magnitude) >> ProductShift;
        if (magnitude > max_abs) max_abs = magnitude;
      end

      // Form y and e
      y = shortint'(mh_ref_sat((acc + RoundHalf) >>> ProductShift, SampleMin, SampleMax));
      e = shortint'(mh_ref_sat(longint'(d) - longint'(y), SampleMin, SampleMax));

      // Update energy and far-end activity
      energy = energy + longint'(x) * longint'(x) - longint'(oldest) * longint'(oldest);
      far_active_flag = (energy >> log_taps) >= longint'(cfg.far_floor);
      missing_flag = missing;
      adapt_flag = far_active_flag && !missing;
      if (mode == ModeClear) clear_pending_flag = 1'b0;

      // Run the double-talk detector, keeping the step flags it had before
      raised_step = dtd.raised();
      fine_step = dtd.fine_step();
      dtd.process(x, d, y, e, max_abs, mode, far_active_flag, missing, cfg.dtd_geigel, cfg.dtd_ncc,
                  cfg.epc_detect, cfg.epc_boost, cfg.diverge, cfg.fine_step, cfg.fine_rise,
                  detector);
      if (detector.diverge) clear_pending_flag = 1'b1;

      // Run the tone disabler
      tone.process(x, d, wideband, cfg.tone_enable[index], cfg.tone_coef, cfg.tone_sine,
                   cfg.tone_block, cfg.tone_level, cfg.tone_timing, cfg.tone_rot_nb, cfg.tone_rot_wb,
                   cfg.tone_release, tone_result);

      // Compute the scalars for the next pass with mu_eff
      step_cfg = cfg;
      if (raised_step) begin
        if ((cfg.epc_boost & 32'hFFFF) > (cfg.mu & 32'hFFFF)) step_cfg.mu = cfg.epc_boost & 32'hFFFF;
      end else if (fine_step) begin
        if ((cfg.fine_step & 32'hFFFF) < (cfg.mu & 32'hFFFF)) step_cfg.mu = cfg.fine_step & 32'hFFFF;
      end
      mh_ref_step(step_cfg, log_taps, l1, weighted, energy, int'(e), step_a, step_b, step_shift);

      // Nonlinear processor output
      nlp_in.e = e;
      nlp_in.d = d;
      nlp_in.disabled = disabled;
      nlp_in.missing = missing;
      nlp_in.far = far_active_flag;
      nlp_in.dt = detector.dt;
      nlp_in.erl = detector.erl;
      nlp_in.erle = detector.erle;
      nlp_in.off = (tone_result.answer || tone_result.reversal) && cfg.tone_enable[index];
      nlp_in.wideband = wideband;
      nlp_cfg.enable = cfg.nlp_enable[index];
      nlp_cfg.gate = cfg.nlp_gate;
      nlp_cfg.ramp = cfg.nlp_ramp;
      nlp_cfg.background = cfg.nlp_background;
      nlp_cfg.cng = cfg.nlp_cng;
      nlp.record(nlp_in, nlp_cfg, nlp_out);
      sout = nlp_out.sout;

      // Report
      r.x = x;
      r.d = d;
      r.y = y;
      r.e = e;
      r.sout = sout;
      r.nlp = nlp_out;
      r.mode = mode;
      r.disabled = disabled;
      r.missing = missing_flag;
      r.far_active = far_active_flag;
      r.clear_pending = clear_pending_flag;
      r.energy = energy;
      r.l1 = l1;
      r.weighted = weighted;
      r.max_abs = max_abs;
      r.power = int'(energy >> log_taps);
      r.l1_reg = int'(l1 >> 2);
      r.state = 0;
      r.state[`MH_STATE_CLEAR_PENDING] = clear_pending_flag;
      r.state[`MH_STATE_FAR_ACTIVE] = far_active_flag;
      r.state[`MH_STATE_MISSING] = missing_flag;
      r.state[`MH_STATE_MODE_LSB+:`MH_MODE_W] = mode[`MH_MODE_W-1:0];
      r.state[`MH_STATE_DISABLED] = disabled;
      r.state[`MH_STATE_DOUBLE_TALK] = detector.dt;
      r.state[`MH_STATE_EPC] = dtd.raised();
      r.state[`MH_STATE_NLP_GATE] = nlp_out.gate;
      r.state[`MH_STATE_CNG_FIT] = nlp_out.fit;
      r.state[StateFine] = dtd.fine_step();
      r.step_a = step_a;
      r.step_b = step_b;
      r.step_shift = step_shift;
      r.dt = detector.dt;
      r.raised = dtd.raised();
      r.raised_step = raised_step;
      r.fine = dtd.fine_step();
      r.fine_step = fine_step;
      r.mu_eff = step_cfg.mu & 32'hFFFF;
      r.erl = detector.erl;
      r.erle = detector.erle;
      r.answer = tone_result.answer;
      r.reversal = tone_result.reversal;
      r.tone_off = (tone_result.answer || tone_result.reversal) && cfg.tone_enable[index];
      r.tone_block_end = tone_result.block_end;
      r.tone_phasor = '{tone_result.zr[0], tone_result.zi[0], tone_result.zr[1], tone_result.zi[1]};
      r.epc_event = detector.epc;
      r.diverge_event = detector.diverge;
      r.answer_event = tone_result.answer_rise;
      r.reversal_event = tone_result.reversal_rise;
    endfunction
  endclass

endpackage
