// One platform register-file macro, chosen by index. Both ports share one
// clock, enables are active high and the write mask is held all ones.
module kap_ram_1r1w_macro #(
    parameter MACRO  = 0,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Each wrapper uses only part of the shared macro table
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_ram_macros.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [WIDTH-1:0] write_mask = {WIDTH{1'b1}};

  generate
    if (MACRO == KAP_RF_FAKEREGFILE_128X64) begin : g_regfile_128x64
      fakeregfile_128x64 u_regfile (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else if (MACRO == KAP_RF_FAKEREGFILE_64X64) begin : g_regfile_64x64
      fakeregfile_64x64 u_regfile (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else begin : g_regfile_32x46
      fakeregfile_32x46 u_regfile (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end
  endgenerate

endmodule
