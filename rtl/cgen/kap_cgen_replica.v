// Replica chips for acquisition, one sample per transfer and 2,048 samples per
// code period. A start turns the start sample s into chip floor(s*L/2048) and
// the remainder s*L mod 2048, and seeks there with its own seek engine. Each
// sample then adds L to the remainder, and a carry past 2,048 moves the window
// on by one chip. The wrap from sample 2,047 to 0 relies on the code repeating
// with period L, as codes from primitive polynomials do.
module kap_cgen_replica #(
    parameter HAS_GLONASS = 1
) (
    clk_core,
    rst_core_n,
    cgen_rep_start,
    cgen_rep_stop,
    cgen_rep_mode,
    cgen_rep_g1_poly,
    cgen_rep_g2_poly,
    cgen_rep_g1_init,
    cgen_rep_g2_init,
    cgen_rep_g1_mask,
    cgen_rep_g2_mask,
    cgen_rep_nz_g1_mask,
    cgen_rep_nz_g2_mask,
    cgen_rep_sample,
    cgen_rep_valid,
    cgen_rep_ready,
    cgen_rep_chip
);

  `include "kap_cgen.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire cgen_rep_start;
  input wire cgen_rep_stop;
  input wire cgen_rep_mode;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g1_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g2_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g1_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g2_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_g2_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_nz_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_rep_nz_g2_mask;
  input wire [KAP_CGEN_SAMPLE_W-1:0] cgen_rep_sample;
  output wire cgen_rep_valid;
  input wire cgen_rep_ready;
  output wire cgen_rep_chip;

  reg [KAP_CGEN_REP_STATE_W-1:0] rep_state;
  reg [KAP_CGEN_SAMPLE_W-1:0] remainder;

  // Request
  reg code_mode;
  reg [KAP_CGEN_REG_W-1:0] g1_poly;
  reg [KAP_CGEN_REG_W-1:0] g2_poly;
  reg [KAP_CGEN_REG_W-1:0] g1_init;
  reg [KAP_CGEN_REG_W-1:0] g2_init;
  reg [KAP_CGEN_REG_W-1:0] g1_mask;
  reg [KAP_CGEN_REG_W-1:0] g2_mask;
  reg [KAP_CGEN_REG_W-1:0] nz_g1_mask;
  reg [KAP_CGEN_REG_W-1:0] nz_g2_mask;
  reg [KAP_CGEN_SAMPLE_W-1:0] sample;
  reg [KAP_CGEN_PRODUCT_W-1:0] product;

  // Chips c, c+1, c+2, with the registers on chip c+3
  reg [KAP_CGEN_REP_WIN_W-1:0] win;
  reg [KAP_CGEN_REG_W-1:0] g1_state;
  reg [KAP_CGEN_REG_W-1:0] g2_state;

  wire glonass;
  wire [KAP_CGEN_PRODUCT_W-1:0] sample_wide;
  wire [KAP_CGEN_PRODUCT_W-1:0] product_next;
  wire [KAP_CGEN_SAMPLE_W-1:0] code_length;
  wire [KAP_CGEN_SAMPLE_W:0] remainder_sum;
  wire transfer;
  wire chip_carry;
  wire seek_start;
  wire seek_busy;
  wire seek_done;
  wire seek_load;
  wire [KAP_CGEN_REG_W-1:0] seek_g1_state;
  wire [KAP_CGEN_REG_W-1:0] seek_g2_state;
  wire [KAP_CGEN_WIN_W-1:0] seek_win;
  wire [KAP_CGEN_NWIN_W-1:0] unused_seek_nwin;
  wire unused_seek_chip;
  wire unused_nz_chip;
  wire next_chip;
  wire [KAP_CGEN_REG_W-1:0] g1_next;
  wire [KAP_CGEN_REG_W-1:0] g2_next;

  assign glonass = (HAS_GLONASS != 0) && (code_mode == KAP_CGEN_MODE_GLONASS);

  // s*L with L = 2^n - 1
  assign sample_wide = {{KAP_CGEN_CHIP_W{1'b0}}, sample};
  assign product_next = (glonass ? (sample_wide << (KAP_CGEN_REG_W - 1)) :
      (sample_wide << KAP_CGEN_REG_W)) - sample_wide;

  // Chip index of the next sample
  assign code_length = glonass ? {1'b0, KAP_CGEN_LEN_GLONASS} : {1'b0, KAP_CGEN_LEN_GOLD};
  assign remainder_sum = {1'b0, remainder} + {1'b0, code_length};
  assign transfer = (rep_state == KAP_CGEN_REP_RUN) && cgen_rep_ready;
  assign chip_carry = remainder_sum[KAP_CGEN_SAMPLE_W];

  assign seek_start = (rep_state == KAP_CGEN_REP_REQUEST) && !seek_busy;
  assign seek_load = (rep_state == KAP_CGEN_REP_WAIT) && seek_done;

  // A start restarts from any state and wins over a stop
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rep_state <= KAP_CGEN_REP_IDLE;
    end else if (cgen_rep_start) begin
      rep_state <= KAP_CGEN_REP_PRODUCT;
    end else if (cgen_rep_stop) begin
      rep_state <= KAP_CGEN_REP_IDLE;
    end else begin
      case (rep_state)
        KAP_CGEN_REP_PRODUCT: rep_state <= KAP_CGEN_REP_REQUEST;
        KAP_CGEN_REP_REQUEST: begin
          if (seek_start) begin
            rep_state <= KAP_CGEN_REP_WAIT;
          end
        end
        KAP_CGEN_REP_WAIT: begin
          if (seek_done) begin
            rep_state <= KAP_CGEN_REP_RUN;
          end
        end
        default: ;
      endcase
    end
  end

  // Request capture
  always @(posedge clk_core) begin
    if (cgen_rep_start) begin
      code_mode <= cgen_rep_mode;
      g1_poly <= cgen_rep_g1_poly;
      g2_poly <= cgen_rep_g2_poly;
      g1_init <= cgen_rep_g1_init;
      g2_init <= cgen_rep_g2_init;
      g1_mask <= cgen_rep_g1_mask;
      g2_mask <= cgen_rep_g2_mask;
      nz_g1_mask <= cgen_rep_nz_g1_mask;
      nz_g2_mask <= cgen_rep_nz_g2_mask;
      sample <= cgen_rep_sample;
    end
    if (rep_state == KAP_CGEN_REP_PRODUCT) begin
      product <= product_next;
    end
  end

  kap_cgen_seek #(
      .HAS_GLONASS(HAS_GLONASS)
  ) u_seek (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cgen_seek_start(seek_start),
      .cgen_seek_mode(code_mode),
      .cgen_seek_g1_poly(g1_poly),
      .cgen_seek_g2_poly(g2_poly),
      .cgen_seek_g1_init(g1_init),
      .cgen_seek_g2_init(g2_init),
      .cgen_seek_g1_mask(g1_mask),
      .cgen_seek_g2_mask(g2_mask),
      .cgen_seek_nz_g1_mask(nz_g1_mask),
      .cgen_seek_nz_g2_mask(nz_g2_mask),
      .cgen_seek_chip(product[KAP_CGEN_PRODUCT_W-1:KAP_CGEN_SAMPLE_W]),
      .cgen_seek_busy(seek_busy),
      .cgen_seek_done(seek_done),
      .cgen_seek_g1_state(seek_g1_state),
      .cgen_seek_g2_state(seek_g2_state),
      .cgen_seek_win(seek_win),
      .cgen_seek_nwin(unused_seek_nwin)
  );

  kap_cgen_lfsr #(
      .HAS_GLONASS(HAS_GLONASS)
  ) u_lfsr (
      .cgen_mode(code_mode),
      .cgen_g1_poly(g1_poly),
      .cgen_g2_poly(g2_poly),
      .cgen_g1_mask(g1_mask),
      .cgen_g2_mask(g2_mask),
      .cgen_nz_g1_mask({KAP_CGEN_REG_W{1'b0}}),
      .cgen_nz_g2_mask({KAP_CGEN_REG_W{1'b0}}),
      .cgen_g1_state(g1_state),
      .cgen_g2_state(g2_state),
      .cgen_chip(next_chip),
      .cgen_nz_chip(unused_nz_chip),
      .cgen_g1_next(g1_next),
      .cgen_g2_next(g2_next)
  );

  // Stream
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      remainder <= {KAP_CGEN_SAMPLE_W{1'b0}};
      win <= {KAP_CGEN_REP_WIN_W{1'b0}};
      g1_state <= {KAP_CGEN_REG_W{1'b0}};
      g2_state <= {KAP_CGEN_REG_W{1'b0}};
    end else if (seek_start) begin
      remainder <= product[KAP_CGEN_SAMPLE_W-1:0];
    end else if (seek_load) begin
      win <= seek_win[KAP_CGEN_WIN_W-1:1];
      g1_state <= seek_g1_state;
      g2_state <= seek_g2_state;
    end else if (transfer) begin
      remainder <= remainder_sum[KAP_CGEN_SAMPLE_W-1:0];
      if (chip_carry) begin
        win <= {next_chip, win[KAP_CGEN_REP_WIN_W-1:1]};
        g1_state <= g1_next;
        g2_state <= g2_next;
      end
    end
  end

  // Chip c-1 of the seek window is not needed
  assign unused_seek_chip = seek_win[0];

  assign cgen_rep_valid = (rep_state == KAP_CGEN_REP_RUN);
  assign cgen_rep_chip = win[0];

endmodule
