// Output packing
`include "aa_defines.vh"

module aa_out (
    input  wire clk,
    input  wire [2:0] rst_tree,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire locked,
    input  wire fill_done,
    input  wire [`AA_NUM_CLUS*`AA_EOUT_W-1:0] exp_energy,
    input  wire [`AA_NUM_CLUS*`AA_QUAL_W-1:0] exp_quality,
    input  wire [`AA_NUM_CLUS-1:0] exp_valid,
    input  wire [`AA_NUM_CLUS*`AA_FLAG_W-1:0] exp_flags,
    input  wire [`AA_NUM_CLUS*`AA_CENTROID_W-1:0] sb_u,
    input  wire [`AA_NUM_CLUS*`AA_CENTROID_W-1:0] sb_v,
    input  wire [`AA_NUM_CLUS-1:0] sb_link_err,
    input  wire [`AA_BC_W-1:0] sb_bc,
    input  wire [`AA_XST_W-1:0] sb_status,
    input  wire [`AA_QUAL_W-1:0] out_qthr,
    input  wire out_bank,
    output wire [`AA_OUT_W-1:0] m_data,
    output wire m_valid,
    output wire out_evt_valid,
    output wire [1:0] out_evt_crossing,
    output wire [13:0] out_evt_clusters,
    output wire out_upset
);

  assign m_data = {(`AA_OUT_W){1'b0}};
  assign m_valid = 1'b0;
  assign out_evt_valid = 1'b0;
  assign out_evt_crossing = {(2){1'b0}};
  assign out_evt_clusters = {(14){1'b0}};
  assign out_upset = 1'b0;

endmodule
