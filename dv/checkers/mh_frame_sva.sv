// Frame sequencer checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

module mh_frame_sva #(
    parameter int NUM_CHANNELS = 32,
    parameter int SLOT_FIRST   = 64,
    parameter int SLOT_PITCH   = 720
) (
    input logic clk,
    input logic rst_n,
    input logic frame_strobe,

    input logic s_rin_tready,
    input logic s_sin_tready,

    input logic        m_sout_tvalid,
    input logic        m_sout_tready,
    input logic [15:0] m_sout_tdata,
    input logic [ 5:0] m_sout_tuser,
    input logic        m_rout_tvalid,
    input logic        m_rout_tready,
    input logic [15:0] m_rout_tdata,
    input logic [ 5:0] m_rout_tuser,

    input logic [31:0] cfg_enable,
    input logic [31:0] cfg_wideband,

    input logic       job_valid,
    input logic [4:0] job_channel,
    input logic       job_subframe,
    input logic       step_done,
    input logic [4:0] step_done_channel,
    input logic       rec_taken,
    input logic       sout_wr_valid,
    input logic [4:0] sout_wr_channel,
    input logic       sout_wr_subframe,
    input logic       nlp_busy,

    input logic frame_accept,
    input logic frame_reject,
    input logic engine_busy,
    input logic frame_load_valid,
    input logic [15:0] frame_load,
    input logic drop_sout_valid,
    input logic drop_rout_valid,
    input logic late_sout,
    input logic late_rout
);

  localparam int LastSlot = SLOT_FIRST + (2 * NUM_CHANNELS - 1) * SLOT_PITCH;
  localparam int SinceMax = 1 << 20;
  localparam logic [31:0] ChannelMask = 32'hFFFF_FFFF >> (32 - NUM_CHANNELS);

  // Reference state
  logic        parity_q;
  logic        strobe_q;
  logic        accepted_q;
  logic        sort_q;
  logic        in_frame_q;
  logic        sorted_q;
  logic        outstanding_q;
  logic [31:0] ready_q;
  logic [31:0] ready_d_q;
  int          since_q;
  int          expected_jobs_q;
  int          started_q;
  int          sout_pending_q;
  logic [63:0] sout_owed_q;
  logic        order_valid_q;
  logic [ 5:0] last_job_q;
  logic        sout_hold_q;
  logic        rout_hold_q;
  logic [15:0] sout_data_q;
  logic [ 5:0] sout_user_q;
  logic [15:0] rout_data_q;
  logic [ 5:0] rout_user_q;
  logic        sout_late_q;
  logic        rout_late_q;

  int          since_t0;
  logic        idle;
  logic        idle_now;
  logic        slots_passed;
  logic        sout_start;
  logic        rout_start;
  logic [31:0] ready_n;
  logic [31:0] round0;
  logic [31:0] round1;
  int          frame_jobs;

  assign since_t0 = frame_accept ? 0 : since_q;
  // The first idle cycle follows the last Sout write by one cycle, the last
  // step_done by two, and is the first cycle with nlp_busy low
  assign idle_now = in_frame_q && sorted_q && started_q == expected_jobs_q && sout_pending_q == 0 &&
      ready_d_q == ChannelMask && !nlp_busy;
  assign idle = !in_frame_q || idle_now;
  assign slots_passed = !accepted_q || since_q > LastSlot;
  assign sout_start = m_sout_tvalid && !sout_hold_q;
  assign rout_start = m_rout_tvalid && !rout_hold_q;
  assign round0 = cfg_enable & ChannelMask;
  assign round1 = round0 & cfg_wideband;
  assign frame_jobs = $countones(round0) + $countones(round1);

  // Conditions of the level cover points, which also gate their sampling
  wire idle_waits_refit = in_frame_q && nlp_busy && sout_pending_q == 0 &&
      ready_d_q == ChannelMask && sorted_q && started_q == expected_jobs_q;
  wire job_waits_ready = !outstanding_q && !parity_q && in_frame_q && sorted_q &&
      started_q < expected_jobs_q && !job_valid;

  // Update the ready bits
  always_comb begin
    ready_n = ready_q;
    if (job_valid) ready_n[job_channel] = 1'b0;
    if (step_done) ready_n[step_done_channel] = 1'b1;
  end

  // Track the frame schedule
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      strobe_q <= 1'b0;
      accepted_q <= 1'b0;
      sort_q <= 1'b0;
      in_frame_q <= 1'b0;
      sorted_q <= 1'b0;
      outstanding_q <= 1'b0;
      ready_q <= ChannelMask;
      ready_d_q <= ChannelMask;
      since_q <= 0;
      expected_jobs_q <= 0;
      started_q <= 0;
      sout_pending_q <= 0;
      sout_owed_q <= '0;
      order_valid_q <= 1'b0;
      last_job_q <= '0;
      sout_hold_q <= 1'b0;
      rout_hold_q <= 1'b0;
      sout_data_q <= '0;
      sout_user_q <= '0;
      rout_data_q <= '0;
      rout_user_q <= '0;
      sout_late_q <= 1'b0;
      rout_late_q <= 1'b0;
    end else begin
      parity_q <= !parity_q;
      strobe_q <= frame_strobe;
      sort_q <= frame_accept;
      since_q <= (since_t0 < SinceMax) ? since_t0 + 1 : since_t0;
      ready_q <= ready_n;
      ready_d_q <= ready_q;
      sout_hold_q <= m_sout_tvalid && !m_sout_tready;
      rout_hold_q <= m_rout_tvalid && !m_rout_tready;
      sout_data_q <= m_sout_tdata;
      sout_user_q <= m_sout_tuser;
      rout_data_q <= m_rout_tdata;
      rout_user_q <= m_rout_tuser;
      sout_late_q <= m_sout_tvalid && m_sout_tready && !sout_start;
      rout_late_q <= m_rout_tvalid && m_rout_tready && !rout_start;

      if (job_valid) outstanding_q <= 1'b1;
      else if (rec_taken) outstanding_q <= 1'b0;

      sout_pending_q <= sout_pending_q + int'(job_valid) - int'(sout_wr_valid);
      if (sout_wr_valid) sout_owed_q[{sout_wr_channel, sout_wr_subframe}] <= 1'b0;
      if (job_valid) sout_owed_q[{job_channel, job_subframe}] <= 1'b1;

      if (idle_now) in_frame_q <= 1'b0;
      if (frame_accept) begin
        accepted_q <= 1'b1;
        in_frame_q <= 1'b1;
        sorted_q <= 1'b0;
        started_q <= 0;
        order_valid_q <= 1'b0;
      end
      if (sort_q) begin
        sorted_q <= 1'b1;
        expected_jobs_q <= frame_jobs;
      end
      if (job_valid) begin
        started_q <= started_q + 1;
        order_valid_q <= 1'b1;
        last_job_q <= {job_subframe, job_channel};
      end
    end
  end

  // Reset and readiness of the ports
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !s_rin_tready && !s_sin_tready && !m_sout_tvalid && !m_rout_tvalid);

  a_input_ready :
  assert property (@(posedge clk) rst_n |-> s_rin_tready && s_sin_tready);

  // AXI4-Stream master rules
  a_sout_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sout_hold_q |-> m_sout_tvalid && m_sout_tdata == sout_data_q && m_sout_tuser == sout_user_q);

  a_rout_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rout_hold_q |-> m_rout_tvalid && m_rout_tdata == rout_data_q && m_rout_tuser == rout_user_q);

  // Slot invariant
  a_sout_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sout_start |-> accepted_q && int'(m_sout_tuser[5:1]) < NUM_CHANNELS
          && since_t0 == SLOT_FIRST + int'(m_sout_tuser) * SLOT_PITCH);

  a_rout_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rout_start |-> accepted_q && int'(m_rout_tuser[5:1]) < NUM_CHANNELS
          && since_t0 == SLOT_FIRST + int'(m_rout_tuser) * SLOT_PITCH);

  // Late handshakes and drops
  a_sout_late :
  assert property (@(posedge clk) disable iff (!rst_n) late_sout == sout_late_q);

  a_rout_late :
  assert property (@(posedge clk) disable iff (!rst_n) late_rout == rout_late_q);

  a_sout_drop :
  assert property (@(posedge clk) disable iff (!rst_n) drop_sout_valid |-> sout_hold_q);

  a_rout_drop :
  assert property (@(posedge clk) disable iff (!rst_n) drop_rout_valid |-> rout_hold_q);

  // Strobe acceptance
  a_strobe_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frame_accept || frame_reject) == strobe_q && !(frame_accept && frame_reject));

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept |-> idle && slots_passed);

  a_reject_busy :
  assert property (@(posedge clk) disable iff (!rst_n) frame_reject |-> !(idle && slots_passed));

  a_engine_busy :
  assert property (@(posedge clk) disable iff (!rst_n) engine_busy == (frame_accept || !idle));

  // Frame load at the first idle cycle
  a_frame_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) frame_load_valid == idle_now);

  a_frame_load_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_load_valid |-> int'(frame_load) == ((since_q < 65535) ? since_q : 65535));

  // A refit starts only while the engine runs
  a_nlp_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(nlp_busy) && nlp_busy |-> engine_busy);

  c_idle_waits_refit :
  cover property (@(posedge clk iff idle_waits_refit) disable iff (!rst_n)
      in_frame_q && nlp_busy && sout_pending_q == 0 && ready_d_q == ChannelMask
          && sorted_q && started_q == expected_jobs_q);

  // Job start rules
  a_job_parity :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !parity_q);

  a_job_credit :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !outstanding_q);

  a_job_ready :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> ready_q[job_channel]);

  a_job_after_sort :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> in_frame_q && sorted_q && !frame_accept && since_q >= 2);

  a_job_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> int'(job_channel) < NUM_CHANNELS && cfg_enable[job_channel]
          && (!job_subframe || cfg_wideband[job_channel]) && started_q < expected_jobs_q);

  a_job_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && order_valid_q |-> {job_subframe, job_channel} > last_job_q);

  // Engine side of the interface
  a_record_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rec_taken |-> outstanding_q);

  a_sout_write_owed :
  assert property (@(posedge clk) disable iff (!rst_n) sout_wr_valid |-> sout_pending_q > 0);

  a_sout_write_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sout_wr_valid |-> sout_owed_q[{sout_wr_channel, sout_wr_subframe}])
  else $error("Sout written for channel %0d subframe %0d, whose job has no Sout owed",
              sout_wr_channel, sout_wr_subframe);

  a_step_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_done |-> int'(step_done_channel) < NUM_CHANNELS);

  // Interesting cases
  c_reject :
  cover property (@(posedge clk iff frame_reject) disable iff (!rst_n) frame_reject);

  c_drop :
  cover property (@(posedge clk iff drop_sout_valid) disable iff (!rst_n) drop_sout_valid && drop_rout_valid);

  c_late :
  cover property (@(posedge clk iff late_sout) disable iff (!rst_n) late_sout);

  c_job_waits_ready :
  cover property (@(posedge clk iff job_waits_ready) disable iff (!rst_n)
      !outstanding_q && !parity_q && in_frame_q && sorted_q && started_q < expected_jobs_q
          && !job_valid);

