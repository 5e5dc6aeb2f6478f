// Upset in a weight copy during its own I2C write

localparam int COVER_WEIGHT_BITS = `AA_L1_N * `AA_L1_IN * `AA_WGT_W;
localparam int COVER_REPEATS = 10;

int cover_weight_copy[$];
longint cover_commit_delay;
longint cover_same_cycle;
longint cover_other_cycle;
bit cover_upset_on_write;

cov_tb_upset_on_write : cover property (@(posedge clk) cover_upset_on_write);

// Collect the three copies of the bank-B layer-one weight array
task automatic find_weight_copies();
  cover_weight_copy.delete();
  if (!upset_load()) return;
  for (int index = 0; index < upset_targets; index++) begin
    string path = aa_tb_upset_path(index);
    if (aa_tb_upset_width(index) == COVER_WEIGHT_BITS && aa_tb_upset_depth(index) == 1 &&
        path_has(path, "u_wts.u_store.u_l1_weight.u_bank_b.") && path_has(path, ".value_reg")) begin
      cover_weight_copy.push_back(index);
      $display("[%0d] weight copy %s", cyc, path);
    end
  end
  if (cover_weight_copy.size() != 3) begin
    tb_error($sformatf("found %0d copies of the bank-B weight array, expected 3",
                       cover_weight_copy.size()));
  end
endtask

// Wait until the written byte is queued and return its model commit cycle,
// looking at the queue in the middle of each cycle
task automatic wait_queued(int addr, output longint commit);
  commit = -1;
  while (commit < 0) begin
    @(posedge clk);
    #(HALF_PERIOD);
    foreach (i2c_pending[k]) if (i2c_pending[k].addr == addr) commit = i2c_pending[k].commit;
  end
  #(900 - HALF_PERIOD);
endtask

// Find the cycle at whose end a bank-B weight takes its new value
task automatic measure_commit(int weight);
  int offset = int'(`AA_OFS_L1W) + weight;
  logic [7:0] value = 8'(dut.u_wts.u_backdoor.read_const(1, offset)) ^ 8'h5A;
  longint commit;
  fork
    write_constant(int'(`AA_BANK_B_BASE) + offset, 1, longint'(value));
    begin
      wait_queued(int'(`AA_BANK_B_BASE) + offset, commit);
      while (8'(dut.u_wts.u_backdoor.read_const(1, offset)) !== value) begin
        @(posedge clk);
        #900;
      end
      cover_commit_delay = cyc - commit;
      $display("[%0d] bank byte committed %0d cycles after the model commit", cyc,
               cover_commit_delay);
    end
  join
endtask

// Flip one copy bit of a weight in the cycle before, of, or after the edge
// that commits its write
task automatic upset_at_commit(int weight, logic [7:0] value, int position, int copy, int shift);
  int offset = int'(`AA_OFS_L1W) + weight;
  longint commit;
  wait_queued(int'(`AA_BANK_B_BASE) + offset, commit);

  // Sample points are in mid-cycle, so a flip at commit delay minus one lands in the cycle
  // whose closing edge writes the word
  while (cyc < commit + cover_commit_delay - 1 + longint'(shift)) begin
    @(posedge clk);
    #900;
  end
  if (aa_tb_upset_flip(cover_weight_copy[copy], 0, `AA_WGT_W * weight + position) == 0) begin
    tb_error("weight copy upset was not applied");
  end
  if (shift == 0) begin
    cover_upset_on_write = 1'b1;
    cover_same_cycle++;
  end else begin
    cover_other_cycle++;
  end
  @(posedge clk);
  #900;
  cover_upset_on_write = 1'b0;

  // Check the voted word once the write and the flip have both passed an edge
  while (cyc < commit + cover_commit_delay) begin
    @(posedge clk);
    #900;
  end
  if (8'(dut.u_wts.u_backdoor.read_const(1, offset)) !== value) begin
    tb_error($sformatf("weight %0d reads %02h after its write of %02h with an upset", weight,
                       8'(dut.u_wts.u_backdoor.read_const(1, offset)), value));
  end
endtask

// Write a run of consecutive weights in one transfer and upset each of them at
// its own commit. Upset k goes into copy (k / 3) % 3, in the cycle before, of
// or after the commit edge as k % 3 is 0, 1 or 2, at a random bit.
task automatic upset_during_writes(int first, int count);
  bit [7:0] values[$];
  for (int k = 0; k < count; k++) begin
    logic [7:0] value = 8'($urandom_range(254)) - 8'd127;
    if (value == 8'(dut.u_wts.u_backdoor.read_const(1, int'(`AA_OFS_L1W) + first + k))) value = value ^ 8'h01;
    values.push_back(value);
  end
  fork
    i2c_write(int'(`AA_BANK_B_BASE) + int'(`AA_OFS_L1W) + first, values);
    for (int k = 0; k < count; k++) begin
      upset_at_commit(first + k, values[k], $urandom_range(`AA_WGT_W - 1), (k / 3) % 3, (k % 3) - 1);
    end
  join
endtask

task automatic test_cover_upset_write();
  longint value;
  int counter;
  int first;
  bit [7:0] data[$];
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  preload_weights("random_s1");
  wait_locked();
  run_crossings(12);
  i2c_write_byte(int'(`AA_ADDR_CLEAR), 1);
  find_weight_copies();
  if (cover_weight_copy.size() != 3) return;

  $display("[%0d] measuring the bank write commit", cyc);
  measure_commit(0);

  // Sweep the upset from one cycle before to one cycle after the commit edge
  // over a run of weights from a random start, then read the run back
  first = $urandom_range(`AA_L1_N * `AA_L1_IN - 3 * COVER_REPEATS);
  $display("[%0d] writing weights %0d to %0d with an upset at each commit", cyc, first,
           first + 3 * COVER_REPEATS - 1);
  upset_during_writes(first, 3 * COVER_REPEATS);
  i2c_read(int'(`AA_BANK_B_BASE) + int'(`AA_OFS_L1W) + first, 3 * COVER_REPEATS, data);
  $display("[%0d] %0d upsets in the commit cycle, %0d next to it", cyc, cover_same_cycle,
           cover_other_cycle);

  // Count the corrections: every upset outside the commit cycle is one, the others may be
  i2c_check_reads = 0;
  read_counter(`AA_CNT_UPSET_WTS, counter);
  value = longint'(counter);
  i2c_check_reads = 1;
  $display("[%0d] CNT_UPSET_WTS %0d", cyc, value);
  if (value < cover_other_cycle || value > cover_other_cycle + cover_same_cycle) begin
    tb_error($sformatf("CNT_UPSET_WTS %0d outside %0d to %0d", value, cover_other_cycle,
                       cover_other_cycle + cover_same_cycle));
  end

  // Compute with the written bank and compare every crossing with the model
  $display("[%0d] swapping to bank B", cyc);
  armed_swap();
  run_crossings(200);
endtask

`AA_TB_TEST(cover_upset_write, 3000000)

// CRC byte 0 fetched in the cycle that publishes its register

bit crc_cover_reset_seen;
bit crc_cover_reset_last;
initial crc_cover_reset_seen = 1'b0;
initial crc_cover_reset_last = 1'b0;

// Count nothing before the first full reset, because the walker flops power up random
always @(posedge clk) begin
  crc_cover_reset_last <= aa_chk_pkg::tb_reset;
  if (aa_chk_pkg::tb_reset && crc_cover_reset_last) crc_cover_reset_seen <= 1'b1;
end
wire crc_cover_live = crc_cover_reset_seen && !aa_chk_pkg::tb_reset;

cov_tb_crc_read_at_publish_a :
cover property (@(posedge clk) crc_cover_live && dut.u_ctl.u_regs.crc_a_load &&
                dut.u_wts.u_crc.publish_a);
cov_tb_crc_read_at_publish_b :
cover property (@(posedge clk) crc_cover_live && dut.u_ctl.u_regs.crc_b_load &&
                dut.u_wts.u_crc.publish_b);

// Control corner cases, each repeated

bit cover_active_bank;

// Count the output slots sent away from phase 0. Those before the first full
// reset come from power-up values and are kept apart.
longint late_slots;
longint late_slots_power_up;
bit late_reset_seen;
bit late_reset_last;
initial late_slots = 0;
initial late_slots_power_up = 0;
initial late_reset_seen = 1'b0;
initial late_reset_last = 1'b0;

always @(posedge clk) begin
  late_reset_last <= aa_chk_pkg::tb_reset;
  if (aa_chk_pkg::tb_reset && late_reset_last) late_reset_seen <= 1'b1;
  if (m_valid === 1'b1 && dut.u_out.phase != '0) begin
    if (!late_reset_seen) late_slots_power_up <= late_slots_power_up + 1;
    else if (!aa_chk_pkg::tb_reset) late_slots <= late_slots + 1;
  end
end

// Arm a swap and send it together with a resync, at phase 0 or at another phase
task automatic swap_with_resync(int phase);
  i2c_write_byte(int'(`AA_ADDR_CTRL), 1);
  if (phase == 0) begin
    $display("[%0d] armed swap with a resync at phase 0", cyc);
    queue_crossing(0, '0, fcmd_word(0, 1, 0, 1), '0);
    wait (directed_q.size() == 0);
  end else begin
    $display("[%0d] armed swap with a relock at phase %0d", cyc, phase);
    relock_fcmd = fcmd_word(0, 1, 0, 1);
    relock_phase = phase;
    wait (relock_phase < 0);
  end
  cover_active_bank = ~cover_active_bank;
  run_crossings(12);
endtask

// Write bytes that the bank rules refuse
task automatic refused_writes(bit bank, string reason);
  bit [7:0] data[$];
  int base = bank ? int'(`AA_BANK_B_BASE) : int'(`AA_BANK_A_BASE);
  $display("[%0d] %0d bank %s writes refused because %s", cyc, COVER_REPEATS, bank ? "B" : "A",
           reason);
  for (int k = 0; k < COVER_REPEATS; k++) data.push_back(8'($urandom_range(255)));
  i2c_write(base + int'(`AA_OFS_L1W) + $urandom_range(64), data);
endtask

task automatic test_cover_control();
  int values[$];
  int relocks_last_phase = 0;
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  reader_check = 1;
  preload_banks("random_s1", "random_s2");
  wait_locked();
  cover_active_bank = 1'b0;
  run_crossings(12);

  // Send swap commands while nothing is armed
  $display("[%0d] %0d unarmed swaps", cyc, COVER_REPEATS);
  for (int k = 0; k < COVER_REPEATS; k++) begin
    queue_crossing(0, '0, fcmd_word(k % 2, 0, 0, 1), '0);
    queue_crossing(0, '0, 8'h80, '0);
  end
  drain_directed();

  // Send words with bad parity or a reserved bit, some of them carrying commands
  $display("[%0d] %0d bad fast-command words", cyc, COVER_REPEATS);
  for (int k = 0; k < COVER_REPEATS; k++) begin
    bit [7:0] word = fcmd_word(k % 2, (k % 3) == 1, 0, (k % 4) == 3);
    if (k % 2 == 0) word = word ^ 8'h80;
    else word = (word | (8'h10 << (k % 3))) ^ 8'h80;
    queue_crossing(0, '0, word, '0);
    queue_crossing(0, '0, 8'h80, '0);
  end
  drain_directed();

  // Leave out strobes at phase 0
  $display("[%0d] %0d missing strobes", cyc, COVER_REPEATS);
  missing_strobes = COVER_REPEATS;
  run_crossings(COVER_REPEATS + 4);

  // Relock at every other phase, then repeatedly at phase 13, whose output slot is sent late
  for (int k = 1; k < XC + COVER_REPEATS - 1; k++) begin
    int phase = (k < XC) ? k : XC - 1;
    $display("[%0d] relock at phase %0d", cyc, phase);
    relock_fcmd = fcmd_word(0, 1, 0, 0);
    relock_phase = phase;
    wait (relock_phase < 0);
    if (phase == XC - 1) relocks_last_phase++;
    run_crossings(12);
  end

  // Refuse writes to the active bank, and to the other bank while a swap is armed
  refused_writes(cover_active_bank, "the bank is active");
  i2c_write_byte(int'(`AA_ADDR_CTRL), 1);
  refused_writes(~cover_active_bank, "a swap is armed");
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  wait (directed_q.size() == 0);
  cover_active_bank = ~cover_active_bank;
  run_crossings(12);

  // Swap with a resync in the same command, alternating phase 0 and a relock
  for (int k = 0; k < COVER_REPEATS; k++) swap_with_resync((k % 2) ? 1 + (3 * k) % 13 : 0);

  // Read back the counters of these events, each compared with the model, in
  // two transfers of neighboring counters
  read_counters(`AA_CNT_STROBE, `AA_CNT_REFUSED - `AA_CNT_STROBE + 1, values);
  $display("[%0d] CNT_UNARMED %0d", cyc, values[`AA_CNT_UNARMED-`AA_CNT_STROBE]);
  $display("[%0d] CNT_FCMD %0d", cyc, values[`AA_CNT_FCMD-`AA_CNT_STROBE]);
  $display("[%0d] CNT_STROBE %0d", cyc, values[0]);
  $display("[%0d] CNT_REFUSED %0d", cyc, values[`AA_CNT_REFUSED-`AA_CNT_STROBE]);
  read_counters(`AA_CNT_RESYNC, `AA_CNT_SWAP - `AA_CNT_RESYNC + 1, values);
  $display("[%0d] CNT_RESYNC %0d", cyc, values[0]);
  $display("[%0d] CNT_SWAP %0d", cyc, values[`AA_CNT_SWAP-`AA_CNT_RESYNC]);
  check_status();

  // Every late slot follows a relock at phase 13
  $display("[%0d] %0d slots sent away from phase 0 after %0d relocks at phase 13, %0d power-up cycles with m_valid away from phase 0",
           cyc, late_slots, relocks_last_phase, late_slots_power_up);
  if (late_slots != longint'(relocks_last_phase)) begin
    tb_error($sformatf("%0d late output slots, expected %0d", late_slots, relocks_last_phase));
  end
endtask

`AA_TB_TEST(cover_control, 4000000)
