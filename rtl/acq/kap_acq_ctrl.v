// Request control and frame issue. A request takes the ring (waiting for a
// frozen snapshot), sets the scale from the snapshot power and then issues
// frames to the forward engine back to back: a code FFT per code, fed from the
// replica and issued just before the previous code's last frame, the
// correlation frames of each bin, and the fine stage's 256-point frames
// whenever one is ready. Every source delivers its first sample
// ACQ_SRC_LAT cycles after its go, so the frames never overlap. An abort
// stops issuing at the next frame boundary and completes the request once
// the engines have drained.
module kap_acq_ctrl #(
    parameter HAS_FINE_FREQ = 1
) (
    clk_core,
    rst_core_n,
    acq_req_valid,
    acq_req_data,
    acq_req_pop,
    acq_idle_cfg,
    acq_abort,
    acq_busy,
    acq_wait_ring,
    acq_aborted,
    acq_run_tag,
    acq_done,
    acq_done_codes,
    acq_done_tag,
    acq_cycles,
    acq_ring_wait,
    acq_snap_seen,
    acq_snap_ef,
    acqseq_fe_if,
    acqseq_fe_rate,
    acqseq_fe_shift,
    acqseq_ring_hold,
    acqfe_ring_frozen,
    acqfe_snap_ts,
    acqfe_snap_era,
    acqfe_snap_power,
    acqseq_cf_flush,
    acqseq_cf_post,
    acqseq_cf_ms,
    acqseq_cf_word,
    acqfe_cf_post_ready,
    acqfe_cf_ready,
    acqseq_cf_go,
    acqfe_rot_valid,
    acqfe_rot_re,
    acqfe_rot_im,
    acqseq_rep_start,
    acqseq_rep_stop,
    acqseq_rep_mode,
    acqseq_rep_g1_poly,
    acqseq_rep_g2_poly,
    acqseq_rep_g1_init,
    acqseq_rep_g2_init,
    acqseq_rep_g1_mask,
    acqseq_rep_g2_mask,
    acqseq_rep_nz_g1_mask,
    acqseq_rep_nz_g2_mask,
    acqseq_rep_sample,
    cgen_rep_valid,
    acqseq_rep_ready,
    cgen_rep_chip,
    acq_tbl_req,
    acq_tbl_addr,
    acq_tbl_gnt,
    acq_tbl_data,
    acq_fine_ready,
    acq_fine_go,
    acq_fine_src_valid,
    acq_fine_src_re,
    acq_fine_src_im,
    acq_fine_busy,
    fft_fwd_in_valid,
    fft_fwd_in_first,
    fft_fwd_in_short,
    fft_fwd_in_shift,
    fft_fwd_in_re,
    fft_fwd_in_im,
    acq_fw_push,
    acq_fw_tag,
    acq_code_done,
    acq_corr_done,
    acq_short_done,
    acq_code_finished,
    acq_res_push,
    acq_coarse_valid,
    acq_result_idle,
    acq_new_request,
    acq_aborting,
    acq_run_ts,
    acq_run_era,
    acq_run_ef,
    acq_run_thr,
    acq_run_fine
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ORD_W = ACQ_CODE_W + 1;
  localparam TIMER_W = 12;
  localparam [TIMER_W-1:0] SLOT_LONG = ACQ_N - 1;
  localparam [TIMER_W-1:0] SLOT_SHORT = ACQ_N_SHORT - 1;
  localparam [TIMER_W-1:0] BIN_WAIT = ACQ_N - 1 + ACQ_BIN_GAP;
  localparam [TIMER_W-1:0] CODE_WAIT = ACQ_N - 1 + ACQ_CODE_GAP;
  localparam FLIGHT_W = 4;
  localparam UNFIN_W = 2;
  localparam BL_W = 5;
  localparam T_W = 6;
  localparam [ACQ_IDX_W-1:0] REP_LAST = 11'd2047;
  localparam signed [T_W-1:0] EF_LOW = -6'sd4;
  localparam signed [T_W-1:0] EF_HIGH = 6'sd11;
  localparam signed [ACQ_FFT_W-1:0] CODE_POS = ACQ_CODE_AMP;
  localparam signed [ACQ_FFT_W-1:0] CODE_NEG = -ACQ_CODE_AMP;
  localparam [ACQ_CYCLE_W-1:0] CYCLES_MAX = {ACQ_CYCLE_W{1'b1}};

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_req_valid;
  input wire [ACQ_REQ_W-1:0] acq_req_data;
  output wire acq_req_pop;
  input wire [ACQ_CFG_W-1:0] acq_idle_cfg;
  input wire acq_abort;
  output wire acq_busy;
  output wire acq_wait_ring;
  output reg acq_aborted;
  output wire [ACQ_TAG_W-1:0] acq_run_tag;
  output reg acq_done;
  output reg [ACQ_CODES-1:0] acq_done_codes;
  output reg [ACQ_TAG_W-1:0] acq_done_tag;
  output reg [ACQ_CYCLE_W-1:0] acq_cycles;
  output reg [ACQ_CYCLE_W-1:0] acq_ring_wait;
  output reg acq_snap_seen;
  output reg signed [ACQ_EXP_W-1:0] acq_snap_ef;
  output wire [ACQ_PHASE_W-1:0] acqseq_fe_if;
  output wire [ACQ_PHASE_W-1:0] acqseq_fe_rate;
  output wire [ACQ_SH_W-1:0] acqseq_fe_shift;
  output reg acqseq_ring_hold;
  input wire acqfe_ring_frozen;
  input wire [ACQ_COUNT_W-1:0] acqfe_snap_ts;
  input wire [ACQ_ERA_W-1:0] acqfe_snap_era;
  input wire [ACQ_POWER_W-1:0] acqfe_snap_power;
  output reg acqseq_cf_flush;
  output wire acqseq_cf_post;
  output wire [ACQ_MS_W-1:0] acqseq_cf_ms;
  output wire [ACQ_PHASE_W-1:0] acqseq_cf_word;
  input wire acqfe_cf_post_ready;
  input wire acqfe_cf_ready;
  output wire acqseq_cf_go;
  input wire acqfe_rot_valid;
  input signed [ACQ_ROT_W-1:0] acqfe_rot_re;
  input signed [ACQ_ROT_W-1:0] acqfe_rot_im;
  output reg acqseq_rep_start;
  output reg acqseq_rep_stop;
  output wire acqseq_rep_mode;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g1_poly;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g2_poly;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g1_init;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g2_init;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g1_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_g2_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_nz_g1_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_rep_nz_g2_mask;
  output wire [ACQ_IDX_W-1:0] acqseq_rep_sample;
  input wire cgen_rep_valid;
  output wire acqseq_rep_ready;
  input wire cgen_rep_chip;
  output wire acq_tbl_req;
  output wire [ACQ_CODE_W-1:0] acq_tbl_addr;
  input wire acq_tbl_gnt;
  input wire [ACQ_TBL_W-1:0] acq_tbl_data;
  input wire acq_fine_ready;
  output wire acq_fine_go;
  input wire acq_fine_src_valid;
  input signed [ACQ_FFT_W-1:0] acq_fine_src_re;
  input signed [ACQ_FFT_W-1:0] acq_fine_src_im;
  input wire acq_fine_busy;
  output reg fft_fwd_in_valid;
  output reg fft_fwd_in_first;
  output reg fft_fwd_in_short;
  output reg [ACQ_STAGES-1:0] fft_fwd_in_shift;
  output reg signed [ACQ_FFT_W-1:0] fft_fwd_in_re;
  output reg signed [ACQ_FFT_W-1:0] fft_fwd_in_im;
  output wire acq_fw_push;
  output wire [ACQ_FW_W-1:0] acq_fw_tag;
  input wire acq_code_done;
  input wire acq_corr_done;
  input wire acq_short_done;
  input wire acq_code_finished;
  input wire acq_res_push;
  input wire acq_coarse_valid;
  input wire acq_result_idle;
  output reg acq_new_request;
  output wire acq_aborting;
  output reg [ACQ_COUNT_W-1:0] acq_run_ts;
  output reg [ACQ_ERA_W-1:0] acq_run_era;
  output wire [ACQ_EXP_W-1:0] acq_run_ef;
  output wire [ACQ_THR_W-1:0] acq_run_thr;
  output wire acq_run_fine;

  reg [ACQ_CTL_STATE_W-1:0] state;
  reg [ACQ_REQ_W-1:0] run;
  reg aborting;
  reg exp_step;
  reg [BL_W-1:0] power_bits;
  reg signed [ACQ_EXP_W-1:0] ef;
  reg [ACQ_GAIN_W-1:0] gain;
  reg [ACQ_STAGES-1:0] corr_shift;

  // Issue bookkeeping
  reg [TIMER_W-1:0] slot_left;
  reg [TIMER_W-1:0] bin_gap_left;
  reg [TIMER_W-1:0] code_gap_left;
  reg [ORD_W-1:0] cfft_issued;
  reg [ORD_W-1:0] issue_code;
  reg [FLIGHT_W-1:0] in_flight;
  reg [FLIGHT_W-1:0] coarse_owed;
  reg [UNFIN_W-1:0] unfinished;

  // Replica
  reg [ACQ_REP_STATE_W-1:0] rep_state;
  reg rep_table_wait;
  reg [ACQ_TBL_W-1:0] rep_entry;
  reg [ACQ_IDX_W-1:0] rep_count;

  // Source alignment
  reg [ACQ_SRC_LAT-1:0] go_line;
  reg [ACQ_KIND_W*ACQ_SRC_LAT-1:0] kind_line;
  reg rep_valid_s1;
  reg rep_valid_s2;
  reg rep_valid_s3;
  reg rep_chip_s1;
  reg rep_chip_s2;
  reg rep_chip_s3;

  wire [ACQ_CFG_W-1:0] run_cfg;
  wire [ACQ_CFG_W-1:0] head_cfg;
  wire [ACQ_CFG_W-1:0] fe_cfg;
  wire head_reuse;
  wire [ACQ_CODES-1:0] run_codes;
  wire [ACQ_BIN_W-1:0] run_bins;
  wire [ACQ_MS_W-1:0] run_noncoh;
  wire [ACQ_PHASE_W-1:0] run_bin_start;
  wire [ACQ_PHASE_W-1:0] run_bin_step;

  wire post_valid;
  wire [ACQ_CODE_W-1:0] unused_post_code;
  wire [ACQ_CODE_W-1:0] unused_post_bin;
  wire unused_post_first_ms;
  wire unused_post_last_ms;
  wire unused_post_first_bin;
  wire unused_post_last_bin;
  wire unused_post_ordinal;

  wire issue_valid;
  wire [ACQ_CODE_W-1:0] issue_code_id;
  wire [ACQ_CODE_W-1:0] issue_bin;
  wire [ACQ_MS_W-1:0] unused_issue_ms;
  wire [ACQ_PHASE_W-1:0] issue_word;
  wire issue_first_ms;
  wire issue_last_ms;
  wire issue_first_bin;
  wire issue_last_bin;
  wire unused_issue_ordinal;

  wire cfft_valid;
  wire [ACQ_CODE_W-1:0] cfft_code;
  wire [ACQ_CODE_W-1:0] unused_cfft_bin;
  wire [ACQ_MS_W-1:0] unused_cfft_ms;
  wire [ACQ_PHASE_W-1:0] unused_cfft_word;
  wire unused_cfft_first_ms;
  wire unused_cfft_last_ms;
  wire unused_cfft_first_bin;
  wire unused_cfft_last_bin;
  wire unused_cfft_ordinal;

  wire walk_init;
  wire results_pushed;
  wire abort_taken;
  wire issuing;
  wire slot_free;
  wire issue_code_start;
  wire corr_ok;
  wire cfft_turn;
  wire cfft_ok;
  wire fine_ok;
  wire go_fine;
  wire go_cfft;
  wire go_corr;
  wire go_any;
  wire [ACQ_KIND_W-1:0] go_kind;
  wire [ACQ_KIND_W-1:0] src_kind;
  wire [FLIGHT_W-1:0] flight_done;
  wire [T_W-1:0] exp_biased;
  wire signed [T_W-1:0] exp_half;
  wire signed [ACQ_FFT_W-1:0] rot_re_wide;
  wire signed [ACQ_FFT_W-1:0] rot_im_wide;
  wire signed [ACQ_FFT_W-1:0] rep_value;
  wire signed [ACQ_FFT_W-1:0] src_re;
  wire signed [ACQ_FFT_W-1:0] src_im;
  wire src_valid;

  // Request fields
  assign run_cfg = run[RQ_IF_LSB+:ACQ_CFG_W];
  assign head_cfg = acq_req_data[RQ_IF_LSB+:ACQ_CFG_W];
  assign head_reuse = acq_req_data[RQ_REUSE_BIT];
  assign run_codes = run[RQ_CODES_LSB+:ACQ_CODES];
  assign run_bins = run[RQ_BINS_LSB+:ACQ_BIN_W];
  assign run_noncoh = run[RQ_NONCOH_LSB+:ACQ_MS_W];
  assign run_bin_start = run[RQ_BIN_START_LSB+:ACQ_PHASE_W];
  assign run_bin_step = run[RQ_BIN_STEP_LSB+:ACQ_PHASE_W];
  assign acq_run_tag = (state == ACQ_CTL_IDLE) ? {ACQ_TAG_W{1'b0}} : run[RQ_TAG_LSB+:ACQ_TAG_W];
  assign acq_run_thr = run[RQ_THR_LSB+:ACQ_THR_W];
  assign acq_run_fine = run[RQ_FINE_BIT];
  assign acq_run_ef = ef;

  // The front follows the running request, else the next one, else the registers
  assign fe_cfg = (state != ACQ_CTL_IDLE) ? run_cfg : (acq_req_valid ? head_cfg : acq_idle_cfg);
  assign acqseq_fe_if = fe_cfg[RQ_IF_LSB+:ACQ_PHASE_W];
  assign acqseq_fe_rate = fe_cfg[RQ_RATE_LSB+:ACQ_PHASE_W];
  assign acqseq_fe_shift = fe_cfg[RQ_SH_LSB+:ACQ_SH_W];

  assign acq_req_pop = (state == ACQ_CTL_IDLE) && acq_req_valid;
  assign acq_busy = (state != ACQ_CTL_IDLE);
  assign acq_wait_ring = (state == ACQ_CTL_RING);
  assign acq_aborting = aborting;

  // Abort against completion
  // An abort in the cycle of the last result push, or later, finds the request
  // complete and is ignored. In DRAIN every code has started, so a push or
  // finish of the one unfinished code is the last.
  assign results_pushed = (state == ACQ_CTL_DRAIN) && ((unfinished == {UNFIN_W{1'b0}}) ||
      ((unfinished == {{(UNFIN_W - 1) {1'b0}}, 1'b1}) && (acq_res_push || acq_code_finished)));
  assign abort_taken = acq_abort && (state != ACQ_CTL_IDLE) && (state != ACQ_CTL_DONE) &&
      !results_pushed;

  // Search exponent from the snapshot power
  assign exp_biased = {1'b0, power_bits} - ACQ_EF_BIAS;
  assign exp_half = $signed(exp_biased) >>> 1;

  // Request sequencing
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      state <= ACQ_CTL_IDLE;
      run <= {ACQ_REQ_W{1'b0}};
      aborting <= 1'b0;
      exp_step <= 1'b0;
      power_bits <= {BL_W{1'b0}};
      ef <= {ACQ_EXP_W{1'b0}};
      gain <= {ACQ_GAIN_W{1'b0}};
      corr_shift <= {ACQ_STAGES{1'b0}};
      acqseq_ring_hold <= 1'b0;
      acqseq_cf_flush <= 1'b0;
      acq_new_request <= 1'b0;
      acq_done <= 1'b0;
      acq_aborted <= 1'b0;
      acq_done_codes <= {ACQ_CODES{1'b0}};
      acq_done_tag <= {ACQ_TAG_W{1'b0}};
      acq_run_ts <= {ACQ_COUNT_W{1'b0}};
      acq_run_era <= {ACQ_ERA_W{1'b0}};
      acq_snap_seen <= 1'b0;
      acq_snap_ef <= {ACQ_EXP_W{1'b0}};
    end else begin
      acqseq_cf_flush <= 1'b0;
      acq_new_request <= 1'b0;
      acq_done <= 1'b0;
      if (abort_taken) begin
        aborting <= 1'b1;
      end
      case (state)
        ACQ_CTL_IDLE: begin
          if (acq_req_valid) begin
            run <= acq_req_data;
            aborting <= 1'b0;
            acqseq_ring_hold <= 1'b1;
            acq_new_request <= 1'b1;
            state <= ACQ_CTL_RING;
          end
        end
        ACQ_CTL_RING: begin
          if (aborting || acq_abort) begin
            state <= ACQ_CTL_DONE;
          end else if (acqfe_ring_frozen) begin
            power_bits <= bit_length(acqfe_snap_power);
            acq_run_ts <= acqfe_snap_ts;
            acq_run_era <= acqfe_snap_era;
            exp_step <= 1'b0;
            state <= ACQ_CTL_SNAP;
          end
        end
        ACQ_CTL_SNAP: begin
          exp_step <= 1'b1;
          if (!exp_step) begin
            ef <= clamp_exp(exp_half);
          end else begin
            gain <= ef[ACQ_EXP_W-1] ? (-ef[ACQ_GAIN_W-1:0]) : {ACQ_GAIN_W{1'b0}};
            corr_shift <= ef[ACQ_EXP_W-1] ? {ACQ_STAGES{1'b0}} :
                ACQ_SHIFT_FWD[ef[ACQ_EXP_W-2:0]*ACQ_STAGES+:ACQ_STAGES];
            acq_snap_seen <= 1'b1;
            acq_snap_ef <= ef;
            state <= (aborting || acq_abort) ? ACQ_CTL_DONE : ACQ_CTL_RUN;
          end
        end
        ACQ_CTL_RUN: begin
          if (aborting || (!issue_valid && !cfft_valid)) begin
            state <= ACQ_CTL_DRAIN;
          end
        end
        ACQ_CTL_DRAIN: begin
          if ((in_flight == {FLIGHT_W{1'b0}}) && !acq_fine_busy &&
              (rep_state == ACQ_REP_IDLE) && (aborting ? (acq_result_idle &&
              (coarse_owed == {FLIGHT_W{1'b0}})) : (unfinished == {UNFIN_W{1'b0}}))) begin
            state <= ACQ_CTL_DONE;
          end
        end
        default: begin
          acq_done <= 1'b1;
          acq_aborted <= aborting;
          acq_done_codes <= run_codes;
          acq_done_tag <= run[RQ_TAG_LSB+:ACQ_TAG_W];
          acqseq_cf_flush <= 1'b1;
          aborting <= 1'b0;
          acqseq_ring_hold <= acq_req_valid && head_reuse && (head_cfg == run_cfg) &&
              acqfe_ring_frozen;
          state <= ACQ_CTL_IDLE;
        end
      endcase
    end
  end

  // Cycle counters
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      acq_cycles <= {ACQ_CYCLE_W{1'b0}};
      acq_ring_wait <= {ACQ_CYCLE_W{1'b0}};
    end else if (acq_req_pop) begin
      acq_cycles <= {ACQ_CYCLE_W{1'b0}};
      acq_ring_wait <= {ACQ_CYCLE_W{1'b0}};
    end else if (state != ACQ_CTL_IDLE) begin
      if (acq_cycles != CYCLES_MAX) begin
        acq_cycles <= acq_cycles + 1'b1;
      end
      if ((state == ACQ_CTL_RING) && !acqfe_ring_frozen && (acq_ring_wait != CYCLES_MAX)) begin
        acq_ring_wait <= acq_ring_wait + 1'b1;
      end
    end
  end

  // Walkers: front descriptors, correlation frames, code FFTs
  assign walk_init = (state == ACQ_CTL_SNAP) && exp_step;
  assign issuing = (state == ACQ_CTL_RUN) && !aborting;
  assign acqseq_cf_post = issuing && post_valid && acqfe_cf_post_ready;

  kap_acq_walk u_post (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .acq_init     (walk_init),
      .acq_codes    (run_codes),
      .acq_bins     (run_bins),
      .acq_noncoh   (run_noncoh),
      .acq_bin_start(run_bin_start),
      .acq_bin_step (run_bin_step),
      .acq_step     (acqseq_cf_post),
      .acq_valid    (post_valid),
      .acq_code     (unused_post_code),
      .acq_bin      (unused_post_bin),
      .acq_ms       (acqseq_cf_ms),
      .acq_word     (acqseq_cf_word),
      .acq_first_ms (unused_post_first_ms),
      .acq_last_ms  (unused_post_last_ms),
      .acq_first_bin(unused_post_first_bin),
      .acq_last_bin (unused_post_last_bin),
      .acq_ordinal  (unused_post_ordinal)
  );

  kap_acq_walk u_issue (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .acq_init     (walk_init),
      .acq_codes    (run_codes),
      .acq_bins     (run_bins),
      .acq_noncoh   (run_noncoh),
      .acq_bin_start(run_bin_start),
      .acq_bin_step (run_bin_step),
      .acq_step     (go_corr),
      .acq_valid    (issue_valid),
      .acq_code     (issue_code_id),
      .acq_bin      (issue_bin),
      .acq_ms       (unused_issue_ms),
      .acq_word     (issue_word),
      .acq_first_ms (issue_first_ms),
      .acq_last_ms  (issue_last_ms),
      .acq_first_bin(issue_first_bin),
      .acq_last_bin (issue_last_bin),
      .acq_ordinal  (unused_issue_ordinal)
  );

  kap_acq_walk u_cfft (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .acq_init     (walk_init),
      .acq_codes    (run_codes),
      .acq_bins     (6'd1),
      .acq_noncoh   (4'd1),
      .acq_bin_start(run_bin_start),
      .acq_bin_step (run_bin_step),
      .acq_step     (go_cfft),
      .acq_valid    (cfft_valid),
      .acq_code     (cfft_code),
      .acq_bin      (unused_cfft_bin),
      .acq_ms       (unused_cfft_ms),
      .acq_word     (unused_cfft_word),
      .acq_first_ms (unused_cfft_first_ms),
      .acq_last_ms  (unused_cfft_last_ms),
      .acq_first_bin(unused_cfft_first_bin),
      .acq_last_bin (unused_cfft_last_bin),
      .acq_ordinal  (unused_cfft_ordinal)
  );

  // Issue decisions: fine frames first, then code FFTs, then correlation frames
  assign slot_free = (slot_left == {TIMER_W{1'b0}});
  assign issue_code_start = issue_first_bin && issue_first_ms;
  assign corr_ok = issuing && issue_valid && (cfft_issued > issue_code) && acqfe_cf_ready &&
      (!issue_first_ms || (bin_gap_left == {TIMER_W{1'b0}})) &&
      (!issue_code_start || ((code_gap_left == {TIMER_W{1'b0}}) && (unfinished < 2'd2)));
  assign cfft_turn = (cfft_issued == issue_code) ||
      ((cfft_issued == issue_code + 1'b1) && issue_valid && issue_last_bin && issue_last_ms);
  assign cfft_ok = issuing && cfft_valid && (rep_state == ACQ_REP_READY) && cgen_rep_valid &&
      cfft_turn;
  assign fine_ok = (HAS_FINE_FREQ != 0) && acq_fine_ready && !aborting &&
      ((state == ACQ_CTL_RUN) || (state == ACQ_CTL_DRAIN));
  assign go_fine = slot_free && fine_ok;
  assign go_cfft = slot_free && !fine_ok && cfft_ok;
  assign go_corr = slot_free && !fine_ok && !cfft_ok && corr_ok;
  assign go_any = go_fine || go_cfft || go_corr;
  assign go_kind = go_fine ? ACQ_KIND_FINE : (go_cfft ? ACQ_KIND_CODE : ACQ_KIND_CORR);
  assign acqseq_cf_go = go_corr;
  assign acq_fine_go = go_fine;

  // Tags for the forward output side
  assign acq_fw_push = go_cfft || go_corr;
  assign acq_fw_tag[FW_CODE_BIT] = go_cfft;
  assign acq_fw_tag[FW_BUF_BIT] = go_cfft ? cfft_issued[0] : issue_code[0];
  assign acq_fw_tag[FW_TAG_LSB+FT_FIRST_BIT] = issue_first_ms;
  assign acq_fw_tag[FW_TAG_LSB+FT_LAST_BIT] = issue_last_ms;
  assign acq_fw_tag[FW_TAG_LSB+FT_LAST_BIN_BIT] = issue_last_bin;
  assign acq_fw_tag[FW_TAG_LSB+FT_BIN_LSB+:ACQ_CODE_W] = issue_bin;
  assign acq_fw_tag[FW_TAG_LSB+FT_WORD_LSB+:ACQ_PHASE_W] = issue_word;
  assign acq_fw_tag[FW_TAG_LSB+FT_CODE_LSB+:ACQ_CODE_W] = issue_code_id;

  assign flight_done = {{(FLIGHT_W - 1) {1'b0}}, acq_code_done} +
      {{(FLIGHT_W - 1) {1'b0}}, acq_corr_done} + {{(FLIGHT_W - 1) {1'b0}}, acq_short_done};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      slot_left <= {TIMER_W{1'b0}};
      bin_gap_left <= {TIMER_W{1'b0}};
      code_gap_left <= {TIMER_W{1'b0}};
      cfft_issued <= {ORD_W{1'b0}};
      issue_code <= {ORD_W{1'b0}};
      in_flight <= {FLIGHT_W{1'b0}};
      coarse_owed <= {FLIGHT_W{1'b0}};
      unfinished <= {UNFIN_W{1'b0}};
    end else begin
      if (go_any) begin
        slot_left <= go_fine ? SLOT_SHORT : SLOT_LONG;
      end else if (!slot_free) begin
        slot_left <= slot_left - 1'b1;
      end
      if (go_corr && issue_last_ms) begin
        bin_gap_left <= BIN_WAIT;
      end else if (bin_gap_left != {TIMER_W{1'b0}}) begin
        bin_gap_left <= bin_gap_left - 1'b1;
      end
      if (go_cfft) begin
        code_gap_left <= CODE_WAIT;
      end else if (code_gap_left != {TIMER_W{1'b0}}) begin
        code_gap_left <= code_gap_left - 1'b1;
      end
      if (walk_init) begin
        cfft_issued <= {ORD_W{1'b0}};
        issue_code  <= {ORD_W{1'b0}};
        unfinished  <= {UNFIN_W{1'b0}};
      end else begin
        if (go_cfft) begin
          cfft_issued <= cfft_issued + 1'b1;
        end
        if (go_corr && issue_last_bin && issue_last_ms) begin
          issue_code <= issue_code + 1'b1;
        end
        case ({
          go_corr && issue_code_start, acq_code_finished
        })
          2'b10:   unfinished <= unfinished + 1'b1;
          2'b01:   unfinished <= unfinished - 1'b1;
          default: ;
        endcase
      end
      in_flight <= in_flight + {{(FLIGHT_W - 1) {1'b0}}, go_any} - flight_done;

      // The peak search closes a code a few cycles after its last frame. An
      // aborted request waits for that coarse result, which the result stage
      // drops, because it would otherwise be taken as the next request's.
      case ({
        go_corr && issue_last_bin && issue_last_ms, acq_coarse_valid
      })
        2'b10:   coarse_owed <= coarse_owed + 1'b1;
        2'b01:   coarse_owed <= coarse_owed - 1'b1;
        default: ;
      endcase
    end
  end

  // Replica for the code FFTs: read the table entry, start, stream 2,048 chips
  assign acq_tbl_req = (rep_state == ACQ_REP_TABLE) && !rep_table_wait;
  assign acq_tbl_addr = cfft_code;
  assign acqseq_rep_mode = rep_entry[TB_MODE_BIT];
  assign acqseq_rep_g1_poly = rep_entry[TB_G1_POLY_LSB+:ACQ_LFSR_W];
  assign acqseq_rep_g2_poly = rep_entry[TB_G2_POLY_LSB+:ACQ_LFSR_W];
  assign acqseq_rep_g1_init = rep_entry[TB_G1_INIT_LSB+:ACQ_LFSR_W];
  assign acqseq_rep_g2_init = rep_entry[TB_G2_INIT_LSB+:ACQ_LFSR_W];
  assign acqseq_rep_g1_mask = rep_entry[TB_G1_MASK_LSB+:ACQ_LFSR_W];
  assign acqseq_rep_g2_mask = rep_entry[TB_G2_MASK_LSB+:ACQ_LFSR_W];
  assign acqseq_rep_nz_g1_mask = {ACQ_LFSR_W{1'b0}};
  assign acqseq_rep_nz_g2_mask = {ACQ_LFSR_W{1'b0}};
  assign acqseq_rep_sample = {ACQ_IDX_W{1'b0}};
  assign acqseq_rep_ready = (rep_state == ACQ_REP_STREAM);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rep_state <= ACQ_REP_IDLE;
      rep_table_wait <= 1'b0;
      rep_entry <= {ACQ_TBL_W{1'b0}};
      rep_count <= {ACQ_IDX_W{1'b0}};
      acqseq_rep_start <= 1'b0;
      acqseq_rep_stop <= 1'b0;
    end else begin
      acqseq_rep_start <= 1'b0;
      acqseq_rep_stop  <= 1'b0;
      case (rep_state)
        ACQ_REP_IDLE: begin
          if (issuing && cfft_valid) begin
            rep_state <= ACQ_REP_TABLE;
          end
        end
        ACQ_REP_TABLE: begin
          rep_table_wait <= acq_tbl_gnt;
          if (aborting) begin
            rep_state <= ACQ_REP_IDLE;
            rep_table_wait <= 1'b0;
          end else if (rep_table_wait) begin
            rep_entry <= acq_tbl_data;
            acqseq_rep_start <= 1'b1;
            rep_state <= ACQ_REP_READY;
          end
        end
        ACQ_REP_READY: begin
          if (aborting) begin
            acqseq_rep_stop <= 1'b1;
            rep_state <= ACQ_REP_IDLE;
          end else if (go_cfft) begin
            rep_count <= {ACQ_IDX_W{1'b0}};
            rep_state <= ACQ_REP_STREAM;
          end
        end
        default: begin
          rep_count <= rep_count + 1'b1;
          if (rep_count == REP_LAST) begin
            acqseq_rep_stop <= 1'b1;
            rep_state <= ACQ_REP_IDLE;
          end
        end
      endcase
    end
  end

  // Sources line up at the forward engine's input
  assign rep_value = rep_chip_s3 ? CODE_NEG : CODE_POS;
  assign rot_re_wide = $signed(
      {{(ACQ_FFT_W - ACQ_ROT_W) {acqfe_rot_re[ACQ_ROT_W-1]}}, acqfe_rot_re}
  ) <<< gain;
  assign rot_im_wide = $signed(
      {{(ACQ_FFT_W - ACQ_ROT_W) {acqfe_rot_im[ACQ_ROT_W-1]}}, acqfe_rot_im}
  ) <<< gain;
  assign src_valid = acqfe_rot_valid || rep_valid_s3 || acq_fine_src_valid;
  assign src_re = acqfe_rot_valid ? rot_re_wide : (rep_valid_s3 ? rep_value : acq_fine_src_re);
  assign src_im = acqfe_rot_valid ? rot_im_wide : (rep_valid_s3 ? {ACQ_FFT_W{1'b0}} :
      acq_fine_src_im);
  assign src_kind = kind_line[ACQ_KIND_W*(ACQ_SRC_LAT-1)+:ACQ_KIND_W];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      go_line <= {ACQ_SRC_LAT{1'b0}};
      kind_line <= {(ACQ_KIND_W * ACQ_SRC_LAT) {1'b0}};
      rep_valid_s1 <= 1'b0;
      rep_valid_s2 <= 1'b0;
      rep_valid_s3 <= 1'b0;
      fft_fwd_in_valid <= 1'b0;
      fft_fwd_in_first <= 1'b0;
      fft_fwd_in_short <= 1'b0;
      fft_fwd_in_shift <= {ACQ_STAGES{1'b0}};
    end else begin
      go_line <= {go_line[ACQ_SRC_LAT-2:0], go_any};
      kind_line <= {kind_line[ACQ_KIND_W*(ACQ_SRC_LAT-1)-1:0], go_kind};
      rep_valid_s1 <= acqseq_rep_ready;
      rep_valid_s2 <= rep_valid_s1;
      rep_valid_s3 <= rep_valid_s2;
      fft_fwd_in_valid <= src_valid;
      fft_fwd_in_first <= go_line[ACQ_SRC_LAT-1];
      if (go_line[ACQ_SRC_LAT-1]) begin
        fft_fwd_in_short <= (src_kind == ACQ_KIND_FINE);
        fft_fwd_in_shift <= (src_kind == ACQ_KIND_FINE) ? ACQ_SHIFT_FINE :
            ((src_kind == ACQ_KIND_CODE) ? ACQ_SHIFT_CODE : corr_shift);
      end
    end
  end

  always @(posedge clk_core) begin
    rep_chip_s1   <= cgen_rep_chip;
    rep_chip_s2   <= rep_chip_s1;
    rep_chip_s3   <= rep_chip_s2;
    fft_fwd_in_re <= src_re;
    fft_fwd_in_im <= src_im;
  end

  function [BL_W-1:0] bit_length;
    input [ACQ_POWER_W-1:0] value;
    integer k;
    begin
      bit_length = {BL_W{1'b0}};
      for (k = 0; k < ACQ_POWER_W; k = k + 1) begin
        if (value[k]) begin
          bit_length = k[BL_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function signed [ACQ_EXP_W-1:0] clamp_exp;
    input signed [T_W-1:0] value;
    begin
      if (value < EF_LOW) begin
        clamp_exp = ACQ_EF_MIN;
      end else if (value > EF_HIGH) begin
        clamp_exp = ACQ_EF_MAX;
      end else begin
        clamp_exp = value[ACQ_EXP_W-1:0];
      end
    end
  endfunction

endmodule
