// Proved commit lifetime of the scheduler with the correlator, as concurrent
// assertions for simulation of the top level
module kap_formal_commit_chk #(
    parameter CHANNELS = 64
) (
    clk_core,
    rst_core_n,
    decide_write,
    decide_cancel,
    commit_ch,
    next_seq,
    corr_land_valid,
    corr_land_ch,
    corr_land_seq
);

  `include "kap_defs.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic decide_write;
  input logic decide_cancel;
  input logic [KAP_CH_W-1:0] commit_ch;
  input logic [KAP_SEQ_W-1:0] next_seq;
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

  // Every accepted commit is followed to its landing, which must carry its
  // sequence number, and after it until the next decision on its channel
  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      wire [KAP_CH_W-1:0] index = channel;
      wire written = decide_write && (commit_ch == index);
      wire cancelled = decide_cancel && (commit_ch == index);
      wire land = corr_land_valid && (corr_land_ch == index);
      logic [KAP_SEQ_W-1:0] recorded;
      logic [1:0] life;

      always_ff @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          recorded <= '0;
          life <= LIFE_NONE;
        end else if (written) begin
          recorded <= next_seq;
          life <= LIFE_PENDING;
        end else if (cancelled) begin
          life <= LIFE_NONE;
        end else if ((life == LIFE_PENDING) && land) begin
          life <= LIFE_LANDED;
        end
      end

      a_track_land_seq :
      assert property (@(posedge clk_core) disable iff (!check_n)
          life == LIFE_PENDING && land |-> corr_land_seq == recorded)
      else
        $error(
            "channel %0d landed sequence number %0d while %0d was pending",
            channel,
            $sampled(
                corr_land_seq
            ),
            $sampled(
                recorded
            )
        );

      a_track_once :
      assert property (@(posedge clk_core) disable iff (!check_n) life == LIFE_LANDED |-> !land)
      else $error("commit %0d on channel %0d landed twice", $sampled(recorded), channel);

      c_track_landed :
      cover property (@(posedge clk_core) disable iff (!check_n)
          life == LIFE_PENDING && land ##1 life == LIFE_LANDED);
    end
  endgenerate

endmodule
