// Seed finder
`include "aa_defines.vh"

module aa_seed (
    input  wire clk,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire [`AA_ES_W-1:0] cal_energy,
    input  wire [`AA_NUM_CELLS-1:0] cal_sat,
    input  wire [`AA_SUM_W-1:0] cal_total,
    input  wire [`AA_NUM_LINKS-1:0] cal_link_bad,
    input  wire [`AA_BC_W-1:0] cal_bc,
    input  wire [`AA_XST_W-1:0] cal_status,
    input  wire [`AA_THR_W-1:0] seed_thr,
    input  wire [`AA_NBR_W-1:0] seed_nbr,
    output wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx,
    output wire [`AA_NUM_CLUS-1:0] seed_valid,
    output wire [`AA_ES_W-1:0] seed_energy,
    output wire [`AA_NUM_CELLS-1:0] seed_sat,
    output wire [`AA_SUM_W-1:0] seed_total,
    output wire [`AA_NUM_LINKS-1:0] seed_link_bad,
    output wire [`AA_BC_W-1:0] seed_bc,
    output wire [`AA_XST_W-1:0] seed_status
);

  assign seed_idx = {(`AA_NUM_CLUS*`AA_CELL_IDX_W){1'b0}};
  assign seed_valid = {(`AA_NUM_CLUS){1'b0}};
  assign seed_energy = {(`AA_ES_W){1'b0}};
  assign seed_sat = {(`AA_NUM_CELLS){1'b0}};
  assign seed_total = {(`AA_SUM_W){1'b0}};
  assign seed_link_bad = {(`AA_NUM_LINKS){1'b0}};
  assign seed_bc = {(`AA_BC_W){1'b0}};
  assign seed_status = {(`AA_XST_W){1'b0}};

endmodule
