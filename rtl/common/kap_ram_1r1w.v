// Two-port RAM (one read, one write), one cycle of read latency, no reset. A
// read of the word being written in the same cycle returns the old word.
// With KAP_ASAP7_MACROS defined, arrays over KAP_RAM_FLOP_BITS are tiled from
// the platform's register-file macros (see kap_ram_macros.vh for the mapping).
module kap_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Each wrapper uses only part of the shared macro table
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_ram_macros.vh"
  /* verilator lint_on UNUSEDPARAM */

`ifdef KAP_ASAP7_MACROS
  localparam USE_MACRO = (WIDTH * DEPTH > KAP_RAM_FLOP_BITS);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef KAP_ASAP7_MACROS
      localparam integer MACRO = kap_rf_macro_pick(WIDTH, DEPTH);
      localparam integer MACRO_W = kap_rf_macro_width(MACRO);
      localparam integer MACRO_D = kap_rf_macro_depth(MACRO);
      localparam integer MACRO_AW = kap_clog2(MACRO_D);
      localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam integer ROW_W = (ROWS > 1) ? kap_clog2(ROWS) : 1;
      localparam integer PAD_W = COLS * MACRO_W;

      wire [MACRO_AW-1:0] macro_wr_addr;
      wire [MACRO_AW-1:0] macro_rd_addr;
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row_now;
      wire [PAD_W-1:0] wr_data_pad;
      wire [ROWS*PAD_W-1:0] rd_data_rows;
      reg [ROW_W-1:0] rd_row;

      // Address split
      if (ADDR_W > MACRO_AW) begin : g_split
        assign macro_wr_addr = wr_addr[MACRO_AW-1:0];
        assign macro_rd_addr = rd_addr[MACRO_AW-1:0];
      end else if (ADDR_W == MACRO_AW) begin : g_full
        assign macro_wr_addr = wr_addr;
        assign macro_rd_addr = rd_addr;
      end else begin : g_narrow
        assign macro_wr_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
      end

      if (ROWS > 1) begin : g_rows
        assign wr_row = wr_addr[ADDR_W-1:MACRO_AW];
        assign rd_row_now = rd_addr[ADDR_W-1:MACRO_AW];
      end else begin : g_one_row
        assign wr_row = 1'b0;
        assign rd_row_now = 1'b0;
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_no_pad
        assign wr_data_pad = wr_data;
      end

      // Row of the last read
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row <= rd_row_now;
        end
      end

      // Tiles
      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          kap_ram_1r1w_macro #(
              .MACRO (MACRO),
              .WIDTH (MACRO_W),
              .ADDR_W(MACRO_AW)
          ) u_macro (
              .clk    (clk),
              .wr_en  (wr_en && (wr_row == row_index)),
              .wr_addr(macro_wr_addr),
              .wr_data(wr_data_pad[col_index*MACRO_W+:MACRO_W]),
              .rd_en  (rd_en && (rd_row_now == row_index)),
              .rd_addr(macro_rd_addr),
              .rd_data(rd_data_rows[row_index*PAD_W+col_index*MACRO_W+:MACRO_W])
          );
        end
      end

      assign rd_data = rd_data_rows[rd_row*PAD_W+:WIDTH];
`endif
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_word;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_word <= mem[rd_addr];
        end
      end

      assign rd_data = rd_word;
    end
  endgenerate

endmodule
