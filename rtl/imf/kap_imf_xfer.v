// Four-phase bundle crossing. A send loads the bundle flops and raises req,
// the destination sees req through two flops and holds it as pending until it
// takes the bundle, which raises ack. The source drops req when the ack comes
// back, and the destination drops ack when it sees req fall. The bundle flops
// change only at a send, and a send is taken only once ack has fallen again on
// the source side, so the destination never reads a bundle in motion. A reset
// of the source alone must last a few destination clocks, so that the old ack
// has fallen before the source can send again.
module kap_imf_xfer #(
    parameter WIDTH = 32
) (
    src_clk,
    src_rst_n,
    src_send,
    src_data,
    src_idle,
    dst_clk,
    dst_rst_n,
    dst_pending,
    dst_data,
    dst_take
);

  input wire src_clk;
  input wire src_rst_n;
  input wire src_send;
  input wire [WIDTH-1:0] src_data;
  output wire src_idle;
  input wire dst_clk;
  input wire dst_rst_n;
  output wire dst_pending;
  output wire [WIDTH-1:0] dst_data;
  input wire dst_take;

  reg req;
  reg [WIDTH-1:0] bundle;
  wire ack_sync;
  reg ack;
  wire req_sync;

  // Source side
  wire send_go = src_send && src_idle;

  kap_sync_bit #(
      .STAGES(2)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (ack),
      .q    (ack_sync)
  );

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      req <= 1'b0;
    end else if (send_go) begin
      req <= 1'b1;
    end else if (ack_sync) begin
      req <= 1'b0;
    end
  end

  // The bundle flops have no reset. A reset of either side in mid-transfer
  // then leaves the bundle whole, so a destination that still sees the request
  // takes the complete set and never a half-cleared one.
  always @(posedge src_clk) begin
    if (send_go) begin
      bundle <= src_data;
    end
  end

  assign src_idle = !req && !ack_sync;

  // Destination side
  kap_sync_bit #(
      .STAGES(2)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (req),
      .q    (req_sync)
  );

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      ack <= 1'b0;
    end else if (!req_sync) begin
      ack <= 1'b0;
    end else if (dst_take && dst_pending) begin
      ack <= 1'b1;
    end
  end

  assign dst_pending = req_sync && !ack;
  assign dst_data = bundle;

endmodule
