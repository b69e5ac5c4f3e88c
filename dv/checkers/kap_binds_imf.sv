// Checker binds for the interference mitigation front end, with the checkers they need

// Each tool gets its own include path. The Verilator front end looks from the
// working folder and the include paths, the others from this file's folder.
`ifdef VERILATOR
`include "dv/checkers/kap_imf_chk.sv"
`include "dv/checkers/kap_formal_imf_chk.sv"
`else
`include "kap_imf_chk.sv"
`include "kap_formal_imf_chk.sv"
`endif

bind kap_imf kap_imf_chk #(
    .SAMPLE_W(IMF_SAMPLE_W),
    .REGS_W  (IMF_CFG_REGS_W),
    .EVENT_W (IMF_EVENT_W),
    .SKIP_W  (IMF_SKIP_W)
) u_kap_imf_chk (
    .clk_sample(clk_sample),
    .side_rst_n(side_rst_n),
    .sp_cap_valid(sp_cap_valid),
    .sp_cap_i(sp_cap_i),
    .sp_cap_q(sp_cap_q),
    .imf_valid(imf_valid),
    .imf_i(imf_i),
    .imf_q(imf_q),
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .imf_stat_valid(imf_stat_valid),
    .stat_events(imf_stat[IMF_STAT_EVENT_LSB+:IMF_EVENT_W]),
    .stat_skipped(imf_stat[IMF_REG_W+8+:IMF_SKIP_W]),
    .cfg_take(cfg_take),
    .cfg_regs(cfg_data[IMF_CFG_REGS_W-1:0]),
    .cfg_send(cfg_send),
    .cfg_idle(cfg_idle),
    .apply_pending(u_cfg_core.apply_pending),
    .loaded_sync(u_cfg_core.loaded_sync),
    .coast1(u_dp.u_notch1.step && u_dp.u_notch1.in_blank && u_dp.u_notch1.engaged_now),
    .coast2(u_dp.u_notch2.step && u_dp.u_notch2.in_blank && u_dp.u_notch2.engaged_now),
    .gain_jump     (u_dp.u_requant.step && u_dp.u_requant.window_end && u_dp.u_requant.gain_auto &&
                    u_dp.u_requant.stage_moved)
);

bind kap_imf kap_formal_imf_chk #(
    .CFG_W(IMF_CFG_W)
) u_kap_formal_imf_chk (
    .clk_sample    (clk_sample),
    .side_rst_n    (side_rst_n),
    .clk_core      (clk_core),
    .rst_core_n    (rst_core_n),
    .host_imf_apply(host_imf_apply),
    .host_imf_set  (host_imf_set),
    .imf_busy      (imf_busy),
    .cfg_take      (cfg_take),
    .cfg_data      (cfg_data),
    .loaded        (loaded)
);

bind kap_imf_xfer kap_imf_xfer_chk #(
    .WIDTH(WIDTH)
) u_kap_imf_xfer_chk (
    .src_clk    (src_clk),
    .src_rst_n  (src_rst_n),
    .src_idle   (src_idle),
    .dst_clk    (dst_clk),
    .dst_rst_n  (dst_rst_n),
    .dst_pending(dst_pending),
    .dst_data   (dst_data),
    .dst_take   (dst_take),
    .req        (req),
    .ack        (ack),
    .req_sync   (req_sync),
    .ack_sync   (ack_sync)
);

bind kap_imf_xfer kap_formal_imf_xfer_chk #(
    .WIDTH(WIDTH)
) u_kap_formal_imf_xfer_chk (
    .src_clk  (src_clk),
    .src_rst_n(src_rst_n),
    .src_send (src_send),
    .src_data (src_data),
    .src_idle (src_idle),
    .dst_clk  (dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_data (dst_data),
    .dst_take (dst_take)
);
