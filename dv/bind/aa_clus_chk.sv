// Cluster builder checker
`include "aa_defines.vh"

module aa_clus_chk (
    input logic clk,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx,
    input logic [`AA_NUM_CLUS-1:0] seed_valid,
    input logic [`AA_ES_W-1:0] seed_energy,
    input logic [`AA_NUM_CELLS-1:0] seed_sat,
    input logic [`AA_SUM_W-1:0] seed_total,
    input logic [`AA_NUM_LINKS-1:0] seed_link_bad,
    input logic [`AA_BC_W-1:0] seed_bc,
    input logic [`AA_XST_W-1:0] seed_status,
    input logic [`AA_NUM_CLUS*`AA_RINGS_W-1:0] clus_ring,
    input logic [`AA_NUM_CLUS-1:0] clus_valid,
    input logic [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] clus_seed_idx,
    input logic [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum,
    input logic [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r0,
    input logic [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r1,
    input logic [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r2,
    input logic [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt,
    input logic [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r1,
    input logic [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r2,
    input logic [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_sat,
    input logic [`AA_NUM_CLUS-1:0] clus_link_err,
    input logic [`AA_SUM_W-1:0] clus_unclustered,
    input logic [`AA_SUM_W-1:0] clus_total,
    input logic [`AA_ES_W-1:0] clus_energy,
    input logic [`AA_BC_W-1:0] clus_bc,
    input logic [`AA_XST_W-1:0] clus_status
);

  localparam logic [`AA_PHASE_W-1:0] PH_FIRST = `AA_PHASE_W'(`AA_WIN_CLU_CLUS % `AA_CYCLES);
  localparam logic [`AA_PHASE_W-1:0] PH_OUT = `AA_PHASE_W'(`AA_T_CLUS % `AA_CYCLES);
  localparam int PRIME_CYCLES = 4 * `AA_CYCLES;
  localparam int WIDE_W = `AA_SUM_W + 2;

  logic [1:0] settle;
  logic [`AA_PHASE_W-1:0] last_phase;
  logic phase_jumped;
  int regular;
  logic settled;
  logic primed;
  logic [WIDE_W-1:0] balance;
  logic [`AA_NUM_CELLS-1:0] owner_count_ok;
  logic [`AA_NUM_CLUS-1:0] seed_ring0;

  initial begin
    settle  = 2'd0;
    regular = 0;
  end

  // Wait for $past, then for four crossings of regular phase
  always @(posedge clk) begin
    if (settle != 2'd3) settle <= settle + 2'd1;
    last_phase <= phase;
    if (phase == ((last_phase == `AA_PHASE_W'(`AA_CYCLES - 1)) ? '0 : last_phase + 1'b1)) begin
      if (regular < PRIME_CYCLES) regular <= regular + 1;
    end else begin
      regular <= 0;
    end
  end

  assign settled = (settle == 2'd3);
  assign primed = settled && (regular >= PRIME_CYCLES);

  // In the relock cycle the units still run on the old phase, so a stage that
  // loads there shows its change in the first cycle after the jump. That load
  // belongs to a crossing that is flushed.
  assign phase_jumped = (phase != ((last_phase == `AA_PHASE_W'(`AA_CYCLES - 1)) ? '0 :
                                   last_phase + 1'b1));

  // Add the cluster sums and the unclustered energy
  assign balance = WIDE_W'(clus_sum[0+:`AA_SUM_W]) + WIDE_W'(clus_sum[`AA_SUM_W+:`AA_SUM_W]) +
                   WIDE_W'(clus_sum[2*`AA_SUM_W+:`AA_SUM_W]) + WIDE_W'(clus_unclustered);

  // Count the clusters that hold each cell
  always_comb begin
    for (int i = 0; i < `AA_NUM_CELLS; i++) begin
      owner_count_ok[i] = $onehot0(
          {
            clus_ring[2*`AA_RINGS_W+`AA_RING_W*i+:`AA_RING_W] != `AA_RING_NONE,
            clus_ring[`AA_RINGS_W+`AA_RING_W*i+:`AA_RING_W] != `AA_RING_NONE,
            clus_ring[`AA_RING_W*i+:`AA_RING_W] != `AA_RING_NONE
          }
      );
    end
    for (int c = 0; c < `AA_NUM_CLUS; c++) begin
      seed_ring0[c] = clus_ring[`AA_RINGS_W*c+`AA_RING_W*
                                clus_seed_idx[`AA_CELL_IDX_W*c+:`AA_CELL_IDX_W]+:`AA_RING_W] ==
                      `AA_RING_0;
    end
  end

  // Record registers load only at their phase
  a_record_phase :
  assert property (@(posedge clk) disable iff (!settled) !$stable(
      {
        clus_ring,
        clus_valid,
        clus_seed_idx,
        clus_sum,
        clus_sum_r0,
        clus_sum_r1,
        clus_sum_r2,
        clus_cnt,
        clus_cnt_r1,
        clus_cnt_r2,
        clus_cnt_sat,
        clus_link_err,
        clus_unclustered,
        clus_total,
        clus_energy,
        clus_bc,
        clus_status
      }
  ) |-> $past(
      phase
  ) == PH_OUT);

  // The seed record holds through the window, relocks aside
  a_input_window :
  assert property (@(posedge clk) disable iff (!settled) !$stable(
      {seed_idx, seed_valid, seed_energy, seed_sat, seed_total, seed_link_bad, seed_bc, seed_status}
  ) && !phase_jumped |-> phase == PH_FIRST);

  // A cell is in at most one cluster
  a_one_owner :
  assert property (@(posedge clk) disable iff (!primed) &owner_count_ok);

  // Cluster sums plus unclustered energy equal the total
  a_balance :
  assert property (@(posedge clk) disable iff (!primed) balance == WIDE_W'(clus_total));

  for (genvar c = 0; c < `AA_NUM_CLUS; c++) begin : g_slot
    // Rings add up to the cluster
    a_ring_sums :
    assert property (@(posedge clk) disable iff (!primed)
        clus_sum[`AA_SUM_W*c+:`AA_SUM_W] ==
        clus_sum_r0[`AA_SUM_W*c+:`AA_SUM_W] + clus_sum_r1[`AA_SUM_W*c+:`AA_SUM_W] +
        clus_sum_r2[`AA_SUM_W*c+:`AA_SUM_W]);

    // A seed is ring 0 of its own cluster
    a_seed_owned :
    assert property (@(posedge clk) disable iff (!primed) clus_valid[c] |-> seed_ring0[c]);

    // Empty slots carry nothing
    a_empty_zero :
    assert property (@(posedge clk) disable iff (!primed)
        !clus_valid[c] |-> (clus_ring[`AA_RINGS_W*c+:`AA_RINGS_W] == '0) &&
                           (clus_seed_idx[`AA_CELL_IDX_W*c+:`AA_CELL_IDX_W] == '0) &&
                           (clus_sum[`AA_SUM_W*c+:`AA_SUM_W] == '0) &&
                           (clus_cnt[`AA_COUNT_W*c+:`AA_COUNT_W] == '0) &&
                           (clus_cnt_sat[`AA_COUNT_W*c+:`AA_COUNT_W] == '0) &&
                           !clus_link_err[c]);
  end

endmodule

bind aa_clus aa_clus_chk u_clus_chk (
    .clk             (clk),
    .phase           (phase),
    .seed_idx        (seed_idx),
    .seed_valid      (seed_valid),
    .seed_energy     (seed_energy),
    .seed_sat        (seed_sat),
    .seed_total      (seed_total),
    .seed_link_bad   (seed_link_bad),
    .seed_bc         (seed_bc),
    .seed_status     (seed_status),
    .clus_ring       (clus_ring),
    .clus_valid      (clus_valid),
    .clus_seed_idx   (clus_seed_idx),
    .clus_sum        (clus_sum),
    .clus_sum_r0     (clus_sum_r0),
    .clus_sum_r1     (clus_sum_r1),
    .clus_sum_r2     (clus_sum_r2),
    .clus_cnt        (clus_cnt),
    .clus_cnt_r1     (clus_cnt_r1),
    .clus_cnt_r2     (clus_cnt_r2),
    .clus_cnt_sat    (clus_cnt_sat),
    .clus_link_err   (clus_link_err),
    .clus_unclustered(clus_unclustered),
    .clus_total      (clus_total),
    .clus_energy     (clus_energy),
    .clus_bc         (clus_bc),
    .clus_status     (clus_status)
);
