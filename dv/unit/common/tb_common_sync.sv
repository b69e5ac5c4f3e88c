// Synchronizer checks: delay, reset and the reset synchronizer's timing

module tb_common_sync (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam HALF_PS = 1250;
  localparam VEC_W = 4;

  logic rst_n = 1'b1;
  logic d = 1'b0;
  logic [VEC_W-1:0] d_vec = '0;
  wire q2;
  wire q3;
  wire [VEC_W-1:0] q_vec;

  logic rst_async_n = 1'b1;
  wire rst_sync_n;

  kap_sync_bit #(
      .STAGES(2)
  ) u_bit2 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q2)
  );

  kap_sync_bit #(
      .STAGES(3)
  ) u_bit3 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q3)
  );

  kap_sync_vec #(
      .WIDTH (VEC_W),
      .STAGES(3)
  ) u_vec (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d_vec),
      .q    (q_vec)
  );

  kap_sync_rst u_rst (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n (rst_sync_n)
  );

  // Model: the value sampled on each of the last three edges, newest first
  logic [2:0] bit_history = '0;
  logic [VEC_W-1:0] vec_history[3];

  initial begin
    done   = 1'b0;
    errors = 0;
    checks = 0;
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $error("tb_common sync: %s (time %0t)", message, $time);
  endtask

  task automatic check_outputs();
    checks++;
    if (q2 !== bit_history[1])
      fail($sformatf("two-stage output %b, expected %b", q2, bit_history[1]));
    if (q3 !== bit_history[2])
      fail($sformatf("three-stage output %b, expected %b", q3, bit_history[2]));
    if (q_vec !== vec_history[2])
      fail($sformatf("vector output %h, expected %h", q_vec, vec_history[2]));
  endtask

  task automatic clear_history();
    bit_history = '0;
    for (int stage = 0; stage < 3; stage++) vec_history[stage] = '0;
  endtask

  // Bit and vector synchronizers, with resets asserted between edges
  task automatic run_bits(input int cycles);
    for (int count = 0; count < cycles; count++) begin
      @(negedge clk);
      check_outputs();
      if (rst_n && $urandom_range(99) < 3) begin
        #($urandom_range(HALF_PS - 100) + 50);
        rst_n = 1'b0;
        clear_history();
        #(1);
        check_outputs();
      end else if (!rst_n && $urandom_range(99) < 40) begin
        rst_n = 1'b1;
      end
      d = $urandom_range(1);
      d_vec = VEC_W'($urandom);
      if (rst_n) begin
        bit_history = {bit_history[1:0], d};
        vec_history[2] = vec_history[1];
        vec_history[1] = vec_history[0];
        vec_history[0] = d_vec;
      end
    end
  endtask

  // Reset synchronizer: asserts at once, releases on the second edge
  task automatic run_reset(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      @(negedge clk);
      #($urandom_range(HALF_PS - 200) + 50 + $urandom_range(1) * HALF_PS);
      rst_async_n = 1'b0;
      #(1);
      checks++;
      if (rst_sync_n !== 1'b0) fail("reset not asserted at once");
      repeat ($urandom_range(3) + 1) @(posedge clk);
      #($urandom_range(HALF_PS - 200) + 50);
      rst_async_n = 1'b1;
      @(posedge clk);
      #(1);
      checks++;
      if (rst_sync_n !== 1'b0) fail("reset released on the first edge");
      @(posedge clk);
      #(1);
      checks++;
      if (rst_sync_n !== 1'b1) fail("reset not released on the second edge");
      repeat ($urandom_range(5)) @(posedge clk);
      #(1);
      checks++;
      if (rst_sync_n !== 1'b1) fail("reset dropped without cause");
    end
  endtask

  initial begin
    wait (start);
    @(negedge clk);
    rst_n = 1'b0;
    clear_history();
    @(negedge clk);
    rst_n = 1'b1;
    run_bits(2000);
    run_reset(40);
    $display("tb_common sync: %0d checks, %0d errors", checks, errors);
    done = 1'b1;
  end

endmodule
