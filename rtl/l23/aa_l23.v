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
    output wire [             `AA_POS_W-1:0] l23_du,
    output wire [             `AA_POS_W-1:0] l23_dv,
    output wire                              l23_pos_clip,
    output wire                              upset
);

  localparam integer CORR_OUTPUT = `AA_HEAD_CORR;
  localparam integer QUAL_OUTPUT = `AA_HEAD_QUAL;
  localparam integer DU_OUTPUT = `AA_HEAD_DU;
  localparam integer DV_OUTPUT = `AA_HEAD_DV;
  localparam integer HEAD_RESULT_W = `AA_CORR_W;

  // Quality, du and dv saturate at the 10 bits of AA_QUAL_W and AA_POS_W, the log correction at 16
  localparam [`AA_HEAD_N-1:0] NARROW_OUTPUTS = (1 << QUAL_OUTPUT) | (1 << DU_OUTPUT) |
      (1 << DV_OUTPUT);

  // Slot valid and flags travel together
  localparam integer SIDE_VALID = `AA_FLAG_W;
  localparam integer SIDE_W = `AA_FLAG_W + 1;

  // Side stages, each loaded once per cluster and held for one cluster stride
  localparam integer SIDE_STAGES = 4;
  localparam integer SIDE_LAST_L1 = `AA_T_L2_BEAT0 + `AA_BEATS - 1;
  localparam integer SIDE_L2_SAT = 3;

  // Stop on buses that the neuron and input counts do not fill
  generate
    if (`AA_L2_IN * `AA_ACT_W != `AA_L1_ACTS_W) begin : g_check_inputs
      aa_error_AA_L2_IN_differs_from_AA_L1_ACTS_W u_error ();
    end else if (`AA_HEAD_IN != `AA_L2_N) begin : g_check_head
      aa_error_AA_HEAD_IN_differs_from_AA_L2_N u_error ();
    end else if ((`AA_L2W_W != `AA_L2_N * `AA_L2_IN * `AA_WGT_W) ||
                 (`AA_L2_ACTS_W != `AA_L2_N * `AA_ACT_W) ||
                 (`AA_HW_W != `AA_HEAD_N * `AA_HEAD_IN * `AA_WGT_W)) begin : g_check_widths
      aa_error_AA_L2W_W_AA_L2_ACTS_W_or_AA_HW_W_not_sized_by_the_counts u_error ();
    end
  endgenerate

  wire [           `AA_L2_ACTS_W-1:0] a2;
  wire [                `AA_L2_N-1:0] l2_clipped;
  wire [`AA_HEAD_N*HEAD_RESULT_W-1:0] head_result;
  wire [              `AA_HEAD_N-1:0] head_clipped;
  wire                                layer2_upset;
  wire                                head_upset;

  wire [             SIDE_STAGES-1:0] side_load;
  wire                                out_load;
  wire                                position_load;
  reg  [      SIDE_STAGES*SIDE_W-1:0] side_reg;
  reg  [                  SIDE_W-1:0] out_side_reg;
  reg                                 position_valid_reg;
  reg  [              `AA_FLAG_W-1:0] flags;

  // Multiply 8 activations by 16 neurons per beat
  aa_mac_array #(
      .NEURONS     (`AA_L2_N),
      .INPUTS      (`AA_L2_IN),
      .BEATS       (`AA_BEATS),
      .SOURCES     (1),
      .FIRST_CYCLE (`AA_T_L2_BEAT0),
      .RESULT_CYCLE(`AA_T_HEAD - 1),
      .RESULT_W    (`AA_ACT_W),
      .RELU        (1)
  ) u_layer2 (
      .clk     (clk),
      .rst_tree(rst_tree),
      .phase   (phase),
      .inputs  (l1_act),
      .weight  (l2_weight),
      .bias    (l2_bias),
      .mult    (l2_mult),
      .shift   (l2_shift),
      .result  (a2),
      .clipped (l2_clipped),
      .upset   (layer2_upset)
  );

  // Multiply 16 activations by 2 outputs per beat, z and q in beat 0, du and dv in beat 1
  aa_mac_array #(
      .NEURONS       (`AA_HEAD_N),
      .INPUTS        (`AA_HEAD_IN),
      .BEATS         (1),
      .NEURON_BEATS  (`AA_HEAD_BEATS),
      .SOURCES       (1),
      .FIRST_CYCLE   (`AA_T_HEAD),
      .RESULT_CYCLE  (`AA_T_L23),
      .RESULT_W      (HEAD_RESULT_W),
      .NARROW_W      (`AA_QUAL_W),
      .NARROW_NEURONS(NARROW_OUTPUTS),
      .RELU          (0)
  ) u_head (
      .clk     (clk),
      .rst_tree(rst_tree),
      .phase   (phase),
      .inputs  (a2),
      .weight  (head_weight),
      .bias    (head_bias),
      .mult    (head_mult),
      .shift   (head_shift),
      .result  (head_result),
      .clipped (head_clipped),
      .upset   (head_upset)
  );

  // Decode the side stage loads
  genvar stage;
  generate
    for (stage = 0; stage < SIDE_STAGES; stage = stage + 1) begin : g_side_load
      aa_mac_phase #(
          .FIRST(SIDE_LAST_L1 + `AA_CLUS_STRIDE * stage)
      ) u_load (
          .phase(phase),
          .hit  (side_load[stage])
      );
    end
  endgenerate

  aa_mac_phase #(
      .FIRST(`AA_T_L23)
  ) u_out_load (
      .phase(phase),
      .hit  (out_load)
  );

  aa_mac_phase #(
      .FIRST(`AA_T_L23_POS)
  ) u_position_load (
      .phase(phase),
      .hit  (position_load)
  );

  // Carry slot valid and flags beside the arrays, adding the layer two clip
  always @(posedge clk) begin
    if (side_load[0]) begin
      side_reg[0+:SIDE_W] <= {l1_valid, l1_flags};
    end
    if (side_load[1]) begin
      side_reg[SIDE_W+:SIDE_W] <= side_reg[0+:SIDE_W];
    end
    if (side_load[2]) begin
      side_reg[2*SIDE_W+:SIDE_W] <= side_reg[SIDE_W+:SIDE_W];
    end
    if (side_load[SIDE_L2_SAT]) begin
      side_reg[SIDE_L2_SAT*SIDE_W+:SIDE_W] <= side_reg[2*SIDE_W+:SIDE_W];
      side_reg[SIDE_L2_SAT*SIDE_W+`AA_FLAG_L2_SAT] <= |l2_clipped;
    end
    if (out_load) begin
      out_side_reg <= side_reg[SIDE_L2_SAT*SIDE_W+:SIDE_W];
    end
    // Keep the slot valid for du and dv, which stay one cycle after the next cluster's z and q
    if (position_load) begin
      position_valid_reg <= out_side_reg[SIDE_VALID];
    end
  end

  // Raise flags only for valid slots
  always @(*) begin
    flags                     = out_side_reg[`AA_FLAG_W-1:0];
    flags[`AA_FLAG_HEAD_SAT]  = head_clipped[QUAL_OUTPUT];
    flags[`AA_FLAG_EXP_CLAMP] = head_clipped[CORR_OUTPUT];
    flags                     = flags & {`AA_FLAG_W{out_side_reg[SIDE_VALID]}};
  end

  assign l23_corr = head_result[CORR_OUTPUT*HEAD_RESULT_W+:`AA_CORR_W];
  assign l23_quality = head_result[QUAL_OUTPUT*HEAD_RESULT_W+:`AA_QUAL_W];
  assign l23_valid = out_side_reg[SIDE_VALID];
  assign l23_flags = flags;

  // Raise the position clip only for valid slots
  assign l23_du = head_result[DU_OUTPUT*HEAD_RESULT_W+:`AA_POS_W];
  assign l23_dv = head_result[DV_OUTPUT*HEAD_RESULT_W+:`AA_POS_W];
  assign l23_pos_clip = position_valid_reg & (head_clipped[DU_OUTPUT] | head_clipped[DV_OUTPUT]);

  // Drop the sign extension of the narrow results
  wire unused_narrow;
  assign unused_narrow = &{
    1'b0,
    head_result[QUAL_OUTPUT*HEAD_RESULT_W+`AA_QUAL_W+:HEAD_RESULT_W-`AA_QUAL_W],
    head_result[DU_OUTPUT*HEAD_RESULT_W+`AA_POS_W+:HEAD_RESULT_W-`AA_POS_W],
    head_result[DV_OUTPUT*HEAD_RESULT_W+`AA_POS_W+:HEAD_RESULT_W-`AA_POS_W]
  };

  // Merge the copy disagreements of both select registers
  assign upset = layer2_upset | head_upset;

endmodule
