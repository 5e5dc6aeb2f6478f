// Feature extraction
`include "aa_defines.vh"

// Layout sizes, every cluster slot and feature in the default build
`ifndef AA_FEAT_CLUSTERS
`define AA_FEAT_CLUSTERS `AA_NUM_CLUS
`endif
`ifndef AA_FEAT_KEPT
`define AA_FEAT_KEPT ((1 << `AA_NUM_FEAT) - 1)
`endif

module aa_feat #(
    parameter integer CLUSTERS      = `AA_FEAT_CLUSTERS,
    parameter integer KEPT_FEATURES = `AA_FEAT_KEPT
) (
    input  wire                                      clk,
    input  wire [                               2:0] rst_tree,
    input  wire [                   `AA_PHASE_W-1:0] phase,
    input  wire [      `AA_NUM_CLUS*`AA_RINGS_W-1:0] clus_ring,
    input  wire [                  `AA_NUM_CLUS-1:0] clus_valid,
    input  wire [   `AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] clus_seed_idx,
    input  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum,
    input  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r0,
    input  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r1,
    input  wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r2,
    input  wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt,
    input  wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r1,
    input  wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r2,
    input  wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_sat,
    input  wire [                  `AA_NUM_CLUS-1:0] clus_link_err,
    input  wire [                     `AA_SUM_W-1:0] clus_unclustered,
    input  wire [                     `AA_SUM_W-1:0] clus_total,
    input  wire [                      `AA_ES_W-1:0] clus_energy,
    input  wire [                      `AA_BC_W-1:0] clus_bc,
    input  wire [                     `AA_XST_W-1:0] clus_status,
    input  wire [`AA_NUM_FEAT*`AA_FEAT_OFFSET_W-1:0] feat_offset,
    input  wire [ `AA_NUM_FEAT*`AA_FEAT_SCALE_W-1:0] feat_scale,
    input  wire [      `AA_NUM_FEAT*`AA_SHIFT_W-1:0] feat_shift,
    output wire [      `AA_NUM_CLUS*`AA_FEATS_W-1:0] feat_x,
    output wire [                  `AA_NUM_CLUS-1:0] feat_valid,
    output wire [                  `AA_NUM_CLUS-1:0] feat_sat,
    output wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] sb_energy,
    output wire [       `AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_u,
    output wire [       `AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_v,
    output wire [                  `AA_NUM_CLUS-1:0] sb_link_err,
    output wire [                      `AA_BC_W-1:0] sb_bc,
    output wire [                     `AA_XST_W-1:0] sb_status,
    output wire                                      upset
);

  `include "aa_grid.vh"

  // Widths
  localparam integer NC = `AA_NUM_CLUS;
  localparam integer NF = `AA_NUM_FEAT;
  localparam integer RAW_W = `AA_RAW_FEAT_W;
  localparam integer POS_W = 5;
  localparam integer LOG_W = 9;
  localparam integer FIRST_W = `AA_E_W + 9;
  localparam integer SECOND_W = `AA_E_W + 12;
  localparam integer MEAN_W = 9;
  localparam integer COORD_W = `AA_COORD_W;
  localparam integer RANK_W = 2;
  localparam integer LOGS_PER_CLUS = 4;
  localparam integer COUNTS_PER_CLUS = 4;
  localparam integer MEAN_FRAC = 6;
  localparam integer TABLE_CELLS = 64;

  // Feature indices
  localparam integer F_LOG_E = 0;
  localparam integer F_LOG_SEED = 1;
  localparam integer F_LOG_RING1 = 2;
  localparam integer F_LOG_RING2 = 3;
  localparam integer F_U_MEAN = 4;
  localparam integer F_V_MEAN = 5;
  localparam integer F_VAR_U = 6;
  localparam integer F_VAR_V = 7;
  localparam integer F_COV_UV = 8;
  localparam integer F_FRAC_SEED = 9;
  localparam integer F_FRAC_RING1 = 10;
  localparam integer F_FRAC_RING2 = 11;
  localparam integer F_N_CELLS = 12;
  localparam integer F_N_RING1 = 13;
  localparam integer F_N_RING2 = 14;
  localparam integer F_SEED_U = 15;
  localparam integer F_SEED_V = 16;
  localparam integer F_RANK = 17;
  localparam integer F_N_SEEDS = 18;
  localparam integer F_OVERFLOW = 19;
  localparam integer F_LINK_ERROR = 20;
  localparam integer F_LOG_TOTAL = 21;
  localparam integer F_LOG_UNCLUSTERED = 22;
  localparam integer F_N_SATURATED = 23;

  // Cycles at whose end cluster 0 of a crossing is registered, cluster c c cycles later. The
  // reciprocal and the moments take ten stages, the ratios three, the shape subtraction two and
  // the standardization four. The capture uses the last cycle in which aa_clus holds the crossing.
  localparam integer C_FRONT = `AA_T_CLUS + 1;
  localparam integer C_OPERAND = C_FRONT + 9;
  localparam integer C_STD = C_OPERAND + 6;
  localparam integer C_SLOT = C_STD + 4;
  localparam integer C_CAPTURE = `AA_T_CLUS + `AA_CYCLES;
  localparam integer C_OUTPUT = `AA_T_FEAT;

  localparam integer P_FRONT = C_FRONT % `AA_CYCLES;
  localparam integer P_STD = C_STD % `AA_CYCLES;
  localparam integer P_SLOT = C_SLOT % `AA_CYCLES;
  localparam integer P_CAPTURE = C_CAPTURE % `AA_CYCLES;
  localparam integer P_OUTPUT = C_OUTPUT % `AA_CYCLES;
  localparam [`AA_PHASE_W-1:0] CYCLES = `AA_CYCLES;
  localparam [1:0] NO_CLUSTER = 2'd3;

  // Moment sums read by the kept features: SU, SV, SUU, SVV and SUV from bit 0
  localparam [4:0] MOMENT_SUMS = {
    KEPT_FEATURES[F_COV_UV],
    KEPT_FEATURES[F_VAR_V],
    KEPT_FEATURES[F_VAR_U],
    KEPT_FEATURES[F_V_MEAN] | KEPT_FEATURES[F_VAR_V] | KEPT_FEATURES[F_COV_UV],
    KEPT_FEATURES[F_U_MEAN] | KEPT_FEATURES[F_VAR_U] | KEPT_FEATURES[F_COV_UV]
  };

  // Slots past CLUSTERS are never scheduled and are captured as empty
  localparam integer SLOT_MASK = (1 << CLUSTERS) - 1;
  localparam [NC-1:0] CLUSTER_SLOTS = SLOT_MASK[NC-1:0];

  // Stop on a layout size that leaves a port unread or a slot unscheduled
  generate
    if (MOMENT_SUMS == 5'd0) begin : g_check_moments
      aa_error_AA_FEAT_KEPT_keeps_none_of_features_4_to_8 u_error ();
    end else if ((KEPT_FEATURES >> NF) != 0) begin : g_check_kept
      aa_error_AA_FEAT_KEPT_has_bits_above_AA_NUM_FEAT u_error ();
    end else if ((CLUSTERS < 1) || (CLUSTERS > NC)) begin : g_check_clusters
      aa_error_AA_FEAT_CLUSTERS_outside_1_to_AA_NUM_CLUS u_error ();
    end else if (`AA_NUM_CELLS > TABLE_CELLS) begin : g_check_cells
      aa_error_AA_NUM_CELLS_above_64_in_aa_feat u_error ();
    end else if (NF * `AA_ACT_W != `AA_FEATS_W) begin : g_check_features
      aa_error_AA_NUM_FEAT_differs_from_AA_FEATS_W u_error ();
    end else if ((`AA_ES_W != `AA_NUM_CELLS * `AA_E_W) ||
                 (`AA_RINGS_W != `AA_NUM_CELLS * `AA_RING_W)) begin : g_check_widths
      aa_error_AA_ES_W_or_AA_RINGS_W_not_sized_by_AA_NUM_CELLS_in_aa_feat u_error ();
    end
  endgenerate

