// Unit testbench for the shared wrappers (times in ps)

module tb_common;

  localparam HALF_PS = 1250;
  localparam WATCHDOG_CYCLES = 100000;
  localparam RAMS_1R1W = 6;
  localparam RAMS_SP = 6;
  localparam FIFOS = 7;
  localparam RAMS_ROWS = 5;
  localparam BLOCKS = RAMS_1R1W + RAMS_SP + FIFOS + 1 + RAMS_ROWS;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic [BLOCKS-1:0] done;
  int errors[BLOCKS];
  int checks[BLOCKS];

  initial forever #(HALF_PS) clk = ~clk;

  // ---------------------------------------------------------------------
  // Two-port RAMs, listed as depth x width

  tb_common_ram_1r1w #(
      .NAME  ("1r1w 16x32"),
      .WIDTH (32),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_rf_16x32 (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_common_ram_1r1w #(
      .NAME  ("1r1w 64x640"),
      .WIDTH (640),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_rf_64x640 (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_common_ram_1r1w #(
      .NAME  ("1r1w 512x65"),
      .WIDTH (65),
      .DEPTH (512),
      .ADDR_W(9)
  ) u_rf_512x65 (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_common_ram_1r1w #(
      .NAME  ("1r1w 32x192"),
      .WIDTH (192),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_rf_32x192 (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  tb_common_ram_1r1w #(
      .NAME  ("1r1w 2048x32"),
      .WIDTH (32),
      .DEPTH (2048),
      .ADDR_W(11)
  ) u_rf_2048x32 (
      .clk   (clk),
      .start (start),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  tb_common_ram_1r1w #(
      .NAME  ("1r1w 16x300"),
      .WIDTH (300),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_rf_16x300 (
      .clk   (clk),
      .start (start),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  // ---------------------------------------------------------------------
  // One-port RAMs

  tb_common_ram_sp #(
      .NAME  ("sp 32x24"),
      .WIDTH (24),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_sp_32x24 (
      .clk   (clk),
      .start (start),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

  tb_common_ram_sp #(
      .NAME  ("sp 64x512"),
      .WIDTH (512),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_sp_64x512 (
      .clk   (clk),
      .start (start),
      .done  (done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );

  tb_common_ram_sp #(
      .NAME  ("sp 512x65"),
      .WIDTH (65),
      .DEPTH (512),
      .ADDR_W(9)
  ) u_sp_512x65 (
      .clk   (clk),
      .start (start),
      .done  (done[8]),
      .errors(errors[8]),
      .checks(checks[8])
  );

  tb_common_ram_sp #(
      .NAME  ("sp 600x40"),
      .WIDTH (40),
      .DEPTH (600),
      .ADDR_W(10)
  ) u_sp_600x40 (
      .clk   (clk),
      .start (start),
      .done  (done[9]),
      .errors(errors[9]),
      .checks(checks[9])
  );

  tb_common_ram_sp #(
      .NAME  ("sp 20480x16"),
      .WIDTH (16),
      .DEPTH (20480),
      .ADDR_W(15)
  ) u_sp_20480x16 (
      .clk   (clk),
      .start (start),
      .done  (done[10]),
      .errors(errors[10]),
      .checks(checks[10])
  );

  tb_common_ram_sp #(
      .NAME  ("sp 32x256"),
      .WIDTH (256),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_sp_32x256 (
      .clk   (clk),
      .start (start),
      .done  (done[11]),
      .errors(errors[11]),
      .checks(checks[11])
  );

  // ---------------------------------------------------------------------
  // FIFOs

  tb_common_fifo #(
      .NAME  ("fifo 1x8"),
      .WIDTH (8),
      .DEPTH (1),
      .ADDR_W(1)
  ) u_fifo_1 (
      .clk   (clk),
      .start (start),
      .done  (done[12]),
      .errors(errors[12]),
      .checks(checks[12])
  );

  tb_common_fifo #(
      .NAME  ("fifo 2x33"),
      .WIDTH (33),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_fifo_2 (
      .clk   (clk),
      .start (start),
      .done  (done[13]),
      .errors(errors[13]),
      .checks(checks[13])
  );

  tb_common_fifo #(
      .NAME  ("fifo 3x16"),
      .WIDTH (16),
      .DEPTH (3),
      .ADDR_W(2)
  ) u_fifo_3 (
      .clk   (clk),
      .start (start),
      .done  (done[14]),
      .errors(errors[14]),
      .checks(checks[14])
  );

  tb_common_fifo #(
      .NAME  ("fifo 4x32"),
      .WIDTH (32),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_fifo_4 (
      .clk   (clk),
      .start (start),
      .done  (done[15]),
      .errors(errors[15]),
      .checks(checks[15])
  );

  tb_common_fifo #(
      .NAME  ("fifo 5x70"),
      .WIDTH (70),
      .DEPTH (5),
      .ADDR_W(3)
  ) u_fifo_5 (
      .clk   (clk),
      .start (start),
      .done  (done[16]),
      .errors(errors[16]),
      .checks(checks[16])
  );

  tb_common_fifo #(
      .NAME  ("fifo 8x32"),
      .WIDTH (32),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_fifo_8 (
      .clk   (clk),
      .start (start),
      .done  (done[17]),
      .errors(errors[17]),
      .checks(checks[17])
  );

  tb_common_fifo #(
      .NAME  ("fifo 16x12"),
      .WIDTH (12),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_fifo_16 (
      .clk   (clk),
      .start (start),
      .done  (done[18]),
      .errors(errors[18]),
      .checks(checks[18])
  );

  // ---------------------------------------------------------------------
  // Synchronizers

  tb_common_sync u_sync (
      .clk   (clk),
      .start (start),
      .done  (done[19]),
      .errors(errors[19]),
      .checks(checks[19])
  );

  // ---------------------------------------------------------------------
  // Row-buffered one-port RAMs, listed as rows x words x width

  tb_common_ram_rows #(
      .NAME  ("rows 256x8x32"),
      .WIDTH (32),
      .WORDS (8),
      .ROWS  (256),
      .ROW_W (8),
      .WORD_W(3)
  ) u_rows_256x8x32 (
      .clk   (clk),
      .start (start),
      .done  (done[20]),
      .errors(errors[20]),
      .checks(checks[20])
  );

  tb_common_ram_rows #(
      .NAME  ("rows 171x6x42"),
      .WIDTH (42),
      .WORDS (6),
      .ROWS  (171),
      .ROW_W (8),
      .WORD_W(3)
  ) u_rows_171x6x42 (
      .clk   (clk),
      .start (start),
      .done  (done[21]),
      .errors(errors[21]),
      .checks(checks[21])
  );

  tb_common_ram_rows #(
      .NAME  ("rows 86x6x42"),
      .WIDTH (42),
      .WORDS (6),
      .ROWS  (86),
      .ROW_W (7),
      .WORD_W(3)
  ) u_rows_86x6x42 (
      .clk   (clk),
      .start (start),
      .done  (done[22]),
      .errors(errors[22]),
      .checks(checks[22])
  );

  tb_common_ram_rows #(
      .NAME  ("rows 43x6x42"),
      .WIDTH (42),
      .WORDS (6),
      .ROWS  (43),
      .ROW_W (6),
      .WORD_W(3)
  ) u_rows_43x6x42 (
      .clk   (clk),
      .start (start),
      .done  (done[23]),
      .errors(errors[23]),
      .checks(checks[23])
  );

  tb_common_ram_rows #(
      .NAME  ("rows 22x6x42"),
      .WIDTH (42),
      .WORDS (6),
      .ROWS  (22),
      .ROW_W (5),
      .WORD_W(3)
  ) u_rows_22x6x42 (
      .clk   (clk),
      .start (start),
      .done  (done[24]),
      .errors(errors[24]),
      .checks(checks[24])
  );

  // ---------------------------------------------------------------------
  // Macro tiling

  int tile_errors = 0;

