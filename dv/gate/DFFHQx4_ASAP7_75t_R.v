// ASAP7 DFFHQx4 flop model for gate-level runs

// The platform model builds this flop from UDP tables, which Verilator does not
// read, so the same plain flop is used in Verilator and Icarus.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
