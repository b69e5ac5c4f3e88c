// Kapuas-BBP top level
module kap_bbp #(
    parameter CHANNELS      = 64,
    parameter HAS_GLONASS   = 1,
    parameter HAS_FINE_FREQ = 1
) (
    input  wire        clk_core,
    input  wire        rst_core_n,
    input  wire        clk_sample,
    input  wire        rst_sample_n,
    input  wire        sample_valid,
    input  wire [ 3:0] sample_i,
    input  wire [ 3:0] sample_q,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire        m_axis_tlast,
    output wire        irq
);

  `include "kap_defs.vh"
  `include "kap_imf.vh"

  // Resets
  wire rst_core_sync_n;
  wire rst_sample_sync_n;

  kap_sync_rst u_sync_rst_core (
      .clk        (clk_core),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_core_sync_n)
  );

  kap_sync_rst u_sync_rst_sample (
      .clk        (clk_sample),
      .rst_async_n(rst_sample_n),
      .rst_sync_n (rst_sample_sync_n)
  );

  // Block bus
  wire                             sp_blk_corr_valid;
  wire                             corr_blk_ready;
  wire                             sp_blk_acq_valid;
  wire                             acqfe_blk_ready;
  wire [                     63:0] sp_blk_data;
  wire [                     47:0] sp_blk_count;
  wire                             sp_blk_gap;
  wire                             sp_blk_gap_unknown;
  wire [                      3:0] sp_blk_era;
  wire [                     47:0] sp_sample_count;
  wire [                     31:0] sp_drop_blocks;
  wire [                      3:0] sp_era;
  wire                             sp_overflow_event;

  // Interference mitigation
  wire                             sp_cap_valid;
  wire [                      3:0] sp_cap_i;
  wire [                      3:0] sp_cap_q;
  wire                             imf_valid;
  wire [                      3:0] imf_i;
  wire [                      3:0] imf_q;
  wire                             host_imf_apply;
  wire [            IMF_CFG_W-1:0] host_imf_set;
  wire                             imf_busy;
  wire                             imf_stat_valid;
  wire [           IMF_STAT_W-1:0] imf_stat;

  // Commits
  wire                             host_commit_valid;
  wire [             KAP_CH_W-1:0] host_commit_ch;
  wire [           KAP_KIND_W-1:0] host_commit_kind;
  wire [                STG_W-1:0] host_stg;
  wire                             loop_commit_done;
  wire                             loop_commit_err;

  // Seek engine
  wire                             loop_seek_start;
  wire                             loop_seek_mode;
  wire [                      9:0] loop_seek_g1_poly;
  wire [                      9:0] loop_seek_g2_poly;
  wire [                      9:0] loop_seek_g1_init;
  wire [                      9:0] loop_seek_g2_init;
  wire [                      9:0] loop_seek_g1_mask;
  wire [                      9:0] loop_seek_g2_mask;
  wire [                      9:0] loop_seek_nz_g1_mask;
  wire [                      9:0] loop_seek_nz_g2_mask;
  wire [                      9:0] loop_seek_chip;
  wire                             cgen_seek_busy;
  wire                             cgen_seek_done;
  wire [                      9:0] cgen_seek_g1_state;
  wire [                      9:0] cgen_seek_g2_state;
  wire [                      3:0] cgen_seek_win;
  wire [                      2:0] cgen_seek_nwin;

  // Shadow slots, pending flags and landings
  wire                             corr_shadow_rd_en;
  wire [             KAP_CH_W-1:0] corr_shadow_rd_ch;
  wire [             SHADOW_W-1:0] loop_shadow_rd_data;
  wire [             CHANNELS-1:0] loop_pending;
  wire                             corr_land_valid;
  wire [             KAP_CH_W-1:0] corr_land_ch;
  wire [            KAP_SEQ_W-1:0] corr_land_seq;
  wire                             corr_land_late;
  wire [             CHANNELS-1:0] corr_ch_active;
  wire [             CHANNELS-1:0] corr_ch_loss;
  wire [         KAP_INFLIGHT-1:0] corr_inflight_valid;
  wire [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;

  // Loop updates and dumps
  wire                             loop_upd_wr;
  wire [             KAP_CH_W-1:0] loop_upd_ch;
  wire [               LUPD_W-1:0] loop_upd_data;
  wire                             corr_dump_valid;
  wire [               DUMP_W-1:0] corr_dump_data;
  wire                             loop_dq_full;

  // Measurement records
  wire                             loop_rec_valid;
  wire [                     63:0] loop_rec_data;
  wire                             loop_rec_last;

  // Channel status
  wire [             KAP_CH_W-1:0] host_status_rd_ch;
  wire [             CHSTAT_W-1:0] loop_status_rd_data;

  // Latch
  wire                             host_latch_armed;
  wire [          KAP_COUNT_W-1:0] host_latch_t;
  wire [                      7:0] host_latch_seq;
  wire                             corr_latch_wr;
  wire [             KAP_CH_W-1:0] corr_latch_ch;
  wire [              LATCH_W-1:0] corr_latch_data;
  wire                             corr_latch_done;
  wire                             corr_latch_late;
  wire [                      7:0] corr_latch_done_seq;

  // Events
  wire                             corr_evt_dump_drop;
  wire                             corr_evt_loop_late;
  wire                             corr_evt_start_late;
  wire                             loop_evt_lock_change;

  // Acquisition register port and events
  wire                             host_acq_req;
  wire                             host_acq_we;
  wire [                     11:0] host_acq_addr;
  wire [                     31:0] host_acq_wdata;
  wire                             acqseq_reg_ack;
  wire [                     31:0] acqseq_reg_rdata;
  wire                             acqseq_reg_err;
  wire                             acqseq_evt_done;
  wire                             acqseq_evt_result;
  wire                             acqseq_evt_sat;

  // Code replicas for acquisition
  wire                             acqseq_rep_start;
  wire                             acqseq_rep_stop;
  wire                             acqseq_rep_mode;
  wire [                      9:0] acqseq_rep_g1_poly;
  wire [                      9:0] acqseq_rep_g2_poly;
  wire [                      9:0] acqseq_rep_g1_init;
  wire [                      9:0] acqseq_rep_g2_init;
  wire [                      9:0] acqseq_rep_g1_mask;
  wire [                      9:0] acqseq_rep_g2_mask;
  wire [                      9:0] acqseq_rep_nz_g1_mask;
  wire [                      9:0] acqseq_rep_nz_g2_mask;
  wire [                     10:0] acqseq_rep_sample;
  wire                             cgen_rep_valid;
  wire                             acqseq_rep_ready;
  wire                             cgen_rep_chip;
  wire                             acqseq_frep_start;
  wire                             acqseq_frep_stop;
  wire                             acqseq_frep_mode;
  wire [                      9:0] acqseq_frep_g1_poly;
  wire [                      9:0] acqseq_frep_g2_poly;
  wire [                      9:0] acqseq_frep_g1_init;
  wire [                      9:0] acqseq_frep_g2_init;
  wire [                      9:0] acqseq_frep_g1_mask;
  wire [                      9:0] acqseq_frep_g2_mask;
  wire [                      9:0] acqseq_frep_nz_g1_mask;
  wire [                      9:0] acqseq_frep_nz_g2_mask;
  wire [                     10:0] acqseq_frep_sample;
  wire                             cgen_frep_valid;
  wire                             acqseq_frep_ready;
  wire                             cgen_frep_chip;

  kap_sp u_sp (
      .clk_sample        (clk_sample),
      .rst_sample_n      (rst_sample_sync_n),
      .sample_valid      (sample_valid),
      .sample_i          (sample_i),
      .sample_q          (sample_q),
      .sp_cap_valid      (sp_cap_valid),
      .sp_cap_i          (sp_cap_i),
      .sp_cap_q          (sp_cap_q),
      .imf_valid         (imf_valid),
      .imf_i             (imf_i),
      .imf_q             (imf_q),
      .clk_core          (clk_core),
      .rst_core_n        (rst_core_sync_n),
      .sp_blk_corr_valid (sp_blk_corr_valid),
      .corr_blk_ready    (corr_blk_ready),
      .sp_blk_acq_valid  (sp_blk_acq_valid),
      .acqfe_blk_ready   (acqfe_blk_ready),
      .sp_blk_data       (sp_blk_data),
      .sp_blk_count      (sp_blk_count),
      .sp_blk_gap        (sp_blk_gap),
      .sp_blk_gap_unknown(sp_blk_gap_unknown),
      .sp_blk_era        (sp_blk_era),
      .sp_sample_count   (sp_sample_count),
      .sp_drop_blocks    (sp_drop_blocks),
      .sp_era            (sp_era),
      .sp_overflow_event (sp_overflow_event)
  );

  kap_imf u_imf (
      .clk_sample    (clk_sample),
      .rst_sample_n  (rst_sample_sync_n),
      .sp_cap_valid  (sp_cap_valid),
      .sp_cap_i      (sp_cap_i),
      .sp_cap_q      (sp_cap_q),
      .imf_valid     (imf_valid),
      .imf_i         (imf_i),
      .imf_q         (imf_q),
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_sync_n),
      .host_imf_apply(host_imf_apply),
      .host_imf_set  (host_imf_set),
      .imf_busy      (imf_busy),
      .imf_stat_valid(imf_stat_valid),
      .imf_stat      (imf_stat)
  );

  kap_corr #(
      .CHANNELS   (CHANNELS),
      .HAS_GLONASS(HAS_GLONASS)
  ) u_corr (
      .clk_core           (clk_core),
      .rst_core_n         (rst_core_sync_n),
      .sp_blk_corr_valid  (sp_blk_corr_valid),
      .corr_blk_ready     (corr_blk_ready),
      .sp_blk_data        (sp_blk_data),
      .sp_blk_count       (sp_blk_count),
      .sp_blk_gap         (sp_blk_gap),
      .sp_blk_era         (sp_blk_era),
      .corr_shadow_rd_en  (corr_shadow_rd_en),
      .corr_shadow_rd_ch  (corr_shadow_rd_ch),
      .loop_shadow_rd_data(loop_shadow_rd_data),
      .loop_pending       (loop_pending),
      .corr_land_valid    (corr_land_valid),
      .corr_land_ch       (corr_land_ch),
      .corr_land_seq      (corr_land_seq),
      .corr_land_late     (corr_land_late),
      .corr_ch_active     (corr_ch_active),
      .corr_ch_loss       (corr_ch_loss),
      .corr_inflight_valid(corr_inflight_valid),
      .corr_inflight_ch   (corr_inflight_ch),
      .loop_upd_wr        (loop_upd_wr),
      .loop_upd_ch        (loop_upd_ch),
      .loop_upd_data      (loop_upd_data),
      .corr_dump_valid    (corr_dump_valid),
      .corr_dump_data     (corr_dump_data),
      .loop_dq_full       (loop_dq_full),
      .host_latch_armed   (host_latch_armed),
      .host_latch_t       (host_latch_t),
      .host_latch_seq     (host_latch_seq),
      .corr_latch_wr      (corr_latch_wr),
      .corr_latch_ch      (corr_latch_ch),
      .corr_latch_data    (corr_latch_data),
      .corr_latch_done    (corr_latch_done),
      .corr_latch_late    (corr_latch_late),
      .corr_latch_done_seq(corr_latch_done_seq),
      .corr_evt_dump_drop (corr_evt_dump_drop),
      .corr_evt_loop_late (corr_evt_loop_late),
      .corr_evt_start_late(corr_evt_start_late)
  );

  kap_cgen #(
      .HAS_GLONASS  (HAS_GLONASS),
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) u_cgen (
      .clk_core            (clk_core),
      .rst_core_n          (rst_core_sync_n),
      .cgen_seek_start     (loop_seek_start),
      .cgen_seek_mode      (loop_seek_mode),
      .cgen_seek_g1_poly   (loop_seek_g1_poly),
      .cgen_seek_g2_poly   (loop_seek_g2_poly),
      .cgen_seek_g1_init   (loop_seek_g1_init),
      .cgen_seek_g2_init   (loop_seek_g2_init),
      .cgen_seek_g1_mask   (loop_seek_g1_mask),
      .cgen_seek_g2_mask   (loop_seek_g2_mask),
      .cgen_seek_nz_g1_mask(loop_seek_nz_g1_mask),
      .cgen_seek_nz_g2_mask(loop_seek_nz_g2_mask),
      .cgen_seek_chip      (loop_seek_chip),
      .cgen_seek_busy      (cgen_seek_busy),
      .cgen_seek_done      (cgen_seek_done),
      .cgen_seek_g1_state  (cgen_seek_g1_state),
      .cgen_seek_g2_state  (cgen_seek_g2_state),
      .cgen_seek_win       (cgen_seek_win),
      .cgen_seek_nwin      (cgen_seek_nwin),
      .cgen_rep_start      (acqseq_rep_start),
      .cgen_rep_stop       (acqseq_rep_stop),
      .cgen_rep_mode       (acqseq_rep_mode),
      .cgen_rep_g1_poly    (acqseq_rep_g1_poly),
      .cgen_rep_g2_poly    (acqseq_rep_g2_poly),
      .cgen_rep_g1_init    (acqseq_rep_g1_init),
      .cgen_rep_g2_init    (acqseq_rep_g2_init),
      .cgen_rep_g1_mask    (acqseq_rep_g1_mask),
      .cgen_rep_g2_mask    (acqseq_rep_g2_mask),
      .cgen_rep_nz_g1_mask (acqseq_rep_nz_g1_mask),
      .cgen_rep_nz_g2_mask (acqseq_rep_nz_g2_mask),
      .cgen_rep_sample     (acqseq_rep_sample),
      .cgen_rep_valid      (cgen_rep_valid),
      .cgen_rep_ready      (acqseq_rep_ready),
      .cgen_rep_chip       (cgen_rep_chip),
      .cgen_frep_start     (acqseq_frep_start),
      .cgen_frep_stop      (acqseq_frep_stop),
      .cgen_frep_mode      (acqseq_frep_mode),
      .cgen_frep_g1_poly   (acqseq_frep_g1_poly),
      .cgen_frep_g2_poly   (acqseq_frep_g2_poly),
      .cgen_frep_g1_init   (acqseq_frep_g1_init),
      .cgen_frep_g2_init   (acqseq_frep_g2_init),
      .cgen_frep_g1_mask   (acqseq_frep_g1_mask),
      .cgen_frep_g2_mask   (acqseq_frep_g2_mask),
      .cgen_frep_nz_g1_mask(acqseq_frep_nz_g1_mask),
      .cgen_frep_nz_g2_mask(acqseq_frep_nz_g2_mask),
      .cgen_frep_sample    (acqseq_frep_sample),
      .cgen_frep_valid     (cgen_frep_valid),
      .cgen_frep_ready     (acqseq_frep_ready),
      .cgen_frep_chip      (cgen_frep_chip)
  );

  kap_loop #(
      .CHANNELS   (CHANNELS),
      .HAS_GLONASS(HAS_GLONASS)
  ) u_loop (
      .clk_core            (clk_core),
      .rst_core_n          (rst_core_sync_n),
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
      .corr_land_late      (corr_land_late),
      .corr_ch_active      (corr_ch_active),
      .corr_inflight_valid (corr_inflight_valid),
      .corr_inflight_ch    (corr_inflight_ch),
      .loop_upd_wr         (loop_upd_wr),
      .loop_upd_ch         (loop_upd_ch),
      .loop_upd_data       (loop_upd_data),
      .corr_dump_valid     (corr_dump_valid),
      .corr_dump_data      (corr_dump_data),
      .loop_dq_full        (loop_dq_full),
      .loop_rec_valid      (loop_rec_valid),
      .loop_rec_data       (loop_rec_data),
      .loop_rec_last       (loop_rec_last),
      .host_status_rd_ch   (host_status_rd_ch),
      .loop_status_rd_data (loop_status_rd_data),
      .loop_evt_lock_change(loop_evt_lock_change)
  );

  kap_host #(
      .CHANNELS     (CHANNELS),
      .HAS_GLONASS  (HAS_GLONASS),
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) u_host (
      .clk_core            (clk_core),
      .rst_core_n          (rst_core_sync_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tlast        (m_axis_tlast),
      .irq                 (irq),
      .sp_sample_count     (sp_sample_count),
      .sp_drop_blocks      (sp_drop_blocks),
      .sp_era              (sp_era),
      .sp_overflow_event   (sp_overflow_event),
      .host_commit_valid   (host_commit_valid),
      .host_commit_ch      (host_commit_ch),
      .host_commit_kind    (host_commit_kind),
      .host_stg            (host_stg),
      .loop_commit_done    (loop_commit_done),
      .loop_commit_err     (loop_commit_err),
      .host_status_rd_ch   (host_status_rd_ch),
      .loop_status_rd_data (loop_status_rd_data),
      .corr_ch_active      (corr_ch_active),
      .corr_ch_loss        (corr_ch_loss),
      .host_latch_armed    (host_latch_armed),
      .host_latch_t        (host_latch_t),
      .host_latch_seq      (host_latch_seq),
      .corr_latch_wr       (corr_latch_wr),
      .corr_latch_ch       (corr_latch_ch),
      .corr_latch_data     (corr_latch_data),
      .corr_latch_done     (corr_latch_done),
      .corr_latch_late     (corr_latch_late),
      .corr_latch_done_seq (corr_latch_done_seq),
      .loop_rec_valid      (loop_rec_valid),
      .loop_rec_data       (loop_rec_data),
      .loop_rec_last       (loop_rec_last),
      .corr_evt_dump_drop  (corr_evt_dump_drop),
      .corr_evt_loop_late  (corr_evt_loop_late),
      .corr_evt_start_late (corr_evt_start_late),
      .loop_evt_lock_change(loop_evt_lock_change),
      .host_acq_req        (host_acq_req),
      .host_acq_we         (host_acq_we),
      .host_acq_addr       (host_acq_addr),
      .host_acq_wdata      (host_acq_wdata),
      .acqseq_reg_ack      (acqseq_reg_ack),
      .acqseq_reg_rdata    (acqseq_reg_rdata),
      .acqseq_reg_err      (acqseq_reg_err),
      .acqseq_evt_done     (acqseq_evt_done),
      .acqseq_evt_result   (acqseq_evt_result),
      .acqseq_evt_sat      (acqseq_evt_sat),
      .host_imf_apply      (host_imf_apply),
      .host_imf_set        (host_imf_set),
      .imf_busy            (imf_busy),
      .imf_stat_valid      (imf_stat_valid),
      .imf_stat            (imf_stat)
  );

  // Acquisition front end to sequencer
  wire        [31:0] acqseq_fe_if;
  wire        [31:0] acqseq_fe_rate;
  wire        [ 3:0] acqseq_fe_shift;
  wire               acqseq_ring_hold;
  wire               acqfe_ring_valid;
  wire               acqfe_ring_frozen;
  wire        [47:0] acqfe_snap_ts;
  wire        [47:0] acqfe_snap_start;
  wire        [ 3:0] acqfe_snap_era;
  wire        [29:0] acqfe_snap_power;
  wire               acqseq_cf_flush;
  wire               acqseq_cf_post;
  wire        [ 3:0] acqseq_cf_ms;
  wire        [31:0] acqseq_cf_word;
  wire               acqfe_cf_post_ready;
  wire               acqfe_cf_ready;
  wire               acqseq_cf_go;
  wire               acqfe_rot_valid;
  wire signed [16:0] acqfe_rot_re;
  wire signed [16:0] acqfe_rot_im;
  wire               acqseq_fine_rd_req;
  wire        [12:0] acqseq_fine_rd_addr;
  wire               acqfe_fine_rd_gnt;
  wire               acqfe_fine_rd_valid;
  wire        [63:0] acqfe_fine_rd_data;

  kap_acqfe u_acqfe (
      .clk_core           (clk_core),
      .rst_core_n         (rst_core_sync_n),
      .sp_blk_acq_valid   (sp_blk_acq_valid),
      .acqfe_blk_ready    (acqfe_blk_ready),
      .sp_blk_data        (sp_blk_data),
      .sp_blk_count       (sp_blk_count),
      .sp_blk_gap         (sp_blk_gap),
      .sp_blk_gap_unknown (sp_blk_gap_unknown),
      .sp_blk_era         (sp_blk_era),
      .acqseq_fe_if       (acqseq_fe_if),
      .acqseq_fe_rate     (acqseq_fe_rate),
      .acqseq_fe_shift    (acqseq_fe_shift),
      .acqseq_ring_hold   (acqseq_ring_hold),
      .acqfe_ring_valid   (acqfe_ring_valid),
      .acqfe_ring_frozen  (acqfe_ring_frozen),
      .acqfe_snap_ts      (acqfe_snap_ts),
      .acqfe_snap_start   (acqfe_snap_start),
      .acqfe_snap_era     (acqfe_snap_era),
      .acqfe_snap_power   (acqfe_snap_power),
      .acqseq_cf_flush    (acqseq_cf_flush),
      .acqseq_cf_post     (acqseq_cf_post),
      .acqseq_cf_ms       (acqseq_cf_ms),
      .acqseq_cf_word     (acqseq_cf_word),
      .acqfe_cf_post_ready(acqfe_cf_post_ready),
      .acqfe_cf_ready     (acqfe_cf_ready),
      .acqseq_cf_go       (acqseq_cf_go),
      .acqfe_rot_valid    (acqfe_rot_valid),
      .acqfe_rot_re       (acqfe_rot_re),
      .acqfe_rot_im       (acqfe_rot_im),
      .acqseq_fine_rd_req (acqseq_fine_rd_req),
      .acqseq_fine_rd_addr(acqseq_fine_rd_addr),
      .acqfe_fine_rd_gnt  (acqfe_fine_rd_gnt),
      .acqfe_fine_rd_valid(acqfe_fine_rd_valid),
      .acqfe_fine_rd_data (acqfe_fine_rd_data)
  );

  kap_acqseq #(
      .HAS_GLONASS  (HAS_GLONASS),
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) u_acqseq (
      .clk_core              (clk_core),
      .rst_core_n            (rst_core_sync_n),
      .host_acq_req          (host_acq_req),
      .host_acq_we           (host_acq_we),
      .host_acq_addr         (host_acq_addr),
      .host_acq_wdata        (host_acq_wdata),
      .acqseq_reg_ack        (acqseq_reg_ack),
      .acqseq_reg_rdata      (acqseq_reg_rdata),
      .acqseq_reg_err        (acqseq_reg_err),
      .acqseq_evt_done       (acqseq_evt_done),
      .acqseq_evt_result     (acqseq_evt_result),
      .acqseq_evt_sat        (acqseq_evt_sat),
      .acqseq_rep_start      (acqseq_rep_start),
      .acqseq_rep_stop       (acqseq_rep_stop),
      .acqseq_rep_mode       (acqseq_rep_mode),
      .acqseq_rep_g1_poly    (acqseq_rep_g1_poly),
      .acqseq_rep_g2_poly    (acqseq_rep_g2_poly),
      .acqseq_rep_g1_init    (acqseq_rep_g1_init),
      .acqseq_rep_g2_init    (acqseq_rep_g2_init),
      .acqseq_rep_g1_mask    (acqseq_rep_g1_mask),
      .acqseq_rep_g2_mask    (acqseq_rep_g2_mask),
      .acqseq_rep_nz_g1_mask (acqseq_rep_nz_g1_mask),
      .acqseq_rep_nz_g2_mask (acqseq_rep_nz_g2_mask),
      .acqseq_rep_sample     (acqseq_rep_sample),
      .cgen_rep_valid        (cgen_rep_valid),
      .acqseq_rep_ready      (acqseq_rep_ready),
      .cgen_rep_chip         (cgen_rep_chip),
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
      .acqseq_fe_if          (acqseq_fe_if),
      .acqseq_fe_rate        (acqseq_fe_rate),
      .acqseq_fe_shift       (acqseq_fe_shift),
      .acqseq_ring_hold      (acqseq_ring_hold),
      .acqfe_ring_valid      (acqfe_ring_valid),
      .acqfe_ring_frozen     (acqfe_ring_frozen),
      .acqfe_snap_ts         (acqfe_snap_ts),
      .acqfe_snap_start      (acqfe_snap_start),
      .acqfe_snap_era        (acqfe_snap_era),
      .acqfe_snap_power      (acqfe_snap_power),
      .acqseq_cf_flush       (acqseq_cf_flush),
      .acqseq_cf_post        (acqseq_cf_post),
      .acqseq_cf_ms          (acqseq_cf_ms),
      .acqseq_cf_word        (acqseq_cf_word),
      .acqfe_cf_post_ready   (acqfe_cf_post_ready),
      .acqfe_cf_ready        (acqfe_cf_ready),
      .acqseq_cf_go          (acqseq_cf_go),
      .acqfe_rot_valid       (acqfe_rot_valid),
      .acqfe_rot_re          (acqfe_rot_re),
      .acqfe_rot_im          (acqfe_rot_im),
      .acqseq_fine_rd_req    (acqseq_fine_rd_req),
      .acqseq_fine_rd_addr   (acqseq_fine_rd_addr),
      .acqfe_fine_rd_gnt     (acqfe_fine_rd_gnt),
      .acqfe_fine_rd_valid   (acqfe_fine_rd_valid),
      .acqfe_fine_rd_data    (acqfe_fine_rd_data)
  );
endmodule
