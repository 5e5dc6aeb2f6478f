// Network layer one
`include "aa_defines.vh"

module aa_l1 (
    input  wire                                clk,
    input  wire [                         2:0] rst_tree,
    input  wire [             `AA_PHASE_W-1:0] phase,
    input  wire [`AA_NUM_CLUS*`AA_FEATS_W-1:0] feat_x,
    input  wire [            `AA_NUM_CLUS-1:0] feat_valid,
    input  wire [            `AA_NUM_CLUS-1:0] feat_sat,
    input  wire [               `AA_L1W_W-1:0] l1_weight,
    input  wire [     `AA_L1_N*`AA_BIAS_W-1:0] l1_bias,
    input  wire [     `AA_L1_N*`AA_MULT_W-1:0] l1_mult,
    input  wire [    `AA_L1_N*`AA_SHIFT_W-1:0] l1_shift,
    output wire [           `AA_L1_ACTS_W-1:0] l1_act,
    output wire                                l1_valid,
    output wire [              `AA_FLAG_W-1:0] l1_flags,
    output wire                                upset
);

  // Schedule
  localparam integer PHASE_W = `AA_PHASE_W;
  localparam [PHASE_W-1:0] CYCLES = `AA_CYCLES;
  localparam [PHASE_W-1:0] LAST_PHASE = `AA_CYCLES - 1;
  localparam integer MUL_CYCLE = `AA_T_L1_BEAT0 % `AA_CYCLES;
  localparam [PHASE_W-1:0] MUL_PHASE = MUL_CYCLE[PHASE_W-1:0];
  localparam [PHASE_W-1:0] SLOTS = `AA_NUM_CLUS * `AA_BEATS;
  localparam integer BEAT_W = 2;
  localparam integer CLUSTER_W = 2;
  localparam integer LAST_BEAT_INDEX = `AA_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];

  // Array shape
  localparam integer NEURONS = `AA_L1_N;
  localparam integer INPUTS = `AA_L1_IN;
  localparam integer LANES = `AA_L1_LANES;
  localparam integer ACT_W = `AA_ACT_W;
  localparam integer WGT_W = `AA_WGT_W;
  localparam integer ACC_W = `AA_ACC_W;
  localparam integer PROD_W = WGT_W + ACT_W;
  localparam integer PRODS_W = NEURONS * LANES * PROD_W;
  localparam integer BEAT_FEATS_W = LANES * ACT_W;

  // Requantization groups, one per beat slot
  localparam integer GROUPS = `AA_BEATS;
  localparam integer GROUP_N = NEURONS / GROUPS;
  localparam integer GROUP_ACC_W = GROUP_N * ACC_W;
  localparam integer GROUP_ACT_W = GROUP_N * ACT_W;
  localparam integer GROUP_MULT_W = GROUP_N * `AA_MULT_W;
  localparam integer GROUP_SHIFT_W = GROUP_N * `AA_SHIFT_W;
  localparam integer HOLD_W = (GROUPS - 1) * GROUP_ACC_W;
  localparam integer COLLECT_W = (GROUPS - 1) * GROUP_ACT_W;
  localparam integer RQ_DEPTH = 3;

  // Token fields carried beside the requantization lanes
  localparam integer TOKEN_ACTIVE = 0;
  localparam integer TOKEN_FIRST = 1;
  localparam integer TOKEN_LAST = 2;
  localparam integer TOKEN_CLUSTER = 3;
  localparam integer TOKEN_W = TOKEN_CLUSTER + CLUSTER_W;

  wire    [         PHASE_W-1:0] phase_next;
  wire    [         PHASE_W-1:0] slot_next;
  reg                            mul_active_reg;
  reg     [          BEAT_W-1:0] mul_beat_reg;
  reg     [       CLUSTER_W-1:0] mul_cluster_reg;

  reg     [     `AA_FEATS_W-1:0] cluster_features;
  wire    [    BEAT_FEATS_W-1:0] beat_features;
  wire    [         PRODS_W-1:0] product_next;
  reg     [         PRODS_W-1:0] product_reg;
  reg                            acc_active_reg;
  reg     [          BEAT_W-1:0] acc_beat_reg;
  reg     [       CLUSTER_W-1:0] acc_cluster_reg;

  wire    [   NEURONS*ACC_W-1:0] acc_next;
  reg     [   NEURONS*ACC_W-1:0] acc_reg;

  reg                            rq_first_reg;
  reg     [       CLUSTER_W-1:0] rq_cluster_reg;
  reg     [          GROUPS-2:0] rq_tail_reg;
  reg     [          HOLD_W-1:0] hold_reg;
  wire    [          GROUPS-1:0] rq_group;
  wire    [     GROUP_ACC_W-1:0] lane_acc;
  reg     [    GROUP_MULT_W-1:0] lane_mult;
  reg     [   GROUP_SHIFT_W-1:0] lane_shift;
  wire    [         TOKEN_W-1:0] token_in;
  reg     [RQ_DEPTH*TOKEN_W-1:0] token_pipe_reg;
  wire    [         TOKEN_W-1:0] token_out;
  wire    [       CLUSTER_W-1:0] token_cluster;

  wire    [     GROUP_ACT_W-1:0] lane_y;
  wire    [         GROUP_N-1:0] lane_clipped;
  wire    [     GROUP_ACT_W-1:0] lane_act;
  reg     [       COLLECT_W-1:0] collect_reg;
  reg                            collect_clip_reg;
  wire                           group_clip;

  reg     [    `AA_NUM_CLUS-1:0] side_valid_reg;
  reg     [    `AA_NUM_CLUS-1:0] side_sat_reg;
  reg                            out_valid;
  reg                            out_sat;
  reg     [      `AA_FLAG_W-1:0] out_flags;
  reg     [   `AA_L1_ACTS_W-1:0] l1_act_reg;
  reg                            l1_valid_reg;
  reg     [      `AA_FLAG_W-1:0] l1_flags_reg;

  integer                        group_index;
  integer                        cluster_index;

  // Decode the beat slot of the next cycle
  assign phase_next = (phase == LAST_PHASE) ? {PHASE_W{1'b0}} : phase + 1'b1;
  assign slot_next  = (phase_next >= MUL_PHASE) ? phase_next - MUL_PHASE :
                                                  phase_next + (CYCLES - MUL_PHASE);

  always @(posedge clk) begin
    mul_active_reg  <= (slot_next < SLOTS);
    mul_beat_reg    <= slot_next[BEAT_W-1:0];
    mul_cluster_reg <= slot_next[BEAT_W+:CLUSTER_W];
  end

  // Select the beat's features
  always @(*) begin
    case (mul_cluster_reg)
      2'd0:    cluster_features = feat_x[0*`AA_FEATS_W+:`AA_FEATS_W];
      2'd1:    cluster_features = feat_x[1*`AA_FEATS_W+:`AA_FEATS_W];
      default: cluster_features = feat_x[2*`AA_FEATS_W+:`AA_FEATS_W];
    endcase
  end

  assign beat_features = cluster_features[mul_beat_reg*BEAT_FEATS_W+:BEAT_FEATS_W];

  // Multiply 6 inputs by 32 neurons
  genvar neuron;
  genvar lane;
  generate
    for (neuron = 0; neuron < NEURONS; neuron = neuron + 1) begin : g_neuron
      wire [LANES*WGT_W-1:0] row;

      assign row = l1_weight[(neuron*INPUTS+mul_beat_reg*LANES)*WGT_W+:LANES*WGT_W];

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire signed [ WGT_W-1:0] weight;
        wire signed [ ACT_W-1:0] feature;
        wire signed [PROD_W-1:0] product;

        assign weight = row[lane*WGT_W+:WGT_W];
        assign feature = beat_features[lane*ACT_W+:ACT_W];
        assign product = weight * feature;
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
            {(ACC_W - `AA_BIAS_W) {l1_bias[neuron*`AA_BIAS_W+`AA_BIAS_W-1]}},
            l1_bias[neuron*`AA_BIAS_W+:`AA_BIAS_W]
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
                                l1_mult[group_index*GROUP_MULT_W+:GROUP_MULT_W]);
      lane_shift = lane_shift | ({GROUP_SHIFT_W{rq_group[group_index]}} &
                                 l1_shift[group_index*GROUP_SHIFT_W+:GROUP_SHIFT_W]);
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

  // Record slot valid and feature saturation at beat 0
  always @(posedge clk) begin
    for (cluster_index = 0; cluster_index < `AA_NUM_CLUS; cluster_index = cluster_index + 1) begin
      if (mul_active_reg && (mul_beat_reg == {BEAT_W{1'b0}}) &&
          (mul_cluster_reg == cluster_index[CLUSTER_W-1:0])) begin
        side_valid_reg[cluster_index] <= feat_valid[cluster_index];
        side_sat_reg[cluster_index]   <= feat_sat[cluster_index];
      end
    end
  end

  always @(*) begin
    case (token_cluster)
      2'd0: begin
        out_valid = side_valid_reg[0];
        out_sat   = side_sat_reg[0];
      end
      2'd1: begin
        out_valid = side_valid_reg[1];
        out_sat   = side_sat_reg[1];
      end
      default: begin
        out_valid = side_valid_reg[2];
        out_sat   = side_sat_reg[2];
      end
    endcase
  end

  // Raise flags only for valid slots
  always @(*) begin
    out_flags                    = {`AA_FLAG_W{1'b0}};
    out_flags[`AA_FLAG_FEAT_SAT] = out_valid && out_sat;
    out_flags[`AA_FLAG_L1_SAT]   = out_valid && (collect_clip_reg || group_clip);
  end

  // Collect groups 0 to 2, then load the output with group 3
  always @(posedge clk) begin
    if (token_out[TOKEN_ACTIVE] && !token_out[TOKEN_LAST]) begin
      collect_reg      <= {lane_act, collect_reg[COLLECT_W-1:GROUP_ACT_W]};
      collect_clip_reg <= (collect_clip_reg && !token_out[TOKEN_FIRST]) || group_clip;
    end
  end

  always @(posedge clk) begin
    if (token_out[TOKEN_ACTIVE] && token_out[TOKEN_LAST]) begin
      l1_act_reg   <= {lane_act, collect_reg};
      l1_valid_reg <= out_valid;
      l1_flags_reg <= out_flags;
    end
  end

  assign l1_act = l1_act_reg;
  assign l1_valid = l1_valid_reg;
  assign l1_flags = l1_flags_reg;

  // No triplicated state yet
  assign upset = 1'b0;
  wire unused_rst_tree;
  assign unused_rst_tree = &{1'b0, rst_tree};

endmodule
