// Requantization lane
`include "aa_defines.vh"

module aa_requant #(
    parameter integer OUT_W = `AA_ACT_W,
    parameter integer NARROW_W = OUT_W
) (
    input  wire                   clk,
    input  wire [  `AA_ACC_W-1:0] acc,
    input  wire [ `AA_MULT_W-1:0] mult,
    input  wire [`AA_SHIFT_W-1:0] shift,
    input  wire                   narrow,
    output reg  [      OUT_W-1:0] y,
    output reg                    clipped
);

  localparam integer LOW_W = `AA_MULT_W;
  localparam integer HIGH_W = `AA_ACC_W - LOW_W;
  localparam integer PART_W = `AA_ACC_W;
  localparam integer PRODUCT_W = `AA_ACC_W + `AA_MULT_W;

  localparam signed [PRODUCT_W-1:0] OUT_HI = {
    {(PRODUCT_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}
  };
  localparam signed [PRODUCT_W-1:0] OUT_LO = {
    {(PRODUCT_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}
  };
  localparam signed [PRODUCT_W-1:0] NARROW_HI = {
    {(PRODUCT_W - NARROW_W + 1) {1'b0}}, {(NARROW_W - 1) {1'b1}}
  };
  localparam signed [PRODUCT_W-1:0] NARROW_LO = {
    {(PRODUCT_W - NARROW_W + 1) {1'b1}}, {(NARROW_W - 1) {1'b0}}
  };

  wire signed [     HIGH_W-1:0] high_operand;
  wire signed [        LOW_W:0] mult_operand;
  wire        [      LOW_W-1:0] low_operand;
  reg signed  [     PART_W-1:0] high_product_reg;
  reg         [     PART_W-1:0] low_product_reg;
  reg         [`AA_SHIFT_W-1:0] split_shift_reg;

  wire signed [     PART_W-1:0] upper_sum;
  wire signed [  PRODUCT_W-1:0] product_next;
  reg signed  [  PRODUCT_W-1:0] product_reg;
  reg         [`AA_SHIFT_W-1:0] product_shift_reg;

  wire        [  PRODUCT_W-1:0] below_mask;
  wire                          guard;
  wire                          sticky;
  reg signed  [  PRODUCT_W-1:0] quotient_reg;
  reg                           guard_reg;
  reg                           sticky_reg;

  wire                          round_up;
  wire signed [  PRODUCT_W-1:0] rounded;
  wire                          in_full_range;
  wire                          in_narrow_range;
  wire                          in_range;
  wire        [      OUT_W-1:0] high_limit;
  wire        [      OUT_W-1:0] low_limit;

  // Split acc x M into two 12 by 12 partial products
  assign high_operand = acc[`AA_ACC_W-1-:HIGH_W];
  assign mult_operand = {1'b0, mult};
  assign low_operand  = acc[LOW_W-1:0];

  always @(posedge clk) begin
    high_product_reg <= high_operand * mult_operand;
    low_product_reg  <= low_operand * mult;
    split_shift_reg  <= shift;
  end

  // Add the upper half of the low product to the high product
  assign upper_sum = high_product_reg + {{LOW_W{1'b0}}, low_product_reg[PART_W-1:LOW_W]};
  assign product_next = {upper_sum, low_product_reg[LOW_W-1:0]};

  always @(posedge clk) begin
    product_reg       <= product_next;
    product_shift_reg <= split_shift_reg;
  end

  // Shift and find the rounding bits
  assign below_mask = ~({PRODUCT_W{1'b1}} << product_shift_reg);
  assign guard      = |(product_reg & (below_mask ^ (below_mask >> 1)));
  assign sticky     = |(product_reg & (below_mask >> 1));

  always @(posedge clk) begin
    quotient_reg <= product_reg >>> product_shift_reg;
    guard_reg    <= guard;
    sticky_reg   <= sticky;
  end

  // Round half to even
  assign round_up = guard_reg & (sticky_reg | quotient_reg[0]);
  assign rounded = quotient_reg + {{(PRODUCT_W - 1) {1'b0}}, round_up};

  // Saturate at the full width, or at the narrow width in a narrow cycle. Both range tests run
  // beside each other so that the select stays off the carry path.
  assign in_full_range = (&rounded[PRODUCT_W-1:OUT_W-1]) | ~(|rounded[PRODUCT_W-1:OUT_W-1]);
  assign in_narrow_range = (&rounded[PRODUCT_W-1:NARROW_W-1]) | ~(|rounded[PRODUCT_W-1:NARROW_W-1]);
  assign in_range = narrow ? in_narrow_range : in_full_range;
  assign high_limit = narrow ? NARROW_HI[OUT_W-1:0] : OUT_HI[OUT_W-1:0];
  assign low_limit = narrow ? NARROW_LO[OUT_W-1:0] : OUT_LO[OUT_W-1:0];

  always @(*) begin
    if (in_range) begin
      y       = rounded[OUT_W-1:0];
      clipped = 1'b0;
    end else if (rounded[PRODUCT_W-1]) begin
      y       = low_limit;
      clipped = 1'b1;
    end else begin
      y       = high_limit;
      clipped = 1'b1;
    end
  end

endmodule
