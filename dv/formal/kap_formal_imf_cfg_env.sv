// Proof harness for the configuration crossing: kap_imf_cfg_core and its kap_imf_xfer
module kap_formal_imf_cfg_env #(
    parameter FREE_W       = 3,
    parameter EAGER        = 0,
    parameter SAMPLE_RESET = 0,
    parameter ROUNDS       = 10,
    parameter APPLY_ROUNDS = 14,
    parameter CORE_EDGES   = 0
) (
    input wire              clk,
    input wire              core_tick,
    input wire              sample_tick,
    input wire              apply,
    input wire [FREE_W-1:0] apply_bits,
    input wire              step,
    input wire              sample_reset
);

  `include "kap_imf.vh"

  reg clk_core = 1'b0;
  reg clk_sample = 1'b0;
  reg rst_core_n = 1'b0;
  reg side_rst_n = 1'b0;

  // The two clocks toggle on proof-clock edges when their tick is set, so they
  // run at any ratio, or with CORE_EDGES the core clock rises at least that
  // often between two sample clock edges. Both sides leave reset after the
  // first cycle. With SAMPLE_RESET the sample side reset asserts at any cycle
  // after that and releases at the second sample clock edge after its
  // request ends, as from the reset synchronizer.
  reg [1:0] reset_edges = 2'd0;
  reg [1:0] core_edges = 2'd0;

  always @(posedge clk) begin
    clk_core   <= clk_core ^ core_tick;
    clk_sample <= clk_sample ^ sample_tick;
    rst_core_n <= 1'b1;
    if (SAMPLE_RESET == 0) begin
      side_rst_n <= 1'b1;
    end else if (sample_reset) begin
      side_rst_n  <= 1'b0;
      reset_edges <= 2'd0;
    end else if (!side_rst_n && sample_tick && !clk_sample) begin
      side_rst_n  <= (reset_edges != 2'd0);
      reset_edges <= 2'd1;
    end
    if (sample_tick && !clk_sample) begin
      core_edges <= 2'd0;
    end else if (core_tick && !clk_core && (core_edges != 2'd3)) begin
      core_edges <= core_edges + 1'b1;
    end
  end

  always @* begin
    if (sample_tick && !clk_sample) begin
      assume (core_edges >= CORE_EDGES);
    end
  end

  wire core_rise = core_tick && !clk_core;
  wire sample_rise = sample_tick && !clk_sample;

  // Host: an apply pulse with its new set, both from core flops. The solver
  // chooses the low FREE_W bits of each set and the other bits keep their
  // reset values. The crossing carries only those bits (kap_imf_xfer at
  // WIDTH = FREE_W), because it treats every bit alike.
  localparam [FREE_W-1:0] RESET_BITS = IMF_CFG_RESET[FREE_W-1:0];

  reg host_imf_apply = 1'b0;
  reg [FREE_W-1:0] set_bits = RESET_BITS;
  wire [IMF_CFG_W-1:0] host_imf_set = {IMF_CFG_RESET[IMF_CFG_W-1:FREE_W], set_bits};

  always @(posedge clk) begin
    if (core_rise) begin
      host_imf_apply <= apply;
      if (apply) begin
        set_bits <= apply_bits;
      end
    end
  end

  // Crossing
  wire cfg_send;
  wire [IMF_CFG_W-1:0] cfg_send_data;
  wire cfg_idle;
  wire cfg_pending;
  wire [FREE_W-1:0] cfg_data;
  wire imf_busy;
  reg loaded = 1'b0;
  wire cfg_take = cfg_pending && (step || (EAGER != 0));

  kap_imf_cfg_core u_cfg_core (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .host_imf_apply(host_imf_apply),
      .host_imf_set  (host_imf_set),
      .loaded        (loaded),
      .src_idle      (cfg_idle),
      .src_send      (cfg_send),
      .src_data      (cfg_send_data),
      .imf_busy      (imf_busy)
  );

  kap_imf_xfer #(
      .WIDTH(FREE_W)
  ) u_cfg_xfer (
      .src_clk    (clk_core),
      .src_rst_n  (rst_core_n),
      .src_send   (cfg_send),
      .src_data   (cfg_send_data[FREE_W-1:0]),
      .src_idle   (cfg_idle),
      .dst_clk    (clk_sample),
      .dst_rst_n  (side_rst_n),
      .dst_pending(cfg_pending),
      .dst_data   (cfg_data),
      .dst_take   (cfg_take)
  );

  // Sample side: a load at a step while a request is pending, the loaded level
  // and the set in effect, which is the reset set after a sample side reset
  wire sent = core_rise && cfg_send && cfg_idle;
  wire taken = sample_rise && side_rst_n && cfg_take;
  reg [FREE_W-1:0] active = RESET_BITS;
  reg lost = 1'b0;

  always @(posedge clk) begin
    if (!side_rst_n && loaded) begin
      lost <= 1'b1;
    end
    if (!side_rst_n) begin
      loaded <= 1'b0;
      active <= RESET_BITS;
    end else if (taken) begin
      loaded <= 1'b1;
      active <= cfg_data;
    end
  end

  // The bundle as the sample side saw it at its last clock edge. A load must
  // find it unchanged, or the sample side flops could catch it in motion.
  reg [FREE_W-1:0] seen_data = RESET_BITS;

  always @(posedge clk) begin
    if (sample_rise) begin
      seen_data <= cfg_data;
    end
  end

  // The set each transfer started with, and the last set applied
  reg [FREE_W-1:0] started = RESET_BITS;
  reg [FREE_W-1:0] applied = RESET_BITS;

  always @(posedge clk) begin
    if (sent) begin
      started <= cfg_send_data[FREE_W-1:0];
    end
    if (core_rise && host_imf_apply) begin
      applied <= set_bits;
    end
  end

  // Rounds since the last send, and since the last apply or sample side reset:
  // a round ends at the first proof cycle by which both clocks have risen since
  // the last round ended
  reg core_seen = 1'b0;
  reg sample_seen = 1'b0;
  reg [4:0] send_rounds = 5'd0;
  reg [5:0] apply_rounds = 6'd0;
  wire round_end = (core_seen || core_rise) && (sample_seen || sample_rise);

  always @(posedge clk) begin
    core_seen   <= !round_end && (core_seen || core_rise);
    sample_seen <= !round_end && (sample_seen || sample_rise);
    if (sent) begin
      send_rounds <= 5'd0;
    end else if (round_end && (send_rounds != 5'd31)) begin
      send_rounds <= send_rounds + 1'b1;
    end
    if ((core_rise && host_imf_apply) || !side_rst_n) begin
      apply_rounds <= 6'd0;
    end else if (round_end && (apply_rounds != 6'd63)) begin
      apply_rounds <= apply_rounds + 1'b1;
    end
  end

  // The crossing at rest: no apply waiting, no transfer in flight, nothing
  // pending at the sample side and, with sample resets, the loaded level
  // settled high on both sides
  wire at_rest = !u_cfg_core.apply_pending && cfg_idle && !cfg_pending &&
      ((SAMPLE_RESET == 0) || (loaded && u_cfg_core.loaded_sync));

  // Properties
  always @* begin
    if (taken) begin
      a_take_whole : assert (cfg_data == started);
      a_take_settled : assert (cfg_data == seen_data);
    end
    if (!cfg_idle) begin
      a_bundle_held : assert (cfg_data == started);
    end
    if (at_rest) begin
      a_rest_latest : assert (active == applied);
    end
    if (!imf_busy && ((SAMPLE_RESET == 0) || loaded)) begin
      a_not_busy_latest : assert (active == applied);
    end
    if ((SAMPLE_RESET == 0) && (EAGER != 0)) begin
      a_done_in_rounds : assert (cfg_idle || (send_rounds <= ROUNDS));
    end
    if (EAGER != 0) begin
      a_apply_in_rounds : assert ((active == applied) || (apply_rounds <= APPLY_ROUNDS));
    end
  end

  // Reachability
  always @* begin
    if (rst_core_n) begin
      c_apply_loaded : cover (taken && (cfg_data != RESET_BITS) && (cfg_data == applied));
      c_apply_in_flight : cover (core_rise && host_imf_apply && !cfg_idle && loaded);
      c_rest_after_two : cover (at_rest && (active != RESET_BITS) && (started != RESET_BITS));
      if (SAMPLE_RESET != 0) begin
        c_resend : cover (sent && !u_cfg_core.apply_pending && lost && (applied != RESET_BITS));
      end
    end
  end

endmodule
