// Seek of the code generator to a prompt chip j. A request first builds the
// 8-step jump matrix of each register by stepping the ten unit vectors, one
// step a cycle for eight cycles, while the state takes the first k mod 8 of the
// k steps to chip j-1. The jump is then applied once a cycle, and four single
// steps fill the chip window, which leaves the state three chips ahead of j.
module kap_cgen_seek #(
    parameter HAS_GLONASS = 1
) (
    clk_core,
    rst_core_n,
    cgen_seek_start,
    cgen_seek_mode,
    cgen_seek_g1_poly,
    cgen_seek_g2_poly,
    cgen_seek_g1_init,
    cgen_seek_g2_init,
    cgen_seek_g1_mask,
    cgen_seek_g2_mask,
    cgen_seek_nz_g1_mask,
    cgen_seek_nz_g2_mask,
    cgen_seek_chip,
    cgen_seek_busy,
    cgen_seek_done,
    cgen_seek_g1_state,
    cgen_seek_g2_state,
    cgen_seek_win,
    cgen_seek_nwin
);

  `include "kap_cgen.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire cgen_seek_start;
  input wire cgen_seek_mode;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g1_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g2_poly;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g1_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g2_init;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_g2_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_nz_g1_mask;
  input wire [KAP_CGEN_REG_W-1:0] cgen_seek_nz_g2_mask;
  input wire [KAP_CGEN_CHIP_W-1:0] cgen_seek_chip;
  output wire cgen_seek_busy;
  output wire cgen_seek_done;
  output wire [KAP_CGEN_REG_W-1:0] cgen_seek_g1_state;
  output wire [KAP_CGEN_REG_W-1:0] cgen_seek_g2_state;
  output wire [KAP_CGEN_WIN_W-1:0] cgen_seek_win;
  output wire [KAP_CGEN_NWIN_W-1:0] cgen_seek_nwin;

  // Control
  reg [KAP_CGEN_SEEK_STATE_W-1:0] seek_state;
  reg [KAP_CGEN_COUNT_W-1:0] count;
  reg [KAP_CGEN_JUMP_W-1:0] residual;
  reg [KAP_CGEN_JUMPS_W-1:0] jumps;
  reg done;

  // Request
  reg code_mode;
  reg [KAP_CGEN_REG_W-1:0] g1_poly;
  reg [KAP_CGEN_REG_W-1:0] g2_poly;
  reg [KAP_CGEN_REG_W-1:0] g1_mask;
  reg [KAP_CGEN_REG_W-1:0] g2_mask;
  reg [KAP_CGEN_REG_W-1:0] nz_g1_mask;
  reg [KAP_CGEN_REG_W-1:0] nz_g2_mask;

  // Jump matrices, column c at [c*W +: W]
  reg [KAP_CGEN_MATRIX_W-1:0] g1_matrix;
  reg [KAP_CGEN_MATRIX_W-1:0] g2_matrix;
  wire [KAP_CGEN_MATRIX_W-1:0] g1_matrix_step;
  wire [KAP_CGEN_MATRIX_W-1:0] g2_matrix_step;
  wire [KAP_CGEN_MATRIX_W-1:0] identity;

  // Result
  reg [KAP_CGEN_REG_W-1:0] g1_state;
  reg [KAP_CGEN_REG_W-1:0] g2_state;
  reg [KAP_CGEN_WIN_W-1:0] win;
  reg [KAP_CGEN_NWIN_W-1:0] nwin;
  wire [KAP_CGEN_REG_W-1:0] g1_jump;
  wire [KAP_CGEN_REG_W-1:0] g2_jump;
  wire [KAP_CGEN_REG_W-1:0] g1_step;
  wire [KAP_CGEN_REG_W-1:0] g2_step;
  wire [KAP_CGEN_WIN_W-1:0] win_step;
  wire [KAP_CGEN_NWIN_W-1:0] nwin_step;

  wire start_accept;
  wire glonass_request;
  wire [KAP_CGEN_CHIP_W-1:0] last_chip;
  wire [KAP_CGEN_CHIP_W-1:0] distance;
  wire step_enable;
  wire [KAP_CGEN_REG_W-1:0] unused_column_chip;
  wire [KAP_CGEN_REG_W-1:0] unused_column_nz_chip;

  // Distance to chip j-1, wrapping to the last chip for j = 0
  assign start_accept = cgen_seek_start && (seek_state == KAP_CGEN_SEEK_IDLE);
  assign glonass_request = (HAS_GLONASS != 0) && (cgen_seek_mode == KAP_CGEN_MODE_GLONASS);
  assign last_chip = glonass_request ? KAP_CGEN_LAST_GLONASS : KAP_CGEN_LAST_GOLD;
  assign distance = (cgen_seek_chip == {KAP_CGEN_CHIP_W{1'b0}}) ? last_chip :
      cgen_seek_chip - {{(KAP_CGEN_CHIP_W - 1) {1'b0}}, 1'b1};

  assign step_enable = ((seek_state == KAP_CGEN_SEEK_SETUP) && (count < residual)) ||
      (seek_state == KAP_CGEN_SEEK_WINDOW);

  // Sequencing
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      seek_state <= KAP_CGEN_SEEK_IDLE;
      count <= {KAP_CGEN_COUNT_W{1'b0}};
      residual <= {KAP_CGEN_JUMP_W{1'b0}};
      jumps <= {KAP_CGEN_JUMPS_W{1'b0}};
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (seek_state)
        KAP_CGEN_SEEK_IDLE: begin
          if (cgen_seek_start) begin
            seek_state <= KAP_CGEN_SEEK_SETUP;
            count <= {KAP_CGEN_COUNT_W{1'b0}};
            residual <= distance[KAP_CGEN_JUMP_W-1:0];
            jumps <= distance[KAP_CGEN_CHIP_W-1:KAP_CGEN_JUMP_W];
          end
        end
        KAP_CGEN_SEEK_SETUP: begin
          count <= count + 1'b1;
          if (count == KAP_CGEN_SETUP_LAST) begin
            if (jumps == {KAP_CGEN_JUMPS_W{1'b0}}) begin
              seek_state <= KAP_CGEN_SEEK_WINDOW;
            end else begin
              seek_state <= KAP_CGEN_SEEK_JUMP;
            end
          end
        end
        KAP_CGEN_SEEK_JUMP: begin
          jumps <= jumps - 1'b1;
          if (jumps == {{(KAP_CGEN_JUMPS_W - 1) {1'b0}}, 1'b1}) begin
            seek_state <= KAP_CGEN_SEEK_WINDOW;
          end
        end
        default: begin
          count <= count + 1'b1;
          if (count == KAP_CGEN_WINDOW_LAST) begin
            seek_state <= KAP_CGEN_SEEK_IDLE;
            done <= 1'b1;
          end
        end
      endcase
    end
  end

  // Request capture and matrix build
  always @(posedge clk_core) begin
    if (start_accept) begin
      code_mode <= cgen_seek_mode;
      g1_poly <= cgen_seek_g1_poly;
      g2_poly <= cgen_seek_g2_poly;
      g1_mask <= cgen_seek_g1_mask;
      g2_mask <= cgen_seek_g2_mask;
      nz_g1_mask <= cgen_seek_nz_g1_mask;
      nz_g2_mask <= cgen_seek_nz_g2_mask;
      g1_matrix <= identity;
      g2_matrix <= identity;
    end else if (seek_state == KAP_CGEN_SEEK_SETUP) begin
      g1_matrix <= g1_matrix_step;
      g2_matrix <= g2_matrix_step;
    end
  end

  genvar col;
  genvar row;
  generate
    for (col = 0; col < KAP_CGEN_REG_W; col = col + 1) begin : g_column
      for (row = 0; row < KAP_CGEN_REG_W; row = row + 1) begin : g_unit
        assign identity[col*KAP_CGEN_REG_W+row] = (col == row) ? 1'b1 : 1'b0;
      end

      // Column c of M^t is M^t applied to unit vector c
      kap_cgen_lfsr #(
          .HAS_GLONASS(HAS_GLONASS)
      ) u_column_step (
          .cgen_mode(code_mode),
          .cgen_g1_poly(g1_poly),
          .cgen_g2_poly(g2_poly),
          .cgen_g1_mask({KAP_CGEN_REG_W{1'b0}}),
          .cgen_g2_mask({KAP_CGEN_REG_W{1'b0}}),
          .cgen_nz_g1_mask({KAP_CGEN_REG_W{1'b0}}),
          .cgen_nz_g2_mask({KAP_CGEN_REG_W{1'b0}}),
          .cgen_g1_state(g1_matrix[col*KAP_CGEN_REG_W+:KAP_CGEN_REG_W]),
          .cgen_g2_state(g2_matrix[col*KAP_CGEN_REG_W+:KAP_CGEN_REG_W]),
          .cgen_chip(unused_column_chip[col]),
          .cgen_nz_chip(unused_column_nz_chip[col]),
          .cgen_g1_next(g1_matrix_step[col*KAP_CGEN_REG_W+:KAP_CGEN_REG_W]),
          .cgen_g2_next(g2_matrix_step[col*KAP_CGEN_REG_W+:KAP_CGEN_REG_W])
      );
    end

    // Jump, one parity per output bit
    for (row = 0; row < KAP_CGEN_REG_W; row = row + 1) begin : g_row
      wire [KAP_CGEN_REG_W-1:0] g1_row;
      wire [KAP_CGEN_REG_W-1:0] g2_row;
      for (col = 0; col < KAP_CGEN_REG_W; col = col + 1) begin : g_entry
        assign g1_row[col] = g1_matrix[col*KAP_CGEN_REG_W+row];
        assign g2_row[col] = g2_matrix[col*KAP_CGEN_REG_W+row];
      end
      assign g1_jump[row] = ^(g1_row & g1_state);
      assign g2_jump[row] = ^(g2_row & g2_state);
    end
  endgenerate

  // Single steps
  kap_cgen_advance #(
      .HAS_GLONASS(HAS_GLONASS)
  ) u_advance (
      .cgen_mode(code_mode),
      .cgen_g1_poly(g1_poly),
      .cgen_g2_poly(g2_poly),
      .cgen_g1_mask(g1_mask),
      .cgen_g2_mask(g2_mask),
      .cgen_nz_g1_mask(nz_g1_mask),
      .cgen_nz_g2_mask(nz_g2_mask),
      .cgen_g1_state(g1_state),
      .cgen_g2_state(g2_state),
      .cgen_win(win),
      .cgen_nwin(nwin),
      .cgen_advance(step_enable),
      .cgen_g1_next(g1_step),
      .cgen_g2_next(g2_step),
      .cgen_win_next(win_step),
      .cgen_nwin_next(nwin_step)
  );

  // Result registers
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      g1_state <= {KAP_CGEN_REG_W{1'b0}};
      g2_state <= {KAP_CGEN_REG_W{1'b0}};
      win <= {KAP_CGEN_WIN_W{1'b0}};
      nwin <= {KAP_CGEN_NWIN_W{1'b0}};
    end else if (start_accept) begin
      g1_state <= cgen_seek_g1_init;
      g2_state <= cgen_seek_g2_init;
    end else if (seek_state == KAP_CGEN_SEEK_JUMP) begin
      g1_state <= g1_jump;
      g2_state <= g2_jump;
    end else begin
      g1_state <= g1_step;
      g2_state <= g2_step;
      win <= win_step;
      nwin <= nwin_step;
    end
  end

  assign cgen_seek_busy = (seek_state != KAP_CGEN_SEEK_IDLE);
  assign cgen_seek_done = done;
  assign cgen_seek_g1_state = g1_state;
  assign cgen_seek_g2_state = g2_state;
  assign cgen_seek_win = win;
  assign cgen_seek_nwin = nwin;

endmodule
