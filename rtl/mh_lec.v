// Mahina-LEC line echo canceller top level

`include "mh_defs.vh"

module mh_lec #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer MAX_TAPS = 1024,
    parameter integer SLOT_FIRST = 64,
    parameter integer SLOT_PITCH = 720
) (
    input wire clk,
    input wire rst_n,
    input wire frame_strobe,

    input  wire                    s_rin_tvalid,
    output wire                    s_rin_tready,
    input  wire [`MH_SAMPLE_W-1:0] s_rin_tdata,
    input  wire [ `MH_TUSER_W-1:0] s_rin_tuser,

    input  wire                    s_sin_tvalid,
    output wire                    s_sin_tready,
    input  wire [`MH_SAMPLE_W-1:0] s_sin_tdata,
    input  wire [ `MH_TUSER_W-1:0] s_sin_tuser,

    output wire                    m_sout_tvalid,
    input  wire                    m_sout_tready,
    output wire [`MH_SAMPLE_W-1:0] m_sout_tdata,
    output wire [ `MH_TUSER_W-1:0] m_sout_tuser,

    output wire                    m_rout_tvalid,
    input  wire                    m_rout_tready,
    output wire [`MH_SAMPLE_W-1:0] m_rout_tdata,
    output wire [ `MH_TUSER_W-1:0] m_rout_tuser,

    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`MH_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`MH_APB_DATA_W-1:0] s_apb_pwdata,
    output wire [`MH_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    output wire irq
);

  // Parameter limits
  localparam integer LastSlot = SLOT_FIRST + (2 * NUM_CHANNELS - 1) * SLOT_PITCH;
  localparam integer SlotLimit = 65536;
  localparam integer TapsRounded = 1 << $clog2(MAX_TAPS);

  // Reject an illegal parameter set
  //
  // Verilog-2005 has no elaboration error, so each broken rule instantiates a
  // module that is defined nowhere and is named after the rule. Every simulator,
  // linter and synthesis tool then stops and names that module.
  generate
    if (NUM_CHANNELS < 2 || NUM_CHANNELS > `MH_MAX_CHANNELS) begin : g_illegal_num_channels
      mh_lec_illegal_num_channels u_illegal ();
    end

    if (MAX_TAPS < 8 || MAX_TAPS > 1024 || MAX_TAPS != TapsRounded) begin : g_illegal_max_taps
      mh_lec_illegal_max_taps u_illegal ();
    end

    if (SLOT_FIRST < 4 || SLOT_FIRST >= SlotLimit) begin : g_illegal_slot_first
      mh_lec_illegal_slot_first u_illegal ();
    end

    if (SLOT_PITCH < 2 || SLOT_PITCH >= SlotLimit) begin : g_illegal_slot_pitch
      mh_lec_illegal_slot_pitch u_illegal ();
    end

    if (LastSlot >= SlotLimit) begin : g_illegal_slot_table
      mh_lec_illegal_slot_table u_illegal ();
    end
  endgenerate

  // Active configuration
  wire [  `MH_MAX_CHANNELS-1:0] cfg_enable;
  wire [  `MH_MAX_CHANNELS-1:0] cfg_wideband;
  wire [  `MH_MAX_CHANNELS-1:0] cfg_freeze;
  wire [  `MH_MAX_CHANNELS-1:0] cfg_bypass;
  wire [          `MH_MU_W-1:0] cfg_mu;
  wire [          `MH_KA_W-1:0] cfg_ka;
  wire [    `MH_APB_DATA_W-1:0] cfg_delta;
  wire [    `MH_APB_DATA_W-1:0] cfg_eps;
  wire [    `MH_APB_DATA_W-1:0] cfg_far_floor;
  wire [  `MH_MAX_CHANNELS-1:0] cfg_nlp_enable;
  wire [  `MH_MAX_CHANNELS-1:0] cfg_tone_enable;
  wire [    `MH_APB_DATA_W-1:0] cfg_dtd_geigel;
  wire [    `MH_APB_DATA_W-1:0] cfg_dtd_ncc;
  wire [    `MH_APB_DATA_W-1:0] cfg_epc_detect;
  wire [    `MH_APB_DATA_W-1:0] cfg_epc_boost;
  wire [    `MH_APB_DATA_W-1:0] cfg_diverge;
  wire [    `MH_APB_DATA_W-1:0] cfg_fine_step;
  wire [    `MH_APB_DATA_W-1:0] cfg_fine_rise;
  wire [    `MH_APB_DATA_W-1:0] cfg_nlp_gate;
  wire [    `MH_APB_DATA_W-1:0] cfg_nlp_ramp;
  wire [    `MH_APB_DATA_W-1:0] cfg_nlp_background;
  wire [    `MH_APB_DATA_W-1:0] cfg_nlp_cng;
  wire [    `MH_APB_DATA_W-1:0] cfg_tone_coef;
  wire [    `MH_APB_DATA_W-1:0] cfg_tone_block;
  wire [    `MH_APB_DATA_W-1:0] cfg_tone_level;
  wire [    `MH_APB_DATA_W-1:0] cfg_tone_timing;
  wire [    `MH_APB_DATA_W-1:0] cfg_tone_rot_nb;
  wire [    `MH_APB_DATA_W-1:0] cfg_tone_rot_wb;
  wire [    `MH_APB_DATA_W-1:0] cfg_tone_release;
  wire [    `MH_APB_DATA_W-1:0] cfg_tone_sine;
  wire [  `MH_MAX_CHANNELS-1:0] chan_restart;
  wire [  `MH_MAX_CHANNELS-1:0] chan_clear;

  // Job bus
  wire                          job_valid;
  wire [          `MH_CH_W-1:0] job_channel;
  wire                          job_subframe;
  wire                          job_wideband;
  wire [      `MH_SAMPLE_W-1:0] job_rin;
  wire [      `MH_SAMPLE_W-1:0] job_sin;
  wire                          job_missing;

  // Step scalars
  wire [      `MH_STEP_A_W-1:0] step_a;
  wire [      `MH_STEP_B_W-1:0] step_b;
  wire [       `MH_SHIFT_W-1:0] step_shift;
  wire [        `MH_MODE_W-1:0] step_mode;
  wire                          step_disable;
  wire                          step_done;
  wire [          `MH_CH_W-1:0] step_done_channel;

  // Memory bus
  wire [      `MH_SAMPLE_W-1:0] mem_oldest;
  wire                          mem_rd_valid;
  wire                          mem_rd_last;
  wire [        `MH_COEF_W-1:0] mem_coef0;
  wire [        `MH_COEF_W-1:0] mem_coef1;
  wire [      `MH_SAMPLE_W-1:0] mem_hist0;
  wire [      `MH_SAMPLE_W-1:0] mem_hist1;
  wire                          coef_wr_valid;
  wire [          `MH_CH_W-1:0] coef_wr_channel;
  wire [        `MH_PAIR_W-1:0] coef_wr_pair;
  wire [        `MH_COEF_W-1:0] coef_wr_data0;
  wire [        `MH_COEF_W-1:0] coef_wr_data1;

  // Record bus
  wire                          rec_valid;
  wire                          rec_ready;
  wire                          rec_taken;
  wire [          `MH_CH_W-1:0] rec_channel;
  wire                          rec_subframe;
  wire                          rec_wideband;
  wire [      `MH_SAMPLE_W-1:0] rec_rin;
  wire [      `MH_SAMPLE_W-1:0] rec_sin;
  wire [      `MH_SAMPLE_W-1:0] rec_oldest;
  wire [      `MH_SAMPLE_W-1:0] rec_y;
  wire [      `MH_SAMPLE_W-1:0] rec_e;
  wire [      `MH_SAMPLE_W-1:0] rec_sout;
  wire [          `MH_L1_W-1:0] rec_l1;
  wire [    `MH_WEIGHTED_W-1:0] rec_weighted;
  wire [      `MH_SAMPLE_W-1:0] rec_max_abs;
  wire                          rec_missing;
  wire [        `MH_MODE_W-1:0] rec_mode;
  wire                          rec_disable;

  // Frame events
  wire                          frame_accept;
  wire                          frame_reject;
  wire                          frame_load_valid;
  wire [  `MH_FRAME_LOAD_W-1:0] frame_load;
  wire                          engine_busy;
  wire                          underrun_valid;
  wire [2*`MH_MAX_CHANNELS-1:0] underrun_map;
  wire                          unexpected_valid;
  wire                          overrun_rin_valid;
  wire [          `MH_CH_W-1:0] overrun_rin_channel;
  wire                          overrun_sin_valid;
  wire [          `MH_CH_W-1:0] overrun_sin_channel;
  wire                          illegal_rin;
  wire                          illegal_sin;
  wire                          drop_sout_valid;
  wire [          `MH_CH_W-1:0] drop_sout_channel;
  wire                          drop_rout_valid;
  wire [          `MH_CH_W-1:0] drop_rout_channel;
  wire                          late_sout;
  wire                          late_rout;

  // Statistics
  wire                          stat_valid;
  wire [          `MH_CH_W-1:0] stat_channel;
  wire [    `MH_APB_DATA_W-1:0] stat_power;
  wire [    `MH_APB_DATA_W-1:0] stat_l1;
  wire [       `MH_STATE_W-1:0] stat_state;

  // Double-talk detector
  wire                          dtd_idle;
  wire                          dtd_done;
  wire [  `MH_MAX_CHANNELS-1:0] dtd_freeze;
  wire [  `MH_MAX_CHANNELS-1:0] dtd_boost;
  wire [  `MH_MAX_CHANNELS-1:0] dtd_fine;
  wire                          dtd_clear_valid;
  wire [          `MH_CH_W-1:0] dtd_clear_channel;
  wire                          norm_far_valid;
  wire                          norm_far_active;

  wire                          dtd_epc;
  wire                          dtd_diverge;
  wire                          dtd_stat_valid;
  wire [          `MH_CH_W-1:0] dtd_stat_channel;
  wire [        `MH_ERLE_W-1:0] dtd_stat_erle;

  // Tone disabler
  wire                          tone_idle;
  wire                          tone_done;
  wire [  `MH_MAX_CHANNELS-1:0] tone_disable;
  wire [  `MH_MAX_CHANNELS-1:0] tone_nlp_off;
  wire                          tone_answer;
  wire                          tone_reversal;
  wire                          tone_stat_valid;
  wire [          `MH_CH_W-1:0] tone_stat_channel;
  wire [  `MH_TONE_STATE_W-1:0] tone_stat_tone;

  // Nonlinear processor
  wire                          nlp_idle;
  wire                          nlp_busy;
  wire                          sout_wr_valid;
  wire [          `MH_CH_W-1:0] sout_wr_channel;
  wire                          sout_wr_subframe;
  wire [      `MH_SAMPLE_W-1:0] sout_wr_data;
  wire                          nlp_stat_valid;
  wire [          `MH_CH_W-1:0] nlp_stat_channel;
  wire [   `MH_NLP_STATE_W-1:0] nlp_stat_state;

  // Low-priority reciprocal port of the comfort-noise refit
  wire                          lp_recip_req;
  wire [    `MH_RECIP_IN_W-1:0] lp_recip_in;
  wire                          lp_recip_ready;
  wire                          lp_recip_valid;
  wire [  `MH_RECIP_MANT_W-1:0] lp_recip_mant;
  wire [   `MH_RECIP_EXP_W-1:0] lp_recip_exp;

  mh_frame #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS),
      .SLOT_FIRST(SLOT_FIRST),
      .SLOT_PITCH(SLOT_PITCH)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .frame_strobe(frame_strobe),
      .s_rin_tvalid(s_rin_tvalid),
      .s_rin_tready(s_rin_tready),
      .s_rin_tdata(s_rin_tdata),
      .s_rin_tuser(s_rin_tuser),
      .s_sin_tvalid(s_sin_tvalid),
      .s_sin_tready(s_sin_tready),
      .s_sin_tdata(s_sin_tdata),
      .s_sin_tuser(s_sin_tuser),
      .m_sout_tvalid(m_sout_tvalid),
      .m_sout_tready(m_sout_tready),
      .m_sout_tdata(m_sout_tdata),
      .m_sout_tuser(m_sout_tuser),
      .m_rout_tvalid(m_rout_tvalid),
      .m_rout_tready(m_rout_tready),
      .m_rout_tdata(m_rout_tdata),
      .m_rout_tuser(m_rout_tuser),
      .cfg_enable(cfg_enable),
      .cfg_wideband(cfg_wideband),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .job_subframe(job_subframe),
      .job_wideband(job_wideband),
      .job_rin(job_rin),
      .job_sin(job_sin),
      .job_missing(job_missing),
      .step_done(step_done),
      .step_done_channel(step_done_channel),
      .rec_taken(rec_taken),
      .sout_wr_valid(sout_wr_valid),
      .sout_wr_channel(sout_wr_channel),
      .sout_wr_subframe(sout_wr_subframe),
      .sout_wr_data(sout_wr_data),
      .nlp_busy(nlp_busy),
      .frame_accept(frame_accept),
      .frame_reject(frame_reject),
      .frame_load_valid(frame_load_valid),
      .frame_load(frame_load),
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
      .late_rout(late_rout)
  );

  mh_mem #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .chan_restart(chan_restart),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .job_wideband(job_wideband),
      .job_rin(job_rin),
      .mem_oldest(mem_oldest),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_last(mem_rd_last),
      .mem_coef0(mem_coef0),
      .mem_coef1(mem_coef1),
      .mem_hist0(mem_hist0),
      .mem_hist1(mem_hist1),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_channel(coef_wr_channel),
      .coef_wr_pair(coef_wr_pair),
      .coef_wr_data0(coef_wr_data0),
      .coef_wr_data1(coef_wr_data1)
  );

  mh_filt #(
      .MAX_TAPS(MAX_TAPS)
  ) u_filt (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .job_subframe(job_subframe),
      .job_wideband(job_wideband),
      .job_rin(job_rin),
      .job_sin(job_sin),
      .job_missing(job_missing),
      .step_a(step_a),
      .step_b(step_b),
      .step_shift(step_shift),
      .step_mode(step_mode),
      .step_disable(step_disable),
      .mem_oldest(mem_oldest),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_last(mem_rd_last),
      .mem_coef0(mem_coef0),
      .mem_coef1(mem_coef1),
      .mem_hist0(mem_hist0),
      .mem_hist1(mem_hist1),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_channel(coef_wr_channel),
      .coef_wr_pair(coef_wr_pair),
      .coef_wr_data0(coef_wr_data0),
      .coef_wr_data1(coef_wr_data1),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_taken(rec_taken),
      .rec_channel(rec_channel),
      .rec_subframe(rec_subframe),
      .rec_wideband(rec_wideband),
      .rec_rin(rec_rin),
      .rec_sin(rec_sin),
      .rec_oldest(rec_oldest),
      .rec_y(rec_y),
      .rec_e(rec_e),
      .rec_sout(rec_sout),
      .rec_l1(rec_l1),
      .rec_weighted(rec_weighted),
      .rec_max_abs(rec_max_abs),
      .rec_missing(rec_missing),
      .rec_mode(rec_mode),
      .rec_disable(rec_disable)
  );

  mh_norm #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS)
  ) u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .chan_restart(chan_restart),
      .chan_clear(chan_clear),
      .cfg_freeze(cfg_freeze),
      .cfg_bypass(cfg_bypass),
      .cfg_mu(cfg_mu),
      .cfg_ka(cfg_ka),
      .cfg_delta(cfg_delta),
      .cfg_eps(cfg_eps),
      .cfg_far_floor(cfg_far_floor),
      .cfg_epc_boost(cfg_epc_boost),
      .cfg_fine_step(cfg_fine_step),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .step_a(step_a),
      .step_b(step_b),
      .step_shift(step_shift),
      .step_mode(step_mode),
      .step_disable(step_disable),
      .step_done(step_done),
      .step_done_channel(step_done_channel),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_channel(rec_channel),
      .rec_wideband(rec_wideband),
      .rec_rin(rec_rin),
      .rec_oldest(rec_oldest),
      .rec_e(rec_e),
      .rec_l1(rec_l1),
      .rec_weighted(rec_weighted),
      .rec_missing(rec_missing),
      .rec_mode(rec_mode),
      .rec_disable(rec_disable),
      .dtd_idle(dtd_idle),
      .tone_idle(tone_idle),
      .nlp_idle(nlp_idle),
      .dtd_done(dtd_done),
      .tone_done(tone_done),
      .dtd_freeze(dtd_freeze),
      .dtd_boost(dtd_boost),
      .dtd_fine(dtd_fine),
      .dtd_clear_valid(dtd_clear_valid),
      .dtd_clear_channel(dtd_clear_channel),
      .tone_disable(tone_disable),
      .norm_far_valid(norm_far_valid),
      .norm_far_active(norm_far_active),
      .lp_recip_req(lp_recip_req),
      .lp_recip_in(lp_recip_in),
      .lp_recip_ready(lp_recip_ready),
      .lp_recip_valid(lp_recip_valid),
      .lp_recip_mant(lp_recip_mant),
      .lp_recip_exp(lp_recip_exp),
      .stat_valid(stat_valid),
      .stat_channel(stat_channel),
      .stat_power(stat_power),
      .stat_l1(stat_l1),
      .stat_state(stat_state)
  );

  mh_dtd #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dtd (
      .clk(clk),
      .rst_n(rst_n),
      .chan_restart(chan_restart),
      .rec_taken(rec_taken),
      .rec_channel(rec_channel),
      .rec_rin(rec_rin),
      .rec_sin(rec_sin),
      .rec_y(rec_y),
      .rec_e(rec_e),
      .rec_max_abs(rec_max_abs),
      .rec_missing(rec_missing),
      .rec_mode(rec_mode),
      .norm_far_valid(norm_far_valid),
      .norm_far_active(norm_far_active),
      .cfg_dtd_geigel(cfg_dtd_geigel),
      .cfg_dtd_ncc(cfg_dtd_ncc),
      .cfg_epc_detect(cfg_epc_detect),
      .cfg_epc_boost(cfg_epc_boost),
      .cfg_diverge(cfg_diverge),
      .cfg_fine_step(cfg_fine_step),
      .cfg_fine_rise(cfg_fine_rise),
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
      .dtd_stat_erle(dtd_stat_erle)
  );

  mh_tone #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tone (
      .clk(clk),
      .rst_n(rst_n),
      .chan_restart(chan_restart),
      .rec_taken(rec_taken),
      .rec_channel(rec_channel),
      .rec_wideband(rec_wideband),
      .rec_rin(rec_rin),
      .rec_sin(rec_sin),
      .cfg_tone_enable(cfg_tone_enable),
      .cfg_tone_coef(cfg_tone_coef),
      .cfg_tone_block(cfg_tone_block),
      .cfg_tone_level(cfg_tone_level),
      .cfg_tone_timing(cfg_tone_timing),
      .cfg_tone_rot_nb(cfg_tone_rot_nb),
      .cfg_tone_rot_wb(cfg_tone_rot_wb),
      .cfg_tone_release(cfg_tone_release),
      .cfg_tone_sine(cfg_tone_sine),
      .tone_idle(tone_idle),
      .tone_done(tone_done),
      .tone_disable(tone_disable),
      .tone_nlp_off(tone_nlp_off),
      .tone_answer(tone_answer),
      .tone_reversal(tone_reversal),
      .tone_stat_valid(tone_stat_valid),
      .tone_stat_channel(tone_stat_channel),
      .tone_stat_tone(tone_stat_tone)
  );

  mh_nlp #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS)
  ) u_nlp (
      .clk(clk),
      .rst_n(rst_n),
      .chan_restart(chan_restart),
      .frame_accept(frame_accept),
      .rec_taken(rec_taken),
      .rec_channel(rec_channel),
      .rec_subframe(rec_subframe),
      .rec_wideband(rec_wideband),
      .rec_sin(rec_sin),
      .rec_e(rec_e),
      .rec_missing(rec_missing),
      .rec_disable(rec_disable),
      .nlp_idle(nlp_idle),
      .nlp_busy(nlp_busy),
      .norm_far_valid(norm_far_valid),
      .norm_far_active(norm_far_active),
      .dtd_stat_valid(dtd_stat_valid),
      .dtd_stat_channel(dtd_stat_channel),
      .dtd_stat_erle(dtd_stat_erle),
      .dtd_freeze(dtd_freeze),
      .tone_done(tone_done),
      .tone_nlp_off(tone_nlp_off),
      .cfg_nlp_enable(cfg_nlp_enable),
      .cfg_nlp_gate(cfg_nlp_gate),
      .cfg_nlp_ramp(cfg_nlp_ramp),
      .cfg_nlp_background(cfg_nlp_background),
      .cfg_nlp_cng(cfg_nlp_cng),
      .lp_recip_req(lp_recip_req),
      .lp_recip_in(lp_recip_in),
      .lp_recip_ready(lp_recip_ready),
      .lp_recip_valid(lp_recip_valid),
      .lp_recip_mant(lp_recip_mant),
      .lp_recip_exp(lp_recip_exp),
      .sout_wr_valid(sout_wr_valid),
      .sout_wr_channel(sout_wr_channel),
      .sout_wr_subframe(sout_wr_subframe),
      .sout_wr_data(sout_wr_data),
      .nlp_stat_valid(nlp_stat_valid),
      .nlp_stat_channel(nlp_stat_channel),
      .nlp_stat_state(nlp_stat_state)
  );

  mh_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .frame_accept(frame_accept),
      .frame_reject(frame_reject),
      .frame_load_valid(frame_load_valid),
      .frame_load(frame_load),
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
      .stat_valid(stat_valid),
      .stat_channel(stat_channel),
      .stat_power(stat_power),
      .stat_l1(stat_l1),
      .stat_state(stat_state),
      .dtd_epc(dtd_epc),
      .dtd_diverge(dtd_diverge),
      .dtd_stat_valid(dtd_stat_valid),
      .dtd_stat_channel(dtd_stat_channel),
      .dtd_stat_erle(dtd_stat_erle),
      .tone_answer(tone_answer),
      .tone_reversal(tone_reversal),
      .tone_stat_valid(tone_stat_valid),
      .tone_stat_channel(tone_stat_channel),
      .tone_stat_tone(tone_stat_tone),
      .nlp_stat_valid(nlp_stat_valid),
      .nlp_stat_channel(nlp_stat_channel),
      .nlp_stat_state(nlp_stat_state),
      .cfg_enable(cfg_enable),
      .cfg_wideband(cfg_wideband),
      .cfg_freeze(cfg_freeze),
      .cfg_bypass(cfg_bypass),
      .cfg_mu(cfg_mu),
      .cfg_ka(cfg_ka),
      .cfg_delta(cfg_delta),
      .cfg_eps(cfg_eps),
      .cfg_far_floor(cfg_far_floor),
      .cfg_nlp_enable(cfg_nlp_enable),
      .cfg_tone_enable(cfg_tone_enable),
      .cfg_dtd_geigel(cfg_dtd_geigel),
      .cfg_dtd_ncc(cfg_dtd_ncc),
      .cfg_epc_detect(cfg_epc_detect),
      .cfg_epc_boost(cfg_epc_boost),
      .cfg_diverge(cfg_diverge),
      .cfg_fine_step(cfg_fine_step),
      .cfg_fine_rise(cfg_fine_rise),
      .cfg_nlp_gate(cfg_nlp_gate),
      .cfg_nlp_ramp(cfg_nlp_ramp),
      .cfg_nlp_background(cfg_nlp_background),
      .cfg_nlp_cng(cfg_nlp_cng),
      .cfg_tone_coef(cfg_tone_coef),
      .cfg_tone_block(cfg_tone_block),
      .cfg_tone_level(cfg_tone_level),
      .cfg_tone_timing(cfg_tone_timing),
      .cfg_tone_rot_nb(cfg_tone_rot_nb),
      .cfg_tone_rot_wb(cfg_tone_rot_wb),
      .cfg_tone_release(cfg_tone_release),
      .cfg_tone_sine(cfg_tone_sine),
      .chan_restart(chan_restart),
      .chan_clear(chan_clear)
  );

endmodule
