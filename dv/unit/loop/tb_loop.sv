// Unit testbench of the commit scheduler, dump queue, tracking step and record writer
module tb_loop #(
    parameter int CHANNELS = 64,
    parameter int HAS_GLONASS = 1,
    parameter int RANDOM_COMMITS = 1500,
    parameter int TRACKING_DUMPS = 1500
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  // Figures from the interface specification
  localparam int CommitLimit = 250;
  localparam int SeekBudget = 160;
  localparam int GoldLength = 1023;
  localparam int GlonassLength = 511;
  localparam int QueueDepth = 128;
  localparam int Beats = 8;
  localparam longint IncMin = 64'h0100_0000;
  localparam longint IncLimit = 64'h2000_0000;
  localparam int Stages = KAP_INFLIGHT;
  localparam int DumpCycleLimit = 300;

  // Merge table outcomes
  localparam int Write = 0;
  localparam int Refuse = 1;
  localparam int Keep = 2;
  localparam int Cancel = 3;

  typedef struct {
    bit mode;
    bit [9:0] g1_poly;
    bit [9:0] g2_poly;
    bit [9:0] g1_init;
    bit [9:0] g2_init;
    bit [9:0] g1_mask;
    bit [9:0] g2_mask;
    bit [9:0] nz_g1_mask;
    bit [9:0] nz_g2_mask;
    bit [31:0] carr_if;
    bit [31:0] carr_dopp;
    bit [31:0] code_rate;
    bit [31:0] code_ratio;
    bit [9:0] chip;
    bit jump;
    bit [31:0] frac;
    bit [63:0] loop_param;
    bit [47:0] t_start;
    bit [9:0] ho_chip;
    bit [31:0] ho_frac;
    bit [47:0] ho_ts;
    bit [3:0] ho_era;
  } stg_t;

  typedef struct {
    bit mode;
    bit [9:0] g1_poly;
    bit [9:0] g2_poly;
    bit [9:0] g1_init;
    bit [9:0] g2_init;
    bit [9:0] g1_mask;
    bit [9:0] g2_mask;
    bit [9:0] nz_g1_mask;
    bit [9:0] nz_g2_mask;
    bit [9:0] chip;
  } seek_req_t;

  // DUT ports
  logic clk;
  logic rst_n;
  logic host_commit_valid;
  logic [KAP_CH_W-1:0] host_commit_ch;
  logic [KAP_KIND_W-1:0] host_commit_kind;
  logic [STG_W-1:0] host_stg;
  logic loop_commit_done;
  logic loop_commit_err;
  logic [3:0] sp_era;
  logic loop_seek_start;
  logic loop_seek_mode;
  logic [9:0] loop_seek_g1_poly;
  logic [9:0] loop_seek_g2_poly;
  logic [9:0] loop_seek_g1_init;
  logic [9:0] loop_seek_g2_init;
  logic [9:0] loop_seek_g1_mask;
  logic [9:0] loop_seek_g2_mask;
  logic [9:0] loop_seek_nz_g1_mask;
  logic [9:0] loop_seek_nz_g2_mask;
  logic [9:0] loop_seek_chip;
  logic cgen_seek_busy;
  logic cgen_seek_done;
  logic [9:0] cgen_seek_g1_state;
  logic [9:0] cgen_seek_g2_state;
  logic [3:0] cgen_seek_win;
  logic [2:0] cgen_seek_nwin;
  logic corr_shadow_rd_en;
  logic [KAP_CH_W-1:0] corr_shadow_rd_ch;
  logic [SHADOW_W-1:0] loop_shadow_rd_data;
  logic [CHANNELS-1:0] loop_pending;
  logic corr_land_valid;
  logic [KAP_CH_W-1:0] corr_land_ch;
  logic [KAP_SEQ_W-1:0] corr_land_seq;
  logic corr_land_late;
  logic [CHANNELS-1:0] corr_ch_active;
  logic [KAP_INFLIGHT-1:0] corr_inflight_valid;
  logic [KAP_INFLIGHT*KAP_CH_W-1:0] corr_inflight_ch;
  logic loop_upd_wr;
  logic [KAP_CH_W-1:0] loop_upd_ch;
  logic [LUPD_W-1:0] loop_upd_data;
  logic corr_dump_valid;
  logic [DUMP_W-1:0] corr_dump_data;
  logic loop_dq_full;
  logic loop_rec_valid;
  logic [63:0] loop_rec_data;
  logic loop_rec_last;
  logic [KAP_CH_W-1:0] host_status_rd_ch;
  logic [CHSTAT_W-1:0] loop_status_rd_data;
  logic loop_evt_lock_change;

  kap_loop #(
      .CHANNELS   (CHANNELS),
      .HAS_GLONASS(HAS_GLONASS)
  ) u_dut (
      .clk_core            (clk),
      .rst_core_n          (rst_n),
      .host_commit_valid   (host_commit_valid),
      .host_commit_ch      (host_commit_ch),
      .host_commit_kind    (host_commit_kind),
      .host_stg            (host_stg),
      .loop_commit_done    (loop_commit_done),
      .loop_commit_err     (loop_commit_err),
      .sp_era              (sp_era),
      .loop_seek_start     (loop_seek_start),
      .loop_seek_mode      (loop_seek_mode),
      .loop_seek_g1_poly   (loop_seek_g1_poly),
      .loop_seek_g2_poly   (loop_seek_g2_poly),
      .loop_seek_g1_init   (loop_seek_g1_init),
      .loop_seek_g2_init   (loop_seek_g2_init),
      .loop_seek_g1_mask   (loop_seek_g1_mask),
      .loop_seek_g2_mask   (loop_seek_g2_mask),
      .loop_seek_nz_g1_mask(loop_seek_nz_g1_mask),
      .loop_seek_nz_g2_mask(loop_seek_nz_g2_mask),
      .loop_seek_chip      (loop_seek_chip),
      .cgen_seek_busy      (cgen_seek_busy),
      .cgen_seek_done      (cgen_seek_done),
      .cgen_seek_g1_state  (cgen_seek_g1_state),
      .cgen_seek_g2_state  (cgen_seek_g2_state),
      .cgen_seek_win       (cgen_seek_win),
      .cgen_seek_nwin      (cgen_seek_nwin),
      .corr_shadow_rd_en   (corr_shadow_rd_en),
      .corr_shadow_rd_ch   (corr_shadow_rd_ch),
      .loop_shadow_rd_data (loop_shadow_rd_data),
      .loop_pending        (loop_pending),
      .corr_land_valid     (corr_land_valid),
      .corr_land_ch        (corr_land_ch),
      .corr_land_seq       (corr_land_seq),
      .corr_land_late      (corr_land_late),
      .corr_ch_active      (corr_ch_active),
      .corr_inflight_valid (corr_inflight_valid),
      .corr_inflight_ch    (corr_inflight_ch),
      .loop_upd_wr         (loop_upd_wr),
      .loop_upd_ch         (loop_upd_ch),
      .loop_upd_data       (loop_upd_data),
      .corr_dump_valid     (corr_dump_valid),
      .corr_dump_data      (corr_dump_data),
      .loop_dq_full        (loop_dq_full),
      .loop_rec_valid      (loop_rec_valid),
      .loop_rec_data       (loop_rec_data),
      .loop_rec_last       (loop_rec_last),
      .host_status_rd_ch   (host_status_rd_ch),
      .loop_status_rd_data (loop_status_rd_data),
      .loop_evt_lock_change(loop_evt_lock_change)
  );

  int errors = 0;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Reference arithmetic, written from the interface specification

  function automatic int code_length(input bit mode);
    return (mode && HAS_GLONASS != 0) ? GlonassLength : GoldLength;
  endfunction

  function automatic logic signed [65:0] derived_inc(input stg_t s);
    longint product;
    logic signed [65:0] shifted;
    product = longint'($signed(s.carr_dopp)) * longint'({32'd0, s.code_ratio});
    shifted = 66'(product >>> 32);
    return $signed({34'd0, s.code_rate}) + shifted;
  endfunction

  // Handoff: phase(T_s) + (T_start - T_s) x inc, chip modulo L
  function automatic void propagate(input stg_t s, input logic [31:0] inc, output logic [9:0] chip,
                                    output logic [31:0] frac);
    logic [127:0] total;
    logic [127:0] elapsed;
    elapsed = 128'(s.t_start) - 128'(s.ho_ts);
    total = {86'd0, s.ho_chip, s.ho_frac} + elapsed * 128'(inc);
    frac = total[31:0];
    chip = 10'((total >> 32) % 128'(code_length(s.mode)));
  endfunction

  // Limit checks that do not depend on the channel state
  function automatic bit limits_refuse(input int ch, input int kind, input stg_t s);
    logic signed [65:0] inc;
    int length;
    if (ch >= CHANNELS || kind > 4) return 1;
    if (kind == 1 || kind == 4) return 0;
    if (s.mode && HAS_GLONASS == 0) return 1;
    inc = derived_inc(s);
    if (inc < IncMin || inc >= IncLimit) return 1;
    length = code_length(s.mode);
    if (kind == 2 && s.chip >= length) return 1;
    if (kind == 0 && s.jump && s.chip >= length - 1) return 1;
    if (kind == 3 && s.t_start < s.ho_ts) return 1;
    return 0;
  endfunction

  // Merge table
  function automatic int merge(input bit pending, input int pending_kind, input bit active,
                               input int kind);
    bit new_update = (kind == 0 || kind == 1);
    bit new_start = (kind == 2 || kind == 3);
    if (!pending && !active) return new_start ? Write : (new_update ? Refuse : Keep);
    if (!pending && active) return new_start ? Refuse : Write;
    if (pending_kind == 0 || pending_kind == 1) return new_start ? Refuse : Write;
    if (pending_kind == 2 || pending_kind == 3)
      return new_start ? Write : (new_update ? Refuse : Cancel);
    return (kind == 4) ? Keep : Refuse;
  endfunction

  // Seek stand-in: any function of the request will do, as long as the
  // scheduler passes it through
  function automatic logic [25:0] seek_hash(input seek_req_t r);
    logic [25:0] h;
    h[9:0]   = r.g1_init ^ r.chip ^ {r.g1_poly[4:0], r.g1_poly[9:5]} ^ r.nz_g1_mask;
    h[19:10] = r.g2_init ^ {r.chip[0], r.chip[9:1]} ^ r.g2_poly ^ r.g1_mask ^ {9'd0, r.mode};
    h[22:20] = r.chip[2:0] ^ r.g2_mask[2:0] ^ r.nz_g2_mask[2:0];
    h[25:23] = r.chip[5:3] ^ r.g2_mask[5:3];
    return h;
  endfunction

  function automatic logic [STG_W-1:0] pack_stg(input stg_t s);
    logic [STG_W-1:0] w;
    w = '0;
    w[ST_MODE_BIT] = s.mode;
    w[ST_G1_POLY_LSB+:10] = s.g1_poly;
    w[ST_G2_POLY_LSB+:10] = s.g2_poly;
    w[ST_G1_INIT_LSB+:10] = s.g1_init;
    w[ST_G2_INIT_LSB+:10] = s.g2_init;
    w[ST_G1_MASK_LSB+:10] = s.g1_mask;
    w[ST_G2_MASK_LSB+:10] = s.g2_mask;
    w[ST_NZ_G1_MASK_LSB+:10] = s.nz_g1_mask;
    w[ST_NZ_G2_MASK_LSB+:10] = s.nz_g2_mask;
    w[ST_CARR_IF_LSB+:32] = s.carr_if;
    w[ST_CARR_DOPP_LSB+:32] = s.carr_dopp;
    w[ST_CODE_RATE_LSB+:32] = s.code_rate;
    w[ST_CODE_RATIO_LSB+:32] = s.code_ratio;
    w[ST_CHIP_LSB+:10] = s.chip;
    w[ST_JUMP_BIT] = s.jump;
    w[ST_FRAC_LSB+:32] = s.frac;
    w[ST_LOOP_LSB+:64] = s.loop_param;
    w[ST_T_START_LSB+:48] = s.t_start;
    w[ST_HO_CHIP_LSB+:10] = s.ho_chip;
    w[ST_HO_FRAC_LSB+:32] = s.ho_frac;
    w[ST_HO_TS_LSB+:48] = s.ho_ts;
    w[ST_HO_ERA_LSB+:4] = s.ho_era;
    return w;
  endfunction

  // Expected shadow entry and the mask of its fields that the kind defines
  function automatic void expected_entry(input int kind, input stg_t s, input logic [7:0] seq,
                                         input logic [3:0] era, output logic [SHADOW_W-1:0] entry,
                                         output logic [SHADOW_W-1:0] care,
                                         output seek_req_t request);
    logic [9:0] chip;
    logic [31:0] frac;
    logic [31:0] inc;
    logic [25:0] hash;
    bit words;
    entry = '0;
    care  = '0;
    inc   = 32'(derived_inc(s));
    chip  = s.chip;
    frac  = s.frac;
    if (kind == 0 && !s.jump) chip = 10'd0;
    if (kind == 3) propagate(s, inc, chip, frac);
    request = '{
        s.mode,
        s.g1_poly,
        s.g2_poly,
        s.g1_init,
        s.g2_init,
        s.g1_mask,
        s.g2_mask,
        s.nz_g1_mask,
        s.nz_g2_mask,
        chip
    };
    hash = seek_hash(request);
    words = (kind == 0 || kind == 2 || kind == 3);

    entry[SH_KIND_LSB+:3] = 3'(kind);
    care[SH_KIND_LSB+:3] = '1;
    entry[SH_SEQ_LSB+:8] = seq;
    care[SH_SEQ_LSB+:8] = '1;
    if (words) begin
      entry[SH_MODE_BIT] = s.mode;
      entry[SH_G1_POLY_LSB+:10] = s.g1_poly;
      entry[SH_G2_POLY_LSB+:10] = s.g2_poly;
      entry[SH_G1_MASK_LSB+:10] = s.g1_mask;
      entry[SH_G2_MASK_LSB+:10] = s.g2_mask;
      entry[SH_NZ_G1_MASK_LSB+:10] = s.nz_g1_mask;
      entry[SH_NZ_G2_MASK_LSB+:10] = s.nz_g2_mask;
      entry[SH_G1_STATE_LSB+:10] = hash[9:0];
      entry[SH_G2_STATE_LSB+:10] = hash[19:10];
      entry[SH_WIN_LSB+:4] = {1'b0, hash[22:20]} ^ {hash[25], 3'd0};
      entry[SH_NWIN_LSB+:3] = hash[25:23];
      entry[SH_CHIP_LSB+:10] = chip;
      entry[SH_CARR_FREQ_LSB+:32] = s.carr_if + s.carr_dopp;
      entry[SH_CODE_INC_LSB+:32] = inc;
      care[SH_MODE_BIT] = 1'b1;
      care[SH_G1_POLY_LSB+:10] = '1;
      care[SH_G2_POLY_LSB+:10] = '1;
      care[SH_G1_MASK_LSB+:10] = '1;
      care[SH_G2_MASK_LSB+:10] = '1;
      care[SH_NZ_G1_MASK_LSB+:10] = '1;
      care[SH_NZ_G2_MASK_LSB+:10] = '1;
      care[SH_G1_STATE_LSB+:10] = '1;
      care[SH_G2_STATE_LSB+:10] = '1;
      care[SH_WIN_LSB+:4] = '1;
      care[SH_NWIN_LSB+:3] = '1;
      care[SH_CHIP_LSB+:10] = '1;
      care[SH_CARR_FREQ_LSB+:32] = '1;
      care[SH_CODE_INC_LSB+:32] = '1;
      if (kind != 0 || s.jump) begin
        entry[SH_FRAC_LSB+:32] = frac;
        care[SH_FRAC_LSB+:32]  = '1;
      end
    end
    if (kind == 0) begin
      entry[SH_JUMP_BIT] = s.jump;
      care[SH_JUMP_BIT]  = 1'b1;
    end
    if (kind != 4) begin
      entry[SH_LOOP_LSB+:64] = s.loop_param;
      care[SH_LOOP_LSB+:64]  = '1;
    end
    if (kind == 2 || kind == 3) begin
      entry[SH_T_START_LSB+:48] = s.t_start;
      entry[SH_ERA_LSB+:4] = era;
      care[SH_T_START_LSB+:48] = '1;
      care[SH_ERA_LSB+:4] = '1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Seek engine stand-in: done comes seek_latency cycles after the start

  int seek_latency = 40;
  int seek_remaining = 0;
  int seek_starts = 0;
  seek_req_t seek_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cgen_seek_busy <= 1'b0;
      cgen_seek_done <= 1'b0;
      seek_remaining <= 0;
    end else begin
      cgen_seek_done <= 1'b0;
      if (loop_seek_start && !cgen_seek_busy) begin
        seek_req_t r;
        logic [25:0] h;
        r = '{
            loop_seek_mode,
            loop_seek_g1_poly,
            loop_seek_g2_poly,
            loop_seek_g1_init,
            loop_seek_g2_init,
            loop_seek_g1_mask,
            loop_seek_g2_mask,
            loop_seek_nz_g1_mask,
            loop_seek_nz_g2_mask,
            loop_seek_chip
        };
        seek_last = r;
        seek_starts++;
        h = seek_hash(r);
        cgen_seek_busy <= 1'b1;
        seek_remaining <= seek_latency;
        cgen_seek_g1_state <= h[9:0];
        cgen_seek_g2_state <= h[19:10];
        cgen_seek_win <= {1'b0, h[22:20]} ^ {h[25], 3'd0};
        cgen_seek_nwin <= h[25:23];
      end else if (cgen_seek_busy) begin
        seek_remaining <= seek_remaining - 1;
        if (seek_remaining == 2) begin
          cgen_seek_busy <= 1'b0;
          cgen_seek_done <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Correlator stand-in and scoreboard of the channel state

  // Channel model
  bit m_pending[CHANNELS];
  int m_kind[CHANNELS];
  logic [7:0] m_seq[CHANNELS];
  bit m_active[CHANNELS];
  logic [SHADOW_W-1:0] m_entry[CHANNELS];
  logic [SHADOW_W-1:0] m_care[CHANNELS];

  // Landing control: 0 never, 1 at random, 2 at the next slot with a pending
  // commit, 3 the same with a stale sequence number
  int land_mode[CHANNELS];
  int issue_percent = 60;
  int land_percent = 30;
  int late_percent = 20;
  bit force_issue = 1'b0;
  int force_ch = 0;
  bit force_on_seek_done = 1'b0;

  // Pipeline
  bit st_valid[Stages];
  int st_ch[Stages];
  bit st_pending[Stages];
  logic [SHADOW_W-1:0] st_entry[Stages];
  int issue_ptr = 0;

  // Commit in progress
  bit c_busy = 1'b0;
  int c_ch;
  int c_kind;
  stg_t c_stg;
  longint c_start;
  int c_seek_starts;
  int c_outcome;
  int c_latency;
  bit c_err;
  int worst_latency = 0;
  int outcomes[4] = '{0, 0, 0, 0};
  int kind_accepts[5] = '{0, 0, 0, 0, 0};
  int stale_lands = 0;
  int lands = 0;
  int late_lands = 0;
  int in_flight_waits = 0;

  logic [3:0] era_last;
  bit inject_land = 1'b0;
  bit force_blocked;
  bit issue_blocked;
  int inject_ch;
  logic [7:0] inject_seq;
  logic [CHSTAT_W-1:0] status_expected;
  logic [CHSTAT_W-1:0] status_alternative;
  bit status_check = 1'b0;

  // Lock status bits of each channel as CH_STATUS shows them, and those that
  // the dump in hand will leave; the design may switch to them at any time
  // until its record
  logic [2:0] lock_status[CHANNELS];
  int lock_head_ch = -1;
  logic [2:0] lock_head_status;

  function automatic bit in_flight(input int ch);
    for (int s = 0; s < Stages; s++) if (st_valid[s] && st_ch[s] == ch) return 1;
    return 0;
  endfunction

  // Inputs follow the model through non-blocking updates, so the design
  // never sees a change in the cycle that caused it
  task automatic drive_correlator();
    for (int s = 0; s < Stages; s++) begin
      corr_inflight_valid[s] <= st_valid[s];
      corr_inflight_ch[s*KAP_CH_W+:KAP_CH_W] <= KAP_CH_W'(st_ch[s]);
    end
    corr_shadow_rd_en <= st_valid[0];
    corr_shadow_rd_ch <= KAP_CH_W'(st_ch[0]);
    for (int c = 0; c < CHANNELS; c++) corr_ch_active[c] <= m_active[c];
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Stages; s++) st_valid[s] = 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        m_pending[c] = 0;
        m_kind[c] = 0;
        m_seq[c] = 0;
        m_active[c] = 0;
        m_entry[c] = '0;
        m_care[c] = '0;
      end
      corr_land_valid <= 1'b0;
      corr_land_ch <= '0;
      corr_land_seq <= '0;
      corr_land_late <= 1'b0;
      status_check = 1'b0;
      era_last = sp_era;
      inject_land = 1'b0;
      drive_correlator();
    end else begin
      // 1. Decision seen this cycle, made in the one before
      if (loop_commit_done) begin
        int expect_outcome;
        seek_req_t request;
        logic [SHADOW_W-1:0] entry;
        logic [SHADOW_W-1:0] care;
        if (!c_busy) fail("commit done without a commit");
        c_latency = int'(cycle - c_start);
        if (c_latency > worst_latency) worst_latency = c_latency;
        if (c_latency > CommitLimit) fail($sformatf("commit took %0d cycles", c_latency));
        if (limits_refuse(c_ch, c_kind, c_stg)) begin
          expect_outcome = Refuse;
        end else if (c_kind == 3 && c_stg.ho_era != era_last) begin
          expect_outcome = Refuse;
        end else begin
          expect_outcome = merge(m_pending[c_ch], m_kind[c_ch], m_active[c_ch], c_kind);
        end
        if (loop_commit_err != (expect_outcome == Refuse)) begin
          fail($sformatf(
               "ch %0d kind %0d: err %0b, expected outcome %0d",
               c_ch,
               c_kind,
               loop_commit_err,
               expect_outcome
               ));
        end

        // Seek requested exactly for the kinds that take the code words and
        // pass the limit checks
        if (!limits_refuse(
                c_ch, c_kind, c_stg
            ) && (c_kind == 0 || c_kind == 2 || c_kind == 3)) begin
          expected_entry(c_kind, c_stg, m_seq[c_ch] + 8'd1, era_last, entry, care, request);
          if (seek_starts != c_seek_starts + 1) fail("seek not requested once");
          else if (seek_last != request) begin
            fail($sformatf("seek request chip %0d, expected %0d", seek_last.chip, request.chip));
          end
        end else begin
          if (seek_starts != c_seek_starts) fail("seek requested for a commit without code words");
        end

        outcomes[expect_outcome]++;
        if (expect_outcome == Write) begin
          expected_entry(c_kind, c_stg, m_seq[c_ch] + 8'd1, era_last, entry, care, request);
          m_pending[c_ch] = 1;
          m_kind[c_ch] = c_kind;
          m_seq[c_ch] = m_seq[c_ch] + 8'd1;
          m_entry[c_ch] = entry;
          m_care[c_ch] = care;
          kind_accepts[c_kind]++;
        end else if (expect_outcome == Cancel) begin
          m_pending[c_ch] = 0;
        end
        c_outcome = expect_outcome;
        c_err = loop_commit_err;
        c_busy = 0;
      end

      // 2. Channel state against the model
      for (int c = 0; c < CHANNELS; c++) begin
        if (loop_pending[c] !== m_pending[c]) begin
          fail($sformatf("pending[%0d] %0b, expected %0b", c, loop_pending[c], m_pending[c]));
        end
      end
      if (status_check && loop_status_rd_data !== status_expected &&
          loop_status_rd_data !== status_alternative) begin
        fail($sformatf("status %h, expected %h", loop_status_rd_data, status_expected));
      end
      status_check = 1'b1;
      status_expected = '0;
      if (host_status_rd_ch < CHANNELS) begin
        status_expected[0] = m_pending[host_status_rd_ch];
        status_expected[3:1] = m_pending[host_status_rd_ch] ? 3'(m_kind[host_status_rd_ch]) : 3'd0;
        status_expected[SS_BIT_SYNC_BIT-:3] = lock_status[host_status_rd_ch];
        status_expected[15:8] = m_seq[host_status_rd_ch];
      end
      status_alternative = status_expected;
      if (host_status_rd_ch == lock_head_ch) begin
        status_alternative[SS_BIT_SYNC_BIT-:3] = lock_head_status;
      end

      // Shadow read of the slot in stage 1
      if (st_valid[1] && st_pending[1]) begin
        automatic int ch = st_ch[1];
        if ((loop_shadow_rd_data & m_care[ch]) !== (m_entry[ch] & m_care[ch])) begin
          fail($sformatf(
               "shadow entry of ch %0d differs: %h expected %h",
               ch,
               loop_shadow_rd_data & m_care[ch],
               m_entry[ch] & m_care[ch]
               ));
        end
        st_entry[1] = loop_shadow_rd_data;
      end

      // 3. Landing driven this cycle
      if (corr_land_valid) begin
        automatic int ch = corr_land_ch;
        if (corr_land_seq == m_seq[ch]) begin
          m_pending[ch] = 0;
          if (!corr_land_late) begin
            if (m_kind[ch] == 2 || m_kind[ch] == 3) m_active[ch] = 1;
            if (m_kind[ch] == 4) m_active[ch] = 0;
          end
        end
      end

      // Pipeline advance, the landing decided on the way into the last stage
      corr_land_valid <= 1'b0;
      corr_land_late  <= 1'b0;
      if (inject_land) begin
        corr_land_valid <= 1'b1;
        corr_land_ch <= KAP_CH_W'(inject_ch);
        corr_land_seq <= inject_seq;
        inject_land = 1'b0;
      end else if (st_valid[Stages-2] && st_pending[Stages-2]) begin
        automatic int ch = st_ch[Stages-2];
        automatic int kind = st_entry[Stages-2][SH_KIND_LSB+:3];
        automatic bit land = 0;
        automatic bit stale = 0;
        automatic bit late = 0;
        case (land_mode[ch])
          1: land = ($urandom_range(99) < land_percent);
          2: begin
            land = 1;
            land_mode[ch] = 0;
          end
          3: begin
            land = 1;
            stale = 1;
            land_mode[ch] = 0;
          end
          default: land = 0;
        endcase
        if (land) begin
          corr_land_valid <= 1'b1;
          corr_land_ch <= KAP_CH_W'(ch);
          corr_land_seq <= st_entry[Stages-2][SH_SEQ_LSB+:8] - (stale ? 8'd1 : 8'd0);
          late = (kind == 2 || kind == 3) && !stale && ($urandom_range(99) < late_percent);
          corr_land_late <= late;
          if (stale) stale_lands++;
          else lands++;
          if (late) late_lands++;
        end
      end
      // A channel leaves flight for at least one cycle before its next slot
      force_blocked = in_flight(force_ch);
      issue_blocked = in_flight(issue_ptr);
      for (int s = Stages - 1; s > 0; s--) begin
        st_valid[s] = st_valid[s-1];
        st_ch[s] = st_ch[s-1];
        st_pending[s] = st_pending[s-1];
        st_entry[s] = st_entry[s-1];
      end
      st_pending[1] = st_valid[0] && loop_pending[st_ch[0]];
      st_valid[0]   = 1'b0;
      if ((force_issue || (force_on_seek_done && cgen_seek_done)) && !force_blocked) begin
        st_valid[0] = 1'b1;
        st_ch[0] = force_ch;
        force_issue = 1'b0;
        if (force_on_seek_done) in_flight_waits++;
        force_on_seek_done = 1'b0;
      end else if ($urandom_range(99) < issue_percent && !issue_blocked) begin
        st_valid[0] = 1'b1;
        st_ch[0] = issue_ptr;
        issue_ptr = (issue_ptr + 1) % CHANNELS;
      end
      era_last = sp_era;
      drive_correlator();
    end
  end

  // ---------------------------------------------------------------------------
  // Commit driver

  task automatic commit(input int ch, input int kind, input stg_t s, output bit err);
    @(posedge clk);
    host_commit_valid <= 1'b1;
    host_commit_ch <= KAP_CH_W'(ch);
    host_commit_kind <= KAP_KIND_W'(kind);
    host_stg <= pack_stg(s);
    c_busy = 1;
    c_ch = ch;
    c_kind = kind;
    c_stg = s;
    c_start = cycle + 1;
    c_seek_starts = seek_starts;
    @(posedge clk);
    host_commit_valid <= 1'b0;
    while (c_busy) @(posedge clk);
    err = c_err;
  endtask

  // A channel set that passes every limit
  function automatic stg_t nominal_stg(input bit mode);
    stg_t s;
    s.mode = mode;
    s.g1_poly = mode ? 10'h110 : 10'h204;
    s.g2_poly = 10'h3A6;
    s.g1_init = mode ? 10'h1FF : 10'h3FF;
    s.g2_init = 10'h3FF;
    s.g1_mask = mode ? 10'h040 : 10'h200;
    s.g2_mask = 10'h022;
    s.nz_g1_mask = 10'h100;
    s.nz_g2_mask = 10'h041;
    s.carr_if = 32'h1000_0000;
    s.carr_dopp = 32'(-12345678);
    s.code_rate = 32'h105E_3DA2;
    s.code_ratio = 32'h002A_A8E5;
    s.chip = 10'd100;
    s.jump = 1'b0;
    s.frac = 32'h8000_0000;
    s.loop_param = '0;
    s.t_start = 48'd1_000_000;
    s.ho_chip = 10'd512;
    s.ho_frac = 32'h1234_5678;
    s.ho_ts = 48'd900_000;
    s.ho_era = sp_era;
    return s;
  endfunction

  function automatic stg_t random_stg();
    stg_t s;
    int   dopp;
    bit   mode = (HAS_GLONASS != 0) ? $urandom_range(3) == 0 : $urandom_range(15) == 0;
    s = nominal_stg(mode);
    s.g1_poly = 10'($urandom);
    s.g2_poly = 10'($urandom);
    s.g1_init = 10'($urandom);
    s.g2_init = 10'($urandom);
    s.g1_mask = 10'($urandom);
    s.g2_mask = 10'($urandom);
    s.nz_g1_mask = 10'($urandom);
    s.nz_g2_mask = 10'($urandom);
    s.carr_if = $urandom;
    dopp = $urandom_range(2_000_000) - 1_000_000;
    dopp = dopp * $urandom_range(64);
    s.carr_dopp = dopp;
    s.code_rate = ($urandom_range(15) == 0) ? $urandom :
        32'h0100_0000 + $urandom_range(32'h1F00_0000);
    s.code_ratio = ($urandom_range(7) == 0) ? $urandom : $urandom_range(32'h00FF_FFFF);
    s.chip = ($urandom_range(7) == 0) ? 10'($urandom) : 10'($urandom_range(mode ? 510 : 1022));
    if ($urandom_range(9) == 0) s.chip = mode ? 10'd510 : 10'd1022;
    s.jump = $urandom_range(1);
    s.frac = $urandom;
    s.loop_param = '0;
    s.t_start = {16'($urandom), $urandom};
    s.ho_ts = ($urandom_range(9) == 0) ? {16'($urandom), $urandom} :
        s.t_start - 48'($urandom_range(32'h7FFF_FFFF));
    if ($urandom_range(3) == 0) s.ho_ts = s.t_start - {16'($urandom), $urandom} % (s.t_start + 1);
    s.ho_chip = 10'($urandom);
    s.ho_frac = $urandom;
    s.ho_era  = ($urandom_range(9) == 0) ? 4'($urandom) : sp_era;
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Dumps and records

  bit dump_enable = 1'b0;
  int dump_percent = 20;
  int dump_overrun_percent = 0;
  int dump_burst = 0;
  bit dump_tracking = 1'b0;
  logic [DUMP_W-1:0] dump_queue[$];
  int dumps_pushed = 0;
  int dumps_dropped = 0;
  int records = 0;
  int beat = 0;
  bit saw_full = 0;

  // Loop processor reference: the state of every channel, and the result of
  // the dump at the head of the queue
  loop_ref_pkg::state_t ref_state[CHANNELS];
  loop_ref_pkg::result_t ref_result;
  bit ref_taken = 1'b0;
  bit update_seen = 1'b0;
  int updates = 0;
  int lock_records[3] = '{0, 0, 0};
  int nav_records = 0;
  int periods = 0;
  int fll_steps = 0;
  int syncs = 0;

  // Dump time from the ports: from the end of one record to the end of the
  // next while the next dump was already waiting
  longint backlog_since = -1;
  int dump_cycles_worst = 0;

  function automatic loop_ref_pkg::dump_t ref_dump(input logic [DUMP_W-1:0] d);
    loop_ref_pkg::dump_t r;
    r.first = d[DP_FIRST_BIT];
    r.partial = d[DP_PARTIAL_BIT];
    r.stop = d[DP_STOP_BIT];
    r.run = d[DP_RUN_LSB+:8];
    r.epoch = d[DP_EPOCH_CNT_LSB+:16];
    r.carr_word = d[DP_CARR_FREQ_LSB+:32];
    r.code_inc = d[DP_CODE_INC_LSB+:32];
    r.params = d[DP_LOOP_LSB+:64];
    r.pi = d[DP_P_I_LSB+:24];
    r.pq = d[DP_P_Q_LSB+:24];
    r.ei = d[DP_E_I_LSB+:24];
    r.eq = d[DP_E_Q_LSB+:24];
    r.li = d[DP_L_I_LSB+:24];
    r.lq = d[DP_L_Q_LSB+:24];
    r.ni = d[DP_N_I_LSB+:24];
    r.nq = d[DP_N_Q_LSB+:24];
    return r;
  endfunction

  task automatic take_reference();
    int ch;
    if (ref_taken) return;
    ch = int'(dump_queue[0][DP_CH_LSB+:6]);
    ref_result = loop_ref_pkg::take(ref_state[ch], ref_dump(dump_queue[0]));
    ref_taken = 1'b1;
    lock_head_ch = ch;
    lock_head_status = ref_state[ch].valid ?
        {ref_result.bit_sync, ref_result.code_lock, ref_result.carr_lock} : 3'b000;
  endtask

  function automatic logic [63:0] record_beat(input logic [DUMP_W-1:0] d, input int index,
                                              input loop_ref_pkg::result_t r);
    case (index)
      0:
      return {
        8'h01,
        d[DP_CH_LSB+:6],
        d[DP_FIRST_BIT],
        d[DP_PARTIAL_BIT],
        d[DP_LOSS_BIT],
        d[DP_STOP_BIT],
        r.carr_lock,
        r.code_lock,
        r.bit_sync,
        r.nav_valid,
        r.nav_bit,
        1'b0,
        d[DP_GEN_LSB+:8],
        d[DP_SEQ_LSB+:8],
        d[DP_RUN_LSB+:8],
        d[DP_EPOCH_CNT_LSB+:16]
      };
      1: return {d[DP_CARR_CYCLES_LSB+:16], d[DP_EPOCH_COUNT_LSB+:48]};
      2: return {d[DP_CARR_FREQ_LSB+:32], d[DP_CARR_FRAC_LSB+:32]};
      3: return {16'd0, r.cn0, d[DP_CODE_INC_LSB+:32]};
      4: return {16'd0, d[DP_P_Q_LSB+:24], d[DP_P_I_LSB+:24]};
      5: return {16'd0, d[DP_E_Q_LSB+:24], d[DP_E_I_LSB+:24]};
      6: return {16'd0, d[DP_L_Q_LSB+:24], d[DP_L_I_LSB+:24]};
      default: return {16'd0, d[DP_N_Q_LSB+:24], d[DP_N_I_LSB+:24]};
    endcase
  endfunction

  function automatic logic [DUMP_W-1:0] random_dump();
    logic [DUMP_W-1:0] d;
    for (int i = 0; i < DUMP_W; i += 32) d[i+:32] = $urandom;
    d[DP_CH_LSB+:6] = 6'($urandom_range(CHANNELS - 1));
    d[DP_LOOP_LSB+:64] = '0;
    return d;
  endfunction

  // Tracked channels: a carrier with slowly moving phase, data bits, an early
  // and late pair out of balance, and noise, on consecutive epochs
  localparam int Tracked = 4;
  int tr_run[Tracked];
  int tr_epoch[Tracked];
  bit tr_started[Tracked];
  real tr_amplitude[Tracked];
  real tr_phase[Tracked];
  real tr_rate[Tracked];
  real tr_offset[Tracked];
  real tr_noise[Tracked];
  bit tr_steady[Tracked];
  int tr_bit_len[Tracked];
  int tr_bit_pos[Tracked];
  bit tr_data[Tracked];
  logic [63:0] tr_params[Tracked];
  logic [31:0] tr_carr_word[Tracked];
  logic [31:0] tr_code_inc[Tracked];

  // Uniform integer from -half to half
  function automatic real centered(input int half);
    int value = $urandom_range(2 * half);
    return real'(value - half);
  endfunction

  function automatic real noise_sample();
    real sum = 0.0;
    for (int k = 0; k < 12; k++) sum += $urandom_range(1_000_000) / 1_000_000.0;
    return sum - 6.0;
  endfunction

  function automatic logic [23:0] sum24(input real value);
    if (value > 8388607.0) return 24'h7F_FFFF;
    if (value < -8388608.0) return 24'h80_0000;
    return 24'($rtoi(value));
  endfunction

  // Loop parameters: loops, estimators and bit synchronization mostly on,
  // with short periods and low thresholds so that locks come within a run
  function automatic logic [63:0] tracking_params();
    logic [63:0] p;
    p = {$urandom, $urandom};
    p[4:0] = ($urandom_range(4) == 0) ? 5'd0 : 5'($urandom_range(8, 20));
    p[9:5] = ($urandom_range(4) == 0) ? 5'd0 : 5'($urandom_range(2, 12));
    p[14:10] = ($urandom_range(4) == 0) ? 5'd0 : 5'($urandom_range(4, 14));
    p[18:15] = ($urandom_range(4) == 0) ? 4'd0 : 4'($urandom_range(1, 15));
    p[21:19] = ($urandom_range(9) == 0) ? 3'd0 : 3'($urandom_range(1, 3));
    p[25:22] = 4'($urandom_range(0, 8));
    p[29:26] = 4'($urandom_range(0, 6));
    p[53:48] = 6'($urandom_range(0, 45));
    p[58:55] = 4'($urandom_range(0, 4));
    p[63:60] = 4'd0;
    if ($urandom_range(19) == 0) p = '0;
    return p;
  endfunction

  function automatic logic [DUMP_W-1:0] tracking_dump();
    logic [DUMP_W-1:0] d;
    int c = $urandom_range(Tracked - 1);
    real prompt;
    real p_i;
    real p_q;
    for (int i = 0; i < DUMP_W; i += 32) d[i+:32] = $urandom;
    d[DP_CH_LSB+:6] = 6'(c);
    d[DP_STOP_BIT] = ($urandom_range(499) == 0);
    d[DP_PARTIAL_BIT] = 1'b0;
    if (!tr_started[c] || $urandom_range(399) == 0) begin
      tr_started[c] = 1'b1;
      tr_run[c] = (tr_run[c] + 1) % 256;
      tr_epoch[c] = $urandom_range(65535);
      tr_amplitude[c] = 2.0 ** $urandom_range(11, 21);
      tr_offset[c] = centered(300) / 1000.0;
      tr_params[c] = tracking_params();
      // Two runs in three hold the carrier phase, so that bit edges line up,
      // and so do all runs of channel 0, with estimators and bit
      // synchronization on and parameters that stay for the whole run
      tr_steady[c] = (c == 0) || ($urandom_range(2) != 0);
      if (tr_steady[c]) begin
        tr_amplitude[c] = 2.0 ** $urandom_range(14, 21);
        tr_phase[c] = centered(300) / 1000.0;
        tr_rate[c] = 0.0;
        tr_noise[c] = tr_amplitude[c] / (2.0 ** $urandom_range(3, 6));
        tr_params[c][25:22] = 4'($urandom_range(1, 8));
        tr_params[c][58:55] = 4'($urandom_range(1, 3));
        if (c == 0) begin
          tr_params[c][21:19] = 3'($urandom_range(1, 3));
          tr_params[c][25:22] = 4'($urandom_range(1, 4));
          tr_params[c][58:55] = 4'($urandom_range(1, 2));
        end
      end else begin
        tr_phase[c] = $urandom_range(6283) / 1000.0;
        tr_rate[c]  = centered(200) / 4000.0;
        tr_noise[c] = tr_amplitude[c] / (2.0 ** $urandom_range(1, 5));
      end
      tr_bit_len[c] = tr_params[c][54] ? 10 : 20;
      tr_bit_pos[c] = $urandom_range(tr_bit_len[c] - 1);
      tr_carr_word[c] = $urandom;
      tr_code_inc[c] = 32'h0100_0000 + $urandom_range(32'h1EFF_FFFF);
      d[DP_FIRST_BIT] = 1'b1;
      d[DP_PARTIAL_BIT] = $urandom_range(1);
    end else begin
      d[DP_FIRST_BIT] = 1'b0;
      tr_epoch[c] = (tr_epoch[c] + (($urandom_range(199) == 0) ? 2 : 1)) % 65536;
      if (c != 0 && $urandom_range(199) == 0) tr_params[c] = tracking_params();
    end
    tr_bit_pos[c]++;
    if (tr_bit_pos[c] >= tr_bit_len[c]) begin
      tr_bit_pos[c] = 0;
      tr_data[c] = $urandom_range(1);
    end
    tr_phase[c] += tr_rate[c] + (tr_steady[c] ? 0.002 : 0.02) * noise_sample();
    prompt = tr_data[c] ? -tr_amplitude[c] : tr_amplitude[c];
    p_i = prompt * $cos(tr_phase[c]);
    p_q = prompt * $sin(tr_phase[c]);
    d[DP_RUN_LSB+:8] = 8'(tr_run[c]);
    d[DP_EPOCH_CNT_LSB+:16] = 16'(tr_epoch[c]);
    d[DP_CARR_FREQ_LSB+:32] = tr_carr_word[c];
    d[DP_CODE_INC_LSB+:32] = tr_code_inc[c];
    d[DP_LOOP_LSB+:64] = tr_params[c];
    d[DP_P_I_LSB+:24] = sum24(p_i + tr_noise[c] * noise_sample());
    d[DP_P_Q_LSB+:24] = sum24(p_q + tr_noise[c] * noise_sample());
    d[DP_E_I_LSB+:24] = sum24(p_i * (1.0 + tr_offset[c]) + tr_noise[c] * noise_sample());
    d[DP_E_Q_LSB+:24] = sum24(p_q * (1.0 + tr_offset[c]) + tr_noise[c] * noise_sample());
    d[DP_L_I_LSB+:24] = sum24(p_i * (1.0 - tr_offset[c]) + tr_noise[c] * noise_sample());
    d[DP_L_Q_LSB+:24] = sum24(p_q * (1.0 - tr_offset[c]) + tr_noise[c] * noise_sample());
    d[DP_N_I_LSB+:24] = sum24(tr_noise[c] * noise_sample());
    d[DP_N_Q_LSB+:24] = sum24(tr_noise[c] * noise_sample());
    // Sums at the ends of their range, and zero vectors, outside steady runs
    case (tr_steady[c] ? 99 : $urandom_range(
        59
    ))
      0: d[DP_P_I_LSB+:48] = '0;
      1: d[DP_E_I_LSB+:48] = '0;
      2: d[DP_P_I_LSB+:48] = {24'h80_0000, 24'h80_0000};
      3: d[DP_L_I_LSB+:48] = {24'h7F_FFFF, 24'h80_0000};
      default: begin
      end
    endcase
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_dump_valid <= 1'b0;
      dump_queue.delete();
      beat = 0;
      ref_taken = 1'b0;
      update_seen = 1'b0;
      backlog_since = -1;
      lock_head_ch = -1;
      for (int c = 0; c < CHANNELS; c++) begin
        ref_state[c].valid = 1'b0;
        lock_status[c] = 3'b000;
      end
    end else begin
      // A dump offered while full is dropped
      if (corr_dump_valid) begin
        if (loop_dq_full) dumps_dropped++;
        else begin
          dump_queue.push_back(corr_dump_data);
          dumps_pushed++;
          take_reference();
        end
      end
      if (loop_dq_full) saw_full = 1;
      // The queue and the one dump in the record writer
      if (dump_queue.size() > QueueDepth + 1)
        fail("more dumps held than the queue and writer take");

      if (loop_upd_wr) begin
        if (dump_queue.size() == 0) fail("loop update without a dump");
        else begin
          take_reference();
          updates++;
          if (!ref_result.update) fail("loop update from a dump that writes none");
          if (update_seen) fail("second loop update from one dump");
          if (loop_upd_ch !== dump_queue[0][DP_CH_LSB+:KAP_CH_W] ||
              loop_upd_data !== {dump_queue[0][DP_RUN_LSB+:8], ref_result.inc_new, ref_result.f_new})
          begin
            fail($sformatf(
                 "loop update: channel %0d %h, expected channel %0d %h",
                 loop_upd_ch,
                 loop_upd_data,
                 dump_queue[0][DP_CH_LSB+:KAP_CH_W],
                 {
                   dump_queue[0][DP_RUN_LSB+:8], ref_result.inc_new, ref_result.f_new
                 }
                 ));
          end
          update_seen = 1'b1;
        end
      end

      if (loop_rec_valid) begin
        if (dump_queue.size() == 0) fail("record beat without a dump");
        else begin
          take_reference();
          if (loop_rec_data !== record_beat(dump_queue[0], beat, ref_result)) begin
            fail($sformatf(
                 "record %0d beat %0d: %h expected %h",
                 records,
                 beat,
                 loop_rec_data,
                 record_beat(
                     dump_queue[0], beat, ref_result
                 )
                 ));
          end
          if (loop_rec_last !== (beat == Beats - 1)) fail("record last misplaced");
          beat++;
          if (beat == Beats) begin
            if (ref_result.update && !update_seen) fail("loop update missing");
            lock_records[0] += ref_result.carr_lock;
            lock_records[1] += ref_result.code_lock;
            lock_records[2] += ref_result.bit_sync;
            nav_records += ref_result.nav_valid;
            periods += ref_result.period_end;
            fll_steps += ref_result.fll_step;
            syncs += ref_result.sync_reached;
            beat = 0;
            ref_taken = 1'b0;
            update_seen = 1'b0;
            lock_status[lock_head_ch] = lock_head_status;
            lock_head_ch = -1;
            void'(dump_queue.pop_front());
            if (dump_queue.size() != 0) take_reference();
            records++;
            if (backlog_since >= 0 && int'(cycle - backlog_since) > dump_cycles_worst)
              dump_cycles_worst = int'(cycle - backlog_since);
            backlog_since = (dump_queue.size() != 0) ? cycle : -1;
          end
        end
      end

      corr_dump_valid <= 1'b0;
      if (dump_burst > 0) begin
        dump_burst--;
        corr_dump_valid <= 1'b1;
        corr_dump_data  <= dump_tracking ? tracking_dump() : random_dump();
      end else if (dump_enable && ($urandom_range(
              99
          ) < dump_percent) && (!loop_dq_full || $urandom_range(
              99
          ) < dump_overrun_percent)) begin
        corr_dump_valid <= 1'b1;
        corr_dump_data  <= dump_tracking ? tracking_dump() : random_dump();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arithmetic blocks on their own

  logic div_start = 1'b0;
  logic [KAP_LOOP_DIV_W-1:0] div_num = '0;
  logic [KAP_LOOP_DIV_W-1:0] div_den = '0;
  logic div_done;
  logic [KAP_LOOP_QUOT_W-1:0] div_quot;
  logic cordic_start = 1'b0;
  logic cordic_wide = 1'b0;
  logic [KAP_LOOP_CORDIC_W-1:0] cordic_x = '0;
  logic [KAP_LOOP_CORDIC_W-1:0] cordic_y = '0;
  logic cordic_done;
  logic [KAP_LOOP_ANGLE_W-1:0] cordic_angle;
  logic [KAP_LOOP_CORDIC_W-1:0] cordic_mag;

  kap_loop_div u_div (
      .clk_core      (clk),
      .rst_core_n    (rst_n),
      .loop_div_start(div_start),
      .loop_div_num  (div_num),
      .loop_div_den  (div_den),
      .loop_div_done (div_done),
      .loop_div_quot (div_quot)
  );

  kap_loop_cordic u_cordic (
      .clk_core         (clk),
      .rst_core_n       (rst_n),
      .loop_cordic_start(cordic_start),
      .loop_cordic_wide (cordic_wide),
      .loop_cordic_x    (cordic_x),
      .loop_cordic_y    (cordic_y),
      .loop_cordic_done (cordic_done),
      .loop_cordic_angle(cordic_angle),
      .loop_cordic_mag  (cordic_mag)
  );

  // Both blocks have done within a dump's budget
  localparam int BlockCycles = 100;

  task automatic divide(input longint n, input longint d);
    int waited = 0;
    logic [15:0] expected;
    @(posedge clk);
    div_num   <= KAP_LOOP_DIV_W'(n);
    div_den   <= KAP_LOOP_DIV_W'(d);
    div_start <= 1'b1;
    @(posedge clk);
    div_start <= 1'b0;
    while (!div_done && waited < BlockCycles) begin
      @(posedge clk);
      waited++;
    end
    // floor(n 2^16 / d) for n < d, 65,535 for n = d, 0 for d = 0
    expected = (d == 0) ? 16'd0 : (n == d) ? 16'hFFFF : 16'((n << 16) / d);
    if (!div_done) fail($sformatf("DIV(%0d, %0d): no done", n, d));
    else if (div_quot !== expected)
      fail($sformatf("DIV(%0d, %0d) = %0d, expected %0d", n, d, div_quot, expected));
  endtask

  task automatic angle(input longint x, input longint y, input bit wide);
    int waited = 0;
    logic [15:0] expected_angle;
    longint expected_mag;
    @(posedge clk);
    cordic_x <= KAP_LOOP_CORDIC_W'(x);
    cordic_y <= KAP_LOOP_CORDIC_W'(y);
    cordic_wide <= wide;
    cordic_start <= 1'b1;
    @(posedge clk);
    cordic_start <= 1'b0;
    cordic_x <= KAP_LOOP_CORDIC_W'($urandom);
    cordic_y <= KAP_LOOP_CORDIC_W'($urandom);
    while (!cordic_done && waited < BlockCycles) begin
      @(posedge clk);
      waited++;
    end
    loop_ref_pkg::cordic(x, y, wide, expected_angle, expected_mag);
    if (!cordic_done) fail($sformatf("ANGLE(%0d, %0d): no done", x, y));
    else if (cordic_angle !== expected_angle || cordic_mag !== KAP_LOOP_CORDIC_W'(expected_mag))
      fail($sformatf(
           "ANGLE/MAG(%0d, %0d, wide %0d) = %0d / %0d, expected %0d / %0d",
           x,
           y,
           wide,
           $signed(
               cordic_angle
           ),
           cordic_mag,
           $signed(
               expected_angle
           ),
           expected_mag
           ));
  endtask

  function automatic longint random_signed(input int bits);
    longint value = {$urandom, $urandom};
    int width = $urandom_range(bits);
    if (width == 0) return 0;
    value = value >>> (64 - width);
    return value;
  endfunction

  task automatic test_arithmetic();
    bit [15:0] example_angle;
    longint example_mag;
    $display("loop arithmetic: DIV and ANGLE/MAG against the specification");
    // Worked examples of the specification, for the reference itself
    loop_ref_pkg::cordic(3 << 20, 4 << 20, 1'b0, example_angle, example_mag);
    if ($signed(example_angle) != 9673 || example_mag != 8633766)
      fail("reference ANGLE/MAG(3 x 2^20, 4 x 2^20)");
    loop_ref_pkg::cordic(-(3 << 20), 4 << 20, 1'b0, example_angle, example_mag);
    if ($signed(example_angle) != -9673) fail("reference narrow ANGLE(-3 x 2^20, 4 x 2^20)");
    loop_ref_pkg::cordic(-(3 << 20), 4 << 20, 1'b1, example_angle, example_mag);
    if ($signed(example_angle) != 23095) fail("reference wide ANGLE(-3 x 2^20, 4 x 2^20)");
    if (loop_ref_pkg::divide(1, 3) != 21845) fail("reference DIV(1, 3)");
    if (loop_ref_pkg::log2_fixed(100) != 6803) fail("reference LOG(100)");

    divide(1, 3);
    divide(0, 0);
    divide(0, 5);
    divide(7, 7);
    divide(1, 1);
    divide((64'd1 << 40) - 1, (64'd1 << 40) - 1);
    divide((64'd1 << 40) - 2, (64'd1 << 40) - 1);
    divide(1, (64'd1 << 40) - 1);
    for (int i = 0; i < 400; i++) begin
      longint d = {$urandom, $urandom} >> (24 + $urandom_range(39));
      longint n = (d == 0) ? 0 : ({$urandom, $urandom} >> 24) % (d + 1);
      if ($urandom_range(9) == 0) n = d;
      divide(n, d);
    end

    angle(3 << 20, 4 << 20, 1'b0);
    angle(-(3 << 20), 4 << 20, 1'b0);
    angle(-(3 << 20), 4 << 20, 1'b1);
    angle(0, 0, 1'b0);
    angle(0, 0, 1'b1);
    angle(0, 1000, 1'b0);
    angle(0, -1000, 1'b1);
    angle(-1000, 0, 1'b0);
    angle(-1000, 0, 1'b1);
    angle(-(64'sd1 << 33), -(64'sd1 << 33), 1'b1);
    angle((64'sd1 << 33) - 1, -(64'sd1 << 33), 1'b0);
    for (int i = 0; i < 400; i++) begin
      angle(random_signed(34), random_signed(34), $urandom_range(1));
    end
  endtask

  // Tracking traffic: every record and update against the reference, and
  // the time of each dump against the 300 cycles of the specification
  task automatic test_tracking();
    int target = records + TRACKING_DUMPS;
    int records_before = records;
    int updates_before = updates;
    int dropped_before = dumps_dropped;
    $display("tracking dumps on %0d channels", Tracked);
    for (int c = 0; c < Tracked; c++) tr_started[c] = 1'b0;
    dump_tracking = 1'b1;
    while (records < target) begin
      int size = $urandom_range(1, 12);
      dump_burst = size;
      repeat (size * 200 + $urandom_range(2000)) @(posedge clk);
    end
    while (dump_queue.size() != 0) @(posedge clk);
    dump_tracking = 1'b0;
    $display(
        "records %0d, updates %0d, dropped %0d; carrier lock %0d, code lock %0d, bit sync %0d,",
        records - records_before, updates - updates_before, dumps_dropped - dropped_before,
        lock_records[0], lock_records[1], lock_records[2]);
    $display("navigation bits %0d, estimator periods %0d, FLL steps %0d, bit syncs reached %0d",
             nav_records, periods, fll_steps, syncs);
    $display("longest dump seen at the ports %0d cycles (limit %0d)", dump_cycles_worst,
             DumpCycleLimit);
    if (dump_cycles_worst > DumpCycleLimit)
      fail($sformatf("a dump took %0d cycles", dump_cycles_worst));
    if (updates == 0 || lock_records[0] == 0 || lock_records[1] == 0 || lock_records[2] == 0 ||
        nav_records == 0 || periods == 0 || fll_steps == 0)
      fail("tracking stimulus left a branch of the loop processor unexercised");
  endtask

  // Status reads at random channels, beyond CHANNELS as well
  always @(posedge clk) host_status_rd_ch <= KAP_CH_W'($urandom);

  // ---------------------------------------------------------------------------
  // Tests

  // Pending state for each row of the merge table on channel ch
  task automatic prepare(input int ch, input int row);
    bit   err;
    stg_t s;
    s = nominal_stg(0);
    land_mode[ch] = 0;
    // Bring the channel to idle and not pending
    if (m_pending[ch]) begin
      land_mode[ch] = 2;
      while (m_pending[ch]) @(posedge clk);
    end
    if (m_active[ch]) begin
      commit(ch, 4, s, err);
      land_mode[ch] = 2;
      while (m_pending[ch]) @(posedge clk);
    end
    if (row == 0) return;
    commit(ch, (row == 5) ? 3 : 2, s, err);
    if (row == 4 || row == 5) return;
    land_mode[ch] = 2;
    while (m_pending[ch]) @(posedge clk);
    land_mode[ch] = 0;
    if (!m_active[ch]) begin
      // A late landing leaves the channel idle, so start it again
      late_percent = 0;
      commit(ch, 2, s, err);
      land_mode[ch] = 2;
      while (m_pending[ch]) @(posedge clk);
      late_percent = 20;
    end
    if (row == 1) return;
    commit(ch, (row == 2) ? 0 : (row == 3) ? 1 : 4, s, err);
  endtask

  // Rows: none idle, none active, reconfigure, retune, start, start with
  // handoff, stop. Columns: the five kinds.
  localparam int TableRows = 7;
  int table_expect[TableRows][5] = '{
      '{Refuse, Refuse, Write, Write, Keep},
      '{Write, Write, Refuse, Refuse, Write},
      '{Write, Write, Refuse, Refuse, Write},
      '{Write, Write, Refuse, Refuse, Write},
      '{Refuse, Refuse, Write, Write, Cancel},
      '{Refuse, Refuse, Write, Write, Cancel},
      '{Refuse, Refuse, Refuse, Refuse, Keep}
  };

  task automatic test_merge_table();
    int ch = CHANNELS - 1;
    bit err;
    int cells = 0;
    $display("merge table on channel %0d", ch);
    for (int row = 0; row < TableRows; row++) begin
      for (int kind = 0; kind < 5; kind++) begin
        logic [7:0] seq_before;
        bit pending_before;
        stg_t s;
        prepare(ch, row);
        s = nominal_stg(0);
        s.chip = 10'd300;
        s.jump = (kind == 0);
        seq_before = m_seq[ch];
        pending_before = m_pending[ch];
        commit(ch, kind, s, err);
        if (c_outcome != table_expect[row][kind]) begin
          fail($sformatf(
               "table row %0d kind %0d: model outcome %0d, table %0d",
               row,
               kind,
               c_outcome,
               table_expect[row][kind]
               ));
        end
        if (err != (table_expect[row][kind] == Refuse)) begin
          fail($sformatf("table row %0d kind %0d: err %0b", row, kind, err));
        end
        repeat (2) @(posedge clk);
        case (table_expect[row][kind])
          Write: begin
            if (!loop_pending[ch] || m_seq[ch] != seq_before + 8'd1)
              fail($sformatf("table row %0d kind %0d: no new pending entry", row, kind));
          end
          Cancel: begin
            if (loop_pending[ch]) fail($sformatf("table row %0d: start not cancelled", row));
          end
          default: begin
            if (loop_pending[ch] != pending_before || m_seq[ch] != seq_before)
              fail($sformatf("table row %0d kind %0d: state changed", row, kind));
          end
        endcase
        cells++;
      end
    end
    $display("merge table: %0d cells", cells);
  endtask

  // A landing clears pending only with the recorded sequence number
  task automatic test_seq_clear();
    int   ch = 0;
    bit   err;
    stg_t s;
    s = nominal_stg(0);
    $display("sequence clear rule on channel %0d", ch);
    prepare(ch, 1);
    commit(ch, 0, s, err);
    if (err || !m_pending[ch]) fail("reconfigure not pending");
    land_mode[ch] = 3;
    while (land_mode[ch] != 0) @(posedge clk);
    repeat (Stages + 2) @(posedge clk);
    if (!loop_pending[ch]) fail("stale landing cleared pending");
    land_mode[ch] = 2;
    while (land_mode[ch] != 0) @(posedge clk);
    repeat (Stages + 2) @(posedge clk);
    if (loop_pending[ch]) fail("landing with the recorded sequence number left pending");

    // Replace a pending reconfigure: only the second sequence number clears
    commit(ch, 0, s, err);
    commit(ch, 1, s, err);
    if (err) fail("retune did not replace the reconfigure");
    land_mode[ch] = 2;
    while (m_pending[ch]) @(posedge clk);
    repeat (2) @(posedge clk);
    if (loop_pending[ch]) fail("replacing commit did not land");
  endtask

  // The set wins over a clear in the same cycle. The in-flight rule keeps
  // this from happening in the design, so the stand-in breaks the rule here.
  task automatic test_set_wins();
    int ch = 1 % CHANNELS;
    bit err;
    stg_t s;
    logic [7:0] old_seq;
    s = nominal_stg(0);
    $display("set against clear on channel %0d", ch);
    prepare(ch, 1);
    commit(ch, 1, s, err);
    old_seq = m_seq[ch];
    issue_percent = 0;
    repeat (Stages + 2) @(posedge clk);
    // Retune decided one cycle after the commit cycle, landing driven then
    @(posedge clk);
    host_commit_valid <= 1'b1;
    host_commit_ch <= KAP_CH_W'(ch);
    host_commit_kind <= KAP_KIND_RETUNE;
    host_stg <= pack_stg(s);
    c_busy = 1;
    c_ch = ch;
    c_kind = 1;
    c_stg = s;
    c_start = cycle + 1;
    c_seek_starts = seek_starts;
    @(negedge clk);
    inject_ch   = ch;
    inject_seq  = old_seq;
    inject_land = 1'b1;
    @(posedge clk);
    host_commit_valid <= 1'b0;
    while (c_busy) @(posedge clk);
    @(posedge clk);
    if (!loop_pending[ch]) fail("clear won over a set in the same cycle");
    issue_percent = 60;
    land_mode[ch] = 2;
    while (m_pending[ch]) @(posedge clk);
  endtask

  // Longest commit: start with handoff, seek at its budget, channel entering
  // flight as the decision becomes possible
  task automatic test_worst_latency();
    int   ch = 2 % CHANNELS;
    bit   err;
    stg_t s;
    $display("worst-case commit latency on channel %0d", ch);
    prepare(ch, 0);
    s = nominal_stg(0);
    s.t_start = 48'hFFFF_FFFF_FFF0;
    s.ho_ts = 48'd0;
    s.code_rate = 32'h1FFF_0000;
    s.code_ratio = 32'd0;
    seek_latency = SeekBudget;
    issue_percent = 0;
    force_ch = ch;
    force_on_seek_done = 1'b1;
    commit(ch, 3, s, err);
    if (err) fail("worst-case handoff refused");
    if (force_on_seek_done) fail("channel not put in flight at the end of the seek");
    $display("worst-case commit latency %0d cycles (limit %0d)", c_latency, CommitLimit);
    seek_latency = 40;
    issue_percent = 60;
    force_on_seek_done = 1'b0;
  endtask

  // Handoff and derived words at the edges of their ranges
  task automatic test_limits();
    int   ch = 3 % CHANNELS;
    bit   err;
    stg_t s;
    $display("limit checks on channel %0d", ch);
    prepare(ch, 0);
    s = nominal_stg(0);
    // Increment exactly at the lower limit, then one below
    s.carr_dopp = 0;
    s.code_rate = 32'h0100_0000;
    commit(ch, 2, s, err);
    if (err) fail("increment at the lower limit refused");
    s.code_rate = 32'h00FF_FFFF;
    commit(ch, 2, s, err);
    if (!err) fail("increment below the lower limit accepted");
    // Product pulls the increment below zero; a wrap would land in range
    s.code_rate  = 32'h0000_0010;
    s.carr_dopp  = 32'h8000_0000;
    s.code_ratio = 32'hFFFF_FFFF;
    commit(ch, 2, s, err);
    if (!err) fail("negative increment accepted");
    s.code_rate  = 32'hFFFF_FFFF;
    s.carr_dopp  = 32'h7FFF_FFFF;
    s.code_ratio = 32'hFFFF_FFFF;
    commit(ch, 2, s, err);
    if (!err) fail("increment above 2^32 accepted");
    // Upper limit
    s = nominal_stg(0);
    s.carr_dopp = 0;
    s.code_rate = 32'h1FFF_FFFF;
    commit(ch, 2, s, err);
    if (err) fail("increment just below the upper limit refused");
    s.code_rate = 32'h2000_0000;
    commit(ch, 2, s, err);
    if (!err) fail("increment at the upper limit accepted");
    // Start chips
    s = nominal_stg(0);
    s.chip = 10'd1022;
    commit(ch, 2, s, err);
    if (err) fail("start at chip 1022 refused");
    s.chip = 10'd1023;
    commit(ch, 2, s, err);
    if (!err) fail("start at chip 1023 accepted");
    // Handoff with T_start equal to T_s, and one before
    s = nominal_stg(0);
    s.t_start = s.ho_ts;
    commit(ch, 3, s, err);
    if (err) fail("handoff at T_s refused");
    s.t_start = s.ho_ts - 1;
    commit(ch, 3, s, err);
    if (!err) fail("handoff before T_s accepted");
    // Era
    s = nominal_stg(0);
    s.ho_era = sp_era + 4'd1;
    commit(ch, 3, s, err);
    if (!err) fail("handoff from another era accepted");
    if (HAS_GLONASS != 0) begin
      s = nominal_stg(1);
      s.chip = 10'd510;
      commit(ch, 2, s, err);
      if (err) fail("GLONASS start at chip 510 refused");
      s.chip = 10'd511;
      commit(ch, 2, s, err);
      if (!err) fail("GLONASS start at chip 511 accepted");
    end else begin
      s = nominal_stg(1);
      commit(ch, 2, s, err);
      if (!err) fail("GLONASS start accepted without GLONASS");
    end
    // Jumps: chip L-2 accepted, L-1 refused
    prepare(ch, 1);
    s = nominal_stg(0);
    s.jump = 1'b1;
    s.chip = 10'd1021;
    commit(ch, 0, s, err);
    if (err) fail("jump to chip 1021 refused");
    s.chip = 10'd1022;
    commit(ch, 0, s, err);
    if (!err) fail("jump to chip 1022 accepted");
    // Out of range channel and kind
    commit(CHANNELS % 64, 0, s, err);
    if (CHANNELS < 64 && !err) fail("commit to a channel past CHANNELS accepted");
    commit(ch, 5, s, err);
    if (!err) fail("kind 5 accepted");
    commit(ch, 7, s, err);
    if (!err) fail("kind 7 accepted");
  endtask

  task automatic test_random();
    $display("random commits: %0d", RANDOM_COMMITS);
    for (int c = 0; c < CHANNELS; c++) land_mode[c] = 1;
    for (int i = 0; i < RANDOM_COMMITS; i++) begin
      bit err;
      int ch = $urandom_range(CHANNELS - 1);
      int kind = $urandom_range(4);
      if ($urandom_range(49) == 0) kind = 5 + $urandom_range(2);
      if ($urandom_range(49) == 0) ch = $urandom_range(63);
      seek_latency = ($urandom_range(9) == 0) ? SeekBudget : 8 + $urandom_range(140);
      if ($urandom_range(99) == 0) sp_era <= sp_era + 4'd1;
      commit(ch, kind, random_stg(), err);
      repeat ($urandom_range(5)) @(posedge clk);
    end
  endtask

  task automatic test_dump_queue();
    $display("dump queue and records");
    dump_percent = 20;
    dump_enable  = 1'b1;
    repeat (3000) @(posedge clk);
    // Fill past the top, with some pushes offered while full
    dump_percent = 100;
    dump_overrun_percent = 50;
    repeat (2000) @(posedge clk);
    dump_enable = 1'b0;
    while (dump_queue.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!saw_full) fail("dump queue never reached full");
    $display("dumps pushed %0d, dropped at full %0d, records %0d", dumps_pushed, dumps_dropped,
             records);
    if (records != dumps_pushed) fail("records and accepted dumps differ");
  endtask

  initial begin
    rst_n = 1'b0;
    host_commit_valid = 1'b0;
    host_commit_ch = '0;
    host_commit_kind = '0;
    host_stg = '0;
    sp_era = 4'd3;
    corr_dump_valid = 1'b0;
    corr_dump_data = '0;
    host_status_rd_ch = '0;
    for (int c = 0; c < CHANNELS; c++) land_mode[c] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    test_merge_table();
    test_seq_clear();
    test_set_wins();
    test_worst_latency();
    test_limits();
    fork
      test_random();
      test_dump_queue();
    join
    test_arithmetic();
    test_tracking();

    // Reset in mid-traffic, then a commit in the first cycle after it
    dump_enable = 1'b1;
    repeat (37) @(posedge clk);
    rst_n <= 1'b0;
    dump_enable = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    c_busy = 0;
    for (int c = 0; c < CHANNELS; c++) land_mode[c] = 0;
    begin
      bit   err;
      stg_t s;
      s = nominal_stg(0);
      commit(0, 2, s, err);
      if (err) fail("start after reset refused");
      if (m_seq[0] != 8'd1) fail("first sequence number after reset is not 1");
    end
    repeat (50) @(posedge clk);

    $display("outcomes: write %0d, refuse %0d, keep %0d, cancel %0d", outcomes[Write],
             outcomes[Refuse], outcomes[Keep], outcomes[Cancel]);
    $display("accepted by kind: %0d %0d %0d %0d %0d", kind_accepts[0], kind_accepts[1],
             kind_accepts[2], kind_accepts[3], kind_accepts[4]);
    $display("landings %0d (late %0d), stale landings %0d, worst latency %0d", lands, late_lands,
             stale_lands, worst_latency);
    if (worst_latency > CommitLimit) fail("commit latency over the limit");
    if (errors == 0) $display("PASS tb_loop");
    else $error("FAIL tb_loop: %0d errors", errors);
    $finish;
  end

  initial begin
    #20_000_000;
    $error("FAIL tb_loop: time-out");
    $finish;
  end

endmodule
