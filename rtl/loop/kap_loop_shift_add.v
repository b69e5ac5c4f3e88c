// Radix-4 shift-add multiplier for the commit scheduler. Each step adds the
// two partial products selected by the low multiplier bits into a carry-save
// pair, so no carry runs across the word. The resolve steps then add sum and
// carry one 26-bit chunk a cycle, lowest chunk first, shifting both words and
// the result down a chunk each time.
module kap_loop_shift_add (
    clk_core,
    loop_load,
    loop_load_acc,
    loop_load_mcand,
    loop_load_mplier,
    loop_step,
    loop_resolve,
    loop_result
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire loop_load;
  input wire [KAP_LOOP_ACC_W-1:0] loop_load_acc;
  input wire [KAP_LOOP_ACC_W-1:0] loop_load_mcand;
  input wire [KAP_LOOP_MPLIER_W-1:0] loop_load_mplier;
  input wire loop_step;
  input wire loop_resolve;
  output wire [KAP_LOOP_ACC_W-1:0] loop_result;

  reg  [   KAP_LOOP_ACC_W-1:0] sum;
  reg  [   KAP_LOOP_ACC_W-1:0] carry;
  reg  [   KAP_LOOP_ACC_W-1:0] mcand;
  reg  [KAP_LOOP_MPLIER_W-1:0] mplier;
  reg  [   KAP_LOOP_ACC_W-1:0] result;
  reg                          chunk_carry;

  wire [   KAP_LOOP_ACC_W-1:0] partial_low;
  wire [   KAP_LOOP_ACC_W-1:0] partial_high;
  wire [   KAP_LOOP_ACC_W-1:0] level1_sum;
  wire [   KAP_LOOP_ACC_W-2:0] level1_major;
  wire [   KAP_LOOP_ACC_W-1:0] level1_carry;
  wire [   KAP_LOOP_ACC_W-1:0] level2_sum;
  wire [   KAP_LOOP_ACC_W-2:0] level2_major;
  wire [   KAP_LOOP_ACC_W-1:0] level2_carry;

  wire [     KAP_LOOP_CPA_W:0] chunk_total;

  // Partial products
  assign partial_low = mplier[0] ? mcand : {KAP_LOOP_ACC_W{1'b0}};
  assign partial_high = mplier[1] ? {mcand[KAP_LOOP_ACC_W-2:0], 1'b0} : {KAP_LOOP_ACC_W{1'b0}};

  // Two carry-save levels
  assign level1_sum = sum ^ carry ^ partial_low;
  assign level1_major = (sum[KAP_LOOP_ACC_W-2:0] & carry[KAP_LOOP_ACC_W-2:0]) |
      (sum[KAP_LOOP_ACC_W-2:0] & partial_low[KAP_LOOP_ACC_W-2:0]) |
      (carry[KAP_LOOP_ACC_W-2:0] & partial_low[KAP_LOOP_ACC_W-2:0]);
  assign level1_carry = {level1_major, 1'b0};
  assign level2_sum = level1_sum ^ level1_carry ^ partial_high;
  assign level2_major = (level1_sum[KAP_LOOP_ACC_W-2:0] & level1_carry[KAP_LOOP_ACC_W-2:0]) |
      (level1_sum[KAP_LOOP_ACC_W-2:0] & partial_high[KAP_LOOP_ACC_W-2:0]) |
      (level1_carry[KAP_LOOP_ACC_W-2:0] & partial_high[KAP_LOOP_ACC_W-2:0]);
  assign level2_carry = {level2_major, 1'b0};

  always @(posedge clk_core) begin
    if (loop_load) begin
      sum <= loop_load_acc;
      carry <= {KAP_LOOP_ACC_W{1'b0}};
      mcand <= loop_load_mcand;
      mplier <= loop_load_mplier;
    end else if (loop_step) begin
      sum <= level2_sum;
      carry <= level2_carry;
      mcand <= {mcand[KAP_LOOP_ACC_W-3:0], 2'b00};
      mplier <= {2'b00, mplier[KAP_LOOP_MPLIER_W-1:2]};
    end else if (loop_resolve) begin
      sum   <= sum >> KAP_LOOP_CPA_W;
      carry <= carry >> KAP_LOOP_CPA_W;
    end
  end

  // Resolve. Every resolve follows the steps of its product, which clear the
  // chunk carry.
  assign chunk_total = {1'b0, sum[KAP_LOOP_CPA_W-1:0]} + {1'b0, carry[KAP_LOOP_CPA_W-1:0]} +
      {{KAP_LOOP_CPA_W{1'b0}}, chunk_carry};

  always @(posedge clk_core) begin
    if (loop_resolve) begin
      chunk_carry <= chunk_total[KAP_LOOP_CPA_W];
      result <= {chunk_total[KAP_LOOP_CPA_W-1:0], result[KAP_LOOP_ACC_W-1:KAP_LOOP_CPA_W]};
    end else if (loop_step) begin
      chunk_carry <= 1'b0;
    end
  end

  assign loop_result = result;

endmodule
