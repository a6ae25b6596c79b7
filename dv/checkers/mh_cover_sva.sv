// Functional cover points

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_cover_sva #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer SLOT_FIRST = 64,
    parameter integer SLOT_PITCH = 720
) (
    input logic clk,
    input logic rst_n,
    input logic frame_strobe,

    input logic                    s_rin_tvalid,
    input logic                    s_rin_tready,
    input logic [ `MH_TUSER_W-1:0] s_rin_tuser,
    input logic                    s_sin_tvalid,
    input logic                    s_sin_tready,
    input logic [`MH_SAMPLE_W-1:0] s_sin_tdata,
    input logic [ `MH_TUSER_W-1:0] s_sin_tuser,
    input logic                    m_sout_tvalid,
    input logic                    m_sout_tready,
    input logic                    m_rout_tvalid,
    input logic                    m_rout_tready,

    input logic                      s_apb_psel,
    input logic                      s_apb_penable,
    input logic                      s_apb_pwrite,
    input logic [`MH_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`MH_APB_DATA_W-1:0] s_apb_pwdata,
    input logic                      s_apb_pready,

    input logic [31:0] cfg_wideband,
    input logic [31:0] chan_restart,
    input logic [31:0] chan_clear,

    input logic                   job_valid,
    input logic [   `MH_CH_W-1:0] job_channel,
    input logic [ `MH_MODE_W-1:0] step_mode,
    input logic                   step_disable,

    input logic                  rec_taken,
    input logic [  `MH_CH_W-1:0] rec_channel,
    input logic                  rec_subframe,
    input logic [`MH_MODE_W-1:0] rec_mode,
    input logic                  rec_missing,
    input logic                  rec_disable,

    input logic                frame_accept,
    input logic                frame_reject,
    input logic                engine_busy,
    input logic                underrun_valid,
    input logic [        63:0] underrun_map,
    input logic                unexpected_valid,
    input logic                overrun_rin_valid,
    input logic [`MH_CH_W-1:0] overrun_rin_channel,
    input logic                overrun_sin_valid,
    input logic [`MH_CH_W-1:0] overrun_sin_channel,
    input logic                illegal_rin,
    input logic                illegal_sin,
    input logic                drop_sout_valid,
    input logic [`MH_CH_W-1:0] drop_sout_channel,
    input logic                drop_rout_valid,
    input logic [`MH_CH_W-1:0] drop_rout_channel,
    input logic                late_sout,
    input logic                late_rout,

    input logic [        31:0] dtd_freeze,
    input logic [        31:0] dtd_boost,
    input logic [        31:0] dtd_fine,
    input logic                dtd_clear_valid,
    input logic [`MH_CH_W-1:0] dtd_clear_channel,
    input logic                dtd_epc,
    input logic                dtd_diverge,
    input logic                norm_far_valid,
    input logic                norm_far_active,

    input logic [                31:0] tone_disable,
    input logic [                31:0] tone_nlp_off,
    input logic                        tone_answer,
    input logic                        tone_reversal,
    input logic                        tone_stat_valid,
    input logic [`MH_TONE_STATE_W-1:0] tone_stat_tone,

    input logic                       nlp_busy,
    input logic                       sout_wr_valid,
    input logic [       `MH_CH_W-1:0] sout_wr_channel,
    input logic                       sout_wr_subframe,
    input logic                       nlp_stat_valid,
    input logic [       `MH_CH_W-1:0] nlp_stat_channel,
    input logic [`MH_NLP_STATE_W-1:0] nlp_stat_state,

    input logic lp_recip_req,
    input logic lp_recip_ready,

    input logic                refit_busy,
    input logic [`MH_CH_W-1:0] refit_channel,
    input logic                refit_done,
    input logic [`MH_CH_W-1:0] refit_done_channel,
    input logic                refit_done_ok
);

  localparam integer Entries = 2 * NUM_CHANNELS;
  localparam logic [31:0] ChannelMask = (NUM_CHANNELS == 32) ? 32'hFFFF_FFFF : ((32'd1 << NUM_CHANNELS) - 32'd1);
  localparam logic [63:0] EntryMask = (Entries == 64) ? {64{1'b1}} : ((64'd1 << Entries) - 64'd1);
  localparam integer LastSlot = SLOT_FIRST + (Entries - 1) * SLOT_PITCH;
  localparam logic [`MH_APB_ADDR_W-1:0] ConfigFirst = `MH_REG_CH_ENABLE;
  localparam logic [`MH_APB_ADDR_W-1:0] ConfigLast = `MH_REG_TONE_SINE;

  // Decode port transfers
  wire rin_beat = s_rin_tvalid && s_rin_tready;
  wire sin_beat = s_sin_tvalid && s_sin_tready;
  wire rin_legal = s_rin_tuser[`MH_TUSER_W-1:1] < NUM_CHANNELS;
  wire sin_legal = s_sin_tuser[`MH_TUSER_W-1:1] < NUM_CHANNELS;
  wire apb_done = s_apb_psel && s_apb_penable && s_apb_pready;
  wire apb_write = apb_done && s_apb_pwrite;
  wire apb_read = apb_done && !s_apb_pwrite;
  wire config_write = apb_write && s_apb_paddr >= ConfigFirst && s_apb_paddr <= ConfigLast;
  wire status_write = apb_write && s_apb_paddr == `MH_REG_IRQ_STATUS;
  wire clear_write = apb_write && s_apb_paddr == `MH_REG_CH_CLEAR;
  wire full_scale_sin = s_sin_tdata == 16'h7FFF || s_sin_tdata == 16'h8000;

  // Track the frame
  logic        accepted_reg;
  logic [31:0] since_accept_reg;
  logic [63:0] rin_written_reg;
  logic [63:0] sin_written_reg;
  logic [63:0] sout_written_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_reg <= 1'b0;
      since_accept_reg <= 32'd0;
      rin_written_reg <= 64'd0;
      sin_written_reg <= 64'd0;
      sout_written_reg <= 64'd0;
    end else begin
      if (since_accept_reg != 32'hFFFF_FFFF) since_accept_reg <= since_accept_reg + 32'd1;
      if (frame_accept) begin
        accepted_reg <= 1'b1;
        since_accept_reg <= 32'd0;
        rin_written_reg <= 64'd0;
        sin_written_reg <= 64'd0;
        sout_written_reg <= 64'd0;
      end
      if (rin_beat && rin_legal) rin_written_reg[s_rin_tuser] <= 1'b1;
      if (sin_beat && sin_legal) sin_written_reg[s_sin_tuser] <= 1'b1;
      if (sout_wr_valid) sout_written_reg[{sout_wr_channel, sout_wr_subframe}] <= 1'b1;
    end
  end

  // Track the tail record and the per-channel states
  logic [  `MH_CH_W-1:0] record_channel_reg;
  logic [          31:0] nlp_gate_reg;
  logic [          31:0] nlp_fit_reg;
  logic [          31:0] nlp_seen_reg;
  logic [          31:0] talk_seen_reg;
  logic [          31:0] clear_pending_reg;
  logic [          31:0] diverge_pending_reg;
  logic [          31:0] noise_at_answer_reg;
  logic                  job_pending_reg;
  logic [  `MH_CH_W-1:0] job_channel_reg;
  logic [          31:0] freeze_prev_reg;

  wire  [          31:0] talk_rise = dtd_freeze & ~freeze_prev_reg;
  wire  [          31:0] talk_fall = ~dtd_freeze & freeze_prev_reg;
  wire                   clear_answer = job_pending_reg && step_mode == `MH_MODE_CLEAR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_channel_reg <= '0;
      nlp_gate_reg <= 32'd0;
      nlp_fit_reg <= 32'd0;
      nlp_seen_reg <= 32'd0;
      talk_seen_reg <= 32'd0;
      freeze_prev_reg <= 32'd0;
      clear_pending_reg <= 32'd0;
      diverge_pending_reg <= 32'd0;
      noise_at_answer_reg <= 32'd0;
      job_pending_reg <= 1'b0;
      job_channel_reg <= '0;
    end else begin
      if (rec_taken) record_channel_reg <= rec_channel;
      if (nlp_stat_valid) begin
        nlp_gate_reg[nlp_stat_channel] <= nlp_stat_state[`MH_NLP_STATE_GATE];
        nlp_fit_reg[nlp_stat_channel] <= nlp_stat_state[`MH_NLP_STATE_FIT];
        nlp_seen_reg[nlp_stat_channel] <= 1'b1;
      end

      freeze_prev_reg <= dtd_freeze;
      talk_seen_reg <= (talk_seen_reg | talk_rise) & ~chan_restart;
      if (dtd_epc) talk_seen_reg[record_channel_reg] <= 1'b0;

      noise_at_answer_reg <= noise_at_answer_reg & ~chan_restart;
      if (tone_answer) begin
        noise_at_answer_reg[record_channel_reg] <= nlp_gate_reg[record_channel_reg];
      end

      // Clear requests wait for the channel's CLEAR answer
      job_pending_reg <= job_valid;
      if (job_valid) job_channel_reg <= job_channel;
      clear_pending_reg <= clear_pending_reg | chan_clear;
      if (dtd_clear_valid) diverge_pending_reg[dtd_clear_channel] <= 1'b1;
      if (clear_answer) begin
        clear_pending_reg[job_channel_reg] <= 1'b0;
        diverge_pending_reg[job_channel_reg] <= 1'b0;
      end
    end
  end

  // Latch a full-scale Sin sample for its record
  logic [63:0] sin_clipped_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sin_clipped_reg <= 64'd0;
    end else if (sin_beat && sin_legal) begin
      sin_clipped_reg[s_sin_tuser] <= full_scale_sin;
    end
  end

  logic [63:0] sorted_clipped_reg;
  logic        record_full_scale_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sorted_clipped_reg <= 64'd0;
      record_full_scale_reg <= 1'b0;
    end else begin
      if (frame_accept) sorted_clipped_reg <= sin_clipped_reg;
      if (rec_taken) record_full_scale_reg <= !rec_missing && sorted_clipped_reg[{rec_channel, rec_subframe}];
    end
  end

  // Track clear requests that no strobe has taken yet
  logic [31:0] clear_written_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_written_reg <= 32'd0;
    end else begin
      clear_written_reg <= (frame_accept ? 32'd0 : clear_written_reg) |
          (clear_write ? s_apb_pwdata & ChannelMask : 32'd0);
    end
  end

  // Track the channels restarted at the last accepted strobe
  logic [31:0] restarted_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restarted_reg <= 32'd0;
    end else begin
      restarted_reg <= (frame_accept ? 32'd0 : restarted_reg) | chan_restart;
    end
  end

  // Track refits that are finished and not yet in use
  logic [31:0] fit_waiting_reg;
  logic [31:0] fit_armed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fit_waiting_reg <= 32'd0;
      fit_armed_reg <= 32'd0;
    end else begin
      if (frame_accept) fit_armed_reg <= fit_armed_reg | fit_waiting_reg;
      if (rec_taken && fit_armed_reg[rec_channel]) begin
        fit_armed_reg[rec_channel] <= 1'b0;
        fit_waiting_reg[rec_channel] <= 1'b0;
      end
      if (refit_done && refit_done_ok) fit_waiting_reg[refit_done_channel] <= 1'b1;
    end
  end

  // Keep the values of the previous edge for the edge and reset cover points
  // These follow every edge, in reset too, as $past would.
  logic        rst_prev_reg;
  logic        strobe_prev_reg;
  logic        engine_busy_prev_reg;
  logic        nlp_busy_prev_reg;
  logic        accepted_prev_reg;
  logic [31:0] since_accept_prev_reg;
  logic        sout_held_prev_reg;
  logic        refit_busy_prev_reg;
  logic [31:0] wideband_prev_reg;
  logic [31:0] boost_prev_reg;
  logic [31:0] fine_prev_reg;
  logic [31:0] tone_disable_prev_reg;
  logic [31:0] nlp_off_prev_reg;

  always_ff @(posedge clk) begin
    rst_prev_reg <= rst_n;
    strobe_prev_reg <= frame_strobe;
    engine_busy_prev_reg <= engine_busy;
    nlp_busy_prev_reg <= nlp_busy;
    accepted_prev_reg <= accepted_reg;
    since_accept_prev_reg <= since_accept_reg;
    sout_held_prev_reg <= m_sout_tvalid && !m_sout_tready;
    refit_busy_prev_reg <= refit_busy;
    wideband_prev_reg <= cfg_wideband;
    boost_prev_reg <= dtd_boost;
    fine_prev_reg <= dtd_fine;
    tone_disable_prev_reg <= tone_disable;
    nlp_off_prev_reg <= tone_nlp_off;
  end

  // Mark the cycle after an accepted strobe, and a configuration write met by the strobe
  // Both start out of reset only, as the attempt of a sequence under disable iff does.
  logic accept_prev_reg;
  logic write_at_strobe_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_prev_reg <= 1'b0;
      write_at_strobe_reg <= 1'b0;
    end else begin
      accept_prev_reg <= frame_accept;
      write_at_strobe_reg <= config_write && frame_strobe;
    end
  end

  // Sample each cover point only on the event that its condition needs
  // The gate reads the value before the edge, as the sampled property does, because the
  // testbench and the design change their signals with nonblocking assignments. Each
  // property keeps its whole condition.
  wire detector_event = dtd_epc || dtd_diverge || dtd_clear_valid || tone_answer || tone_reversal;
  wire port_event = frame_reject || overrun_rin_valid || overrun_sin_valid || illegal_rin ||
      illegal_sin || underrun_valid || unexpected_valid || drop_sout_valid || drop_rout_valid ||
      late_sout || late_rout;
  wire flag_event = ((dtd_freeze ^ freeze_prev_reg) | (dtd_boost ^ boost_prev_reg) |
      (dtd_fine ^ fine_prev_reg) | (tone_disable ^ tone_disable_prev_reg) |
      (tone_nlp_off ^ nlp_off_prev_reg)) != 32'd0;
  wire fine_boost_event = (dtd_fine & dtd_boost) != 32'd0;
  wire reset_event = rst_n != rst_prev_reg;
  wire sout_held_event = m_sout_tvalid && !m_sout_tready;
  wire rout_held_event = m_rout_tvalid && !m_rout_tready;
  wire recip_wait_event = lp_recip_req && !lp_recip_ready;
  wire restart_event = chan_restart != 32'd0;
  wire refit_start_event = refit_busy && !refit_busy_prev_reg;

  // Required corner cases
  c_corner_all_to_wideband :
  cover property (@(posedge clk iff accept_prev_reg) disable iff (!rst_n)
      accept_prev_reg && (cfg_wideband & ChannelMask) == ChannelMask &&
      (wideband_prev_reg & ChannelMask) == 32'd0);

  c_corner_all_to_narrowband :
  cover property (@(posedge clk iff accept_prev_reg) disable iff (!rst_n)
      accept_prev_reg && (cfg_wideband & ChannelMask) == 32'd0 &&
      (wideband_prev_reg & ChannelMask) == ChannelMask);

  c_corner_write_before_strobe :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n) write_at_strobe_reg && frame_accept);

  c_corner_epc_after_double_talk :
  cover property (@(posedge clk iff detector_event) disable iff (!rst_n)
      dtd_epc && talk_seen_reg[record_channel_reg]);

  c_corner_clipped_sin_far_silent :
  cover property (@(posedge clk iff norm_far_valid) disable iff (!rst_n)
      norm_far_valid && !norm_far_active && record_full_scale_reg);

  c_corner_answer_in_comfort_noise :
  cover property (@(posedge clk iff detector_event) disable iff (!rst_n)
      tone_answer && nlp_gate_reg[record_channel_reg] && nlp_fit_reg[record_channel_reg]);

  c_corner_reversal_after_comfort_noise :
  cover property (@(posedge clk iff detector_event) disable iff (!rst_n)
      tone_reversal && noise_at_answer_reg[record_channel_reg]);

  // Event kinds
  c_event_strobe_accepted :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n) frame_accept);

  c_event_strobe_ignored :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) frame_reject);

  c_event_overrun_rin :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) overrun_rin_valid);

  c_event_overrun_sin :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) overrun_sin_valid);

  c_event_overrun_both :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n)
      overrun_rin_valid && overrun_sin_valid && overrun_rin_channel == overrun_sin_channel);

  c_event_illegal_rin :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) illegal_rin);

  c_event_illegal_sin :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) illegal_sin);

  c_event_illegal_both :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) illegal_rin && illegal_sin);

  c_event_underrun :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) underrun_valid && underrun_map != 64'd0);

  c_event_unexpected :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) unexpected_valid);

  c_event_drop_sout :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) drop_sout_valid);

  c_event_drop_rout :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) drop_rout_valid);

  c_event_drop_both :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n)
      drop_sout_valid && drop_rout_valid && drop_sout_channel == drop_rout_channel);

  c_event_late_sout :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) late_sout);

  c_event_late_rout :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n) late_rout);

  c_event_epc :
  cover property (@(posedge clk iff detector_event) disable iff (!rst_n) dtd_epc);

  c_event_diverge :
  cover property (@(posedge clk iff detector_event) disable iff (!rst_n) dtd_diverge);

  c_event_tone_answer :
  cover property (@(posedge clk iff detector_event) disable iff (!rst_n) tone_answer);

  c_event_tone_reversal :
  cover property (@(posedge clk iff detector_event) disable iff (!rst_n) tone_reversal);

  // Pass modes
  c_mode_adapt :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n) rec_taken && rec_mode == `MH_MODE_ADAPT);

  c_mode_clear :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n) rec_taken && rec_mode == `MH_MODE_CLEAR);

  c_mode_hold :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n) rec_taken && rec_mode == `MH_MODE_HOLD);

  c_mode_hold_zero :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n)
      rec_taken && rec_mode == `MH_MODE_HOLD_ZERO);

  c_mode_disabled :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n) rec_taken && rec_disable);

  c_mode_missing :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n) rec_taken && rec_missing);

  // Detector states
  c_detector_double_talk_start :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n) talk_rise != 32'd0);

  c_detector_double_talk_end :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n) talk_fall != 32'd0);

  c_detector_boost_start :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n) (dtd_boost & ~boost_prev_reg) != 32'd0);

  c_detector_boost_end :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n) (~dtd_boost & boost_prev_reg) != 32'd0);

  c_detector_fine_start :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n) (dtd_fine & ~fine_prev_reg) != 32'd0);

  c_detector_fine_end :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n) (~dtd_fine & fine_prev_reg) != 32'd0);

  c_detector_fine_with_boost :
  cover property (@(posedge clk iff fine_boost_event) disable iff (!rst_n) (dtd_fine & dtd_boost) != 32'd0);

  c_detector_diverge_clear :
  cover property (@(posedge clk iff detector_event) disable iff (!rst_n) dtd_clear_valid);

  // Tone states
  c_tone_disable_start :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n)
      (tone_disable & ~tone_disable_prev_reg) != 32'd0);

  c_tone_disable_end :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n)
      (~tone_disable & tone_disable_prev_reg) != 32'd0);

  c_tone_nlp_off_start :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n)
      (tone_nlp_off & ~nlp_off_prev_reg) != 32'd0);

  c_tone_nlp_off_end :
  cover property (@(posedge clk iff flag_event) disable iff (!rst_n)
      (~tone_nlp_off & nlp_off_prev_reg) != 32'd0);

  c_tone_state_answer :
  cover property (@(posedge clk iff tone_stat_valid) disable iff (!rst_n)
      tone_stat_valid && tone_stat_tone[`MH_TONE_STATE_ANSWER]);

  c_tone_state_reversal :
  cover property (@(posedge clk iff tone_stat_valid) disable iff (!rst_n)
      tone_stat_valid && tone_stat_tone[`MH_TONE_STATE_REVERSAL]);

  // Processor states
  c_processor_gate_close :
  cover property (@(posedge clk iff nlp_stat_valid) disable iff (!rst_n)
      nlp_stat_valid && nlp_seen_reg[nlp_stat_channel] && !nlp_gate_reg[nlp_stat_channel]
      && nlp_stat_state[`MH_NLP_STATE_GATE]);

  c_processor_gate_open :
  cover property (@(posedge clk iff nlp_stat_valid) disable iff (!rst_n)
      nlp_stat_valid && nlp_gate_reg[nlp_stat_channel] && !nlp_stat_state[`MH_NLP_STATE_GATE]);

  c_processor_fit_gained :
  cover property (@(posedge clk iff nlp_stat_valid) disable iff (!rst_n)
      nlp_stat_valid && nlp_seen_reg[nlp_stat_channel] && !nlp_fit_reg[nlp_stat_channel]
      && nlp_stat_state[`MH_NLP_STATE_FIT]);

  c_processor_fit_lost :
  cover property (@(posedge clk iff nlp_stat_valid) disable iff (!rst_n)
      nlp_stat_valid && nlp_fit_reg[nlp_stat_channel] && !nlp_stat_state[`MH_NLP_STATE_FIT]);

  c_processor_comfort_noise :
  cover property (@(posedge clk iff nlp_stat_valid) disable iff (!rst_n)
      nlp_stat_valid && nlp_stat_state == 2'b11);

  // Input and output buffers
  c_buffer_rin_full :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n)
      frame_accept && (rin_written_reg & EntryMask) == EntryMask);

  c_buffer_sin_full :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n)
      frame_accept && (sin_written_reg & EntryMask) == EntryMask);

  c_buffer_rin_empty :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n)
      frame_accept && accepted_reg && rin_written_reg == 64'd0);

  c_buffer_sin_empty :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n)
      frame_accept && accepted_reg && sin_written_reg == 64'd0);

  c_buffer_output_full :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n)
      frame_accept && (sout_written_reg & EntryMask) == EntryMask);

  c_buffer_output_empty :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n)
      frame_accept && accepted_reg && sout_written_reg == 64'd0);

  c_buffer_sout_register_held :
  cover property (@(posedge clk iff sout_held_event) disable iff (!rst_n) m_sout_tvalid && !m_sout_tready);

  c_buffer_rout_register_held :
  cover property (@(posedge clk iff rout_held_event) disable iff (!rst_n) m_rout_tvalid && !m_rout_tready);

  // Mark the first edge with rst_n high
  // The power-on values of the previous-edge registers are random, so a reset counts
  // only once the block has run.
  logic ran_reg;

  initial ran_reg = 1'b0;

  always @(posedge clk) if (rst_n) ran_reg <= 1'b1;

  // Reset in each phase of the frame
  c_reset_in_t0 :
  cover property (@(posedge clk iff reset_event) ran_reg && !rst_n && rst_prev_reg && strobe_prev_reg);

  c_reset_engine_busy :
  cover property (@(posedge clk iff reset_event) ran_reg && !rst_n && rst_prev_reg && engine_busy_prev_reg);

  c_reset_record_in_tail :
  cover property (@(posedge clk iff reset_event) ran_reg && !rst_n && rst_prev_reg && nlp_busy_prev_reg);

  c_reset_during_slots :
  cover property (@(posedge clk iff reset_event) ran_reg && !rst_n && rst_prev_reg &&
      accepted_prev_reg && since_accept_prev_reg <= LastSlot);

  c_reset_after_slots :
  cover property (@(posedge clk iff reset_event) ran_reg && !rst_n && rst_prev_reg &&
      accepted_prev_reg && !engine_busy_prev_reg && since_accept_prev_reg > LastSlot);

  c_reset_output_stalled :
  cover property (@(posedge clk iff reset_event) ran_reg && !rst_n && rst_prev_reg && sout_held_prev_reg);

  // Access in the first cycle after reset
  c_reset_then_rin :
  cover property (@(posedge clk iff reset_event) rst_n && !rst_prev_reg && s_rin_tvalid);

  c_reset_then_sin :
  cover property (@(posedge clk iff reset_event) rst_n && !rst_prev_reg && s_sin_tvalid);

  c_reset_then_apb :
  cover property (@(posedge clk iff reset_event) rst_n && !rst_prev_reg && s_apb_psel && s_apb_penable);

  // Requests that meet
  c_meet_config_write_in_t0 :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n) config_write && frame_accept);

  c_meet_w1c_against_frame :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n)
      status_write && s_apb_pwdata[`MH_IRQ_FRAME] && frame_accept);

  c_meet_read_in_t0 :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n)
      apb_read && s_apb_paddr == `MH_REG_FRAME_COUNT && frame_accept);

  c_meet_read_after_t0 :
  cover property (@(posedge clk iff accept_prev_reg) disable iff (!rst_n)
      accept_prev_reg && apb_read && s_apb_paddr == `MH_REG_FRAME_COUNT);

  c_meet_rin_beat_in_t0 :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n) rin_beat && frame_accept);

  c_meet_sin_beat_in_t0 :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n) sin_beat && frame_accept);

  c_meet_recip_refit_waits :
  cover property (@(posedge clk iff recip_wait_event) disable iff (!rst_n) lp_recip_req && !lp_recip_ready);

  c_meet_refit_against_record :
  cover property (@(posedge clk iff rec_taken) disable iff (!rst_n)
      refit_busy && rec_taken && rec_channel == refit_channel);

  c_meet_restart_against_new_fit :
  cover property (@(posedge clk iff restart_event) disable iff (!rst_n)
      (chan_restart & fit_waiting_reg) != 32'd0);

  c_meet_clear_write_in_t0 :
  cover property (@(posedge clk iff frame_accept) disable iff (!rst_n)
      clear_write && frame_accept && (s_apb_pwdata & clear_written_reg) != 32'd0);

  c_meet_clear_and_restart :
  cover property (@(posedge clk iff restart_event) disable iff (!rst_n) (chan_clear & chan_restart) != 32'd0);

  c_meet_protocol_three :
  cover property (@(posedge clk iff port_event) disable iff (!rst_n)
      illegal_rin && illegal_sin && unexpected_valid);

  c_meet_restart_at_close :
  cover property (@(posedge clk iff refit_start_event) disable iff (!rst_n)
      refit_busy && !refit_busy_prev_reg && restarted_reg[refit_channel]);

  c_meet_clear_and_diverge :
  cover property (@(posedge clk iff job_pending_reg) disable iff (!rst_n)
      clear_answer && clear_pending_reg[job_channel_reg] && diverge_pending_reg[job_channel_reg]);

endmodule

bind mh_lec mh_cover_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .SLOT_FIRST  (SLOT_FIRST),
    .SLOT_PITCH  (SLOT_PITCH)
) u_cover_sva (
    .clk(clk),
    .rst_n(rst_n),
    .frame_strobe(frame_strobe),
    .s_rin_tvalid(s_rin_tvalid),
    .s_rin_tready(s_rin_tready),
    .s_rin_tuser(s_rin_tuser),
    .s_sin_tvalid(s_sin_tvalid),
    .s_sin_tready(s_sin_tready),
    .s_sin_tdata(s_sin_tdata),
    .s_sin_tuser(s_sin_tuser),
    .m_sout_tvalid(m_sout_tvalid),
    .m_sout_tready(m_sout_tready),
    .m_rout_tvalid(m_rout_tvalid),
    .m_rout_tready(m_rout_tready),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .cfg_wideband(cfg_wideband),
    .chan_restart(chan_restart),
    .chan_clear(chan_clear),
    .job_valid(job_valid),
    .job_channel(job_channel),
    .step_mode(step_mode),
    .step_disable(step_disable),
    .rec_taken(rec_taken),
    .rec_channel(rec_channel),
    .rec_subframe(rec_subframe),
    .rec_mode(rec_mode),
    .rec_missing(rec_missing),
    .rec_disable(rec_disable),
    .frame_accept(frame_accept),
    .frame_reject(frame_reject),
    .engine_busy(engine_busy),
    .underrun_valid(underrun_valid),
    .underrun_map(underrun_map),
    .unexpected_valid(unexpected_valid),
    .overrun_rin_valid(overrun_rin_valid),
    .overrun_rin_channel(overrun_rin_channel),
    .overrun_sin_valid(overrun_sin_valid),
    .overrun_sin_channel(overrun_sin_channel),
    .illegal_rin(illegal_rin),
    .illegal_sin(illegal_sin),
    .drop_sout_valid(drop_sout_valid),
    .drop_sout_channel(drop_sout_channel),
    .drop_rout_valid(drop_rout_valid),
    .drop_rout_channel(drop_rout_channel),
    .late_sout(late_sout),
    .late_rout(late_rout),
    .dtd_freeze(dtd_freeze),
    .dtd_boost(dtd_boost),
    .dtd_fine(dtd_fine),
    .dtd_clear_valid(dtd_clear_valid),
    .dtd_clear_channel(dtd_clear_channel),
    .dtd_epc(dtd_epc),
    .dtd_diverge(dtd_diverge),
    .norm_far_valid(norm_far_valid),
    .norm_far_active(norm_far_active),
    .tone_disable(tone_disable),
    .tone_nlp_off(tone_nlp_off),
    .tone_answer(tone_answer),
    .tone_reversal(tone_reversal),
    .tone_stat_valid(tone_stat_valid),
    .tone_stat_tone(tone_stat_tone),
    .nlp_busy(nlp_busy),
    .sout_wr_valid(sout_wr_valid),
    .sout_wr_channel(sout_wr_channel),
    .sout_wr_subframe(sout_wr_subframe),
    .nlp_stat_valid(nlp_stat_valid),
    .nlp_stat_channel(nlp_stat_channel),
    .nlp_stat_state(nlp_stat_state),
    .lp_recip_req(lp_recip_req),
    .lp_recip_ready(lp_recip_ready),
    .refit_busy(u_nlp.u_refit.busy),
    .refit_channel(u_nlp.u_refit.start_channel),
    .refit_done(u_nlp.u_refit.done),
    .refit_done_channel(u_nlp.u_refit.done_channel),
    .refit_done_ok(u_nlp.u_refit.done_ok)
);
