// Exponential stage unit bench
`include "aa_defines.vh"

// Entry indices are int, and their upper bits are never used
/* verilator lint_off UNUSEDSIGNAL */

module tb_exp;

  import "DPI-C" function real exp_libm(input int z);
  import "DPI-C" function int exp_ref_x(input int z);
  import "DPI-C" function int exp_ref_linear_y(input int z);
  import "DPI-C" function int exp_ref_product_word(input int energy, input int factor, input int linear,
                                                   input int word);
  import "DPI-C" function int exp_ref_eout(input int energy, input int factor, input int linear, input int k);
  import "DPI-C" function int exp_ref_is_tie(input int energy, input int factor, input int linear, input int k);
  import "DPI-C" function int exp_ref_sticky_energy(input int factor, input int linear, input int k);
  import "DPI-C" function int exp_ref_flags(input int flags, input int out_clip, input int pos_clip, input int valid);
  import "DPI-C" function int exp_ref_position(input int offset, input int valid);
  import "DPI-C" function real exp_ref_relative_error(input int word2, input int word1, input int word0,
                                                      input int energy, input int z);

`ifdef AA_NO_EXP
  localparam bit LINEAR = 1'b1;
  localparam string NAME = "exp_no_exp";
`else
  localparam bit LINEAR = 1'b0;
  localparam string NAME = "exp";
`endif

  localparam int SUM_MAX = (1 << `AA_SUM_W) - 1;

  // Raw energies of the accuracy sweep, smallest and largest included
  localparam int ENERGIES = 6;
  localparam int SWEEP_ENERGY[ENERGIES] = '{1, 65535, 65536, 1 << 23, 11767389, SUM_MAX};

  // Stimulus size: directed entries, one sweep per energy, random entries
  localparam int SWEEP = 1 << `AA_CORR_W;
  localparam int DIRECTED_CROSSINGS = 8;
  localparam int DIRECTED = DIRECTED_CROSSINGS * `AA_NUM_CLUS;
  localparam int SWEEP_FIRST = DIRECTED;
  localparam int RANDOM_FIRST = SWEEP_FIRST + ENERGIES * SWEEP;
  localparam int RANDOM = SWEEP;
  localparam int CROSSINGS = (RANDOM_FIRST + RANDOM + `AA_NUM_CLUS - 1) / `AA_NUM_CLUS;
  localparam int ENTRIES = CROSSINGS * `AA_NUM_CLUS;

  // Schedule, cycles after cycle 0 of crossing 0
  localparam int L23_FIRST = `AA_T_L23 + 1;
  localparam int POS_FIRST = `AA_T_L23_POS + 1;
  localparam int SB_FIRST = 91;
  localparam int K_FIRST = `AA_WIN_OUT_K;
  localparam int P_FIRST = 114;
  localparam int OUT_FIRST = `AA_T_EXP + 1;
  localparam int STRIDE = `AA_CLUS_STRIDE;
  localparam int CYCLES = `AA_CYCLES;
  localparam int LAST_CYCLE = CYCLES * CROSSINGS + OUT_FIRST + CYCLES + 2 * STRIDE;
  localparam int WATCHDOG = LAST_CYCLE + 1000;

  localparam int SB_W = `AA_NUM_CLUS * `AA_SUM_W;
  localparam int E_MAX = SUM_MAX;
  localparam int P_W = 71;
  localparam int POS_MAX = (1 << (`AA_POS_W - 1)) - 1;
  localparam int POS_MIN = -(1 << (`AA_POS_W - 1));
  localparam real ERROR_LIMIT = 2.0 ** -14;

  logic                                    clk;
  logic [                 `AA_PHASE_W-1:0] phase;
  logic [                  `AA_CORR_W-1:0] l23_corr;
  logic [                  `AA_QUAL_W-1:0] l23_quality;
  logic                                    l23_valid;
  logic [                  `AA_FLAG_W-1:0] l23_flags;
  logic [ `AA_NUM_CLUS*`AA_SUM_W-1:0]      sb_energy;
  logic [                `AA_ESHIFT_W-1:0] out_eshift;
  logic [`AA_NUM_CLUS*`AA_EOUT_W-1:0]      exp_energy;
  logic [`AA_NUM_CLUS*`AA_QUAL_W-1:0]      exp_quality;
  logic [               `AA_NUM_CLUS-1:0]  exp_valid;
  logic [`AA_NUM_CLUS*`AA_FLAG_W-1:0]      exp_flags;
  logic [                  `AA_POS_W-1:0]  l23_du;
  logic [                  `AA_POS_W-1:0]  l23_dv;
  logic                                    l23_pos_clip;
  logic [ `AA_NUM_CLUS*`AA_POS_W-1:0]      exp_du;
  logic [ `AA_NUM_CLUS*`AA_POS_W-1:0]      exp_dv;
  logic                                    upset;

  // Stimulus and expected results per cluster entry
  int z_in[ENTRIES];
  int energy_in[ENTRIES];
  bit valid_in[ENTRIES];
  int quality_in[ENTRIES];
  int flags_in[ENTRIES];
  int du_in[ENTRIES];
  int dv_in[ENTRIES];
  bit pos_clip_in[ENTRIES];
  int k_in[CROSSINGS];
  int factor_ref[ENTRIES];
  int energy_ref[ENTRIES];
  int flags_ref[ENTRIES];
  int du_ref[ENTRIES];
  int dv_ref[ENTRIES];

  // Tallies
  int edges;
  int seed = 32'h1234_5678;
  int errors = 0;
  int product_checks = 0;
  int product_expected = 0;
  int out_checks = 0;
  int ties = 0;
  int clips = 0;
  int sticky_cases = 0;
  int empties = 0;
  int pos_clips = 0;
  int pos_dropped = 0;
  int pos_limits = 0;
  int sweep_checks[ENERGIES];
  int above_limit[ENERGIES];
  int worst_z[ENERGIES];
  real worst_error[ENERGIES];

  initial begin
    clk   = 1'b1;
    edges = 0;
  end

  always #1 clk = ~clk;

  aa_exp u_dut (
      .clk        (clk),
      .rst_tree   (3'b000),
      .phase      (phase),
      .l23_corr   (l23_corr),
      .l23_quality(l23_quality),
      .l23_valid  (l23_valid),
      .l23_flags  (l23_flags),
      .l23_du     (l23_du),
      .l23_dv     (l23_dv),
      .l23_pos_clip(l23_pos_clip),
      .sb_energy  (sb_energy),
      .out_eshift (out_eshift),
      .exp_energy (exp_energy),
      .exp_quality(exp_quality),
      .exp_valid  (exp_valid),
      .exp_flags  (exp_flags),
      .exp_du     (exp_du),
      .exp_dv     (exp_dv),
      .upset      (upset)
  );

  // Fixed-seed xorshift, independent of the simulator
  function automatic int next_random();
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >>> 17) & 32'h0000_7FFF;
    seed = seed ^ (seed << 5);
    return seed;
  endfunction

  function automatic int random_below(int limit);
    int unsigned value = next_random();
    return int'(value % int'(limit));
  endfunction

  // Draw a position offset, a quarter of them at a limit of the range
  function automatic int random_offset();
    case (random_below(8))
      0: return POS_MIN;
      1: return POS_MAX;
      default: return random_below(POS_MAX - POS_MIN + 1) + POS_MIN;
    endcase
  endfunction

  // Fill one cluster entry, with random position offsets and clip
  task automatic set_entry(int index, int z, int energy, bit valid, int flags);
    z_in[index]        = z;
    energy_in[index]   = energy;
    valid_in[index]    = valid;
    quality_in[index]  = random_below(1 << `AA_QUAL_W);
    flags_in[index]    = flags;
    du_in[index]       = random_offset();
    dv_in[index]       = random_offset();
    pos_clip_in[index] = random_below(4) == 0;
  endtask

  task automatic set_position(int index, int du, int dv, bit clip);
    du_in[index]       = du;
    dv_in[index]       = dv;
    pos_clip_in[index] = clip;
  endtask

  // Directed crossings: clamp edges, zero and full-scale energy, empty slots
  task automatic build_directed();
    int k_list[DIRECTED_CROSSINGS] = '{0, 15, 0, 4, 0, 8, 7, 0};
    foreach (k_list[n]) k_in[n] = k_list[n];
    set_entry(0, -32768, E_MAX, 1, 0);
    set_entry(1, 32767, E_MAX, 1, 0);
    set_entry(2, 0, 0, 1, 0);
    set_entry(3, -32768, E_MAX, 1, 1);
    set_entry(4, 32767, E_MAX, 1, 2);
    set_entry(5, 32767, 0, 1, 16);
    set_entry(6, -32768, 1, 1, 0);
    set_entry(7, 32767, 1, 1, 0);
    set_entry(8, 0, 1, 1, 0);
    set_entry(9, -32768, 65535, 1, 0);
    set_entry(10, 32767, 65535, 1, 0);
    set_entry(11, -32768, 0, 1, 0);
    set_entry(12, 32767, E_MAX, 0, 31);
    set_entry(13, -32768, E_MAX, 0, 31);
    set_entry(14, 0, 12345, 0, 31);
    set_entry(15, 0, E_MAX, 1, 0);
    set_entry(16, -1, E_MAX, 1, 0);
    set_entry(17, 1, E_MAX, 1, 0);
    set_entry(18, 0, 65535 << 7, 1, 0);
    set_entry(19, 0, (65535 << 7) + 64, 1, 0);
    set_entry(20, 0, (65535 << 7) - 64, 1, 0);
    set_entry(21, -32768, 123456, 1, 0);
    set_entry(22, 32767, 24000, 1, 0);
    set_entry(23, -16384, 99999, 1, 0);

    // Position offsets at both limits and zero, a clip on an empty slot, and
    // an incoming POS_SAT copy with no clip
    set_position(0, POS_MIN, POS_MAX, 1);
    set_position(1, POS_MAX, POS_MIN, 0);
    set_position(2, 0, 0, 0);
    set_position(3, -1, 1, 1);
    set_position(4, POS_MAX, POS_MAX, 1);
    set_position(5, POS_MIN, POS_MIN, 0);
    set_position(12, POS_MAX, POS_MIN, 1);
    set_position(13, -1, -1, 1);
    set_position(14, 0, 0, 0);
    set_position(15, 7, -8, 0);
    flags_in[15] = 1 << `AA_FLAG_POS_SAT;
    set_position(16, -8, 7, 1);
    flags_in[16] = (1 << `AA_FLAG_POS_SAT) | (1 << `AA_FLAG_OUT_SAT);
  endtask

  // Sweep every input once for each energy of the set, all slots valid
  task automatic build_sweep();
    for (int n = DIRECTED_CROSSINGS; n < CROSSINGS; n++) k_in[n] = random_below(16);
    for (int index = SWEEP_FIRST; index < RANDOM_FIRST; index++) begin
      int offset = index - SWEEP_FIRST;
      set_entry(index, offset % SWEEP - SWEEP / 2, SWEEP_ENERGY[offset/SWEEP], 1, random_below(1 << `AA_FLAG_W));
    end
  endtask

  // Random inputs with a mix of energies and empty slots
  task automatic build_random();
    for (int index = RANDOM_FIRST; index < ENTRIES; index++) begin
      int z = random_below(SWEEP) - SWEEP / 2;
      int k = k_in[index/`AA_NUM_CLUS];
      int energy;
      int bits;
      case (index % 4)
        0: begin
          bits   = 1 + random_below(`AA_SUM_W);
          energy = random_below(1 << bits);
        end
        1: energy = 1 << (14 + k > 23 ? 23 : 14 + k);
        2: energy = random_below(E_MAX + 1);
        default: energy = ((index / 4) % 2) != 0 ? E_MAX : 0;
      endcase
      set_entry(index, z, energy, random_below(16) != 0, random_below(1 << `AA_FLAG_W));
    end
  endtask

  // Expected results from the C reference. Every 128th random entry gets an
  // energy whose rounding up comes only from the lowest product bits.
  task automatic build_expected();
    for (int index = 0; index < ENTRIES; index++) begin
      int k = k_in[index/`AA_NUM_CLUS];
      int result;
      factor_ref[index] = LINEAR ? exp_ref_linear_y(z_in[index]) : exp_ref_x(z_in[index]);
      if (index >= RANDOM_FIRST && index % 128 == 1 && valid_in[index]) begin
        int energy = exp_ref_sticky_energy(factor_ref[index], int'(LINEAR), k);
        if (energy >= 0) begin
          energy_in[index] = energy;
          sticky_cases++;
        end
      end
      result = exp_ref_eout(energy_in[index], factor_ref[index], int'(LINEAR), k);
      flags_ref[index] = exp_ref_flags(flags_in[index], result >> 16, int'(pos_clip_in[index]), int'(valid_in[index]));
      du_ref[index] = exp_ref_position(du_in[index], int'(valid_in[index]));
      dv_ref[index] = exp_ref_position(dv_in[index], int'(valid_in[index]));
      if (valid_in[index]) begin
        energy_ref[index] = result & 32'hFFFF;
        ties += exp_ref_is_tie(energy_in[index], factor_ref[index], int'(LINEAR), k);
        clips += result >> 16;
        pos_clips += int'(pos_clip_in[index]);
        if (du_in[index] == POS_MIN || du_in[index] == POS_MAX) pos_limits++;
        product_expected++;
      end else begin
        energy_ref[index] = 0;
        pos_dropped += int'(pos_clip_in[index] || du_in[index] != 0 || dv_in[index] != 0);
        empties++;
      end
    end
  endtask

  // Drive the inputs of one cycle; cycles outside a window get noise
  task automatic drive(int t);
    int u;
    phase       = `AA_PHASE_W'(t % CYCLES);
    l23_corr    = `AA_CORR_W'(next_random());
    l23_quality = `AA_QUAL_W'(next_random());
    l23_valid   = 1'(next_random());
    l23_flags   = `AA_FLAG_W'(next_random());
    sb_energy   = SB_W'({next_random(), next_random(), next_random()});
    out_eshift  = `AA_ESHIFT_W'(next_random());
    l23_du      = `AA_POS_W'(next_random());
    l23_dv      = `AA_POS_W'(next_random());
    l23_pos_clip = 1'(next_random());

    u = t - L23_FIRST;
    if (u >= 0 && u / CYCLES < CROSSINGS && u % CYCLES < `AA_NUM_CLUS * STRIDE) begin
      int index = (u / CYCLES) * `AA_NUM_CLUS + (u % CYCLES) / STRIDE;
      l23_corr    = `AA_CORR_W'(z_in[index]);
      l23_quality = `AA_QUAL_W'(quality_in[index]);
      l23_valid   = valid_in[index];
      l23_flags   = `AA_FLAG_W'(flags_in[index]);
    end

    // Position offsets follow one cycle behind
    u = t - POS_FIRST;
    if (u >= 0 && u / CYCLES < CROSSINGS && u % CYCLES < `AA_NUM_CLUS * STRIDE) begin
      int index = (u / CYCLES) * `AA_NUM_CLUS + (u % CYCLES) / STRIDE;
      l23_du       = `AA_POS_W'(du_in[index]);
      l23_dv       = `AA_POS_W'(dv_in[index]);
      l23_pos_clip = pos_clip_in[index];
    end

    u = t - SB_FIRST;
    if (u >= 0 && u / CYCLES < CROSSINGS) begin
      for (int c = 0; c < `AA_NUM_CLUS; c++) begin
        sb_energy[c*`AA_SUM_W+:`AA_SUM_W] = `AA_SUM_W'(energy_in[(u/CYCLES)*`AA_NUM_CLUS+c]);
      end
    end

    u = t - K_FIRST;
    if (u >= 0 && u / CYCLES < CROSSINGS) out_eshift = `AA_ESHIFT_W'(k_in[u/CYCLES]);
  endtask

  // Compare the product P of valid entries, which the stage holds in its
  // multiply register, and measure its relative error on the energy sweep
  task automatic check_product(int index);
    logic [P_W:0] p_register = u_dut.u_scale.product_reg;
    logic [P_W-1:0] p_dut = p_register[P_W-1:0];
    int word[3];
    bit mismatch = p_register[P_W];
    if (!valid_in[index]) return;
    product_checks++;
    word[0] = int'(p_dut[31:0]);
    word[1] = int'(p_dut[63:32]);
    word[2] = int'(p_dut[P_W-1:64]);
    for (int w = 0; w < 3; w++) begin
      if (word[w] != exp_ref_product_word(energy_in[index], factor_ref[index], int'(LINEAR), w)) mismatch = 1'b1;
    end
    if (mismatch) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR entry %0d z %0d E %0d: P %h, expected %h_%h_%h", index, z_in[index], energy_in[index], p_register,
                 exp_ref_product_word(energy_in[index], factor_ref[index], int'(LINEAR), 2),
                 exp_ref_product_word(energy_in[index], factor_ref[index], int'(LINEAR), 1),
                 exp_ref_product_word(energy_in[index], factor_ref[index], int'(LINEAR), 0));
      end
    end
    if (!LINEAR && index >= SWEEP_FIRST && index < RANDOM_FIRST) begin
      int set = (index - SWEEP_FIRST) / SWEEP;
      real error = exp_ref_relative_error(word[2], word[1], word[0], energy_in[index], z_in[index]);
      sweep_checks[set]++;
      if (error > ERROR_LIMIT) begin
        above_limit[set]++;
        $display("MISS E %0d z %0d: P %h, relative error %e against exp(z / 2^15) = %.9f", energy_in[index],
                 z_in[index], p_dut, error, exp_libm(z_in[index]));
      end
      if (error > worst_error[set]) begin
        worst_error[set] = error;
        worst_z[set]     = z_in[index];
      end
    end
  endtask

  // Compare the product and the outputs visible in this cycle
  task automatic check(int t);
    int u = t - P_FIRST;
    if (u >= 0 && u / CYCLES < CROSSINGS && (u % CYCLES) % STRIDE == 0 && u % CYCLES < `AA_NUM_CLUS * STRIDE) begin
      check_product((u / CYCLES) * `AA_NUM_CLUS + (u % CYCLES) / STRIDE);
    end

    for (int c = 0; c < `AA_NUM_CLUS; c++) begin
      u = t - OUT_FIRST - c * STRIDE;
      if (u >= 0 && u / CYCLES < CROSSINGS) begin
        int index = (u / CYCLES) * `AA_NUM_CLUS + c;
        int energy = int'(exp_energy[c*`AA_EOUT_W+:`AA_EOUT_W]);
        int quality = int'(exp_quality[c*`AA_QUAL_W+:`AA_QUAL_W]);
        int flags = int'(exp_flags[c*`AA_FLAG_W+:`AA_FLAG_W]);
        int du = int'($signed(exp_du[c*`AA_POS_W+:`AA_POS_W]));
        int dv = int'($signed(exp_dv[c*`AA_POS_W+:`AA_POS_W]));
        out_checks++;
        if (energy != energy_ref[index] || flags != flags_ref[index] || quality != quality_in[index] ||
            exp_valid[c] != valid_in[index] || du != du_ref[index] || dv != dv_ref[index]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR entry %0d cycle %0d z %0d E %0d k %0d valid %0d: Eout %0d flags %b q %0d v %0d du %0d dv %0d, expected %0d %b %0d %0d %0d %0d",
                     index, t, z_in[index], energy_in[index], k_in[index/`AA_NUM_CLUS], valid_in[index], energy,
                     flags[`AA_FLAG_W-1:0], quality, exp_valid[c], du, dv, energy_ref[index],
                     flags_ref[index][`AA_FLAG_W-1:0], quality_in[index], valid_in[index], du_ref[index], dv_ref[index]);
          end
        end
      end
    end
  endtask

  // The stage holds no triplicated state, so it never reports a disagreement
  always @(posedge clk) begin
    if (upset !== 1'b0) begin
      errors++;
      if (errors <= 10) $display("ERROR cycle %0d: upset is %b", edges, upset);
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > WATCHDOG) $fatal(1, "FAIL %0s: watchdog after %0d cycles", NAME, edges);
  end

  initial begin
    $display("%0s: %0s build, %0d crossings, %0d cluster entries", NAME, LINEAR ? "AA_NO_EXP" : "default", CROSSINGS, ENTRIES);
    for (int set = 0; set < ENERGIES; set++) begin
      sweep_checks[set] = 0;
      above_limit[set]  = 0;
      worst_z[set]      = 0;
      worst_error[set]  = 0.0;
    end
    build_directed();
    build_sweep();
    build_random();
    build_expected();
    $display("%0s: expected values ready, %0d ties, %0d sticky roundings, %0d clips, %0d empty slots", NAME, ties,
             sticky_cases, clips, empties);
    $display("%0s: %0d position clips, %0d du at a limit, %0d empty slots with position inputs to drop", NAME,
             pos_clips, pos_limits, pos_dropped);

    for (int t = 0; t <= LAST_CYCLE; t++) begin
      @(negedge clk);
      drive(t);
      check(t);
      if (t % (2048 * CYCLES) == 0) $display("%0s: cycle %0d, %0d errors", NAME, t, errors);
    end

    $display("%0s: %0d product checks, %0d output checks, %0d errors", NAME, product_checks, out_checks, errors);
    if (!LINEAR) begin
      for (int set = 0; set < ENERGIES; set++) begin
        $display("%0s: E %0d: max relative error %e (2^%0.2f) at z = %0d over %0d inputs, %0d above 2^-14", NAME,
                 SWEEP_ENERGY[set], worst_error[set], $ln(worst_error[set]) / $ln(2.0), worst_z[set],
                 sweep_checks[set], above_limit[set]);
      end
    end else begin
      $display("%0s: the exp accuracy sweep does not apply to the linear factor of this build", NAME);
    end

    if (product_checks != product_expected) begin
      $fatal(1, "FAIL %0s: %0d product checks, expected %0d", NAME, product_checks, product_expected);
    end
    if (out_checks != ENTRIES * CYCLES) begin
      $fatal(1, "FAIL %0s: %0d output checks, expected %0d", NAME, out_checks, ENTRIES * CYCLES);
    end
    if (sticky_cases == 0 || clips == 0 || empties == 0) begin
      $fatal(1, "FAIL %0s: stimulus missed sticky roundings, clips or empty slots", NAME);
    end
    if (pos_clips == 0 || pos_limits == 0 || pos_dropped == 0) begin
      $fatal(1, "FAIL %0s: stimulus missed position clips, limits or dropped position inputs", NAME);
    end

    // The default build can never see an exact tie, the linear build must
    if (!LINEAR && ties != 0) $fatal(1, "FAIL %0s: %0d exact ties in the default build", NAME, ties);
    if (LINEAR && ties == 0) $fatal(1, "FAIL %0s: stimulus missed ties", NAME);

    if (errors != 0) $fatal(1, "FAIL %0s: %0d mismatches", NAME, errors);
    if (!LINEAR) begin
      for (int set = 0; set < ENERGIES; set++) begin
        if (sweep_checks[set] != SWEEP || above_limit[set] != 0 || worst_error[set] > ERROR_LIMIT) begin
          $fatal(1, "FAIL %0s: E %0d has %0d of %0d inputs checked, %0d above 2^-14", NAME, SWEEP_ENERGY[set],
                 sweep_checks[set], SWEEP, above_limit[set]);
        end
      end
    end
    $display("PASS %0s", NAME);
    $finish;
  end

endmodule
