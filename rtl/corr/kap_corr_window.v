// A sample count against the first count of a block: before the block, or
// within its eight samples and on which lane. The caller gives the block's
// count over eight plus one (and whether that wraps), so that only
// equalities and a compare tree sit behind the two counts.
module kap_corr_window (
    value,
    base,
    base_next,
    base_last,
    past,
    in_block,
    lane
);

  `include "kap_defs.vh"
  `include "kap_corr.vh"

  localparam GROUP_W = 4;
  localparam GROUPS = KAP_COUNT_W / GROUP_W;
  localparam LEAVES = 16;

  input wire [KAP_COUNT_W-1:0] value;
  input wire [KAP_COUNT_W-1:0] base;
  input wire [KAP_COUNT_W-4:0] base_next;
  input wire base_last;
  output wire past;
  output wire in_block;
  output wire [2:0] lane;

  // Less-than as a tree over 4-bit groups, the upper child of a node being
  // the more significant
  wire [2*LEAVES-2:0] tree_less;
  wire [2*LEAVES-2:0] tree_equal;

  genvar node;
  generate
    for (node = 0; node < LEAVES; node = node + 1) begin : g_leaf
      if (node < GROUPS) begin : g_group
        assign tree_less[node]  = value[node*GROUP_W+:GROUP_W] < base[node*GROUP_W+:GROUP_W];
        assign tree_equal[node] = value[node*GROUP_W+:GROUP_W] == base[node*GROUP_W+:GROUP_W];
      end else begin : g_pad
        assign tree_less[node]  = 1'b0;
        assign tree_equal[node] = 1'b1;
      end
    end

    for (node = 0; node < LEAVES - 1; node = node + 1) begin : g_node
      assign tree_less[LEAVES+node] = tree_less[2*node+1] ||
          (tree_equal[2*node+1] && tree_less[2*node]);
      assign tree_equal[LEAVES+node] = tree_equal[2*node+1] && tree_equal[2*node];
    end
  endgenerate

  wire unused_root_equal = tree_equal[2*LEAVES-2];

  // Within the block: the same count over eight with a lane at or above the
  // base lane, or the next one with a lane below it
  wire lane_below = value[2:0] < base[2:0];
  wire same_group = value[KAP_COUNT_W-1:3] == base[KAP_COUNT_W-1:3];
  wire next_group = !base_last && (value[KAP_COUNT_W-1:3] == base_next);

  assign past = tree_less[2*LEAVES-2];
  assign in_block = (same_group && !lane_below) || (next_group && lane_below);
  assign lane = value[2:0] - base[2:0];

endmodule
