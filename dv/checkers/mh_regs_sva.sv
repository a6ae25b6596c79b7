// Register file checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_regs_sva #(
    parameter integer NUM_CHANNELS = 32
) (
    input logic clk,
    input logic rst_n,

    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        irq,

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

    input logic                        dtd_epc,
    input logic                        dtd_diverge,
    input logic                        dtd_stat_valid,
    input logic [        `MH_CH_W-1:0] dtd_stat_channel,
    input logic [      `MH_ERLE_W-1:0] dtd_stat_erle,
    input logic                        tone_answer,
    input logic                        tone_reversal,
    input logic                        tone_stat_valid,
    input logic [        `MH_CH_W-1:0] tone_stat_channel,
    input logic [`MH_TONE_STATE_W-1:0] tone_stat_tone,
    input logic                        nlp_stat_valid,
    input logic [        `MH_CH_W-1:0] nlp_stat_channel,
    input logic [ `MH_NLP_STATE_W-1:0] nlp_stat_state,

    input logic [31:0] cfg_enable,
    input logic [31:0] cfg_wideband,
    input logic [31:0] cfg_freeze,
    input logic [31:0] cfg_bypass,
    input logic [15:0] cfg_mu,
    input logic [15:0] cfg_ka,
    input logic [31:0] cfg_delta,
    input logic [31:0] cfg_eps,
    input logic [31:0] cfg_far_floor,
    input logic [31:0] cfg_nlp_enable,
    input logic [31:0] cfg_tone_enable,
    input logic [31:0] cfg_dtd_geigel,
    input logic [31:0] cfg_nlp_gate,
    input logic [31:0] cfg_nlp_ramp,
    input logic [31:0] cfg_tone_sine,
    input logic [31:0] chan_restart,
    input logic [31:0] chan_clear,

    input logic                 pending,
    input logic [`MH_IRQ_W-1:0] irq_status,
    input logic [`MH_IRQ_W-1:0] irq_enable,
    input logic [         31:0] underrun_flags,
    input logic [         31:0] overrun_flags,
    input logic [         31:0] drop_flags,
    input logic [         31:0] epc_count,
    input logic [         31:0] diverge_count
);

  localparam logic [31:0] ChannelMask = 32'hFFFF_FFFF >> (32 - NUM_CHANNELS);
  localparam logic [15:0] MuReset = 16'h4000;
  localparam logic [15:0] KaReset = 16'h8000;
  localparam logic [31:0] DeltaReset = 32'h0001_0000;
  localparam logic [31:0] EpsReset = 32'h0000_2000;
  localparam logic [31:0] FarFloorReset = 32'h0000_2000;

  logic [11:0] byte_addr;
  logic access_done;
  logic read_done;
  logic write_done;
  logic shadow_write;

  logic [31:0] ref_enable;
  logic [31:0] ref_wideband;
  logic [31:0] ref_freeze;
  logic [31:0] ref_bypass;
  logic [15:0] ref_mu;
  logic [15:0] ref_ka;
  logic [31:0] ref_delta;
  logic [31:0] ref_eps;
  logic [31:0] ref_far_floor;
  logic [31:0] ref_clear;
  logic [31:0] ref_nlp_enable;
  logic [31:0] ref_tone_enable;
  logic [31:0] ref_tail[64];
  logic [31:0] ref_dtd_geigel;
  logic [31:0] ref_nlp_gate;
  logic [31:0] ref_nlp_ramp;
  logic [31:0] ref_tone_sine;

  // Per-channel detector statistics, live and snapshot
  logic [`MH_ERLE_W-1:0] live_erle[32];
  logic [`MH_TONE_STATE_W-1:0] live_tone[32];
  logic [`MH_NLP_STATE_W-1:0] live_nlp[32];
  logic [`MH_ERLE_W-1:0] snap_erle[32];
  logic [`MH_TONE_STATE_W-1:0] snap_tone[32];
  logic [`MH_NLP_STATE_W-1:0] snap_nlp[32];
  logic [4:0] read_channel;
  logic [11:0] read_offset;

  // Detector events of the frame in progress, posted at the next accepted strobe
  int unsigned frame_epc;
  int unsigned frame_diverge;
  logic frame_answer;
  logic frame_reversal;

  logic [`MH_IRQ_W-1:0] irq_set;
  logic [`MH_IRQ_W-1:0] irq_clear;
  logic [`MH_IRQ_W-1:0] ref_irq_status;
  logic ref_pending;
  logic [31:0] underrun_set;
  logic [31:0] overrun_set;
  logic [31:0] drop_set;
  logic [31:0] underrun_clear;
  logic [31:0] overrun_clear;
  logic [31:0] drop_clear;

  logic readback_known;
  logic [31:0] readback_value;

  // Detector, NLP and tone registers with their masks and reset values
  function automatic logic [31:0] tail_mask(input logic [11:0] addr);
    case (addr)
      `MH_REG_DTD_GEIGEL: return `MH_MASK_DTD_GEIGEL;
      `MH_REG_DTD_NCC: return `MH_MASK_DTD_NCC;
      `MH_REG_EPC_DETECT: return `MH_MASK_EPC_DETECT;
      `MH_REG_EPC_BOOST: return `MH_MASK_EPC_BOOST;
      `MH_REG_DIVERGE: return `MH_MASK_DIVERGE;
      `MH_REG_FINE_STEP: return `MH_MASK_FINE_STEP;
      `MH_REG_FINE_RISE: return `MH_MASK_FINE_RISE;
      `MH_REG_NLP_GATE: return `MH_MASK_NLP_GATE;
      `MH_REG_NLP_RAMP: return `MH_MASK_NLP_RAMP;
      `MH_REG_NLP_BACKGROUND: return `MH_MASK_NLP_BACKGROUND;
      `MH_REG_NLP_CNG: return `MH_MASK_NLP_CNG;
      `MH_REG_TONE_COEF: return `MH_MASK_TONE_COEF;
      `MH_REG_TONE_BLOCK: return `MH_MASK_TONE_BLOCK;
      `MH_REG_TONE_LEVEL: return `MH_MASK_TONE_LEVEL;
      `MH_REG_TONE_TIMING: return `MH_MASK_TONE_TIMING;
      `MH_REG_TONE_ROT_NB: return `MH_MASK_TONE_ROT_NB;
      `MH_REG_TONE_ROT_WB: return `MH_MASK_TONE_ROT_WB;
      `MH_REG_TONE_RELEASE: return `MH_MASK_TONE_RELEASE;
      `MH_REG_TONE_SINE: return `MH_MASK_TONE_SINE;
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] tail_reset(input logic [11:0] addr);
    case (addr)
      `MH_REG_DTD_GEIGEL: return `MH_RESET_DTD_GEIGEL;
      `MH_REG_DTD_NCC: return `MH_RESET_DTD_NCC;
      `MH_REG_EPC_DETECT: return `MH_RESET_EPC_DETECT;
      `MH_REG_EPC_BOOST: return `MH_RESET_EPC_BOOST;
      `MH_REG_DIVERGE: return `MH_RESET_DIVERGE;
      `MH_REG_FINE_STEP: return `MH_RESET_FINE_STEP;
      `MH_REG_FINE_RISE: return `MH_RESET_FINE_RISE;
      `MH_REG_NLP_GATE: return `MH_RESET_NLP_GATE;
      `MH_REG_NLP_RAMP: return `MH_RESET_NLP_RAMP;
      `MH_REG_NLP_BACKGROUND: return `MH_RESET_NLP_BACKGROUND;
      `MH_REG_NLP_CNG: return `MH_RESET_NLP_CNG;
      `MH_REG_TONE_COEF: return `MH_RESET_TONE_COEF;
      `MH_REG_TONE_BLOCK: return `MH_RESET_TONE_BLOCK;
      `MH_REG_TONE_LEVEL: return `MH_RESET_TONE_LEVEL;
      `MH_REG_TONE_TIMING: return `MH_RESET_TONE_TIMING;
      `MH_REG_TONE_ROT_NB: return `MH_RESET_TONE_ROT_NB;
      `MH_REG_TONE_ROT_WB: return `MH_RESET_TONE_ROT_WB;
      `MH_REG_TONE_RELEASE: return `MH_RESET_TONE_RELEASE;
      `MH_REG_TONE_SINE: return `MH_RESET_TONE_SINE;
      default: return '0;
    endcase
  endfunction

  function automatic logic is_tail(input logic [11:0] addr);
    return addr >= `MH_REG_DTD_GEIGEL && addr <= `MH_REG_TONE_SINE && tail_mask(addr) != '0;
  endfunction

  // Address map
  function automatic logic is_mapped(input logic [11:0] addr);
    if (addr >= `MH_REG_CH_BASE && addr < 12'h800) begin
      return 32'(addr[9:5]) < NUM_CHANNELS;
    end
    case (addr)
      `MH_REG_ID, `MH_REG_CONFIG, `MH_REG_STATUS, `MH_REG_IRQ_STATUS, `MH_REG_IRQ_ENABLE,
      `MH_REG_FRAME_COUNT, `MH_REG_FRAME_LOAD, `MH_REG_STROBE_ERR_COUNT,
      `MH_REG_PROTOCOL_COUNT, `MH_REG_LATE_SOUT_COUNT, `MH_REG_LATE_ROUT_COUNT,
      `MH_REG_EPC_COUNT, `MH_REG_UNDERRUN_FLAGS, `MH_REG_OVERRUN_FLAGS, `MH_REG_DROP_FLAGS,
      `MH_REG_DIVERGE_COUNT:
      return 1'b1;
      default: return is_shadowed(addr);
    endcase
  endfunction

  function automatic logic is_shadowed(input logic [11:0] addr);
    case (addr)
      `MH_REG_CH_ENABLE, `MH_REG_CH_WIDEBAND, `MH_REG_CH_FREEZE, `MH_REG_CH_BYPASS,
      `MH_REG_CH_NLP_ENABLE, `MH_REG_CH_TONE_ENABLE, `MH_REG_CH_CLEAR, `MH_REG_MU,
      `MH_REG_ALPHA, `MH_REG_DELTA, `MH_REG_EPS, `MH_REG_FAR_FLOOR, `MH_REG_DTD_GEIGEL,
      `MH_REG_DTD_NCC, `MH_REG_EPC_DETECT, `MH_REG_EPC_BOOST, `MH_REG_DIVERGE,
      `MH_REG_FINE_STEP, `MH_REG_FINE_RISE,
      `MH_REG_NLP_GATE, `MH_REG_NLP_RAMP, `MH_REG_NLP_BACKGROUND, `MH_REG_NLP_CNG,
      `MH_REG_TONE_COEF, `MH_REG_TONE_BLOCK, `MH_REG_TONE_LEVEL, `MH_REG_TONE_TIMING,
      `MH_REG_TONE_ROT_NB, `MH_REG_TONE_ROT_WB, `MH_REG_TONE_RELEASE, `MH_REG_TONE_SINE:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Decode completed transfers
  assign byte_addr = {s_apb_paddr[11:2], 2'b00};
  assign access_done = s_apb_psel && s_apb_penable && s_apb_pready;
  assign read_done = access_done && !s_apb_pwrite;
  assign write_done = access_done && s_apb_pwrite;
  assign shadow_write = write_done && is_shadowed(byte_addr);

  // Track the expected shadow copies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_enable <= '0;
      ref_wideband <= '0;
      ref_freeze <= '0;
      ref_bypass <= '0;
      ref_mu <= MuReset;
      ref_ka <= KaReset;
      ref_delta <= DeltaReset;
      ref_eps <= EpsReset;
      ref_far_floor <= FarFloorReset;
      ref_clear <= '0;
      ref_nlp_enable <= '0;
      ref_tone_enable <= '0;
      for (int a = `MH_REG_DTD_GEIGEL; a <= `MH_REG_TONE_SINE; a += 4) begin
        if (is_tail(12'(a))) ref_tail[a[7:2]] <= tail_reset(12'(a));
      end
    end else begin
      if (write_done && is_tail(byte_addr)) begin
        ref_tail[byte_addr[7:2]] <= s_apb_pwdata & tail_mask(byte_addr);
      end
      if (write_done) begin
        case (byte_addr)
          `MH_REG_CH_ENABLE: ref_enable <= s_apb_pwdata & ChannelMask;
          `MH_REG_CH_WIDEBAND: ref_wideband <= s_apb_pwdata & ChannelMask;
          `MH_REG_CH_FREEZE: ref_freeze <= s_apb_pwdata & ChannelMask;
          `MH_REG_CH_BYPASS: ref_bypass <= s_apb_pwdata & ChannelMask;
          `MH_REG_CH_NLP_ENABLE: ref_nlp_enable <= s_apb_pwdata & ChannelMask;
          `MH_REG_CH_TONE_ENABLE: ref_tone_enable <= s_apb_pwdata & ChannelMask;
          `MH_REG_MU: ref_mu <= s_apb_pwdata[15:0];
          `MH_REG_ALPHA: ref_ka <= s_apb_pwdata[15:0];
          `MH_REG_DELTA: ref_delta <= s_apb_pwdata;
          `MH_REG_EPS: ref_eps <= s_apb_pwdata;
          `MH_REG_FAR_FLOOR: ref_far_floor <= s_apb_pwdata;
          default: ;
        endcase
      end
      ref_clear <= (frame_accept ? '0 : ref_clear) |
          ((write_done && byte_addr == `MH_REG_CH_CLEAR) ? s_apb_pwdata & ChannelMask : '0);
    end
  end

  // Form the expected status sets and clears
  always_comb begin
    irq_set = '0;
    irq_set[`MH_IRQ_STROBE_ERR] = frame_reject;
    irq_set[`MH_IRQ_PROTOCOL] = illegal_rin || illegal_sin || unexpected_valid;
    irq_set[`MH_IRQ_OVERRUN] = overrun_rin_valid || overrun_sin_valid;
    irq_set[`MH_IRQ_DROP] = drop_sout_valid || drop_rout_valid;
    irq_set[`MH_IRQ_LATE] = late_sout || late_rout;
    irq_set[`MH_IRQ_FRAME] = frame_accept;
    irq_set[`MH_IRQ_DIVERGE] = frame_accept && frame_diverge != 0;
    irq_set[`MH_IRQ_EPC] = frame_accept && frame_epc != 0;
    irq_set[`MH_IRQ_TONE_ANSWER] = frame_accept && frame_answer;
    irq_set[`MH_IRQ_TONE_REVERSAL] = frame_accept && frame_reversal;

    underrun_set = '0;
    if (underrun_valid) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        underrun_set[c] = underrun_map[2*c] || underrun_map[2*c+1];
      end
    end
    overrun_set = ChannelMask & ((overrun_rin_valid ? 32'd1 << overrun_rin_channel : '0) |
        (overrun_sin_valid ? 32'd1 << overrun_sin_channel : '0));
    drop_set = ChannelMask & ((drop_sout_valid ? 32'd1 << drop_sout_channel : '0) |
        (drop_rout_valid ? 32'd1 << drop_rout_channel : '0));
    irq_set[`MH_IRQ_UNDERRUN] = |underrun_set;

    irq_clear = (write_done && byte_addr == `MH_REG_IRQ_STATUS) ? s_apb_pwdata[`MH_IRQ_W-1:0] : '0;
    underrun_clear = (write_done && byte_addr == `MH_REG_UNDERRUN_FLAGS) ? s_apb_pwdata : '0;
    overrun_clear = (write_done && byte_addr == `MH_REG_OVERRUN_FLAGS) ? s_apb_pwdata : '0;
    drop_clear = (write_done && byte_addr == `MH_REG_DROP_FLAGS) ? s_apb_pwdata : '0;
  end

  // Collect the detector events of each frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_epc <= 0;
      frame_diverge <= 0;
      frame_answer <= 1'b0;
      frame_reversal <= 1'b0;
    end else begin
      frame_epc <= (frame_accept ? 0 : frame_epc) + 32'(dtd_epc);
      frame_diverge <= (frame_accept ? 0 : frame_diverge) + 32'(dtd_diverge);
      frame_answer <= (frame_answer && !frame_accept) || tone_answer;
      frame_reversal <= (frame_reversal && !frame_accept) || tone_reversal;
    end
  end

  // Track the expected status, a set winning over a clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_irq_status <= '0;
      ref_pending <= 1'b0;
    end else begin
      ref_irq_status <= (ref_irq_status & ~irq_clear) | irq_set;
      if (shadow_write) ref_pending <= 1'b1;
      else if (frame_accept) ref_pending <= 1'b0;
    end
  end

  assign ref_dtd_geigel = ref_tail[`MH_REG_DTD_GEIGEL>>2];
  assign ref_nlp_gate = ref_tail[`MH_REG_NLP_GATE>>2];
  assign ref_nlp_ramp = ref_tail[`MH_REG_NLP_RAMP>>2];
  assign ref_tone_sine = ref_tail[`MH_REG_TONE_SINE>>2];

  // Track the detector statistics and their snapshots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 32; c++) begin
        live_erle[c] <= '0;
        live_tone[c] <= '0;
        live_nlp[c] <= '0;
        snap_erle[c] <= '0;
        snap_tone[c] <= '0;
        snap_nlp[c] <= '0;
      end
    end else begin
      if (dtd_stat_valid) live_erle[dtd_stat_channel] <= dtd_stat_erle;
      if (tone_stat_valid) live_tone[tone_stat_channel] <= tone_stat_tone;
      if (nlp_stat_valid) live_nlp[nlp_stat_channel] <= nlp_stat_state;
      if (frame_accept) begin
        snap_erle <= live_erle;
        snap_tone <= live_tone;
        snap_nlp  <= live_nlp;
      end
    end
  end

  // Form the expected read-back
  assign read_channel = byte_addr[9:5];
  assign read_offset  = {7'd0, byte_addr[4:0]};

  // Decode only in read cycles, the only ones that a_readback looks at
  always_comb begin
    readback_known = read_done;
    readback_value = '0;
    if (read_done) begin
      if (byte_addr >= `MH_REG_CH_BASE && byte_addr < 12'h800) begin
        case (read_offset)
          `MH_REG_CH_ERLE: readback_value = snap_erle[read_channel];
          `MH_REG_CH_TONE: readback_value = 32'(snap_tone[read_channel]);
          default: readback_known = 1'b0;
        endcase
      end else if (is_tail(byte_addr)) begin
        readback_value = ref_tail[byte_addr[7:2]];
      end else
      case (byte_addr)
        `MH_REG_ID: readback_value = `MH_ID_VALUE;
        `MH_REG_STATUS: readback_value = {30'd0, engine_busy, ref_pending};
        `MH_REG_IRQ_STATUS: readback_value = 32'(ref_irq_status);
        `MH_REG_IRQ_ENABLE: readback_value = 32'(irq_enable);
        `MH_REG_UNDERRUN_FLAGS: readback_value = underrun_flags;
        `MH_REG_OVERRUN_FLAGS: readback_value = overrun_flags;
        `MH_REG_DROP_FLAGS: readback_value = drop_flags;
        `MH_REG_CH_ENABLE: readback_value = ref_enable;
        `MH_REG_CH_WIDEBAND: readback_value = ref_wideband;
        `MH_REG_CH_FREEZE: readback_value = ref_freeze;
        `MH_REG_CH_BYPASS: readback_value = ref_bypass;
        `MH_REG_CH_NLP_ENABLE: readback_value = ref_nlp_enable;
        `MH_REG_CH_TONE_ENABLE: readback_value = ref_tone_enable;
        `MH_REG_EPC_COUNT: readback_value = epc_count;
        `MH_REG_DIVERGE_COUNT: readback_value = diverge_count;
        `MH_REG_CH_CLEAR: readback_value = ref_clear;
        `MH_REG_MU: readback_value = {16'd0, ref_mu};
        `MH_REG_ALPHA: readback_value = {16'd0, ref_ka};
        `MH_REG_DELTA: readback_value = ref_delta;
        `MH_REG_EPS: readback_value = ref_eps;
        `MH_REG_FAR_FLOOR: readback_value = ref_far_floor;
        default: readback_known = 1'b0;
      endcase
    end
  end

  // APB master protocol
  a_master_access_follows_setup :
  assert property (@(posedge clk) s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_master_enable_with_select :
  assert property (@(posedge clk) s_apb_penable |-> s_apb_psel);

  a_master_stable :
  assert property (@(posedge clk) s_apb_psel && s_apb_penable |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));

  // APB response
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !s_apb_pslverr);

  a_pready_no_wait :
  assert property (@(posedge clk) rst_n |-> s_apb_pready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_pready && s_apb_psel && s_apb_penable);

  a_pslverr_map :
  assert property (@(posedge clk) access_done |-> s_apb_pslverr == !is_mapped(byte_addr));

  a_error_read_zero :
  assert property (@(posedge clk) read_done && s_apb_pslverr |-> s_apb_prdata == '0);

  a_state_nlp_bits :
  assert property (@(posedge clk) read_done && !s_apb_pslverr && byte_addr >= `MH_REG_CH_BASE &&
      read_offset == `MH_REG_CH_STATE |-> s_apb_prdata[`MH_STATE_CNG_FIT:`MH_STATE_NLP_GATE] ==
      {snap_nlp[read_channel][`MH_NLP_STATE_FIT], snap_nlp[read_channel][`MH_NLP_STATE_GATE]}
      && s_apb_prdata[31:`MH_CH_STATE_W] == '0);

  a_readback :
  assert property (@(posedge clk) read_done && readback_known |-> s_apb_prdata == readback_value)
  else
    $error(
        "read of 0x%03h returned 0x%08h, expected 0x%08h",
        $sampled(byte_addr),
        $sampled(s_apb_prdata),
        $sampled(readback_value)
    );

  // Write one to clear against a set
  a_irq_status_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_status == (($past(
      irq_status
  ) & ~$past(
      irq_clear
  )) | $past(
      irq_set
  )));

  a_underrun_flags_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> underrun_flags == (($past(
      underrun_flags
  ) & ~$past(
      underrun_clear
  )) | $past(
      underrun_set
  )));

  a_overrun_flags_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> overrun_flags == (($past(
      overrun_flags
  ) & ~$past(
      overrun_clear
  )) | $past(
      overrun_set
  )));

  a_drop_flags_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> drop_flags == (($past(
      drop_flags
  ) & ~$past(
      drop_clear
  )) | $past(
      drop_set
  )));

  c_irq_set_meets_clear :
  cover property (@(posedge clk iff (irq_clear != '0)) rst_n && |(irq_set & irq_clear));

  c_flag_set_meets_clear :
  cover property (@(posedge clk iff (|(underrun_clear | overrun_clear | drop_clear)))
      rst_n && |((underrun_set & underrun_clear) | (overrun_set & overrun_clear) |
      (drop_set & drop_clear)));

  // Shadow copy only at the strobe
  a_active_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_accept |=> $stable(
      cfg_enable
  ) && $stable(
      cfg_wideband
  ) && $stable(
      cfg_freeze
  ) && $stable(
      cfg_bypass
  ) && $stable(
      cfg_mu
  ) && $stable(
      cfg_ka
  ) && $stable(
      cfg_delta
  ) && $stable(
      cfg_eps
  ) && $stable(
      cfg_far_floor
  ));

  a_active_copy :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept |=> cfg_enable == $past(
      ref_enable
  ) && cfg_wideband == $past(
      ref_wideband
  ) && cfg_freeze == $past(
      ref_freeze
  ) && cfg_bypass == $past(
      ref_bypass
  ) && cfg_mu == $past(
      ref_mu
  ) && cfg_ka == $past(
      ref_ka
  ) && cfg_delta == $past(
      ref_delta
  ) && cfg_eps == $past(
      ref_eps
  ) && cfg_far_floor == $past(
      ref_far_floor
  ));

  a_tail_active_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_accept |=> $stable(
      cfg_nlp_enable
  ) && $stable(
      cfg_tone_enable
  ) && $stable(
      cfg_dtd_geigel
  ) && $stable(
      cfg_nlp_gate
  ) && $stable(
      cfg_nlp_ramp
  ) && $stable(
      cfg_tone_sine
  ));

  a_tail_active_copy :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept |=> cfg_nlp_enable == $past(
      ref_nlp_enable
  ) && cfg_tone_enable == $past(
      ref_tone_enable
  ) && cfg_dtd_geigel == $past(
      ref_dtd_geigel
  ) && cfg_nlp_gate == $past(
      ref_nlp_gate
  ) && cfg_nlp_ramp == $past(
      ref_nlp_ramp
  ) && cfg_tone_sine == $past(
      ref_tone_sine
  ));

  a_tail_active_reset :
  assert property (@(posedge clk) !rst_n |=>
      cfg_nlp_enable == '0 && cfg_tone_enable == '0 && cfg_dtd_geigel == `MH_RESET_DTD_GEIGEL &&
      cfg_nlp_gate == `MH_RESET_NLP_GATE && cfg_nlp_ramp == `MH_RESET_NLP_RAMP &&
      cfg_tone_sine == `MH_RESET_TONE_SINE);

  // Detector event counters, posted at the accepted strobe
  a_epc_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> epc_count == $past(
      epc_count
  ) + ($past(
      frame_accept
  ) ? $past(
      frame_epc
  ) : 0));

  a_diverge_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> diverge_count == $past(
      diverge_count
  ) + ($past(
      frame_accept
  ) ? $past(
      frame_diverge
  ) : 0));

  // Every event of a frame comes before the strobe that posts it
  a_event_before_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dtd_epc || dtd_diverge || tone_answer || tone_reversal) |-> !frame_accept);

  c_events_added :
  cover property (@(posedge clk iff frame_accept) rst_n && frame_accept && frame_epc + frame_diverge > 1);

  c_epc_counted :
  cover property (@(posedge clk iff dtd_epc) rst_n && dtd_epc);

  c_tone_reversal :
  cover property (@(posedge clk iff tone_reversal) rst_n && tone_reversal);

  a_active_reset :
  assert property (@(posedge clk) !rst_n |=>
      cfg_enable == '0 && cfg_wideband == '0 && cfg_freeze == '0 && cfg_bypass == '0 &&
      cfg_mu == MuReset && cfg_ka == KaReset && cfg_delta == DeltaReset &&
      cfg_eps == EpsReset && cfg_far_floor == FarFloorReset);

  a_bitmaps_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((cfg_enable | cfg_wideband | cfg_freeze | cfg_bypass | chan_restart | chan_clear) &
      ~ChannelMask) == '0);

  // Pending shadow writes
  a_pending_set :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write |=> pending);

  a_pending_clear :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept && !shadow_write |=> !pending);

  a_pending_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_accept && !shadow_write |=>
      pending == $past(
      pending
  ));

  c_shadow_write_in_t0 :
  cover property (@(posedge clk iff frame_accept) rst_n && frame_accept && shadow_write);

  // Interrupt output
  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq == |($past(
      irq_status
  ) & $past(
      irq_enable
  )));

  // Restart and clear pulses
  // Skip reset cycles, because the pulse register holds its initial value until the first edge
  a_pulse_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) (|chan_restart || |chan_clear) |-> $past(
      frame_accept
  ) && $past(
      rst_n
  ));

  a_restart_value :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept |=> chan_restart == ($past(
      ref_enable
  ) & (~$past(
      cfg_enable
  ) | ($past(
      ref_wideband
  ) ^ $past(
      cfg_wideband
  )))));

  a_clear_value :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept |=> chan_clear == $past(
      ref_clear
  ));

endmodule

bind mh_regs mh_regs_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_regs_sva (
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
    .cfg_nlp_gate(cfg_nlp_gate),
    .cfg_nlp_ramp(cfg_nlp_ramp),
    .cfg_tone_sine(cfg_tone_sine),
    .chan_restart(chan_restart),
    .chan_clear(chan_clear),
    .pending(pending_reg),
    .irq_status(irq_status_reg),
    .irq_enable(irq_enable_reg),
    .underrun_flags(underrun_flags),
    .overrun_flags(overrun_flags),
    .drop_flags(drop_flags),
    .epc_count(epc_count_reg),
    .diverge_count(diverge_count_reg)
);
