// Gate-level reset check: control outputs known after reset from an unknown start
`timescale 1ns / 1ps

module gate_reset_tb;

  localparam real CORE_HALF = 1.25;
  localparam real SAMPLE_HALF = 15.625;
  localparam int RESET_SAMPLE_CYCLES = 8;
  localparam int CHECK_CORE_CYCLES = 400;

  logic clk_core = 1'b0;
  logic clk_sample = 1'b0;
  logic rst_core_n;
  logic rst_sample_n;

  always #(CORE_HALF) clk_core = ~clk_core;
  always #(SAMPLE_HALF) clk_sample = ~clk_sample;

  wire        s_axil_awready;
  wire        s_axil_wready;
  wire        s_axil_bvalid;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_arready;
  wire        s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        m_axis_tvalid;
  wire [63:0] m_axis_tdata;
  wire        m_axis_tlast;
  wire        irq;

  // Every input idle, so that only the reset decides the state
  kap_bbp dut (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .clk_sample    (clk_sample),
      .rst_sample_n  (rst_sample_n),
      .sample_valid  (1'b0),
      .sample_i      (4'd0),
      .sample_q      (4'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (16'd0),
      .s_axil_awprot (3'd0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (32'd0),
      .s_axil_wstrb  (4'd0),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (16'd0),
      .s_axil_arprot (3'd0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b0),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (1'b0),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .irq           (irq)
  );

  wire [6:0] control = {
    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, m_axis_tvalid, irq
  };

  int unknown_cycles = 0;

  initial begin
    // Resets fall from x after time 0, so the clears see an edge
    #0.1;
    rst_sample_n = 1'b0;
    rst_core_n   = 1'b0;
    repeat (RESET_SAMPLE_CYCLES) @(posedge clk_sample);
    rst_sample_n = 1'b1;
    rst_core_n   = 1'b1;

    // The reset synchronizers release two clocks after the inputs
    repeat (4) @(posedge clk_sample);
    repeat (CHECK_CORE_CYCLES) begin
      @(negedge clk_core);
      if ($isunknown(control)) begin
        if (unknown_cycles == 0) begin
          $error("control outputs unknown after reset at %0t: %b", $time, control);
        end
        unknown_cycles++;
      end
    end

    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d of %0d core cycles", unknown_cycles,
             CHECK_CORE_CYCLES);
    end else begin
      $display("gate reset check: control outputs known for %0d core cycles after reset",
               CHECK_CORE_CYCLES);
    end
    $finish;
  end

endmodule
