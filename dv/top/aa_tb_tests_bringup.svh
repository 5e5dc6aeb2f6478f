// Slow control before and across the phase lock

// Edges from the first sample of a new pin level to the edge at which the
// target acts on it
localparam int BRINGUP_FILTER = 33;

// Length of the resets between cases, in edges that sample rst high
localparam int BRINGUP_RESET = 4;

// Crossings after a lock or relock, so that the locking crossing leaves and
// the fill completes before the next case
localparam int BRINGUP_SETTLE = 12;

// STATUS bits
localparam bit [7:0] BRINGUP_ARMED = 8'h10;
localparam bit [7:0] BRINGUP_BLOCKED = 8'h20;
localparam bit [7:0] BRINGUP_REFUSED = 8'h40;

// Head requantization of bank B, the section written before the lock
localparam int BRINGUP_SECTION_FIRST = `AA_OFS_HR;
localparam int BRINGUP_SECTION_LAST = `AA_OFS_HR + 2 * `AA_REQ_STRIDE - 1;

// Strobes sampled after the end of reset while the watch is on
bit bringup_watch;
longint bringup_strobes;

initial begin
  bringup_watch = 0;
  bringup_strobes = 0;
  forever begin
    wait (bringup_watch);
    @(posedge clk);
    if (bringup_watch && s_strobe === 1'b1 && !rst && cyc > reset_fall + 1) bringup_strobes++;
  end
end

// Valid slots sent with each bank
longint bringup_bank_slots[2];

task automatic bringup_count_banks();
  bringup_bank_slots = '{0, 0};
  forever begin
    wait (m_valid === 1'b1);
    #3;
    if (m_data[`AA_HDR_VALID] === 1'b1) bringup_bank_slots[m_data[`AA_HDR_BANK]]++;
    wait (m_valid !== 1'b1);
  end
endtask

// Wait for a cycle, 2 ps after its edge
task automatic bringup_at_cycle(longint target);
  if (cyc > target) tb_error($sformatf("cycle %0d already passed", target));
  while (cyc < target) begin
    @(posedge clk);
    #2;
  end
endtask

// Wait for the first cycle after the reset that is in progress or has just ended
task automatic bringup_after_reset();
  wait (rst === 1'b0 && cyc > reset_fall + 1);
  #4;
endtask

// Hardware reset with the lock held off, returning in the first cycle after it
task automatic bringup_reset();
  auto_lock = 0;
  hw_reset(BRINGUP_RESET);
  bringup_at_cycle(reset_fall + 2);
endtask

// Lock with the given fast-command word in the given cycle
task automatic bringup_lock_at(longint target, bit [7:0] fcmd);
  if (tb_locked) begin
    tb_error("the phase is already locked");
    return;
  end
  queue_crossing(0, '0, fcmd, '0);
  bringup_at_cycle(target - 1);
  auto_lock = 1;
  @(posedge clk);
  #2;
  if (!tb_locked || grid_origin != target) begin
    tb_error($sformatf("lock planned for cycle %0d came at cycle %0d", target, tb_locked ? grid_origin : -1));
  end
endtask

// Relock with a resync in the given cycle, or in the next one when the given
// cycle falls at phase 0, where a resync does not move the phase
task automatic bringup_relock_at(longint target);
  int phase;
  if (!tb_locked) begin
    tb_error("no lock to move");
    return;
  end
  if ((target - grid_origin) % XC == 0) target++;
  phase = int'((target - grid_origin) % XC);
  bringup_at_cycle(target - 1);
  relock_fcmd = fcmd_word(0, 1, 0, 0);
  relock_phase = phase;
  @(posedge clk);
  #2;
  if (grid_origin != target) begin
    tb_error($sformatf("relock planned for cycle %0d at phase %0d came at cycle %0d", target, phase, grid_origin));
  end
endtask

// Cycle in which the byte written to an address is judged, once the bus
// controller has queued it at the first SCL rise of its eighth bit
task automatic bringup_judged(int addr, output longint judged);
  judged = -1;
  while (judged < 0) begin
    foreach (i2c_pending[k]) if (i2c_pending[k].addr == addr) judged = i2c_pending[k].commit;
    if (judged < 0) begin
      @(posedge clk);
      #3;
    end
  end
endtask

// Cycle of the SCL rise of the acknowledge before the read byte at an
// address, at which the bus controller takes its early model value
task automatic bringup_ack_rise(int addr, output longint rise);
  bit armed = 0;
  rise = -1;
  while (rise < 0) begin
    if (i2c_early_addr == addr) armed = 1;
    else if (armed && i2c_early_addr == -1) rise = cyc;
    if (rise < 0) begin
      @(posedge clk);
      #3;
    end
  end
endtask

// Reference cycle of a case: the start of the transfer (SDA falls in it),
// the cycle in which a written byte is judged, or the acknowledge rise before
// a read byte
localparam int AT_START = 0;
localparam int AT_JUDGED = 1;
localparam int AT_ACK = 2;

typedef struct {
  string label;
  bit read;
  int addr;
  bit [7:0] bytes[$];
  int count;
  int reference;
  int event_addr;
  int offset;
} bringup_case_t;

task automatic bringup_reference(bringup_case_t c, longint start, output longint reference);
  case (c.reference)
    AT_JUDGED: bringup_judged(c.event_addr, reference);
    AT_ACK: bringup_ack_rise(c.event_addr, reference);
    default: reference = start;
  endcase
endtask

// Run the transfer of a case and a lock or relock strobe at its offset
task automatic bringup_transfer(bringup_case_t c, bit relock, bit [7:0] lock_fcmd, output longint strobe_cycle);
  /*verilator no_inline_task*/
  bit [7:0] data[$];
  longint start = cyc;
  longint reference;
  fork
    begin
      if (c.read) i2c_read(c.addr, c.count, data);
      else i2c_write(c.addr, c.bytes);
    end
    begin
      bringup_reference(c, start, reference);
      strobe_cycle = reference + c.offset;
      if (strobe_cycle <= cyc) begin
        tb_error($sformatf("%s: strobe cycle %0d lies before the reference", c.label, strobe_cycle));
      end else if (relock) begin
        bringup_relock_at(strobe_cycle);
        strobe_cycle = grid_origin;
      end else begin
        bringup_lock_at(strobe_cycle, lock_fcmd);
      end
    end
  join
  $display("[%0d] %s: transfer from cycle %0d, %s strobe at cycle %0d, %0d cycles from the reference", cyc, c.label,
           start, relock ? "relock" : "locking", strobe_cycle, strobe_cycle - reference);
endtask

function automatic bringup_case_t write_case(string label, int addr, bit [7:0] bytes[$], int reference,
                                             int event_addr, int offset);
  bringup_case_t c;
  c.label = label;
  c.read = 0;
  c.addr = addr;
  c.bytes = bytes;
  c.count = bytes.size();
  c.reference = reference;
  c.event_addr = event_addr;
  c.offset = offset;
  return c;
endfunction

function automatic bringup_case_t read_case(string label, int addr, int count, int reference, int event_addr,
                                            int offset);
  bringup_case_t c;
  c.label = label;
  c.read = 1;
  c.addr = addr;
  c.count = count;
  c.reference = reference;
  c.event_addr = event_addr;
  c.offset = offset;
  return c;
endfunction

// Link delay 11 and the link mask, three bytes in one transfer
function automatic void link_bytes(ref bit [7:0] data[$], input int delay, input bit [11:0] mask);
  data.delete();
  data.push_back(8'(delay));
  push_bytes(data, 2, mask);
endfunction

// Bank B QTHR and ESHIFT, three bytes in one transfer
function automatic void out_bytes(ref bit [7:0] data[$], input int qthr, input int eshift);
  data.delete();
  push_bytes(data, 2, qthr);
  data.push_back(8'(eshift));
endfunction

// Read bytes and require the given values, beside the model's own check
task automatic bringup_expect(string what, int addr, bit [7:0] expected[$]);
  bit [7:0] data[$];
  i2c_read(addr, expected.size(), data);
  if (data.size() != expected.size()) begin
    tb_error($sformatf("%s: %0d of %0d bytes read", what, data.size(), expected.size()));
    return;
  end
  foreach (expected[k]) begin
    if (data[k] !== expected[k]) begin
      tb_error($sformatf("%s: byte %04h reads %02h, expected %02h", what, addr + k, data[k], expected[k]));
    end
  end
  $display("[%0d] %s: %0d bytes from %04h as expected", cyc, what, expected.size(), addr);
endtask

// ID, STATUS and counters read with no strobe at all
task automatic test_bringup_no_strobe();
  bit [7:0] expected[$];
  int values[$];
  auto_lock = 0;
  payload_mode = PAY_SHOWER;
  bringup_after_reset();
  bringup_watch = 1;
  $display("[%0d] reset over, no strobe from here on", cyc);

  // Identity and status
  expected = '{8'hA7, `AA_REVISION_VALUE, 8'h00, 8'h00};
  bringup_expect("ID, REVISION, CTRL and STATUS", `AA_ADDR_ID, expected);

  // Strobe, fast-command, unarmed-swap and refusal counters
  read_counters(`AA_CNT_STROBE, 4, values);
  foreach (values[k]) begin
    if (values[k] != 0) tb_error($sformatf("counter %0d reads %0d before the lock", `AA_CNT_STROBE + k, values[k]));
  end

  bringup_watch = 0;
  $display("[%0d] %0d strobes sampled since the end of reset, %0d cycles without a strobe", cyc, bringup_strobes,
           cyc - reset_fall - 2);
  if (bringup_strobes != 0) tb_error("a strobe was sent in a test that sends none");

  // Lock at last, and see the lock in STATUS
  $display("[%0d] first strobe", cyc);
  auto_lock = 1;
  wait_locked();
  run_crossings(BRINGUP_SETTLE);
  expected = '{8'h05};
  bringup_expect("STATUS after the lock", `AA_ADDR_STATUS, expected);
endtask

// A bank section and link settings loaded before the first strobe, a swap
// armed before it, then the lock and traffic
task automatic test_bringup_preload();
  bit [7:0] data[$];
  bit [7:0] expected[$];
  bit [7:0] old_section[int];
  int delays[4] = '{2, 5, 7, 3};
  bit [11:0] mask = 12'h204;
  int probe_section;
  int probe_links;
  int values[$];
  int value;
  longint start;
  payload_mode = PAY_SHOWER;
  bc0_every = 16;
  auto_lock = 0;
  bringup_after_reset();
  fork
    bringup_count_banks();
  join_none

  // Both banks hold random_s1, as after an earlier configuration
  if (!read_bank_file(bank_path("random_s1"))) return;
  load_bank_backdoor(0);
  load_bank_backdoor(1);
  for (int offset = BRINGUP_SECTION_FIRST; offset <= BRINGUP_SECTION_LAST; offset++) begin
    old_section[offset] = bank_image.exists(offset) ? bank_image[offset] : 8'h00;
  end
  start = cyc;

  // Write the head requantization section of bank B from random_s2
  if (!read_bank_file(bank_path("random_s2"))) return;
  $display("[%0d] HR section of bank B over I2C, unlocked", cyc);
  load_bank_i2c(`AA_BANK_B_BASE, BRINGUP_SECTION_FIRST, BRINGUP_SECTION_LAST);

  // Write the delays of links 8 to 11 and the mask in one transfer
  $display("[%0d] link delays and mask over I2C, unlocked", cyc);
  data.delete();
  foreach (delays[k]) data.push_back(8'(delays[k]));
  push_bytes(data, 2, mask);
  i2c_write(`AA_ADDR_LINK_DELAY + 8, data);

  // The active bank refuses, then the swap is armed
  $display("[%0d] write to the active bank, then arm", cyc);
  write_constant(`AA_BANK_A_BASE + `AA_OFS_ESHIFT, 1, 5);
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  expected = '{8'h01, BRINGUP_ARMED | BRINGUP_BLOCKED | BRINGUP_REFUSED};
  bringup_expect("CTRL and STATUS, armed and unlocked", `AA_ADDR_CTRL, expected);
  read_counter(`AA_CNT_REFUSED, value);
  if (value != 1) tb_error($sformatf("CNT_REFUSED reads %0d after one refused byte", value));
  $display("[%0d] loaded before the lock in %0d cycles, %0d I2C bytes, %0d refused", cyc, cyc - start, i2c_bytes,
           i2c_refused);

  // One probe model without the section writes, one without the link writes
  probe_section = probe_add();
  foreach (old_section[offset]) begin
    aa_model_backdoor_write(probe_model[probe_section], `AA_BANK_B_BASE + offset, old_section[offset]);
  end
  probe_links = probe_add();
  for (int addr = `AA_ADDR_LINK_DELAY + 8; addr < `AA_ADDR_LINK_MASK + 2; addr++) begin
    void'(aa_model_i2c_write(probe_model[probe_links], addr, 0));
  end

  // Lock with BC0, then swap six crossings later
  $display("[%0d] first strobe, then the armed swap", cyc);
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), '0);
  repeat (5) queue_crossing(0, '0, 8'h80, '0);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  auto_lock = 1;
  wait_locked();
  drain_directed();
  run_crossings(30);

  // Every write showed in the output, and both banks were sent
  $display("[%0d] crossings that differ without the section writes %0d, without the link writes %0d", cyc,
           probe_differs[probe_section], probe_differs[probe_links]);
  if (probe_differs[probe_section] == 0) tb_error("the section written before the lock changed no output");
  if (probe_differs[probe_links] == 0) tb_error("the link settings written before the lock changed no output");
  probe_clear();
  wait_crossings(11);
  $display("[%0d] valid slots sent with bank A %0d, with bank B %0d", cyc, bringup_bank_slots[0],
           bringup_bank_slots[1]);
  if (bringup_bank_slots[0] == 0 || bringup_bank_slots[1] < 20) tb_error("too few slots on one side of the swap");
  read_counters(`AA_CNT_REFUSED, 1, values);
  i2c_read(`AA_ADDR_STATUS, 1, data);
endtask

// Locking strobes in the middle of writes, each after a reset with no strobe
task automatic test_bringup_lock_write();
  bringup_case_t cases[$];
  bit [7:0] data[$];
  longint strobe_cycle;
  int mask_high = `AA_ADDR_LINK_MASK + 1;
  int delay11 = `AA_ADDR_LINK_DELAY + 11;
  int qthr_high = `AA_BANK_B_BASE + `AA_OFS_QTHR + 1;
  int eshift = `AA_BANK_B_BASE + `AA_OFS_ESHIFT;
  int value;
  payload_mode = PAY_FULL;
  auto_lock = 0;
  bringup_after_reset();

  // Control writes: link 11 delayed and links 0, 5 and 7 masked
  link_bytes(data, 3, 12'h0A1);
  cases.push_back(write_case("START taken", delay11, data, AT_START, 0, BRINGUP_FILTER));
  cases.push_back(write_case("delay byte acted on", delay11, data, AT_JUDGED, delay11, -7));
  cases.push_back(write_case("mask commits in cycle 1", delay11, data, AT_JUDGED, mask_high, -1));
  cases.push_back(write_case("mask commits in cycle 0", delay11, data, AT_JUDGED, mask_high, 0));

  // Bank B, the inactive bank, and once with a swap armed before the lock
  // and carried by the locking strobe
  out_bytes(data, 10'h3F1, 4);
  cases.push_back(write_case("bank byte judged", `AA_BANK_B_BASE + `AA_OFS_QTHR, data, AT_JUDGED, qthr_high, 0));
  cases.push_back(write_case("bank byte judged in cycle 1", `AA_BANK_B_BASE + `AA_OFS_QTHR, data, AT_JUDGED, eshift,
                             -1));

  foreach (cases[k]) begin
    bit bank = cases[k].addr >= int'(`AA_BANK_A_BASE);
    bit swap = (k == cases.size() - 1);
    if (k > 0) bringup_reset();
    $display("[%0d] case %0d: lock in the middle of a write, %s%s", cyc, k + 1, cases[k].label,
             swap ? ", swap armed before and carried by the locking strobe" : "");
    if (swap) i2c_write_byte(`AA_ADDR_CTRL, 1);
    bringup_transfer(cases[k], 0, fcmd_word(1, 0, 0, swap), strobe_cycle);
    run_crossings(BRINGUP_SETTLE);
    if (bank) i2c_read(cases[k].addr + 1, 2, data);
  end
  read_counter(`AA_CNT_SWAP, value);
endtask

// Locking strobes in the middle of reads, each after a reset with no strobe
task automatic test_bringup_lock_read();
  bringup_case_t cases[$];
  longint strobe_cycle;
  payload_mode = PAY_SHOWER;
  auto_lock = 0;
  bringup_after_reset();

  // STATUS, of which the lock changes LOCKED alone, fetched around the lock
  cases.push_back(read_case("START taken", `AA_ADDR_STATUS, 1, AT_START, 0, BRINGUP_FILTER));
  for (int offset = BRINGUP_FILTER - 1; offset <= BRINGUP_FILTER + 7; offset += 2) begin
    string label = $sformatf("STATUS fetch at %0d after the action", offset - BRINGUP_FILTER);
    cases.push_back(read_case(label, `AA_ADDR_STATUS, 1, AT_ACK, `AA_ADDR_STATUS, offset));
  end

  // A bank constant
  cases.push_back(read_case("bank byte fetch", `AA_BANK_A_BASE + `AA_OFS_GAIN, 2, AT_ACK, `AA_BANK_A_BASE + 1,
                            BRINGUP_FILTER + 2));

  foreach (cases[k]) begin
    if (k > 0) bringup_reset();
    $display("[%0d] case %0d: lock in the middle of a read, %s", cyc, k + 1, cases[k].label);
    bringup_transfer(cases[k], 0, 8'h80, strobe_cycle);
    run_crossings(BRINGUP_SETTLE);
  end
endtask

// Relocks in the middle of writes, in traffic
task automatic test_bringup_relock_write();
  bringup_case_t cases[$];
  bit [7:0] data[$];
  longint strobe_cycle;
  int mask_high = `AA_ADDR_LINK_MASK + 1;
  int delay11 = `AA_ADDR_LINK_DELAY + 11;
  int qthr_high = `AA_BANK_B_BASE + `AA_OFS_QTHR + 1;
  payload_mode = PAY_FULL;
  wait_locked();
  run_crossings(BRINGUP_SETTLE);

  // Control writes that change the links of the relock crossing, each case
  // with new values so that every commit shows
  link_bytes(data, 3, 12'h0A1);
  cases.push_back(write_case("START taken", delay11, data, AT_START, 0, BRINGUP_FILTER));
  link_bytes(data, 6, 12'h842);
  cases.push_back(write_case("delay byte acted on", delay11, data, AT_JUDGED, delay11, -7));
  link_bytes(data, 1, 12'h104);
  cases.push_back(write_case("mask commits in cycle 1", delay11, data, AT_JUDGED, mask_high, -1));
  link_bytes(data, 5, 12'h018);
  cases.push_back(write_case("mask commits in cycle 0", delay11, data, AT_JUDGED, mask_high, 0));

  // A bank write to the inactive bank
  out_bytes(data, 10'h012, 5);
  cases.push_back(write_case("bank byte judged", `AA_BANK_B_BASE + `AA_OFS_QTHR, data, AT_JUDGED, qthr_high, 0));

  foreach (cases[k]) begin
    $display("[%0d] case %0d: relock in the middle of a write, %s", cyc, k + 1, cases[k].label);
    bringup_transfer(cases[k], 1, 8'h00, strobe_cycle);
    run_crossings(BRINGUP_SETTLE);
  end

  // Show the bank write in the output
  armed_swap();
  run_crossings(BRINGUP_SETTLE);
  i2c_read(`AA_ADDR_LINK_DELAY + 11, 3, data);
endtask

// Relocks in the middle of reads, in traffic
task automatic test_bringup_relock_read();
  bringup_case_t cases[$];
  longint strobe_cycle;
  int resync_low = `AA_ADDR_COUNTERS + 2 * `AA_CNT_RESYNC;
  payload_mode = PAY_SHOWER;
  wait_locked();
  run_crossings(BRINGUP_SETTLE);

  // STATUS, whose FILL_DONE the relock clears, fetched around the relock
  cases.push_back(read_case("START taken", `AA_ADDR_STATUS, 1, AT_START, 0, BRINGUP_FILTER));
  for (int offset = BRINGUP_FILTER - 1; offset <= BRINGUP_FILTER + 5; offset += 3) begin
    string label = $sformatf("STATUS fetch at %0d after the action", offset - BRINGUP_FILTER);
    cases.push_back(read_case(label, `AA_ADDR_STATUS, 1, AT_ACK, `AA_ADDR_STATUS, offset));
  end

  // CNT_RESYNC, which the relock counts, fetched around the relock
  cases.push_back(read_case("CNT_RESYNC low byte fetch", resync_low, 2, AT_ACK, resync_low, BRINGUP_FILTER + 2));

  foreach (cases[k]) begin
    $display("[%0d] case %0d: relock in the middle of a read, %s", cyc, k + 1, cases[k].label);
    bringup_transfer(cases[k], 1, 8'h00, strobe_cycle);
    run_crossings(BRINGUP_SETTLE);
  end
endtask

// The state register of the target, as the control checker sees it
function automatic int bringup_target_state();
  return int'(dut.u_ctl.u_i2c.state_reg);
endfunction

// A START whose SDA fall is sampled at B2, or held low from B1, with no
// strobe: the target must take it at B35 and answer
task automatic bringup_first_start(string label, bit held, int count);
  bit [7:0] expected[$];
  longint first = reset_fall + 2;
  int states[longint];
  int idle;
  bit seen = 0;

  // Hold SDA low from B1 when asked, then start in the first cycle after reset
  if (held) begin
    bringup_at_cycle(first - 1);
    sda_drive = 1'b0;
  end
  bringup_at_cycle(first);
  fork
    begin
      bit [7:0] all[4] = '{8'hA7, `AA_REVISION_VALUE, 8'h00, 8'h00};
      for (int k = 0; k < count; k++) expected.push_back(all[k]);
      bringup_expect($sformatf("%s: control space from ID", label), `AA_ADDR_ID, expected);
    end
    begin
      // Record the state after each of the edges B1 to B40
      for (longint edge_index = 2; edge_index <= 40; edge_index++) begin
        states[edge_index] = bringup_target_state();
        @(posedge clk);
        #3;
      end
    end
  join
  idle = states[2];
  for (longint edge_index = 2; edge_index <= 40; edge_index++) begin
    // The value read in cycle first + n - 2 is the state after edge Bn - 1
    longint b_edge = edge_index - 1;
    if (!seen && states[edge_index] != idle) begin
      seen = 1;
      $display("[%0d] %s: target state left %0d at B%0d", cyc, label, idle, b_edge);
      if (b_edge != 35) tb_error($sformatf("%s: START taken at B%0d, expected B35", label, b_edge));
    end
  end
  if (!seen) tb_error($sformatf("%s: START not taken by B39", label));
endtask

task automatic test_bringup_start_first();
  payload_mode = PAY_SHOWER;
  auto_lock = 0;
  bringup_after_reset();
  bringup_watch = 1;
  $display("[%0d] power-up reset ended at cycle %0d, START in the first cycle after it", cyc, reset_fall);
  bringup_first_start("power-up", 0, 4);

  // Reset from traffic, lock held off, SDA held low from B1
  bringup_watch = 0;
  auto_lock = 1;
  wait_locked();
  run_crossings(BRINGUP_SETTLE);
  auto_lock = 0;
  hw_reset(BRINGUP_RESET);
  bringup_watch = 1;
  $display("[%0d] reset in traffic ended at cycle %0d, SDA low from B1", cyc, reset_fall);
  bringup_first_start("reset in traffic", 1, 1);

  // A reset while unlocked, START at B2 once more
  bringup_watch = 0;
  hw_reset(BRINGUP_RESET);
  bringup_watch = 1;
  $display("[%0d] reset while unlocked ended at cycle %0d", cyc, reset_fall);
  bringup_first_start("reset while unlocked", 0, 1);
  bringup_watch = 0;
  if (bringup_strobes != 0) tb_error($sformatf("%0d strobes sampled while the lock was held off", bringup_strobes));

  // Lock and send traffic
  auto_lock = 1;
  wait_locked();
  run_crossings(BRINGUP_SETTLE);
endtask

`AA_TB_TEST(bringup_no_strobe, 2000000)
`AA_TB_TEST(bringup_preload, 2000000)
`AA_TB_TEST(bringup_lock_write, 2000000)
`AA_TB_TEST(bringup_lock_read, 2000000)
`AA_TB_TEST(bringup_relock_write, 2000000)
`AA_TB_TEST(bringup_relock_read, 2000000)
`AA_TB_TEST(bringup_start_first, 2000000)

function automatic bit known_bringup_test(string name);
  case (name)
    "bringup_no_strobe", "bringup_preload", "bringup_lock_write", "bringup_lock_read", "bringup_relock_write",
        "bringup_relock_read", "bringup_start_first":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction
