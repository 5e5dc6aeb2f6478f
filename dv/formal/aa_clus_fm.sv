// Cluster builder proof harness
`default_nettype none
`include "aa_defines.vh"

module aa_clus_fm #(
    parameter integer CHECK_OWNER = 1,
    parameter [2:0] CHECK_RINGS = 3'b111,
    parameter [`AA_NUM_CELLS-1:0] GRID = {`AA_NUM_CELLS{1'b1}}
) (
    input wire clk,
    input wire [`AA_ES_W-1:0] any_energy,
    input wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] any_seed_idx,
    input wire [`AA_NUM_CLUS-1:0] any_seed_valid,
    input wire [`AA_NUM_CELLS-1:0] any_sat,
    input wire [`AA_NUM_LINKS-1:0] any_link_bad,
    input wire [`AA_SUM_W-1:0] any_total,
    input wire [`AA_NBR_W-1:0] any_nbr
);

  localparam integer CELLS = `AA_NUM_CELLS;
  localparam integer CLUS = `AA_NUM_CLUS;
  localparam integer E_W = `AA_E_W;
  localparam integer SUM_W = `AA_SUM_W;
  localparam integer IDX_W = `AA_CELL_IDX_W;
  localparam integer RESET_CYCLES = 2;

  // Start two cycles before the first window cycle of the neighbor table, in reset
  localparam integer WINDOW_PHASE = `AA_WIN_CLU_CLUS % `AA_CYCLES;
  localparam integer CHECK_PHASE = (`AA_T_CLUS + 1) % `AA_CYCLES;
  localparam integer START_PHASE = (WINDOW_PHASE + `AA_CYCLES - RESET_CYCLES) % `AA_CYCLES;
  localparam integer CHECK_STEP = RESET_CYCLES + (`AA_T_CLUS + 1 - `AA_WIN_CLU_CLUS);
  localparam integer WINDOW_FIRST = RESET_CYCLES;
  localparam integer WINDOW_LAST = WINDOW_FIRST + `AA_CYCLES - 1;

  reg [`AA_PHASE_W-1:0] phase = START_PHASE[`AA_PHASE_W-1:0];
  reg [5:0] step = 6'd0;

  always @(posedge clk) begin
    phase <= (phase == `AA_CYCLES - 1) ? {`AA_PHASE_W{1'b0}} : phase + 1'b1;
    if (step != 6'd63) begin
      step <= step + 1'b1;
    end
  end

  // One crossing of free inputs on the cells of the grid, presented over the window in
  // which aa_seed holds them, and free values before it
  (* anyconst *) reg [CELLS*E_W-1:0] grid_energy;
  (* anyconst *) reg [CLUS*IDX_W-1:0] seed_idx;
  (* anyconst *) reg [CLUS-1:0] seed_valid;
  (* anyconst *) reg [CELLS-1:0] seed_sat;
  (* anyconst *) reg [`AA_NUM_LINKS-1:0] link_bad;
  (* anyconst *) reg [`AA_BC_W-1:0] bc;
  (* anyconst *) reg [`AA_XST_W-1:0] status;
  (* anyconst *) reg [`AA_NBR_W-1:0] grid_nbr;

  reg [CELLS*E_W-1:0] energy;
  reg [`AA_NBR_W-1:0] nbr;
  reg [SUM_W-1:0] total;
  integer row;

  always @(*) begin
    total = {SUM_W{1'b0}};
    for (row = 0; row < CELLS; row = row + 1) begin
      energy[E_W*row+:E_W] = grid_energy[E_W*row+:E_W] & {E_W{GRID[row]}};
      nbr[CELLS*row+:CELLS] = grid_nbr[CELLS*row+:CELLS] & GRID & {CELLS{GRID[row]}};
      total = total + {{(SUM_W - E_W) {1'b0}}, energy[E_W*row+:E_W]};
    end
  end

  wire in_window = (step >= WINDOW_FIRST) && (step <= WINDOW_LAST);

  // Seeds as aa_seed sends them: valid slots first, distinct cells of the grid
  wire [63:0] grid_padded = {{(64 - CELLS) {1'b0}}, GRID};

  always @(*) begin
    assume (!seed_valid[0] || grid_padded[seed_idx[0+:IDX_W]]);
    assume (!seed_valid[1] || grid_padded[seed_idx[IDX_W+:IDX_W]]);
    assume (!seed_valid[2] || grid_padded[seed_idx[2*IDX_W+:IDX_W]]);
    assume (!seed_valid[1] || seed_valid[0]);
    assume (!seed_valid[2] || seed_valid[1]);
    assume (!seed_valid[0] || (seed_idx[0+:IDX_W] < CELLS));
    assume (!seed_valid[1] || (seed_idx[IDX_W+:IDX_W] < CELLS));
    assume (!seed_valid[2] || (seed_idx[2*IDX_W+:IDX_W] < CELLS));
    assume (!seed_valid[1] || (seed_idx[IDX_W+:IDX_W] != seed_idx[0+:IDX_W]));
    assume (!seed_valid[2] || (seed_idx[2*IDX_W+:IDX_W] != seed_idx[0+:IDX_W]));
    assume (!seed_valid[2] || (seed_idx[2*IDX_W+:IDX_W] != seed_idx[IDX_W+:IDX_W]));
  end

  wire [CLUS*`AA_RINGS_W-1:0] clus_ring;
  wire [CLUS-1:0] clus_valid;
  wire [CLUS*IDX_W-1:0] clus_seed_idx;
  wire [CLUS*SUM_W-1:0] clus_sum;
  wire [CLUS*SUM_W-1:0] clus_sum_r0;
  wire [CLUS*SUM_W-1:0] clus_sum_r1;
  wire [CLUS*SUM_W-1:0] clus_sum_r2;
  wire [CLUS*`AA_COUNT_W-1:0] clus_cnt;
  wire [CLUS*`AA_COUNT_W-1:0] clus_cnt_r1;
  wire [CLUS*`AA_COUNT_W-1:0] clus_cnt_r2;
  wire [CLUS*`AA_COUNT_W-1:0] clus_cnt_sat;
  wire [CLUS-1:0] clus_link_err;
  wire [SUM_W-1:0] clus_unclustered;
  wire [SUM_W-1:0] clus_total;
  wire [`AA_ES_W-1:0] clus_energy;
  wire [`AA_BC_W-1:0] clus_bc;
  wire [`AA_XST_W-1:0] clus_status;
  wire upset;

  aa_clus u_clus (
      .clk             (clk),
      .rst_tree        ((step < RESET_CYCLES) ? 3'b111 : 3'b000),
      .phase           (phase),
      .seed_idx        (in_window ? seed_idx : any_seed_idx),
      .seed_valid      (in_window ? seed_valid : any_seed_valid),
      .seed_energy     (in_window ? energy : any_energy),
      .seed_sat        (in_window ? seed_sat : any_sat),
      .seed_total      (in_window ? total : any_total),
      .seed_link_bad   (in_window ? link_bad : any_link_bad),
      .seed_bc         (bc),
      .seed_status     (status),
      .clus_nbr        (in_window ? nbr : any_nbr),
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
      .clus_status     (clus_status),
      .upset           (upset)
  );

  // Owners of each cell from the ring labels
  reg [CELLS-1:0] member0;
  reg [CELLS-1:0] member1;
  reg [CELLS-1:0] member2;
  integer cell;

  always @(*) begin
    for (cell = 0; cell < CELLS; cell = cell + 1) begin
      member0[cell] = clus_ring[`AA_RING_W*cell+:`AA_RING_W] != `AA_RING_NONE;
      member1[cell] = clus_ring[`AA_RINGS_W+`AA_RING_W*cell+:`AA_RING_W] != `AA_RING_NONE;
      member2[cell] = clus_ring[2*`AA_RINGS_W+`AA_RING_W*cell+:`AA_RING_W] != `AA_RING_NONE;
    end
  end

  // Recompute the ring sums from the ring labels. Add runs of eight cells first, because
  // the solver matches the adders of the unit far more easily in that order.
  localparam integer RUN_CELLS = 8;

  reg [SUM_W-1:0] expect_ring[0:3*CLUS-1];
  reg [SUM_W-1:0] run_ring[0:3*CLUS-1];
  reg [`AA_RING_W-1:0] label;
  integer slot;
  integer ring;

  always @(*) begin
    for (slot = 0; slot < 3 * CLUS; slot = slot + 1) begin
      expect_ring[slot] = {SUM_W{1'b0}};
      run_ring[slot] = {SUM_W{1'b0}};
    end
    for (cell = 0; cell < CELLS; cell = cell + 1) begin
      for (slot = 0; slot < CLUS; slot = slot + 1) begin
        label = clus_ring[`AA_RINGS_W*slot+`AA_RING_W*cell+:`AA_RING_W];
        for (ring = 0; ring < 3; ring = ring + 1) begin
          if (GRID[cell] && (label == ring + 1)) begin
            run_ring[3*slot+ring] = run_ring[3*slot+ring] +
                {{(SUM_W - E_W) {1'b0}}, energy[E_W*cell+:E_W]};
          end
        end
      end
      if (cell % RUN_CELLS == RUN_CELLS - 1) begin
        for (slot = 0; slot < 3 * CLUS; slot = slot + 1) begin
          expect_ring[slot] = expect_ring[slot] + run_ring[slot];
          run_ring[slot] = {SUM_W{1'b0}};
        end
      end
    end
  end

  // Ring labels padded to every seed index, so that no index falls outside
  localparam integer PAD_W = `AA_RING_W * (1 << IDX_W) - `AA_RINGS_W;
  wire [`AA_RING_W*(1<<IDX_W)-1:0] ring_padded0 = {{PAD_W{1'b0}}, clus_ring[0+:`AA_RINGS_W]};
  wire [`AA_RING_W*(1<<IDX_W)-1:0] ring_padded1 = {{PAD_W{1'b0}},
                                                   clus_ring[`AA_RINGS_W+:`AA_RINGS_W]};
  wire [`AA_RING_W*(1<<IDX_W)-1:0] ring_padded2 = {{PAD_W{1'b0}},
                                                   clus_ring[2*`AA_RINGS_W+:`AA_RINGS_W]};

  always @(*) begin
    if ((step == CHECK_STEP) && (CHECK_OWNER != 0)) begin
      assert (phase == CHECK_PHASE);

      // No cell belongs to two clusters
      assert ((member0 & member1) == {CELLS{1'b0}});
      assert ((member0 & member2) == {CELLS{1'b0}});
      assert ((member1 & member2) == {CELLS{1'b0}});

      // Empty slots own nothing, and every seed owns its cell in ring 0
      assert (clus_valid == seed_valid);
      assert (clus_valid[0] || (member0 == {CELLS{1'b0}}));
      assert (clus_valid[1] || (member1 == {CELLS{1'b0}}));
      assert (clus_valid[2] || (member2 == {CELLS{1'b0}}));
      assert (!clus_valid[0] || (ring_padded0[`AA_RING_W*seed_idx[0+:IDX_W]+:`AA_RING_W] ==
              `AA_RING_0));
      assert (!clus_valid[1] || (ring_padded1[`AA_RING_W*seed_idx[IDX_W+:IDX_W]+:`AA_RING_W] ==
              `AA_RING_0));
      assert (!clus_valid[2] || (ring_padded2[`AA_RING_W*seed_idx[2*IDX_W+:IDX_W]+:`AA_RING_W] ==
              `AA_RING_0));
    end
    if ((step == CHECK_STEP) && CHECK_RINGS[0]) begin
      // Cluster sums plus unclustered energy equal the crossing total
      assert (clus_total == total);
      assert (clus_sum[0+:SUM_W] + clus_sum[SUM_W+:SUM_W] + clus_sum[2*SUM_W+:SUM_W] +
              clus_unclustered == total);

      // Each cluster sum is the sum of its rings, and the seed ring holds the seed energy
      assert (clus_sum[0+:SUM_W] == clus_sum_r0[0+:SUM_W] + clus_sum_r1[0+:SUM_W] +
              clus_sum_r2[0+:SUM_W]);
      assert (clus_sum[SUM_W+:SUM_W] == clus_sum_r0[SUM_W+:SUM_W] + clus_sum_r1[SUM_W+:SUM_W] +
              clus_sum_r2[SUM_W+:SUM_W]);
      assert (clus_sum[2*SUM_W+:SUM_W] == clus_sum_r0[2*SUM_W+:SUM_W] +
              clus_sum_r1[2*SUM_W+:SUM_W] + clus_sum_r2[2*SUM_W+:SUM_W]);
      assert (clus_sum_r0[0+:SUM_W] == expect_ring[0]);
      assert (clus_sum_r0[SUM_W+:SUM_W] == expect_ring[3]);
      assert (clus_sum_r0[2*SUM_W+:SUM_W] == expect_ring[6]);
    end

    // Ring 1 and ring 2 sums are the energy of the cells with that label
    if ((step == CHECK_STEP) && CHECK_RINGS[1]) begin
      assert (clus_sum_r1[0+:SUM_W] == expect_ring[1]);
      assert (clus_sum_r1[SUM_W+:SUM_W] == expect_ring[4]);
      assert (clus_sum_r1[2*SUM_W+:SUM_W] == expect_ring[7]);
    end
    if ((step == CHECK_STEP) && CHECK_RINGS[2]) begin
      assert (clus_sum_r2[0+:SUM_W] == expect_ring[2]);
      assert (clus_sum_r2[SUM_W+:SUM_W] == expect_ring[5]);
      assert (clus_sum_r2[2*SUM_W+:SUM_W] == expect_ring[8]);
    end
  end

endmodule
