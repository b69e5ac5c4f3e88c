// Unit testbench for the sample FIFO (kap_async_fifo) across clock ratios
// and resets of either side (times in ps)

module tb_sp_fifo;

  localparam WIDTH = 80;
  localparam DEPTH = 8;
  localparam ADDR_W = 3;
  localparam SEQ_W = 32;

  // ---------------------------------------------------------------------
  // Clocks and resets

  int unsigned wr_half_ps = 31250;
  int unsigned rd_half_ps = 1250;
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n;
  logic rd_rst_n;

  initial forever #(wr_half_ps) wr_clk = ~wr_clk;

  initial begin
    #(211);
    forever #(rd_half_ps) rd_clk = ~rd_clk;
  end

  // ---------------------------------------------------------------------
  // DUT

  logic wr_en = 1'b0;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  wire wr_full;
  wire rd_empty;
  wire [WIDTH-1:0] rd_data;

  kap_async_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_data),
      .wr_full (wr_full),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_en   (rd_en),
      .rd_data (rd_data),
      .rd_empty(rd_empty)
  );

  // ---------------------------------------------------------------------
  // Writer and reader. Each word carries a sequence number and a random
  // payload that the scoreboard keeps.

  int unsigned write_percent = 60;
  int unsigned read_percent = 60;
  bit traffic_on = 1'b0;
  logic [SEQ_W-1:0] next_seq = 1;
  logic [WIDTH-SEQ_W-1:0] payload[logic [SEQ_W-1:0]];
  logic [SEQ_W-1:0] last_written = 0;
  logic [SEQ_W-1:0] last_read = 0;
  logic [SEQ_W-1:0] discardable = 0;
  int errors = 0;
  int words_read = 0;
  int words_lost = 0;

  task automatic fail(input string message);
    errors++;
    $error("tb_sp_fifo: %s (time %0t)", message, $time);
  endtask

  // A word counts as written on the edge where wr_en meets !wr_full
  always @(posedge wr_clk) begin
    if (wr_rst_n && wr_en && !wr_full) begin
      payload[wr_data[SEQ_W-1:0]] = wr_data[WIDTH-1:SEQ_W];
      last_written = wr_data[SEQ_W-1:0];
      next_seq = next_seq + 1;
    end
    #1;
    if (traffic_on && !wr_full && ($urandom_range(99) < write_percent)) begin
      wr_en   <= 1'b1;
      wr_data <= {16'($urandom), $urandom, next_seq};
    end else begin
      wr_en <= 1'b0;
    end
  end

  always @(posedge rd_clk) begin
    logic [SEQ_W-1:0] seq;
    if (rd_rst_n && rd_en && !rd_empty) begin
      seq = rd_data[SEQ_W-1:0];
      words_read++;
      if (!payload.exists(seq)) begin
        fail($sformatf("read %h, which was never written", rd_data));
      end else if (payload[seq] !== rd_data[WIDTH-1:SEQ_W]) begin
        fail($sformatf("word %0d read as %h", seq, rd_data));
      end
      if (seq <= last_read) begin
        fail($sformatf("word %0d read after word %0d", seq, last_read));
      end else if (seq != last_read + 1) begin
        // Words may be lost only if a reset came after they were written
        if (seq - 1 > discardable) begin
          fail($sformatf("words %0d to %0d lost without a reset", last_read + 1, seq - 1));
        end
        words_lost += int'(seq - last_read - 1);
      end
      last_read = seq;
    end
    #1;
    rd_en <= traffic_on && !rd_empty && ($urandom_range(99) < read_percent);
  end

  // ---------------------------------------------------------------------
  // Sequences

  task automatic write_reset(input int cycles);
    #($urandom_range(wr_half_ps * 2));
    wr_rst_n = 1'b0;
    discardable = last_written;
    repeat (cycles) @(posedge wr_clk);
    #1;
    wr_rst_n = 1'b1;
  endtask

  task automatic read_reset(input int cycles);
    #($urandom_range(rd_half_ps * 2));
    rd_rst_n = 1'b0;
    discardable = last_written;
    repeat (cycles) @(posedge rd_clk);
    #1;
    rd_rst_n = 1'b1;
  endtask

  task automatic settle();
    repeat (20) @(posedge wr_clk);
    repeat (20) @(posedge rd_clk);
  endtask

  task automatic drain_and_check(input string phase);
    traffic_on = 1'b0;
    settle();
    read_percent = 100;
    traffic_on = 1'b1;
    write_percent = 0;
    settle();
    traffic_on = 1'b0;
    if (last_read != last_written) begin
      fail($sformatf("%s: last word written %0d, last read %0d", phase, last_written, last_read));
    end
    if (!rd_empty) fail($sformatf("%s: not empty after draining", phase));
    $display("tb_sp_fifo: %s done, %0d words read, %0d lost to resets, %0d errors", phase,
             words_read, words_lost, errors);
    write_percent = 60;
    read_percent  = 60;
  endtask

  task automatic run_suite(input string name);
    traffic_on = 1'b1;
    repeat (400) @(posedge wr_clk);
    write_percent = 100;
    read_percent  = 10;
    repeat (200) @(posedge wr_clk);
    drain_and_check({name, " traffic"});

    for (int round = 0; round < 6; round++) begin
      traffic_on = 1'b1;
      write_percent = (round % 2 == 1) ? 100 : 60;
      repeat (50 + $urandom_range(50)) @(posedge wr_clk);
      write_reset(1 + $urandom_range(3));
      repeat (60) @(posedge wr_clk);
      repeat (60) @(posedge rd_clk);
    end
    drain_and_check({name, " write reset"});

    for (int round = 0; round < 6; round++) begin
      traffic_on = 1'b1;
      write_percent = (round % 2 == 1) ? 100 : 60;
      repeat (50 + $urandom_range(50)) @(posedge wr_clk);
      read_reset(1 + $urandom_range(3));
      repeat (60) @(posedge wr_clk);
      repeat (60) @(posedge rd_clk);
    end
    drain_and_check({name, " read reset"});
  endtask

  // ---------------------------------------------------------------------
  // Main

  initial begin
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #(100);
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    #(100000);
    @(posedge wr_clk);
    #1;
    wr_rst_n = 1'b1;
    @(posedge rd_clk);
    #1;
    rd_rst_n = 1'b1;

    // Sample port ratio, slow writer
    run_suite("16/400");

    // Writer four times faster than the reader
    wr_half_ps = 1250;
    rd_half_ps = 5000;
    run_suite("400/100");

    // Nearly equal clocks
    wr_half_ps = 2000;
    rd_half_ps = 1931;
    run_suite("250/259");

    if (errors == 0 && words_read > 1000) begin
      $display("tb_sp_fifo: PASS, %0d words read", words_read);
    end else begin
      $error("tb_sp_fifo: FAIL, %0d errors, %0d words read", errors, words_read);
    end
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $error("tb_sp_fifo: FAIL, watchdog time-out");
    $finish;
  end

endmodule
