// Lane datapath, stages 4 to 8. Each lane picks its early, prompt, late and
// noise chips from the chip window, wipes the carrier off its sample, and the
// eight lanes are summed twice, once for the dump that closes in this block and
// once for the dump that stays open. Both sums saturate when they meet the
// accumulator word. The open sums are read in stage 6, so stage 7 can prepare
// the upper part of each accumulator word and stage 8 only adds the lower
// part and picks the upper one.
module kap_corr_lanes (
    clk_core,
    rst_core_n,
    half_s4,
    trig_index_s4,
    lane_new_s4,
    window_old_s4,
    window_new_s4,
    samples_s4,
    mask_close_s5,
    mask_open_s5,
    fresh_close_s5,
    fresh_open_s5,
    sums_s7,
    sums_close_s9,
    sums_open_s9
);

  `include "kap_defs.vh"
  `include "kap_cgen.vh"
  `include "kap_corr.vh"

  localparam WINDOW_W = KAP_CGEN_WIN_W + KAP_CGEN_NWIN_W;
  localparam TREES = 2 * CORR_SUMS;
  localparam PAIRS = KAP_LANES / 2;

  input wire clk_core;
  input wire rst_core_n;
  input wire [KAP_LANES*2-1:0] half_s4;
  input wire [KAP_LANES*CORR_TRIG_INDEX_W-1:0] trig_index_s4;
  input wire [KAP_LANES-1:0] lane_new_s4;
  input wire [WINDOW_W-1:0] window_old_s4;
  input wire [WINDOW_W-1:0] window_new_s4;
  input wire [KAP_BLK_W-1:0] samples_s4;
  input wire [KAP_LANES-1:0] mask_close_s5;
  input wire [KAP_LANES-1:0] mask_open_s5;
  input wire fresh_close_s5;
  input wire fresh_open_s5;
  input wire [CORR_SUMS_W-1:0] sums_s7;
  output reg [CORR_SUMS_W-1:0] sums_close_s9;
  output reg [CORR_SUMS_W-1:0] sums_open_s9;

  genvar lane;
  genvar sum;
  genvar pair;
  genvar tree;

  // Stage 5 and 6 registers
  reg [KAP_LANES*CORR_CHIPS-1:0] chips_s5;
  reg [KAP_LANES*CORR_CHIPS-1:0] chips_s6;
  reg [KAP_LANES*4*CORR_PRODUCT_W-1:0] products_s5;
  reg [KAP_LANES*4*CORR_WIPE_W-1:0] wipe_s6;

  generate
    for (lane = 0; lane < KAP_LANES; lane = lane + 1) begin : g_lane
      wire [WINDOW_W-1:0] window;
      wire [KAP_CGEN_WIN_W-1:0] win;
      wire [KAP_CGEN_NWIN_W-1:0] nwin;
      wire carry;
      wire half;
      wire [1:0] late_index;
      wire [1:0] prompt_index;
      wire [1:0] early_index;
      wire [CORR_TRIG_W-1:0] cosine;
      wire [CORR_TRIG_W-1:0] sine;
      wire signed [KAP_SAMPLE_W-1:0] sample_i;
      wire signed [KAP_SAMPLE_W-1:0] sample_q;
      wire signed [CORR_PRODUCT_W-1:0] i_cos;
      wire signed [CORR_PRODUCT_W-1:0] q_sin;
      wire signed [CORR_PRODUCT_W-1:0] q_cos;
      wire signed [CORR_PRODUCT_W-1:0] i_sin;

      // Chips: the window holds chips c-1 to c+2 of the lane's base chip c
      assign window = lane_new_s4[lane] ? window_new_s4 : window_old_s4;
      assign win = window[KAP_CGEN_WIN_W-1:0];
      assign nwin = window[WINDOW_W-1:KAP_CGEN_WIN_W];
      assign carry = half_s4[lane*2+1];
      assign half = half_s4[lane*2];
      assign late_index = {1'b0, carry} + {1'b0, half};
      assign prompt_index = {1'b0, carry} + 2'd1;
      assign early_index = late_index + 2'd1;

      // Carrier wipe-off products
      kap_corr_trig u_trig (
          .index (trig_index_s4[lane*CORR_TRIG_INDEX_W+:CORR_TRIG_INDEX_W]),
          .cosine(cosine),
          .sine  (sine)
      );

      assign sample_i = samples_s4[lane*2*KAP_SAMPLE_W+:KAP_SAMPLE_W];
      assign sample_q = samples_s4[lane*2*KAP_SAMPLE_W+KAP_SAMPLE_W+:KAP_SAMPLE_W];
      assign i_cos = sample_i * $signed(cosine);
      assign q_sin = sample_q * $signed(sine);
      assign q_cos = sample_q * $signed(cosine);
      assign i_sin = sample_i * $signed(sine);

      always @(posedge clk_core) begin
        chips_s5[lane*CORR_CHIPS+CORR_CHIP_P] <= win[prompt_index];
        chips_s5[lane*CORR_CHIPS+CORR_CHIP_E] <= win[early_index];
        chips_s5[lane*CORR_CHIPS+CORR_CHIP_L] <= win[late_index];
        chips_s5[lane*CORR_CHIPS+CORR_CHIP_N] <= nwin[{1'b0, carry}];
        products_s5[(lane*4+0)*CORR_PRODUCT_W+:CORR_PRODUCT_W] <= i_cos;
        products_s5[(lane*4+1)*CORR_PRODUCT_W+:CORR_PRODUCT_W] <= q_sin;
        products_s5[(lane*4+2)*CORR_PRODUCT_W+:CORR_PRODUCT_W] <= q_cos;
        products_s5[(lane*4+3)*CORR_PRODUCT_W+:CORR_PRODUCT_W] <= i_sin;
      end

      // Baseband and its negation, for a replica value of +1 or -1
      wire signed [CORR_WIPE_W-1:0] i_cos_wide;
      wire signed [CORR_WIPE_W-1:0] q_sin_wide;
      wire signed [CORR_WIPE_W-1:0] q_cos_wide;
      wire signed [CORR_WIPE_W-1:0] i_sin_wide;

      assign i_cos_wide = {
        products_s5[(lane*4+0+1)*CORR_PRODUCT_W-1],
        products_s5[(lane*4+0)*CORR_PRODUCT_W+:CORR_PRODUCT_W]
      };
      assign q_sin_wide = {
        products_s5[(lane*4+1+1)*CORR_PRODUCT_W-1],
        products_s5[(lane*4+1)*CORR_PRODUCT_W+:CORR_PRODUCT_W]
      };
      assign q_cos_wide = {
        products_s5[(lane*4+2+1)*CORR_PRODUCT_W-1],
        products_s5[(lane*4+2)*CORR_PRODUCT_W+:CORR_PRODUCT_W]
      };
      assign i_sin_wide = {
        products_s5[(lane*4+3+1)*CORR_PRODUCT_W-1],
        products_s5[(lane*4+3)*CORR_PRODUCT_W+:CORR_PRODUCT_W]
      };

      always @(posedge clk_core) begin
        chips_s6[lane*CORR_CHIPS+:CORR_CHIPS] <= chips_s5[lane*CORR_CHIPS+:CORR_CHIPS];
        wipe_s6[(lane*4+0)*CORR_WIPE_W+:CORR_WIPE_W] <= i_cos_wide + q_sin_wide;
        wipe_s6[(lane*4+1)*CORR_WIPE_W+:CORR_WIPE_W] <= q_cos_wide - i_sin_wide;
        wipe_s6[(lane*4+2)*CORR_WIPE_W+:CORR_WIPE_W] <= -i_cos_wide - q_sin_wide;
        wipe_s6[(lane*4+3)*CORR_WIPE_W+:CORR_WIPE_W] <= i_sin_wide - q_cos_wide;
      end
    end
  endgenerate

  // Routing and start flags down to the accumulator stage
  reg [KAP_LANES-1:0] mask_close_s6;
  reg [KAP_LANES-1:0] mask_open_s6;
  reg fresh_close_s6;
  reg fresh_open_s6;
  reg fresh_close_s7;
  reg fresh_open_s7;
  reg fresh_close_s8;
  reg fresh_open_s8;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      mask_close_s6  <= {KAP_LANES{1'b0}};
      mask_open_s6   <= {KAP_LANES{1'b0}};
      fresh_close_s6 <= 1'b0;
      fresh_open_s6  <= 1'b0;
      fresh_close_s7 <= 1'b0;
      fresh_open_s7  <= 1'b0;
      fresh_close_s8 <= 1'b0;
      fresh_open_s8  <= 1'b0;
    end else begin
      mask_close_s6  <= mask_close_s5;
      mask_open_s6   <= mask_open_s5;
      fresh_close_s6 <= fresh_close_s5;
      fresh_open_s6  <= fresh_open_s5;
      fresh_close_s7 <= fresh_close_s6;
      fresh_open_s7  <= fresh_open_s6;
      fresh_close_s8 <= fresh_close_s7;
      fresh_open_s8  <= fresh_open_s7;
    end
  end

  // Trees: tree t < CORR_SUMS is the closing sum t, the rest the open sums
  reg [TREES*PAIRS*CORR_PAIR_W-1:0] pairs_s7;
  reg [TREES*CORR_TREE_W-1:0] trees_s8;

  generate
    for (tree = 0; tree < TREES; tree = tree + 1) begin : g_tree
      localparam SUM = tree % CORR_SUMS;
      localparam CHIP = SUM / 2;
      localparam WIPE = SUM % 2;
      wire [KAP_LANES-1:0] mask;
      wire signed [CORR_PAIR_W-1:0] quad_low;
      wire signed [CORR_PAIR_W-1:0] quad_high;

      assign mask = (tree < CORR_SUMS) ? mask_close_s6 : mask_open_s6;

      // Replica sign, routing and the first adder level
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
        wire signed [CORR_WIPE_W-1:0] even;
        wire signed [CORR_WIPE_W-1:0] odd;

        assign even = !mask[2*pair] ? {CORR_WIPE_W{1'b0}} :
            chips_s6[(2*pair)*CORR_CHIPS+CHIP] ?
            wipe_s6[((2*pair)*4+2+WIPE)*CORR_WIPE_W+:CORR_WIPE_W] :
            wipe_s6[((2*pair)*4+WIPE)*CORR_WIPE_W+:CORR_WIPE_W];
        assign odd = !mask[2*pair+1] ? {CORR_WIPE_W{1'b0}} :
            chips_s6[(2*pair+1)*CORR_CHIPS+CHIP] ?
            wipe_s6[((2*pair+1)*4+2+WIPE)*CORR_WIPE_W+:CORR_WIPE_W] :
            wipe_s6[((2*pair+1)*4+WIPE)*CORR_WIPE_W+:CORR_WIPE_W];

        always @(posedge clk_core) begin
          pairs_s7[(tree*PAIRS+pair)*CORR_PAIR_W+:CORR_PAIR_W] <= even + odd;
        end
      end

      assign quad_low = $signed(
          pairs_s7[(tree*PAIRS+0)*CORR_PAIR_W+:CORR_PAIR_W]
      ) + $signed(
          pairs_s7[(tree*PAIRS+1)*CORR_PAIR_W+:CORR_PAIR_W]
      );
      assign quad_high = $signed(
          pairs_s7[(tree*PAIRS+2)*CORR_PAIR_W+:CORR_PAIR_W]
      ) + $signed(
          pairs_s7[(tree*PAIRS+3)*CORR_PAIR_W+:CORR_PAIR_W]
      );

      always @(posedge clk_core) begin
        trees_s8[tree*CORR_TREE_W+:CORR_TREE_W] <=
            {{(CORR_TREE_W - CORR_PAIR_W) {quad_low[CORR_PAIR_W-1]}}, quad_low} +
            {{(CORR_TREE_W - CORR_PAIR_W) {quad_high[CORR_PAIR_W-1]}}, quad_high};
      end
    end
  endgenerate

  // Saturating accumulation; a fresh dump starts from zero
  //
  // A tree word is CORR_TREE_W bits wide, so it moves the upper part of the
  // accumulator word by -1, 0 or +1. Stage 7 registers all three choices,
  // already clamped, with a flag for each step that saturates. A saturating
  // step keeps the upper part as it is (0x3ff or 0x400) and fills the lower
  // part with ones or zeros.
  localparam LOW_W = CORR_TREE_W;
  localparam HIGH_W = KAP_ACC_W - LOW_W;
  localparam [HIGH_W-1:0] HIGH_TOP = {1'b0, {(HIGH_W - 1) {1'b1}}};
  localparam [HIGH_W-1:0] HIGH_BOTTOM = {1'b1, {(HIGH_W - 1) {1'b0}}};

  generate
    for (sum = 0; sum < CORR_SUMS; sum = sum + 1) begin : g_sum
      wire [KAP_ACC_W-1:0] held;
      wire [HIGH_W-1:0] held_high;
      reg [LOW_W-1:0] low_s8;
      reg [HIGH_W-1:0] high_s8;
      reg [HIGH_W-1:0] high_up_s8;
      reg [HIGH_W-1:0] high_down_s8;
      reg top_s8;
      reg bottom_s8;
      wire [LOW_W-1:0] close_tree;
      wire [LOW_W-1:0] open_tree;

      assign held = sums_s7[sum*KAP_ACC_W+:KAP_ACC_W];
      assign held_high = held[KAP_ACC_W-1:LOW_W];

      always @(posedge clk_core) begin
        low_s8       <= held[LOW_W-1:0];
        high_s8      <= held_high;
        high_up_s8   <= (held_high == HIGH_TOP) ? held_high : held_high + 1'b1;
        high_down_s8 <= (held_high == HIGH_BOTTOM) ? held_high : held_high - 1'b1;
        top_s8       <= (held_high == HIGH_TOP);
        bottom_s8    <= (held_high == HIGH_BOTTOM);
      end

      assign close_tree = trees_s8[sum*CORR_TREE_W+:CORR_TREE_W];
      assign open_tree = trees_s8[(CORR_SUMS+sum)*CORR_TREE_W+:CORR_TREE_W];

      always @(posedge clk_core) begin
        sums_close_s9[sum*KAP_ACC_W+:KAP_ACC_W] <= fresh_close_s8 ? widen(close_tree) :
            accumulate(low_s8, high_s8, high_up_s8, high_down_s8, top_s8, bottom_s8, close_tree);
        sums_open_s9[sum*KAP_ACC_W+:KAP_ACC_W] <= fresh_open_s8 ? widen(open_tree) :
            accumulate(low_s8, high_s8, high_up_s8, high_down_s8, top_s8, bottom_s8, open_tree);
      end
    end
  endgenerate

  function [KAP_ACC_W-1:0] widen;
    input [LOW_W-1:0] word;
    begin
      widen = {{HIGH_W{word[LOW_W-1]}}, word};
    end
  endfunction

  function [KAP_ACC_W-1:0] accumulate;
    input [LOW_W-1:0] low;
    input [HIGH_W-1:0] high;
    input [HIGH_W-1:0] high_up;
    input [HIGH_W-1:0] high_down;
    input top;
    input bottom;
    input [LOW_W-1:0] word;
    reg [LOW_W:0] low_sum;
    reg up;
    reg down;
    reg clamp;
    begin
      low_sum = {1'b0, low} + {1'b0, word};
      up = low_sum[LOW_W] && !word[LOW_W-1];
      down = !low_sum[LOW_W] && word[LOW_W-1];
      clamp = (up && top) || (down && bottom);
      accumulate[KAP_ACC_W-1:LOW_W] = up ? high_up : down ? high_down : high;
      accumulate[LOW_W-1:0] = clamp ? {LOW_W{!word[LOW_W-1]}} : low_sum[LOW_W-1:0];
    end
  endfunction

endmodule
