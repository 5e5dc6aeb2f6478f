// Upset and glitch injection helpers

// Glitch points of the injector bound into aa_out
localparam int GLITCH_PACKED = 0;
localparam int GLITCH_STAGE = 1;
localparam int GLITCH_WORD = 2;
localparam int GLITCH_STAGE_LOAD = 3;
localparam int GLITCH_WORD_LOAD = 4;
localparam int GLITCH_STAGE_ENABLE = 5;
localparam int GLITCH_WORD_ENABLE = 6;
localparam int GLITCH_PACK_LOGIC = 7;
localparam int GLITCH_VALID = 8;
localparam int GLITCH_COPY_RESET = 9;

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
longint glitches_by_kind[int];
longint upsets_by_unit[string];
bit upset_registers_hit[int];
string injection_history[$];
int upset_targets;
longint upset_last_cycle;
string upset_last_path;

// Paired faults on the output path. Every crossing glitches one point of the
// output path and upsets one control flop of another copy that can reach
// m_valid or the output registers, in the glitch cycle or the next. The pairs
// come from a list of every legal glitch point, cycle and offset, taken in a
// new shuffled order each round, so a short run still fills every bin.
localparam int PAIR_KINDS = 10;
bit valid_pairs;
int pair_targets[$];
int pair_copy[];
int pair_kind;
int pair_cycle;
int pair_offset;
int pair_index;
int pair_element;
int pair_bit;
bit pair_carry;
longint pair_bins[int];
longint pairs_by_kind[int];
int pair_order[$];
int pair_rounds;

// m_valid faults seen by watch_valid while valid_watch_run is set
longint valid_faults;
bit valid_watch_run;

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
import "DPI-C" function int aa_tb_upset_reaches();
import "DPI-C" function string aa_tb_upset_reach_prefix(input int index);
import "DPI-C" function int aa_tb_upset_reach_registers(input int index);
import "DPI-C" function int aa_tb_upset_width(input int index);
import "DPI-C" function int aa_tb_upset_depth(input int index);
import "DPI-C" function string aa_tb_upset_path(input int index);
import "DPI-C" function string aa_tb_upset_unit(input int index);
import "DPI-C" function string aa_tb_upset_kind(input int index);
import "DPI-C" function int aa_tb_error_count();
import "DPI-C" function void aa_tb_error_limit(input int limit);

import "DPI-C" function int aa_tb_upset_write(input int index, input int element, input int bit_index);

`ifndef AA_TB_GATE
`include "upset_write.svh"
`endif

// Flip one stored bit, 0 when the target has no such bit. Most targets flip in the NBA
// region of the current time step, through the write process that the upset scan
// generates. Verilator sees that process as the only other writer of the flop, so it
// evaluates the logic behind the flop again only when an upset lands. Targets that the
// testbench cannot name are written at once through the scope table, and Verilator
// evaluates the logic behind them at every time step.
function automatic int aa_tb_upset_flip(int index, int element, int bit_index);
`ifdef AA_TB_GATE
  return 0;
`else
  if (upset_write_through_scope(index)) return aa_tb_upset_write(index, element, bit_index);
  if (element != 0 || !upset_write_mark(index, bit_index)) return 0;
  ->upset_write_request;
  return 1;
`endif
endfunction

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
  $display("[%0d] upset scan %s: %0d control registers, status %s", cyc, file, upset_targets,
           aa_tb_upset_status());
  if (aa_tb_upset_status() != "ok") begin
    tb_error($sformatf("upset scan status is '%s'", aa_tb_upset_status()));
  end
`ifndef AA_TB_GATE

  // Check that the writes built into the bench name the same targets in the same order
  if (upset_targets != UPSET_WRITE_TARGETS) begin
    tb_error($sformatf("%0d upset targets loaded, the bench was built with %0d", upset_targets,
                       UPSET_WRITE_TARGETS));
    return 0;
  end
  for (int index = 0; index < upset_targets; index++) begin
    if (aa_tb_upset_path(index) != upset_write_path(index)) begin
      tb_error($sformatf("upset target %0d is %s, the bench was built with %s", index, aa_tb_upset_path(index),
                         upset_write_path(index)));
      return 0;
    end
  end
`endif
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

