// Stage output scaling: an optional halving, rounded half away from zero so
// that zero-mean data gains no bias, then saturation to FFT_W bits.
module kap_fft_scale (
    clk_core,
    rst_core_n,
    sc_in_valid,
    sc_in_pos,
    sc_in_halve,
    sc_in_re,
    sc_in_im,
    sc_out_valid,
    sc_out_pos,
    sc_out_re,
    sc_out_im,
    sc_sat
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_fft.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire sc_in_valid;
  input wire [FFT_IDX_W-1:0] sc_in_pos;
  input wire sc_in_halve;
  input signed [FFT_RAW_W-1:0] sc_in_re;
  input signed [FFT_RAW_W-1:0] sc_in_im;
  output reg sc_out_valid;
  output reg [FFT_IDX_W-1:0] sc_out_pos;
  output reg signed [FFT_W-1:0] sc_out_re;
  output reg signed [FFT_W-1:0] sc_out_im;
  output reg sc_sat;

  localparam WIDE_W = FFT_RAW_W + 1;

  wire [FFT_W:0] re_scaled;
  wire [FFT_W:0] im_scaled;

  // Returns {overflow, word}
  function [FFT_W:0] scale_word;
    input [FFT_RAW_W-1:0] raw;
    input halve;
    reg [WIDE_W-1:0] wide;
    reg [WIDE_W-1:0] rounded;
    reg [WIDE_W-1:0] value;
    reg overflow;
    begin
      wide = {{(WIDE_W - FFT_RAW_W) {raw[FFT_RAW_W-1]}}, raw};
      rounded = wide + {{(WIDE_W - 1) {1'b0}}, ~raw[FFT_RAW_W-1]};
      value = halve ? {rounded[WIDE_W-1], rounded[WIDE_W-1:1]} : wide;
      overflow = ~(&value[WIDE_W-1:FFT_W-1]) && (|value[WIDE_W-1:FFT_W-1]);
      if (!overflow) begin
        scale_word = {1'b0, value[FFT_W-1:0]};
      end else if (value[WIDE_W-1]) begin
        scale_word = {1'b1, 1'b1, {(FFT_W - 1) {1'b0}}};
      end else begin
        scale_word = {1'b1, 1'b0, {(FFT_W - 1) {1'b1}}};
      end
    end
  endfunction

  assign re_scaled = scale_word(sc_in_re, sc_in_halve);
  assign im_scaled = scale_word(sc_in_im, sc_in_halve);

  // Tag and flag
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sc_out_valid <= 1'b0;
      sc_out_pos <= {FFT_IDX_W{1'b0}};
      sc_sat <= 1'b0;
    end else begin
      sc_out_valid <= sc_in_valid;
      sc_out_pos <= sc_in_pos;
      sc_sat <= sc_in_valid && (re_scaled[FFT_W] || im_scaled[FFT_W]);
    end
  end

  // Data
  always @(posedge clk_core) begin
    sc_out_re <= re_scaled[FFT_W-1:0];
    sc_out_im <= im_scaled[FFT_W-1:0];
  end

endmodule
