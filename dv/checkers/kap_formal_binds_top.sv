// Binds for the proved properties of the scheduler with the correlator

bind kap_bbp kap_formal_commit_chk #(
    .CHANNELS(CHANNELS)
) u_kap_formal_commit_chk (
    .clk_core       (clk_core),
    .rst_core_n     (u_loop.u_sched.rst_core_n),
    .decide_write   (u_loop.u_sched.decide_write),
    .decide_cancel  (u_loop.u_sched.decide_cancel),
    .commit_ch      (u_loop.u_sched.commit_ch),
    .next_seq       (u_loop.u_sched.next_seq),
    .corr_land_valid(corr_land_valid),
    .corr_land_ch   (corr_land_ch),
    .corr_land_seq  (corr_land_seq)
);
