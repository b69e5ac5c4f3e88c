// Latch control and the latch results RAM. An arm copies T_L, advances the
// sequence number and clears the outcome of the previous arm; the correlator's
// done or late report disarms only if it carries the current sequence number.
// Entries are read back one 32-bit word at a time, and the valid bit is
// qualified by per-channel flags kept in flops, because the RAM holds garbage
// after reset and an entry can outlive 256 arms.
module kap_host_latch #(
    parameter CHANNELS = 64
) (
    clk_core,
    rst_core_n,
    arm,
    arm_t,
    host_latch_armed,
    host_latch_t,
    host_latch_seq,
    corr_latch_wr,
    corr_latch_ch,
    corr_latch_data,
    corr_latch_done,
    corr_latch_late,
    corr_latch_done_seq,
    latch_done,
    latch_late,
    rd_en,
    rd_ch,
    rd_word,
    rd_data
);

  `include "kap_defs.vh"
  `include "kap_host.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire arm;
  input wire [KAP_COUNT_W-1:0] arm_t;
  output wire host_latch_armed;
  output wire [KAP_COUNT_W-1:0] host_latch_t;
  output wire [KAP_SEQ_W-1:0] host_latch_seq;
  input wire corr_latch_wr;
  input wire [KAP_CH_W-1:0] corr_latch_ch;
  input wire [LATCH_W-1:0] corr_latch_data;
  input wire corr_latch_done;
  input wire corr_latch_late;
  input wire [KAP_SEQ_W-1:0] corr_latch_done_seq;
  output wire latch_done;
  output wire latch_late;
  input wire rd_en;
  input wire [KAP_CH_W-1:0] rd_ch;
  input wire [HOST_LR_WORD_W-1:0] rd_word;
  output reg [HOST_DATA_W-1:0] rd_data;

  // The RAM gets a power-of-two depth, so that no address can read past its end
  localparam ADDR_W = (CHANNELS > 32) ? 6 : (CHANNELS > 16) ? 5 : (CHANNELS > 8) ? 4 :
      (CHANNELS > 4) ? 3 : (CHANNELS > 2) ? 2 : 1;
  localparam DEPTH = 1 << ADDR_W;

  reg armed_q;
  reg done_q;
  reg late_q;
  reg [KAP_SEQ_W-1:0] seq_q;
  reg [KAP_COUNT_W-1:0] t_q;
  reg [CHANNELS-1:0] written_q;
  reg [CHANNELS-1:0] fresh_q;

  reg [HOST_LR_WORD_W-1:0] word_s2;
  reg written_s2;
  reg fresh_s2;
  reg [KAP_SEQ_W-1:0] seq_s2;

  wire [LATCH_W-1:0] entry;
  wire outcome_current = (corr_latch_done_seq == seq_q);
  reg [CHANNELS-1:0] write_mask;
  integer channel;

  // Written channel
  always @(*) begin
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      write_mask[channel] = corr_latch_wr && (corr_latch_ch == channel[KAP_CH_W-1:0]);
    end
  end

  // Arm and outcome
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      armed_q <= 1'b0;
      done_q <= 1'b0;
      late_q <= 1'b0;
      seq_q <= {KAP_SEQ_W{1'b0}};
      t_q <= {KAP_COUNT_W{1'b0}};
    end else if (arm) begin
      armed_q <= 1'b1;
      done_q <= 1'b0;
      late_q <= 1'b0;
      seq_q <= seq_q + 1'b1;
      t_q <= arm_t;
    end else if ((corr_latch_done || corr_latch_late) && armed_q && outcome_current) begin
      armed_q <= 1'b0;
      done_q  <= corr_latch_done;
      late_q  <= corr_latch_late;
    end
  end

  // Entry flags. An arm clears every fresh flag, also one set by a write in the
  // same cycle, since that entry still carries the old sequence number.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      written_q <= {CHANNELS{1'b0}};
      fresh_q   <= {CHANNELS{1'b0}};
    end else begin
      written_q <= written_q | write_mask;
      fresh_q   <= arm ? {CHANNELS{1'b0}} : (fresh_q | write_mask);
    end
  end

  kap_ram_1r1w #(
      .WIDTH (LATCH_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_results (
      .clk    (clk_core),
      .wr_en  (corr_latch_wr),
      .wr_addr(corr_latch_ch[ADDR_W-1:0]),
      .wr_data(corr_latch_data),
      .rd_en  (rd_en),
      .rd_addr(rd_ch[ADDR_W-1:0]),
      .rd_data(entry)
  );

  // Flags padded to the full channel field
  wire [KAP_MAX_CHANNELS-1:0] written_all;
  wire [KAP_MAX_CHANNELS-1:0] fresh_all;
  generate
    if (CHANNELS < KAP_MAX_CHANNELS) begin : g_pad
      assign written_all = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, written_q};
      assign fresh_all   = {{(KAP_MAX_CHANNELS - CHANNELS) {1'b0}}, fresh_q};
    end else begin : g_full
      assign written_all = written_q;
      assign fresh_all   = fresh_q;
    end
  endgenerate

  // Read flags, taken with the RAM read
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      word_s2 <= {HOST_LR_WORD_W{1'b0}};
      written_s2 <= 1'b0;
      fresh_s2 <= 1'b0;
      seq_s2 <= {KAP_SEQ_W{1'b0}};
    end else if (rd_en) begin
      word_s2 <= rd_word;
      written_s2 <= written_all[rd_ch];
      fresh_s2 <= fresh_all[rd_ch];
      seq_s2 <= seq_q;
    end
  end

  // Word select
  wire entry_valid = entry[LT_VALID_BIT] && fresh_s2 && (entry[LT_SEQ_LSB+:KAP_SEQ_W] == seq_s2);
  wire [HOST_DATA_W-1:0] word0 = {
    entry[HOST_DATA_W-1:LT_VALID_BIT+1], entry_valid, entry[LT_VALID_BIT-1:0]
  };

  always @(*) begin
    case (word_s2)
      3'd0: rd_data = word0;
      3'd1: rd_data = entry[1*HOST_DATA_W+:HOST_DATA_W];
      3'd2: rd_data = entry[2*HOST_DATA_W+:HOST_DATA_W];
      3'd3: rd_data = entry[3*HOST_DATA_W+:HOST_DATA_W];
      default: rd_data = entry[4*HOST_DATA_W+:HOST_DATA_W];
    endcase
    if (!written_s2) begin
      rd_data = {HOST_DATA_W{1'b0}};
    end
  end

  assign host_latch_armed = armed_q;
  assign host_latch_t = t_q;
  assign host_latch_seq = seq_q;
  assign latch_done = done_q;
  assign latch_late = late_q;

endmodule
