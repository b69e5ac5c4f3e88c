// Output tap of the interference mitigation front end for the top-level tests

`timescale 1ps / 1ps

module kap_imf_tap (
    input logic clk_sample,
    input logic imf_valid,
    input logic [3:0] imf_i,
    input logic [3:0] imf_q
);

  always @(posedge clk_sample) begin
    if (imf_valid) kap_tb_pkg::imf_tap_output(imf_i, imf_q);
  end

endmodule

bind kap_imf kap_imf_tap u_kap_imf_tap (
    .clk_sample(clk_sample),
    .imf_valid(imf_valid),
    .imf_i(imf_i),
    .imf_q(imf_q)
);
