// Banked constant store
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts #(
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
    input wire clk,
    input wire [2:0] rst_tree,
    input wire [`AA_PHASE_W-1:0] phase,
    input wire xs_cmd_swap,
    input wire wts_req,
    input wire wts_we,
    input wire [`AA_REG_ADDR_W-1:0] wts_addr,
    input wire [7:0] wts_wdata,
    output wire wts_done,
    output wire wts_ack,
    output wire [7:0] wts_rdata,
    input wire ctl_arm_set,
    input wire ctl_arm_clr,
    output wire wts_armed,
    output wire wts_active_bank,
    output wire wts_blocked,
    output wire wts_unarmed_swap,
    output wire wts_refused,
    output wire wts_swapped,
    output wire wts_upset,
    output wire [`AA_CRC_W-1:0] wts_crc_a,
    output wire [`AA_CRC_W-1:0] wts_crc_b,
    output wire wts_fresh_a,
    output wire wts_fresh_b,
    output wire [CAL_CELLS*`AA_GAIN_W-1:0] cal_gain,
    output wire [CAL_CELLS*`AA_THR_W-1:0] cal_thr,
    output wire [`AA_THR_W-1:0] seed_thr,
    output wire [NBR_ROWS*`AA_NUM_CELLS-1:0] seed_nbr,
    output wire [NBR_ROWS*`AA_NUM_CELLS-1:0] clus_nbr,
    output wire [FEAT_N*`AA_FEAT_OFFSET_W-1:0] feat_offset,
    output wire [FEAT_N*`AA_FEAT_SCALE_W-1:0] feat_scale,
    output wire [FEAT_N*`AA_SHIFT_W-1:0] feat_shift,
    output wire [L1_N*L1_IN*`AA_WGT_W-1:0] l1_weight,
    output wire [L1_N*`AA_BIAS_W-1:0] l1_bias,
    output wire [L1_N*`AA_MULT_W-1:0] l1_mult,
    output wire [L1_N*`AA_SHIFT_W-1:0] l1_shift,
    output wire [L2_N*L2_IN*`AA_WGT_W-1:0] l2_weight,
    output wire [L2_N*`AA_BIAS_W-1:0] l2_bias,
    output wire [L2_N*`AA_MULT_W-1:0] l2_mult,
    output wire [L2_N*`AA_SHIFT_W-1:0] l2_shift,
    output wire [HEAD_N*HEAD_IN*`AA_WGT_W-1:0] head_weight,
    output wire [HEAD_N*`AA_BIAS_W-1:0] head_bias,
    output wire [HEAD_N*`AA_MULT_W-1:0] head_mult,
    output wire [HEAD_N*`AA_SHIFT_W-1:0] head_shift,
    output wire [`AA_ESHIFT_W-1:0] out_eshift,
    output wire [`AA_QUAL_W-1:0] out_qthr,
    output wire out_bank
);

  localparam integer OFFSET_W = `AA_BANK_OFFSET_W;
  localparam integer SPACE_W = `AA_REG_ADDR_W - OFFSET_W - 1;
  localparam [`AA_REG_ADDR_W-1:0] BANK_BASE = `AA_BANK_A_BASE;
  localparam integer REQUEST_W = 8 + OFFSET_W + 8;
  localparam integer CHAIN_W = 2 + OFFSET_W;
  localparam integer READ_W = 8 * `AA_WTS_ARRAYS;
  localparam integer STORE_MM_W = 2 * `AA_WTS_ARRAYS;
  localparam integer UPSET_W = STORE_MM_W + 6 + 1 + `AA_WTS_HOLD_BYTES + 1 + 3 + 1;
  localparam integer DECIDE_W = 8;
  localparam integer RESPONSE_W = 15;

  // Request fields
  localparam integer REQ_DATA = 0;
  localparam integer REQ_OFFSET = 8;
  localparam integer REQ_BANK = REQ_OFFSET + OFFSET_W;
  localparam integer REQ_SPACE = REQ_BANK + 1;
  localparam integer REQ_WRITE = REQ_SPACE + 1;
  localparam integer REQ_VALID = REQ_WRITE + 1;
  localparam integer REQ_WALK = REQ_VALID + 1;
  localparam integer REQ_FIRST = REQ_WALK + 1;
  localparam integer REQ_LAST = REQ_FIRST + 1;
  localparam integer REQ_CHAIN = REQ_LAST + 1;

  // Next byte of a constant, one past the last lower byte taken
  localparam integer CHAIN_OFFSET = 0;
  localparam integer CHAIN_BANK = OFFSET_W;
  localparam integer CHAIN_VALID = OFFSET_W + 1;

  // Decision and response fields
  localparam integer DEC_READ = 0;
  localparam integer DEC_REFUSED = 1;
  localparam integer DEC_ACK = 2;
  localparam integer DEC_VALID = 3;
  localparam integer DEC_WALK = 4;
  localparam integer DEC_BANK = 5;
  localparam integer DEC_FIRST = 6;
  localparam integer DEC_LAST = 7;
  localparam integer RSP_DATA = 0;
  localparam integer RSP_REFUSED = 8;
  localparam integer RSP_ACK = 9;
  localparam integer RSP_DONE = 10;
  localparam integer RSP_WALK = 11;
  localparam integer RSP_BANK = 12;
  localparam integer RSP_FIRST = 13;
  localparam integer RSP_LAST = 14;

  wire [REQUEST_W-1:0] request_next;
  wire [REQUEST_W-1:0] request_reg;
  wire request_valid;
  wire request_write;
  wire request_space;
  wire request_bank;
  wire request_walk;
  wire request_chain;
  wire bank_write;
  wire bank_refused;
  wire order_refused;
  wire request_refused;
  wire write_accept;
  wire store_a;
  wire store_b;
  wire follow_hit;
  wire [CHAIN_W-1:0] chain_next;
  wire [CHAIN_W-1:0] chain_reg;
  wire chain_match;

  wire walk_issue;
  wire walk_bank;
  wire [OFFSET_W-1:0] walk_offset;
  wire walk_first;
  wire walk_last;

  wire [OFFSET_W-1:0] write_offset;
  wire [7:0] write_data;
  wire write_a;
  wire write_b;
  wire [`AA_WTS_HOLD_BYTES-1:0] hold_hit;
  wire [`AA_WTS_HOLD_BYTES-1:0] hold_we;
  wire [`AA_WTS_HOLD_W-1:0] hold_value;

  wire [DECIDE_W-1:0] decide_next;
  wire [DECIDE_W-1:0] decide_reg;
  wire [READ_W-1:0] read_bytes;
  wire [READ_W-1:0] read_reg;
  wire [7:0] read_merged;
  wire [RESPONSE_W-1:0] response_next;
  wire [RESPONSE_W-1:0] response_reg;

  wire [`AA_WTS_READERS-1:0] reader_bank;
  wire [STORE_MM_W-1:0] store_mismatch;
  wire [5:0] swap_mismatch;
  wire [`AA_WTS_HOLD_BYTES-1:0] hold_mismatch;
  wire chain_mismatch;
  wire request_mismatch;
  wire decide_mismatch;
  wire read_mismatch;
  wire response_mismatch;
  wire crc_mismatch;

  // Compare a request with the next byte of the constant in progress
  assign chain_match = chain_reg[CHAIN_VALID] &&
      (chain_reg[CHAIN_BANK] == wts_addr[OFFSET_W]) &&
      (chain_reg[CHAIN_OFFSET+:OFFSET_W] == wts_addr[OFFSET_W-1:0]);

  // Capture the I2C request, or the walker read in a free cycle
  assign request_next = wts_req ? {
    chain_match,
    3'b000,
    1'b1,
    wts_we,
    wts_addr[`AA_REG_ADDR_W-1-:SPACE_W] == BANK_BASE[`AA_REG_ADDR_W-1-:SPACE_W],
    wts_addr[OFFSET_W],
    wts_addr[OFFSET_W-1:0],
    wts_wdata
  } : {
    1'b0,
    walk_last,
    walk_first,
    walk_issue,
    3'b000,
    walk_bank,
    walk_offset,
    8'h00
  };

  aa_tmr_reg #(
      .WIDTH(REQUEST_W)
  ) u_request_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (request_next),
      .q       (request_reg),
      .mismatch(request_mismatch)
  );

  assign request_valid = request_reg[REQ_VALID];
  assign request_write = request_reg[REQ_WRITE];
  assign request_space = request_reg[REQ_SPACE];
  assign request_bank = request_reg[REQ_BANK];
  assign request_walk = request_reg[REQ_WALK];
  assign request_chain = request_reg[REQ_CHAIN];
  assign write_offset = request_reg[REQ_OFFSET+:OFFSET_W];
  assign write_data = request_reg[REQ_DATA+:8];

  // Judge a write against the bank state of the commit cycle
  assign bank_write = request_valid && request_write && request_space;
  assign bank_refused = bank_write &&
      ((request_bank == wts_active_bank) || wts_armed || wts_blocked);

  // Refuse a later byte of a constant unless the bank write before it was the byte below, taken
  // The arrays gate their commits with the registered match alone, which keeps the offset
  // decode out of the write enables of the banks.
  assign order_refused = bank_write && follow_hit && !request_chain;
  assign request_refused = bank_refused || order_refused;
  assign write_accept = bank_write && !request_refused;
  assign write_a = write_accept && !request_bank;
  assign write_b = write_accept && request_bank;
  assign store_a = bank_write && !bank_refused && !request_bank;
  assign store_b = bank_write && !bank_refused && request_bank;

  // Collect the leading bytes of multi-byte constants
  assign hold_we = {`AA_WTS_HOLD_BYTES{write_accept}} & hold_hit;

  // Follow the constant in progress, ended by every other bank write
  // The I2C target leaves at least two cycles between requests, so the match of the next
  // write is always taken against the updated register.
  assign chain_next = {
    write_accept && (|hold_hit),
    request_bank,
    write_offset + {{(OFFSET_W - 1) {1'b0}}, 1'b1}
  };

  aa_tmr_reg #(
      .WIDTH(CHAIN_W)
  ) u_chain_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (bank_write),
      .d       (chain_next),
      .q       (chain_reg),
      .mismatch(chain_mismatch)
  );

  genvar h;
  generate
    for (h = 0; h < `AA_WTS_HOLD_BYTES; h = h + 1) begin : g_hold
      aa_tmr_reg #(
          .WIDTH(8)
      ) u_hold_reg (
          .clk     (clk),
          .rst_tree(rst_tree),
          .we      (hold_we[h]),
          .d       (write_data),
          .q       (hold_value[8*h+:8]),
          .mismatch(hold_mismatch[h])
      );
    end
  endgenerate

  // Stop on a section that is empty or would run into the next one in the bank map
  // The head outputs from HEAD_N - HEAD_POS on are the position rows and entries above OUT.
  generate
    if ((CAL_CELLS < 1) || (CAL_CELLS > `AA_NUM_CELLS) ||
        (NBR_ROWS < 1) || (NBR_ROWS > `AA_NUM_CELLS) ||
        (FEAT_N < 1) || (FEAT_N > `AA_NUM_FEAT) ||
        (L1_N < 1) || (L1_N > `AA_L1_N) || (L1_IN < 1) || (L1_IN > `AA_L1_IN) ||
        (L2_N < 1) || (L2_N > `AA_L2_N) || (L2_IN < 1) || (L2_IN > `AA_L2_IN) ||
        (HEAD_N < 1) || (HEAD_N > `AA_HEAD_N) || (HEAD_POS < 1) || (HEAD_POS > HEAD_N) ||
        (HEAD_POS > `AA_HEAD_N - `AA_HEAD_PAIR) || (HEAD_N - HEAD_POS > `AA_HEAD_PAIR) ||
        (HEAD_IN < 1) || (HEAD_IN > `AA_HEAD_IN)) begin : g_check_counts
      aa_error_AA_WTS_counts_outside_1_to_the_shared_sizes u_error ();
    end
  endgenerate

  // Both banks
  aa_wts_store #(
      .CAL_CELLS(CAL_CELLS),
      .NBR_ROWS (NBR_ROWS),
      .FEAT_N   (FEAT_N),
      .L1_N     (L1_N),
      .L1_IN    (L1_IN),
      .L2_N     (L2_N),
      .L2_IN    (L2_IN),
      .HEAD_N   (HEAD_N),
      .HEAD_POS (HEAD_POS),
      .HEAD_IN  (HEAD_IN)
  ) u_store (
      .clk        (clk),
      .rst_tree   (rst_tree),
      .offset     (write_offset),
      .write_data (write_data),
      .hold_value (hold_value),
      .write_a    (store_a),
      .write_b    (store_b),
      .chain_ok   (request_chain),
      .read_bank  (request_bank),
      .reader_bank(reader_bank),
      .mismatch   (store_mismatch),
      .hold_hit   (hold_hit),
      .follow_hit (follow_hit),
      .read_bytes (read_bytes),
      .cal_gain   (cal_gain),
      .cal_thr    (cal_thr),
      .seed_thr   (seed_thr),
      .seed_nbr   (seed_nbr),
      .clus_nbr   (clus_nbr),
      .feat_offset(feat_offset),
      .feat_scale (feat_scale),
      .feat_shift (feat_shift),
      .l1_weight  (l1_weight),
      .l1_bias    (l1_bias),
      .l1_mult    (l1_mult),
      .l1_shift   (l1_shift),
      .l2_weight  (l2_weight),
      .l2_bias    (l2_bias),
      .l2_mult    (l2_mult),
      .l2_shift   (l2_shift),
      .head_weight(head_weight),
      .head_bias  (head_bias),
      .head_mult  (head_mult),
      .head_shift (head_shift),
      .out_eshift (out_eshift),
      .out_qthr   (out_qthr)
  );

  // Swap, arm and bank history
  aa_wts_swap u_swap (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .phase       (phase),
      .xs_cmd_swap (xs_cmd_swap),
      .arm_set     (ctl_arm_set),
      .arm_clr     (ctl_arm_clr),
      .armed       (wts_armed),
      .active_bank (wts_active_bank),
      .blocked     (wts_blocked),
      .swapped     (wts_swapped),
      .unarmed_swap(wts_unarmed_swap),
      .reader_bank (reader_bank),
      .mismatch    (swap_mismatch)
  );

  assign out_bank = reader_bank[`AA_RD_OUT_Q];

  // Register the decision and the array read bytes
  assign decide_next = {
    request_reg[REQ_LAST],
    request_reg[REQ_FIRST],
    request_bank,
    request_walk,
    request_valid,
    request_valid && !request_refused,
    request_refused,
    request_valid && !request_write && request_space
  };

  aa_tmr_reg #(
      .WIDTH(DECIDE_W)
  ) u_decide_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (decide_next),
      .q       (decide_reg),
      .mismatch(decide_mismatch)
  );

  aa_tmr_reg #(
      .WIDTH(READ_W)
  ) u_read_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (read_bytes),
      .q       (read_reg),
      .mismatch(read_mismatch)
  );

  // Merge the read and answer
  aa_wts_fold #(
      .COUNT(`AA_WTS_ARRAYS),
      .WIDTH(8)
  ) u_read_fold (
      .fields(read_reg),
      .q     (read_merged)
  );

  assign response_next = {
    decide_reg[DEC_LAST],
    decide_reg[DEC_FIRST],
    decide_reg[DEC_BANK],
    decide_reg[DEC_WALK],
    decide_reg[DEC_VALID],
    decide_reg[DEC_ACK],
    decide_reg[DEC_REFUSED],
    read_merged & {8{decide_reg[DEC_READ] || decide_reg[DEC_WALK]}}
  };

  aa_tmr_reg #(
      .WIDTH(RESPONSE_W)
  ) u_response_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (response_next),
      .q       (response_reg),
      .mismatch(response_mismatch)
  );

  assign wts_done = response_reg[RSP_DONE];
  assign wts_ack = response_reg[RSP_ACK];
  assign wts_refused = response_reg[RSP_REFUSED];
  // Hide the walker bytes from the I2C read data
  assign wts_rdata = response_reg[RSP_DATA+:8] & {8{response_reg[RSP_DONE]}};

  // Bank CRC walker
  aa_wts_crc u_crc (
      .clk        (clk),
      .rst_tree   (rst_tree),
      .wts_req    (wts_req),
      .write_a    (write_a),
      .write_b    (write_b),
      .fold_valid (response_reg[RSP_WALK]),
      .fold_bank  (response_reg[RSP_BANK]),
      .fold_first (response_reg[RSP_FIRST]),
      .fold_last  (response_reg[RSP_LAST]),
      .fold_byte  (response_reg[RSP_DATA+:8]),
      .walk_issue (walk_issue),
      .walk_bank  (walk_bank),
      .walk_offset(walk_offset),
      .walk_first (walk_first),
      .walk_last  (walk_last),
      .crc_a      (wts_crc_a),
      .crc_b      (wts_crc_b),
      .fresh_a    (wts_fresh_a),
      .fresh_b    (wts_fresh_b),
      .mismatch   (crc_mismatch)
  );

  // Merge the copy comparisons of the WTS group
  // Use a fan-in of four, which gives three register levels after the two of every register, so
  // each event leaves exactly five cycles after its cycle of disagreement. Keep the inputs at 64
  // or fewer, or a fourth level appears.
  aa_or_tree #(
      .WIDTH(UPSET_W),
      .FANIN(4)
  ) u_upset_tree (
      .clk(clk),
      .rst(rst_tree[0]),
      .d({
        store_mismatch,
        swap_mismatch,
        request_mismatch,
        hold_mismatch,
        chain_mismatch,
        decide_mismatch,
        read_mismatch,
        response_mismatch,
        crc_mismatch
      }),
      .q(wts_upset)
  );

endmodule
