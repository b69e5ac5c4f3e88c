// Proved properties of kap_fifo, as concurrent assertions for simulation
module kap_formal_fifo_chk #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 8,
    parameter ADDR_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             full,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             empty,
    input logic [ ADDR_W:0] level
);

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(),
      .check_n(check_n)
  );

  wire do_push = push && !full && !clear;
  wire do_pop = pop && !empty && !clear;

  // Tracked entry: a random accepted push, and the entries ahead of it
  logic tracking;
  logic [ADDR_W:0] ahead;
  logic [WIDTH-1:0] value;

  always @(posedge clk or negedge check_n) begin
    if (!check_n) begin
      tracking <= 1'b0;
      ahead <= '0;
      value <= '0;
    end else if (clear) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (do_pop) begin
        if (ahead == 0) tracking <= 1'b0;
        else ahead <= ahead - 1'b1;
      end
    end else if (do_push && ($urandom_range(3) == 0)) begin
      tracking <= 1'b1;
      ahead <= level - do_pop;
      value <= push_data;
    end
  end

  a_not_full_and_empty :
  assert property (@(posedge clk) disable iff (!check_n) !(full && empty))
  else $error("kap_fifo: full and empty at once");

  a_tracked_held :
  assert property (@(posedge clk) disable iff (!check_n || clear) tracking |-> ahead < level)
  else
    $error(
        "kap_fifo: tracked entry lost, %0d ahead of it, level %0d", $sampled(ahead), $sampled(level)
    );

  a_tracked_value :
  assert property (@(posedge clk) disable iff (!check_n || clear)
      tracking && do_pop && (ahead == 0) |-> pop_data == value)
  else $error("kap_fifo: tracked entry %h came out as %h", $sampled(value), $sampled(pop_data));

  c_tracked_from_full :
  cover property (@(posedge clk) disable iff (!check_n) tracking && do_pop && (ahead == 0) && full);

endmodule
