// Exponential stage merged iterations
`include "aa_defines.vh"
`include "aa_exp_tables.vh"

module aa_exp_merge (
    input  wire                    clk,
    input  wire [  `AA_CORR_W-1:0] s_z,
    output wire [`AA_EXP_XC_W-1:0] m_x,
    output wire [ `AA_EXP_Z_W-1:0] m_z
);

  localparam integer MERGED = `AA_EXP_MERGED;
  localparam integer PATTERNS = 1 << MERGED;
  localparam integer NODES = PATTERNS - 1;
  localparam integer THRESH_W = `AA_EXP_THRESH_W;
  localparam integer XC_W = `AA_EXP_XC_W;
  localparam integer ZC_W = `AA_EXP_ZC_W;
  localparam integer Z_W = `AA_EXP_Z_W;
  localparam integer SCALE = `AA_EXP_Z_FRAC - `AA_CORR_FRAC;
  localparam integer KEEP_W = Z_W - SCALE;

  localparam [NODES*THRESH_W-1:0] THRESH = `AA_EXP_THRESH_TABLE;
  localparam [PATTERNS*XC_W-1:0] X_TABLE = `AA_EXP_X_TABLE;
  localparam [PATTERNS*ZC_W-1:0] Z_TABLE = `AA_EXP_Z_TABLE;

  wire signed [THRESH_W-1:0] z_wide;
  wire        [   NODES-1:0] at_least;
  wire        [         1:0] level1;
  wire        [         3:0] level2;
  wire        [         7:0] level3;
  wire        [        15:0] level4;
  wire                       d1;
  wire                       d2;
  wire                       d3;
  wire                       d4;
  wire                       d5;
  reg         [  MERGED-1:0] pattern_reg;
  reg         [  KEEP_W-1:0] z_low_reg;
  wire        [    XC_W-1:0] x_rom       [0:PATTERNS-1];
  wire        [     Z_W-1:0] z_rom       [0:PATTERNS-1];
  wire        [    XC_W-1:0] x_next;
  wire        [     Z_W-1:0] z_offset;
  wire        [     Z_W-1:0] z_next;
  reg         [    XC_W-1:0] x_reg;
  reg         [     Z_W-1:0] z_reg;

  // Compare against every threshold at once
  assign z_wide = {s_z[`AA_CORR_W-1], s_z};

  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_compare
      assign at_least[node] = z_wide >= $signed(THRESH[node*THRESH_W+:THRESH_W]);
    end
  endgenerate

  // Unpack the tables
  genvar entry;
  generate
    for (entry = 0; entry < PATTERNS; entry = entry + 1) begin : g_rom
      assign x_rom[entry] = X_TABLE[entry*XC_W+:XC_W];
      assign z_rom[entry] = Z_TABLE[entry*ZC_W+:Z_W];
    end
  endgenerate

  // Walk the direction tree, one level per merged iteration
  assign level1 = at_least[2:1];
  assign level2 = at_least[6:3];
  assign level3 = at_least[14:7];
  assign level4 = at_least[30:15];

  assign d1 = at_least[0];
  assign d2 = level1[d1];
  assign d3 = level2[{d1, d2}];
  assign d4 = level3[{d1, d2, d3}];
  assign d5 = level4[{d1, d2, d3, d4}];

  // Keep only the input bits that reach the z register
  always @(posedge clk) begin
    pattern_reg <= {d1, d2, d3, d4, d5};
    z_low_reg   <= s_z[KEEP_W-1:0];
  end

  // Look up x and z after the merged iterations
  assign x_next   = x_rom[pattern_reg];
  assign z_offset = z_rom[pattern_reg];

  // The exact difference always fits in Z_W bits, so the upper bits of both
  // operands can be dropped and the subtraction wraps harmlessly.
  assign z_next   = {z_low_reg, {SCALE{1'b0}}} - z_offset;

  always @(posedge clk) begin
    x_reg <= x_next;
    z_reg <= z_next;
  end

  assign m_x = x_reg;
  assign m_z = z_reg;

endmodule
