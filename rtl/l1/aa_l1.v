// Network layer one
`include "aa_defines.vh"

module aa_l1 (
    input  wire clk,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire [`AA_NUM_CLUS*`AA_FEATS_W-1:0] feat_x,
    input  wire [`AA_NUM_CLUS-1:0] feat_valid,
    input  wire [`AA_NUM_CLUS-1:0] feat_sat,
    input  wire [`AA_L1W_W-1:0] l1_weight,
    input  wire [`AA_L1_N*`AA_BIAS_W-1:0] l1_bias,
    input  wire [`AA_L1_N*`AA_MULT_W-1:0] l1_mult,
    input  wire [`AA_L1_N*`AA_SHIFT_W-1:0] l1_shift,
    output wire [`AA_L1_ACTS_W-1:0] l1_act,
    output wire l1_valid,
    output wire [`AA_FLAG_W-1:0] l1_flags
);

  assign l1_act = {(`AA_L1_ACTS_W){1'b0}};
  assign l1_valid = 1'b0;
  assign l1_flags = {(`AA_FLAG_W){1'b0}};

endmodule
