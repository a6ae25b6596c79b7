// Mahina-LEC register file

`include "mh_defs.vh"

module mh_regs #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer MAX_TAPS = 1024
) (
    input wire clk,
    input wire rst_n,

    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // Bits [1:0] of the byte address are ignored.
    input  wire [`MH_APB_ADDR_W-1:0] s_apb_paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`MH_APB_DATA_W-1:0] s_apb_pwdata,
    output wire [`MH_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    output wire irq,

    input wire                          frame_accept,
    input wire                          frame_reject,
    input wire                          frame_load_valid,
    input wire [  `MH_FRAME_LOAD_W-1:0] frame_load,
    input wire                          engine_busy,
    input wire                          underrun_valid,
    input wire [2*`MH_MAX_CHANNELS-1:0] underrun_map,
    input wire                          unexpected_valid,
    input wire                          overrun_rin_valid,
    input wire [          `MH_CH_W-1:0] overrun_rin_channel,
    input wire                          overrun_sin_valid,
    input wire [          `MH_CH_W-1:0] overrun_sin_channel,
    input wire                          illegal_rin,
    input wire                          illegal_sin,
    input wire                          drop_sout_valid,
    input wire [          `MH_CH_W-1:0] drop_sout_channel,
    input wire                          drop_rout_valid,
    input wire [          `MH_CH_W-1:0] drop_rout_channel,
    input wire                          late_sout,
    input wire                          late_rout,

    input wire                   stat_valid,
    input wire [   `MH_CH_W-1:0] stat_channel,
    input wire [           31:0] stat_power,
    input wire [           31:0] stat_l1,
    input wire [`MH_STATE_W-1:0] stat_state,

    input wire                  dtd_epc,
    input wire                  dtd_diverge,
    input wire                  dtd_stat_valid,
    input wire [  `MH_CH_W-1:0] dtd_stat_channel,
    input wire [`MH_ERLE_W-1:0] dtd_stat_erle,

    input wire                        tone_answer,
    input wire                        tone_reversal,
    input wire                        tone_stat_valid,
    input wire [        `MH_CH_W-1:0] tone_stat_channel,
    input wire [`MH_TONE_STATE_W-1:0] tone_stat_tone,

    input wire                       nlp_stat_valid,
    input wire [       `MH_CH_W-1:0] nlp_stat_channel,
    input wire [`MH_NLP_STATE_W-1:0] nlp_stat_state,

    output wire [31:0] cfg_enable,
    output wire [31:0] cfg_wideband,
    output wire [31:0] cfg_freeze,
    output wire [31:0] cfg_bypass,
    output wire [`MH_MU_W-1:0] cfg_mu,
    output wire [`MH_KA_W-1:0] cfg_ka,
    output wire [31:0] cfg_delta,
    output wire [31:0] cfg_eps,
    output wire [31:0] cfg_far_floor,
    output wire [31:0] cfg_nlp_enable,
    output wire [31:0] cfg_tone_enable,
    output wire [31:0] cfg_dtd_geigel,
    output wire [31:0] cfg_dtd_ncc,
    output wire [31:0] cfg_epc_detect,
    output wire [31:0] cfg_epc_boost,
    output wire [31:0] cfg_diverge,
    output wire [31:0] cfg_fine_step,
    output wire [31:0] cfg_fine_rise,
    output wire [31:0] cfg_nlp_gate,
    output wire [31:0] cfg_nlp_ramp,
    output wire [31:0] cfg_nlp_background,
    output wire [31:0] cfg_nlp_cng,
    output wire [31:0] cfg_tone_coef,
    output wire [31:0] cfg_tone_block,
    output wire [31:0] cfg_tone_level,
    output wire [31:0] cfg_tone_timing,
    output wire [31:0] cfg_tone_rot_nb,
    output wire [31:0] cfg_tone_rot_wb,
    output wire [31:0] cfg_tone_release,
    output wire [31:0] cfg_tone_sine,
    output wire [31:0] chan_restart,
    output wire [31:0] chan_clear
);

  localparam integer MapW = `MH_MAX_CHANNELS;
  localparam integer DataW = `MH_APB_DATA_W;
  localparam integer WordW = `MH_APB_ADDR_W - 2;
  localparam integer OffsetW = 3;
  localparam integer StatW = 32;
  localparam integer StateW = `MH_CH_STATE_W;
  localparam integer ErleW = `MH_ERLE_W;
  localparam integer ToneW = `MH_TONE_STATE_W;
  localparam integer CountW = `MH_COUNT_W;
  localparam integer GlobalW = 32;
  localparam integer EventW = $clog2(2 * MapW + 1);
  localparam integer MuW = `MH_MU_W;
  localparam integer KaW = `MH_KA_W;
  localparam integer LoadW = `MH_FRAME_LOAD_W;
  localparam integer ChannelsLsb = `MH_CONFIG_CHANNELS_LSB;
  localparam integer ChannelsW = `MH_CONFIG_CHANNELS_W;
  localparam integer TapsLog2Lsb = `MH_CONFIG_TAPS_LOG2_LSB;
  localparam integer TapsLog2W = `MH_CONFIG_TAPS_LOG2_W;
  localparam integer BlockW = 2;
  localparam [`MH_APB_ADDR_W-1:0] ChannelBase = `MH_REG_CH_BASE;
  localparam [BlockW-1:0] ChannelBlock = ChannelBase[`MH_APB_ADDR_W-1-:BlockW];

  localparam [MapW-1:0] ChannelMask = {MapW{1'b1}} >> (MapW - NUM_CHANNELS);
  localparam [2*MapW-1:0] SampleMask = {(2 * MapW) {1'b1}} >> (2 * (MapW - NUM_CHANNELS));
  localparam integer TapsLog2 = $clog2(MAX_TAPS);
  localparam [`MH_CH_W:0] ChannelLimit = NUM_CHANNELS[`MH_CH_W:0];
  localparam [MapW-1:0] ChannelOne = {{(MapW - 1) {1'b0}}, 1'b1};

  // Reset values
  localparam [MuW-1:0] MuReset = 16'h4000;
  localparam [KaW-1:0] KaReset = 16'h8000;
  localparam [31:0] DeltaReset = 32'h0001_0000;
  localparam [31:0] EpsReset = 32'h0000_2000;
  localparam [31:0] FarFloorReset = 32'h0000_2000;

  // APB decode
  reg [WordW-1:0] addr_reg;
  wire [`MH_APB_ADDR_W-1:0] addr_byte;
  wire channel_block;
  wire [`MH_CH_W-1:0] addr_channel;
  wire [`MH_APB_ADDR_W-1:0] addr_offset;
  wire access;
  wire write_done;
  reg shadow_select;
  reg read_mapped;
  reg [DataW-1:0] read_data;

  // Shadow and active configuration
  reg [MapW-1:0] enable_shadow_reg;
  reg [MapW-1:0] wideband_shadow_reg;
  reg [MapW-1:0] freeze_shadow_reg;
  reg [MapW-1:0] bypass_shadow_reg;
  reg [MapW-1:0] nlp_enable_shadow_reg;
  reg [MapW-1:0] tone_enable_shadow_reg;
  reg [MuW-1:0] mu_shadow_reg;
  reg [KaW-1:0] ka_shadow_reg;
  reg [31:0] delta_shadow_reg;
  reg [31:0] eps_shadow_reg;
  reg [31:0] far_floor_shadow_reg;
  reg [MapW-1:0] enable_active_reg;
  reg [MapW-1:0] wideband_active_reg;
  reg [MapW-1:0] freeze_active_reg;
  reg [MapW-1:0] bypass_active_reg;
  reg [MuW-1:0] mu_active_reg;
  reg [KaW-1:0] ka_active_reg;
  reg [31:0] delta_active_reg;
  reg [31:0] eps_active_reg;
  reg [31:0] far_floor_active_reg;
  reg [MapW-1:0] nlp_enable_active_reg;
  reg [MapW-1:0] tone_enable_active_reg;
  reg pending_reg;
  wire tail_hit;
  wire [DataW-1:0] tail_read_data;

  // Channel restart and clear
  reg [MapW-1:0] clear_request_reg;
  reg [MapW-1:0] clear_request_next;
  reg [MapW-1:0] restart_pulse_reg;
  reg [MapW-1:0] clear_pulse_reg;
  wire [MapW-1:0] clear_request_set;

  // Interrupts and global counters
  reg [`MH_IRQ_W-1:0] irq_status_reg;
  reg [`MH_IRQ_W-1:0] irq_enable_reg;
  reg [`MH_IRQ_W-1:0] irq_set;
  wire [`MH_IRQ_W-1:0] irq_clear;
  wire [`MH_IRQ_W-1:0] irq_status_next;
  wire [`MH_IRQ_W-1:0] irq_enable_next;
  reg irq_reg;
  reg [GlobalW-1:0] frame_count_reg;
  reg [GlobalW-1:0] strobe_err_count_reg;
  reg [GlobalW-1:0] protocol_count_reg;
  reg [GlobalW-1:0] late_sout_count_reg;
  reg [GlobalW-1:0] late_rout_count_reg;
  reg [GlobalW-1:0] epc_count_reg;
  reg [GlobalW-1:0] diverge_count_reg;
  reg [EventW-1:0] epc_frame_reg;
  reg [EventW-1:0] diverge_frame_reg;
  reg answer_frame_reg;
  reg reversal_frame_reg;
  reg [LoadW-1:0] frame_load_reg;
  wire [1:0] protocol_step;
  wire [2*MapW-1:0] underrun_samples;

  // Channel events
  wire [MapW-1:0] overrun_rin_hits;
  wire [MapW-1:0] overrun_sin_hits;
  wire [MapW-1:0] drop_sout_hits;
  wire [MapW-1:0] drop_rout_hits;

  // Per-channel registers
  wire [StateW-1:0] snap_state_all[0:MapW-1];
  wire [StatW-1:0] snap_power_all[0:MapW-1];
  wire [StatW-1:0] snap_l1_all[0:MapW-1];
  wire [ErleW-1:0] snap_erle_all[0:MapW-1];
  wire [ToneW-1:0] snap_tone_all[0:MapW-1];
  wire [CountW-1:0] underrun_count_all[0:MapW-1];
  wire [CountW-1:0] overrun_count_all[0:MapW-1];
  wire [CountW-1:0] drop_count_all[0:MapW-1];
  wire [MapW-1:0] underrun_flags;
  wire [MapW-1:0] overrun_flags;
  wire [MapW-1:0] drop_flags;
  wire underrun_flags_write;
  wire overrun_flags_write;
  wire drop_flags_write;

  // Capture the address in the setup phase
  //
  // The address register has no reset and also loads while rst_n is low, so
  // that an access phase in the first cycle after reset completes with the
  // address of its setup phase. Reads and writes take the address from this
  // register, which keeps paddr off the read path to prdata.
  always @(posedge clk) begin
    if (s_apb_psel && !s_apb_penable) begin
      addr_reg <= s_apb_paddr[`MH_APB_ADDR_W-1:2];
    end
  end

  assign addr_byte = {addr_reg, 2'b00};
  assign channel_block = addr_reg[WordW-1-:BlockW] == ChannelBlock;
  assign addr_channel = addr_reg[OffsetW+`MH_CH_W-1:OffsetW];
  assign addr_offset = {{(`MH_APB_ADDR_W - OffsetW - 2) {1'b0}}, addr_reg[OffsetW-1:0], 2'b00};

  // Complete every access phase outside reset
  assign access = s_apb_psel && s_apb_penable && rst_n;
  assign write_done = access && s_apb_pwrite;

  // Classify shadowed addresses
  always @(*) begin
    case (addr_byte)
      `MH_REG_CH_ENABLE, `MH_REG_CH_WIDEBAND, `MH_REG_CH_FREEZE, `MH_REG_CH_BYPASS,
      `MH_REG_CH_NLP_ENABLE, `MH_REG_CH_TONE_ENABLE, `MH_REG_CH_CLEAR, `MH_REG_MU,
      `MH_REG_ALPHA, `MH_REG_DELTA, `MH_REG_EPS, `MH_REG_FAR_FLOOR, `MH_REG_DTD_GEIGEL,
      `MH_REG_DTD_NCC, `MH_REG_EPC_DETECT, `MH_REG_EPC_BOOST, `MH_REG_DIVERGE,
      `MH_REG_FINE_STEP, `MH_REG_FINE_RISE,
      `MH_REG_NLP_GATE, `MH_REG_NLP_RAMP, `MH_REG_NLP_BACKGROUND, `MH_REG_NLP_CNG,
      `MH_REG_TONE_COEF, `MH_REG_TONE_BLOCK, `MH_REG_TONE_LEVEL, `MH_REG_TONE_TIMING,
      `MH_REG_TONE_ROT_NB, `MH_REG_TONE_ROT_WB, `MH_REG_TONE_RELEASE, `MH_REG_TONE_SINE:
      shadow_select = 1'b1;
      default: shadow_select = 1'b0;
    endcase
  end

  // Write shadow registers
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_shadow_reg <= {MapW{1'b0}};
      wideband_shadow_reg <= {MapW{1'b0}};
      freeze_shadow_reg <= {MapW{1'b0}};
      bypass_shadow_reg <= {MapW{1'b0}};
      nlp_enable_shadow_reg <= {MapW{1'b0}};
      tone_enable_shadow_reg <= {MapW{1'b0}};
      mu_shadow_reg <= MuReset;
      ka_shadow_reg <= KaReset;
      delta_shadow_reg <= DeltaReset;
      eps_shadow_reg <= EpsReset;
      far_floor_shadow_reg <= FarFloorReset;
    end else if (write_done) begin
      case (addr_byte)
        `MH_REG_CH_ENABLE: enable_shadow_reg <= s_apb_pwdata & ChannelMask;
        `MH_REG_CH_WIDEBAND: wideband_shadow_reg <= s_apb_pwdata & ChannelMask;
        `MH_REG_CH_FREEZE: freeze_shadow_reg <= s_apb_pwdata & ChannelMask;
        `MH_REG_CH_BYPASS: bypass_shadow_reg <= s_apb_pwdata & ChannelMask;
        `MH_REG_CH_NLP_ENABLE: nlp_enable_shadow_reg <= s_apb_pwdata & ChannelMask;
        `MH_REG_CH_TONE_ENABLE: tone_enable_shadow_reg <= s_apb_pwdata & ChannelMask;
        `MH_REG_MU: mu_shadow_reg <= s_apb_pwdata[MuW-1:0];
        `MH_REG_ALPHA: ka_shadow_reg <= s_apb_pwdata[KaW-1:0];
        `MH_REG_DELTA: delta_shadow_reg <= s_apb_pwdata;
        `MH_REG_EPS: eps_shadow_reg <= s_apb_pwdata;
        `MH_REG_FAR_FLOOR: far_floor_shadow_reg <= s_apb_pwdata;
        default: ;
      endcase
    end
  end

  // Detector, NLP and tone configuration
  mh_regs_tail u_tail (
      .clk(clk),
      .rst_n(rst_n),
      .frame_accept(frame_accept),
      .write_done(write_done),
      .addr(addr_byte),
      .write_data(s_apb_pwdata),
      .read_hit(tail_hit),
      .read_data(tail_read_data),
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
      .cfg_tone_sine(cfg_tone_sine)
  );

  // Copy shadows at the strobe
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_active_reg <= {MapW{1'b0}};
      wideband_active_reg <= {MapW{1'b0}};
      freeze_active_reg <= {MapW{1'b0}};
      bypass_active_reg <= {MapW{1'b0}};
      mu_active_reg <= MuReset;
      ka_active_reg <= KaReset;
      delta_active_reg <= DeltaReset;
      eps_active_reg <= EpsReset;
      far_floor_active_reg <= FarFloorReset;
      nlp_enable_active_reg <= {MapW{1'b0}};
      tone_enable_active_reg <= {MapW{1'b0}};
    end else if (frame_accept) begin
      enable_active_reg <= enable_shadow_reg;
      wideband_active_reg <= wideband_shadow_reg;
      freeze_active_reg <= freeze_shadow_reg;
      bypass_active_reg <= bypass_shadow_reg;
      mu_active_reg <= mu_shadow_reg;
      ka_active_reg <= ka_shadow_reg;
      delta_active_reg <= delta_shadow_reg;
      eps_active_reg <= eps_shadow_reg;
      far_floor_active_reg <= far_floor_shadow_reg;
      nlp_enable_active_reg <= nlp_enable_shadow_reg;
      tone_enable_active_reg <= tone_enable_shadow_reg;
    end
  end

  // Track pending shadow writes
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (write_done && shadow_select) begin
      pending_reg <= 1'b1;
    end else if (frame_accept) begin
      pending_reg <= 1'b0;
    end
  end

  // Collect clear requests
  //
  // A request written in T0 is not taken at that strobe, so it stays pending
  // for the next one even when the same bit is taken now.
  assign clear_request_set = (write_done && addr_byte == `MH_REG_CH_CLEAR) ?
      s_apb_pwdata & ChannelMask : {MapW{1'b0}};

  always @(*) begin
    clear_request_next = clear_request_reg;
    if (frame_accept) begin
      clear_request_next = {MapW{1'b0}};
    end
    clear_request_next = clear_request_next | clear_request_set;
  end

  // Pulse restarts and clears in T0+1
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_request_reg <= {MapW{1'b0}};
      restart_pulse_reg <= {MapW{1'b0}};
      clear_pulse_reg   <= {MapW{1'b0}};
    end else begin
      clear_request_reg <= clear_request_next;
      if (frame_accept) begin
        restart_pulse_reg <= enable_shadow_reg &
            (~enable_active_reg | (wideband_shadow_reg ^ wideband_active_reg));
        clear_pulse_reg <= clear_request_reg;
      end else begin
        restart_pulse_reg <= {MapW{1'b0}};
        clear_pulse_reg   <= {MapW{1'b0}};
      end
    end
  end

  // Gather interrupt sources
  assign underrun_samples = underrun_map & SampleMask;

  always @(*) begin
    irq_set = {`MH_IRQ_W{1'b0}};
    irq_set[`MH_IRQ_STROBE_ERR] = frame_reject;
    irq_set[`MH_IRQ_PROTOCOL] = illegal_rin | illegal_sin | unexpected_valid;
    irq_set[`MH_IRQ_UNDERRUN] = underrun_valid & (|underrun_samples);
    irq_set[`MH_IRQ_OVERRUN] = overrun_rin_valid | overrun_sin_valid;
    irq_set[`MH_IRQ_DROP] = drop_sout_valid | drop_rout_valid;
    irq_set[`MH_IRQ_LATE] = late_sout | late_rout;
    irq_set[`MH_IRQ_FRAME] = frame_accept;
    irq_set[`MH_IRQ_DIVERGE] = frame_accept && (diverge_frame_reg != {EventW{1'b0}});
    irq_set[`MH_IRQ_EPC] = frame_accept && (epc_frame_reg != {EventW{1'b0}});
    irq_set[`MH_IRQ_TONE_ANSWER] = frame_accept && answer_frame_reg;
    irq_set[`MH_IRQ_TONE_REVERSAL] = frame_accept && reversal_frame_reg;
  end

  assign irq_clear = (write_done && addr_byte == `MH_REG_IRQ_STATUS) ?
      s_apb_pwdata[`MH_IRQ_W-1:0] : {`MH_IRQ_W{1'b0}};

  assign irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;
  assign irq_enable_next = (write_done && addr_byte == `MH_REG_IRQ_ENABLE) ?
      s_apb_pwdata[`MH_IRQ_W-1:0] : irq_enable_reg;

  // Update interrupt status and enable
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`MH_IRQ_W{1'b0}};
      irq_enable_reg <= {`MH_IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg & rst_n;

  // Collect detector events until the next accepted strobe
  // An event in T0 itself joins the frame that this strobe starts.
  always @(posedge clk) begin
    if (!rst_n) begin
      epc_frame_reg <= {EventW{1'b0}};
      diverge_frame_reg <= {EventW{1'b0}};
      answer_frame_reg <= 1'b0;
      reversal_frame_reg <= 1'b0;
    end else begin
      epc_frame_reg <= (frame_accept ? {EventW{1'b0}} : epc_frame_reg) +
          {{(EventW - 1) {1'b0}}, dtd_epc};
      diverge_frame_reg <= (frame_accept ? {EventW{1'b0}} : diverge_frame_reg) +
          {{(EventW - 1) {1'b0}}, dtd_diverge};
      answer_frame_reg <= (answer_frame_reg && !frame_accept) || tone_answer;
      reversal_frame_reg <= (reversal_frame_reg && !frame_accept) || tone_reversal;
    end
  end

  // Count global events
  assign protocol_step = {1'b0, illegal_rin} + {1'b0, illegal_sin} + {1'b0, unexpected_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_count_reg <= {GlobalW{1'b0}};
      strobe_err_count_reg <= {GlobalW{1'b0}};
      protocol_count_reg <= {GlobalW{1'b0}};
      late_sout_count_reg <= {GlobalW{1'b0}};
      late_rout_count_reg <= {GlobalW{1'b0}};
      epc_count_reg <= {GlobalW{1'b0}};
      diverge_count_reg <= {GlobalW{1'b0}};
      frame_load_reg <= {LoadW{1'b0}};
    end else begin
      frame_count_reg <= frame_count_reg + {{(GlobalW - 1) {1'b0}}, frame_accept};
      strobe_err_count_reg <= strobe_err_count_reg + {{(GlobalW - 1) {1'b0}}, frame_reject};
      protocol_count_reg <= protocol_count_reg + {{(GlobalW - 2) {1'b0}}, protocol_step};
      late_sout_count_reg <= late_sout_count_reg + {{(GlobalW - 1) {1'b0}}, late_sout};
      late_rout_count_reg <= late_rout_count_reg + {{(GlobalW - 1) {1'b0}}, late_rout};
      if (frame_accept) begin
        epc_count_reg <= epc_count_reg + {{(GlobalW - EventW) {1'b0}}, epc_frame_reg};
        diverge_count_reg <= diverge_count_reg + {{(GlobalW - EventW) {1'b0}}, diverge_frame_reg};
      end
      if (frame_load_valid) begin
        frame_load_reg <= frame_load;
      end
    end
  end

  // Decode flag clears
  assign underrun_flags_write = write_done && addr_byte == `MH_REG_UNDERRUN_FLAGS;
  assign overrun_flags_write = write_done && addr_byte == `MH_REG_OVERRUN_FLAGS;
  assign drop_flags_write = write_done && addr_byte == `MH_REG_DROP_FLAGS;

  // Decode event channels
  assign overrun_rin_hits = overrun_rin_valid ? ChannelOne << overrun_rin_channel : {MapW{1'b0}};
  assign overrun_sin_hits = overrun_sin_valid ? ChannelOne << overrun_sin_channel : {MapW{1'b0}};
  assign drop_sout_hits = drop_sout_valid ? ChannelOne << drop_sout_channel : {MapW{1'b0}};
  assign drop_rout_hits = drop_rout_valid ? ChannelOne << drop_rout_channel : {MapW{1'b0}};

  // Instantiate channel registers
  genvar channel;
  generate
    for (channel = 0; channel < MapW; channel = channel + 1) begin : g_channel
      if (channel < NUM_CHANNELS) begin : g_used
        wire stat_write;
        wire erle_write;
        wire tone_write;
        wire nlp_write;
        wire [1:0] underrun_events;
        wire [1:0] overrun_events;
        wire [1:0] drop_events;

        assign stat_write = stat_valid && stat_channel == channel;
        assign erle_write = dtd_stat_valid && dtd_stat_channel == channel;
        assign tone_write = tone_stat_valid && tone_stat_channel == channel;
        assign nlp_write = nlp_stat_valid && nlp_stat_channel == channel;
        assign underrun_events = underrun_valid ? underrun_map[2*channel+:2] : 2'b00;
        assign overrun_events = {overrun_sin_hits[channel], overrun_rin_hits[channel]};
        assign drop_events = {drop_rout_hits[channel], drop_sout_hits[channel]};

        mh_regs_chan u_chan (
            .clk(clk),
            .rst_n(rst_n),
            .frame_accept(frame_accept),
            .stat_write(stat_write),
            .stat_state(stat_state),
            .stat_power(stat_power),
            .stat_l1(stat_l1),
            .erle_write(erle_write),
            .erle(dtd_stat_erle),
            .tone_write(tone_write),
            .tone_state(tone_stat_tone),
            .nlp_write(nlp_write),
            .nlp_state(nlp_stat_state),
            .underrun_events(underrun_events),
            .overrun_events(overrun_events),
            .drop_events(drop_events),
            .underrun_flag_clear(underrun_flags_write && s_apb_pwdata[channel]),
            .overrun_flag_clear(overrun_flags_write && s_apb_pwdata[channel]),
            .drop_flag_clear(drop_flags_write && s_apb_pwdata[channel]),
            .snap_state(snap_state_all[channel]),
            .snap_power(snap_power_all[channel]),
            .snap_l1(snap_l1_all[channel]),
            .snap_erle(snap_erle_all[channel]),
            .snap_tone(snap_tone_all[channel]),
            .underrun_count(underrun_count_all[channel]),
            .overrun_count(overrun_count_all[channel]),
            .drop_count(drop_count_all[channel]),
            .underrun_flag(underrun_flags[channel]),
            .overrun_flag(overrun_flags[channel]),
            .drop_flag(drop_flags[channel])
        );
      end else begin : g_unused
        assign snap_state_all[channel] = {StateW{1'b0}};
        assign snap_power_all[channel] = {StatW{1'b0}};
        assign snap_l1_all[channel] = {StatW{1'b0}};
        assign snap_erle_all[channel] = {ErleW{1'b0}};
        assign snap_tone_all[channel] = {ToneW{1'b0}};
        assign underrun_count_all[channel] = {CountW{1'b0}};
        assign overrun_count_all[channel] = {CountW{1'b0}};
        assign drop_count_all[channel] = {CountW{1'b0}};
        assign underrun_flags[channel] = 1'b0;
        assign overrun_flags[channel] = 1'b0;
        assign drop_flags[channel] = 1'b0;
      end
    end
  endgenerate

  // Select read data
  //
  // Every source is a register and the select comes from addr_reg, which keeps
  // the read path to one multiplexer between flops and prdata. The multiplexer
  // is held at zero outside the access phase, so it only switches on an access.
  always @(*) begin
    read_data   = {DataW{1'b0}};
    read_mapped = 1'b1;
    if (access) begin
      if (channel_block) begin
        read_mapped = {1'b0, addr_channel} < ChannelLimit;
        case (addr_offset)
          `MH_REG_CH_STATE: read_data = {{(DataW - StateW) {1'b0}}, snap_state_all[addr_channel]};
          `MH_REG_CH_POWER: read_data = snap_power_all[addr_channel];
          `MH_REG_CH_L1: read_data = snap_l1_all[addr_channel];
          `MH_REG_CH_ERLE: read_data = snap_erle_all[addr_channel];
          `MH_REG_CH_TONE: read_data = {{(DataW - ToneW) {1'b0}}, snap_tone_all[addr_channel]};
          `MH_REG_CH_UNDERRUN_COUNT:
          read_data = {{(DataW - CountW) {1'b0}}, underrun_count_all[addr_channel]};
          `MH_REG_CH_OVERRUN_COUNT:
          read_data = {{(DataW - CountW) {1'b0}}, overrun_count_all[addr_channel]};
          `MH_REG_CH_DROP_COUNT:
          read_data = {{(DataW - CountW) {1'b0}}, drop_count_all[addr_channel]};
          default: read_data = {DataW{1'b0}};
        endcase
      end else begin
        case (addr_byte)
          `MH_REG_ID: read_data = `MH_ID_VALUE;
          `MH_REG_CONFIG: begin
            read_data[ChannelsLsb+:ChannelsW] = NUM_CHANNELS[ChannelsW-1:0];
            read_data[TapsLog2Lsb+:TapsLog2W] = TapsLog2[TapsLog2W-1:0];
          end
          `MH_REG_STATUS: begin
            read_data[`MH_STATUS_PENDING] = pending_reg;
            read_data[`MH_STATUS_ENGINE_BUSY] = engine_busy;
          end
          `MH_REG_IRQ_STATUS: read_data = {{(DataW - `MH_IRQ_W) {1'b0}}, irq_status_reg};
          `MH_REG_IRQ_ENABLE: read_data = {{(DataW - `MH_IRQ_W) {1'b0}}, irq_enable_reg};
          `MH_REG_FRAME_COUNT: read_data = frame_count_reg;
          `MH_REG_FRAME_LOAD: read_data = {{(DataW - LoadW) {1'b0}}, frame_load_reg};
          `MH_REG_STROBE_ERR_COUNT: read_data = strobe_err_count_reg;
          `MH_REG_PROTOCOL_COUNT: read_data = protocol_count_reg;
          `MH_REG_LATE_SOUT_COUNT: read_data = late_sout_count_reg;
          `MH_REG_LATE_ROUT_COUNT: read_data = late_rout_count_reg;
          `MH_REG_EPC_COUNT: read_data = epc_count_reg;
          `MH_REG_DIVERGE_COUNT: read_data = diverge_count_reg;
          `MH_REG_UNDERRUN_FLAGS: read_data = underrun_flags;
          `MH_REG_OVERRUN_FLAGS: read_data = overrun_flags;
          `MH_REG_DROP_FLAGS: read_data = drop_flags;
          `MH_REG_CH_ENABLE: read_data = enable_shadow_reg;
          `MH_REG_CH_WIDEBAND: read_data = wideband_shadow_reg;
          `MH_REG_CH_FREEZE: read_data = freeze_shadow_reg;
          `MH_REG_CH_BYPASS: read_data = bypass_shadow_reg;
          `MH_REG_CH_NLP_ENABLE: read_data = nlp_enable_shadow_reg;
          `MH_REG_CH_TONE_ENABLE: read_data = tone_enable_shadow_reg;
          `MH_REG_CH_CLEAR: read_data = clear_request_reg;
          `MH_REG_MU: read_data = {{(DataW - MuW) {1'b0}}, mu_shadow_reg};
          `MH_REG_ALPHA: read_data = {{(DataW - KaW) {1'b0}}, ka_shadow_reg};
          `MH_REG_DELTA: read_data = delta_shadow_reg;
          `MH_REG_EPS: read_data = eps_shadow_reg;
          `MH_REG_FAR_FLOOR: read_data = far_floor_shadow_reg;
          default: begin
            read_data   = tail_read_data;
            read_mapped = tail_hit;
          end
        endcase
      end
    end
  end

  // Drive the APB response
  assign s_apb_pready = rst_n;
  assign s_apb_pslverr = access && !read_mapped;
  assign s_apb_prdata = (access && read_mapped) ? read_data : {DataW{1'b0}};

  // Drive the active configuration
  assign cfg_enable = enable_active_reg;
  assign cfg_wideband = wideband_active_reg;
  assign cfg_freeze = freeze_active_reg;
  assign cfg_bypass = bypass_active_reg;
  assign cfg_mu = mu_active_reg;
  assign cfg_ka = ka_active_reg;
  assign cfg_delta = delta_active_reg;
  assign cfg_eps = eps_active_reg;
  assign cfg_far_floor = far_floor_active_reg;
  assign cfg_nlp_enable = nlp_enable_active_reg;
  assign cfg_tone_enable = tone_enable_active_reg;
  assign chan_restart = restart_pulse_reg;
  assign chan_clear = clear_pulse_reg;

endmodule
