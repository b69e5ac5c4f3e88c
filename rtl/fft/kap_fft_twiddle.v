// Twiddle multiplier after a radix-2^2 pair (forward) or before it (inverse).
// Within each block of BLOCK samples, position k1*BLOCK/2 + k2*BLOCK/4 + n
// takes W_BLOCK^(n*(k1+2*k2)); with RADIX2 set, the second half of a
// 2,048-sample frame takes W_2048^n. The exponent addresses a quarter-wave
// table. The multipliers stop at carry-save form, and the four products are
// registered before they are added.
// Positions of a 256-point frame give exponent 0 where BLOCK is larger.
module kap_fft_twiddle #(
    parameter BLOCK   = 1024,
    parameter RADIX2  = 0,
    parameter INVERSE = 0
) (
    clk_core,
    rst_core_n,
    tw_in_valid,
    tw_in_pos,
    tw_in_re,
    tw_in_im,
    tw_out_valid,
    tw_out_pos,
    tw_out_re,
    tw_out_im,
    tw_sat
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_fft.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire tw_in_valid;
  input wire [FFT_IDX_W-1:0] tw_in_pos;
  input signed [FFT_W-1:0] tw_in_re;
  input signed [FFT_W-1:0] tw_in_im;
  output wire tw_out_valid;
  output wire [FFT_IDX_W-1:0] tw_out_pos;
  output reg signed [FFT_W-1:0] tw_out_re;
  output reg signed [FFT_W-1:0] tw_out_im;
  output reg tw_sat;

  localparam BLOCK_LOG = $clog2(BLOCK);
  localparam STEP_LOG = $clog2(FFT_N) - BLOCK_LOG;
  localparam TAG_W = 1 + FFT_IDX_W;
  localparam DATA_W = 2 * FFT_W;
  localparam SHIFTED_W = FFT_SUM_W - FFT_TW_FRAC;
  localparam [FFT_SUM_W-1:0] ROUND_HALF = 1 << (FFT_TW_FRAC - 1);
  localparam [FFT_SUM_W-1:0] ROUND_BELOW_HALF = ROUND_HALF - 1;
  localparam SPLIT = FFT_SUM_W / 2;
  localparam HIGH_W = FFT_SUM_W - SPLIT;

  wire [FFT_TW_INDEX_W-1:0] index;
  reg [FFT_TW_INDEX_W-1:0] index_q;
  wire [FFT_TW_MAG_W-1:0] rom_cos;
  wire [FFT_TW_MAG_W-1:0] rom_sin;
  reg [FFT_TW_MAG_W-1:0] cos_q;
  reg [FFT_TW_MAG_W-1:0] sin_q;
  reg [1:0] quadrant_q;
  wire [FFT_TW_MAG_W-1:0] re_mag;
  wire [FFT_TW_MAG_W-1:0] im_mag;
  wire re_negative;
  wire im_negative;
  reg signed [FFT_TW_W-1:0] w_re_q;
  reg signed [FFT_TW_W-1:0] w_im_q;
  reg [3*DATA_W-1:0] data_q;
  wire signed [FFT_W-1:0] x_re;
  wire signed [FFT_W-1:0] x_im;
  wire [FFT_PROD_W-1:0] re_re_sum;
  wire [FFT_PROD_W-1:0] re_re_carry;
  wire [FFT_PROD_W-1:0] im_im_sum;
  wire [FFT_PROD_W-1:0] im_im_carry;
  wire [FFT_PROD_W-1:0] re_im_sum;
  wire [FFT_PROD_W-1:0] re_im_carry;
  wire [FFT_PROD_W-1:0] im_re_sum;
  wire [FFT_PROD_W-1:0] im_re_carry;
  reg signed [FFT_PROD_W-1:0] re_re_q;
  reg signed [FFT_PROD_W-1:0] im_im_q;
  reg signed [FFT_PROD_W-1:0] re_im_q;
  reg signed [FFT_PROD_W-1:0] im_re_q;
  wire [FFT_SUM_W-1:0] re_re_wide;
  wire [FFT_SUM_W-1:0] im_im_flip;
  wire [FFT_SUM_W-1:0] re_im_wide;
  wire [FFT_SUM_W-1:0] im_re_wide;
  wire [SPLIT:0] diff_low;
  wire [HIGH_W-1:0] diff_high;
  wire [HIGH_W-1:0] diff_high_carry;
  wire [SPLIT:0] add_low;
  wire [HIGH_W-1:0] add_high;
  wire [HIGH_W-1:0] add_high_carry;
  reg signed [FFT_SUM_W-1:0] sum_re_q;
  reg signed [FFT_SUM_W-1:0] sum_im_q;
  wire [FFT_SUM_W-1:0] round_re;
  wire [FFT_SUM_W-1:0] round_im;
  // The fraction bits only carry the rounding into the word
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FFT_SUM_W-1:0] rounded_re;
  wire [FFT_SUM_W-1:0] rounded_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFTED_W-1:0] shifted_re;
  wire [SHIFTED_W-1:0] shifted_im;
  wire [FFT_W:0] sat_re;
  wire [FFT_W:0] sat_im;
  reg [FFT_TW_LAT*TAG_W-1:0] tag_q;
  wire [FFT_TW_LAT*TAG_W-1:0] tag_next;
  wire tag_valid_last;

  // Exponent
  generate
    if (RADIX2 != 0) begin : g_radix2
      assign index = tw_in_pos[FFT_IDX_W-1] ? {1'b0, tw_in_pos[FFT_IDX_W-2:0]} :
          {FFT_TW_INDEX_W{1'b0}};
    end else begin : g_pair
      wire k1;
      wire k2;
      wire [BLOCK_LOG-3:0] n;
      wire [BLOCK_LOG-1:0] exponent;

      assign k1 = tw_in_pos[BLOCK_LOG-1];
      assign k2 = tw_in_pos[BLOCK_LOG-2];
      assign n = tw_in_pos[BLOCK_LOG-3:0];
      assign exponent = (k1 ? {2'b00, n} : {BLOCK_LOG{1'b0}}) +
          (k2 ? {1'b0, n, 1'b0} : {BLOCK_LOG{1'b0}});

      if (STEP_LOG > 0) begin : g_step
        assign index = {exponent, {STEP_LOG{1'b0}}};
      end else begin : g_unit_step
        assign index = exponent;
      end
    end
  endgenerate

  always @(posedge clk_core) begin
    index_q <= index;
  end

  // Table
  kap_fft_twiddle_rom u_rom (
      .tw_addr(index_q[FFT_TW_ADDR_W-1:0]),
      .tw_cos (rom_cos),
      .tw_sin (rom_sin)
  );

  always @(posedge clk_core) begin
    cos_q <= rom_cos;
    sin_q <= rom_sin;
    quadrant_q <= index_q[FFT_TW_INDEX_W-1:FFT_TW_ADDR_W];
  end

  // Quadrant. The forward engine takes cos - j sin, the inverse cos + j sin.
  assign re_mag = quadrant_q[0] ? sin_q : cos_q;
  assign im_mag = quadrant_q[0] ? cos_q : sin_q;
  assign re_negative = quadrant_q[1] ^ quadrant_q[0];
  assign im_negative = INVERSE ? quadrant_q[1] : !quadrant_q[1];

  always @(posedge clk_core) begin
    w_re_q <= re_negative ? -$signed({1'b0, re_mag}) : $signed({1'b0, re_mag});
    w_im_q <= im_negative ? -$signed({1'b0, im_mag}) : $signed({1'b0, im_mag});
  end

  // Data waits for its twiddle
  always @(posedge clk_core) begin
    data_q <= {data_q[2*DATA_W-1:0], tw_in_re, tw_in_im};
  end

  assign x_re = data_q[3*DATA_W-1-:FFT_W];
  assign x_im = data_q[2*DATA_W+FFT_W-1-:FFT_W];

  // Products, carry-save and then added
  kap_fft_mul u_re_re (
      .clk_core (clk_core),
      .mul_x    (x_re),
      .mul_w    (w_re_q),
      .mul_sum  (re_re_sum),
      .mul_carry(re_re_carry)
  );

  kap_fft_mul u_im_im (
      .clk_core (clk_core),
      .mul_x    (x_im),
      .mul_w    (w_im_q),
      .mul_sum  (im_im_sum),
      .mul_carry(im_im_carry)
  );

  kap_fft_mul u_re_im (
      .clk_core (clk_core),
      .mul_x    (x_re),
      .mul_w    (w_im_q),
      .mul_sum  (re_im_sum),
      .mul_carry(re_im_carry)
  );

  kap_fft_mul u_im_re (
      .clk_core (clk_core),
      .mul_x    (x_im),
      .mul_w    (w_re_q),
      .mul_sum  (im_re_sum),
      .mul_carry(im_re_carry)
  );

  always @(posedge clk_core) begin
    re_re_q <= re_re_sum + re_re_carry;
    im_im_q <= im_im_sum + im_im_carry;
    re_im_q <= re_im_sum + re_im_carry;
    im_re_q <= im_re_sum + im_re_carry;
  end

  // Sums. We add each as a low half and a carry-selected high half, because
  // synthesis of the whole sequencer built the plain sum as one ripple chain
  // that missed the clock.
  assign re_re_wide = {re_re_q[FFT_PROD_W-1], re_re_q};
  assign im_im_flip = ~{im_im_q[FFT_PROD_W-1], im_im_q};
  assign re_im_wide = {re_im_q[FFT_PROD_W-1], re_im_q};
  assign im_re_wide = {im_re_q[FFT_PROD_W-1], im_re_q};
  assign diff_low = {1'b0, re_re_wide[SPLIT-1:0]} + {1'b0, im_im_flip[SPLIT-1:0]} + 1'b1;
  assign diff_high = re_re_wide[FFT_SUM_W-1:SPLIT] + im_im_flip[FFT_SUM_W-1:SPLIT];
  assign diff_high_carry = re_re_wide[FFT_SUM_W-1:SPLIT] + im_im_flip[FFT_SUM_W-1:SPLIT] + 1'b1;
  assign add_low = {1'b0, re_im_wide[SPLIT-1:0]} + {1'b0, im_re_wide[SPLIT-1:0]};
  assign add_high = re_im_wide[FFT_SUM_W-1:SPLIT] + im_re_wide[FFT_SUM_W-1:SPLIT];
  assign add_high_carry = re_im_wide[FFT_SUM_W-1:SPLIT] + im_re_wide[FFT_SUM_W-1:SPLIT] + 1'b1;

  always @(posedge clk_core) begin
    sum_re_q <= {diff_low[SPLIT] ? diff_high_carry : diff_high, diff_low[SPLIT-1:0]};
    sum_im_q <= {add_low[SPLIT] ? add_high_carry : add_high, add_low[SPLIT-1:0]};
  end

  // Rounding half away from zero. Words that reach a twiddle often have zero
  // low bits, so ties are common and rounding them up would bias the frame.
  assign round_re   = sum_re_q[FFT_SUM_W-1] ? ROUND_BELOW_HALF : ROUND_HALF;
  assign round_im   = sum_im_q[FFT_SUM_W-1] ? ROUND_BELOW_HALF : ROUND_HALF;
  assign rounded_re = sum_re_q + round_re;
  assign rounded_im = sum_im_q + round_im;
  assign shifted_re = rounded_re[FFT_SUM_W-1:FFT_TW_FRAC];
  assign shifted_im = rounded_im[FFT_SUM_W-1:FFT_TW_FRAC];

  // Saturation, returns {overflow, word}
  function [FFT_W:0] saturate;
    input [SHIFTED_W-1:0] value;
    reg overflow;
    begin
      overflow = ~(&value[SHIFTED_W-1:FFT_W-1]) && (|value[SHIFTED_W-1:FFT_W-1]);
      if (!overflow) begin
        saturate = {1'b0, value[FFT_W-1:0]};
      end else if (value[SHIFTED_W-1]) begin
        saturate = {1'b1, 1'b1, {(FFT_W - 1) {1'b0}}};
      end else begin
        saturate = {1'b1, 1'b0, {(FFT_W - 1) {1'b1}}};
      end
    end
  endfunction

  assign sat_re = saturate(shifted_re);
  assign sat_im = saturate(shifted_im);

  always @(posedge clk_core) begin
    tw_out_re <= sat_re[FFT_W-1:0];
    tw_out_im <= sat_im[FFT_W-1:0];
  end

  // Tag
  assign tag_next = {tag_q[(FFT_TW_LAT-1)*TAG_W-1:0], tw_in_valid, tw_in_pos};
  assign tag_valid_last = tag_q[(FFT_TW_LAT-1)*TAG_W+TAG_W-1];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      tag_q  <= {(FFT_TW_LAT * TAG_W) {1'b0}};
      tw_sat <= 1'b0;
    end else begin
      tag_q  <= tag_next;
      tw_sat <= tag_q[(FFT_TW_LAT-2)*TAG_W+TAG_W-1] && (sat_re[FFT_W] || sat_im[FFT_W]);
    end
  end

  assign tw_out_valid = tag_valid_last;
  assign tw_out_pos   = tag_q[(FFT_TW_LAT-1)*TAG_W+:FFT_IDX_W];

endmodule
