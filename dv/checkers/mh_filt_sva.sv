// Pass datapath checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_filt_sva #(
    parameter integer MAX_TAPS = 1024,
    parameter integer WRITE_LATENCY = 9
) (
    input logic clk,
    input logic rst_n,

    input logic                  job_valid,
    input logic [  `MH_CH_W-1:0] job_channel,
    input logic                  job_wideband,
    input logic [`MH_MODE_W-1:0] step_mode,

    input logic                mem_rd_valid,
    input logic                mem_rd_last,
    input logic                coef_wr_valid,
    input logic [`MH_CH_W-1:0] coef_wr_channel,
    input logic [         8:0] coef_wr_pair,

    input logic                      rec_valid,
    input logic                      rec_ready,
    input logic                      rec_taken,
    input logic [      `MH_CH_W-1:0] rec_channel,
    input logic                      rec_subframe,
    input logic                      rec_wideband,
    input logic [  `MH_SAMPLE_W-1:0] rec_rin,
    input logic [  `MH_SAMPLE_W-1:0] rec_sin,
    input logic [  `MH_SAMPLE_W-1:0] rec_oldest,
    input logic [  `MH_SAMPLE_W-1:0] rec_y,
    input logic [  `MH_SAMPLE_W-1:0] rec_e,
    input logic [  `MH_SAMPLE_W-1:0] rec_sout,
    input logic [      `MH_L1_W-1:0] rec_l1,
    input logic [`MH_WEIGHTED_W-1:0] rec_weighted,
    input logic [  `MH_SAMPLE_W-1:0] rec_max_abs,
    input logic                      rec_missing,
    input logic [    `MH_MODE_W-1:0] rec_mode,
    input logic                      rec_disable
);

  localparam int FirstPairDelay = 4;
  localparam int RecordBudget = 14;
  localparam int CountW = 16;
  localparam int RecordW = `MH_CH_W + 2 + 6 * `MH_SAMPLE_W + `MH_L1_W + `MH_WEIGHTED_W +
      `MH_SAMPLE_W + 1 + `MH_MODE_W + 1;

  logic pass_open_reg;
  logic step_load_reg;
  logic [FirstPairDelay:1] job_line_reg;
  logic [`MH_MODE_W-1:0] pass_mode_reg;
  logic [`MH_CH_W-1:0] pass_channel_reg;
  logic [CountW-1:0] pass_pairs_reg;
  logic [CountW-1:0] pass_cycle_reg;
  logic [CountW-1:0] read_count_reg;
  logic [CountW-1:0] write_count_reg;
  logic [CountW-1:0] since_last_reg;
  logic rec_valid_reg;
  logic [1:0] write_valid_line_reg;
  logic [1:0] write_parity_line_reg;
  logic record_rise;
  logic pass_writes;
  logic [CountW-1:0] write_pair;
  logic [RecordW-1:0] record_fields;

  // Track the open pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open_reg <= 1'b0;
      step_load_reg <= 1'b0;
      job_line_reg <= '0;
      pass_mode_reg <= `MH_MODE_HOLD_ZERO;
      pass_channel_reg <= '0;
      pass_pairs_reg <= '0;
      pass_cycle_reg <= '0;
      read_count_reg <= '0;
      write_count_reg <= '0;
      since_last_reg <= '0;
      rec_valid_reg <= 1'b0;
      write_valid_line_reg <= '0;
      write_parity_line_reg <= '0;
    end else begin
      rec_valid_reg <= rec_valid;
      write_valid_line_reg <= {write_valid_line_reg[0], coef_wr_valid};
      write_parity_line_reg <= {write_parity_line_reg[0], coef_wr_pair[0]};
      step_load_reg <= job_valid;
      job_line_reg <= {job_line_reg[FirstPairDelay-1:1], job_valid};
      if (job_valid) begin
        pass_open_reg <= 1'b1;
        pass_channel_reg <= job_channel;
        pass_pairs_reg <= CountW'(job_wideband ? MAX_TAPS / 2 : MAX_TAPS / 4);
        pass_cycle_reg <= CountW'(1);
        read_count_reg <= '0;
        write_count_reg <= '0;
      end else begin
        if (rec_taken) pass_open_reg <= 1'b0;
        if (pass_cycle_reg != '1) pass_cycle_reg <= pass_cycle_reg + 1'b1;
        if (mem_rd_valid) read_count_reg <= read_count_reg + 1'b1;
        if (coef_wr_valid) write_count_reg <= write_count_reg + 1'b1;
      end
      if (step_load_reg) pass_mode_reg <= step_mode;
      if (mem_rd_last) since_last_reg <= '0;
      else if (since_last_reg != '1) since_last_reg <= since_last_reg + 1'b1;
    end
  end

  assign record_rise = rec_valid && !rec_valid_reg;
  assign write_pair = CountW'(coef_wr_pair);
  assign record_fields = {
    rec_channel,
    rec_subframe,
    rec_wideband,
    rec_rin,
    rec_sin,
    rec_oldest,
    rec_y,
    rec_e,
    rec_sout,
    rec_l1,
    rec_weighted,
    rec_max_abs,
    rec_missing,
    rec_mode,
    rec_disable
  };
  assign pass_writes = (pass_mode_reg == `MH_MODE_ADAPT) || (pass_mode_reg == `MH_MODE_CLEAR);

  initial begin
    assert (WRITE_LATENCY % 2 == 1)
    else $error("write-back latency %0d is even", WRITE_LATENCY);
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Record handshake
  a_rec_taken :
  assert property (rec_taken == (rec_valid && rec_ready));

  a_rec_hold :
  assert property (rec_valid && !rec_ready |=> rec_valid && $stable(record_fields));

  a_rec_pass :
  assert property (record_rise |-> rec_channel == pass_channel_reg && rec_mode == pass_mode_reg);

  a_rec_budget :
  assert property (record_rise |-> since_last_reg < CountW'(RecordBudget));

  // One job at a time
  a_job_outstanding :
  assert property (job_valid |-> !pass_open_reg || rec_taken);

  // Pair stream from the memory
  // Delay the job through a register line rather than a sequence, which Verilator
  // steps in every cycle. A reset clears the line, as it disables the sequence.
  a_first_pair :
  assert property (job_line_reg[FirstPairDelay] |-> mem_rd_valid);

  a_pairs_contiguous :
  assert property (mem_rd_valid && !mem_rd_last |=> mem_rd_valid);

  a_pair_in_pass :
  assert property (mem_rd_valid |-> pass_open_reg && read_count_reg < pass_pairs_reg);

  a_last_pair :
  assert property (mem_rd_valid |-> mem_rd_last == (read_count_reg == pass_pairs_reg - 1'b1));

  // Write-back
  a_write_mode :
  assert property (coef_wr_valid |-> pass_writes && coef_wr_channel == pass_channel_reg);

  a_write_order :
  assert property (coef_wr_valid |-> write_pair == write_count_reg && write_pair < pass_pairs_reg);

  a_write_cycle :
  assert property (coef_wr_valid |-> pass_cycle_reg == write_pair + CountW'(2 + WRITE_LATENCY));

  a_write_count :
  assert property (record_rise |-> write_count_reg == (pass_writes ? pass_pairs_reg : '0));

  // The read issued with a write-back returns its data two cycles later
  a_write_parity :
  assert property (mem_rd_valid && write_valid_line_reg[1] |->
      write_parity_line_reg[1] != read_count_reg[0]);

endmodule

bind mh_filt mh_filt_sva #(
    .MAX_TAPS(MAX_TAPS),
    // Write-back latency W as the specification fixes it
    .WRITE_LATENCY(9)
) u_filt_sva (.*);
