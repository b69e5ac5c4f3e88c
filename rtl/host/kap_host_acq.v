// Forwarding of the acquisition register range to the sequencer. A read and a
// write can both be waiting, and the port carries one access at a time. When
// both wait the one accepted first goes first, and a read accepted in the same
// cycle as the write goes before it, so that it returns the value before the
// write. A write is passed at most once, by the read accepted with it, because
// the next read needs the R response of this one before it is even accepted.
// The address and data come from the AXI front end, which holds them until the
// access is answered.
module kap_host_acq (
    clk_core,
    rst_core_n,
    wr_go,
    wr_addr,
    wr_data,
    rd_go,
    rd_addr,
    host_acq_req,
    host_acq_we,
    host_acq_addr,
    host_acq_wdata,
    acqseq_reg_ack,
    wr_done,
    rd_done
);

  `include "kap_defs.vh"
  `include "kap_host.vh"

  input wire clk_core;
  input wire rst_core_n;
  input wire wr_go;
  input wire [HOST_ACQ_ADDR_W-1:0] wr_addr;
  input wire [HOST_DATA_W-1:0] wr_data;
  input wire rd_go;
  input wire [HOST_ACQ_ADDR_W-1:0] rd_addr;
  output wire host_acq_req;
  output wire host_acq_we;
  output wire [HOST_ACQ_ADDR_W-1:0] host_acq_addr;
  output wire [HOST_DATA_W-1:0] host_acq_wdata;
  input wire acqseq_reg_ack;
  output wire wr_done;
  output wire rd_done;

  reg wr_wait_q;
  reg rd_wait_q;
  reg wr_first_q;
  reg busy_q;
  reg owner_q;
  reg req_q;
  reg we_q;
  reg [HOST_ACQ_ADDR_W-1:0] addr_q;
  reg [HOST_DATA_W-1:0] wdata_q;

  wire grant = !busy_q && (wr_wait_q || rd_wait_q);
  wire pick_read = rd_wait_q && !(wr_wait_q && wr_first_q);
  wire answered = busy_q && acqseq_reg_ack;

  // Waiting accesses and their order. The order flag is looked at only while
  // both wait, so it may go stale while one or none waits.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      wr_wait_q <= 1'b0;
      rd_wait_q <= 1'b0;
      wr_first_q <= 1'b0;
    end else begin
      if (wr_go) begin
        wr_first_q <= !rd_go && !rd_wait_q;
      end else if (rd_go) begin
        wr_first_q <= 1'b1;
      end
      if (wr_go) begin
        wr_wait_q <= 1'b1;
      end else if (grant && !pick_read) begin
        wr_wait_q <= 1'b0;
      end
      if (rd_go) begin
        rd_wait_q <= 1'b1;
      end else if (grant && pick_read) begin
        rd_wait_q <= 1'b0;
      end
    end
  end

  // Port ownership. An ack is taken in any cycle of an access, also the one of
  // its request.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      busy_q <= 1'b0;
      owner_q <= HOST_ACQ_OWNER_WRITE;
      req_q <= 1'b0;
      we_q <= 1'b0;
      addr_q <= {HOST_ACQ_ADDR_W{1'b0}};
      wdata_q <= {HOST_DATA_W{1'b0}};
    end else begin
      req_q <= grant;
      if (grant) begin
        busy_q <= 1'b1;
        owner_q <= pick_read ? HOST_ACQ_OWNER_READ : HOST_ACQ_OWNER_WRITE;
        we_q <= !pick_read;
        addr_q <= pick_read ? rd_addr : wr_addr;
        wdata_q <= pick_read ? {HOST_DATA_W{1'b0}} : wr_data;
      end else if (answered) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign host_acq_req = req_q;
  assign host_acq_we = we_q;
  assign host_acq_addr = addr_q;
  assign host_acq_wdata = wdata_q;
  assign wr_done = answered && (owner_q == HOST_ACQ_OWNER_WRITE);
  assign rd_done = answered && (owner_q == HOST_ACQ_OWNER_READ);

endmodule
