// Energy-weighted coordinate sums of one cluster
`include "aa_defines.vh"

module aa_feat_moments (
    input  wire                clk,
    input  wire [`AA_ES_W-1:0] energy,
    output wire [ `AA_E_W+8:0] sum_u,
    output wire [ `AA_E_W+8:0] sum_v,
    output wire [`AA_E_W+11:0] sum_uu,
    output wire [`AA_E_W+11:0] sum_vv,
    output wire [`AA_E_W+11:0] sum_uv
);

  localparam integer GROUP_W = `AA_E_W + 3;
  localparam integer FIRST_W = GROUP_W + 3 + 3;
  localparam integer SECOND_W = GROUP_W + 6 + 3;

  // Group weights, group 0 in the low field
  localparam [23:0] WEIGHT_LINEAR = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};

  wire [8*GROUP_W-1:0] column_sum;
  wire [8*GROUP_W-1:0] row_sum;
  wire [  FIRST_W-1:0] total_u;
  wire [  FIRST_W-1:0] total_v;

  reg  [2*FIRST_W-1:0] delay_u_reg;
  reg  [2*FIRST_W-1:0] delay_v_reg;

  // Project onto columns and rows
  aa_feat_project #(
      .AXIS(0)
  ) u_columns (
      .clk      (clk),
      .energy   (energy),
      .group_sum(column_sum)
  );

  aa_feat_project #(
      .AXIS(1)
  ) u_rows (
      .clk      (clk),
      .energy   (energy),
      .group_sum(row_sum)
  );

  // First moments
  aa_feat_wsum #(
      .IN_W    (GROUP_W),
      .WEIGHT_W(3),
      .WEIGHTS (WEIGHT_LINEAR)
  ) u_sum_u (
      .clk      (clk),
      .group_sum(column_sum),
      .total    (total_u)
  );

  aa_feat_wsum #(
      .IN_W    (GROUP_W),
      .WEIGHT_W(3),
      .WEIGHTS (WEIGHT_LINEAR)
  ) u_sum_v (
      .clk      (clk),
      .group_sum(row_sum),
      .total    (total_v)
  );

  // Align with the second moments
  always @(posedge clk) begin
    delay_u_reg <= {delay_u_reg[0+:FIRST_W], total_u};
    delay_v_reg <= {delay_v_reg[0+:FIRST_W], total_v};
  end

  assign sum_u = delay_u_reg[FIRST_W+:FIRST_W];
  assign sum_v = delay_v_reg[FIRST_W+:FIRST_W];

`ifdef AA_NO_SHAPE
  assign sum_uu = {SECOND_W{1'b0}};
  assign sum_vv = {SECOND_W{1'b0}};
  assign sum_uv = {SECOND_W{1'b0}};
`else
  localparam integer DIAG_W = GROUP_W + 5 + 3;
  localparam [47:0] WEIGHT_SQUARE = {6'd49, 6'd36, 6'd25, 6'd16, 6'd9, 6'd4, 6'd1, 6'd0};
  localparam [39:0] WEIGHT_DIAG = {5'd9, 5'd4, 5'd1, 5'd0, 5'd1, 5'd4, 5'd9, 5'd16};

  wire [8*GROUP_W-1:0] diag_sum;
  wire [ SECOND_W-1:0] total_uu;
  wire [ SECOND_W-1:0] total_vv;
  wire [   DIAG_W-1:0] total_dd;
  wire [ SECOND_W-1:0] half_difference;
  wire                 unused_parity;

  reg  [ SECOND_W-1:0] total_uu_reg;
  reg  [ SECOND_W-1:0] total_vv_reg;
  reg  [   SECOND_W:0] total_square_reg;
  reg  [   DIAG_W-1:0] total_dd_reg;
  reg  [ SECOND_W-1:0] delay_uu_reg;
  reg  [ SECOND_W-1:0] delay_vv_reg;
  reg  [ SECOND_W-1:0] sum_uv_reg;

  // Project onto the diagonals u - v
  aa_feat_project #(
      .AXIS(2)
  ) u_diagonals (
      .clk      (clk),
      .energy   (energy),
      .group_sum(diag_sum)
  );

  // Second moments
  aa_feat_wsum #(
      .IN_W    (GROUP_W),
      .WEIGHT_W(6),
      .WEIGHTS (WEIGHT_SQUARE)
  ) u_sum_uu (
      .clk      (clk),
      .group_sum(column_sum),
      .total    (total_uu)
  );

  aa_feat_wsum #(
      .IN_W    (GROUP_W),
      .WEIGHT_W(6),
      .WEIGHTS (WEIGHT_SQUARE)
  ) u_sum_vv (
      .clk      (clk),
      .group_sum(row_sum),
      .total    (total_vv)
  );

  aa_feat_wsum #(
      .IN_W    (GROUP_W),
      .WEIGHT_W(5),
      .WEIGHTS (WEIGHT_DIAG)
  ) u_sum_dd (
      .clk      (clk),
      .group_sum(diag_sum),
      .total    (total_dd)
  );

  // Form SUV as (SUU + SVV - SDD) / 2 over two stages; the difference is always even
  assign {half_difference, unused_parity} = total_square_reg - {2'b00, total_dd_reg};

  always @(posedge clk) begin
    total_square_reg <= {1'b0, total_uu} + {1'b0, total_vv};
    total_dd_reg     <= total_dd;
    total_uu_reg     <= total_uu;
    total_vv_reg     <= total_vv;
    delay_uu_reg     <= total_uu_reg;
    delay_vv_reg     <= total_vv_reg;
    sum_uv_reg       <= half_difference;
  end

  assign sum_uu = delay_uu_reg;
  assign sum_vv = delay_vv_reg;
  assign sum_uv = sum_uv_reg;
`endif

endmodule
