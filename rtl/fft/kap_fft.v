// Radix-2^2 single-path delay feedback FFT, one complex sample per cycle, for
// 2,048-point frames and 256-point frames. The forward engine decimates in
// frequency (natural order in, bit-reversed out) and the inverse engine is its
// transpose, decimating in time (bit-reversed in, natural out). Frames scale
// by a per-stage shift schedule given with the first sample, and every frame
// leaves after the same latency, whatever its size or the gaps around it.
module kap_fft #(
    parameter INVERSE   = 0,
    parameter HAS_SHORT = 1
) (
    clk_core,
    rst_core_n,
    fft_in_valid,
    fft_in_first,
    fft_in_short,
    fft_in_shift,
    fft_in_exp,
    fft_in_re,
    fft_in_im,
    fft_out_valid,
    fft_out_first,
    fft_out_short,
    fft_out_exp,
    fft_out_index,
    fft_out_re,
    fft_out_im,
    fft_sat,
    fft_sat_clear
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_fft.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire fft_in_valid;
  input wire fft_in_first;
  input wire fft_in_short;
  input wire [FFT_STAGES-1:0] fft_in_shift;
  input wire [FFT_EXP_W-1:0] fft_in_exp;
  input signed [FFT_W-1:0] fft_in_re;
  input signed [FFT_W-1:0] fft_in_im;
  output wire fft_out_valid;
  output reg fft_out_first;
  output reg fft_out_short;
  output reg [FFT_EXP_W-1:0] fft_out_exp;
  output wire [FFT_IDX_W-1:0] fft_out_index;
  output signed [FFT_W-1:0] fft_out_re;
  output signed [FFT_W-1:0] fft_out_im;
  output reg fft_sat;
  input wire fft_sat_clear;

  localparam LAST = FFT_STAGES - 1;
  localparam SHORT_SKIP = FFT_STAGES - FFT_STAGES_SHORT;
  localparam LAST_PAYLOAD_W = 1 + FFT_EXP_W;

  // Stage plan. The forward engine runs a radix-2 stage with a full twiddle,
  // then five radix-2^2 pairs; the inverse runs the same units in reverse.
  function integer stage_delay;
    input integer stage;
    begin
      stage_delay = INVERSE ? (1 << stage) : ((FFT_N / 2) >> stage);
    end
  endfunction

  function unit_is_twiddle;
    input integer stage;
    begin
      unit_is_twiddle = INVERSE ? (stage % 2 == 1) : (stage % 2 == 0);
    end
  endfunction

  function unit_is_radix2;
    input integer stage;
    begin
      unit_is_radix2 = INVERSE ? (stage == LAST - 1) : (stage == 0);
    end
  endfunction

  function integer unit_block;
    input integer stage;
    begin
      if (unit_is_radix2(stage)) begin
        unit_block = FFT_N;
      end else if (INVERSE) begin
        unit_block = stage_delay(stage) * (unit_is_twiddle(stage) ? 8 : 4);
      end else begin
        unit_block = stage_delay(stage) * (unit_is_twiddle(stage) ? 4 : 2);
      end
    end
  endfunction

  function integer unit_latency;
    input integer stage;
    begin
      if (stage == LAST) begin
        unit_latency = 0;
      end else begin
        unit_latency = unit_is_twiddle(stage) ? FFT_TW_LAT : FFT_ROT_LAT;
      end
    end
  endfunction

  // Cycles from fft_in_first to the stage's butterfly output
  function integer bf_out_point;
    input integer stage;
    integer point;
    integer j;
    begin
      point = FFT_IN_LAT;
      for (j = 0; j < stage; j = j + 1) begin
        point = point + stage_delay(j) + FFT_BF_LAT + FFT_SCALE_LAT + unit_latency(j);
      end
      bf_out_point = point + stage_delay(stage) + FFT_BF_LAT;
    end
  endfunction

  function [FFT_EXP_W-1:0] count_ones;
    input [FFT_STAGES-1:0] bits;
    integer j;
    begin
      count_ones = {FFT_EXP_W{1'b0}};
      for (j = 0; j < FFT_STAGES; j = j + 1) begin
        count_ones = count_ones + bits[j];
      end
    end
  endfunction

  // Input register and frame count
  wire frame_start;
  wire frame_short;
  reg in_valid_q;
  reg in_first_q;
  reg in_short_q;
  reg [FFT_IDX_W-1:0] in_pos_q;
  reg [FFT_STAGES-1:0] in_shift_q;
  reg [FFT_EXP_W-1:0] in_exp_q;
  reg signed [FFT_W-1:0] in_re_q;
  reg signed [FFT_W-1:0] in_im_q;
  wire in_last;

  assign frame_start = fft_in_valid && fft_in_first;
  assign frame_short = HAS_SHORT ? fft_in_short : 1'b0;
  assign in_last = (in_pos_q == (in_short_q ? FFT_LAST_SHORT : FFT_LAST_LONG));

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_short_q <= 1'b0;
      in_pos_q   <= {FFT_IDX_W{1'b0}};
      in_shift_q <= {FFT_STAGES{1'b0}};
      in_exp_q   <= {FFT_EXP_W{1'b0}};
    end else begin
      in_first_q <= frame_start;
      if (frame_start) begin
        in_valid_q <= 1'b1;
        in_short_q <= frame_short;
        in_pos_q   <= {FFT_IDX_W{1'b0}};
        in_shift_q <= fft_in_shift;
        in_exp_q   <= fft_in_exp;
      end else if (in_valid_q) begin
        in_pos_q <= in_pos_q + 1'b1;
        if (in_last) begin
          in_valid_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk_core) begin
    in_re_q <= fft_in_re;
    in_im_q <= fft_in_im;
  end

  // Shift bit of each pipeline stage for this frame
  wire [FFT_STAGES-1:0] stage_shift;
  wire [ FFT_EXP_W-1:0] exp_out;

  genvar stage;
  generate
    for (stage = 0; stage < FFT_STAGES; stage = stage + 1) begin : g_shift
      if (INVERSE ? (stage >= FFT_STAGES_SHORT) : (stage < SHORT_SKIP)) begin : g_long_only
        assign stage_shift[stage] = in_shift_q[stage] && !in_short_q;
      end else if (!INVERSE) begin : g_moved
        assign stage_shift[stage] = in_short_q ? in_shift_q[stage-SHORT_SKIP] : in_shift_q[stage];
      end else begin : g_same
        assign stage_shift[stage] = in_shift_q[stage];
      end
    end
  endgenerate

  assign exp_out = in_exp_q + count_ones(stage_shift);

  // Frame descriptors
  reg [FFT_TIME_W-1:0] time_now;
  reg [FFT_DESC_AW-1:0] desc_wr_ptr;
  reg [FFT_DESC_DEPTH-1:0] desc_valid;
  reg [FFT_DESC_DEPTH*FFT_TIME_W-1:0] desc_time;
  reg [FFT_DESC_DEPTH-1:0] desc_short;
  reg [FFT_DESC_DEPTH*FFT_STAGES-1:0] desc_shift;
  reg [FFT_DESC_DEPTH*FFT_EXP_W-1:0] desc_exp;
  wire desc_done;
  wire [FFT_DESC_AW-1:0] desc_done_index;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      time_now <= {FFT_TIME_W{1'b0}};
      desc_wr_ptr <= {FFT_DESC_AW{1'b0}};
      desc_valid <= {FFT_DESC_DEPTH{1'b0}};
      desc_time <= {(FFT_DESC_DEPTH * FFT_TIME_W) {1'b0}};
      desc_short <= {FFT_DESC_DEPTH{1'b0}};
      desc_shift <= {(FFT_DESC_DEPTH * FFT_STAGES) {1'b0}};
      desc_exp <= {(FFT_DESC_DEPTH * FFT_EXP_W) {1'b0}};
    end else begin
      time_now <= time_now + 1'b1;
      if (desc_done) begin
        desc_valid[desc_done_index] <= 1'b0;
      end
      if (in_first_q) begin
        desc_wr_ptr <= desc_wr_ptr + 1'b1;
        desc_valid[desc_wr_ptr] <= 1'b1;
        desc_time[desc_wr_ptr*FFT_TIME_W+:FFT_TIME_W] <= time_now;
        desc_short[desc_wr_ptr] <= in_short_q;
        desc_shift[desc_wr_ptr*FFT_STAGES+:FFT_STAGES] <= stage_shift;
        desc_exp[desc_wr_ptr*FFT_EXP_W+:FFT_EXP_W] <= exp_out;
      end
    end
  end

  // Line addresses. Each stage takes its address from a register of its own,
  // one cycle behind the stage before it. Free-running counters that all
  // start at reset would be equal, and synthesis would join them into one
  // register that drives the address pins of every line.
  reg [FFT_STAGES*FFT_LINE_W-1:0] line_addr;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      line_addr <= {(FFT_STAGES * FFT_LINE_W) {1'b0}};
    end else begin
      line_addr <= {line_addr[(FFT_STAGES-1)*FFT_LINE_W-1:0], time_now[FFT_LINE_W-1:0]};
    end
  end

  // Stage chain
  wire [FFT_STAGES-1:0] bf_in_valid;
  wire [FFT_STAGES*FFT_IDX_W-1:0] bf_in_pos;
  wire [FFT_STAGES*FFT_W-1:0] bf_in_re;
  wire [FFT_STAGES*FFT_W-1:0] bf_in_im;
  wire [2*FFT_STAGES-1:0] sat_event;
  wire last_first;
  wire last_short;
  wire [FFT_EXP_W-1:0] last_exp;
  wire [FFT_IDX_W-1:0] out_pos;

  assign bf_in_valid[0] = in_valid_q;
  assign bf_in_pos[FFT_IDX_W-1:0] = in_pos_q;
  assign bf_in_re[FFT_W-1:0] = in_re_q;
  assign bf_in_im[FFT_W-1:0] = in_im_q;

  generate
    for (stage = 0; stage < FFT_STAGES; stage = stage + 1) begin : g_stage
      localparam DELAY = stage_delay(stage);
      localparam BLOCK = unit_block(stage);
      // Descriptors are stamped at the input register and the tap registers
      // its hit. The inverse engine's first stage gets the shortest offset, 1,
      // which still finds its descriptor one cycle after it is written.
      localparam OFFSET = bf_out_point(stage) - FFT_IN_LAT - 1;
      localparam PAYLOAD_W = (stage == LAST) ? LAST_PAYLOAD_W : 1;

      wire [FFT_DESC_DEPTH*PAYLOAD_W-1:0] payload;
      // Only the last stage frees descriptors and marks the output frame
      /* verilator lint_off UNUSEDSIGNAL */
      wire tap_hit;
      wire [FFT_DESC_AW-1:0] tap_index;
      wire tap_first;
      wire tap_short;
      /* verilator lint_on UNUSEDSIGNAL */
      wire tap_valid;
      wire [FFT_IDX_W-1:0] tap_pos;
      wire [PAYLOAD_W-1:0] tap_payload;
      wire signed [FFT_RAW_W-1:0] bf_re;
      wire signed [FFT_RAW_W-1:0] bf_im;
      wire sc_valid;
      wire [FFT_IDX_W-1:0] sc_pos;
      wire signed [FFT_W-1:0] sc_re;
      wire signed [FFT_W-1:0] sc_im;

      // Descriptor payload seen by this stage
      genvar entry;
      for (entry = 0; entry < FFT_DESC_DEPTH; entry = entry + 1) begin : g_payload
        if (stage == LAST) begin : g_last
          assign payload[entry*PAYLOAD_W+:PAYLOAD_W] = {
            desc_exp[entry*FFT_EXP_W+:FFT_EXP_W], desc_shift[entry*FFT_STAGES+stage]
          };
        end else begin : g_shift_bit
          assign payload[entry] = desc_shift[entry*FFT_STAGES+stage];
        end
      end

      kap_fft_tap #(
          .OFFSET   (OFFSET),
          .PAYLOAD_W(PAYLOAD_W)
      ) u_tap (
          .clk_core    (clk_core),
          .rst_core_n  (rst_core_n),
          .time_now    (time_now),
          .desc_valid  (desc_valid),
          .desc_time   (desc_time),
          .desc_short  (desc_short),
          .desc_payload(payload),
          .tap_hit     (tap_hit),
          .tap_index   (tap_index),
          .tap_valid   (tap_valid),
          .tap_first   (tap_first),
          .tap_short   (tap_short),
          .tap_pos     (tap_pos),
          .tap_payload (tap_payload)
      );

      kap_fft_bf #(
          .DELAY(DELAY)
      ) u_bf (
          .clk_core   (clk_core),
          .rst_core_n (rst_core_n),
          .bf_line_addr(line_addr[stage*FFT_LINE_W+:FFT_LINE_W]),
          .bf_in_valid(bf_in_valid[stage]),
          .bf_in_pos  (bf_in_pos[stage*FFT_IDX_W+:FFT_IDX_W]),
          .bf_in_re   (bf_in_re[stage*FFT_W+:FFT_W]),
          .bf_in_im   (bf_in_im[stage*FFT_W+:FFT_W]),
          .bf_out_re  (bf_re),
          .bf_out_im  (bf_im)
      );

      kap_fft_scale u_scale (
          .clk_core    (clk_core),
          .rst_core_n  (rst_core_n),
          .sc_in_valid (tap_valid),
          .sc_in_pos   (tap_pos),
          .sc_in_halve (tap_payload[0]),
          .sc_in_re    (bf_re),
          .sc_in_im    (bf_im),
          .sc_out_valid(sc_valid),
          .sc_out_pos  (sc_pos),
          .sc_out_re   (sc_re),
          .sc_out_im   (sc_im),
          .sc_sat      (sat_event[2*stage])
      );

      if (stage == LAST) begin : g_output
        assign desc_done = tap_hit;
        assign desc_done_index = tap_index;
        assign last_first = tap_first;
        assign last_short = tap_short;
        assign last_exp = tap_payload[LAST_PAYLOAD_W-1:1];
        assign sat_event[2*stage+1] = 1'b0;
        assign fft_out_valid = sc_valid;
        assign out_pos = sc_pos;
        assign fft_out_re = sc_re;
        assign fft_out_im = sc_im;
      end else if (unit_is_twiddle(stage)) begin : g_twiddle
        kap_fft_twiddle #(
            .BLOCK  (BLOCK),
            .RADIX2 (unit_is_radix2(stage)),
            .INVERSE(INVERSE)
        ) u_twiddle (
            .clk_core    (clk_core),
            .rst_core_n  (rst_core_n),
            .tw_in_valid (sc_valid),
            .tw_in_pos   (sc_pos),
            .tw_in_re    (sc_re),
            .tw_in_im    (sc_im),
            .tw_out_valid(bf_in_valid[stage+1]),
            .tw_out_pos  (bf_in_pos[(stage+1)*FFT_IDX_W+:FFT_IDX_W]),
            .tw_out_re   (bf_in_re[(stage+1)*FFT_W+:FFT_W]),
            .tw_out_im   (bf_in_im[(stage+1)*FFT_W+:FFT_W]),
            .tw_sat      (sat_event[2*stage+1])
        );
      end else begin : g_rotate
        kap_fft_rot #(
            .BLOCK  (BLOCK),
            .INVERSE(INVERSE)
        ) u_rot (
            .clk_core     (clk_core),
            .rst_core_n   (rst_core_n),
            .rot_in_valid (sc_valid),
            .rot_in_pos   (sc_pos),
            .rot_in_re    (sc_re),
            .rot_in_im    (sc_im),
            .rot_out_valid(bf_in_valid[stage+1]),
            .rot_out_pos  (bf_in_pos[(stage+1)*FFT_IDX_W+:FFT_IDX_W]),
            .rot_out_re   (bf_in_re[(stage+1)*FFT_W+:FFT_W]),
            .rot_out_im   (bf_in_im[(stage+1)*FFT_W+:FFT_W]),
            .rot_sat      (sat_event[2*stage+1])
        );
      end
    end
  endgenerate

  // Output index, the bit-reversed position in the forward engine
  genvar bit_index;
  generate
    if (INVERSE) begin : g_natural
      assign fft_out_index = out_pos;
    end else begin : g_reversed
      wire [FFT_IDX_W-1:0] pos_reversed;
      wire [FFT_IDX_W-1:0] pos_reversed_short;

      for (bit_index = 0; bit_index < FFT_IDX_W; bit_index = bit_index + 1) begin : g_bit
        assign pos_reversed[bit_index] = out_pos[FFT_IDX_W-1-bit_index];
        if (bit_index < FFT_STAGES_SHORT) begin : g_short
          assign pos_reversed_short[bit_index] = out_pos[FFT_STAGES_SHORT-1-bit_index];
        end else begin : g_zero
          assign pos_reversed_short[bit_index] = 1'b0;
        end
      end

      assign fft_out_index = fft_out_short ? pos_reversed_short : pos_reversed;
    end
  endgenerate

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      fft_out_first <= 1'b0;
      fft_out_short <= 1'b0;
      fft_out_exp   <= {FFT_EXP_W{1'b0}};
    end else begin
      fft_out_first <= last_first;
      fft_out_short <= last_short;
      fft_out_exp   <= last_exp;
    end
  end

  // Sticky saturation. An event in the cycle of a clear wins.
  reg sat_any;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sat_any <= 1'b0;
      fft_sat <= 1'b0;
    end else begin
      sat_any <= |sat_event;
      fft_sat <= (fft_sat && !fft_sat_clear) || sat_any;
    end
  end

endmodule
