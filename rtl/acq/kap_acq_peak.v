// Peak and second peak of one 2,048-value stream, in index order. The second
// peak excludes a circular window of +-2 around the peak. When a new peak
// appears, the best value left of its window comes from a running maximum that
// lags the stream by three; two more running maxima, starting at index 1 and
// 2, cover peaks at 2,046 and 2,047, whose windows wrap onto 0 and 1. Each
// value is compared a cycle early, while it is still at the input, with what
// the peak and the second peak will be when it arrives. acq_value matters only
// in cycles with acq_valid set.
module kap_acq_peak (
    clk_core,
    rst_core_n,
    acq_valid,
    acq_index,
    acq_first,
    acq_last,
    acq_wrap1,
    acq_low,
    acq_left,
    acq_value,
    acq_done,
    acq_peak,
    acq_peak_index,
    acq_second
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */


  input wire clk_core;
  input wire rst_core_n;
  input wire acq_valid;
  input wire [ACQ_IDX_W-1:0] acq_index;
  input wire acq_first;
  input wire acq_last;
  input wire acq_wrap1;
  input wire acq_low;
  input wire [2:0] acq_left;
  input wire [ACQ_MAG_W-1:0] acq_value;
  output wire acq_done;
  output wire [ACQ_MAG_W-1:0] acq_peak;
  output wire [ACQ_IDX_W-1:0] acq_peak_index;
  output wire [ACQ_MAG_W-1:0] acq_second;

  // Input stage
  reg in_valid;
  reg [ACQ_IDX_W-1:0] in_index;
  reg [ACQ_MAG_W-1:0] in_value;
  reg in_first;
  reg in_last;
  reg in_wrap1;
  reg in_low;
  reg [2:0] in_left;

  // Tracker
  reg [ACQ_MAG_W-1:0] lag1;
  reg [ACQ_MAG_W-1:0] lag2;
  reg [ACQ_MAG_W-1:0] left_from0;
  reg [ACQ_MAG_W-1:0] left_from1;
  reg [ACQ_MAG_W-1:0] left_from2;
  reg [ACQ_MAG_W-1:0] peak;
  reg [ACQ_IDX_W-1:0] peak_index;
  reg [ACQ_MAG_W-1:0] second;
  reg peak_back1;
  reg peak_back2;
  reg peak_at0;
  reg peak_at01;
  reg final_valid;

  // Comparisons of in_value, made a cycle ahead
  reg new_peak;
  reg above_second;

  wire peak_moves;
  wire take_value;
  wire next_above_peak;
  wire next_above_second;
  wire value_above_in;
  wire value_above_peak;
  wire value_above_second;
  wire value_above_left0;
  wire value_above_left1;
  wire value_above_left2;
  wire value_above_left;
  wire value_above_zero;
  wire near;
  wire wrapped;
  wire outside;
  wire [ACQ_MAG_W-1:0] left_best;
  wire [ACQ_MAG_W-1:0] second_next;

  // The sums and the index also drive the buffer RAMs, so the tracker takes its
  // own copies. Index 0, 2,046 and 2,047 and the window limits arrive decoded.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= acq_valid;
    end
  end

  always @(posedge clk_core) begin
    in_index <= acq_index;
    in_value <= acq_value;
    in_first <= acq_first;
    in_last  <= acq_last;
    in_wrap1 <= acq_wrap1;
    in_low   <= acq_low;
    in_left  <= acq_left;
    new_peak <= acq_first || next_above_peak;
    above_second <= next_above_second;
  end

  // The window test uses flags of where the peak was set, not its index
  assign near = peak_back1 || peak_back2;
  assign wrapped = (in_wrap1 && peak_at0) || (in_last && peak_at01);
  assign outside = !near && !wrapped;
  assign take_value = outside && above_second;
  assign left_best = in_last ? left_from2 : (in_wrap1 ? left_from1 : left_from0);
  assign second_next = new_peak ? (in_first ? {ACQ_MAG_W{1'b0}} : left_best) :
      (take_value ? in_value : second);

  // The incoming value against each thing the peak or the second peak can
  // become this cycle
  assign value_above_in = acq_value > in_value;
  assign value_above_peak = acq_value > peak;
  assign value_above_second = acq_value > second;
  assign value_above_left0 = acq_value > left_from0;
  assign value_above_left1 = acq_value > left_from1;
  assign value_above_left2 = acq_value > left_from2;
  assign value_above_zero = |acq_value;
  assign value_above_left = in_last ? value_above_left2 :
      (in_wrap1 ? value_above_left1 : value_above_left0);

  assign peak_moves = in_valid && new_peak;
  assign next_above_peak = peak_moves ? value_above_in : value_above_peak;
  assign next_above_second = !in_valid ? value_above_second :
      new_peak ? (in_first ? value_above_zero : value_above_left) :
      (take_value ? value_above_in : value_above_second);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      lag1 <= {ACQ_MAG_W{1'b0}};
      lag2 <= {ACQ_MAG_W{1'b0}};
      left_from0 <= {ACQ_MAG_W{1'b0}};
      left_from1 <= {ACQ_MAG_W{1'b0}};
      left_from2 <= {ACQ_MAG_W{1'b0}};
      peak <= {ACQ_MAG_W{1'b0}};
      peak_index <= {ACQ_IDX_W{1'b0}};
      second <= {ACQ_MAG_W{1'b0}};
      peak_back1 <= 1'b0;
      peak_back2 <= 1'b0;
      peak_at0 <= 1'b0;
      peak_at01 <= 1'b0;
      final_valid <= 1'b0;
    end else begin
      final_valid <= in_valid && in_last;
      if (in_valid) begin
        lag1   <= in_value;
        lag2   <= lag1;
        second <= second_next;
        if (new_peak) begin
          peak <= in_value;
          peak_index <= in_index;
        end

        // Peak set one or two values back, or at index 0 or 1
        peak_back1 <= new_peak;
        peak_back2 <= peak_back1;
        if (new_peak) begin
          peak_at0  <= in_first;
          peak_at01 <= in_low;
        end

        // Running maxima of indices up to this one minus 2
        if (in_first) begin
          left_from0 <= {ACQ_MAG_W{1'b0}};
          left_from1 <= {ACQ_MAG_W{1'b0}};
          left_from2 <= {ACQ_MAG_W{1'b0}};
        end else begin
          if (in_left[0] && (lag2 > left_from0)) begin
            left_from0 <= lag2;
          end
          if (in_left[1] && (lag2 > left_from1)) begin
            left_from1 <= lag2;
          end
          if (in_left[2] && (lag2 > left_from2)) begin
            left_from2 <= lag2;
          end
        end
      end
    end
  end

  // Result of the stream, held until the next stream's first value
  assign acq_done = final_valid;
  assign acq_peak = peak;
  assign acq_peak_index = peak_index;
  assign acq_second = second;

endmodule
