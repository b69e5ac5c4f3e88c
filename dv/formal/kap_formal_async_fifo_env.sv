// Proof harness for kap_async_fifo: tracked entry, level and flags across two clocks
module kap_formal_async_fifo_env #(
    parameter WIDTH  = 4,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input wire             clk,
    input wire             wr_tick,
    input wire             rd_tick,
    input wire             wr_en,
    input wire [WIDTH-1:0] wr_data,
    input wire             rd_en,
    input wire             pick
);

  localparam PTR_W = ADDR_W + 1;

  reg              wr_clk = 1'b0;
  reg              rd_clk = 1'b0;
  reg              rst_n = 1'b0;
  wire             wr_full;
  wire             rd_empty;
  wire [WIDTH-1:0] rd_data;

  // The FIFO clocks toggle on proof-clock edges when their tick is set, so the
  // two run at any ratio and the checks below see every edge. Both sides are
  // reset together in the first cycle only.
  always @(posedge clk) begin
    wr_clk <= wr_clk ^ wr_tick;
    rd_clk <= rd_clk ^ rd_tick;
    rst_n  <= 1'b1;
  end

  kap_async_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_data),
      .wr_full (wr_full),
      .rd_clk  (rd_clk),
      .rd_rst_n(rst_n),
      .rd_en   (rd_en),
      .rd_data (rd_data),
      .rd_empty(rd_empty)
  );

  // Transfers, seen on the proof clock with the values the FIFO samples
  wire wr_rise = wr_tick && !wr_clk;
  wire rd_rise = rd_tick && !rd_clk;
  wire do_push = wr_rise && wr_en && !wr_full;
  wire do_pop = rd_rise && rd_en && !rd_empty;

  // Entries held, from both sides at once
  reg [PTR_W:0] held = {(PTR_W + 1) {1'b0}};

  always @(posedge clk) begin
    held <= held + do_push - do_pop;
  end

  // Tracked entry, as for the single-clock FIFO
  reg tracking = 1'b0;
  reg [PTR_W:0] ahead = {(PTR_W + 1) {1'b0}};
  reg [WIDTH-1:0] value = {WIDTH{1'b0}};

  always @(posedge clk) begin
    if (tracking) begin
      if (do_pop) begin
        if (ahead == 0) begin
          tracking <= 1'b0;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end else if (do_push && pick) begin
      tracking <= 1'b1;
      ahead <= held - do_pop;
      value <= wr_data;
    end
  end

  // Both pointer views are current once neither has moved for the length of
  // the other side's synchronizer
  wire both_up = dut.wr_up && dut.wr_up_sync;
  wire settled = (dut.rd_gray_sync == dut.rd_gray) && (dut.wr_gray_sync == dut.wr_gray);

  // Synchronizer stages, for the induction lemmas
  wire [PTR_W-1:0] rd_stage1;
  wire [PTR_W-1:0] rd_stage2;
  wire [PTR_W-1:0] wr_stage1;
  wire [PTR_W-1:0] wr_stage2;
  wire [PTR_W-1:0] wr_stage3;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < PTR_W; bit_index = bit_index + 1) begin : g_stage
      assign rd_stage1[bit_index] = dut.u_rd_gray_sync.g_bit[bit_index].u_sync.chain[0];
      assign rd_stage2[bit_index] = dut.u_rd_gray_sync.g_bit[bit_index].u_sync.chain[1];
      assign wr_stage1[bit_index] = dut.u_wr_gray_sync.g_bit[bit_index].u_sync.chain[0];
      assign wr_stage2[bit_index] = dut.u_wr_gray_sync.g_bit[bit_index].u_sync.chain[1];
      assign wr_stage3[bit_index] = dut.u_wr_gray_sync.g_bit[bit_index].u_sync.chain[2];
    end
  endgenerate

  wire up_stage1 = dut.u_wr_up_sync.chain[0];

  function [PTR_W-1:0] gray_to_bin(input [PTR_W-1:0] gray);
    integer index;
    begin
      gray_to_bin[PTR_W-1] = gray[PTR_W-1];
      for (index = PTR_W - 2; index >= 0; index = index - 1) begin
        gray_to_bin[index] = gray_to_bin[index+1] ^ gray[index];
      end
    end
  endfunction

  // Distance of each pointer copy behind the write pointer
  wire [ PTR_W-1:0] behind_rd = dut.wr_bin - dut.rd_bin;
  wire [ PTR_W-1:0] behind_rd1 = dut.wr_bin - gray_to_bin(rd_stage1);
  wire [ PTR_W-1:0] behind_rd2 = dut.wr_bin - gray_to_bin(rd_stage2);
  wire [ PTR_W-1:0] behind_wr1 = dut.wr_bin - gray_to_bin(wr_stage1);
  wire [ PTR_W-1:0] behind_wr2 = dut.wr_bin - gray_to_bin(wr_stage2);
  wire [ PTR_W-1:0] behind_wr3 = dut.wr_bin - gray_to_bin(wr_stage3);
  wire [ADDR_W-1:0] tracked_slot = dut.rd_bin[ADDR_W-1:0] + ahead[ADDR_W-1:0];

  // Properties. Both sides are in reset only in the first cycle, where every
  // check holds too, so nothing is masked by the reset.
  always @* begin
    a_level_bound : assert (held <= DEPTH);
    a_full_when_full : assert ((held != DEPTH) || wr_full);
    a_empty_when_empty : assert ((held != 0) || rd_empty);
    if (both_up && settled) begin
      a_settled_not_full_and_empty : assert (!(wr_full && rd_empty));
      a_settled_full : assert (wr_full == (held == DEPTH));
      a_settled_empty : assert (rd_empty == (held == 0));
    end
    if (tracking) begin
      a_tracked_held : assert (ahead < held);
      if (do_pop && (ahead == 0)) begin
        a_tracked_value : assert (rd_data == value);
      end
    end
  end

  // Induction lemmas: Gray codes match, every copy of a pointer lies between
  // the read and write pointers in pipeline order, the handshake only rises,
  // and the tracked entry sits in its slot
  always @* begin
    a_lemma_gray :
    assert ((dut.wr_gray == (dut.wr_bin ^ (dut.wr_bin >> 1))) &&
                           (dut.rd_gray == (dut.rd_bin ^ (dut.rd_bin >> 1))));
    a_lemma_held : assert (held == {1'b0, behind_rd});
    a_lemma_rd_copies :
    assert ((behind_rd <= behind_rd1) && (behind_rd1 <= behind_rd2) && (behind_rd2 <= DEPTH));
    a_lemma_wr_copies :
    assert ((behind_wr1 <= behind_wr2) && (behind_wr2 <= behind_wr3) && (behind_wr3 <= behind_rd));
    a_lemma_reset :
    assert ((!dut.u_wr_rst.stage2 || dut.u_wr_rst.stage1) &&
                            (dut.wr_side_rst_n || (!dut.wr_up && (dut.wr_bin == 0))));
    a_lemma_up : assert ((!dut.wr_up_sync || up_stage1) && (!up_stage1 || dut.wr_up));
    a_lemma_idle :
    assert ((dut.wr_up || (dut.wr_bin == 0)) && (dut.wr_up_sync || (dut.rd_bin == 0)));
    if (tracking) begin
      a_lemma_slot : assert (dut.mem[tracked_slot] == value);
    end
  end

  // Reachability
  always @* begin
    if (rst_n) begin
      c_full : cover (wr_full && both_up);
      c_tracked_last : cover (tracking && do_pop && (ahead == DEPTH - 1));
      c_full_and_empty : cover (wr_full && rd_empty && both_up);
    end
  end

endmodule
