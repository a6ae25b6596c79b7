// Mahina-LEC per-channel registers

`include "mh_defs.vh"

module mh_regs_chan (
    input wire clk,
    input wire rst_n,
    input wire frame_accept,

    input wire                   stat_write,
    input wire [`MH_STATE_W-1:0] stat_state,
    input wire [           31:0] stat_power,
    input wire [           31:0] stat_l1,

    input wire                        erle_write,
    input wire [      `MH_ERLE_W-1:0] erle,
    input wire                        tone_write,
    input wire [`MH_TONE_STATE_W-1:0] tone_state,
    input wire                        nlp_write,
    input wire [ `MH_NLP_STATE_W-1:0] nlp_state,

    input wire [1:0] underrun_events,
    input wire [1:0] overrun_events,
    input wire [1:0] drop_events,
    input wire       underrun_flag_clear,
    input wire       overrun_flag_clear,
    input wire       drop_flag_clear,

    output wire [  `MH_CH_STATE_W-1:0] snap_state,
    output wire [                31:0] snap_power,
    output wire [                31:0] snap_l1,
    output wire [      `MH_ERLE_W-1:0] snap_erle,
    output wire [`MH_TONE_STATE_W-1:0] snap_tone,
    output wire [     `MH_COUNT_W-1:0] underrun_count,
    output wire [     `MH_COUNT_W-1:0] overrun_count,
    output wire [     `MH_COUNT_W-1:0] drop_count,
    output wire                        underrun_flag,
    output wire                        overrun_flag,
    output wire                        drop_flag
);

  reg [`MH_STATE_W-1:0] live_state_reg;
  reg [31:0] live_power_reg;
  reg [31:0] live_l1_reg;
  reg [`MH_STATE_W-1:0] snap_state_reg;
  reg [31:0] snap_power_reg;
  reg [31:0] snap_l1_reg;
  reg [`MH_ERLE_W-1:0] live_erle_reg;
  reg [`MH_TONE_STATE_W-1:0] live_tone_reg;
  reg [`MH_NLP_STATE_W-1:0] live_nlp_reg;
  reg [`MH_ERLE_W-1:0] snap_erle_reg;
  reg [`MH_TONE_STATE_W-1:0] snap_tone_reg;
  reg [`MH_NLP_STATE_W-1:0] snap_nlp_reg;

  reg [`MH_COUNT_W-1:0] underrun_count_reg;
  reg [`MH_COUNT_W-1:0] overrun_count_reg;
  reg [`MH_COUNT_W-1:0] drop_count_reg;
  reg underrun_flag_reg;
  reg overrun_flag_reg;
  reg drop_flag_reg;

  wire underrun_hit;
  wire overrun_hit;
  wire drop_hit;
  wire [`MH_COUNT_W-1:0] underrun_step;
  wire [`MH_COUNT_W-1:0] overrun_step;
  wire [`MH_COUNT_W-1:0] drop_step;

  // Live statistics
  always @(posedge clk) begin
    if (!rst_n) begin
      live_state_reg <= {`MH_STATE_W{1'b0}};
      live_power_reg <= 32'd0;
      live_l1_reg <= 32'd0;
    end else if (stat_write) begin
      live_state_reg <= stat_state;
      live_power_reg <= stat_power;
      live_l1_reg <= stat_l1;
    end
  end

  // Live detector and NLP statistics
  always @(posedge clk) begin
    if (!rst_n) begin
      live_erle_reg <= {`MH_ERLE_W{1'b0}};
    end else if (erle_write) begin
      live_erle_reg <= erle;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_tone_reg <= {`MH_TONE_STATE_W{1'b0}};
    end else if (tone_write) begin
      live_tone_reg <= tone_state;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_nlp_reg <= {`MH_NLP_STATE_W{1'b0}};
    end else if (nlp_write) begin
      live_nlp_reg <= nlp_state;
    end
  end

  // Snapshot at the strobe
  always @(posedge clk) begin
    if (!rst_n) begin
      snap_state_reg <= {`MH_STATE_W{1'b0}};
      snap_power_reg <= 32'd0;
      snap_l1_reg <= 32'd0;
      snap_erle_reg <= {`MH_ERLE_W{1'b0}};
      snap_tone_reg <= {`MH_TONE_STATE_W{1'b0}};
      snap_nlp_reg <= {`MH_NLP_STATE_W{1'b0}};
    end else if (frame_accept) begin
      snap_state_reg <= live_state_reg;
      snap_power_reg <= live_power_reg;
      snap_l1_reg <= live_l1_reg;
      snap_erle_reg <= live_erle_reg;
      snap_tone_reg <= live_tone_reg;
      snap_nlp_reg <= live_nlp_reg;
    end
  end

  // Count both event sources
  //
  // A counter loads only in a cycle with an event on its channel. Both sources
  // can hit the same channel in one cycle, and the step is then two.
  assign underrun_hit = |underrun_events;
  assign overrun_hit = |overrun_events;
  assign drop_hit = |drop_events;
  assign underrun_step = {{(`MH_COUNT_W - 2) {1'b0}}, &underrun_events, ^underrun_events};
  assign overrun_step = {{(`MH_COUNT_W - 2) {1'b0}}, &overrun_events, ^overrun_events};
  assign drop_step = {{(`MH_COUNT_W - 2) {1'b0}}, &drop_events, ^drop_events};

  always @(posedge clk) begin
    if (!rst_n) begin
      underrun_count_reg <= {`MH_COUNT_W{1'b0}};
    end else if (underrun_hit) begin
      underrun_count_reg <= underrun_count_reg + underrun_step;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      overrun_count_reg <= {`MH_COUNT_W{1'b0}};
    end else if (overrun_hit) begin
      overrun_count_reg <= overrun_count_reg + overrun_step;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_count_reg <= {`MH_COUNT_W{1'b0}};
    end else if (drop_hit) begin
      drop_count_reg <= drop_count_reg + drop_step;
    end
  end

  // Sticky flags, set wins over clear
  always @(posedge clk) begin
    if (!rst_n) begin
      underrun_flag_reg <= 1'b0;
    end else if (underrun_hit) begin
      underrun_flag_reg <= 1'b1;
    end else if (underrun_flag_clear) begin
      underrun_flag_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      overrun_flag_reg <= 1'b0;
    end else if (overrun_hit) begin
      overrun_flag_reg <= 1'b1;
    end else if (overrun_flag_clear) begin
      overrun_flag_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_flag_reg <= 1'b0;
    end else if (drop_hit) begin
      drop_flag_reg <= 1'b1;
    end else if (drop_flag_clear) begin
      drop_flag_reg <= 1'b0;
    end
  end

  assign snap_state = {
    snap_state_reg[`MH_STATE_NORM_FINE],
    snap_nlp_reg[`MH_NLP_STATE_FIT],
    snap_nlp_reg[`MH_NLP_STATE_GATE],
    snap_state_reg[`MH_STATE_NORM_FINE-1:0]
  };
  assign snap_erle = snap_erle_reg;
  assign snap_tone = snap_tone_reg;
  assign snap_power = snap_power_reg;
  assign snap_l1 = snap_l1_reg;
  assign underrun_count = underrun_count_reg;
  assign overrun_count = overrun_count_reg;
  assign drop_count = drop_count_reg;
  assign underrun_flag = underrun_flag_reg;
  assign overrun_flag = overrun_flag_reg;
  assign drop_flag = drop_flag_reg;

endmodule
