// Checker binds for the host

bind kap_host kap_axil_chk u_kap_axil_chk (
    .clk           (clk_core),
    .rst_n         (rst_core_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp)
);

bind kap_host kap_axis_chk u_kap_axis_chk (
    .clk   (clk_core),
    .rst_n (rst_core_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tlast (m_axis_tlast)
);

bind kap_host_regs kap_host_regs_chk u_kap_host_regs_chk (
    .clk              (clk_core),
    .rst_n            (rst_core_n),
    .host_commit_valid(host_commit_valid),
    .loop_commit_done (loop_commit_done),
    .irq_events       (irq_events),
    .irq_status_q     (irq_status_q),
    .irq_enable_q     (irq_enable_q),
    .irq              (irq),
    .dump_drops_q     (dump_drops_q),
    .meas_drops_q     (meas_drops_q)
);

bind kap_host_acq kap_host_acq_chk u_kap_host_acq_chk (
    .clk           (clk_core),
    .rst_n         (rst_core_n),
    .host_acq_req  (host_acq_req),
    .acqseq_reg_ack(acqseq_reg_ack)
);

bind kap_host_meas kap_meas_fifo_chk u_kap_meas_fifo_chk (
    .clk           (clk_core),
    .rst_n         (rst_core_n),
    .loop_rec_valid(loop_rec_valid),
    .loop_rec_last (loop_rec_last),
    .rec_first_q   (rec_first_q),
    .push          (push),
    .pop           (pop),
    .level_q       (level_q),
    .stored_q      (stored_q),
    .out_valid_q   (out_valid_q),
    .meas_drop     (meas_drop)
);
