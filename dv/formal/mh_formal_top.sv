// Formal harness for the engine units

`include "mh_defs.vh"

module mh_formal_top #(
    parameter integer NUM_CHANNELS = 2,
    parameter integer MAX_TAPS = 8,
    parameter integer SLOT_FIRST = 4,
    parameter integer SLOT_PITCH = 2,
    // Latest step_done after the record is taken, in cycles, or 0 for no limit
    parameter integer STEP_WAIT = 0,
    // Latest rec_ready after rec_valid rises, in cycles, or 0 for no limit
    parameter integer RECORD_WAIT = 0,
    // Latest sout_wr_valid after the record is taken, in cycles, or 0 for no limit
    parameter integer SOUT_WAIT = 0,
    // Longest run of nlp_busy, in cycles, or 0 for any run starting anywhere
    parameter integer BUSY_WAIT = 0,
    // Longest pass from job_valid to rec_taken, and longest gap between passes
    parameter integer PASS_BOUND = 22,
    parameter integer GAP_BOUND = 10
) (
    input wire clk,
    input wire rst_n,
    input wire frame_strobe,

    input wire                    s_rin_tvalid,
    input wire [`MH_SAMPLE_W-1:0] s_rin_tdata,
    input wire [ `MH_TUSER_W-1:0] s_rin_tuser,
    input wire                    s_sin_tvalid,
    input wire [`MH_SAMPLE_W-1:0] s_sin_tdata,
    input wire [ `MH_TUSER_W-1:0] s_sin_tuser,
    input wire                    m_sout_tready,
    input wire                    m_rout_tready,

    // Tail side, chosen freely within the assumptions below
    input wire                        tail_rec_ready,
    input wire [    `MH_STEP_A_W-1:0] tail_step_a,
    input wire [    `MH_STEP_B_W-1:0] tail_step_b,
    input wire [     `MH_SHIFT_W-1:0] tail_step_shift,
    input wire [      `MH_MODE_W-1:0] tail_step_mode,
    input wire                        tail_step_disable,
    input wire                        tail_step_done,
    input wire [        `MH_CH_W-1:0] tail_step_done_channel,
    input wire                        tail_sout_wr_valid,
    input wire [    `MH_SAMPLE_W-1:0] tail_sout_wr_data,
    input wire                        tail_nlp_busy,
    input wire [`MH_MAX_CHANNELS-1:0] shadow_enable,
    input wire [`MH_MAX_CHANNELS-1:0] shadow_wideband,
    input wire [`MH_MAX_CHANNELS-1:0] restart_choice
);

  localparam integer MapW = `MH_MAX_CHANNELS;
  localparam [MapW-1:0] ChannelMask = {MapW{1'b1}} >> (MapW - NUM_CHANNELS);
  localparam integer ChannelW = $clog2(NUM_CHANNELS);
  localparam integer Banks = 4;
  localparam integer BankAddrW = $clog2(NUM_CHANNELS * MAX_TAPS / 4);
  localparam integer PairW = 9;
  localparam integer StepW = $clog2(STEP_WAIT + 2);
  localparam integer RecordW = $clog2(RECORD_WAIT + 2);
  localparam [StepW-1:0] StepLast = STEP_WAIT - 1;
  localparam [RecordW-1:0] RecordLast = RECORD_WAIT - 1;
  localparam integer SoutW = $clog2(SOUT_WAIT + 2);
  localparam integer BusyW = $clog2(BUSY_WAIT + 2);
  localparam [SoutW-1:0] SoutLast = SOUT_WAIT - 1;
  localparam [BusyW-1:0] BusyLast = BUSY_WAIT;

  // Start from reset
  reg initial_reg = 1'b1;

  always @(posedge clk) begin
    initial_reg <= 1'b0;
  end

  always @* begin
    if (initial_reg) begin
      assume (!rst_n);
    end
  end

  // Unit connections, as in the top level
  wire                      s_rin_tready;
  wire                      s_sin_tready;
  wire                      m_sout_tvalid;
  wire [  `MH_SAMPLE_W-1:0] m_sout_tdata;
  wire [   `MH_TUSER_W-1:0] m_sout_tuser;
  wire                      m_rout_tvalid;
  wire [  `MH_SAMPLE_W-1:0] m_rout_tdata;
  wire [   `MH_TUSER_W-1:0] m_rout_tuser;

  reg  [          MapW-1:0] cfg_enable_reg;
  reg  [          MapW-1:0] cfg_wideband_reg;
  wire [          MapW-1:0] cfg_enable;
  wire [          MapW-1:0] cfg_wideband;
  wire [          MapW-1:0] chan_restart;

  wire                      job_valid;
  wire [      `MH_CH_W-1:0] job_channel;
  wire                      job_subframe;
  wire                      job_wideband;
  wire [  `MH_SAMPLE_W-1:0] job_rin;
  wire [  `MH_SAMPLE_W-1:0] job_sin;
  wire                      job_missing;

  wire [  `MH_SAMPLE_W-1:0] mem_oldest;
  wire                      mem_rd_valid;
  wire                      mem_rd_last;
  wire [    `MH_COEF_W-1:0] mem_coef0;
  wire [    `MH_COEF_W-1:0] mem_coef1;
  wire [  `MH_SAMPLE_W-1:0] mem_hist0;
  wire [  `MH_SAMPLE_W-1:0] mem_hist1;
  wire                      coef_wr_valid;
  wire [      `MH_CH_W-1:0] coef_wr_channel;
  wire [         PairW-1:0] coef_wr_pair;
  wire [    `MH_COEF_W-1:0] coef_wr_data0;
  wire [    `MH_COEF_W-1:0] coef_wr_data1;

  wire                      rec_valid;
  wire                      rec_taken;
  wire [      `MH_CH_W-1:0] rec_channel;
  wire                      rec_subframe;
  wire                      rec_wideband;
  wire [  `MH_SAMPLE_W-1:0] rec_rin;
  wire [  `MH_SAMPLE_W-1:0] rec_sin;
  wire [  `MH_SAMPLE_W-1:0] rec_oldest;
  wire [  `MH_SAMPLE_W-1:0] rec_y;
  wire [  `MH_SAMPLE_W-1:0] rec_e;
  wire [  `MH_SAMPLE_W-1:0] rec_sout;
  wire [      `MH_L1_W-1:0] rec_l1;
  wire [`MH_WEIGHTED_W-1:0] rec_weighted;
  wire [  `MH_SAMPLE_W-1:0] rec_max_abs;
  wire                      rec_missing;
  wire [    `MH_MODE_W-1:0] rec_mode;
  wire                      rec_disable;

  wire                      frame_accept;
  wire                      frame_reject;
  wire                      frame_load_valid;
  wire [   `MH_COUNT_W-1:0] frame_load;
  wire                      engine_busy;
  wire                      underrun_valid;
  wire [        2*MapW-1:0] underrun_map;
  wire                      unexpected_valid;
  wire                      overrun_rin_valid;
  wire [      `MH_CH_W-1:0] overrun_rin_channel;
  wire                      overrun_sin_valid;
  wire [      `MH_CH_W-1:0] overrun_sin_channel;
  wire                      illegal_rin;
  wire                      illegal_sin;
  wire                      drop_sout_valid;
  wire [      `MH_CH_W-1:0] drop_sout_channel;
  wire                      drop_rout_valid;
  wire [      `MH_CH_W-1:0] drop_rout_channel;
  wire                      late_sout;
  wire                      late_rout;

  // Copy the shadow configuration at the strobe
  reg                       restart_window_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_enable_reg <= {MapW{1'b0}};
      cfg_wideband_reg <= {MapW{1'b0}};
      restart_window_reg <= 1'b0;
    end else begin
      if (frame_accept) begin
        cfg_enable_reg   <= shadow_enable & ChannelMask;
        cfg_wideband_reg <= shadow_wideband & ChannelMask;
      end
      restart_window_reg <= frame_accept;
    end
  end

  assign cfg_enable   = cfg_enable_reg;
  assign cfg_wideband = cfg_wideband_reg;

  // Restart any channel, but only in T0+1
  assign chan_restart = restart_window_reg ? (restart_choice & ChannelMask) : {MapW{1'b0}};

  // Track the records whose scalars are still owed
  reg [NUM_CHANNELS-1:0] owed_reg;

  always @(posedge clk) begin : owed_state
    integer channel;
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
      if (!rst_n) begin
        owed_reg[channel] <= 1'b0;
      end else if (rec_taken && rec_channel == channel) begin
        owed_reg[channel] <= 1'b1;
      end else if (tail_step_done && tail_step_done_channel == channel) begin
        owed_reg[channel] <= 1'b0;
      end
    end
  end

  // Answer only records that were taken
  always @* begin
    if (rst_n && tail_step_done) begin
      assume (tail_step_done_channel < NUM_CHANNELS);
      assume (owed_reg[tail_step_done_channel[ChannelW-1:0]]);
    end
  end

  // Bound the scalar delay
  genvar channel;
  generate
    if (STEP_WAIT > 0) begin : g_step_wait
      for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
        reg [StepW-1:0] age_reg;

        always @(posedge clk) begin
          if (!rst_n || !owed_reg[channel] || (rec_taken && rec_channel == channel)) begin
            age_reg <= {StepW{1'b0}};
          end else begin
            age_reg <= age_reg + 1'b1;
          end
        end

        always @* begin
          if (rst_n && owed_reg[channel] && age_reg == StepLast) begin
            assume (tail_step_done && tail_step_done_channel == channel);
          end
        end
      end
    end
  endgenerate

  // Owe one Sout for the record in progress
  //
  // The processor takes one record at a time, so no record is taken while its
  // Sout is owed, and the Sout carries the channel and subframe of that record.
  reg                sout_owed_reg;
  reg [`MH_CH_W-1:0] sout_channel_reg;
  reg                sout_subframe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sout_owed_reg <= 1'b0;
      sout_channel_reg <= {`MH_CH_W{1'b0}};
      sout_subframe_reg <= 1'b0;
    end else if (rec_taken) begin
      sout_owed_reg <= 1'b1;
      sout_channel_reg <= rec_channel;
      sout_subframe_reg <= rec_subframe;
    end else if (tail_sout_wr_valid) begin
      sout_owed_reg <= 1'b0;
    end
  end

  always @* begin
    if (rst_n && tail_sout_wr_valid) begin
      assume (sout_owed_reg);
    end
    if (rst_n && sout_owed_reg) begin
      assume (!tail_rec_ready);
    end
  end

  // Bound the Sout delay
  generate
    if (SOUT_WAIT > 0) begin : g_sout_wait
      reg [SoutW-1:0] age_reg;

      always @(posedge clk) begin
        if (!rst_n || !sout_owed_reg || tail_sout_wr_valid) begin
          age_reg <= {SoutW{1'b0}};
        end else begin
          age_reg <= age_reg + 1'b1;
        end
      end

      always @* begin
        if (rst_n && sout_owed_reg && age_reg == SoutLast) begin
          assume (tail_sout_wr_valid);
        end
      end
    end
  endgenerate

  // Raise nlp_busy only with a record and bound its run
  generate
    if (BUSY_WAIT > 0) begin : g_busy_wait
      reg busy_last_reg;
      reg [BusyW-1:0] busy_age_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_last_reg <= 1'b0;
          busy_age_reg  <= {BusyW{1'b0}};
        end else begin
          busy_last_reg <= tail_nlp_busy;
          if (!tail_nlp_busy) begin
            busy_age_reg <= {BusyW{1'b0}};
          end else begin
            busy_age_reg <= busy_age_reg + 1'b1;
          end
        end
      end

      always @* begin
        if (rst_n && tail_nlp_busy && !busy_last_reg) begin
          assume (sout_owed_reg);
        end
        if (rst_n && busy_age_reg == BusyLast) begin
          assume (!tail_nlp_busy);
        end
      end

      // Reach a first idle cycle that waited for the refit
      always @* begin
        if (rst_n) begin
          cover (frame_load_valid && busy_last_reg);
        end
      end
    end
  endgenerate

  // Bound the record wait
  generate
    if (RECORD_WAIT > 0) begin : g_record_wait
      reg [RecordW-1:0] age_reg;

      always @(posedge clk) begin
        if (!rst_n || !rec_valid || rec_taken) begin
          age_reg <= {RecordW{1'b0}};
        end else begin
          age_reg <= age_reg + 1'b1;
        end
      end

      always @* begin
        if (rst_n && rec_valid && age_reg == RecordLast) begin
          assume (tail_rec_ready);
        end
      end
    end
  endgenerate

  mh_frame #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS),
      .SLOT_FIRST(SLOT_FIRST),
      .SLOT_PITCH(SLOT_PITCH)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .frame_strobe(frame_strobe),
      .s_rin_tvalid(s_rin_tvalid),
      .s_rin_tready(s_rin_tready),
      .s_rin_tdata(s_rin_tdata),
      .s_rin_tuser(s_rin_tuser),
      .s_sin_tvalid(s_sin_tvalid),
      .s_sin_tready(s_sin_tready),
      .s_sin_tdata(s_sin_tdata),
      .s_sin_tuser(s_sin_tuser),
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
      .job_wideband(job_wideband),
      .job_rin(job_rin),
      .job_sin(job_sin),
      .job_missing(job_missing),
      .step_done(tail_step_done),
      .step_done_channel(tail_step_done_channel),
      .rec_taken(rec_taken),
      .sout_wr_valid(tail_sout_wr_valid),
      .sout_wr_channel(sout_channel_reg),
      .sout_wr_subframe(sout_subframe_reg),
      .sout_wr_data(tail_sout_wr_data),
      .nlp_busy(tail_nlp_busy),
      .frame_accept(frame_accept),
      .frame_reject(frame_reject),
      .frame_load_valid(frame_load_valid),
      .frame_load(frame_load),
      .engine_busy(engine_busy),
      .underrun_valid(underrun_valid),
      .underrun_map(underrun_map),
      .unexpected_valid(unexpected_valid),
      .overrun_rin_valid(overrun_rin_valid),
      .overrun_rin_channel(overrun_rin_channel),
      .overrun_sin_valid(overrun_sin_valid),
      .overrun_sin_channel(overrun_sin_channel),
      .illegal_rin(illegal_rin),
      .illegal_sin(illegal_sin),
      .drop_sout_valid(drop_sout_valid),
      .drop_sout_channel(drop_sout_channel),
      .drop_rout_valid(drop_rout_valid),
      .drop_rout_channel(drop_rout_channel),
      .late_sout(late_sout),
      .late_rout(late_rout)
  );

  mh_mem #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .chan_restart(chan_restart),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .job_wideband(job_wideband),
      .job_rin(job_rin),
      .mem_oldest(mem_oldest),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_last(mem_rd_last),
      .mem_coef0(mem_coef0),
      .mem_coef1(mem_coef1),
      .mem_hist0(mem_hist0),
      .mem_hist1(mem_hist1),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_channel(coef_wr_channel),
      .coef_wr_pair(coef_wr_pair),
      .coef_wr_data0(coef_wr_data0),
      .coef_wr_data1(coef_wr_data1)
  );

  mh_filt #(
      .MAX_TAPS(MAX_TAPS)
  ) u_filt (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .job_subframe(job_subframe),
      .job_wideband(job_wideband),
      .job_rin(job_rin),
      .job_sin(job_sin),
      .job_missing(job_missing),
      .step_a(tail_step_a),
      .step_b(tail_step_b),
      .step_shift(tail_step_shift),
      .step_mode(tail_step_mode),
      .step_disable(tail_step_disable),
      .mem_oldest(mem_oldest),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_last(mem_rd_last),
      .mem_coef0(mem_coef0),
      .mem_coef1(mem_coef1),
      .mem_hist0(mem_hist0),
      .mem_hist1(mem_hist1),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_channel(coef_wr_channel),
      .coef_wr_pair(coef_wr_pair),
      .coef_wr_data0(coef_wr_data0),
      .coef_wr_data1(coef_wr_data1),
      .rec_valid(rec_valid),
      .rec_ready(tail_rec_ready),
      .rec_taken(rec_taken),
      .rec_channel(rec_channel),
      .rec_subframe(rec_subframe),
      .rec_wideband(rec_wideband),
      .rec_rin(rec_rin),
      .rec_sin(rec_sin),
      .rec_oldest(rec_oldest),
      .rec_y(rec_y),
      .rec_e(rec_e),
      .rec_sout(rec_sout),
      .rec_l1(rec_l1),
      .rec_weighted(rec_weighted),
      .rec_max_abs(rec_max_abs),
      .rec_missing(rec_missing),
      .rec_mode(rec_mode),
      .rec_disable(rec_disable)
  );

  // Probe the eight banks and their requests
  wire [          Banks-1:0] coef_bank_en;
  wire [          Banks-1:0] coef_bank_we;
  wire [Banks*BankAddrW-1:0] coef_bank_addr;
  wire [          Banks-1:0] hist_bank_en;
  wire [          Banks-1:0] hist_bank_we;

  genvar bank;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_probe
      assign coef_bank_en[bank] = u_mem.g_bank[bank].u_coef.en;
      assign coef_bank_we[bank] = u_mem.g_bank[bank].u_coef.we;
      assign coef_bank_addr[bank*BankAddrW+:BankAddrW] = u_mem.g_bank[bank].u_coef.addr;
      assign hist_bank_en[bank] = u_mem.g_bank[bank].u_hist.en;
      assign hist_bank_we[bank] = u_mem.g_bank[bank].u_hist.we;
    end
  endgenerate

  mh_invariants_formal #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS),
      .SLOT_FIRST(SLOT_FIRST),
      .SLOT_PITCH(SLOT_PITCH),
      .PASS_BOUND(PASS_BOUND),
      .GAP_BOUND(GAP_BOUND)
  ) u_invariants (
      .clk(clk),
      .rst_n(rst_n),
      .frame_accept(frame_accept),
      .engine_busy(engine_busy),
      .cfg_enable(cfg_enable),
      .cfg_wideband(cfg_wideband),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .job_subframe(job_subframe),
      .job_wideband(job_wideband),
      .step_mode(tail_step_mode),
      .rec_taken(rec_taken),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_pair(coef_wr_pair),
      .coef_bank_en(coef_bank_en),
      .coef_bank_we(coef_bank_we),
      .coef_bank_addr(coef_bank_addr),
      .hist_bank_en(hist_bank_en),
      .hist_bank_we(hist_bank_we),
      .coef_read0_req(u_mem.coef_read0_req),
      .coef_read1_req(u_mem.coef_read1_req),
      .coef_write0_req(u_mem.coef_write0_req),
      .coef_write1_req(u_mem.coef_write1_req),
      .hist_gap_read_req(u_mem.hist_gap_read_req),
      .hist_gap_write_req(u_mem.hist_gap_write_req),
      .hist_read0_req(u_mem.hist_read0_req),
      .hist_read1_req(u_mem.hist_read1_req),
      .slot_run(u_frame.slot_run_reg),
      .slot_wait(u_frame.slot_wait_reg),
      .slot_entry(u_frame.slot_entry_reg),
      .slot_final(u_frame.slot_final_reg),
      .slots_done(u_frame.slots_done_reg),
      .sout_fresh(u_frame.u_sout_out.out_fresh_reg),
      .rout_fresh(u_frame.u_rout_out.out_fresh_reg),
      .m_sout_tvalid(m_sout_tvalid),
      .m_sout_tready(m_sout_tready),
      .m_sout_tuser(m_sout_tuser),
      .m_rout_tvalid(m_rout_tvalid),
      .m_rout_tready(m_rout_tready),
      .m_rout_tuser(m_rout_tuser)
  );

endmodule
