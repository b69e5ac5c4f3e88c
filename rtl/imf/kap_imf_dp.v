// Sample side of the interference mitigation front end. Every register moves
// only on a valid input sample (a step): the blanker and its delay line, two
// notch stages, the requantizer and the output select, 19 steps from input to
// output. Around them sit the window counter and the window-end processing one
// step after each window's last step, the load of a new configuration at the
// first step after a request, the sticky flags and events, and the capture of
// one status bundle per window end when the status crossing is free.
module kap_imf_dp (
    clk,
    rst_n,
    in_valid,
    in_i,
    in_q,
    out_valid,
    out_i,
    out_q,
    cfg_pending,
    cfg_data,
    cfg_take,
    loaded,
    stat_idle,
    stat_send,
    stat_data
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_imf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILL_W = 5;
  localparam [FILL_W-1:0] FILL_FULL = IMF_LATENCY;
  localparam [FILL_W-1:0] FILL_LINE = IMF_DELAY;
  localparam POS_W = IMF_WIN_MAX;
  localparam JUMP_W = 10;
  localparam [IMF_SKIP_W-1:0] SKIP_MAX = {IMF_SKIP_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [IMF_SAMPLE_W-1:0] in_i;
  input wire [IMF_SAMPLE_W-1:0] in_q;
  output reg out_valid;
  output reg [IMF_SAMPLE_W-1:0] out_i;
  output reg [IMF_SAMPLE_W-1:0] out_q;
  input wire cfg_pending;
  // Reserved register bits travel in the bundle unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [IMF_CFG_W-1:0] cfg_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire cfg_take;
  output reg loaded;
  input wire stat_idle;
  output wire stat_send;
  output wire [IMF_STAT_W-1:0] stat_data;

  wire step = in_valid;
  wire load = step && cfg_pending;

  assign cfg_take = load;

  // Configuration in effect. The active copy changes only at a load, and
  // during the load step the datapath already runs on the arriving set while
  // the window-end processing still uses the active one. Synthesis drops the
  // bits that are never read (reserved bits, start zeros, CLEAR_FLAGS).
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IMF_CFG_W-1:0] active;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= IMF_CFG_RESET;
    end else if (load) begin
      active <= cfg_data;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [IMF_CFG_W-1:0] now = load ? cfg_data : active;
  /* verilator lint_on UNUSEDSIGNAL */

  // Configuration fields: arriving set (new), active set (act), in effect
  // (now). Reserved bits and fields that one of the three never needs are left
  // unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IMF_REG_W-1:0] new_ctrl = cfg_data[IMF_CFG_CTRL_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] new_n1_z = cfg_data[IMF_CFG_N1_Z_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] new_n2_z = cfg_data[IMF_CFG_N2_Z_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] new_thr = cfg_data[IMF_CFG_BLANK_THR_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] new_gain = cfg_data[IMF_CFG_GAIN_LSB+:IMF_REG_W];

  wire [IMF_REG_W-1:0] act_ctrl = active[IMF_CFG_CTRL_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] act_thr = active[IMF_CFG_BLANK_THR_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] act_limit = active[IMF_CFG_BLANK_LIMIT_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] act_n1_cfg = active[IMF_CFG_N1_CFG_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] act_n2_cfg = active[IMF_CFG_N2_CFG_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] act_gain = active[IMF_CFG_GAIN_LSB+:IMF_REG_W];
  wire [IMF_SEQ_W-1:0] act_seq = active[IMF_CFG_SEQ_LSB+:IMF_SEQ_W];

  wire [IMF_REG_W-1:0] now_ctrl = now[IMF_CFG_CTRL_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] now_blank = now[IMF_CFG_BLANK_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] now_n1_cfg = now[IMF_CFG_N1_CFG_LSB+:IMF_REG_W];
  wire [IMF_REG_W-1:0] now_n2_cfg = now[IMF_CFG_N2_CFG_LSB+:IMF_REG_W];

  wire [IMF_WIN_W-1:0] act_win = act_ctrl[IMF_CTRL_WIN_LSB+:IMF_WIN_W];
  wire [IMF_WIN_W-1:0] now_win = now_ctrl[IMF_CTRL_WIN_LSB+:IMF_WIN_W];
  wire [IMF_MODE_W-1:0] new_mode1 = new_ctrl[IMF_CTRL_MODE1_LSB+:IMF_MODE_W];
  wire [IMF_MODE_W-1:0] new_mode2 = new_ctrl[IMF_CTRL_MODE2_LSB+:IMF_MODE_W];
  wire [IMF_MODE_W-1:0] act_mode1 = act_ctrl[IMF_CTRL_MODE1_LSB+:IMF_MODE_W];
  wire [IMF_MODE_W-1:0] act_mode2 = act_ctrl[IMF_CTRL_MODE2_LSB+:IMF_MODE_W];
  wire [IMF_MODE_W-1:0] now_mode1 = now_ctrl[IMF_CTRL_MODE1_LSB+:IMF_MODE_W];
  wire [IMF_MODE_W-1:0] now_mode2 = now_ctrl[IMF_CTRL_MODE2_LSB+:IMF_MODE_W];
  wire new_gain_auto = new_ctrl[IMF_CTRL_GAIN_AUTO_BIT];
  wire act_gain_auto = act_ctrl[IMF_CTRL_GAIN_AUTO_BIT];
  /* verilator lint_on UNUSEDSIGNAL */

  // Step count and pipeline fill
  reg [IMF_REG_W-1:0] step_count;
  reg [FILL_W-1:0] fill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count <= {IMF_REG_W{1'b0}};
      fill <= {FILL_W{1'b0}};
    end else if (step) begin
      step_count <= step_count + 1'b1;
      if (fill != FILL_FULL) begin
        fill <= fill + 1'b1;
      end
    end
  end

  // Window position. A load makes its own step position 0 of window 0, and
  // the window-end processing runs at the step after the last one.
  reg [POS_W-1:0] position;
  reg end_pending;

  wire [POS_W-1:0] win_last = ~({POS_W{1'b1}} << now_win);
  wire [POS_W-1:0] position_now = load ? {POS_W{1'b0}} : position;
  wire last_step = position_now == win_last;
  wire window_end = step && end_pending;
  wire restart = window_end || load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position <= {POS_W{1'b0}};
      end_pending <= 1'b0;
    end else if (step) begin
      position <= last_step ? {POS_W{1'b0}} : position_now + 1'b1;
      end_pending <= last_step;
    end
  end

  // Blanker and delay line
  wire [IMF_SAMPLE_W-1:0] line_i;
  wire [IMF_SAMPLE_W-1:0] line_q;
  wire line_blank;
  wire [IMF_THR_W-1:0] thr_end;
  wire over_limit;
  wire [IMF_BCOUNT_W-1:0] blanked_window;
  wire [IMF_BCOUNT_W-1:0] pulses_window;
  wire [IMF_TOTAL_W-1:0] blanked_total;
  wire [IMF_TOTAL_W-1:0] pulses_total;

  kap_imf_blank u_blank (
      .clk           (clk),
      .rst_n         (rst_n),
      .step          (step),
      .load          (load),
      .restart       (restart),
      .window_end    (window_end),
      .filled        (fill >= FILL_LINE),
      .in_i          (in_i),
      .in_q          (in_q),
      .blank_en      (now_ctrl[IMF_CTRL_BLANK_EN_BIT]),
      .hist_w        (now_blank[IMF_BLANK_W_LSB+:IMF_BLANK_WN_W]),
      .hist_n        (now_blank[IMF_BLANK_N_LSB+:IMF_BLANK_WN_W]),
      .pre           (now_blank[IMF_BLANK_PRE_LSB+:IMF_BLANK_PRE_W]),
      .post          (now_blank[IMF_BLANK_POST_LSB+:IMF_BLANK_POST_W]),
      .load_thr      (new_thr[IMF_THR_LSB+:IMF_THR_W]),
      .thr           (act_thr[IMF_THR_LSB+:IMF_THR_W]),
      .adapt         (act_ctrl[IMF_CTRL_BLANK_ADAPT_BIT]),
      .k_gain        (act_thr[IMF_K_LSB+:IMF_K_W]),
      .win           (act_win),
      .limit         (act_limit[IMF_LIMIT_LSB+:IMF_LIMIT_W]),
      .out_i         (line_i),
      .out_q         (line_q),
      .out_blank     (line_blank),
      .thr_end       (thr_end),
      .over_limit    (over_limit),
      .blanked_window(blanked_window),
      .pulses_window (pulses_window),
      .blanked_total (blanked_total),
      .pulses_total  (pulses_total)
  );

  // Notch stages; the chain carries four fractional bits
  localparam CHAIN_EXT_W = IMF_X_W - IMF_SAMPLE_W - IMF_X_FRAC;

  wire signed [IMF_X_W-1:0] chain_i = {
    {CHAIN_EXT_W{line_i[IMF_SAMPLE_W-1]}}, line_i, {IMF_X_FRAC{1'b0}}
  };
  wire signed [IMF_X_W-1:0] chain_q = {
    {CHAIN_EXT_W{line_q[IMF_SAMPLE_W-1]}}, line_q, {IMF_X_FRAC{1'b0}}
  };
  wire start1 = load && (act_mode1 == IMF_MODE_OFF) && (new_mode1 != IMF_MODE_OFF);
  wire stop1 = load && (act_mode1 != IMF_MODE_OFF) && (new_mode1 == IMF_MODE_OFF);
  wire start2 = load && (act_mode2 == IMF_MODE_OFF) && (new_mode2 != IMF_MODE_OFF);
  wire stop2 = load && (act_mode2 != IMF_MODE_OFF) && (new_mode2 == IMF_MODE_OFF);

  wire signed [IMF_X_W-1:0] n1_i;
  wire signed [IMF_X_W-1:0] n1_q;
  wire n1_blank;
  wire n1_filtered;
  wire [2*IMF_Z_W-1:0] n1_z;
  wire [IMF_POW_W-1:0] n1_power_in;
  wire [IMF_POW_W-1:0] n1_power_out;
  wire n1_engaged;
  wire n1_engage;
  wire n1_release;
  wire signed [JUMP_W-1:0] n1_jump;
  wire n1_sat_z;
  wire n1_sat_y;
  wire n1_sat_e;

  kap_imf_notch u_notch1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .restart      (restart),
      .window_end   (window_end),
      .mode         (now_mode1),
      .m_shift      (now_n1_cfg[IMF_NCFG_M_LSB+:IMF_NCFG_M_W]),
      .mu_shift     (now_n1_cfg[IMF_NCFG_MU_LSB+:IMF_NCFG_MU_W]),
      .start        (start1),
      .stop         (stop1),
      .start_z      (new_n1_z[2*IMF_Z_W-1:0]),
      .mode_active  (act_mode1),
      .hold_limit   (act_n1_cfg[IMF_NCFG_H_LSB+:IMF_NCFG_H_W]),
      .ratio_on     (act_n1_cfg[IMF_NCFG_RON_LSB+:IMF_RATIO_W]),
      .ratio_off    (act_n1_cfg[IMF_NCFG_ROFF_LSB+:IMF_RATIO_W]),
      .win          (act_win),
      .in_i         (chain_i),
      .in_q         (chain_q),
      .in_blank     (line_blank),
      .in_filtered  (1'b0),
      .out_i        (n1_i),
      .out_q        (n1_q),
      .out_blank    (n1_blank),
      .out_filtered (n1_filtered),
      .z_now        (n1_z),
      .power_in     (n1_power_in),
      .power_out    (n1_power_out),
      .engaged_end  (n1_engaged),
      .engage_event (n1_engage),
      .release_event(n1_release),
      .gain_jump    (n1_jump),
      .sat_z        (n1_sat_z),
      .sat_y        (n1_sat_y),
      .sat_e        (n1_sat_e)
  );

  wire signed [IMF_X_W-1:0] n2_i;
  wire signed [IMF_X_W-1:0] n2_q;
  wire n2_filtered;
  wire [2*IMF_Z_W-1:0] n2_z;
  wire [IMF_POW_W-1:0] n2_power_in;
  wire [IMF_POW_W-1:0] n2_power_out;
  wire n2_engaged;
  wire n2_engage;
  wire n2_release;
  wire signed [JUMP_W-1:0] n2_jump;
  wire n2_sat_z;
  wire n2_sat_y;
  wire n2_sat_e;

  // The blank flag has no use past stage 2
  /* verilator lint_off UNUSEDSIGNAL */
  wire n2_blank;
  /* verilator lint_on UNUSEDSIGNAL */

  kap_imf_notch u_notch2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .restart      (restart),
      .window_end   (window_end),
      .mode         (now_mode2),
      .m_shift      (now_n2_cfg[IMF_NCFG_M_LSB+:IMF_NCFG_M_W]),
      .mu_shift     (now_n2_cfg[IMF_NCFG_MU_LSB+:IMF_NCFG_MU_W]),
      .start        (start2),
      .stop         (stop2),
      .start_z      (new_n2_z[2*IMF_Z_W-1:0]),
      .mode_active  (act_mode2),
      .hold_limit   (act_n2_cfg[IMF_NCFG_H_LSB+:IMF_NCFG_H_W]),
      .ratio_on     (act_n2_cfg[IMF_NCFG_RON_LSB+:IMF_RATIO_W]),
      .ratio_off    (act_n2_cfg[IMF_NCFG_ROFF_LSB+:IMF_RATIO_W]),
      .win          (act_win),
      .in_i         (n1_i),
      .in_q         (n1_q),
      .in_blank     (n1_blank),
      .in_filtered  (n1_filtered),
      .out_i        (n2_i),
      .out_q        (n2_q),
      .out_blank    (n2_blank),
      .out_filtered (n2_filtered),
      .z_now        (n2_z),
      .power_in     (n2_power_in),
      .power_out    (n2_power_out),
      .engaged_end  (n2_engaged),
      .engage_event (n2_engage),
      .release_event(n2_release),
      .gain_jump    (n2_jump),
      .sat_z        (n2_sat_z),
      .sat_y        (n2_sat_y),
      .sat_e        (n2_sat_e)
  );

  // Requantizer and gain. A load sets the gain for a fixed set, and for an
  // automatic set that follows a fixed one.
  wire load_gain_set = load && (!new_gain_auto || !act_gain_auto);
  wire [IMF_SAMPLE_W-1:0] q_i;
  wire [IMF_SAMPLE_W-1:0] q_q;
  wire q_sat;
  wire [IMF_G_W-1:0] gain_end;
  wire [IMF_A16_W-1:0] level_end;

  kap_imf_requant u_requant (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .restart      (restart),
      .window_end   (window_end),
      .load_gain_set(load_gain_set),
      .load_gain    (new_gain[IMF_GAIN_G_LSB+:IMF_G_W]),
      .gain_auto    (act_gain_auto),
      .gain         (act_gain[IMF_GAIN_G_LSB+:IMF_G_W]),
      .band_low     (act_gain[IMF_GAIN_LOW_LSB+:IMF_BAND_W]),
      .band_high    (act_gain[IMF_GAIN_HIGH_LSB+:IMF_BAND_W]),
      .win          (act_win),
      .engage1      (n1_engage),
      .release1     (n1_release),
      .jump1        (n1_jump),
      .engage2      (n2_engage),
      .release2     (n2_release),
      .jump2        (n2_jump),
      .in_i         (n2_i),
      .in_q         (n2_q),
      .out_i        (q_i),
      .out_q        (q_q),
      .sat_q        (q_sat),
      .gain_end     (gain_end),
      .level_end    (level_end)
  );

  // Raw samples and the filtered flag, aligned with the stage registers
  reg [IMF_SAMPLE_W-1:0] raw1_i;
  reg [IMF_SAMPLE_W-1:0] raw1_q;
  reg [IMF_SAMPLE_W-1:0] raw2_i;
  reg [IMF_SAMPLE_W-1:0] raw2_q;
  reg [IMF_SAMPLE_W-1:0] raw3_i;
  reg [IMF_SAMPLE_W-1:0] raw3_q;
  reg filtered3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw1_i <= {IMF_SAMPLE_W{1'b0}};
      raw1_q <= {IMF_SAMPLE_W{1'b0}};
      raw2_i <= {IMF_SAMPLE_W{1'b0}};
      raw2_q <= {IMF_SAMPLE_W{1'b0}};
      raw3_i <= {IMF_SAMPLE_W{1'b0}};
      raw3_q <= {IMF_SAMPLE_W{1'b0}};
      filtered3 <= 1'b0;
    end else if (step) begin
      raw1_i <= line_i;
      raw1_q <= line_q;
      raw2_i <= raw1_i;
      raw2_q <= raw1_q;
      raw3_i <= raw2_i;
      raw3_q <= raw2_q;
      filtered3 <= n2_filtered;
    end
  end

  // Select
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i <= {IMF_SAMPLE_W{1'b0}};
      out_q <= {IMF_SAMPLE_W{1'b0}};
    end else begin
      out_valid <= step && (fill == FILL_FULL);
      if (step) begin
        out_i <= filtered3 ? q_i : raw3_i;
        out_q <= filtered3 ? q_q : raw3_q;
      end
    end
  end

  // Sticky saturation flags; a load with CLEAR_FLAGS clears them first
  reg  [IMF_FLAG_W-1:0] flags;
  wire [IMF_FLAG_W-1:0] flags_set;

  assign flags_set[IMF_FLAG_Z1] = n1_sat_z;
  assign flags_set[IMF_FLAG_Y1] = n1_sat_y;
  assign flags_set[IMF_FLAG_E1] = n1_sat_e;
  assign flags_set[IMF_FLAG_Z2] = n2_sat_z;
  assign flags_set[IMF_FLAG_Y2] = n2_sat_y;
  assign flags_set[IMF_FLAG_E2] = n2_sat_e;
  assign flags_set[IMF_FLAG_REQUANT] = q_sat;

  wire flags_clear = load && new_ctrl[IMF_CTRL_CLEAR_FLAGS_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags <= {IMF_FLAG_W{1'b0}};
    end else if (step) begin
      flags <= (flags_clear ? {IMF_FLAG_W{1'b0}} : flags) | flags_set;
    end
  end

  // Load record
  reg [IMF_REG_W-1:0] load_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
      load_count <= {IMF_REG_W{1'b0}};
    end else if (load) begin
      loaded <= 1'b1;
      load_count <= step_count - IMF_LATENCY;
    end
  end

  // Events, held until a bundle carries them
  reg  [IMF_EVENT_W-1:0] events_held;
  wire [IMF_EVENT_W-1:0] events_new;

  assign events_new[IMF_EVENT_ENGAGE1] = n1_engage;
  assign events_new[IMF_EVENT_ENGAGE2] = n2_engage;
  assign events_new[IMF_EVENT_RELEASE1] = n1_release;
  assign events_new[IMF_EVENT_RELEASE2] = n2_release;
  assign events_new[IMF_EVENT_BLANK_LIMIT] = over_limit;

  wire [ IMF_EVENT_W-1:0] events_all = events_held | events_new;

  // Window count and skipped windows
  reg  [IMF_WCOUNT_W-1:0] window_count;
  reg  [  IMF_SKIP_W-1:0] skipped;
  wire [IMF_WCOUNT_W-1:0] window_count_next = window_count + 1'b1;

  assign stat_send = window_end && stat_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_held <= {IMF_EVENT_W{1'b0}};
      window_count <= {IMF_WCOUNT_W{1'b0}};
      skipped <= {IMF_SKIP_W{1'b0}};
    end else if (window_end) begin
      window_count <= window_count_next;
      if (stat_send) begin
        events_held <= {IMF_EVENT_W{1'b0}};
        skipped <= {IMF_SKIP_W{1'b0}};
      end else begin
        events_held <= events_all;
        if (skipped != SKIP_MAX) begin
          skipped <= skipped + 1'b1;
        end
      end
    end
  end

  // Status bundle of the window that ended
  wire [IMF_REG_W-1:0] word_apply;
  wire [IMF_REG_W-1:0] word_gain;

  assign word_apply = {
    {(IMF_REG_W - 16) {1'b0}}, skipped, {(8 - IMF_SEQ_W - 1) {1'b0}}, loaded, act_seq
  };
  assign word_gain = {
    level_end, {(8 - IMF_G_W) {1'b0}}, gain_end, {(8 - 2) {1'b0}}, n2_engaged, n1_engaged
  };

  assign stat_data = {
    events_all,
    {(IMF_REG_W - IMF_FLAG_W) {1'b0}},
    flags,
    pulses_total,
    blanked_total,
    {(IMF_REG_W - IMF_BCOUNT_W) {1'b0}},
    pulses_window,
    {(IMF_REG_W - IMF_BCOUNT_W) {1'b0}},
    blanked_window,
    {(IMF_REG_W - IMF_THR_W) {1'b0}},
    thr_end,
    word_gain,
    {(IMF_REG_W - IMF_POW_W) {1'b0}},
    n2_power_out,
    {(IMF_REG_W - IMF_POW_W) {1'b0}},
    n2_power_in,
    n2_z,
    {(IMF_REG_W - IMF_POW_W) {1'b0}},
    n1_power_out,
    {(IMF_REG_W - IMF_POW_W) {1'b0}},
    n1_power_in,
    n1_z,
    load_count,
    word_apply,
    window_count_next
  };

endmodule
