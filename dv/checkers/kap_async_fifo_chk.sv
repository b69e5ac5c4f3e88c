// Assertions for kap_async_fifo
module kap_async_fifo_chk #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 8,
    parameter ADDR_W = 3
) (
    input logic             wr_clk,
    input logic             wr_en,
    input logic [WIDTH-1:0] wr_data,
    input logic             wr_full,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_en,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_empty,
    // internal state
    input logic             wr_side_rst_n,
    input logic             wr_up,
    input logic [ ADDR_W:0] wr_bin,
    input logic [ ADDR_W:0] wr_gray,
    input logic [ ADDR_W:0] rd_gray_sync,
    input logic [ ADDR_W:0] rd_bin,
    input logic [ ADDR_W:0] rd_gray,
    input logic [ ADDR_W:0] wr_gray_sync,
    input logic             wr_up_sync
);

  function automatic logic [ADDR_W:0] gray_to_bin(input logic [ADDR_W:0] gray);
    logic [ADDR_W:0] bin;
    bin[ADDR_W] = gray[ADDR_W];
    for (int index = ADDR_W - 1; index >= 0; index--) bin[index] = bin[index+1] ^ gray[index];
    return bin;
  endfunction

  // Checks wait for the reset on each side
  logic wr_reset_seen;
  logic wr_check_n;

  kap_reset_seen u_wr_reset_seen (
      .clk(wr_clk),
      .rst_n(wr_side_rst_n),
      .reset_seen(wr_reset_seen),
      .check_n(wr_check_n)
  );

  logic rd_reset_seen;
  logic rd_check_n;

  kap_reset_seen u_rd_reset_seen (
      .clk(rd_clk),
      .rst_n(rd_rst_n),
      .reset_seen(rd_reset_seen),
      .check_n(rd_check_n)
  );

  // Handshake
  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_check_n) !(wr_en && wr_full))
  else $error("kap_async_fifo: write while full");

  a_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_check_n) !(rd_en && rd_empty))
  else $error("kap_async_fifo: read while empty");

  a_full_in_reset :
  assert property (@(posedge wr_clk) wr_reset_seen && !wr_side_rst_n |-> wr_full)
  else $error("kap_async_fifo: write side open during reset");

  a_empty_in_reset :
  assert property (@(posedge rd_clk) rd_reset_seen && !rd_rst_n |-> rd_empty)
  else $error("kap_async_fifo: read side open during reset");

  // Only Gray codes cross: one bit per clock at most
  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_check_n) $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1)
  else $error("kap_async_fifo: write pointer moved more than one Gray step");

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_check_n) $past(
      wr_up_sync
  ) |-> $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1)
  else $error("kap_async_fifo: read pointer moved more than one Gray step");

  a_wr_gray_code :
  assert property (@(posedge wr_clk) disable iff (!wr_check_n) wr_gray == (wr_bin ^ (wr_bin >> 1)))
  else $error("kap_async_fifo: write Gray pointer disagrees with binary");

  // Level bounds on each side's view
  a_wr_level :
  assert property (@(posedge wr_clk) disable iff (!wr_check_n) wr_up |-> ((wr_bin - gray_to_bin(
      rd_gray_sync
  )) & {(ADDR_W + 1) {1'b1}}) <= DEPTH)
  else $error("kap_async_fifo: write-side level above depth");

  a_rd_level :
  assert property (@(posedge rd_clk) disable iff (!rd_check_n) wr_up_sync |-> ((gray_to_bin(
      wr_gray_sync
  ) - rd_bin) & {(ADDR_W + 1) {1'b1}}) <= DEPTH)
  else $error("kap_async_fifo: read-side level above depth");

  // Data order. Words written before a write-side reset may still be read
  // until the read side flushes, so they move to a second queue.
  logic [WIDTH-1:0] shadow[$];
  logic [WIDTH-1:0] shadow_old[$];

  always @(negedge wr_side_rst_n) begin
    if (rd_rst_n) shadow_old = {shadow_old, shadow};
    shadow.delete();
  end

  always @(posedge wr_clk) begin
    if (wr_check_n && wr_en && !wr_full) shadow.push_back(wr_data);
  end

  always @(posedge rd_clk) begin
    if (!rd_check_n) begin
      shadow_old.delete();
      shadow.delete();
    end else if (!wr_up_sync) begin
      shadow_old.delete();
    end else if (rd_en && !rd_empty) begin
      if (shadow_old.size() > 0) begin
        a_order_old :
        assert (rd_data == shadow_old[0])
        else $error("kap_async_fifo: read %h out of order", rd_data);
        void'(shadow_old.pop_front());
      end else begin
        a_order :
        assert (shadow.size() > 0 && rd_data == shadow[0])
        else $error("kap_async_fifo: read %h out of order", rd_data);
        if (shadow.size() > 0) void'(shadow.pop_front());
      end
    end
  end

endmodule
