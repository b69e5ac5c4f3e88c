// Pulse blanker. Each step we take the magnitude of the new sample, compare it
// with the threshold and detect a pulse when enough of the last W samples were
// above it. The samples wait sixteen steps in the delay line, so a sample leaves
// zeroed when a detection falls from POST steps before it to PRE steps after it.
// The blanker also keeps its window sums, the adaptive threshold and the counts.
module kap_imf_blank (
    clk,
    rst_n,
    step,
    load,
    restart,
    window_end,
    filled,
    in_i,
    in_q,
    blank_en,
    hist_w,
    hist_n,
    pre,
    post,
    load_thr,
    thr,
    adapt,
    k_gain,
    win,
    limit,
    out_i,
    out_q,
    out_blank,
    thr_end,
    over_limit,
    blanked_window,
    pulses_window,
    blanked_total,
    pulses_total
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_imf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PAIR_W = 2 * IMF_SAMPLE_W;
  localparam LINE_W = IMF_DELAY * PAIR_W;
  localparam ABS_W = IMF_SAMPLE_W;
  localparam MAG16_W = IMF_MAG_W + 4;
  localparam COUNT_W = IMF_BLANK_WN_W;
  localparam MEAN_PROD_W = IMF_CLIP_SUM_W + IMF_K_W;
  localparam LIMIT_SCALED_W = IMF_LIMIT_W + (1 << IMF_WIN_W);
  localparam [IMF_BLANK_POST_W-1:0] SINCE_NONE = {IMF_BLANK_POST_W{1'b1}};
  localparam [IMF_BLANK_PRE_W-1:0] PRE_TOP = {IMF_BLANK_PRE_W{1'b1}};
  localparam [MEAN_PROD_W-1:0] MEAN_MAX = {{(MEAN_PROD_W - IMF_THR_W) {1'b0}}, IMF_THR_MAX};
  localparam [IMF_TOTAL_W-1:0] TOTAL_MAX = {IMF_TOTAL_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire step;
  input wire load;
  input wire restart;
  input wire window_end;
  input wire filled;
  input wire [IMF_SAMPLE_W-1:0] in_i;
  input wire [IMF_SAMPLE_W-1:0] in_q;
  input wire blank_en;
  input wire [IMF_BLANK_WN_W-1:0] hist_w;
  input wire [IMF_BLANK_WN_W-1:0] hist_n;
  input wire [IMF_BLANK_PRE_W-1:0] pre;
  input wire [IMF_BLANK_POST_W-1:0] post;
  input wire [IMF_THR_W-1:0] load_thr;
  input wire [IMF_THR_W-1:0] thr;
  input wire adapt;
  input wire [IMF_K_W-1:0] k_gain;
  input wire [IMF_WIN_W-1:0] win;
  input wire [IMF_LIMIT_W-1:0] limit;
  output wire [IMF_SAMPLE_W-1:0] out_i;
  output wire [IMF_SAMPLE_W-1:0] out_q;
  output wire out_blank;
  output wire [IMF_THR_W-1:0] thr_end;
  output wire over_limit;
  output reg [IMF_BCOUNT_W-1:0] blanked_window;
  output reg [IMF_BCOUNT_W-1:0] pulses_window;
  output reg [IMF_TOTAL_W-1:0] blanked_total;
  output reg [IMF_TOTAL_W-1:0] pulses_total;

  reg [IMF_THR_W-1:0] threshold;
  reg [IMF_HIST_W-2:0] above_hist;
  reg [IMF_HIST_W-1:0] det_hist;
  reg [IMF_BLANK_POST_W-1:0] since;
  reg [LINE_W-1:0] line;
  reg [IMF_CLIP_SUM_W-1:0] clip_sum;

  // Magnitude and threshold compare
  wire [IMF_THR_W-1:0] thr_now = load ? load_thr : threshold;
  wire [ABS_W-1:0] abs_i = in_i[IMF_SAMPLE_W-1] ? (~in_i + 1'b1) : in_i;
  wire [ABS_W-1:0] abs_q = in_q[IMF_SAMPLE_W-1] ? (~in_q + 1'b1) : in_q;
  wire [ABS_W-1:0] abs_max = (abs_i > abs_q) ? abs_i : abs_q;
  wire [ABS_W-1:0] abs_min = (abs_i > abs_q) ? abs_q : abs_i;
  wire [IMF_MAG_W-1:0] mag = {abs_max, 1'b0} + {1'b0, abs_min};
  wire [IMF_THR_W-1:0] mag16 = {{(IMF_THR_W - MAG16_W) {1'b0}}, mag, 4'b0000};
  wire above = mag16 > thr_now;
  wire [IMF_THR_W-1:0] clip = above ? thr_now : mag16;

  // Detection over the last W samples
  wire [IMF_HIST_W-1:0] above_window = {above_hist, above};
  wire [IMF_HIST_W-1:0] w_mask = ~({IMF_HIST_W{1'b1}} << hist_w);
  wire [IMF_HIST_W-1:0] above_in_w = above_window & w_mask;
  reg [COUNT_W-1:0] above_count;
  integer index;

  always @(*) begin
    above_count = {COUNT_W{1'b0}};
    for (index = 0; index < IMF_HIST_W; index = index + 1) begin
      above_count = above_count + {{(COUNT_W - 1) {1'b0}}, above_in_w[index]};
    end
  end

  wire det = blank_en && (above_count >= hist_n);
  wire pulse = det && !det_hist[0];

  // Blank decision for the sample leaving the line. Bit k of det_hist is the
  // detection of k + 1 steps ago, so the leaving sample's own step is the top
  // bit and the PRE steps after it are the bits below. Older detections are
  // covered by the count of steps since the last one that left the history.
  wire [IMF_BLANK_PRE_W-1:0] pre_skip = PRE_TOP - pre;
  wire [IMF_HIST_W-1:0] pre_mask = {IMF_HIST_W{1'b1}} << pre_skip;
  wire pre_hit = |(det_hist & pre_mask);
  wire post_hit = since < post;
  wire blank = filled && (pre_hit || post_hit);
  wire [PAIR_W-1:0] leaving = line[LINE_W-1-:PAIR_W];

  assign out_blank = blank;
  assign out_i = blank ? {IMF_SAMPLE_W{1'b0}} : leaving[IMF_SAMPLE_W-1:0];
  assign out_q = blank ? {IMF_SAMPLE_W{1'b0}} : leaving[PAIR_W-1:IMF_SAMPLE_W];

  // Histories and delay line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_hist <= {(IMF_HIST_W - 1) {1'b0}};
      det_hist <= {IMF_HIST_W{1'b0}};
      since <= SINCE_NONE;
      line <= {LINE_W{1'b0}};
    end else if (step) begin
      above_hist <= above_window[IMF_HIST_W-2:0];
      det_hist   <= {det_hist[IMF_HIST_W-2:0], det};
      if (det_hist[IMF_HIST_W-1]) begin
        since <= {IMF_BLANK_POST_W{1'b0}};
      end else if (since != SINCE_NONE) begin
        since <= since + 1'b1;
      end
      line <= {line[LINE_W-PAIR_W-1:0], in_q, in_i};
    end
  end

  // Window-end threshold
  wire [IMF_CLIP_SUM_W-1:0] clip_mean = clip_sum >> win;
  wire [MEAN_PROD_W-1:0] mean_scaled = (k_gain * clip_mean) >> 3;
  wire [IMF_THR_W-1:0] thr_grown = (mean_scaled > MEAN_MAX) ? IMF_THR_MAX
                                                                  : mean_scaled[IMF_THR_W-1:0];

  assign thr_end = (adapt && (thr_grown > thr)) ? thr_grown : thr;

  // Blanking limit of the window that ended
  wire [LIMIT_SCALED_W-1:0] blanked_scaled = {
    {(LIMIT_SCALED_W - IMF_BCOUNT_W - 8) {1'b0}}, blanked_window, 8'h00
  };
  wire [LIMIT_SCALED_W-1:0] limit_scaled = {{(LIMIT_SCALED_W - IMF_LIMIT_W) {1'b0}}, limit} << win;

  assign over_limit = blanked_scaled > limit_scaled;

  // Threshold and window sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold <= IMF_RESET_BLANK_THR[IMF_THR_LSB+:IMF_THR_W];
      clip_sum <= {IMF_CLIP_SUM_W{1'b0}};
      blanked_window <= {IMF_BCOUNT_W{1'b0}};
      pulses_window <= {IMF_BCOUNT_W{1'b0}};
    end else if (step) begin
      if (load) begin
        threshold <= load_thr;
      end else if (window_end) begin
        threshold <= thr_end;
      end
      clip_sum <= (restart ? {IMF_CLIP_SUM_W{1'b0}} : clip_sum)
          + {{(IMF_CLIP_SUM_W - IMF_THR_W) {1'b0}}, clip};
      blanked_window <= (restart ? {IMF_BCOUNT_W{1'b0}} : blanked_window) + blank;
      pulses_window <= (restart ? {IMF_BCOUNT_W{1'b0}} : pulses_window) + pulse;
    end
  end

  // Totals since reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blanked_total <= {IMF_TOTAL_W{1'b0}};
      pulses_total  <= {IMF_TOTAL_W{1'b0}};
    end else if (step) begin
      if (blank && (blanked_total != TOTAL_MAX)) begin
        blanked_total <= blanked_total + 1'b1;
      end
      if (pulse && (pulses_total != TOTAL_MAX)) begin
        pulses_total <= pulses_total + 1'b1;
      end
    end
  end

endmodule
