// Coarse frame reader and the per-bin Doppler rotator. Frame descriptors (ms
// and rotator word) are posted ahead; the reader prefetches the frame's 512
// words into a small buffer and a go streams 2,048 rotated samples without a
// gap. A go in the last cycle of a frame starts the next one back to back.
module kap_acqfe_reader (
    clk_core,
    rst_core_n,
    acq_flush,
    acq_post,
    acq_post_ms,
    acq_post_word,
    acq_post_ready,
    acq_ready,
    acq_go,
    acq_rd_req,
    acq_rd_addr,
    acq_rd_gnt,
    acq_rd_valid,
    acq_rd_data,
    acq_rot_valid,
    acq_rot_re,
    acq_rot_im
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DESC_DEPTH = 2;
  localparam DESC_AW = 1;
  localparam LEFT_W = 9;
  localparam [ACQ_CF_AW:0] BUF_FULL = ACQ_CF_DEPTH;
  localparam [ACQ_CF_AW:0] START_WORDS = 2;
  localparam [ACQ_IDX_W-1:0] SAMPLE_LAST = 11'd2047;
  localparam MS_SHIFT = 9;
  localparam PHASE_LOW_W = ACQ_PHASE_W / 2;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_flush;
  input wire acq_post;
  input wire [ACQ_MS_W-1:0] acq_post_ms;
  input wire [ACQ_PHASE_W-1:0] acq_post_word;
  output wire acq_post_ready;
  output wire acq_ready;
  input wire acq_go;
  output wire acq_rd_req;
  output wire [ACQ_RING_AW-1:0] acq_rd_addr;
  input wire acq_rd_gnt;
  input wire acq_rd_valid;
  input wire [ACQ_WORD_W-1:0] acq_rd_data;
  output wire acq_rot_valid;
  output signed [ACQ_ROT_W-1:0] acq_rot_re;
  output signed [ACQ_ROT_W-1:0] acq_rot_im;

  wire ms_full;
  wire ms_empty;
  wire [ACQ_MS_W-1:0] ms_head;
  wire [DESC_AW:0] unused_ms_level;
  wire word_full;
  wire word_empty;
  wire [ACQ_PHASE_W-1:0] word_head;
  wire [DESC_AW:0] unused_word_level;
  wire unused_buf_full;

  // Read only by the bound checker, which proves the stream never starves
  /* verilator lint_off UNUSEDSIGNAL */
  wire buf_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ACQ_WORD_W-1:0] buf_head;
  wire [ACQ_CF_AW:0] buf_level;

  reg rd_active;
  reg [ACQ_RING_AW-1:0] rd_rel;
  reg [LEFT_W-1:0] rd_left;
  reg [ACQ_CF_AW:0] rd_pending;
  reg [ACQ_CF_AW:0] rd_stale;
  wire rd_keep;

  reg st_busy;
  reg [ACQ_IDX_W-1:0] st_count;
  reg [ACQ_PHASE_W-1:PHASE_LOW_W] st_phase;
  reg [PHASE_LOW_W-1:0] st_phase_low;
  reg st_phase_carry;
  reg [ACQ_PHASE_W-1:0] st_word;

  wire rd_start;
  wire st_last;
  wire st_pop;
  wire [ACQ_CF_AW:0] next_words;
  wire [ACQ_IQ_W-1:0] st_sample;
  wire unused_rot_tag;

  // Descriptors
  kap_fifo #(
      .WIDTH (ACQ_MS_W),
      .DEPTH (DESC_DEPTH),
      .ADDR_W(DESC_AW)
  ) u_desc_ms (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .clear    (acq_flush),
      .push     (acq_post),
      .push_data(acq_post_ms),
      .full     (ms_full),
      .pop      (rd_start),
      .pop_data (ms_head),
      .empty    (ms_empty),
      .level    (unused_ms_level)
  );

  kap_fifo #(
      .WIDTH (ACQ_PHASE_W),
      .DEPTH (DESC_DEPTH),
      .ADDR_W(DESC_AW)
  ) u_desc_word (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .clear    (acq_flush),
      .push     (acq_post),
      .push_data(acq_post_word),
      .full     (word_full),
      .pop      (acq_go),
      .pop_data (word_head),
      .empty    (word_empty),
      .level    (unused_word_level)
  );

  assign acq_post_ready = !ms_full && !word_full;

  // Prefetch
  assign rd_start = !rd_active && !ms_empty && !acq_flush;
  assign acq_rd_req = rd_active && !acq_flush && ((buf_level + rd_pending) < BUF_FULL);
  assign acq_rd_addr = rd_rel;

  // Words still in flight at a flush arrive after it and are dropped
  assign rd_keep = acq_rd_valid && (rd_stale == {(ACQ_CF_AW + 1) {1'b0}});

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rd_stale <= {(ACQ_CF_AW + 1) {1'b0}};
    end else if (acq_flush) begin
      rd_stale <= rd_stale + rd_pending - {{ACQ_CF_AW{1'b0}}, acq_rd_valid};
    end else if (acq_rd_valid && !rd_keep) begin
      rd_stale <= rd_stale - 1'b1;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rd_active <= 1'b0;
      rd_rel <= {ACQ_RING_AW{1'b0}};
      rd_left <= {LEFT_W{1'b0}};
      rd_pending <= {(ACQ_CF_AW + 1) {1'b0}};
    end else if (acq_flush) begin
      rd_active  <= 1'b0;
      rd_pending <= {(ACQ_CF_AW + 1) {1'b0}};
    end else begin
      if (rd_start) begin
        rd_active <= 1'b1;
        rd_rel <= {{(ACQ_RING_AW - ACQ_MS_W - MS_SHIFT) {1'b0}}, ms_head, {MS_SHIFT{1'b0}}};
        rd_left <= {LEFT_W{1'b1}};
      end else if (acq_rd_gnt) begin
        rd_rel  <= rd_rel + 1'b1;
        rd_left <= rd_left - 1'b1;
        if (rd_left == {LEFT_W{1'b0}}) begin
          rd_active <= 1'b0;
        end
      end
      case ({
        acq_rd_gnt, rd_keep
      })
        2'b10:   rd_pending <= rd_pending + 1'b1;
        2'b01:   rd_pending <= rd_pending - 1'b1;
        default: ;
      endcase
    end
  end

  kap_fifo #(
      .WIDTH (ACQ_WORD_W),
      .DEPTH (ACQ_CF_DEPTH),
      .ADDR_W(ACQ_CF_AW)
  ) u_words (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .clear    (acq_flush),
      .push     (rd_keep),
      .push_data(acq_rd_data),
      .full     (unused_buf_full),
      .pop      (st_pop),
      .pop_data (buf_head),
      .empty    (buf_empty),
      .level    (buf_level)
  );

  // Streamer
  assign st_last = st_busy && (st_count == SAMPLE_LAST);
  assign st_pop = st_busy && (st_count[1:0] == 2'd3);
  assign next_words = st_busy ? buf_level - 1'b1 : buf_level;
  assign acq_ready = (!st_busy || st_last) && !word_empty && (next_words >= START_WORDS);

  // st_phase is the top half of this sample's phase. The low half runs a
  // sample ahead and keeps its carry, so neither add is wider than 16 bits.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      st_busy <= 1'b0;
      st_count <= {ACQ_IDX_W{1'b0}};
      st_phase <= {(ACQ_PHASE_W - PHASE_LOW_W) {1'b0}};
      st_phase_low <= {PHASE_LOW_W{1'b0}};
      st_phase_carry <= 1'b0;
      st_word <= {ACQ_PHASE_W{1'b0}};
    end else if (acq_flush) begin
      st_busy <= 1'b0;
    end else if (acq_go) begin
      st_busy <= 1'b1;
      st_count <= {ACQ_IDX_W{1'b0}};
      st_phase <= {(ACQ_PHASE_W - PHASE_LOW_W) {1'b0}};
      st_phase_low <= word_head[PHASE_LOW_W-1:0];
      st_phase_carry <= 1'b0;
      st_word <= word_head;
    end else if (st_busy) begin
      st_count <= st_count + 1'b1;
      st_phase <= st_phase + st_word[ACQ_PHASE_W-1:PHASE_LOW_W] + st_phase_carry;
      {st_phase_carry, st_phase_low} <= {1'b0, st_phase_low} + {1'b0, st_word[PHASE_LOW_W-1:0]};
      if (st_last) begin
        st_busy <= 1'b0;
      end
    end
  end

  assign st_sample = buf_head[st_count[1:0]*ACQ_IQ_W+:ACQ_IQ_W];

  kap_acq_rotator #(
      .IN_W (ACQ_SMP_W),
      .TAG_W(1)
  ) u_rotator (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .acq_in_valid (st_busy),
      .acq_in_i     (st_sample[0+:ACQ_SMP_W]),
      .acq_in_q     (st_sample[ACQ_SMP_W+:ACQ_SMP_W]),
      .acq_in_index (st_phase[ACQ_PHASE_W-1-:ACQ_TAB_IDX_W]),
      .acq_in_tag   (1'b0),
      .acq_out_valid(acq_rot_valid),
      .acq_out_re   (acq_rot_re),
      .acq_out_im   (acq_rot_im),
      .acq_out_tag  (unused_rot_tag)
  );

endmodule
