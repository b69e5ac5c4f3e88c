// Assertions for the acquisition front end and sequencer

// Block intake and resampler
module kap_acqfe_capture_chk (
    input logic clk_core,
    input logic rst_core_n,
    input logic sp_blk_acq_valid,
    input logic acqfe_blk_ready,
    input logic [47:0] sp_blk_count,
    input logic hold_full,
    input logic load
);

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  // The reset check waits one more edge, because the flops take the reset at the
  // first edge and show their reset value from the second
  logic settled = 1'b0;
  int unsigned waiting;

  always @(posedge clk_core) settled <= reset_seen;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) waiting <= 0;
    else if (sp_blk_acq_valid && !acqfe_blk_ready) waiting <= waiting + 1;
    else waiting <= 0;
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk_core) disable iff (!settled) !rst_core_n |-> !acqfe_blk_ready)
  else $error("acqfe: ready during reset");

  a_block_taken_soon :
  assert property (@(posedge clk_core) disable iff (!check_n) waiting <= 8)
  else $error("acqfe: a block waited %0d cycles", waiting);

  a_tag_multiple_of_8 :
  assert property (@(posedge clk_core) disable iff (!check_n)
      sp_blk_acq_valid |-> (sp_blk_count[2:0] == 3'd0))
  else $error("acqfe: block tag not a multiple of 8");

  a_load_from_hold :
  assert property (@(posedge clk_core) disable iff (!check_n) load |-> hold_full)
  else $error("acqfe: serializer loaded an empty holding register");

endmodule

// Ring, freeze and snapshot reads
module kap_acqfe_ring_chk (
    input logic clk_core,
    input logic rst_core_n,
    input logic frozen,
    input logic acq_hold,
    input logic ring_wr_en,
    input logic acq_rd_c_gnt,
    input logic acq_rd_f_gnt,
    input logic acq_rd_c_req,
    input logic acq_rd_f_req,
    input logic acq_ring_valid,
    input logic acq_ring_frozen,
    input logic acq_release,
    input logic [1:0] lane,
    input logic [6:0] seg_word,
    input logic [29:0] acq_snap_power
);

  localparam logic [29:0] POWER_MAX = 30'd671088640;

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  a_no_write_frozen :
  assert property (@(posedge clk_core) disable iff (!check_n) frozen |-> !ring_wr_en)
  else $error("ring: write while frozen");

  a_reads_frozen :
  assert property (@(posedge clk_core) disable iff (!check_n)
      (acq_rd_c_gnt || acq_rd_f_gnt) |-> frozen)
  else $error("ring: read of a ring that is not frozen");

  a_one_grant :
  assert property (@(posedge clk_core) disable iff (!check_n) !(acq_rd_c_gnt && acq_rd_f_gnt))
  else $error("ring: two reads granted in one cycle");

  // Each grant is its own property, because Verilator drops the disable
  // condition of a conjunction of implications
  a_grant_requested :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_rd_c_gnt |-> acq_rd_c_req)
  else $error("ring: grant without a request");

  a_fine_grant_requested :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_rd_f_gnt |-> acq_rd_f_req)
  else $error("ring: fine read granted without a request");

  a_freeze_held :
  assert property (@(posedge clk_core) disable iff (!check_n) $rose(frozen) |-> $past(acq_hold))
  else $error("ring: frozen without a hold");

  a_freeze_at_boundary :
  assert property (@(posedge clk_core) disable iff (!check_n) $rose(
      frozen
  ) |-> (lane == 2'd0) && (seg_word == 7'd0))
  else $error("ring: frozen away from a segment boundary");

  a_frozen_valid :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_ring_frozen |-> acq_ring_valid)
  else $error("ring: frozen snapshot not valid");

  a_release :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_release |-> $past(
      frozen
  ) && !$past(
      acq_hold
  ) && !frozen)
  else $error("ring: release without a dropped hold");

  a_power_bound :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_snap_power <= POWER_MAX)
  else $error("ring: snapshot power %0d out of range", acq_snap_power);

endmodule

