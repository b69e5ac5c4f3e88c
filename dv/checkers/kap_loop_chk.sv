// Checks for the loop processor: commit scheduler, dump queue, records and
// loop updates

module kap_loop_sched_chk #(
    parameter CHANNELS = 64
) (
    clk_core,
    rst_core_n,
    host_commit_valid,
    host_stg,
    loop_commit_done,
    loop_commit_err,
    loop_seek_start,
    cgen_seek_done,
    busy,
    commit_ch,
    decide,
    shadow_wr_en,
    shadow_wr_seq,
    pending,
    seq,
    corr_land_valid,
    corr_land_ch,
    corr_inflight_valid,
    corr_inflight_ch
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic host_commit_valid;
  input logic [STG_W-1:0] host_stg;
  input logic loop_commit_done;
  input logic loop_commit_err;
  input logic loop_seek_start;
  input logic cgen_seek_done;
  input logic busy;
  input logic [KAP_CH_W-1:0] commit_ch;
  input logic decide;
  input logic shadow_wr_en;
  input logic [KAP_SEQ_W-1:0] shadow_wr_seq;
  input logic [CHANNELS-1:0] pending;
  input logic [CHANNELS*KAP_SEQ_W-1:0] seq;
  input logic corr_land_valid;
  input logic [KAP_CH_W-1:0] corr_land_ch;
  input logic [KAP_INFLIGHT-1:0] corr_inflight_valid;
  input logic [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;

  int unsigned since_commit;
  int unsigned since_seek;
  logic waiting;
  logic seeking;

  // Arguments, not module signals, so that assertions see sampled values
  function automatic logic in_flight(input logic [KAP_CH_W-1:0] channel,
                                     input logic [KAP_INFLIGHT-1:0] valid,
                                     input logic [KAP_INFLIGHT*KAP_CH_W-1:0] channels);
    in_flight = 1'b0;
    for (int slot = 0; slot < KAP_INFLIGHT; slot++) begin
      if (valid[slot] && (channels[slot*KAP_CH_W+:KAP_CH_W] == channel)) begin
        in_flight = 1'b1;
      end
    end
  endfunction

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  // Commit and seek ages
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      since_commit <= 0;
      since_seek <= 0;
      waiting <= 1'b0;
      seeking <= 1'b0;
    end else begin
      if (host_commit_valid) begin
        waiting <= 1'b1;
        since_commit <= 1;
      end else if (loop_commit_done) begin
        waiting <= 1'b0;
      end else if (waiting) begin
        since_commit <= since_commit + 1;
      end
      if (loop_seek_start) begin
        seeking <= 1'b1;
        since_seek <= 1;
      end else if (cgen_seek_done) begin
        seeking <= 1'b0;
      end else if (seeking) begin
        since_seek <= since_seek + 1;
      end
    end
  end

  // The worst case must fit the budget of the commit path
  initial begin
    if (KAP_LOOP_COMMIT_CYCLES_MAX > KAP_LOOP_COMMIT_CYCLES_LIMIT) begin
      $error("commit worst case %0d cycles exceeds %0d", KAP_LOOP_COMMIT_CYCLES_MAX,
             KAP_LOOP_COMMIT_CYCLES_LIMIT);
    end
  end

  a_known :
  assert property (@(posedge clk_core) reset_seen && rst_core_n |-> !$isunknown(
      {loop_commit_done, loop_commit_err, loop_seek_start, pending}
  ))
  else $error("commit control output unknown");

  a_done_bound :
  assert property (@(posedge clk_core) disable iff (!check_n)
      waiting && !loop_commit_done |-> since_commit < KAP_LOOP_COMMIT_CYCLES_MAX)
  else $error("commit not done within %0d cycles", KAP_LOOP_COMMIT_CYCLES_MAX);

  a_done_pulse :
  assert property (@(posedge clk_core) disable iff (!check_n)
      loop_commit_done |=> !loop_commit_done)
  else $error("commit done longer than one cycle");

  a_err_with_done :
  assert property (@(posedge clk_core) disable iff (!check_n)
      loop_commit_err |-> loop_commit_done)
  else $error("commit error without done");

  a_done_needs_commit :
  assert property (@(posedge clk_core) disable iff (!check_n) loop_commit_done |-> waiting)
  else $error("commit done without a commit");

  // The host holds one commit at a time and keeps the staging registers
  a_one_commit :
  assert property (@(posedge clk_core) disable iff (!check_n) host_commit_valid |-> !busy)
  else $error("commit while the scheduler is busy");

  a_stg_stable :
  assert property (@(posedge clk_core) disable iff (!check_n)
      busy && !loop_commit_done |=> $stable(
      host_stg
  ) || loop_commit_done)
  else $error("staging changed during a commit");

  a_seek_budget :
  assert property (@(posedge clk_core) disable iff (!check_n)
      seeking && !cgen_seek_done |-> since_seek < KAP_LOOP_SEEK_BUDGET)
  else $error("seek ran past its %0d-cycle budget", KAP_LOOP_SEEK_BUDGET);

  a_decide_not_in_flight :
  assert property (@(posedge clk_core) disable iff (!check_n) decide |-> !in_flight(
      commit_ch, corr_inflight_valid, corr_inflight_ch
  ))
  else $error("commit decided while channel %0d is in flight", commit_ch);

  a_shadow_write_sets_pending :
  assert property (@(posedge clk_core) disable iff (!check_n) shadow_wr_en |=> pending[$past(
      commit_ch
  )] && (seq[$past(
      commit_ch
  )*KAP_SEQ_W+:KAP_SEQ_W] == $past(
      shadow_wr_seq
  )) && loop_commit_done && !loop_commit_err)
  else $error("shadow write without pending flag and sequence number");

  a_shadow_write_in_decision :
  assert property (@(posedge clk_core) disable iff (!check_n) shadow_wr_en |-> decide)
  else $error("shadow write outside a decision cycle");

  a_land_in_range :
  assert property (@(posedge clk_core) disable iff (!check_n)
      corr_land_valid |-> ({1'b0, corr_land_ch} < (KAP_CH_W + 1)'(CHANNELS)))
  else $error("landing on channel %0d out of range", corr_land_ch);

  c_wait_in_flight :
  cover property (@(posedge clk_core) disable iff (!check_n) busy && in_flight(
      commit_ch, corr_inflight_valid, corr_inflight_ch
  ) ##1 decide);

  c_set_and_land :
  cover property (@(posedge clk_core) disable iff (!check_n) shadow_wr_en && corr_land_valid);

endmodule

module kap_loop_dq_chk (
    clk_core,
    rst_core_n,
    corr_dump_valid,
    loop_dq_full,
    loop_dq_pop,
    loop_dq_empty,
    push,
    level
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic corr_dump_valid;
  input logic loop_dq_full;
  input logic loop_dq_pop;
  input logic loop_dq_empty;
  input logic push;
  input logic [KAP_LOOP_DQ_ADDR_W:0] level;

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  a_known :
  assert property (@(posedge clk_core) reset_seen && rst_core_n |-> !$isunknown({loop_dq_full, loop_dq_empty}))
  else $error("dump queue flags unknown");

  a_level :
  assert property (@(posedge clk_core) disable iff (!check_n) level <= KAP_LOOP_DQ_DEPTH)
  else $error("dump queue level %0d past its depth", level);

  a_no_overflow :
  assert property (@(posedge clk_core) disable iff (!check_n) push |-> !loop_dq_full)
  else $error("dump queue written while full");

  a_full_level :
  assert property (@(posedge clk_core) disable iff (!check_n)
      loop_dq_full == (level == KAP_LOOP_DQ_DEPTH))
  else $error("dump queue full flag does not match its level");

  a_pop_not_empty :
  assert property (@(posedge clk_core) disable iff (!check_n) loop_dq_pop |-> !loop_dq_empty)
  else $error("dump queue popped while empty");

  c_full :
  cover property (@(posedge clk_core) disable iff (!check_n) loop_dq_full);

  c_drop :
  cover property (@(posedge clk_core) disable iff (!check_n) corr_dump_valid && loop_dq_full);

endmodule

module kap_loop_rec_chk (
    clk_core,
    rst_core_n,
    loop_rec_valid,
    loop_rec_last
);

  `include "kap_defs.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic loop_rec_valid;
  input logic loop_rec_last;

  int unsigned beats;

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  // Beats of the record in progress
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      beats <= 0;
    end else if (loop_rec_valid) begin
      beats <= loop_rec_last ? 0 : beats + 1;
    end
  end

  a_known :
  assert property (@(posedge clk_core) reset_seen && rst_core_n |-> !$isunknown({loop_rec_valid, loop_rec_last}))
  else $error("record valid or last unknown");

  a_last_on_eighth :
  assert property (@(posedge clk_core) disable iff (!check_n)
      loop_rec_valid |-> (loop_rec_last == (beats == REC_BEATS - 1)))
  else $error("record last on beat %0d", beats);

  a_no_gap :
  assert property (@(posedge clk_core) disable iff (!check_n)
      loop_rec_valid && !loop_rec_last |=> loop_rec_valid)
  else $error("record beats not back to back");

  a_last_with_valid :
  assert property (@(posedge clk_core) disable iff (!check_n) loop_rec_last |-> loop_rec_valid)
  else $error("record last without valid");

  c_back_to_back :
  cover property (@(posedge clk_core) disable iff (!check_n) loop_rec_last ##1 loop_rec_valid);

endmodule

module kap_loop_chk (
    clk_core,
    rst_core_n,
    loop_upd_wr,
    loop_upd_ch,
    corr_inflight_valid,
    corr_inflight_ch,
    loop_evt_lock_change
);

  `include "kap_defs.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic loop_upd_wr;
  input logic [KAP_CH_W-1:0] loop_upd_ch;
  input logic [KAP_INFLIGHT-1:0] corr_inflight_valid;
  input logic [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;
  input logic loop_evt_lock_change;

  // Arguments, not module signals, so that assertions see sampled values
  function automatic logic in_flight(input logic [KAP_CH_W-1:0] channel,
                                     input logic [KAP_INFLIGHT-1:0] valid,
                                     input logic [KAP_INFLIGHT*KAP_CH_W-1:0] channels);
    in_flight = 1'b0;
    for (int slot = 0; slot < KAP_INFLIGHT; slot++) begin
      if (valid[slot] && (channels[slot*KAP_CH_W+:KAP_CH_W] == channel)) begin
        in_flight = 1'b1;
      end
    end
  endfunction

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  a_known :
  assert property (@(posedge clk_core) reset_seen && rst_core_n |-> !$isunknown(
      {loop_upd_wr, loop_evt_lock_change}
  ))
  else $error("loop update or lock event unknown");

  a_update_not_in_flight :
  assert property (@(posedge clk_core) disable iff (!check_n) loop_upd_wr |-> !in_flight(
      loop_upd_ch, corr_inflight_valid, corr_inflight_ch
  ))
  else $error("loop update written to channel %0d in flight", loop_upd_ch);

  c_update :
  cover property (@(posedge clk_core) disable iff (!check_n) loop_upd_wr);

endmodule

module kap_loop_proc_chk #(
    parameter CHANNELS = 64
) (
    clk_core,
    rst_core_n,
    loop_dq_pop,
    idle,
    d_ch,
    loop_upd_wr,
    loop_upd_data,
    loop_rec_start,
    loop_rec_busy
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic loop_dq_pop;
  input logic idle;
  input logic [KAP_CH_W-1:0] d_ch;
  input logic loop_upd_wr;
  input logic [LUPD_W-1:0] loop_upd_data;
  input logic loop_rec_start;
  input logic loop_rec_busy;

  int unsigned since_pop;
  logic updated;

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  // Age of the dump in hand, and whether its update went out
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      since_pop <= 0;
      updated   <= 1'b0;
    end else begin
      if (loop_dq_pop) begin
        since_pop <= 1;
        updated   <= 1'b0;
      end else if (!idle) begin
        since_pop <= since_pop + 1;
      end
      if (loop_upd_wr) begin
        updated <= 1'b1;
      end
    end
  end

  a_dump_bound :
  assert property (@(posedge clk_core) disable iff (!check_n)
      !idle |-> since_pop <= KAP_LOOP_DUMP_CYCLES_MAX)
  else $error("dump took more than %0d cycles", KAP_LOOP_DUMP_CYCLES_MAX);

  a_channel_in_range :
  assert property (@(posedge clk_core) disable iff (!check_n)
      loop_rec_start |-> ({1'b0, d_ch} < (KAP_CH_W + 1)'(CHANNELS)))
  else $error("dump for channel %0d out of range", d_ch);

  a_one_update :
  assert property (@(posedge clk_core) disable iff (!check_n) loop_upd_wr |-> !updated)
  else $error("two loop updates from one dump");

  a_update_before_record :
  assert property (@(posedge clk_core) disable iff (!check_n)
      loop_upd_wr |-> !loop_rec_busy && !loop_rec_start)
  else $error("loop update after the record started");

  a_update_increment :
  assert property (@(posedge clk_core) disable iff (!check_n)
      loop_upd_wr |-> (loop_upd_data[LU_CODE_INC_LSB+:32] >= KAP_CODE_INC_MIN) &&
      (loop_upd_data[LU_CODE_INC_LSB+:32] < KAP_CODE_INC_LIMIT))
  else $error("loop update increment %h out of range", loop_upd_data[LU_CODE_INC_LSB+:32]);

  c_update_waits :
  cover property (@(posedge clk_core) disable iff (!check_n) !idle && since_pop > 200);

endmodule
