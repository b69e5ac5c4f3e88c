// Stage 3: code and carrier phase at every lane point. Points before the event
// lane keep the old words; from the event lane on they run from the new base
// under the new words.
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
  output reg [CORR_POINTS*CORR_PHASE_W-1:0] phase_s4;
  output reg [CORR_POINTS*CORR_THETA_W-1:0] theta_s4;
  output reg [KAP_LANES-1:0] lane_new_s4;

  wire [CORR_POINTS*CORR_PHASE_W-1:0] phase_new_s3;
  wire [CORR_POINTS*CORR_THETA_W-1:0] theta_new_s3;

  genvar point;
  generate
    for (point = 0; point < CORR_POINTS; point = point + 1) begin : g_point
      kap_corr_step #(
          .WIDTH(CORR_PHASE_W)
      ) u_code (
          .base(rbase_s3),
          .step({{(CORR_PHASE_W - CORR_WORD_W) {1'b0}}, inc_new_s3}),
          .pick(step_pick_s3[point*CORR_PICK_W+:CORR_PICK_W]),
          .sum (phase_new_s3[point*CORR_PHASE_W+:CORR_PHASE_W])
      );

      kap_corr_step #(
          .WIDTH(CORR_THETA_W)
      ) u_carrier (
          .base(theta_event_s3),
          .step({{(CORR_THETA_W - CORR_WORD_W) {freq_new_s3[CORR_WORD_W-1]}}, freq_new_s3}),
          .pick(step_pick_s3[point*CORR_PICK_W+:CORR_PICK_W]),
          .sum (theta_new_s3[point*CORR_THETA_W+:CORR_THETA_W])
      );

      always @(posedge clk_core) begin
        phase_s4[point*CORR_PHASE_W+:CORR_PHASE_W] <= after_event_s3[point] ?
            phase_new_s3[point*CORR_PHASE_W+:CORR_PHASE_W] :
            phase_old_s3[point*CORR_PHASE_W+:CORR_PHASE_W];
        theta_s4[point*CORR_THETA_W+:CORR_THETA_W] <= after_event_s3[point] ?
            theta_new_s3[point*CORR_THETA_W+:CORR_THETA_W] :
            theta_old_s3[point*CORR_THETA_W+:CORR_THETA_W];
      end
    end
  endgenerate

  always @(posedge clk_core) begin
    lane_new_s4 <= after_event_s3[KAP_LANES-1:0] & {KAP_LANES{code_change_s3}};
  end

endmodule
