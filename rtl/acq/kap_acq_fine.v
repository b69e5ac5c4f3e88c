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
  localparam Q_LOW_W = 17;
  localparam Q_HIGH_W = Q_W - Q_LOW_W;
  localparam MAG_W = 2 * ACQ_FFT_W + 1;
  localparam MAG_LOW_W = 20;
  localparam MAG_HIGH_W = MAG_W - MAG_LOW_W;
  localparam E_HALF_W = ACQ_FE_W / 2;
  localparam E_PROD_W = 2 * E_HALF_W;
  localparam X_HALF_W = ACQ_FFT_W / 2;
  localparam X_PROD_W = 2 * X_HALF_W;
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
  reg signed [ROUND_W-1:0] round_half;
  wire [SH_W-1:0] shift_next;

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
  reg [E_PROD_W-1:0] re_high_sq_s5;
  reg [E_PROD_W-1:0] re_high_low_s5;
  reg [E_PROD_W-1:0] re_low_sq_s5;
  reg [E_PROD_W-1:0] im_high_sq_s5;
  reg [E_PROD_W-1:0] im_high_low_s5;
  reg [E_PROD_W-1:0] im_low_sq_s5;
  reg [E_PROD_W-1:0] cross_high_high_s5;
  reg [E_PROD_W-1:0] cross_high_low_s5;
  reg [E_PROD_W-1:0] cross_low_high_s5;
  reg [E_PROD_W-1:0] cross_low_low_s5;
  reg [ACQ_FE_W-1:0] re_offset_s5;
  reg [ACQ_FE_W-1:0] im_offset_s5;
  reg dump_valid_s6;
  reg [Q_LOW_W:0] q_re_low_s6;
  reg [Q_HIGH_W-1:0] q_re_save_s6;
  reg [Q_HIGH_W-1:0] q_re_carry_s6;
  reg [Q_LOW_W:0] q_im_low_s6;
  reg [Q_HIGH_W-1:0] q_im_save_s6;
  reg [Q_HIGH_W-1:0] q_im_carry_s6;
  reg dump_valid_s7;
  reg signed [ACQ_FFT_W-1:0] q_re_s7;
  reg signed [ACQ_FFT_W-1:0] q_im_s7;
  wire [ACQ_FE_W-1:0] re_offset;
  wire [ACQ_FE_W-1:0] im_offset;
  wire [E_HALF_W-1:0] re_high;
  wire [E_HALF_W-1:0] re_low;
  wire [E_HALF_W-1:0] im_high;
  wire [E_HALF_W-1:0] im_low;
  wire [Q_W-1:0] re_term0;
  wire [Q_W-1:0] re_term1;
  wire [Q_W-1:0] re_term2;
  wire [Q_W-1:0] re_term3;
  wire [Q_W-1:0] re_term4;
  wire [Q_W-1:0] re_term5;
  wire [Q_W-1:0] im_term0;
  wire [Q_W-1:0] im_term1;
  wire [Q_W-1:0] im_term2;
  wire [Q_W-1:0] im_term3;
  wire [Q_W-1:0] im_term4;
  wire [Q_W-1:0] re_save0;
  wire [Q_W-1:0] re_carry0;
  wire [Q_W-1:0] re_save1;
  wire [Q_W-1:0] re_carry1;
  wire [Q_W-1:0] re_save2;
  wire [Q_W-1:0] re_carry2;
  wire [Q_W-1:0] re_save3;
  wire [Q_W-1:0] re_carry3;
  wire [Q_W-1:0] im_save0;
  wire [Q_W-1:0] im_carry0;
  wire [Q_W-1:0] im_save1;
  wire [Q_W-1:0] im_carry1;
  wire [Q_W-1:0] im_save2;
  wire [Q_W-1:0] im_carry2;
  wire signed [Q_W-1:0] q_re_sum;
  wire signed [Q_W-1:0] q_im_sum;
  reg [ACQ_DUMP_AW-1:0] dump_count;
  wire signed [ACQ_DUMP_W-1:0] acc_re_sum;
  wire signed [ACQ_DUMP_W-1:0] acc_im_sum;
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
  reg [X_PROD_W-1:0] short_re_high_sq_s2;
  reg [X_PROD_W-1:0] short_re_high_low_s2;
  reg [X_PROD_W-1:0] short_re_low_sq_s2;
  reg [X_PROD_W-1:0] short_im_high_sq_s2;
  reg [X_PROD_W-1:0] short_im_high_low_s2;
  reg [X_PROD_W-1:0] short_im_low_sq_s2;
  reg [ACQ_FFT_W-1:0] short_re_offset_s2;
  reg [ACQ_FFT_W-1:0] short_im_offset_s2;
  reg short_valid_s3;
  reg [ACQ_FINE_BIN_W-1:0] short_index_s3;
  reg [MAG_LOW_W:0] short_mag_low_s3;
  reg [MAG_HIGH_W-1:0] short_mag_save_s3;
  reg [MAG_HIGH_W-1:0] short_mag_carry_s3;
  reg short_valid_s4;
  reg [ACQ_FINE_BIN_W-1:0] short_index_s4;
  reg [MAG_W-1:0] short_mag_s4;
  wire [MAG_W-1:0] short_mag_sum;
  wire [ACQ_FFT_W-1:0] short_re_offset;
  wire [ACQ_FFT_W-1:0] short_im_offset;
  wire [X_HALF_W-1:0] short_re_high;
  wire [X_HALF_W-1:0] short_re_low;
  wire [X_HALF_W-1:0] short_im_high;
  wire [X_HALF_W-1:0] short_im_low;
  wire [MAG_W-1:0] mag_term0;
  wire [MAG_W-1:0] mag_term1;
  wire [MAG_W-1:0] mag_term2;
  wire [MAG_W-1:0] mag_term3;
  wire [MAG_W-1:0] mag_term4;
  wire [MAG_W-1:0] mag_term5;
  wire [MAG_W-1:0] mag_save0;
  wire [MAG_W-1:0] mag_carry0;
  wire [MAG_W-1:0] mag_save1;
  wire [MAG_W-1:0] mag_carry1;
  wire [MAG_W-1:0] mag_save2;
  wire [MAG_W-1:0] mag_carry2;
  wire [MAG_W-1:0] mag_save3;
  wire [MAG_W-1:0] mag_carry3;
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
      round_half <= {ROUND_W{1'b0}};
    end else if (acq_start) begin
      entry <= acq_entry;
      start_sample <= {ACQ_IDX_W{1'b0}} - acq_tau;
      word <= acq_word;
      shift <= shift_next;
      round_half <= {{(ROUND_W - 1) {1'b0}}, 1'b1} <<< (shift_next - 1'b1);
    end
  end

  assign shift_next = {{(SH_W - ACQ_EXP_W) {acq_ef[ACQ_EXP_W-1]}}, acq_ef} + ACQ_FINE_SHIFT_BIAS;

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

    // Byte products
    re_high_sq_s5 <= re_high * re_high;
    re_high_low_s5 <= re_high * re_low;
    re_low_sq_s5 <= re_low * re_low;
    im_high_sq_s5 <= im_high * im_high;
    im_high_low_s5 <= im_high * im_low;
    im_low_sq_s5 <= im_low * im_low;
    cross_high_high_s5 <= re_high * im_high;
    cross_high_low_s5 <= re_high * im_low;
    cross_low_high_s5 <= re_low * im_high;
    cross_low_low_s5 <= re_low * im_low;
    re_offset_s5 <= re_offset;
    im_offset_s5 <= im_offset;

    // Low part of the sums
    q_re_low_s6 <= {1'b0, re_save3[Q_LOW_W-1:0]} + {1'b0, re_carry3[Q_LOW_W-1:0]};
    q_re_save_s6 <= re_save3[Q_W-1:Q_LOW_W];
    q_re_carry_s6 <= re_carry3[Q_W-1:Q_LOW_W];
    q_im_low_s6 <= {1'b0, im_save2[Q_LOW_W-1:0]} + {1'b0, im_carry2[Q_LOW_W-1:0]};
    q_im_save_s6 <= im_save2[Q_W-1:Q_LOW_W];
    q_im_carry_s6 <= im_carry2[Q_W-1:Q_LOW_W];

    // High part, then saturation
    q_re_s7 <= sat20(q_re_sum);
    q_im_s7 <= sat20(q_im_sum);
  end

  // We square in offset binary. The offset word e + 2^15 is e with its top
  // bit flipped, so every byte product is unsigned and 8 by 8 bits. Since
  // e^2 = (e + 2^15)^2 - 2^16 (e + 2^15) + 2^30, the offset words come back in
  // shifted up 16 bits, and q_im keeps a 2^31 that rides in a free bit of one
  // term. Inverted terms take the ones that complete them at the free bit 0 of
  // the carry words. The carry-propagate add is split at bit Q_LOW_W across
  // s6, so neither cycle holds a 33-bit ripple.
  assign re_offset = {~e_re_s4[ACQ_FE_W-1], e_re_s4[ACQ_FE_W-2:0]};
  assign im_offset = {~e_im_s4[ACQ_FE_W-1], e_im_s4[ACQ_FE_W-2:0]};
  assign re_high = re_offset[ACQ_FE_W-1:E_HALF_W];
  assign re_low = re_offset[E_HALF_W-1:0];
  assign im_high = im_offset[ACQ_FE_W-1:E_HALF_W];
  assign im_low = im_offset[E_HALF_W-1:0];

  // e_re^2 - e_im^2
  assign re_term0 = {1'b0, re_high_sq_s5, re_low_sq_s5};
  assign re_term1 = ~{1'b0, im_high_sq_s5, im_low_sq_s5};
  assign re_term2 = {
    {(Q_W - E_PROD_W - E_HALF_W - 1) {1'b0}}, re_high_low_s5, {(E_HALF_W + 1) {1'b0}}
  };
  assign re_term3 = ~{
    {(Q_W - E_PROD_W - E_HALF_W - 1) {1'b0}}, im_high_low_s5, {(E_HALF_W + 1) {1'b0}}
  };
  assign re_term4 = ~{1'b0, re_offset_s5, {ACQ_FE_W{1'b0}}};
  assign re_term5 = {1'b0, im_offset_s5, {ACQ_FE_W{1'b0}}};
  assign re_save0 = re_term0 ^ re_term1 ^ re_term2;
  assign re_carry0 = carry_q(re_term0, re_term1, re_term2, 1'b1);
  assign re_save1 = re_term3 ^ re_term4 ^ re_term5;
  assign re_carry1 = carry_q(re_term3, re_term4, re_term5, 1'b1);
  assign re_save2 = re_save0 ^ re_carry0 ^ re_save1;
  assign re_carry2 = carry_q(re_save0, re_carry0, re_save1, 1'b1);
  assign re_save3 = re_save2 ^ re_carry2 ^ re_carry1;
  assign re_carry3 = carry_q(re_save2, re_carry2, re_carry1, 1'b0);

  // 2 e_re e_im
  assign im_term0 = {cross_high_high_s5, cross_low_low_s5, 1'b0};
  assign im_term1 = {
    2'b01, {(Q_W - E_PROD_W - E_HALF_W - 3) {1'b0}}, cross_high_low_s5, {(E_HALF_W + 1) {1'b0}}
  };
  assign im_term2 = {
    {(Q_W - E_PROD_W - E_HALF_W - 1) {1'b0}}, cross_low_high_s5, {(E_HALF_W + 1) {1'b0}}
  };
  assign im_term3 = ~{1'b0, re_offset_s5, {ACQ_FE_W{1'b0}}};
  assign im_term4 = ~{1'b0, im_offset_s5, {ACQ_FE_W{1'b0}}};
  assign im_save0 = im_term0 ^ im_term1 ^ im_term2;
  assign im_carry0 = carry_q(im_term0, im_term1, im_term2, 1'b1);
  assign im_save1 = im_save0 ^ im_carry0 ^ im_term3;
  assign im_carry1 = carry_q(im_save0, im_carry0, im_term3, 1'b1);
  assign im_save2 = im_save1 ^ im_carry1 ^ im_term4;
  assign im_carry2 = carry_q(im_save1, im_carry1, im_term4, 1'b0);

  assign q_re_sum = {
    q_re_save_s6 + q_re_carry_s6 + {{(Q_HIGH_W - 1) {1'b0}}, q_re_low_s6[Q_LOW_W]},
    q_re_low_s6[Q_LOW_W-1:0]
  };
  assign q_im_sum = {
    q_im_save_s6 + q_im_carry_s6 + {{(Q_HIGH_W - 1) {1'b0}}, q_im_low_s6[Q_LOW_W]},
    q_im_low_s6[Q_LOW_W-1:0]
  };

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

  // Magnitudes in offset binary from 10-bit halves, as for the dump squares,
  // with the 2^39 that the offsets leave, and the add split at bit MAG_LOW_W
  // across s3
  assign short_re_offset = {~short_re_s1[ACQ_FFT_W-1], short_re_s1[ACQ_FFT_W-2:0]};
  assign short_im_offset = {~short_im_s1[ACQ_FFT_W-1], short_im_s1[ACQ_FFT_W-2:0]};
  assign short_re_high = short_re_offset[ACQ_FFT_W-1:X_HALF_W];
  assign short_re_low = short_re_offset[X_HALF_W-1:0];
  assign short_im_high = short_im_offset[ACQ_FFT_W-1:X_HALF_W];
  assign short_im_low = short_im_offset[X_HALF_W-1:0];

  assign mag_term0 = {1'b0, short_re_high_sq_s2, short_re_low_sq_s2};
  assign mag_term1 = {1'b0, short_im_high_sq_s2, short_im_low_sq_s2};
  assign mag_term2 = {
    2'b01, {(MAG_W - X_PROD_W - X_HALF_W - 3) {1'b0}}, short_re_high_low_s2, {(X_HALF_W + 1) {1'b0}}
  };
  assign mag_term3 = {
    {(MAG_W - X_PROD_W - X_HALF_W - 1) {1'b0}}, short_im_high_low_s2, {(X_HALF_W + 1) {1'b0}}
  };
  assign mag_term4 = ~{1'b0, short_re_offset_s2, {ACQ_FFT_W{1'b0}}};
  assign mag_term5 = ~{1'b0, short_im_offset_s2, {ACQ_FFT_W{1'b0}}};
  assign mag_save0 = mag_term0 ^ mag_term1 ^ mag_term2;
  assign mag_carry0 = carry_mag(mag_term0, mag_term1, mag_term2, 1'b1);
  assign mag_save1 = mag_term3 ^ mag_term4 ^ mag_term5;
  assign mag_carry1 = carry_mag(mag_term3, mag_term4, mag_term5, 1'b1);
  assign mag_save2 = mag_save0 ^ mag_carry0 ^ mag_save1;
  assign mag_carry2 = carry_mag(mag_save0, mag_carry0, mag_save1, 1'b0);
  assign mag_save3 = mag_save2 ^ mag_carry2 ^ mag_carry1;
  assign mag_carry3 = carry_mag(mag_save2, mag_carry2, mag_carry1, 1'b0);

  assign short_mag_sum = {
    short_mag_save_s3 + short_mag_carry_s3 +
        {{(MAG_HIGH_W - 1) {1'b0}}, short_mag_low_s3[MAG_LOW_W]},
    short_mag_low_s3[MAG_LOW_W-1:0]
  };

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
    short_re_high_sq_s2 <= short_re_high * short_re_high;
    short_re_high_low_s2 <= short_re_high * short_re_low;
    short_re_low_sq_s2 <= short_re_low * short_re_low;
    short_im_high_sq_s2 <= short_im_high * short_im_high;
    short_im_high_low_s2 <= short_im_high * short_im_low;
    short_im_low_sq_s2 <= short_im_low * short_im_low;
    short_re_offset_s2 <= short_re_offset;
    short_im_offset_s2 <= short_im_offset;
    short_index_s3 <= short_index_s2;
    short_mag_low_s3 <= {1'b0, mag_save3[MAG_LOW_W-1:0]} + {1'b0, mag_carry3[MAG_LOW_W-1:0]};
    short_mag_save_s3 <= mag_save3[MAG_W-1:MAG_LOW_W];
    short_mag_carry_s3 <= mag_carry3[MAG_W-1:MAG_LOW_W];
    short_index_s4 <= short_index_s3;
    short_mag_s4 <= short_mag_sum;
  end

  // Carry word of a carry-save step, with carry_in in its free bit 0
  function [Q_W-1:0] carry_q;
    input [Q_W-1:0] a;
    input [Q_W-1:0] b;
    input [Q_W-1:0] c;
    input carry_in;
    begin
      carry_q = (((a & b) | (a & c) | (b & c)) << 1) | {{(Q_W - 1) {1'b0}}, carry_in};
    end
  endfunction

  function [MAG_W-1:0] carry_mag;
    input [MAG_W-1:0] a;
    input [MAG_W-1:0] b;
    input [MAG_W-1:0] c;
    input carry_in;
    begin
      carry_mag = (((a & b) | (a & c) | (b & c)) << 1) | {{(MAG_W - 1) {1'b0}}, carry_in};
    end
  endfunction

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
