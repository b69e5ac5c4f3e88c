// Interference mitigation: register tasks and operation tests, selected by +TEST

// Registers
localparam logic [15:0] REG_IMF_CTRL = 16'h4000;
localparam logic [15:0] REG_IMF_BLANK = 16'h4004;
localparam logic [15:0] REG_IMF_BLANK_THR = 16'h4008;
localparam logic [15:0] REG_IMF_BLANK_LIMIT = 16'h400C;
localparam logic [15:0] REG_IMF_N1_CFG = 16'h4010;
localparam logic [15:0] REG_IMF_N1_Z = 16'h4014;
localparam logic [15:0] REG_IMF_N2_CFG = 16'h4018;
localparam logic [15:0] REG_IMF_N2_Z = 16'h401C;
localparam logic [15:0] REG_IMF_GAIN = 16'h4020;
localparam logic [15:0] REG_IMF_APPLY = 16'h4030;
localparam logic [15:0] REG_IMF_APPLY_STATUS = 16'h4034;
localparam logic [15:0] REG_IMF_STAT_WINDOW = 16'h4040;
localparam logic [15:0] REG_IMF_STAT_APPLY = 16'h4044;
localparam logic [15:0] REG_IMF_STAT_APPLY_COUNT = 16'h4048;
localparam logic [15:0] REG_IMF_STAT_GAIN = 16'h4064;
localparam logic [15:0] REG_IMF_STAT_FLAGS = 16'h407C;

// Status words, by register order from IMF_STAT_WINDOW
localparam int IMF_WORD_WINDOW = 0;
localparam int IMF_WORD_APPLY = 1;
localparam int IMF_WORD_APPLY_COUNT = 2;
localparam int IMF_WORD_N1_PIN = 4;
localparam int IMF_WORD_GAIN = 9;
localparam int IMF_WORD_THR = 10;
localparam int IMF_WORD_BLANKED_TOTAL = 13;

localparam int IMF_LATENCY = 19;
localparam int IMF_MODE_OFF = 0;
localparam int IMF_MODE_MONITOR = 1;
localparam int IMF_MODE_AUTO = 2;
localparam int IMF_MODE_FORCED = 3;

localparam int IRQ_IMF_ENGAGE = 11;
localparam int IRQ_IMF_RELEASE = 12;
localparam int IRQ_IMF_BLANK_LIMIT = 13;
localparam int unsigned IRQ_IMF_ALL = 32'h0000_3800;

typedef int unsigned imf_set_t[9];
typedef int unsigned imf_status_t[16];

// ----------------------------------------------------------------------------
// Register tasks

function automatic int unsigned imf_ctrl(input bit blank_en, input bit blank_adapt,
                                         input int mode1, input int mode2, input bit gain_auto,
                                         input int win);
  return 32'(blank_en) | (32'(blank_adapt) << 1) | (32'(mode1 & 3) << 2) |
         (32'(mode2 & 3) << 4) | (32'(gain_auto) << 6) | (32'(win & 'h1F) << 8);
endfunction

function automatic int unsigned imf_blank(input int w, input int n, input int pre, input int post);
  return 32'(w & 'h1F) | (32'(n & 'h1F) << 8) | (32'(pre & 'hF) << 16) | (32'(post & 'hFF) << 24);
endfunction

function automatic int unsigned imf_blank_thr(input int thr, input int k);
  return 32'(thr & 'hFFF) | (32'(k & 'h3F) << 16);
endfunction

function automatic int unsigned imf_notch(input int m, input int mu, input int h, input int r_on,
                                          input int r_off);
  return 32'(m & 'hF) | (32'(mu & 'hF) << 4) | (32'(h & 'hF) << 8) | (32'(r_on & 'hFF) << 16) |
         (32'(r_off & 'hFF) << 24);
endfunction

// A zero on the unit circle at hz, 14 fractional bits
function automatic int unsigned imf_zero(input real hz, input real fs);
  real angle = 2.0 * 3.14159265358979 * hz / fs;
  int re = int'($floor(16384.0 * $cos(angle) + 0.5));
  int im = int'($floor(16384.0 * $sin(angle) + 0.5));
  if (re > 32767) re = 32767;
  if (im > 32767) im = 32767;
  return {16'(im), 16'(re)};
endfunction

function automatic int unsigned imf_gain(input int g, input int low, input int high);
  return 32'(g & 'h3F) | (32'(low & 'hFF) << 8) | (32'(high & 'hFF) << 16);
endfunction

function automatic void imf_reset_set(output imf_set_t set);
  set = '{
      32'h0000_0A00,
      32'h1004_0408,
      32'h0018_0100,
      32'h0000_0020,
      32'h1830_0426,
      32'h0000_4000,
      32'h1830_0426,
      32'h0000_4000,
      32'h0050_3820
  };
endfunction

task automatic imf_write_set(input imf_set_t set);
  for (int k = 0; k < 9; k++) host.write_reg(32'(REG_IMF_CTRL) + 32'(4 * k), set[k]);
endtask

