// Peak and second peak of one 2,048-value stream, in index order. The second
// peak excludes a circular window of +-2 around the peak. When a new peak
// appears, the best value left of its window comes from a running maximum that
// lags the stream by three; two more running maxima, starting at index 1 and
// 2, cover peaks at 2,046 and 2,047, whose windows wrap onto 0 and 1.
module kap_acq_peak (
    clk_core,
    rst_core_n,
    acq_valid,
    acq_index,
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

  localparam [ACQ_IDX_W-1:0] INDEX_LAST = 11'd2047;
  localparam [ACQ_IDX_W-1:0] INDEX_WRAP1 = 11'd2046;
  localparam [ACQ_IDX_W-1:0] DIST_MIN = 11'd3;
  localparam [ACQ_IDX_W-1:0] DIST_MAX = 11'd2045;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_valid;
  input wire [ACQ_IDX_W-1:0] acq_index;
  input wire [ACQ_MAG_W-1:0] acq_value;
  output reg acq_done;
  output reg [ACQ_MAG_W-1:0] acq_peak;
  output reg [ACQ_IDX_W-1:0] acq_peak_index;
  output reg [ACQ_MAG_W-1:0] acq_second;

  reg [ACQ_MAG_W-1:0] lag1;
  reg [ACQ_MAG_W-1:0] lag2;
  reg [ACQ_MAG_W-1:0] left_from0;
  reg [ACQ_MAG_W-1:0] left_from1;
  reg [ACQ_MAG_W-1:0] left_from2;
  reg [ACQ_MAG_W-1:0] peak;
  reg [ACQ_IDX_W-1:0] peak_index;
  reg [ACQ_MAG_W-1:0] second;
  reg final_valid;

  wire first;
  wire new_peak;
  wire [ACQ_IDX_W-1:0] distance;
  wire outside;
  wire [ACQ_MAG_W-1:0] left_best;
  wire [ACQ_MAG_W-1:0] peak_next;
  wire [ACQ_IDX_W-1:0] peak_index_next;
  wire [ACQ_MAG_W-1:0] second_next;

  assign first = (acq_index == {ACQ_IDX_W{1'b0}});
  assign new_peak = first || (acq_value > peak);
  assign distance = acq_index - peak_index;
  assign outside = (distance >= DIST_MIN) && (distance <= DIST_MAX);
  assign left_best = (acq_index == INDEX_LAST) ? left_from2 :
      (acq_index == INDEX_WRAP1) ? left_from1 : left_from0;
  assign peak_next = new_peak ? acq_value : peak;
  assign peak_index_next = new_peak ? acq_index : peak_index;
  assign second_next = new_peak ? (first ? {ACQ_MAG_W{1'b0}} : left_best) :
      ((outside && (acq_value > second)) ? acq_value : second);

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
      final_valid <= 1'b0;
    end else begin
      final_valid <= acq_valid && (acq_index == INDEX_LAST);
      if (acq_valid) begin
        lag1 <= acq_value;
        lag2 <= lag1;
        peak <= peak_next;
        peak_index <= peak_index_next;
        second <= second_next;

        // Running maxima of indices up to this one minus 2
        if (first) begin
          left_from0 <= {ACQ_MAG_W{1'b0}};
          left_from1 <= {ACQ_MAG_W{1'b0}};
          left_from2 <= {ACQ_MAG_W{1'b0}};
        end else begin
          if ((acq_index >= 11'd2) && (lag2 > left_from0)) begin
            left_from0 <= lag2;
          end
          if ((acq_index >= 11'd3) && (lag2 > left_from1)) begin
            left_from1 <= lag2;
          end
          if ((acq_index >= 11'd4) && (lag2 > left_from2)) begin
            left_from2 <= lag2;
          end
        end
      end
    end
  end

  // Result of the stream
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      acq_done <= 1'b0;
      acq_peak <= {ACQ_MAG_W{1'b0}};
      acq_peak_index <= {ACQ_IDX_W{1'b0}};
      acq_second <= {ACQ_MAG_W{1'b0}};
    end else begin
      acq_done <= final_valid;
      if (final_valid) begin
        acq_peak <= peak;
        acq_peak_index <= peak_index;
        acq_second <= second;
      end
    end
  end

endmodule