endmodule

bind mh_frame mh_frame_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .SLOT_FIRST  (SLOT_FIRST),
    .SLOT_PITCH  (SLOT_PITCH)
) u_frame_sva (
    .clk(clk),
    .rst_n(rst_n),
    .frame_strobe(frame_strobe),
    .s_rin_tready(s_rin_tready),
    .s_sin_tready(s_sin_tready),
    .m_sout_tvalid(m_sout_tvalid),
    .m_sout_tready(m_sout_tready),
    .m_sout_tdata(m_sout_tdata),
    .m_sout_tuser(m_sout_tuser),
    .m_rout_tvalid(m_rout_tvalid),
    .m_rout_tready(m_rout_tready),
    .m_rout_tdata(m_rout_tdata),
    .m_rout_tuser(m_rout_tuser),
    .cfg_enable(cfg_enable),
    .cfg_wideband(cfg_wideband),
    .job_valid(job_valid),
    .job_channel(job_channel),
    .job_subframe(job_subframe),
    .step_done(step_done),
    .step_done_channel(step_done_channel),
    .rec_taken(rec_taken),
    .sout_wr_valid(sout_wr_valid),
    .sout_wr_channel(sout_wr_channel),
    .sout_wr_subframe(sout_wr_subframe),
    .nlp_busy(nlp_busy),
    .frame_accept(frame_accept),
    .frame_reject(frame_reject),
    .engine_busy(engine_busy),
    .frame_load_valid(frame_load_valid),
    .frame_load(frame_load),
    .drop_sout_valid(drop_sout_valid),
    .drop_rout_valid(drop_rout_valid),
    .late_sout(late_sout),
    .late_rout(late_rout)
);
