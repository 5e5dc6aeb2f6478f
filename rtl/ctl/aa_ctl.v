// Control unit
`include "aa_defines.vh"

module aa_ctl #(
    parameter [6:0] I2C_ADDR = 7'h2C
) (
    input  wire clk,
    input  wire [2:0] rst_tree,
    input  wire s_strobe,
    input  wire [`AA_FCMD_W-1:0] s_fcmd,
    input  wire i2c_scl,
    input  wire i2c_sda,
    output wire i2c_sda_oe,
    output wire [`AA_PHASE_W-1:0] phase,
    output wire locked,
    output wire fill_done,
    output wire [`AA_BC_W-1:0] xs_bc,
    output wire xs_bc_synced,
    output wire xs_cmd_bc0,
    output wire xs_cmd_resync,
    output wire xs_cmd_link_reset,
    output wire xs_cmd_swap,
    output wire [`AA_DELAYS_W-1:0] cfg_link_delay,
    output wire [`AA_NUM_LINKS-1:0] cfg_link_mask,
    output wire cfg_tp_enable,
    output wire [`AA_NUM_LINKS-1:0] cfg_tp_links,
    output wire [`AA_TP_CELLS_W-1:0] cfg_tp_cells,
    input  wire [`AA_NUM_LINKS-1:0] rx_link_err,
    input  wire [`AA_NUM_LINKS-1:0] rx_misaligned,
    input  wire [`AA_DELAYS_W-1:0] rx_offset,
    input  wire rx_upset,
    output wire wts_req,
    output wire wts_we,
    output wire [`AA_REG_ADDR_W-1:0] wts_addr,
    output wire [7:0] wts_wdata,
    input  wire wts_done,
    input  wire wts_ack,
    input  wire [7:0] wts_rdata,
    output wire ctl_arm_set,
    output wire ctl_arm_clr,
    input  wire wts_armed,
    input  wire wts_active_bank,
    input  wire wts_blocked,
    input  wire wts_unarmed_swap,
    input  wire wts_refused,
    input  wire wts_swapped,
    input  wire wts_upset,
    input  wire out_evt_valid,
    input  wire [1:0] out_evt_crossing,
    input  wire [13:0] out_evt_clusters,
    input  wire out_upset
);

  assign i2c_sda_oe = 1'b0;
  assign phase = {(`AA_PHASE_W){1'b0}};
  assign locked = 1'b0;
  assign fill_done = 1'b0;
  assign xs_bc = {(`AA_BC_W){1'b0}};
  assign xs_bc_synced = 1'b0;
  assign xs_cmd_bc0 = 1'b0;
  assign xs_cmd_resync = 1'b0;
  assign xs_cmd_link_reset = 1'b0;
  assign xs_cmd_swap = 1'b0;
  assign cfg_link_delay = {(`AA_DELAYS_W){1'b0}};
  assign cfg_link_mask = {(`AA_NUM_LINKS){1'b0}};
  assign cfg_tp_enable = 1'b0;
  assign cfg_tp_links = {(`AA_NUM_LINKS){1'b0}};
  assign cfg_tp_cells = {(`AA_TP_CELLS_W){1'b0}};
  assign wts_req = 1'b0;
  assign wts_we = 1'b0;
  assign wts_addr = {(`AA_REG_ADDR_W){1'b0}};
  assign wts_wdata = {(8){1'b0}};
  assign ctl_arm_set = 1'b0;
  assign ctl_arm_clr = 1'b0;

endmodule
