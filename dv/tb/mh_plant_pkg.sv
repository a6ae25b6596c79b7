// Echo plant models

package mh_plant_pkg;

  typedef struct {
    int  far_kind;
    real far_dbfs;
    real erl_db;
    real delay_ms;
    bit  wideband;
    real noise_db;
    int  near_kind;
    real near_dbfs;
    int  noise_kind;
  } mh_plant_cfg_t;

  localparam int FarWhite = 0;
  localparam int FarSpeech = 1;
  localparam int FarSilence = 2;
  localparam int FarPulse = 3;
  localparam int FarSpurts = 4;
  localparam int FarAnswer = 5;

  localparam int NearNone = 0;
  localparam int NearSpeech = 1;
  localparam int NearClipped = 2;

  localparam int ToneOff = 0;
  localparam int ToneRin = 1;
  localparam int ToneSin = 2;
  // Near-end background: white, white through a fixed two-pole filter, or a tone
  localparam int NoiseWhite = 0;
  localparam int NoiseColoured = 1;
  localparam int NoiseTone = 2;
  localparam real ColourA1 = -1.1;
  localparam real ColourA2 = 0.4;
  localparam real NoiseToneHz = 1000.0;
  localparam real NoiseToneFloorDb = 40.0;

  // Far-end spurts of white noise, and the answer tone with its phase reversals
  localparam real SpurtMinS = 0.25;
  localparam real SpurtMaxS = 0.6;
  localparam real PauseMinS = 0.35;
  localparam real PauseMaxS = 0.9;
  localparam real AnswerHz = 2100.0;
  localparam real ReversalS = 0.45;

  localparam real Pi = 3.14159265358979323846;
  localparam real FullScale = 32768.0;
  localparam real TailMs = 64.0;
  localparam real PitchMs = 10.0;
  localparam real PulseNoiseDb = 50.0;

  // Levels are dBFS with 0 dBFS at the RMS of a full-scale sine.
  function automatic real dbfs_to_rms(real dbfs);
    return FullScale / $sqrt(2.0) * (10.0 ** (dbfs / 20.0));
  endfunction

  function automatic shortint sat16_round(real value);
    real rounded;
    rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
    if (rounded > 32767.0) return 16'sh7fff;
    if (rounded < -32768.0) return 16'sh8000;
    return shortint'($rtoi(rounded));
  endfunction

  // Seeded xorshift64* with Box-Muller normals
  class mh_plant_rng;
    longint unsigned state;
    bit have_spare;
    real spare;

    function new(int unsigned seed, int unsigned stream);
      longint unsigned z;
      z = {32'h0, seed} * 64'h9e37_79b9_7f4a_7c15 + {32'h0, stream} * 64'hd1b5_4a32_d192_ed03
          + 64'h6a09_e667_f3bc_c909;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      z = z ^ (z >> 31);
      state = (z == 0) ? 64'h1 : z;
      have_spare = 1'b0;
      spare = 0.0;
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    // Uniform in (0, 1]
    function real uniform();
      longint unsigned bits53;
      bits53 = next64() >> 11;
      return (real'(longint'(bits53)) + 1.0) / 9007199254740992.0;
    endfunction

    function real range(real low, real high);
      return low + (high - low) * uniform();
    endfunction

    function real gauss();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 2.0 * Pi * uniform();
      spare = radius * $sin(angle);
      have_spare = 1'b1;
      return radius * $cos(angle);
    endfunction
  endclass

  // Speech-like talker: two formant resonators driven by noise or a pulse
  // train, gated by a talk-spurt envelope, with unit RMS while talking
  class mh_plant_talker;
    mh_plant_rng rng;
    real fs;
    real level;
    bit talking;
    int remaining;
    real envelope;
    real envelope_rate;
    real spurt_gain;
    bit voiced;
    int pitch_period;
    int pitch_phase;
    real a1[2];
    real a2[2];
    real y1[2];
    real y2[2];
    real filter_gain;

    function new(int unsigned seed, int unsigned stream, real sample_rate, real rms);
      rng = new(seed, stream);
      fs = sample_rate;
      level = rms;
      envelope = 0.0;
      envelope_rate = 1.0 - $exp(-1.0 / (0.005 * fs));
      y1 = '{0.0, 0.0};
      y2 = '{0.0, 0.0};
      start_pause();
      remaining = $rtoi(rng.range(0.0, 0.2) * fs);
    endfunction

    function void start_pause();
      talking   = 1'b0;
      remaining = $rtoi(rng.range(0.1, 0.5) * fs);
    endfunction

    // Draw a new spurt: length, level, formants and excitation
    function void start_spurt();
      real radius;
      real impulse_energy;
      real state1[2];
      real state2[2];
      real stage;
      real value;
      talking = 1'b1;
      remaining = $rtoi(rng.range(0.15, 0.6) * fs);
      spurt_gain = 10.0 ** (rng.range(-3.0, 3.0) / 20.0);
      voiced = rng.uniform() < 0.4;
      pitch_period = $rtoi(fs / rng.range(90.0, 220.0));
      pitch_phase = 0;
      radius = (fs > 10000.0) ? 0.95 : 0.9;
      a1[0] = -2.0 * radius * $cos(2.0 * Pi * rng.range(300.0, 800.0) / fs);
      a2[0] = radius * radius;
      a1[1] = -2.0 * radius * $cos(2.0 * Pi * rng.range(1000.0, 2200.0) / fs);
      a2[1] = radius * radius;

      // Normalize the cascade to unit power gain from its impulse response
      state1 = '{0.0, 0.0};
      state2 = '{0.0, 0.0};
      impulse_energy = 0.0;
      for (int n = 0; n < 600; n++) begin
        stage = (n == 0) ? 1.0 : 0.0;
        for (int k = 0; k < 2; k++) begin
          value = stage - a1[k] * state1[k] - a2[k] * state2[k];
          state2[k] = state1[k];
          state1[k] = value;
          stage = value;
        end
        impulse_energy += stage * stage;
      end
      filter_gain = 1.0 / $sqrt(impulse_energy);
    endfunction

    // Talk from the next sample on at the spurt level, without the onset ramp
    function void start_now();
      start_spurt();
      envelope = spurt_gain;
    endfunction

    function real next();
      real excitation;
      real stage;
      real value;
      real target;

      if (remaining <= 0) begin
        if (talking) start_pause();
        else start_spurt();
      end
      remaining--;

      // Excitation with unit power
      if (talking && voiced) begin
        excitation = (pitch_phase == 0) ? $sqrt(real'(pitch_period)) : 0.0;
        excitation += 0.1 * rng.gauss();
        pitch_phase = (pitch_phase + 1 >= pitch_period) ? 0 : pitch_phase + 1;
      end else begin
        excitation = rng.gauss();
      end

      stage = excitation;
      for (int k = 0; k < 2; k++) begin
        value = stage - a1[k] * y1[k] - a2[k] * y2[k];
        y2[k] = y1[k];
        y1[k] = value;
        stage = value;
      end

      target = talking ? spurt_gain : 0.0;
      envelope += (target - envelope) * envelope_rate;
      return level * envelope * filter_gain * stage;
    endfunction
  endclass

  class mh_plant_channel;
    localparam int HistorySize = 2048;
    localparam int HistoryMask = HistorySize - 1;

    mh_plant_cfg_t channel_cfg;
    int unsigned channel_seed;
    real fs;
    int tail_taps;
    int delay_samples;
    real path[$];
    int history[HistorySize];
    int position;
    real far_rms;
    real noise_rms;
    int pitch_samples;
    int pulse_phase;
    real pulse_height;
    real pulse_noise_rms;
    mh_plant_rng far_rng;
    mh_plant_rng noise_rng;
    mh_plant_talker far_talker;
    mh_plant_talker near_talker;
    int tone_path;
    real tone_hz;
    real tone_amplitude;
    real tone_phase;
    real tone_reversal_ms;
    longint tone_index;
    longint tone_length;
    longint tone_reversals;
    mh_plant_rng spurt_rng;
    real spurt_min_s;
    real spurt_max_s;
    real pause_min_s;
    real pause_max_s;
    bit far_on;
    int far_left;
    real colour_state[2];
    real colour_gain;
    longint noise_index;
    longint answer_index;
    real answer_sign;

    function new(int unsigned seed, mh_plant_cfg_t cfg);
      channel_seed = seed;
      channel_cfg = cfg;
      fs = cfg.wideband ? 16000.0 : 8000.0;
      tail_taps = $rtoi(TailMs * fs / 1000.0);
      far_rms = dbfs_to_rms(cfg.far_dbfs);
      noise_rms = far_rms * (10.0 ** (-cfg.noise_db / 20.0));
      pitch_samples = $rtoi(PitchMs * fs / 1000.0 + 0.5);
      pulse_phase = 0;
      pulse_height = far_rms * $sqrt(real'(pitch_samples));
      pulse_noise_rms = far_rms * (10.0 ** (-PulseNoiseDb / 20.0));
      far_rng = new(seed, 1);
      noise_rng = new(seed, 2);
      far_talker = new(seed, 3, fs, far_rms);
      if (cfg.near_kind == NearClipped) near_talker = new(seed, 4, fs, dbfs_to_rms(10.0));
      else near_talker = new(seed, 4, fs, dbfs_to_rms(cfg.near_dbfs));
      foreach (history[i]) history[i] = 0;
      position = 0;
      tone_path = ToneOff;
      tone_reversals = 0;
      draw_path(seed, cfg.delay_ms);
      spurt_rng = new(seed, 7);
      spurt_min_s = SpurtMinS;
      spurt_max_s = SpurtMaxS;
      pause_min_s = PauseMinS;
      pause_max_s = PauseMaxS;
      far_on = 1'b1;
      far_left = $rtoi(spurt_rng.range(SpurtMinS, SpurtMaxS) * fs);
      colour_state = '{0.0, 0.0};
      colour_gain = colour_norm();
      noise_index = 0;
      answer_index = 0;
      answer_sign = 1.0;
    endfunction

    // Gain that gives the two-pole filter unit power, from its impulse response
    function real colour_norm();
      real y1;
      real y2;
      real value;
      real energy;
      y1 = 0.0;
      y2 = 0.0;
      energy = 0.0;
      for (int n = 0; n < 400; n++) begin
        value = ((n == 0) ? 1.0 : 0.0) - ColourA1 * y1 - ColourA2 * y2;
        y2 = y1;
        y1 = value;
        energy += value * value;
      end
      return 1.0 / $sqrt(energy);
    endfunction

    // Background sample with unit power
    function real background();
      real value;
      case (channel_cfg.noise_kind)
        NoiseColoured: begin
          value = noise_rng.gauss() - ColourA1 * colour_state[0] - ColourA2 * colour_state[1];
          colour_state[1] = colour_state[0];
          colour_state[0] = value;
          return colour_gain * value;
        end
        NoiseTone: begin
          value = $sqrt(2.0) * $sin(2.0 * Pi * NoiseToneHz * real'(noise_index) / fs);
          noise_index++;
          return value + (10.0 ** (-NoiseToneFloorDb / 20.0)) * noise_rng.gauss();
        end
        default: return noise_rng.gauss();
      endcase
    endfunction

    // White noise in spurts, with pauses long enough for the background to be seen
    function real spurt_sample();
      if (far_left <= 0) begin
        far_on = !far_on;
        far_left = $rtoi((far_on ? spurt_rng.range(spurt_min_s, spurt_max_s)
                                 : spurt_rng.range(pause_min_s, pause_max_s)) * fs);
      end
      far_left--;
      return far_on ? far_rms * far_rng.gauss() : 0.0;
    endfunction

    // Answer tone at the far-end level, reversing its phase every 450 ms
    function real answer_sample();
      real value;
      if (answer_index > 0 && answer_index % $rtoi(ReversalS * fs) == 0) answer_sign = -answer_sign;
      value = answer_sign * far_rms * $sqrt(2.0) *
          $sin(2.0 * Pi * AnswerHz * real'(answer_index) / fs);
      answer_index++;
      return value;
    endfunction

    // Sine on one path at a level in dBFS, with a 180-degree reversal every reversal_ms
    // (0 for none), for duration_ms (0 for no end). On Rin it replaces the far end, on Sin
    // it adds to the echo.
    function void start_tone(int path, real hz, real dbfs, real reversal_ms, real duration_ms);
      tone_path = path;
      tone_hz = hz;
      tone_amplitude = FullScale * (10.0 ** (dbfs / 20.0));
      tone_phase = 0.0;
      tone_reversal_ms = reversal_ms;
      tone_index = 0;
      tone_length = (duration_ms > 0.0) ? longint'($rtoi(duration_ms * fs / 1000.0 + 0.5)) : -1;
      tone_reversals = 0;
    endfunction

    function void stop_tone();
      tone_path = ToneOff;
    endfunction

    function real tone_next();
      longint period;
      real value;
      if (tone_length >= 0 && tone_index >= tone_length) begin
        tone_path = ToneOff;
        return 0.0;
      end
      if (tone_reversal_ms > 0.0 && tone_index > 0) begin
        period = longint'($rtoi(tone_reversal_ms * fs / 1000.0 + 0.5));
        if (tone_index % period == 0) begin
          tone_phase += Pi;
          tone_reversals++;
        end
      end
      value = tone_amplitude * $sin(2.0 * Pi * tone_hz * real'(tone_index) / fs + tone_phase);
      tone_index++;
      return value;
    endfunction

    // Sparse path: pure delay, then a decaying tail of random sign. The
    // delay is cut where the tail would not fit in the canceller's tail.
    function void draw_path(int unsigned path_seed, real delay_ms);
      mh_plant_rng rng;
      int length;
      real decay;
      real energy;
      real scale;
      rng = new(path_seed, 5);
      length = $rtoi(rng.range(2.0, 6.0) * fs / 1000.0);
      if (length > tail_taps / 2) length = tail_taps / 2;
      if (length < 1) length = 1;
      delay_samples = $rtoi(delay_ms * fs / 1000.0 + 0.5);
      if (delay_samples + length > tail_taps) delay_samples = tail_taps - length;
      if (delay_samples < 0) delay_samples = 0;
      decay = rng.range(0.5, 1.5) * fs / 1000.0;

      path.delete();
      energy = 0.0;
      for (int k = 0; k < length; k++) begin
        real tap;
        tap = $exp(-real'(k) / decay) * rng.range(0.3, 1.0);
        if (rng.uniform() < 0.5) tap = -tap;
        path.push_back(tap);
        energy += tap * tap;
      end

      // Scale to the echo return loss
      scale = $sqrt((10.0 ** (-channel_cfg.erl_db / 10.0)) / energy);
      foreach (path[k]) path[k] *= scale;
    endfunction

    // Limit the path to a shorter canceller, for runs at a small MAX_TAPS
    function void set_tail_taps(int taps);
      tail_taps = taps;
      draw_path(channel_seed, channel_cfg.delay_ms);
    endfunction

    // New path with the same ERL and a delay drawn up to the configured one
    function void jump_path(int unsigned seed);
      mh_plant_rng rng;
      rng = new(seed, 6);
      draw_path(seed, rng.range(0.0, channel_cfg.delay_ms));
    endfunction

    // Scale the present path, for a jump in gain or sign
    function void scale_path(real gain);
      foreach (path[k]) path[k] *= gain;
    endfunction

    // Single tap of the given gain after a pure delay
    function void set_single_tap(real delay_ms, real gain);
      delay_samples = $rtoi(delay_ms * fs / 1000.0 + 0.5);
      if (delay_samples > tail_taps - 1) delay_samples = tail_taps - 1;
      path.delete();
      path.push_back(gain);
    endfunction

    function void set_far_kind(int kind);
      channel_cfg.far_kind = kind;
      pulse_phase = 0;
      answer_index = 0;
      answer_sign = 1.0;
    endfunction

    // A clipped talker is rebuilt 10 dB above full scale and starts talking at once
    function void set_near_kind(int kind);
      channel_cfg.near_kind = kind;
      if (kind == NearClipped) begin
        near_talker = new(channel_seed, 4, fs, dbfs_to_rms(10.0));
        near_talker.start_now();
      end
    endfunction

    // The argument name near is a C++ word, which Verilator mangles safely
    /* verilator lint_off SYMRSVDWORD */
    function void next(output shortint rin, output shortint sin, output real echo,
                       output real noise, output real near);
      /* verilator lint_on SYMRSVDWORD */
      real far_sample;
      int  base;

      case (channel_cfg.far_kind)
        FarWhite: far_sample = far_rms * far_rng.gauss();
        FarSpeech: far_sample = far_talker.next();
        FarSilence: far_sample = 0.0;
        FarSpurts: far_sample = spurt_sample();
        FarAnswer: far_sample = answer_sample();
        FarPulse: begin
          far_sample = (pulse_phase == 0) ? pulse_height : 0.0;
          far_sample += pulse_noise_rms * far_rng.gauss();
          pulse_phase = (pulse_phase + 1 >= pitch_samples) ? 0 : pulse_phase + 1;
        end
        default: far_sample = 0.0;
      endcase
      if (tone_path == ToneRin) far_sample = tone_next();
      rin = sat16_round(far_sample);
      history[position] = int'(rin);

      // Hybrid echo of the sent samples
      echo = 0.0;
      base = position - delay_samples;
      foreach (path[k]) echo += path[k] * real'(history[(base-k)&HistoryMask]);
      position = (position + 1) & HistoryMask;

      case (channel_cfg.near_kind)
        NearNone: near = 0.0;
        NearSpeech: near = near_talker.next();
        NearClipped: begin
          near = near_talker.next();
          if (near > 32767.0) near = 32767.0;
          if (near < -32768.0) near = -32768.0;
        end
        default: near = 0.0;
      endcase

      if (tone_path == ToneSin) near += tone_next();
      noise = noise_rms * noise_rng.gauss();
      noise = noise_rms * background();
      sin   = sat16_round(echo + near + noise);
    endfunction
  endclass

  // Kinds of stretch in a scene
  localparam int SpanFar = 0;
  localparam int SpanBackground = 1;
  localparam int SpanSpeech = 2;
  localparam int SpanSyllables = 3;
  localparam longint Forever = 64'h7FFF_FFFF_FFFF_FFFF;

  // Stretch of a scene, from sample first up to but not including sample last. Syllables peak at
  // rms and dip depth_db below it at rate_hz, starting and ending in a dip.
  typedef struct {
    int kind;
    longint first;
    longint last;
    real rms;
    real depth_db;
    real rate_hz;
  } mh_plant_span_t;

  // Channel input scripted as stretches of far-end white noise, white background and white
  // near-end speech. Sin holds exact zeros outside the echo where no background is placed. Times
  // count the channel's own samples from its first one.
  class mh_plant_scene;
    localparam real SineDbm0 = 3.14;
    localparam real FarDbm0 = -15.0;
    localparam real BackgroundDbm0 = -45.0;
    localparam real ErlDb = 6.0;
    localparam real DelayMs = 10.0;

    // A level is judged on at least half of its window's samples. Half a narrowband spurt
    // (800 samples) measures the power of Gaussian noise to about 0.2 dB.
    localparam real MinShare = 0.5;

    mh_plant_channel plant;
    mh_plant_rng speech_rng;
    real fs;
    longint index;
    longint length;
    mh_plant_span_t spans[$];

    // Background and comfort noise alone, per measuring window
    mh_plant_span_t windows[$];
    longint least[$];
    real noise_power[$];
    longint noise_count[$];
    real replaced_power[$];
    real comfort_power[$];
    longint comfort_count[$];

    function new(int unsigned seed, bit wideband, int max_taps);
      mh_plant_cfg_t cfg;
      cfg.far_kind = FarSilence;
      cfg.far_dbfs = FarDbm0 - SineDbm0;
      cfg.erl_db = ErlDb;
      cfg.delay_ms = DelayMs;
      cfg.wideband = wideband;
      cfg.noise_db = FarDbm0 - BackgroundDbm0;
      cfg.near_kind = NearNone;
      cfg.near_dbfs = -100.0;
      cfg.noise_kind = NoiseWhite;
      plant = new(seed, cfg);
      if (max_taps < 1024) plant.set_tail_taps(wideband ? max_taps : max_taps / 2);
      fs = plant.fs;
      speech_rng = new(seed, 8);
      index = 0;
      length = 0;
    endfunction

    function longint at(real seconds);
      return longint'($rtoi(seconds * fs + 0.5));
    endfunction

    function real rms_of(real dbm0);
      return dbfs_to_rms(dbm0 - SineDbm0);
    endfunction

    function void add_span(int kind, longint first, longint last, real dbm0);
      mh_plant_span_t span;
      span.kind  = kind;
      span.first = first;
      span.last  = last;
      span.rms   = rms_of(dbm0);
      span.depth_db = 0.0;
      span.rate_hz  = 0.0;
      spans.push_back(span);
    endfunction

    function void add_far(longint first, longint last, real dbm0 = FarDbm0);
      add_span(SpanFar, first, last, dbm0);
    endfunction

    function void add_background(longint first, longint last, real dbm0 = BackgroundDbm0);
      add_span(SpanBackground, first, last, dbm0);
    endfunction

    function void add_speech(longint first, longint last, real dbm0);
      add_span(SpanSpeech, first, last, dbm0);
    endfunction

    // Speech whose level in dB follows a raised cosine between peak_dbm0 and depth_db below it
    function void add_syllables(longint first, longint last, real peak_dbm0, real depth_db,
                                real rate_hz);
      mh_plant_span_t span;
      span.kind     = SpanSyllables;
      span.first    = first;
      span.last     = last;
      span.rms      = rms_of(peak_dbm0);
      span.depth_db = depth_db;
      span.rate_hz  = rate_hz;
      spans.push_back(span);
    endfunction

    // Level of a syllable span at sample n
    function real syllable_rms(mh_plant_span_t span, longint n);
      real dip_db;
      dip_db = 0.5 * span.depth_db *
          (1.0 + $cos(2.0 * Pi * span.rate_hz * real'(n - span.first) / fs));
      return span.rms * (10.0 ** (-dip_db / 20.0));
    endfunction

    // Far-end talk that is measured, by default on at least half of its samples
    function void add_turn(longint first, longint last, longint least_comfort = -1);
      mh_plant_span_t window;
      add_far(first, last);
      window.kind  = SpanFar;
      window.first = first;
      window.last  = last;
      window.rms   = 0.0;
      windows.push_back(window);
      if (least_comfort < 0) least_comfort = longint'($rtoi(MinShare * real'(last - first)));
      least.push_back(least_comfort);
      noise_power.push_back(0.0);
      noise_count.push_back(0);
      replaced_power.push_back(0.0);
      comfort_power.push_back(0.0);
      comfort_count.push_back(0);
    endfunction

    function void end_at(longint last);
      length = last;
    endfunction

    function longint samples();
      return length;
    endfunction

    function void next(output shortint rin, output shortint sin, output real echo,
                       output real noise);
      real far_rms;
      real background_rms;
      real speech_rms;
      real near_end;

      // Find the levels of sample index
      far_rms = 0.0;
      background_rms = 0.0;
      speech_rms = 0.0;
      foreach (spans[i]) begin
        if (index >= spans[i].first && index < spans[i].last) begin
          case (spans[i].kind)
            SpanFar: far_rms = spans[i].rms;
            SpanBackground: background_rms = spans[i].rms;
            SpanSyllables: speech_rms = syllable_rms(spans[i], index);
            default: speech_rms = spans[i].rms;
          endcase
        end
      end

      plant.channel_cfg.far_kind = (far_rms > 0.0) ? FarWhite : FarSilence;
      if (far_rms > 0.0) plant.far_rms = far_rms;
      plant.noise_rms = background_rms;
      plant.next(rin, sin, echo, noise, near_end);

      // Add the near-end speech
      if (speech_rms > 0.0) sin = sat16_round(echo + noise + speech_rms * speech_rng.gauss());
      index++;
    endfunction

    // Window that holds sample n, or -1
    function int window_of(longint n);
      foreach (windows[k]) if (n >= windows[k].first && n < windows[k].last) return k;
      return -1;
    endfunction

    // Take Sout of sample n, which is comfort noise alone when comfort is set
    function void measure(longint n, real noise, shortint sout, bit comfort);
      int k;
      k = window_of(n);
      if (k < 0) return;
      noise_power[k] += noise * noise;
      noise_count[k]++;
      if (!comfort) return;
      replaced_power[k] += noise * noise;
      comfort_power[k] += real'(sout) * real'(sout);
      comfort_count[k]++;
    endfunction

    function real dbm0(real power);
      if (power <= 0.0) return -999.0;
      return 10.0 * $log10(power / (FullScale * FullScale / 2.0)) + SineDbm0;
    endfunction

    function longint window_samples(int first, int last);
      longint total;
      total = 0;
      for (int k = first; k <= last; k++) total += windows[k].last - windows[k].first;
      return total;
    endfunction

    function longint measured_samples(int first, int last);
      longint total;
      total = 0;
      for (int k = first; k <= last; k++) total += noise_count[k];
      return total;
    endfunction

    function longint comfort_samples(int first, int last);
      longint total;
      total = 0;
      for (int k = first; k <= last; k++) total += comfort_count[k];
      return total;
    endfunction

    function longint least_samples(int first, int last);
      longint total;
      total = 0;
      for (int k = first; k <= last; k++) total += least[k];
      return total;
    endfunction

    // Background over every sample of the windows
    function real background_dbm0(int first, int last);
      real power;
      power = 0.0;
      for (int k = first; k <= last; k++) power += noise_power[k];
      if (measured_samples(first, last) == 0) return -999.0;
      return dbm0(power / real'(measured_samples(first, last)));
    endfunction

    // Background that the comfort noise is judged against
    virtual function real reference_dbm0(int first, int last);
      real power;
      power = 0.0;
      for (int k = first; k <= last; k++) power += replaced_power[k];
      if (comfort_samples(first, last) == 0) return -999.0;
      return dbm0(power / real'(comfort_samples(first, last)));
    endfunction

    function real comfort_dbm0(int first, int last);
      real power;
      power = 0.0;
      for (int k = first; k <= last; k++) power += comfort_power[k];
      if (comfort_samples(first, last) == 0) return -999.0;
      return dbm0(power / real'(comfort_samples(first, last)));
    endfunction

    function real difference_db(int first, int last);
      return comfort_dbm0(first, last) - reference_dbm0(first, last);
    endfunction
  endclass

  // Far-end spurts over digital silence, then near-end noise over a new background, then
  // spurts over the background
  class mh_plant_speech_script extends mh_plant_scene;
    localparam real DefaultBackgroundDbm0 = -45.0;
    localparam real DefaultSpeechDbm0 = -20.0;
    localparam real BackgroundFromS = 1.0;
    localparam real SpeechToS = 1.4;
    localparam real TalkFromS = 1.6;
    localparam real SpurtS = 0.2;
    localparam real CycleS = 0.5;
    localparam int Spurts = 3;

    function new(int unsigned seed, bit wideband, int max_taps,
                 real speech_dbm0 = DefaultSpeechDbm0, int spurts = Spurts,
                 real background_dbm0 = DefaultBackgroundDbm0);
      longint start;
      super.new(seed, wideband, max_taps);
      add_far(0, at(SpurtS));
      add_far(at(CycleS), at(CycleS) + at(SpurtS));
      add_background(at(BackgroundFromS), Forever, background_dbm0);
      add_speech(at(BackgroundFromS), at(SpeechToS), speech_dbm0);
      for (int k = 0; k < spurts; k++) begin
        start = at(TalkFromS + k * CycleS);
        add_turn(start, start + at(SpurtS));
      end
      end_at(at(TalkFromS + spurts * CycleS));
    endfunction

    // Judge against the background over the whole spurt
    virtual function real reference_dbm0(int first, int last);
      return background_dbm0(first, last);
    endfunction
  endclass

  // Background at -45 dBm0 with far-end spurts in the first second, near-end speech at
  // -20 dBm0 from 1.0 s, and a far-end turn 0.15 s after the speech. The speech lasts 1.0 s or
  // comes in four bursts of 0.6 s with pauses of 0.1 s.
  class mh_plant_turn_script extends mh_plant_scene;
    localparam real SpeechDbm0 = -20.0;
    localparam real SpeechFromS = 1.0;
    localparam real SpeechS = 1.0;
    localparam int Bursts = 4;
    localparam real BurstS = 0.6;
    localparam real BurstPauseS = 0.1;
    localparam real TurnAfterS = 0.15;
    localparam real SpurtS = 0.2;
    localparam real CycleS = 0.5;

    function new(int unsigned seed, bit wideband, int max_taps, bit bursts, real turn_s);
      real from;
      longint turn_from;
      super.new(seed, wideband, max_taps);
      add_background(0, Forever);
      add_far(0, at(SpurtS));
      add_far(at(CycleS), at(CycleS + SpurtS));

      // Place the speech and the turn after it
      if (bursts) begin
        for (int k = 0; k < Bursts; k++) begin
          from = SpeechFromS + k * (BurstS + BurstPauseS);
          add_speech(at(from), at(from + BurstS), SpeechDbm0);
        end
        from = SpeechFromS + Bursts * BurstS + (Bursts - 1) * BurstPauseS;
      end else begin
        add_speech(at(SpeechFromS), at(SpeechFromS + SpeechS), SpeechDbm0);
        from = SpeechFromS + SpeechS;
      end
      turn_from = at(from + TurnAfterS);
      add_turn(turn_from, turn_from + at(turn_s));
      end_at(turn_from + at(turn_s));
    endfunction
  endclass

  // Near-end speech at -39 dBm0 for 0.4 s over a background at -45 dBm0, placed where the seed
  // or the settling samples take it, then far-end spurts of 0.2 s in every 0.5 s from 0.2 s
  // after the speech
  class mh_plant_soft_seed_script extends mh_plant_scene;
    localparam real SpeechDbm0 = -39.0;
    localparam real SpeechS = 0.4;
    localparam real QuietS = 1.0;
    localparam real TalkAfterS = 0.2;
    localparam real SpurtS = 0.2;
    localparam real CycleS = 0.5;
    localparam int Spurts = 3;
    localparam int SettleQuiet = 800;

    // Without far-end talk before it the canceller converges during the first spurt, so fewer of
    // its samples carry comfort noise alone. 160 samples measure the power of Gaussian noise to
    // about 0.5 dB.
    localparam int UntrainedLeast = 160;

    // Where the speech falls
    localparam int AfterSilence = 0;
    localparam int AtStart = 1;
    localparam int InSettling = 2;
    localparam int Settled = 3;

    longint speech_from;

    function new(int unsigned seed, bit wideband, int max_taps, int place);
      longint talk_from;
      super.new(seed, wideband, max_taps);
      case (place)
        AfterSilence, Settled: begin
          add_far(0, at(SpurtS));
          add_far(at(CycleS), at(CycleS + SpurtS));
          add_background((place == Settled) ? 0 : at(QuietS), Forever);
          speech_from = at(QuietS);
        end
        AtStart: begin
          add_background(0, Forever);
          speech_from = 0;
        end
        default: begin
          // The seed starts on the first far-quiet sample, the one that fills the tail
          add_background(0, Forever);
          speech_from = plant.tail_taps + SettleQuiet;
        end
      endcase
      add_speech(speech_from, speech_from + at(SpeechS), SpeechDbm0);

      // Measure the spurts after the speech
      talk_from = speech_from + at(SpeechS) + at(TalkAfterS);
      for (int k = 0; k < Spurts; k++) begin
        add_turn(talk_from + at(k * CycleS), talk_from + at(k * CycleS) + at(SpurtS),
                 (k == 0 && (place == AtStart || place == InSettling)) ? UntrainedLeast : -1);
      end
      end_at(talk_from + at((Spurts - 1) * CycleS) + at(SpurtS));
    endfunction
  endclass

  // Background at -45 dBm0 with far-end spurts in the first second, then 1.0 s of near-end
  // syllables that peak at -30 dBm0 four times a second and dip 15 dB between peaks, and a far-end
  // turn after a gap. The syllables start 2.5 s after the first second, past the trial samples of
  // both modes, or at 1.0 s, within them.
  class mh_plant_syllable_script extends mh_plant_scene;
    localparam real PeakDbm0 = -30.0;
    localparam real DepthDb = 15.0;
    localparam real RateHz = 4.0;
    localparam real SpeechS = 1.0;
    localparam real QuietS = 1.0;
    localparam real SettledS = 2.5;
    localparam real SpurtS = 0.2;
    localparam real CycleS = 0.5;

    function new(int unsigned seed, bit wideband, int max_taps, bit in_trial, real gap_s,
                 real turn_s);
      longint speech_from;
      longint turn_from;
      super.new(seed, wideband, max_taps);
      add_background(0, Forever);
      add_far(0, at(SpurtS));
      add_far(at(CycleS), at(CycleS + SpurtS));

      // Place the syllables and the turn after them
      speech_from = in_trial ? at(QuietS) : at(QuietS + SettledS);
      add_syllables(speech_from, speech_from + at(SpeechS), PeakDbm0, DepthDb, RateHz);
      turn_from = speech_from + at(SpeechS) + at(gap_s);
      add_turn(turn_from, turn_from + at(turn_s));
      end_at(turn_from + at(turn_s));
    endfunction
  endclass

  // Background at -45 dBm0 with far-end spurts in the first second, near-end speech at -20 dBm0
  // from 1.0 to 6.0 s, and a far-end turn after a gap. The speech is continuous or comes in bursts
  // of 0.5 s with pauses of 30 ms, the last burst cut at 6.0 s.
  class mh_plant_long_speech_script extends mh_plant_scene;
    localparam real SpeechDbm0 = -20.0;
    localparam real SpeechFromS = 1.0;
    localparam real SpeechToS = 6.0;
    localparam real BurstS = 0.5;
    localparam real BurstPauseS = 0.03;
    localparam real SpurtS = 0.2;
    localparam real CycleS = 0.5;

    function new(int unsigned seed, bit wideband, int max_taps, bit bursts, real gap_s,
                 real turn_s);
      longint from;
      longint speech_to;
      longint turn_from;
      super.new(seed, wideband, max_taps);
      add_background(0, Forever);
      add_far(0, at(SpurtS));
      add_far(at(CycleS), at(CycleS + SpurtS));

      // Place the speech and the turn after it
      speech_to = at(SpeechToS);
      if (bursts) begin
        from = at(SpeechFromS);
        while (from < speech_to) begin
          add_speech(from, (from + at(BurstS) < speech_to) ? from + at(BurstS) : speech_to,
                     SpeechDbm0);
          from += at(BurstS) + at(BurstPauseS);
        end
      end else begin
        add_speech(at(SpeechFromS), speech_to, SpeechDbm0);
      end
      turn_from = speech_to + at(gap_s);
      add_turn(turn_from, turn_from + at(turn_s));
      end_at(turn_from + at(turn_s));
    endfunction
  endclass

  // Background at -65 dBm0 with far-end spurts in the first 1.5 s, then a rise of the background
  // that stays, and far-end turns 3.0 s and 6.0 s after the rise
  class mh_plant_rise_script extends mh_plant_scene;
    localparam real LowDbm0 = -65.0;
    localparam real RiseS = 1.5;
    localparam int Spurts = 3;
    localparam real SpurtS = 0.2;
    localparam real CycleS = 0.5;
    localparam real FirstTurnS = 4.5;
    localparam real SecondTurnS = 7.5;

    function new(int unsigned seed, bit wideband, int max_taps, real rise_db, real turn_s);
      super.new(seed, wideband, max_taps);
      add_background(0, at(RiseS), LowDbm0);
      add_background(at(RiseS), Forever, LowDbm0 + rise_db);
      for (int k = 0; k < Spurts; k++) add_far(at(k * CycleS), at(k * CycleS + SpurtS));

      // Measure both turns on the new background
      add_turn(at(FirstTurnS), at(FirstTurnS) + at(turn_s));
      add_turn(at(SecondTurnS), at(SecondTurnS) + at(turn_s));
      end_at(at(SecondTurnS) + at(turn_s));
    endfunction
  endclass

  // Background at -45 dBm0 with far-end spurts in the first second, then near-end turns of
  // about 1 to 3 s and far-end turns of 1 to 2 s in turn. A near-end turn is bursts of 0.15 to
  // 0.8 s, each 15 to 35 dB above the background, with pauses of 20 to 200 ms, and each far-end
  // turn starts 0.1 to 0.4 s after the last burst before it.
  class mh_plant_conversation_script extends mh_plant_scene;
    localparam real SpurtS = 0.2;
    localparam real CycleS = 0.5;
    localparam real QuietS = 1.0;
    localparam real BurstMinS = 0.15;

    mh_plant_rng turn_rng;

    function new(int unsigned seed, bit wideband, int max_taps, int turns);
      real now;
      real turn_end;
      real burst_end;
      real far_end;
      super.new(seed, wideband, max_taps);
      turn_rng = new(seed, 9);
      add_background(0, Forever);
      add_far(0, at(SpurtS));
      add_far(at(CycleS), at(CycleS + SpurtS));

      now = QuietS;
      for (int t = 0; t < turns; t++) begin
        // Near-end turn, its last burst cut near the drawn length but never below 0.15 s
        turn_end  = now + turn_rng.range(1.0, 3.0);
        burst_end = now;
        while (now < turn_end) begin
          burst_end = now + turn_rng.range(BurstMinS, 0.8);
          if (burst_end > turn_end) begin
            burst_end = (turn_end - now < BurstMinS) ? now + BurstMinS : turn_end;
          end
          add_speech(at(now), at(burst_end), BackgroundDbm0 + turn_rng.range(15.0, 35.0));
          now = burst_end + turn_rng.range(0.02, 0.2);
        end

        // Far-end turn after a gap
        now = burst_end + turn_rng.range(0.1, 0.4);
        far_end = now + turn_rng.range(1.0, 2.0);
        add_turn(at(now), at(far_end));
        now = far_end;
      end
      end_at(at(now));
    endfunction
  endclass

endpackage
