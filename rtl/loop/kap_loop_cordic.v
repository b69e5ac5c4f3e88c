// Vectoring CORDIC, one micro-rotation every two cycles. The first cycle
// shifts the operands, inverts those to be subtracted, adds the low bits of x
// and y and registers the upper terms with the low carries; the second adds
// the upper bits and the angle. The start forms the operands and low sums the
// same way, so the first add folds the vector into the right half-plane.
// Angle and magnitude are valid with done and hold until the next start.
module kap_loop_cordic (
    clk_core,
    rst_core_n,
    loop_cordic_start,
    loop_cordic_wide,
    loop_cordic_x,
    loop_cordic_y,
    loop_cordic_done,
    loop_cordic_angle,
    loop_cordic_mag
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire loop_cordic_start;
  input wire loop_cordic_wide;
  input wire [KAP_LOOP_CORDIC_W-1:0] loop_cordic_x;
  input wire [KAP_LOOP_CORDIC_W-1:0] loop_cordic_y;
  output wire loop_cordic_done;
  output wire [KAP_LOOP_ANGLE_W-1:0] loop_cordic_angle;
  output wire [KAP_LOOP_CORDIC_W-1:0] loop_cordic_mag;

  localparam integer STEP_LAST_INDEX = KAP_LOOP_CORDIC_STEPS - 1;
  localparam [KAP_LOOP_STEP_CNT_W-1:0] STEP_LAST = STEP_LAST_INDEX[KAP_LOOP_STEP_CNT_W-1:0];
  localparam [KAP_LOOP_ANGLE_W-1:0] HALF_TURN = 16'h8000;
  localparam LOW_W = 10;
  localparam HIGH_W = KAP_LOOP_CORDIC_W - LOW_W;

  reg fold;
  reg busy;
  reg add_phase;
  reg done;
  reg [KAP_LOOP_STEP_CNT_W-1:0] step;
  reg zero;
  reg signed [KAP_LOOP_CORDIC_W-1:0] x;
  reg signed [KAP_LOOP_CORDIC_W-1:0] y;
  reg [KAP_LOOP_ANGLE_W-1:0] z;
  reg [LOW_W-1:0] x_low;
  reg [LOW_W-1:0] y_low;
  reg [HIGH_W-1:0] x_term;
  reg [HIGH_W-1:0] y_term;
  reg [KAP_LOOP_ANGLE_W-1:0] z_term;
  reg x_carry;
  reg y_carry;
  reg z_carry;
  reg [KAP_LOOP_ANGLE_W-1:0] atan;

  wire x_negative = loop_cordic_x[KAP_LOOP_CORDIC_W-1];
  wire signed [KAP_LOOP_CORDIC_W-1:0] x_shift = x >>> step;
  wire signed [KAP_LOOP_CORDIC_W-1:0] y_shift = y >>> step;
  wire y_negative = y[KAP_LOOP_CORDIC_W-1];
  wire add = fold || (busy && add_phase);

  // Operands of the fold and of a micro-rotation, inverted where subtracted
  wire [KAP_LOOP_CORDIC_W-1:0] fold_x = x_negative ? ~loop_cordic_x : loop_cordic_x;
  wire [KAP_LOOP_CORDIC_W-1:0] fold_y = x_negative ? ~loop_cordic_y : loop_cordic_y;
  wire [KAP_LOOP_CORDIC_W-1:0] turn_x = y_negative ? ~y_shift : y_shift;
  wire [KAP_LOOP_CORDIC_W-1:0] turn_y = y_negative ? x_shift : ~x_shift;
  wire [LOW_W:0] fold_x_low = {1'b0, fold_x[LOW_W-1:0]} + {{LOW_W{1'b0}}, x_negative};
  wire [LOW_W:0] fold_y_low = {1'b0, fold_y[LOW_W-1:0]} + {{LOW_W{1'b0}}, x_negative};
  wire [LOW_W:0] turn_x_low = {1'b0, x[LOW_W-1:0]} + {1'b0, turn_x[LOW_W-1:0]} +
      {{LOW_W{1'b0}}, y_negative};
  wire [LOW_W:0] turn_y_low = {1'b0, y[LOW_W-1:0]} + {1'b0, turn_y[LOW_W-1:0]} +
      {{LOW_W{1'b0}}, !y_negative};

  // atan(2^-i) in 2^-16 turn
  always @(*) begin
    case (step)
      4'd0: atan = 16'd8192;
      4'd1: atan = 16'd4836;
      4'd2: atan = 16'd2555;
      4'd3: atan = 16'd1297;
      4'd4: atan = 16'd651;
      4'd5: atan = 16'd326;
      4'd6: atan = 16'd163;
      4'd7: atan = 16'd81;
      4'd8: atan = 16'd41;
      4'd9: atan = 16'd20;
      4'd10: atan = 16'd10;
      4'd11: atan = 16'd5;
      4'd12: atan = 16'd3;
      default: atan = 16'd1;
    endcase
  end

  // Sequencing
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      fold <= 1'b0;
      busy <= 1'b0;
      add_phase <= 1'b0;
      done <= 1'b0;
      step <= {KAP_LOOP_STEP_CNT_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (loop_cordic_start) begin
        fold <= 1'b1;
        busy <= 1'b0;
        step <= {KAP_LOOP_STEP_CNT_W{1'b0}};
      end else if (fold) begin
        fold <= 1'b0;
        busy <= 1'b1;
        add_phase <= 1'b0;
      end else if (busy) begin
        add_phase <= !add_phase;
        if (add_phase) begin
          step <= step + 1'b1;
          if (step == STEP_LAST) begin
            busy <= 1'b0;
            done <= 1'b1;
          end
        end
      end
    end
  end

  // Terms and low sums. A negative x is negated as the inverted word plus a
  // carry-in, and each micro-rotation subtracts the same way: y >= 0 turns
  // the vector down, y < 0 turns it up.
  always @(posedge clk_core) begin
    if (loop_cordic_start) begin
      zero <= (loop_cordic_x == {KAP_LOOP_CORDIC_W{1'b0}}) &&
          (loop_cordic_y == {KAP_LOOP_CORDIC_W{1'b0}});
      {x_carry, x_low} <= fold_x_low;
      {y_carry, y_low} <= fold_y_low;
      x_term <= fold_x[KAP_LOOP_CORDIC_W-1:LOW_W];
      y_term <= fold_y[KAP_LOOP_CORDIC_W-1:LOW_W];
      z_term <= (loop_cordic_wide && x_negative) ? HALF_TURN : {KAP_LOOP_ANGLE_W{1'b0}};
      z_carry <= 1'b0;
    end else if (busy && !add_phase) begin
      {x_carry, x_low} <= turn_x_low;
      {y_carry, y_low} <= turn_y_low;
      x_term  <= turn_x[KAP_LOOP_CORDIC_W-1:LOW_W];
      y_term  <= turn_y[KAP_LOOP_CORDIC_W-1:LOW_W];
      z_term  <= y_negative ? ~atan : atan;
      z_carry <= y_negative;
    end
  end

  // Upper sums, from zero for the fold
  always @(posedge clk_core) begin
    if (loop_cordic_start) begin
      x <= {KAP_LOOP_CORDIC_W{1'b0}};
      y <= {KAP_LOOP_CORDIC_W{1'b0}};
      z <= {KAP_LOOP_ANGLE_W{1'b0}};
    end else if (add) begin
      x <= {x[KAP_LOOP_CORDIC_W-1:LOW_W] + x_term + {{(HIGH_W - 1) {1'b0}}, x_carry}, x_low};
      y <= {y[KAP_LOOP_CORDIC_W-1:LOW_W] + y_term + {{(HIGH_W - 1) {1'b0}}, y_carry}, y_low};
      z <= z + z_term + {{(KAP_LOOP_ANGLE_W - 1) {1'b0}}, z_carry};
    end
  end

  assign loop_cordic_done  = done;
  assign loop_cordic_angle = zero ? {KAP_LOOP_ANGLE_W{1'b0}} : z;
  assign loop_cordic_mag   = zero ? {KAP_LOOP_CORDIC_W{1'b0}} : x;

endmodule
