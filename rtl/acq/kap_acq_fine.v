// Fine frequency stage. It reads the whole snapshot beside the coarse stream,
// rotates it at the coarse bin with a continuous phase, strips the code at the
// coarse code phase and dumps every 256 samples. The 80 dumps are squared to
// remove the data sign and kept until the sequencer gives the forward engine
// a 256-point slot; the zero padding is generated on the fly. The peak bin of
// that frame is the fine Doppler.
module kap_acq_fine (
    clk_core,
    rst_core_n,
    acq_start,
    acq_entry,
    acq_tau,
    acq_word,
    acq_ef,
    acq_kill,
    acq_busy,
    acq_done,
    acq_bin,
    acqseq_frep_start,
    acqseq_frep_stop,
    acqseq_frep_mode,
    acqseq_frep_g1_poly,
    acqseq_frep_g2_poly,
    acqseq_frep_g1_init,
    acqseq_frep_g2_init,
    acqseq_frep_g1_mask,
    acqseq_frep_g2_mask,
    acqseq_frep_nz_g1_mask,
    acqseq_frep_nz_g2_mask,
    acqseq_frep_sample,
    cgen_frep_valid,
    acqseq_frep_ready,
    cgen_frep_chip,
    acq_rd_req,
    acq_rd_addr,
    acq_rd_gnt,
    acq_rd_valid,
    acq_rd_data,
    acq_frame_ready,
    acq_frame_go,
    acq_src_valid,
    acq_src_re,
    acq_src_im,
    fft_fwd_valid,
    fft_fwd_short,
    fft_fwd_index,
    fft_fwd_re,
    fft_fwd_im,
    acq_short_done
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam J_W = 15;
  localparam [J_W-1:0] J_LAST = ACQ_RING_SAMPLES - 1;
  localparam [ACQ_RING_AW-1:0] WORD_LAST = ACQ_RING_WORDS - 1;
  localparam [ACQ_DUMP_AW-1:0] DUMP_LAST = ACQ_DUMPS - 1;
  localparam [ACQ_FINE_BIN_W-1:0] DUMPS = ACQ_DUMPS;
  localparam [ACQ_FINE_BIN_W-1:0] FRAME_LAST = 8'd255;
  localparam [ACQ_FINE_AW:0] WORDS_FULL = ACQ_FINE_DEPTH;
  localparam TAG_W = 2;
  localparam SH_W = 5;
  localparam ROUND_W = ACQ_DUMP_W + 1;
  localparam SQ_W = 2 * ACQ_FE_W;
  localparam Q_W = SQ_W + 1;
  localparam MAG_W = 2 * ACQ_FFT_W + 1;
  localparam E_HALF_W = ACQ_FE_W / 2;
  localparam E_PART_W = ACQ_FE_W + E_HALF_W + 1;
  localparam X_HALF_W = ACQ_FFT_W / 2;
  localparam X_PART_W = ACQ_FFT_W + X_HALF_W + 1;
  localparam signed [ROUND_W-1:0] FE_MAX = 32767;
  localparam signed [ROUND_W-1:0] FE_MIN = -32768;
  localparam signed [Q_W-1:0] Q_MAX = 524287;
  localparam signed [Q_W-1:0] Q_MIN = -524288;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_start;
  input wire [ACQ_TBL_W-1:0] acq_entry;
  input wire [ACQ_IDX_W-1:0] acq_tau;
  input wire [ACQ_PHASE_W-1:0] acq_word;
  input signed [ACQ_EXP_W-1:0] acq_ef;
  input wire acq_kill;
  output wire acq_busy;
  output reg acq_done;
  output reg [ACQ_FINE_BIN_W-1:0] acq_bin;
  output reg acqseq_frep_start;
  output reg acqseq_frep_stop;
  output wire acqseq_frep_mode;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g1_poly;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g2_poly;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g1_init;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g2_init;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g1_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_g2_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_nz_g1_mask;
  output wire [ACQ_LFSR_W-1:0] acqseq_frep_nz_g2_mask;
  output wire [ACQ_IDX_W-1:0] acqseq_frep_sample;
  input wire cgen_frep_valid;
  output wire acqseq_frep_ready;
  input wire cgen_frep_chip;
  output wire acq_rd_req;
  output wire [ACQ_RING_AW-1:0] acq_rd_addr;
  input wire acq_rd_gnt;
  input wire acq_rd_valid;
  input wire [ACQ_WORD_W-1:0] acq_rd_data;
  output wire acq_frame_ready;
  input wire acq_frame_go;
  output reg acq_src_valid;
  output reg signed [ACQ_FFT_W-1:0] acq_src_re;
  output reg signed [ACQ_FFT_W-1:0] acq_src_im;
  input wire fft_fwd_valid;
  input wire fft_fwd_short;
  input wire [ACQ_IDX_W-1:0] fft_fwd_index;
  input signed [ACQ_FFT_W-1:0] fft_fwd_re;
  input signed [ACQ_FFT_W-1:0] fft_fwd_im;
  output reg acq_short_done;

  reg [ACQ_FINE_STATE_W-1:0] state;
  reg [ACQ_TBL_W-1:0] entry;
  reg [ACQ_IDX_W-1:0] start_sample;
  reg [ACQ_PHASE_W-1:0] word;
  reg [SH_W-1:0] shift;

  // Snapshot reads
  reg rd_active;
  reg [ACQ_RING_AW-1:0] rd_rel;
  reg [ACQ_FINE_AW:0] rd_pending;
  wire unused_words_full;
  wire [ACQ_IDX_W-ACQ_FINE_BIN_W-1:0] unused_index_high;
  wire words_empty;
  wire [ACQ_WORD_W-1:0] words_head;
  wire [ACQ_FINE_AW:0] words_level;

  // Sample engine
  reg strip_active;
  reg [J_W-1:0] sample_index;
  reg [ACQ_PHASE_W-1:0] phase;
  wire consume;
  wire [ACQ_IQ_W-1:0] sample;
  wire [TAG_W-1:0] rot_tag_in;
  wire rot_valid;
  wire signed [ACQ_ROT_W-1:0] rot_re;
  wire signed [ACQ_ROT_W-1:0] rot_im;
  wire [TAG_W-1:0] rot_tag;

  // Dumps
  reg strip_valid_s1;
  reg dump_end_s1;
  reg signed [ACQ_ROT_W-1:0] z_re_s1;
  reg signed [ACQ_ROT_W-1:0] z_im_s1;
  reg signed [ACQ_DUMP_W-1:0] acc_re;
  reg signed [ACQ_DUMP_W-1:0] acc_im;
  reg dump_valid_s2;
  reg signed [ACQ_DUMP_W-1:0] dump_re_s2;
  reg signed [ACQ_DUMP_W-1:0] dump_im_s2;
  reg dump_valid_s3;
  reg signed [ROUND_W-1:0] round_re_s3;
  reg signed [ROUND_W-1:0] round_im_s3;
  reg dump_valid_s4;
  reg signed [ACQ_FE_W-1:0] e_re_s4;
  reg signed [ACQ_FE_W-1:0] e_im_s4;
  reg dump_valid_s5;
  reg signed [E_PART_W-1:0] re_sq_high_s5;
  reg signed [E_PART_W-1:0] re_sq_low_s5;
  reg signed [E_PART_W-1:0] im_sq_high_s5;
  reg signed [E_PART_W-1:0] im_sq_low_s5;
  reg signed [E_PART_W-1:0] cross_high_s5;
  reg signed [E_PART_W-1:0] cross_low_s5;
  reg dump_valid_s6;
  reg signed [Q_W-1:0] q_re_s6;
  reg signed [Q_W-1:0] q_im_s6;
  reg dump_valid_s7;
  reg signed [ACQ_FFT_W-1:0] q_re_s7;
  reg signed [ACQ_FFT_W-1:0] q_im_s7;
  wire signed [E_HALF_W:0] e_re_high;
  wire signed [E_HALF_W:0] e_re_low;
  wire signed [E_HALF_W:0] e_im_high;
  wire signed [E_HALF_W:0] e_im_low;
  reg [ACQ_DUMP_AW-1:0] dump_count;
  wire signed [ACQ_DUMP_W-1:0] acc_re_sum;
  wire signed [ACQ_DUMP_W-1:0] acc_im_sum;
  wire signed [ROUND_W-1:0] round_half;
  wire signed [ROUND_W-1:0] shifted_re;
  wire signed [ROUND_W-1:0] shifted_im;

  // Short frame source
  reg frame_run;
  reg [ACQ_FINE_BIN_W-1:0] frame_count;
  reg frame_valid_s1;
  reg frame_data_s1;
  reg frame_valid_s2;
  reg signed [ACQ_FFT_W-1:0] frame_re_s2;
  reg signed [ACQ_FFT_W-1:0] frame_im_s2;
  wire [2*ACQ_FFT_W-1:0] dump_rd_data;
  wire frame_read;

  // Peak of the short frame
  reg short_valid_s1;
  reg [ACQ_FINE_BIN_W-1:0] short_index_s1;
  reg signed [ACQ_FFT_W-1:0] short_re_s1;
  reg signed [ACQ_FFT_W-1:0] short_im_s1;
  reg short_valid_s2;
  reg [ACQ_FINE_BIN_W-1:0] short_index_s2;
  reg signed [X_PART_W-1:0] short_re_high_s2;
  reg signed [X_PART_W-1:0] short_re_low_s2;
  reg signed [X_PART_W-1:0] short_im_high_s2;
  reg signed [X_PART_W-1:0] short_im_low_s2;
  reg short_valid_s3;
  reg [ACQ_FINE_BIN_W-1:0] short_index_s3;
  reg signed [X_PART_W-1:0] short_high_s3;
  reg signed [X_PART_W-1:0] short_low_s3;
  reg short_valid_s4;
  reg [ACQ_FINE_BIN_W-1:0] short_index_s4;
  reg [MAG_W-1:0] short_mag_s4;
  wire signed [MAG_W-1:0] short_mag_sum;
  wire signed [X_HALF_W:0] short_re_high;
  wire signed [X_HALF_W:0] short_re_low;
  wire signed [X_HALF_W:0] short_im_high;
  wire signed [X_HALF_W:0] short_im_low;

  // Half products widened to the sums
  wire signed [Q_W-1:0] re_sq_high_wide = {
    {(Q_W - E_PART_W) {re_sq_high_s5[E_PART_W-1]}}, re_sq_high_s5
  };
  wire signed [Q_W-1:0] re_sq_low_wide = {
    {(Q_W - E_PART_W) {re_sq_low_s5[E_PART_W-1]}}, re_sq_low_s5
  };
  wire signed [Q_W-1:0] im_sq_high_wide = {
    {(Q_W - E_PART_W) {im_sq_high_s5[E_PART_W-1]}}, im_sq_high_s5
  };
  wire signed [Q_W-1:0] im_sq_low_wide = {
    {(Q_W - E_PART_W) {im_sq_low_s5[E_PART_W-1]}}, im_sq_low_s5
  };
  wire signed [Q_W-1:0] cross_high_wide = {
    {(Q_W - E_PART_W) {cross_high_s5[E_PART_W-1]}}, cross_high_s5
  };
  wire signed [Q_W-1:0] cross_low_wide = {
    {(Q_W - E_PART_W) {cross_low_s5[E_PART_W-1]}}, cross_low_s5
  };
  reg [ACQ_FINE_BIN_W-1:0] short_count;
  reg [MAG_W-1:0] best_mag;
  reg [ACQ_FINE_BIN_W-1:0] best_index;
  wire short_better;

  // Request
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      entry <= {ACQ_TBL_W{1'b0}};
      start_sample <= {ACQ_IDX_W{1'b0}};
      word <= {ACQ_PHASE_W{1'b0}};
      shift <= {SH_W{1'b0}};
    end else if (acq_start) begin
      entry <= acq_entry;
      start_sample <= {ACQ_IDX_W{1'b0}} - acq_tau;
      word <= acq_word;
      shift <= {{(SH_W - ACQ_EXP_W) {acq_ef[ACQ_EXP_W-1]}}, acq_ef} + ACQ_FINE_SHIFT_BIAS;
    end
  end

  assign acqseq_frep_mode = entry[TB_MODE_BIT];
  assign acqseq_frep_g1_poly = entry[TB_G1_POLY_LSB+:ACQ_LFSR_W];
  assign acqseq_frep_g2_poly = entry[TB_G2_POLY_LSB+:ACQ_LFSR_W];
  assign acqseq_frep_g1_init = entry[TB_G1_INIT_LSB+:ACQ_LFSR_W];
  assign acqseq_frep_g2_init = entry[TB_G2_INIT_LSB+:ACQ_LFSR_W];
  assign acqseq_frep_g1_mask = entry[TB_G1_MASK_LSB+:ACQ_LFSR_W];
  assign acqseq_frep_g2_mask = entry[TB_G2_MASK_LSB+:ACQ_LFSR_W];
  assign acqseq_frep_nz_g1_mask = {ACQ_LFSR_W{1'b0}};
  assign acqseq_frep_nz_g2_mask = {ACQ_LFSR_W{1'b0}};
  assign acqseq_frep_sample = start_sample;

  // Sequencing
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      state <= ACQ_FINE_IDLE;
      acqseq_frep_start <= 1'b0;
      acqseq_frep_stop <= 1'b0;
      acq_done <= 1'b0;
      acq_bin <= {ACQ_FINE_BIN_W{1'b0}};
    end else begin
      acqseq_frep_start <= 1'b0;
      acqseq_frep_stop <= 1'b0;
      acq_done <= 1'b0;
      if (acq_kill) begin
        if (state != ACQ_FINE_IDLE) begin
          acqseq_frep_stop <= 1'b1;
        end
        state <= ACQ_FINE_IDLE;
      end else begin
        case (state)
          ACQ_FINE_IDLE: begin
            if (acq_start) begin
              state <= ACQ_FINE_STRIP;
              acqseq_frep_start <= 1'b1;
            end
          end
          ACQ_FINE_STRIP: begin
            if (consume && (sample_index == J_LAST)) begin
              acqseq_frep_stop <= 1'b1;
            end
            if (dump_valid_s7 && (dump_count == DUMP_LAST)) begin
              state <= ACQ_FINE_READY;
            end
          end
          ACQ_FINE_READY: begin
            if (acq_frame_go) begin
              state <= ACQ_FINE_FRAME;
            end
          end
          ACQ_FINE_FRAME: begin
            if (frame_run && (frame_count == FRAME_LAST)) begin
              state <= ACQ_FINE_PEAK;
            end
          end
          default: begin
            if (short_valid_s4 && (short_count == FRAME_LAST)) begin
              state <= ACQ_FINE_IDLE;
              acq_done <= 1'b1;
              acq_bin <= short_better ? short_index_s4 : best_index;
            end
          end
        endcase
      end
    end
  end

  assign acq_busy = (state != ACQ_FINE_IDLE) || frame_run || rd_active ||
      (rd_pending != {(ACQ_FINE_AW + 1) {1'b0}});
  assign acq_frame_ready = (state == ACQ_FINE_READY);

  // Snapshot reads, kept at most four words ahead
  assign acq_rd_req = rd_active && !acq_kill && ((words_level + rd_pending) < WORDS_FULL);
  assign acq_rd_addr = rd_rel;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rd_active  <= 1'b0;
      rd_rel     <= {ACQ_RING_AW{1'b0}};
      rd_pending <= {(ACQ_FINE_AW + 1) {1'b0}};
    end else begin
      if (acq_kill) begin
        rd_active <= 1'b0;
      end else if (acq_start && (state == ACQ_FINE_IDLE)) begin
        rd_active <= 1'b1;
        rd_rel <= {ACQ_RING_AW{1'b0}};
      end else if (acq_rd_gnt) begin
        rd_rel <= rd_rel + 1'b1;
        if (rd_rel == WORD_LAST) begin
          rd_active <= 1'b0;
        end
      end
      case ({
        acq_rd_gnt, acq_rd_valid
      })
        2'b10:   rd_pending <= rd_pending + 1'b1;
        2'b01:   rd_pending <= rd_pending - 1'b1;
        default: ;
      endcase
    end
  end

  kap_fifo #(
      .WIDTH (ACQ_WORD_W),
      .DEPTH (ACQ_FINE_DEPTH),
      .ADDR_W(ACQ_FINE_AW)
  ) u_words (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .clear    (acq_kill || (state == ACQ_FINE_IDLE)),
      .push     (acq_rd_valid),
      .push_data(acq_rd_data),
      .full     (unused_words_full),
      .pop      (consume && (sample_index[1:0] == 2'd3)),
      .pop_data (words_head),
      .empty    (words_empty),
      .level    (words_level)
  );

  // One sample per cycle while both the snapshot word and the chip are there
  assign consume = strip_active && !words_empty && cgen_frep_valid && !acq_kill;
  assign acqseq_frep_ready = consume;
  assign sample = words_head[sample_index[1:0]*ACQ_IQ_W+:ACQ_IQ_W];
  assign rot_tag_in = {sample_index[ACQ_FINE_BIN_W-1:0] == {ACQ_FINE_BIN_W{1'b1}}, cgen_frep_chip};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      strip_active <= 1'b0;
      sample_index <= {J_W{1'b0}};
      phase <= {ACQ_PHASE_W{1'b0}};
    end else if (acq_kill) begin
      strip_active <= 1'b0;
    end else if (acq_start && (state == ACQ_FINE_IDLE)) begin
      strip_active <= 1'b1;
      sample_index <= {J_W{1'b0}};
      phase <= {ACQ_PHASE_W{1'b0}};
    end else if (consume) begin
      sample_index <= sample_index + 1'b1;
      phase <= phase + word;
      if (sample_index == J_LAST) begin
        strip_active <= 1'b0;
      end
    end
  end

  kap_acq_rotator #(
      .IN_W (ACQ_SMP_W),
      .TAG_W(TAG_W)
  ) u_rotator (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .acq_in_valid (consume),
      .acq_in_i     (sample[0+:ACQ_SMP_W]),
      .acq_in_q     (sample[ACQ_SMP_W+:ACQ_SMP_W]),
      .acq_in_index (phase[ACQ_PHASE_W-1-:ACQ_TAB_IDX_W]),
      .acq_in_tag   (rot_tag_in),
      .acq_out_valid(rot_valid),
      .acq_out_re   (rot_re),
      .acq_out_im   (rot_im),
      .acq_out_tag  (rot_tag)
  );

  // Code strip and dumps
  assign acc_re_sum = acc_re + {{(ACQ_DUMP_W - ACQ_ROT_W) {z_re_s1[ACQ_ROT_W-1]}}, z_re_s1};
  assign acc_im_sum = acc_im + {{(ACQ_DUMP_W - ACQ_ROT_W) {z_im_s1[ACQ_ROT_W-1]}}, z_im_s1};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      strip_valid_s1 <= 1'b0;
      dump_end_s1 <= 1'b0;
      acc_re <= {ACQ_DUMP_W{1'b0}};
      acc_im <= {ACQ_DUMP_W{1'b0}};
      dump_valid_s2 <= 1'b0;
      dump_valid_s3 <= 1'b0;
      dump_valid_s4 <= 1'b0;
      dump_valid_s5 <= 1'b0;
      dump_valid_s6 <= 1'b0;
      dump_valid_s7 <= 1'b0;
      dump_count <= {ACQ_DUMP_AW{1'b0}};
    end else begin
      strip_valid_s1 <= rot_valid && (state == ACQ_FINE_STRIP);
      dump_end_s1 <= rot_tag[1];
      dump_valid_s2 <= strip_valid_s1 && dump_end_s1;
      dump_valid_s3 <= dump_valid_s2;
      dump_valid_s4 <= dump_valid_s3;
      dump_valid_s5 <= dump_valid_s4;
      dump_valid_s6 <= dump_valid_s5;
      dump_valid_s7 <= dump_valid_s6;
      if (acq_start && (state == ACQ_FINE_IDLE)) begin
        acc_re <= {ACQ_DUMP_W{1'b0}};
        acc_im <= {ACQ_DUMP_W{1'b0}};
        dump_count <= {ACQ_DUMP_AW{1'b0}};
      end else begin
        if (strip_valid_s1) begin
          if (dump_end_s1) begin
            acc_re <= {ACQ_DUMP_W{1'b0}};
            acc_im <= {ACQ_DUMP_W{1'b0}};
          end else begin
            acc_re <= acc_re_sum;
            acc_im <= acc_im_sum;
          end
        end
        if (dump_valid_s7) begin
          dump_count <= (dump_count == DUMP_LAST) ? {ACQ_DUMP_AW{1'b0}} : dump_count + 1'b1;
        end
      end
    end
  end

  assign round_half = {{(ROUND_W - 1) {1'b0}}, 1'b1} <<< (shift - 1'b1);
  assign shifted_re = round_re_s3 >>> shift;
  assign shifted_im = round_im_s3 >>> shift;

  always @(posedge clk_core) begin
    z_re_s1 <= rot_tag[0] ? -rot_re : rot_re;
    z_im_s1 <= rot_tag[0] ? -rot_im : rot_im;
    dump_re_s2 <= acc_re_sum;
    dump_im_s2 <= acc_im_sum;
    round_re_s3 <= dump_re_s2 + round_half;
    round_im_s3 <= dump_im_s2 + round_half;
    e_re_s4 <= sat16(shifted_re);
    e_im_s4 <= sat16(shifted_im);

    // Squares in half products, summed, then saturated
    re_sq_high_s5 <= e_re_s4 * e_re_high;
    re_sq_low_s5 <= e_re_s4 * e_re_low;
    im_sq_high_s5 <= e_im_s4 * e_im_high;
    im_sq_low_s5 <= e_im_s4 * e_im_low;
    cross_high_s5 <= e_re_s4 * e_im_high;
    cross_low_s5 <= e_re_s4 * e_im_low;
    q_re_s6 <= ((re_sq_high_wide - im_sq_high_wide) <<< E_HALF_W) + re_sq_low_wide - im_sq_low_wide;
    q_im_s6 <= ((cross_high_wide <<< E_HALF_W) + cross_low_wide) <<< 1;
    q_re_s7 <= sat20(q_re_s6);
    q_im_s7 <= sat20(q_im_s6);
  end

  assign e_re_high = {e_re_s4[ACQ_FE_W-1], e_re_s4[ACQ_FE_W-1:E_HALF_W]};
  assign e_re_low  = {1'b0, e_re_s4[E_HALF_W-1:0]};
  assign e_im_high = {e_im_s4[ACQ_FE_W-1], e_im_s4[ACQ_FE_W-1:E_HALF_W]};
  assign e_im_low  = {1'b0, e_im_s4[E_HALF_W-1:0]};

  kap_ram_1r1w #(
      .WIDTH (2 * ACQ_FFT_W),
      .DEPTH (ACQ_DUMPS),
      .ADDR_W(ACQ_DUMP_AW)
  ) u_dumps (
      .clk    (clk_core),
      .wr_en  (dump_valid_s7),
      .wr_addr(dump_count),
      .wr_data({q_im_s7, q_re_s7}),
      .rd_en  (frame_read),
      .rd_addr(frame_count[ACQ_DUMP_AW-1:0]),
      .rd_data(dump_rd_data)
  );

  // Short frame source: the 80 squared dumps, then zeros
  assign frame_read = frame_run && (frame_count < DUMPS);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      frame_run <= 1'b0;
      frame_count <= {ACQ_FINE_BIN_W{1'b0}};
      frame_valid_s1 <= 1'b0;
      frame_data_s1 <= 1'b0;
      frame_valid_s2 <= 1'b0;
      acq_src_valid <= 1'b0;
    end else begin
      if (acq_frame_go && (state == ACQ_FINE_READY)) begin
        frame_run   <= 1'b1;
        frame_count <= {ACQ_FINE_BIN_W{1'b0}};
      end else if (frame_run) begin
        frame_count <= frame_count + 1'b1;
        if (frame_count == FRAME_LAST) begin
          frame_run <= 1'b0;
        end
      end
      frame_valid_s1 <= frame_run;
      frame_data_s1  <= frame_read;
      frame_valid_s2 <= frame_valid_s1;
      acq_src_valid  <= frame_valid_s2;
    end
  end

  always @(posedge clk_core) begin
    frame_re_s2 <= frame_data_s1 ? dump_rd_data[0+:ACQ_FFT_W] : {ACQ_FFT_W{1'b0}};
    frame_im_s2 <= frame_data_s1 ? dump_rd_data[ACQ_FFT_W+:ACQ_FFT_W] : {ACQ_FFT_W{1'b0}};
    acq_src_re  <= frame_re_s2;
    acq_src_im  <= frame_im_s2;
  end

  // Peak bin of the short frame, the lowest index on a tie
  assign short_better = (short_count == {ACQ_FINE_BIN_W{1'b0}}) || (short_mag_s4 > best_mag) ||
      ((short_mag_s4 == best_mag) && (short_index_s4 < best_index));

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      short_valid_s1 <= 1'b0;
      short_valid_s2 <= 1'b0;
      short_valid_s3 <= 1'b0;
      short_valid_s4 <= 1'b0;
      short_count <= {ACQ_FINE_BIN_W{1'b0}};
      best_mag <= {MAG_W{1'b0}};
      best_index <= {ACQ_FINE_BIN_W{1'b0}};
      acq_short_done <= 1'b0;
    end else begin
      short_valid_s1 <= fft_fwd_valid && fft_fwd_short;
      short_valid_s2 <= short_valid_s1;
      short_valid_s3 <= short_valid_s2;
      short_valid_s4 <= short_valid_s3;
      acq_short_done <= short_valid_s4 && (short_count == FRAME_LAST);
      if (short_valid_s4) begin
        short_count <= short_count + 1'b1;
        if (short_better) begin
          best_mag   <= short_mag_s4;
          best_index <= short_index_s4;
        end
      end
    end
  end

  // A 256-point frame indexes bins 0 to 255
  assign unused_index_high = fft_fwd_index[ACQ_IDX_W-1:ACQ_FINE_BIN_W];

  assign short_re_high = {short_re_s1[ACQ_FFT_W-1], short_re_s1[ACQ_FFT_W-1:X_HALF_W]};
  assign short_re_low = {1'b0, short_re_s1[X_HALF_W-1:0]};
  assign short_im_high = {short_im_s1[ACQ_FFT_W-1], short_im_s1[ACQ_FFT_W-1:X_HALF_W]};
  assign short_im_low = {1'b0, short_im_s1[X_HALF_W-1:0]};
  assign short_mag_sum = {short_high_s3, {X_HALF_W{1'b0}}} +
      {{X_HALF_W{short_low_s3[X_PART_W-1]}}, short_low_s3};

  // The enable keeps these apart from the spectrum path's copy of the same
  // output, so the multipliers get registers of their own
  always @(posedge clk_core) begin
    if (fft_fwd_valid && fft_fwd_short) begin
      short_index_s1 <= fft_fwd_index[ACQ_FINE_BIN_W-1:0];
      short_re_s1 <= fft_fwd_re;
      short_im_s1 <= fft_fwd_im;
    end
  end

  always @(posedge clk_core) begin
    short_index_s2 <= short_index_s1;
    short_re_high_s2 <= short_re_s1 * short_re_high;
    short_re_low_s2 <= short_re_s1 * short_re_low;
    short_im_high_s2 <= short_im_s1 * short_im_high;
    short_im_low_s2 <= short_im_s1 * short_im_low;
    short_index_s3 <= short_index_s2;
    short_high_s3 <= short_re_high_s2 + short_im_high_s2;
    short_low_s3 <= short_re_low_s2 + short_im_low_s2;
    short_index_s4 <= short_index_s3;
    short_mag_s4 <= short_mag_sum;
  end

  function signed [ACQ_FE_W-1:0] sat16;
    input signed [ROUND_W-1:0] value;
    begin
      if (value > FE_MAX) begin
        sat16 = FE_MAX[ACQ_FE_W-1:0];
      end else if (value < FE_MIN) begin
        sat16 = FE_MIN[ACQ_FE_W-1:0];
      end else begin
        sat16 = value[ACQ_FE_W-1:0];
      end
    end
  endfunction

  function signed [ACQ_FFT_W-1:0] sat20;
    input signed [Q_W-1:0] value;
    begin
      if (value > Q_MAX) begin
        sat20 = Q_MAX[ACQ_FFT_W-1:0];
      end else if (value < Q_MIN) begin
        sat20 = Q_MIN[ACQ_FFT_W-1:0];
      end else begin
        sat20 = value[ACQ_FFT_W-1:0];
      end
    end
  endfunction

endmodule
