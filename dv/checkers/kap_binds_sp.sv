// Checker binds for the sample port

bind kap_sp kap_sp_chk u_kap_sp_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .sp_blk_corr_valid(sp_blk_corr_valid),
    .corr_blk_ready(corr_blk_ready),
    .sp_blk_acq_valid(sp_blk_acq_valid),
    .acqfe_blk_ready(acqfe_blk_ready),
    .sp_blk_data(sp_blk_data),
    .sp_blk_count(sp_blk_count),
    .sp_blk_gap(sp_blk_gap),
    .sp_blk_gap_unknown(sp_blk_gap_unknown),
    .sp_blk_era(sp_blk_era),
    .sp_sample_count(sp_sample_count),
    .sp_drop_blocks(sp_drop_blocks),
    .sp_era(sp_era),
    .sp_overflow_event(sp_overflow_event)
);
