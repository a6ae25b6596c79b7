// Frame output buffer and port

`include "mh_defs.vh"

module mh_frame_out #(
    parameter integer NUM_CHANNELS = 32
) (
    input wire clk,
    input wire rst_n,

    input wire write_half,
    input wire swap,

    input wire                    wr_valid,
    // Channel bits above the parameter's range are unused below 32 channels.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [    `MH_CH_W-1:0] wr_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    wr_subframe,
    input wire [`MH_SAMPLE_W-1:0] wr_data,

    input wire                   examine,
    input wire [`MH_TUSER_W-1:0] examine_entry,

    output wire                    m_tvalid,
    input  wire                    m_tready,
    output wire [`MH_SAMPLE_W-1:0] m_tdata,
    output wire [ `MH_TUSER_W-1:0] m_tuser,

    output wire                drop_valid,
    output wire [`MH_CH_W-1:0] drop_channel,
    output wire                late
);

  // Entries are addressed as {channel, subframe, half}
  localparam integer EntryCount = 2 * NUM_CHANNELS;
  localparam integer Depth = 2 * EntryCount;
  localparam integer ChannelW = $clog2(NUM_CHANNELS);
  localparam integer AddrW = ChannelW + 2;

  reg     [       Depth-1:0] valid_reg;
  reg     [       Depth-1:0] valid_next;
  reg     [`MH_SAMPLE_W-1:0] data_reg         [0:Depth-1];
  reg                        out_valid_reg;
  reg                        out_fresh_reg;
  reg     [`MH_SAMPLE_W-1:0] out_data_reg;
  reg     [ `MH_TUSER_W-1:0] out_user_reg;
  reg                        drop_valid_reg;
  reg     [    `MH_CH_W-1:0] drop_channel_reg;
  reg                        late_reg;

  wire    [       AddrW-1:0] write_addr;
  wire    [       AddrW-1:0] read_addr;
  wire                       entry_valid;
  wire                       handshake;
  wire                       load;
  wire                       drop;

  integer                    entry;

  assign write_addr = {wr_channel[ChannelW-1:0], wr_subframe, write_half};
  assign read_addr  = {examine_entry[ChannelW:0], !write_half};

  // Update valid bits
  always @* begin
    valid_next = valid_reg;
    if (swap) begin
      for (entry = 0; entry < EntryCount; entry = entry + 1) begin
        if (write_half) begin
          valid_next[2*entry] = 1'b0;
        end else begin
          valid_next[2*entry+1] = 1'b0;
        end
      end
    end
    if (wr_valid) begin
      valid_next[write_addr] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Depth{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  // Store sample data
  always @(posedge clk) begin
    if (wr_valid) begin
      data_reg[write_addr] <= wr_data;
    end
  end

  // Load or drop at the slot
  assign entry_valid = examine && valid_reg[read_addr];
  assign handshake = out_valid_reg && m_tready;
  assign load = entry_valid && (!out_valid_reg || m_tready);
  assign drop = entry_valid && out_valid_reg && !m_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_fresh_reg <= 1'b0;
      out_data_reg  <= {`MH_SAMPLE_W{1'b0}};
      out_user_reg  <= {`MH_TUSER_W{1'b0}};
    end else if (load) begin
      out_valid_reg <= 1'b1;
      out_fresh_reg <= 1'b1;
      out_data_reg  <= data_reg[read_addr];
      out_user_reg  <= examine_entry;
    end else begin
      out_fresh_reg <= 1'b0;
      if (handshake) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // Register drop and late events
  // A handshake in the cycle after the load is on time, because that cycle is
  // the beat's slot. Any later handshake is late.
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_reg <= 1'b0;
      drop_channel_reg <= {`MH_CH_W{1'b0}};
      late_reg <= 1'b0;
    end else begin
      drop_valid_reg <= drop;
      if (drop) begin
        drop_channel_reg <= examine_entry[`MH_TUSER_W-1:1];
      end
      late_reg <= handshake && !out_fresh_reg;
    end
  end

  assign m_tvalid = out_valid_reg && rst_n;
  assign m_tdata = out_data_reg;
  assign m_tuser = out_user_reg;
  assign drop_valid = drop_valid_reg;
  assign drop_channel = drop_channel_reg;
  assign late = late_reg;

endmodule
