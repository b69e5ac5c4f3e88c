// Signed multiplier that stops at carry-save form: the two registered rows
// add up to the product modulo 2^FFT_PROD_W, and the caller adds them in its
// next stage. The partial products are Baugh-Wooley rows (sign bits inverted
// and a constant row added), reduced by full-adder rows taken in order, which
// gives six adder levels for seventeen rows.
module kap_fft_mul (
    clk_core,
    mul_x,
    mul_w,
    mul_sum,
    mul_carry
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_fft.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire [FFT_W-1:0] mul_x;
  input wire [FFT_TW_W-1:0] mul_w;
  output reg [FFT_PROD_W-1:0] mul_sum;
  output reg [FFT_PROD_W-1:0] mul_carry;

  localparam ROWS = FFT_TW_W + 1;
  localparam TREE_ROWS = 3 * ROWS - 4;
  localparam [FFT_PROD_W-1:0] ONE = {{(FFT_PROD_W - 1) {1'b0}}, 1'b1};
  localparam [FFT_PROD_W-1:0] CONSTANT_ROW = (ONE << (FFT_W - 1)) | (ONE << (FFT_TW_W - 1)) |
      (ONE << (FFT_PROD_W - 1));
  localparam [FFT_W-1:0] FLIP_SIGN = {1'b1, {(FFT_W - 1) {1'b0}}};
  localparam [FFT_W-1:0] FLIP_OTHERS = {1'b0, {(FFT_W - 1) {1'b1}}};

  // Rows in order of use: partial products, the constant, then the sum and
  // carry rows of each full-adder row
  wire [TREE_ROWS*FFT_PROD_W-1:0] rows;

  genvar row;
  genvar adder;
  generate
    for (row = 0; row < FFT_TW_W; row = row + 1) begin : g_partial
      wire [FFT_W-1:0] bits = (mul_x & {FFT_W{mul_w[row]}}) ^
          ((row == FFT_TW_W - 1) ? FLIP_OTHERS : FLIP_SIGN);
      assign rows[row*FFT_PROD_W+:FFT_PROD_W] = {{(FFT_PROD_W - FFT_W) {1'b0}}, bits} << row;
    end

    assign rows[FFT_TW_W*FFT_PROD_W+:FFT_PROD_W] = CONSTANT_ROW;

    for (adder = 0; adder < ROWS - 2; adder = adder + 1) begin : g_adder
      wire [FFT_PROD_W-1:0] a = rows[(3*adder)*FFT_PROD_W+:FFT_PROD_W];
      wire [FFT_PROD_W-1:0] b = rows[(3*adder+1)*FFT_PROD_W+:FFT_PROD_W];
      wire [FFT_PROD_W-1:0] c = rows[(3*adder+2)*FFT_PROD_W+:FFT_PROD_W];
      wire [FFT_PROD_W-2:0] majority = (a[FFT_PROD_W-2:0] & b[FFT_PROD_W-2:0]) |
          (a[FFT_PROD_W-2:0] & c[FFT_PROD_W-2:0]) | (b[FFT_PROD_W-2:0] & c[FFT_PROD_W-2:0]);

      assign rows[(ROWS+2*adder)*FFT_PROD_W+:FFT_PROD_W]   = a ^ b ^ c;
      assign rows[(ROWS+2*adder+1)*FFT_PROD_W+:FFT_PROD_W] = {majority, 1'b0};
    end
  endgenerate

  always @(posedge clk_core) begin
    mul_sum   <= rows[(TREE_ROWS-2)*FFT_PROD_W+:FFT_PROD_W];
    mul_carry <= rows[(TREE_ROWS-1)*FFT_PROD_W+:FFT_PROD_W];
  end

endmodule
