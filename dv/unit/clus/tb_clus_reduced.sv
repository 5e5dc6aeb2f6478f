// Cluster builder bench at the layout size
//
// Expected clusters come from the clustering routine of the C model, which is fixed at 48
// cells and 12 links. The bench pads every crossing with zero energy, empty neighbor rows and
// columns and good links, so no footprint can reach past the reduced grid.
`include "aa_defines.vh"

module tb_clus_reduced;
  import aa_fe_pkg::*;

  localparam int GRID = `AA_NUM_CELLS;
  localparam int LINKS = `AA_NUM_LINKS;
  localparam int GRID_RINGS_W = `AA_RINGS_W;
  localparam int CYCLES = `AA_CYCLES;
  localparam int FIRST_CYCLE = `AA_WIN_CLU_CLUS;
  localparam int RESULT_CYCLE = `AA_T_CLUS + 1;
  localparam int DIRECTED = 11;
  localparam int RANDOM_CROSSINGS = 800;
  localparam int MAX_REPORTS = 10;
  localparam int RESET_CYCLES = 4;

  typedef struct {
    string name;
    energies_t energy;
    logic [NUM_CELLS-1:0] sat;
    logic [SUM_W-1:0] total;
    logic [11:0] link_bad;
    logic [11:0] bc;
    logic [7:0] status;
    table_t nbr;
    logic [NUM_CLUS*IDX_W-1:0] idx;
    logic [NUM_CLUS-1:0] valid;
    clusters_t expected;
  } crossing_t;

  logic clk;
  logic [2:0] rst_tree = 3'b111;
  wire upset;
  int upsets = 0;
  logic [`AA_PHASE_W-1:0] phase = '0;
  logic [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx;
  logic [`AA_NUM_CLUS-1:0] seed_valid;
  logic [`AA_ES_W-1:0] seed_energy;
  logic [`AA_NUM_CELLS-1:0] seed_sat;
  logic [`AA_SUM_W-1:0] seed_total;
  logic [`AA_NUM_LINKS-1:0] seed_link_bad;
  logic [`AA_BC_W-1:0] seed_bc;
  logic [`AA_XST_W-1:0] seed_status;
  logic [`AA_NBR_W-1:0] clus_nbr;
  wire [`AA_NUM_CLUS*`AA_RINGS_W-1:0] clus_ring;
  wire [`AA_NUM_CLUS-1:0] clus_valid;
  wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] clus_seed_idx;
  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum;
  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r0;
  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r1;
  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r2;
  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt;
  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r1;
  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r2;
  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_sat;
  wire [`AA_NUM_CLUS-1:0] clus_link_err;
  wire [`AA_SUM_W-1:0] clus_unclustered;
  wire [`AA_SUM_W-1:0] clus_total;
  wire [`AA_ES_W-1:0] clus_energy;
  wire [`AA_BC_W-1:0] clus_bc;
  wire [`AA_XST_W-1:0] clus_status;

  crossing_t crossings[$];
  table_t hex;
  int errors = 0;
  int checked = 0;
  int shared_cells = 0;
  int link_err_seen = 0;
  int ring2_cells = 0;

  aa_clus u_dut (
      .clk             (clk),
      .rst_tree        (rst_tree),
      .upset           (upset),
      .phase           (phase),
      .seed_idx        (seed_idx),
      .seed_valid      (seed_valid),
      .seed_energy     (seed_energy),
      .seed_sat        (seed_sat),
      .seed_total      (seed_total),
      .seed_link_bad   (seed_link_bad),
      .seed_bc         (seed_bc),
      .seed_status     (seed_status),
      .clus_nbr        (clus_nbr),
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

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stimulus helpers
  function automatic int random_energy(int top);
    return $urandom_range(top, 0);
  endfunction

  function automatic void set_energy(ref crossing_t x, input int site, input int value);
    if (site >= GRID) $fatal(1, "tb_clus_reduced: %s names cell %0d off the grid", x.name, site);
    x.energy[E_W*site+:E_W] = E_W'(value);
  endfunction

  function automatic void set_seed(ref crossing_t x, input int slot, input int site);
    if (site >= GRID) $fatal(1, "tb_clus_reduced: %s seeds cell %0d off the grid", x.name, site);
    x.idx[IDX_W*slot+:IDX_W] = IDX_W'(site);
    x.valid[slot] = 1'b1;
  endfunction

  function automatic void set_link(ref crossing_t x, input int row, input int column);
    x.nbr[NUM_CELLS*row+column] = 1'b1;
  endfunction

  // Keep the rows and columns of the reduced grid only
  function automatic table_t grid_table(table_t full);
    table_t nbr = '0;
    for (int i = 0; i < GRID; i++)
    for (int j = 0; j < GRID; j++) nbr[NUM_CELLS*i+j] = full[NUM_CELLS*i+j];
    return nbr;
  endfunction

  function automatic table_t random_table(int percent);
    table_t nbr = '0;
    for (int i = 0; i < GRID; i++)
    for (int j = 0; j < GRID; j++) nbr[NUM_CELLS*i+j] = ($urandom_range(99, 0) < percent);
    return nbr;
  endfunction

  // Pack the reduced rows for the port
  function automatic logic [`AA_NBR_W-1:0] port_table(table_t nbr);
    logic [`AA_NBR_W-1:0] rows;
    for (int i = 0; i < GRID; i++) rows[GRID*i+:GRID] = nbr[NUM_CELLS*i+:GRID];
    return rows;
  endfunction

  // Ring codes of the reduced grid
  function automatic logic [NUM_CLUS*GRID_RINGS_W-1:0] grid_rings(
      logic [NUM_CLUS*RINGS_W-1:0] ring);
    logic [NUM_CLUS*GRID_RINGS_W-1:0] codes;
    for (int k = 0; k < NUM_CLUS; k++) codes[GRID_RINGS_W*k+:GRID_RINGS_W] = ring[RINGS_W*k+:GRID_RINGS_W];
    return codes;
  endfunction

  // Directed crossings with hand-placed seeds on the reduced grid
  function automatic crossing_t directed_crossing(int kind);
    crossing_t x;
    x.energy = '0;
    x.sat = '0;
    x.link_bad = '0;
    x.nbr = hex;
    x.idx = '0;
    x.valid = '0;
    for (int i = 0; i < GRID; i++) set_energy(x, i, random_energy(500));
    case (kind)
      0: begin
        x.name = "two equal adjacent seeds";
        set_energy(x, cell_at(1, 0), 5000);
        set_energy(x, cell_at(2, 0), 5000);
        set_seed(x, 0, cell_at(1, 0));
        set_seed(x, 1, cell_at(2, 0));
      end
      1: begin
        x.name = "seed in ring 2 of a higher seed";
        set_energy(x, cell_at(0, 0), 9000);
        set_energy(x, cell_at(2, 0), 5000);
        set_seed(x, 0, cell_at(0, 0));
        set_seed(x, 1, cell_at(2, 0));
      end
      2: begin
        x.name = "three overlapping footprints";
        set_seed(x, 0, cell_at(1, 0));
        set_seed(x, 1, cell_at(2, 1));
        set_seed(x, 2, cell_at(3, 0));
      end
      3: begin
        x.name = "all cells at maximum, one seed";
        for (int i = 0; i < GRID; i++) set_energy(x, i, 262143);
        x.sat[GRID-1:0] = '1;
        set_seed(x, 0, 0);
      end
      4: begin
        x.name = "all cells at maximum, three seeds";
        for (int i = 0; i < GRID; i++) set_energy(x, i, 262143);
        x.sat[GRID-1:0] = '1;
        set_seed(x, 0, 5);
        set_seed(x, 1, 0);
        set_seed(x, 2, GRID - 1);
      end
      5: begin
        x.name = "dense table, every cell saturated";
        for (int i = 0; i < GRID; i++) set_energy(x, i, 262143);
        x.sat[GRID-1:0] = '1;
        x.nbr = grid_table('1);
        set_seed(x, 0, 1);
        set_seed(x, 1, 4);
        set_seed(x, 2, 6);
      end
      6: begin
        x.name = "no seeds";
      end
      7: begin
        x.name = "bad link inside one footprint only";
        x.nbr  = '0;
        set_link(x, 1, 0);
        set_link(x, 0, 1);
        set_link(x, GRID - 2, GRID - 1);
        set_link(x, GRID - 1, GRID - 2);
        set_seed(x, 0, 0);
        set_seed(x, 1, GRID - 1);
        x.link_bad[(GRID-2)/4] = 1'b1;
      end
      8: begin
        x.name = "one-way table";
        x.nbr  = '0;
        set_link(x, 2, 1);
        set_link(x, 3, 2);
        set_link(x, 1, 3);
        set_seed(x, 0, 3);
        set_seed(x, 1, 1);
      end
      9: begin
        x.name = "seed row holds itself";
        for (int i = 0; i < GRID; i++) x.nbr[NUM_CELLS*i+i] = 1'b1;
        set_seed(x, 0, 5);
        set_seed(x, 1, 7);
      end
      default: begin
        x.name = "sums past 18 bits in one group";
        for (int i = 0; i < GRID; i++) set_energy(x, i, 262143 - i);
        x.nbr = grid_table('1);
        set_seed(x, 0, GRID - 1);
      end
    endcase
    return x;
  endfunction

  // Random crossings, seeded by the reference or placed at random
  function automatic crossing_t random_crossing(int number);
    crossing_t x;
    seeds_t seeds;
    int style = $urandom_range(4, 0);
    int table_style = $urandom_range(9, 0);
    x.name = $sformatf("random %0d", number);
    x.energy = '0;
    x.sat = '0;
    x.link_bad = ($urandom_range(2, 0) == 0) ? 12'(LINKS'($urandom)) : '0;
    x.idx = '0;
    x.valid = '0;
    case (table_style)
      0: x.nbr = random_table(8);
      1: x.nbr = random_table(30);
      2: x.nbr = random_table(95);
      default: x.nbr = hex;
    endcase
    case (style)
      0: for (int i = 0; i < GRID; i++) set_energy(x, i, random_energy(262143));
      1: for (int i = 0; i < GRID; i++) set_energy(x, i, random_energy(3));
      2: begin
        for (int i = 0; i < GRID; i++)
        if ($urandom_range(2, 0) == 0) set_energy(x, i, random_energy(20000));
      end
      default: begin
        for (int i = 0; i < GRID; i++)
        set_energy(x, i, ($urandom_range(5, 0) == 0) ? 262143 : random_energy(5000));
      end
    endcase
    if ($urandom_range(9, 0) < 7) begin
      seeds   = find_seeds(x.energy, x.nbr, 0);
      x.idx   = seeds.idx;
      x.valid = seeds.valid;
    end else begin
      int count = $urandom_range(3, 0);
      int slot = 0;
      while (slot < count) begin
        int site = $urandom_range(GRID - 1, 0);
        bit used = 0;
        for (int k = 0; k < slot; k++) if (int'(x.idx[IDX_W*k+:IDX_W]) == site) used = 1;
        if (!used) begin
          set_seed(x, slot, site);
          slot++;
        end
      end
    end
    return x;
  endfunction

  // Fill in the record fields and the expected clusters
  function automatic void complete(ref crossing_t x);
    longint sum = 0;
    for (int i = 0; i < GRID; i++) begin
      sum += longint'(energy_of(x.energy, i));
      if (energy_of(x.energy, i) == 262143 && $urandom_range(3, 0) != 0) x.sat[i] = 1'b1;
    end
    x.total = SUM_W'(sum);
    x.bc = 12'($urandom);
    x.status = 8'($urandom);
    x.expected = build_clusters(x.energy, x.sat, x.total, x.link_bad, x.nbr, x.idx, x.valid);
  endfunction

  // Compare one cycle of outputs with the expected crossing
  task automatic check(int index, int cycle);
    crossing_t x = crossings[index];
    clusters_t e = x.expected;
    logic [NUM_CLUS*GRID_RINGS_W-1:0] ring = grid_rings(e.ring);
    bit bad = 0;
    if (clus_ring !== ring || clus_valid !== e.valid || clus_seed_idx !== e.seed_idx) bad = 1;
    if (clus_sum !== e.sum || clus_sum_r0 !== e.sum_r0 || clus_sum_r1 !== e.sum_r1 ||
        clus_sum_r2 !== e.sum_r2)
      bad = 1;
    if (clus_cnt !== e.cnt || clus_cnt_r1 !== e.cnt_r1 || clus_cnt_r2 !== e.cnt_r2 ||
        clus_cnt_sat !== e.cnt_sat)
      bad = 1;
    if (clus_link_err !== e.link_err || clus_unclustered !== e.unclustered) bad = 1;
    if (clus_total !== x.total || clus_energy !== x.energy[`AA_ES_W-1:0] || clus_bc !== x.bc ||
        clus_status !== x.status)
      bad = 1;
    checked++;
    if (bad) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("tb_clus_reduced: MISMATCH crossing %0d (%s) cycle %0d", index, x.name, cycle);
        $display("  seeds %h valid %b", x.idx, x.valid);
        $display("  ring got %h exp %h", clus_ring, ring);
        $display("  sum got %h exp %h", clus_sum, e.sum);
        $display("  r0  got %h exp %h", clus_sum_r0, e.sum_r0);
        $display("  r1  got %h exp %h", clus_sum_r1, e.sum_r1);
        $display("  r2  got %h exp %h", clus_sum_r2, e.sum_r2);
        $display("  cnt got %h/%h/%h/%h exp %h/%h/%h/%h", clus_cnt, clus_cnt_r1, clus_cnt_r2,
                 clus_cnt_sat, e.cnt, e.cnt_r1, e.cnt_r2, e.cnt_sat);
        $display("  link_err got %b exp %b, unclustered got %h exp %h", clus_link_err, e.link_err,
                 clus_unclustered, e.unclustered);
      end
    end
  endtask

  // Drive each crossing through its window and check the result window
  initial begin
    int total_cycles;
    void'($urandom(29));
    $display("tb_clus_reduced: %0d cells, %0d links", GRID, LINKS);
    hex = grid_table(hex_table());
    for (int n = 0; n < DIRECTED + RANDOM_CROSSINGS; n++) begin
      crossing_t x;
      x = (n < DIRECTED) ? directed_crossing(n) : random_crossing(n - DIRECTED);
      complete(x);
      crossings.push_back(x);
    end

    // Tally shared cells, second rings and link errors
    foreach (crossings[i]) begin
      for (int c = 0; c < NUM_CLUS; c++) begin
        for (int x = 0; x < GRID; x++) begin
          if (c > 0 && crossings[i].expected.ring[RINGS_W*c+2*x+:2] != 2'd0 &&
              crossings[i].expected.ring[2*x+:2] == 2'd0)
            shared_cells++;
          if (crossings[i].expected.ring[RINGS_W*c+2*x+:2] == 2'd3) ring2_cells++;
        end
      end
      if (crossings[i].expected.link_err != '0) link_err_seen++;
    end
    $display("tb_clus_reduced: %0d crossings, %0d cells owned below rank 0, %0d in ring 2, %0d with a link error",
             crossings.size(), shared_cells, ring2_cells, link_err_seen);
    if (shared_cells == 0 || ring2_cells == 0 || link_err_seen == 0)
      $fatal(1, "tb_clus_reduced: a sharing, ring or link case was not reached, FAIL");

    total_cycles = FIRST_CYCLE + CYCLES * crossings.size() + RESULT_CYCLE;
    for (int cycle = 0; cycle < total_cycles; cycle++) begin
      @(posedge clk);
      if (cycle == RESET_CYCLES) rst_tree <= '0;
      if (cycle > RESET_CYCLES + 8 && upset !== 1'b0) upsets++;
      if (cycle >= RESULT_CYCLE && (cycle - RESULT_CYCLE) / CYCLES < crossings.size())
        check((cycle - RESULT_CYCLE) / CYCLES, cycle);
      phase <= `AA_PHASE_W'((cycle + 1) % CYCLES);
      if ((cycle + 1) >= FIRST_CYCLE && (cycle + 1 - FIRST_CYCLE) % CYCLES == 0) begin
        automatic int index = (cycle + 1 - FIRST_CYCLE) / CYCLES;
        if (index < crossings.size()) begin
          seed_idx      <= crossings[index].idx;
          seed_valid    <= crossings[index].valid;
          seed_energy   <= crossings[index].energy[`AA_ES_W-1:0];
          seed_sat      <= crossings[index].sat[GRID-1:0];
          seed_total    <= crossings[index].total;
          seed_link_bad <= crossings[index].link_bad[LINKS-1:0];
          seed_bc       <= crossings[index].bc;
          seed_status   <= crossings[index].status;
          clus_nbr      <= port_table(crossings[index].nbr);
        end else begin
          // Keep the total equal to the cell sum, because the checker balances the two
          automatic logic [`AA_ES_W-1:0] energy;
          automatic logic [`AA_SUM_W-1:0] sum = '0;
          for (int i = 0; i < `AA_ES_W; i++) energy[i] = 1'($urandom);
          for (int i = 0; i < GRID; i++) sum += `AA_SUM_W'(energy[E_W*i+:E_W]);
          seed_energy <= energy;
          seed_total  <= sum;
          for (int i = 0; i < `AA_NBR_W; i++) clus_nbr[i] <= 1'($urandom);
        end
        if (index % 100 == 0)
          $display("tb_clus_reduced: crossing %0d, %0d errors so far", index, errors);
      end
    end
    $display("tb_clus_reduced: %0d cycles checked, %0d mismatching, %0d cycles with upset raised",
             checked, errors, upsets);
    if (errors != 0 || checked == 0 || upsets != 0) begin
      $display("tb_clus_reduced: FAIL");
      $fatal(1, "tb_clus_reduced: %0d mismatching cycles", errors);
    end
    $display("tb_clus_reduced: PASS");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2 * 2 * (FIRST_CYCLE + CYCLES * (DIRECTED + RANDOM_CROSSINGS + 4) + RESULT_CYCLE));
    $fatal(1, "tb_clus_reduced: watchdog expired, FAIL");
  end

endmodule
