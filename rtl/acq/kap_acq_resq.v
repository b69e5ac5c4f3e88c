// Result queue of 32 entries: a head register in front of a RAM. A push into
// an empty queue goes straight to the head; after a pop the next entry is
// fetched from the RAM, which takes one cycle (loading).
module kap_acq_resq (
    clk_core,
    rst_core_n,
    acq_push,
    acq_push_data,
    acq_pop,
    acq_head_valid,
    acq_head_data,
    acq_loading,
    acq_level,
    acq_full
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [ACQ_RES_AW:0] LEVEL_FULL = ACQ_RES_DEPTH;

  input wire clk_core;
  input wire rst_core_n;
  input wire acq_push;
  input wire [ACQ_RES_W-1:0] acq_push_data;
  input wire acq_pop;
  output reg acq_head_valid;
  output reg [ACQ_RES_W-1:0] acq_head_data;
  output reg acq_loading;
  output wire [ACQ_RES_AW:0] acq_level;
  output wire acq_full;

  reg [ACQ_RES_AW-1:0] wr_ptr;
  reg [ACQ_RES_AW-1:0] rd_ptr;
  reg [ACQ_RES_AW:0] ram_count;

  wire pop_head;
  wire ram_empty;
  wire head_free;
  wire bypass;
  wire ram_write;
  wire ram_read;
  wire [ACQ_RES_W-1:0] ram_data;

  assign pop_head = acq_pop && acq_head_valid;
  assign ram_empty = (ram_count == {(ACQ_RES_AW + 1) {1'b0}});
  assign head_free = (!acq_head_valid || pop_head) && !acq_loading;
  assign bypass = acq_push && head_free && ram_empty;
  assign ram_write = acq_push && !bypass;
  assign ram_read = pop_head && !ram_empty;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      acq_head_valid <= 1'b0;
      acq_loading <= 1'b0;
      wr_ptr <= {ACQ_RES_AW{1'b0}};
      rd_ptr <= {ACQ_RES_AW{1'b0}};
      ram_count <= {(ACQ_RES_AW + 1) {1'b0}};
    end else begin
      acq_loading <= ram_read;
      if (bypass || acq_loading) begin
        acq_head_valid <= 1'b1;
      end else if (pop_head) begin
        acq_head_valid <= 1'b0;
      end
      if (ram_write) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (ram_read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      case ({
        ram_write, ram_read
      })
        2'b10:   ram_count <= ram_count + 1'b1;
        2'b01:   ram_count <= ram_count - 1'b1;
        default: ;
      endcase
    end
  end

  always @(posedge clk_core) begin
    if (bypass) begin
      acq_head_data <= acq_push_data;
    end else if (acq_loading) begin
      acq_head_data <= ram_data;
    end
  end

  kap_ram_1r1w #(
      .WIDTH (ACQ_RES_W),
      .DEPTH (ACQ_RES_DEPTH),
      .ADDR_W(ACQ_RES_AW)
  ) u_entries (
      .clk    (clk_core),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr),
      .wr_data(acq_push_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_data)
  );

  assign acq_level = ram_count + {{ACQ_RES_AW{1'b0}}, acq_head_valid} +
      {{ACQ_RES_AW{1'b0}}, acq_loading};
  assign acq_full = (acq_level == LEVEL_FULL);

endmodule
