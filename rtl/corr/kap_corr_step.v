// Base plus a lane step times 0 to 8, as two picked terms and a carry
module kap_corr_step #(
    parameter WIDTH = 34
) (
    base,
    step,
    pick,
    sum
);

  `include "kap_defs.vh"
  `include "kap_corr.vh"

  input wire [WIDTH-1:0] base;
  input wire [WIDTH-1:0] step;
  input wire [CORR_PICK_W-1:0] pick;
  output wire [WIDTH-1:0] sum;

  wire [WIDTH-1:0] first;
  wire [WIDTH-1:0] second;

  assign first = ({WIDTH{pick[CORR_PICK_FIRST_LSB]}} & step) |
      ({WIDTH{pick[CORR_PICK_FIRST_LSB+1]}} & (step << 1)) |
      ({WIDTH{pick[CORR_PICK_FIRST_LSB+2]}} & (step << 2)) |
      ({WIDTH{pick[CORR_PICK_FIRST_LSB+3]}} & (step << 3));
  assign second = ({WIDTH{pick[CORR_PICK_SECOND_LSB]}} & step) |
      ({WIDTH{pick[CORR_PICK_SECOND_LSB+1]}} & (step << 1)) |
      ({WIDTH{pick[CORR_PICK_NOT_BIT]}} & ~step);

  assign sum = base + first + second + {{(WIDTH - 1) {1'b0}}, pick[CORR_PICK_CARRY_BIT]};

endmodule
