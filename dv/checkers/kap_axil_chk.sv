// AXI4-Lite handshake checks and the host's own request ports
//
// Two-cycle rules compare with flops that hold the previous cycle and are
// cleared by reset, rather than using |=>, because Verilator did not cancel
// an attempt that spanned an asynchronous reset.

module kap_axil_chk (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp
);

  `include "kap_defs.vh"
  `include "kap_host.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [KAP_ADDR_W-1:0] s_axil_awaddr;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [HOST_DATA_W-1:0] s_axil_wdata;
  input logic [HOST_STRB_W-1:0] s_axil_wstrb;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [HOST_RESP_W-1:0] s_axil_bresp;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [KAP_ADDR_W-1:0] s_axil_araddr;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic [HOST_DATA_W-1:0] s_axil_rdata;
  input logic [HOST_RESP_W-1:0] s_axil_rresp;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  int aw_open;
  int w_open;
  int ar_open;

  // Previous cycle
  logic aw_wait_q;
  logic w_wait_q;
  logic b_wait_q;
  logic ar_wait_q;
  logic r_wait_q;
  logic [KAP_ADDR_W-1:0] awaddr_q;
  logic [HOST_DATA_W-1:0] wdata_q;
  logic [HOST_STRB_W-1:0] wstrb_q;
  logic [HOST_RESP_W-1:0] bresp_q;
  logic [KAP_ADDR_W-1:0] araddr_q;
  logic [HOST_DATA_W-1:0] rdata_q;
  logic [HOST_RESP_W-1:0] rresp_q;

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // Accepted requests not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
    end else begin
      aw_open <= aw_open + int'(aw_fire) - int'(b_fire);
      w_open  <= w_open + int'(w_fire) - int'(b_fire);
      ar_open <= ar_open + int'(ar_fire) - int'(r_fire);
    end
  end

  // Transfers offered and not taken, with their payload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
      b_wait_q  <= 1'b0;
      ar_wait_q <= 1'b0;
      r_wait_q  <= 1'b0;
    end else begin
      aw_wait_q <= s_axil_awvalid && !s_axil_awready;
      w_wait_q  <= s_axil_wvalid && !s_axil_wready;
      b_wait_q  <= s_axil_bvalid && !s_axil_bready;
      ar_wait_q <= s_axil_arvalid && !s_axil_arready;
      r_wait_q  <= s_axil_rvalid && !s_axil_rready;
    end
  end

  always_ff @(posedge clk) begin
    awaddr_q <= s_axil_awaddr;
    wdata_q  <= s_axil_wdata;
    wstrb_q  <= s_axil_wstrb;
    bresp_q  <= s_axil_bresp;
    araddr_q <= s_axil_araddr;
    rdata_q  <= s_axil_rdata;
    rresp_q  <= s_axil_rresp;
  end

  // Reset
  // From the second edge of a reset: a flop whose reset is already low at time zero
  // clears only at an edge in simulation
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n ##1 !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_arready ||
                                               s_axil_bvalid || s_axil_rvalid))
  else $error("AXI ready or valid high in reset");

  a_known :
  assert property (@(posedge clk) reset_seen && rst_n |-> !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}
  ))
  else $error("AXI ready or valid unknown");

  a_b_known :
  assert property (@(posedge clk) disable iff (!check_n) s_axil_bvalid |-> !$isunknown(s_axil_bresp))
  else $error("B response unknown");

  a_r_known :
  assert property (@(posedge clk) disable iff (!check_n) s_axil_rvalid |-> !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("R response unknown");

  // Slave side: a response stays until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!check_n)
      b_wait_q |-> s_axil_bvalid && (s_axil_bresp == bresp_q))
  else $error("B response dropped or changed before bready");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!check_n)
      r_wait_q |-> s_axil_rvalid && (s_axil_rdata == rdata_q) && (s_axil_rresp == rresp_q))
  else $error("R response dropped or changed before rready");

  // Slave side: no response without a request
  a_b_requested :
  assert property (@(posedge clk) disable iff (!check_n)
      s_axil_bvalid |-> (aw_open > 0) && (w_open > 0))
  else $error("B response without an accepted write");

  a_r_requested :
  assert property (@(posedge clk) disable iff (!check_n) s_axil_rvalid |-> ar_open > 0)
  else $error("R response without an accepted read");

  // Slave side: one write outstanding
  // Separate properties, because Verilator drops the disable condition of a
  // conjunction of implications
  a_one_write :
  assert property (@(posedge clk) disable iff (!check_n) aw_fire |-> aw_open - int'(b_fire) == 0)
  else $error("second write accepted before the first B response was taken");

  a_one_write_data :
  assert property (@(posedge clk) disable iff (!check_n) w_fire |-> w_open - int'(b_fire) == 0)
  else $error("second write data accepted before the first B response was taken");

  // Master side: a request stays until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!check_n)
      aw_wait_q |-> s_axil_awvalid && (s_axil_awaddr == awaddr_q))
  else $error("master dropped or changed AW before awready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!check_n)
      w_wait_q |-> s_axil_wvalid && (s_axil_wdata == wdata_q) && (s_axil_wstrb == wstrb_q))
  else $error("master dropped or changed W before wready");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!check_n)
      ar_wait_q |-> s_axil_arvalid && (s_axil_araddr == araddr_q))
  else $error("master dropped or changed AR before arready");

