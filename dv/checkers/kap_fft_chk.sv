// Assertions for kap_fft
module kap_fft_chk #(
    parameter HAS_SHORT = 1
) (
    clk_core,
    rst_core_n,
    fft_in_valid,
    fft_in_first,
    fft_in_short,
    fft_out_valid,
    fft_out_first,
    fft_out_short,
    fft_out_index,
    fft_sat,
    fft_sat_clear,
    desc_write,
    desc_wr_ptr,
    desc_valid
);

  `include "kap_fft.vh"

  input logic clk_core;
  input logic rst_core_n;
  input logic fft_in_valid;
  input logic fft_in_first;
  input logic fft_in_short;
  input logic fft_out_valid;
  input logic fft_out_first;
  input logic fft_out_short;
  input logic [FFT_IDX_W-1:0] fft_out_index;
  input logic fft_sat;
  input logic fft_sat_clear;
  input logic desc_write;
  input logic [FFT_DESC_AW-1:0] desc_wr_ptr;
  input logic [FFT_DESC_DEPTH-1:0] desc_valid;

  logic in_start;
  logic in_short;
  logic [FFT_IDX_W:0] in_left;
  logic [FFT_IDX_W:0] out_left;

  // Checks wait for the reset
  logic check_n;

  kap_reset_seen u_reset_seen (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reset_seen(),
      .check_n(check_n)
  );

  assign in_start = fft_in_valid && fft_in_first;
  assign in_short = HAS_SHORT && fft_in_short;

  // Samples still to come in the current frame, at the input and output
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      in_left  <= '0;
      out_left <= '0;
    end else begin
      if (in_start) in_left <= (in_short ? FFT_N_SHORT : FFT_N) - 1;
      else if (in_left != 0) in_left <= in_left - 1;
      if (fft_out_first) out_left <= (fft_out_short ? FFT_N_SHORT : FFT_N) - 1;
      else if (out_left != 0) out_left <= out_left - 1;
    end
  end

  // Input frames
  a_in_contiguous :
  assert property (@(posedge clk_core) disable iff (!check_n)
      in_left != 0 |-> fft_in_valid && !fft_in_first)
  else $error("kap_fft: input frame broken by a gap or a new first sample");

  a_in_framed :
  assert property (@(posedge clk_core) disable iff (!check_n)
      fft_in_valid |-> fft_in_first || in_left != 0)
  else $error("kap_fft: fft_in_valid outside a frame");

  // Output frames
  a_out_contiguous :
  assert property (@(posedge clk_core) disable iff (!check_n)
      out_left != 0 |-> fft_out_valid && !fft_out_first)
  else $error("kap_fft: output frame broken");

  a_out_framed :
  assert property (@(posedge clk_core) disable iff (!check_n)
      fft_out_valid |-> fft_out_first || out_left != 0)
  else $error("kap_fft: fft_out_valid outside a frame");

  a_out_first_index :
  assert property (@(posedge clk_core) disable iff (!check_n)
      fft_out_first |-> fft_out_valid && fft_out_index == '0)
  else $error("kap_fft: first output sample with index %0d", fft_out_index);

  // Fixed latency
  a_latency :
  assert property (@(posedge clk_core) disable iff (!check_n)
      in_start |-> ##FFT_LATENCY fft_out_first)
  else $error("kap_fft: no output frame %0d cycles after an input frame", FFT_LATENCY);

  // Each output frame against the oldest input frame still waiting
  int unsigned cycle;
  int unsigned start_cycle[$];
  logic start_short[$];

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      cycle <= 0;
      start_cycle.delete();
      start_short.delete();
    end else begin
      cycle <= cycle + 1;
      if (fft_out_first) begin
        a_latency_back :
        assert (start_cycle.size() != 0 && cycle - start_cycle[0] == FFT_LATENCY)
        else $error("kap_fft: output frame without an input frame %0d cycles before", FFT_LATENCY);
        a_out_short :
        assert (start_short.size() != 0 && fft_out_short == start_short[0])
        else $error("kap_fft: output frame size differs from its input frame");
        if (start_cycle.size() != 0) begin
          void'(start_cycle.pop_front());
          void'(start_short.pop_front());
        end
      end
      if (in_start) begin
        start_cycle.push_back(cycle);
        start_short.push_back(in_short);
      end
    end
  end

  // Descriptors are freed before they are reused
  a_desc_free :
  assert property (@(posedge clk_core) disable iff (!check_n)
      desc_write |-> !desc_valid[desc_wr_ptr])
  else $error("kap_fft: descriptor %0d overwritten while in use", desc_wr_ptr);

  // Sticky saturation flag
  a_sat_sticky :
  assert property (@(posedge clk_core) disable iff (!check_n)
      fft_sat && !fft_sat_clear |=> fft_sat)
  else $error("kap_fft: saturation flag dropped without a clear");

endmodule
