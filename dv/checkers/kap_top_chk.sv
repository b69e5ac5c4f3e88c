// Invariants of kap_bbp seen at its ports

module kap_top_chk #(
    parameter int CHANNELS = 64
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic m_axis_tlast,
    input logic irq,
    input logic rec_valid,
    input logic rec_last,
    input logic [5:0] rec_channel,
    input logic meas_drop
);

  localparam int GOLD_LEN = 1023;
  localparam int SINGLE_LEN = 511;
  localparam int MARKS = 128;

  logic beat_fire;
  logic [2:0] beat_index;
  logic [63:0] beat0;
  logic [63:0] beat1;
  logic [63:0] beat3;
  logic record_done;
  logic [5:0] channel;
  logic [47:0] epoch_sample;
  logic first;
  logic partial;
  logic loss;
  logic stop;
  logic [7:0] run;
  logic [15:0] epochs;
  logic [31:0] code_inc;

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  assign beat_fire = m_axis_tvalid && m_axis_tready;

  // Record assembly
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      beat_index <= '0;
      beat0 <= '0;
      beat1 <= '0;
      beat3 <= '0;
    end else if (beat_fire) begin
      beat_index <= beat_index + 3'd1;
      if (beat_index == 3'd0) beat0 <= m_axis_tdata;
      if (beat_index == 3'd1) beat1 <= m_axis_tdata;
      if (beat_index == 3'd3) beat3 <= m_axis_tdata;
    end
  end

  assign record_done = beat_fire && beat_index == 3'd7;
  assign channel = beat0[55:50];
  assign first = beat0[49];
  assign partial = beat0[48];
  assign loss = beat0[47];
  assign stop = beat0[46];
  assign run = beat0[23:16];
  assign epochs = beat0[15:0];
  assign epoch_sample = beat1[47:0];
  assign code_inc = beat3[31:0];

  // Last record of each channel since the core reset
  logic [CHANNELS-1:0] seen;
  logic [CHANNELS-1:0] last_stop;
  logic [47:0] last_epoch[CHANNELS];
  logic [7:0] last_run[CHANNELS];
  logic [15:0] last_epochs[CHANNELS];
  logic [31:0] last_inc[CHANNELS];
  logic [47:0] last_any_epoch;
  logic any_seen;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      seen <= '0;
      last_stop <= '0;
      any_seen <= 1'b0;
      last_any_epoch <= '0;
    end else if (record_done && int'(channel) < CHANNELS) begin
      seen[channel] <= 1'b1;
      last_stop[channel] <= stop;
      last_epoch[channel] <= epoch_sample;
      last_run[channel] <= run;
      last_epochs[channel] <= epochs;
      last_inc[channel] <= code_inc;
      any_seen <= 1'b1;
      last_any_epoch <= epoch_sample;
    end
  end

  // Records dropped at a full measurement FIFO. A drop is seen at the writer while
  // older records of the channel may still wait in the FIFO, so the mark travels
  // with the channel's next record taken, in FIFO order, and reaches the checks when
  // that record leaves. The FIFO holds at most 64 records, so the marks never wrap
  // onto one still waiting.
  logic writer_first;
  logic record_taken;
  logic [CHANNELS-1:0] drop_pending;
  logic [MARKS-1:0] drop_marks;
  logic [$clog2(MARKS)-1:0] taken_count;
  logic [$clog2(MARKS)-1:0] done_count;
  logic follows_drop;

  assign record_taken = rec_valid && writer_first && !meas_drop;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      writer_first <= 1'b1;
      drop_pending <= '0;
      drop_marks <= '0;
      taken_count <= '0;
      done_count <= '0;
    end else begin
      if (rec_valid) writer_first <= rec_last;
      if (meas_drop && int'(rec_channel) < CHANNELS) drop_pending[rec_channel] <= 1'b1;
      if (record_taken && int'(rec_channel) < CHANNELS) begin
        drop_marks[taken_count] <= drop_pending[rec_channel];
        drop_pending[rec_channel] <= 1'b0;
      end
      if (record_taken) taken_count <= taken_count + 1'b1;
      if (record_done) done_count <= done_count + 1'b1;
    end
  end

  assign follows_drop = drop_marks[done_count];

  logic known;
  logic same_run;
  logic [47:0] delta;
  logic [15:0] counter_step;
  logic [79:0] span_gold;
  logic [79:0] span_single;
  logic [79:0] covered;
  logic contiguous;
  logic counter_ok;

  assign known = int'(channel) < CHANNELS && seen[channel];
  assign same_run = known && run == last_run[channel] && !first;
  assign delta = known ? epoch_sample - last_epoch[channel] : '0;
  assign counter_step = epochs - last_epochs[channel];
  assign span_gold = 80'(GOLD_LEN) << 32;
  assign span_single = 80'(SINGLE_LEN) << 32;
  assign covered = 80'(delta) * 80'(code_inc);

  // A full dump starts at chip 0 with the fraction f0 carried over its first epoch,
  // which is below the previous dump's increment, and ends at the first sample that
  // reaches L chips: L x 2^32 - f0 <= delta x inc < L x 2^32 - f0 + inc. A landing
  // can lower the increment at that epoch, so f0 may exceed the dump's own.
  function automatic logic spans(input logic [79:0] span, input logic [79:0] amount,
                                 input logic [31:0] inc, input logic [31:0] carried);
    return amount + 80'(carried) > span && amount < span + 80'(inc);
  endfunction

  assign contiguous = spans(span_gold, covered, code_inc, last_inc[channel]) ||
      spans(span_single, covered, code_inc, last_inc[channel]);

  // Dropped records of the run took their epochs with them
  assign counter_ok = first ? epochs == 16'd1 :
      follows_drop ? counter_step > 16'd1 : counter_step == 16'd1;

  // Outputs held low in reset. Checked from the second edge in reset: a flop that
  // starts from a random state with its reset already low clears only at an edge,
  // and a sequence keeps no state of its own that could start random.
  a_reset_quiet :
  assert property (@(posedge clk_core) reset_seen && !rst_core_n ##1 !rst_core_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !m_axis_tvalid && !irq)
  else $error("port active during a core reset");

  // Eight beats a record
  a_tlast_eighth :
  assert property (@(posedge clk_core) disable iff (!check_n)
      beat_fire |-> m_axis_tlast == (beat_index == 3'd7))
  else $error("tlast on beat %0d", beat_index);

  a_record_type :
  assert property (@(posedge clk_core) disable iff (!check_n)
      record_done |-> beat0[63:56] == 8'h01 && int'(channel) < CHANNELS)
  else $error("record type 0x%02x channel %0d", beat0[63:56], channel);

  // One record per epoch: a channel's epochs advance, and the epoch counter steps by one
  a_epoch_advances :
  assert property (@(posedge clk_core) disable iff (!check_n)
      record_done && known |-> epoch_sample > last_epoch[channel])
  else
    $error(
        "channel %0d epoch 0x%0h after 0x%0h", channel, epoch_sample, $sampled(last_epoch[channel])
    );

  a_epoch_counter :
  assert property (@(posedge clk_core) disable iff (!check_n)
      record_done && (same_run || first) |-> counter_ok)
  else
    $error(
        "channel %0d epoch counter %0d after %0d", channel, epochs, $sampled(last_epochs[channel])
    );

  // After a drop the run's first record may be among those lost
  a_new_run_first :
  assert property (@(posedge clk_core) disable iff (!check_n)
      record_done && known && run != last_run[channel] |->
      first || follows_drop && epochs > 16'd1)
  else $error("channel %0d run %0d begins without the first flag", channel, run);

  a_start_after_stop :
  assert property (@(posedge clk_core) disable iff (!check_n)
      record_done && known && last_stop[channel] |->
      (follows_drop ? run != last_run[channel] : first && partial))
  else $error("channel %0d record after its stop is not a start", channel);

  // Consecutive dumps of a channel are contiguous in sample count
  a_contiguous :
  assert property (@(posedge clk_core) disable iff (!check_n)
      record_done && known && !follows_drop && !last_stop[channel] && !partial && !loss |->
      contiguous)
  else
    $error(
        "channel %0d dump of %0d samples at increment 0x%08x is not one code period",
        channel,
        $sampled(delta),
        code_inc
    );

  // Records leave in pass order
  a_pass_order :
  assert property (@(posedge clk_core) disable iff (!check_n)
      record_done && any_seen |-> epoch_sample[47:3] >= last_any_epoch[47:3])
  else
    $error(
        "record for block 0x%0h after one for block 0x%0h",
        epoch_sample[47:3],
        $sampled(last_any_epoch[47:3])
    );

endmodule
