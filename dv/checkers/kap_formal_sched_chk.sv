// Proved properties of the commit scheduler's pending flags, as concurrent
// assertions for simulation
module kap_formal_sched_chk #(
    parameter CHANNELS = 64
) (
    clk_core,
    rst_core_n,
    loop_commit_done,
    loop_commit_err,
    decide_write,
    decide_cancel,
    commit_ch,
    commit_kind,
    next_seq,
    pending,
    pending_kind,
    seq,
    corr_land_valid,
    corr_land_ch,
    corr_land_seq
);

  `include "kap_defs.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic loop_commit_done;
  input logic loop_commit_err;
  input logic decide_write;
  input logic decide_cancel;
  input logic [KAP_CH_W-1:0] commit_ch;
  input logic [KAP_KIND_W-1:0] commit_kind;
  input logic [KAP_SEQ_W-1:0] next_seq;
  input logic [CHANNELS-1:0] pending;
  input logic [CHANNELS*KAP_KIND_W-1:0] pending_kind;
  input logic [CHANNELS*KAP_SEQ_W-1:0] seq;
  input logic corr_land_valid;
  input logic [KAP_CH_W-1:0] corr_land_ch;
  input logic [KAP_SEQ_W-1:0] corr_land_seq;

  localparam LIFE_NONE = 2'd0;
  localparam LIFE_PENDING = 2'd1;
  localparam LIFE_LANDED = 2'd2;

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  // Each channel's flag against its own record of the last accepted commit
  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      wire [KAP_CH_W-1:0] index = channel;
      wire written = decide_write && (commit_ch == index);
      wire cancelled = decide_cancel && (commit_ch == index);
      wire [KAP_KIND_W-1:0] held_kind = pending_kind[channel*KAP_KIND_W+:KAP_KIND_W];
      logic [KAP_SEQ_W-1:0] recorded;
      wire landed = corr_land_valid && (corr_land_ch == index) && (corr_land_seq == recorded);

      always_ff @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          recorded <= '0;
        end else if (written) begin
          recorded <= next_seq;
        end
      end

      a_seq_next :
      assert property (@(posedge clk_core) disable iff (!check_n)
          written |-> next_seq == recorded + 1'b1)
      else
        $error(
            "commit on channel %0d took sequence number %0d after %0d", channel, next_seq, recorded
        );

      a_seq_recorded :
      assert property (@(posedge clk_core) disable iff (!check_n)
          seq[channel*KAP_SEQ_W+:KAP_SEQ_W] == recorded)
      else
        $error(
            "channel %0d holds sequence number %0d, not %0d",
            channel,
            seq[channel*KAP_SEQ_W+:KAP_SEQ_W],
            recorded
        );

      // The previous cycle, kept in flops rather than with $past so that
      // every simulator reads it the same way inside the generate loop
      logic last_pending;
      logic last_written;
      logic last_cleared;

      always_ff @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          last_pending <= 1'b0;
          last_written <= 1'b0;
          last_cleared <= 1'b0;
        end else begin
          last_pending <= pending[channel];
          last_written <= written;
          last_cleared <= landed || cancelled;
        end
      end

      a_pending_rise :
      assert property (@(posedge clk_core) disable iff (!check_n)
          pending[channel] && !last_pending |-> last_written)
      else $error("channel %0d went pending without an accepted commit", channel);

      a_pending_fall :
      assert property (@(posedge clk_core) disable iff (!check_n)
          !pending[channel] && last_pending |-> last_cleared)
      else $error("channel %0d cleared pending without its landing", channel);

      // Lifetime of the channel's last accepted commit. Landings here may
      // come from a testbench that sends stale sequence numbers on purpose, so
      // the checks that need the correlator's in-flight rule are in
      // kap_formal_commit_chk at the top level.
      logic [1:0] life;

      always_ff @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          life <= LIFE_NONE;
        end else if (written) begin
          life <= LIFE_PENDING;
        end else if (cancelled) begin
          life <= LIFE_NONE;
        end else if ((life == LIFE_PENDING) && landed) begin
          life <= LIFE_LANDED;
        end
      end

      a_track_pending :
      assert property (@(posedge clk_core) disable iff (!check_n)
          life == LIFE_PENDING |-> pending[channel])
      else $error("commit %0d on channel %0d lost before its landing", $sampled(recorded), channel);

      a_track_clear :
      assert property (@(posedge clk_core) disable iff (!check_n)
          life == LIFE_LANDED |-> !pending[channel])
      else
        $error(
            "commit %0d on channel %0d pending again after its landing", $sampled(recorded), channel
        );

      a_cancel_start :
      assert property (@(posedge clk_core) disable iff (!check_n)
          cancelled |-> pending[channel] && (commit_kind == KAP_KIND_STOP) &&
          ((held_kind == KAP_KIND_START) || (held_kind == KAP_KIND_START_HO)))
      else $error("channel %0d cancelled a commit that is not a pending start", channel);
    end
  endgenerate

  a_cancel_answered :
  assert property (@(posedge clk_core) disable iff (!check_n)
      decide_cancel |=> loop_commit_done && !loop_commit_err)
  else $error("cancelling stop not answered with OKAY");

endmodule
