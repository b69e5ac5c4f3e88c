// AXI4-Lite bus of the testbench host

`timescale 1ps / 1ps

interface kap_tb_if (
    input logic clk_core
);
  logic rst_core_n;
  logic awvalid;
  logic awready;
  logic [15:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
endinterface
