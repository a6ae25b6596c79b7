// Engine invariant checker for the proofs

`include "mh_defs.vh"

module mh_invariants_formal #(
    parameter integer NUM_CHANNELS = 2,
    parameter integer MAX_TAPS = 8,
    parameter integer SLOT_FIRST = 4,
    parameter integer SLOT_PITCH = 2,
    parameter integer PASS_BOUND = 22,
    parameter integer GAP_BOUND = 10,
    localparam integer Banks = 4,
    localparam integer BankAddrW = $clog2(NUM_CHANNELS * MAX_TAPS / 4)
) (
    input wire clk,
    input wire rst_n,

    input wire                        frame_accept,
    input wire                        engine_busy,
    input wire [`MH_MAX_CHANNELS-1:0] cfg_enable,
    input wire [`MH_MAX_CHANNELS-1:0] cfg_wideband,

    input wire                  job_valid,
    input wire [  `MH_CH_W-1:0] job_channel,
    input wire                  job_subframe,
    input wire                  job_wideband,
    input wire [`MH_MODE_W-1:0] step_mode,
    input wire                  rec_taken,
    input wire                  coef_wr_valid,
    input wire [           8:0] coef_wr_pair,

    input wire [          Banks-1:0] coef_bank_en,
    input wire [          Banks-1:0] coef_bank_we,
    input wire [Banks*BankAddrW-1:0] coef_bank_addr,
    input wire [          Banks-1:0] hist_bank_en,
    input wire [          Banks-1:0] hist_bank_we,
    input wire [          Banks-1:0] coef_read0_req,
    input wire [          Banks-1:0] coef_read1_req,
    input wire [          Banks-1:0] coef_write0_req,
    input wire [          Banks-1:0] coef_write1_req,
    input wire [          Banks-1:0] hist_gap_read_req,
    input wire [          Banks-1:0] hist_gap_write_req,
    input wire [          Banks-1:0] hist_read0_req,
    input wire [          Banks-1:0] hist_read1_req,

    input wire                   slot_run,
    input wire [           15:0] slot_wait,
    input wire [`MH_TUSER_W-1:0] slot_entry,
    input wire                   slot_final,
    input wire                   slots_done,
    input wire                   sout_fresh,
    input wire                   rout_fresh,

    input wire                   m_sout_tvalid,
    input wire                   m_sout_tready,
    input wire [`MH_TUSER_W-1:0] m_sout_tuser,
    input wire                   m_rout_tvalid,
    input wire                   m_rout_tready,
    input wire [`MH_TUSER_W-1:0] m_rout_tuser
);

  localparam integer ChannelW = $clog2(NUM_CHANNELS);
  localparam integer EntryW = ChannelW + 1;
  localparam integer Entries = 2 * NUM_CHANNELS;
  localparam integer OffsetW = $clog2(MAX_TAPS) - 2;
  localparam integer PairCountW = $clog2(MAX_TAPS / 2) + 1;
  localparam [MAX_TAPS-1:0] WideTaps = {MAX_TAPS{1'b1}};
  localparam [MAX_TAPS-1:0] NarrowTaps = {MAX_TAPS{1'b1}} >> (MAX_TAPS / 2);
  localparam [PairCountW-1:0] WidePairs = MAX_TAPS / 2;
  localparam [PairCountW-1:0] NarrowPairs = MAX_TAPS / 4;
  localparam integer LastSlot = SLOT_FIRST + (Entries - 1) * SLOT_PITCH;
  localparam integer TimerW = $clog2(LastSlot + 2) + 1;
  localparam [TimerW-1:0] TimerMax = {TimerW{1'b1}};
  localparam integer SegmentW = $clog2(PASS_BOUND + GAP_BOUND + 1) + 1;
  localparam [SegmentW-1:0] SegmentMax = {SegmentW{1'b1}};

`ifdef CHECK_SLOTS
  // Count cycles from T0 of the last accepted strobe
  reg frame_seen_reg;
  reg [TimerW-1:0] timer_reg;
  wire [TimerW-1:0] offset = frame_accept ? {TimerW{1'b0}} : timer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_seen_reg <= 1'b0;
      timer_reg <= {TimerW{1'b0}};
    end else if (frame_accept) begin
      frame_seen_reg <= 1'b1;
      timer_reg <= {{(TimerW - 1) {1'b0}}, 1'b1};
    end else if (timer_reg != TimerMax) begin
      timer_reg <= timer_reg + 1'b1;
    end
  end

  // Find the first cycle of each beat
  reg sout_waiting_reg;
  reg rout_waiting_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sout_waiting_reg <= 1'b0;
      rout_waiting_reg <= 1'b0;
    end else begin
      sout_waiting_reg <= m_sout_tvalid && !m_sout_tready;
      rout_waiting_reg <= m_rout_tvalid && !m_rout_tready;
    end
  end

  wire sout_start = m_sout_tvalid && !sout_waiting_reg;
  wire rout_start = m_rout_tvalid && !rout_waiting_reg;

  // Check each beat against the slot of its tuser
  wire sout_in_slot = frame_seen_reg && (m_sout_tuser < Entries) &&
      (SLOT_FIRST + m_sout_tuser * SLOT_PITCH == offset);
  wire rout_in_slot = frame_seen_reg && (m_rout_tuser < Entries) &&
      (SLOT_FIRST + m_rout_tuser * SLOT_PITCH == offset);

  always @* begin
    if (rst_n && sout_start) begin
      assert (sout_in_slot);
    end
    if (rst_n && rout_start) begin
      assert (rout_in_slot);
    end
  end

`ifdef SLOT_LEMMAS
  // Relate the slot timer and the output registers to the count
  // These lemmas make the slot check 1-inductive. Without them the solver
  // has to rediscover the timer relation across a whole frame.
  wire timer_matches = frame_seen_reg && !slots_done && !slot_final &&
      (slot_entry < Entries) && (timer_reg + slot_wait == SLOT_FIRST - 1 + slot_entry * SLOT_PITCH);
  wire final_matches = frame_seen_reg && !slot_run && !slots_done && (timer_reg == LastSlot);
  wire idle_matches = slots_done == (!slot_run && !slot_final);
  wire sout_matches = frame_seen_reg && (m_sout_tuser < Entries) &&
      (timer_reg == SLOT_FIRST + m_sout_tuser * SLOT_PITCH);
  wire rout_matches = frame_seen_reg && (m_rout_tuser < Entries) &&
      (timer_reg == SLOT_FIRST + m_rout_tuser * SLOT_PITCH);

  always @* begin
    if (rst_n) begin
      assert (!slot_run || timer_matches);
      assert (!slot_final || final_matches);
      assert (idle_matches);
      assert (frame_seen_reg || (slots_done && !sout_fresh && !rout_fresh));
      assert (!sout_fresh || (m_sout_tvalid && sout_matches));
      assert (!rout_fresh || (m_rout_tvalid && rout_matches));
      assert (sout_waiting_reg == (m_sout_tvalid && !sout_fresh));
      assert (rout_waiting_reg == (m_rout_tvalid && !rout_fresh));
    end
  end
`endif

  // Reach slots of both channels
  always @* begin
    if (rst_n) begin
      cover (rout_start && m_rout_tuser == 0);
      cover (sout_start && m_sout_tuser == Entries - 2);
    end
  end
`endif

`ifdef CHECK_WRITES
  // Follow the pass from job_valid to rec_taken
  reg pass_open_reg;
  reg mode_cycle_reg;
  reg mode_known_reg;
  reg [ChannelW-1:0] pass_channel_reg;
  reg pass_wideband_reg;
  reg [`MH_MODE_W-1:0] pass_mode_reg;
  reg [MAX_TAPS-1:0] written_reg;

  wire [`MH_MODE_W-1:0] mode_now = mode_cycle_reg ? step_mode : pass_mode_reg;
  wire writing = (mode_now == `MH_MODE_ADAPT) || (mode_now == `MH_MODE_CLEAR);
  wire [MAX_TAPS-1:0] pass_taps = pass_wideband_reg ? WideTaps : NarrowTaps;

  // Decode the taps written in this cycle from the bank ports
  reg [MAX_TAPS-1:0] taps_now;
  reg foreign_write;

  always @* begin : decode_writes
    integer bank;
    reg [BankAddrW-1:0] word;
    taps_now = {MAX_TAPS{1'b0}};
    foreign_write = 1'b0;
    for (bank = 0; bank < Banks; bank = bank + 1) begin
      word = coef_bank_addr[bank*BankAddrW+:BankAddrW];
      if (coef_bank_en[bank] && coef_bank_we[bank]) begin
        taps_now[{word[OffsetW-1:0], bank[1:0]}] = 1'b1;
        if (word[BankAddrW-1:OffsetW] != pass_channel_reg) begin
          foreign_write = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_open_reg <= 1'b0;
      mode_cycle_reg <= 1'b0;
      mode_known_reg <= 1'b0;
      pass_channel_reg <= {ChannelW{1'b0}};
      pass_wideband_reg <= 1'b0;
      pass_mode_reg <= `MH_MODE_HOLD;
      written_reg <= {MAX_TAPS{1'b0}};
    end else begin
      mode_cycle_reg <= job_valid;
      if (job_valid) begin
        pass_open_reg <= 1'b1;
        mode_known_reg <= 1'b0;
        pass_channel_reg <= job_channel[ChannelW-1:0];
        pass_wideband_reg <= job_wideband;
        written_reg <= {MAX_TAPS{1'b0}};
      end else begin
        if (rec_taken) begin
          pass_open_reg <= 1'b0;
        end
        written_reg <= written_reg | taps_now;
      end
      if (mode_cycle_reg) begin
        mode_known_reg <= 1'b1;
        pass_mode_reg  <= step_mode;
      end
    end
  end

  // Check that writes belong to the open pass, once per tap
  wire write_legal = pass_open_reg && (mode_known_reg || mode_cycle_reg) && writing &&
      !foreign_write && ((taps_now & ~pass_taps) == {MAX_TAPS{1'b0}}) &&
      ((taps_now & written_reg) == {MAX_TAPS{1'b0}});
  wire pass_complete = pass_open_reg && mode_known_reg &&
      ((written_reg | taps_now) == (writing ? pass_taps : {MAX_TAPS{1'b0}}));

  always @* begin
    if (rst_n && job_valid) begin
      assert (!pass_open_reg && job_channel < NUM_CHANNELS);
    end
    if (rst_n && taps_now != {MAX_TAPS{1'b0}}) begin
      assert (write_legal);
    end
    if (rst_n && rec_taken) begin
      assert (pass_complete);
    end
  end

  // Check that every expected sample gets exactly one pass per frame
  reg [Entries-1:0] issued_reg;
  reg busy_last_reg;
  reg [Entries-1:0] expected;

  always @* begin : expected_entries
    integer channel;
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
      expected[2*channel]   = cfg_enable[channel];
      expected[2*channel+1] = cfg_enable[channel] && cfg_wideband[channel];
    end
  end

  wire [EntryW-1:0] job_entry = {job_channel[ChannelW-1:0], job_subframe};
  wire job_legal = engine_busy && !frame_accept && expected[job_entry] &&
      !issued_reg[job_entry] && (job_wideband == cfg_wideband[job_channel]);

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= {Entries{1'b0}};
      busy_last_reg <= 1'b0;
    end else begin
      busy_last_reg <= engine_busy;
      if (frame_accept) begin
        issued_reg <= {Entries{1'b0}};
      end else if (job_valid) begin
        issued_reg[job_entry] <= 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n && job_valid) begin
      assert (job_legal);
    end
    if (rst_n && busy_last_reg && !engine_busy) begin
      assert (issued_reg == expected);
    end
  end

  // Reach a full wideband write pass and a frame with both channels
  always @* begin
    if (rst_n) begin
      cover (rec_taken && pass_complete && writing && pass_wideband_reg);
      cover (busy_last_reg && !engine_busy && issued_reg[0] && issued_reg[Entries-2]);
    end
  end
`endif

`ifdef CHECK_BANKS
  // Model the pass reads, pair t in cycle J+2+t
  reg read_wait_reg;
  reg read_wideband_reg;
  reg [PairCountW-1:0] read_left_reg;
  reg [PairCountW-1:0] read_pair_reg;

  wire reading = read_left_reg != {PairCountW{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      read_wait_reg <= 1'b0;
      read_wideband_reg <= 1'b0;
      read_left_reg <= {PairCountW{1'b0}};
      read_pair_reg <= {PairCountW{1'b0}};
    end else begin
      read_wait_reg <= job_valid;
      if (job_valid) begin
        read_wideband_reg <= job_wideband;
      end
      if (read_wait_reg) begin
        read_left_reg <= read_wideband_reg ? WidePairs : NarrowPairs;
        read_pair_reg <= {PairCountW{1'b0}};
      end else if (reading) begin
        read_left_reg <= read_left_reg - 1'b1;
        read_pair_reg <= read_pair_reg + 1'b1;
      end
    end
  end

  wire [Banks-1:0] model_read0 = reading ? (4'b0001 << {read_pair_reg[0], 1'b0}) : 4'b0000;
  wire [Banks-1:0] model_read1 = reading ? (4'b0010 << {read_pair_reg[0], 1'b0}) : 4'b0000;

  // Map each write-back to the bank pair of its pair index
  wire [Banks-1:0] port_write0 = coef_wr_valid ? (4'b0001 << {coef_wr_pair[0], 1'b0}) : 4'b0000;
  wire [Banks-1:0] port_write1 = coef_wr_valid ? (4'b0010 << {coef_wr_pair[0], 1'b0}) : 4'b0000;

  // Count the requests on each bank
  reg banks_single;
  reg banks_match;

  always @* begin : count_requests
    integer bank;
    reg [3:0] coef_requests;
    reg [3:0] hist_requests;
    banks_single = 1'b1;
    banks_match  = 1'b1;
    for (bank = 0; bank < Banks; bank = bank + 1) begin
      coef_requests = {
        coef_read0_req[bank], coef_read1_req[bank], coef_write0_req[bank], coef_write1_req[bank]
      };
      hist_requests = {
        hist_gap_read_req[bank],
        hist_gap_write_req[bank],
        hist_read0_req[bank],
        hist_read1_req[bank]
      };
      if ((coef_requests & (coef_requests - 1'b1)) != 4'd0 ||
          (hist_requests & (hist_requests - 1'b1)) != 4'd0) begin
        banks_single = 1'b0;
      end
      if (coef_bank_en[bank] != (rst_n && coef_requests != 4'd0) ||
          (coef_bank_en[bank] && coef_bank_we[bank] !=
           (coef_write0_req[bank] || coef_write1_req[bank])) ||
          hist_bank_en[bank] != (rst_n && hist_requests != 4'd0) ||
          (hist_bank_en[bank] && hist_bank_we[bank] != hist_gap_write_req[bank])) begin
        banks_match = 1'b0;
      end
    end
  end

  wire reads_on_schedule = (coef_read0_req == model_read0) && (coef_read1_req == model_read1);
  wire writes_on_port = (coef_write0_req == port_write0) && (coef_write1_req == port_write1);

  always @* begin
    if (rst_n) begin
      assert (banks_single);
      assert (banks_match);
      assert (reads_on_schedule);
      assert (writes_on_port);
    end
  end

`ifdef COVER_OVERLAP
  // Reach a write-back while the pass is still reading
  always @* begin
    if (rst_n) begin
      cover ((coef_write0_req | coef_write1_req) != 4'd0 && reading);
    end
  end
`endif
`endif

`ifdef CHECK_PROGRESS
  // Time every pass and every gap between passes of a busy engine
  // A frame has at most 2*NUM_CHANNELS passes, so it is idle by
  // T0 + 2*NUM_CHANNELS*(PASS_BOUND + 1) + (2*NUM_CHANNELS + 1)*GAP_BOUND.
  reg in_pass_reg;
  reg [SegmentW-1:0] pass_age_reg;
  reg [SegmentW-1:0] gap_age_reg;

  wire in_gap = engine_busy && !in_pass_reg && !job_valid;
  wire [SegmentW-1:0] gap_age = frame_accept ? {SegmentW{1'b0}} : gap_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_pass_reg  <= 1'b0;
      pass_age_reg <= {SegmentW{1'b0}};
      gap_age_reg  <= {SegmentW{1'b0}};
    end else begin
      if (job_valid) begin
        in_pass_reg <= 1'b1;
      end else if (rec_taken) begin
        in_pass_reg <= 1'b0;
      end
      if (job_valid) begin
        pass_age_reg <= {{(SegmentW - 1) {1'b0}}, 1'b1};
      end else if (in_pass_reg && pass_age_reg != SegmentMax) begin
        pass_age_reg <= pass_age_reg + 1'b1;
      end
      if (!in_gap) begin
        gap_age_reg <= {SegmentW{1'b0}};
      end else if (gap_age != SegmentMax) begin
        gap_age_reg <= gap_age + 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n && in_pass_reg && !rec_taken) begin
      assert (pass_age_reg < PASS_BOUND);
    end
    if (rst_n && in_gap) begin
      assert (gap_age < GAP_BOUND);
    end
  end

  // Reach the longest pass and the longest gap
  always @* begin
    if (rst_n) begin
      cover (in_pass_reg && rec_taken && pass_age_reg == PASS_BOUND);
      cover (in_gap && gap_age == GAP_BOUND - 1);
    end
  end
`endif

endmodule
