// Bank CRC walker
`include "aa_defines.vh"

module aa_wts_crc (
    input  wire                         clk,
    input  wire [                  2:0] rst_tree,
    input  wire                         wts_req,
    input  wire                         write_a,
    input  wire                         write_b,
    input  wire                         fold_valid,
    input  wire                         fold_bank,
    input  wire                         fold_first,
    input  wire                         fold_last,
    input  wire [                  7:0] fold_byte,
    output wire                         walk_issue,
    output wire                         walk_bank,
    output wire [`AA_BANK_OFFSET_W-1:0] walk_offset,
    output wire                         walk_first,
    output wire                         walk_last,
    output wire [        `AA_CRC_W-1:0] crc_a,
    output wire [        `AA_CRC_W-1:0] crc_b,
    output wire                         fresh_a,
    output wire                         fresh_b,
    output wire                         mismatch
);

  localparam integer CRC_W = `AA_CRC_W;
  localparam integer COUNT_W = 12;
  localparam integer WALK_W = COUNT_W + 1;
  localparam [`AA_BANK_OFFSET_W-1:0] OFFSET_LAST = `AA_OFS_LAST;
  localparam [COUNT_W-1:0] COUNT_LAST = OFFSET_LAST[COUNT_W-1:0];
  localparam [CRC_W-1:0] CRC_INIT = `AA_CRC_INIT;
  localparam [CRC_W-1:0] CRC_POLY = `AA_CRC_POLY;
  localparam integer FOLD_IN_W = CRC_W + 8;

  // Flag fields
  localparam integer FLAG_SPOILED_A = 0;
  localparam integer FLAG_SPOILED_B = 1;
  localparam integer FLAG_PENDING_A = 2;
  localparam integer FLAG_PENDING_B = 3;
  localparam integer FLAG_FRESH_A = 4;
  localparam integer FLAG_FRESH_B = 5;
  localparam integer FLAG_W = 6;

  wire [WALK_W-1:0] walk_next;
  wire [WALK_W-1:0] walk_reg;
  wire [COUNT_W-1:0] count;
  wire [CRC_W-1:0] fold_state;
  wire [CRC_W-1:0] accumulator_next;
  wire [CRC_W-1:0] accumulator_reg;
  wire [FLAG_W-1:0] flag_next;
  wire [FLAG_W-1:0] flag_reg;
  wire publish_a;
  wire publish_b;
  wire walk_mismatch;
  wire accumulator_mismatch;
  wire flag_mismatch;
  wire crc_a_mismatch;
  wire crc_b_mismatch;

  // Reflected CRC of one byte, evaluated only at elaboration to build the masks below
  function [CRC_W-1:0] crc_byte;
    input [CRC_W-1:0] state;
    input [7:0] data;
    integer step;
    reg [CRC_W-1:0] value;
    begin
      value = state ^ {{(CRC_W - 8) {1'b0}}, data};
      for (step = 0; step < 8; step = step + 1) begin
        value = (value >> 1) ^ (CRC_POLY & {CRC_W{value[0]}});
      end
      crc_byte = value;
    end
  endfunction

  // Inputs of the state and data that feed one result bit, state in the low bits
  function [FOLD_IN_W-1:0] fold_mask;
    input integer bit_index;
    integer source;
    reg [FOLD_IN_W-1:0] unit;
    reg [CRC_W-1:0] response;
    begin
      fold_mask = {FOLD_IN_W{1'b0}};
      for (source = 0; source < FOLD_IN_W; source = source + 1) begin
        unit = {{(FOLD_IN_W - 1) {1'b0}}, 1'b1} << source;
        response = crc_byte(unit[CRC_W-1:0], unit[FOLD_IN_W-1:CRC_W]);
        fold_mask[source] = |(response & ({{(CRC_W - 1) {1'b0}}, 1'b1} << bit_index));
      end
    end
  endfunction

  // Step the walker in every cycle that the I2C target leaves free
  assign count = walk_reg[COUNT_W-1:0];
  assign walk_bank = walk_reg[COUNT_W];
  assign walk_first = (count == {COUNT_W{1'b0}});
  assign walk_last = (count == COUNT_LAST);
  assign walk_issue = !wts_req;
  assign walk_offset = {{(`AA_BANK_OFFSET_W - COUNT_W) {1'b0}}, count};
  assign walk_next = walk_last ? {!walk_bank, {COUNT_W{1'b0}}} : {walk_bank, count + 1'b1};

  aa_tmr_reg #(
      .WIDTH(WALK_W)
  ) u_walk_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (walk_issue),
      .d       (walk_next),
      .q       (walk_reg),
      .mismatch(walk_mismatch)
  );

  // Fold the response byte, restarting from all ones on offset 0
  assign fold_state = fold_first ? CRC_INIT : accumulator_reg;

  genvar i;
  generate
    for (i = 0; i < CRC_W; i = i + 1) begin : g_fold
      localparam [FOLD_IN_W-1:0] MASK = fold_mask(i);
      assign accumulator_next[i] = ^(MASK &{fold_byte, fold_state});
    end
  endgenerate

  aa_tmr_reg #(
      .WIDTH(CRC_W)
  ) u_accumulator_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (fold_valid),
      .d       (accumulator_next),
      .q       (accumulator_reg),
      .mismatch(accumulator_mismatch)
  );

  // Publish three edges after the last read unless a taken byte spoiled the pass
  assign publish_a = flag_reg[FLAG_PENDING_A] && !flag_reg[FLAG_SPOILED_A] && !write_a;
  assign publish_b = flag_reg[FLAG_PENDING_B] && !flag_reg[FLAG_SPOILED_B] && !write_b;

  // A commit in the cycle that issues offset 0 still spoils, so the set wins over the clear
  assign flag_next[FLAG_SPOILED_A] = write_a ||
      (flag_reg[FLAG_SPOILED_A] && !(walk_issue && walk_first && !walk_bank));
  assign flag_next[FLAG_SPOILED_B] = write_b ||
      (flag_reg[FLAG_SPOILED_B] && !(walk_issue && walk_first && walk_bank));
  assign flag_next[FLAG_PENDING_A] = fold_valid && fold_last && !fold_bank;
  assign flag_next[FLAG_PENDING_B] = fold_valid && fold_last && fold_bank;
  assign flag_next[FLAG_FRESH_A] = !write_a && (flag_reg[FLAG_FRESH_A] || publish_a);
  assign flag_next[FLAG_FRESH_B] = !write_b && (flag_reg[FLAG_FRESH_B] || publish_b);

  aa_tmr_reg #(
      .WIDTH(FLAG_W)
  ) u_flag_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (flag_next),
      .q       (flag_reg),
      .mismatch(flag_mismatch)
  );

  // Results
  aa_tmr_reg #(
      .WIDTH(CRC_W)
  ) u_crc_a_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (publish_a),
      .d       (~accumulator_reg),
      .q       (crc_a),
      .mismatch(crc_a_mismatch)
  );

  aa_tmr_reg #(
      .WIDTH(CRC_W)
  ) u_crc_b_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (publish_b),
      .d       (~accumulator_reg),
      .q       (crc_b),
      .mismatch(crc_b_mismatch)
  );

  assign fresh_a = flag_reg[FLAG_FRESH_A];
  assign fresh_b = flag_reg[FLAG_FRESH_B];

  // Merge the copy comparisons before the group tree, which keeps its three levels
  assign mismatch = walk_mismatch || accumulator_mismatch || flag_mismatch ||
      crc_a_mismatch || crc_b_mismatch;

endmodule
