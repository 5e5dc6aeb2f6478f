// Layer two and head checker
`include "aa_defines.vh"

module aa_l23_chk (
    input logic                   clk,
    input logic [            2:0] rst_tree,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic                   l1_valid,
    input logic [ `AA_FLAG_W-1:0] l1_flags,
    input logic [   `AA_L2_N-1:0] l2_clipped,
    input logic                   du_clipped,
    input logic                   dv_clipped,
    input logic [ `AA_CORR_W-1:0] l23_corr,
    input logic [ `AA_QUAL_W-1:0] l23_quality,
    input logic                   l23_valid,
    input logic [ `AA_FLAG_W-1:0] l23_flags,
    input logic [  `AA_POS_W-1:0] l23_du,
    input logic [  `AA_POS_W-1:0] l23_dv,
    input logic                   l23_pos_clip
);

  localparam int CYCLES = `AA_CYCLES;
  localparam int STRIDE = `AA_CLUS_STRIDE;

  // Cycles from the last layer one output cycle, and from the first cycle of the layer two
  // results, to the cycle after the output load
  localparam int SIDE_DELAY = `AA_T_L23 - (`AA_T_L2_BEAT0 + `AA_BEATS - 1) + 1;
  localparam int L2_DELAY = `AA_T_L23 - `AA_T_HEAD + 1;

  // Results left from power-up or from before a phase jump drain within two crossings
  localparam int FLUSH_CYCLES = 2 * CYCLES;

  int                            settle;
  int                            select_settle;
  logic        [`AA_PHASE_W-1:0] phase_last;
  logic                          phase_jump;
  logic                          started;
  logic                          selects_settled;
  logic signed [  `AA_POS_W-1:0] du_value;
  logic signed [  `AA_POS_W-1:0] dv_value;
  logic                          valid_history   [SIDE_DELAY];
  logic        [ `AA_FLAG_W-1:0] flags_history   [SIDE_DELAY];
  logic                          clip_history    [  L2_DELAY];

  // Hold the schedule checks off after power-up and after every phase jump
  assign phase_jump = int'(phase) != (int'(phase_last) + 1) % CYCLES;
  assign started = settle == 0;

  initial settle = FLUSH_CYCLES;

  always @(posedge clk) begin
    phase_last <= phase;
    if (phase_jump) settle <= FLUSH_CYCLES;
    else if (settle != 0) settle <= settle - 1;
  end

  // Hold the saturation check off also after a reset of two or more copies of the registered
  // selects, which spoils the head results in flight
  initial select_settle = FLUSH_CYCLES;

  always @(posedge clk) begin
    if ($countones(rst_tree) >= 2) select_settle <= FLUSH_CYCLES;
    else if (select_settle != 0) select_settle <= select_settle - 1;
  end

  assign selects_settled = started && select_settle == 0 && $countones(rst_tree) < 2;
  assign du_value = l23_du;
  assign dv_value = l23_dv;

  // Keep the inputs of the last cycles, entry k from k + 1 cycles back
  always @(posedge clk) begin
    valid_history[0] <= l1_valid;
    flags_history[0] <= l1_flags;
    clip_history[0]  <= |l2_clipped;
    for (int k = 1; k < SIDE_DELAY; k++) begin
      valid_history[k] <= valid_history[k-1];
      flags_history[k] <= flags_history[k-1];
    end
    for (int k = 1; k < L2_DELAY; k++) clip_history[k] <= clip_history[k-1];
  end

  function automatic bit is_load_phase(int at_phase, int first);
    for (int c = 0; c < `AA_NUM_CLUS; c++) begin
      if (at_phase == (first + STRIDE * c) % CYCLES) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_out_phase(int at_phase);
    return is_load_phase(at_phase, `AA_T_L23);
  endfunction

  function automatic bit is_pos_phase(int at_phase);
    return is_load_phase(at_phase, `AA_T_L23_POS);
  endfunction

  function automatic bit at_limit(logic [`AA_POS_W-1:0] value);
    return value == {1'b0, {(`AA_POS_W - 1) {1'b1}}} || value == {1'b1, {(`AA_POS_W - 1) {1'b0}}};
  endfunction

  // Outputs of each beat change only at its scheduled loads
  a_out_schedule :
  assert property (@(posedge clk) disable iff (!started) $changed(
      {l23_corr, l23_quality, l23_valid, l23_flags}
  ) |-> is_out_phase(
      int'($past(phase))
  ))
  else $error("layer two outputs changed after phase %0d", $past(phase));

  a_pos_schedule :
  assert property (@(posedge clk) disable iff (!started) $changed(
      {l23_du, l23_dv, l23_pos_clip}
  ) |-> is_pos_phase(
      int'($past(phase))
  ))
  else $error("position outputs changed after phase %0d", $past(phase));

  // The position clip is that of du or dv of a valid slot, whose valid bit z and q still carry
  // in the cycle after the position load
  a_pos_clip :
  assert property (@(posedge clk) disable iff (!started) is_pos_phase(
      int'(phase)
  ) |=> l23_pos_clip == (l23_valid && (du_clipped || dv_clipped)))
  else
    $error(
        "position clip %b on slot valid %b with du and dv clips %b %b",
        l23_pos_clip,
        l23_valid,
        du_clipped,
        dv_clipped
    );

  // A clip leaves du or dv at a limit of its 10 bits
  a_pos_limit :
  assert property (@(posedge clk) disable iff (!selects_settled) l23_pos_clip |-> at_limit(
      l23_du
  ) || at_limit(
      l23_dv
  ))
  else
    $error("position clip with du %0d and dv %0d inside the range", int'(du_value), int'(dv_value));

  // Empty slots raise no flag
  a_empty_flags :
  assert property (@(posedge clk) disable iff (!started) !l23_valid |-> l23_flags == '0)
  else $error("layer two flags %b on an empty slot", l23_flags);

  // Slot valid and the earlier flags are those of the same cluster
  localparam logic [`AA_FLAG_W-1:0] L1_FLAGS = (1 << `AA_FLAG_FEAT_SAT) | (1 << `AA_FLAG_L1_SAT);
  localparam logic [`AA_FLAG_W-1:0] HEAD_FLAGS = (1 << `AA_FLAG_HEAD_SAT) |
      (1 << `AA_FLAG_EXP_CLAMP);

  a_side :
  assert property (@(posedge clk) disable iff (!started) is_out_phase(
      int'(phase)
  ) |=> l23_valid == valid_history[SIDE_DELAY-1] && (l23_flags & ~HEAD_FLAGS) ==
      ({`AA_FLAG_W{l23_valid}} & ((flags_history[SIDE_DELAY-1] & L1_FLAGS) |
                                  (`AA_FLAG_W'(clip_history[L2_DELAY-1]) << `AA_FLAG_L2_SAT))))
  else $error("layer two slot valid or carried flags %b are not those of the cluster", l23_flags);

endmodule

bind aa_l23 aa_l23_chk u_l23_chk (
    .clk         (clk),
    .rst_tree    (rst_tree),
    .phase       (phase),
    .l1_valid    (l1_valid),
    .l1_flags    (l1_flags),
    .l2_clipped  (l2_clipped),
    .du_clipped  (head_clipped[`AA_HEAD_DU]),
    .dv_clipped  (head_clipped[`AA_HEAD_DV]),
    .l23_corr    (l23_corr),
    .l23_quality (l23_quality),
    .l23_valid   (l23_valid),
    .l23_flags   (l23_flags),
    .l23_du      (l23_du),
    .l23_dv      (l23_dv),
    .l23_pos_clip(l23_pos_clip)
);
