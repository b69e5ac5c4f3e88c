// Acquisition front end: block intake, IF wipe-off and resampling to 2,048
// samples per ms, the 10 ms snapshot ring with its segment markers and power,
// and the coarse frame reader with the per-bin Doppler rotator. The sequencer
// sets the front configuration, holds the ring and reads the frozen snapshot.
module kap_acqfe (
    clk_core,
    rst_core_n,
    sp_blk_acq_valid,
    acqfe_blk_ready,
    sp_blk_data,
    sp_blk_count,
    sp_blk_gap,
    sp_blk_gap_unknown,
    sp_blk_era,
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

  input wire clk_core;
  input wire rst_core_n;
  input wire sp_blk_acq_valid;
  output wire acqfe_blk_ready;
  input wire [ACQ_WORD_W-1:0] sp_blk_data;
  input wire [ACQ_COUNT_W-1:0] sp_blk_count;
  input wire sp_blk_gap;
  input wire sp_blk_gap_unknown;
  input wire [ACQ_ERA_W-1:0] sp_blk_era;
  input wire [ACQ_PHASE_W-1:0] acqseq_fe_if;
  input wire [ACQ_PHASE_W-1:0] acqseq_fe_rate;
  input wire [ACQ_SH_W-1:0] acqseq_fe_shift;
  input wire acqseq_ring_hold;
  output wire acqfe_ring_valid;
  output wire acqfe_ring_frozen;
  output wire [ACQ_COUNT_W-1:0] acqfe_snap_ts;
  output wire [ACQ_COUNT_W-1:0] acqfe_snap_start;
  output wire [ACQ_ERA_W-1:0] acqfe_snap_era;
  output wire [ACQ_POWER_W-1:0] acqfe_snap_power;
  input wire acqseq_cf_flush;
  input wire acqseq_cf_post;
  input wire [ACQ_MS_W-1:0] acqseq_cf_ms;
  input wire [ACQ_PHASE_W-1:0] acqseq_cf_word;
  output wire acqfe_cf_post_ready;
  output wire acqfe_cf_ready;
  input wire acqseq_cf_go;
  output wire acqfe_rot_valid;
  output signed [ACQ_ROT_W-1:0] acqfe_rot_re;
  output signed [ACQ_ROT_W-1:0] acqfe_rot_im;
  input wire acqseq_fine_rd_req;
  input wire [ACQ_RING_AW-1:0] acqseq_fine_rd_addr;
  output wire acqfe_fine_rd_gnt;
  output wire acqfe_fine_rd_valid;
  output wire [ACQ_WORD_W-1:0] acqfe_fine_rd_data;

  wire out_valid;
  wire signed [ACQ_SMP_W-1:0] out_i;
  wire signed [ACQ_SMP_W-1:0] out_q;
  wire out_restart;
  wire [ACQ_COUNT_W-1:0] out_first;
  wire [ACQ_ERA_W-1:0] out_era;
  wire release_ring;

  wire coarse_rd_req;
  wire [ACQ_RING_AW-1:0] coarse_rd_addr;
  wire coarse_rd_gnt;
  wire coarse_rd_valid;
  wire [ACQ_WORD_W-1:0] ring_rd_data;

  kap_acqfe_capture u_capture (
      .clk_core          (clk_core),
      .rst_core_n        (rst_core_n),
      .sp_blk_acq_valid  (sp_blk_acq_valid),
      .acqfe_blk_ready   (acqfe_blk_ready),
      .sp_blk_data       (sp_blk_data),
      .sp_blk_count      (sp_blk_count),
      .sp_blk_gap        (sp_blk_gap),
      .sp_blk_gap_unknown(sp_blk_gap_unknown),
      .sp_blk_era        (sp_blk_era),
      .acq_cfg_if        (acqseq_fe_if),
      .acq_cfg_rate      (acqseq_fe_rate),
      .acq_cfg_shift     (acqseq_fe_shift),
      .acq_restart_req   (release_ring),
      .acq_out_valid     (out_valid),
      .acq_out_i         (out_i),
      .acq_out_q         (out_q),
      .acq_out_restart   (out_restart),
      .acq_out_first     (out_first),
      .acq_out_era       (out_era)
  );

  kap_acqfe_ring u_ring (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .acq_in_valid   (out_valid),
      .acq_in_i       (out_i),
      .acq_in_q       (out_q),
      .acq_in_restart (out_restart),
      .acq_in_first   (out_first),
      .acq_in_era     (out_era),
      .acq_hold       (acqseq_ring_hold),
      .acq_ring_valid (acqfe_ring_valid),
      .acq_ring_frozen(acqfe_ring_frozen),
      .acq_release    (release_ring),
      .acq_snap_ts    (acqfe_snap_ts),
      .acq_snap_start (acqfe_snap_start),
      .acq_snap_era   (acqfe_snap_era),
      .acq_snap_power (acqfe_snap_power),
      .acq_rd_c_req   (coarse_rd_req),
      .acq_rd_c_addr  (coarse_rd_addr),
      .acq_rd_c_gnt   (coarse_rd_gnt),
      .acq_rd_f_req   (acqseq_fine_rd_req),
      .acq_rd_f_addr  (acqseq_fine_rd_addr),
      .acq_rd_f_gnt   (acqfe_fine_rd_gnt),
      .acq_rd_c_valid (coarse_rd_valid),
      .acq_rd_f_valid (acqfe_fine_rd_valid),
      .acq_rd_data    (ring_rd_data)
  );

  kap_acqfe_reader u_reader (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .acq_flush     (acqseq_cf_flush),
      .acq_post      (acqseq_cf_post),
      .acq_post_ms   (acqseq_cf_ms),
      .acq_post_word (acqseq_cf_word),
      .acq_post_ready(acqfe_cf_post_ready),
      .acq_ready     (acqfe_cf_ready),
      .acq_go        (acqseq_cf_go),
      .acq_rd_req    (coarse_rd_req),
      .acq_rd_addr   (coarse_rd_addr),
      .acq_rd_gnt    (coarse_rd_gnt),
      .acq_rd_valid  (coarse_rd_valid),
      .acq_rd_data   (ring_rd_data),
      .acq_rot_valid (acqfe_rot_valid),
      .acq_rot_re    (acqfe_rot_re),
      .acq_rot_im    (acqfe_rot_im)
  );

  assign acqfe_fine_rd_data = ring_rd_data;

endmodule
