// AXI4-Lite slave front end of the host. It takes one write (address and data,
// in either order) and one read at a time, hands each to the register block as
// a one-cycle start with the captured address, and returns the response when
// the register block reports it done. All ready and valid outputs come from
// flops that are cleared by reset, so they stay low while the unit is in reset.
module kap_host_axil (
    clk_core,
    rst_core_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    wr_start,
    wr_addr,
    wr_data,
    wr_strb_full,
    wr_done,
    wr_err,
    rd_start,
    rd_addr,
    rd_done,
    rd_data,
    rd_err
);

  `include "kap_defs.vh"
  `include "kap_host.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  // Address bits [1:0] are ignored by the register map
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KAP_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [HOST_DATA_W-1:0] s_axil_wdata;
  input wire [HOST_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [HOST_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KAP_ADDR_W-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [HOST_DATA_W-1:0] s_axil_rdata;
  output wire [HOST_RESP_W-1:0] s_axil_rresp;
  output wire wr_start;
  output wire [KAP_ADDR_W-1:0] wr_addr;
  output wire [HOST_DATA_W-1:0] wr_data;
  output wire wr_strb_full;
  input wire wr_done;
  input wire wr_err;
  output wire rd_start;
  output wire [KAP_ADDR_W-1:0] rd_addr;
  input wire rd_done;
  input wire [HOST_DATA_W-1:0] rd_data;
  input wire rd_err;

  // Write channel state
  reg awready_q;
  reg wready_q;
  reg aw_held_q;
  reg w_held_q;
  reg wr_busy_q;
  reg wr_start_q;
  reg [KAP_ADDR_W-1:0] wr_addr_q;
  reg [HOST_DATA_W-1:0] wr_data_q;
  reg wr_strb_full_q;
  reg bvalid_q;
  reg [HOST_RESP_W-1:0] bresp_q;

  // Read channel state
  reg arready_q;
  reg rd_busy_q;
  reg rd_start_q;
  reg [KAP_ADDR_W-1:0] rd_addr_q;
  reg rvalid_q;
  reg [HOST_DATA_W-1:0] rdata_q;
  reg [HOST_RESP_W-1:0] rresp_q;

  wire aw_fire = s_axil_awvalid && awready_q;
  wire w_fire = s_axil_wvalid && wready_q;
  wire aw_have = aw_held_q || aw_fire;
  wire w_have = w_held_q || w_fire;
  wire wr_accept = aw_have && w_have;
  wire b_fire = bvalid_q && s_axil_bready;
  wire wr_busy_d = wr_accept || (wr_busy_q && !b_fire);
  wire aw_held_d = aw_have && !wr_accept;
  wire w_held_d = w_have && !wr_accept;

  wire ar_fire = s_axil_arvalid && arready_q;
  wire r_fire = rvalid_q && s_axil_rready;
  wire rd_busy_d = ar_fire || (rd_busy_q && !r_fire);

  // Write address and data capture
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      wr_addr_q <= {KAP_ADDR_W{1'b0}};
      wr_data_q <= {HOST_DATA_W{1'b0}};
      wr_strb_full_q <= 1'b0;
    end else begin
      if (aw_fire) begin
        wr_addr_q <= {s_axil_awaddr[KAP_ADDR_W-1:HOST_WORD_LSB], {HOST_WORD_LSB{1'b0}}};
      end
      if (w_fire) begin
        wr_data_q <= s_axil_wdata;
        wr_strb_full_q <= (s_axil_wstrb == HOST_STRB_FULL);
      end
    end
  end

  // Write handshake and response
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      awready_q <= 1'b0;
      wready_q <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      wr_busy_q <= 1'b0;
      wr_start_q <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q <= AXI_OKAY;
    end else begin
      aw_held_q  <= aw_held_d;
      w_held_q   <= w_held_d;
      wr_busy_q  <= wr_busy_d;
      wr_start_q <= wr_accept;
      awready_q  <= !wr_busy_d && !aw_held_d;
      wready_q   <= !wr_busy_d && !w_held_d;

      if (wr_done) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_err ? AXI_SLVERR : AXI_OKAY;
      end else if (b_fire) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // Read handshake and response
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      arready_q <= 1'b0;
      rd_busy_q <= 1'b0;
      rd_start_q <= 1'b0;
      rd_addr_q <= {KAP_ADDR_W{1'b0}};
      rvalid_q <= 1'b0;
      rdata_q <= {HOST_DATA_W{1'b0}};
      rresp_q <= AXI_OKAY;
    end else begin
      rd_busy_q  <= rd_busy_d;
      rd_start_q <= ar_fire;
      arready_q  <= !rd_busy_d;

      if (ar_fire) begin
        rd_addr_q <= {s_axil_araddr[KAP_ADDR_W-1:HOST_WORD_LSB], {HOST_WORD_LSB{1'b0}}};
      end

      if (rd_done) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rd_err ? {HOST_DATA_W{1'b0}} : rd_data;
        rresp_q  <= rd_err ? AXI_SLVERR : AXI_OKAY;
      end else if (r_fire) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_awready = awready_q;
  assign s_axil_wready = wready_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_arready = arready_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = rresp_q;

  assign wr_start = wr_start_q;
  assign wr_addr = wr_addr_q;
  assign wr_data = wr_data_q;
  assign wr_strb_full = wr_strb_full_q;
  assign rd_start = rd_start_q;
  assign rd_addr = rd_addr_q;

endmodule
