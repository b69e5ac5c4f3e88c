// Unit testbench of the interference mitigation front end (times in ps)

module tb_imf;

  `include "kap_imf.vh"

  import "DPI-C" function void imf_tb_start();
  import "DPI-C" function void imf_tb_stage_word(
    input int index,
    input int value
  );
  import "DPI-C" function int imf_tb_apply(input int seq);
  import "DPI-C" function void imf_tb_input(
    input int in_i,
    input int in_q
  );
  import "DPI-C" function void imf_tb_output(
    input int out_i,
    input int out_q
  );
  import "DPI-C" function void imf_tb_stat_word(
    input int index,
    input int value
  );
  import "DPI-C" function void imf_tb_bundle(input int events);
  import "DPI-C" function void imf_tb_sample_reset(input int quiet);
  import "DPI-C" function void imf_tb_core_reset(input int quiet);
  import "DPI-C" function void imf_tb_finish(input int quiet);
  import "DPI-C" function int imf_tb_errors();
  import "DPI-C" function longint imf_tb_outputs_checked();
  import "DPI-C" function longint imf_tb_bundles_checked();
  import "DPI-C" function longint imf_tb_windows_skipped();

  localparam real Pi = 3.14159265358979;
  localparam longint WatchdogCoreCycles = 64'd40_000_000;

  // ---------------------------------------------------------------------
  // Clocks and resets

  int unsigned sample_half_ps = 15625;
  int unsigned core_half_ps = 1250;
  bit sample_clock_run = 1'b1;
  bit core_clock_run = 1'b1;
  logic clk_sample = 1'b0;
  logic clk_core = 1'b0;
  logic rst_sample_n = 1'b0;
  logic rst_core_n = 1'b0;

  initial
    forever begin
      #(sample_half_ps);
      if (sample_clock_run) clk_sample = ~clk_sample;
    end

  initial begin
    #(337);
    forever begin
      #(core_half_ps);
      if (core_clock_run) clk_core = ~clk_core;
    end
  end

  // ---------------------------------------------------------------------
  // DUT

  logic sp_cap_valid = 1'b0;
  logic [IMF_SAMPLE_W-1:0] sp_cap_i = '0;
  logic [IMF_SAMPLE_W-1:0] sp_cap_q = '0;
  wire imf_valid;
  wire [IMF_SAMPLE_W-1:0] imf_i;
  wire [IMF_SAMPLE_W-1:0] imf_q;
  logic host_imf_apply = 1'b0;
  logic [IMF_CFG_W-1:0] host_imf_set = IMF_CFG_RESET;
  wire imf_busy;
  wire imf_stat_valid;
  wire [IMF_STAT_W-1:0] imf_stat;

  kap_imf u_dut (
      .clk_sample    (clk_sample),
      .rst_sample_n  (rst_sample_n),
      .sp_cap_valid  (sp_cap_valid),
      .sp_cap_i      (sp_cap_i),
      .sp_cap_q      (sp_cap_q),
      .imf_valid     (imf_valid),
      .imf_i         (imf_i),
      .imf_q         (imf_q),
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .host_imf_apply(host_imf_apply),
      .host_imf_set  (host_imf_set),
      .imf_busy      (imf_busy),
      .imf_stat_valid(imf_stat_valid),
      .imf_stat      (imf_stat)
  );

  // ---------------------------------------------------------------------
  // Test state

  string test_name;
  int seed;
  int errors;
  longint core_cycles;
  longint steps_total;
  longint era_steps;
  int valid_percent = 100;
  bit samples_on = 1'b0;
  int settle;
  int resets_issued;
  int resets_seen;
  bit step_taken;
  longint step_index;

  // Stimulus
  real noise_sigma = 1.0;
  real level = 1.0;
  real cw_amp = 0.0;
  real cw_freq = 0.0;
  longint cw_change_sample = 64'h7FFF_FFFF_FFFF_FFFF;
  real cw_amp_after = 0.0;
  real pulse_amp = 0.0;
  int pulse_period = 0;
  int pulse_width = 0;
  longint sample_number;

  // Host side
  logic [31:0] regs[IMF_CFG_WORDS];
  logic [IMF_SEQ_W-1:0] seq;
  int applies_since_bundle;

  // Status seen at the ports
  logic [31:0] stat[IMF_STAT_WORDS];
  logic [IMF_EVENT_W-1:0] events_seen;
  int bundles_seen;
  int bundles_dropped;
  bit era_bundle_current;
  logic [IMF_EVENT_W-1:0] bundle_events;

  // Inputs and outputs of the era, kept for checks after the run
  bit record_samples;
  byte recorded_in_i[$];
  byte recorded_in_q[$];
  byte recorded_out_i[$];
  byte recorded_out_q[$];

  // Passthrough check against the plain delay, independent of the model
  bit check_passthrough;
  int passthrough_q[$];
  longint passthrough_checked;

  task automatic fail(input string text);
    errors++;
    $display("ERROR tb_imf %s seed %0d at %0t ps: %s", test_name, seed, $time, text);
  endtask

  // ---------------------------------------------------------------------
  // Stimulus

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom_range(1_000_000)) + 1.0) / 1_000_002.0;
    u2 = real'($urandom_range(1_000_000)) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic int quantize(input real value);
    int rounded;
    rounded = int'($floor(value + 0.5));
    if (rounded > 7) rounded = 7;
    if (rounded < -8) rounded = -8;
    return rounded;
  endfunction

  task automatic next_sample(output int in_i, output int in_q);
    real re, im, phase, amp;
    re = noise_sigma * gauss();
    im = noise_sigma * gauss();
    amp = sample_number < cw_change_sample ? cw_amp : cw_amp_after;
    if (amp != 0.0) begin
      phase = 2.0 * Pi * cw_freq * real'(sample_number);
      re += amp * $cos(phase);
      im += amp * $sin(phase);
    end
    if (pulse_period > 0 && (sample_number % pulse_period) < pulse_width) begin
      re += pulse_amp;
      im -= pulse_amp;
    end
    in_i = quantize(level * re);
    in_q = quantize(level * im);
    sample_number++;
  endtask

  // ---------------------------------------------------------------------
  // Sample side: drive, record steps and outputs

  bit expect_output;

  always @(posedge clk_sample) begin
    int in_i, in_q;

    // Steps and outputs the DUT takes and gives at this edge
    if (rst_sample_n && rst_core_n && settle >= 4 && resets_seen == resets_issued) begin
      if (imf_valid !== expect_output)
        fail($sformatf("imf_valid %b at era step %0d, expected %b", imf_valid, era_steps, expect_output));
      if (imf_valid === 1'b1) begin
        imf_tb_output(int'($signed(imf_i)), int'($signed(imf_q)));
        if (record_samples) begin
          recorded_out_i.push_back(byte'($signed(imf_i)));
          recorded_out_q.push_back(byte'($signed(imf_q)));
        end
        if (check_passthrough) begin
          int expected_word;
          expected_word = passthrough_q.size() ? passthrough_q.pop_front() : -1;
          if (expected_word != {24'd0, imf_i, imf_q})
            fail($sformatf("passthrough: output (%0d, %0d), expected input word %0h", $signed(imf_i),
                           $signed(imf_q), expected_word));
          passthrough_checked++;
        end
      end
      expect_output = 1'b0;
      if (sp_cap_valid) begin
        imf_tb_input(int'($signed(sp_cap_i)), int'($signed(sp_cap_q)));
        if (record_samples) begin
          recorded_in_i.push_back(byte'($signed(sp_cap_i)));
          recorded_in_q.push_back(byte'($signed(sp_cap_q)));
        end
        if (check_passthrough) passthrough_q.push_back({24'd0, sp_cap_i, sp_cap_q});
        expect_output = era_steps >= IMF_LATENCY;
        era_steps++;
        steps_total++;
      end
    end else begin
      expect_output = 1'b0;
    end

    // A reset pulse can fall between two sample edges
    if (rst_sample_n && rst_core_n && resets_seen == resets_issued) settle <= settle + 1;
    else settle <= 0;
    resets_seen <= resets_issued;

    // Next sample
    if (samples_on && settle >= 4 && resets_seen == resets_issued && $urandom_range(99) < valid_percent) begin
      next_sample(in_i, in_q);
      sp_cap_valid <= 1'b1;
      sp_cap_i <= 4'(in_i);
      sp_cap_q <= 4'(in_q);
    end else begin
      sp_cap_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Core side: status bundles and the watchdog

  always @(posedge clk_core) begin
    core_cycles++;
    if (core_cycles > WatchdogCoreCycles) begin
      fail("watchdog: core cycle limit reached");
      $finish;
    end
    if (rst_core_n && imf_stat_valid === 1'b1) begin
      // A bundle from before a sample reset can still arrive early in the next era
      if (era_steps < 64) begin
        bundles_dropped++;
      end else begin
        for (int k = 0; k < IMF_STAT_WORDS; k++) stat[k] = imf_stat[k*32+:32];
        events_seen |= imf_stat[IMF_STAT_EVENT_LSB+:IMF_EVENT_W];
        bundle_events = imf_stat[IMF_STAT_EVENT_LSB+:IMF_EVENT_W];
        for (int k = 0; k < IMF_STAT_WORDS; k++) imf_tb_stat_word(k, int'(stat[k]));
        imf_tb_bundle(int'(imf_stat[IMF_STAT_EVENT_LSB+:IMF_EVENT_W]));
        bundles_seen++;
        if (stat[1][IMF_SEQ_W-1:0] == seq && stat[1][4]) era_bundle_current = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Host side

  task automatic regs_reset();
    regs[0] = IMF_RESET_CTRL;
    regs[1] = IMF_RESET_BLANK;
    regs[2] = IMF_RESET_BLANK_THR;
    regs[3] = IMF_RESET_BLANK_LIMIT;
    regs[4] = IMF_RESET_N_CFG;
    regs[5] = IMF_RESET_N_Z;
    regs[6] = IMF_RESET_N_CFG;
    regs[7] = IMF_RESET_N_Z;
    regs[8] = IMF_RESET_GAIN;
  endtask

  function automatic logic [31:0] ctrl_word(input int blank_en, input int adapt, input int mode1,
                                            input int mode2, input int gain_auto, input int win,
                                            input int clear_flags);
    return 32'(blank_en) | (32'(adapt) << 1) | (32'(mode1) << 2) | (32'(mode2) << 4) |
        (32'(gain_auto) << 6) | (32'(win) << 8) | (32'(clear_flags) << 31);
  endfunction

  function automatic logic [31:0] stage_word(input int m, input int mu, input int h, input int r_on,
                                             input int r_off);
    return 32'(m) | (32'(mu) << 4) | (32'(h) << 8) | (32'(r_on) << 16) | (32'(r_off) << 24);
  endfunction

  function automatic logic [31:0] blank_word(input int w, input int n, input int pre, input int post);
    return 32'(w) | (32'(n) << 8) | (32'(pre) << 16) | (32'(post) << 24);
  endfunction

  task automatic apply();
    logic [IMF_CFG_W-1:0] set;
    @(posedge clk_core);
    seq = seq + 1'b1;
    for (int k = 0; k < IMF_CFG_WORDS; k++) begin
      set[k*32+:32] = regs[k];
      imf_tb_stage_word(k, int'(regs[k]));
    end
    set[IMF_CFG_SEQ_LSB+:IMF_SEQ_W] = seq;
    void'(imf_tb_apply(int'(seq)));
    host_imf_set <= set;
    host_imf_apply <= 1'b1;
    era_bundle_current = 1'b0;
    @(posedge clk_core);
    host_imf_apply <= 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // Sequencing helpers

  task automatic run_steps(input longint count);
    longint target;
    target = steps_total + count;
    while (steps_total < target) @(posedge clk_sample);
  endtask

  task automatic wait_bundles(input int count);
    int target;
    target = bundles_seen + count;
    while (bundles_seen < target) @(posedge clk_core);
  endtask

  // Samples stop two cycles ahead of a reset, so that no output is cut off
  task automatic pause_samples();
    samples_on = 1'b0;
    repeat (3) @(posedge clk_sample);
  endtask

  task automatic resume_samples();
    @(posedge clk_sample);
    wait (settle >= 4 && resets_seen == resets_issued);
    samples_on = 1'b1;
  endtask

  task automatic sample_reset(input int cycles);
    pause_samples();
    #1;
    rst_sample_n = 1'b0;
    resets_issued++;
    imf_tb_sample_reset(int'(era_bundle_current));
    era_steps = 0;
    era_bundle_current = 1'b0;
    passthrough_q.delete();
    repeat (cycles) @(posedge clk_sample);
    #1;
    rst_sample_n = 1'b1;
    resume_samples();
  endtask

  task automatic core_reset(input int cycles);
    pause_samples();
    @(posedge clk_core);
    #1;
    rst_core_n = 1'b0;
    resets_issued++;
    imf_tb_core_reset(int'(era_bundle_current));
    era_steps = 0;
    seq = '0;
    regs_reset();
    host_imf_set = IMF_CFG_RESET;
    era_bundle_current = 1'b0;
    passthrough_q.delete();
    repeat (cycles) @(posedge clk_core);
    #1;
    rst_core_n = 1'b1;
    resume_samples();
  endtask

  // Every apply is loaded and reported before the test ends
  task automatic drain();
    int waited;
    waited = 0;
    while (!era_bundle_current && waited < 64) begin
      wait_bundles(1);
      waited++;
    end
    if (!era_bundle_current) fail($sformatf("sequence %0d never reported as loaded", seq));
    wait_bundles(2);
    pause_samples();
  endtask

  // ---------------------------------------------------------------------
  // Checks on the reported status

  function automatic real zero_angle(input logic [31:0] word);
    real re, im;
    re = real'($signed(word[15:0]));
    im = real'($signed(word[31:16]));
    return $atan2(im, re);
  endfunction

  function automatic real zero_magnitude(input logic [31:0] word);
    real re, im;
    re = real'($signed(word[15:0])) / 16384.0;
    im = real'($signed(word[31:16])) / 16384.0;
    return $sqrt(re * re + im * im);
  endfunction

  function automatic real angle_error(input real angle, input real freq);
    real error;
    error = angle - 2.0 * Pi * freq;
    while (error > Pi) error -= 2.0 * Pi;
    while (error < -Pi) error += 2.0 * Pi;
    return error < 0.0 ? -error : error;
  endfunction

  task automatic check_zero(input int stage, input real tolerance, input string label);
    logic [31:0] word;
    real error;
    word = stat[stage ? 6 : 3];
    error = angle_error(zero_angle(word), cw_freq);
    $display("tb_imf %s: stage %0d z = %0.3f at %0.3f rad, jammer at %0.3f rad", label, stage + 1,
             zero_magnitude(word), zero_angle(word), 2.0 * Pi * cw_freq);
    if (error > tolerance || zero_magnitude(word) < 0.7 || zero_magnitude(word) > 1.3)
      fail($sformatf("%s: stage %0d zero %08h is not at the jammer frequency %0.4f", label, stage + 1, word,
                     cw_freq));
  endtask

  function automatic real seeded_freq();
    real freq;
    freq = 0.05 + real'($urandom_range(300)) / 1000.0;
    return $urandom_range(1) ? freq : -freq;
  endfunction

  // ---------------------------------------------------------------------
  // Tests

  task automatic test_passthrough();
    check_passthrough = 1'b1;
    noise_sigma = 4.0;
    valid_percent = 70;
    resume_samples();
    run_steps(3000);
    sample_reset(3);
    run_steps(2500);
    core_reset(5);
    valid_percent = 100;
    run_steps(2500);
    drain();
    if (passthrough_checked < 7000) fail($sformatf("only %0d passthrough samples", passthrough_checked));
    check_passthrough = 1'b0;
  endtask

  task automatic check_notch(input int mode, input int stage, input string label);
    case (mode)
      IMF_MODE_OFF: begin
        if (stat[3] != 0 || stat[6] != 0) fail($sformatf("%s: zero not held at 0", label));
        if (stat[9][1:0] != 0) fail($sformatf("%s: engaged", label));
      end
      IMF_MODE_MONITOR: begin
        check_zero(stage, 0.15, label);
        if (stat[9][1:0] != 0) fail($sformatf("%s: monitor engaged", label));
      end
      IMF_MODE_AUTO: begin
        check_zero(stage, 0.15, label);
        if (stat[9][stage] != 1'b1) fail($sformatf("%s: stage %0d not engaged", label, stage + 1));
        if (!events_seen[stage ? IMF_EVENT_ENGAGE2 : IMF_EVENT_ENGAGE1])
          fail($sformatf("%s: no engage event", label));
        if (events_seen[stage ? IMF_EVENT_RELEASE2 : IMF_EVENT_RELEASE1])
          fail($sformatf("%s: released on a jammer", label));
      end
      default: begin
        check_zero(stage, 0.15, label);
        if (stat[9][stage] != 1'b1) fail($sformatf("%s: forced stage not engaged", label));
        if (events_seen[3:0] != 0) fail($sformatf("%s: forced stage raised events", label));
      end
    endcase
    if (mode != IMF_MODE_OFF && stat[stage ? 8 : 5] >= stat[stage ? 7 : 4])
      fail($sformatf("%s: output power %0d not below input power %0d", label, stat[stage ? 8 : 5],
                     stat[stage ? 7 : 4]));
  endtask

  task automatic test_notch(input int mode);
    noise_sigma = 1.0;
    cw_amp = 4.0;
    cw_freq = seeded_freq();
    valid_percent = 90;
    resume_samples();
    run_steps(200);

    // Stage 1 alone, then stage 2 alone. Each acquires from the reset zero (1.0) with a
    // small M, then tracks with M = 6, which keeps z because the mode does not change.
    for (int stage = 0; stage < 2; stage++) begin
      regs_reset();
      regs[0] = ctrl_word(0, 0, stage ? 0 : mode, stage ? mode : 0, 0, 8, 1);
      regs[4 + 2 * stage] = stage_word(3, 4, 4, 'h30, 'h18);
      events_seen = '0;
      apply();
      run_steps(20000);
      wait_bundles(1);
      check_notch(mode, stage, $sformatf("mode %0d", mode));

      regs[4 + 2 * stage] = stage_word(6, 6, 4, 'h30, 'h18);
      apply();
      run_steps(10000);
      wait_bundles(1);
      check_notch(mode, stage, $sformatf("mode %0d at M 6", mode));
    end
    drain();
  endtask

  task automatic test_blank(input int adapt);
    noise_sigma = 1.2;
    pulse_amp = 7.0;
    pulse_period = 150 + $urandom_range(100);
    pulse_width = 3 + $urandom_range(5);
    valid_percent = 85;
    resume_samples();
    regs_reset();
    regs[0] = ctrl_word(1, adapt, 0, 0, 0, 9, 0);
    regs[1] = blank_word(4 + $urandom_range(4), 2 + $urandom_range(1), $urandom_range(6), 2 + $urandom_range(20));
    regs[2] = (32'(9 + $urandom_range(30)) << 16) | 32'(200 + $urandom_range(100));
    apply();
    run_steps(20000);
    wait_bundles(1);
    if (stat[12] == 0 || stat[11] == 0)
      fail($sformatf("no pulses (%0d) or blanked samples (%0d) in a window with pulses", stat[12], stat[11]));
    if (stat[10][11:0] < regs[2][11:0]) fail($sformatf("threshold %0d below THR", stat[10][11:0]));
    drain();
  endtask

  task automatic test_level_step();
    int window_of_step;
    int last_over;
    noise_sigma = 1.2;
    valid_percent = 100;
    resume_samples();
    regs_reset();
    regs[0] = ctrl_word(1, 1, 0, 0, 0, 7, 0);
    regs[1] = blank_word(8, 4, 4, 16);
    regs[2] = (32'd24 << 16) | 32'd256;
    apply();
    run_steps(5000);
    wait_bundles(1);
    window_of_step = int'(stat[0]);
    level = 4.0;
    last_over = window_of_step;
    for (int k = 0; k < 40; k++) begin
      wait_bundles(1);
      if (256 * stat[11] > 32 * 128) last_over = int'(stat[0]);
    end
    $display("tb_imf level step: windows %0d to %0d over the limit, threshold now %0d", window_of_step,
             last_over, stat[10][11:0]);
    if (last_over - window_of_step > 8)
      fail($sformatf("blanking still over the limit %0d windows after a 12 dB step", last_over - window_of_step));
    level = 1.0;
    drain();
  endtask

  function automatic real power_of_two(input int exponent);
    real value;
    value = 1.0;
    for (int k = 0; k < exponent; k++) value *= 2.0;
    for (int k = 0; k > exponent; k--) value /= 2.0;
    return value;
  endfunction

  // The mean of the notch update for a tone of amplitude a words at w rad per sample in
  // white noise of power n words per sample, with u = z e^-jw and g = 1 - rho u:
  //   p = a^2 e^jw (1 - u) / |g|^2 - 2^-M z n / (1 - rho^2 |z|^2),  z += p / 2^(MU + 2 M + Pexp)
  // The first term pulls z to e^jw, the second shrinks it by the noise in y1.
  task automatic predict_zero(inout real zero_re, inout real zero_im, input int m, input int mu, input int pexp,
                              input int steps);
    real rho, tone, noise, scale, w_re, w_im, u_re, u_im, g_re, g_im, g2, p_re, p_im, shrink;
    rho = 1.0 - power_of_two(-m);
    tone = (16.0 * cw_amp) ** 2;
    noise = 2.0 * 256.0 * (noise_sigma * noise_sigma + 1.0 / 12.0);
    scale = power_of_two(-(mu + 2 * m + pexp));
    w_re = $cos(2.0 * Pi * cw_freq);
    w_im = $sin(2.0 * Pi * cw_freq);
    for (int k = 0; k < steps; k++) begin
      u_re = zero_re * w_re + zero_im * w_im;
      u_im = zero_im * w_re - zero_re * w_im;
      g_re = 1.0 - rho * u_re;
      g_im = -rho * u_im;
      g2 = g_re * g_re + g_im * g_im;
      p_re = tone * ((1.0 - u_re) * w_re + u_im * w_im) / g2;
      p_im = tone * ((1.0 - u_re) * w_im - u_im * w_re) / g2;
      shrink = power_of_two(-m) * noise / (1.0 - rho * rho * (zero_re * zero_re + zero_im * zero_im));
      zero_re += (p_re - shrink * zero_re) * scale;
      zero_im += (p_im - shrink * zero_im) * scale;
    end
  endtask

  function automatic int floor_log2(input longint value);
    int e;
    e = 0;
    while (value > 1) begin
      value >>= 1;
      e++;
    end
    return e;
  endfunction

  task automatic wait_loaded();
    do wait_bundles(1); while (stat[1][IMF_SEQ_W-1:0] != seq || !stat[1][4]);
  endtask

  // IMF-5, stage 1 at M = 2 and 9 with MU = 0 and 15. Each corner starts 0.25 rad off the
  // jammer on the unit circle, as firmware would load a zero found with a small M, and
  // runs 64 windows of 256 samples. A corner converges when:
  //   MU = 0: the residual power summed over windows 4 (M = 2) or 48 (M = 9) to 63 is below
  //   half the input power summed over the same windows, and at M = 9 z ends within
  //   0.1 rad of the jammer (z jitters by design at M = 2 and MU = 0);
  //   MU = 15: z ends where the mean update puts it, within half the predicted move plus
  //   4 LSB, so it moves towards the jammer at the specified rate and no faster.
  // No corner may set a saturation flag of stage 1.
  task automatic test_extremes();
    int ms[2] = '{2, 9};
    int mus[2] = '{0, 15};
    localparam int Windows = 64;
    noise_sigma = 1.0;
    cw_amp = 3.0;
    valid_percent = 100;
    resume_samples();
    foreach (ms[a]) begin
      foreach (mus[b]) begin
        string label;
        real offset, start_re, start_im, zero_re, zero_im, seen_re, seen_im, move, deviation, error;
        int start_i, start_q, pexp, first_window, window, done, from;
        longint sum_in, sum_out;
        label = $sformatf("M %0d MU %0d", ms[a], mus[b]);
        cw_freq = seeded_freq();
        offset = $urandom_range(1) ? 0.25 : -0.25;
        start_i = int'($floor(16384.0 * $cos(2.0 * Pi * cw_freq + offset) + 0.5));
        start_q = int'($floor(16384.0 * $sin(2.0 * Pi * cw_freq + offset) + 0.5));
        start_re = real'(start_i) / 16384.0;
        start_im = real'(start_q) / 16384.0;
        $display("tb_imf %s: start zero (%0d, %0d), %s the unit circle", label, start_i, start_q,
                 start_i * start_i + start_q * start_q > 2 ** 28 ? "outside" : "on or inside");

        // Stage off first, so that the corner starts from its Z register
        regs_reset();
        apply();
        wait_loaded();
        regs[0] = ctrl_word(0, 0, IMF_MODE_FORCED, 0, 0, 8, 1);
        regs[4] = stage_word(ms[a], mus[b], 4, 'h30, 'h18);
        regs[5] = {16'(start_q), 16'(start_i)};
        apply();
        wait_loaded();

        // Window by window, with the Pexp each window runs with
        from = ms[a] == 2 ? 4 : 48;
        first_window = int'(stat[0]);
        done = 0;
        pexp = 15;
        zero_re = start_re;
        zero_im = start_im;
        sum_in = 0;
        sum_out = 0;
        while (1) begin
          window = int'(stat[0]) - first_window;
          predict_zero(zero_re, zero_im, ms[a], mus[b], pexp, 256 * (window + 1 - done));
          done = window + 1;
          pexp = stat[4] == 0 ? 0 : floor_log2(longint'(stat[4]));
          if (stat[15][2:0] != 0)
            fail($sformatf("%s: stage 1 saturated in window %0d, flags %02h", label, window, stat[15]));
          if (window >= from && window < Windows) begin
            sum_in += longint'(stat[4]);
            sum_out += longint'(stat[5]);
          end
          if (window >= Windows - 1) break;
          wait_bundles(1);
        end

        seen_re = real'($signed(stat[3][15:0])) / 16384.0;
        seen_im = real'($signed(stat[3][31:16])) / 16384.0;
        error = angle_error(zero_angle(stat[3]), cw_freq);
        $display("tb_imf %s: z from %0.4f to %0.4f rad off the jammer, residual %0.3f of the input over windows %0d to %0d",
                 label, offset, error, real'(sum_out) / real'(sum_in), from, Windows - 1);
        if (mus[b] == 0) begin
          if (2 * sum_out >= sum_in)
            fail($sformatf("%s: residual power %0d not below half the input power %0d", label, sum_out, sum_in));
          if (ms[a] == 9 && error > 0.1)
            fail($sformatf("%s: zero %08h %0.4f rad off the jammer", label, stat[3], error));
        end else begin
          move = $sqrt((zero_re - start_re) ** 2 + (zero_im - start_im) ** 2);
          deviation = $sqrt((seen_re - zero_re) ** 2 + (seen_im - zero_im) ** 2);
          $display("tb_imf %s: z (%0.5f, %0.5f), predicted (%0.5f, %0.5f), predicted move %0.5f", label, seen_re,
                   seen_im, zero_re, zero_im, move);
          if (deviation > 0.5 * move + 4.0 / 16384.0)
            fail($sformatf("%s: z (%0.5f, %0.5f) is %0.5f from the predicted (%0.5f, %0.5f) after a move of %0.5f",
                           label, seen_re, seen_im, deviation, zero_re, zero_im, move));
        end
      end
    end
    drain();
  endtask

  task automatic test_apply_race();
    logic [IMF_SEQ_W-1:0] skipped_seq;
    int seen_skipped;
    noise_sigma = 2.0;
    cw_amp = 2.0;
    cw_freq = seeded_freq();
    valid_percent = 95;
    resume_samples();
    run_steps(300);
    for (int round = 0; round < 6; round++) begin
      // First apply, then a second and a third while the first is in flight
      regs_reset();
      regs[0] = ctrl_word(round % 2, 0, IMF_MODE_FORCED, IMF_MODE_MONITOR, 0, 6, 0);
      apply();
      repeat (2 + $urandom_range(6)) @(posedge clk_core);
      regs[0] = ctrl_word(0, 0, IMF_MODE_AUTO, 0, 1, 7, 1);
      apply();
      skipped_seq = seq;
      repeat (1 + $urandom_range(4)) @(posedge clk_core);
      regs[0] = ctrl_word(1, 1, IMF_MODE_MONITOR, IMF_MODE_FORCED, round % 2, 6, 0);
      regs[8] = 32'h0050_3800 | 32'(20 + round);
      apply();
      // A register edit after the last apply is not sent
      regs[0] = ctrl_word(0, 0, IMF_MODE_FORCED, IMF_MODE_FORCED, 0, 6, 0);
      seen_skipped = 0;
      for (int k = 0; k < 4; k++) begin
        wait_bundles(1);
        if (stat[1][IMF_SEQ_W-1:0] == skipped_seq) seen_skipped++;
      end
      if (stat[1][IMF_SEQ_W-1:0] != seq || !stat[1][4])
        fail($sformatf("round %0d: sequence %0d in effect, expected %0d", round, stat[1][3:0], seq));
      if (seen_skipped) fail($sformatf("round %0d: the overwritten apply %0d was loaded", round, skipped_seq));
      if (imf_busy) fail($sformatf("round %0d: busy after the load was reported", round));
      run_steps(1000 + $urandom_range(1000));
    end
    drain();
  endtask

  task automatic test_sample_reset();
    noise_sigma = 2.0;
    cw_amp = 2.0;
    cw_freq = seeded_freq();
    valid_percent = 80;
    resume_samples();
    for (int round = 0; round < 4; round++) begin
      regs_reset();
      regs[0] = ctrl_word(1, round % 2, IMF_MODE_AUTO, IMF_MODE_MONITOR, 1, 6 + round, 0);
      regs[1] = blank_word(6, 3, 2, 8);
      apply();
      if (round % 2 == 0) begin
        // During the transfer
        repeat (1 + $urandom_range(8)) @(posedge clk_core);
      end else begin
        // In mid-window, after the load was reported
        wait_bundles(2);
        run_steps(20 + $urandom_range(40));
      end
      sample_reset(2 + $urandom_range(4));
      wait_bundles(3);
      if (stat[1][IMF_SEQ_W-1:0] != seq || !stat[1][4])
        fail($sformatf("round %0d: after the sample reset sequence %0d loaded %0d, expected %0d loaded", round,
                       stat[1][3:0], stat[1][4], seq));
      if (imf_busy) fail($sformatf("round %0d: busy after the resend was reported", round));
    end
    drain();
  endtask

  task automatic test_core_reset();
    noise_sigma = 2.0;
    cw_amp = 2.0;
    cw_freq = seeded_freq();
    valid_percent = 90;
    resume_samples();
    for (int round = 0; round < 3; round++) begin
      regs_reset();
      regs[0] = ctrl_word(1, 1, IMF_MODE_FORCED, IMF_MODE_AUTO, 1, 6, 0);
      regs[8] = 32'h0050_3800 | 32'(40 + round);
      apply();
      // The last round resets the core during the transfer
      if (round == 2) repeat (1 + $urandom_range(5)) @(posedge clk_core);
      else wait_bundles(2);
      core_reset(3 + $urandom_range(20));
      if (imf_stat !== '0) fail("live status not 0 after a core reset");
      wait_bundles(2);
      if (stat[1] != 32'h10) fail($sformatf("after a core reset the apply word is %08h, expected reset set 0 loaded", stat[1]));
      if (stat[9][13:8] != IMF_G_UNITY) fail($sformatf("gain %0d after a core reset", stat[9][13:8]));
    end
    drain();
  endtask

  task automatic test_clock_stop();
    longint cycles_busy;
    int bundles_before;
    noise_sigma = 2.0;
    valid_percent = 100;
    resume_samples();
    regs_reset();
    regs[0] = ctrl_word(0, 0, 0, 0, 0, 6, 0);
    apply();
    wait_bundles(2);
    for (int round = 0; round < 3; round++) begin
      // The sample clock stops with the samples still on, so the pipeline just freezes
      @(posedge clk_sample);
      #1;
      sample_clock_run = 1'b0;
      repeat (20) @(posedge clk_core);
      bundles_before = bundles_seen;
      regs[0] = ctrl_word(1, 0, IMF_MODE_MONITOR, 0, 0, 6 + round, 0);
      apply();
      cycles_busy = 0;
      repeat (4000) begin
        @(posedge clk_core);
        if (imf_busy === 1'b1) cycles_busy++;
      end
      if (cycles_busy < 3990) fail($sformatf("busy for only %0d of 4000 cycles with the sample clock stopped", cycles_busy));
      if (bundles_seen != bundles_before) fail("a window ended with the sample clock stopped");
      sample_clock_run = 1'b1;
      cycles_busy = 0;
      while (imf_busy === 1'b1 && cycles_busy < 2000) begin
        @(posedge clk_core);
        cycles_busy++;
      end
      if (imf_busy) fail("still busy 2000 core cycles after the sample clock restarted");
      wait_bundles(1);
      if (stat[1][IMF_SEQ_W-1:0] != seq) fail($sformatf("sequence %0d in effect, expected %0d", stat[1][3:0], seq));
    end
    drain();
  endtask

  task automatic test_skip();
    int window_before;
    noise_sigma = 1.2;
    pulse_amp = 7.0;
    pulse_period = 40;
    pulse_width = 6;
    valid_percent = 100;
    resume_samples();
    regs_reset();
    regs[0] = ctrl_word(1, 0, IMF_MODE_AUTO, 0, 1, 6, 0);
    regs[1] = blank_word(4, 2, 2, 4);
    regs[3] = 32'd4;
    apply();
    wait_bundles(3);
    for (int round = 0; round < 4; round++) begin
      window_before = int'(stat[0]);
      events_seen = '0;
      // Core clock paused for about ten windows of 64 samples
      @(posedge clk_core);
      #1;
      core_clock_run = 1'b0;
      #(64'd20_000_000 + 64'(round) * 64'd3_000_000);
      core_clock_run = 1'b1;
      wait_bundles(1);
      if (stat[1][15:8] == 0) fail($sformatf("no window skipped across a core pause (window %0d after %0d)", stat[0], window_before));
      if (!events_seen[IMF_EVENT_BLANK_LIMIT]) fail("blanking limit event lost across skipped windows");
      // A slow core for a while
      core_half_ps = 12500;
      wait_bundles(3);
      core_half_ps = 1250;
    end
    if (imf_tb_windows_skipped() < 20) fail($sformatf("only %0d windows skipped", imf_tb_windows_skipped()));
    pulse_period = 0;
    drain();
  endtask

  task automatic random_config();
    int w;
    regs[0] = ctrl_word($urandom_range(1), $urandom_range(1), $urandom_range(3), $urandom_range(3), $urandom_range(1),
                        6 + $urandom_range(4), $urandom_range(3) == 0);
    w = 1 + $urandom_range(15);
    regs[1] = blank_word(w, 1 + $urandom_range(w - 1), $urandom_range(15), $urandom_range(255));
    regs[2] = (32'(9 + $urandom_range(54)) << 16) | 32'($urandom_range(4095));
    regs[3] = 32'($urandom_range(255));
    for (int stage = 0; stage < 2; stage++) begin
      int r_on;
      r_on = 'h10 + $urandom_range('hEF);
      regs[4 + 2 * stage] = stage_word(2 + $urandom_range(7), $urandom_range(15), 1 + $urandom_range(14), r_on,
                                       'h10 + $urandom_range(r_on - 'h10));
      regs[5 + 2 * stage] = $urandom;
    end
    begin
      int low;
      int high;
      low = $urandom_range(200);
      high = low + (low >> 3) + 2;
      high += $urandom_range(255 - high);
      regs[8] = 32'($urandom_range(63)) | (32'(low) << 8) | (32'(high) << 16);
    end
  endtask

  task automatic test_random();
    valid_percent = 60 + $urandom_range(40);
    resume_samples();
    for (int round = 0; round < 12; round++) begin
      noise_sigma = 0.5 + real'($urandom_range(30)) / 10.0;
      cw_amp = real'($urandom_range(50)) / 10.0;
      cw_freq = seeded_freq();
      pulse_period = $urandom_range(3) == 0 ? 0 : 50 + $urandom_range(400);
      pulse_width = 1 + $urandom_range(10);
      pulse_amp = 3.0 + real'($urandom_range(40)) / 10.0;
      regs_reset();
      random_config();
      apply();
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(10)) @(posedge clk_core);
        random_config();
        apply();
      end
      run_steps(1000 + $urandom_range(4000));
      wait_bundles(1);
    end
    drain();
  endtask

  // Blanked samples through an engaged stage at a high gain. One LSB of e is 1/16 of an
  // input LSB, which the requantizer rounds away below g = 57, so the blanked outputs are
  // compared where a wrong e on a blanked sample would still show. The TB works out the
  // blank flags itself: the blanker settings stay the same from the first load on and T
  // is the reset THR throughout, so only the first load step is needed.
  task automatic test_blank_engaged_gain();
    localparam int Thr = int'(IMF_RESET_BLANK_THR[IMF_THR_W-1:0]);
    int width, need, pre, post, first_load, load_63, load_both, first_window_both;
    int steps, outputs, not_zero, blanked_seen, window_length;
    int phase_counts[3];
    longint blanked_total, last_window_step;
    bit above[$];
    bit det[$];
    bit blanked;

    noise_sigma = 1.0;
    cw_amp = 3.0;
    cw_freq = seeded_freq();
    pulse_amp = 7.0;
    pulse_period = 150 + $urandom_range(100);
    pulse_width = 3 + $urandom_range(5);
    valid_percent = 90;
    width = 4 + $urandom_range(4);
    need = 2 + $urandom_range(1);
    pre = need - 1 + $urandom_range(3);
    post = 2 + $urandom_range(12);
    window_length = 256;
    record_samples = 1'b1;
    resume_samples();
    run_steps(200);

    // Stage 1 forced at GAIN 60: acquire with M = 3, then M = 6
    regs_reset();
    regs[0] = ctrl_word(1, 0, IMF_MODE_FORCED, IMF_MODE_OFF, 0, 8, 1);
    regs[1] = blank_word(width, need, pre, post);
    regs[2] = IMF_RESET_BLANK_THR;
    regs[4] = stage_word(3, 4, 4, 'h30, 'h18);
    regs[8] = (IMF_RESET_GAIN & 32'hFFFF_FFC0) | 32'd60;
    apply();
    wait_loaded();
    first_load = int'(stat[2]) + IMF_LATENCY;
    run_steps(20000);
    regs[4] = stage_word(6, 6, 4, 'h30, 'h18);
    apply();
    run_steps(10000);

    // GAIN 63, then stage 2 forced behind stage 1 as well
    regs[8] = (IMF_RESET_GAIN & 32'hFFFF_FFC0) | 32'd63;
    apply();
    wait_loaded();
    load_63 = int'(stat[2]) + IMF_LATENCY;
    run_steps(10000);
    regs[0] = ctrl_word(1, 0, IMF_MODE_FORCED, IMF_MODE_FORCED, 0, 8, 0);
    regs[6] = stage_word(3, 4, 4, 'h30, 'h18);
    apply();
    wait_loaded();
    load_both = int'(stat[2]) + IMF_LATENCY;
    first_window_both = int'(stat[0]);
    run_steps(10000);
    drain();
    record_samples = 1'b0;

    // Blank flags from the inputs
    steps = recorded_in_i.size();
    outputs = recorded_out_i.size();
    if (longint'(steps) != era_steps) fail($sformatf("%0d inputs recorded in %0d steps", steps, era_steps));
    for (int n = 0; n < steps; n++) begin
      int a, b, m, count;
      a = recorded_in_i[n] < 0 ? -recorded_in_i[n] : recorded_in_i[n];
      b = recorded_in_q[n] < 0 ? -recorded_in_q[n] : recorded_in_q[n];
      m = a > b ? 2 * a + b : 2 * b + a;
      above.push_back(16 * m > Thr);
      count = 0;
      for (int k = 0; k < width && k <= n; k++) count += above[n-k];
      det.push_back(n >= first_load && count >= need);
    end

    // Blanked outputs are (0, 0); count those that passed an engaged stage
    not_zero = 0;
    blanked_seen = 0;
    phase_counts = '{0, 0, 0};
    for (int j = 0; j < outputs; j++) begin
      blanked = 1'b0;
      for (int t = j - post; t <= j + pre; t++) if (t >= 0 && t < steps && det[t]) blanked = 1'b1;
      if (!blanked) continue;
      blanked_seen++;
      if (j + IMF_DELAY >= first_load) begin
        if (j + IMF_DELAY + 2 < load_63) phase_counts[0]++;
        else if (j + IMF_DELAY + 1 < load_both) phase_counts[1]++;
        else phase_counts[2]++;
      end
      if (recorded_out_i[j] != 0 || recorded_out_q[j] != 0) begin
        not_zero++;
        if (not_zero <= 10)
          fail($sformatf("blanked output %0d is (%0d, %0d), expected (0, 0)", j, recorded_out_i[j],
                         recorded_out_q[j]));
      end
    end
    if (not_zero > 10) fail($sformatf("%0d blanked outputs in all are not (0, 0)", not_zero));

    // The TB's blank flags against the DUT's total, counted up to the last window end
    last_window_step = longint'(load_both) + longint'(int'(stat[0]) - first_window_both + 1) *
        window_length - 1;
    blanked_total = 0;
    for (int j = 0; j + IMF_DELAY <= last_window_step && j < steps; j++) begin
      blanked = 1'b0;
      for (int t = j - post; t <= j + pre; t++) if (t >= 0 && t < steps && det[t]) blanked = 1'b1;
      blanked_total += blanked;
    end
    $display("tb_imf W %0d N %0d PRE %0d POST %0d: %0d of %0d outputs blanked", width, need, pre, post,
             blanked_seen, outputs);
    $display("tb_imf blanked through an engaged stage: %0d at GAIN 60, %0d at 63, %0d at 63 with both stages",
             phase_counts[0], phase_counts[1], phase_counts[2]);
    if (blanked_total != longint'(stat[13]))
      fail($sformatf("%0d samples blanked up to step %0d by the TB's count, BLANKED_TOTAL %0d", blanked_total,
                     last_window_step, stat[13]));
    foreach (phase_counts[k])
      if (phase_counts[k] < 100)
        fail($sformatf("only %0d blanked outputs through an engaged stage in phase %0d", phase_counts[k], k));
    pulse_period = 0;
  endtask

  // An auto stage and the gain followed bundle by bundle. From the previous bundle and
  // this bundle's P_in and P_out the TB predicts the engaged state, the hold count and g.
  // P is S >> WIN, so a power test whose margin is within that truncation is left open,
  // and the hold count is unknown until the next release.
  int follow_stage;
  logic [31:0] follow_cfg;
  bit follow_gain_auto;
  int follow_low;
  int follow_high;
  int follow_window;
  bit follow_engaged;
  int follow_hold;
  int follow_g;
  int follow_engages;
  int follow_releases;
  int follow_release_window;
  int follow_engage_jump;
  int follow_release_jump;

  function automatic int lg(input longint value);
    int e;
    if (value <= 0) return 0;
    e = floor_log2(value);
    return 8 * e + int'(((value << 3) >> e) - 8);
  endfunction

  task automatic follow_start(input int stage, input logic [31:0] stage_cfg, input bit gain_auto,
                              input logic [31:0] gain_word);
    follow_stage = stage;
    follow_cfg = stage_cfg;
    follow_gain_auto = gain_auto;
    follow_low = int'(gain_word[15:8]);
    follow_high = int'(gain_word[23:16]);
    follow_window = 0;
    follow_engaged = 1'b0;
    follow_hold = 0;
    follow_g = gain_auto ? int'(gain_word[5:0]) : -1;
    follow_engages = 0;
    follow_releases = 0;
    follow_release_window = 0;
  endtask

  task automatic follow_bundle();
    int window, g, a16, h, jump, hold, expected;
    longint p_in, p_out, r_on, r_off, margin;
    bit engaged, engage_event, release_event;
    window = int'(stat[0]);
    if (follow_window != 0 && window != follow_window + 1)
      fail($sformatf("window %0d follows window %0d", window, follow_window));
    if (stat[1][15:8] != 0) fail($sformatf("window %0d: %0d windows skipped", window, stat[1][15:8]));
    engaged = stat[9][follow_stage];
    g = int'(stat[9][13:8]);
    a16 = int'(stat[9][31:16]);
    p_in = longint'(stat[follow_stage ? 7 : 4]);
    p_out = longint'(stat[follow_stage ? 8 : 5]);
    r_on = longint'(follow_cfg[23:16]);
    r_off = longint'(follow_cfg[31:24]);
    h = int'(follow_cfg[11:8]);
    jump = (lg(p_in) - lg(p_out)) >>> 1;
    engage_event = bundle_events[follow_stage ? IMF_EVENT_ENGAGE2 : IMF_EVENT_ENGAGE1];
    release_event = bundle_events[follow_stage ? IMF_EVENT_RELEASE2 : IMF_EVENT_RELEASE1];

    // Events with the change of state they report
    if (engage_event != (!follow_engaged && engaged))
      fail($sformatf("window %0d: engage event %0d, engaged %0d after %0d", window, engage_event, engaged,
                     follow_engaged));
    if (release_event != (follow_engaged && !engaged))
      fail($sformatf("window %0d: release event %0d, engaged %0d after %0d", window, release_event, engaged,
                     follow_engaged));

    // Engaged state and hold count from the powers
    if (!follow_engaged) begin
      margin = 16 * p_in - r_on * p_out;
      if (margin >= r_on && !engaged)
        fail($sformatf("window %0d: P_in %0d over P_out %0d passes R_ON %02h, not engaged", window, p_in,
                       p_out, r_on));
      if (margin <= -16 && engaged)
        fail($sformatf("window %0d: P_in %0d over P_out %0d fails R_ON %02h, engaged", window, p_in, p_out,
                       r_on));
      hold = 0;
    end else begin
      margin = 16 * p_in - r_off * p_out;
      if (follow_hold < 0) hold = -1;
      else if (margin <= -16) hold = follow_hold + 1;
      else if (margin >= r_off) hold = 0;
      else hold = -1;
      if (hold >= h && engaged)
        fail($sformatf("window %0d: hold count %0d reached H %0d, still engaged", window, hold, h));
      if (hold >= 0 && hold < h && !engaged)
        fail($sformatf("window %0d: released at hold count %0d, H %0d", window, hold, h));
      if (!engaged) hold = 0;
    end

    // Gain: a jump at a change of state, else the band
    if (follow_gain_auto && follow_g >= 0) begin
      if (engage_event) expected = follow_g + jump;
      else if (release_event) expected = follow_g - jump;
      else expected = follow_g + (a16 < follow_low) - (a16 > follow_high);
      if (expected < 0) expected = 0;
      if (expected > 63) expected = 63;
      if (g != expected)
        fail($sformatf("window %0d: g %0d after %0d, expected %0d (A16 %0d, engage %0d, release %0d, J %0d)",
                       window, g, follow_g, expected, a16, engage_event, release_event, jump));
    end
    if (engage_event || release_event) begin
      string change, gain_text;
      change = "released";
      if (engage_event) change = "engaged";
      gain_text = "";
      if (follow_gain_auto) gain_text = $sformatf(", g %0d to %0d", follow_g, g);
      $display("tb_imf window %0d: stage %0d %s, P_in %0d, P_out %0d, J %0d%s", window, follow_stage + 1, change,
               p_in, p_out, jump, gain_text);
    end
    if (engage_event) begin
      follow_engages++;
      follow_engage_jump = jump;
    end
    if (release_event) begin
      follow_releases++;
      follow_release_window = window;
      follow_release_jump = jump;
    end
    follow_g = follow_gain_auto ? g : -1;
    follow_engaged = engaged;
    follow_hold = hold;
    follow_window = window;
  endtask

  task automatic follow_steps(input longint count);
    longint target;
    target = steps_total + count;
    while (steps_total < target) begin
      wait_bundles(1);
      follow_bundle();
    end
  endtask

  task automatic follow_until_loaded();
    do begin
      wait_bundles(1);
      follow_bundle();
    end while (stat[1][IMF_SEQ_W-1:0] != seq || !stat[1][4]);
  endtask

  // Changes the CW amplitude from the first sample that the stage takes at the start of a
  // window. Windows run from the load step load, and window 0 after it has the count
  // first_window. Returns the count of the first window with the new amplitude.
  function automatic int change_cw_at_window(input int stage, input longint load, input int first_window,
                                             input real amp_after);
    longint window, sample;
    window = (sample_number + 8 + IMF_DELAY + stage - load + 255) / 256;
    sample = load + 256 * window - IMF_DELAY - stage;
    cw_amp_after = amp_after;
    cw_change_sample = sample;
    return first_window + int'(window);
  endfunction

  // A set with stage s in auto mode at WIN = 8: acquire with M = 3, track with M = 6
  task automatic auto_stage_acquire(input int stage, input int h, input int r_on, input int r_off,
                                    input bit gain_auto);
    regs_reset();
    regs[0] = ctrl_word(0, 0, stage ? IMF_MODE_OFF : IMF_MODE_AUTO, stage ? IMF_MODE_AUTO : IMF_MODE_OFF,
                        gain_auto, 8, 1);
    regs[4 + 2 * stage] = stage_word(3, 4, h, r_on, r_off);
    events_seen = '0;
    apply();
    wait_loaded();
    follow_start(stage, regs[4 + 2 * stage], gain_auto, regs[8]);
    follow_bundle();
    follow_steps(20000);
    regs[4 + 2 * stage] = stage_word(6, 6, h, r_on, r_off);
    apply();
    follow_until_loaded();
  endtask

  // An auto stage engaged on a CW releases once the CW stops, at the window end where its
  // hold count reaches H. The CW stops at a window start of the stage, so that window is
  // the first of the H windows without the CW.
  task automatic test_release_auto();
    int h, load, first_window, quiet_window;
    noise_sigma = 1.0;
    cw_freq = seeded_freq();
    valid_percent = 90;
    resume_samples();
    run_steps(200);
    for (int stage = 0; stage < 2; stage++) begin
      string label;
      h = 2 + $urandom_range(4);
      label = $sformatf("stage %0d H %0d", stage + 1, h);
      cw_amp = 4.0;
      cw_change_sample = 64'h7FFF_FFFF_FFFF_FFFF;
      auto_stage_acquire(stage, h, 'h30, 'h18, 1'b0);
      load = int'(stat[2]) + IMF_LATENCY;
      first_window = int'(stat[0]);
      follow_steps(10000);
      check_notch(IMF_MODE_AUTO, stage, label);
      if (follow_engages != 1 || follow_releases != 0)
        fail($sformatf("%s: %0d engages and %0d releases on the CW, expected 1 and 0", label, follow_engages,
                       follow_releases));

      // CW off, then H windows to the release and three more
      quiet_window = change_cw_at_window(stage, load, first_window, 0.0);
      while (follow_window < quiet_window + h + 2) begin
        wait_bundles(1);
        follow_bundle();
      end
      $display("tb_imf %s: CW off from window %0d, released in window %0d", label, quiet_window,
               follow_release_window);
      if (follow_releases != 1 || follow_release_window != quiet_window + h - 1)
        fail($sformatf("%s: %0d releases, the last in window %0d, expected one in window %0d", label,
                       follow_releases, follow_release_window, quiet_window + h - 1));
      if (follow_engages != 1) fail($sformatf("%s: engaged again without a CW", label));
      if (stat[9][stage] != 1'b0) fail($sformatf("%s: engaged at the end", label));
    end
    cw_change_sample = 64'h7FFF_FFFF_FFFF_FFFF;
    drain();
  endtask

  // GAIN_AUTO with an auto stage on a CW 21.7 dB over the noise (6 LSB against 0.35 LSB
  // per part). g jumps up by J at the engage, follows the band while the stage tracks,
  // and jumps down by the release window's J once the CW falls to 1 LSB. That leaves a
  // power ratio of about 4, below R_OFF = 7.0, so J at the release is not 0.
  task automatic test_gain_jump();
    int load, first_window, weak_window;
    noise_sigma = 0.35;
    cw_freq = seeded_freq();
    valid_percent = 90;
    resume_samples();
    run_steps(200);
    for (int stage = 0; stage < 2; stage++) begin
      string label;
      label = $sformatf("stage %0d", stage + 1);
      cw_amp = 6.0;
      cw_change_sample = 64'h7FFF_FFFF_FFFF_FFFF;

      // Fixed gain in between, so that the next set starts at GAIN
      regs_reset();
      apply();
      wait_loaded();
      auto_stage_acquire(stage, 3, 'h90, 'h70, 1'b1);
      load = int'(stat[2]) + IMF_LATENCY;
      first_window = int'(stat[0]);
      follow_steps(10000);
      if (follow_engages != 1 || follow_releases != 0 || stat[9][stage] != 1'b1)
        fail($sformatf("%s: %0d engages and %0d releases on the strong CW, expected 1 and 0", label,
                       follow_engages, follow_releases));

      weak_window = change_cw_at_window(stage, load, first_window, 1.0);
      while (follow_releases == 0 && follow_window < weak_window + 40) begin
        wait_bundles(1);
        follow_bundle();
      end
      wait_bundles(1);
      follow_bundle();
      $display("tb_imf %s: J %0d at the engage, J %0d at the release in window %0d (CW weak from window %0d)",
               label, follow_engage_jump, follow_release_jump, follow_release_window, weak_window);
      if (follow_releases != 1) fail($sformatf("%s: %0d releases on the weak CW", label, follow_releases));
      else if (follow_release_jump < 2)
        fail($sformatf("%s: J %0d at the release is too small to show the jump", label, follow_release_jump));
    end
    cw_change_sample = 64'h7FFF_FFFF_FFFF_FFFF;
    drain();
  endtask

  // ---------------------------------------------------------------------
  // Main

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "imf_passthrough";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    imf_tb_start();
    regs_reset();
    seq = '0;

    // Both resets at power-up, then the core reset released first
    #(100);
    rst_sample_n = 1'b0;
    rst_core_n = 1'b0;
    #(100_000);
    @(posedge clk_core);
    #1;
    rst_core_n = 1'b1;
    @(posedge clk_sample);
    #1;
    rst_sample_n = 1'b1;

    case (test_name)
      "imf_passthrough": test_passthrough();
      "imf_notch_off": test_notch(IMF_MODE_OFF);
      "imf_notch_monitor": test_notch(IMF_MODE_MONITOR);
      "imf_notch_auto": test_notch(IMF_MODE_AUTO);
      "imf_notch_forced": test_notch(IMF_MODE_FORCED);
      "imf_blank_fixed": test_blank(0);
      "imf_blank_adaptive": test_blank(1);
      "imf_level_step": test_level_step();
      "imf_extremes": test_extremes();
      "imf_apply_race": test_apply_race();
      "imf_sample_reset": test_sample_reset();
      "imf_core_reset": test_core_reset();
      "imf_clock_stop": test_clock_stop();
      "imf_skip": test_skip();
      "imf_random": test_random();
      "imf_blank_engaged_gain": test_blank_engaged_gain();
      "imf_release_auto": test_release_auto();
      "imf_gain_jump": test_gain_jump();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    imf_tb_finish(int'(era_bundle_current));
    errors += imf_tb_errors();
    if (imf_tb_outputs_checked() < 1000 || imf_tb_bundles_checked() < 2)
      fail($sformatf("too little compared: %0d outputs, %0d bundles", imf_tb_outputs_checked(),
                     imf_tb_bundles_checked()));
    if (errors == 0)
      $display("tb_imf %s: PASS, %0d outputs and %0d bundles equal to the model, %0d windows skipped", test_name,
               imf_tb_outputs_checked(), imf_tb_bundles_checked(), imf_tb_windows_skipped());
    else $error("tb_imf %s: FAIL, %0d errors", test_name, errors);
    $finish;
  end

endmodule
