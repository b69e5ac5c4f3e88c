// Bit synchronizer
module kap_sync_bit #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    input  wire d,
    output wire q
);

  reg [STAGES-1:0] chain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= {STAGES{1'b0}};
    end else begin
      chain <= {chain[STAGES-2:0], d};
    end
  end

  assign q = chain[STAGES-1];

endmodule
