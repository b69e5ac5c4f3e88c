// Proof harness for kap_imf_xfer: whole bundles, one take per transfer, bounded completion
module kap_formal_imf_xfer_env #(
    parameter WIDTH     = 3,
    parameter EAGER     = 0,
    parameter DST_RESET = 0,
    parameter SRC_RESET = 0,
    parameter SRC_EDGES = 0,
    parameter ROUNDS    = 10
) (
    input wire             clk,
    input wire             src_tick,
    input wire             dst_tick,
    input wire             send,
    input wire [WIDTH-1:0] data,
    input wire             take,
    input wire             dst_reset,
    input wire             src_reset
);

  reg src_clk = 1'b0;
  reg dst_clk = 1'b0;
  reg src_rst_n = 1'b0;
  reg dst_rst_n = 1'b0;
  wire src_idle;
  wire dst_pending;
  wire [WIDTH-1:0] dst_data;
  wire dst_take = (EAGER != 0 || take) && dst_pending;

  // The two clocks toggle on proof-clock edges when their tick is set, so they
  // run at any ratio, or with SRC_EDGES the source clock rises at least that
  // often between two destination clock edges. Both sides leave reset after
  // the first cycle. With DST_RESET the destination reset asserts at any cycle
  // and releases at the second destination clock edge after its request ends,
  // as from the reset synchronizer. With SRC_RESET the source reset asserts at
  // any cycle and lasts at least two source and SRC_RESET destination clock
  // edges, as a sample side reset does at the specified clock rates.
  reg [1:0] src_reset_edges = 2'd0;
  reg [2:0] dst_reset_edges = 3'd0;
  reg [1:0] dst_released = 2'd0;
  reg [1:0] src_edges = 2'd0;
  wire src_rise = src_tick && !src_clk;
  wire dst_rise = dst_tick && !dst_clk;

  always @(posedge clk) begin
    src_clk <= src_clk ^ src_tick;
    dst_clk <= dst_clk ^ dst_tick;

    if (DST_RESET == 0) begin
      dst_rst_n <= 1'b1;
    end else if (dst_reset) begin
      dst_rst_n <= 1'b0;
      dst_released <= 2'd0;
    end else if (!dst_rst_n && dst_rise) begin
      dst_rst_n <= (dst_released != 2'd0);
      dst_released <= 2'd1;
    end

    if (SRC_RESET == 0) begin
      src_rst_n <= 1'b1;
    end else if (src_reset) begin
      src_rst_n <= 1'b0;
      src_reset_edges <= 2'd0;
      dst_reset_edges <= 3'd0;
    end else if (!src_rst_n) begin
      if (src_rise && (src_reset_edges != 2'd3)) begin
        src_reset_edges <= src_reset_edges + 1'b1;
      end
      if (dst_rise && (dst_reset_edges != 3'd7)) begin
        dst_reset_edges <= dst_reset_edges + 1'b1;
      end
      src_rst_n <= src_rise && (src_reset_edges != 2'd0) && (dst_reset_edges >= SRC_RESET);
    end

    if (dst_rise) begin
      src_edges <= 2'd0;
    end else if (src_rise && (src_edges != 2'd3)) begin
      src_edges <= src_edges + 1'b1;
    end
  end

  always @* begin
    if (dst_rise) begin
      assume (src_edges >= SRC_EDGES);
    end
  end

  kap_imf_xfer #(
      .WIDTH(WIDTH)
  ) dut (
      .src_clk    (src_clk),
      .src_rst_n  (src_rst_n),
      .src_send   (send && src_rst_n),
      .src_data   (data),
      .src_idle   (src_idle),
      .dst_clk    (dst_clk),
      .dst_rst_n  (dst_rst_n),
      .dst_pending(dst_pending),
      .dst_data   (dst_data),
      .dst_take   (dst_take)
  );

  // Events, seen on the proof clock with the values the crossing samples
  wire accepted = src_rise && src_rst_n && send && src_idle;
  wire taken = dst_rise && dst_rst_n && dst_take;

  // The last bundle accepted and the takes of it
  reg sent = 1'b0;
  reg [WIDTH-1:0] value = {WIDTH{1'b0}};
  reg [1:0] takes = 2'd0;

  always @(posedge clk) begin
    if (accepted) begin
      sent  <= 1'b1;
      value <= data;
      takes <= 2'd0;
    end else if (taken && (takes != 2'd3)) begin
      takes <= takes + 1'b1;
    end
  end

  // A source reset that came during a transfer
  reg cut = 1'b0;

  always @(posedge clk) begin
    if (!src_rst_n && sent && (takes == 2'd0)) begin
      cut <= 1'b1;
    end
  end

  // The bundle as the destination saw it at its last clock edge. A take must
  // find it unchanged, or the destination flops could catch it in motion.
  reg [WIDTH-1:0] seen_data = {WIDTH{1'b0}};

  always @(posedge clk) begin
    if (dst_rise) begin
      seen_data <= dst_data;
    end
  end

  // Rounds since the accepted send: a round ends at the first proof cycle by
  // which both clocks have risen since the last round ended
  reg src_seen = 1'b0;
  reg dst_seen = 1'b0;
  reg [4:0] rounds = 5'd0;
  wire round_end = (src_seen || src_rise) && (dst_seen || dst_rise);

  always @(posedge clk) begin
    if (accepted) begin
      src_seen <= 1'b0;
      dst_seen <= 1'b0;
      rounds   <= 5'd0;
    end else begin
      src_seen <= !round_end && (src_seen || src_rise);
      dst_seen <= !round_end && (dst_seen || dst_rise);
      if (round_end && (rounds != 5'd31)) begin
        rounds <= rounds + 1'b1;
      end
    end
  end

  // Properties
  always @* begin
    if (!src_idle) begin
      a_bundle_held : assert (dst_data == value);
    end
    if (taken) begin
      a_take_whole : assert (dst_data == value);
      a_take_settled : assert (dst_data == seen_data);
      a_take_sent : assert (sent);
    end
    if ((DST_RESET == 0) && (SRC_RESET == 0)) begin
      if (taken) begin
        a_take_once : assert (takes == 2'd0);
      end
      if (dst_pending) begin
        a_pending_untaken : assert (sent && (takes == 2'd0));
      end
      if (src_idle && sent) begin
        a_idle_after_take : assert (takes == 2'd1);
      end
    end
    if ((DST_RESET == 0) && (SRC_RESET == 0) && (EAGER != 0)) begin
      a_done_in_rounds : assert (src_idle || (rounds <= ROUNDS));
    end
  end

  // Reachability
  always @* begin
    if (src_rst_n) begin
      c_taken : cover (taken);
      c_back_to_back : cover (accepted && (takes == 2'd1));
      if (DST_RESET != 0) begin
        c_take_again : cover (taken && (takes == 2'd1));
      end
      if (SRC_RESET != 0) begin
        c_take_after_cut : cover (taken && cut);
      end
      if ((DST_RESET == 0) && (SRC_RESET == 0) && (EAGER != 0)) begin
        c_slowest : cover (!src_idle && (rounds == ROUNDS));
      end
    end
  end

endmodule
