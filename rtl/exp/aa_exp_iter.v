// Exponential stage single iteration
`include "aa_exp_tables.vh"

module aa_exp_iter #(
    parameter integer SHIFT = 5,
    parameter integer FRAC_IN = 14,
    parameter integer FRAC_OUT = 19,
    parameter [`AA_EXP_Z_W-1:0] ATANH = 0
) (
    input  wire                   clk,
    input  wire [    FRAC_IN+1:0] s_x,
    input  wire [`AA_EXP_Z_W-1:0] s_z,
    output wire [   FRAC_OUT+1:0] m_x,
    output wire [`AA_EXP_Z_W-1:0] m_z
);

  localparam integer X_W = FRAC_OUT + 2;
  localparam integer Z_W = `AA_EXP_Z_W;

  wire           positive;
  wire [X_W-1:0] x_aligned;
  wire [X_W-1:0] x_term;
  wire [X_W-1:0] x_next;
  wire [Z_W-1:0] z_next;
  reg  [X_W-1:0] x_reg;
  reg  [Z_W-1:0] z_reg;

  // Take the direction from the sign of z
  assign positive = ~s_z[Z_W-1];

  // Widen x by the new fraction bits
  generate
    if (FRAC_OUT > FRAC_IN) begin : g_widen
      assign x_aligned = {s_x, {(FRAC_OUT - FRAC_IN) {1'b0}}};
    end else begin : g_keep
      assign x_aligned = s_x;
    end
  endgenerate

  // Rotate x and z, subtracting as add of the complement
  assign x_term = x_aligned >> SHIFT;
  assign x_next = x_aligned + (x_term ^ {X_W{~positive}}) + {{(X_W - 1) {1'b0}}, ~positive};
  assign z_next = positive ? s_z - ATANH : s_z + ATANH;

  always @(posedge clk) begin
    x_reg <= x_next;
    z_reg <= z_next;
  end

  assign m_x = x_reg;
  assign m_z = z_reg;

endmodule
