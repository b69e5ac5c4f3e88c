// Random traffic against a model of memory contents for one kap_ram_1r1w

module tb_common_ram_1r1w #(
    parameter NAME   = "1r1w",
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

  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  wire [WIDTH-1:0] rd_data;

  kap_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Model of memory contents
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [ADDR_W-1:0] recent[16];
  int recent_count = 0;

  logic [WIDTH-1:0] expected = '0;
  bit expected_valid = 1'b0;
  int collisions = 0;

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

  // One cycle: check what the last read left, drive the next inputs and
  // apply them to the model as the coming edge will
  task automatic cycle(input logic write, input logic [ADDR_W-1:0] write_address,
                       input logic [WIDTH-1:0] write_data, input logic read,
                       input logic [ADDR_W-1:0] read_address);
    @(negedge clk);
    check_output();
    wr_en   = write;
    wr_addr = write_address;
    wr_data = write_data;
    rd_en   = read;
    rd_addr = read_address;

    // A read of the word being written returns the old word
    if (read) begin
      expected = model[read_address];
      expected_valid = written[read_address];
      if (write && write_address == read_address && written[read_address]) collisions++;
    end
    if (write) begin
      model[write_address] = write_data;
      written[write_address] = 1'b1;
      recent[recent_count%16] = write_address;
      recent_count++;
    end
  endtask

  task automatic idle();
    cycle(1'b0, random_address(), random_word(), 1'b0, random_address());
  endtask

  initial begin
    for (int address = 0; address < DEPTH; address++) written[address] = 1'b0;
    wait (start);

    // Fill every word, then read every word back with gaps
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b1, ADDR_W'(address), random_word(), 1'b0, random_address());
    end
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b0, random_address(), random_word(), 1'b1, ADDR_W'(address));
      if ($urandom_range(9) == 0) repeat ($urandom_range(3) + 1) idle();
    end

    // Random traffic with reads of the word being written
    for (int count = 0; count < CYCLES; count++) begin
      logic write;
      logic read;
      logic [ADDR_W-1:0] write_address;
      logic [ADDR_W-1:0] read_address;
      int choice;
      write = ($urandom_range(99) < 50);
      read = ($urandom_range(99) < 60);
      write_address = ($urandom_range(1) == 0) ? recent_address() : random_address();
      choice = $urandom_range(99);
      if (choice < 30) read_address = write_address;
      else if (choice < 75) read_address = recent_address();
      else read_address = random_address();
      cycle(write, write_address, random_word(), read, read_address);
    end

    // Output holds over writes to the word last read
    cycle(1'b0, random_address(), random_word(), 1'b1, recent_address());
    repeat (4) cycle(1'b1, rd_addr, random_word(), 1'b0, random_address());
    idle();
    @(negedge clk);
    check_output();

    if (collisions == 0) begin
      errors++;
      $error("tb_common %s: no read of the word being written", NAME);
    end
    $display("tb_common %s: %0d reads checked, %0d during a write to the same word, %0d errors",
             NAME, checks, collisions, errors);
    done = 1'b1;
  end

endmodule
