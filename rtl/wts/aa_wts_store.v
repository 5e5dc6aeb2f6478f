// Constant arrays of both banks
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts_store #(
    parameter integer CAL_CELLS = `AA_WTS_CAL_CELLS,
    parameter integer NBR_ROWS = `AA_WTS_NBR_ROWS,
    parameter integer FEAT_N = `AA_WTS_FEAT_N,
    parameter integer L1_N = `AA_WTS_L1_N,
    parameter integer L1_IN = `AA_WTS_L1_IN,
    parameter integer L2_N = `AA_WTS_L2_N,
    parameter integer L2_IN = `AA_WTS_L2_IN,
    parameter integer HEAD_N = `AA_WTS_HEAD_N,
    parameter integer HEAD_POS = `AA_WTS_HEAD_POS,
    parameter integer HEAD_IN = `AA_WTS_HEAD_IN
) (
    input  wire                                clk,
    input  wire [                         2:0] rst_tree,
    input  wire [       `AA_BANK_OFFSET_W-1:0] offset,
    input  wire [                         7:0] write_data,
    input  wire [          `AA_WTS_HOLD_W-1:0] hold_value,
    input  wire                                write_a,
    input  wire                                write_b,
    input  wire                                chain_ok,
    input  wire                                read_bank,
    input  wire [         `AA_WTS_READERS-1:0] reader_bank,
    output wire [        2*`AA_WTS_ARRAYS-1:0] mismatch,
    output wire [      `AA_WTS_HOLD_BYTES-1:0] hold_hit,
    output wire                                follow_hit,
    output wire [        8*`AA_WTS_ARRAYS-1:0] read_bytes,
    output wire [    CAL_CELLS*`AA_GAIN_W-1:0] cal_gain,
    output wire [     CAL_CELLS*`AA_THR_W-1:0] cal_thr,
    output wire [               `AA_THR_W-1:0] seed_thr,
    output wire [  NBR_ROWS*`AA_NUM_CELLS-1:0] seed_nbr,
    output wire [  NBR_ROWS*`AA_NUM_CELLS-1:0] clus_nbr,
    output wire [FEAT_N*`AA_FEAT_OFFSET_W-1:0] feat_offset,
    output wire [ FEAT_N*`AA_FEAT_SCALE_W-1:0] feat_scale,
    output wire [      FEAT_N*`AA_SHIFT_W-1:0] feat_shift,
    output wire [    L1_N*L1_IN*`AA_WGT_W-1:0] l1_weight,
    output wire [         L1_N*`AA_BIAS_W-1:0] l1_bias,
    output wire [         L1_N*`AA_MULT_W-1:0] l1_mult,
    output wire [        L1_N*`AA_SHIFT_W-1:0] l1_shift,
    output wire [    L2_N*L2_IN*`AA_WGT_W-1:0] l2_weight,
    output wire [         L2_N*`AA_BIAS_W-1:0] l2_bias,
    output wire [         L2_N*`AA_MULT_W-1:0] l2_mult,
    output wire [        L2_N*`AA_SHIFT_W-1:0] l2_shift,
    output wire [HEAD_N*HEAD_IN*`AA_WGT_W-1:0] head_weight,
    output wire [       HEAD_N*`AA_BIAS_W-1:0] head_bias,
    output wire [       HEAD_N*`AA_MULT_W-1:0] head_mult,
    output wire [      HEAD_N*`AA_SHIFT_W-1:0] head_shift,
    output wire [            `AA_ESHIFT_W-1:0] out_eshift,
    output wire [              `AA_QUAL_W-1:0] out_qthr
);

  localparam integer NUM_L1W = L1_N * L1_IN;
  localparam integer NUM_L2W = L2_N * L2_IN;
  localparam integer NUM_HW = HEAD_N * HEAD_IN;
  // Clamp a split outside the head, so that the count check of aa_wts is the error reported
  localparam integer HEAD_LOWER = (HEAD_POS < 0) ? HEAD_N :
      (HEAD_POS > HEAD_N) ? 0 : HEAD_N - HEAD_POS;

  `include "aa_grid.vh"

  // Default neighbor table, one row per cell
  // Look the coordinates up once per cell instead of calling aa_hex_row for every row, because the
  // whole table in one call exceeds the constant evaluation step limit of slang.
  function [NBR_ROWS*`AA_NUM_CELLS-1:0] hex_table;
    input integer rows;
    integer row;
    integer other;
    integer du;
    integer dv;
    integer cell_u[0:`AA_NUM_CELLS-1];
    integer cell_v[0:`AA_NUM_CELLS-1];
    begin
      for (row = 0; row < `AA_NUM_CELLS; row = row + 1) begin
        cell_u[row] = aa_cell_u(row);
        cell_v[row] = aa_cell_v(row);
      end
      hex_table = {(NBR_ROWS * `AA_NUM_CELLS) {1'b0}};
      for (row = 0; row < rows; row = row + 1) begin
        for (other = 0; other < `AA_NUM_CELLS; other = other + 1) begin
          du = cell_u[other] - cell_u[row];
          dv = cell_v[other] - cell_v[row];
          hex_table[`AA_NUM_CELLS*row+other] = ((du == 1 || du == -1) && dv == 0) ||
              (du == 0 && (dv == 1 || dv == -1)) || (du == dv && (du == 1 || du == -1));
        end
      end
    end
  endfunction

  localparam [NBR_ROWS*`AA_NUM_CELLS-1:0] HEX_TABLE = hex_table(NBR_ROWS);

  // Bank A and bank B images
  wire [CAL_CELLS*`AA_GAIN_W-1:0] gain_a;
  wire [CAL_CELLS*`AA_GAIN_W-1:0] gain_b;
  wire [CAL_CELLS*`AA_THR_W-1:0] thr_a;
  wire [CAL_CELLS*`AA_THR_W-1:0] thr_b;
  wire [`AA_THR_W-1:0] seed_thr_a;
  wire [`AA_THR_W-1:0] seed_thr_b;
  wire [NBR_ROWS*`AA_NUM_CELLS-1:0] nbr_a;
  wire [NBR_ROWS*`AA_NUM_CELLS-1:0] nbr_b;
  wire [FEAT_N*`AA_FEAT_OFFSET_W-1:0] feat_offset_a;
  wire [FEAT_N*`AA_FEAT_OFFSET_W-1:0] feat_offset_b;
  wire [FEAT_N*`AA_FEAT_SCALE_W-1:0] feat_scale_a;
  wire [FEAT_N*`AA_FEAT_SCALE_W-1:0] feat_scale_b;
  wire [FEAT_N*`AA_SHIFT_W-1:0] feat_shift_a;
  wire [FEAT_N*`AA_SHIFT_W-1:0] feat_shift_b;
  wire [L1_N*L1_IN*`AA_WGT_W-1:0] l1_weight_a;
  wire [L1_N*L1_IN*`AA_WGT_W-1:0] l1_weight_b;
  wire [L1_N*`AA_BIAS_W-1:0] l1_bias_a;
  wire [L1_N*`AA_BIAS_W-1:0] l1_bias_b;
  wire [L1_N*`AA_MULT_W-1:0] l1_mult_a;
  wire [L1_N*`AA_MULT_W-1:0] l1_mult_b;
  wire [L1_N*`AA_SHIFT_W-1:0] l1_shift_a;
  wire [L1_N*`AA_SHIFT_W-1:0] l1_shift_b;
  wire [L2_N*L2_IN*`AA_WGT_W-1:0] l2_weight_a;
  wire [L2_N*L2_IN*`AA_WGT_W-1:0] l2_weight_b;
  wire [L2_N*`AA_BIAS_W-1:0] l2_bias_a;
  wire [L2_N*`AA_BIAS_W-1:0] l2_bias_b;
  wire [L2_N*`AA_MULT_W-1:0] l2_mult_a;
  wire [L2_N*`AA_MULT_W-1:0] l2_mult_b;
  wire [L2_N*`AA_SHIFT_W-1:0] l2_shift_a;
  wire [L2_N*`AA_SHIFT_W-1:0] l2_shift_b;
  wire [HEAD_N*HEAD_IN*`AA_WGT_W-1:0] head_weight_a;
  wire [HEAD_N*HEAD_IN*`AA_WGT_W-1:0] head_weight_b;
  wire [HEAD_N*`AA_BIAS_W-1:0] head_bias_a;
  wire [HEAD_N*`AA_BIAS_W-1:0] head_bias_b;
  wire [HEAD_N*`AA_MULT_W-1:0] head_mult_a;
  wire [HEAD_N*`AA_MULT_W-1:0] head_mult_b;
  wire [HEAD_N*`AA_SHIFT_W-1:0] head_shift_a;
  wire [HEAD_N*`AA_SHIFT_W-1:0] head_shift_b;
  wire [`AA_QUAL_W-1:0] qthr_a;
  wire [`AA_QUAL_W-1:0] qthr_b;
  wire [`AA_ESHIFT_W-1:0] eshift_a;
  wire [`AA_ESHIFT_W-1:0] eshift_b;

  wire [`AA_WTS_HOLD_BYTES*`AA_WTS_ARRAYS-1:0] array_hold_hit;
  wire [`AA_WTS_ARRAYS-1:0] array_follow_hit;

  // Commit values, the last byte above the held ones
  wire [`AA_GAIN_W-1:0] commit_gain;
  wire [`AA_THR_W-1:0] commit_thr;
  wire [`AA_NUM_CELLS-1:0] commit_nbr;
  wire [`AA_BIAS_W-1:0] commit_wide;
  wire [`AA_SHIFT_W-1:0] commit_shift;
  wire [`AA_WGT_W-1:0] commit_weight;
  wire [`AA_QUAL_W-1:0] commit_qthr;
  wire [`AA_ESHIFT_W-1:0] commit_eshift;

  assign commit_gain = {write_data[`AA_GAIN_W-9:0], hold_value[7:0]};
  assign commit_thr = {write_data[`AA_THR_W-17:0], hold_value[15:0]};
  assign commit_nbr = {write_data, hold_value[39:0]};
  assign commit_wide = {write_data, hold_value[7:0]};
  assign commit_shift = write_data[`AA_SHIFT_W-1:0];
  assign commit_weight = write_data;
  assign commit_qthr = {write_data[`AA_QUAL_W-9:0], hold_value[7:0]};
  assign commit_eshift = write_data[`AA_ESHIFT_W-1:0];

  // CAL section
  aa_wts_array #(
      .COUNT      (CAL_CELLS),
      .WIDTH      (`AA_GAIN_W),
      .BASE       (`AA_OFS_GAIN),
      .STRIDE     (2),
      .RESET_VALUE({CAL_CELLS{`AA_GAIN_ONE}})
  ) u_gain (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_gain),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (gain_a),
      .value_b     (gain_b),
      .mismatch    (mismatch[0*2+:2]),
      .hold_hit    (array_hold_hit[0*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[0]),
      .read_byte   (read_bytes[0*8+:8])
  );

  aa_wts_array #(
      .COUNT (CAL_CELLS),
      .WIDTH (`AA_THR_W),
      .BASE  (`AA_OFS_THR),
      .STRIDE(3)
  ) u_thr (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_thr),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (thr_a),
      .value_b     (thr_b),
      .mismatch    (mismatch[1*2+:2]),
      .hold_hit    (array_hold_hit[1*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[1]),
      .read_byte   (read_bytes[1*8+:8])
  );

  // CLU section
  aa_wts_array #(
      .COUNT (1),
      .WIDTH (`AA_THR_W),
      .BASE  (`AA_OFS_SEED_THR),
      .STRIDE(3)
  ) u_seed_thr (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_thr),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (seed_thr_a),
      .value_b     (seed_thr_b),
      .mismatch    (mismatch[2*2+:2]),
      .hold_hit    (array_hold_hit[2*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[2]),
      .read_byte   (read_bytes[2*8+:8])
  );

  aa_wts_array #(
      .COUNT      (NBR_ROWS),
      .WIDTH      (`AA_NUM_CELLS),
      .BASE       (`AA_OFS_NBR),
      .STRIDE     (6),
      .RESET_VALUE(HEX_TABLE)
  ) u_nbr (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_nbr),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (nbr_a),
      .value_b     (nbr_b),
      .mismatch    (mismatch[3*2+:2]),
      .hold_hit    (array_hold_hit[3*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[3]),
      .read_byte   (read_bytes[3*8+:8])
  );

  // FEAT section
  aa_wts_array #(
      .COUNT (FEAT_N),
      .WIDTH (`AA_FEAT_OFFSET_W),
      .BASE  (`AA_OFS_FEAT),
      .STRIDE(`AA_REQ_STRIDE)
  ) u_feat_offset (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_wide),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (feat_offset_a),
      .value_b     (feat_offset_b),
      .mismatch    (mismatch[4*2+:2]),
      .hold_hit    (array_hold_hit[4*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[4]),
      .read_byte   (read_bytes[4*8+:8])
  );

  aa_wts_array #(
      .COUNT (FEAT_N),
      .WIDTH (`AA_FEAT_SCALE_W),
      .BASE  (`AA_OFS_FEAT + `AA_REC_SCALE),
      .STRIDE(`AA_REQ_STRIDE)
  ) u_feat_scale (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_gain),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (feat_scale_a),
      .value_b     (feat_scale_b),
      .mismatch    (mismatch[5*2+:2]),
      .hold_hit    (array_hold_hit[5*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[5]),
      .read_byte   (read_bytes[5*8+:8])
  );

  aa_wts_array #(
      .COUNT (FEAT_N),
      .WIDTH (`AA_SHIFT_W),
      .BASE  (`AA_OFS_FEAT + `AA_REC_SHIFT),
      .STRIDE(`AA_REQ_STRIDE)
  ) u_feat_shift (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_shift),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (feat_shift_a),
      .value_b     (feat_shift_b),
      .mismatch    (mismatch[6*2+:2]),
      .hold_hit    (array_hold_hit[6*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[6]),
      .read_byte   (read_bytes[6*8+:8])
  );

  // L1W and L1R sections
  aa_wts_array #(
      .COUNT (NUM_L1W),
      .WIDTH (`AA_WGT_W),
      .BASE  (`AA_OFS_L1W),
      .STRIDE(1)
  ) u_l1_weight (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_weight),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (l1_weight_a),
      .value_b     (l1_weight_b),
      .mismatch    (mismatch[7*2+:2]),
      .hold_hit    (array_hold_hit[7*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[7]),
      .read_byte   (read_bytes[7*8+:8])
  );

  aa_wts_array #(
      .COUNT (L1_N),
      .WIDTH (`AA_BIAS_W),
      .BASE  (`AA_OFS_L1R),
      .STRIDE(`AA_REQ_STRIDE)
  ) u_l1_bias (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_wide),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (l1_bias_a),
      .value_b     (l1_bias_b),
      .mismatch    (mismatch[8*2+:2]),
      .hold_hit    (array_hold_hit[8*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[8]),
      .read_byte   (read_bytes[8*8+:8])
  );

  aa_wts_array #(
      .COUNT (L1_N),
      .WIDTH (`AA_MULT_W),
      .BASE  (`AA_OFS_L1R + `AA_REC_MULT),
      .STRIDE(`AA_REQ_STRIDE)
  ) u_l1_mult (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_gain),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (l1_mult_a),
      .value_b     (l1_mult_b),
      .mismatch    (mismatch[9*2+:2]),
      .hold_hit    (array_hold_hit[9*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[9]),
      .read_byte   (read_bytes[9*8+:8])
  );

  aa_wts_array #(
      .COUNT (L1_N),
      .WIDTH (`AA_SHIFT_W),
      .BASE  (`AA_OFS_L1R + `AA_REC_SHIFT),
      .STRIDE(`AA_REQ_STRIDE)
  ) u_l1_shift (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_shift),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (l1_shift_a),
      .value_b     (l1_shift_b),
      .mismatch    (mismatch[10*2+:2]),
      .hold_hit    (array_hold_hit[10*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[10]),
      .read_byte   (read_bytes[10*8+:8])
  );

  // L2W and L2R sections
  aa_wts_array #(
      .COUNT (NUM_L2W),
      .WIDTH (`AA_WGT_W),
      .BASE  (`AA_OFS_L2W),
      .STRIDE(1)
  ) u_l2_weight (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_weight),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (l2_weight_a),
      .value_b     (l2_weight_b),
      .mismatch    (mismatch[11*2+:2]),
      .hold_hit    (array_hold_hit[11*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[11]),
      .read_byte   (read_bytes[11*8+:8])
  );

  aa_wts_array #(
      .COUNT (L2_N),
      .WIDTH (`AA_BIAS_W),
      .BASE  (`AA_OFS_L2R),
      .STRIDE(`AA_REQ_STRIDE)
  ) u_l2_bias (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_wide),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (l2_bias_a),
      .value_b     (l2_bias_b),
      .mismatch    (mismatch[12*2+:2]),
      .hold_hit    (array_hold_hit[12*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[12]),
      .read_byte   (read_bytes[12*8+:8])
  );

  aa_wts_array #(
      .COUNT (L2_N),
      .WIDTH (`AA_MULT_W),
      .BASE  (`AA_OFS_L2R + `AA_REC_MULT),
      .STRIDE(`AA_REQ_STRIDE)
  ) u_l2_mult (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_gain),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (l2_mult_a),
      .value_b     (l2_mult_b),
      .mismatch    (mismatch[13*2+:2]),
      .hold_hit    (array_hold_hit[13*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[13]),
      .read_byte   (read_bytes[13*8+:8])
  );

  aa_wts_array #(
      .COUNT (L2_N),
      .WIDTH (`AA_SHIFT_W),
      .BASE  (`AA_OFS_L2R + `AA_REC_SHIFT),
      .STRIDE(`AA_REQ_STRIDE)
  ) u_l2_shift (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_shift),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (l2_shift_a),
      .value_b     (l2_shift_b),
      .mismatch    (mismatch[14*2+:2]),
      .hold_hit    (array_hold_hit[14*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[14]),
      .read_byte   (read_bytes[14*8+:8])
  );

  // HW and HR sections, the position rows and entries above OUT
  aa_wts_array #(
      .COUNT     (NUM_HW),
      .WIDTH     (`AA_WGT_W),
      .BASE      (`AA_OFS_HW),
      .STRIDE    (1),
      .SPLIT     (HEAD_LOWER * HEAD_IN),
      .UPPER_BASE(`AA_OFS_HWP)
  ) u_head_weight (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_weight),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (head_weight_a),
      .value_b     (head_weight_b),
      .mismatch    (mismatch[15*2+:2]),
      .hold_hit    (array_hold_hit[15*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[15]),
      .read_byte   (read_bytes[15*8+:8])
  );

  aa_wts_array #(
      .COUNT     (HEAD_N),
      .WIDTH     (`AA_BIAS_W),
      .BASE      (`AA_OFS_HR),
      .STRIDE    (`AA_REQ_STRIDE),
      .SPLIT     (HEAD_LOWER),
      .UPPER_BASE(`AA_OFS_HRP)
  ) u_head_bias (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_wide),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (head_bias_a),
      .value_b     (head_bias_b),
      .mismatch    (mismatch[16*2+:2]),
      .hold_hit    (array_hold_hit[16*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[16]),
      .read_byte   (read_bytes[16*8+:8])
  );

  aa_wts_array #(
      .COUNT     (HEAD_N),
      .WIDTH     (`AA_MULT_W),
      .BASE      (`AA_OFS_HR + `AA_REC_MULT),
      .STRIDE    (`AA_REQ_STRIDE),
      .SPLIT     (HEAD_LOWER),
      .UPPER_BASE(`AA_OFS_HRP + `AA_REC_MULT)
  ) u_head_mult (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_gain),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (head_mult_a),
      .value_b     (head_mult_b),
      .mismatch    (mismatch[17*2+:2]),
      .hold_hit    (array_hold_hit[17*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[17]),
      .read_byte   (read_bytes[17*8+:8])
  );

  aa_wts_array #(
      .COUNT     (HEAD_N),
      .WIDTH     (`AA_SHIFT_W),
      .BASE      (`AA_OFS_HR + `AA_REC_SHIFT),
      .STRIDE    (`AA_REQ_STRIDE),
      .SPLIT     (HEAD_LOWER),
      .UPPER_BASE(`AA_OFS_HRP + `AA_REC_SHIFT)
  ) u_head_shift (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_shift),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (head_shift_a),
      .value_b     (head_shift_b),
      .mismatch    (mismatch[18*2+:2]),
      .hold_hit    (array_hold_hit[18*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[18]),
      .read_byte   (read_bytes[18*8+:8])
  );

  // OUT section
  aa_wts_array #(
      .COUNT (1),
      .WIDTH (`AA_QUAL_W),
      .BASE  (`AA_OFS_QTHR),
      .STRIDE(2)
  ) u_qthr (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_qthr),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (qthr_a),
      .value_b     (qthr_b),
      .mismatch    (mismatch[19*2+:2]),
      .hold_hit    (array_hold_hit[19*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[19]),
      .read_byte   (read_bytes[19*8+:8])
  );

  aa_wts_array #(
      .COUNT (1),
      .WIDTH (`AA_ESHIFT_W),
      .BASE  (`AA_OFS_ESHIFT),
      .STRIDE(1)
  ) u_eshift (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .offset      (offset),
      .commit_value(commit_eshift),
      .write_a     (write_a),
      .write_b     (write_b),
      .chain_ok    (chain_ok),
      .read_bank   (read_bank),
      .value_a     (eshift_a),
      .value_b     (eshift_b),
      .mismatch    (mismatch[20*2+:2]),
      .hold_hit    (array_hold_hit[20*`AA_WTS_HOLD_BYTES+:`AA_WTS_HOLD_BYTES]),
      .follow_hit  (array_follow_hit[20]),
      .read_byte   (read_bytes[20*8+:8])
  );

  // Merge the holding-register hits
  genvar p;
  genvar a;
  generate
    for (p = 0; p < `AA_WTS_HOLD_BYTES; p = p + 1) begin : g_hold
      wire [`AA_WTS_ARRAYS-1:0] column;
      for (a = 0; a < `AA_WTS_ARRAYS; a = a + 1) begin : g_array
        assign column[a] = array_hold_hit[`AA_WTS_HOLD_BYTES*a+p];
      end
      assign hold_hit[p] = |column;
    end
  endgenerate

  assign follow_hit = |array_follow_hit;

  // Serve each reader the bank of its crossing
  assign cal_gain = reader_bank[`AA_RD_CAL] ? gain_b : gain_a;
  assign cal_thr = reader_bank[`AA_RD_CAL] ? thr_b : thr_a;
  assign seed_thr = reader_bank[`AA_RD_CLU_SEED] ? seed_thr_b : seed_thr_a;
  assign seed_nbr = reader_bank[`AA_RD_CLU_SEED] ? nbr_b : nbr_a;
  assign clus_nbr = reader_bank[`AA_RD_CLU_CLUS] ? nbr_b : nbr_a;
  assign feat_offset = reader_bank[`AA_RD_FEAT] ? feat_offset_b : feat_offset_a;
  assign feat_scale = reader_bank[`AA_RD_FEAT] ? feat_scale_b : feat_scale_a;
  assign feat_shift = reader_bank[`AA_RD_FEAT] ? feat_shift_b : feat_shift_a;
  assign l1_weight = reader_bank[`AA_RD_L1] ? l1_weight_b : l1_weight_a;
  assign l1_bias = reader_bank[`AA_RD_L1] ? l1_bias_b : l1_bias_a;
  assign l1_mult = reader_bank[`AA_RD_L1_REQ] ? l1_mult_b : l1_mult_a;
  assign l1_shift = reader_bank[`AA_RD_L1_REQ] ? l1_shift_b : l1_shift_a;
  assign l2_weight = reader_bank[`AA_RD_L2] ? l2_weight_b : l2_weight_a;
  assign l2_bias = reader_bank[`AA_RD_L2] ? l2_bias_b : l2_bias_a;
  assign l2_mult = reader_bank[`AA_RD_L2_REQ] ? l2_mult_b : l2_mult_a;
  assign l2_shift = reader_bank[`AA_RD_L2_REQ] ? l2_shift_b : l2_shift_a;
  assign head_weight = reader_bank[`AA_RD_HEAD] ? head_weight_b : head_weight_a;
  assign head_bias = reader_bank[`AA_RD_HEAD] ? head_bias_b : head_bias_a;
  assign head_mult = reader_bank[`AA_RD_HEAD_REQ] ? head_mult_b : head_mult_a;
  assign head_shift = reader_bank[`AA_RD_HEAD_REQ] ? head_shift_b : head_shift_a;
  assign out_eshift = reader_bank[`AA_RD_OUT_K] ? eshift_b : eshift_a;
  assign out_qthr = reader_bank[`AA_RD_OUT_Q] ? qthr_b : qthr_a;

endmodule
