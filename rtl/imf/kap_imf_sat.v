// Two's complement clamp from IN_W to OUT_W bits, with a flag when it clamps
module kap_imf_sat #(
    parameter IN_W  = 16,
    parameter OUT_W = 8
) (
    value,
    result,
    clamped
);

  input wire [IN_W-1:0] value;
  output wire [OUT_W-1:0] result;
  output wire clamped;

  localparam [OUT_W-1:0] MOST_POSITIVE = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam [OUT_W-1:0] MOST_NEGATIVE = {1'b1, {(OUT_W - 1) {1'b0}}};

  wire [IN_W-OUT_W:0] top_bits = value[IN_W-1:OUT_W-1];

  assign clamped = !(&top_bits) && (|top_bits);
  assign result  = !clamped ? value[OUT_W-1:0] : value[IN_W-1] ? MOST_NEGATIVE : MOST_POSITIVE;

endmodule
