// Snapshot ring of 20,480 samples in 5,120 words, with a marker per 512-sample
// segment (sample count of its first input sample and its power). A hold
// freezes the ring at the first segment boundary where it is valid; the
// snapshot then starts at the next write position, and the marker read at
// that boundary gives T_s. While frozen the single RAM port serves the coarse
// reader first and the fine stage second, at addresses relative to the
// snapshot start. The RAM port is registered, so a granted read returns its
// word two cycles after the grant.
module kap_acqfe_ring (
    clk_core,
    rst_core_n,
    acq_in_valid,
    acq_in_i,
    acq_in_q,
    acq_in_restart,
    acq_in_first,
    acq_in_era,
    acq_hold,
    acq_ring_valid,
    acq_ring_frozen,
    acq_release,
    acq_snap_ts,
    acq_snap_start,
    acq_snap_era,
    acq_snap_power,
    acq_rd_c_req,
    acq_rd_c_addr,
    acq_rd_c_gnt,
    acq_rd_f_req,
    acq_rd_f_addr,
    acq_rd_f_gnt,
    acq_rd_c_valid,
    acq_rd_f_valid,
    acq_rd_data
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = 2;
  localparam [LANE_W-1:0] LANE_LAST = 2'd3;
  localparam [ACQ_SEG_WORD_W-1:0] SEG_WORD_LAST = 7'd127;
  localparam [ACQ_SEG_AW-1:0] SEG_LAST = ACQ_SEGS - 1;
  localparam [ACQ_SEG_AW-1:0] SEGS_FULL = ACQ_SEGS;
  localparam POW_W = 2 * ACQ_SMP_W;
  localparam P_W = POW_W + 1;
  localparam POWER_LOW_W = ACQ_POWER_W / 2;
  localparam POWER_HIGH_W = ACQ_POWER_W - POWER_LOW_W;
  localparam SEG_HIGH_W = ACQ_SEG_POWER_W - POWER_LOW_W;
  localparam SUM_W = ACQ_RING_AW + 1;
  localparam [SUM_W-1:0] RING_WORDS = ACQ_RING_WORDS;
  localparam INFO_W = 2;
  localparam [INFO_W-1:0] INFO_READY = 2'd3;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_in_valid;
  input signed [ACQ_SMP_W-1:0] acq_in_i;
  input signed [ACQ_SMP_W-1:0] acq_in_q;
  input wire acq_in_restart;
  input wire [ACQ_COUNT_W-1:0] acq_in_first;
  input wire [ACQ_ERA_W-1:0] acq_in_era;
  input wire acq_hold;
  output wire acq_ring_valid;
  output wire acq_ring_frozen;
  output reg acq_release;
  output reg [ACQ_COUNT_W-1:0] acq_snap_ts;
  output reg [ACQ_COUNT_W-1:0] acq_snap_start;
  output reg [ACQ_ERA_W-1:0] acq_snap_era;
  output reg [ACQ_POWER_W-1:0] acq_snap_power;
  input wire acq_rd_c_req;
  input wire [ACQ_RING_AW-1:0] acq_rd_c_addr;
  output wire acq_rd_c_gnt;
  input wire acq_rd_f_req;
  input wire [ACQ_RING_AW-1:0] acq_rd_f_addr;
  output wire acq_rd_f_gnt;
  output reg acq_rd_c_valid;
  output reg acq_rd_f_valid;
  output wire [ACQ_WORD_W-1:0] acq_rd_data;

  // Power stages
  reg valid_s1;
  reg [ACQ_IQ_W-1:0] sample_s1;
  reg restart_s1;
  reg [ACQ_COUNT_W-1:0] first_s1;
  reg [ACQ_ERA_W-1:0] era_s1;
  reg [POW_W-1:0] i_sq_s1;
  reg [POW_W-1:0] q_sq_s1;
  reg valid_s2;
  reg [ACQ_IQ_W-1:0] sample_s2;
  reg restart_s2;
  reg [ACQ_COUNT_W-1:0] first_s2;
  reg [ACQ_ERA_W-1:0] era_s2;
  reg [P_W-1:0] power_s2;

  // Writer
  reg active;
  reg frozen;
  reg [INFO_W-1:0] info_count;
  reg [LANE_W-1:0] lane;
  reg [ACQ_SEG_WORD_W-1:0] seg_word;
  reg [ACQ_SEG_AW-1:0] seg_index;
  reg [ACQ_SEG_AW-1:0] segs_done;
  reg [3*ACQ_IQ_W-1:0] pack;
  reg [ACQ_SEG_POWER_W-1:0] seg_power;
  reg [ACQ_COUNT_W-1:0] seg_first;
  reg [ACQ_COUNT_W-1:0] run_start;
  reg [ACQ_ERA_W-1:0] run_era;
  reg [ACQ_SEG_AW-1:0] snap_seg;

  // Segment close
  reg close_s1;
  reg close_wrapped_s1;
  reg close_freeze_s1;
  reg [ACQ_SEG_AW-1:0] close_index_s1;
  reg [ACQ_SEG_POWER_W-1:0] close_power_s1;
  reg [ACQ_COUNT_W-1:0] close_first_s1;
  reg close_s2;
  reg close_freeze_s2;
  reg [ACQ_SEG_POWER_W-1:0] old_power;
  reg [ACQ_POWER_W-1:0] total;
  reg [POWER_LOW_W-1:0] base_low;
  reg base_borrow;
  reg [POWER_HIGH_W-1:0] base_high;
  reg [POWER_LOW_W-1:0] sum_low_s2;
  reg sum_carry_s2;
  reg [SEG_HIGH_W-1:0] power_high_s2;
  wire [ACQ_POWER_W-1:0] total_next;

  wire write_sample;
  wire start_run;
  wire word_done;
  wire seg_done;
  wire [ACQ_SEG_AW-1:0] segs_next;
  wire [ACQ_SEG_AW-1:0] seg_index_next;
  wire [ACQ_SEG_POWER_W-1:0] seg_power_sum;
  wire [ACQ_COUNT_W-1:0] seg_first_now;
  wire seg_start;

  wire ring_wr_en;
  wire [ACQ_RING_AW-1:0] ring_wr_addr;
  wire [ACQ_WORD_W-1:0] ring_wr_data;
  wire read_any;
  wire [ACQ_RING_AW-1:0] read_rel;
  wire [SUM_W-1:0] read_sum;
  wire [SUM_W-1:0] read_wrap;
  wire [ACQ_RING_AW-1:0] read_addr;
  reg ram_en;
  reg ram_write;
  reg [ACQ_RING_AW-1:0] ram_addr;
  reg [ACQ_WORD_W-1:0] ram_data;
  reg read_c_s1;
  reg read_f_s1;

  wire [ACQ_MARK_W-1:0] mark_rd_data;

  // Sample power
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= acq_in_valid;
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk_core) begin
    sample_s1 <= {acq_in_q, acq_in_i};
    restart_s1 <= acq_in_restart;
    first_s1 <= acq_in_first;
    era_s1 <= acq_in_era;
    i_sq_s1 <= acq_in_i * acq_in_i;
    q_sq_s1 <= acq_in_q * acq_in_q;
    sample_s2 <= sample_s1;
    restart_s2 <= restart_s1;
    first_s2 <= first_s1;
    era_s2 <= era_s1;
    power_s2 <= {1'b0, i_sq_s1} + {1'b0, q_sq_s1};
  end

  // Writer position
  assign start_run = valid_s2 && restart_s2 && !frozen;
  assign write_sample = valid_s2 && (start_run || (active && !frozen));
  assign word_done = write_sample && (start_run ? 1'b0 : (lane == LANE_LAST));
  assign seg_done = word_done && (seg_word == SEG_WORD_LAST);
  assign segs_next = (segs_done == SEGS_FULL) ? SEGS_FULL : segs_done + 1'b1;
  assign seg_index_next = (seg_index == SEG_LAST) ? {ACQ_SEG_AW{1'b0}} : seg_index + 1'b1;
  assign seg_start = restart_s2 || ((lane == {LANE_W{1'b0}}) &&
      (seg_word == {ACQ_SEG_WORD_W{1'b0}}));
  assign seg_power_sum = seg_start ? {{(ACQ_SEG_POWER_W - P_W) {1'b0}}, power_s2} :
      seg_power + {{(ACQ_SEG_POWER_W - P_W) {1'b0}}, power_s2};
  assign seg_first_now = seg_start ? first_s2 : seg_first;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      active <= 1'b0;
      frozen <= 1'b0;
      info_count <= {INFO_W{1'b0}};
      lane <= {LANE_W{1'b0}};
      seg_word <= {ACQ_SEG_WORD_W{1'b0}};
      seg_index <= {ACQ_SEG_AW{1'b0}};
      segs_done <= {ACQ_SEG_AW{1'b0}};
      snap_seg <= {ACQ_SEG_AW{1'b0}};
      acq_release <= 1'b0;
    end else begin
      acq_release <= 1'b0;
      if (frozen) begin
        if (info_count != INFO_READY) begin
          info_count <= info_count + 1'b1;
        end
        if (!acq_hold) begin
          frozen <= 1'b0;
          active <= 1'b0;
          info_count <= {INFO_W{1'b0}};
          acq_release <= 1'b1;
        end
      end else if (start_run) begin
        active <= 1'b1;
        lane <= 2'd1;
        seg_word <= {ACQ_SEG_WORD_W{1'b0}};
        seg_index <= {ACQ_SEG_AW{1'b0}};
        segs_done <= {ACQ_SEG_AW{1'b0}};
      end else if (write_sample) begin
        lane <= lane + 1'b1;
        if (word_done) begin
          seg_word <= seg_word + 1'b1;
        end
        if (seg_done) begin
          seg_index <= seg_index_next;
          segs_done <= segs_next;
          if (acq_hold && (segs_next == SEGS_FULL)) begin
            frozen   <= 1'b1;
            snap_seg <= seg_index_next;
          end
        end
      end
    end
  end

  // Segment sums and the word being packed load on every valid sample and
  // take restart_s2 for start_run, so the freeze stays off their enables and
  // selects. While frozen or outside a run they are never read before
  // start_run reloads them.
  always @(posedge clk_core) begin
    if (valid_s2) begin
      seg_power <= seg_power_sum;
      seg_first <= seg_first_now;
      case (restart_s2 ? {LANE_W{1'b0}} : lane)
        2'd0: pack[0+:ACQ_IQ_W] <= sample_s2;
        2'd1: pack[ACQ_IQ_W+:ACQ_IQ_W] <= sample_s2;
        default: pack[2*ACQ_IQ_W+:ACQ_IQ_W] <= sample_s2;
      endcase
    end
    if (start_run) begin
      run_start <= first_s2;
      run_era   <= era_s2;
    end
  end

  assign ring_wr_en   = word_done;
  assign ring_wr_addr = {seg_index, seg_word};
  assign ring_wr_data = {sample_s2, pack};

  // Segment close: marker write, power total and the freeze
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      close_s1 <= 1'b0;
      close_s2 <= 1'b0;
      close_freeze_s1 <= 1'b0;
      close_freeze_s2 <= 1'b0;
      close_wrapped_s1 <= 1'b0;
      old_power <= {ACQ_SEG_POWER_W{1'b0}};
      total <= {ACQ_POWER_W{1'b0}};
    end else begin
      close_s1 <= seg_done;
      close_s2 <= close_s1 && !start_run;
      close_freeze_s1 <= seg_done && acq_hold && (segs_next == SEGS_FULL);
      close_freeze_s2 <= close_freeze_s1;
      if (seg_done) begin
        close_wrapped_s1 <= (segs_next == SEGS_FULL);
      end
      if (start_run) begin
        old_power <= {ACQ_SEG_POWER_W{1'b0}};
        total <= {ACQ_POWER_W{1'b0}};
      end else begin
        if (close_s1) begin
          old_power <= close_wrapped_s1 ? mark_rd_data[ACQ_COUNT_W+:ACQ_SEG_POWER_W] :
              {ACQ_SEG_POWER_W{1'b0}};
        end
        if (close_s2) begin
          total <= total_next;
        end
      end
    end
  end

  // Read only in the cycle after seg_done
  always @(posedge clk_core) begin
    close_index_s1 <= seg_index;
    close_power_s1 <= seg_power_sum;
    close_first_s1 <= seg_first_now;
  end

  // New total
  //
  // The total less the power that the closing segment replaces is kept ready
  // in two halves, the high half a cycle behind the low half's borrow. Closes
  // are at least 512 cycles apart, so it has settled by the next close. The
  // close then adds the segment's power in halves across s1 and s2.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      base_low <= {POWER_LOW_W{1'b0}};
      base_borrow <= 1'b0;
      base_high <= {POWER_HIGH_W{1'b0}};
    end else begin
      {base_borrow, base_low} <= {1'b0, total[POWER_LOW_W-1:0]} -
          {1'b0, old_power[POWER_LOW_W-1:0]};
      base_high <= total[ACQ_POWER_W-1:POWER_LOW_W] -
          {{(POWER_HIGH_W - SEG_HIGH_W) {1'b0}}, old_power[ACQ_SEG_POWER_W-1:POWER_LOW_W]} -
          base_borrow;
    end
  end

  always @(posedge clk_core) begin
    {sum_carry_s2, sum_low_s2} <= {1'b0, base_low} + {1'b0, close_power_s1[POWER_LOW_W-1:0]};
    power_high_s2 <= close_power_s1[ACQ_SEG_POWER_W-1:POWER_LOW_W];
  end

  assign total_next = {
    base_high + {{(POWER_HIGH_W - SEG_HIGH_W) {1'b0}}, power_high_s2} + sum_carry_s2, sum_low_s2
  };

  // Snapshot tags: T_s from the marker read at the close, the power two
  // cycles later
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      acq_snap_ts <= {ACQ_COUNT_W{1'b0}};
      acq_snap_start <= {ACQ_COUNT_W{1'b0}};
      acq_snap_era <= {ACQ_ERA_W{1'b0}};
      acq_snap_power <= {ACQ_POWER_W{1'b0}};
    end else begin
      if (close_freeze_s1) begin
        acq_snap_ts <= mark_rd_data[0+:ACQ_COUNT_W];
        acq_snap_start <= run_start;
        acq_snap_era <= run_era;
      end
      if (close_freeze_s2) begin
        acq_snap_power <= total_next;
      end
    end
  end

  kap_ram_1r1w #(
      .WIDTH (ACQ_MARK_W),
      .DEPTH (ACQ_SEGS),
      .ADDR_W(ACQ_SEG_AW)
  ) u_marks (
      .clk    (clk_core),
      .wr_en  (close_s1),
      .wr_addr(close_index_s1),
      .wr_data({close_power_s1, close_first_s1}),
      .rd_en  (seg_done),
      .rd_addr(seg_index_next),
      .rd_data(mark_rd_data)
  );

  // Reads of a frozen snapshot
  assign acq_rd_c_gnt = frozen && acq_rd_c_req;
  assign acq_rd_f_gnt = frozen && acq_rd_f_req && !acq_rd_c_req;
  assign read_any = acq_rd_c_gnt || acq_rd_f_gnt;
  assign read_rel = acq_rd_c_req ? acq_rd_c_addr : acq_rd_f_addr;
  assign read_sum = {1'b0, read_rel} + {1'b0, snap_seg, {ACQ_SEG_WORD_W{1'b0}}};
  assign read_wrap = read_sum - RING_WORDS;
  assign read_addr = read_wrap[SUM_W-1] ? read_sum[ACQ_RING_AW-1:0] : read_wrap[ACQ_RING_AW-1:0];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      read_c_s1 <= 1'b0;
      read_f_s1 <= 1'b0;
      acq_rd_c_valid <= 1'b0;
      acq_rd_f_valid <= 1'b0;
      ram_en <= 1'b0;
      ram_write <= 1'b0;
    end else begin
      read_c_s1 <= acq_rd_c_gnt;
      read_f_s1 <= acq_rd_f_gnt;
      acq_rd_c_valid <= read_c_s1;
      acq_rd_f_valid <= read_f_s1;
      ram_en <= frozen ? read_any : ring_wr_en;
      ram_write <= !frozen;
    end
  end

  // The RAM port takes one cycle after the decision. The freeze and the
  // macros' address pins are both heavily loaded, so the two must not meet
  // in one cycle. Writes land a cycle later, which no read can overtake
  // because the ring only freezes after the segment's last write.
  always @(posedge clk_core) begin
    ram_addr <= frozen ? read_addr : ring_wr_addr;
    ram_data <= ring_wr_data;
  end

  kap_ram_sp #(
      .WIDTH (ACQ_WORD_W),
      .DEPTH (ACQ_RING_WORDS),
      .ADDR_W(ACQ_RING_AW)
  ) u_ring (
      .clk    (clk_core),
      .en     (ram_en),
      .wr_en  (ram_write),
      .addr   (ram_addr),
      .wr_data(ram_data),
      .rd_data(acq_rd_data)
  );

  assign acq_ring_valid  = frozen || (active && (segs_done == SEGS_FULL));
  assign acq_ring_frozen = frozen && (info_count == INFO_READY);

endmodule
