// AXI4-Stream record checks and the measurement FIFO invariants
//
// The hold rule compares with flops that keep the previous cycle and are
// cleared by reset, so that a reset between the two edges does not fail it.

module kap_axis_chk #(
    parameter BEATS = 8
) (
    clk,
    rst_n,
    tvalid,
    tready,
    tdata,
    tlast
);

  `include "kap_defs.vh"
  `include "kap_host.vh"

  input logic clk;
  input logic rst_n;
  input logic tvalid;
  input logic tready;
  input logic [HOST_MEAS_BEAT_W-1:0] tdata;
  input logic tlast;

  logic fire;
  int beat;
  logic wait_q;
  logic [HOST_MEAS_BEAT_W-1:0] tdata_q;
  logic tlast_q;

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  assign fire = tvalid && tready;

  // Beat offered and not taken, with its payload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= tvalid && !tready;
    end
  end

  always_ff @(posedge clk) begin
    tdata_q <= tdata;
    tlast_q <= tlast;
  end

  // Beat within the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= 0;
    end else if (fire) begin
      beat <= tlast ? 0 : beat + 1;
    end
  end

  // From the second edge of a reset: a flop whose reset is already low at time zero
  // clears only at an edge in simulation
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n ##1 !rst_n |-> !tvalid)
  else $error("tvalid high in reset");

  a_known :
  assert property (@(posedge clk) reset_seen && rst_n |-> !$isunknown(tvalid))
  else $error("tvalid unknown");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!check_n) tvalid |-> !$isunknown({tdata, tlast}))
  else $error("stream payload unknown");

  a_hold :
  assert property (@(posedge clk) disable iff (!check_n)
      wait_q |-> tvalid && (tdata == tdata_q) && (tlast == tlast_q))
  else $error("stream beat dropped or changed before tready");

  a_record_length :
  assert property (@(posedge clk) disable iff (!check_n) fire |-> (tlast == (beat == BEATS - 1)))
  else $error("stream record is not %0d beats long", BEATS);

endmodule

// Measurement FIFO: record input framing, whole-record drops, level and
// overflow
module kap_meas_fifo_chk (
    clk,
    rst_n,
    loop_rec_valid,
    loop_rec_last,
    rec_first_q,
    push,
    pop,
    level_q,
    stored_q,
    out_valid_q,
    meas_drop
);

  `include "kap_defs.vh"
  `include "kap_host.vh"

  input logic clk;
  input logic rst_n;
  input logic loop_rec_valid;
  input logic loop_rec_last;
  input logic rec_first_q;
  input logic push;
  input logic pop;
  input logic [HOST_MEAS_LEVEL_W-1:0] level_q;
  input logic [HOST_MEAS_LEVEL_W-1:0] stored_q;
  input logic out_valid_q;
  input logic meas_drop;

  int   beat;
  int   held;
  logic taken;

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(),
      .check_n(check_n)
  );

  // Input beat within the record, whether the record is taken, and the beats
  // held, counted apart from the FIFO's own level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat  <= 0;
      held  <= 0;
      taken <= 1'b0;
    end else begin
      if (loop_rec_valid) begin
        beat <= loop_rec_last ? 0 : beat + 1;
        if (rec_first_q) begin
          taken <= push;
        end
      end
      held <= held + int'(push) - int'(pop);
    end
  end

  a_input_record_length :
  assert property (@(posedge clk) disable iff (!check_n)
      loop_rec_valid |-> (loop_rec_last == (beat == REC_BEATS - 1)))
  else $error("record from the loop processor is not %0d beats long", REC_BEATS);

  a_first_tracks_input :
  assert property (@(posedge clk) disable iff (!check_n) loop_rec_valid |-> (rec_first_q == (beat == 0)))
  else $error("FIFO lost the record framing");

  a_whole_record :
  assert property (@(posedge clk) disable iff (!check_n)
      loop_rec_valid && !rec_first_q |-> (push == taken))
  else $error("record partly written");

  a_drop_at_first :
  assert property (@(posedge clk) disable iff (!check_n)
      meas_drop |-> loop_rec_valid && rec_first_q && !push)
  else $error("drop reported outside the first beat of a record");

  // Separate properties, because Verilator drops the disable condition of a
  // conjunction with an implication
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!check_n) push && !pop |-> level_q < HOST_MEAS_DEPTH)
  else $error("measurement FIFO overflow");

  a_level_in_depth :
  assert property (@(posedge clk) disable iff (!check_n) level_q <= HOST_MEAS_DEPTH)
  else $error("measurement FIFO level past its depth");

  a_level_counts_beats :
  assert property (@(posedge clk) disable iff (!check_n) int'(level_q) == held)
  else $error("MEAS_LEVEL %0d, beats held %0d", level_q, held);

  a_stored_within_level :
  assert property (@(posedge clk) disable iff (!check_n) stored_q <= level_q)
  else $error("RAM count above the level");

  a_no_empty_pop :
  assert property (@(posedge clk) disable iff (!check_n) out_valid_q |-> level_q != '0)
  else $error("stream valid with the FIFO empty");

endmodule
