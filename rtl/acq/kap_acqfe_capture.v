// Block intake, IF wipe-off and the integrate-and-dump resampler. Blocks are
// taken into a holding register and fed through one sample per cycle, so a
// block is accepted within eight cycles even when the bus offers them back to
// back. A restart zeroes both NCO phases and the accumulators at the first
// sample of a block; the flag follows the sample down to the first output.
module kap_acqfe_capture (
    clk_core,
    rst_core_n,
    sp_blk_acq_valid,
    acqfe_blk_ready,
    sp_blk_data,
    sp_blk_count,
    sp_blk_gap,
    sp_blk_gap_unknown,
    sp_blk_era,
    acq_cfg_if,
    acq_cfg_rate,
    acq_cfg_shift,
    acq_restart_req,
    acq_out_valid,
    acq_out_i,
    acq_out_q,
    acq_out_restart,
    acq_out_first,
    acq_out_era
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROT_OUT_W = ACQ_IN_W + ACQ_TAB_W + 1;
  localparam TAG_W = 2 + ACQ_COUNT_W + ACQ_ERA_W;
  localparam TAG_CLOSE_BIT = 0;
  localparam TAG_RESTART_BIT = 1;
  localparam TAG_FIRST_LSB = 2;
  localparam TAG_ERA_LSB = 2 + ACQ_COUNT_W;
  localparam LANE_W = 3;
  localparam NCO_LOW_W = ACQ_PHASE_W / 2;
  localparam BLOCK_LOW_W = (ACQ_COUNT_W - LANE_W) / 2;
  localparam BLOCK_HIGH_LSB = LANE_W + BLOCK_LOW_W;
  localparam [LANE_W-1:0] LANE_LAST = 3'd7;
  localparam signed [ACQ_ACC_W:0] SMP_MAX = 19'sd127;
  localparam signed [ACQ_ACC_W:0] SMP_MIN = -19'sd128;

  input wire clk_core;
  input wire rst_core_n;
  input wire sp_blk_acq_valid;
  output wire acqfe_blk_ready;
  input wire [ACQ_WORD_W-1:0] sp_blk_data;
  input wire [ACQ_COUNT_W-1:0] sp_blk_count;
  input wire sp_blk_gap;
  input wire sp_blk_gap_unknown;
  input wire [ACQ_ERA_W-1:0] sp_blk_era;
  input wire [ACQ_PHASE_W-1:0] acq_cfg_if;
  input wire [ACQ_PHASE_W-1:0] acq_cfg_rate;
  input wire [ACQ_SH_W-1:0] acq_cfg_shift;
  input wire acq_restart_req;
  output reg acq_out_valid;
  output reg signed [ACQ_SMP_W-1:0] acq_out_i;
  output reg signed [ACQ_SMP_W-1:0] acq_out_q;
  output reg acq_out_restart;
  output reg [ACQ_COUNT_W-1:0] acq_out_first;
  output reg [ACQ_ERA_W-1:0] acq_out_era;

  // Intake
  reg ready_enable;
  reg hold_full;
  reg [ACQ_WORD_W-1:0] hold_data;
  reg [ACQ_COUNT_W-1:0] hold_count;
  reg hold_gap;
  reg [ACQ_ERA_W-1:0] hold_era;

  // Serializer and front configuration in use
  reg ser_busy;
  reg [LANE_W-1:0] ser_lane;
  reg ser_lane_last;
  reg [ACQ_WORD_W-1:0] ser_data;
  reg [ACQ_COUNT_W-1:0] ser_count;
  reg [BLOCK_HIGH_LSB-1:LANE_W] ser_block_low;
  reg ser_block_carry;
  reg [ACQ_COUNT_W-1:BLOCK_HIGH_LSB] ser_block_high;
  reg ser_restart;
  reg ser_restart_lane0;
  reg [ACQ_ERA_W-1:0] ser_era;
  reg first_block;
  reg restart_pending;
  reg [ACQ_PHASE_W-1:0] run_if;
  reg [ACQ_PHASE_W-1:0] run_rate;
  reg [ACQ_SH_W-1:0] run_shift;

  // NCOs
  reg [ACQ_PHASE_W-1:NCO_LOW_W] theta;
  reg [NCO_LOW_W-1:0] theta_low;
  reg theta_carry;
  reg rho_close;
  reg [ACQ_PHASE_W-1:NCO_LOW_W] rho_high;
  reg [NCO_LOW_W-1:0] rho_low;
  reg rho_carry;
  reg [ACQ_COUNT_W-1:0] next_first;

  // Emitted sample
  reg emit_valid_s0;
  reg signed [ACQ_IN_W-1:0] emit_i_s0;
  reg signed [ACQ_IN_W-1:0] emit_q_s0;
  reg [ACQ_TAB_IDX_W-1:0] emit_index_s0;
  reg [TAG_W-1:0] emit_tag_s0;

  // Accumulate, round, shift
  reg signed [ACQ_ACC_W-1:0] acc_i;
  reg signed [ACQ_ACC_W-1:0] acc_q;
  reg restart_carry;
  reg dump_valid_s4;
  reg signed [ACQ_ACC_W-1:0] dump_i_s4;
  reg signed [ACQ_ACC_W-1:0] dump_q_s4;
  reg dump_restart_s4;
  reg [ACQ_COUNT_W-1:0] dump_first_s4;
  reg [ACQ_ERA_W-1:0] dump_era_s4;
  reg round_valid_s5;
  reg signed [ACQ_ACC_W:0] round_i_s5;
  reg signed [ACQ_ACC_W:0] round_q_s5;
  reg round_restart_s5;
  reg [ACQ_COUNT_W-1:0] round_first_s5;
  reg [ACQ_ERA_W-1:0] round_era_s5;

  wire take;
  wire load;
  wire config_differs;
  wire restart_block;
  wire restart_sample;
  wire [ACQ_COUNT_W-1:0] sample_count;
  wire [ACQ_COUNT_W-1:0] sample_next;
  wire [LANE_W-1:0] lane_next;
  wire close_sample;
  wire [ACQ_COUNT_W-1:0] first_now;
  wire [ACQ_IN_W-1:0] lane_i;
  wire [ACQ_IN_W-1:0] lane_q;
  wire [LANE_W-1:0] unused_count_lane;

  wire rot_valid;
  wire signed [ROT_OUT_W-1:0] rot_re;
  wire signed [ROT_OUT_W-1:0] rot_im;
  wire [TAG_W-1:0] rot_tag;
  wire rot_close;
  wire rot_restart;
  wire signed [ACQ_ACC_W-1:0] acc_i_base;
  wire signed [ACQ_ACC_W-1:0] acc_q_base;
  wire signed [ACQ_ACC_W-1:0] acc_i_sum;
  wire signed [ACQ_ACC_W-1:0] acc_q_sum;
  wire restart_now;
  wire signed [ACQ_ACC_W:0] half;
  wire signed [ACQ_ACC_W:0] shifted_i;
  wire signed [ACQ_ACC_W:0] shifted_q;

  assign take = sp_blk_acq_valid && acqfe_blk_ready;
  assign acqfe_blk_ready = ready_enable && !hold_full;
  assign load = hold_full && (!ser_busy || (ser_lane == LANE_LAST));
  assign config_differs = (acq_cfg_if != run_if) || (acq_cfg_rate != run_rate) ||
      (acq_cfg_shift != run_shift);
  assign restart_block = first_block || hold_gap || config_differs || restart_pending ||
      acq_restart_req;

  // Intake register
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      ready_enable <= 1'b0;
      hold_full <= 1'b0;
    end else begin
      ready_enable <= 1'b1;
      if (take) begin
        hold_full <= 1'b1;
      end else if (load) begin
        hold_full <= 1'b0;
      end
    end
  end

  always @(posedge clk_core) begin
    if (take) begin
      hold_data  <= sp_blk_data;
      hold_count <= sp_blk_count;
      hold_gap   <= sp_blk_gap || sp_blk_gap_unknown;
      hold_era   <= sp_blk_era;
    end
  end

  // Serializer, restarts and the configuration of the run
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      ser_busy <= 1'b0;
      ser_lane <= {LANE_W{1'b0}};
      ser_lane_last <= 1'b0;
      ser_restart <= 1'b0;
      ser_restart_lane0 <= 1'b0;
      first_block <= 1'b1;
      restart_pending <= 1'b0;
      run_if <= {ACQ_PHASE_W{1'b0}};
      run_rate <= {ACQ_PHASE_W{1'b0}};
      run_shift <= {ACQ_SH_W{1'b0}};
    end else begin
      if (load) begin
        ser_busy <= 1'b1;
        ser_lane <= {LANE_W{1'b0}};
        ser_lane_last <= 1'b0;
        ser_restart <= restart_block;
        ser_restart_lane0 <= restart_block;
        first_block <= 1'b0;
        restart_pending <= 1'b0;

        // Without a restart the configuration equals the one in use, so it
        // loads at every block. This keeps the compare off the wide enable.
        run_if <= acq_cfg_if;
        run_rate <= acq_cfg_rate;
        run_shift <= acq_cfg_shift;
      end else begin
        if (acq_restart_req) begin
          restart_pending <= 1'b1;
        end
        if (ser_busy) begin
          ser_lane <= ser_lane + 1'b1;
          ser_lane_last <= (ser_lane == LANE_LAST - 1'b1);
          ser_restart_lane0 <= ser_restart && (ser_lane == LANE_LAST);
          if (ser_lane == LANE_LAST) begin
            ser_busy <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk_core) begin
    if (load) begin
      ser_data <= hold_data;
      ser_count <= hold_count;
      {ser_block_carry, ser_block_low} <= {1'b0, hold_count[BLOCK_HIGH_LSB-1:LANE_W]} + 1'b1;
      ser_era <= hold_era;
    end
  end

  // The next block count is read only in lane 7, so its high half is added a
  // cycle after the load, from the low half's carry
  always @(posedge clk_core) begin
    if (ser_busy) begin
      ser_block_high <= ser_count[ACQ_COUNT_W-1:BLOCK_HIGH_LSB] + ser_block_carry;
    end
  end

  // Sample of this cycle; block tags are multiples of 8. The lane flags are
  // kept as registers because they select the NCO and count words.
  assign restart_sample = ser_restart_lane0;
  assign sample_count = {ser_count[ACQ_COUNT_W-1:LANE_W], ser_lane};
  assign lane_next = ser_lane + 1'b1;

  // Count after this sample
  assign sample_next = ser_lane_last ? {ser_block_high, ser_block_low, {LANE_W{1'b0}}} :
      {ser_count[ACQ_COUNT_W-1:LANE_W], lane_next};
  assign unused_count_lane = ser_count[LANE_W-1:0];
  assign lane_i = ser_data[ser_lane*ACQ_LANE_STRIDE+:ACQ_IN_W];
  assign lane_q = ser_data[ser_lane*ACQ_LANE_STRIDE+ACQ_IN_W+:ACQ_IN_W];

  // The rate's carry out is kept in a register a sample ahead, because it
  // selects all 48 bits of next_first. A restart sample never closes.
  assign close_sample = rho_close && !restart_sample;
  assign first_now = restart_sample ? sample_count : next_first;

  // NCOs
  //
  // Each phase keeps its top half for this sample and its low half one sample
  // ahead, with the carry out of that low half, so no add is wider than 16
  // bits. The rate's top half holds this sample's sum, which makes rho_close
  // its carry out. A restart sample loads them from the new words alone: one
  // and two steps of the IF word, two and three steps of the rate.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      theta <= {(ACQ_PHASE_W - NCO_LOW_W) {1'b0}};
      theta_low <= {NCO_LOW_W{1'b0}};
      theta_carry <= 1'b0;
      rho_close <= 1'b0;
      rho_high <= {(ACQ_PHASE_W - NCO_LOW_W) {1'b0}};
      rho_low <= {NCO_LOW_W{1'b0}};
      rho_carry <= 1'b0;
      next_first <= {ACQ_COUNT_W{1'b0}};
      emit_valid_s0 <= 1'b0;
    end else begin
      emit_valid_s0 <= ser_busy;
      if (ser_busy) begin
        if (restart_sample) begin
          theta <= run_if[ACQ_PHASE_W-1:NCO_LOW_W];
          {theta_carry, theta_low} <= {run_if[NCO_LOW_W-1:0], 1'b0};
          {rho_close, rho_high} <= run_rate[ACQ_PHASE_W-1:NCO_LOW_W-1];
          {rho_carry, rho_low} <= {1'b0, run_rate[NCO_LOW_W-2:0], 1'b0} +
              {1'b0, run_rate[NCO_LOW_W-1:0]};
        end else begin
          theta <= theta + run_if[ACQ_PHASE_W-1:NCO_LOW_W] + theta_carry;
          {theta_carry, theta_low} <= {1'b0, theta_low} + {1'b0, run_if[NCO_LOW_W-1:0]};
          {rho_close, rho_high} <= {1'b0, rho_high} + {1'b0, run_rate[ACQ_PHASE_W-1:NCO_LOW_W]} +
              rho_carry;
          {rho_carry, rho_low} <= {1'b0, rho_low} + {1'b0, run_rate[NCO_LOW_W-1:0]};
        end
        if (close_sample) begin
          next_first <= sample_next;
        end else begin
          next_first <= first_now;
        end
      end
    end
  end

  always @(posedge clk_core) begin
    emit_i_s0 <= lane_i;
    emit_q_s0 <= lane_q;
    emit_index_s0 <= restart_sample ? {ACQ_TAB_IDX_W{1'b0}} : theta[ACQ_PHASE_W-1-:ACQ_TAB_IDX_W];
    emit_tag_s0[TAG_CLOSE_BIT] <= close_sample;
    emit_tag_s0[TAG_RESTART_BIT] <= restart_sample;
    emit_tag_s0[TAG_FIRST_LSB+:ACQ_COUNT_W] <= first_now;
    emit_tag_s0[TAG_ERA_LSB+:ACQ_ERA_W] <= ser_era;
  end

  // IF wipe-off
  kap_acq_rotator #(
      .IN_W (ACQ_IN_W),
      .TAG_W(TAG_W)
  ) u_wipe (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .acq_in_valid (emit_valid_s0),
      .acq_in_i     (emit_i_s0),
      .acq_in_q     (emit_q_s0),
      .acq_in_index (emit_index_s0),
      .acq_in_tag   (emit_tag_s0),
      .acq_out_valid(rot_valid),
      .acq_out_re   (rot_re),
      .acq_out_im   (rot_im),
      .acq_out_tag  (rot_tag)
  );

  // Integrate and dump
  assign rot_close   = rot_tag[TAG_CLOSE_BIT];
  assign rot_restart = rot_tag[TAG_RESTART_BIT];
  assign acc_i_base  = rot_restart ? {ACQ_ACC_W{1'b0}} : acc_i;
  assign acc_q_base  = rot_restart ? {ACQ_ACC_W{1'b0}} : acc_q;
  assign acc_i_sum   = acc_i_base + {{(ACQ_ACC_W - ROT_OUT_W) {rot_re[ROT_OUT_W-1]}}, rot_re};
  assign acc_q_sum   = acc_q_base + {{(ACQ_ACC_W - ROT_OUT_W) {rot_im[ROT_OUT_W-1]}}, rot_im};
  assign restart_now = rot_restart || restart_carry;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      acc_i <= {ACQ_ACC_W{1'b0}};
      acc_q <= {ACQ_ACC_W{1'b0}};
      restart_carry <= 1'b0;
      dump_valid_s4 <= 1'b0;
    end else begin
      dump_valid_s4 <= rot_valid && rot_close;
      if (rot_valid) begin
        if (rot_close) begin
          acc_i <= {ACQ_ACC_W{1'b0}};
          acc_q <= {ACQ_ACC_W{1'b0}};
          restart_carry <= 1'b0;
        end else begin
          acc_i <= acc_i_sum;
          acc_q <= acc_q_sum;
          restart_carry <= restart_now;
        end
      end
    end
  end

  always @(posedge clk_core) begin
    dump_i_s4 <= acc_i_sum;
    dump_q_s4 <= acc_q_sum;
    dump_restart_s4 <= restart_now;
    dump_first_s4 <= rot_tag[TAG_FIRST_LSB+:ACQ_COUNT_W];
    dump_era_s4 <= rot_tag[TAG_ERA_LSB+:ACQ_ERA_W];
  end

  // Rounding
  assign half = (run_shift == {ACQ_SH_W{1'b0}}) ? {(ACQ_ACC_W + 1) {1'b0}} :
      ({{ACQ_ACC_W{1'b0}}, 1'b1} <<< (run_shift - 1'b1));

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      round_valid_s5 <= 1'b0;
    end else begin
      round_valid_s5 <= dump_valid_s4;
    end
  end

  always @(posedge clk_core) begin
    round_i_s5 <= dump_i_s4 + half;
    round_q_s5 <= dump_q_s4 + half;
    round_restart_s5 <= dump_restart_s4;
    round_first_s5 <= dump_first_s4;
    round_era_s5 <= dump_era_s4;
  end

  // Shift and saturate
  assign shifted_i = round_i_s5 >>> run_shift;
  assign shifted_q = round_q_s5 >>> run_shift;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      acq_out_valid <= 1'b0;
    end else begin
      acq_out_valid <= round_valid_s5;
    end
  end

  always @(posedge clk_core) begin
    acq_out_i <= saturate(shifted_i);
    acq_out_q <= saturate(shifted_q);
    acq_out_restart <= round_restart_s5;
    acq_out_first <= round_first_s5;
    acq_out_era <= round_era_s5;
  end

  function signed [ACQ_SMP_W-1:0] saturate;
    input signed [ACQ_ACC_W:0] value;
    begin
      if (value > SMP_MAX) begin
        saturate = SMP_MAX[ACQ_SMP_W-1:0];
      end else if (value < SMP_MIN) begin
        saturate = SMP_MIN[ACQ_SMP_W-1:0];
      end else begin
        saturate = value[ACQ_SMP_W-1:0];
      end
    end
  endfunction

endmodule
