// Energy-weighted coordinate sums of one cluster
`include "aa_defines.vh"

module aa_feat_moments #(
    parameter [4:0] KEPT_SUMS = 5'b11111
) (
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

  // Sums in KEPT_SUMS, and the projections and weighted sums they need
  localparam integer SUM_U = 0;
  localparam integer SUM_V = 1;
  localparam integer SUM_UU = 2;
  localparam integer SUM_VV = 3;
  localparam integer SUM_UV = 4;
  localparam [0:0] CROSS_USED = KEPT_SUMS[SUM_UV];
  localparam [0:0] SQUARE_U_USED = KEPT_SUMS[SUM_UU] | CROSS_USED;
  localparam [0:0] SQUARE_V_USED = KEPT_SUMS[SUM_VV] | CROSS_USED;
  localparam [0:0] COLUMNS_USED = KEPT_SUMS[SUM_U] | SQUARE_U_USED;
  localparam [0:0] ROWS_USED = KEPT_SUMS[SUM_V] | SQUARE_V_USED;

  // Group weights, group 0 in the low field
  localparam [23:0] WEIGHT_LINEAR = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};

  wire [8*GROUP_W-1:0] column_sum;
  wire [8*GROUP_W-1:0] row_sum;
  wire [  FIRST_W-1:0] total_u;
  wire [  FIRST_W-1:0] total_v;

  reg  [2*FIRST_W-1:0] delay_u_reg;
  reg  [2*FIRST_W-1:0] delay_v_reg;

  // Project onto columns and rows
  generate
    if (COLUMNS_USED) begin : g_columns
      aa_feat_project #(
          .AXIS(0)
      ) u_columns (
          .clk      (clk),
          .energy   (energy),
          .group_sum(column_sum)
      );
    end else begin : g_no_columns
      wire unused_columns;

      assign column_sum = {(8 * GROUP_W) {1'b0}};
      assign unused_columns = ^column_sum;
    end

    if (ROWS_USED) begin : g_rows
      aa_feat_project #(
          .AXIS(1)
      ) u_rows (
          .clk      (clk),
          .energy   (energy),
          .group_sum(row_sum)
      );
    end else begin : g_no_rows
      wire unused_rows;

      assign row_sum = {(8 * GROUP_W) {1'b0}};
      assign unused_rows = ^row_sum;
    end
  endgenerate

  // First moments
  generate
    if (KEPT_SUMS[SUM_U]) begin : g_sum_u
      aa_feat_wsum #(
          .IN_W    (GROUP_W),
          .WEIGHT_W(3),
          .WEIGHTS (WEIGHT_LINEAR)
      ) u_sum_u (
          .clk      (clk),
          .group_sum(column_sum),
          .total    (total_u)
      );
    end else begin : g_no_sum_u
      assign total_u = {FIRST_W{1'b0}};
    end

    if (KEPT_SUMS[SUM_V]) begin : g_sum_v
      aa_feat_wsum #(
          .IN_W    (GROUP_W),
          .WEIGHT_W(3),
          .WEIGHTS (WEIGHT_LINEAR)
      ) u_sum_v (
          .clk      (clk),
          .group_sum(row_sum),
          .total    (total_v)
      );
    end else begin : g_no_sum_v
      assign total_v = {FIRST_W{1'b0}};
    end
  endgenerate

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

  wire [SECOND_W-1:0] total_uu;
  wire [SECOND_W-1:0] total_vv;
  wire [  DIAG_W-1:0] total_dd;
  wire [SECOND_W-1:0] half_difference;
  wire                unused_parity;

  reg  [SECOND_W-1:0] total_uu_reg;
  reg  [SECOND_W-1:0] total_vv_reg;
  reg  [  SECOND_W:0] total_square_reg;
  reg  [  DIAG_W-1:0] total_dd_reg;
  reg  [SECOND_W-1:0] delay_uu_reg;
  reg  [SECOND_W-1:0] delay_vv_reg;
  reg  [SECOND_W-1:0] sum_uv_reg;

  // Project onto the diagonals u - v, and form the second moments
  generate
    if (SQUARE_U_USED) begin : g_sum_uu
      aa_feat_wsum #(
          .IN_W    (GROUP_W),
          .WEIGHT_W(6),
          .WEIGHTS (WEIGHT_SQUARE)
      ) u_sum_uu (
          .clk      (clk),
          .group_sum(column_sum),
          .total    (total_uu)
      );
    end else begin : g_no_sum_uu
      assign total_uu = {SECOND_W{1'b0}};
    end

    if (SQUARE_V_USED) begin : g_sum_vv
      aa_feat_wsum #(
          .IN_W    (GROUP_W),
          .WEIGHT_W(6),
          .WEIGHTS (WEIGHT_SQUARE)
      ) u_sum_vv (
          .clk      (clk),
          .group_sum(row_sum),
          .total    (total_vv)
      );
    end else begin : g_no_sum_vv
      assign total_vv = {SECOND_W{1'b0}};
    end

    if (CROSS_USED) begin : g_sum_dd
      wire [8*GROUP_W-1:0] diag_sum;

      aa_feat_project #(
          .AXIS(2)
      ) u_diagonals (
          .clk      (clk),
          .energy   (energy),
          .group_sum(diag_sum)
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
    end else begin : g_no_sum_dd
      assign total_dd = {DIAG_W{1'b0}};
    end
  endgenerate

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
