// Base-2 logarithm in units of 2^-10: leading-one position, then six
// mantissa bits through a table. Two register stages, a new input each cycle.
module kap_loop_log (
    clk_core,
    loop_log_x,
    loop_log_value
);

  `include "kap_defs.vh"
  `include "kap_loop.vh"

  input wire clk_core;
  input wire [KAP_LOOP_LOG_IN_W-1:0] loop_log_x;
  output wire [KAP_LOOP_LOG_W-1:0] loop_log_value;

  localparam EXP_W = 6;
  localparam MANT_W = 6;
  localparam [EXP_W-1:0] EXP_TOP = KAP_LOOP_LOG_IN_W - 1;

  reg [EXP_W-1:0] lead;
  reg [EXP_W-1:0] lead_s1;
  reg [KAP_LOOP_LOG_IN_W-1:0] x_s1;
  reg [KAP_LOOP_LOG_W-1:0] value_s2;
  reg [9:0] fraction;
  integer bit_index;

  // Leading one
  always @(*) begin
    lead = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < KAP_LOOP_LOG_IN_W; bit_index = bit_index + 1) begin
      if (loop_log_x[bit_index]) begin
        lead = bit_index[EXP_W-1:0];
      end
    end
  end

  always @(posedge clk_core) begin
    lead_s1 <= lead;
    x_s1 <= loop_log_x;
  end

  // Mantissa and table
  wire [KAP_LOOP_LOG_IN_W-1:0] normalized = x_s1 << (EXP_TOP - lead_s1);
  wire [MANT_W-1:0] mantissa = normalized[KAP_LOOP_LOG_IN_W-2-:MANT_W];
  wire [KAP_LOOP_LOG_IN_W-MANT_W-1:0] unused_normalized = {
    normalized[KAP_LOOP_LOG_IN_W-1], normalized[KAP_LOOP_LOG_IN_W-MANT_W-2:0]
  };

  always @(*) begin
    case (mantissa)
      6'd0: fraction = 10'd0;
      6'd1: fraction = 10'd23;
      6'd2: fraction = 10'd45;
      6'd3: fraction = 10'd68;
      6'd4: fraction = 10'd90;
      6'd5: fraction = 10'd111;
      6'd6: fraction = 10'd132;
      6'd7: fraction = 10'd153;
      6'd8: fraction = 10'd174;
      6'd9: fraction = 10'd194;
      6'd10: fraction = 10'd214;
      6'd11: fraction = 10'd234;
      6'd12: fraction = 10'd254;
      6'd13: fraction = 10'd273;
      6'd14: fraction = 10'd292;
      6'd15: fraction = 10'd311;
      6'd16: fraction = 10'd330;
      6'd17: fraction = 10'd348;
      6'd18: fraction = 10'd366;
      6'd19: fraction = 10'd384;
      6'd20: fraction = 10'd402;
      6'd21: fraction = 10'd419;
      6'd22: fraction = 10'd436;
      6'd23: fraction = 10'd454;
      6'd24: fraction = 10'd470;
      6'd25: fraction = 10'd487;
      6'd26: fraction = 10'd504;
      6'd27: fraction = 10'd520;
      6'd28: fraction = 10'd536;
      6'd29: fraction = 10'd552;
      6'd30: fraction = 10'd568;
      6'd31: fraction = 10'd584;
      6'd32: fraction = 10'd599;
      6'd33: fraction = 10'd614;
      6'd34: fraction = 10'd629;
      6'd35: fraction = 10'd644;
      6'd36: fraction = 10'd659;
      6'd37: fraction = 10'd674;
      6'd38: fraction = 10'd689;
      6'd39: fraction = 10'd703;
      6'd40: fraction = 10'd717;
      6'd41: fraction = 10'd731;
      6'd42: fraction = 10'd745;
      6'd43: fraction = 10'd759;
      6'd44: fraction = 10'd773;
      6'd45: fraction = 10'd787;
      6'd46: fraction = 10'd800;
      6'd47: fraction = 10'd813;
      6'd48: fraction = 10'd827;
      6'd49: fraction = 10'd840;
      6'd50: fraction = 10'd853;
      6'd51: fraction = 10'd866;
      6'd52: fraction = 10'd879;
      6'd53: fraction = 10'd891;
      6'd54: fraction = 10'd904;
      6'd55: fraction = 10'd916;
      6'd56: fraction = 10'd929;
      6'd57: fraction = 10'd941;
      6'd58: fraction = 10'd953;
      6'd59: fraction = 10'd965;
      6'd60: fraction = 10'd977;
      6'd61: fraction = 10'd989;
      6'd62: fraction = 10'd1001;
      default: fraction = 10'd1012;
    endcase
  end

  always @(posedge clk_core) begin
    value_s2 <= {lead_s1, fraction};
  end

  assign loop_log_value = value_s2;

endmodule
