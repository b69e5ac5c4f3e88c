// Restoring division n / d for n <= d, sixteen quotient bits, one a cycle.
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

  reg busy;
  reg done;
  reg [KAP_LOOP_STEP_CNT_W-1:0] step;
  reg [KAP_LOOP_DIV_W:0] rem;
  reg [KAP_LOOP_DIV_W-1:0] den;
  reg [KAP_LOOP_QUOT_W-1:0] quot;

  wire [KAP_LOOP_DIV_W+1:0] doubled = {rem, 1'b0};
  wire [KAP_LOOP_DIV_W+1:0] trial = doubled - {2'b00, den};
  wire fits = !trial[KAP_LOOP_DIV_W+1];

  // Sequencing
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      step <= {KAP_LOOP_STEP_CNT_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (loop_div_start) begin
        busy <= 1'b1;
        step <= {KAP_LOOP_STEP_CNT_W{1'b0}};
      end else if (busy) begin
        step <= step + 1'b1;
        if (step == STEP_LAST) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // Quotient bits
  always @(posedge clk_core) begin
    if (loop_div_start) begin
      rem  <= {1'b0, loop_div_num};
      den  <= loop_div_den;
      quot <= {KAP_LOOP_QUOT_W{1'b0}};
    end else if (busy) begin
      if (fits && (den != 0)) begin
        rem  <= trial[KAP_LOOP_DIV_W:0];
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
