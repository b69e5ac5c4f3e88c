// Forward engine output side. A code FFT frame is rounded to a quarter,
// saturated to 16 bits and written into its half of the code spectrum RAM
// while the bits of every component's magnitude are OR-ed together; the bit
// length of that OR, which equals the bit length of the largest component,
// becomes the code exponent a few cycles after the frame. A correlation frame is
// multiplied by the conjugate spectrum of its code, shifted down by that
// exponent with rounding and saturated to the inverse engine's 20 bits. The
// products come from the FFT engine's carry-save multiplier, and the sums that
// finish them add a low half and a carry-selected high half.
module kap_acq_xspec (
    clk_core,
    rst_core_n,
    acq_fw_push,
    acq_fw_tag,
    fft_fwd_valid,
    fft_fwd_first,
    fft_fwd_short,
    fft_fwd_index,
    fft_fwd_re,
    fft_fwd_im,
    acq_inv_valid,
    acq_inv_first,
    acq_inv_re,
    acq_inv_im,
    acq_iv_push,
    acq_iv_tag,
    acq_code_done
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PROD_W = ACQ_FFT_W + ACQ_SPEC_W;
  localparam SUM_W = PROD_W + 1;
  localparam LOW_W = SUM_W / 2;
  localparam ROUND_W = SUM_W + 1;
  localparam Z_LOW_W = 19;
  localparam Z_HIGH_W = ROUND_W - Z_LOW_W;
  localparam ABS_W = ACQ_SPEC_W + 1;
  localparam [ACQ_IDX_W-1:0] COUNT_LAST = 11'd2047;
  localparam signed [ACQ_FFT_W-1:0] SPEC_MAX = 20'sd32767;
  localparam signed [ACQ_FFT_W-1:0] SPEC_MIN = -20'sd32768;
  localparam signed [ACQ_FFT_W-1:0] SPEC_HALF = 20'sd2;
  localparam signed [ROUND_W-1:0] OUT_MAX = 524287;
  localparam signed [ROUND_W-1:0] OUT_MIN = -524288;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_fw_push;
  input wire [ACQ_FW_W-1:0] acq_fw_tag;
  input wire fft_fwd_valid;
  input wire fft_fwd_first;
  input wire fft_fwd_short;
  input wire [ACQ_IDX_W-1:0] fft_fwd_index;
  input signed [ACQ_FFT_W-1:0] fft_fwd_re;
  input signed [ACQ_FFT_W-1:0] fft_fwd_im;
  output reg acq_inv_valid;
  output reg acq_inv_first;
  output reg signed [ACQ_FFT_W-1:0] acq_inv_re;
  output reg signed [ACQ_FFT_W-1:0] acq_inv_im;
  output reg acq_iv_push;
  output reg [ACQ_IV_W-1:0] acq_iv_tag;
  output reg acq_code_done;

  wire long_valid;
  wire long_first;
  wire unused_tag_full;
  wire unused_tag_empty;
  wire [ACQ_FW_W-1:0] tag_head;
  wire [ACQ_TAG_AW:0] unused_tag_level;
  wire frame_code_now;
  wire frame_buf_now;
  wire [ACQ_FT_W-1:0] frame_tag_now;
  wire [ACQ_EXP_W-1:0] frame_exp_now;

  // Frame context
  reg frame_code;
  reg frame_buf;
  reg [ACQ_FT_W-1:0] frame_tag;
  reg [ACQ_EXP_W-1:0] code_exp[0:1];
  reg [ACQ_EXP_W-1:0] frame_exp;
  reg [ACQ_EXP_W-1:0] exp_s1;
  reg [ACQ_EXP_W-1:0] exp_s2;
  reg [ACQ_EXP_W-1:0] exp_s3;
  reg [ACQ_EXP_W-1:0] exp_s4;

  // Code spectrum
  reg code_valid_s1;
  reg code_buf_s1;
  reg [ACQ_IDX_W-1:0] code_index_s1;
  reg [ACQ_IDX_W-1:0] code_count;
  reg code_last_s1;
  reg signed [ACQ_FFT_W-1:0] code_re_s1;
  reg signed [ACQ_FFT_W-1:0] code_im_s1;
  reg code_valid_s2;
  reg code_last_s2;
  reg code_buf_s2;
  reg [ACQ_IDX_W-1:0] code_index_s2;
  reg signed [ACQ_SPEC_W-1:0] spec_re;
  reg signed [ACQ_SPEC_W-1:0] spec_im;
  reg code_valid_s3;
  reg code_last_s3;
  reg code_buf_s3;
  reg [ACQ_SPEC_W-1:0] flip_re_s3;
  reg [ACQ_SPEC_W-1:0] flip_im_s3;
  reg neg_re_s3;
  reg neg_im_s3;
  reg code_valid_s4;
  reg code_last_s4;
  reg code_buf_s4;
  reg [ABS_W-1:0] abs_re_s4;
  reg [ABS_W-1:0] abs_im_s4;
  reg [ABS_W-1:0] code_bits;
  reg code_close_s3;
  reg code_close_s5;
  reg code_buf_s5;
  reg [ABS_W-1:0] code_bits_s5;

  wire signed [ACQ_FFT_W-1:0] quarter_re;
  wire signed [ACQ_FFT_W-1:0] quarter_im;
  wire [ABS_W-1:0] code_bits_now;

  // Multiply
  reg corr_valid_s1;
  reg corr_first_s1;
  reg signed [ACQ_FFT_W-1:0] x_re_s1;
  reg signed [ACQ_FFT_W-1:0] x_im_s1;
  reg corr_valid_s2;
  reg corr_first_s2;
  reg signed [ACQ_FFT_W-1:0] x_re_s2;
  reg signed [ACQ_FFT_W-1:0] x_im_s2;
  reg signed [ACQ_SPEC_W-1:0] c_re_s2;
  reg signed [ACQ_SPEC_W-1:0] c_im_s2;
  reg corr_valid_s3;
  reg corr_first_s3;
  wire [PROD_W-1:0] rr_sum_s3;
  wire [PROD_W-1:0] rr_carry_s3;
  wire [PROD_W-1:0] ii_sum_s3;
  wire [PROD_W-1:0] ii_carry_s3;
  wire [PROD_W-1:0] ir_sum_s3;
  wire [PROD_W-1:0] ir_carry_s3;
  wire [PROD_W-1:0] ri_sum_s3;
  wire [PROD_W-1:0] ri_carry_s3;
  reg corr_valid_s4;
  reg corr_first_s4;
  reg [PROD_W-1:0] rr_s4;
  reg [PROD_W-1:0] ii_s4;
  reg [PROD_W-1:0] ir_s4;
  reg [PROD_W-1:0] ri_s4;
  reg [ROUND_W-1:0] round_half_s4;
  reg corr_valid_s5;
  reg corr_first_s5;
  reg [Z_LOW_W:0] z_re_low_s5;
  reg [Z_HIGH_W-1:0] z_re_save_s5;
  reg [Z_HIGH_W-1:0] z_re_carry_s5;
  reg [Z_LOW_W:0] z_im_low_s5;
  reg [Z_HIGH_W-1:0] z_im_save_s5;
  reg [Z_HIGH_W-1:0] z_im_carry_s5;
  reg corr_valid_s6;
  reg corr_first_s6;
  reg signed [ROUND_W-1:0] z_re_s6;
  reg signed [ROUND_W-1:0] z_im_s6;
  reg [ACQ_EXP_W-1:0] exp_s5;
  reg [ACQ_EXP_W-1:0] exp_s6;

  wire [ACQ_SPEC_W*2-1:0] spec_rd_data;
  wire [ACQ_SPEC_W*2-1:0] spec_rd_data0;
  wire [ACQ_SPEC_W*2-1:0] spec_rd_data1;
  wire [ACQ_IDX_W-1:0] wr_position;
  wire [ACQ_IDX_W-1:0] rd_position;
  wire spec_rd;
  reg spec_rd_buf;
  wire signed [ACQ_SPEC_W-1:0] c_re;
  wire signed [ACQ_SPEC_W-1:0] c_im;
  // The top bit of each product's sum is the carry out of PROD_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] rr_total;
  wire [SUM_W-1:0] ii_total;
  wire [SUM_W-1:0] ir_total;
  wire [SUM_W-1:0] ri_total;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROUND_W-1:0] rr_wide;
  wire [ROUND_W-1:0] ii_wide;
  wire [ROUND_W-1:0] ir_wide;
  wire [ROUND_W-1:0] ri_flip;
  wire [ROUND_W-1:0] z_re_save;
  wire [ROUND_W-1:0] z_re_carry;
  wire [ROUND_W-1:0] z_im_save;
  wire [ROUND_W-1:0] z_im_carry;
  wire signed [ROUND_W-1:0] round_half;
  wire signed [ROUND_W-1:0] shifted_re;
  wire signed [ROUND_W-1:0] shifted_im;

  // Frame tags
  kap_fifo #(
      .WIDTH (ACQ_FW_W),
      .DEPTH (ACQ_TAG_DEPTH),
      .ADDR_W(ACQ_TAG_AW)
  ) u_tags (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .clear    (1'b0),
      .push     (acq_fw_push),
      .push_data(acq_fw_tag),
      .full     (unused_tag_full),
      .pop      (long_first),
      .pop_data (tag_head),
      .empty    (unused_tag_empty),
      .level    (unused_tag_level)
  );

  assign long_valid = fft_fwd_valid && !fft_fwd_short;
  assign long_first = long_valid && fft_fwd_first;
  assign frame_code_now = long_first ? tag_head[FW_CODE_BIT] : frame_code;
  assign frame_buf_now = long_first ? tag_head[FW_BUF_BIT] : frame_buf;
  assign frame_tag_now = long_first ? tag_head[FW_TAG_LSB+:ACQ_FT_W] : frame_tag;
  assign frame_exp_now = long_first ? code_exp[frame_buf_now] : frame_exp;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      frame_code <= 1'b0;
      frame_buf  <= 1'b0;
      frame_tag  <= {ACQ_FT_W{1'b0}};
      frame_exp  <= {ACQ_EXP_W{1'b0}};
    end else if (long_first) begin
      frame_code <= frame_code_now;
      frame_buf  <= frame_buf_now;
      frame_tag  <= frame_tag_now;
      frame_exp  <= frame_exp_now;
    end
  end

  // Code spectrum write and peak
  assign quarter_re = (code_re_s1 + SPEC_HALF) >>> ACQ_SPEC_SHIFT;
  assign quarter_im = (code_im_s1 + SPEC_HALF) >>> ACQ_SPEC_SHIFT;
  assign code_bits_now = code_bits | abs_re_s4 | abs_im_s4;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      code_valid_s1 <= 1'b0;
      code_last_s1 <= 1'b0;
      code_valid_s2 <= 1'b0;
      code_last_s2 <= 1'b0;
      code_count <= {ACQ_IDX_W{1'b0}};
      code_valid_s3 <= 1'b0;
      code_last_s3 <= 1'b0;
      code_bits <= {ABS_W{1'b0}};
      code_close_s3 <= 1'b0;
      code_valid_s4 <= 1'b0;
      code_last_s4 <= 1'b0;
      code_close_s5 <= 1'b0;
      code_exp[0] <= {ACQ_EXP_W{1'b0}};
      code_exp[1] <= {ACQ_EXP_W{1'b0}};
      acq_code_done <= 1'b0;
    end else begin
      code_valid_s1 <= long_valid && frame_code_now;
      code_last_s1  <= long_valid && frame_code_now && (code_count == COUNT_LAST);
      code_valid_s2 <= code_valid_s1;
      code_last_s2  <= code_last_s1;
      if (long_valid && frame_code_now) begin
        code_count <= long_first ? 11'd1 : code_count + 1'b1;
      end
      code_valid_s3 <= code_valid_s2;
      code_last_s3  <= code_last_s2;
      code_valid_s4 <= code_valid_s3;
      code_last_s4  <= code_last_s3;
      if (code_valid_s4) begin
        code_bits <= code_last_s4 ? {ABS_W{1'b0}} : code_bits_now;
      end

      // The exponent is written two cycles after acq_code_done. The code gap keeps the
      // code's first correlation frame well clear of that.
      code_close_s3 <= code_valid_s2 && code_last_s2;
      code_close_s5 <= code_valid_s4 && code_last_s4;
      if (code_close_s5) begin
        code_exp[code_buf_s5] <= bit_length(code_bits_s5);
      end
      acq_code_done <= code_close_s3;
    end
  end

  always @(posedge clk_core) begin
    code_buf_s1 <= frame_buf_now;
    code_index_s1 <= fft_fwd_index;
    code_re_s1 <= fft_fwd_re;
    code_im_s1 <= fft_fwd_im;
    code_buf_s2 <= code_buf_s1;
    code_index_s2 <= code_index_s1;
    spec_re <= sat16(quarter_re);
    spec_im <= sat16(quarter_im);
    code_buf_s3 <= code_buf_s2;
    code_buf_s4 <= code_buf_s3;
    code_buf_s5 <= code_buf_s4;
    code_bits_s5 <= code_bits_now;

    // Magnitudes in two steps: the sign bits also feed the spectrum RAM, so
    // only the inversion sits behind them
    flip_re_s3 <= spec_re ^ {ACQ_SPEC_W{spec_re[ACQ_SPEC_W-1]}};
    flip_im_s3 <= spec_im ^ {ACQ_SPEC_W{spec_im[ACQ_SPEC_W-1]}};
    neg_re_s3 <= spec_re[ACQ_SPEC_W-1];
    neg_im_s3 <= spec_im[ACQ_SPEC_W-1];
    abs_re_s4 <= {1'b0, flip_re_s3} + {{(ABS_W - 1) {1'b0}}, neg_re_s3};
    abs_im_s4 <= {1'b0, flip_im_s3} + {{(ABS_W - 1) {1'b0}}, neg_im_s3};
  end

  // Code spectrum, one single-port RAM per buffer. Both frame kinds leave the
  // forward engine in the same bit-reversed order, so the spectrum is kept in
  // arrival order, 8 words per row. A code frame writes one buffer while the
  // correlation frames read the other.
  assign wr_position = reverse_index(code_index_s2);
  assign rd_position = reverse_index(fft_fwd_index);
  assign spec_rd = long_valid && !frame_code_now;

  always @(posedge clk_core) begin
    if (spec_rd) begin
      spec_rd_buf <= frame_buf_now;
    end
  end

  kap_ram_rows #(
      .WIDTH (2 * ACQ_SPEC_W),
      .WORDS (ACQ_ROW_WORDS),
      .ROWS  (ACQ_ROWS),
      .ROW_W (ACQ_ROW_W),
      .WORD_W(ACQ_ROW_WORD_W)
  ) u_spectrum0 (
      .clk     (clk_core),
      .wr_en   (code_valid_s2 && !code_buf_s2),
      .wr_row  (wr_position[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .wr_word (wr_position[ACQ_ROW_WORD_W-1:0]),
      .wr_data ({spec_im, spec_re}),
      .rd_en   (spec_rd && !frame_buf_now),
      .rd_fetch(1'b0),
      .rd_row  (rd_position[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .rd_word (rd_position[ACQ_ROW_WORD_W-1:0]),
      .rd_data (spec_rd_data0)
  );

  kap_ram_rows #(
      .WIDTH (2 * ACQ_SPEC_W),
      .WORDS (ACQ_ROW_WORDS),
      .ROWS  (ACQ_ROWS),
      .ROW_W (ACQ_ROW_W),
      .WORD_W(ACQ_ROW_WORD_W)
  ) u_spectrum1 (
      .clk     (clk_core),
      .wr_en   (code_valid_s2 && code_buf_s2),
      .wr_row  (wr_position[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .wr_word (wr_position[ACQ_ROW_WORD_W-1:0]),
      .wr_data ({spec_im, spec_re}),
      .rd_en   (spec_rd && frame_buf_now),
      .rd_fetch(1'b0),
      .rd_row  (rd_position[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .rd_word (rd_position[ACQ_ROW_WORD_W-1:0]),
      .rd_data (spec_rd_data1)
  );

  assign spec_rd_data = spec_rd_buf ? spec_rd_data1 : spec_rd_data0;

  // Conjugate multiply
  assign c_re = spec_rd_data[0+:ACQ_SPEC_W];
  assign c_im = spec_rd_data[ACQ_SPEC_W+:ACQ_SPEC_W];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      corr_valid_s1 <= 1'b0;
      corr_first_s1 <= 1'b0;
      corr_valid_s2 <= 1'b0;
      corr_first_s2 <= 1'b0;
      corr_valid_s3 <= 1'b0;
      corr_first_s3 <= 1'b0;
      corr_valid_s4 <= 1'b0;
      corr_first_s4 <= 1'b0;
      corr_valid_s5 <= 1'b0;
      corr_first_s5 <= 1'b0;
      corr_valid_s6 <= 1'b0;
      corr_first_s6 <= 1'b0;
      acq_inv_valid <= 1'b0;
      acq_inv_first <= 1'b0;
      acq_iv_push   <= 1'b0;
    end else begin
      corr_valid_s1 <= long_valid && !frame_code_now;
      corr_first_s1 <= long_first && !frame_code_now;
      corr_valid_s2 <= corr_valid_s1;
      corr_first_s2 <= corr_first_s1;
      corr_valid_s3 <= corr_valid_s2;
      corr_first_s3 <= corr_first_s2;
      corr_valid_s4 <= corr_valid_s3;
      corr_first_s4 <= corr_first_s3;
      corr_valid_s5 <= corr_valid_s4;
      corr_first_s5 <= corr_first_s4;
      corr_valid_s6 <= corr_valid_s5;
      corr_first_s6 <= corr_first_s5;
      acq_inv_valid <= corr_valid_s6;
      acq_inv_first <= corr_first_s6;
      acq_iv_push   <= corr_first_s6;
    end
  end

  always @(posedge clk_core) begin
    x_re_s1 <= fft_fwd_re;
    x_im_s1 <= fft_fwd_im;
    exp_s1  <= frame_exp_now;
    exp_s2  <= exp_s1;
    exp_s3  <= exp_s2;
    exp_s4  <= exp_s3;
    exp_s5  <= exp_s4;
    exp_s6  <= exp_s5;

    // Spectrum word leaves the RAM's row select
    x_re_s2 <= x_re_s1;
    x_im_s2 <= x_im_s1;
    c_re_s2 <= c_re;
    c_im_s2 <= c_im;
  end

  // Carry-save products
  kap_fft_mul u_rr (
      .clk_core (clk_core),
      .mul_x    (x_re_s2),
      .mul_w    (c_re_s2),
      .mul_sum  (rr_sum_s3),
      .mul_carry(rr_carry_s3)
  );

  kap_fft_mul u_ii (
      .clk_core (clk_core),
      .mul_x    (x_im_s2),
      .mul_w    (c_im_s2),
      .mul_sum  (ii_sum_s3),
      .mul_carry(ii_carry_s3)
  );

  kap_fft_mul u_ir (
      .clk_core (clk_core),
      .mul_x    (x_im_s2),
      .mul_w    (c_re_s2),
      .mul_sum  (ir_sum_s3),
      .mul_carry(ir_carry_s3)
  );

  kap_fft_mul u_ri (
      .clk_core (clk_core),
      .mul_x    (x_re_s2),
      .mul_w    (c_im_s2),
      .mul_sum  (ri_sum_s3),
      .mul_carry(ri_carry_s3)
  );

  // The rows add up to each product modulo 2^PROD_W, which holds it whole
  assign rr_total = add_split({1'b0, rr_sum_s3}, {1'b0, rr_carry_s3}, 1'b0);
  assign ii_total = add_split({1'b0, ii_sum_s3}, {1'b0, ii_carry_s3}, 1'b0);
  assign ir_total = add_split({1'b0, ir_sum_s3}, {1'b0, ir_carry_s3}, 1'b0);
  assign ri_total = add_split({1'b0, ri_sum_s3}, {1'b0, ri_carry_s3}, 1'b0);
  assign rr_wide = {{(ROUND_W - PROD_W) {rr_s4[PROD_W-1]}}, rr_s4};
  assign ii_wide = {{(ROUND_W - PROD_W) {ii_s4[PROD_W-1]}}, ii_s4};
  assign ir_wide = {{(ROUND_W - PROD_W) {ir_s4[PROD_W-1]}}, ir_s4};
  assign ri_flip = ~{{(ROUND_W - PROD_W) {ri_s4[PROD_W-1]}}, ri_s4};

  // The conjugate product and its rounding half go into one carry-save step,
  // and the carry-propagate add is split at bit Z_LOW_W across s5. The one
  // that completes the negated ri enters at the free bit 0 of its carry word.
  assign z_re_save = rr_wide ^ ii_wide ^ round_half_s4;
  assign z_re_carry = carry_word(rr_wide, ii_wide, round_half_s4, 1'b0);
  assign z_im_save = ir_wide ^ ri_flip ^ round_half_s4;
  assign z_im_carry = carry_word(ir_wide, ri_flip, round_half_s4, 1'b1);

  always @(posedge clk_core) begin
    rr_s4 <= rr_total[PROD_W-1:0];
    ii_s4 <= ii_total[PROD_W-1:0];
    ir_s4 <= ir_total[PROD_W-1:0];
    ri_s4 <= ri_total[PROD_W-1:0];
    round_half_s4 <= round_half;

    // Conjugate product with rounding, low part
    z_re_low_s5 <= {1'b0, z_re_save[Z_LOW_W-1:0]} + {1'b0, z_re_carry[Z_LOW_W-1:0]};
    z_re_save_s5 <= z_re_save[ROUND_W-1:Z_LOW_W];
    z_re_carry_s5 <= z_re_carry[ROUND_W-1:Z_LOW_W];
    z_im_low_s5 <= {1'b0, z_im_save[Z_LOW_W-1:0]} + {1'b0, z_im_carry[Z_LOW_W-1:0]};
    z_im_save_s5 <= z_im_save[ROUND_W-1:Z_LOW_W];
    z_im_carry_s5 <= z_im_carry[ROUND_W-1:Z_LOW_W];

    // High part
    z_re_s6 <= {
      z_re_save_s5 + z_re_carry_s5 + {{(Z_HIGH_W - 1) {1'b0}}, z_re_low_s5[Z_LOW_W]},
      z_re_low_s5[Z_LOW_W-1:0]
    };
    z_im_s6 <= {
      z_im_save_s5 + z_im_carry_s5 + {{(Z_HIGH_W - 1) {1'b0}}, z_im_low_s5[Z_LOW_W]},
      z_im_low_s5[Z_LOW_W-1:0]
    };
  end

  assign round_half = (exp_s3 == {ACQ_EXP_W{1'b0}}) ? {ROUND_W{1'b0}} :
      ({{(ROUND_W - 1) {1'b0}}, 1'b1} <<< (exp_s3 - 1'b1));
  assign shifted_re = z_re_s6 >>> exp_s6;
  assign shifted_im = z_im_s6 >>> exp_s6;

  always @(posedge clk_core) begin
    acq_inv_re <= sat20(shifted_re);
    acq_inv_im <= sat20(shifted_im);
    acq_iv_tag <= {exp_s6, frame_tag};
  end

  function signed [ACQ_SPEC_W-1:0] sat16;
    input signed [ACQ_FFT_W-1:0] value;
    begin
      if (value > SPEC_MAX) begin
        sat16 = SPEC_MAX[ACQ_SPEC_W-1:0];
      end else if (value < SPEC_MIN) begin
        sat16 = SPEC_MIN[ACQ_SPEC_W-1:0];
      end else begin
        sat16 = value[ACQ_SPEC_W-1:0];
      end
    end
  endfunction

  function signed [ACQ_FFT_W-1:0] sat20;
    input signed [ROUND_W-1:0] value;
    begin
      if (value > OUT_MAX) begin
        sat20 = OUT_MAX[ACQ_FFT_W-1:0];
      end else if (value < OUT_MIN) begin
        sat20 = OUT_MIN[ACQ_FFT_W-1:0];
      end else begin
        sat20 = value[ACQ_FFT_W-1:0];
      end
    end
  endfunction

  // Carry word of a carry-save step, with carry_in in its free bit 0
  function [ROUND_W-1:0] carry_word;
    input [ROUND_W-1:0] a;
    input [ROUND_W-1:0] b;
    input [ROUND_W-1:0] c;
    input carry_in;
    begin
      carry_word = (((a & b) | (a & c) | (b & c)) << 1) | {{(ROUND_W - 1) {1'b0}}, carry_in};
    end
  endfunction

  // Sum of a low half and a carry-selected high half, modulo 2^SUM_W
  function [SUM_W-1:0] add_split;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input carry_in;
    reg [LOW_W:0] low;
    reg [SUM_W-LOW_W-1:0] high;
    reg [SUM_W-LOW_W-1:0] high_carry;
    begin
      low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + {{LOW_W{1'b0}}, carry_in};
      high = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W];
      high_carry = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W] + 1'b1;
      add_split = {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};
    end
  endfunction

  function [ACQ_EXP_W-1:0] bit_length;
    input [ABS_W-1:0] value;
    integer k;
    begin
      bit_length = {ACQ_EXP_W{1'b0}};
      for (k = 0; k < ABS_W; k = k + 1) begin
        if (value[k]) begin
          bit_length = k[ACQ_EXP_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function [ACQ_IDX_W-1:0] reverse_index;
    input [ACQ_IDX_W-1:0] index;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < ACQ_IDX_W; bit_index = bit_index + 1) begin
        reverse_index[bit_index] = index[ACQ_IDX_W-1-bit_index];
      end
    end
  endfunction

endmodule
