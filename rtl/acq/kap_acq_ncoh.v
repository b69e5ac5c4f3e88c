// Inverse engine output side: magnitude squared, non-coherent sums and the
// peak search. Three buffers rotate between three roles: the bin being
// summed, the best bin of the code so far, and the published best bin of the
// last finished code, which the host can read. The last frame of each bin
// feeds the peak tracker as its sums are written; at the end of a code the
// best bin becomes the coarse result and the published buffer.
module kap_acq_ncoh (
    clk_core,
    rst_core_n,
    acq_new_request,
    acq_iv_push,
    acq_iv_tag,
    fft_inv_valid,
    fft_inv_first,
    fft_inv_index,
    fft_inv_re,
    fft_inv_im,
    acq_frame_done,
    acq_coarse_valid,
    acq_coarse,
    acq_pub_valid,
    acq_pub_code,
    acq_pub_bin,
    acq_pub_rd_en,
    acq_pub_rd_addr,
    acq_pub_rd_data
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FOLD_W = ACQ_FFT_W - 1;
  localparam DIGIT_W = 5;
  localparam TOP_W = FOLD_W - 3 * DIGIT_W;
  localparam SQUARES_W = 2 * FOLD_W;
  localparam CROSS_A_W = 4 * DIGIT_W + DIGIT_W + TOP_W;
  localparam CROSS_B_W = 2 * DIGIT_W + DIGIT_W + TOP_W;
  localparam CROSS_C_W = DIGIT_W + TOP_W;
  localparam FIX_W = FOLD_W + 1;
  localparam CROSS_A_LSB = SQUARES_W;
  localparam CROSS_B_LSB = CROSS_A_LSB + CROSS_A_W;
  localparam CROSS_C_LSB = CROSS_B_LSB + CROSS_B_W;
  localparam FIX_LSB = CROSS_C_LSB + CROSS_C_W;
  localparam PARTS_W = FIX_LSB + FIX_W;
  localparam TOTAL_W = ACQ_MAG_W + ACQ_MAG_SHIFT + 1;
  localparam LOW_W = 24;
  localparam HIGH_W = TOTAL_W - LOW_W;
  localparam [ACQ_IDX_W-1:0] INDEX_LAST = 11'd2047;
  localparam [ACQ_IDX_W-1:0] INDEX_WRAP1 = 11'd2046;
  localparam [ACQ_BUF_W-1:0] BUF0 = 2'd0;
  localparam [ACQ_BUF_W-1:0] BUF1 = 2'd1;
  localparam [ACQ_BUF_W-1:0] BUF2 = 2'd2;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_new_request;
  input wire acq_iv_push;
  input wire [ACQ_IV_W-1:0] acq_iv_tag;
  input wire fft_inv_valid;
  input wire fft_inv_first;
  input wire [ACQ_IDX_W-1:0] fft_inv_index;
  input signed [ACQ_FFT_W-1:0] fft_inv_re;
  input signed [ACQ_FFT_W-1:0] fft_inv_im;
  output reg acq_frame_done;
  output reg acq_coarse_valid;
  output wire [ACQ_CR_W-1:0] acq_coarse;
  output wire acq_pub_valid;
  output wire [ACQ_CODE_W-1:0] acq_pub_code;
  output wire [ACQ_CODE_W-1:0] acq_pub_bin;
  input wire acq_pub_rd_en;
  input wire [ACQ_IDX_W-1:0] acq_pub_rd_addr;
  output wire [ACQ_MAG_W-1:0] acq_pub_rd_data;

  wire unused_tag_full;
  wire unused_tag_empty;
  wire [ACQ_IV_W-1:0] tag_head;
  wire [ACQ_TAG_AW:0] unused_tag_level;
  wire [ACQ_FT_W-1:0] head_tag;
  wire head_first_ms;
  wire [ACQ_BUF_W-1:0] free_buf;

  // Bin context, taken at the first sample of each frame
  reg [ACQ_BUF_W-1:0] cur_buf;
  reg [ACQ_FT_W-1:0] bin_tag;
  reg [ACQ_EXP_W-1:0] bin_exp;

  // Buffer roles and the best bin of the code
  reg best_valid;
  reg [ACQ_BUF_W-1:0] best_buf;
  reg [ACQ_MAG_W-1:0] best_peak;
  reg [ACQ_MAG_W-1:0] best_second;
  reg [ACQ_IDX_W-1:0] best_index;
  reg [ACQ_CODE_W-1:0] best_bin;
  reg [ACQ_PHASE_W-1:0] best_word;
  reg pub_valid;
  reg [ACQ_BUF_W-1:0] pub_buf;
  reg [ACQ_CODE_W-1:0] pub_code;
  reg [ACQ_CODE_W-1:0] pub_bin;
  reg [ACQ_CR_W-1:0] coarse;

  // Stream stages
  reg valid_s0;
  reg [ACQ_IDX_W-1:0] index_s0;
  reg re_neg_s0;
  reg im_neg_s0;
  reg [FOLD_W-1:0] re_fold_s0;
  reg [FOLD_W-1:0] im_fold_s0;
  reg first_ms_s0;
  reg last_ms_s0;
  reg [ACQ_BUF_W-1:0] buf_s0;
  reg valid_s1;
  reg [ACQ_IDX_W-1:0] index_s1;
  reg [PARTS_W-1:0] re_parts_s1;
  reg [PARTS_W-1:0] im_parts_s1;
  reg first_ms_s1;
  reg last_ms_s1;
  reg [ACQ_BUF_W-1:0] buf_s1;
  reg valid_s2;
  reg [ACQ_IDX_W-1:0] index_s2;
  reg [TOTAL_W-1:0] sq_sum_s2;
  reg [TOTAL_W-1:0] sq_carry_s2;
  reg [ACQ_MAG_W-1:0] old_s2;
  reg last_ms_s2;
  reg [ACQ_BUF_W-1:0] buf_s2;
  reg valid_s3;
  reg [ACQ_IDX_W-1:0] index_s3;
  reg [LOW_W-ACQ_MAG_SHIFT-1:0] sum_low_s3;
  reg sum_carry_s3;
  reg [HIGH_W-1:0] sum_high_s3;
  reg [HIGH_W-1:0] sum_high_inc_s3;
  reg last_ms_s3;
  reg [ACQ_BUF_W-1:0] buf_s3;
  reg valid_s4;
  reg [ACQ_IDX_W-1:0] index_s4;
  reg first_s4;
  reg last_s4;
  reg wrap1_s4;
  reg low_s4;
  reg [2:0] left_s4;
  reg [ACQ_MAG_W-1:0] sum_s4;
  reg [ACQ_MAG_W-1:0] track_sum_s4;
  reg last_ms_s4;
  reg [ACQ_BUF_W-1:0] buf_s4;

  wire [5*TOTAL_W-1:0] re_terms;
  wire [5*TOTAL_W-1:0] im_terms;
  wire [2*TOTAL_W-1:0] tree_a;
  wire [2*TOTAL_W-1:0] tree_b;
  wire [2*TOTAL_W-1:0] tree_c;
  wire [2*TOTAL_W-1:0] tree_d;
  wire [2*TOTAL_W-1:0] tree_e;
  wire [2*TOTAL_W-1:0] tree_f;
  wire [2*TOTAL_W-1:0] tree_g;
  wire [2*TOTAL_W-1:0] tree_h;
  wire [2*TOTAL_W-1:0] with_old;
  wire [LOW_W:0] total_low;
  wire [HIGH_W-1:0] total_high;
  wire [HIGH_W-1:0] total_high_inc;
  wire [HIGH_W-1:0] sum_high;
  wire [ACQ_MAG_W-1:0] sum_next;
  wire unused_low_bits;
  wire [ACQ_MAG_W-1:0] rd_data0;
  wire [ACQ_MAG_W-1:0] rd_data1;
  wire [ACQ_MAG_W-1:0] rd_data2;
  reg [ACQ_BUF_W-1:0] rmw_buf_d;
  reg [ACQ_BUF_W-1:0] pub_buf_d;
  wire [ACQ_MAG_W-1:0] rmw_data;
  wire rmw_rd;
  wire host_rd;

  wire peak_done;
  wire [ACQ_MAG_W-1:0] peak_value;
  wire [ACQ_IDX_W-1:0] peak_index;
  wire [ACQ_MAG_W-1:0] peak_second;
  reg code_close;

  // Frame tags from the multiply stage
  kap_fifo #(
      .WIDTH (ACQ_IV_W),
      .DEPTH (ACQ_TAG_DEPTH),
      .ADDR_W(ACQ_TAG_AW)
  ) u_tags (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .clear    (1'b0),
      .push     (acq_iv_push),
      .push_data(acq_iv_tag),
      .full     (unused_tag_full),
      .pop      (fft_inv_valid && fft_inv_first),
      .pop_data (tag_head),
      .empty    (unused_tag_empty),
      .level    (unused_tag_level)
  );

  assign head_tag = tag_head[IV_TAG_LSB+:ACQ_FT_W];
  assign head_first_ms = head_tag[FT_FIRST_BIT];

  // A buffer that is neither the best nor the published one
  assign free_buf = pick_free(best_valid, best_buf, pub_valid, pub_buf);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      cur_buf <= BUF0;
      bin_tag <= {ACQ_FT_W{1'b0}};
      bin_exp <= {ACQ_EXP_W{1'b0}};
    end else if (fft_inv_valid && fft_inv_first) begin
      bin_tag <= head_tag;
      bin_exp <= tag_head[IV_EC_LSB+:ACQ_EXP_W];
      if (head_first_ms) begin
        cur_buf <= free_buf;
      end
    end
  end

  // Magnitude and read of the running sum
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      acq_frame_done <= 1'b0;
    end else begin
      valid_s0 <= fft_inv_valid;
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      acq_frame_done <= valid_s4 && last_s4;
    end
  end

  always @(posedge clk_core) begin
    index_s0 <= fft_inv_index;
    re_neg_s0 <= fft_inv_re[ACQ_FFT_W-1];
    im_neg_s0 <= fft_inv_im[ACQ_FFT_W-1];
    re_fold_s0 <= fft_inv_re[FOLD_W-1:0] ^ {FOLD_W{fft_inv_re[ACQ_FFT_W-1]}};
    im_fold_s0 <= fft_inv_im[FOLD_W-1:0] ^ {FOLD_W{fft_inv_im[ACQ_FFT_W-1]}};
    if (fft_inv_valid && fft_inv_first) begin
      first_ms_s0 <= head_first_ms;
      last_ms_s0 <= head_tag[FT_LAST_BIT];
      buf_s0 <= head_first_ms ? free_buf : cur_buf;
    end
    index_s1 <= index_s0;
    first_ms_s1 <= first_ms_s0;
    last_ms_s1 <= last_ms_s0;
    buf_s1 <= buf_s0;

    // Square terms, their carry-save sum, then the running sum in two halves
    re_parts_s1 <= square_parts(re_neg_s0, re_fold_s0);
    im_parts_s1 <= square_parts(im_neg_s0, im_fold_s0);
    sq_sum_s2 <= tree_h[0+:TOTAL_W];
    sq_carry_s2 <= tree_h[TOTAL_W+:TOTAL_W];
    sum_low_s3 <= total_low[LOW_W-1:ACQ_MAG_SHIFT];
    sum_carry_s3 <= total_low[LOW_W];
    sum_high_s3 <= total_high;
    sum_high_inc_s3 <= total_high_inc;

    index_s2 <= index_s1;
    old_s2 <= first_ms_s1 ? {ACQ_MAG_W{1'b0}} : rmw_data;
    last_ms_s2 <= last_ms_s1;
    buf_s2 <= buf_s1;
    index_s3 <= index_s2;
    last_ms_s3 <= last_ms_s2;
    buf_s3 <= buf_s2;
    index_s4 <= index_s3;

    // index_s4 fans out to every buffer, so its decodes are made from index_s3
    first_s4 <= (index_s3 == {ACQ_IDX_W{1'b0}});
    last_s4 <= (index_s3 == INDEX_LAST);
    wrap1_s4 <= (index_s3 == INDEX_WRAP1);
    low_s4 <= (index_s3 <= 11'd1);
    left_s4[0] <= (index_s3 >= 11'd2);
    left_s4[1] <= (index_s3 >= 11'd3);
    left_s4[2] <= (index_s3 >= 11'd4);
    sum_s4 <= sum_next;

    // The tracker's copy loads only with valid sums. Synthesis would merge an
    // exact copy back into sum_s4, whose bits also drive the three buffers.
    if (valid_s3) begin
      track_sum_s4 <= sum_next;
    end
    last_ms_s4 <= last_ms_s3;
    buf_s4 <= buf_s3;
  end

  // Ten terms to two
  assign re_terms = place_parts(re_parts_s1);
  assign im_terms = place_parts(im_parts_s1);
  assign tree_a = compress(re_terms[0+:TOTAL_W], re_terms[TOTAL_W+:TOTAL_W],
                           re_terms[2*TOTAL_W+:TOTAL_W]);
  assign tree_b = compress(re_terms[3*TOTAL_W+:TOTAL_W], re_terms[4*TOTAL_W+:TOTAL_W],
                           im_terms[0+:TOTAL_W]);
  assign tree_c = compress(im_terms[TOTAL_W+:TOTAL_W], im_terms[2*TOTAL_W+:TOTAL_W],
                           im_terms[3*TOTAL_W+:TOTAL_W]);
  assign tree_d = compress(tree_a[0+:TOTAL_W], tree_a[TOTAL_W+:TOTAL_W], tree_b[0+:TOTAL_W]);
  assign tree_e = compress(tree_b[TOTAL_W+:TOTAL_W], tree_c[0+:TOTAL_W], tree_c[TOTAL_W+:TOTAL_W]);
  assign tree_f = compress(tree_d[0+:TOTAL_W], tree_d[TOTAL_W+:TOTAL_W], tree_e[0+:TOTAL_W]);
  assign tree_g = compress(tree_f[0+:TOTAL_W], tree_f[TOTAL_W+:TOTAL_W], tree_e[TOTAL_W+:TOTAL_W]);
  assign tree_h = compress(tree_g[0+:TOTAL_W], tree_g[TOTAL_W+:TOTAL_W],
                           im_terms[4*TOTAL_W+:TOTAL_W]);

  // The old sum joins at 256 times its weight. Bits 39:8 of the 41-bit total
  // are then old + mag, and bit 40 means the sum saturates.
  assign with_old = compress(sq_sum_s2, sq_carry_s2,
                             {1'b0, old_s2, {ACQ_MAG_SHIFT{1'b0}}});
  assign total_low = {1'b0, with_old[0+:LOW_W]} + {1'b0, with_old[TOTAL_W+:LOW_W]};
  assign total_high = with_old[LOW_W+:HIGH_W] + with_old[TOTAL_W+LOW_W+:HIGH_W];
  assign total_high_inc = with_old[LOW_W+:HIGH_W] + with_old[TOTAL_W+LOW_W+:HIGH_W] + 1'b1;
  assign unused_low_bits = ^total_low[ACQ_MAG_SHIFT-1:0];

  // Upper half by the low carry, and saturation, both selected from flops
  assign sum_high = sum_carry_s3 ? sum_high_inc_s3 : sum_high_s3;
  assign sum_next = sum_high[HIGH_W-1] ? {ACQ_MAG_W{1'b1}} : {sum_high[HIGH_W-2:0], sum_low_s3};

  // Buffers: the running sum is read at s0 and written back at s4
  assign rmw_rd = valid_s0 && !first_ms_s0;

  always @(posedge clk_core) begin
    rmw_buf_d <= buf_s0;
    pub_buf_d <= pub_buf;
  end

  assign rmw_data = (rmw_buf_d == BUF0) ? rd_data0 : (rmw_buf_d == BUF1) ? rd_data1 : rd_data2;
  assign acq_pub_rd_data = !pub_valid ? {ACQ_MAG_W{1'b0}} :
      (pub_buf_d == BUF0) ? rd_data0 : (pub_buf_d == BUF1) ? rd_data1 : rd_data2;

  // Buffers keep 8 sums per row. The stream fetches a row when its first sum
  // reaches s0 and writes a row when its last sum leaves s4, four sums later,
  // so a fetch and a write never meet on one buffer. The host reads only the
  // published buffer, which no stream role holds, and touches no buffer while
  // none is published.
  assign host_rd = acq_pub_rd_en && pub_valid;

  kap_ram_rows #(
      .WIDTH (ACQ_MAG_W),
      .WORDS (ACQ_ROW_WORDS),
      .ROWS  (ACQ_ROWS),
      .ROW_W (ACQ_ROW_W),
      .WORD_W(ACQ_ROW_WORD_W)
  ) u_buf0 (
      .clk     (clk_core),
      .wr_en   (valid_s4 && (buf_s4 == BUF0)),
      .wr_row  (index_s4[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .wr_word (index_s4[ACQ_ROW_WORD_W-1:0]),
      .wr_data (sum_s4),
      .rd_en   ((rmw_rd && (buf_s0 == BUF0)) || (host_rd && (pub_buf == BUF0))),
      .rd_fetch(!(rmw_rd && (buf_s0 == BUF0))),
      .rd_row  ((rmw_rd && (buf_s0 == BUF0)) ? index_s0[ACQ_IDX_W-1:ACQ_ROW_WORD_W] :
                acq_pub_rd_addr[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .rd_word ((rmw_rd && (buf_s0 == BUF0)) ? index_s0[ACQ_ROW_WORD_W-1:0] :
                acq_pub_rd_addr[ACQ_ROW_WORD_W-1:0]),
      .rd_data (rd_data0)
  );

  kap_ram_rows #(
      .WIDTH (ACQ_MAG_W),
      .WORDS (ACQ_ROW_WORDS),
      .ROWS  (ACQ_ROWS),
      .ROW_W (ACQ_ROW_W),
      .WORD_W(ACQ_ROW_WORD_W)
  ) u_buf1 (
      .clk     (clk_core),
      .wr_en   (valid_s4 && (buf_s4 == BUF1)),
      .wr_row  (index_s4[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .wr_word (index_s4[ACQ_ROW_WORD_W-1:0]),
      .wr_data (sum_s4),
      .rd_en   ((rmw_rd && (buf_s0 == BUF1)) || (host_rd && (pub_buf == BUF1))),
      .rd_fetch(!(rmw_rd && (buf_s0 == BUF1))),
      .rd_row  ((rmw_rd && (buf_s0 == BUF1)) ? index_s0[ACQ_IDX_W-1:ACQ_ROW_WORD_W] :
                acq_pub_rd_addr[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .rd_word ((rmw_rd && (buf_s0 == BUF1)) ? index_s0[ACQ_ROW_WORD_W-1:0] :
                acq_pub_rd_addr[ACQ_ROW_WORD_W-1:0]),
      .rd_data (rd_data1)
  );

  kap_ram_rows #(
      .WIDTH (ACQ_MAG_W),
      .WORDS (ACQ_ROW_WORDS),
      .ROWS  (ACQ_ROWS),
      .ROW_W (ACQ_ROW_W),
      .WORD_W(ACQ_ROW_WORD_W)
  ) u_buf2 (
      .clk     (clk_core),
      .wr_en   (valid_s4 && (buf_s4 == BUF2)),
      .wr_row  (index_s4[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .wr_word (index_s4[ACQ_ROW_WORD_W-1:0]),
      .wr_data (sum_s4),
      .rd_en   ((rmw_rd && (buf_s0 == BUF2)) || (host_rd && (pub_buf == BUF2))),
      .rd_fetch(!(rmw_rd && (buf_s0 == BUF2))),
      .rd_row  ((rmw_rd && (buf_s0 == BUF2)) ? index_s0[ACQ_IDX_W-1:ACQ_ROW_WORD_W] :
                acq_pub_rd_addr[ACQ_IDX_W-1:ACQ_ROW_WORD_W]),
      .rd_word ((rmw_rd && (buf_s0 == BUF2)) ? index_s0[ACQ_ROW_WORD_W-1:0] :
                acq_pub_rd_addr[ACQ_ROW_WORD_W-1:0]),
      .rd_data (rd_data2)
  );

  // Peak of each bin's final sums
  kap_acq_peak u_peak (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .acq_valid     (valid_s4 && last_ms_s4),
      .acq_index     (index_s4),
      .acq_first     (first_s4),
      .acq_last      (last_s4),
      .acq_wrap1     (wrap1_s4),
      .acq_low       (low_s4),
      .acq_left      (left_s4),
      .acq_value     (track_sum_s4),
      .acq_done      (peak_done),
      .acq_peak      (peak_value),
      .acq_peak_index(peak_index),
      .acq_second    (peak_second)
  );

  // Best bin, then the code's result
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      best_valid <= 1'b0;
      best_buf <= BUF0;
      best_peak <= {ACQ_MAG_W{1'b0}};
      best_second <= {ACQ_MAG_W{1'b0}};
      best_index <= {ACQ_IDX_W{1'b0}};
      best_bin <= {ACQ_CODE_W{1'b0}};
      best_word <= {ACQ_PHASE_W{1'b0}};
      pub_valid <= 1'b0;
      pub_buf <= BUF1;
      pub_code <= {ACQ_CODE_W{1'b0}};
      pub_bin <= {ACQ_CODE_W{1'b0}};
      code_close <= 1'b0;
      coarse <= {ACQ_CR_W{1'b0}};
      acq_coarse_valid <= 1'b0;
    end else begin
      code_close <= 1'b0;
      acq_coarse_valid <= 1'b0;
      if (acq_new_request) begin
        best_valid <= 1'b0;
      end else if (peak_done) begin
        if (!best_valid || (peak_value > best_peak)) begin
          best_valid <= 1'b1;
          best_buf <= cur_buf;
          best_peak <= peak_value;
          best_second <= peak_second;
          best_index <= peak_index;
          best_bin <= bin_tag[FT_BIN_LSB+:ACQ_CODE_W];
          best_word <= bin_tag[FT_WORD_LSB+:ACQ_PHASE_W];
        end
        code_close <= bin_tag[FT_LAST_BIN_BIT];
      end else if (code_close) begin
        best_valid <= 1'b0;
        pub_valid <= 1'b1;
        pub_buf <= best_buf;
        pub_code <= bin_tag[FT_CODE_LSB+:ACQ_CODE_W];
        pub_bin <= best_bin;
        acq_coarse_valid <= 1'b1;
        coarse[CR_BIN_LSB+:ACQ_CODE_W] <= best_bin;
        coarse[CR_WORD_LSB+:ACQ_PHASE_W] <= best_word;
        coarse[CR_CODE_LSB+:ACQ_CODE_W] <= bin_tag[FT_CODE_LSB+:ACQ_CODE_W];
        coarse[CR_PEAK_LSB+:ACQ_MAG_W] <= best_peak;
        coarse[CR_SECOND_LSB+:ACQ_MAG_W] <= best_second;
        coarse[CR_TAU_LSB+:ACQ_IDX_W] <= best_index;
        coarse[CR_EC_LSB+:ACQ_EXP_W] <= bin_exp;
      end
    end
  end

  assign acq_coarse = coarse;
  assign acq_pub_valid = pub_valid;
  assign acq_pub_code = pub_code;
  assign acq_pub_bin = pub_bin;

  // The square of a 20-bit value v in digit products. A negative v arrives
  // folded to u = -v - 1 (its bits inverted), and v^2 = u^2 + 2u + 1. The
  // 5-bit digits of u give u^2 as ten small products, packed into five terms
  // whose fields do not overlap.
  function [PARTS_W-1:0] square_parts;
    input negative;
    input [FOLD_W-1:0] folded;
    reg [DIGIT_W-1:0] digit0;
    reg [DIGIT_W-1:0] digit1;
    reg [DIGIT_W-1:0] digit2;
    reg [TOP_W-1:0] digit3;
    reg [2*DIGIT_W-1:0] product00;
    reg [2*DIGIT_W-1:0] product11;
    reg [2*DIGIT_W-1:0] product22;
    reg [2*TOP_W-1:0] product33;
    reg [2*DIGIT_W-1:0] product01;
    reg [2*DIGIT_W-1:0] product02;
    reg [2*DIGIT_W-1:0] product12;
    reg [DIGIT_W+TOP_W-1:0] product03;
    reg [DIGIT_W+TOP_W-1:0] product13;
    reg [DIGIT_W+TOP_W-1:0] product23;
    begin
      digit0 = folded[0+:DIGIT_W];
      digit1 = folded[DIGIT_W+:DIGIT_W];
      digit2 = folded[2*DIGIT_W+:DIGIT_W];
      digit3 = folded[3*DIGIT_W+:TOP_W];
      product00 = digit0 * digit0;
      product11 = digit1 * digit1;
      product22 = digit2 * digit2;
      product33 = digit3 * digit3;
      product01 = digit0 * digit1;
      product02 = digit0 * digit2;
      product12 = digit1 * digit2;
      product03 = digit0 * digit3;
      product13 = digit1 * digit3;
      product23 = digit2 * digit3;
      square_parts = {folded & {FOLD_W{negative}}, negative, product03, product13, product02,
                      product23, product12, product01, product33, product22, product11,
                      product00};
    end
  endfunction

  // Fields of square_parts at their weights: the squares at 0, each cross
  // product doubled at 5(i + j), and 2u + 1
  function [5*TOTAL_W-1:0] place_parts;
    input [PARTS_W-1:0] parts;
    begin
      place_parts[0+:TOTAL_W] = {{(TOTAL_W - SQUARES_W) {1'b0}}, parts[0+:SQUARES_W]};
      place_parts[TOTAL_W+:TOTAL_W] =
          {{(TOTAL_W - CROSS_A_W) {1'b0}}, parts[CROSS_A_LSB+:CROSS_A_W]} << (DIGIT_W + 1);
      place_parts[2*TOTAL_W+:TOTAL_W] =
          {{(TOTAL_W - CROSS_B_W) {1'b0}}, parts[CROSS_B_LSB+:CROSS_B_W]} << (2 * DIGIT_W + 1);
      place_parts[3*TOTAL_W+:TOTAL_W] =
          {{(TOTAL_W - CROSS_C_W) {1'b0}}, parts[CROSS_C_LSB+:CROSS_C_W]} << (3 * DIGIT_W + 1);
      place_parts[4*TOTAL_W+:TOTAL_W] = {{(TOTAL_W - FIX_W) {1'b0}}, parts[FIX_LSB+:FIX_W]};
    end
  endfunction

  // Three vectors to a sum and a carry vector, in that order from bit 0
  function [2*TOTAL_W-1:0] compress;
    input [TOTAL_W-1:0] a;
    input [TOTAL_W-1:0] b;
    input [TOTAL_W-1:0] c;
    begin
      compress[0+:TOTAL_W] = a ^ b ^ c;
      compress[TOTAL_W+:TOTAL_W] = {(a[TOTAL_W-2:0] & b[TOTAL_W-2:0]) |
                                    (a[TOTAL_W-2:0] & c[TOTAL_W-2:0]) |
                                    (b[TOTAL_W-2:0] & c[TOTAL_W-2:0]), 1'b0};
    end
  endfunction

  function [ACQ_BUF_W-1:0] pick_free;
    input best_used;
    input [ACQ_BUF_W-1:0] best;
    input pub_used;
    input [ACQ_BUF_W-1:0] pub;
    begin
      if (!(best_used && (best == BUF0)) && !(pub_used && (pub == BUF0))) begin
        pick_free = BUF0;
      end else if (!(best_used && (best == BUF1)) && !(pub_used && (pub == BUF1))) begin
        pick_free = BUF1;
      end else begin
        pick_free = BUF2;
      end
    end
  endfunction

endmodule