// Coarse frame reader
module kap_acqfe_reader_chk (
    input logic clk_core,
    input logic rst_core_n,
    input logic acq_go,
    input logic acq_ready,
    input logic acq_post,
    input logic acq_post_ready,
    input logic st_busy,
    input logic buf_empty,
    input logic acq_rot_valid
);

  `include "kap_acq.vh"

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  a_go_when_ready :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_go |-> acq_ready)
  else $error("reader: go while not ready");

  a_post_when_ready :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_post |-> acq_post_ready)
  else $error("reader: descriptor posted while full");

  a_no_starve :
  assert property (@(posedge clk_core) disable iff (!check_n) st_busy |-> !buf_empty)
  else $error("reader: stream ran out of snapshot words");

  a_stream_latency :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_go |-> ##ACQ_SRC_LAT acq_rot_valid)
  else $error("reader: rotated stream late");

endmodule

// Request control and frame issue
module kap_acq_ctrl_chk (
    input logic clk_core,
    input logic rst_core_n,
    input logic go_fine,
    input logic go_cfft,
    input logic go_corr,
    input logic slot_free,
    input logic acqfe_rot_valid,
    input logic rep_valid_s3,
    input logic acq_fine_src_valid,
    input logic acqseq_rep_ready,
    input logic cgen_rep_valid,
    input logic [3:0] in_flight,
    input logic [3:0] flight_done,
    input logic acq_abort,
    input logic acq_busy,
    input logic acq_done,
    input logic acq_aborted,
    input logic [1:0] unfinished,
    input logic acq_res_push,
    input logic acq_result_idle,
    input logic fft_fwd_in_valid,
    input logic fft_fwd_in_first
);

  `include "kap_acq.vh"

  localparam int ABORT_LIMIT = 10000;

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  int unsigned abort_age;
  logic abort_pending;

  // Cycles since an abort of a running request
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      abort_pending <= 1'b0;
      abort_age <= 0;
    end else if (acq_done) begin
      abort_pending <= 1'b0;
      abort_age <= 0;
    end else if (acq_abort && acq_busy) begin
      abort_pending <= 1'b1;
    end else if (abort_pending) begin
      abort_age <= abort_age + 1;
    end
  end

  a_one_go :
  assert property (@(posedge clk_core) disable iff (!check_n) $onehot0({go_fine, go_cfft, go_corr}))
  else $error("ctrl: two frames issued in one cycle");

  a_go_in_free_slot :
  assert property (@(posedge clk_core) disable iff (!check_n)
      (go_fine || go_cfft || go_corr) |-> slot_free)
  else $error("ctrl: frame issued over another");

  a_one_source :
  assert property (@(posedge clk_core) disable iff (!check_n) $onehot0(
      {acqfe_rot_valid, rep_valid_s3, acq_fine_src_valid}
  ))
  else $error("ctrl: two sources drive the forward engine");

  a_corr_source :
  assert property (@(posedge clk_core) disable iff (!check_n)
      go_corr |-> ##ACQ_SRC_LAT acqfe_rot_valid [* 2048])
  else $error("ctrl: correlation frame source not aligned");

  a_code_source :
  assert property (@(posedge clk_core) disable iff (!check_n) go_cfft |-> ##ACQ_SRC_LAT rep_valid_s3 [* 2048])
  else $error("ctrl: code FFT source not aligned");

  a_fine_source :
  assert property (@(posedge clk_core) disable iff (!check_n)
      go_fine |-> ##ACQ_SRC_LAT acq_fine_src_valid [* 256])
  else $error("ctrl: fine frame source not aligned");

  a_first_with_valid :
  assert property (@(posedge clk_core) disable iff (!check_n) fft_fwd_in_first |-> fft_fwd_in_valid)
  else $error("ctrl: first sample without valid");

  a_replica_valid :
  assert property (@(posedge clk_core) disable iff (!check_n) acqseq_rep_ready |-> cgen_rep_valid)
  else $error("ctrl: replica taken while not valid");

  a_flight_no_underflow :
  assert property (@(posedge clk_core) disable iff (!check_n) flight_done <= in_flight)
  else $error("ctrl: more frames finished than issued");

  a_done_complete :
  assert property (@(posedge clk_core) disable iff (!check_n)
      acq_done |-> (in_flight == 4'd0) && (acq_aborted || (unfinished == 2'd0)))
  else $error("ctrl: request completed with frames or codes outstanding");

  a_abort_bound :
  assert property (@(posedge clk_core) disable iff (!check_n) abort_age < ABORT_LIMIT)
  else $error("ctrl: aborted request not complete after %0d cycles", ABORT_LIMIT);

  // A push in the cycle of the abort stands, but from the next cycle until its
  // completion the aborted request pushes nothing
  a_no_result_after_abort :
  assert property (@(posedge clk_core) disable iff (!check_n) abort_pending |-> !acq_res_push)
  else $error("ctrl: result pushed for an aborted request");

  c_abort_result_held :
  cover property (@(posedge clk_core) disable iff (!check_n)
      acq_abort && acq_busy && !acq_result_idle);

endmodule

// Non-coherent buffers
module kap_acq_ncoh_chk (
    input logic clk_core,
    input logic rst_core_n,
    input logic fft_inv_valid,
    input logic fft_inv_first,
    input logic head_first_ms,
    input logic head_last_ms,
    input logic peak_done,
    input logic code_close,
    input logic [1:0] free_buf,
    input logic best_valid,
    input logic [1:0] best_buf,
    input logic pub_valid,
    input logic [1:0] pub_buf,
    input logic valid_s0,
    input logic first_ms_s0,
    input logic [1:0] buf_s0,
    input logic valid_s4,
    input logic [1:0] buf_s4,
    input logic acq_pub_rd_en,
    input logic host_rd
);

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  // A bin's last frame is being tracked from its first sample to its peak
  logic tracking;
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) tracking <= 1'b0;
    else if (fft_inv_valid && fft_inv_first && head_last_ms) tracking <= 1'b1;
    else if (peak_done) tracking <= 1'b0;
  end

  a_bin_resolved :
  assert property (@(posedge clk_core) disable iff (!check_n)
      (fft_inv_valid && fft_inv_first && head_first_ms) |-> !tracking && !peak_done && !code_close)
  else $error("ncoh: bin started before the previous bin's peak was resolved");

  a_free_buffer :
  assert property (@(posedge clk_core) disable iff (!check_n)
      (fft_inv_valid && fft_inv_first && head_first_ms) |->
      !(best_valid && (free_buf == best_buf)) && !(pub_valid && (free_buf == pub_buf)))
  else $error("ncoh: bin started on a buffer in use");

  a_roles_distinct :
  assert property (@(posedge clk_core) disable iff (!check_n)
      (best_valid && pub_valid) |-> (best_buf != pub_buf))
  else $error("ncoh: best and published bins share a buffer");

  // The buffers have one port each, so the host reads only a published
  // buffer, and never one that the stream reads or writes
  a_host_published :
  assert property (@(posedge clk_core) disable iff (!check_n)
      host_rd |-> acq_pub_rd_en && pub_valid)
  else $error("ncoh: host read of a buffer while none is published");

  a_published_port :
  assert property (@(posedge clk_core) disable iff (!check_n)
      (host_rd && valid_s0 && !first_ms_s0) |-> (buf_s0 != pub_buf))
  else $error("ncoh: published read on the buffer being summed");

  a_published_write :
  assert property (@(posedge clk_core) disable iff (!check_n)
      (host_rd && valid_s4) |-> (buf_s4 != pub_buf))
  else $error("ncoh: published read on the buffer being written");

endmodule

// Per-code results
module kap_acq_result_chk (
    input logic clk_core,
    input logic rst_core_n,
    input logic acq_coarse_valid,
    input logic acq_abort,
    input logic hold_valid,
    input logic [2:0] state,
    input logic acq_res_push,
    input logic acq_res_full,
    input logic acq_fine_start,
    input logic acq_fine_busy
);

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  a_hold_free :
  assert property (@(posedge clk_core) disable iff (!check_n)
      (acq_coarse_valid && !acq_abort) |-> !hold_valid || (state == 3'd0))
  else $error("result: coarse result arrived with the holding register full");

  a_push_room :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_res_push |-> !acq_res_full)
  else $error("result: push into a full result queue");

  a_fine_idle :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_fine_start |-> !acq_fine_busy)
  else $error("result: fine stage started while busy");

endmodule

// Fine stage
module kap_acq_fine_chk (
    input logic clk_core,
    input logic rst_core_n,
    input logic acq_rd_gnt,
    input logic acq_rd_req,
    input logic acqseq_frep_ready,
    input logic cgen_frep_valid,
    input logic acq_frame_go,
    input logic acq_frame_ready
);

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  a_grant_requested :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_rd_gnt |-> acq_rd_req)
  else $error("fine: grant without a request");

  a_replica_valid :
  assert property (@(posedge clk_core) disable iff (!check_n) acqseq_frep_ready |-> cgen_frep_valid)
  else $error("fine: replica taken while not valid");

  a_go_ready :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_frame_go |-> acq_frame_ready)
  else $error("fine: frame issued before the dumps were complete");

