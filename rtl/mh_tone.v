// Tone disabler

`include "mh_defs.vh"

module mh_tone #(
    parameter integer NUM_CHANNELS = 32
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [`MH_MAX_CHANNELS-1:0] chan_restart,
    input  wire                        rec_taken,
    input  wire [        `MH_CH_W-1:0] rec_channel,
    input  wire                        rec_wideband,
    input  wire [    `MH_SAMPLE_W-1:0] rec_rin,
    input  wire [    `MH_SAMPLE_W-1:0] rec_sin,
    input  wire [`MH_MAX_CHANNELS-1:0] cfg_tone_enable,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_tone_coef,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_tone_block,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_tone_level,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_tone_timing,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_tone_rot_nb,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_tone_rot_wb,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_tone_release,
    input  wire [  `MH_APB_DATA_W-1:0] cfg_tone_sine,
    output wire                        tone_idle,
    output wire                        tone_done,
    output wire [`MH_MAX_CHANNELS-1:0] tone_disable,
    output wire [`MH_MAX_CHANNELS-1:0] tone_nlp_off,
    output wire                        tone_answer,
    output wire                        tone_reversal,
    output wire                        tone_stat_valid,
    output wire [        `MH_CH_W-1:0] tone_stat_channel,
    output wire [`MH_TONE_STATE_W-1:0] tone_stat_tone
);

  localparam integer Channels = `MH_MAX_CHANNELS;
  localparam integer ChW = `MH_CH_W;
  localparam integer SampleW = `MH_SAMPLE_W;
  localparam integer StepW = `MH_TONE_STEP_W;
  localparam integer WordW = `MH_TONE_WORD_W;
  localparam integer WordIndexW = 3;
  localparam integer WordsPerChannel = 1 << WordIndexW;
  localparam integer Depth = WordsPerChannel * NUM_CHANNELS;
  localparam integer AddrW = $clog2(Depth);
  localparam integer FieldW = `MH_TONE_FIELD_W;
  localparam integer CountW = `MH_TONE_COUNT_W;
  localparam integer QuietW = `MH_TONE_RELEASE_W;
  localparam integer ToneW = `MH_TONE_STATE_W;
  localparam integer DataW = `MH_APB_DATA_W;
  localparam [Channels-1:0] ChannelMask = {Channels{1'b1}} >> (Channels - NUM_CHANNELS);
  localparam [CountW-1:0] BlockMin = 8'd2;
  localparam [QuietW-1:0] QuietMax = {QuietW{1'b1}};

  // Register fields
  localparam integer NbLsb = `MH_TONE_NB_LSB;
  localparam integer WbLsb = `MH_TONE_WB_LSB;
  localparam integer BlockNbLsb = `MH_TONE_BLOCK_NB_LSB;
  localparam integer BlockWbLsb = `MH_TONE_BLOCK_WB_LSB;
  localparam integer AbsLsb = `MH_TONE_LEVEL_ABS_LSB;
  localparam integer RelLsb = `MH_TONE_LEVEL_REL_LSB;
  localparam integer MinBlocksLsb = `MH_TONE_TIMING_MIN_BLOCKS_LSB;
  localparam integer RevMinLsb = `MH_TONE_TIMING_REV_MIN_LSB;
  localparam integer RevMaxLsb = `MH_TONE_TIMING_REV_MAX_LSB;
  localparam integer CosLsb = `MH_TONE_ROT_COS_LSB;
  localparam integer SinLsb = `MH_TONE_ROT_SIN_LSB;
  localparam integer ReleaseLsb = `MH_TONE_RELEASE_LSB;

  // Sequence steps
  // Each step is a fixed cycle after rec_taken. The Goertzel paths key their
  // operations to the same count and need their context words by step 4
  // (state), 6 (energy) and 9 (phasor), and block_end_reg by step 28. Writes
  // start at step 32, so the low bits of the step give the word.
  localparam [StepW-1:0] StepFirst = 6'd1;
  localparam [StepW-1:0] StepReadLast = 6'd7;
  localparam [StepW-1:0] StepCount = 6'd7;
  localparam [StepW-1:0] StepCombine = 6'd29;
  localparam [StepW-1:0] StepWriteFirst = 6'd32;
  localparam [StepW-1:0] StepLast = 6'd38;
  localparam [StepW-1:0] StepIdle = {StepW{1'b1}};

  // Context words
  localparam [WordIndexW-1:0] WordRinState = 3'd0;
  localparam [WordIndexW-1:0] WordRinEnergy = 3'd1;
  localparam [WordIndexW-1:0] WordRinPhasor = 3'd2;
  localparam [WordIndexW-1:0] WordSinState = 3'd3;
  localparam [WordIndexW-1:0] WordSinEnergy = 3'd4;
  localparam [WordIndexW-1:0] WordSinPhasor = 3'd5;
  localparam [WordIndexW-1:0] WordChannel = 3'd6;

  integer                      channel;

  // Sequencer
  reg     [         StepW-1:0] step_reg;
  wire                         busy;
  wire                         read_step;
  wire                         write_step;
  reg     [    WordIndexW-1:0] read_word;
  wire    [    WordIndexW-1:0] write_word;

  // Record in progress
  reg     [           ChW-1:0] channel_reg;
  reg                          kill_reg;
  reg                          context_reg;
  reg                          block_end_reg;
  wire                         kill_now;
  wire                         killed;
  reg     [       SampleW-1:0] rin_reg;
  reg     [       SampleW-1:0] sin_reg;

  // Configuration of the record
  reg     [        FieldW-1:0] coef_reg;
  reg     [        FieldW-1:0] sine_reg;
  reg     [        CountW-1:0] block_reg;
  reg     [        FieldW-1:0] level_abs_reg;
  reg     [        FieldW-1:0] level_rel_reg;
  reg     [        FieldW-1:0] rot_cos_reg;
  reg     [        FieldW-1:0] rot_sin_reg;
  reg     [        CountW-1:0] min_blocks_reg;
  reg     [        CountW-1:0] rev_min_reg;
  reg     [        CountW-1:0] rev_max_reg;
  reg     [        QuietW-1:0] release_reg;
  wire    [        CountW-1:0] block_field;
  wire    [        QuietW-1:0] release_field;
  wire    [         DataW-1:0] rot_field;

  // Context RAM
  wire                         ram_en;
  wire                         ram_we;
  wire    [         AddrW-1:0] ram_addr;
  reg     [         WordW-1:0] ram_wdata;
  wire    [         WordW-1:0] ram_rdata;
  wire    [ChW+WordIndexW-1:0] ram_addr_full;
  reg                          loaded_reg;
  reg     [    WordIndexW-1:0] loaded_word_reg;
  wire    [         WordW-1:0] context_word;
  reg     [        CountW-1:0] count_reg;
  reg     [        QuietW-1:0] quiet_reg;
  wire    [          CountW:0] count_next;

  // Path results
  wire    [         WordW-1:0] rin_state_word;
  wire    [         WordW-1:0] rin_energy_word;
  wire    [         WordW-1:0] rin_phasor_word;
  wire    [         WordW-1:0] sin_state_word;
  wire    [         WordW-1:0] sin_energy_word;
  wire    [         WordW-1:0] sin_phasor_word;
  wire                         rin_signal;
  wire                         rin_detected;
  wire                         rin_reversed;
  wire                         sin_signal;
  wire                         sin_detected;
  wire                         sin_reversed;

  // Channel flags
  reg     [      Channels-1:0] fresh_reg;
  reg     [      Channels-1:0] answer_reg;
  reg     [      Channels-1:0] reversal_reg;
  wire    [      Channels-1:0] hold_fresh;
  wire                         answer_old;
  wire                         reversal_old;
  reg                          answer_next;
  reg                          reversal_next;
  reg     [        QuietW-1:0] quiet_next;
  reg                          answer_set;
  reg                          reversal_set;
  reg     [        QuietW-1:0] quiet_step;
  wire                         commit;
  wire                         finish;

  // Outputs
  reg                          done_reg;
  reg                          answer_event_reg;
  reg                          reversal_event_reg;
  reg                          stat_valid_reg;
  reg     [           ChW-1:0] stat_channel_reg;
  reg     [         ToneW-1:0] stat_tone_reg;
  wire    [         ToneW-1:0] tone_flags;

  // Step through a record
  assign busy = (step_reg != StepIdle);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= StepIdle;
    end else if (rec_taken) begin
      step_reg <= StepFirst;
    end else if (step_reg == StepLast) begin
      step_reg <= StepIdle;
    end else if (busy) begin
      step_reg <= step_reg + 1'b1;
    end
  end

  // Select the configuration of the record's rate
  assign block_field = rec_wideband ? cfg_tone_block[BlockWbLsb+:CountW] :
      cfg_tone_block[BlockNbLsb+:CountW];
  assign release_field = cfg_tone_release[ReleaseLsb+:QuietW];
  assign rot_field = rec_wideband ? cfg_tone_rot_wb : cfg_tone_rot_nb;

  always @(posedge clk) begin
    if (rec_taken) begin
      rin_reg <= rec_rin;
      sin_reg <= rec_sin;
      coef_reg <= rec_wideband ? cfg_tone_coef[WbLsb+:FieldW] : cfg_tone_coef[NbLsb+:FieldW];
      sine_reg <= rec_wideband ? cfg_tone_sine[WbLsb+:FieldW] : cfg_tone_sine[NbLsb+:FieldW];
      block_reg <= (block_field < BlockMin) ? BlockMin : block_field;
      level_abs_reg <= cfg_tone_level[AbsLsb+:FieldW];
      level_rel_reg <= cfg_tone_level[RelLsb+:FieldW];
      rot_cos_reg <= rot_field[CosLsb+:FieldW];
      rot_sin_reg <= rot_field[SinLsb+:FieldW];
      min_blocks_reg <= cfg_tone_timing[MinBlocksLsb+:CountW];
      rev_min_reg <= cfg_tone_timing[RevMinLsb+:CountW];
      rev_max_reg <= cfg_tone_timing[RevMaxLsb+:CountW];
      release_reg    <= (release_field == {QuietW{1'b0}}) ? {{(QuietW - 1) {1'b0}}, 1'b1} : release_field;
    end
  end

  // Track the record's channel
  // A restart or a cleared enable bit kills the record, so it writes no
  // context and changes no flag, and the channel stays fresh.
  assign kill_now = chan_restart[channel_reg] || !cfg_tone_enable[channel_reg];
  assign killed   = kill_reg || kill_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      channel_reg <= {ChW{1'b0}};
      kill_reg    <= 1'b1;
      context_reg <= 1'b0;
    end else if (rec_taken) begin
      channel_reg <= rec_channel;
      kill_reg    <= chan_restart[rec_channel] || !cfg_tone_enable[rec_channel];
      context_reg <= !fresh_reg[rec_channel];
    end else if (busy && kill_now) begin
      kill_reg <= 1'b1;
    end
  end

  // Read the context, or use the initial context of a fresh channel
  assign read_step  = (step_reg >= StepFirst) && (step_reg <= StepReadLast);
  assign write_step = (step_reg >= StepWriteFirst) && (step_reg <= StepLast);
  assign write_word = step_reg[WordIndexW-1:0];

  always @(*) begin
    case (step_reg)
      6'd1: read_word = WordRinState;
      6'd2: read_word = WordSinState;
      6'd3: read_word = WordRinEnergy;
      6'd4: read_word = WordSinEnergy;
      6'd5: read_word = WordChannel;
      6'd6: read_word = WordRinPhasor;
      default: read_word = WordSinPhasor;
    endcase
  end

  assign ram_en = (read_step && context_reg && !killed) || (write_step && !killed);
  assign ram_we = write_step;
  assign ram_addr_full = {channel_reg, write_step ? write_word : read_word};
  assign ram_addr = ram_addr_full[AddrW-1:0];

  always @(*) begin
    case (write_word)
      WordRinState: ram_wdata = rin_state_word;
      WordRinEnergy: ram_wdata = rin_energy_word;
      WordRinPhasor: ram_wdata = rin_phasor_word;
      WordSinState: ram_wdata = sin_state_word;
      WordSinEnergy: ram_wdata = sin_energy_word;
      WordSinPhasor: ram_wdata = sin_phasor_word;
      default: ram_wdata = {{(WordW - QuietW - CountW) {1'b0}}, quiet_reg, count_reg};
    endcase
  end

  mh_ram_sp #(
      .DEPTH(Depth),
      .WIDTH(WordW)
  ) u_context (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg      <= 1'b0;
      loaded_word_reg <= WordRinState;
    end else begin
      loaded_reg      <= read_step;
      loaded_word_reg <= read_word;
    end
  end

  assign context_word = context_reg ? ram_rdata : {WordW{1'b0}};

  // Count the block
  assign count_next   = {1'b0, count_reg} + 1'b1;

  always @(posedge clk) begin
    if (loaded_reg && (loaded_word_reg == WordChannel)) begin
      count_reg <= context_word[CountW-1:0];
      quiet_reg <= context_word[CountW+:QuietW];
    end else if (step_reg == StepCount) begin
      count_reg <= (count_next >= {1'b0, block_reg}) ? {CountW{1'b0}} : count_next[CountW-1:0];
    end else if (commit) begin
      quiet_reg <= quiet_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      block_end_reg <= 1'b0;
    end else if (step_reg == StepCount) begin
      block_end_reg <= (count_next >= {1'b0, block_reg});
    end
  end

  // Goertzel paths
  mh_tone_path u_rin (
      .clk(clk),
      .rst_n(rst_n),
      .step(step_reg),
      .context_word(context_word),
      .load_state(loaded_reg && (loaded_word_reg == WordRinState)),
      .load_energy(loaded_reg && (loaded_word_reg == WordRinEnergy)),
      .load_phasor(loaded_reg && (loaded_word_reg == WordRinPhasor)),
      .sample(rin_reg),
      .coef(coef_reg),
      .sine(sine_reg),
      .block(block_reg),
      .level_abs(level_abs_reg),
      .level_rel(level_rel_reg),
      .rot_cos(rot_cos_reg),
      .rot_sin(rot_sin_reg),
      .min_blocks(min_blocks_reg),
      .rev_min(rev_min_reg),
      .rev_max(rev_max_reg),
      .block_end(block_end_reg),
      .state_word(rin_state_word),
      .energy_word(rin_energy_word),
      .phasor_word(rin_phasor_word),
      .signal(rin_signal),
      .detected(rin_detected),
      .reversed(rin_reversed)
  );

  mh_tone_path u_sin (
      .clk(clk),
      .rst_n(rst_n),
      .step(step_reg),
      .context_word(context_word),
      .load_state(loaded_reg && (loaded_word_reg == WordSinState)),
      .load_energy(loaded_reg && (loaded_word_reg == WordSinEnergy)),
      .load_phasor(loaded_reg && (loaded_word_reg == WordSinPhasor)),
      .sample(sin_reg),
      .coef(coef_reg),
      .sine(sine_reg),
      .block(block_reg),
      .level_abs(level_abs_reg),
      .level_rel(level_rel_reg),
      .rot_cos(rot_cos_reg),
      .rot_sin(rot_sin_reg),
      .min_blocks(min_blocks_reg),
      .rev_min(rev_min_reg),
      .rev_max(rev_max_reg),
      .block_end(block_end_reg),
      .state_word(sin_state_word),
      .energy_word(sin_energy_word),
      .phasor_word(sin_phasor_word),
      .signal(sin_signal),
      .detected(sin_detected),
      .reversed(sin_reversed)
  );

  // Combine the paths at the end of a block
  assign answer_old   = answer_reg[channel_reg];
  assign reversal_old = reversal_reg[channel_reg];

  always @(*) begin
    answer_set = answer_old || rin_detected || sin_detected;
    reversal_set = reversal_old || rin_reversed || sin_reversed;
    quiet_step    = (rin_signal || sin_signal) ? {QuietW{1'b0}} :
        (quiet_reg == QuietMax) ? QuietMax : quiet_reg + 1'b1;
    answer_next = answer_old;
    reversal_next = reversal_old;
    quiet_next = quiet_reg;
    if (block_end_reg) begin
      if ((answer_set || reversal_set) && (quiet_step >= release_reg)) begin
        answer_next   = 1'b0;
        reversal_next = 1'b0;
        quiet_next    = {QuietW{1'b0}};
      end else begin
        answer_next   = answer_set;
        reversal_next = reversal_set;
        quiet_next    = quiet_step;
      end
    end
  end

  assign commit = (step_reg == StepCombine) && !killed;
  assign finish = (step_reg == StepLast) && !killed;

  // Update the channel flags
  // A restart or a clear enable bit holds the channel fresh with both flags
  // at zero, ahead of the record's own update.
  assign hold_fresh = (chan_restart | ~cfg_tone_enable) & ChannelMask;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg    <= {Channels{1'b1}};
      answer_reg   <= {Channels{1'b0}};
      reversal_reg <= {Channels{1'b0}};
    end else begin
      for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
        if (hold_fresh[channel]) begin
          fresh_reg[channel]    <= 1'b1;
          answer_reg[channel]   <= 1'b0;
          reversal_reg[channel] <= 1'b0;
        end else if (channel_reg == channel[ChW-1:0]) begin
          if (commit) begin
            answer_reg[channel]   <= answer_next;
            reversal_reg[channel] <= reversal_next;
          end
          if (finish) begin
            fresh_reg[channel] <= 1'b0;
          end
        end
      end
    end
  end

  // Report the record
  assign tone_flags[`MH_TONE_STATE_ANSWER]   = answer_next;
  assign tone_flags[`MH_TONE_STATE_REVERSAL] = reversal_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg           <= 1'b0;
      answer_event_reg   <= 1'b0;
      reversal_event_reg <= 1'b0;
      stat_valid_reg     <= 1'b0;
      stat_channel_reg   <= {ChW{1'b0}};
      stat_tone_reg      <= {ToneW{1'b0}};
    end else begin
      done_reg           <= (step_reg == StepCombine);
      answer_event_reg   <= commit && !answer_old && answer_next;
      reversal_event_reg <= commit && !reversal_old && reversal_next;
      stat_valid_reg     <= (step_reg == StepCombine);
      if (step_reg == StepCombine) begin
        stat_channel_reg <= channel_reg;
        stat_tone_reg    <= killed ? {ToneW{1'b0}} : tone_flags;
      end
    end
  end

  assign tone_idle = rst_n && !busy;
  assign tone_done = done_reg;
  assign tone_disable = reversal_reg & cfg_tone_enable & ChannelMask;
  assign tone_nlp_off = (answer_reg | reversal_reg) & cfg_tone_enable & ChannelMask;
  assign tone_answer = answer_event_reg;
  assign tone_reversal = reversal_event_reg;
  assign tone_stat_valid = stat_valid_reg;
  assign tone_stat_channel = stat_channel_reg;
  assign tone_stat_tone = stat_tone_reg;

endmodule
