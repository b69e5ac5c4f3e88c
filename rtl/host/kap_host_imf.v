// Interference mitigation registers of the host. The nine configuration
// registers are copied into the applied set by a write of IMF_APPLY, which
// also pulses host_imf_apply for the crossing. A read of IMF_STAT_WINDOW takes
// a read copy of the live status, and the other status registers read that
// copy, so a set of status reads started at IMF_STAT_WINDOW is consistent.
// The register block asks for the address decode and the range check of each
// write, and SLVERRs the write when either fails.
module kap_host_imf (
    clk_core,
    rst_core_n,
    wr_go,
    wr_offset,
    wr_data,
    wr_mapped,
    wr_in_range,
    rd_go,
    rd_offset,
    rd_mapped,
    rd_value,
    host_imf_apply,
    host_imf_set,
    imf_busy,
    imf_stat_valid,
    imf_stat,
    evt_engage,
    evt_release,
    evt_blank_limit
);

  `include "kap_defs.vh"
  `include "kap_host.vh"
  `include "kap_imf.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire wr_go;
  input wire [HOST_PAGE_OFFSET_W-1:0] wr_offset;
  input wire [HOST_DATA_W-1:0] wr_data;
  output wire wr_mapped;
  output reg wr_in_range;
  input wire rd_go;
  input wire [HOST_PAGE_OFFSET_W-1:0] rd_offset;
  output wire rd_mapped;
  output reg [HOST_DATA_W-1:0] rd_value;
  output wire host_imf_apply;
  output wire [IMF_CFG_W-1:0] host_imf_set;
  input wire imf_busy;
  input wire imf_stat_valid;
  input wire [IMF_STAT_W-1:0] imf_stat;
  output wire evt_engage;
  output wire evt_release;
  output wire evt_blank_limit;

  localparam [IMF_SEQ_W-1:0] SEQ_ONE = 1;
  localparam BAND_SUM_W = IMF_BAND_W + 2;
  localparam [BAND_SUM_W-1:0] BAND_MARGIN = 2;
  localparam BAND_STEP_SHIFT = 3;

  // Listed registers of the page
  function imf_listed;
    input [HOST_PAGE_OFFSET_W-1:0] offset;
    begin
      imf_listed = 1'b0;
      if (offset[HOST_IMF_TOP_LSB+:HOST_IMF_TOP_W] == {HOST_IMF_TOP_W{1'b0}}) begin
        case (offset[HOST_IMF_TOP_LSB-1:0])
          IMF_ADDR_CTRL, IMF_ADDR_BLANK, IMF_ADDR_BLANK_THR, IMF_ADDR_BLANK_LIMIT,
          IMF_ADDR_N1_CFG, IMF_ADDR_N1_Z, IMF_ADDR_N2_CFG, IMF_ADDR_N2_Z, IMF_ADDR_GAIN,
          IMF_ADDR_APPLY, IMF_ADDR_APPLY_STATUS, IMF_ADDR_STAT_WINDOW, IMF_ADDR_STAT_APPLY,
          IMF_ADDR_STAT_APPLY_COUNT, IMF_ADDR_STAT_N1_Z, IMF_ADDR_STAT_N1_PIN,
          IMF_ADDR_STAT_N1_POUT, IMF_ADDR_STAT_N2_Z, IMF_ADDR_STAT_N2_PIN,
          IMF_ADDR_STAT_N2_POUT, IMF_ADDR_STAT_GAIN, IMF_ADDR_STAT_THR, IMF_ADDR_STAT_BLANKED,
          IMF_ADDR_STAT_PULSES, IMF_ADDR_STAT_BLANKED_TOTAL, IMF_ADDR_STAT_PULSES_TOTAL,
          IMF_ADDR_STAT_FLAGS:
          imf_listed = 1'b1;
          default: imf_listed = 1'b0;
        endcase
      end
    end
  endfunction

  assign wr_mapped = imf_listed(wr_offset);
  assign rd_mapped = imf_listed(rd_offset);

  wire [HOST_IMF_TOP_LSB-1:0] wr_addr = wr_offset[HOST_IMF_TOP_LSB-1:0];
  wire [HOST_IMF_TOP_LSB-1:0] rd_addr = rd_offset[HOST_IMF_TOP_LSB-1:0];

  // Range checks of the written value
  wire [IMF_WIN_W-1:0] new_win = wr_data[IMF_CTRL_WIN_LSB+:IMF_WIN_W];
  wire [IMF_BLANK_WN_W-1:0] new_w = wr_data[IMF_BLANK_W_LSB+:IMF_BLANK_WN_W];
  wire [IMF_BLANK_WN_W-1:0] new_n = wr_data[IMF_BLANK_N_LSB+:IMF_BLANK_WN_W];
  wire [IMF_K_W-1:0] new_k = wr_data[IMF_K_LSB+:IMF_K_W];
  wire [IMF_NCFG_M_W-1:0] new_m = wr_data[IMF_NCFG_M_LSB+:IMF_NCFG_M_W];
  wire [IMF_NCFG_H_W-1:0] new_h = wr_data[IMF_NCFG_H_LSB+:IMF_NCFG_H_W];
  wire [IMF_RATIO_W-1:0] new_r_on = wr_data[IMF_NCFG_RON_LSB+:IMF_RATIO_W];
  wire [IMF_RATIO_W-1:0] new_r_off = wr_data[IMF_NCFG_ROFF_LSB+:IMF_RATIO_W];
  wire [IMF_BAND_W-1:0] new_low = wr_data[IMF_GAIN_LOW_LSB+:IMF_BAND_W];
  wire [IMF_BAND_W-1:0] new_high = wr_data[IMF_GAIN_HIGH_LSB+:IMF_BAND_W];
  wire [BAND_SUM_W-1:0] high_floor = {2'b00, new_low} + {{(BAND_STEP_SHIFT + 2) {1'b0}},
      new_low[IMF_BAND_W-1:BAND_STEP_SHIFT]} + BAND_MARGIN;

  wire ctrl_ok = (new_win >= IMF_WIN_MIN) && (new_win <= IMF_WIN_MAX);
  wire blank_ok = (new_w != 0) && (new_w <= IMF_HIST_W) && (new_n != 0) && (new_n <= new_w);
  wire thr_ok = new_k >= IMF_K_MIN;
  wire n_cfg_ok = (new_m >= IMF_M_MIN) && (new_m <= IMF_M_MAX) && (new_h != 0) &&
      (new_r_on >= IMF_RATIO_MIN) && (new_r_off >= IMF_RATIO_MIN) && (new_r_off <= new_r_on);
  wire gain_ok = {2'b00, new_high} >= high_floor;

  always @(*) begin
    case (wr_addr)
      IMF_ADDR_CTRL: wr_in_range = ctrl_ok;
      IMF_ADDR_BLANK: wr_in_range = blank_ok;
      IMF_ADDR_BLANK_THR: wr_in_range = thr_ok;
      IMF_ADDR_N1_CFG, IMF_ADDR_N2_CFG: wr_in_range = n_cfg_ok;
      IMF_ADDR_GAIN: wr_in_range = gain_ok;
      default: wr_in_range = 1'b1;
    endcase
  end

  // Configuration registers
  reg [IMF_REG_W-1:0] ctrl_q;
  reg [IMF_REG_W-1:0] blank_q;
  reg [IMF_REG_W-1:0] blank_thr_q;
  reg [IMF_REG_W-1:0] blank_limit_q;
  reg [IMF_REG_W-1:0] n1_cfg_q;
  reg [IMF_REG_W-1:0] n1_z_q;
  reg [IMF_REG_W-1:0] n2_cfg_q;
  reg [IMF_REG_W-1:0] n2_z_q;
  reg [IMF_REG_W-1:0] gain_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      ctrl_q <= IMF_RESET_CTRL;
      blank_q <= IMF_RESET_BLANK;
      blank_thr_q <= IMF_RESET_BLANK_THR;
      blank_limit_q <= IMF_RESET_BLANK_LIMIT;
      n1_cfg_q <= IMF_RESET_N_CFG;
      n1_z_q <= IMF_RESET_N_Z;
      n2_cfg_q <= IMF_RESET_N_CFG;
      n2_z_q <= IMF_RESET_N_Z;
      gain_q <= IMF_RESET_GAIN;
    end else if (wr_go) begin
      case (wr_addr)
        IMF_ADDR_CTRL: ctrl_q <= wr_data & HOST_IMF_MASK_CTRL;
        IMF_ADDR_BLANK: blank_q <= wr_data & HOST_IMF_MASK_BLANK;
        IMF_ADDR_BLANK_THR: blank_thr_q <= wr_data & HOST_IMF_MASK_BLANK_THR;
        IMF_ADDR_BLANK_LIMIT: blank_limit_q <= wr_data & HOST_IMF_MASK_BLANK_LIMIT;
        IMF_ADDR_N1_CFG: n1_cfg_q <= wr_data & HOST_IMF_MASK_N_CFG;
        IMF_ADDR_N1_Z: n1_z_q <= wr_data & HOST_IMF_MASK_N_Z;
        IMF_ADDR_N2_CFG: n2_cfg_q <= wr_data & HOST_IMF_MASK_N_CFG;
        IMF_ADDR_N2_Z: n2_z_q <= wr_data & HOST_IMF_MASK_N_Z;
        IMF_ADDR_GAIN: gain_q <= wr_data & HOST_IMF_MASK_GAIN;
        default: ;
      endcase
    end
  end

  // Applied set and its sequence number
  reg [IMF_CFG_W-1:0] applied_q;
  reg apply_q;

  wire apply_go = wr_go && (wr_addr == IMF_ADDR_APPLY);
  wire [IMF_SEQ_W-1:0] applied_seq = applied_q[IMF_CFG_SEQ_LSB+:IMF_SEQ_W];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      applied_q <= IMF_CFG_RESET;
      apply_q   <= 1'b0;
    end else begin
      apply_q <= apply_go;
      if (apply_go) begin
        applied_q <= {
          applied_seq + SEQ_ONE,
          gain_q,
          n2_z_q,
          n2_cfg_q,
          n1_z_q,
          n1_cfg_q,
          blank_limit_q,
          blank_thr_q,
          blank_q,
          ctrl_q
        };
      end
    end
  end

  assign host_imf_apply = apply_q;
  assign host_imf_set   = applied_q;

  // Status read copy
  reg [IMF_STAT_REGS_W-1:0] stat_copy_q;

  wire copy_go = rd_go && rd_mapped && (rd_addr == IMF_ADDR_STAT_WINDOW);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      stat_copy_q <= {IMF_STAT_REGS_W{1'b0}};
    end else if (copy_go) begin
      stat_copy_q <= imf_stat[IMF_STAT_REGS_W-1:0];
    end
  end

  wire [HOST_IMF_STAT_WORD_W-1:0] stat_word = rd_addr[HOST_IMF_STAT_WORD_LSB+:HOST_IMF_STAT_WORD_W];

  // Read values
  always @(*) begin
    rd_value = {HOST_DATA_W{1'b0}};
    case (rd_addr)
      IMF_ADDR_CTRL: rd_value = ctrl_q;
      IMF_ADDR_BLANK: rd_value = blank_q;
      IMF_ADDR_BLANK_THR: rd_value = blank_thr_q;
      IMF_ADDR_BLANK_LIMIT: rd_value = blank_limit_q;
      IMF_ADDR_N1_CFG: rd_value = n1_cfg_q;
      IMF_ADDR_N1_Z: rd_value = n1_z_q;
      IMF_ADDR_N2_CFG: rd_value = n2_cfg_q;
      IMF_ADDR_N2_Z: rd_value = n2_z_q;
      IMF_ADDR_GAIN: rd_value = gain_q;
      IMF_ADDR_APPLY_STATUS: begin
        rd_value[IMF_SEQ_W-1:0] = applied_seq;
        rd_value[HOST_IMF_APPLY_BUSY_BIT] = imf_busy || apply_q;
      end
      IMF_ADDR_STAT_WINDOW: rd_value = imf_stat[IMF_REG_W-1:0];
      default: begin
        if (rd_addr >= IMF_ADDR_STAT_WINDOW) begin
          rd_value = stat_copy_q[stat_word*IMF_REG_W+:IMF_REG_W];
        end
      end
    endcase
  end

  // Interrupt events of an arriving bundle
  wire [IMF_EVENT_W-1:0] stat_events = imf_stat[IMF_STAT_EVENT_LSB+:IMF_EVENT_W];

  assign evt_engage = imf_stat_valid &&
      (stat_events[IMF_EVENT_ENGAGE1] || stat_events[IMF_EVENT_ENGAGE2]);
  assign evt_release = imf_stat_valid &&
      (stat_events[IMF_EVENT_RELEASE1] || stat_events[IMF_EVENT_RELEASE2]);
  assign evt_blank_limit = imf_stat_valid && stat_events[IMF_EVENT_BLANK_LIMIT];

endmodule
