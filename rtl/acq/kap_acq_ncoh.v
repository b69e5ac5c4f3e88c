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

  localparam SQ_W = 2 * ACQ_FFT_W;
  localparam SUMSQ_W = SQ_W + 1;
  localparam HALF_W = ACQ_FFT_W / 2;
  localparam PART_W = ACQ_FFT_W + HALF_W + 1;
  localparam NC_W = ACQ_MAG_W + 1;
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
  reg signed [ACQ_FFT_W-1:0] re_s0;
  reg signed [ACQ_FFT_W-1:0] im_s0;
  reg first_ms_s0;
  reg last_ms_s0;
  reg [ACQ_BUF_W-1:0] buf_s0;
  reg valid_s1;
  reg [ACQ_IDX_W-1:0] index_s1;
  reg signed [PART_W-1:0] re_high_s1;
  reg signed [PART_W-1:0] re_low_s1;
  reg signed [PART_W-1:0] im_high_s1;
  reg signed [PART_W-1:0] im_low_s1;
  reg first_ms_s1;
  reg last_ms_s1;
  reg [ACQ_BUF_W-1:0] buf_s1;
  reg valid_s2;
  reg [ACQ_IDX_W-1:0] index_s2;
  reg signed [PART_W-1:0] high_s2;
  reg signed [PART_W-1:0] low_s2;
  reg [ACQ_MAG_W-1:0] old_s2;
  reg last_ms_s2;
  reg [ACQ_BUF_W-1:0] buf_s2;
  reg valid_s3;
  reg [ACQ_IDX_W-1:0] index_s3;
  reg [ACQ_MAG_W-1:0] mag_s3;
  reg [ACQ_MAG_W-1:0] old_s3;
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
  reg last_ms_s4;
  reg [ACQ_BUF_W-1:0] buf_s4;

  wire [SUMSQ_W-1:0] sumsq;
  wire signed [HALF_W:0] re_high;
  wire signed [HALF_W:0] re_low;
  wire signed [HALF_W:0] im_high;
  wire signed [HALF_W:0] im_low;
  wire unused_sumsq_bits;
  wire [NC_W-1:0] nc_sum;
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
    re_s0 <= fft_inv_re;
    im_s0 <= fft_inv_im;
    if (fft_inv_valid && fft_inv_first) begin
      first_ms_s0 <= head_first_ms;
      last_ms_s0 <= head_tag[FT_LAST_BIT];
      buf_s0 <= head_first_ms ? free_buf : cur_buf;
    end
    index_s1 <= index_s0;
    first_ms_s1 <= first_ms_s0;
    last_ms_s1 <= last_ms_s0;
    buf_s1 <= buf_s0;

    // Squares in half products, the halves summed, then the magnitude
    re_high_s1 <= re_s0 * re_high;
    re_low_s1 <= re_s0 * re_low;
    im_high_s1 <= im_s0 * im_high;
    im_low_s1 <= im_s0 * im_low;
    high_s2 <= re_high_s1 + im_high_s1;
    low_s2 <= re_low_s1 + im_low_s1;
    mag_s3 <= sumsq[ACQ_MAG_SHIFT+:ACQ_MAG_W];

    index_s2 <= index_s1;
    old_s2 <= first_ms_s1 ? {ACQ_MAG_W{1'b0}} : rmw_data;
    last_ms_s2 <= last_ms_s1;
    buf_s2 <= buf_s1;
    index_s3 <= index_s2;
    old_s3 <= old_s2;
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
    sum_s4 <= nc_sum[ACQ_MAG_W] ? {ACQ_MAG_W{1'b1}} : nc_sum[ACQ_MAG_W-1:0];
    last_ms_s4 <= last_ms_s3;
    buf_s4 <= buf_s3;
  end

  assign re_high = {re_s0[ACQ_FFT_W-1], re_s0[ACQ_FFT_W-1:HALF_W]};
  assign re_low = {1'b0, re_s0[HALF_W-1:0]};
  assign im_high = {im_s0[ACQ_FFT_W-1], im_s0[ACQ_FFT_W-1:HALF_W]};
  assign im_low = {1'b0, im_s0[HALF_W-1:0]};
  assign sumsq = {high_s2, {HALF_W{1'b0}}} + {{HALF_W{low_s2[PART_W-1]}}, low_s2};

  // The sum of two squares of 20-bit values stays below 2^39
  assign unused_sumsq_bits = ^{sumsq[SUMSQ_W-1], sumsq[ACQ_MAG_SHIFT-1:0]};
  assign nc_sum = {1'b0, old_s3} + {1'b0, mag_s3};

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
      .acq_value     (sum_s4),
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
