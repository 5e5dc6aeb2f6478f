// Ratio of a cluster sum to the cluster energy
`include "aa_defines.vh"

module aa_feat_ratio #(
    parameter integer A_W   = 30,
    parameter integer FRAC  = 6,
    parameter integer OUT_W = 12,
    parameter integer POS_W = 5
) (
    input  wire                   clk,
    input  wire [        A_W-1:0] operand,
    input  wire [`AA_RECIP_W-1:0] recip,
    input  wire [      POS_W-1:0] lead,
    output wire [      OUT_W-1:0] ratio
);

  localparam integer LO_W = (A_W + 1) / 2;
  localparam integer HI_W = A_W - LO_W;
  localparam integer LO_PROD_W = LO_W + `AA_RECIP_W;
  localparam integer HI_PROD_W = HI_W + `AA_RECIP_W;
  localparam integer FULL_W = A_W + `AA_RECIP_W;
  localparam integer SHIFT_W = POS_W + 1;
  localparam integer SHIFT_BIAS_I = `AA_RECIP_FRAC - FRAC;
  localparam [SHIFT_W-1:0] SHIFT_BIAS = SHIFT_BIAS_I[SHIFT_W-1:0];

  reg  [         A_W-1:0] operand_reg;
  reg  [ `AA_RECIP_W-1:0] recip_reg;
  reg  [       POS_W-1:0] lead_reg;
  reg  [   LO_PROD_W-1:0] low_reg;
  reg  [   HI_PROD_W-1:0] high_reg;
  reg  [     SHIFT_W-1:0] shift_reg;
  reg  [      FULL_W-1:0] full_reg;
  reg  [     SHIFT_W-1:0] full_shift_reg;
  reg  [       OUT_W-1:0] ratio_reg;

  wire [FULL_W-OUT_W-1:0] unused_high;
  wire [       OUT_W-1:0] quotient;

  // Take a local copy of the operands. The reciprocal fans out to every ratio,
  // so its buffer tree gets a cycle of its own ahead of the multipliers.
  always @(posedge clk) begin
    operand_reg <= operand;
    recip_reg   <= recip;
    lead_reg    <= lead;
  end

  // Split the product over two multipliers
  always @(posedge clk) begin
    low_reg   <= {{`AA_RECIP_W{1'b0}}, operand_reg[0+:LO_W]} * {{LO_W{1'b0}}, recip_reg};
    high_reg  <= {{`AA_RECIP_W{1'b0}}, operand_reg[LO_W+:HI_W]} * {{HI_W{1'b0}}, recip_reg};
    shift_reg <= {1'b0, lead_reg} + SHIFT_BIAS;
  end

  // Add the partial products
  always @(posedge clk) begin
    full_reg       <= {high_reg, {LO_W{1'b0}}} + {{(FULL_W - LO_PROD_W) {1'b0}}, low_reg};
    full_shift_reg <= shift_reg;
  end

  // Scale down by 2^(s+16-F)
  assign {unused_high, quotient} = full_reg >> full_shift_reg;

  always @(posedge clk) begin
    ratio_reg <= quotient;
  end

  assign ratio = ratio_reg;

endmodule
