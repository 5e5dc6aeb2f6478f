// Cluster builder properties
`include "aa_defines.vh"

module aa_clus_prop (
    input logic clk,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [`AA_NUM_CLUS*`AA_RINGS_W-1:0] clus_ring,
    input logic [`AA_NUM_CLUS-1:0] clus_valid,
    input logic [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] clus_seed_idx,
    input logic [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum,
    input logic [`AA_SUM_W-1:0] clus_unclustered,
    input logic [`AA_SUM_W-1:0] clus_total,
    input logic [`AA_ES_W-1:0] clus_energy
);

  localparam int CELLS = `AA_NUM_CELLS;
  localparam int CLUS = `AA_NUM_CLUS;
  localparam int PRIME_CYCLES = 4 * `AA_CYCLES;
  localparam int WIDE_W = `AA_SUM_W + 2;

  logic [1:0] settle;
  logic [`AA_PHASE_W-1:0] last_phase;
  int regular;
  logic primed;

  initial begin
    settle  = 2'd0;
    regular = 0;
  end

  // Wait for four crossings of regular phase, so that no relock splits the record
  always @(posedge clk) begin
    if (settle != 2'd3) settle <= settle + 2'd1;
    last_phase <= phase;
    if (phase == ((last_phase == `AA_PHASE_W'(`AA_CYCLES - 1)) ? '0 : last_phase + 1'b1)) begin
      if (regular < PRIME_CYCLES) regular <= regular + 1;
    end else begin
      regular <= 0;
    end
  end

  assign primed = (settle == 2'd3) && (regular >= PRIME_CYCLES);

  // Recompute every sum from the ring labels and the carried energies
  logic [CLUS-1:0][CELLS-1:0] member;
  logic [CLUS-1:0][WIDE_W-1:0] expect_sum;
  logic [WIDE_W-1:0] expect_free;
  logic [CELLS-1:0] disjoint;
  logic [CLUS-1:0] seed_ring0;

  always_comb begin
    expect_free = '0;
    expect_sum  = '0;
    for (int i = 0; i < CELLS; i++) begin
      for (int c = 0; c < CLUS; c++) begin
        member[c][i] = clus_ring[`AA_RINGS_W*c+`AA_RING_W*i+:`AA_RING_W] != `AA_RING_NONE;
        if (member[c][i]) expect_sum[c] += WIDE_W'(clus_energy[`AA_E_W*i+:`AA_E_W]);
      end
      disjoint[i] = $onehot0({member[2][i], member[1][i], member[0][i]});
      if (!(member[0][i] || member[1][i] || member[2][i])) begin
        expect_free += WIDE_W'(clus_energy[`AA_E_W*i+:`AA_E_W]);
      end
    end
    for (int c = 0; c < CLUS; c++) begin
      seed_ring0[c] = clus_ring[`AA_RINGS_W*c+`AA_RING_W*
                                clus_seed_idx[`AA_CELL_IDX_W*c+:`AA_CELL_IDX_W]+:`AA_RING_W] ==
                      `AA_RING_0;
    end
  end

  // No cell belongs to two clusters
  p_disjoint :
  assert property (@(posedge clk) disable iff (!primed) &disjoint);

  // Cluster sums plus unclustered energy equal the crossing total
  p_balance :
  assert property (@(posedge clk) disable iff (!primed)
      WIDE_W'(clus_sum[0+:`AA_SUM_W]) + WIDE_W'(clus_sum[`AA_SUM_W+:`AA_SUM_W]) +
      WIDE_W'(clus_sum[2*`AA_SUM_W+:`AA_SUM_W]) + WIDE_W'(clus_unclustered) ==
      WIDE_W'(clus_total));

  // The unclustered energy is exactly that of the cells in no cluster
  p_unclustered :
  assert property (@(posedge clk) disable iff (!primed) WIDE_W'(clus_unclustered) == expect_free);

  for (genvar c = 0; c < CLUS; c++) begin : g_slot
    // Each cluster sums exactly its own cells
    p_sum :
    assert property (@(posedge clk) disable iff (!primed)
        WIDE_W'(clus_sum[`AA_SUM_W*c+:`AA_SUM_W]) == expect_sum[c]);

    // A valid slot owns its seed in ring 0, an empty slot owns nothing
    p_seed :
    assert property (@(posedge clk) disable iff (!primed)
        clus_valid[c] ? seed_ring0[c] : (member[c] == '0));
  end

endmodule

bind aa_clus aa_clus_prop u_clus_prop (
    .clk             (clk),
    .phase           (phase),
    .clus_ring       (clus_ring),
    .clus_valid      (clus_valid),
    .clus_seed_idx   (clus_seed_idx),
    .clus_sum        (clus_sum),
    .clus_unclustered(clus_unclustered),
    .clus_total      (clus_total),
    .clus_energy     (clus_energy)
);
