// Frame input buffer

`include "mh_defs.vh"

module mh_frame_in #(
    parameter integer NUM_CHANNELS = 32
) (
    input wire clk,
    input wire rst_n,

    input wire capture_half,
    input wire swap,

    input wire                    s_tvalid,
    input wire [`MH_SAMPLE_W-1:0] s_tdata,
    input wire [ `MH_TUSER_W-1:0] s_tuser,

    // Channel bits above the parameter's range are unused below 32 channels.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `MH_CH_W-1:0] read_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    read_subframe,
    output wire                    read_written,
    output wire [`MH_SAMPLE_W-1:0] read_data,

    output wire [2*`MH_MAX_CHANNELS-1:0] written_map,

    output wire                overrun_valid,
    output wire [`MH_CH_W-1:0] overrun_channel,
    output wire                illegal
);

  // Entries are addressed as {channel, subframe, half}
  localparam integer EntryCount = 2 * NUM_CHANNELS;
  localparam integer Depth = 2 * EntryCount;
  localparam integer ChannelW = $clog2(NUM_CHANNELS);
  localparam integer AddrW = ChannelW + 2;
  localparam [`MH_MAX_CHANNELS-1:0] ChannelMask =
      {`MH_MAX_CHANNELS{1'b1}} >> (`MH_MAX_CHANNELS - NUM_CHANNELS);

  reg                        stage_valid_reg;
  reg     [ `MH_TUSER_W-1:0] stage_entry_reg;
  reg     [`MH_SAMPLE_W-1:0] stage_data_reg;
  reg                        illegal_reg;
  reg     [       Depth-1:0] written_reg;
  reg     [       Depth-1:0] written_next;
  reg     [`MH_SAMPLE_W-1:0] data_reg        [0:Depth-1];

  wire                       beat_legal;
  wire    [       AddrW-1:0] stage_addr;
  wire    [       AddrW-1:0] read_addr;

  integer                    entry;

  // Stage the beat
  // The beat is written one cycle after it is accepted, so a beat from cycle
  // T0 of an accepted strobe lands after the swap in the new capture half.
  assign beat_legal = ChannelMask[s_tuser[`MH_TUSER_W-1:1]];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_entry_reg <= {`MH_TUSER_W{1'b0}};
      stage_data_reg <= {`MH_SAMPLE_W{1'b0}};
      illegal_reg <= 1'b0;
    end else begin
      stage_valid_reg <= s_tvalid && beat_legal;
      illegal_reg <= s_tvalid && !beat_legal;
      if (s_tvalid) begin
        stage_entry_reg <= s_tuser;
        stage_data_reg  <= s_tdata;
      end
    end
  end

  assign stage_addr = {stage_entry_reg[ChannelW:0], capture_half};
  assign read_addr  = {read_channel[ChannelW-1:0], read_subframe, !capture_half};

  // Update written bits
  always @* begin
    written_next = written_reg;
    if (swap) begin
      for (entry = 0; entry < EntryCount; entry = entry + 1) begin
        if (capture_half) begin
          written_next[2*entry] = 1'b0;
        end else begin
          written_next[2*entry+1] = 1'b0;
        end
      end
    end
    if (stage_valid_reg) begin
      written_next[stage_addr] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {Depth{1'b0}};
    end else begin
      written_reg <= written_next;
    end
  end

  // Store sample data
  always @(posedge clk) begin
    if (stage_valid_reg) begin
      data_reg[stage_addr] <= stage_data_reg;
    end
  end

  // Read the processing half
  assign read_written = written_reg[read_addr];
  assign read_data = data_reg[read_addr];

  genvar index;
  generate
    for (index = 0; index < 2 * `MH_MAX_CHANNELS; index = index + 1) begin : g_map
      if (index < EntryCount) begin : g_used
        assign written_map[index] = capture_half ? written_reg[2*index] : written_reg[2*index+1];
      end else begin : g_unused
        assign written_map[index] = 1'b0;
      end
    end
  endgenerate

  // Report beat errors
  assign overrun_valid = stage_valid_reg && written_reg[stage_addr];
  assign overrun_channel = stage_entry_reg[`MH_TUSER_W-1:1];
  assign illegal = illegal_reg;

endmodule