// Report the instances that the campaign must reach, failing when one holds
// fewer registers than the scan found there or, with every_one set, when one
// of its registers never took an upset
function automatic void reach_check(bit every_one);
  if (aa_tb_upset_reaches() == 0) tb_error("the upset scan names no instance that the campaign must reach");
  for (int reach = 0; reach < aa_tb_upset_reaches(); reach++) begin
    string prefix = aa_tb_upset_reach_prefix(reach);
    int registers = 0;
    int hit = 0;
    for (int index = 0; index < upset_targets; index++) begin
      if (path_starts(aa_tb_upset_path(index), prefix) && aa_tb_upset_kind(index) == "control") begin
        registers++;
        if (upset_registers_hit.exists(index)) hit++;
      end
    end
    $display("[%0d] reach %s*: %0d control registers, %0d took an upset", cyc, prefix, registers, hit);
    if (registers == 0 || registers != aa_tb_upset_reach_registers(reach)) begin
      tb_error($sformatf("%s*: %0d control registers loaded, %0d in the scan", prefix, registers,
                         aa_tb_upset_reach_registers(reach)));
    end
    if (every_one && hit != registers) tb_error($sformatf("%s*: %0d of %0d registers took no upset", prefix,
                                                          registers - hit, registers));
  end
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
  upsets_by_unit[aa_tb_upset_unit(index)]++;
  upset_registers_hit[index] = 1;
  note_injection($sformatf("upset %s[%0d] bit %0d", path, element, bit_index));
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
  if (fixed_upset_index >= 0) begin
    flip_target(fixed_upset_index, fixed_upset_element, fixed_upset_bit);
    return;
  end
  index = $urandom_range(upset_targets - 1);
  flip_target(index, $urandom_range(aa_tb_upset_depth(index) - 1),
              $urandom_range(aa_tb_upset_width(index) - 1));
endfunction

// Fixed faults that replay one campaign failure as a directed case. Path
// "none" or glitch point -1 leaves that fault out.
bit fixed_faults;
string fixed_upset_path;
int fixed_upset_index = -1;
int fixed_upset_element;
int fixed_upset_bit;
int fixed_upset_cycle;
int fixed_upset_cycle_odd = -1;
int fixed_upset_draws;
int fixed_next_index = -1;
bit fixed_glitch;
int fixed_glitch_kind;
int fixed_glitch_copy;
int fixed_glitch_bit;
int fixed_glitch_cycle;

function automatic void fixed_faults_load();
  string next_path;
  valid_pairs_load();
  if ($value$plusargs("upset_path=%s", fixed_upset_path)) begin
    fixed_faults = 1;
    fixed_upset_element = 0;
    fixed_upset_bit = 0;
    fixed_upset_cycle = 0;
    void'($value$plusargs("upset_element=%d", fixed_upset_element));
    void'($value$plusargs("upset_bit=%d", fixed_upset_bit));
    void'($value$plusargs("upset_cycle=%d", fixed_upset_cycle));
    void'($value$plusargs("upset_cycle_odd=%d", fixed_upset_cycle_odd));
    for (int index = 0; index < upset_targets; index++) begin
      if (aa_tb_upset_path(index) == fixed_upset_path) fixed_upset_index = index;
    end
    if (fixed_upset_path != "none" && fixed_upset_index < 0) begin
      tb_error($sformatf("no control register %s in the scan", fixed_upset_path));
    end
    $display("[%0d] fixed upset %s[%0d] bit %0d at phase %0d", cyc, fixed_upset_path, fixed_upset_element,
             fixed_upset_bit, fixed_upset_cycle);
    if (fixed_upset_cycle_odd >= 0) begin
      $display("[%0d] fixed upset of every second crossing at phase %0d", cyc, fixed_upset_cycle_odd);
    end

    // Flip a second register one cycle after each fixed upset
    if ($value$plusargs("upset_next_path=%s", next_path)) begin
      for (int index = 0; index < upset_targets; index++) begin
        if (aa_tb_upset_path(index) == next_path) fixed_next_index = index;
      end
      if (fixed_next_index < 0) tb_error($sformatf("no control register %s in the scan", next_path));
      $display("[%0d] and %s bit %0d one cycle after it", cyc, next_path, fixed_upset_bit);
    end
  end
  if ($value$plusargs("glitch_kind=%d", fixed_glitch_kind)) begin
    fixed_faults = 1;
    fixed_glitch = 1;
    fixed_glitch_copy = 0;
    fixed_glitch_bit = 0;
    fixed_glitch_cycle = 0;
    void'($value$plusargs("glitch_copy=%d", fixed_glitch_copy));
    void'($value$plusargs("glitch_bit=%d", fixed_glitch_bit));
    void'($value$plusargs("glitch_cycle=%d", fixed_glitch_cycle));
    $display("[%0d] fixed glitch point %0d copy %0d bit %0d at phase %0d", cyc, fixed_glitch_kind,
             fixed_glitch_copy, fixed_glitch_bit, fixed_glitch_cycle);
  end
