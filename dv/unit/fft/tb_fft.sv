// Unit testbench of the FFT engines
module tb_fft;

  `include "kap_fft.vh"

  parameter int HAS_SHORT = 1;

  localparam int Engines = 2;
  localparam int Forward = 0;
  localparam int Inverse = 1;
  localparam real MinSqnr = 50.0;
  localparam int TimeoutCycles = 200000;
  localparam int CodeChips = 1023;
  localparam int CodeScale = 32767;
  localparam int SampleMax = 127;
  localparam int SampleMin = -128;
  localparam int FullScaleRadius = (1 << (FFT_W - 1)) - 64;
  localparam longint WordMax = (1 << (FFT_W - 1)) - 1;
  localparam longint WordMin = -(1 << (FFT_W - 1));

  import "DPI-C" function void fft_model_seed(input int seed);
  import "DPI-C" function int fft_model_uniform(
    input int low,
    input int high
  );
  import "DPI-C" function real fft_model_normal();
  import "DPI-C" function void fft_model_clear();
  import "DPI-C" function void fft_model_push(
    input int re,
    input int im
  );
  import "DPI-C" function void fft_model_transform(input int inverse);
  import "DPI-C" function real fft_model_re(input int k);
  import "DPI-C" function real fft_model_im(input int k);

  // One frame, as sent and as received
  class Frame;
    string label;
    int engine;
    int points;
    bit is_short;
    bit [FFT_STAGES-1:0] shift;
    bit [FFT_EXP_W-1:0] exp_in;
    int level;
    int gap;
    int stream_re[];
    int stream_im[];
    bit checked;
    bit chained;
    int code_delay;
    Frame mirror_of;
    int generation;
    longint start_edge;
    int out_re[];
    int out_im[];

    function new(string name, int engine_index, int size, int gap_cycles);
      label = name;
      engine = engine_index;
      points = size;
      is_short = (size == FFT_N_SHORT);
      gap = gap_cycles;
      checked = 1;
      chained = 0;
      code_delay = -1;
      mirror_of = null;
      stream_re = new[size];
      stream_im = new[size];
      out_re = new[size];
      out_im = new[size];
    endfunction
  endclass

  // Results per case
  string case_names[$];
  real case_min_sqnr[string];
  int case_frames[string];

  logic clk_core;
  logic rst_core_n;
  longint edge_count;
  int errors;
  int checks;
  int tb_seed;
  int reset_count;

  logic in_valid[Engines];
  logic in_first[Engines];
  logic in_short[Engines];
  logic [FFT_STAGES-1:0] in_shift[Engines];
  logic [FFT_EXP_W-1:0] in_exp[Engines];
  logic signed [FFT_W-1:0] in_re[Engines];
  logic signed [FFT_W-1:0] in_im[Engines];
  logic out_valid[Engines];
  logic out_first[Engines];
  logic out_short[Engines];
  logic [FFT_EXP_W-1:0] out_exp[Engines];
  logic [FFT_IDX_W-1:0] out_index[Engines];
  logic signed [FFT_W-1:0] out_re[Engines];
  logic signed [FFT_W-1:0] out_im[Engines];
  logic sat[Engines];
  logic sat_clear[Engines];

  Frame send_q[Engines][$];
  Frame expect_q[Engines][$];
  Frame current[Engines];
  int received[Engines];
  int outstanding[Engines];

  // Code replica and its quantized spectrum for the chained frames
  int code_replica[FFT_N];
  int code_spec_re[FFT_N];
  int code_spec_im[FFT_N];
  int code_level;

  // Engines
  kap_fft #(
      .INVERSE  (0),
      .HAS_SHORT(HAS_SHORT)
  ) u_forward (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .fft_in_valid (in_valid[Forward]),
      .fft_in_first (in_first[Forward]),
      .fft_in_short (in_short[Forward]),
      .fft_in_shift (in_shift[Forward]),
      .fft_in_exp   (in_exp[Forward]),
      .fft_in_re    (in_re[Forward]),
      .fft_in_im    (in_im[Forward]),
      .fft_out_valid(out_valid[Forward]),
      .fft_out_first(out_first[Forward]),
      .fft_out_short(out_short[Forward]),
      .fft_out_exp  (out_exp[Forward]),
      .fft_out_index(out_index[Forward]),
      .fft_out_re   (out_re[Forward]),
      .fft_out_im   (out_im[Forward]),
      .fft_sat      (sat[Forward]),
      .fft_sat_clear(sat_clear[Forward])
  );

  kap_fft #(
      .INVERSE  (1),
      .HAS_SHORT(HAS_SHORT)
  ) u_inverse (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .fft_in_valid (in_valid[Inverse]),
      .fft_in_first (in_first[Inverse]),
      .fft_in_short (in_short[Inverse]),
      .fft_in_shift (in_shift[Inverse]),
      .fft_in_exp   (in_exp[Inverse]),
      .fft_in_re    (in_re[Inverse]),
      .fft_in_im    (in_im[Inverse]),
      .fft_out_valid(out_valid[Inverse]),
      .fft_out_first(out_first[Inverse]),
      .fft_out_short(out_short[Inverse]),
      .fft_out_exp  (out_exp[Inverse]),
      .fft_out_index(out_index[Inverse]),
      .fft_out_re   (out_re[Inverse]),
      .fft_out_im   (out_im[Inverse]),
      .fft_sat      (sat[Inverse]),
      .fft_sat_clear(sat_clear[Inverse])
  );

  initial begin
    clk_core = 1'b0;
    forever #5 clk_core = ~clk_core;
  end

  always @(posedge clk_core) edge_count <= edge_count + 1;

  // Helpers
  function automatic void fail(string message);
    errors++;
    $display("ERROR at edge %0d: %s", edge_count, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic string padded(string text);
    string result = text;
    while (result.len() < 34) result = {result, " "};
    return result;
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int log2_points(int points);
    return (points == FFT_N) ? FFT_STAGES : FFT_STAGES_SHORT;
  endfunction

  function automatic int reverse_bits(int value, int width);
    int result = 0;
    for (int b = 0; b < width; b++) result |= ((value >> b) & 1) << (width - 1 - b);
    return result;
  endfunction

  function automatic int count_shifts(Frame f);
    int count = 0;
    for (int s = 0; s < log2_points(f.points); s++) count += f.shift[s];
    return count;
  endfunction

  function automatic longint clamp_word(longint value);
    if (value > WordMax) return WordMax;
    if (value < WordMin) return WordMin;
    return value;
  endfunction

  function automatic int clamp_sample(int value);
    if (value > SampleMax) return SampleMax;
    if (value < SampleMin) return SampleMin;
    return value;
  endfunction

  // Level of a frame, ceil(log2(mean(re^2 + im^2)))
  function automatic int measure_level(Frame f);
    real power = 0.0;
    for (int i = 0; i < f.points; i++) begin
      power += real'(f.stream_re[i]) * real'(f.stream_re[i]);
      power += real'(f.stream_im[i]) * real'(f.stream_im[i]);
    end
    power = power / f.points;
    if (power < 1.0) return 0;
    return int'($ceil($ln(power) / $ln(2.0) - 1e-9));
  endfunction

  // The sequencer's shift schedule: the level grows by one per stage and a
  // shift takes off two
  function automatic bit [FFT_STAGES-1:0] schedule(int level, int target, int stages);
    bit [FFT_STAGES-1:0] shift = '0;
    int excess = level - target;
    for (int s = 0; s < stages; s++) begin
      excess++;
      if (excess > 0) begin
        shift[s] = 1'b1;
        excess -= 2;
      end
    end
    return shift;
  endfunction

  // Shift bits above stage 7 mean nothing to a 256-point frame, so they get junk
  function automatic void apply_rule(Frame f, int target);
    f.level = measure_level(f);
    f.shift = schedule(f.level, target, log2_points(f.points));
    if (f.is_short) begin
      for (int s = FFT_STAGES_SHORT; s < FFT_STAGES; s++) f.shift[s] = fft_model_uniform(0, 1) != 0;
    end
  endfunction

  // Stimulus
  function automatic Frame acquisition_frame(string name, int engine, int size, bit full_range,
                                             int gap);
    Frame f = new(name, engine, size, gap);
    for (int i = 0; i < size; i++) begin
      if (full_range) begin
        f.stream_re[i] = fft_model_uniform(SampleMin, SampleMax) << FFT_ACQ_SAMPLE_LSB;
        f.stream_im[i] = fft_model_uniform(SampleMin, SampleMax) << FFT_ACQ_SAMPLE_LSB;
      end else begin
        f.stream_re[i] = clamp_sample(int'(fft_model_normal())) << FFT_ACQ_SAMPLE_LSB;
        f.stream_im[i] = clamp_sample(int'(fft_model_normal())) << FFT_ACQ_SAMPLE_LSB;
      end
    end
    f.exp_in = FFT_EXP_W'(fft_model_uniform(0, 200));
    apply_rule(f, (engine == Forward) ? FFT_LEVEL_FWD : FFT_LEVEL_INV);
    return f;
  endfunction

  // Full-scale complex words, inside the circle a rotation cannot push out
  function automatic Frame full_scale_frame(string name, int engine, int size, int gap);
    Frame f = new(name, engine, size, gap);
    for (int i = 0; i < size; i++) begin
      longint re;
      longint im;
      do begin
        re = longint'(fft_model_uniform(-FullScaleRadius, FullScaleRadius));
        im = longint'(fft_model_uniform(-FullScaleRadius, FullScaleRadius));
      end while (re * re + im * im > longint'(FullScaleRadius) * FullScaleRadius);
      f.stream_re[i] = int'(re);
      f.stream_im[i] = int'(im);
    end
    f.exp_in = FFT_EXP_W'(fft_model_uniform(0, 200));
    apply_rule(f, (engine == Forward) ? FFT_LEVEL_FWD : FFT_LEVEL_INV);
    return f;
  endfunction

  // Whole 20-bit square and no shifts: bound to saturate
  function automatic Frame overscaled_frame(string name, int engine, int gap);
    Frame f = new(name, engine, FFT_N, gap);
    for (int i = 0; i < FFT_N; i++) begin
      f.stream_re[i] = fft_model_uniform(int'(WordMin), int'(WordMax));
      f.stream_im[i] = fft_model_uniform(int'(WordMin), int'(WordMax));
    end
    f.exp_in  = 8'd0;
    f.shift   = '0;
    f.checked = 0;
    return f;
  endfunction

  // The same frame negated. Rounding half away from zero is odd-symmetric, so
  // the output must come out exactly negated too.
  function automatic Frame mirror_frame(Frame source, int gap);
    Frame f = new({source.label, " negated"}, source.engine, source.points, gap);
    for (int i = 0; i < source.points; i++) begin
      f.stream_re[i] = -source.stream_re[i];
      f.stream_im[i] = -source.stream_im[i];
    end
    f.level = source.level;
    f.shift = source.shift;
    f.exp_in = source.exp_in;
    f.mirror_of = source;
    return f;
  endfunction

  function automatic void check_mirror(Frame f);
    int mismatches = 0;
    for (int k = 0; k < f.points; k++) begin
      if (f.out_re[k] != -f.mirror_of.out_re[k] || f.out_im[k] != -f.mirror_of.out_im[k]) begin
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf(
          "%s: %0d outputs differ from the negated original", f.label, mismatches));
  endfunction

  // Snapshot holding the code at a random delay and phase, plus noise
  function automatic Frame chained_frame(string name, real sigma, real amplitude, int gap);
    Frame f = new(name, Forward, FFT_N, gap);
    real  phase = 6.283185307179586 * fft_model_uniform(0, 999) / 1000.0;
    f.code_delay = fft_model_uniform(0, FFT_N - 1);
    for (int i = 0; i < FFT_N; i++) begin
      int  chip = code_replica[(i-f.code_delay+FFT_N)%FFT_N];
      real re = amplitude * chip * $cos(phase) + sigma * fft_model_normal();
      real im = amplitude * chip * $sin(phase) + sigma * fft_model_normal();
      f.stream_re[i] = clamp_sample(int'(re)) << FFT_ACQ_SAMPLE_LSB;
      f.stream_im[i] = clamp_sample(int'(im)) << FFT_ACQ_SAMPLE_LSB;
    end
    f.exp_in  = FFT_EXP_W'(fft_model_uniform(0, 200));
    f.chained = 1;
    apply_rule(f, FFT_LEVEL_FWD);
    return f;
  endfunction

  // Random code, its 2,048-sample replica and the replica's spectrum in 16 bits
  task automatic make_code();
    int chips[CodeChips];
    real peak = 0.0;
    real power = 0.0;
    for (int c = 0; c < CodeChips; c++) chips[c] = (fft_model_uniform(0, 1) != 0) ? 1 : -1;
    fft_model_clear();
    for (int i = 0; i < FFT_N; i++) begin
      code_replica[i] = chips[(i*CodeChips)/FFT_N];
      fft_model_push(code_replica[i], 0);
    end
    fft_model_transform(0);
    for (int k = 0; k < FFT_N; k++) begin
      if (magnitude(fft_model_re(k)) > peak) peak = magnitude(fft_model_re(k));
      if (magnitude(fft_model_im(k)) > peak) peak = magnitude(fft_model_im(k));
    end
    for (int k = 0; k < FFT_N; k++) begin
      code_spec_re[k] = int'(fft_model_re(k) * CodeScale / peak);
      code_spec_im[k] = int'(fft_model_im(k) * CodeScale / peak);
      power += real'(code_spec_re[k]) * code_spec_re[k] + real'(code_spec_im[k]) * code_spec_im[k];
    end
    code_level = int'($ceil($ln(power / FFT_N) / $ln(2.0)));
  endtask

  // Forward output times the conjugate code spectrum, rescaled the way the
  // sequencer does it, in the forward engine's output order
  function automatic Frame product_frame(Frame source);
    Frame f = new({source.label, " product"}, Inverse, FFT_N, 0);
    int   level_out = source.level + FFT_STAGES - 2 * count_shifts(source);
    int   level_product = level_out + code_level;
    int   rescale = (level_product > FFT_LEVEL_INV) ? (level_product - FFT_LEVEL_INV + 1) / 2 : 0;
    int   product_sat = 0;
    for (int p = 0; p < FFT_N; p++) begin
      int k = reverse_bits(p, FFT_STAGES);
      longint x_re = longint'(source.out_re[k]);
      longint x_im = longint'(source.out_im[k]);
      longint prod_re = x_re * code_spec_re[k] + x_im * code_spec_im[k];
      longint prod_im = x_im * code_spec_re[k] - x_re * code_spec_im[k];
      if (rescale > 0) begin
        prod_re = (prod_re + (longint'(1) << (rescale - 1))) >>> rescale;
        prod_im = (prod_im + (longint'(1) << (rescale - 1))) >>> rescale;
      end
      if (clamp_word(prod_re) != prod_re || clamp_word(prod_im) != prod_im) product_sat++;
      f.stream_re[p] = int'(clamp_word(prod_re));
      f.stream_im[p] = int'(clamp_word(prod_im));
    end
    check(product_sat == 0, $sformatf("%s: %0d products saturated", f.label, product_sat));
    f.level = level_product - 2 * rescale;
    f.shift = schedule(f.level, FFT_LEVEL_INV, FFT_STAGES);
    f.exp_in = FFT_EXP_W'(int'(source.exp_in) + count_shifts(source) + rescale);
    f.code_delay = source.code_delay;
    return f;
  endfunction

  function automatic void queue_frame(Frame f);
    f.generation = reset_count;
    send_q[f.engine].push_back(f);
    outstanding[f.engine]++;
  endfunction

  // Driver. Shift, exponent and size are driven with junk away from the first
  // sample, since the engine samples them with fft_in_first only. A reset
  // drops the frame in progress and those queued before it.
  task automatic drive(int e);
    Frame f;
    forever begin
      wait (send_q[e].size() > 0 && rst_core_n);
      f = send_q[e].pop_front();
      repeat (f.gap) @(posedge clk_core);
      for (int i = 0; i < f.points; i++) begin
        if (f.generation != reset_count) break;
        in_valid[e] <= 1'b1;
        in_first[e] <= (i == 0);
        in_short[e] <= (i == 0) ? f.is_short : 1'($urandom);
        in_shift[e] <= (i == 0) ? f.shift : FFT_STAGES'($urandom);
        in_exp[e] <= (i == 0) ? f.exp_in : FFT_EXP_W'($urandom);
        in_re[e] <= FFT_W'(f.stream_re[i]);
        in_im[e] <= FFT_W'(f.stream_im[i]);
        @(posedge clk_core);
        if (i == 0 && f.generation == reset_count) begin
          f.start_edge = edge_count;
          expect_q[e].push_back(f);
        end
      end
      in_valid[e] <= 1'b0;
      in_first[e] <= 1'($urandom);
      in_re[e] <= FFT_W'($urandom);
      in_im[e] <= FFT_W'($urandom);
    end
  endtask

  // Reference and score
  function automatic void score(Frame f);
    real signal = 0.0;
    real noise = 0.0;
    real scale = 2.0 ** count_shifts(f);
    real sqnr;
    int  width = log2_points(f.points);
    fft_model_clear();
    for (int k = 0; k < f.points; k++) begin
      int source = (f.engine == Inverse) ? reverse_bits(k, width) : k;
      fft_model_push(f.stream_re[source], f.stream_im[source]);
    end
    fft_model_transform((f.engine == Inverse) ? 1 : 0);
    for (int k = 0; k < f.points; k++) begin
      real error_re = f.out_re[k] * scale - fft_model_re(k);
      real error_im = f.out_im[k] * scale - fft_model_im(k);
      signal += fft_model_re(k) * fft_model_re(k) + fft_model_im(k) * fft_model_im(k);
      noise += error_re * error_re + error_im * error_im;
    end
    sqnr = (noise > 0.0) ? 10.0 * $log10(signal / noise) : 999.0;
    $display("%s level %2d  shifts %3h  exponent %3d -> %3d  SQNR %6.1f dB%s", padded(f.label),
             f.level, f.shift, f.exp_in, int'(f.exp_in) + count_shifts(f), sqnr,
             f.checked ? "" : "  (over-scaled, not scored)");
    if (!f.checked) return;
    check(sqnr >= MinSqnr, $sformatf("%s: SQNR %.1f dB below %.1f dB", f.label, sqnr, MinSqnr));
    if (!case_min_sqnr.exists(f.label)) begin
      case_names.push_back(f.label);
      case_min_sqnr[f.label] = sqnr;
      case_frames[f.label]   = 0;
    end
    if (sqnr < case_min_sqnr[f.label]) case_min_sqnr[f.label] = sqnr;
    case_frames[f.label]++;
  endfunction

  // Correlation peak of a product frame at the code delay
  function automatic void check_peak(Frame f);
    longint best = -1;
    int best_index = -1;
    for (int n = 0; n < f.points; n++) begin
      longint power = longint'(f.out_re[n]) * f.out_re[n] + longint'(f.out_im[n]) * f.out_im[n];
      if (power > best) begin
        best = power;
        best_index = n;
      end
    end
    check(best_index == f.code_delay, $sformatf(
          "%s: correlation peak at %0d, code delay %0d", f.label, best_index, f.code_delay));
  endfunction

  // Monitor
  function automatic void observe(int e);
    Frame f;
    int   expected_index;
    if (!out_valid[e]) begin
      if (current[e] != null && received[e] > 0 && received[e] < current[e].points) begin
        fail($sformatf("engine %0d: gap inside an output frame", e));
        current[e] = null;
      end
      return;
    end
    if (out_first[e]) begin
      if (current[e] != null && received[e] < current[e].points) begin
        fail($sformatf("engine %0d: output frame cut short", e));
      end
      if (expect_q[e].size() == 0) begin
        fail($sformatf("engine %0d: output frame with none sent", e));
        current[e] = null;
        return;
      end
      current[e] = expect_q[e].pop_front();
      received[e] = 0;
      f = current[e];
      check(edge_count - f.start_edge == FFT_LATENCY, $sformatf(
            "%s: latency %0d, expected %0d", f.label, edge_count - f.start_edge, FFT_LATENCY));
      check(out_short[e] == f.is_short, $sformatf("%s: fft_out_short wrong", f.label));
      check(out_exp[e] == FFT_EXP_W'(f.exp_in + count_shifts(f)), $sformatf(
            "%s: exponent %0d, expected %0d", f.label, out_exp[e], int'(f.exp_in) + count_shifts(f)
            ));
    end else if (current[e] == null || received[e] >= current[e].points) begin
      fail($sformatf("engine %0d: fft_out_valid outside a frame", e));
      return;
    end
    f = current[e];
    expected_index = (e == Forward) ? reverse_bits(received[e], log2_points(f.points)) :
        received[e];
    check(int'(out_index[e]) == expected_index, $sformatf(
          "%s: output %0d has index %0d, expected %0d",
          f.label,
          received[e],
          out_index[e],
          expected_index
          ));
    check(!$isunknown({out_re[e], out_im[e]}), $sformatf("%s: unknown output data", f.label));
    f.out_re[expected_index] = int'(out_re[e]);
    f.out_im[expected_index] = int'(out_im[e]);
    received[e]++;
    if (received[e] == f.points) begin
      score(f);
      if (f.engine == Inverse && f.code_delay >= 0) check_peak(f);
      if (f.mirror_of != null) check_mirror(f);
      if (f.chained) queue_frame(product_frame(f));
      outstanding[e]--;
    end
  endfunction

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      observe(Forward);
      observe(Inverse);
    end
  end

  task automatic wait_idle();
    wait (outstanding[Forward] == 0 && outstanding[Inverse] == 0);
    repeat (4) @(posedge clk_core);
  endtask

  // Gap before a frame: back to back half of the time
  function automatic int random_gap();
    return (fft_model_uniform(0, 1) != 0) ? 0 : fft_model_uniform(1, 300);
  endfunction

  function automatic void queue_mirror_pair(Frame f);
    queue_frame(f);
    queue_frame(mirror_frame(f, 0));
  endfunction

  // Cases
  task automatic queue_normal_frames();
    string name;
    bit is_short;
    bit full_range;

    // Forward, 2,048 points
    for (int i = 0; i < 3; i++) begin
      queue_frame(acquisition_frame("fwd 2048 weak", Forward, FFT_N, 0, (i == 0) ? 3 : 0));
    end
    for (int i = 0; i < 3; i++) begin
      queue_frame(acquisition_frame("fwd 2048 strong", Forward, FFT_N, 1, random_gap()));
    end

    // Forward, 256 points and mixed sizes
    if (HAS_SHORT != 0) begin
      for (int i = 0; i < 3; i++) begin
        queue_frame(acquisition_frame("fwd 256 weak", Forward, FFT_N_SHORT, 0, 0));
      end
      for (int i = 0; i < 3; i++) begin
        queue_frame(acquisition_frame("fwd 256 strong", Forward, FFT_N_SHORT, 1, 0));
      end
      for (int i = 0; i < 10; i++) begin
        is_short = (i % 3 != 0);
        full_range = (fft_model_uniform(0, 1) != 0);
        name = $sformatf("fwd mixed %0d", is_short ? FFT_N_SHORT : FFT_N);
        if (full_range) name = {name, " strong"};
        else name = {name, " weak"};
        queue_frame(
            acquisition_frame(
            name, Forward, is_short ? FFT_N_SHORT : FFT_N, full_range, (i < 5) ? 0 : random_gap()));
      end
    end

    // Negated frames
    queue_mirror_pair(acquisition_frame("fwd 2048 sign", Forward, FFT_N, 1, 0));
    queue_mirror_pair(acquisition_frame("inv 2048 sign", Inverse, FFT_N, 1, 0));
    if (HAS_SHORT != 0) begin
      queue_mirror_pair(acquisition_frame("fwd 256 sign", Forward, FFT_N_SHORT, 1, 0));
      queue_mirror_pair(acquisition_frame("inv 256 sign", Inverse, FFT_N_SHORT, 1, 0));
    end

    // Forward into inverse through the code spectrum. The code ends up about
    // 18 dB above the noise after correlation, as from a strong satellite.
    queue_frame(chained_frame("chain weak", 1.0, 0.25, 0));
    queue_frame(chained_frame("chain weak", 1.0, 0.25, 0));
    queue_frame(chained_frame("chain strong", 40.0, 10.0, 0));
    queue_frame(chained_frame("chain strong", 40.0, 10.0, random_gap()));

    // Inverse on its own
    for (int i = 0; i < 3; i++) begin
      queue_frame(full_scale_frame(
                  "inv 2048 full scale", Inverse, FFT_N, (i == 0) ? 0 : random_gap()));
    end
    for (int i = 0; i < 2; i++) begin
      queue_frame(acquisition_frame("inv 2048 weak", Inverse, FFT_N, 0, 0));
    end
    if (HAS_SHORT != 0) begin
      for (int i = 0; i < 3; i++) begin
        queue_frame(full_scale_frame("inv 256 full scale", Inverse, FFT_N_SHORT, 0));
      end
      for (int i = 0; i < 2; i++) begin
        queue_frame(acquisition_frame("inv 256 weak", Inverse, FFT_N_SHORT, 0, 0));
      end
      for (int i = 0; i < 8; i++) begin
        is_short = (i % 3 != 1);
        name = $sformatf("inv mixed %0d full scale", is_short ? FFT_N_SHORT : FFT_N);
        queue_frame(full_scale_frame(
                    name, Inverse, is_short ? FFT_N_SHORT : FFT_N, (i < 4) ? 0 : random_gap()));
      end
    end
  endtask

  task automatic clear_saturation();
    @(posedge clk_core);
    sat_clear[Forward] <= 1'b1;
    sat_clear[Inverse] <= 1'b1;
    @(posedge clk_core);
    sat_clear[Forward] <= 1'b0;
    sat_clear[Inverse] <= 1'b0;
    repeat (2) @(posedge clk_core);
  endtask

  task automatic reset_in_traffic();
    @(negedge clk_core);
    rst_core_n = 1'b0;
    reset_count++;
    repeat (3) @(posedge clk_core);
    check(!out_valid[Forward] && !out_valid[Inverse] && !sat[Forward] && !sat[Inverse],
          "outputs active in reset");
    for (int e = 0; e < Engines; e++) begin
      send_q[e].delete();
      expect_q[e].delete();
      current[e] = null;
      received[e] = 0;
      outstanding[e] = 0;
    end
    queue_frame(acquisition_frame("fwd 2048 after reset", Forward, FFT_N, 1, 0));
    queue_frame(full_scale_frame("inv 2048 after reset", Inverse, FFT_N, 0));
    if (HAS_SHORT != 0) begin
      queue_frame(acquisition_frame("fwd 256 after reset", Forward, FFT_N_SHORT, 0, 0));
      queue_frame(full_scale_frame("inv 256 after reset", Inverse, FFT_N_SHORT, 0));
    end
    @(negedge clk_core);
    rst_core_n = 1'b1;
  endtask

  // Twiddle multiplier on its own: its two rows add up to the exact product
  localparam int MultiplierCases = 20000;
  logic [FFT_W-1:0] mul_x = '0;
  logic [FFT_TW_W-1:0] mul_w = '0;
  logic [FFT_PROD_W-1:0] mul_sum;
  logic [FFT_PROD_W-1:0] mul_carry;
  bit multiplier_done = 1'b0;

  kap_fft_mul u_mul (
      .clk_core (clk_core),
      .mul_x    (mul_x),
      .mul_w    (mul_w),
      .mul_sum  (mul_sum),
      .mul_carry(mul_carry)
  );

  task automatic test_multiplier();
    longint x;
    longint w;
    logic [FFT_PROD_W-1:0] product;
    for (int i = 0; i < MultiplierCases; i++) begin
      x = fft_model_uniform(int'(WordMin), int'(WordMax));
      w = fft_model_uniform(-(1 << (FFT_TW_W - 1)), (1 << (FFT_TW_W - 1)) - 1);
      if (i % 7 == 1) x = (fft_model_uniform(0, 1) != 0) ? WordMin : WordMax;
      if (i % 5 == 2) w = (fft_model_uniform(0, 1) != 0) ? -(1 << (FFT_TW_W - 1)) : (1 << 14);
      @(negedge clk_core);
      mul_x = FFT_W'(x);
      mul_w = FFT_TW_W'(w);
      @(negedge clk_core);
      product = FFT_PROD_W'(x * w);
      check(FFT_PROD_W'(mul_sum + mul_carry) == product, $sformatf(
            "multiplier: %0d x %0d gives %0d", x, w, $signed(FFT_PROD_W'(mul_sum + mul_carry))));
    end
    multiplier_done = 1'b1;
  endtask

  // Main sequence
  initial begin
    errors = 0;
    checks = 0;
    edge_count = 0;
    reset_count = 0;
    if (!$value$plusargs("fft_seed=%d", tb_seed)) tb_seed = int'($urandom);
    fft_model_seed(tb_seed);
    $display("tb_fft: seed %0d, HAS_SHORT %0d, latency %0d cycles", tb_seed, HAS_SHORT,
             FFT_LATENCY);
    for (int e = 0; e < Engines; e++) begin
      in_valid[e] = 1'b0;
      in_first[e] = 1'b0;
      in_short[e] = 1'b0;
      in_shift[e] = '0;
      in_exp[e] = '0;
      in_re[e] = '0;
      in_im[e] = '0;
      sat_clear[e] = 1'b0;
      current[e] = null;
      received[e] = 0;
      outstanding[e] = 0;
    end
    rst_core_n = 1'b0;
    make_code();
    repeat (5) @(posedge clk_core);
    check(!out_valid[Forward] && !out_valid[Inverse] && !sat[Forward] && !sat[Inverse],
          "outputs active in reset");
    rst_core_n = 1'b1;

    fork
      drive(Forward);
      drive(Inverse);
      test_multiplier();
    join_none

    // Ordinary frames leave the saturation flags clear
    queue_normal_frames();
    wait_idle();
    check(!sat[Forward], "forward saturation flag set by ordinary frames");
    check(!sat[Inverse], "inverse saturation flag set by ordinary frames");

    // Over-scaled frames set it, and a clear takes it down
    queue_frame(overscaled_frame("fwd 2048 over-scaled", Forward, 0));
    queue_frame(overscaled_frame("inv 2048 over-scaled", Inverse, 0));
    wait_idle();
    check(sat[Forward], "forward saturation flag clear after an over-scaled frame");
    check(sat[Inverse], "inverse saturation flag clear after an over-scaled frame");
    clear_saturation();
    check(!sat[Forward] && !sat[Inverse], "saturation flags survive a clear");

    // Frames after the clear stay clean
    queue_frame(acquisition_frame("fwd 2048 strong", Forward, FFT_N, 1, 0));
    queue_frame(full_scale_frame("inv 2048 full scale", Inverse, FFT_N, 0));
    if (HAS_SHORT != 0) begin
      queue_frame(acquisition_frame("fwd 256 strong", Forward, FFT_N_SHORT, 1, 0));
      queue_frame(full_scale_frame("inv 256 full scale", Inverse, FFT_N_SHORT, 0));
    end
    wait_idle();
    check(!sat[Forward] && !sat[Inverse], "saturation flag set after the clear");
    check(expect_q[Forward].size() == 0 && expect_q[Inverse].size() == 0,
          "frames sent but never received");

    // Reset with frames in flight, and a new frame in the first cycle after it
    queue_frame(acquisition_frame("reset victim", Forward, FFT_N, 1, 0));
    queue_frame(acquisition_frame("reset victim", Forward, FFT_N, 1, 0));
    queue_frame(full_scale_frame("reset victim", Inverse, FFT_N, 0));
    queue_frame(full_scale_frame("reset victim", Inverse, FFT_N, 0));
    repeat (2600) @(posedge clk_core);
    reset_in_traffic();
    wait_idle();
    check(!sat[Forward] && !sat[Inverse], "saturation flag set after the reset");

    wait (multiplier_done);
    $display("tb_fft: SQNR by case, limit %.0f dB", MinSqnr);
    foreach (case_names[i]) begin
      $display("  %s frames %2d  min SQNR %6.1f dB", padded(case_names[i]),
               case_frames[case_names[i]], case_min_sqnr[case_names[i]]);
    end
    $display("tb_fft: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "FAIL tb_fft: %0d errors", errors);
    $display("PASS tb_fft");
    $finish;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk_core);
    $fatal(1, "tb_fft: timed out after %0d cycles", TimeoutCycles);
  end

endmodule
