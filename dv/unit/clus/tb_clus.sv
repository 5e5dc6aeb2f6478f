// Cluster builder unit bench
`include "aa_defines.vh"

module tb_clus;
  import aa_fe_pkg::*;

  localparam int CYCLES = `AA_CYCLES;
  localparam int FIRST_CYCLE = `AA_WIN_CLU_CLUS;
  localparam int RESULT_CYCLE = `AA_T_CLUS + 1;
  localparam int DIRECTED = 10;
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
    x.energy[E_W*site+:E_W] = E_W'(value);
  endfunction

  function automatic void set_seed(ref crossing_t x, input int slot, input int site);
    x.idx[IDX_W*slot+:IDX_W] = IDX_W'(site);
    x.valid[slot] = 1'b1;
  endfunction

  function automatic table_t random_table(int percent);
    table_t nbr;
    for (int i = 0; i < NUM_CELLS * NUM_CELLS; i++) nbr[i] = ($urandom_range(99, 0) < percent);
    return nbr;
  endfunction

  // Directed crossings with hand-placed seeds
  function automatic crossing_t directed_crossing(int kind);
    crossing_t x;
    x.energy = '0;
    x.sat = '0;
    x.link_bad = '0;
    x.nbr = hex;
    x.idx = '0;
    x.valid = '0;
    for (int i = 0; i < NUM_CELLS; i++) set_energy(x, i, random_energy(500));
    case (kind)
      0: begin
        x.name = "two equal adjacent seeds";
        set_energy(x, cell_at(3, 3), 5000);
        set_energy(x, cell_at(4, 3), 5000);
        set_seed(x, 0, cell_at(3, 3));
        set_seed(x, 1, cell_at(4, 3));
      end
      1: begin
        x.name = "seed in ring 2 of a higher seed";
        set_energy(x, cell_at(3, 4), 9000);
        set_energy(x, cell_at(5, 4), 5000);
        set_seed(x, 0, cell_at(3, 4));
        set_seed(x, 1, cell_at(5, 4));
      end
      2: begin
        x.name = "three overlapping footprints";
        set_seed(x, 0, cell_at(3, 3));
        set_seed(x, 1, cell_at(5, 3));
        set_seed(x, 2, cell_at(4, 5));
      end
      3: begin
        x.name = "all cells at maximum, one seed";
        x.energy = {NUM_CELLS{18'h3FFFF}};
        x.sat = '1;
        set_seed(x, 0, 0);
      end
      4: begin
        x.name = "all cells at maximum, three seeds";
        x.energy = {NUM_CELLS{18'h3FFFF}};
        x.sat = '1;
        set_seed(x, 0, 22);
        set_seed(x, 1, 3);
        set_seed(x, 2, 47);
      end
      5: begin
        x.name = "dense table, every cell saturated";
        x.energy = {NUM_CELLS{18'h3FFFF}};
        x.sat = '1;
        x.nbr = '1;
        set_seed(x, 0, 5);
        set_seed(x, 1, 20);
        set_seed(x, 2, 40);
      end
      6: begin
        x.name = "no seeds";
      end
      7: begin
        x.name = "bad link inside a footprint only";
        set_seed(x, 0, cell_at(3, 3));
        set_seed(x, 1, cell_at(4, 4));
        x.link_bad[cell_at(3, 1)/4] = 1'b1;
      end
      8: begin
        x.name = "one-way table";
        x.nbr = '0;
        x.nbr[NUM_CELLS*10+11] = 1'b1;
        x.nbr[NUM_CELLS*11+12] = 1'b1;
        x.nbr[NUM_CELLS*12+10] = 1'b1;
        set_seed(x, 0, 12);
        set_seed(x, 1, 10);
      end
      default: begin
        x.name = "seed row holds itself";
        for (int i = 0; i < NUM_CELLS; i++) x.nbr[NUM_CELLS*i+i] = 1'b1;
        set_seed(x, 0, 30);
        set_seed(x, 1, 32);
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
    x.link_bad = ($urandom_range(2, 0) == 0) ? 12'($urandom) : '0;
    x.idx = '0;
    x.valid = '0;
    case (table_style)
      0: x.nbr = random_table(8);
      1: x.nbr = random_table(30);
      2: x.nbr = random_table(95);
      default: x.nbr = hex;
    endcase
    case (style)
      0: for (int i = 0; i < NUM_CELLS; i++) set_energy(x, i, random_energy(262143));
      1: for (int i = 0; i < NUM_CELLS; i++) set_energy(x, i, random_energy(3));
      2: begin
        for (int i = 0; i < NUM_CELLS; i++)
        if ($urandom_range(2, 0) == 0) set_energy(x, i, random_energy(20000));
      end
      default: begin
        for (int i = 0; i < NUM_CELLS; i++)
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
        int site = $urandom_range(NUM_CELLS - 1, 0);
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
    for (int i = 0; i < NUM_CELLS; i++) begin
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
    bit bad = 0;
    if (clus_ring !== e.ring || clus_valid !== e.valid || clus_seed_idx !== e.seed_idx) bad = 1;
    if (clus_sum !== e.sum || clus_sum_r0 !== e.sum_r0 || clus_sum_r1 !== e.sum_r1 ||
        clus_sum_r2 !== e.sum_r2)
      bad = 1;
    if (clus_cnt !== e.cnt || clus_cnt_r1 !== e.cnt_r1 || clus_cnt_r2 !== e.cnt_r2 ||
        clus_cnt_sat !== e.cnt_sat)
      bad = 1;
    if (clus_link_err !== e.link_err || clus_unclustered !== e.unclustered) bad = 1;
    if (clus_total !== x.total || clus_energy !== x.energy || clus_bc !== x.bc ||
        clus_status !== x.status)
      bad = 1;
    checked++;
    if (bad) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("tb_clus: MISMATCH crossing %0d (%s) cycle %0d", index, x.name, cycle);
        $display("  seeds %h valid %b", x.idx, x.valid);
        $display("  ring got %h", clus_ring);
        $display("       exp %h", e.ring);
        $display("  sum got %h exp %h", clus_sum, e.sum);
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
    void'($urandom(11));
    $display("tb_clus: building crossings");
    hex = hex_table();
    for (int n = 0; n < DIRECTED + RANDOM_CROSSINGS; n++) begin
      crossing_t x;
      x = (n < DIRECTED) ? directed_crossing(n) : random_crossing(n - DIRECTED);
      complete(x);
      crossings.push_back(x);
    end
    foreach (crossings[i]) begin
      for (int c = 1; c < NUM_CLUS; c++) begin
        for (int x = 0; x < NUM_CELLS; x++) begin
          if (crossings[i].expected.ring[RINGS_W*c+2*x+:2] != 2'd0 &&
              crossings[i].expected.ring[2*x+:2] == 2'd0)
            shared_cells++;
        end
      end
      if (crossings[i].expected.link_err != '0) link_err_seen++;
    end
    $display("tb_clus: %0d crossings, %0d cells owned below rank 0, %0d with a link error",
             crossings.size(), shared_cells, link_err_seen);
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
          seed_energy   <= crossings[index].energy;
          seed_sat      <= crossings[index].sat;
          seed_total    <= crossings[index].total;
          seed_link_bad <= crossings[index].link_bad;
          seed_bc       <= crossings[index].bc;
          seed_status   <= crossings[index].status;
          clus_nbr      <= crossings[index].nbr;
        end else begin
          seed_energy <= {24{36'($urandom)}};
          clus_nbr    <= {72{$urandom}};
        end
        if (index % 100 == 0) $display("tb_clus: crossing %0d, %0d errors so far", index, errors);
      end
    end
    $display("tb_clus: %0d cycles checked, %0d mismatching, %0d cycles with upset raised", checked,
             errors, upsets);
    if (errors != 0 || checked == 0 || upsets != 0) begin
      $display("tb_clus: FAIL");
      $fatal(1, "tb_clus: %0d mismatching cycles", errors);
    end
    $display("tb_clus: PASS");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2 * 2 * (FIRST_CYCLE + CYCLES * (DIRECTED + RANDOM_CROSSINGS + 4) + RESULT_CYCLE));
    $fatal(1, "tb_clus: watchdog expired, FAIL");
  end

endmodule
