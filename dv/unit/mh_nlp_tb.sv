// Nonlinear processor unit testbench

`include "mh_defs.vh"

module mh_nlp_tb #(
    parameter integer NUM_CHANNELS = 4,
    parameter integer MAX_TAPS = 16
);

  import mh_ref_pkg::*;
  import mh_ref_nlp_pkg::*;

  localparam integer MaxErrors = 20;
  localparam longint SoutBudget = 180;
  localparam longint RecordBudget = 200;
  localparam longint RefitBudget = 1000;
  localparam longint RefitBound = 254;
  localparam longint StepGap = 16;
  localparam longint FarBudget = 16;
  localparam longint ResultBudget = 120;
  localparam integer RecipLatency = 12;

  // Port timing of a record and a refit, in cycles from rec_taken
  localparam longint SoutFirst = 43;
  localparam longint FarToSout = 27;
  localparam longint ResultToSout = 10;
  localparam longint BusyAfterSout = 11;
  localparam longint IdleAfterSout = 12;
  localparam longint RefitRequest = 10;
  localparam longint RefitSixOrders = 238;
  localparam longint StoreCycles = 4;

  // Talk states of a channel
  localparam integer TalkQuiet = 0;
  localparam integer TalkFar = 1;
  localparam integer TalkDouble = 2;

  // Background kinds
  localparam integer BackColoured = 0;
  localparam integer BackTone = 1;
  localparam integer BackSilent = 2;
  localparam integer BackWhite = 3;

  // Reciprocal port policies
  localparam integer ReadyStep = 0;
  localparam integer ReadyRandom = 1;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // Unit buses, named as in the top level
  reg  [31:0] chan_restart;
  reg         frame_accept;
  wire        rec_taken;
  reg  [ 4:0] rec_channel;
  reg         rec_subframe;
  reg         rec_wideband;
  reg  [15:0] rec_sin;
  reg  [15:0] rec_e;
  reg         rec_missing;
  reg         rec_disable;
  wire        norm_far_valid;
  wire        norm_far_active;
  wire        dtd_stat_valid;
  wire [ 4:0] dtd_stat_channel;
  wire [31:0] dtd_stat_erle;
  wire [31:0] dtd_freeze;
  wire        tone_done;
  wire [31:0] tone_nlp_off;
  reg  [31:0] cfg_nlp_enable;
  reg  [31:0] cfg_nlp_gate;
  reg  [31:0] cfg_nlp_ramp;
  reg  [31:0] cfg_nlp_background;
  reg  [31:0] cfg_nlp_cng;
  reg         lp_recip_ready;
  reg         lp_recip_valid;
  reg  [15:0] lp_recip_mant;
  reg  [ 5:0] lp_recip_exp;
  wire        nlp_idle;
  wire        nlp_busy;
  wire        lp_recip_req;
  wire [47:0] lp_recip_in;
  wire        sout_wr_valid;
  wire [ 4:0] sout_wr_channel;
  wire        sout_wr_subframe;
  wire [15:0] sout_wr_data;
  wire        nlp_stat_valid;
  wire [ 4:0] nlp_stat_channel;
  wire [ 1:0] nlp_stat_state;

  // The record is offered as mh_filt would, and taken when the tail is ready
  reg         rec_offer;
  reg         others_ready;
  assign rec_taken = rec_offer && others_ready && nlp_idle;

  mh_nlp #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS)
  ) u_nlp (
      .clk(clk),
      .rst_n(rst_n),
      .chan_restart(chan_restart),
      .frame_accept(frame_accept),
      .rec_taken(rec_taken),
      .rec_channel(rec_channel),
      .rec_subframe(rec_subframe),
      .rec_wideband(rec_wideband),
      .rec_sin(rec_sin),
      .rec_e(rec_e),
      .rec_missing(rec_missing),
      .rec_disable(rec_disable),
      .norm_far_valid(norm_far_valid),
      .norm_far_active(norm_far_active),
      .dtd_stat_valid(dtd_stat_valid),
      .dtd_stat_channel(dtd_stat_channel),
      .dtd_stat_erle(dtd_stat_erle),
      .dtd_freeze(dtd_freeze),
      .tone_done(tone_done),
      .tone_nlp_off(tone_nlp_off),
      .cfg_nlp_enable(cfg_nlp_enable),
      .cfg_nlp_gate(cfg_nlp_gate),
      .cfg_nlp_ramp(cfg_nlp_ramp),
      .cfg_nlp_background(cfg_nlp_background),
      .cfg_nlp_cng(cfg_nlp_cng),
      .lp_recip_ready(lp_recip_ready),
      .lp_recip_valid(lp_recip_valid),
      .lp_recip_mant(lp_recip_mant),
      .lp_recip_exp(lp_recip_exp),
      .nlp_idle(nlp_idle),
      .nlp_busy(nlp_busy),
      .lp_recip_req(lp_recip_req),
      .lp_recip_in(lp_recip_in),
      .sout_wr_valid(sout_wr_valid),
      .sout_wr_channel(sout_wr_channel),
      .sout_wr_subframe(sout_wr_subframe),
      .sout_wr_data(sout_wr_data),
      .nlp_stat_valid(nlp_stat_valid),
      .nlp_stat_channel(nlp_stat_channel),
      .nlp_stat_state(nlp_stat_state)
  );

  longint cycle = 0;
  longint seed;
  string test_name;
  int error_count = 0;
  string first_error = "";

  function automatic void fail(string message);
    error_count++;
    if (first_error == "") first_error = message;
    if (error_count <= MaxErrors) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Random sources, one per process so that their order never matters

  int unsigned plan_state;
  int unsigned agent_state;
  int unsigned take_state;

  function automatic int unsigned xorshift(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned draw();
    return xorshift(plan_state);
  endfunction

  function automatic int draw_range(int low, int high);
    return low + int'(draw() % (high - low + 1));
  endfunction

  function automatic bit chance(int permille);
    return (draw() % 1000) < permille;
  endfunction

  function automatic int agent_range(int low, int high);
    return low + int'(xorshift(agent_state) % (high - low + 1));
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'(draw() % 1000000) + 1.0) / 1000001.0;
    u2 = real'(draw() % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Reference channels and what the processor has been told

  mh_ref_nlp model[NUM_CHANNELS];
  mh_ref_recip_port reciprocal;
  mh_ref_nlp_cfg_t active_cfg[NUM_CHANNELS];
  longint accepted;
  int frame_base;
  int refit_fd;

  typedef struct {
    int channel;
    bit subframe;
    bit wideband;
    mh_ref_nlp_in_t in;
  } plan_t;

  typedef struct {
    int channel;
    bit subframe;
    mh_ref_nlp_out_t out;
    longint taken;
    longint inputs_done;
  } expect_t;

  // Record in flight
  bit in_flight;
  plan_t flight;

  // Results of the other tail units. Each comes as a registered pulse, or in the cycle of
  // rec_taken when its at_take bit is set. dtd_freeze and tone_nlp_off carry random bits except
  // for the record's own bit in the cycle of its pulse, because the processor may read them in
  // that cycle only.
  reg         far_valid_reg;
  reg         far_active_reg;
  reg         dtd_valid_reg;
  reg  [ 4:0] dtd_channel_reg;
  reg  [31:0] dtd_erle_reg;
  reg  [31:0] freeze_reg;
  reg         tone_valid_reg;
  reg  [31:0] nlp_off_reg;
  bit         at_take_far;
  bit         at_take_dtd;
  bit         at_take_tone;
  wire        far_at_take = rec_taken && at_take_far;
  wire        dtd_at_take = rec_taken && at_take_dtd;
  wire        tone_at_take = rec_taken && at_take_tone;
  wire [31:0] own_bit = 32'h1 << flight.channel;

  assign norm_far_valid = far_valid_reg || far_at_take;
  assign norm_far_active = far_at_take ? flight.in.far : far_active_reg;
  assign dtd_stat_valid = dtd_valid_reg || dtd_at_take;
  assign dtd_stat_channel = dtd_at_take ? 5'(flight.channel) : dtd_channel_reg;
  assign dtd_stat_erle = dtd_at_take ? {16'(flight.in.erl), 16'(flight.in.erle)} : dtd_erle_reg;
  assign dtd_freeze = dtd_at_take ? ((freeze_reg & ~own_bit) | (flight.in.dt ? own_bit : 32'h0))
      : freeze_reg;
  assign tone_done = tone_valid_reg || tone_at_take;
  assign tone_nlp_off = tone_at_take ? ((nlp_off_reg & ~own_bit) | (flight.in.off ? own_bit : 32'h0))
      : nlp_off_reg;

  longint taken_cycle;
  longint far_due;
  longint dtd_due;
  longint tone_due;
  bit far_sent;
  bit dtd_sent;
  bit tone_sent;
  expect_t expected[$];
  bit idle_checked;

  // Port timing: the first result pulses of the open record, its Sout, the refit that it
  // started and a fit store after a strobe
  bit timing_open;
  longint far_cycle;
  longint dtd_cycle;
  longint tone_cycle;
  longint sout_cycle;
  bit timed_refit;
  bit refit_exact;
  longint refit_from;
  longint refit_end;
  longint store_first;
  longint timing_checked = 0;
  longint exact_refits = 0;
  longint stores_checked = 0;
  longint restarts_in_store = 0;
  longint qualify_at_min = 0;
  longint qualify_below_min = 0;
  longint zero_step_moves[3];
  longint results_at_take[3];
  longint at_threshold = 0;
  longint below_threshold = 0;
  longint sum_beyond_16_bits = 0;

  // Refit tracking
  longint close_cycle;
  bit refit_watch;
  longint refit_limit;
  longint last_taken;

  // Reciprocal pipeline
  longint result_budget;
  int ready_policy;
  int ready_low;
  longint step_use[$];
  longint recip_due[$];
  bit [15:0] recip_mant[$];
  bit [5:0] recip_exp[$];

  // Coverage and statistics
  longint records_checked = 0;
  longint records_missing = 0;
  longint records_disabled = 0;
  longint records_gated = 0;
  longint records_full_noise = 0;
  longint records_ramping = 0;
  longint records_fading = 0;
  longint records_qualified = 0;
  longint records_noise_heard = 0;
  longint records_off = 0;
  longint close_same_frame = 0;
  longint recip_requests = 0;
  longint recip_stalled = 0;
  longint restarts = 0;
  longint resets = 0;
  longint frames = 0;
  longint longest_sout = 0;
  longint longest_refit = 0;
  longint longest_step_refit = 0;
  longint refits_alone = 0;
  bit closed_last;
  longint busy_cycles = 0;
  longint refit_outcomes[4];
  longint installs = 0;
  longint refit_folds = 0;
  longint refit_starts = 0;
  longint refit_average_only = 0;
  longint shaped_restarts = 0;

  function automatic bit inputs_complete();
    return far_sent && dtd_sent && tone_sent;
  endfunction

  function automatic void scramble_record_fields();
    rec_channel <= 5'(xorshift(agent_state));
    rec_subframe <= 1'(xorshift(agent_state));
    rec_wideband <= 1'(xorshift(agent_state));
    rec_sin <= 16'(xorshift(agent_state));
    rec_e <= 16'(xorshift(agent_state));
    rec_missing <= 1'(xorshift(agent_state));
    rec_disable <= 1'(xorshift(agent_state));
  endfunction

  function automatic void agent_reset();
    in_flight = 1'b0;
    far_sent = 1'b1;
    dtd_sent = 1'b1;
    tone_sent = 1'b1;
    expected.delete();
    recip_due.delete();
    recip_mant.delete();
    recip_exp.delete();
    refit_watch = 1'b0;
    last_taken = -1;
    ready_low = 0;
    step_use.delete();
    closed_last = 1'b0;
    timing_open = 1'b0;
    timed_refit = 1'b0;
    store_first = -1;
  endfunction

  // Sout comes at max(43, f + 27, t_d + 10, t_t + 10) after rec_taken
  function automatic longint sout_offset();
    longint offset;
    offset = SoutFirst;
    if (far_cycle - taken_cycle + FarToSout > offset) offset = far_cycle - taken_cycle + FarToSout;
    if (dtd_cycle - taken_cycle + ResultToSout > offset)
      offset = dtd_cycle - taken_cycle + ResultToSout;
    if (tone_cycle - taken_cycle + ResultToSout > offset)
      offset = tone_cycle - taken_cycle + ResultToSout;
    return offset;
  endfunction

  // nlp_idle and nlp_busy in every cycle, against the record, its refit and a fit store
  function automatic void check_port_timing();
    bit record_busy;
    bit refit_busy;
    bit storing;

    // Take the first pulse of each result from the cycle of rec_taken on
    if (timing_open) begin
      if (norm_far_valid && far_cycle < 0) far_cycle = cycle;
      if (dtd_stat_valid && dtd_cycle < 0) dtd_cycle = cycle;
      if (tone_done && tone_cycle < 0) tone_cycle = cycle;
    end
    if (sout_wr_valid && timing_open && sout_cycle < 0) begin
      sout_cycle = cycle;
      if (far_cycle < 0 || dtd_cycle < 0 || tone_cycle < 0) begin
        fail("Sout written before all three results of the record");
      end else if (cycle - taken_cycle != sout_offset()) begin
        fail($sformatf("Sout %0d cycles after rec_taken, expected %0d (results at %0d, %0d, %0d)",
                       cycle - taken_cycle, sout_offset(), far_cycle - taken_cycle,
                       dtd_cycle - taken_cycle, tone_cycle - taken_cycle));
      end
      timing_checked++;
    end

    // A waiting reciprocal request of an exact refit moves its end by one cycle
    if (timed_refit && refit_exact && lp_recip_req && !lp_recip_ready) refit_end++;

    record_busy = timing_open && cycle > taken_cycle &&
        (sout_cycle < 0 || cycle <= sout_cycle + BusyAfterSout);
    refit_busy = timed_refit && refit_exact && cycle > refit_from && cycle <= refit_end;
    storing = store_first >= 0 && cycle >= store_first && cycle < store_first + StoreCycles;

    if ((record_busy || refit_busy) && !nlp_busy) begin
      fail($sformatf("nlp_busy low %0d cycles after rec_taken (Sout at %0d, exact refit end %0d)",
                     cycle - taken_cycle, sout_cycle < 0 ? -1 : sout_cycle - taken_cycle,
                     (timed_refit && refit_exact) ? refit_end - taken_cycle : -1));
    end
    if (!record_busy && !refit_busy && nlp_busy && !(timed_refit && !refit_exact)) begin
      fail($sformatf("nlp_busy high %0d cycles after rec_taken (Sout at %0d, exact refit end %0d)",
                     cycle - taken_cycle, sout_cycle < 0 ? -1 : sout_cycle - taken_cycle,
                     (timed_refit && refit_exact) ? refit_end - taken_cycle : -1));
    end

    // nlp_idle is low from the cycle after rec_taken to 12 cycles after Sout, and in the
    // cycles of a fit store
    if (timing_open && cycle > taken_cycle && (sout_cycle < 0 || cycle < sout_cycle + IdleAfterSout)) begin
      if (nlp_idle) fail($sformatf("nlp_idle high %0d cycles after rec_taken", cycle - taken_cycle));
    end else if (storing) begin
      if (nlp_idle) fail($sformatf("nlp_idle high %0d cycles after a strobe that stores a fit",
                                   cycle - store_first + 1));
    end else if (!nlp_idle) begin
      fail($sformatf("nlp_idle low with no record or fit store (%0d cycles after rec_taken)",
                     cycle - taken_cycle));
    end

    // Close the windows that have ended
    if (timing_open && sout_cycle >= 0 && cycle >= sout_cycle + IdleAfterSout) timing_open = 1'b0;
    if (timed_refit && refit_exact && cycle > refit_end) timed_refit = 1'b0;
    if (timed_refit && !refit_exact && !nlp_busy && !record_busy) timed_refit = 1'b0;
    if (store_first >= 0 && cycle >= store_first + StoreCycles) store_first = -1;
  endfunction

  // Background fields of a channel, zero before the first record after a restart
  typedef struct {
    longint unsigned ps;
    longint unsigned bg;
    int seen;
    int low;
    int stale;
    int quiet;
    bit held;
    bit seeded;
    bit fit;
    longint unsigned fit_level;
    longint unsigned base;
    bit away;
    bit taken;
    bit fall;
    int span;
  } background_t;

  localparam int SeedSamples = 128;
  localparam int SettleSamples = 1023;
  localparam int TrialSamples = 16383;
  localparam int RunNarrow = 511;
  localparam int RunWide = 1023;
  localparam int StaleLimit = 16383;
  localparam int QuietLimit = 2047;
  localparam int SpanLimit = 31;
  localparam int LeadBits = 9;
  localparam int TrialBase = 1007;
  localparam longint unsigned SilenceFloor = 128;
  localparam longint unsigned PowerLimit = (64'd1 << 43) - 1;
  localparam int FitShift = 11;

  // Cases of the background rules that the nlp run must reach
  localparam int HitAboveBg = 0;
  localparam int HitAboveFitAlone = 1;
  localparam int HitFitInSettling = 2;
  localparam int HitFitWithoutFit = 3;
  localparam int HitHeldKept = 4;
  localparam int HitHeldReleased = 5;
  localparam int HitBgKept = 6;
  localparam int HitWindowTrial = 7;
  localparam int HitWindowAfter = 8;
  localparam int HitSeenSaturated = 9;
  localparam int HitStaleNarrow = 10;
  localparam int HitStaleWide = 11;
  localparam int HitStaleFar = 12;
  localparam int HitStaleMissing = 13;
  localparam int HitTrialSeed = 14;
  localparam int HitDeepSeed = 15;
  localparam int HitTrialShift = 16;
  localparam int HitRunNarrow = 17;
  localparam int HitRunWide = 18;
  localparam int HitAwayStart = 19;
  localparam int HitDropAway = 20;
  localparam int HitReturnEarly = 21;
  localparam int HitReturnSnap = 22;
  localparam int HitStaleAway = 23;
  localparam int HitFallSnap = 24;
  localparam int HitFallNoRise = 25;
  localparam int HitFallTimeout = 26;
  localparam int HitFallAgain = 27;
  localparam int HitNoBase = 28;
  localparam int HitBaseDip = 29;
  localparam int HitSpanIdle = 30;
  localparam int Hits = 31;

  longint rule_hits[Hits];

  // What the last record of each channel did by the bench's reading
  bit record_drop[NUM_CHANNELS];
  bit record_below_bg[NUM_CHANNELS];
  bit record_below_fit[NUM_CHANNELS];
  bit record_start[NUM_CHANNELS];
  bit record_snap[NUM_CHANNELS];

  function automatic string hit_name(int hit);
    case (hit)
      HitAboveBg: return "a sample above 8*bg";
      HitAboveFitAlone: return "a sample above the fit bound alone";
      HitFitInSettling: return "the fit bound waived in the settling samples";
      HitFitWithoutFit: return "the fit bound waived with no fit";
      HitHeldKept: return "a held sample more than 3 dB above bg";
      HitHeldReleased: return "a held run released within 3 dB";
      HitBgKept: return "bg kept by a far-quiet sample that did not qualify";
      HitWindowTrial: return "a sample 3 to 9 dB down at seen 16382";
      HitWindowAfter: return "a sample 3 to 9 dB down at seen 16383";
      HitSeenSaturated: return "seen held at 16383";
      HitStaleNarrow: return "a narrowband seed at stale 16383";
      HitStaleWide: return "a wideband seed at stale 16383";
      HitTrialShift: return "a trial sample after the settling samples with its shift below SMOOTH";
      HitRunNarrow: return "a narrowband seed from a run of 511";
      HitRunWide: return "a wideband seed from a run of 1023";
      HitStaleFar: return "stale held by far-end activity";
      HitStaleMissing: return "stale held by a missing sample";
      HitTrialSeed: return "a seed from a trial run";
      HitDeepSeed: return "a seed from a run 9 dB down";
      HitAwayStart: return "an excursion started by ps above bg and 2*base";
      HitDropAway: return "a sample below the run threshold left out of the run while away";
      HitReturnEarly: return "an excursion ended before 31 blocks with bg above base";
      HitReturnSnap: return "bg snapped to base at the end of an excursion of 31 blocks";
      HitStaleAway: return "a seed at stale 16383 that kept the excursion";
      HitFallSnap: return "bg fallen back to base after a seed took the excursion";
      HitFallNoRise: return "a qualifying sample above bg kept out of bg in a fall";
      HitFallTimeout: return "a fall ended after run far-quiet samples with ps within 9 dB of bg";
      HitFallAgain: return "a seed started at the end of a fall with ps 9 dB above bg";
      HitNoBase: return "a far-quiet sample with no excursion while base is 0";
      HitBaseDip: return "a sample more than 3 dB below bg that left base alone";
      HitSpanIdle: return "a block closed in an excursion with no qualifying or held sample";
      default: return "?";
    endcase
  endfunction

  function automatic int top_bit(longint value);
    int index;
    index = 0;
    while (value > 1) begin
      value = value >> 1;
      index++;
    end
    return index;
  endfunction

  // Clear every bit below the nine leading bits
  function automatic longint unsigned lead_of(longint unsigned value);
    int top;
    if (value < (64'd1 << LeadBits)) return value;
    top = top_bit(longint'(value)) - (LeadBits - 1);
    return (value >> top) << top;
  endfunction

  function automatic background_t background_of(int channel);
    background_t state;
    state = '{default: 0};
    if (model[channel].fresh) return state;
    state.ps = model[channel].ps;
    state.bg = model[channel].bg;
    state.seen = model[channel].seen;
    state.low = model[channel].low;
    state.stale = model[channel].stale;
    state.quiet = model[channel].quiet;
    state.held = model[channel].held;
    state.seeded = model[channel].seeded;
    state.fit = model[channel].fit;
    state.fit_level = model[channel].fit_level;
    state.base = model[channel].base;
    state.away = model[channel].away;
    state.taken = model[channel].taken;
    state.fall = model[channel].fall;
    state.span = model[channel].span;
    return state;
  endfunction

  function automatic void check_field(int channel, string field, longint seen_value,
                                      longint predicted, string context_text);
    if (seen_value != predicted) begin
      fail($sformatf("channel %0d: model %s %0d, expected %0d (%s)", channel, field, seen_value,
                     predicted, context_text));
    end
  endfunction

  // Hold the model's background fields after a record to the bench's own reading of the rules
  function automatic void check_background(int channel, mh_ref_nlp_in_t in, background_t prior,
                                           int prior_count, mh_ref_nlp_out_t out);
    background_t result;
    background_t predicted;
    longint unsigned level;
    longint unsigned fit_level;
    longint unsigned run_value;
    longint unsigned bg_found;
    longint move;
    int taps;
    int run;
    int smooth;
    int shift;
    bit far_quiet;
    bit seed;
    bit settle;
    bit trial;
    bit above_bg;
    bit above_fit;
    bit qualify;
    bit in_window;
    bit snap;
    bit stale_start;
    bit run_start;
    bit again;
    bit keep;
    string context_text;

    result = background_of(channel);
    predicted = prior;
    predicted.fit = result.fit;
    predicted.fit_level = result.fit_level;
    predicted.seeded = out.closed ? 1'b0 : prior.seeded;
    if (out.closed && prior.away && prior.span < SpanLimit) begin
      if (prior_count > 0 || prior.held) predicted.span = prior.span + 1;
      else rule_hits[HitSpanIdle]++;
    end
    taps = in.wideband ? MAX_TAPS : MAX_TAPS / 2;
    run = in.wideband ? RunWide : RunNarrow;
    smooth = int'(active_cfg[channel].background[7:0]);
    record_drop[channel] = 1'b0;
    record_below_bg[channel] = 1'b0;
    record_below_fit[channel] = 1'b0;
    record_start[channel] = 1'b0;
    record_snap[channel] = 1'b0;
    far_quiet = 1'b0;
    qualify = 1'b0;
    snap = 1'b0;

    // Power and far-end count
    if (!in.missing) begin
      predicted.ps = prior.ps - (prior.ps >> 6) + (longint'(longint'(in.e) * longint'(in.e)) << 6);
      predicted.quiet = in.far ? 0 : (prior.quiet < QuietLimit) ? prior.quiet + 1 : QuietLimit;
      far_quiet = predicted.quiet >= taps;
    end

    if (far_quiet) begin
      seed = prior.seen < SeedSamples;
      settle = prior.seen < SettleSamples;
      trial = prior.seen < TrialSamples;
      fit_level = prior.fit_level << FitShift;
      level = (prior.bg > fit_level) ? prior.bg : fit_level;

      // Excursion above bg, and the fall back to base after a seed took its level
      bg_found = prior.bg;
      if (!seed) begin
        if (!prior.away && !settle && predicted.ps <= prior.bg) begin
          if (prior.bg <= 2 * predicted.ps) predicted.base = lead_of(prior.bg);
          else rule_hits[HitBaseDip]++;
        end
        if (!prior.away && predicted.base == 0 && predicted.ps > 0) rule_hits[HitNoBase]++;
        if (!prior.away && predicted.base > 0 && predicted.ps > 2 * predicted.base) begin
          predicted.away = 1'b1;
          predicted.span = 0;
          rule_hits[HitAwayStart]++;
        end else if (prior.taken && !prior.fall && 8 * predicted.ps < level &&
                     level > 8 * predicted.base) begin
          predicted.bg = predicted.base;
          predicted.fall = 1'b1;
          predicted.low = 0;
          snap = 1'b1;
          rule_hits[HitFallSnap]++;
        end else if (prior.away && predicted.ps <= predicted.base) begin
          if (predicted.span == SpanLimit && prior.bg > predicted.base) begin
            predicted.bg = predicted.base;
            snap = 1'b1;
            rule_hits[HitReturnSnap]++;
          end else if (predicted.span < SpanLimit && prior.bg > predicted.base) begin
            rule_hits[HitReturnEarly]++;
          end
          predicted.away = 1'b0;
          predicted.taken = 1'b0;
          predicted.fall = 1'b0;
        end
      end

      // Bound and hold, on bg after a snap
      above_bg = predicted.ps > 8 * predicted.bg;
      above_fit = prior.fit && !settle && (predicted.ps >> 14) > prior.fit_level;
      if (seed || predicted.fall) predicted.held = 1'b0;
      else if (above_bg || above_fit) predicted.held = 1'b1;
      else if (predicted.ps <= 2 * predicted.bg) predicted.held = 1'b0;
      qualify = seed || !predicted.held;

      // Step of bg, which does not rise in a fall
      if (settle) shift = 4;
      else if (trial) shift = 4 + top_bit(prior.seen - TrialBase);
      else shift = smooth;
      if (shift > smooth) shift = smooth;
      else if (!settle && trial && shift < smooth) rule_hits[HitTrialShift]++;
      if (seed) begin
        predicted.bg = predicted.ps;
      end else if (qualify && predicted.fall && predicted.ps > predicted.bg) begin
        rule_hits[HitFallNoRise]++;
      end else if (qualify) begin
        move = longint'(predicted.ps) - longint'(predicted.bg);
        predicted.bg = (longint'(predicted.bg) + (move >>> shift)) & PowerLimit;
      end

      // Run or fall, stale count and seed start
      run_value = trial ? 2 * predicted.ps : 8 * predicted.ps;
      record_drop[channel] = !seed && !predicted.away && run_value < level;
      record_below_bg[channel] = run_value < bg_found;
      record_below_fit[channel] = run_value < fit_level;
      if (!seed && predicted.away && run_value < level) rule_hits[HitDropAway]++;
      predicted.low = (predicted.fall || record_drop[channel]) ? predicted.low + 1 : 0;
      again = 1'b0;
      if (predicted.fall && predicted.low == run) begin
        predicted.fall = 1'b0;
        predicted.low = 0;
        again = predicted.ps > 8 * predicted.bg;
        if (again) rule_hits[HitFallAgain]++;
        else rule_hits[HitFallTimeout]++;
      end
      predicted.stale = qualify ? 0 : prior.stale + 1;
      stale_start = predicted.stale == StaleLimit;
      keep = again || stale_start;
      run_start = !predicted.away && predicted.low == run;
      if (predicted.away && stale_start) predicted.taken = 1'b1;
      record_start[channel] = predicted.bg < SilenceFloor || run_start || keep;
      if (record_start[channel]) begin
        if (stale_start && predicted.away) rule_hits[HitStaleAway]++;
        if (!keep) begin
          predicted.away = 1'b0;
          predicted.taken = 1'b0;
          predicted.base = 0;
        end
        predicted.seen = 0;
        predicted.stale = 0;
        predicted.low = 0;
        predicted.fall = 1'b0;
      end else if (prior.seen < TrialSamples) begin
        predicted.seen = prior.seen + 1;
      end
      if (settle || snap) predicted.seeded = 1'b1;
      record_snap[channel] = snap;

      // Count the cases that decide each rule
      if (!seed && above_bg) rule_hits[HitAboveBg]++;
      if (!seed && !above_bg && above_fit) rule_hits[HitAboveFitAlone]++;
      if (!seed && !above_bg && (predicted.ps >> 14) > prior.fit_level) begin
        if (prior.fit && settle) rule_hits[HitFitInSettling]++;
        if (!prior.fit && !settle) rule_hits[HitFitWithoutFit]++;
      end
      if (!seed && !predicted.fall && !above_bg && !above_fit && prior.held) begin
        if (predicted.held) rule_hits[HitHeldKept]++;
        else rule_hits[HitHeldReleased]++;
      end
      if (!qualify) rule_hits[HitBgKept]++;
      in_window = !seed && !predicted.away && 2 * predicted.ps < level && 8 * predicted.ps >= level;
      if (in_window && prior.seen == TrialSamples - 1) rule_hits[HitWindowTrial]++;
      if (in_window && prior.seen == TrialSamples) rule_hits[HitWindowAfter]++;
      if (prior.seen == TrialSamples && !record_start[channel]) rule_hits[HitSeenSaturated]++;
      if (stale_start && predicted.bg >= SilenceFloor && !run_start && !again) begin
        if (in.wideband) rule_hits[HitStaleWide]++;
        else rule_hits[HitStaleNarrow]++;
      end
      if (run_start && predicted.bg >= SilenceFloor) begin
        if (trial) rule_hits[HitTrialSeed]++;
        else rule_hits[HitDeepSeed]++;
        if (in.wideband) rule_hits[HitRunWide]++;
        else rule_hits[HitRunNarrow]++;
      end
    end else if (prior.stale > 0) begin
      if (in.missing) rule_hits[HitStaleMissing]++;
      else rule_hits[HitStaleFar]++;
    end

    // Compare every field
    context_text = $sformatf(
        "ps %0d, bg %0d, base %0d, Bf %0d, fit %0d, seen %0d, held %0d, away %0d, taken %0d, fall %0d, span %0d, low %0d, e %0d, far %0d, missing %0d",
        predicted.ps, prior.bg, prior.base, prior.fit_level, prior.fit, prior.seen, prior.held,
        prior.away, prior.taken, prior.fall, prior.span, prior.low, in.e, in.far, in.missing);
    check_field(channel, "ps", longint'(result.ps), longint'(predicted.ps), context_text);
    check_field(channel, "quiet", result.quiet, predicted.quiet, context_text);
    check_field(channel, "far-quiet", longint'(out.far_quiet), longint'(far_quiet), context_text);
    check_field(channel, "held", longint'(result.held), longint'(predicted.held), context_text);
    check_field(channel, "qualify", longint'(out.qualified), longint'(qualify), context_text);
    check_field(channel, "bg", longint'(result.bg), longint'(predicted.bg), context_text);
    check_field(channel, "base", longint'(result.base), longint'(predicted.base), context_text);
    check_field(channel, "away", longint'(result.away), longint'(predicted.away), context_text);
    check_field(channel, "taken", longint'(result.taken), longint'(predicted.taken), context_text);
    check_field(channel, "fall", longint'(result.fall), longint'(predicted.fall), context_text);
    check_field(channel, "span", result.span, predicted.span, context_text);
    check_field(channel, "low", result.low, predicted.low, context_text);
    check_field(channel, "stale", result.stale, predicted.stale, context_text);
    check_field(channel, "seen", result.seen, predicted.seen, context_text);
    check_field(channel, "seeded", longint'(result.seeded), longint'(predicted.seeded),
                context_text);
  endfunction

  mh_ref_nlp_out_t record_out[NUM_CHANNELS];

  // Take the record, run the model and schedule the other units' results
  function automatic void take_record();
    expect_t item;
    int channel;
    int sum;
    int threshold;
    bit was_fresh;
    int v_before;
    int w_before;
    background_t prior;
    int prior_count;
    channel = flight.channel;
    in_flight = 1'b1;
    taken_cycle = cycle;
    last_taken = cycle;
    idle_checked = 1'b0;
    far_due = cycle + agent_range(1, int'(FarBudget));
    dtd_due = cycle + agent_range(1, int'(result_budget));
    tone_due = cycle + agent_range(1, int'(result_budget));
    if (agent_range(0, 9) == 0) dtd_due = tone_due;
    if (agent_range(0, 9) == 0) far_due = dtd_due;
    if (far_due > cycle + FarBudget) far_due = cycle + FarBudget;
    far_sent = at_take_far;
    dtd_sent = at_take_dtd;
    tone_sent = at_take_tone;

    was_fresh = model[channel].fresh;
    v_before = model[channel].v;
    w_before = model[channel].w;
    prior = background_of(channel);
    prior_count = model[channel].fresh ? 0 : model[channel].count;
    model[channel].record(flight.in, active_cfg[channel], item.out);
    check_background(channel, flight.in, prior, prior_count, item.out);
    record_out[channel] = item.out;

    // Weights that move with a zero step
    if (!was_fresh) begin
      if (active_cfg[channel].gate[31:16] == 0 && item.out.v != v_before) zero_step_moves[0]++;
      if (active_cfg[channel].ramp[15:0] == 0 && item.out.w < w_before) zero_step_moves[1]++;
      if (active_cfg[channel].ramp[31:16] == 0 && item.out.w > w_before) zero_step_moves[2]++;
    end
    closed_last = item.out.closed;
    timing_open = 1'b1;
    far_cycle = -1;
    dtd_cycle = -1;
    tone_cycle = -1;
    sout_cycle = -1;
    if (at_take_far) results_at_take[0]++;
    if (at_take_dtd) results_at_take[1]++;
    if (at_take_tone) results_at_take[2]++;
    if (model[channel].refit_ran && item.out.closed) begin
      timed_refit = 1'b1;
      refit_exact = model[channel].last_refit.outcome == FitAccepted;
      refit_from = cycle;
      refit_end = cycle + RefitRequest + RefitSixOrders;
      if (refit_exact) exact_refits++;
      count_refit(model[channel].last_refit);
      close_cycle = cycle;
      refit_watch = 1'b1;
      refit_limit = (ready_policy == ReadyStep) ? RefitBound : RefitBudget;
      if (refit_fd != 0) write_refit(model[channel].last_refit);
    end
    item.channel = channel;
    item.subframe = flight.subframe;
    item.taken = cycle;
    item.inputs_done = -1;
    expected.push_back(item);

    // Statistics of the record
    if (flight.in.missing) records_missing++;
    if (flight.in.disabled) records_disabled++;
    if (flight.in.off) records_off++;
    if (item.out.gate) records_gated++;
    if (item.out.w == 0) records_full_noise++;
    if (item.out.w != 0 && item.out.w != Unity) records_ramping++;
    if (item.out.v != 0 && item.out.v != Unity) records_fading++;
    if (item.out.qualified) records_qualified++;

    // Gate decisions at the threshold and with ERL + ERLE beyond 16 bits
    if (item.out.on && item.out.fit && flight.in.far && !flight.in.dt) begin
      sum = int'(flight.in.erl) + int'(flight.in.erle);
      threshold = int'($signed(active_cfg[channel].gate[15:0]));
      if (sum == threshold) at_threshold++;
      if (sum == threshold - 1) below_threshold++;
      if (sum > 32767 || sum < -32768) sum_beyond_16_bits++;
    end
    if (item.out.w != Unity && item.out.fit && item.out.noise != 0) records_noise_heard++;
    if (flight.subframe && model[channel].closed_frame == model[channel].frame &&
        model[channel].refit_ran)
      close_same_frame++;
  endfunction

  function automatic void count_refit(mh_ref_nlp_refit_t fit);
    int least;
    least = (fit.min_qualify > 1) ? fit.min_qualify : 1;
    if (fit.count == least) qualify_at_min++;
    if (fit.count == least - 1) qualify_below_min++;
    refit_outcomes[fit.outcome]++;
    if (fit.outcome == FitSkipped) return;
    if (fit.block[0] > 0 && fit.shaped_before) refit_folds++;
    if (fit.block[0] > 0 && !fit.shaped_before) refit_starts++;
    if (fit.block[0] <= 0 && fit.shaped_before) refit_average_only++;
  endfunction

  // One line per refit for cng_check: the block, the averages before, the fit and the averages
  // after
  function automatic void write_refit(mh_ref_nlp_refit_t fit);
    string line;
    line = $sformatf("%0d %0d %0d %0d %0d", fit.channel, fit.frame, fit.count, fit.bg,
                     fit.min_qualify);
    foreach (fit.block[i]) line = {line, $sformatf(" %0d", fit.block[i])};
    line = {line, $sformatf(" %0d", fit.shaped_before)};
    foreach (fit.smoothed_before[i]) line = {line, $sformatf(" %0d", fit.smoothed_before[i])};
    line = {line, $sformatf(" %0d", fit.level_before)};
    line = {line, $sformatf(" %0d %0d", fit.outcome, fit.failed_step)};
    foreach (fit.a[i]) line = {line, $sformatf(" %0d", fit.a[i])};
    line = {line, $sformatf(" %0d %0d %0d", fit.g, fit.rho, fit.shaped)};
    foreach (fit.smoothed[i]) line = {line, $sformatf(" %0d", fit.smoothed[i])};
    line = {line, $sformatf(" %0d", fit.level)};
    $fdisplay(refit_fd, "%s", line);
  endfunction

  // Check one Sout write against the oldest expected record
  function automatic void check_sout();
    expect_t item;
    bit [1:0] state;
    if (expected.size() == 0) begin
      fail($sformatf("Sout write for channel %0d with no record outstanding", sout_wr_channel));
      return;
    end
    item = expected.pop_front();
    if (item.inputs_done < 0 || cycle < item.inputs_done) begin
      fail($sformatf("Sout of channel %0d written before the detector, tone and far results",
                     item.channel));
    end
    if (cycle - item.taken > SoutBudget) begin
      fail($sformatf("Sout of channel %0d written %0d cycles after rec_taken", item.channel,
                     cycle - item.taken));
    end
    if (cycle - item.taken > longest_sout) longest_sout = cycle - item.taken;
    if (int'(sout_wr_channel) != item.channel || sout_wr_subframe != item.subframe) begin
      fail($sformatf("Sout write for channel %0d subframe %0d, expected channel %0d subframe %0d",
                     sout_wr_channel, sout_wr_subframe, item.channel, item.subframe));
    end
    if (shortint'(sout_wr_data) != item.out.sout) begin
      fail($sformatf(
           "channel %0d frame %0d: Sout %0d, expected %0d (v %0d w %0d noise %0d gate %0d fit %0d)",
           item.channel, model[item.channel].frame, shortint'(sout_wr_data), item.out.sout,
           item.out.v, item.out.w, item.out.noise, item.out.gate, item.out.fit));
    end
    state = {item.out.fit, item.out.gate};
    if (!nlp_stat_valid) fail("nlp_stat_valid low in the cycle of sout_wr_valid");
    else if (int'(nlp_stat_channel) != item.channel || nlp_stat_state != state) begin
      fail($sformatf("channel %0d: nlp_stat channel %0d state %b, expected state %b",
                     item.channel, nlp_stat_channel, nlp_stat_state, state));
    end
    measure_sout(item.channel, item.out, shortint'(sout_wr_data));
    records_checked++;
  endfunction

  // Everything the other tail units and the reciprocal do, one call per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      agent_reset();
      rec_offer <= 1'b0;
      far_valid_reg <= 1'b0;
      dtd_valid_reg <= 1'b0;
      tone_valid_reg <= 1'b0;
      lp_recip_valid <= 1'b0;
      lp_recip_ready <= 1'b0;
    end else begin
      // Record handshake
      if (rec_taken) begin
        take_record();
        rec_offer <= 1'b0;
        scramble_record_fields();
      end

      // Outputs of the processor
      check_port_timing();
      if (sout_wr_valid) check_sout();
      else if (nlp_stat_valid) fail("nlp_stat_valid without sout_wr_valid");
      if (in_flight && !idle_checked && cycle - taken_cycle >= RecordBudget) begin
        idle_checked = 1'b1;
        if (!nlp_idle) fail($sformatf("nlp_idle still low %0d cycles after rec_taken",
                                      cycle - taken_cycle));
      end
      // Busy from the cycle after rec_taken until the record and its refit are done
      if (last_taken >= 0 && cycle == last_taken + 1 && !nlp_busy) begin
        fail("nlp_busy low in the cycle after rec_taken");
      end
      if (nlp_busy) begin
        busy_cycles++;
        if (last_taken < 0 || cycle - last_taken > RecordBudget) begin
          if (!refit_watch) begin
            fail($sformatf("nlp_busy high %0d cycles after rec_taken with no block closed",
                           cycle - last_taken));
          end else if (cycle - close_cycle > refit_limit) begin
            fail($sformatf("refit still busy %0d cycles after the closing record",
                           cycle - close_cycle));
          end
        end
        if (refit_watch && cycle - last_taken > RecordBudget && cycle - close_cycle > longest_refit)
          longest_refit = cycle - close_cycle;
        if (refit_watch && refit_limit == RefitBound && cycle - last_taken > RecordBudget &&
            cycle - close_cycle > longest_step_refit)
          longest_step_refit = cycle - close_cycle;
      end

      // Results of the record in flight, delivered for the next cycle
      far_valid_reg <= 1'b0;
      dtd_valid_reg <= 1'b0;
      tone_valid_reg <= 1'b0;
      far_active_reg <= 1'(xorshift(agent_state));
      dtd_channel_reg <= 5'(xorshift(agent_state));
      dtd_erle_reg <= xorshift(agent_state);
      freeze_reg <= xorshift(agent_state);
      nlp_off_reg <= xorshift(agent_state);
      if (in_flight) begin
        if (!far_sent && far_due == cycle + 1) begin
          far_valid_reg <= 1'b1;
          far_active_reg <= flight.in.far;
          far_sent = 1'b1;
        end
        if (!dtd_sent && dtd_due == cycle + 1) begin
          dtd_valid_reg <= 1'b1;
          dtd_channel_reg <= 5'(flight.channel);
          dtd_erle_reg <= {16'(flight.in.erl), 16'(flight.in.erle)};
          freeze_reg[flight.channel] <= flight.in.dt;
          dtd_sent = 1'b1;
        end
        if (!tone_sent && tone_due == cycle + 1) begin
          tone_valid_reg <= 1'b1;
          nlp_off_reg[flight.channel] <= flight.in.off;
          tone_sent = 1'b1;
        end
        if (inputs_complete()) begin
          foreach (expected[i]) if (expected[i].inputs_done < 0) expected[i].inputs_done = cycle + 1;
          in_flight = 1'b0;
        end
      end

      // Reciprocal: take, then answer 12 cycles later in order
      if (lp_recip_req && lp_recip_ready) begin
        int unsigned mant;
        int unsigned exponent;
        mh_ref_recip(longint'(lp_recip_in), mant, exponent);
        recip_due.push_back(cycle + RecipLatency);
        recip_mant.push_back(16'(mant));
        recip_exp.push_back(6'(exponent));
        recip_requests++;
      end
      if (lp_recip_req && !lp_recip_ready) recip_stalled++;
      lp_recip_valid <= 1'b0;
      lp_recip_mant <= 16'(xorshift(agent_state));
      lp_recip_exp <= 6'(xorshift(agent_state));
      if (recip_due.size() > 0 && recip_due[0] == cycle + 1) begin
        lp_recip_valid <= 1'b1;
        lp_recip_mant <= recip_mant.pop_front();
        lp_recip_exp <= recip_exp.pop_front();
        void'(recip_due.pop_front());
      end

      // Take the reciprocal away for two single cycles of every record, as the step computation
      // does. The two fall within 52 cycles of rec_taken, before the next record can be taken.
      if (rec_taken) begin
        step_use.push_back(cycle + agent_range(2, 16));
        step_use.push_back(step_use[$] + agent_range(int'(StepGap), 36));
      end
      while (step_use.size() > 0 && step_use[0] <= cycle) void'(step_use.pop_front());
      if (ready_low > 0) ready_low--;
      else if (ready_policy == ReadyRandom && agent_range(0, 9) < 3) ready_low = agent_range(1, 3);
      lp_recip_ready <= (ready_low == 0) && !(step_use.size() > 0 && step_use[0] == cycle + 1);
    end
    cycle <= cycle + 1;
  end

  // Frame driver

  // Per-channel scenario
  bit enabled[NUM_CHANNELS];
  bit wideband[NUM_CHANNELS];
  int talk[NUM_CHANNELS];
  int talk_left[NUM_CHANNELS];
  int back_kind[NUM_CHANNELS];
  real back_level[NUM_CHANNELS];
  real back_state[NUM_CHANNELS][2];
  real tone_phase[NUM_CHANNELS];
  real tone_step[NUM_CHANNELS];
  bit disabled[NUM_CHANNELS];
  bit stepped[NUM_CHANNELS];
  bit qualify_edges;
  bit nlp_off[NUM_CHANNELS];
  bit last_dt[NUM_CHANNELS];
  shortint last_erl[NUM_CHANNELS];
  shortint last_erle[NUM_CHANNELS];
  int missing_permille;
  int take_permille;
  int store_restart_permille;
  int toggle_permille;
  bit default_config;

  task automatic tick();
    @(posedge clk);
  endtask

  function automatic shortint clamp16(real value);
    if (value > 32767.0) return 16'sh7fff;
    if (value < -32768.0) return 16'sh8000;
    return shortint'($rtoi(value));
  endfunction

  // New background for a channel
  function automatic void draw_background(int channel);
    int pick;
    pick = draw_range(0, 9);
    back_kind[channel] = (pick < 5) ? BackColoured : (pick < 7) ? BackTone : (pick < 8) ? BackSilent
        : BackWhite;
    back_level[channel] = 10.0 ** (real'(draw_range(0, 350)) / 100.0);
    tone_step[channel] = 0.2 + 2.5 * real'(draw_range(0, 1000)) / 1000.0;
    back_state[channel][0] = 0.0;
    back_state[channel][1] = 0.0;
  endfunction

  function automatic real background(int channel);
    real value;
    case (back_kind[channel])
      BackColoured: begin
        value = 1.3 * back_state[channel][0] - 0.6 * back_state[channel][1] + gauss();
        back_state[channel][1] = back_state[channel][0];
        back_state[channel][0] = value;
        return back_level[channel] * 0.45 * value;
      end
      BackTone: begin
        tone_phase[channel] += tone_step[channel];
        return back_level[channel] * ($sin(tone_phase[channel]) + 0.001 * gauss());
      end
      BackSilent: return 0.0;
      default: return back_level[channel] * gauss();
    endcase
  endfunction

  // Next talk state, held for a number of frames
  function automatic void next_talk(int channel);
    int pick;
    if (talk_left[channel] > 0) begin
      talk_left[channel]--;
      return;
    end
    pick = draw_range(0, 9);
    talk[channel] = (pick < 6) ? TalkQuiet : (pick < 9) ? TalkFar : TalkDouble;
    case (talk[channel])
      TalkQuiet: talk_left[channel] = qualify_edges ? draw_range(20, 60) : draw_range(60, 500);
      TalkFar: talk_left[channel] = draw_range(10, 200);
      default: talk_left[channel] = draw_range(5, 60);
    endcase
    if (chance(200)) draw_background(channel);
  endfunction

  function automatic plan_t plan_record(int channel, bit subframe);
    plan_t plan;
    bit impulse;
    real near_end;
    real residual;
    real value;
    int sum;
    plan.channel = channel;
    plan.subframe = subframe;
    plan.wideband = wideband[channel];
    plan.in.wideband = wideband[channel];
    plan.in.disabled = disabled[channel];
    plan.in.off = nlp_off[channel];
    plan.in.far = (talk[channel] != TalkQuiet);
    if (chance(4)) plan.in.far = !plan.in.far;

    // Put an e(n) of about 30 times the background's rms at the 129th far-quiet sample after a
    // restart or a silence, the first one in which bg no longer follows ps. It sets held, so bg
    // does not move until ps is back within 3 dB of it, about 160 samples later.
    impulse = 1'b0;
    if (model[channel].fresh || model[channel].seen < FreshQuiet) stepped[channel] = 1'b0;
    if (!model[channel].fresh && model[channel].seen == FreshQuiet && !stepped[channel] &&
        !plan.in.far) begin
      stepped[channel] = 1'b1;
      impulse = 1'b1;
    end

    // Residual and near end
    near_end = background(channel);
    residual = 0.0;
    if (talk[channel] != TalkQuiet) residual = real'(draw_range(-2000, 2000));
    if (talk[channel] == TalkDouble) near_end += 6000.0 * gauss();
    value = near_end + residual;
    plan.in.e = clamp16(value);
    if (impulse) plan.in.e = clamp16(30.0 * $sqrt(real'(model[channel].ps) / 4096.0) + 30.0);
    plan.in.d = clamp16(value + ((talk[channel] != TalkQuiet) ? 8000.0 * gauss() : 30.0 * gauss()));
    if (back_kind[channel] != BackSilent && chance(5)) plan.in.e = chance(500) ? 16'sh7fff : 16'sh8000;
    if (chance(5)) plan.in.d = chance(500) ? 16'sh7fff : 16'sh8000;

    // Missing samples carry the zero of the missing input
    plan.in.missing = chance(missing_permille);
    if (plan.in.missing && chance(500)) begin
      plan.in.d = 0;
      plan.in.e = shortint'(draw_range(-3000, 3000));
    end

    // Detector results, held over a missing sample
    if (plan.in.missing) begin
      plan.in.dt = last_dt[channel];
      plan.in.erl = last_erl[channel];
      plan.in.erle = last_erle[channel];
    end else begin
      plan.in.dt = (talk[channel] == TalkDouble) && plan.in.far;
      if (chance(4)) plan.in.dt = !plan.in.dt;
      sum = int'($signed(active_cfg[channel].gate[15:0]));
      sum = (talk[channel] == TalkFar && !chance(10)) ? sum + draw_range(0, 6000)
          : sum + draw_range(-6000, 2);
      if (chance(20)) sum = sum + draw_range(-1, 1);
      if (chance(100)) sum = int'($signed(active_cfg[channel].gate[15:0])) + draw_range(-1, 0);
      plan.in.erl = shortint'(draw_range(-3000, 6000));
      if (sum - int'(plan.in.erl) > 32767 || sum - int'(plan.in.erl) < -32768) plan.in.erl = 0;
      plan.in.erle = shortint'(sum - int'(plan.in.erl));
      if (chance(15)) begin
        plan.in.erl = chance(500) ? 16'sh7fff : 16'sh8000;
        plan.in.erle = chance(500) ? 16'sh7fff : 16'sh8000;
      end
    end
    last_dt[channel] = plan.in.dt;
    last_erl[channel] = plan.in.erl;
    last_erle[channel] = plan.in.erle;
    return plan;
  endfunction

  // Offer one record and wait until the other units have answered it
  task automatic offer(plan_t plan, int gap_max);
    repeat (draw_range(0, gap_max)) tick();
    flight = plan;
    at_take_far = xorshift(take_state) % 1000 < take_permille;
    at_take_dtd = xorshift(take_state) % 1000 < take_permille;
    at_take_tone = xorshift(take_state) % 1000 < take_permille;
    rec_offer <= 1'b1;
    rec_channel <= 5'(plan.channel);
    rec_subframe <= plan.subframe;
    rec_wideband <= plan.wideband;
    rec_sin <= 16'(plan.in.d);
    rec_e <= 16'(plan.in.e);
    rec_missing <= plan.in.missing;
    rec_disable <= plan.in.disabled;
    tick();
    while (rec_offer || in_flight) tick();

    // Hold the next record back after half the closing records, so that the refit ends alone
    if (closed_last && chance(500)) begin
      while (nlp_busy && cycle - close_cycle <= RefitBudget + 10) tick();
      if (ready_policy == ReadyStep) refits_alone++;
    end
  endtask

  function automatic bit [31:0] random_word();
    return draw();
  endfunction

  // New NLP configuration, mostly near the reset values
  function automatic void draw_config(output bit [31:0] gate, output bit [31:0] ramp,
                                      output bit [31:0] back, output bit [31:0] cng);
    int threshold;
    int fade;
    int attack;
    int release_step;
    int smooth;
    int min_qualify;
    threshold = chance(500) ? 16'h1200 : draw_range(-2000, 9000);
    fade = chance(400) ? 16'h0400 : chance(300) ? draw_range(0, 4000) :
        chance(500) ? 16'hFFFF : draw_range(0, 65535);
    attack = chance(400) ? 16'h0200 : chance(300) ? draw_range(1, 4000) :
        chance(300) ? 0 : draw_range(0, 65535);
    release_step = chance(400) ? 16'h0800 : chance(300) ? draw_range(1, 8000) :
        chance(300) ? 16'hFFFF : draw_range(0, 65535);
    smooth = chance(500) ? 8 : chance(800) ? draw_range(0, 15) : draw_range(16, 255);
    min_qualify = chance(500) ? 16'h40 : chance(700) ? draw_range(0, 100) :
        chance(500) ? 16'hFFFF : draw_range(0, 400);
    gate = {16'(fade), 16'(threshold)};
    ramp = {16'(release_step), 16'(attack)};
    back = {16'(min_qualify), 8'h00, 8'(smooth)};
    cng = {16'h0000, chance(100) ? 16'h0000 : 16'(draw())};
  endfunction

  // Accepted strobe: T0 once the engine would be idle, configuration and restarts in T0+1
  task automatic strobe(bit [31:0] restart, bit [31:0] enable, bit [31:0] gate, bit [31:0] ramp,
                        bit [31:0] back, bit [31:0] cng, int delay);
    while (rec_offer || in_flight || expected.size() > 0) tick();
    tick();
    while (nlp_busy) tick();
    repeat (delay) tick();
    frame_accept <= 1'b1;
    tick();
    accept_strobe(restart, enable, gate, ramp, back, cng);
  endtask

  // Bookkeeping of T0, then the configuration and restarts of T0+1
  task automatic accept_strobe(bit [31:0] restart, bit [31:0] enable, bit [31:0] gate,
                               bit [31:0] ramp, bit [31:0] back, bit [31:0] cng);
    longint frame_number;
    bit held;
    accepted++;
    frames++;
    frame_number = accepted - 1 + frame_base;
    held = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (model[c].pending) held = 1'b1;
      if (model[c].pending && restart[c]) restarts_in_store++;
    end
    if (held) begin
      store_first = cycle + 1;
      stores_checked++;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) model[c].strobe(frame_number);
    refit_watch = 1'b0;
    frame_accept <= 1'b0;
    chan_restart <= restart;
    cfg_nlp_enable <= enable;
    cfg_nlp_gate <= gate;
    cfg_nlp_ramp <= ramp;
    cfg_nlp_background <= back;
    cfg_nlp_cng <= cng;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      active_cfg[c].enable = enable[c];
      active_cfg[c].gate = gate;
      active_cfg[c].ramp = ramp;
      active_cfg[c].background = back;
      active_cfg[c].cng = cng;
      if (restart[c]) begin
        if (model[c].shaped) shaped_restarts++;
        model[c].restart();
        last_dt[c] = 1'b0;
        restarts++;
      end
    end
    tick();
    chan_restart <= 32'h0;
  endtask

  // One frame: strobe, then round 0 and round 1 in channel order
  bit [31:0] next_gate;
  bit [31:0] next_ramp;
  bit [31:0] next_back;
  bit [31:0] next_cng;
  bit [31:0] next_enable;

  // MIN_QUALIFY for the strobe ahead: the count of the block that the frame will close, or one
  // above it

  function automatic void set_qualify_edge(bit [31:0] restart);
    int channel;
    channel = int'((accepted + frame_base) % PhaseFrames);
    if (channel >= NUM_CHANNELS || !enabled[channel] || restart[channel]) return;
    if (model[channel].fresh || model[channel].count == 0) return;
    next_back[31:16] = 16'(model[channel].count + draw_range(0, 1));
  endfunction

  task automatic run_frame(int gap_max, int config_permille);
    bit [31:0] restart;
    bit new_enable;
    bit new_wideband;
    restart = 32'h0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      new_enable = enabled[c];
      new_wideband = wideband[c];
      if (chance(toggle_permille)) new_enable = !enabled[c];
      if (chance(toggle_permille)) new_wideband = !wideband[c];

      // Switch the mode now and then at the strobe that stores a held fit, so the restart
      // meets the store
      if (new_enable && enabled[c] && model[c].pending && chance(store_restart_permille))
        new_wideband = !wideband[c];
      if (new_enable && (!enabled[c] || new_wideband != wideband[c])) restart[c] = 1'b1;
      enabled[c] = new_enable;
      wideband[c] = new_wideband;
      if (chance(disabled[c] ? 30 : (qualify_edges ? 20 : toggle_permille))) disabled[c] = !disabled[c];
      if (chance(nlp_off[c] ? 30 : toggle_permille)) nlp_off[c] = !nlp_off[c];
      if (chance(next_enable[c] ? toggle_permille : 30)) next_enable[c] = !next_enable[c];
      next_talk(c);
    end
    if (!default_config && chance(config_permille)) begin
      draw_config(next_gate, next_ramp, next_back, next_cng);
    end
    if (qualify_edges) set_qualify_edge(restart);
    strobe(restart, next_enable, next_gate, next_ramp, next_back, next_cng, draw_range(0, 40));
    repeat (draw_range(0, 4)) tick();
    for (int c = 0; c < NUM_CHANNELS; c++) if (enabled[c]) offer(plan_record(c, 1'b0), gap_max);
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (enabled[c] && wideband[c]) offer(plan_record(c, 1'b1), gap_max);
  endtask

  // Seeds that a run or the stale limit started, blocks that held a seed or snap sample, and
  // excursions
  function automatic string seed_figures(int first, int count);
    longint trial_drops;
    longint deep_drops;
    longint stale;
    longint blocks;
    longint excursions;
    longint returns;
    longint falls;
    longint timeouts;
    longint agains;
    int longest;
    trial_drops = 0;
    deep_drops = 0;
    stale = 0;
    blocks = 0;
    excursions = 0;
    returns = 0;
    falls = 0;
    timeouts = 0;
    agains = 0;
    longest = 0;
    for (int c = first; c < first + count; c++) begin
      trial_drops += model[c].trial_drop_seeds;
      deep_drops += model[c].deep_drop_seeds;
      stale += model[c].stale_seeds;
      blocks += model[c].seeded_blocks;
      excursions += model[c].away_starts;
      returns += model[c].return_snaps;
      falls += model[c].fall_snaps;
      timeouts += model[c].fall_timeouts;
      agains += model[c].again_seeds;
      if (model[c].longest_low > longest) longest = model[c].longest_low;
    end
    return $sformatf(
        "seeds started by a run %0d (%0d trial runs, %0d runs 9 dB down), by the stale limit %0d, longest run %0d samples, blocks with a seed or snap sample %0d, excursions %0d, snaps at their end %0d, falls to base %0d, falls ended after the run %0d (%0d starting the seed again)",
        trial_drops + deep_drops, trial_drops, deep_drops, stale, longest, blocks, excursions,
        returns, falls, timeouts, agains);
  endfunction

  task automatic progress(string phase);
    $display("[%0d] %s: %0d frames, %0d records checked, %0d refits (%0d accepted), %0d errors",
             cycle, phase, frames, records_checked,
             refit_outcomes[0] + refit_outcomes[1] + refit_outcomes[2] + refit_outcomes[3],
             refit_outcomes[FitAccepted], error_count);
  endtask

  // Reset, with a strobe in the first cycle after it
  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    rec_offer <= 1'b0;
    frame_accept <= 1'b0;
    chan_restart <= 32'h0;
    repeat (cycles) tick();
    accepted = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      model[c].reset();
      last_dt[c] = 1'b0;
    end
    resets++;
    rst_n <= 1'b1;
    frame_accept <= 1'b1;
    tick();
    if (nlp_busy || sout_wr_valid || lp_recip_req) begin
      fail("processor not idle in the first cycle after reset");
    end
    accept_strobe(32'h0, next_enable, next_gate, next_ramp, next_back, next_cng);
  endtask

  // Reset at a random point of a frame, possibly inside a record or a refit
  task automatic reset_in_frame(int delay);
    fork
      begin
        run_frame(20, 0);
      end
      begin
        repeat (delay) tick();
      end
    join_any
    disable fork;
    apply_reset(draw_range(1, 5));
  endtask

  task automatic phase_traffic(string label, int count, int gap_max, int config_permille);
    for (int f = 0; f < count; f++) begin
      run_frame(gap_max, config_permille);
      if ((f + 1) % 400 == 0) progress(label);
    end
    progress(label);
  endtask

  // Background rules

  localparam int RuleChannels = 4;
  localparam int RunIndex = 0;
  localparam int StaleNarrowIndex = 1;
  localparam int StaleWideIndex = 2;
  localparam int BoundaryIndex = 3;
  localparam int RuleFrameLimit = 40000;
  localparam longint RuleResultBudget = 30;
  localparam int Bursts = 4;

  // Parts of the phase, each with its own NLP_BACKGROUND
  localparam int PartBreaks = 0;
  localparam int PartNoFit = 1;
  localparam int PartFitBackground = 2;
  localparam int PartAboveFit = 3;
  localparam int PartBelowFit = 4;
  localparam int PartFinish = 5;

  // Steps of a channel
  localparam int StepIdle = 0;
  localparam int StepSpeech = 1;
  localparam int StepTalk = 2;
  localparam int StepRun = 3;
  localparam int StepAfter = 4;
  localparam int StepTail = 5;
  localparam int StepSilence = 6;
  localparam int StepWait = 7;
  localparam int StepRise = 8;
  localparam int StepDip = 9;
  localparam int StepDeep = 10;
  localparam int StepSettle = 11;
  localparam int StepPause = 12;
  localparam int StepBurst = 13;
  localparam int StepLower = 14;
  localparam int StepRaise = 15;
  localparam int StepLift = 16;
  localparam int StepHold = 17;

  // What is laid over a run
  localparam int BreakNone = 0;
  localparam int BreakHold = 1;
  localparam int BreakSpeech = 2;
  localparam int BreakRestart = 3;

  // What a run sample is below: bg alone, Bf << 11 alone, or both. A run whose samples were
  // not all of one kind counts as mixed.
  localparam int SourceBg = 0;
  localparam int SourceFit = 1;
  localparam int SourceBoth = 2;
  localparam int Sources = 3;

  int rule_channel[RuleChannels];
  int rule_step[RuleChannels];
  int rule_left[RuleChannels];
  real rule_level[RuleChannels];
  real rule_gain[RuleChannels];
  real rule_speech[RuleChannels];
  bit rule_restart[RuleChannels];
  bit rule_done[RuleChannels];
  bit rule_impulse[RuleChannels];
  int rule_part;
  int rule_frames;
  longint rule_records;

  // Runs of the run channel
  int run_cycle;
  int run_break;
  int run_hold_at;
  int run_missing_at;
  int run_hold_left;
  int run_missing_left;
  bit run_held_far;
  bit run_held_missing;
  bit run_burst;
  bit run_seed_open;
  int run_samples[RuleChannels][Sources];
  bit run_fitted[RuleChannels];
  bit run_unfitted[RuleChannels];
  longint unsigned part_fit_level;
  bit capture_fit;
  int settled_installs;
  longint runs_of[Sources];
  longint seeds_of[Sources];
  longint seeds_bg_fitted;
  longint seeds_bg_unfitted;
  longint seeds_through_far;
  longint seeds_through_missing;
  longint runs_restarted;
  longint runs_broken_by_speech;
  longint closes_on_run_end;
  longint closes_on_first_seed;
  longint aim_holds;

  // Stale runs
  int stale_count[RuleChannels];
  longint unsigned stale_bg[RuleChannels];
  int stale_hold_left[RuleChannels];
  bit stale_hold_far[RuleChannels];
  int stale_holds_due[RuleChannels];
  int stale_far_records[RuleChannels];
  int stale_missing_records[RuleChannels];
  bit stale_seeded[RuleChannels];

  // Excursions of the stale channels after their seed
  bit stale_fell[RuleChannels];
  bit stale_again[RuleChannels];
  bit stale_timed_out[RuleChannels];
  localparam int LowerFrames = 1500;
  localparam int HoldFrames = 4000;
  localparam int LiftFrames = 400;

  // Held runs on the rule channels, the boundary of the trial samples and the bursts
  bit held_open[RuleChannels];
  longint unsigned held_bg[RuleChannels];
  longint holds_opened;
  longint holds_released;
  longint holds_ended_by_seed;
  longint holds_ended_by_fall;
  int bursts_left;
  bit boundary_trial_seen;
  bit boundary_after_seen;
  bit boundary_snapped;
  longint saturated_records;

  function automatic real db_of(longint unsigned value, longint unsigned reference);
    if (value == 0 || reference == 0) return -999.0;
    return 10.0 * $log10(real'(value) / real'(reference));
  endfunction

  function automatic int limit_of(int index);
    return StaleLimit;
  endfunction

  function automatic int run_of(int index);
    return wideband[rule_channel[index]] ? RunWide : RunNarrow;
  endfunction

  function automatic bit settled(int channel);
    return !model[channel].fresh && model[channel].seen >= SettleSamples;
  endfunction

  function automatic void start_speech(int index, int after_min, int after_max);
    rule_step[index] = StepSpeech;
    rule_left[index] = draw_range(after_min, after_max);
  endfunction

  // Start a run with what is laid over it
  function automatic void start_run(int index, int kind);
    rule_step[index] = StepRun;
    run_break = kind;
    run_hold_at = draw_range(20, 200);
    run_missing_at = draw_range(250, 450);
    run_hold_left = (kind == BreakHold) ? draw_range(1, 40) : (kind == BreakSpeech) ?
        draw_range(8, 20) : 0;
    run_missing_left = (kind == BreakHold) ? draw_range(1, 6) : 0;
    run_held_far = 1'b0;
    run_held_missing = 1'b0;
    run_burst = 1'b0;
  endfunction

  function automatic void clear_run(int index);
    for (int s = 0; s < Sources; s++) run_samples[index][s] = 0;
    run_fitted[index] = 1'b0;
    run_unfitted[index] = 1'b0;
  endfunction

  // Count a run that ended by its kind, and whether it started the seed
  function automatic void end_run(int index, bit seeded);
    int kind;
    if (run_samples[index][SourceBg] + run_samples[index][SourceFit] +
        run_samples[index][SourceBoth] == 0)
      return;
    if (run_samples[index][SourceFit] == 0 && run_samples[index][SourceBoth] == 0) kind = SourceBg;
    else if (run_samples[index][SourceBg] == 0 && run_samples[index][SourceBoth] == 0)
      kind = SourceFit;
    else kind = SourceBoth;
    runs_of[kind]++;
    if (seeded) begin
      seeds_of[kind]++;
      if (kind == SourceBg && !run_unfitted[index]) seeds_bg_fitted++;
      if (kind == SourceBg && !run_fitted[index]) seeds_bg_unfitted++;
    end
    clear_run(index);
  endfunction

  // Background, speech, silence or far-end talk, with what the step lays over it
  function automatic plan_t rule_record(int index, bit subframe);
    plan_t plan;
    int channel;
    int low;
    int taps;
    real value;
    channel = rule_channel[index];
    low = model[channel].fresh ? 0 : model[channel].low;
    taps = wideband[channel] ? MAX_TAPS : MAX_TAPS / 2;
    value = rule_level[index] * rule_gain[index] * gauss();
    rule_impulse[index] = 1'b0;
    if (index == RunIndex) run_burst = 1'b0;
    plan.in.far = 1'b0;
    plan.in.missing = 1'b0;
    case (rule_step[index])
      StepSpeech, StepBurst: value += rule_speech[index] * gauss();
      StepTalk, StepTail: plan.in.far = 1'b1;
      StepSilence: value = 0.0;

      // Put a sample about 40 times the background's rms on the first far-quiet sample once
      // the settling samples have set base, so that it sets held and starts an excursion. The
      // background 20 dB up then keeps ps above 2*bg.
      StepWait: begin
        if (index != BoundaryIndex && settled(channel) && model[channel].base != 0 &&
            model[channel].quiet + 1 >= taps) begin
          value = 40.0 * rule_level[index];
          rule_impulse[index] = 1'b1;
        end
      end

      // Hold the stale count with far-end activity and then missing samples
      StepRise: begin
        if (stale_hold_left[index] > 0) begin
          if (stale_hold_far[index]) plan.in.far = 1'b1;
          else plan.in.missing = 1'b1;
          stale_hold_left[index]--;
        end
      end

      StepRun: begin
        case (run_break)
          // Far-end activity, then missing samples, then the run held at 510 until the record that
          // closes the channel's block
          BreakHold: begin
            if (low >= run_hold_at && run_hold_left > 0) begin
              plan.in.far = 1'b1;
              run_hold_left--;
            end else if (low >= run_missing_at && run_missing_left > 0) begin
              plan.in.missing = 1'b1;
              run_missing_left--;
            end else if (low == run_of(index) - 1 && !model[channel].closes_now()) begin
              plan.in.missing = 1'b1;
              aim_holds++;
            end
          end
          // A burst 10 dB above the speech, then the records after the seed held back so that
          // the close lands on the first seed sample
          BreakSpeech: begin
            if (low >= run_hold_at && run_hold_left > 0) begin
              value += 3.0 * rule_speech[index] * gauss();
              run_hold_left--;
              run_burst = 1'b1;
            end else if (run_seed_open && !model[channel].closes_now()) begin
              plan.in.missing = 1'b1;
              aim_holds++;
            end
          end
          BreakRestart: if (low >= run_hold_at) rule_restart[index] = 1'b1;
          default: ;
        endcase
      end
      default: ;
    endcase

    plan.channel = channel;
    plan.subframe = subframe;
    plan.wideband = wideband[channel];
    plan.in.wideband = wideband[channel];
    plan.in.e = clamp16(value);
    plan.in.d = plan.in.missing ? 16'sh0 : clamp16(value + (plan.in.far ? 3000.0 * gauss() : 0.0));
    plan.in.disabled = 1'b0;
    plan.in.off = 1'b0;
    plan.in.dt = 1'b0;
    plan.in.erl = 16'sh0600;
    plan.in.erle = 16'sh1E00;
    return plan;
  endfunction

  // Follow each held run, in which no sample qualifies and bg stays put until ps is within 3 dB
  function automatic void watch_held(int index, plan_t plan, background_t prior,
                                     mh_ref_nlp_out_t out);
    int channel;
    longint unsigned ps;
    longint unsigned bound_bg;
    channel = rule_channel[index];
    if (plan.in.missing || !out.far_quiet) return;
    ps = model[channel].ps;

    // A snap tests the bound on base
    bound_bg = record_snap[channel] ? model[channel].bg : prior.bg;
    if (!prior.held && model[channel].held) begin
      held_open[index] = 1'b1;
      held_bg[index] = model[channel].bg;
      holds_opened++;
      if (out.qualified) fail($sformatf("channel %0d: the sample that set held qualified", channel));
      if (ps <= 8 * bound_bg && !(prior.fit && prior.seen >= SettleSamples &&
                                  (ps >> 14) > prior.fit_level))
        fail($sformatf("channel %0d: held set by a sample %.2f dB above bg, below both bounds",
                       channel, db_of(ps, bound_bg)));
    end else if (held_open[index] && model[channel].held && record_snap[channel]) begin
      held_bg[index] = model[channel].bg;
    end else if (held_open[index] && model[channel].held) begin
      if (out.qualified) fail($sformatf("channel %0d: a held sample qualified", channel));
      if (model[channel].bg != held_bg[index]) begin
        fail($sformatf("channel %0d: bg moved from %0d to %0d over held samples", channel,
                       held_bg[index], model[channel].bg));
      end
      if (ps <= 2 * held_bg[index] && ps <= 8 * held_bg[index] &&
          !(prior.fit && prior.seen >= SettleSamples && (ps >> 14) > prior.fit_level))
        fail($sformatf("channel %0d: still held with ps %.2f dB above bg", channel,
                       db_of(ps, held_bg[index])));
    end else if (held_open[index]) begin
      held_open[index] = 1'b0;
      if (prior.seen < SeedSamples) begin
        holds_ended_by_seed++;
      end else if (model[channel].fall) begin
        holds_ended_by_fall++;
      end else begin
        holds_released++;
        if (ps > 2 * held_bg[index]) begin
          fail($sformatf("channel %0d: held released with ps %.2f dB above bg", channel,
                         db_of(ps, held_bg[index])));
        end
      end
      if (!out.qualified) fail($sformatf("channel %0d: the sample that released held did not qualify",
                                         channel));
    end
  endfunction

  // Speech that a seed takes on the run channel, far-end talk, and the run after it
  function automatic void note_run(int index, plan_t plan, background_t prior,
                                   mh_ref_nlp_out_t out, longint seeds_before);
    int channel;
    int kind;
    bit seeded;
    bit first_seed;
    channel = rule_channel[index];
    seeded = model[channel].drop_seeds != seeds_before;
    first_seed = run_seed_open && !plan.in.missing;
    if (seeded) run_seed_open = 1'b1;
    else if (!plan.in.missing) run_seed_open = 1'b0;

    // Check the fit bound on the speech, which is waived in the settling samples and with no fit
    if (rule_step[index] == StepSpeech && out.far_quiet && prior.seen >= SeedSamples) begin
      if (rule_part == PartAboveFit && prior.seen < SettleSamples && !out.qualified)
        fail($sformatf("channel %0d: speech held in the settling samples", channel));
      if (rule_part == PartAboveFit && prior.seen >= SettleSamples && out.qualified)
        fail($sformatf("channel %0d: speech %.1f dB above the fit qualified after the settling samples",
                       channel, db_of(model[channel].ps, prior.fit_level << FitShift)));
      if (rule_part == PartNoFit && !out.qualified)
        fail($sformatf("channel %0d: speech held with no fit in effect", channel));
    end
    if (rule_part == PartNoFit && !model[channel].fresh && model[channel].fit &&
        rule_step[index] != StepIdle)
      fail($sformatf("channel %0d: a fit is in effect after a restart with every refit skipped",
                     channel));
    if (rule_part == PartAboveFit && model[channel].fit_level != part_fit_level)
      fail($sformatf("channel %0d: the fit changed with every refit skipped", channel));

    // Count the run samples by what they are below
    if (record_drop[channel] && !plan.in.missing) begin
      kind = (record_below_bg[channel] && record_below_fit[channel]) ? SourceBoth :
          record_below_bg[channel] ? SourceBg : SourceFit;
      run_samples[index][kind]++;
      if (prior.fit_level == 0) run_unfitted[index] = 1'b1;
      else run_fitted[index] = 1'b1;
    end
    if (prior.low > 0 && plan.in.missing) run_held_missing = 1'b1;
    if (prior.low > 0 && !plan.in.missing && !out.far_quiet) run_held_far = 1'b1;
    if (rule_step[index] == StepRun && run_burst && prior.low > 0 && out.far_quiet &&
        model[channel].low == 0)
      runs_broken_by_speech++;

    // End the run
    if (seeded) begin
      if (prior.low != run_of(index) - 1 || model[channel].low != 0)
        fail($sformatf("channel %0d: model started a seed from low %0d and left low at %0d",
                       channel, prior.low, model[channel].low));
      if (run_held_far) seeds_through_far++;
      if (run_held_missing) seeds_through_missing++;
      if (out.closed) closes_on_run_end++;
      end_run(index, 1'b1);
    end else if (!model[channel].fresh && model[channel].low == 0) begin
      end_run(index, 1'b0);
    end
    if (first_seed && out.closed) closes_on_first_seed++;
    if (seeded || first_seed || model[channel].low == 0) begin
      run_held_far = 1'b0;
      run_held_missing = 1'b0;
    end

    // Move the step on
    case (rule_step[index])
      StepSpeech: begin
        if (settled(channel) && rule_left[index] > 0) rule_left[index]--;
        if (settled(channel) && rule_left[index] == 0) begin
          if (rule_part == PartBreaks && run_cycle == 3) begin
            if (model[channel].fit && (model[channel].fit_level << FitShift) * 4 >= model[channel].bg)
              rule_done[index] = 1'b1;
          end else begin
            rule_step[index] = StepTalk;
            rule_left[index] = (rule_part == PartBelowFit) ? draw_range(1, 20) : draw_range(10, 40);
          end
        end
      end
      StepTalk: begin
        if (--rule_left[index] == 0) begin
          if (rule_part == PartBreaks) start_run(index, run_cycle + 1);
          else start_run(index, BreakNone);
        end
      end
      StepRun: begin
        if (run_break == BreakRestart && rule_restart[index]) begin
          runs_restarted++;
          run_cycle++;
          start_speech(index, 40, 160);
        end else if (run_break == BreakSpeech ? first_seed : seeded) begin
          if (rule_part != PartBreaks) begin
            rule_done[index] = 1'b1;
            rule_step[index] = StepIdle;
          end else if (run_cycle == 0) begin
            run_cycle++;
            start_speech(index, 40, 160);
          end else begin
            run_cycle++;
            rule_step[index] = StepAfter;
            rule_left[index] = draw_range(150, 300);
          end
        end
      end
      StepAfter: begin
        if (--rule_left[index] == 0) begin
          rule_step[index] = StepTail;
          rule_left[index] = draw_range(40, 120);
        end
      end
      StepTail: begin
        if (--rule_left[index] == 0) begin
          rule_restart[index] = 1'b1;
          start_speech(index, 40, 160);
        end
      end
      StepSilence: begin
        if (out.far_quiet && model[channel].seen == 0) start_speech(index, 40, 160);
      end
      StepIdle: begin
        if (rule_part == PartFitBackground && !rule_done[index]) begin
          if (!settled(channel)) settled_installs = model[channel].installs;
          else if (model[channel].installs >= settled_installs + 2) rule_done[index] = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  // Stale channels, with a background that rises by 20 dB right after the seed
  function automatic void note_stale(int index, plan_t plan, background_t prior,
                                     mh_ref_nlp_out_t out, longint seeds_before);
    int channel;
    int limit;
    channel = rule_channel[index];
    limit = limit_of(index);
    case (rule_step[index])
      StepWait: begin
        if (rule_impulse[index]) begin
          if (out.qualified) fail($sformatf("channel %0d: the sample 40 times the background qualified",
                                            channel));
          if (!model[channel].away)
            fail($sformatf("channel %0d: the sample 40 times the background started no excursion",
                           channel));
          rule_step[index] = StepRise;
          rule_gain[index] = 10.0;
          stale_count[index] = 1;
          stale_bg[index] = prior.bg;
          stale_holds_due[index] = 2;
        end
      end
      StepRise: begin
        if (plan.in.missing) begin
          stale_missing_records[index]++;
        end else if (!out.far_quiet) begin
          stale_far_records[index]++;
        end else begin
          stale_count[index]++;
          if (out.qualified)
            fail($sformatf("channel %0d: a sample qualified %0d samples into a stale run", channel,
                           stale_count[index]));
          if (model[channel].bg != stale_bg[index])
            fail($sformatf("channel %0d: bg moved from %0d to %0d in a stale run", channel,
                           stale_bg[index], model[channel].bg));
        end

        // Lay far-end activity over the first third and missing samples over the second
        if (stale_hold_left[index] == 0 && stale_holds_due[index] > 0 &&
            stale_count[index] >= (3 - stale_holds_due[index]) * limit / 3 - 100) begin
          stale_hold_far[index] = stale_holds_due[index] == 2;
          stale_hold_left[index] = stale_hold_far[index] ? draw_range(5, 40) : draw_range(1, 6);
          stale_holds_due[index]--;
        end

        // The seed starts on exactly the far-quiet sample that brings the count to its limit
        if (out.far_quiet && !plan.in.missing) begin
          if (stale_count[index] == limit) begin
            if (model[channel].seen != 0 || model[channel].stale_seeds != seeds_before + 1)
              fail($sformatf("channel %0d: no seed after %0d far-quiet samples with none qualifying",
                             channel, limit));
            stale_seeded[index] = 1'b1;
            rule_step[index] = StepAfter;
            rule_left[index] = draw_range(150, 300);
          end else if (model[channel].seen == 0) begin
            fail($sformatf("channel %0d: seed after %0d of %0d far-quiet samples with none qualifying",
                           channel, stale_count[index], limit));
            rule_step[index] = StepAfter;
            rule_left[index] = draw_range(150, 300);
          end
        end
      end
      // Once the settling samples are over, lower the background to 4 dB above its level before
      // the excursion. The seed took the excursion, and bg follows ps too slowly to stay within
      // 9 dB of it, so bg falls back to base. The first fall meets a rise to 18 dB, which starts
      // the seed again at its end. The second fall ends with ps 4 dB above base.
      StepAfter: begin
        if (plan.subframe == 1'b0 && settled(channel) && --rule_left[index] == 0) begin
          rule_step[index] = StepLower;
          rule_gain[index] = 10.0 ** (4.0 / 20.0);
          rule_left[index] = LowerFrames;
        end
      end
      StepLower: begin
        if (!stale_fell[index] && model[channel].fall) begin
          stale_fell[index] = 1'b1;
          rule_step[index] = StepRaise;
          rule_gain[index] = 10.0 ** (18.0 / 20.0);
          rule_left[index] = LowerFrames;
        end else if (stale_fell[index] && !stale_timed_out[index] && prior.fall &&
                     !model[channel].fall) begin
          stale_timed_out[index] = model[channel].away && model[channel].seen != 0;
          rule_left[index] = draw_range(60, 120);
        end else if (plan.subframe == 1'b0 && --rule_left[index] == 0) begin
          rule_step[index] = StepTail;
          rule_left[index] = draw_range(40, 120);
        end
      end
      StepRaise: begin
        if (prior.fall && !model[channel].fall) begin
          stale_again[index] = model[channel].away && model[channel].taken &&
              model[channel].seen == 0;
          rule_step[index] = StepAfter;
          rule_left[index] = draw_range(150, 300);
        end else if (plan.subframe == 1'b0 && --rule_left[index] == 0) begin
          rule_step[index] = StepAfter;
          rule_left[index] = draw_range(150, 300);
        end
      end
      StepTail: begin
        if (plan.subframe == 1'b0 && --rule_left[index] == 0) begin
          rule_step[index] = StepIdle;
          rule_done[index] = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  // Boundary channel, with the end of the trial samples, a run 9 dB down and bursts of speech
  function automatic void note_boundary(int index, plan_t plan, background_t prior,
                                        mh_ref_nlp_out_t out, longint seeds_before);
    int channel;
    longint unsigned level;
    real down;
    bit below;
    channel = rule_channel[index];
    level = (prior.bg > (prior.fit_level << FitShift)) ? prior.bg :
        prior.fit_level << FitShift;
    down = -db_of(model[channel].ps, level);

    // Count a sample in the run 3 dB down on trial samples and 9 dB down after them
    if ((rule_step[index] == StepDip || rule_step[index] == StepDeep) && out.far_quiet &&
        prior.seen >= SeedSamples) begin
      if (prior.seen < TrialSamples) below = 2 * model[channel].ps < level;
      else below = 8 * model[channel].ps < level;
      // The sample that completes the run starts the seed, which clears low
      if (model[channel].low != ((below && prior.low + 1 < run_of(index)) ? prior.low + 1 : 0))
        fail($sformatf("channel %0d: a sample %.2f dB down at seen %0d took low from %0d to %0d",
                       channel, down, prior.seen, prior.low, model[channel].low));
    end

    // Take the last trial sample and the first one after it 3 to 9 dB down
    if (rule_step[index] == StepDip && out.far_quiet) begin
      if (prior.seen == TrialSamples - 1) begin
        boundary_trial_seen = 1'b1;
        if (model[channel].low != prior.low + 1)
          fail($sformatf("channel %0d: the last trial sample, %.2f dB down, did not count in the run",
                         channel, down));
        if (down < 3.0 || down > 9.0)
          fail($sformatf("channel %0d: the last trial sample is %.2f dB down, outside 3 to 9 dB",
                         channel, down));
      end
      if (prior.seen == TrialSamples && !boundary_after_seen) begin
        boundary_after_seen = 1'b1;
        if (model[channel].low != 0)
          fail($sformatf("channel %0d: the first sample after the trial samples, %.2f dB down, counted in the run",
                         channel, down));
        if (down < 3.0 || down > 9.0)
          fail($sformatf("channel %0d: the first sample after the trial samples is %.2f dB down, outside 3 to 9 dB",
                         channel, down));
      end
      if (prior.seen == TrialSamples) begin
        saturated_records++;
        if (model[channel].seen != TrialSamples)
          fail($sformatf("channel %0d: seen left %0d with no seed start", channel, TrialSamples));
      end
    end

    case (rule_step[index])
      StepWait: begin
        if (!model[channel].fresh && model[channel].seen >= TrialSamples - 150) begin
          rule_step[index] = StepDip;
          rule_gain[index] = 10.0 ** (-7.0 / 20.0);
          rule_left[index] = 300;
        end
      end
      StepDip: begin
        if (model[channel].seen == TrialSamples && plan.subframe == 1'b0) rule_left[index]--;
        if (model[channel].seen < TrialSamples - 150 && !model[channel].fresh) begin
          fail($sformatf("channel %0d: seed started in the dip at the end of the trial samples",
                         channel));
          rule_step[index] = StepDeep;
        end
        if (rule_left[index] == 0) begin
          rule_step[index] = StepDeep;
          rule_gain[index] = 10.0 ** (-35.0 / 20.0);
        end
      end
      StepDeep: begin
        if (model[channel].drop_seeds != seeds_before) begin
          if (prior.seen != TrialSamples)
            fail($sformatf("channel %0d: the run after the 30 dB fall ended with seen at %0d",
                           channel, prior.seen));
          rule_step[index] = StepSettle;
        end
      end
      StepSettle: begin
        if (settled(channel)) begin
          rule_step[index] = StepPause;
          rule_left[index] = draw_range(170, 260);
          rule_speech[index] = 10.0 * rule_level[index] * rule_gain[index];
          bursts_left = Bursts;
        end
      end
      StepPause: begin
        if (plan.subframe == 1'b0 && rule_left[index] > 0) rule_left[index]--;
        if (rule_left[index] == 0 && bursts_left == 0) begin
          // SMOOTH 0 would keep base at bg, so the rise waits for a setting that lets bg lag
          if (active_cfg[channel].background[7:0] >= 8'd8) begin
            rule_step[index] = StepLift;
            rule_gain[index] = rule_gain[index] * 10.0 ** (6.0 / 20.0);
            rule_left[index] = LiftFrames;
          end
        end else if (rule_left[index] == 0 && settled(channel)) begin
          rule_step[index] = StepBurst;
          rule_left[index] = draw_range(20, 60);
          bursts_left--;
        end
      end
      StepBurst: begin
        if (plan.subframe == 1'b0 && --rule_left[index] == 0) begin
          rule_step[index] = StepPause;
          rule_left[index] = draw_range(170, 260);
        end
      end

      // Raise the background by 6 dB, which starts an excursion that qualifies and holds no
      // sample, then lay far-end talk over more than two blocks of it, so that a block closes in
      // the excursion with no qualifying or held sample. bg follows the rise, and once 31 blocks
      // have counted, the background drops 3 dB below its level before the rise, which ends
      // the excursion and sets bg back to base.
      StepLift: begin
        if (model[channel].away || (plan.subframe == 1'b0 && --rule_left[index] == 0)) begin
          if (!model[channel].away || model[channel].held)
            fail($sformatf("channel %0d: a rise of 6 dB started no excursion, or held a sample",
                           channel));
          rule_step[index] = StepTalk;
          rule_left[index] = draw_range(200, 300);
        end
      end
      StepTalk: begin
        if (plan.subframe == 1'b0 && --rule_left[index] == 0) begin
          rule_step[index] = StepHold;
          rule_left[index] = HoldFrames;
        end
      end
      StepHold: begin
        if (model[channel].span == SpanLimit && rule_left[index] > 160) rule_left[index] = 160;
        if (plan.subframe == 1'b0 && --rule_left[index] == 0) begin
          rule_step[index] = StepAfter;
          rule_gain[index] = rule_gain[index] / 10.0 ** (9.0 / 20.0);
          rule_left[index] = HoldFrames;
        end
      end
      StepAfter: begin
        if (!model[channel].away) boundary_snapped = record_snap[channel];
        if (!model[channel].away || (plan.subframe == 1'b0 && --rule_left[index] == 0)) begin
          rule_step[index] = StepTail;
          rule_left[index] = draw_range(40, 120);
        end
      end
      StepTail: begin
        if (plan.subframe == 1'b0 && --rule_left[index] == 0) begin
          rule_step[index] = StepIdle;
          rule_done[index] = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  task automatic rule_offer(int index, bit subframe);
    plan_t plan;
    background_t prior;
    longint seeds_before;
    int channel;
    channel = rule_channel[index];
    prior = background_of(channel);
    plan = rule_record(index, subframe);
    seeds_before = (index == RunIndex || index == BoundaryIndex) ? model[channel].drop_seeds :
        model[channel].stale_seeds;
    offer(plan, 2);
    rule_records++;
    watch_held(index, plan, prior, record_out[channel]);
    case (index)
      RunIndex: note_run(index, plan, prior, record_out[channel], seeds_before);
      BoundaryIndex: note_boundary(index, plan, prior, record_out[channel], seeds_before);
      default: note_stale(index, plan, prior, record_out[channel], seeds_before);
    endcase
  endtask

  // Start a part with its NLP_BACKGROUND and the first step of the run channel
  function automatic void start_part(int part);
    int channel;
    channel = rule_channel[RunIndex];
    rule_part = part;
    rule_done[RunIndex] = 1'b0;
    case (part)
      // Restart into speech with the fit of earlier speech in effect and every refit skipped
      PartNoFit: begin
        if (!model[channel].fit || model[channel].fit_level == 0)
          fail($sformatf("channel %0d: no fit of the speech in effect before the restart", channel));
        next_back = 32'hFFFF_0008;
        rule_restart[RunIndex] = 1'b1;
        start_speech(RunIndex, 40, 160);
      end
      // Restart on the background alone until its fit is in effect. SMOOTH 12 leaves the shift of
      // the trial samples after the settling samples below SMOOTH.
      PartFitBackground: begin
        next_back = 32'h0040_000C;
        rule_restart[RunIndex] = 1'b1;
        rule_step[RunIndex] = StepIdle;
        settled_installs = 0;
      end
      // Keep that fit with every refit skipped, then silence, speech in the seed it starts and
      // a run below bg alone
      PartAboveFit: begin
        next_back = 32'hFFFF_0008;
        rule_step[RunIndex] = StepSilence;
        capture_fit = 1'b1;
      end
      // SMOOTH 0 lets bg follow ps exactly, so that only the fit of the speech is above the run
      PartBelowFit: begin
        next_back = 32'h0040_0000;
        rule_restart[RunIndex] = 1'b1;
        start_speech(RunIndex, 40, 160);
      end
      default: begin
        next_back = 32'h0040_0008;
        rule_step[RunIndex] = StepIdle;
        rule_done[RunIndex] = 1'b1;
      end
    endcase
    $display("[%0d] background rules: part %0d from frame %0d of the phase, NLP_BACKGROUND 0x%08h",
             cycle, part, rule_frames, next_back);
  endfunction

  // One frame: restarts asked for, the strobe, then both rounds
  task automatic rule_frame();
    bit [31:0] restart;
    bit active[RuleChannels];
    int channel;
    restart = 32'h0;
    for (int i = 0; i < RuleChannels; i++) begin
      if (!rule_restart[i]) continue;
      channel = rule_channel[i];
      restart[channel] = 1'b1;
      rule_restart[i] = 1'b0;
      end_run(i, 1'b0);
      held_open[i] = 1'b0;
      if (i == RunIndex) run_seed_open = 1'b0;
    end
    strobe(restart, next_enable, next_gate, next_ramp, next_back, next_cng, draw_range(0, 8));

    // Take the fit that the part keeps once its first strobe has stored any fit still held
    if (capture_fit) begin
      channel = rule_channel[RunIndex];
      capture_fit = 1'b0;
      part_fit_level = model[channel].fit_level;
      if (!model[channel].fit || (part_fit_level << FitShift) > 4 * model[channel].bg ||
          4 * (part_fit_level << FitShift) < model[channel].bg)
        fail($sformatf("channel %0d: no fit of the background in effect (Bf << 11 %0d, bg %0d)",
                       channel, part_fit_level << FitShift, model[channel].bg));
    end

    // Leave a channel that has done its part without records, to save time while the stale
    // runs go on
    repeat (draw_range(0, 2)) tick();
    for (int i = 0; i < RuleChannels; i++) begin
      active[i] = !rule_done[i] || (i == RunIndex && rule_part != PartFinish);
      if (active[i]) rule_offer(i, 1'b0);
    end
    for (int i = 0; i < RuleChannels; i++)
      if (active[i] && wideband[rule_channel[i]]) rule_offer(i, 1'b1);
    rule_frames++;
    if (rule_done[RunIndex] && rule_part < PartFinish) start_part(rule_part + 1);
  endtask

  function automatic bit rules_done();
    if (rule_part != PartFinish) return 1'b0;
    for (int i = 0; i < RuleChannels; i++) if (!rule_done[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string run_kinds();
    return $sformatf(
        "runs below bg alone %0d (%0d seeded), below Bf << 11 alone %0d (%0d seeded), mixed %0d (%0d seeded)",
        runs_of[SourceBg], seeds_of[SourceBg], runs_of[SourceFit], seeds_of[SourceFit],
        runs_of[SourceBoth], seeds_of[SourceBoth]);
  endfunction

  task automatic phase_rules();
    bit [31:0] restart;
    int channel;

    // Take every other channel off the bus, and restart the rule channels
    restart = 32'h0;
    next_enable = 32'h0;
    for (int c = 0; c < NUM_CHANNELS; c++) enabled[c] = 1'b0;
    for (int i = 0; i < RuleChannels; i++) begin
      channel = (NUM_CHANNELS > RuleChannels) ? (i * NUM_CHANNELS) / RuleChannels + 3 : i;
      rule_channel[i] = channel;
      enabled[channel] = 1'b1;
      wideband[channel] = (i >= RuleChannels / 2);
      disabled[channel] = 1'b0;
      nlp_off[channel] = 1'b0;
      rule_gain[i] = 1.0;
      rule_restart[i] = 1'b0;
      rule_done[i] = 1'b0;
      rule_step[i] = StepWait;
      rule_left[i] = 0;
      held_open[i] = 1'b0;
      stale_count[i] = 0;
      stale_hold_left[i] = 0;
      stale_holds_due[i] = 0;
      stale_far_records[i] = 0;
      stale_missing_records[i] = 0;
      stale_seeded[i] = 1'b0;
      stale_fell[i] = 1'b0;
      stale_again[i] = 1'b0;
      stale_timed_out[i] = 1'b0;
      clear_run(i);
      restart[channel] = 1'b1;
      next_enable[channel] = 1'b1;
    end
    rule_level[RunIndex] = 10.0 ** (real'(draw_range(100, 130)) / 100.0);
    rule_speech[RunIndex] = real'(draw_range(3000, 5000));
    rule_level[StaleNarrowIndex] = real'(draw_range(100, 300));
    rule_level[StaleWideIndex] = real'(draw_range(100, 300));
    rule_level[BoundaryIndex] = real'(draw_range(300, 1000));
    for (int i = 0; i < Sources; i++) begin
      runs_of[i] = 0;
      seeds_of[i] = 0;
    end
    seeds_bg_fitted = 0;
    seeds_bg_unfitted = 0;
    seeds_through_far = 0;
    seeds_through_missing = 0;
    runs_restarted = 0;
    runs_broken_by_speech = 0;
    closes_on_run_end = 0;
    closes_on_first_seed = 0;
    aim_holds = 0;
    holds_opened = 0;
    holds_released = 0;
    holds_ended_by_seed = 0;
    holds_ended_by_fall = 0;
    bursts_left = 0;
    boundary_trial_seen = 1'b0;
    boundary_after_seen = 1'b0;
    boundary_snapped = 1'b0;
    saturated_records = 0;
    capture_fit = 1'b0;
    rule_frames = 0;
    rule_records = 0;
    run_cycle = 0;
    run_burst = 1'b0;
    run_seed_open = 1'b0;
    start_speech(RunIndex, 40, 160);

    // Use the reset settings with a fast attack, so that gated records play the fitted noise,
    // and quick results, because the stale runs need 16,383 far-quiet samples
    next_gate = 32'h0400_1200;
    next_ramp = 32'h0800_4000;
    next_back = 32'h0040_0008;
    result_budget = RuleResultBudget;
    rule_part = PartBreaks;
    strobe(restart, next_enable, next_gate, next_ramp, next_back, next_cng, 0);
    while (!rules_done() && rule_frames < RuleFrameLimit) begin
      rule_frame();
      if (rule_frames % 1000 == 0) progress($sformatf("background rules, part %0d", rule_part));
    end
    result_budget = ResultBudget;
    if (!rules_done())
      fail($sformatf("background rules: part %0d and channels %0d%0d%0d%0d not done in %0d frames",
                     rule_part, rule_done[0], rule_done[1], rule_done[2], rule_done[3],
                     RuleFrameLimit));
    progress($sformatf("background rules, %0d frames", rule_frames));
    $display("[%0d] background rules: %s", cycle, run_kinds());
  endtask

  task automatic run_nlp();
    int scale;

    // Fewer frames per channel when every frame carries many records
    scale = (NUM_CHANNELS <= 4) ? 4 : 1;

    // Reset, then a strobe in the first cycle after it
    apply_reset(4);
    for (int f = 0; f < 2; f++) begin
      strobe(32'h0, next_enable, next_gate, next_ramp, next_back, next_cng, 0);
    end
    progress("reset and first strobes");

    // Register defaults, the reciprocal stalled only by the step computation. Channel 0 starts
    // with a silent background, so that a block with R[0] = 0 closes.
    back_kind[0] = BackSilent;
    talk[0] = TalkQuiet;
    talk_left[0] = 250;
    phase_traffic("default settings", 400 * scale, 8, 0);

    // Random settings, channel changes and a stalled reciprocal
    default_config = 1'b0;
    ready_policy = ReadyRandom;
    toggle_permille = 10;
    store_restart_permille = 300;
    phase_traffic("random settings", 300 * scale, 30, 20);
    store_restart_permille = 0;

    // Resets inside frames and refits
    for (int k = 0; k < 4; k++) begin
      reset_in_frame(draw_range(3, 600));
      phase_traffic("after a reset", 90, 10, 10);
    end

    // Many missing samples and quick records
    missing_permille = 300;
    ready_policy = ReadyStep;
    phase_traffic("missing samples", 100 * scale, 0, 10);
    missing_permille = 20;
    default_config = 1'b1;
    next_gate = 32'h0400_1200;
    next_ramp = 32'h0800_0200;
    next_back = 32'h0040_0008;
    phase_traffic("default settings again", 100 * scale, 8, 0);

    // A white background on channel 0 and then silence, so that a block with R[0] = 0 is refit
    // from the average. The dips of a coloured one would start trial runs, and the seed of each
    // starts the average again. At this level a full-scale sample stays within 9 dB of bg, so it
    // holds no samples and every block of the background can start the average. The background
    // lasts past the 1,023 settling samples after the restart, because a block that holds one
    // starts the average again.
    toggle_permille = 0;
    enabled[0] = 1'b1;
    disabled[0] = 1'b0;
    back_kind[0] = BackWhite;
    back_level[0] = 3000.0;
    talk[0] = TalkQuiet;
    talk_left[0] = 1500;

    // Restart channel 0 at an extra strobe, so that bg is seeded from the new background. An old
    // bg far below it would hold every sample until the stale limit, so that no sample of either
    // phase would qualify.
    strobe(32'h1, next_enable, next_gate, next_ramp, next_back, next_cng, 0);
    phase_traffic("background before silence", 1200, 8, 0);
    back_kind[0] = BackSilent;
    phase_traffic("silence", 260, 8, 0);

    // A fast attack and few restarts, so that gated records play fitted noise
    next_ramp = 32'h0800_4000;
    toggle_permille = 1;
    phase_traffic("fast attack", 250 * scale, 8, 0);

    // Zero steps, which switch in one sample, and MIN_QUALIFY set to the count of the block
    // that the next frame closes, or one above it
    next_gate = 32'h0000_1200;
    next_ramp = 32'h0000_0000;
    toggle_permille = 1;
    qualify_edges = 1'b1;
    phase_traffic("zero steps and qualifying edges", 150 * scale, 8, 0);
    qualify_edges = 1'b0;

    // Speech, far-end talk, runs, held samples and stale runs on four channels
    phase_rules();

    // Drain
    strobe(32'h0, next_enable, next_gate, next_ramp, next_back, next_cng, 0);
    repeat (RefitBudget + 10) tick();
    if (refit_fd != 0) $fclose(refit_fd);

    // Corners the run must have reached
    $display("records %0d: missing %0d, disabled %0d, off %0d, gated %0d, full comfort noise %0d",
             records_checked, records_missing, records_disabled, records_off, records_gated,
             records_full_noise);
    $display("ramping %0d, fading %0d, qualified %0d, close then subframe 1 in a frame %0d",
             records_ramping, records_fading, records_qualified, close_same_frame);
    $display("records with fitted comfort noise in Sout %0d", records_noise_heard);
    $display("refits: skipped %0d, flat with no average %0d, flat after a rejected step %0d, fitted %0d",
             refit_outcomes[FitSkipped], refit_outcomes[FitZero], refit_outcomes[FitRejected],
             refit_outcomes[FitAccepted]);
    $display("averages: %0d started, %0d folds, %0d refits of R[0] = 0 from the average, %0d restarts of a channel with one",
             refit_starts, refit_folds, refit_average_only, shaped_restarts);
    $display("%s", seed_figures(0, NUM_CHANNELS));
    $display("reciprocals %0d (%0d stalled cycles), restarts %0d, resets %0d, frames %0d",
             recip_requests, recip_stalled, restarts, resets, frames);
    $display("longest rec_taken to Sout %0d cycles, longest refit alone %0d cycles after its record",
             longest_sout, longest_refit);
    $display("refits timed alone against %0d cycles %0d, the longest %0d cycles after its record",
             RefitBound, refits_alone, longest_step_refit);
    if (records_checked == 0) fail("no record checked");
    if (records_gated == 0 || records_full_noise == 0) fail("the gate never closed fully");
    if (records_ramping == 0 || records_fading == 0) fail("no ramp or fade was seen");
    if (records_missing == 0 || records_disabled == 0 || records_off == 0)
      fail("missing, disabled or off records never ran");
    if (refit_outcomes[FitAccepted] == 0) fail("no refit succeeded");
    if (records_noise_heard < 100) fail("fitted comfort noise reached Sout in fewer than 100 records");
    if (refit_outcomes[FitSkipped] == 0) fail("no refit was skipped for too few samples");
    if (refit_outcomes[FitZero] == 0) fail("no block with R[0] = 0 closed on an empty average");
    if (refit_average_only == 0) fail("no block with R[0] = 0 was refit from the average");
    if (refit_folds == 0) fail("no block was folded into an average");
    if (shaped_restarts == 0) fail("no channel with an average was restarted");
    if (recip_requests == 0) fail("the reciprocal port was never used");
    if (refits_alone == 0) fail("no refit ended with no record after it");
    $display("background rules: %0d frames, %0d records, %s", rule_frames, rule_records,
             run_kinds());
    $display("background rules: seeded runs below bg alone with Bf nonzero %0d and with no fit %0d, through far-end activity %0d, through missing samples %0d",
             seeds_bg_fitted, seeds_bg_unfitted, seeds_through_far, seeds_through_missing);
    $display("background rules: runs broken by speech %0d, restarted %0d, blocks closed on the 511th run sample %0d and on the first seed sample after it %0d, %0d records held for them",
             runs_broken_by_speech, runs_restarted, closes_on_run_end, closes_on_first_seed,
             aim_holds);
    $display("background rules: held runs %0d, released within 3 dB %0d, ended by a seed %0d, ended by a fall %0d, %0d records at seen 16383 after the trial samples",
             holds_opened, holds_released, holds_ended_by_seed, holds_ended_by_fall,
             saturated_records);
    $display("background rules: channel %0d, bg set back to base at the end of an excursion of 31 blocks %0d",
             rule_channel[BoundaryIndex], boundary_snapped);
    for (int i = StaleNarrowIndex; i <= StaleWideIndex; i++) begin
      $display("background rules: channel %0d, stale run of %0d far-quiet samples %s, %0d records of far-end activity and %0d missing in it",
               rule_channel[i], stale_count[i], stale_seeded[i] ? "seeded" : "not seeded",
               stale_far_records[i], stale_missing_records[i]);
      $display("background rules: channel %0d, after the seed: fall to base %0d, seed started again at its end %0d, fall ended after run samples %0d",
               rule_channel[i], stale_fell[i], stale_again[i], stale_timed_out[i]);
    end
    for (int i = 0; i < RuleChannels; i++) begin
      $display("background rules: channel %0d, seeds from trial runs %0d, from runs 9 dB down %0d, from the stale limit %0d, blocks with a seed sample %0d",
               rule_channel[i], model[rule_channel[i]].trial_drop_seeds,
               model[rule_channel[i]].deep_drop_seeds, model[rule_channel[i]].stale_seeds,
               model[rule_channel[i]].seeded_blocks);
    end
    for (int h = 0; h < Hits; h++) $display("rule case: %s, %0d samples", hit_name(h), rule_hits[h]);
    for (int h = 0; h < Hits; h++) if (rule_hits[h] == 0) fail($sformatf("no record reached %s", hit_name(h)));
    if (seeds_of[SourceBg] == 0) fail("no run below bg alone started a seed");
    if (seeds_of[SourceFit] == 0) fail("no run below the level of the fit alone started a seed");
    if (seeds_of[SourceBoth] == 0) fail("no run below both bg and the level of the fit started a seed");
    if (seeds_bg_fitted == 0)
      fail("no run below bg alone started a seed while a fit with Bf nonzero was in effect");
    if (seeds_bg_unfitted == 0) fail("no run below bg alone started a seed with no fit in effect");
    if (seeds_through_far == 0) fail("no run went on to a seed through far-end activity");
    if (seeds_through_missing == 0) fail("no run went on to a seed through a missing sample");
    if (runs_broken_by_speech == 0) fail("no run was broken by speech");
    if (runs_restarted == 0) fail("no channel was restarted in a run");
    if (closes_on_run_end == 0) fail("no block closed on the 511th run sample");
    if (closes_on_first_seed == 0) fail("no block closed on the first seed sample after a run");
    if (holds_released == 0 || holds_ended_by_seed == 0)
      fail("no held run was released within 3 dB, or none ended at a seed");
    for (int i = StaleNarrowIndex; i <= StaleWideIndex; i++) begin
      if (!stale_seeded[i] || stale_far_records[i] == 0 || stale_missing_records[i] == 0)
        fail($sformatf("channel %0d: no stale run held by far-end activity and missing samples reached its seed",
                       rule_channel[i]));
      if (!stale_fell[i] || !stale_again[i] || !stale_timed_out[i])
        fail($sformatf("channel %0d: the background after the stale seed did not fall to base, start the seed again and end a fall",
                       rule_channel[i]));
    end
    if (!boundary_trial_seen || !boundary_after_seen)
      fail("the boundary channel never reached the end of its trial samples in the dip");
    if (!boundary_snapped)
      fail("the boundary channel did not set bg back to base at the end of an excursion of 31 blocks");
    $display("port timing checked on %0d records, %0d sixth-order refits and %0d fit stores, %0d of them against a restart",
             timing_checked, exact_refits, stores_checked, restarts_in_store);
    $display("results in the cycle of rec_taken: far %0d, detector %0d, tone %0d",
             results_at_take[0], results_at_take[1], results_at_take[2]);
    $display("gate decisions at the threshold %0d, one below it %0d, ERL + ERLE beyond 16 bits %0d",
             at_threshold, below_threshold, sum_beyond_16_bits);
    if (exact_refits == 0 || stores_checked == 0) fail("no sixth-order refit or fit store was timed");
    if (restarts_in_store == 0) fail("no restart met the store of a held fit");
    $display("refits with count at MIN_QUALIFY %0d, one below it %0d",
             qualify_at_min, qualify_below_min);
    $display("weights moved with a zero step: FADE %0d, ATTACK %0d, RELEASE %0d",
             zero_step_moves[0], zero_step_moves[1], zero_step_moves[2]);
    if (qualify_at_min == 0 || qualify_below_min == 0)
      fail("no block closed with its count at MIN_QUALIFY or one below");
    if (zero_step_moves[0] == 0 || zero_step_moves[1] == 0 || zero_step_moves[2] == 0)
      fail("a weight never moved with a zero step");
    if (results_at_take[0] == 0 || results_at_take[1] == 0 || results_at_take[2] == 0)
      fail("a result never came in the cycle of rec_taken");
    if (at_threshold == 0 || below_threshold == 0 || sum_beyond_16_bits == 0)
      fail("a gate decision at the threshold or beyond 16 bits was never made");
    if (expected.size() != 0) fail("Sout writes still expected at the end");
    if (refit_outcomes[FitRejected] == 0)
      $display("note: no refit was rejected by the reflection guard in this run");

    if (error_count == 0) begin
      $display("TEST nlp PASSED (%0d records, %0d cycles)", records_checked, cycle);
      $finish;
    end else begin
      $display("TEST nlp FAILED: %0d errors, first at: %s", error_count, first_error);
      $fatal(1, "nlp failed");
    end
  endtask

  // Comfort-noise level at low background levels

  localparam real CngLevelTarget = 2.0;
  localparam int MinNoiseSamples = 1000;
  localparam real FullScaleSineDbm0 = 3.14;
  localparam int CngLevels = 4;
  localparam int CngColours = 3;
  localparam int CngCases = 2 * CngLevels * CngColours;
  localparam int CngSettleFrames = 1600;
  localparam int CngMeasureFrames = 6400;
  localparam int CngFirstPause = 800;
  localparam int SpurtMin = 640;
  localparam int SpurtMax = 1280;
  localparam longint CngResultBudget = 16;

  real case_dbm0[NUM_CHANNELS];
  real case_pole[NUM_CHANNELS];
  real case_rms[NUM_CHANNELS];
  bit spurt_on[NUM_CHANNELS];
  int spurt_left[NUM_CHANNELS];
  bit cng_measuring;
  real back_power[NUM_CHANNELS];
  longint back_count[NUM_CHANNELS];
  real noise_power[NUM_CHANNELS];
  longint noise_count[NUM_CHANNELS];
  longint noise_saturated[NUM_CHANNELS];
  real fit_power[NUM_CHANNELS];
  real played_level[NUM_CHANNELS];
  longint fit_installs[NUM_CHANNELS];

  function automatic real level_of_case(int index);
    case (index)
      0: return -80.0;
      1: return -70.0;
      2: return -60.0;
      default: return -40.0;
    endcase
  endfunction

  function automatic real pole_of_case(int index);
    case (index)
      0: return 0.99;
      1: return 0.9;
      default: return 0.0;
    endcase
  endfunction

  function automatic real power_dbm0(real power);
    if (power <= 0.0) return -999.0;
    return 10.0 * $log10(power / (32768.0 * 32768.0 / 2.0)) + FullScaleSineDbm0;
  endfunction

  function automatic shortint round16(real value);
    return clamp16((value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5));
  endfunction

  // One-pole low-pass background with unit power, white for a zero pole
  function automatic real lowpass_background(int channel);
    real pole;
    pole = case_pole[channel];
    back_state[channel][0] = pole * back_state[channel][0] + $sqrt(1.0 - pole * pole) * gauss();
    return case_rms[channel] * back_state[channel][0];
  endfunction

  // Far-end spurts and pauses of 80 to 160 ms, counted in frames
  function automatic void next_spurt(int channel);
    if (spurt_left[channel] > 0) begin
      spurt_left[channel]--;
      return;
    end
    spurt_on[channel] = !spurt_on[channel];
    spurt_left[channel] = draw_range(SpurtMin, SpurtMax) - 1;
  endfunction

  // Background alone in e(n), and a combined loss that gates while the far end talks
  function automatic plan_t cng_record(int channel, bit subframe);
    plan_t plan;
    real value;
    value = lowpass_background(channel);
    if (cng_measuring) begin
      back_power[channel] += value * value;
      back_count[channel]++;
    end

    // Note the level of every installed fit before the record can close another block
    if (model[channel].installs != fit_installs[channel]) begin
      fit_installs[channel] = model[channel].installs;
      played_level[channel] = real'(model[channel].pending_fit.level) / 4096.0;
    end

    plan.channel = channel;
    plan.subframe = subframe;
    plan.wideband = wideband[channel];
    plan.in.wideband = wideband[channel];
    plan.in.e = round16(value);
    plan.in.d = plan.in.e;
    plan.in.disabled = 1'b0;
    plan.in.missing = 1'b0;
    plan.in.off = 1'b0;
    plan.in.far = spurt_on[channel];
    plan.in.dt = 1'b0;
    plan.in.erl = 16'sh0600;
    plan.in.erle = 16'sh1E00;
    return plan;
  endfunction

  // Comfort noise on Sout where the residual weight is zero and a fit is in use
  function automatic void measure_sout(int channel, mh_ref_nlp_out_t out, shortint data);
    if (!cng_measuring || out.w != 0 || !out.fit) return;
    noise_power[channel] += real'(data) * real'(data);
    noise_count[channel]++;
    fit_power[channel] += played_level[channel];
    if (data == 16'sh7fff || data == 16'sh8000) noise_saturated[channel]++;
  endfunction

  task automatic cng_frames(int count, string label);
    for (int f = 1; f <= count; f++) begin
      for (int c = 0; c < CngCases; c++) next_spurt(c);
      strobe(32'h0, next_enable, next_gate, next_ramp, next_back, next_cng, 0);
      for (int c = 0; c < CngCases; c++) offer(cng_record(c, 1'b0), 0);
      for (int c = 0; c < CngCases; c++) if (wideband[c]) offer(cng_record(c, 1'b1), 0);
      if (f % 800 == 0) progress($sformatf("%s, %0d ms of %0d", label, f / 8, count / 8));
    end
  endtask

  task automatic run_cng_level_low();
    int measure_frames;
    real background;
    real noise;
    real fitted;
    real difference;
    string band;
    string colour;
    string name;

    if (!$value$plusargs("FRAMES=%d", measure_frames)) measure_frames = CngMeasureFrames;
    if (NUM_CHANNELS < CngCases) begin
      $display("TEST cng_level_low FAILED: needs %0d channels, the build has %0d", CngCases,
               NUM_CHANNELS);
      $fatal(1, "cng_level_low needs more channels");
    end

    // Lay the cases out over the channels: bandwidth, then level, then colour
    next_enable = 32'h0;
    for (int c = 0; c < CngCases; c++) begin
      wideband[c] = (c >= CngLevels * CngColours);
      case_dbm0[c] = level_of_case((c % (CngLevels * CngColours)) / CngColours);
      case_pole[c] = pole_of_case(c % CngColours);
      case_rms[c] = 32768.0 / $sqrt(2.0) * (10.0 ** ((case_dbm0[c] - FullScaleSineDbm0) / 20.0));
      back_state[c][0] = gauss();
      spurt_on[c] = 1'b0;
      spurt_left[c] = CngFirstPause;
      back_power[c] = 0.0;
      back_count[c] = 0;
      noise_power[c] = 0.0;
      noise_count[c] = 0;
      noise_saturated[c] = 0;
      fit_power[c] = 0.0;
      played_level[c] = 0.0;
      fit_installs[c] = 0;
      next_enable[c] = 1'b1;
    end
    cng_measuring = 1'b0;
    result_budget = CngResultBudget;

    // Reset, fit the backgrounds, then measure over spurts and pauses
    apply_reset(4);
    cng_frames(CngSettleFrames, "settling");
    cng_measuring = 1'b1;
    cng_frames(measure_frames, "measuring");
    strobe(32'h0, next_enable, next_gate, next_ramp, next_back, next_cng, 0);

    // Compare the levels of every case
    for (int c = 0; c < CngCases; c++) begin
      if (case_pole[c] == 0.0) colour = "white";
      else colour = $sformatf("one pole at %.2f", case_pole[c]);
      if (wideband[c]) band = "wideband";
      else band = "narrowband";
      name = $sformatf("channel %0d, %s, %s, %.0f dBm0", c, band, colour, case_dbm0[c]);
      background = (back_count[c] > 0) ? back_power[c] / real'(back_count[c]) : 0.0;
      noise = (noise_count[c] > 0) ? noise_power[c] / real'(noise_count[c]) : 0.0;
      fitted = (noise_count[c] > 0) ? fit_power[c] / real'(noise_count[c]) : 0.0;
      difference = power_dbm0(noise) - power_dbm0(background);
      $display("%s: background %.2f dBm0, B/4096 of the fits played %.2f dBm0, comfort noise %.2f dBm0 over %0d samples, difference %.2f dB",
               name, power_dbm0(background), power_dbm0(fitted), power_dbm0(noise),
               noise_count[c], difference);
      $display("%s: refits skipped %0d, flat %0d, rejected %0d, accepted %0d, installed %0d", name,
               model[c].refits[FitSkipped], model[c].refits[FitZero],
               model[c].refits[FitRejected], model[c].refits[FitAccepted], model[c].installs);
      $display("%s: %s", name, seed_figures(c, 1));
      if (model[c].installs == 0) fail($sformatf("%s: no refit was installed", name));
      if (noise_count[c] < MinNoiseSamples) begin
        fail($sformatf("%s: only %0d comfort-noise samples with the gate closed", name,
                       noise_count[c]));
      end
      if (difference > CngLevelTarget || difference < -CngLevelTarget) begin
        fail($sformatf("%s: comfort noise %.2f dB from the background, limit %.1f dB", name,
                       difference, CngLevelTarget));
      end
      if (noise_saturated[c] != 0) begin
        fail($sformatf("%s: %0d comfort-noise samples at full scale", name, noise_saturated[c]));
      end
    end
    $display("%s", seed_figures(0, NUM_CHANNELS));
    if (records_checked == 0) fail("no record checked");
    if (expected.size() != 0) fail("Sout writes still expected at the end");

    if (error_count == 0) begin
      $display("TEST cng_level_low PASSED (%0d records, %0d cycles)", records_checked, cycle);
      $finish;
    end else begin
      $display("TEST cng_level_low FAILED: %0d errors, first at: %s", error_count, first_error);
      $fatal(1, "cng_level_low failed");
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("FRAME_BASE=%d", frame_base)) frame_base = 0;
    // Refuse a run that names no test
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (test_name == "") begin
      $display("TEST FAILED: no test named, give +TEST=nlp or +TEST=cng_level_low to mh_nlp_tb");
      $fatal(1, "no test named");
    end

    plan_state = 32'h9e37_79b9 ^ 32'(seed);
    agent_state = 32'h85eb_ca6b ^ 32'(seed * 7 + 1);
    if (plan_state == 0) plan_state = 1;
    if (agent_state == 0) agent_state = 1;
    take_state = 32'h2545_f491 ^ 32'(seed * 13 + 5);
    if (take_state == 0) take_state = 1;
    $display("mh_nlp_tb: %s, NUM_CHANNELS %0d MAX_TAPS %0d seed %0d", test_name, NUM_CHANNELS,
             MAX_TAPS, seed);
    refit_fd = 0;
    begin
      string dump_dir;
      if (test_name == "nlp" && $value$plusargs("DUMPDIR=%s", dump_dir)) begin
        refit_fd = $fopen($sformatf("%s/nlp_refit_%0d_%0d.txt", dump_dir, NUM_CHANNELS, seed), "w");
        if (refit_fd == 0) fail("cannot open the refit dump");
      end
    end

    // Testbench state never relies on initial values either
    foreach (refit_outcomes[i]) refit_outcomes[i] = 0;
    foreach (results_at_take[i]) results_at_take[i] = 0;
    foreach (zero_step_moves[i]) zero_step_moves[i] = 0;
    qualify_edges = 1'b0;
    reciprocal = new();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      model[c] = new(c, MAX_TAPS, reciprocal);
      active_cfg[c] = mh_ref_nlp_default_cfg();
      enabled[c] = (c < 8) || chance(300);
      wideband[c] = chance(500);
      talk[c] = TalkQuiet;
      talk_left[c] = draw_range(0, 200);
      tone_phase[c] = 0.0;
      disabled[c] = 1'b0;
      stepped[c] = 1'b0;
      nlp_off[c] = 1'b0;
      last_dt[c] = 1'b0;
      last_erl[c] = 0;
      last_erle[c] = 0;
      draw_background(c);
    end
    agent_reset();
    accepted = 0;
    result_budget = ResultBudget;
    cng_measuring = 1'b0;
    ready_policy = ReadyStep;
    missing_permille = 20;
    take_permille = 150;
    store_restart_permille = 0;
    toggle_permille = 2;
    default_config = 1'b1;
    next_enable = 32'hFFFF_FFFF;
    next_gate = 32'h0400_1200;
    next_ramp = 32'h0800_0200;
    next_back = 32'h0040_0008;
    next_cng = 32'h0000_0001;
    rec_offer = 1'b0;
    others_ready = 1'b1;
    frame_accept = 1'b0;
    chan_restart = 32'h0;
    freeze_reg = 32'h0;
    nlp_off_reg = 32'h0;
    at_take_far = 1'b0;
    at_take_dtd = 1'b0;
    at_take_tone = 1'b0;
    cfg_nlp_enable = 32'h0;
    cfg_nlp_gate = 32'h0400_1200;
    cfg_nlp_ramp = 32'h0800_0200;
    cfg_nlp_background = 32'h0040_0008;
    cfg_nlp_cng = 32'h0000_0001;
    scramble_record_fields();


    case (test_name)
      "nlp": run_nlp();
      "cng_level_low": run_cng_level_low();
      default: begin
        $display("TEST %s FAILED: no such test in mh_nlp_tb", test_name);
        $fatal(1, "unknown test");
      end
    endcase
  end

  // Whole-run limit
  initial begin
    #(2 * 64'd60_000_000);
    $display("TEST %s FAILED: run did not finish in 60,000,000 cycles", test_name);
    $fatal(1, "nlp timeout");
  end

endmodule
