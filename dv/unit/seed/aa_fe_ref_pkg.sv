// Seeding and clustering reference
package aa_fe_ref_pkg;

  localparam int NUM_CELLS = 48;
  localparam int NUM_CLUS = 3;
  localparam int E_W = 18;
  localparam int SUM_W = 24;
  localparam int IDX_W = 6;
  localparam int COUNT_W = 6;
  localparam int RINGS_W = 96;
  localparam int XST_SEED_OVF = 5;

  typedef logic [NUM_CELLS*E_W-1:0] energies_t;
  typedef logic [NUM_CELLS*NUM_CELLS-1:0] table_t;

  typedef struct {
    logic [NUM_CLUS*IDX_W-1:0] idx;
    logic [NUM_CLUS-1:0] valid;
    bit overflow;
    int candidates;
  } seeds_t;

  typedef struct {
    logic [NUM_CLUS*RINGS_W-1:0] ring;
    logic [NUM_CLUS-1:0] valid;
    logic [NUM_CLUS*IDX_W-1:0] seed_idx;
    logic [NUM_CLUS*SUM_W-1:0] sum;
    logic [NUM_CLUS*SUM_W-1:0] sum_r0;
    logic [NUM_CLUS*SUM_W-1:0] sum_r1;
    logic [NUM_CLUS*SUM_W-1:0] sum_r2;
    logic [NUM_CLUS*COUNT_W-1:0] cnt;
    logic [NUM_CLUS*COUNT_W-1:0] cnt_r1;
    logic [NUM_CLUS*COUNT_W-1:0] cnt_r2;
    logic [NUM_CLUS*COUNT_W-1:0] cnt_sat;
    logic [NUM_CLUS-1:0] link_err;
    logic [SUM_W-1:0] unclustered;
  } clusters_t;

  function automatic int energy_of(energies_t energies, int site);
    return int'(energies[E_W*site+:E_W]);
  endfunction

  function automatic bit neighbor(table_t nbr, int row, int column);
    return nbr[NUM_CELLS*row+column];
  endfunction

  // Local maxima above threshold, ranked by energy then index
  function automatic seeds_t find_seeds(energies_t energies, table_t nbr, int threshold);
    seeds_t result;
    bit candidate[NUM_CELLS];
    bit taken[NUM_CELLS];
    int best;
    result.idx = '0;
    result.valid = '0;
    result.candidates = 0;
    for (int i = 0; i < NUM_CELLS; i++) begin
      int ei = energy_of(energies, i);
      candidate[i] = (ei != 0) && (ei >= threshold);
      for (int j = 0; j < NUM_CELLS; j++) begin
        int ej = energy_of(energies, j);
        if (j != i && neighbor(nbr, i, j) && !(ei > ej || (ei == ej && i < j))) candidate[i] = 0;
      end
      if (candidate[i]) result.candidates++;
      taken[i] = 0;
    end
    for (int k = 0; k < NUM_CLUS; k++) begin
      best = -1;
      for (int i = 0; i < NUM_CELLS; i++) begin
        if (candidate[i] && !taken[i]) begin
          if (best < 0 || energy_of(energies, i) > energy_of(energies, best)) best = i;
        end
      end
      if (best >= 0) begin
        taken[best] = 1;
        result.valid[k] = 1'b1;
        result.idx[IDX_W*k+:IDX_W] = IDX_W'(best);
      end
    end
    result.overflow = result.candidates > NUM_CLUS;
    return result;
  endfunction

  // Footprints, ownership by rank, sums and counts
  function automatic clusters_t build_clusters(energies_t energies, logic [NUM_CELLS-1:0] sat,
                                               logic [SUM_W-1:0] total, logic [11:0] link_bad,
                                               table_t nbr, logic [NUM_CLUS*IDX_W-1:0] idx,
                                               logic [NUM_CLUS-1:0] valid);
    clusters_t result;
    int ring[NUM_CLUS][NUM_CELLS];  // -1 outside, else 0, 1 or 2
    int owner[NUM_CELLS];
    int seed[NUM_CLUS];
    longint clustered;
    result = '{default: '0};
    for (int c = 0; c < NUM_CLUS; c++) begin
      seed[c] = int'(idx[IDX_W*c+:IDX_W]);
      for (int x = 0; x < NUM_CELLS; x++) ring[c][x] = -1;
      if (!valid[c]) continue;
      ring[c][seed[c]] = 0;
      for (int x = 0; x < NUM_CELLS; x++) begin
        if (x != seed[c] && neighbor(nbr, seed[c], x)) ring[c][x] = 1;
      end
      for (int j = 0; j < NUM_CELLS; j++) begin
        if (ring[c][j] != 1) continue;
        for (int x = 0; x < NUM_CELLS; x++) begin
          if (neighbor(nbr, j, x) && ring[c][x] < 0) ring[c][x] = 2;
        end
      end
    end
    // Seeds first, then the lowest rank whose footprint holds the cell
    for (int x = 0; x < NUM_CELLS; x++) begin
      owner[x] = -1;
      for (int c = 0; c < NUM_CLUS; c++) if (valid[c] && seed[c] == x) owner[x] = c;
      if (owner[x] < 0) begin
        for (int c = NUM_CLUS - 1; c >= 0; c--) if (ring[c][x] >= 0) owner[x] = c;
      end
    end
    clustered = 0;
    for (int c = 0; c < NUM_CLUS; c++) begin
      longint sums[3];
      int counts[3];
      int count_all;
      int count_sat;
      sums = '{0, 0, 0};
      counts = '{0, 0, 0};
      count_all = 0;
      count_sat = 0;
      for (int x = 0; x < NUM_CELLS; x++) begin
        int e = energy_of(energies, x);
        if (ring[c][x] >= 0 && link_bad[x/4]) result.link_err[c] = 1'b1;
        if (owner[x] != c) continue;
        result.ring[RINGS_W*c+2*x+:2] = 2'(ring[c][x] + 1);
        sums[ring[c][x]] += e;
        if (e != 0) begin
          counts[ring[c][x]]++;
          count_all++;
        end
        if (sat[x]) count_sat++;
      end
      result.valid[c] = valid[c];
      result.seed_idx[IDX_W*c+:IDX_W] = valid[c] ? IDX_W'(seed[c]) : '0;
      result.sum_r0[SUM_W*c+:SUM_W] = SUM_W'(sums[0]);
      result.sum_r1[SUM_W*c+:SUM_W] = SUM_W'(sums[1]);
      result.sum_r2[SUM_W*c+:SUM_W] = SUM_W'(sums[2]);
      result.sum[SUM_W*c+:SUM_W] = SUM_W'(sums[0] + sums[1] + sums[2]);
      result.cnt[COUNT_W*c+:COUNT_W] = COUNT_W'(count_all);
      result.cnt_r1[COUNT_W*c+:COUNT_W] = COUNT_W'(counts[1]);
      result.cnt_r2[COUNT_W*c+:COUNT_W] = COUNT_W'(counts[2]);
      result.cnt_sat[COUNT_W*c+:COUNT_W] = COUNT_W'(count_sat);
      clustered += sums[0] + sums[1] + sums[2];
    end
    result.unclustered = SUM_W'(longint'(total) - clustered);
    return result;
  endfunction

  // Default hexagonal neighbor table
  function automatic int cell_u(int site);
    int index = 0;
    for (int v = 0; v < 8; v++) begin
      for (int u = 0; u < 8; u++) begin
        if (u - v >= -4 && u - v <= 3) begin
          if (index == site) return u;
          index++;
        end
      end
    end
    return -1;
  endfunction

  function automatic int cell_v(int site);
    int index = 0;
    for (int v = 0; v < 8; v++) begin
      for (int u = 0; u < 8; u++) begin
        if (u - v >= -4 && u - v <= 3) begin
          if (index == site) return v;
          index++;
        end
      end
    end
    return -1;
  endfunction

  function automatic table_t hex_table();
    table_t nbr = '0;
    for (int i = 0; i < NUM_CELLS; i++) begin
      for (int j = 0; j < NUM_CELLS; j++) begin
        int du = cell_u(j) - cell_u(i);
        int dv = cell_v(j) - cell_v(i);
        if ((du * du == 1 && dv == 0) || (du == 0 && dv * dv == 1) || (du == dv && du * du == 1))
          nbr[NUM_CELLS*i+j] = 1'b1;
      end
    end
    return nbr;
  endfunction

  function automatic int cell_at(int u, int v);
    for (int i = 0; i < NUM_CELLS; i++) if (cell_u(i) == u && cell_v(i) == v) return i;
    return -1;
  endfunction

endpackage
