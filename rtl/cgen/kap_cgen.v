// Code generator unit: the seek engine for the commit scheduler and the two
// acquisition replicas. Without the fine-frequency stage its replica is left
// out and its outputs are held low.
module kap_cgen #(
    parameter HAS_GLONASS   = 1,
    parameter HAS_FINE_FREQ = 1
) (
    clk_core,
    rst_core_n,
    cgen_seek_start,
    cgen_seek_mode,
    cgen_seek_g1_poly,
    cgen_seek_g2_poly,
    cgen_seek_g1_init,
    cgen_seek_g2_init,
    cgen_seek_g1_mask,
    cgen_seek_g2_mask,
    cgen_seek_nz_g1_mask,
    cgen_seek_nz_g2_mask,
    cgen_seek_chip,
    cgen_seek_busy,
    cgen_seek_done,
    cgen_seek_g1_state,
    cgen_seek_g2_state,
    cgen_seek_win,
    cgen_seek_nwin,
    cgen_rep_start,
    cgen_rep_stop,
    cgen_rep_mode,
    cgen_rep_g1_poly,
    cgen_rep_g2_poly,
    cgen_rep_g1_init,
    cgen_rep_g2_init,
    cgen_rep_g1_mask,
    cgen_rep_g2_mask,
    cgen_rep_nz_g1_mask,
    cgen_rep_nz_g2_mask,
    cgen_rep_sample,
    cgen_rep_valid,
    cgen_rep_ready,
    cgen_rep_chip,
    cgen_frep_start,
    cgen_frep_stop,
    cgen_frep_mode,
    cgen_frep_g1_poly,
    cgen_frep_g2_poly,
    cgen_frep_g1_init,
    cgen_frep_g2_init,
    cgen_frep_g1_mask,
    cgen_frep_g2_mask,
    cgen_frep_nz_g1_mask,
    cgen_frep_nz_g2_mask,
    cgen_frep_sample,
    cgen_frep_valid,
    cgen_frep_ready,
    cgen_frep_chip
);

  `include "kap_cgen.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire cgen_seek_start;
  input wire cgen_seek_mode;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g1_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g2_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g1_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g2_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g2_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_nz_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_nz_g2_mask;
  input wire [KAP_CGEN_CHIP_W-1:0] cgen_seek_chip;
  output wire cgen_seek_busy;
  output wire cgen_seek_done;
  output wire [KAP_CGEN_REG_W-1:0] cgen_seek_g1_state;
  output wire [KAP_CGEN_REG_W-1:0] cgen_seek_g2_state;
  output wire [KAP_CGEN_WIN_W-1:0] cgen_seek_win;
  output wire [KAP_CGEN_NWIN_W-1:0] cgen_seek_nwin;
  input wire cgen_rep_start;
  input wire cgen_rep_stop;
  input wire cgen_rep_mode;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g1_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g2_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g1_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g2_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g2_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_nz_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_nz_g2_mask;
  input wire [KAP_CGEN_SAMPLE_W-1:0] cgen_rep_sample;
  output wire cgen_rep_valid;
  input wire cgen_rep_ready;
  output wire cgen_rep_chip;
  input wire cgen_frep_start;
  input wire cgen_frep_stop;
  input wire cgen_frep_mode;
  input wire [KAP_CGEN_REG_W-1:0] cgen_frep_g1_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_frep_g2_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_frep_g1_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_frep_g2_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_frep_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_frep_g2_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_frep_nz_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_frep_nz_g2_mask;
  input wire [KAP_CGEN_SAMPLE_W-1:0] cgen_frep_sample;
  output wire cgen_frep_valid;
  input wire cgen_frep_ready;
  output wire cgen_frep_chip;

  // Seek for the commit scheduler
  kap_cgen_seek #(
      .HAS_GLONASS(HAS_GLONASS)
  ) u_seek (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cgen_seek_start(cgen_seek_start),
      .cgen_seek_mode(cgen_seek_mode),
      .cgen_seek_g1_poly(cgen_seek_g1_poly),
      .cgen_seek_g2_poly(cgen_seek_g2_poly),
      .cgen_seek_g1_init(cgen_seek_g1_init),
      .cgen_seek_g2_init(cgen_seek_g2_init),
      .cgen_seek_g1_mask(cgen_seek_g1_mask),
      .cgen_seek_g2_mask(cgen_seek_g2_mask),
      .cgen_seek_nz_g1_mask(cgen_seek_nz_g1_mask),
      .cgen_seek_nz_g2_mask(cgen_seek_nz_g2_mask),
      .cgen_seek_chip(cgen_seek_chip),
      .cgen_seek_busy(cgen_seek_busy),
      .cgen_seek_done(cgen_seek_done),
      .cgen_seek_g1_state(cgen_seek_g1_state),
      .cgen_seek_g2_state(cgen_seek_g2_state),
      .cgen_seek_win(cgen_seek_win),
      .cgen_seek_nwin(cgen_seek_nwin)
  );

  // Code FFT replica
  kap_cgen_replica #(
      .HAS_GLONASS(HAS_GLONASS)
  ) u_rep (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cgen_rep_start(cgen_rep_start),
      .cgen_rep_stop(cgen_rep_stop),
      .cgen_rep_mode(cgen_rep_mode),
      .cgen_rep_g1_poly(cgen_rep_g1_poly),
      .cgen_rep_g2_poly(cgen_rep_g2_poly),
      .cgen_rep_g1_init(cgen_rep_g1_init),
      .cgen_rep_g2_init(cgen_rep_g2_init),
      .cgen_rep_g1_mask(cgen_rep_g1_mask),
      .cgen_rep_g2_mask(cgen_rep_g2_mask),
      .cgen_rep_nz_g1_mask(cgen_rep_nz_g1_mask),
      .cgen_rep_nz_g2_mask(cgen_rep_nz_g2_mask),
      .cgen_rep_sample(cgen_rep_sample),
      .cgen_rep_valid(cgen_rep_valid),
      .cgen_rep_ready(cgen_rep_ready),
      .cgen_rep_chip(cgen_rep_chip)
  );

  // Fine-frequency replica
  generate
    if (HAS_FINE_FREQ != 0) begin : g_fine
      kap_cgen_replica #(
          .HAS_GLONASS(HAS_GLONASS)
      ) u_frep (
          .clk_core(clk_core),
          .rst_core_n(rst_core_n),
          .cgen_rep_start(cgen_frep_start),
          .cgen_rep_stop(cgen_frep_stop),
          .cgen_rep_mode(cgen_frep_mode),
          .cgen_rep_g1_poly(cgen_frep_g1_poly),
          .cgen_rep_g2_poly(cgen_frep_g2_poly),
          .cgen_rep_g1_init(cgen_frep_g1_init),
          .cgen_rep_g2_init(cgen_frep_g2_init),
          .cgen_rep_g1_mask(cgen_frep_g1_mask),
          .cgen_rep_g2_mask(cgen_frep_g2_mask),
          .cgen_rep_nz_g1_mask(cgen_frep_nz_g1_mask),
          .cgen_rep_nz_g2_mask(cgen_frep_nz_g2_mask),
          .cgen_rep_sample(cgen_frep_sample),
          .cgen_rep_valid(cgen_frep_valid),
          .cgen_rep_ready(cgen_frep_ready),
          .cgen_rep_chip(cgen_frep_chip)
      );
    end else begin : g_no_fine
      wire unused_frep;
      assign unused_frep = ^{
        cgen_frep_start,
        cgen_frep_stop,
        cgen_frep_mode,
        cgen_frep_g1_poly,
        cgen_frep_g2_poly,
        cgen_frep_g1_init,
        cgen_frep_g2_init,
        cgen_frep_g1_mask,
        cgen_frep_g2_mask,
        cgen_frep_nz_g1_mask,
        cgen_frep_nz_g2_mask,
        cgen_frep_sample,
        cgen_frep_ready
      };
      assign cgen_frep_valid = 1'b0;
      assign cgen_frep_chip = 1'b0;
    end
  endgenerate

endmodule
