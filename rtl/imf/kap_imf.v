// Interference mitigation front end. The datapath runs on clk_sample between
// the capture register and the packing of kap_sp. Configurations come from the
// host's applied set over one bundle crossing and status bundles go back over
// another, and the core keeps the last bundle as the live status.
module kap_imf (
    clk_sample,
    rst_sample_n,
    sp_cap_valid,
    sp_cap_i,
    sp_cap_q,
    imf_valid,
    imf_i,
    imf_q,
    clk_core,
    rst_core_n,
    host_imf_apply,
    host_imf_set,
    imf_busy,
    imf_stat_valid,
    imf_stat
);

  `include "kap_imf.vh"

  input wire clk_sample;
  input wire rst_sample_n;
  input wire sp_cap_valid;
  input wire [IMF_SAMPLE_W-1:0] sp_cap_i;
  input wire [IMF_SAMPLE_W-1:0] sp_cap_q;
  output wire imf_valid;
  output wire [IMF_SAMPLE_W-1:0] imf_i;
  output wire [IMF_SAMPLE_W-1:0] imf_q;
  input wire clk_core;
  input wire rst_core_n;
  input wire host_imf_apply;
  input wire [IMF_CFG_W-1:0] host_imf_set;
  output wire imf_busy;
  output wire imf_stat_valid;
  output wire [IMF_STAT_W-1:0] imf_stat;

  // Sample-side reset: the sample reset or the core reset
  wire rst_core_sample_n;
  wire side_rst_n;

  kap_sync_rst u_core_rst_sync (
      .clk        (clk_sample),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_core_sample_n)
  );

  assign side_rst_n = rst_sample_n & rst_core_sample_n;

  // Configuration crossing
  wire cfg_send;
  wire [IMF_CFG_W-1:0] cfg_send_data;
  wire cfg_idle;
  wire cfg_pending;
  wire [IMF_CFG_W-1:0] cfg_data;
  wire cfg_take;
  wire loaded;

  kap_imf_cfg_core u_cfg_core (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .host_imf_apply(host_imf_apply),
      .host_imf_set  (host_imf_set),
      .loaded        (loaded),
      .src_idle      (cfg_idle),
      .src_send      (cfg_send),
      .src_data      (cfg_send_data),
      .imf_busy      (imf_busy)
  );

  kap_imf_xfer #(
      .WIDTH(IMF_CFG_W)
  ) u_cfg_xfer (
      .src_clk    (clk_core),
      .src_rst_n  (rst_core_n),
      .src_send   (cfg_send),
      .src_data   (cfg_send_data),
      .src_idle   (cfg_idle),
      .dst_clk    (clk_sample),
      .dst_rst_n  (side_rst_n),
      .dst_pending(cfg_pending),
      .dst_data   (cfg_data),
      .dst_take   (cfg_take)
  );

  // Datapath
  wire stat_idle;
  wire stat_send;
  wire [IMF_STAT_W-1:0] stat_data;

  kap_imf_dp u_dp (
      .clk        (clk_sample),
      .rst_n      (side_rst_n),
      .in_valid   (sp_cap_valid),
      .in_i       (sp_cap_i),
      .in_q       (sp_cap_q),
      .out_valid  (imf_valid),
      .out_i      (imf_i),
      .out_q      (imf_q),
      .cfg_pending(cfg_pending),
      .cfg_data   (cfg_data),
      .cfg_take   (cfg_take),
      .loaded     (loaded),
      .stat_idle  (stat_idle),
      .stat_send  (stat_send),
      .stat_data  (stat_data)
  );

  // Status crossing; the core takes each bundle as soon as it sees it
  wire stat_pending;
  wire [IMF_STAT_W-1:0] stat_arrived;

  kap_imf_xfer #(
      .WIDTH(IMF_STAT_W)
  ) u_stat_xfer (
      .src_clk    (clk_sample),
      .src_rst_n  (side_rst_n),
      .src_send   (stat_send),
      .src_data   (stat_data),
      .src_idle   (stat_idle),
      .dst_clk    (clk_core),
      .dst_rst_n  (rst_core_n),
      .dst_pending(stat_pending),
      .dst_data   (stat_arrived),
      .dst_take   (stat_pending)
  );

  // Live status
  reg stat_valid_q;
  reg [IMF_STAT_W-1:0] stat_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      stat_valid_q <= 1'b0;
      stat_q       <= {IMF_STAT_W{1'b0}};
    end else begin
      stat_valid_q <= stat_pending;
      if (stat_pending) begin
        stat_q <= stat_arrived;
      end
    end
  end

  assign imf_stat_valid = stat_valid_q;
  assign imf_stat = stat_q;

endmodule
