// Front of the slot pipeline. Stage 1 takes the channel word from its flop and
// the shadow entry and the update slot as they leave the RAMs, and advances the
// old NCO words to every lane point of the block. Stage 2 finds the epoch lane
// and decides the start, the landing and the loop update, and picks the base
// phases from which the lanes after the event run under the new words.
module kap_corr_front #(
    parameter HAS_GLONASS = 1
) (
    clk_core,
    rst_core_n,
    valid_s1,
    active_s1,
    pending_s1,
    present_s1,
    loss_s1,
    first_s1,
    due_s1,
    written_s1,
    word_s1,
    shadow_s1,
    update_s1,
    count_s1,
    count_next_s1,
    count_last_s1,
    era_s1,
    gap_s1,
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
    update_clear_s3,
    loop_late_s3,
    loss_in_s3,
    loss_after_s3,
    active_after_s3,
    first_s3,
    due_s3,
    start_at_last_s3,
    event_lane_s3,
    step_pick_s3,
    after_event_s3,
    chip_base_s3,
    len_old_s3,
    len_new_s3,
    rbase_s3,
    theta_event_s3,
    phase_old_s3,
    theta_old_s3,
    inc_new_s3,
    freq_new_s3,
    word_s3,
    code_staged_s3,
    loop_staged_s3,
    seq_staged_s3
);

  `include "kap_defs.vh"
  `include "kap_corr.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire valid_s1;
  input wire active_s1;
  input wire pending_s1;
  input wire present_s1;
  input wire loss_s1;
  input wire first_s1;
  input wire due_s1;
  input wire written_s1;
  input wire [CW_W-1:0] word_s1;
  input wire [SHADOW_W-1:0] shadow_s1;
  input wire [LUPD_W-1:0] update_s1;
  input wire [KAP_COUNT_W-1:0] count_s1;
  input wire [KAP_COUNT_W-4:0] count_next_s1;
  input wire count_last_s1;
  input wire [KAP_ERA_W-1:0] era_s1;
  input wire gap_s1;
  output reg active_s3;
  output reg pending_s3;
  output reg pend_start_s3;
  output reg start_s3;
  output reg start_late_s3;
  output reg epoch_s3;
  output reg land_s3;
  output reg land_reconf_s3;
  output reg land_retune_s3;
  output reg land_stop_s3;
  output reg code_change_s3;
  output reg jump_s3;
  output reg update_clear_s3;
  output reg loop_late_s3;
  output reg loss_in_s3;
  output reg loss_after_s3;
  output reg active_after_s3;
  output reg first_s3;
  output reg due_s3;
  output reg start_at_last_s3;
  output reg [CORR_LANE_W-1:0] event_lane_s3;
  output reg [CORR_POINTS*CORR_PICK_W-1:0] step_pick_s3;
  output reg [CORR_POINTS-1:0] after_event_s3;
  output reg [KAP_CHIP_W-1:0] chip_base_s3;
  output reg [KAP_CHIP_W-1:0] len_old_s3;
  output reg [KAP_CHIP_W-1:0] len_new_s3;
  output reg [CORR_PHASE_W-1:0] rbase_s3;
  output reg [CORR_THETA_W-1:0] theta_event_s3;
  output reg [CORR_POINTS*CORR_PHASE_W-1:0] phase_old_s3;
  output reg [CORR_POINTS*CORR_THETA_W-1:0] theta_old_s3;
  output reg [CORR_WORD_W-1:0] inc_new_s3;
  output reg [CORR_WORD_W-1:0] freq_new_s3;
  output reg [CW_W-1:0] word_s3;
  output reg [CW_CODE_W-1:0] code_staged_s3;
  output reg [KAP_LOOP_PARAM_W-1:0] loop_staged_s3;
  output reg [KAP_SEQ_W-1:0] seq_staged_s3;

  function [KAP_CHIP_W-1:0] code_length;
    input mode;
    begin
      code_length = ((HAS_GLONASS != 0) && mode) ? KAP_LEN_GLO : KAP_LEN_GOLD;
    end
  endfunction

  // Operand picks of kap_corr_step for a lane count. Seven steps are eight
  // less one, the negation taken as ones' complement and carry. Counts over 8
  // pick nothing.
  function [CORR_PICK_W-1:0] step_pick;
    input [CORR_LANE_W-1:0] count;
    begin
      step_pick = {CORR_PICK_W{1'b0}};
      case (count)
        4'd1:    step_pick[CORR_PICK_FIRST_LSB] = 1'b1;
        4'd2:    step_pick[CORR_PICK_FIRST_LSB+1] = 1'b1;
        4'd3: begin
          step_pick[CORR_PICK_FIRST_LSB+1] = 1'b1;
          step_pick[CORR_PICK_SECOND_LSB]  = 1'b1;
        end
        4'd4:    step_pick[CORR_PICK_FIRST_LSB+2] = 1'b1;
        4'd5: begin
          step_pick[CORR_PICK_FIRST_LSB+2] = 1'b1;
          step_pick[CORR_PICK_SECOND_LSB]  = 1'b1;
        end
        4'd6: begin
          step_pick[CORR_PICK_FIRST_LSB+2]  = 1'b1;
          step_pick[CORR_PICK_SECOND_LSB+1] = 1'b1;
        end
        4'd7: begin
          step_pick[CORR_PICK_FIRST_LSB+3] = 1'b1;
          step_pick[CORR_PICK_NOT_BIT]     = 1'b1;
          step_pick[CORR_PICK_CARRY_BIT]   = 1'b1;
        end
        4'd8:    step_pick[CORR_PICK_FIRST_LSB+3] = 1'b1;
        default: ;
      endcase
    end
  endfunction

  integer point;
  genvar lane;

  // Stage 1: fields
  wire [CW_W-1:0] word_clean_s1;
  wire [KAP_CHIP_W-1:0] chip_s1;
  wire [CORR_FRAC_W-1:0] frac_s1;
  wire [CORR_WORD_W-1:0] inc_s1;
  wire [CORR_WORD_W-1:0] freq_s1;
  wire [CORR_THETA_W-1:0] theta_s1;
  wire [KAP_RUN_W-1:0] run_s1;
  wire [KAP_KIND_W-1:0] kind_s1;
  wire [KAP_CHIP_W-1:0] len_old_s1;
  wire [KAP_CHIP_W-1:0] len_new_s1;
  wire [KAP_CHIP_W-1:0] staged_chip_s1;
  wire [CORR_WORD_W-1:0] staged_inc_s1;
  wire [CORR_WORD_W-1:0] staged_freq_s1;
  wire [KAP_COUNT_W-1:0] start_time_s1;
  wire [KAP_ERA_W-1:0] start_era_s1;
  wire [CORR_WORD_W-1:0] update_inc_s1;
  wire [CORR_WORD_W-1:0] update_freq_s1;
  wire [KAP_RUN_W-1:0] update_run_s1;

  // A word never written since reset is idle, and its counters read as zero
  assign word_clean_s1 = written_s1 ? word_s1 : {
    word_s1[CW_W-1:CW_EPOCH_CNT_LSB+KAP_EPOCH_CNT_W],
    {(CW_EPOCH_CNT_LSB + KAP_EPOCH_CNT_W - CW_GEN_LSB) {1'b0}},
    word_s1[CW_GEN_LSB-1:0]
  };

  assign chip_s1 = word_clean_s1[CW_CHIP_LSB+:KAP_CHIP_W];
  assign frac_s1 = word_clean_s1[CW_FRAC_LSB+:CORR_FRAC_W];
  assign inc_s1 = word_clean_s1[CW_INC_LSB+:CORR_WORD_W];
  assign freq_s1 = word_clean_s1[CW_FREQ_LSB+:CORR_WORD_W];
  assign theta_s1 = word_clean_s1[CW_THETA_LSB+:CORR_THETA_W];
  assign run_s1 = word_clean_s1[CW_RUN_LSB+:KAP_RUN_W];
  assign len_old_s1 = code_length(word_clean_s1[CW_MODE_BIT]);

  assign kind_s1 = shadow_s1[SH_KIND_LSB+:KAP_KIND_W];
  assign len_new_s1 = code_length(shadow_s1[SH_MODE_BIT]);
  assign staged_chip_s1 = shadow_s1[SH_CHIP_LSB+:KAP_CHIP_W];
  assign staged_inc_s1 = shadow_s1[SH_CODE_INC_LSB+:CORR_WORD_W];
  assign staged_freq_s1 = shadow_s1[SH_CARR_FREQ_LSB+:CORR_WORD_W];
  assign start_time_s1 = shadow_s1[SH_T_START_LSB+:KAP_COUNT_W];
  assign start_era_s1 = shadow_s1[SH_ERA_LSB+:KAP_ERA_W];

  assign update_inc_s1 = update_s1[LU_CODE_INC_LSB+:CORR_WORD_W];
  assign update_freq_s1 = update_s1[LU_CARR_FREQ_LSB+:CORR_WORD_W];
  assign update_run_s1 = update_s1[LU_RUN_LSB+:KAP_RUN_W];

  // Stage 1: pending kind and update
  wire pend_start_s1;
  wire pend_reconf_s1;
  wire pend_retune_s1;
  wire pend_stop_s1;
  wire update_ok_s1;
  wire take_staged_s1;
  wire [CORR_WORD_W-1:0] inc_cand_s1;
  wire [CORR_WORD_W-1:0] freq_cand_s1;

  assign pend_start_s1 = pending_s1 &&
      ((kind_s1 == KAP_KIND_START) || (kind_s1 == KAP_KIND_START_HO));
  assign pend_reconf_s1 = pending_s1 && (kind_s1 == KAP_KIND_RECONF);
  assign pend_retune_s1 = pending_s1 && (kind_s1 == KAP_KIND_RETUNE);
  assign pend_stop_s1 = pending_s1 && (kind_s1 == KAP_KIND_STOP);
  assign update_ok_s1 = present_s1 && (update_run_s1 == run_s1);

  // Words after the event lane, should there be one
  assign take_staged_s1 = !active_s1 || pend_reconf_s1;
  assign inc_cand_s1 = take_staged_s1 ? staged_inc_s1 : update_ok_s1 ? update_inc_s1 : inc_s1;
  assign freq_cand_s1 = take_staged_s1 ? staged_freq_s1 : update_ok_s1 ? update_freq_s1 : freq_s1;

  // Stage 1: start time against the block
  wire start_past_s1;
  wire start_in_s1;
  wire [2:0] start_lane_s1;

  kap_corr_window u_start_window (
      .value    (start_time_s1),
      .base     (count_s1),
      .base_next(count_next_s1),
      .base_last(count_last_s1),
      .past     (start_past_s1),
      .in_block (start_in_s1),
      .lane     (start_lane_s1)
  );

  // Stage 1: old words at lane points 0 to 8, summed in parts
  localparam LOW_SUM_W = CORR_STEP_LOW_W + 2;
  localparam MID_SUM_W = CORR_STEP_MID_W + 2;

  wire [CORR_POINTS*LOW_SUM_W-1:0] phase_low_s1;
  wire [CORR_POINTS*MID_SUM_W-1:0] phase_middle_s1;
  wire [CORR_POINTS*CORR_PHASE_HIGH_W-1:0] phase_high_s1;
  wire [CORR_POINTS*LOW_SUM_W-1:0] theta_low_s1;
  wire [CORR_POINTS*MID_SUM_W-1:0] theta_middle_s1;
  wire [CORR_POINTS*CORR_THETA_HIGH_W-1:0] theta_high_s1;

  generate
    for (lane = 0; lane < CORR_POINTS; lane = lane + 1) begin : g_old
      kap_corr_step #(
          .WIDTH(CORR_PHASE_W),
          .LOW_W(CORR_STEP_LOW_W),
          .MID_W(CORR_STEP_MID_W)
      ) u_code (
          .base  ({{(CORR_PHASE_W - CORR_FRAC_W) {1'b0}}, frac_s1}),
          .step  ({{(CORR_PHASE_W - CORR_WORD_W) {1'b0}}, inc_s1}),
          .pick  (step_pick(lane[CORR_LANE_W-1:0])),
          .low   (phase_low_s1[lane*LOW_SUM_W+:LOW_SUM_W]),
          .middle(phase_middle_s1[lane*MID_SUM_W+:MID_SUM_W]),
          .high  (phase_high_s1[lane*CORR_PHASE_HIGH_W+:CORR_PHASE_HIGH_W])
      );

      kap_corr_step #(
          .WIDTH(CORR_THETA_W),
          .LOW_W(CORR_STEP_LOW_W),
          .MID_W(CORR_STEP_MID_W)
      ) u_carrier (
          .base  (theta_s1),
          .step  ({{(CORR_THETA_W - CORR_WORD_W) {freq_s1[CORR_WORD_W-1]}}, freq_s1}),
          .pick  (step_pick(lane[CORR_LANE_W-1:0])),
          .low   (theta_low_s1[lane*LOW_SUM_W+:LOW_SUM_W]),
          .middle(theta_middle_s1[lane*MID_SUM_W+:MID_SUM_W]),
          .high  (theta_high_s1[lane*CORR_THETA_HIGH_W+:CORR_THETA_HIGH_W])
      );
    end
  endgenerate

  // Stage 2 registers
  reg active_s2;
  reg pending_s2;
  reg pend_start_s2;
  reg pend_reconf_s2;
  reg pend_retune_s2;
  reg pend_stop_s2;
  reg present_s2;
  reg update_ok_s2;
  reg loss_in_s2;
  reg first_s2;
  reg due_s2;
  reg start_past_s2;
  reg start_in_s2;
  reg era_bad_s2;
  reg jump_staged_s2;
  reg at_len_s2;
  reg at_last_s2;
  reg start_at_last_s2;
  reg [2:0] start_lane_s2;
  reg [CORR_POINTS*LOW_SUM_W-1:0] phase_low_s2;
  reg [CORR_POINTS*MID_SUM_W-1:0] phase_middle_s2;
  reg [CORR_POINTS*CORR_PHASE_HIGH_W-1:0] phase_high_s2;
  reg [CORR_POINTS*LOW_SUM_W-1:0] theta_low_s2;
  reg [CORR_POINTS*MID_SUM_W-1:0] theta_middle_s2;
  reg [CORR_POINTS*CORR_THETA_HIGH_W-1:0] theta_high_s2;
  reg [CORR_WORD_W-1:0] inc_cand_s2;
  reg [CORR_WORD_W-1:0] freq_cand_s2;
  reg [KAP_CHIP_W-1:0] len_old_s2;
  reg [KAP_CHIP_W-1:0] len_new_s2;
  reg [CW_W-1:0] word_s2;
  reg [KAP_CHIP_W-1:0] staged_chip_s2;
  reg [CORR_FRAC_W-1:0] staged_frac_s2;
  reg [CW_CODE_W-1:0] code_staged_s2;
  reg [KAP_LOOP_PARAM_W-1:0] loop_staged_s2;
  reg [KAP_SEQ_W-1:0] seq_staged_s2;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      active_s2 <= 1'b0;
      pending_s2 <= 1'b0;
      pend_start_s2 <= 1'b0;
      pend_reconf_s2 <= 1'b0;
      pend_retune_s2 <= 1'b0;
      pend_stop_s2 <= 1'b0;
      present_s2 <= 1'b0;
      update_ok_s2 <= 1'b0;
      loss_in_s2 <= 1'b0;
      first_s2 <= 1'b0;
      due_s2 <= 1'b0;
      start_past_s2 <= 1'b0;
      start_in_s2 <= 1'b0;
      era_bad_s2 <= 1'b0;
      jump_staged_s2 <= 1'b0;
      at_len_s2 <= 1'b0;
      at_last_s2 <= 1'b0;
      start_at_last_s2 <= 1'b0;
      start_lane_s2 <= 3'd0;
    end else begin
      active_s2 <= valid_s1 && active_s1;
      pending_s2 <= valid_s1 && pending_s1;
      pend_start_s2 <= valid_s1 && pend_start_s1;
      pend_reconf_s2 <= valid_s1 && pend_reconf_s1;
      pend_retune_s2 <= valid_s1 && pend_retune_s1;
      pend_stop_s2 <= valid_s1 && pend_stop_s1;
      present_s2 <= valid_s1 && present_s1;
      update_ok_s2 <= valid_s1 && update_ok_s1;
      loss_in_s2 <= valid_s1 && (loss_s1 || (gap_s1 && active_s1));
      first_s2 <= valid_s1 && first_s1;
      due_s2 <= valid_s1 && due_s1;
      start_past_s2 <= start_past_s1;
      start_in_s2 <= start_in_s1;
      era_bad_s2 <= (start_era_s1 != era_s1);
      jump_staged_s2 <= shadow_s1[SH_JUMP_BIT];
      at_len_s2 <= (chip_s1 == len_old_s1);
      at_last_s2 <= (chip_s1 == len_old_s1 - 1'b1);
      start_at_last_s2 <= (staged_chip_s1 == len_new_s1 - 1'b1);
      start_lane_s2 <= start_lane_s1;
    end
  end

  always @(posedge clk_core) begin
    phase_low_s2 <= phase_low_s1;
    phase_middle_s2 <= phase_middle_s1;
    phase_high_s2 <= phase_high_s1;
    theta_low_s2 <= theta_low_s1;
    theta_middle_s2 <= theta_middle_s1;
    theta_high_s2 <= theta_high_s1;
    inc_cand_s2 <= inc_cand_s1;
    freq_cand_s2 <= freq_cand_s1;
    len_old_s2 <= len_old_s1;
    len_new_s2 <= len_new_s1;
    word_s2 <= word_clean_s1;
    staged_chip_s2 <= staged_chip_s1;
    staged_frac_s2 <= shadow_s1[SH_FRAC_LSB+:CORR_FRAC_W];
    code_staged_s2 <= shadow_s1[SH_MODE_BIT+:CW_CODE_W];
    loop_staged_s2 <= shadow_s1[SH_LOOP_LSB+:KAP_LOOP_PARAM_W];
    seq_staged_s2 <= shadow_s1[SH_SEQ_LSB+:KAP_SEQ_W];
  end

  // Stage 2: carries between the parts
  wire [CORR_POINTS*CORR_PHASE_W-1:0] phase_old_s2;
  wire [CORR_POINTS*CORR_THETA_W-1:0] theta_old_s2;

  generate
    for (lane = 0; lane < CORR_POINTS; lane = lane + 1) begin : g_join
      kap_corr_step_join #(
          .WIDTH(CORR_PHASE_W),
          .LOW_W(CORR_STEP_LOW_W),
          .MID_W(CORR_STEP_MID_W)
      ) u_code (
          .low   (phase_low_s2[lane*LOW_SUM_W+:LOW_SUM_W]),
          .middle(phase_middle_s2[lane*MID_SUM_W+:MID_SUM_W]),
          .high  (phase_high_s2[lane*CORR_PHASE_HIGH_W+:CORR_PHASE_HIGH_W]),
          .sum   (phase_old_s2[lane*CORR_PHASE_W+:CORR_PHASE_W])
      );

      kap_corr_step_join #(
          .WIDTH(CORR_THETA_W),
          .LOW_W(CORR_STEP_LOW_W),
          .MID_W(CORR_STEP_MID_W)
      ) u_carrier (
          .low   (theta_low_s2[lane*LOW_SUM_W+:LOW_SUM_W]),
          .middle(theta_middle_s2[lane*MID_SUM_W+:MID_SUM_W]),
          .high  (theta_high_s2[lane*CORR_THETA_HIGH_W+:CORR_THETA_HIGH_W]),
          .sum   (theta_old_s2[lane*CORR_THETA_W+:CORR_THETA_W])
      );
    end
  endgenerate

  // Stage 2: epoch lane in the old frame. A chip index of L means the epoch
  // fell on lane 8 of the last block, which is lane 0 of this one.
  reg [CORR_LANE_W-1:0] epoch_lane_s2;

  always @(*) begin
    epoch_lane_s2 = CORR_NO_LANE;
    if (at_len_s2) begin
      epoch_lane_s2 = {CORR_LANE_W{1'b0}};
    end else if (at_last_s2) begin
      for (point = KAP_LANES - 1; point > 0; point = point - 1) begin
        if (phase_old_s2[point*CORR_PHASE_W+CORR_FRAC_W]) begin
          epoch_lane_s2 = point[CORR_LANE_W-1:0];
        end
      end
    end
  end

  // Stage 2: decisions
  wire epoch_s2;
  wire start_s2;
  wire start_late_s2;
  wire land_reconf_s2;
  wire land_retune_s2;
  wire land_stop_s2;
  wire land_s2;
  wire code_change_s2;
  wire jump_s2;
  wire load_staged_s2;
  wire [CORR_LANE_W-1:0] event_lane_s2;

  assign epoch_s2 = active_s2 && (epoch_lane_s2 != CORR_NO_LANE);
  assign start_s2 = !active_s2 && pend_start_s2 && !start_past_s2 && !era_bad_s2 && start_in_s2;
  assign start_late_s2 = !active_s2 && pend_start_s2 && (start_past_s2 || era_bad_s2);
  assign land_reconf_s2 = epoch_s2 && pend_reconf_s2;
  assign land_retune_s2 = epoch_s2 && pend_retune_s2;
  assign land_stop_s2 = epoch_s2 && pend_stop_s2;
  assign land_s2 = start_s2 || land_reconf_s2 || land_retune_s2 || land_stop_s2;
  assign code_change_s2 = start_s2 || land_reconf_s2;
  assign jump_s2 = land_reconf_s2 && jump_staged_s2;
  assign load_staged_s2 = start_s2 || jump_s2;
  assign event_lane_s2 = start_s2 ? {1'b0, start_lane_s2} : epoch_s2 ? epoch_lane_s2 : CORR_NO_LANE;

  // Stage 2: step picks of each lane point, counted from the event lane, and
  // whether the point runs under the new words. Counts before the event wrap
  // and are never used.
  generate
    for (lane = 0; lane < CORR_POINTS; lane = lane + 1) begin : g_pick
      wire [CORR_LANE_W-1:0] count_s2 = lane[CORR_LANE_W-1:0] - event_lane_s2;

      always @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          after_event_s3[lane] <= (lane >= CORR_NO_LANE);
          step_pick_s3[lane*CORR_PICK_W+:CORR_PICK_W] <= step_pick(
              lane[CORR_LANE_W-1:0] - CORR_NO_LANE
          );
        end else begin
          after_event_s3[lane] <= (lane >= event_lane_s2);
          step_pick_s3[lane*CORR_PICK_W+:CORR_PICK_W] <= step_pick(count_s2);
        end
      end
    end
  endgenerate

  // Stage 2: old phases at the event lane (lane 8 without an event)
  reg [CORR_PHASE_W-1:0] phase_event_s2;
  reg [CORR_THETA_W-1:0] theta_event_s2;

  always @(*) begin
    phase_event_s2 = phase_old_s2[KAP_LANES*CORR_PHASE_W+:CORR_PHASE_W];
    theta_event_s2 = theta_old_s2[KAP_LANES*CORR_THETA_W+:CORR_THETA_W];
    for (point = 0; point < KAP_LANES; point = point + 1) begin
      if (event_lane_s2 == point[CORR_LANE_W-1:0]) begin
        phase_event_s2 = phase_old_s2[point*CORR_PHASE_W+:CORR_PHASE_W];
        theta_event_s2 = theta_old_s2[point*CORR_THETA_W+:CORR_THETA_W];
      end
    end
  end

  // Stage 2: new frame. A reconfigure without a jump keeps the fraction the old
  // code reached and restarts at chip 0 of the new code; otherwise the old
  // window goes on, and the epoch carry stays in the phase.
  wire [CORR_PHASE_W-1:0] rbase_s2;
  wire [  KAP_CHIP_W-1:0] chip_base_s2;

  assign rbase_s2 = load_staged_s2 ?
      {{(CORR_PHASE_W - CORR_FRAC_W) {1'b0}}, staged_frac_s2} :
      land_reconf_s2 ? {{(CORR_PHASE_W - CORR_FRAC_W) {1'b0}}, phase_event_s2[CORR_FRAC_W-1:0]} :
      phase_event_s2;
  assign chip_base_s2 = load_staged_s2 ? staged_chip_s2 :
      land_reconf_s2 ? {KAP_CHIP_W{1'b0}} : word_s2[CW_CHIP_LSB+:KAP_CHIP_W];

  // Stage 3 registers
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      active_s3 <= 1'b0;
      pending_s3 <= 1'b0;
      pend_start_s3 <= 1'b0;
      start_s3 <= 1'b0;
      start_late_s3 <= 1'b0;
      epoch_s3 <= 1'b0;
      land_s3 <= 1'b0;
      land_reconf_s3 <= 1'b0;
      land_retune_s3 <= 1'b0;
      land_stop_s3 <= 1'b0;
      code_change_s3 <= 1'b0;
      jump_s3 <= 1'b0;
      update_clear_s3 <= 1'b0;
      loop_late_s3 <= 1'b0;
      loss_in_s3 <= 1'b0;
      loss_after_s3 <= 1'b0;
      active_after_s3 <= 1'b0;
      first_s3 <= 1'b0;
      due_s3 <= 1'b0;
      start_at_last_s3 <= 1'b0;
      event_lane_s3 <= CORR_NO_LANE;
    end else begin
      active_s3 <= active_s2;
      pending_s3 <= pending_s2;
      pend_start_s3 <= pend_start_s2;
      start_s3 <= start_s2;
      start_late_s3 <= start_late_s2;
      epoch_s3 <= epoch_s2;
      land_s3 <= land_s2;
      land_reconf_s3 <= land_reconf_s2;
      land_retune_s3 <= land_retune_s2;
      land_stop_s3 <= land_stop_s2;
      code_change_s3 <= code_change_s2;
      jump_s3 <= jump_s2;
      update_clear_s3 <= epoch_s2 && present_s2;
      loop_late_s3 <= epoch_s2 && due_s2 && !update_ok_s2;
      loss_in_s3 <= loss_in_s2;
      loss_after_s3 <= loss_in_s2 && !start_s2 && !land_reconf_s2;
      active_after_s3 <= start_s2 || (active_s2 && !land_stop_s2);
      first_s3 <= first_s2;
      due_s3 <= due_s2;
      start_at_last_s3 <= start_s2 && start_at_last_s2;
      event_lane_s3 <= event_lane_s2;
    end
  end

  always @(posedge clk_core) begin
    chip_base_s3 <= chip_base_s2;
    len_old_s3 <= len_old_s2;
    len_new_s3 <= len_new_s2;
    rbase_s3 <= rbase_s2;
    theta_event_s3 <= start_s2 ? {CORR_THETA_W{1'b0}} : theta_event_s2;
    phase_old_s3 <= phase_old_s2;
    theta_old_s3 <= theta_old_s2;
    inc_new_s3 <= inc_cand_s2;
    freq_new_s3 <= freq_cand_s2;
    word_s3 <= word_s2;
    code_staged_s3 <= code_staged_s2;
    loop_staged_s3 <= loop_staged_s2;
    seq_staged_s3 <= seq_staged_s2;
  end

endmodule
