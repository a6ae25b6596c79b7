// Block invariant checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_invariant_sva #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer MAX_TAPS = 1024,
    parameter integer SLOT_FIRST = 64,
    parameter integer SLOT_PITCH = 720
) (
    input logic clk,
    input logic rst_n,

    input logic frame_accept,

    input logic [31:0] cfg_wideband,
    input logic [31:0] cfg_freeze,
    input logic [31:0] cfg_bypass,
    input logic [31:0] cfg_far_floor,
    input logic [31:0] chan_restart,
    input logic [31:0] chan_clear,
    input logic [31:0] dtd_freeze,
    input logic [31:0] tone_disable,
    input logic                dtd_clear_valid,
    input logic [`MH_CH_W-1:0] dtd_clear_channel,
    input logic                dtd_done,
    input logic                tone_done,

    input logic stat_valid,
    input logic dtd_stat_valid,
    input logic tone_stat_valid,
    input logic nlp_stat_valid,

    input logic                  job_valid,
    input logic [  `MH_CH_W-1:0] job_channel,
    input logic                  job_wideband,
    input logic [`MH_MODE_W-1:0] step_mode,
    input logic                  step_disable,

    input logic                  coef_wr_valid,
    input logic [  `MH_CH_W-1:0] coef_wr_channel,
    input logic [           8:0] coef_wr_pair,
    input logic [`MH_COEF_W-1:0] coef_wr_data0,
    input logic [`MH_COEF_W-1:0] coef_wr_data1,

    input logic                    rec_valid,
    input logic                    rec_taken,
    input logic [    `MH_CH_W-1:0] rec_channel,
    input logic                    rec_wideband,
    input logic [`MH_SAMPLE_W-1:0] rec_rin,
    input logic [`MH_SAMPLE_W-1:0] rec_oldest,
    input logic                    rec_missing,

    input logic                   m_sout_tvalid,
    input logic                   m_sout_tready,
    input logic [`MH_TUSER_W-1:0] m_sout_tuser,
    input logic                   m_rout_tvalid,
    input logic                   m_rout_tready,
    input logic [`MH_TUSER_W-1:0] m_rout_tuser
);

  localparam integer CountW = 11;
  localparam integer TimerW = 32;
  localparam logic [TimerW-1:0] TimerMax = {TimerW{1'b1}};
  localparam integer EnergyW = `MH_ENERGY_W;
  localparam integer WideLog = $clog2(MAX_TAPS);

  // Channel state rebuilt from the unit buses
  // A restarted channel's energy is zero while its bit of energy_zero_reg is
  // set, so that a restart needs no write to energy_reg.
  logic [NUM_CHANNELS-1:0] clear_pending_reg;
  logic [NUM_CHANNELS-1:0] adapt_reg;
  logic [NUM_CHANNELS-1:0] energy_zero_reg;
  logic [EnergyW-1:0] energy_reg[NUM_CHANNELS];

  logic rec_in_range;
  logic signed [31:0] rin_value;
  logic signed [31:0] oldest_value;
  logic [EnergyW-1:0] rin_square;
  logic [EnergyW-1:0] oldest_square;
  logic [EnergyW-1:0] energy_before;
  logic [EnergyW-1:0] energy_after;
  logic [EnergyW-1:0] record_power;
  logic record_far;
  logic energy_rising;

  logic job_in_range;
  logic job_disabled;
  logic job_frozen;
  logic job_pending;
  logic [`MH_MODE_W-1:0] job_mode;

  // Energy and far-end activity of the record being taken
  always_comb begin
    rec_in_range = 32'(rec_channel) < NUM_CHANNELS;
    rin_value = 32'($signed(rec_rin));
    oldest_value = 32'($signed(rec_oldest));
    rin_square = EnergyW'(rin_value * rin_value);
    oldest_square = EnergyW'(oldest_value * oldest_value);
    energy_before = (rec_in_range && !energy_zero_reg[rec_channel]) ? energy_reg[rec_channel] : '0;
    energy_after = energy_before + rin_square - oldest_square;
    record_power = energy_after >> (rec_wideband ? WideLog : WideLog - 1);
    record_far = record_power >= EnergyW'(cfg_far_floor);
    energy_rising = energy_before + rin_square >= oldest_square;
  end

  // Mode that the pass of a starting job must take
  always_comb begin
    job_in_range = 32'(job_channel) < NUM_CHANNELS;
    job_disabled = cfg_bypass[job_channel] || tone_disable[job_channel];
    job_frozen   = cfg_freeze[job_channel] || dtd_freeze[job_channel] ||
        !(job_in_range && adapt_reg[job_channel]);
    job_pending  = !job_in_range || clear_pending_reg[job_channel];
    if (job_disabled || job_frozen) begin
      job_mode = job_pending ? `MH_MODE_HOLD_ZERO : `MH_MODE_HOLD;
    end else begin
      job_mode = job_pending ? `MH_MODE_CLEAR : `MH_MODE_ADAPT;
    end
  end

  // Update the channel state
  logic [NUM_CHANNELS-1:0] restart_hit;
  logic [NUM_CHANNELS-1:0] take_hit;
  logic [NUM_CHANNELS-1:0] clear_set;
  logic [NUM_CHANNELS-1:0] clear_done;

  always_comb begin
    restart_hit = chan_restart[NUM_CHANNELS-1:0];
    take_hit = rec_taken ? (NUM_CHANNELS'(1) << rec_channel) & ~restart_hit : '0;
    clear_set = restart_hit | chan_clear[NUM_CHANNELS-1:0] |
        (dtd_clear_valid ? NUM_CHANNELS'(1) << dtd_clear_channel : '0);
    clear_done = (job_valid && job_mode == `MH_MODE_CLEAR) ? NUM_CHANNELS'(1) << job_channel : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_pending_reg <= '1;
      adapt_reg <= '0;
      energy_zero_reg <= '1;
    end else begin
      if (take_hit != '0) energy_reg[rec_channel] <= energy_after;
      energy_zero_reg <= (energy_zero_reg & ~take_hit) | restart_hit;
      adapt_reg <= (adapt_reg & ~(restart_hit | take_hit)) |
          (record_far && !rec_missing ? take_hit : '0);

      // A request in the cycle of the clearing pass keeps the flag set
      clear_pending_reg <= (clear_pending_reg & ~clear_done) | clear_set;
    end
  end

  // Pass in flight, from job_valid to rec_taken
  logic pass_open_reg;
  logic step_cycle_reg;
  logic [`MH_CH_W-1:0] pass_channel_reg;
  logic [CountW-1:0] pass_pairs_reg;
  logic [`MH_MODE_W-1:0] pass_mode_reg;
  logic pass_disabled_reg;
  logic [CountW-1:0] write_count_reg;

  wire pass_writes = (pass_mode_reg == `MH_MODE_ADAPT) || (pass_mode_reg == `MH_MODE_CLEAR);
  wire [CountW-1:0] writes_so_far = write_count_reg + {{(CountW - 1) {1'b0}}, coef_wr_valid};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open_reg   <= 1'b0;
      step_cycle_reg  <= 1'b0;
      write_count_reg <= '0;
    end else begin
      step_cycle_reg <= job_valid;
      if (job_valid) begin
        pass_open_reg <= 1'b1;
        pass_channel_reg <= job_channel;
        pass_pairs_reg <= cfg_wideband[job_channel] ? CountW'(MAX_TAPS / 2) : CountW'(MAX_TAPS / 4);
        pass_mode_reg <= job_mode;
        pass_disabled_reg <= job_disabled;
        write_count_reg <= '0;
      end else begin
        if (rec_taken) pass_open_reg <= 1'b0;
        if (coef_wr_valid) write_count_reg <= write_count_reg + 1'b1;
      end
    end
  end

  // Record in the detectors, from rec_taken to each unit's done
  logic tail_dtd_wait_reg;
  logic tail_tone_wait_reg;
  logic [`MH_CH_W-1:0] tail_channel_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_dtd_wait_reg  <= 1'b0;
      tail_tone_wait_reg <= 1'b0;
      tail_channel_reg   <= '0;
    end else if (rec_taken) begin
      tail_dtd_wait_reg  <= 1'b1;
      tail_tone_wait_reg <= 1'b1;
      tail_channel_reg   <= rec_channel;
    end else begin
      if (dtd_done) tail_dtd_wait_reg <= 1'b0;
      if (tone_done) tail_tone_wait_reg <= 1'b0;
    end
  end

  // Start a pass only after both detectors finish the channel's previous
  // record, because its mode depends on their flags and divergence clear
  a_job_after_detectors :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> !((tail_dtd_wait_reg || tail_tone_wait_reg) && tail_channel_reg == job_channel))
  else
    $error(
        "job for channel %0d starts before the detectors finish its previous record",
        job_channel
    );

  // One job at a time, returned by rec_taken
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !pass_open_reg)
  else $error("job_valid while the previous pass has no record taken");

  a_job_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job_in_range && job_wideband == cfg_wideband[job_channel])
  else $error("job for channel %0d with wideband %0b", job_channel, job_wideband);

  // Pass mode from the channel state and the active configuration
  a_pass_mode :
  assert property (@(posedge clk) disable iff (!rst_n) step_cycle_reg |-> step_mode == pass_mode_reg)
  else
    $error(
        "channel %0d pass answered with mode %0d, expected %0d",
        pass_channel_reg,
        step_mode,
        pass_mode_reg
    );

  a_pass_disable :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_cycle_reg |-> step_disable == pass_disabled_reg)
  else
    $error(
        "channel %0d pass answered with disable %0b, expected %0b",
        pass_channel_reg,
        step_disable,
        pass_disabled_reg
    );

  // Keep statistics updates away from the snapshot at the strobe
  a_snapshot_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_accept |-> !(stat_valid || dtd_stat_valid || tone_stat_valid || nlp_stat_valid))
  else $error("a statistics update meets the snapshot of an accepted strobe");

  // Keep clear requests away from the pass that answers the same channel
  a_clear_apart_from_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_valid && (chan_clear[job_channel] || chan_restart[job_channel] ||
       (dtd_clear_valid && dtd_clear_channel == job_channel))) == 1'b0 &&
      (step_cycle_reg && (chan_clear[pass_channel_reg] || chan_restart[pass_channel_reg] ||
       (dtd_clear_valid && dtd_clear_channel == pass_channel_reg))) == 1'b0)
  else $error("a clear request meets the pass of its own channel");

  // The far-end energy is a sum of squares
  a_energy_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_taken |-> rec_in_range && energy_rising)
  else
    $error(
        "channel %0d far-end energy %0d falls by %0d",
        rec_channel,
        energy_before + rin_square,
        oldest_square
    );

  // Every write belongs to the pass in flight, pair by pair in order
  a_write_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_wr_valid |-> pass_open_reg && coef_wr_channel == pass_channel_reg &&
      {2'b00, coef_wr_pair} == write_count_reg && write_count_reg < pass_pairs_reg)
  else
    $error(
        "coefficient write to channel %0d pair %0d, pass channel %0d with %0d of %0d pairs written",
        coef_wr_channel,
        coef_wr_pair,
        pass_channel_reg,
        write_count_reg,
        pass_pairs_reg
    );

  // No tap of a frozen or disabled channel is written
  a_no_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) coef_wr_valid |-> pass_writes)
  else
    $error(
        "coefficient write to channel %0d in a pass of mode %0d", coef_wr_channel, pass_mode_reg
    );

  a_clear_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_wr_valid && pass_mode_reg == `MH_MODE_CLEAR |-> coef_wr_data0 == '0 && coef_wr_data1 == '0)
  else
    $error(
        "clearing pass writes %0h %0h to channel %0d pair %0d",
        coef_wr_data0,
        coef_wr_data1,
        coef_wr_channel,
        coef_wr_pair
    );

  // Every tap of an adapting or clearing pass is written exactly once
  a_writes_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_taken |-> pass_open_reg && (writes_so_far == (pass_writes ? pass_pairs_reg : '0)))
  else
    $error(
        "record of channel %0d taken after %0d pair writes in mode %0d (%0d pairs)",
        pass_channel_reg,
        writes_so_far,
        pass_mode_reg,
        pass_pairs_reg
    );

  a_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_taken |-> rec_valid)
  else $error("rec_taken without rec_valid");

  // Slot timer, zero in T0 of the last accepted strobe
  logic              frame_seen_reg;
  logic [TimerW-1:0] timer_reg;
  wire  [TimerW-1:0] slot_offset = frame_accept ? '0 : timer_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_seen_reg <= 1'b0;
      timer_reg      <= '0;
    end else if (frame_accept) begin
      frame_seen_reg <= 1'b1;
      timer_reg      <= 1;
    end else if (timer_reg != TimerMax) begin
      timer_reg <= timer_reg + 1'b1;
    end
  end

  function automatic logic [TimerW-1:0] slot_of(logic [`MH_TUSER_W-1:0] tuser);
    return TimerW'(SLOT_FIRST) + TimerW'(tuser) * TimerW'(SLOT_PITCH);
  endfunction

  // A beat starts when tvalid rises or follows a handshake
  logic sout_busy_reg;
  logic rout_busy_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sout_busy_reg <= 1'b0;
      rout_busy_reg <= 1'b0;
    end else begin
      sout_busy_reg <= m_sout_tvalid && !m_sout_tready;
      rout_busy_reg <= m_rout_tvalid && !m_rout_tready;
    end
  end

  wire sout_start = m_sout_tvalid && !sout_busy_reg;
  wire rout_start = m_rout_tvalid && !rout_busy_reg;

  a_sout_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sout_start |-> frame_seen_reg && (m_sout_tuser[`MH_TUSER_W-1:1] < NUM_CHANNELS) &&
      slot_offset == slot_of(
      m_sout_tuser
  ))
  else
    $error(
        "Sout beat for tuser %0d starts at T0+%0d, slot is T0+%0d",
        m_sout_tuser,
        slot_offset,
        slot_of(
            m_sout_tuser
        )
    );

  a_rout_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rout_start |-> frame_seen_reg && (m_rout_tuser[`MH_TUSER_W-1:1] < NUM_CHANNELS) &&
      slot_offset == slot_of(
      m_rout_tuser
  ))
  else
    $error(
        "Rout beat for tuser %0d starts at T0+%0d, slot is T0+%0d",
        m_rout_tuser,
        slot_offset,
        slot_of(
            m_rout_tuser
        )
    );

  c_full_write :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n)
      rec_taken && pass_writes && writes_so_far == pass_pairs_reg);
  c_clear_pass :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n)
      rec_taken && pass_mode_reg == `MH_MODE_CLEAR && writes_so_far == pass_pairs_reg);
  c_far_frozen :
  cover property (@(posedge clk iff job_valid) disable iff (!rst_n)
      job_valid && !job_disabled && !cfg_freeze[job_channel] && job_frozen);
  c_far_active :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n) rec_taken && record_far && !rec_missing);
  c_sout_beat :
  cover property (@(posedge clk iff sout_start) disable iff (!rst_n) sout_start);

endmodule

bind mh_lec mh_invariant_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .MAX_TAPS(MAX_TAPS),
    .SLOT_FIRST(SLOT_FIRST),
    .SLOT_PITCH(SLOT_PITCH)
) u_invariant_sva (
    .clk(clk),
    .rst_n(rst_n),
    .frame_accept(frame_accept),
    .cfg_wideband(cfg_wideband),
    .cfg_freeze(cfg_freeze),
    .cfg_bypass(cfg_bypass),
    .cfg_far_floor(cfg_far_floor),
    .chan_restart(chan_restart),
    .chan_clear(chan_clear),
    .dtd_freeze(dtd_freeze),
    .tone_disable(tone_disable),
    .dtd_clear_valid(dtd_clear_valid),
    .dtd_clear_channel(dtd_clear_channel),
    .dtd_done(dtd_done),
    .tone_done(tone_done),
    .stat_valid(stat_valid),
    .dtd_stat_valid(dtd_stat_valid),
    .tone_stat_valid(tone_stat_valid),
    .nlp_stat_valid(nlp_stat_valid),
    .job_valid(job_valid),
    .job_channel(job_channel),
    .job_wideband(job_wideband),
    .step_mode(step_mode),
    .step_disable(step_disable),
    .coef_wr_valid(coef_wr_valid),
    .coef_wr_channel(coef_wr_channel),
    .coef_wr_pair(coef_wr_pair),
    .coef_wr_data0(coef_wr_data0),
    .coef_wr_data1(coef_wr_data1),
    .rec_valid(rec_valid),
    .rec_taken(rec_taken),
    .rec_channel(rec_channel),
    .rec_wideband(rec_wideband),
    .rec_rin(rec_rin),
    .rec_oldest(rec_oldest),
    .rec_missing(rec_missing),
    .m_sout_tvalid(m_sout_tvalid),
    .m_sout_tready(m_sout_tready),
    .m_sout_tuser(m_sout_tuser),
    .m_rout_tvalid(m_rout_tvalid),
    .m_rout_tready(m_rout_tready),
    .m_rout_tuser(m_rout_tuser)
);
