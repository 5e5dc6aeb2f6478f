// Exponential stage hyperbolic CORDIC
`include "aa_defines.vh"
`include "aa_exp_tables.vh"

module aa_exp_cordic (
    input  wire                   clk,
    input  wire [ `AA_CORR_W-1:0] s_z,
    output wire [`AA_EXP_X_W-1:0] m_x
);

  localparam integer ITERS = `AA_EXP_ITERS;
  localparam integer MERGED = `AA_EXP_MERGED;
  localparam integer X_FRAC = `AA_EXP_X_FRAC;
  localparam integer X_W = `AA_EXP_X_W;
  localparam integer Z_W = `AA_EXP_Z_W;
  localparam integer ATANH_W = `AA_EXP_ATANH_W;
  localparam integer SHIFT_W = 5;

  localparam [ITERS*SHIFT_W-1:0] SHIFTS = `AA_EXP_SHIFT_TABLE;
  localparam [ITERS*ATANH_W-1:0] ATANHS = `AA_EXP_ATANH_TABLE;

  // Split the iterations by how x grows
  localparam integer FIRST = MERGED;
  localparam integer SECOND = MERGED + 1;
  localparam integer UNIFORM = ITERS - MERGED - 3;
  localparam integer LAST = ITERS - 1;

  // Read the shift of an iteration
  function integer shift_of;
    input integer index;
    begin
      shift_of = {{(32 - SHIFT_W) {1'b0}}, SHIFTS[index*SHIFT_W+:SHIFT_W]};
    end
  endfunction

  // Count the fraction bits of x after some iterations
  function integer frac_after;
    input integer count;
    integer j;
    integer width;
    begin
      width = 0;
      for (j = 0; j < count; j = j + 1) begin
        width = width + shift_of(j);
        if (width > X_FRAC) begin
          width = X_FRAC;
        end
      end
      frac_after = width;
    end
  endfunction

  localparam integer FRAC_MERGED = frac_after(MERGED);
  localparam integer FRAC_FIRST = frac_after(FIRST + 1);
  localparam integer FRAC_SECOND = frac_after(SECOND + 1);

  wire [    FRAC_MERGED+1:0] x_merged;
  wire [            Z_W-1:0] z_merged;
  wire [     FRAC_FIRST+1:0] x_first;
  wire [            Z_W-1:0] z_first;
  wire [(UNIFORM+1)*X_W-1:0] x_chain;
  wire [(UNIFORM+1)*Z_W-1:0] z_chain;
  wire [            X_W-1:0] x_before_last;
  wire [            Z_W-1:0] z_before_last;
  wire [            X_W-1:0] x_last_term;
  wire [            X_W-1:0] x_last_next;
  reg  [            X_W-1:0] x_last_reg;

  // Run iterations 1 to 5 in one stage
  aa_exp_merge u_merge (
      .clk(clk),
      .s_z(s_z),
      .m_x(x_merged),
      .m_z(z_merged)
  );

  // Widen x to its full fraction
  aa_exp_iter #(
      .SHIFT   (shift_of(FIRST)),
      .FRAC_IN (FRAC_MERGED),
      .FRAC_OUT(FRAC_FIRST),
      .ATANH   (ATANHS[FIRST*ATANH_W+:Z_W])
  ) u_iter_first (
      .clk(clk),
      .s_x(x_merged),
      .s_z(z_merged),
      .m_x(x_first),
      .m_z(z_first)
  );

  aa_exp_iter #(
      .SHIFT   (shift_of(SECOND)),
      .FRAC_IN (FRAC_FIRST),
      .FRAC_OUT(FRAC_SECOND),
      .ATANH   (ATANHS[SECOND*ATANH_W+:Z_W])
  ) u_iter_second (
      .clk(clk),
      .s_x(x_first),
      .s_z(z_first),
      .m_x(x_chain[X_W-1:0]),
      .m_z(z_chain[Z_W-1:0])
  );

  // Run the full-width iterations
  genvar step;
  generate
    for (step = 0; step < UNIFORM; step = step + 1) begin : g_iter
      aa_exp_iter #(
          .SHIFT   (shift_of(SECOND + 1 + step)),
          .FRAC_IN (X_FRAC),
          .FRAC_OUT(X_FRAC),
          .ATANH   (ATANHS[(SECOND+1+step)*ATANH_W+:Z_W])
      ) u_iter (
          .clk(clk),
          .s_x(x_chain[step*X_W+:X_W]),
          .s_z(z_chain[step*Z_W+:Z_W]),
          .m_x(x_chain[(step+1)*X_W+:X_W]),
          .m_z(z_chain[(step+1)*Z_W+:Z_W])
      );
    end
  endgenerate

  assign x_before_last = x_chain[UNIFORM*X_W+:X_W];
  assign z_before_last = z_chain[UNIFORM*Z_W+:Z_W];

  // Finish with x only, z is no longer needed
  assign x_last_term = x_before_last >> shift_of(LAST);
  assign x_last_next = z_before_last[Z_W-1] ? x_before_last - x_last_term :
      x_before_last + x_last_term;

  always @(posedge clk) begin
    x_last_reg <= x_last_next;
  end

  // Hand x on with the gain still in it
  assign m_x = x_last_reg;

endmodule
