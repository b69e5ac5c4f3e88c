// Stage 4: the channel word after the block, the closing dump, the latch entry
// and the lane routing into the closing and the open sums. A start on the last
// chip can meet its first epoch in its own block, so the closing lane of a
// start is found here from the new-frame phases rather than in stage 2.
module kap_corr_next #(
    parameter HAS_GLONASS = 1
) (
    clk_core,
    rst_core_n,
    active_s3,
    pending_s3,
    pend_start_s3,
    start_s3,
    start_late_s3,
    epoch_s3,
    land_s3,
    land_reconf_s3,
    land_retune_s3,
    land_stop_s3,
    code_change_s3,
    jump_s3,
    loss_in_s3,
    loss_after_s3,
    active_after_s3,
    first_s3,
    due_s3,
    start_at_last_s3,
    event_lane_s3,
    chip_base_s3,
    len_old_s3,
    len_new_s3,
    theta_event_s3,
    inc_new_s3,
    freq_new_s3,
    word_s3,
    code_staged_s3,
    loop_staged_s3,
    seq_staged_s3,
    valid_s4,
    ch_s4,
    count_s4,
    latch_hit_s4,
    latch_lane_s4,
    latch_seq_s4,
    phase_s4,
    theta_s4,
    word_next_s4,
    first_next_s4,
    window_old_s4,
    window_new_s4,
    latch_wr_s5,
    latch_data_s5,
    dump_s5,
    dump_meta_s5,
    due_next_s5,
    mask_close_s5,
    mask_open_s5,
    fresh_close_s5,
    fresh_open_s5
);

  `include "kap_defs.vh"
  `include "kap_cgen.vh"
  `include "kap_corr.vh"

  localparam WINDOW_W = KAP_CGEN_WIN_W + KAP_CGEN_NWIN_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire active_s3;
  input wire pending_s3;
  input wire pend_start_s3;
  input wire start_s3;
  input wire start_late_s3;
  input wire epoch_s3;
  input wire land_s3;
  input wire land_reconf_s3;
  input wire land_retune_s3;
  input wire land_stop_s3;
  input wire code_change_s3;
  input wire jump_s3;
  input wire loss_in_s3;
  input wire loss_after_s3;
  input wire active_after_s3;
  input wire first_s3;
  input wire due_s3;
  input wire start_at_last_s3;
  input wire [CORR_LANE_W-1:0] event_lane_s3;
  input wire [KAP_CHIP_W-1:0] chip_base_s3;
  input wire [KAP_CHIP_W-1:0] len_old_s3;
  input wire [KAP_CHIP_W-1:0] len_new_s3;
  input wire [CORR_THETA_W-1:0] theta_event_s3;
  input wire [CORR_WORD_W-1:0] inc_new_s3;
  input wire [CORR_WORD_W-1:0] freq_new_s3;
  input wire [CW_W-1:0] word_s3;
  input wire [CW_CODE_W-1:0] code_staged_s3;
  input wire [KAP_LOOP_PARAM_W-1:0] loop_staged_s3;
  input wire [KAP_SEQ_W-1:0] seq_staged_s3;
  input wire valid_s4;
  input wire [KAP_CH_W-1:0] ch_s4;
  input wire [KAP_COUNT_W-4:0] count_s4;
  input wire latch_hit_s4;
  input wire [2:0] latch_lane_s4;
  input wire [7:0] latch_seq_s4;
  input wire [CORR_POINTS*CORR_PHASE_W-1:0] phase_s4;
  input wire [CORR_POINTS*CORR_THETA_W-1:0] theta_s4;
  output wire [CW_W-1:0] word_next_s4;
  output wire first_next_s4;
  output wire [WINDOW_W-1:0] window_old_s4;
  output wire [WINDOW_W-1:0] window_new_s4;
  output reg latch_wr_s5;
  output reg [LATCH_W-1:0] latch_data_s5;
  output reg dump_s5;
  output reg [DP_P_I_LSB-1:0] dump_meta_s5;
  output reg due_next_s5;
  output reg [KAP_LANES-1:0] mask_close_s5;
  output reg [KAP_LANES-1:0] mask_open_s5;
  output reg fresh_close_s5;
  output reg fresh_open_s5;

  integer point;

  // Stage 4 registers
  reg active_s4;
  reg pending_s4;
  reg pend_start_s4;
  reg start_s4;
  reg start_late_s4;
  reg epoch_s4;
  reg land_s4;
  reg land_reconf_s4;
  reg land_retune_s4;
  reg land_stop_s4;
  reg code_change_s4;
  reg jump_s4;
  reg loss_in_s4;
  reg loss_after_s4;
  reg active_after_s4;
  reg first_s4;
  reg due_s4;
  reg start_at_last_s4;
  reg [CORR_LANE_W-1:0] event_lane_s4;
  reg [KAP_CHIP_W-1:0] chip_base_s4;
  reg [KAP_CHIP_W-1:0] len_old_s4;
  reg [KAP_CHIP_W-1:0] len_new_s4;
  reg [CORR_THETA_W-1:0] theta_event_s4;
  reg [CORR_WORD_W-1:0] inc_new_s4;
  reg [CORR_WORD_W-1:0] freq_new_s4;
  reg [CW_W-1:0] word_s4;
  reg [CW_CODE_W-1:0] code_staged_s4;
  reg [KAP_LOOP_PARAM_W-1:0] loop_staged_s4;
  reg [KAP_SEQ_W-1:0] seq_staged_s4;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      active_s4 <= 1'b0;
      pending_s4 <= 1'b0;
      pend_start_s4 <= 1'b0;
      start_s4 <= 1'b0;
      start_late_s4 <= 1'b0;
      epoch_s4 <= 1'b0;
      land_s4 <= 1'b0;
      land_reconf_s4 <= 1'b0;
      land_retune_s4 <= 1'b0;
      land_stop_s4 <= 1'b0;
      code_change_s4 <= 1'b0;
      jump_s4 <= 1'b0;
      loss_in_s4 <= 1'b0;
      loss_after_s4 <= 1'b0;
      active_after_s4 <= 1'b0;
      first_s4 <= 1'b0;
      due_s4 <= 1'b0;
      start_at_last_s4 <= 1'b0;
      event_lane_s4 <= CORR_NO_LANE;
    end else begin
      active_s4 <= active_s3;
      pending_s4 <= pending_s3;
      pend_start_s4 <= pend_start_s3;
      start_s4 <= start_s3;
      start_late_s4 <= start_late_s3;
      epoch_s4 <= epoch_s3;
      land_s4 <= land_s3;
      land_reconf_s4 <= land_reconf_s3;
      land_retune_s4 <= land_retune_s3;
      land_stop_s4 <= land_stop_s3;
      code_change_s4 <= code_change_s3;
      jump_s4 <= jump_s3;
      loss_in_s4 <= loss_in_s3;
      loss_after_s4 <= loss_after_s3;
      active_after_s4 <= active_after_s3;
      first_s4 <= first_s3;
      due_s4 <= due_s3;
      start_at_last_s4 <= start_at_last_s3;
      event_lane_s4 <= event_lane_s3;
    end
  end

  always @(posedge clk_core) begin
    chip_base_s4 <= chip_base_s3;
    len_old_s4 <= len_old_s3;
    len_new_s4 <= len_new_s3;
    theta_event_s4 <= theta_event_s3;
    inc_new_s4 <= inc_new_s3;
    freq_new_s4 <= freq_new_s3;
    word_s4 <= word_s3;
    code_staged_s4 <= code_staged_s3;
    loop_staged_s4 <= loop_staged_s3;
    seq_staged_s4 <= seq_staged_s3;
  end

  // Old fields
  wire [CW_CODE_W-1:0] code_old_s4;
  wire [KAP_CHIP_W-1:0] chip_old_s4;
  wire [CORR_WORD_W-1:0] inc_old_s4;
  wire [CORR_WORD_W-1:0] freq_old_s4;
  wire [KAP_LOOP_PARAM_W-1:0] loop_old_s4;
  wire [KAP_GEN_W-1:0] gen_old_s4;
  wire [KAP_RUN_W-1:0] run_old_s4;
  wire [KAP_SEQ_W-1:0] seq_old_s4;
  wire [KAP_EPOCH_CNT_W-1:0] epoch_cnt_old_s4;
  wire partial_old_s4;

  assign code_old_s4 = word_s4[CW_CODE_W-1:0];
  assign chip_old_s4 = word_s4[CW_CHIP_LSB+:KAP_CHIP_W];
  assign inc_old_s4 = word_s4[CW_INC_LSB+:CORR_WORD_W];
  assign freq_old_s4 = word_s4[CW_FREQ_LSB+:CORR_WORD_W];
  assign loop_old_s4 = word_s4[CW_LOOP_LSB+:KAP_LOOP_PARAM_W];
  assign gen_old_s4 = word_s4[CW_GEN_LSB+:KAP_GEN_W];
  assign run_old_s4 = word_s4[CW_RUN_LSB+:KAP_RUN_W];
  assign seq_old_s4 = word_s4[CW_SEQ_LSB+:KAP_SEQ_W];
  assign epoch_cnt_old_s4 = word_s4[CW_EPOCH_CNT_LSB+:KAP_EPOCH_CNT_W];
  assign partial_old_s4 = word_s4[CW_PARTIAL_BIT];

  // Lane points
  wire [CORR_PHASE_W-1:0] phase_last_s4;
  wire [CORR_PHASE_W-1:0] phase_end_s4;
  wire [CORR_THETA_W-1:0] theta_end_s4;
  wire [KAP_LANES-1:0] carry_s4;

  assign phase_last_s4 = phase_s4[(KAP_LANES-1)*CORR_PHASE_W+:CORR_PHASE_W];
  assign phase_end_s4  = phase_s4[KAP_LANES*CORR_PHASE_W+:CORR_PHASE_W];
  assign theta_end_s4  = theta_s4[KAP_LANES*CORR_THETA_W+:CORR_THETA_W];

  genvar lane;
  generate
    for (lane = 0; lane < KAP_LANES; lane = lane + 1) begin : g_carry
      assign carry_s4[lane] = phase_s4[lane*CORR_PHASE_W+CORR_FRAC_W];
    end
  endgenerate

  // First epoch of a start in its own block
  reg [CORR_LANE_W-1:0] start_epoch_lane_s4;

  always @(*) begin
    start_epoch_lane_s4 = CORR_NO_LANE;
    for (point = KAP_LANES - 1; point > 0; point = point - 1) begin
      if (start_at_last_s4 && carry_s4[point] && (point > event_lane_s4)) begin
        start_epoch_lane_s4 = point[CORR_LANE_W-1:0];
      end
    end
  end

  wire close_old_s4;
  wire close_start_s4;
  wire close_s4;
  wire [CORR_LANE_W-1:0] close_lane_s4;
  wire [CORR_LANE_W-1:0] open_lane_s4;
  wire event_s4;

  assign close_old_s4 = epoch_s4;
  assign close_start_s4 = (start_epoch_lane_s4 != CORR_NO_LANE);
  assign close_s4 = close_old_s4 || close_start_s4;
  assign close_lane_s4 = close_start_s4 ? start_epoch_lane_s4 : event_lane_s4;
  assign open_lane_s4 = close_s4 ? close_lane_s4 : start_s4 ? event_lane_s4 : {CORR_LANE_W{1'b0}};
  assign event_s4 = (event_lane_s4 != CORR_NO_LANE);

  // Code after the block
  wire [CW_CODE_W-1:0] code_after_s4;
  wire [KAP_CHIP_W-1:0] len_after_s4;
  wire [KAP_CGEN_REG_W-1:0] g1_next_s4;
  wire [KAP_CGEN_REG_W-1:0] g2_next_s4;
  wire [KAP_CGEN_WIN_W-1:0] win_next_s4;
  wire [KAP_CGEN_NWIN_W-1:0] nwin_next_s4;

  assign code_after_s4 = code_change_s4 ? code_staged_s4 : code_old_s4;
  assign len_after_s4  = code_change_s4 ? len_new_s4 : len_old_s4;

  kap_cgen_advance #(
      .HAS_GLONASS(HAS_GLONASS)
  ) u_advance (
      .cgen_mode(code_after_s4[CW_MODE_BIT]),
      .cgen_g1_poly(code_after_s4[CW_G1_POLY_LSB+:KAP_CGEN_REG_W]),
      .cgen_g2_poly(code_after_s4[CW_G2_POLY_LSB+:KAP_CGEN_REG_W]),
      .cgen_g1_mask(code_after_s4[CW_G1_MASK_LSB+:KAP_CGEN_REG_W]),
      .cgen_g2_mask(code_after_s4[CW_G2_MASK_LSB+:KAP_CGEN_REG_W]),
      .cgen_nz_g1_mask(code_after_s4[CW_NZ_G1_MASK_LSB+:KAP_CGEN_REG_W]),
      .cgen_nz_g2_mask(code_after_s4[CW_NZ_G2_MASK_LSB+:KAP_CGEN_REG_W]),
      .cgen_g1_state(code_after_s4[CW_G1_STATE_LSB+:KAP_CGEN_REG_W]),
      .cgen_g2_state(code_after_s4[CW_G2_STATE_LSB+:KAP_CGEN_REG_W]),
      .cgen_win(code_after_s4[CW_WIN_LSB+:KAP_CGEN_WIN_W]),
      .cgen_nwin(code_after_s4[CW_NWIN_LSB+:KAP_CGEN_NWIN_W]),
      .cgen_advance(phase_end_s4[CORR_FRAC_W]),
      .cgen_g1_next(g1_next_s4),
      .cgen_g2_next(g2_next_s4),
      .cgen_win_next(win_next_s4),
      .cgen_nwin_next(nwin_next_s4)
  );

  // Chip index after the block. It keeps the value L when lane 8 is the epoch,
  // and drops by L when the epoch fell inside the block.
  wire [  KAP_CHIP_W:0] chip_last_s4;
  wire [KAP_CHIP_W-1:0] chip_next_s4;

  assign chip_last_s4 = {1'b0, chip_base_s4} + phase_last_s4[CORR_FRAC_W];
  assign chip_next_s4 = chip_base_s4 + phase_end_s4[CORR_FRAC_W] -
      ((chip_last_s4 >= {1'b0, len_after_s4}) ? len_after_s4 : {KAP_CHIP_W{1'b0}});

  // Counters after the block
  wire [KAP_EPOCH_CNT_W-1:0] epoch_cnt_step_s4;
  wire [KAP_EPOCH_CNT_W-1:0] epoch_cnt_next_s4;
  wire partial_next_s4;

  assign epoch_cnt_step_s4 = epoch_cnt_old_s4 + 1'b1;
  assign epoch_cnt_next_s4 = start_s4 ? {{(KAP_EPOCH_CNT_W - 1) {1'b0}}, close_start_s4} :
      land_reconf_s4 ? {KAP_EPOCH_CNT_W{1'b0}} : epoch_s4 ? epoch_cnt_step_s4 : epoch_cnt_old_s4;
  assign partial_next_s4 = start_s4 ? !close_start_s4 : land_reconf_s4 ? jump_s4 :
      epoch_s4 ? 1'b0 : partial_old_s4;
  assign first_next_s4 = start_s4 ? !close_start_s4 : land_reconf_s4 ? 1'b1 :
      epoch_s4 ? 1'b0 : first_s4;

  // Channel word after the block
  assign word_next_s4[CW_CODE_W-1:0] = {
    nwin_next_s4, win_next_s4, g2_next_s4, g1_next_s4, code_after_s4[CW_G1_STATE_LSB-1:0]
  };
  assign word_next_s4[CW_CHIP_LSB+:KAP_CHIP_W] = chip_next_s4;
  assign word_next_s4[CW_FRAC_LSB+:CORR_FRAC_W] = phase_end_s4[CORR_FRAC_W-1:0];
  assign word_next_s4[CW_INC_LSB+:CORR_WORD_W] = event_s4 ? inc_new_s4 : inc_old_s4;
  assign word_next_s4[CW_FREQ_LSB+:CORR_WORD_W] = event_s4 ? freq_new_s4 : freq_old_s4;
  assign word_next_s4[CW_THETA_LSB+:CORR_THETA_W] = theta_end_s4;
  assign word_next_s4[CW_LOOP_LSB+:KAP_LOOP_PARAM_W] =
      (start_s4 || land_reconf_s4 || land_retune_s4) ? loop_staged_s4 : loop_old_s4;
  assign word_next_s4[CW_GEN_LSB+:KAP_GEN_W] = gen_old_s4 + land_s4;
  assign word_next_s4[CW_RUN_LSB+:KAP_RUN_W] = run_old_s4 + code_change_s4;
  assign word_next_s4[CW_SEQ_LSB+:KAP_SEQ_W] = land_s4 ? seq_staged_s4 : seq_old_s4;
  assign word_next_s4[CW_EPOCH_CNT_LSB+:KAP_EPOCH_CNT_W] = epoch_cnt_next_s4;
  assign word_next_s4[CW_PARTIAL_BIT] = partial_next_s4;

  // Windows for the lanes
  assign window_old_s4 = code_old_s4[CW_WIN_LSB+:WINDOW_W];
  assign window_new_s4 = code_staged_s4[CW_WIN_LSB+:WINDOW_W];

  // Closing dump: the old channel, or a start that met its first epoch
  reg  [CORR_THETA_W-1:0] theta_close_s4;
  wire [  DP_P_I_LSB-1:0] dump_meta_s4;

  always @(*) begin
    theta_close_s4 = theta_event_s4;
    for (point = 0; point < KAP_LANES; point = point + 1) begin
      if (close_start_s4 && (start_epoch_lane_s4 == point[CORR_LANE_W-1:0])) begin
        theta_close_s4 = theta_s4[point*CORR_THETA_W+:CORR_THETA_W];
      end
    end
  end

  assign dump_meta_s4[DP_CH_LSB+:KAP_CH_W] = ch_s4;
  assign dump_meta_s4[DP_FIRST_BIT] = close_start_s4 || first_s4;
  assign dump_meta_s4[DP_PARTIAL_BIT] = close_start_s4 || partial_old_s4;
  assign dump_meta_s4[DP_LOSS_BIT] = !close_start_s4 && loss_in_s4;
  assign dump_meta_s4[DP_STOP_BIT] = land_stop_s4;
  assign dump_meta_s4[DP_GEN_LSB+:KAP_GEN_W] = gen_old_s4 + close_start_s4;
  assign dump_meta_s4[DP_SEQ_LSB+:KAP_SEQ_W] = close_start_s4 ? seq_staged_s4 : seq_old_s4;
  assign dump_meta_s4[DP_RUN_LSB+:KAP_RUN_W] = run_old_s4 + close_start_s4;
  assign dump_meta_s4[DP_EPOCH_CNT_LSB+:KAP_EPOCH_CNT_W] = close_start_s4 ?
      {{(KAP_EPOCH_CNT_W - 1) {1'b0}}, 1'b1} : epoch_cnt_step_s4;
  assign dump_meta_s4[DP_EPOCH_COUNT_LSB+:KAP_COUNT_W] = {count_s4, close_lane_s4[2:0]};
  assign dump_meta_s4[DP_CARR_CYCLES_LSB+:KAP_CYCLES_W] = theta_close_s4[CORR_THETA_W-1:CORR_FRAC_W];
  assign dump_meta_s4[DP_CARR_FRAC_LSB+:CORR_FRAC_W] = theta_close_s4[CORR_FRAC_W-1:0];
  assign dump_meta_s4[DP_CARR_FREQ_LSB+:CORR_WORD_W] = close_start_s4 ? freq_new_s4 : freq_old_s4;
  assign dump_meta_s4[DP_CODE_INC_LSB+:CORR_WORD_W] = close_start_s4 ? inc_new_s4 : inc_old_s4;
  assign dump_meta_s4[DP_LOOP_LSB+:KAP_LOOP_PARAM_W] = close_start_s4 ? loop_staged_s4 : loop_old_s4;

  // An update is due at the next epoch only after a full, non-first dump of a
  // run that goes on, with a loop enabled
  wire due_qualify_s4;
  wire due_next_s4;

  assign due_qualify_s4 = close_old_s4 && !partial_old_s4 && !first_s4 &&
      (loop_old_s4 != {KAP_LOOP_PARAM_W{1'b0}}) && !land_reconf_s4 && !land_stop_s4;
  assign due_next_s4 = close_s4 ? due_qualify_s4 : start_s4 ? 1'b0 : due_s4;

  // Lane routing
  reg [KAP_LANES-1:0] mask_close_s4;
  reg [KAP_LANES-1:0] mask_open_s4;

  always @(*) begin
    for (point = 0; point < KAP_LANES; point = point + 1) begin
      mask_close_s4[point] = close_s4 && (point < close_lane_s4) &&
          (active_s4 || (start_s4 && (point >= event_lane_s4)));
      mask_open_s4[point] = active_after_s4 && (point >= open_lane_s4);
    end
  end

  // Latch entry at its lane
  reg [CORR_PHASE_W-1:0] phase_latch_s4;
  reg [CORR_THETA_W-1:0] theta_latch_s4;

  always @(*) begin
    phase_latch_s4 = phase_s4[CORR_PHASE_W-1:0];
    theta_latch_s4 = theta_s4[CORR_THETA_W-1:0];
    for (point = 1; point < KAP_LANES; point = point + 1) begin
      if (latch_lane_s4 == point[2:0]) begin
        phase_latch_s4 = phase_s4[point*CORR_PHASE_W+:CORR_PHASE_W];
        theta_latch_s4 = theta_s4[point*CORR_THETA_W+:CORR_THETA_W];
      end
    end
  end

  wire latch_before_s4;
  wire latch_active_s4;
  wire latch_pending_s4;
  wire latch_loss_s4;
  wire [KAP_GEN_W-1:0] latch_gen_s4;
  wire [KAP_EPOCH_CNT_W-1:0] latch_epoch_cnt_s4;
  wire [KAP_CHIP_W-1:0] latch_base_s4;
  wire [KAP_CHIP_W-1:0] latch_len_s4;
  wire [KAP_CHIP_W:0] latch_raw_s4;
  wire [KAP_CHIP_W-1:0] latch_chip_s4;
  wire [LATCH_W-1:0] latch_data_s4;

  assign latch_before_s4 = ({1'b0, latch_lane_s4} < event_lane_s4);
  assign latch_active_s4 = latch_before_s4 ? active_s4 : active_after_s4;
  assign latch_pending_s4 = pending_s4 && !start_late_s4 && !(land_s4 && !latch_before_s4);
  assign latch_loss_s4 = latch_before_s4 ? loss_in_s4 : loss_after_s4;
  assign latch_gen_s4 = gen_old_s4 + (land_s4 && !latch_before_s4);
  assign latch_epoch_cnt_s4 = latch_before_s4 ? epoch_cnt_old_s4 :
      start_s4 ? {{(KAP_EPOCH_CNT_W - 1) {1'b0}},
                  close_start_s4 && ({1'b0, latch_lane_s4} >= start_epoch_lane_s4)} :
      land_reconf_s4 ? {KAP_EPOCH_CNT_W{1'b0}} : epoch_cnt_step_s4;
  assign latch_base_s4 = latch_before_s4 ? chip_old_s4 : chip_base_s4;
  assign latch_len_s4 = latch_before_s4 ? len_old_s4 : len_after_s4;
  assign latch_raw_s4 = {1'b0, latch_base_s4} + phase_latch_s4[CORR_FRAC_W];
  assign latch_chip_s4 = (latch_raw_s4 >= {1'b0, latch_len_s4}) ?
      latch_raw_s4[KAP_CHIP_W-1:0] - latch_len_s4 : latch_raw_s4[KAP_CHIP_W-1:0];

  assign latch_data_s4[LT_SEQ_LSB+:8] = latch_seq_s4;
  assign latch_data_s4[LT_VALID_BIT] = latch_active_s4 && !latch_pending_s4 && !latch_loss_s4;
  assign latch_data_s4[LT_IDLE_BIT] = !latch_active_s4;
  assign latch_data_s4[LT_PENDING_BIT] = latch_pending_s4;
  assign latch_data_s4[LT_LOSS_BIT] = latch_loss_s4;
  assign latch_data_s4[LT_WAITING_BIT] = !latch_active_s4 && latch_pending_s4 && pend_start_s4;
  assign latch_data_s4[LT_GEN_LSB-1:LT_WAITING_BIT+1] = {(LT_GEN_LSB - LT_WAITING_BIT - 1) {1'b0}};
  assign latch_data_s4[LT_GEN_LSB+:KAP_GEN_W] = latch_gen_s4;
  assign latch_data_s4[LT_EPOCH_CNT_LSB-1:LT_GEN_LSB+KAP_GEN_W] =
      {(LT_EPOCH_CNT_LSB - LT_GEN_LSB - KAP_GEN_W) {1'b0}};

  // An idle channel reports no phase at all rather than whatever its word holds
  assign latch_data_s4[LATCH_W-1:LT_EPOCH_CNT_LSB] = latch_active_s4 ? {
    theta_latch_s4[CORR_FRAC_W-1:0],
    {(LT_CARR_FRAC_LSB - LT_CARR_CYCLES_LSB - KAP_CYCLES_W) {1'b0}},
    theta_latch_s4[CORR_THETA_W-1:CORR_FRAC_W],
    phase_latch_s4[CORR_FRAC_W-1:0],
    {(LT_CODE_FRAC_LSB - LT_CHIP_LSB - KAP_CHIP_W) {1'b0}},
    latch_chip_s4,
    latch_epoch_cnt_s4
  } : {(LATCH_W - LT_EPOCH_CNT_LSB) {1'b0}};

  // Stage 5 registers
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      latch_wr_s5 <= 1'b0;
      dump_s5 <= 1'b0;
      due_next_s5 <= 1'b0;
      mask_close_s5 <= {KAP_LANES{1'b0}};
      mask_open_s5 <= {KAP_LANES{1'b0}};
      fresh_close_s5 <= 1'b0;
      fresh_open_s5 <= 1'b0;
    end else begin
      latch_wr_s5 <= valid_s4 && latch_hit_s4;
      dump_s5 <= close_s4;
      due_next_s5 <= due_next_s4;
      mask_close_s5 <= mask_close_s4;
      mask_open_s5 <= mask_open_s4;
      fresh_close_s5 <= close_start_s4;
      fresh_open_s5 <= close_s4 || start_s4;
    end
  end

  always @(posedge clk_core) begin
    latch_data_s5 <= latch_data_s4;
    dump_meta_s5  <= dump_meta_s4;
  end

endmodule
