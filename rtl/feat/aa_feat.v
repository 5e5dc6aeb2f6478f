// Feature extraction
`include "aa_defines.vh"

module aa_feat (
    input  wire clk,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire [`AA_NUM_CLUS*`AA_RINGS_W-1:0] clus_ring,
    input  wire [`AA_NUM_CLUS-1:0] clus_valid,
    input  wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] clus_seed_idx,
    input  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum,
    input  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r0,
    input  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r1,
    input  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r2,
    input  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt,
    input  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r1,
    input  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r2,
    input  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_sat,
    input  wire [`AA_NUM_CLUS-1:0] clus_link_err,
    input  wire [`AA_SUM_W-1:0] clus_unclustered,
    input  wire [`AA_SUM_W-1:0] clus_total,
    input  wire [`AA_ES_W-1:0] clus_energy,
    input  wire [`AA_BC_W-1:0] clus_bc,
    input  wire [`AA_XST_W-1:0] clus_status,
    input  wire [`AA_NUM_FEAT*`AA_FEAT_OFFSET_W-1:0] feat_offset,
    input  wire [`AA_NUM_FEAT*`AA_FEAT_SCALE_W-1:0] feat_scale,
    input  wire [`AA_NUM_FEAT*`AA_SHIFT_W-1:0] feat_shift,
    output wire [`AA_NUM_CLUS*`AA_FEATS_W-1:0] feat_x,
    output wire [`AA_NUM_CLUS-1:0] feat_valid,
    output wire [`AA_NUM_CLUS-1:0] feat_sat,
    output wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] sb_energy,
    output wire [`AA_NUM_CLUS*`AA_CENTROID_W-1:0] sb_u,
    output wire [`AA_NUM_CLUS*`AA_CENTROID_W-1:0] sb_v,
    output wire [`AA_NUM_CLUS-1:0] sb_link_err,
    output wire [`AA_BC_W-1:0] sb_bc,
    output wire [`AA_XST_W-1:0] sb_status
);

  assign feat_x = {(`AA_NUM_CLUS*`AA_FEATS_W){1'b0}};
  assign feat_valid = {(`AA_NUM_CLUS){1'b0}};
  assign feat_sat = {(`AA_NUM_CLUS){1'b0}};
  assign sb_energy = {(`AA_NUM_CLUS*`AA_SUM_W){1'b0}};
  assign sb_u = {(`AA_NUM_CLUS*`AA_CENTROID_W){1'b0}};
  assign sb_v = {(`AA_NUM_CLUS*`AA_CENTROID_W){1'b0}};
  assign sb_link_err = {(`AA_NUM_CLUS){1'b0}};
  assign sb_bc = {(`AA_BC_W){1'b0}};
  assign sb_status = {(`AA_XST_W){1'b0}};

endmodule
