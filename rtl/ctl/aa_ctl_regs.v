// Control-space register file
`include "aa_defines.vh"

module aa_ctl_regs (
    input  wire                                  clk,
    input  wire [                           2:0] rst_tree,
    input  wire                                  reg_wr,
    input  wire                                  reg_rd,
    input  wire [            `AA_REG_ADDR_W-1:0] reg_addr,
    input  wire [                           7:0] reg_wdata,
    output reg  [                           7:0] reg_rdata,
    input  wire [`AA_NUM_COUNTERS*`AA_CNT_W-1:0] counters,
    input  wire                                  locked,
    input  wire                                  bc_synced,
    input  wire                                  fill_done,
    input  wire                                  cmd_resync,
    input  wire                                  wts_armed,
    input  wire                                  wts_active_bank,
    input  wire                                  wts_blocked,
    input  wire                                  wts_unarmed_swap,
    input  wire                                  wts_refused,
    input  wire [                 `AA_CRC_W-1:0] wts_crc_a,
    input  wire [                 `AA_CRC_W-1:0] wts_crc_b,
    input  wire                                  wts_fresh_a,
    input  wire                                  wts_fresh_b,
    input  wire [             `AA_NUM_LINKS-1:0] rx_link_err,
    input  wire [             `AA_NUM_LINKS-1:0] rx_misaligned,
    input  wire [              `AA_DELAYS_W-1:0] rx_offset,
    output wire [              `AA_DELAYS_W-1:0] cfg_link_delay,
    output wire [             `AA_NUM_LINKS-1:0] cfg_link_mask,
    output wire                                  cfg_tp_enable,
    output wire [             `AA_NUM_LINKS-1:0] cfg_tp_links,
    output wire [            `AA_TP_CELLS_W-1:0] cfg_tp_cells,
    output wire [                  `AA_BC_W-1:0] bc0_preset,
    output wire [                  `AA_BC_W-1:0] orbit_last,
    output wire                                  ctl_arm_set,
    output wire                                  ctl_arm_clr,
    output wire                                  clear_counters,
    output wire [                          13:0] upset
);

  localparam integer HOLD_W = 24;
  localparam integer INDEX_W = 5;
  localparam [`AA_REG_ADDR_W-1:0] DELAY_END = `AA_ADDR_LINK_DELAY + 16'd12;
  localparam [`AA_REG_ADDR_W-1:0] MISALIGN_END = `AA_ADDR_MISALIGN + 16'd12;
  localparam integer COUNTER_BYTES = 2 * `AA_NUM_COUNTERS;
  localparam [`AA_REG_ADDR_W-1:0] COUNTERS_END = `AA_ADDR_COUNTERS + COUNTER_BYTES[`AA_REG_ADDR_W-1:0];
  localparam [`AA_REG_ADDR_W-1:0] CRC_A_END = `AA_ADDR_CRC_A + `AA_CRC_BYTES;
  localparam [`AA_REG_ADDR_W-1:0] CRC_B_END = `AA_ADDR_CRC_B + `AA_CRC_BYTES;
  localparam integer CRC_SNAP_W = `AA_CRC_W - 8 + 1;

  // Address decode
  wire                      wr_ctrl;
  wire                      wr_clear;
  wire                      wr_delay;
  wire                      wr_mask;
  wire                      wr_bc0;
  wire                      wr_orbit;
  wire                      wr_tp_links;
  wire                      wr_tp_cells;
  wire                      wr_hold;
  wire [               1:0] hold_byte;
  wire                      in_counters;
  wire [       INDEX_W-1:0] counter_index;
  wire                      clear_sticky;

  // Register values
  wire                      tp_enable_reg;
  wire [  `AA_DELAYS_W-1:0] link_delay_reg;
  wire [  `AA_DELAYS_W-1:0] link_delay_next;
  wire [ `AA_NUM_LINKS-1:0] link_mask_reg;
  wire [      `AA_BC_W-1:0] bc0_preset_reg;
  wire [      `AA_BC_W-1:0] orbit_last_reg;
  wire [ `AA_NUM_LINKS-1:0] tp_links_reg;
  wire [`AA_TP_CELLS_W-1:0] tp_cells_reg;
  wire [        HOLD_W-1:0] hold_reg;
  wire [        HOLD_W-1:0] hold_next;
  wire [ `AA_NUM_LINKS-1:0] link_sticky_reg;
  wire [ `AA_NUM_LINKS-1:0] link_sticky_next;
  wire                      refused_reg;
  wire                      unarmed_reg;
  wire [               7:0] snap_value_reg;
  wire [       INDEX_W-1:0] snap_index_reg;
  wire                      snap_valid_reg;
  wire                      snap_load;
  wire                      crc_a_load;
  wire                      crc_b_load;
  wire [    CRC_SNAP_W-1:0] crc_snap_a_reg;
  wire [    CRC_SNAP_W-1:0] crc_snap_b_reg;

  // Read path
  wire [               7:0] status;
  wire [     `AA_CNT_W-1:0] counter_value;
  wire [               7:0] counter_high;
  wire [               3:0] link_index;
  wire [   `AA_DELAY_W-1:0] misalign_offset;
  wire                      in_crc_a;
  wire                      in_crc_b;
  wire [               2:0] crc_byte_index;
  wire [               7:0] crc_live;
  wire [    CRC_SNAP_W-1:0] crc_snap;
  reg  [               7:0] crc_byte;

  // Decode the byte address
  assign wr_ctrl = reg_wr && (reg_addr == `AA_ADDR_CTRL);
  assign wr_clear = reg_wr && (reg_addr == `AA_ADDR_CLEAR);
  assign wr_delay = reg_wr && (reg_addr >= `AA_ADDR_LINK_DELAY) && (reg_addr < DELAY_END);
  assign wr_mask = reg_wr && (reg_addr == `AA_ADDR_LINK_MASK + 16'd1);
  assign wr_bc0 = reg_wr && (reg_addr == `AA_ADDR_BC0_PRESET + 16'd1);
  assign wr_orbit = reg_wr && (reg_addr == `AA_ADDR_ORBIT_LAST + 16'd1);
  assign wr_tp_links = reg_wr && (reg_addr == `AA_ADDR_TP_LINKS + 16'd1);
  assign wr_tp_cells = reg_wr && (reg_addr == `AA_ADDR_TP_CELLS + 16'd3);
  assign link_index = reg_addr[3:0];

  // Lower bytes of the wide registers go to the holding register
  assign wr_hold = reg_wr &&
                   (((reg_addr == `AA_ADDR_LINK_MASK) || (reg_addr == `AA_ADDR_BC0_PRESET) ||
                     (reg_addr == `AA_ADDR_ORBIT_LAST) || (reg_addr == `AA_ADDR_TP_LINKS)) ||
                    ((reg_addr >= `AA_ADDR_TP_CELLS) && (reg_addr < `AA_ADDR_TP_CELLS + 16'd3)));
  assign hold_byte = (reg_addr >= `AA_ADDR_TP_CELLS) ? reg_addr[1:0] : 2'd0;
  assign hold_next = (hold_byte == 2'd0) ? {hold_reg[23:8], reg_wdata} :
                     (hold_byte == 2'd1) ? {hold_reg[23:16], reg_wdata, hold_reg[7:0]} :
                     {reg_wdata, hold_reg[15:0]};

  aa_tmr_reg #(
      .WIDTH(HOLD_W)
  ) u_hold (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (wr_hold),
      .d       (hold_next),
      .q       (hold_reg),
      .mismatch(upset[0])
  );

  // Control bits
  aa_tmr_reg #(
      .WIDTH(1)
  ) u_tp_enable (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (wr_ctrl),
      .d       (reg_wdata[1]),
      .q       (tp_enable_reg),
      .mismatch(upset[1])
  );

  assign ctl_arm_set    = wr_ctrl && reg_wdata[0];
  assign ctl_arm_clr    = wr_ctrl && !reg_wdata[0];
  assign clear_counters = wr_clear && reg_wdata[0];
  assign clear_sticky   = wr_clear && reg_wdata[1];

  // Link delays, one byte each
  genvar link;
  generate
    for (link = 0; link < `AA_NUM_LINKS; link = link + 1) begin : g_delay
      assign link_delay_next[`AA_DELAY_W*link+:`AA_DELAY_W] =
          (wr_delay && (link_index == link)) ?
          reg_wdata[`AA_DELAY_W-1:0] : link_delay_reg[`AA_DELAY_W*link+:`AA_DELAY_W];
    end
  endgenerate

  aa_tmr_reg #(
      .WIDTH(`AA_DELAYS_W)
  ) u_link_delay (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (wr_delay),
      .d       (link_delay_next),
      .q       (link_delay_reg),
      .mismatch(upset[2])
  );

  // Wide registers commit on their top byte
  aa_tmr_reg #(
      .WIDTH(`AA_NUM_LINKS)
  ) u_link_mask (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (wr_mask),
      .d       ({reg_wdata[3:0], hold_reg[7:0]}),
      .q       (link_mask_reg),
      .mismatch(upset[3])
  );

  aa_tmr_reg #(
      .WIDTH(`AA_BC_W)
  ) u_bc0_preset (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (wr_bc0),
      .d       ({reg_wdata[3:0], hold_reg[7:0]}),
      .q       (bc0_preset_reg),
      .mismatch(upset[4])
  );

  aa_tmr_reg #(
      .WIDTH      (`AA_BC_W),
      .RESET_VALUE(`AA_ORBIT_LAST_RESET)
  ) u_orbit_last (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (wr_orbit),
      .d       ({reg_wdata[3:0], hold_reg[7:0]}),
      .q       (orbit_last_reg),
      .mismatch(upset[5])
  );

  aa_tmr_reg #(
      .WIDTH(`AA_NUM_LINKS)
  ) u_tp_links (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (wr_tp_links),
      .d       ({reg_wdata[3:0], hold_reg[7:0]}),
      .q       (tp_links_reg),
      .mismatch(upset[6])
  );

  aa_tmr_reg #(
      .WIDTH(`AA_TP_CELLS_W)
  ) u_tp_cells (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (wr_tp_cells),
      .d       ({reg_wdata[3:0], hold_reg}),
      .q       (tp_cells_reg),
      .mismatch(upset[7])
  );

  // Sticky status, where a clear wins over a new event
  assign link_sticky_next = (clear_sticky || cmd_resync) ? {`AA_NUM_LINKS{1'b0}} :
                            link_sticky_reg | (rx_link_err & {`AA_NUM_LINKS{locked}});

  aa_tmr_reg #(
      .WIDTH(`AA_NUM_LINKS)
  ) u_link_sticky (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (link_sticky_next),
      .q       (link_sticky_reg),
      .mismatch(upset[8])
  );

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_refused (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (clear_sticky || wts_refused),
      .d       (!clear_sticky),
      .q       (refused_reg),
      .mismatch(upset[9])
  );

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_unarmed (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (clear_sticky || wts_unarmed_swap),
      .d       (!clear_sticky),
      .q       (unarmed_reg),
      .mismatch(upset[10])
  );

  // Capture a counter's high byte when its low byte is read
  assign in_counters   = (reg_addr >= `AA_ADDR_COUNTERS) && (reg_addr < COUNTERS_END);
  assign counter_index = reg_addr[5:1];
  assign counter_value = counters[`AA_CNT_W*counter_index+:`AA_CNT_W];
  assign snap_load     = reg_rd && in_counters && !reg_addr[0];

  aa_tmr_reg #(
      .WIDTH(8 + INDEX_W + 1)
  ) u_snapshot (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (snap_load),
      .d       ({counter_value[15:8], counter_index, 1'b1}),
      .q       ({snap_value_reg, snap_index_reg, snap_valid_reg}),
      .mismatch(upset[11])
  );

  assign counter_high = (snap_valid_reg && (snap_index_reg == counter_index)) ?
                        snap_value_reg : counter_value[15:8];

  // Capture bytes 1 to 4 of a CRC register when its byte 0 is read
  assign in_crc_a = (reg_addr >= `AA_ADDR_CRC_A) && (reg_addr < CRC_A_END);
  assign in_crc_b = (reg_addr >= `AA_ADDR_CRC_B) && (reg_addr < CRC_B_END);
  assign crc_a_load = reg_rd && (reg_addr == `AA_ADDR_CRC_A);
  assign crc_b_load = reg_rd && (reg_addr == `AA_ADDR_CRC_B);

  aa_tmr_reg #(
      .WIDTH(CRC_SNAP_W)
  ) u_crc_snap_a (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (crc_a_load),
      .d       ({wts_fresh_a, wts_crc_a[`AA_CRC_W-1:8]}),
      .q       (crc_snap_a_reg),
      .mismatch(upset[12])
  );

  aa_tmr_reg #(
      .WIDTH(CRC_SNAP_W)
  ) u_crc_snap_b (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (crc_b_load),
      .d       ({wts_fresh_b, wts_crc_b[`AA_CRC_W-1:8]}),
      .q       (crc_snap_b_reg),
      .mismatch(upset[13])
  );

  // Select the CRC byte, live for byte 0 and from the snapshot above it
  assign crc_byte_index = reg_addr[2:0];
  assign crc_live       = in_crc_b ? wts_crc_b[7:0] : wts_crc_a[7:0];
  assign crc_snap       = in_crc_b ? crc_snap_b_reg : crc_snap_a_reg;

  always @(*) begin
    case (crc_byte_index)
      3'd0:    crc_byte = crc_live;
      3'd1:    crc_byte = crc_snap[7:0];
      3'd2:    crc_byte = crc_snap[15:8];
      3'd3:    crc_byte = crc_snap[23:16];
      default: crc_byte = {7'd0, crc_snap[CRC_SNAP_W-1]};
    endcase
  end

  // Show the offset of a misaligned link only, so an aligned link reads zero
  // whatever the receiver holds
  assign misalign_offset = rx_misaligned[link_index] ?
                           rx_offset[`AA_DELAY_W*link_index+:`AA_DELAY_W] : {`AA_DELAY_W{1'b0}};

  // Read mux
  assign status = {
    unarmed_reg, refused_reg, wts_blocked, wts_armed, wts_active_bank, fill_done, bc_synced, locked
  };

  always @(*) begin
    reg_rdata = 8'h00;
    if (in_counters) begin
      reg_rdata = reg_addr[0] ? counter_high : counter_value[7:0];
    end else if ((reg_addr >= `AA_ADDR_LINK_DELAY) && (reg_addr < DELAY_END)) begin
      reg_rdata = {5'd0, link_delay_reg[`AA_DELAY_W*link_index+:`AA_DELAY_W]};
    end else if ((reg_addr >= `AA_ADDR_MISALIGN) && (reg_addr < MISALIGN_END)) begin
      reg_rdata = {rx_misaligned[link_index], 4'd0, misalign_offset};
    end else if (in_crc_a || in_crc_b) begin
      reg_rdata = crc_byte;
    end else begin
      case (reg_addr)
        `AA_ADDR_ID:                      reg_rdata = `AA_ID_VALUE;
        `AA_ADDR_REVISION:                reg_rdata = `AA_REVISION_VALUE;
        `AA_ADDR_CTRL:                    reg_rdata = {6'd0, tp_enable_reg, wts_armed};
        `AA_ADDR_STATUS:                  reg_rdata = status;
        `AA_ADDR_LINK_MASK:               reg_rdata = link_mask_reg[7:0];
        `AA_ADDR_LINK_MASK + 16'd1:       reg_rdata = {4'd0, link_mask_reg[11:8]};
        `AA_ADDR_BC0_PRESET:              reg_rdata = bc0_preset_reg[7:0];
        `AA_ADDR_BC0_PRESET + 16'd1:      reg_rdata = {4'd0, bc0_preset_reg[11:8]};
        `AA_ADDR_ORBIT_LAST:              reg_rdata = orbit_last_reg[7:0];
        `AA_ADDR_ORBIT_LAST + 16'd1:      reg_rdata = {4'd0, orbit_last_reg[11:8]};
        `AA_ADDR_TP_LINKS:                reg_rdata = tp_links_reg[7:0];
        `AA_ADDR_TP_LINKS + 16'd1:        reg_rdata = {4'd0, tp_links_reg[11:8]};
        `AA_ADDR_TP_CELLS:                reg_rdata = tp_cells_reg[7:0];
        `AA_ADDR_TP_CELLS + 16'd1:        reg_rdata = tp_cells_reg[15:8];
        `AA_ADDR_TP_CELLS + 16'd2:        reg_rdata = tp_cells_reg[23:16];
        `AA_ADDR_TP_CELLS + 16'd3:        reg_rdata = {4'd0, tp_cells_reg[27:24]};
        `AA_ADDR_LINK_ERR_STICKY:         reg_rdata = link_sticky_reg[7:0];
        `AA_ADDR_LINK_ERR_STICKY + 16'd1: reg_rdata = {4'd0, link_sticky_reg[11:8]};
        default:                          reg_rdata = 8'h00;
      endcase
    end
  end

  assign cfg_link_delay = link_delay_reg;
  assign cfg_link_mask  = link_mask_reg;
  assign cfg_tp_enable  = tp_enable_reg;
  assign cfg_tp_links   = tp_links_reg;
  assign cfg_tp_cells   = tp_cells_reg;
  assign bc0_preset     = bc0_preset_reg;
  assign orbit_last     = orbit_last_reg;

endmodule
