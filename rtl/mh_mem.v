// Coefficient and history banks

`include "mh_defs.vh"

module mh_mem #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer MAX_TAPS = 1024
) (
    input wire clk,
    input wire rst_n,

    input wire [31:0] chan_restart,

    input wire job_valid,
    // Upper channel and pair bits are zero below the shipped size.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MH_CH_W-1:0] job_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire job_wideband,
    input wire [`MH_SAMPLE_W-1:0] job_rin,

    output wire [`MH_SAMPLE_W-1:0] mem_oldest,
    output wire mem_rd_valid,
    output wire mem_rd_last,
    output wire [`MH_COEF_W-1:0] mem_coef0,
    output wire [`MH_COEF_W-1:0] mem_coef1,
    output wire [`MH_SAMPLE_W-1:0] mem_hist0,
    output wire [`MH_SAMPLE_W-1:0] mem_hist1,

    input wire coef_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MH_CH_W-1:0] coef_wr_channel,
    input wire [`MH_PAIR_W-1:0] coef_wr_pair,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`MH_COEF_W-1:0] coef_wr_data0,
    input wire [`MH_COEF_W-1:0] coef_wr_data1
);

  // Ring index, pair counter and bank word widths
  localparam integer TapW = $clog2(MAX_TAPS);
  localparam integer PairW = TapW - 1;
  localparam integer OffsetW = TapW - 2;
  localparam integer FillW = TapW + 1;
  localparam integer ChannelW = $clog2(NUM_CHANNELS);
  localparam integer AddrW = ChannelW + OffsetW;
  localparam integer Depth = NUM_CHANNELS * MAX_TAPS / 4;
  localparam integer Banks = 4;

  localparam [FillW-1:0] FillOne = {{TapW{1'b0}}, 1'b1};
  localparam [FillW-1:0] LengthWide = FillOne << TapW;
  localparam [FillW-1:0] LengthNarrow = FillOne << (TapW - 1);
  localparam [FillW-1:0] FillStep = FillOne << 1;
  localparam [TapW-1:0] IndexStep = {{(TapW - 2) {1'b0}}, 2'd2};
  localparam [PairW-1:0] LastPairWide = {PairW{1'b1}};
  localparam [PairW-1:0] LastPairNarrow = {1'b0, {(PairW - 1) {1'b1}}};

  // Per-channel write pointer and fill count
  reg [TapW-1:0] pointer_reg[0:NUM_CHANNELS-1];
  reg [FillW-1:0] fill_reg[0:NUM_CHANNELS-1];

  // Gap stage, cycle J+1
  reg gap_write_reg;
  reg [ChannelW-1:0] gap_channel_reg;
  reg gap_wideband_reg;
  reg [TapW-1:0] gap_pointer_reg;
  reg [FillW-1:0] gap_fill_reg;
  reg gap_full_reg;
  reg [`MH_SAMPLE_W-1:0] gap_sample_reg;

  // Pass read stage, cycles J+2 to J+1+L/2
  reg pass_active_reg;
  reg [ChannelW-1:0] pass_channel_reg;
  reg pass_wideband_reg;
  reg [PairW-1:0] pass_pair_reg;
  reg [TapW-1:0] pass_index0_reg;
  reg [TapW-1:0] pass_index1_reg;
  reg [FillW-1:0] pass_remaining_reg;

  // Read data stage, one cycle after the read
  reg data_valid_reg;
  reg data_last_reg;
  reg data_odd_reg;
  reg [1:0] data_bank0_reg;
  reg [1:0] data_bank1_reg;
  reg data_keep0_reg;
  reg data_keep1_reg;

  // Outputs
  reg rd_valid_reg;
  reg rd_last_reg;
  reg [`MH_COEF_W-1:0] coef0_reg;
  reg [`MH_COEF_W-1:0] coef1_reg;
  reg [`MH_SAMPLE_W-1:0] hist0_reg;
  reg [`MH_SAMPLE_W-1:0] hist1_reg;
  reg [`MH_SAMPLE_W-1:0] oldest_reg;

  // Bank requests, one bit per bank
  wire [Banks-1:0] coef_read0_req;
  wire [Banks-1:0] coef_read1_req;
  wire [Banks-1:0] coef_write0_req;
  wire [Banks-1:0] coef_write1_req;
  wire [Banks-1:0] hist_gap_read_req;
  wire [Banks-1:0] hist_gap_write_req;
  wire [Banks-1:0] hist_read0_req;
  wire [Banks-1:0] hist_read1_req;

  wire [`MH_COEF_W-1:0] coef_rdata[0:Banks-1];
  wire [`MH_SAMPLE_W-1:0] hist_rdata[0:Banks-1];

  // Look up the job's channel
  wire [ChannelW-1:0] job_index = job_channel[ChannelW-1:0];
  wire [TapW-1:0] job_pointer = pointer_reg[job_index];
  wire [FillW-1:0] job_fill = fill_reg[job_index];
  wire [FillW-1:0] job_length = job_wideband ? LengthWide : LengthNarrow;
  wire [AddrW-1:0] gap_read_addr = {job_index, job_pointer[TapW-1:2]};

  // Advance pointer and fill
  wire [TapW-1:0] gap_mask = {gap_wideband_reg, {(TapW - 1) {1'b1}}};
  wire [FillW-1:0] gap_length = gap_wideband_reg ? LengthWide : LengthNarrow;
  wire [TapW-1:0] pointer_next = (gap_pointer_reg + 1'b1) & gap_mask;
  wire [TapW-1:0] index1_start = (gap_pointer_reg - 1'b1) & gap_mask;
  wire [FillW-1:0] fill_next = gap_full_reg ? gap_length : gap_fill_reg + 1'b1;
  wire [AddrW-1:0] gap_write_addr = {gap_channel_reg, gap_pointer_reg[TapW-1:2]};

  // Step the pass
  wire [TapW-1:0] pass_mask = {pass_wideband_reg, {(TapW - 1) {1'b1}}};
  wire [PairW-1:0] pass_last_pair = pass_wideband_reg ? LastPairWide : LastPairNarrow;
  wire pass_last = pass_pair_reg == pass_last_pair;
  wire [TapW-1:0] pass_index0_next = (pass_index0_reg - IndexStep) & pass_mask;
  wire [TapW-1:0] pass_index1_next = (pass_index1_reg - IndexStep) & pass_mask;
  wire [FillW-1:0] pass_remaining_next = (pass_remaining_reg[FillW-1:1] == 0) ?
      {FillW{1'b0}} : pass_remaining_reg - FillStep;
  wire [AddrW-1:0] coef_read_addr = {pass_channel_reg, pass_pair_reg[PairW-1:1]};
  wire [AddrW-1:0] hist_read0_addr = {pass_channel_reg, pass_index0_reg[TapW-1:2]};
  wire [AddrW-1:0] hist_read1_addr = {pass_channel_reg, pass_index1_reg[TapW-1:2]};

  // Decode the write-back
  wire [AddrW-1:0] coef_write_addr = {coef_wr_channel[ChannelW-1:0], coef_wr_pair[PairW-1:1]};

  // Channel state
  always @(posedge clk) begin : channel_state
    integer channel;
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
      if (!rst_n || chan_restart[channel]) begin
        pointer_reg[channel] <= {TapW{1'b0}};
        fill_reg[channel] <= {FillW{1'b0}};
      end else if (gap_write_reg && gap_channel_reg == channel[ChannelW-1:0]) begin
        pointer_reg[channel] <= pointer_next;
        fill_reg[channel] <= fill_next;
      end
    end
  end

  // Gap control
  always @(posedge clk) begin
    if (!rst_n) begin
      gap_write_reg <= 1'b0;
      gap_channel_reg <= {ChannelW{1'b0}};
      gap_wideband_reg <= 1'b0;
      gap_pointer_reg <= {TapW{1'b0}};
      gap_fill_reg <= {FillW{1'b0}};
      gap_full_reg <= 1'b0;
    end else begin
      gap_write_reg <= job_valid;
      if (job_valid) begin
        gap_channel_reg <= job_index;
        gap_wideband_reg <= job_wideband;
        gap_pointer_reg <= job_pointer;
        gap_fill_reg <= job_fill;
        gap_full_reg <= job_fill >= job_length;
      end
    end
  end

  // Pass control
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_active_reg <= 1'b0;
      pass_channel_reg <= {ChannelW{1'b0}};
      pass_wideband_reg <= 1'b0;
      pass_pair_reg <= {PairW{1'b0}};
      pass_index0_reg <= {TapW{1'b0}};
      pass_index1_reg <= {TapW{1'b0}};
      pass_remaining_reg <= {FillW{1'b0}};
    end else if (gap_write_reg) begin
      pass_active_reg <= 1'b1;
      pass_channel_reg <= gap_channel_reg;
      pass_wideband_reg <= gap_wideband_reg;
      pass_pair_reg <= {PairW{1'b0}};
      pass_index0_reg <= gap_pointer_reg;
      pass_index1_reg <= index1_start;
      pass_remaining_reg <= fill_next;
    end else if (pass_active_reg) begin
      pass_active_reg <= !pass_last;
      pass_pair_reg <= pass_pair_reg + 1'b1;
      pass_index0_reg <= pass_index0_next;
      pass_index1_reg <= pass_index1_next;
      pass_remaining_reg <= pass_remaining_next;
    end
  end

  // Read data control
  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
      data_last_reg <= 1'b0;
      data_odd_reg <= 1'b0;
      data_bank0_reg <= 2'd0;
      data_bank1_reg <= 2'd0;
      data_keep0_reg <= 1'b0;
      data_keep1_reg <= 1'b0;
      rd_valid_reg <= 1'b0;
      rd_last_reg <= 1'b0;
    end else begin
      data_valid_reg <= pass_active_reg;
      data_last_reg <= pass_active_reg && pass_last;
      data_odd_reg <= pass_pair_reg[0];
      data_bank0_reg <= pass_index0_reg[1:0];
      data_bank1_reg <= pass_index1_reg[1:0];
      data_keep0_reg <= pass_remaining_reg != 0;
      data_keep1_reg <= pass_remaining_reg[FillW-1:1] != 0;
      rd_valid_reg <= data_valid_reg;
      rd_last_reg <= data_last_reg;
    end
  end

  // Register the read data
  always @(posedge clk) begin
    if (data_valid_reg) begin
      coef0_reg <= data_odd_reg ? coef_rdata[2] : coef_rdata[0];
      coef1_reg <= data_odd_reg ? coef_rdata[3] : coef_rdata[1];
      hist0_reg <= data_keep0_reg ? hist_rdata[data_bank0_reg] : {`MH_SAMPLE_W{1'b0}};
      hist1_reg <= data_keep1_reg ? hist_rdata[data_bank1_reg] : {`MH_SAMPLE_W{1'b0}};
    end
  end

  // Keep x(n) for the gap write
  always @(posedge clk) begin
    if (job_valid) begin
      gap_sample_reg <= job_rin;
    end
  end

  // Take x(n-L) and hold it until the next job
  always @(posedge clk) begin
    if (gap_write_reg) begin
      oldest_reg <= gap_full_reg ? hist_rdata[gap_pointer_reg[1:0]] : {`MH_SAMPLE_W{1'b0}};
    end
  end

  assign mem_oldest = oldest_reg;
  assign mem_rd_valid = rd_valid_reg;
  assign mem_rd_last = rd_last_reg;
  assign mem_coef0 = coef0_reg;
  assign mem_coef1 = coef1_reg;
  assign mem_hist0 = hist0_reg;
  assign mem_hist1 = hist1_reg;

  // Banks
  genvar bank;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_bank
      localparam [1:0] BankId = bank;

      wire coef_write = coef_write0_req[bank] | coef_write1_req[bank];
      wire coef_any = coef_read0_req[bank] | coef_read1_req[bank] | coef_write;
      wire hist_any = hist_gap_read_req[bank] | hist_gap_write_req[bank] |
          hist_read0_req[bank] | hist_read1_req[bank];
      reg [AddrW-1:0] hist_addr;

      // Tap 2t reads banks 0 and 2, tap 2t+1 banks 1 and 3
      assign coef_read0_req[bank] = pass_active_reg && BankId == {pass_pair_reg[0], 1'b0};
      assign coef_read1_req[bank] = pass_active_reg && BankId == {pass_pair_reg[0], 1'b1};
      assign coef_write0_req[bank] = coef_wr_valid && BankId == {coef_wr_pair[0], 1'b0};
      assign coef_write1_req[bank] = coef_wr_valid && BankId == {coef_wr_pair[0], 1'b1};

      // History ring index a sits in bank a mod 4
      assign hist_gap_read_req[bank] = job_valid && BankId == job_pointer[1:0];
      assign hist_gap_write_req[bank] = gap_write_reg && BankId == gap_pointer_reg[1:0];
      assign hist_read0_req[bank] = pass_active_reg && BankId == pass_index0_reg[1:0];
      assign hist_read1_req[bank] = pass_active_reg && BankId == pass_index1_reg[1:0];

      always @(*) begin
        if (hist_gap_read_req[bank]) begin
          hist_addr = gap_read_addr;
        end else if (hist_gap_write_req[bank]) begin
          hist_addr = gap_write_addr;
        end else if (hist_read0_req[bank]) begin
          hist_addr = hist_read0_addr;
        end else begin
          hist_addr = hist_read1_addr;
        end
      end

      // A write-back takes the bank if it ever meets a read, because a lost
      // write would corrupt the channel for good.
      mh_ram_sp #(
          .DEPTH(Depth),
          .WIDTH(`MH_COEF_W)
      ) u_coef (
          .clk(clk),
          .en(rst_n & coef_any),
          .we(coef_write),
          .addr(coef_write ? coef_write_addr : coef_read_addr),
          .wdata(BankId[0] ? coef_wr_data1 : coef_wr_data0),
          .rdata(coef_rdata[bank])
      );

      mh_ram_sp #(
          .DEPTH(Depth),
          .WIDTH(`MH_SAMPLE_W)
      ) u_hist (
          .clk(clk),
          .en(rst_n & hist_any),
          .we(hist_gap_write_req[bank]),
          .addr(hist_addr),
          .wdata(gap_sample_reg),
          .rdata(hist_rdata[bank])
      );
    end
  endgenerate

endmodule
