// Nonlinear processor reference model

package mh_ref_nlp_pkg;

  localparam int Order = 6;
  localparam int PhaseFrames = 80;
  localparam int Unity = 65536;
  localparam int FreshQuiet = 128;
  localparam int SettleQuiet = 1023;
  localparam int TrialQuiet = 16383;
  localparam int SettleShift = 4;
  localparam longint unsigned SilentLevel = 64'd1 << 7;
  localparam int DropRun = 511;
  localparam int DropRunWide = 1023;
  localparam int StaleLast = 16383;
  localparam int QuietMax = 2047;
  localparam int SpanLast = 31;
  localparam int BaseBits = 9;
  localparam int TrialShiftBase = 4;
  localparam int TrialShiftOffset = 1007;
  localparam int FitLevelShift = 11;
  localparam int FitBoundShift = 14;
  localparam longint unsigned LfsrTaps = 64'h8020_0003;
  localparam longint unsigned PowerMask = (64'd1 << 43) - 1;
  localparam int PowerFraction = 6;
  localparam int QualifyShift = 3;
  localparam int TrialShift = 1;
  localparam int LevelShift = 2;
  localparam int NoiseFraction = 6;
  localparam longint PredictorMax = (64'sd1 <<< 20) - 1;
  localparam longint PredictorMin = -(64'sd1 <<< 20);
  localparam longint NoiseMax = 64'sd32767;
  localparam longint NoiseMin = -64'sd32768;
  localparam longint StateMax = (64'sd1 <<< 21) - 1;
  localparam longint StateMin = -(64'sd1 <<< 21);

  // Outcome of a refit: too few samples, flat with no shape yet, flat after a rejected step, or
  // fitted
  localparam int FitSkipped = 0;
  localparam int FitZero = 1;
  localparam int FitRejected = 2;
  localparam int FitAccepted = 3;

  // Active NLP configuration of one channel, as register words
  typedef struct {
    bit        enable;
    bit [31:0] gate;
    bit [31:0] ramp;
    bit [31:0] background;
    bit [31:0] cng;
  } mh_ref_nlp_cfg_t;

  // What the other tail units report for the record
  typedef struct {
    shortint e;
    shortint d;
    bit      disabled;
    bit      missing;
    bit      far;
    bit      dt;
    shortint erl;
    shortint erle;
    bit      off;
    bit      wideband;
  } mh_ref_nlp_in_t;

  typedef struct {
    shortint sout;
    bit      on;
    bit      gate;
    bit      fit;
    bit      closed;
    bit      qualified;
    bit      far_quiet;
    shortint noise;
    int      v;
    int      w;
  } mh_ref_nlp_out_t;

  typedef struct {
    int channel;
    longint frame;
    longint block[Order+1];
    int count;
    longint unsigned bg;
    int min_qualify;
    bit seeded;
    bit shaped_before;
    longint smoothed_before[Order+1];
    longint unsigned level_before;
    bit shaped;
    longint smoothed[Order+1];
    longint unsigned level;
    int outcome;
    int failed_step;
    longint r[Order+1];
    int a[Order];
    int g;
    int rho;
  } mh_ref_nlp_refit_t;

  function automatic mh_ref_nlp_cfg_t mh_ref_nlp_default_cfg();
    mh_ref_nlp_cfg_t cfg;
    cfg.enable = 1'b0;
    cfg.gate = 32'h0400_1200;
    cfg.ramp = 32'h0800_0200;
    cfg.background = 32'h0040_0008;
    cfg.cng = 32'h0000_0001;
    return cfg;
  endfunction

  // The shared reciprocal of the step computation. This package comes before mh_ref_pkg, which
  // holds the reciprocal and the processor, so the channel model hands it in.
  virtual class mh_ref_nlp_recip;
    pure virtual function void recip(longint unsigned value, output int unsigned mantissa,
                                     output int unsigned exponent);
  endclass

  function automatic int mh_ref_nlp_msb(longint unsigned value);
    for (int index = 63; index > 0; index--) begin
      if (value[index]) return index;
    end
    return 0;
  endfunction

  // Clear every bit below the nine leading bits
  function automatic longint unsigned mh_ref_nlp_lead(longint unsigned value);
    int k;
    if (value < (64'd1 << BaseBits)) return value;
    k = mh_ref_nlp_msb(value) - (BaseBits - 1);
    return (value >> k) << k;
  endfunction

  function automatic longint unsigned mh_ref_isqrt(longint unsigned value);
    longint unsigned root;
    longint unsigned trial;
    root = 0;
    for (int b = 31; b >= 0; b--) begin
      trial = root | (64'd1 << b);
      if (trial * trial <= value) root = trial;
    end
    return root;
  endfunction

  function automatic longint mh_ref_nlp_clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Excitation gain for the smoothed level and the prediction error power rho
  function automatic void mh_ref_nlp_gain(ref mh_ref_nlp_refit_t fit,
                                          input longint unsigned rho);
    fit.rho = int'(rho);
    fit.g = int'(mh_ref_isqrt((3 * (fit.level & PowerMask) * rho) >> 14));
  endfunction

  // Refit of one closed block from shaped_before and smoothed_before
  function automatic void mh_ref_nlp_refit(ref mh_ref_nlp_refit_t fit, input int min_qualify,
                                           input mh_ref_nlp_recip reciprocal);
    int j;
    longint normalized;
    longint r[Order+1];
    longint a[Order+1];
    longint previous[Order+1];
    longint unsigned energy;
    longint unsigned rho;
    longint acc;
    longint sum;
    longint kq;
    longint unsigned f;
    int unsigned rr;
    int unsigned kk;

    // Start the averages again after a seed or settling sample, also for a thin block
    if (fit.seeded) fit.shaped_before = 1'b0;

    fit.min_qualify = min_qualify;
    fit.failed_step = 0;
    foreach (fit.a[i]) fit.a[i] = 0;
    fit.g = 0;
    fit.rho = 0;
    foreach (fit.r[i]) fit.r[i] = 0;
    fit.shaped = fit.shaped_before;
    foreach (fit.smoothed[i]) fit.smoothed[i] = fit.smoothed_before[i];
    fit.level = fit.level_before;

    // Skip a thin block
    if (fit.count < ((min_qualify > 1) ? min_qualify : 1)) begin
      fit.outcome = FitSkipped;
      return;
    end

    // Fold the level into its average
    if (fit.shaped_before) begin
      fit.level = longint'(fit.level_before) +
          ((longint'(fit.bg & PowerMask) - longint'(fit.level_before)) >>> LevelShift);
    end else begin
      fit.level = fit.bg & PowerMask;
    end

    // Normalize the block to 23 bits and fold it into the average
    if (fit.block[0] > 0) begin
      j = mh_ref_nlp_msb(longint'(fit.block[0]));
      for (int i = 0; i <= Order; i++) begin
        normalized = (j >= 22) ? (fit.block[i] >>> (j - 22)) : (fit.block[i] <<< (22 - j));
        if (fit.shaped) fit.smoothed[i] += (normalized - fit.smoothed[i]) >>> 3;
        else fit.smoothed[i] = normalized;
      end
      fit.shaped = 1'b1;
    end

    // Keep a flat filter while the average is empty
    if (!fit.shaped) begin
      fit.outcome = FitZero;
      mh_ref_nlp_gain(fit, Unity);
      return;
    end

    // Load the diagonal
    foreach (r[i]) r[i] = fit.smoothed[i];
    r[0] = r[0] + (r[0] >>> 9);
    foreach (r[i]) fit.r[i] = r[i];

    // Run Levinson-Durbin
    energy = longint'(r[0]);
    rho = Unity;
    foreach (a[i]) a[i] = 0;
    for (int m = 1; m <= Order; m++) begin
      sum = 0;
      for (int i = 1; i < m; i++) sum += a[i] * r[m-i];
      acc = r[m] + ((sum + (64'sd1 <<< 14)) >>> 15);
      reciprocal.recip(energy, rr, kk);
      kq = -((acc * longint'(rr) + (64'sd1 <<< kk)) >>> (kk + 1));
      if (kq <= -32768 || kq >= 32768) begin
        fit.outcome = FitRejected;
        fit.failed_step = m;
        mh_ref_nlp_gain(fit, Unity);
        return;
      end
      previous = a;
      for (int i = 1; i < m; i++) begin
        a[i] = mh_ref_nlp_clamp(previous[i] + ((kq * previous[m-i] + (64'sd1 <<< 14)) >>> 15),
                                PredictorMin, PredictorMax);
      end
      a[m] = kq;
      f = longint'((64'sd1 <<< 30) - kq * kq) >> 14;
      energy = (energy * f) >> 16;
      rho = (rho * f) >> 16;
    end

    for (int i = 1; i <= Order; i++) fit.a[i-1] = int'(a[i]);
    fit.outcome = FitAccepted;
    mh_ref_nlp_gain(fit, rho);
  endfunction


  // The channel class belongs in its package's file
  // verilator lint_off DECLFILENAME
  class mh_ref_nlp;
    // verilator lint_on DECLFILENAME
    int channel;
    int max_taps;
    mh_ref_nlp_recip reciprocal;
    bit fresh;

    // Background and block
    longint unsigned ps;
    longint unsigned bg;
    int seen;
    int low;
    int stale;
    bit held;
    bit seeded;
    int quiet;
    longint unsigned base;
    bit away;
    bit taken;
    bit fall;
    int span;
    shortint he[Order+1];
    bit hq[Order+1];
    longint block[Order+1];
    int count;
    longint smoothed[Order+1];
    longint unsigned level;
    bit shaped;

    // Comfort noise and the fit in effect
    bit [31:0] lfsr;
    int cn_past[Order+1];
    int a[Order];
    int g;
    longint unsigned fit_level;
    bit fit;
    int v;
    int w;

    // Refit waiting for the next accepted strobe
    bit pending;
    mh_ref_nlp_refit_t pending_fit;
    mh_ref_nlp_refit_t last_refit;
    bit refit_ran;

    // Frame of the current records and the frame of the last close
    longint frame;
    longint closed_frame;

    // Outcome counts for the reports
    longint refits[4];
    longint installs;
    longint records;
    longint qualified_records;
    longint gated_records;
    longint drop_seeds;
    longint trial_drop_seeds;
    longint deep_drop_seeds;
    longint stale_seeds;
    longint away_starts;
    longint return_snaps;
    longint fall_snaps;
    longint fall_timeouts;
    longint again_seeds;
    longint seeded_blocks;
    int longest_low;

    function new(int channel, int max_taps, mh_ref_nlp_recip reciprocal);
      this.channel = channel;
      this.max_taps = max_taps;
      this.reciprocal = reciprocal;
      foreach (refits[i]) refits[i] = 0;
      installs = 0;
      records = 0;
      qualified_records = 0;
      gated_records = 0;
      drop_seeds = 0;
      trial_drop_seeds = 0;
      deep_drop_seeds = 0;
      stale_seeds = 0;
      away_starts = 0;
      return_snaps = 0;
      fall_snaps = 0;
      fall_timeouts = 0;
      again_seeds = 0;
      seeded_blocks = 0;
      longest_low = 0;
      reset();
    endfunction

    // Block reset: frames count again from zero
    function void reset();
      frame = -1;
      closed_frame = -1;
      restart();
    endfunction

    // Restart: the next record starts from the initial context
    function void restart();
      fresh = 1'b1;
      pending = 1'b0;
      refit_ran = 1'b0;
    endfunction

    // Accepted strobe, given the number of the frame it starts
    function void strobe(longint frame_number);
      if (pending) begin
        foreach (a[i]) a[i] = pending_fit.a[i];
        g = pending_fit.g;
        fit_level = (pending_fit.level & PowerMask) >> FitLevelShift;
        fit = 1'b1;
        installs++;
        pending = 1'b0;
      end
      frame = frame_number;
      refit_ran = 1'b0;
    endfunction

    // A zero step switches in one sample
    function int step_of(bit [15:0] field);
      return (field == 0) ? Unity : int'(field);
    endfunction

    function bit closes_now();
      return frame >= 0 && int'(frame % PhaseFrames) == channel && closed_frame != frame;
    endfunction

    function void start_fresh(mh_ref_nlp_cfg_t cfg, int target_v);
      bit [15:0] seed;
      ps = 0;
      bg = 0;
      seen = 0;
      low = 0;
      stale = 0;
      held = 1'b0;
      seeded = 1'b0;
      quiet = 0;
      base = 0;
      away = 1'b0;
      taken = 1'b0;
      fall = 1'b0;
      span = 0;
      foreach (he[i]) he[i] = 0;
      foreach (hq[i]) hq[i] = 1'b0;
      foreach (block[i]) block[i] = 0;
      count = 0;
      foreach (smoothed[i]) smoothed[i] = 0;
      level = 0;
      shaped = 1'b0;
      seed = cfg.cng[15:0];
      if (seed == 0) seed = 16'd1;
      lfsr = {11'd0, 5'(channel), seed};
      foreach (cn_past[i]) cn_past[i] = 0;
      foreach (a[i]) a[i] = 0;
      g = 0;
      fit_level = 0;
      fit = 1'b0;
      w = Unity;
      v = target_v;
      fresh = 1'b0;
    endfunction

    // Close the block and run its refit
    function void close_block(mh_ref_nlp_cfg_t cfg);
      mh_ref_nlp_refit_t result;
      result.channel = channel;
      result.frame = frame;
      foreach (block[i]) result.block[i] = block[i];
      result.count = count;
      result.bg = bg;
      result.seeded = seeded;
      result.shaped_before = shaped;
      foreach (smoothed[i]) result.smoothed_before[i] = smoothed[i];
      result.level_before = level;
      mh_ref_nlp_refit(result, int'(cfg.background[31:16]), reciprocal);
      shaped = result.shaped;
      foreach (smoothed[i]) smoothed[i] = result.smoothed[i];
      level = result.level;
      refits[result.outcome]++;
      if (seeded) seeded_blocks++;
      last_refit = result;
      refit_ran = 1'b1;
      if (result.outcome != FitSkipped) begin
        pending = 1'b1;
        pending_fit = result;
      end
      if (away && (count > 0 || held) && span < SpanLast) span++;
      foreach (block[i]) block[i] = 0;
      count = 0;
      foreach (hq[i]) hq[i] = 1'b0;
      seeded = 1'b0;
      closed_frame = frame;
    endfunction

    function void record(mh_ref_nlp_in_t in, mh_ref_nlp_cfg_t cfg, output mh_ref_nlp_out_t out);
      int taps;
      int smooth;
      int threshold;
      int fade;
      int attack;
      int release_step;
      int target_v;
      int target_w;
      bit on;
      bit gate;
      bit fq;
      bit seed;
      bit settle;
      bit trial;
      bit above;
      bit start;
      int shift;
      int run;
      bit snap;
      bit again;
      bit keep;
      bit drop;
      bit q;
      longint unsigned drop_level;
      longint unsigned run_power;
      longint e;
      longint d;
      longint difference;
      longint unsigned square;
      shortint u;
      longint x;
      longint feedback;
      longint state;
      longint noise;
      longint residual;
      longint mixed;

      taps = in.wideband ? max_taps : max_taps / 2;
      smooth = int'(cfg.background[7:0]);
      threshold = int'($signed(cfg.gate[15:0]));
      fade = step_of(cfg.gate[31:16]);
      attack = step_of(cfg.ramp[15:0]);
      release_step = step_of(cfg.ramp[31:16]);
      target_v = in.disabled ? 0 : Unity;
      e = longint'(in.e);
      d = longint'(in.d);
      if (fresh) start_fresh(cfg, target_v);
      records++;

      // Close the block
      out.closed = closes_now();
      if (out.closed) close_block(cfg);

      // Track the background and the autocorrelations
      q  = 1'b0;
      fq = 1'b0;
      if (!in.missing) begin
        square = longint'(e * e);
        ps = ps - (ps >> 6) + (square << PowerFraction);
        quiet = in.far ? 0 : ((quiet < QuietMax) ? quiet + 1 : QuietMax);
        fq = quiet >= taps;
        seed = seen < FreshQuiet;
        settle = seen < SettleQuiet;
        trial = seen < TrialQuiet;
        run = in.wideband ? DropRunWide : DropRun;

        // Shift of the record, which grows over the trial samples after the settling samples
        if (settle) shift = SettleShift;
        else if (trial) shift = TrialShiftBase + mh_ref_nlp_msb(longint'(seen - TrialShiftOffset));
        else shift = smooth;
        if (shift > smooth) shift = smooth;
        drop_level = (bg > (fit_level << FitLevelShift)) ? bg : fit_level << FitLevelShift;

        // Follow an excursion above the background, and fall back to the level before it
        snap = 1'b0;
        again = 1'b0;
        if (fq && !seed) begin
          if (!away && !settle && ps <= bg && bg <= (ps << 1)) base = mh_ref_nlp_lead(bg);
          if (!away && base > 0 && ps > (base << 1)) begin
            away = 1'b1;
            span = 0;
            away_starts++;
          end else if (taken && !fall && (ps << QualifyShift) < drop_level &&
                       drop_level > (base << QualifyShift)) begin
            bg = base;
            fall = 1'b1;
            low = 0;
            snap = 1'b1;
            fall_snaps++;
          end else if (away && ps <= base) begin
            if (span == SpanLast && bg > base) begin
              bg = base;
              snap = 1'b1;
              return_snaps++;
            end
            away = 1'b0;
            taken = 1'b0;
            fall = 1'b0;
          end
        end

        // Hold the samples above the bound until ps is back within 3 dB
        above = ps > (bg << QualifyShift) ||
            (fit && !settle && (ps >> FitBoundShift) > fit_level);
        if (fq) begin
          if (seed || fall) held = 1'b0;
          else if (above) held = 1'b1;
          else if (ps <= (bg << 1)) held = 1'b0;
        end
        q = fq && (seed || !held);

        // A trial sample is in the run 3 dB down, a later one 9 dB down
        run_power = trial ? ps << TrialShift : ps << QualifyShift;
        drop = fq && !seed && !away && run_power < drop_level;
        if (fq && seed) begin
          bg = ps;
        end else if (q && !(fall && ps > bg)) begin
          difference = longint'(ps) - longint'(bg);
          bg = longint'(bg) + (difference >>> shift);
        end
        bg = bg & PowerMask;

        // Count the run, the fall, the stale samples and the seed
        if (fq) begin
          low = (fall || drop) ? low + 1 : 0;
          if (fall && low == run) begin
            fall = 1'b0;
            low = 0;
            again = ps > (bg << QualifyShift);
            fall_timeouts++;
          end
          stale = q ? 0 : stale + 1;
          if (low > longest_low) longest_low = low;
          if (away && stale == StaleLast) taken = 1'b1;
          keep = again || stale == StaleLast;
          start = bg < SilentLevel || (!away && low == run) || keep;
          if (bg >= SilentLevel && !away && low == run) begin
            drop_seeds++;
            if (trial) trial_drop_seeds++;
            else deep_drop_seeds++;
          end else if (bg >= SilentLevel && stale == StaleLast) begin
            stale_seeds++;
          end else if (again) begin
            again_seeds++;
          end
          if (start) begin
            seen = 0;
            stale = 0;
            low = 0;
            fall = 1'b0;
            if (!keep) begin
              away = 1'b0;
              taken = 1'b0;
              base = 0;
            end
          end else begin
            seen = (seen < TrialQuiet) ? seen + 1 : TrialQuiet;
          end
          if (settle || snap) seeded = 1'b1;
        end
        if (q) begin
          block[0] += e * e;
          for (int k = 1; k <= Order; k++) if (hq[k]) block[k] += e * longint'(he[k]);
          count = (count < 255) ? count + 1 : 255;
          qualified_records++;
        end
      end
      for (int k = Order; k > 1; k--) begin
        he[k] = he[k-1];
        hq[k] = hq[k-1];
      end
      he[1] = in.e;
      hq[1] = q;

      // Generate the comfort noise
      for (int step = 0; step < 16; step++) begin
        lfsr = (lfsr >> 1) ^ (lfsr[0] ? LfsrTaps[31:0] : 32'd0);
      end
      u = shortint'(lfsr[15:0]);
      x = (longint'(g) * longint'(u) + (64'sd1 <<< 15)) >>> 16;
      feedback = 0;
      for (int i = 1; i <= Order; i++) feedback += longint'(a[i-1]) * longint'(cn_past[i]);
      state = mh_ref_nlp_clamp(x - ((feedback + (64'sd1 <<< 14)) >>> 15), StateMin, StateMax);
      noise = mh_ref_nlp_clamp((state + (64'sd1 <<< (NoiseFraction - 1))) >>> NoiseFraction,
                               NoiseMin, NoiseMax);
      for (int k = Order; k > 1; k--) cn_past[k] = cn_past[k-1];
      cn_past[1] = int'(state);

      // Decide the gate and move the weights
      on = cfg.enable && !in.off && !in.disabled;
      gate = on && fit && in.far && !in.dt && (int'(in.erl) + int'(in.erle) >= threshold);
      target_w = gate ? 0 : Unity;
      if (v < target_v) v = (v + fade < target_v) ? v + fade : target_v;
      else v = (v - fade > target_v) ? v - fade : target_v;
      if (w < target_w) w = (w + release_step < target_w) ? w + release_step : target_w;
      else w = (w - attack > target_w) ? w - attack : target_w;
      if (gate) gated_records++;

      // Mix the outputs
      residual = (longint'(v) * e + longint'(Unity - v) * d + (64'sd1 <<< 15)) >>> 16;
      mixed = (longint'(w) * residual + longint'(Unity - w) * noise + (64'sd1 <<< 15)) >>> 16;

      out.sout = shortint'(mixed);
      out.on = on;
      out.gate = gate;
      out.fit = fit;
      out.qualified = q;
      out.far_quiet = fq;
      out.noise = shortint'(noise);
      out.v = v;
      out.w = w;
    endfunction
  endclass

endpackage
