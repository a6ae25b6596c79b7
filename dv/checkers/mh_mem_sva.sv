// Memory bank checks

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

module mh_mem_sva #(
    parameter int NUM_CHANNELS = 32,
    parameter int MAX_TAPS = 1024,
    localparam int TapW = $clog2(MAX_TAPS),
    localparam int FillW = TapW + 1,
    localparam int ChannelW = $clog2(NUM_CHANNELS)
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] chan_restart,
    input logic job_valid,
    input logic [4:0] job_channel,
    input logic job_wideband,
    input logic mem_rd_valid,
    input logic mem_rd_last,
    input logic coef_wr_valid,
    input logic [4:0] coef_wr_channel,
    input logic [8:0] coef_wr_pair,
    input logic [3:0] coef_read0_req,
    input logic [3:0] coef_read1_req,
    input logic [3:0] coef_write0_req,
    input logic [3:0] coef_write1_req,
    input logic [3:0] hist_gap_read_req,
    input logic [3:0] hist_gap_write_req,
    input logic [3:0] hist_read0_req,
    input logic [3:0] hist_read1_req,
    input logic gap_write_reg,
    input logic [ChannelW-1:0] gap_channel_reg,
    input logic gap_wideband_reg,
    input logic [FillW-1:0] fill_next,
    input logic pass_active_reg,
    input logic [FillW-1:0] fill_reg[NUM_CHANNELS]
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Access counts and lookups
  logic [3:0] coef_read;
  logic [3:0] coef_write;
  logic [3:0] coef_clash;
  logic [3:0] hist_clash;
  logic job_in_range;
  logic writeback_in_range;
  logic job_restart;
  logic gap_restart;
  int job_fill;
  int job_length;
  int gap_length;

  always_comb begin
    coef_read  = coef_read0_req | coef_read1_req;
    coef_write = coef_write0_req | coef_write1_req;
    for (int bank = 0; bank < 4; bank++) begin
      coef_clash[bank] = $countones({coef_read0_req[bank], coef_read1_req[bank],
                                     coef_write0_req[bank], coef_write1_req[bank]}) > 1;
      hist_clash[bank] = $countones({hist_gap_read_req[bank], hist_gap_write_req[bank], hist_read0_req[bank], hist_read1_req[bank]}
          ) > 1;
    end
    job_in_range = int'(job_channel) < NUM_CHANNELS;
    writeback_in_range = int'(coef_wr_channel) < NUM_CHANNELS && int'(coef_wr_pair) < MAX_TAPS / 2;
    job_restart = chan_restart[job_channel];
    gap_restart = ((chan_restart >> gap_channel_reg) & 32'd1) != 32'd0;
    job_fill = job_in_range ? int'(fill_reg[job_channel[ChannelW-1:0]]) : 0;
    job_length = job_wideband ? MAX_TAPS : MAX_TAPS / 2;
    gap_length = gap_wideband_reg ? MAX_TAPS : MAX_TAPS / 2;
  end

  // One access per bank and cycle
  a_coef_single :
  assert property (coef_clash == 4'd0)
  else $error("coefficient banks %b accessed twice in one cycle", coef_clash);

  a_hist_single :
  assert property (hist_clash == 4'd0)
  else $error("history banks %b accessed twice in one cycle", hist_clash);

  // Write-backs fall on the idle bank pair
  a_writeback_pair :
  assert property ((coef_write & coef_read) == 4'd0)
  else $error("coefficient write-back hit banks %b under read", coef_write & coef_read);

  // Jobs never start under a gap or a pass
  a_job_idle :
  assert property (job_valid |-> !gap_write_reg && !pass_active_reg)
  else $error("job for channel %0d started while a pass was reading", job_channel);

  // Channel and pair ranges
  a_job_channel :
  assert property (job_valid |-> job_in_range)
  else $error("job channel %0d out of range", job_channel);

  a_writeback_range :
  assert property (coef_wr_valid |-> writeback_in_range)
  else $error("write-back channel %0d pair %0d out of range", coef_wr_channel, coef_wr_pair);

  a_restart_map :
  assert property (({1'b0, chan_restart} >> NUM_CHANNELS) == 33'd0)
  else $error("restart names a channel at or above NUM_CHANNELS");

  // Restarts never meet the gap of their channel
  a_restart_gap_read :
  assert property (job_valid |-> !job_restart)
  else $error("restart of channel %0d in the cycle of its gap read", job_channel);

  a_restart_gap_write :
  assert property (gap_write_reg |-> !gap_restart)
  else $error("restart of channel %0d in the cycle of its gap write", gap_channel_reg);

  // Fill count within the ring length
  a_fill_job :
  assert property (job_valid |-> job_fill <= job_length)
  else $error("channel %0d fill %0d above its length", job_channel, job_fill);

  a_fill_write :
  assert property (gap_write_reg |-> int'(fill_next) <= gap_length)
  else $error("channel %0d fill grew past its length", gap_channel_reg);

  // Find a channel whose fill is above MAX_TAPS
  // Check every channel in one assertion, because Verilator evaluates each
  // assertion in every cycle.
  logic fill_over;
  int fill_over_channel;
  int fill_over_value;

  always_comb begin
    fill_over = 1'b0;
    fill_over_channel = 0;
    fill_over_value = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (int'(fill_reg[channel]) > MAX_TAPS) begin
        fill_over = 1'b1;
        fill_over_channel = channel;
        fill_over_value = int'(fill_reg[channel]);
      end
    end
  end

  a_fill_max :
  assert property (!fill_over)
  else $error("channel %0d fill %0d above MAX_TAPS", fill_over_channel, fill_over_value);

  // Pass output
  a_last_valid :
  assert property (mem_rd_last |-> mem_rd_valid)
  else $error("mem_rd_last without mem_rd_valid");

  // Coverage
  // The previous pass flag follows every edge, as $past would.
  logic pass_active_prev_reg;

  always_ff @(posedge clk) pass_active_prev_reg <= pass_active_reg;

  c_writeback_under_read :
  cover property (@(posedge clk iff (coef_write != 4'd0)) coef_write != 4'd0 && coef_read != 4'd0);

  c_job_after_pass :
  cover property (@(posedge clk iff job_valid) job_valid && pass_active_prev_reg);

  c_restart :
  cover property (@(posedge clk iff (chan_restart != 32'd0)) chan_restart != 32'd0);

endmodule

bind mh_mem mh_mem_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .MAX_TAPS(MAX_TAPS)
) u_mem_sva (
    .clk(clk),
    .rst_n(rst_n),
    .chan_restart(chan_restart),
    .job_valid(job_valid),
    .job_channel(job_channel),
    .job_wideband(job_wideband),
    .mem_rd_valid(mem_rd_valid),
    .mem_rd_last(mem_rd_last),
    .coef_wr_valid(coef_wr_valid),
    .coef_wr_channel(coef_wr_channel),
    .coef_wr_pair(coef_wr_pair),
    .coef_read0_req(coef_read0_req),
    .coef_read1_req(coef_read1_req),
    .coef_write0_req(coef_write0_req),
    .coef_write1_req(coef_write1_req),
    .hist_gap_read_req(hist_gap_read_req),
    .hist_gap_write_req(hist_gap_write_req),
    .hist_read0_req(hist_read0_req),
    .hist_read1_req(hist_read1_req),
    .gap_write_reg(gap_write_reg),
    .gap_channel_reg(gap_channel_reg),
    .gap_wideband_reg(gap_wideband_reg),
    .fill_next(fill_next),
    .pass_active_reg(pass_active_reg),
    .fill_reg(fill_reg)
);
