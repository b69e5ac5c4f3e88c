// Top-level tests, one task each, selected by +TEST

task automatic test_setup(input real sample_mhz, input real core_mhz, input real if_mhz,
                          input real sigma, input real limit_ms);
  set_clocks(sample_mhz, core_mhz);
  kap_dpi_if_init(sample_mhz * 1.0e6, if_mhz * 1.0e6, sigma, 1, longint'(seed));
  time_limit_ps = longint'(limit_ms * 1.0e9);
endtask

task automatic bring_up();
  host.core_wait(8);
  release_resets();
  feed_start();
endtask

function automatic longint align8(input longint t);
  return (t + 7) & ~64'd7;
endfunction

function automatic int unsigned random_carrier();
  return host.rand32() & 32'h07FF_FFFF;
endfunction

// Waits on the sample clock, for use while the core clock is stopped
task automatic wait_fed(input longint count);
  longint target = samples_accepted + count;
  while (samples_accepted < target) @(negedge clk_sample);
endtask

task automatic core_pause();
  @(negedge clk_core);
  core_paused = 1'b1;
  kap_dpi_core_pause($time);
  #(4 * core_half);
endtask

task automatic core_resume();
  core_paused = 1'b0;
  kap_dpi_core_resume($time);
  @(negedge clk_core);
endtask

bit background_on;

// Core reset in mid-traffic. Samples stop at a block boundary first because the
// specification leaves a partly packed block across a core reset open; samples
// offered during the reset must be dropped.
task automatic core_reset_pulse(input int cycles);
  int unsigned data;
  int resp;
  feed_stop();
  @(negedge clk_core);
  rst_core_n = 1'b0;
  kap_dpi_core_reset($time);
  background_on = 1'b0;
  repeat (3) @(negedge clk_sample);
  feed_start();
  host.core_wait(cycles);
  while (!host.idle()) @(negedge clk_core);
  sample_hold = 1'b1;
  @(negedge clk_sample);
  @(negedge clk_core);
  rst_core_n = 1'b1;
  kap_dpi_core_release($time);
  // An access in the first cycle after the reset
  fork
    begin
      host.axi_read(REG_ID, data, resp);
      if (resp != RESP_OKAY || data != KAP_ID)
        fail($sformatf("first read after core reset: %0d 0x%08x", resp, data));
    end
    begin
      host.axi_write(REG_STG_CODE_FRAC, 32'h1234_5678, 4'hF, resp);
      if (resp != RESP_OKAY) fail($sformatf("first write after core reset: %0d", resp));
    end
  join
  repeat (6) @(negedge clk_sample);
  sample_hold = 1'b0;
endtask

// Sample reset in mid-traffic. The count read while the domain is held tells the
// model how many packed blocks were still in the FIFO.
task automatic sample_reset_pulse(input int sample_cycles);
  int unsigned lo;
  int unsigned hi;
  #(host.rand_below(2 * sample_half));
  rst_sample_n = 1'b0;
  kap_dpi_sample_reset($time);
  pack_phase = 0;
  host.core_wait(60);
  host.read_reg(REG_SAMPLE_COUNT_LO, lo);
  host.read_reg(REG_SAMPLE_COUNT_HI, hi);
  kap_dpi_resolve_count($time, {hi[15:0], lo});
  repeat (sample_cycles) @(negedge clk_sample);
  sample_hold = 1'b1;
  @(negedge clk_sample);
  rst_sample_n = 1'b1;
  // Released after two edges; the first sample meets the third
  @(posedge clk_sample);
  @(posedge clk_sample);
  sample_hold = 1'b0;
endtask

task automatic expect_irq_bits(input int unsigned want, input int unsigned mask, input string what);
  host.expect_reg(REG_IRQ_STATUS, want, mask, what);
endtask

// Background reads of registers that change in traffic
task automatic background_reads();
  int unsigned data;
  int resp;
  int unsigned addr;
  while (background_on) begin
    case (host.rand_below(
        4
    ))
      0: addr = REG_STATUS;
      1: addr = REG_SAMPLE_COUNT_LO;
      2: addr = REG_IRQ_STATUS;
      default: addr = ch_status_addr(int'(host.rand_below(CHANNELS)));
    endcase
    host.axi_read(addr, data, resp);
    host.core_wait(int'(host.rand_below(20)));
  end
endtask

int unsigned value_unmapped[6] = '{32'h000C, 32'h0028, 32'h0154, 32'h0190, 32'h1FFC, 32'hFFFC};
int resp_scratch;

// ----------------------------------------------------------------------------
task automatic test_one_channel();
  int sat;
  int unsigned value;
  int resp;
  longint t;

  test_setup(16.0, 160.0, 4.092, 2.0, 12.0);
  sat = kap_dpi_if_add_gps(7, 1200.0, 100.25, 48.0, 1);
  void'(kap_dpi_if_add_gps(19, -2500.0, 640.0, 45.0, 1));
  gap_percent = 10;
  bring_up();

  // Register file
  host.expect_reg(REG_ID, KAP_ID, 32'hFFFF_FFFF, "ID");
  host.expect_reg(REG_ID | 2, KAP_ID, 32'hFFFF_FFFF, "ID with address bits [1:0] set");
  host.expect_reg(REG_BUILD, {16'h0100, 8'(CHANNELS), 6'd0, 1'(HAS_FINE_FREQ), 1'(HAS_GLONASS)},
                  32'hFFFF_FFFF, "BUILD");
  for (int k = 0; k < 20; k++) begin
    int unsigned addr = 32'h0100 + 4 * k;
    int unsigned data = host.rand32();
    host.write_reg(addr, data);
    host.read_reg(addr, value);
  end
  host.axi_write(REG_STG_CARR_IF, 32'hDEAD_BEEF, 4'h7, resp);
  if (resp != RESP_SLVERR) fail("write with a partial strobe not refused");
  host.axi_write(REG_ID, 32'h0, 4'hF, resp);
  if (resp != RESP_OKAY) fail("write to a read-only register not OKAY");
  host.expect_reg(REG_ID, KAP_ID, 32'hFFFF_FFFF, "ID after a write");
  foreach (value_unmapped[k]) begin
    host.axi_read(value_unmapped[k], value, resp);
    if (resp != RESP_SLVERR || value != 0)
      fail($sformatf("read of unmapped 0x%04x: %0d 0x%08x", value_unmapped[k], resp, value));
    host.axi_write(value_unmapped[k], 32'hFFFF_FFFF, 4'hF, resp);
    if (resp != RESP_SLVERR)
      fail($sformatf("write to unmapped 0x%04x not refused", value_unmapped[k]));
  end
  if (CHANNELS < 64) begin
    host.axi_read(ch_status_addr(CHANNELS), value, resp);
    if (resp != RESP_SLVERR) fail("CH_STATUS of a channel above CHANNELS is mapped");
    host.axi_read(latch_res_addr(CHANNELS, 0), value, resp);
    if (resp != RESP_SLVERR) fail("LATCH_RES of a channel above CHANNELS is mapped");
  end
  host.axi_read(latch_res_addr(0, 5), value, resp);
  if (resp != RESP_SLVERR) fail("LATCH_RES word 5 is mapped");
  host.expect_reg(REG_COMMIT, 0, 32'hFFFF_FFFF, "COMMIT reads 0");
  host.expect_reg(REG_LATCH_ARM, 0, 32'hFFFF_FFFF, "LATCH_ARM reads 0");
  host.write_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  host.expect_reg(REG_IRQ_ENABLE, 32'h3FFF, 32'hFFFF_FFFF, "IRQ_ENABLE holds fourteen bits");
  host.write_reg(REG_IRQ_ENABLE, 0);

  // A read accepted in the same cycle as a write of that register returns the old value
  for (int k = 0; k < 8; k++) begin
    int unsigned old_value;
    int unsigned new_value = host.rand32();
    int unsigned seen;
    int read_resp;
    host.read_reg(REG_STG_CODE_FRAC, old_value);
    fork
      host.axi_write(REG_STG_CODE_FRAC, new_value, 4'hF, resp);
      host.axi_read(REG_STG_CODE_FRAC, seen, read_resp);
    join
    if (host.last_read_accept == host.last_write_accept && seen != old_value) begin
      fail($sformatf(
           "read in the cycle of a write returned 0x%08x, old value 0x%08x", seen, old_value));
    end
    if (host.last_read_accept != host.last_write_accept)
      host.note("read and write of one register were not accepted together");
  end

  // Track one satellite, with a commit to a missing channel and invalid kinds refused
  t = host.now_count() + 2000;
  host.start_on_sat(0, sat, t);
  if (CHANNELS < 64) host.commit_expect(CHANNELS, KIND_STOP, RESP_SLVERR, "channel above CHANNELS");
  for (int kind = 5; kind < 8; kind++) host.commit_expect(0, kind, RESP_SLVERR, "kind above 4");
  host.wait_samples(16000 * 2);
  quiesce();
  for (int ch = 0; ch < CHANNELS; ch++) host.read_reg(ch_status_addr(ch), value);
  feed_start();
  host.wait_samples(16000 * 2);
  host.commit_expect(0, KIND_STOP, RESP_OKAY, "stop");
  host.wait_samples(16000 * 3 / 2);
  host.expect_reg(ch_status_addr(0), 0, 32'h0000_0023, "channel idle after its stop");
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_all_channels_32msps();
  int sats[$];
  int unsigned drops;
  longint t;

  test_setup(32.0, 400.0, 6.0, 2.0, 12.0);
  for (int prn = 1; prn <= 10; prn++) begin
    sats.push_back(kap_dpi_if_add_gps(prn, -4000.0 + 800.0 * prn, 37.0 * prn, 42.0 + prn % 8, 1));
  end
  if (HAS_GLONASS) sats.push_back(kap_dpi_if_add_glonass(2000.0, 123.5, 46.0, 1));
  bring_up();
  host.write_reg(REG_IRQ_ENABLE, 32'h0000_0001);

  for (int ch = 0; ch < CHANNELS; ch++) begin
    t = host.now_count() + 3000;
    host.start_on_sat(ch, sats[ch%sats.size()], t);
  end
  host.wait_samples(32000 * 5 / 2);
  quiesce();
  host.read_reg(REG_SAMPLE_DROPS, drops);
  if (drops != 0)
    fail($sformatf("%0d blocks dropped with %0d channels at 32 MSPS", drops, CHANNELS));
  if (irq) fail("irq raised by a sample overflow");
  result_detail =
      $sformatf(", %0d channels at 32 MSPS on a 400 MHz core: SAMPLE_DROPS %0d", CHANNELS, drops);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_epoch_lane0_lane7();
  int unsigned inc = 32'h1000_0000;
  longint t0;
  longint period;
  int n = CHANNELS < 8 ? CHANNELS : 8;

  test_setup(16.0, 160.0, 4.0, 2.0, 12.0);
  void'(kap_dpi_if_add_gps(3, 500.0, 10.0, 50.0, 0));
  bring_up();
  period = longint'(host.fast_len) * 16;
  t0 = align8(host.now_count() + 3000);
  for (int c = 0; c < n; c++) host.start_fast(c, random_carrier(), inc, 0, 0, t0 + c);

  host.wait_count(t0 + 2 * period + 2000);
  host.commit_expect(0, KIND_STOP, RESP_OKAY, "stop on lane 0");
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0, 0);
  host.commit_expect(n - 1, KIND_RECONF, RESP_OKAY, "reconfigure on lane 7");
  host.commit_expect(3, KIND_RETUNE, RESP_OKAY, "retune on lane 3");
  host.wait_count(t0 + 4 * period + 2000);
  finish_lanes(n);
endtask

// Every epoch of channel c fell on lane c
task automatic finish_lanes(input int n);
  foreach (records[k]) begin
    int ch = rec_channel(records[k][0]);
    longint e = rec_epoch_sample(records[k][1]);
    if (ch < n && e % 8 != ch)
      fail($sformatf("channel %0d epoch at 0x%0h is on lane %0d", ch, e, e % 8));
  end
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_all_epochs_one_pass();
  int unsigned inc = 32'h1000_0000;
  longint t0;
  longint period;
  int per_block[longint];

  test_setup(16.0, 160.0, 4.0, 2.0, 12.0);
  void'(kap_dpi_if_add_gps(3, 500.0, 10.0, 50.0, 0));
  gap_percent = 10;
  bring_up();
  ready_percent = 60;
  period = longint'(host.fast_len) * 16;
  t0 = align8(host.now_count() + 6000);
  for (int c = 0; c < CHANNELS; c++) host.start_fast(c, random_carrier(), inc, 0, 0, t0 + c % 8);
  host.wait_count(t0 + 3 * period + 2000);
  quiesce();
  drain_stream();
  foreach (records[k]) per_block[rec_epoch_sample(records[k][1])/8]++;
  foreach (per_block[b]) begin
    if (per_block[b] != CHANNELS)
      fail($sformatf("block 0x%0h closed %0d dumps, expected %0d", b, per_block[b], CHANNELS));
  end
  result_detail = $sformatf(", %0d passes each closing %0d dumps", per_block.num(), CHANNELS);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic overflow_burst(input int blocks);
  quiesce();
  core_pause();
  feed_start();
  wait_fed(8 * blocks);
  feed_stop();
  core_resume();
  host.core_wait(200);
  feed_start();
endtask

task automatic test_sample_overflow();
  int unsigned inc = 32'h1800_0000;
  longint t0;
  longint period;
  int unsigned value;

  test_setup(10.0, 100.0, 2.5, 2.0, 12.0);
  void'(kap_dpi_if_add_gps(3, 500.0, 10.0, 50.0, 0));
  gap_percent = 10;
  bring_up();
  period = (longint'(host.fast_len) << 32) / inc;
  t0 = host.now_count() + 2000;
  for (int c = 0; c < 6; c++)
    host.start_fast(c, random_carrier(), inc, host.rand_below(host.fast_len), host.rand32(),
                    t0 + 37 * c);
  host.wait_count(t0 + period * 3 / 2);

  overflow_burst(20);
  host.core_wait(400);
  host.read_reg(REG_SAMPLE_DROPS, value);
  if (value != 12)
    fail($sformatf("SAMPLE_DROPS %0d after 20 blocks into a stopped core, expected 12", value));
  expect_irq_bits(1 << IRQ_SAMPLE_OVERFLOW, 1 << IRQ_SAMPLE_OVERFLOW, "overflow interrupt");
  for (int c = 0; c < 6; c++)
    host.expect_reg(ch_status_addr(c), 32'h21, 32'h21, "loss flag after the gap");

  // A reconfigure clears the flag when it lands; a new start has none
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0, 0);
  host.commit_expect(1, KIND_RECONF, RESP_OKAY, "reconfigure after the gap");
  host.start_fast(6, random_carrier(), inc, 5, 0, host.now_count() + 1500);
  host.write_reg(REG_IRQ_STATUS, 1 << IRQ_SAMPLE_OVERFLOW);
  host.write_reg(REG_LATCH_T_LO, 32'(host.now_count() + period * 3 / 2));
  host.write_reg(REG_LATCH_T_HI, 0);
  host.write_reg(REG_LATCH_ARM, 1);
  host.wait_count(host.now_count() + period * 2);
  quiesce();
  for (int c = 0; c < 8; c++)
    for (int w = 0; w < 5; w++) host.read_reg(latch_res_addr(c, w), value);
  // The last 19 samples taken are still in the mitigation front end, and the samples
  // after the last full block are still being packed
  host.read_reg(REG_SAMPLE_COUNT_LO, value);
  if (value != 32'((samples_accepted - 19) & ~64'd7))
    fail($sformatf("SAMPLE_COUNT 0x%08x, %0d samples offered", value, samples_accepted));
  host.expect_reg(REG_STATUS, 0, 32'hF, "era unchanged by a counted gap");
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_overflow_saturated();
  int unsigned inc = 32'h1800_0000;
  longint t0;
  longint period;
  int unsigned value;
  longint count_before;

  test_setup(10.0, 100.0, 2.5, 2.0, 120.0);
  bring_up();
  period = (longint'(host.fast_len) << 32) / inc;
  t0 = host.now_count() + 2000;
  host.start_fast(0, random_carrier(), inc, 0, 0, t0);
  host.start_fast(1, random_carrier(), inc, 100, 0, t0 + 5);
  host.start_fast(2, random_carrier(), inc, 0, 0, t0 + 400000);
  host.wait_count(t0 + period);

  quiesce();
  count_before = kap_dpi_count();
  core_pause();
  feed_start();
  wait_fed(8 * (8 + 65536));
  feed_stop();
  core_resume();
  host.core_wait(200);
  feed_start();
  host.wait_samples(4000);
  quiesce();
  host.expect_reg(REG_STATUS, 1, 32'hF, "era after a saturated drop count");
  // The number lost in a gap of unknown length is not known, so it adds nothing
  host.expect_reg(REG_SAMPLE_DROPS, 0, 32'hFFFF_FFFF, "blocks dropped");
  host.read_reg(REG_SAMPLE_COUNT_LO, value);
  if (value != 32'(count_before + 64 + 4000))
    fail($sformatf("SAMPLE_COUNT 0x%08x after an unknown gap", value));
  expect_irq_bits((1 << IRQ_SAMPLE_OVERFLOW) | (1 << IRQ_START_LATE), 32'h11,
                  "overflow and late start");
  host.expect_reg(ch_status_addr(2), 0, 32'h3, "start across the unknown gap dropped");
  for (int c = 0; c < 2; c++) host.expect_reg(ch_status_addr(c), 32'h21, 32'h21, "loss flag");
  feed_start();

  // Handoff from the era before the gap is refused, from this era accepted
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0,
                    host.now_count() + 3000);
  host.write_reg(REG_STG_HO_CHIP, 17);
  host.write_reg(REG_STG_HO_FRAC, host.rand32());
  host.write_reg(REG_STG_HO_TS_LO, 32'(host.now_count() - 1000));
  host.write_reg(REG_STG_HO_TS_HI, 0);
  host.write_reg(REG_STG_HO_ERA, 0);
  host.commit_expect(3, KIND_START_HO, RESP_SLVERR, "handoff from an earlier era");
  host.write_reg(REG_STG_HO_ERA, 1);
  host.commit_expect(3, KIND_START_HO, RESP_OKAY, "handoff from this era");
  host.wait_count(host.now_count() + 3 * period);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_latch_common();
  int sats[$];
  longint t_l;
  longint t0;
  longint period;
  int unsigned inc = 32'h1000_0000;
  int unsigned value;

  test_setup(16.0, 160.0, 4.0, 2.0, 20.0);
  for (int prn = 1; prn <= 6; prn++)
    sats.push_back(kap_dpi_if_add_gps(prn, 300.0 * prn, 50.0 * prn, 47.0, 1));
  gap_percent = 10;
  bring_up();
  period = longint'(host.fast_len) * 16;
  t0 = align8(host.now_count() + 4000);

  // Channel 0 sets T_L on one of its epochs; 61 has a retune pending at T_L; 63 has a
  // reconfigure landing exactly at T_L; 60 waits for a later start; 56 to 58 stay idle
  t_l = t0 + 2 * period;
  host.start_fast(0, random_carrier(), inc, 0, 0, t0);
  host.start_fast(61, random_carrier(), inc, 0, 0, t_l + 1000 - 2 * period);
  host.start_fast(63, random_carrier(), inc, 0, 0, t_l - period);
  for (int ch = 1; ch < 56 && ch < CHANNELS; ch++)
    host.start_on_sat(ch, sats[ch%sats.size()], host.now_count() + 3000);
  host.start_fast(59, random_carrier(), inc, 0, 0, host.now_count() + 2000);
  host.wait_count(t0 + period + 3000);
  host.commit_expect(59, KIND_STOP, RESP_OKAY, "stop before the latch");
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0, t_l + 5000);
  host.commit_expect(60, KIND_START, RESP_OKAY, "start after T_L");
  host.commit_expect(63, KIND_RECONF, RESP_OKAY, "reconfigure landing at T_L");
  host.commit_expect(61, KIND_RETUNE, RESP_OKAY, "retune pending at T_L");
  host.write_reg(REG_LATCH_T_LO, 32'(t_l));
  host.write_reg(REG_LATCH_T_HI, 32'(t_l >> 32));
  host.write_reg(REG_LATCH_ARM, 1);
  host.expect_reg(REG_LATCH_STATUS, 32'h101, 32'h7FF, "latch armed");
  host.wait_count(t_l + 3000);
  host.expect_reg(REG_LATCH_STATUS, 32'h201, 32'h7FF, "latch done");
  expect_irq_bits(1 << IRQ_LATCH_DONE, 32'h60, "latch done interrupt");
  for (int ch = 0; ch < CHANNELS; ch++)
    for (int w = 0; w < 5; w++) host.read_reg(latch_res_addr(ch, w), value);

  // A T_L already past is late and leaves every entry invalid
  host.write_reg(REG_IRQ_STATUS, 32'h60);
  host.write_reg(REG_LATCH_T_LO, 32'(host.now_count() - 5000));
  host.write_reg(REG_LATCH_ARM, 1);
  host.wait_count(host.now_count() + 400);
  host.expect_reg(REG_LATCH_STATUS, 32'h402, 32'h7FF, "latch late");
  expect_irq_bits(1 << IRQ_LATCH_LATE, 32'h60, "latch late interrupt");
  for (int ch = 0; ch < CHANNELS; ch++) host.read_reg(latch_res_addr(ch, 0), value);

  // After 255 more arms the sequence number is that of the captured entries again,
  // and they still read invalid
  for (int k = 0; k < 255; k++) host.write_reg(REG_LATCH_ARM, 1);
  host.wait_count(host.now_count() + 400);
  host.expect_reg(REG_LATCH_STATUS, 32'h401, 32'h7FF, "latch late after 257 arms");
  for (int ch = 0; ch < CHANNELS; ch++) host.read_reg(latch_res_addr(ch, 0), value);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_latch_mid_pass();
  int unsigned inc = 32'h1000_0000;
  int unsigned value;
  longint tag;
  longint seen;
  int outcome[$];
  int captures = 0;

  test_setup(16.0, 160.0, 4.0, 2.0, 20.0);
  void'(kap_dpi_if_add_gps(3, 500.0, 10.0, 50.0, 0));
  bring_up();
  for (int c = 0; c < 16 && c < CHANNELS; c++)
    host.start_fast(c * CHANNELS / 16, random_carrier(), inc, host.rand_below(host.fast_len),
                    host.rand32(), host.now_count() + 3000);
  host.wait_samples(4000);

  for (int off = 0; off < 90; off++) begin
    // T_L in the block now being packed; armed off cycles after that block is complete
    seen = last_block_time;
    while (last_block_time == seen) @(negedge clk_core);
    tag = kap_dpi_count();
    host.write_reg(REG_LATCH_T_LO, 32'(tag + off % 8));
    host.write_reg(REG_LATCH_T_HI, 32'(tag >> 32));
    while (kap_dpi_count() <= tag) @(negedge clk_core);
    host.core_wait(off);
    host.write_reg(REG_LATCH_ARM, 1);
    host.core_wait(6 * 8 * int'(sample_half / core_half));
    host.read_reg(REG_LATCH_STATUS, value);
    if (value[8] || value[9] == value[10])
      fail($sformatf("latch at offset %0d not resolved: 0x%03x", off, value));
    outcome.push_back(value[9]);
    captures += value[9];
    for (int ch = 0; ch < CHANNELS; ch++) host.read_reg(latch_res_addr(ch, 0), value);
    for (int w = 1; w < 5; w++) host.read_reg(latch_res_addr(0, w), value);
  end
  // The arm is sampled at a pass start, so capture turns to late once, at one offset
  for (int k = 1; k < outcome.size(); k++) begin
    if (outcome[k] > outcome[k-1])
      fail($sformatf("latch captured at offset %0d after a late one at %0d", k, k - 1));
  end
  result_detail = $sformatf(", captured at %0d of 90 arm offsets", captures);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_reset_core_alone();
  int unsigned inc = 32'h1800_0000;
  longint period;
  int unsigned value;

  test_setup(10.0, 100.0, 2.5, 2.0, 12.0);
  void'(kap_dpi_if_add_gps(3, 500.0, 10.0, 50.0, 0));
  bring_up();
  period = (longint'(host.fast_len) << 32) / inc;
  for (int c = 0; c < 6; c++)
    host.start_fast(c, random_carrier(), inc, host.rand_below(host.fast_len), host.rand32(),
                    host.now_count() + 2000);
  host.write_reg(REG_IRQ_ENABLE, 32'h7FF);
  host.wait_count(host.now_count() + 2000 + period * 3 / 2);

  background_on = 1'b1;
  fork
    background_reads();
  join_none
  host.core_wait(300);
  core_reset_pulse(40 + int'(host.rand_below(40)));
  background_on = 1'b0;
  host.core_wait(50);

  // Everything of the core domain starts again from its reset value
  host.expect_reg(REG_STATUS, 0, 32'hFFFF_FFFF, "STATUS after core reset");
  host.expect_reg(REG_IRQ_ENABLE, 0, 32'hFFFF_FFFF, "IRQ_ENABLE after core reset");
  host.expect_reg(REG_SAMPLE_DROPS, 0, 32'hFFFF_FFFF, "SAMPLE_DROPS after core reset");
  host.expect_reg(REG_LATCH_STATUS, 0, 32'hFFFF_FFFF, "LATCH_STATUS after core reset");
  host.expect_reg(REG_STG_CARR_IF, 0, 32'hFFFF_FFFF, "staging after core reset");
  for (int c = 0; c < CHANNELS; c++)
    host.expect_reg(ch_status_addr(c), 0, 32'hFFFF_F8FF, "channel after core reset");
  for (int c = 0; c < 6; c++)
    host.start_fast(c, random_carrier(), inc, host.rand_below(host.fast_len), host.rand32(),
                    host.now_count() + 2000);
  host.wait_count(host.now_count() + 2000 + period * 2);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_reset_sample_alone();
  int unsigned inc = 32'h1800_0000;
  longint period;
  longint t_s;

  test_setup(10.0, 100.0, 2.5, 2.0, 12.0);
  void'(kap_dpi_if_add_gps(3, 500.0, 10.0, 50.0, 0));
  bring_up();
  period = (longint'(host.fast_len) << 32) / inc;
  for (int c = 0; c < 6; c++)
    host.start_fast(c, random_carrier(), inc, host.rand_below(host.fast_len), host.rand32(),
                    host.now_count() + 2000);
  host.wait_count(host.now_count() + 2000 + period * 3 / 2);
  t_s = host.now_count() - 500;

  background_on = 1'b1;
  fork
    background_reads();
  join_none
  sample_reset_pulse(6 + int'(host.rand_below(10)));
  host.core_wait(200);
  background_on = 1'b0;
  host.wait_samples(800);
  host.expect_reg(REG_STATUS, 1, 32'hF, "era after a sample reset");
  expect_irq_bits(1 << IRQ_SAMPLE_OVERFLOW, 1 << IRQ_SAMPLE_OVERFLOW, "gap interrupt");
  for (int c = 0; c < 6; c++)
    host.expect_reg(ch_status_addr(c), 32'h21, 32'h21, "loss flag after a sample reset");

  // A handoff from the result of the earlier era is refused
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0,
                    host.now_count() + 3000);
  host.write_reg(REG_STG_HO_CHIP, 300);
  host.write_reg(REG_STG_HO_FRAC, host.rand32());
  host.write_reg(REG_STG_HO_TS_LO, 32'(t_s));
  host.write_reg(REG_STG_HO_TS_HI, 32'(t_s >> 32));
  host.write_reg(REG_STG_HO_ERA, 0);
  host.commit_expect(6, KIND_START_HO, RESP_SLVERR, "handoff from an earlier era");
  host.write_reg(REG_STG_HO_TS_LO, 32'(host.now_count() - 700));
  host.write_reg(REG_STG_HO_ERA, 1);
  host.commit_expect(6, KIND_START_HO, RESP_OKAY, "handoff from the current era");
  host.wait_count(host.now_count() + 3000 + period * 2);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_commit_after_slot();
  int unsigned inc = 32'h1000_0000;
  longint period;
  longint start[64];
  int trial = 0;
  int trials = 100;

  test_setup(16.0, 160.0, 4.0, 2.0, 20.0);
  bring_up();
  period = longint'(host.fast_len) * 16;
  for (int c = 0; c < CHANNELS; c++) begin
    start[c] = align8(host.now_count() + 3000) + (c % 8);
    host.start_fast(c, random_carrier(), inc, 0, 0, start[c]);
    host.wait_samples(period / CHANNELS);
  end

  // Channel epochs come in order of channel number, one every period / CHANNELS samples.
  // For each: a retune pending well ahead, then a second retune written off cycles
  // after the block holding the epoch was complete.
  for (int k = 1; trial < trials; k++) begin
    for (int c = 0; c < CHANNELS && trial < trials; c++) begin
      longint e = start[c] + k * period;
      longint block_end = (e / 8) * 8 + 8;
      host.wait_count(e - period / 2);
      host.commit_expect(c, KIND_RETUNE, RESP_OKAY, "first retune");
      host.wait_count(block_end);
      host.core_wait(trial);
      host.commit_expect(c, KIND_RETUNE, RESP_OKAY, "second retune");
      trial++;
    end
  end
  host.wait_count(host.now_count() + 2 * period);
  quiesce();
  drain_stream();
  // The first retune of a trial has an even sequence number; it shows in a record
  // only when the second one came after the slot
  begin
    bit landed[64][256];
    int first_landed = 0;
    foreach (records[k]) landed[rec_channel(records[k][0])][records[k][0][31:24]] = 1'b1;
    for (int c = 0; c < CHANNELS; c++)
    for (int q = 2; q < 256; q += 2) first_landed += landed[c][q];
    result_detail = $sformatf(
        ", second commit swept over %0d cycles: first one landed in %0d trials, replaced in %0d",
        trials,
        first_landed,
        trials - first_landed
    );
  end
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_jump_last_chips();
  int unsigned inc = 32'h1000_0000;
  int unsigned fast = 32'h1FFF_FFFF;
  longint t0;
  longint gold_period = longint'(GOLD_LEN) * 16;
  longint landing[2];

  test_setup(32.0, 400.0, 6.0, 2.0, 12.0);
  void'(kap_dpi_if_add_gps(5, 0.0, 0.0, 50.0, 0));
  bring_up();
  t0 = align8(host.now_count() + 3000);
  host.stage_direct(1'b0, 5, random_carrier(), inc, 0, 0, t0);
  host.commit_expect(0, KIND_START, RESP_OKAY, "start, epochs on lane 0");
  host.stage_t_start(t0 + 7);
  host.commit_expect(1, KIND_START, RESP_OKAY, "start, epochs on lane 7");
  if (HAS_GLONASS) begin
    host.stage_direct(1'b1, 0, random_carrier(), inc, 0, 0, t0 + 3);
    host.commit_expect(2, KIND_START, RESP_OKAY, "start, single register");
  end
  host.wait_count(t0 + 200);

  // Jumps to chip L-1, or past the code, are refused
  host.stage_direct(1'b0, 5, random_carrier(), fast, 0, 0, 0);
  host.stage_phase(GOLD_LEN - 1, 0, 1'b1);
  host.commit_expect(0, KIND_RECONF, RESP_SLVERR, "jump to chip L-1");
  host.stage_phase(GOLD_LEN, 0, 1'b1);
  host.commit_expect(0, KIND_RECONF, RESP_SLVERR, "jump to chip L");

  // Jump to chip L-2 at the largest fraction: the next wrap is nine samples on
  host.stage_phase(GOLD_LEN - 2, 32'hFFFF_FFFF, 1'b1);
  host.commit_expect(0, KIND_RECONF, RESP_OKAY, "jump to chip L-2, lane 0");
  host.commit_expect(1, KIND_RECONF, RESP_OKAY, "jump to chip L-2, lane 7");
  if (HAS_GLONASS) begin
    host.stage_direct(1'b1, 0, random_carrier(), fast, 0, 0, 0);
    host.stage_phase(SINGLE_LEN - 1, 0, 1'b1);
    host.commit_expect(2, KIND_RECONF, RESP_SLVERR, "jump to chip L-1, single register");
    host.stage_phase(SINGLE_LEN - 2, 32'hFFFF_FFFF, 1'b1);
    host.commit_expect(2, KIND_RECONF, RESP_OKAY, "jump to chip L-2, single register");
  end
  host.wait_count(t0 + gold_period + 4 * 8184 + 1000);

  landing[0] = t0 + gold_period;
  landing[1] = t0 + 7 + gold_period;
  foreach (records[k]) begin
    int ch = rec_channel(records[k][0]);
    if (ch < 2 && records[k][0][48] && records[k][0][15:0] == 1 && records[k][0][49] &&
        rec_epoch_sample(
            records[k][1]
        ) > landing[ch]) begin
      if (rec_epoch_sample(records[k][1]) != landing[ch] + 9) begin
        fail($sformatf(
             "channel %0d dump after the jump closed at 0x%0h, expected 0x%0h",
             ch,
             rec_epoch_sample(
                 records[k][1]
             ),
             landing[ch] + 9
             ));
      end
    end
  end
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Rows: pending state; columns: new kind. E = SLVERR, O = OKAY
int merge_resp[7][5] = '{
    '{RESP_SLVERR, RESP_SLVERR, RESP_OKAY, RESP_OKAY, RESP_OKAY},  // none, idle
    '{RESP_OKAY, RESP_OKAY, RESP_SLVERR, RESP_SLVERR, RESP_OKAY},  // none, active
    '{RESP_OKAY, RESP_OKAY, RESP_SLVERR, RESP_SLVERR, RESP_OKAY},  // reconfigure
    '{RESP_OKAY, RESP_OKAY, RESP_SLVERR, RESP_SLVERR, RESP_OKAY},  // retune
    '{RESP_SLVERR, RESP_SLVERR, RESP_OKAY, RESP_OKAY, RESP_OKAY},  // start
    '{RESP_SLVERR, RESP_SLVERR, RESP_OKAY, RESP_OKAY, RESP_OKAY},  // start with handoff
    '{RESP_SLVERR, RESP_SLVERR, RESP_SLVERR, RESP_SLVERR, RESP_OKAY}  // stop
};


task automatic test_merge_table();
  int unsigned inc = 32'h1000_0000;
  longint period;
  longint t0;
  int unsigned value;
  int resp;
  int spare = CHANNELS - 1;

  test_setup(16.0, 160.0, 4.0, 2.0, 20.0);
  gap_percent = 10;
  bring_up();
  period = longint'(host.fast_len) * 16;
  t0 = align8(host.now_count() + 5000);

  // Rows 1 to 3 and 6 need active channels
  for (int row = 0; row < 7; row++) begin
    if (row == 1 || row == 2 || row == 3 || row == 6) begin
      for (int col = 0; col < 5; col++)
      host.start_fast(row * 5 + col, random_carrier(), inc, 0, 0, t0 + col);
    end
  end
  host.wait_count(t0 + period + 500);

  // Pending commits, right after an epoch so none lands before the new ones
  for (int col = 0; col < 5; col++) begin
    host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0,
                      t0 + 5 * period);
    host.commit_expect(2 * 5 + col, KIND_RECONF, RESP_OKAY, "pending reconfigure");
    host.commit_expect(3 * 5 + col, KIND_RETUNE, RESP_OKAY, "pending retune");
    host.commit_expect(6 * 5 + col, KIND_STOP, RESP_OKAY, "pending stop");
    host.commit_expect(4 * 5 + col, KIND_START, RESP_OKAY, "pending start");
    host.stage_handoff(t0 + 5 * period + 3);
    host.commit_expect(5 * 5 + col, KIND_START_HO, RESP_OKAY, "pending start with handoff");
  end

  // Every cell
  for (int row = 0; row < 7; row++) begin
    for (int col = 0; col < 5; col++) begin
      int ch = row * 5 + col;
      host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0,
                        t0 + 6 * period + col);
      if (col == KIND_START_HO) host.stage_handoff(t0 + 6 * period + col);
      host.commit(ch, col, resp);
      if (resp != merge_resp[row][col]) begin
        fail($sformatf(
             "merge table row %0d, new kind %0d: response %0d, expected %0d",
             row,
             col,
             resp,
             merge_resp[row][col]
             ));
      end
    end
  end
  quiesce();
  for (int ch = 0; ch < 35; ch++) host.read_reg(ch_status_addr(ch), value);
  // Stop cancels a pending start at once
  host.expect_reg(ch_status_addr(4 * 5 + KIND_STOP), 0, 32'h3, "start cancelled by a stop");
  host.expect_reg(ch_status_addr(5 * 5 + KIND_STOP), 0, 32'h3, "handoff start cancelled by a stop");
  feed_start();

  // Limits, on a spare idle channel
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), INC_MIN - 1, 0, 0,
                    host.now_count() + 5000);
  host.commit_expect(spare, KIND_START, RESP_SLVERR, "increment below the limit");
  host.stage_words(0, 0, INC_LIMIT, 0);
  host.commit_expect(spare, KIND_START, RESP_SLVERR, "increment at the upper limit");
  host.stage_words(0, 32'h0100_0000, INC_LIMIT - 32'h10, 32'h1000_0000);
  host.commit_expect(spare, KIND_START, RESP_SLVERR, "Doppler term past the upper limit");
  host.stage_words(0, 32'hFF00_0000, INC_MIN + 32'h10, 32'h1000_0000);
  host.commit_expect(spare, KIND_START, RESP_SLVERR, "Doppler term below the lower limit");
  host.stage_words(0, 0, inc, 0);
  host.stage_phase(host.fast_len, 0, 1'b0);
  host.commit_expect(spare, KIND_START, RESP_SLVERR, "start chip not below L");
  host.stage_phase(0, 0, 1'b0);
  host.stage_handoff(host.now_count() - 1000);
  host.commit_expect(spare, KIND_START_HO, RESP_SLVERR, "T_start before T_s");
  host.stage_handoff(host.now_count() + 5000);
  host.write_reg(REG_STG_HO_ERA, 5);
  host.commit_expect(spare, KIND_START_HO, RESP_SLVERR, "handoff from another era");
  if (!HAS_GLONASS) begin
    host.stage_direct(1'b1, 0, random_carrier(), inc, 0, 0, host.now_count() + 5000);
    host.commit_expect(spare, KIND_START, RESP_SLVERR, "single-register start without GLONASS");
    host.commit_expect(1 * 5 + 0, KIND_RECONF, RESP_SLVERR,
                       "single-register reconfigure without GLONASS");
    host.commit_expect(1 * 5 + 1, KIND_RETUNE, RESP_OKAY, "retune takes no code mode");
  end
  host.wait_count(t0 + 7 * period);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_late_in_gap();
  int unsigned inc = 32'h1800_0000;
  longint period;
  longint c0;

  test_setup(10.0, 100.0, 2.5, 2.0, 12.0);
  bring_up();
  period = (longint'(host.fast_len) << 32) / inc;
  for (int c = 0; c < 4; c++)
    host.start_fast(c, random_carrier(), inc, host.rand_below(host.fast_len), host.rand32(),
                    host.now_count() + 2000);
  host.wait_count(host.now_count() + 2000 + period);

  // Blocks 8 to 29 of the burst are dropped: samples c0 + 64 to c0 + 239
  quiesce();
  c0 = kap_dpi_count();
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0, c0 + 100);
  host.commit_expect(5, KIND_START, RESP_OKAY, "start inside the coming gap");
  host.stage_t_start(c0 + 243);
  host.commit_expect(6, KIND_START, RESP_OKAY, "start just after the coming gap");
  host.write_reg(REG_LATCH_T_LO, 32'(c0 + 150));
  host.write_reg(REG_LATCH_T_HI, 32'(c0 >> 32));
  host.write_reg(REG_LATCH_ARM, 1);
  overflow_burst(30);
  host.wait_samples(2000);
  host.expect_reg(REG_LATCH_STATUS, 32'h401, 32'h7FF, "latch inside a dropped span is late");
  expect_irq_bits((1 << IRQ_START_LATE) | (1 << IRQ_LATCH_LATE), 32'h70, "late start and latch");
  host.expect_reg(ch_status_addr(5), 0, 32'h3, "start inside a dropped span");
  host.expect_reg(ch_status_addr(6), 1, 32'h3, "start after the dropped span");
  host.wait_count(host.now_count() + period * 2);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_core_reset_rebring();
  int sats[$];
  int unsigned value;

  test_setup(10.0, 100.0, 2.5, 2.0, 12.0);
  for (int prn = 1; prn <= 8; prn++)
    sats.push_back(kap_dpi_if_add_gps(prn, -3000.0 + 700.0 * prn, 90.0 * prn, 46.0, 1));
  gap_percent = 10;
  bring_up();
  for (int c = 0; c < 6; c++) host.start_on_sat(c, sats[c], host.now_count() + 2000);
  host.wait_samples(10000 * 3 / 2 + 2000);
  core_reset_pulse(30);
  host.core_wait(20);
  for (int c = 0; c < CHANNELS; c++)
    host.expect_reg(ch_status_addr(c), 0, 32'hFFFF_F8FF, "channel after core reset");
  // The same channels, other codes and Doppler
  for (int c = 0; c < 6; c++) host.start_on_sat(c, sats[7-c], host.now_count() + 2000);
  host.wait_samples(10000 * 2 + 2000);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_commits_300();
  int unsigned inc = 32'h1000_0000;
  longint period;
  longint t0;
  int resp;

  test_setup(16.0, 160.0, 4.0, 2.0, 12.0);
  bring_up();
  period = longint'(host.fast_len) * 16;
  t0 = align8(host.now_count() + 3000);
  host.start_fast(0, random_carrier(), inc, 0, 0, t0);
  host.wait_count(t0 + period + 800);

  // 300 commits in one epoch: each replaces the one before, only the last lands
  for (int k = 0; k < 300; k++) begin
    if (k % 2) begin
      host.commit_expect(0, KIND_RETUNE, RESP_OKAY, "retune in a burst");
    end else begin
      host.write_reg(REG_STG_CARR_IF, random_carrier());
      host.commit_expect(0, KIND_RECONF, RESP_OKAY, "reconfigure in a burst");
    end
  end
  // The start took sequence 1
  host.expect_reg(ch_status_addr(0), (301 % 256) << 16 | 32'h3, 32'h00FF_0003,
                  "sequence after 300 commits");
  host.wait_count(t0 + 2 * period + 1000);

  // A second burst running across an epoch
  host.wait_count(t0 + 3 * period - 200);
  for (int k = 0; k < 300; k++) begin
    host.write_reg(REG_STG_CARR_IF, random_carrier());
    host.commit(0, k % 2 ? KIND_RETUNE : KIND_RECONF, resp);
    if (resp != RESP_OKAY) fail($sformatf("commit %0d of the second burst refused", k));
  end
  host.wait_count(t0 + 5 * period);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_start_replace_race();
  int unsigned inc = 32'h1F00_0000;
  int trials = 160;
  int trial = 0;
  int stride = 24;
  longint base;
  int replaced = 0;
  int taken = 0;
  int latency[2];
  int block_cycles;

  test_setup(16.0, 160.0, 4.0, 2.0, 30.0);
  bring_up();
  block_cycles = 8 * int'(sample_half / core_half);

  // Decision latency of a start and of a stop, so the sweep can be centred on the
  // moment a decision meets the slot
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, host.fast_len - 2, 0,
                    host.now_count() + 100000);
  host.commit_expect(0, KIND_START, RESP_OKAY, "calibration start");
  latency[0] = int'((host.last_write_response - host.last_write_accept) / (2 * core_half));
  host.commit_expect(0, KIND_STOP, RESP_OKAY, "calibration stop cancels it");
  latency[1] = int'((host.last_write_response - host.last_write_accept) / (2 * core_half));

  // Each channel's start lands stride blocks after the previous one. The second
  // commit (a new start or a stop, alternately) is written so that its response
  // would return off cycles after the block holding T_start is complete, off from
  // -80 to +79.
  while (trial < trials) begin
    longint t_start[64];
    base = align8(host.now_count() + 2000);
    for (int c = 0; c < CHANNELS && trial + c < trials; c++) begin
      t_start[c] = base + 8 * stride * c + (c % 8);
      host.start_fast(c, random_carrier(), inc, host.fast_len - 2, 0, t_start[c]);
    end
    for (int c = 0; c < CHANNELS && trial < trials; c++) begin
      int off = trial - 80;
      int kind = trial % 2;
      int lead = latency[kind] - off;
      int back = lead > 0 ? (lead + block_cycles - 1) / block_cycles : 0;
      longint block_end = (t_start[c] / 8) * 8 + 8;
      if (kind == 0) host.stage_t_start(t_start[c] + 3000);
      while (kap_dpi_count() < block_end - 8 * back) @(negedge clk_core);
      host.core_wait(back * block_cycles - lead);
      if (kind) begin
        host.commit(c, KIND_STOP, resp_scratch);
      end else begin
        host.commit(c, KIND_START, resp_scratch);
        if (resp_scratch == RESP_OKAY) replaced++;
        else taken++;
      end
      trial++;
    end
    host.wait_count(base + 8 * stride * CHANNELS + 4000);
    for (int c = 0; c < CHANNELS; c++) host.commit(c, KIND_STOP, resp_scratch);
    host.wait_count(host.now_count() + 5000);
  end
  result_detail = $sformatf(
      {
        ", second commit swept over %0d cycles around T_start: the new start replaced ",
        "the pending one %0d times and met an active channel %0d times"
      },
      trials,
      replaced,
      taken
  );
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_start_across_sample_reset();
  int unsigned inc = 32'h1800_0000;
  longint period;

  test_setup(10.0, 100.0, 2.5, 2.0, 12.0);
  bring_up();
  period = (longint'(host.fast_len) << 32) / inc;
  host.start_fast(0, random_carrier(), inc, 0, 0, host.now_count() + 1500);
  host.start_fast(1, random_carrier(), inc, 0, 0, host.now_count() + 20000);
  host.wait_samples(4000);
  sample_reset_pulse(8);
  host.wait_count(host.now_count() + 20000);
  expect_irq_bits(32'h11, 32'h11, "gap and late start");
  host.expect_reg(ch_status_addr(1), 0, 32'h3,
                  "start across a sample reset leaves the channel idle");
  host.wait_count(host.now_count() + period);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_reconfig_same_cycle_epoch();
  int unsigned inc = 32'h1000_0000;
  longint period;
  longint start[8];
  int trial = 0;
  int n = CHANNELS < 8 ? CHANNELS : 8;

  test_setup(16.0, 160.0, 4.0, 2.0, 20.0);
  bring_up();
  period = longint'(host.fast_len) * 16;
  for (int c = 0; c < n; c++) begin
    start[c] = align8(host.now_count() + 3000) + c;
    host.start_fast(c, random_carrier(), inc, 0, 0, start[c]);
    host.wait_samples(period / n);
  end

  // The COMMIT write is accepted d cycles from the clock edge that presents the
  // epoch sample, d from -8 to +7
  for (int k = 1; k <= 4; k++) begin
    for (int c = 0; c < n; c++) begin
      longint e = start[c] + k * period;
      int d = trial % 16 - 8;
      int ratio = int'(sample_half / core_half);
      host.wait_count(e - period / 3);
      host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0, 0);
      while (samples_accepted < e) @(negedge clk_core);
      host.core_wait(ratio + d - 1);
      host.commit_expect(c, KIND_RECONF, RESP_OKAY, "reconfigure at the epoch");
      trial++;
    end
  end
  host.wait_count(host.now_count() + 2 * period);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_two_writes_one_epoch();
  int unsigned inc = 32'h1000_0000;
  longint period;
  longint t0;
  int n = CHANNELS < 8 ? CHANNELS : 8;

  test_setup(16.0, 160.0, 4.0, 2.0, 12.0);
  gap_percent = 10;
  bring_up();
  period = longint'(host.fast_len) * 16;
  t0 = align8(host.now_count() + 3000);
  for (int c = 0; c < n; c++) host.start_fast(c, random_carrier(), inc, 0, 0, t0 + c);
  host.wait_count(t0 + period + 500);

  // Pairs within one epoch
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, 0, 0, 0);
  host.commit_expect(0, KIND_RECONF, RESP_OKAY, "reconfigure A");
  host.write_reg(REG_STG_CARR_IF, random_carrier());
  host.commit_expect(0, KIND_RECONF, RESP_OKAY, "reconfigure B replaces A");
  host.commit_expect(1, KIND_RETUNE, RESP_OKAY, "retune A");
  host.commit_expect(1, KIND_RECONF, RESP_OKAY, "reconfigure B replaces a retune");
  host.commit_expect(2, KIND_RECONF, RESP_OKAY, "reconfigure A");
  host.commit_expect(2, KIND_STOP, RESP_OKAY, "stop replaces a reconfigure");
  host.commit_expect(3, KIND_RECONF, RESP_OKAY, "reconfigure A");
  host.commit_expect(3, KIND_RETUNE, RESP_OKAY, "retune replaces a reconfigure");
  host.commit_expect(6, KIND_STOP, RESP_OKAY, "stop");
  host.commit_expect(6, KIND_RECONF, RESP_SLVERR, "reconfigure after a pending stop");
  host.commit_expect(7, KIND_RETUNE, RESP_OKAY, "retune A");
  host.commit_expect(7, KIND_RETUNE, RESP_OKAY, "retune B");

  // One before the epoch and one after it
  host.wait_count(t0 + 2 * period - 600);
  host.write_reg(REG_STG_CARR_IF, random_carrier());
  host.commit_expect(4, KIND_RECONF, RESP_OKAY, "reconfigure before the epoch");
  host.commit_expect(5, KIND_RECONF, RESP_OKAY, "reconfigure close to the epoch");
  host.wait_count(t0 + 2 * period + 4);
  while (samples_accepted < t0 + 2 * period + 5) @(negedge clk_core);
  host.write_reg(REG_STG_CARR_IF, random_carrier());
  host.commit_expect(5, KIND_RECONF, RESP_OKAY, "second reconfigure at the epoch");
  host.wait_count(t0 + 2 * period + 800);
  host.commit_expect(4, KIND_RECONF, RESP_OKAY, "reconfigure after the epoch");
  host.wait_count(t0 + 4 * period + 500);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic test_loop_late_silent();
  int unsigned inc = 32'h1000_0000;
  longint period;
  longint t0;
  int unsigned value;
  int n = CHANNELS < 8 ? CHANNELS : 8;
  bit watching = 1'b1;

  test_setup(16.0, 160.0, 4.0, 2.0, 20.0);
  gap_percent = 10;
  bring_up();
  host.write_reg(REG_IRQ_ENABLE, 1 << IRQ_LOOP_LATE);
  fork
    while (watching) begin
      @(negedge clk_core);
      if (irq) begin
        fail("irq raised with only LOOP_LATE enabled");
        watching = 1'b0;
      end
    end
  join_none
  period = longint'(host.fast_len) * 16;
  t0 = align8(host.now_count() + 3000);
  for (int c = 0; c < n; c++)
    host.start_fast(c, random_carrier(), inc, host.rand_below(host.fast_len), host.rand32(),
                    t0 + 13 * c);

  for (int step = 0; step < 6; step++) begin
    host.wait_count(t0 + (step + 1) * period + 300);
    for (int c = 0; c < n; c++) begin
      int kind = (c + step) % 4;
      host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc, host.rand_below(
                        host.fast_len - 2), host.rand32(), host.now_count() + 2000);
      if (kind == 0) begin
        host.commit(c, KIND_RECONF, resp_scratch);
      end else if (kind == 1) begin
        host.write_reg(REG_STG_CODE_CHIP, 32'h8000_0000 | host.rand_below(host.fast_len - 2));
        host.commit(c, KIND_RECONF, resp_scratch);
      end else if (kind == 2) begin
        host.commit(c, KIND_RETUNE, resp_scratch);
      end else begin
        host.commit(c, KIND_STOP, resp_scratch);
        if (resp_scratch == RESP_OKAY) begin
          host.wait_count(host.now_count() + 40);
        end
        host.commit(c, KIND_START, resp_scratch);
      end
    end
    host.read_reg(REG_IRQ_STATUS, value);
    if (value[IRQ_LOOP_LATE]) fail("LOOP_LATE raised");
  end
  host.wait_count(t0 + 8 * period);
  watching = 1'b0;
  expect_irq_bits(0, 1 << IRQ_LOOP_LATE, "LOOP_LATE never raised");
  finish_test();
endtask

// ----------------------------------------------------------------------------
// The stream is held from before the first epoch, so the 64 first records fill
// the FIFO to its 512 beats. Six beats then leave, and every record of the second
// epoch meets 506 held beats and is dropped whole.
task automatic test_meas_drop_full_fifo();
  int unsigned inc = 32'h1FFF_FF00;
  longint t0;
  longint period;
  longint t_from;
  longint t_to;
  int passed_through = 0;

  test_setup(16.0, 160.0, 4.0, 2.0, 12.0);
  void'(kap_dpi_if_add_gps(3, 500.0, 10.0, 50.0, 0));
  if (CHANNELS != 64 || !host.fast_glonass) fail("needs 64 channels and the 511-chip code");
  bring_up();
  period = longint'(host.fast_len) * 8;
  t0 = align8(host.now_count() + 6000);
  stream_credit = 0;
  for (int c = 0; c < CHANNELS; c++) host.start_fast(c, random_carrier(), inc, 0, 0, t0);

  host.wait_count(t0 + period + 2000);
  host.expect_reg(REG_MEAS_LEVEL, 512, 32'hFFFF_FFFF, "first records held in a full FIFO");
  stream_credit = 6;
  wait (stream_credit == 0);
  host.core_wait(8);
  host.expect_reg(REG_MEAS_LEVEL, 506, 32'hFFFF_FFFF, "six beats taken");
  t_from = $time;

  // Every channel loses its second dump's record
  host.wait_count(t0 + 2 * period + 2000);
  t_to = $time;
  for (int c = 0; c < CHANNELS; c++) kap_dpi_record_lost(t_from, t_to, c, 1);
  host.expect_reg(REG_MEAS_DROPS, CHANNELS, 32'hFFFF_FFFF, "second records dropped");
  host.expect_reg(REG_MEAS_LEVEL, 506, 32'hFFFF_FFFF, "FIFO unchanged by the drops");
  stream_credit = -1;

  host.wait_count(t0 + 4 * period + 500);
  quiesce();
  drain_stream();
  foreach (records[k]) begin
    longint e = rec_epoch_sample(records[k][1]);
    if (e > t0 + period + period / 2 && e < t0 + 2 * period + period / 2) passed_through++;
  end
  if (passed_through != 0) fail($sformatf("%0d second-epoch records came through", passed_through));
  meas_drops_expected = CHANNELS;
  result_detail = $sformatf(", %0d records dropped at the full FIFO", CHANNELS);
  finish_test();
endtask

// ----------------------------------------------------------------------------
// A reconfigure without a jump lowers the increment at an epoch whose carried
// fraction lies between the new and the old increment, so the first dump under the
// new increment is one sample shorter than the later ones
task automatic test_landing_lower_increment();
  longint span = longint'(SINGLE_LEN) << 32;
  int unsigned inc_new = int'(span / 4543);
  int unsigned inc_old = inc_new + inc_new / 64;
  int unsigned carried = (inc_old + inc_new) / 2;
  int lead = 2400;
  longint start_phase;
  longint t_start;
  longint epoch;
  longint previous = -1;
  bit found = 1'b0;

  test_setup(16.0, 160.0, 4.0, 2.0, 12.0);
  void'(kap_dpi_if_add_gps(3, 500.0, 10.0, 50.0, 0));
  if (!host.fast_glonass) fail("needs the 511-chip code");
  bring_up();
  start_phase = span + longint'(carried) - longint'(lead) * longint'(inc_old);
  t_start = align8(host.now_count() + 3000);
  epoch = t_start + lead;
  host.start_fast(0, random_carrier(), inc_old, int'(start_phase >> 32), start_phase[31:0],
                  t_start);

  host.wait_count(t_start + 200);
  host.stage_direct(host.fast_glonass, host.fast_prn, random_carrier(), inc_new, 0, 0, 0);
  host.commit_expect(0, KIND_RECONF, RESP_OKAY, "reconfigure to the lower increment");
  if (host.now_count() + 200 > epoch) fail("reconfigure written too close to the landing epoch");
  host.wait_count(epoch + 4 * 4544 + 500);

  foreach (records[k]) begin
    if (rec_channel(records[k][0]) != 0) continue;
    if (records[k][0][49] && !records[k][0][48]) begin
      found = 1'b1;
      if (previous != epoch || rec_epoch_sample(records[k][1]) - previous != 4542 ||
          records[k][3][31:0] != inc_new) begin
        fail($sformatf("first dump after the landing: epoch 0x%0h after 0x%0h, increment 0x%08x",
                       rec_epoch_sample(records[k][1]), previous, records[k][3][31:0]));
      end
    end
    previous = rec_epoch_sample(records[k][1]);
  end
  if (!found) fail("no record of the reconfigured run");
  result_detail = $sformatf(", first dump of 4542 samples at increment 0x%08x after 0x%08x",
                            inc_new, inc_old);
  finish_test();
endtask

// ----------------------------------------------------------------------------
task automatic run_test(input string name);
  case (name)
    "one_channel": test_one_channel();
    "all_channels_32msps": test_all_channels_32msps();
    "epoch_lane0_lane7": test_epoch_lane0_lane7();
    "all_epochs_one_pass": test_all_epochs_one_pass();
    "sample_overflow": test_sample_overflow();
    "overflow_saturated": test_overflow_saturated();
    "latch_common": test_latch_common();
    "latch_mid_pass": test_latch_mid_pass();
    "reset_core_alone": test_reset_core_alone();
    "reset_sample_alone": test_reset_sample_alone();
    "commit_after_slot": test_commit_after_slot();
    "jump_last_chips": test_jump_last_chips();
    "merge_table": test_merge_table();
    "late_in_gap": test_late_in_gap();
    "core_reset_rebring": test_core_reset_rebring();
    "commits_300": test_commits_300();
    "start_replace_race": test_start_replace_race();
    "start_across_sample_reset": test_start_across_sample_reset();
    "reconfig_same_cycle_epoch": test_reconfig_same_cycle_epoch();
    "two_writes_one_epoch": test_two_writes_one_epoch();
    "loop_late_silent": test_loop_late_silent();
    "meas_drop_full_fifo": test_meas_drop_full_fifo();
    "landing_lower_increment": test_landing_lower_increment();
    default: begin
      $display("FAIL %s seed %0d: no such test", name, seed);
      $error("unknown test");
      $finish;
    end
  endcase
endtask
