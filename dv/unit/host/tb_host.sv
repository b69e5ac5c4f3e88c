// Host unit testbench

// The checks take values of every width through one 64-bit argument, and the
// stimulus narrows random words freely
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_host #(
    parameter CHANNELS      = 64,
    parameter HAS_GLONASS   = 1,
    parameter HAS_FINE_FREQ = 1
);

  `include "kap_defs.vh"
  `include "kap_imf.vh"

  // Values from the interface specification
  localparam logic [31:0] SPEC_ID = 32'h4B41_5042;
  localparam logic [31:0] SPEC_VERSION = 32'h0100;
  localparam int SPEC_FIFO_BEATS = 512;
  localparam int SPEC_REC_BEATS = 8;
  localparam int SPEC_IRQ_BITS = 14;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  import "DPI-C" function longint unsigned kap_hdr(input string name);

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle;

  initial forever #2 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-Lite master
  logic awvalid;
  logic awready;
  logic [15:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  // Stream sink
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic tlast;
  logic irq;

  // Sample port stand-in
  logic [47:0] sp_sample_count;
  logic [31:0] sp_drop_blocks;
  logic [3:0] sp_era;
  logic sp_overflow_event;

  // Loop processor stand-in
  logic host_commit_valid;
  logic [KAP_CH_W-1:0] host_commit_ch;
  logic [KAP_KIND_W-1:0] host_commit_kind;
  logic [STG_W-1:0] host_stg;
  logic loop_commit_done;
  logic loop_commit_err;
  logic [KAP_CH_W-1:0] host_status_rd_ch;
  logic [CHSTAT_W-1:0] loop_status_rd_data;
  logic loop_rec_valid;
  logic [63:0] loop_rec_data;
  logic loop_rec_last;
  logic loop_evt_lock_change;

  // Correlator stand-in
  logic [CHANNELS-1:0] corr_ch_active;
  logic [CHANNELS-1:0] corr_ch_loss;
  logic host_latch_armed;
  logic [KAP_COUNT_W-1:0] host_latch_t;
  logic [KAP_SEQ_W-1:0] host_latch_seq;
  logic corr_latch_wr;
  logic [KAP_CH_W-1:0] corr_latch_ch;
  logic [LATCH_W-1:0] corr_latch_data;
  logic corr_latch_done;
  logic corr_latch_late;
  logic [KAP_SEQ_W-1:0] corr_latch_done_seq;
  logic corr_evt_dump_drop;
  logic corr_evt_loop_late;
  logic corr_evt_start_late;

  // Acquisition sequencer stand-in
  logic host_acq_req;
  logic host_acq_we;
  logic [11:0] host_acq_addr;
  logic [31:0] host_acq_wdata;
  logic acqseq_reg_ack;
  logic [31:0] acqseq_reg_rdata;
  logic acqseq_reg_err;
  logic acqseq_evt_done;
  logic acqseq_evt_result;
  logic acqseq_evt_sat;
  logic host_imf_apply;
  logic [IMF_CFG_W-1:0] host_imf_set;
  logic imf_busy;
  logic imf_stat_valid;
  logic [IMF_STAT_W-1:0] imf_stat;

  kap_host #(
      .CHANNELS     (CHANNELS),
      .HAS_GLONASS  (HAS_GLONASS),
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) dut (
      .clk_core            (clk),
      .rst_core_n          (rst_n),
      .s_axil_awvalid      (awvalid),
      .s_axil_awready      (awready),
      .s_axil_awaddr       (awaddr),
      .s_axil_wvalid       (wvalid),
      .s_axil_wready       (wready),
      .s_axil_wdata        (wdata),
      .s_axil_wstrb        (wstrb),
      .s_axil_bvalid       (bvalid),
      .s_axil_bready       (bready),
      .s_axil_bresp        (bresp),
      .s_axil_arvalid      (arvalid),
      .s_axil_arready      (arready),
      .s_axil_araddr       (araddr),
      .s_axil_rvalid       (rvalid),
      .s_axil_rready       (rready),
      .s_axil_rdata        (rdata),
      .s_axil_rresp        (rresp),
      .m_axis_tvalid       (tvalid),
      .m_axis_tready       (tready),
      .m_axis_tdata        (tdata),
      .m_axis_tlast        (tlast),
      .irq                 (irq),
      .sp_sample_count     (sp_sample_count),
      .sp_drop_blocks      (sp_drop_blocks),
      .sp_era              (sp_era),
      .sp_overflow_event   (sp_overflow_event),
      .host_commit_valid   (host_commit_valid),
      .host_commit_ch      (host_commit_ch),
      .host_commit_kind    (host_commit_kind),
      .host_stg            (host_stg),
      .loop_commit_done    (loop_commit_done),
      .loop_commit_err     (loop_commit_err),
      .host_status_rd_ch   (host_status_rd_ch),
      .loop_status_rd_data (loop_status_rd_data),
      .corr_ch_active      (corr_ch_active),
      .corr_ch_loss        (corr_ch_loss),
      .host_latch_armed    (host_latch_armed),
      .host_latch_t        (host_latch_t),
      .host_latch_seq      (host_latch_seq),
      .corr_latch_wr       (corr_latch_wr),
      .corr_latch_ch       (corr_latch_ch),
      .corr_latch_data     (corr_latch_data),
      .corr_latch_done     (corr_latch_done),
      .corr_latch_late     (corr_latch_late),
      .corr_latch_done_seq (corr_latch_done_seq),
      .loop_rec_valid      (loop_rec_valid),
      .loop_rec_data       (loop_rec_data),
      .loop_rec_last       (loop_rec_last),
      .corr_evt_dump_drop  (corr_evt_dump_drop),
      .corr_evt_loop_late  (corr_evt_loop_late),
      .corr_evt_start_late (corr_evt_start_late),
      .loop_evt_lock_change(loop_evt_lock_change),
      .host_acq_req        (host_acq_req),
      .host_acq_we         (host_acq_we),
      .host_acq_addr       (host_acq_addr),
      .host_acq_wdata      (host_acq_wdata),
      .acqseq_reg_ack      (acqseq_reg_ack),
      .acqseq_reg_rdata    (acqseq_reg_rdata),
      .acqseq_reg_err      (acqseq_reg_err),
      .acqseq_evt_done     (acqseq_evt_done),
      .acqseq_evt_result   (acqseq_evt_result),
      .acqseq_evt_sat      (acqseq_evt_sat),
      .host_imf_apply      (host_imf_apply),
      .host_imf_set        (host_imf_set),
      .imf_busy            (imf_busy),
      .imf_stat_valid      (imf_stat_valid),
      .imf_stat            (imf_stat)
  );

  // Results
  int errors;
  int checks;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0t ERROR %s", $time, what);
    end
  endtask

  task automatic check_eq(input logic [63:0] seen, input logic [63:0] expected, input string what);
    check(seen === expected, $sformatf("%s: seen %h, expected %h", what, seen, expected));
  endtask

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Register map of the specification: address, bits that read back, access
  typedef enum {
    ACC_RO,
    ACC_W,
    ACC_WO,
    ACC_W1C
  } access_t;

  typedef struct {
    string name;
    logic [15:0] addr;
    logic [31:0] mask;
    access_t access;
  } reg_t;

  reg_t regmap[$];

  task automatic add_reg(input string name, input logic [15:0] addr, input logic [31:0] mask,
                         input access_t access);
    reg_t entry;
    entry.name   = name;
    entry.addr   = addr;
    entry.mask   = mask;
    entry.access = access;
    regmap.push_back(entry);
  endtask

  task automatic build_regmap();
    add_reg("ID", 16'h0000, 32'hFFFF_FFFF, ACC_RO);
    add_reg("BUILD", 16'h0004, 32'hFFFF_FF03, ACC_RO);
    add_reg("STATUS", 16'h0008, 32'h0000_000F, ACC_RO);
    add_reg("SAMPLE_COUNT_LO", 16'h0010, 32'hFFFF_FFFF, ACC_RO);
    add_reg("SAMPLE_COUNT_HI", 16'h0014, 32'h0000_FFFF, ACC_RO);
    add_reg("SAMPLE_DROPS", 16'h0018, 32'hFFFF_FFFF, ACC_RO);
    add_reg("DUMP_DROPS", 16'h001C, 32'hFFFF_FFFF, ACC_RO);
    add_reg("MEAS_DROPS", 16'h0020, 32'hFFFF_FFFF, ACC_RO);
    add_reg("MEAS_LEVEL", 16'h0024, 32'h0000_03FF, ACC_RO);
    add_reg("IRQ_STATUS", 16'h0030, 32'h0000_3FFF, ACC_W1C);
    add_reg("IRQ_ENABLE", 16'h0034, 32'h0000_3FFF, ACC_W);
    add_reg("STG_CODE_MODE", 16'h0100, 32'h0000_0001, ACC_W);
    add_reg("STG_POLY", 16'h0104, 32'h03FF_03FF, ACC_W);
    add_reg("STG_INIT", 16'h0108, 32'h03FF_03FF, ACC_W);
    add_reg("STG_MASK", 16'h010C, 32'h03FF_03FF, ACC_W);
    add_reg("STG_NZ_MASK", 16'h0110, 32'h03FF_03FF, ACC_W);
    add_reg("STG_CARR_IF", 16'h0114, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_CARR_DOPP", 16'h0118, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_CODE_RATE", 16'h011C, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_CODE_RATIO", 16'h0120, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_CODE_CHIP", 16'h0124, 32'h8000_03FF, ACC_W);
    add_reg("STG_CODE_FRAC", 16'h0128, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_LOOP0", 16'h012C, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_LOOP1", 16'h0130, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_T_START_LO", 16'h0134, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_T_START_HI", 16'h0138, 32'h0000_FFFF, ACC_W);
    add_reg("STG_HO_CHIP", 16'h013C, 32'h0000_03FF, ACC_W);
    add_reg("STG_HO_FRAC", 16'h0140, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_HO_TS_LO", 16'h0144, 32'hFFFF_FFFF, ACC_W);
    add_reg("STG_HO_TS_HI", 16'h0148, 32'h0000_FFFF, ACC_W);
    add_reg("STG_HO_ERA", 16'h014C, 32'h0000_000F, ACC_W);
    add_reg("COMMIT", 16'h0150, 32'h0000_073F, ACC_WO);
    add_reg("LATCH_T_LO", 16'h0180, 32'hFFFF_FFFF, ACC_W);
    add_reg("LATCH_T_HI", 16'h0184, 32'h0000_FFFF, ACC_W);
    add_reg("LATCH_ARM", 16'h0188, 32'hFFFF_FFFF, ACC_WO);
    add_reg("LATCH_STATUS", 16'h018C, 32'h0000_07FF, ACC_RO);
  endtask

  function automatic int reg_index(input string name);
    foreach (regmap[index]) begin
      if (regmap[index].name == name) return index;
    end
    $fatal(1, "no register %s", name);
    return 0;
  endfunction

  function automatic logic [15:0] addr_of(input string name);
    return regmap[reg_index(name)].addr;
  endfunction

  // Whether an address is mapped, by the specification
  function automatic bit spec_mapped(input logic [15:0] addr);
    logic [15:0] word;
    int channel;
    int index;
    word = {addr[15:2], 2'b00};
    foreach (regmap[entry]) begin
      if (regmap[entry].addr == word) return 1'b1;
    end
    if (word >= 16'h1000 && word < 16'h1000 + 4 * CHANNELS) return 1'b1;
    if (word >= 16'h2000 && word < 16'h2000 + 32 * CHANNELS) begin
      channel = (word - 16'h2000) / 32;
      index   = (word - 16'h2000 - 32 * channel) / 4;
      return index < 5;
    end
    if (word >= 16'h3000 && word <= 16'h3FFF) return 1'b1;
    if (word >= 16'h4000 && word <= 16'h4020) return 1'b1;
    if (word == 16'h4030 || word == 16'h4034) return 1'b1;
    if (word >= 16'h4040 && word <= 16'h407C) return 1'b1;
    return 1'b0;
  endfunction

  // Register model
  logic [31:0] model_value[string];
  logic [15:0] model_count_hi;
  logic [31:0] model_dump_drops;
  logic [31:0] model_meas_drops;
  logic [13:0] model_irq_status;
  logic [7:0] model_latch_seq;
  logic model_latch_armed;
  logic model_latch_done;
  logic model_latch_late;
  int model_meas_level;

  function automatic logic [31:0] build_word();
    return (HAS_GLONASS ? 32'h1 : 32'h0) | (HAS_FINE_FREQ ? 32'h2 : 32'h0) |
        (32'(CHANNELS) << 8) | (SPEC_VERSION << 16);
  endfunction

  task automatic model_reset();
    foreach (regmap[index]) model_value[regmap[index].name] = 32'h0;
    model_count_hi = 16'h0;
    model_dump_drops = 32'h0;
    model_meas_drops = 32'h0;
    model_irq_status = 14'h0;
    model_latch_seq = 8'h0;
    model_latch_armed = 1'b0;
    model_latch_done = 1'b0;
    model_latch_late = 1'b0;
    model_meas_level = 0;
  endtask

  function automatic logic [31:0] expected_reg(input string name);
    case (name)
      "ID": return SPEC_ID;
      "BUILD": return build_word();
      "STATUS": return {28'h0, sp_era};
      "SAMPLE_COUNT_LO": return sp_sample_count[31:0];
      "SAMPLE_COUNT_HI": return {16'h0, model_count_hi};
      "SAMPLE_DROPS": return sp_drop_blocks;
      "DUMP_DROPS": return model_dump_drops;
      "MEAS_DROPS": return model_meas_drops;
      "MEAS_LEVEL": return 32'(model_meas_level);
      "IRQ_STATUS": return {18'h0, model_irq_status};
      "COMMIT", "LATCH_ARM": return 32'h0;
      "LATCH_STATUS":
      return {21'h0, model_latch_late, model_latch_done, model_latch_armed, model_latch_seq};
      default: return model_value[name];
    endcase
  endfunction

  // AXI4-Lite master tasks. Everything is driven and sampled at the falling
  // edge: a valid and a ready both high there meet at the next rising edge.
  int unsigned master_delay_max;
  int unsigned last_aw_cycle;
  int unsigned last_w_cycle;
  int unsigned last_b_cycle;
  int unsigned last_ar_cycle;

  // Response handshakes: ready until the response, one cycle, then low
  task automatic take_b(output logic [1:0] resp);
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    last_b_cycle = cycle + 1;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] resp);
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    fork
      begin
        cycles($urandom_range(master_delay_max));
        awvalid = 1'b1;
        awaddr  = addr;
        while (!awready) @(negedge clk);
        last_aw_cycle = cycle + 1;
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 16'($urandom);
      end
      begin
        cycles($urandom_range(master_delay_max));
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        while (!wready) @(negedge clk);
        last_w_cycle = cycle + 1;
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = $urandom;
        wstrb  = 4'($urandom);
      end
    join
    cycles($urandom_range(master_delay_max));
    take_b(resp);
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    cycles($urandom_range(master_delay_max));
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready) @(negedge clk);
    last_ar_cycle = cycle + 1;
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 16'($urandom);
    cycles($urandom_range(master_delay_max));
    take_r(data, resp);
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data, input string what);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check_eq(resp, OKAY, {what, " write response"});
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check_eq(resp, expected_resp, {what, " read response"});
    check_eq(data, expected, {what, " read data"});
  endtask

  // Register model updates for a write that the specification accepts
  task automatic model_write(input string name, input logic [31:0] data);
    int index;
    index = reg_index(name);
    case (regmap[index].access)
      ACC_W:   model_value[name] = data & regmap[index].mask;
      ACC_W1C: model_irq_status = model_irq_status & ~data[13:0];
      default: ;
    endcase
  endtask

  // Reads every register of the first page and compares with the model
  task automatic check_all_regs(input string when);
    foreach (regmap[index]) begin
      read_expect(regmap[index].addr, expected_reg(regmap[index].name), OKAY, {
                  when, " ", regmap[index].name});
      if (regmap[index].name == "SAMPLE_COUNT_LO") model_count_hi = sp_sample_count[47:32];
    end
  endtask

  // Loop processor stand-in: commits
  typedef struct {
    logic [KAP_CH_W-1:0] ch;
    logic [KAP_KIND_W-1:0] kind;
    logic [STG_W-1:0] stg;
    int unsigned valid_cycle;
    int unsigned done_cycle;
  } commit_t;

  commit_t commits[$];
  int unsigned commit_latency_max;
  int unsigned commit_latency_min;
  bit commit_err_next;

  always begin
    commit_t entry;
    int latency;
    @(negedge clk);
    if (rst_n && host_commit_valid) begin
      entry.ch = host_commit_ch;
      entry.kind = host_commit_kind;
      entry.stg = host_stg;
      entry.valid_cycle = cycle + 1;
      latency = $urandom_range(commit_latency_max, commit_latency_min);
      if (latency > 0) cycles(latency);
      loop_commit_done = 1'b1;
      loop_commit_err  = commit_err_next;
      entry.done_cycle = cycle + 1;
      commits.push_back(entry);
      @(negedge clk);
      loop_commit_done = 1'b0;
      loop_commit_err  = 1'($urandom);
    end
  end

  // Commits are single-cycle pulses
  int commit_pulse_cycles;
  always @(posedge clk) begin
    if (rst_n && host_commit_valid) commit_pulse_cycles <= commit_pulse_cycles + 1;
  end

  // Loop processor stand-in: channel status, registered one cycle after the
  // channel number
  logic [CHSTAT_W-1:0] status_table[0:KAP_MAX_CHANNELS-1];
  always @(posedge clk) loop_status_rd_data <= status_table[host_status_rd_ch];

  // Acquisition sequencer stand-in: a word array, refusing the top 256 bytes
  logic [31:0] acq_mem[0:1023];
  int unsigned acq_latency_max;
  int acq_reads;
  int acq_writes;
  logic [11:0] acq_last_addr;

  always begin
    logic we;
    logic [11:0] addr;
    logic [31:0] data;
    int latency;
    @(negedge clk);
    if (rst_n && host_acq_req) begin
      we = host_acq_we;
      addr = host_acq_addr;
      data = host_acq_wdata;
      acq_last_addr = addr;
      latency = $urandom_range(acq_latency_max);
      if (latency > 0) cycles(latency);
      acqseq_reg_ack   = 1'b1;
      acqseq_reg_err   = (addr >= 12'hF00);
      acqseq_reg_rdata = we ? $urandom : acq_mem[addr[11:2]];
      if (we) acq_writes++;
      else acq_reads++;
      if (we && addr < 12'hF00) acq_mem[addr[11:2]] = data;
      @(negedge clk);
      acqseq_reg_ack   = 1'b0;
      acqseq_reg_err   = 1'($urandom);
      acqseq_reg_rdata = $urandom;
    end
  end

  // Events, one-cycle pulses by interrupt bit
  task automatic set_event(input int bit_index, input logic value);
    case (bit_index)
      0: sp_overflow_event = value;
      1: corr_evt_dump_drop = value;
      3: corr_evt_loop_late = value;
      4: corr_evt_start_late = value;
      5: corr_latch_done = value;
      6: corr_latch_late = value;
      7: loop_evt_lock_change = value;
      8: acqseq_evt_done = value;
      9: acqseq_evt_result = value;
      10: acqseq_evt_sat = value;
      11, 12, 13: begin
        imf_stat_valid = value;
        imf_stat[IMF_STAT_EVENT_LSB+:IMF_EVENT_W] = '0;
        case (bit_index)
          11: imf_stat[IMF_STAT_EVENT_LSB+IMF_EVENT_ENGAGE1+($urandom%2)] = value;
          12: imf_stat[IMF_STAT_EVENT_LSB+IMF_EVENT_RELEASE1+($urandom%2)] = value;
          default: imf_stat[IMF_STAT_EVENT_LSB+IMF_EVENT_BLANK_LIMIT] = value;
        endcase
      end
      default: ;
    endcase
  endtask

  // The model follows every side effect of an event: its interrupt bit, the
  // dump drop count, and the latch outcome when the sequence number is current
  task automatic pulse_event(input int bit_index);
    set_event(bit_index, 1'b1);
    model_irq_status[bit_index] = 1'b1;
    if (bit_index == IRQ_DUMP_DROP && model_dump_drops != 32'hFFFF_FFFF) model_dump_drops++;
    if ((bit_index == IRQ_LATCH_DONE || bit_index == IRQ_LATCH_LATE) && model_latch_armed &&
        corr_latch_done_seq == model_latch_seq) begin
      model_latch_armed = 1'b0;
      model_latch_done  = (bit_index == IRQ_LATCH_DONE);
      model_latch_late  = (bit_index == IRQ_LATCH_LATE);
    end
    @(negedge clk);
    set_event(bit_index, 1'b0);
  endtask

  // Stand-in signals to their idle values
  task automatic idle_inputs();
    awvalid = 1'b0;
    awaddr = 16'h0;
    wvalid = 1'b0;
    wdata = 32'h0;
    wstrb = 4'h0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = 16'h0;
    rready = 1'b0;
    tready = 1'b0;
    sp_sample_count = 48'h0;
    sp_drop_blocks = 32'h0;
    sp_era = 4'h0;
    sp_overflow_event = 1'b0;
    loop_commit_done = 1'b0;
    loop_commit_err = 1'b0;
    loop_rec_valid = 1'b0;
    loop_rec_data = 64'h0;
    loop_rec_last = 1'b0;
    loop_evt_lock_change = 1'b0;
    corr_ch_active = '0;
    corr_ch_loss = '0;
    corr_latch_wr = 1'b0;
    corr_latch_ch = '0;
    corr_latch_data = '0;
    corr_latch_done = 1'b0;
    corr_latch_late = 1'b0;
    corr_latch_done_seq = '0;
    corr_evt_dump_drop = 1'b0;
    corr_evt_loop_late = 1'b0;
    corr_evt_start_late = 1'b0;
    acqseq_reg_ack = 1'b0;
    acqseq_reg_rdata = 32'h0;
    acqseq_reg_err = 1'b0;
    acqseq_evt_done = 1'b0;
    acqseq_evt_result = 1'b0;
    acqseq_evt_sat = 1'b0;
    imf_busy = 1'b0;
    imf_stat_valid = 1'b0;
    imf_stat = '0;
  endtask

  // Reset, with the master offering a transfer on every channel throughout.
  // Nothing may be accepted and no valid may rise while the reset is low.
  task automatic apply_reset(input int length);
    bit quiet;
    rst_n   = 1'b0;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    bready  = 1'b1;
    rready  = 1'b1;
    tready  = 1'b1;
    quiet   = 1'b1;
    repeat (length) begin
      @(negedge clk);
      quiet &= !(awready || wready || arready || bvalid || rvalid || tvalid || irq ||
                 host_commit_valid || host_acq_req || host_latch_armed);
    end
    check(quiet, "ready or valid output high during reset");
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    tready  = 1'b0;
    rst_n   = 1'b1;
    model_reset();
    cycles(2);
  endtask

  // Header macros against the register table
  task automatic test_header();
    string macro;
    foreach (regmap[index]) begin
      macro = {"KAP_REG_", regmap[index].name};
      check_eq(kap_hdr(macro), 64'(regmap[index].addr), {"header ", macro});
    end
    check_eq(kap_hdr("KAP_ID_VALUE"), 64'(SPEC_ID), "header KAP_ID_VALUE");
    check_eq(kap_hdr("KAP_VERSION"), 64'(SPEC_VERSION), "header KAP_VERSION");
    check_eq(kap_hdr("KAP_REG_CH_STATUS_BASE"), 64'h1000, "header CH_STATUS base");
    check_eq(kap_hdr("KAP_REG_CH_STATUS(5)"), 64'h1014, "header CH_STATUS(5)");
    check_eq(kap_hdr("KAP_REG_LATCH_RES_BASE"), 64'h2000, "header LATCH_RES base");
    check_eq(kap_hdr("KAP_REG_LATCH_RES(3, 4)"), 64'h2070, "header LATCH_RES(3, 4)");
    check_eq(kap_hdr("KAP_REG_ACQ_BASE"), 64'h3000, "header ACQ base");
    check_eq(kap_hdr("KAP_REG_ACQ_END"), 64'h3FFF, "header ACQ end");
    check_eq(kap_hdr("KAP_BUILD_HAS_GLONASS_MASK") | kap_hdr("KAP_BUILD_HAS_FINE_FREQ_MASK"
             ) | kap_hdr("KAP_BUILD_CHANNELS_MASK") | kap_hdr("KAP_BUILD_VERSION_MASK"),
             64'hFFFF_FF03, "header BUILD fields");
    check_eq(kap_hdr("KAP_STATUS_ERA_MASK"), 64'hF, "header STATUS era");
    check_eq(kap_hdr("KAP_COUNT_HI_MASK"), 64'hFFFF, "header count high word");
    check_eq(kap_hdr("KAP_MEAS_LEVEL_MASK"), 64'h3FF, "header MEAS_LEVEL");
    check_eq(kap_hdr("KAP_IRQ_ALL_MASK"), 64'h3FFF, "header IRQ mask");
    check_eq(kap_hdr("KAP_IRQ_SAMPLE_OVERFLOW_MASK"), 64'h001, "header SAMPLE_OVERFLOW");
    check_eq(kap_hdr("KAP_IRQ_DUMP_DROP_MASK"), 64'h002, "header DUMP_DROP");
    check_eq(kap_hdr("KAP_IRQ_MEAS_DROP_MASK"), 64'h004, "header MEAS_DROP");
    check_eq(kap_hdr("KAP_IRQ_LOOP_LATE_MASK"), 64'h008, "header LOOP_LATE");
    check_eq(kap_hdr("KAP_IRQ_START_LATE_MASK"), 64'h010, "header START_LATE");
    check_eq(kap_hdr("KAP_IRQ_LATCH_DONE_MASK"), 64'h020, "header LATCH_DONE");
    check_eq(kap_hdr("KAP_IRQ_LATCH_LATE_MASK"), 64'h040, "header LATCH_LATE");
    check_eq(kap_hdr("KAP_IRQ_LOCK_CHANGE_MASK"), 64'h080, "header LOCK_CHANGE");
    check_eq(kap_hdr("KAP_IRQ_ACQ_DONE_MASK"), 64'h100, "header ACQ_DONE");
    check_eq(kap_hdr("KAP_IRQ_ACQ_RESULT_MASK"), 64'h200, "header ACQ_RESULT");
    check_eq(kap_hdr("KAP_IRQ_FFT_SAT_MASK"), 64'h400, "header FFT_SAT");
    check_eq(kap_hdr("KAP_IRQ_IMF_ENGAGE_MASK"), 64'h800, "header IMF_ENGAGE");
    check_eq(kap_hdr("KAP_IRQ_IMF_RELEASE_MASK"), 64'h1000, "header IMF_RELEASE");
    check_eq(kap_hdr("KAP_IRQ_IMF_BLANK_LIMIT_MASK"), 64'h2000, "header IMF_BLANK_LIMIT");
    check_eq(kap_hdr("KAP_STG_MODE_MASK"), 64'h1, "header code mode");
    check_eq(kap_hdr("KAP_STG_G1_MASK") | kap_hdr("KAP_STG_G2_MASK"), 64'h03FF_03FF,
             "header G1 and G2 fields");
    check_eq(kap_hdr("KAP_STG_CHIP_MASK") | kap_hdr("KAP_STG_JUMP_MASK"), 64'h8000_03FF,
             "header chip and JUMP");
    check_eq(kap_hdr("KAP_STG_HO_CHIP_MASK"), 64'h3FF, "header handoff chip");
    check_eq(kap_hdr("KAP_STG_HO_ERA_MASK"), 64'hF, "header handoff era");
    check_eq(kap_hdr("KAP_COMMIT_CH_MASK"), 64'h3F, "header COMMIT channel");
    check_eq(kap_hdr("KAP_COMMIT_KIND_MASK"), 64'h700, "header COMMIT kind");
    check_eq(kap_hdr("KAP_LS_SEQ_MASK"), 64'h0FF, "header LATCH_STATUS sequence");
    check_eq(kap_hdr("KAP_LS_ARMED_MASK"), 64'h100, "header LATCH_STATUS armed");
    check_eq(kap_hdr("KAP_LS_DONE_MASK"), 64'h200, "header LATCH_STATUS done");
    check_eq(kap_hdr("KAP_LS_LATE_MASK"), 64'h400, "header LATCH_STATUS late");
    check_eq(kap_hdr("KAP_CS_ACTIVE_MASK"), 64'h1, "header CH_STATUS active");
    check_eq(kap_hdr("KAP_CS_PENDING_MASK"), 64'h2, "header CH_STATUS pending");
    check_eq(kap_hdr("KAP_CS_KIND_MASK"), 64'h1C, "header CH_STATUS kind");
    check_eq(kap_hdr("KAP_CS_LOSS_MASK"), 64'h20, "header CH_STATUS loss");
    check_eq(kap_hdr("KAP_CS_CARR_LOCK_MASK"), 64'h100, "header CH_STATUS carrier lock");
    check_eq(kap_hdr("KAP_CS_CODE_LOCK_MASK"), 64'h200, "header CH_STATUS code lock");
    check_eq(kap_hdr("KAP_CS_BIT_SYNC_MASK"), 64'h400, "header CH_STATUS bit sync");
    check_eq(kap_hdr("KAP_CS_SEQ_MASK"), 64'hFF_0000, "header CH_STATUS sequence");
    check_eq(kap_hdr("KAP_LT_SEQ_MASK"), 64'h0FF, "header latch sequence");
    check_eq(kap_hdr("KAP_LT_VALID_MASK"), 64'h100, "header latch valid");
    check_eq(kap_hdr("KAP_LT_IDLE_MASK"), 64'h200, "header latch idle");
    check_eq(kap_hdr("KAP_LT_PENDING_MASK"), 64'h400, "header latch pending");
    check_eq(kap_hdr("KAP_LT_LOSS_MASK"), 64'h800, "header latch loss");
    check_eq(kap_hdr("KAP_LT_WAITING_MASK"), 64'h1000, "header latch waiting");
    check_eq(kap_hdr("KAP_LT_GEN_MASK"), 64'hFF_0000, "header latch generation");
    check_eq(kap_hdr("KAP_LT_EPOCH_CNT_WORD"), 64'd1, "header latch epoch counter word");
    check_eq(kap_hdr("KAP_LT_EPOCH_CNT_MASK"), 64'hFFFF, "header latch epoch counter");
    check_eq(kap_hdr("KAP_LT_CHIP_WORD"), 64'd1, "header latch chip word");
    check_eq(kap_hdr("KAP_LT_CHIP_MASK"), 64'h03FF_0000, "header latch chip");
    check_eq(kap_hdr("KAP_LT_CODE_FRAC_WORD"), 64'd2, "header latch code fraction word");
    check_eq(kap_hdr("KAP_LT_CARR_CYCLES_WORD"), 64'd3, "header latch carrier cycles word");
    check_eq(kap_hdr("KAP_LT_CARR_CYCLES_MASK"), 64'hFFFF, "header latch carrier cycles");
    check_eq(kap_hdr("KAP_LT_CARR_FRAC_WORD"), 64'd4, "header latch carrier fraction word");
    check_eq(kap_hdr("KAP_REC_BEATS"), 64'(SPEC_REC_BEATS), "header record beats");
    check_eq(kap_hdr("KAP_MEAS_FIFO_BEATS"), 64'(SPEC_FIFO_BEATS), "header FIFO beats");
  endtask

  // Write and read back every writable register, and write the read-only ones
  task automatic test_readback();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int round = 0; round < 4; round++) begin
      foreach (regmap[index]) begin
        if (regmap[index].access == ACC_W) begin
          data = (round == 0) ? 32'hFFFF_FFFF : $urandom;
          write_ok(regmap[index].addr, data, regmap[index].name);
          model_write(regmap[index].name, data);
        end else if (regmap[index].access == ACC_RO) begin
          data = $urandom;
          write_ok(regmap[index].addr, data, {"read-only ", regmap[index].name});
        end
      end
      check_all_regs("readback");
    end

    // Address bits [1:0] are ignored
    for (int offset = 1; offset < 4; offset++) begin
      read_expect(16'h0000 + 16'(offset), SPEC_ID, OKAY, "ID at an unaligned address");
      data = $urandom;
      axi_write(addr_of("STG_CARR_IF") + 16'(offset), data, 4'hF, resp);
      check_eq(resp, OKAY, "unaligned write response");
      model_write("STG_CARR_IF", data);
      read_expect(addr_of("STG_CARR_IF"), data, OKAY, "unaligned write");
    end
  endtask

  // Unmapped addresses and partial strobes
  task automatic test_slverr();
    logic [15:0] addresses[$];
    logic [15:0] addr;
    logic [1:0] resp;
    logic [3:0] strb;
    int commits_before;

    addresses = '{
        16'h000C,
        16'h0028,
        16'h002C,
        16'h0038,
        16'h00FC,
        16'h0154,
        16'h017C,
        16'h0190,
        16'h0FFC,
        16'h1100,
        16'h1FFC,
        16'h2014,
        16'h2018,
        16'h201C,
        16'h2800,
        16'h2FFC,
        16'h4080,
        16'h8000,
        16'hFFFC
    };
    if (CHANNELS < KAP_MAX_CHANNELS) begin
      addresses.push_back(16'h1000 + 16'(4 * CHANNELS));
      addresses.push_back(16'h1000 + 16'(4 * (KAP_MAX_CHANNELS - 1)));
      addresses.push_back(16'h2000 + 16'(32 * CHANNELS));
    end
    repeat (60) begin
      do addr = 16'($urandom); while (spec_mapped(addr));
      addresses.push_back(addr);
    end

    foreach (addresses[index]) begin
      check(!spec_mapped(addresses[index]), $sformatf(
            "address %h listed as unmapped", addresses[index]));
      read_expect(addresses[index], 32'h0, SLVERR, $sformatf("unmapped %h", addresses[index]));
      axi_write(addresses[index], $urandom, 4'hF, resp);
      check_eq(resp, SLVERR, $sformatf("unmapped %h write response", addresses[index]));
    end

    // Partial strobes change nothing, also for COMMIT, LATCH_ARM, IRQ_STATUS and the
    // acquisition range
    commits_before = commits.size();
    foreach (regmap[index]) begin
      do strb = 4'($urandom); while (strb == 4'hF);
      axi_write(regmap[index].addr, $urandom, strb, resp);
      check_eq(resp, SLVERR, {"partial strobe ", regmap[index].name});
    end
    axi_write(16'h3000, $urandom, 4'h7, resp);
    check_eq(resp, SLVERR, "partial strobe in the acquisition range");
    cycles(4);
    check_eq(commits.size(), commits_before, "commit issued for a partial strobe");
    check_eq(acq_writes, 0, "acquisition write forwarded for a partial strobe");
    check_all_regs("after SLVERR");
  endtask

  // Sample count, its latched high word, and the drop counters
  task automatic test_counts();
    logic [47:0] count;
    logic [31:0] data;
    logic [ 1:0] resp;

    read_expect(addr_of("SAMPLE_COUNT_HI"), 32'h0, OKAY, "SAMPLE_COUNT_HI before any low read");
    repeat (8) begin
      count = {16'($urandom), 32'($urandom)};
      sp_sample_count = count;
      read_expect(addr_of("SAMPLE_COUNT_LO"), count[31:0], OKAY, "SAMPLE_COUNT_LO");
      sp_sample_count = {16'($urandom), 32'($urandom)};
      read_expect(addr_of("SAMPLE_COUNT_HI"), {16'h0, count[47:32]}, OKAY,
                  "SAMPLE_COUNT_HI latched by the low read");
      model_count_hi = count[47:32];
    end

    // Only a read of the low word latches the high word
    count = {16'($urandom), 32'($urandom)};
    sp_sample_count = count;
    read_expect(addr_of("SAMPLE_COUNT_LO"), count[31:0], OKAY, "SAMPLE_COUNT_LO");
    model_count_hi  = count[47:32];
    sp_sample_count = {~count[47:32], count[31:0]};
    foreach (regmap[index]) begin
      if (regmap[index].name != "SAMPLE_COUNT_LO" && regmap[index].access != ACC_WO) begin
        read_expect(regmap[index].addr, expected_reg(regmap[index].name), OKAY, {
                    "between the count reads ", regmap[index].name});
      end
    end

    // The low word keeps moving under a read of the high word
    count = sp_sample_count;
    read_expect(addr_of("SAMPLE_COUNT_LO"), count[31:0], OKAY, "SAMPLE_COUNT_LO");
    model_count_hi = count[47:32];
    fork
      begin
        axi_read(addr_of("SAMPLE_COUNT_HI"), data, resp);
      end
      begin
        repeat (6) begin
          @(negedge clk);
          sp_sample_count = sp_sample_count + 48'h1_0000_0008;
        end
      end
    join
    check_eq(data, {16'h0, count[47:32]}, "SAMPLE_COUNT_HI while the count moves");

    sp_drop_blocks = $urandom;
    sp_era = 4'($urandom);
    read_expect(addr_of("SAMPLE_DROPS"), sp_drop_blocks, OKAY, "SAMPLE_DROPS");
    read_expect(addr_of("STATUS"), {28'h0, sp_era}, OKAY, "STATUS era");

    // DUMP_DROPS counts every pulse, back to back or apart
    repeat (37) begin
      if ($urandom_range(1)) cycles($urandom_range(3));
      pulse_event(IRQ_DUMP_DROP);
    end
    read_expect(addr_of("DUMP_DROPS"), model_dump_drops, OKAY, "DUMP_DROPS");

    // Saturation: the count is preloaded close to the top
    @(negedge clk);
    dut.u_regs.dump_drops_q = 32'hFFFF_FFFC;
    model_dump_drops = 32'hFFFF_FFFC;
    repeat (6) pulse_event(IRQ_DUMP_DROP);
    read_expect(addr_of("DUMP_DROPS"), 32'hFFFF_FFFF, OKAY, "DUMP_DROPS saturated");
  endtask

  // Interrupt status, enable, irq and W1C against an event
  task automatic test_irq();
    logic [1:0] resp;
    int bit_index;

    write_ok(addr_of("IRQ_STATUS"), 32'hFFFF_FFFF, "clear all");
    model_irq_status = '0;
    write_ok(addr_of("IRQ_ENABLE"), 32'h0, "disable all");
    model_write("IRQ_ENABLE", 32'h0);

    for (bit_index = 0; bit_index < SPEC_IRQ_BITS; bit_index++) begin
      if (bit_index == IRQ_MEAS_DROP) continue;
      pulse_event(bit_index);
      cycles(1);
      check(!irq, $sformatf("irq with bit %0d disabled", bit_index));
      read_expect(addr_of("IRQ_STATUS"), 32'(1) << bit_index, OKAY, $sformatf(
                  "IRQ_STATUS bit %0d", bit_index));
      write_ok(addr_of("IRQ_ENABLE"), 32'(1) << bit_index, "enable one");
      cycles(1);
      check(irq, $sformatf("no irq with bit %0d enabled", bit_index));
      write_ok(addr_of("IRQ_ENABLE"), ~(32'(1) << bit_index), "enable the others");
      cycles(1);
      check(!irq, $sformatf("irq with only bit %0d set and others enabled", bit_index));
      write_ok(addr_of("IRQ_ENABLE"), 32'h3FFF, "enable all");
      write_ok(addr_of("IRQ_STATUS"), ~(32'(1) << bit_index), "clear the others");
      cycles(1);
      check(irq, $sformatf("W1C of other bits cleared bit %0d", bit_index));
      write_ok(addr_of("IRQ_STATUS"), 32'(1) << bit_index, "clear one");
      model_irq_status[bit_index] = 1'b0;
      cycles(1);
      check(!irq, $sformatf("irq after clearing bit %0d", bit_index));
      read_expect(addr_of("IRQ_STATUS"), 32'h0, OKAY, "IRQ_STATUS after W1C");
      write_ok(addr_of("IRQ_ENABLE"), 32'h0, "disable all");
    end
    model_write("IRQ_ENABLE", 32'h0);

    // W1C against an event. The write is accepted at rising edge A and takes
    // effect at A + 1, so an event seen at A + 1 or later must survive.
    for (bit_index = 0; bit_index < SPEC_IRQ_BITS; bit_index++) begin
      if (bit_index == IRQ_MEAS_DROP) continue;
      for (int offset = 0; offset <= 3; offset++) begin
        pulse_event(bit_index);
        cycles(2);
        w1c_against_event(bit_index, offset);
        read_expect(addr_of("IRQ_STATUS"), (offset >= 1) ? (32'(1) << bit_index) : 32'h0, OKAY,
                    $sformatf("W1C of bit %0d against an event at offset %0d", bit_index, offset));
        write_ok(addr_of("IRQ_STATUS"), 32'h3FFF, "clear all");
      end
    end
    model_irq_status = '0;
  endtask

  // A W1C of one bit with its event at rising edge A + offset, where A is the
  // edge that accepts the write
  task automatic w1c_against_event(input int bit_index, input int offset);
    int unsigned accept;
    int unsigned event_edge;
    while (!(awready && wready)) @(negedge clk);
    accept = cycle + 1;
    event_edge = accept + offset;
    fork
      begin
        awvalid = 1'b1;
        wvalid  = 1'b1;
        awaddr  = addr_of("IRQ_STATUS");
        wdata   = 32'(1) << bit_index;
        wstrb   = 4'hF;
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
        bready  = 1'b1;
        while (!bvalid) @(negedge clk);
        check_eq(bresp, OKAY, "W1C response");
        @(negedge clk);
        bready = 1'b0;
      end
      begin
        while (cycle + 1 < event_edge) @(negedge clk);
        pulse_event(bit_index);
      end
    join
  endtask

  // COMMIT: the staged words, the pulse, the held B response, and reads
  // served meanwhile
  function automatic logic [STG_W-1:0] expected_stg();
    logic [STG_W-1:0] stg;
    logic [31:0] value;
    stg = '0;
    stg[ST_MODE_BIT] = model_value["STG_CODE_MODE"][0];
    value = model_value["STG_POLY"];
    stg[ST_G1_POLY_LSB+:10] = value[9:0];
    stg[ST_G2_POLY_LSB+:10] = value[25:16];
    value = model_value["STG_INIT"];
    stg[ST_G1_INIT_LSB+:10] = value[9:0];
    stg[ST_G2_INIT_LSB+:10] = value[25:16];
    value = model_value["STG_MASK"];
    stg[ST_G1_MASK_LSB+:10] = value[9:0];
    stg[ST_G2_MASK_LSB+:10] = value[25:16];
    value = model_value["STG_NZ_MASK"];
    stg[ST_NZ_G1_MASK_LSB+:10] = value[9:0];
    stg[ST_NZ_G2_MASK_LSB+:10] = value[25:16];
    stg[ST_CARR_IF_LSB+:32] = model_value["STG_CARR_IF"];
    stg[ST_CARR_DOPP_LSB+:32] = model_value["STG_CARR_DOPP"];
    stg[ST_CODE_RATE_LSB+:32] = model_value["STG_CODE_RATE"];
    stg[ST_CODE_RATIO_LSB+:32] = model_value["STG_CODE_RATIO"];
    value = model_value["STG_CODE_CHIP"];
    stg[ST_CHIP_LSB+:10] = value[9:0];
    stg[ST_JUMP_BIT] = value[31];
    stg[ST_FRAC_LSB+:32] = model_value["STG_CODE_FRAC"];
    stg[ST_LOOP_LSB+:64] = {model_value["STG_LOOP1"], model_value["STG_LOOP0"]};
    value = model_value["STG_T_START_HI"];
    stg[ST_T_START_LSB+:48] = {value[15:0], model_value["STG_T_START_LO"]};
    value = model_value["STG_HO_CHIP"];
    stg[ST_HO_CHIP_LSB+:10] = value[9:0];
    stg[ST_HO_FRAC_LSB+:32] = model_value["STG_HO_FRAC"];
    value = model_value["STG_HO_TS_HI"];
    stg[ST_HO_TS_LSB+:48] = {value[15:0], model_value["STG_HO_TS_LO"]};
    value = model_value["STG_HO_ERA"];
    stg[ST_HO_ERA_LSB+:4] = value[3:0];
    return stg;
  endfunction

  task automatic stage_random();
    logic [31:0] data;
    foreach (regmap[index]) begin
      if (regmap[index].access == ACC_W && regmap[index].name.substr(0, 3) == "STG_") begin
        data = $urandom;
        write_ok(regmap[index].addr, data, regmap[index].name);
        model_write(regmap[index].name, data);
      end
    end
  endtask

  task automatic test_commit();
    logic [31:0] word;
    logic [1:0] resp;
    commit_t entry;
    int pulses_before;
    int reads_done;

    for (int round = 0; round < 24; round++) begin
      stage_random();
      word = $urandom;
      commit_err_next = 1'($urandom);
      commit_latency_max = (round % 4 == 3) ? 260 : 12;
      // A long round must be long, or the reads below have no time to complete
      commit_latency_min = (round % 4 == 3) ? 41 : 0;
      pulses_before = commit_pulse_cycles;
      reads_done = 0;
      fork
        begin
          axi_write(addr_of("COMMIT"), word, 4'hF, resp);
        end
        begin
          // Reads are not held up by the outstanding commit
          if (round % 2 == 1) begin
            wait (host_commit_valid === 1'b1);
            @(negedge clk);
            while (!loop_commit_done && reads_done < 3) begin
              read_expect(addr_of("STG_CARR_IF"), model_value["STG_CARR_IF"], OKAY,
                          "read during a commit");
              reads_done++;
            end
          end
        end
      join
      check_eq(commits.size(), 1, "one commit per COMMIT write");
      check_eq(commit_pulse_cycles - pulses_before, 1, "commit pulse length");
      if (commits.size() == 0) continue;
      entry = commits.pop_front();
      check_eq(entry.ch, word[5:0], "commit channel");
      check_eq(entry.kind, word[10:8], "commit kind");
      check(entry.stg === expected_stg(), "staged configuration passed with the commit");
      check_eq(resp, commit_err_next ? SLVERR : OKAY, "commit response");
      check(last_b_cycle > entry.done_cycle, "B response before the loop answered");
      if (round % 2 == 1 && commit_latency_max > 40) begin
        check(reads_done > 0, "no read completed during a long commit");
      end
    end
    commit_latency_max = 12;
    commit_latency_min = 0;
    check_all_regs("after commits");
  endtask

  // A second write is held off until the commit's B response has been taken
  task automatic test_commit_blocks_writes();
    logic [1:0] resp;
    bit early;
    commit_err_next = 1'b0;
    commit_latency_max = 30;
    early = 1'b0;
    fork
      axi_write(addr_of("COMMIT"), 32'h0000_0201, 4'hF, resp);
      begin
        wait (host_commit_valid === 1'b1);
        @(negedge clk);
        while (!bvalid) begin
          early |= awready || wready;
          @(negedge clk);
        end
      end
    join
    check(!early, "write channel ready while a commit was outstanding");
    void'(commits.pop_front());
    commit_latency_max = 12;
  endtask

  // CH_STATUS from the loop's status word and the correlator's flags
  task automatic test_ch_status();
    logic [31:0] expected;
    logic [CHSTAT_W-1:0] status;
    for (int round = 0; round < 3; round++) begin
      for (int channel = 0; channel < KAP_MAX_CHANNELS; channel++) begin
        status_table[channel] = CHSTAT_W'($urandom);
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        corr_ch_active[channel] = 1'($urandom);
        corr_ch_loss[channel]   = 1'($urandom);
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        status = status_table[channel];
        expected = '0;
        expected[0] = corr_ch_active[channel];
        expected[1] = status[SS_PENDING_BIT];
        expected[4:2] = status[SS_KIND_LSB+:3];
        expected[5] = corr_ch_loss[channel];
        expected[8] = status[SS_CARR_LOCK_BIT];
        expected[9] = status[SS_CODE_LOCK_BIT];
        expected[10] = status[SS_BIT_SYNC_BIT];
        expected[23:16] = status[SS_SEQ_LSB+:8];
        read_expect(16'h1000 + 16'(4 * channel), expected, OKAY, $sformatf("CH_STATUS[%0d]", channel
                    ));
      end
    end
  endtask

  // Latch
  logic [LATCH_W-1:0] latch_entries[0:KAP_MAX_CHANNELS-1];
  bit latch_written[0:KAP_MAX_CHANNELS-1];
  int latch_entry_arm[0:KAP_MAX_CHANNELS-1];
  int arms;

  task automatic latch_write(input int channel, input logic [7:0] seq, input bit valid);
    logic [LATCH_W-1:0] entry;
    entry = {$urandom, $urandom, $urandom, $urandom, $urandom};
    entry[7:0] = seq;
    entry[8] = valid;
    corr_latch_wr = 1'b1;
    corr_latch_ch = KAP_CH_W'(channel);
    corr_latch_data = entry;
    latch_entries[channel] = entry;
    latch_written[channel] = 1'b1;
    latch_entry_arm[channel] = (seq == model_latch_seq) ? arms : -1;
    @(negedge clk);
    corr_latch_wr   = 1'b0;
    corr_latch_data = {$urandom, $urandom, $urandom, $urandom, $urandom};
  endtask

  // Expected LATCH_RES words: the entry as written, valid only if it was written
  // for the current arm
  task automatic check_latch_res(input int channel, input string what);
    logic [31:0] expected;
    logic [LATCH_W-1:0] entry;
    for (int word = 0; word < 5; word++) begin
      entry = latch_written[channel] ? latch_entries[channel] : '0;
      expected = entry[32*word+:32];
      if (word == 0) begin
        expected[8] = entry[8] && latch_written[channel] && (latch_entry_arm[channel] == arms) &&
            (entry[7:0] == model_latch_seq);
      end
      read_expect(16'h2000 + 16'(32 * channel + 4 * word), expected, OKAY, $sformatf(
                  "%s LATCH_RES[%0d][%0d]", what, channel, word));
    end
  endtask

  task automatic latch_arm(input logic [47:0] t);
    write_ok(addr_of("LATCH_T_LO"), t[31:0], "LATCH_T_LO");
    model_write("LATCH_T_LO", t[31:0]);
    write_ok(addr_of("LATCH_T_HI"), {16'($urandom), t[47:32]}, "LATCH_T_HI");
    model_write("LATCH_T_HI", {16'h0, t[47:32]});
    write_ok(addr_of("LATCH_ARM"), $urandom, "LATCH_ARM");
    arms++;
    model_latch_seq++;
    model_latch_armed = 1'b1;
    model_latch_done  = 1'b0;
    model_latch_late  = 1'b0;
    check(host_latch_armed, "latch not armed");
    check_eq(host_latch_seq, model_latch_seq, "latch sequence to the correlator");
    check_eq(host_latch_t, t, "latch time to the correlator");
  endtask

  task automatic latch_outcome(input bit late, input logic [7:0] seq);
    corr_latch_done_seq = seq;
    pulse_event(late ? IRQ_LATCH_LATE : IRQ_LATCH_DONE);
  endtask

  task automatic test_latch();
    logic [47:0] t;
    int channel;

    for (channel = 0; channel < KAP_MAX_CHANNELS; channel++) begin
      latch_written[channel]   = 1'b0;
      latch_entry_arm[channel] = -1;
    end
    arms = 0;

    // Nothing written since reset reads 0, whatever the RAM holds. An outcome
    // while disarmed changes nothing.
    for (channel = 0; channel < CHANNELS; channel += 7) check_latch_res(channel, "never written");
    check_latch_res(CHANNELS - 1, "never written");
    read_expect(addr_of("LATCH_STATUS"), expected_reg("LATCH_STATUS"), OKAY, "LATCH_STATUS");

    // Arm, capture, done
    t = {16'($urandom), 32'($urandom)};
    latch_arm(t);
    read_expect(addr_of("LATCH_STATUS"), expected_reg("LATCH_STATUS"), OKAY, "LATCH_STATUS armed");
    read_expect(addr_of("LATCH_T_LO"), t[31:0], OKAY, "LATCH_T_LO");
    read_expect(addr_of("LATCH_T_HI"), {16'h0, t[47:32]}, OKAY, "LATCH_T_HI");
    for (channel = 0; channel < CHANNELS; channel++) begin
      latch_write(channel, model_latch_seq, 1'($urandom));
    end
    latch_outcome(1'b0, model_latch_seq);
    check(!host_latch_armed, "latch still armed after its done");
    read_expect(addr_of("LATCH_STATUS"), expected_reg("LATCH_STATUS"), OKAY, "LATCH_STATUS done");
    for (channel = 0; channel < CHANNELS; channel++) check_latch_res(channel, "captured");

    // A new arm makes every entry stale; a done for the old arm changes nothing
    latch_arm(t + 48'd8);
    for (channel = 0; channel < CHANNELS; channel += 3) check_latch_res(channel, "stale");
    latch_outcome(1'b0, model_latch_seq - 8'd1);
    check(host_latch_armed, "old done disarmed a newer arm");
    read_expect(addr_of("LATCH_STATUS"), expected_reg("LATCH_STATUS"), OKAY,
                "LATCH_STATUS after an old done");

    // Mixed entries: some for the current arm, some still carrying the old one
    for (channel = 0; channel < CHANNELS; channel++) begin
      latch_write(channel, (channel % 3 == 0) ? model_latch_seq - 8'd1 : model_latch_seq, 1'b1);
    end
    for (channel = 0; channel < CHANNELS; channel++) check_latch_res(channel, "mixed");

    // Late
    latch_outcome(1'b1, model_latch_seq);
    read_expect(addr_of("LATCH_STATUS"), expected_reg("LATCH_STATUS"), OKAY, "LATCH_STATUS late");
    check(!host_latch_armed, "latch still armed after late");

    // After 256 arms the sequence number comes round again, and an entry not
    // written since must still read invalid
    latch_write(0, model_latch_seq, 1'b1);
    check_latch_res(0, "before the wrap");
    for (int round = 0; round < 256; round++) begin
      write_ok(addr_of("LATCH_ARM"), $urandom, "LATCH_ARM");
      arms++;
      model_latch_seq++;
      model_latch_armed = 1'b1;
      model_latch_done  = 1'b0;
      model_latch_late  = 1'b0;
    end
    check_latch_res(0, "after 256 arms");
    read_expect(addr_of("LATCH_STATUS"), expected_reg("LATCH_STATUS"), OKAY,
                "LATCH_STATUS after 256 arms");

    // An arm and a done in one cycle: the arm wins
    for (int offset = 0; offset <= 2; offset++) begin
      arm_against_done(offset);
      read_expect(addr_of("LATCH_STATUS"), expected_reg("LATCH_STATUS"), OKAY, $sformatf(
                  "LATCH_STATUS after an arm against a done at offset %0d", offset));
      check_eq(host_latch_armed, model_latch_armed, "armed after an arm against a done");
    end
    latch_outcome(1'b0, model_latch_seq);
  endtask

  // An arm accepted at rising edge A takes effect at A + 1. A done for the old
  // sequence number at A + 1 or later cannot disarm the new arm, and one at A
  // is overridden by it.
  task automatic arm_against_done(input int offset);
    int unsigned accept;
    logic [7:0] old_seq;
    old_seq = model_latch_seq;
    while (!(awready && wready)) @(negedge clk);
    accept = cycle + 1;
    fork
      begin
        awvalid = 1'b1;
        wvalid  = 1'b1;
        awaddr  = addr_of("LATCH_ARM");
        wdata   = $urandom;
        wstrb   = 4'hF;
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
        bready  = 1'b1;
        while (!bvalid) @(negedge clk);
        @(negedge clk);
        bready = 1'b0;
      end
      begin
        while (cycle + 1 < accept + offset) @(negedge clk);
        corr_latch_done_seq = old_seq;
        pulse_event(IRQ_LATCH_DONE);
      end
    join
    arms++;
    model_latch_seq++;
    model_latch_armed = 1'b1;
    model_latch_done  = 1'b0;
    model_latch_late  = 1'b0;
  endtask

  // Measurement records: the beats of record r are a function of r, so the
  // sink can check them without a copy
  function automatic logic [63:0] beat_data(input int record, input int beat);
    return {32'(record), 32'(record * 8 + beat) ^ 32'h5A5A_0000};
  endfunction

  int expected_records[$];
  int sink_beat;
  int held;
  int drops;
  int pops;
  int first_pop;
  int last_pop;
  int ready_mix[4] = '{5, 30, 80, 97};

  // One cycle of source and sink. Returns whether a beat was offered.
  task automatic meas_cycle(input bit offer, input int record, input int beat,
                            input bit want_ready);
    bit pop;
    bit first;
    bit taken;
    first = offer && (beat == 0);
    tready = want_ready;
    pop = tvalid && tready;

    // Avoid the one case the specification leaves open: a record that fits only
    // if a beat leaving in the same cycle is counted as free
    if (first && held > SPEC_FIFO_BEATS - SPEC_REC_BEATS && held - int'(pop) <=
        SPEC_FIFO_BEATS - SPEC_REC_BEATS) begin
      tready = 1'b0;
      pop = 1'b0;
    end

    loop_rec_valid = offer;
    loop_rec_data  = offer ? beat_data(record, beat) : {$urandom, $urandom};
    loop_rec_last  = offer ? (beat == SPEC_REC_BEATS - 1) : 1'($urandom);

    if (pop) begin
      if (expected_records.size() == 0) begin
        check(1'b0, "stream beat with no record expected");
      end else begin
        check_eq(tdata, beat_data(expected_records[0], sink_beat), $sformatf(
                 "record %0d beat %0d", expected_records[0], sink_beat));
        check_eq(tlast, sink_beat == SPEC_REC_BEATS - 1, "tlast");
        sink_beat++;
        if (first_pop < 0) first_pop = int'(cycle) + 1;
        last_pop = int'(cycle) + 1;
        pops++;
        if (sink_beat == SPEC_REC_BEATS) begin
          sink_beat = 0;
          void'(expected_records.pop_front());
        end
      end
      held--;
    end

    if (first) begin
      taken = (held + int'(pop) <= SPEC_FIFO_BEATS - SPEC_REC_BEATS);
      if (taken) expected_records.push_back(record);
      else drops++;
    end
    if (offer && expected_records.size() > 0 && expected_records[$] == record) held++;
    @(negedge clk);
  endtask

  // Records with gaps in [0, gap_max] and tready high with the given chance
  task automatic meas_run(input int first_record, input int records, input int gap_max,
                          input int ready_percent);
    for (int record = first_record; record < first_record + records; record++) begin
      for (int beat = 0; beat < SPEC_REC_BEATS; beat++) begin
        meas_cycle(1'b1, record, beat, $urandom_range(99) < ready_percent);
      end
      repeat ($urandom_range(gap_max)) meas_cycle(1'b0, 0, 0, $urandom_range(99) < ready_percent);
    end
    loop_rec_valid = 1'b0;
  endtask

  task automatic meas_drain(input int ready_percent);
    int guard;
    guard = 0;
    while ((held > 0 || tvalid) && guard < 20000) begin
      meas_cycle(1'b0, 0, 0, $urandom_range(99) < ready_percent);
      guard++;
    end
    tready = 1'b0;
    check(held == 0 && expected_records.size() == 0, "records left after draining");
  endtask

  task automatic test_meas();
    int record;
    int drops_before;

    expected_records.delete();
    sink_beat = 0;
    held = 0;
    drops = 0;
    record = 0;
    write_ok(addr_of("IRQ_STATUS"), 32'h3FFF, "clear all");
    model_irq_status = '0;

    // Stalled sink: 64 records fill the FIFO exactly, and the next 6 are dropped
    meas_run(record, 70, 0, 0);
    record += 70;
    cycles(4);
    check_eq(drops, 6, "records dropped at the full FIFO (testbench count)");
    model_meas_drops = 6;
    model_meas_level = SPEC_FIFO_BEATS;
    model_irq_status[IRQ_MEAS_DROP] = 1'b1;
    read_expect(addr_of("MEAS_LEVEL"), 32'(SPEC_FIFO_BEATS), OKAY, "MEAS_LEVEL full");
    read_expect(addr_of("MEAS_DROPS"), model_meas_drops, OKAY, "MEAS_DROPS");
    read_expect(addr_of("IRQ_STATUS"), expected_reg("IRQ_STATUS"), OKAY, "MEAS_DROP raised");
    check(tvalid, "tvalid low with the FIFO full");
    meas_drain(50);
    model_meas_level = 0;
    read_expect(addr_of("MEAS_LEVEL"), 32'h0, OKAY, "MEAS_LEVEL drained");

    // Saturation: the count is preloaded close to the top
    @(negedge clk);
    dut.u_regs.meas_drops_q = 32'hFFFF_FFFD;
    drops = 0;
    meas_run(record, 68, 0, 0);
    record += 68;
    meas_drain(100);
    check_eq(drops, 4, "records dropped in the second fill (testbench count)");
    model_meas_drops = 32'hFFFF_FFFF;
    read_expect(addr_of("MEAS_DROPS"), model_meas_drops, OKAY, "MEAS_DROPS saturated");

    // Partial fill: the level counts beats held
    meas_run(record, 5, 3, 0);
    record += 5;
    read_expect(addr_of("MEAS_LEVEL"), 32'(5 * SPEC_REC_BEATS), OKAY, "MEAS_LEVEL partial");
    meas_drain(100);

    // Full rate: back-to-back records with tready always high leave as a
    // beat per cycle
    first_pop = -1;
    last_pop = -1;
    pops = 0;
    meas_run(record, 40, 0, 100);
    record += 40;
    meas_drain(100);
    check_eq(pops, 40 * SPEC_REC_BEATS, "beats at full rate");
    check_eq(last_pop - first_pop + 1, 40 * SPEC_REC_BEATS, "cycles for 320 beats at full rate");

    // Random gaps and backpressure; drops are checked against the level the
    // sink sees
    drops_before = drops;
    foreach (ready_mix[index]) begin
      meas_run(record, 150, ready_mix[index] > 60 ? 2 : 0, ready_mix[index]);
      record += 150;
    end
    meas_drain(70);
    check(drops > drops_before, "random backpressure run never dropped a record");
    read_expect(addr_of("MEAS_DROPS"), 32'hFFFF_FFFF, OKAY, "MEAS_DROPS still saturated");
    read_expect(addr_of("MEAS_LEVEL"), 32'h0, OKAY, "MEAS_LEVEL at the end");
    write_ok(addr_of("IRQ_STATUS"), 32'h3FFF, "clear all");
    model_irq_status = '0;
  endtask

  // Acquisition range forwarding, with a read and a write often waiting together
  task automatic test_acq();
    logic [31:0] mirror[0:1023];
    logic [31:0] data;
    logic [1:0] resp;
    logic [15:0] addr;
    int reads_before;
    int writes_before;

    for (int index = 0; index < 1024; index++) begin
      acq_mem[index] = $urandom;
      mirror[index]  = acq_mem[index];
    end
    for (int round = 0; round < 120; round++) begin
      acq_latency_max = (round < 40) ? 0 : (round < 80) ? 3 : 14;
      fork
        begin
          logic [15:0] waddr;
          logic [31:0] wvalue;
          logic [ 1:0] wresp;
          // Writes go to the upper half of the array and reads to both halves,
          // so the write and the read never hit one word in the same round
          waddr  = 16'h3800 + 16'($urandom_range(16'h07FF));
          wvalue = $urandom;
          axi_write(waddr, wvalue, 4'hF, wresp);
          check_eq(wresp, (waddr[11:0] >= 12'hF00) ? SLVERR : OKAY, "acquisition write response");
          if (waddr[11:0] < 12'hF00) mirror[waddr[11:2]] = wvalue;
        end
        begin
          logic [15:0] raddr;
          logic [31:0] rvalue;
          logic [ 1:0] rresp_seen;
          raddr = 16'h3000 + 16'($urandom_range(16'h07FF));
          axi_read(raddr, rvalue, rresp_seen);
          check_eq(rresp_seen, OKAY, "acquisition read response");
          check_eq(rvalue, mirror[raddr[11:2]], $sformatf("acquisition read %h", raddr));
          check_eq(acq_last_addr[1:0], 2'b00, "acquisition address bits [1:0]");
        end
      join
    end

    // Refused reads return 0
    axi_read(16'h3F04, data, resp);
    check_eq(resp, SLVERR, "refused acquisition read response");
    check_eq(data, 32'h0, "refused acquisition read data");

    // Every word written reads back
    for (int index = 512; index < 1024; index += 37) begin
      addr = 16'h3000 + 16'(index * 4);
      axi_read(addr, data, resp);
      check_eq(resp, (index >= 960) ? SLVERR : OKAY, $sformatf(
               "acquisition readback %h response", addr));
      check_eq(data, (index >= 960) ? 32'h0 : mirror[index], $sformatf(
               "acquisition readback %h", addr));
    end
  endtask

  // AW, W and AR of one address offered together and accepted at one edge
  task automatic write_read_same_cycle(input logic [15:0] addr, input logic [31:0] value,
                                       output logic [31:0] data, output logic [1:0] rresp_seen,
                                       output logic [1:0] bresp_seen);
    while (!(awready && wready && arready)) @(negedge clk);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    awaddr  = addr;
    araddr  = addr;
    wdata   = value;
    wstrb   = 4'hF;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    fork
      take_r(data, rresp_seen);
      take_b(bresp_seen);
    join
  endtask

  // A read and a write of one register accepted at the same edge: the read
  // returns the old value
  task automatic test_same_cycle();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [1:0] rresp_seen;
    logic [1:0] bresp_seen;
    string names[4] = '{"STG_CARR_IF", "IRQ_ENABLE", "LATCH_T_LO", "STG_CODE_CHIP"};
    foreach (names[index]) begin
      old_value = expected_reg(names[index]);
      new_value = ~old_value;
      write_read_same_cycle(addr_of(names[index]), new_value, data, rresp_seen, bresp_seen);
      model_write(names[index], new_value);
      check_eq(data, old_value, {"read against a write of ", names[index]});
      read_expect(addr_of(names[index]), expected_reg(names[index]), OKAY, {
                  "read after a write of ", names[index]});
    end
    write_ok(addr_of("IRQ_ENABLE"), 32'h0, "disable all");
    model_write("IRQ_ENABLE", 32'h0);
  endtask

  // The same against the acquisition range, where the read and the write wait
  // together for the sequencer port: ACQ_IF, ACQ_BIN_START, ACQ_CODES and a
  // code table word
  task automatic test_acq_same_cycle();
    logic [15:0] addresses[4] = '{16'h3000, 16'h300C, 16'h3018, 16'h3234};
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [1:0] rresp_seen;
    logic [1:0] bresp_seen;
    int unsigned latency_before;
    latency_before = acq_latency_max;
    for (int latency = 0; latency <= 3; latency += 3) begin
      acq_latency_max = latency;
      foreach (addresses[index]) begin
        old_value = acq_mem[addresses[index][11:2]];
        new_value = ~old_value ^ 32'(index);
        write_read_same_cycle(addresses[index], new_value, data, rresp_seen, bresp_seen);
        check_eq(rresp_seen, OKAY, $sformatf("read against a write of %h response",
                                             addresses[index]));
        check_eq(bresp_seen, OKAY, $sformatf("write against a read of %h response",
                                             addresses[index]));
        check_eq(data, old_value, $sformatf("read against a write of %h", addresses[index]));
        read_expect(addresses[index], new_value, OKAY, $sformatf(
                    "read after a write of %h", addresses[index]));
      end
    end
    acq_latency_max = latency_before;
  endtask

  // Core reset in mid-traffic: records streaming, a read in flight, flags set
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    logic [ 1:0] resp;
    expected_records.delete();
    sink_beat = 0;
    held = 0;
    stage_random();
    write_ok(addr_of("IRQ_ENABLE"), 32'h3FFF, "enable all");
    pulse_event(IRQ_LOCK_CHANGE);
    latch_arm(48'h1234_5678_9ABC);
    first_pop = -1;
    meas_run(9000, 6, 1, 40);
    loop_rec_valid = 1'b0;
    check(irq, "irq before the reset");
    arvalid = 1'b1;
    araddr  = addr_of("STG_CARR_IF");
    @(posedge clk);
    #1;
    apply_reset(5);
    expected_records.delete();
    held = 0;
    sink_beat = 0;
    tready = 1'b1;
    cycles(3);
    check(!tvalid, "stream valid after reset");
    tready = 1'b0;
    check_all_regs("after a reset in mid-traffic");
    for (int channel = 0; channel < CHANNELS; channel += 9) begin
      latch_written[channel] = 1'b0;
      check_latch_res(channel, "after a reset in mid-traffic");
    end

    // An access offered in the first cycle after the reset ends is served
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    cycles(3);
    arvalid = 1'b1;
    araddr  = addr_of("ID");
    rst_n   = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    check_eq(rdata, SPEC_ID, "read offered as the reset ends");
    check_eq(rresp, OKAY, "read offered as the reset ends, response");
    @(negedge clk);
    rready = 1'b0;
    model_reset();
  endtask

  // Random register traffic against the model, with unmapped addresses and
  // partial strobes mixed in
  task automatic test_random_traffic(input int operations);
    int index;
    logic [31:0] data;
    logic [1:0] resp;
    logic [3:0] strb;
    logic [15:0] addr;
    int choice;
    for (int operation = 0; operation < operations; operation++) begin
      index  = $urandom_range(regmap.size() - 1);
      choice = $urandom_range(5);
      case (choice)
        0, 1: begin
          if (regmap[index].access == ACC_WO) continue;
          read_expect(regmap[index].addr, expected_reg(regmap[index].name), OKAY, {
                      "random read ", regmap[index].name});
          if (regmap[index].name == "SAMPLE_COUNT_LO") model_count_hi = sp_sample_count[47:32];
        end
        2, 3: begin
          if (regmap[index].access == ACC_WO) continue;
          data = $urandom;
          strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
          axi_write(regmap[index].addr, data, strb, resp);
          check_eq(resp, (strb == 4'hF) ? OKAY : SLVERR, {"random write ", regmap[index].name});
          if (strb == 4'hF) model_write(regmap[index].name, data);
        end
        4: begin
          do addr = 16'($urandom); while (spec_mapped(addr));
          axi_write(addr, $urandom, 4'hF, resp);
          check_eq(resp, SLVERR, $sformatf("random unmapped write %h", addr));
        end
        default: begin
          do addr = 16'($urandom); while (spec_mapped(addr));
          read_expect(addr, 32'h0, SLVERR, $sformatf("random unmapped read %h", addr));
        end
      endcase
    end
  endtask

  // Test sequence
  initial begin
    int seed;
    errors = 0;
    checks = 0;
    cycle = 0;
    commit_pulse_cycles = 0;
    commit_latency_max = 12;
    commit_err_next = 1'b0;
    acq_latency_max = 4;
    acq_reads = 0;
    acq_writes = 0;
    master_delay_max = 2;
    for (int channel = 0; channel < KAP_MAX_CHANNELS; channel++) status_table[channel] = '0;
    build_regmap();
    idle_inputs();

    // The reset falls after time 0, so that flops started from a random state
    // see its edge
    #1;
    rst_n = 1'b0;
    #4;
    apply_reset(6);

    $display("%0t test_header", $time);
    test_header();
    check_all_regs("after reset");
    $display("%0t test_readback", $time);
    test_readback();
    $display("%0t test_slverr", $time);
    test_slverr();
    $display("%0t test_counts", $time);
    test_counts();
    $display("%0t test_irq", $time);
    test_irq();
    $display("%0t test_commit", $time);
    test_commit();
    $display("%0t test_commit_blocks_writes", $time);
    test_commit_blocks_writes();
    $display("%0t test_ch_status", $time);
    test_ch_status();
    $display("%0t test_latch", $time);
    test_latch();
    $display("%0t test_meas", $time);
    test_meas();
    $display("%0t test_acq", $time);
    test_acq();
    master_delay_max = 0;
    $display("%0t test_same_cycle", $time);
    test_same_cycle();
    $display("%0t test_acq_same_cycle", $time);
    test_acq_same_cycle();
    master_delay_max = 3;
    $display("%0t test_random_traffic", $time);
    test_random_traffic(400);
    $display("%0t test_reset_mid_traffic", $time);
    test_reset_mid_traffic();
    $display("%0t test_readback", $time);
    test_readback();

    $display("tb_host: CHANNELS %0d, HAS_GLONASS %0d, HAS_FINE_FREQ %0d: %0d checks, %0d errors",
             CHANNELS, HAS_GLONASS, HAS_FINE_FREQ, checks, errors);
    if (errors != 0) $fatal(1, "tb_host: FAIL");
    $display("tb_host: PASS");
    $finish;
  end

  // Cycle watchdog
  // A full pass takes about 28,000 cycles, so a stall anywhere ends the run
  // well before the runner's wall-clock limit.
  localparam int WATCHDOG_CYCLES = 200_000;
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_host: FAIL, watchdog time-out after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
