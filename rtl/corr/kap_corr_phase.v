// Stage 3: code and carrier phase at every lane point. Points before the event
// lane keep the old words; from the event lane on they run from the new base
// under the new words. Each phase is summed in three parts here, and the
// carries between the parts are added early in stage 4, where there is time.
module kap_corr_phase (
    clk_core,
    step_pick_s3,
    after_event_s3,
    code_change_s3,
    rbase_s3,
    theta_event_s3,
    phase_old_s3,
    theta_old_s3,
    inc_new_s3,
    freq_new_s3,
    phase_s4,
    theta_s4,
    lane_new_s4
);

  `include "kap_defs.vh"
  `include "kap_corr.vh"

  localparam LOW_SUM_W = CORR_STEP_LOW_W + 2;
  localparam MID_SUM_W = CORR_STEP_MID_W + 2;
  localparam HIGH_LSB = CORR_STEP_LOW_W + CORR_STEP_MID_W;

  input wire clk_core;
  input wire [CORR_POINTS*CORR_PICK_W-1:0] step_pick_s3;
  input wire [CORR_POINTS-1:0] after_event_s3;
  input wire code_change_s3;
  input wire [CORR_PHASE_W-1:0] rbase_s3;
  input wire [CORR_THETA_W-1:0] theta_event_s3;
  input wire [CORR_POINTS*CORR_PHASE_W-1:0] phase_old_s3;
  input wire [CORR_POINTS*CORR_THETA_W-1:0] theta_old_s3;
  input wire [CORR_WORD_W-1:0] inc_new_s3;
  input wire [CORR_WORD_W-1:0] freq_new_s3;
  output wire [CORR_POINTS*CORR_PHASE_W-1:0] phase_s4;
  output wire [CORR_POINTS*CORR_THETA_W-1:0] theta_s4;
  output reg [KAP_LANES-1:0] lane_new_s4;

  genvar point;
  generate
    for (point = 0; point < CORR_POINTS; point = point + 1) begin : g_point
      wire [CORR_PHASE_W-1:0] phase_old = phase_old_s3[point*CORR_PHASE_W+:CORR_PHASE_W];
      wire [CORR_THETA_W-1:0] theta_old = theta_old_s3[point*CORR_THETA_W+:CORR_THETA_W];
      wire [CORR_PICK_W-1:0] pick = step_pick_s3[point*CORR_PICK_W+:CORR_PICK_W];
      wire [LOW_SUM_W-1:0] phase_low_s3;
      wire [MID_SUM_W-1:0] phase_middle_s3;
      wire [CORR_PHASE_HIGH_W-1:0] phase_high_s3;
      wire [LOW_SUM_W-1:0] theta_low_s3;
      wire [MID_SUM_W-1:0] theta_middle_s3;
      wire [CORR_THETA_HIGH_W-1:0] theta_high_s3;
      reg [LOW_SUM_W-1:0] phase_low_s4;
      reg [MID_SUM_W-1:0] phase_middle_s4;
      reg [CORR_PHASE_HIGH_W-1:0] phase_high_s4;
      reg [LOW_SUM_W-1:0] theta_low_s4;
      reg [MID_SUM_W-1:0] theta_middle_s4;
      reg [CORR_THETA_HIGH_W-1:0] theta_high_s4;

      kap_corr_step #(
          .WIDTH(CORR_PHASE_W),
          .LOW_W(CORR_STEP_LOW_W),
          .MID_W(CORR_STEP_MID_W)
      ) u_code (
          .base  (rbase_s3),
          .step  ({{(CORR_PHASE_W - CORR_WORD_W) {1'b0}}, inc_new_s3}),
          .pick  (pick),
          .low   (phase_low_s3),
          .middle(phase_middle_s3),
          .high  (phase_high_s3)
      );

      kap_corr_step #(
          .WIDTH(CORR_THETA_W),
          .LOW_W(CORR_STEP_LOW_W),
          .MID_W(CORR_STEP_MID_W)
      ) u_carrier (
          .base  (theta_event_s3),
          .step  ({{(CORR_THETA_W - CORR_WORD_W) {freq_new_s3[CORR_WORD_W-1]}}, freq_new_s3}),
          .pick  (pick),
          .low   (theta_low_s3),
          .middle(theta_middle_s3),
          .high  (theta_high_s3)
      );

      // Old phases go through as parts without carries
      always @(posedge clk_core) begin
        if (after_event_s3[point]) begin
          phase_low_s4 <= phase_low_s3;
          phase_middle_s4 <= phase_middle_s3;
          phase_high_s4 <= phase_high_s3;
          theta_low_s4 <= theta_low_s3;
          theta_middle_s4 <= theta_middle_s3;
          theta_high_s4 <= theta_high_s3;
        end else begin
          phase_low_s4 <= {2'b00, phase_old[0+:CORR_STEP_LOW_W]};
          phase_middle_s4 <= {2'b00, phase_old[CORR_STEP_LOW_W+:CORR_STEP_MID_W]};
          phase_high_s4 <= phase_old[CORR_PHASE_W-1:HIGH_LSB];
          theta_low_s4 <= {2'b00, theta_old[0+:CORR_STEP_LOW_W]};
          theta_middle_s4 <= {2'b00, theta_old[CORR_STEP_LOW_W+:CORR_STEP_MID_W]};
          theta_high_s4 <= theta_old[CORR_THETA_W-1:HIGH_LSB];
        end
      end

      // Stage 4: carries between the parts
      kap_corr_step_join #(
          .WIDTH(CORR_PHASE_W),
          .LOW_W(CORR_STEP_LOW_W),
          .MID_W(CORR_STEP_MID_W)
      ) u_code_join (
          .low   (phase_low_s4),
          .middle(phase_middle_s4),
          .high  (phase_high_s4),
          .sum   (phase_s4[point*CORR_PHASE_W+:CORR_PHASE_W])
      );

      kap_corr_step_join #(
          .WIDTH(CORR_THETA_W),
          .LOW_W(CORR_STEP_LOW_W),
          .MID_W(CORR_STEP_MID_W)
      ) u_carrier_join (
          .low   (theta_low_s4),
          .middle(theta_middle_s4),
          .high  (theta_high_s4),
          .sum   (theta_s4[point*CORR_THETA_W+:CORR_THETA_W])
      );
    end
  endgenerate

  always @(posedge clk_core) begin
    lane_new_s4 <= after_event_s3[KAP_LANES-1:0] & {KAP_LANES{code_change_s3}};
  end

endmodule
