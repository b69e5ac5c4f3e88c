// Restoring division n / d for n <= d, sixteen quotient bits, two cycles a
// bit. The trial subtraction is split in two halves with the borrow held in
// a register between them, so neither cycle carries the full 42-bit chain.
// A zero divisor gives a zero quotient.
module kap_loop_div (
    clk_core,
    rst_core_n,
    loop_div_start,
    loop_div_num,
    loop_div_den,
    loop_div_done,
    loop_div_quot
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire loop_div_start;
  input wire [KAP_LOOP_DIV_W-1:0] loop_div_num;
  input wire [KAP_LOOP_DIV_W-1:0] loop_div_den;
  output wire loop_div_done;
  output wire [KAP_LOOP_QUOT_W-1:0] loop_div_quot;

  localparam integer STEP_LAST_INDEX = KAP_LOOP_QUOT_W - 1;
  localparam [KAP_LOOP_STEP_CNT_W-1:0] STEP_LAST = STEP_LAST_INDEX[KAP_LOOP_STEP_CNT_W-1:0];
  localparam TRIAL_W = KAP_LOOP_DIV_W + 2;
  localparam HIGH_W = TRIAL_W - KAP_LOOP_DIV_LOW_W;
  localparam DEN_HIGH_W = KAP_LOOP_DIV_W - KAP_LOOP_DIV_LOW_W;

  reg busy;
  reg done;
  reg high_half;
  reg [KAP_LOOP_STEP_CNT_W-1:0] step;
  reg [KAP_LOOP_DIV_W:0] rem;
  reg [KAP_LOOP_DIV_W-1:0] den;
  reg den_zero;
  reg [KAP_LOOP_DIV_LOW_W-1:0] trial_low;
  reg borrow;
  reg [KAP_LOOP_QUOT_W-1:0] quot;

  wire [TRIAL_W-1:0] doubled = {rem, 1'b0};

  // Low half of doubled - den, first cycle of a bit
  wire [KAP_LOOP_DIV_LOW_W:0] low_diff = {1'b0, doubled[KAP_LOOP_DIV_LOW_W-1:0]} -
      {1'b0, den[KAP_LOOP_DIV_LOW_W-1:0]};

  // High half with the registered borrow, second cycle
  wire [HIGH_W-1:0] high_diff = doubled[TRIAL_W-1:KAP_LOOP_DIV_LOW_W] -
      {{(HIGH_W - DEN_HIGH_W) {1'b0}}, den[KAP_LOOP_DIV_W-1:KAP_LOOP_DIV_LOW_W]} -
      {{(HIGH_W - 1) {1'b0}}, borrow};
  wire fits = !high_diff[HIGH_W-1];
  wire [KAP_LOOP_DIV_W:0] trial = {high_diff[HIGH_W-2:0], trial_low};

  // Sequencing
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      high_half <= 1'b0;
      step <= {KAP_LOOP_STEP_CNT_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (loop_div_start) begin
        busy <= 1'b1;
        high_half <= 1'b0;
        step <= {KAP_LOOP_STEP_CNT_W{1'b0}};
      end else if (busy) begin
        high_half <= !high_half;
        if (high_half) begin
          step <= step + 1'b1;
          if (step == STEP_LAST) begin
            busy <= 1'b0;
            done <= 1'b1;
          end
        end
      end
    end
  end

  // Quotient bits
  always @(posedge clk_core) begin
    if (loop_div_start) begin
      rem <= {1'b0, loop_div_num};
      den <= loop_div_den;
      den_zero <= (loop_div_den == {KAP_LOOP_DIV_W{1'b0}});
      quot <= {KAP_LOOP_QUOT_W{1'b0}};
    end else if (busy) begin
      if (!high_half) begin
        {borrow, trial_low} <= low_diff;
      end else if (fits && !den_zero) begin
        rem  <= trial;
        quot <= {quot[KAP_LOOP_QUOT_W-2:0], 1'b1};
      end else begin
        rem  <= doubled[KAP_LOOP_DIV_W:0];
        quot <= {quot[KAP_LOOP_QUOT_W-2:0], 1'b0};
      end
    end
  end

  assign loop_div_done = done;
  assign loop_div_quot = quot;

endmodule
