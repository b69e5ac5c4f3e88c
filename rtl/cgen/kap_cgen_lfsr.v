// One register step of a code generator, with its prompt and noise chips.
// The step and the chip bits are plain parities, so this stays about four
// XOR levels deep and can be replicated per lane group.
module kap_cgen_lfsr #(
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
    cgen_chip,
    cgen_nz_chip,
    cgen_g1_next,
    cgen_g2_next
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
  output wire cgen_chip;
  output wire cgen_nz_chip;
  output wire [KAP_CGEN_REG_W-1:0] cgen_g1_next;
  output wire [KAP_CGEN_REG_W-1:0] cgen_g2_next;

  wire glonass;
  wire g1_feedback;
  wire g2_feedback;
  wire g1_top;
  wire g2_enable;

  assign glonass = (HAS_GLONASS != 0) && (cgen_mode == KAP_CGEN_MODE_GLONASS);
  assign g2_enable = ~glonass;

  // Feedback
  assign g1_feedback = ^(cgen_g1_state & cgen_g1_poly);
  assign g2_feedback = ^(cgen_g2_state & cgen_g2_poly);

  // Shift. In mode 1 the top stage stays clear and G2 holds.
  assign g1_top = glonass ? 1'b0 : cgen_g1_state[KAP_CGEN_REG_W-2];
  assign cgen_g1_next = {g1_top, cgen_g1_state[KAP_CGEN_REG_W-3:0], g1_feedback};
  assign cgen_g2_next = glonass ? cgen_g2_state : {cgen_g2_state[KAP_CGEN_REG_W-2:0], g2_feedback};

  // Output taps
  assign cgen_chip = (^(cgen_g1_state & cgen_g1_mask)) ^
      (g2_enable & (^(cgen_g2_state & cgen_g2_mask)));
  assign cgen_nz_chip = (^(cgen_g1_state & cgen_nz_g1_mask)) ^
      (g2_enable & (^(cgen_g2_state & cgen_nz_g2_mask)));

endmodule
