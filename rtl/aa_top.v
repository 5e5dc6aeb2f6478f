// Aachen-MLP top level
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_top #(
    parameter [6:0] I2C_ADDR = 7'h2C
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_strobe,
    input  wire [`AA_LINKS_W-1:0] s_link_data,
    input  wire [ `AA_FCMD_W-1:0] s_fcmd,
    input  wire                   i2c_scl,
    input  wire                   i2c_sda,
    output wire                   i2c_sda_oe,
    output wire [  `AA_OUT_W-1:0] m_data,
    output wire                   m_valid
);

  localparam integer SB_OUT_W = `AA_NUM_CLUS * (2 * `AA_UBAR_W + 1) + `AA_BC_W + `AA_XST_W;

  // Reset trees
  wire [                               2:0] rst_sync;
  wire [                               2:0] rst_tree;
  wire                                      rst_voted;

  // Crossing control
  wire [                   `AA_PHASE_W-1:0] phase;
  wire [                 3*`AA_PHASE_W-1:0] phase_copy;
  wire [                `AA_PIPE_UNITS-1:0] pipe_upset;
  wire [                               2:0] locked_copy;
  wire [                               2:0] late_slot_copy;
  wire                                      fill_done;
  wire [                      `AA_BC_W-1:0] xs_bc;
  wire                                      xs_bc_synced;
  wire                                      xs_cmd_bc0;
  wire                                      xs_cmd_resync;
  wire                                      xs_cmd_link_reset;
  wire                                      xs_cmd_swap;

  // Link configuration and status
  wire [                  `AA_DELAYS_W-1:0] cfg_link_delay;
  wire [                 `AA_NUM_LINKS-1:0] cfg_link_mask;
  wire                                      cfg_tp_enable;
  wire [                 `AA_NUM_LINKS-1:0] cfg_tp_links;
  wire [                `AA_TP_CELLS_W-1:0] cfg_tp_cells;
  wire [                 `AA_NUM_LINKS-1:0] rx_link_err;
  wire [                 `AA_NUM_LINKS-1:0] rx_misaligned;
  wire [                  `AA_DELAYS_W-1:0] rx_offset;
  wire                                      rx_upset;

  // Bank access
  wire                                      wts_req;
  wire                                      wts_we;
  wire [                `AA_REG_ADDR_W-1:0] wts_addr;
  wire [                               7:0] wts_wdata;
  wire                                      wts_done;
  wire                                      wts_ack;
  wire [                               7:0] wts_rdata;
  wire                                      ctl_arm_set;
  wire                                      ctl_arm_clr;
  wire                                      wts_armed;
  wire                                      wts_active_bank;
  wire                                      wts_blocked;
  wire                                      wts_unarmed_swap;
  wire                                      wts_refused;
  wire                                      wts_swapped;
  wire                                      wts_upset;
  wire [                     `AA_CRC_W-1:0] wts_crc_a;
  wire [                     `AA_CRC_W-1:0] wts_crc_b;
  wire                                      wts_fresh_a;
  wire                                      wts_fresh_b;

  // Section buses
  wire [      `AA_NUM_CELLS*`AA_GAIN_W-1:0] cal_gain;
  wire [       `AA_NUM_CELLS*`AA_THR_W-1:0] cal_thr;
  wire [                     `AA_THR_W-1:0] seed_thr;
  wire [                     `AA_NBR_W-1:0] seed_nbr;
  wire [                     `AA_NBR_W-1:0] clus_nbr;
  wire [`AA_NUM_FEAT*`AA_FEAT_OFFSET_W-1:0] feat_offset;
  wire [ `AA_NUM_FEAT*`AA_FEAT_SCALE_W-1:0] feat_scale;
  wire [      `AA_NUM_FEAT*`AA_SHIFT_W-1:0] feat_shift;
  wire [                     `AA_L1W_W-1:0] l1_weight;
  wire [           `AA_L1_N*`AA_BIAS_W-1:0] l1_bias;
  wire [           `AA_L1_N*`AA_MULT_W-1:0] l1_mult;
  wire [          `AA_L1_N*`AA_SHIFT_W-1:0] l1_shift;
  wire [                     `AA_L2W_W-1:0] l2_weight;
  wire [           `AA_L2_N*`AA_BIAS_W-1:0] l2_bias;
  wire [           `AA_L2_N*`AA_MULT_W-1:0] l2_mult;
  wire [          `AA_L2_N*`AA_SHIFT_W-1:0] l2_shift;
  wire [                      `AA_HW_W-1:0] head_weight;
  wire [         `AA_HEAD_N*`AA_BIAS_W-1:0] head_bias;
  wire [         `AA_HEAD_N*`AA_MULT_W-1:0] head_mult;
  wire [        `AA_HEAD_N*`AA_SHIFT_W-1:0] head_shift;
  wire [                  `AA_ESHIFT_W-1:0] out_eshift;
  wire [                    `AA_QUAL_W-1:0] out_qthr;
  wire                                      out_bank;

  // Receiver record
  wire [                   `AA_CODES_W-1:0] rx_codes;
  wire [                 `AA_NUM_LINKS-1:0] rx_link_bad;
  wire [                      `AA_BC_W-1:0] rx_bc;
  wire [                     `AA_XST_W-1:0] rx_status;

  // Calibration record
  wire [                      `AA_ES_W-1:0] cal_energy;
  wire [                 `AA_NUM_CELLS-1:0] cal_sat;
  wire [                     `AA_SUM_W-1:0] cal_total;
  wire [                 `AA_NUM_LINKS-1:0] cal_link_bad;
  wire [                      `AA_BC_W-1:0] cal_bc;
  wire [                     `AA_XST_W-1:0] cal_status;

  // Seed record
  wire [   `AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx;
  wire [                  `AA_NUM_CLUS-1:0] seed_valid;
  wire [                      `AA_ES_W-1:0] seed_energy;
  wire [                 `AA_NUM_CELLS-1:0] seed_sat;
  wire [                     `AA_SUM_W-1:0] seed_total;
  wire [                 `AA_NUM_LINKS-1:0] seed_link_bad;
  wire [                      `AA_BC_W-1:0] seed_bc;
  wire [                     `AA_XST_W-1:0] seed_status;

  // Cluster record
  wire [      `AA_NUM_CLUS*`AA_RINGS_W-1:0] clus_ring;
  wire [                  `AA_NUM_CLUS-1:0] clus_valid;
  wire [   `AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] clus_seed_idx;
  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum;
  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r0;
  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r1;
  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r2;
  wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt;
  wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r1;
  wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r2;
  wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_sat;
  wire [                  `AA_NUM_CLUS-1:0] clus_link_err;
  wire [                     `AA_SUM_W-1:0] clus_unclustered;
  wire [                     `AA_SUM_W-1:0] clus_total;
  wire [                      `AA_ES_W-1:0] clus_energy;
  wire [                      `AA_BC_W-1:0] clus_bc;
  wire [                     `AA_XST_W-1:0] clus_status;

  // Features and sideband
  wire [      `AA_NUM_CLUS*`AA_FEATS_W-1:0] feat_x;
  wire [                  `AA_NUM_CLUS-1:0] feat_valid;
  wire [                  `AA_NUM_CLUS-1:0] feat_sat;
  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] sb_energy;
  wire [       `AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_u;
  wire [       `AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_v;
  wire [                  `AA_NUM_CLUS-1:0] sb_link_err;
  wire [                      `AA_BC_W-1:0] sb_bc;
  wire [                     `AA_XST_W-1:0] sb_status;

  // Network
  wire [                 `AA_L1_ACTS_W-1:0] l1_act;
  wire                                      l1_valid;
  wire [                    `AA_FLAG_W-1:0] l1_flags;
  wire [                    `AA_CORR_W-1:0] l23_corr;
  wire [                    `AA_QUAL_W-1:0] l23_quality;
  wire                                      l23_valid;
  wire [                    `AA_FLAG_W-1:0] l23_flags;
  wire [                     `AA_POS_W-1:0] l23_du;
  wire [                     `AA_POS_W-1:0] l23_dv;
  wire                                      l23_pos_clip;

  // Corrected clusters
  wire [       `AA_NUM_CLUS*`AA_EOUT_W-1:0] exp_energy;
  wire [       `AA_NUM_CLUS*`AA_QUAL_W-1:0] exp_quality;
  wire [                  `AA_NUM_CLUS-1:0] exp_valid;
  wire [       `AA_NUM_CLUS*`AA_FLAG_W-1:0] exp_flags;
  wire [        `AA_NUM_CLUS*`AA_POS_W-1:0] exp_du;
  wire [        `AA_NUM_CLUS*`AA_POS_W-1:0] exp_dv;

  // Output events
  wire                                      out_evt_valid;
  wire [                               1:0] out_evt_crossing;
  wire [            `AA_EVT_CLUSTERS_W-1:0] out_evt_clusters;

  // Sideband delay lines
  wire [                      SB_OUT_W-1:0] sb_in;
  wire [                      SB_OUT_W-1:0] sb_out;
  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] sb_exp_energy;
  wire [       `AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_out_u;
  wire [       `AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_out_v;
  wire [                  `AA_NUM_CLUS-1:0] sb_out_link_err;
  wire [                      `AA_BC_W-1:0] sb_out_bc;
  wire [                     `AA_XST_W-1:0] sb_out_status;
  wire                                      sb_shift;
  wire [      2*`AA_NUM_CLUS*`AA_SUM_W-1:0] unused_energy_taps;
  wire [                    4*SB_OUT_W-1:0] unused_out_taps;

  // Reset synchronizers and tree votes
  // Every tree follows the vote of all three synchronizers, so that a chain
  // that resolves the release of rst an edge late moves every tree together.
  genvar tree;
  generate
    for (tree = 0; tree < 3; tree = tree + 1) begin : g_reset
      aa_reset_sync u_reset_sync (
          .clk    (clk),
          .rst_in (rst),
          .rst_out(rst_sync[tree])
      );

      aa_vote #(
          .WIDTH(1)
      ) u_reset_vote (
          .own    (rst_sync[tree]),
          .other_a(rst_sync[(tree+1)%3]),
          .other_b(rst_sync[(tree+2)%3]),
          .q      (rst_tree[tree])
      );
    end
  endgenerate

  // Vote the trees for data-path registers that need a reset
  assign rst_voted = (rst_tree[0] & rst_tree[1]) | (rst_tree[1] & rst_tree[2]) |
                     (rst_tree[0] & rst_tree[2]);

  aa_ctl #(
      .I2C_ADDR(I2C_ADDR)
  ) u_ctl (
      .clk              (clk),
      .rst_tree         (rst_tree),
      .s_strobe         (s_strobe),
      .s_fcmd           (s_fcmd),
      .i2c_scl          (i2c_scl),
      .i2c_sda          (i2c_sda),
      .i2c_sda_oe       (i2c_sda_oe),
      .phase            (phase),
      .phase_copy       (phase_copy),
      .locked_copy      (locked_copy),
      .late_slot_copy   (late_slot_copy),
      .fill_done        (fill_done),
      .xs_bc            (xs_bc),
      .xs_bc_synced     (xs_bc_synced),
      .xs_cmd_bc0       (xs_cmd_bc0),
      .xs_cmd_resync    (xs_cmd_resync),
      .xs_cmd_link_reset(xs_cmd_link_reset),
      .xs_cmd_swap      (xs_cmd_swap),
      .cfg_link_delay   (cfg_link_delay),
      .cfg_link_mask    (cfg_link_mask),
      .cfg_tp_enable    (cfg_tp_enable),
      .cfg_tp_links     (cfg_tp_links),
      .cfg_tp_cells     (cfg_tp_cells),
      .rx_link_err      (rx_link_err),
      .rx_misaligned    (rx_misaligned),
      .rx_offset        (rx_offset),
      .rx_upset         (rx_upset),
      .wts_req          (wts_req),
      .wts_we           (wts_we),
      .wts_addr         (wts_addr),
      .wts_wdata        (wts_wdata),
      .wts_done         (wts_done),
      .wts_ack          (wts_ack),
      .wts_rdata        (wts_rdata),
      .ctl_arm_set      (ctl_arm_set),
      .ctl_arm_clr      (ctl_arm_clr),
      .wts_armed        (wts_armed),
      .wts_active_bank  (wts_active_bank),
      .wts_blocked      (wts_blocked),
      .wts_unarmed_swap (wts_unarmed_swap),
      .wts_refused      (wts_refused),
      .wts_swapped      (wts_swapped),
      .wts_upset        (wts_upset),
      .wts_crc_a        (wts_crc_a),
      .wts_crc_b        (wts_crc_b),
      .wts_fresh_a      (wts_fresh_a),
      .wts_fresh_b      (wts_fresh_b),
      .out_evt_valid    (out_evt_valid),
      .out_evt_crossing (out_evt_crossing),
      .out_evt_clusters (out_evt_clusters),
      .pipe_upset       (pipe_upset)
  );

  // Stop on section sizes that are not the block's own, because the section buses here are
  // sized by the shared defines and the bank map by the block's layer sizes
  generate
    if ((`AA_WTS_CAL_CELLS != `AA_NUM_CELLS) || (`AA_WTS_NBR_ROWS != `AA_NUM_CELLS) ||
        (`AA_WTS_FEAT_N != `AA_NUM_FEAT) ||
        (`AA_WTS_L1_N != `AA_L1_N) || (`AA_WTS_L1_IN != `AA_L1_IN) ||
        (`AA_WTS_L2_N != `AA_L2_N) || (`AA_WTS_L2_IN != `AA_L2_IN) ||
        (`AA_WTS_HEAD_N != `AA_HEAD_N) || (`AA_WTS_HEAD_POS != `AA_HEAD_N - `AA_HEAD_PAIR) ||
        (`AA_WTS_HEAD_IN != `AA_HEAD_IN)) begin : g_check_wts
      aa_error_AA_WTS_defines_set_in_a_top_level_build u_error ();
    end else if ((`AA_L1_N * `AA_L1_IN != `AA_OFS_L1R - `AA_OFS_L1W) ||
                 (`AA_L2_N * `AA_L2_IN != `AA_OFS_L2R - `AA_OFS_L2W) ||
                 (`AA_HEAD_PAIR * `AA_HEAD_IN != `AA_OFS_HR - `AA_OFS_HW) ||
                 ((`AA_HEAD_N - `AA_HEAD_PAIR) * `AA_HEAD_IN != `AA_OFS_HRP - `AA_OFS_HWP)) begin : g_check_layers
      aa_error_AA_L1_N_AA_L2_N_or_AA_HEAD_IN_differs_from_the_bank_map u_error ();
    end
  endgenerate

  aa_wts u_wts (
      .clk             (clk),
      .rst_tree        (rst_tree),
      .phase           (phase),
      .xs_cmd_swap     (xs_cmd_swap),
      .wts_req         (wts_req),
      .wts_we          (wts_we),
      .wts_addr        (wts_addr),
      .wts_wdata       (wts_wdata),
      .wts_done        (wts_done),
      .wts_ack         (wts_ack),
      .wts_rdata       (wts_rdata),
      .ctl_arm_set     (ctl_arm_set),
      .ctl_arm_clr     (ctl_arm_clr),
      .wts_armed       (wts_armed),
      .wts_active_bank (wts_active_bank),
      .wts_blocked     (wts_blocked),
      .wts_unarmed_swap(wts_unarmed_swap),
      .wts_refused     (wts_refused),
      .wts_swapped     (wts_swapped),
      .wts_upset       (wts_upset),
      .wts_crc_a       (wts_crc_a),
      .wts_crc_b       (wts_crc_b),
      .wts_fresh_a     (wts_fresh_a),
      .wts_fresh_b     (wts_fresh_b),
      .cal_gain        (cal_gain),
      .cal_thr         (cal_thr),
      .seed_thr        (seed_thr),
      .seed_nbr        (seed_nbr),
      .clus_nbr        (clus_nbr),
      .feat_offset     (feat_offset),
      .feat_scale      (feat_scale),
      .feat_shift      (feat_shift),
      .l1_weight       (l1_weight),
      .l1_bias         (l1_bias),
      .l1_mult         (l1_mult),
      .l1_shift        (l1_shift),
      .l2_weight       (l2_weight),
      .l2_bias         (l2_bias),
      .l2_mult         (l2_mult),
      .l2_shift        (l2_shift),
      .head_weight     (head_weight),
      .head_bias       (head_bias),
      .head_mult       (head_mult),
      .head_shift      (head_shift),
      .out_eshift      (out_eshift),
      .out_qthr        (out_qthr),
      .out_bank        (out_bank)
  );

  aa_rx u_rx (
      .clk              (clk),
      .rst              (rst_voted),
      .rst_tree         (rst_tree),
      .s_link_data      (s_link_data),
      .phase            (phase),
      .xs_bc            (xs_bc),
      .xs_bc_synced     (xs_bc_synced),
      .xs_cmd_bc0       (xs_cmd_bc0),
      .xs_cmd_resync    (xs_cmd_resync),
      .xs_cmd_link_reset(xs_cmd_link_reset),
      .cfg_link_delay   (cfg_link_delay),
      .cfg_link_mask    (cfg_link_mask),
      .cfg_tp_enable    (cfg_tp_enable),
      .cfg_tp_links     (cfg_tp_links),
      .cfg_tp_cells     (cfg_tp_cells),
      .rx_codes         (rx_codes),
      .rx_link_bad      (rx_link_bad),
      .rx_bc            (rx_bc),
      .rx_status        (rx_status),
      .rx_link_err      (rx_link_err),
      .rx_misaligned    (rx_misaligned),
      .rx_offset        (rx_offset),
      .rx_upset         (rx_upset)
  );

  aa_cal u_cal (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .phase       (phase),
      .rx_codes    (rx_codes),
      .rx_link_bad (rx_link_bad),
      .rx_bc       (rx_bc),
      .rx_status   (rx_status),
      .cal_gain    (cal_gain),
      .cal_thr     (cal_thr),
      .cal_energy  (cal_energy),
      .cal_sat     (cal_sat),
      .cal_total   (cal_total),
      .cal_link_bad(cal_link_bad),
      .cal_bc      (cal_bc),
      .cal_status  (cal_status),
      .upset       (pipe_upset[`AA_PIPE_CAL])
  );

  aa_seed u_seed (
      .clk          (clk),
      .rst_tree     (rst_tree),
      .phase        (phase),
      .cal_energy   (cal_energy),
      .cal_sat      (cal_sat),
      .cal_total    (cal_total),
      .cal_link_bad (cal_link_bad),
      .cal_bc       (cal_bc),
      .cal_status   (cal_status),
      .seed_thr     (seed_thr),
      .seed_nbr     (seed_nbr),
      .seed_idx     (seed_idx),
      .seed_valid   (seed_valid),
      .seed_energy  (seed_energy),
      .seed_sat     (seed_sat),
      .seed_total   (seed_total),
      .seed_link_bad(seed_link_bad),
      .seed_bc      (seed_bc),
      .seed_status  (seed_status),
      .upset        (pipe_upset[`AA_PIPE_SEED])
  );

  aa_clus u_clus (
      .clk             (clk),
      .rst_tree        (rst_tree),
      .phase           (phase),
      .seed_idx        (seed_idx),
      .seed_valid      (seed_valid),
      .seed_energy     (seed_energy),
      .seed_sat        (seed_sat),
      .seed_total      (seed_total),
      .seed_link_bad   (seed_link_bad),
      .seed_bc         (seed_bc),
      .seed_status     (seed_status),
      .clus_nbr        (clus_nbr),
      .clus_ring       (clus_ring),
      .clus_valid      (clus_valid),
      .clus_seed_idx   (clus_seed_idx),
      .clus_sum        (clus_sum),
      .clus_sum_r0     (clus_sum_r0),
      .clus_sum_r1     (clus_sum_r1),
      .clus_sum_r2     (clus_sum_r2),
      .clus_cnt        (clus_cnt),
      .clus_cnt_r1     (clus_cnt_r1),
      .clus_cnt_r2     (clus_cnt_r2),
      .clus_cnt_sat    (clus_cnt_sat),
      .clus_link_err   (clus_link_err),
      .clus_unclustered(clus_unclustered),
      .clus_total      (clus_total),
      .clus_energy     (clus_energy),
      .clus_bc         (clus_bc),
      .clus_status     (clus_status),
      .upset           (pipe_upset[`AA_PIPE_CLUS])
  );

  // Stop on a feature layout size. slang reads every file as its own compilation unit and sees
  // these defines only when they are given on the command line. Verilator also carries over the
  // defaults of aa_feat, which pass.
  generate
`ifdef AA_FEAT_CLUSTERS
    if (`AA_FEAT_CLUSTERS != `AA_NUM_CLUS) begin : g_check_feat_clusters
      aa_error_AA_FEAT_CLUSTERS_set_in_a_top_level_build u_error ();
    end
`endif
`ifdef AA_FEAT_KEPT
    if (`AA_FEAT_KEPT != (1 << `AA_NUM_FEAT) - 1) begin : g_check_feat_kept
      aa_error_AA_FEAT_KEPT_set_in_a_top_level_build u_error ();
    end
`endif
  endgenerate

  aa_feat u_feat (
      .clk             (clk),
      .rst_tree        (rst_tree),
      .phase           (phase),
      .clus_ring       (clus_ring),
      .clus_valid      (clus_valid),
      .clus_seed_idx   (clus_seed_idx),
      .clus_sum        (clus_sum),
      .clus_sum_r0     (clus_sum_r0),
      .clus_sum_r1     (clus_sum_r1),
      .clus_sum_r2     (clus_sum_r2),
      .clus_cnt        (clus_cnt),
      .clus_cnt_r1     (clus_cnt_r1),
      .clus_cnt_r2     (clus_cnt_r2),
      .clus_cnt_sat    (clus_cnt_sat),
      .clus_link_err   (clus_link_err),
      .clus_unclustered(clus_unclustered),
      .clus_total      (clus_total),
      .clus_energy     (clus_energy),
      .clus_bc         (clus_bc),
      .clus_status     (clus_status),
      .feat_offset     (feat_offset),
      .feat_scale      (feat_scale),
      .feat_shift      (feat_shift),
      .feat_x          (feat_x),
      .feat_valid      (feat_valid),
      .feat_sat        (feat_sat),
      .sb_energy       (sb_energy),
      .sb_u            (sb_u),
      .sb_v            (sb_v),
      .sb_link_err     (sb_link_err),
      .sb_bc           (sb_bc),
      .sb_status       (sb_status),
      .upset           (pipe_upset[`AA_PIPE_FEAT])
  );

  // Carry the sideband to aa_exp and aa_out, one shift per crossing
  assign sb_shift = (phase == `AA_T_SB_SHIFT_PHASE);
  assign sb_in    = {sb_status, sb_bc, sb_link_err, sb_v, sb_u};

  aa_delay #(
      .WIDTH(`AA_NUM_CLUS * `AA_SUM_W),
      .DEPTH(2)
  ) u_sideband_energy (
      .clk (clk),
      .en  (sb_shift),
      .d   (sb_energy),
      .taps(unused_energy_taps),
      .q   (sb_exp_energy)
  );

  aa_delay #(
      .WIDTH(SB_OUT_W),
      .DEPTH(4)
  ) u_sideband_out (
      .clk (clk),
      .en  (sb_shift),
      .d   (sb_in),
      .taps(unused_out_taps),
      .q   (sb_out)
  );

  assign {sb_out_status, sb_out_bc, sb_out_link_err, sb_out_v, sb_out_u} = sb_out;

  aa_l1 u_l1 (
      .clk       (clk),
      .rst_tree  (rst_tree),
      .phase     (phase),
      .feat_x    (feat_x),
      .feat_valid(feat_valid),
      .feat_sat  (feat_sat),
      .l1_weight (l1_weight),
      .l1_bias   (l1_bias),
      .l1_mult   (l1_mult),
      .l1_shift  (l1_shift),
      .l1_act    (l1_act),
      .l1_valid  (l1_valid),
      .l1_flags  (l1_flags),
      .upset     (pipe_upset[`AA_PIPE_L1])
  );

  aa_l23 u_l23 (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .phase       (phase),
      .l1_act      (l1_act),
      .l1_valid    (l1_valid),
      .l1_flags    (l1_flags),
      .l2_weight   (l2_weight),
      .l2_bias     (l2_bias),
      .l2_mult     (l2_mult),
      .l2_shift    (l2_shift),
      .head_weight (head_weight),
      .head_bias   (head_bias),
      .head_mult   (head_mult),
      .head_shift  (head_shift),
      .l23_corr    (l23_corr),
      .l23_quality (l23_quality),
      .l23_valid   (l23_valid),
      .l23_flags   (l23_flags),
      .l23_du      (l23_du),
      .l23_dv      (l23_dv),
      .l23_pos_clip(l23_pos_clip),
      .upset       (pipe_upset[`AA_PIPE_L23])
  );

  aa_exp u_exp (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .phase       (phase),
      .l23_corr    (l23_corr),
      .l23_quality (l23_quality),
      .l23_valid   (l23_valid),
      .l23_flags   (l23_flags),
      .l23_du      (l23_du),
      .l23_dv      (l23_dv),
      .l23_pos_clip(l23_pos_clip),
      .sb_energy   (sb_exp_energy),
      .out_eshift  (out_eshift),
      .exp_energy  (exp_energy),
      .exp_quality (exp_quality),
      .exp_valid   (exp_valid),
      .exp_flags   (exp_flags),
      .exp_du      (exp_du),
      .exp_dv      (exp_dv),
      .upset       (pipe_upset[`AA_PIPE_EXP])
  );

  aa_out u_out (
      .clk             (clk),
      .rst_tree        (rst_tree),
      .phase           (phase),
      .phase_copy      (phase_copy),
      .locked_copy     (locked_copy),
      .late_slot_copy  (late_slot_copy),
      .fill_done       (fill_done),
      .exp_energy      (exp_energy),
      .exp_quality     (exp_quality),
      .exp_valid       (exp_valid),
      .exp_flags       (exp_flags),
      .exp_du          (exp_du),
      .exp_dv          (exp_dv),
      .sb_u            (sb_out_u),
      .sb_v            (sb_out_v),
      .sb_link_err     (sb_out_link_err),
      .sb_bc           (sb_out_bc),
      .sb_status       (sb_out_status),
      .out_qthr        (out_qthr),
      .out_bank        (out_bank),
      .m_data          (m_data),
      .m_valid         (m_valid),
      .out_evt_valid   (out_evt_valid),
      .out_evt_crossing(out_evt_crossing),
      .out_evt_clusters(out_evt_clusters)
  );

endmodule
