// Link receiver
`include "aa_defines.vh"

module aa_rx (
    input  wire clk,
    input  wire rst,
    input  wire [2:0] rst_tree,
    input  wire [`AA_LINKS_W-1:0] s_link_data,
    input  wire [`AA_PHASE_W-1:0] phase,
    input  wire [`AA_BC_W-1:0] xs_bc,
    input  wire xs_bc_synced,
    input  wire xs_cmd_bc0,
    input  wire xs_cmd_resync,
    input  wire xs_cmd_link_reset,
    input  wire [`AA_DELAYS_W-1:0] cfg_link_delay,
    input  wire [`AA_NUM_LINKS-1:0] cfg_link_mask,
    input  wire cfg_tp_enable,
    input  wire [`AA_NUM_LINKS-1:0] cfg_tp_links,
    input  wire [`AA_TP_CELLS_W-1:0] cfg_tp_cells,
    output wire [`AA_CODES_W-1:0] rx_codes,
    output wire [`AA_NUM_LINKS-1:0] rx_link_bad,
    output wire [`AA_BC_W-1:0] rx_bc,
    output wire [`AA_XST_W-1:0] rx_status,
    output wire [`AA_NUM_LINKS-1:0] rx_link_err,
    output wire [`AA_NUM_LINKS-1:0] rx_misaligned,
    output wire [`AA_DELAYS_W-1:0] rx_offset,
    output wire rx_upset
);

  assign rx_codes = {(`AA_CODES_W){1'b0}};
  assign rx_link_bad = {(`AA_NUM_LINKS){1'b0}};
  assign rx_bc = {(`AA_BC_W){1'b0}};
  assign rx_status = {(`AA_XST_W){1'b0}};
  assign rx_link_err = {(`AA_NUM_LINKS){1'b0}};
  assign rx_misaligned = {(`AA_NUM_LINKS){1'b0}};
  assign rx_offset = {(`AA_DELAYS_W){1'b0}};
  assign rx_upset = 1'b0;

endmodule
