// Control unit
`include "aa_defines.vh"

module aa_ctl #(
    parameter [6:0] I2C_ADDR = 7'h2C
) (
    input wire clk,
    input wire [2:0] rst_tree,
    input wire s_strobe,
    input wire [`AA_FCMD_W-1:0] s_fcmd,
    input wire i2c_scl,
    input wire i2c_sda,
    output wire i2c_sda_oe,
    output wire [`AA_PHASE_W-1:0] phase,
    output wire [3*`AA_PHASE_W-1:0] phase_copy,
    output wire [2:0] locked_copy,
    output wire [2:0] late_slot_copy,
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
    input wire [`AA_NUM_LINKS-1:0] rx_link_err,
    input wire [`AA_NUM_LINKS-1:0] rx_misaligned,
    input wire [`AA_DELAYS_W-1:0] rx_offset,
    input wire rx_upset,
    output wire wts_req,
    output wire wts_we,
    output wire [`AA_REG_ADDR_W-1:0] wts_addr,
    output wire [7:0] wts_wdata,
    input wire wts_done,
    input wire wts_ack,
    input wire [7:0] wts_rdata,
    output wire ctl_arm_set,
    output wire ctl_arm_clr,
    input wire wts_armed,
    input wire wts_active_bank,
    input wire wts_blocked,
    input wire wts_unarmed_swap,
    input wire wts_refused,
    input wire wts_swapped,
    input wire wts_upset,
    input wire [`AA_CRC_W-1:0] wts_crc_a,
    input wire [`AA_CRC_W-1:0] wts_crc_b,
    input wire wts_fresh_a,
    input wire wts_fresh_b,
    input wire out_evt_valid,
    input wire [1:0] out_evt_crossing,
    input wire [`AA_EVT_CLUSTERS_W-1:0] out_evt_clusters,
    input wire [`AA_PIPE_UNITS-1:0] pipe_upset
);

  localparam integer REG_UPSETS = 14 + `AA_NUM_COUNTERS + 3;
  localparam integer CTL_UPSETS = 6 + 13 + 1 + `AA_PIPE_UNITS;
  localparam integer UPSET_FANIN = 4;

  // Crossing control
  wire                                  locked;
  wire                                  bc_synced;
  wire                                  evt_strobe;
  wire                                  evt_fcmd;
  wire                                  evt_resync;
  wire [                  `AA_BC_W-1:0] bc0_preset;
  wire [                  `AA_BC_W-1:0] orbit_last;

  // Register access
  wire                                  reg_wr;
  wire                                  reg_rd;
  wire [            `AA_REG_ADDR_W-1:0] reg_addr;
  wire [                           7:0] reg_wdata;
  wire [                           7:0] reg_rdata;
  wire                                  clear_counters;

  // Counters
  wire [        2*`AA_NUM_COUNTERS-1:0] increment;
  wire [`AA_NUM_COUNTERS*`AA_CNT_W-1:0] counters;

  // Copy disagreement
  wire [                           5:0] upset_phase;
  wire [                          12:0] upset_i2c_ctl;
  wire [                           2:0] upset_i2c_reg;
  wire [                          13:0] upset_regs;
  wire [          `AA_NUM_COUNTERS-1:0] upset_counters;
  wire                                  upset_reg_group;
  wire                                  upset_ctl_group;

  aa_ctl_phase u_phase (
      .clk              (clk),
      .rst_tree         (rst_tree),
      .s_strobe         (s_strobe),
      .s_fcmd           (s_fcmd),
      .bc0_preset       (bc0_preset),
      .orbit_last       (orbit_last),
      .phase            (phase),
      .phase_copy       (phase_copy),
      .locked           (locked),
      .locked_copy      (locked_copy),
      .late_slot_copy   (late_slot_copy),
      .bc_synced        (bc_synced),
      .fill_done        (fill_done),
      .xs_bc            (xs_bc),
      .xs_bc_synced     (xs_bc_synced),
      .xs_cmd_bc0       (xs_cmd_bc0),
      .xs_cmd_resync    (xs_cmd_resync),
      .xs_cmd_link_reset(xs_cmd_link_reset),
      .xs_cmd_swap      (xs_cmd_swap),
      .evt_strobe       (evt_strobe),
      .evt_fcmd         (evt_fcmd),
      .evt_resync       (evt_resync),
      .upset            (upset_phase)
  );

  aa_ctl_i2c #(
      .I2C_ADDR(I2C_ADDR)
  ) u_i2c (
      .clk       (clk),
      .rst_tree  (rst_tree),
      .i2c_scl   (i2c_scl),
      .i2c_sda   (i2c_sda),
      .i2c_sda_oe(i2c_sda_oe),
      .reg_wr    (reg_wr),
      .reg_rd    (reg_rd),
      .reg_addr  (reg_addr),
      .reg_wdata (reg_wdata),
      .reg_rdata (reg_rdata),
      .wts_req   (wts_req),
      .wts_we    (wts_we),
      .wts_addr  (wts_addr),
      .wts_wdata (wts_wdata),
      .wts_done  (wts_done),
      .wts_ack   (wts_ack),
      .wts_rdata (wts_rdata),
      .upset_ctl (upset_i2c_ctl),
      .upset_reg (upset_i2c_reg)
  );

  aa_ctl_regs u_regs (
      .clk             (clk),
      .rst_tree        (rst_tree),
      .reg_wr          (reg_wr),
      .reg_rd          (reg_rd),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_rdata       (reg_rdata),
      .counters        (counters),
      .locked          (locked),
      .bc_synced       (bc_synced),
      .fill_done       (fill_done),
      .cmd_resync      (xs_cmd_resync),
      .wts_armed       (wts_armed),
      .wts_active_bank (wts_active_bank),
      .wts_blocked     (wts_blocked),
      .wts_unarmed_swap(wts_unarmed_swap),
      .wts_refused     (wts_refused),
      .wts_crc_a       (wts_crc_a),
      .wts_crc_b       (wts_crc_b),
      .wts_fresh_a     (wts_fresh_a),
      .wts_fresh_b     (wts_fresh_b),
      .rx_link_err     (rx_link_err),
      .rx_misaligned   (rx_misaligned),
      .rx_offset       (rx_offset),
      .cfg_link_delay  (cfg_link_delay),
      .cfg_link_mask   (cfg_link_mask),
      .cfg_tp_enable   (cfg_tp_enable),
      .cfg_tp_links    (cfg_tp_links),
      .cfg_tp_cells    (cfg_tp_cells),
      .bc0_preset      (bc0_preset),
      .orbit_last      (orbit_last),
      .ctl_arm_set     (ctl_arm_set),
      .ctl_arm_clr     (ctl_arm_clr),
      .clear_counters  (clear_counters),
      .upset           (upset_regs)
  );

  // Merge the disagreement flags per group
  // Use a fan-in of four, which gives both groups three register levels, the same as the banks
  aa_or_tree #(
      .WIDTH(REG_UPSETS),
      .FANIN(UPSET_FANIN)
  ) u_reg_upset (
      .clk(clk),
      .rst(rst_tree[0]),
      .d  ({upset_i2c_reg, upset_counters, upset_regs}),
      .q  (upset_reg_group)
  );

  aa_or_tree #(
      .WIDTH(CTL_UPSETS),
      .FANIN(UPSET_FANIN)
  ) u_ctl_upset (
      .clk(clk),
      .rst(rst_tree[0]),
      .d  ({pipe_upset, rx_upset, upset_i2c_ctl, upset_phase}),
      .q  (upset_ctl_group)
  );

  // Collect the counter events
  genvar link;
  generate
    for (link = 0; link < `AA_NUM_LINKS; link = link + 1) begin : g_link_event
      assign increment[2*(`AA_CNT_LINK0+link)+:2] = {1'b0, rx_link_err[link] && locked};
    end
  endgenerate

  assign increment[2*`AA_CNT_STROBE+:2]    = {1'b0, evt_strobe};
  assign increment[2*`AA_CNT_FCMD+:2]      = {1'b0, evt_fcmd};
  assign increment[2*`AA_CNT_UNARMED+:2]   = {1'b0, wts_unarmed_swap};
  assign increment[2*`AA_CNT_REFUSED+:2]   = {1'b0, wts_refused};
  assign increment[2*`AA_CNT_CELL_SAT+:2]  = {1'b0, out_evt_valid && out_evt_crossing[0]};
  assign increment[2*`AA_CNT_SEED_OVF+:2]  = {1'b0, out_evt_valid && out_evt_crossing[1]};
  assign increment[2*`AA_CNT_FEAT_SAT+:14] = out_evt_valid ? out_evt_clusters[13:0] : 14'd0;
  assign increment[2*`AA_CNT_UPSET_WTS+:2] = {1'b0, wts_upset};
  assign increment[2*`AA_CNT_UPSET_REG+:2] = {1'b0, upset_reg_group};
  assign increment[2*`AA_CNT_UPSET_CTL+:2] = {1'b0, upset_ctl_group};
  assign increment[2*`AA_CNT_RESYNC+:2]    = {1'b0, evt_resync};
  assign increment[2*`AA_CNT_SWAP+:2]      = {1'b0, wts_swapped};
  assign increment[2*`AA_CNT_POS_SAT+:2]   = out_evt_valid ? out_evt_clusters[15:14] : 2'd0;

  aa_ctl_counters u_counters (
      .clk        (clk),
      .rst_tree   (rst_tree),
      .increment  (increment),
      .clear_all  (clear_counters),
      .clear_links(xs_cmd_link_reset),
      .counters   (counters),
      .upset      (upset_counters)
  );

endmodule
