// Dump queue, 128 dumps in order
module kap_loop_dq (
    clk_core,
    rst_core_n,
    corr_dump_valid,
    corr_dump_data,
    loop_dq_full,
    loop_dq_pop,
    loop_dq_empty,
    loop_dq_data
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire corr_dump_valid;
  input wire [DUMP_W-1:0] corr_dump_data;
  output wire loop_dq_full;
  input wire loop_dq_pop;
  output wire loop_dq_empty;
  output wire [DUMP_W-1:0] loop_dq_data;

  localparam [KAP_LOOP_DQ_ADDR_W:0] LEVEL_FULL = KAP_LOOP_DQ_DEPTH;

  reg [KAP_LOOP_DQ_ADDR_W-1:0] wr_ptr;
  reg [KAP_LOOP_DQ_ADDR_W-1:0] rd_ptr;
  reg [KAP_LOOP_DQ_ADDR_W:0] level;

  wire push = corr_dump_valid && (level != LEVEL_FULL);
  wire pop = loop_dq_pop && (level != {(KAP_LOOP_DQ_ADDR_W + 1) {1'b0}});

  kap_ram_1r1w #(
      .WIDTH (DUMP_W),
      .DEPTH (KAP_LOOP_DQ_DEPTH),
      .ADDR_W(KAP_LOOP_DQ_ADDR_W)
  ) u_ram (
      .clk    (clk_core),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(corr_dump_data),
      .rd_en  (pop),
      .rd_addr(rd_ptr),
      .rd_data(loop_dq_data)
  );

  // Pointers and level
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      wr_ptr <= {KAP_LOOP_DQ_ADDR_W{1'b0}};
      rd_ptr <= {KAP_LOOP_DQ_ADDR_W{1'b0}};
      level  <= {(KAP_LOOP_DQ_ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (push && !pop) begin
        level <= level + 1'b1;
      end else if (pop && !push) begin
        level <= level - 1'b1;
      end
    end
  end

  assign loop_dq_full  = (level == LEVEL_FULL);
  assign loop_dq_empty = (level == {(KAP_LOOP_DQ_ADDR_W + 1) {1'b0}});

endmodule
