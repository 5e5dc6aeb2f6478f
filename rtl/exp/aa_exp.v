// Energy correction
`include "aa_defines.vh"

module aa_exp (
    input  wire clk,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire [`AA_CORR_W-1:0] l23_corr,
    input  wire [`AA_QUAL_W-1:0] l23_quality,
    input  wire l23_valid,
    input  wire [`AA_FLAG_W-1:0] l23_flags,
    input  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] sb_energy,
    input  wire [`AA_ESHIFT_W-1:0] out_eshift,
    output wire [`AA_NUM_CLUS*`AA_EOUT_W-1:0] exp_energy,
    output wire [`AA_NUM_CLUS*`AA_QUAL_W-1:0] exp_quality,
    output wire [`AA_NUM_CLUS-1:0] exp_valid,
    output wire [`AA_NUM_CLUS*`AA_FLAG_W-1:0] exp_flags
);

  assign exp_energy = {(`AA_NUM_CLUS*`AA_EOUT_W){1'b0}};
  assign exp_quality = {(`AA_NUM_CLUS*`AA_QUAL_W){1'b0}};
  assign exp_valid = {(`AA_NUM_CLUS){1'b0}};
  assign exp_flags = {(`AA_NUM_CLUS*`AA_FLAG_W){1'b0}};

endmodule
