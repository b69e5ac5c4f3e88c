// Handshake, latency and coverage checks for the interference mitigation front end
`ifndef KAP_IMF_CHK_SV
`define KAP_IMF_CHK_SV

module kap_imf_chk #(
    parameter SAMPLE_W = 4,
    parameter REGS_W   = 288,
    parameter EVENT_W  = 5,
    parameter SKIP_W   = 8
) (
    input logic                clk_sample,
    input logic                side_rst_n,
    input logic                sp_cap_valid,
    input logic [SAMPLE_W-1:0] sp_cap_i,
    input logic [SAMPLE_W-1:0] sp_cap_q,
    input logic                imf_valid,
    input logic [SAMPLE_W-1:0] imf_i,
    input logic [SAMPLE_W-1:0] imf_q,
    input logic                clk_core,
    input logic                rst_core_n,
    input logic                imf_stat_valid,
    input logic [ EVENT_W-1:0] stat_events,
    input logic [  SKIP_W-1:0] stat_skipped,
    // internal state
    input logic                cfg_take,
    input logic [  REGS_W-1:0] cfg_regs,
    input logic                cfg_send,
    input logic                cfg_idle,
    input logic                apply_pending,
    input logic                loaded_sync,
    input logic                coast1,
    input logic                coast2,
    input logic                gain_jump
);

  `include "kap_imf.vh"

  // Checks wait for the reset on each side. This is the gate of
  // kap_reset_seen, kept here so that a testbench needs only the bind file.
  // The gate flops take the resets only as resets, because the same nets
  // reset the unit and lint refuses a net used both ways.
  /* verilator lint_off PROCASSINIT */
  logic side_seen = 1'b0;
  logic side_checking = 1'b0;
  logic core_seen = 1'b0;
  logic core_checking = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_sample or negedge side_rst_n) if (!side_rst_n) side_seen <= 1'b1;
  always @(posedge clk_sample or negedge side_rst_n)
    if (!side_rst_n) side_checking <= 1'b0;
    else side_checking <= side_seen;
  always @(posedge clk_core or negedge rst_core_n) if (!rst_core_n) core_seen <= 1'b1;
  always @(posedge clk_core or negedge rst_core_n)
    if (!rst_core_n) core_checking <= 1'b0;
    else core_checking <= core_seen;

  wire side_check_n = side_checking;
  wire core_check_n = core_checking;

  // Steps since the sample side left reset, the last IMF_LATENCY input
  // samples, and whether only the reset configuration has been loaded
  localparam HIST_W = 2 * IMF_SAMPLE_W;

  logic [31:0] steps;
  logic [HIST_W-1:0] history[IMF_LATENCY];
  logic [HIST_W-1:0] expected;
  logic reset_config;
  wire filled = steps >= IMF_LATENCY;

  always @(posedge clk_sample or negedge side_rst_n) begin
    if (!side_rst_n) begin
      steps <= '0;
      reset_config <= 1'b1;
      expected <= '0;
    end else begin
      if (sp_cap_valid) begin
        if (steps != '1) steps <= steps + 1;
        for (int index = IMF_LATENCY - 1; index > 0; index--) history[index] <= history[index-1];
        history[0] <= {sp_cap_i, sp_cap_q};
        expected   <= history[IMF_LATENCY-1];
      end
      if (cfg_take && (cfg_regs != IMF_CFG_RESET[IMF_CFG_REGS_W-1:0])) begin
        reset_config <= 1'b0;
      end
    end
  end

  // Fixed latency
  a_quiet_in_reset :
  assert property (@(posedge clk_sample) side_seen && !side_checking |-> !imf_valid)
  else $error("kap_imf: output valid during a sample side reset");

  a_output_per_step :
  assert property (@(posedge clk_sample) disable iff (!side_check_n)
      sp_cap_valid && filled |=> imf_valid)
  else $error("kap_imf: no output for a step after the pipeline filled");

  a_no_extra_output :
  assert property (@(posedge clk_sample) disable iff (!side_check_n)
      !(sp_cap_valid && filled) |=> !imf_valid)
  else $error("kap_imf: output without a step, or before %0d steps", IMF_LATENCY);

  a_reset_passthrough :
  assert property (@(posedge clk_sample) disable iff (!side_check_n)
      imf_valid && reset_config |-> {imf_i, imf_q} == expected)
  else
    $error(
        "kap_imf: output %h in the reset configuration, input %0d steps earlier was %h",
        $sampled(
            {imf_i, imf_q}
        ),
        IMF_LATENCY,
        $sampled(
            expected
        )
    );

  // Stage modes as loaded
  wire [IMF_MODE_W-1:0] mode1 = cfg_regs[IMF_CFG_CTRL_LSB+IMF_CTRL_MODE1_LSB+:IMF_MODE_W];
  wire [IMF_MODE_W-1:0] mode2 = cfg_regs[IMF_CFG_CTRL_LSB+IMF_CTRL_MODE2_LSB+:IMF_MODE_W];

  c_imf_stage1_off :
  cover property (@(posedge clk_sample) disable iff (!side_check_n)
      cfg_take && mode1 == IMF_MODE_OFF);

  c_imf_stage1_monitor :
  cover property (@(posedge clk_sample) disable iff (!side_check_n)
      cfg_take && mode1 == IMF_MODE_MONITOR);

  c_imf_stage1_auto :
  cover property (@(posedge clk_sample) disable iff (!side_check_n)
      cfg_take && mode1 == IMF_MODE_AUTO);

  c_imf_stage1_forced :
  cover property (@(posedge clk_sample) disable iff (!side_check_n)
      cfg_take && mode1 == IMF_MODE_FORCED);

  c_imf_stage2_off :
  cover property (@(posedge clk_sample) disable iff (!side_check_n)
      cfg_take && mode2 == IMF_MODE_OFF);

  c_imf_stage2_monitor :
  cover property (@(posedge clk_sample) disable iff (!side_check_n)
      cfg_take && mode2 == IMF_MODE_MONITOR);

  c_imf_stage2_auto :
  cover property (@(posedge clk_sample) disable iff (!side_check_n)
      cfg_take && mode2 == IMF_MODE_AUTO);

  c_imf_stage2_forced :
  cover property (@(posedge clk_sample) disable iff (!side_check_n)
      cfg_take && mode2 == IMF_MODE_FORCED);

  // Adaptation
  c_imf_coast :
  cover property (@(posedge clk_sample) disable iff (!side_check_n) coast1 || coast2);

  c_imf_gain_jump :
  cover property (@(posedge clk_sample) disable iff (!side_check_n) gain_jump);

  // Status bundles

  c_imf_engage :
  cover property (@(posedge clk_core) disable iff (!core_check_n)
      imf_stat_valid && (stat_events[IMF_EVENT_ENGAGE1] || stat_events[IMF_EVENT_ENGAGE2]));

  c_imf_release :
  cover property (@(posedge clk_core) disable iff (!core_check_n)
      imf_stat_valid && (stat_events[IMF_EVENT_RELEASE1] || stat_events[IMF_EVENT_RELEASE2]));

  c_imf_blank_limit :
  cover property (@(posedge clk_core) disable iff (!core_check_n)
      imf_stat_valid && stat_events[IMF_EVENT_BLANK_LIMIT]);

  c_imf_skip :
  cover property (@(posedge clk_core) disable iff (!core_check_n)
      imf_stat_valid && stat_skipped != 0);

  // A send by the not-loaded rule once the sample side had been loaded
  logic was_loaded;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) was_loaded <= 1'b0;
    else if (loaded_sync) was_loaded <= 1'b1;
  end

  c_imf_resend :
  cover property (@(posedge clk_core) disable iff (!core_check_n)
      cfg_send && cfg_idle && !apply_pending && was_loaded);

endmodule


/* verilator lint_off DECLFILENAME */
module kap_imf_xfer_chk #(
    parameter WIDTH = 32
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_idle,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_pending,
    input logic [WIDTH-1:0] dst_data,
    input logic             dst_take,
    // internal state
    input logic             req,
    input logic             ack,
    input logic             req_sync,
    input logic             ack_sync
);

  // Checks wait for the reset on each side, as in kap_imf_chk
  /* verilator lint_off PROCASSINIT */
  logic src_seen = 1'b0;
  logic src_checking = 1'b0;
  logic dst_seen = 1'b0;
  logic dst_checking = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // The gate flops take the resets only as resets, because the same nets
  // reset the crossing and lint refuses a net used both ways
  always @(posedge src_clk or negedge src_rst_n) if (!src_rst_n) src_seen <= 1'b1;
  always @(posedge src_clk or negedge src_rst_n)
    if (!src_rst_n) src_checking <= 1'b0;
    else src_checking <= src_seen;
  always @(posedge dst_clk or negedge dst_rst_n) if (!dst_rst_n) dst_seen <= 1'b1;
  always @(posedge dst_clk or negedge dst_rst_n)
    if (!dst_rst_n) dst_checking <= 1'b0;
    else dst_checking <= dst_seen;

  wire src_check_n = src_checking;
  wire dst_check_n = dst_checking;

  // Source side
  a_req_held :
  assert property (@(posedge src_clk) disable iff (!src_check_n) req && !ack_sync |=> req)
  else $error("kap_imf_xfer: request dropped before the acknowledge");

  a_req_rise_idle :
  assert property (@(posedge src_clk) disable iff (!src_check_n) $rose(req) |-> $past(!ack_sync))
  else $error("kap_imf_xfer: request raised while the last acknowledge is up");

  a_req_fall_acked :
  assert property (@(posedge src_clk) disable iff (!src_check_n) $fell(req) |-> $past(ack_sync))
  else $error("kap_imf_xfer: request dropped without an acknowledge");

  a_bundle_stable :
  assert property (@(posedge src_clk) disable iff (!src_check_n) !src_idle |=> $stable(dst_data))
  else $error("kap_imf_xfer: bundle changed during a transfer");

  // Destination side
  a_ack_requested :
  assert property (@(posedge dst_clk) disable iff (!dst_check_n) $rose(
      ack
  ) |-> $past(
      req_sync && dst_take
  ))
  else $error("kap_imf_xfer: acknowledge raised without a take of a request");

  a_ack_fall_released :
  assert property (@(posedge dst_clk) disable iff (!dst_check_n) $fell(ack) |-> $past(!req_sync))
  else $error("kap_imf_xfer: acknowledge dropped while the request is up");

  a_take_pending :
  assert property (@(posedge dst_clk) disable iff (!dst_check_n) dst_take |-> dst_pending)
  else $error("kap_imf_xfer: take without a pending request");

endmodule

/* verilator lint_on DECLFILENAME */

`endif
