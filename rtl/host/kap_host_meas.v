// Measurement FIFO between the record writer and the AXI4-Stream master. At
// the first beat of each record we check that the whole record fits and
// otherwise drop all its beats, since the writer never waits. The RAM read
// latency is hidden by a three-slot output ring fed ahead of demand. Beats
// stay in the slot they were fetched into, and m_axis_tdata and m_axis_tlast
// are picked from the head slot by a one-hot pointer.
module kap_host_meas (
    clk_core,
    rst_core_n,
    loop_rec_valid,
    loop_rec_data,
    loop_rec_last,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    meas_level,
    meas_drop
);

  `include "kap_defs.vh"
  `include "kap_host.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire loop_rec_valid;
  input wire [HOST_MEAS_BEAT_W-1:0] loop_rec_data;
  input wire loop_rec_last;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [HOST_MEAS_BEAT_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;
  output wire [HOST_MEAS_LEVEL_W-1:0] meas_level;
  output wire meas_drop;

  // Write side
  reg rec_first_q;
  reg dropping_q;
  reg [HOST_MEAS_ADDR_W-1:0] wr_ptr_q;
  reg [HOST_MEAS_LEVEL_W-1:0] level_q;

  wire record_fits = (level_q <= HOST_MEAS_FIT_MAX);
  wire first_beat = loop_rec_valid && rec_first_q;
  wire drop_beat = rec_first_q ? !record_fits : dropping_q;
  wire push = loop_rec_valid && !drop_beat;

  // Read side
  reg [HOST_MEAS_ADDR_W-1:0] rd_ptr_q;
  reg [HOST_MEAS_LEVEL_W-1:0] stored_q;
  reg fetch_q;
  reg [HOST_OUT_CNT_W-1:0] out_cnt_q;
  reg out_valid_q;
  reg [HOST_MEAS_BEAT_W-1:0] slot_data_q[0:HOST_OUT_SLOTS-1];
  reg [HOST_OUT_SLOTS-1:0] slot_last_q;
  reg [HOST_OUT_SLOTS-1:0] head_slot_q;
  reg [HOST_OUT_SLOTS-1:0] fill_slot_q;

  wire [HOST_MEAS_BEAT_W-1:0] fetch_data;
  wire fetch_last;
  wire pop = out_valid_q && m_axis_tready;
  wire [HOST_OUT_CNT_W:0] occupied = {1'b0, out_cnt_q} + {{HOST_OUT_CNT_W{1'b0}}, fetch_q};
  wire fetch = (stored_q != {HOST_MEAS_LEVEL_W{1'b0}}) && (occupied < HOST_OUT_SLOTS);

  // Both outcomes of a pop are formed from flops, so m_axis_tready, which arrives late
  // from the consumer, only selects between them. It reaches no data slot: a
  // pop moves the head pointer, and a fetched beat lands at the fill pointer.
  wire [HOST_OUT_CNT_W-1:0] fetch_cnt = {{(HOST_OUT_CNT_W - 1) {1'b0}}, fetch_q};
  wire [HOST_OUT_CNT_W-1:0] cnt_stay = out_cnt_q + fetch_cnt;
  wire [HOST_OUT_CNT_W-1:0] cnt_popped = out_cnt_q - {{(HOST_OUT_CNT_W - 1) {1'b0}}, 1'b1} + fetch_cnt;
  wire [HOST_OUT_CNT_W-1:0] out_cnt_d = pop ? cnt_popped : cnt_stay;
  wire valid_stay = (cnt_stay != {HOST_OUT_CNT_W{1'b0}});
  wire valid_popped = (cnt_popped != {HOST_OUT_CNT_W{1'b0}});
  wire [HOST_OUT_SLOTS-1:0] head_slot_next = {head_slot_q[HOST_OUT_SLOTS-2:0], head_slot_q[HOST_OUT_SLOTS-1]};
  wire [HOST_OUT_SLOTS-1:0] fill_slot_next = {fill_slot_q[HOST_OUT_SLOTS-2:0], fill_slot_q[HOST_OUT_SLOTS-1]};
  wire [HOST_OUT_SLOTS-1:0] fill = fill_slot_q & {HOST_OUT_SLOTS{fetch_q}};
  wire [HOST_MEAS_LEVEL_W-1:0] push_one = {{(HOST_MEAS_LEVEL_W - 1) {1'b0}}, push};
  wire [HOST_MEAS_LEVEL_W-1:0] pop_one = {{(HOST_MEAS_LEVEL_W - 1) {1'b0}}, pop};
  wire [HOST_MEAS_LEVEL_W-1:0] fetch_one = {{(HOST_MEAS_LEVEL_W - 1) {1'b0}}, fetch};

  // Record framing and drop decision
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rec_first_q <= 1'b1;
      dropping_q  <= 1'b0;
    end else if (loop_rec_valid) begin
      rec_first_q <= loop_rec_last;
      dropping_q  <= drop_beat && !loop_rec_last;
    end
  end

  // Pointers and counts
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      wr_ptr_q <= {HOST_MEAS_ADDR_W{1'b0}};
      rd_ptr_q <= {HOST_MEAS_ADDR_W{1'b0}};
      level_q  <= {HOST_MEAS_LEVEL_W{1'b0}};
      stored_q <= {HOST_MEAS_LEVEL_W{1'b0}};
      fetch_q  <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      level_q  <= level_q + push_one - pop_one;
      stored_q <= stored_q + push_one - fetch_one;
      fetch_q  <= fetch;
    end
  end

  // The last flag sits in a narrow RAM of its own, so the 64-bit beats tile
  // the register-file macros without a mostly empty extra column.
  kap_ram_1r1w #(
      .WIDTH (HOST_MEAS_BEAT_W),
      .DEPTH (HOST_MEAS_DEPTH),
      .ADDR_W(HOST_MEAS_ADDR_W)
  ) u_beats (
      .clk    (clk_core),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(loop_rec_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(fetch_data)
  );

  kap_ram_1r1w #(
      .WIDTH (1),
      .DEPTH (HOST_MEAS_DEPTH),
      .ADDR_W(HOST_MEAS_ADDR_W)
  ) u_lasts (
      .clk    (clk_core),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(loop_rec_last),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(fetch_last)
  );

  // Output ring occupancy and pointers
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      out_cnt_q   <= {HOST_OUT_CNT_W{1'b0}};
      out_valid_q <= 1'b0;
      slot_last_q <= {HOST_OUT_SLOTS{1'b0}};
      head_slot_q <= {{(HOST_OUT_SLOTS - 1) {1'b0}}, 1'b1};
      fill_slot_q <= {{(HOST_OUT_SLOTS - 1) {1'b0}}, 1'b1};
    end else begin
      out_cnt_q <= out_cnt_d;
      out_valid_q <= pop ? valid_popped : valid_stay;
      slot_last_q <= (slot_last_q & ~fill) | (fill & {HOST_OUT_SLOTS{fetch_last}});
      head_slot_q <= pop ? head_slot_next : head_slot_q;
      fill_slot_q <= fetch_q ? fill_slot_next : fill_slot_q;
    end
  end

  // Output ring data
  genvar slot;
  generate
    for (slot = 0; slot < HOST_OUT_SLOTS; slot = slot + 1) begin : g_slot
      always @(posedge clk_core) begin
        if (fill[slot]) begin
          slot_data_q[slot] <= fetch_data;
        end
      end
    end
  endgenerate

  // Head slot to the port
  reg [HOST_MEAS_BEAT_W-1:0] head_data;
  integer pick;

  always @(*) begin
    head_data = {HOST_MEAS_BEAT_W{1'b0}};
    for (pick = 0; pick < HOST_OUT_SLOTS; pick = pick + 1) begin
      head_data = head_data | (slot_data_q[pick] & {HOST_MEAS_BEAT_W{head_slot_q[pick]}});
    end
  end

  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata = head_data;
  assign m_axis_tlast = |(slot_last_q & head_slot_q);
  assign meas_level = level_q;
  assign meas_drop = first_beat && !record_fits;

endmodule
