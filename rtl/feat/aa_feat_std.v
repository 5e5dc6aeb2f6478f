// Standardization of one feature
`include "aa_defines.vh"

module aa_feat_std (
    input  wire                         clk,
    input  wire [   `AA_RAW_FEAT_W-1:0] raw,
    input  wire [`AA_FEAT_OFFSET_W-1:0] offset,
    input  wire [ `AA_FEAT_SCALE_W-1:0] scale,
    input  wire [      `AA_SHIFT_W-1:0] shift,
    output reg  [        `AA_ACT_W-1:0] result,
    output reg                          clipped
);

  localparam integer DIFF_W = `AA_RAW_FEAT_W + 1;
  localparam integer PROD_W = DIFF_W + `AA_FEAT_SCALE_W + 1;
  localparam integer PART_W = `AA_FEAT_SCALE_W / 2;
  localparam integer PARTIAL_W = DIFF_W + PART_W + 1;
  localparam integer EXT_W = 32;
  localparam integer ROUND_W = PROD_W + 1;
  localparam signed [ROUND_W-1:0] RESULT_MAX = (1 << (`AA_ACT_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] RESULT_MIN = -(1 << (`AA_ACT_W - 1));

  reg signed  [      DIFF_W-1:0] diff_reg;
  reg signed  [   PARTIAL_W-1:0] low_reg;
  reg signed  [   PARTIAL_W-1:0] high_reg;
  reg signed  [      PROD_W-1:0] product_reg;
  reg signed  [      PROD_W-1:0] quotient_reg;
  reg                            round_reg;

  wire signed [      PROD_W-1:0] product;
  wire signed [       EXT_W-1:0] product_ext;
  wire        [       EXT_W-1:0] below_mask;
  wire        [       EXT_W-1:0] remainder;
  wire        [       EXT_W-1:0] half;
  wire        [EXT_W-PROD_W-1:0] unused_sign;
  wire signed [      PROD_W-1:0] quotient;
  wire                           round_up;
  wire signed [     ROUND_W-1:0] rounded;

  // Remove the offset
  always @(posedge clk) begin
    diff_reg <= {raw[`AA_RAW_FEAT_W-1], raw} - {offset[`AA_FEAT_OFFSET_W-1], offset};
  end

  // Apply the scale in two halves, then add them
  always @(posedge clk) begin
    low_reg  <= diff_reg * $signed({1'b0, scale[0+:PART_W]});
    high_reg <= diff_reg * $signed({1'b0, scale[PART_W+:PART_W]});
  end

  assign product = ($signed({{(PROD_W - PARTIAL_W) {high_reg[PARTIAL_W-1]}}, high_reg}) <<< PART_W) +
                   $signed({{(PROD_W - PARTIAL_W) {low_reg[PARTIAL_W-1]}}, low_reg});

  always @(posedge clk) begin
    product_reg <= product;
  end

  // Shift and find the rounding direction, ties to even
  assign product_ext = {{(EXT_W - PROD_W) {product_reg[PROD_W-1]}}, product_reg};
  assign below_mask = ~({EXT_W{1'b1}} << shift);
  assign remainder = product_ext & below_mask;
  assign half = {1'b0, below_mask[EXT_W-1:1]} + {{(EXT_W - 1) {1'b0}}, shift != 0};
  assign {unused_sign, quotient} = product_ext >>> shift;
  assign round_up = (shift != 0) && ((remainder > half) || ((remainder == half) && quotient[0]));

  always @(posedge clk) begin
    quotient_reg <= quotient;
    round_reg    <= round_up;
  end

  // Round and saturate
  assign rounded = {quotient_reg[PROD_W-1], quotient_reg} + {{(ROUND_W - 1) {1'b0}}, round_reg};

  always @(*) begin
    if (rounded > RESULT_MAX) begin
      result  = RESULT_MAX[`AA_ACT_W-1:0];
      clipped = 1'b1;
    end else if (rounded < RESULT_MIN) begin
      result  = RESULT_MIN[`AA_ACT_W-1:0];
      clipped = 1'b1;
    end else begin
      result  = rounded[`AA_ACT_W-1:0];
      clipped = 1'b0;
    end
  end

endmodule
