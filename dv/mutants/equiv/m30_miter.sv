// Feature extraction miter for m30
`include "aa_defines.vh"

module miter_m30 (
    input wire                                      clk,
    input wire [                               2:0] rst_tree,
    input wire [      `AA_NUM_CLUS*`AA_RINGS_W-1:0] clus_ring,
    input wire [                  `AA_NUM_CLUS-1:0] clus_valid,
    input wire [   `AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] clus_seed_idx,
    input wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum,
    input wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r0,
    input wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r1,
    input wire [        `AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r2,
    input wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt,
    input wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r1,
    input wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r2,
    input wire [      `AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_sat,
    input wire [                  `AA_NUM_CLUS-1:0] clus_link_err,
    input wire [                     `AA_SUM_W-1:0] clus_unclustered,
    input wire [                     `AA_SUM_W-1:0] clus_total,
    input wire [                      `AA_ES_W-1:0] clus_energy,
    input wire [                      `AA_BC_W-1:0] clus_bc,
    input wire [                     `AA_XST_W-1:0] clus_status,
    input wire [`AA_NUM_FEAT*`AA_FEAT_OFFSET_W-1:0] feat_offset,
    input wire [ `AA_NUM_FEAT*`AA_FEAT_SCALE_W-1:0] feat_scale,
    input wire [      `AA_NUM_FEAT*`AA_SHIFT_W-1:0] feat_shift
);

  localparam [`AA_PHASE_W-1:0] LAST_PHASE = `AA_CYCLES - 1;

  wire [   `AA_NUM_CLUS*`AA_FEATS_W-1:0] gold_feat_x;
  wire [               `AA_NUM_CLUS-1:0] gold_feat_valid;
  wire [               `AA_NUM_CLUS-1:0] gold_feat_sat;
  wire [     `AA_NUM_CLUS*`AA_SUM_W-1:0] gold_sb_energy;
  wire [`AA_NUM_CLUS*`AA_UBAR_W-1:0]     gold_sb_u;
  wire [`AA_NUM_CLUS*`AA_UBAR_W-1:0]     gold_sb_v;
  wire [               `AA_NUM_CLUS-1:0] gold_sb_link_err;
  wire [                   `AA_BC_W-1:0] gold_sb_bc;
  wire [                  `AA_XST_W-1:0] gold_sb_status;
  wire                                   gold_upset;
  wire [   `AA_NUM_CLUS*`AA_FEATS_W-1:0] gate_feat_x;
  wire [               `AA_NUM_CLUS-1:0] gate_feat_valid;
  wire [               `AA_NUM_CLUS-1:0] gate_feat_sat;
  wire [     `AA_NUM_CLUS*`AA_SUM_W-1:0] gate_sb_energy;
  wire [`AA_NUM_CLUS*`AA_UBAR_W-1:0]     gate_sb_u;
  wire [`AA_NUM_CLUS*`AA_UBAR_W-1:0]     gate_sb_v;
  wire [               `AA_NUM_CLUS-1:0] gate_sb_link_err;
  wire [                   `AA_BC_W-1:0] gate_sb_bc;
  wire [                  `AA_XST_W-1:0] gate_sb_status;
  wire                                   gate_upset;

  // Count the crossing phase as the phase unit does between relocks
  reg  [                `AA_PHASE_W-1:0] phase = {`AA_PHASE_W{1'b0}};

  always @(posedge clk) begin
    phase <= (phase == LAST_PHASE) ? {`AA_PHASE_W{1'b0}} : phase + 1'b1;
  end

  // Hold both sides in reset long enough to flush the copy comparison trees
  localparam integer RESET_CYCLES = 4;
  reg  [                            2:0] age = 3'd0;
  wire                                   started;

  always @(posedge clk) begin
    if (!started) begin
      age <= age + 3'd1;
    end
  end

  assign started = (age == RESET_CYCLES[2:0]);

  always @(*) begin
    if (!started) begin
      assume (rst_tree == 3'b111);
    end
  end

  aa_feat u_gold (
      .clk(clk),
      .rst_tree(rst_tree),
      .phase(phase),
      .clus_ring(clus_ring),
      .clus_valid(clus_valid),
      .clus_seed_idx(clus_seed_idx),
      .clus_sum(clus_sum),
      .clus_sum_r0(clus_sum_r0),
      .clus_sum_r1(clus_sum_r1),
      .clus_sum_r2(clus_sum_r2),
      .clus_cnt(clus_cnt),
      .clus_cnt_r1(clus_cnt_r1),
      .clus_cnt_r2(clus_cnt_r2),
      .clus_cnt_sat(clus_cnt_sat),
      .clus_link_err(clus_link_err),
      .clus_unclustered(clus_unclustered),
      .clus_total(clus_total),
      .clus_energy(clus_energy),
      .clus_bc(clus_bc),
      .clus_status(clus_status),
      .feat_offset(feat_offset),
      .feat_scale(feat_scale),
      .feat_shift(feat_shift),
      .feat_x(gold_feat_x),
      .feat_valid(gold_feat_valid),
      .feat_sat(gold_feat_sat),
      .sb_energy(gold_sb_energy),
      .sb_u(gold_sb_u),
      .sb_v(gold_sb_v),
      .sb_link_err(gold_sb_link_err),
      .sb_bc(gold_sb_bc),
      .sb_status(gold_sb_status),
      .upset(gold_upset)
  );

  aa_feat_gate u_gate (
      .clk(clk),
      .rst_tree(rst_tree),
      .phase(phase),
      .clus_ring(clus_ring),
      .clus_valid(clus_valid),
      .clus_seed_idx(clus_seed_idx),
      .clus_sum(clus_sum),
      .clus_sum_r0(clus_sum_r0),
      .clus_sum_r1(clus_sum_r1),
      .clus_sum_r2(clus_sum_r2),
      .clus_cnt(clus_cnt),
      .clus_cnt_r1(clus_cnt_r1),
      .clus_cnt_r2(clus_cnt_r2),
      .clus_cnt_sat(clus_cnt_sat),
      .clus_link_err(clus_link_err),
      .clus_unclustered(clus_unclustered),
      .clus_total(clus_total),
      .clus_energy(clus_energy),
      .clus_bc(clus_bc),
      .clus_status(clus_status),
      .feat_offset(feat_offset),
      .feat_scale(feat_scale),
      .feat_shift(feat_shift),
      .feat_x(gate_feat_x),
      .feat_valid(gate_feat_valid),
      .feat_sat(gate_feat_sat),
      .sb_energy(gate_sb_energy),
      .sb_u(gate_sb_u),
      .sb_v(gate_sb_v),
      .sb_link_err(gate_sb_link_err),
      .sb_bc(gate_sb_bc),
      .sb_status(gate_sb_status),
      .upset(gate_upset)
  );

  // Compare every port in every cycle after the reset
  always @(*) begin
    if (started) begin
      assert (gold_feat_x == gate_feat_x);
      assert (gold_feat_valid == gate_feat_valid);
      assert (gold_feat_sat == gate_feat_sat);
      assert (gold_sb_energy == gate_sb_energy);
      assert (gold_sb_u == gate_sb_u);
      assert (gold_sb_v == gate_sb_v);
      assert (gold_sb_link_err == gate_sb_link_err);
      assert (gold_sb_bc == gate_sb_bc);
      assert (gold_sb_status == gate_sb_status);
      assert (gold_upset == gate_upset);
    end
  end

endmodule