endfunction

// Replace the drawn upset cycle by the fixed one, -1 for none. With
// +upset_cycle_odd every second crossing takes that phase instead, so phase 13
// and phase 0 put two upsets in consecutive cycles across a crossing boundary.
function automatic int fixed_upset_draw(int drawn);
  if (valid_pairs) return -1;
  if (fixed_upset_path == "") return drawn;
  fixed_upset_draws++;
  if (fixed_upset_index < 0) return -1;
  if (fixed_upset_cycle_odd >= 0 && fixed_upset_draws % 2 == 0) return fixed_upset_cycle_odd;
  return fixed_upset_cycle;
endfunction

// Replace the drawn glitch by the fixed one, returning -1 for none
function automatic int fixed_glitch_draw(int drawn);
  if (valid_pairs) return pair_draw();
  if (!fixed_glitch) return drawn;
  if (fixed_glitch_kind < 0) return -1;
  aa_tb_inject_pkg::glitch_kind = fixed_glitch_kind;
  aa_tb_inject_pkg::glitch_copy = fixed_glitch_copy;
  aa_tb_inject_pkg::glitch_bit = fixed_glitch_bit;
  aa_tb_inject_pkg::glitch_wait = 1;
  return fixed_glitch_cycle;
endfunction

// Draw the glitch of the coming crossing and return the cycle it acts at.
// Points 3 and 4 act at their copy's own load edge, so every glitch stays
// inside its crossing and no two glitches meet on the same output words.
function automatic int glitch_draw();
  int kind;
  int copy;
  kind = $urandom_range(aa_tb_inject_pkg::glitch_points - 1);
  copy = $urandom_range(2);
  aa_tb_inject_pkg::glitch_kind = kind;
  aa_tb_inject_pkg::glitch_copy = copy;
  aa_tb_inject_pkg::glitch_bit = $urandom_range(`AA_OUT_W - 1);
  aa_tb_inject_pkg::glitch_wait = 1;
  if (kind == GLITCH_STAGE_LOAD) return (`AA_T_STAGE0 + copy) % XC;
  if (kind == GLITCH_WORD_LOAD) return `AA_T_OUTREG % XC;
  return $urandom_range(XC - 1);
endfunction

// Fire the drawn glitch on the edge that ends the current cycle
task automatic inject_glitch();
  int applied_before = aa_tb_inject_pkg::glitch_done;
  if (aa_tb_inject_pkg::glitch_points == 0) return;
  if (aa_tb_inject_pkg::glitch_busy != 0) begin
    tb_error("glitch drawn while the previous one is still applied");
    return;
  end
  if (valid_pairs && pair_offset == 0) flip_target(pair_index, pair_element, pair_bit);
  ->aa_tb_inject_pkg::glitch_fire;
  #0;
  #0;
  if (aa_tb_inject_pkg::glitch_done != applied_before + 1) tb_error("glitch was not applied");
  if (valid_pairs) begin
    pair_bins[pair_bin(pair_kind, pair_cycle, pair_offset)]++;
    if (pair_offset == 1) begin
      fork
        flip_later(1, pair_index, pair_element, pair_bit);
      join_none
    end
  end
  glitches++;
  glitches_by_kind[aa_tb_inject_pkg::glitch_kind]++;
  note_injection($sformatf("glitch point %0d copy %0d bit %0d", aa_tb_inject_pkg::glitch_kind,
                           aa_tb_inject_pkg::glitch_copy, aa_tb_inject_pkg::glitch_bit));
endtask

// Keep the injections of the last few crossings for failure reports
function automatic void note_injection(string what);
  injection_history.push_back($sformatf("[%0d] phase %0d %s", cyc, (cyc - grid_origin) % XC, what));
  while (injection_history.size() > 40) void'(injection_history.pop_front());
endfunction

function automatic void print_injections();
  foreach (injection_history[k]) $display("  %s", injection_history[k]);
endfunction

// Print the upsets per unit and the glitches per point, failing when a unit
// with control flops or a glitch point was never drawn
function automatic void injection_summary();
  for (int unit = 0; unit < aa_tb_upset_units(); unit++) begin
    string name = aa_tb_upset_unit_name(unit);
    longint count = upsets_by_unit.exists(name) ? upsets_by_unit[name] : 0;
    int registers = 0;
    for (int index = 0; index < upset_targets; index++) begin
      if (aa_tb_upset_unit(index) == name) registers++;
    end
    $display("[%0d]   %-8s %8d upsets into %0d registers", cyc, name, count, registers);
    if (registers > 0 && count == 0 && !fixed_faults) tb_error($sformatf("no upset was drawn in %s", name));
  end
  $display("[%0d]   %0d of %0d control registers took an upset", cyc, upset_registers_hit.size(),
           upset_targets);
  for (int kind = 0; kind < aa_tb_inject_pkg::glitch_points; kind++) begin
    longint count = glitches_by_kind.exists(kind) ? glitches_by_kind[kind] : 0;
    $display("[%0d]   glitch point %0d: %0d glitches", cyc, kind, count);
    if (count == 0 && !fixed_faults) tb_error($sformatf("glitch point %0d was never drawn", kind));
  end
  if (valid_pairs) pair_summary();
endfunction

// Copy of a register by its path, -1 for a register shared by the copies. A
// synchronizer chain feeds the vote of every tree, so it belongs to no copy.
function automatic int copy_of(string path);
  for (int k = 0; k < 3; k++) begin
    if (path_has(path, $sformatf("copy%0d", k)) || path_has(path, $sformatf("copy[%0d]", k))) return k;
  end
  return -1;
endfunction

function automatic int pair_bin(int kind, int cycle, int offset);
  return (kind * XC + cycle) * 2 + offset;
endfunction

// Pick the registers of aa_out, the phase unit and the reset synchronizers
function automatic void valid_pairs_load();
  int per_copy[4];
  valid_pairs = $test$plusargs("valid_pairs");
  if (!valid_pairs) return;
  fixed_faults = 1;
  pair_copy = new[upset_targets];
  for (int index = 0; index < upset_targets; index++) begin
    string path = aa_tb_upset_path(index);
    pair_copy[index] = copy_of(path);
    if (aa_tb_upset_unit(index) == "aa_out" || path_starts(path, "u_ctl.u_phase.") || target_is_sync[index]) begin
      pair_targets.push_back(index);
      per_copy[pair_copy[index] + 1]++;
      $display("[%0d] paired upset target %s, copy %0d", cyc, path, pair_copy[index]);
    end
  end
  $display("[%0d] %0d paired upset targets: %0d of copy 0, %0d of copy 1, %0d of copy 2, %0d shared", cyc,
           pair_targets.size(), per_copy[1], per_copy[2], per_copy[3], per_copy[0]);
  for (int copy = 0; copy < 3; copy++) begin
    if (per_copy[copy + 1] == 0) tb_error($sformatf("no paired upset target in copy %0d", copy));
  end
endfunction

// Cycles at which a glitch point can act. A load glitch acts at its copy's
// own load edge, and the copy of a staging load is part of its bin.
function automatic bit pair_bin_legal(int kind, int cycle, int copy);
  if (kind == GLITCH_STAGE_LOAD) return cycle == (`AA_T_STAGE0 + copy) % XC;
  if (kind == GLITCH_WORD_LOAD) return cycle == `AA_T_OUTREG % XC;
  return 1'b1;
endfunction

// Every legal bin once, in a new order
function automatic void pair_refill();
  for (int kind = 0; kind < PAIR_KINDS; kind++) begin
    for (int cycle = 0; cycle < XC; cycle++) begin
      for (int offset = 0; offset < 2; offset++) begin
        for (int copy = 0; copy < 3; copy++) begin
          if (kind != GLITCH_STAGE_LOAD && copy > 0) continue;
          if (pair_bin_legal(kind, cycle, copy)) pair_order.push_back((pair_bin(kind, cycle, offset) << 2) | copy);
        end
      end
    end
  end
  pair_order.shuffle();
  pair_rounds++;
endfunction

// Copy that a glitch spoils. The packing logic and the packed words are
// shared, and only the staging copy that loads at the glitched edge takes
// them, so away from the staging edges the copy is drawn.
function automatic int pair_glitch_copy(int kind, int cycle, int drawn);
  int stage = cycle - (`AA_T_STAGE0 % XC);
  if (kind == GLITCH_STAGE_LOAD) return drawn;
  if ((kind == GLITCH_PACKED || kind == GLITCH_PACK_LOGIC) && stage >= 0 && stage < 3) return stage;
  return $urandom_range(2);
