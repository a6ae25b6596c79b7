// Detector reference models

package mh_ref_det_pkg;

  localparam int PeakNone = -32768;
  localparam int Count16Max = 65535;
  localparam int Count8Max = 255;
  localparam int ModeAdaptCode = 0;
  localparam int ModeClearCode = 1;
  localparam int ModeHoldZeroCode = 3;
  localparam int LogScale = 49321;
  localparam int NccShiftLow = -64;
  localparam int NccShiftHigh = 18;

  // Midpoint log2 of each mantissa interval, Q0.10
  localparam int Log2Table[64] = '{
      11, 34, 57, 79, 100, 122, 143, 164,
      184, 204, 224, 244, 264, 283, 302, 320,
      339, 357, 375, 393, 411, 428, 445, 462,
      479, 495, 512, 528, 544, 560, 576, 591,
      607, 622, 637, 652, 667, 681, 696, 710,
      724, 738, 752, 766, 780, 793, 807, 820,
      833, 846, 859, 872, 885, 898, 910, 922,
      935, 947, 959, 971, 983, 995, 1007, 1018
  };

  typedef struct {
    bit dt;
    bit epc;
    bit diverge;
    bit fine;
    shortint erl;
    shortint erle;
  } mh_ref_dtd_out_t;

  typedef struct {
    bit block_end;
    bit answer;
    bit reversal;
    bit answer_rise;
    bit reversal_rise;
    bit detected[2];
    bit reversed[2];
    bit signal[2];
    bit qualify[2];
    int zr[2];
    int zi[2];
  } mh_ref_tone_out_t;

  typedef struct {
    longint unsigned g;
    longint re;
    longint im;
    int zr;
    int zi;
    bit strong_tone;
    bit rel;
    bit qualify;
    bit signal;
  } mh_ref_tone_block_t;

  function automatic int mh_ref_det_msb(longint unsigned value);
    for (int index = 63; index > 0; index--) begin
      if (value[index]) return index;
    end
    return 0;
  endfunction

  function automatic int mh_ref_det_bitlen(longint unsigned value);
    if (value == 0) return 0;
    return mh_ref_det_msb(value) + 1;
  endfunction

  function automatic longint unsigned mh_ref_det_norm(longint unsigned value);
    int index;
    index = mh_ref_det_msb(value);
    return (index >= 15) ? (value >> (index - 15)) : (value << (15 - index));
  endfunction

  function automatic longint mh_ref_det_sat(longint value, int width);
    longint high;
    longint low;
    high = (64'sd1 <<< (width - 1)) - 1;
    low = -(64'sd1 <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint unsigned mh_ref_det_leak(longint unsigned power, longint unsigned value,
                                                      int shift);
    return power - (power >> shift) + value;
  endfunction

  function automatic longint mh_ref_det_leak_signed(longint power, longint value, int shift);
    return power - (power >>> shift) + value;
  endfunction

  // Q6.10 log2, zero taken as one
  function automatic int mh_ref_det_lg(longint unsigned value);
    longint unsigned mantissa;
    if (value == 0) value = 1;
    mantissa = mh_ref_det_norm(value);
    return 1024 * mh_ref_det_msb(value) + Log2Table[int'((mantissa >> 9) & 64'h3F)];
  endfunction

  // Signed dB Q8.8 of U over V
  function automatic shortint mh_ref_det_db(longint unsigned numerator,
                                           longint unsigned denominator);
    longint difference;
    difference = longint'(mh_ref_det_lg(numerator)) - longint'(mh_ref_det_lg(denominator));
    return shortint'(mh_ref_det_sat((difference * LogScale + (64'sd1 <<< 15)) >>> 16, 16));
  endfunction

  // Pyd^2 <= T2 * Pd * Py / 2^16 on 16-bit mantissas
  function automatic bit mh_ref_det_ncc(longint correlation, longint unsigned near_power,
                                        longint unsigned echo_power, int unsigned threshold);
    longint unsigned magnitude;
    bit [127:0] lhs;
    bit [127:0] rhs;
    int shift;

    magnitude = (correlation < 0) ? longint'(-correlation) : longint'(correlation);
    if (magnitude == 0) return 1'b1;
    if (near_power == 0 || echo_power == 0) return 1'b0;

    lhs = 128'(mh_ref_det_norm(magnitude)) * 128'(mh_ref_det_norm(magnitude));
    rhs = 128'(threshold & 32'hFFFF) * 128'(mh_ref_det_norm(near_power)) *
        128'(mh_ref_det_norm(echo_power));
    shift = 16 + 2 * mh_ref_det_msb(magnitude) - mh_ref_det_msb(near_power) -
        mh_ref_det_msb(echo_power);

    // Clamp the shift where the outcome no longer changes
    if (shift >= NccShiftHigh) return 1'b0;
    if (shift < NccShiftLow) shift = NccShiftLow;
    if (shift >= 0) return (lhs << shift) <= rhs;
    return lhs <= (rhs << (-shift));
  endfunction

  // Goertzel block end of one path
  function automatic mh_ref_tone_block_t mh_ref_tone_block(longint s1, longint s2,
                                                           longint unsigned energy, int coef,
                                                           int sine, int length, int abs_level,
                                                           int rel_level);
    mh_ref_tone_block_t b;
    bit [127:0] power;
    bit [127:0] share;
    longint magnitude_re;
    longint magnitude_im;
    longint larger;
    int shift;

    // G stays below 2^62, so it fits a signed 64-bit value before the checks widen it
    b.g = longint'(((s1 * s1 + s2 * s2) <<< 14) - longint'(coef) * s1 * s2);
    power = {64'h0, b.g};
    b.re = s1 * 32768 - longint'(coef) * s2;
    b.im = longint'(sine) * s2;
    magnitude_re = (b.re < 0) ? -b.re : b.re;
    magnitude_im = (b.im < 0) ? -b.im : b.im;
    larger = (magnitude_re > magnitude_im) ? magnitude_re : magnitude_im;
    shift = mh_ref_det_bitlen(64'(larger)) - 15;
    if (shift < 0) shift = 0;
    b.zr = int'(b.re >>> shift);
    b.zi = int'(b.im >>> shift);

    share = {64'h0, 64'(longint'(rel_level) * longint'(length))} * {64'h0, energy};
    b.strong_tone = power >= {64'h0, 64'(longint'(abs_level) * longint'(length) * longint'(length))} << 17;
    b.rel = (power << 3) >= share;
    b.qualify = b.strong_tone && b.rel;
    b.signal = b.qualify || {64'h0, energy} >= {64'h0, 64'(longint'(abs_level) * longint'(length))} << 4;
    return b;
  endfunction

  // Sign change after removing the expected advance
  function automatic bit mh_ref_tone_flip(int zr, int zi, int last_r, int last_i, int rot_cos,
                                          int rot_sin);
    longint wr;
    longint wi;
    wr = longint'(last_r) * rot_cos - longint'(last_i) * rot_sin;
    wi = longint'(last_r) * rot_sin + longint'(last_i) * rot_cos;
    return longint'(zr) * wr + longint'(zi) * wi < 0;
  endfunction

  // Rotation of two blocks
  function automatic void mh_ref_tone_rot2(int rot_cos, int rot_sin, output int cos2,
                                           output int sin2);
    longint c;
    longint s;
    c = rot_cos;
    s = rot_sin;
    cos2 = int'(mh_ref_det_sat((c * c - s * s + (64'sd1 <<< 14)) >>> 15, 16));
    sin2 = int'(mh_ref_det_sat((2 * c * s + (64'sd1 <<< 14)) >>> 15, 16));
  endfunction

  // The classes belong in their package's file
  // verilator lint_off DECLFILENAME
  class mh_ref_dtd;
    // verilator lint_on DECLFILENAME
    longint unsigned pd;
    longint unsigned py;
    longint pyd;
    longint unsigned px;
    longint unsigned pds;
    longint unsigned pes;
    int unsigned hang;
    int unsigned settle;
    int peak;
    int unsigned epc_run;
    int unsigned div_run;
    int unsigned boost;
    int level;
    int unsigned flat;
    bit dt;
    bit fine;

    function new();
      restart();
    endfunction

    function void restart();
      pd = 0;
      py = 0;
      pyd = 0;
      px = 0;
      pds = 0;
      pes = 0;
      hang = 0;
      settle = 0;
      peak = PeakNone;
      epc_run = 0;
      div_run = 0;
      boost = 0;
      level = PeakNone;
      flat = 0;
      dt = 1'b0;
      fine = 1'b0;
    endfunction

    function bit raised();
      return boost != 0;
    endfunction

    function bit fine_step();
      return fine;
    endfunction

    function shortint erle();
      return mh_ref_det_db(pds, pes);
    endfunction

    function shortint erl();
      return mh_ref_det_db(px, pds);
    endfunction

    function void process(shortint x, shortint d, shortint y, shortint e, int unsigned max_abs,
                          int mode, bit far_active, bit missing, int unsigned geigel, int unsigned ncc,
                          int unsigned detect, int unsigned boost_reg, int unsigned diverge_reg,
                          int unsigned fine_reg, int unsigned rise_reg, output mh_ref_dtd_out_t o);
      int unsigned theta;
      int unsigned hangover;
      int smooth;
      int track;
      int drop;
      int unsigned hold;
      int limit;
      int erle_now;
      int unsigned diverge_time;
      int unsigned fine_time;
      int rise;
      int unsigned magnitude;
      int trained_level;
      bit hit;
      bit trained;

      o.epc = 1'b0;
      o.diverge = 1'b0;

      // Ignore a missing sample altogether
      if (!missing) begin
        theta = geigel & 32'hFFFF;
        hangover = geigel >> 16;
        smooth = int'((ncc >> 16) & 32'hF);
        track = int'((ncc >> 20) & 32'hF);
        trained_level = int'((ncc >> 24) & 32'hFF) * 256;
        drop = int'(detect & 32'hFFFF);
        hold = detect >> 16;
        limit = int'(shortint'(diverge_reg[15:0]));
        diverge_time = diverge_reg >> 16;
        fine_time = fine_reg >> 16;
        rise = int'(rise_reg & 32'hFFFF);

        // Detector powers
        pd = mh_ref_det_leak(pd, 64'(longint'(d) * longint'(d)), smooth);
        py = mh_ref_det_leak(py, 64'(longint'(y) * longint'(y)), smooth);
        pyd = mh_ref_det_leak_signed(pyd, longint'(y) * longint'(d), smooth);

        // Geigel test confirmed by NCC
        magnitude = (d < 0) ? int'(-int'(d)) : int'(d);
        hit = (longint'(magnitude) << 15) >= longint'(theta) * longint'(max_abs);
        trained = peak >= trained_level && mode != ModeClearCode && mode != ModeHoldZeroCode;
        if (!far_active) begin
          hang = 0;
          dt = 1'b0;
        end else if (hit && trained && mh_ref_det_ncc(pyd, pd, py, ncc)) begin
          hang = hangover;
          dt = 1'b1;
        end else if (hang > 0) begin
          hang--;
          dt = 1'b1;
        end else begin
          dt = 1'b0;
        end

        // Raised step
        if (boost > 0) boost--;

        // Restart tracking after a clearing pass, break runs on double talk
        if (mode == ModeClearCode) begin
          pes = pds;
          peak = PeakNone;
          settle = 0;
          epc_run = 0;
          div_run = 0;
          level = PeakNone;
          flat = 0;
        end
        if (dt) begin
          epc_run = 0;
          div_run = 0;
        end

        // Tracking sample
        if (far_active && !dt && mode == ModeAdaptCode) begin
          px = mh_ref_det_leak(px, 64'(longint'(x) * longint'(x)), track);
          pds = mh_ref_det_leak(pds, 64'(longint'(d) * longint'(d)), track);
          pes = mh_ref_det_leak(pes, 64'(longint'(e) * longint'(e)), track);
          erle_now = int'(erle());

          // Count the peak only once the tracking powers have settled, and follow the rises
          settle = (settle < Count16Max) ? settle + 1 : Count16Max;
          if (settle >= (32'd1 << track) && erle_now > peak) peak = erle_now;
          if (erle_now - level > rise) begin
            level = erle_now;
            flat  = 0;
          end else begin
            flat = (flat < Count16Max) ? flat + 1 : Count16Max;
          end
          if (peak - erle_now > drop) epc_run = (epc_run < Count16Max) ? epc_run + 1 : Count16Max;
          else epc_run = 0;
          if (erle_now < limit) div_run = (div_run < Count16Max) ? div_run + 1 : Count16Max;
          else div_run = 0;
          o.epc = epc_run > 0 && epc_run >= hold;
          o.diverge = div_run > 0 && div_run >= diverge_time;
          if (o.epc) begin
            boost = boost_reg >> 16;
            peak = erle_now;
            epc_run = 0;
            level = erle_now;
            flat = 0;
          end
          if (o.diverge) begin
            peak = PeakNone;
            epc_run = 0;
            div_run = 0;
            level = PeakNone;
            flat = 0;
          end
        end

        // Fine step from the state after this record
        fine = settle >= (32'd1 << track) && flat >= fine_time;
      end

      o.dt = dt;
      o.fine = fine;
      o.erl = erl();
      o.erle = erle();
    endfunction
  endclass

  // verilator lint_off DECLFILENAME
  class mh_ref_tone;
    // verilator lint_on DECLFILENAME
    longint s1[2];
    longint s2[2];
    longint unsigned energy[2];
    int unsigned run[2];
    bit weak_block[2];
    int unsigned since[2];
    int last_r[2];
    int last_i[2];
    int unsigned count;
    int unsigned quiet;
    bit answer;
    bit reversal;

    function new();
      restart();
    endfunction

    function void restart();
      for (int p = 0; p < 2; p++) begin
        s1[p] = 0;
        s2[p] = 0;
        energy[p] = 0;
        run[p] = 0;
        weak_block[p] = 1'b0;
        since[p] = 0;
        last_r[p] = 0;
        last_i[p] = 0;
      end
      count = 0;
      quiet = 0;
      answer = 1'b0;
      reversal = 1'b0;
    endfunction

    // Path 0 is Rin and path 1 is Sin
    function void process(shortint x, shortint d, bit wideband, bit enable, int unsigned coef_reg,
                          int unsigned sine_reg, int unsigned block_reg, int unsigned level_reg,
                          int unsigned timing_reg, int unsigned rot_nb, int unsigned rot_wb,
                          int unsigned release_reg, output mh_ref_tone_out_t o);
      mh_ref_tone_block_t b;
      longint input_sample;
      longint feedback;
      longint next_state;
      int coef;
      int sine;
      int length;
      int abs_level;
      int rel_level;
      int min_blocks;
      int unsigned rev_min;
      int unsigned rev_max;
      int rot_cos;
      int rot_sin;
      int cos2;
      int sin2;
      int unsigned release_blocks;
      bit flip;
      bit valid;
      bit old_answer;
      bit old_reversal;
      bit any_signal;

      o = '{default: 0};

      // A disabled channel stays fresh with both flags at zero
      if (!enable) begin
        restart();
        return;
      end

      coef = int'(shortint'(wideband ? coef_reg[31:16] : coef_reg[15:0]));
      sine = int'(wideband ? sine_reg[31:16] : sine_reg[15:0]);
      length = int'(wideband ? block_reg[15:8] : block_reg[7:0]);
      if (length < 2) length = 2;
      abs_level = int'(level_reg & 32'hFFFF);
      rel_level = int'(level_reg >> 16);
      min_blocks = int'(timing_reg & 32'hFF);
      if (min_blocks < 1) min_blocks = 1;
      rev_min = (timing_reg >> 8) & 32'hFF;
      rev_max = (timing_reg >> 16) & 32'hFF;
      rot_cos = int'(shortint'(wideband ? rot_wb[15:0] : rot_nb[15:0]));
      rot_sin = int'(shortint'(wideband ? rot_wb[31:16] : rot_nb[31:16]));
      release_blocks = release_reg & 32'hFFFF;
      if (release_blocks < 1) release_blocks = 1;

      // Goertzel filters
      for (int p = 0; p < 2; p++) begin
        input_sample = (p == 0) ? longint'(x) : longint'(d);
        feedback = (longint'(coef) * s1[p] + (64'sd1 <<< 13)) >>> 14;
        next_state = mh_ref_det_sat(input_sample + feedback - s2[p], 24);
        s2[p] = s1[p];
        s1[p] = next_state;
        energy[p] = energy[p] + 64'(input_sample * input_sample);
      end
      count = (count + 1) & 32'hFF;
      if (count < length) begin
        o.answer = answer;
        o.reversal = reversal;
        return;
      end
      count = 0;
      o.block_end = 1'b1;

      // Close the block on each path
      for (int p = 0; p < 2; p++) begin
        b = mh_ref_tone_block(s1[p], s2[p], energy[p], coef, sine, length, abs_level, rel_level);
        o.qualify[p] = b.qualify;
        o.zr[p] = b.zr;
        o.zi[p] = b.zi;
        o.signal[p] = b.signal;
        s1[p] = 0;
        s2[p] = 0;
        energy[p] = 0;

        flip  = 1'b0;
        valid = 1'b0;
        if (b.qualify && run[p] == 0) begin
          run[p] = 1;
          since[p] = 0;
        end else if (b.qualify) begin
          if (weak_block[p]) begin
            mh_ref_tone_rot2(rot_cos, rot_sin, cos2, sin2);
            flip = mh_ref_tone_flip(b.zr, b.zi, last_r[p], last_i[p], cos2, sin2);
          end else begin
            flip = mh_ref_tone_flip(b.zr, b.zi, last_r[p], last_i[p], rot_cos, rot_sin);
          end
          run[p] = (run[p] < Count8Max) ? run[p] + 1 : Count8Max;
          since[p] = (since[p] < Count8Max) ? since[p] + 1 : Count8Max;
          if (flip) begin
            valid = since[p] >= rev_min && since[p] <= rev_max;
            since[p] = 0;
          end
        end else if (run[p] > 0 && !weak_block[p]) begin
          weak_block[p] = 1'b1;
          since[p] = (since[p] < Count8Max) ? since[p] + 1 : Count8Max;
        end else begin
          run[p] = 0;
          weak_block[p] = 1'b0;
          since[p] = 0;
        end
        if (b.qualify) begin
          weak_block[p] = 1'b0;
          last_r[p] = b.zr;
          last_i[p] = b.zi;
        end
        o.detected[p] = run[p] >= min_blocks;
        o.reversed[p] = flip && valid && o.detected[p];
      end

      // Combine the paths
      old_answer = answer;
      old_reversal = reversal;
      answer = answer || o.detected[0] || o.detected[1];
      reversal = reversal || o.reversed[0] || o.reversed[1];
      any_signal = o.signal[0] || o.signal[1];
      quiet = any_signal ? 0 : ((quiet < Count16Max) ? quiet + 1 : Count16Max);
      if ((answer || reversal) && quiet >= release_blocks) begin
        answer = 1'b0;
        reversal = 1'b0;
        quiet = 0;
      end
      o.answer = answer;
      o.reversal = reversal;
      o.answer_rise = answer && !old_answer;
      o.reversal_rise = reversal && !old_reversal;
    endfunction

    function bit [1:0] flags();
      return {reversal, answer};
    endfunction
  endclass

endpackage
