// Layer one checker
`include "aa_defines.vh"

module aa_l1_chk (
    input logic                     clk,
    input logic [  `AA_PHASE_W-1:0] phase,
    input logic [ `AA_NUM_CLUS-1:0] feat_valid,
    input logic [ `AA_NUM_CLUS-1:0] feat_sat,
    input logic [`AA_L1_ACTS_W-1:0] l1_act,
    input logic                     l1_valid,
    input logic [   `AA_FLAG_W-1:0] l1_flags
);

  localparam int CYCLES = `AA_CYCLES;
  localparam int STRIDE = `AA_CLUS_STRIDE;

  // Cycles from the first read of a cluster to the cycle after its result load
  localparam int SIDE_DELAY = `AA_T_L1 - `AA_T_L1_BEAT0 + 1;

  // Results left from power-up or from before a phase jump drain within two crossings
  localparam int FLUSH_CYCLES = 2 * CYCLES;

  int                      settle;
  logic [ `AA_PHASE_W-1:0] phase_last;
  logic                    phase_jump;
  logic                    started;
  logic [`AA_NUM_CLUS-1:0] valid_history[SIDE_DELAY];
  logic [`AA_NUM_CLUS-1:0] sat_history  [SIDE_DELAY];

  // Hold the schedule checks off after power-up and after every phase jump
  assign phase_jump = int'(phase) != (int'(phase_last) + 1) % CYCLES;
  assign started = settle == 0;

  initial settle = FLUSH_CYCLES;

  always @(posedge clk) begin
    phase_last <= phase;
    if (phase_jump) settle <= FLUSH_CYCLES;
    else if (settle != 0) settle <= settle - 1;
  end

  // Keep the slot inputs of the last cycles, entry k from k + 1 cycles back
  always @(posedge clk) begin
    valid_history[0] <= feat_valid;
    sat_history[0]   <= feat_sat;
    for (int k = 1; k < SIDE_DELAY; k++) begin
      valid_history[k] <= valid_history[k-1];
      sat_history[k]   <= sat_history[k-1];
    end
  end

  function automatic bit is_out_phase(int at_phase);
    for (int c = 0; c < `AA_NUM_CLUS; c++) begin
      if (at_phase == (`AA_T_L1 + STRIDE * c) % CYCLES) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Outputs change only at the scheduled loads
  a_out_schedule :
  assert property (@(posedge clk) disable iff (!started) $changed(
      {l1_act, l1_valid, l1_flags}
  ) |-> is_out_phase(
      int'($past(phase))
  ))
  else $error("layer one outputs changed after phase %0d", $past(phase));

  // Empty slots raise no flag
  a_empty_flags :
  assert property (@(posedge clk) disable iff (!started) !l1_valid |-> l1_flags == '0)
  else $error("layer one flags %b on an empty slot", l1_flags);

  // Slot valid and feature saturation are those of the cluster's first read
  for (genvar c = 0; c < `AA_NUM_CLUS; c++) begin : g_side
    localparam int OUT_PHASE = (`AA_T_L1 + STRIDE * c) % CYCLES;

    a_side :
    assert property (@(posedge clk) disable iff (!started) int'(phase) == OUT_PHASE
        |=> l1_valid == valid_history[SIDE_DELAY-1][c] &&
        l1_flags[`AA_FLAG_FEAT_SAT] == (l1_valid && sat_history[SIDE_DELAY-1][c]))
    else $error("layer one cluster %0d slot valid or feature saturation is not its own", c);
  end

endmodule

bind aa_l1 aa_l1_chk u_l1_chk (
    .clk       (clk),
    .phase     (phase),
    .feat_valid(feat_valid),
    .feat_sat  (feat_sat),
    .l1_act    (l1_act),
    .l1_valid  (l1_valid),
    .l1_flags  (l1_flags)
);