endfunction

// Draw the pair of the coming crossing and return its glitch cycle. An upset
// carried past phase 13 lands in the next crossing, which then keeps its own
// pair out of its first two cycles.
function automatic int pair_draw();
  int entry;
  int bin;
  int copy;
  int choices[$];
  if (pair_order.size() == 0) pair_refill();

  // Take the first bin that keeps out of a carried upset's first two cycles.
  // The upset of one crossing may fall in the cycle after the last one.
  foreach (pair_order[k]) begin
    int cycle = (pair_order[k] >> 3) % XC;
    if (!pair_carry || cycle >= 2) begin
      entry = pair_order[k];
      pair_order[k] = pair_order[0];
      pair_order[0] = entry;
      break;
    end
  end
  entry = pair_order.pop_front();
  bin = entry >> 2;
  pair_offset = bin % 2;
  pair_cycle = (bin / 2) % XC;
  pair_kind = bin / (2 * XC);
  copy = pair_glitch_copy(pair_kind, pair_cycle, entry & 3);
  pair_carry = (pair_offset == 1) && (pair_cycle == XC - 1);
  foreach (pair_targets[k]) begin
    if (pair_copy[pair_targets[k]] != copy) choices.push_back(pair_targets[k]);
  end
  pair_index = choices[$urandom_range(choices.size() - 1)];
  pair_element = $urandom_range(aa_tb_upset_depth(pair_index) - 1);
  pair_bit = $urandom_range(aa_tb_upset_width(pair_index) - 1);
  pairs_by_kind[pair_kind]++;
  aa_tb_inject_pkg::glitch_kind = pair_kind;
  aa_tb_inject_pkg::glitch_copy = copy;
  aa_tb_inject_pkg::glitch_bit = $urandom_range(`AA_OUT_W - 1);
  aa_tb_inject_pkg::glitch_wait = 1;
  return pair_cycle;
endfunction

// Flip a target in the middle of a later cycle
task automatic flip_later(int cycles, int index, int element, int bit_index);
  repeat (cycles) @(posedge clk);
  #900;
  flip_target(index, element, bit_index);
endtask

// Print the pairs per glitch point, phase and offset, failing on an empty
// legal bin or a target that never took an upset
function automatic void pair_summary();
  $display("[%0d] %0d pairs in %0d rounds of the bin list", cyc, glitches, pair_rounds);
  for (int kind = 0; kind < PAIR_KINDS; kind++) begin
    $display("[%0d]   glitch point %0d: %0d pairs", cyc, kind, pairs_by_kind.exists(kind) ? pairs_by_kind[kind] : 0);
    for (int offset = 0; offset < 2; offset++) begin
      string line = "";
      for (int cycle = 0; cycle < XC; cycle++) begin
        int bin = pair_bin(kind, cycle, offset);
        longint count = pair_bins.exists(bin) ? pair_bins[bin] : 0;
        bit legal = 0;
        for (int copy = 0; copy < 3; copy++) legal |= pair_bin_legal(kind, cycle, copy);
        line = {line, legal ? $sformatf(" %4d", count) : "    -"};
        if (legal && count == 0) begin
          tb_error($sformatf("no pair of glitch point %0d at phase %0d with the upset %0d cycle later", kind, cycle,
                             offset));
        end
      end
      $display("[%0d]     upset %0d cycle later, phase 0 to 13:%s", cyc, offset, line);
    end
  end
  foreach (pair_targets[k]) begin
    if (!upset_registers_hit.exists(pair_targets[k])) begin
      tb_error($sformatf("paired target %s never took an upset", aa_tb_upset_path(pair_targets[k])));
    end
  end
endfunction

// Count the cycles in which m_valid differs from the output slot of the
// grid, looking just after the edge and again just before the next one
task automatic watch_valid();
  bit expected;
  while (valid_watch_run) begin
    @(posedge clk);
    #3;
    expected = ((cyc - grid_origin) % XC == 0);
    if (m_valid !== expected) begin
      valid_faults++;
    end else begin
      #(2 * HALF_PERIOD - 5);
      if (m_valid !== expected) valid_faults++;
    end
  end
endtask

function automatic bit path_starts(string path, string part);
  return path.len() >= part.len() && path.substr(0, part.len() - 1) == part;
endfunction

function automatic bit path_has(string path, string part);
  for (int k = 0; k + part.len() <= path.len(); k++) begin
    if (path.substr(k, k + part.len() - 1) == part) return 1;
  end
  return 0;
endfunction
