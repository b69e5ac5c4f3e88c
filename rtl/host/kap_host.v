// Host unit: the AXI4-Lite register port, the latch, the measurement FIFO with
// its AXI4-Stream master, the interference mitigation registers and the
// interrupt line. The AXI front end hands single accesses to the register
// block, which forwards COMMIT to the loop processor and the acquisition range
// to the sequencer.
module kap_host #(
    parameter CHANNELS      = 64,
    parameter HAS_GLONASS   = 1,
    parameter HAS_FINE_FREQ = 1
) (
    clk_core,
    rst_core_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    irq,
    sp_sample_count,
    sp_drop_blocks,
    sp_era,
    sp_overflow_event,
    host_commit_valid,
    host_commit_ch,
    host_commit_kind,
    host_stg,
    loop_commit_done,
    loop_commit_err,
    host_status_rd_ch,
    loop_status_rd_data,
    corr_ch_active,
    corr_ch_loss,
    host_latch_armed,
    host_latch_t,
    host_latch_seq,
    corr_latch_wr,
    corr_latch_ch,
    corr_latch_data,
    corr_latch_done,
    corr_latch_late,
    corr_latch_done_seq,
    loop_rec_valid,
    loop_rec_data,
    loop_rec_last,
    corr_evt_dump_drop,
    corr_evt_loop_late,
    corr_evt_start_late,
    loop_evt_lock_change,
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
    host_imf_apply,
    host_imf_set,
    imf_busy,
    imf_stat_valid,
    imf_stat
);

  `include "kap_defs.vh"
  `include "kap_host.vh"
  `include "kap_imf.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [KAP_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [HOST_DATA_W-1:0] s_axil_wdata;
  input wire [HOST_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [HOST_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [KAP_ADDR_W-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [HOST_DATA_W-1:0] s_axil_rdata;
  output wire [HOST_RESP_W-1:0] s_axil_rresp;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [HOST_MEAS_BEAT_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;
  output wire irq;
  input wire [KAP_COUNT_W-1:0] sp_sample_count;
  input wire [HOST_COUNT_W-1:0] sp_drop_blocks;
  input wire [KAP_ERA_W-1:0] sp_era;
  input wire sp_overflow_event;
  output wire host_commit_valid;
  output wire [KAP_CH_W-1:0] host_commit_ch;
  output wire [KAP_KIND_W-1:0] host_commit_kind;
  output wire [STG_W-1:0] host_stg;
  input wire loop_commit_done;
  input wire loop_commit_err;
  output wire [KAP_CH_W-1:0] host_status_rd_ch;
  input wire [CHSTAT_W-1:0] loop_status_rd_data;
  input wire [CHANNELS-1:0] corr_ch_active;
  input wire [CHANNELS-1:0] corr_ch_loss;
  output wire host_latch_armed;
  output wire [KAP_COUNT_W-1:0] host_latch_t;
  output wire [KAP_SEQ_W-1:0] host_latch_seq;
  input wire corr_latch_wr;
  input wire [KAP_CH_W-1:0] corr_latch_ch;
  input wire [LATCH_W-1:0] corr_latch_data;
  input wire corr_latch_done;
  input wire corr_latch_late;
  input wire [KAP_SEQ_W-1:0] corr_latch_done_seq;
  input wire loop_rec_valid;
  input wire [HOST_MEAS_BEAT_W-1:0] loop_rec_data;
  input wire loop_rec_last;
  input wire corr_evt_dump_drop;
  input wire corr_evt_loop_late;
  input wire corr_evt_start_late;
  input wire loop_evt_lock_change;
  output wire host_acq_req;
  output wire host_acq_we;
  output wire [HOST_ACQ_ADDR_W-1:0] host_acq_addr;
  output wire [HOST_DATA_W-1:0] host_acq_wdata;
  input wire acqseq_reg_ack;
  input wire [HOST_DATA_W-1:0] acqseq_reg_rdata;
  input wire acqseq_reg_err;
  input wire acqseq_evt_done;
  input wire acqseq_evt_result;
  input wire acqseq_evt_sat;
  output wire host_imf_apply;
  output wire [IMF_CFG_W-1:0] host_imf_set;
  input wire imf_busy;
  input wire imf_stat_valid;
  input wire [IMF_STAT_W-1:0] imf_stat;

  // Register accesses
  wire wr_start;
  wire [KAP_ADDR_W-1:0] wr_addr;
  wire [HOST_DATA_W-1:0] wr_data;
  wire wr_strb_full;
  wire wr_done;
  wire wr_err;
  wire rd_start;
  wire [KAP_ADDR_W-1:0] rd_addr;
  wire rd_done;
  wire [HOST_DATA_W-1:0] rd_data;
  wire rd_err;

  // Latch
  wire latch_arm;
  wire [KAP_COUNT_W-1:0] latch_arm_t;
  wire latch_done;
  wire latch_late;
  wire latch_rd_en;
  wire [KAP_CH_W-1:0] latch_rd_ch;
  wire [HOST_LR_WORD_W-1:0] latch_rd_word;
  wire [HOST_DATA_W-1:0] latch_rd_data;

  // Measurements
  wire [HOST_MEAS_LEVEL_W-1:0] meas_level;
  wire meas_drop;

  // Acquisition range
  wire acq_wr_go;
  wire acq_rd_go;
  wire acq_wr_done;
  wire acq_rd_done;

  // Interference mitigation page
  wire imf_wr_go;
  wire imf_rd_go;
  wire imf_wr_mapped;
  wire imf_wr_in_range;
  wire imf_rd_mapped;
  wire [HOST_DATA_W-1:0] imf_rd_value;
  wire imf_evt_engage;
  wire imf_evt_release;
  wire imf_evt_blank_limit;

  kap_host_axil u_axil (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_start      (wr_start),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb_full  (wr_strb_full),
      .wr_done       (wr_done),
      .wr_err        (wr_err),
      .rd_start      (rd_start),
      .rd_addr       (rd_addr),
      .rd_done       (rd_done),
      .rd_data       (rd_data),
      .rd_err        (rd_err)
  );

  kap_host_regs #(
      .CHANNELS     (CHANNELS),
      .HAS_GLONASS  (HAS_GLONASS),
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) u_regs (
      .clk_core            (clk_core),
      .rst_core_n          (rst_core_n),
      .wr_start            (wr_start),
      .wr_addr             (wr_addr),
      .wr_data             (wr_data),
      .wr_strb_full        (wr_strb_full),
      .wr_done             (wr_done),
      .wr_err              (wr_err),
      .rd_start            (rd_start),
      .rd_addr             (rd_addr),
      .rd_done             (rd_done),
      .rd_data             (rd_data),
      .rd_err              (rd_err),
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
      .latch_arm           (latch_arm),
      .latch_arm_t         (latch_arm_t),
      .latch_seq           (host_latch_seq),
      .latch_armed         (host_latch_armed),
      .latch_done          (latch_done),
      .latch_late          (latch_late),
      .latch_rd_en         (latch_rd_en),
      .latch_rd_ch         (latch_rd_ch),
      .latch_rd_word       (latch_rd_word),
      .latch_rd_data       (latch_rd_data),
      .corr_latch_done     (corr_latch_done),
      .corr_latch_late     (corr_latch_late),
      .meas_level          (meas_level),
      .meas_drop           (meas_drop),
      .corr_evt_dump_drop  (corr_evt_dump_drop),
      .corr_evt_loop_late  (corr_evt_loop_late),
      .corr_evt_start_late (corr_evt_start_late),
      .loop_evt_lock_change(loop_evt_lock_change),
      .acq_wr_go           (acq_wr_go),
      .acq_rd_go           (acq_rd_go),
      .acq_wr_done         (acq_wr_done),
      .acq_rd_done         (acq_rd_done),
      .acqseq_reg_rdata    (acqseq_reg_rdata),
      .acqseq_reg_err      (acqseq_reg_err),
      .acqseq_evt_done     (acqseq_evt_done),
      .acqseq_evt_result   (acqseq_evt_result),
      .acqseq_evt_sat      (acqseq_evt_sat),
      .imf_wr_go           (imf_wr_go),
      .imf_rd_go           (imf_rd_go),
      .imf_wr_mapped       (imf_wr_mapped),
      .imf_wr_in_range     (imf_wr_in_range),
      .imf_rd_mapped       (imf_rd_mapped),
      .imf_rd_value        (imf_rd_value),
      .imf_evt_engage      (imf_evt_engage),
      .imf_evt_release     (imf_evt_release),
      .imf_evt_blank_limit (imf_evt_blank_limit),
      .irq                 (irq)
  );

  kap_host_latch #(
      .CHANNELS(CHANNELS)
  ) u_latch (
      .clk_core           (clk_core),
      .rst_core_n         (rst_core_n),
      .arm                (latch_arm),
      .arm_t              (latch_arm_t),
      .host_latch_armed   (host_latch_armed),
      .host_latch_t       (host_latch_t),
      .host_latch_seq     (host_latch_seq),
      .corr_latch_wr      (corr_latch_wr),
      .corr_latch_ch      (corr_latch_ch),
      .corr_latch_data    (corr_latch_data),
      .corr_latch_done    (corr_latch_done),
      .corr_latch_late    (corr_latch_late),
      .corr_latch_done_seq(corr_latch_done_seq),
      .latch_done         (latch_done),
      .latch_late         (latch_late),
      .rd_en              (latch_rd_en),
      .rd_ch              (latch_rd_ch),
      .rd_word            (latch_rd_word),
      .rd_data            (latch_rd_data)
  );

  kap_host_meas u_meas (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .loop_rec_valid(loop_rec_valid),
      .loop_rec_data (loop_rec_data),
      .loop_rec_last (loop_rec_last),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .meas_level    (meas_level),
      .meas_drop     (meas_drop)
  );

  kap_host_acq u_acq (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .wr_go         (acq_wr_go),
      .wr_addr       (wr_addr[HOST_ACQ_ADDR_W-1:0]),
      .wr_data       (wr_data),
      .rd_go         (acq_rd_go),
      .rd_addr       (rd_addr[HOST_ACQ_ADDR_W-1:0]),
      .host_acq_req  (host_acq_req),
      .host_acq_we   (host_acq_we),
      .host_acq_addr (host_acq_addr),
      .host_acq_wdata(host_acq_wdata),
      .acqseq_reg_ack(acqseq_reg_ack),
      .wr_done       (acq_wr_done),
      .rd_done       (acq_rd_done)
  );

  kap_host_imf u_imf (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .wr_go          (imf_wr_go),
      .wr_offset      (wr_addr[HOST_PAGE_OFFSET_W-1:0]),
      .wr_data        (wr_data),
      .wr_mapped      (imf_wr_mapped),
      .wr_in_range    (imf_wr_in_range),
      .rd_go          (imf_rd_go),
      .rd_offset      (rd_addr[HOST_PAGE_OFFSET_W-1:0]),
      .rd_mapped      (imf_rd_mapped),
      .rd_value       (imf_rd_value),
      .host_imf_apply (host_imf_apply),
      .host_imf_set   (host_imf_set),
      .imf_busy       (imf_busy),
      .imf_stat_valid (imf_stat_valid),
      .imf_stat       (imf_stat),
      .evt_engage     (imf_evt_engage),
      .evt_release    (imf_evt_release),
      .evt_blank_limit(imf_evt_blank_limit)
  );

endmodule
