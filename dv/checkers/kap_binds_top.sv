// Checker binds for the top level

bind kap_bbp kap_top_chk #(
    .CHANNELS(CHANNELS)
) u_kap_top_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_rvalid(s_axil_rvalid),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .irq(irq),
    .rec_valid(loop_rec_valid),
    .rec_last(loop_rec_last),
    .rec_channel(loop_rec_data[55:50]),
    .meas_drop(u_host.meas_drop)
);
