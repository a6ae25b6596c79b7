// Block invariant checker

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

    input logic                  job_valid,
    input logic [  `MH_CH_W-1:0] job_channel,
    input logic                  job_wideband,
    input logic [`MH_MODE_W-1:0] step_mode,
    input logic                  step_disable,

    input logic                coef_wr_valid,
    input logic [`MH_CH_W-1:0] coef_wr_channel,
    input logic [         8:0] coef_wr_pair,

    input logic rec_valid,
    input logic rec_taken,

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

  // Pass in flight, from job_valid to rec_taken
  logic pass_open_reg;
  logic mode_known_reg;
  logic step_cycle_reg;
  logic [`MH_CH_W-1:0] pass_channel_reg;
  logic [CountW-1:0] pass_pairs_reg;
  logic [`MH_MODE_W-1:0] pass_mode_reg;
  logic [CountW-1:0] write_count_reg;

  wire [`MH_MODE_W-1:0] current_mode = step_cycle_reg ? step_mode : pass_mode_reg;
  wire writing_mode = (current_mode == `MH_MODE_ADAPT) || (current_mode == `MH_MODE_CLEAR);
  wire [CountW-1:0] writes_so_far = write_count_reg + {{(CountW - 1) {1'b0}}, coef_wr_valid};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open_reg   <= 1'b0;
      mode_known_reg  <= 1'b0;
      step_cycle_reg  <= 1'b0;
      write_count_reg <= '0;
    end else begin
      step_cycle_reg <= job_valid;
      if (job_valid) begin
        pass_open_reg    <= 1'b1;
        mode_known_reg   <= 1'b0;
        pass_channel_reg <= job_channel;
        pass_pairs_reg   <= job_wideband ? CountW'(MAX_TAPS / 2) : CountW'(MAX_TAPS / 4);
        write_count_reg  <= '0;
      end else begin
        if (rec_taken) pass_open_reg <= 1'b0;
        if (coef_wr_valid) write_count_reg <= write_count_reg + 1'b1;
      end
      if (step_cycle_reg) begin
        mode_known_reg <= 1'b1;
        pass_mode_reg  <= step_mode;
      end
    end
  end

  // One job at a time, returned by rec_taken
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !pass_open_reg)
  else $error("job_valid while the previous pass has no record taken");

  // Disabled passes never write
  a_disable_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_cycle_reg && step_disable |->
      (step_mode == `MH_MODE_HOLD) || (step_mode == `MH_MODE_HOLD_ZERO))
  else $error("disabled pass with mode %0d", step_mode);

  // Every write belongs to the pass in flight, pair by pair in order
  a_write_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_wr_valid |-> pass_open_reg && (mode_known_reg || step_cycle_reg) &&
      coef_wr_channel == pass_channel_reg && {2'b00, coef_wr_pair} == write_count_reg &&
      write_count_reg < pass_pairs_reg)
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
  assert property (@(posedge clk) disable iff (!rst_n) coef_wr_valid |-> writing_mode)
  else $error("coefficient write in mode %0d", current_mode);

  // Every tap of an adapting or clearing pass is written exactly once
  a_writes_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_taken |-> pass_open_reg && mode_known_reg &&
      (writes_so_far == (writing_mode ? pass_pairs_reg : '0)))
  else
    $error(
        "record of channel %0d taken after %0d pair writes in mode %0d (%0d pairs)",
        pass_channel_reg,
        writes_so_far,
        current_mode,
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
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && writing_mode && writes_so_far == pass_pairs_reg);
  c_sout_beat :
  cover property (@(posedge clk) disable iff (!rst_n) sout_start);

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
    .job_valid(job_valid),
    .job_channel(job_channel),
    .job_wideband(job_wideband),
    .step_mode(step_mode),
    .step_disable(step_disable),
    .coef_wr_valid(coef_wr_valid),
    .coef_wr_channel(coef_wr_channel),
    .coef_wr_pair(coef_wr_pair),
    .rec_valid(rec_valid),
    .rec_taken(rec_taken),
    .m_sout_tvalid(m_sout_tvalid),
    .m_sout_tready(m_sout_tready),
    .m_sout_tuser(m_sout_tuser),
    .m_rout_tvalid(m_rout_tvalid),
    .m_rout_tready(m_rout_tready),
    .m_rout_tuser(m_rout_tuser)
);
