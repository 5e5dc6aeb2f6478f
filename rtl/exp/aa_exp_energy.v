// Exponential stage energy gain multiply
`include "aa_defines.vh"
`include "aa_exp_tables.vh"

module aa_exp_energy (
    input  wire                    clk,
    input  wire [   `AA_SUM_W-1:0] s_energy,
    output wire [`AA_EXP_EG_W-1:0] m_energy
);

  localparam integer E_W = `AA_SUM_W;
  localparam integer G_W = `AA_EXP_GAIN_W;
  localparam integer EG_W = `AA_EXP_EG_W;
  localparam integer PART_W = 16;
  localparam integer E_HI_W = E_W - PART_W;
  localparam integer G_HI_W = G_W - PART_W;
  localparam integer CROSS_W = PART_W + E_HI_W + 1;

  localparam [G_W-1:0] GAIN = `AA_EXP_GAIN;

  wire [       PART_W-1:0] energy_lo;
  wire [       E_HI_W-1:0] energy_hi;
  wire [       PART_W-1:0] gain_lo;
  wire [       G_HI_W-1:0] gain_hi;
  reg  [     2*PART_W-1:0] lo_lo_reg;
  reg  [PART_W+G_HI_W-1:0] lo_hi_reg;
  reg  [E_HI_W+PART_W-1:0] hi_lo_reg;
  reg  [E_HI_W+G_HI_W-1:0] hi_hi_reg;
  reg  [      CROSS_W-1:0] cross_reg;
  reg  [         EG_W-1:0] outer_reg;
  wire [         EG_W-1:0] product_next;
  reg  [         EG_W-1:0] product_reg;

  assign energy_lo = s_energy[PART_W-1:0];
  assign energy_hi = s_energy[E_W-1:PART_W];
  assign gain_lo   = GAIN[PART_W-1:0];
  assign gain_hi   = GAIN[G_W-1:PART_W];

  // Form partial products, none wider than 16 by 16
  always @(posedge clk) begin
    lo_lo_reg <= {{PART_W{1'b0}}, energy_lo} * {{PART_W{1'b0}}, gain_lo};
    lo_hi_reg <= {{G_HI_W{1'b0}}, energy_lo} * {{PART_W{1'b0}}, gain_hi};
    hi_lo_reg <= {{PART_W{1'b0}}, energy_hi} * {{E_HI_W{1'b0}}, gain_lo};
    hi_hi_reg <= {{G_HI_W{1'b0}}, energy_hi} * {{E_HI_W{1'b0}}, gain_hi};
  end

  // Add the two cross terms. The outer terms do not overlap, so they are
  // joined without an adder.
  always @(posedge clk) begin
    cross_reg <= {{(CROSS_W - PART_W - G_HI_W) {1'b0}}, lo_hi_reg} +
        {{(CROSS_W - E_HI_W - PART_W) {1'b0}}, hi_lo_reg};
    outer_reg <= {hi_hi_reg, lo_lo_reg};
  end

  // Add the cross sum at bit 16
  assign product_next = outer_reg + {{(EG_W - CROSS_W - PART_W) {1'b0}}, cross_reg, {PART_W{1'b0}}};

  always @(posedge clk) begin
    product_reg <= product_next;
  end

  assign m_energy = product_reg;

endmodule
