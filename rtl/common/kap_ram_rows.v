// Single-port RAM that keeps WORDS words in each row, for streams that write
// and read whole rows in order. Writes of the first WORDS - 1 words of a row
// are held in flops, and the last one writes the whole row. A read of word 0,
// or any read with rd_fetch high, reads the row from the RAM; the other words
// of that row then come from a copy of it, so a stream still takes one word
// in and one word out per cycle with one cycle of read latency. The RAM has
// one port: a row fetch and a row write must never fall in the same cycle,
// which the caller arranges by keeping the write's offset from the read off
// a multiple of WORDS.
module kap_ram_rows #(
    parameter WIDTH  = 32,
    parameter WORDS  = 8,
    parameter ROWS   = 256,
    parameter ROW_W  = 8,
    parameter WORD_W = 3
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ ROW_W-1:0] wr_row,
    input  wire [WORD_W-1:0] wr_word,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire              rd_fetch,
    input  wire [ ROW_W-1:0] rd_row,
    input  wire [WORD_W-1:0] rd_word,
    output wire [ WIDTH-1:0] rd_data
);

  localparam LINE_W = WORDS * WIDTH;
  localparam [31:0] WORD_LAST_WIDE = WORDS - 1;
  localparam [WORD_W-1:0] WORD_LAST = WORD_LAST_WIDE[WORD_W-1:0];

  wire row_write;
  wire row_fetch;
  wire [LINE_W-1:0] line_in;
  wire [LINE_W-1:0] line_out;
  wire [LINE_W-1:0] line_now;
  reg [(WORDS-1)*WIDTH-1:0] wr_hold;
  reg [LINE_W-1:0] rd_copy;
  reg fetched;
  reg [WORD_W-1:0] rd_word_q;

  // Row writes
  assign row_write = wr_en && (wr_word == WORD_LAST);
  assign line_in = {wr_data, wr_hold};

  always @(posedge clk) begin
    if (wr_en && !row_write) begin
      wr_hold[wr_word*WIDTH+:WIDTH] <= wr_data;
    end
  end

  // Row reads
  assign row_fetch = rd_en && (rd_fetch || (rd_word == {WORD_W{1'b0}}));

  always @(posedge clk) begin
    fetched <= row_fetch;
    if (rd_en) begin
      rd_word_q <= rd_word;
    end
    if (fetched) begin
      rd_copy <= line_out;
    end
  end

  assign line_now = fetched ? line_out : rd_copy;
  assign rd_data  = line_now[rd_word_q*WIDTH+:WIDTH];

  kap_ram_sp #(
      .WIDTH (LINE_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk    (clk),
      .en     (row_write || row_fetch),
      .wr_en  (row_write),
      .addr   (row_write ? wr_row : rd_row),
      .wr_data(line_in),
      .rd_data(line_out)
  );

endmodule
