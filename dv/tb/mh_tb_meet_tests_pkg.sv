// Requests that meet

`include "mh_defs.vh"

// Cycle counts are longint and sizes int, and the mix is intended throughout
/* verilator lint_off WIDTHEXPAND */

package mh_tb_meet_tests_pkg;

  import mh_ref_pkg::*;
  import mh_ref_nlp_pkg::*;
  import mh_plant_pkg::*;
  import mh_tb_pkg::*;
  import mh_tb_tests_pkg::*;
  import mh_tb_nlp_tests_pkg::*;

  // Channel requests that meet at one strobe or in one pass
  class mh_tb_test_meet_channel extends mh_tb_nlp_test;
    localparam int Waiting = 0;
    localparam int Fitted = 1;
    localparam int Diverging = 2;
    localparam int Repeated = 3;
    localparam int Restarted = 4;
    localparam int Unexpected = 5;
    localparam int Missing = 6;
    localparam int Illegal = 9;
    localparam int DivergeClears = 3;
    localparam int FrameLimit = 200;

    // MIN_QUALIFY of 16, so the first block after a silent start refits, and a
    // divergence on the second tracking sample after every clear
    localparam bit [31:0] BackgroundShort = 32'h0010_0008;
    localparam bit [31:0] DivergeEarly = 32'h0002_7FFF;

    bit [31:0] enable;
    bit [31:0] wideband;
    longint restart_waiting_frame;
    longint restart_fitted_frame;
    int diverge_clears;
    bit repeat_done;
    bit restart_clear_done;
    bit protocol_done;
    bit flag_done;

    function new();
      super.new("meet_channel");
      restart_waiting_frame = -1;
      restart_fitted_frame = -1;
      diverge_clears = 0;
      repeat_done = 1'b0;
      restart_clear_done = 1'b0;
      protocol_done = 1'b0;
      flag_done = 1'b0;
    endfunction

    virtual function void configure();
      super.configure();
      frames = FrameLimit;
      half_period();
      set_watchdog(frames);
    endfunction

    function bit finished();
      return restart_waiting_frame >= 0 && restart_fitted_frame >= 0 &&
          diverge_clears >= DivergeClears && repeat_done && restart_clear_done && protocol_done &&
          flag_done;
    endfunction

    // Toggle a channel's wideband bit, which restarts it at the next strobe
    task toggle_wideband(int channel);
      wideband[channel] = !wideband[channel];
      write_check(`MH_REG_CH_WIDEBAND, wideband);
      env.traffic.send_wideband = wideband;
    endtask

    // A restart at the strobe that would install the channel's new fit
    task restart_waiting();
      mh_ref_nlp nlp;
      nlp = model_of(Waiting);
      if (restart_waiting_frame >= 0 || !nlp.pending) return;
      note($sformatf("frame %0d: channel %0d refit waits for its strobe, restarting the channel",
                     frame_number(), Waiting));
      toggle_wideband(Waiting);
      restart_waiting_frame = frame_number();
    endtask

    // The restart wins, so the channel reads no fit after it
    task check_discarded();
      bit [31:0] state;
      read(channel_reg(Waiting, `MH_REG_CH_STATE), state);
      check(!state[`MH_STATE_CNG_FIT], $sformatf(
            "channel %0d reads CNG_FIT after its restart discarded the waiting fit", Waiting));
    endtask

    // A restart of a channel that plays a fit
    task restart_fitted();
      if (restart_fitted_frame >= 0 || !model_of(Fitted).fit) return;
      note($sformatf("frame %0d: channel %0d has a fit, restarting the channel", frame_number(),
                     Fitted));
      toggle_wideband(Fitted);
      restart_fitted_frame = frame_number();
    endtask

    // CH_CLEAR at the strobe after a divergence, so the clearing pass finds both
    task clear_after_divergence();
      if (diverge_clears >= DivergeClears || frame_number() < 8) return;
      if (!env.frame.channel_model[Diverging].clear_pending_flag) return;
      note($sformatf("frame %0d: channel %0d diverged, requesting a clear as well", frame_number(),
                     Diverging));
      write(`MH_REG_CH_CLEAR, 32'h1 << Diverging);
      diverge_clears++;
    endtask

    // A clear request written again in T0, while the first one is taken
    task clear_in_t0();
      bit [31:0] value;
      longint t0;
      if (repeat_done || frame_number() < 12) return;
      note($sformatf("frame %0d: CH_CLEAR of channel %0d before and in T0", frame_number(),
                     Repeated));
      write(`MH_REG_CH_CLEAR, 32'h1 << Repeated);
      t0 = env.next_t0();
      write_at(`MH_REG_CH_CLEAR, 32'h1 << Repeated, t0);
      wait_until(t0 + 4);
      read(`MH_REG_CH_CLEAR, value);
      check(value[Repeated], "CH_CLEAR written in T0 is not pending after the strobe");
      wait_frames(1);
      read(`MH_REG_CH_CLEAR, value);
      check(!value[Repeated], "CH_CLEAR written in T0 is still pending a strobe later");
      repeat_done = 1'b1;
    endtask

    // A clear and a restart of one channel at the strobe whose frame closes its block
    task clear_with_restart();
      if (restart_clear_done || frame_number() % PhaseFrames != Restarted) return;
      if (frame_number() < PhaseFrames) return;
      note($sformatf("frame %0d: CH_CLEAR and a restart of channel %0d at one strobe",
                     frame_number(), Restarted));
      write(`MH_REG_CH_CLEAR, 32'h1 << Restarted);
      toggle_wideband(Restarted);
      restart_clear_done = 1'b1;
    endtask

    // Remove the queued Rin beat of one entry, so the next swap finds it missing
    function bit remove_rin(int channel);
      for (int i = env.source[Rin].queue.size() - 1; i >= 0; i--) begin
        if (env.source[Rin].queue[i].user == {5'(channel), 1'b0}) begin
          env.source[Rin].queue.delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // W1C of a channel flag in the cycle in which a missing sample sets it
    task flag_against_clear();
      bit [31:0] value;
      longint t0;
      if (flag_done || frame_number() < 30) return;
      t0 = env.next_t0();
      if (env.now + 20 > t0 || !remove_rin(Missing)) return;
      note($sformatf("frame %0d: UNDERRUN_FLAGS cleared in cycle %0d, as the swap sets it",
                     frame_number(), t0 + 1));
      write_at(`MH_REG_UNDERRUN_FLAGS, 32'h1 << Missing, t0 + 1);
      read(`MH_REG_UNDERRUN_FLAGS, value);
      check(value[Missing], "UNDERRUN_FLAGS cleared by a W1C in the cycle of its set");
      write(`MH_REG_UNDERRUN_FLAGS, 32'h1 << Missing);
      read(`MH_REG_UNDERRUN_FLAGS, value);
      check(!value[Missing], "UNDERRUN_FLAGS still set after a later W1C");
      flag_done = 1'b1;
    endtask

    // Illegal beats on both streams in T0 of a strobe that also sorts an unexpected entry
    task protocol_three();
      bit [31:0] count_before;
      bit [31:0] count_after;
      longint t0;
      mh_tb_apb_op first;
      mh_tb_apb_op second;
      if (protocol_done || frame_number() < 24) return;
      t0 = env.next_t0();
      if (env.now + 20 > t0 - 1200) return;
      note($sformatf("frame %0d: three protocol errors land at the end of cycle %0d",
                     frame_number(), t0 + 1));
      env.add_beat(Rin, t0 - 1200, Unexpected, 1, 16'h0E0E);
      env.add_beat(Rin, t0, Illegal, 0, 16'h0BAD);
      env.add_beat(Sin, t0, Illegal, 1, 16'h0BAD);
      wait_apb_idle();
      first  = env.queue_apb(1'b0, `MH_REG_PROTOCOL_COUNT, 0, t0 + 1);
      second = env.queue_apb(1'b0, `MH_REG_PROTOCOL_COUNT, 0, t0 + 3);
      wait_done(second);
      count_before = first.rdata;
      count_after  = second.rdata;
      check(first.done_cycle == t0 + 1 && second.done_cycle == t0 + 3,
            "PROTOCOL_COUNT reads off their cycles");
      check(count_after == count_before + 3, $sformatf(
            "PROTOCOL_COUNT read %0d in T0 + 1 and %0d in T0 + 3, expected an increase of 3",
            count_before, count_after));
      protocol_done = 1'b1;
    endtask

    virtual task run();
      if (!require_sizes(8, 64, 32, 64)) return;
      wait_reset_done();

      // Silent far ends for the refits, a talking one for the divergence
      use_nlp_plant(Waiting, FarSilence, 10.0, 1.0, 1'b0, 45.0, NoiseWhite);
      use_nlp_plant(Fitted, FarSilence, 10.0, 1.0, 1'b0, 45.0, NoiseColoured);
      use_plant(Diverging, FarWhite, -15.0, 10.0, 1.0, 1'b0, 50.0);
      enable = 32'h7F;
      wideband = 32'h00;
      set_channels(enable, wideband, 0, 0);
      write_check(`MH_REG_CH_NLP_ENABLE, 32'h03);
      write_check(`MH_REG_NLP_BACKGROUND, BackgroundShort);
      write_check(`MH_REG_DIVERGE, DivergeEarly);
      write(`MH_REG_IRQ_ENABLE, IrqAll);
      start_run();

      // Place each case as the model reaches its state
      while (frame_number() < FrameLimit && !finished()) begin
        wait_frames(1);
        wait_cycles(200);
        restart_waiting();
        restart_fitted();
        clear_after_divergence();
        clear_in_t0();
        clear_with_restart();
        protocol_three();
        flag_against_clear();
        if (frame_number() % 20 == 0) check_quiet($sformatf("frame %0d", frame_number()));
      end
      wait_frames(3);
      check_quiet("end");
      if (restart_waiting_frame >= 0) check_discarded();

      // Every case must have been placed, and the restarts must have won
      check(restart_waiting_frame >= 0, "no refit of channel 0 waited for its strobe");
      check(restart_fitted_frame >= 0, "channel 1 never had a fit");
      check(diverge_clears == DivergeClears, $sformatf(
            "only %0d clears met a divergence", diverge_clears));
      check(repeat_done && restart_clear_done && protocol_done && flag_done,
            "a register case was not placed");
      note($sformatf("channel 0 restarted in frame %0d, channel 1 in frame %0d, %0d clears met a divergence",
                     restart_waiting_frame, restart_fitted_frame, diverge_clears));
      for (int c = Waiting; c <= Fitted; c++) begin
        note($sformatf("channel %0d refits: skipped %0d, accepted %0d, installed %0d", c,
                       model_of(c).refits[FitSkipped], model_of(c).refits[FitAccepted],
                       model_of(c).installs));
      end
    endtask
  endclass

  function automatic mh_tb_test mh_tb_create_meet_test(string name);
    case (name)
      "meet_channel": begin
        mh_tb_test_meet_channel test;
        test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
