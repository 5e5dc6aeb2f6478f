// Banked constant store
`include "aa_defines.vh"

module aa_wts (
    input  wire clk,
    input  wire [2:0] rst_tree,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire xs_cmd_swap,
    input  wire wts_req,
    input  wire wts_we,
    input  wire [`AA_REG_ADDR_W-1:0] wts_addr,
    input  wire [7:0] wts_wdata,
    output wire wts_done,
    output wire wts_ack,
    output wire [7:0] wts_rdata,
    input  wire ctl_arm_set,
    input  wire ctl_arm_clr,
    output wire wts_armed,
    output wire wts_active_bank,
    output wire wts_blocked,
    output wire wts_unarmed_swap,
    output wire wts_refused,
    output wire wts_swapped,
    output wire wts_upset,
    output wire [`AA_NUM_CELLS*`AA_GAIN_W-1:0] cal_gain,
    output wire [`AA_NUM_CELLS*`AA_THR_W-1:0] cal_thr,
    output wire [`AA_THR_W-1:0] seed_thr,
    output wire [`AA_NBR_W-1:0] seed_nbr,
    output wire [`AA_NBR_W-1:0] clus_nbr,
    output wire [`AA_NUM_FEAT*`AA_FEAT_OFFSET_W-1:0] feat_offset,
    output wire [`AA_NUM_FEAT*`AA_FEAT_SCALE_W-1:0] feat_scale,
    output wire [`AA_NUM_FEAT*`AA_SHIFT_W-1:0] feat_shift,
    output wire [`AA_L1W_W-1:0] l1_weight,
    output wire [`AA_L1_N*`AA_BIAS_W-1:0] l1_bias,
    output wire [`AA_L1_N*`AA_MULT_W-1:0] l1_mult,
    output wire [`AA_L1_N*`AA_SHIFT_W-1:0] l1_shift,
    output wire [`AA_L2W_W-1:0] l2_weight,
    output wire [`AA_L2_N*`AA_BIAS_W-1:0] l2_bias,
    output wire [`AA_L2_N*`AA_MULT_W-1:0] l2_mult,
    output wire [`AA_L2_N*`AA_SHIFT_W-1:0] l2_shift,
    output wire [`AA_HW_W-1:0] head_weight,
    output wire [`AA_HEAD_N*`AA_BIAS_W-1:0] head_bias,
    output wire [`AA_HEAD_N*`AA_MULT_W-1:0] head_mult,
    output wire [`AA_HEAD_N*`AA_SHIFT_W-1:0] head_shift,
    output wire [`AA_ESHIFT_W-1:0] out_eshift,
    output wire [`AA_QUAL_W-1:0] out_qthr,
    output wire out_bank
);

  assign wts_done = 1'b0;
  assign wts_ack = 1'b0;
  assign wts_rdata = {(8){1'b0}};
  assign wts_armed = 1'b0;
  assign wts_active_bank = 1'b0;
  assign wts_blocked = 1'b0;
  assign wts_unarmed_swap = 1'b0;
  assign wts_refused = 1'b0;
  assign wts_swapped = 1'b0;
  assign wts_upset = 1'b0;
  assign cal_gain = {(`AA_NUM_CELLS*`AA_GAIN_W){1'b0}};
  assign cal_thr = {(`AA_NUM_CELLS*`AA_THR_W){1'b0}};
  assign seed_thr = {(`AA_THR_W){1'b0}};
  assign seed_nbr = {(`AA_NBR_W){1'b0}};
  assign clus_nbr = {(`AA_NBR_W){1'b0}};
  assign feat_offset = {(`AA_NUM_FEAT*`AA_FEAT_OFFSET_W){1'b0}};
  assign feat_scale = {(`AA_NUM_FEAT*`AA_FEAT_SCALE_W){1'b0}};
  assign feat_shift = {(`AA_NUM_FEAT*`AA_SHIFT_W){1'b0}};
  assign l1_weight = {(`AA_L1W_W){1'b0}};
  assign l1_bias = {(`AA_L1_N*`AA_BIAS_W){1'b0}};
  assign l1_mult = {(`AA_L1_N*`AA_MULT_W){1'b0}};
  assign l1_shift = {(`AA_L1_N*`AA_SHIFT_W){1'b0}};
  assign l2_weight = {(`AA_L2W_W){1'b0}};
  assign l2_bias = {(`AA_L2_N*`AA_BIAS_W){1'b0}};
  assign l2_mult = {(`AA_L2_N*`AA_MULT_W){1'b0}};
  assign l2_shift = {(`AA_L2_N*`AA_SHIFT_W){1'b0}};
  assign head_weight = {(`AA_HW_W){1'b0}};
  assign head_bias = {(`AA_HEAD_N*`AA_BIAS_W){1'b0}};
  assign head_mult = {(`AA_HEAD_N*`AA_MULT_W){1'b0}};
  assign head_shift = {(`AA_HEAD_N*`AA_SHIFT_W){1'b0}};
  assign out_eshift = {(`AA_ESHIFT_W){1'b0}};
  assign out_qthr = {(`AA_QUAL_W){1'b0}};
  assign out_bank = 1'b0;

endmodule
