// Network layer two and head
`include "aa_defines.vh"

module aa_l23 (
    input  wire                              clk,
    input  wire [                       2:0] rst_tree,
    input  wire [           `AA_PHASE_W-1:0] phase,
    input  wire [         `AA_L1_ACTS_W-1:0] l1_act,
    input  wire                              l1_valid,
    input  wire [            `AA_FLAG_W-1:0] l1_flags,
    input  wire [             `AA_L2W_W-1:0] l2_weight,
    input  wire [   `AA_L2_N*`AA_BIAS_W-1:0] l2_bias,
    input  wire [   `AA_L2_N*`AA_MULT_W-1:0] l2_mult,
    input  wire [  `AA_L2_N*`AA_SHIFT_W-1:0] l2_shift,
    input  wire [              `AA_HW_W-1:0] head_weight,
    input  wire [ `AA_HEAD_N*`AA_BIAS_W-1:0] head_bias,
    input  wire [ `AA_HEAD_N*`AA_MULT_W-1:0] head_mult,
    input  wire [`AA_HEAD_N*`AA_SHIFT_W-1:0] head_shift,
    output wire [            `AA_CORR_W-1:0] l23_corr,
    output wire [            `AA_QUAL_W-1:0] l23_quality,
    output wire                              l23_valid,
    output wire [            `AA_FLAG_W-1:0] l23_flags,
    output wire                              upset
);

  // Schedule
  localparam integer PHASE_W = `AA_PHASE_W;
  localparam [PHASE_W-1:0] CYCLES = `AA_CYCLES;
  localparam [PHASE_W-1:0] LAST_PHASE = `AA_CYCLES - 1;
  localparam integer MUL_CYCLE = `AA_T_L2_BEAT0 % `AA_CYCLES;
  localparam [PHASE_W-1:0] MUL_PHASE = MUL_CYCLE[PHASE_W-1:0];
  localparam [PHASE_W-1:0] SLOTS = `AA_NUM_CLUS * `AA_BEATS;
  localparam integer BEAT_W = 2;
  localparam integer CLUSTER_W = 2;
  localparam integer LAST_BEAT_INDEX = `AA_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];

  // Layer two array shape
  localparam integer NEURONS = `AA_L2_N;
  localparam integer INPUTS = `AA_L2_IN;
  localparam integer LANES = `AA_L2_LANES;
  localparam integer ACT_W = `AA_ACT_W;
  localparam integer WGT_W = `AA_WGT_W;
  localparam integer ACC_W = `AA_ACC_W;
  localparam integer PROD_W = WGT_W + ACT_W;
  localparam integer PRODS_W = NEURONS * LANES * PROD_W;
  localparam integer BEAT_ACTS_W = LANES * ACT_W;

  // Layer two requantization groups
  localparam integer GROUPS = `AA_BEATS;
  localparam integer GROUP_N = NEURONS / GROUPS;
  localparam integer GROUP_ACC_W = GROUP_N * ACC_W;
  localparam integer GROUP_ACT_W = GROUP_N * ACT_W;
  localparam integer GROUP_MULT_W = GROUP_N * `AA_MULT_W;
  localparam integer GROUP_SHIFT_W = GROUP_N * `AA_SHIFT_W;
  localparam integer HOLD_W = (GROUPS - 1) * GROUP_ACC_W;
  localparam integer COLLECT_W = (GROUPS - 1) * GROUP_ACT_W;
  localparam integer RQ_DEPTH = 3;

  // Head shape
  localparam integer OUTPUTS = `AA_HEAD_N;
  localparam integer HEAD_IN = `AA_HEAD_IN;
  localparam integer HALVES = 2;
  localparam integer HALF_IN = HEAD_IN / HALVES;
  localparam integer HEAD_PRODS_W = OUTPUTS * HEAD_IN * PROD_W;
  localparam integer CORR_OUTPUT = 0;
  localparam integer QUAL_OUTPUT = 1;

  // Head steps after layer two is done, one bit per cycle
  localparam integer STEP_SUM = 1;
  localparam integer STEP_ACC = 2;
  localparam integer STEP_SIDE = 3;
  localparam integer STEP_OUT = 7;

  // Token fields carried beside the layer two lanes
  localparam integer TOKEN_ACTIVE = 0;
  localparam integer TOKEN_FIRST = 1;
  localparam integer TOKEN_LAST = 2;
  localparam integer TOKEN_CLUSTER = 3;
  localparam integer TOKEN_W = TOKEN_CLUSTER + CLUSTER_W;

  // Slot valid and flags travel together
  localparam integer SIDE_VALID = `AA_FLAG_W;
  localparam integer SIDE_W = `AA_FLAG_W + 1;

  wire    [             PHASE_W-1:0] phase_next;
  wire    [             PHASE_W-1:0] slot_next;
  reg                                mul_active_reg;
  reg     [              BEAT_W-1:0] mul_beat_reg;
  reg     [           CLUSTER_W-1:0] mul_cluster_reg;

  wire    [         BEAT_ACTS_W-1:0] beat_acts;
  wire    [             PRODS_W-1:0] product_next;
  reg     [             PRODS_W-1:0] product_reg;
  reg                                acc_active_reg;
  reg     [              BEAT_W-1:0] acc_beat_reg;
  reg     [           CLUSTER_W-1:0] acc_cluster_reg;

  wire    [       NEURONS*ACC_W-1:0] acc_next;
  reg     [       NEURONS*ACC_W-1:0] acc_reg;

  reg                                rq_first_reg;
  reg     [           CLUSTER_W-1:0] rq_cluster_reg;
  reg     [              GROUPS-2:0] rq_tail_reg;
  reg     [              HOLD_W-1:0] hold_reg;
  wire    [              GROUPS-1:0] rq_group;
  wire    [         GROUP_ACC_W-1:0] lane_acc;
  reg     [        GROUP_MULT_W-1:0] lane_mult;
  reg     [       GROUP_SHIFT_W-1:0] lane_shift;
  wire    [             TOKEN_W-1:0] token_in;
  reg     [    RQ_DEPTH*TOKEN_W-1:0] token_pipe_reg;
  wire    [             TOKEN_W-1:0] token_out;
  wire    [           CLUSTER_W-1:0] token_cluster;
  wire                               a2_load;

  wire    [         GROUP_ACT_W-1:0] lane_y;
  wire    [             GROUP_N-1:0] lane_clipped;
  wire    [         GROUP_ACT_W-1:0] lane_act;
  reg     [           COLLECT_W-1:0] collect_reg;
  reg                                collect_clip_reg;
  wire                               group_clip;
  reg     [       `AA_L2_ACTS_W-1:0] a2_reg;

  reg     [              SIDE_W-1:0] l2_side_reg       [0:`AA_NUM_CLUS-1];
  reg     [              SIDE_W-1:0] l2_side;
  reg     [              SIDE_W-1:0] head_side_reg;
  reg     [              SIDE_W-1:0] out_side_reg;

  reg     [              STEP_OUT:0] head_step_reg;
  wire    [        HEAD_PRODS_W-1:0] head_product_next;
  reg     [        HEAD_PRODS_W-1:0] head_product_reg;
  wire    [OUTPUTS*HALVES*ACC_W-1:0] head_half_next;
  reg     [OUTPUTS*HALVES*ACC_W-1:0] head_half_reg;
  wire    [       OUTPUTS*ACC_W-1:0] head_acc_next;
  reg     [       OUTPUTS*ACC_W-1:0] head_acc_reg;

  wire    [          `AA_CORR_W-1:0] corr;
  wire                               corr_clipped;
  wire    [          `AA_QUAL_W-1:0] quality;
  wire                               quality_clipped;
  reg     [          `AA_FLAG_W-1:0] out_flags;

  reg     [          `AA_CORR_W-1:0] l23_corr_reg;
  reg     [          `AA_QUAL_W-1:0] l23_quality_reg;
  reg                                l23_valid_reg;
  reg     [          `AA_FLAG_W-1:0] l23_flags_reg;

  integer                            group_index;
  integer                            cluster_index;

  // Decode the beat slot of the next cycle
  assign phase_next = (phase == LAST_PHASE) ? {PHASE_W{1'b0}} : phase + 1'b1;
  assign slot_next  = (phase_next >= MUL_PHASE) ? phase_next - MUL_PHASE :
                                                  phase_next + (CYCLES - MUL_PHASE);

  always @(posedge clk) begin
    mul_active_reg  <= (slot_next < SLOTS);
    mul_beat_reg    <= slot_next[BEAT_W-1:0];
    mul_cluster_reg <= slot_next[BEAT_W+:CLUSTER_W];
  end

  // Multiply 8 activations by 16 neurons
  assign beat_acts = l1_act[mul_beat_reg*BEAT_ACTS_W+:BEAT_ACTS_W];

  genvar neuron;
  genvar lane;
  genvar head_output;
  genvar half;
  generate
    for (neuron = 0; neuron < NEURONS; neuron = neuron + 1) begin : g_neuron
      wire [LANES*WGT_W-1:0] row;

      assign row = l2_weight[(neuron*INPUTS+mul_beat_reg*LANES)*WGT_W+:LANES*WGT_W];

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire signed [ WGT_W-1:0] weight;
        wire signed [ ACT_W-1:0] activation;
        wire signed [PROD_W-1:0] product;

        assign weight                                           = row[lane*WGT_W+:WGT_W];
        assign activation                                       = beat_acts[lane*ACT_W+:ACT_W];
        assign product                                          = weight * activation;
        assign product_next[(neuron*LANES+lane)*PROD_W+:PROD_W] = product;
      end
    end
  endgenerate

  always @(posedge clk) begin
    product_reg     <= product_next;
    acc_active_reg  <= mul_active_reg;
    acc_beat_reg    <= mul_beat_reg;
    acc_cluster_reg <= mul_cluster_reg;
  end

  // Accumulate the beat onto the bias or the running sum
  generate
    for (neuron = 0; neuron < NEURONS; neuron = neuron + 1) begin : g_acc
      reg signed [ACC_W-1:0] total;
      integer                term;

      always @(*) begin
        if (acc_beat_reg == {BEAT_W{1'b0}}) begin
          total = {
            {(ACC_W - `AA_BIAS_W) {l2_bias[neuron*`AA_BIAS_W+`AA_BIAS_W-1]}},
            l2_bias[neuron*`AA_BIAS_W+:`AA_BIAS_W]
          };
        end else begin
          total = acc_reg[neuron*ACC_W+:ACC_W];
        end
        for (term = 0; term < LANES; term = term + 1) begin
          total = total + {{(ACC_W - PROD_W) {product_reg[(neuron*LANES+term)*PROD_W+PROD_W-1]}},
                           product_reg[(neuron*LANES+term)*PROD_W+:PROD_W]};
        end
      end

      assign acc_next[neuron*ACC_W+:ACC_W] = total;
    end
  endgenerate

  always @(posedge clk) begin
    if (acc_active_reg) begin
      acc_reg <= acc_next;
    end
  end

  // Start requantization once the last beat is summed
  always @(posedge clk) begin
    rq_first_reg <= acc_active_reg && (acc_beat_reg == LAST_BEAT);
    rq_tail_reg  <= {rq_tail_reg[GROUPS-3:0], rq_first_reg};
    if (acc_active_reg && (acc_beat_reg == LAST_BEAT)) begin
      rq_cluster_reg <= acc_cluster_reg;
    end
  end

  // Park groups 1 to 3 while group 0 enters the lanes
  always @(posedge clk) begin
    if (rq_first_reg) begin
      hold_reg <= acc_reg[GROUP_ACC_W+:HOLD_W];
    end else begin
      hold_reg <= {{GROUP_ACC_W{1'b0}}, hold_reg[HOLD_W-1:GROUP_ACC_W]};
    end
  end

  assign rq_group = {rq_tail_reg, rq_first_reg};
  assign lane_acc = rq_first_reg ? acc_reg[0+:GROUP_ACC_W] : hold_reg[0+:GROUP_ACC_W];

  // Pick the group's multipliers and shifts
  always @(*) begin
    lane_mult  = {GROUP_MULT_W{1'b0}};
    lane_shift = {GROUP_SHIFT_W{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      lane_mult  = lane_mult | ({GROUP_MULT_W{rq_group[group_index]}} &
                                l2_mult[group_index*GROUP_MULT_W+:GROUP_MULT_W]);
      lane_shift = lane_shift | ({GROUP_SHIFT_W{rq_group[group_index]}} &
                                 l2_shift[group_index*GROUP_SHIFT_W+:GROUP_SHIFT_W]);
    end
  end

  generate
    for (lane = 0; lane < GROUP_N; lane = lane + 1) begin : g_requant
      aa_requant #(
          .OUT_W(ACT_W)
      ) u_requant (
          .clk    (clk),
          .acc    (lane_acc[lane*ACC_W+:ACC_W]),
          .mult   (lane_mult[lane*`AA_MULT_W+:`AA_MULT_W]),
          .shift  (lane_shift[lane*`AA_SHIFT_W+:`AA_SHIFT_W]),
          .y      (lane_y[lane*ACT_W+:ACT_W]),
          .clipped(lane_clipped[lane])
      );

      // Apply ReLU
      assign lane_act[lane*ACT_W+:ACT_W] = lane_y[lane*ACT_W+ACT_W-1] ? {ACT_W{1'b0}} :
                                                                         lane_y[lane*ACT_W+:ACT_W];
    end
  endgenerate

  // Follow the lanes with the group token
  assign token_in[TOKEN_ACTIVE] = |rq_group;
  assign token_in[TOKEN_FIRST] = rq_first_reg;
  assign token_in[TOKEN_LAST] = rq_tail_reg[GROUPS-2];
  assign token_in[TOKEN_CLUSTER+:CLUSTER_W] = rq_cluster_reg;

  always @(posedge clk) begin
    token_pipe_reg <= {token_pipe_reg[(RQ_DEPTH-1)*TOKEN_W-1:0], token_in};
  end

  assign token_out     = token_pipe_reg[(RQ_DEPTH-1)*TOKEN_W+:TOKEN_W];
  assign token_cluster = token_out[TOKEN_CLUSTER+:CLUSTER_W];
  assign group_clip    = |lane_clipped;
  assign a2_load       = token_out[TOKEN_ACTIVE] && token_out[TOKEN_LAST];

  // Record slot valid and layer one flags at beat 0
  always @(posedge clk) begin
    for (cluster_index = 0; cluster_index < `AA_NUM_CLUS; cluster_index = cluster_index + 1) begin
      if (mul_active_reg && (mul_beat_reg == {BEAT_W{1'b0}}) &&
          (mul_cluster_reg == cluster_index[CLUSTER_W-1:0])) begin
        l2_side_reg[cluster_index] <= {l1_valid, l1_flags};
      end
    end
  end

  always @(*) begin
    case (token_cluster)
      2'd0:    l2_side = l2_side_reg[0];
      2'd1:    l2_side = l2_side_reg[1];
      default: l2_side = l2_side_reg[2];
    endcase
  end

  // Collect groups 0 to 2, then load the activations with group 3
  always @(posedge clk) begin
    if (token_out[TOKEN_ACTIVE] && !token_out[TOKEN_LAST]) begin
      collect_reg      <= {lane_act, collect_reg[COLLECT_W-1:GROUP_ACT_W]};
      collect_clip_reg <= (collect_clip_reg && !token_out[TOKEN_FIRST]) || group_clip;
    end
  end

  always @(posedge clk) begin
    if (a2_load) begin
      a2_reg                         <= {lane_act, collect_reg};
      head_side_reg                  <= l2_side;
      head_side_reg[`AA_FLAG_L2_SAT] <= collect_clip_reg || group_clip;
    end
  end

  // Step the head through its cycles
  always @(posedge clk) begin
    head_step_reg <= {head_step_reg[STEP_OUT-1:0], a2_load};
  end

  // Multiply 16 activations by 2 outputs
  generate
    for (head_output = 0; head_output < OUTPUTS; head_output = head_output + 1) begin : g_head
      for (lane = 0; lane < HEAD_IN; lane = lane + 1) begin : g_lane
        wire signed [ WGT_W-1:0] weight;
        wire signed [ ACT_W-1:0] activation;
        wire signed [PROD_W-1:0] product;

        assign weight = head_weight[(head_output*HEAD_IN+lane)*WGT_W+:WGT_W];
        assign activation = a2_reg[lane*ACT_W+:ACT_W];
        assign product = weight * activation;
        assign head_product_next[(head_output*HEAD_IN+lane)*PROD_W+:PROD_W] = product;
      end
    end
  endgenerate

  always @(posedge clk) begin
    head_product_reg <= head_product_next;
  end

  // Sum each half of the head products
  generate
    for (head_output = 0; head_output < OUTPUTS; head_output = head_output + 1) begin : g_head_sum
      for (half = 0; half < HALVES; half = half + 1) begin : g_half
        reg signed [ACC_W-1:0] total;
        integer                term;

        always @(*) begin
          total = {ACC_W{1'b0}};
          for (term = half * HALF_IN; term < (half + 1) * HALF_IN; term = term + 1) begin
            total = total + {{(ACC_W - PROD_W) {head_product_reg[(head_output*HEAD_IN+term)*PROD_W+PROD_W-1]}},
                             head_product_reg[(head_output*HEAD_IN+term)*PROD_W+:PROD_W]};
          end
        end

        assign head_half_next[(head_output*HALVES+half)*ACC_W+:ACC_W] = total;
      end

      // Add the bias to both halves
      assign head_acc_next[head_output*ACC_W+:ACC_W] =
          {{(ACC_W - `AA_BIAS_W) {head_bias[head_output*`AA_BIAS_W+`AA_BIAS_W-1]}},
           head_bias[head_output*`AA_BIAS_W+:`AA_BIAS_W]} +
          head_half_reg[(head_output*HALVES)*ACC_W+:ACC_W] +
          head_half_reg[(head_output*HALVES+1)*ACC_W+:ACC_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (head_step_reg[STEP_SUM]) begin
      head_half_reg <= head_half_next;
    end
    if (head_step_reg[STEP_ACC]) begin
      head_acc_reg <= head_acc_next;
    end
  end

  // Requantize z and q, one cycle after the accumulate so the result lands on the output cycle
  aa_requant #(
      .OUT_W(`AA_CORR_W)
  ) u_requant_corr (
      .clk    (clk),
      .acc    (head_acc_reg[CORR_OUTPUT*ACC_W+:ACC_W]),
      .mult   (head_mult[CORR_OUTPUT*`AA_MULT_W+:`AA_MULT_W]),
      .shift  (head_shift[CORR_OUTPUT*`AA_SHIFT_W+:`AA_SHIFT_W]),
      .y      (corr),
      .clipped(corr_clipped)
  );

  aa_requant #(
      .OUT_W(`AA_QUAL_W)
  ) u_requant_quality (
      .clk    (clk),
      .acc    (head_acc_reg[QUAL_OUTPUT*ACC_W+:ACC_W]),
      .mult   (head_mult[QUAL_OUTPUT*`AA_MULT_W+:`AA_MULT_W]),
      .shift  (head_shift[QUAL_OUTPUT*`AA_SHIFT_W+:`AA_SHIFT_W]),
      .y      (quality),
      .clipped(quality_clipped)
  );

  // Carry slot valid and flags to the output cycle
  always @(posedge clk) begin
    if (head_step_reg[STEP_SIDE]) begin
      out_side_reg <= head_side_reg;
    end
  end

  // Raise flags only for valid slots
  always @(*) begin
    out_flags                     = out_side_reg[`AA_FLAG_W-1:0];
    out_flags[`AA_FLAG_HEAD_SAT]  = quality_clipped;
    out_flags[`AA_FLAG_EXP_CLAMP] = corr_clipped;
    out_flags                     = out_flags & {`AA_FLAG_W{out_side_reg[SIDE_VALID]}};
  end

  always @(posedge clk) begin
    if (head_step_reg[STEP_OUT]) begin
      l23_corr_reg    <= corr;
      l23_quality_reg <= quality;
      l23_valid_reg   <= out_side_reg[SIDE_VALID];
      l23_flags_reg   <= out_flags;
    end
  end

  assign l23_corr    = l23_corr_reg;
  assign l23_quality = l23_quality_reg;
  assign l23_valid   = l23_valid_reg;
  assign l23_flags   = l23_flags_reg;

  // No triplicated state yet
  assign upset = 1'b0;
  wire unused_rst_tree;
  assign unused_rst_tree = &{1'b0, rst_tree};

endmodule
