// Acquisition sequencer: registers and queues, request control and frame
// issue, the forward and inverse FFT engines, the conjugate multiply, the
// non-coherent sums with the peak search, the per-code result stage and the
// fine frequency stage. Frames stream through both engines back to back; all
// control decisions are taken at frame boundaries.
module kap_acqseq #(
    parameter HAS_GLONASS   = 1,
    parameter HAS_FINE_FREQ = 1
) (
    clk_core,
    rst_core_n,
    host_acq_req,
    host_acq_we,
    host_acq_addr,
    host_acq_wdata,
    acqseq_reg_ack,
    acqseq_reg_rdata,
    acqseq_reg_err,
    acqseq_evt_done,
    acqseq_evt_result,
    acqseq_evt_sat,
    acqseq_rep_start,
    acqseq_rep_stop,
    acqseq_rep_mode,
    acqseq_rep_g1_poly,
    acqseq_rep_g2_poly,
    acqseq_rep_g1_init,
    acqseq_rep_g2_init,
    acqseq_rep_g1_mask,
    acqseq_rep_g2_mask,
    acqseq_rep_nz_g1_mask,
    acqseq_rep_nz_g2_mask,
    acqseq_rep_sample,
    cgen_rep_valid,
    acqseq_rep_ready,
    cgen_rep_chip,
    acqseq_frep_start,
    acqseq_frep_stop,
    acqseq_frep_mode,
    acqseq_frep_g1_poly,
    acqseq_frep_g2_poly,
    acqseq_frep_g1_init,
    acqseq_frep_g2_init,
    acqseq_frep_g1_mask,
    acqseq_frep_g2_mask,
    acqseq_frep_nz_g1_mask,
    acqseq_frep_nz_g2_mask,
    acqseq_frep_sample,
    cgen_frep_valid,
    acqseq_frep_ready,
    cgen_frep_chip,
    acqseq_fe_if,
    acqseq_fe_rate,
    acqseq_fe_shift,
    acqseq_ring_hold,
    acqfe_ring_valid,
    acqfe_ring_frozen,
    acqfe_snap_ts,
    acqfe_snap_start,
    acqfe_snap_era,
    acqfe_snap_power,
    acqseq_cf_flush,
    acqseq_cf_post,
    acqseq_cf_ms,
    acqseq_cf_word,
    acqfe_cf_post_ready,
    acqfe_cf_ready,
    acqseq_cf_go,
    acqfe_rot_valid,
    acqfe_rot_re,
    acqfe_rot_im,
    acqseq_fine_rd_req,
    acqseq_fine_rd_addr,
    acqfe_fine_rd_gnt,
    acqfe_fine_rd_valid,
    acqfe_fine_rd_data
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 32;
  localparam FFT_EXP_BITS = 8;

  input wire clk_core;
  input wire rst_core_n;
  input wire host_acq_req;
  input wire host_acq_we;
  input wire [ACQ_REG_AW-1:0] host_acq_addr;
  input wire [WORD_W-1:0] host_acq_wdata;
  output wire acqseq_reg_ack;
  output wire [WORD_W-1:0] acqseq_reg_rdata;
  output wire acqseq_reg_err;
  output wire acqseq_evt_done;
  output wire acqseq_evt_result;
  output wire acqseq_evt_sat;
  output wire acqseq_rep_start;
  output wire acqseq_rep_stop;
  output wire acqseq_rep_mode;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g1_poly;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g2_poly;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g1_init;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g2_init;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g1_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g2_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_nz_g1_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_nz_g2_mask;
  output wire [ACQ_IDX_W-1:0] acqseq_rep_sample;
  input wire cgen_rep_valid;
  output wire acqseq_rep_ready;
  input wire cgen_rep_chip;
  output wire acqseq_frep_start;
  output wire acqseq_frep_stop;
  output wire acqseq_frep_mode;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g1_poly;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g2_poly;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g1_init;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g2_init;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g1_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g2_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_nz_g1_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_nz_g2_mask;
  output wire [ACQ_IDX_W-1:0] acqseq_frep_sample;
  input wire cgen_frep_valid;
  output wire acqseq_frep_ready;
  input wire cgen_frep_chip;
  output wire [ACQ_PHASE_W-1:0] acqseq_fe_if;
  output wire [ACQ_PHASE_W-1:0] acqseq_fe_rate;
  output wire [ACQ_SH_W-1:0] acqseq_fe_shift;
  output wire acqseq_ring_hold;
  input wire acqfe_ring_valid;
  input wire acqfe_ring_frozen;
  input wire [ACQ_COUNT_W-1:0] acqfe_snap_ts;
  input wire [ACQ_COUNT_W-1:0] acqfe_snap_start;
  input wire [ACQ_ERA_W-1:0] acqfe_snap_era;
  input wire [ACQ_POWER_W-1:0] acqfe_snap_power;
  output wire acqseq_cf_flush;
  output wire acqseq_cf_post;
  output wire [ACQ_MS_W-1:0] acqseq_cf_ms;
  output wire [ACQ_PHASE_W-1:0] acqseq_cf_word;
  input wire acqfe_cf_post_ready;
  input wire acqfe_cf_ready;
  output wire acqseq_cf_go;
  input wire acqfe_rot_valid;
  input signed [ACQ_ROT_W-1:0] acqfe_rot_re;
  input signed [ACQ_ROT_W-1:0] acqfe_rot_im;
  output wire acqseq_fine_rd_req;
  output wire [ACQ_RING_AW-1:0] acqseq_fine_rd_addr;
  input wire acqfe_fine_rd_gnt;
  input wire acqfe_fine_rd_valid;
  input wire [ACQ_WORD_W-1:0] acqfe_fine_rd_data;

  // Request control
  wire req_valid;
  wire [ACQ_REQ_W-1:0] req_data;
  wire req_pop;
  wire [ACQ_CFG_W-1:0] idle_cfg;
  wire abort;
  wire busy;
  wire wait_ring;
  wire aborted;
  wire [ACQ_TAG_W-1:0] run_tag;
  wire done;
  wire [ACQ_CODES-1:0] done_codes;
  wire [ACQ_TAG_W-1:0] done_tag;
  wire [ACQ_CYCLE_W-1:0] cycles;
  wire [ACQ_CYCLE_W-1:0] ring_wait;
  wire snap_seen;
  wire signed [ACQ_EXP_W-1:0] snap_ef;
  wire new_request;
  wire aborting;
  wire [ACQ_COUNT_W-1:0] run_ts;
  wire [ACQ_ERA_W-1:0] run_era;
  wire [ACQ_EXP_W-1:0] run_ef;
  wire [ACQ_THR_W-1:0] run_thr;
  wire run_fine;

  // Code table
  wire ctl_tbl_req;
  wire [ACQ_CODE_W-1:0] ctl_tbl_addr;
  wire ctl_tbl_gnt;
  wire res_tbl_req;
  wire [ACQ_CODE_W-1:0] res_tbl_addr;
  wire res_tbl_gnt;
  wire [ACQ_TBL_W-1:0] tbl_data;

  // Forward engine
  wire fwd_in_valid;
  wire fwd_in_first;
  wire fwd_in_short;
  wire [ACQ_STAGES-1:0] fwd_in_shift;
  wire signed [ACQ_FFT_W-1:0] fwd_in_re;
  wire signed [ACQ_FFT_W-1:0] fwd_in_im;
  wire fwd_out_valid;
  wire fwd_out_first;
  wire fwd_out_short;
  wire [FFT_EXP_BITS-1:0] unused_fwd_out_exp;
  wire [ACQ_IDX_W-1:0] fwd_out_index;
  wire signed [ACQ_FFT_W-1:0] fwd_out_re;
  wire signed [ACQ_FFT_W-1:0] fwd_out_im;
  wire fwd_sat;
  wire fw_push;
  wire [ACQ_FW_W-1:0] fw_tag;
  wire code_done;

  // Inverse engine
  wire inv_in_valid;
  wire inv_in_first;
  wire signed [ACQ_FFT_W-1:0] inv_in_re;
  wire signed [ACQ_FFT_W-1:0] inv_in_im;
  wire inv_out_valid;
  wire inv_out_first;
  wire unused_inv_out_short;
  wire [FFT_EXP_BITS-1:0] unused_inv_out_exp;
  wire [ACQ_IDX_W-1:0] inv_out_index;
  wire signed [ACQ_FFT_W-1:0] inv_out_re;
  wire signed [ACQ_FFT_W-1:0] inv_out_im;
  wire inv_sat;
  wire sat_clear;
  wire iv_push;
  wire [ACQ_IV_W-1:0] iv_tag;

  // Sums, results and the fine stage
  wire corr_done;
  wire coarse_valid;
  wire [ACQ_CR_W-1:0] coarse;
  wire pub_valid;
  wire [ACQ_CODE_W-1:0] pub_code;
  wire [ACQ_CODE_W-1:0] pub_bin;
  wire pub_rd_en;
  wire [ACQ_IDX_W-1:0] pub_rd_addr;
  wire [ACQ_MAG_W-1:0] pub_rd_data;
  wire res_push;
  wire [ACQ_RES_W-1:0] res_data;
  wire res_full;
  wire code_finished;
  wire result_idle;
  wire wait_queue;
  wire fine_start;
  wire [ACQ_TBL_W-1:0] fine_entry;
  wire [ACQ_IDX_W-1:0] fine_tau;
  wire [ACQ_PHASE_W-1:0] fine_word;
  wire fine_kill;
  wire fine_busy;
  wire fine_done;
  wire [ACQ_FINE_BIN_W-1:0] fine_bin;
  wire fine_ready;
  wire fine_go;
  wire fine_src_valid;
  wire signed [ACQ_FFT_W-1:0] fine_src_re;
  wire signed [ACQ_FFT_W-1:0] fine_src_im;
  wire short_done;

  kap_acq_regs #(
      .HAS_GLONASS  (HAS_GLONASS),
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) u_regs (
      .clk_core         (clk_core),
      .rst_core_n       (rst_core_n),
      .host_acq_req     (host_acq_req),
      .host_acq_we      (host_acq_we),
      .host_acq_addr    (host_acq_addr),
      .host_acq_wdata   (host_acq_wdata),
      .acqseq_reg_ack   (acqseq_reg_ack),
      .acqseq_reg_rdata (acqseq_reg_rdata),
      .acqseq_reg_err   (acqseq_reg_err),
      .acqseq_evt_done  (acqseq_evt_done),
      .acqseq_evt_result(acqseq_evt_result),
      .acqseq_evt_sat   (acqseq_evt_sat),
      .acq_req_valid    (req_valid),
      .acq_req_data     (req_data),
      .acq_req_pop      (req_pop),
      .acq_idle_cfg     (idle_cfg),
      .acq_abort        (abort),
      .acq_busy         (busy),
      .acq_wait_ring    (wait_ring),
      .acq_aborted      (aborted),
      .acq_run_tag      (run_tag),
      .acq_done         (done),
      .acq_done_codes   (done_codes),
      .acq_done_tag     (done_tag),
      .acq_cycles       (cycles),
      .acq_ring_wait    (ring_wait),
      .acq_snap_seen    (snap_seen),
      .acq_snap_ef      (snap_ef),
      .acqfe_ring_valid (acqfe_ring_valid),
      .acqfe_ring_frozen(acqfe_ring_frozen),
      .acqfe_snap_ts    (acqfe_snap_ts),
      .acqfe_snap_start (acqfe_snap_start),
      .acqfe_snap_era   (acqfe_snap_era),
      .acqfe_snap_power (acqfe_snap_power),
      .acq_wait_queue   (wait_queue),
      .acq_res_push     (res_push),
      .acq_res_data     (res_data),
      .acq_res_full     (res_full),
      .acq_pub_update   (coarse_valid),
      .acq_pub_valid    (pub_valid),
      .acq_pub_code     (pub_code),
      .acq_pub_bin      (pub_bin),
      .acq_pub_rd_en    (pub_rd_en),
      .acq_pub_rd_addr  (pub_rd_addr),
      .acq_pub_rd_data  (pub_rd_data),
      .acq_ctl_tbl_req  (ctl_tbl_req),
      .acq_ctl_tbl_addr (ctl_tbl_addr),
      .acq_ctl_tbl_gnt  (ctl_tbl_gnt),
      .acq_res_tbl_req  (res_tbl_req),
      .acq_res_tbl_addr (res_tbl_addr),
      .acq_res_tbl_gnt  (res_tbl_gnt),
      .acq_tbl_data     (tbl_data),
      .fft_fwd_sat      (fwd_sat),
      .fft_inv_sat      (inv_sat),
      .acq_sat_clear    (sat_clear)
  );

  kap_acq_ctrl #(
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) u_ctrl (
      .clk_core             (clk_core),
      .rst_core_n           (rst_core_n),
      .acq_req_valid        (req_valid),
      .acq_req_data         (req_data),
      .acq_req_pop          (req_pop),
      .acq_idle_cfg         (idle_cfg),
      .acq_abort            (abort),
      .acq_busy             (busy),
      .acq_wait_ring        (wait_ring),
      .acq_aborted          (aborted),
      .acq_run_tag          (run_tag),
      .acq_done             (done),
      .acq_done_codes       (done_codes),
      .acq_done_tag         (done_tag),
      .acq_cycles           (cycles),
      .acq_ring_wait        (ring_wait),
      .acq_snap_seen        (snap_seen),
      .acq_snap_ef          (snap_ef),
      .acqseq_fe_if         (acqseq_fe_if),
      .acqseq_fe_rate       (acqseq_fe_rate),
      .acqseq_fe_shift      (acqseq_fe_shift),
      .acqseq_ring_hold     (acqseq_ring_hold),
      .acqfe_ring_frozen    (acqfe_ring_frozen),
      .acqfe_snap_ts        (acqfe_snap_ts),
      .acqfe_snap_era       (acqfe_snap_era),
      .acqfe_snap_power     (acqfe_snap_power),
      .acqseq_cf_flush      (acqseq_cf_flush),
      .acqseq_cf_post       (acqseq_cf_post),
      .acqseq_cf_ms         (acqseq_cf_ms),
      .acqseq_cf_word       (acqseq_cf_word),
      .acqfe_cf_post_ready  (acqfe_cf_post_ready),
      .acqfe_cf_ready       (acqfe_cf_ready),
      .acqseq_cf_go         (acqseq_cf_go),
      .acqfe_rot_valid      (acqfe_rot_valid),
      .acqfe_rot_re         (acqfe_rot_re),
      .acqfe_rot_im         (acqfe_rot_im),
      .acqseq_rep_start     (acqseq_rep_start),
      .acqseq_rep_stop      (acqseq_rep_stop),
      .acqseq_rep_mode      (acqseq_rep_mode),
      .acqseq_rep_g1_poly   (acqseq_rep_g1_poly),
      .acqseq_rep_g2_poly   (acqseq_rep_g2_poly),
      .acqseq_rep_g1_init   (acqseq_rep_g1_init),
      .acqseq_rep_g2_init   (acqseq_rep_g2_init),
      .acqseq_rep_g1_mask   (acqseq_rep_g1_mask),
      .acqseq_rep_g2_mask   (acqseq_rep_g2_mask),
      .acqseq_rep_nz_g1_mask(acqseq_rep_nz_g1_mask),
      .acqseq_rep_nz_g2_mask(acqseq_rep_nz_g2_mask),
      .acqseq_rep_sample    (acqseq_rep_sample),
      .cgen_rep_valid       (cgen_rep_valid),
      .acqseq_rep_ready     (acqseq_rep_ready),
      .cgen_rep_chip        (cgen_rep_chip),
      .acq_tbl_req          (ctl_tbl_req),
      .acq_tbl_addr         (ctl_tbl_addr),
      .acq_tbl_gnt          (ctl_tbl_gnt),
      .acq_tbl_data         (tbl_data),
      .acq_fine_ready       (fine_ready),
      .acq_fine_go          (fine_go),
      .acq_fine_src_valid   (fine_src_valid),
      .acq_fine_src_re      (fine_src_re),
      .acq_fine_src_im      (fine_src_im),
      .acq_fine_busy        (fine_busy),
      .fft_fwd_in_valid     (fwd_in_valid),
      .fft_fwd_in_first     (fwd_in_first),
      .fft_fwd_in_short     (fwd_in_short),
      .fft_fwd_in_shift     (fwd_in_shift),
      .fft_fwd_in_re        (fwd_in_re),
      .fft_fwd_in_im        (fwd_in_im),
      .acq_fw_push          (fw_push),
      .acq_fw_tag           (fw_tag),
      .acq_code_done        (code_done),
      .acq_corr_done        (corr_done),
      .acq_short_done       (short_done),
      .acq_code_finished    (code_finished),
      .acq_res_push         (res_push),
      .acq_coarse_valid     (coarse_valid),
      .acq_result_idle      (result_idle),
      .acq_new_request      (new_request),
      .acq_aborting         (aborting),
      .acq_run_ts           (run_ts),
      .acq_run_era          (run_era),
      .acq_run_ef           (run_ef),
      .acq_run_thr          (run_thr),
      .acq_run_fine         (run_fine)
  );

  kap_fft #(
      .INVERSE  (0),
      .HAS_SHORT(HAS_FINE_FREQ)
  ) u_fft_fwd (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .fft_in_valid (fwd_in_valid),
      .fft_in_first (fwd_in_first),
      .fft_in_short (fwd_in_short),
      .fft_in_shift (fwd_in_shift),
      .fft_in_exp   ({FFT_EXP_BITS{1'b0}}),
      .fft_in_re    (fwd_in_re),
      .fft_in_im    (fwd_in_im),
      .fft_out_valid(fwd_out_valid),
      .fft_out_first(fwd_out_first),
      .fft_out_short(fwd_out_short),
      .fft_out_exp  (unused_fwd_out_exp),
      .fft_out_index(fwd_out_index),
      .fft_out_re   (fwd_out_re),
      .fft_out_im   (fwd_out_im),
      .fft_sat      (fwd_sat),
      .fft_sat_clear(sat_clear)
  );

  kap_acq_xspec u_xspec (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .acq_fw_push  (fw_push),
      .acq_fw_tag   (fw_tag),
      .fft_fwd_valid(fwd_out_valid),
      .fft_fwd_first(fwd_out_first),
      .fft_fwd_short(fwd_out_short),
      .fft_fwd_index(fwd_out_index),
      .fft_fwd_re   (fwd_out_re),
      .fft_fwd_im   (fwd_out_im),
      .acq_inv_valid(inv_in_valid),
      .acq_inv_first(inv_in_first),
      .acq_inv_re   (inv_in_re),
      .acq_inv_im   (inv_in_im),
      .acq_iv_push  (iv_push),
      .acq_iv_tag   (iv_tag),
      .acq_code_done(code_done)
  );

  kap_fft #(
      .INVERSE  (1),
      .HAS_SHORT(HAS_FINE_FREQ)
  ) u_fft_inv (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .fft_in_valid (inv_in_valid),
      .fft_in_first (inv_in_first),
      .fft_in_short (1'b0),
      .fft_in_shift (ACQ_SHIFT_INV),
      .fft_in_exp   ({FFT_EXP_BITS{1'b0}}),
      .fft_in_re    (inv_in_re),
      .fft_in_im    (inv_in_im),
      .fft_out_valid(inv_out_valid),
      .fft_out_first(inv_out_first),
      .fft_out_short(unused_inv_out_short),
      .fft_out_exp  (unused_inv_out_exp),
      .fft_out_index(inv_out_index),
      .fft_out_re   (inv_out_re),
      .fft_out_im   (inv_out_im),
      .fft_sat      (inv_sat),
      .fft_sat_clear(sat_clear)
  );

  kap_acq_ncoh u_ncoh (
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_n),
      .acq_new_request (new_request),
      .acq_iv_push     (iv_push),
      .acq_iv_tag      (iv_tag),
      .fft_inv_valid   (inv_out_valid),
      .fft_inv_first   (inv_out_first),
      .fft_inv_index   (inv_out_index),
      .fft_inv_re      (inv_out_re),
      .fft_inv_im      (inv_out_im),
      .acq_frame_done  (corr_done),
      .acq_coarse_valid(coarse_valid),
      .acq_coarse      (coarse),
      .acq_pub_valid   (pub_valid),
      .acq_pub_code    (pub_code),
      .acq_pub_bin     (pub_bin),
      .acq_pub_rd_en   (pub_rd_en),
      .acq_pub_rd_addr (pub_rd_addr),
      .acq_pub_rd_data (pub_rd_data)
  );

  kap_acq_result #(
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) u_result (
      .clk_core         (clk_core),
      .rst_core_n       (rst_core_n),
      .acq_coarse_valid (coarse_valid),
      .acq_coarse       (coarse),
      .acq_ts           (run_ts),
      .acq_era          (run_era),
      .acq_tag          (run_tag),
      .acq_ef           (run_ef),
      .acq_thr          (run_thr),
      .acq_fine_en      (run_fine),
      .acq_abort        (aborting),
      .acq_tbl_req      (res_tbl_req),
      .acq_tbl_addr     (res_tbl_addr),
      .acq_tbl_gnt      (res_tbl_gnt),
      .acq_tbl_data     (tbl_data),
      .acq_fine_start   (fine_start),
      .acq_fine_entry   (fine_entry),
      .acq_fine_tau     (fine_tau),
      .acq_fine_word    (fine_word),
      .acq_fine_kill    (fine_kill),
      .acq_fine_busy    (fine_busy),
      .acq_fine_done    (fine_done),
      .acq_fine_bin     (fine_bin),
      .acq_res_push     (res_push),
      .acq_res_data     (res_data),
      .acq_res_full     (res_full),
      .acq_code_finished(code_finished),
      .acq_idle         (result_idle),
      .acq_wait_queue   (wait_queue)
  );

  generate
    if (HAS_FINE_FREQ != 0) begin : g_fine
      kap_acq_fine u_fine (
          .clk_core              (clk_core),
          .rst_core_n            (rst_core_n),
          .acq_start             (fine_start),
          .acq_entry             (fine_entry),
          .acq_tau               (fine_tau),
          .acq_word              (fine_word),
          .acq_ef                (run_ef),
          .acq_kill              (fine_kill),
          .acq_busy              (fine_busy),
          .acq_done              (fine_done),
          .acq_bin               (fine_bin),
          .acqseq_frep_start     (acqseq_frep_start),
          .acqseq_frep_stop      (acqseq_frep_stop),
          .acqseq_frep_mode      (acqseq_frep_mode),
          .acqseq_frep_g1_poly   (acqseq_frep_g1_poly),
          .acqseq_frep_g2_poly   (acqseq_frep_g2_poly),
          .acqseq_frep_g1_init   (acqseq_frep_g1_init),
          .acqseq_frep_g2_init   (acqseq_frep_g2_init),
          .acqseq_frep_g1_mask   (acqseq_frep_g1_mask),
          .acqseq_frep_g2_mask   (acqseq_frep_g2_mask),
          .acqseq_frep_nz_g1_mask(acqseq_frep_nz_g1_mask),
          .acqseq_frep_nz_g2_mask(acqseq_frep_nz_g2_mask),
          .acqseq_frep_sample    (acqseq_frep_sample),
          .cgen_frep_valid       (cgen_frep_valid),
          .acqseq_frep_ready     (acqseq_frep_ready),
          .cgen_frep_chip        (cgen_frep_chip),
          .acq_rd_req            (acqseq_fine_rd_req),
          .acq_rd_addr           (acqseq_fine_rd_addr),
          .acq_rd_gnt            (acqfe_fine_rd_gnt),
          .acq_rd_valid          (acqfe_fine_rd_valid),
          .acq_rd_data           (acqfe_fine_rd_data),
          .acq_frame_ready       (fine_ready),
          .acq_frame_go          (fine_go),
          .acq_src_valid         (fine_src_valid),
          .acq_src_re            (fine_src_re),
          .acq_src_im            (fine_src_im),
          .fft_fwd_valid         (fwd_out_valid),
          .fft_fwd_short         (fwd_out_short),
          .fft_fwd_index         (fwd_out_index),
          .fft_fwd_re            (fwd_out_re),
          .fft_fwd_im            (fwd_out_im),
          .acq_short_done        (short_done)
      );
    end else begin : g_no_fine
      wire unused_fine;
      assign unused_fine = ^{
        fine_start,
        fine_entry,
        fine_tau,
        fine_word,
        fine_kill,
        fine_go,
        cgen_frep_valid,
        cgen_frep_chip,
        acqfe_fine_rd_gnt,
        acqfe_fine_rd_valid,
        acqfe_fine_rd_data
      };
      assign fine_busy = 1'b0;
      assign fine_done = 1'b0;
      assign fine_bin = {ACQ_FINE_BIN_W{1'b0}};
      assign fine_ready = 1'b0;
      assign fine_src_valid = 1'b0;
      assign fine_src_re = {ACQ_FFT_W{1'b0}};
      assign fine_src_im = {ACQ_FFT_W{1'b0}};
      assign short_done = 1'b0;
      assign acqseq_frep_start = 1'b0;
      assign acqseq_frep_stop = 1'b0;
      assign acqseq_frep_mode = 1'b0;
      assign acqseq_frep_g1_poly = {ACQ_LFSR_W{1'b0}};
      assign acqseq_frep_g2_poly = {ACQ_LFSR_W{1'b0}};
      assign acqseq_frep_g1_init = {ACQ_LFSR_W{1'b0}};
      assign acqseq_frep_g2_init = {ACQ_LFSR_W{1'b0}};
      assign acqseq_frep_g1_mask = {ACQ_LFSR_W{1'b0}};
      assign acqseq_frep_g2_mask = {ACQ_LFSR_W{1'b0}};
      assign acqseq_frep_nz_g1_mask = {ACQ_LFSR_W{1'b0}};
      assign acqseq_frep_nz_g2_mask = {ACQ_LFSR_W{1'b0}};
      assign acqseq_frep_sample = {ACQ_IDX_W{1'b0}};
      assign acqseq_frep_ready = 1'b0;
      assign acqseq_fine_rd_req = 1'b0;
      assign acqseq_fine_rd_addr = {ACQ_RING_AW{1'b0}};
    end
  endgenerate

endmodule
