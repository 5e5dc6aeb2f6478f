// Seeding and clustering bench helpers
package aa_fe_pkg;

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

  function automatic int energy_of(energies_t energies, int site);
    return int'(energies[E_W*site+:E_W]);
  endfunction

  // Unpack the wide buses once
  function automatic energy_list_t unpack_energies(energies_t energies);
    energy_list_t list;
    for (int i = 0; i < NUM_CELLS; i++) list[i] = int'(energies[E_W*i+:E_W]);
    return list;
  endfunction

  // Reference model entry points
  import "DPI-C" function int aa_unit_seed(
    input int energy[NUM_CELLS],
    input longint rows[NUM_CELLS],
    input int threshold,
    output int seed[NUM_CLUS]
  );

  import "DPI-C" function void aa_unit_cluster(
    input int energy[NUM_CELLS],
    input int saturated[NUM_CELLS],
    input int total,
    input int bad_links,
    input longint rows[NUM_CELLS],
    input int seed[NUM_CLUS],
    output int ring[NUM_CLUS*NUM_CELLS],
    output longint sums[NUM_CLUS*4],
    output int counts[NUM_CLUS*4],
    output int link_error[NUM_CLUS],
    output int unclustered
  );

  typedef longint row_words_t[NUM_CELLS];

  function automatic row_words_t table_rows(table_t nbr);
    row_words_t rows;
    for (int i = 0; i < NUM_CELLS; i++) rows[i] = longint'(nbr[NUM_CELLS*i+:NUM_CELLS]);
    return rows;
  endfunction

  // Expected seeds from the model
  function automatic seeds_t find_seeds(energies_t energies, table_t nbr, int threshold);
    seeds_t result;
    energy_list_t e = unpack_energies(energies);
    row_words_t rows = table_rows(nbr);
    int seed[NUM_CLUS];
    result.idx = '0;
    result.valid = '0;
    result.candidates = aa_unit_seed(e, rows, threshold, seed);
    for (int k = 0; k < NUM_CLUS; k++) begin
      if (seed[k] >= 0) begin
        result.valid[k] = 1'b1;
        result.idx[IDX_W*k+:IDX_W] = IDX_W'(seed[k]);
      end
    end
    result.overflow = result.candidates > NUM_CLUS;
    return result;
  endfunction

  // Expected footprints, ownership, sums and counts from the model
  function automatic clusters_t build_clusters(energies_t energies, logic [NUM_CELLS-1:0] sat,
                                               logic [SUM_W-1:0] total, logic [11:0] link_bad,
                                               table_t nbr, logic [NUM_CLUS*IDX_W-1:0] idx,
                                               logic [NUM_CLUS-1:0] valid);
    clusters_t result;
    energy_list_t e = unpack_energies(energies);
    row_words_t rows = table_rows(nbr);
    int saturated[NUM_CELLS];
    int seed[NUM_CLUS];
    int ring[NUM_CLUS*NUM_CELLS];
    longint sums[NUM_CLUS*4];
    int counts[NUM_CLUS*4];
    int link_error[NUM_CLUS];
    int unclustered;
    result = '{default: '0};
    for (int i = 0; i < NUM_CELLS; i++) saturated[i] = int'(sat[i]);
    for (int k = 0; k < NUM_CLUS; k++) seed[k] = valid[k] ? int'(idx[IDX_W*k+:IDX_W]) : -1;
    aa_unit_cluster(e, saturated, int'(total), int'(link_bad), rows, seed, ring, sums, counts,
                    link_error, unclustered);
    for (int k = 0; k < NUM_CLUS; k++) begin
      for (int i = 0; i < NUM_CELLS; i++)
        result.ring[RINGS_W*k+2*i+:2] = 2'(ring[NUM_CELLS*k+i]);
      result.valid[k] = valid[k];
      result.seed_idx[IDX_W*k+:IDX_W] = valid[k] ? idx[IDX_W*k+:IDX_W] : '0;
      result.sum[SUM_W*k+:SUM_W] = SUM_W'(sums[4*k]);
      result.sum_r0[SUM_W*k+:SUM_W] = SUM_W'(sums[4*k+1]);
      result.sum_r1[SUM_W*k+:SUM_W] = SUM_W'(sums[4*k+2]);
      result.sum_r2[SUM_W*k+:SUM_W] = SUM_W'(sums[4*k+3]);
      result.cnt[COUNT_W*k+:COUNT_W] = COUNT_W'(counts[4*k]);
      result.cnt_r1[COUNT_W*k+:COUNT_W] = COUNT_W'(counts[4*k+1]);
      result.cnt_r2[COUNT_W*k+:COUNT_W] = COUNT_W'(counts[4*k+2]);
      result.cnt_sat[COUNT_W*k+:COUNT_W] = COUNT_W'(counts[4*k+3]);
      result.link_err[k] = link_error[k][0];
    end
    result.unclustered = SUM_W'(unclustered);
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
