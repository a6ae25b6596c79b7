// Tone disabler checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_tone_sva #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer ADDR_W = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire [        31:0] chan_restart,
    input wire                rec_taken,
    input wire [`MH_CH_W-1:0] rec_channel,
    input wire [        31:0] cfg_tone_enable,
    input wire                tone_idle,
    input wire                tone_done,
    input wire [        31:0] tone_disable,
    input wire [        31:0] tone_nlp_off,
    input wire                tone_answer,
    input wire                tone_reversal,
    input wire                tone_stat_valid,
    input wire [`MH_CH_W-1:0] tone_stat_channel,
    input wire [         1:0] tone_stat_tone,
    input wire                ram_en,
    input wire                ram_we,
    input wire [  ADDR_W-1:0] ram_addr
);

  localparam integer Channels = `MH_MAX_CHANNELS;
  localparam integer Words = 8;
  localparam integer Depth = Words * NUM_CHANNELS;
  localparam integer WordIndexW = 3;
  localparam integer AgeW = 8;
  localparam [AgeW-1:0] DoneLimit = 120;
  localparam [AgeW-1:0] FinishLimit = 200;
  localparam [AgeW-1:0] AgeMax = {AgeW{1'b1}};
  localparam [Channels-1:0] ChannelMask = {Channels{1'b1}} >> (Channels - NUM_CHANNELS);
  localparam [`MH_CH_W:0] ChannelCount = NUM_CHANNELS[`MH_CH_W:0];

  // Record in progress
  reg                    waiting_done;
  reg                    waiting_idle;
  reg                    stat_seen;
  reg     [    AgeW-1:0] age;
  reg     [`MH_CH_W-1:0] taken_channel;
  reg                    discarded;

  // Context words written since the channel last became fresh
  reg     [   Depth-1:0] written;
  wire    [Channels-1:0] fresh_request;
  reg     [Channels-1:0] fresh_prev;
  wire    [Channels-1:0] fresh_rise;
  wire    [`MH_CH_W-1:0] access_channel;
  integer                word;

  // Age the record
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_done  <= 1'b0;
      waiting_idle  <= 1'b0;
      stat_seen     <= 1'b0;
      age           <= {AgeW{1'b0}};
      taken_channel <= {`MH_CH_W{1'b0}};
    end else if (rec_taken) begin
      waiting_done  <= 1'b1;
      waiting_idle  <= 1'b1;
      stat_seen     <= 1'b0;
      age           <= 1;
      taken_channel <= rec_channel;
    end else begin
      if (tone_done) begin
        waiting_done <= 1'b0;
      end
      if (tone_stat_valid) begin
        stat_seen <= 1'b1;
      end
      if (tone_idle) begin
        waiting_idle <= 1'b0;
      end
      if (waiting_idle && (age != AgeMax)) begin
        age <= age + 1'b1;
      end
    end
  end

  // Note a record discarded by a restart or a cleared enable bit
  always @(posedge clk) begin
    if (!rst_n) begin
      discarded <= 1'b0;
    end else if (rec_taken) begin
      discarded <= chan_restart[rec_channel] || !cfg_tone_enable[rec_channel];
    end else if (waiting_idle && (chan_restart[taken_channel] || !cfg_tone_enable[taken_channel])) begin
      discarded <= 1'b1;
    end
  end

  // Track written context words
  // Clear a channel's words in the cycle that it becomes fresh, and drop its writes
  // while it stays fresh. A channel with its tone enable clear is fresh in every
  // cycle, so a clear in every fresh cycle would walk the channels each time.
  assign fresh_request  = (chan_restart | ~cfg_tone_enable) & ChannelMask;
  assign fresh_rise     = fresh_request & ~fresh_prev;
  assign access_channel = ram_addr[ADDR_W-1:WordIndexW];

  always @(posedge clk) begin
    if (!rst_n) begin
      written <= {Depth{1'b0}};
      fresh_prev <= {Channels{1'b0}};
    end else begin
      fresh_prev <= fresh_request;
      if (ram_en && ram_we && !fresh_request[access_channel]) begin
        written[ram_addr] <= 1'b1;
      end
      if (|fresh_rise) begin
        for (word = 0; word < NUM_CHANNELS; word = word + 1) begin
          if (fresh_rise[word]) begin
            written[word*Words+:Words] <= {Words{1'b0}};
          end
        end
      end
    end
  end

  // One record at a time
  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rec_taken |-> tone_idle);

  a_take_channel :
  assert property (@(posedge clk) disable iff (!rst_n) rec_taken |-> ({1'b0, rec_channel} < ChannelCount));

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_done |-> (age <= DoneLimit));

  a_finish_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_idle |-> (age <= FinishLimit));

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) tone_done |-> waiting_done);

  a_idle_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) (tone_idle && waiting_idle) |-> !waiting_done);

  // Statistics and events of the record, no later than done
  a_stat_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) tone_stat_valid |-> (waiting_done && !stat_seen));

  a_stat_by_done :
  assert property (@(posedge clk) disable iff (!rst_n) tone_done |-> (stat_seen || tone_stat_valid));

  a_stat_channel :
  assert property (@(posedge clk) disable iff (!rst_n) tone_stat_valid |-> (tone_stat_channel == taken_channel));

  a_answer_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) tone_answer |-> waiting_done);

  a_reversal_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) tone_reversal |-> waiting_done);

  a_answer_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tone_answer |=> !tone_answer);

  a_reversal_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tone_reversal |=> !tone_reversal);

  // Nothing reported for a channel whose enable bit is clear
  a_disable_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (tone_disable & ~(cfg_tone_enable & ChannelMask)) == 32'd0);

  a_nlp_off_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (tone_nlp_off & ~(cfg_tone_enable & ChannelMask)) == 32'd0);

  a_disable_in_nlp_off :
  assert property (@(posedge clk) disable iff (!rst_n) (tone_disable & ~tone_nlp_off) == 32'd0);

  a_answer_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) tone_answer |-> cfg_tone_enable[taken_channel]);

  a_reversal_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) tone_reversal |-> cfg_tone_enable[taken_channel]);

  a_stat_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tone_stat_valid && !cfg_tone_enable[tone_stat_channel]) |-> (tone_stat_tone == 2'b00));

  a_stat_matches_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tone_done && tone_stat_valid) |-> ((tone_disable[taken_channel] == tone_stat_tone[1])
      && (tone_nlp_off[taken_channel] == (tone_stat_tone != 2'b00))));

  // Context is written before it is read, and only by a live record
  a_access_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> waiting_idle);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_en && !ram_we) |-> written[ram_addr]);

  a_write_live_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_en && ram_we) |-> (!chan_restart[access_channel] && cfg_tone_enable[access_channel]));

  a_nothing_after_discard :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> !discarded);

  a_no_event_after_discard :
  assert property (@(posedge clk) disable iff (!rst_n) (tone_answer || tone_reversal) |-> !discarded);

  a_access_own_channel :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> (access_channel == taken_channel));

  // Nothing is accepted in reset
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !tone_idle);

endmodule

bind mh_tone mh_tone_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ADDR_W(AddrW)
) u_tone_sva (
    .clk(clk),
    .rst_n(rst_n),
    .chan_restart(chan_restart),
    .rec_taken(rec_taken),
    .rec_channel(rec_channel),
    .cfg_tone_enable(cfg_tone_enable),
    .tone_idle(tone_idle),
    .tone_done(tone_done),
    .tone_disable(tone_disable),
    .tone_nlp_off(tone_nlp_off),
    .tone_answer(tone_answer),
    .tone_reversal(tone_reversal),
    .tone_stat_valid(tone_stat_valid),
    .tone_stat_channel(tone_stat_channel),
    .tone_stat_tone(tone_stat_tone),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .ram_addr(ram_addr)
);
