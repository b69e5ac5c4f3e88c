// Loop processor reference, written from the interface specification
package loop_ref_pkg;

  localparam int HistBins = 20;

  // Channel state, each field at its width in the specification
  typedef struct {
    bit valid;
    bit [7:0] run;
    bit [15:0] epoch;
    bit [31:0] f0;
    bit [31:0] inc0;
    bit [47:0] nu;
    bit signed [15:0] prev_i;
    bit signed [15:0] prev_q;
    bit prev_ok;
    bit [7:0] count;
    bit [38:0] p_acc;
    bit [38:0] n_acc;
    bit signed [30:0] gi;
    bit signed [30:0] gq;
    bit signed [39:0] d_acc;
    bit [38:0] c_acc;
    bit [15:0] cn0;
    bit carr_lock;
    bit code_lock;
    bit bit_sync;
    bit [3:0] hist[HistBins];
    bit [4:0] phase;
    bit [4:0] bit_start;
    bit signed [28:0] nav_acc;
  } state_t;

  // The fields of a dump that the loop processor reads
  typedef struct {
    bit first;
    bit partial;
    bit stop;
    bit [7:0] run;
    bit [15:0] epoch;
    bit [31:0] carr_word;
    bit [31:0] code_inc;
    bit [63:0] params;
    bit signed [23:0] pi;
    bit signed [23:0] pq;
    bit signed [23:0] ei;
    bit signed [23:0] eq;
    bit signed [23:0] li;
    bit signed [23:0] lq;
    bit signed [23:0] ni;
    bit signed [23:0] nq;
  } dump_t;

  // Record fields and the update of one dump
  typedef struct {
    bit carr_lock;
    bit code_lock;
    bit bit_sync;
    bit nav_valid;
    bit nav_bit;
    bit [15:0] cn0;
    bit update;
    bit [31:0] f_new;
    bit [31:0] inc_new;
    // Branches taken, for the coverage of the stimulus
    bit period_end;
    bit fll_step;
    bit sync_reached;
  } result_t;

  function automatic int unsigned field(input bit [63:0] params, input int lsb, input int width);
    return int'((params >> lsb) & ((64'd1 << width) - 1));
  endfunction

  // A[i] = round(2^16 atan(2^-i) / 2 pi)
  function automatic int atan_step(input int i);
    return $rtoi($atan(2.0 ** (-i)) * 65536.0 / (2.0 * 3.141592653589793) + 0.5);
  endfunction

  // ANGLE and MAG from one vectoring CORDIC
  function automatic void cordic(input longint x0, input longint y0, input bit wide,
                                 output bit [15:0] angle, output longint mag);
    longint x;
    longint y;
    longint x_next;
    bit [15:0] z;
    if (x0 == 0 && y0 == 0) begin
      angle = 16'd0;
      mag   = 0;
      return;
    end
    x = (x0 < 0) ? -x0 : x0;
    y = (x0 < 0) ? -y0 : y0;
    z = (wide && x0 < 0) ? 16'h8000 : 16'h0000;
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + 16'(atan_step(i));
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - 16'(atan_step(i));
      end
      x = x_next;
    end
    angle = z;
    mag   = x;
  endfunction

  // DIV(n, d), restoring, sixteen quotient bits
  function automatic bit [15:0] divide(input longint n, input longint d);
    longint r = n;
    bit [15:0] q = 16'd0;
    if (d == 0) return 16'd0;
    for (int i = 0; i < 16; i++) begin
      r = 2 * r;
      q = {q[14:0], 1'b0};
      if (r >= d) begin
        r = r - d;
        q[0] = 1'b1;
      end
    end
    return q;
  endfunction

  // LOG(x) = 1024 e + T[f] for x >= 1
  function automatic int log2_fixed(input longint x);
    int e = 0;
    int f;
    for (int b = 0; b < 63; b++) if ((x >> b) & 1) e = b;
    f = int'(((x << 6) >> e) - 64);
    return 1024 * e + $rtoi($ln(1.0 + f / 64.0) / $ln(2.0) * 1024.0 + 0.5);
  endfunction

  function automatic int limit(input longint value, input longint low, input longint high);
    if (value < low) return int'(low);
    if (value > high) return int'(high);
    return int'(value);
  endfunction

  function automatic void initialize(ref state_t s, input dump_t d);
    s.valid = 1'b1;
    s.run = d.run;
    s.epoch = d.epoch;
    s.f0 = d.carr_word;
    s.inc0 = d.code_inc;
    s.nu = {d.carr_word, 16'd0};
    s.prev_i = 16'(d.pi >>> 8);
    s.prev_q = 16'(d.pq >>> 8);
    s.prev_ok = 1'b0;
    s.count = '0;
    s.p_acc = '0;
    s.n_acc = '0;
    s.gi = '0;
    s.gq = '0;
    s.d_acc = '0;
    s.c_acc = '0;
    s.cn0 = '0;
    s.carr_lock = 1'b0;
    s.code_lock = 1'b0;
    s.bit_sync = 1'b0;
    foreach (s.hist[j]) s.hist[j] = '0;
    s.phase = '0;
    s.bit_start = '0;
    s.nav_acc = '0;
  endfunction

  // Estimators: C/N0, code lock and carrier lock
  function automatic void estimate(ref state_t s, input dump_t d, input longint ir,
                                   input longint qr, ref result_t r);
    int est_log = field(d.params, 19, 3);
    int pld_log = field(d.params, 30, 2);
    int code_on = field(d.params, 48, 6);
    int carr_on = field(d.params, 22, 4);
    int carr_off = field(d.params, 26, 4);
    longint inr = longint'(d.ni >>> 8);
    longint qnr = longint'(d.nq >>> 8);
    int g;
    longint ig;
    longint qg;
    longint signal;
    longint cn0;
    bit [15:0] q;
    if (est_log == 0) begin
      s.count = '0;
      s.p_acc = '0;
      s.n_acc = '0;
      s.gi = '0;
      s.gq = '0;
      s.d_acc = '0;
      s.c_acc = '0;
      s.cn0 = '0;
      s.carr_lock = 1'b0;
      s.code_lock = 1'b0;
      return;
    end
    g = (pld_log < est_log) ? pld_log : est_log;
    s.p_acc = 39'(longint'(s.p_acc) + ir * ir + qr * qr);
    s.n_acc = 39'(longint'(s.n_acc) + inr * inr + qnr * qnr);
    s.gi = 31'(longint'(s.gi) + longint'(d.pi));
    s.gq = 31'(longint'(s.gq) + longint'(d.pq));
    s.count = s.count + 8'd1;
    if ((int'(s.count) % (1 << g)) == 0) begin
      ig = limit(longint'(s.gi) >>> (8 + g), -32768, 32767);
      qg = limit(longint'(s.gq) >>> (8 + g), -32768, 32767);
      s.d_acc = 40'(longint'(s.d_acc) + ig * ig - qg * qg);
      s.c_acc = 39'(longint'(s.c_acc) + ig * ig + qg * qg);
      s.gi = '0;
      s.gq = '0;
    end
    if (int'(s.count) < (1 << est_log)) return;
    r.period_end = 1'b1;

    signal = longint'(s.p_acc) - longint'(s.n_acc);
    if (signal <= 0 || s.n_acc == 0) begin
      s.cn0 = '0;
    end else begin
      cn0   = (longint'(log2_fixed(signal) - log2_fixed(longint'(s.n_acc))) * 771 >>> 10) + 7680;
      s.cn0 = 16'(limit(cn0, 0, 65535));
    end

    if (code_on == 0) s.code_lock = 1'b0;
    else if (int'(s.cn0) >= code_on * 256) s.code_lock = 1'b1;
    else if (int'(s.cn0) < code_on * 256 - 512) s.code_lock = 1'b0;

    q = divide((s.d_acc < 0) ? -longint'(s.d_acc) : longint'(s.d_acc), longint'(s.c_acc));
    if (carr_on == 0) begin
      s.carr_lock = 1'b0;
    end else if (!s.carr_lock) begin
      if (s.d_acc >= 0 && int'(q) >= carr_on * 4096) s.carr_lock = 1'b1;
    end else if (s.d_acc < 0 || int'(q) < carr_off * 4096) begin
      s.carr_lock = 1'b0;
    end

    s.count = '0;
    s.p_acc = '0;
    s.n_acc = '0;
    s.gi = '0;
    s.gq = '0;
    s.d_acc = '0;
    s.c_acc = '0;
  endfunction

  // Bit synchronization and navigation bits
  function automatic void bit_step(ref state_t s, input dump_t d, input longint ir, ref result_t r);
    int bit_len = field(d.params, 54, 1) ? 10 : 20;
    int bs_k = field(d.params, 55, 4);
    int next;
    bit sign_change;
    bit peak;
    s.phase = (int'(s.phase) + 1 >= bit_len) ? 5'd0 : s.phase + 5'd1;
    sign_change = s.prev_ok && ((ir < 0) != (s.prev_i < 0));
    if (!s.bit_sync && s.carr_lock && bs_k != 0 && sign_change) begin
      if (s.hist[s.phase] != 4'd15) s.hist[s.phase] = s.hist[s.phase] + 4'd1;
      peak = (int'(s.hist[s.phase]) >= bs_k);
      for (int j = 0; j < HistBins; j++) begin
        if (j != int'(s.phase) && 2 * int'(s.hist[j]) >= int'(s.hist[s.phase])) peak = 1'b0;
      end
      if (peak) begin
        s.bit_sync = 1'b1;
        s.bit_start = s.phase;
        r.sync_reached = 1'b1;
      end
    end
    if (s.bit_sync) begin
      if (s.phase == s.bit_start) s.nav_acc = 29'(d.pi);
      else s.nav_acc = 29'(longint'(s.nav_acc) + longint'(d.pi));
      next = (int'(s.phase) + 1 >= bit_len) ? 0 : int'(s.phase) + 1;
      if (next == int'(s.bit_start)) begin
        r.nav_valid = 1'b1;
        r.nav_bit   = (s.nav_acc < 0);
      end
    end
  endfunction

  // One dump through the loop processor
  function automatic result_t take(ref state_t s, input dump_t d);
    result_t r;
    int pll_k1 = field(d.params, 0, 5);
    int pll_k2 = field(d.params, 5, 5);
    int fll_kf = field(d.params, 10, 5);
    int dll_kd = field(d.params, 15, 4);
    int aid_ratio = field(d.params, 32, 16);
    bit fll_wide = field(d.params, 59, 1) != 0;
    longint ir = longint'(d.pi >>> 8);
    longint qr = longint'(d.pq >>> 8);
    bit [15:0] phi;
    bit [15:0] omega;
    bit [15:0] unused_angle;
    longint unused_mag;
    longint mag_early;
    longint mag_late;
    longint dq;
    bit [15:0] q;
    bit [47:0] t;
    longint a;
    longint aid;
    longint dll;
    longint inc;
    r = '{default: 0};

    if (d.first || d.partial) begin
      initialize(s, d);
      if (d.stop) s.valid = 1'b0;
      return r;
    end
    if (!(s.valid && s.run == d.run && s.epoch + 16'd1 == d.epoch)) initialize(s, d);

    estimate(s, d, ir, qr, r);

    cordic(longint'(d.pi), longint'(d.pq), 1'b0, phi, unused_mag);

    omega = 16'd0;
    if (s.prev_ok) begin
      r.fll_step = 1'b1;
      cordic(longint'(s.prev_i) * ir + longint'(s.prev_q) * qr,
             longint'(s.prev_i) * qr - longint'(s.prev_q) * ir, fll_wide, omega, unused_mag);
    end

    cordic(longint'(d.ei), longint'(d.eq), 1'b0, unused_angle, mag_early);
    cordic(longint'(d.li), longint'(d.lq), 1'b0, unused_angle, mag_late);
    q = divide((mag_early >= mag_late) ? mag_early - mag_late : mag_late - mag_early,
               mag_early + mag_late);
    dq = (mag_early >= mag_late) ? longint'(q >> 1) : -longint'(q >> 1);

    bit_step(s, d, ir, r);

    if (pll_k1 != 0 && pll_k2 != 0) s.nu = s.nu + (48'(longint'($signed(phi))) << pll_k2);
    if (fll_kf != 0) s.nu = s.nu + (48'(longint'($signed(omega))) << fll_kf);
    t = (pll_k1 != 0) ? s.nu + (48'(longint'($signed(phi))) << pll_k1) : s.nu;
    r.f_new = t[47:16];

    a = limit((longint'($signed(r.f_new)) - longint'($signed(s.f0))) >>> 6, -131072, 131071);
    aid = (a * aid_ratio) >>> 20;
    dll = (dll_kd != 0) ? ((dq <<< dll_kd) >>> 9) : 0;
    inc = longint'(s.inc0) + aid + dll;
    r.inc_new = 32'(limit(inc, 64'h0100_0000, 64'h1FFF_FFFF));
    r.update = (pll_k1 != 0) || (fll_kf != 0) || (dll_kd != 0);

    s.prev_i = 16'(ir);
    s.prev_q = 16'(qr);
    s.prev_ok = 1'b1;
    s.epoch = d.epoch;
    if (d.stop) s.valid = 1'b0;

    r.carr_lock = s.carr_lock;
    r.code_lock = s.code_lock;
    r.bit_sync = s.bit_sync;
    r.cn0 = s.cn0;
    return r;
  endfunction

endpackage
