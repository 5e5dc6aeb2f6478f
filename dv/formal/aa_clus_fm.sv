// Cluster builder proof harness
`default_nettype none
`include "aa_defines.vh"

module aa_clus_fm #(
    parameter integer E_FREE = `AA_E_W,
    parameter integer CHECK_OWNER = 1,
    parameter integer CHECK_SUMS = 1,
    parameter integer CHECK_BALANCE = 1,
    parameter integer FIXED_TABLE = 0
) (
    input wire clk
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

  reg [`AA_PHASE_W-1:0] phase = START_PHASE[`AA_PHASE_W-1:0];
  reg [5:0] step = 6'd0;

  always @(posedge clk) begin
    phase <= (phase == `AA_CYCLES - 1) ? {`AA_PHASE_W{1'b0}} : phase + 1'b1;
    if (step != 6'd63) begin
      step <= step + 1'b1;
    end
  end

  // One crossing of free inputs, held over the whole window as aa_seed holds them
  (* anyconst *) reg [CELLS*E_W-1:0] energy_free;
  (* anyconst *) reg [CLUS*IDX_W-1:0] seed_idx;
  (* anyconst *) reg [CLUS-1:0] seed_valid;
  (* anyconst *) reg [CELLS-1:0] seed_sat;
  (* anyconst *) reg [`AA_NUM_LINKS-1:0] link_bad;
  (* anyconst *) reg [`AA_BC_W-1:0] bc;
  (* anyconst *) reg [`AA_XST_W-1:0] status;
  (* anyconst *) reg [`AA_NBR_W-1:0] nbr_free;
  wire [`AA_NBR_W-1:0] nbr;

  // Take the neighbor table free, or fixed to the default hexagonal table
`include "aa_grid.vh"
  genvar row;
  generate
    for (row = 0; row < CELLS; row = row + 1) begin : g_table
      assign nbr[CELLS*row+:CELLS] = (FIXED_TABLE != 0) ? aa_hex_row(row) :
                                     nbr_free[CELLS*row+:CELLS];
    end
  endgenerate

  wire [CELLS*E_W-1:0] energy;
  reg  [SUM_W-1:0] total;
  integer cell;

  // Keep the low E_FREE bits of each energy free, and form the total as aa_cal does
  genvar lane;
  generate
    for (lane = 0; lane < CELLS; lane = lane + 1) begin : g_energy
      if (E_FREE < E_W) begin : g_part
        assign energy[E_W*lane+:E_W] = {{(E_W - E_FREE) {1'b0}}, energy_free[E_W*lane+:E_FREE]};
      end else begin : g_full
        assign energy[E_W*lane+:E_W] = energy_free[E_W*lane+:E_W];
      end
    end
  endgenerate

  always @(*) begin
    total = {SUM_W{1'b0}};
    for (cell = 0; cell < CELLS; cell = cell + 1) begin
      total = total + {{(SUM_W - E_W) {1'b0}}, energy[E_W*cell+:E_W]};
    end
  end

  // Seeds as aa_seed sends them: valid slots first, distinct cells
  always @(*) begin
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
      .seed_idx        (seed_idx),
      .seed_valid      (seed_valid),
      .seed_energy     (energy),
      .seed_sat        (seed_sat),
      .seed_total      (total),
      .seed_link_bad   (link_bad),
      .seed_bc         (bc),
      .seed_status     (status),
      .clus_nbr        (nbr),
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

  // Owners of each cell from the ring labels, and sums recomputed from them
  reg [CELLS-1:0] member0;
  reg [CELLS-1:0] member1;
  reg [CELLS-1:0] member2;
  reg [SUM_W-1:0] expect0;
  reg [SUM_W-1:0] expect1;
  reg [SUM_W-1:0] expect2;
  reg [SUM_W-1:0] expect_free;
  reg [SUM_W-1:0] cell_energy;

  always @(*) begin
    expect0 = {SUM_W{1'b0}};
    expect1 = {SUM_W{1'b0}};
    expect2 = {SUM_W{1'b0}};
    expect_free = {SUM_W{1'b0}};
    for (cell = 0; cell < CELLS; cell = cell + 1) begin
      member0[cell] = clus_ring[`AA_RING_W*cell+:`AA_RING_W] != `AA_RING_NONE;
      member1[cell] = clus_ring[`AA_RINGS_W+`AA_RING_W*cell+:`AA_RING_W] != `AA_RING_NONE;
      member2[cell] = clus_ring[2*`AA_RINGS_W+`AA_RING_W*cell+:`AA_RING_W] != `AA_RING_NONE;
      cell_energy = {{(SUM_W - E_W) {1'b0}}, energy[E_W*cell+:E_W]};
      expect0 = expect0 + (member0[cell] ? cell_energy : {SUM_W{1'b0}});
      expect1 = expect1 + (member1[cell] ? cell_energy : {SUM_W{1'b0}});
      expect2 = expect2 + (member2[cell] ? cell_energy : {SUM_W{1'b0}});
      expect_free = expect_free +
          ((member0[cell] || member1[cell] || member2[cell]) ? {SUM_W{1'b0}} : cell_energy);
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
    if ((step == CHECK_STEP) && (CHECK_BALANCE != 0)) begin
      // Cluster sums plus unclustered energy equal the crossing total
      assert (clus_total == total);
      assert (clus_sum[0+:SUM_W] + clus_sum[SUM_W+:SUM_W] + clus_sum[2*SUM_W+:SUM_W] +
              clus_unclustered == total);
    end
    if ((step == CHECK_STEP) && (CHECK_SUMS != 0)) begin
      // Each cluster sums exactly its own cells, and the rest is unclustered
      assert (clus_sum[0+:SUM_W] == expect0);
      assert (clus_sum[SUM_W+:SUM_W] == expect1);
      assert (clus_sum[2*SUM_W+:SUM_W] == expect2);
      assert (clus_unclustered == expect_free);
    end
  end

endmodule
