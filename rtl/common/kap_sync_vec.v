// Vector synchronizer, for Gray codes and other one-bit-at-a-time values only
module kap_sync_vec #(
    parameter WIDTH  = 4,
    parameter STAGES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
      kap_sync_bit #(
          .STAGES(STAGES)
      ) u_sync (
          .clk  (clk),
          .rst_n(rst_n),
          .d    (d[bit_index]),
          .q    (q[bit_index])
      );
    end
  endgenerate

endmodule
