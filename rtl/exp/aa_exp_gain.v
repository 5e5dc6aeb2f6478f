// Exponential stage gain multiply
`include "aa_exp_tables.vh"

module aa_exp_gain (
    input  wire                   clk,
    input  wire [`AA_EXP_X_W-1:0] s_x,
    output wire [`AA_EXP_Y_W-1:0] m_y
);

  localparam integer X_W = `AA_EXP_X_W;
  localparam integer G_W = `AA_EXP_GAIN_W;
  localparam integer Y_W = `AA_EXP_Y_W;
  localparam integer PART_W = 16;
  localparam integer X_HI_W = X_W - PART_W;
  localparam integer G_HI_W = G_W - PART_W;
  localparam integer DROP = `AA_EXP_X_FRAC + `AA_EXP_GAIN_FRAC - `AA_EXP_Y_FRAC;
  localparam integer UPPER_W = X_W + G_W - PART_W;

  localparam [G_W-1:0] GAIN = `AA_EXP_GAIN;
  localparam [UPPER_W-1:0] ROUND_HALF = {{(UPPER_W - 1) {1'b0}}, 1'b1} << (DROP - 1 - PART_W);

  wire [       PART_W-1:0] x_lo;
  wire [       X_HI_W-1:0] x_hi;
  wire [       PART_W-1:0] gain_lo;
  wire [       G_HI_W-1:0] gain_hi;
  wire [     2*PART_W-1:0] lo_lo_next;
  reg  [       PART_W-1:0] lo_lo_reg;
  reg  [PART_W+G_HI_W-1:0] lo_hi_reg;
  reg  [X_HI_W+PART_W-1:0] hi_lo_reg;
  reg  [X_HI_W+G_HI_W-1:0] hi_hi_reg;
  wire [      UPPER_W-1:0] upper_sum;
  reg  [          Y_W-1:0] y_reg;
  wire                     unused_bits;

  assign x_lo    = s_x[PART_W-1:0];
  assign x_hi    = s_x[X_W-1:PART_W];
  assign gain_lo = GAIN[PART_W-1:0];
  assign gain_hi = GAIN[G_W-1:PART_W];

  // Form partial products, none wider than 16 by 16
  assign lo_lo_next = x_lo * gain_lo;

  always @(posedge clk) begin
    lo_lo_reg <= lo_lo_next[2*PART_W-1:PART_W];
    lo_hi_reg <= x_lo * gain_hi;
    hi_lo_reg <= x_hi * gain_lo;
    hi_hi_reg <= x_hi * gain_hi;
  end

  // Sum above bit 16 and round half up. Nothing else reaches the low 16
  // bits, so they carry nothing into the upper sum.
  assign upper_sum = {hi_hi_reg, lo_lo_reg} +
      {{(UPPER_W - PART_W - G_HI_W) {1'b0}}, lo_hi_reg} +
      {{(UPPER_W - X_HI_W - PART_W) {1'b0}}, hi_lo_reg} + ROUND_HALF;

  always @(posedge clk) begin
    y_reg <= upper_sum[DROP-PART_W+:Y_W];
  end

  assign m_y = y_reg;

  // Mark bits below the rounding point and the zero top bit
  assign unused_bits = ^{lo_lo_next[PART_W-1:0], upper_sum[DROP-PART_W-1:0],
                         upper_sum[UPPER_W-1:DROP-PART_W+Y_W]};

endmodule
