// Acquisition unit testbench: front end, sequencer, FFT engines and replicas
module tb_acq;

  parameter HAS_GLONASS = 1;
  parameter HAS_FINE_FREQ = 1;

  localparam CLK_HALF = 1;
  localparam MAX_BLOCKS = 65536;
  localparam RING_WORDS = 5120;
  localparam TIMEOUT = 3_000_000;
  localparam integer ABORT_BOUND = 10_000;
  localparam integer SEARCH_BOUND = 9_000_000;
  localparam integer RING_VALID_LIMIT = 1_000_000;
  localparam integer CYCLES_SLACK = 16;
  localparam integer OPS_CYCLES_MAX = 6_000_000;
  localparam integer CORR_CYCLES_MAX = 500_000;
  localparam integer ZERO_CYCLES_MAX = 500_000;
  localparam integer COLD_CYCLES_MAX = 10_000_000;

  // Register offsets
  localparam [11:0] R_IF = 12'h000;
  localparam [11:0] R_RATE = 12'h004;
  localparam [11:0] R_FE_SHIFT = 12'h008;
  localparam [11:0] R_BIN_START = 12'h00C;
  localparam [11:0] R_BIN_STEP = 12'h010;
  localparam [11:0] R_BIN_COUNT = 12'h014;
  localparam [11:0] R_CODES = 12'h018;
  localparam [11:0] R_NONCOH = 12'h01C;
  localparam [11:0] R_THRESHOLD = 12'h020;
  localparam [11:0] R_OPTIONS = 12'h024;
  localparam [11:0] R_PUSH = 12'h040;
  localparam [11:0] R_ABORT = 12'h044;
  localparam [11:0] R_SAT_CLEAR = 12'h048;
  localparam [11:0] R_STATUS = 12'h050;
  localparam [11:0] R_TAGS = 12'h054;
  localparam [11:0] R_CYCLES = 12'h058;
  localparam [11:0] R_RING_WAIT = 12'h05C;
  localparam [11:0] R_SNAP_TS_LO = 12'h060;
  localparam [11:0] R_SNAP_TS_HI = 12'h064;
  localparam [11:0] R_SNAP_START_LO = 12'h068;
  localparam [11:0] R_SNAP_START_HI = 12'h06C;
  localparam [11:0] R_SNAP_POWER = 12'h070;
  localparam [11:0] R_SNAP_INFO = 12'h074;
  localparam [11:0] R_RES_W0 = 12'h080;
  localparam [11:0] R_RES_POP = 12'h0A0;
  localparam [11:0] R_CORR_INDEX = 12'h0B0;
  localparam [11:0] R_CORR_DATA = 12'h0B4;
  localparam [11:0] R_CORR_INFO = 12'h0B8;
  localparam [11:0] R_TBL = 12'h200;

  reg clk_core = 1'b0;
  reg rst_core_n = 1'b0;
  always #(CLK_HALF) clk_core = !clk_core;

  // Block bus
  reg blk_valid = 1'b0;
  wire blk_ready;
  reg [63:0] blk_data = 64'd0;
  reg [47:0] blk_count = 48'd0;
  reg blk_gap = 1'b0;
  reg blk_gap_unknown = 1'b0;
  reg [3:0] blk_era = 4'd0;
  reg [47:0] count_skip = 48'd0;
  integer gap_request = 0;
  reg [47:0] gap_count = 48'd0;

  // Register port
  reg host_req = 1'b0;
  reg host_we = 1'b0;
  reg [11:0] host_addr = 12'd0;
  reg [31:0] host_wdata = 32'd0;
  wire reg_ack;
  wire [31:0] reg_rdata;
  wire reg_err;
  wire evt_done;
  wire evt_result;
  wire evt_sat;

  // Front end to sequencer
  wire [31:0] fe_if;
  wire [31:0] fe_rate;
  wire [3:0] fe_shift;
  wire ring_hold;
  wire ring_valid;
  wire ring_frozen;
  wire [47:0] snap_ts;
  wire [47:0] snap_start;
  wire [3:0] snap_era;
  wire [29:0] snap_power;
  wire cf_flush;
  wire cf_post;
  wire [3:0] cf_ms;
  wire [31:0] cf_word;
  wire cf_post_ready;
  wire cf_ready;
  wire cf_go;
  wire rot_valid;
  wire signed [16:0] rot_re;
  wire signed [16:0] rot_im;
  wire fine_rd_req;
  wire [12:0] fine_rd_addr;
  wire fine_rd_gnt;
  wire fine_rd_valid;
  wire [63:0] fine_rd_data;

  // Replicas
  wire rep_start;
  wire rep_stop;
  wire rep_mode;
  wire [9:0] rep_g1_poly;
  wire [9:0] rep_g2_poly;
  wire [9:0] rep_g1_init;
  wire [9:0] rep_g2_init;
  wire [9:0] rep_g1_mask;
  wire [9:0] rep_g2_mask;
  wire [9:0] rep_nz_g1_mask;
  wire [9:0] rep_nz_g2_mask;
  wire [10:0] rep_sample;
  wire rep_valid;
  wire rep_ready;
  wire rep_chip;
  wire frep_start;
  wire frep_stop;
  wire frep_mode;
  wire [9:0] frep_g1_poly;
  wire [9:0] frep_g2_poly;
  wire [9:0] frep_g1_init;
  wire [9:0] frep_g2_init;
  wire [9:0] frep_g1_mask;
  wire [9:0] frep_g2_mask;
  wire [9:0] frep_nz_g1_mask;
  wire [9:0] frep_nz_g2_mask;
  wire [10:0] frep_sample;
  wire frep_valid;
  wire frep_ready;
  wire frep_chip;
  wire unused_seek_busy;
  wire unused_seek_done;
  wire [9:0] unused_seek_g1;
  wire [9:0] unused_seek_g2;
  wire [3:0] unused_seek_win;
  wire [2:0] unused_seek_nwin;

  kap_acqfe u_acqfe (
      .clk_core           (clk_core),
      .rst_core_n         (rst_core_n),
      .sp_blk_acq_valid   (blk_valid),
      .acqfe_blk_ready    (blk_ready),
      .sp_blk_data        (blk_data),
      .sp_blk_count       (blk_count),
      .sp_blk_gap         (blk_gap),
      .sp_blk_gap_unknown (blk_gap_unknown),
      .sp_blk_era         (blk_era),
      .acqseq_fe_if       (fe_if),
      .acqseq_fe_rate     (fe_rate),
      .acqseq_fe_shift    (fe_shift),
      .acqseq_ring_hold   (ring_hold),
      .acqfe_ring_valid   (ring_valid),
      .acqfe_ring_frozen  (ring_frozen),
      .acqfe_snap_ts      (snap_ts),
      .acqfe_snap_start   (snap_start),
      .acqfe_snap_era     (snap_era),
      .acqfe_snap_power   (snap_power),
      .acqseq_cf_flush    (cf_flush),
      .acqseq_cf_post     (cf_post),
      .acqseq_cf_ms       (cf_ms),
      .acqseq_cf_word     (cf_word),
      .acqfe_cf_post_ready(cf_post_ready),
      .acqfe_cf_ready     (cf_ready),
      .acqseq_cf_go       (cf_go),
      .acqfe_rot_valid    (rot_valid),
      .acqfe_rot_re       (rot_re),
      .acqfe_rot_im       (rot_im),
      .acqseq_fine_rd_req (fine_rd_req),
      .acqseq_fine_rd_addr(fine_rd_addr),
      .acqfe_fine_rd_gnt  (fine_rd_gnt),
      .acqfe_fine_rd_valid(fine_rd_valid),
      .acqfe_fine_rd_data (fine_rd_data)
  );

  kap_acqseq #(
      .HAS_GLONASS  (HAS_GLONASS),
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) u_acqseq (
      .clk_core              (clk_core),
      .rst_core_n            (rst_core_n),
      .host_acq_req          (host_req),
      .host_acq_we           (host_we),
      .host_acq_addr         (host_addr),
      .host_acq_wdata        (host_wdata),
      .acqseq_reg_ack        (reg_ack),
      .acqseq_reg_rdata      (reg_rdata),
      .acqseq_reg_err        (reg_err),
      .acqseq_evt_done       (evt_done),
      .acqseq_evt_result     (evt_result),
      .acqseq_evt_sat        (evt_sat),
      .acqseq_rep_start      (rep_start),
      .acqseq_rep_stop       (rep_stop),
      .acqseq_rep_mode       (rep_mode),
      .acqseq_rep_g1_poly    (rep_g1_poly),
      .acqseq_rep_g2_poly    (rep_g2_poly),
      .acqseq_rep_g1_init    (rep_g1_init),
      .acqseq_rep_g2_init    (rep_g2_init),
      .acqseq_rep_g1_mask    (rep_g1_mask),
      .acqseq_rep_g2_mask    (rep_g2_mask),
      .acqseq_rep_nz_g1_mask (rep_nz_g1_mask),
      .acqseq_rep_nz_g2_mask (rep_nz_g2_mask),
      .acqseq_rep_sample     (rep_sample),
      .cgen_rep_valid        (rep_valid),
      .acqseq_rep_ready      (rep_ready),
      .cgen_rep_chip         (rep_chip),
      .acqseq_frep_start     (frep_start),
      .acqseq_frep_stop      (frep_stop),
      .acqseq_frep_mode      (frep_mode),
      .acqseq_frep_g1_poly   (frep_g1_poly),
      .acqseq_frep_g2_poly   (frep_g2_poly),
      .acqseq_frep_g1_init   (frep_g1_init),
      .acqseq_frep_g2_init   (frep_g2_init),
      .acqseq_frep_g1_mask   (frep_g1_mask),
      .acqseq_frep_g2_mask   (frep_g2_mask),
      .acqseq_frep_nz_g1_mask(frep_nz_g1_mask),
      .acqseq_frep_nz_g2_mask(frep_nz_g2_mask),
      .acqseq_frep_sample    (frep_sample),
      .cgen_frep_valid       (frep_valid),
      .acqseq_frep_ready     (frep_ready),
      .cgen_frep_chip        (frep_chip),
      .acqseq_fe_if          (fe_if),
      .acqseq_fe_rate        (fe_rate),
      .acqseq_fe_shift       (fe_shift),
      .acqseq_ring_hold      (ring_hold),
      .acqfe_ring_valid      (ring_valid),
      .acqfe_ring_frozen     (ring_frozen),
      .acqfe_snap_ts         (snap_ts),
      .acqfe_snap_start      (snap_start),
      .acqfe_snap_era        (snap_era),
      .acqfe_snap_power      (snap_power),
      .acqseq_cf_flush       (cf_flush),
      .acqseq_cf_post        (cf_post),
      .acqseq_cf_ms          (cf_ms),
      .acqseq_cf_word        (cf_word),
      .acqfe_cf_post_ready   (cf_post_ready),
      .acqfe_cf_ready        (cf_ready),
      .acqseq_cf_go          (cf_go),
      .acqfe_rot_valid       (rot_valid),
      .acqfe_rot_re          (rot_re),
      .acqfe_rot_im          (rot_im),
      .acqseq_fine_rd_req    (fine_rd_req),
      .acqseq_fine_rd_addr   (fine_rd_addr),
      .acqfe_fine_rd_gnt     (fine_rd_gnt),
      .acqfe_fine_rd_valid   (fine_rd_valid),
      .acqfe_fine_rd_data    (fine_rd_data)
  );

  kap_cgen #(
      .HAS_GLONASS  (HAS_GLONASS),
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) u_cgen (
      .clk_core            (clk_core),
      .rst_core_n          (rst_core_n),
      .cgen_seek_start     (1'b0),
      .cgen_seek_mode      (1'b0),
      .cgen_seek_g1_poly   (10'd0),
      .cgen_seek_g2_poly   (10'd0),
      .cgen_seek_g1_init   (10'd0),
      .cgen_seek_g2_init   (10'd0),
      .cgen_seek_g1_mask   (10'd0),
      .cgen_seek_g2_mask   (10'd0),
      .cgen_seek_nz_g1_mask(10'd0),
      .cgen_seek_nz_g2_mask(10'd0),
      .cgen_seek_chip      (10'd0),
      .cgen_seek_busy      (unused_seek_busy),
      .cgen_seek_done      (unused_seek_done),
      .cgen_seek_g1_state  (unused_seek_g1),
      .cgen_seek_g2_state  (unused_seek_g2),
      .cgen_seek_win       (unused_seek_win),
      .cgen_seek_nwin      (unused_seek_nwin),
      .cgen_rep_start      (rep_start),
      .cgen_rep_stop       (rep_stop),
      .cgen_rep_mode       (rep_mode),
      .cgen_rep_g1_poly    (rep_g1_poly),
      .cgen_rep_g2_poly    (rep_g2_poly),
      .cgen_rep_g1_init    (rep_g1_init),
      .cgen_rep_g2_init    (rep_g2_init),
      .cgen_rep_g1_mask    (rep_g1_mask),
      .cgen_rep_g2_mask    (rep_g2_mask),
      .cgen_rep_nz_g1_mask (rep_nz_g1_mask),
      .cgen_rep_nz_g2_mask (rep_nz_g2_mask),
      .cgen_rep_sample     (rep_sample),
      .cgen_rep_valid      (rep_valid),
      .cgen_rep_ready      (rep_ready),
      .cgen_rep_chip       (rep_chip),
      .cgen_frep_start     (frep_start),
      .cgen_frep_stop      (frep_stop),
      .cgen_frep_mode      (frep_mode),
      .cgen_frep_g1_poly   (frep_g1_poly),
      .cgen_frep_g2_poly   (frep_g2_poly),
      .cgen_frep_g1_init   (frep_g1_init),
      .cgen_frep_g2_init   (frep_g2_init),
      .cgen_frep_g1_mask   (frep_g1_mask),
      .cgen_frep_g2_mask   (frep_g2_mask),
      .cgen_frep_nz_g1_mask(frep_nz_g1_mask),
      .cgen_frep_nz_g2_mask(frep_nz_g2_mask),
      .cgen_frep_sample    (frep_sample),
      .cgen_frep_valid     (frep_valid),
      .cgen_frep_ready     (frep_ready),
      .cgen_frep_chip      (frep_chip)
  );

  // Stimulus and settings
  reg [63:0] stim[0:MAX_BLOCKS-1];
  reg [31:0] table_rows[0:4*32-1];
  reg [7:0] table_entry[0:31];
  string stim_path;
  string table_path;
  string out_dir;
  integer blocks;
  integer block_gap;
  integer table_count;
  reg [31:0] if_word;
  reg [31:0] rate_word;
  reg [31:0] bin_start;
  reg [31:0] bin_step;
  integer bin_count;
  integer noncoh;
  integer fine_enable;
  integer failures = 0;

  // Block feed: a block is offered every block_gap cycles and held until taken
  integer fed = 0;
  bit loop_feed = 1'b1;
  integer gap_left = 0;
  integer ready_wait = 0;
  integer ready_wait_max = 0;
  always @(posedge clk_core) begin
    if (rst_core_n) begin
      if (blk_valid && blk_ready) begin
        blk_valid <= 1'b0;
        fed <= fed + 1;
        gap_left <= block_gap - 1;
        if (ready_wait > ready_wait_max) ready_wait_max <= ready_wait;
        ready_wait <= 0;
      end else if (blk_valid) begin
        ready_wait <= ready_wait + 1;
      end else if (gap_left > 0) begin
        gap_left <= gap_left - 1;
      end else if (loop_feed || (fed < blocks)) begin
        // A requested gap marks this block: a known one skips 100 blocks of
        // count, an unknown one advances the era
        blk_valid <= 1'b1;
        blk_data <= stim[fed%blocks];
        blk_gap <= (gap_request == 1);
        blk_gap_unknown <= (gap_request == 2);
        if (gap_request == 2) blk_era <= blk_era + 4'd1;
        if (gap_request == 1) begin
          count_skip <= count_skip + 48'd800;
          blk_count  <= 48'(fed) * 48'd8 + count_skip + 48'd800;
          gap_count  <= 48'(fed) * 48'd8 + count_skip + 48'd800;
        end else begin
          blk_count <= 48'(fed) * 48'd8 + count_skip;
          if (gap_request == 2) gap_count <= 48'(fed) * 48'd8 + count_skip;
        end
        gap_request <= 0;
      end
    end
  end

  // Fine stage at work, to time an abort into it
  wire fine_active;
  generate
    if (HAS_FINE_FREQ != 0) begin : g_fine_probe
      assign fine_active = (u_acqseq.g_fine.u_fine.state != 3'd0);
    end else begin : g_no_fine_probe
      assign fine_active = 1'b0;
    end
  endgenerate

  // Frame issue, abort and completion cycles, to time the aborts
  integer cycle = 0;
  integer last_go_cycle = 0;
  integer abort_pulse_cycle = 0;
  integer done_cycle = 0;
  integer wait_queue_end = 0;
  integer push_cycle = 0;
  integer frozen_cycle = 0;
  reg frozen_last = 1'b0;
  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    frozen_last <= ring_frozen;
    if (ring_frozen && !frozen_last) frozen_cycle <= cycle;
    if (evt_result) push_cycle <= cycle;
    if (u_acqseq.u_ctrl.go_any) last_go_cycle <= cycle;
    if (u_acqseq.abort) abort_pulse_cycle <= cycle;
    if (evt_done) done_cycle <= cycle;
    if (u_acqseq.u_result.acq_wait_queue) wait_queue_end <= cycle + 1;
  end

  // Run watchdog
  integer cycles_max = 0;
  always @(posedge clk_core) begin
    if ((cycles_max > 0) && (cycle >= cycles_max)) begin
      $error("watchdog: run still going after %0d core cycles", cycles_max);
      $finish;
    end
  end

  // Shadow copy of the ring, taken from its write port
  reg [63:0] ring_shadow[0:RING_WORDS-1];
  always @(posedge clk_core) begin
    if (u_acqfe.u_ring.ring_wr_en && !u_acqfe.u_ring.frozen) begin
      ring_shadow[u_acqfe.u_ring.ring_wr_addr] <= u_acqfe.u_ring.ring_wr_data;
    end
  end

  // Final sums of every bin, as they are written
  integer sums_fd;
  always @(posedge clk_core) begin
    if (sums_fd != 0 && u_acqseq.u_ncoh.valid_s4 && u_acqseq.u_ncoh.last_ms_s4) begin
      $fwrite(sums_fd, "%0d %0d %0d %0d\n", u_acqseq.u_ncoh.bin_tag[44:40],
              u_acqseq.u_ncoh.bin_tag[7:3], u_acqseq.u_ncoh.index_s4, u_acqseq.u_ncoh.sum_s4);
    end
  end

  // Register access
  task automatic reg_access(input bit we, input [11:0] addr, input [31:0] wdata,
                            output [31:0] rdata, output bit err);
    integer waited;
    @(posedge clk_core);
    host_req <= 1'b1;
    host_we <= we;
    host_addr <= addr;
    host_wdata <= wdata;
    @(posedge clk_core);
    host_req <= 1'b0;
    waited = 0;
    while (!reg_ack) begin
      @(posedge clk_core);
      waited = waited + 1;
      if (waited > 1000) begin
        $error("register access to %03x not acknowledged", addr);
        $finish;
      end
    end
    rdata = reg_rdata;
    err   = reg_err;
  endtask

  task automatic reg_write(input [11:0] addr, input [31:0] wdata, input bit expect_err);
    reg [31:0] rdata;
    bit err;
    reg_access(1'b1, addr, wdata, rdata, err);
    if (err !== expect_err) begin
      $error("write %03x: response %0d, expected %0d", addr, err, expect_err);
      failures = failures + 1;
    end
  endtask

  task automatic reg_read(input [11:0] addr, output [31:0] rdata);
    bit err;
    reg_access(1'b0, addr, 32'd0, rdata, err);
    if (err) begin
      $error("read %03x: SLVERR", addr);
      failures = failures + 1;
    end
  endtask

  task automatic expect_value(input string what, input [31:0] got, input [31:0] want);
    if (got !== want) begin
      $error("%s: %08x, expected %08x", what, got, want);
      failures = failures + 1;
    end else begin
      $display("PASS %s = %08x", what, got);
    end
  endtask

  task automatic wait_done(input integer limit);
    integer waited;
    waited = 0;
    while (!evt_done) begin
      @(posedge clk_core);
      waited = waited + 1;
      if (waited > limit) begin
        $error("request did not complete within %0d cycles", limit);
        $finish;
      end
    end
  endtask

  // Test state
  integer fd;
  integer k;
  integer w;
  reg [31:0] value;
  reg [31:0] status;
  reg [31:0] words[0:7];
  reg [31:0] codes_mask;
  integer results;
  reg [63:0] snap_word;
  reg signed [7:0] snap_i;
  reg signed [7:0] snap_q;
  string test_name;
  integer done_seen = 0;
  integer result_seen = 0;

  integer fine_starts = 0;

  always @(posedge clk_core) begin
    if (rst_core_n && evt_done) done_seen <= done_seen + 1;
    if (rst_core_n && evt_result) result_seen <= result_seen + 1;
    if (rst_core_n && u_acqseq.u_result.acq_fine_start) fine_starts <= fine_starts + 1;
  end

  task automatic wait_done_count(input integer count, input integer limit, input string what);
    integer waited;
    waited = 0;
    while (done_seen < count) begin
      @(posedge clk_core);
      waited = waited + 1;
      if (waited > limit) begin
        $error("%s: ACQ_DONE %0d not seen within %0d cycles", what, count, limit);
        $finish;
      end
    end
  endtask

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      $error("FAIL %s", what);
      failures = failures + 1;
    end else begin
      $display("PASS %s", what);
    end
  endtask

  task automatic load_table();
    fd = $fopen(table_path, "r");
    codes_mask = 32'd0;
    table_count = 0;
    while ($fscanf(
        fd,
        "%h %h %h %h %h",
        table_entry[table_count],
        table_rows[4*table_count],
        table_rows[4*table_count+1],
        table_rows[4*table_count+2],
        table_rows[4*table_count+3]
    ) == 5) begin
      for (k = 0; k < 4; k = k + 1) begin
        reg_write(R_TBL + 12'(16 * table_entry[table_count]) + 12'(4 * k),
                  table_rows[4*table_count+k], 1'b0);
      end
      codes_mask[table_entry[table_count]] = 1'b1;
      table_count = table_count + 1;
    end
    $fclose(fd);
  endtask

  task automatic settings(input [31:0] codes, input integer bin_number, input integer ms,
                          input integer fine, input integer reuse);
    reg_write(R_IF, if_word, 1'b0);
    reg_write(R_RATE, rate_word, 1'b0);
    reg_write(R_BIN_START, bin_start, 1'b0);
    reg_write(R_BIN_STEP, bin_step, 1'b0);
    reg_write(R_BIN_COUNT, bin_number, 1'b0);
    reg_write(R_NONCOH, ms, 1'b0);
    reg_write(R_OPTIONS, {30'd0, reuse[0], fine[0]}, 1'b0);
    reg_write(R_CODES, codes, 1'b0);
  endtask

  task automatic read_result(output bit valid);
    reg_read(R_RES_W0, words[0]);
    valid = words[0][0];
    for (w = 1; w < 8; w = w + 1) reg_read(R_RES_W0 + 12'(4 * w), words[w]);
  endtask

  task automatic wait_status(input integer bit_index, input bit level, input integer limit);
    integer waited;
    waited = 0;
    reg_read(R_STATUS, status);
    while (status[bit_index] !== level) begin
      repeat (50) @(posedge clk_core);
      waited = waited + 50;
      if (waited % 200000 == 0) $display("waiting: status %08x", status);
      if (waited > limit) begin
        $error("status bit %0d did not reach %0d within %0d cycles", bit_index, level, limit);
        $finish;
      end
      reg_read(R_STATUS, status);
    end
  endtask

  task automatic dump_outputs();
    fd = $fopen({out_dir, "/regs.txt"}, "w");
    reg_read(R_SNAP_TS_LO, value);
    w = value;
    reg_read(R_SNAP_TS_HI, value);
    $fdisplay(fd, "SNAP_TS %h", {value[15:0], w[31:0]});
    reg_read(R_SNAP_START_LO, value);
    w = value;
    reg_read(R_SNAP_START_HI, value);
    $fdisplay(fd, "SNAP_START %h", {value[15:0], w[31:0]});
    reg_read(R_SNAP_POWER, value);
    $fdisplay(fd, "SNAP_POWER %h", value);
    reg_read(R_SNAP_INFO, value);
    $fdisplay(fd, "SNAP_EF %h", value[12:8]);
    reg_read(R_FE_SHIFT, value);
    $fdisplay(fd, "FE_SHIFT %h", value);
    reg_read(R_CYCLES, value);
    $fdisplay(fd, "CYCLES %h", value);
    reg_read(R_RING_WAIT, value);
    $fdisplay(fd, "RING_WAIT %h", value);
    $fclose(fd);

    // Snapshot in order from its first sample
    fd = $fopen({out_dir, "/snap.txt"}, "w");
    for (k = 0; k < RING_WORDS; k = k + 1) begin
      snap_word = ring_shadow[(k+u_acqfe.u_ring.snap_seg*128)%RING_WORDS];
      for (w = 0; w < 4; w = w + 1) begin
        snap_i = snap_word[16*w+:8];
        snap_q = snap_word[16*w+8+:8];
        $fdisplay(fd, "%0d %0d", snap_i, snap_q);
      end
    end
    $fclose(fd);

    // Published sums of the last code
    fd = $fopen({out_dir, "/published.txt"}, "w");
    reg_write(R_CORR_INDEX, 32'd0, 1'b0);
    for (k = 0; k < 2048; k = k + 1) begin
      // A write in mid-readout must not move the index
      if (k == 1000) reg_write(R_CORR_DATA, 32'h1234_5678, 1'b0);
      reg_read(R_CORR_DATA, value);
      $fdisplay(fd, "%0d", value);
    end
    $fclose(fd);

    // Results
    fd = $fopen({out_dir, "/results.txt"}, "w");
    results = 0;
    reg_read(R_RES_W0, words[0]);
    while (words[0][0]) begin
      for (w = 1; w < 8; w = w + 1) reg_read(R_RES_W0 + 12'(4 * w), words[w]);
      $fdisplay(fd, "%h %h %h %h %h %h %h %h", words[0], words[1], words[2], words[3], words[4],
                words[5], words[6], words[7]);
      reg_write(R_RES_POP, 32'd0, 1'b0);
      results = results + 1;
      reg_read(R_RES_W0, words[0]);
    end
    $fclose(fd);
  endtask

  // Correlation against NumPy: one request, its outputs dumped for the script
  task automatic test_corr();
    integer accepted;
    integer counted;
    reg [31:0] ring_wait;

    load_table();
    settings(32'd0, bin_count, noncoh, fine_enable, 0);
    reg_write(R_PUSH, 32'd0, 1'b1);
    reg_write(R_CODES, codes_mask, 1'b0);
    reg_write(R_PUSH, 32'd0, 1'b0);
    accepted = cycle;
    reg_read(R_TAGS, value);
    expect_value("tag of the first push", value[7:0], 32'd1);
    reg_write(R_TBL + 12'(16 * table_entry[0]) + 12'h4, 32'h0, 1'b1);
    wait_done(TIMEOUT);
    reg_read(R_STATUS, status);
    expect_value("not aborted", {31'd0, status[5]}, 32'd0);

    // Request length against our own count from the push to ACQ_DONE. The
    // slack covers the register round trip on either end.
    reg_read(R_CYCLES, value);
    reg_read(R_RING_WAIT, ring_wait);
    counted = done_cycle - accepted;
    $display("ACQ_CYCLES %0d, ACQ_RING_WAIT %0d; counted %0d and %0d", value, ring_wait, counted,
             frozen_cycle - accepted);
    check((value <= counted + CYCLES_SLACK) && (value + CYCLES_SLACK >= counted),
          "ACQ_CYCLES counts the request's cycles");
    check((ring_wait <= frozen_cycle - accepted + CYCLES_SLACK) &&
          (ring_wait + CYCLES_SLACK >= frozen_cycle - accepted),
          "ACQ_RING_WAIT counts the wait for the ring");
    dump_outputs();
    expect_value("one result per code", results, table_count);
  endtask

  // A snapshot without energy: every sum is 0, so PEAK and SECOND are 0 and
  // no code may be detected or handed to the fine stage
  task automatic test_zero();
    bit valid;

    load_table();
    reg_read(R_THRESHOLD, value);
    check(value == 32'h01CD, "ACQ_THRESHOLD at its reset value 0x01CD");
    settings(codes_mask, bin_count, noncoh, fine_enable, 0);
    reg_write(R_PUSH, 32'd0, 1'b0);
    wait_done(TIMEOUT);
    reg_read(R_STATUS, status);
    check(!status[5], "the request completed normally");
    reg_read(R_SNAP_POWER, value);
    check(value == 32'd0, "the snapshot has no energy");

    fd = $fopen({out_dir, "/results.txt"}, "w");
    results = 0;
    read_result(valid);
    while (valid) begin
      $fdisplay(fd, "%h %h %h %h %h %h %h %h", words[0], words[1], words[2], words[3], words[4],
                words[5], words[6], words[7]);
      check((words[5] == 32'd0) && (words[6] == 32'd0), $sformatf(
            "code %0d: PEAK 0 and SECOND 0", words[0][12:8]));
      check(!words[0][1], $sformatf("code %0d: DETECTED 0", words[0][12:8]));
      check(!words[0][2], $sformatf("code %0d: FINE 0", words[0][12:8]));
      check((words[4] == bin_start + 32'(words[0][20:16]) * bin_step) && (words[7][23:16] == 8'd0),
            $sformatf("code %0d: Doppler is the bin word, fine bin 0", words[0][12:8]));
      reg_write(R_RES_POP, 32'd0, 1'b0);
      results = results + 1;
      read_result(valid);
    end
    $fclose(fd);
    check(results == table_count, $sformatf("one result per code (%0d)", results));
    check(fine_starts == 0, $sformatf("the fine stage never started (%0d starts)", fine_starts));
  endtask

  // Cold search from a valid ring: the cycle budget, then the NumPy check
  task automatic test_cold();
    load_table();
    settings(codes_mask, bin_count, noncoh, fine_enable, 0);
    wait_status(1, 1'b1, RING_VALID_LIMIT);
    reg_write(R_PUSH, 32'd0, 1'b0);
    wait_done(SEARCH_BOUND);
    reg_read(R_CYCLES, value);
    $display("cold search: %0d cycles from the request, %0d of them waiting for the ring", value,
             u_acqseq.u_ctrl.acq_ring_wait);
    check(value <= 32'd9_000_000, "cold search within 9,000,000 cycles");
    $display("capture before the first search: 10 ms of samples");
    dump_outputs();
    expect_value("one result per code", results, table_count);
  endtask

  // Queues, abort, reuse and register errors, checked against the specification
  task automatic test_ops();
    bit err;
    bit valid;
    reg [47:0] ts_first;
    integer tags_seen;
    integer pushed_before;
    integer abort_cycle;
    integer entry0;

    load_table();
    entry0 = table_entry[0];

    // Nothing running: abort does nothing; unmapped and write-only accesses
    reg_write(R_ABORT, 32'd0, 1'b0);
    repeat (20) @(posedge clk_core);
    check(done_seen == 0, "abort with no request running has no effect");
    reg_access(1'b0, 12'h0FC, 32'd0, value, err);
    check(err && (value == 32'd0), "unmapped read gets SLVERR and 0");
    reg_access(1'b1, 12'h0FC, 32'd5, value, err);
    check(err, "unmapped write gets SLVERR");
    reg_access(1'b0, R_PUSH, 32'd0, value, err);
    check(!err && (value == 32'd0), "write-only register reads 0");
    reg_access(1'b1, R_STATUS, 32'hFFFF_FFFF, value, err);
    check(!err, "write to a read-only register is ignored with OKAY");
    reg_read(R_FE_SHIFT, value);
    check(value == 32'd5, "ACQ_FE_SHIFT resets to 5");
    reg_read(R_THRESHOLD, value);
    check(value == 32'h01CD, "ACQ_THRESHOLD resets to 0x01CD");
    reg_write(R_THRESHOLD, 32'hFFFF_0200, 1'b0);
    reg_read(R_THRESHOLD, value);
    check(value == 32'h0200, "ACQ_THRESHOLD keeps its 16 bits");
    reg_write(R_THRESHOLD, 32'h01CD, 1'b0);
    reg_read(R_CORR_INFO, value);
    check(value == 32'd0, "no published sums after reset");
    reg_read(R_CORR_DATA, value);
    check(value == 32'd0, "published sums read 0 while not valid");

    // Writes to read-only registers answer OKAY and change nothing, writes to
    // unmapped words answer SLVERR
    reg_write(R_CORR_INDEX, 32'd7, 1'b0);
    reg_write(R_CORR_DATA, 32'h1234_5678, 1'b0);
    reg_read(R_CORR_INDEX, value);
    check(value == 32'd7, "a write to ACQ_CORR_DATA leaves the index");
    reg_read(R_CORR_DATA, value);
    reg_read(R_CORR_INDEX, value);
    check(value == 32'd8, "a read of ACQ_CORR_DATA after the write advances the index");
    for (k = 0; k < 10; k = k + 1) begin
      reg_write(R_STATUS + 12'(4 * k), 32'h1234_5678, 1'b0);
    end
    for (k = 0; k < 8; k = k + 1) begin
      reg_write(R_RES_W0 + 12'(4 * k), 32'h1234_5678, 1'b0);
    end
    reg_write(R_CORR_INFO, 32'h1234_5678, 1'b0);
    reg_read(R_CORR_INFO, value);
    check(value == 32'd0, "a write to ACQ_CORR_INFO changes nothing");
    reg_write(12'h028, 32'h1234_5678, 1'b1);
    reg_write(12'h04C, 32'h1234_5678, 1'b1);
    reg_write(12'h0A4, 32'h1234_5678, 1'b1);
    reg_write(12'h0BC, 32'h1234_5678, 1'b1);
    reg_write(12'h400, 32'h1234_5678, 1'b1);
    reg_write(R_CORR_INDEX, 32'd0, 1'b0);
    reg_read(R_TBL + 12'(16 * entry0) + 12'h4, value);
    check(value == table_rows[4*0+1], "code table POLY reads back");
    reg_read(R_TBL + 12'(16 * entry0) + 12'h8, value);
    check(value == table_rows[4*0+2], "code table INIT reads back");
    reg_read(R_TBL + 12'(16 * entry0) + 12'hC, value);
    check(value == table_rows[4*0+3], "code table TAPS reads back");
    reg_read(R_TBL + 12'h0F4, value);
    check(value == 32'd0, "an unwritten table entry reads 0");
    reg_write(R_SAT_CLEAR, 32'd0, 1'b0);

    // Code mode 1 exists only with GLONASS
    reg_write(R_TBL + 12'h1F0, 32'd1, HAS_GLONASS == 0);
    reg_access(1'b0, R_TBL + 12'h1F0, 32'd0, value, err);
    check(!err && (value == ((HAS_GLONASS != 0) ? 32'd1 : 32'd0)), "code mode 1 follows the build");
    reg_write(R_TBL + 12'h1F0, 32'd0, 1'b0);
    reg_read(R_OPTIONS, value);
    check(value[0] == (HAS_FINE_FREQ != 0), "FINE resets to the build's option");

    // Pushes with settings out of range
    settings(codes_mask, 0, 1, 0, 0);
    reg_write(R_PUSH, 32'd0, 1'b1);
    settings(codes_mask, 33, 1, 0, 0);
    reg_write(R_PUSH, 32'd0, 1'b1);
    settings(codes_mask, 1, 0, 0, 0);
    reg_write(R_PUSH, 32'd0, 1'b1);
    settings(codes_mask, 1, 11, 0, 0);
    reg_write(R_PUSH, 32'd0, 1'b1);
    settings(32'd0, 1, 1, 0, 0);
    reg_write(R_PUSH, 32'd0, 1'b1);
    settings(codes_mask, 1, 1, 0, 0);
    reg_write(R_RATE, 32'h03FF_FFFF, 1'b0);
    reg_write(R_PUSH, 32'd0, 1'b1);
    reg_read(R_TAGS, value);
    check(value[7:0] == 8'd0, "refused pushes take no tag");

    // A waits for the ring with four requests queued behind it
    settings(codes_mask, 5, 2, 1, 0);
    reg_write(R_PUSH, 32'd0, 1'b0);
    settings(32'd1 << entry0, 1, 1, 1, 0);
    reg_write(R_PUSH, 32'd0, 1'b0);
    settings(32'd1 << entry0, 1, 1, 1, 1);
    reg_write(R_PUSH, 32'd0, 1'b0);
    reg_write(R_PUSH, 32'd0, 1'b0);
    reg_write(R_PUSH, 32'd0, 1'b0);
    reg_read(R_STATUS, status);
    check(status[10:8] == 3'd4, "four requests wait beside the running one");
    check(status[3] == 1'b1, "the running request waits for the ring");
    reg_write(R_PUSH, 32'd0, 1'b1);
    reg_read(R_TAGS, value);
    check(value[7:0] == 8'd5, "a push to the full queue takes no tag");
    check(value[15:8] == 8'd1, "the first request is running");

    // Abort ends the wait for the ring at once
    abort_cycle = $time;
    reg_write(R_ABORT, 32'd0, 1'b0);
    wait_done_count(1, ABORT_BOUND, "abort of a wait for the ring");
    check(($time - abort_cycle) < 100, "abort of a wait for the ring completes at once");
    $display("FIGURE abort of a wait for the ring: done %0d cycles",
             done_cycle - abort_pulse_cycle);
    check((done_cycle - abort_pulse_cycle) <= 4, "abort of a wait for the ring within 4 cycles");
    reg_read(R_STATUS, status);
    check(status[5] == 1'b1, "the aborted request reports ABORTED");
    reg_read(R_TAGS, value);
    check(value[23:16] == 8'd1, "the aborted request is the last completed");
    check(result_seen == 0, "the aborted request pushed no result");

    // A gap of unknown length restarts the ring and advances the era
    gap_request = 2;
    while (gap_request != 0) @(posedge clk_core);

    // The queued requests run in turn; the REUSE ones keep the snapshot
    wait_done_count(5, TIMEOUT, "queued requests");
    reg_read(R_SNAP_START_LO, value);
    check(value == gap_count[31:0], "the ring restarted at the gap");
    reg_read(R_SNAP_INFO, value);
    check((value[3:0] == 4'd1) && value[16], "the snapshot carries the new era");
    reg_read(R_STATUS, status);
    check(status[5] == 1'b0, "the queued requests completed normally");
    check(status[21:16] == 6'd4, "one result per queued request");
    reg_read(R_RING_WAIT, value);
    check(value == 32'd0, "a reused snapshot needs no wait");
    for (k = 0; k < 4; k = k + 1) begin
      read_result(valid);
      check(valid && (words[0][31:24] == 8'(k + 2)) && (words[0][12:8] == 5'(entry0)), $sformatf(
            "result %0d carries its request's tag and code", k));
      check(words[0][7:4] == 4'd1, "the result carries the snapshot's era");
      if (k == 0) ts_first = {words[2][15:0], words[1]};
      else check({words[2][15:0], words[1]} == ts_first, "reused snapshot keeps T_s");
      if (k < 3) reg_write(R_RES_POP, 32'd0, 1'b0);
    end

    // The sequencer waits for room in a full result queue: one entry is left
    // in it, so the 32nd code of this request finds the queue full
    settings(32'hFFFF_FFFF, 1, 1, 0, 0);
    reg_write(R_PUSH, 32'd0, 1'b0);
    wait_status(4, 1'b1, TIMEOUT);
    reg_read(R_STATUS, status);
    check(status[21:16] == 6'd32, "the result queue holds 32 entries");
    reg_write(R_TBL + 12'h054, 32'h0, 1'b1);
    repeat (5000) @(posedge clk_core);
    reg_read(R_STATUS, status);
    check(status[4] && status[0] && (done_seen == 5), "the request waits while the queue is full");
    read_result(valid);
    check(valid && (words[0][31:24] == 8'd5), "the oldest entry is still at the head");
    reg_write(R_RES_POP, 32'd0, 1'b0);
    tags_seen = 0;
    while (tags_seen < 32) begin
      read_result(valid);
      if (valid) begin
        check((words[0][12:8] == 5'(tags_seen)) && (words[0][31:24] == 8'd6), $sformatf(
              "full-queue result %0d in code order", tags_seen));
        reg_write(R_RES_POP, 32'd0, 1'b0);
        tags_seen = tags_seen + 1;
      end else begin
        repeat (100) @(posedge clk_core);
      end
    end
    wait_done_count(6, TIMEOUT, "request behind a full queue");
    read_result(valid);
    check(!valid && (words[1] == 32'd0), "an empty result queue reads VALID 0 and zeros");
    reg_write(R_RES_POP, 32'd0, 1'b0);
    reg_write(R_TBL + 12'h054, 32'h0, 1'b0);

    // A known gap restarts the ring too, at the block after it
    gap_request = 1;
    while (gap_request != 0) @(posedge clk_core);

    // Abort in mid-search, while the fine stage works on the first code, with a
    // request queued behind it
    settings(codes_mask, 5, 2, 1, 0);
    reg_write(R_PUSH, 32'd0, 1'b0);
    settings(32'd1 << entry0, 1, 1, 0, 1);
    reg_write(R_PUSH, 32'd0, 1'b0);
    wait_status(3, 1'b0, TIMEOUT);
    reg_read(R_SNAP_START_LO, value);
    check(value == gap_count[31:0], "the ring restarted at the known gap");
    if (HAS_FINE_FREQ != 0) begin
      while (!fine_active) @(posedge clk_core);
    end else begin
      repeat (30000) @(posedge clk_core);
    end
    reg_read(R_STATUS, status);
    check(status[0] && !status[3], "the request is searching");
    reg_read(R_SNAP_TS_LO, value);
    ts_first[31:0] = value;
    reg_read(R_SNAP_TS_HI, value);
    ts_first[47:32] = value[15:0];
    abort_cycle = $time;
    reg_write(R_ABORT, 32'd0, 1'b0);
    pushed_before = result_seen;
    wait_done_count(7, ABORT_BOUND, "abort in mid-search");
    $display("abort in mid-search completed after %0d cycles", ($time - abort_cycle) / 2);
    reg_read(R_STATUS, status);
    check(status[5] == 1'b1, "mid-search abort reports ABORTED");
    wait_done_count(8, TIMEOUT, "request queued behind the abort");
    check(result_seen == pushed_before + 1, "only the queued request pushed after the abort");
    while (1) begin
      read_result(valid);
      if (!valid) break;
      if (words[0][31:24] == 8'd8) begin
        check({words[2][15:0], words[1]} == ts_first,
              "the queued request reuses the aborted request's snapshot");
      end
      reg_write(R_RES_POP, 32'd0, 1'b0);
    end
    reg_read(R_TAGS, value);
    check(value[23:16] == 8'd8, "the queued request completed last");
    reg_read(R_RING_WAIT, value);
    check(value == 32'd0, "the reused snapshot after an abort needs no wait");
    test_abort_waits();
  endtask

  // Aborts of waits for room and of a search in mid-frame. The figures count
  // cycles from the abort pulse to ACQ_DONE, and from the last frame issued.
  task automatic test_abort_waits();
    bit valid;
    integer entry0;
    integer dones;
    integer pushed_at_abort;
    integer drain;
    integer taken;
    integer offset;
    integer saw_before;
    integer saw_same;

    entry0 = table_entry[0];

    // X fills the queue, Y waits for room with its second code in flight,
    // and W and V wait behind Y
    dones  = done_seen;
    settings(32'hFFFF_FFFF, 1, 1, 0, 1);
    reg_write(R_PUSH, 32'd0, 1'b0);
    settings(32'd3, 1, 1, 0, 1);
    reg_write(R_PUSH, 32'd0, 1'b0);
    settings(32'd1, 1, 1, 0, 1);
    reg_write(R_PUSH, 32'd0, 1'b0);
    reg_write(R_PUSH, 32'd0, 1'b0);
    while (!u_acqseq.u_result.acq_wait_queue) @(posedge clk_core);
    reg_read(R_TAGS, value);
    check(value[15:8] == 8'd10, "the second request waits for room");
    check(u_acqseq.u_ctrl.in_flight != 4'd0, "a frame of its next code is in the engines");
    reg_write(R_ABORT, 32'd0, 1'b0);
    pushed_at_abort = result_seen;
    wait_done_count(dones + 2, ABORT_BOUND, "abort of a wait for room");
    drain = done_cycle - last_go_cycle;
    $display("FIGURE abort of a wait for room: wait ends %0d, done %0d, last issue %0d cycles",
             wait_queue_end - abort_pulse_cycle, done_cycle - abort_pulse_cycle, drain);
    check((done_cycle - abort_pulse_cycle) <= ABORT_BOUND, "abort of a wait for room within bound");
    check((wait_queue_end - abort_pulse_cycle) <= 2, "the wait for room ends at once");

    // The code in flight closes after the abort, and its result must not wait for room
    repeat (200) @(posedge clk_core);
    reg_read(R_STATUS, status);
    check(status[5] && !status[4] && (status[21:16] == 6'd32),
          "aborted while waiting for room: ABORTED, no wait, 32 results");
    reg_read(R_TAGS, value);
    check(value[23:16] == 8'd10, "the request waiting for room completed as aborted");
    check(value[15:8] == 8'd11, "the queued request starts after the abort");

    // W waits for room with nothing left in the engines
    while (!u_acqseq.u_result.acq_wait_queue || (u_acqseq.u_ctrl.in_flight != 4'd0)) begin
      @(posedge clk_core);
    end
    reg_write(R_ABORT, 32'd0, 1'b0);
    wait_done_count(dones + 3, ABORT_BOUND, "abort with the engines empty");
    $display("FIGURE abort of a wait for room, engines empty: done %0d cycles",
             done_cycle - abort_pulse_cycle);
    check((done_cycle - abort_pulse_cycle) <= 4, "abort of a wait for room alone within 4 cycles");
    reg_read(R_STATUS, status);
    check(status[5] && !status[4] && (status[21:16] == 6'd32), "the third request aborted too");
    reg_read(R_TAGS, value);
    check((value[23:16] == 8'd11) && (value[15:8] == 8'd12), "the last queued request starts");
    repeat (20000) @(posedge clk_core);
    check(result_seen == pushed_at_abort, "no result pushed after the aborts");

    // The last request's result follows the 32 of the first request
    taken = 0;
    while (taken < 33) begin
      read_result(valid);
      if (valid) begin
        check(words[0][31:24] == ((taken < 32) ? 8'd9 : 8'd12), $sformatf(
              "result %0d after the aborted waits belongs to its request", taken));
        reg_write(R_RES_POP, 32'd0, 1'b0);
        taken = taken + 1;
      end else if (done_seen < dones + 4) begin
        repeat (100) @(posedge clk_core);
      end else begin
        break;
      end
    end
    check(taken == 33, "33 results after the aborted waits");
    wait_done_count(dones + 4, TIMEOUT, "last queued request");
    reg_read(R_STATUS, status);
    check(!status[5] && !status[0], "the last queued request completed normally");

    // Abort landing just after the last frame of a code is issued, the longest drain
    settings(32'd1 << entry0, 1, 2, 0, 1);
    reg_write(R_PUSH, 32'd0, 1'b0);
    @(posedge u_acqseq.u_ctrl.go_corr);
    while (u_acqseq.u_ctrl.slot_left != 12'd3) @(posedge clk_core);
    reg_write(R_ABORT, 32'd0, 1'b0);
    pushed_at_abort = result_seen;
    wait_done_count(dones + 5, ABORT_BOUND, "abort in mid-frame");
    drain = done_cycle - last_go_cycle;
    $display("FIGURE abort in mid-frame: done %0d, last issue %0d cycles",
             done_cycle - abort_pulse_cycle, drain);
    check((done_cycle - abort_pulse_cycle) <= ABORT_BOUND, "abort in mid-frame within bound");
    reg_read(R_STATUS, status);
    check(status[5] && !status[0], "the mid-frame abort reports ABORTED");
    repeat (2000) @(posedge clk_core);
    check(result_seen == pushed_at_abort, "no result pushed after the mid-frame abort");

    // Abort swept across the push of a request's only result. An abort acting
    // before the push discards it, one in the push cycle or later has no effect.
    saw_before = 0;
    saw_same   = 0;
    for (offset = 12; offset <= 20; offset = offset + 1) begin
      settings(32'd1 << entry0, 1, 1, 0, 1);
      pushed_at_abort = result_seen;
      reg_write(R_PUSH, 32'd0, 1'b0);
      while (u_acqseq.u_result.state != 3'd2) @(posedge clk_core);
      repeat (offset) @(posedge clk_core);
      reg_write(R_ABORT, 32'd0, 1'b0);
      wait_done_count(dones + 6 + (offset - 12), ABORT_BOUND, "abort across the push");
      repeat (200) @(posedge clk_core);
      reg_read(R_STATUS, status);
      if (result_seen != pushed_at_abort) begin
        check((abort_pulse_cycle >= push_cycle) && !status[5], $sformatf(
              "abort %0d cycles after the push: result kept, not aborted",
              abort_pulse_cycle - push_cycle
              ));
        if (abort_pulse_cycle == push_cycle) saw_same = saw_same + 1;
        reg_write(R_RES_POP, 32'd0, 1'b0);
      end else begin
        check(status[5], "abort before the push: no result, aborted");
        saw_before = saw_before + 1;
      end
    end
    check((saw_before > 0) && (saw_same > 0),
          "the sweep hit the push cycle and the cycles before it");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "corr";
    if (!$value$plusargs("STIM=%s", stim_path)) stim_path = "stim.hex";
    if (!$value$plusargs("TABLE=%s", table_path)) table_path = "table.hex";
    if (!$value$plusargs("OUT=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("BLOCKS=%d", blocks)) blocks = 22000;
    if (!$value$plusargs("GAP=%d", block_gap)) block_gap = 10;
    if (!$value$plusargs("IF_WORD=%h", if_word)) if_word = 32'd0;
    if (!$value$plusargs("RATE=%h", rate_word)) rate_word = 32'h20C4_9BA6;
    if (!$value$plusargs("BIN_START=%h", bin_start)) bin_start = 32'd0;
    if (!$value$plusargs("BIN_STEP=%h", bin_step)) bin_step = 32'h0010_0000;
    if (!$value$plusargs("BINS=%d", bin_count)) bin_count = 5;
    if (!$value$plusargs("NONCOH=%d", noncoh)) noncoh = 2;
    if (!$value$plusargs("FINE=%d", fine_enable)) fine_enable = 1;
    $readmemh(stim_path, stim);
    sums_fd = $fopen({out_dir, "/sums.txt"}, "w");

    // Reset
    repeat (5) @(posedge clk_core);
    rst_core_n <= 1'b1;
    repeat (3) @(posedge clk_core);

    case (test_name)
      "corr", "acq_corr": cycles_max = CORR_CYCLES_MAX;
      "cold", "acq_cold": cycles_max = COLD_CYCLES_MAX;
      "ops", "acq_ops": cycles_max = OPS_CYCLES_MAX;
      "zero", "acq_zero": cycles_max = ZERO_CYCLES_MAX;
      default: cycles_max = 0;
    endcase

    case (test_name)
      "corr", "acq_corr": test_corr();
      "cold", "acq_cold": test_cold();
      "ops", "acq_ops":   test_ops();
      "zero", "acq_zero": test_zero();
      default: begin
        $error("unknown test %s", test_name);
        failures = failures + 1;
      end
    endcase

    $fclose(sums_fd);
    sums_fd = 0;
    $display("block intake: longest wait for ready %0d cycles", ready_wait_max);
    $display("core cycles: %0d of at most %0d", cycle, cycles_max);
    check(ready_wait_max <= 8, "every block taken within 8 cycles");
    if (failures == 0) $display("TB PASS %s", test_name);
    else $error("TB FAIL %s: %0d failures", test_name, failures);
    $finish;
  end

endmodule
