// Cell calibration
`include "aa_defines.vh"

module aa_cal (
    input  wire clk,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire [`AA_CODES_W-1:0] rx_codes,
    input  wire [`AA_NUM_LINKS-1:0] rx_link_bad,
    input  wire [`AA_BC_W-1:0] rx_bc,
    input  wire [`AA_XST_W-1:0] rx_status,
    input  wire [`AA_NUM_CELLS*`AA_GAIN_W-1:0] cal_gain,
    input  wire [`AA_NUM_CELLS*`AA_THR_W-1:0] cal_thr,
    output wire [`AA_ES_W-1:0] cal_energy,
    output wire [`AA_NUM_CELLS-1:0] cal_sat,
    output wire [`AA_SUM_W-1:0] cal_total,
    output wire [`AA_NUM_LINKS-1:0] cal_link_bad,
    output wire [`AA_BC_W-1:0] cal_bc,
    output wire [`AA_XST_W-1:0] cal_status
);

  assign cal_energy = {(`AA_ES_W){1'b0}};
  assign cal_sat = {(`AA_NUM_CELLS){1'b0}};
  assign cal_total = {(`AA_SUM_W){1'b0}};
  assign cal_link_bad = {(`AA_NUM_LINKS){1'b0}};
  assign cal_bc = {(`AA_BC_W){1'b0}};
  assign cal_status = {(`AA_XST_W){1'b0}};

endmodule
