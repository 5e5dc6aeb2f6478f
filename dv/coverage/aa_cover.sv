// Test-plan cover points on unit ports
`include "aa_defines.vh"
`include "aa_chk_pkg.svh"

// Live window of a unit whose flops power up random: open once every reset tree has been
// asserted for two edges, and shut again while any tree is in reset
module aa_cover_live (
    input  logic       clk,
    input  logic [2:0] rst_tree,
    output logic       live
);
  logic reset_seen;
  logic reset_last;
  initial reset_seen = 1'b0;
  initial reset_last = 1'b0;
  always @(posedge clk) begin
    reset_last <= rst_tree == 3'b111;
    if (rst_tree == 3'b111 && reset_last) reset_seen <= 1'b1;
  end
  assign live = reset_seen && rst_tree == 3'b000;
endmodule

// Cell calibration inputs and outputs
module aa_cover_cal (
    input logic                      clk,
    input logic [ `AA_PHASE_W-1:0]   phase,
    input logic [ `AA_CODES_W-1:0]   rx_codes,
    input logic [`AA_NUM_LINKS-1:0]  rx_link_bad,
    input logic [`AA_NUM_CELLS-1:0]  cal_sat
);
  localparam int CODE_W = 7;

  wire input_phase = phase == `AA_PHASE_W'(`AA_WIN_CAL % `AA_CYCLES);
  wire result_phase = phase == `AA_PHASE_W'((`AA_T_CAL + 1) % `AA_CYCLES);

  // Check every code for the largest exponent and mantissa
  function automatic bit all_max(input logic [`AA_CODES_W-1:0] codes);
    for (int site = 0; site < `AA_NUM_CELLS; site++) begin
      if (codes[CODE_W*site+:CODE_W] !== 7'h7F) return 1'b0;
    end
    return 1'b1;
  endfunction

  cov_cal_all_cells_max_exponent :
  cover property (@(posedge clk) input_phase && all_max(rx_codes));
  cov_cal_bad_link : cover property (@(posedge clk) input_phase && |rx_link_bad);
  cov_cal_cell_saturated : cover property (@(posedge clk) result_phase && |cal_sat);
endmodule

// Seed finder inputs and outputs
module aa_cover_seed (
    input logic                    clk,
    input logic [`AA_PHASE_W-1:0]  phase,
    input logic [   `AA_ES_W-1:0]  cal_energy,
    input logic [  `AA_THR_W-1:0]  seed_thr,
    input logic [  `AA_NBR_W-1:0]  seed_nbr,
    input logic [`AA_NUM_CLUS-1:0] seed_valid,
    input logic [  `AA_XST_W-1:0]  seed_status
);
  localparam int CELLS = `AA_NUM_CELLS;
  localparam int E_W = `AA_E_W;

  wire input_phase = phase == `AA_PHASE_W'(`AA_WIN_CLU_SEED % `AA_CYCLES);
  wire result_phase = phase == `AA_PHASE_W'((`AA_T_SEED + 1) % `AA_CYCLES);

  // Find a local maximum that wins a tie against an equal neighbour
  function automatic bit tie_won(input logic [`AA_ES_W-1:0] energy,
                                 input logic [`AA_NBR_W-1:0] table_bits,
                                 input logic [`AA_THR_W-1:0] threshold);
    bit candidate[CELLS];
    for (int i = 0; i < CELLS; i++) begin
      logic [E_W-1:0] ei = energy[E_W*i+:E_W];
      candidate[i] = ei != 0 && ei >= threshold;
      for (int j = 0; j < CELLS && candidate[i]; j++) begin
        logic [E_W-1:0] ej = energy[E_W*j+:E_W];
        if (j != i && table_bits[CELLS*i+j] && !(ei > ej || (ei == ej && i < j)))
          candidate[i] = 1'b0;
      end
    end
    for (int i = 0; i < CELLS; i++) begin
      if (!candidate[i]) continue;
      for (int j = 0; j < CELLS; j++) begin
        if (j != i && table_bits[CELLS*i+j] && energy[E_W*j+:E_W] == energy[E_W*i+:E_W])
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  cov_seed_equal_adjacent :
  cover property (@(posedge clk) input_phase && tie_won(cal_energy, seed_nbr, seed_thr));
  cov_seed_overflow :
  cover property (@(posedge clk) result_phase && seed_status[`AA_XST_SEED_OVF]);
  cov_seed_none : cover property (@(posedge clk) result_phase && seed_valid == '0);
endmodule

// Cluster builder inputs and outputs
module aa_cover_clus (
    input logic                                    clk,
    input logic [                 `AA_PHASE_W-1:0] phase,
    input logic [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0]  seed_idx,
    input logic [                `AA_NUM_CLUS-1:0] seed_valid,
    input logic [                  `AA_NBR_W-1:0]  clus_nbr,
    input logic [                `AA_NUM_CLUS-1:0] clus_link_err
);
  localparam int CELLS = `AA_NUM_CELLS;
  localparam int IDX_W = `AA_CELL_IDX_W;

  wire input_phase = phase == `AA_PHASE_W'(`AA_WIN_CLU_CLUS % `AA_CYCLES);
  wire result_phase = phase == `AA_PHASE_W'((`AA_T_CLUS + 1) % `AA_CYCLES);

  // Find a non-seed cell inside two or more footprints
  function automatic bit shared_cell(input logic [`AA_NUM_CLUS*IDX_W-1:0] seeds,
                                     input logic [`AA_NUM_CLUS-1:0] valid,
                                     input logic [`AA_NBR_W-1:0] table_bits);
    logic [CELLS-1:0] footprint[`AA_NUM_CLUS];
    logic [CELLS-1:0] seed_cells = '0;
    for (int slot = 0; slot < `AA_NUM_CLUS; slot++) begin
      int seed = int'(seeds[IDX_W*slot+:IDX_W]);
      logic [CELLS-1:0] ring1;
      logic [CELLS-1:0] ring2 = '0;
      footprint[slot] = '0;
      if (!valid[slot] || seed >= CELLS) continue;
      seed_cells[seed] = 1'b1;
      ring1 = table_bits[CELLS*seed+:CELLS];
      for (int site = 0; site < CELLS; site++) begin
        if (ring1[site]) ring2 |= table_bits[CELLS*site+:CELLS];
      end
      footprint[slot] = ring1 | ring2;
      footprint[slot][seed] = 1'b1;
    end
    for (int a = 0; a < `AA_NUM_CLUS; a++) begin
      for (int b = a + 1; b < `AA_NUM_CLUS; b++) begin
        if ((footprint[a] & footprint[b] & ~seed_cells) != '0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  cov_clus_shared_cell :
  cover property (@(posedge clk) input_phase && shared_cell(seed_idx, seed_valid, clus_nbr));
  cov_clus_link_error : cover property (@(posedge clk) result_phase && |clus_link_err);
endmodule

// Feature standardization results
module aa_cover_feat (
    input logic                    clk,
    input logic [ `AA_PHASE_W-1:0] phase,
    input logic [`AA_NUM_CLUS-1:0] feat_valid,
    input logic [`AA_NUM_CLUS-1:0] feat_sat
);
  wire result_phase = phase == `AA_PHASE_W'((`AA_T_FEAT + 1) % `AA_CYCLES);

  cov_feat_saturated : cover property (@(posedge clk) result_phase && |(feat_valid & feat_sat));
endmodule

// Position head requantization
module aa_cover_l23 (
    input logic                   clk,
    input logic [            2:0] rst_tree,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [  `AA_POS_W-1:0] l23_du,
    input logic [  `AA_POS_W-1:0] l23_dv,
    input logic                   l23_pos_clip,
    input logic [ `AA_HEAD_N-1:0] head_clipped
);
  localparam logic [`AA_POS_W-1:0] POS_LOW = {1'b1, {(`AA_POS_W - 1) {1'b0}}};
  localparam logic [`AA_POS_W-1:0] POS_HIGH = {1'b0, {(`AA_POS_W - 1) {1'b1}}};

  // Count nothing before the trees have been in reset for two edges
  wire live;

  aa_cover_live u_live (
      .clk     (clk),
      .rst_tree(rst_tree),
      .live    (live)
  );

  // Sample each cluster's corrections once, in the first cycle they are valid
  function automatic bit result_phase(input logic [`AA_PHASE_W-1:0] now);
    for (int slot = 0; slot < `AA_NUM_CLUS; slot++) begin
      if (now == `AA_PHASE_W'((`AA_T_L23_POS + 1 + 4 * slot) % `AA_CYCLES)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Tell a clip from a result that lands exactly on the limit
  wire sampled = live && result_phase(phase) && l23_pos_clip;
  wire du_clipped = head_clipped[`AA_HEAD_DU];
  wire dv_clipped = head_clipped[`AA_HEAD_DV];

  cov_l23_pos_clip_low :
  cover property (@(posedge clk) sampled &&
                  ((du_clipped && l23_du == POS_LOW) || (dv_clipped && l23_dv == POS_LOW)));
  cov_l23_pos_clip_high :
  cover property (@(posedge clk) sampled &&
                  ((du_clipped && l23_du == POS_HIGH) || (dv_clipped && l23_dv == POS_HIGH)));
endmodule

// Exponential stage inputs and flags
module aa_cover_exp (
    input logic                                 clk,
    input logic [               `AA_CORR_W-1:0] l23_corr,
    input logic                                 l23_valid,
    input logic [`AA_NUM_CLUS-1:0]              exp_valid,
    input logic [`AA_NUM_CLUS*`AA_FLAG_W-1:0]   exp_flags
);
  // Find a valid cluster whose corrected energy saturated
  function automatic bit out_saturated(input logic [`AA_NUM_CLUS-1:0] valid,
                                       input logic [`AA_NUM_CLUS*`AA_FLAG_W-1:0] flags);
    for (int slot = 0; slot < `AA_NUM_CLUS; slot++) begin
      if (valid[slot] && flags[`AA_FLAG_W*slot+`AA_FLAG_OUT_SAT]) return 1'b1;
    end
    return 1'b0;
  endfunction

  cov_exp_input_low_edge :
  cover property (@(posedge clk) l23_valid && l23_corr == `AA_CORR_W'(16'h8000));
  cov_exp_input_high_edge :
  cover property (@(posedge clk) l23_valid && l23_corr == `AA_CORR_W'(16'h7FFF));
  cov_exp_out_saturated : cover property (@(posedge clk) out_saturated(exp_valid, exp_flags));
endmodule

// Fast commands, strobes and bank access at the control unit
module aa_cover_ctl (
    input logic                   clk,
    input logic                   s_strobe,
    input logic [ `AA_FCMD_W-1:0] s_fcmd,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic                   locked,
    input logic                   xs_cmd_resync,
    input logic                   xs_cmd_swap,
    input logic                   wts_req,
    input logic                   wts_we,
    input logic                   wts_armed,
    input logic                   wts_unarmed_swap,
    input logic                   wts_refused,
    input logic                   wts_swapped
);
  wire fcmd_valid = ^s_fcmd && s_fcmd[`AA_FCMD_RSVD_MSB:`AA_FCMD_RSVD_LSB] == '0;
  wire relock = s_strobe && locked && phase != '0 && fcmd_valid && s_fcmd[`AA_FCMD_RESYNC];

  // Count nothing before the first full reset or during a reset. The tests
  // start from random register values, and an event flop that powers up set
  // would otherwise count a swap that never happened. The reset is the bench's
  // own view of the rst pin, because the trees also start random.
  wire in_reset = aa_chk_pkg::tb_reset;
  logic reset_seen;
  logic reset_last;
  initial reset_seen = 1'b0;
  initial reset_last = 1'b0;
  always @(posedge clk) begin
    reset_last <= in_reset;
    if (in_reset && reset_last) reset_seen <= 1'b1;
  end
  wire live = reset_seen && !in_reset;

  cov_ctl_swap_with_resync :
  cover property (@(posedge clk) live && xs_cmd_swap && xs_cmd_resync && wts_armed);
  cov_ctl_swap_executed : cover property (@(posedge clk) live && wts_swapped);
  cov_ctl_unarmed_swap : cover property (@(posedge clk) live && wts_unarmed_swap);
  cov_ctl_bank_write_refused : cover property (@(posedge clk) live && wts_refused);
  cov_ctl_bank_read : cover property (@(posedge clk) live && wts_req && !wts_we);
  cov_ctl_relock : cover property (@(posedge clk) live && relock);
  cov_ctl_stray_strobe :
  cover property (@(posedge clk) live && s_strobe && locked && phase != '0 && !relock);
  cov_ctl_missing_strobe :
  cover property (@(posedge clk) live && locked && phase == '0 && !s_strobe);
  cov_ctl_bad_fast_command :
  cover property (@(posedge clk) live && s_strobe && locked && phase == '0 && !fcmd_valid);
endmodule

// Output words at the port
module aa_cover_out (
    input logic                   clk,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [  `AA_OUT_W-1:0] m_data,
    input logic                   m_valid
);
  localparam int HDR_VALID = 19;
  localparam int HDR_NCLUS = 16;
  localparam int HDR_QCUT = 9;

  // Count nothing before the first full reset or during a reset, as at aa_ctl
  wire in_reset = aa_chk_pkg::tb_reset;
  logic reset_seen;
  logic reset_last;
  initial reset_seen = 1'b0;
  initial reset_last = 1'b0;
  always @(posedge clk) begin
    reset_last <= in_reset;
    if (in_reset && reset_last) reset_seen <= 1'b1;
  end
  wire live = reset_seen && !in_reset;

  wire sent = live && m_valid && m_data[HDR_VALID];

  cov_out_fill_slot : cover property (@(posedge clk) live && m_valid && m_data == '0);
  cov_out_three_clusters : cover property (@(posedge clk) sent && m_data[HDR_NCLUS+:2] == 2'd3);
  cov_out_no_cluster : cover property (@(posedge clk) sent && m_data[HDR_NCLUS+:2] == 2'd0);
  cov_out_quality_cut : cover property (@(posedge clk) sent && m_data[HDR_QCUT]);
  cov_out_late_slot : cover property (@(posedge clk) live && m_valid && phase != '0);
endmodule

// Corrected U and V at the output packer
module aa_cover_out_pos (
    input logic                                clk,
    input logic [                         2:0] rst_tree,
    input logic [             `AA_PHASE_W-1:0] phase,
    input logic [`AA_NUM_CLUS*`AA_UBAR_W-1:0]  sb_u,
    input logic [`AA_NUM_CLUS*`AA_UBAR_W-1:0]  sb_v,
    input logic [ `AA_NUM_CLUS*`AA_POS_W-1:0]  du_reg,
    input logic [ `AA_NUM_CLUS*`AA_POS_W-1:0]  dv_reg,
    input logic [            `AA_NUM_CLUS-1:0] valid_reg,
    input logic [`AA_NUM_CLUS*`AA_FLAG_W-1:0]  flags_reg
);
  localparam int CLUS = `AA_NUM_CLUS;
  localparam int MEAN_W = `AA_UBAR_W;
  localparam int POS_W = `AA_POS_W;
  localparam int FIELD_END = 64 * 8;
  localparam int CLIP_LOW = 0;
  localparam int CLIP_HIGH = 1;
  localparam int CARRY = 2;

  // Count nothing before the trees have been in reset for two edges
  wire live;

  aa_cover_live u_live (
      .clk     (clk),
      .rst_tree(rst_tree),
      .live    (live)
  );

  // Sample once per crossing, in the cycle that registers U and V
  wire sideband_phase = phase == `AA_PHASE_W'(`AA_T_OUT % `AA_CYCLES);

  // Find a valid cluster whose mean and correction fall in the given case
  function automatic bit any_case(input int kind,
                                  input logic [CLUS*MEAN_W-1:0] means,
                                  input logic [CLUS*POS_W-1:0] deltas,
                                  input logic [CLUS-1:0] valid);
    for (int slot = 0; slot < CLUS; slot++) begin
      int mean = int'(means[MEAN_W*slot+:MEAN_W]);
      int delta = int'($signed(deltas[POS_W*slot+:POS_W]));
      int sum = mean + delta;
      bit hit;
      case (kind)
        CLIP_LOW: hit = sum < 0;
        CLIP_HIGH: hit = sum >= FIELD_END;
        default: hit = sum >= 0 && sum < FIELD_END && (mean % 8) + (delta & 7) >= 8;
      endcase
      if (valid[slot] && hit) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Find an empty slot beside a valid cluster with the position flag
  function automatic bit empty_beside_pos(input logic [CLUS-1:0] valid,
                                          input logic [CLUS*`AA_FLAG_W-1:0] flags);
    for (int slot = 0; slot + 1 < CLUS; slot++) begin
      bit pos_low = valid[slot] && flags[`AA_FLAG_W*slot+`AA_FLAG_POS_SAT];
      bit pos_high = valid[slot+1] && flags[`AA_FLAG_W*(slot+1)+`AA_FLAG_POS_SAT];
      if ((pos_low && !valid[slot+1]) || (pos_high && !valid[slot])) return 1'b1;
    end
    return 1'b0;
  endfunction

  wire sampled = live && sideband_phase;

  cov_out_u_clip_low :
  cover property (@(posedge clk) sampled && any_case(CLIP_LOW, sb_u, du_reg, valid_reg));
  cov_out_u_clip_high :
  cover property (@(posedge clk) sampled && any_case(CLIP_HIGH, sb_u, du_reg, valid_reg));
  cov_out_v_clip_low :
  cover property (@(posedge clk) sampled && any_case(CLIP_LOW, sb_v, dv_reg, valid_reg));
  cov_out_v_clip_high :
  cover property (@(posedge clk) sampled && any_case(CLIP_HIGH, sb_v, dv_reg, valid_reg));
  cov_out_u_carry : cover property (@(posedge clk) sampled && any_case(CARRY, sb_u, du_reg, valid_reg));
  cov_out_v_carry : cover property (@(posedge clk) sampled && any_case(CARRY, sb_v, dv_reg, valid_reg));
  cov_out_empty_beside_pos_sat :
  cover property (@(posedge clk) sampled && empty_beside_pos(valid_reg, flags_reg));
endmodule

// Bank CRC walker, its spoiled passes and its publications
module aa_cover_wts_crc (
    input logic       clk,
    input logic [2:0] rst_tree,
    input logic       wts_req,
    input logic       write_a,
    input logic       write_b,
    input logic       walk_issue,
    input logic       walk_bank,
    input logic       walk_first,
    input logic [5:0] flag_reg,
    input logic       publish_a,
    input logic       publish_b
);
  localparam int FLAG_SPOILED_A = 0;
  localparam int FLAG_SPOILED_B = 1;
  localparam int FLAG_PENDING_A = 2;
  localparam int FLAG_PENDING_B = 3;

  // Count nothing before the trees have been in reset for two edges, because the walker
  // flops power up random in every bench
  wire live;

  aa_cover_live u_live (
      .clk     (clk),
      .rst_tree(rst_tree),
      .live    (live)
  );

  // A commit at edge F - 1 ends the cycle that issues offset 0 of the bank
  wire first_a = walk_issue && walk_first && !walk_bank;
  wire first_b = walk_issue && walk_first && walk_bank;
  wire clean_a = flag_reg[FLAG_PENDING_A] && !flag_reg[FLAG_SPOILED_A];
  wire clean_b = flag_reg[FLAG_PENDING_B] && !flag_reg[FLAG_SPOILED_B];

  cov_crc_publish_a : cover property (@(posedge clk) live && publish_a);
  cov_crc_publish_b : cover property (@(posedge clk) live && publish_b);
  cov_crc_spoiled_first_a : cover property (@(posedge clk) live && write_a && first_a);
  cov_crc_spoiled_first_b : cover property (@(posedge clk) live && write_b && first_b);
  cov_crc_spoiled_publish_a : cover property (@(posedge clk) live && write_a && clean_a);
  cov_crc_spoiled_publish_b : cover property (@(posedge clk) live && write_b && clean_b);
  cov_crc_walker_slip : cover property (@(posedge clk) live && wts_req);
endmodule

// Write order of multi-byte bank constants
module aa_cover_wts (
    input logic                         clk,
    input logic [                  2:0] rst_tree,
    input logic                         bank_write,
    input logic                         bank_refused,
    input logic                         follow_hit,
    input logic                         request_chain,
    input logic                         request_bank,
    input logic [`AA_BANK_OFFSET_W-1:0] write_offset,
    input logic                         lane_hit
);
  // Count nothing before the trees have been in reset for two edges
  wire live;

  aa_cover_live u_live (
      .clk     (clk),
      .rst_tree(rst_tree),
      .live    (live)
  );

  // Remember the last bank write and whether a bank rule refused it
  logic last_refused;
  logic last_bank;
  logic [`AA_BANK_OFFSET_W-1:0] last_offset;
  initial last_refused = 1'b0;
  always @(posedge clk) begin
    if (!live) begin
      last_refused <= 1'b0;
    end else if (bank_write) begin
      last_refused <= bank_refused;
      last_bank <= request_bank;
      last_offset <= write_offset;
    end
  end

  // Judge a byte above the first of a constant that the bank rules would take
  wire later_byte = live && bank_write && follow_hit && !bank_refused;
  wire below_refused = last_refused && last_bank == request_bank &&
      last_offset + 1'b1 == write_offset;

  cov_wts_order_refused : cover property (@(posedge clk) later_byte && !request_chain);
  cov_wts_torn_refused :
  cover property (@(posedge clk) later_byte && !request_chain && below_refused);
  cov_wts_multi_byte_commit :
  cover property (@(posedge clk) later_byte && request_chain && !lane_hit);
endmodule

// CRC register reads at the register file
module aa_cover_ctl_regs (
    input logic                      clk,
    input logic [               2:0] rst_tree,
    input logic                      reg_rd,
    input logic [`AA_REG_ADDR_W-1:0] reg_addr,
    input logic                      in_crc_a,
    input logic                      in_crc_b
);
  // Count nothing before the first full reset, as at the walker
  wire live;

  aa_cover_live u_live (
      .clk     (clk),
      .rst_tree(rst_tree),
      .live    (live)
  );

  cov_ctl_crc_snapshot_read_a :
  cover property (@(posedge clk) live && reg_rd && in_crc_a && reg_addr != `AA_ADDR_CRC_A);
  cov_ctl_crc_snapshot_read_b :
  cover property (@(posedge clk) live && reg_rd && in_crc_b && reg_addr != `AA_ADDR_CRC_B);
endmodule

bind aa_cal aa_cover_cal u_cover_cal (.*);
bind aa_seed aa_cover_seed u_cover_seed (.*);
bind aa_clus aa_cover_clus u_cover_clus (.*);
bind aa_feat aa_cover_feat u_cover_feat (.*);
bind aa_l23 aa_cover_l23 u_cover_l23 (.*);
bind aa_exp aa_cover_exp u_cover_exp (.*);
bind aa_ctl aa_cover_ctl u_cover_ctl (.*);
bind aa_out aa_cover_out u_cover_out (.*);
bind aa_out aa_cover_out_pos u_cover_out_pos (.*);
bind aa_wts_crc aa_cover_wts_crc u_cover_wts_crc (.*);
bind aa_ctl_regs aa_cover_ctl_regs u_cover_ctl_regs (.*);

// Connect the OR of the holding lanes, because the lane count is defined only in builds
// that include the store's own defines
bind aa_wts aa_cover_wts u_cover_wts (
    .clk          (clk),
    .rst_tree     (rst_tree),
    .bank_write   (bank_write),
    .bank_refused (bank_refused),
    .follow_hit   (follow_hit),
    .request_chain(request_chain),
    .request_bank (request_bank),
    .write_offset (write_offset),
    .lane_hit     (|hold_hit)
);
