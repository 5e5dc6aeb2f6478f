// Exponential stage energy multiply and rounding
`include "aa_defines.vh"
`include "aa_exp_tables.vh"

module aa_exp_scale #(
    parameter integer Y_FRAC = 20
) (
    input  wire                    clk,
    input  wire [ `AA_EXP_Y_W-1:0] s_y,
    input  wire [   `AA_SUM_W-1:0] s_energy,
    input  wire [`AA_ESHIFT_W-1:0] s_shift,
    output wire [  `AA_EOUT_W-1:0] m_energy,
    output wire                    m_clip
);

  localparam integer Y_W = `AA_EXP_Y_W;
  localparam integer E_W = `AA_SUM_W;
  localparam integer OUT_W = `AA_EOUT_W;
  localparam integer E_LO_W = E_W / 2;
  localparam integer E_HI_W = E_W - E_LO_W;
  localparam integer Y_LO_W = Y_W / 2;
  localparam integer Y_HI_W = Y_W - Y_LO_W;
  localparam integer PROD_W = E_W + Y_W;
  localparam integer QUOT_W = PROD_W - Y_FRAC;

  wire [       E_LO_W-1:0] energy_lo;
  wire [       E_HI_W-1:0] energy_hi;
  wire [       Y_LO_W-1:0] y_lo;
  wire [       Y_HI_W-1:0] y_hi;
  reg  [E_LO_W+Y_LO_W-1:0] lo_lo_reg;
  reg  [E_LO_W+Y_HI_W-1:0] lo_hi_reg;
  reg  [E_HI_W+Y_LO_W-1:0] hi_lo_reg;
  reg  [E_HI_W+Y_HI_W-1:0] hi_hi_reg;
  wire [       PROD_W-1:0] product_next;
  reg  [       PROD_W-1:0] product_reg;
  wire [       PROD_W-1:0] shifted;
  wire [       PROD_W-1:0] shift_mask;
  wire                     sticky;
  wire [       QUOT_W-1:0] quotient;
  wire                     half;
  wire                     below_half;
  reg  [        OUT_W-1:0] quotient_reg;
  reg                      round_up_reg;
  reg                      over_reg;
  wire [          OUT_W:0] rounded;

  assign energy_lo = s_energy[E_LO_W-1:0];
  assign energy_hi = s_energy[E_W-1:E_LO_W];
  assign y_lo      = s_y[Y_LO_W-1:0];
  assign y_hi      = s_y[Y_W-1:Y_LO_W];

  // Form four partial products of about 12 by 11 bits, well inside one cycle
  always @(posedge clk) begin
    lo_lo_reg <= {{Y_LO_W{1'b0}}, energy_lo} * {{E_LO_W{1'b0}}, y_lo};
    lo_hi_reg <= {{Y_HI_W{1'b0}}, energy_lo} * {{E_LO_W{1'b0}}, y_hi};
    hi_lo_reg <= {{Y_LO_W{1'b0}}, energy_hi} * {{E_HI_W{1'b0}}, y_lo};
    hi_hi_reg <= {{Y_HI_W{1'b0}}, energy_hi} * {{E_HI_W{1'b0}}, y_hi};
  end

  // Sum the partial products
  assign product_next = {hi_hi_reg, {(E_LO_W + Y_LO_W) {1'b0}}} +
      {{(PROD_W - E_LO_W - Y_HI_W - Y_LO_W) {1'b0}}, lo_hi_reg, {Y_LO_W{1'b0}}} +
      {{(PROD_W - E_HI_W - Y_LO_W - E_LO_W) {1'b0}}, hi_lo_reg, {E_LO_W{1'b0}}} +
      {{(PROD_W - E_LO_W - Y_LO_W) {1'b0}}, lo_lo_reg};

  always @(posedge clk) begin
    product_reg <= product_next;
  end

  // Shift by k, folding the bits shifted out into a sticky bit
  assign shifted    = product_reg >> s_shift;
  assign shift_mask = ~({PROD_W{1'b1}} << s_shift);
  assign sticky     = |(product_reg & shift_mask);

  // Split at the fixed fraction point for half-to-even rounding
  assign quotient   = shifted[PROD_W-1:Y_FRAC];
  assign half       = shifted[Y_FRAC-1];
  assign below_half = (|shifted[Y_FRAC-2:0]) | sticky;

  always @(posedge clk) begin
    quotient_reg <= quotient[OUT_W-1:0];
    round_up_reg <= half & (below_half | quotient[0]);
    over_reg     <= |quotient[QUOT_W-1:OUT_W];
  end

  // Round and saturate
  assign rounded  = {1'b0, quotient_reg} + {{OUT_W{1'b0}}, round_up_reg};
  assign m_clip   = over_reg | rounded[OUT_W];
  assign m_energy = m_clip ? {OUT_W{1'b1}} : rounded[OUT_W-1:0];

endmodule
