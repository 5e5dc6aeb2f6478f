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

  localparam integer CLUSTERS = `AA_NUM_CLUS;
  localparam integer STRIDE = `AA_CLUS_STRIDE;

  // Stop on buses that the neuron and input counts do not fill
  generate
    if (`AA_L1_IN * `AA_ACT_W != `AA_FEATS_W) begin : g_check_inputs
      aa_error_AA_L1_IN_differs_from_AA_FEATS_W u_error ();
    end else if ((`AA_L1W_W != `AA_L1_N * `AA_L1_IN * `AA_WGT_W) ||
                 (`AA_L1_ACTS_W != `AA_L1_N * `AA_ACT_W)) begin : g_check_widths
      aa_error_AA_L1W_W_or_AA_L1_ACTS_W_not_sized_by_AA_L1_N u_error ();
    end
  endgenerate

  wire    [  `AA_L1_N-1:0] clipped;
  wire    [  CLUSTERS-1:0] side_load;
  wire    [  CLUSTERS-1:0] out_load;
  reg     [  CLUSTERS-1:0] side_valid_reg;
  reg     [  CLUSTERS-1:0] side_sat_reg;
  reg                      l1_valid_reg;
  reg                      l1_sat_reg;
  reg     [`AA_FLAG_W-1:0] flags;

  integer                  cluster_index;

  // Multiply 6 features by 32 neurons per beat
  aa_mac_array #(
      .NEURONS     (`AA_L1_N),
      .INPUTS      (`AA_L1_IN),
      .BEATS       (`AA_BEATS),
      .SOURCES     (CLUSTERS),
      .FIRST_CYCLE (`AA_T_L1_BEAT0),
      .RESULT_CYCLE(`AA_T_L1),
      .RESULT_W    (`AA_ACT_W),
      .RELU        (1)
  ) u_array (
      .clk     (clk),
      .rst_tree(rst_tree),
      .phase   (phase),
      .inputs  (feat_x),
      .weight  (l1_weight),
      .bias    (l1_bias),
      .mult    (l1_mult),
      .shift   (l1_shift),
      .result  (l1_act),
      .clipped (clipped),
      .upset   (upset)
  );

  // Decode the first read and the result load of each cluster
  genvar cluster;
  generate
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin : g_cluster
      aa_mac_phase #(
          .FIRST(`AA_T_L1_BEAT0 + STRIDE * cluster),
          .COUNT(1)
      ) u_side_load (
          .phase(phase),
          .hit  (side_load[cluster])
      );

      aa_mac_phase #(
          .FIRST(`AA_T_L1 + STRIDE * cluster),
          .COUNT(1)
      ) u_out_load (
          .phase(phase),
          .hit  (out_load[cluster])
      );
    end
  endgenerate

  // Record slot valid and feature saturation at the first read
  always @(posedge clk) begin
    for (cluster_index = 0; cluster_index < CLUSTERS; cluster_index = cluster_index + 1) begin
      if (side_load[cluster_index]) begin
        side_valid_reg[cluster_index] <= feat_valid[cluster_index];
        side_sat_reg[cluster_index]   <= feat_sat[cluster_index];
      end
      if (out_load[cluster_index]) begin
        l1_valid_reg <= side_valid_reg[cluster_index];
        l1_sat_reg   <= side_sat_reg[cluster_index];
      end
    end
  end

  // Raise flags only for valid slots
  always @(*) begin
    flags                    = {`AA_FLAG_W{1'b0}};
    flags[`AA_FLAG_FEAT_SAT] = l1_valid_reg && l1_sat_reg;
    flags[`AA_FLAG_L1_SAT]   = l1_valid_reg && (|clipped);
  end

  assign l1_valid = l1_valid_reg;
  assign l1_flags = flags;

endmodule
