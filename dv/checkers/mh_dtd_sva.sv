// Double-talk detector checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_dtd_sva #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer ADDR_W = 8
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [              31:0] chan_restart,
    input wire                      rec_taken,
    input wire [      `MH_CH_W-1:0] rec_channel,
    input wire                      rec_missing,
    input wire [    `MH_MODE_W-1:0] rec_mode,
    input wire [              31:0] cfg_dtd_ncc,
    input wire [              31:0] cfg_fine_step,
    input wire                      dtd_idle,
    input wire                      dtd_done,
    input wire [              31:0] dtd_freeze,
    input wire [              31:0] dtd_boost,
    input wire [              31:0] dtd_fine,
    input wire                      dtd_clear_valid,
    input wire [      `MH_CH_W-1:0] dtd_clear_channel,
    input wire                      dtd_epc,
    input wire                      dtd_diverge,
    input wire                      dtd_stat_valid,
    input wire [      `MH_CH_W-1:0] dtd_stat_channel,
    input wire [`MH_DTD_STAT_W-1:0] dtd_stat_erle,
    input wire                      ram_en,
    input wire                      ram_we,
    input wire [        ADDR_W-1:0] ram_addr
);

  localparam integer Channels = `MH_MAX_CHANNELS;
  localparam integer Words = `MH_DTD_WORDS;
  localparam integer Depth = Words * NUM_CHANNELS;
  localparam integer WordIndexW = 3;
  localparam integer AgeW = 8;
  localparam [AgeW-1:0] DoneLimit = 120;
  localparam [AgeW-1:0] FinishLimit = 200;
  localparam [AgeW-1:0] AgeMax = {AgeW{1'b1}};
  localparam [Channels-1:0] ChannelMask = {Channels{1'b1}} >> (Channels - NUM_CHANNELS);
  localparam integer ErleW = 16;
  localparam integer TrackLsb = 20;
  localparam integer TrackW = 4;
  localparam integer TrainedLsb = 24;
  localparam integer TrainedW = 8;
  localparam integer DbFracW = 8;
  localparam [ErleW-1:0] ErleNone = 16'h8000;
  localparam integer FineTimeLsb = 16;
  localparam integer FineTimeW = 16;

  integer                       channel;
  integer                       word;

  // Record in progress
  reg                           waiting_done;
  reg                           waiting_finish;
  reg          [      AgeW-1:0] done_age;
  reg          [      AgeW-1:0] finish_age;
  reg          [  `MH_CH_W-1:0] taken_channel;
  reg                           taken_missing;
  reg                           stat_seen;
  reg                           epc_seen;
  reg                           diverge_seen;
  reg          [`MH_MODE_W-1:0] taken_mode;
  reg          [  TrainedW-1:0] taken_trained;

  // Highest ERLE reported since the channel's peak last restarted, valid
  // for the channels whose bit of best_none is clear
  reg          [     ErleW-1:0] best_erle      [Channels];
  reg          [  Channels-1:0] best_none;
  wire         [     ErleW-1:0] stat_best;
  wire         [     ErleW-1:0] taken_best;
  wire                          best_rise;
  wire         [  Channels-1:0] best_restart;
  reg          [  Channels-1:0] freeze_prev;
  wire         [  Channels-1:0] freeze_rise;
  wire         [     ErleW-1:0] stat_erle;
  wire                          clear_record;
  wire                          best_trained;

  // Adapting records since the channel's last clearing pass, which bound the
  // tracking samples, and the smallest TRACK among them, valid for the
  // channels whose bit of track_none is clear
  int unsigned                  adapt_count    [Channels];
  reg          [    TrackW-1:0] least_track    [Channels];
  reg          [  Channels-1:0] track_none;
  int unsigned                  record_count;
  wire         [    TrackW-1:0] record_least;
  int unsigned                  taken_count;
  logic        [    TrackW-1:0] taken_least;
  wire         [    TrackW-1:0] record_track;
  logic                         settled;

  // Smallest TRACK among all records since the channel's last clearing pass,
  // valid for the channels whose bit of fine_track_none is clear
  reg          [    TrackW-1:0] fine_track     [Channels];
  reg          [  Channels-1:0] fine_track_none;
  wire         [    TrackW-1:0] record_fine_track;
  logic        [    TrackW-1:0] taken_fine_track;
  logic                         fine_settled;

  // Adapting records since the channel's last clearing pass, echo-path change
  // or divergence, which bound the samples without an ERLE rise, and the
  // smallest FINE_STEP.TIME among all records since then, valid for the
  // channels whose bit of time_none is clear
  int unsigned                  flat_count     [Channels];
  reg          [  Channels-1:0] flat_none;
  reg          [ FineTimeW-1:0] least_time     [Channels];
  reg          [  Channels-1:0] time_none;
  int unsigned                  record_flat;
  wire         [ FineTimeW-1:0] record_least_time;
  int unsigned                  taken_flat;
  logic        [ FineTimeW-1:0] taken_least_time;
  wire         [ FineTimeW-1:0] record_time;
  reg          [  Channels-1:0] fine_prev;
  wire         [  Channels-1:0] fine_rise;
  logic                         flat_enough;

  // Records taken, and the channels they and the events name
  wire                          record_processed;
  wire                          record_clear;
  wire                          record_adapt;
  wire         [  Channels-1:0] record_onehot;
  wire         [  Channels-1:0] taken_onehot;

  // Context words written since the channel's last restart
  reg          [     Depth-1:0] written;
  wire                          ram_read;
  wire                          ram_write;

  // Age the record in progress
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_done   <= 1'b0;
      waiting_finish <= 1'b0;
      done_age       <= {AgeW{1'b0}};
      finish_age     <= {AgeW{1'b0}};
      taken_channel  <= {`MH_CH_W{1'b0}};
      taken_missing  <= 1'b0;
      stat_seen      <= 1'b0;
      epc_seen       <= 1'b0;
      diverge_seen   <= 1'b0;
      taken_mode     <= `MH_MODE_ADAPT;
      taken_trained  <= {TrainedW{1'b0}};
    end else if (rec_taken) begin
      waiting_done   <= 1'b1;
      waiting_finish <= 1'b1;
      done_age       <= 1;
      finish_age     <= 1;
      taken_channel  <= rec_channel;
      taken_missing  <= rec_missing;
      taken_mode     <= rec_mode;
      taken_trained  <= cfg_dtd_ncc[TrainedLsb+:TrainedW];
      stat_seen      <= 1'b0;
      epc_seen       <= 1'b0;
      diverge_seen   <= 1'b0;
    end else begin
      if (dtd_done) begin
        waiting_done <= 1'b0;
      end else if (waiting_done && (done_age != AgeMax)) begin
        done_age <= done_age + 1'b1;
      end
      if (dtd_idle) begin
        waiting_finish <= 1'b0;
      end else if (waiting_finish && (finish_age != AgeMax)) begin
        finish_age <= finish_age + 1'b1;
      end
      stat_seen    <= stat_seen || dtd_stat_valid;
      epc_seen     <= epc_seen || dtd_epc;
      diverge_seen <= diverge_seen || dtd_diverge;
    end
  end

  // Track the context words written
  assign ram_read  = ram_en && !ram_we;
  assign ram_write = ram_en && ram_we;

  always @(posedge clk) begin
    if (!rst_n) begin
      written <= {Depth{1'b0}};
    end else begin
      if (ram_write) begin
        written[ram_addr] <= 1'b1;
      end
      // Walk the channels only in the cycle of a restart pulse
      if (|chan_restart) begin
        for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
          if (chan_restart[channel]) begin
            for (word = 0; word < Words; word = word + 1) begin
              written[channel*Words+word] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Follow the best ERLE of every channel
  // The peak that confirms a Geigel hit is the ERLE of some tracking sample,
  // and every ERLE is reported, so the best reported value bounds the peak.
  // A restart, a clearing record and a divergence restart the peak, and the
  // ERLE reported with them is not part of the new one.
  assign stat_erle = dtd_stat_erle[ErleW-1:0];
  assign clear_record = !taken_missing && (taken_mode == `MH_MODE_CLEAR);

  // Keep one write per cycle in best_erle and mark the restarted peaks in
  // best_none, so that no cycle walks the channels
  assign stat_best = best_none[dtd_stat_channel] ? ErleNone : best_erle[dtd_stat_channel];
  assign taken_best = best_none[taken_channel] ? ErleNone : best_erle[taken_channel];
  assign best_rise = dtd_stat_valid && ($signed(stat_erle) > $signed(stat_best));
  assign best_restart = chan_restart |
      ((dtd_stat_valid && clear_record) ? (32'd1 << dtd_stat_channel) : 32'd0) |
      (dtd_clear_valid ? (32'd1 << dtd_clear_channel) : 32'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      best_none <= {Channels{1'b1}};
    end else begin
      if (best_rise) begin
        best_erle[dtd_stat_channel] <= stat_erle;
      end
      best_none <= (best_none & ~(best_rise ? (32'd1 << dtd_stat_channel) : 32'd0)) | best_restart;
    end
  end

  // Count the adapting records after each clearing pass
  assign record_track = cfg_dtd_ncc[TrackLsb+:TrackW];

  assign record_processed = rec_taken && !rec_missing;
  assign record_clear = record_processed && (rec_mode == `MH_MODE_CLEAR);
  assign record_adapt = record_processed && (rec_mode == `MH_MODE_ADAPT);
  assign record_onehot = 32'd1 << rec_channel;
  assign taken_onehot = 32'd1 << taken_channel;
  assign record_count = track_none[rec_channel] ? 0 : adapt_count[rec_channel];
  assign record_least = track_none[rec_channel] ? {TrackW{1'b1}} : least_track[rec_channel];

  always @(posedge clk) begin
    if (!rst_n) begin
      track_none <= {Channels{1'b1}};
    end else begin
      if (record_adapt) begin
        adapt_count[rec_channel] <= record_count + 1;
        least_track[rec_channel] <= (record_track < record_least) ? record_track : record_least;
      end
      track_none <= (track_none & ~(record_adapt ? record_onehot : 32'd0)) | chan_restart |
          (record_clear ? record_onehot : 32'd0);
    end
  end

  always_comb begin
    taken_count = track_none[taken_channel] ? 0 : adapt_count[taken_channel];
    taken_least = track_none[taken_channel] ? {TrackW{1'b1}} : least_track[taken_channel];
    settled = taken_count >= (32'd1 << taken_least);
  end

  // Follow the smallest TRACK of every record after each clearing pass
  // The fine flag uses the configuration of the record that raises it, which
  // need not adapt, so this minimum takes every record that is not missing.
  // The peak that confirms double talk moves on tracking samples alone, so
  // settled keeps to the adapting records.
  assign record_fine_track = fine_track_none[rec_channel] ? {TrackW{1'b1}} : fine_track[rec_channel];

  always @(posedge clk) begin
    if (!rst_n) begin
      fine_track_none <= {Channels{1'b1}};
    end else begin
      if (record_processed) begin
        fine_track[rec_channel] <= (record_track < record_fine_track) ? record_track : record_fine_track;
      end
      fine_track_none <= (fine_track_none & ~(record_processed ? record_onehot : 32'd0)) | chan_restart |
          (record_clear ? record_onehot : 32'd0);
    end
  end

  always_comb begin
    taken_fine_track = fine_track_none[taken_channel] ? {TrackW{1'b1}} : fine_track[taken_channel];
    fine_settled = taken_count >= (32'd1 << taken_fine_track);
  end

  // Count the adapting records after each restart of the ERLE level
  // The events of a record pulse after its flags are written, so a count
  // restarted by an event never holds the record that declared it. TIME is
  // taken from every record that is not missing, like TRACK above.
  assign record_time = cfg_fine_step[FineTimeLsb+:FineTimeW];

  assign record_flat = flat_none[rec_channel] ? 0 : flat_count[rec_channel];
  assign record_least_time = time_none[rec_channel] ? {FineTimeW{1'b1}} : least_time[rec_channel];

  always @(posedge clk) begin
    if (!rst_n) begin
      flat_none <= {Channels{1'b1}};
      time_none <= {Channels{1'b1}};
    end else begin
      if (record_adapt) begin
        flat_count[rec_channel] <= record_flat + 1;
      end
      if (record_processed) begin
        least_time[rec_channel] <= (record_time < record_least_time) ? record_time : record_least_time;
      end
      flat_none <= (flat_none & ~(record_adapt ? record_onehot : 32'd0)) | chan_restart |
          (record_clear ? record_onehot : 32'd0) | ((dtd_epc || dtd_diverge) ? taken_onehot : 32'd0);
      time_none <= (time_none & ~(record_processed ? record_onehot : 32'd0)) | chan_restart |
          (record_clear ? record_onehot : 32'd0) | ((dtd_epc || dtd_diverge) ? taken_onehot : 32'd0);
    end
  end

  always_comb begin
    taken_flat = flat_none[taken_channel] ? 0 : flat_count[taken_channel];
    taken_least_time = time_none[taken_channel] ? {FineTimeW{1'b1}} : least_time[taken_channel];
    flat_enough = taken_flat >= taken_least_time;
  end

  // Find rising freeze flags
  always @(posedge clk) begin
    if (!rst_n) begin
      freeze_prev <= {Channels{1'b0}};
    end else begin
      freeze_prev <= dtd_freeze;
    end
  end

  assign freeze_rise = dtd_freeze & ~freeze_prev;

  // Find rising fine flags
  always @(posedge clk) begin
    if (!rst_n) begin
      fine_prev <= {Channels{1'b0}};
    end else begin
      fine_prev <= dtd_fine;
    end
  end

  assign fine_rise = dtd_fine & ~fine_prev;
  assign best_trained = $signed(
      {taken_best[ErleW-1], taken_best}
  ) >= $signed(
      {1'b0, taken_trained, {DbFracW{1'b0}}}
  );

  // Record handshake
  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rec_taken |-> dtd_idle);

  a_busy_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) rec_taken |=> !dtd_idle);

  a_not_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !dtd_idle);

  // Done and finish in time
  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_done |-> (done_age <= DoneLimit));

  a_finish_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_finish |-> (finish_age <= FinishLimit));

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_done |-> waiting_done);

  // Statistics in or before the done cycle, once per record
  a_stat_once :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_stat_valid |-> (waiting_done && !stat_seen));

  a_stat_by_done :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_done |-> (stat_seen || dtd_stat_valid));

  a_stat_channel :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_stat_valid |-> (dtd_stat_channel == taken_channel));

  // Events by done, one cycle wide, and none for a missing record
  a_epc_once :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_epc |-> (waiting_done && !epc_seen && !taken_missing));

  a_diverge_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      dtd_diverge |-> (waiting_done && !diverge_seen && !taken_missing));

  a_epc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_epc |=> !dtd_epc);

  a_diverge_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_diverge |=> !dtd_diverge);

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_clear_valid |=> !dtd_clear_valid);

  a_clear_with_diverge :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_clear_valid == dtd_diverge);

  a_clear_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      dtd_clear_valid |-> (dtd_clear_channel == taken_channel));

  // Flags
  a_flags_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((dtd_freeze | dtd_boost | dtd_fine) & ~ChannelMask) == 32'd0);

  a_restart_clears_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((chan_restart & ChannelMask) != 0) |=> (((dtd_freeze | dtd_boost | dtd_fine) & $past(
      chan_restart
  )) == 32'd0));

  a_missing_keeps_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (waiting_finish && taken_missing && (chan_restart == 32'd0)) |=>
      ($stable(
      dtd_freeze
  ) && $stable(
      dtd_boost
  ) && $stable(
      dtd_fine
  )));

  // Double talk starts only on a confirmed hit of a trained channel
  a_freeze_rise_own_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      (freeze_rise != 32'd0) |-> (waiting_finish && !taken_missing &&
      (freeze_rise == (32'd1 << taken_channel))));

  a_freeze_rise_trained :
  assert property (@(posedge clk) disable iff (!rst_n) (freeze_rise != 32'd0) |-> best_trained);

  a_freeze_rise_settled :
  assert property (@(posedge clk) disable iff (!rst_n) (freeze_rise != 32'd0) |-> settled);

  c_freeze_rise :
  cover property (@(posedge clk iff (freeze_rise != 32'd0)) disable iff (!rst_n) freeze_rise != 32'd0);

  // The fine step starts only on a settled channel whose ERLE has stayed flat
  a_fine_rise_own_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fine_rise != 32'd0) |-> (waiting_finish && !taken_missing &&
      (fine_rise == (32'd1 << taken_channel))));

  a_fine_rise_settled :
  assert property (@(posedge clk) disable iff (!rst_n) (fine_rise != 32'd0) |-> fine_settled);

  a_fine_rise_flat :
  assert property (@(posedge clk) disable iff (!rst_n) (fine_rise != 32'd0) |-> flat_enough);

  c_fine_rise :
  cover property (@(posedge clk iff (fine_rise != 32'd0)) disable iff (!rst_n) fine_rise != 32'd0);

  // Context RAM
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> written[ram_addr]);

  a_access_own_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_en |-> (waiting_finish && ((ram_addr >> WordIndexW) == taken_channel)));

  a_no_write_when_missing :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> !taken_missing);

endmodule

bind mh_dtd mh_dtd_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ADDR_W(AddrW)
) u_dtd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .chan_restart(chan_restart),
    .rec_taken(rec_taken),
    .rec_channel(rec_channel),
    .rec_missing(rec_missing),
    .rec_mode(rec_mode),
    .cfg_dtd_ncc(cfg_dtd_ncc),
    .cfg_fine_step(cfg_fine_step),
    .dtd_idle(dtd_idle),
    .dtd_done(dtd_done),
    .dtd_freeze(dtd_freeze),
    .dtd_boost(dtd_boost),
    .dtd_fine(dtd_fine),
    .dtd_clear_valid(dtd_clear_valid),
    .dtd_clear_channel(dtd_clear_channel),
    .dtd_epc(dtd_epc),
    .dtd_diverge(dtd_diverge),
    .dtd_stat_valid(dtd_stat_valid),
    .dtd_stat_channel(dtd_stat_channel),
    .dtd_stat_erle(dtd_stat_erle),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .ram_addr(ram_addr)
);
