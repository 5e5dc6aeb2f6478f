// Output packing checker
`include "aa_defines.vh"

module aa_out_chk (
    input logic                   clk,
    input logic [            2:0] rst_tree,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic                   locked,
    input logic [  `AA_OUT_W-1:0] m_data,
    input logic                   m_valid,
    input logic [  `AA_OUT_W-1:0] word0,
    input logic [  `AA_OUT_W-1:0] word1,
    input logic [  `AA_OUT_W-1:0] word2,
    input logic                   out_evt_valid
);

  localparam logic [`AA_PHASE_W-1:0] OUTREG_PHASE = `AA_PHASE_W'(`AA_T_OUTREG % `AA_CYCLES);

  logic in_reset;
  logic settled;
  logic glitching;

  assign in_reset = |rst_tree;

  // Check nothing before the first reset, while registers hold their power-up values
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (in_reset) reset_seen <= 1'b1;

  // Glitch campaigns spoil single copies on purpose
  initial glitching = $test$plusargs("aa_glitch");

  always_ff @(posedge clk) settled <= !in_reset;

  // New words are flagged once, right after the phase-13 edge of a locked grid
  a_valid_phase :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled) m_valid |-> ($past(
      phase
  ) == OUTREG_PHASE) && $past(
      locked
  ))
  else $error("m_valid after phase %0d", $past(phase));

  a_valid_single :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) m_valid |=> !m_valid)
  else $error("m_valid held for two cycles");

  a_valid_locked :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) !locked |-> !m_valid && (m_data == '0))
  else $error("output before the phase locked");

  // Words change only at the output load
  a_data_hold :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled) $changed(
      m_data
  ) |-> ($past(
      phase
  ) == OUTREG_PHASE))
  else $error("m_data changed after phase %0d", $past(phase));

  // The three output copies agree unless a glitch is injected
  a_copies_agree :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || glitching)
      (word0 == word1) && (word1 == word2))
  else $error("output copies disagree");

  // Counter events go with a sent crossing
  a_event_with_valid :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) out_evt_valid |-> m_valid)
  else $error("output event without m_valid");

endmodule

bind aa_out aa_out_chk u_out_chk (
    .clk          (clk),
    .rst_tree     (rst_tree),
    .phase        (phase),
    .locked       (locked),
    .m_data       (m_data),
    .m_valid      (m_valid),
    .word0        (word0),
    .word1        (word1),
    .word2        (word2),
    .out_evt_valid(out_evt_valid)
);
