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
    "reset_counters", "reset_ports": return 1'b1;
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

// Address the device after a START that must be ignored
task automatic i2c_expect_ignored();
  bit ack;
  longint rise;
  i2c_start();
  i2c_send({DEVICE_ADDR, 1'b0}, ack, rise);
  if (ack) tb_error("the device address was acknowledged after a START taken before the target was enabled");
  else $display("[%0d] device address not acknowledged, as the START came before the target was enabled", cyc);
  i2c_stop();
endtask

// Set auto_lock so that the stimulus locks in the given cycle
task automatic lock_at(longint target);
  at_cycle(target - 1);
  auto_lock = 1;
endtask

// One hardware reset in traffic with its port watch and its first accesses.
// The reset rises at the given phase for the given number of edges. The I2C
// START falls in the first cycle after reset plus start_offset, and the lock
// strobe, carrying BC0, comes lock_delay cycles after that first cycle.
task automatic reset_case(int case_number, int phase, int samples, bit hold_read, bit late_relock,
                          int start_offset, int lock_delay);
  bit [7:0] data[$];
  int sda_before = 0;
  longint rise;
  longint first;
  longint start;
  bit taken;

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

  // START, taken when the lock strobe comes at most 31 edges after its first sample
  at_cycle(start);
  watch_sda_end = start + I2C_ADDRESS_CYCLES;
  taken = (lock_delay <= 31);
  if (taken) begin
    i2c_read(`AA_ADDR_ID, 4, data);
  end else begin
    watch_sda_end = 64'h7FFF_FFFF_FFFF_FFFF;
    i2c_expect_ignored();
    wait (!watch_on);
    i2c_read(`AA_ADDR_ID, 4, data);
  end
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
endtask

`AA_TB_TEST(reset_counters, 3000000)
`AA_TB_TEST(reset_ports, 2000000)
