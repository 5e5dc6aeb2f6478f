// Round half to even at a variable shift, then saturate
module aa_round_sat #(
    parameter integer IN_W       = 36,
    parameter integer OUT_W      = 10,
    parameter integer OUT_SIGNED = 1
) (
    input  wire signed [ IN_W-1:0] p,
    input  wire        [      4:0] shift,
    output reg         [OUT_W-1:0] y,
    output reg                     clipped
);

  // Extend so that every shift of 0 to 31 keeps its remainder
  localparam integer EXT_W = IN_W + 33;

  localparam signed [EXT_W-1:0] HI = OUT_SIGNED ?
      ({{(EXT_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}}) :
      ({{(EXT_W - OUT_W) {1'b0}}, {OUT_W{1'b1}}});
  localparam signed [EXT_W-1:0] LO = OUT_SIGNED ?
      ({{(EXT_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}}) : {EXT_W{1'b0}};

  wire signed [EXT_W-1:0] wide;
  wire signed [EXT_W-1:0] quotient;
  wire        [EXT_W-1:0] mask;
  wire        [EXT_W-1:0] remainder;
  wire        [EXT_W-1:0] half;
  wire                    round_up;
  wire signed [EXT_W-1:0] rounded;

  assign wide      = {{(EXT_W - IN_W) {p[IN_W-1]}}, p};
  assign quotient  = wide >>> shift;
  assign mask      = ~({EXT_W{1'b1}} << shift);
  assign remainder = wide & mask;
  assign half      = {{(EXT_W - 1) {1'b0}}, 1'b1} << shift >> 1;

  // Ties go to the even quotient
  assign round_up  = (shift != 5'd0) &&
                     ((remainder > half) || ((remainder == half) && quotient[0]));
  assign rounded   = quotient + {{(EXT_W - 1) {1'b0}}, round_up};

  always @(*) begin
    if (rounded > HI) begin
      y       = HI[OUT_W-1:0];
      clipped = 1'b1;
    end else if (rounded < LO) begin
      y       = LO[OUT_W-1:0];
      clipped = 1'b1;
    end else begin
      y       = rounded[OUT_W-1:0];
      clipped = 1'b0;
    end
  end

endmodule
