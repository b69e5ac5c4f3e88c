// Proof harness for kap_fifo: one tracked entry, level and flags
module kap_formal_fifo_env #(
    parameter WIDTH  = 4,
    parameter DEPTH  = 3,
    parameter ADDR_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             push,
    input wire [WIDTH-1:0] push_data,
    input wire             pop,
    input wire             pick
);

  wire             full;
  wire             empty;
  wire [WIDTH-1:0] pop_data;
  wire [ ADDR_W:0] level;

  kap_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .level    (level)
  );

  // Reset in the first cycle, free afterwards
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Tracked entry. The pick input chooses one accepted push; ahead counts the
  // entries in front of it, so it must leave at exactly the pop that finds
  // ahead at zero, with its own value.
  wire do_push = push && !full && !clear;
  wire do_pop = pop && !empty && !clear;
  wire [ADDR_W:0] pop_step = {{ADDR_W{1'b0}}, do_pop};

  reg tracking = 1'b0;
  reg [ADDR_W:0] ahead = {(ADDR_W + 1) {1'b0}};
  reg [WIDTH-1:0] value = {WIDTH{1'b0}};
  reg [ADDR_W:0] last_level = {(ADDR_W + 1) {1'b0}};
  reg last_step_ok = 1'b0;
  reg last_push = 1'b0;
  reg last_pop = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (do_pop) begin
        if (ahead == 0) begin
          tracking <= 1'b0;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end else if (do_push && pick) begin
      tracking <= 1'b1;
      ahead <= level - pop_step;
      value <= push_data;
    end

    last_level <= level;
    last_step_ok <= rst_n && !clear && started;
    last_push <= do_push;
    last_pop <= do_pop;
  end

  // Properties
  always @* begin
    if (rst_n && started) begin
      a_level_bound : assert (level <= DEPTH);
      a_not_full_and_empty : assert (!(full && empty));
      a_full_flag : assert (full == (level == DEPTH));
      a_empty_flag : assert (empty == (level == 0));
      if (last_step_ok) begin
        a_level_step : assert (level == last_level + last_push - last_pop);
      end
      if (tracking) begin
        a_tracked_held : assert (ahead < level);
        if (do_pop && (ahead == 0)) begin
          a_tracked_value : assert (pop_data == value);
        end
      end
    end
  end

  // Induction lemmas: the pointers are as far apart as the level says, and
  // the tracked entry sits in its slot
  wire [ADDR_W+1:0] write_slot = dut.rd_ptr + level;
  wire [ADDR_W+1:0] tracked_slot = dut.rd_ptr + ahead;

  always @* begin
    if (rst_n && started) begin
      a_lemma_pointers :
      assert ((dut.rd_ptr < DEPTH) && (dut.wr_ptr < DEPTH) &&
              (dut.wr_ptr == ((write_slot >= DEPTH) ? write_slot - DEPTH : write_slot)));
      if (tracking) begin
        a_lemma_slot :
        assert (dut.mem[(tracked_slot>=DEPTH)?tracked_slot-DEPTH : tracked_slot] == value);
      end
    end
  end

  // Reachability
  always @* begin
    if (rst_n && started) begin
      c_full : cover (full);
      c_tracked_last : cover (tracking && do_pop && (ahead == DEPTH - 1));
      c_tracked_out_full : cover (tracking && do_pop && (ahead == 0) && full);
    end
  end

endmodule
