// Random push, pop, clear and reset against a queue model for one kap_fifo

module tb_common_fifo #(
    parameter NAME   = "fifo",
    parameter WIDTH  = 32,
    parameter DEPTH  = 8,
    parameter ADDR_W = 3,
    parameter CYCLES = 3000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   checks
);

  logic rst_n = 1'b1;
  logic clear = 1'b0;
  logic push = 1'b0;
  logic [WIDTH-1:0] push_data = '0;
  logic pop = 1'b0;
  wire full;
  wire empty;
  wire [WIDTH-1:0] pop_data;
  wire [ADDR_W:0] level;

  kap_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .level    (level)
  );

  logic [WIDTH-1:0] queue[$];
  int times_full = 0;
  int times_empty = 0;
  int clears = 0;
  int resets = 0;

  initial begin
    done   = 1'b0;
    errors = 0;
    checks = 0;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int position = 0; position < WIDTH; position += 32) word[position+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $error("tb_common %s: %s (time %0t)", NAME, message, $time);
  endtask

  task automatic check_outputs();
    checks++;
    if (level !== ($bits(level))'(queue.size())) begin
      fail($sformatf("level %0d, expected %0d", level, queue.size()));
    end
    if (empty !== (queue.size() == 0))
      fail($sformatf("empty %b at level %0d", empty, queue.size()));
    if (full !== (queue.size() == DEPTH))
      fail($sformatf("full %b at level %0d", full, queue.size()));
    if (queue.size() > 0 && pop_data !== queue[0]) begin
      fail($sformatf("head %h, expected %h", pop_data, queue[0]));
    end
    if (queue.size() == DEPTH) times_full++;
    if (queue.size() == 0) times_empty++;
  endtask

  // A push while full and a pop while empty are never driven, because the
  // FIFO's checker flags both as errors
  task automatic cycle(input int push_percent, input int pop_percent, input int clear_percent);
    @(negedge clk);
    check_outputs();
    push = (queue.size() < DEPTH) && ($urandom_range(99) < push_percent);
    pop = (queue.size() > 0) && ($urandom_range(99) < pop_percent);
    clear = ($urandom_range(99) < clear_percent);
    push_data = random_word();
    if (clear) begin
      queue.delete();
      clears++;
    end else begin
      if (pop) void'(queue.pop_front());
      if (push) queue.push_back(push_data);
    end
  endtask

  // Reset in the middle of a cycle, away from the clock edges
  task automatic reset_pulse();
    @(negedge clk);
    push  = 1'b0;
    pop   = 1'b0;
    clear = 1'b0;
    #(100);
    rst_n = 1'b0;
    queue.delete();
    resets++;
    #(1);
    check_outputs();
    repeat (2) @(negedge clk);
    #(300);
    rst_n = 1'b1;
  endtask

  // The high pulse first gives the flops a reset edge from any start state
  initial begin
    #(100);
    rst_n = 1'b0;
    wait (start);
    reset_pulse();

    // Fill-heavy, drain-heavy and balanced phases, with rare clears
    for (int count = 0; count < CYCLES; count++) begin
      case ((count / (4 * DEPTH + 7)) % 4)
        0: cycle(85, 20, 0);
        1: cycle(20, 85, 0);
        2: cycle(60, 60, 1);
        default: cycle(100, 100, 0);
      endcase
      if (count == CYCLES / 2) reset_pulse();
    end
    @(negedge clk);
    check_outputs();
    push  = 1'b0;
    pop   = 1'b0;
    clear = 1'b0;

    if (times_full == 0 || times_empty == 0 || clears == 0) begin
      fail($sformatf("coverage: %0d full, %0d empty, %0d clears", times_full, times_empty, clears));
    end
    $display(
        "tb_common %s: %0d cycles checked, %0d full, %0d empty, %0d clears, %0d resets, %0d errors",
        NAME, checks, times_full, times_empty, clears, resets, errors);
    done = 1'b1;
  end

endmodule
