// Unit testbench of the code generators
module tb_cgen;

  `include "kap_cgen.vh"

  localparam int GoldLength = 1023;
  localparam int GlonassLength = 511;
  localparam int Samples = 2048;
  localparam int SeekBudget = 160;
  localparam int TransferTimeout = 400;
  localparam int GoldDivisors[6] = '{3, 11, 31, 33, 93, 341};
  localparam int Seeks = 2;
  localparam int Replicas = 4;

  typedef struct packed {
    logic mode;
    logic [KAP_CGEN_REG_W-1:0] g1_poly;
    logic [KAP_CGEN_REG_W-1:0] g2_poly;
    logic [KAP_CGEN_REG_W-1:0] g1_init;
    logic [KAP_CGEN_REG_W-1:0] g2_init;
    logic [KAP_CGEN_REG_W-1:0] g1_mask;
    logic [KAP_CGEN_REG_W-1:0] g2_mask;
    logic [KAP_CGEN_REG_W-1:0] nz_g1_mask;
    logic [KAP_CGEN_REG_W-1:0] nz_g2_mask;
  } code_cfg_t;

  typedef struct packed {
    logic [KAP_CGEN_REG_W-1:0]  g1_state;
    logic [KAP_CGEN_REG_W-1:0]  g2_state;
    logic [KAP_CGEN_WIN_W-1:0]  win;
    logic [KAP_CGEN_NWIN_W-1:0] nwin;
  } seek_result_t;

  // Software code generator, written apart from the RTL. Each register is an
  // array of stages 1 to 10, where stage 1 takes the feedback and stage k feeds k+1.
  class CodeModel;
    code_cfg_t cfg;
    int length;
    int span;
    bit chip[];
    bit nz_chip[];
    logic [KAP_CGEN_REG_W-1:0] g1[];
    logic [KAP_CGEN_REG_W-1:0] g2[];

    static function automatic logic [KAP_CGEN_REG_W-1:0] shift(
        logic [KAP_CGEN_REG_W-1:0] state, logic [KAP_CGEN_REG_W-1:0] poly, int stages);
      bit stage[1:10];
      bit feedback;
      logic [KAP_CGEN_REG_W-1:0] packed_state;
      for (int k = 1; k <= 10; k++) stage[k] = state[k-1];
      feedback = 0;
      for (int k = 1; k <= 10; k++) if (poly[k-1]) feedback ^= stage[k];
      for (int k = stages; k >= 2; k--) stage[k] = stage[k-1];
      stage[1] = feedback;
      if (stages == 9) stage[10] = 0;
      for (int k = 1; k <= 10; k++) packed_state[k-1] = stage[k];
      return packed_state;
    endfunction

    static function automatic bit tap(logic [KAP_CGEN_REG_W-1:0] state,
                                      logic [KAP_CGEN_REG_W-1:0] mask);
      bit value = 0;
      for (int k = 1; k <= 10; k++) if (mask[k-1] && state[k-1]) value = !value;
      return value;
    endfunction

    // Chips 0 to span-1 and the states they come from
    function new(code_cfg_t code, bit glonass_built = 1);
      bit glonass;
      cfg = code;
      glonass = glonass_built && code.mode;
      length = glonass ? GlonassLength : GoldLength;
      span = 2 * length + 8;
      chip = new[span];
      nz_chip = new[span];
      g1 = new[span];
      g2 = new[span];
      g1[0] = code.g1_init;
      g2[0] = code.g2_init;
      for (int n = 0; n < span; n++) begin
        if (glonass) begin
          chip[n] = tap(g1[n], code.g1_mask);
          nz_chip[n] = tap(g1[n], code.nz_g1_mask);
        end else begin
          chip[n] = tap(g1[n], code.g1_mask) ^ tap(g2[n], code.g2_mask);
          nz_chip[n] = tap(g1[n], code.nz_g1_mask) ^ tap(g2[n], code.nz_g2_mask);
        end
        if (n + 1 < span) begin
          g1[n+1] = shift(g1[n], code.g1_poly, glonass ? 9 : 10);
          g2[n+1] = glonass ? g2[n] : shift(g2[n], code.g2_poly, 10);
        end
      end
    endfunction

    // Window, noise window and states for prompt chip j
    function automatic seek_result_t seek(int j);
      int k;
      seek_result_t result;
      k = (j == 0) ? length - 1 : j - 1;
      for (int i = 0; i < KAP_CGEN_WIN_W; i++) result.win[i] = chip[k+i];
      for (int i = 0; i < KAP_CGEN_NWIN_W; i++) result.nwin[i] = nz_chip[k+1+i];
      result.g1_state = g1[k+4];
      result.g2_state = g2[k+4];
      return result;
    endfunction

    // Replica chip of sample n of a code period
    function automatic bit sample_chip(int n);
      return chip[(n*length)/Samples];
    endfunction
  endclass

  // G2 taps and first ten chips (octal, first chip leftmost) of PRN 1 to 32, typed in
  // from IS-GPS-200, Navstar GPS Space Segment/Navigation User Segment Interfaces,
  // Table 3-Ia
  // verilog_format: off
  int icd_tap_a[32] = '{2, 3, 4, 5, 1, 2, 1, 2, 3, 2, 3, 5, 6, 7, 8, 9,
                        1, 2, 3, 4, 5, 6, 1, 4, 5, 6, 7, 8, 1, 2, 3, 4};
  int icd_tap_b[32] = '{6, 7, 8, 9, 9, 10, 8, 9, 10, 3, 4, 6, 7, 8, 9, 10,
                        4, 5, 6, 7, 8, 9, 3, 6, 7, 8, 9, 10, 6, 7, 8, 9};
  int icd_first_chips[32] = '{
      'o1440, 'o1620, 'o1710, 'o1744, 'o1133, 'o1455, 'o1131, 'o1454,
      'o1626, 'o1504, 'o1642, 'o1750, 'o1764, 'o1772, 'o1775, 'o1776,
      'o1156, 'o1467, 'o1633, 'o1715, 'o1746, 'o1763, 'o1063, 'o1706,
      'o1743, 'o1761, 'o1770, 'o1774, 'o1127, 'o1453, 'o1625, 'o1712};
  // verilog_format: on

  logic clk_core;
  logic rst_core_n;
  int checks;
  int errors;
  int seek_latency_max;
  int replica_wait_max;

  // Stepping instance
  code_cfg_t adv_cfg;
  logic [KAP_CGEN_REG_W-1:0] adv_g1;
  logic [KAP_CGEN_REG_W-1:0] adv_g2;
  logic [KAP_CGEN_WIN_W-1:0] adv_win;
  logic [KAP_CGEN_NWIN_W-1:0] adv_nwin;
  logic adv_advance;
  logic [KAP_CGEN_REG_W-1:0] adv_g1_next;
  logic [KAP_CGEN_REG_W-1:0] adv_g2_next;
  logic [KAP_CGEN_WIN_W-1:0] adv_win_next;
  logic [KAP_CGEN_NWIN_W-1:0] adv_nwin_next;

  // Seek ports: 0 full build, 1 build without GLONASS or fine stage
  code_cfg_t seek_cfg[Seeks];
  logic [KAP_CGEN_CHIP_W-1:0] seek_chip[Seeks];
  logic [Seeks-1:0] seek_start;
  logic [Seeks-1:0] seek_busy;
  logic [Seeks-1:0] seek_done;
  seek_result_t seek_out[Seeks];

  // Replica ports: 0 and 1 coarse and fine of the full build, 2 and 3 of the other
  code_cfg_t rep_cfg[Replicas];
  logic [KAP_CGEN_SAMPLE_W-1:0] rep_sample[Replicas];
  logic [Replicas-1:0] rep_start;
  logic [Replicas-1:0] rep_stop;
  logic [Replicas-1:0] rep_ready;
  logic [Replicas-1:0] rep_valid;
  logic [Replicas-1:0] rep_chip;

  kap_cgen_advance u_advance (
      .cgen_mode(adv_cfg.mode),
      .cgen_g1_poly(adv_cfg.g1_poly),
      .cgen_g2_poly(adv_cfg.g2_poly),
      .cgen_g1_mask(adv_cfg.g1_mask),
      .cgen_g2_mask(adv_cfg.g2_mask),
      .cgen_nz_g1_mask(adv_cfg.nz_g1_mask),
      .cgen_nz_g2_mask(adv_cfg.nz_g2_mask),
      .cgen_g1_state(adv_g1),
      .cgen_g2_state(adv_g2),
      .cgen_win(adv_win),
      .cgen_nwin(adv_nwin),
      .cgen_advance(adv_advance),
      .cgen_g1_next(adv_g1_next),
      .cgen_g2_next(adv_g2_next),
      .cgen_win_next(adv_win_next),
      .cgen_nwin_next(adv_nwin_next)
  );

  kap_cgen u_cgen (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cgen_seek_start(seek_start[0]),
      .cgen_seek_mode(seek_cfg[0].mode),
      .cgen_seek_g1_poly(seek_cfg[0].g1_poly),
      .cgen_seek_g2_poly(seek_cfg[0].g2_poly),
      .cgen_seek_g1_init(seek_cfg[0].g1_init),
      .cgen_seek_g2_init(seek_cfg[0].g2_init),
      .cgen_seek_g1_mask(seek_cfg[0].g1_mask),
      .cgen_seek_g2_mask(seek_cfg[0].g2_mask),
      .cgen_seek_nz_g1_mask(seek_cfg[0].nz_g1_mask),
      .cgen_seek_nz_g2_mask(seek_cfg[0].nz_g2_mask),
      .cgen_seek_chip(seek_chip[0]),
      .cgen_seek_busy(seek_busy[0]),
      .cgen_seek_done(seek_done[0]),
      .cgen_seek_g1_state(seek_out[0].g1_state),
      .cgen_seek_g2_state(seek_out[0].g2_state),
      .cgen_seek_win(seek_out[0].win),
      .cgen_seek_nwin(seek_out[0].nwin),
      .cgen_rep_start(rep_start[0]),
      .cgen_rep_stop(rep_stop[0]),
      .cgen_rep_mode(rep_cfg[0].mode),
      .cgen_rep_g1_poly(rep_cfg[0].g1_poly),
      .cgen_rep_g2_poly(rep_cfg[0].g2_poly),
      .cgen_rep_g1_init(rep_cfg[0].g1_init),
      .cgen_rep_g2_init(rep_cfg[0].g2_init),
      .cgen_rep_g1_mask(rep_cfg[0].g1_mask),
      .cgen_rep_g2_mask(rep_cfg[0].g2_mask),
      .cgen_rep_nz_g1_mask(rep_cfg[0].nz_g1_mask),
      .cgen_rep_nz_g2_mask(rep_cfg[0].nz_g2_mask),
      .cgen_rep_sample(rep_sample[0]),
      .cgen_rep_valid(rep_valid[0]),
      .cgen_rep_ready(rep_ready[0]),
      .cgen_rep_chip(rep_chip[0]),
      .cgen_frep_start(rep_start[1]),
      .cgen_frep_stop(rep_stop[1]),
      .cgen_frep_mode(rep_cfg[1].mode),
      .cgen_frep_g1_poly(rep_cfg[1].g1_poly),
      .cgen_frep_g2_poly(rep_cfg[1].g2_poly),
      .cgen_frep_g1_init(rep_cfg[1].g1_init),
      .cgen_frep_g2_init(rep_cfg[1].g2_init),
      .cgen_frep_g1_mask(rep_cfg[1].g1_mask),
      .cgen_frep_g2_mask(rep_cfg[1].g2_mask),
      .cgen_frep_nz_g1_mask(rep_cfg[1].nz_g1_mask),
      .cgen_frep_nz_g2_mask(rep_cfg[1].nz_g2_mask),
      .cgen_frep_sample(rep_sample[1]),
      .cgen_frep_valid(rep_valid[1]),
      .cgen_frep_ready(rep_ready[1]),
      .cgen_frep_chip(rep_chip[1])
  );

  kap_cgen #(
      .HAS_GLONASS  (0),
      .HAS_FINE_FREQ(0)
  ) u_cgen_small (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cgen_seek_start(seek_start[1]),
      .cgen_seek_mode(seek_cfg[1].mode),
      .cgen_seek_g1_poly(seek_cfg[1].g1_poly),
      .cgen_seek_g2_poly(seek_cfg[1].g2_poly),
      .cgen_seek_g1_init(seek_cfg[1].g1_init),
      .cgen_seek_g2_init(seek_cfg[1].g2_init),
      .cgen_seek_g1_mask(seek_cfg[1].g1_mask),
      .cgen_seek_g2_mask(seek_cfg[1].g2_mask),
      .cgen_seek_nz_g1_mask(seek_cfg[1].nz_g1_mask),
      .cgen_seek_nz_g2_mask(seek_cfg[1].nz_g2_mask),
      .cgen_seek_chip(seek_chip[1]),
      .cgen_seek_busy(seek_busy[1]),
      .cgen_seek_done(seek_done[1]),
      .cgen_seek_g1_state(seek_out[1].g1_state),
      .cgen_seek_g2_state(seek_out[1].g2_state),
      .cgen_seek_win(seek_out[1].win),
      .cgen_seek_nwin(seek_out[1].nwin),
      .cgen_rep_start(rep_start[2]),
      .cgen_rep_stop(rep_stop[2]),
      .cgen_rep_mode(rep_cfg[2].mode),
      .cgen_rep_g1_poly(rep_cfg[2].g1_poly),
      .cgen_rep_g2_poly(rep_cfg[2].g2_poly),
      .cgen_rep_g1_init(rep_cfg[2].g1_init),
      .cgen_rep_g2_init(rep_cfg[2].g2_init),
      .cgen_rep_g1_mask(rep_cfg[2].g1_mask),
      .cgen_rep_g2_mask(rep_cfg[2].g2_mask),
      .cgen_rep_nz_g1_mask(rep_cfg[2].nz_g1_mask),
      .cgen_rep_nz_g2_mask(rep_cfg[2].nz_g2_mask),
      .cgen_rep_sample(rep_sample[2]),
      .cgen_rep_valid(rep_valid[2]),
      .cgen_rep_ready(rep_ready[2]),
      .cgen_rep_chip(rep_chip[2]),
      .cgen_frep_start(rep_start[3]),
      .cgen_frep_stop(rep_stop[3]),
      .cgen_frep_mode(rep_cfg[3].mode),
      .cgen_frep_g1_poly(rep_cfg[3].g1_poly),
      .cgen_frep_g2_poly(rep_cfg[3].g2_poly),
      .cgen_frep_g1_init(rep_cfg[3].g1_init),
      .cgen_frep_g2_init(rep_cfg[3].g2_init),
      .cgen_frep_g1_mask(rep_cfg[3].g1_mask),
      .cgen_frep_g2_mask(rep_cfg[3].g2_mask),
      .cgen_frep_nz_g1_mask(rep_cfg[3].nz_g1_mask),
      .cgen_frep_nz_g2_mask(rep_cfg[3].nz_g2_mask),
      .cgen_frep_sample(rep_sample[3]),
      .cgen_frep_valid(rep_valid[3]),
      .cgen_frep_ready(rep_ready[3]),
      .cgen_frep_chip(rep_chip[3])
  );

  initial begin
    clk_core = 1'b0;
    forever #5 clk_core = ~clk_core;
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // Configurations

  function automatic logic [KAP_CGEN_REG_W-1:0] tap_pair(int a, int b);
    logic [KAP_CGEN_REG_W-1:0] mask = '0;
    mask[a-1] = 1'b1;
    mask[b-1] = 1'b1;
    return mask;
  endfunction

  function automatic logic [KAP_CGEN_REG_W-1:0] random_field();
    return KAP_CGEN_REG_W'($urandom());
  endfunction

  function automatic logic [KAP_CGEN_REG_W-1:0] random_nonzero(int stages);
    return KAP_CGEN_REG_W'($urandom_range((1 << stages) - 1, 1));
  endfunction

  // Order of the register from state 1, or 0 past the limit
  function automatic int register_period(logic [KAP_CGEN_REG_W-1:0] poly, int stages, int limit);
    logic [KAP_CGEN_REG_W-1:0] state = 1;
    for (int n = 1; n <= limit; n++) begin
      state = CodeModel::shift(state, poly, stages);
      if (state == 1) return n;
    end
    return 0;
  endfunction

  function automatic logic [KAP_CGEN_REG_W-1:0] random_primitive(int stages);
    logic [KAP_CGEN_REG_W-1:0] poly;
    int length = (1 << stages) - 1;
    int period;
    do begin
      poly = KAP_CGEN_REG_W'($urandom_range(length, 0));
      poly[stages-1] = 1'b1;
      period = register_period(poly, stages, length);
    end while (period != length);
    return poly;
  endfunction

  function automatic void random_taps(output int a, output int b);
    a = $urandom_range(10, 1);
    do b = $urandom_range(10, 1); while (b == a);
  endfunction

  function automatic code_cfg_t gold_cfg(int a, int b);
    code_cfg_t code;
    int c;
    int d;
    code.mode = KAP_CGEN_MODE_GOLD;
    code.g1_poly = 10'h204;
    code.g2_poly = 10'h3A6;
    code.g1_init = 10'h3FF;
    code.g2_init = 10'h3FF;
    code.g1_mask = 10'h200;
    code.g2_mask = tap_pair(a, b);
    random_taps(c, d);
    code.nz_g1_mask = 10'h200;
    code.nz_g2_mask = tap_pair(c, d);
    return code;
  endfunction

  // Any primitive pair, nonzero initial states and masks
  function automatic code_cfg_t random_gold_cfg();
    code_cfg_t code;
    code.mode = KAP_CGEN_MODE_GOLD;
    if ($urandom_range(1, 0) != 0) begin
      code.g1_poly = 10'h204;
      code.g2_poly = 10'h3A6;
    end else begin
      code.g1_poly = random_primitive(10);
      code.g2_poly = random_primitive(10);
    end
    code.g1_init = random_nonzero(10);
    code.g2_init = random_nonzero(10);
    code.g1_mask = random_nonzero(10);
    code.g2_mask = random_nonzero(10);
    code.nz_g1_mask = random_nonzero(10);
    code.nz_g2_mask = random_nonzero(10);
    return code;
  endfunction

  // G2 fields are filled with noise, which mode 1 must ignore
  function automatic code_cfg_t random_glonass_cfg();
    code_cfg_t code;
    code.mode = KAP_CGEN_MODE_GLONASS;
    code.g1_poly = random_primitive(9);
    code.g1_init = random_nonzero(9);
    code.g1_mask = random_nonzero(9);
    code.nz_g1_mask = random_nonzero(9);
    code.g2_poly = random_field();
    code.g2_init = random_field();
    code.g2_mask = random_field();
    code.nz_g2_mask = random_field();
    return code;
  endfunction

  // Every field random, polynomials need not be primitive
  function automatic code_cfg_t wild_cfg();
    code_cfg_t code;
    code.mode = $urandom_range(1, 0) != 0;
    code.g1_poly = random_field();
    code.g2_poly = random_field();
    code.g1_init = random_field();
    code.g2_init = random_field();
    code.g1_mask = random_field();
    code.g2_mask = random_field();
    code.nz_g1_mask = random_field();
    code.nz_g2_mask = random_field();
    return code;
  endfunction

  function automatic code_cfg_t random_periodic_cfg();
    if ($urandom_range(1, 0) != 0) return random_glonass_cfg();
    return random_gold_cfg();
  endfunction

  // Stepping with kap_cgen_advance

  task automatic advance_load(code_cfg_t code);
    adv_cfg = code;
    adv_g1 = code.g1_init;
    adv_g2 = code.g2_init;
    adv_win = '0;
    adv_nwin = '0;
    adv_advance = 1'b1;
    #1;
  endtask

  task automatic advance_step();
    adv_g1   = adv_g1_next;
    adv_g2   = adv_g2_next;
    adv_win  = adv_win_next;
    adv_nwin = adv_nwin_next;
    #1;
  endtask

  // Chips of the RTL, each checked against the model on the way
  task automatic advance_code(CodeModel model, int count, output bit code[]);
    code = new[count];
    advance_load(model.cfg);
    for (int n = 0; n < count; n++) begin
      check(adv_g1 == model.g1[n] && adv_g2 == model.g2[n], $sformatf(
            "advance: states at step %0d are %h %h, model %h %h",
            n,
            adv_g1,
            adv_g2,
            model.g1[n],
            model.g2[n]
            ));
      code[n] = adv_win_next[KAP_CGEN_WIN_W-1];
      check(code[n] == model.chip[n] && adv_nwin_next[KAP_CGEN_NWIN_W-1] == model.nz_chip[n],
            $sformatf(
            "advance: chip %0d is %0d/%0d, model %0d/%0d",
            n,
            code[n],
            adv_nwin_next[KAP_CGEN_NWIN_W-1],
            model.chip[n],
            model.nz_chip[n]
            ));
      advance_step();
    end
  endtask

  task automatic advance_reference(code_cfg_t code, int steps, output seek_result_t result);
    advance_load(code);
    for (int n = 0; n < steps; n++) advance_step();
    result.g1_state = adv_g1;
    result.g2_state = adv_g2;
    result.win = adv_win;
    result.nwin = adv_nwin;
  endtask

  // Correlation of two codes of one length, shifted by the given chips
  function automatic int correlate(bit a[], bit b[], int length, int shift);
    int sum = 0;
    for (int n = 0; n < length; n++) sum += (a[n] == b[(n+shift)%length]) ? 1 : -1;
    return sum;
  endfunction

  function automatic bit repeats_every(bit code[], int period, int length);
    for (int n = 0; n + period < length; n++) if (code[n] != code[n+period]) return 0;
    return 1;
  endfunction

  // Seek requests

  task automatic seek_issue(int port, code_cfg_t code, int chip);
    seek_cfg[port]   = code;
    seek_chip[port]  = KAP_CGEN_CHIP_W'(chip);
    seek_start[port] = 1'b1;
    @(negedge clk_core);
    seek_start[port] = 1'b0;
    seek_cfg[port]   = wild_cfg();
    seek_chip[port]  = KAP_CGEN_CHIP_W'($urandom());
  endtask

  // Issued at a falling edge; returns at the falling edge of the done cycle
  task automatic seek_run(int port, code_cfg_t code, int chip, bit disturb,
                          output seek_result_t result, output int latency);
    int disturb_at = $urandom_range(120, 1);
    seek_issue(port, code, chip);
    latency = 1;
    while (!seek_done[port] && latency <= 2 * SeekBudget) begin
      if (disturb && latency == disturb_at) begin
        seek_start[port] = 1'b1;
        @(negedge clk_core);
        seek_start[port] = 1'b0;
      end else begin
        @(negedge clk_core);
      end
      latency++;
    end
    check(seek_done[port], $sformatf("seek %0d to chip %0d never finished", port, chip));
    result = seek_out[port];
  endtask

  // Expected result from the model and from stepping kap_cgen_advance, which
  // takes simulation time, so it ends on a falling edge
  task automatic seek_prepare(int port, code_cfg_t code, int chip, output seek_result_t expected,
                              output seek_result_t stepped);
    CodeModel model;
    code_cfg_t built;
    int k;
    built = code;
    if (port != 0) built.mode = KAP_CGEN_MODE_GOLD;
    model = new(built);
    expected = model.seek(chip);
    k = (chip == 0) ? model.length - 1 : chip - 1;
    advance_reference(built, k + 4, stepped);
    @(negedge clk_core);
  endtask

  function automatic void seek_compare(int port, code_cfg_t code, int chip, seek_result_t result,
                                       seek_result_t expected, seek_result_t stepped, int latency);
    check(result == expected, $sformatf(
          "seek %0d, mode %0d, chip %0d: win %b nwin %b states %h %h, model %b %b %h %h",
          port,
          code.mode,
          chip,
          result.win,
          result.nwin,
          result.g1_state,
          result.g2_state,
          expected.win,
          expected.nwin,
          expected.g1_state,
          expected.g2_state
          ));
    check(result == stepped, $sformatf("seek %0d, chip %0d: differs from stepping", port, chip));
    check(latency <= KAP_CGEN_SEEK_LATENCY_MAX && latency < SeekBudget, $sformatf(
          "seek %0d, chip %0d: %0d cycles", port, chip, latency));
    if (latency > seek_latency_max) seek_latency_max = latency;
  endfunction

  task automatic seek_check(int port, code_cfg_t code, int chip, bit disturb);
    seek_result_t result;
    seek_result_t expected;
    seek_result_t stepped;
    int latency;
    seek_prepare(port, code, chip, expected, stepped);
    seek_run(port, code, chip, disturb, result, latency);
    seek_compare(port, code, chip, result, expected, stepped, latency);
  endtask

  // A request issued in the done cycle of the one before
  task automatic seek_back_to_back(int pairs);
    code_cfg_t code[2];
    int chip[2];
    seek_result_t result[2];
    seek_result_t expected[2];
    seek_result_t stepped[2];
    int latency[2];
    for (int i = 0; i < pairs; i++) begin
      for (int r = 0; r < 2; r++) begin
        code[r] = random_periodic_cfg();
        chip[r] = random_chip(code[r].mode ? GlonassLength : GoldLength);
        seek_prepare(0, code[r], chip[r], expected[r], stepped[r]);
      end
      for (int r = 0; r < 2; r++) seek_run(0, code[r], chip[r], 0, result[r], latency[r]);
      for (int r = 0; r < 2; r++) begin
        seek_compare(0, code[r], chip[r], result[r], expected[r], stepped[r], latency[r]);
      end
    end
  endtask

  // Replica streams

  task automatic replica_start(int port, code_cfg_t code, int sample);
    rep_cfg[port] = code;
    rep_sample[port] = KAP_CGEN_SAMPLE_W'(sample);
    rep_start[port] = 1'b1;
    @(negedge clk_core);
    rep_start[port] = 1'b0;
    rep_cfg[port] = wild_cfg();
    rep_sample[port] = KAP_CGEN_SAMPLE_W'($urandom());
  endtask

  // Takes count samples from the stream with ready high for ready_percent of
  // the cycles, from a falling edge to a falling edge
  task automatic replica_expect(int port, CodeModel model, int sample, int count,
                                int ready_percent);
    int taken = 0;
    int idle = 0;
    int waited = 0;
    bit first = 1;
    while (taken < count && idle < 2 * TransferTimeout) begin
      rep_ready[port] = ($urandom_range(99, 0) < ready_percent);
      @(posedge clk_core);
      if (rep_valid[port] && rep_ready[port]) begin
        int n = (sample + taken) % Samples;
        check(rep_chip[port] == model.sample_chip(n), $sformatf(
              "replica %0d, start %0d: sample %0d is %0d, model %0d",
              port,
              sample,
              n,
              rep_chip[port],
              model.sample_chip(
                  n
              )
              ));
        taken++;
        idle = 0;
      end else begin
        idle++;
      end
      if (first && rep_valid[port]) first = 0;
      if (first) waited++;
      @(negedge clk_core);
    end
    rep_ready[port] = 1'b0;
    check(taken == count, $sformatf("replica %0d stalled after %0d samples", port, taken));
    if (waited > replica_wait_max) replica_wait_max = waited;
  endtask

  function automatic int random_sample();
    int pick = $urandom_range(5, 0);
    case (pick)
      0: return 0;
      1: return Samples - 1;
      2: return $urandom_range(Samples - 1, Samples - 16);
      default: return $urandom_range(Samples - 1, 0);
    endcase
  endfunction

  function automatic int random_ready();
    int pick = $urandom_range(2, 0);
    case (pick)
      0: return 100;
      1: return 70;
      default: return 25;
    endcase
  endfunction

  task automatic idle_inputs();
    seek_start = '0;
    rep_start  = '0;
    rep_stop   = '0;
    rep_ready  = '0;
    for (int i = 0; i < Seeks; i++) begin
      seek_cfg[i]  = wild_cfg();
      seek_chip[i] = KAP_CGEN_CHIP_W'($urandom());
    end
    for (int i = 0; i < Replicas; i++) begin
      rep_cfg[i] = wild_cfg();
      rep_sample[i] = KAP_CGEN_SAMPLE_W'($urandom());
    end
  endtask

  // The fine replica of the small build is absent
  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b0) begin
      if (rep_valid[3] !== 1'b0 || rep_chip[3] !== 1'b0) begin
        errors++;
        $error("absent fine replica drives its outputs");
      end
    end
  end

  // Tests

  task automatic test_icd();
    CodeModel model;
    bit code[];
    int first;
    for (int prn = 1; prn <= 32; prn++) begin
      model = new(gold_cfg(icd_tap_a[prn-1], icd_tap_b[prn-1]));
      advance_code(model, 10, code);
      first = 0;
      for (int n = 0; n < 10; n++) first = (first << 1) | int'(code[n]);
      check(first == icd_first_chips[prn-1], $sformatf(
            "PRN %0d: first chips %o, ICD %o", prn, first, icd_first_chips[prn-1]));
    end
  endtask

  task automatic test_gold(int codes);
    CodeModel model;
    bit code[][];
    logic [KAP_CGEN_REG_W-1:0] masks[];
    bit fresh;
    int a;
    int b;
    int value;
    code  = new[codes];
    masks = new[codes];
    for (int i = 0; i < codes; i++) begin
      do begin
        random_taps(a, b);
        masks[i] = tap_pair(a, b);
        fresh = 1;
        for (int j = 0; j < i; j++) if (masks[j] == masks[i]) fresh = 0;
      end while (!fresh);
      model = new(gold_cfg(a, b));
      advance_code(model, 2 * GoldLength, code[i]);
      check(repeats_every(code[i], GoldLength, 2 * GoldLength), $sformatf(
            "taps %0d,%0d: no period 1023", a, b));
      for (int d = 0; d < 6; d++) begin
        check(!repeats_every(code[i], GoldDivisors[d], 2 * GoldLength), $sformatf(
              "taps %0d,%0d: period %0d", a, b, GoldDivisors[d]));
      end
    end
    for (int i = 0; i < codes; i++) begin
      for (int j = i + 1; j < codes; j++) begin
        for (int shift = 0; shift < GoldLength; shift++) begin
          value = correlate(code[i], code[j], GoldLength, shift);
          check(value inside {-1, -65, 63}, $sformatf(
                "codes %0d and %0d: cross-correlation %0d at shift %0d", i, j, value, shift));
        end
      end
    end
  endtask

  task automatic test_glonass(int codes);
    CodeModel model;
    code_cfg_t code;
    bit chips[];
    int value;
    for (int i = 0; i < codes; i++) begin
      code = random_glonass_cfg();
      if (i == 0) begin
        code.g1_poly = 10'h110;
        code.g1_init = 10'h1FF;
        code.g1_mask = 10'h040;
      end
      model = new(code);
      advance_code(model, 2 * GlonassLength, chips);
      check(repeats_every(chips, GlonassLength, 2 * GlonassLength), $sformatf(
            "poly %h: no period 511", code.g1_poly));
      check(!repeats_every(chips, 7, 2 * GlonassLength) && !repeats_every(
            chips, 73, 2 * GlonassLength), $sformatf("poly %h: period below 511", code.g1_poly));
      for (int shift = 0; shift < GlonassLength; shift++) begin
        value = correlate(chips, chips, GlonassLength, shift);
        check(value == (shift == 0 ? GlonassLength : -1), $sformatf(
              "poly %h: autocorrelation %0d at shift %0d", code.g1_poly, value, shift));
      end
    end
  endtask

  // Advance low must hold everything
  task automatic test_hold();
    code_cfg_t code;
    for (int i = 0; i < 20; i++) begin
      code = wild_cfg();
      adv_cfg = code;
      adv_g1 = random_field();
      adv_g2 = random_field();
      adv_win = KAP_CGEN_WIN_W'($urandom());
      adv_nwin = KAP_CGEN_NWIN_W'($urandom());
      adv_advance = 1'b0;
      #1;
      check(
          adv_g1_next == adv_g1 && adv_g2_next == adv_g2 && adv_win_next == adv_win &&
                adv_nwin_next == adv_nwin,
          "advance low changed the window");
    end
    adv_advance = 1'b1;
  endtask

  function automatic int random_chip(int length);
    int pick = $urandom_range(7, 0);
    case (pick)
      0: return 0;
      1: return length - 1;
      2: return $urandom_range(9, 1);
      3: return $urandom_range(length - 1, length - 9);
      default: return $urandom_range(length - 1, 0);
    endcase
  endfunction

  task automatic test_seek(int requests);
    code_cfg_t code;
    int length;
    int pick;

    // Farthest chips first, then random requests
    seek_check(0, gold_cfg(2, 6), 0, 0);
    seek_check(0, gold_cfg(2, 6), GoldLength - 1, 0);
    seek_check(0, random_glonass_cfg(), 0, 0);
    for (int i = 0; i < requests; i++) begin
      pick = $urandom_range(2, 0);
      case (pick)
        0: code = random_gold_cfg();
        1: code = random_glonass_cfg();
        default: code = wild_cfg();
      endcase
      length = code.mode ? GlonassLength : GoldLength;
      seek_check(0, code, random_chip(length), $urandom_range(3, 0) == 0);
    end
  endtask

  task automatic test_seek_small(int requests);
    code_cfg_t code;
    for (int i = 0; i < requests; i++) begin
      code = ($urandom_range(1, 0) != 0) ? random_glonass_cfg() : random_gold_cfg();
      seek_check(1, code, random_chip(GoldLength), 0);
    end
  endtask

  task automatic test_replica(int runs);
    code_cfg_t code[2];
    int sample[2];
    int count[2];
    int ready[2];
    CodeModel model[2];
    for (int i = 0; i < runs; i++) begin
      for (int p = 0; p < 2; p++) begin
        code[p]   = random_periodic_cfg();
        sample[p] = random_sample();
        count[p]  = Samples + $urandom_range(300, 1);
        ready[p]  = random_ready();
        model[p]  = new(code[p]);
      end
      fork
        begin
          replica_start(0, code[0], sample[0]);
          replica_expect(0, model[0], sample[0], count[0], ready[0]);
        end
        begin
          repeat ($urandom_range(20, 0)) @(negedge clk_core);
          replica_start(1, code[1], sample[1]);
          replica_expect(1, model[1], sample[1], count[1], ready[1]);
        end
      join
      rep_stop[1:0] = 2'b11;
      @(negedge clk_core);
      rep_stop[1:0] = 2'b00;
    end
  endtask

  // Stop and restart in every state
  task automatic test_replica_control();
    code_cfg_t first;
    code_cfg_t second;
    CodeModel first_model;
    CodeModel model;
    int first_sample;
    int sample;
    int wait_cycles;
    for (int i = 0; i < 12; i++) begin
      first = random_periodic_cfg();
      second = random_periodic_cfg();
      first_sample = random_sample();
      sample = random_sample();
      first_model = new(first);
      model = new(second);
      replica_start(0, first, first_sample);
      case (i % 4)
        // restart while seeking
        0: begin
          repeat ($urandom_range(150, 0)) @(negedge clk_core);
          replica_start(0, second, sample);
        end
        // stop while seeking, then start at once
        1: begin
          repeat ($urandom_range(150, 0)) @(negedge clk_core);
          rep_stop[0] = 1'b1;
          @(negedge clk_core);
          rep_stop[0] = 1'b0;
          repeat ($urandom_range(3, 0)) @(negedge clk_core);
          replica_start(0, second, sample);
        end
        // stop while running and wait
        2: begin
          replica_expect(0, first_model, first_sample, $urandom_range(200, 1), random_ready());
          rep_ready[0] = $urandom_range(1, 0) != 0;
          rep_stop[0]  = 1'b1;
          @(negedge clk_core);
          rep_stop[0]  = 1'b0;
          rep_ready[0] = 1'b0;
          wait_cycles  = $urandom_range(300, 1);
          repeat (wait_cycles) begin
            @(negedge clk_core);
            check(!rep_valid[0], "replica valid after stop");
          end
          replica_start(0, second, sample);
        end
        // restart while running, with a start and a stop together
        default: begin
          replica_expect(0, first_model, first_sample, $urandom_range(200, 1), random_ready());
          rep_stop[0] = 1'b1;
          replica_start(0, second, sample);
          rep_stop[0] = 1'b0;
        end
      endcase
      replica_expect(0, model, sample, $urandom_range(600, 50), random_ready());
    end
  endtask

  // Mode 1 is treated as mode 0 without GLONASS; the fine replica stays low
  task automatic test_replica_small(int runs);
    code_cfg_t code;
    CodeModel model;
    int sample;
    for (int i = 0; i < runs; i++) begin
      code = random_periodic_cfg();
      if (code.mode) begin
        code.g2_poly = 10'h3A6;
        code.g2_init = random_nonzero(10);
        code.g2_mask = random_nonzero(10);
        code.g1_poly = random_primitive(10);
      end
      sample = random_sample();
      model  = new(code, 0);
      fork
        begin
          // Restart while the first seek runs
          replica_start(2, random_gold_cfg(), random_sample());
          repeat ($urandom_range(100, 0)) @(negedge clk_core);
          replica_start(2, code, sample);
          replica_expect(2, model, sample, Samples + 64, random_ready());
          rep_stop[2] = 1'b1;
          @(negedge clk_core);
          rep_stop[2] = 1'b0;
        end
        begin
          replica_start(3, code, sample);
          rep_ready[3] = 1'b1;
          repeat (300) @(negedge clk_core);
          rep_ready[3] = 1'b0;
        end
      join
    end
  endtask

  // A core reset in mid-seek and mid-stream, then requests in the first cycle
  task automatic test_reset(int rounds);
    code_cfg_t code;
    code_cfg_t stream;
    CodeModel model;
    seek_result_t result;
    seek_result_t expected;
    seek_result_t stepped;
    int latency;
    int chip;
    int sample;
    int wait_cycles;
    for (int i = 0; i < rounds; i++) begin
      code   = random_periodic_cfg();
      chip   = random_chip(code.mode ? GlonassLength : GoldLength);
      stream = random_periodic_cfg();
      sample = random_sample();
      model  = new(stream);
      seek_prepare(0, code, chip, expected, stepped);
      seek_issue(0, random_periodic_cfg(), random_chip(GlonassLength));
      replica_start(0, random_periodic_cfg(), random_sample());
      rep_ready[0] = 1'b1;

      // Even rounds hit both seeks, odd rounds a running stream
      if (i % 2 == 0) wait_cycles = $urandom_range(130, 1);
      else wait_cycles = $urandom_range(600, 300);
      repeat (wait_cycles) @(negedge clk_core);
      repeat ($urandom_range(4, 1)) #1;
      rst_core_n = 1'b0;
      #1;
      check(!seek_busy[0] && !seek_done[0] && !rep_valid[0], "outputs active in reset");
      repeat ($urandom_range(3, 1)) @(negedge clk_core);
      check(!seek_busy[0] && !seek_done[0] && !rep_valid[0], "outputs active in reset");
      rst_core_n   = 1'b1;
      rep_ready[0] = 1'b0;
      fork
        begin
          seek_run(0, code, chip, 0, result, latency);
          seek_compare(0, code, chip, result, expected, stepped, latency);
        end
        begin
          replica_start(0, stream, sample);
          replica_expect(0, model, sample, 300, random_ready());
        end
      join
    end
  endtask

  initial begin
    checks = 0;
    errors = 0;
    seek_latency_max = 0;
    replica_wait_max = 0;
    rst_core_n = 1'b0;
    idle_inputs();
    adv_cfg = '0;
    adv_g1 = '0;
    adv_g2 = '0;
    adv_win = '0;
    adv_nwin = '0;
    adv_advance = 1'b0;
    repeat (3) @(negedge clk_core);
    check(!seek_busy[0] && !seek_done[0] && rep_valid == '0, "outputs active in reset");
    rst_core_n = 1'b1;

    test_icd();
    test_hold();
    test_gold(4);
    test_glonass(4);
    test_seek(60);
    seek_back_to_back(4);
    test_seek_small(10);
    test_replica(4);
    test_replica_control();
    test_replica_small(3);
    test_reset(4);

    $display(
        "tb_cgen: seek latency at most %0d cycles (budget %0d), first replica sample after %0d",
        seek_latency_max, SeekBudget, replica_wait_max);
    $display("tb_cgen: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "FAIL tb_cgen: %0d errors", errors);
    $display("PASS tb_cgen");
    $finish;
  end

endmodule
