// Assertions for kap_fifo
module kap_fifo_chk #(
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

  // Handshake
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!check_n) !(push && full && !clear))
  else $error("kap_fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!check_n) !(pop && empty && !clear))
  else $error("kap_fifo: pop while empty");

  // Level
  a_level_bound :
  assert property (@(posedge clk) disable iff (!check_n) level <= DEPTH)
  else $error("kap_fifo: level %0d above depth", level);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!check_n) full == (level == DEPTH))
  else $error("kap_fifo: full flag disagrees with level");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!check_n) empty == (level == 0))
  else $error("kap_fifo: empty flag disagrees with level");

  a_level_step :
  assert property (@(posedge clk) disable iff (!check_n) !clear |=> level == $past(
      level
  ) + ($past(
      push && !full
  ) ? 1 : 0) - ($past(
      pop && !empty
  ) ? 1 : 0))
  else $error("kap_fifo: level did not follow push and pop");

  // Data order against a shadow queue
  logic [WIDTH-1:0] shadow[$];

  always @(posedge clk) begin
    if (!check_n) begin
      shadow.delete();
    end else if (clear) begin
      shadow.delete();
    end else begin
      if (pop && !empty) begin
        a_order :
        assert (shadow.size() > 0 && pop_data == shadow[0])
        else $error("kap_fifo: popped %h out of order", pop_data);
        if (shadow.size() > 0) void'(shadow.pop_front());
      end
      if (push && !full) shadow.push_back(push_data);
    end
  end

endmodule
