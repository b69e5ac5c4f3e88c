// Loop processor unit: commit scheduler, dump queue, tracking loops and
// measurement records
module kap_loop #(
    parameter CHANNELS    = 64,
    parameter HAS_GLONASS = 1
) (
    clk_core,
    rst_core_n,
    host_commit_valid,
    host_commit_ch,
    host_commit_kind,
    host_stg,
    loop_commit_done,
    loop_commit_err,
    sp_era,
    loop_seek_start,
    loop_seek_mode,
    loop_seek_g1_poly,
    loop_seek_g2_poly,
    loop_seek_g1_init,
    loop_seek_g2_init,
    loop_seek_g1_mask,
    loop_seek_g2_mask,
    loop_seek_nz_g1_mask,
    loop_seek_nz_g2_mask,
    loop_seek_chip,
    cgen_seek_busy,
    cgen_seek_done,
    cgen_seek_g1_state,
    cgen_seek_g2_state,
    cgen_seek_win,
    cgen_seek_nwin,
    corr_shadow_rd_en,
    corr_shadow_rd_ch,
    loop_shadow_rd_data,
    loop_pending,
    corr_land_valid,
    corr_land_ch,
    corr_land_seq,
    corr_land_late,
    corr_ch_active,
    corr_inflight_valid,
    corr_inflight_ch,
    loop_upd_wr,
    loop_upd_ch,
    loop_upd_data,
    corr_dump_valid,
    corr_dump_data,
    loop_dq_full,
    loop_rec_valid,
    loop_rec_data,
    loop_rec_last,
    host_status_rd_ch,
    loop_status_rd_data,
    loop_evt_lock_change
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire host_commit_valid;
  input wire [KAP_CH_W-1:0] host_commit_ch;
  input wire [KAP_KIND_W-1:0] host_commit_kind;
  input wire [STG_W-1:0] host_stg;
  output wire loop_commit_done;
  output wire loop_commit_err;
  input wire [KAP_ERA_W-1:0] sp_era;
  output wire loop_seek_start;
  output wire loop_seek_mode;
  output wire [KAP_LFSR_W-1:0] loop_seek_g1_poly;
  output wire [KAP_LFSR_W-1:0] loop_seek_g2_poly;
  output wire [KAP_LFSR_W-1:0] loop_seek_g1_init;
  output wire [KAP_LFSR_W-1:0] loop_seek_g2_init;
  output wire [KAP_LFSR_W-1:0] loop_seek_g1_mask;
  output wire [KAP_LFSR_W-1:0] loop_seek_g2_mask;
  output wire [KAP_LFSR_W-1:0] loop_seek_nz_g1_mask;
  output wire [KAP_LFSR_W-1:0] loop_seek_nz_g2_mask;
  output wire [KAP_CHIP_W-1:0] loop_seek_chip;
  input wire cgen_seek_busy;
  input wire cgen_seek_done;
  input wire [KAP_LFSR_W-1:0] cgen_seek_g1_state;
  input wire [KAP_LFSR_W-1:0] cgen_seek_g2_state;
  input wire [3:0] cgen_seek_win;
  input wire [2:0] cgen_seek_nwin;
  input wire corr_shadow_rd_en;
  input wire [KAP_CH_W-1:0] corr_shadow_rd_ch;
  output wire [SHADOW_W-1:0] loop_shadow_rd_data;
  output wire [CHANNELS-1:0] loop_pending;
  input wire corr_land_valid;
  input wire [KAP_CH_W-1:0] corr_land_ch;
  input wire [KAP_SEQ_W-1:0] corr_land_seq;
  input wire corr_land_late;
  input wire [CHANNELS-1:0] corr_ch_active;
  input wire [KAP_INFLIGHT-1:0] corr_inflight_valid;
  input wire [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;
  output wire loop_upd_wr;
  output wire [KAP_CH_W-1:0] loop_upd_ch;
  output wire [LUPD_W-1:0] loop_upd_data;
  input wire corr_dump_valid;
  input wire [DUMP_W-1:0] corr_dump_data;
  output wire loop_dq_full;
  output wire loop_rec_valid;
  output wire [63:0] loop_rec_data;
  output wire loop_rec_last;
  input wire [KAP_CH_W-1:0] host_status_rd_ch;
  output wire [CHSTAT_W-1:0] loop_status_rd_data;
  output wire loop_evt_lock_change;

  wire [CHANNELS-1:0] carr_lock;
  wire [CHANNELS-1:0] code_lock;
  wire [CHANNELS-1:0] bit_sync;
  wire dq_pop;
  wire dq_empty;
  wire [DUMP_W-1:0] dq_data;
  wire rec_start;
  wire rec_busy;
  wire rec_carr_lock;
  wire rec_code_lock;
  wire rec_bit_sync;
  wire rec_nav_valid;
  wire rec_nav_bit;
  wire [KAP_LOOP_CN0_W-1:0] rec_cn0;

  // A late start clears its pending flag like any landing, so the scheduler
  // needs only the sequence number.
  wire unused_land_late = corr_land_late;

  kap_loop_sched #(
      .CHANNELS   (CHANNELS),
      .HAS_GLONASS(HAS_GLONASS)
  ) u_sched (
      .clk_core            (clk_core),
      .rst_core_n          (rst_core_n),
      .host_commit_valid   (host_commit_valid),
      .host_commit_ch      (host_commit_ch),
      .host_commit_kind    (host_commit_kind),
      .host_stg            (host_stg),
      .loop_commit_done    (loop_commit_done),
      .loop_commit_err     (loop_commit_err),
      .sp_era              (sp_era),
      .loop_seek_start     (loop_seek_start),
      .loop_seek_mode      (loop_seek_mode),
      .loop_seek_g1_poly   (loop_seek_g1_poly),
      .loop_seek_g2_poly   (loop_seek_g2_poly),
      .loop_seek_g1_init   (loop_seek_g1_init),
      .loop_seek_g2_init   (loop_seek_g2_init),
      .loop_seek_g1_mask   (loop_seek_g1_mask),
      .loop_seek_g2_mask   (loop_seek_g2_mask),
      .loop_seek_nz_g1_mask(loop_seek_nz_g1_mask),
      .loop_seek_nz_g2_mask(loop_seek_nz_g2_mask),
      .loop_seek_chip      (loop_seek_chip),
      .cgen_seek_busy      (cgen_seek_busy),
      .cgen_seek_done      (cgen_seek_done),
      .cgen_seek_g1_state  (cgen_seek_g1_state),
      .cgen_seek_g2_state  (cgen_seek_g2_state),
      .cgen_seek_win       (cgen_seek_win),
      .cgen_seek_nwin      (cgen_seek_nwin),
      .corr_shadow_rd_en   (corr_shadow_rd_en),
      .corr_shadow_rd_ch   (corr_shadow_rd_ch),
      .loop_shadow_rd_data (loop_shadow_rd_data),
      .loop_pending        (loop_pending),
      .corr_land_valid     (corr_land_valid),
      .corr_land_ch        (corr_land_ch),
      .corr_land_seq       (corr_land_seq),
      .corr_ch_active      (corr_ch_active),
      .corr_inflight_valid (corr_inflight_valid),
      .corr_inflight_ch    (corr_inflight_ch),
      .host_status_rd_ch   (host_status_rd_ch),
      .loop_status_rd_data (loop_status_rd_data),
      .loop_carr_lock      (carr_lock),
      .loop_code_lock      (code_lock),
      .loop_bit_sync       (bit_sync)
  );

  kap_loop_dq u_dq (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .corr_dump_valid(corr_dump_valid),
      .corr_dump_data (corr_dump_data),
      .loop_dq_full   (loop_dq_full),
      .loop_dq_pop    (dq_pop),
      .loop_dq_empty  (dq_empty),
      .loop_dq_data   (dq_data)
  );

  kap_loop_proc #(
      .CHANNELS(CHANNELS)
  ) u_proc (
      .clk_core            (clk_core),
      .rst_core_n          (rst_core_n),
      .loop_dq_empty       (dq_empty),
      .loop_dq_pop         (dq_pop),
      .loop_dq_data        (dq_data),
      .corr_inflight_valid (corr_inflight_valid),
      .corr_inflight_ch    (corr_inflight_ch),
      .loop_rec_start      (rec_start),
      .loop_rec_busy       (rec_busy),
      .loop_rec_carr_lock  (rec_carr_lock),
      .loop_rec_code_lock  (rec_code_lock),
      .loop_rec_bit_sync   (rec_bit_sync),
      .loop_rec_nav_valid  (rec_nav_valid),
      .loop_rec_nav_bit    (rec_nav_bit),
      .loop_rec_cn0        (rec_cn0),
      .loop_upd_wr         (loop_upd_wr),
      .loop_upd_ch         (loop_upd_ch),
      .loop_upd_data       (loop_upd_data),
      .loop_carr_lock      (carr_lock),
      .loop_code_lock      (code_lock),
      .loop_bit_sync       (bit_sync),
      .loop_evt_lock_change(loop_evt_lock_change)
  );

  kap_loop_rec u_rec (
      .clk_core          (clk_core),
      .rst_core_n        (rst_core_n),
      .loop_rec_start    (rec_start),
      .loop_rec_dump     (dq_data),
      .loop_rec_carr_lock(rec_carr_lock),
      .loop_rec_code_lock(rec_code_lock),
      .loop_rec_bit_sync (rec_bit_sync),
      .loop_rec_nav_valid(rec_nav_valid),
      .loop_rec_nav_bit  (rec_nav_bit),
      .loop_rec_cn0      (rec_cn0),
      .loop_rec_busy     (rec_busy),
      .loop_rec_valid    (loop_rec_valid),
      .loop_rec_data     (loop_rec_data),
      .loop_rec_last     (loop_rec_last)
  );

endmodule