`ifdef KAP_ASAP7_MACROS
  // Look into the last tile of two arrays, so that the macro build fails if
  // an array falls back to flops or is tiled other than its documented way
  // (20,480 x 16 as 40 rows of two fakeram_512x8, 64 x 640 as ten
  // fakeregfile_64x64 side by side)
  task automatic check_tiles();
    if (!u_sp_20480x16.written[20479] || !u_rf_64x640.written[63]) begin
      tile_errors++;
      $error("tb_common: last words of the tiled arrays were never written");
    end else begin
      if (u_sp_20480x16.u_dut.g_macro.g_row[39].g_col[1].u_macro.g_ram_512x8.u_ram.mem[511] !==
          u_sp_20480x16.model[20479][15:8]) begin
        tile_errors++;
        $error("tb_common: sp 20480x16 last tile holds the wrong word");
      end
      if (u_rf_64x640.u_dut.g_macro.g_row[0].g_col[9].u_macro.g_regfile_64x64.u_regfile.mem[63] !==
          u_rf_64x640.model[63][639:576]) begin
        tile_errors++;
        $error("tb_common: 1r1w 64x640 last tile holds the wrong word");
      end
    end
  endtask
`else
  task automatic check_tiles();
  endtask
`endif

  // ---------------------------------------------------------------------
  // Main

  initial begin
    int total_errors;
    int total_checks;
    bit idle_block;
    repeat (4) @(negedge clk);
    start = 1'b1;
    wait (&done);
    check_tiles();

    total_errors = tile_errors;
    total_checks = 0;
    idle_block   = 1'b0;
    for (int block = 0; block < BLOCKS; block++) begin
      total_errors += errors[block];
      total_checks += checks[block];
      if (checks[block] < 100) idle_block = 1'b1;
    end

`ifdef KAP_ASAP7_MACROS
    $display("tb_common: macro build");
`else
    $display("tb_common: behavioural build");
`endif
    if (total_errors == 0 && !idle_block) begin
      $display("tb_common: PASS, %0d checks", total_checks);
    end else begin
      $error("tb_common: FAIL, %0d errors, %0d checks%s", total_errors, total_checks,
             idle_block ? ", a block made under 100 checks" : "");
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("tb_common: FAIL, watchdog time-out after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
