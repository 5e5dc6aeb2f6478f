// Layer one checker
`include "aa_defines.vh"

module aa_l1_chk (
    input logic                           clk,
    input logic [        `AA_PHASE_W-1:0] phase,
    input logic [          `AA_L1W_W-1:0] l1_weight,
    input logic [`AA_L1_N*`AA_BIAS_W-1:0] l1_bias,
    input logic                           mul_active,
    input logic                           acc_active,
    input logic [                    1:0] acc_beat,
    input logic [ `AA_L1_N*`AA_ACC_W-1:0] acc_next,
    input logic [      `AA_L1_ACTS_W-1:0] l1_act,
    input logic                           l1_valid,
    input logic [         `AA_FLAG_W-1:0] l1_flags
);

  localparam int NEURONS = `AA_L1_N;
  localparam int LANES = `AA_L1_LANES;
  localparam int WEIGHT_MAX = 127;
  localparam int INPUT_MAX = 512;
  localparam int BEAT_BOUND = LANES * WEIGHT_MAX * INPUT_MAX;

  // Output load phases, one per cluster
  localparam int OUT_PHASE0 = `AA_T_L1 % `AA_CYCLES;
  localparam int OUT_PHASE1 = (`AA_T_L1 + `AA_CLUS_STRIDE) % `AA_CYCLES;
  localparam int OUT_PHASE2 = (`AA_T_L1 + 2 * `AA_CLUS_STRIDE) % `AA_CYCLES;

  // Stage tokens left from power-up or from before a phase jump drain within two crossings
  localparam int FLUSH_CYCLES = 2 * `AA_CYCLES;
  localparam int LAST_PHASE = `AA_CYCLES - 1;

  int                             settle;
  logic [        `AA_PHASE_W-1:0] phase_last;
  logic                           phase_jump;
  logic                           started;
  logic                           mul_legal;
  logic                           beat_legal_reg;
  logic                           cluster_legal;
  logic                           cluster_legal_reg;
  logic [`AA_L1_N*`AA_BIAS_W-1:0] bias_reg;
  logic [`AA_L1_N*`AA_BIAS_W-1:0] base_bias;

  // Track whether every weight used so far in the cluster is legal
  always_comb begin
    mul_legal = 1'b1;
    for (int i = 0; i < `AA_L1W_W / `AA_WGT_W; i++) begin
      if (l1_weight[i*`AA_WGT_W+:`AA_WGT_W] == 8'h80) mul_legal = 1'b0;
    end
  end

  // Hold the schedule checks off after power-up and after every phase jump
  initial settle = FLUSH_CYCLES;

  assign phase_jump = int'(phase) != ((int'(phase_last) == LAST_PHASE) ? 0 : int'(phase_last) + 1);
  assign started = settle == 0;

  assign cluster_legal = beat_legal_reg && ((acc_beat == 2'd0) || cluster_legal_reg);
  assign base_bias = (acc_beat == 2'd0) ? l1_bias : bias_reg;

  always @(posedge clk) begin
    phase_last <= phase;
    if (phase_jump) settle <= FLUSH_CYCLES;
    else if (settle != 0) settle <= settle - 1;
    beat_legal_reg <= !mul_active || mul_legal;
    if (acc_active) begin
      cluster_legal_reg <= cluster_legal;
      if (acc_beat == 2'd0) bias_reg <= l1_bias;
    end
  end

  // Accumulators stay inside the bound of legal weights
  for (genvar j = 0; j < NEURONS; j++) begin : g_bound
    logic signed [`AA_ACC_W-1:0] acc;
    logic signed [`AA_BIAS_W-1:0] bias;
    int distance;
    int bound;

    assign acc      = acc_next[j*`AA_ACC_W+:`AA_ACC_W];
    assign bias     = base_bias[j*`AA_BIAS_W+:`AA_BIAS_W];
    assign distance = (int'(acc) >= int'(bias)) ? int'(acc) - int'(bias) : int'(bias) - int'(acc);
    assign bound    = (int'(acc_beat) + 1) * BEAT_BOUND;

    a_acc_bound :
    assert property (@(posedge clk) disable iff (!started)
        acc_active && cluster_legal |-> distance <= bound)
    else
      $error(
          "layer one neuron %0d accumulator %0d is %0d from its bias, bound %0d",
          j,
          acc,
          distance,
          bound
      );
  end

  // ReLU keeps every activation in 0 to 511
  for (genvar j = 0; j < NEURONS; j++) begin : g_relu
    a_relu :
    assert property (@(posedge clk) disable iff (!started) !l1_act[j*`AA_ACT_W+`AA_ACT_W-1])
    else $error("layer one activation %0d is negative", j);
  end

  // Outputs change only at the scheduled loads
  a_out_schedule :
  assert property (@(posedge clk) disable iff (!started) $changed(
      {l1_act, l1_valid, l1_flags}
  ) |-> (int'($past(
      phase
  )) inside {OUT_PHASE0, OUT_PHASE1, OUT_PHASE2}))
  else $error("layer one outputs changed after phase %0d", $past(phase));

  // Empty slots raise no flag
  a_empty_flags :
  assert property (@(posedge clk) disable iff (!started) !l1_valid |-> l1_flags == '0)
  else $error("layer one flags %b on an empty slot", l1_flags);

endmodule

bind aa_l1 aa_l1_chk u_l1_chk (
    .clk       (clk),
    .phase     (phase),
    .l1_weight (l1_weight),
    .l1_bias   (l1_bias),
    .mul_active(mul_active_reg),
    .acc_active(acc_active_reg),
    .acc_beat  (acc_beat_reg),
    .acc_next  (acc_next),
    .l1_act    (l1_act),
    .l1_valid  (l1_valid),
    .l1_flags  (l1_flags)
);
