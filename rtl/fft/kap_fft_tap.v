// Frame timing at one point of the pipeline. Each frame leaves a descriptor
// holding the time its first sample entered, and every point of the pipeline
// lies a fixed number of cycles behind the input. The tap waits for its next
// descriptor to come due, then counts that frame's samples and holds its
// payload, so no tag bits have to travel through the delay lines.
module kap_fft_tap #(
    parameter OFFSET    = 3,
    parameter PAYLOAD_W = 1
) (
    clk_core,
    rst_core_n,
    time_now,
    desc_valid,
    desc_time,
    desc_short,
    desc_payload,
    tap_hit,
    tap_index,
    tap_valid,
    tap_first,
    tap_short,
    tap_pos,
    tap_payload
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_fft.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire [FFT_TIME_W-1:0] time_now;
  input wire [FFT_DESC_DEPTH-1:0] desc_valid;
  input wire [FFT_DESC_DEPTH*FFT_TIME_W-1:0] desc_time;
  input wire [FFT_DESC_DEPTH-1:0] desc_short;
  input wire [FFT_DESC_DEPTH*PAYLOAD_W-1:0] desc_payload;
  output wire tap_hit;
  output wire [FFT_DESC_AW-1:0] tap_index;
  output reg tap_valid;
  output reg tap_first;
  output reg tap_short;
  output reg [FFT_IDX_W-1:0] tap_pos;
  output reg [PAYLOAD_W-1:0] tap_payload;

  localparam [FFT_TIME_W-1:0] OFFSET_TIME = OFFSET[FFT_TIME_W-1:0];

  reg [FFT_DESC_AW-1:0] pointer;
  wire [FFT_TIME_W-1:0] due_time;
  wire last_sample;

  // Next descriptor due
  assign due_time = time_now - OFFSET_TIME;
  assign tap_hit = desc_valid[pointer] && (desc_time[pointer*FFT_TIME_W+:FFT_TIME_W] == due_time);
  assign tap_index = pointer;

  assign last_sample = (tap_pos == (tap_short ? FFT_LAST_SHORT : FFT_LAST_LONG));

  // Sample count
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      pointer <= {FFT_DESC_AW{1'b0}};
      tap_valid <= 1'b0;
      tap_first <= 1'b0;
      tap_short <= 1'b0;
      tap_pos <= {FFT_IDX_W{1'b0}};
      tap_payload <= {PAYLOAD_W{1'b0}};
    end else begin
      tap_first <= tap_hit;
      if (tap_hit) begin
        pointer <= pointer + 1'b1;
        tap_valid <= 1'b1;
        tap_short <= desc_short[pointer];
        tap_pos <= {FFT_IDX_W{1'b0}};
        tap_payload <= desc_payload[pointer*PAYLOAD_W+:PAYLOAD_W];
      end else if (tap_valid) begin
        tap_pos <= tap_pos + 1'b1;
        if (last_sample) begin
          tap_valid <= 1'b0;
        end
      end
    end
  end

endmodule
