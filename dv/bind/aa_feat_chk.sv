// Feature extraction checker
`include "aa_defines.vh"

module aa_feat_chk (
    input wire                                   clk,
    input wire [                `AA_PHASE_W-1:0] phase,
    input wire [               `AA_NUM_CLUS-1:0] clus_valid,
    input wire [   `AA_NUM_CLUS*`AA_FEATS_W-1:0] feat_x,
    input wire [               `AA_NUM_CLUS-1:0] feat_valid,
    input wire [               `AA_NUM_CLUS-1:0] feat_sat,
    input wire [     `AA_NUM_CLUS*`AA_SUM_W-1:0] sb_energy,
    input wire [    `AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_u,
    input wire [    `AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_v,
    input wire [               `AA_NUM_CLUS-1:0] sb_link_err,
    input wire [                   `AA_BC_W-1:0] sb_bc,
    input wire [                  `AA_XST_W-1:0] sb_status,
    input wire [                `AA_RECIP_W-1:0] recip,
    input wire [`AA_NUM_FEAT*`AA_RAW_FEAT_W-1:0] raw_feature,
    input wire [                            1:0] std_cluster,
    input wire [               `AA_NUM_CLUS-1:0] cap_valid_reg,
    input wire [                  `AA_E_W+8:0] ratio_operand,
    input wire [      `AA_E_W+9+`AA_RECIP_W-1:0] ratio_full,
    input wire [         `AA_FEAT_SCALE_W-1:0] std_scale,
    input wire signed [       `AA_RAW_FEAT_W:0] std_diff,
    input wire signed [`AA_RAW_FEAT_W+`AA_FEAT_SCALE_W+1:0] std_product
);

  localparam bit [`AA_PHASE_W-1:0] OUTPUT_PHASE = `AA_T_FEAT % `AA_CYCLES;
  // The reciprocal of cluster 0 leaves the divider in cycle 46, while aa_clus still holds the slot
  localparam int RECIP_PHASE = (`AA_T_CLUS + 11) % `AA_CYCLES;
  localparam int PIPE_DEPTH = 16;
  localparam int RAW_W = `AA_RAW_FEAT_W;

  localparam int RATIO_W = `AA_E_W + 9 + `AA_RECIP_W;
  localparam int RATIO_LATENCY = 2;
  localparam int STD_W = `AA_RAW_FEAT_W + `AA_FEAT_SCALE_W + 2;
  localparam int STD_LATENCY = 2;

  // The means of a valid cluster lie on the grid, at most 7 with 6 fraction bits
  localparam int MEAN_FRAC = `AA_UBAR_W - `AA_COORD_W;
  localparam int MEAN_MAX = ((1 << `AA_COORD_W) - 1) << MEAN_FRAC;

  int unsigned cycles_run;
  bit loaded;

  initial begin
    cycles_run = 0;
    loaded = 1'b0;
  end

  always @(posedge clk) begin
    if (cycles_run < PIPE_DEPTH) cycles_run <= cycles_run + 1;
    if (phase == OUTPUT_PHASE) loaded <= 1'b1;
  end

  // Outputs move only at the output phase
  a_hold :
  assert property (@(posedge clk) disable iff (!loaded) (phase != OUTPUT_PHASE) |=> $stable(
      {feat_x, feat_valid, feat_sat, sb_energy, sb_u, sb_v, sb_link_err, sb_bc, sb_status}
  ));

  genvar c;
  generate
    for (c = 0; c < `AA_NUM_CLUS; c = c + 1) begin : g_cluster
      // Empty slots carry zeros and no flags
      a_empty :
      assert property (@(posedge clk) disable iff (!loaded)
        !feat_valid[c] |-> (feat_x[`AA_FEATS_W*c+:`AA_FEATS_W] == '0) && !feat_sat[c] &&
          (sb_energy[`AA_SUM_W*c+:`AA_SUM_W] == '0) &&
          (sb_u[`AA_UBAR_W*c+:`AA_UBAR_W] == '0) &&
          (sb_v[`AA_UBAR_W*c+:`AA_UBAR_W] == '0) && !sb_link_err[c]);

      a_mean_range :
      assert property (@(posedge clk) disable iff (!loaded)
        feat_valid[c] |-> (int'(sb_u[`AA_UBAR_W*c+:`AA_UBAR_W]) <= MEAN_MAX) &&
          (int'(sb_v[`AA_UBAR_W*c+:`AA_UBAR_W]) <= MEAN_MAX));

      // The reciprocal of a valid cluster lies in [2^15, 2^16], 2^15 being reached for E = 2^(s+1) - 1
      // with s of 15 or more
      a_recip_range :
      assert property (@(posedge clk) disable iff (cycles_run < PIPE_DEPTH)
        (phase == `AA_PHASE_W'((RECIP_PHASE + c) % `AA_CYCLES)) && clus_valid[c] |->
          (recip >= (1 << 15)) && (recip <= (1 << 16)));
    end
  endgenerate

  // Variances cannot go negative, because floor(ubar^2 / 64) never exceeds ratio(SUU, 6)
  a_variance :
  assert property (@(posedge clk) disable iff (!loaded)
    (std_cluster != 2'd3) && cap_valid_reg[std_cluster] |->
      !raw_feature[RAW_W*`AA_SHAPE_FIRST+RAW_W-1] && !raw_feature[RAW_W*(`AA_SHAPE_FIRST+1)+RAW_W-1]);

  // The split ratio product of the u centroid matches a plain multiply
  a_ratio_product :
  assert property (@(posedge clk) disable iff (cycles_run < PIPE_DEPTH)
    ratio_full == RATIO_W'($past(ratio_operand, RATIO_LATENCY)) *
                  RATIO_W'($past(recip, RATIO_LATENCY)));

  // The two scale halves of the first feature add up to its full product
  a_std_product :
  assert property (@(posedge clk) disable iff (cycles_run < PIPE_DEPTH)
    std_product == STD_W'($past(std_diff, STD_LATENCY)) *
                   $signed({1'b0, $past(std_scale, STD_LATENCY)}));

endmodule

bind aa_feat aa_feat_chk u_feat_chk (
    .clk          (clk),
    .phase        (phase),
    .clus_valid   (clus_valid),
    .feat_x       (feat_x),
    .feat_valid   (feat_valid),
    .feat_sat     (feat_sat),
    .sb_energy    (sb_energy),
    .sb_u         (sb_u),
    .sb_v         (sb_v),
    .sb_link_err  (sb_link_err),
    .sb_bc        (sb_bc),
    .sb_status    (sb_status),
    .recip        (recip),
    .raw_feature  (raw_feature),
    .std_cluster  (std_cluster),
    .cap_valid_reg(cap_valid_reg),
    .ratio_operand(sum_u),
    .ratio_full   (u_ratio_u.full_reg),
    .std_scale    (feat_scale[`AA_FEAT_SCALE_W-1:0]),
    .std_diff     (g_lane[0].g_std.u_std.diff_reg),
    .std_product  (g_lane[0].g_std.u_std.product_reg)
);
