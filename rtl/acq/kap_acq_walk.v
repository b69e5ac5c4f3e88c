// Walks the frames of a request in search order: codes in ascending entry
// number, bin_count in ascending order, non-coherent milliseconds inside each bin.
// The sequencer runs one walker for posting to the front end, one for issuing
// frames and one, with a single frame per code, for the code FFTs.
module kap_acq_walk (
    clk_core,
    rst_core_n,
    acq_init,
    acq_codes,
    acq_bins,
    acq_noncoh,
    acq_bin_start,
    acq_bin_step,
    acq_step,
    acq_valid,
    acq_code,
    acq_bin,
    acq_ms,
    acq_word,
    acq_first_ms,
    acq_last_ms,
    acq_first_bin,
    acq_last_bin,
    acq_ordinal
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_W = ACQ_PHASE_W / 2;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_init;
  input wire [ACQ_CODES-1:0] acq_codes;
  input wire [ACQ_BIN_W-1:0] acq_bins;
  input wire [ACQ_MS_W-1:0] acq_noncoh;
  input wire [ACQ_PHASE_W-1:0] acq_bin_start;
  input wire [ACQ_PHASE_W-1:0] acq_bin_step;
  input wire acq_step;
  output wire acq_valid;
  output wire [ACQ_CODE_W-1:0] acq_code;
  output wire [ACQ_CODE_W-1:0] acq_bin;
  output wire [ACQ_MS_W-1:0] acq_ms;
  output wire [ACQ_PHASE_W-1:0] acq_word;
  output wire acq_first_ms;
  output wire acq_last_ms;
  output wire acq_first_bin;
  output wire acq_last_bin;
  output wire acq_ordinal;

  reg [ACQ_CODES-1:0] remaining;
  reg [ACQ_CODE_W-1:0] bin;
  reg [ACQ_MS_W-1:0] ms;
  reg [ACQ_PHASE_W-1:0] word;
  reg [ACQ_BIN_W-1:0] bin_count;
  reg [ACQ_MS_W-1:0] noncoh;
  reg [ACQ_PHASE_W-1:0] bin_start;
  reg [ACQ_PHASE_W-1:0] bin_step;
  reg ordinal;

  // Next bin's word, with both choices of its high half
  reg [HALF_W:0] next_low;
  reg [HALF_W-1:0] next_high;
  reg [HALF_W-1:0] next_high_carry;

  wire [ACQ_CODE_W-1:0] code;
  wire [ACQ_CODES-1:0] code_bit;
  wire [ACQ_BIN_W-1:0] bin_wide;
  wire [ACQ_BIN_W-1:0] bin_last;
  wire advance;
  wire restart;
  wire [ACQ_PHASE_W-1:0] word_next;
  wire [3*HALF_W:0] init_halves;
  wire [3*HALF_W:0] restart_halves;
  wire [3*HALF_W:0] advance_halves;

  assign code = lowest(remaining);
  assign code_bit = {{(ACQ_CODES - 1) {1'b0}}, 1'b1} << code;
  assign bin_wide = {1'b0, bin};
  assign bin_last = bin_count - 1'b1;

  assign acq_valid = (remaining != {ACQ_CODES{1'b0}});
  assign acq_code = code;
  assign acq_bin = bin;
  assign acq_ms = ms;
  assign acq_word = word;
  assign acq_first_ms = (ms == {ACQ_MS_W{1'b0}});
  assign acq_last_ms = (ms == noncoh - 1'b1);
  assign acq_first_bin = (bin == {ACQ_CODE_W{1'b0}});
  assign acq_last_bin = (bin_wide == bin_last);
  assign acq_ordinal = ordinal;

  // The 32-bit word + bin_step is not added in the cycle of a step. The halves
  // of the next word are kept ready instead, and each change of word or step
  // adds 16-bit halves only. All three sums are formed from registers, so the
  // step, which comes late, only picks one.
  assign advance = acq_step && acq_valid && acq_last_ms && !acq_last_bin;
  assign restart = acq_step && acq_valid && acq_last_ms && acq_last_bin;
  assign word_next = {next_low[HALF_W] ? next_high_carry : next_high, next_low[HALF_W-1:0]};
  assign init_halves = next_halves(acq_bin_start, acq_bin_step);
  assign restart_halves = next_halves(bin_start, bin_step);
  assign advance_halves = next_halves(word_next, bin_step);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      next_low <= {(HALF_W + 1) {1'b0}};
      next_high <= {HALF_W{1'b0}};
      next_high_carry <= {{(HALF_W - 1) {1'b0}}, 1'b1};
    end else if (acq_init) begin
      {next_high_carry, next_high, next_low} <= init_halves;
    end else if (restart) begin
      {next_high_carry, next_high, next_low} <= restart_halves;
    end else if (advance) begin
      {next_high_carry, next_high, next_low} <= advance_halves;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      remaining <= {ACQ_CODES{1'b0}};
      bin <= {ACQ_CODE_W{1'b0}};
      ms <= {ACQ_MS_W{1'b0}};
      word <= {ACQ_PHASE_W{1'b0}};
      bin_count <= {ACQ_BIN_W{1'b0}};
      noncoh <= {ACQ_MS_W{1'b0}};
      bin_start <= {ACQ_PHASE_W{1'b0}};
      bin_step <= {ACQ_PHASE_W{1'b0}};
      ordinal <= 1'b0;
    end else if (acq_init) begin
      remaining <= acq_codes;
      bin <= {ACQ_CODE_W{1'b0}};
      ms <= {ACQ_MS_W{1'b0}};
      word <= acq_bin_start;
      bin_count <= acq_bins;
      noncoh <= acq_noncoh;
      bin_start <= acq_bin_start;
      bin_step <= acq_bin_step;
      ordinal <= 1'b0;
    end else if (acq_step && acq_valid) begin
      if (acq_last_ms) begin
        ms <= {ACQ_MS_W{1'b0}};
        if (acq_last_bin) begin
          bin <= {ACQ_CODE_W{1'b0}};
          word <= bin_start;
          remaining <= remaining & ~code_bit;
          ordinal <= !ordinal;
        end else begin
          bin  <= bin + 1'b1;
          word <= word_next;
        end
      end else begin
        ms <= ms + 1'b1;
      end
    end
  end

  // High half plus one, high half, and low half with its carry of word + step
  function [3*HALF_W:0] next_halves;
    input [ACQ_PHASE_W-1:0] base;
    input [ACQ_PHASE_W-1:0] step;
    begin
      next_halves = {
        base[ACQ_PHASE_W-1:HALF_W] + step[ACQ_PHASE_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, 1'b1},
        base[ACQ_PHASE_W-1:HALF_W] + step[ACQ_PHASE_W-1:HALF_W],
        {1'b0, base[HALF_W-1:0]} + {1'b0, step[HALF_W-1:0]}
      };
    end
  endfunction

  // Lowest set bit
  function [ACQ_CODE_W-1:0] lowest;
    input [ACQ_CODES-1:0] mask;
    integer k;
    begin
      lowest = {ACQ_CODE_W{1'b0}};
      for (k = ACQ_CODES - 1; k >= 0; k = k - 1) begin
        if (mask[k]) begin
          lowest = k[ACQ_CODE_W-1:0];
        end
      end
    end
  endfunction

endmodule
