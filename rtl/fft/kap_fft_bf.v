// Radix-2 butterfly with a single-path delay feedback line of DELAY words. In
// the first half of each block of 2*DELAY samples the input enters the line
// and the line's oldest word, a difference from the block before, goes out.
// In the second half the stage emits the sum of input and line and stores
// their difference. A gap only runs through the line, and so does a 256-point
// frame in the longer stages, because its positions never reach their half
// bit. Every sample takes DELAY + 1 cycles either way. A short line in RAM
// takes its write address from the caller, and a long one keeps several words
// per row of a single-port RAM with row counters of its own.
module kap_fft_bf #(
    parameter DELAY = 1024
) (
    clk_core,
    rst_core_n,
    bf_line_addr,
    bf_in_valid,
    bf_in_pos,
    bf_in_re,
    bf_in_im,
    bf_out_re,
    bf_out_im
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_fft.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  // Only a line in rows has counters to reset
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rst_core_n;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only a line in RAM has an address, and only as many bits as its depth
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FFT_LINE_W-1:0] bf_line_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire bf_in_valid;
  input wire [FFT_IDX_W-1:0] bf_in_pos;
  input signed [FFT_W-1:0] bf_in_re;
  input signed [FFT_W-1:0] bf_in_im;
  output reg signed [FFT_RAW_W-1:0] bf_out_re;
  output reg signed [FFT_RAW_W-1:0] bf_out_im;

  localparam HALF_BIT = $clog2(DELAY);
  localparam LINE_W = 2 * FFT_RAW_W;

  wire second_half;
  wire signed [FFT_RAW_W-1:0] in_re;
  wire signed [FFT_RAW_W-1:0] in_im;
  wire [LINE_W-1:0] line_out;
  wire signed [FFT_RAW_W-1:0] held_re;
  wire signed [FFT_RAW_W-1:0] held_im;
  wire signed [FFT_RAW_W-1:0] sum_re;
  wire signed [FFT_RAW_W-1:0] sum_im;
  wire signed [FFT_RAW_W-1:0] diff_re;
  wire signed [FFT_RAW_W-1:0] diff_im;
  wire [LINE_W-1:0] line_in;

  assign second_half = bf_in_valid && bf_in_pos[HALF_BIT];

  // Butterfly
  assign in_re = {bf_in_re[FFT_W-1], bf_in_re};
  assign in_im = {bf_in_im[FFT_W-1], bf_in_im};
  assign held_re = line_out[LINE_W-1:FFT_RAW_W];
  assign held_im = line_out[FFT_RAW_W-1:0];
  assign sum_re = held_re + in_re;
  assign sum_im = held_im + in_im;
  assign diff_re = held_re - in_re;
  assign diff_im = held_im - in_im;
  assign line_in = second_half ? {diff_re, diff_im} : {in_re, in_im};

  always @(posedge clk_core) begin
    if (second_half) begin
      bf_out_re <= sum_re;
      bf_out_im <= sum_im;
    end else begin
      bf_out_re <= held_re;
      bf_out_im <= held_im;
    end
  end

  // Delay line
  generate
    if (DELAY >= FFT_ROWS_DELAY_MIN) begin : g_rows
      localparam WORDS = FFT_ROW_WORDS;
      localparam ROWS = (DELAY + WORDS - 1) / WORDS;
      localparam ROW_W = $clog2(ROWS);
      localparam WORD_W = $clog2(WORDS);

      // The line holds ROWS * WORDS slots, and the read runs DELAY - 2 slots
      // behind the write: the RAM read and the read register make up the
      // rest. Row fetches then fall where the write slot is DELAY - 2 modulo
      // WORDS, never on a row write as long as DELAY - 1 is not a multiple
      // of WORDS.
      localparam SLOTS = ROWS * WORDS;
      localparam READ_START = SLOTS - DELAY + 2;
      localparam [31:0] ROW_LAST_WIDE = ROWS - 1;
      localparam [31:0] WORD_LAST_WIDE = WORDS - 1;
      localparam [31:0] READ_ROW_WIDE = READ_START / WORDS;
      localparam [31:0] READ_WORD_WIDE = READ_START % WORDS;
      localparam [ROW_W-1:0] ROW_LAST = ROW_LAST_WIDE[ROW_W-1:0];
      localparam [WORD_W-1:0] WORD_LAST = WORD_LAST_WIDE[WORD_W-1:0];
      localparam [ROW_W-1:0] READ_ROW_START = READ_ROW_WIDE[ROW_W-1:0];
      localparam [WORD_W-1:0] READ_WORD_START = READ_WORD_WIDE[WORD_W-1:0];

      reg [ROW_W-1:0] wr_row;
      reg [WORD_W-1:0] wr_word;
      reg [ROW_W-1:0] rd_row;
      reg [WORD_W-1:0] rd_word;
      reg reading;
      wire [LINE_W-1:0] ram_rd_data;
      reg [LINE_W-1:0] ram_rd_q;

      // Slot counters
      always @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          wr_row  <= {ROW_W{1'b0}};
          wr_word <= {WORD_W{1'b0}};
          rd_row  <= READ_ROW_START;
          rd_word <= READ_WORD_START;
          reading <= 1'b0;
        end else begin
          if (rd_word == {WORD_W{1'b0}}) begin
            reading <= 1'b1;
          end
          if (wr_word == WORD_LAST) begin
            wr_word <= {WORD_W{1'b0}};
            wr_row  <= (wr_row == ROW_LAST) ? {ROW_W{1'b0}} : wr_row + 1'b1;
          end else begin
            wr_word <= wr_word + 1'b1;
          end
          if (rd_word == WORD_LAST) begin
            rd_word <= {WORD_W{1'b0}};
            rd_row  <= (rd_row == ROW_LAST) ? {ROW_W{1'b0}} : rd_row + 1'b1;
          end else begin
            rd_word <= rd_word + 1'b1;
          end
        end
      end

      // Reads start at the first row boundary after reset. The words before
      // it are not valid line data anyway, and a read of them would come from
      // the copy of a row never fetched.
      always @(posedge clk_core) begin
        ram_rd_q <= ram_rd_data;
      end

      kap_ram_rows #(
          .WIDTH (LINE_W),
          .WORDS (WORDS),
          .ROWS  (ROWS),
          .ROW_W (ROW_W),
          .WORD_W(WORD_W)
      ) u_line (
          .clk     (clk_core),
          .wr_en   (1'b1),
          .wr_row  (wr_row),
          .wr_word (wr_word),
          .wr_data (line_in),
          .rd_en   (reading || (rd_word == {WORD_W{1'b0}})),
          .rd_fetch(1'b0),
          .rd_row  (rd_row),
          .rd_word (rd_word),
          .rd_data (ram_rd_data)
      );

      assign line_out = ram_rd_q;
    end else if (DELAY >= FFT_RAM_DELAY_MIN) begin : g_ram
      localparam ADDR_W = HALF_BIT;

      // The write register, the RAM read and the read register add three
      // cycles to the loop, so reads run three words ahead of the write.
      localparam [ADDR_W-1:0] READ_AHEAD = 3;

      wire [ADDR_W-1:0] wr_addr;
      wire [ADDR_W-1:0] rd_addr;
      reg  [LINE_W-1:0] line_in_q;
      wire [LINE_W-1:0] ram_rd_data;
      reg  [LINE_W-1:0] ram_rd_q;

      assign wr_addr = bf_line_addr[ADDR_W-1:0];
      assign rd_addr = wr_addr + READ_AHEAD;

      always @(posedge clk_core) begin
        line_in_q <= line_in;
        ram_rd_q  <= ram_rd_data;
      end

      kap_ram_1r1w #(
          .WIDTH (LINE_W),
          .DEPTH (DELAY),
          .ADDR_W(ADDR_W)
      ) u_line (
          .clk    (clk_core),
          .wr_en  (1'b1),
          .wr_addr(wr_addr),
          .wr_data(line_in_q),
          .rd_en  (1'b1),
          .rd_addr(rd_addr),
          .rd_data(ram_rd_data)
      );

      assign line_out = ram_rd_q;
    end else if (DELAY > 1) begin : g_flops
      reg [DELAY*LINE_W-1:0] line_q;

      always @(posedge clk_core) begin
        line_q <= {line_q[(DELAY-1)*LINE_W-1:0], line_in};
      end

      assign line_out = line_q[DELAY*LINE_W-1-:LINE_W];
    end else begin : g_flop
      reg [LINE_W-1:0] line_q;

      always @(posedge clk_core) begin
        line_q <= line_in;
      end

      assign line_out = line_q;
    end
  endgenerate

endmodule
