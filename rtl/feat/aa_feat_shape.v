// Second moments and ring fractions of one cluster
`include "aa_defines.vh"

module aa_feat_shape #(
    parameter integer POS_W = 5
) (
    input  wire                      clk,
    input  wire [               1:0] operand_cluster,
    input  wire [   3*`AA_SUM_W-1:0] clus_sum_r0,
    input  wire [   3*`AA_SUM_W-1:0] clus_sum_r1,
    input  wire [   3*`AA_SUM_W-1:0] clus_sum_r2,
    input  wire [      `AA_E_W+11:0] sum_uu,
    input  wire [      `AA_E_W+11:0] sum_vv,
    input  wire [      `AA_E_W+11:0] sum_uv,
    input  wire [   `AA_RECIP_W-1:0] recip,
    input  wire [         POS_W-1:0] lead,
    input  wire [               8:0] mean_u,
    input  wire [               8:0] mean_v,
    output wire [`AA_RAW_FEAT_W-1:0] var_u,
    output wire [`AA_RAW_FEAT_W-1:0] var_v,
    output wire [`AA_RAW_FEAT_W-1:0] cov_uv,
    output wire [`AA_RAW_FEAT_W-1:0] frac_seed,
    output wire [`AA_RAW_FEAT_W-1:0] frac_ring1,
    output wire [`AA_RAW_FEAT_W-1:0] frac_ring2
);

  localparam integer RAW_W = `AA_RAW_FEAT_W;
  localparam integer SECOND_W = `AA_E_W + 12;
  localparam integer MEAN_W = 9;
  localparam integer MOMENT_W = 12;
  localparam integer FRACTION_W = 11;
  localparam integer SQUARE_W = 2 * MEAN_W;
  localparam integer SHAPE_W = MOMENT_W + 1;
  localparam integer MEAN_FRAC = 6;
  localparam integer RING_FRAC = 10;
  localparam integer SQUARE_SHIFT = 6;

  reg  [ 3*`AA_SUM_W-1:0] ring_sum_reg;
  wire [    MOMENT_W-1:0] ratio_uu;
  wire [    MOMENT_W-1:0] ratio_vv;
  wire [    MOMENT_W-1:0] ratio_uv;
  wire [3*FRACTION_W-1:0] fraction;
  reg  [    MOMENT_W-1:0] ratio_uu_reg;
  reg  [    MOMENT_W-1:0] ratio_vv_reg;
  reg  [    MOMENT_W-1:0] ratio_uv_reg;
  reg  [3*FRACTION_W-1:0] fraction_q1_reg;
  reg  [3*FRACTION_W-1:0] fraction_q2_reg;
  reg  [    SQUARE_W-1:0] square_u_reg;
  reg  [    SQUARE_W-1:0] square_v_reg;
  reg  [    SQUARE_W-1:0] cross_uv_reg;
  reg  [     SHAPE_W-1:0] var_u_reg;
  reg  [     SHAPE_W-1:0] var_v_reg;
  reg  [     SHAPE_W-1:0] cov_uv_reg;
  wire [SQUARE_SHIFT-1:0] unused_square_low;

  // Fetch the ring sums while aa_clus still holds them
  always @(posedge clk) begin
    case (operand_cluster)
      2'd0: begin
        ring_sum_reg <= {
          clus_sum_r2[0+:`AA_SUM_W], clus_sum_r1[0+:`AA_SUM_W], clus_sum_r0[0+:`AA_SUM_W]
        };
      end
      2'd1: begin
        ring_sum_reg <= {
          clus_sum_r2[`AA_SUM_W+:`AA_SUM_W],
          clus_sum_r1[`AA_SUM_W+:`AA_SUM_W],
          clus_sum_r0[`AA_SUM_W+:`AA_SUM_W]
        };
      end
      default: begin
        ring_sum_reg <= {
          clus_sum_r2[2*`AA_SUM_W+:`AA_SUM_W],
          clus_sum_r1[2*`AA_SUM_W+:`AA_SUM_W],
          clus_sum_r0[2*`AA_SUM_W+:`AA_SUM_W]
        };
      end
    endcase
  end

  // Divide by the cluster energy
  aa_feat_ratio #(
      .A_W  (SECOND_W),
      .FRAC (MEAN_FRAC),
      .OUT_W(MOMENT_W),
      .POS_W(POS_W)
  ) u_ratio_uu (
      .clk    (clk),
      .operand(sum_uu),
      .recip  (recip),
      .lead   (lead),
      .ratio  (ratio_uu)
  );

  aa_feat_ratio #(
      .A_W  (SECOND_W),
      .FRAC (MEAN_FRAC),
      .OUT_W(MOMENT_W),
      .POS_W(POS_W)
  ) u_ratio_vv (
      .clk    (clk),
      .operand(sum_vv),
      .recip  (recip),
      .lead   (lead),
      .ratio  (ratio_vv)
  );

  aa_feat_ratio #(
      .A_W  (SECOND_W),
      .FRAC (MEAN_FRAC),
      .OUT_W(MOMENT_W),
      .POS_W(POS_W)
  ) u_ratio_uv (
      .clk    (clk),
      .operand(sum_uv),
      .recip  (recip),
      .lead   (lead),
      .ratio  (ratio_uv)
  );

  genvar i;
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_fraction
      aa_feat_ratio #(
          .A_W  (`AA_SUM_W),
          .FRAC (RING_FRAC),
          .OUT_W(FRACTION_W),
          .POS_W(POS_W)
      ) u_ratio_ring (
          .clk    (clk),
          .operand(ring_sum_reg[`AA_SUM_W*i+:`AA_SUM_W]),
          .recip  (recip),
          .lead   (lead),
          .ratio  (fraction[FRACTION_W*i+:FRACTION_W])
      );
    end
  endgenerate

  // Square the centroid
  always @(posedge clk) begin
    square_u_reg    <= mean_u * mean_u;
    square_v_reg    <= mean_v * mean_v;
    cross_uv_reg    <= mean_u * mean_v;
    ratio_uu_reg    <= ratio_uu;
    ratio_vv_reg    <= ratio_vv;
    ratio_uv_reg    <= ratio_uv;
    fraction_q1_reg <= fraction;
  end

  // Subtract the squared centroid
  assign unused_square_low = square_u_reg[0+:SQUARE_SHIFT] ^ square_v_reg[0+:SQUARE_SHIFT] ^
                             cross_uv_reg[0+:SQUARE_SHIFT];

  always @(posedge clk) begin
    var_u_reg       <= {1'b0, ratio_uu_reg} - {1'b0, square_u_reg[SQUARE_W-1:SQUARE_SHIFT]};
    var_v_reg       <= {1'b0, ratio_vv_reg} - {1'b0, square_v_reg[SQUARE_W-1:SQUARE_SHIFT]};
    cov_uv_reg      <= {1'b0, ratio_uv_reg} - {1'b0, cross_uv_reg[SQUARE_W-1:SQUARE_SHIFT]};
    fraction_q2_reg <= fraction_q1_reg;
  end

  assign var_u = {{(RAW_W - SHAPE_W) {var_u_reg[SHAPE_W-1]}}, var_u_reg};
  assign var_v = {{(RAW_W - SHAPE_W) {var_v_reg[SHAPE_W-1]}}, var_v_reg};
  assign cov_uv = {{(RAW_W - SHAPE_W) {cov_uv_reg[SHAPE_W-1]}}, cov_uv_reg};
  assign frac_seed = {{(RAW_W - FRACTION_W) {1'b0}}, fraction_q2_reg[0+:FRACTION_W]};
  assign frac_ring1 = {{(RAW_W - FRACTION_W) {1'b0}}, fraction_q2_reg[FRACTION_W+:FRACTION_W]};
  assign frac_ring2 = {{(RAW_W - FRACTION_W) {1'b0}}, fraction_q2_reg[2*FRACTION_W+:FRACTION_W]};

endmodule
