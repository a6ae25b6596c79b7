// Nonlinear processor checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_nlp_sva #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer ADDR_W = 9
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [                31:0] chan_restart,
    input wire                        frame_accept,
    input wire                        rec_taken,
    input wire [        `MH_CH_W-1:0] rec_channel,
    input wire                        rec_subframe,
    input wire                        nlp_idle,
    input wire                        nlp_busy,
    input wire                        norm_far_valid,
    input wire                        dtd_stat_valid,
    input wire [        `MH_CH_W-1:0] dtd_stat_channel,
    input wire                        tone_done,
    input wire                        sout_wr_valid,
    input wire [        `MH_CH_W-1:0] sout_wr_channel,
    input wire                        sout_wr_subframe,
    input wire                        nlp_stat_valid,
    input wire [        `MH_CH_W-1:0] nlp_stat_channel,
    input wire                        record_busy,
    input wire                        close_now,
    input wire                        refit_start,
    input wire                        refit_busy,
    input wire                        refit_done,
    input wire                        refit_done_ok,
    input wire [        `MH_CH_W-1:0] refit_done_channel,
    input wire [        `MH_CH_W-1:0] refit_channel,
    input wire                        hold_armed,
    input wire                        lp_recip_req,
    input wire                        lp_recip_ready,
    input wire                        ram_en,
    input wire                        ram_we,
    input wire [          ADDR_W-1:0] ram_addr,
    input wire [`MH_NLP_WEIGHT_W-1:0] weight_v,
    input wire [`MH_NLP_WEIGHT_W-1:0] weight_w,
    input wire                        cfg_settled,
    input wire                        close_start,
    input wire                        storing,
    input wire [                31:0] shaped,
    input wire                        start_shaped,
    input wire                        seeded_sample,
    input wire                        excursion_step,
    input wire                        background_step,
    input wire                        seen_step,
    input wire                        shift_step,
    input wire                        held_step,
    input wire                        record_mix,
    input wire [  `MH_NLP_SEEN_W-1:0] seen,
    input wire [ `MH_NLP_STALE_W-1:0] stale,
    input wire                        held,
    input wire                        away,
    input wire                        taken,
    input wire                        fall,
    input wire [  `MH_NLP_SPAN_W-1:0] span,
    input wire                        snap,
    input wire [ `MH_NLP_POWER_W-1:0] base,
    input wire [                14:0] base_code,
    input wire [ `MH_NLP_COUNT_W-1:0] block_count,
    input wire                        far_quiet,
    input wire                        qualify,
    input wire                        drop,
    input wire                        wideband,
    input wire [ `MH_NLP_POWER_W-1:0] ps,
    input wire                        seeded,
    input wire [ `MH_NLP_POWER_W-1:0] bg,
    input wire [                 7:0] smooth,
    input wire [                 7:0] shift,
    input wire                        low_step,
    input wire [   `MH_NLP_LOW_W-1:0] low,
    input wire                        refit_accept,
    input wire [ `MH_NLP_LEVEL_W-1:0] refit_done_level,
    input wire                        store_level,
    input wire [        `MH_CH_W-1:0] store_channel,
    input wire                        record_calc,
    input wire                        record_fit,
    input wire [ `MH_NLP_LEVEL_W-1:0] record_level
);

  localparam integer ChW = `MH_CH_W;
  localparam integer WordIdxW = `MH_NLP_WORD_IDX_W;
  localparam integer Words = 1 << WordIdxW;
  localparam integer Depth = Words * NUM_CHANNELS;
  localparam integer AgeW = 8;
  localparam integer RefitAgeW = 11;
  localparam [AgeW-1:0] SoutLimit = 180;
  localparam [AgeW-1:0] FinishLimit = 200;
  localparam [AgeW-1:0] AgeMax = {AgeW{1'b1}};
  localparam [RefitAgeW-1:0] RefitLimit = 1000;
  localparam [RefitAgeW-1:0] RefitRequest = 10;
  localparam [RefitAgeW-1:0] RefitCycles = 238;
  localparam [RefitAgeW-1:0] RefitAgeMax = {RefitAgeW{1'b1}};
  localparam [`MH_NLP_WEIGHT_W-1:0] WeightOne = 17'h10000;
  localparam integer LowW = `MH_NLP_LOW_W;
  localparam integer LevelW = `MH_NLP_LEVEL_W;
  localparam integer SeenW = `MH_NLP_SEEN_W;
  localparam integer StaleW = `MH_NLP_STALE_W;
  localparam integer PowerW = `MH_NLP_POWER_W;
  localparam integer SmoothW = `MH_NLP_BACKGROUND_SMOOTH_W;
  localparam integer SilenceW = 7;
  localparam [LowW-1:0] RunNarrow = 511;
  localparam [LowW-1:0] RunWide = 1023;
  localparam [SeenW-1:0] SeenMax = 16383;
  localparam [SeenW-1:0] SeedCount = 128;
  localparam [SeenW-1:0] SettleCount = 1023;
  localparam integer TrialBase = 1007;
  localparam [StaleW-1:0] StaleMax = 16383;
  localparam integer SpanW = `MH_NLP_SPAN_W;
  localparam [SpanW-1:0] SpanMax = 31;
  localparam integer BaseBits = 9;
  localparam integer SettleShiftMax = 4;

  integer                 word;

  // Record in progress
  reg                     open_reg;
  reg                     sout_seen_reg;
  reg                     far_seen_reg;
  reg                     dtd_seen_reg;
  reg                     tone_seen_reg;
  reg     [      ChW-1:0] channel_reg;
  reg                     subframe_reg;
  reg     [     AgeW-1:0] age_reg;

  // Refit of a closed block
  reg                     refit_open_reg;
  reg     [RefitAgeW-1:0] refit_age_reg;
  reg     [RefitAgeW-1:0] refit_waited_reg;

  // Context words written since the channel's restart
  reg     [    Depth-1:0] written_reg;

  // Blocks that hold a settling sample
  reg     [         31:0] seeded_reg;

  // Level of the fit held for its strobe, and of the fit stored per channel
  reg     [   LevelW-1:0] held_level_reg;
  reg     [   LevelW-1:0] stored_level_reg     [0:31];

  // Background tests of the record, on bg before its update
  logic   [         63:0] ps_wide;
  logic   [         63:0] bg_wide;
  logic   [         63:0] level_wide;
  logic   [         63:0] run_value;
  logic                   seed_sample;
  logic                   above_bound;
  logic                   held_expected;
  logic                   drop_expected;
  logic   [     LowW-1:0] low_run;
  logic   [         63:0] base_wide;
  logic   [         63:0] base_expected;
  logic                   away_expected;
  logic                   taken_expected;
  logic                   fall_expected;
  logic   [    SpanW-1:0] span_expected;
  logic   [     LowW-1:0] low_expected;
  logic                   snap_expected;
  logic   [     LowW-1:0] low_count_expected;
  logic                   fall_again;
  logic                   seed_keep;
  logic                   start_expected;
  integer                 shift_limit;
  logic   [  SmoothW-1:0] shift_expected;
  reg                     held_expected_reg;
  reg                     qualify_expected_reg;
  reg     [   PowerW-1:0] bg_before_reg;
  reg     [   StaleW-1:0] stale_expected_reg;
  reg     [         63:0] base_expected_reg;
  reg                     away_expected_reg;
  reg                     taken_expected_reg;
  reg                     fall_expected_reg;
  reg     [    SpanW-1:0] span_expected_reg;
  reg     [     LowW-1:0] low_expected_reg;
  reg                     snap_expected_reg;
  reg                     drop_expected_reg;
  reg     [     LowW-1:0] low_count_expected_reg;
  reg                     start_expected_reg;
  reg                     seed_keep_reg;
  reg                     away_before_reg;
  reg                     taken_before_reg;
  reg     [   PowerW-1:0] base_before_reg;
  reg     [    SpanW-1:0] span_close_expected_reg;

  // Clear every bit below the nine leading bits
  function automatic logic [63:0] lead_of(logic [63:0] value);
    for (int i = 63; i >= BaseBits; i--) begin
      if (value[i]) return (value >> (i - BaseBits + 1)) << (i - BaseBits + 1);
    end
    return value;
  endfunction

  always_comb begin
    ps_wide = 64'(ps);
    bg_wide = 64'(bg);
    level_wide = (bg_wide > (64'(record_level) << 11)) ? bg_wide : (64'(record_level) << 11);
    seed_sample = seen < SeedCount;
    above_bound = (ps_wide > 8 * bg_wide) ||
        (record_fit && (seen >= SettleCount) && ((ps_wide >> 14) > 64'(record_level)));
    if (!far_quiet) begin
      held_expected = held;
    end else if (seed_sample || fall) begin
      held_expected = 1'b0;
    end else if (above_bound) begin
      held_expected = 1'b1;
    end else if (ps_wide <= 2 * bg_wide) begin
      held_expected = 1'b0;
    end else begin
      held_expected = held;
    end
    run_value = (seen != SeenMax) ? 2 * ps_wide : 8 * ps_wide;
    drop_expected = far_quiet && !seed_sample && (run_value < level_wide);
    low_run = wideband ? RunWide : RunNarrow;

    // Excursion of a far-quiet sample, in the order of the specification
    base_wide = 64'(base);
    base_expected = base_wide;
    away_expected = away;
    taken_expected = taken;
    fall_expected = fall;
    span_expected = span;
    low_expected = low;
    snap_expected = 1'b0;
    if (far_quiet && !seed_sample) begin
      if (!away && (seen >= SettleCount) && (ps_wide <= bg_wide) && (bg_wide <= 2 * ps_wide))
        base_expected = lead_of(bg_wide);
      if (!away && (base_expected > 0) && (ps_wide > 2 * base_expected)) begin
        away_expected = 1'b1;
        span_expected = {SpanW{1'b0}};
      end else if (taken && !fall && (8 * ps_wide < level_wide) &&
                   (level_wide > 8 * base_expected)) begin
        fall_expected = 1'b1;
        low_expected = {LowW{1'b0}};
        snap_expected = 1'b1;
      end else if (away && (ps_wide <= base_expected)) begin
        snap_expected = (span == SpanMax) && (bg_wide > base_expected);
        away_expected = 1'b0;
        taken_expected = 1'b0;
        fall_expected = 1'b0;
      end
    end

    // Run or fall count, the end of the fall and the seed start
    low_count_expected = (fall || (drop && !away)) ? low + 1'b1 : {LowW{1'b0}};
    fall_again = fall && (low == low_run) && (ps_wide > 8 * bg_wide);
    seed_keep = fall_again || (stale == StaleMax);
    start_expected = (bg_wide < 128) || (!away && (low == low_run)) || seed_keep;
    if (seen < SettleCount) begin
      shift_limit = SettleShiftMax;
    end else if (seen != SeenMax) begin
      shift_limit = SettleShiftMax + $clog2(int'(seen) - TrialBase + 1) - 1;
    end else begin
      shift_limit = 255;
    end
    shift_expected = (int'(smooth) > shift_limit) ? SmoothW'(shift_limit) : smooth;
  end

  // These follow every edge, as $past would.
  always @(posedge clk) begin
    held_expected_reg <= held_expected;
    qualify_expected_reg <= far_quiet && (seed_sample || !held_expected);
    bg_before_reg <= bg;
    stale_expected_reg <= qualify ? {StaleW{1'b0}} : stale + 1'b1;
    drop_expected_reg <= drop_expected;
    base_expected_reg <= base_expected;
    away_expected_reg <= away_expected;
    taken_expected_reg <= taken_expected;
    fall_expected_reg <= fall_expected;
    span_expected_reg <= span_expected;
    low_expected_reg <= low_expected;
    snap_expected_reg <= snap_expected;
    low_count_expected_reg <= low_count_expected;
    start_expected_reg <= start_expected;
    seed_keep_reg <= seed_keep;
    away_before_reg <= away;
    taken_before_reg <= taken;
    base_before_reg <= base;
    span_close_expected_reg <= (away && ((block_count != 0) || held) && (span != SpanMax)) ?
        span + 1'b1 : span;
  end

  // Age the record
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      sout_seen_reg <= 1'b0;
      far_seen_reg  <= 1'b0;
      dtd_seen_reg  <= 1'b0;
      tone_seen_reg <= 1'b0;
      channel_reg   <= {ChW{1'b0}};
      subframe_reg  <= 1'b0;
      age_reg       <= {AgeW{1'b0}};
    end else if (rec_taken) begin
      open_reg      <= 1'b1;
      sout_seen_reg <= 1'b0;
      far_seen_reg  <= norm_far_valid;
      dtd_seen_reg  <= dtd_stat_valid;
      tone_seen_reg <= tone_done;
      channel_reg   <= rec_channel;
      subframe_reg  <= rec_subframe;
      age_reg       <= 1;
    end else begin
      if (sout_wr_valid) begin
        sout_seen_reg <= 1'b1;
      end
      if (norm_far_valid) begin
        far_seen_reg <= 1'b1;
      end
      if (dtd_stat_valid) begin
        dtd_seen_reg <= 1'b1;
      end
      if (tone_done) begin
        tone_seen_reg <= 1'b1;
      end
      if (open_reg && !record_busy && sout_seen_reg) begin
        open_reg <= 1'b0;
      end
      if (open_reg && (age_reg != AgeMax)) begin
        age_reg <= age_reg + 1'b1;
      end
    end
  end

  // Age the refit from the record that closed the block
  always @(posedge clk) begin
    if (!rst_n) begin
      refit_open_reg <= 1'b0;
      refit_age_reg  <= {RefitAgeW{1'b0}};
    end else if (rec_taken && close_now) begin
      refit_open_reg <= 1'b1;
      refit_age_reg  <= 1;
    end else if (refit_open_reg) begin
      if (refit_done) begin
        refit_open_reg <= 1'b0;
      end else if (refit_age_reg != RefitAgeMax) begin
        refit_age_reg <= refit_age_reg + 1'b1;
      end
    end
  end

  // Count the cycles in which a reciprocal request of the refit waits
  always @(posedge clk) begin
    if (!rst_n || (rec_taken && close_now)) begin
      refit_waited_reg <= {RefitAgeW{1'b0}};
    end else if (lp_recip_req && !lp_recip_ready && (refit_waited_reg != RefitAgeMax)) begin
      refit_waited_reg <= refit_waited_reg + 1'b1;
    end
  end

  // Track written context words
  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {Depth{1'b0}};
    end else begin
      if (ram_en && ram_we) begin
        written_reg[ram_addr] <= 1'b1;
      end
      // Walk the words only in the cycle of a restart pulse
      if (|chan_restart) begin
        for (word = 0; word < Depth; word = word + 1) begin
          if (chan_restart[word/Words]) begin
            written_reg[word] <= 1'b0;
          end
        end
      end
    end
  end

  // Track settling and snap samples of each open block
  // The flag is kept here rather than read from the context, so that the
  // check covers the packing of the seeded bit and its clear at the close.
  always @(posedge clk) begin
    if (!rst_n) begin
      seeded_reg <= 32'd0;
    end else begin
      seeded_reg <= seeded_reg & ~chan_restart;
      if (close_start) begin
        seeded_reg[refit_channel] <= 1'b0;
      end
      if (seeded_sample) begin
        seeded_reg[channel_reg] <= 1'b1;
      end
    end
  end

  // Follow the level of each fit from the refit into the context
  always @(posedge clk) begin
    if (refit_accept) begin
      held_level_reg <= refit_done_level;
    end
    if (store_level) begin
      stored_level_reg[store_channel] <= held_level_reg;
    end
  end

  // One record at a time
  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rec_taken |-> nlp_idle);

  a_not_idle_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) record_busy |-> !nlp_idle);

  // Sout and the record budget
  a_sout_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (open_reg && !sout_seen_reg && !sout_wr_valid) |-> (age_reg < SoutLimit));

  a_sout_once :
  assert property (@(posedge clk) disable iff (!rst_n) sout_wr_valid |-> (open_reg && !sout_seen_reg));

  a_sout_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sout_wr_valid |-> ((sout_wr_channel == channel_reg) && (sout_wr_subframe == subframe_reg)));

  a_finish_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) (open_reg && record_busy) |-> (age_reg <= FinishLimit));

  a_stat_with_sout :
  assert property (@(posedge clk) disable iff (!rst_n)
      (nlp_stat_valid == sout_wr_valid) && (!nlp_stat_valid || (nlp_stat_channel == sout_wr_channel)));

  // Refit hand-over
  // The start is gated with busy, so the check is on the closed block that
  // asks for it, which would otherwise be cleared without a refit.
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) close_start |-> !refit_busy);

  a_close_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_taken && close_now) |-> !nlp_busy);

  // A block with a settling sample starts the averages again
  a_seeded_unshaped :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_start |-> (start_shaped == (shaped[refit_channel] && !seeded_reg[refit_channel])));

  a_refit_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) refit_open_reg |-> (refit_age_reg <= RefitLimit));

  // Every refit keeps to the derived count, one more cycle for each cycle in
  // which a reciprocal request waited. The port checker on mh_norm bounds the
  // waits at the top level.
  a_refit_derived :
  assert property (@(posedge clk) disable iff (!rst_n)
      refit_open_reg |-> (refit_age_reg <= RefitRequest + RefitCycles + refit_waited_reg));

  // Busy over every record and every refit
  a_busy_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) rec_taken |=> nlp_busy);

  a_busy_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) (open_reg && record_busy) |-> nlp_busy);

  a_busy_in_refit :
  assert property (@(posedge clk) disable iff (!rst_n) refit_open_reg |-> nlp_busy);

  a_busy_only_for_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      nlp_busy |-> ((open_reg && record_busy) || refit_open_reg));

  a_done_channel :
  assert property (@(posedge clk) disable iff (!rst_n) refit_done |-> (refit_done_channel == refit_channel));

  a_done_when_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n) (refit_done && refit_done_ok) |-> !hold_armed);

  // Reaching run ends the fall or restarts the seed, so a sample that counts
  // finds low under run
  a_low_within_run :
  assert property (@(posedge clk) disable iff (!rst_n) low_step |-> (low < low_run));

  a_low_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (background_step && far_quiet) |=> (low == low_count_expected_reg));

  a_run_starts_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seen_step && !away && (low == low_run)) |=>
      ((seen == {SeenW{1'b0}}) && (stale == {StaleW{1'b0}}) && (low == {LowW{1'b0}}) &&
      !away && !taken && !fall));

  a_silence_starts_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seen_step && (bg[PowerW-1:SilenceW] == 0) && (stale != StaleMax)) |=>
      ((seen == {SeenW{1'b0}}) && !away && !taken && !fall));

  // seen stays at 16383 unless the seed starts again
  a_seen_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seen_step && (seen == SeenMax) && (bg[PowerW-1:SilenceW] != 0) &&
      !(!away && (low == low_run)) && (stale != StaleMax)) |=> (seen == SeenMax));

  // A record after the settling samples leaves seeded alone unless it snaps bg
  a_settled_not_seeded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (background_step && (seen >= SettleCount) && !seeded && !snap) |=> !seeded);

  // Follow an excursion, on bg, base and the fit as the record found them
  a_excursion :
  assert property (@(posedge clk) disable iff (!rst_n)
      excursion_step |=> ((64'(base) == base_expected_reg) && (away == away_expected_reg) &&
      (taken == taken_expected_reg) && (fall == fall_expected_reg) &&
      (span == span_expected_reg) && (low == low_expected_reg) && (snap == snap_expected_reg)));

  // fall only follows a stale seed while away, and taken only lasts while away
  a_excursion_nested :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_calc |-> ((!fall || taken) && (!taken || away)));

  // A snap sets bg to base ahead of the step of the record
  a_snap_to_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_step && snap) |=> (bg == base_before_reg));

  // bg does not rise while it falls back to base
  a_fall_not_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
      (background_step && fall) |=> (bg <= bg_before_reg));

  // The fall ends after run far-quiet samples, and starts the seed again with
  // ps still 9 dB above the new bg
  a_fall_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seen_step && fall && (low == low_run)) |=>
      (!fall && (low == {LowW{1'b0}}) && ((seen == {SeenW{1'b0}}) == start_expected_reg)));

  // A seed start clears base and ends the excursion, unless stale or the end
  // of a fall started it
  a_start_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen_step |=> (((start_expected_reg && !seed_keep_reg) ?
      ((base == {PowerW{1'b0}}) && !away && !taken) :
      (base == base_before_reg)) && (!seed_keep_reg || (away == away_before_reg))));

  // base keeps only its leading bits, and its packed form gives it back
  a_base_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_mix |-> ((64'(base) == lead_of(64'(base))) &&
      ((64'(base_code[8:0]) << base_code[14:9]) == 64'(base))));

  // A close counts the blocks of an excursion, up to 31
  a_span_at_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_start |=> (span == span_close_expected_reg));

  // Settling and trial samples clamp SMOOTH
  a_record_shift :
  assert property (@(posedge clk) disable iff (!rst_n) shift_step |-> (shift == shift_expected));

  // Hold and qualify a far-quiet sample
  a_held_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_step |=> ((held == held_expected_reg) && (qualify == qualify_expected_reg)));

  a_held_seed_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_step && far_quiet && seed_sample) |=> !held);

  // A sample that does not qualify leaves bg where it is
  a_unqualified_holds_bg :
  assert property (@(posedge clk) disable iff (!rst_n)
      (background_step && !qualify) |=> (bg == bg_before_reg));

  // The run uses the 3 dB threshold exactly on trial samples
  a_run_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) excursion_step |=> (drop == drop_expected_reg));

  // stale counts from the last qualifying sample and never passes last
  a_stale_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (background_step && far_quiet) |=> (stale == stale_expected_reg));

  // Reaching the limit restarts the seed and clears stale, and the excursion goes on
  a_stale_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) background_step |-> (stale != StaleMax));

  a_stale_starts_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seen_step && (stale == StaleMax)) |=>
      ((seen == {SeenW{1'b0}}) && (stale == {StaleW{1'b0}}) && (low == {LowW{1'b0}}) && !fall &&
      (away == away_before_reg) && (taken == away_before_reg)));

  a_again_keeps_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seen_step && fall_again) |=> ((seen == {SeenW{1'b0}}) && away && (taken == taken_before_reg)));

  // Bf is zero without a fit, and otherwise the level of the last stored fit
  a_level_without_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (record_calc && !record_fit) |-> (record_level == {LevelW{1'b0}}));

  a_level_of_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (record_calc && record_fit) |-> (record_level == stored_level_reg[channel_reg]));

  // Context RAM
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_en && !ram_we) |-> written_reg[ram_addr]);

  a_ram_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> (ram_addr < Depth));

  a_weights :
  assert property (@(posedge clk) disable iff (!rst_n)
      (open_reg && sout_seen_reg) |-> ((weight_v <= WeightOne) && (weight_w <= WeightOne)));

  // Results of the other tail units, one each per record
  a_far_in_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      (norm_far_valid && !rec_taken) |-> (open_reg && !far_seen_reg && !sout_seen_reg));

  a_dtd_in_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dtd_stat_valid && !rec_taken) |-> (open_reg && !dtd_seen_reg && !sout_seen_reg));

  a_dtd_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dtd_stat_valid && !rec_taken) |-> (dtd_stat_channel == channel_reg));

  a_tone_in_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tone_done && !rec_taken) |-> (open_reg && !tone_seen_reg && !sout_seen_reg));

  // The configuration copy matches the active configuration in every record
  // and refit, so the copy delays nothing that the processor uses
  a_cfg_settled :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_taken || nlp_busy) |-> cfg_settled);

  // The engine is idle at every accepted strobe
  a_accept_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept |-> !nlp_busy);

  // The store of a held fit runs outside nlp_busy, and the slot timer keeps the
  // next strobe away from it
  a_accept_not_storing :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept |-> !storing);

  // Nothing is accepted in reset
  a_reset_not_idle :
  assert property (@(posedge clk) !rst_n |-> !nlp_idle);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> (!sout_wr_valid && !nlp_busy && !refit_start));

  // Excursions, falls and stale starts
  c_excursion_start :
  cover property (@(posedge clk iff excursion_step) disable iff (!rst_n)
      excursion_step && !away && away_expected);

  c_return_snap :
  cover property (@(posedge clk iff excursion_step) disable iff (!rst_n)
      excursion_step && away && !away_expected && snap_expected);

  c_fall_after_stale_seed :
  cover property (@(posedge clk iff excursion_step) disable iff (!rst_n)
      excursion_step && !fall && fall_expected);

  c_fall_timeout :
  cover property (@(posedge clk iff seen_step) disable iff (!rst_n)
      seen_step && fall && (low == low_run));

  c_stale_start_away :
  cover property (@(posedge clk iff seen_step) disable iff (!rst_n)
      seen_step && away && (stale == StaleMax));

  c_fall_again :
  cover property (@(posedge clk iff seen_step) disable iff (!rst_n) seen_step && fall_again);

endmodule

bind mh_nlp mh_nlp_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ADDR_W(AddrW)
) u_nlp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .chan_restart(chan_restart),
    .frame_accept(frame_accept),
    .rec_taken(rec_taken),
    .rec_channel(rec_channel),
    .rec_subframe(rec_subframe),
    .nlp_idle(nlp_idle),
    .nlp_busy(nlp_busy),
    .norm_far_valid(norm_far_valid),
    .dtd_stat_valid(dtd_stat_valid),
    .dtd_stat_channel(dtd_stat_channel),
    .tone_done(tone_done),
    .sout_wr_valid(sout_wr_valid),
    .sout_wr_channel(sout_wr_channel),
    .sout_wr_subframe(sout_wr_subframe),
    .nlp_stat_valid(nlp_stat_valid),
    .nlp_stat_channel(nlp_stat_channel),
    .record_busy(in_record || (state_reg == StWrite)),
    .close_now(close_now),
    .refit_start(refit_start),
    .refit_busy(refit_busy),
    .refit_done(refit_done),
    .refit_done_ok(refit_done_ok),
    .refit_done_channel(refit_done_channel),
    .refit_channel(refit_channel_reg),
    .hold_armed(hold_valid_reg && hold_armed_reg),
    .lp_recip_req(lp_recip_req),
    .lp_recip_ready(lp_recip_ready),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .ram_addr(ram_addr),
    .weight_v(u_path.v_reg),
    .weight_w(u_path.w_reg),
    .cfg_settled((cfg_enable_reg == (cfg_nlp_enable & ChannelMask)) &&
        (cfg_gate_reg == cfg_nlp_gate) && (cfg_ramp_reg == cfg_nlp_ramp) &&
        (cfg_qualify_reg == cfg_nlp_background[31:16]) &&
        (cfg_smooth_reg == cfg_nlp_background[7:0]) &&
        (cfg_settle_smooth_reg ==
            ((cfg_nlp_background[7:0] > 8'd4) ? 8'd4 : cfg_nlp_background[7:0])) &&
        (cfg_seed_reg == ((cfg_nlp_cng[15:0] == 16'd0) ? 16'd1 : cfg_nlp_cng[15:0]))),
    .close_start((state_reg == StLoad) && (step_reg == LoadStart) && close_reg),
    .storing(state_reg == StStore),
    .shaped(shaped_reg),
    .start_shaped(start_shaped),
    .seeded_sample(u_path.calc_valid && (u_path.step == u_path.CalcBackground) &&
        ((u_path.fq_reg && (u_path.seen_reg < `MH_NLP_SEEN_W'd1023)) || u_path.snap_reg)),
    .excursion_step(u_path.calc_valid && (u_path.step == u_path.CalcExcursion)),
    .background_step(u_path.calc_valid && (u_path.step == u_path.CalcBackground)),
    .seen_step(u_path.calc_valid && (u_path.step == u_path.CalcSeen) && u_path.fq_reg),
    .shift_step(u_path.calc_valid && (u_path.step == u_path.CalcFeedFirst)),
    .held_step(u_path.calc_valid && (u_path.step == u_path.CalcHeld)),
    .record_mix(state_reg == StMix),
    .seen(u_path.seen_reg),
    .stale(u_path.stale_reg),
    .held(u_path.held_reg),
    .away(u_path.away_reg),
    .taken(u_path.taken_reg),
    .fall(u_path.fall_reg),
    .span(u_path.span_reg),
    .snap(u_path.snap_reg),
    .base(u_path.base_reg),
    .base_code(u_path.base_code_reg),
    .block_count(u_path.count_reg),
    .far_quiet(u_path.fq_reg),
    .qualify(u_path.q_reg),
    .drop(u_path.drop_reg),
    .wideband(wideband_reg),
    .ps(u_path.ps_reg),
    .seeded(u_path.seeded_reg),
    .bg(u_path.bg_reg),
    .smooth(cfg_nlp_background[7:0]),
    .shift(u_path.shift_reg),
    .low_step(u_path.calc_valid && (u_path.step == u_path.CalcBackground) &&
        u_path.fq_reg && u_path.run_sample),
    .low(u_path.low_reg),
    .refit_accept(refit_accept),
    .refit_done_level(refit_done_level),
    .store_level((state_reg == StStore) && (ram_word == WordGain)),
    .store_channel(hold_channel_reg),
    .record_calc(state_reg == StCalc),
    .record_fit(fit_rec_reg),
    .record_level(u_path.fit_level_reg)
);
