// Binds for the proved properties of the commit scheduler

bind kap_loop_sched kap_formal_sched_chk #(
    .CHANNELS(CHANNELS)
) u_kap_formal_sched_chk (
    .clk_core        (clk_core),
    .rst_core_n      (rst_core_n),
    .loop_commit_done(loop_commit_done),
    .loop_commit_err (loop_commit_err),
    .decide_write    (decide_write),
    .decide_cancel   (decide_cancel),
    .commit_ch       (commit_ch),
    .commit_kind     (commit_kind),
    .next_seq        (next_seq),
    .pending         (pending),
    .pending_kind    (pending_kind),
    .seq             (seq),
    .corr_land_valid (corr_land_valid),
    .corr_land_ch    (corr_land_ch),
    .corr_land_seq   (corr_land_seq)
);
