// Output packing checker
`include "aa_defines.vh"
`include "aa_chk_pkg.svh"

module aa_out_chk (
    input logic                   clk,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [            2:0] locked_copy,
    input logic [  `AA_OUT_W-1:0] m_data,
    input logic                   m_valid,
    input logic [  `AA_OUT_W-1:0] word0,
    input logic [  `AA_OUT_W-1:0] word1,
    input logic [  `AA_OUT_W-1:0] word2,
    input logic [  `AA_OUT_W-1:0] stage0,
    input logic [  `AA_OUT_W-1:0] stage1,
    input logic [  `AA_OUT_W-1:0] stage2,
    input logic [            2:0] stage_load,
    input logic [            2:0] word_load,
    input logic                   out_evt_valid,
    input logic [`AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_u,
    input logic [`AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_v,
    input logic [`AA_NUM_CLUS*`AA_POS_W-1:0] du_reg,
    input logic [`AA_NUM_CLUS*`AA_POS_W-1:0] dv_reg,
    input logic [`AA_NUM_CLUS*`AA_CENTROID_W-1:0] u_reg,
    input logic [`AA_NUM_CLUS*`AA_CENTROID_W-1:0] v_reg
);

  localparam logic [`AA_PHASE_W-1:0] OUTREG_PHASE = `AA_PHASE_W'(`AA_T_OUTREG % `AA_CYCLES);
  localparam logic [`AA_PHASE_W-1:0] SIDEBAND_PHASE = `AA_PHASE_W'(`AA_T_OUT % `AA_CYCLES);
  localparam int CENTROID_SHIFT = `AA_UBAR_W - `AA_CENTROID_W;

  logic in_reset;
  logic settled;
  logic glitching;
  logic locked;
  logic checking;

  // Take the reset from the bench's own view of the rst pin. The trees start
  // random at power-up, and a pulse on one tree is an upset that the other two
  // copies outvote, so neither may decide when the checks run.
  assign in_reset = aa_chk_pkg::tb_reset;

  assign locked = (locked_copy[0] & locked_copy[1]) | (locked_copy[1] & locked_copy[2]) |
                  (locked_copy[0] & locked_copy[2]);

  // Check nothing before the first full reset, two cycles of the trees, while
  // registers may still hold their power-up values
  logic reset_seen;
  logic reset_last;
  initial reset_seen = 1'b0;
  initial reset_last = 1'b0;
  always @(posedge clk) begin
    reset_last <= in_reset;
    if (in_reset && reset_last) reset_seen <= 1'b1;
  end

  assign checking = reset_seen && aa_chk_pkg::out_chk_on;

  // Fail a run whose bench never reset the block, because no check ran in it
  final if (!reset_seen) $error("aa_out checker saw no full reset, so it checked nothing");

  // Glitch runs spoil single copies and their enables on purpose
  initial glitching = $test$plusargs("aa_glitch") || $test$plusargs("test=glitch");

  always_ff @(posedge clk) settled <= !in_reset;

  // New words are flagged once, right after the phase-13 edge of a locked grid
  a_valid_phase :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled) m_valid |-> ($past(
      phase
  ) == OUTREG_PHASE) && $past(
      locked
  ))
  else $error("m_valid after phase %0d", $past(phase));

  // Every output load of a locked grid is flagged, glitches or not
  a_valid_every_load :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled) ($past(
      phase
  ) == OUTREG_PHASE) && $past(
      locked
  ) |-> m_valid)
  else $error("no m_valid after an output load");

  a_valid_single :
  assert property (@(posedge clk) disable iff (in_reset || !checking) m_valid |=> !m_valid)
  else $error("m_valid held for two cycles");

  // The port is quiet in every cycle of reset, from the first one on
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!aa_chk_pkg::out_chk_on)
      in_reset |-> !m_valid && (m_data == '0))
  else $error("output in reset");

  a_valid_locked :
  assert property (@(posedge clk) disable iff (in_reset || !checking) !locked |-> !m_valid && (m_data == '0))
  else $error("output before the phase locked");

  // Words change only at the output load
  a_data_hold :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled) $changed(
      m_data
  ) |-> ($past(
      phase
  ) == OUTREG_PHASE))
  else $error("m_data changed after phase %0d", $past(phase));

  // The port changes only in the m_valid cycle, glitches or not
  a_data_with_valid :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled) $changed(
      m_data
  ) |-> m_valid)
  else $error("m_data changed without m_valid");

  // The three output copies agree unless a glitch is injected
  a_copies_agree :
  assert property (@(posedge clk) disable iff (in_reset || !checking || glitching)
      (word0 == word1) && (word1 == word2))
  else $error("output copies disagree");

  // Each staging copy changes only at its own enable
  a_stage0_own_load :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      $changed(
      stage0
  ) |-> $past(
      stage_load[0]
  ))
  else $error("staging copy 0 changed without its enable");

  a_stage1_own_load :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      $changed(
      stage1
  ) |-> $past(
      stage_load[1]
  ))
  else $error("staging copy 1 changed without its enable");

  a_stage2_own_load :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      $changed(
      stage2
  ) |-> $past(
      stage_load[2]
  ))
  else $error("staging copy 2 changed without its enable");

  // Each output copy changes only at its own enable, or when it is repaired
  // from the vote after disagreeing with it
  a_word0_own_load :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      $changed(
      word0
  ) |-> $past(
      word_load[0]
  ) || ($past(
      word0
  ) != $past(
      m_data
  )))
  else $error("output copy 0 changed without its enable");

  a_word1_own_load :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      $changed(
      word1
  ) |-> $past(
      word_load[1]
  ) || ($past(
      word1
  ) != $past(
      m_data
  )))
  else $error("output copy 1 changed without its enable");

  a_word2_own_load :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      $changed(
      word2
  ) |-> $past(
      word_load[2]
  ) || ($past(
      word2
  ) != $past(
      m_data
  )))
  else $error("output copy 2 changed without its enable");

  // A copy that disagrees with the vote is repaired at the next edge. Glitch
  // runs can flip the copy again just after that edge, so they rely on the
  // port checks instead.
  a_word0_repair :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      (word0 != m_data) && !word_load[0] |=> (word0 == $past(
      m_data
  )))
  else $error("output copy 0 was not repaired from the vote");

  a_word1_repair :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      (word1 != m_data) && !word_load[1] |=> (word1 == $past(
      m_data
  )))
  else $error("output copy 1 was not repaired from the vote");

  a_word2_repair :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      (word2 != m_data) && !word_load[2] |=> (word2 == $past(
      m_data
  )))
  else $error("output copy 2 was not repaired from the vote");

  // The staging copies load at their own cycles and the output copies together
  a_stage_cycles :
  assert property (@(posedge clk) disable iff (in_reset || !checking || glitching)
      (stage_load[0] == (phase == `AA_PHASE_W'(`AA_T_STAGE0 % `AA_CYCLES))) &&
      (stage_load[1] == (phase == `AA_PHASE_W'((`AA_T_STAGE0 + 1) % `AA_CYCLES))) &&
      (stage_load[2] == (phase == `AA_PHASE_W'((`AA_T_STAGE0 + 2) % `AA_CYCLES))))
  else $error("staging enable away from its cycle");

  a_word_cycles :
  assert property (@(posedge clk) disable iff (in_reset || !checking || glitching)
      word_load == {3{phase == OUTREG_PHASE}})
  else $error("output enable away from its cycle");

  // Counter events go with a sent crossing
  a_event_with_valid :
  assert property (@(posedge clk) disable iff (in_reset || !checking) out_evt_valid |-> m_valid)
  else $error("output event without m_valid");

  // A cluster without position offsets keeps the plain centroid, mean >> 3
  for (genvar c = 0; c < `AA_NUM_CLUS; c++) begin : g_centroid
    a_u_plain :
    assert property (@(posedge clk) disable iff (in_reset || !checking || glitching)
        (phase == SIDEBAND_PHASE) && (du_reg[`AA_POS_W*c+:`AA_POS_W] == '0) |=>
        u_reg[`AA_CENTROID_W*c+:`AA_CENTROID_W] ==
        `AA_CENTROID_W'($past(sb_u[`AA_UBAR_W*c+:`AA_UBAR_W]) >> CENTROID_SHIFT))
    else $error("cluster %0d centroid u %0d with no offset, mean %0d", c,
                u_reg[`AA_CENTROID_W*c+:`AA_CENTROID_W], $past(sb_u[`AA_UBAR_W*c+:`AA_UBAR_W]));

    a_v_plain :
    assert property (@(posedge clk) disable iff (in_reset || !checking || glitching)
        (phase == SIDEBAND_PHASE) && (dv_reg[`AA_POS_W*c+:`AA_POS_W] == '0) |=>
        v_reg[`AA_CENTROID_W*c+:`AA_CENTROID_W] ==
        `AA_CENTROID_W'($past(sb_v[`AA_UBAR_W*c+:`AA_UBAR_W]) >> CENTROID_SHIFT))
    else $error("cluster %0d centroid v %0d with no offset, mean %0d", c,
                v_reg[`AA_CENTROID_W*c+:`AA_CENTROID_W], $past(sb_v[`AA_UBAR_W*c+:`AA_UBAR_W]));
  end

  // The centroid registers load at the sideband phase only
  a_centroid_hold :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled || glitching)
      $changed({u_reg, v_reg}) |-> ($past(phase) == SIDEBAND_PHASE))
  else $error("centroid registers changed after phase %0d", $past(phase));

endmodule

bind aa_out aa_out_chk u_out_chk (
    .clk          (clk),
    .phase        (phase),
    .locked_copy  (locked_copy),
    .m_data       (m_data),
    .m_valid      (m_valid),
    .word0        (g_copy[0].word_reg),
    .word1        (g_copy[1].word_reg),
    .word2        (g_copy[2].word_reg),
    .stage0       (g_copy[0].stage_reg),
    .stage1       (g_copy[1].stage_reg),
    .stage2       (g_copy[2].stage_reg),
    .stage_load   ({g_copy[2].stage_load, g_copy[1].stage_load, g_copy[0].stage_load}),
    .word_load    ({g_copy[2].word_load, g_copy[1].word_load, g_copy[0].word_load}),
    .out_evt_valid(out_evt_valid),
    .sb_u         (sb_u),
    .sb_v         (sb_v),
    .du_reg       (du_reg),
    .dv_reg       (dv_reg),
    .u_reg        (u_reg),
    .v_reg        (v_reg)
);
