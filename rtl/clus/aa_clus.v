// Cluster builder
`include "aa_defines.vh"

module aa_clus (
    input  wire clk,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx,
    input  wire [`AA_NUM_CLUS-1:0] seed_valid,
    input  wire [`AA_ES_W-1:0] seed_energy,
    input  wire [`AA_NUM_CELLS-1:0] seed_sat,
    input  wire [`AA_SUM_W-1:0] seed_total,
    input  wire [`AA_NUM_LINKS-1:0] seed_link_bad,
    input  wire [`AA_BC_W-1:0] seed_bc,
    input  wire [`AA_XST_W-1:0] seed_status,
    input  wire [`AA_NBR_W-1:0] clus_nbr,
    output wire [`AA_NUM_CLUS*`AA_RINGS_W-1:0] clus_ring,
    output wire [`AA_NUM_CLUS-1:0] clus_valid,
    output wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] clus_seed_idx,
    output wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum,
    output wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r0,
    output wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r1,
    output wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r2,
    output wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt,
    output wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r1,
    output wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r2,
    output wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_sat,
    output wire [`AA_NUM_CLUS-1:0] clus_link_err,
    output wire [`AA_SUM_W-1:0] clus_unclustered,
    output wire [`AA_SUM_W-1:0] clus_total,
    output wire [`AA_ES_W-1:0] clus_energy,
    output wire [`AA_BC_W-1:0] clus_bc,
    output wire [`AA_XST_W-1:0] clus_status
);

  assign clus_ring = {(`AA_NUM_CLUS*`AA_RINGS_W){1'b0}};
  assign clus_valid = {(`AA_NUM_CLUS){1'b0}};
  assign clus_seed_idx = {(`AA_NUM_CLUS*`AA_CELL_IDX_W){1'b0}};
  assign clus_sum = {(`AA_NUM_CLUS*`AA_SUM_W){1'b0}};
  assign clus_sum_r0 = {(`AA_NUM_CLUS*`AA_SUM_W){1'b0}};
  assign clus_sum_r1 = {(`AA_NUM_CLUS*`AA_SUM_W){1'b0}};
  assign clus_sum_r2 = {(`AA_NUM_CLUS*`AA_SUM_W){1'b0}};
  assign clus_cnt = {(`AA_NUM_CLUS*`AA_COUNT_W){1'b0}};
  assign clus_cnt_r1 = {(`AA_NUM_CLUS*`AA_COUNT_W){1'b0}};
  assign clus_cnt_r2 = {(`AA_NUM_CLUS*`AA_COUNT_W){1'b0}};
  assign clus_cnt_sat = {(`AA_NUM_CLUS*`AA_COUNT_W){1'b0}};
  assign clus_link_err = {(`AA_NUM_CLUS){1'b0}};
  assign clus_unclustered = {(`AA_SUM_W){1'b0}};
  assign clus_total = {(`AA_SUM_W){1'b0}};
  assign clus_energy = {(`AA_ES_W){1'b0}};
  assign clus_bc = {(`AA_BC_W){1'b0}};
  assign clus_status = {(`AA_XST_W){1'b0}};

endmodule
