// Acquisition registers on the host's forwarded port: search settings, the
// request queue with the code-table usage counts that protect queued and
// running requests, the code table itself with its read arbiter, the result
// queue readout, the published sums and the status words. One access is
// served at a time; most answer in the next cycle, table accesses and reads
// that wait for the result head or the published sums take a few more.
module kap_acq_regs #(
    parameter HAS_GLONASS   = 1,
    parameter HAS_FINE_FREQ = 1
) (
    clk_core,
    rst_core_n,
    host_acq_req,
    host_acq_we,
    host_acq_addr,
    host_acq_wdata,
    acqseq_reg_ack,
    acqseq_reg_rdata,
    acqseq_reg_err,
    acqseq_evt_done,
    acqseq_evt_result,
    acqseq_evt_sat,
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
    acqfe_ring_valid,
    acqfe_ring_frozen,
    acqfe_snap_ts,
    acqfe_snap_start,
    acqfe_snap_era,
    acqfe_snap_power,
    acq_wait_queue,
    acq_res_push,
    acq_res_data,
    acq_res_full,
    acq_pub_update,
    acq_pub_valid,
    acq_pub_code,
    acq_pub_bin,
    acq_pub_rd_en,
    acq_pub_rd_addr,
    acq_pub_rd_data,
    acq_ctl_tbl_req,
    acq_ctl_tbl_addr,
    acq_ctl_tbl_gnt,
    acq_res_tbl_req,
    acq_res_tbl_addr,
    acq_res_tbl_gnt,
    acq_tbl_data,
    fft_fwd_sat,
    fft_inv_sat,
    acq_sat_clear
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 32;
  localparam [ACQ_TAG_W-1:0] TAG_LAST = 8'd255;
  localparam [ACQ_BIN_W-1:0] BINS_MAX = ACQ_BINS_MAX;
  localparam [ACQ_MS_W-1:0] NONCOH_MAX = ACQ_MS_MAX;
  localparam [ACQ_USE_W-1:0] USE_NONE = {ACQ_USE_W{1'b0}};
  localparam TBL_WORD_W = 2;
  localparam [TBL_WORD_W-1:0] TBL_MODE = 2'd0;
  localparam [TBL_WORD_W-1:0] TBL_POLY = 2'd1;
  localparam [TBL_WORD_W-1:0] TBL_INIT = 2'd2;
  localparam HI_LSB = 16;
  localparam RES_SEL_W = 3;

  input wire clk_core;
  input wire rst_core_n;
  input wire host_acq_req;
  input wire host_acq_we;
  input wire [ACQ_REG_AW-1:0] host_acq_addr;
  input wire [WORD_W-1:0] host_acq_wdata;
  output reg acqseq_reg_ack;
  output reg [WORD_W-1:0] acqseq_reg_rdata;
  output reg acqseq_reg_err;
  output wire acqseq_evt_done;
  output wire acqseq_evt_result;
  output reg acqseq_evt_sat;
  output wire acq_req_valid;
  output wire [ACQ_REQ_W-1:0] acq_req_data;
  input wire acq_req_pop;
  output wire [ACQ_CFG_W-1:0] acq_idle_cfg;
  output reg acq_abort;
  input wire acq_busy;
  input wire acq_wait_ring;
  input wire acq_aborted;
  input wire [ACQ_TAG_W-1:0] acq_run_tag;
  input wire acq_done;
  input wire [ACQ_CODES-1:0] acq_done_codes;
  input wire [ACQ_TAG_W-1:0] acq_done_tag;
  input wire [ACQ_CYCLE_W-1:0] acq_cycles;
  input wire [ACQ_CYCLE_W-1:0] acq_ring_wait;
  input wire acq_snap_seen;
  input wire [ACQ_EXP_W-1:0] acq_snap_ef;
  input wire acqfe_ring_valid;
  input wire acqfe_ring_frozen;
  input wire [ACQ_COUNT_W-1:0] acqfe_snap_ts;
  input wire [ACQ_COUNT_W-1:0] acqfe_snap_start;
  input wire [ACQ_ERA_W-1:0] acqfe_snap_era;
  input wire [ACQ_POWER_W-1:0] acqfe_snap_power;
  input wire acq_wait_queue;
  input wire acq_res_push;
  input wire [ACQ_RES_W-1:0] acq_res_data;
  output wire acq_res_full;
  input wire acq_pub_update;
  input wire acq_pub_valid;
  input wire [ACQ_CODE_W-1:0] acq_pub_code;
  input wire [ACQ_CODE_W-1:0] acq_pub_bin;
  output wire acq_pub_rd_en;
  output wire [ACQ_IDX_W-1:0] acq_pub_rd_addr;
  input wire [ACQ_MAG_W-1:0] acq_pub_rd_data;
  input wire acq_ctl_tbl_req;
  input wire [ACQ_CODE_W-1:0] acq_ctl_tbl_addr;
  output wire acq_ctl_tbl_gnt;
  input wire acq_res_tbl_req;
  input wire [ACQ_CODE_W-1:0] acq_res_tbl_addr;
  output wire acq_res_tbl_gnt;
  output wire [ACQ_TBL_W-1:0] acq_tbl_data;
  input wire fft_fwd_sat;
  input wire fft_inv_sat;
  output reg acq_sat_clear;

  // Settings
  reg [ACQ_PHASE_W-1:0] if_word;
  reg [ACQ_PHASE_W-1:0] rate_word;
  reg [ACQ_SH_W-1:0] fe_shift;
  reg [ACQ_PHASE_W-1:0] bin_start;
  reg [ACQ_PHASE_W-1:0] bin_step;
  reg [ACQ_BIN_W-1:0] bin_count;
  reg [ACQ_CODES-1:0] codes;
  reg [ACQ_MS_W-1:0] noncoh;
  reg [ACQ_THR_W-1:0] threshold;
  reg opt_fine;
  reg opt_reuse;
  reg [ACQ_IDX_W-1:0] corr_index;
  reg [ACQ_TAG_W-1:0] push_tag;
  reg [ACQ_TAG_W-1:0] pub_tag;
  reg sat_seen;

  // Access in progress
  reg [ACQ_REGS_STATE_W-1:0] state;
  reg access_we;
  reg [ACQ_REG_AW-1:0] access_addr;
  reg [WORD_W-1:0] access_wdata;
  reg host_tbl_wait;
  reg [ACQ_CODES-1:0] tbl_written;
  reg [ACQ_CODE_W-1:0] tbl_rd_entry;
  reg [ACQ_TBL_W-1:0] tbl_merge;

  // Code table usage by queued and running requests
  reg [ACQ_CODES*ACQ_USE_W-1:0] uses;

  wire req_full;
  wire req_empty;
  wire [ACQ_REQ_AW:0] req_level;
  wire [ACQ_TAG_W-1:0] next_tag;
  wire push_bad;
  wire push_ok;
  wire is_push;
  wire [ACQ_REQ_W-1:0] push_entry;

  wire res_head_valid;
  wire [ACQ_RES_W-1:0] res_head;
  wire res_loading;
  wire [ACQ_RES_AW:0] res_level;
  wire res_pop;

  wire tbl_region;
  wire [ACQ_CODE_W-1:0] tbl_entry;
  wire [TBL_WORD_W-1:0] tbl_word;
  wire [ACQ_USE_W-1:0] tbl_uses;
  wire host_tbl_req;
  wire host_tbl_gnt;
  wire tbl_rd_en;
  wire [ACQ_CODE_W-1:0] tbl_rd_addr;
  wire [ACQ_TBL_W-1:0] tbl_ram_data;
  wire [ACQ_TBL_W-1:0] tbl_write_data;

  reg [WORD_W-1:0] read_value;
  reg read_known;
  reg [ACQ_TAG_W-1:0] done_tag;
  wire write_now;
  wire write_err;
  wire write_only;
  wire [WORD_W-1:0] status_word;
  wire [WORD_W-1:0] res_word;
  wire [RES_SEL_W-1:0] res_sel;
  wire is_res_word;
  wire is_res_pop;
  wire is_corr_data;
  wire sat_now;
  wire [1:0] unused_byte_lanes;

  // Request queue
  assign next_tag = (push_tag == TAG_LAST) ? 8'd1 : push_tag + 1'b1;
  assign push_entry = {
    next_tag,
    opt_reuse,
    opt_fine,
    threshold,
    noncoh,
    codes,
    bin_count,
    bin_step,
    bin_start,
    fe_shift,
    rate_word,
    if_word
  };
  assign push_bad = req_full || (codes == {ACQ_CODES{1'b0}}) || (bin_count == {ACQ_BIN_W{1'b0}}) ||
      (bin_count > BINS_MAX) || (noncoh == {ACQ_MS_W{1'b0}}) || (noncoh > NONCOH_MAX) ||
      (rate_word < ACQ_RATE_MIN);
  assign is_push = (state == ACQ_REGS_ACK) && access_we &&
      (access_addr[ACQ_REG_AW-1:2] == ACQ_REG_PUSH[ACQ_REG_AW-1:2]);
  assign push_ok = is_push && !push_bad;

  kap_fifo #(
      .WIDTH (ACQ_REQ_W),
      .DEPTH (ACQ_REQ_DEPTH),
      .ADDR_W(ACQ_REQ_AW)
  ) u_requests (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .clear    (1'b0),
      .push     (push_ok),
      .push_data(push_entry),
      .full     (req_full),
      .pop      (acq_req_pop),
      .pop_data (acq_req_data),
      .empty    (req_empty),
      .level    (req_level)
  );

  assign acq_req_valid = !req_empty;
  assign acq_idle_cfg  = {fe_shift, rate_word, if_word};

  genvar entry_index;
  generate
    for (entry_index = 0; entry_index < ACQ_CODES; entry_index = entry_index + 1) begin : g_uses
      wire add;
      wire sub;
      assign add = push_ok && codes[entry_index];
      assign sub = acq_done && acq_done_codes[entry_index];
      always @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          uses[entry_index*ACQ_USE_W+:ACQ_USE_W] <= USE_NONE;
        end else if (add && !sub) begin
          uses[entry_index*ACQ_USE_W+:ACQ_USE_W] <= uses[entry_index*ACQ_USE_W+:ACQ_USE_W] + 1'b1;
        end else if (sub && !add) begin
          uses[entry_index*ACQ_USE_W+:ACQ_USE_W] <= uses[entry_index*ACQ_USE_W+:ACQ_USE_W] - 1'b1;
        end
      end
    end
  endgenerate

  // Result queue
  kap_acq_resq u_results (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .acq_push      (acq_res_push),
      .acq_push_data (acq_res_data),
      .acq_pop       (res_pop),
      .acq_head_valid(res_head_valid),
      .acq_head_data (res_head),
      .acq_loading   (res_loading),
      .acq_level     (res_level),
      .acq_full      (acq_res_full)
  );

  // Code table: the sequencer reads first, the host last
  assign tbl_region = (access_addr[ACQ_REG_AW-1:ACQ_TBL_SEL_LSB] ==
      ACQ_REG_TBL_BASE[ACQ_REG_AW-1:ACQ_TBL_SEL_LSB]);
  assign tbl_entry = access_addr[ACQ_TBL_ENTRY_LSB+:ACQ_CODE_W];
  assign tbl_word = access_addr[ACQ_TBL_WORD_LSB+:TBL_WORD_W];
  assign tbl_uses = uses[tbl_entry*ACQ_USE_W+:ACQ_USE_W];
  assign host_tbl_req = (state == ACQ_REGS_TABLE) && !host_tbl_wait;
  assign acq_ctl_tbl_gnt = acq_ctl_tbl_req;
  assign acq_res_tbl_gnt = acq_res_tbl_req && !acq_ctl_tbl_req;
  assign host_tbl_gnt = host_tbl_req && !acq_ctl_tbl_req && !acq_res_tbl_req;
  assign tbl_rd_en = acq_ctl_tbl_req || acq_res_tbl_req || host_tbl_req;
  assign tbl_rd_addr = acq_ctl_tbl_req ? acq_ctl_tbl_addr :
      (acq_res_tbl_req ? acq_res_tbl_addr : tbl_entry);
  assign acq_tbl_data = tbl_written[tbl_rd_entry] ? tbl_ram_data : {ACQ_TBL_W{1'b0}};

  always @(posedge clk_core) begin
    if (tbl_rd_en) begin
      tbl_rd_entry <= tbl_rd_addr;
    end
  end

  kap_ram_1r1w #(
      .WIDTH (ACQ_TBL_W),
      .DEPTH (ACQ_CODES),
      .ADDR_W(ACQ_CODE_W)
  ) u_table (
      .clk    (clk_core),
      .wr_en  (state == ACQ_REGS_MERGE),
      .wr_addr(tbl_entry),
      .wr_data(tbl_write_data),
      .rd_en  (tbl_rd_en),
      .rd_addr(tbl_rd_addr),
      .rd_data(tbl_ram_data)
  );

  assign tbl_write_data = merge_field(
      tbl_merge, tbl_word, access_wdata[HI_LSB+:ACQ_LFSR_W], access_wdata[0+:ACQ_LFSR_W]
  );

  // Register reads
  assign status_word = {
    10'd0,
    res_level,
    5'd0,
    req_level,
    1'b0,
    sat_seen,
    acq_aborted,
    acq_wait_queue,
    acq_wait_ring,
    acqfe_ring_frozen,
    acqfe_ring_valid,
    acq_busy
  };
  assign res_sel = access_addr[ACQ_TBL_WORD_LSB+:RES_SEL_W];
  assign res_word = result_word(res_head_valid, res_head, res_sel);
  assign is_res_word = (access_addr[ACQ_REG_AW-1:5] == ACQ_REG_RES_W0[ACQ_REG_AW-1:5]);
  assign is_res_pop = (access_addr[ACQ_REG_AW-1:2] == ACQ_REG_RES_POP[ACQ_REG_AW-1:2]);
  assign is_corr_data = (access_addr[ACQ_REG_AW-1:2] == ACQ_REG_CORR_DATA[ACQ_REG_AW-1:2]);

  assign acq_pub_rd_en = (state == ACQ_REGS_CORR);
  assign acq_pub_rd_addr = corr_index;
  assign res_pop = (state == ACQ_REGS_HEAD) && !res_loading && is_res_pop && access_we;

  // Access sequencing
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      state <= ACQ_REGS_IDLE;
      access_we <= 1'b0;
      access_addr <= {ACQ_REG_AW{1'b0}};
      access_wdata <= {WORD_W{1'b0}};
      host_tbl_wait <= 1'b0;
      tbl_merge <= {ACQ_TBL_W{1'b0}};
      tbl_written <= {ACQ_CODES{1'b0}};
      acqseq_reg_ack <= 1'b0;
      acqseq_reg_rdata <= {WORD_W{1'b0}};
      acqseq_reg_err <= 1'b0;
      acq_abort <= 1'b0;
      acq_sat_clear <= 1'b0;
      if_word <= {ACQ_PHASE_W{1'b0}};
      rate_word <= ACQ_RATE_RESET;
      fe_shift <= ACQ_SH_RESET;
      bin_start <= ACQ_BIN_START_RESET;
      bin_step <= ACQ_BIN_STEP_RESET;
      bin_count <= ACQ_BINS_RESET;
      codes <= {ACQ_CODES{1'b0}};
      noncoh <= ACQ_NONCOH_RESET;
      threshold <= ACQ_THR_RESET;
      opt_fine <= (HAS_FINE_FREQ != 0);
      opt_reuse <= 1'b0;
      corr_index <= {ACQ_IDX_W{1'b0}};
      push_tag <= {ACQ_TAG_W{1'b0}};
    end else begin
      acqseq_reg_ack <= 1'b0;
      acq_abort <= 1'b0;
      acq_sat_clear <= 1'b0;
      case (state)
        ACQ_REGS_IDLE: begin
          if (host_acq_req) begin
            access_we <= host_acq_we;
            access_addr <= host_acq_addr;
            access_wdata <= host_acq_wdata;
            state <= ACQ_REGS_ACK;
          end
        end
        ACQ_REGS_ACK: begin
          state <= ACQ_REGS_IDLE;
          acqseq_reg_ack <= 1'b1;
          acqseq_reg_rdata <= {WORD_W{1'b0}};
          acqseq_reg_err <= 1'b0;
          if (tbl_region) begin
            if (access_we && ((tbl_uses != USE_NONE) || ((HAS_GLONASS == 0) &&
                (tbl_word == TBL_MODE) && access_wdata[0]))) begin
              acqseq_reg_err <= 1'b1;
            end else begin
              acqseq_reg_ack <= 1'b0;
              host_tbl_wait <= 1'b0;
              state <= ACQ_REGS_TABLE;
            end
          end else if (is_res_word || is_res_pop) begin
            acqseq_reg_ack <= 1'b0;
            state <= ACQ_REGS_HEAD;
          end else if (is_corr_data && !access_we) begin
            acqseq_reg_ack <= 1'b0;
            state <= ACQ_REGS_CORR;
          end else if (access_we) begin
            acqseq_reg_err <= write_err;
          end else if (read_known) begin
            acqseq_reg_rdata <= read_value;
          end else begin
            acqseq_reg_err <= 1'b1;
          end
        end
        ACQ_REGS_TABLE: begin
          host_tbl_wait <= host_tbl_gnt;
          if (host_tbl_wait) begin
            if (access_we) begin
              tbl_merge <= acq_tbl_data;
              state <= ACQ_REGS_MERGE;
            end else begin
              acqseq_reg_ack <= 1'b1;
              acqseq_reg_rdata <= table_word(acq_tbl_data, tbl_word);
              state <= ACQ_REGS_IDLE;
            end
          end
        end
        ACQ_REGS_MERGE: begin
          tbl_written[tbl_entry] <= 1'b1;
          acqseq_reg_ack <= 1'b1;
          state <= ACQ_REGS_IDLE;
        end
        ACQ_REGS_HEAD: begin
          if (!res_loading) begin
            acqseq_reg_ack <= 1'b1;
            if (!access_we && is_res_word) begin
              acqseq_reg_rdata <= res_word;
            end
            state <= ACQ_REGS_IDLE;
          end
        end
        ACQ_REGS_CORR: begin
          state <= ACQ_REGS_CORR_WAIT;
        end
        default: begin
          acqseq_reg_ack <= 1'b1;
          acqseq_reg_rdata <= acq_pub_rd_data;
          corr_index <= corr_index + 1'b1;
          state <= ACQ_REGS_IDLE;
        end
      endcase

      // Register writes
      if (write_now) begin
        case (access_addr[ACQ_REG_AW-1:2])
          ACQ_REG_IF[ACQ_REG_AW-1:2]: if_word <= access_wdata;
          ACQ_REG_RATE[ACQ_REG_AW-1:2]: rate_word <= access_wdata;
          ACQ_REG_FE_SHIFT[ACQ_REG_AW-1:2]: fe_shift <= access_wdata[ACQ_SH_W-1:0];
          ACQ_REG_BIN_START[ACQ_REG_AW-1:2]: bin_start <= access_wdata;
          ACQ_REG_BIN_STEP[ACQ_REG_AW-1:2]: bin_step <= access_wdata;
          ACQ_REG_BIN_COUNT[ACQ_REG_AW-1:2]: bin_count <= access_wdata[ACQ_BIN_W-1:0];
          ACQ_REG_CODES[ACQ_REG_AW-1:2]: codes <= access_wdata;
          ACQ_REG_NONCOH[ACQ_REG_AW-1:2]: noncoh <= access_wdata[ACQ_MS_W-1:0];
          ACQ_REG_THRESHOLD[ACQ_REG_AW-1:2]: threshold <= access_wdata[ACQ_THR_W-1:0];
          ACQ_REG_OPTIONS[ACQ_REG_AW-1:2]: begin
            opt_fine  <= (HAS_FINE_FREQ != 0) && access_wdata[0];
            opt_reuse <= access_wdata[1];
          end
          ACQ_REG_ABORT[ACQ_REG_AW-1:2]: acq_abort <= 1'b1;
          ACQ_REG_SAT_CLEAR[ACQ_REG_AW-1:2]: acq_sat_clear <= 1'b1;
          ACQ_REG_CORR_INDEX[ACQ_REG_AW-1:2]: corr_index <= access_wdata[ACQ_IDX_W-1:0];
          default: ;
        endcase
      end
      if (push_ok) begin
        push_tag <= next_tag;
      end
    end
  end

  // Writes: settings, commands and read-only registers (ignored with OKAY).
  // ACQ_CORR_DATA is read through its own state and has no entry in the read
  // list, so it is named here.
  assign write_now = (state == ACQ_REGS_ACK) && access_we && !tbl_region && !is_res_word &&
      !is_res_pop;
  assign write_err = is_push ? push_bad : !read_known && !write_only && !is_corr_data;
  assign write_only = (access_addr[ACQ_REG_AW-1:2] == ACQ_REG_PUSH[ACQ_REG_AW-1:2]) ||
      (access_addr[ACQ_REG_AW-1:2] == ACQ_REG_ABORT[ACQ_REG_AW-1:2]) ||
      (access_addr[ACQ_REG_AW-1:2] == ACQ_REG_SAT_CLEAR[ACQ_REG_AW-1:2]);

  // Reads of plain registers; write-only registers read 0
  always @(*) begin
    read_known = 1'b1;
    read_value = {WORD_W{1'b0}};
    case (access_addr[ACQ_REG_AW-1:2])
      ACQ_REG_IF[ACQ_REG_AW-1:2]: read_value = if_word;
      ACQ_REG_RATE[ACQ_REG_AW-1:2]: read_value = rate_word;
      ACQ_REG_FE_SHIFT[ACQ_REG_AW-1:2]: read_value[ACQ_SH_W-1:0] = fe_shift;
      ACQ_REG_BIN_START[ACQ_REG_AW-1:2]: read_value = bin_start;
      ACQ_REG_BIN_STEP[ACQ_REG_AW-1:2]: read_value = bin_step;
      ACQ_REG_BIN_COUNT[ACQ_REG_AW-1:2]: read_value[ACQ_BIN_W-1:0] = bin_count;
      ACQ_REG_CODES[ACQ_REG_AW-1:2]: read_value = codes;
      ACQ_REG_NONCOH[ACQ_REG_AW-1:2]: read_value[ACQ_MS_W-1:0] = noncoh;
      ACQ_REG_THRESHOLD[ACQ_REG_AW-1:2]: read_value[ACQ_THR_W-1:0] = threshold;
      ACQ_REG_OPTIONS[ACQ_REG_AW-1:2]: read_value[1:0] = {opt_reuse, opt_fine};
      ACQ_REG_PUSH[ACQ_REG_AW-1:2]: read_value = {WORD_W{1'b0}};
      ACQ_REG_ABORT[ACQ_REG_AW-1:2]: read_value = {WORD_W{1'b0}};
      ACQ_REG_SAT_CLEAR[ACQ_REG_AW-1:2]: read_value = {WORD_W{1'b0}};
      ACQ_REG_STATUS[ACQ_REG_AW-1:2]: read_value = status_word;
      ACQ_REG_TAGS[ACQ_REG_AW-1:2]: read_value = {8'd0, done_tag, acq_run_tag, push_tag};
      ACQ_REG_CYCLES[ACQ_REG_AW-1:2]: read_value = acq_cycles;
      ACQ_REG_RING_WAIT[ACQ_REG_AW-1:2]: read_value = acq_ring_wait;
      ACQ_REG_SNAP_TS_LO[ACQ_REG_AW-1:2]: read_value = acqfe_snap_ts[WORD_W-1:0];
      ACQ_REG_SNAP_TS_HI[ACQ_REG_AW-1:2]:
      read_value[HI_LSB-1:0] = acqfe_snap_ts[ACQ_COUNT_W-1:WORD_W];
      ACQ_REG_SNAP_START_LO[ACQ_REG_AW-1:2]: read_value = acqfe_snap_start[WORD_W-1:0];
      ACQ_REG_SNAP_START_HI[ACQ_REG_AW-1:2]:
      read_value[HI_LSB-1:0] = acqfe_snap_start[ACQ_COUNT_W-1:WORD_W];
      ACQ_REG_SNAP_POWER[ACQ_REG_AW-1:2]: read_value[ACQ_POWER_W-1:0] = acqfe_snap_power;
      ACQ_REG_SNAP_INFO[ACQ_REG_AW-1:2]:
      read_value = {15'd0, acq_snap_seen, 3'd0, acq_snap_ef, 4'd0, acqfe_snap_era};
      ACQ_REG_RES_POP[ACQ_REG_AW-1:2]: read_value = {WORD_W{1'b0}};
      ACQ_REG_CORR_INDEX[ACQ_REG_AW-1:2]: read_value[ACQ_IDX_W-1:0] = corr_index;
      ACQ_REG_CORR_INFO[ACQ_REG_AW-1:2]:
      read_value = {pub_tag, 3'd0, acq_pub_bin, 3'd0, acq_pub_code, 7'd0, acq_pub_valid};
      default: read_known = 1'b0;
    endcase
  end

  // Last completed request, published sums and saturation
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      done_tag <= {ACQ_TAG_W{1'b0}};
      pub_tag <= {ACQ_TAG_W{1'b0}};
      sat_seen <= 1'b0;
      acqseq_evt_sat <= 1'b0;
    end else begin
      if (acq_done) begin
        done_tag <= acq_done_tag;
      end
      if (acq_pub_update) begin
        pub_tag <= acq_run_tag;
      end
      sat_seen <= sat_now;
      acqseq_evt_sat <= sat_now && !sat_seen;
    end
  end

  assign sat_now = fft_fwd_sat || fft_inv_sat;
  assign unused_byte_lanes = access_addr[1:0];
  assign acqseq_evt_done = acq_done;
  assign acqseq_evt_result = acq_res_push;

  // Result words as the host sees them
  function [WORD_W-1:0] result_word;
    input valid;
    input [ACQ_RES_W-1:0] entry;
    input [RES_SEL_W-1:0] select;
    begin
      result_word = {WORD_W{1'b0}};
      if (valid) begin
        case (select)
          3'd0:
          result_word = {
            entry[RS_TAG_LSB+:ACQ_TAG_W],
            3'd0,
            entry[RS_BIN_LSB+:ACQ_CODE_W],
            3'd0,
            entry[RS_CODE_LSB+:ACQ_CODE_W],
            entry[RS_ERA_LSB+:ACQ_ERA_W],
            1'b0,
            entry[RS_FINE_BIT],
            entry[RS_DETECT_BIT],
            1'b1
          };
          3'd1: result_word = entry[RS_TS_LSB+:WORD_W];
          3'd2:
          result_word = {6'd0, entry[RS_CHIP_LSB+:ACQ_LFSR_W], entry[RS_TS_LSB+WORD_W+:HI_LSB]};
          3'd3: result_word = {entry[RS_FRAC_LSB+:ACQ_FRAC_KEEP], {ACQ_FRAC_PAD{1'b0}}};
          3'd4: result_word = entry[RS_DOPP_LSB+:WORD_W];
          3'd5: result_word = entry[RS_PEAK_LSB+:WORD_W];
          3'd6: result_word = entry[RS_SECOND_LSB+:WORD_W];
          default:
          result_word = {
            3'd0,
            entry[RS_EF_LSB+:ACQ_EXP_W],
            entry[RS_KF_LSB+:ACQ_FINE_BIN_W],
            entry[RS_EC_LSB+:ACQ_EXP_W],
            entry[RS_TAU_LSB+:ACQ_IDX_W]
          };
        endcase
      end
    end
  endfunction

  // Code table words
  function [WORD_W-1:0] table_word;
    input [ACQ_TBL_W-1:0] entry;
    input [TBL_WORD_W-1:0] select;
    begin
      case (select)
        TBL_MODE: table_word = {31'd0, entry[TB_MODE_BIT]};
        TBL_POLY:
        table_word = {
          6'd0, entry[TB_G2_POLY_LSB+:ACQ_LFSR_W], 6'd0, entry[TB_G1_POLY_LSB+:ACQ_LFSR_W]
        };
        TBL_INIT:
        table_word = {
          6'd0, entry[TB_G2_INIT_LSB+:ACQ_LFSR_W], 6'd0, entry[TB_G1_INIT_LSB+:ACQ_LFSR_W]
        };
        default:
        table_word = {
          6'd0, entry[TB_G2_MASK_LSB+:ACQ_LFSR_W], 6'd0, entry[TB_G1_MASK_LSB+:ACQ_LFSR_W]
        };
      endcase
    end
  endfunction

  function [ACQ_TBL_W-1:0] merge_field;
    input [ACQ_TBL_W-1:0] entry;
    input [TBL_WORD_W-1:0] select;
    input [ACQ_LFSR_W-1:0] high;
    input [ACQ_LFSR_W-1:0] low;
    begin
      merge_field = entry;
      case (select)
        TBL_MODE: merge_field[TB_MODE_BIT] = low[0];
        TBL_POLY: begin
          merge_field[TB_G1_POLY_LSB+:ACQ_LFSR_W] = low;
          merge_field[TB_G2_POLY_LSB+:ACQ_LFSR_W] = high;
        end
        TBL_INIT: begin
          merge_field[TB_G1_INIT_LSB+:ACQ_LFSR_W] = low;
          merge_field[TB_G2_INIT_LSB+:ACQ_LFSR_W] = high;
        end
        default: begin
          merge_field[TB_G1_MASK_LSB+:ACQ_LFSR_W] = low;
          merge_field[TB_G2_MASK_LSB+:ACQ_LFSR_W] = high;
        end
      endcase
    end
  endfunction

endmodule
