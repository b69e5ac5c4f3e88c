// Quarter-wave table of 127 cos(2 pi (i + 0.5) / 256), unfolded by quadrant
module kap_acq_sincos (
    acq_index,
    acq_cos,
    acq_sin
);

  // Each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "kap_acq.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [ACQ_TAB_IDX_W-1:0] acq_index;
  output reg signed [ACQ_TAB_W-1:0] acq_cos;
  output reg signed [ACQ_TAB_W-1:0] acq_sin;

  wire [ACQ_QTAB_IDX_W-1:0] slot;
  wire [ACQ_QTAB_IDX_W-1:0] mirror;
  wire [ACQ_TAB_W-2:0] cos_quarter;
  wire [ACQ_TAB_W-2:0] sin_quarter;
  wire signed [ACQ_TAB_W-1:0] cos_pos;
  wire signed [ACQ_TAB_W-1:0] sin_pos;

  // sin of slot j is cos of slot 63 - j
  assign slot = acq_index[ACQ_QTAB_IDX_W-1:0];
  assign mirror = ~slot;
  assign cos_quarter = quarter(slot);
  assign sin_quarter = quarter(mirror);
  assign cos_pos = {1'b0, cos_quarter};
  assign sin_pos = {1'b0, sin_quarter};

  always @(*) begin
    case (acq_index[ACQ_TAB_IDX_W-1:ACQ_QTAB_IDX_W])
      2'd0: begin
        acq_cos = cos_pos;
        acq_sin = sin_pos;
      end
      2'd1: begin
        acq_cos = -sin_pos;
        acq_sin = cos_pos;
      end
      2'd2: begin
        acq_cos = -cos_pos;
        acq_sin = -sin_pos;
      end
      default: begin
        acq_cos = sin_pos;
        acq_sin = -cos_pos;
      end
    endcase
  end

  function [ACQ_TAB_W-2:0] quarter;
    input [ACQ_QTAB_IDX_W-1:0] j;
    begin
      case (j)
        6'd0: quarter = 7'd127;
        6'd1: quarter = 7'd127;
        6'd2: quarter = 7'd127;
        6'd3: quarter = 7'd127;
        6'd4: quarter = 7'd126;
        6'd5: quarter = 7'd126;
        6'd6: quarter = 7'd125;
        6'd7: quarter = 7'd125;
        6'd8: quarter = 7'd124;
        6'd9: quarter = 7'd124;
        6'd10: quarter = 7'd123;
        6'd11: quarter = 7'd122;
        6'd12: quarter = 7'd121;
        6'd13: quarter = 7'd120;
        6'd14: quarter = 7'd119;
        6'd15: quarter = 7'd118;
        6'd16: quarter = 7'd117;
        6'd17: quarter = 7'd115;
        6'd18: quarter = 7'd114;
        6'd19: quarter = 7'd113;
        6'd20: quarter = 7'd111;
        6'd21: quarter = 7'd110;
        6'd22: quarter = 7'd108;
        6'd23: quarter = 7'd106;
        6'd24: quarter = 7'd105;
        6'd25: quarter = 7'd103;
        6'd26: quarter = 7'd101;
        6'd27: quarter = 7'd99;
        6'd28: quarter = 7'd97;
        6'd29: quarter = 7'd95;
        6'd30: quarter = 7'd93;
        6'd31: quarter = 7'd91;
        6'd32: quarter = 7'd89;
        6'd33: quarter = 7'd86;
        6'd34: quarter = 7'd84;
        6'd35: quarter = 7'd82;
        6'd36: quarter = 7'd79;
        6'd37: quarter = 7'd77;
        6'd38: quarter = 7'd74;
        6'd39: quarter = 7'd72;
        6'd40: quarter = 7'd69;
        6'd41: quarter = 7'd67;
        6'd42: quarter = 7'd64;
        6'd43: quarter = 7'd61;
        6'd44: quarter = 7'd58;
        6'd45: quarter = 7'd56;
        6'd46: quarter = 7'd53;
        6'd47: quarter = 7'd50;
        6'd48: quarter = 7'd47;
        6'd49: quarter = 7'd44;
        6'd50: quarter = 7'd41;
        6'd51: quarter = 7'd38;
        6'd52: quarter = 7'd35;
        6'd53: quarter = 7'd32;
        6'd54: quarter = 7'd29;
        6'd55: quarter = 7'd26;
        6'd56: quarter = 7'd23;
        6'd57: quarter = 7'd20;
        6'd58: quarter = 7'd17;
        6'd59: quarter = 7'd14;
        6'd60: quarter = 7'd11;
        6'd61: quarter = 7'd8;
        6'd62: quarter = 7'd5;
        6'd63: quarter = 7'd2;
        default: quarter = 7'd0;
      endcase
    end
  endfunction

endmodule
