// Block bus and status checks for the sample port
module kap_sp_chk (
    input logic        clk_core,
    input logic        rst_core_n,
    input logic        sp_blk_corr_valid,
    input logic        corr_blk_ready,
    input logic        sp_blk_acq_valid,
    input logic        acqfe_blk_ready,
    input logic [63:0] sp_blk_data,
    input logic [47:0] sp_blk_count,
    input logic        sp_blk_gap,
    input logic        sp_blk_gap_unknown,
    input logic [ 3:0] sp_blk_era,
    input logic [47:0] sp_sample_count,
    input logic [31:0] sp_drop_blocks,
    input logic [ 3:0] sp_era,
    input logic        sp_overflow_event
);

  logic offered;
  logic done;
  logic new_block;
  logic seen_block;
  logic last_done;
  logic [47:0] last_count;
  logic [3:0] last_era;

  assign offered = sp_blk_corr_valid || sp_blk_acq_valid;
  assign done = offered && (!sp_blk_corr_valid || corr_blk_ready) &&
      (!sp_blk_acq_valid || acqfe_blk_ready);
  assign new_block = offered && last_done;

  // A block is new when the bus was idle or the previous one left
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      last_done  <= 1'b1;
      seen_block <= 1'b0;
      last_count <= '0;
      last_era   <= '0;
    end else begin
      last_done <= !offered || done;
      if (new_block) begin
        seen_block <= 1'b1;
        last_count <= sp_blk_count;
        last_era   <= sp_blk_era;
      end
    end
  end

  // Checks wait for the reset
  logic reset_seen;
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(reset_seen),
      .check_n(check_n)
  );

  // Reset
  a_no_valid_in_reset :
  assert property (@(posedge clk_core) reset_seen && !rst_core_n |-> !sp_blk_corr_valid && !sp_blk_acq_valid)
  else $error("kap_sp: block valid during core reset");

  // Handshake
  a_valids_rise_together :
  assert property (@(posedge clk_core) disable iff (!check_n)
      new_block |-> sp_blk_corr_valid && sp_blk_acq_valid)
  else $error("kap_sp: a new block is not offered to both consumers");

  a_corr_valid_held :
  assert property (@(posedge clk_core) disable iff (!check_n)
      sp_blk_corr_valid && !corr_blk_ready |=> sp_blk_corr_valid)
  else $error("kap_sp: correlator valid fell before the block was taken");

  a_acq_valid_held :
  assert property (@(posedge clk_core) disable iff (!check_n)
      sp_blk_acq_valid && !acqfe_blk_ready |=> sp_blk_acq_valid)
  else $error("kap_sp: acquisition valid fell before the block was taken");

  a_corr_taken_once :
  assert property (@(posedge clk_core) disable iff (!check_n)
      sp_blk_corr_valid && corr_blk_ready && !done |=> !sp_blk_corr_valid)
  else $error("kap_sp: correlator offered the same block twice");

  a_acq_taken_once :
  assert property (@(posedge clk_core) disable iff (!check_n)
      sp_blk_acq_valid && acqfe_blk_ready && !done |=> !sp_blk_acq_valid)
  else $error("kap_sp: acquisition front offered the same block twice");

  a_fields_stable :
  assert property (@(posedge clk_core) disable iff (!check_n) offered && !done |=> $stable(
      {sp_blk_data, sp_blk_count, sp_blk_gap, sp_blk_gap_unknown, sp_blk_era}
  ))
  else $error("kap_sp: block fields changed while offered");

  // Counts and eras
  a_count_aligned :
  assert property (@(posedge clk_core) disable iff (!check_n) offered |-> sp_blk_count[2:0] == 3'd0)
  else $error("kap_sp: block count %0d not a multiple of 8", sp_blk_count);

  a_first_block :
  assert property (@(posedge clk_core) disable iff (!check_n)
      new_block && !seen_block |->
      sp_blk_count == 48'd0 && !sp_blk_gap && !sp_blk_gap_unknown && sp_blk_era == 4'd0)
  else $error("kap_sp: first block after reset is not count 0, era 0, no gap");

  a_count_step :
  assert property (@(posedge clk_core) disable iff (!check_n)
      new_block && seen_block && (!sp_blk_gap || sp_blk_gap_unknown) |->
      sp_blk_count == last_count + 48'd8)
  else $error("kap_sp: count %0d does not follow %0d", sp_blk_count, last_count);

  a_count_gap :
  assert property (@(posedge clk_core) disable iff (!check_n)
      new_block && seen_block && sp_blk_gap && !sp_blk_gap_unknown |->
      sp_blk_count > last_count + 48'd8)
  else $error("kap_sp: known gap without a count jump");

  a_unknown_is_gap :
  assert property (@(posedge clk_core) disable iff (!check_n)
      offered && sp_blk_gap_unknown |-> sp_blk_gap)
  else $error("kap_sp: unknown gap not marked as a gap");

  a_era_step :
  assert property (@(posedge clk_core) disable iff (!check_n)
      new_block && seen_block |-> sp_blk_era == last_era + (sp_blk_gap_unknown ? 4'd1 : 4'd0))
  else $error("kap_sp: era %0d does not follow %0d", sp_blk_era, last_era);

  // Status
  a_status_count :
  assert property (@(posedge clk_core) disable iff (!check_n) done |=> sp_sample_count == $past(
      sp_blk_count
  ) + 48'd8 && sp_era == $past(
      sp_blk_era
  ))
  else $error("kap_sp: status count or era not updated when the block left");

  a_status_hold :
  assert property (@(posedge clk_core) disable iff (!check_n) !done |=> $stable(
      sp_sample_count
  ) && $stable(
      sp_era
  ) && $stable(
      sp_drop_blocks
  ))
  else $error("kap_sp: status changed with no block leaving");

  a_overflow_event :
  assert property (@(posedge clk_core) disable iff (!check_n) ##1 sp_overflow_event == $past(
      done && sp_blk_gap
  ))
  else $error("kap_sp: overflow event does not match a gap block leaving");

  a_drops_monotonic :
  assert property (@(posedge clk_core) disable iff (!check_n) ##1 sp_drop_blocks >= $past(
      sp_drop_blocks
  ))
  else $error("kap_sp: drop total went down");

endmodule
