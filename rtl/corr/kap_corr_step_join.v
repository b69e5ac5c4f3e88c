// Carries between the parts of a kap_corr_step sum
module kap_corr_step_join #(
    parameter WIDTH = 48,
    parameter LOW_W = 16,
    parameter MID_W = 16
) (
    low,
    middle,
    high,
    sum
);

  localparam HIGH_W = WIDTH - LOW_W - MID_W;

  input wire [LOW_W+1:0] low;
  input wire [MID_W+1:0] middle;
  input wire [HIGH_W-1:0] high;
  output wire [WIDTH-1:0] sum;

  wire [1:0] low_carry = low[LOW_W+:2];
  wire [MID_W-1:0] middle_bits = middle[MID_W-1:0];
  wire [MID_W+1:0] middle_sum = middle + {{MID_W{1'b0}}, low_carry};

  // The carry out of the middle part is found from equalities rather than
  // from its sum, so that the two increments run side by side.
  wire middle_full = &middle_bits;
  wire middle_near = (middle_bits == {{(MID_W - 1) {1'b1}}, 1'b0});
  wire middle_over = ((low_carry != 2'd0) && middle_full) || ((low_carry == 2'd2) && middle_near);
  wire [1:0] middle_carry = middle[MID_W+:2] + {1'b0, middle_over};
  wire [HIGH_W+1:0] high_sum = {2'b00, high} + {{HIGH_W{1'b0}}, middle_carry};

  wire [1:0] unused_middle_top = middle_sum[MID_W+:2];
  wire [1:0] unused_high_top = high_sum[HIGH_W+:2];

  assign sum = {high_sum[HIGH_W-1:0], middle_sum[MID_W-1:0], low[LOW_W-1:0]};

endmodule
