// Frame sequencer and sample ports

`include "mh_defs.vh"

module mh_frame #(
    parameter integer NUM_CHANNELS = 32,
    // The frame logic does not depend on the tap count.
    /* verilator lint_off UNUSEDPARAM */
    parameter integer MAX_TAPS = 1024,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer SLOT_FIRST = 64,
    parameter integer SLOT_PITCH = 720
) (
    input wire clk,
    input wire rst_n,
    input wire frame_strobe,

    input  wire                    s_rin_tvalid,
    output wire                    s_rin_tready,
    input  wire [`MH_SAMPLE_W-1:0] s_rin_tdata,
    input  wire [ `MH_TUSER_W-1:0] s_rin_tuser,

    input  wire                    s_sin_tvalid,
    output wire                    s_sin_tready,
    input  wire [`MH_SAMPLE_W-1:0] s_sin_tdata,
    input  wire [ `MH_TUSER_W-1:0] s_sin_tuser,

    output wire                    m_sout_tvalid,
    input  wire                    m_sout_tready,
    output wire [`MH_SAMPLE_W-1:0] m_sout_tdata,
    output wire [ `MH_TUSER_W-1:0] m_sout_tuser,

    output wire                    m_rout_tvalid,
    input  wire                    m_rout_tready,
    output wire [`MH_SAMPLE_W-1:0] m_rout_tdata,
    output wire [ `MH_TUSER_W-1:0] m_rout_tuser,

    input wire [`MH_MAX_CHANNELS-1:0] cfg_enable,
    input wire [`MH_MAX_CHANNELS-1:0] cfg_wideband,

    output wire                    job_valid,
    output wire [    `MH_CH_W-1:0] job_channel,
    output wire                    job_subframe,
    output wire                    job_wideband,
    output wire [`MH_SAMPLE_W-1:0] job_rin,
    output wire [`MH_SAMPLE_W-1:0] job_sin,
    output wire                    job_missing,

    input wire                step_done,
    input wire [`MH_CH_W-1:0] step_done_channel,
    input wire                rec_taken,

    input wire                    sout_wr_valid,
    input wire [    `MH_CH_W-1:0] sout_wr_channel,
    input wire                    sout_wr_subframe,
    input wire [`MH_SAMPLE_W-1:0] sout_wr_data,
    input wire                    nlp_busy,

    output wire                          frame_accept,
    output wire                          frame_reject,
    output wire                          frame_load_valid,
    output wire [  `MH_FRAME_LOAD_W-1:0] frame_load,
    output wire                          engine_busy,
    output wire                          underrun_valid,
    output wire [2*`MH_MAX_CHANNELS-1:0] underrun_map,
    output wire                          unexpected_valid,
    output wire                          overrun_rin_valid,
    output wire [          `MH_CH_W-1:0] overrun_rin_channel,
    output wire                          overrun_sin_valid,
    output wire [          `MH_CH_W-1:0] overrun_sin_channel,
    output wire                          illegal_rin,
    output wire                          illegal_sin,
    output wire                          drop_sout_valid,
    output wire [          `MH_CH_W-1:0] drop_sout_channel,
    output wire                          drop_rout_valid,
    output wire [          `MH_CH_W-1:0] drop_rout_channel,
    output wire                          late_sout,
    output wire                          late_rout
);

  // Slot timer constants
  localparam integer SlotW = 16;
  localparam integer LastEntryValue = 2 * NUM_CHANNELS - 1;
  localparam integer FirstWaitValue = SLOT_FIRST - 2;
  localparam integer PitchWaitValue = SLOT_PITCH - 1;
  localparam [`MH_TUSER_W-1:0] LastEntry = LastEntryValue[`MH_TUSER_W-1:0];
  localparam [SlotW-1:0] FirstWait = FirstWaitValue[SlotW-1:0];
  localparam [SlotW-1:0] PitchWait = PitchWaitValue[SlotW-1:0];
  localparam [`MH_TUSER_W-1:0] EntryOne = {{(`MH_TUSER_W - 1) {1'b0}}, 1'b1};
  localparam [SlotW-1:0] WaitOne = {{(SlotW - 1) {1'b0}}, 1'b1};

  // Engine accounting constants
  localparam integer PendingW = `MH_TUSER_W + 1;
  localparam integer LoadW = `MH_FRAME_LOAD_W;
  localparam [PendingW-1:0] PendingOne = {{(PendingW - 1) {1'b0}}, 1'b1};
  localparam [LoadW-1:0] LoadOne = {{(LoadW - 1) {1'b0}}, 1'b1};
  localparam [LoadW-1:0] LoadMax = {LoadW{1'b1}};

  reg                           strobe_reg;
  reg                           half_reg;
  reg                           sort_reg;
  reg                           busy_reg;
  reg                           running_reg;
  reg  [          PendingW-1:0] sout_pending_reg;
  reg  [          PendingW-1:0] sout_pending_next;
  reg  [             LoadW-1:0] load_count_reg;
  reg                           slot_run_reg;
  reg  [             SlotW-1:0] slot_wait_reg;
  reg  [       `MH_TUSER_W-1:0] slot_entry_reg;
  reg                           slot_final_reg;
  reg                           slots_done_reg;

  wire                          accept;
  wire                          queue_empty;
  wire                          all_ready;
  wire                          finishing;
  wire                          first_idle;
  wire                          examine;
  wire                          slot_last;
  wire [          `MH_CH_W-1:0] read_channel;
  wire                          read_subframe;
  wire                          rin_written;
  wire [      `MH_SAMPLE_W-1:0] rin_data;
  wire                          sin_written;
  wire [      `MH_SAMPLE_W-1:0] sin_data;
  wire [2*`MH_MAX_CHANNELS-1:0] rin_written_map;
  wire [2*`MH_MAX_CHANNELS-1:0] sin_written_map;

  // Accept or reject the strobe
  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_reg <= 1'b0;
    end else begin
      strobe_reg <= frame_strobe;
    end
  end

  assign accept = strobe_reg && (!running_reg || first_idle) && slots_done_reg;
  assign frame_accept = accept;
  assign frame_reject = strobe_reg && !accept;

  // Swap buffer halves
  // half_reg is the capture half of the input buffers and the engine's write
  // half of the output buffers. The other halves are processed and sent.
  always @(posedge clk) begin
    if (!rst_n) begin
      half_reg <= 1'b0;
      sort_reg <= 1'b0;
    end else begin
      if (accept) begin
        half_reg <= !half_reg;
      end
      sort_reg <= accept;
    end
  end

  // Count jobs whose Sout is outstanding
  always @* begin
    sout_pending_next = sout_pending_reg;
    if (job_valid && !sout_wr_valid) begin
      sout_pending_next = sout_pending_reg + PendingOne;
    end else if (!job_valid && sout_wr_valid && sout_pending_reg != {PendingW{1'b0}}) begin
      sout_pending_next = sout_pending_reg - PendingOne;
    end
  end

  // Wait for the last step scalars too, so no statistics update meets the snapshot
  assign finishing  = busy_reg && queue_empty && all_ready && sout_pending_next == {PendingW{1'b0}};

  // Hold the frame open while the processor is busy
  //
  // nlp_busy is used in the cycle it is seen, so that the first idle cycle is
  // the first one with nlp_busy low. Once the frame is idle it is ignored until
  // the next accepted strobe.
  assign first_idle = running_reg && !busy_reg && !nlp_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      sout_pending_reg <= {PendingW{1'b0}};
      busy_reg <= 1'b0;
      running_reg <= 1'b0;
      load_count_reg <= {LoadW{1'b0}};
    end else begin
      sout_pending_reg <= sout_pending_next;
      if (accept) begin
        busy_reg <= 1'b1;
      end else if (finishing) begin
        busy_reg <= 1'b0;
      end
      if (accept) begin
        running_reg <= 1'b1;
      end else if (first_idle) begin
        running_reg <= 1'b0;
      end
      if (accept) begin
        load_count_reg <= LoadOne;
      end else if (running_reg && load_count_reg != LoadMax) begin
        load_count_reg <= load_count_reg + LoadOne;
      end
    end
  end

  assign engine_busy = accept || (running_reg && !first_idle);
  assign frame_load_valid = first_idle;
  assign frame_load = load_count_reg;

  // Run the slot timer
  assign examine = slot_run_reg && slot_wait_reg == {SlotW{1'b0}};
  assign slot_last = slot_entry_reg == LastEntry;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_run_reg   <= 1'b0;
      slot_wait_reg  <= {SlotW{1'b0}};
      slot_entry_reg <= {`MH_TUSER_W{1'b0}};
      slot_final_reg <= 1'b0;
      slots_done_reg <= 1'b1;
    end else if (accept) begin
      slot_run_reg   <= 1'b1;
      slot_wait_reg  <= FirstWait;
      slot_entry_reg <= {`MH_TUSER_W{1'b0}};
      slot_final_reg <= 1'b0;
      slots_done_reg <= 1'b0;
    end else begin
      slot_final_reg <= examine && slot_last;
      if (slot_final_reg) begin
        slots_done_reg <= 1'b1;
      end
      if (examine) begin
        slot_wait_reg <= PitchWait;
        if (slot_last) begin
          slot_run_reg <= 1'b0;
        end else begin
          slot_entry_reg <= slot_entry_reg + EntryOne;
        end
      end else if (slot_run_reg) begin
        slot_wait_reg <= slot_wait_reg - WaitOne;
      end
    end
  end

  // Input ports
  assign s_rin_tready = rst_n;
  assign s_sin_tready = rst_n;

  mh_frame_in #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rin_in (
      .clk(clk),
      .rst_n(rst_n),
      .capture_half(half_reg),
      .swap(accept),
      .s_tvalid(s_rin_tvalid),
      .s_tdata(s_rin_tdata),
      .s_tuser(s_rin_tuser),
      .read_channel(read_channel),
      .read_subframe(read_subframe),
      .read_written(rin_written),
      .read_data(rin_data),
      .written_map(rin_written_map),
      .overrun_valid(overrun_rin_valid),
      .overrun_channel(overrun_rin_channel),
      .illegal(illegal_rin)
  );

  mh_frame_in #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sin_in (
      .clk(clk),
      .rst_n(rst_n),
      .capture_half(half_reg),
      .swap(accept),
      .s_tvalid(s_sin_tvalid),
      .s_tdata(s_sin_tdata),
      .s_tuser(s_sin_tuser),
      .read_channel(read_channel),
      .read_subframe(read_subframe),
      .read_written(sin_written),
      .read_data(sin_data),
      .written_map(sin_written_map),
      .overrun_valid(overrun_sin_valid),
      .overrun_channel(overrun_sin_channel),
      .illegal(illegal_sin)
  );

  // Job sequencer
  mh_frame_seq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .sort(sort_reg),
      .cfg_enable(cfg_enable),
      .cfg_wideband(cfg_wideband),
      .rin_written_map(rin_written_map),
      .sin_written_map(sin_written_map),
      .read_channel(read_channel),
      .read_subframe(read_subframe),
      .rin_written(rin_written),
      .rin_data(rin_data),
      .sin_written(sin_written),
      .sin_data(sin_data),
      .rec_taken(rec_taken),
      .step_done(step_done),
      .step_done_channel(step_done_channel),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .job_subframe(job_subframe),
      .job_wideband(job_wideband),
      .job_rin(job_rin),
      .job_sin(job_sin),
      .job_missing(job_missing),
      .queue_empty(queue_empty),
      .all_ready(all_ready),
      .underrun_valid(underrun_valid),
      .underrun_map(underrun_map),
      .unexpected_valid(unexpected_valid)
  );

  // Output ports
  mh_frame_out #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sout_out (
      .clk(clk),
      .rst_n(rst_n),
      .write_half(half_reg),
      .swap(accept),
      .wr_valid(sout_wr_valid),
      .wr_channel(sout_wr_channel),
      .wr_subframe(sout_wr_subframe),
      .wr_data(sout_wr_data),
      .examine(examine),
      .examine_entry(slot_entry_reg),
      .m_tvalid(m_sout_tvalid),
      .m_tready(m_sout_tready),
      .m_tdata(m_sout_tdata),
      .m_tuser(m_sout_tuser),
      .drop_valid(drop_sout_valid),
      .drop_channel(drop_sout_channel),
      .late(late_sout)
  );

  mh_frame_out #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rout_out (
      .clk(clk),
      .rst_n(rst_n),
      .write_half(half_reg),
      .swap(accept),
      .wr_valid(job_valid),
      .wr_channel(job_channel),
      .wr_subframe(job_subframe),
      .wr_data(job_rin),
      .examine(examine),
      .examine_entry(slot_entry_reg),
      .m_tvalid(m_rout_tvalid),
      .m_tready(m_rout_tready),
      .m_tdata(m_rout_tdata),
      .m_tuser(m_rout_tuser),
      .drop_valid(drop_rout_valid),
      .drop_channel(drop_rout_channel),
      .late(late_rout)
  );

endmodule
