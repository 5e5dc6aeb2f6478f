// Seed finder bench at the layout size
//
// Expected seeds come from the seeding routine of the C model, which is fixed at 48 cells.
// The bench pads every crossing to 48 cells with zero energy and empty neighbor rows and
// columns, so the cells past the reduced grid can be neither candidates nor neighbors.
`include "aa_defines.vh"

module tb_seed_reduced;
  import aa_fe_pkg::*;

  localparam int GRID = `AA_NUM_CELLS;
  localparam int LINKS = `AA_NUM_LINKS;
  localparam int CYCLES = `AA_CYCLES;
  localparam int FIRST_CYCLE = `AA_WIN_CLU_SEED;
  localparam int RESULT_CYCLE = `AA_T_SEED + 1;
  localparam int DIRECTED = 16;
  localparam int RANDOM_CROSSINGS = 800;
  localparam int MAX_REPORTS = 10;
  localparam int RESET_CYCLES = 4;
`ifdef AA_SEED_BCAST
  localparam int BCAST = `AA_SEED_BCAST;
`else
  localparam int BCAST = 4;
`endif

  typedef struct {
    string name;
    energies_t energy;
    logic [NUM_CELLS-1:0] sat;
    logic [SUM_W-1:0] total;
    logic [LINKS-1:0] link_bad;
    logic [11:0] bc;
    logic [7:0] status;
    logic [17:0] threshold;
    table_t nbr;
    seeds_t seeds;
  } crossing_t;

  logic clk;
  logic [2:0] rst_tree = 3'b111;
  wire upset;
  int upsets = 0;
  logic [`AA_PHASE_W-1:0] phase = '0;
  logic [`AA_ES_W-1:0] cal_energy;
  logic [`AA_NUM_CELLS-1:0] cal_sat;
  logic [`AA_SUM_W-1:0] cal_total;
  logic [`AA_NUM_LINKS-1:0] cal_link_bad;
  logic [`AA_BC_W-1:0] cal_bc;
  logic [`AA_XST_W-1:0] cal_status;
  logic [`AA_THR_W-1:0] seed_thr;
  logic [`AA_NBR_W-1:0] seed_nbr;
  wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx;
  wire [`AA_NUM_CLUS-1:0] seed_valid;
  wire [`AA_ES_W-1:0] seed_energy;
  wire [`AA_NUM_CELLS-1:0] seed_sat;
  wire [`AA_SUM_W-1:0] seed_total;
  wire [`AA_NUM_LINKS-1:0] seed_link_bad;
  wire [`AA_BC_W-1:0] seed_bc;
  wire [`AA_XST_W-1:0] seed_status;

  crossing_t crossings[$];
  int errors = 0;
  int checked = 0;
  int overflow_seen = 0;
  int last_beat_seeds = 0;
  int seed_histogram[4] = '{0, 0, 0, 0};

  aa_seed u_dut (
      .clk          (clk),
      .rst_tree     (rst_tree),
      .upset        (upset),
      .phase        (phase),
      .cal_energy   (cal_energy),
      .cal_sat      (cal_sat),
      .cal_total    (cal_total),
      .cal_link_bad (cal_link_bad),
      .cal_bc       (cal_bc),
      .cal_status   (cal_status),
      .seed_thr     (seed_thr),
      .seed_nbr     (seed_nbr),
      .seed_idx     (seed_idx),
      .seed_valid   (seed_valid),
      .seed_energy  (seed_energy),
      .seed_sat     (seed_sat),
      .seed_total   (seed_total),
      .seed_link_bad(seed_link_bad),
      .seed_bc      (seed_bc),
      .seed_status  (seed_status)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  table_t hex;

  // Stimulus helpers
  function automatic int random_energy(int top);
    return $urandom_range(top, 0);
  endfunction

  function automatic void set_energy(ref crossing_t x, input int site, input int value);
    if (site >= GRID) $fatal(1, "tb_seed_reduced: %s names cell %0d off the grid", x.name, site);
    x.energy[E_W*site+:E_W] = E_W'(value);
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

  // Place a peak with a falling ring around it
  function automatic void add_shower(ref crossing_t x, input int center, input int peak);
    set_energy(x, center, peak);
    for (int j = 0; j < GRID; j++) begin
      if (j != center && x.nbr[NUM_CELLS*center+j] && energy_of(x.energy, j) < peak / 4)
        set_energy(x, j, $urandom_range(peak / 4, 0));
    end
  endfunction

  // Directed crossings on the reduced grid
  function automatic crossing_t directed_crossing(int kind);
    crossing_t x;
    int centers[4];
    x.energy = '0;
    x.sat = '0;
    x.threshold = '0;
    x.nbr = hex;
    case (kind)
      0: begin
        x.name = "equal adjacent seeds";
        set_energy(x, cell_at(2, 2), 5000);
        set_energy(x, cell_at(3, 2), 5000);
      end
      1: begin
        x.name = "equal adjacent seeds, diagonal";
        set_energy(x, cell_at(2, 2), 70000);
        set_energy(x, cell_at(1, 1), 70000);
        set_energy(x, cell_at(6, 3), 10);
      end
      2: begin
        x.name = "seed in ring 2 of a higher seed";
        set_energy(x, cell_at(1, 2), 9000);
        set_energy(x, cell_at(2, 2), 3000);
        set_energy(x, cell_at(3, 2), 5000);
        set_energy(x, cell_at(0, 2), 2000);
      end
      3, 4: begin
        x.name  = (kind == 3) ? "exactly three seeds" : "four seeds";
        centers = '{cell_at(0, 0), cell_at(4, 1), cell_at(5, 3), cell_at(1, 4)};
        for (int c = 0; c < kind; c++) add_shower(x, centers[c], 2000 * (c + 1));
      end
      5: begin
        x.name = "five equal seeds";
        set_energy(x, cell_at(0, 0), 777);
        set_energy(x, cell_at(3, 0), 777);
        set_energy(x, cell_at(3, 2), 777);
        set_energy(x, cell_at(6, 3), 777);
        set_energy(x, cell_at(0, 4), 777);
      end
      6: begin
        x.name = "all cells at maximum";
        for (int i = 0; i < GRID; i++) set_energy(x, i, 262143);
      end
      7: begin
        x.name = "dense table, all saturated";
        for (int i = 0; i < GRID; i++) set_energy(x, i, 262143);
        x.nbr = grid_table('1);
      end
      8: x.name = "empty crossing";
      9: begin
        x.name = "threshold edges";
        x.threshold = 18'd1000;
        set_energy(x, cell_at(0, 0), 999);
        set_energy(x, cell_at(4, 1), 1000);
        set_energy(x, cell_at(3, 3), 1001);
      end
      10: begin
        x.name = "empty table, random energies";
        x.nbr  = '0;
        for (int i = 0; i < GRID; i++) set_energy(x, i, random_energy(50));
      end
      11: begin
        x.name = "empty table, equal energies";
        x.nbr  = '0;
        for (int i = 0; i < GRID; i++) set_energy(x, i, 42);
      end
      12: begin
        x.name = "empty table, best at the top indices";
        x.nbr  = '0;
        for (int i = 0; i < GRID; i++) set_energy(x, i, i + 1);
      end
      13: begin
        x.name = "self bits only";
        x.nbr  = '0;
        for (int i = 0; i < GRID; i++) x.nbr[NUM_CELLS*i+i] = 1'b1;
        set_energy(x, GRID - 1, 5);
        set_energy(x, GRID - 2, 5);
      end
      14: begin
        x.name = "seeds in the last broadcast beat";
        set_energy(x, GRID - 1, 40000);
        set_energy(x, GRID - 2, 40000);
        set_energy(x, cell_at(0, 0), 30000);
      end
      default: begin
        x.name = "asymmetric table";
        x.nbr = '0;
        x.nbr[NUM_CELLS*10+11] = 1'b1;
        set_energy(x, 10, 100);
        set_energy(x, 11, 200);
      end
    endcase
    return x;
  endfunction

  // Random crossings over several energy and table styles
  function automatic crossing_t random_crossing(int number);
    crossing_t x;
    int style = $urandom_range(5, 0);
    int table_style = $urandom_range(9, 0);
    x.name = $sformatf("random %0d", number);
    x.energy = '0;
    x.sat = '0;
    x.threshold = '0;
    case (table_style)
      0: x.nbr = random_table(10);
      1: x.nbr = random_table(40);
      2: x.nbr = random_table(90);
      3: x.nbr = random_table(3);
      default: x.nbr = hex;
    endcase
    case (style)
      0: for (int i = 0; i < GRID; i++) set_energy(x, i, random_energy(262143));
      1: for (int i = 0; i < GRID; i++) set_energy(x, i, random_energy(3));
      2: begin
        int showers = $urandom_range(6, 1);
        for (int s = 0; s < showers; s++)
        add_shower(x, $urandom_range(GRID - 1, 0), $urandom_range(262143, 1));
      end
      3: begin
        for (int i = 0; i < GRID; i++)
        if ($urandom_range(3, 0) == 0) set_energy(x, i, 1000 * $urandom_range(4, 1));
      end
      4: for (int i = 0; i < GRID; i++) set_energy(x, i, random_energy(40));
      default: begin
        for (int i = 0; i < GRID; i++)
        set_energy(x, i, ($urandom_range(7, 0) == 0) ? 262143 : random_energy(2000));
      end
    endcase
    if ($urandom_range(3, 0) == 0) x.threshold = 18'(random_energy(3000));
    return x;
  endfunction

  // Fill in the record fields and the expected seeds
  function automatic void complete(ref crossing_t x);
    longint sum = 0;
    for (int i = 0; i < GRID; i++) begin
      sum += longint'(energy_of(x.energy, i));
      if (energy_of(x.energy, i) == 262143 && $urandom_range(3, 0) != 0) x.sat[i] = 1'b1;
    end
    x.total = SUM_W'(sum);
    x.link_bad = LINKS'($urandom);
    x.bc = 12'($urandom);
    x.status = 8'($urandom) & ~(8'd1 << XST_SEED_OVF);
    x.seeds = find_seeds(x.energy, x.nbr, int'(x.threshold));
  endfunction

  // Compare one cycle of outputs with the expected crossing
  task automatic check(int index, int cycle);
    crossing_t x = crossings[index];
    logic [7:0] status = x.status | (8'(x.seeds.overflow) << XST_SEED_OVF);
    bit bad = 0;
    if (seed_idx !== x.seeds.idx || seed_valid !== x.seeds.valid) bad = 1;
    if (seed_energy !== x.energy[`AA_ES_W-1:0] || seed_sat !== x.sat[GRID-1:0]) bad = 1;
    if (seed_total !== x.total || seed_link_bad !== x.link_bad) bad = 1;
    if (seed_bc !== x.bc || seed_status !== status) bad = 1;
    checked++;
    if (bad) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("tb_seed_reduced: MISMATCH crossing %0d (%s) cycle %0d", index, x.name, cycle);
        $display("  idx   got %h exp %h", seed_idx, x.seeds.idx);
        $display("  valid got %b exp %b", seed_valid, x.seeds.valid);
        $display("  status got %h exp %h, candidates %0d", seed_status, status, x.seeds.candidates);
      end
    end
  endtask

  // Drive each crossing through its window and check the result window
  initial begin
    int total_cycles;
    void'($urandom(23));
    $display("tb_seed_reduced: %0d cells, %0d links, %0d cells per broadcast beat", GRID, LINKS,
             BCAST);
    hex = grid_table(hex_table());
    for (int n = 0; n < DIRECTED + RANDOM_CROSSINGS; n++) begin
      crossing_t x;
      x = (n < DIRECTED) ? directed_crossing(n) : random_crossing(n - DIRECTED);
      complete(x);
      crossings.push_back(x);
    end

    // Tally the seed counts and the seeds found in the last beat
    foreach (crossings[i]) begin
      automatic int n = 0;
      for (int k = 0; k < NUM_CLUS; k++) begin
        n += crossings[i].seeds.valid[k];
        if (crossings[i].seeds.valid[k] &&
            int'(crossings[i].seeds.idx[IDX_W*k+:IDX_W]) >= GRID - BCAST)
          last_beat_seeds++;
      end
      seed_histogram[n]++;
      if (crossings[i].seeds.overflow) overflow_seen++;
    end
    $display("tb_seed_reduced: %0d crossings, seeds 0/1/2/3: %0d/%0d/%0d/%0d, overflow %0d",
             crossings.size(), seed_histogram[0], seed_histogram[1], seed_histogram[2],
             seed_histogram[3], overflow_seen);
    $display("tb_seed_reduced: %0d seeds in the last broadcast beat", last_beat_seeds);
    if (overflow_seen == 0 || seed_histogram[0] == 0 || seed_histogram[3] == 0 ||
        last_beat_seeds == 0)
      $fatal(1, "tb_seed_reduced: a seed count or the last beat was not reached, FAIL");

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
          cal_energy   <= crossings[index].energy[`AA_ES_W-1:0];
          cal_sat      <= crossings[index].sat[GRID-1:0];
          cal_total    <= crossings[index].total;
          cal_link_bad <= crossings[index].link_bad;
          cal_bc       <= crossings[index].bc;
          cal_status   <= crossings[index].status;
          seed_thr     <= crossings[index].threshold;
          seed_nbr     <= port_table(crossings[index].nbr);
        end else begin
          for (int i = 0; i < `AA_ES_W; i++) cal_energy[i] <= 1'($urandom);
          for (int i = 0; i < `AA_NBR_W; i++) seed_nbr[i] <= 1'($urandom);
        end
        if (index % 100 == 0)
          $display("tb_seed_reduced: crossing %0d, %0d errors so far", index, errors);
      end
    end
    $display("tb_seed_reduced: %0d cycles checked, %0d mismatching, %0d cycles with upset raised",
             checked, errors, upsets);
    if (errors != 0 || checked == 0 || upsets != 0) begin
      $display("tb_seed_reduced: FAIL");
      $fatal(1, "tb_seed_reduced: %0d mismatching cycles", errors);
    end
    $display("tb_seed_reduced: PASS");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2 * 2 * (FIRST_CYCLE + CYCLES * (DIRECTED + RANDOM_CROSSINGS + 40) + RESULT_CYCLE));
    $fatal(1, "tb_seed_reduced: watchdog expired, FAIL");
  end

endmodule
