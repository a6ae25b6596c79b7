// Frame job sequencer

`include "mh_defs.vh"

module mh_frame_seq #(
    parameter integer NUM_CHANNELS = 32
) (
    input wire clk,
    input wire rst_n,

    input wire                          sort,
    input wire [  `MH_MAX_CHANNELS-1:0] cfg_enable,
    input wire [  `MH_MAX_CHANNELS-1:0] cfg_wideband,
    input wire [2*`MH_MAX_CHANNELS-1:0] rin_written_map,
    input wire [2*`MH_MAX_CHANNELS-1:0] sin_written_map,

    output wire [    `MH_CH_W-1:0] read_channel,
    output wire                    read_subframe,
    input  wire                    rin_written,
    input  wire [`MH_SAMPLE_W-1:0] rin_data,
    input  wire                    sin_written,
    input  wire [`MH_SAMPLE_W-1:0] sin_data,

    input wire                rec_taken,
    input wire                step_done,
    input wire [`MH_CH_W-1:0] step_done_channel,

    output wire                    job_valid,
    output wire [    `MH_CH_W-1:0] job_channel,
    output wire                    job_subframe,
    output wire                    job_wideband,
    output wire [`MH_SAMPLE_W-1:0] job_rin,
    output wire [`MH_SAMPLE_W-1:0] job_sin,
    output wire                    job_missing,
    output wire                    queue_empty,
    output wire                    all_ready,

    output wire                          underrun_valid,
    output wire [2*`MH_MAX_CHANNELS-1:0] underrun_map,
    output wire                          unexpected_valid
);

  localparam integer MapW = `MH_MAX_CHANNELS;
  localparam [MapW-1:0] ChannelMask = {MapW{1'b1}} >> (MapW - NUM_CHANNELS);
  localparam [MapW-1:0] MapOne = {{(MapW - 1) {1'b0}}, 1'b1};

  reg                        parity_reg;
  reg                        credit_reg;
  reg     [        MapW-1:0] ready_reg;
  reg     [        MapW-1:0] ready_next;
  reg     [        MapW-1:0] pending0_reg;
  reg     [        MapW-1:0] pending0_next;
  reg     [        MapW-1:0] pending1_reg;
  reg     [        MapW-1:0] pending1_next;
  reg                        next_valid_reg;
  reg     [    `MH_CH_W-1:0] next_channel_reg;
  reg                        next_subframe_reg;
  reg     [    `MH_CH_W-1:0] first_channel;
  reg                        job_valid_reg;
  reg     [    `MH_CH_W-1:0] job_channel_reg;
  reg                        job_subframe_reg;
  reg                        job_wideband_reg;
  reg     [`MH_SAMPLE_W-1:0] job_rin_reg;
  reg     [`MH_SAMPLE_W-1:0] job_sin_reg;
  reg                        job_missing_reg;

  wire    [        MapW-1:0] round0_map;
  wire    [        MapW-1:0] round1_map;
  wire    [      2*MapW-1:0] expected_map;
  wire    [      2*MapW-1:0] missing_map;
  wire    [      2*MapW-1:0] unexpected_map;
  wire                       issue;
  wire    [        MapW-1:0] issue_mask;
  wire                       use_round0;
  wire    [        MapW-1:0] first0;
  wire    [        MapW-1:0] first1;
  wire    [        MapW-1:0] first;

  integer                    bit_index;

  // Sort entries by the new configuration
  assign round0_map = cfg_enable & ChannelMask;
  assign round1_map = round0_map & cfg_wideband;

  genvar channel;
  generate
    for (channel = 0; channel < MapW; channel = channel + 1) begin : g_expected
      assign expected_map[2*channel]   = round0_map[channel];
      assign expected_map[2*channel+1] = round1_map[channel];
    end
  endgenerate

  assign missing_map = expected_map & ~(rin_written_map & sin_written_map);
  assign unexpected_map = (rin_written_map | sin_written_map) & ~expected_map;

  assign underrun_valid = sort && (|missing_map);
  assign underrun_map = missing_map;
  assign unexpected_valid = sort && (|unexpected_map);

  // Decide the next job start
  // A decision is taken on an odd cycle, so job_valid rises on an even one.
  assign issue = parity_reg && credit_reg && next_valid_reg && ready_reg[next_channel_reg];
  assign issue_mask = issue ? (MapOne << next_channel_reg) : {MapW{1'b0}};

  // Update the pending rounds
  always @* begin
    pending0_next = pending0_reg;
    pending1_next = pending1_reg;
    if (sort) begin
      pending0_next = round0_map;
      pending1_next = round1_map;
    end else if (next_subframe_reg) begin
      pending1_next = pending1_reg & ~issue_mask;
    end else begin
      pending0_next = pending0_reg & ~issue_mask;
    end
  end

  // Find the next entry
  assign first0 = pending0_next & (~pending0_next + MapOne);
  assign first1 = pending1_next & (~pending1_next + MapOne);
  assign use_round0 = |pending0_next;
  assign first = use_round0 ? first0 : first1;

  always @* begin
    first_channel = {`MH_CH_W{1'b0}};
    for (bit_index = 0; bit_index < MapW; bit_index = bit_index + 1) begin
      if (first[bit_index]) begin
        first_channel = first_channel | bit_index[`MH_CH_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending0_reg <= {MapW{1'b0}};
      pending1_reg <= {MapW{1'b0}};
      next_valid_reg <= 1'b0;
      next_channel_reg <= {`MH_CH_W{1'b0}};
      next_subframe_reg <= 1'b0;
    end else begin
      pending0_reg <= pending0_next;
      pending1_reg <= pending1_next;
      next_valid_reg <= (|pending0_next) || (|pending1_next);
      next_channel_reg <= first_channel;
      next_subframe_reg <= !use_round0;
    end
  end

  // Track parity, credit and channel readiness
  always @* begin
    ready_next = ready_reg;
    if (step_done) begin
      ready_next[step_done_channel] = 1'b1;
    end
    if (issue) begin
      ready_next[next_channel_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      parity_reg <= 1'b0;
      credit_reg <= 1'b1;
      ready_reg  <= ChannelMask;
    end else begin
      parity_reg <= !parity_reg;
      if (issue) begin
        credit_reg <= 1'b0;
      end else if (rec_taken) begin
        credit_reg <= 1'b1;
      end
      ready_reg <= ready_next & ChannelMask;
    end
  end

  // Register the job
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg <= 1'b0;
      job_channel_reg <= {`MH_CH_W{1'b0}};
      job_subframe_reg <= 1'b0;
      job_wideband_reg <= 1'b0;
      job_rin_reg <= {`MH_SAMPLE_W{1'b0}};
      job_sin_reg <= {`MH_SAMPLE_W{1'b0}};
      job_missing_reg <= 1'b0;
    end else begin
      job_valid_reg <= issue;
      if (issue) begin
        job_channel_reg <= next_channel_reg;
        job_subframe_reg <= next_subframe_reg;
        job_wideband_reg <= cfg_wideband[next_channel_reg];
        job_rin_reg <= rin_written ? rin_data : {`MH_SAMPLE_W{1'b0}};
        job_sin_reg <= sin_written ? sin_data : {`MH_SAMPLE_W{1'b0}};
        job_missing_reg <= !(rin_written && sin_written);
      end
    end
  end

  assign read_channel = next_channel_reg;
  assign read_subframe = next_subframe_reg;

  // Report an empty queue, counting the sort cycle by its new rounds
  assign queue_empty = sort ? !(|round0_map) : !next_valid_reg;
  assign all_ready = ready_reg == ChannelMask;

  assign job_valid = job_valid_reg;
  assign job_channel = job_channel_reg;
  assign job_subframe = job_subframe_reg;
  assign job_wideband = job_wideband_reg;
  assign job_rin = job_rin_reg;
  assign job_sin = job_sin_reg;
  assign job_missing = job_missing_reg;

endmodule
