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
    "reset_counters", "reset_ports", "reset_release_late", "reset_release_upset", "reset_release_pair": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// Reset value of a control-space byte from the register tables, -1 where the
// tables give none. The read runs with the phase locked and the fill done.
function automatic int register_default(int addr);
  case (addr)
    16'h0000: return 8'hA7;
    16'h0001: return `AA_REVISION_VALUE;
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
// of the locking crossing. A0 ends the cycle in which rst rises unless a test
// makes it late.
bit watch_on;
int watch_case;
longint watch_rise;
longint watch_after_a0;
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
  watch_after_a0 = cyc + 1;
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

  if (now <= watch_after_a0) begin
    stage = (now < watch_after_a0) ? "before A0" : "after A0";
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
  /*verilator no_inline_task*/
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


// Synchronizer chains. Chain 2s+c is chain c of synchronizer s, as in the
// bench's view of reset.
`define AA_TB_CHAIN(SYNC, CHAIN) dut.g_reset[SYNC].u_reset_sync.g_chain[CHAIN].u_chain.stage_reg

function automatic string chain_path(int chain);
  return $sformatf("g_reset[%0d].u_reset_sync.g_chain[%0d].u_chain.stage_reg", chain / 2, chain % 2);
endfunction

function automatic string chain_name(int chain);
  return $sformatf("chain %0d of synchronizer %0d", chain % 2, chain / 2);
endfunction

// Scanned register of each chain
int chain_targets[RESET_CHAINS];

// Find the scanned register of each chain, and fail unless the scan holds the
// two stages of every chain and no other synchronizer register
function automatic void find_chains();
  int found = 0;
  for (int chain = 0; chain < RESET_CHAINS; chain++) chain_targets[chain] = -1;
  for (int target = 0; target < upset_targets; target++) begin
    if (!target_is_sync[target]) continue;
    found++;
    for (int chain = 0; chain < RESET_CHAINS; chain++) begin
      if (aa_tb_upset_path(target) == chain_path(chain)) chain_targets[chain] = target;
    end
  end
  for (int chain = 0; chain < RESET_CHAINS; chain++) begin
    if (chain_targets[chain] < 0) begin
      tb_error($sformatf("no upset target %s in the scan", chain_path(chain)));
    end else if (aa_tb_upset_width(chain_targets[chain]) != 2 || aa_tb_upset_depth(chain_targets[chain]) != 1) begin
      tb_error($sformatf("upset target %s has %0d bits in %0d elements, expected 2 in 1", chain_path(chain),
                         aa_tb_upset_width(chain_targets[chain]), aa_tb_upset_depth(chain_targets[chain])));
    end
  end
  $display("[%0d] %0d synchronizer registers in the upset scan", cyc, found);
  if (found != RESET_CHAINS) begin
    tb_error($sformatf("%0d synchronizer registers in the upset scan, expected %0d", found, RESET_CHAINS));
  end
endfunction

// Chain outputs, the second stage of each chain
function automatic bit [RESET_CHAINS-1:0] chain_outputs();
  return {`AA_TB_CHAIN(2, 1)[1], `AA_TB_CHAIN(2, 0)[1], `AA_TB_CHAIN(1, 1)[1], `AA_TB_CHAIN(1, 0)[1],
          `AA_TB_CHAIN(0, 1)[1], `AA_TB_CHAIN(0, 0)[1]};
endfunction

// Hold both stages of a chain, set or clear. Called in the cycle after an edge
// at which the first stage took a new level and the second stage still holds
// the old one, it gives the first stage the old level for that cycle, as a
// first stage that resolves the edge a cycle late does.
task automatic force_chain(int chain, bit set);
  if (set) begin
    case (chain)
      0: force `AA_TB_CHAIN(0, 0) = 2'b11;
      1: force `AA_TB_CHAIN(0, 1) = 2'b11;
      2: force `AA_TB_CHAIN(1, 0) = 2'b11;
      3: force `AA_TB_CHAIN(1, 1) = 2'b11;
      4: force `AA_TB_CHAIN(2, 0) = 2'b11;
      default: force `AA_TB_CHAIN(2, 1) = 2'b11;
    endcase
  end else begin
    case (chain)
      0: force `AA_TB_CHAIN(0, 0) = 2'b00;
      1: force `AA_TB_CHAIN(0, 1) = 2'b00;
      2: force `AA_TB_CHAIN(1, 0) = 2'b00;
      3: force `AA_TB_CHAIN(1, 1) = 2'b00;
      4: force `AA_TB_CHAIN(2, 0) = 2'b00;
      default: force `AA_TB_CHAIN(2, 1) = 2'b00;
    endcase
  end
endtask

task automatic release_chain(int chain);
  case (chain)
    0: release `AA_TB_CHAIN(0, 0);
    1: release `AA_TB_CHAIN(0, 1);
    2: release `AA_TB_CHAIN(1, 0);
    3: release `AA_TB_CHAIN(1, 1);
    4: release `AA_TB_CHAIN(2, 0);
    default: release `AA_TB_CHAIN(2, 1);
  endcase
endtask

// Edges by which A0 (on assertion) or B0 (on release) comes late when the
// chains of the mask resolve the edge late. The Reset section defines them:
// a synchronizer samples rst high when both its chains do and low when either
// does, and A0 and B0 are the first edges at which at least two synchronizers
// sample the new level.
function automatic int late_edges(bit [RESET_CHAINS-1:0] late, bit assertion);
  int syncs_late = 0;
  for (int sync = 0; sync < RESET_SYNCS; sync++) begin
    bit [1:0] pair = late[2*sync+:2];
    if (assertion ? (pair != 2'b00) : (pair == 2'b11)) syncs_late++;
  end
  return (syncs_late >= 2) ? 1 : 0;
endfunction

// Tree watch. All three trees must be asserted in the cycles from tree_from
// through tree_to and clear in every other cycle, 3 ps after each edge and
// 2 ps before the next one. In cycle tree_gap they must be clear before the
// next edge, and from the edge on as well when tree_gap_whole is set. The
// watch of a reset case ends TREE_WATCH_AFTER cycles after reset, after the
// lock and the last upset, because its two time points per cycle double the
// cost of a cycle.
localparam int TREE_WATCH_AFTER = 20;
bit tree_watch_on;
longint tree_from = -1;
longint tree_to = -1;
longint tree_gap = -1;
bit tree_gap_whole;
longint tree_cycles;
longint tree_wrong;

function automatic void tree_check(bit late_in_cycle);
  bit [2:0] expected = (cyc >= tree_from && cyc <= tree_to) ? 3'b111 : 3'b000;
  bit [2:0] trees = dut.rst_tree;
  if (cyc == tree_gap && (late_in_cycle || tree_gap_whole)) expected = 3'b000;
  if (trees !== expected) begin
    tree_wrong++;
    tb_error($sformatf("reset trees %03b %s cycle %0d, expected %03b", trees, late_in_cycle ? "late in" : "early in",
                       cyc, expected));
  end
endfunction

initial begin
  tree_watch_on = 0;
  forever begin
    wait (tree_watch_on);
    wait_edge_offset(3);
    if (tree_watch_on) begin
      tree_check(0);
      #(2 * HALF_PERIOD - 5);
      tree_check(1);
      tree_cycles++;
    end
  end
end

function automatic void tree_watch_start(longint from, longint to);
  tree_from = from;
  tree_to = to;
  tree_gap = -1;
  tree_gap_whole = 0;
  tree_cycles = 0;
  tree_wrong = 0;
  tree_watch_on = 1;
endfunction

function automatic void tree_watch_report(string what);
  $display("[%0d] %s: reset trees checked in %0d cycles, %0d wrong", cyc, what, tree_cycles, tree_wrong);
endfunction

// First strobe of the current grid at or after a cycle
function automatic longint grid_strobe_from(longint from);
  return grid_origin + ((from - grid_origin + XC - 1) / XC) * XC;
endfunction

// Start a reset of the given length in shower traffic at the given phase,
// with the port watch and the tree watch. The next strobe of the old grid
// that the block can take locks the phase again, unless lock_first asks for
// a strobe in the first cycle after reset. A0 or B0 comes a_late or b_late
// edges after the edge next to the change of rst.
task automatic release_reset(int case_number, int phase, int samples, int a_late, int b_late, bit lock_first,
                             output longint rise, output longint first);
  longint lock;
  step_to_phase((phase + XC - 1) % XC);
  @(posedge clk);
  #2;
  auto_lock = 0;
  start_reset(samples);
  watch_start(case_number, 0);
  rise = cyc;
  first = rise + samples + 2 + b_late;
  lock = lock_first ? first : grid_strobe_from(first);

  // Move the bench's reset one cycle later with a late A0, so that the model
  // is reset and the strobes held back when the block enters reset
  if (a_late > 0) begin
    reset_rise = rise + a_late;
    reset_length = samples - a_late;
    watch_after_a0 = rise + 1 + a_late;
  end
  tree_watch_start(rise + 2 + a_late, first - 1);
  $display("[%0d] reset case %0d: %0d edges from phase %0d, trees asserted %0d to %0d, first cycle after reset %0d, lock at %0d",
           cyc, case_number, samples, phase, tree_from - rise, tree_to - rise, first - rise, lock - rise);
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
  tree_watch_report($sformatf("reset case %0d", case_number));
endtask

// One reset with the chains of late resolving the assertion or the release of
// rst a cycle late, by their first stage forced for the cycle after the edge.
// A reset whose assertion is late lasts three edges, so that it is still of
// legal length when A0 comes late.
task automatic release_case(int case_number, bit [RESET_CHAINS-1:0] late, bit assertion, int phase,
                            bit lock_first);
  longint rise;
  longint first;
  longint fall;
  longint edge_cycle;
  int shift = late_edges(late, assertion);
  int samples = assertion ? RESET_SHORTEST + 1 : RESET_SHORTEST;
  string change = "release";
  string edge_name = "B0";
  if (assertion) begin
    change = "assertion";
    edge_name = "A0";
  end
  $display("[%0d] reset case %0d: chains %06b resolve the %s a cycle late, so %s comes %0d edges late", cyc,
           case_number, late, change, edge_name, shift);
  release_reset(case_number, phase, samples, assertion ? shift : 0, assertion ? 0 : shift, lock_first, rise, first);
  fall = rise + samples;
  edge_cycle = assertion ? rise : fall;

  // Hold the late first stages over the edge next to the change
  fork
    begin
      bit [RESET_CHAINS-1:0] old_level = assertion ? '0 : '1;
      bit [RESET_CHAINS-1:0] expected;
      at_cycle(edge_cycle);
      chain_late = late;
      if (!assertion && shift > 0) reset_fall = fall + shift;
      @(posedge clk);
      #3;
      chain_late = '0;
      if (chain_outputs() !== old_level) begin
        tb_error($sformatf("chain outputs %06b after the edge next to the change, expected %06b", chain_outputs(),
                           old_level));
      end
      for (int chain = 0; chain < RESET_CHAINS; chain++) if (late[chain]) force_chain(chain, !assertion);
      #(2 * HALF_PERIOD - 5);
      for (int chain = 0; chain < RESET_CHAINS; chain++) if (late[chain]) release_chain(chain);
      @(posedge clk);
      #3;
      expected = assertion ? ~late : late;
      if (chain_outputs() !== expected) begin
        tb_error($sformatf("chain outputs %06b one edge later, expected %06b", chain_outputs(), expected));
      end
    end
  join_none

  // A strobe with BC0 sampled at the nominal B2 while B0 is late must be ignored
  if (!assertion && shift > 0) begin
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

  // Release: one chain, both chains of one synchronizer, one chain of each of
  // two synchronizers, both chains of two synchronizers, one chain of each of
  // the three
  release_case(1, 6'b000100, 0, XC - RESET_SHORTEST - 2, 1);
  release_case(2, 6'b110000, 0, $urandom_range(XC - 1), 0);
  release_case(3, 6'b001001, 0, $urandom_range(XC - 1), 1);
  release_case(4, 6'b001111, 0, $urandom_range(XC - 1), 0);
  release_case(5, 6'b100110, 0, $urandom_range(XC - 1), 1);

  // Assertion, the same kinds of chain sets
  release_case(6, 6'b100000, 1, $urandom_range(XC - 1), 1);
  release_case(7, 6'b000011, 1, $urandom_range(XC - 1), 0);
  release_case(8, 6'b010010, 1, $urandom_range(XC - 1), 1);
  release_case(9, 6'b111100, 1, $urandom_range(XC - 1), 0);
  release_case(10, 6'b011001, 1, $urandom_range(XC - 1), 1);
endtask

// Flip one stage of one chain in reset and just after it: with both stages set
// in the middle of reset, between B0 and B1, and clear in the first and the
// third cycle after reset. Every flip is one chain wrong at a time.
localparam int UPSET_RESET_SAMPLES = 4;
localparam int UPSET_FLIPS = 4;

task automatic upset_case(int case_number, int chain, int stage, int phase);
  longint rise;
  longint first;
  longint fall;
  $display("[%0d] reset case %0d: upsets of %s stage %0d", cyc, case_number, chain_name(chain), stage);
  release_reset(case_number, phase, UPSET_RESET_SAMPLES, 0, 0, 0, rise, first);
  fall = rise + UPSET_RESET_SAMPLES;
  fork
    begin
      longint flip_cycles[UPSET_FLIPS] = '{rise + 3, fall + 1, first, first + 2};
      foreach (flip_cycles[k]) begin
        at_cycle(flip_cycles[k]);
        #898;
        flip_target(chain_targets[chain], 0, stage);
        $display("[%0d] upset %s bit %0d, %0d cycles after the rise of rst", cyc, upset_last_path, stage,
                 cyc - rise);
      end
    end
  join_none
  release_reads(case_number, first);
  run_crossings(4);
endtask

task automatic test_reset_release_upset();
  int case_number = 0;
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  wait_locked();
  if (!upset_load()) return;
  find_chains();
  run_crossings(12);
  for (int chain = 0; chain < RESET_CHAINS; chain++) begin
    for (int stage = 0; stage < 2; stage++) begin
      case_number++;
      if (chain_targets[chain] >= 0) upset_case(case_number, chain, stage, $urandom_range(XC - 1));
    end
  end
  $display("[%0d] %0d synchronizer upsets", cyc, upsets_sync);
  if (upsets_sync != UPSET_FLIPS * 2 * RESET_CHAINS) begin
    tb_error($sformatf("%0d synchronizer upsets, expected %0d", upsets_sync, UPSET_FLIPS * 2 * RESET_CHAINS));
  end
endtask

// Two chain upsets whose wrong outputs meet in one cycle. A first-stage upset
// makes its chain's output wrong in the whole of the next cycle, and a
// second-stage upset for the rest of its own cycle, so the second flip comes
// one cycle after the first when only the first is in a first stage.
function automatic int pair_gap(int stage_a, int stage_b);
  return (stage_a == 0 && stage_b == 1) ? 1 : 0;
endfunction

// Flip the pair, the first at 900 ps of the current cycle, and return in the
// cycle in which both outputs are wrong, 100 ps after the last flip or 1000 ps
// after the edge
task automatic flip_pair(int chain_a, int stage_a, int chain_b, int stage_b);
  flip_target(chain_targets[chain_a], 0, stage_a);
  $display("[%0d] upset %s bit %0d", cyc, upset_last_path, stage_a);
  if (pair_gap(stage_a, stage_b) > 0) begin
    @(posedge clk);
    #900;
  end
  flip_target(chain_targets[chain_b], 0, stage_b);
  $display("[%0d] upset %s bit %0d", cyc, upset_last_path, stage_b);
  if (stage_b == 0) begin
    @(posedge clk);
    #1000;
  end else begin
    #100;
  end
endtask

// Tell the bench's view of reset that the two chains are wrong until the next
// edge, from the meeting cycle on
task automatic view_pair(int chain_a, int chain_b);
  chain_flipped = (RESET_CHAINS'(1) << chain_a) | (RESET_CHAINS'(1) << chain_b);
  @(posedge clk);
  #3;
  chain_flipped = '0;
endtask

// Outside reset: the two chains must both be set in the meeting cycle, their
// synchronizer set when they share one, and no tree asserted
task automatic pair_outside(int case_number, int chain_a, int stage_a, int chain_b, int stage_b, int phase);
  /*verilator no_inline_task*/
  bit [RESET_CHAINS-1:0] expected_chains = (RESET_CHAINS'(1) << chain_a) | (RESET_CHAINS'(1) << chain_b);
  bit [2:0] expected_syncs = (chain_a / 2 == chain_b / 2) ? 3'(1 << (chain_a / 2)) : 3'b000;
  $display("[%0d] pair case %0d outside reset: %s stage %0d at phase %0d, then %s stage %0d %0d cycles later", cyc,
           case_number, chain_name(chain_a), stage_a, phase, chain_name(chain_b), stage_b,
           pair_gap(stage_a, stage_b));
  step_to_phase(phase);
  flip_pair(chain_a, stage_a, chain_b, stage_b);
  if (chain_outputs() !== expected_chains || dut.rst_sync !== expected_syncs || dut.rst_tree !== 3'b000) begin
    tb_error($sformatf("pair case %0d: chain outputs %06b, synchronizers %03b, trees %03b in the meeting cycle, expected %06b, %03b, 000",
                       case_number, chain_outputs(), dut.rst_sync, dut.rst_tree, expected_chains, expected_syncs));
  end else begin
    $display("[%0d] pair case %0d: chain outputs %06b and synchronizers %03b in the meeting cycle, trees clear", cyc,
             case_number, chain_outputs(), dut.rst_sync);
  end
  view_pair(chain_a, chain_b);
  run_crossings(2);
endtask

// In reset: both chains must be clear in the gap cycle, their synchronizers
// clear and every tree released, and the reset goes on from the next cycle.
// A BC0 strobe is sampled at the edge that ends the gap.
localparam int PAIR_RESET_SAMPLES = 8;
localparam int PAIR_GAP = 5;

task automatic pair_in_reset(int case_number, int chain_a, int stage_a, int chain_b, int stage_b, int phase,
                             bit all_counters);
  longint rise;
  longint first;
  longint gap;
  bit [RESET_CHAINS-1:0] expected_chains = ~((RESET_CHAINS'(1) << chain_a) | (RESET_CHAINS'(1) << chain_b));
  bit [2:0] expected_syncs = ~(3'(1 << (chain_a / 2)) | 3'(1 << (chain_b / 2)));
  bit [7:0] data[$];

  // Move registers and counters off their reset values
  $display("[%0d] pair case %0d: link delays, BC0_PRESET and a bad fast command before the reset", cyc,
           case_number);
  for (int link = 0; link < 4; link++) data.push_back(8'(link + 2));
  i2c_write(`AA_ADDR_LINK_DELAY, data);
  data.delete();
  push_bytes(data, 2, 12'h2A5);
  i2c_write(`AA_ADDR_BC0_PRESET, data);
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0) ^ 8'h80, '0);
  drain_directed();

  $display("[%0d] pair case %0d in reset: %s stage %0d and %s stage %0d, wrong together in cycle %0d of reset",
           cyc, case_number, chain_name(chain_a), stage_a, chain_name(chain_b), stage_b, PAIR_GAP);

  // Send empty crossings from the reset on, so that no saturation counter
  // moves while the counters are read
  payload_mode = PAY_EMPTY;
  release_reset(case_number, phase, PAIR_RESET_SAMPLES, 0, 0, 0, rise, first);
  gap = rise + PAIR_GAP;
  tree_gap = gap;
  tree_gap_whole = (stage_a == 0 && stage_b == 0);
  fork
    begin
      at_cycle((stage_a == 0) ? gap - 1 : gap);
      #898;
      flip_pair(chain_a, stage_a, chain_b, stage_b);
      if (cyc != gap) tb_error($sformatf("pair case %0d: the outputs met in cycle %0d, expected %0d", case_number, cyc, gap));
      if (chain_outputs() !== expected_chains || dut.rst_sync !== expected_syncs || dut.rst_tree !== 3'b000) begin
        tb_error($sformatf("pair case %0d: chain outputs %06b, synchronizers %03b, trees %03b in the gap, expected %06b, %03b, 000",
                           case_number, chain_outputs(), dut.rst_sync, dut.rst_tree, expected_chains, expected_syncs));
      end else begin
        $display("[%0d] pair case %0d: chain outputs %06b and synchronizers %03b in the gap, trees released",
                 cyc, case_number, chain_outputs(), dut.rst_sync);
      end
      view_pair(chain_a, chain_b);
    end
    begin
      at_cycle(gap);
      s_strobe = 1'b1;
      s_fcmd = fcmd_word(1, 0, 0, 0);
    end
  join_none
  release_reads(case_number, first);

  // The block must be in its reset state and run against the model
  if (all_counters) $display("[%0d] pair case %0d: STATUS, every counter, the link delays and BC0_PRESET", cyc, case_number);
  else $display("[%0d] pair case %0d: STATUS, CNT_FCMD, the link delays and BC0_PRESET", cyc, case_number);
  i2c_read(`AA_ADDR_STATUS, 1, data);
  if (data.size() != 1 || data[0] !== STATUS_LOCKED_FILLED) begin
    tb_error($sformatf("pair case %0d: STATUS reads %0d bytes, the first %02h, expected %02h", case_number,
                       data.size(), (data.size() > 0) ? data[0] : 8'h00, STATUS_LOCKED_FILLED));
  end
  if (all_counters) begin
    i2c_read(`AA_ADDR_COUNTERS, 2 * `AA_NUM_COUNTERS, data);
  end else begin
    i2c_read(`AA_ADDR_COUNTERS + 2 * `AA_CNT_FCMD, 2, data);
  end
  foreach (data[k]) begin
    int addr = all_counters ? `AA_ADDR_COUNTERS + k : `AA_ADDR_COUNTERS + 2 * `AA_CNT_FCMD + k;
    if (data[k] !== 8'h00) tb_error($sformatf("pair case %0d: %s reads %02h, expected 00", case_number,
                                              register_name(addr), data[k]));
  end
  i2c_read(`AA_ADDR_LINK_DELAY, 4, data);
  foreach (data[k]) begin
    if (data[k] !== 8'h00) tb_error($sformatf("pair case %0d: link delay %0d reads %02h, reset value 00",
                                              case_number, k, data[k]));
  end
  i2c_read(`AA_ADDR_BC0_PRESET, 2, data);
  foreach (data[k]) begin
    if (data[k] !== 8'h00) tb_error($sformatf("pair case %0d: BC0_PRESET byte %0d reads %02h, reset value 00",
                                              case_number, k, data[k]));
  end
  payload_mode = PAY_SHOWER;
  run_crossings(12);
endtask

task automatic test_reset_release_pair();
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  wait_locked();
  if (!upset_load()) return;
  find_chains();
  run_crossings(12);

  // Outside reset: the two chains of each synchronizer, and chains of
  // different synchronizers, the first pair as the design review found it
  tree_watch_start(-1, -1);
  pair_outside(1, 0, 0, 1, 1, XC - 1);
  pair_outside(2, 3, 0, 2, 1, XC - 1);
  pair_outside(3, 4, 0, 5, 0, 6);
  pair_outside(4, 2, 1, 3, 1, 9);
  pair_outside(5, 0, 0, 3, 1, XC - 1);
  pair_outside(6, 2, 0, 4, 0, 3);
  pair_outside(7, 5, 1, 1, 1, 11);
  pair_outside(8, 1, 0, 4, 1, 0);
  tree_watch_on = 0;
  tree_watch_report("pairs outside reset");
  check_upset_zero("after the pairs outside reset");
  run_crossings(4);

  // In reset: chains of different synchronizers
  pair_in_reset(9, 0, 0, 5, 0, $urandom_range(XC - 1), 1);
  pair_in_reset(10, 3, 1, 4, 1, $urandom_range(XC - 1), 0);
  pair_in_reset(11, 1, 0, 2, 1, $urandom_range(XC - 1), 0);
  $display("[%0d] %0d synchronizer upsets", cyc, upsets_sync);
  if (upsets_sync != 22) tb_error($sformatf("%0d synchronizer upsets, expected 22", upsets_sync));
endtask

`undef AA_TB_CHAIN

`AA_TB_TEST(reset_counters, 3000000)
`AA_TB_TEST(reset_ports, 2000000)
`AA_TB_TEST(reset_release_late, 2000000)
`AA_TB_TEST(reset_release_upset, 2000000)
`AA_TB_TEST(reset_release_pair, 2000000)
