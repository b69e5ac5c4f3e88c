// Dual-clock show-ahead FIFO with Gray-coded pointers and flop storage.
// Either reset clears the write side at once. A write-side reset alone only
// flushes the read side, so the read-side outputs change on rd_clk alone.
//
// The write side comes up only after the read side has seen it down and
// cleared its pointer (wr_up, rd_ack). The read side syncs wr_up in two
// stages and the write pointer in three, so it stops trusting the pointer
// before the first garbled value of a write-side reset can reach it. Two
// write-side resets must be more than about four read clocks apart.
module kap_async_fifo #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 8,
    parameter ADDR_W = 3
) (
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_full,
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             rd_empty
);

  localparam PTR_W = ADDR_W + 1;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Write-side state
  wire wr_side_rst_n;
  reg [PTR_W-1:0] wr_bin;
  reg [PTR_W-1:0] wr_gray;
  reg wr_up;
  wire [PTR_W-1:0] rd_gray_sync;
  wire rd_ack_sync;

  wire [PTR_W-1:0] wr_bin_next = wr_bin + 1'b1;
  wire wr_push = wr_en && !wr_full;

  // Read-side state
  reg [PTR_W-1:0] rd_bin;
  reg [PTR_W-1:0] rd_gray;
  reg rd_ack;
  wire [PTR_W-1:0] wr_gray_sync;
  wire wr_up_sync;

  wire [PTR_W-1:0] rd_bin_next = rd_bin + 1'b1;
  wire rd_pop = rd_en && !rd_empty;

  // Write side

  kap_sync_rst u_wr_rst (
      .clk        (wr_clk),
      .rst_async_n(wr_rst_n & rd_rst_n),
      .rst_sync_n (wr_side_rst_n)
  );

  kap_sync_vec #(
      .WIDTH (PTR_W),
      .STAGES(2)
  ) u_rd_gray_sync (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_sync)
  );

  kap_sync_bit #(
      .STAGES(2)
  ) u_rd_ack_sync (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d    (rd_ack),
      .q    (rd_ack_sync)
  );

  always @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_up   <= 1'b0;
      wr_bin  <= {PTR_W{1'b0}};
      wr_gray <= {PTR_W{1'b0}};
    end else begin
      wr_up <= wr_up | rd_ack_sync;
      if (wr_push) begin
        wr_bin  <= wr_bin_next;
        wr_gray <= wr_bin_next ^ (wr_bin_next >> 1);
      end
    end
  end

  always @(posedge wr_clk) begin
    if (wr_push) begin
      mem[wr_bin[ADDR_W-1:0]] <= wr_data;
    end
  end

  assign wr_full = !wr_up || (wr_gray == {~rd_gray_sync[PTR_W-1:PTR_W-2], rd_gray_sync[PTR_W-3:0]});

  // Read side

  kap_sync_vec #(
      .WIDTH (PTR_W),
      .STAGES(3)
  ) u_wr_gray_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray),
      .q    (wr_gray_sync)
  );

  kap_sync_bit #(
      .STAGES(2)
  ) u_wr_up_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_up),
      .q    (wr_up_sync)
  );

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ack  <= 1'b1;
      rd_bin  <= {PTR_W{1'b0}};
      rd_gray <= {PTR_W{1'b0}};
    end else begin
      rd_ack <= !wr_up_sync;
      if (!wr_up_sync) begin
        rd_bin  <= {PTR_W{1'b0}};
        rd_gray <= {PTR_W{1'b0}};
      end else if (rd_pop) begin
        rd_bin  <= rd_bin_next;
        rd_gray <= rd_bin_next ^ (rd_bin_next >> 1);
      end
    end
  end

  assign rd_empty = !wr_up_sync || (rd_gray == wr_gray_sync);
  assign rd_data  = mem[rd_bin[ADDR_W-1:0]];

endmodule
