// Random traffic against a model of memory contents for one kap_ram_sp

module tb_common_ram_sp #(
    parameter NAME   = "sp",
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    parameter CYCLES = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   checks
);

  logic en = 1'b0;
  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  wire [WIDTH-1:0] rd_data;

  kap_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .en     (en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  // Model of memory contents
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [ADDR_W-1:0] recent[16];
  int recent_count = 0;

  logic [WIDTH-1:0] expected = '0;
  bit expected_valid = 1'b0;
  int holds = 0;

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

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [ADDR_W-1:0] recent_address();
    int kept;
    if (recent_count == 0) return random_address();
    kept = (recent_count < 16) ? recent_count : 16;
    return recent[$urandom_range(kept-1)];
  endfunction

  task automatic check_output();
    if (expected_valid) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 10) begin
          $error("tb_common %s: read %h, expected %h (time %0t)", NAME, rd_data, expected, $time);
        end
      end
    end
  endtask

  // Read data is defined after a read and until the next access. A write
  // leaves it undefined, because the macros' read port is not characterized
  // after a write.
  task automatic cycle(input logic enable, input logic write, input logic [ADDR_W-1:0] address,
                       input logic [WIDTH-1:0] data);
    @(negedge clk);
    check_output();
    en      = enable;
    wr_en   = write;
    addr    = address;
    wr_data = data;
    if (enable && write) begin
      model[address] = data;
      written[address] = 1'b1;
      recent[recent_count%16] = address;
      recent_count++;
      expected_valid = 1'b0;
    end else if (enable) begin
      expected = model[address];
      expected_valid = written[address];
    end else if (expected_valid) begin
      holds++;
    end
  endtask

  // Disabled cycles wiggle the other inputs, which must change nothing
  task automatic idle();
    cycle(1'b0, $urandom_range(1), random_address(), random_word());
  endtask

  initial begin
    for (int address = 0; address < DEPTH; address++) written[address] = 1'b0;
    wait (start);

    // Fill every word, then read every word back with gaps
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b1, 1'b1, ADDR_W'(address), random_word());
    end
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b1, 1'b0, ADDR_W'(address), random_word());
      if ($urandom_range(9) == 0) repeat ($urandom_range(3) + 1) idle();
    end

    // Random reads, writes and idle cycles
    for (int count = 0; count < CYCLES; count++) begin
      int choice;
      choice = $urandom_range(99);
      if (choice < 40) begin
        cycle(1'b1, 1'b0, ($urandom_range(3) == 0) ? random_address() : recent_address(),
              random_word());
      end else if (choice < 75) begin
        cycle(1'b1, 1'b1, ($urandom_range(1) == 0) ? random_address() : recent_address(),
              random_word());
      end else begin
        idle();
      end
    end
    @(negedge clk);
    check_output();

    if (holds == 0) begin
      errors++;
      $error("tb_common %s: read data never checked over an idle cycle", NAME);
    end
    $display("tb_common %s: %0d reads checked, %0d of them held over idle cycles, %0d errors",
             NAME, checks, holds, errors);
    done = 1'b1;
  end

endmodule
