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

  localparam int ROW_START[9] = '{0, 4, 9, 15, 22, 30, 37, 43, 48};

  typedef int energy_list_t[NUM_CELLS];
  typedef bit row_list_t[NUM_CELLS][NUM_CELLS];

  function automatic int energy_of(energies_t energies, int site);
    return int'(energies[E_W*site+:E_W]);
  endfunction

  // Unpack the wide buses once
  function automatic energy_list_t unpack_energies(energies_t energies);
    energy_list_t list;
    for (int i = 0; i < NUM_CELLS; i++) list[i] = int'(energies[E_W*i+:E_W]);
    return list;
  endfunction

  function automatic row_list_t unpack_table(table_t nbr);
    row_list_t rows;
    for (int i = 0; i < NUM_CELLS; i++)
      for (int j = 0; j < NUM_CELLS; j++) rows[i][j] = nbr[NUM_CELLS*i+j];
    return rows;
  endfunction

  // Local maxima above threshold, ranked by energy then index
  function automatic seeds_t find_seeds(energies_t energies, table_t nbr, int threshold);
    seeds_t result;
    energy_list_t e = unpack_energies(energies);
    row_list_t rows = unpack_table(nbr);
    bit candidate[NUM_CELLS];
    bit taken[NUM_CELLS];
    int best;
    result.idx = '0;
    result.valid = '0;
    result.candidates = 0;
    for (int i = 0; i < NUM_CELLS; i++) begin
      candidate[i] = (e[i] != 0) && (e[i] >= threshold);
      for (int j = 0; j < NUM_CELLS; j++) begin
        if (j != i && rows[i][j] && !(e[i] > e[j] || (e[i] == e[j] && i < j))) candidate[i] = 0;
      end
      if (candidate[i]) result.candidates++;
      taken[i] = 0;
    end
    for (int k = 0; k < NUM_CLUS; k++) begin
      best = -1;
      for (int i = 0; i < NUM_CELLS; i++) begin
        if (candidate[i] && !taken[i] && (best < 0 || e[i] > e[best])) best = i;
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
    energy_list_t e = unpack_energies(energies);
    row_list_t rows = unpack_table(nbr);
    int ring[NUM_CLUS][NUM_CELLS];  // -1 outside, else 0, 1 or 2
    int owner[NUM_CELLS];
    int seed[NUM_CLUS];
    longint clustered;
    longint sums[NUM_CLUS][3];
    int counts[NUM_CLUS][3];
    int count_all[NUM_CLUS];
    int count_sat[NUM_CLUS];
    result = '{default: '0};
    for (int c = 0; c < NUM_CLUS; c++) begin
      seed[c] = int'(idx[IDX_W*c+:IDX_W]);
      for (int x = 0; x < NUM_CELLS; x++) ring[c][x] = -1;
      if (valid[c]) begin
        ring[c][seed[c]] = 0;
        for (int x = 0; x < NUM_CELLS; x++) begin
          if (x != seed[c] && rows[seed[c]][x]) ring[c][x] = 1;
        end
        for (int j = 0; j < NUM_CELLS; j++) begin
          for (int x = 0; x < NUM_CELLS; x++) begin
            if (ring[c][j] == 1 && rows[j][x] && ring[c][x] < 0) ring[c][x] = 2;
          end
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
      for (int r = 0; r < 3; r++) begin
        sums[c][r] = 0;
        counts[c][r] = 0;
      end
      count_all[c] = 0;
      count_sat[c] = 0;
    end
    for (int x = 0; x < NUM_CELLS; x++) begin
      for (int c = 0; c < NUM_CLUS; c++) begin
        if (ring[c][x] >= 0 && link_bad[x/4]) result.link_err[c] = 1'b1;
      end
      if (owner[x] >= 0) begin
        result.ring[RINGS_W*owner[x]+2*x+:2] = 2'(ring[owner[x]][x] + 1);
        sums[owner[x]][ring[owner[x]][x]] += longint'(e[x]);
        if (e[x] != 0) begin
          counts[owner[x]][ring[owner[x]][x]]++;
          count_all[owner[x]]++;
        end
        if (sat[x]) count_sat[owner[x]]++;
      end
    end
    for (int c = 0; c < NUM_CLUS; c++) begin
      result.valid[c] = valid[c];
      result.seed_idx[IDX_W*c+:IDX_W] = valid[c] ? IDX_W'(seed[c]) : '0;
      result.sum_r0[SUM_W*c+:SUM_W] = SUM_W'(sums[c][0]);
      result.sum_r1[SUM_W*c+:SUM_W] = SUM_W'(sums[c][1]);
      result.sum_r2[SUM_W*c+:SUM_W] = SUM_W'(sums[c][2]);
      result.sum[SUM_W*c+:SUM_W] = SUM_W'(sums[c][0] + sums[c][1] + sums[c][2]);
      result.cnt[COUNT_W*c+:COUNT_W] = COUNT_W'(count_all[c]);
      result.cnt_r1[COUNT_W*c+:COUNT_W] = COUNT_W'(counts[c][1]);
      result.cnt_r2[COUNT_W*c+:COUNT_W] = COUNT_W'(counts[c][2]);
      result.cnt_sat[COUNT_W*c+:COUNT_W] = COUNT_W'(count_sat[c]);
      clustered += sums[c][0] + sums[c][1] + sums[c][2];
    end
    result.unclustered = SUM_W'(longint'(total) - clustered);
    return result;
  endfunction

  // Grid coordinates from the row layout
  function automatic int cell_v(int site);
    int v = 0;
    for (int row = 1; row < 8; row++) if (site >= ROW_START[row]) v = row;
    return v;
  endfunction

  function automatic int cell_u(int site);
    int v = cell_v(site);
    return site - ROW_START[v] + ((v > 4) ? v - 4 : 0);
  endfunction

  function automatic int cell_at(int u, int v);
    return ROW_START[v] + u - ((v > 4) ? v - 4 : 0);
  endfunction

  // Default hexagonal neighbor table
  function automatic table_t hex_table();
    table_t nbr = '0;
    int u[NUM_CELLS];
    int v[NUM_CELLS];
    for (int i = 0; i < NUM_CELLS; i++) begin
      u[i] = cell_u(i);
      v[i] = cell_v(i);
    end
    for (int i = 0; i < NUM_CELLS; i++) begin
      for (int j = 0; j < NUM_CELLS; j++) begin
        int du = u[j] - u[i];
        int dv = v[j] - v[i];
        if ((du * du == 1 && dv == 0) || (du == 0 && dv * dv == 1) || (du == dv && du * du == 1))
          nbr[NUM_CELLS*i+j] = 1'b1;
      end
    end
    return nbr;
  endfunction

endpackage
