// Advance of a chip window by one chip
module kap_cgen_advance #(
    parameter HAS_GLONASS = 1
) (
    cgen_mode,
    cgen_g1_poly,
    cgen_g2_poly,
    cgen_g1_mask,
    cgen_g2_mask,
    cgen_nz_g1_mask,
    cgen_nz_g2_mask,
    cgen_g1_state,
    cgen_g2_state,
    cgen_win,
    cgen_nwin,
    cgen_advance,
    cgen_g1_next,
    cgen_g2_next,
    cgen_win_next,
    cgen_nwin_next
);

  `include "kap_cgen.vh"

  input wire cgen_mode;
  input wire [KAP_CGEN_REG_W-1:0] cgen_g1_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_g2_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_g2_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_nz_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_nz_g2_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_g1_state;
  input wire [KAP_CGEN_REG_W-1:0] cgen_g2_state;
  input wire [KAP_CGEN_WIN_W-1:0] cgen_win;
  input wire [KAP_CGEN_NWIN_W-1:0] cgen_nwin;
  input wire cgen_advance;
  output wire [KAP_CGEN_REG_W-1:0] cgen_g1_next;
  output wire [KAP_CGEN_REG_W-1:0] cgen_g2_next;
  output wire [KAP_CGEN_WIN_W-1:0] cgen_win_next;
  output wire [KAP_CGEN_NWIN_W-1:0] cgen_nwin_next;

  wire chip;
  wire nz_chip;
  wire [KAP_CGEN_REG_W-1:0] g1_step;
  wire [KAP_CGEN_REG_W-1:0] g2_step;

  kap_cgen_lfsr #(
      .HAS_GLONASS(HAS_GLONASS)
  ) u_lfsr (
      .cgen_mode(cgen_mode),
      .cgen_g1_poly(cgen_g1_poly),
      .cgen_g2_poly(cgen_g2_poly),
      .cgen_g1_mask(cgen_g1_mask),
      .cgen_g2_mask(cgen_g2_mask),
      .cgen_nz_g1_mask(cgen_nz_g1_mask),
      .cgen_nz_g2_mask(cgen_nz_g2_mask),
      .cgen_g1_state(cgen_g1_state),
      .cgen_g2_state(cgen_g2_state),
      .cgen_chip(chip),
      .cgen_nz_chip(nz_chip),
      .cgen_g1_next(g1_step),
      .cgen_g2_next(g2_step)
  );

  // The state's own chip enters at the top of the window
  assign cgen_g1_next   = cgen_advance ? g1_step : cgen_g1_state;
  assign cgen_g2_next   = cgen_advance ? g2_step : cgen_g2_state;
  assign cgen_win_next  = cgen_advance ? {chip, cgen_win[KAP_CGEN_WIN_W-1:1]} : cgen_win;
  assign cgen_nwin_next = cgen_advance ? {nz_chip, cgen_nwin[KAP_CGEN_NWIN_W-1:1]} : cgen_nwin;

endmodule
