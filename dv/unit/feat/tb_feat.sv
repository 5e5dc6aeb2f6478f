// Feature extraction unit testbench
//
// The reference model is fixed at 48 cells. At the layout size the bench pads each crossing
// with empty cells, folds the directed cells into the smaller grid, and expects zero for the
// features and cluster slots that the size defines remove.
`timescale 1ns / 1ps
`include "aa_defines.vh"

module tb_feat;

  localparam int NC = `AA_NUM_CLUS;
  localparam int NF = `AA_NUM_FEAT;
  localparam int NCELL = `AA_NUM_CELLS;
  localparam int MODEL_CELLS = 48;
`ifdef AA_FEAT_CLUSTERS
  localparam int CLUSTERS = `AA_FEAT_CLUSTERS;
`else
  localparam int CLUSTERS = NC;
`endif
`ifdef AA_FEAT_KEPT
  localparam int KEPT = `AA_FEAT_KEPT;
`else
  localparam int KEPT = (1 << NF) - 1;
`endif
  localparam bit ALL_KEPT = (KEPT == (1 << NF) - 1);
  localparam int F_U_MEAN = 4;
  localparam int F_V_MEAN = 5;
  localparam int F_COV_UV = 8;
  localparam int CROSSINGS = 1600;
  localparam int DIRECTED = 16;
  localparam int FIRST_INPUT = `AA_T_CLUS + 1;
  localparam int FIRST_FEAT_BUS = `AA_WIN_FEAT;
  localparam int FIRST_CHECK = `AA_T_FEAT + 1;
  localparam int HOLD = `AA_CYCLES - 1;
  localparam int RESET_CYCLES = 4;
  localparam int MAX_CYCLES = `AA_CYCLES * (CROSSINGS + 8);
  localparam int E_MAX = (1 << `AA_E_W) - 1;
  localparam int RESULT_MAX = 511;
  localparam int RESULT_MIN = -512;

`ifdef AA_NO_SHAPE
  localparam bit NO_SHAPE = 1'b1;
`else
  localparam bit NO_SHAPE = 1'b0;
`endif

  logic clk;
  logic [2:0] rst_tree = 3'b111;
  wire upset;
  int upsets;
  logic [`AA_PHASE_W-1:0] phase;
  logic [NC*`AA_RINGS_W-1:0] clus_ring;
  logic [NC-1:0] clus_valid;
  logic [NC*`AA_CELL_IDX_W-1:0] clus_seed_idx;
  logic [NC*`AA_SUM_W-1:0] clus_sum;
  logic [NC*`AA_SUM_W-1:0] clus_sum_r0;
  logic [NC*`AA_SUM_W-1:0] clus_sum_r1;
  logic [NC*`AA_SUM_W-1:0] clus_sum_r2;
  logic [NC*`AA_COUNT_W-1:0] clus_cnt;
  logic [NC*`AA_COUNT_W-1:0] clus_cnt_r1;
  logic [NC*`AA_COUNT_W-1:0] clus_cnt_r2;
  logic [NC*`AA_COUNT_W-1:0] clus_cnt_sat;
  logic [NC-1:0] clus_link_err;
  logic [`AA_SUM_W-1:0] clus_unclustered;
  logic [`AA_SUM_W-1:0] clus_total;
  logic [`AA_ES_W-1:0] clus_energy;
  logic [`AA_BC_W-1:0] clus_bc;
  logic [`AA_XST_W-1:0] clus_status;
  logic [NF*`AA_FEAT_OFFSET_W-1:0] feat_offset;
  logic [NF*`AA_FEAT_SCALE_W-1:0] feat_scale;
  logic [NF*`AA_SHIFT_W-1:0] feat_shift;
  wire [NC*`AA_FEATS_W-1:0] feat_x;
  wire [NC-1:0] feat_valid;
  wire [NC-1:0] feat_sat;
  wire [NC*`AA_SUM_W-1:0] sb_energy;
  wire [NC*`AA_UBAR_W-1:0] sb_u;
  wire [NC*`AA_UBAR_W-1:0] sb_v;
  wire [NC-1:0] sb_link_err;
  wire [`AA_BC_W-1:0] sb_bc;
  wire [`AA_XST_W-1:0] sb_status;

  aa_feat u_dut (
      .clk             (clk),
      .rst_tree        (rst_tree),
      .upset           (upset),
      .phase           (phase),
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
      .feat_offset     (feat_offset),
      .feat_scale      (feat_scale),
      .feat_shift      (feat_shift),
      .feat_x          (feat_x),
      .feat_valid      (feat_valid),
      .feat_sat        (feat_sat),
      .sb_energy       (sb_energy),
      .sb_u            (sb_u),
      .sb_v            (sb_v),
      .sb_link_err     (sb_link_err),
      .sb_bc           (sb_bc),
      .sb_status       (sb_status)
  );

  initial clk = 1'b0;

  always #1 clk = ~clk;

  // Stimulus of every crossing
  int unsigned cell_energy[CROSSINGS][NCELL];
  bit [1:0] ring_code[CROSSINGS][NC][NCELL];
  bit slot_valid[CROSSINGS][NC];
  int seed_index[CROSSINGS][NC];
  int unsigned sum_all[CROSSINGS][NC];
  int unsigned sum_ring[CROSSINGS][NC][3];
  int count_all[CROSSINGS][NC];
  int count_ring[CROSSINGS][NC][3];
  int count_sat[CROSSINGS][NC];
  bit link_err[CROSSINGS][NC];
  int unsigned total[CROSSINGS];
  int unsigned unclustered[CROSSINGS];
  int bc[CROSSINGS];
  int status[CROSSINGS];
  int offset[CROSSINGS][NF];
  int scale[CROSSINGS][NF];
  int shift[CROSSINGS][NF];

  // Expected results
  int expect_feature[CROSSINGS][NC][NF];
  bit expect_sat[CROSSINGS][NC];
  int expect_mean[CROSSINGS][NC][2];

  // Coverage tallies
  int hits_clip_high;
  int hits_clip_low;
  int hits_exact_recip;
  int hits_negative_cov;
  int hits_empty;
  int hits_shift_zero;
  int hits_shift_max;
  int hits_full_energy;
  int hits_single_cell;
  int hits_mean_fraction;
  int hits_mean_high;
  int clusters_checked;
  int errors;

  // Reference model entry point
  import "DPI-C" function void aa_unit_features(
    input int energy[MODEL_CELLS],
    input int ring[NC*MODEL_CELLS],
    input int seed[NC],
    input longint sums[NC*4],
    input int counts[NC*4],
    input int link_error[NC],
    input int total,
    input int unclustered,
    input int overflow,
    input int offset[NF],
    input int scale[NF],
    input int shift[NF],
    output int feat[NC*NF],
    output int raw[NC*NF],
    output int clip[NC*NF],
    output int flags[NC],
    output int ubar[NC],
    output int vbar[NC]
  );

  // Expected features of crossing n from the model
  function automatic void compute_expected(int n);
    int energy[MODEL_CELLS];
    int ring[NC*MODEL_CELLS];
    int seed[NC];
    longint sums[NC*4];
    int counts[NC*4];
    int link_error[NC];
    int feat[NC*NF];
    int raw[NC*NF];
    int clip[NC*NF];
    int flags[NC];
    int ubar[NC];
    int vbar[NC];

    energy = '{default: 0};
    ring = '{default: 0};
    for (int i = 0; i < NCELL; i++) energy[i] = int'(cell_energy[n][i]);
    for (int c = 0; c < NC; c++) begin
      longint e = 0;
      for (int i = 0; i < NCELL; i++) begin
        ring[MODEL_CELLS*c+i] = int'(ring_code[n][c][i]);
        if (ring_code[n][c][i] != `AA_RING_NONE) e += cell_energy[n][i];
      end
      if (slot_valid[n][c] && e != longint'(sum_all[n][c]))
        $fatal(1, "stimulus crossing %0d cluster %0d sum mismatch", n, c);
      seed[c] = slot_valid[n][c] ? seed_index[n][c] : -1;
      sums[4*c] = sum_all[n][c];
      for (int r = 0; r < 3; r++) sums[4*c+1+r] = sum_ring[n][c][r];
      counts[4*c] = count_all[n][c];
      counts[4*c+1] = count_ring[n][c][1];
      counts[4*c+2] = count_ring[n][c][2];
      counts[4*c+3] = count_sat[n][c];
      link_error[c] = int'(link_err[n][c]);
    end
    aa_unit_features(energy, ring, seed, sums, counts, link_error, int'(total[n]),
                     int'(unclustered[n]), (status[n] >> `AA_XST_SEED_OVF) & 1, offset[n], scale[n],
                     shift[n], feat, raw, clip, flags, ubar, vbar);

    for (int c = 0; c < NC; c++) begin
      bit clipped = 1'b0;
      expect_mean[n][c][0] = KEPT[F_U_MEAN] ? ubar[c] : 0;
      expect_mean[n][c][1] = KEPT[F_V_MEAN] ? vbar[c] : 0;
      for (int f = 0; f < NF; f++) begin
        expect_feature[n][c][f] = KEPT[f] ? feat[NF*c+f] : 0;
        if (KEPT[f] && clip[NF*c+f] != 0) clipped = 1'b1;
      end
      expect_sat[n][c] = ALL_KEPT ? flags[c][`AA_FLAG_FEAT_SAT] : clipped;

      // Expect the slots that are not computed to be captured as empty
      if (c >= CLUSTERS) begin
        expect_sat[n][c]  = 1'b0;
        expect_mean[n][c] = '{0, 0};
        for (int f = 0; f < NF; f++) expect_feature[n][c][f] = 0;
        continue;
      end
      if (!slot_valid[n][c]) begin
        hits_empty++;
        continue;
      end

      // Tally the corner cases reached
      if ((sum_all[n][c] & (sum_all[n][c] - 1)) == 0) hits_exact_recip++;
      if (raw[NF*c+F_COV_UV] < 0) hits_negative_cov++;
      if (sum_all[n][c] == NCELL * E_MAX) hits_full_energy++;
      if (count_all[n][c] == 1) hits_single_cell++;
      if ((ubar[c] & 7) != 0 && (vbar[c] & 7) != 0) hits_mean_fraction++;
      if (ubar[c] >= 1 << 8 && vbar[c] >= 1 << 8) hits_mean_high++;
      for (int f = 0; f < NF; f++) begin
        if (NO_SHAPE && f >= `AA_SHAPE_FIRST && f <= `AA_SHAPE_LAST) continue;
        if (!KEPT[f]) continue;
        if (shift[n][f] == 0) hits_shift_zero++;
        if (shift[n][f] == 31) hits_shift_max++;
        if (clip[NF*c+f] > 0) hits_clip_high++;
        if (clip[NF*c+f] < 0) hits_clip_low++;
      end
    end
  endfunction

  // Random values
  function automatic int unsigned random_energy(int mode);
    case (mode)
      0: return $urandom_range(E_MAX, 0);
      1: return $urandom_range(63, 0);
      2: return (1 << $urandom_range(17, 0));
      default: begin
        int bits = $urandom_range(18, 0);
        if ($urandom_range(9, 0) == 0) return E_MAX;
        if ($urandom_range(4, 0) == 0) return 0;
        return $urandom() & ((1 << bits) - 1);
      end
    endcase
  endfunction

  function automatic void random_config(int n, int mode);
    for (int f = 0; f < NF; f++) begin
      int pick = (mode >= 0) ? mode : $urandom_range(9, 0);
      case (pick)
        0: begin
          offset[n][f] = $urandom_range(65535, 0) - 32768;
          scale[n][f]  = $urandom_range(4095, 0);
          shift[n][f]  = $urandom_range(31, 0);
        end
        1: begin
          offset[n][f] = -32768;
          scale[n][f]  = 4095;
          shift[n][f]  = 0;
        end
        2: begin
          offset[n][f] = 32767;
          scale[n][f]  = 4095;
          shift[n][f]  = 0;
        end
        3: begin
          offset[n][f] = $urandom_range(400, 0) - 200;
          scale[n][f]  = $urandom_range(4095, 0);
          shift[n][f]  = 31;
        end
        4: begin
          offset[n][f] = $urandom_range(20, 0) - 10;
          scale[n][f]  = $urandom_range(3, 0);
          shift[n][f]  = 0;
        end
        default: begin
          offset[n][f] = $urandom_range(3000, 0) - 1000;
          scale[n][f]  = $urandom_range(4095, 1);
          shift[n][f]  = $urandom_range(16, 4);
        end
      endcase
    end
  endfunction

  // Derive the sums and counts of the aa_clus record from the cells
  function automatic void finish_crossing(int n);
    longint clustered = 0;
    total[n] = 0;
    for (int i = 0; i < NCELL; i++) total[n] += cell_energy[n][i];
    for (int c = 0; c < NC; c++) begin
      if (!slot_valid[n][c] && $urandom_range(1, 0) == 0) begin
        // Leave garbage in an empty slot
        sum_all[n][c] = $urandom_range(24'hFFFFFF, 0);
        for (int r = 0; r < 3; r++) begin
          sum_ring[n][c][r]   = $urandom_range(24'hFFFFFF, 0);
          count_ring[n][c][r] = $urandom_range(63, 0);
        end
        count_all[n][c] = $urandom_range(63, 0);
        count_sat[n][c] = $urandom_range(63, 0);
        continue;
      end
      sum_all[n][c]   = 0;
      count_all[n][c] = 0;
      for (int r = 0; r < 3; r++) begin
        sum_ring[n][c][r]   = 0;
        count_ring[n][c][r] = 0;
      end
      for (int i = 0; i < NCELL; i++) begin
        int code = ring_code[n][c][i];
        if (code != `AA_RING_NONE) begin
          sum_all[n][c] += cell_energy[n][i];
          sum_ring[n][c][code-1] += cell_energy[n][i];
          if (cell_energy[n][i] != 0) begin
            count_all[n][c]++;
            count_ring[n][c][code-1]++;
          end
        end
      end
      count_sat[n][c] = $urandom_range(count_all[n][c], 0);
      if (slot_valid[n][c]) clustered += sum_all[n][c];
    end
    unclustered[n] = total[n] - int'(clustered);
    bc[n] = $urandom_range(4095, 0);
    status[n] = $urandom_range(255, 0);
  endfunction

  // Random ownership with one seed cell per valid slot
  function automatic void random_clusters(int n, int energy_mode, int owner_mode);
    int owner[NCELL];
    for (int i = 0; i < NCELL; i++) begin
      cell_energy[n][i] = random_energy(energy_mode);
      owner[i] = $urandom_range(owner_mode, 0) - 1;
      if (owner[i] > 2) owner[i] = -1;
    end
    for (int c = 0; c < NC; c++) begin
      slot_valid[n][c] = ($urandom_range(5, 0) != 0);
      link_err[n][c]   = $urandom_range(1, 0);
      seed_index[n][c] = $urandom_range(NCELL - 1, 0);
    end
    // Give every valid slot its own seed cell with energy
    for (int c = 0; c < NC; c++) begin
      if (slot_valid[n][c]) begin
        bit taken;
        do begin
          seed_index[n][c] = $urandom_range(NCELL - 1, 0);
          taken = 1'b0;
          for (int k = 0; k < c; k++)
          if (slot_valid[n][k] && seed_index[n][k] == seed_index[n][c]) taken = 1'b1;
        end while (taken);
        owner[seed_index[n][c]] = c;
        if (cell_energy[n][seed_index[n][c]] == 0) cell_energy[n][seed_index[n][c]] = 1;
      end
    end
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < NCELL; i++) begin
        if (owner[i] != c) ring_code[n][c][i] = `AA_RING_NONE;
        else if (i == seed_index[n][c]) ring_code[n][c][i] = `AA_RING_0;
        else ring_code[n][c][i] = ($urandom_range(1, 0) != 0) ? `AA_RING_1 : `AA_RING_2;
      end
      if (!slot_valid[n][c] && $urandom_range(1, 0) == 0) begin
        for (int i = 0; i < NCELL; i++) ring_code[n][c][i] = 2'($urandom_range(3, 0));
      end
    end
  endfunction

  // Directed crossings
  function automatic void directed_crossing(int n);
    for (int i = 0; i < NCELL; i++) begin
      cell_energy[n][i] = 0;
      for (int c = 0; c < NC; c++) ring_code[n][c][i] = `AA_RING_NONE;
    end
    for (int c = 0; c < NC; c++) begin
      slot_valid[n][c] = 1'b0;
      link_err[n][c]   = 1'b0;
      seed_index[n][c] = 0;
    end
    case (n % 8)
      0: begin
        // Single cells at the grid corners
        int cells[3] = '{0, 29 % NCELL, 47 % NCELL};
        for (int c = 0; c < NC; c++) begin
          cell_energy[n][cells[c]] = (c == 0) ? 1 : (c == 1) ? 3 : E_MAX;
          ring_code[n][c][cells[c]] = `AA_RING_0;
          seed_index[n][c] = cells[c];
          slot_valid[n][c] = 1'b1;
        end
      end
      1: begin
        // Power-of-two sums
        for (int c = 0; c < NC; c++) begin
          int first = (10 * c + 3) % NCELL;
          int second = (first + 1) % NCELL;
          cell_energy[n][first] = 1 << (17 - c);
          cell_energy[n][second] = 1 << (17 - c);
          ring_code[n][c][first] = `AA_RING_0;
          ring_code[n][c][second] = `AA_RING_1;
          seed_index[n][c] = first;
          slot_valid[n][c] = 1'b1;
        end
      end
      2: begin
        // Whole grid at full scale in one cluster
        for (int i = 0; i < NCELL; i++) begin
          cell_energy[n][i]  = E_MAX;
          ring_code[n][0][i] = (i == 22) ? `AA_RING_0 : (i % 2 != 0) ? `AA_RING_1 : `AA_RING_2;
        end
        seed_index[n][0] = 22;
        slot_valid[n][0] = 1'b1;
      end
      3: begin
        // All rings full, every cell owned
        for (int i = 0; i < NCELL; i++) begin
          int c = i % NC;
          cell_energy[n][i]  = E_MAX;
          ring_code[n][c][i] = (i < NC) ? `AA_RING_0 : (i < 24) ? `AA_RING_1 : `AA_RING_2;
        end
        for (int c = 0; c < NC; c++) begin
          seed_index[n][c] = c;
          slot_valid[n][c] = 1'b1;
        end
      end
      4: begin
        // No clusters at all
        for (int i = 0; i < NCELL; i++) cell_energy[n][i] = random_energy(3);
      end
      5: begin
        // One cluster, then two
        for (int c = 0; c < 2; c++) begin
          cell_energy[n][5+c] = 1000 + c;
          ring_code[n][c][5+c] = `AA_RING_0;
          seed_index[n][c] = 5 + c;
          slot_valid[n][c] = (n % 16 >= 8) || (c == 0);
        end
      end
      6: begin
        // Anti-diagonal pair for a negative covariance
        cell_energy[n][8] = 5000;
        cell_energy[n][40 % NCELL] = 7000;
        ring_code[n][0][8] = `AA_RING_0;
        ring_code[n][0][40 % NCELL] = `AA_RING_2;
        seed_index[n][0] = 8;
        slot_valid[n][0] = 1'b1;
      end
      default: begin
        random_clusters(n, 0, 4);
      end
    endcase
  endfunction

  function automatic void make_crossing(int n);
    if (n < DIRECTED) begin
      directed_crossing(n);
      random_config(n, n / 8 == 0 ? (n % 3 == 0 ? 1 : n % 3 == 1 ? 2 : 5) : 3);
      if (n == 7) random_config(n, 4);
    end else begin
      random_clusters(n, $urandom_range(3, 0), $urandom_range(8, 3));
      random_config(n, -1);
    end
    finish_crossing(n);
    compute_expected(n);
  endfunction

  // Drive the record of crossing n onto the aa_clus side
  task automatic drive_clusters(int n);
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < NCELL; i++)
      clus_ring[`AA_RINGS_W*c+`AA_RING_W*i+:`AA_RING_W] = ring_code[n][c][i];
      clus_valid[c] = slot_valid[n][c];
      clus_seed_idx[`AA_CELL_IDX_W*c+:`AA_CELL_IDX_W] = 6'(seed_index[n][c]);
      clus_sum[`AA_SUM_W*c+:`AA_SUM_W] = 24'(sum_all[n][c]);
      clus_sum_r0[`AA_SUM_W*c+:`AA_SUM_W] = 24'(sum_ring[n][c][0]);
      clus_sum_r1[`AA_SUM_W*c+:`AA_SUM_W] = 24'(sum_ring[n][c][1]);
      clus_sum_r2[`AA_SUM_W*c+:`AA_SUM_W] = 24'(sum_ring[n][c][2]);
      clus_cnt[`AA_COUNT_W*c+:`AA_COUNT_W] = 6'(count_all[n][c]);
      clus_cnt_r1[`AA_COUNT_W*c+:`AA_COUNT_W] = 6'(count_ring[n][c][1]);
      clus_cnt_r2[`AA_COUNT_W*c+:`AA_COUNT_W] = 6'(count_ring[n][c][2]);
      clus_cnt_sat[`AA_COUNT_W*c+:`AA_COUNT_W] = 6'(count_sat[n][c]);
      clus_link_err[c] = link_err[n][c];
    end
    for (int i = 0; i < NCELL; i++) clus_energy[`AA_E_W*i+:`AA_E_W] = 18'(cell_energy[n][i]);
    clus_total = 24'(total[n]);
    clus_unclustered = 24'(unclustered[n]);
    clus_bc = 12'(bc[n]);
    clus_status = 8'(status[n]);
  endtask

  task automatic drive_feat_bus(int n);
    for (int f = 0; f < NF; f++) begin
      feat_offset[`AA_FEAT_OFFSET_W*f+:`AA_FEAT_OFFSET_W] = 16'(offset[n][f]);
      feat_scale[`AA_FEAT_SCALE_W*f+:`AA_FEAT_SCALE_W] = 12'(scale[n][f]);
      feat_shift[`AA_SHIFT_W*f+:`AA_SHIFT_W] = 5'(shift[n][f]);
    end
  endtask

  // Compare the outputs with the reference for crossing n
  task automatic check_outputs(int n, string when);
    int mismatches = 0;
    if (sb_bc !== 12'(bc[n]) || sb_status !== 8'(status[n])) begin
      $display("ERROR crossing %0d %s: bc/status %h/%h, expected %h/%h", n, when, sb_bc, sb_status,
               12'(bc[n]), 8'(status[n]));
      mismatches++;
    end
    for (int c = 0; c < NC; c++) begin
      bit valid = slot_valid[n][c] && (c < CLUSTERS);
      if (feat_valid[c] !== valid || feat_sat[c] !== expect_sat[n][c] ||
          sb_link_err[c] !== (valid & link_err[n][c]) ||
          sb_energy[`AA_SUM_W*c+:`AA_SUM_W] !== (valid ? 24'(sum_all[n][c]) : 24'd0) ||
          sb_u[`AA_UBAR_W*c+:`AA_UBAR_W] !== `AA_UBAR_W'(expect_mean[n][c][0]) ||
          sb_v[`AA_UBAR_W*c+:`AA_UBAR_W] !== `AA_UBAR_W'(expect_mean[n][c][1])) begin
        $display(
            "ERROR crossing %0d cluster %0d %s: valid %b sat %b link %b energy %0d u %0d v %0d", n,
            c, when, feat_valid[c], feat_sat[c], sb_link_err[c], sb_energy[`AA_SUM_W*c+:`AA_SUM_W],
            sb_u[`AA_UBAR_W*c+:`AA_UBAR_W], sb_v[`AA_UBAR_W*c+:`AA_UBAR_W]);
        $display("      expected valid %b sat %b link %b energy %0d u %0d v %0d", valid,
                 expect_sat[n][c], valid & link_err[n][c], valid ? sum_all[n][c] : 0,
                 expect_mean[n][c][0], expect_mean[n][c][1]);
        mismatches++;
      end
      for (int f = 0; f < NF; f++) begin
        logic [`AA_ACT_W-1:0] got = feat_x[`AA_FEATS_W*c+`AA_ACT_W*f+:`AA_ACT_W];
        if (got !== 10'(expect_feature[n][c][f])) begin
          $display("ERROR crossing %0d cluster %0d feature %0d %s: got %0d expected %0d", n, c, f,
                   when, $signed(got), expect_feature[n][c][f]);
          mismatches++;
        end
      end
    end
    if (mismatches != 0) begin
      errors += mismatches;
      if (errors > 20) $fatal(1, "FAIL: too many mismatches");
    end
  endtask

  // Cycle loop: drive in the second half of each cycle, check what the last edge loaded
  int cycle;
  int checked;

  initial begin
    void'($urandom(32'h5EA7));
    for (int n = 0; n < CROSSINGS; n++) make_crossing(n);
    $display("tb_feat: %0d crossings prepared (shape features %s)", CROSSINGS,
             NO_SHAPE ? "removed" : "present");
    if (!ALL_KEPT || CLUSTERS != NC || NCELL != MODEL_CELLS)
      $display("tb_feat: %0d cells, %0d computed cluster slots, feature mask %h", NCELL, CLUSTERS,
               KEPT);
    phase = '0;
    clus_ring = '0;
    clus_valid = '0;
    clus_seed_idx = '0;
    clus_sum = '0;
    clus_sum_r0 = '0;
    clus_sum_r1 = '0;
    clus_sum_r2 = '0;
    clus_cnt = '0;
    clus_cnt_r1 = '0;
    clus_cnt_r2 = '0;
    clus_cnt_sat = '0;
    clus_link_err = '0;
    clus_unclustered = '0;
    clus_total = '0;
    clus_energy = '0;
    clus_bc = '0;
    clus_status = '0;
    feat_offset = '0;
    feat_scale = '0;
    feat_shift = '0;
    forever begin
      @(negedge clk);
      phase = 4'(cycle % `AA_CYCLES);
      if (cycle == RESET_CYCLES) rst_tree = '0;
      if (cycle > RESET_CYCLES + 8 && upset !== 1'b0) upsets++;
      if (cycle >= FIRST_INPUT && (cycle - FIRST_INPUT) % `AA_CYCLES == 0 &&
          (cycle - FIRST_INPUT) / `AA_CYCLES < CROSSINGS)
        drive_clusters((cycle - FIRST_INPUT) / `AA_CYCLES);
      if (cycle >= FIRST_FEAT_BUS && (cycle - FIRST_FEAT_BUS) % `AA_CYCLES == 0 &&
          (cycle - FIRST_FEAT_BUS) / `AA_CYCLES < CROSSINGS)
        drive_feat_bus((cycle - FIRST_FEAT_BUS) / `AA_CYCLES);
      if (cycle >= FIRST_CHECK && (cycle - FIRST_CHECK) % `AA_CYCLES == 0) begin
        checked = (cycle - FIRST_CHECK) / `AA_CYCLES;
        if (checked < CROSSINGS) begin
          check_outputs(checked, "first cycle");
          clusters_checked += NC;
          if (checked % 200 == 0)
            $display("tb_feat: crossing %0d checked, %0d errors", checked, errors);
        end else begin
          break;
        end
      end
      if (cycle >= FIRST_CHECK + HOLD && (cycle - FIRST_CHECK - HOLD) % `AA_CYCLES == 0) begin
        checked = (cycle - FIRST_CHECK - HOLD) / `AA_CYCLES;
        if (checked < CROSSINGS) check_outputs(checked, "last held cycle");
      end
      if (cycle > MAX_CYCLES) $fatal(1, "FAIL: cycle watchdog at %0d", cycle);
    end

    $display("tb_feat: %0d clusters checked, %0d empty", clusters_checked, hits_empty);
    $display("tb_feat: clips high %0d low %0d, shift 0 %0d, shift 31 %0d", hits_clip_high,
             hits_clip_low, hits_shift_zero, hits_shift_max);
    $display("tb_feat: R = 2^16 %0d, single cell %0d, full grid %0d, negative covariance %0d",
             hits_exact_recip, hits_single_cell, hits_full_energy, hits_negative_cov);
    $display("tb_feat: means with bits below the centroid %0d, means with the top bit set %0d",
             hits_mean_fraction, hits_mean_high);
    if (hits_clip_high == 0 || hits_clip_low == 0 || hits_shift_zero == 0 || hits_shift_max == 0 ||
        hits_exact_recip == 0 || hits_single_cell == 0 || hits_full_energy == 0 ||
        (!NO_SHAPE && KEPT[F_COV_UV] && hits_negative_cov == 0) || hits_empty == 0 ||
        (KEPT[F_U_MEAN] && KEPT[F_V_MEAN] && (hits_mean_fraction == 0 || hits_mean_high == 0)))
      $fatal(1, "FAIL: a directed case was not reached");
    if (upsets != 0) $fatal(1, "FAIL: upset raised in %0d cycles, none injected", upsets);
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS tb_feat");
    $finish;
  end

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

endmodule