endmodule

// Commit port, interrupt status and counters of the register block
module kap_host_regs_chk (
    clk,
    rst_n,
    host_commit_valid,
    loop_commit_done,
    irq_events,
    irq_status_q,
    irq_enable_q,
    irq,
    dump_drops_q,
    meas_drops_q
);

  `include "kap_defs.vh"
  `include "kap_host.vh"

  input logic clk;
  input logic rst_n;
  input logic host_commit_valid;
  input logic loop_commit_done;
  input logic [IRQ_W-1:0] irq_events;
  input logic [IRQ_W-1:0] irq_status_q;
  input logic [IRQ_W-1:0] irq_enable_q;
  input logic irq;
  input logic [HOST_COUNT_W-1:0] dump_drops_q;
  input logic [HOST_COUNT_W-1:0] meas_drops_q;

  logic commit_open;
  logic [IRQ_W-1:0] events_q;
  logic dump_full_q;
  logic meas_full_q;

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  // Outstanding commit. The answer may come in the cycle of the request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_open <= 1'b0;
      events_q <= '0;
      dump_full_q <= 1'b0;
      meas_full_q <= 1'b0;
    end else begin
      commit_open <= (commit_open || host_commit_valid) && !loop_commit_done;
      events_q <= irq_events;
      dump_full_q <= &dump_drops_q;
      meas_full_q <= &meas_drops_q;
    end
  end

  // From the second edge of a reset: a flop whose reset is already low at time zero
  // clears only at an edge in simulation
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n ##1 !rst_n |-> !(host_commit_valid || irq))
  else $error("commit or irq high in reset");

  a_one_commit :
  assert property (@(posedge clk) disable iff (!check_n) host_commit_valid |-> !commit_open)
  else $error("commit issued while another is outstanding");

  a_commit_answered :
  assert property (@(posedge clk) disable iff (!check_n)
      loop_commit_done |-> commit_open || host_commit_valid)
  else $error("commit done without a commit");

  // An event always leaves its bit set, also against a W1C in the same cycle
  a_event_wins :
  assert property (@(posedge clk) disable iff (!check_n) (events_q & ~irq_status_q) == '0)
  else $error("interrupt event lost");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!check_n) irq == |(irq_status_q & irq_enable_q))
  else $error("irq does not follow status and enable");

  // One property per counter, for the same reason as a_one_write
  a_counters_saturate :
  assert property (@(posedge clk) disable iff (!check_n) dump_full_q |-> &dump_drops_q)
  else $error("drop counter wrapped");

  a_meas_counter_saturates :
  assert property (@(posedge clk) disable iff (!check_n) meas_full_q |-> &meas_drops_q)
  else $error("measurement drop counter wrapped");

endmodule

// Acquisition register port: one access at a time
module kap_host_acq_chk (
    clk,
    rst_n,
    host_acq_req,
    acqseq_reg_ack
);

  input logic clk;
  input logic rst_n;
  input logic host_acq_req;
  input logic acqseq_reg_ack;

  logic acq_open;

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  // Outstanding access. The ack may come in the cycle of the request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_open <= 1'b0;
    end else begin
      acq_open <= (acq_open || host_acq_req) && !acqseq_reg_ack;
    end
  end

  // From the second edge of a reset: a flop whose reset is already low at time zero
  // clears only at an edge in simulation
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n ##1 !rst_n |-> !host_acq_req)
  else $error("acquisition request high in reset");

  a_one_acq :
  assert property (@(posedge clk) disable iff (!check_n) host_acq_req |-> !acq_open)
  else $error("acquisition access issued while another is outstanding");

  a_acq_answered :
  assert property (@(posedge clk) disable iff (!check_n) acqseq_reg_ack |-> acq_open || host_acq_req)
  else $error("acquisition ack without an access");

endmodule
