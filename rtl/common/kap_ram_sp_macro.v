// One platform one-port macro, chosen by index. Enables are active high.
module kap_ram_sp_macro #(
    parameter MACRO  = 0,
    parameter WIDTH  = 256,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  // Each wrapper uses only part of the shared macro table
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_ram_macros.vh"
  /* verilator lint_on UNUSEDPARAM */

  generate
    if (MACRO == KAP_SP_FAKERAM7_64X256) begin : g_ram7_64x256
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (wr_en),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (MACRO == KAP_SP_FAKERAM7_128X64) begin : g_ram7_128x64
      fakeram7_128x64 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (wr_en),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (MACRO == KAP_SP_FAKERAM7_256X32) begin : g_ram7_256x32
      fakeram7_256x32 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (wr_en),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (MACRO == KAP_SP_FAKERAM7_256X256) begin : g_ram7_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (wr_en),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (MACRO == KAP_SP_FAKERAM7_2048X39) begin : g_ram7_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (wr_en),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (MACRO == KAP_SP_FAKERAM_256X64) begin : g_ram_256x64
      fakeram_256x64 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (wr_en),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (MACRO == KAP_SP_FAKERAM_256X128) begin : g_ram_256x128
      fakeram_256x128 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (wr_en),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else begin : g_ram_512x8
      fakeram_512x8 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (wr_en),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end
  endgenerate

endmodule
