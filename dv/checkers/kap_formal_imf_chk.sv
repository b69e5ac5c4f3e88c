// Proved properties of the interference mitigation crossings, as concurrent assertions for simulation
`ifndef KAP_FORMAL_IMF_CHK_SV
`define KAP_FORMAL_IMF_CHK_SV

module kap_formal_imf_chk #(
    parameter CFG_W = 292
) (
    input logic             clk_sample,
    input logic             side_rst_n,
    input logic             clk_core,
    input logic             rst_core_n,
    input logic             host_imf_apply,
    input logic [CFG_W-1:0] host_imf_set,
    input logic             imf_busy,
    // internal state
    input logic             cfg_take,
    input logic [CFG_W-1:0] cfg_data,
    input logic             loaded
);

  `include "kap_imf.vh"

  // Checks wait for the core reset, as in kap_imf_chk
  /* verilator lint_off PROCASSINIT */
  logic core_seen = 1'b0;
  logic core_checking = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_core or negedge rst_core_n) if (!rst_core_n) core_seen <= 1'b1;
  always @(posedge clk_core or negedge rst_core_n)
    if (!rst_core_n) core_checking <= 1'b0;
    else core_checking <= core_seen;

  wire core_check_n = core_checking;

  // The set in effect on the sample side and the last set applied
  logic [CFG_W-1:0] active;
  logic [CFG_W-1:0] applied;

  always @(posedge clk_sample or negedge side_rst_n) begin
    if (!side_rst_n) active <= IMF_CFG_RESET;
    else if (cfg_take) active <= cfg_data;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) applied <= IMF_CFG_RESET;
    else if (host_imf_apply) applied <= host_imf_set;
  end

  a_not_busy_latest :
  assert property (@(posedge clk_core) disable iff (!core_check_n)
      !imf_busy && loaded |-> active == applied)
  else $error("kap_imf: not busy, but the set in effect is not the last applied set");

endmodule


/* verilator lint_off DECLFILENAME */
module kap_formal_imf_xfer_chk #(
    parameter WIDTH = 32
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_send,
    input logic [WIDTH-1:0] src_data,
    input logic             src_idle,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic [WIDTH-1:0] dst_data,
    input logic             dst_take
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

  // Sends accepted, the bundle of the last one, and the send that the last
  // take belonged to. A reset of either side may end a transfer without a take
  // or bring a second take of it, so the count checks rest from a reset until
  // the next send. The rest flag goes in the antecedent, where it is sampled
  // like the rest, because a disable condition would see it after the edge.
  /* verilator lint_off PROCASSINIT */
  int unsigned sends = 0;
  int unsigned taken = 0;
  int unsigned dst_resets = 0;
  int unsigned dst_resets_at_send = 0;
  logic [WIDTH-1:0] sent_value = '0;
  logic src_fresh = 1'b1;
  /* verilator lint_on PROCASSINIT */
  wire stale = src_fresh || (dst_resets != dst_resets_at_send);

  logic dst_was_reset;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_was_reset <= 1'b1;
    end else begin
      if (dst_was_reset) dst_resets <= dst_resets + 1;
      dst_was_reset <= 1'b0;
    end
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_fresh <= 1'b1;
    end else if (src_send && src_idle) begin
      sends <= sends + 1;
      sent_value <= src_data;
      src_fresh <= 1'b0;
      dst_resets_at_send <= dst_resets;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_check_n && dst_take) taken <= sends;
  end

  a_take_whole :
  assert property (@(posedge dst_clk) disable iff (!dst_check_n)
      dst_take && sends != 0 |-> dst_data == sent_value)
  else
    $error(
        "kap_imf_xfer: took bundle %h, the transfer started with %h",
        $sampled(
            dst_data
        ),
        $sampled(
            sent_value
        )
    );

  a_take_once :
  assert property (@(posedge dst_clk) disable iff (!dst_check_n)
      dst_take && !stale |-> taken != sends)
  else $error("kap_imf_xfer: bundle of send %0d taken twice", $sampled(sends));

  a_idle_after_take :
  assert property (@(posedge src_clk) disable iff (!src_check_n)
      src_idle && sends != 0 && !stale |-> taken == sends)
  else $error("kap_imf_xfer: transfer %0d ended without a take", $sampled(sends));

endmodule

/* verilator lint_on DECLFILENAME */

`endif
