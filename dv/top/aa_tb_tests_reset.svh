// Hardware reset tests

// Shortest legal reset, in edges that sample rst high
localparam int RESET_SHORTEST = 2;

// Control space up to the last counter
localparam int CONTROL_LAST = `AA_ADDR_COUNTERS + 2 * `AA_NUM_COUNTERS - 1;

// Cycles from a START to the SCL fall after the eighth address bit, before
// which the target has nothing to answer
localparam int I2C_ADDRESS_CYCLES = I2C_HALF + 16 * I2C_HALF;

// STATUS with LOCKED and FILL_DONE set
localparam bit [7:0] STATUS_LOCKED_FILLED = 8'h05;

function automatic bit known_reset_test(string name);
  case (name)
    "reset_counters", "reset_ports", "reset_release_late", "reset_release_upset": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// Reset value of a control-space byte from the register tables, -1 where the
// tables give none. The read runs with the phase locked and the fill done.
function automatic int register_default(int addr);
  case (addr)
    16'h0000: return 8'hA7;
    16'h0001: return 8'h01;
    16'h0003: return STATUS_LOCKED_FILLED;
    16'h0004: return -1;
    16'h0020: return 3563 & 8'hFF;
    16'h0021: return 3563 >> 8;
    default: return 0;
  endcase
endfunction

// Name of a control-space byte for reports
function automatic string register_name(int addr);
  if (addr >= `AA_ADDR_COUNTERS) begin
    return $sformatf("counter %0d %s byte", (addr - `AA_ADDR_COUNTERS) / 2, (addr % 2) ? "high" : "low");
  end
  return $sformatf("register %04h", addr);
endfunction

// Raise rst in the current cycle for the given number of edges. Call it just
// after the edge, once the stimulus has driven the cycle.
function automatic void start_reset(int samples);
  rst = 1'b1;
  reset_rise = cyc;
  reset_length = samples;
  $display("[%0d] rst raised at phase %0d for %0d edges", cyc, tb_locked ? (cyc - grid_origin) % XC : -1,
           samples);
endfunction

// Wait for a cycle, 2 ps after its edge
task automatic at_cycle(longint target);
  if (cyc > target) tb_error($sformatf("cycle %0d already passed", target));
  while (cyc < target) begin
    @(posedge clk);
    #2;
  end
endtask

// Wait for the lock that follows a reset
task automatic wait_relocked();
  wait (!rst && cyc > reset_fall + 1);
  wait_locked();
endtask

