// Core side of the configuration crossing. An apply marks the applied set as
// not yet sent, and the set is sent whenever the crossing is idle and either
// an apply is waiting or the sample side reports that it is not loaded. Only
// the latest applied set is ever sent, because the bundle is taken from the
// host's applied set at the moment of the send.
module kap_imf_cfg_core (
    clk_core,
    rst_core_n,
    host_imf_apply,
    host_imf_set,
    loaded,
    src_idle,
    src_send,
    src_data,
    imf_busy
);

  `include "kap_imf.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire host_imf_apply;
  input wire [IMF_CFG_W-1:0] host_imf_set;
  input wire loaded;
  input wire src_idle;
  output wire src_send;
  output wire [IMF_CFG_W-1:0] src_data;
  output wire imf_busy;

  reg  apply_pending;
  wire loaded_sync;

  // Loaded level of the sample side
  kap_sync_bit #(
      .STAGES(2)
  ) u_loaded_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (loaded),
      .q    (loaded_sync)
  );

  // Send and resend
  assign src_send = src_idle && (apply_pending || !loaded_sync);
  assign src_data = host_imf_set;

  // An apply in the cycle of a send is already in the bundle, since the set
  // changes with the apply pulse, so it needs no second send.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      apply_pending <= 1'b0;
    end else if (src_send) begin
      apply_pending <= 1'b0;
    end else if (host_imf_apply) begin
      apply_pending <= 1'b1;
    end
  end

  assign imf_busy = apply_pending || !src_idle || !loaded_sync;

endmodule
