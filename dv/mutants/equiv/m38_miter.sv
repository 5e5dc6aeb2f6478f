// Bank CRC walker miter for m38
`include "aa_defines.vh"

module miter_m38 (
    input wire       clk,
    input wire       rst,
    input wire       wts_req,
    input wire       write_a,
    input wire       write_b,
    input wire       fold_valid,
    input wire       fold_bank,
    input wire       fold_first,
    input wire       fold_last,
    input wire [7:0] fold_byte
);

  wire                         gold_walk_issue;
  wire                         gold_walk_bank;
  wire [`AA_BANK_OFFSET_W-1:0] gold_walk_offset;
  wire                         gold_walk_first;
  wire                         gold_walk_last;
  wire [        `AA_CRC_W-1:0] gold_crc_a;
  wire [        `AA_CRC_W-1:0] gold_crc_b;
  wire                         gold_fresh_a;
  wire                         gold_fresh_b;
  wire                         gold_mismatch;
  wire                         gate_walk_issue;
  wire                         gate_walk_bank;
  wire [`AA_BANK_OFFSET_W-1:0] gate_walk_offset;
  wire                         gate_walk_first;
  wire                         gate_walk_last;
  wire [        `AA_CRC_W-1:0] gate_crc_a;
  wire [        `AA_CRC_W-1:0] gate_crc_b;
  wire                         gate_fresh_a;
  wire                         gate_fresh_b;
  wire                         gate_mismatch;

  aa_wts_crc u_gold (
      .clk        (clk),
      .rst_tree   ({3{rst}}),
      .wts_req    (wts_req),
      .write_a    (write_a),
      .write_b    (write_b),
      .fold_valid (fold_valid),
      .fold_bank  (fold_bank),
      .fold_first (fold_first),
      .fold_last  (fold_last),
      .fold_byte  (fold_byte),
      .walk_issue (gold_walk_issue),
      .walk_bank  (gold_walk_bank),
      .walk_offset(gold_walk_offset),
      .walk_first (gold_walk_first),
      .walk_last  (gold_walk_last),
      .crc_a      (gold_crc_a),
      .crc_b      (gold_crc_b),
      .fresh_a    (gold_fresh_a),
      .fresh_b    (gold_fresh_b),
      .mismatch   (gold_mismatch)
  );

  aa_wts_crc_gate u_gate (
      .clk        (clk),
      .rst_tree   ({3{rst}}),
      .wts_req    (wts_req),
      .write_a    (write_a),
      .write_b    (write_b),
      .fold_valid (fold_valid),
      .fold_bank  (fold_bank),
      .fold_first (fold_first),
      .fold_last  (fold_last),
      .fold_byte  (fold_byte),
      .walk_issue (gate_walk_issue),
      .walk_bank  (gate_walk_bank),
      .walk_offset(gate_walk_offset),
      .walk_first (gate_walk_first),
      .walk_last  (gate_walk_last),
      .crc_a      (gate_crc_a),
      .crc_b      (gate_crc_b),
      .fresh_a    (gate_fresh_a),
      .fresh_b    (gate_fresh_b),
      .mismatch   (gate_mismatch)
  );

  // Hold both sides in reset for four cycles
  localparam integer RESET_CYCLES = 4;
  reg  [2:0] age = 3'd0;
  wire       started;

  always @(posedge clk) begin
    if (!started) begin
      age <= age + 3'd1;
    end
  end

  assign started = (age == RESET_CYCLES[2:0]);

  always @(*) begin
    if (!started) begin
      assume (rst);
    end
  end

  // Compare every port in every cycle
  always @(*) begin
    if (started) begin
      assert (gold_walk_issue == gate_walk_issue);
      assert (gold_walk_bank == gate_walk_bank);
      assert (gold_walk_offset == gate_walk_offset);
      assert (gold_walk_first == gate_walk_first);
      assert (gold_walk_last == gate_walk_last);
      assert (gold_crc_a == gate_crc_a);
      assert (gold_crc_b == gate_crc_b);
      assert (gold_fresh_a == gate_fresh_a);
      assert (gold_fresh_b == gate_fresh_b);
      assert (gold_mismatch == gate_mismatch);
    end
  end

endmodule