// Read the control space in one burst and compare every byte with the tables
task automatic check_register_defaults(string when);
  bit [7:0] data[$];
  int wrong = 0;
  $display("[%0d] %s: reading the control space 0x0000 to 0x%04h", cyc, when, CONTROL_LAST);
  i2c_read(`AA_ADDR_ID, CONTROL_LAST + 1, data);
  if (data.size() != CONTROL_LAST + 1) begin
    tb_error($sformatf("%s: control space read returned %0d bytes", when, data.size()));
    return;
  end
  foreach (data[addr]) begin
    int expected = register_default(addr);
    if (expected >= 0 && data[addr] !== 8'(expected)) begin
      wrong++;
      tb_error($sformatf("%s: %s reads %02h, reset value %02h", when, register_name(addr), data[addr],
                         expected));
    end
  end
  $display("[%0d] %s: %0d of %0d bytes off their reset values", cyc, when, wrong, CONTROL_LAST + 1);
endtask

// Read the three upset counters, which must all be zero
task automatic check_upset_zero(string when);
  bit [7:0] data[$];
  i2c_read(`AA_ADDR_COUNTERS + 2 * `AA_CNT_UPSET_WTS, 2 * GROUPS, data);
  for (int group = 0; group < GROUPS; group++) begin
    int value = (data.size() == 2 * GROUPS) ? {data[2*group+1], data[2*group]} : -1;
    $display("[%0d] %s: counter %0d reads %0d", cyc, when, `AA_CNT_UPSET_WTS + group, value);
    if (value != 0) begin
      tb_error($sformatf("%s: counter %0d reads %0d, expected 0", when, `AA_CNT_UPSET_WTS + group, value));
    end
  end
endtask

// Pick a random scanned register of a flip class and upset group
function automatic int pick_target(int kind, int group);
  int found[$];
  for (int index = 0; index < upset_targets; index++) begin
    if (target_class(index) == kind && target_group(aa_tb_upset_path(index)) == group) found.push_back(index);
  end
  if (found.size() == 0) begin
    tb_error($sformatf("no %s register in upset group %0d", flip_class_name(kind), group));
    return -1;
  end
  return found[$urandom_range(found.size()-1)];
endfunction

// Flip a random bit of a target
function automatic void flip_random_bit(int index);
  if (index < 0) return;
  flip_target(index, $urandom_range(aa_tb_upset_depth(index) - 1), $urandom_range(aa_tb_upset_width(index) - 1));
  $display("[%0d] upset %s", cyc, upset_last_path);
endfunction

// Move registers, counters, sticky bits and the active bank off their reset values
task automatic disturb_registers();
  bit [7:0] data[$];
  $display("[%0d] registers and bank B written", cyc);
  for (int link = 0; link < 4; link++) data.push_back(8'(link + 1));
  i2c_write(`AA_ADDR_LINK_DELAY, data);

  // Write BC0_PRESET, ORBIT_LAST, TP_LINKS and TP_CELLS in one transfer, and
  // QTHR and ESHIFT of bank B in another, each constant lowest byte first
  data.delete();
  push_bytes(data, 2, 12'h155);
  push_bytes(data, 2, 12'h9AB);
  push_bytes(data, 2, 12'h842);
  push_bytes(data, 4, 28'h1234567);
  i2c_write(`AA_ADDR_BC0_PRESET, data);
  data.delete();
  push_bytes(data, 2, 10'h3F0);
  push_bytes(data, 1, 3);
  i2c_write(`AA_BANK_B_BASE + `AA_OFS_QTHR, data);

  $display("[%0d] link faults, saturated cells, a bad fast command, stray and missing strobes", cyc);
  link_error_percent = 10;
  bc0_every = 5;
  run_crossings(12);
  link_error_percent = 0;
  repeat (3) queue_crossing(1, uniform_codes(7'h7F), 8'h80, '0);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0) ^ 8'h80, '0);
  drain_directed();
  stray_phase = 9;
  missing_strobes = 1;
  wait_crossings(2);

  $display("[%0d] armed swap to bank B, a refused write, then armed again", cyc);
  armed_swap();
  write_constant(`AA_BANK_B_BASE + `AA_OFS_ESHIFT, 1, 1);
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  i2c_read(`AA_ADDR_STATUS, 1, data);
  i2c_read(`AA_ADDR_COUNTERS + 2 * `AA_CNT_STROBE, 8, data);
endtask

task automatic test_reset_counters();
  bit [7:0] data[$];
  int phase;

  // Leave power-up after the shortest reset, from random initial state
  #1;
  reset_length = RESET_SHORTEST;
  payload_mode = PAY_EMPTY;
  void'(upset_load());
  wait_relocked();
  $display("[%0d] power-up reset of %0d edges ended at cycle %0d", cyc, RESET_SHORTEST, reset_fall);
  check_register_defaults("after power-up");

  $display("[%0d] shower traffic", cyc);
  payload_mode = PAY_SHOWER;
  run_crossings(12);
  check_upset_zero("after power-up and traffic");

  // Disturb every register, then reset in traffic with corrections in flight
  disturb_registers();
  payload_mode = PAY_EMPTY;
  bc0_every = 0;
  run_crossings(2);
  phase = $urandom_range(XC - 1);
  $display("[%0d] copy upsets in the three cycles before the reset and an event-path upset after it", cyc);
  step_to_phase((phase + XC - 3) % XC);
  flip_random_bit(pick_target(FLIP_COPY, GROUP_WTS));
  step_to_phase((phase + XC - 2) % XC);
  flip_random_bit(pick_target(FLIP_COPY, GROUP_REG));
  step_to_phase((phase + XC - 1) % XC);
  flip_random_bit(pick_target(FLIP_COPY, GROUP_CTL));
  @(posedge clk);
  #2;
  start_reset(RESET_SHORTEST);
  @(posedge clk);
  #900;
  flip_random_bit(pick_target(FLIP_EVENT, $urandom_range(GROUPS - 1)));
  wait_relocked();
  $display("[%0d] reset of %0d edges in traffic ended at cycle %0d", cyc, RESET_SHORTEST, reset_fall);
  check_register_defaults("after the reset in traffic");
  $display("[%0d] bank B QTHR and ESHIFT", cyc);
  i2c_read(`AA_BANK_B_BASE + `AA_OFS_QTHR, 3, data);
  foreach (data[k]) begin
    if (data[k] !== 8'h00) tb_error($sformatf("bank B byte %04h reads %02h, reset value 00", `AA_OFS_QTHR + k, data[k]));
  end

  $display("[%0d] shower traffic", cyc);
  payload_mode = PAY_SHOWER;
  run_crossings(12);
  check_upset_zero("after the reset in traffic");
endtask

// Port watch across one reset. Up to the cycle after A0 the ports follow the
// old grid, in reset they are quiet, and after it they stay quiet until the
// output slots of the new lock, whose first ten carry the fill and the words
// of the locking crossing.
bit watch_on;
int watch_case;
longint watch_rise;
longint watch_grid;
longint watch_sda_end;
int watch_sda_before;
bit [127:0] watch_held;
bit [127:0] watch_first_words;
bit watch_first_known;
longint watch_cycles;
longint watch_wrong;

// Start the watch in the cycle in which rst rises
function automatic void watch_start(int case_number, int sda_before);
  watch_case = case_number;
  watch_rise = cyc;
  watch_grid = grid_origin;
  watch_sda_end = 64'h7FFF_FFFF_FFFF_FFFF;
  watch_sda_before = sda_before;
  watch_held = port_expect_data;
  watch_first_known = 0;
  watch_cycles = 0;
  watch_wrong = 0;
  watch_on = 1;
endfunction

function automatic void watch_cycle();
  longint now = cyc;
  bit expect_valid = 0;
  bit [127:0] expect_data = '0;
  int expect_sda = -1;
  bit last = 0;
  string stage;

  if (now < watch_rise + 2) begin
    stage = (now == watch_rise) ? "before A0" : "after A0";
    expect_valid = (now - watch_grid) % XC == 0;
    if (expect_valid) begin
      // The scoreboard retires a slot that it checked before the test raised rst
      if (expected_words.exists(now)) watch_held = expected_words[now];
      else if (port_slot_cycle == now) watch_held = port_expect_data;
      else tb_error($sformatf("reset case %0d: no model words for the slot at cycle %0d", watch_case, now));
    end
    expect_data = watch_held;
    expect_sda = watch_sda_before;
  end else if (rst || now <= reset_fall + 1) begin
    stage = "in reset";
    expect_sda = 0;
  end else begin
    stage = tb_locked ? $sformatf("%0d cycles after the lock", now - grid_origin) : "after reset, unlocked";
    if (tb_locked && now == grid_origin) begin
      watch_first_known = expected_words.exists(now + LATENCY);
      if (watch_first_known) watch_first_words = expected_words[now+LATENCY];
      else tb_error($sformatf("reset case %0d: the locking crossing has no model words", watch_case));
    end
    if (tb_locked && now > grid_origin && (now - grid_origin) % XC == 0) begin
      expect_valid = 1;
      if (now - grid_origin == LATENCY) begin
        expect_data = watch_first_words;
        last = 1;
      end
    end
    if (now < watch_sda_end) expect_sda = 0;
  end

  watch_cycles++;
  if (m_valid !== expect_valid) begin
    watch_wrong++;
    tb_error($sformatf("reset case %0d, cycle %0d (%s): m_valid %0b, expected %0b", watch_case,
                       now - watch_rise, stage, m_valid, expect_valid));
  end
  if (m_data !== expect_data) begin
    watch_wrong++;
    tb_error($sformatf("reset case %0d, cycle %0d (%s): m_data %s, expected %s", watch_case, now - watch_rise,
                       stage, words_text(m_data), words_text(expect_data)));
  end
  if (expect_sda >= 0 && i2c_sda_oe !== 1'(expect_sda)) begin
    watch_wrong++;
    tb_error($sformatf("reset case %0d, cycle %0d (%s): i2c_sda_oe %0b, expected %0d", watch_case,
                       now - watch_rise, stage, i2c_sda_oe, expect_sda));
  end
  if (last) begin
    $display("[%0d] reset case %0d: ports checked in %0d cycles from the rise of rst to the first crossing after the lock, %0d wrong",
             cyc, watch_case, watch_cycles, watch_wrong);
    watch_on = 0;
  end
endfunction

initial begin
  watch_on = 0;
  forever begin
    wait (watch_on);
    wait_edge_offset(5);
    if (watch_on) watch_cycle();
  end
end

// Read a byte and stop with SCL low while the target drives its first bit,
// returning the level of i2c_sda_oe that the model's byte gives
task automatic i2c_hold_read(int addr, output int sda_level);
  bit ok;
  bit ack;
  longint rise;
  int value = aa_model_i2c_read(model, addr);
  i2c_address(addr, ok);
  i2c_repeated_start();
  i2c_send({DEVICE_ADDR, 1'b1}, ack, rise);
  if (!ack) tb_error("device address for read not acknowledged");
  sda_level = value[7] ? 0 : 1;
  i2c_wait(I2C_HALF);
  if (i2c_sda_oe !== 1'(sda_level)) tb_error($sformatf("i2c_sda_oe %0b for bit 7 of %02h", i2c_sda_oe, value));
endtask

// Set auto_lock so that the stimulus locks in the given cycle
task automatic lock_at(longint target);
  at_cycle(target - 1);
  auto_lock = 1;
endtask

// One hardware reset in traffic with its port watch and its first accesses.
// The reset rises at the given phase for the given number of edges. The I2C
// START falls in the first cycle after reset plus start_offset, and the lock
// strobe, carrying BC0, comes lock_delay cycles after that first cycle. The
// target takes the START whether or not the lock has come by then.
task automatic reset_case(int case_number, int phase, int samples, bit hold_read, bit late_relock,
                          int start_offset, int lock_delay);
  bit [7:0] data[$];
  int sda_before = 0;
  longint rise;
  longint first;
  longint start;

  $display("[%0d] reset case %0d: %0d edges from phase %0d, START at %0d and lock at %0d cycles from the first cycle after reset%s%s",
           cyc, case_number, samples, phase, start_offset, lock_delay,
           hold_read ? ", target driving SDA" : "", late_relock ? ", relock strobe at A1" : "");
  if (hold_read) i2c_hold_read(16'h0005, sda_before);
  step_to_phase((phase + XC - 1) % XC);
  @(posedge clk);
  #2;
  if (lock_delay > 0) auto_lock = 0;
  start_reset(samples);
  watch_start(case_number, sda_before);
  rise = cyc;
  first = rise + samples + 2;
  start = first + start_offset;

  // A resync strobe sampled at A1 is taken, and cleared at A2
  if (late_relock) begin
    at_cycle(rise + 1);
    s_strobe = 1'b1;
    s_fcmd = fcmd_word(0, 1, 0, 0);
  end

  // Let go of the bus in reset, and give the locking crossing BC0
  at_cycle(rise + 2);
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), '0);
  #900;
  scl_drive = 1'b1;
  sda_drive = 1'b1;
  if (lock_delay > 0) begin
    fork
      lock_at(first + lock_delay);
    join_none
  end

  // A strobe with BC0 sampled at B1 must be ignored
  at_cycle(first - 1);
  s_strobe = 1'b1;
  s_fcmd = fcmd_word(1, 0, 0, 0);

  // START, taken 33 edges after its first sample with the lock before or after it
  at_cycle(start);
  watch_sda_end = start + I2C_ADDRESS_CYCLES;
  i2c_read(`AA_ADDR_ID, 4, data);
  wait (!watch_on);
  $display("[%0d] reset case %0d: strobe and fast-command counters and CNT_RESYNC", cyc, case_number);
  i2c_read(`AA_ADDR_COUNTERS + 2 * `AA_CNT_STROBE, 4, data);
  i2c_read(`AA_ADDR_COUNTERS + 2 * `AA_CNT_RESYNC, 2, data);
  run_crossings(12);
endtask

task automatic test_reset_ports();
  payload_mode = PAY_SHOWER;
  wait_locked();
  run_crossings(12);
  reset_case(1, XC - 2, RESET_SHORTEST, 1, 1, 0, 0);
  reset_case(2, XC - 1, RESET_SHORTEST, 0, 0, -1, 0);
  reset_case(3, $urandom_range(XC - 1), RESET_SHORTEST, 0, 0, 0, 31);
  reset_case(4, $urandom_range(XC - 1), RESET_SHORTEST, 0, 0, 0, 32);
  reset_case(5, $urandom_range(XC - 1), 9, 0, 0, 0, 0);
  reset_case(6, $urandom_range(XC - 1), RESET_SHORTEST, 0, 0, 0, 20000);
endtask

// Synchronizer chains, as the upset scan names them
localparam int CHAINS = 3;

function automatic string chain_path(int chain);
  return $sformatf("u_reset_sync.g_chain[%0d].u_chain.stage_reg", chain);
endfunction

// Find the scanned register of each chain, and fail unless the scan holds the
// two stages of every chain and no other synchronizer register
function automatic void find_chains(output int index[CHAINS]);
  int found = 0;
  for (int chain = 0; chain < CHAINS; chain++) index[chain] = -1;
  for (int target = 0; target < upset_targets; target++) begin
    if (!target_is_sync[target]) continue;
    found++;
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (aa_tb_upset_path(target) == chain_path(chain)) index[chain] = target;
    end
  end
  for (int chain = 0; chain < CHAINS; chain++) begin
    if (index[chain] < 0) begin
      tb_error($sformatf("no upset target %s in the scan", chain_path(chain)));
    end else if (aa_tb_upset_width(index[chain]) != 2 || aa_tb_upset_depth(index[chain]) != 1) begin
      tb_error($sformatf("upset target %s has %0d bits in %0d elements, expected 2 in 1", chain_path(chain),
                         aa_tb_upset_width(index[chain]), aa_tb_upset_depth(index[chain])));
    end
  end
  $display("[%0d] %0d synchronizer registers in the upset scan", cyc, found);
  if (found != CHAINS) tb_error($sformatf("%0d synchronizer registers in the upset scan, expected %0d", found, CHAINS));
endfunction

// Outputs of the three chains, the second stage of each
function automatic bit [2:0] chain_outputs();
  return {dut.u_reset_sync.g_chain[2].u_chain.stage_reg[1], dut.u_reset_sync.g_chain[1].u_chain.stage_reg[1],
          dut.u_reset_sync.g_chain[0].u_chain.stage_reg[1]};
endfunction

// Hold both stages of the chains in late set. Called in the cycle after B0,
// when the second stage is still set, it holds the first stage set as one that
// resolves a cycle late.
task automatic force_chains(bit [2:0] late);
  if (late[0]) force dut.u_reset_sync.g_chain[0].u_chain.stage_reg = 2'b11;
  if (late[1]) force dut.u_reset_sync.g_chain[1].u_chain.stage_reg = 2'b11;
  if (late[2]) force dut.u_reset_sync.g_chain[2].u_chain.stage_reg = 2'b11;
endtask

task automatic release_chains(bit [2:0] late);
  if (late[0]) release dut.u_reset_sync.g_chain[0].u_chain.stage_reg;
  if (late[1]) release dut.u_reset_sync.g_chain[1].u_chain.stage_reg;
  if (late[2]) release dut.u_reset_sync.g_chain[2].u_chain.stage_reg;
endtask

// Tree watch. All three trees must be asserted in the cycles from tree_from
// through tree_to and clear in every other cycle, 3 ps after each edge and
// 2 ps before the next one, until TREE_WATCH_AFTER cycles after reset. The
// watch ends there, after the lock and the last upset, because its two time
// points per cycle double the cost of a cycle.
localparam int TREE_WATCH_AFTER = 20;
bit tree_watch_on;
longint tree_from;
longint tree_to;
longint tree_cycles;
longint tree_wrong;

function automatic void tree_check(string when);
  bit [2:0] expected = (cyc >= tree_from && cyc <= tree_to) ? 3'b111 : 3'b000;
  bit [2:0] trees = dut.u_reset_sync.rst_tree;
  if (trees !== expected) begin
    tree_wrong++;
    tb_error($sformatf("reset trees %03b %s cycle %0d, expected %03b", trees, when, cyc, expected));
  end
endfunction

initial begin
  tree_watch_on = 0;
  forever begin
    wait (tree_watch_on);
    wait_edge_offset(3);
    if (tree_watch_on) begin
      tree_check("early in");
      #(2 * HALF_PERIOD - 5);
      tree_check("late in");
      tree_cycles++;
    end
  end
end

// First strobe of the current grid at or after a cycle
function automatic longint grid_strobe_from(longint from);
  return grid_origin + ((from - grid_origin + XC - 1) / XC) * XC;
endfunction

// Start a reset of the given length in shower traffic at the given phase,
// with the port watch and the tree watch. The next strobe of the old grid
// that the block can take locks the phase again, unless lock_first asks for
// a strobe in the first cycle after reset.
task automatic release_reset(int case_number, int phase, int samples, int extra, bit lock_first,
                             output longint rise, output longint first);
  longint lock;
  step_to_phase((phase + XC - 1) % XC);
  @(posedge clk);
  #2;
  auto_lock = 0;
  start_reset(samples);
  watch_start(case_number, 0);
  rise = cyc;
  first = rise + samples + 2 + extra;
  lock = lock_first ? first : grid_strobe_from(first);
  tree_from = rise + 2;
  tree_to = first - 1;
  tree_wrong = 0;
  tree_watch_on = 1;
  $display("[%0d] reset case %0d: %0d edges from phase %0d, first cycle after reset %0d, lock at %0d", cyc,
           case_number, samples, phase, first - rise, lock - rise);
  fork
    lock_at(lock);
    begin
      at_cycle(first + TREE_WATCH_AFTER);
      tree_watch_on = 0;
    end
  join_none
endtask

// Read the upset counters from the first cycle after reset, and wait for the
// end of both watches
task automatic release_reads(int case_number, longint first);
  at_cycle(first);
  watch_sda_end = first + I2C_ADDRESS_CYCLES;
  check_upset_zero($sformatf("reset case %0d, read from the first cycle after reset", case_number));
  wait (!watch_on && !tree_watch_on);
  $display("[%0d] reset case %0d: reset trees checked in %0d cycles, %0d wrong", cyc, case_number, tree_cycles,
           tree_wrong);
  tree_cycles = 0;
endtask

// Release with the chains of late resolving their first stage a cycle late.
// One late chain is outvoted and the trees leave reset at B1. Two late chains
// make B0 the next edge, so the trees leave reset one edge later, all together,
// and a strobe sampled at the nominal B2 falls in reset and is ignored.
task automatic release_case(int case_number, bit [2:0] late, int phase, bit lock_first);
  longint rise;
  longint first;
  longint fall;
  bit two_late = $countones(late) >= 2;
  $display("[%0d] reset case %0d: chains %03b resolve the release a cycle late", cyc, case_number, late);
  release_reset(case_number, phase, RESET_SHORTEST, two_late, lock_first, rise, first);
  fall = rise + RESET_SHORTEST;

  // Hold the late first stages over the edge after B0
  fork
    begin
      at_cycle(fall);
      chain_late = late;
      if (two_late) reset_fall = fall + 1;
      @(posedge clk);
      #3;
      chain_late = 3'b000;
      force_chains(late);
      #(2 * HALF_PERIOD - 5);
      release_chains(late);
      @(posedge clk);
      #3;
      if (chain_outputs() !== late) begin
        tb_error($sformatf("chain outputs %03b after B1, expected the late chains %03b", chain_outputs(), late));
      end
    end
  join_none

  // A strobe with BC0 sampled at the nominal B2 while two chains are late
  if (two_late) begin
    at_cycle(fall + 2);
    s_strobe = 1'b1;
    s_fcmd = fcmd_word(1, 0, 0, 0);
  end
  release_reads(case_number, first);
  run_crossings(4);
endtask

task automatic test_reset_release_late();
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  wait_locked();
  run_crossings(12);
  release_case(1, 3'b001, XC - RESET_SHORTEST - 2, 1);
  release_case(2, 3'b010, $urandom_range(XC - 1), 0);
  release_case(3, 3'b100, $urandom_range(XC - 1), 1);
  release_case(4, 3'b011, XC - RESET_SHORTEST - 3, 1);
  release_case(5, 3'b110, $urandom_range(XC - 1), 0);
  release_case(6, 3'b101, $urandom_range(XC - 1), 1);
endtask

// Flip one stage of one chain in reset and just after it: with both stages set
// in the middle of reset, between B0 and B1, and clear in the first and the
// third cycle after reset. Every flip is one chain wrong at a time.
localparam int UPSET_RESET_SAMPLES = 4;
localparam int UPSET_FLIPS = 4;

task automatic upset_case(int case_number, int chain_index, int chain, int stage, int phase);
  longint rise;
  longint first;
  longint fall;
  $display("[%0d] reset case %0d: upsets of chain %0d stage %0d", cyc, case_number, chain, stage);
  release_reset(case_number, phase, UPSET_RESET_SAMPLES, 0, 0, rise, first);
  fall = rise + UPSET_RESET_SAMPLES;
  fork
    begin
      longint flip_cycles[UPSET_FLIPS] = '{rise + 3, fall + 1, first, first + 2};
      foreach (flip_cycles[k]) begin
        at_cycle(flip_cycles[k]);
        #898;
        flip_target(chain_index, 0, stage);
        $display("[%0d] upset %s bit %0d, %0d cycles after the rise of rst", cyc, upset_last_path, stage,
                 cyc - rise);
      end
    end
  join_none
  release_reads(case_number, first);
  run_crossings(4);
endtask

task automatic test_reset_release_upset();
  int chains[CHAINS];
  int case_number = 0;
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  wait_locked();
  if (!upset_load()) return;
  find_chains(chains);
  run_crossings(12);
  for (int chain = 0; chain < CHAINS; chain++) begin
    for (int stage = 0; stage < 2; stage++) begin
      case_number++;
      if (chains[chain] >= 0) upset_case(case_number, chains[chain], chain, stage, $urandom_range(XC - 1));
    end
  end
  $display("[%0d] %0d synchronizer upsets", cyc, upsets_sync);
  if (upsets_sync != UPSET_FLIPS * 2 * CHAINS) begin
    tb_error($sformatf("%0d synchronizer upsets, expected %0d", upsets_sync, UPSET_FLIPS * 2 * CHAINS));
  end
endtask

`AA_TB_TEST(reset_counters, 3000000)
`AA_TB_TEST(reset_ports, 2000000)
`AA_TB_TEST(reset_release_late, 2000000)
`AA_TB_TEST(reset_release_upset, 2000000)
