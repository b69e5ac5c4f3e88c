// Checker binds for the acquisition front end and sequencer

bind kap_acqfe_capture kap_acqfe_capture_chk u_kap_acqfe_capture_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .sp_blk_acq_valid(sp_blk_acq_valid),
    .acqfe_blk_ready(acqfe_blk_ready),
    .sp_blk_count(sp_blk_count),
    .hold_full(hold_full),
    .load(load)
);

bind kap_acqfe_ring kap_acqfe_ring_chk u_kap_acqfe_ring_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .frozen(frozen),
    .acq_hold(acq_hold),
    .ring_wr_en(ring_wr_en),
    .acq_rd_c_gnt(acq_rd_c_gnt),
    .acq_rd_f_gnt(acq_rd_f_gnt),
    .acq_rd_c_req(acq_rd_c_req),
    .acq_rd_f_req(acq_rd_f_req),
    .acq_ring_valid(acq_ring_valid),
    .acq_ring_frozen(acq_ring_frozen),
    .acq_release(acq_release),
    .lane(lane),
    .seg_word(seg_word),
    .acq_snap_power(acq_snap_power)
);

bind kap_acqfe_reader kap_acqfe_reader_chk u_kap_acqfe_reader_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .acq_go(acq_go),
    .acq_ready(acq_ready),
    .acq_post(acq_post),
    .acq_post_ready(acq_post_ready),
    .st_busy(st_busy),
    .buf_empty(buf_empty),
    .acq_rot_valid(acq_rot_valid)
);

bind kap_acq_ctrl kap_acq_ctrl_chk u_kap_acq_ctrl_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .go_fine(go_fine),
    .go_cfft(go_cfft),
    .go_corr(go_corr),
    .slot_free(slot_free),
    .acqfe_rot_valid(acqfe_rot_valid),
    .rep_valid_s3(rep_valid_s3),
    .acq_fine_src_valid(acq_fine_src_valid),
    .acqseq_rep_ready(acqseq_rep_ready),
    .cgen_rep_valid(cgen_rep_valid),
    .in_flight(in_flight),
    .flight_done(flight_done),
    .acq_abort(acq_abort),
    .acq_busy(acq_busy),
    .acq_done(acq_done),
    .acq_aborted(acq_aborted),
    .unfinished(unfinished),
    .acq_res_push(acq_res_push),
    .acq_result_idle(acq_result_idle),
    .fft_fwd_in_valid(fft_fwd_in_valid),
    .fft_fwd_in_first(fft_fwd_in_first)
);

bind kap_acq_ncoh kap_acq_ncoh_chk u_kap_acq_ncoh_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .fft_inv_valid(fft_inv_valid),
    .fft_inv_first(fft_inv_first),
    .head_first_ms(head_first_ms),
    .head_last_ms(head_tag[FT_LAST_BIT]),
    .peak_done(peak_done),
    .code_close(code_close),
    .free_buf(free_buf),
    .best_valid(best_valid),
    .best_buf(best_buf),
    .pub_valid(pub_valid),
    .pub_buf(pub_buf),
    .valid_s0(valid_s0),
    .first_ms_s0(first_ms_s0),
    .buf_s0(buf_s0),
    .valid_s4(valid_s4),
    .buf_s4(buf_s4),
    .acq_pub_rd_en(acq_pub_rd_en),
    .host_rd(host_rd)
);

bind kap_acq_result kap_acq_result_chk u_kap_acq_result_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .acq_coarse_valid(acq_coarse_valid),
    .acq_abort(acq_abort),
    .hold_valid(hold_valid),
    .state(state),
    .acq_res_push(acq_res_push),
    .acq_res_full(acq_res_full),
    .acq_fine_start(acq_fine_start),
    .acq_fine_busy(acq_fine_busy)
);

bind kap_acq_fine kap_acq_fine_chk u_kap_acq_fine_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .acq_rd_gnt(acq_rd_gnt),
    .acq_rd_req(acq_rd_req),
    .acqseq_frep_ready(acqseq_frep_ready),
    .cgen_frep_valid(cgen_frep_valid),
    .acq_frame_go(acq_frame_go),
    .acq_frame_ready(acq_frame_ready)
);

bind kap_acq_regs kap_acq_regs_chk u_kap_acq_regs_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .host_acq_req(host_acq_req),
    .state(state),
    .acqseq_reg_ack(acqseq_reg_ack),
    .push_ok(push_ok),
    .req_full(req_full),
    .acq_req_pop(acq_req_pop),
    .req_empty(req_empty)
);
