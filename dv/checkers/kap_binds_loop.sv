// Checker binds for the loop processor

bind kap_loop_sched kap_loop_sched_chk #(
    .CHANNELS(CHANNELS)
) u_kap_loop_sched_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .host_commit_valid(host_commit_valid),
    .host_stg(host_stg),
    .loop_commit_done(loop_commit_done),
    .loop_commit_err(loop_commit_err),
    .loop_seek_start(loop_seek_start),
    .cgen_seek_done(cgen_seek_done),
    .busy(state != KAP_LOOP_SCHED_IDLE),
    .commit_ch(commit_ch),
    .decide(decide),
    .shadow_wr_en(decide_write),
    .shadow_wr_seq(next_seq),
    .pending(pending),
    .seq(seq),
    .corr_land_valid(corr_land_valid),
    .corr_land_ch(corr_land_ch),
    .corr_inflight_valid(corr_inflight_valid),
    .corr_inflight_ch(corr_inflight_ch)
);

bind kap_loop_dq kap_loop_dq_chk u_kap_loop_dq_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .corr_dump_valid(corr_dump_valid),
    .loop_dq_full(loop_dq_full),
    .loop_dq_pop(loop_dq_pop),
    .loop_dq_empty(loop_dq_empty),
    .push(push),
    .level(level)
);

bind kap_loop_rec kap_loop_rec_chk u_kap_loop_rec_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .loop_rec_valid(loop_rec_valid),
    .loop_rec_last(loop_rec_last)
);

bind kap_loop kap_loop_chk u_kap_loop_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .loop_upd_wr(loop_upd_wr),
    .loop_upd_ch(loop_upd_ch),
    .corr_inflight_valid(corr_inflight_valid),
    .corr_inflight_ch(corr_inflight_ch),
    .loop_evt_lock_change(loop_evt_lock_change)
);

bind kap_loop_proc kap_loop_proc_chk #(
    .CHANNELS(CHANNELS)
) u_kap_loop_proc_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .loop_dq_pop(loop_dq_pop),
    .idle(state == KAP_LOOP_PROC_IDLE),
    .d_ch(d_ch),
    .loop_upd_wr(loop_upd_wr),
    .loop_upd_data(loop_upd_data),
    .loop_rec_start(loop_rec_start),
    .loop_rec_busy(loop_rec_busy)
);
