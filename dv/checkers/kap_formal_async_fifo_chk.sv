// Proved properties of kap_async_fifo, as concurrent assertions for simulation
module kap_formal_async_fifo_chk #(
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
    input logic [ ADDR_W:0] wr_gray,
    input logic [ ADDR_W:0] rd_gray_sync,
    input logic [ ADDR_W:0] rd_gray,
    input logic [ ADDR_W:0] wr_gray_sync,
    input logic             wr_up_sync
);

  // Checks wait for the reset on each side
  logic wr_check_n;

  kap_reset_seen u_wr_reset_seen (
      .clk(wr_clk),
      .rst_n(wr_side_rst_n),
      .reset_seen(),
      .check_n(wr_check_n)
  );

  logic rd_check_n;

  kap_reset_seen u_rd_reset_seen (
      .clk(rd_clk),
      .rst_n(rd_rst_n),
      .reset_seen(),
      .check_n(rd_check_n)
  );

  // Pushes since the write side came up, and pops since the read side last
  // flushed. No push can come before that flush, so the n-th push leaves at the
  // n-th pop of the same session. A new entry is tracked once the last one is out.
  int unsigned pushes;
  int unsigned pops;
  logic tracking;
  int unsigned track_index;
  logic [WIDTH-1:0] track_value;

  wire do_push = wr_en && !wr_full;
  wire do_pop = rd_en && !rd_empty;
  wire session = wr_check_n && rd_check_n && wr_up && wr_up_sync;
  wire settled = (rd_gray_sync == rd_gray) && (wr_gray_sync == wr_gray);

  always @(posedge wr_clk or negedge wr_check_n) begin
    if (!wr_check_n) begin
      pushes <= 0;
      tracking <= 1'b0;
      track_index <= 0;
      track_value <= '0;
    end else if (do_push) begin
      pushes <= pushes + 1;
      if ((!tracking || (pops > track_index)) && ($urandom_range(3) == 0)) begin
        tracking <= 1'b1;
        track_index <= pushes;
        track_value <= wr_data;
      end
    end
  end

  always @(posedge rd_clk or negedge rd_check_n) begin
    if (!rd_check_n) begin
      pops <= 0;
    end else if (!wr_up_sync) begin
      pops <= 0;
    end else if (do_pop) begin
      pops <= pops + 1;
    end
  end

  a_level_bound :
  assert property (@(posedge rd_clk) disable iff (!session) pushes - pops <= DEPTH)
  else $error("kap_async_fifo: %0d entries held", $sampled(pushes - pops));

  a_full_when_full :
  assert property (@(posedge wr_clk) disable iff (!session) pushes - pops == DEPTH |-> wr_full)
  else $error("kap_async_fifo: write side open with %0d entries held", DEPTH);

  a_empty_when_empty :
  assert property (@(posedge rd_clk) disable iff (!session) pushes == pops |-> rd_empty)
  else $error("kap_async_fifo: read side not empty with nothing held");

  a_settled_not_full_and_empty :
  assert property (@(posedge rd_clk) disable iff (!session) settled |-> !(wr_full && rd_empty))
  else $error("kap_async_fifo: full and empty at once with both pointers settled");

  a_settled_full :
  assert property (@(posedge rd_clk) disable iff (!session)
      settled |-> wr_full == (pushes - pops == DEPTH))
  else $error("kap_async_fifo: full flag wrong with both pointers settled");

  a_settled_empty :
  assert property (@(posedge rd_clk) disable iff (!session)
      settled |-> rd_empty == (pushes == pops))
  else $error("kap_async_fifo: empty flag wrong with both pointers settled");

  a_tracked_value :
  assert property (@(posedge rd_clk) disable iff (!session)
      tracking && do_pop && (pops == track_index) |-> rd_data == track_value)
  else
    $error(
        "kap_async_fifo: tracked entry %h came out as %h", $sampled(track_value), $sampled(rd_data)
    );

  c_tracked_out :
  cover property (@(posedge rd_clk) disable iff (!session)
      tracking && do_pop && (pops == track_index));

  c_settled_full :
  cover property (@(posedge rd_clk) disable iff (!session) settled && wr_full);

endmodule
