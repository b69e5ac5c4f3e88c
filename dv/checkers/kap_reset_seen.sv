// Reset gate shared by the bound checkers
module kap_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen,
    output logic check_n
);

  // Checks start once the reset has been seen asserted, because a reset from a
  // synchronizer can start high in a run from a random state. The flag reaches the
  // checks through one more flop, so that no check runs at the edge that takes the
  // reset, where Verilator reads the disable condition after the edge. Both flags
  // start from their declared value and must never take a random one.
  logic seen = 1'b0;
  logic checking = 1'b0;

  always @(posedge clk or negedge rst_n) if (!rst_n) seen <= 1'b1;

  always @(posedge clk) checking <= seen;

  assign reset_seen = seen;
  assign check_n = rst_n && checking;

endmodule
