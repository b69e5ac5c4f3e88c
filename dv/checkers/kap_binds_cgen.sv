// Checker binds for the code generators

bind kap_cgen_seek kap_cgen_seek_chk u_kap_cgen_seek_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .cgen_seek_start(cgen_seek_start),
    .cgen_seek_busy(cgen_seek_busy),
    .cgen_seek_done(cgen_seek_done),
    .cgen_seek_g1_state(cgen_seek_g1_state),
    .cgen_seek_g2_state(cgen_seek_g2_state),
    .cgen_seek_win(cgen_seek_win),
    .cgen_seek_nwin(cgen_seek_nwin)
);

bind kap_cgen_replica kap_cgen_rep_chk u_kap_cgen_rep_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .cgen_rep_start(cgen_rep_start),
    .cgen_rep_stop(cgen_rep_stop),
    .cgen_rep_valid(cgen_rep_valid),
    .cgen_rep_ready(cgen_rep_ready),
    .cgen_rep_chip(cgen_rep_chip)
);