`ifdef AA_NO_SHAPE
  localparam integer SHAPE_REMOVED = 1;
`else
  localparam integer SHAPE_REMOVED = 0;
`endif

  // Cluster handled by a stage in the current cycle
  function automatic [1:0] stage_cluster;
    input [`AA_PHASE_W-1:0] phase_now;
    input [`AA_PHASE_W-1:0] first_phase;
    integer c;
    reg [`AA_PHASE_W-1:0] target;
    begin
      stage_cluster = NO_CLUSTER;
      for (c = 0; c < CLUSTERS; c = c + 1) begin
        target = first_phase + c[`AA_PHASE_W-1:0];
        if (target >= CYCLES) begin
          target = target - CYCLES;
        end
        if (phase_now == target) begin
          stage_cluster = c[1:0];
        end
      end
    end
  endfunction

  wire [1:0] front_cluster;
  wire [1:0] std_cluster;
  wire [1:0] slot_cluster;
  wire       capture_load;
  wire       output_load;

  assign front_cluster = stage_cluster(phase, P_FRONT[`AA_PHASE_W-1:0]);
  assign std_cluster   = stage_cluster(phase, P_STD[`AA_PHASE_W-1:0]);
  assign slot_cluster  = stage_cluster(phase, P_SLOT[`AA_PHASE_W-1:0]);
  assign capture_load  = (phase == P_CAPTURE[`AA_PHASE_W-1:0]);
  assign output_load   = (phase == P_OUTPUT[`AA_PHASE_W-1:0]);

  // Select the cluster entering the pipeline
  reg  [`AA_RINGS_W-1:0] front_ring;
  reg  [  `AA_SUM_W-1:0] front_energy;
  wire [   `AA_ES_W-1:0] owned_energy;
  reg  [   `AA_ES_W-1:0] owned_energy_reg;

  always @(*) begin
    case (front_cluster)
      2'd0: begin
        front_ring   = clus_ring[0+:`AA_RINGS_W];
        front_energy = clus_sum[0+:`AA_SUM_W];
      end
      2'd1: begin
        front_ring   = clus_ring[`AA_RINGS_W+:`AA_RINGS_W];
        front_energy = clus_sum[`AA_SUM_W+:`AA_SUM_W];
      end
      2'd2: begin
        front_ring   = clus_ring[2*`AA_RINGS_W+:`AA_RINGS_W];
        front_energy = clus_sum[2*`AA_SUM_W+:`AA_SUM_W];
      end
      default: begin
        front_ring   = {`AA_RINGS_W{1'b0}};
        front_energy = {`AA_SUM_W{1'b0}};
      end
    endcase
  end

  genvar i;
  genvar c;
  generate
    for (i = 0; i < `AA_NUM_CELLS; i = i + 1) begin : g_owned
      assign owned_energy[`AA_E_W*i+:`AA_E_W] =
          (front_ring[`AA_RING_W*i+:`AA_RING_W] != `AA_RING_NONE) ?
          clus_energy[`AA_E_W*i+:`AA_E_W] : {`AA_E_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    owned_energy_reg <= owned_energy;
  end

  // Reciprocal and moments
  wire [`AA_RECIP_W-1:0] recip;
  wire [      POS_W-1:0] lead;
  wire [    FIRST_W-1:0] sum_u;
  wire [    FIRST_W-1:0] sum_v;
  wire [   SECOND_W-1:0] sum_uu;
  wire [   SECOND_W-1:0] sum_vv;
  wire [   SECOND_W-1:0] sum_uv;

  aa_feat_recip #(
      .POS_W(POS_W)
  ) u_recip (
      .clk   (clk),
      .energy(front_energy),
      .recip (recip),
      .lead  (lead)
  );

  aa_feat_moments #(
      .KEPT_SUMS(MOMENT_SUMS)
  ) u_moments (
      .clk   (clk),
      .energy(owned_energy_reg),
      .sum_u (sum_u),
      .sum_v (sum_v),
      .sum_uu(sum_uu),
      .sum_vv(sum_vv),
      .sum_uv(sum_uv)
  );

  // Centroid
  wire [MEAN_W-1:0] mean_u;
  wire [MEAN_W-1:0] mean_v;
  reg  [MEAN_W-1:0] mean_u_q1_reg;
  reg  [MEAN_W-1:0] mean_v_q1_reg;
  reg  [MEAN_W-1:0] mean_u_q2_reg;
  reg  [MEAN_W-1:0] mean_v_q2_reg;

  aa_feat_ratio #(
      .A_W  (FIRST_W),
      .FRAC (MEAN_FRAC),
      .OUT_W(MEAN_W),
      .POS_W(POS_W)
  ) u_ratio_u (
      .clk    (clk),
      .operand(sum_u),
      .recip  (recip),
      .lead   (lead),
      .ratio  (mean_u)
  );

  aa_feat_ratio #(
      .A_W  (FIRST_W),
      .FRAC (MEAN_FRAC),
      .OUT_W(MEAN_W),
      .POS_W(POS_W)
  ) u_ratio_v (
      .clk    (clk),
      .operand(sum_v),
      .recip  (recip),
      .lead   (lead),
      .ratio  (mean_v)
  );

  always @(posedge clk) begin
    mean_u_q1_reg <= mean_u;
    mean_v_q1_reg <= mean_v;
    mean_u_q2_reg <= mean_u_q1_reg;
    mean_v_q2_reg <= mean_v_q1_reg;
  end

  // Shape features
  wire [RAW_W-1:0] var_u_raw;
  wire [RAW_W-1:0] var_v_raw;
  wire [RAW_W-1:0] cov_uv_raw;
  wire [RAW_W-1:0] frac_seed_raw;
  wire [RAW_W-1:0] frac_ring1_raw;
  wire [RAW_W-1:0] frac_ring2_raw;

