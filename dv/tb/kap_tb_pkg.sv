// Register map, record fields and model imports for the top-level testbench

`timescale 1ps / 1ps

package kap_tb_pkg;

  // Register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_SAMPLE_COUNT_LO = 16'h0010;
  localparam logic [15:0] REG_SAMPLE_COUNT_HI = 16'h0014;
  localparam logic [15:0] REG_SAMPLE_DROPS = 16'h0018;
  localparam logic [15:0] REG_DUMP_DROPS = 16'h001C;
  localparam logic [15:0] REG_MEAS_DROPS = 16'h0020;
  localparam logic [15:0] REG_MEAS_LEVEL = 16'h0024;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0030;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] REG_STG_CODE_MODE = 16'h0100;
  localparam logic [15:0] REG_STG_POLY = 16'h0104;
  localparam logic [15:0] REG_STG_INIT = 16'h0108;
  localparam logic [15:0] REG_STG_MASK = 16'h010C;
  localparam logic [15:0] REG_STG_NZ_MASK = 16'h0110;
  localparam logic [15:0] REG_STG_CARR_IF = 16'h0114;
  localparam logic [15:0] REG_STG_CARR_DOPP = 16'h0118;
  localparam logic [15:0] REG_STG_CODE_RATE = 16'h011C;
  localparam logic [15:0] REG_STG_CODE_RATIO = 16'h0120;
  localparam logic [15:0] REG_STG_CODE_CHIP = 16'h0124;
  localparam logic [15:0] REG_STG_CODE_FRAC = 16'h0128;
  localparam logic [15:0] REG_STG_LOOP0 = 16'h012C;
  localparam logic [15:0] REG_STG_LOOP1 = 16'h0130;
  localparam logic [15:0] REG_STG_T_START_LO = 16'h0134;
  localparam logic [15:0] REG_STG_T_START_HI = 16'h0138;
  localparam logic [15:0] REG_STG_HO_CHIP = 16'h013C;
  localparam logic [15:0] REG_STG_HO_FRAC = 16'h0140;
  localparam logic [15:0] REG_STG_HO_TS_LO = 16'h0144;
  localparam logic [15:0] REG_STG_HO_TS_HI = 16'h0148;
  localparam logic [15:0] REG_STG_HO_ERA = 16'h014C;
  localparam logic [15:0] REG_COMMIT = 16'h0150;
  localparam logic [15:0] REG_LATCH_T_LO = 16'h0180;
  localparam logic [15:0] REG_LATCH_T_HI = 16'h0184;
  localparam logic [15:0] REG_LATCH_ARM = 16'h0188;
  localparam logic [15:0] REG_LATCH_STATUS = 16'h018C;
  localparam logic [15:0] REG_CH_STATUS = 16'h1000;
  localparam logic [15:0] REG_LATCH_RES = 16'h2000;

  localparam int unsigned KAP_ID = 32'h4B41_5042;

  // Commit kinds
  localparam int KIND_RECONF = 0;
  localparam int KIND_RETUNE = 1;
  localparam int KIND_START = 2;
  localparam int KIND_START_HO = 3;
  localparam int KIND_STOP = 4;

  // Interrupt bits
  localparam int IRQ_SAMPLE_OVERFLOW = 0;
  localparam int IRQ_DUMP_DROP = 1;
  localparam int IRQ_MEAS_DROP = 2;
  localparam int IRQ_LOOP_LATE = 3;
  localparam int IRQ_START_LATE = 4;
  localparam int IRQ_LATCH_DONE = 5;
  localparam int IRQ_LATCH_LATE = 6;
  localparam int IRQ_LOCK_CHANGE = 7;

  // AXI responses; ABORTED marks a transfer cut off by a core reset
  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_ABORTED = -1;

  // Code lengths and increment limits
  localparam int GOLD_LEN = 1023;
  localparam int SINGLE_LEN = 511;
  localparam int unsigned INC_MIN = 32'h0100_0000;
  localparam int unsigned INC_LIMIT = 32'h2000_0000;

  // Staging words of a code, in register order
  localparam int CODE_MODE = 0;
  localparam int CODE_POLY = 1;
  localparam int CODE_INIT = 2;
  localparam int CODE_MASK = 3;
  localparam int CODE_NZ_MASK = 4;

  localparam int WORD_IF = 0;
  localparam int WORD_DOPP = 1;
  localparam int WORD_RATE = 2;
  localparam int WORD_RATIO = 3;

  typedef logic [63:0] record_t[8];

  // Reference model
  import "DPI-C" function void kap_dpi_begin(
    input int channels,
    input int has_glonass,
    input int has_fine,
    input longint period_ps,
    input longint latency_ps
  );
  import "DPI-C" function void kap_dpi_if_init(
    input real sample_rate,
    input real if_hz,
    input real sigma,
    input int quantize,
    input longint seed
  );
  import "DPI-C" function int kap_dpi_if_add_gps(
    input int  prn,
    input real doppler_hz,
    input real code_phase,
    input real cn0_dbhz,
    input int  data
  );
  import "DPI-C" function int kap_dpi_if_add_glonass(
    input real doppler_hz,
    input real code_phase,
    input real cn0_dbhz,
    input int  data
  );
  import "DPI-C" function void kap_dpi_if_sample(
    output int i,
    output int q
  );
  import "DPI-C" function int unsigned kap_dpi_if_word(
    input int sat,
    input int which
  );
  import "DPI-C" function void kap_dpi_if_phase(
    input int sat,
    input longint sample,
    output int unsigned chip,
    output int unsigned frac
  );

  // Interference in the IF synthesis
  import "DPI-C" function int kap_dpi_if_add_cw(
    input real offset_hz,
    input real jnr_db,
    input real sweep_hz_per_s,
    input real sweep_span_hz
  );
  import "DPI-C" function int kap_dpi_if_add_pulses(
    input real offset_hz,
    input real jnr_db,
    input real width_s,
    input real period_s,
    input real jitter_s
  );
  import "DPI-C" function void kap_dpi_if_cw_enable(
    input int cw,
    input int on
  );
  import "DPI-C" function void kap_dpi_if_pulses_enable(
    input int train,
    input int on
  );
  import "DPI-C" function void kap_dpi_if_set_level(input real step_db);
  import "DPI-C" function real kap_dpi_if_agc_gain();
  import "DPI-C" function real kap_dpi_if_cw_hz(input int cw);
  import "DPI-C" function int kap_dpi_if_in_pulse();
  import "DPI-C" function longint kap_dpi_if_pulse_count(input int train);
  import "DPI-C" function longint kap_dpi_if_pulse_samples(input int train);

  // Output tap of the mitigation front end. The blanker's decision is worked out here
  // from the samples the block takes, for a fixed threshold, as the specification
  // gives it: each output sample that it blanks must be (0, 0). Pulse samples that
  // are not blanked are counted too.
  bit imf_tap_on;
  int imf_tap_thr = 256;
  int imf_tap_w = 8;
  int imf_tap_n = 4;
  int imf_tap_pre = 4;
  int imf_tap_post = 16;
  longint imf_tap_check_from;
  bit imf_tap_above[$];
  bit imf_tap_det[$];
  bit imf_tap_pulse[$];
  bit imf_tap_blank[$];
  bit imf_tap_in_pulse[$];
  longint imf_tap_outputs;
  longint imf_tap_blanked;
  longint imf_tap_blanked_nonzero;
  longint imf_tap_pulse_outputs;
  longint imf_tap_pulse_unblanked;
  localparam int IMF_TAP_AFTER = 32;
  int imf_tap_after_left;
  longint imf_tap_after_count;
  longint imf_tap_after_power;
  longint imf_tap_clear_count;
  longint imf_tap_clear_power;

  function automatic void imf_tap_clear();
    imf_tap_above.delete();
    imf_tap_det.delete();
    imf_tap_pulse.delete();
    imf_tap_blank.delete();
    imf_tap_in_pulse.delete();
    imf_tap_outputs = 0;
    imf_tap_blanked = 0;
    imf_tap_blanked_nonzero = 0;
    imf_tap_pulse_outputs = 0;
    imf_tap_pulse_unblanked = 0;
    imf_tap_after_left = 0;
    imf_tap_after_count = 0;
    imf_tap_after_power = 0;
    imf_tap_clear_count = 0;
    imf_tap_clear_power = 0;
  endfunction

  // One input sample; the decision for the sample PRE steps back is then complete
  function automatic void imf_tap_input(int i, int q, bit in_pulse);
    int a = i < 0 ? -i : i;
    int b = q < 0 ? -q : q;
    int m = a > b ? 2 * a + b : 2 * b + a;
    int count = 0;
    bit det;
    bit blank = 1'b0;
    imf_tap_above.push_back(16 * m > imf_tap_thr);
    if (imf_tap_above.size() > imf_tap_w) void'(imf_tap_above.pop_front());
    foreach (imf_tap_above[k]) count += imf_tap_above[k];
    det = count >= imf_tap_n;
    imf_tap_det.push_back(det);
    if (imf_tap_det.size() > imf_tap_pre + imf_tap_post + 1) void'(imf_tap_det.pop_front());
    imf_tap_pulse.push_back(in_pulse);
    if (imf_tap_pulse.size() <= imf_tap_pre) return;
    foreach (imf_tap_det[k]) blank |= imf_tap_det[k];
    imf_tap_blank.push_back(blank);
    imf_tap_in_pulse.push_back(imf_tap_pulse.pop_front());
  endfunction

  function automatic void imf_tap_output(logic [3:0] i, logic [3:0] q);
    bit blank;
    bit in_pulse;
    if (!imf_tap_on || imf_tap_blank.size() == 0) return;
    blank = imf_tap_blank.pop_front();
    in_pulse = imf_tap_in_pulse.pop_front();
    imf_tap_outputs++;
    if (imf_tap_outputs <= imf_tap_check_from) return;
    if (blank) begin
      imf_tap_blanked++;
      if (i != 4'd0 || q != 4'd0) imf_tap_blanked_nonzero++;
    end
    if (in_pulse) begin
      imf_tap_pulse_outputs++;
      if (!blank) imf_tap_pulse_unblanked++;
    end

    // Power of the samples right after a blanked span, where the notch comes out of
    // its coast, and of the other unblanked samples
    if (blank) begin
      imf_tap_after_left = IMF_TAP_AFTER;
    end else begin
      int power = int'($signed(i)) * int'($signed(i)) + int'($signed(q)) * int'($signed(q));
      if (imf_tap_after_left > 0) begin
        imf_tap_after_left--;
        imf_tap_after_count++;
        imf_tap_after_power += power;
      end else begin
        imf_tap_clear_count++;
        imf_tap_clear_power += power;
      end
    end
  endfunction

  function automatic real imf_tap_after_mean();
    return imf_tap_after_count > 0 ? real'(imf_tap_after_power) / real'(imf_tap_after_count) : 0.0;
  endfunction

  function automatic real imf_tap_clear_mean();
    return imf_tap_clear_count > 0 ? real'(imf_tap_clear_power) / real'(imf_tap_clear_count) : 0.0;
  endfunction
  import "DPI-C" function int unsigned kap_dpi_gps_word(
    input int prn,
    input int which
  );
  import "DPI-C" function int unsigned kap_dpi_glonass_word(input int which);
  import "DPI-C" function int unsigned kap_dpi_sat_word(
    input int sat,
    input int which
  );
  import "DPI-C" function int kap_dpi_sat_mode(input int sat);
  import "DPI-C" function int unsigned kap_dpi_derived_inc(
    input int unsigned rate,
    input int unsigned dopp,
    input int unsigned ratio
  );
  import "DPI-C" function longint kap_dpi_next_epoch(
    input longint t_start,
    input int unsigned chip,
    input int unsigned frac,
    input int unsigned inc,
    input int length,
    input longint after
  );
  import "DPI-C" function int unsigned kap_dpi_random(inout longint state);
  import "DPI-C" function void kap_dpi_sample(
    input longint t,
    input int i,
    input int q
  );
  import "DPI-C" function void kap_dpi_core_reset(input longint t);
  import "DPI-C" function void kap_dpi_core_release(input longint t);
  import "DPI-C" function void kap_dpi_sample_reset(input longint t);
  import "DPI-C" function void kap_dpi_resolve_count(
    input longint t,
    input longint count
  );
  import "DPI-C" function void kap_dpi_core_pause(input longint t);
  import "DPI-C" function void kap_dpi_core_resume(input longint t);
  import "DPI-C" function void kap_dpi_write(
    input longint t_a,
    input longint t_b,
    input int addr,
    input int data,
    input int strb,
    input int resp
  );
  import "DPI-C" function void kap_dpi_read(
    input longint t_a,
    input longint t_b,
    input int addr,
    input int data,
    input int resp
  );
  import "DPI-C" function void kap_dpi_record(
    input longint t,
    input longint b0,
    input longint b1,
    input longint b2,
    input longint b3,
    input longint b4,
    input longint b5,
    input longint b6,
    input longint b7
  );
  import "DPI-C" function void kap_dpi_record_lost(
    input longint t_from,
    input longint t_to,
    input int ch,
    input int dump
  );
  import "DPI-C" function int kap_dpi_check();
  import "DPI-C" function int kap_dpi_message_count();
  import "DPI-C" function string kap_dpi_message(input int index);
  import "DPI-C" function int kap_dpi_expected(
    input int index,
    output longint b0,
    output longint b1,
    output longint b2,
    output longint b3,
    output longint b4,
    output longint b5,
    output longint b6,
    output longint b7
  );
  import "DPI-C" function longint kap_dpi_if_index();
  import "DPI-C" function longint kap_dpi_fed();
  import "DPI-C" function int kap_dpi_pack_phase();
  import "DPI-C" function longint kap_dpi_count();
  import "DPI-C" function int kap_dpi_era();
  import "DPI-C" function int kap_dpi_drops();
  import "DPI-C" function longint kap_dpi_dumps();
  import "DPI-C" function longint kap_dpi_loop_mask(input int beat);

  // Record fields
  function automatic int rec_channel(logic [63:0] beat0);
    return int'(beat0[55:50]);
  endfunction

  function automatic longint rec_epoch_sample(logic [63:0] beat1);
    return longint'(beat1[47:0]);
  endfunction

  function automatic int unsigned ch_status_addr(int ch);
    return 32'(REG_CH_STATUS) + 32'(4 * ch);
  endfunction

  function automatic int unsigned latch_res_addr(int ch, int word);
    return 32'(REG_LATCH_RES) + 32'(32 * ch) + 32'(4 * word);
  endfunction

  function automatic int unsigned commit_word(int ch, int kind);
    return (32'(kind) << 8) | 32'(ch);
  endfunction

  // Register traffic of the testbench. One process serves the write channels and
  // one the read channel, so a read can go out in the cycle of a write; callers
  // queue a request and wait for its answer. Everything is driven and sampled at the
  // falling edge, so a handshake seen there completes at the next rising edge,
  // whose time is logged to the model.
  class kap_tb_host;
    virtual kap_tb_if vif;
    int channels;
    longint core_half;
    longint rng;
    int ready_delay_max = 3;
    int errors;
    string first_error;
    int unsigned write_count;
    int unsigned read_count;
    longint last_write_accept;
    longint last_write_response;
    longint last_read_accept;

    // Code used by tests that need many epochs: the 511-chip register where the
    // build has it, else a GPS code
    bit fast_glonass;
    int fast_len;
    int fast_prn = 3;

    local int unsigned wq_addr[$];
    local int unsigned wq_data[$];
    local int unsigned wq_strb[$];
    local int w_issued;
    local int w_done;
    local int w_resp[int];
    local int unsigned rq_addr[$];
    local int r_issued;
    local int r_done;
    local int r_resp[int];
    local int unsigned r_data[int];

    function new(virtual kap_tb_if vif, int channels, int has_glonass, longint seed);
      this.vif = vif;
      this.channels = channels;
      this.rng = seed * 64'hD1B5_4A32_D192_ED03 + 7;
      this.fast_glonass = has_glonass != 0;
      this.fast_len = has_glonass != 0 ? SINGLE_LEN : GOLD_LEN;
    endfunction

    function int unsigned rand32();
      return kap_dpi_random(rng);
    endfunction

    function int unsigned rand_below(int unsigned bound);
      return bound == 0 ? 0 : rand32() % bound;
    endfunction

    function void fail(string text);
      errors++;
      if (first_error == "") first_error = text;
      $display("[%0t] ERROR %s", $time, text);
    endfunction

    function void note(string text);
      $display("[%0t] NOTE %s", $time, text);
    endfunction

    function bit idle();
      return w_done == w_issued && r_done == r_issued;
    endfunction

    task start();
      fork
        write_engine();
        read_engine();
      join_none
    endtask

    task core_wait(int cycles);
      repeat (cycles) @(negedge vif.clk_core);
    endtask

    // Sample count of the next sample the DUT takes
    function longint now_count();
      return kap_dpi_count() + longint'(kap_dpi_pack_phase());
    endfunction

    // Wait until the sample count of the next block reaches t
    task wait_count(longint t);
      while (kap_dpi_count() < t) @(negedge vif.clk_core);
    endtask

    task wait_samples(longint count);
      longint target = kap_dpi_fed() + count;
      while (kap_dpi_fed() < target) @(negedge vif.clk_core);
    endtask

    task axi_write(int unsigned addr, int unsigned data, int unsigned strb, output int resp);
      int id = w_issued++;
      wq_addr.push_back(addr);
      wq_data.push_back(data);
      wq_strb.push_back(strb);
      wait (w_done > id);
      resp = w_resp[id];
      w_resp.delete(id);
    endtask

    task axi_read(int unsigned addr, output int unsigned data, output int resp);
      int id = r_issued++;
      rq_addr.push_back(addr);
      wait (r_done > id);
      resp = r_resp[id];
      data = r_data[id];
      r_resp.delete(id);
      r_data.delete(id);
    endtask

    local task write_engine();
      int unsigned addr;
      int unsigned data;
      int unsigned strb;
      int resp;
      longint t_aw;
      longint t_w;
      longint t_b;
      bit aw_hs;
      bit w_hs;
      bit b_hs;
      int delay;
      forever begin
        wait (wq_addr.size() > 0);
        addr = wq_addr.pop_front();
        data = wq_data.pop_front();
        strb = wq_strb.pop_front();
        @(negedge vif.clk_core);
        t_aw = -1;
        t_w = -1;
        resp = RESP_ABORTED;
        vif.awaddr = addr[15:0];
        vif.wdata = data;
        vif.wstrb = strb[3:0];
        vif.awvalid = 1'b1;
        vif.wvalid = 1'b1;
        while (t_aw < 0 || t_w < 0) begin
          aw_hs = vif.awvalid && vif.awready;
          w_hs  = vif.wvalid && vif.wready;
          @(posedge vif.clk_core);
          if (!vif.rst_core_n) break;
          if (aw_hs) t_aw = $time;
          if (w_hs) t_w = $time;
          @(negedge vif.clk_core);
          if (aw_hs) vif.awvalid = 1'b0;
          if (w_hs) vif.wvalid = 1'b0;
        end
        delay = rand_below(ready_delay_max + 1);
        while (vif.rst_core_n && t_aw >= 0 && t_w >= 0) begin
          if (delay > 0) delay--;
          else vif.bready = 1'b1;
          b_hs = vif.bvalid && vif.bready;
          if (b_hs) resp = int'(vif.bresp);
          @(posedge vif.clk_core);
          if (!vif.rst_core_n) begin
            resp = RESP_ABORTED;
            break;
          end
          t_b = $time;
          @(negedge vif.clk_core);
          if (b_hs) break;
        end
        vif.awvalid = 1'b0;
        vif.wvalid  = 1'b0;
        vif.bready  = 1'b0;
        if (resp != RESP_ABORTED) begin
          last_write_accept   = t_aw > t_w ? t_aw : t_w;
          last_write_response = t_b;
          if (t_b - last_write_accept > 256 * 2 * core_half) begin
            fail($sformatf(
                 "B response of a write to 0x%04x took %0d cycles",
                 addr,
                 (t_b - last_write_accept) / (2 * core_half)
                 ));
          end
          kap_dpi_write(last_write_accept, t_b, int'(addr), int'(data), int'(strb), resp);
        end
        write_count++;
        w_resp[w_done] = resp;
        w_done++;
      end
    endtask

    local task read_engine();
      int unsigned addr;
      int unsigned data;
      int resp;
      longint t_ar;
      longint t_r;
      bit ar_hs;
      bit r_hs;
      int delay;
      forever begin
        wait (rq_addr.size() > 0);
        addr = rq_addr.pop_front();
        @(negedge vif.clk_core);
        t_ar = -1;
        resp = RESP_ABORTED;
        data = 0;
        vif.araddr = addr[15:0];
        vif.arvalid = 1'b1;
        while (t_ar < 0) begin
          ar_hs = vif.arvalid && vif.arready;
          @(posedge vif.clk_core);
          if (!vif.rst_core_n) break;
          if (ar_hs) t_ar = $time;
          @(negedge vif.clk_core);
          if (ar_hs) vif.arvalid = 1'b0;
        end
        delay = rand_below(ready_delay_max + 1);
        while (vif.rst_core_n && t_ar >= 0) begin
          if (delay > 0) delay--;
          else vif.rready = 1'b1;
          r_hs = vif.rvalid && vif.rready;
          if (r_hs) begin
            resp = int'(vif.rresp);
            data = vif.rdata;
          end
          @(posedge vif.clk_core);
          if (!vif.rst_core_n) begin
            resp = RESP_ABORTED;
            break;
          end
          t_r = $time;
          @(negedge vif.clk_core);
          if (r_hs) break;
        end
        vif.arvalid = 1'b0;
        vif.rready  = 1'b0;
        if (resp != RESP_ABORTED) begin
          last_read_accept = t_ar;
          kap_dpi_read(t_ar, t_r, int'(addr), int'(data), resp);
        end
        read_count++;
        r_resp[r_done] = resp;
        r_data[r_done] = data;
        r_done++;
      end
    endtask

    task write_reg(int unsigned addr, int unsigned data);
      int resp;
      axi_write(addr, data, 4'hF, resp);
      if (resp != RESP_OKAY)
        fail($sformatf("write of 0x%08x to 0x%04x got response %0d", data, addr, resp));
    endtask

    task read_reg(int unsigned addr, output int unsigned data);
      int resp;
      axi_read(addr, data, resp);
      if (resp != RESP_OKAY) fail($sformatf("read of 0x%04x got response %0d", addr, resp));
    endtask

    task expect_reg(int unsigned addr, int unsigned want, int unsigned mask, string what);
      int unsigned data;
      read_reg(addr, data);
      if (((data ^ want) & mask) != 0) begin
        fail($sformatf(
             "%s: 0x%04x read 0x%08x, expected 0x%08x under mask 0x%08x",
             what,
             addr,
             data,
             want,
             mask
             ));
      end
    endtask

    task commit(int ch, int kind, output int resp);
      axi_write(REG_COMMIT, commit_word(ch, kind), 4'hF, resp);
    endtask

    task commit_expect(int ch, int kind, int want, string what);
      int resp;
      commit(ch, kind, resp);
      if (resp != want) begin
        fail($sformatf(
             "%s: COMMIT channel %0d kind %0d got %0d, expected %0d", what, ch, kind, resp, want));
      end
    endtask

    // Staging
    task stage_code(int unsigned mode, int unsigned poly, int unsigned init, int unsigned mask,
                    int unsigned nz_mask);
      write_reg(REG_STG_CODE_MODE, mode);
      write_reg(REG_STG_POLY, poly);
      write_reg(REG_STG_INIT, init);
      write_reg(REG_STG_MASK, mask);
      write_reg(REG_STG_NZ_MASK, nz_mask);
    endtask

    task stage_gps(int prn);
      stage_code(kap_dpi_gps_word(prn, CODE_MODE), kap_dpi_gps_word(prn, CODE_POLY),
                 kap_dpi_gps_word(prn, CODE_INIT), kap_dpi_gps_word(prn, CODE_MASK),
                 kap_dpi_gps_word(prn, CODE_NZ_MASK));
    endtask

    task stage_glonass();
      stage_code(kap_dpi_glonass_word(CODE_MODE), kap_dpi_glonass_word(CODE_POLY),
                 kap_dpi_glonass_word(CODE_INIT), kap_dpi_glonass_word(CODE_MASK),
                 kap_dpi_glonass_word(CODE_NZ_MASK));
    endtask

    task stage_sat_code(int sat);
      stage_code(kap_dpi_sat_word(sat, CODE_MODE), kap_dpi_sat_word(sat, CODE_POLY),
                 kap_dpi_sat_word(sat, CODE_INIT), kap_dpi_sat_word(sat, CODE_MASK),
                 kap_dpi_sat_word(sat, CODE_NZ_MASK));
    endtask

    task stage_words(int unsigned carr_if, int unsigned dopp, int unsigned rate,
                     int unsigned ratio);
      write_reg(REG_STG_CARR_IF, carr_if);
      write_reg(REG_STG_CARR_DOPP, dopp);
      write_reg(REG_STG_CODE_RATE, rate);
      write_reg(REG_STG_CODE_RATIO, ratio);
    endtask

    task stage_phase(int unsigned chip, int unsigned frac, bit jump);
      write_reg(REG_STG_CODE_CHIP, {jump, 21'd0, chip[9:0]});
      write_reg(REG_STG_CODE_FRAC, frac);
    endtask

    task stage_t_start(longint t);
      write_reg(REG_STG_T_START_LO, t[31:0]);
      write_reg(REG_STG_T_START_HI, {16'd0, t[47:32]});
    endtask

    task stage_loop(longint unsigned value);
      write_reg(REG_STG_LOOP0, value[31:0]);
      write_reg(REG_STG_LOOP1, value[63:32]);
    endtask

    // Carrier word and increment given directly (ratio 0)
    task stage_direct(bit glonass, int prn, int unsigned carr, int unsigned inc, int unsigned chip,
                      int unsigned frac, longint t_start);
      if (glonass) stage_glonass();
      else stage_gps(prn);
      stage_words(carr, 0, inc, 0);
      stage_phase(chip, frac, 1'b0);
      stage_t_start(t_start);
      stage_loop(0);
    endtask

    // Result of an acquisition at T_s, in the current era
    task stage_handoff(longint t_start);
      int unsigned era;
      longint t_s = now_count() - 100;
      read_reg(REG_STATUS, era);
      stage_t_start(t_start);
      write_reg(REG_STG_HO_CHIP, rand_below(fast_len));
      write_reg(REG_STG_HO_FRAC, rand32());
      write_reg(REG_STG_HO_TS_LO, t_s[31:0]);
      write_reg(REG_STG_HO_TS_HI, {16'd0, t_s[47:32]});
      write_reg(REG_STG_HO_ERA, era);
    endtask

    task start_fast(int ch, int unsigned carr, int unsigned inc, int unsigned chip,
                    int unsigned frac, longint t_start);
      stage_direct(fast_glonass, fast_prn, carr, inc, chip, frac, t_start);
      commit_expect(ch, KIND_START, RESP_OKAY, "start");
    endtask

    // Start on a satellite of the synthesizer, its code phase matched at t_start
    task start_on_sat(int ch, int sat, longint t_start);
      longint if_t = t_start + kap_dpi_if_index() - now_count();
      int unsigned chip;
      int unsigned frac;
      stage_sat_code(sat);
      stage_words(kap_dpi_if_word(sat, WORD_IF), kap_dpi_if_word(sat, WORD_DOPP), kap_dpi_if_word(
                  sat, WORD_RATE), kap_dpi_if_word(sat, WORD_RATIO));
      kap_dpi_if_phase(sat, if_t, chip, frac);
      stage_phase(chip, frac, 1'b0);
      stage_t_start(t_start);
      stage_loop(0);
      commit_expect(ch, KIND_START, RESP_OKAY, "start on a satellite");
    endtask

    task arm_latch(longint t_l);
      write_reg(REG_LATCH_T_LO, t_l[31:0]);
      write_reg(REG_LATCH_T_HI, {16'd0, t_l[47:32]});
      write_reg(REG_LATCH_ARM, 1);
    endtask
  endclass

endpackage
