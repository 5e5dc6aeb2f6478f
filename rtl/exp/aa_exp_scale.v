// Exponential stage energy multiply and rounding
`include "aa_defines.vh"
`include "aa_exp_tables.vh"

module aa_exp_scale #(
    parameter integer FRAC = 45
) (
    input  wire                    clk,
    input  wire [ `AA_EXP_X_W-1:0] s_factor,
    input  wire [`AA_EXP_EG_W-1:0] s_energy,
    input  wire [`AA_ESHIFT_W-1:0] s_shift,
    output wire [  `AA_EOUT_W-1:0] m_energy,
    output wire                    m_clip
);

  localparam integer F_W = `AA_EXP_X_W;
  localparam integer E_W = `AA_EXP_EG_W;
  localparam integer OUT_W = `AA_EOUT_W;
  localparam integer PART_W = 16;
  localparam integer F_HI_W = F_W - PART_W;
  localparam integer E_TOP_W = E_W - 2 * PART_W;
  localparam integer PROD_W = F_W + E_W;
  localparam integer ROW_LO_W = PART_W + E_W;
  localparam integer ROW_HI_W = F_HI_W + E_W;
  localparam integer HIGH_W = PROD_W - FRAC + 1;
  localparam integer QUOT_W = HIGH_W - 1;

  wire [        PART_W-1:0] factor_lo;
  wire [        F_HI_W-1:0] factor_hi;
  wire [        PART_W-1:0] energy_0;
  wire [        PART_W-1:0] energy_1;
  wire [       E_TOP_W-1:0] energy_2;
  reg  [      2*PART_W-1:0] lo_0_reg;
  reg  [      2*PART_W-1:0] lo_1_reg;
  reg  [PART_W+E_TOP_W-1:0] lo_2_reg;
  reg  [ F_HI_W+PART_W-1:0] hi_0_reg;
  reg  [ F_HI_W+PART_W-1:0] hi_1_reg;
  reg  [F_HI_W+E_TOP_W-1:0] hi_2_reg;
  wire [      ROW_LO_W-1:0] row_lo_next;
  wire [      ROW_HI_W-1:0] row_hi_next;
  reg  [      ROW_LO_W-1:0] row_lo_reg;
  reg  [      ROW_HI_W-1:0] row_hi_reg;
  wire [        PROD_W-1:0] product_next;
  reg  [        PROD_W-1:0] product_reg;
  reg  [        HIGH_W-1:0] high_reg;
  reg                       low_reg;
  wire [        HIGH_W-1:0] shifted;
  wire [        HIGH_W-1:0] shift_mask;
  wire                      sticky;
  wire [        QUOT_W-1:0] quotient;
  wire                      half;
  wire                      below_half;
  reg  [         OUT_W-1:0] quotient_reg;
  reg                       round_up_reg;
  reg                       over_reg;
  wire [           OUT_W:0] rounded;

  assign factor_lo = s_factor[PART_W-1:0];
  assign factor_hi = s_factor[F_W-1:PART_W];
  assign energy_0  = s_energy[PART_W-1:0];
  assign energy_1  = s_energy[2*PART_W-1:PART_W];
  assign energy_2  = s_energy[E_W-1:2*PART_W];

  // Form six partial products, none wider than 16 by 16
  always @(posedge clk) begin
    lo_0_reg <= {{PART_W{1'b0}}, factor_lo} * {{PART_W{1'b0}}, energy_0};
    lo_1_reg <= {{PART_W{1'b0}}, factor_lo} * {{PART_W{1'b0}}, energy_1};
    lo_2_reg <= {{E_TOP_W{1'b0}}, factor_lo} * {{PART_W{1'b0}}, energy_2};
    hi_0_reg <= {{PART_W{1'b0}}, factor_hi} * {{F_HI_W{1'b0}}, energy_0};
    hi_1_reg <= {{PART_W{1'b0}}, factor_hi} * {{F_HI_W{1'b0}}, energy_1};
    hi_2_reg <= {{E_TOP_W{1'b0}}, factor_hi} * {{F_HI_W{1'b0}}, energy_2};
  end

  // Sum each factor slice's row. Slices 0 and 2 of a row do not overlap, so
  // they are joined and only slice 1 is added.
  assign row_lo_next = {lo_2_reg, lo_0_reg} +
      {{(ROW_LO_W - 3 * PART_W) {1'b0}}, lo_1_reg, {PART_W{1'b0}}};
  assign row_hi_next = {hi_2_reg, {(2 * PART_W - F_HI_W - PART_W) {1'b0}}, hi_0_reg} +
      {{(ROW_HI_W - 2 * PART_W - F_HI_W) {1'b0}}, hi_1_reg, {PART_W{1'b0}}};

  always @(posedge clk) begin
    row_lo_reg <= row_lo_next;
    row_hi_reg <= row_hi_next;
  end

  // Add the rows
  assign product_next = {{(PROD_W - ROW_LO_W) {1'b0}}, row_lo_reg} + {row_hi_reg, {PART_W{1'b0}}};

  always @(posedge clk) begin
    product_reg <= product_next;
  end

  // Keep the bits from the half position of k = 0 up, and fold the bits
  // below it into one
  always @(posedge clk) begin
    high_reg <= product_reg[PROD_W-1:FRAC-1];
    low_reg  <= |product_reg[FRAC-2:0];
  end

  // Shift by k, folding the bits shifted out into a sticky bit
  assign shifted    = high_reg >> s_shift;
  assign shift_mask = ~({HIGH_W{1'b1}} << s_shift);
  assign sticky     = |(high_reg & shift_mask);

  // Split at the half bit for half-to-even rounding
  assign quotient   = shifted[HIGH_W-1:1];
  assign half       = shifted[0];
  assign below_half = low_reg | sticky;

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