`ifdef AA_NO_SHAPE
  wire unused_shape_moments;

  assign unused_shape_moments = ^{sum_uu, sum_vv, sum_uv, clus_sum_r0, clus_sum_r1, clus_sum_r2};
  assign var_u_raw            = {RAW_W{1'b0}};
  assign var_v_raw            = {RAW_W{1'b0}};
  assign cov_uv_raw           = {RAW_W{1'b0}};
  assign frac_seed_raw        = {RAW_W{1'b0}};
  assign frac_ring1_raw       = {RAW_W{1'b0}};
  assign frac_ring2_raw       = {RAW_W{1'b0}};
`else
  localparam integer P_OPERAND = C_OPERAND % `AA_CYCLES;

  wire [1:0] operand_cluster;

  assign operand_cluster = stage_cluster(phase, P_OPERAND[`AA_PHASE_W-1:0]);

  aa_feat_shape #(
      .POS_W(POS_W)
  ) u_shape (
      .clk            (clk),
      .operand_cluster(operand_cluster),
      .clus_sum_r0    (clus_sum_r0),
      .clus_sum_r1    (clus_sum_r1),
      .clus_sum_r2    (clus_sum_r2),
      .sum_uu         (sum_uu),
      .sum_vv         (sum_vv),
      .sum_uv         (sum_uv),
      .recip          (recip),
      .lead           (lead),
      .mean_u         (mean_u),
      .mean_v         (mean_v),
      .var_u          (var_u_raw),
      .var_v          (var_v_raw),
      .cov_uv         (cov_uv_raw),
      .frac_seed      (frac_seed_raw),
      .frac_ring1     (frac_ring1_raw),
      .frac_ring2     (frac_ring2_raw)
  );
