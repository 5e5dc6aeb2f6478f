// Bank swap scoreboard and tests

localparam int STATUS_ACTIVE_BANK = 3;
localparam int STATUS_ARMED = 4;
localparam int STATUS_WRITE_BLOCKED = 5;
localparam int STATUS_WRITE_REFUSED = 6;

// A swap the model executed, waiting for the design's bank change and event
typedef struct {
  longint strobe;
  longint index;
  bit bank;
  int toggles;
  int events;
  int counts;
} swap_open_t;

swap_open_t swap_open[$];
longint swap_count_due[longint];

// Tallies of the swap check
longint swap_commands;
longint swap_executed;
longint swap_unarmed;
longint swap_closed;
longint swap_toggles;
longint swap_events;
longint swap_reset_events;
longint swap_header_checked;
longint swap_header_changes;
longint swap_faults;
longint swap_last_strobe = -1;
longint swap_counts;
longint swap_count_clears;
int swap_count_latency;

// The three copies of CNT_SWAP, as the upset scan names them
import "DPI-C" function int aa_tb_upset_value(input int index, input int element);
int swap_counter_copy[3] = '{-1, -1, -1};
int swap_counter_value;
bit swap_counter_ready;

// State carried from cycle to cycle
bit swap_model_bank;
bit swap_design_bank;
longint swap_taken_seen;
bit swap_header_known;
bit swap_header_bank;
longint swap_header_count;

// Self-test mode: faults are counted instead of failing the run
bit swap_expect_faults;

function automatic void swap_fault(string msg);
  swap_faults++;
  if (swap_expect_faults) $display("[%0d] swap check caught: %s", cyc, msg);
  else tb_error($sformatf("swap check: %s", msg));
endfunction

// Forget everything in flight and restart from bank A
function automatic void swap_check_reset();
  swap_open.delete();
  swap_count_due.delete();
  swap_model_bank = 1'b0;
  swap_design_bank = 1'b0;
  swap_counter_value = 0;
  swap_taken_seen = crossings_sent;
  swap_header_known = 1'b0;
endfunction

// Record the swap the model made, if any, for a crossing taken in this cycle
function automatic void swap_model_step();
  int status;
  bit model_bank;
  bit command;
  if (crossings_sent == swap_taken_seen) return;
  swap_taken_seen = crossings_sent;
  status = aa_model_i2c_read(model, `AA_ADDR_STATUS);
  model_bank = status[STATUS_ACTIVE_BANK];
  command = s_strobe && fcmd_valid(s_fcmd) && s_fcmd[`AA_FCMD_BANK_SWAP];
  if (command) swap_commands++;
  if (model_bank != swap_model_bank) begin
    swap_open_t entry;
    if (!command) swap_fault($sformatf("model changed bank in crossing %0d without a swap command", crossing_index));
    entry.strobe = cyc;
    entry.index = crossing_index;
    entry.bank = model_bank;
    entry.toggles = 0;
    entry.events = 0;
    entry.counts = 0;
    swap_open.push_back(entry);
    swap_executed++;
    swap_last_strobe = cyc;
    swap_model_bank = model_bank;
  end else if (command) begin
    swap_unarmed++;
  end
  swap_count_due[cyc+LATENCY] = swap_executed;
endfunction

