// Top-level testbench of kap_bbp

`timescale 1ps / 1ps

module tb_top #(
    parameter int CHANNELS = 64,
    parameter int HAS_GLONASS = 1,
    parameter int HAS_FINE_FREQ = 1
);

  import kap_tb_pkg::*;

  // Clocks; the core clock can be stopped (low) to fill the sample FIFO
  logic clk_core = 1'b0;
  logic clk_sample = 1'b0;
  longint core_half = 1250;
  longint sample_half = 15625;
  bit core_paused = 1'b0;

  initial begin
    forever begin
      #(core_half) clk_core = 1'b1;
      #(core_half) clk_core = 1'b0;
      while (core_paused) #(core_half);
    end
  end

  // Offset so that the two clocks never share an edge; the sample clock can be
  // stopped (low)
  bit sample_clock_stopped = 1'b0;

  initial begin
    #777;
    forever begin
      #(sample_half) clk_sample = 1'b1;
      #(sample_half) clk_sample = 1'b0;
      while (sample_clock_stopped) #(sample_half);
    end
  end

  // Resets start high and fall just after time 0, so asynchronous resets see an edge
  logic rst_core_n = 1'b1;
  logic rst_sample_n = 1'b1;

  // DUT
  logic sample_valid = 1'b0;
  logic [3:0] sample_i = '0;
  logic [3:0] sample_q = '0;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  logic [63:0] m_axis_tdata;
  logic m_axis_tlast;
  logic irq;

  kap_tb_if bus (.clk_core(clk_core));

  assign bus.rst_core_n = rst_core_n;

  initial begin
    bus.awvalid = 1'b0;
    bus.awaddr  = '0;
    bus.wvalid  = 1'b0;
    bus.wdata   = '0;
    bus.wstrb   = '0;
    bus.bready  = 1'b0;
    bus.arvalid = 1'b0;
    bus.araddr  = '0;
    bus.rready  = 1'b0;
  end

  kap_bbp #(
      .CHANNELS(CHANNELS),
      .HAS_GLONASS(HAS_GLONASS),
      .HAS_FINE_FREQ(HAS_FINE_FREQ)
  ) dut (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .clk_sample(clk_sample),
      .rst_sample_n(rst_sample_n),
      .sample_valid(sample_valid),
      .sample_i(sample_i),
      .sample_q(sample_q),
      .s_axil_awvalid(bus.awvalid),
      .s_axil_awready(bus.awready),
      .s_axil_awaddr(bus.awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_wvalid(bus.wvalid),
      .s_axil_wready(bus.wready),
      .s_axil_wdata(bus.wdata),
      .s_axil_wstrb(bus.wstrb),
      .s_axil_bvalid(bus.bvalid),
      .s_axil_bready(bus.bready),
      .s_axil_bresp(bus.bresp),
      .s_axil_arvalid(bus.arvalid),
      .s_axil_arready(bus.arready),
      .s_axil_araddr(bus.araddr),
      .s_axil_arprot(3'd0),
      .s_axil_rvalid(bus.rvalid),
      .s_axil_rready(bus.rready),
      .s_axil_rdata(bus.rdata),
      .s_axil_rresp(bus.rresp),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq)
  );

  // Test control
  string test_name;
  longint unsigned seed;
  longint rng_state;
  longint time_limit_ps = 64'd50_000_000_000;
  kap_tb_host host;

  function automatic int unsigned rand_below(int unsigned bound);
    return bound == 0 ? 0 : kap_dpi_random(rng_state) % bound;
  endfunction

  function automatic void fail(input string text);
    if (host != null) host.fail(text);
    else $display("[%0t] ERROR %s", $time, text);
  endfunction

  // Measurement stream sink with seeded random backpressure. A test can hold the
  // stream and let a counted number of beats through (stream_credit, -1 when free).
  int ready_percent = 80;
  int stall_percent = 1;
  int stall_left;
  int stream_credit = -1;
  logic [63:0] beats[8];
  int beat_index;
  record_t records[$];

  always @(negedge clk_core) begin
    if (!rst_core_n) begin
      m_axis_tready = 1'b0;
      stall_left = 0;
    end else if (stream_credit >= 0) begin
      m_axis_tready = stream_credit > 0;
    end else if (stall_left > 0) begin
      m_axis_tready = 1'b0;
      stall_left--;
    end else if (rand_below(1000) < 10 * stall_percent) begin
      stall_left = 8 + int'(rand_below(56));
      m_axis_tready = 1'b0;
    end else begin
      m_axis_tready = rand_below(100) < ready_percent;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      beat_index = 0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      if (stream_credit > 0) stream_credit--;
      beats[beat_index] = m_axis_tdata;
      if (m_axis_tlast != (beat_index == 7)) begin
        fail($sformatf("tlast %0d on beat %0d of a record", m_axis_tlast, beat_index));
      end
      if (beat_index == 7) begin
        record_t r;
        for (int k = 0; k < 8; k++) r[k] = beats[k];
        records.push_back(r);
        kap_dpi_record($time, beats[0], beats[1], beats[2], beats[3], beats[4], beats[5], beats[6],
                       beats[7]);
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end
  end

  // Sample driver. Samples come from the model's IF synthesizer; each one the DUT
  // takes (valid, both resets released, outside the guard around a release) is
  // logged to the model. Feeding stops only at a block boundary.
  bit feed_request;
  bit feeding;
  bit sample_hold = 1'b1;
  int gap_percent;
  int pack_phase;
  longint samples_accepted;
  longint last_block_time;

  always @(posedge clk_sample) begin
    if (sample_valid && rst_sample_n && rst_core_n) begin
      kap_dpi_sample($time, int'($signed(sample_i)), int'($signed(sample_q)));
      samples_accepted++;
      pack_phase = (pack_phase + 1) % 8;
      if (pack_phase == 0) last_block_time = $time;
    end
  end

  always @(negedge clk_sample) begin
    int i;
    int q;
    if (feed_request) feeding = 1'b1;
    else if (pack_phase == 0) feeding = 1'b0;
    if (feeding && !sample_hold && rand_below(100) >= gap_percent) begin
      kap_dpi_if_sample(i, q);
      sample_i = 4'(i);
      sample_q = 4'(q);
      sample_valid = 1'b1;
    end else begin
      sample_valid = 1'b0;
    end
  end

  // Set-up
  longint latency_ps;

  task automatic set_clocks(input real sample_mhz, input real core_mhz);
    core_half   = longint'(500000.0 / core_mhz);
    sample_half = longint'(500000.0 / sample_mhz);
    // Slot of a block within ten block periods of its last sample, the most the
    // eight-block sample FIFO allows without a drop
    latency_ps  = 10 * 8 * 2 * sample_half + 400 * 2 * core_half;
    kap_dpi_begin(CHANNELS, HAS_GLONASS, HAS_FINE_FREQ, 2 * core_half, latency_ps);
    if (host != null) host.core_half = core_half;
  endtask

  task automatic hold_resets();
    sample_hold  = 1'b1;
    rst_core_n   = 1'b0;
    rst_sample_n = 1'b0;
    kap_dpi_core_reset($time);
    kap_dpi_sample_reset($time);
    pack_phase = 0;
  endtask

  // Releases the sample reset, then the core reset, so that the first block is the
  // first after a core reset and not a gap; samples resume some edges later
  task automatic release_resets();
    @(negedge clk_sample);
    rst_sample_n = 1'b1;
    repeat (3) @(negedge clk_sample);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    kap_dpi_core_release($time);
    repeat (4) @(negedge clk_sample);
    sample_hold = 1'b0;
    host.core_wait(4);
  endtask

  task automatic feed_start();
    feed_request = 1'b1;
  endtask

  task automatic feed_stop();
    feed_request = 1'b0;
    @(negedge clk_sample);
    while (feeding) @(negedge clk_sample);
  endtask

  // No block in flight: the last one has had its pass
  task automatic quiesce();
    feed_stop();
    #(latency_ps + 20 * 2 * core_half);
    @(negedge clk_core);
  endtask

  // Scoreboard: every field of every record against the model
  int sb_errors;

  function automatic void sb_field(input int index, input string name, input longint got,
                                   input longint want);
    if (got != want) begin
      sb_errors++;
      if (sb_errors <= 20) begin
        $display("[%0t] ERROR record %0d channel %0d: %s got 0x%0h expected 0x%0h", $time, index,
                 rec_channel(records[index][0]), name, got, want);
      end
    end
  endfunction

  function automatic longint sext24(input logic [23:0] v);
    return longint'($signed(v));
  endfunction

  function automatic void scoreboard();
    longint e[8];
    logic [63:0] want[8];
    logic [63:0] got[8];
    logic [63:0] mask[8];
    string sums[8] = '{
        "prompt I",
        "prompt Q",
        "early I",
        "early Q",
        "late I",
        "late Q",
        "noise I",
        "noise Q"
    };
    for (int k = 0; k < 8; k++) mask[k] = ~kap_dpi_loop_mask(k);
    for (int index = 0; index < records.size(); index++) begin
      if (!kap_dpi_expected(index, e[0], e[1], e[2], e[3], e[4], e[5], e[6], e[7])) begin
        sb_errors++;
        if (sb_errors <= 20) begin
          $display("[%0t] ERROR record %0d channel %0d epoch 0x%0h: no dump in the model", $time,
                   index, rec_channel(records[index][0]), rec_epoch_sample(records[index][1]));
        end
        continue;
      end
      for (int k = 0; k < 8; k++) begin
        got[k]  = records[index][k] & mask[k];
        want[k] = e[k] & mask[k];
      end
      sb_field(index, "record type", got[0][63:56], want[0][63:56]);
      sb_field(index, "channel", got[0][55:50], want[0][55:50]);
      sb_field(index, "first", got[0][49], want[0][49]);
      sb_field(index, "partial", got[0][48], want[0][48]);
      sb_field(index, "loss", got[0][47], want[0][47]);
      sb_field(index, "stop", got[0][46], want[0][46]);
      sb_field(index, "carrier lock", got[0][45], want[0][45]);
      sb_field(index, "code lock", got[0][44], want[0][44]);
      sb_field(index, "bit sync", got[0][43], want[0][43]);
      sb_field(index, "navigation bit valid", got[0][42], want[0][42]);
      sb_field(index, "navigation bit", got[0][41], want[0][41]);
      sb_field(index, "beat 0 bit 40", got[0][40], want[0][40]);
      sb_field(index, "generation", got[0][39:32], want[0][39:32]);
      sb_field(index, "sequence", got[0][31:24], want[0][31:24]);
      sb_field(index, "run", got[0][23:16], want[0][23:16]);
      sb_field(index, "epoch counter", got[0][15:0], want[0][15:0]);
      sb_field(index, "epoch sample count", got[1][47:0], want[1][47:0]);
      sb_field(index, "carrier cycles", got[1][63:48], want[1][63:48]);
      sb_field(index, "carrier fraction", got[2][31:0], want[2][31:0]);
      sb_field(index, "carrier word", got[2][63:32], want[2][63:32]);
      sb_field(index, "code increment", got[3][31:0], want[3][31:0]);
      sb_field(index, "C/N0", got[3][47:32], want[3][47:32]);
      sb_field(index, "beat 3 unlisted bits", got[3][63:48], want[3][63:48]);
      for (int k = 0; k < 4; k++) begin
        sb_field(index, sums[2*k], sext24(got[4+k][23:0]), sext24(want[4+k][23:0]));
        sb_field(index, sums[2*k+1], sext24(got[4+k][47:24]), sext24(want[4+k][47:24]));
        sb_field(index, "sum beat unlisted bits", got[4+k][63:48], want[4+k][63:48]);
      end
    end
  endfunction

  // Wait for the stream to go idle: the dump queue and the FIFO drain
  task automatic drain_stream();
    int idle = 0;
    int unsigned level;
    int guard = 0;
    while (idle < 4000 && guard < 400000) begin
      @(negedge clk_core);
      idle = m_axis_tvalid ? 0 : idle + 1;
      guard++;
    end
    host.read_reg(REG_MEAS_LEVEL, level);
    if (level != 0) fail($sformatf("MEAS_LEVEL %0d after the stream went idle", level));
  endtask

  // Closing checks, the scoreboard and the one result line
  string result_detail;
  int unsigned meas_drops_expected;

  // The model reports a phase reversal in the fine dumps of the last fine result it
  // checked, which is a data-bit flip inside the fine-frequency window
  bit fine_flip_checked;

  cov_bitflip_fine :
  cover property (@(posedge clk_core) fine_flip_checked);

  task automatic finish_test();
    int model_errors;
    int unsigned value;
    if (is_acq_test(test_name) && kap_acq_dpi_fine_flips() > 0) fine_flip_checked = 1'b1;
    quiesce();
    drain_stream();
    host.read_reg(REG_SAMPLE_COUNT_LO, value);
    host.read_reg(REG_SAMPLE_COUNT_HI, value);
    host.read_reg(REG_SAMPLE_DROPS, value);
    host.read_reg(REG_STATUS, value);
    host.read_reg(REG_IRQ_STATUS, value);
    host.read_reg(REG_LATCH_STATUS, value);
    host.expect_reg(REG_DUMP_DROPS, 0, 32'hFFFF_FFFF, "no dump dropped");
    host.expect_reg(REG_MEAS_DROPS, meas_drops_expected, 32'hFFFF_FFFF, "MEAS_DROPS at the end");
    for (int ch = 0; ch < CHANNELS; ch++) host.read_reg(ch_status_addr(ch), value);

    model_errors = kap_dpi_check();
    for (int k = 0; k < kap_dpi_message_count(); k++) $display("[model] %s", kap_dpi_message(k));
    scoreboard();
    if (model_errors && host.first_error == "") host.first_error = kap_dpi_message(0);
    if (sb_errors && host.first_error == "")
      host.first_error = "record fields differ from the model";
    if (host.errors + model_errors + sb_errors == 0) begin
      $display("PASS %s seed %0d: %0d records, %0d samples, %0d writes, %0d reads%s", test_name,
               seed, records.size(), samples_accepted, host.write_count, host.read_count,
               result_detail);
    end else begin
      $display("FAIL %s seed %0d: %s (%0d testbench, %0d model, %0d scoreboard errors)", test_name,
               seed, host.first_error, host.errors, model_errors, sb_errors);
      $error("test failed");
    end
    $finish;
  endtask

  `include "kap_tb_tests.svh"
  `include "tb_loop_tests.svh"
  `include "tb_acq_tests.svh"
  `include "tb_imf_tests.svh"
  `include "tb_commit_sweep_tests.svh"

  // Time limit: a hang is a failure
  initial begin
    forever begin
      #(64'd100_000_000);
      if ($time > time_limit_ps) begin
        $display("FAIL %s seed %0d: time-out at %0d us of simulated time", test_name, seed,
                 $time / 1000000);
        $error("test timed out");
        $finish;
      end
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "one_channel";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = longint'(seed) * 64'h9E37_79B9_7F4A_7C15 + 1;
    host = new(bus, CHANNELS, HAS_GLONASS, longint'(seed));
    host.start();
    set_clocks(16.0, 160.0);
    #1;
    hold_resets();
    if (is_loop_test(test_name)) run_loop_test(test_name);
    else if (is_acq_test(test_name)) run_acq_test(test_name);
    else if (is_imf_test(test_name)) run_imf_test(test_name);
    else if (is_imf_perf_test(test_name)) run_imf_perf_test(test_name);
    else if (is_sweep_test(test_name)) test_commit_slot_sweep();
    else run_test(test_name);
  end

endmodule
