// Assertions for kap_ram_rows
module kap_ram_rows_chk #(
    // The bind passes the wrapper's whole parameter list, data width included
    /* verilator lint_off UNUSEDPARAM */
    parameter WIDTH  = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter WORDS  = 8,
    parameter ROWS   = 256,
    parameter ROW_W  = 8,
    parameter WORD_W = 3
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ ROW_W-1:0] wr_row,
    input logic [WORD_W-1:0] wr_word,
    input logic              rd_en,
    input logic              rd_fetch,
    input logic [ ROW_W-1:0] rd_row,
    input logic [WORD_W-1:0] rd_word
);

  localparam [WORD_W-1:0] WORD_LAST = WORD_W'(WORDS - 1);

  wire row_write = wr_en && wr_word == WORD_LAST;
  wire row_fetch = rd_en && (rd_fetch || rd_word == '0);
  wire copy_read = rd_en && !rd_fetch && rd_word != '0;

  // The wrapper has no reset, so the checker's flags start from their declared
  // value, like those of the reset gate, and must never take a random one. No
  // check runs at the first clock edge, where a caller's counters can still hold
  // their state from before its reset.
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  logic fetched = 1'b0;
  logic written = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [ROW_W-1:0] fetched_row;
  logic [ROW_W-1:0] last_row;
  logic [WORD_W-1:0] last_word;

  // Last fetch and last write
  always @(posedge clk) begin
    armed <= 1'b1;
    if (row_fetch) begin
      fetched <= 1'b1;
      fetched_row <= rd_row;
    end
    if (wr_en) begin
      written <= 1'b1;
      last_row <= wr_row;
      last_word <= wr_word;
    end
  end

  // One RAM port
  a_one_access :
  assert property (@(posedge clk) armed && row_fetch |-> !row_write)
  else
    $error("kap_ram_rows: row %0d fetched while row %0d is written", $sampled(rd_row),
           $sampled(wr_row));

  // Copy reads
  a_fetched_row :
  assert property (@(posedge clk) armed && copy_read |-> fetched && rd_row == fetched_row)
  else
    $error("kap_ram_rows: word %0d of row %0d read from the copy of %s", $sampled(rd_word),
           $sampled(rd_row), $sampled(fetched) ? $sformatf("row %0d", $sampled(fetched_row)) :
           "no row");

  // Row writes
  a_write_in_order :
  assert property (@(posedge clk) armed && wr_en && wr_word != '0 |->
      written && wr_row == last_row && wr_word == last_word + 1'b1)
  else
    $error("kap_ram_rows: word %0d of row %0d written after word %0d of row %0d",
           $sampled(wr_word), $sampled(wr_row), $sampled(last_word), $sampled(last_row));

  // Rows and words in range
  a_in_range :
  assert property (@(posedge clk) armed && (wr_en || rd_en) |->
      (!wr_en || (32'(wr_row) < ROWS && 32'(wr_word) < WORDS)) &&
      (!rd_en || (32'(rd_row) < ROWS && 32'(rd_word) < WORDS)))
  else $error("kap_ram_rows: access past the last row or word");

  // Cover points
  c_row_write :
  cover property (@(posedge clk) row_write);

  c_row_fetch :
  cover property (@(posedge clk) row_fetch);

  c_copy_read :
  cover property (@(posedge clk) copy_read);

endmodule
