// Network layer two and head
`include "aa_defines.vh"

module aa_l23 (
    input  wire clk,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire [`AA_L1_ACTS_W-1:0] l1_act,
    input  wire l1_valid,
    input  wire [`AA_FLAG_W-1:0] l1_flags,
    input  wire [`AA_L2W_W-1:0] l2_weight,
    input  wire [`AA_L2_N*`AA_BIAS_W-1:0] l2_bias,
    input  wire [`AA_L2_N*`AA_MULT_W-1:0] l2_mult,
    input  wire [`AA_L2_N*`AA_SHIFT_W-1:0] l2_shift,
    input  wire [`AA_HW_W-1:0] head_weight,
    input  wire [`AA_HEAD_N*`AA_BIAS_W-1:0] head_bias,
    input  wire [`AA_HEAD_N*`AA_MULT_W-1:0] head_mult,
    input  wire [`AA_HEAD_N*`AA_SHIFT_W-1:0] head_shift,
    output wire [`AA_CORR_W-1:0] l23_corr,
    output wire [`AA_QUAL_W-1:0] l23_quality,
    output wire l23_valid,
    output wire [`AA_FLAG_W-1:0] l23_flags
);

  assign l23_corr = {(`AA_CORR_W){1'b0}};
  assign l23_quality = {(`AA_QUAL_W){1'b0}};
  assign l23_valid = 1'b0;
  assign l23_flags = {(`AA_FLAG_W){1'b0}};

endmodule
