// Checker binds for the correlator bank

bind kap_corr kap_corr_chk #(
    .CHANNELS(CHANNELS)
) u_kap_corr_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .accept(accept),
    .busy(busy),
    .last_issue(last_issue),
    .corr_blk_ready(corr_blk_ready),
    .word_rd_en(word_rd_en),
    .word_rd_ch(word_rd_ch),
    .valid_s0(valid_s0),
    .ch_s0(ch_s0),
    .valid_pipe(valid_pipe),
    .ch_pipe(ch_pipe),
    .loop_upd_wr(loop_upd_wr),
    .loop_upd_ch(loop_upd_ch),
    .loop_upd_data(loop_upd_data),
    .corr_inflight_valid(corr_inflight_valid),
    .corr_inflight_ch(corr_inflight_ch),
    .corr_land_valid(corr_land_valid),
    .corr_land_ch(corr_land_ch),
    .corr_land_late(corr_land_late),
    .corr_ch_active(corr_ch_active),
    .corr_evt_loop_late(corr_evt_loop_late),
    .corr_evt_start_late(corr_evt_start_late),
    .corr_dump_valid(corr_dump_valid),
    .corr_evt_dump_drop(corr_evt_dump_drop),
    .loop_dq_full(loop_dq_full)
);

bind kap_corr_next kap_corr_next_chk #(
    .HAS_GLONASS(HAS_GLONASS)
) u_kap_corr_next_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .valid_s4(valid_s4),
    .ch_s4(ch_s4),
    .count_s4(count_s4),
    .active_s4(active_s4),
    .start_s4(start_s4),
    .word_s4(word_s4),
    .phase_s4(phase_s4),
    .close_s4(close_s4),
    .close_start_s4(close_start_s4),
    .close_lane_s4(close_lane_s4),
    .event_lane_s4(event_lane_s4),
    .mask_close_s4(mask_close_s4),
    .mask_open_s4(mask_open_s4),
    .dump_meta_s4(dump_meta_s4)
);
