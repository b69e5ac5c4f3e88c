// Complex rotation by the table angle: (I + jQ)(cos - j sin), registered after
// the lookup, after the four products and after the sums. A tag rides along.
module kap_acq_rotator #(
    parameter IN_W  = 8,
    parameter TAG_W = 1
) (
    clk_core,
    rst_core_n,
    acq_in_valid,
    acq_in_i,
    acq_in_q,
    acq_in_index,
    acq_in_tag,
    acq_out_valid,
    acq_out_re,
    acq_out_im,
    acq_out_tag
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PROD_W = IN_W + ACQ_TAB_W;
  localparam OUT_W = IN_W + ACQ_TAB_W + 1;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_in_valid;
  input signed [IN_W-1:0] acq_in_i;
  input signed [IN_W-1:0] acq_in_q;
  input wire [ACQ_TAB_IDX_W-1:0] acq_in_index;
  input wire [TAG_W-1:0] acq_in_tag;
  output reg acq_out_valid;
  output reg signed [OUT_W-1:0] acq_out_re;
  output reg signed [OUT_W-1:0] acq_out_im;
  output reg [TAG_W-1:0] acq_out_tag;

  wire signed [ACQ_TAB_W-1:0] table_cos;
  wire signed [ACQ_TAB_W-1:0] table_sin;

  reg valid_s1;
  reg signed [IN_W-1:0] i_s1;
  reg signed [IN_W-1:0] q_s1;
  reg signed [ACQ_TAB_W-1:0] cos_s1;
  reg signed [ACQ_TAB_W-1:0] sin_s1;
  reg [TAG_W-1:0] tag_s1;

  reg valid_s2;
  reg signed [PROD_W-1:0] i_cos_s2;
  reg signed [PROD_W-1:0] q_sin_s2;
  reg signed [PROD_W-1:0] q_cos_s2;
  reg signed [PROD_W-1:0] i_sin_s2;
  reg [TAG_W-1:0] tag_s2;

  kap_acq_sincos u_table (
      .acq_index(acq_in_index),
      .acq_cos  (table_cos),
      .acq_sin  (table_sin)
  );

  // Valid bits
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      acq_out_valid <= 1'b0;
    end else begin
      valid_s1 <= acq_in_valid;
      valid_s2 <= valid_s1;
      acq_out_valid <= valid_s2;
    end
  end

  // Lookup
  always @(posedge clk_core) begin
    i_s1   <= acq_in_i;
    q_s1   <= acq_in_q;
    cos_s1 <= table_cos;
    sin_s1 <= table_sin;
    tag_s1 <= acq_in_tag;
  end

  // Products
  always @(posedge clk_core) begin
    i_cos_s2 <= i_s1 * cos_s1;
    q_sin_s2 <= q_s1 * sin_s1;
    q_cos_s2 <= q_s1 * cos_s1;
    i_sin_s2 <= i_s1 * sin_s1;
    tag_s2   <= tag_s1;
  end

  // Sums
  always @(posedge clk_core) begin
    acq_out_re  <= i_cos_s2 + q_sin_s2;
    acq_out_im  <= q_cos_s2 - i_sin_s2;
    acq_out_tag <= tag_s2;
  end

endmodule