endmodule

// Register port and request queue
module kap_acq_regs_chk (
    input logic clk_core,
    input logic rst_core_n,
    input logic host_acq_req,
    input logic [2:0] state,
    input logic acqseq_reg_ack,
    input logic push_ok,
    input logic req_full,
    input logic acq_req_pop,
    input logic req_empty
);

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  logic outstanding;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) outstanding <= 1'b0;
    else if (host_acq_req) outstanding <= 1'b1;
    else if (acqseq_reg_ack) outstanding <= 1'b0;
  end

  a_one_access :
  assert property (@(posedge clk_core) disable iff (!check_n)
      host_acq_req |-> !outstanding && (state == 3'd0))
  else $error("regs: access while another is served");

  a_ack_pulse :
  assert property (@(posedge clk_core) disable iff (!check_n) acqseq_reg_ack |=> !acqseq_reg_ack)
  else $error("regs: ack longer than one cycle");

  a_ack_requested :
  assert property (@(posedge clk_core) disable iff (!check_n) acqseq_reg_ack |-> outstanding)
  else $error("regs: ack without an access");

  a_push_room :
  assert property (@(posedge clk_core) disable iff (!check_n) push_ok |-> !req_full)
  else $error("regs: request pushed into a full queue");

  a_pop_present :
  assert property (@(posedge clk_core) disable iff (!check_n) acq_req_pop |-> !req_empty)
  else $error("regs: request popped from an empty queue");

endmodule
