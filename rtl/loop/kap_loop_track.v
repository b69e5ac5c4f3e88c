// One tracking step of the loops, or the initialization of a channel's loop
// state, on the dump and stored state that the loop processor hands over. The
// processor's state and step, one-hot, drive the sequence; one multiplier,
// a CORDIC, a divider and a logarithm table do the arithmetic.
module kap_loop_track (
    clk_core,
    rst_core_n,
    loop_track_state_hot,
    loop_track_step_hot,
    loop_track_continues,
    loop_track_tracking,
    loop_track_cordic_start,
    loop_track_run,
    loop_track_epoch,
    loop_track_lp,
    loop_track_freq,
    loop_track_inc,
    loop_track_p_i,
    loop_track_p_q,
    loop_track_e_i,
    loop_track_e_q,
    loop_track_l_i,
    loop_track_l_q,
    loop_track_n_i,
    loop_track_n_q,
    loop_track_stored,
    loop_track_carr_lock_in,
    loop_track_code_lock_in,
    loop_track_bit_sync_in,
    loop_track_word,
    loop_track_enabled,
    loop_track_period_end,
    loop_track_prev_ok,
    loop_track_cordic_done,
    loop_track_div_done,
    loop_track_carr_lock,
    loop_track_code_lock,
    loop_track_bit_sync,
    loop_track_nav_valid,
    loop_track_nav_bit,
    loop_track_cn0,
    loop_track_freq_new,
    loop_track_inc_new
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire [(1<<KAP_LOOP_PROC_STATE_W)-1:0] loop_track_state_hot;
  input wire [(1<<KAP_LOOP_STEP_CNT_W)-1:0] loop_track_step_hot;
  input wire loop_track_continues;
  input wire loop_track_tracking;
  input wire loop_track_cordic_start;
  input wire [KAP_RUN_W-1:0] loop_track_run;
  input wire [KAP_EPOCH_CNT_W-1:0] loop_track_epoch;
  input wire [KAP_LOOP_PARAM_W-1:0] loop_track_lp;
  input wire [31:0] loop_track_freq;
  input wire [31:0] loop_track_inc;
  input wire [KAP_LOOP_SUM_W-1:0] loop_track_p_i;
  input wire [KAP_LOOP_SUM_W-1:0] loop_track_p_q;
  input wire [KAP_LOOP_SUM_W-1:0] loop_track_e_i;
  input wire [KAP_LOOP_SUM_W-1:0] loop_track_e_q;
  input wire [KAP_LOOP_SUM_W-1:0] loop_track_l_i;
  input wire [KAP_LOOP_SUM_W-1:0] loop_track_l_q;
  input wire [KAP_LOOP_RED_W-1:0] loop_track_n_i;
  input wire [KAP_LOOP_RED_W-1:0] loop_track_n_q;
  input wire [LOOP_STATE_W-1:0] loop_track_stored;
  input wire loop_track_carr_lock_in;
  input wire loop_track_code_lock_in;
  input wire loop_track_bit_sync_in;
  output wire [LOOP_STATE_W-1:0] loop_track_word;
  output wire loop_track_enabled;
  output wire loop_track_period_end;
  output wire loop_track_prev_ok;
  output wire loop_track_cordic_done;
  output wire loop_track_div_done;
  output wire loop_track_carr_lock;
  output wire loop_track_code_lock;
  output wire loop_track_bit_sync;
  output wire loop_track_nav_valid;
  output wire loop_track_nav_bit;
  output wire [KAP_LOOP_CN0_W-1:0] loop_track_cn0;
  output wire [31:0] loop_track_freq_new;
  output wire [31:0] loop_track_inc_new;

  localparam signed [KAP_LOOP_MUL_W-1:0] DB_PER_LOG2 = {8'd0, KAP_LOOP_DB_PER_LOG2};
  localparam signed [33:0] INC_MIN = {2'b00, KAP_CODE_INC_MIN};
  localparam signed [33:0] INC_MAX = {2'b00, KAP_CODE_INC_LIMIT} - 34'sd1;
  localparam signed [KAP_LOOP_AID_W-1:0] AID_MAX = 18'sh1FFFF;
  localparam signed [KAP_LOOP_AID_W-1:0] AID_MIN = -18'sh20000;
  localparam signed [KAP_LOOP_RED_W-1:0] RED_MAX = 16'sh7FFF;
  localparam signed [KAP_LOOP_RED_W-1:0] RED_MIN = -16'sh8000;
  localparam [KAP_LOOP_CN0_W:0] CODE_HYSTERESIS = 17'd512;
  localparam signed [KAP_LOOP_GROUP_W-1:0] GROUP_MAX = 31'sh7FFF;
  localparam signed [KAP_LOOP_GROUP_W-1:0] GROUP_MIN = -31'sh8000;
  localparam signed [26:0] AID_LIMIT_HIGH = 27'sh1FFFF;
  localparam signed [26:0] AID_LIMIT_LOW = -27'sh20000;

  // Inputs under their working names, state and step one-hot
  wire [(1<<KAP_LOOP_PROC_STATE_W)-1:0] state = loop_track_state_hot;
  wire [(1<<KAP_LOOP_STEP_CNT_W)-1:0] step = loop_track_step_hot;
  wire [1:0] unused_step = {step[15], step[13]};
  wire [KAP_LOOP_PARAM_W-1:0] lp = loop_track_lp;
  wire [31:0] d_freq = loop_track_freq;
  wire [31:0] d_inc = loop_track_inc;
  wire signed [KAP_LOOP_SUM_W-1:0] p_i = loop_track_p_i;
  wire signed [KAP_LOOP_SUM_W-1:0] p_q = loop_track_p_q;
  wire signed [KAP_LOOP_SUM_W-1:0] e_i = loop_track_e_i;
  wire signed [KAP_LOOP_SUM_W-1:0] e_q = loop_track_e_q;
  wire signed [KAP_LOOP_SUM_W-1:0] l_i = loop_track_l_i;
  wire signed [KAP_LOOP_SUM_W-1:0] l_q = loop_track_l_q;
  wire signed [KAP_LOOP_RED_W-1:0] inr = loop_track_n_i;
  wire signed [KAP_LOOP_RED_W-1:0] qnr = loop_track_n_q;
  wire signed [KAP_LOOP_GROUP_W-1:0] p_i_group = {
    {(KAP_LOOP_GROUP_W - KAP_LOOP_SUM_W) {p_i[KAP_LOOP_SUM_W-1]}}, p_i
  };
  wire signed [KAP_LOOP_GROUP_W-1:0] p_q_group = {
    {(KAP_LOOP_GROUP_W - KAP_LOOP_SUM_W) {p_q[KAP_LOOP_SUM_W-1]}}, p_q
  };
  wire signed [KAP_LOOP_NAV_W-1:0] p_i_nav = {
    {(KAP_LOOP_NAV_W - KAP_LOOP_SUM_W) {p_i[KAP_LOOP_SUM_W-1]}}, p_i
  };
  wire signed [KAP_LOOP_RED_W-1:0] ir = p_i[KAP_LOOP_SUM_W-1-:KAP_LOOP_RED_W];
  wire signed [KAP_LOOP_RED_W-1:0] qr = p_q[KAP_LOOP_SUM_W-1-:KAP_LOOP_RED_W];

  // Loop parameters
  wire [LP_SHIFT_W-1:0] pll_k1 = lp[LP_PLL_K1_LSB+:LP_SHIFT_W];
  wire [LP_SHIFT_W-1:0] pll_k2 = lp[LP_PLL_K2_LSB+:LP_SHIFT_W];
  wire [LP_SHIFT_W-1:0] fll_kf = lp[LP_FLL_KF_LSB+:LP_SHIFT_W];
  wire [LP_DLL_KD_W-1:0] dll_kd = lp[LP_DLL_KD_LSB+:LP_DLL_KD_W];
  wire [LP_EST_LOG_W-1:0] est_log = lp[LP_EST_LOG_LSB+:LP_EST_LOG_W];
  wire [LP_CARR_THR_W-1:0] carr_on = lp[LP_CARR_ON_LSB+:LP_CARR_THR_W];
  wire [LP_CARR_THR_W-1:0] carr_off = lp[LP_CARR_OFF_LSB+:LP_CARR_THR_W];
  wire [LP_PLD_LOG_W-1:0] pld_log = lp[LP_PLD_LOG_LSB+:LP_PLD_LOG_W];
  wire [LP_AID_RATIO_W-1:0] aid_ratio = lp[LP_AID_RATIO_LSB+:LP_AID_RATIO_W];
  wire [LP_CODE_ON_W-1:0] code_on = lp[LP_CODE_ON_LSB+:LP_CODE_ON_W];
  wire bit_len_short = lp[LP_BIT_LEN_BIT];
  wire [LP_BS_K_W-1:0] bs_k = lp[LP_BS_K_LSB+:LP_BS_K_W];
  wire fll_wide = lp[LP_FLL_WIDE_BIT];
  wire loop_enabled = (pll_k1 != 0) || (fll_kf != 0) || (dll_kd != 0);
  wire est_on = (est_log != 0);
  wire [LP_PLD_LOG_W-1:0] group_log = ({1'b0, pld_log} < est_log) ? pld_log : est_log[1:0];
  wire [KAP_LOOP_COUNT_W-1:0] group_mask = ({{(KAP_LOOP_COUNT_W - 1) {1'b0}}, 1'b1} << group_log) -
      1'b1;
  wire [KAP_LOOP_COUNT_W:0] period = {{KAP_LOOP_COUNT_W{1'b0}}, 1'b1} << est_log;
  wire [KAP_LOOP_BIT_PHASE_W-1:0] bit_len = bit_len_short ? KAP_LOOP_BIT_SHORT : KAP_LOOP_BIT_LONG;


  // Working state
  reg [31:0] w_f0;
  reg [31:0] w_inc0;
  reg [KAP_LOOP_NU_W-1:0] w_nu;
  reg signed [KAP_LOOP_RED_W-1:0] w_prev_i;
  reg signed [KAP_LOOP_RED_W-1:0] w_prev_q;
  reg w_prev_ok;
  reg [KAP_LOOP_COUNT_W-1:0] w_count;
  reg [KAP_LOOP_ACC_SUM_W-1:0] w_p_acc;
  reg [KAP_LOOP_ACC_SUM_W-1:0] w_n_acc;
  reg signed [KAP_LOOP_GROUP_W-1:0] w_gi;
  reg signed [KAP_LOOP_GROUP_W-1:0] w_gq;
  reg signed [KAP_LOOP_DACC_W-1:0] w_d_acc;
  reg [KAP_LOOP_ACC_SUM_W-1:0] w_c_acc;
  reg [KAP_LOOP_CN0_W-1:0] w_cn0;
  reg w_carr_lock;
  reg w_code_lock;
  reg w_bit_sync;
  reg [KAP_LOOP_HIST_BINS*KAP_LOOP_HIST_W-1:0] w_hist;
  reg [KAP_LOOP_BIT_PHASE_W-1:0] w_phase;
  reg [KAP_LOOP_BIT_PHASE_W-1:0] w_bit_start;
  reg signed [KAP_LOOP_NAV_W-1:0] w_nav_acc;
  reg nav_valid;
  reg nav_bit;

  // Temporaries
  reg signed [KAP_LOOP_PROD_W-1:0] product;
  reg signed [KAP_LOOP_MUL_W-1:0] mul_a;
  reg signed [KAP_LOOP_MUL_W-1:0] mul_b;
  reg signed [KAP_LOOP_MUL_W-1:0] mul_a_q;
  reg signed [KAP_LOOP_MUL_W-1:0] mul_b_q;
  reg signed [33:0] fll_cross;
  reg signed [33:0] fll_dot;
  reg signed [KAP_LOOP_RED_W-1:0] ig;
  reg signed [KAP_LOOP_RED_W-1:0] qg;
  reg group_end;
  reg signed [KAP_LOOP_DACC_W-1:0] signal_power;
  reg [KAP_LOOP_DACC_W-1:0] detector_abs;
  reg detector_negative;
  reg [KAP_LOOP_LOG_W-1:0] log_signal;
  reg signed [KAP_LOOP_LOG_W:0] log_diff;
  reg signed [KAP_LOOP_ANGLE_W-1:0] phi;
  reg signed [KAP_LOOP_ANGLE_W-1:0] omega;
  reg [KAP_LOOP_MAG_W-1:0] mag_early;
  reg [KAP_LOOP_DIV_W-1:0] div_num;
  reg [KAP_LOOP_DIV_W-1:0] div_den;
  reg early_ahead;
  reg signed [KAP_LOOP_RED_W-1:0] dq;
  reg sync_candidate;
  reg nav_restart;
  reg nav_end;
  reg [KAP_LOOP_NU_W-1:0] term;
  reg term_carry;
  reg [KAP_LOOP_NU_HALF_W-KAP_LOOP_NU_FRAC_W-1:0] prop_low;
  reg [31:0] f_new;
  reg signed [32:0] freq_delta;
  reg signed [KAP_LOOP_AID_W-1:0] aid_input;
  reg signed [22:0] dll;
  reg signed [33:0] inc_sum;
  reg inc_carry;
  reg inc_below;
  reg inc_above;
  reg [KAP_LOOP_NAV_W-1:0] nav_sum;
  reg nav_carry;
  reg [31:0] inc_new;

  // Shared units
  wire cordic_start = loop_track_cordic_start;
  reg operand_wide;
  wire [KAP_LOOP_CORDIC_W-1:0] cordic_x;
  wire [KAP_LOOP_CORDIC_W-1:0] cordic_y;
  wire cordic_done;
  wire [KAP_LOOP_ANGLE_W-1:0] cordic_angle;
  wire [KAP_LOOP_CORDIC_W-1:0] cordic_mag;
  wire div_start = (state[KAP_LOOP_PROC_EST] && step[4]) || (state[KAP_LOOP_PROC_DLL] && step[1]);
  wire div_done;
  wire [KAP_LOOP_QUOT_W-1:0] div_quot;
  wire [KAP_LOOP_LOG_IN_W-1:0] log_x;
  wire [KAP_LOOP_LOG_W-1:0] log_value;

  kap_loop_cordic u_cordic (
      .clk_core         (clk_core),
      .rst_core_n       (rst_core_n),
      .loop_cordic_start(cordic_start),
      .loop_cordic_wide (operand_wide),
      .loop_cordic_x    (cordic_x),
      .loop_cordic_y    (cordic_y),
      .loop_cordic_done (cordic_done),
      .loop_cordic_angle(cordic_angle),
      .loop_cordic_mag  (cordic_mag)
  );

  kap_loop_div u_div (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .loop_div_start(div_start),
      .loop_div_num  (div_num),
      .loop_div_den  (div_den),
      .loop_div_done (div_done),
      .loop_div_quot (div_quot)
  );

  kap_loop_log u_log (
      .clk_core      (clk_core),
      .loop_log_x    (log_x),
      .loop_log_value(log_value)
  );

  // Early and late magnitudes stay below 2^25 for 24-bit sums. Both
  // differences and the sum are formed at once and the sign of one
  // difference picks. The lower halves are taken from the CORDIC as the late
  // magnitude arrives, and the upper halves with their carries in the first
  // DLL step.
  localparam MAG_LOW_W = KAP_LOOP_MAG_W / 2;
  localparam MAG_HIGH_W = KAP_LOOP_MAG_W - MAG_LOW_W;

  reg [MAG_LOW_W:0] early_minus_late_low;
  reg [MAG_LOW_W:0] late_minus_early_low;
  reg [MAG_LOW_W:0] early_plus_late_low;
  reg [MAG_HIGH_W-1:0] mag_late_high;
  wire [MAG_LOW_W-1:0] late_low = cordic_mag[MAG_LOW_W-1:0];
  wire [MAG_HIGH_W-1:0] early_high = mag_early[KAP_LOOP_MAG_W-1:MAG_LOW_W];
  wire [MAG_HIGH_W:0] early_minus_late_high = {1'b0, early_high} - {1'b0, mag_late_high} -
      {{MAG_HIGH_W{1'b0}}, early_minus_late_low[MAG_LOW_W]};
  wire [MAG_HIGH_W:0] late_minus_early_high = {1'b0, mag_late_high} - {1'b0, early_high} -
      {{MAG_HIGH_W{1'b0}}, late_minus_early_low[MAG_LOW_W]};
  wire [MAG_HIGH_W:0] early_plus_late_high = {1'b0, early_high} + {1'b0, mag_late_high} +
      {{MAG_HIGH_W{1'b0}}, early_plus_late_low[MAG_LOW_W]};
  wire [KAP_LOOP_MAG_W:0] early_minus_late = {
    early_minus_late_high, early_minus_late_low[MAG_LOW_W-1:0]
  };
  wire [KAP_LOOP_MAG_W:0] late_minus_early = {
    late_minus_early_high, late_minus_early_low[MAG_LOW_W-1:0]
  };
  wire [KAP_LOOP_MAG_W:0] early_plus_late = {
    early_plus_late_high, early_plus_late_low[MAG_LOW_W-1:0]
  };
  wire unused_late_minus_early = late_minus_early[KAP_LOOP_MAG_W];
  wire [KAP_LOOP_CORDIC_W-KAP_LOOP_MAG_W-1:0] unused_mag_top = cordic_mag[KAP_LOOP_CORDIC_W-1:KAP_LOOP_MAG_W];

  // State word to store
  assign loop_track_word[LS_RUN_LSB+:KAP_RUN_W] = loop_track_run;
  assign loop_track_word[LS_EPOCH_LSB+:KAP_EPOCH_CNT_W] = loop_track_epoch;
  assign loop_track_word[LS_F0_LSB+:32] = w_f0;
  assign loop_track_word[LS_INC0_LSB+:32] = w_inc0;
  assign loop_track_word[LS_NU_LSB+:KAP_LOOP_NU_W] = w_nu;
  assign loop_track_word[LS_PREV_I_LSB+:KAP_LOOP_RED_W] = ir;
  assign loop_track_word[LS_PREV_Q_LSB+:KAP_LOOP_RED_W] = qr;
  assign loop_track_word[LS_PREV_OK_BIT] = loop_track_tracking;
  assign loop_track_word[LS_COUNT_LSB+:KAP_LOOP_COUNT_W] = w_count;
  assign loop_track_word[LS_P_ACC_LSB+:KAP_LOOP_ACC_SUM_W] = w_p_acc;
  assign loop_track_word[LS_N_ACC_LSB+:KAP_LOOP_ACC_SUM_W] = w_n_acc;
  assign loop_track_word[LS_GI_LSB+:KAP_LOOP_GROUP_W] = w_gi;
  assign loop_track_word[LS_GQ_LSB+:KAP_LOOP_GROUP_W] = w_gq;
  assign loop_track_word[LS_D_ACC_LSB+:KAP_LOOP_DACC_W] = w_d_acc;
  assign loop_track_word[LS_C_ACC_LSB+:KAP_LOOP_ACC_SUM_W] = w_c_acc;
  assign loop_track_word[LS_CN0_LSB+:KAP_LOOP_CN0_W] = w_cn0;
  assign loop_track_word[LS_HIST_LSB+:KAP_LOOP_HIST_BINS*KAP_LOOP_HIST_W] = w_hist;
  assign loop_track_word[LS_PHASE_LSB+:KAP_LOOP_BIT_PHASE_W] = w_phase;
  assign loop_track_word[LS_BIT_START_LSB+:KAP_LOOP_BIT_PHASE_W] = w_bit_start;
  assign loop_track_word[LS_NAV_ACC_LSB+:KAP_LOOP_NAV_W] = w_nav_acc;

  // Multiplier operands, sign-extended to the multiplier width
  wire signed [KAP_LOOP_MUL_W-1:0] ir_m = {
    {(KAP_LOOP_MUL_W - KAP_LOOP_RED_W) {ir[KAP_LOOP_RED_W-1]}}, ir
  };
  wire signed [KAP_LOOP_MUL_W-1:0] qr_m = {
    {(KAP_LOOP_MUL_W - KAP_LOOP_RED_W) {qr[KAP_LOOP_RED_W-1]}}, qr
  };
  wire signed [KAP_LOOP_MUL_W-1:0] inr_m = {
    {(KAP_LOOP_MUL_W - KAP_LOOP_RED_W) {inr[KAP_LOOP_RED_W-1]}}, inr
  };
  wire signed [KAP_LOOP_MUL_W-1:0] qnr_m = {
    {(KAP_LOOP_MUL_W - KAP_LOOP_RED_W) {qnr[KAP_LOOP_RED_W-1]}}, qnr
  };
  wire signed [KAP_LOOP_MUL_W-1:0] prev_i_m = {
    {(KAP_LOOP_MUL_W - KAP_LOOP_RED_W) {w_prev_i[KAP_LOOP_RED_W-1]}}, w_prev_i
  };
  wire signed [KAP_LOOP_MUL_W-1:0] prev_q_m = {
    {(KAP_LOOP_MUL_W - KAP_LOOP_RED_W) {w_prev_q[KAP_LOOP_RED_W-1]}}, w_prev_q
  };
  wire signed [KAP_LOOP_MUL_W-1:0] ig_m = {
    {(KAP_LOOP_MUL_W - KAP_LOOP_RED_W) {ig[KAP_LOOP_RED_W-1]}}, ig
  };
  wire signed [KAP_LOOP_MUL_W-1:0] qg_m = {
    {(KAP_LOOP_MUL_W - KAP_LOOP_RED_W) {qg[KAP_LOOP_RED_W-1]}}, qg
  };

  always @(*) begin
    mul_a = aid_input;
    mul_b = {{(KAP_LOOP_MUL_W - LP_AID_RATIO_W) {1'b0}}, aid_ratio};
    if (state[KAP_LOOP_PROC_POWER]) begin
      mul_a = ir_m;
      mul_b = ir_m;
      if (step[1]) begin
        mul_a = qr_m;
        mul_b = qr_m;
      end
      if (step[2]) begin
        mul_a = inr_m;
        mul_b = inr_m;
      end
      if (step[3]) begin
        mul_a = qnr_m;
        mul_b = qnr_m;
      end
      if (step[4]) begin
        mul_a = prev_i_m;
        mul_b = qr_m;
      end
      if (step[5]) begin
        mul_a = prev_q_m;
        mul_b = ir_m;
      end
      if (step[6]) begin
        mul_a = prev_i_m;
        mul_b = ir_m;
      end
      if (step[7]) begin
        mul_a = prev_q_m;
        mul_b = qr_m;
      end
      if (step[10]) begin
        mul_a = ig_m;
        mul_b = ig_m;
      end
      if (step[11]) begin
        mul_a = qg_m;
        mul_b = qg_m;
      end
    end
    if (state[KAP_LOOP_PROC_EST]) begin
      mul_a = {log_diff[KAP_LOOP_LOG_W], log_diff};
      mul_b = DB_PER_LOG2;
    end
  end

  // Operands, the four partial products and the product each take a
  // register, so a product is ready three cycles after its operands are
  // chosen. Each operand splits into a signed upper and an unsigned lower half.
  localparam MUL_HIGH_W = KAP_LOOP_MUL_W - KAP_LOOP_MUL_LOW_W;
  localparam MIXED_W = KAP_LOOP_MUL_LOW_W + MUL_HIGH_W + 1;

  wire [KAP_LOOP_MUL_LOW_W-1:0] mul_a_low = mul_a_q[KAP_LOOP_MUL_LOW_W-1:0];
  wire [KAP_LOOP_MUL_LOW_W-1:0] mul_b_low = mul_b_q[KAP_LOOP_MUL_LOW_W-1:0];
  wire signed [KAP_LOOP_MUL_LOW_W:0] mul_a_low_signed = {1'b0, mul_a_low};
  wire signed [KAP_LOOP_MUL_LOW_W:0] mul_b_low_signed = {1'b0, mul_b_low};
  wire signed [MUL_HIGH_W-1:0] mul_a_high = mul_a_q[KAP_LOOP_MUL_W-1:KAP_LOOP_MUL_LOW_W];
  wire signed [MUL_HIGH_W-1:0] mul_b_high = mul_b_q[KAP_LOOP_MUL_W-1:KAP_LOOP_MUL_LOW_W];

  reg [2*KAP_LOOP_MUL_LOW_W-1:0] part_low_low;
  reg signed [MIXED_W-1:0] part_low_high;
  reg signed [MIXED_W-1:0] part_high_low;
  reg signed [2*MUL_HIGH_W-1:0] part_high_high;

  wire [KAP_LOOP_PROD_W-1:0] low_low_wide = {
    {(KAP_LOOP_PROD_W - 2 * KAP_LOOP_MUL_LOW_W) {1'b0}}, part_low_low
  };
  wire [KAP_LOOP_PROD_W-1:0] low_high_wide = {
    {(KAP_LOOP_PROD_W - MIXED_W) {part_low_high[MIXED_W-1]}}, part_low_high
  };
  wire [KAP_LOOP_PROD_W-1:0] high_low_wide = {
    {(KAP_LOOP_PROD_W - MIXED_W) {part_high_low[MIXED_W-1]}}, part_high_low
  };
  wire [KAP_LOOP_PROD_W-1:0] high_high_wide = {
    {(KAP_LOOP_PROD_W - 2 * MUL_HIGH_W) {part_high_high[2*MUL_HIGH_W-1]}}, part_high_high
  };

  always @(posedge clk_core) begin
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
    part_low_low <= mul_a_low * mul_b_low;
    part_low_high <= mul_a_low_signed * mul_b_high;
    part_high_low <= mul_a_high * mul_b_low_signed;
    part_high_high <= mul_a_high * mul_b_high;
    product <= (high_high_wide << (2 * KAP_LOOP_MUL_LOW_W)) +
        ((low_high_wide + high_low_wide) << KAP_LOOP_MUL_LOW_W) + low_low_wide;
  end

  // Squares are never negative
  wire [KAP_LOOP_ACC_SUM_W-1:0] square = {{(KAP_LOOP_ACC_SUM_W - KAP_LOOP_PROD_W) {1'b0}}, product};

  // Detector sum in halves. The I square goes in at steps 13 and 14 and the Q
  // square comes off at steps 14 and 15, each upper half a step after its
  // lower half, so that no carry runs across the 40-bit word in one cycle.
  localparam D_LOW_W = KAP_LOOP_DACC_W / 2;
  localparam D_HIGH_W = KAP_LOOP_DACC_W - D_LOW_W;

  // Steps 13 to 15 of a group end, one flag each. The first is set at step
  // 12, because the power steps never wait, so that these wide sums are
  // selected straight from a register.
  reg [2:0] group_step;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      group_step <= 3'b000;
    end else begin
      group_step <= {group_step[1:0], state[KAP_LOOP_PROC_POWER] && step[12] && group_end};
    end
  end

  reg [D_HIGH_W-1:0] d_high_term;
  reg d_carry;
  wire [KAP_LOOP_DACC_W-1:0] d_square = {1'b0, square};
  wire [D_HIGH_W-1:0] d_high = w_d_acc[KAP_LOOP_DACC_W-1:D_LOW_W];
  wire [D_HIGH_W-1:0] d_carry_wide = {{(D_HIGH_W - 1) {1'b0}}, d_carry};
  wire [D_LOW_W:0] d_low_sum = {1'b0, w_d_acc[D_LOW_W-1:0]} + {1'b0, d_square[D_LOW_W-1:0]};
  wire [D_LOW_W:0] d_low_diff = {1'b0, w_d_acc[D_LOW_W-1:0]} - {1'b0, d_square[D_LOW_W-1:0]};
  wire [D_HIGH_W-1:0] d_high_sum = d_high + d_high_term + d_carry_wide;
  wire [D_HIGH_W-1:0] d_high_diff = d_high - d_high_term - d_carry_wide;

  // Power sums in halves. The lower half of a square goes in at the step its
  // product is ready and the upper half, with the carry, at the next step, so
  // one hold register serves the I and Q squares of every sum.
  localparam ACC_LOW_W = 20;
  localparam ACC_HIGH_W = KAP_LOOP_ACC_SUM_W - ACC_LOW_W;

  reg [ACC_HIGH_W-1:0] acc_term;
  reg acc_carry;
  wire [ACC_HIGH_W-1:0] acc_carry_wide = {{(ACC_HIGH_W - 1) {1'b0}}, acc_carry};
  wire [ACC_HIGH_W-1:0] square_high = square[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W];
  wire [ACC_LOW_W:0] p_low_sum = {1'b0, w_p_acc[ACC_LOW_W-1:0]} +
      {1'b0, square[ACC_LOW_W-1:0]};
  wire [ACC_LOW_W:0] n_low_sum = {1'b0, w_n_acc[ACC_LOW_W-1:0]} +
      {1'b0, square[ACC_LOW_W-1:0]};
  wire [ACC_LOW_W:0] c_low_sum = {1'b0, w_c_acc[ACC_LOW_W-1:0]} +
      {1'b0, square[ACC_LOW_W-1:0]};
  wire [ACC_HIGH_W-1:0] p_high_sum = w_p_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W] + acc_term +
      acc_carry_wide;
  wire [ACC_HIGH_W-1:0] n_high_sum = w_n_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W] + acc_term +
      acc_carry_wide;
  wire [ACC_HIGH_W-1:0] c_high_sum = w_c_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W] + acc_term +
      acc_carry_wide;

  // Signal power in halves, once both power sums are complete
  reg power_borrow;
  wire [ACC_LOW_W:0] power_low_diff = {1'b0, w_p_acc[ACC_LOW_W-1:0]} -
      {1'b0, w_n_acc[ACC_LOW_W-1:0]};
  wire [ACC_HIGH_W:0] power_high_diff = {1'b0, w_p_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W]} -
      {1'b0, w_n_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W]} - {{ACC_HIGH_W{1'b0}}, power_borrow};

  // FLL products in halves. The hold register takes the upper half of the
  // second product, and the carry register the borrow of the cross term or
  // the carry of the dot term.
  localparam FLL_LOW_W = 17;
  localparam FLL_HIGH_W = 34 - FLL_LOW_W;

  reg [FLL_HIGH_W-1:0] fll_term;
  reg fll_carry;
  wire [FLL_HIGH_W-1:0] fll_carry_wide = {{(FLL_HIGH_W - 1) {1'b0}}, fll_carry};
  wire [FLL_LOW_W:0] cross_low_diff = {1'b0, fll_cross[FLL_LOW_W-1:0]} -
      {1'b0, product[FLL_LOW_W-1:0]};
  wire [FLL_HIGH_W-1:0] cross_high_diff = fll_cross[33:FLL_LOW_W] - fll_term - fll_carry_wide;
  wire [FLL_LOW_W:0] dot_low_sum = {1'b0, fll_dot[FLL_LOW_W-1:0]} +
      {1'b0, product[FLL_LOW_W-1:0]};
  wire [FLL_HIGH_W-1:0] dot_high_sum = fll_dot[33:FLL_LOW_W] + fll_term + fll_carry_wide;

  // Coherent group sums in halves
  localparam GROUP_LOW_W = 16;
  localparam GROUP_HIGH_W = KAP_LOOP_GROUP_W - GROUP_LOW_W;

  reg gi_carry;
  reg gq_carry;
  wire [GROUP_LOW_W:0] gi_low_sum = {1'b0, w_gi[GROUP_LOW_W-1:0]} +
      {1'b0, p_i_group[GROUP_LOW_W-1:0]};
  wire [GROUP_LOW_W:0] gq_low_sum = {1'b0, w_gq[GROUP_LOW_W-1:0]} +
      {1'b0, p_q_group[GROUP_LOW_W-1:0]};
  wire [GROUP_HIGH_W-1:0] gi_high_sum = w_gi[KAP_LOOP_GROUP_W-1:GROUP_LOW_W] +
      p_i_group[KAP_LOOP_GROUP_W-1:GROUP_LOW_W] + {{(GROUP_HIGH_W - 1) {1'b0}}, gi_carry};
  wire [GROUP_HIGH_W-1:0] gq_high_sum = w_gq[KAP_LOOP_GROUP_W-1:GROUP_LOW_W] +
      p_q_group[KAP_LOOP_GROUP_W-1:GROUP_LOW_W] + {{(GROUP_HIGH_W - 1) {1'b0}}, gq_carry};

  // Logarithm input: the signal power, then the noise power
  assign log_x = step[1] ? signal_power[KAP_LOOP_LOG_IN_W-1:0] : w_n_acc;

  // CORDIC operands. Each set is loaded in the state before the one whose
  // start takes it, so the start sees registers rather than a select on the
  // processor state.
  reg signed [33:0] operand_x;
  reg signed [33:0] operand_y;

  always @(posedge clk_core) begin
    operand_x <= {{(34 - KAP_LOOP_SUM_W) {p_i[KAP_LOOP_SUM_W-1]}}, p_i};
    operand_y <= {{(34 - KAP_LOOP_SUM_W) {p_q[KAP_LOOP_SUM_W-1]}}, p_q};
    operand_wide <= 1'b0;
    if (state[KAP_LOOP_PROC_PLL]) begin
      operand_x <= fll_dot;
      operand_y <= fll_cross;
      operand_wide <= fll_wide;
    end
    if (state[KAP_LOOP_PROC_FLL]) begin
      operand_x <= {{(34 - KAP_LOOP_SUM_W) {e_i[KAP_LOOP_SUM_W-1]}}, e_i};
      operand_y <= {{(34 - KAP_LOOP_SUM_W) {e_q[KAP_LOOP_SUM_W-1]}}, e_q};
    end
    if (state[KAP_LOOP_PROC_EARLY]) begin
      operand_x <= {{(34 - KAP_LOOP_SUM_W) {l_i[KAP_LOOP_SUM_W-1]}}, l_i};
      operand_y <= {{(34 - KAP_LOOP_SUM_W) {l_q[KAP_LOOP_SUM_W-1]}}, l_q};
    end
  end

  assign cordic_x = {{(KAP_LOOP_CORDIC_W - 34) {operand_x[33]}}, operand_x};
  assign cordic_y = {{(KAP_LOOP_CORDIC_W - 34) {operand_y[33]}}, operand_y};

  // Bit transition histogram: the bin of this epoch, and a compare tree for
  // the largest of the others
  localparam HIST_TREE = 32;
  reg [KAP_LOOP_HIST_W-1:0] hist_current;
  reg [KAP_LOOP_HIST_W-1:0] hist_other_max;
  reg [HIST_TREE*KAP_LOOP_HIST_W-1:0] hist_others;
  integer bin;
  integer hist_bin;
  always @(*) begin
    hist_current = {KAP_LOOP_HIST_W{1'b0}};
    hist_others  = {(HIST_TREE * KAP_LOOP_HIST_W) {1'b0}};
    for (bin = 0; bin < KAP_LOOP_HIST_BINS; bin = bin + 1) begin
      if (bin[KAP_LOOP_BIT_PHASE_W-1:0] == w_phase) begin
        hist_current = w_hist[bin*KAP_LOOP_HIST_W+:KAP_LOOP_HIST_W];
      end else begin
        hist_others[bin*KAP_LOOP_HIST_W+:KAP_LOOP_HIST_W] =
            w_hist[bin*KAP_LOOP_HIST_W+:KAP_LOOP_HIST_W];
      end
    end
  end

  wire [(2*HIST_TREE-1)*KAP_LOOP_HIST_W-1:0] hist_tree;
  assign hist_tree[HIST_TREE*KAP_LOOP_HIST_W-1:0] = hist_others;
  genvar node;
  generate
    for (node = 0; node < HIST_TREE - 1; node = node + 1) begin : g_hist_max
      wire [KAP_LOOP_HIST_W-1:0] left = hist_tree[2*node*KAP_LOOP_HIST_W+:KAP_LOOP_HIST_W];
      wire [KAP_LOOP_HIST_W-1:0] right = hist_tree[(2*node+1)*KAP_LOOP_HIST_W+:KAP_LOOP_HIST_W];
      assign hist_tree[(HIST_TREE+node)*KAP_LOOP_HIST_W+:KAP_LOOP_HIST_W] = (left > right) ?
          left : right;
    end
  endgenerate

  always @(posedge clk_core) begin
    hist_other_max <= hist_tree[(2*HIST_TREE-2)*KAP_LOOP_HIST_W+:KAP_LOOP_HIST_W];
  end

  wire [KAP_LOOP_BIT_PHASE_W-1:0] phase_next = ((w_phase + 1'b1) >= bit_len) ?
      {KAP_LOOP_BIT_PHASE_W{1'b0}} : w_phase + 1'b1;
  wire sync_found = sync_candidate && (hist_current >= bs_k) &&
      ({hist_other_max, 1'b0} < {1'b0, hist_current});

  // Carrier terms
  wire [KAP_LOOP_NU_W-1:0] phi_wide = {
    {(KAP_LOOP_NU_W - KAP_LOOP_ANGLE_W) {phi[KAP_LOOP_ANGLE_W-1]}}, phi
  };
  wire [KAP_LOOP_NU_W-1:0] omega_wide = {
    {(KAP_LOOP_NU_W - KAP_LOOP_ANGLE_W) {omega[KAP_LOOP_ANGLE_W-1]}}, omega
  };
  wire [KAP_LOOP_NU_HALF_W:0] low_sum = {1'b0, w_nu[KAP_LOOP_NU_HALF_W-1:0]} +
      {1'b0, term[KAP_LOOP_NU_HALF_W-1:0]};
  wire [KAP_LOOP_NU_HALF_W-1:0] high_sum = w_nu[KAP_LOOP_NU_W-1:KAP_LOOP_NU_HALF_W] +
      term[KAP_LOOP_NU_W-1:KAP_LOOP_NU_HALF_W] + {{(KAP_LOOP_NU_HALF_W - 1) {1'b0}}, term_carry};

  // Navigation sum in halves, ahead of the step that picks it
  localparam NAV_LOW_W = 15;
  localparam NAV_HIGH_W = KAP_LOOP_NAV_W - NAV_LOW_W;

  wire [NAV_LOW_W:0] nav_low_sum = {1'b0, w_nav_acc[NAV_LOW_W-1:0]} +
      {1'b0, p_i_nav[NAV_LOW_W-1:0]};
  wire [NAV_HIGH_W-1:0] nav_high_sum = w_nav_acc[KAP_LOOP_NAV_W-1:NAV_LOW_W] +
      p_i_nav[KAP_LOOP_NAV_W-1:NAV_LOW_W] + {{(NAV_HIGH_W - 1) {1'b0}}, nav_carry};

  // Code terms
  wire signed [31:0] dq_wide = {{16{dq[KAP_LOOP_RED_W-1]}}, dq};
  wire signed [31:0] dq_shifted = dq_wide <<< dll_kd;
  wire [8:0] unused_dq_low = dq_shifted[8:0];
  wire signed [32:0] freq_shifted = freq_delta >>> 6;
  wire signed [26:0] freq_scaled = freq_shifted[26:0];
  wire [5:0] unused_freq_top = freq_shifted[32:27];

  // Code increment: the start increment, the DLL term and the aiding term
  localparam INC_LOW_W = 17;

  wire [33:0] dll_wide = {{11{dll[22]}}, dll};
  wire [33:0] aid_wide = {{18{product[35]}}, product[35:20]};
  wire [INC_LOW_W:0] inc_dll_low = {1'b0, w_inc0[INC_LOW_W-1:0]} +
      {1'b0, dll_wide[INC_LOW_W-1:0]};
  wire [33-INC_LOW_W:0] inc_dll_high = {2'b00, w_inc0[31:INC_LOW_W]} + dll_wide[33:INC_LOW_W] +
      {{(33 - INC_LOW_W) {1'b0}}, inc_carry};
  wire [INC_LOW_W:0] inc_aid_low = {1'b0, inc_sum[INC_LOW_W-1:0]} +
      {1'b0, aid_wide[INC_LOW_W-1:0]};
  wire [33-INC_LOW_W:0] inc_aid_high = inc_sum[33:INC_LOW_W] + aid_wide[33:INC_LOW_W] +
      {{(33 - INC_LOW_W) {1'b0}}, inc_carry};

  // Coherent group values, limited to 16 bits
  wire signed [KAP_LOOP_GROUP_W-1:0] gi_shifted = w_gi >>> (4'd8 + {2'b00, group_log});
  wire signed [KAP_LOOP_GROUP_W-1:0] gq_shifted = w_gq >>> (4'd8 + {2'b00, group_log});

  // C/N0 in Q8.8
  wire signed [KAP_LOOP_PROD_W-1:0] cn0_raw = (product >>> 10) + $signed(
      {{(KAP_LOOP_PROD_W - KAP_LOOP_CN0_W) {1'b0}}, KAP_LOOP_CN0_OFFSET}
  );
  wire [KAP_LOOP_CN0_W-1:0] code_threshold = {2'b00, code_on, 8'd0};
  wire cn0_defined = (signal_power > 0) && (w_n_acc != 0);

  always @(posedge clk_core) begin
    // Initialize, or take up the stored state
    if (state[KAP_LOOP_PROC_LOAD]) begin
      nav_valid <= 1'b0;
      nav_bit   <= 1'b0;
      if (loop_track_continues) begin
        w_f0 <= loop_track_stored[LS_F0_LSB+:32];
        w_inc0 <= loop_track_stored[LS_INC0_LSB+:32];
        w_nu <= loop_track_stored[LS_NU_LSB+:KAP_LOOP_NU_W];
        w_prev_i <= loop_track_stored[LS_PREV_I_LSB+:KAP_LOOP_RED_W];
        w_prev_q <= loop_track_stored[LS_PREV_Q_LSB+:KAP_LOOP_RED_W];
        w_prev_ok <= loop_track_stored[LS_PREV_OK_BIT];
        w_count <= loop_track_stored[LS_COUNT_LSB+:KAP_LOOP_COUNT_W];
        w_p_acc <= loop_track_stored[LS_P_ACC_LSB+:KAP_LOOP_ACC_SUM_W];
        w_n_acc <= loop_track_stored[LS_N_ACC_LSB+:KAP_LOOP_ACC_SUM_W];
        w_gi <= loop_track_stored[LS_GI_LSB+:KAP_LOOP_GROUP_W];
        w_gq <= loop_track_stored[LS_GQ_LSB+:KAP_LOOP_GROUP_W];
        w_d_acc <= loop_track_stored[LS_D_ACC_LSB+:KAP_LOOP_DACC_W];
        w_c_acc <= loop_track_stored[LS_C_ACC_LSB+:KAP_LOOP_ACC_SUM_W];
        w_cn0 <= loop_track_stored[LS_CN0_LSB+:KAP_LOOP_CN0_W];
        w_carr_lock <= loop_track_carr_lock_in;
        w_code_lock <= loop_track_code_lock_in;
        w_bit_sync <= loop_track_bit_sync_in;
        w_hist <= loop_track_stored[LS_HIST_LSB+:KAP_LOOP_HIST_BINS*KAP_LOOP_HIST_W];
        w_phase <= loop_track_stored[LS_PHASE_LSB+:KAP_LOOP_BIT_PHASE_W];
        w_bit_start <= loop_track_stored[LS_BIT_START_LSB+:KAP_LOOP_BIT_PHASE_W];
        w_nav_acc <= loop_track_stored[LS_NAV_ACC_LSB+:KAP_LOOP_NAV_W];
      end else begin
        w_f0 <= d_freq;
        w_inc0 <= d_inc;
        w_nu <= {d_freq, {KAP_LOOP_NU_FRAC_W{1'b0}}};
        w_prev_i <= ir;
        w_prev_q <= qr;
        w_prev_ok <= 1'b0;
        w_count <= {KAP_LOOP_COUNT_W{1'b0}};
        w_p_acc <= {KAP_LOOP_ACC_SUM_W{1'b0}};
        w_n_acc <= {KAP_LOOP_ACC_SUM_W{1'b0}};
        w_gi <= {KAP_LOOP_GROUP_W{1'b0}};
        w_gq <= {KAP_LOOP_GROUP_W{1'b0}};
        w_d_acc <= {KAP_LOOP_DACC_W{1'b0}};
        w_c_acc <= {KAP_LOOP_ACC_SUM_W{1'b0}};
        w_cn0 <= {KAP_LOOP_CN0_W{1'b0}};
        w_carr_lock <= 1'b0;
        w_code_lock <= 1'b0;
        w_bit_sync <= 1'b0;
        w_hist <= {(KAP_LOOP_HIST_BINS * KAP_LOOP_HIST_W) {1'b0}};
        w_phase <= {KAP_LOOP_BIT_PHASE_W{1'b0}};
        w_bit_start <= {KAP_LOOP_BIT_PHASE_W{1'b0}};
        w_nav_acc <= {KAP_LOOP_NAV_W{1'b0}};
      end
    end

    // Powers, coherent groups and FLL products
    if (state[KAP_LOOP_PROC_POWER]) begin
      if (step[0]) begin
        if (est_on) begin
          {gi_carry, w_gi[GROUP_LOW_W-1:0]} <= gi_low_sum;
          {gq_carry, w_gq[GROUP_LOW_W-1:0]} <= gq_low_sum;
          w_count <= w_count + 1'b1;
        end
      end
      if (step[1]) begin
        if (est_on) begin
          w_gi[KAP_LOOP_GROUP_W-1:GROUP_LOW_W] <= gi_high_sum;
          w_gq[KAP_LOOP_GROUP_W-1:GROUP_LOW_W] <= gq_high_sum;
        end
      end
      if (step[3]) begin
        if (est_on) begin
          {acc_carry, w_p_acc[ACC_LOW_W-1:0]} <= p_low_sum;
          acc_term <= square_high;
        end
      end
      if (step[4]) begin
        if (est_on) begin
          w_p_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W] <= p_high_sum;
          {acc_carry, w_p_acc[ACC_LOW_W-1:0]} <= p_low_sum;
          acc_term <= square_high;
        end
      end
      if (step[5]) begin
        if (est_on) begin
          w_p_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W] <= p_high_sum;
          {acc_carry, w_n_acc[ACC_LOW_W-1:0]} <= n_low_sum;
          acc_term <= square_high;
        end
      end
      if (step[6]) begin
        if (est_on) begin
          w_n_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W] <= n_high_sum;
          {acc_carry, w_n_acc[ACC_LOW_W-1:0]} <= n_low_sum;
          acc_term <= square_high;
        end
      end
      if (step[7]) begin
        if (est_on) begin
          w_n_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W] <= n_high_sum;
        end
        fll_cross <= product[33:0];
      end
      if (step[8]) begin
        {fll_carry, fll_cross[FLL_LOW_W-1:0]} <= cross_low_diff;
        fll_term <= product[33:FLL_LOW_W];
        {power_borrow, signal_power[ACC_LOW_W-1:0]} <= power_low_diff;
        group_end <= est_on && ((w_count & group_mask) == {KAP_LOOP_COUNT_W{1'b0}});
        ig <= (gi_shifted > GROUP_MAX) ? RED_MAX : (gi_shifted < GROUP_MIN) ? RED_MIN :
            gi_shifted[KAP_LOOP_RED_W-1:0];
        qg <= (gq_shifted > GROUP_MAX) ? RED_MAX : (gq_shifted < GROUP_MIN) ? RED_MIN :
            gq_shifted[KAP_LOOP_RED_W-1:0];
      end
      if (step[9]) begin
        fll_cross[33:FLL_LOW_W] <= cross_high_diff;
        fll_dot <= product[33:0];
        signal_power[KAP_LOOP_DACC_W-1:ACC_LOW_W] <= power_high_diff;
      end
      if (step[10]) begin
        {fll_carry, fll_dot[FLL_LOW_W-1:0]} <= dot_low_sum;
        fll_term <= product[33:FLL_LOW_W];
      end
      if (step[11]) fll_dot[33:FLL_LOW_W] <= dot_high_sum;
      if (group_step[0]) begin
        w_d_acc[D_LOW_W-1:0] <= d_low_sum[D_LOW_W-1:0];
        d_carry <= d_low_sum[D_LOW_W];
        d_high_term <= d_square[KAP_LOOP_DACC_W-1:D_LOW_W];
        {acc_carry, w_c_acc[ACC_LOW_W-1:0]} <= c_low_sum;
        acc_term <= square_high;
      end
      if (group_step[1]) begin
        w_d_acc <= {d_high_sum, d_low_diff[D_LOW_W-1:0]};
        d_carry <= d_low_diff[D_LOW_W];
        d_high_term <= d_square[KAP_LOOP_DACC_W-1:D_LOW_W];
        w_c_acc <= {c_high_sum, c_low_sum[ACC_LOW_W-1:0]};
        acc_carry <= c_low_sum[ACC_LOW_W];
        acc_term <= square_high;
        w_gi <= {KAP_LOOP_GROUP_W{1'b0}};
        w_gq <= {KAP_LOOP_GROUP_W{1'b0}};
      end
      if (step[14]) begin
        if (!est_on) begin
          w_count <= {KAP_LOOP_COUNT_W{1'b0}};
          w_p_acc <= {KAP_LOOP_ACC_SUM_W{1'b0}};
          w_n_acc <= {KAP_LOOP_ACC_SUM_W{1'b0}};
          w_gi <= {KAP_LOOP_GROUP_W{1'b0}};
          w_gq <= {KAP_LOOP_GROUP_W{1'b0}};
          w_d_acc <= {KAP_LOOP_DACC_W{1'b0}};
          w_c_acc <= {KAP_LOOP_ACC_SUM_W{1'b0}};
          w_cn0 <= {KAP_LOOP_CN0_W{1'b0}};
          w_carr_lock <= 1'b0;
          w_code_lock <= 1'b0;
        end
      end
      if (group_step[2]) begin
        w_d_acc[KAP_LOOP_DACC_W-1:D_LOW_W] <= d_high_diff;
        w_c_acc[KAP_LOOP_ACC_SUM_W-1:ACC_LOW_W] <= c_high_sum;
      end
    end

    // End of an estimator period: C/N0, code lock, carrier lock
    if (state[KAP_LOOP_PROC_EST]) begin
      // The detector magnitude is taken as a ones' complement here and
      // its carry added in the next step, to keep the two carry runs of
      // the negation apart.
      if (step[0]) begin
        detector_abs <= w_d_acc[KAP_LOOP_DACC_W-1] ? ~w_d_acc : w_d_acc;
        detector_negative <= w_d_acc[KAP_LOOP_DACC_W-1];
      end
      if (step[1]) begin
        div_num <= detector_abs + {{(KAP_LOOP_DACC_W - 1) {1'b0}}, detector_negative};
        div_den <= {1'b0, w_c_acc};
      end
      if (step[3]) log_signal <= log_value;
      if (step[4]) log_diff <= {1'b0, log_signal} - {1'b0, log_value};
      if (step[8]) begin
        if (!cn0_defined || cn0_raw[KAP_LOOP_PROD_W-1]) begin
          w_cn0 <= {KAP_LOOP_CN0_W{1'b0}};
        end else if (cn0_raw[KAP_LOOP_PROD_W-2:KAP_LOOP_CN0_W] != 0) begin
          w_cn0 <= {KAP_LOOP_CN0_W{1'b1}};
        end else begin
          w_cn0 <= cn0_raw[KAP_LOOP_CN0_W-1:0];
        end
      end
      if (step[9]) begin
        if (code_on == 0) begin
          w_code_lock <= 1'b0;
        end else if (w_cn0 >= code_threshold) begin
          w_code_lock <= 1'b1;
        end else if ({1'b0, w_cn0} + CODE_HYSTERESIS < {1'b0, code_threshold}) begin
          w_code_lock <= 1'b0;
        end
      end
      if (step[10]) begin
        if (div_done) begin
          if (carr_on == 0) begin
            w_carr_lock <= 1'b0;
          end else if (!w_carr_lock) begin
            if (!w_d_acc[KAP_LOOP_DACC_W-1] &&
                (div_quot >= {carr_on, {KAP_LOOP_CARR_THR_SHIFT{1'b0}}})) begin
              w_carr_lock <= 1'b1;
            end
          end else if (w_d_acc[KAP_LOOP_DACC_W-1] ||
                       (div_quot < {carr_off, {KAP_LOOP_CARR_THR_SHIFT{1'b0}}})) begin
            w_carr_lock <= 1'b0;
          end
          w_count <= {KAP_LOOP_COUNT_W{1'b0}};
          w_p_acc <= {KAP_LOOP_ACC_SUM_W{1'b0}};
          w_n_acc <= {KAP_LOOP_ACC_SUM_W{1'b0}};
          w_gi <= {KAP_LOOP_GROUP_W{1'b0}};
          w_gq <= {KAP_LOOP_GROUP_W{1'b0}};
          w_d_acc <= {KAP_LOOP_DACC_W{1'b0}};
          w_c_acc <= {KAP_LOOP_ACC_SUM_W{1'b0}};
        end
      end
    end

    // Discriminators
    if (state[KAP_LOOP_PROC_PLL]) begin
      if (cordic_done) begin
        phi <= cordic_angle;
      end
    end
    if (state[KAP_LOOP_PROC_FLL]) begin
      if (step[0]) begin
        omega <= {KAP_LOOP_ANGLE_W{1'b0}};
      end
      if (cordic_done) begin
        omega <= cordic_angle;
      end
    end
    if (state[KAP_LOOP_PROC_EARLY]) begin
      if (cordic_done) begin
        mag_early <= cordic_mag[KAP_LOOP_MAG_W-1:0];
      end
    end
    if (state[KAP_LOOP_PROC_LATE]) begin
      if (cordic_done) begin
        mag_late_high <= cordic_mag[KAP_LOOP_MAG_W-1:MAG_LOW_W];
        early_minus_late_low <= {1'b0, mag_early[MAG_LOW_W-1:0]} - {1'b0, late_low};
        late_minus_early_low <= {1'b0, late_low} - {1'b0, mag_early[MAG_LOW_W-1:0]};
        early_plus_late_low <= {1'b0, mag_early[MAG_LOW_W-1:0]} + {1'b0, late_low};
      end
    end
    if (state[KAP_LOOP_PROC_DLL]) begin
      if (step[0]) begin
        early_ahead <= !early_minus_late[KAP_LOOP_MAG_W];
        div_num <= {
          {(KAP_LOOP_DIV_W - KAP_LOOP_MAG_W) {1'b0}},
          early_minus_late[KAP_LOOP_MAG_W] ? late_minus_early[KAP_LOOP_MAG_W-1:0] :
              early_minus_late[KAP_LOOP_MAG_W-1:0]
        };
        div_den <= {{(KAP_LOOP_DIV_W - KAP_LOOP_MAG_W - 1) {1'b0}}, early_plus_late};
      end
      if (div_done) begin
        dq <= early_ahead ? {1'b0, div_quot[KAP_LOOP_QUOT_W-1:1]} :
            -{1'b0, div_quot[KAP_LOOP_QUOT_W-1:1]};
      end
    end

    // Bit synchronization and navigation bits
    if (state[KAP_LOOP_PROC_BITSYNC]) begin
      if (step[0]) begin
        {nav_carry, nav_sum[NAV_LOW_W-1:0]} <= nav_low_sum;
        w_phase <= phase_next;
        sync_candidate <= !w_bit_sync && w_carr_lock && (bs_k != 0) && w_prev_ok &&
            (ir[KAP_LOOP_RED_W-1] != w_prev_i[KAP_LOOP_RED_W-1]);
      end
      if (step[1]) begin
        nav_sum[KAP_LOOP_NAV_W-1:NAV_LOW_W] <= nav_high_sum;
        for (hist_bin = 0; hist_bin < KAP_LOOP_HIST_BINS; hist_bin = hist_bin + 1) begin
          if (sync_candidate && (hist_bin[KAP_LOOP_BIT_PHASE_W-1:0] == w_phase) &&
              (hist_current != KAP_LOOP_HIST_MAX)) begin
            w_hist[hist_bin*KAP_LOOP_HIST_W+:KAP_LOOP_HIST_W] <= hist_current + 1'b1;
          end
        end
      end
      if (step[2]) begin
        if (sync_found) begin
          w_bit_sync  <= 1'b1;
          w_bit_start <= w_phase;
        end
        nav_restart <= sync_found || (w_phase == w_bit_start);
      end
      if (step[3]) begin
        if (w_bit_sync) begin
          w_nav_acc <= nav_restart ? p_i_nav : nav_sum;
        end
        nav_end <= w_bit_sync && (phase_next == w_bit_start);
      end
      if (step[4]) begin
        nav_valid <= nav_end;
        nav_bit   <= nav_end && w_nav_acc[KAP_LOOP_NAV_W-1];
      end
    end

    // Carrier filter, each 48-bit add in two halves
    if (state[KAP_LOOP_PROC_CARRIER]) begin
      if (step[0]) begin
        term <= ((pll_k1 != 0) && (pll_k2 != 0)) ? phi_wide << pll_k2 : {KAP_LOOP_NU_W{1'b0}};
      end
      if (step[3]) term <= (fll_kf != 0) ? omega_wide << fll_kf : {KAP_LOOP_NU_W{1'b0}};
      if (step[6]) term <= (pll_k1 != 0) ? phi_wide << pll_k1 : {KAP_LOOP_NU_W{1'b0}};
      if (step[1] || step[4]) begin
        w_nu[KAP_LOOP_NU_HALF_W-1:0] <= low_sum[KAP_LOOP_NU_HALF_W-1:0];
        term_carry <= low_sum[KAP_LOOP_NU_HALF_W];
      end
      if (step[2] || step[5]) w_nu[KAP_LOOP_NU_W-1:KAP_LOOP_NU_HALF_W] <= high_sum;
      if (step[7]) begin
        prop_low   <= low_sum[KAP_LOOP_NU_HALF_W-1:KAP_LOOP_NU_FRAC_W];
        term_carry <= low_sum[KAP_LOOP_NU_HALF_W];
      end
      if (step[8]) f_new <= {high_sum, prop_low};
    end

    // Code filter: carrier aiding and DLL
    if (state[KAP_LOOP_PROC_CODE]) begin
      if (step[0]) freq_delta <= $signed({f_new[31], f_new}) - $signed({w_f0[31], w_f0});
      if (step[1]) begin
        aid_input <= (freq_scaled > AID_LIMIT_HIGH) ? AID_MAX :
            (freq_scaled < AID_LIMIT_LOW) ? AID_MIN : freq_scaled[KAP_LOOP_AID_W-1:0];
        dll <= (dll_kd != 0) ? dq_shifted[31:9] : 23'sd0;
      end
      // The code increment is summed in place in halves, the DLL term
      // first and the aiding term once its product is ready, and the
      // limits are compared a step before they apply.
      if (step[2]) {inc_carry, inc_sum[INC_LOW_W-1:0]} <= inc_dll_low;
      if (step[3]) inc_sum[33:INC_LOW_W] <= inc_dll_high;
      if (step[5]) {inc_carry, inc_sum[INC_LOW_W-1:0]} <= inc_aid_low;
      if (step[6]) inc_sum[33:INC_LOW_W] <= inc_aid_high;
      if (step[7]) begin
        inc_below <= (inc_sum < INC_MIN);
        inc_above <= (inc_sum > INC_MAX);
      end
      if (step[8]) begin
        if (inc_below) begin
          inc_new <= INC_MIN[31:0];
        end else if (inc_above) begin
          inc_new <= INC_MAX[31:0];
        end else begin
          inc_new <= inc_sum[31:0];
        end
      end
    end

  end

  assign loop_track_enabled = loop_enabled;
  assign loop_track_period_end = est_on && ({1'b0, w_count} >= period);
  assign loop_track_prev_ok = w_prev_ok;
  assign loop_track_cordic_done = cordic_done;
  assign loop_track_div_done = div_done;
  assign loop_track_carr_lock = w_carr_lock;
  assign loop_track_code_lock = w_code_lock;
  assign loop_track_bit_sync = w_bit_sync;
  assign loop_track_nav_valid = nav_valid;
  assign loop_track_nav_bit = nav_bit;
  assign loop_track_cn0 = w_cn0;
  assign loop_track_freq_new = f_new;
  assign loop_track_inc_new = inc_new;

endmodule
