// Synchronous show-ahead FIFO in flops. A push while full and a pop while
// empty are ignored, and the checker flags both. DEPTH need not be a power
// of two.
module kap_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 8,
    parameter ADDR_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    output wire             full,
    input  wire             pop,
    output wire [WIDTH-1:0] pop_data,
    output wire             empty,
    output wire [ ADDR_W:0] level
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
  localparam [ADDR_W:0] LEVEL_FULL = DEPTH[ADDR_W:0];

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] rd_ptr;
  reg [ADDR_W:0] count;

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  // Storage
  always @(posedge clk) begin
    if (do_push) begin
      mem[wr_ptr] <= push_data;
    end
  end

  // Pointers and level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      count  <= {(ADDR_W + 1) {1'b0}};
    end else if (clear) begin
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      count  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr <= (wr_ptr == LAST) ? {ADDR_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (do_pop) begin
        rd_ptr <= (rd_ptr == LAST) ? {ADDR_W{1'b0}} : rd_ptr + 1'b1;
      end
      if (do_push && !do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop && !do_push) begin
        count <= count - 1'b1;
      end
    end
  end

  assign full = (count == LEVEL_FULL);
  assign empty = (count == {(ADDR_W + 1) {1'b0}});
  assign level = count;
  assign pop_data = mem[rd_ptr];

endmodule