`endif

  // Seed coordinate tables
  wire [TABLE_CELLS*COORD_W-1:0] cell_u_table;
  wire [TABLE_CELLS*COORD_W-1:0] cell_v_table;

  generate
    for (i = 0; i < TABLE_CELLS; i = i + 1) begin : g_table
      localparam integer CELL_U = (i < `AA_NUM_CELLS) ? aa_cell_u(i) : 0;
      localparam integer CELL_V = (i < `AA_NUM_CELLS) ? aa_cell_v(i) : 0;

      assign cell_u_table[COORD_W*i+:COORD_W] = CELL_U[COORD_W-1:0];
      assign cell_v_table[COORD_W*i+:COORD_W] = CELL_V[COORD_W-1:0];
    end
  endgenerate

  // Capture the per-cluster inputs before aa_clus moves on
  wire [NC*LOGS_PER_CLUS*LOG_W-1:0] log_in;
  wire [LOG_W-1:0] log_total_in;
  wire [LOG_W-1:0] log_unclustered_in;

  reg [NC-1:0] cap_valid_reg;
  reg [NC-1:0] cap_link_err_reg;
  reg [NC*`AA_SUM_W-1:0] cap_energy_reg;
  reg [NC*LOGS_PER_CLUS*LOG_W-1:0] cap_log_reg;
  reg [NC*COUNTS_PER_CLUS*`AA_COUNT_W-1:0] cap_count_reg;
  reg [NC*COORD_W-1:0] cap_seed_u_reg;
  reg [NC*COORD_W-1:0] cap_seed_v_reg;
  reg [LOG_W-1:0] cap_log_total_reg;
  reg [LOG_W-1:0] cap_log_unclustered_reg;
  reg [`AA_BC_W-1:0] cap_bc_reg;
  reg [`AA_XST_W-1:0] cap_status_reg;

  generate
    for (c = 0; c < NC; c = c + 1) begin : g_capture
      wire [`AA_CELL_IDX_W-1:0] seed_index;

      assign seed_index = clus_seed_idx[`AA_CELL_IDX_W*c+:`AA_CELL_IDX_W];

      aa_feat_log u_log_e (
          .value    (clus_sum[`AA_SUM_W*c+:`AA_SUM_W]),
          .log_value(log_in[LOG_W*(LOGS_PER_CLUS*c+0)+:LOG_W])
      );

      aa_feat_log u_log_seed (
          .value    (clus_sum_r0[`AA_SUM_W*c+:`AA_SUM_W]),
          .log_value(log_in[LOG_W*(LOGS_PER_CLUS*c+1)+:LOG_W])
      );

      aa_feat_log u_log_ring1 (
          .value    (clus_sum_r1[`AA_SUM_W*c+:`AA_SUM_W]),
          .log_value(log_in[LOG_W*(LOGS_PER_CLUS*c+2)+:LOG_W])
      );

      aa_feat_log u_log_ring2 (
          .value    (clus_sum_r2[`AA_SUM_W*c+:`AA_SUM_W]),
          .log_value(log_in[LOG_W*(LOGS_PER_CLUS*c+3)+:LOG_W])
      );

      always @(posedge clk) begin
        if (capture_load) begin
          cap_seed_u_reg[COORD_W*c+:COORD_W] <= cell_u_table[COORD_W*seed_index+:COORD_W];
          cap_seed_v_reg[COORD_W*c+:COORD_W] <= cell_v_table[COORD_W*seed_index+:COORD_W];
          cap_count_reg[`AA_COUNT_W*COUNTS_PER_CLUS*c+:`AA_COUNT_W*COUNTS_PER_CLUS] <= {
            clus_cnt_sat[`AA_COUNT_W*c+:`AA_COUNT_W],
            clus_cnt_r2[`AA_COUNT_W*c+:`AA_COUNT_W],
            clus_cnt_r1[`AA_COUNT_W*c+:`AA_COUNT_W],
            clus_cnt[`AA_COUNT_W*c+:`AA_COUNT_W]
          };
        end
      end
    end
  endgenerate

  aa_feat_log u_log_total (
      .value    (clus_total),
      .log_value(log_total_in)
  );

  aa_feat_log u_log_unclustered (
      .value    (clus_unclustered),
      .log_value(log_unclustered_in)
  );

  always @(posedge clk) begin
    if (capture_load) begin
      cap_valid_reg           <= clus_valid & CLUSTER_SLOTS;
      cap_link_err_reg        <= clus_link_err;
      cap_energy_reg          <= clus_sum;
      cap_log_reg             <= log_in;
      cap_log_total_reg       <= log_total_in;
      cap_log_unclustered_reg <= log_unclustered_in;
      cap_bc_reg              <= clus_bc;
      cap_status_reg          <= clus_status;
    end
  end

  // Assemble the raw features of the cluster in the standardization stage
  reg  [        LOGS_PER_CLUS*LOG_W-1:0] std_log;
  reg  [COUNTS_PER_CLUS*`AA_COUNT_W-1:0] std_count;
  reg  [                    COORD_W-1:0] std_seed_u;
  reg  [                    COORD_W-1:0] std_seed_v;
  reg                                    std_link_err;
  wire [                     RANK_W-1:0] std_seed_count;
  wire [                   NF*RAW_W-1:0] raw_feature;

  always @(*) begin
    case (std_cluster)
      2'd1: begin
        std_log      = cap_log_reg[LOGS_PER_CLUS*LOG_W+:LOGS_PER_CLUS*LOG_W];
        std_count    = cap_count_reg[COUNTS_PER_CLUS*`AA_COUNT_W+:COUNTS_PER_CLUS*`AA_COUNT_W];
        std_seed_u   = cap_seed_u_reg[COORD_W+:COORD_W];
        std_seed_v   = cap_seed_v_reg[COORD_W+:COORD_W];
        std_link_err = cap_link_err_reg[1];
      end
      2'd2: begin
        std_log      = cap_log_reg[2*LOGS_PER_CLUS*LOG_W+:LOGS_PER_CLUS*LOG_W];
        std_count    = cap_count_reg[2*COUNTS_PER_CLUS*`AA_COUNT_W+:COUNTS_PER_CLUS*`AA_COUNT_W];
        std_seed_u   = cap_seed_u_reg[2*COORD_W+:COORD_W];
        std_seed_v   = cap_seed_v_reg[2*COORD_W+:COORD_W];
        std_link_err = cap_link_err_reg[2];
      end
      default: begin
        std_log      = cap_log_reg[0+:LOGS_PER_CLUS*LOG_W];
        std_count    = cap_count_reg[0+:COUNTS_PER_CLUS*`AA_COUNT_W];
        std_seed_u   = cap_seed_u_reg[0+:COORD_W];
        std_seed_v   = cap_seed_v_reg[0+:COORD_W];
        std_link_err = cap_link_err_reg[0];
      end
    endcase
  end

  assign std_seed_count = {1'b0, cap_valid_reg[0]} + {1'b0, cap_valid_reg[1]} +
                          {1'b0, cap_valid_reg[2]};

  assign raw_feature[RAW_W*F_LOG_E+:RAW_W] = {{(RAW_W - LOG_W) {1'b0}}, std_log[0+:LOG_W]};
  assign raw_feature[RAW_W*F_LOG_SEED+:RAW_W] = {{(RAW_W - LOG_W) {1'b0}}, std_log[LOG_W+:LOG_W]};
  assign raw_feature[RAW_W*F_LOG_RING1+:RAW_W] = {
    {(RAW_W - LOG_W) {1'b0}}, std_log[2*LOG_W+:LOG_W]
  };
  assign raw_feature[RAW_W*F_LOG_RING2+:RAW_W] = {
    {(RAW_W - LOG_W) {1'b0}}, std_log[3*LOG_W+:LOG_W]
  };
  assign raw_feature[RAW_W*F_U_MEAN+:RAW_W] = {{(RAW_W - MEAN_W) {1'b0}}, mean_u_q2_reg};
  assign raw_feature[RAW_W*F_V_MEAN+:RAW_W] = {{(RAW_W - MEAN_W) {1'b0}}, mean_v_q2_reg};
  assign raw_feature[RAW_W*F_VAR_U+:RAW_W] = var_u_raw;
  assign raw_feature[RAW_W*F_VAR_V+:RAW_W] = var_v_raw;
  assign raw_feature[RAW_W*F_COV_UV+:RAW_W] = cov_uv_raw;
  assign raw_feature[RAW_W*F_FRAC_SEED+:RAW_W] = frac_seed_raw;
  assign raw_feature[RAW_W*F_FRAC_RING1+:RAW_W] = frac_ring1_raw;
  assign raw_feature[RAW_W*F_FRAC_RING2+:RAW_W] = frac_ring2_raw;
  assign raw_feature[RAW_W*F_N_CELLS+:RAW_W] = {
    {(RAW_W - `AA_COUNT_W) {1'b0}}, std_count[0+:`AA_COUNT_W]
  };
  assign raw_feature[RAW_W*F_N_RING1+:RAW_W] = {
    {(RAW_W - `AA_COUNT_W) {1'b0}}, std_count[`AA_COUNT_W+:`AA_COUNT_W]
  };
  assign raw_feature[RAW_W*F_N_RING2+:RAW_W] = {
    {(RAW_W - `AA_COUNT_W) {1'b0}}, std_count[2*`AA_COUNT_W+:`AA_COUNT_W]
  };
  assign raw_feature[RAW_W*F_SEED_U+:RAW_W] = {{(RAW_W - COORD_W) {1'b0}}, std_seed_u};
  assign raw_feature[RAW_W*F_SEED_V+:RAW_W] = {{(RAW_W - COORD_W) {1'b0}}, std_seed_v};
  assign raw_feature[RAW_W*F_RANK+:RAW_W] = {{(RAW_W - RANK_W) {1'b0}}, std_cluster};
  assign raw_feature[RAW_W*F_N_SEEDS+:RAW_W] = {{(RAW_W - RANK_W) {1'b0}}, std_seed_count};
  assign raw_feature[RAW_W*F_OVERFLOW+:RAW_W] = {
    {(RAW_W - 1) {1'b0}}, cap_status_reg[`AA_XST_SEED_OVF]
  };
  assign raw_feature[RAW_W*F_LINK_ERROR+:RAW_W] = {{(RAW_W - 1) {1'b0}}, std_link_err};
  assign raw_feature[RAW_W*F_LOG_TOTAL+:RAW_W] = {{(RAW_W - LOG_W) {1'b0}}, cap_log_total_reg};
  assign raw_feature[RAW_W*F_LOG_UNCLUSTERED+:RAW_W] = {
    {(RAW_W - LOG_W) {1'b0}}, cap_log_unclustered_reg
  };
  assign raw_feature[RAW_W*F_N_SATURATED+:RAW_W] = {
    {(RAW_W - `AA_COUNT_W) {1'b0}}, std_count[3*`AA_COUNT_W+:`AA_COUNT_W]
  };

  // Standardize every feature
  wire [`AA_FEATS_W-1:0] lane_result;
  wire [NF-1:0] lane_clip;

  generate
    for (i = 0; i < NF; i = i + 1) begin : g_lane
      if (((SHAPE_REMOVED != 0) && (i >= `AA_SHAPE_FIRST) && (i <= `AA_SHAPE_LAST)) ||
          !KEPT_FEATURES[i]) begin : g_removed
        wire unused_lane;

        assign unused_lane = ^{
          raw_feature[RAW_W*i+:RAW_W],
          feat_offset[`AA_FEAT_OFFSET_W*i+:`AA_FEAT_OFFSET_W],
          feat_scale[`AA_FEAT_SCALE_W*i+:`AA_FEAT_SCALE_W],
          feat_shift[`AA_SHIFT_W*i+:`AA_SHIFT_W]
        };
        assign lane_result[`AA_ACT_W*i+:`AA_ACT_W] = {`AA_ACT_W{1'b0}};
        assign lane_clip[i] = 1'b0;
      end else begin : g_std
        aa_feat_std u_std (
            .clk    (clk),
            .raw    (raw_feature[RAW_W*i+:RAW_W]),
            .offset (feat_offset[`AA_FEAT_OFFSET_W*i+:`AA_FEAT_OFFSET_W]),
            .scale  (feat_scale[`AA_FEAT_SCALE_W*i+:`AA_FEAT_SCALE_W]),
            .shift  (feat_shift[`AA_SHIFT_W*i+:`AA_SHIFT_W]),
            .result (lane_result[`AA_ACT_W*i+:`AA_ACT_W]),
            .clipped(lane_clip[i])
        );
      end
    end
  endgenerate

  // Drop the sideband mean with its mean feature
  wire [`AA_UBAR_W-1:0] side_ubar;
  wire [`AA_UBAR_W-1:0] side_vbar;

  generate
    if (KEPT_FEATURES[F_U_MEAN]) begin : g_side_ubar
      assign side_ubar = mean_u_q2_reg[MEAN_W-1-:`AA_UBAR_W];
    end else begin : g_no_side_ubar
      assign side_ubar = {`AA_UBAR_W{1'b0}};
    end

    if (KEPT_FEATURES[F_V_MEAN]) begin : g_side_vbar
      assign side_vbar = mean_v_q2_reg[MEAN_W-1-:`AA_UBAR_W];
    end else begin : g_no_side_vbar
      assign side_vbar = {`AA_UBAR_W{1'b0}};
    end
  endgenerate

  // Hold each cluster until the common output edge
  reg [NC*`AA_FEATS_W-1:0] slot_feature_reg;
  reg [NC-1:0] slot_clip_reg;
  reg [NC*`AA_UBAR_W-1:0] slot_u_reg;
  reg [NC*`AA_UBAR_W-1:0] slot_v_reg;

  generate
    for (c = 0; c < NC; c = c + 1) begin : g_slot
      always @(posedge clk) begin
        if (slot_cluster == c) begin
          slot_feature_reg[`AA_FEATS_W*c+:`AA_FEATS_W] <= lane_result;
          slot_clip_reg[c] <= |lane_clip;
        end
        if (std_cluster == c) begin
          slot_u_reg[`AA_UBAR_W*c+:`AA_UBAR_W] <= side_ubar;
          slot_v_reg[`AA_UBAR_W*c+:`AA_UBAR_W] <= side_vbar;
        end
      end
    end
  endgenerate

  // Output registers, empty slots forced to zero
  reg [NC*`AA_FEATS_W-1:0] feat_x_reg;
  reg [NC-1:0] feat_valid_reg;
  reg [NC-1:0] feat_sat_reg;
  reg [NC*`AA_SUM_W-1:0] sb_energy_reg;
  reg [NC*`AA_UBAR_W-1:0] sb_u_reg;
  reg [NC*`AA_UBAR_W-1:0] sb_v_reg;
  reg [NC-1:0] sb_link_err_reg;
  reg [`AA_BC_W-1:0] sb_bc_reg;
  reg [`AA_XST_W-1:0] sb_status_reg;

  generate
    for (c = 0; c < NC; c = c + 1) begin : g_output
      always @(posedge clk) begin
        if (output_load) begin
          feat_x_reg[`AA_FEATS_W*c+:`AA_FEATS_W] <=
              slot_feature_reg[`AA_FEATS_W*c+:`AA_FEATS_W] & {`AA_FEATS_W{cap_valid_reg[c]}};
          sb_energy_reg[`AA_SUM_W*c+:`AA_SUM_W] <=
              cap_energy_reg[`AA_SUM_W*c+:`AA_SUM_W] & {`AA_SUM_W{cap_valid_reg[c]}};
          sb_u_reg[`AA_UBAR_W*c+:`AA_UBAR_W] <=
              slot_u_reg[`AA_UBAR_W*c+:`AA_UBAR_W] & {`AA_UBAR_W{cap_valid_reg[c]}};
          sb_v_reg[`AA_UBAR_W*c+:`AA_UBAR_W] <=
              slot_v_reg[`AA_UBAR_W*c+:`AA_UBAR_W] & {`AA_UBAR_W{cap_valid_reg[c]}};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (output_load) begin
      feat_valid_reg  <= cap_valid_reg;
      feat_sat_reg    <= slot_clip_reg & cap_valid_reg;
      sb_link_err_reg <= cap_link_err_reg & cap_valid_reg;
      sb_bc_reg       <= cap_bc_reg;
      sb_status_reg   <= cap_status_reg;
    end
  end

  assign feat_x      = feat_x_reg;
  assign feat_valid  = feat_valid_reg;
  assign feat_sat    = feat_sat_reg;
  assign sb_energy   = sb_energy_reg;
  assign sb_u        = sb_u_reg;
  assign sb_v        = sb_v_reg;
  assign sb_link_err = sb_link_err_reg;
  assign sb_bc       = sb_bc_reg;
  assign sb_status   = sb_status_reg;

  // Hold no control state, every enable decodes the voted phase
  assign upset = 1'b0;
  wire unused_rst_tree;
  assign unused_rst_tree = &{1'b0, rst_tree};

endmodule
