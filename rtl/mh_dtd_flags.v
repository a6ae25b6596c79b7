// Detector channel flags and results

`include "mh_defs.vh"

module mh_dtd_flags #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer STEP_W = 6
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [`MH_MAX_CHANNELS-1:0] chan_restart,
    input  wire [          STEP_W-1:0] step,
    input  wire                        commit,
    input  wire [        `MH_CH_W-1:0] record_channel,
    input  wire                        record_dt,
    input  wire                        record_boost,
    input  wire                        record_fine,
    input  wire                        record_epc,
    input  wire                        record_diverge,
    input  wire [        `MH_DB_W-1:0] erle,
    input  wire [        `MH_DB_W-1:0] erl,
    output wire [`MH_MAX_CHANNELS-1:0] fresh,
    output wire [`MH_MAX_CHANNELS-1:0] freeze,
    output wire [`MH_MAX_CHANNELS-1:0] boost,
    output wire [`MH_MAX_CHANNELS-1:0] fine,
    output wire                        done,
    output wire                        epc,
    output wire                        diverge,
    output wire                        stat_valid,
    output wire [        `MH_CH_W-1:0] stat_channel,
    output wire [  `MH_DTD_STAT_W-1:0] stat_erle
);

  localparam integer StepW = STEP_W;

  // Each part of the detector uses only some steps of the shared schedule.
  /* verilator lint_off UNUSEDPARAM */
  `include "mh_dtd_steps.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer Channels = `MH_MAX_CHANNELS;
  localparam integer ChW = `MH_CH_W;
  localparam integer DbW = `MH_DB_W;
  localparam integer StatW = `MH_DTD_STAT_W;
  localparam integer ErleLsb = `MH_ERLE_ERLE_LSB;
  localparam integer ErlLsb = `MH_ERLE_ERL_LSB;
  localparam [Channels-1:0] ChannelMask = {Channels{1'b1}} >> (Channels - NUM_CHANNELS);

  integer                channel;

  // Channel flags
  reg     [Channels-1:0] fresh_reg;
  reg     [Channels-1:0] dt_flag_reg;
  reg     [Channels-1:0] boost_flag_reg;
  reg     [Channels-1:0] fine_flag_reg;

  // Record results
  reg                    done_reg;
  reg                    stat_valid_reg;
  reg     [     ChW-1:0] stat_channel_reg;
  reg     [   StatW-1:0] stat_erle_reg;
  reg                    epc_pulse_reg;
  reg                    diverge_pulse_reg;

  // Write the channel flags
  // A restart in the same cycle wins, so the channel starts fresh.
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg      <= ChannelMask;
      dt_flag_reg    <= {Channels{1'b0}};
      boost_flag_reg <= {Channels{1'b0}};
      fine_flag_reg  <= {Channels{1'b0}};
    end else begin
      for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
        if (chan_restart[channel]) begin
          fresh_reg[channel]      <= 1'b1;
          dt_flag_reg[channel]    <= 1'b0;
          boost_flag_reg[channel] <= 1'b0;
          fine_flag_reg[channel]  <= 1'b0;
        end else if (commit && (record_channel == channel[ChW-1:0])) begin
          if (step == StepFlags) begin
            dt_flag_reg[channel]    <= record_dt;
            boost_flag_reg[channel] <= record_boost;
            fine_flag_reg[channel]  <= record_fine;
          end
          if (step == StepLast) begin
            fresh_reg[channel] <= 1'b0;
          end
        end
      end
    end
  end

  // Pulse done, statistics and events
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg          <= 1'b0;
      stat_valid_reg    <= 1'b0;
      epc_pulse_reg     <= 1'b0;
      diverge_pulse_reg <= 1'b0;
      stat_channel_reg  <= {ChW{1'b0}};
      stat_erle_reg     <= {StatW{1'b0}};
    end else begin
      done_reg          <= (step == StepFlags);
      stat_valid_reg    <= (step == StepFlags);
      epc_pulse_reg     <= (step == StepFlags) && commit && record_epc;
      diverge_pulse_reg <= (step == StepFlags) && commit && record_diverge;
      if (step == StepFlags) begin
        stat_channel_reg <= record_channel;
        stat_erle_reg[ErleLsb+:DbW] <= erle;
        stat_erle_reg[ErlLsb+:DbW] <= erl;
      end
    end
  end

  assign fresh = fresh_reg;
  assign freeze = dt_flag_reg & ChannelMask;
  assign boost = boost_flag_reg & ChannelMask;
  assign fine = fine_flag_reg & ChannelMask;
  assign done = done_reg;
  assign epc = epc_pulse_reg;
  assign diverge = diverge_pulse_reg;
  assign stat_valid = stat_valid_reg;
  assign stat_channel = stat_channel_reg;
  assign stat_erle = stat_erle_reg;

endmodule
