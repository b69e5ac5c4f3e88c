// Requantizer and gain control. Each step the stage-2 word is scaled by the
// gain (a table for the eighth-octave part, a shift for the octaves), rounded
// back to four bits and saturated. In automatic mode the gain follows the
// stages' engage and release jumps, or else keeps the mean output level in band.
module kap_imf_requant (
    clk,
    rst_n,
    step,
    restart,
    window_end,
    load_gain_set,
    load_gain,
    gain_auto,
    gain,
    band_low,
    band_high,
    win,
    engage1,
    release1,
    jump1,
    engage2,
    release2,
    jump2,
    in_i,
    in_q,
    out_i,
    out_q,
    sat_q,
    gain_end,
    level_end
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_imf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TABLE_W = 8;
  localparam SCALED_W = IMF_X_W + TABLE_W + 1;
  localparam OCTAVE_W = IMF_G_W - 3;
  localparam SHIFTED_W = SCALED_W + (1 << OCTAVE_W) - 1;
  localparam ROUND_SHIFT = 15;
  localparam ROUNDED_W = SHIFTED_W + 1;
  localparam Q_WIDE_W = ROUNDED_W - ROUND_SHIFT;
  localparam [ROUNDED_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam ABS_W = IMF_SAMPLE_W;
  localparam LEVEL_W = IMF_A_SUM_W + 4;
  localparam JUMP_W = 10;
  localparam GAIN_SUM_W = JUMP_W + 3;
  localparam [GAIN_SUM_W-1:0] GAIN_TOP = (1 << IMF_G_W) - 1;

  input wire clk;
  input wire rst_n;
  input wire step;
  input wire restart;
  input wire window_end;
  input wire load_gain_set;
  input wire [IMF_G_W-1:0] load_gain;
  input wire gain_auto;
  input wire [IMF_G_W-1:0] gain;
  input wire [IMF_BAND_W-1:0] band_low;
  input wire [IMF_BAND_W-1:0] band_high;
  input wire [IMF_WIN_W-1:0] win;
  input wire engage1;
  input wire release1;
  input signed [JUMP_W-1:0] jump1;
  input wire engage2;
  input wire release2;
  input signed [JUMP_W-1:0] jump2;
  input signed [IMF_X_W-1:0] in_i;
  input signed [IMF_X_W-1:0] in_q;
  output reg [IMF_SAMPLE_W-1:0] out_i;
  output reg [IMF_SAMPLE_W-1:0] out_q;
  output wire sat_q;
  output wire [IMF_G_W-1:0] gain_end;
  output wire [IMF_A16_W-1:0] level_end;

  reg [IMF_G_W-1:0] g;
  reg [IMF_A_SUM_W-1:0] level_sum;

  // Gain table: round(128 x 2^(i/8))
  wire [IMF_G_W-1:0] g_now = load_gain_set ? load_gain : g;
  reg [TABLE_W-1:0] fine_gain;

  always @(*) begin
    case (g_now[2:0])
      3'd0: fine_gain = 8'd128;
      3'd1: fine_gain = 8'd140;
      3'd2: fine_gain = 8'd152;
      3'd3: fine_gain = 8'd166;
      3'd4: fine_gain = 8'd181;
      3'd5: fine_gain = 8'd197;
      3'd6: fine_gain = 8'd215;
      default: fine_gain = 8'd235;
    endcase
  end

  // Scale, round, saturate
  wire [OCTAVE_W-1:0] octave = g_now[IMF_G_W-1:3];
  wire signed [TABLE_W:0] fine_signed = {1'b0, fine_gain};
  wire signed [SCALED_W-1:0] scaled_i = in_i * fine_signed;
  wire signed [SCALED_W-1:0] scaled_q = in_q * fine_signed;
  wire signed [SHIFTED_W-1:0] shifted_i = {{(SHIFTED_W - SCALED_W) {scaled_i[SCALED_W-1]}}, scaled_i} << octave;
  wire signed [SHIFTED_W-1:0] shifted_q = {{(SHIFTED_W - SCALED_W) {scaled_q[SCALED_W-1]}}, scaled_q} << octave;

  // The fraction bits fall to the rounding shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ROUNDED_W-1:0] rounded_i = {shifted_i[SHIFTED_W-1], shifted_i} + ROUND_HALF;
  wire signed [ROUNDED_W-1:0] rounded_q = {shifted_q[SHIFTED_W-1], shifted_q} + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IMF_SAMPLE_W-1:0] q_i;
  wire [IMF_SAMPLE_W-1:0] q_q;
  wire q_i_clamped;
  wire q_q_clamped;

  kap_imf_sat #(
      .IN_W (Q_WIDE_W),
      .OUT_W(IMF_SAMPLE_W)
  ) u_q_i (
      .value  (rounded_i[ROUNDED_W-1:ROUND_SHIFT]),
      .result (q_i),
      .clamped(q_i_clamped)
  );

  kap_imf_sat #(
      .IN_W (Q_WIDE_W),
      .OUT_W(IMF_SAMPLE_W)
  ) u_q_q (
      .value  (rounded_q[ROUNDED_W-1:ROUND_SHIFT]),
      .result (q_q),
      .clamped(q_q_clamped)
  );

  assign sat_q = q_i_clamped || q_q_clamped;

  // Output level, whether or not the select uses q
  wire [ABS_W-1:0] abs_i = q_i[IMF_SAMPLE_W-1] ? (~q_i + 1'b1) : q_i;
  wire [ABS_W-1:0] abs_q = q_q[IMF_SAMPLE_W-1] ? (~q_q + 1'b1) : q_q;
  wire [  ABS_W:0] abs_sum = abs_i + abs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_i <= {IMF_SAMPLE_W{1'b0}};
      out_q <= {IMF_SAMPLE_W{1'b0}};
      level_sum <= {IMF_A_SUM_W{1'b0}};
    end else if (step) begin
      out_i <= q_i;
      out_q <= q_q;
      level_sum <= (restart ? {IMF_A_SUM_W{1'b0}} : level_sum)
          + {{(IMF_A_SUM_W - ABS_W - 1) {1'b0}}, abs_sum};
    end
  end

  // Window-end gain
  wire [LEVEL_W-1:0] level = {level_sum, 4'b0000} >> win;
  wire stage_moved = engage1 || release1 || engage2 || release2;
  wire signed [JUMP_W-1:0] move1 = engage1 ? jump1 : release1 ? -jump1 : {JUMP_W{1'b0}};
  wire signed [JUMP_W-1:0] move2 = engage2 ? jump2 : release2 ? -jump2 : {JUMP_W{1'b0}};
  wire signed [GAIN_SUM_W-1:0] jumped = {{(GAIN_SUM_W - IMF_G_W) {1'b0}}, g}
      + {{(GAIN_SUM_W - JUMP_W) {move1[JUMP_W-1]}}, move1}
      + {{(GAIN_SUM_W - JUMP_W) {move2[JUMP_W-1]}}, move2};
  wire [IMF_G_W-1:0] jumped_clamped = jumped[GAIN_SUM_W-1] ? {IMF_G_W{1'b0}} : (jumped > $signed(
      GAIN_TOP
  )) ? GAIN_TOP[IMF_G_W-1:0] : jumped[IMF_G_W-1:0];
  wire band_up = level < {{(LEVEL_W - IMF_BAND_W) {1'b0}}, band_low};
  wire band_down = level > {{(LEVEL_W - IMF_BAND_W) {1'b0}}, band_high};
  wire [IMF_G_W-1:0] banded = (band_up && (g != GAIN_TOP[IMF_G_W-1:0])) ? g + 1'b1
                            : (band_down && (g != {IMF_G_W{1'b0}})) ? g - 1'b1 : g;

  assign gain_end  = !gain_auto ? gain : stage_moved ? jumped_clamped : banded;
  assign level_end = level[IMF_A16_W-1:0];

  // Gain register: window end first, then a load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g <= IMF_RESET_GAIN[IMF_GAIN_G_LSB+:IMF_G_W];
    end else if (step) begin
      if (load_gain_set) begin
        g <= load_gain;
      end else if (window_end) begin
        g <= gain_end;
      end
    end
  end

endmodule
