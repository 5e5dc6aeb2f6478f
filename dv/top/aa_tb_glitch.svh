// Directed output-path glitch tests

longint valid_glitches;
longint out_upsets;

// Names of the tests below
function automatic bit known_glitch_test(string name);
  case (name)
    "glitch_pack", "glitch_enable", "glitch_valid", "glitch_valid_upset": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// Wait for the middle of the next cycle of crossing n with the given number,
// looking at the phase in the middle of each cycle
task automatic wait_crossing_cycle(int cycle);
  do begin
    @(posedge clk);
    #(HALF_PERIOD);
  end while (int'((cyc - grid_origin) % XC) != cycle % XC);
  #(900 - HALF_PERIOD);
endtask

// Glitch one point so that the edge ending the current cycle samples it wrong
task automatic glitch_now(int kind, int copy, int bit_index);
  int applied_before = aa_tb_inject_pkg::glitch_done;
  aa_tb_inject_pkg::glitch_kind = kind;
  aa_tb_inject_pkg::glitch_copy = copy;
  aa_tb_inject_pkg::glitch_bit = bit_index;
  aa_tb_inject_pkg::glitch_wait = 1;
  ->aa_tb_inject_pkg::glitch_fire;
  #0;
  #0;
  if (aa_tb_inject_pkg::glitch_done != applied_before + 1) tb_error("glitch was not applied");
  wait (aa_tb_inject_pkg::glitch_busy == 0);
  glitches++;
endtask

// Flip the packing logic, before and after the fill gate, at every edge from
// the last packing input to the output registers
task automatic test_glitch_pack();
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  wait_locked();
  run_crossings(12);
  for (int round = 0; round < 4; round++) begin
    for (int cycle = `AA_T_OUT; cycle <= `AA_T_OUTREG; cycle++) begin
      wait_crossing_cycle(cycle);
      glitch_now(GLITCH_PACK_LOGIC, 0, $urandom_range(`AA_OUT_W - 1));
      wait_crossing_cycle(cycle);
      glitch_now(GLITCH_PACKED, 0, $urandom_range(`AA_OUT_W - 1));
    end
    $display("[%0d] round %0d: %0d packing glitches, %0d mismatches", cyc, round, glitches,
             mismatches);
  end
  run_crossings(12);
endtask

// Invert each copy's staging and output enables at every edge from 132 to 139
task automatic test_glitch_enable();
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  wait_locked();
  run_crossings(12);
  for (int round = 0; round < 2; round++) begin
    for (int cycle = `AA_T_OUT; cycle <= `AA_T_OUTREG; cycle++) begin
      for (int copy = 0; copy < 3; copy++) begin
        wait_crossing_cycle(cycle);
        glitch_now(GLITCH_STAGE_ENABLE, copy, 0);
        wait_crossing_cycle(cycle);
        glitch_now(GLITCH_WORD_ENABLE, copy, 0);
      end
    end
    $display("[%0d] round %0d: %0d enable glitches, %0d mismatches", cyc, round, glitches,
             mismatches);
  end
  run_crossings(12);
endtask

// Control copies of output copy b that feed its m_valid term, as the scan
// names them. Registers that the design does not have are skipped.
typedef int target_list_t[$];

function automatic target_list_t valid_state_targets(int copy);
  string names[$];
  target_list_t targets;
  names.push_back($sformatf("u_ctl.u_phase.u_phase_copy%0d.value_reg", copy));
  names.push_back($sformatf("u_ctl.u_phase.u_locked_copy%0d.value_reg", copy));
  names.push_back($sformatf("u_ctl.u_phase.u_locked.u_copy%0d.value_reg", copy));
  names.push_back($sformatf("u_ctl.u_phase.u_late_slot_copy%0d.value_reg", copy));
  names.push_back($sformatf("u_out.g_copy[%0d].u_valid.value_reg", copy));
  foreach (names[k]) begin
    for (int index = 0; index < upset_targets; index++) begin
      if (aa_tb_upset_path(index) == names[k]) targets.push_back(index);
    end
  end
  return targets;
endfunction

// Invert each m_valid term around the output slot, then upset every control
// copy behind the terms at every phase. Every upset is one correction in
// CNT_UPSET_CTL, and a glitch on a term is outvoted and not counted.
task automatic test_glitch_valid();
  int value;
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  edge_check = 1;
  wait_locked();
  run_crossings(12);
  i2c_write_byte(`AA_ADDR_CLEAR, 1);
  run_crossings(2);

  $display("[%0d] m_valid term glitches", cyc);
  for (int cycle = `AA_T_OUTREG - 2; cycle <= `AA_T_OUTREG + 2; cycle++) begin
    for (int copy = 0; copy < 3; copy++) begin
      wait_crossing_cycle(cycle);
      glitch_now(GLITCH_VALID, copy, 0);
      valid_glitches++;
    end
  end

  if (!upset_load()) return;
  $display("[%0d] upsets into the control copies behind m_valid", cyc);
  for (int copy = 0; copy < 3; copy++) begin
    target_list_t targets = valid_state_targets(copy);
    int lock_copies = 0;
    int late_copies = 0;
    for (int k = 0; k < targets.size(); k++) begin
      string path = aa_tb_upset_path(targets[k]);
      if (path_has(path, "u_locked_copy")) lock_copies++;
      if (path_has(path, "u_late_slot_copy")) late_copies++;

      // Start every target from a quiet comparison path, because a flip of a
      // comparison stage that still carries the previous target's event drops it
      run_crossings(1);
      for (int cycle = 0; cycle < XC; cycle++) begin
        for (int bit_index = 0; bit_index < aa_tb_upset_width(targets[k]); bit_index++) begin
          wait_crossing_cycle(cycle);
          if (aa_tb_upset_flip(targets[k], 0, bit_index) == 0) begin
            tb_error($sformatf("upset into %s was not applied", path));
          end
          out_upsets++;

          // Leave the flipped cycle, so the next flip of this register lands a crossing later
          @(posedge clk);
        end
      end
      $display("[%0d] %s upset at every phase", cyc, path);
    end
    if (lock_copies != 1 || late_copies != 1) begin
      tb_error($sformatf("copy %0d: %0d lock copies and %0d late-slot copies in the upset scan, expected one each",
                         copy, lock_copies, late_copies));
    end
  end

  payload_mode = PAY_EMPTY;
  run_crossings(12);
  for (int index = `AA_CNT_CELL_SAT; index <= `AA_CNT_QCUT; index++) begin
    read_counter(index, value);
    $display("[%0d] counter %0d = %0d", cyc, index, value);
  end
  i2c_check_reads = 0;
  read_counter(`AA_CNT_UPSET_CTL, value);
  i2c_check_reads = 1;
  $display("[%0d] %0d term glitches, %0d upsets, CNT_UPSET_CTL %0d", cyc, valid_glitches, out_upsets, value);
  if (value != out_upsets) tb_error($sformatf("CNT_UPSET_CTL %0d, expected %0d", value, out_upsets));
endtask

// Glitch the m_valid term of copy a across the edge that ends the current
// cycle, and flip one bit of a control copy at 900 ps into the same cycle or
// into the next one
task automatic glitch_valid_and_flip(int copy_a, int target, int bit_index, bit next_cycle);
  int applied_before = aa_tb_inject_pkg::glitch_done;
  aa_tb_inject_pkg::glitch_kind = GLITCH_VALID;
  aa_tb_inject_pkg::glitch_copy = copy_a;
  aa_tb_inject_pkg::glitch_bit = 0;
  aa_tb_inject_pkg::glitch_wait = 1;
  ->aa_tb_inject_pkg::glitch_fire;
  #0;
  #0;
  if (aa_tb_inject_pkg::glitch_done != applied_before + 1) tb_error("glitch was not applied");
  glitches++;

  // Flip in the glitch cycle, or 900 ps into the next one
  if (next_cycle) begin
    @(posedge clk);
    #900;
  end
  if (aa_tb_upset_flip(target, 0, bit_index) == 0) begin
    tb_error($sformatf("upset into %s was not applied", aa_tb_upset_path(target)));
  end
  wait (aa_tb_inject_pkg::glitch_busy == 0);
endtask

// For every phase p and every ordered pair of copies (a, b), glitch the
// m_valid term of copy a across the edge that ends phase p and flip each bit
// of each control copy b that feeds m_valid, in that cycle and in the next.
// The port is checked where a receiver samples it.
task automatic test_glitch_valid_upset();
  target_list_t targets[3];
  int cases = 0;
  int failed = 0;
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  edge_check = 1;
  wait_locked();
  run_crossings(12);
  if (!upset_load()) return;

  // Count failed assertions per case instead of stopping at the first
  aa_tb_error_limit(1000000);
  for (int copy = 0; copy < 3; copy++) begin
    targets[copy] = valid_state_targets(copy);
    if (targets[copy].size() == 0 ||
        aa_tb_upset_path(targets[copy][0]) != $sformatf("u_ctl.u_phase.u_phase_copy%0d.value_reg", copy)) begin
      tb_error($sformatf("no phase copy %0d in the upset scan", copy));
      return;
    end
    for (int k = 0; k < targets[copy].size(); k++) begin
      $display("[%0d] copy %0d m_valid state: %s, %0d bits", cyc, copy, aa_tb_upset_path(targets[copy][k]),
               aa_tb_upset_width(targets[copy][k]));
    end
  end

  for (int phase = 0; phase < XC; phase++) begin
    for (int copy_a = 0; copy_a < 3; copy_a++) begin
      for (int copy_b = 0; copy_b < 3; copy_b++) begin
        for (int k = 0; k < targets[copy_b].size(); k++) begin
          int target = targets[copy_b][k];
          for (int bit_index = 0; bit_index < aa_tb_upset_width(target); bit_index++) begin
            for (int next_cycle = 0; next_cycle < 2; next_cycle++) begin
              int errors_before = errors;
              int asserts_before = aa_tb_error_count();
              wait_crossing_cycle(phase);
              glitch_valid_and_flip(copy_a, target, bit_index, next_cycle != 0);

              // Let the edge after the flip pass before judging the case
              @(posedge clk);
              #900;
              cases++;
              if (errors != errors_before || aa_tb_error_count() != asserts_before) begin
                failed++;
                if (failed <= 200) begin
                  $display("[%0d] CASE-FAIL m_valid term %0d glitched across the edge ending phase %0d, %s bit %0d flipped in the %s cycle",
                           cyc, copy_a, phase, aa_tb_upset_path(target), bit_index, (next_cycle != 0) ? "next" : "same");
                end
              end
            end
          end
        end
      end
    end
    $display("[%0d] phase %0d done: %0d cases, %0d failed", cyc, phase, cases, failed);
  end
  run_crossings(12);
  $display("[%0d] %0d of %0d glitch and upset cases failed", cyc, failed, cases);
endtask

`AA_TB_TEST(glitch_pack, 2000000)
`AA_TB_TEST(glitch_enable, 2000000)
`AA_TB_TEST(glitch_valid, 2000000)
`AA_TB_TEST(glitch_valid_upset, 4000000)
