// Base plus a lane count (0 to 8) times a step, as two shifted terms and a carry
module kap_corr_step #(
    parameter WIDTH = 34
) (
    input  wire [WIDTH-1:0] base,
    input  wire [WIDTH-1:0] step,
    input  wire [      3:0] count,
    output wire [WIDTH-1:0] sum
);

  reg [WIDTH-1:0] first;
  reg [WIDTH-1:0] second;
  reg carry;

  // Seven is eight steps less one, the negation taken as ones' complement and carry
  always @(*) begin
    first  = {WIDTH{1'b0}};
    second = {WIDTH{1'b0}};
    carry  = 1'b0;
    case (count)
      4'd1: first = step;
      4'd2: first = step << 1;
      4'd3: begin
        first  = step << 1;
        second = step;
      end
      4'd4: first = step << 2;
      4'd5: begin
        first  = step << 2;
        second = step;
      end
      4'd6: begin
        first  = step << 2;
        second = step << 1;
      end
      4'd7: begin
        first  = step << 3;
        second = ~step;
        carry  = 1'b1;
      end
      4'd8: first = step << 3;
      default: ;
    endcase
  end

  assign sum = base + first + second + {{(WIDTH - 1) {1'b0}}, carry};

endmodule
