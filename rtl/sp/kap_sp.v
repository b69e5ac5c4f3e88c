// Sample port. Samples are captured on clk_sample, leave for the interference
// mitigation front end, and come back from it to be packed eight to a block.
// Blocks cross to clk_core through an eight-block async FIFO, and are tagged
// there with the count of their first sample and the era. A block
// that finds the FIFO full is dropped and counted, and the count rides with
// the next block so the core can step its counter over the gap.
//
// Reset crossing: the sample side and the FIFO write side run on
// rst_sample_n combined with rst_core_n synchronized to clk_sample, so a
// core reset drops the partial block and the drop count at once. The core
// side is never reset from the sample side. The FIFO flushes its read side
// when the write side goes down and lets the write side resume only after
// that flush, so both pointers restart at zero and a block caught by the
// reset is never read. The drop counter restarts saturated, which marks the
// first block after any reset as a gap of unknown length, and the core
// ignores that mark on its own first block after a core reset.
module kap_sp (
    input  wire        clk_sample,
    input  wire        rst_sample_n,
    input  wire        sample_valid,
    input  wire [ 3:0] sample_i,
    input  wire [ 3:0] sample_q,
    output wire        sp_cap_valid,
    output wire [ 3:0] sp_cap_i,
    output wire [ 3:0] sp_cap_q,
    input  wire        imf_valid,
    input  wire [ 3:0] imf_i,
    input  wire [ 3:0] imf_q,
    input  wire        clk_core,
    input  wire        rst_core_n,
    output wire        sp_blk_corr_valid,
    input  wire        corr_blk_ready,
    output wire        sp_blk_acq_valid,
    input  wire        acqfe_blk_ready,
    output wire [63:0] sp_blk_data,
    output wire [47:0] sp_blk_count,
    output wire        sp_blk_gap,
    output wire        sp_blk_gap_unknown,
    output wire [ 3:0] sp_blk_era,
    output wire [47:0] sp_sample_count,
    output wire [31:0] sp_drop_blocks,
    output wire [ 3:0] sp_era,
    output wire        sp_overflow_event
);

  `include "kap_sp.vh"

  // Sample domain
  wire rst_core_sample_n;
  wire link_rst_n;

  kap_sync_rst u_core_rst_sync (
      .clk        (clk_sample),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_core_sample_n)
  );

  assign link_rst_n = rst_sample_n & rst_core_sample_n;

  // Capture
  reg capture_valid;
  reg [SP_SAMPLE_W-1:0] capture_i;
  reg [SP_SAMPLE_W-1:0] capture_q;

  always @(posedge clk_sample or negedge link_rst_n) begin
    if (!link_rst_n) begin
      capture_valid <= 1'b0;
      capture_i     <= {SP_SAMPLE_W{1'b0}};
      capture_q     <= {SP_SAMPLE_W{1'b0}};
    end else begin
      capture_valid <= sample_valid;
      capture_i     <= sample_i;
      capture_q     <= sample_q;
    end
  end

  assign sp_cap_valid = capture_valid;
  assign sp_cap_i     = capture_i;
  assign sp_cap_q     = capture_q;

  // Packing of the mitigated samples, first sample in lane 0
  reg [SP_LANE_W-1:0] pack_lane;
  reg [SP_BLK_W-SP_PAIR_W-1:0] pack_data;
  reg [SP_DROP_W-1:0] drop_count;
  wire fifo_full;

  wire [SP_BLK_W-1:0] pack_next = {imf_q, imf_i, pack_data};
  wire block_done = imf_valid && (pack_lane == SP_LAST_LANE);
  wire fifo_write = block_done && !fifo_full;

  always @(posedge clk_sample or negedge link_rst_n) begin
    if (!link_rst_n) begin
      pack_lane <= {SP_LANE_W{1'b0}};
      pack_data <= {(SP_BLK_W - SP_PAIR_W) {1'b0}};
    end else if (imf_valid) begin
      pack_lane <= pack_lane + 1'b1;
      pack_data <= pack_next[SP_BLK_W-1:SP_PAIR_W];
    end
  end

  // Drop counter
  always @(posedge clk_sample or negedge link_rst_n) begin
    if (!link_rst_n) begin
      drop_count <= SP_DROP_UNKNOWN;
    end else if (block_done) begin
      if (!fifo_full) begin
        drop_count <= {SP_DROP_W{1'b0}};
      end else if (drop_count != SP_DROP_UNKNOWN) begin
        drop_count <= drop_count + 1'b1;
      end
    end
  end

  // Crossing. A FIFO word carries the drop count with the unknown mark split
  // off as a bit of its own, and the count cleared under it, so the core side
  // never compares the whole count on its way into the tag add.
  localparam FIFO_UNKNOWN_BIT = SP_ENTRY_W;
  localparam FIFO_W = SP_ENTRY_W + 1;

  wire drop_unknown = (drop_count == SP_DROP_UNKNOWN);
  wire [SP_DROP_W-1:0] drop_length = drop_unknown ? {SP_DROP_W{1'b0}} : drop_count;

  wire fifo_empty;
  wire fifo_read;
  wire [FIFO_W-1:0] fifo_entry;

  kap_async_fifo #(
      .WIDTH (FIFO_W),
      .DEPTH (SP_FIFO_DEPTH),
      .ADDR_W(SP_FIFO_ADDR_W)
  ) u_fifo (
      .wr_clk  (clk_sample),
      .wr_rst_n(link_rst_n),
      .wr_en   (fifo_write),
      .wr_data ({drop_unknown, drop_length, pack_next}),
      .wr_full (fifo_full),
      .rd_clk  (clk_core),
      .rd_rst_n(rst_core_n),
      .rd_en   (fifo_read),
      .rd_data (fifo_entry),
      .rd_empty(fifo_empty)
  );

  // Core domain, stage 1: decode the drop count. Stage 1 has two slots.
  // The one that is not stage 1 loads the FIFO's head word on every clock,
  // and a read only flips s1_slot to it. The read strobe follows the
  // consumers' ready late in the cycle, so it is kept off the enables of a
  // whole block and drives a few flops instead.
  reg valid_s1;
  reg block_seen;
  reg s1_slot;
  reg [2*SP_BLK_W-1:0] slot_data;
  reg [1:0] slot_gap;
  reg [1:0] slot_gap_unknown;
  reg [2*SP_DROP_W-1:0] slot_drop;
  reg [2*SP_COUNT_LOW_W-1:0] slot_first_low;
  reg [2*SP_COUNT_HIGH_W-1:0] slot_first_high;
  reg [1:0] slot_first_carry;
  reg [2*SP_COUNT_LOW_W-1:0] slot_next_low;
  reg [SP_COUNT_HIGH_W-1:0] next_high_s1;
  reg next_carry_s1;

  wire [SP_BLK_W-1:0] data_s1 = s1_slot ? slot_data[SP_BLK_W+:SP_BLK_W] : slot_data[0+:SP_BLK_W];
  wire gap_s1 = s1_slot ? slot_gap[1] : slot_gap[0];
  wire gap_unknown_s1 = s1_slot ? slot_gap_unknown[1] : slot_gap_unknown[0];
  wire [SP_DROP_W-1:0] drop_s1 = s1_slot ? slot_drop[SP_DROP_W+:SP_DROP_W] : slot_drop[0+:SP_DROP_W];
  wire [SP_COUNT_LOW_W-1:0] first_low_s1 = s1_slot ?
      slot_first_low[SP_COUNT_LOW_W+:SP_COUNT_LOW_W] : slot_first_low[0+:SP_COUNT_LOW_W];
  wire [SP_COUNT_HIGH_W-1:0] first_high_s1 = s1_slot ?
      slot_first_high[SP_COUNT_HIGH_W+:SP_COUNT_HIGH_W] : slot_first_high[0+:SP_COUNT_HIGH_W];
  wire first_carry_s1 = s1_slot ? slot_first_carry[1] : slot_first_carry[0];
  wire [SP_COUNT_LOW_W-1:0] next_low_s1 = s1_slot ?
      slot_next_low[SP_COUNT_LOW_W+:SP_COUNT_LOW_W] : slot_next_low[0+:SP_COUNT_LOW_W];

  wire [SP_DROP_W-1:0] entry_drop = fifo_entry[SP_ENTRY_DROP_LSB+:SP_DROP_W];
  wire entry_first = !block_seen;
  wire entry_unknown = !entry_first && fifo_entry[FIFO_UNKNOWN_BIT];
  wire entry_known = !entry_first && (entry_drop != {SP_DROP_W{1'b0}});
  wire [SP_DROP_W-1:0] entry_drop_known = entry_first ? {SP_DROP_W{1'b0}} : entry_drop;
  wire [SP_STEP_W-1:0] entry_skip = {1'b0, entry_drop_known, {SP_LANE_W{1'b0}}};
  wire [SP_STEP_W-1:0] entry_step = {({1'b0, entry_drop_known} + 1'b1), {SP_LANE_W{1'b0}}};

  // Head: the block on the bus
  reg corr_pending;
  reg acq_pending;
  reg [SP_BLK_W-1:0] head_data;
  reg [SP_COUNT_W-1:0] head_count;
  reg head_low_full;
  reg head_gap;
  reg head_gap_unknown;
  reg [SP_ERA_W-1:0] head_era;
  reg [SP_DROP_W-1:0] head_drop;
  reg [SP_ERA_W-1:0] tag_era;

  wire corr_take = corr_pending && corr_blk_ready;
  wire acq_take = acq_pending && acqfe_blk_ready;
  wire head_busy = corr_pending || acq_pending;
  wire head_done = head_busy && (!corr_pending || corr_take) && (!acq_pending || acq_take);
  wire head_load = valid_s1 && (!head_busy || head_done);
  wire [SP_ERA_W-1:0] tag_era_next = gap_unknown_s1 ? tag_era + 1'b1 : tag_era;

  assign fifo_read = !fifo_empty && (!valid_s1 || head_load);

  // Tag counts. Stage 1 keeps the first count of its block and the count
  // after it as low and high parts, with the carry still owed to the high
  // part, so that a FIFO word meets only an add as wide as a step. The count
  // after the block is the base for the next word, because a read finds
  // stage 1 empty or leaving.
  wire [SP_COUNT_HIGH_W-1:0] base_high = next_high_s1 + next_carry_s1;
  wire [SP_COUNT_LOW_W:0] entry_first_low = {1'b0, next_low_s1} + {1'b0, entry_skip};
  wire [SP_COUNT_LOW_W:0] entry_next_low = {1'b0, next_low_s1} + {1'b0, entry_step};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      valid_s1   <= 1'b0;
      block_seen <= 1'b0;
      s1_slot    <= 1'b0;
    end else if (fifo_read) begin
      valid_s1   <= 1'b1;
      block_seen <= 1'b1;
      s1_slot    <= !s1_slot;
    end else if (head_load) begin
      valid_s1 <= 1'b0;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      localparam [0:0] SLOT = slot;

      always @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          slot_data[slot*SP_BLK_W+:SP_BLK_W] <= {SP_BLK_W{1'b0}};
          slot_gap[slot] <= 1'b0;
          slot_gap_unknown[slot] <= 1'b0;
          slot_drop[slot*SP_DROP_W+:SP_DROP_W] <= {SP_DROP_W{1'b0}};
          slot_first_low[slot*SP_COUNT_LOW_W+:SP_COUNT_LOW_W] <= {SP_COUNT_LOW_W{1'b0}};
          slot_first_high[slot*SP_COUNT_HIGH_W+:SP_COUNT_HIGH_W] <= {SP_COUNT_HIGH_W{1'b0}};
          slot_first_carry[slot] <= 1'b0;
          slot_next_low[slot*SP_COUNT_LOW_W+:SP_COUNT_LOW_W] <= {SP_COUNT_LOW_W{1'b0}};
        end else if (s1_slot != SLOT) begin
          slot_data[slot*SP_BLK_W+:SP_BLK_W] <= fifo_entry[SP_ENTRY_BLK_LSB+:SP_BLK_W];
          slot_gap[slot] <= entry_known || entry_unknown;
          slot_gap_unknown[slot] <= entry_unknown;
          slot_drop[slot*SP_DROP_W+:SP_DROP_W] <= entry_drop_known;
          slot_first_low[slot*SP_COUNT_LOW_W+:SP_COUNT_LOW_W] <=
              entry_first_low[SP_COUNT_LOW_W-1:0];
          slot_first_high[slot*SP_COUNT_HIGH_W+:SP_COUNT_HIGH_W] <= base_high;
          slot_first_carry[slot] <= entry_first_low[SP_COUNT_LOW_W];
          slot_next_low[slot*SP_COUNT_LOW_W+:SP_COUNT_LOW_W] <=
              entry_next_low[SP_COUNT_LOW_W-1:0];
        end
      end
    end
  endgenerate

  // The high part of the base pays its owed carry on every clock, not on a
  // read. The read strobe comes late from the consumers' ready, so it is kept
  // out of the carry chain.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      next_high_s1  <= {SP_COUNT_HIGH_W{1'b0}};
      next_carry_s1 <= 1'b0;
    end else begin
      next_high_s1  <= base_high;
      next_carry_s1 <= fifo_read && entry_next_low[SP_COUNT_LOW_W];
    end
  end

  // Tagging. head_low_full marks a head count whose bits 23 to 3 are all
  // ones, so that the status count's step of 8 is split at bit 24 with the
  // carry between the halves taken from a register.
  localparam COUNT_SPLIT = 24;

  wire [SP_COUNT_W-1:0] head_count_next = {first_high_s1 + first_carry_s1, first_low_s1};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      head_data        <= {SP_BLK_W{1'b0}};
      head_count       <= {SP_COUNT_W{1'b0}};
      head_low_full    <= 1'b0;
      head_gap         <= 1'b0;
      head_gap_unknown <= 1'b0;
      head_era         <= {SP_ERA_W{1'b0}};
      head_drop        <= {SP_DROP_W{1'b0}};
      tag_era          <= {SP_ERA_W{1'b0}};
    end else if (head_load) begin
      head_data        <= data_s1;
      head_count       <= head_count_next;
      head_low_full    <= &head_count_next[COUNT_SPLIT-1:SP_LANE_W];
      head_gap         <= gap_s1;
      head_gap_unknown <= gap_unknown_s1;
      head_era         <= tag_era_next;
      head_drop        <= drop_s1;
      tag_era          <= tag_era_next;
    end
  end

  // Offer to both consumers
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      corr_pending <= 1'b0;
      acq_pending  <= 1'b0;
    end else if (head_load) begin
      corr_pending <= 1'b1;
      acq_pending  <= 1'b1;
    end else begin
      if (corr_take) begin
        corr_pending <= 1'b0;
      end
      if (acq_take) begin
        acq_pending <= 1'b0;
      end
    end
  end

  // Status, updated as each block leaves
  reg [SP_COUNT_W-1:0] status_count;
  reg [SP_DROP_TOTAL_W-1:0] status_drops;
  reg [SP_ERA_W-1:0] status_era;
  reg status_overflow;

  localparam DROP_PAD_W = SP_DROP_TOTAL_W + 1 - SP_DROP_W;

  wire [SP_DROP_TOTAL_W:0] drops_sum = {1'b0, status_drops} + {{DROP_PAD_W{1'b0}}, head_drop};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      status_count    <= {SP_COUNT_W{1'b0}};
      status_drops    <= {SP_DROP_TOTAL_W{1'b0}};
      status_era      <= {SP_ERA_W{1'b0}};
      status_overflow <= 1'b0;
    end else begin
      status_overflow <= head_done && head_gap;
      if (head_done) begin
        status_count <= {
          head_count[SP_COUNT_W-1:COUNT_SPLIT] + head_low_full,
          head_count[COUNT_SPLIT-1:SP_LANE_W] + 1'b1,
          head_count[SP_LANE_W-1:0]
        };
        status_drops <= drops_sum[SP_DROP_TOTAL_W] ? {SP_DROP_TOTAL_W{1'b1}} :
            drops_sum[SP_DROP_TOTAL_W-1:0];
        status_era <= head_era;
      end
    end
  end

  assign sp_blk_corr_valid  = corr_pending;
  assign sp_blk_acq_valid   = acq_pending;
  assign sp_blk_data        = head_data;
  assign sp_blk_count       = head_count;
  assign sp_blk_gap         = head_gap;
  assign sp_blk_gap_unknown = head_gap_unknown;
  assign sp_blk_era         = head_era;
  assign sp_sample_count    = status_count;
  assign sp_drop_blocks     = status_drops;
  assign sp_era             = status_era;
  assign sp_overflow_event  = status_overflow;

endmodule
