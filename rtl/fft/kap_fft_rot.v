// Trivial rotation between the two butterflies of a radix-2^2 pair: samples in
// the last quarter of each block of BLOCK samples are multiplied by -j, or by
// +j in the inverse engine.
module kap_fft_rot #(
    parameter BLOCK   = 4,
    parameter INVERSE = 0
) (
    clk_core,
    rst_core_n,
    rot_in_valid,
    rot_in_pos,
    rot_in_re,
    rot_in_im,
    rot_out_valid,
    rot_out_pos,
    rot_out_re,
    rot_out_im,
    rot_sat
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_fft.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire rot_in_valid;
  input wire [FFT_IDX_W-1:0] rot_in_pos;
  input signed [FFT_W-1:0] rot_in_re;
  input signed [FFT_W-1:0] rot_in_im;
  output reg rot_out_valid;
  output reg [FFT_IDX_W-1:0] rot_out_pos;
  output reg signed [FFT_W-1:0] rot_out_re;
  output reg signed [FFT_W-1:0] rot_out_im;
  output reg rot_sat;

  localparam BLOCK_LOG = $clog2(BLOCK);
  localparam [FFT_W-1:0] WORD_MIN = {1'b1, {(FFT_W - 1) {1'b0}}};
  localparam [FFT_W-1:0] WORD_MAX = {1'b0, {(FFT_W - 1) {1'b1}}};

  wire rotate;
  wire [FFT_W-1:0] negated;
  wire negate_sat;

  assign rotate = rot_in_pos[BLOCK_LOG-1] && rot_in_pos[BLOCK_LOG-2];

  // The component that changes sign: -j*(a+jb) = b-ja, +j*(a+jb) = -b+ja
  generate
    if (INVERSE) begin : g_plus_j
      assign negate_sat = (rot_in_im == WORD_MIN);
      assign negated = negate_sat ? WORD_MAX : -rot_in_im;
    end else begin : g_minus_j
      assign negate_sat = (rot_in_re == WORD_MIN);
      assign negated = negate_sat ? WORD_MAX : -rot_in_re;
    end
  endgenerate

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rot_out_valid <= 1'b0;
      rot_out_pos <= {FFT_IDX_W{1'b0}};
      rot_sat <= 1'b0;
    end else begin
      rot_out_valid <= rot_in_valid;
      rot_out_pos <= rot_in_pos;
      rot_sat <= rot_in_valid && rotate && negate_sat;
    end
  end

  always @(posedge clk_core) begin
    if (!rotate) begin
      rot_out_re <= rot_in_re;
      rot_out_im <= rot_in_im;
    end else if (INVERSE) begin
      rot_out_re <= negated;
      rot_out_im <= rot_in_re;
    end else begin
      rot_out_re <= rot_in_im;
      rot_out_im <= negated;
    end
  end

endmodule
