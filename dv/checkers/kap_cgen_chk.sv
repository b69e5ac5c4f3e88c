// Handshake checks for the seek engine and the acquisition replica

module kap_cgen_seek_chk (
    clk_core,
    rst_core_n,
    cgen_seek_start,
    cgen_seek_busy,
    cgen_seek_done,
    cgen_seek_g1_state,
    cgen_seek_g2_state,
    cgen_seek_win,
    cgen_seek_nwin
);

  `include "kap_cgen.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic cgen_seek_start;
  input logic cgen_seek_busy;
  input logic cgen_seek_done;
  input logic [KAP_CGEN_REG_W-1:0] cgen_seek_g1_state;
  input logic [KAP_CGEN_REG_W-1:0] cgen_seek_g2_state;
  input logic [KAP_CGEN_WIN_W-1:0] cgen_seek_win;
  input logic [KAP_CGEN_NWIN_W-1:0] cgen_seek_nwin;

  int unsigned elapsed;
  logic accept;

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  assign accept = cgen_seek_start && !cgen_seek_busy;

  // Cycles since the accepted start
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      elapsed <= 0;
    end else if (accept) begin
      elapsed <= 1;
    end else if (cgen_seek_busy) begin
      elapsed <= elapsed + 1;
    end
  end

  a_known :
  assert property (@(posedge clk_core) reset_seen && rst_core_n |-> !$isunknown({cgen_seek_busy, cgen_seek_done}))
  else $error("seek busy or done unknown");

  a_busy_after_start :
  assert property (@(posedge clk_core) disable iff (!check_n) accept |=> cgen_seek_busy)
  else $error("seek start not accepted");

  a_done_pulse :
  assert property (@(posedge clk_core) disable iff (!check_n) cgen_seek_done |=> !cgen_seek_done)
  else $error("seek done longer than one cycle");

  a_done_after_busy :
  assert property (@(posedge clk_core) disable iff (!check_n)
      cgen_seek_done |-> !cgen_seek_busy && $past(
      cgen_seek_busy
  ))
  else $error("seek done without a request");

  a_busy_ends_in_done :
  assert property (@(posedge clk_core) disable iff (!check_n) $past(
      cgen_seek_busy
  ) && !cgen_seek_busy |-> cgen_seek_done)
  else $error("seek busy fell without done");

  a_latency :
  assert property (@(posedge clk_core) disable iff (!check_n)
      cgen_seek_busy |-> elapsed < KAP_CGEN_SEEK_LATENCY_MAX)
  else $error("seek ran past %0d cycles", KAP_CGEN_SEEK_LATENCY_MAX);

  a_result_held :
  assert property (@(posedge clk_core) disable iff (!check_n)
      !cgen_seek_busy && !cgen_seek_start |=>
      $stable(
      {cgen_seek_g1_state, cgen_seek_g2_state, cgen_seek_win, cgen_seek_nwin}
  ))
  else $error("seek result changed while idle");

  c_back_to_back :
  cover property (@(posedge clk_core) disable iff (!check_n) cgen_seek_done && cgen_seek_start);

  c_start_while_busy :
  cover property (@(posedge clk_core) disable iff (!check_n) cgen_seek_busy && cgen_seek_start);

endmodule

module kap_cgen_rep_chk (
    clk_core,
    rst_core_n,
    cgen_rep_start,
    cgen_rep_stop,
    cgen_rep_valid,
    cgen_rep_ready,
    cgen_rep_chip
);

  `include "kap_cgen.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic cgen_rep_start;
  input logic cgen_rep_stop;
  input logic cgen_rep_valid;
  input logic cgen_rep_ready;
  input logic cgen_rep_chip;

  // A start may wait for an abandoned seek and then run its own
  localparam int unsigned FirstSampleMax = 2 * KAP_CGEN_SEEK_LATENCY_MAX + 1;

  logic running;
  int unsigned waiting;

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  // Started and not stopped since
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      running <= 1'b0;
      waiting <= 0;
    end else if (cgen_rep_start) begin
      running <= 1'b1;
      waiting <= 1;
    end else if (cgen_rep_stop) begin
      running <= 1'b0;
      waiting <= 0;
    end else if (running && !cgen_rep_valid) begin
      waiting <= waiting + 1;
    end
  end

  a_known :
  assert property (@(posedge clk_core) reset_seen && rst_core_n |-> !$isunknown(cgen_rep_valid))
  else $error("replica valid unknown");

  a_chip_known :
  assert property (@(posedge clk_core) disable iff (!check_n) cgen_rep_valid |-> !$isunknown(
      cgen_rep_chip
  ))
  else $error("replica chip unknown while valid");

  a_hold :
  assert property (@(posedge clk_core) disable iff (!check_n)
      cgen_rep_valid && !cgen_rep_ready && !cgen_rep_start && !cgen_rep_stop |=>
      cgen_rep_valid && $stable(
      cgen_rep_chip
  ))
  else $error("replica sample withdrawn or changed before transfer");

  a_stop :
  assert property (@(posedge clk_core) disable iff (!check_n)
      cgen_rep_stop || cgen_rep_start |=> !cgen_rep_valid)
  else $error("replica valid after stop or restart");

  a_valid_needs_start :
  assert property (@(posedge clk_core) disable iff (!check_n) cgen_rep_valid |-> running)
  else $error("replica valid without a start");

  a_first_sample :
  assert property (@(posedge clk_core) disable iff (!check_n)
      running && !cgen_rep_valid |-> waiting <= FirstSampleMax)
  else $error("replica first sample later than %0d cycles", FirstSampleMax);

  c_stall :
  cover property (@(posedge clk_core) disable iff (!check_n)
      cgen_rep_valid && !cgen_rep_ready ##1 cgen_rep_valid && cgen_rep_ready);

  c_restart_running :
  cover property (@(posedge clk_core) disable iff (!check_n) cgen_rep_valid && cgen_rep_start);

endmodule
