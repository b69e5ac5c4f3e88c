// Cover points for the corner cases of the requirements, read by the coverage report
module kap_cover_chk #(
    parameter int CHANNELS = 64
) (
    input logic clk_core,
    input logic rst_core_n,

    // AXI4-Lite and AXI4-Stream ports
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [63:0] m_axis_tdata,

    // Correlator: the slot stage that closes a channel's epoch
    input logic corr_close_valid,
    input logic [5:0] corr_close_ch,
    input logic [CHANNELS-1:0] corr_ch_active,

    // Commit scheduler in its decision cycle
    input logic sched_decide,
    input logic [5:0] sched_ch,
    input logic [2:0] sched_kind,
    input logic [CHANNELS-1:0] sched_pending,
    input logic [CHANNELS*3-1:0] sched_pending_kind,

    // Acquisition sequencer
    input logic acq_abort,
    input logic acq_busy,
    input logic acq_searching,
    input logic acq_queue_empty
);

  `include "kap_defs.vh"

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  // Write decoding
  logic aw_held;
  logic w_held;
  logic [15:0] aw_addr;
  logic [31:0] w_data;
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire [15:0] write_addr = aw_fire ? s_axil_awaddr : aw_addr;
  wire [31:0] write_data = w_fire ? s_axil_wdata : w_data;
  wire write_done = (aw_fire || aw_held) && (w_fire || w_held);
  wire b_fire = s_axil_bvalid && s_axil_bready;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      aw_addr <= '0;
      w_data <= '0;
    end else if (write_done) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held <= 1'b1;
        aw_addr <= s_axil_awaddr;
      end
      if (w_fire) begin
        w_held <= 1'b1;
        w_data <= s_axil_wdata;
      end
    end
  end

  // Outstanding COMMIT, from the write to its response
  wire commit_write = write_done && {write_addr[15:2], 2'b00} == REG_COMMIT;
  logic commit_open;
  logic [5:0] commit_ch;
  logic [2:0] commit_kind;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      commit_open <= 1'b0;
      commit_ch <= '0;
      commit_kind <= '0;
    end else if (commit_write) begin
      commit_open <= 1'b1;
      commit_ch <= write_data[5:0];
      commit_kind <= write_data[10:8];
    end else if (b_fire) begin
      commit_open <= 1'b0;
    end
  end

  // Accepted commits since each channel's last epoch
  wire commit_taken = commit_open && b_fire && s_axil_bresp == RESP_OKAY;
  wire commit_changes = commit_kind == KAP_KIND_RECONF || commit_kind == KAP_KIND_RETUNE ||
      commit_kind == KAP_KIND_STOP;
  logic [CHANNELS-1:0] taken_this_epoch;
  logic second_in_epoch;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      taken_this_epoch <= '0;
      second_in_epoch <= 1'b0;
    end else begin
      second_in_epoch <= 1'b0;
      if (corr_close_valid && int'(corr_close_ch) < CHANNELS) taken_this_epoch[corr_close_ch] <= 1'b0;
      if (commit_taken && commit_changes && int'(commit_ch) < CHANNELS) begin
        taken_this_epoch[commit_ch] <= 1'b1;
        second_in_epoch <= taken_this_epoch[commit_ch];
      end
    end
  end

  // Read decoding, one read at a time
  logic [15:0] read_addr;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) read_addr <= '0;
    else if (s_axil_arvalid && s_axil_arready) read_addr <= s_axil_araddr;
  end

  wire read_done = s_axil_rvalid && s_axil_rready;

  // Record decoding
  logic [2:0] beat_index;
  logic [63:0] beat0;
  logic [63:0] beat1;
  logic record_done;
  logic [44:0] last_block;
  logic [6:0] block_records;
  wire beat_fire = m_axis_tvalid && m_axis_tready;
  wire [47:0] epoch_sample = beat1[47:0];
  wire record_stop = beat0[46];

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      beat_index <= '0;
      beat0 <= '0;
      beat1 <= '0;
      record_done <= 1'b0;
    end else begin
      record_done <= beat_fire && beat_index == 3'd7;
      if (beat_fire) begin
        beat_index <= beat_index + 3'd1;
        if (beat_index == 3'd0) beat0 <= m_axis_tdata;
        if (beat_index == 3'd1) beat1 <= m_axis_tdata;
      end
    end
  end

  // Records of one pass share the block of their epoch sample
  logic pass_full;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      last_block <= '0;
      block_records <= '0;
      pass_full <= 1'b0;
    end else begin
      pass_full <= 1'b0;
      if (record_done && !record_stop) begin
        last_block <= epoch_sample[47:3];
        if (block_records != 0 && epoch_sample[47:3] == last_block) begin
          block_records <= block_records + 7'd1;
          pass_full <= block_records == 7'd63;
        end else begin
          block_records <= 7'd1;
        end
      end
    end
  end

  // Merge table rows
  wire [2:0] held_kind = sched_pending_kind[sched_ch*3+:3];
  wire held = sched_pending[sched_ch];
  wire row_idle = !held && !corr_ch_active[sched_ch];
  wire row_active = !held && corr_ch_active[sched_ch];
  wire row_change = held && (held_kind == KAP_KIND_RECONF || held_kind == KAP_KIND_RETUNE);
  wire row_start = held && (held_kind == KAP_KIND_START || held_kind == KAP_KIND_START_HO);
  wire row_stop = held && held_kind == KAP_KIND_STOP;
  wire new_change = sched_kind == KAP_KIND_RECONF || sched_kind == KAP_KIND_RETUNE;
  wire new_start = sched_kind == KAP_KIND_START || sched_kind == KAP_KIND_START_HO;
  wire new_stop = sched_kind == KAP_KIND_STOP;
  wire deciding = sched_decide && int'(sched_ch) < CHANNELS;

  // Commits against epochs
  cov_reconfig_at_epoch :
  cover property (@(posedge clk_core) disable iff (!check_n)
      corr_close_valid && commit_open && commit_kind == KAP_KIND_RECONF &&
      commit_ch == corr_close_ch);

  cov_two_writes_one_epoch :
  cover property (@(posedge clk_core) disable iff (!check_n) second_in_epoch);

  // Epoch lanes and a full pass
  cov_epoch_lane0 :
  cover property (@(posedge clk_core) disable iff (!check_n)
      record_done && !record_stop && epoch_sample[2:0] == 3'd0);

  cov_epoch_lane7 :
  cover property (@(posedge clk_core) disable iff (!check_n)
      record_done && !record_stop && epoch_sample[2:0] == 3'd7);

  cov_epochs_64_one_pass :
  cover property (@(posedge clk_core) disable iff (!check_n) pass_full);

  // Sample FIFO overflow, seen in a non-zero SAMPLE_DROPS
  cov_sample_overflow :
  cover property (@(posedge clk_core) disable iff (!check_n)
      read_done && {read_addr[15:2], 2'b00} == REG_SAMPLE_DROPS && s_axil_rdata != 0);

  // Abort in mid-search with another request queued
  cov_abort_search_queued :
  cover property (@(posedge clk_core) disable iff (!check_n)
      acq_abort && acq_busy && acq_searching && !acq_queue_empty);

  // Merge table: pending commit against each new kind
  cov_merge_idle_change :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_idle && new_change);

  cov_merge_idle_start :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_idle && new_start);

  cov_merge_idle_stop :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_idle && new_stop);

  cov_merge_active_change :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_active && new_change);

  cov_merge_active_start :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_active && new_start);

  cov_merge_active_stop :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_active && new_stop);

  cov_merge_change_change :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_change && new_change);

  cov_merge_change_start :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_change && new_start);

  cov_merge_change_stop :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_change && new_stop);

  cov_merge_start_change :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_start && new_change);

  cov_merge_start_start :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_start && new_start);

  cov_merge_start_stop :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_start && new_stop);

  cov_merge_stop_change :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_stop && new_change);

  cov_merge_stop_start :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_stop && new_start);

  cov_merge_stop_stop :
  cover property (@(posedge clk_core) disable iff (!check_n) deciding && row_stop && new_stop);

endmodule

bind kap_bbp kap_cover_chk #(
    .CHANNELS(CHANNELS)
) u_kap_cover_chk (
    .clk_core          (clk_core),
    .rst_core_n        (rst_core_n),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .corr_close_valid  (u_corr.u_next.valid_s4 && u_corr.u_next.close_s4),
    .corr_close_ch     (u_corr.u_next.ch_s4),
    .corr_ch_active    (corr_ch_active),
    .sched_decide      (u_loop.u_sched.decide),
    .sched_ch          (u_loop.u_sched.commit_ch),
    .sched_kind        (u_loop.u_sched.commit_kind),
    .sched_pending     (u_loop.u_sched.pending),
    .sched_pending_kind(u_loop.u_sched.pending_kind),
    .acq_abort         (u_acqseq.u_ctrl.acq_abort),
    .acq_busy          (u_acqseq.u_ctrl.acq_busy),
    .acq_searching     (|u_acqseq.u_ctrl.in_flight),
    .acq_queue_empty   (u_acqseq.u_regs.req_empty)
);