// Writes IMF_APPLY and returns the sequence number IMF_APPLY_STATUS gives for it
task automatic imf_apply(output int unsigned seq);
  int unsigned status;
  host.write_reg(REG_IMF_APPLY, 32'h1);
  host.read_reg(REG_IMF_APPLY_STATUS, status);
  seq = status & 32'hF;
endtask

// A consistent status set: IMF_STAT_WINDOW takes the copy, the others read it
task automatic imf_read_status(output imf_status_t words);
  for (int k = 0; k < 16; k++) host.read_reg(32'(REG_IMF_STAT_WINDOW) + 32'(4 * k), words[k]);
endtask

// Waits until BUSY clears for apply seq, then until a window end after the load
// reports it. Returns the reported output count at the load step minus IMF_LATENCY.
task automatic imf_wait_loaded(input int unsigned seq, input string what,
                               output int unsigned count, output imf_status_t words);
  int unsigned status;
  int polls = 0;
  count = 0;
  do begin
    host.read_reg(REG_IMF_APPLY_STATUS, status);
    if (status[4] || status[3:0] != seq[3:0]) host.core_wait(20);
    polls++;
  end while ((status[4] || status[3:0] != seq[3:0]) && polls < 4000);
  if (status[4] || status[3:0] != seq[3:0]) begin
    fail($sformatf("%s: IMF_APPLY_STATUS 0x%08x, apply %0d never loaded", what, status, seq));
    return;
  end
  polls = 0;
  do begin
    imf_read_status(words);
    polls++;
    if (!words[IMF_WORD_APPLY][4] || words[IMF_WORD_APPLY][3:0] != seq[3:0]) host.core_wait(200);
  end while ((!words[IMF_WORD_APPLY][4] || words[IMF_WORD_APPLY][3:0] != seq[3:0]) && polls < 2000);
  if (!words[IMF_WORD_APPLY][4] || words[IMF_WORD_APPLY][3:0] != seq[3:0]) begin
    fail($sformatf("%s: IMF_STAT_APPLY 0x%08x never reported apply %0d", what,
                   words[IMF_WORD_APPLY], seq));
    return;
  end
  count = words[IMF_WORD_APPLY_COUNT];
  host.note($sformatf("%s: apply %0d loaded at output count %0d (window %0d)", what, seq, count,
                      words[IMF_WORD_WINDOW]));
endtask

task automatic imf_set_apply(input imf_set_t set, input string what, output int unsigned count);
  int unsigned seq;
  imf_status_t words;
  imf_write_set(set);
  imf_apply(seq);
  imf_wait_loaded(seq, what, count, words);
endtask

// Waits for any of the IRQ_STATUS bits in mask, up to limit samples
task automatic imf_wait_irq(input int unsigned mask, input longint limit, input string what,
                            output int unsigned seen);
  longint target = samples_accepted + limit;
  seen = 0;
  while ((seen & mask) == 0 && samples_accepted < target) begin
    host.read_reg(REG_IRQ_STATUS, seen);
    host.core_wait(100);
  end
  if ((seen & mask) == 0) fail($sformatf("%s: IRQ_STATUS 0x%04x after %0d samples", what, seen, limit));
endtask

// Every channel's dumps follow one another at one code period, so no sample was lost
// or repeated across an apply
task automatic imf_check_continuity(input string what);
  longint last[int];
  longint first_gap[int];
  int bad = 0;
  foreach (records[k]) begin
    int ch = rec_channel(records[k][0]);
    longint e = rec_epoch_sample(records[k][1]);
    if (last.exists(ch)) begin
      longint gap = e - last[ch];
      if (!first_gap.exists(ch)) first_gap[ch] = gap;
      else if (gap < first_gap[ch] - 1 || gap > first_gap[ch] + 1) begin
        bad++;
        if (bad <= 4)
          fail($sformatf("%s: channel %0d epochs 0x%0h and 0x%0h are %0d samples apart, not %0d",
                         what, ch, last[ch], e, gap, first_gap[ch]));
      end
    end
    last[ch] = e;
  end
endtask

// A sample reset with the count read while the domain is held, released at a chosen
// time; an IMF access goes out in the first core cycle after the release
task automatic imf_sample_reset(input int hold_cycles);
  int unsigned lo;
  int unsigned hi;
  int unsigned value;
  int resp;
  rst_sample_n = 1'b0;
  kap_dpi_sample_reset($time);
  pack_phase = 0;
  host.core_wait(60);
  host.read_reg(REG_SAMPLE_COUNT_LO, lo);
  host.read_reg(REG_SAMPLE_COUNT_HI, hi);
  kap_dpi_resolve_count($time, {hi[15:0], lo});
  repeat (hold_cycles) @(negedge clk_sample);
  sample_hold = 1'b1;
  @(negedge clk_sample);
  rst_sample_n = 1'b1;
  @(negedge clk_core);
  fork
    host.axi_read(REG_IMF_APPLY_STATUS, value, resp);
    host.axi_write(REG_IMF_BLANK_LIMIT, 32'h40, 4'hF, resp_scratch);
  join
  if (resp != RESP_OKAY) fail("IMF_APPLY_STATUS read in the first cycle after a sample reset");
  if (resp_scratch != RESP_OKAY) fail("IMF write in the first cycle after a sample reset");
  @(posedge clk_sample);
  @(posedge clk_sample);
  sample_hold = 1'b0;
endtask

// A core reset with samples running, released with IMF accesses in its first cycle
task automatic imf_core_reset(input int cycles);
  int unsigned value;
  int resp;
  @(negedge clk_core);
  rst_core_n = 1'b0;
  kap_dpi_core_reset($time);
  host.core_wait(cycles);
  while (!host.idle()) @(negedge clk_core);
  sample_hold = 1'b1;
  @(negedge clk_sample);
  @(negedge clk_core);
  rst_core_n = 1'b1;
  kap_dpi_core_release($time);
  fork
    begin
      host.axi_read(REG_IMF_CTRL, value, resp);
      if (resp != RESP_OKAY || value != 32'h0000_0A00)
        fail($sformatf("first IMF_CTRL read after core reset: %0d 0x%08x", resp, value));
    end
    begin
      host.axi_write(REG_IMF_GAIN, 32'h0050_3821, 4'hF, resp);
      if (resp != RESP_OKAY) fail($sformatf("first IMF write after core reset: %0d", resp));
    end
  join
  repeat (6) @(negedge clk_sample);
  sample_hold = 1'b0;
endtask

// Range checks: a value out of range gets SLVERR and leaves the register as it was
task automatic imf_register_checks();
  int unsigned refused[$];
  int unsigned addr[$];
  int unsigned old_value;
  int unsigned value;
  int resp;
  addr = '{REG_IMF_CTRL, REG_IMF_CTRL, REG_IMF_BLANK, REG_IMF_BLANK, REG_IMF_BLANK_THR,
           REG_IMF_N1_CFG, REG_IMF_N1_CFG, REG_IMF_N2_CFG, REG_IMF_N2_CFG, REG_IMF_N2_CFG,
           REG_IMF_GAIN, REG_IMF_GAIN};
  refused = '{imf_ctrl(0, 0, 0, 0, 0, 5), imf_ctrl(0, 0, 0, 0, 0, 17), imf_blank(0, 0, 4, 16),
              imf_blank(8, 9, 4, 16), imf_blank_thr(256, 8), imf_notch(1, 2, 4, 'h30, 'h18),
              imf_notch(10, 2, 4, 'h30, 'h18), imf_notch(6, 2, 0, 'h30, 'h18),
              imf_notch(6, 2, 4, 'h0F, 'h0F), imf_notch(6, 2, 4, 'h30, 'h31),
              imf_gain(32, 'h40, 'h49), imf_gain(32, 'hFF, 'hFF)};
  foreach (refused[k]) begin
    host.read_reg(addr[k], old_value);
    host.axi_write(addr[k], refused[k], 4'hF, resp);
    if (resp != RESP_SLVERR)
      fail($sformatf("IMF write of 0x%08x to 0x%04x not refused", refused[k], addr[k]));
    host.expect_reg(addr[k], old_value, 32'hFFFF_FFFF, "register after a refused write");
  end

  // Limits themselves are taken; reserved bits read 0
  host.write_reg(REG_IMF_CTRL, imf_ctrl(0, 0, 0, 0, 0, 16) | 32'h0000_E080);
  host.expect_reg(REG_IMF_CTRL, imf_ctrl(0, 0, 0, 0, 0, 16), 32'hFFFF_FFFF, "WIN 16");
  host.write_reg(REG_IMF_GAIN, imf_gain(63, 'h40, 'h4A));
  host.write_reg(REG_IMF_N1_CFG, imf_notch(9, 15, 15, 'h10, 'h10));
  host.write_reg(REG_IMF_BLANK, imf_blank(16, 16, 15, 255));
  host.axi_write(REG_IMF_STAT_FLAGS, 32'hFFFF_FFFF, 4'hF, resp);
  if (resp != RESP_OKAY) fail("write to a read-only IMF register not OKAY");
  host.axi_write(REG_IMF_CTRL, 32'h0000_0A00, 4'h3, resp);
  if (resp != RESP_SLVERR) fail("IMF write with a partial strobe not refused");
  foreach (addr[k]) host.read_reg(addr[k], value);
  host.expect_reg(REG_IMF_APPLY, 0, 32'hFFFF_FFFF, "IMF_APPLY reads 0");
  foreach (value_unmapped_imf[k]) begin
    host.axi_read(value_unmapped_imf[k], value, resp);
    if (resp != RESP_SLVERR || value != 0)
      fail($sformatf("read of unmapped 0x%04x: %0d 0x%08x", value_unmapped_imf[k], resp, value));
  end
endtask

int unsigned value_unmapped_imf[5] = '{32'h4024, 32'h402C, 32'h4038, 32'h4080, 32'h40FC};

// Channels on the synthesizer's satellites, one per satellite in turn
task automatic imf_start_channels(input int sats[$], input int count);
  for (int ch = 0; ch < count; ch++) host.start_on_sat(ch, sats[ch%sats.size()], host.now_count() + 3000);
endtask

// ----------------------------------------------------------------------------
// An apply while 64 channels track at 32 MSPS: a forced notch and the blanker come
// in at one output sample, and no sample is dropped or moved
task automatic test_imf_apply_64ch_32msps();
  int sats[$];
  int unsigned drops;
  int unsigned count;
  imf_set_t set;

  test_setup(32.0, 400.0, 6.0, 2.0, 20.0);
  for (int prn = 1; prn <= 10; prn++) begin
    sats.push_back(kap_dpi_if_add_gps(prn, -4000.0 + 800.0 * prn, 37.0 * prn, 44.0 + prn % 6, 1));
  end
  if (HAS_GLONASS) sats.push_back(kap_dpi_if_add_glonass(2000.0, 123.5, 46.0, 1));
  bring_up();
  host.write_reg(REG_IRQ_ENABLE, 32'h0000_0001);
  imf_start_channels(sats, CHANNELS);
  host.wait_samples(32000 * 3 / 2);

  imf_reset_set(set);
  set[0] = imf_ctrl(1'b1, 1'b0, IMF_MODE_FORCED, IMF_MODE_MONITOR, 1'b0, 8);
  set[1] = imf_blank(8, 3, 4, 8);
  set[2] = imf_blank_thr(208, 24);
  set[4] = imf_notch(6, 6, 2, 'h30, 'h18);
  set[5] = imf_zero(1.5e6, 32.0e6);
  set[6] = imf_notch(7, 8, 2, 'h30, 'h18);
  set[7] = imf_zero(-2.5e6, 32.0e6);
  set[8] = imf_gain(34, 'h38, 'h50);
  imf_set_apply(set, "apply at 32 MSPS", count);
  host.wait_samples(32000 * 2);
  quiesce();
  host.read_reg(REG_SAMPLE_DROPS, drops);
  if (drops != 0) fail($sformatf("%0d blocks dropped across the apply", drops));
  if (irq) fail("irq raised by a sample overflow");
  imf_check_continuity("apply at 32 MSPS");
  result_detail = $sformatf(", %0d channels at 32 MSPS, change at output count %0d, SAMPLE_DROPS %0d",
                            CHANNELS, count, drops);
  finish_test();
endtask

// ----------------------------------------------------------------------------
// A stage in auto mode engages on a CW that comes up in the IF while four channels
// track, and releases when it goes away
task automatic test_imf_engage_release_tracking();
  int sats[$];
  int cw;
  int unsigned count;
  int unsigned seen;
  imf_set_t set;
  imf_status_t words;

  test_setup(16.0, 160.0, 4.092, 2.0, 30.0);
  sats.push_back(kap_dpi_if_add_gps(7, 1200.0, 100.25, 48.0, 1));
  sats.push_back(kap_dpi_if_add_gps(19, -2500.0, 640.0, 46.0, 1));
  cw = kap_dpi_if_add_cw(1.3e6, 10.0, 0.0, 0.0);
  kap_dpi_if_cw_enable(cw, 0);
  bring_up();
  host.write_reg(REG_IRQ_ENABLE, IRQ_IMF_ALL);
  imf_start_channels(sats, CHANNELS < 4 ? CHANNELS : 4);

  imf_reset_set(set);
  set[0] = imf_ctrl(1'b0, 1'b0, IMF_MODE_AUTO, IMF_MODE_OFF, 1'b0, 8);
  set[4] = imf_notch(6, 6, 2, 'h30, 'h18);
  set[5] = imf_zero(kap_dpi_if_cw_hz(cw), 16.0e6);
  imf_set_apply(set, "auto stage", count);
  host.wait_samples(16000);
  imf_read_status(words);
  if (words[IMF_WORD_GAIN][1:0] != 0) fail("stage engaged without interference");

  kap_dpi_if_cw_enable(cw, 1);
  imf_wait_irq(1 << IRQ_IMF_ENGAGE, 16000 * 4, "engage on the CW", seen);
  imf_read_status(words);
  if (!words[IMF_WORD_GAIN][0]) fail("stage 1 not engaged after its engage interrupt");
  host.write_reg(REG_IRQ_STATUS, IRQ_IMF_ALL);
  host.wait_samples(16000 * 2);
  host.expect_reg(REG_IRQ_STATUS, 0, 1 << IRQ_IMF_RELEASE, "no release while the CW is on");

  kap_dpi_if_cw_enable(cw, 0);
  imf_wait_irq(1 << IRQ_IMF_RELEASE, 16000 * 2, "release after the CW", seen);
  imf_read_status(words);
  if (words[IMF_WORD_GAIN][0]) fail("stage 1 still engaged after its release interrupt");
  host.wait_samples(16000 * 2);
  imf_check_continuity("engage and release");
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Applies and register edits while a transfer is in flight, then a sample reset in
// the middle of an edit: each time the sample side runs the last applied set
task automatic test_imf_apply_in_transfer();
  int sats[$];
  int unsigned seq;
  int unsigned seq_b;
  int unsigned count;
  imf_set_t set_a;
  imf_set_t set_b;
  imf_set_t set_c;
  imf_status_t words;

  test_setup(16.0, 160.0, 4.092, 2.0, 30.0);
  sats.push_back(kap_dpi_if_add_gps(7, 1200.0, 100.25, 48.0, 1));
  bring_up();
  imf_start_channels(sats, CHANNELS < 2 ? CHANNELS : 2);

  // Sets that differ in what the status shows; no stage engages, so the output stays
  // the delayed input whichever of them is loaded
  imf_reset_set(set_a);
  set_a[0] = imf_ctrl(1'b0, 1'b0, IMF_MODE_MONITOR, IMF_MODE_OFF, 1'b0, 7);
  set_a[2] = imf_blank_thr(200, 20);
  set_b = set_a;
  set_b[0] = imf_ctrl(1'b0, 1'b0, IMF_MODE_OFF, IMF_MODE_OFF, 1'b0, 6);
  set_b[2] = imf_blank_thr(300, 30);
  set_c = set_b;
  set_c[2] = imf_blank_thr(400, 40);

  // An edit right behind the apply does not reach the transfer
  imf_write_set(set_a);
  host.write_reg(REG_IMF_APPLY, 1);
  imf_write_set(set_b);
  host.read_reg(REG_IMF_APPLY_STATUS, seq);
  seq &= 32'hF;
  imf_wait_loaded(seq, "apply with an edit behind it", count, words);
  if (words[IMF_WORD_THR] != 200) fail($sformatf("threshold %0d after apply A", words[IMF_WORD_THR]));
  for (int k = 0; k < 9; k++)
    host.expect_reg(32'(REG_IMF_CTRL) + 32'(4 * k), set_b[k], 32'hFFFF_FFFF, "edited register");

  // Two applies with one register write between them: the first is still in flight
  // when the second is written
  host.write_reg(REG_IMF_APPLY, 1);
  host.write_reg(REG_IMF_BLANK_THR, set_c[2]);
  host.write_reg(REG_IMF_APPLY, 1);
  host.read_reg(REG_IMF_APPLY_STATUS, seq);
  seq &= 32'hF;
  seq_b = (seq - 1) & 32'hF;
  imf_wait_loaded(seq, "second of two applies", count, words);
  if (words[IMF_WORD_THR] != 400) fail($sformatf("threshold %0d after apply C", words[IMF_WORD_THR]));
  host.wait_samples(4000);

  // A sample reset in the middle of an edit: the applied set is sent again
  fork
    begin
      imf_write_set(set_a);
      imf_write_set(set_b);
    end
    begin
      host.core_wait(30 + int'(host.rand_below(40)));
      imf_sample_reset(8);
    end
  join
  host.wait_samples(2000);
  imf_wait_loaded(seq, "applied set sent again after a sample reset", count, words);
  if (words[IMF_WORD_THR] != 400)
    fail($sformatf("threshold %0d after the sample reset, applied set has 400", words[IMF_WORD_THR]));
  host.expect_reg(REG_IMF_APPLY_STATUS, seq, 32'h1F, "apply status after the reload");
  host.wait_samples(4000);
  result_detail = $sformatf(", apply %0d superseded in flight by %0d", seq_b, seq);
  finish_test();
endtask

// ----------------------------------------------------------------------------
// A read of IMF_STAT_WINDOW alone takes a copy that later reads return, whatever
// windows end in between; a full read then gives the newest set
task automatic test_imf_partial_status_read();
  int sats[$];
  int unsigned count;
  int unsigned window_partial;
  int unsigned value;
  imf_set_t set;
  imf_status_t first;
  imf_status_t late;
  imf_status_t full;

  test_setup(16.0, 160.0, 4.092, 2.0, 20.0);
  sats.push_back(kap_dpi_if_add_gps(7, 1200.0, 100.25, 48.0, 1));
  bring_up();
  imf_start_channels(sats, CHANNELS < 2 ? CHANNELS : 2);

  // Before any IMF_STAT_WINDOW read the copy is 0
  host.expect_reg(REG_IMF_STAT_APPLY, 0, 32'hFFFF_FFFF, "read copy before the first window read");
  imf_register_checks();
  imf_reset_set(set);
  set[0] = imf_ctrl(1'b0, 1'b0, IMF_MODE_MONITOR, IMF_MODE_MONITOR, 1'b0, 6);
  set[4] = imf_notch(5, 4, 3, 'h30, 'h18);
  set[5] = imf_zero(0.7e6, 16.0e6);
  imf_set_apply(set, "monitor stages", count);
  imf_read_status(first);
  host.wait_samples(100);

  host.read_reg(REG_IMF_STAT_WINDOW, window_partial);
  host.wait_samples(64 * 5);
  for (int k = 1; k < 16; k++) host.read_reg(32'(REG_IMF_STAT_WINDOW) + 32'(4 * k), late[k]);
  late[0] = window_partial;
  imf_read_status(full);
  if (window_partial <= first[IMF_WORD_WINDOW])
    fail($sformatf("window %0d after window %0d", window_partial, first[IMF_WORD_WINDOW]));
  if (full[IMF_WORD_WINDOW] < window_partial + 4)
    fail($sformatf("full read at window %0d, partial one at %0d", full[IMF_WORD_WINDOW],
                   window_partial));
  host.read_reg(REG_IMF_STAT_APPLY_COUNT, value);
  if (value != count) fail($sformatf("apply count 0x%08x in the copy, reported 0x%08x", value, count));
  result_detail = $sformatf(", copies of windows %0d, %0d and %0d", first[0], window_partial,
                            full[0]);
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Events on the sample side around a core reset. The core reset also resets the
// sample side, so what was pending there is lost and the first bundle after it
// carries no event.
task automatic test_imf_events_core_reset();
  int sats[$];
  int cw;
  int unsigned count;
  int unsigned seen;
  imf_set_t set;
  imf_status_t words;

  test_setup(16.0, 160.0, 4.092, 2.0, 30.0);
  sats.push_back(kap_dpi_if_add_gps(7, 1200.0, 100.25, 48.0, 1));
  cw = kap_dpi_if_add_cw(1.3e6, 10.0, 0.0, 0.0);
  bring_up();
  host.write_reg(REG_IRQ_ENABLE, IRQ_IMF_ALL);
  imf_start_channels(sats, CHANNELS < 2 ? CHANNELS : 2);

  // Engaged on the CW, and every window over a blanking limit of 0
  imf_reset_set(set);
  set[0] = imf_ctrl(1'b1, 1'b0, IMF_MODE_AUTO, IMF_MODE_OFF, 1'b0, 6);
  set[1] = imf_blank(4, 1, 2, 4);
  set[2] = imf_blank_thr(160, 24);
  set[3] = 0;
  set[4] = imf_notch(6, 6, 1, 'h30, 'h18);
  set[5] = imf_zero(kap_dpi_if_cw_hz(cw), 16.0e6);
  imf_set_apply(set, "auto stage and blanker", count);
  imf_wait_irq(1 << IRQ_IMF_ENGAGE, 16000 * 4, "engage before the core reset", seen);
  imf_wait_irq(1 << IRQ_IMF_BLANK_LIMIT, 16000, "blanking limit before the core reset", seen);

  // The CW goes away, so a release is due within one window, and the reset meets it
  kap_dpi_if_cw_enable(cw, 0);
  host.write_reg(REG_IRQ_STATUS, IRQ_IMF_ALL);
  host.wait_samples(64 + int'(host.rand_below(64)));
  imf_core_reset(40);
  host.write_reg(REG_IRQ_ENABLE, IRQ_IMF_ALL);
  host.wait_samples(2200);
  imf_read_status(words);
  if (words[IMF_WORD_APPLY][3:0] != 0 || !words[IMF_WORD_APPLY][4])
    fail($sformatf("IMF_STAT_APPLY 0x%08x after the core reset, not the reset set", words[1]));
  if (words[IMF_WORD_GAIN][1:0] != 0) fail("a stage engaged after the core reset");
  host.expect_reg(REG_IRQ_STATUS, 0, IRQ_IMF_ALL, "no IMF event carried across the core reset");
  host.expect_reg(REG_IMF_APPLY_STATUS, 0, 32'h1F, "apply status after the core reset");
  imf_start_channels(sats, CHANNELS < 2 ? CHANNELS : 2);
  host.wait_samples(16000);
  result_detail = ", the sample side's pending events end with the core reset";
  finish_test();
endtask

// ----------------------------------------------------------------------------
// The sample clock stops while an apply is in flight: the apply waits, BUSY reads 1
// and no window ends until the clock runs again
task automatic test_imf_sample_clock_stopped();
  int sats[$];
  int unsigned seq;
  int unsigned count;
  int unsigned window_before;
  int unsigned value;
  imf_set_t set;
  imf_status_t words;

  test_setup(16.0, 160.0, 4.092, 2.0, 20.0);
  sats.push_back(kap_dpi_if_add_gps(7, 1200.0, 100.25, 48.0, 1));
  bring_up();
  imf_start_channels(sats, CHANNELS < 2 ? CHANNELS : 2);
  imf_reset_set(set);
  set[0] = imf_ctrl(1'b0, 1'b0, IMF_MODE_MONITOR, IMF_MODE_OFF, 1'b0, 6);
  imf_set_apply(set, "monitor stage", count);
  host.wait_samples(2000);

  @(posedge clk_sample);
  sample_clock_stopped = 1'b1;
  host.core_wait(20);
  host.read_reg(REG_IMF_STAT_WINDOW, window_before);
  set[0] = imf_ctrl(1'b0, 1'b0, IMF_MODE_FORCED, IMF_MODE_OFF, 1'b0, 7);
  set[5] = imf_zero(0.9e6, 16.0e6);
  imf_write_set(set);
  imf_apply(seq);
  for (int k = 0; k < 20; k++) begin
    host.core_wait(100);
    host.expect_reg(REG_IMF_APPLY_STATUS, 32'h10 | seq, 32'h1F, "apply pending with the sample clock stopped");
  end
  host.read_reg(REG_IMF_STAT_WINDOW, value);
  if (value != window_before)
    fail($sformatf("window count %0d to %0d with the sample clock stopped", window_before, value));
  sample_clock_stopped = 1'b0;

  imf_wait_loaded(seq, "apply after the sample clock restarts", count, words);
  host.wait_samples(16000 * 2);
  imf_check_continuity("sample clock stopped");
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Resets alone while an apply crosses and in the middle of a window
task automatic imf_reset_setup(output int sats[$], output imf_set_t set);
  test_setup(16.0, 160.0, 4.092, 2.0, 30.0);
  sats.push_back(kap_dpi_if_add_gps(7, 1200.0, 100.25, 48.0, 1));
  sats.push_back(kap_dpi_if_add_gps(19, -2500.0, 640.0, 46.0, 1));
  bring_up();
  host.write_reg(REG_IRQ_ENABLE, IRQ_IMF_ALL);
  imf_start_channels(sats, CHANNELS < 4 ? CHANNELS : 4);
  imf_reset_set(set);
  set[0] = imf_ctrl(1'b1, 1'b1, IMF_MODE_FORCED, IMF_MODE_MONITOR, 1'b1, 7);
  set[1] = imf_blank(8, 3, 3, 6);
  set[2] = imf_blank_thr(280, 20);
  set[4] = imf_notch(6, 6, 2, 'h30, 'h18);
  set[5] = imf_zero(1.1e6, 16.0e6);
  set[6] = imf_notch(5, 7, 2, 'h30, 'h18);
  set[7] = imf_zero(-0.6e6, 16.0e6);
endtask

task automatic test_imf_reset_sample_mid_transfer();
  int sats[$];
  int unsigned seq;
  int unsigned count;
  imf_set_t set;
  imf_status_t words;

  // The rounds change only GAIN, which an automatic gain keeps at a load, so an apply
  // that lands just before the reset moves only the windows
  imf_reset_setup(sats, set);
  imf_set_apply(set, "set before the sample resets", count);
  host.wait_samples(4000);
  for (int round = 0; round < 3; round++) begin
    set[8] = imf_gain(30 + round, 'h38, 'h50);
    imf_write_set(set);
    imf_apply(seq);
    repeat (host.rand_below(3)) @(negedge clk_sample);
    #(host.rand_below(2 * sample_half));
    imf_sample_reset(6 + int'(host.rand_below(8)));
    host.wait_samples(500);
    imf_wait_loaded(seq, $sformatf("apply %0d sent again after a sample reset", round), count,
                    words);
    host.wait_samples(8000);
  end
  finish_test();
endtask

task automatic test_imf_reset_core_mid_transfer();
  int sats[$];
  int unsigned seq;
  int unsigned count;
  imf_set_t set;
  imf_status_t words;

  imf_reset_setup(sats, set);
  for (int round = 0; round < 2; round++) begin
    imf_set_apply(set, "set before the core reset", count);
    host.wait_samples(4000);
    set[8] = imf_gain(28 + round, 'h38, 'h50);
    imf_write_set(set);
    imf_apply(seq);
    repeat (host.rand_below(3)) @(negedge clk_sample);
    imf_core_reset(30 + int'(host.rand_below(30)));
    for (int k = 0; k < 9; k++) host.read_reg(32'(REG_IMF_CTRL) + 32'(4 * k), count);
    host.expect_reg(REG_IMF_APPLY_STATUS, 0, 32'h1F, "apply status after the core reset");
    host.write_reg(REG_IRQ_ENABLE, IRQ_IMF_ALL);
    host.wait_samples(3000);
    imf_read_status(words);
    if (words[IMF_WORD_APPLY] != 32'h10)
      fail($sformatf("IMF_STAT_APPLY 0x%08x after a core reset, not the reset set", words[1]));
    imf_start_channels(sats, CHANNELS < 4 ? CHANNELS : 4);
    host.wait_samples(4000);
  end
  host.wait_samples(8000);
  finish_test();
endtask

task automatic test_imf_reset_mid_window();
  int sats[$];
  int unsigned count;
  int unsigned window_before;
  imf_set_t set;
  imf_status_t words;

  imf_reset_setup(sats, set);
  imf_set_apply(set, "set before the sample reset", count);
  host.wait_samples(128 * 6 + 40 + int'(host.rand_below(80)));
  imf_read_status(words);
  window_before = words[IMF_WORD_WINDOW];
  imf_sample_reset(5 + int'(host.rand_below(8)));
  host.wait_samples(300);
  imf_wait_loaded(words[IMF_WORD_APPLY] & 32'hF, "set after a sample reset in mid-window", count,
                  words);
  if (words[IMF_WORD_WINDOW] >= window_before)
    fail($sformatf("window count %0d after a sample reset, %0d before", words[0], window_before));
  host.wait_samples(4000);

  host.wait_samples(40 + int'(host.rand_below(80)));
  imf_core_reset(30 + int'(host.rand_below(30)));
  host.wait_samples(2200);
  imf_read_status(words);
  if (words[IMF_WORD_APPLY] != 32'h10)
    fail($sformatf("IMF_STAT_APPLY 0x%08x after a core reset, not the reset set", words[1]));
  imf_start_channels(sats, CHANNELS < 4 ? CHANNELS : 4);
  imf_set_apply(set, "set after the core reset", count);
  host.wait_samples(8000);
  finish_test();
endtask

// ----------------------------------------------------------------------------
function automatic bit is_imf_test(input string name);
  case (name)
    "imf_apply_64ch_32msps", "imf_engage_release_tracking", "imf_apply_in_transfer": return 1'b1;
    "imf_partial_status_read", "imf_events_core_reset", "imf_sample_clock_stopped": return 1'b1;
    "imf_reset_sample_mid_transfer", "imf_reset_core_mid_transfer": return 1'b1;
    "imf_reset_mid_window": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_imf_test(input string name);
  case (name)
    "imf_apply_64ch_32msps": test_imf_apply_64ch_32msps();
    "imf_engage_release_tracking": test_imf_engage_release_tracking();
    "imf_apply_in_transfer": test_imf_apply_in_transfer();
    "imf_partial_status_read": test_imf_partial_status_read();
    "imf_events_core_reset": test_imf_events_core_reset();
    "imf_sample_clock_stopped": test_imf_sample_clock_stopped();
    "imf_reset_sample_mid_transfer": test_imf_reset_sample_mid_transfer();
    "imf_reset_core_mid_transfer": test_imf_reset_core_mid_transfer();
    "imf_reset_mid_window": test_imf_reset_mid_window();
    default: begin
      $display("FAIL %s seed %0d: no such test", name, seed);
      $error("unknown test");
      $finish;
    end
  endcase
endtask

// ============================================================================
// Interference performance tests
// ============================================================================
// Eight GPS satellites at 45 dB-Hz are tracked in closed loop at 16 MSPS with the
// typical loop set, in phases that start from a core reset with the synthesizer
// seeded again. So the sky, the noise and the channel starts repeat exactly, and
// only the interferer and the mitigation settings change from phase to phase. The
// expected losses are in the interface specification, under "Interference test
// stimulus".

localparam real PERF_FS = 16.0e6;
localparam real PERF_IF = 4.092e6;
localparam real PERF_CN0 = 45.0;
localparam int PERF_SATS = 8;
localparam longint PERF_PERIOD = 16000;

// Dumps before the C/N0 estimates count: two estimator periods of the typical set
localparam int PERF_SETTLE_DUMPS = 64;

// Pulse trains: 50 us every 500 us, the period jittered by up to 20 us
localparam real PERF_PULSE_WIDTH = 50.0e-6;
localparam real PERF_PULSE_PERIOD = 500.0e-6;
localparam real PERF_PULSE_JITTER = 20.0e-6;
localparam real PERF_PULSE_JNR = 30.0;

int perf_channels;
int perf_periods = 200;
int perf_prn[PERF_SATS];
real perf_doppler[PERF_SATS];
real perf_code_phase[PERF_SATS];
real perf_freq_error[PERF_SATS];
real perf_chip_error[PERF_SATS];
int perf_cw_count;
real perf_cw_offset[2];
real perf_cw_jnr;
bit perf_pulses;
real perf_pulse_offset;

// Channel figures of one phase
typedef struct {
  real cn0;
  real cn0_low;
  int  estimates;
  int  carr_locked;
  int  code_locked;
  int  lock_losses;
} perf_track_t;

// ----------------------------------------------------------------------------
// Output tap: the samples the block takes go to the tap's copy of the blanker
always @(posedge clk_sample) begin
  if (kap_tb_pkg::imf_tap_on && sample_valid && rst_sample_n && rst_core_n) begin
    kap_tb_pkg::imf_tap_input(int'($signed(sample_i)), int'($signed(sample_q)),
                              kap_dpi_if_in_pulse() != 0);
  end
end

// ----------------------------------------------------------------------------
// Sky and interferers

task automatic perf_draw(input int cw_count, input real cw_jnr, input bit pulses);
  int pool[$];
  for (int prn = 1; prn <= 32; prn++) pool.push_back(prn);
  for (int k = 31; k > 0; k--) begin
    int pick = int'(host.rand_below(k + 1));
    int held = pool[k];
    pool[k] = pool[pick];
    pool[pick] = held;
  end
  for (int s = 0; s < PERF_SATS; s++) begin
    perf_prn[s] = pool[s];
    perf_doppler[s] = random_hz(4000);
    perf_code_phase[s] = real'(host.rand_below(102300)) / 100.0;
    perf_freq_error[s] = random_hz(20);
    perf_chip_error[s] = random_chips(10);
  end

  // Jammers 100 to 900 kHz either side of the IF, at least 200 kHz apart
  perf_cw_count = cw_count;
  perf_cw_jnr = cw_jnr;
  for (int k = 0; k < cw_count; k++) begin
    bit apart;
    do begin
      real sign = host.rand_below(2) ? 1.0 : -1.0;
      perf_cw_offset[k] = sign * (100.0e3 + real'(host.rand_below(800001)));
      apart = 1'b1;
      for (int j = 0; j < k; j++) begin
        if (perf_cw_offset[k] - perf_cw_offset[j] < 200.0e3 &&
            perf_cw_offset[j] - perf_cw_offset[k] < 200.0e3)
          apart = 1'b0;
      end
    end while (!apart);
  end
  perf_pulses = pulses;
  perf_pulse_offset = real'(int'(host.rand_below(2000001)) - 1000000);
endtask

// The synthesizer of a phase, seeded as the test; satellites are 0 to 7
task automatic perf_sky(input bit jammers);
  kap_dpi_if_init(PERF_FS, PERF_IF, 2.0, 1, longint'(seed));
  for (int s = 0; s < PERF_SATS; s++) begin
    void'(kap_dpi_if_add_gps(perf_prn[s], perf_doppler[s], perf_code_phase[s], PERF_CN0, 1));
  end
  if (!jammers) return;
  for (int k = 0; k < perf_cw_count; k++) begin
    void'(kap_dpi_if_add_cw(perf_cw_offset[k], perf_cw_jnr, 0.0, 0.0));
  end
  if (perf_pulses) begin
    void'(kap_dpi_if_add_pulses(perf_pulse_offset, PERF_PULSE_JNR, PERF_PULSE_WIDTH,
                                PERF_PULSE_PERIOD, PERF_PULSE_JITTER));
  end
endtask

task automatic perf_setup(input real limit_ms);
  loop_setup(PERF_FS / 1.0e6, PERF_IF / 1.0e6, limit_ms);
  perf_channels = CHANNELS < PERF_SATS ? CHANNELS : PERF_SATS;
  void'($value$plusargs("IMF_PERIODS=%d", perf_periods));
endtask

// Next phase from a core reset, with the sky made again; the stream is drained first. The sample side of the
// mitigation front end is reset with the core, so the phase starts from the reset set.
task automatic perf_restart(input bit jammers);
  @(negedge clk_core);
  rst_core_n = 1'b0;
  kap_dpi_core_reset($time);
  host.core_wait(20);
  while (!host.idle()) @(negedge clk_core);
  sample_hold = 1'b1;
  perf_sky(jammers);
  kap_tb_pkg::imf_tap_clear();
  @(negedge clk_core);
  rst_core_n = 1'b1;
  kap_dpi_core_release($time);
  repeat (6) @(negedge clk_sample);
  sample_hold = 1'b0;
  feed_start();
endtask

// Status sets of consecutive windows, read as each window ends
typedef struct {
  int unsigned window;
  int unsigned gain;
  int unsigned thr;
  int unsigned blanked;
  int unsigned zero1;
  int unsigned zero2;
} perf_window_t;

task automatic perf_watch(input int windows, ref perf_window_t seen[$]);
  imf_status_t words;
  int unsigned last = 32'hFFFF_FFFF;
  int polls = 0;
  while (seen.size() < windows && polls < 200 * windows) begin
    imf_read_status(words);
    polls++;
    if (words[IMF_WORD_WINDOW] != last) begin
      perf_window_t w;
      if (last != 32'hFFFF_FFFF && words[IMF_WORD_WINDOW] != last + 1)
        fail($sformatf("status of window %0d missed", last + 1));
      w.window = words[IMF_WORD_WINDOW];
      w.gain = words[IMF_WORD_GAIN];
      w.thr = words[IMF_WORD_THR];
      w.blanked = words[11];
      w.zero1 = words[3];
      w.zero2 = words[6];
      seen.push_back(w);
      last = words[IMF_WORD_WINDOW];
    end else begin
      host.core_wait(100);
    end
  end
endtask

// ----------------------------------------------------------------------------
// Tracking phase and its figures

function automatic real perf_hz(input int unsigned zero);
  real re = real'($signed(zero[15:0]));
  real im = real'($signed(zero[31:16]));
  return $atan2(im, re) * PERF_FS / (2.0 * 3.14159265358979);
endfunction

function automatic real perf_abs(input real x);
  return x < 0.0 ? -x : x;
endfunction

task automatic perf_start_channels();
  loop_set_t set = loop_typical(real'(PERF_PERIOD), 1'b0);
  longint t_start = host.now_count() + 3000;
  for (int ch = 0; ch < perf_channels; ch++) begin
    start_tracking(ch, ch, t_start + 97 * ch, loop_word(set), perf_freq_error[ch],
                   perf_chip_error[ch], 1'b0);
  end
endtask

// Channels run for perf_periods code periods; records from 'from' on belong to them
task automatic perf_track(output int from);
  from = records.size();
  perf_start_channels();
  host.wait_samples(longint'(perf_periods) * PERF_PERIOD);
endtask

task automatic perf_drain();
  quiesce();
  drain_stream();
endtask

function automatic perf_track_t perf_figures(input int from, input int upto);
  perf_track_t fig;
  real sum = 0.0;
  fig = '{default: 0};
  fig.cn0_low = 1.0e9;
  for (int ch = 0; ch < perf_channels; ch++) begin
    int index[$];
    real channel_sum = 0.0;
    int count = 0;
    bit locked = 1'b0;
    rec_view_t last;
    channel_records(ch, from, upto, index);
    foreach (index[n]) begin
      rec_view_t v = view(records[index[n]]);
      if (v.carr_lock) locked = 1'b1;
      else if (locked) begin
        fig.lock_losses++;
        locked = 1'b0;
      end
      if (n >= PERF_SETTLE_DUMPS) begin
        channel_sum += v.cn0;
        count++;
      end
    end
    if (index.size() > 0) begin
      last = view(records[index[$]]);
      fig.carr_locked += last.carr_lock;
      fig.code_locked += last.code_lock;
    end
    fig.estimates += count / 32;
    if (count > 0) begin
      sum += channel_sum / count;
      if (channel_sum / count < fig.cn0_low) fig.cn0_low = channel_sum / count;
    end else begin
      fig.cn0_low = 0.0;
    end
  end
  fig.cn0 = sum / perf_channels;
  return fig;
endfunction

function automatic string perf_text(input perf_track_t fig);
  return $sformatf(
      "C/N0 %.2f dB-Hz (lowest channel %.2f, %0d estimates), carrier lock %0d and code lock %0d of %0d at the end, %0d lock losses",
      fig.cn0, fig.cn0_low, fig.estimates, fig.carr_locked, fig.code_locked, perf_channels,
      fig.lock_losses);
endfunction

// The C/N0 figures of a jammed phase against the clean one
task automatic perf_judge_cn0(input string label, input perf_track_t clean, input perf_track_t jammed,
                              input real limit_db);
  real loss = clean.cn0 - jammed.cn0;
  if (clean.estimates < perf_channels || jammed.estimates < perf_channels)
    fail($sformatf("%s: %0d and %0d C/N0 estimates, at least one per channel needed", label,
                   clean.estimates, jammed.estimates));
  if (loss > limit_db)
    fail($sformatf("%s: C/N0 %.2f dB below the jammer-free run, limit %.1f dB", label, loss,
                   limit_db));
endtask

// The jammer a stage's zero frequency sits on, within 2 kHz, or -1
function automatic int perf_jammer_of(input real hz, output real error_hz);
  int best = -1;
  error_hz = 1.0e9;
  for (int k = 0; k < perf_cw_count; k++) begin
    real d = perf_off_jammer(hz, k);
    if (perf_abs(d) < perf_abs(error_hz)) begin
      error_hz = d;
      best = k;
    end
  end
  return perf_abs(error_hz) <= 2000.0 ? best : -1;
endfunction

// Notch settings as firmware runs them. A stage starts from a zero on the unit circle
// at the IF, the middle of the band it protects, and acquires with M = 4 and MU = 4,
// whose wide notch pulls in a jammer from anywhere in the band within a window or two.
// Firmware then narrows the notch by one step of M every 16 windows up to M = 8, with
// MU = 8 from M = 6 on. Each of these applies keeps z and the engaged state, because the
// mode stays auto. With two jammers stage 2 is turned on one rung behind stage 1, so it
// starts from the IF once stage 1 sits on a jammer, and finds the other one.
//
// M = 8 is there for the two-jammer case. The jammer that a stage does not notch pulls
// its zero off its own jammer by an amount that falls with the notch width, which in the
// reference model came to about 1 kHz at M = 7 and a few hundred Hz at M = 8.
localparam int PERF_RUNGS = 5;
localparam int PERF_RUNG_M[PERF_RUNGS] = '{4, 5, 6, 7, 8};
localparam int PERF_RUNG_MU[PERF_RUNGS] = '{4, 4, 8, 8, 8};
localparam int PERF_RUNG_WINDOWS = 16;
localparam int PERF_HOLD = 4;

// Blanker of the pulse tests. N = 5 of W = 8 makes the detected span of a pulse
// P + W - 2N + 1 = P - 1 samples, so the blanked span stays one sample inside
// P + PRE + POST. A clipped pulse sample can fall below the threshold when one part
// is near zero, so PRE is N rather than N - 1: a pulse is still blanked from its first
// sample when one of its first samples is below the threshold.
localparam int PERF_BLANK_W = 8;
localparam int PERF_BLANK_N = 5;
localparam int PERF_BLANK_PRE = 5;
localparam int PERF_BLANK_POST = 16;

function automatic int unsigned perf_rung(input int rung, input int r_on, input int r_off);
  return imf_notch(PERF_RUNG_M[rung], PERF_RUNG_MU[rung], PERF_HOLD, r_on, r_off);
endfunction

// Stage 1 in auto mode at the first rung, stage 2 off, both zeros at the IF, the gain
// automatic, 1,024 steps a window
function automatic void perf_notch_set(input int r_on, input int r_off, output imf_set_t set);
  imf_reset_set(set);
  set[0] = imf_ctrl(1'b0, 1'b0, IMF_MODE_AUTO, IMF_MODE_OFF, 1'b1, 10);
  set[4] = perf_rung(0, r_on, r_off);
  set[5] = imf_zero(PERF_IF, PERF_FS);
  set[6] = perf_rung(0, r_on, r_off);
  set[7] = imf_zero(PERF_IF, PERF_FS);
endfunction

// Runs the rungs for one or two stages, or applies the set once when stages is 0.
// Returns the output count at the first load and the status at the end.
task automatic perf_apply(input imf_set_t set, input int stages, input string what,
                          output int unsigned first_count, output imf_status_t words);
  int unsigned count;
  int rungs = stages == 0 ? 1 : PERF_RUNGS + stages - 1;
  for (int rung = 0; rung < rungs; rung++) begin
    if (stages > 0) begin
      int r_on = int'(set[4][23:16]);
      int r_off = int'(set[4][31:24]);
      set[4] = perf_rung(rung < PERF_RUNGS ? rung : PERF_RUNGS - 1, r_on, r_off);
      if (stages > 1 && rung > 0) begin
        set[0][5:4] = 2'(IMF_MODE_AUTO);
        set[6] = perf_rung(rung - 1, r_on, r_off);
      end
    end
    imf_set_apply(set, $sformatf("%s, rung %0d", what, rung), count);
    if (rung == 0) first_count = count;
    host.wait_samples(longint'(stages == 0 ? 2 * PERF_RUNG_WINDOWS : PERF_RUNG_WINDOWS) * 1024);
  end
  imf_read_status(words);
endtask

// Frequencies of both stages' zeros, each the mean over the status sets of 16
// consecutive windows
task automatic perf_zero_hz(output real hz1, output real hz2);
  perf_window_t seen[$];
  perf_watch(16, seen);
  hz1 = 0.0;
  hz2 = 0.0;
  foreach (seen[k]) begin
    hz1 += perf_hz(seen[k].zero1) / seen.size();
    hz2 += perf_hz(seen[k].zero2) / seen.size();
  end
endtask

// Distance of a frequency from jammer k, folded into the band
function automatic real perf_off_jammer(input real hz, input int k);
  real d = hz - kap_dpi_if_cw_hz(k);
  if (d > PERF_FS / 2.0) d -= PERF_FS;
  if (d < -PERF_FS / 2.0) d += PERF_FS;
  return d;
endfunction

// ----------------------------------------------------------------------------
// One CW at 15 dB JNR: stage 1 engages on it, and C/N0 stays within 3 dB of the
// jammer-free run. The run with mitigation off is reported beside it.
task automatic test_imf_cw_15db();
  imf_set_t set;
  imf_status_t words;
  perf_track_t clean;
  perf_track_t notched;
  perf_track_t unmitigated;
  int from;
  real error_hz;
  real hz1;
  real hz2;
  int jammer;
  int unsigned count;

  perf_setup(1500.0);
  perf_draw(1, 15.0, 1'b0);
  perf_sky(1'b0);
  bring_up();
  perf_notch_set('h30, 'h18, set);

  perf_apply(set, 1, "jammer-free, stage 1 auto", count, words);
  if (words[IMF_WORD_GAIN][0]) fail("stage 1 engaged without a jammer");
  perf_track(from);
  perf_drain();
  clean = perf_figures(from, records.size());
  perf_restart(1'b1);

  host.write_reg(REG_IRQ_ENABLE, 0);
  perf_apply(set, 1, "CW at 15 dB, stage 1 auto", count, words);
  perf_zero_hz(hz1, hz2);
  jammer = perf_jammer_of(hz1, error_hz);
  $display("FIGURE imf_cw_15db: stage 1 %s, zero at %.1f Hz (mean of 16 windows), jammer at %.1f Hz, error %.1f Hz (limit 2000)",
           words[IMF_WORD_GAIN][0] ? "engaged" : "not engaged", hz1, kap_dpi_if_cw_hz(0), error_hz);
  if (!words[IMF_WORD_GAIN][0]) fail("stage 1 did not engage on a CW at 15 dB JNR");
  if (jammer != 0) fail($sformatf("stage 1 zero %.1f Hz from the jammer", error_hz));
  host.expect_reg(REG_IRQ_STATUS, 1 << IRQ_IMF_ENGAGE, 1 << IRQ_IMF_ENGAGE, "IMF_ENGAGE raised");
  perf_track(from);
  imf_read_status(words);
  if (!words[IMF_WORD_GAIN][0]) fail("stage 1 not engaged at the end of the run");
  perf_drain();
  notched = perf_figures(from, records.size());
  perf_restart(1'b1);

  perf_track(from);
  perf_drain();
  unmitigated = perf_figures(from, records.size());

  $display("FIGURE imf_cw_15db: jammer-free %s", perf_text(clean));
  $display("FIGURE imf_cw_15db: notch %s; loss %.2f dB (limit 3.0, ideal notch 2.1)",
           perf_text(notched), clean.cn0 - notched.cn0);
  $display("FIGURE imf_cw_15db: mitigation off %s; loss %.2f dB", perf_text(unmitigated),
           clean.cn0 - unmitigated.cn0);
  perf_judge_cn0("CW at 15 dB", clean, notched, 3.0);
  result_detail = $sformatf(", jammer at %.0f Hz, C/N0 %.2f, %.2f with the notch, %.2f off",
                            kap_dpi_if_cw_hz(0), clean.cn0, notched.cn0, unmitigated.cn0);
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Two CWs at 12 dB JNR each: both stages engage, each on its own jammer. Stage 1
// notching one of two equal jammers takes the power down by about 2.9 dB only, so
// both stages engage at a ratio of 1.5 and release at 1.25.
task automatic test_imf_two_cw_12db();
  imf_set_t set;
  imf_status_t words;
  perf_track_t clean;
  perf_track_t notched;
  int from;
  real error1;
  real error2;
  real hz1;
  real hz2;
  int jammer1;
  int jammer2;
  int unsigned count;

  perf_setup(1200.0);
  perf_draw(2, 12.0, 1'b0);
  perf_sky(1'b0);
  bring_up();
  perf_notch_set('h18, 'h14, set);

  perf_apply(set, 2, "jammer-free, both stages auto", count, words);
  if (words[IMF_WORD_GAIN][1:0] != 0) fail("a stage engaged without a jammer");
  perf_track(from);
  perf_drain();
  clean = perf_figures(from, records.size());
  perf_restart(1'b1);

  perf_apply(set, 2, "two CWs at 12 dB, both stages auto", count, words);
  perf_zero_hz(hz1, hz2);
  jammer1 = perf_jammer_of(hz1, error1);
  jammer2 = perf_jammer_of(hz2, error2);
  $display("FIGURE imf_two_cw_12db: jammers at %.1f and %.1f Hz; stage 1 %s at %.1f Hz (error %.1f), stage 2 %s at %.1f Hz (error %.1f), limit 2000",
           kap_dpi_if_cw_hz(0), kap_dpi_if_cw_hz(1),
           words[IMF_WORD_GAIN][0] ? "engaged" : "not engaged", hz1, error1,
           words[IMF_WORD_GAIN][1] ? "engaged" : "not engaged", hz2, error2);
  if (words[IMF_WORD_GAIN][1:0] != 2'b11) fail("both stages must engage on two CWs");
  if (jammer1 < 0 || jammer2 < 0 || jammer1 == jammer2)
    fail($sformatf("stages on jammers %0d and %0d, each must sit on a jammer of its own", jammer1,
                   jammer2));
  perf_track(from);
  perf_drain();
  notched = perf_figures(from, records.size());

  $display("FIGURE imf_two_cw_12db: jammer-free %s", perf_text(clean));
  $display("FIGURE imf_two_cw_12db: two notches %s; loss %.2f dB (limit 3.0, ideal notches 2.2)",
           perf_text(notched), clean.cn0 - notched.cn0);
  perf_judge_cn0("two CWs at 12 dB", clean, notched, 3.0);
  result_detail = $sformatf(", C/N0 %.2f, %.2f with both notches", clean.cn0, notched.cn0);
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Pulses at 10 % duty and 30 dB JNR. The blanked fraction must lie between the duty
// cycle and the duty cycle plus PRE + POST samples for every pulse. A pulse of P samples
// whose every sample is over the threshold is blanked over P + PRE + POST + W - 2N + 1
// samples, which is also printed.
task automatic perf_blank_bounds(input imf_status_t first, input imf_status_t last,
                                 input longint pulses, input longint pulse_samples,
                                 output real blanked, output real duty, output real ceiling,
                                 output real exact);
  longint steps = longint'(last[IMF_WORD_WINDOW] - first[IMF_WORD_WINDOW]) * 1024;
  longint count = longint'(last[IMF_WORD_BLANKED_TOTAL] - first[IMF_WORD_BLANKED_TOTAL]);
  int guard = PERF_BLANK_PRE + PERF_BLANK_POST;
  int span = guard + PERF_BLANK_W - 2 * PERF_BLANK_N + 1;
  blanked = steps > 0 ? real'(count) / real'(steps) : 0.0;
  duty = steps > 0 ? real'(pulse_samples) / real'(steps) : 0.0;
  ceiling = steps > 0 ? real'(pulse_samples + pulses * guard) / real'(steps) : 0.0;
  exact = steps > 0 ? real'(pulse_samples + pulses * span) / real'(steps) : 0.0;
endtask

task automatic test_imf_pulses_10pct();
  imf_set_t set;
  imf_status_t words;
  imf_status_t first;
  perf_track_t clean;
  perf_track_t blanked;
  int from;
  int unsigned count;
  longint pulses0;
  longint samples0;
  longint pulses;
  longint pulse_samples;
  real fraction;
  real duty;
  real ceiling;
  real exact;
  real slack;
  real allowed;

  perf_setup(1200.0);
  perf_draw(0, 0.0, 1'b1);
  perf_sky(1'b0);
  bring_up();
  imf_reset_set(set);
  set[0] = imf_ctrl(1'b1, 1'b0, IMF_MODE_OFF, IMF_MODE_OFF, 1'b0, 10);
  set[1] = imf_blank(PERF_BLANK_W, PERF_BLANK_N, PERF_BLANK_PRE, PERF_BLANK_POST);

  perf_apply(set, 0, "pulse-free, blanker on", count, words);
  perf_track(from);
  perf_drain();
  clean = perf_figures(from, records.size());
  perf_restart(1'b1);

  perf_apply(set, 0, "pulses at 30 dB, blanker on", count, first);
  pulses0 = kap_dpi_if_pulse_count(0);
  samples0 = kap_dpi_if_pulse_samples(0);
  perf_track(from);
  imf_read_status(words);
  pulses = kap_dpi_if_pulse_count(0) - pulses0;
  pulse_samples = kap_dpi_if_pulse_samples(0) - samples0;
  perf_drain();
  blanked = perf_figures(from, records.size());

  // The counts of the synthesizer and of the status sets are taken a few hundred
  // samples apart, so one pulse and its guard at each end is allowed for
  perf_blank_bounds(first, words, pulses, pulse_samples, fraction, duty, ceiling, exact);
  slack = 2.0 * (PERF_PULSE_WIDTH * PERF_FS + real'(PERF_BLANK_PRE + PERF_BLANK_POST)) /
      real'((words[IMF_WORD_WINDOW] - first[IMF_WORD_WINDOW]) * 1024);
  allowed = 1.0 + 10.0 * $log10(1.0 / (1.0 - fraction));
  $display("FIGURE imf_pulses_10pct: %0d pulses, duty %.4f, blanked fraction %.4f, bounds %.4f to %.4f (duty plus PRE + POST a pulse), %.4f expected from the span P + PRE + POST + W - 2N + 1",
           pulses, duty, fraction, duty, ceiling, exact);
  $display("FIGURE imf_pulses_10pct: pulse-free %s", perf_text(clean));
  $display("FIGURE imf_pulses_10pct: blanked %s; loss %.2f dB (limit %.2f, ideal blanker 0.47)",
           perf_text(blanked), clean.cn0 - blanked.cn0, allowed);
  if (fraction < duty - slack || fraction > ceiling + slack)
    fail($sformatf("blanked fraction %.4f outside %.4f to %.4f", fraction, duty, ceiling));
  perf_judge_cn0("pulses at 30 dB", clean, blanked, allowed);
  result_detail = $sformatf(", blanked %.4f at duty %.4f, C/N0 %.2f, %.2f with pulses", fraction,
                            duty, clean.cn0, blanked.cn0);
  finish_test();
endtask

// ----------------------------------------------------------------------------
// A CW and pulses together: the notch coasts over the blanked spans, every output
// sample that the blanker blanks is (0, 0), and the channels keep their lock. The
// blanker runs with a fixed threshold, which the tap follows. The records, which the
// model compares, cover the samples right after each blanked span, and the tap prints
// their power beside that of the other unblanked samples.
task automatic test_imf_cw_pulses();
  imf_set_t set;
  imf_status_t words;
  perf_track_t fig;
  int from;
  real error_hz;
  real hz1;
  real hz2;
  int unsigned count;

  perf_setup(800.0);
  perf_draw(1, 15.0, 1'b1);
  perf_sky(1'b1);
  kap_tb_pkg::imf_tap_clear();
  kap_tb_pkg::imf_tap_check_from = 64'h7FFF_FFFF_FFFF_FFFF;
  kap_tb_pkg::imf_tap_w = PERF_BLANK_W;
  kap_tb_pkg::imf_tap_n = PERF_BLANK_N;
  kap_tb_pkg::imf_tap_pre = PERF_BLANK_PRE;
  kap_tb_pkg::imf_tap_post = PERF_BLANK_POST;
  kap_tb_pkg::imf_tap_on = 1'b1;
  bring_up();
  perf_notch_set('h30, 'h18, set);
  set[0] = imf_ctrl(1'b1, 1'b0, IMF_MODE_AUTO, IMF_MODE_OFF, 1'b1, 10);
  set[1] = imf_blank(PERF_BLANK_W, PERF_BLANK_N, PERF_BLANK_PRE, PERF_BLANK_POST);

  // The tap's blanker runs from the start, the design's from the first load, so the
  // outputs are judged from the end of the rungs on
  perf_apply(set, 1, "CW and pulses, blanker and stage 1 auto", count, words);
  kap_tb_pkg::imf_tap_check_from = kap_tb_pkg::imf_tap_outputs;
  perf_zero_hz(hz1, hz2);
  error_hz = perf_off_jammer(hz1, 0);
  if (!words[IMF_WORD_GAIN][0]) fail("stage 1 did not engage on the CW between pulses");
  perf_track(from);
  imf_read_status(words);
  perf_drain();
  fig = perf_figures(from, records.size());
  kap_tb_pkg::imf_tap_on = 1'b0;

  $display("FIGURE imf_cw_pulses: stage 1 zero %.1f Hz from the jammer, %0d pulses, %0d blanked samples in all",
           error_hz, kap_dpi_if_pulse_count(0), words[IMF_WORD_BLANKED_TOTAL]);
  $display("FIGURE imf_cw_pulses: %0d outputs judged, %0d blanked by the tap's blanker, %0d of those not (0, 0); %0d pulse samples, %0d of them not blanked",
           kap_tb_pkg::imf_tap_outputs - kap_tb_pkg::imf_tap_check_from,
           kap_tb_pkg::imf_tap_blanked, kap_tb_pkg::imf_tap_blanked_nonzero,
           kap_tb_pkg::imf_tap_pulse_outputs, kap_tb_pkg::imf_tap_pulse_unblanked);
  $display("FIGURE imf_cw_pulses: output power %.3f in the %0d samples after each blanked span (%0d in all), %.3f in the other unblanked samples",
           kap_tb_pkg::imf_tap_after_mean(), kap_tb_pkg::IMF_TAP_AFTER,
           kap_tb_pkg::imf_tap_after_count, kap_tb_pkg::imf_tap_clear_mean());
  $display("FIGURE imf_cw_pulses: %s", perf_text(fig));
  if (kap_tb_pkg::imf_tap_blanked == 0) fail("the tap saw no blanked output sample");
  if (kap_tb_pkg::imf_tap_blanked_nonzero != 0)
    fail($sformatf("%0d blanked output samples are not (0, 0)", kap_tb_pkg::imf_tap_blanked_nonzero));
  if (!words[IMF_WORD_GAIN][0]) fail("stage 1 not engaged at the end of the run");
  if (fig.code_locked != perf_channels || fig.lock_losses != 0)
    fail($sformatf("tracking did not hold: %s", perf_text(fig)));
  result_detail = $sformatf(", %0d blanked outputs all zero, %s", kap_tb_pkg::imf_tap_blanked,
                            perf_text(fig));
  finish_test();
endtask

// ----------------------------------------------------------------------------
// Acquisition with a CW at 15 dB JNR: four skies of four codes at 45 dB-Hz, each with
// its own jammer, searched with stage 1 engaged and then again with mitigation off.
// For each new jammer firmware turns the stage off and runs the rungs again from the
// start zero.
int perf_acq_detected[2];
int perf_acq_trials[2];

task automatic perf_acq_sky(input int sky, input real cw_offset, input longint sky_seed,
                            input int prns[4], input real dopplers[4], input real phases[4],
                            output int sats[4]);
  @(posedge clk_sample);
  #1;
  kap_dpi_if_init(acq_fs, acq_if_hz, 2.0, 1, sky_seed);
  acq_generator++;
  for (int k = 0; k < 4; k++) sats[k] = kap_dpi_if_add_gps(prns[k], dopplers[k], phases[k], 45.0, 1);
  void'(kap_dpi_if_add_cw(cw_offset, 15.0, 0.0, 0.0));
endtask

// One request as acq_run_checked runs it, except that the results are still read and
// judged when the snapshot differs from the model (a failure already counted), so
// that the detection figures of the design are printed in any case. With mitigation
// off the jammer can saturate the FFT, which the specification allows, so FFT_SAT is
// then counted and not failed, and that request's results are not compared.
int perf_acq_fft_sat;

task automatic perf_acq_run(input acq_settings_t s, input string what, input bit sat_allowed,
                            output int tag, output acq_outcome_t outcomes[32], output bit ok);
  longint push_time;
  longint done_time;
  acq_words_t results[$];
  int entry = 0;
  bit saturated = 1'b0;

  acq_apply(s);
  acq_push_ok(tag, what);
  push_time = acq_push_time;
  acq_wait_done(tag, 40_000_000, what, done_time);
  acq_check_snapshot(acq_req[tag], 0, push_time, push_time + 6 * core_half, what, ok);
  acq_take_results(acq_count_bits(s.codes), 200_000, what, results);

  // The sums, peaks and bins of a request that saturated the FFT are not specified
  // to the bit, so its results are reported and not compared with the model
  if (sat_allowed) begin
    int unsigned status;
    acq_status(status);
    if (status[ACQ_ST_FFT_SAT]) begin
      perf_acq_fft_sat++;
      saturated = 1'b1;
      host.write_reg(ACQ_SAT_CLEAR, 0);
      $display("NOTE %s: FFT_SAT set, results reported without the model comparison", what);
    end
  end else begin
    acq_check_sat(what);
  end

  foreach (results[k]) begin
    acq_words_t w = results[k];
    while (entry < 32 && !s.codes[entry]) entry++;
    if (ok && !saturated) begin
      acq_check_result(w, tag, entry, what, outcomes[entry]);
    end else begin
      outcomes[entry].detected = w[0][1];
      outcomes[entry].fine = w[0][2];
      outcomes[entry].bin = int'(w[0][20:16]);
      outcomes[entry].tau = int'(w[7][10:0]);
      outcomes[entry].chips = real'(w[2][25:16]) + real'(w[3]) / 4294967296.0;
      outcomes[entry].doppler_hz = acq_word_hz(w[4]);
    end
    entry++;
  end
  ok = results.size() == acq_count_bits(s.codes);
endtask

task automatic test_imf_acq_cw_15db();
  acq_settings_t s;
  imf_set_t set;
  imf_set_t off;
  imf_status_t words;
  acq_outcome_t outcomes[32];
  int prns[4][4];
  real dopplers[4][4];
  real phases[4][4];
  real offsets[4];
  int tag;
  bit ok;

  acq_setup(16.0, 160.0, PERF_IF / 1.0e6, 2.0, 1.0);
  kap_acq_dpi_trial_seed(longint'(seed));
  s = acq_span(acq_default_settings(), 5000.0);
  time_limit_ps = 2 * acq_time_for(4, longint'(16) * s.bin_count * s.noncoh) + 64'd80_000_000_000;
  bring_up();
  acq_table_all_gps();
  perf_notch_set('h30, 'h18, set);
  imf_reset_set(off);

  for (int sky = 0; sky < 4; sky++) begin
    int order[$];
    acq_trial_prns(order);
    for (int k = 0; k < 4; k++) begin
      prns[sky][k] = order[k];
      dopplers[sky][k] = (kap_acq_dpi_trial_uniform() * 2.0 - 1.0) * 5000.0;
      phases[sky][k] = kap_acq_dpi_trial_uniform() * 1023.0;
    end
    offsets[sky] = (kap_acq_dpi_trial_uniform() < 0.5 ? -1.0 : 1.0) *
        (100.0e3 + 800.0e3 * kap_acq_dpi_trial_uniform());
  end

  for (int mode = 0; mode < 2; mode++) begin
    int unsigned count;
    for (int sky = 0; sky < 4; sky++) begin
      int sats[4];
      int unsigned codes = 0;
      string what = $sformatf("%s, sky %0d", mode == 0 ? "notch" : "off", sky);
      perf_acq_sky(sky, offsets[sky], longint'(seed) * 131 + sky, prns[sky], dopplers[sky],
                   phases[sky], sats);
      imf_set_apply(off, {what, ", mitigation off"}, count);
      if (mode == 0) begin
        perf_apply(set, 1, {what, ", stage 1 auto"}, count, words);
        if (!words[IMF_WORD_GAIN][0]) fail({what, ": stage 1 not engaged"});
      end else begin
        host.wait_samples(32 * 1024);
      end
      for (int k = 0; k < 4; k++) codes[prns[sky][k] - 1] = 1'b1;
      s = acq_span(acq_default_settings(), 5000.0);
      if (s.if_word == acq_regs.if_word) s.if_word = s.if_word ^ 1;
      s.codes = codes;
      perf_acq_run(s, what, mode == 1, tag, outcomes, ok);
      if (!ok) continue;
      for (int k = 0; k < 4; k++) begin
        int entry = prns[sky][k] - 1;
        real true_hz = acq_true_doppler(dopplers[sky][k], s);
        real chip_error = acq_chip_error(outcomes[entry].chips, acq_true_chips(sats[k]), 1023);
        real hz_error = outcomes[entry].doppler_hz - true_hz;
        bit hit = outcomes[entry].detected && perf_abs(chip_error) <= 1.0 &&
            perf_abs(hz_error) <= 300.0;
        perf_acq_trials[mode]++;
        perf_acq_detected[mode] += hit;
        $display("trial %s: PRN %0d Doppler %8.1f Hz, jammer %.0f Hz: %s, %.3f chips, %.1f Hz off",
                 what, prns[sky][k], true_hz, offsets[sky], hit ? "detected" : "missed",
                 chip_error, hz_error);
      end
    end
  end

  $display("FIGURE imf_acq_cw_15db: notch engaged, %0d of %0d trials detected at 45 dB-Hz with a CW at 15 dB JNR, target >= 14 of 16",
           perf_acq_detected[0], perf_acq_trials[0]);
  $display("FIGURE imf_acq_cw_15db: mitigation off, %0d of %0d trials detected, FFT_SAT in %0d of 4 requests",
           perf_acq_detected[1], perf_acq_trials[1], perf_acq_fft_sat);
  if (perf_acq_trials[0] < 16) fail($sformatf("only %0d trials ran with the notch", perf_acq_trials[0]));
  if (perf_acq_detected[0] < 14) fail("fewer than 14 of 16 detections with the notch engaged");
  result_detail = $sformatf(", %0d of %0d detected with the notch, %0d of %0d off",
                            perf_acq_detected[0], perf_acq_trials[0], perf_acq_detected[1],
                            perf_acq_trials[1]);
  acq_finish();
endtask

// ----------------------------------------------------------------------------
// A CW at 20 dB JNR comes on: stage 1 engages, the gain jumps by its power ratio, and
// A16 of the next window is inside the gain band. Stage 1 waits for a jammer at the
// first rung. The jump comes from the power ratio of the window in which the stage
// engages, so R_ON is 8.0: the stage then engages only in a window in which it has
// already taken most of the jammer out. At R_ON = 3.0 about a quarter of the jammer
// offsets in the reference model engaged in the window in which the zero was still on
// its way, and A16 of the next window came out 20 to 30 below the band.
task automatic test_imf_gain_jump_20db();
  imf_set_t set;
  imf_status_t words;
  perf_window_t seen[$];
  int engage = -1;
  int cw;
  int a16;
  int unsigned count;

  perf_setup(200.0);
  perf_draw(1, 20.0, 1'b0);
  perf_sky(1'b0);
  cw = kap_dpi_if_add_cw(perf_cw_offset[0], 20.0, 0.0, 0.0);
  kap_dpi_if_cw_enable(cw, 0);
  bring_up();
  perf_channels = CHANNELS < 2 ? CHANNELS : 2;
  perf_start_channels();
  perf_notch_set('h80, 'h18, set);
  imf_set_apply(set, "stage 1 auto, gain automatic", count);
  host.wait_samples(32 * 1024);

  kap_dpi_if_cw_enable(cw, 1);
  perf_watch(24, seen);
  foreach (seen[k]) begin
    $display("FIGURE imf_gain_jump_20db: window %0d engaged %0d g %0d A16 %0d", seen[k].window,
             seen[k].gain[0], seen[k].gain[13:8], seen[k].gain[31:16]);
    if (engage < 0 && seen[k].gain[0]) engage = k;
  end
  if (engage < 0) begin
    fail("stage 1 did not engage on a CW at 20 dB JNR");
  end else if (engage + 1 >= seen.size()) begin
    fail("no window seen after the engage");
  end else begin
    a16 = int'(seen[engage+1].gain[31:16]);
    $display("FIGURE imf_gain_jump_20db: engaged at window %0d, g %0d to %0d, A16 of the next window %0d, band 56 to 80",
             seen[engage].window, engage > 0 ? seen[engage-1].gain[13:8] : 0,
             seen[engage].gain[13:8], a16);
    if (a16 < 56 || a16 > 80) fail($sformatf("A16 %0d outside the band in the window after the engage", a16));
    result_detail = $sformatf(", engage at window %0d, A16 %0d in the next", seen[engage].window, a16);
  end
  host.wait_samples(PERF_PERIOD * 4);
  finish_test();
endtask

// A wideband level step of 12 dB with the adaptive blanker. Every sample is
// over the old threshold, so T grows by K/8 a window until the largest magnitude, 24,
// is no longer over it: from T = 256 at K = 24 that is one window, and the delay line,
// the detector and POST add at most one more. Blanking must end within four windows
// of the step. The model checks every status set read, the threshold with it.
task automatic test_imf_level_step_12db();
  imf_set_t set;
  imf_status_t words;
  perf_window_t earlier[$];
  perf_window_t later[$];
  int last_blanking = -1;
  int unsigned count;

  perf_setup(200.0);
  perf_draw(0, 0.0, 1'b0);
  perf_sky(1'b0);
  bring_up();
  perf_channels = CHANNELS < 2 ? CHANNELS : 2;
  perf_start_channels();
  imf_reset_set(set);
  set[0] = imf_ctrl(1'b1, 1'b1, IMF_MODE_OFF, IMF_MODE_OFF, 1'b0, 10);
  perf_apply(set, 0, "adaptive blanker", count, words);
  perf_watch(4, earlier);

  @(posedge clk_sample);
  #1;
  kap_dpi_if_set_level(12.0);
  perf_watch(13, later);
  foreach (earlier[k]) begin
    $display("FIGURE imf_level_step_12db: before the step, window %0d T %0d blanked %0d", earlier[k].window,
             earlier[k].thr, earlier[k].blanked);
    if (earlier[k].blanked != 0) fail($sformatf("window %0d blanked before the step", earlier[k].window));
  end
  while (later.size() > 0 && later[0].window <= earlier[$].window) void'(later.pop_front());
  foreach (later[k]) begin
    $display("FIGURE imf_level_step_12db: after the step, window %0d T %0d blanked %0d", later[k].window,
             later[k].thr, later[k].blanked);
    if (later[k].blanked != 0) last_blanking = k;
  end
  if (last_blanking < 0) fail("the level step blanked nothing");
  if (last_blanking > 3)
    fail($sformatf("blanking went on for %0d windows after the step, limit 4", last_blanking + 1));
  $display("FIGURE imf_level_step_12db: blanking over %0d windows after the step (limit 4), T %0d before and %0d after",
           last_blanking + 1, earlier[$].thr, later[$].thr);
  result_detail = $sformatf(", blanking over %0d windows, T %0d to %0d", last_blanking + 1,
                            earlier[$].thr, later[$].thr);
  finish_test();
endtask

// ----------------------------------------------------------------------------
function automatic bit is_imf_perf_test(input string name);
  case (name)
    "imf_cw_15db", "imf_two_cw_12db", "imf_pulses_10pct", "imf_cw_pulses": return 1'b1;
    "imf_acq_cw_15db", "imf_gain_jump_20db", "imf_level_step_12db": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_imf_perf_test(input string name);
  case (name)
    "imf_cw_15db": test_imf_cw_15db();
    "imf_two_cw_12db": test_imf_two_cw_12db();
    "imf_pulses_10pct": test_imf_pulses_10pct();
    "imf_cw_pulses": test_imf_cw_pulses();
    "imf_acq_cw_15db": test_imf_acq_cw_15db();
    "imf_gain_jump_20db": test_imf_gain_jump_20db();
    default: test_imf_level_step_12db();
  endcase
endtask
