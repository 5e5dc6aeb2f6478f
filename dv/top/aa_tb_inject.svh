// Upset and glitch injection helpers

// Upset tallies by target class
longint upsets_copy;
longint upsets_copy_wts;
longint upsets_copy_uncertain;
longint upsets_copy_phase;
longint upsets_event;
longint upsets_event_wts;
longint upsets_sync;
longint upsets_single;
longint glitches;
int upset_targets;
longint upset_last_cycle;
string upset_last_path;

// Targets by class, filled by upset_load
bit target_is_copy[];
bit target_is_wts[];
bit target_is_sync[];
bit target_is_event[];
bit target_is_phase[];

import "DPI-C" function int aa_tb_upset_load(input string file, input string device);
import "DPI-C" function string aa_tb_upset_error();
import "DPI-C" function string aa_tb_upset_status();
import "DPI-C" function int aa_tb_upset_units();
import "DPI-C" function string aa_tb_upset_unit_name(input int index);
import "DPI-C" function int aa_tb_upset_unit_data(input int index);
import "DPI-C" function int aa_tb_upset_unit_control(input int index);
import "DPI-C" function int aa_tb_upset_width(input int index);
import "DPI-C" function int aa_tb_upset_depth(input int index);
import "DPI-C" function string aa_tb_upset_path(input int index);
import "DPI-C" function string aa_tb_upset_unit(input int index);
import "DPI-C" function string aa_tb_upset_kind(input int index);
import "DPI-C" function int aa_tb_upset_flip(input int index, input int element, input int bit_index);
import "DPI-C" function int aa_tb_error_count();
import "DPI-C" function void aa_tb_error_limit(input int limit);

// Load the scanned control flops and report them per unit
function automatic bit upset_load();
  string file = "build/top/scan/upset_targets.txt";
  void'($value$plusargs("upset_targets=%s", file));
  upset_targets = aa_tb_upset_load(file, "dut");
  if (upset_targets < 0) begin
    tb_error($sformatf("upset targets not loaded: %s", aa_tb_upset_error()));
    upset_targets = 0;
    return 0;
  end
  $display("[%0d] upset scan %s: %0d control registers", cyc, file, upset_targets);
  $display("[%0d]   unit       data flops  control flops  registers", cyc);
  for (int unit = 0; unit < aa_tb_upset_units(); unit++) begin
    string name = aa_tb_upset_unit_name(unit);
    int registers = 0;
    for (int index = 0; index < upset_targets; index++) begin
      if (aa_tb_upset_unit(index) == name) registers++;
    end
    $display("[%0d]   %-8s %12d %14d %10d", cyc, name, aa_tb_upset_unit_data(unit),
             aa_tb_upset_unit_control(unit), registers);
  end

  // Sort the targets into the classes the upset counters see
  target_is_copy = new[upset_targets];
  target_is_wts = new[upset_targets];
  target_is_sync = new[upset_targets];
  target_is_event = new[upset_targets];
  target_is_phase = new[upset_targets];
  for (int index = 0; index < upset_targets; index++) begin
    string path = aa_tb_upset_path(index);
    target_is_event[index] = (aa_tb_upset_kind(index) == "event");
    target_is_copy[index] = !target_is_event[index] && path_has(path, ".value_reg");
    target_is_wts[index] = path_has(path, "u_wts.");
    target_is_sync[index] = path_has(path, "u_reset_sync.");
    target_is_phase[index] = path_has(path, "u_ctl.u_phase.u_phase.");
  end
  return 1;
endfunction

// Flip one bit of one target and count it by class
function automatic void flip_target(int index, int element, int bit_index);
  string path = aa_tb_upset_path(index);
  if (aa_tb_upset_flip(index, element, bit_index) == 0) begin
    tb_error($sformatf("upset into %s[%0d] bit %0d was not applied", path, element, bit_index));
    return;
  end
  upset_last_cycle = cyc;
  upset_last_path = path;
  if (target_is_sync[index]) begin
    upsets_sync++;
  end else if (target_is_event[index]) begin
    upsets_event++;
    if (target_is_wts[index]) upsets_event_wts++;
  end else if (target_is_copy[index]) begin
    // A write that commits next to the upset may hide its correction event
    if (i2c_commit_near(cyc)) upsets_copy_uncertain++;
    upsets_copy++;
    if (target_is_wts[index]) upsets_copy_wts++;
    if (target_is_phase[index]) upsets_copy_phase++;
  end else begin
    upsets_single++;
  end
endfunction

// Flip one random bit of one random control register
function automatic void inject_upset();
  int index;
  if (upset_targets == 0) return;
  index = $urandom_range(upset_targets - 1);
  flip_target(index, $urandom_range(aa_tb_upset_depth(index) - 1),
              $urandom_range(aa_tb_upset_width(index) - 1));
endfunction

// Glitch one bit of one net of the output path for one cycle
task automatic inject_glitch();
  int applied_before = aa_tb_inject_pkg::glitch_done;
  if (aa_tb_inject_pkg::glitch_points == 0) return;
  while (aa_tb_inject_pkg::glitch_busy != 0) begin
    @(posedge clk);
    #900;
  end
  aa_tb_inject_pkg::glitch_kind = $urandom_range(aa_tb_inject_pkg::glitch_points - 1);
  aa_tb_inject_pkg::glitch_copy = $urandom_range(2);
  aa_tb_inject_pkg::glitch_bit = $urandom_range(`AA_OUT_W - 1);

  // Captured faults land just after the copy's own load edge in this crossing
  begin
    int phase = int'((cyc - grid_origin) % XC);
    int load_phase = (aa_tb_inject_pkg::glitch_kind == 3) ?
        (`AA_T_STAGE0 + aa_tb_inject_pkg::glitch_copy) % XC : `AA_T_OUTREG % XC;
    aa_tb_inject_pkg::glitch_wait = ((load_phase - phase + XC) % XC) + 1;
  end
  ->aa_tb_inject_pkg::glitch_fire;
  #0;
  #0;
  if (aa_tb_inject_pkg::glitch_done != applied_before + 1) tb_error("glitch was not applied");
  glitches++;
endtask

function automatic bit path_has(string path, string part);
  for (int k = 0; k + part.len() <= path.len(); k++) begin
    if (path.substr(k, k + part.len() - 1) == part) return 1;
  end
  return 0;
endfunction