// Find the copies of CNT_SWAP among the scanned control flops
function automatic void swap_counter_find();
  string file = "build/top/scan/upset_targets.txt";
  int count;
  void'($value$plusargs("upset_targets=%s", file));
  count = aa_tb_upset_load(file, "dut");
  for (int index = 0; index < count; index++) begin
    for (int copy = 0; copy < 3; copy++) begin
      if (aa_tb_upset_path(index) == $sformatf("u_ctl.u_counters.g_counter[%0d].u_count.u_copy%0d.value_reg",
                                               `AA_CNT_SWAP, copy)) begin
        swap_counter_copy[copy] = index;
      end
    end
  end
  if (count < 0 || swap_counter_copy[0] < 0 || swap_counter_copy[1] < 0 || swap_counter_copy[2] < 0) begin
    tb_error($sformatf("swap check: no three copies of CNT_SWAP in the upset scan %s", file));
  end
  swap_counter_ready = 1'b1;
endfunction

// CNT_SWAP as the vote of its three copies
function automatic int swap_counter_read();
  int a = aa_tb_upset_value(swap_counter_copy[0], 0);
  int b = aa_tb_upset_value(swap_counter_copy[1], 0);
  int c = aa_tb_upset_value(swap_counter_copy[2], 0);
  return (a & b) | (b & c) | (a & c);
endfunction

// Match a bank change (0), a swap event (1) or a count (2) of the design with an open swap
function automatic int swap_match(int what);
  foreach (swap_open[k]) begin
    longint age = cyc - swap_open[k].strobe;
    if (age < 1 || age > XC) continue;
    if (what == 0 && swap_open[k].toggles == 0 && age == 2) return k;
    if (what == 1 && swap_open[k].events == 0) return k;
    if (what == 2 && swap_open[k].counts == 0 && age >= 2 && age <= 10) return k;
  end
  return -1;
endfunction

// Compare the design's active bank and swap event with the model's swaps
function automatic void swap_design_step(bit design_bank, bit design_event, int design_count);
  int slot;
  if (design_bank != swap_design_bank) begin
    swap_toggles++;
    slot = swap_match(0);
    if (slot < 0) begin
      swap_fault($sformatf("active bank changed to %0b other than at the end of cycle 1 of an armed swap", design_bank));
    end else begin
      swap_open[slot].toggles++;
      if (design_bank != swap_open[slot].bank) begin
        swap_fault($sformatf("swap of crossing %0d made bank %0b active, model bank %0b", swap_open[slot].index,
                             design_bank, swap_open[slot].bank));
      end
    end
    swap_design_bank = design_bank;
  end
  if (design_event) begin
    swap_events++;
    slot = swap_match(1);
    if (slot < 0) swap_fault("swap event with no armed swap in the crossing before");
    else swap_open[slot].events++;
  end

  // CNT_SWAP counts one per executed swap, or is cleared
  if (design_count == 0 && swap_counter_value != 0) begin
    swap_count_clears++;
  end else if (design_count == swap_counter_value + 1 || (design_count == 16'hFFFF && swap_counter_value == 16'hFFFF)) begin
    if (design_count != swap_counter_value) begin
      swap_counts++;
      slot = swap_match(2);
      if (slot < 0) begin
        swap_fault($sformatf("CNT_SWAP counted to %0d other than within eight cycles of an armed swap", design_count));
      end else begin
        swap_open[slot].counts++;
        if (cyc - swap_open[slot].strobe > swap_count_latency) swap_count_latency = int'(cyc - swap_open[slot].strobe);
      end
    end
  end else if (design_count != swap_counter_value) begin
    swap_fault($sformatf("CNT_SWAP went from %0d to %0d in one cycle", swap_counter_value, design_count));
  end
  swap_counter_value = design_count;

  // Close the swaps whose crossing has ended
  while (swap_open.size() > 0 && cyc - swap_open[0].strobe > XC) begin
    swap_open_t entry = swap_open.pop_front();
    if (entry.toggles != 1 || entry.events != 1 || entry.counts != 1) begin
      swap_fault($sformatf("swap of crossing %0d (strobe at cycle %0d): %0d bank changes, %0d swap events and %0d counts, expected one each",
                           entry.index, entry.strobe, entry.toggles, entry.events, entry.counts));
    end else begin
      swap_closed++;
    end
  end
  if (swap_open.size() == 0 && design_bank != swap_model_bank) begin
    swap_fault($sformatf("active bank %0b, model bank %0b", design_bank, swap_model_bank));
    swap_design_bank = swap_model_bank;
  end
endfunction

// The header bank bit of consecutive sent crossings changes exactly when the
// model swapped an odd number of times between them
function automatic void swap_header_step();
  longint due;
  if (m_valid === 1'b1 && swap_count_due.exists(cyc) && expected_words.exists(cyc) &&
      expected_words[cyc][`AA_HDR_VALID]) begin
    longint count = swap_count_due[cyc];
    bit bank = m_data[`AA_HDR_BANK];
    if (swap_header_known) begin
      bit expect_change = ((count - swap_header_count) % 2) != 0;
      bit seen_change = (bank != swap_header_bank);
      if (count != swap_header_count) swap_header_checked++;
      if (seen_change) swap_header_changes++;
      if (seen_change != expect_change) begin
        swap_fault($sformatf("header bank went from %0b to %0b across %0d model swaps", swap_header_bank, bank,
                             count - swap_header_count));
      end
    end
    swap_header_known = 1'b1;
    swap_header_bank = bank;
    swap_header_count = count;
  end
  while (swap_count_due.first(due) && due <= cyc) swap_count_due.delete(due);
endfunction

// Look after the stimulus of a cycle and before the scoreboard takes its slot.
// The monitor calls this at its own time point.
function automatic void swap_check_cycle();
  if (rst || cyc <= reset_fall + 1) begin
    if (dut.u_ctl.wts_swapped === 1'b1) swap_reset_events++;
    swap_check_reset();
  end else begin
    if (!swap_counter_ready) begin
      swap_counter_find();
      swap_counter_value = swap_counter_read();
    end
    swap_model_step();
    swap_design_step(dut.u_wts.u_swap.active_bank, dut.u_ctl.wts_swapped === 1'b1, swap_counter_read());
    swap_header_step();
  end
endfunction

initial begin
  swap_check_reset();

  // Count the power-up value too, which a cover point samples at the first edge
  #1;
  if (dut.u_ctl.wts_swapped === 1'b1) swap_reset_events++;
end

final begin
  $display("swap check: %0d swap commands, %0d armed swaps executed by the model, %0d unarmed", swap_commands,
           swap_executed, swap_unarmed);
  $display("swap check: %0d swaps with exactly one bank change, one swap event and one count, %0d bank changes, %0d events, %0d counts (latest %0d cycles after the strobe), %0d clears, %0d event cycles from power-up to the end of reset",
           swap_closed, swap_toggles, swap_events, swap_counts, swap_count_latency, swap_count_clears, swap_reset_events);
  $display("swap check: %0d sent headers across a swap compared, %0d header bank changes, %0d faults",
           swap_header_checked, swap_header_changes, swap_faults);
end

// Timed bank writes against the blocked window

// Cycles from the call of a one-byte i2c_write to the SCL rise of the data
// byte's eighth bit: the START, then three whole bytes of nine bits and seven
// more bits, each bit two half periods after a half period of setup
localparam longint WINDOW_RISE = I2C_HALF * (2 + 2 * (3 * 9 + 7));
localparam int WINDOW_FREE = XC * `AA_BLOCK_CROSSINGS;
localparam int WINDOW_WEIGHT = 40;

bit window_bank;
int window_refused;
bit window_case_refused;
bit [7:0] window_expect[int];

// Wait for the given cycle, just after its edge
task automatic wait_cycle(longint target);
  while (cyc < target) begin
    @(posedge clk);
    #2;
  end
endtask

// First cycle after the blocked window, counted from the swap strobe: cycle 0
// of the tenth crossing to start after the swap crossing, where a relock
// strobe at the given cycle starts a crossing of its own
function automatic int window_free_cycle(int relock_at);
  int crossings_before;
  if (relock_at < 0) return WINDOW_FREE;
  crossings_before = relock_at / XC;
  return relock_at + XC * (`AA_BLOCK_CROSSINGS - crossings_before - 1);
endfunction

// Arm a swap, send it with a crossing strobe and time a one-byte write to the
// bank that the swap makes inactive, so that the byte is judged the given
// number of cycles after that strobe. A relock strobe can be sent at a given
// cycle after the swap strobe as well. The byte is judged in the cycle that
// ends 40 edges after the first edge with SCL high for its eighth bit. It
// must be refused up to the last cycle before crossing n + 10 starts, because
// the swap is armed through cycle 1 and the window follows, and taken from
// cycle 0 of crossing n + 10 on.
task automatic window_case(int judged, int weight, output int addr, input int relock_at = -1);
  bit [7:0] data[$];
  bit old_bank = window_bank;
  bit [7:0] old_value;
  bit [7:0] new_value;
  int free = window_free_cycle(relock_at);
  bit taken = judged >= free;
  bit acknowledged;
  longint strobe;
  longint start;
  longint refused_before;
  addr = (old_bank ? int'(`AA_BANK_B_BASE) : int'(`AA_BANK_A_BASE)) + int'(`AA_OFS_L1W) + weight;
  old_value = 8'(aa_model_i2c_read(model, addr));
  new_value = old_value ^ 8'h5A;

  // Arm, and clear the sticky status in the same transaction
  data = '{8'h01, 8'h00, 8'h02};
  i2c_write(`AA_ADDR_CTRL, data);

  // Choose the swap strobe on the grid so that the write starts from now on
  strobe = cyc + WINDOW_RISE + `AA_I2C_COMMIT - judged + 2 * XC;
  strobe = strobe - (strobe - grid_origin) % XC;
  start = strobe + judged - `AA_I2C_COMMIT - WINDOW_RISE;
  if (relock_at >= 0) begin
    $display("[%0d] relock strobe planned at cycle %0d after the swap strobe, window ends before cycle %0d", cyc,
             relock_at, free);
  end
  $display("[%0d] write to %04h judged in cycle %0d after the swap strobe at cycle %0d, expected %s", cyc, addr,
           judged, strobe, taken ? "taken" : "refused");
  fork
    begin
      wait_cycle(start);
      refused_before = i2c_refused;
      i2c_write_byte(addr, new_value);
      acknowledged = (i2c_refused == refused_before);
    end
    begin
      wait_cycle(strobe - XC / 2);
      queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
    end
    begin
      if (relock_at > 0) begin
        wait_cycle(strobe + relock_at - 1);
        relock_fcmd = fcmd_word(0, 1, 0, 0);
        relock_phase = relock_at % XC;
      end
    end
  join
  window_bank = ~old_bank;
  window_case_refused = !taken;
  if (!taken) window_refused++;
  window_expect[addr] = taken ? new_value : old_value;

  // Check that the plan held, then the acknowledge
  if (swap_last_strobe != strobe) begin
    tb_error($sformatf("swap executed at the strobe of cycle %0d, planned %0d", swap_last_strobe, strobe));
  end
  if (relock_at > 0 && grid_origin != strobe + relock_at) begin
    tb_error($sformatf("grid relocked at cycle %0d, planned %0d", grid_origin, strobe + relock_at));
  end
  if (i2c_last_commit != strobe + judged) begin
    tb_error($sformatf("write judged in cycle %0d after the strobe, planned %0d", i2c_last_commit - strobe, judged));
  end
  if (acknowledged != taken) begin
    tb_error($sformatf("byte judged in cycle %0d after the swap was %s", judged,
                       acknowledged ? "acknowledged" : "not acknowledged"));
  end
  $display("[%0d] byte judged in cycle %0d after the swap: %s", cyc, judged,
           acknowledged ? "acknowledged" : "refused");
endtask

// Check STATUS, CNT_REFUSED and the written byte
task automatic window_results(int addr);
  bit [7:0] data[$];
  int value;
  i2c_read(`AA_ADDR_STATUS, 1, data);
  $display("[%0d] STATUS %02h", cyc, (data.size() > 0) ? data[0] : 8'hxx);
  if (data.size() != 1 || data[0][STATUS_WRITE_REFUSED] != window_case_refused || data[0][STATUS_ARMED] ||
      data[0][STATUS_WRITE_BLOCKED] || data[0][STATUS_ACTIVE_BANK] != window_bank) begin
    tb_error($sformatf("STATUS %02h, expected WRITE_REFUSED %0b, not armed or blocked, bank %0b",
                       (data.size() > 0) ? data[0] : 8'hxx, window_case_refused, window_bank));
  end
  read_counter(`AA_CNT_REFUSED, value);
  $display("[%0d] CNT_REFUSED %0d, expected %0d", cyc, value, window_refused);
  if (value != window_refused) tb_error($sformatf("CNT_REFUSED %0d, expected %0d", value, window_refused));
  i2c_read(addr, 1, data);
  $display("[%0d] %04h reads %02h, expected %02h", cyc, addr, (data.size() > 0) ? data[0] : 8'hxx,
           window_expect[addr]);
  if (data.size() != 1 || data[0] !== window_expect[addr]) begin
    tb_error($sformatf("%04h reads %02h, expected %02h", addr, (data.size() > 0) ? data[0] : 8'hxx,
                       window_expect[addr]));
  end
endtask

// Traffic and banks of every window test
task automatic window_setup();
  payload_mode = PAY_SHOWER;
  reader_check = 1;
  preload_banks("random_s1", "random_s2");
  wait_locked();
  window_bank = 1'b0;
  window_refused = 0;
  run_crossings(12);
endtask

// One armed swap with a bank write judged in the given cycle after its strobe
task automatic swap_window_test(int judged);
  /*verilator no_inline_task*/
  int addr;
  window_setup();
  window_case(judged, WINDOW_WEIGHT, addr);
  window_results(addr);
  run_crossings(12);
endtask

// Cycle 1 (still armed), the first, a middle and the last cycle of the window,
// and cycles 140 and 141, the first two of crossing n + 10
task automatic test_swap_window_first();
  swap_window_test(1);
endtask

task automatic test_swap_window_inside_first();
  swap_window_test(2);
endtask

task automatic test_swap_window_middle();
  swap_window_test(WINDOW_FREE / 2);
endtask

task automatic test_swap_window_inside_last();
  swap_window_test(WINDOW_FREE - 1);
endtask

task automatic test_swap_window_last();
  swap_window_test(WINDOW_FREE);
endtask

task automatic test_swap_window_after();
  swap_window_test(WINDOW_FREE + 1);
endtask

// Windows shortened by a relock: one inside the window, with bytes judged in
// the last cycle before crossing n + 10 and in its first cycle, then one that
// starts crossing n + 10 itself, with bytes in the cycles before and of the
// relock strobe
localparam int WINDOW_RELOCK_INSIDE = 4 * XC + 9;
localparam int WINDOW_RELOCK_TENTH = 9 * XC + 5;

task automatic test_swap_window_relock();
  int relocks[2] = '{WINDOW_RELOCK_INSIDE, WINDOW_RELOCK_TENTH};
  int addr;
  window_setup();
  for (int k = 0; k < 2; k++) begin
    int relock_at = relocks[k];
    int free = window_free_cycle(relock_at);
    window_case(free - 1, WINDOW_WEIGHT + 2 * k, addr, relock_at);
    window_results(addr);
    run_crossings(12);
    window_case(free, WINDOW_WEIGHT + 2 * k + 1, addr, relock_at);
    window_results(addr);
    run_crossings(12);
  end
endtask

`AA_TB_TEST(swap_window_first, 1000000)
`AA_TB_TEST(swap_window_inside_first, 1000000)
`AA_TB_TEST(swap_window_middle, 1000000)
`AA_TB_TEST(swap_window_inside_last, 1000000)
`AA_TB_TEST(swap_window_last, 1000000)
`AA_TB_TEST(swap_window_after, 1000000)
`AA_TB_TEST(swap_window_relock, 2000000)

// Faults planted on the design's swap event, each of which the swap check must report
longint planted_faults;

task automatic expect_caught(string what);
  run_crossings(2);
  if (swap_faults == planted_faults) tb_error($sformatf("swap check did not report a %s", what));
  $display("[%0d] %s: %0d faults reported", cyc, what, swap_faults - planted_faults);
  planted_faults = swap_faults;
endtask

task automatic test_swap_check_faults();
  longint strobe;
  payload_mode = PAY_SHOWER;
  swap_expect_faults = 1;
  planted_faults = 0;
  wait_locked();
  run_crossings(12);

  // A second swap event in the crossing of an armed swap
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  strobe = swap_last_strobe;
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  wait (swap_last_strobe != strobe);
  wait_cycle(swap_last_strobe + 9);
  force dut.u_ctl.wts_swapped = 1'b1;
  wait_cycle(cyc + 1);
  release dut.u_ctl.wts_swapped;
  expect_caught("doubled swap event");

  // A swap event without a swap
  wait_cycle(cyc + 5);
  force dut.u_ctl.wts_swapped = 1'b1;
  wait_cycle(cyc + 1);
  release dut.u_ctl.wts_swapped;
  expect_caught("swap event without a swap");

  // An armed swap whose event is lost
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  strobe = swap_last_strobe;
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  wait (swap_last_strobe != strobe);
  force dut.u_ctl.wts_swapped = 1'b0;
  wait_cycle(swap_last_strobe + XC);
  release dut.u_ctl.wts_swapped;
  expect_caught("lost swap event");
  swap_expect_faults = 0;
  run_crossings(12);
endtask

`AA_TB_TEST(swap_check_faults, 2000000)

// Torn bank constants: a byte above the first of a constant follows only its
// own lower byte, taken, in the same bank. Each test fills
// lane 0 of the bank holding register with a byte of another constant, refuses
// the lower byte of a two-byte constant by the bank rules around an armed swap,
// and sends its upper byte once the bank rules would take it. That byte must be
// refused and the constant keep its old value, and the constant then takes a
// whole write in order.

// Cycles from the judgement of one data byte to that of the next byte of the transfer
localparam int TORN_BYTE_CYCLES = 2 * I2C_HALF * 9;

// Lower byte judged 300 cycles before the swap strobe, armed and in the active bank
localparam int TORN_SWAP_JUDGED = -300;

// Lower byte judged in cycle 139 after the swap strobe, the last of the blocked window
localparam int TORN_WINDOW_JUDGED = WINDOW_FREE - 1;

int torn_refused;

// Write one data byte and compare its acknowledge with the case
task automatic torn_byte(int addr, int value, bit expect_taken);
  /*verilator no_inline_task*/
  i2c_write_byte(addr, value);
  if (i2c_write_acks.size() != 1 || i2c_write_acks[0] != expect_taken) begin
    tb_error($sformatf("write of %02h to %04h: acknowledge %s, the case expects %0b", value, addr,
                       (i2c_write_acks.size() == 1) ? $sformatf("%0b", i2c_write_acks[0]) : "missing", expect_taken));
  end
  if (!expect_taken) torn_refused++;
endtask

// Send a crossing with a bank-swap command, and a write transfer timed so that
// its first data byte is judged the given number of cycles after that
// crossing's strobe. The later bytes follow every TORN_BYTE_CYCLES cycles.
task automatic torn_swap_write(int addr, bit [7:0] data[$], int judged, output longint strobe);
  /*verilator no_inline_task*/
  longint start;
  longint last_judged;
  strobe = cyc + WINDOW_RISE + `AA_I2C_COMMIT - judged + 2 * XC;
  strobe = strobe - (strobe - grid_origin) % XC;
  start = strobe + judged - `AA_I2C_COMMIT - WINDOW_RISE;
  last_judged = strobe + judged + TORN_BYTE_CYCLES * (data.size() - 1);
  $display("[%0d] write of %0d bytes to %04h, first judged in cycle %0d and last in cycle %0d after the swap strobe at cycle %0d",
           cyc, data.size(), addr, judged, last_judged - strobe, strobe);
  fork
    begin
      wait_cycle(start);
      i2c_write(addr, data);
    end
    begin
      wait_cycle(strobe - XC / 2);
      queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
    end
  join

  // Check that the plan held
  if (swap_last_strobe != strobe) begin
    tb_error($sformatf("swap executed at the strobe of cycle %0d, planned %0d", swap_last_strobe, strobe));
  end
  if (i2c_last_commit != last_judged) begin
    tb_error($sformatf("last byte judged in cycle %0d after the swap strobe, planned %0d", i2c_last_commit - strobe,
                       last_judged - strobe));
  end
endtask

// Compare the acknowledges of the last write transfer with the case
function automatic void torn_acks(string what, bit expect_taken[$]);
  /*verilator no_inline_task*/
  string seen = "";
  string wanted = "";
  foreach (i2c_write_acks[k]) seen = {seen, $sformatf("%0b", i2c_write_acks[k])};
  foreach (expect_taken[k]) begin
    wanted = {wanted, $sformatf("%0b", expect_taken[k])};
    if (!expect_taken[k]) torn_refused++;
  end
  $display("[%0d] %s: acknowledges %s, the case expects %s", cyc, what, seen, wanted);
  if (seen != wanted) tb_error($sformatf("%s: acknowledges %s, the case expects %s", what, seen, wanted));
endfunction

// Read a constant back over I2C, each byte against the model, and compare it with the case
task automatic torn_readback(int addr, int bytes, longint expected);
  /*verilator no_inline_task*/
  bit [7:0] data[$];
  longint value = 0;
  i2c_read(addr, bytes, data);
  foreach (data[k]) value |= longint'(data[k]) << (8 * k);
  $display("[%0d] %04h reads %0h, the case expects %0h", cyc, addr, value, expected);
  if (data.size() != bytes || value != expected) begin
    tb_error($sformatf("%04h reads %0h, the case expects %0h", addr, value, expected));
  end
endtask

// CNT_REFUSED and STATUS against the model, and against the refusals of the case
task automatic torn_status(bit active_bank);
  /*verilator no_inline_task*/
  bit [7:0] data[$];
  int value;
  read_counter(`AA_CNT_REFUSED, value);
  $display("[%0d] CNT_REFUSED %0d, the case expects %0d", cyc, value, torn_refused);
  if (value != torn_refused) tb_error($sformatf("CNT_REFUSED %0d, the case expects %0d", value, torn_refused));
  i2c_read(`AA_ADDR_STATUS, 1, data);
  $display("[%0d] STATUS %02h", cyc, (data.size() > 0) ? data[0] : 8'hxx);
  if (data.size() != 1 || !data[0][STATUS_WRITE_REFUSED] || data[0][STATUS_ARMED] || data[0][STATUS_WRITE_BLOCKED] ||
      data[0][STATUS_ACTIVE_BANK] != active_bank) begin
    tb_error($sformatf("STATUS %02h, the case expects WRITE_REFUSED, not armed or blocked, bank %0b",
                       (data.size() > 0) ? data[0] : 8'hxx, active_bank));
  end
endtask

// Lock, two crossings, a byte of bank B GAIN[0] into lane 0, and the arm
task automatic torn_setup(bit [7:0] lane0);
  /*verilator no_inline_task*/
  payload_mode = PAY_SHOWER;
  reader_check = 1;
  torn_refused = 0;
  wait_locked();
  run_crossings(2);
  $display("[%0d] bank B GAIN[0] low byte %02h into lane 0, then arm", cyc, lane0);
  torn_byte(int'(`AA_BANK_B_BASE) + int'(`AA_OFS_GAIN), lane0, 1'b1);
  i2c_write_byte(`AA_ADDR_CTRL, 8'h01);
endtask

// Case 1: B1[4] of bank A, the active bank, with its lower byte judged while
// armed before the swap of crossing n and its upper byte after the window,
// when bank A is inactive
task automatic test_torn_swap();
  int addr = int'(`AA_BANK_A_BASE) + int'(`AA_OFS_L1R) + 5 * 4;
  bit [7:0] data[$] = '{8'h14, 8'h3C};
  bit refused[$] = '{1'b0, 1'b0};
  bit taken[$] = '{1'b1, 1'b1};
  longint strobe;
  torn_setup(8'h4E);
  torn_swap_write(addr, data, TORN_SWAP_JUDGED, strobe);
  torn_acks("B1[4] over the swap", refused);
  torn_readback(addr, 2, 0);
  torn_status(1'b1);
  $display("[%0d] B1[4] written whole", cyc);
  write_constant(addr, 2, 16'h3C14);
  torn_acks("B1[4] whole", taken);
  torn_readback(addr, 2, 16'h3C14);
  run_crossings(2);
endtask

// Case 2: GAIN[33] of bank A, inactive after the swap of crossing n, with its
// lower byte judged in cycle 139 after the swap strobe, the last cycle of the
// blocked window, and its upper byte after the window
task automatic test_torn_window();
  int addr = int'(`AA_BANK_A_BASE) + int'(`AA_OFS_GAIN) + 2 * 33;
  bit [7:0] data[$] = '{8'h3C, 8'h05};
  bit refused[$] = '{1'b0, 1'b0};
  bit taken[$] = '{1'b1, 1'b1};
  longint strobe;
  torn_setup(8'hA5);
  torn_swap_write(addr, data, TORN_WINDOW_JUDGED, strobe);
  torn_acks("GAIN[33] over the end of the window", refused);
  torn_readback(addr, 2, 12'h800);
  torn_status(1'b1);
  $display("[%0d] GAIN[33] written whole", cyc);
  write_constant(addr, 2, 12'h53C);
  torn_acks("GAIN[33] whole", taken);
  torn_readback(addr, 2, 12'h53C);
  run_crossings(2);
endtask

`AA_TB_TEST(torn_swap, 1000000)
`AA_TB_TEST(torn_window, 1000000)

// Order of a bank constant before the first lock, and across a STOP and a
// START that the spike filter removes

// Bank B GAIN[0] and GAIN[1], and B1[2] of bank B
localparam int TORN_GAIN0 = int'(`AA_BANK_B_BASE) + int'(`AA_OFS_GAIN);
localparam int TORN_GAIN1 = TORN_GAIN0 + 2;
localparam int TORN_BIAS = int'(`AA_BANK_B_BASE) + int'(`AA_OFS_L1R) + 5 * 2;

// Longest SDA high between a STOP and a START that the filter still removes
localparam int TORN_SPIKE_FREE = I2C_BUS_FREE - 2;

// Case 3: before any strobe, the upper byte of GAIN[0] alone, then GAIN[0]
// whole, then GAIN[1] with an arm and a disarm between its bytes
task automatic test_torn_prelock();
  bit [7:0] data[$] = '{8'hA7, 8'h05, 8'hE1};
  bit taken[$] = '{1'b1, 1'b1, 1'b1};
  payload_mode = PAY_SHOWER;
  reader_check = 1;
  torn_refused = 0;
  auto_lock = 0;
  wait (rst === 1'b0 && cyc > reset_fall + 1);
  #4;

  // Upper byte with no lower byte since reset
  $display("[%0d] no strobe yet, GAIN[0] upper byte alone", cyc);
  torn_byte(TORN_GAIN0 + 1, 8'h03, 1'b0);
  torn_status(1'b0);

  // GAIN[0] whole and the low byte of GAIN[1] in one transfer
  $display("[%0d] GAIN[0] written whole, then GAIN[1] low byte", cyc);
  i2c_write(TORN_GAIN0, data);
  torn_acks("GAIN[0] whole and GAIN[1] low byte", taken);

  // Arm and disarm before the high byte of GAIN[1]
  $display("[%0d] arm, disarm, GAIN[1] high byte", cyc);
  i2c_write_byte(`AA_ADDR_CTRL, 8'h01);
  i2c_write_byte(`AA_ADDR_CTRL, 8'h00);
  torn_byte(TORN_GAIN1 + 1, 8'h03, 1'b1);
  torn_readback(TORN_GAIN0, 4, 32'h03E1_05A7);

  // Lock and let crossings reach the scoreboard
  $display("[%0d] first strobe", cyc);
  auto_lock = 1;
  wait_locked();
  run_crossings(2);
endtask

// Send a write transfer's device address, whose START the target does not
// see. Its first seven bits then end a data byte at the pointer, which the
// target acknowledges during the R/W bit. The controller holds SDA low for
// that bit itself, so the acknowledge is read from i2c_sda_oe in the middle of
// its SCL high. The device address is not acknowledged, and a STOP ends the
// transfer.
task automatic torn_spike_address(output bit address_ack);
  /*verilator no_inline_task*/
  bit [7:0] address = {DEVICE_ADDR, 1'b0};
  i2c_write_t entry;
  longint rise;
  bit pulled;
  bit level;
  entry.addr = i2c_pointer;
  entry.data = {1'b0, DEVICE_ADDR};
  entry.serial = i2c_sequence++;
  i2c_write_acks.delete();
  $display("[%0d] START after %0d cycles of SDA high, address bits written as %02h at %04h", cyc, TORN_SPIKE_FREE,
           entry.data, entry.addr);
  i2c_start();

  // Queue the merged byte for the model at the rise of its eighth bit
  for (int position = 7; position >= 1; position--) begin
    if (position == 1) begin
      i2c_queued = entry;
      i2c_queue_armed = 1'b1;
    end
    i2c_write_bit(address[position], rise);
  end

  // Read the target's pull in the R/W bit, then the address acknowledge
  fork
    i2c_write_bit(address[0], rise);
    begin
      wait (scl_drive === 1'b1);
      i2c_wait(I2C_HALF / 2);
      pulled = i2c_sda_oe;
    end
  join
  i2c_read_bit(level);
  address_ack = ~level;
  i2c_stop();

  // Compare the merged byte's acknowledge with the model
  if (!i2c_result_ready.exists(entry.serial)) begin
    tb_error($sformatf("merged byte at %04h did not commit before its acknowledge", entry.addr));
  end else if (pulled !== i2c_result_ack[entry.serial]) begin
    tb_error($sformatf("merged byte %02h at %04h: acknowledge %0b, model %0b", entry.data, entry.addr, pulled,
                       i2c_result_ack[entry.serial]));
  end
  if (!pulled) i2c_refused++;
  i2c_write_acks.push_back(pulled);
  i2c_result_ready.delete(entry.serial);
  i2c_result_ack.delete(entry.serial);
  i2c_pointer = (i2c_pointer + 1) & 16'hFFFF;
  i2c_bytes++;
endtask

// Case 4: the low byte of B1[2] ended by a STOP that the filter removes, so
// the next device address completes the constant as its high byte. The
// repeated high byte no longer follows its low byte, and the constant then
// takes a whole write.
task automatic test_torn_spike();
  bit taken[$] = '{1'b1};
  bit both[$] = '{1'b1, 1'b1};
  bit address_ack;
  payload_mode = PAY_SHOWER;
  reader_check = 1;
  torn_refused = 0;
  wait_locked();

  // Low byte, STOP with a short bus-free time, then the next device address
  $display("[%0d] B1[2] low byte, then a STOP and START %0d cycles apart", cyc, TORN_SPIKE_FREE);
  i2c_next_bus_free = TORN_SPIKE_FREE;
  torn_byte(TORN_BIAS, 8'h96, 1'b1);
  torn_spike_address(address_ack);
  torn_acks("address bits as B1[2] high byte", taken);
  $display("[%0d] device address %s, the case expects no acknowledge", cyc,
           address_ack ? "acknowledged" : "not acknowledged");
  if (address_ack) tb_error("device address after the removed STOP was acknowledged");

  // The same transfer again, whose high byte follows no low byte
  $display("[%0d] B1[2] high byte again", cyc);
  torn_byte(TORN_BIAS + 1, 8'h71, 1'b0);
  torn_readback(TORN_BIAS, 2, {1'b0, DEVICE_ADDR, 8'h96});
  torn_status(1'b0);

  // Whole constant in order
  $display("[%0d] B1[2] written whole", cyc);
  write_constant(TORN_BIAS, 2, 16'h7196);
  torn_acks("B1[2] whole", both);
  torn_readback(TORN_BIAS, 2, 16'h7196);
endtask

`AA_TB_TEST(torn_prelock, 300000)
`AA_TB_TEST(torn_spike, 300000)

function automatic bit known_swap_test(string name);
  case (name)
    "swap_window_first", "swap_window_inside_first", "swap_window_middle", "swap_window_inside_last",
    "swap_window_last", "swap_window_after", "swap_window_relock", "swap_check_faults", "torn_swap",
    "torn_window", "torn_prelock", "torn_spike": return 1'b1;
    default: return 1'b0;
  endcase
endfunction
