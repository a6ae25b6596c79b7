// AXI4-Stream port checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

`include "mh_defs.vh"

module mh_axis_sva #(
    parameter integer DATA_W = `MH_SAMPLE_W,
    parameter integer USER_W = `MH_TUSER_W,
    parameter bit     MASTER = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser
);

  if (MASTER) begin : g_master
    a_valid_in_reset :
    assert property (@(posedge clk) !rst_n |-> !tvalid)
    else $error("%m: tvalid high in reset");

    // A beat stays offered, unchanged, until its handshake
    a_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
    else $error("%m: tvalid withdrawn before the handshake");

    a_data_held :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
        tdata
    ) && $stable(
        tuser
    ))
    else $error("%m: tdata or tuser changed while stalled");

    // Mark a stalled beat, outside reset as the sequence attempt starts
    logic stalled_reg;

    always_ff @(posedge clk) begin
      if (!rst_n) stalled_reg <= 1'b0;
      else stalled_reg <= tvalid && !tready;
    end

    c_stall :
    cover property (@(posedge clk iff stalled_reg) disable iff (!rst_n) stalled_reg && tvalid && tready);
  end else begin : g_slave
    a_ready_in_reset :
    assert property (@(posedge clk) !rst_n |-> !tready)
    else $error("%m: tready high in reset");

    // Sample inputs are always ready outside reset
    a_ready_always :
    assert property (@(posedge clk) rst_n |-> tready)
    else $error("%m: tready low outside reset");

    c_beat :
    cover property (@(posedge clk iff (tvalid && tready)) disable iff (!rst_n)
        tvalid && tready && tuser != '0);
  end

endmodule

bind mh_lec mh_axis_sva #(
    .MASTER(1'b0)
) u_rin_axis_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_rin_tvalid),
    .tready(s_rin_tready),
    .tdata(s_rin_tdata),
    .tuser(s_rin_tuser)
);

bind mh_lec mh_axis_sva #(
    .MASTER(1'b0)
) u_sin_axis_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_sin_tvalid),
    .tready(s_sin_tready),
    .tdata(s_sin_tdata),
    .tuser(s_sin_tuser)
);

bind mh_lec mh_axis_sva #(
    .MASTER(1'b1)
) u_sout_axis_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(m_sout_tvalid),
    .tready(m_sout_tready),
    .tdata(m_sout_tdata),
    .tuser(m_sout_tuser)
);

bind mh_lec mh_axis_sva #(
    .MASTER(1'b1)
) u_rout_axis_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(m_rout_tvalid),
    .tready(m_rout_tready),
    .tdata(m_rout_tdata),
    .tuser(m_rout_tuser)
);
