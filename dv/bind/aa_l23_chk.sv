// Layer two and head checker
`include "aa_defines.vh"

module aa_l23_chk (
    input logic                             clk,
    input logic [          `AA_PHASE_W-1:0] phase,
    input logic [            `AA_L2W_W-1:0] l2_weight,
    input logic [  `AA_L2_N*`AA_BIAS_W-1:0] l2_bias,
    input logic [             `AA_HW_W-1:0] head_weight,
    input logic [`AA_HEAD_N*`AA_BIAS_W-1:0] head_bias,
    input logic                             mul_active,
    input logic                             acc_active,
    input logic [                      1:0] acc_beat,
    input logic [   `AA_L2_N*`AA_ACC_W-1:0] acc_next,
    input logic                             head_mul,
    input logic                             head_acc_load,
    input logic [ `AA_HEAD_N*`AA_ACC_W-1:0] head_acc_next,
    input logic [           `AA_CORR_W-1:0] l23_corr,
    input logic [           `AA_QUAL_W-1:0] l23_quality,
    input logic                             l23_valid,
    input logic [           `AA_FLAG_W-1:0] l23_flags
);

  localparam int WEIGHT_MAX = 127;
  localparam int INPUT_MAX = 511;
  localparam int BEAT_BOUND = `AA_L2_LANES * WEIGHT_MAX * INPUT_MAX;
  localparam int HEAD_BOUND = `AA_HEAD_IN * WEIGHT_MAX * INPUT_MAX;

  // Output load phases, one per cluster
  localparam int OUT_PHASE0 = `AA_T_L23 % `AA_CYCLES;
  localparam int OUT_PHASE1 = (`AA_T_L23 + `AA_CLUS_STRIDE) % `AA_CYCLES;
  localparam int OUT_PHASE2 = (`AA_T_L23 + 2 * `AA_CLUS_STRIDE) % `AA_CYCLES;

  // Stage tokens left from power-up or from before a phase jump drain within two crossings
  localparam int FLUSH_CYCLES = 2 * `AA_CYCLES;
  localparam int LAST_PHASE = `AA_CYCLES - 1;

  int                             settle;
  logic [        `AA_PHASE_W-1:0] phase_last;
  logic                           phase_jump;
  logic                           started;
  logic                           l2_legal;
  logic                           head_legal;
  logic                           beat_legal_reg;
  logic                           cluster_legal;
  logic                           cluster_legal_reg;
  logic                           head_legal_reg;
  logic [`AA_L2_N*`AA_BIAS_W-1:0] bias_reg;
  logic [`AA_L2_N*`AA_BIAS_W-1:0] base_bias;

  // Hold the schedule checks off after power-up and after every phase jump
  initial settle = FLUSH_CYCLES;

  assign phase_jump = int'(phase) != ((int'(phase_last) == LAST_PHASE) ? 0 : int'(phase_last) + 1);
  assign started = settle == 0;

  // Find illegal weights on the buses
  always_comb begin
    l2_legal = 1'b1;
    for (int i = 0; i < `AA_L2W_W / `AA_WGT_W; i++) begin
      if (l2_weight[i*`AA_WGT_W+:`AA_WGT_W] == 8'h80) l2_legal = 1'b0;
    end
    head_legal = 1'b1;
    for (int i = 0; i < `AA_HW_W / `AA_WGT_W; i++) begin
      if (head_weight[i*`AA_WGT_W+:`AA_WGT_W] == 8'h80) head_legal = 1'b0;
    end
  end

  assign cluster_legal = beat_legal_reg && ((acc_beat == 2'd0) || cluster_legal_reg);
  assign base_bias     = (acc_beat == 2'd0) ? l2_bias : bias_reg;

  always @(posedge clk) begin
    phase_last <= phase;
    if (phase_jump) settle <= FLUSH_CYCLES;
    else if (settle != 0) settle <= settle - 1;
    beat_legal_reg <= !mul_active || l2_legal;
    if (acc_active) begin
      cluster_legal_reg <= cluster_legal;
      if (acc_beat == 2'd0) bias_reg <= l2_bias;
    end
    if (head_mul) head_legal_reg <= head_legal;
  end

  // Layer two accumulators stay inside the bound of legal weights
  for (genvar j = 0; j < `AA_L2_N; j++) begin : g_bound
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
          "layer two neuron %0d accumulator %0d is %0d from its bias, bound %0d",
          j,
          acc,
          distance,
          bound
      );
  end

  // Head accumulators stay inside the bound of legal weights
  for (genvar o = 0; o < `AA_HEAD_N; o++) begin : g_head_bound
    logic signed [`AA_ACC_W-1:0] acc;
    logic signed [`AA_BIAS_W-1:0] bias;
    int distance;

    assign acc      = head_acc_next[o*`AA_ACC_W+:`AA_ACC_W];
    assign bias     = head_bias[o*`AA_BIAS_W+:`AA_BIAS_W];
    assign distance = (int'(acc) >= int'(bias)) ? int'(acc) - int'(bias) : int'(bias) - int'(acc);

    a_head_bound :
    assert property (@(posedge clk) disable iff (!started)
        head_acc_load && head_legal_reg |-> distance <= HEAD_BOUND)
    else $error("head output %0d accumulator %0d is %0d from its bias", o, acc, distance);
  end

  // Outputs change only at the scheduled loads
  a_out_schedule :
  assert property (@(posedge clk) disable iff (!started) $changed(
      {l23_corr, l23_quality, l23_valid, l23_flags}
  ) |-> (int'($past(
      phase
  )) inside {OUT_PHASE0, OUT_PHASE1, OUT_PHASE2}))
  else $error("layer two outputs changed after phase %0d", $past(phase));

  // Empty slots raise no flag
  a_empty_flags :
  assert property (@(posedge clk) disable iff (!started) !l23_valid |-> l23_flags == '0)
  else $error("layer two flags %b on an empty slot", l23_flags);

endmodule

bind aa_l23 aa_l23_chk u_l23_chk (
    .clk          (clk),
    .phase        (phase),
    .l2_weight    (l2_weight),
    .l2_bias      (l2_bias),
    .head_weight  (head_weight),
    .head_bias    (head_bias),
    .mul_active   (mul_active_reg),
    .acc_active   (acc_active_reg),
    .acc_beat     (acc_beat_reg),
    .acc_next     (acc_next),
    .head_mul     (head_step_reg[0]),
    .head_acc_load(head_step_reg[2]),
    .head_acc_next(head_acc_next),
    .l23_corr     (l23_corr),
    .l23_quality  (l23_quality),
    .l23_valid    (l23_valid),
    .l23_flags    (l23_flags)
);
