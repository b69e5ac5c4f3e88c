// One complex adaptive notch stage. Each step the zero z predicts the input
// from the state y1, the prediction error e is the filtered sample, and z moves
// along e times conj(y1) with a step scaled by MU, 2M and the input power
// exponent. We keep z as the top bits of a wider accumulator za, so the small
// steps of a large M and MU add up. Blanked samples coast. The stage also sums
// its input and output powers over the window and, at the window end, decides
// whether it is engaged.
module kap_imf_notch (
    clk,
    rst_n,
    step,
    restart,
    window_end,
    mode,
    m_shift,
    mu_shift,
    start,
    stop,
    start_z,
    mode_active,
    hold_limit,
    ratio_on,
    ratio_off,
    win,
    in_i,
    in_q,
    in_blank,
    in_filtered,
    out_i,
    out_q,
    out_blank,
    out_filtered,
    z_now,
    power_in,
    power_out,
    engaged_end,
    engage_event,
    release_event,
    gain_jump,
    sat_z,
    sat_y,
    sat_e
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_imf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ZY_W = IMF_Z_W + IMF_Y_W + 1;
  localparam W_W = ZY_W - IMF_Z_FRAC;
  localparam Y_SUM_W = W_W + 2;
  localparam E_DIFF_W = W_W + 1;
  localparam P_W = IMF_X_W + IMF_Y_W + 1;
  localparam P_WIDE_W = P_W + IMF_ZA_FRAC;
  localparam Z_SUM_W = P_WIDE_W + 1;
  localparam SHIFT_W = 7;
  localparam SQUARE_W = 2 * IMF_X_W;
  localparam Z_POWER_W = 2 * IMF_Z_W;
  localparam [Z_POWER_W-1:0] UNIT_POWER = 1 << (2 * IMF_Z_FRAC);
  localparam RATIO_PROD_W = IMF_POW_SUM_W + IMF_RATIO_W;
  localparam LOG_W = 9;
  localparam JUMP_W = LOG_W + 1;
  localparam EXP_W = 6;
  localparam HOLD_W = IMF_NCFG_H_W;
  localparam ZA_EXTRA = IMF_ZA_W - IMF_Z_W;

  input wire clk;
  input wire rst_n;
  input wire step;
  input wire restart;
  input wire window_end;
  input wire [IMF_MODE_W-1:0] mode;
  input wire [IMF_NCFG_M_W-1:0] m_shift;
  input wire [IMF_NCFG_MU_W-1:0] mu_shift;
  input wire start;
  input wire stop;
  input wire [2*IMF_Z_W-1:0] start_z;
  input wire [IMF_MODE_W-1:0] mode_active;
  input wire [HOLD_W-1:0] hold_limit;
  input wire [IMF_RATIO_W-1:0] ratio_on;
  input wire [IMF_RATIO_W-1:0] ratio_off;
  input wire [IMF_WIN_W-1:0] win;
  input signed [IMF_X_W-1:0] in_i;
  input signed [IMF_X_W-1:0] in_q;
  input wire in_blank;
  input wire in_filtered;
  output reg signed [IMF_X_W-1:0] out_i;
  output reg signed [IMF_X_W-1:0] out_q;
  output reg out_blank;
  output reg out_filtered;
  output wire [2*IMF_Z_W-1:0] z_now;
  output wire [IMF_POW_W-1:0] power_in;
  output wire [IMF_POW_W-1:0] power_out;
  output wire engaged_end;
  output wire engage_event;
  output wire release_event;
  output signed [JUMP_W-1:0] gain_jump;
  output wire sat_z;
  output wire sat_y;
  output wire sat_e;

  reg signed [IMF_ZA_W-1:0] za_i;
  reg signed [IMF_ZA_W-1:0] za_q;
  reg signed [IMF_Y_W-1:0] y_i;
  reg signed [IMF_Y_W-1:0] y_q;
  reg [IMF_PEXP_W-1:0] pexp;
  reg [HOLD_W-1:0] hold;
  reg engaged;
  reg [IMF_POW_SUM_W-1:0] sum_in;
  reg [IMF_POW_SUM_W-1:0] sum_out;

  // Leading one of a window sum: 0 for 0
  function [EXP_W-1:0] leading_one;
    input [IMF_POW_SUM_W-1:0] value;
    integer bit_index;
    begin
      leading_one = {EXP_W{1'b0}};
      for (bit_index = 0; bit_index < IMF_POW_SUM_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[EXP_W-1:0];
        end
      end
    end
  endfunction

  // Log in eighths of an octave: the exponent, then the three bits below the
  // leading one
  function [LOG_W-1:0] log_eighths;
    input [IMF_POW_SUM_W-1:0] value;
    reg [EXP_W-1:0] exponent;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [IMF_POW_SUM_W-1:0] normal;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      exponent = leading_one(value);
      normal = value << (IMF_POW_SUM_W - 1 - exponent);
      log_eighths = {exponent, normal[IMF_POW_SUM_W-2-:3]};
    end
  endfunction

  // State at this step: a load that turns the stage on or off restarts it
  wire signed [IMF_ZA_W-1:0] za_i_now = start ? {start_z[IMF_Z_W-1:0], {ZA_EXTRA{1'b0}}}
                                      : stop ? {IMF_ZA_W{1'b0}} : za_i;
  wire signed [IMF_ZA_W-1:0] za_q_now = start ? {start_z[2*IMF_Z_W-1:IMF_Z_W], {ZA_EXTRA{1'b0}}}
                                      : stop ? {IMF_ZA_W{1'b0}} : za_q;
  wire signed [IMF_Z_W-1:0] z_i_now = za_i_now[IMF_ZA_W-1:ZA_EXTRA];
  wire signed [IMF_Z_W-1:0] z_q_now = za_q_now[IMF_ZA_W-1:ZA_EXTRA];
  wire signed [IMF_Y_W-1:0] y_i_now = (start || stop) ? {IMF_Y_W{1'b0}} : y_i;
  wire signed [IMF_Y_W-1:0] y_q_now = (start || stop) ? {IMF_Y_W{1'b0}} : y_q;
  wire [IMF_PEXP_W-1:0] pexp_now = start ? IMF_PEXP_INIT : pexp;
  wire engaged_now = (mode == IMF_MODE_FORCED) || ((mode == IMF_MODE_AUTO) && engaged);
  wire adapting = (mode != IMF_MODE_OFF) && !in_blank;

  // Power limit of the next zero: the unit circle (2^28), or just below the
  // power of the current zero when that is larger. It comes from the current
  // zero alone, so only one compare waits for the update.
  wire [Z_POWER_W-1:0] z_power = z_i_now * z_i_now + z_q_now * z_q_now;
  wire [Z_POWER_W-1:0] z_limit = (z_power > UNIT_POWER) ? z_power : UNIT_POWER;

  // Prediction; the low product bits fall to the shift by 14
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ZY_W-1:0] zy_i = z_i_now * y_i_now - z_q_now * y_q_now;
  wire signed [ZY_W-1:0] zy_q = z_i_now * y_q_now + z_q_now * y_i_now;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [W_W-1:0] w_i = zy_i[ZY_W-1:IMF_Z_FRAC];
  wire signed [W_W-1:0] w_q = zy_q[ZY_W-1:IMF_Z_FRAC];
  wire signed [W_W-1:0] wm_i = w_i >>> m_shift;
  wire signed [W_W-1:0] wm_q = w_q >>> m_shift;

  // Input, coasting on a blanked sample
  wire [IMF_X_W-1:0] coast_i;
  wire [IMF_X_W-1:0] coast_q;
  // The coast clamp raises no flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire coast_i_clamped;
  wire coast_q_clamped;
  /* verilator lint_on UNUSEDSIGNAL */

  kap_imf_sat #(
      .IN_W (W_W),
      .OUT_W(IMF_X_W)
  ) u_coast_i (
      .value  (wm_i),
      .result (coast_i),
      .clamped(coast_i_clamped)
  );

  kap_imf_sat #(
      .IN_W (W_W),
      .OUT_W(IMF_X_W)
  ) u_coast_q (
      .value  (wm_q),
      .result (coast_q),
      .clamped(coast_q_clamped)
  );

  wire signed [IMF_X_W-1:0] xe_i = in_blank ? coast_i : in_i;
  wire signed [IMF_X_W-1:0] xe_q = in_blank ? coast_q : in_q;

  // New state
  wire signed [Y_SUM_W-1:0] y_sum_i = {{(Y_SUM_W - IMF_X_W) {xe_i[IMF_X_W-1]}}, xe_i}
      + {{(Y_SUM_W - W_W) {w_i[W_W-1]}}, w_i} - {{(Y_SUM_W - W_W) {wm_i[W_W-1]}}, wm_i};
  wire signed [Y_SUM_W-1:0] y_sum_q = {{(Y_SUM_W - IMF_X_W) {xe_q[IMF_X_W-1]}}, xe_q}
      + {{(Y_SUM_W - W_W) {w_q[W_W-1]}}, w_q} - {{(Y_SUM_W - W_W) {wm_q[W_W-1]}}, wm_q};
  wire [IMF_Y_W-1:0] y_next_i;
  wire [IMF_Y_W-1:0] y_next_q;
  wire y_i_clamped;
  wire y_q_clamped;

  kap_imf_sat #(
      .IN_W (Y_SUM_W),
      .OUT_W(IMF_Y_W)
  ) u_y_i (
      .value  (y_sum_i),
      .result (y_next_i),
      .clamped(y_i_clamped)
  );

  kap_imf_sat #(
      .IN_W (Y_SUM_W),
      .OUT_W(IMF_Y_W)
  ) u_y_q (
      .value  (y_sum_q),
      .result (y_next_q),
      .clamped(y_q_clamped)
  );

  // Error
  wire signed [E_DIFF_W-1:0] e_diff_i = {{(E_DIFF_W - IMF_X_W) {in_i[IMF_X_W-1]}}, in_i}
      - {{(E_DIFF_W - W_W) {wm_i[W_W-1]}}, wm_i};
  wire signed [E_DIFF_W-1:0] e_diff_q = {{(E_DIFF_W - IMF_X_W) {in_q[IMF_X_W-1]}}, in_q}
      - {{(E_DIFF_W - W_W) {wm_q[W_W-1]}}, wm_q};
  wire [IMF_X_W-1:0] e_sat_i;
  wire [IMF_X_W-1:0] e_sat_q;
  wire e_i_clamped;
  wire e_q_clamped;

  kap_imf_sat #(
      .IN_W (E_DIFF_W),
      .OUT_W(IMF_X_W)
  ) u_e_i (
      .value  (e_diff_i),
      .result (e_sat_i),
      .clamped(e_i_clamped)
  );

  kap_imf_sat #(
      .IN_W (E_DIFF_W),
      .OUT_W(IMF_X_W)
  ) u_e_q (
      .value  (e_diff_q),
      .result (e_sat_q),
      .clamped(e_q_clamped)
  );

  wire signed [IMF_X_W-1:0] e_i = in_blank ? {IMF_X_W{1'b0}} : e_sat_i;
  wire signed [IMF_X_W-1:0] e_q = in_blank ? {IMF_X_W{1'b0}} : e_sat_q;

  // Zero update
  wire signed [P_W-1:0] p_i = e_i * y_i_now + e_q * y_q_now;
  wire signed [P_W-1:0] p_q = e_q * y_i_now - e_i * y_q_now;
  wire [SHIFT_W-1:0] step_shift = {{(SHIFT_W - IMF_NCFG_MU_W) {1'b0}}, mu_shift}
      + {{(SHIFT_W - IMF_NCFG_M_W - 1) {1'b0}}, m_shift, 1'b0}
      + {{(SHIFT_W - IMF_PEXP_W) {1'b0}}, pexp_now};
  wire signed [P_WIDE_W-1:0] p_wide_i = {p_i, {IMF_ZA_FRAC{1'b0}}};
  wire signed [P_WIDE_W-1:0] p_wide_q = {p_q, {IMF_ZA_FRAC{1'b0}}};

  // Rounded to nearest: shift one short, add one, halve. The shift is at least
  // four, because M is at least two.
  wire [SHIFT_W-1:0] half_shift = step_shift - 1'b1;
  wire signed [P_WIDE_W-1:0] z_half_i = p_wide_i >>> half_shift;
  wire signed [P_WIDE_W-1:0] z_half_q = p_wide_q >>> half_shift;
  wire signed [P_WIDE_W-1:0] round_one = $signed({{(P_WIDE_W - 1) {1'b0}}, 1'b1});
  wire signed [P_WIDE_W-1:0] z_round_i = z_half_i + round_one;
  wire signed [P_WIDE_W-1:0] z_round_q = z_half_q + round_one;
  wire signed [P_WIDE_W-1:0] z_step_i = z_round_i >>> 1;
  wire signed [P_WIDE_W-1:0] z_step_q = z_round_q >>> 1;
  wire signed [Z_SUM_W-1:0] z_sum_i = {{(Z_SUM_W - IMF_ZA_W) {za_i_now[IMF_ZA_W-1]}}, za_i_now}
      + {{(Z_SUM_W - P_WIDE_W) {z_step_i[P_WIDE_W-1]}}, z_step_i};
  wire signed [Z_SUM_W-1:0] z_sum_q = {{(Z_SUM_W - IMF_ZA_W) {za_q_now[IMF_ZA_W-1]}}, za_q_now}
      + {{(Z_SUM_W - P_WIDE_W) {z_step_q[P_WIDE_W-1]}}, z_step_q};
  wire [IMF_ZA_W-1:0] za_next_i;
  wire [IMF_ZA_W-1:0] za_next_q;
  wire z_i_clamped;
  wire z_q_clamped;

  kap_imf_sat #(
      .IN_W (Z_SUM_W),
      .OUT_W(IMF_ZA_W)
  ) u_z_i (
      .value  (z_sum_i),
      .result (za_next_i),
      .clamped(z_i_clamped)
  );

  kap_imf_sat #(
      .IN_W (Z_SUM_W),
      .OUT_W(IMF_ZA_W)
  ) u_z_q (
      .value  (z_sum_q),
      .result (za_next_q),
      .clamped(z_q_clamped)
  );

  // Bound. An update that leaves z outside the unit circle and farther out than
  // it was is dropped, because a coast over a pulse would grow y1 by |z| per
  // sample. Equal passes, so steps below one LSB of z still build up in za. A
  // dropped update still reports its clamp.
  wire signed [IMF_Z_W-1:0] z_next_i = za_next_i[IMF_ZA_W-1:ZA_EXTRA];
  wire signed [IMF_Z_W-1:0] z_next_q = za_next_q[IMF_ZA_W-1:ZA_EXTRA];
  wire [Z_POWER_W-1:0] z_next_power = z_next_i * z_next_i + z_next_q * z_next_q;
  wire within_bound = z_next_power <= z_limit;
  wire take_update = adapting && within_bound;

  assign sat_z = adapting && (z_i_clamped || z_q_clamped);
  assign sat_y = y_i_clamped || y_q_clamped;
  assign sat_e = !in_blank && (e_i_clamped || e_q_clamped);

  // Recursion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      za_i <= {IMF_ZA_W{1'b0}};
      za_q <= {IMF_ZA_W{1'b0}};
      y_i  <= {IMF_Y_W{1'b0}};
      y_q  <= {IMF_Y_W{1'b0}};
    end else if (step) begin
      za_i <= take_update ? za_next_i : za_i_now;
      za_q <= take_update ? za_next_q : za_q_now;
      y_i  <= y_next_i;
      y_q  <= y_next_q;
    end
  end

  // Zero for the status
  wire signed [IMF_Z_W-1:0] z_i = za_i[IMF_ZA_W-1:ZA_EXTRA];
  wire signed [IMF_Z_W-1:0] z_q = za_q[IMF_ZA_W-1:ZA_EXTRA];

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_i <= {IMF_X_W{1'b0}};
      out_q <= {IMF_X_W{1'b0}};
      out_blank <= 1'b0;
      out_filtered <= 1'b0;
    end else if (step) begin
      out_i <= engaged_now ? e_i : in_i;
      out_q <= engaged_now ? e_q : in_q;
      out_blank <= in_blank;
      out_filtered <= in_filtered || engaged_now;
    end
  end

  // Window power sums, blanked samples skipped
  wire [SQUARE_W-1:0] in_power = in_i * in_i + in_q * in_q;
  wire [SQUARE_W-1:0] out_power = e_i * e_i + e_q * e_q;
  wire [IMF_POW_SUM_W-1:0] in_add = {
    {(IMF_POW_SUM_W - SQUARE_W) {1'b0}}, in_blank ? {SQUARE_W{1'b0}} : in_power
  };
  wire [IMF_POW_SUM_W-1:0] out_add = {
    {(IMF_POW_SUM_W - SQUARE_W) {1'b0}}, in_blank ? {SQUARE_W{1'b0}} : out_power
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_in  <= {IMF_POW_SUM_W{1'b0}};
      sum_out <= {IMF_POW_SUM_W{1'b0}};
    end else if (step) begin
      sum_in  <= (restart ? {IMF_POW_SUM_W{1'b0}} : sum_in) + in_add;
      sum_out <= (restart ? {IMF_POW_SUM_W{1'b0}} : sum_out) + out_add;
    end
  end

  // Window end. The means fit their 24 bits because a window has 2^WIN steps.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IMF_POW_SUM_W-1:0] mean_in = sum_in >> win;
  wire [IMF_POW_SUM_W-1:0] mean_out = sum_out >> win;
  wire [EXP_W-1:0] mean_in_exponent = leading_one(mean_in);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RATIO_PROD_W-1:0] in_scaled = {
    {(RATIO_PROD_W - IMF_POW_SUM_W - 4) {1'b0}}, sum_in, 4'b0000
  };
  wire [RATIO_PROD_W-1:0] out_on = ratio_on * sum_out;
  wire [RATIO_PROD_W-1:0] out_off = ratio_off * sum_out;
  wire auto_mode = mode_active == IMF_MODE_AUTO;
  wire [HOLD_W:0] hold_count = hold + 1'b1;
  wire quiet = in_scaled < out_off;
  // A load can lower H below the running count
  wire hold_full = quiet && (hold_count >= {1'b0, hold_limit});
  wire signed [JUMP_W-1:0] log_ratio = log_eighths(sum_in) - log_eighths(sum_out);

  assign power_in = mean_in[IMF_POW_W-1:0];
  assign power_out = mean_out[IMF_POW_W-1:0];
  assign engage_event = auto_mode && !engaged && (in_scaled > out_on);
  assign release_event = auto_mode && engaged && hold_full;
  assign engaged_end = auto_mode ? ((engaged || engage_event) && !release_event)
                                 : (mode_active == IMF_MODE_FORCED);
  assign gain_jump = log_ratio >>> 1;
  assign z_now = {z_q, z_i};

  wire [HOLD_W-1:0] hold_end = (!auto_mode || !engaged) ? hold
                             : (quiet && !hold_full) ? hold_count[HOLD_W-1:0]
                             : {HOLD_W{1'b0}};
  wire engaged_mid = window_end ? engaged_end : engaged;

  // Exponent, hold count and engaged state: window end first, then a load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pexp <= IMF_PEXP_INIT;
      hold <= {HOLD_W{1'b0}};
      engaged <= 1'b0;
    end else if (step) begin
      if (start) begin
        pexp <= IMF_PEXP_INIT;
        hold <= {HOLD_W{1'b0}};
      end else if (window_end) begin
        pexp <= mean_in_exponent[IMF_PEXP_W-1:0];
        hold <= hold_end;
      end
      engaged <= (mode == IMF_MODE_FORCED) || ((mode == IMF_MODE_AUTO) && engaged_mid);
    end
  end

endmodule
