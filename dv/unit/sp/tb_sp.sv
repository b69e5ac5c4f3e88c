// Unit testbench for the sample port (times in ps)

module tb_sp;

  // ---------------------------------------------------------------------
  // Clocks and resets

  int unsigned sample_half_ps = 31250;
  int unsigned core_half_ps = 1250;
  logic clk_sample = 1'b0;
  logic clk_core = 1'b0;
  logic rst_sample_n;
  logic rst_core_n;

  initial forever #(sample_half_ps) clk_sample = ~clk_sample;

  initial begin
    #(337);
    forever #(core_half_ps) clk_core = ~clk_core;
  end

  // ---------------------------------------------------------------------
  // DUT

  logic sample_valid = 1'b0;
  logic [3:0] sample_i = 4'd0;
  logic [3:0] sample_q = 4'd0;
  logic corr_blk_ready = 1'b0;
  logic acqfe_blk_ready = 1'b0;
  wire sp_blk_corr_valid;
  wire sp_blk_acq_valid;
  wire [63:0] sp_blk_data;
  wire [47:0] sp_blk_count;
  wire sp_blk_gap;
  wire sp_blk_gap_unknown;
  wire [3:0] sp_blk_era;
  wire [47:0] sp_sample_count;
  wire [31:0] sp_drop_blocks;
  wire [3:0] sp_era;
  wire sp_overflow_event;

  // The mitigation front end is left out here: the capture register feeds the
  // packing directly, as it did before the front end sat between them
  wire sp_cap_valid;
  wire [3:0] sp_cap_i;
  wire [3:0] sp_cap_q;

  kap_sp u_dut (
      .clk_sample        (clk_sample),
      .rst_sample_n      (rst_sample_n),
      .sample_valid      (sample_valid),
      .sample_i          (sample_i),
      .sample_q          (sample_q),
      .sp_cap_valid      (sp_cap_valid),
      .sp_cap_i          (sp_cap_i),
      .sp_cap_q          (sp_cap_q),
      .imf_valid         (sp_cap_valid),
      .imf_i             (sp_cap_i),
      .imf_q             (sp_cap_q),
      .clk_core          (clk_core),
      .rst_core_n        (rst_core_n),
      .sp_blk_corr_valid (sp_blk_corr_valid),
      .corr_blk_ready    (corr_blk_ready),
      .sp_blk_acq_valid  (sp_blk_acq_valid),
      .acqfe_blk_ready   (acqfe_blk_ready),
      .sp_blk_data       (sp_blk_data),
      .sp_blk_count      (sp_blk_count),
      .sp_blk_gap        (sp_blk_gap),
      .sp_blk_gap_unknown(sp_blk_gap_unknown),
      .sp_blk_era        (sp_blk_era),
      .sp_sample_count   (sp_sample_count),
      .sp_drop_blocks    (sp_drop_blocks),
      .sp_era            (sp_era),
      .sp_overflow_event (sp_overflow_event)
  );

  // ---------------------------------------------------------------------
  // Stimulus settings

  int unsigned valid_percent = 80;
  int unsigned corr_ready_percent = 70;
  int unsigned acq_ready_percent = 70;
  bit corr_stall = 1'b0;
  bit acq_stall = 1'b0;
  bit samples_on = 1'b0;
  bit force_first_sample = 1'b0;
  bit force_first_ready = 1'b0;

  // Samples are driven just after each sample clock edge
  always @(posedge clk_sample) begin
    #1;
    if (force_first_sample || (samples_on && ($urandom_range(99) < valid_percent))) begin
      sample_valid <= 1'b1;
      sample_i     <= 4'($urandom);
      sample_q     <= 4'($urandom);
    end else begin
      sample_valid <= 1'b0;
    end
    force_first_sample = 1'b0;
  end

  // Consumers
  always @(posedge clk_core) begin
    #1;
    if (force_first_ready) begin
      corr_blk_ready  <= 1'b1;
      acqfe_blk_ready <= 1'b1;
    end else begin
      corr_blk_ready  <= !corr_stall && ($urandom_range(99) < corr_ready_percent);
      acqfe_blk_ready <= !acq_stall && ($urandom_range(99) < acq_ready_percent);
    end
    force_first_ready = 1'b0;
  end

  // ---------------------------------------------------------------------
  // Scoreboard. Every sample presented is recorded. A reset marks where
  // the next accepted sample will be, and delivered blocks are matched to
  // the recorded samples through their counts.

  logic [7:0] sent[$];
  int errors = 0;
  int blocks_checked = 0;
  int gaps_seen = 0;
  int unknown_gaps_seen = 0;

  // Alignment: count align_count holds sent[align_index]
  longint align_index;
  longint unsigned align_count;
  longint old_align_index;
  longint unsigned old_align_count;
  longint old_limit;
  bit old_valid = 1'b0;

  bit seen_since_core_reset = 1'b0;
  bit expect_unknown = 1'b0;
  bit expect_saturated = 1'b0;
  longint core_release_index = 0;
  longint sample_release_index = 0;
  longint unsigned last_count;
  logic [3:0] last_era;
  longint unsigned expected_drops = 0;
  int expected_events = 0;
  int events_seen = 0;

  // Block bus tracking
  bit block_open = 1'b0;
  bit corr_taken;
  bit acq_taken;

  task automatic fail(input string message);
    errors++;
    $error("tb_sp: %s (time %0t)", message, $time);
  endtask

  function automatic logic [63:0] sent_block(input longint index);
    logic [63:0] block;
    for (int lane = 0; lane < 8; lane++) begin
      block[8*lane+:8] = (index + longint'(lane) < longint'(sent.size())) ? sent[index+lane] : 8'hxx;
    end
    return block;
  endfunction

  always @(posedge clk_sample) begin
    if (sample_valid) sent.push_back({sample_q, sample_i});
  end

  task automatic check_new_block();
    longint unsigned count = 64'(sp_blk_count);
    longint index;
    longint first_index;
    bit found;
    blocks_checked++;
    if (!seen_since_core_reset) begin
      // First block after a core reset: count 0 and a start within the
      // resynchronization window after the release
      if (count != 0 || sp_blk_gap || sp_blk_gap_unknown || sp_blk_era != 0) begin
        fail($sformatf(
             "first block after core reset: count %0d gap %0b unknown %0b era %0d",
             count,
             sp_blk_gap,
             sp_blk_gap_unknown,
             sp_blk_era
             ));
      end
      found = 1'b0;
      first_index = (sample_release_index > core_release_index) ? sample_release_index :
          core_release_index;
      for (index = first_index; index <= first_index + 6; index++) begin
        if (!found && sent_block(index) === sp_blk_data) begin
          found = 1'b1;
          align_index = index;
        end
      end
      if (!found)
        fail($sformatf("first block %h not among the samples after core reset", sp_blk_data));
      align_count = 0;
      old_valid = 1'b0;
      seen_since_core_reset = 1'b1;
    end else if (sp_blk_gap_unknown) begin
      unknown_gaps_seen++;
      if (!expect_unknown) fail("unexpected gap of unknown length");
      if (!sp_blk_gap) fail("unknown gap without the gap flag");
      if (count != last_count + 8)
        fail($sformatf("count %0d after unknown gap, expected %0d", count, last_count + 8));
      if (sp_blk_era != 4'(last_era + 1))
        fail($sformatf("era %0d after unknown gap, expected %0d", sp_blk_era, 4'(last_era + 1)));
      if (expect_saturated) begin
        // The drop counter saturated: the block lies on the old packing
        // grid, at least 65,535 blocks after the last one delivered
        found = 1'b0;
        index = align_index + longint'(last_count - align_count) + 8 * 65536;
        while (!found && index + 8 <= longint'(sent.size())) begin
          if (sent_block(index) === sp_blk_data) found = 1'b1;
          else index += 8;
        end
        if (!found) fail($sformatf("block %h after a saturated drop count not found", sp_blk_data));
        sample_release_index = index;
        expect_saturated = 1'b0;
      end else if (sent_block(sample_release_index) !== sp_blk_data) begin
        fail($sformatf(
             "block %h after sample reset is not the first samples sent %h",
             sp_blk_data,
             sent_block(
                 sample_release_index
             )
             ));
      end
      align_index = sample_release_index;
      align_count = count;
      old_valid = 1'b0;
      expect_unknown = 1'b0;
    end else begin
      if (count <= last_count) fail($sformatf("count %0d not above %0d", count, last_count));
      if (sp_blk_gap != (count != last_count + 8)) begin
        fail($sformatf("gap flag %0b with count %0d after %0d", sp_blk_gap, count, last_count));
      end
      if (sp_blk_era != last_era) fail("era changed without an unknown gap");
      if (count[2:0] != 0) fail($sformatf("count %0d not a multiple of 8", count));
      if (old_valid) begin
        // Still a block from before a sample reset
        index = old_align_index + longint'(count - old_align_count);
        if (index + 8 > old_limit) fail("block from after a sample reset not marked unknown");
      end else begin
        index = align_index + longint'(count - align_count);
      end
      if (sent_block(index) !== sp_blk_data) begin
        fail(
            $sformatf(
            "count %0d carries %h, samples sent there are %h", count, sp_blk_data, sent_block(index)
            ));
      end
      if (sp_blk_gap) begin
        gaps_seen++;
        expected_drops += (count - last_count - 8) / 8;
      end
    end
    if (sp_blk_gap) expected_events++;
    last_count = count;
    last_era   = sp_blk_era;
  endtask

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      if (sp_overflow_event) events_seen++;
      if ((sp_blk_corr_valid || sp_blk_acq_valid) && !block_open) begin
        if (!(sp_blk_corr_valid && sp_blk_acq_valid)) fail("new block not offered to both");
        check_new_block();
        block_open = 1'b1;
        corr_taken = 1'b0;
        acq_taken  = 1'b0;
      end
      if (block_open) begin
        if (corr_taken && sp_blk_corr_valid) fail("correlator offered a block it took");
        if (acq_taken && sp_blk_acq_valid) fail("acquisition front offered a block it took");
        if (sp_blk_corr_valid && corr_blk_ready) corr_taken = 1'b1;
        if (sp_blk_acq_valid && acqfe_blk_ready) acq_taken = 1'b1;
        if (corr_taken && acq_taken) block_open = 1'b0;
      end
    end else begin
      if (sp_blk_corr_valid || sp_blk_acq_valid) fail("block offered during core reset");
      block_open = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Sequences

  task automatic wait_samples(input int count);
    repeat (count) @(posedge clk_sample);
  endtask

  task automatic core_reset(input int core_cycles);
    // Asserts at an arbitrary time, releases just after a core clock edge
    #($urandom_range(core_half_ps * 2));
    rst_core_n = 1'b0;
    seen_since_core_reset = 1'b0;
    expect_unknown = 1'b0;
    expected_drops = 0;
    expected_events = 0;
    events_seen = 0;
    repeat (core_cycles) @(posedge clk_core);
    force_first_ready = 1'b1;
    #1;
    rst_core_n = 1'b1;
    core_release_index = longint'(sent.size());
  endtask

  task automatic sample_reset(input int sample_cycles);
    #($urandom_range(sample_half_ps * 2));
    rst_sample_n = 1'b0;
    if (seen_since_core_reset) begin
      expect_unknown = 1'b1;
      old_valid = 1'b1;
      old_align_index = align_index;
      old_align_count = align_count;
      old_limit = longint'(sent.size());
    end
    // The driver puts a sample on the first edge after the release
    repeat (sample_cycles) @(posedge clk_sample);
    force_first_sample = 1'b1;
    #1;
    rst_sample_n = 1'b1;
    sample_release_index = longint'(sent.size());
  endtask

  // Stop samples, let everything drain and check the totals
  task automatic drain_and_check(input string phase);
    longint complete;
    samples_on = 1'b0;
    corr_stall = 1'b0;
    acq_stall = 1'b0;
    corr_ready_percent = 100;
    acq_ready_percent = 100;
    wait_samples(40);
    if (block_open) fail($sformatf("%s: a block is still on the bus after draining", phase));
    if (seen_since_core_reset && !expect_unknown) begin
      complete = (longint'(sent.size()) - align_index) / 8;
      if (last_count != align_count + 8 * (complete - 1)) begin
        fail($sformatf(
             "%s: last count %0d, but %0d complete blocks follow count %0d",
             phase,
             last_count,
             complete,
             align_count
             ));
      end
      if (64'(sp_sample_count) != last_count + 8) begin
        fail($sformatf("%s: sample count %0d, expected %0d", phase, sp_sample_count, last_count + 8
             ));
      end
      if (sp_era != last_era) fail($sformatf("%s: era %0d, expected %0d", phase, sp_era, last_era));
    end
    if (64'(sp_drop_blocks) != expected_drops) begin
      fail($sformatf("%s: drop total %0d, expected %0d", phase, sp_drop_blocks, expected_drops));
    end
    if (events_seen != expected_events) begin
      fail($sformatf("%s: %0d overflow events, expected %0d", phase, events_seen, expected_events));
    end
    $display("tb_sp: %s done, %0d blocks, %0d gaps, %0d unknown gaps, %0d errors", phase,
             blocks_checked, gaps_seen, unknown_gaps_seen, errors);
    corr_ready_percent = 70;
    acq_ready_percent  = 70;
  endtask

  task automatic traffic(input int sample_cycles);
    samples_on = 1'b1;
    wait_samples(sample_cycles);
  endtask

  task automatic overflow_burst(input int sample_cycles, input bit stall_corr, input bit stall_acq);
    samples_on = 1'b1;
    corr_stall = stall_corr;
    acq_stall  = stall_acq;
    wait_samples(sample_cycles);
    corr_stall = 1'b0;
    acq_stall  = 1'b0;
  endtask

  // Stall both consumers until the drop counter saturates
  task automatic saturate_drops();
    int unsigned saved = valid_percent;
    valid_percent = 100;
    samples_on = 1'b1;
    corr_stall = 1'b1;
    acq_stall = 1'b1;
    wait_samples(8 * (65535 + 16 + 8));
    expect_unknown = 1'b1;
    expect_saturated = 1'b1;
    corr_stall = 1'b0;
    acq_stall = 1'b0;
    wait_samples(400);
    valid_percent = saved;
  endtask

  // Known gaps of 60,000 blocks until the tag count has passed 2^20, so that
  // the count carries out of its low part
  task automatic long_gaps();
    int unsigned saved = valid_percent;
    valid_percent = 100;
    while (last_count < 64'd1 << 20) begin
      samples_on = 1'b1;
      corr_stall = 1'b1;
      acq_stall  = 1'b1;
      wait_samples(8 * 60000);
      corr_stall = 1'b0;
      acq_stall  = 1'b0;
      wait_samples(400);
    end
    valid_percent = saved;
  endtask

  task automatic run_suite(input string name);
    // Random traffic
    traffic(2000);
    drain_and_check({name, " traffic"});

    // Forced overflow, both consumers and each one alone
    traffic(100);
    overflow_burst(400, 1'b1, 1'b1);
    traffic(300);
    overflow_burst(200, 1'b0, 1'b1);
    traffic(300);
    overflow_burst(200, 1'b1, 1'b0);
    traffic(300);
    drain_and_check({name, " overflow"});

    // Sample reset alone in mid-traffic, also while the FIFO is full
    for (int round = 0; round < 3; round++) begin
      traffic(150 + $urandom_range(100));
      fork
        sample_reset(2 + $urandom_range(8));
      join
      traffic(300);
    end
    corr_stall = 1'b1;
    acq_stall  = 1'b1;
    traffic(150);
    sample_reset(3);
    corr_stall = 1'b0;
    acq_stall  = 1'b0;
    traffic(300);
    drain_and_check({name, " sample reset"});

    // Core reset alone in mid-traffic, also during an overflow
    for (int round = 0; round < 3; round++) begin
      traffic(150 + $urandom_range(100));
      samples_on = 1'b1;
      core_reset(2 + $urandom_range(40));
      traffic(300);
    end
    corr_stall = 1'b1;
    traffic(150);
    core_reset(5);
    corr_stall = 1'b0;
    traffic(300);
    drain_and_check({name, " core reset"});

    // Both resets together, released in either order
    for (int round = 0; round < 2; round++) begin
      traffic(150 + $urandom_range(100));
      fork
        sample_reset(2 + $urandom_range(6));
        core_reset(2 + $urandom_range(80));
      join
      traffic(300);
    end
    drain_and_check({name, " both resets"});
  endtask

  // ---------------------------------------------------------------------
  // Main

  initial begin
    // Both resets at power-up. The high pulse first gives the flops a reset
    // edge even from a random start state.
    rst_sample_n = 1'b1;
    rst_core_n   = 1'b1;
    #(100);
    rst_sample_n = 1'b0;
    rst_core_n   = 1'b0;
    #(10000);
    @(posedge clk_sample);
    #1;
    rst_sample_n = 1'b1;
    repeat (3) @(posedge clk_core);
    force_first_ready = 1'b1;
    #1;
    rst_core_n = 1'b1;
    core_release_index = longint'(sent.size());

    // 16 MHz samples, 400 MHz core
    run_suite("16/400");

    // Awkward ratio, 27 MHz samples and 333 MHz core
    sample_half_ps = 18519;
    core_half_ps   = 1502;
    run_suite("27/333");

    // Lowest ratio, 32 MHz samples and 320 MHz core
    sample_half_ps = 15625;
    core_half_ps   = 1563;
    run_suite("32/320");

    // Long known gaps. The consumers are stalled, so the rate ratio does not
    // matter and a 100 MHz sample clock keeps the phase short.
    sample_half_ps = 5000;
    long_gaps();
    drain_and_check("long gaps");
    if (last_count < 64'd1 << 20) fail($sformatf("long gaps: count %0d below 2^20", last_count));

    // Drop counter saturation at the lowest ratio
    sample_half_ps = 15625;
    saturate_drops();
    drain_and_check("saturated drops");

    if (errors == 0 && blocks_checked > 1000) begin
      $display("tb_sp: PASS, %0d blocks checked", blocks_checked);
    end else begin
      $error("tb_sp: FAIL, %0d errors, %0d blocks checked", errors, blocks_checked);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd80_000_000_000);
    $error("tb_sp: FAIL, watchdog time-out");
    $finish;
  end

endmodule
