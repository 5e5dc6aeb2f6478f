// Exponential stage unit bench
`include "aa_defines.vh"

// Entry indices are int but never reach bit 17
/* verilator lint_off UNUSEDSIGNAL */

module tb_exp;

  import "DPI-C" function real exp_libm(input int z);
  import "DPI-C" function int exp_ref_x(input int z);
  import "DPI-C" function int exp_ref_linear_y(input int z);
  import "DPI-C" function int exp_ref_eout(input int energy, input int factor, input int linear, input int k);
  import "DPI-C" function int exp_ref_is_tie(input int energy, input int factor, input int linear, input int k);
  import "DPI-C" function int exp_ref_sticky_energy(input int factor, input int linear, input int k);

`ifdef AA_NO_EXP
  localparam bit LINEAR = 1'b1;
  localparam string NAME = "exp_no_exp";
`else
  localparam bit LINEAR = 1'b0;
  localparam string NAME = "exp";
`endif

  // Stimulus size: the sweep runs every input once with E = 1, once with the
  // largest energy and once with a mix of energies
  localparam int SWEEP = 1 << `AA_CORR_W;
  localparam int PASSES = 3;
  localparam int DIRECTED_CROSSINGS = 8;
  localparam int DIRECTED = DIRECTED_CROSSINGS * `AA_NUM_CLUS;
  localparam int CROSSINGS = (DIRECTED + PASSES * SWEEP + `AA_NUM_CLUS - 1) / `AA_NUM_CLUS;
  localparam int ENTRIES = CROSSINGS * `AA_NUM_CLUS;

  // Schedule, cycles after cycle 0 of crossing 0
  localparam int L23_FIRST = `AA_T_L23 + 1;
  localparam int SB_FIRST = 91;
  localparam int K_FIRST = `AA_WIN_OUT_K;
  localparam int FACTOR_FIRST = 111;
  localparam int PRODUCT_FIRST = 114;
  localparam int OUT_FIRST = `AA_T_EXP + 1;
  localparam int STRIDE = `AA_CLUS_STRIDE;
  localparam int CYCLES = `AA_CYCLES;
  localparam int LAST_CYCLE = CYCLES * CROSSINGS + OUT_FIRST + CYCLES + 2 * STRIDE;
  localparam int WATCHDOG = LAST_CYCLE + 1000;

  localparam int SB_W = `AA_NUM_CLUS * `AA_SUM_W;
  localparam int E_MAX = (1 << `AA_SUM_W) - 1;
  localparam real ERROR_LIMIT = 2.0 ** -14;
  localparam int P_FRAC = `AA_EXP_P_FRAC;
  localparam int P_W = `AA_EXP_X_W + `AA_EXP_EG_W;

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
  logic                                    upset;

  // Stimulus and expected results per cluster entry
  int z_in[ENTRIES];
  int energy_in[ENTRIES];
  bit valid_in[ENTRIES];
  int quality_in[ENTRIES];
  int flags_in[ENTRIES];
  int k_in[CROSSINGS];
  int factor_ref[ENTRIES];
  int energy_ref[ENTRIES];
  int flags_ref[ENTRIES];

  // Tallies
  int edges;
  int seed = 32'h1234_5678;
  int errors = 0;
  int factor_checks = 0;
  int product_checks = 0;
  int out_checks = 0;
  int ties = 0;
  int clips = 0;
  int sticky_cases = 0;
  int empties = 0;
  int above_limit = 0;
  int swept = 0;
  int worst_z = 0;
  int worst_energy = 0;
  real worst_error = 0.0;
  real pass_worst[PASSES];
  int pass_worst_z[PASSES];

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
      .sb_energy  (sb_energy),
      .out_eshift (out_eshift),
      .exp_energy (exp_energy),
      .exp_quality(exp_quality),
      .exp_valid  (exp_valid),
      .exp_flags  (exp_flags),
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

  // Fill one cluster entry
  task automatic set_entry(int index, int z, int energy, bit valid, int flags);
    z_in[index]       = z;
    energy_in[index]  = energy;
    valid_in[index]   = valid;
    quality_in[index] = random_below(1 << `AA_QUAL_W);
    flags_in[index]   = flags;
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
  endtask

  // Give the sweep pass of an entry, or -1 outside the sweep
  function automatic int pass_of(int index);
    if (index < DIRECTED || index >= DIRECTED + PASSES * SWEEP) return -1;
    return (index - DIRECTED) / SWEEP;
  endfunction

  // Sweep every input in each pass
  task automatic build_sweep();
    for (int n = DIRECTED_CROSSINGS; n < CROSSINGS; n++) k_in[n] = random_below(16);
    for (int index = DIRECTED; index < ENTRIES; index++) begin
      int pass = pass_of(index);
      int z = pass >= 0 ? (index - DIRECTED) % SWEEP - SWEEP / 2 : random_below(SWEEP) - SWEEP / 2;
      int k = k_in[index/`AA_NUM_CLUS];
      int energy;
      int bits;
      case (pass)
        0: energy = 1;
        1: energy = E_MAX;
        default: begin
          case (index % 4)
            0: begin
              bits   = 1 + random_below(`AA_SUM_W);
              energy = random_below(1 << bits);
            end
            1: energy = 1 << (14 + k > 23 ? 23 : 14 + k);
            2: energy = random_below(E_MAX + 1);
            default: energy = ((index / 4) % 2) != 0 ? E_MAX : 0;
          endcase
        end
      endcase
      set_entry(index, z, energy, random_below(16) != 0, random_below(1 << `AA_FLAG_W));
    end
  endtask

  // Expected results from the C reference. Every 128th entry of the mixed
  // pass gets an energy that rounds up only through the bits below the fixed
  // fraction point.
  task automatic build_expected();
    int linear = int'(LINEAR);
    for (int index = 0; index < ENTRIES; index++) begin
      int k = k_in[index/`AA_NUM_CLUS];
      int result;
      factor_ref[index] = LINEAR ? exp_ref_linear_y(z_in[index]) : exp_ref_x(z_in[index]);
      if (pass_of(index) < 0 || pass_of(index) == PASSES - 1) begin
        if (index >= DIRECTED && index % 128 == 1 && valid_in[index]) begin
          int energy = exp_ref_sticky_energy(factor_ref[index], linear, k);
          if (energy >= 0) begin
            energy_in[index] = energy;
            sticky_cases++;
          end
        end
      end
      result = exp_ref_eout(energy_in[index], factor_ref[index], linear, k);
      if (valid_in[index]) begin
        energy_ref[index] = result & 32'hFFFF;
        flags_ref[index]  = (flags_in[index] & ~(1 << `AA_FLAG_OUT_SAT)) | ((result >> 16) << `AA_FLAG_OUT_SAT);
        ties += exp_ref_is_tie(energy_in[index], factor_ref[index], linear, k);
        clips += result >> 16;
      end else begin
        energy_ref[index] = 0;
        flags_ref[index]  = 0;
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

    u = t - L23_FIRST;
    if (u >= 0 && u / CYCLES < CROSSINGS && u % CYCLES < `AA_NUM_CLUS * STRIDE) begin
      int index = (u / CYCLES) * `AA_NUM_CLUS + (u % CYCLES) / STRIDE;
      l23_corr    = `AA_CORR_W'(z_in[index]);
      l23_quality = `AA_QUAL_W'(quality_in[index]);
      l23_valid   = valid_in[index];
      l23_flags   = `AA_FLAG_W'(flags_in[index]);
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

  // Give the entry that a per-cluster step holds in cycle t, or -1
  function automatic int entry_at(int t, int first);
    int u = t - first;
    if (u < 0 || u / CYCLES >= CROSSINGS || (u % CYCLES) % STRIDE != 0 || u % CYCLES >= `AA_NUM_CLUS * STRIDE) begin
      return -1;
    end
    return (u / CYCLES) * `AA_NUM_CLUS + (u % CYCLES) / STRIDE;
  endfunction

  // Measure the relative error of P / (E 2^45) against exp
  task automatic measure(int index, logic [P_W-1:0] product);
    int pass = pass_of(index);
    real exact = exp_libm(z_in[index]);
    real value = (real'(longint'(product[P_W-1:36])) * 2.0 ** 36 + real'(longint'(product[35:0]))) /
        (2.0 ** P_FRAC * real'(energy_in[index]));
    real error = (value - exact) / exact;
    if (error < 0.0) error = -error;
    swept++;
    if (error > ERROR_LIMIT) begin
      above_limit++;
      $display("MISS z %0d E %0d: relative error %e above 2^-14", z_in[index], energy_in[index], error);
    end
    if (error > pass_worst[pass]) begin
      pass_worst[pass]   = error;
      pass_worst_z[pass] = z_in[index];
    end
    if (error > worst_error) begin
      worst_error  = error;
      worst_z      = z_in[index];
      worst_energy = energy_in[index];
    end
  endtask

  // Compare the factor, the product and the outputs visible in this cycle
  task automatic check(int t);
    int u;
    int index = entry_at(t, FACTOR_FIRST);
    if (index >= 0) begin
      int factor_dut = int'(u_dut.factor);
      factor_checks++;
      if (factor_dut != factor_ref[index]) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR entry %0d z %0d: factor %0d, expected %0d", index, z_in[index], factor_dut, factor_ref[index]);
        end
      end
    end

    index = entry_at(t, PRODUCT_FIRST);
    if (index >= 0) begin
      product_checks++;
      if (!LINEAR && pass_of(index) >= 0 && energy_in[index] > 0) measure(index, u_dut.u_scale.product_reg);
    end

    for (int c = 0; c < `AA_NUM_CLUS; c++) begin
      u = t - OUT_FIRST - c * STRIDE;
      if (u >= 0 && u / CYCLES < CROSSINGS) begin
        int index = (u / CYCLES) * `AA_NUM_CLUS + c;
        int energy = int'(exp_energy[c*`AA_EOUT_W+:`AA_EOUT_W]);
        int quality = int'(exp_quality[c*`AA_QUAL_W+:`AA_QUAL_W]);
        int flags = int'(exp_flags[c*`AA_FLAG_W+:`AA_FLAG_W]);
        out_checks++;
        if (energy != energy_ref[index] || flags != flags_ref[index] || quality != quality_in[index] ||
            exp_valid[c] != valid_in[index]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR entry %0d cycle %0d z %0d E %0d k %0d valid %0d: Eout %0d flags %b q %0d v %0d, expected %0d %b %0d %0d",
                     index, t, z_in[index], energy_in[index], k_in[index/`AA_NUM_CLUS], valid_in[index], energy, flags[5:0],
                     quality, exp_valid[c], energy_ref[index], flags_ref[index][5:0], quality_in[index], valid_in[index]);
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
    build_directed();
    build_sweep();
    build_expected();
    $display("%0s: expected values ready, %0d ties, %0d sticky roundings, %0d clips, %0d empty slots", NAME, ties,
             sticky_cases, clips, empties);

    for (int t = 0; t <= LAST_CYCLE; t++) begin
      @(negedge clk);
      drive(t);
      check(t);
      if (t % (2048 * CYCLES) == 0) $display("%0s: cycle %0d, %0d errors", NAME, t, errors);
    end

    $display("%0s: %0d factor checks, %0d output checks, %0d errors", NAME, factor_checks, out_checks, errors);
    if (!LINEAR) begin
      $display("%0s: max relative error of P / (E 2^45) %e (2^%0.2f) at z = %0d, E = %0d, %0d of %0d products above 2^-14",
               NAME, worst_error, $ln(worst_error) / $ln(2.0), worst_z, worst_energy, above_limit, swept);
      $display("%0s: E = 1 max %e at z = %0d, E = %0d max %e at z = %0d, mixed energies max %e at z = %0d", NAME,
               pass_worst[0], pass_worst_z[0], E_MAX, pass_worst[1], pass_worst_z[1], pass_worst[2], pass_worst_z[2]);
    end else begin
      $display("%0s: the exp accuracy sweep does not apply to the linear factor of this build", NAME);
    end

    if (factor_checks != ENTRIES || product_checks != ENTRIES) begin
      $fatal(1, "FAIL %0s: %0d factor and %0d product checks, expected %0d", NAME, factor_checks, product_checks,
             ENTRIES);
    end
    if (out_checks != ENTRIES * CYCLES) begin
      $fatal(1, "FAIL %0s: %0d output checks, expected %0d", NAME, out_checks, ENTRIES * CYCLES);
    end
    if (!LINEAR && swept < 2 * SWEEP) begin
      $fatal(1, "FAIL %0s: %0d products measured, expected at least %0d", NAME, swept, 2 * SWEEP);
    end
    if (sticky_cases == 0 || clips == 0 || empties == 0) begin
      $fatal(1, "FAIL %0s: stimulus missed sticky roundings, clips or empty slots", NAME);
    end

    // A tie is impossible in the default build and must occur in AA_NO_EXP
    if (LINEAR && ties == 0) $fatal(1, "FAIL %0s: stimulus missed ties", NAME);
    if (!LINEAR && ties != 0) $fatal(1, "FAIL %0s: %0d ties, which the arithmetic rules out", NAME, ties);
    if (errors != 0) $fatal(1, "FAIL %0s: %0d mismatches", NAME, errors);
    if (!LINEAR && (above_limit != 0 || worst_error > ERROR_LIMIT)) begin
      $fatal(1, "FAIL %0s: relative error above 2^-14", NAME);
    end
    $display("PASS %0s", NAME);
    $finish;
  end

endmodule
