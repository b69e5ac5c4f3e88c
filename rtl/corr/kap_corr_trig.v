// Wipe-off values round(15 cos) and round(15 sin) at the centre of each of the
// 64 phase bins, from the first quadrant of the cosine and its symmetries
module kap_corr_trig (
    index,
    cosine,
    sine
);

  `include "kap_defs.vh"
  `include "kap_corr.vh"

  input wire [CORR_TRIG_INDEX_W-1:0] index;
  output wire [CORR_TRIG_W-1:0] cosine;
  output wire [CORR_TRIG_W-1:0] sine;

  wire [1:0] quadrant;
  wire [3:0] offset;
  wire [3:0] cosine_offset;
  wire [3:0] sine_offset;
  wire cosine_negative;
  wire sine_negative;
  wire [3:0] cosine_magnitude;
  wire [3:0] sine_magnitude;

  assign quadrant = index[5:4];
  assign offset = index[3:0];

  // Quadrants 1 and 3 read the table backwards for the cosine, 0 and 2 for the sine
  assign cosine_offset = quadrant[0] ? ~offset : offset;
  assign sine_offset = quadrant[0] ? offset : ~offset;
  assign cosine_negative = quadrant[1] ^ quadrant[0];
  assign sine_negative = quadrant[1];

  // First quadrant
  function [3:0] quarter;
    input [3:0] bin;
    begin
      case (bin)
        4'd0, 4'd1, 4'd2: quarter = 4'd15;
        4'd3, 4'd4: quarter = 4'd14;
        4'd5: quarter = 4'd13;
        4'd6: quarter = 4'd12;
        4'd7: quarter = 4'd11;
        4'd8: quarter = 4'd10;
        4'd9: quarter = 4'd9;
        4'd10: quarter = 4'd8;
        4'd11: quarter = 4'd6;
        4'd12: quarter = 4'd5;
        4'd13: quarter = 4'd4;
        4'd14: quarter = 4'd2;
        default: quarter = 4'd1;
      endcase
    end
  endfunction

  assign cosine_magnitude = quarter(cosine_offset);
  assign sine_magnitude = quarter(sine_offset);

  assign cosine = cosine_negative ? -{1'b0, cosine_magnitude} : {1'b0, cosine_magnitude};
  assign sine = sine_negative ? -{1'b0, sine_magnitude} : {1'b0, sine_magnitude};

endmodule
