// Invariants of the correlator bank: pass budget and hazards, and dump count
// and length per channel

module kap_corr_chk #(
    parameter CHANNELS = 64
) (
    clk_core,
    rst_core_n,
    accept,
    busy,
    last_issue,
    corr_blk_ready,
    word_rd_en,
    word_rd_ch,
    valid_s0,
    ch_s0,
    valid_pipe,
    ch_pipe,
    loop_upd_wr,
    loop_upd_ch,
    loop_upd_data,
    corr_inflight_valid,
    corr_inflight_ch,
    corr_land_valid,
    corr_land_ch,
    corr_land_late,
    corr_ch_active,
    corr_evt_loop_late,
    corr_evt_start_late,
    corr_dump_valid,
    corr_evt_dump_drop,
    loop_dq_full
);

  `include "kap_defs.vh"
  `include "kap_corr.vh"

  localparam int PassLen = (CHANNELS > CORR_PIPE_DEPTH) ? CHANNELS : CORR_PIPE_DEPTH;
  localparam int PassBudget = (CHANNELS + 8 > CORR_PIPE_DEPTH) ? CHANNELS + 8 : CORR_PIPE_DEPTH;
  localparam int WordWriteStage = 4;

  input logic clk_core;
  input logic rst_core_n;
  input logic accept;
  input logic busy;
  input logic last_issue;
  input logic corr_blk_ready;
  input logic word_rd_en;
  input logic [KAP_CH_W-1:0] word_rd_ch;
  input logic valid_s0;
  input logic [KAP_CH_W-1:0] ch_s0;
  input logic [CORR_PIPE_DEPTH-1:1] valid_pipe;
  input logic [(CORR_PIPE_DEPTH-1)*KAP_CH_W-1:0] ch_pipe;
  input logic loop_upd_wr;
  input logic [KAP_CH_W-1:0] loop_upd_ch;
  input logic [LUPD_W-1:0] loop_upd_data;
  input logic [KAP_INFLIGHT-1:0] corr_inflight_valid;
  input logic [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;
  input logic corr_land_valid;
  input logic [KAP_CH_W-1:0] corr_land_ch;
  input logic corr_land_late;
  input logic [CHANNELS-1:0] corr_ch_active;
  input logic corr_evt_loop_late;
  input logic corr_evt_start_late;
  input logic corr_dump_valid;
  input logic corr_evt_dump_drop;
  input logic loop_dq_full;

  bit loop_late_allowed;
  int unsigned issued;

  initial loop_late_allowed = $test$plusargs("KAP_CORR_LOOP_LATE_OK");

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  // Slots issued in the current pass
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      issued <= 0;
    end else if (accept) begin
      issued <= 0;
    end else if (busy) begin
      issued <= issued + 1;
    end
  end

  // Everything a property function reads comes in as an argument, so that it
  // sees the sampled values

  // A channel in stages 1 to 9 still has a write-back to come
  function automatic bit in_pipeline(input logic [KAP_CH_W-1:0] ch,
                                     input logic [CORR_PIPE_DEPTH-1:1] valid,
                                     input logic [(CORR_PIPE_DEPTH-1)*KAP_CH_W-1:0] chs);
    for (int stage = 1; stage < CORR_PIPE_DEPTH; stage++) begin
      if (valid[stage] && chs[(stage-1)*KAP_CH_W+:KAP_CH_W] == ch) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A channel in stages 1 to 4 still has its word to write back. A read in the
  // cycle of that write would return the old word.
  function automatic bit word_pending(input logic [KAP_CH_W-1:0] ch,
                                      input logic [CORR_PIPE_DEPTH-1:1] valid,
                                      input logic [(CORR_PIPE_DEPTH-1)*KAP_CH_W-1:0] chs);
    for (int stage = 1; stage <= WordWriteStage; stage++) begin
      if (valid[stage] && chs[(stage-1)*KAP_CH_W+:KAP_CH_W] == ch) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit in_flight(input logic [KAP_CH_W-1:0] ch,
                                   input logic [KAP_INFLIGHT-1:0] valid,
                                   input logic [KAP_INFLIGHT*KAP_CH_W-1:0] chs);
    for (int stage = 0; stage < KAP_INFLIGHT; stage++) begin
      if (valid[stage] && chs[stage*KAP_CH_W+:KAP_CH_W] == ch) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pass
  a_budget_static :
  assert property (@(posedge clk_core) reset_seen |-> PassLen <= PassBudget)
  else $error("kap_corr: pass of %0d slots over its budget of %0d", PassLen, PassBudget);

  a_pass_length :
  assert property (@(posedge clk_core) disable iff (!check_n)
      busy |-> issued < PassLen && (last_issue == (issued == PassLen - 1)))
  else $error("kap_corr: pass ran past %0d slots", PassLen);

  a_ready_in_budget :
  assert property (@(posedge clk_core) disable iff (!check_n) accept |-> ##PassLen last_issue)
  else $error("kap_corr: pass did not end %0d cycles after its block", PassLen);

  a_ready_flop :
  assert property (@(posedge clk_core) disable iff (!check_n)
      corr_blk_ready == (!busy || last_issue))
  else $error("kap_corr: block ready out of step with the pass");

  a_slot_channel :
  assert property (@(posedge clk_core) disable iff (!check_n)
      valid_s0 |-> int'(ch_s0) < CHANNELS && int'(ch_s0) == issued)
  else $error("kap_corr: slot %0d issues channel %0d", issued, ch_s0);

  // Hazards
  a_read_after_write_back :
  assert property (@(posedge clk_core) disable iff (!check_n) valid_s0 |-> !in_pipeline(
      ch_s0, valid_pipe, ch_pipe
  ))
  else $error("kap_corr: channel %0d read before its write-back", ch_s0);

  a_word_read_ahead :
  assert property (@(posedge clk_core) disable iff (!check_n) ##1 valid_s0 == $past(
      word_rd_en
  ) && (!valid_s0 || ch_s0 == $past(
      word_rd_ch
  )))
  else $error("kap_corr: word read a cycle ahead does not match slot %0d", $sampled(ch_s0));

  a_word_read_after_write_back :
  assert property (@(posedge clk_core) disable iff (!check_n) word_rd_en |-> !word_pending(
      word_rd_ch, valid_pipe, ch_pipe
  ))
  else $error("kap_corr: word of channel %0d read before its write-back", $sampled(word_rd_ch));

  a_update_not_in_flight :
  assert property (@(posedge clk_core) disable iff (!check_n) loop_upd_wr |-> !in_flight(
      loop_upd_ch, corr_inflight_valid, corr_inflight_ch
  ))
  else $error("kap_corr: loop update written to in-flight channel %0d", loop_upd_ch);

  a_update_limits :
  assert property (@(posedge clk_core) disable iff (!check_n)
      loop_upd_wr |-> loop_upd_data[LU_CODE_INC_LSB+:32] < KAP_CODE_INC_LIMIT)
  else $error("kap_corr: loop update with a code increment of two chips a block or more");

  a_inflight_prefix :
  assert property (@(posedge clk_core) disable iff (!check_n)
      corr_inflight_valid[KAP_INFLIGHT-1:CORR_INFLIGHT_STAGES] == '0)
  else $error("kap_corr: in-flight entry past stage %0d", CORR_INFLIGHT_STAGES - 1);

  // Landings and events
  a_land_in_flight :
  assert property (@(posedge clk_core) disable iff (!check_n) corr_land_valid |-> in_flight(
      corr_land_ch, corr_inflight_valid, corr_inflight_ch
  ))
  else $error("kap_corr: landing on channel %0d outside its slot", corr_land_ch);

  a_start_late_is_landing :
  assert property (@(posedge clk_core) disable iff (!check_n)
      corr_evt_start_late == (corr_land_valid && corr_land_late))
  else $error("kap_corr: START_LATE without a late landing");

  a_loop_late_silent :
  assert property (@(posedge clk_core) disable iff (!check_n)
      !loop_late_allowed |-> !corr_evt_loop_late)
  else $error("kap_corr: LOOP_LATE raised");

  a_dump_or_drop :
  assert property (@(posedge clk_core) disable iff (!check_n)
      !(corr_dump_valid && corr_evt_dump_drop) && (!corr_evt_dump_drop || loop_dq_full) &&
      (!corr_dump_valid || !loop_dq_full))
  else $error("kap_corr: dump pushed and dropped together, or against the queue state");

  a_known :
  assert property (@(posedge clk_core) disable iff (!check_n) !$isunknown(
      {
        corr_land_valid,
        corr_dump_valid,
        corr_evt_dump_drop,
        corr_evt_loop_late,
        corr_evt_start_late,
        corr_inflight_valid,
        corr_ch_active
      }
  ))
  else $error("kap_corr: control output unknown");

  c_back_to_back :
  cover property (@(posedge clk_core) disable iff (!check_n) last_issue && accept);

  c_loop_late :
  cover property (@(posedge clk_core) disable iff (!check_n) corr_evt_loop_late);

endmodule

module kap_corr_next_chk #(
    parameter HAS_GLONASS = 1
) (
    clk_core,
    rst_core_n,
    valid_s4,
    ch_s4,
    count_s4,
    active_s4,
    start_s4,
    word_s4,
    phase_s4,
    close_s4,
    close_start_s4,
    close_lane_s4,
    event_lane_s4,
    mask_close_s4,
    mask_open_s4,
    dump_meta_s4
);

  `include "kap_defs.vh"
  `include "kap_corr.vh"

  localparam longint unsigned ChipOne = 64'd1 << CORR_FRAC_W;

  input logic clk_core;
  input logic rst_core_n;
  input logic valid_s4;
  input logic [KAP_CH_W-1:0] ch_s4;
  input logic [KAP_COUNT_W-4:0] count_s4;
  input logic active_s4;
  input logic start_s4;
  input logic [CW_W-1:0] word_s4;
  input logic [CORR_POINTS*CORR_PHASE_W-1:0] phase_s4;
  input logic close_s4;
  input logic close_start_s4;
  input logic [CORR_LANE_W-1:0] close_lane_s4;
  input logic [CORR_LANE_W-1:0] event_lane_s4;
  input logic [KAP_LANES-1:0] mask_close_s4;
  input logic [KAP_LANES-1:0] mask_open_s4;
  input logic [DP_P_I_LSB-1:0] dump_meta_s4;

  longint unsigned open_samples[KAP_MAX_CHANNELS];
  longint unsigned boundary[KAP_MAX_CHANNELS];
  bit boundary_known[KAP_MAX_CHANNELS];

  // Epoch of an active channel, from its word: the first lane whose code
  // phase reaches chip L, or none
  function automatic int epoch_lane(input logic [CW_W-1:0] word);
    longint unsigned length;
    longint unsigned phase;
    length = ((HAS_GLONASS != 0) && word[CW_MODE_BIT]) ? 511 : 1023;
    for (int lane = 0; lane < KAP_LANES; lane++) begin
      phase = longint'(word[CW_CHIP_LSB+:KAP_CHIP_W]) * ChipOne +
          longint'(word[CW_FRAC_LSB+:CORR_FRAC_W]) +
          longint'(lane) * longint'(word[CW_INC_LSB+:CORR_WORD_W]);
      if (phase >= length * ChipOne) return lane;
    end
    return -1;
  endfunction

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  a_phase_range :
  assert property (@(posedge clk_core) disable iff (!check_n)
      valid_s4 && (active_s4 || start_s4) |->
      phase_s4[KAP_LANES*CORR_PHASE_W+CORR_PHASE_W-1] == 1'b0)
  else $error("kap_corr: lane phase of channel %0d beyond two chips", ch_s4);

  a_one_dump_per_epoch :
  assert property (@(posedge clk_core) disable iff (!check_n)
      valid_s4 && active_s4 |->
      (close_s4 == (epoch_lane(
      word_s4
  ) >= 0)) && (!close_s4 || int'(close_lane_s4) == epoch_lane(
      word_s4
  )))
  else
    $error(
        "kap_corr: channel %0d dump %0b at lane %0d, epoch at lane %0d",
        ch_s4,
        close_s4,
        close_lane_s4,
        epoch_lane(
            word_s4
        )
    );

  a_no_dump_idle :
  assert property (@(posedge clk_core) disable iff (!check_n)
      valid_s4 && !active_s4 && !start_s4 |-> !close_s4 && mask_open_s4 == '0)
  else $error("kap_corr: idle channel %0d accumulates", ch_s4);

  a_start_mask :
  assert property (@(posedge clk_core) disable iff (!check_n)
      valid_s4 && start_s4 |-> ((mask_close_s4 | mask_open_s4) ==
      (8'hFF << event_lane_s4[2:0])) && ((mask_close_s4 & mask_open_s4) == '0))
  else
    $error(
        "kap_corr: start of channel %0d at lane %0d routes lanes %b and %b",
        ch_s4,
        event_lane_s4,
        mask_close_s4,
        mask_open_s4
    );

  // Dump length: samples routed into a dump equal the samples from its start
  // or previous epoch to its epoch, unless a gap lies in between
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      for (int ch = 0; ch < KAP_MAX_CHANNELS; ch++) begin
        open_samples[ch] <= 0;
        boundary[ch] <= 0;
        boundary_known[ch] <= 1'b0;
      end
    end else if (valid_s4) begin
      automatic longint unsigned block = 64'({count_s4, 3'b000});
      automatic longint unsigned start_sample = block + 64'(event_lane_s4);
      automatic longint unsigned epoch_sample = 64'(dump_meta_s4[DP_EPOCH_COUNT_LSB+:KAP_COUNT_W]);
      automatic
      longint unsigned
      closed = (close_start_s4 ? 0 : open_samples[ch_s4]) + $countones(
          mask_close_s4
      );
      automatic longint unsigned from_sample = start_s4 ? start_sample : boundary[ch_s4];
      automatic bit known = start_s4 || boundary_known[ch_s4];

      if (close_s4 && known && !dump_meta_s4[DP_LOSS_BIT]) begin
        a_dump_length :
        assert (closed == epoch_sample - from_sample)
        else
          $error(
              "kap_corr: dump of channel %0d at %0d holds %0d samples, expected %0d",
              ch_s4,
              epoch_sample,
              closed,
              epoch_sample - from_sample
          );
      end
      open_samples[ch_s4] <= ((close_s4 || start_s4) ? 0 : open_samples[ch_s4]) + $countones(
          mask_open_s4
      );
      if (close_s4) begin
        boundary[ch_s4] <= epoch_sample;
        boundary_known[ch_s4] <= known;
      end else if (start_s4) begin
        boundary[ch_s4] <= start_sample;
        boundary_known[ch_s4] <= 1'b1;
      end
    end
  end

  c_start_epoch :
  cover property (@(posedge clk_core) disable iff (!check_n) valid_s4 && close_start_s4);

  c_epoch_lane0 :
  cover property (@(posedge clk_core) disable iff (!check_n)
      valid_s4 && close_s4 && close_lane_s4 == 0);

  c_epoch_lane7 :
  cover property (@(posedge clk_core) disable iff (!check_n)
      valid_s4 && close_s4 && close_lane_s4 == 7);

endmodule
