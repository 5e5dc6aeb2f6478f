// MAC array checker
`include "aa_defines.vh"

module aa_mac_array_chk #(
    parameter int NEURONS = 32,
    parameter int INPUTS = 24,
    parameter int BEATS = 4,
    parameter int FIRST_CYCLE = 63,
    parameter int RESULT_CYCLE = 74,
    parameter int RESULT_W = 10,
    parameter int RELU = 1,
    // Derived from the array shape
    parameter int LANES = INPUTS / BEATS,
    parameter int PART_TERMS = (LANES > 8) ? 8 : LANES,
    parameter int PARTS = LANES / PART_TERMS,
    parameter int PROD_W = `AA_WGT_W + `AA_ACT_W,
    parameter int PART_W = PROD_W + $clog2(PART_TERMS)
) (
    input logic                               clk,
    input logic [            `AA_PHASE_W-1:0] phase,
    input logic [NEURONS*LANES*`AA_WGT_W-1:0] weight_reg,
    input logic [        LANES*`AA_ACT_W-1:0] input_reg,
    input logic [   NEURONS*LANES*PROD_W-1:0] product_reg,
    input logic [   NEURONS*PARTS*PART_W-1:0] part_reg,
    input logic [      NEURONS*`AA_ACC_W-1:0] acc_reg,
    input logic [     NEURONS*`AA_BIAS_W-1:0] bias,
    input logic [       NEURONS*RESULT_W-1:0] result,
    input logic [                NEURONS-1:0] clipped
);

  localparam int CYCLES = `AA_CYCLES;
  localparam int CLUSTERS = `AA_NUM_CLUS;
  localparam int STRIDE = `AA_CLUS_STRIDE;
  localparam int ACC_W = `AA_ACC_W;
  localparam int WEIGHT_MAX = 127;
  localparam int INPUT_MAX = 512;
  localparam int BEAT_BOUND = LANES * WEIGHT_MAX * INPUT_MAX;

  // Accumulate of beat b of cluster c in cycle FIRST_CYCLE + 4c + b + 3
  localparam int ACC_OFFSET = 3;

  // Sums left from power-up or from before a phase jump drain within two crossings
  localparam int FLUSH_CYCLES = 2 * CYCLES;

  int                              started;
  int                              settle;
  logic [         `AA_PHASE_W-1:0] phase_last;
  logic                            phase_jump;
  logic [NEURONS*LANES*PROD_W-1:0] product_model;
  logic [NEURONS*PARTS*PART_W-1:0] part_model;
  logic [       NEURONS*ACC_W-1:0] acc_model;
  logic                            weights_legal;
  logic                            acc_slot;
  int                              acc_beat;
  logic                            cluster_legal;
  logic                            cluster_legal_reg;
  logic [                     1:0] legal_pipe;
  logic [  NEURONS*`AA_BIAS_W-1:0] cluster_bias_reg;

  // Slot of a stage whose first cluster cycle is at the given offset
  function automatic int stage_slot(int offset);
    return ((int'(phase) - FIRST_CYCLE - offset) % CYCLES + 2 * CYCLES) % CYCLES;
  endfunction

  function automatic bit is_result_phase(int at_phase);
    for (int c = 0; c < CLUSTERS; c++) begin
      if (at_phase == (RESULT_CYCLE + STRIDE * c) % CYCLES) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Shape of the array
  initial begin
    if (LANES * BEATS != INPUTS || PARTS * PART_TERMS != LANES) begin
      $fatal(1, "MAC array of %0d inputs in %0d beats has no lane split", INPUTS, BEATS);
    end
    if (RESULT_CYCLE - FIRST_CYCLE < BEATS + 6 || BEATS * CLUSTERS > CYCLES ||
        NEURONS % (RESULT_CYCLE - FIRST_CYCLE - BEATS - 5) != 0) begin
      $fatal(1, "MAC array schedule %0d to %0d does not fit", FIRST_CYCLE, RESULT_CYCLE);
    end
  end

  // Hold the bound check off after power-up and after every phase jump
  assign phase_jump = int'(phase) != (int'(phase_last) + 1) % CYCLES;

  initial begin
    started = 0;
    settle  = FLUSH_CYCLES;
  end

  always @(posedge clk) begin
    if (started < FLUSH_CYCLES) started <= started + 1;
    phase_last <= phase;
    if (phase_jump) settle <= FLUSH_CYCLES;
    else if (settle != 0) settle <= settle - 1;
  end

  // Recompute every stage from the one before
  always_comb begin
    for (int j = 0; j < NEURONS; j++) begin
      for (int l = 0; l < LANES; l++) begin
        product_model[(j*LANES+l)*PROD_W+:PROD_W] =
            PROD_W'(int'($signed(weight_reg[(j*LANES+l)*`AA_WGT_W+:`AA_WGT_W])) *
                    int'($signed(input_reg[l*`AA_ACT_W+:`AA_ACT_W])));
      end
      for (int p = 0; p < PARTS; p++) begin
        int sum;
        sum = 0;
        for (int t = 0; t < PART_TERMS; t++) begin
          sum += int'($signed(product_reg[(j*LANES+p*PART_TERMS+t)*PROD_W+:PROD_W]));
        end
        part_model[(j*PARTS+p)*PART_W+:PART_W] = PART_W'(sum);
      end
    end
  end

  assign acc_beat = stage_slot(ACC_OFFSET) % BEATS;
  assign acc_slot = stage_slot(ACC_OFFSET) < BEATS * CLUSTERS;

  always_comb begin
    for (int j = 0; j < NEURONS; j++) begin
      int total;
      total = (BEATS == 1 || (acc_slot && acc_beat == 0)) ?
          int'($signed(bias[j*`AA_BIAS_W+:`AA_BIAS_W])) : int'($signed(acc_reg[j*ACC_W+:ACC_W]));
      for (int p = 0; p < PARTS; p++) begin
        total += int'($signed(part_reg[(j*PARTS+p)*PART_W+:PART_W]));
      end
      acc_model[j*ACC_W+:ACC_W] = ACC_W'(total);
    end
  end

  a_product :
  assert property (@(posedge clk) started >= 2 |-> product_reg == $past(product_model))
  else $error("MAC array products differ from the operands of the cycle before");

  a_part_sum :
  assert property (@(posedge clk) started >= 2 |-> part_reg == $past(part_model))
  else $error("MAC array part sums differ from the products of the cycle before");

  a_accumulate :
  assert property (@(posedge clk) started >= 2 |-> acc_reg == $past(acc_model))
  else $error("MAC array accumulators differ from the bias or sum and parts of the cycle before");

  // Track whether every weight of the cluster so far is legal
  always_comb begin
    weights_legal = 1'b1;
    for (int k = 0; k < NEURONS * LANES; k++) begin
      if (weight_reg[k*`AA_WGT_W+:`AA_WGT_W] == 8'h80) weights_legal = 1'b0;
    end
  end

  assign cluster_legal = legal_pipe[1] && (acc_beat == 0 || cluster_legal_reg);

  always @(posedge clk) begin
    legal_pipe <= {legal_pipe[0], weights_legal};
    if (acc_slot) begin
      cluster_legal_reg <= cluster_legal;
      if (acc_beat == 0) cluster_bias_reg <= bias;
    end
  end

  // Accumulators stay inside the bound of legal weights
  for (genvar j = 0; j < NEURONS; j++) begin : g_bound
    logic signed [     ACC_W-1:0] acc;
    logic signed [`AA_BIAS_W-1:0] start;
    int                           distance;
    int                           bound;

    assign acc = acc_model[j*ACC_W+:ACC_W];
    assign start = (acc_beat == 0) ? bias[j*`AA_BIAS_W+:`AA_BIAS_W] :
        cluster_bias_reg[j*`AA_BIAS_W+:`AA_BIAS_W];
    assign distance = (int'(acc) >= int'(start)) ? int'(acc) - int'(start) :
        int'(start) - int'(acc);
    assign bound = (acc_beat + 1) * BEAT_BOUND;

    a_acc_bound :
    assert property (@(posedge clk) disable iff (settle != 0)
        acc_slot && cluster_legal |-> distance <= bound)
    else
      $error(
          "MAC array neuron %0d accumulator %0d is %0d from its bias, bound %0d",
          j,
          acc,
          distance,
          bound
      );
  end

  // Results change only at the scheduled loads
  a_result_schedule :
  assert property (@(posedge clk) started >= 2 && $changed(
      {result, clipped}
  ) |-> is_result_phase(
      int'($past(phase))
  ))
  else $error("MAC array results changed after phase %0d", $past(phase));

  // ReLU keeps every result non-negative
  if (RELU != 0) begin : g_relu
    for (genvar j = 0; j < NEURONS; j++) begin : g_neuron
      a_relu :
      assert property (@(posedge clk) started >= FLUSH_CYCLES |-> !result[j*RESULT_W+RESULT_W-1])
      else $error("MAC array result %0d is negative", j);
    end
  end

endmodule

bind aa_mac_array aa_mac_array_chk #(
    .NEURONS     (NEURONS),
    .INPUTS      (INPUTS),
    .BEATS       (BEATS),
    .FIRST_CYCLE (FIRST_CYCLE),
    .RESULT_CYCLE(RESULT_CYCLE),
    .RESULT_W    (RESULT_W),
    .RELU        (RELU)
) u_mac_array_chk (
    .clk        (clk),
    .phase      (phase),
    .weight_reg (weight_reg),
    .input_reg  (input_reg),
    .product_reg(product_reg),
    .part_reg   (part_reg),
    .acc_reg    (acc_reg),
    .bias       (bias),
    .result     (result),
    .clipped    (clipped)
);
