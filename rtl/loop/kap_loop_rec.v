// Measurement record writer, eight beats a dump
module kap_loop_rec (
    clk_core,
    rst_core_n,
    loop_rec_start,
    loop_rec_dump,
    loop_rec_carr_lock,
    loop_rec_code_lock,
    loop_rec_bit_sync,
    loop_rec_nav_valid,
    loop_rec_nav_bit,
    loop_rec_cn0,
    loop_rec_busy,
    loop_rec_valid,
    loop_rec_data,
    loop_rec_last
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire loop_rec_start;
  input wire [DUMP_W-1:0] loop_rec_dump;
  input wire loop_rec_carr_lock;
  input wire loop_rec_code_lock;
  input wire loop_rec_bit_sync;
  input wire loop_rec_nav_valid;
  input wire loop_rec_nav_bit;
  input wire [KAP_LOOP_CN0_W-1:0] loop_rec_cn0;
  output wire loop_rec_busy;
  output wire loop_rec_valid;
  output wire [63:0] loop_rec_data;
  output wire loop_rec_last;

  localparam integer BEAT_LAST_INDEX = REC_BEATS - 1;
  localparam [KAP_LOOP_BEAT_W-1:0] BEAT_LAST = BEAT_LAST_INDEX[KAP_LOOP_BEAT_W-1:0];

  reg active;
  reg [KAP_LOOP_BEAT_W-1:0] beat;
  reg valid;
  reg last;
  reg [63:0] data;
  reg [63:0] beat_data;

  // Beat 0 header
  wire [63:0] header;
  assign header[R0_EPOCH_CNT_LSB+:KAP_EPOCH_CNT_W] = loop_rec_dump[DP_EPOCH_CNT_LSB+:KAP_EPOCH_CNT_W];
  assign header[R0_RUN_LSB+:KAP_RUN_W] = loop_rec_dump[DP_RUN_LSB+:KAP_RUN_W];
  assign header[R0_SEQ_LSB+:KAP_SEQ_W] = loop_rec_dump[DP_SEQ_LSB+:KAP_SEQ_W];
  assign header[R0_GEN_LSB+:KAP_GEN_W] = loop_rec_dump[DP_GEN_LSB+:KAP_GEN_W];
  assign header[40] = 1'b0;
  assign header[R0_NAV_BIT] = loop_rec_nav_bit;
  assign header[R0_NAV_VALID_BIT] = loop_rec_nav_valid;
  assign header[R0_BIT_SYNC_BIT] = loop_rec_bit_sync;
  assign header[R0_CODE_LOCK_BIT] = loop_rec_code_lock;
  assign header[R0_CARR_LOCK_BIT] = loop_rec_carr_lock;
  assign header[R0_STOP_BIT] = loop_rec_dump[DP_STOP_BIT];
  assign header[R0_LOSS_BIT] = loop_rec_dump[DP_LOSS_BIT];
  assign header[R0_PARTIAL_BIT] = loop_rec_dump[DP_PARTIAL_BIT];
  assign header[R0_FIRST_BIT] = loop_rec_dump[DP_FIRST_BIT];
  assign header[R0_CH_LSB+:KAP_CH_W] = loop_rec_dump[DP_CH_LSB+:KAP_CH_W];
  assign header[R0_TYPE_LSB+:8] = REC_TYPE_DUMP;

  // Beat select
  always @(*) begin
    case (beat)
      3'd0: beat_data = header;
      3'd1:
      beat_data = {
        loop_rec_dump[DP_CARR_CYCLES_LSB+:KAP_CYCLES_W],
        loop_rec_dump[DP_EPOCH_COUNT_LSB+:KAP_COUNT_W]
      };
      3'd2: beat_data = {loop_rec_dump[DP_CARR_FREQ_LSB+:32], loop_rec_dump[DP_CARR_FRAC_LSB+:32]};
      3'd3: beat_data = {16'd0, loop_rec_cn0, loop_rec_dump[DP_CODE_INC_LSB+:32]};
      3'd4:
      beat_data = {
        16'd0, loop_rec_dump[DP_P_Q_LSB+:KAP_ACC_W], loop_rec_dump[DP_P_I_LSB+:KAP_ACC_W]
      };
      3'd5:
      beat_data = {
        16'd0, loop_rec_dump[DP_E_Q_LSB+:KAP_ACC_W], loop_rec_dump[DP_E_I_LSB+:KAP_ACC_W]
      };
      3'd6:
      beat_data = {
        16'd0, loop_rec_dump[DP_L_Q_LSB+:KAP_ACC_W], loop_rec_dump[DP_L_I_LSB+:KAP_ACC_W]
      };
      default:
      beat_data = {
        16'd0, loop_rec_dump[DP_N_Q_LSB+:KAP_ACC_W], loop_rec_dump[DP_N_I_LSB+:KAP_ACC_W]
      };
    endcase
  end

  // Beat sequencing
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      active <= 1'b0;
      beat   <= {KAP_LOOP_BEAT_W{1'b0}};
      valid  <= 1'b0;
      last   <= 1'b0;
    end else begin
      valid <= active;
      last  <= active && (beat == BEAT_LAST);
      if (active) begin
        beat <= beat + 1'b1;
        if (beat == BEAT_LAST) begin
          active <= 1'b0;
        end
      end else if (loop_rec_start) begin
        active <= 1'b1;
        beat   <= {KAP_LOOP_BEAT_W{1'b0}};
      end
    end
  end

  always @(posedge clk_core) begin
    if (active) begin
      data <= beat_data;
    end
  end

  assign loop_rec_busy  = active;
  assign loop_rec_valid = valid;
  assign loop_rec_data  = data;
  assign loop_rec_last  = last;

endmodule
