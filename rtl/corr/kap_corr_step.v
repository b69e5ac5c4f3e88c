// Base plus a lane step times 0 to 8, as two picked terms and a carry. The
// sum comes in three parts without the carries between them, which
// kap_corr_step_join adds in the stage after.
module kap_corr_step #(
    parameter WIDTH = 48,
    parameter LOW_W = 16,
    parameter MID_W = 16
) (
    base,
    step,
    pick,
    low,
    middle,
    high
);

  `include "kap_defs.vh"
  `include "kap_corr.vh"

  localparam HIGH_LSB = LOW_W + MID_W;
  localparam HIGH_W = WIDTH - HIGH_LSB;

  input wire [WIDTH-1:0] base;
  input wire [WIDTH-1:0] step;
  input wire [CORR_PICK_W-1:0] pick;
  output wire [LOW_W+1:0] low;
  output wire [MID_W+1:0] middle;
  output wire [HIGH_W-1:0] high;

  wire [WIDTH-1:0] first;
  wire [WIDTH-1:0] second;

  assign first = ({WIDTH{pick[CORR_PICK_FIRST_LSB]}} & step) |
      ({WIDTH{pick[CORR_PICK_FIRST_LSB+1]}} & (step << 1)) |
      ({WIDTH{pick[CORR_PICK_FIRST_LSB+2]}} & (step << 2)) |
      ({WIDTH{pick[CORR_PICK_FIRST_LSB+3]}} & (step << 3));
  assign second = ({WIDTH{pick[CORR_PICK_SECOND_LSB]}} & step) |
      ({WIDTH{pick[CORR_PICK_SECOND_LSB+1]}} & (step << 1)) |
      ({WIDTH{pick[CORR_PICK_NOT_BIT]}} & ~step);

  // Three words and the pick's carry leave a carry of up to 2 out of a part
  assign low = {2'b00, base[LOW_W-1:0]} + {2'b00, first[LOW_W-1:0]} +
      {2'b00, second[LOW_W-1:0]} + {{(LOW_W + 1) {1'b0}}, pick[CORR_PICK_CARRY_BIT]};
  assign middle = {2'b00, base[LOW_W+:MID_W]} + {2'b00, first[LOW_W+:MID_W]} +
      {2'b00, second[LOW_W+:MID_W]};
  assign high = base[WIDTH-1:HIGH_LSB] + first[WIDTH-1:HIGH_LSB] + second[WIDTH-1:HIGH_LSB];

endmodule
