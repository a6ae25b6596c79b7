// Refit reciprocal port checker

// Keep the checker out of line and branch coverage, which counts the RTL only
/* verilator coverage_off */

module mh_nlp_recip_sva (
    input wire clk,
    input wire rst_n,
    input wire lp_recip_req,
    input wire lp_recip_ready
);

  // The step computation holds the reciprocal for single cycles only, so a
  // refit request waits at most one cycle. The refit bound rests on it.
  a_ready_gap_single :
  assert property (@(posedge clk) disable iff (!rst_n) !lp_recip_ready |=> lp_recip_ready);

endmodule

// Only the top level contains mh_norm, so the unit builds leave this bind out.
bind mh_norm mh_nlp_recip_sva u_nlp_recip_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lp_recip_req(lp_recip_req),
    .lp_recip_ready(lp_recip_ready)
);
