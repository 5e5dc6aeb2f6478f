// Multiply-accumulate array with requantization
`include "aa_defines.vh"

module aa_mac_array #(
    parameter integer NEURONS = `AA_L1_N,
    parameter integer INPUTS = `AA_L1_IN,
    parameter integer BEATS = `AA_BEATS,
    parameter integer NEURON_BEATS = 1,
    parameter integer SOURCES = 1,
    parameter integer FIRST_CYCLE = `AA_T_L1_BEAT0,
    parameter integer RESULT_CYCLE = `AA_T_L1,
    parameter integer RESULT_W = `AA_ACT_W,
    parameter integer NARROW_W = RESULT_W,
    parameter [NEURONS-1:0] NARROW_NEURONS = {NEURONS{1'b0}},
    parameter integer RELU = 1
) (
    input  wire                                clk,
    input  wire [                         2:0] rst_tree,
    input  wire [             `AA_PHASE_W-1:0] phase,
    input  wire [SOURCES*INPUTS*`AA_ACT_W-1:0] inputs,
    input  wire [NEURONS*INPUTS*`AA_WGT_W-1:0] weight,
    input  wire [      NEURONS*`AA_BIAS_W-1:0] bias,
    input  wire [      NEURONS*`AA_MULT_W-1:0] mult,
    input  wire [     NEURONS*`AA_SHIFT_W-1:0] shift,
    output wire [        NEURONS*RESULT_W-1:0] result,
    output wire [                 NEURONS-1:0] clipped,
    output wire                                upset
);

  localparam integer ACT_W = `AA_ACT_W;
  localparam integer WGT_W = `AA_WGT_W;
  localparam integer ACC_W = `AA_ACC_W;
  localparam integer BIAS_W = `AA_BIAS_W;
  localparam integer MULT_W = `AA_MULT_W;
  localparam integer SHIFT_W = `AA_SHIFT_W;
  localparam integer PROD_W = WGT_W + ACT_W;
  localparam integer STRIDE = `AA_CLUS_STRIDE;

  // Beat shape, products summed in parts of at most eight. The neuron beats take turns on
  // the same multipliers, each with all inputs in one step.
  localparam integer ROW_NEURONS = NEURONS / NEURON_BEATS;
  localparam integer STEPS = BEATS * NEURON_BEATS;
  localparam integer LANES = INPUTS / BEATS;
  localparam integer PART_TERMS = (LANES > 8) ? 8 : LANES;
  localparam integer PARTS = LANES / PART_TERMS;
  localparam integer PART_W = PROD_W + $clog2(PART_TERMS);
  localparam integer ROW_W = LANES * WGT_W;
  localparam integer SOURCE_W = INPUTS * ACT_W;
  localparam integer BEAT_IN_W = LANES * ACT_W;
  localparam integer PRODS_W = ROW_NEURONS * LANES * PROD_W;
  localparam integer PARTS_W = ROW_NEURONS * PARTS * PART_W;
  localparam integer ROW_ACC_W = ROW_NEURONS * ACC_W;
  localparam integer ROW_BIAS_W = ROW_NEURONS * BIAS_W;

  // Stage offsets from the first read of a cluster
  localparam integer ACC_OFFSET = 3;
  localparam integer RQ_OFFSET = BEATS + ACC_OFFSET;
  localparam integer RQ_DEPTH = 3;

  // Requantization groups of a neuron beat that fit before its result cycle. The groups of
  // all neuron beats pass the lanes one per cycle.
  localparam integer GROUPS = RESULT_CYCLE - FIRST_CYCLE - RQ_OFFSET - RQ_DEPTH + 1;
  localparam integer ALL_GROUPS = GROUPS * NEURON_BEATS;
  localparam integer RQ_LANES = NEURONS / ALL_GROUPS;
  localparam integer GROUP_ACC_W = RQ_LANES * ACC_W;
  localparam integer GROUP_MULT_W = RQ_LANES * MULT_W;
  localparam integer GROUP_SHIFT_W = RQ_LANES * SHIFT_W;
  localparam integer GROUP_RESULT_W = RQ_LANES * RESULT_W;

  // Stop on a shape that would leave inputs or neurons out. INPUTS and NEURONS come from
  // AA_L1_IN and AA_L1_N, AA_L2_IN and AA_L2_N, or AA_HEAD_IN and AA_HEAD_N.
  generate
    if ((BEATS < 1) || (INPUTS < BEATS) || (INPUTS % BEATS != 0)) begin : g_check_beats
      aa_error_AA_L1_IN_AA_L2_IN_or_AA_HEAD_IN_not_a_multiple_of_the_beats u_error ();
    end else if (LANES % PART_TERMS != 0) begin : g_check_parts
      aa_error_AA_L1_IN_AA_L2_IN_or_AA_HEAD_IN_gives_lanes_past_8_not_a_multiple_of_8 u_error ();
    end else if ((NEURON_BEATS < 1) || (NEURONS % NEURON_BEATS != 0) ||
                 ((NEURON_BEATS > 1) && ((BEATS != 1) || (GROUPS != 1)))) begin : g_check_split
      aa_error_AA_HEAD_N_not_split_into_AA_HEAD_BEATS_of_one_input_beat_and_group u_error ();
    end else if ((GROUPS < 1) || (NEURONS % ALL_GROUPS != 0)) begin : g_check_groups
      aa_error_AA_L1_N_AA_L2_N_or_AA_HEAD_N_not_a_multiple_of_the_requantization_groups u_error ();
    end
  endgenerate

  // Narrow results of a lane, one bit per group that passes it
  function [ALL_GROUPS-1:0] narrow_groups;
    input integer lane_number;
    integer g;
    begin
      for (g = 0; g < ALL_GROUPS; g = g + 1) begin
        narrow_groups[g] = NARROW_NEURONS[g*RQ_LANES+lane_number];
      end
    end
  endfunction

  // Count the lanes below the given one that saturate narrow for some groups only
  function integer mixed_lanes;
    input integer below;
    integer l;
    reg [ALL_GROUPS-1:0] groups;
    begin
      mixed_lanes = 0;
      for (l = 0; l < below; l = l + 1) begin
        groups = narrow_groups(l);
        if ((|groups) && !(&groups)) mixed_lanes = mixed_lanes + 1;
      end
    end
  endfunction

  // Registered selects, decoded one cycle ahead (FIRST + CYCLES - 1 is FIRST - 1 modulo a crossing)
  localparam integer AHEAD = `AA_CYCLES - 1;
  localparam integer SOURCE_SELECTS = (SOURCES > 1) ? SOURCES : 0;
  localparam integer GROUP_SELECTS = (GROUPS > 1) ? 1 : 0;
  localparam integer BIAS_SELECTS = (NEURON_BEATS > 1) ? NEURON_BEATS : 0;
  localparam integer NARROW_SELECTS = mixed_lanes(RQ_LANES);
  localparam integer SEL_STEP = 0;
  localparam integer SEL_SOURCE = STEPS;
  localparam integer SEL_GROUP = STEPS + SOURCE_SELECTS;
  localparam integer SEL_BIAS = SEL_GROUP + GROUP_SELECTS;
  localparam integer SEL_NARROW = SEL_BIAS + BIAS_SELECTS;
  localparam integer SELECT_W = SEL_NARROW + NARROW_SELECTS;

  wire    [         SELECT_W-1:0] select_next;
  wire    [         SELECT_W-1:0] select_reg;
  wire    [            STEPS-1:0] step_hit;
  wire    [          SOURCES-1:0] source_hit;
  wire    [         SOURCE_W-1:0] source_inputs;
  reg     [        BEAT_IN_W-1:0] input_next;
  reg     [ROW_NEURONS*ROW_W-1:0] weight_next;
  reg     [        BEAT_IN_W-1:0] input_reg;
  reg     [ROW_NEURONS*ROW_W-1:0] weight_reg;

  wire    [          PRODS_W-1:0] product_next;
  reg     [          PRODS_W-1:0] product_reg;
  wire    [          PARTS_W-1:0] part_next;
  reg     [          PARTS_W-1:0] part_reg;
  wire                            acc_first;
  wire    [       ROW_BIAS_W-1:0] row_bias;
  wire    [        ROW_ACC_W-1:0] acc_next;
  reg     [        ROW_ACC_W-1:0] acc_reg;

  wire    [       ALL_GROUPS-1:0] group_next;
  wire    [      GROUP_ACC_W-1:0] lane_acc;
  wire    [     GROUP_MULT_W-1:0] stage_mult_next;
  wire    [    GROUP_SHIFT_W-1:0] stage_shift_next;
  reg     [     GROUP_MULT_W-1:0] stage_mult_reg;
  reg     [    GROUP_SHIFT_W-1:0] stage_shift_reg;
  wire    [   GROUP_RESULT_W-1:0] lane_result;
  wire    [         RQ_LANES-1:0] lane_clipped;
  wire    [     NEURON_BEATS-1:0] result_load;
  reg     [ NEURONS*RESULT_W-1:0] result_reg;
  reg     [          NEURONS-1:0] clipped_reg;

  integer                         neuron_beat_index;
  integer                         beat_index;
  integer                         row_index;
  integer                         neuron_index;

  genvar step;
  genvar beat;
  genvar source;
  genvar neuron;
  genvar lane;
  genvar part;
  genvar group;

  // Decode the step and the source of the next cycle
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_beat_hit
      aa_mac_phase #(
          .FIRST(FIRST_CYCLE + step + AHEAD)
      ) u_beat (
          .phase(phase),
          .hit  (select_next[SEL_STEP+step])
      );
    end

    if (SOURCES == 1) begin : g_one_source
      assign source_hit = 1'b1;
    end else begin : g_sources
      for (source = 0; source < SOURCES; source = source + 1) begin : g_source_hit
        aa_mac_phase #(
            .FIRST(FIRST_CYCLE + STRIDE * source + AHEAD),
            .RUN  (STEPS),
            .COUNT(1)
        ) u_source (
            .phase(phase),
            .hit  (select_next[SEL_SOURCE+source])
        );
      end

      assign source_hit = select_reg[SEL_SOURCE+:SOURCES];
    end

    // Decode the requantization group of the next cycle
    for (group = 0; group < ALL_GROUPS; group = group + 1) begin : g_group_next
      aa_mac_phase #(
          .FIRST(FIRST_CYCLE + RQ_OFFSET + group + AHEAD)
      ) u_group (
          .phase(phase),
          .hit  (group_next[group])
      );
    end

    if (GROUPS > 1) begin : g_group_select
      assign select_next[SEL_GROUP] = group_next[0];
    end

    // Decode the neuron beat of the next accumulate
    if (NEURON_BEATS > 1) begin : g_bias_select
      for (beat = 0; beat < NEURON_BEATS; beat = beat + 1) begin : g_bias_hit
        aa_mac_phase #(
            .FIRST(FIRST_CYCLE + ACC_OFFSET + beat + AHEAD)
        ) u_bias (
            .phase(phase),
            .hit  (select_next[SEL_BIAS+beat])
        );
      end
    end
  endgenerate

  // Hold the selects in three copies, because they are control state. Registering them keeps the
  // phase decode out of the operand muxes ahead of the multipliers.
  aa_tmr_reg #(
      .WIDTH(SELECT_W)
  ) u_select_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (select_next),
      .q       (select_reg),
      .mismatch(upset)
  );

  assign step_hit = select_reg[SEL_STEP+:STEPS];

  // Select the source, then the step's inputs and weight rows
  aa_mac_pick #(
      .WIDTH(SOURCE_W),
      .WAYS (SOURCES)
  ) u_source_pick (
      .hit   (source_hit),
      .ways  (inputs),
      .picked(source_inputs)
  );

  always @(*) begin
    input_next  = {BEAT_IN_W{1'b0}};
    weight_next = {(ROW_NEURONS * ROW_W) {1'b0}};
    for (
        neuron_beat_index = 0;
        neuron_beat_index < NEURON_BEATS;
        neuron_beat_index = neuron_beat_index + 1
    ) begin
      for (beat_index = 0; beat_index < BEATS; beat_index = beat_index + 1) begin
        input_next = input_next |
            ({BEAT_IN_W{step_hit[neuron_beat_index*BEATS+beat_index]}} &
             source_inputs[beat_index*BEAT_IN_W+:BEAT_IN_W]);
        for (neuron_index = 0; neuron_index < ROW_NEURONS; neuron_index = neuron_index + 1) begin
          row_index = neuron_beat_index * ROW_NEURONS + neuron_index;
          weight_next[neuron_index*ROW_W+:ROW_W] = weight_next[neuron_index*ROW_W+:ROW_W] |
              ({ROW_W{step_hit[neuron_beat_index*BEATS+beat_index]}} &
               weight[(row_index*INPUTS+beat_index*LANES)*WGT_W+:ROW_W]);
        end
      end
    end
  end

  // Register the operands so that the selects stay out of the multiply stage. The
  // pipeline holds data only and has no reset, because every crossing reloads it.
  always @(posedge clk) begin
    input_reg  <= input_next;
    weight_reg <= weight_next;
  end

  // Multiply every lane
  generate
    for (neuron = 0; neuron < ROW_NEURONS; neuron = neuron + 1) begin : g_neuron
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire signed [ WGT_W-1:0] weight_operand;
        wire signed [ ACT_W-1:0] input_operand;
        wire signed [PROD_W-1:0] product;

        assign weight_operand = weight_reg[(neuron*LANES+lane)*WGT_W+:WGT_W];
        assign input_operand = input_reg[lane*ACT_W+:ACT_W];
        assign product = weight_operand * input_operand;
        assign product_next[(neuron*LANES+lane)*PROD_W+:PROD_W] = product;
      end
    end
  endgenerate

  always @(posedge clk) begin
    product_reg <= product_next;
  end

  // Sum the products of each part
  generate
    for (neuron = 0; neuron < ROW_NEURONS; neuron = neuron + 1) begin : g_part_neuron
      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        wire [PART_TERMS*PART_W-1:0] terms;

        for (lane = 0; lane < PART_TERMS; lane = lane + 1) begin : g_term
          localparam integer INDEX = neuron * LANES + part * PART_TERMS + lane;

          assign terms[lane*PART_W+:PART_W] = {
            {(PART_W - PROD_W) {product_reg[INDEX*PROD_W+PROD_W-1]}},
            product_reg[INDEX*PROD_W+:PROD_W]
          };
        end

        aa_mac_sum #(
            .TERMS(PART_TERMS),
            .WIDTH(PART_W)
        ) u_sum (
            .terms(terms),
            .sum  (part_next[(neuron*PARTS+part)*PART_W+:PART_W])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    part_reg <= part_next;
  end

  // Pick the biases of the neuron beat that accumulates
  generate
    if (NEURON_BEATS == 1) begin : g_one_row
      assign row_bias = bias;
    end else begin : g_rows
      aa_mac_pick #(
          .WIDTH(ROW_BIAS_W),
          .WAYS (NEURON_BEATS)
      ) u_bias_pick (
          .hit   (select_reg[SEL_BIAS+:NEURON_BEATS]),
          .ways  (bias),
          .picked(row_bias)
      );
    end
  endgenerate

  // Add the parts to the bias at beat 0 or to the running sum
  generate
    if (BEATS == 1) begin : g_single_beat
      assign acc_first = 1'b1;
    end else begin : g_beats
      aa_mac_phase #(
          .FIRST(FIRST_CYCLE + ACC_OFFSET)
      ) u_acc_first (
          .phase(phase),
          .hit  (acc_first)
      );
    end

    for (neuron = 0; neuron < ROW_NEURONS; neuron = neuron + 1) begin : g_acc
      wire [ACC_W-1:0] bias_wide;
      wire [ACC_W-1:0] base;
      wire [(PARTS+1)*ACC_W-1:0] terms;

      assign bias_wide = {
        {(ACC_W - BIAS_W) {row_bias[neuron*BIAS_W+BIAS_W-1]}}, row_bias[neuron*BIAS_W+:BIAS_W]
      };
      assign base = acc_first ? bias_wide : acc_reg[neuron*ACC_W+:ACC_W];
      assign terms[0+:ACC_W] = base;

      for (part = 0; part < PARTS; part = part + 1) begin : g_term
        localparam integer INDEX = neuron * PARTS + part;

        assign terms[(part+1)*ACC_W+:ACC_W] = {
          {(ACC_W - PART_W) {part_reg[INDEX*PART_W+PART_W-1]}}, part_reg[INDEX*PART_W+:PART_W]
        };
      end

      aa_mac_sum #(
          .TERMS(PARTS + 1),
          .WIDTH(ACC_W)
      ) u_sum (
          .terms(terms),
          .sum  (acc_next[neuron*ACC_W+:ACC_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    acc_reg <= acc_next;
  end

  // Feed one group of accumulators per cycle to the requantization lanes
  generate
    if (GROUPS == 1) begin : g_one_group
      assign lane_acc = acc_reg;
    end else begin : g_groups
      localparam integer PARKED_W = (GROUPS - 1) * GROUP_ACC_W;

      wire                   first_group;
      reg     [PARKED_W-1:0] parked_reg;
      integer                park_index;

      assign first_group = select_reg[SEL_GROUP];

      // Park the later groups while group 0 enters the lanes
      always @(posedge clk) begin
        if (first_group) begin
          parked_reg <= acc_reg[GROUP_ACC_W+:PARKED_W];
        end else begin
          for (park_index = 0; park_index < GROUPS - 2; park_index = park_index + 1) begin
            parked_reg[park_index*GROUP_ACC_W+:GROUP_ACC_W] <=
                parked_reg[(park_index+1)*GROUP_ACC_W+:GROUP_ACC_W];
          end
        end
      end

      assign lane_acc = first_group ? acc_reg[0+:GROUP_ACC_W] : parked_reg[0+:GROUP_ACC_W];
    end
  endgenerate

  // Stage the next group's multipliers and shifts, so that the section bus and its select
  // reach only a register in the cycle before the multiply
  aa_mac_pick #(
      .WIDTH(GROUP_MULT_W),
      .WAYS (ALL_GROUPS)
  ) u_mult_pick (
      .hit   (group_next),
      .ways  (mult),
      .picked(stage_mult_next)
  );

  aa_mac_pick #(
      .WIDTH(GROUP_SHIFT_W),
      .WAYS (ALL_GROUPS)
  ) u_shift_pick (
      .hit   (group_next),
      .ways  (shift),
      .picked(stage_shift_next)
  );

  always @(posedge clk) begin
    stage_mult_reg  <= stage_mult_next;
    stage_shift_reg <= stage_shift_next;
  end

  // Requantize, saturate and apply ReLU
  generate
    for (lane = 0; lane < RQ_LANES; lane = lane + 1) begin : g_requant
      localparam [ALL_GROUPS-1:0] NARROW_GROUPS = narrow_groups(lane);
      localparam integer LANE_W = (&NARROW_GROUPS) ? NARROW_W : RESULT_W;

      wire              lane_narrow;
      wire [LANE_W-1:0] lane_y;
      wire [LANE_W-1:0] lane_value;

      // Decode the rounding cycles of the narrow groups of a lane that also has full width
      // groups, and select the narrow range from the registered copy
      if ((|NARROW_GROUPS) && !(&NARROW_GROUPS)) begin : g_mixed
        localparam integer SELECT = SEL_NARROW + mixed_lanes(lane);

        wire [ALL_GROUPS-1:0] narrow_hit;

        for (group = 0; group < ALL_GROUPS; group = group + 1) begin : g_narrow
          if (NARROW_GROUPS[group]) begin : g_hit
            aa_mac_phase #(
                .FIRST(FIRST_CYCLE + RQ_OFFSET + RQ_DEPTH + group + AHEAD)
            ) u_narrow (
                .phase(phase),
                .hit  (narrow_hit[group])
            );
          end else begin : g_full
            assign narrow_hit[group] = 1'b0;
          end
        end

        assign select_next[SELECT] = |narrow_hit;
        assign lane_narrow = select_reg[SELECT];
      end else begin : g_fixed
        assign lane_narrow = 1'b0;
      end

      aa_requant #(
          .OUT_W   (LANE_W),
          .NARROW_W(NARROW_W)
      ) u_requant (
          .clk    (clk),
          .acc    (lane_acc[lane*ACC_W+:ACC_W]),
          .mult   (stage_mult_reg[lane*MULT_W+:MULT_W]),
          .shift  (stage_shift_reg[lane*SHIFT_W+:SHIFT_W]),
          .narrow (lane_narrow),
          .y      (lane_y),
          .clipped(lane_clipped[lane])
      );

      if (RELU != 0) begin : g_relu
        assign lane_value = lane_y[LANE_W-1] ? {LANE_W{1'b0}} : lane_y;
      end else begin : g_signed
        assign lane_value = lane_y;
      end

      if (LANE_W < RESULT_W) begin : g_extend
        assign lane_result[lane*RESULT_W+:RESULT_W] = {
          {(RESULT_W - LANE_W) {lane_value[LANE_W-1]}}, lane_value
        };
      end else begin : g_full
        assign lane_result[lane*RESULT_W+:RESULT_W] = lane_value;
      end
    end
  endgenerate

  // Collect the early groups and load the result of a neuron beat with its last one
  generate
    for (beat = 0; beat < NEURON_BEATS; beat = beat + 1) begin : g_result_load
      aa_mac_phase #(
          .FIRST(RESULT_CYCLE + beat)
      ) u_result_load (
          .phase(phase),
          .hit  (result_load[beat])
      );
    end

    if (GROUPS == 1) begin : g_direct
      integer load_index;

      always @(posedge clk) begin
        for (load_index = 0; load_index < NEURON_BEATS; load_index = load_index + 1) begin
          if (result_load[load_index]) begin
            result_reg[load_index*GROUP_RESULT_W+:GROUP_RESULT_W] <= lane_result;
            clipped_reg[load_index*RQ_LANES+:RQ_LANES]            <= lane_clipped;
          end
        end
      end
    end else begin : g_collect
      localparam integer COLLECT_W = (GROUPS - 1) * GROUP_RESULT_W;
      localparam integer COLLECT_CLIP_W = (GROUPS - 1) * RQ_LANES;

      wire                         collect_load;
      reg     [     COLLECT_W-1:0] collect_reg;
      reg     [COLLECT_CLIP_W-1:0] collect_clip_reg;
      integer                      collect_index;

      aa_mac_phase #(
          .FIRST(FIRST_CYCLE + RQ_OFFSET + RQ_DEPTH),
          .RUN  (GROUPS - 1)
      ) u_collect_load (
          .phase(phase),
          .hit  (collect_load)
      );

      always @(posedge clk) begin
        if (collect_load) begin
          for (
              collect_index = 0; collect_index < GROUPS - 2; collect_index = collect_index + 1
          ) begin
            collect_reg[collect_index*GROUP_RESULT_W+:GROUP_RESULT_W] <=
                collect_reg[(collect_index+1)*GROUP_RESULT_W+:GROUP_RESULT_W];
            collect_clip_reg[collect_index*RQ_LANES+:RQ_LANES] <=
                collect_clip_reg[(collect_index+1)*RQ_LANES+:RQ_LANES];
          end
          collect_reg[(GROUPS-2)*GROUP_RESULT_W+:GROUP_RESULT_W] <= lane_result;
          collect_clip_reg[(GROUPS-2)*RQ_LANES+:RQ_LANES]        <= lane_clipped;
        end
        if (result_load[0]) begin
          result_reg  <= {lane_result, collect_reg};
          clipped_reg <= {lane_clipped, collect_clip_reg};
        end
      end
    end
  endgenerate

  assign result  = result_reg;
  assign clipped = clipped_reg;

endmodule
