// MAC array checker
`include "aa_defines.vh"

module aa_mac_array_chk #(
    parameter int NEURONS = 32,
    parameter int INPUTS = 24,
    parameter int BEATS = 4,
    parameter int NEURON_BEATS = 1,
    parameter int FIRST_CYCLE = 63,
    parameter int RESULT_CYCLE = 74,
    parameter int RESULT_W = 10,
    parameter int NARROW_W = RESULT_W,
    parameter logic [NEURONS-1:0] NARROW_NEURONS = '0,
    parameter int RELU = 1,
    // Derived from the array shape
    parameter int ROW_NEURONS = NEURONS / NEURON_BEATS,
    parameter int LANES = INPUTS / BEATS,
    parameter int PART_TERMS = (LANES > 8) ? 8 : LANES,
    parameter int PARTS = LANES / PART_TERMS,
    parameter int PROD_W = `AA_WGT_W + `AA_ACT_W,
    parameter int PART_W = PROD_W + $clog2(PART_TERMS)
) (
    input logic                                   clk,
    input logic [                            2:0] rst_tree,
    input logic [                `AA_PHASE_W-1:0] phase,
    input logic [ROW_NEURONS*LANES*`AA_WGT_W-1:0] weight_reg,
    input logic [            LANES*`AA_ACT_W-1:0] input_reg,
    input logic [   ROW_NEURONS*LANES*PROD_W-1:0] product_reg,
    input logic [   ROW_NEURONS*PARTS*PART_W-1:0] part_reg,
    input logic [      ROW_NEURONS*`AA_ACC_W-1:0] acc_reg,
    input logic [         NEURONS*`AA_BIAS_W-1:0] bias,
    input logic [         NEURONS*`AA_MULT_W-1:0] mult,
    input logic [        NEURONS*`AA_SHIFT_W-1:0] shift,
    input logic [           NEURONS*RESULT_W-1:0] result,
    input logic [                    NEURONS-1:0] clipped
);

  localparam int CYCLES = `AA_CYCLES;
  localparam int CLUSTERS = `AA_NUM_CLUS;
  localparam int STRIDE = `AA_CLUS_STRIDE;
  localparam int ACC_W = `AA_ACC_W;
  localparam int BIAS_W = `AA_BIAS_W;
  localparam int MULT_W = `AA_MULT_W;
  localparam int SHIFT_W = `AA_SHIFT_W;
  localparam int WEIGHT_MAX = 127;
  localparam int INPUT_MAX = 512;
  localparam int BEAT_BOUND = LANES * WEIGHT_MAX * INPUT_MAX;

  // Steps on the multipliers per cluster, the input beats of every neuron beat
  localparam int STEPS = BEATS * NEURON_BEATS;

  // Accumulate of step s of cluster c in cycle FIRST_CYCLE + 4c + s + 3, requantization from
  // the cycle after the last input beat
  localparam int ACC_OFFSET = 3;
  localparam int RQ_OFFSET = BEATS + ACC_OFFSET;
  localparam int RQ_DEPTH = 3;
  localparam int GROUPS = RESULT_CYCLE - FIRST_CYCLE - RQ_OFFSET - RQ_DEPTH + 1;
  localparam int ALL_GROUPS = GROUPS * NEURON_BEATS;
  localparam int RQ_LANES = NEURONS / ALL_GROUPS;
  localparam int RESULT_OFFSET = RESULT_CYCLE - FIRST_CYCLE;

  // Sums left from power-up, from before a phase jump or from before a reset of the selects
  // drain within two crossings
  localparam int FLUSH_CYCLES = 2 * CYCLES;

  int                                         started;
  int                                         settle;
  logic        [             `AA_PHASE_W-1:0] phase_last;
  logic                                       phase_jump;
  logic                                       selects_reset;
  logic                                       unsettled;
  logic        [ROW_NEURONS*LANES*PROD_W-1:0] product_model;
  logic        [ROW_NEURONS*PARTS*PART_W-1:0] part_model;
  logic        [       ROW_NEURONS*ACC_W-1:0] acc_model;
  logic                                       weights_legal;
  logic                                       acc_slot;
  int                                         acc_step;
  int                                         acc_beat;
  int                                         acc_neuron_beat;
  logic        [      ROW_NEURONS*BIAS_W-1:0] step_bias;
  logic                                       cluster_legal;
  logic                                       cluster_legal_reg;
  logic        [                         1:0] legal_pipe;
  logic        [      ROW_NEURONS*BIAS_W-1:0] cluster_bias_reg;

  // Operands of every requantization as the array read them, per cluster slot, the expected
  // results, and one bit per cluster for the cycles of each stage
  logic signed [                   ACC_W-1:0] acc_seen          [    CLUSTERS] [NEURONS];
  logic        [                  MULT_W-1:0] mult_seen         [    CLUSTERS] [NEURONS];
  logic        [                 SHIFT_W-1:0] shift_seen        [    CLUSTERS] [NEURONS];
  logic signed [                RESULT_W-1:0] expected          [     NEURONS];
  logic                                       expected_clip     [     NEURONS];
  logic        [                CLUSTERS-1:0] acc_read          [NEURON_BEATS];
  logic        [                CLUSTERS-1:0] mult_read         [  ALL_GROUPS];
  logic        [                CLUSTERS-1:0] result_load       [NEURON_BEATS];
  logic        [                CLUSTERS-1:0] compare           [NEURON_BEATS];

  // Slot of a stage whose first cluster cycle is at the given offset
  function automatic int stage_slot(int offset);
    return ((int'(phase) - FIRST_CYCLE - offset) % CYCLES + 2 * CYCLES) % CYCLES;
  endfunction

  // One bit per cluster whose stage at the given offset runs in this cycle
  function automatic logic [CLUSTERS-1:0] stage_clusters(int offset);
    int slot;
    slot = stage_slot(offset);
    stage_clusters = '0;
    if (slot % STRIDE == 0 && slot / STRIDE < CLUSTERS) stage_clusters[slot/STRIDE] = 1'b1;
  endfunction

  function automatic bit is_result_phase(int at_phase, int neuron_beat);
    for (int c = 0; c < CLUSTERS; c++) begin
      if (at_phase == (RESULT_CYCLE + neuron_beat + STRIDE * c) % CYCLES) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Requantize as the specification states it: acc x M, round half to even at S, saturate
  function automatic longint requantize(longint acc, int multiplier, int shift_by, int width,
                                        output bit clip);
    longint product;
    longint quotient;
    longint remainder;
    longint half;
    longint high;
    longint low;
    product = acc * longint'(multiplier);
    quotient = product >>> shift_by;
    remainder = product - (quotient <<< shift_by);
    half = (shift_by == 0) ? 0 : (longint'(1) <<< (shift_by - 1));
    if (shift_by != 0 && (remainder > half || (remainder == half && quotient[0]))) begin
      quotient++;
    end
    high = (longint'(1) <<< (width - 1)) - 1;
    low  = -(longint'(1) <<< (width - 1));
    clip = (quotient > high) || (quotient < low);
    if (quotient > high) return high;
    if (quotient < low) return low;
    return quotient;
  endfunction

  // Shape of the array
  initial begin
    if (LANES * BEATS != INPUTS || PARTS * PART_TERMS != LANES) begin
      $fatal(1, "MAC array of %0d inputs in %0d beats has no lane split", INPUTS, BEATS);
    end
    if (GROUPS < 1 || STEPS > STRIDE || NEURONS % (GROUPS * NEURON_BEATS) != 0 ||
        (NEURON_BEATS > 1 && (BEATS != 1 || GROUPS != 1))) begin
      $fatal(1, "MAC array schedule %0d to %0d does not fit", FIRST_CYCLE, RESULT_CYCLE);
    end
  end

  // Hold the bound, ReLU and requantization checks off after power-up, after every phase
  // jump and after a reset of two or more select copies
  assign phase_jump = int'(phase) != (int'(phase_last) + 1) % CYCLES;
  assign selects_reset = $countones(rst_tree) >= 2;
  assign unsettled = settle != 0 || phase_jump || selects_reset;

  initial begin
    started = 0;
    settle  = FLUSH_CYCLES;
  end

  always @(posedge clk) begin
    if (started < 2) started <= started + 1;
    phase_last <= phase;
    if (phase_jump || selects_reset) settle <= FLUSH_CYCLES;
    else if (settle != 0) settle <= settle - 1;
  end

  // Recompute every stage from the one before
  always_comb begin
    for (int j = 0; j < ROW_NEURONS; j++) begin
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

  assign acc_step = stage_slot(ACC_OFFSET) % STRIDE;
  assign acc_slot = stage_slot(ACC_OFFSET) < STRIDE * CLUSTERS && acc_step < STEPS;
  assign acc_beat = acc_step % BEATS;
  assign acc_neuron_beat = (acc_step < STEPS) ? acc_step / BEATS : 0;
  assign step_bias = bias[acc_neuron_beat*ROW_NEURONS*BIAS_W+:ROW_NEURONS*BIAS_W];

  always_comb begin
    for (int j = 0; j < ROW_NEURONS; j++) begin
      int total;
      total = (BEATS == 1 || (acc_slot && acc_beat == 0)) ?
          int'($signed(step_bias[j*BIAS_W+:BIAS_W])) : int'($signed(acc_reg[j*ACC_W+:ACC_W]));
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

  // The bias of a neuron beat is known only in its accumulate steps
  a_accumulate :
  assert property (@(posedge clk) started >= 2 && (NEURON_BEATS == 1 || ($past(
      acc_slot
  ) && !unsettled)) |-> acc_reg == $past(
      acc_model
  ))
  else $error("MAC array accumulators differ from the bias or sum and parts of the cycle before");

  // Track whether every weight of the cluster so far is legal
  always_comb begin
    weights_legal = 1'b1;
    for (int k = 0; k < ROW_NEURONS * LANES; k++) begin
      if (weight_reg[k*`AA_WGT_W+:`AA_WGT_W] == 8'h80) weights_legal = 1'b0;
    end
  end

  assign cluster_legal = legal_pipe[1] && (acc_beat == 0 || cluster_legal_reg);

  always @(posedge clk) begin
    legal_pipe <= {legal_pipe[0], weights_legal};
    if (acc_slot) begin
      cluster_legal_reg <= cluster_legal;
      if (acc_beat == 0) cluster_bias_reg <= step_bias;
    end
  end

  // Accumulators stay inside the bound of legal weights
  for (genvar j = 0; j < ROW_NEURONS; j++) begin : g_bound
    logic signed [ ACC_W-1:0] acc;
    logic signed [BIAS_W-1:0] start;
    int                       distance;
    int                       bound;

    assign acc = acc_model[j*ACC_W+:ACC_W];
    assign start = (acc_beat == 0) ? step_bias[j*BIAS_W+:BIAS_W] :
        cluster_bias_reg[j*BIAS_W+:BIAS_W];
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

  // Mark the cycles in which the array reads the operands of each requantization: the final
  // sums after the last input beat of the neuron beat, and the multiplier and shift one cycle
  // ahead of the group's turn in the lanes. The result of a neuron beat is loaded at the end of
  // its result cycle and compared in the next.
  always_comb begin
    for (int b = 0; b < NEURON_BEATS; b++) begin
      acc_read[b]    = stage_clusters(RQ_OFFSET + b);
      result_load[b] = stage_clusters(RESULT_OFFSET + b);
      compare[b]     = stage_clusters(RESULT_OFFSET + b + 1);
    end
    for (int g = 0; g < ALL_GROUPS; g++) mult_read[g] = stage_clusters(RQ_OFFSET + g - 1);
  end

  // Keep the operands per cluster slot, and requantize them when the array loads the result
  always @(posedge clk) begin
    for (int n = 0; n < NEURONS; n++) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (acc_read[n/ROW_NEURONS][c]) begin
          acc_seen[c][n] <= $signed(acc_reg[(n%ROW_NEURONS)*ACC_W+:ACC_W]);
        end
        if (mult_read[n/RQ_LANES][c]) begin
          mult_seen[c][n]  <= mult[n*MULT_W+:MULT_W];
          shift_seen[c][n] <= shift[n*SHIFT_W+:SHIFT_W];
        end
        if (result_load[n/ROW_NEURONS][c]) begin
          longint value;
          bit     clip;
          value = requantize(
            longint'(acc_seen[c][n]),
            int'(mult_seen[c][n]),
            int'(shift_seen[c][n]),
            NARROW_NEURONS[n] ? NARROW_W : RESULT_W,
            clip
          );
          if (RELU != 0 && value < 0) value = 0;
          expected[n] <= RESULT_W'(value);
          expected_clip[n] <= clip;
        end
      end
    end
  end

  // Results of each neuron beat change only at its scheduled loads
  for (genvar b = 0; b < NEURON_BEATS; b++) begin : g_schedule
    localparam int FIRST_BIT = b * ROW_NEURONS;

    a_result_schedule :
    assert property (@(posedge clk) started >= 2 && $changed(
        {result[FIRST_BIT*RESULT_W+:ROW_NEURONS*RESULT_W], clipped[FIRST_BIT+:ROW_NEURONS]}
    ) |-> is_result_phase(
        int'($past(phase)), b
    ))
    else $error("MAC array results of neuron beat %0d changed after phase %0d", b, $past(phase));
  end

  // Every result and clip equals the requantization of the operands that were read
  for (genvar n = 0; n < NEURONS; n++) begin : g_requant
    logic signed [RESULT_W-1:0] seen;

    assign seen = result[n*RESULT_W+:RESULT_W];

    a_requant :
    assert property (@(posedge clk) disable iff (unsettled)
        |compare[n/ROW_NEURONS] |-> seen == expected[n] && clipped[n] == expected_clip[n])
    else
      $error(
          "MAC array neuron %0d result %0d clip %b, expected %0d clip %b",
          n,
          int'(seen),
          clipped[n],
          int'(expected[n]),
          expected_clip[n]
      );
  end

  // ReLU keeps every result non-negative
  if (RELU != 0) begin : g_relu
    for (genvar j = 0; j < NEURONS; j++) begin : g_neuron
      a_relu :
      assert property (@(posedge clk) disable iff (settle != 0) !result[j*RESULT_W+RESULT_W-1])
      else $error("MAC array result %0d is negative", j);
    end
  end

endmodule

bind aa_mac_array aa_mac_array_chk #(
    .NEURONS       (NEURONS),
    .INPUTS        (INPUTS),
    .BEATS         (BEATS),
    .NEURON_BEATS  (NEURON_BEATS),
    .FIRST_CYCLE   (FIRST_CYCLE),
    .RESULT_CYCLE  (RESULT_CYCLE),
    .RESULT_W      (RESULT_W),
    .NARROW_W      (NARROW_W),
    .NARROW_NEURONS(NARROW_NEURONS),
    .RELU          (RELU)
) u_mac_array_chk (
    .clk        (clk),
    .rst_tree   (rst_tree),
    .phase      (phase),
    .weight_reg (weight_reg),
    .input_reg  (input_reg),
    .product_reg(product_reg),
    .part_reg   (part_reg),
    .acc_reg    (acc_reg),
    .bias       (bias),
    .mult       (mult),
    .shift      (shift),
    .result     (result),
    .clipped    (clipped)
);
