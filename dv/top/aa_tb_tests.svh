// Top-level tests

int test_crossings;

// Wait for the lock after the power-on reset
task automatic wait_locked();
  /*verilator no_inline_task*/
  wait (tb_locked);
  #4;
endtask

// Run traffic, reporting progress
task automatic run_crossings(int count);
  /*verilator no_inline_task*/
  for (int k = 0; k < count; k++) begin
    wait_crossings(1);
    if ((k + 1) % 1000 == 0) $display("[%0d] %0d of %0d crossings, %0d mismatches", cyc, k + 1, count, mismatches);
  end
endtask

// Payload with the given code on every cell_number
function automatic bit [`AA_CODES_W-1:0] uniform_codes(bit [6:0] code);
  bit [`AA_CODES_W-1:0] codes;
  for (int cell_number = 0; cell_number < CELLS; cell_number++) codes[7*cell_number+:7] = code;
  return codes;
endfunction

// Append the bytes of a constant, least significant first
function automatic void push_bytes(ref bit [7:0] data[$], input int bytes, input longint value);
  for (int k = 0; k < bytes; k++) data.push_back(8'(value >> (8 * k)));
endfunction

// Write one constant of a bank, least significant byte first
task automatic write_constant(int addr, int bytes, longint value);
  /*verilator no_inline_task*/
  bit [7:0] data[$];
  push_bytes(data, bytes, value);
  i2c_write(addr, data);
endtask

// Arm a swap and send the command with the next crossing
task automatic armed_swap();
  /*verilator no_inline_task*/
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  drain_directed();
endtask

// Read and compare every counter in one transfer
task automatic check_counters();
  int values[$];
  read_counters(0, `AA_NUM_COUNTERS, values);
  foreach (values[index]) $display("[%0d] counter %0d = %0d", cyc, index, values[index]);
endtask

// Read the control registers the model keeps. LINK_ERR_STICKY follows the
// MISALIGN registers, so one transfer takes both.
task automatic check_status();
  /*verilator no_inline_task*/
  bit [7:0] data[$];
  i2c_read(`AA_ADDR_STATUS, 1, data);
  i2c_read(`AA_ADDR_MISALIGN, `AA_ADDR_LINK_ERR_STICKY + 2 - `AA_ADDR_MISALIGN, data);
endtask

task automatic test_empty();
  payload_mode = PAY_EMPTY;
  wait_locked();
  run_crossings(300);
endtask

task automatic test_showers();
  payload_mode = PAY_SHOWER;
  shower_count = 1;
  wait_locked();
  $display("[%0d] single showers", cyc);
  run_crossings(200);
  $display("[%0d] overlapping showers", cyc);
  shower_count = 3;
  run_crossings(200);
  for (int k = 0; k < 40; k++) begin
    bit [`AA_CODES_W-1:0] codes = '0;
    int center = $urandom_range(CELLS - 1);
    int ring[$];
    neighbors(center, ring);
    add_shower(codes, center, 10);
    add_shower(codes, ring[$urandom_range(ring.size() - 1)], 9);
    queue_crossing(1, codes, 8'h80, '0);
  end
  drain_directed();
endtask

task automatic test_shower_empty();
  payload_mode = PAY_ALTERNATE;
  wait_locked();
  run_crossings(300);
endtask

task automatic test_link_errors();
  payload_mode = PAY_SHOWER;
  wait_locked();
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), '0);
  for (int k = 0; k < 24; k++) begin
    bit [2*LINKS-1:0] faults = '0;
    bit [`AA_CODES_W-1:0] codes = '0;
    faults[2*(k%LINKS)+:2] = (k < LINKS) ? ERR_PARITY : ERR_BC;
    add_shower(codes, 4 * (k % LINKS) + 1, 11);
    queue_crossing(1, codes, 8'h80, faults);
  end
  drain_directed();
  $display("[%0d] random link errors", cyc);
  link_error_percent = 5;
  bc0_every = 40;
  run_crossings(300);
  link_error_percent = 0;
  wait_crossings(10);
  check_status();
endtask

task automatic test_full_occupancy();
  // The generator's full mode gives every cell energy and at least three seeds
  generator_mode = 1;
  payload_mode = PAY_GENERATOR;
  wait_locked();
  run_crossings(500);
  wait_crossings(11);
  $display("[%0d] full occupancy: %0d of %0d valid crossings carried three clusters", cyc,
           full_crossings, valid_crossings);
  if (full_crossings != valid_crossings) tb_error("clusters were dropped at full occupancy");
endtask

task automatic test_max_exponent();
  payload_mode = PAY_EMPTY;
  wait_locked();
  $display("[%0d] all cells at maximum exponent, ESHIFT 0", cyc);
  repeat (20) queue_crossing(1, uniform_codes(7'h7F), 8'h80, '0);
  drain_directed();
  $display("[%0d] ESHIFT 8 in bank B", cyc);
  write_constant(`AA_BANK_B_BASE + `AA_OFS_ESHIFT, 1, 8);
  armed_swap();
  repeat (20) queue_crossing(1, uniform_codes(7'h7F), 8'h80, '0);
  drain_directed();
  for (int k = 0; k < 20; k++) begin
    bit [`AA_CODES_W-1:0] codes = uniform_codes(7'h7F);
    codes[7*$urandom_range(CELLS - 1)+:7] = 7'h70;
    queue_crossing(1, codes, 8'h80, '0);
  end
  drain_directed();
endtask

task automatic test_equal_seeds();
  payload_mode = PAY_EMPTY;
  wait_locked();
  for (int k = 0; k < 60; k++) begin
    bit [`AA_CODES_W-1:0] codes = '0;
    int first = $urandom_range(CELLS - 1);
    int ring[$];
    int second;
    neighbors(first, ring);
    second = ring[$urandom_range(ring.size() - 1)];
    add_shower(codes, first, 8);
    add_shower(codes, second, 8);
    codes[7*first+:7] = 7'h58;
    codes[7*second+:7] = 7'h58;
    queue_crossing(1, codes, 8'h80, '0);
  end
  drain_directed();
endtask

task automatic test_link_delay();
  bit [7:0] delays[$];
  payload_mode = PAY_SHOWER;
  bc0_every = 25;
  wait_locked();
  for (int link = 0; link < LINKS; link++) delays.push_back(8'(link % 8));
  i2c_write(`AA_ADDR_LINK_DELAY, delays);
  $display("[%0d] delays 0 to 7 programmed", cyc);
  run_crossings(100);
  link_error_percent = 4;
  run_crossings(200);
  link_error_percent = 0;
  run_crossings(30);
  check_status();
endtask

task automatic test_bc0_header();
  payload_mode = PAY_SHOWER;
  wait_locked();
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), '0);
  repeat (5) queue_crossing(0, '0, 8'h80, '0);
  for (int link = 0; link < LINKS; link++) begin
    bit [2*LINKS-1:0] faults = '0;
    faults[2*link+:2] = ERR_HEADER;
    queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), faults);
    repeat (3) queue_crossing(0, '0, 8'h80, '0);
  end
  drain_directed();
  check_status();
endtask

task automatic test_misalign();
  bit [2*LINKS-1:0] faults = '0;
  payload_mode = PAY_SHOWER;
  wait_locked();
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), '0);
  faults[2*5+:2] = ERR_BC;
  faults[2*9+:2] = ERR_BC;
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), faults);
  repeat (6) queue_crossing(0, '0, 8'h80, '0);
  drain_directed();
  $display("[%0d] links 5 and 9 misaligned", cyc);
  check_status();
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), '0);
  drain_directed();
  $display("[%0d] matching BC0 clears them", cyc);
  check_status();
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), faults);
  drain_directed();
  queue_crossing(0, '0, fcmd_word(0, 1, 0, 0), '0);
  drain_directed();
  $display("[%0d] resync clears them", cyc);
  check_status();
endtask

task automatic test_mask_tp();
  bit [2*LINKS-1:0] faults = '0;
  payload_mode = PAY_SHOWER;
  bc0_every = 30;
  wait_locked();
  // Run this test's bus at random timing between the shortest and I2C_SLOWEST
  i2c_irregular = 1;
  write_constant(`AA_ADDR_LINK_MASK, 2, 12'h021);
  faults[2*0+:2] = ERR_PARITY;
  faults[2*5+:2] = ERR_BC;
  repeat (10) queue_crossing(0, '0, 8'h80, faults);
  drain_directed();
  $display("[%0d] test pattern on links 4 to 7", cyc);
  write_constant(`AA_ADDR_TP_CELLS, 4, 28'h5A3C1E7);
  write_constant(`AA_ADDR_TP_LINKS, 2, 12'h0F0);
  i2c_write_byte(`AA_ADDR_CTRL, 2);
  run_crossings(40);
  i2c_write_byte(`AA_ADDR_CTRL, 0);
  write_constant(`AA_ADDR_LINK_MASK, 2, 0);
  run_crossings(20);
  check_status();
endtask

task automatic test_bank_i2c();
  payload_mode = PAY_SHOWER;
  wait_locked();
  // Fill each bank through the backdoor, then overwrite parts of it from the
  // other weight set over I2C, because a whole bank takes 18 million cycles
  if (!read_bank_file(bank_path("random_s2"))) return;
  load_bank_backdoor(1'b1);
  if (!read_bank_file(bank_path("random_s1"))) return;
  load_bank_i2c(`AA_BANK_B_BASE, `AA_OFS_L1W, `AA_OFS_L1W + 47);
  load_bank_i2c(`AA_BANK_B_BASE, `AA_OFS_HR, `AA_OFS_END - 1);
  readback_bank_i2c(`AA_BANK_B_BASE, 0, 31);
  readback_bank_i2c(`AA_BANK_B_BASE, `AA_OFS_L1W, `AA_OFS_L1W + 47);
  readback_bank_i2c(`AA_BANK_B_BASE, `AA_OFS_HR, `AA_OFS_END - 1);
  armed_swap();
  run_crossings(12);
  load_bank_backdoor(1'b0);
  if (!read_bank_file(bank_path("random_s2"))) return;
  load_bank_i2c(`AA_BANK_A_BASE, `AA_OFS_FEAT, `AA_OFS_FEAT + 24);
  load_bank_i2c(`AA_BANK_A_BASE, `AA_OFS_HR, `AA_OFS_END - 1);
  readback_bank_i2c(`AA_BANK_A_BASE, `AA_OFS_FEAT, `AA_OFS_FEAT + 24);
  readback_bank_i2c(`AA_BANK_A_BASE, `AA_OFS_HR, `AA_OFS_END - 1);
  armed_swap();
  run_crossings(20);
endtask

task automatic test_swaps();
  bit [7:0] data[$];
  int values[$];
  payload_mode = PAY_SHOWER;
  reader_check = 1;
  wait_locked();
  write_constant(`AA_BANK_B_BASE + `AA_OFS_ESHIFT, 1, 1);
  write_constant(`AA_BANK_B_BASE + `AA_OFS_GAIN, 2, 12'hC00);
  $display("[%0d] unarmed swap", cyc);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  drain_directed();
  $display("[%0d] armed swap to bank B", cyc);
  armed_swap();
  $display("[%0d] refused writes in the blocked window", cyc);
  write_constant(`AA_BANK_A_BASE + `AA_OFS_ESHIFT, 1, 2);
  i2c_read(`AA_ADDR_STATUS, 1, data);
  run_crossings(12);
  write_constant(`AA_BANK_A_BASE + `AA_OFS_ESHIFT, 1, 2);
  write_constant(`AA_BANK_B_BASE + `AA_OFS_ESHIFT, 1, 3);
  $display("[%0d] back-to-back swaps", cyc);
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  drain_directed();
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  drain_directed();
  $display("[%0d] swap with a resync in one crossing", cyc);
  run_crossings(12);
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  queue_crossing(0, '0, fcmd_word(0, 1, 0, 1), '0);
  drain_directed();
  run_crossings(12);
  $display("[%0d] swap with an off-phase resync", cyc);
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  relock_fcmd = fcmd_word(0, 1, 0, 1);
  relock_phase = 5;
  run_crossings(14);
  i2c_read(`AA_ADDR_STATUS, 1, data);
  read_counter(`AA_CNT_SWAP, test_crossings);
  read_counters(`AA_CNT_UNARMED, 2, values);
endtask

task automatic test_resets();
  bit [7:0] data[$];
  payload_mode = PAY_SHOWER;
  reader_check = 1;
  wait_locked();
  run_crossings(30);
  $display("[%0d] hardware reset in traffic, strobe and I2C start in the first cycle after", cyc);
  hw_reset(20);
  @(posedge clk);
  #2;
  @(posedge clk);
  #2;
  if (cyc != reset_fall + 2) tb_error($sformatf("I2C start at cycle %0d, reset fell at %0d", cyc, reset_fall));
  i2c_read(`AA_ADDR_ID, 2, data);
  run_crossings(30);
  $display("[%0d] resync in traffic", cyc);
  queue_crossing(0, '0, fcmd_word(0, 1, 0, 0), '0);
  drain_directed();
  i2c_read(`AA_ADDR_STATUS, 1, data);
  $display("[%0d] link reset in traffic with delays", cyc);
  data.delete();
  for (int link = 0; link < LINKS; link++) data.push_back(8'((link * 3) % 8));
  i2c_write(`AA_ADDR_LINK_DELAY, data);
  run_crossings(10);
  queue_crossing(0, '0, fcmd_word(0, 0, 1, 0), '0);
  queue_crossing(0, '0, fcmd_word(1, 1, 1, 0), '0);
  drain_directed();
  check_status();
  $display("[%0d] second hardware reset with delays programmed", cyc);
  hw_reset(5);
  run_crossings(30);
endtask

task automatic test_strobe();
  int value;
  payload_mode = PAY_SHOWER;
  reader_check = 1;
  wait_locked();
  run_crossings(20);
  $display("[%0d] strobes at wrong phases", cyc);
  for (int phase = 1; phase < XC; phase++) begin
    stray_phase = phase;
    stray_fcmd = (phase % 2) ? 8'h80 : fcmd_word(0, 1, 0, 0) ^ 8'h80;
    wait_crossings(1);
  end
  $display("[%0d] missing strobes", cyc);
  missing_strobes = 3;
  run_crossings(10);
  $display("[%0d] off-phase resync relocks at phase 5", cyc);
  relock_fcmd = fcmd_word(0, 1, 0, 0);
  relock_phase = 5;
  run_crossings(20);
  read_counter(`AA_CNT_STROBE, value);
  read_counter(`AA_CNT_RESYNC, value);
endtask

task automatic test_lost_bc0();
  int value;
  payload_mode = PAY_SHOWER;
  wait_locked();
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), '0);
  repeat (9) queue_crossing(0, '0, 8'h80, '0);
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0) ^ 8'h80, '0);
  repeat (9) queue_crossing(0, '0, 8'h80, '0);
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0) | 8'h10, '0);
  repeat (9) queue_crossing(0, '0, 8'h80, '0);
  queue_crossing(0, '0, fcmd_word(1, 0, 0, 0), '0);
  drain_directed();
  read_counter(`AA_CNT_FCMD, value);
  check_status();
endtask

task automatic test_counters();
  bit [7:0] data[$];
  payload_mode = PAY_SHOWER;
  bc0_every = 20;
  wait_locked();
  link_error_percent = 5;
  run_crossings(60);
  link_error_percent = 0;
  repeat (5) queue_crossing(1, uniform_codes(7'h7F), 8'h80, '0);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  queue_crossing(0, '0, 8'h00, '0);
  queue_crossing(0, '0, fcmd_word(0, 1, 0, 0), '0);
  drain_directed();
  stray_phase = 7;
  wait_crossings(2);
  missing_strobes = 1;
  armed_swap();
  write_constant(`AA_BANK_A_BASE + `AA_OFS_ESHIFT, 1, 2);
  payload_mode = PAY_EMPTY;
  run_crossings(12);
  check_counters();
  $display("[%0d] clear counters and sticky status", cyc);
  i2c_write_byte(`AA_ADDR_CLEAR, 3);
  run_crossings(2);
  check_counters();
  check_status();
endtask

task automatic test_random();
  payload_mode = PAY_RANDOM;
  bc0_every = 97;
  link_error_percent = 1;
  preload_weights("random_s1");
  wait_locked();
  for (int block = 0; block < 6; block++) begin
    payload_mode = (block % 3 == 0) ? PAY_RANDOM : (block % 3 == 1) ? PAY_SHOWER : PAY_FULL;
    run_crossings(500);
    queue_crossing(0, '0, fcmd_word($urandom_range(1), 1, $urandom_range(1), 0), '0);
  end
  link_error_percent = 0;
  payload_mode = PAY_EMPTY;
  bc0_every = 0;
  run_crossings(20);
  check_counters();
endtask

task automatic test_accuracy();
  int target = 100000;
  string csv;
  int status;
  void'($value$plusargs("clusters=%d", target));

  // Name the table after the seed and the process, so parallel runs never share it
  if (!$value$plusargs("accuracy_csv=%s", csv)) begin
    csv = $sformatf("build/top/accuracy_seed%0d_%0d.csv", seed, aa_tb_process_id());
  end
  $display("[%0d] accuracy table %s", cyc, csv);
  payload_mode = PAY_EMPTY;
  preload_weights("random_s1");
  wait_locked();
  run_crossings(12);
  csv_file = $fopen(csv, "w");
  if (csv_file == 0) begin
    tb_error($sformatf("cannot write %s", csv));
    return;
  end
  $fdisplay(csv_file, "rtl_eout,raw_energy,eshift,f0,f1,f2,f3,f4,f5,f6,f7,f8,f9,f10,f11,f12,f13,f14,f15,f16,f17,f18,f19,f20,f21,f22,f23");
  collect_slots = 1;
  shower_gen = aa_shower_new(seed, 0);
  payload_mode = PAY_GENERATOR;
  while (csv_lines < target) begin
    wait_crossings(100);
    if (csv_lines >= target / 2 && generator_mode == 0) begin
      $display("[%0d] %0d clusters, switching to full-occupancy showers", cyc, csv_lines);
      shower_gen = aa_shower_new(seed + 1, 1);
      generator_mode = 1;
    end
    if (cyc % 140000 < 1400) $display("[%0d] %0d clusters written", cyc, csv_lines);
  end
  payload_mode = PAY_EMPTY;
  wait_crossings(11);
  collect_slots = 0;
  $fclose(csv_file);
  csv_file = 0;
  $display("[%0d] %0d clusters in %s, running the accuracy script", cyc, csv_lines, csv);
  status = $system($sformatf("python3 dv/scripts/accuracy.py %s %s", csv, bank_path("random_s1")));
  if (status != 0) tb_error($sformatf("accuracy script failed with status %0d", status));
endtask

// Load one weight set into each bank before the first lock
task automatic preload_banks(string bank_a, string bank_b);
  /*verilator no_inline_task*/
  auto_lock = 0;
  wait (!rst && cyc > reset_fall + 2);
  #4;
  if (read_bank_file(bank_path(bank_a))) load_bank_backdoor(0);
  csv_eshift = bank_eshift;
  if (read_bank_file(bank_path(bank_b))) load_bank_backdoor(1);
  auto_lock = 1;
endtask

// Step to a given phase of the crossing grid, 900 ps into the cycle. The phase
// is looked at in the middle of each cycle.
task automatic step_to_phase(int phase);
  /*verilator no_inline_task*/
  do begin
    @(posedge clk);
    #(HALF_PERIOD);
  end while (int'((cyc - grid_origin) % XC) != phase);
  #(900 - HALF_PERIOD);
endtask

// Campaign traffic: register writes, bank writes, armed swaps and reads
bit traffic_run;
bit traffic_idle = 1;
bit traffic_bank;
longint traffic_writes;
longint traffic_bank_writes;
longint traffic_swaps;
longint traffic_reads;

// Take the actions in a fixed rotation, because one transaction lasts about
// 500 crossings and a random choice can leave a short run without a swap.
// Writes and counter reads go in bursts over consecutive addresses, because
// the device address and the pointer cost three byte times per transaction.
localparam int TRAFFIC_BURST = 8;

task automatic campaign_traffic();
  bit [7:0] data[$];
  int turn = 0;
  traffic_idle = 0;
  while (traffic_run) begin
    data.delete();
    case (turn % 7)
      0, 3: begin
        // Write a run of constants into the inactive bank
        int base = traffic_bank ? `AA_BANK_A_BASE : `AA_BANK_B_BASE;
        int kind = $urandom_range(3);
        if (kind == 2) begin
          for (int k = 0; k < TRAFFIC_BURST / 2; k++) begin
            int gain = 1536 + $urandom_range(1024);
            data.push_back(8'(gain));
            data.push_back(8'(gain >> 8));
          end
          i2c_write(base + `AA_OFS_GAIN + 2 * $urandom_range(CELLS - TRAFFIC_BURST / 2), data);
          traffic_bank_writes += TRAFFIC_BURST / 2;
        end else begin
          for (int k = 0; k < TRAFFIC_BURST; k++) data.push_back(8'($urandom_range(254) - 127));
          case (kind)
            0: i2c_write(base + `AA_OFS_L1W + $urandom_range(768 - TRAFFIC_BURST), data);
            1: i2c_write(base + `AA_OFS_L2W + $urandom_range(512 - TRAFFIC_BURST), data);
            default: i2c_write(base + `AA_OFS_HW + $urandom_range(32 - TRAFFIC_BURST), data);
          endcase
          traffic_bank_writes += TRAFFIC_BURST;
        end
      end
      1, 4: begin
        // Arm a swap for the next crossing, after which the other bank is inactive
        i2c_write_byte(`AA_ADDR_CTRL, 1);
        queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
        wait (directed_q.size() == 0);
        traffic_bank = ~traffic_bank;
        traffic_swaps++;
      end
      2: begin
        // Write the registers that the links see from the next crossing, from
        // LINK_MASK through TP_CELLS, keeping the orbit length
        bit [95:0] values;
        values[15:0] = 16'(($urandom_range(3) == 0) ? 12'(1 << $urandom_range(11)) : 12'h000);
        values[31:16] = 16'($urandom_range(3563));
        values[47:32] = 16'(orbit_last);
        values[63:48] = 16'($urandom_range(4095));
        values[95:64] = {$urandom} & 32'h0FFF_FFFF;
        for (int k = 0; k < 12; k++) data.push_back(values[8*k+:8]);
        i2c_write(`AA_ADDR_LINK_MASK, data);
        traffic_writes += 5;
      end
      5: begin
        // Turn the test pattern on or off
        i2c_write_byte(`AA_ADDR_CTRL, $urandom_range(1) << 1);
        traffic_writes++;
      end
      default: begin
        // Read the status and a run of counters
        i2c_read(`AA_ADDR_STATUS, 1, data);
        i2c_read(`AA_ADDR_COUNTERS + 2 * $urandom_range(12), 8, data);
        traffic_reads++;
      end
    endcase
    turn++;
  end
  traffic_idle = 1;
endtask

// Compare the port just before each edge with its value just after the last
// one. A receiver samples at the edge, and an upset that lands inside a cycle
// reaches the port vote before the scoreboard's next look.
longint port_changes;

task automatic watch_port();
  bit [`AA_OUT_W-1:0] data_after_edge;
  bit valid_after_edge;
  while (traffic_run) begin
    @(posedge clk);
    #3;
    data_after_edge = m_data;
    valid_after_edge = m_valid;
    #(2 * HALF_PERIOD - 5);
    if (m_data !== data_after_edge || m_valid !== valid_after_edge) begin
      port_changes++;
      tb_error($sformatf("port changed inside cycle %0d (phase %0d), m_valid %0b to %0b", cyc,
                         (cyc - grid_origin) % XC, valid_after_edge, m_valid));
    end
  end
endtask

task automatic test_campaign();
  int crossings = 3000;
  int wts_count;
  int reg_count;
  int ctl_count;
  int values[$];
  longint others;
  longint low;
  longint high;
  longint upsets_near_writes = 0;
  longint failures_seen = 0;
  int failure_reports = 0;
  void'($value$plusargs("crossings=%d", crossings));
  payload_mode = PAY_SHOWER;
  bc0_every = 50;
  preload_weights("random_s1");
  wait_locked();
  run_crossings(12);
  i2c_write_byte(`AA_ADDR_CLEAR, 1);
  run_crossings(2);
  if (!upset_load()) return;
  fixed_faults_load();
  aa_tb_error_limit(10000);
  $display("[%0d] %0d glitch points found", cyc, aa_tb_inject_pkg::glitch_points);
  if (aa_tb_inject_pkg::glitch_points == 0) tb_error("no glitch points in the output path");
  $display("[%0d] campaign: %0d crossings, one control upset and one output glitch in each, I2C traffic alongside",
           cyc, crossings);

  // Start on the crossing grid, so that each draw below covers exactly one crossing
  traffic_run = 1;
  traffic_bank = 0;
  valid_watch_run = 1;
  fork
    campaign_traffic();
    watch_port();
    watch_valid();
  join_none
  step_to_phase(XC - 1);
  failures_seen = errors + aa_tb_error_count();

  // Draw one upset and one glitch per crossing, each at its own cycle
  for (int k = 0; k < crossings; k++) begin
    int upset_cycle = fixed_upset_draw($urandom_range(XC - 1));
    int glitch_cycle = fixed_glitch_draw(glitch_draw());
    for (int step = 0; step < XC; step++) begin
      // Wake at 900 ps only to inject, and otherwise with the port watches at 3 ps
      @(posedge clk);
      if (step == upset_cycle || step == glitch_cycle) #900;
      else #3;
      if (int'((cyc - grid_origin) % XC) != step) begin
        tb_error($sformatf("campaign left the crossing grid at phase %0d", (cyc - grid_origin) % XC));
      end
      if (step == upset_cycle) begin
        inject_upset();
        if (i2c_commit_near(cyc)) upsets_near_writes++;
        if (fixed_next_index >= 0) begin
          fork
            flip_later(1, fixed_next_index, 0, fixed_upset_bit);
          join_none
        end
      end
      if (step == glitch_cycle) inject_glitch();
    end
    if (errors + aa_tb_error_count() > failures_seen && failure_reports < 10) begin
      $display("[%0d] campaign: new failure in crossing %0d of the run, injections of the last crossings:", cyc, k);
      print_injections();
      failures_seen = errors + aa_tb_error_count();
      failure_reports++;
    end
    if ((k + 1) % 1000 == 0) begin
      $display("[%0d] campaign %0d of %0d crossings, %0d mismatches, %0d m_valid faults, %0d errors, %0d failed assertions",
               cyc, k + 1, crossings, mismatches, valid_faults, errors, aa_tb_error_count());
    end
  end
  traffic_run = 0;
  valid_watch_run = 0;
  wait (traffic_idle);
  $display("[%0d] upsets: %0d copies (%0d in the banks, %0d next to a write commit), %0d on the disagreement path",
           cyc, upsets_copy, upsets_copy_wts, upsets_copy_uncertain, upsets_event);
  $display("[%0d] upsets: %0d reset synchronizer stages, %0d unprotected control flops; %0d glitches", cyc,
           upsets_sync, upsets_single, glitches);
  $display("[%0d] traffic: %0d register writes, %0d bank writes, %0d armed swaps, %0d reads, %0d bytes refused", cyc,
           traffic_writes, traffic_bank_writes, traffic_swaps, traffic_reads, i2c_refused);
  $display("[%0d] %0d upsets landed within two cycles of a write commit, %0d port changes inside a cycle", cyc,
           upsets_near_writes, port_changes);
  injection_summary();

  // The traffic must meet the upsets in every drawn run
  if (!fixed_faults) begin
    if (traffic_writes == 0) tb_error("no register write during the campaign");
    if (traffic_bank_writes == 0) tb_error("no bank write during the campaign");
    if (traffic_swaps == 0) tb_error("no armed swap during the campaign");
  end
  run_crossings(12);

  // Each copy upset is one event in its group, unless a write commit next to it
  // hid the event. A disagreement-path upset adds at most one event to its group.
  // A synchronizer upset is outvoted in every tree and adds none. A glitch on an
  // m_valid term is not counted. The register and control groups are checked
  // together, because the testbench does not tell their copies apart.
  i2c_check_reads = 0;
  read_counters(`AA_CNT_UPSET_WTS, `AA_CNT_UPSET_CTL - `AA_CNT_UPSET_WTS + 1, values);
  i2c_check_reads = 1;
  wts_count = values[0];
  reg_count = values[1];
  ctl_count = values[2];
  $display("[%0d] CNT_UPSET_WTS %0d, CNT_UPSET_REG %0d, CNT_UPSET_CTL %0d", cyc, wts_count, reg_count, ctl_count);
  low = upsets_copy_wts - upsets_copy_uncertain;
  high = upsets_copy_wts + upsets_event_wts;
  if (wts_count < low || wts_count > high) begin
    tb_error($sformatf("CNT_UPSET_WTS %0d outside %0d to %0d", wts_count, low, high));
  end
  others = upsets_copy - upsets_copy_wts;
  low = others - upsets_copy_uncertain;
  high = others + (upsets_event - upsets_event_wts);
  if (reg_count + ctl_count < low || reg_count + ctl_count > high) begin
    tb_error($sformatf("CNT_UPSET_REG plus CNT_UPSET_CTL %0d outside %0d to %0d", reg_count + ctl_count, low, high));
  end
  if (valid_faults > 0) tb_error($sformatf("%0d cycles with m_valid outside the output slot", valid_faults));
  $display("campaign summary: seed %0d, %0d crossings, %0d mismatches, %0d m_valid faults, %0d errors, %0d failed assertions",
           seed, crossings, mismatches, valid_faults, errors, aa_tb_error_count());
endtask

// Flip every scanned control flop, one per crossing, in full traffic
typedef struct {
  int index;
  int element;
  int bit_index;
} flip_t;

// Upset counter groups
localparam int GROUP_WTS = 0;
localparam int GROUP_REG = 1;
localparam int GROUP_CTL = 2;
localparam int GROUPS = 3;

// Flip classes, by what the specification says they add to the upset counters
localparam int FLIP_COPY = 0;
localparam int FLIP_EVENT = 1;
localparam int FLIP_SYNC = 2;
localparam int FLIP_UNCOMPARED = 3;
localparam int FLIP_SINGLE = 4;
localparam int FLIP_CLASSES = 5;
function automatic string flip_class_name(int kind);
  case (kind)
    FLIP_COPY: return "copy";
    FLIP_EVENT: return "event path";
    FLIP_SYNC: return "reset synchronizer";
    FLIP_UNCOMPARED: return "I2C first stage";
    default: return "held once";
  endcase
endfunction

// Group of a target, from the group table of the specification
function automatic int target_group(string path);
  if (path_has(path, "u_wts.")) return GROUP_WTS;
  if (path_has(path, "u_ctl.u_regs.") || path_has(path, "u_ctl.u_counters.") ||
      path_has(path, "u_ctl.u_reg_upset.") || path_has(path, "u_ctl.u_i2c.u_pointer.") ||
      path_has(path, "u_ctl.u_i2c.u_shift.") || path_has(path, "u_ctl.u_i2c.u_rdata.")) begin
    return GROUP_REG;
  end
  return GROUP_CTL;
endfunction

function automatic int target_class(int index);
  string path = aa_tb_upset_path(index);
  if (target_is_sync[index]) return FLIP_SYNC;
  if (path_has(path, "u_i2c.") && path_has(path, ".sample_reg")) return FLIP_UNCOMPARED;
  if (target_is_event[index] || path_has(path, "_compare.") || path_has(path, "_upset.") ||
      path_has(path, "mismatch_reg")) begin
    return FLIP_EVENT;
  end
  if (target_is_copy[index]) return FLIP_COPY;
  return FLIP_SINGLE;
endfunction

// Read the three upset counters and compare them with the bounds of a batch
task automatic check_upset_counts(string batch, int flips, int low[GROUPS], int high[GROUPS]);
  int count[GROUPS];
  bit [7:0] data[$];

  // Read the three counters low byte first in one transaction
  i2c_check_reads = 0;
  i2c_read(`AA_ADDR_COUNTERS + 2 * `AA_CNT_UPSET_WTS, 2 * GROUPS, data);
  i2c_check_reads = 1;
  for (int group = 0; group < GROUPS; group++) begin
    count[group] = (data.size() == 2 * GROUPS) ? {data[2*group+1], data[2*group]} : -1;
  end
  $display("[%0d] %s: %0d flips, CNT_UPSET_WTS %0d (%0d to %0d), CNT_UPSET_REG %0d (%0d to %0d), CNT_UPSET_CTL %0d (%0d to %0d)",
           cyc, batch, flips, count[GROUP_WTS], low[GROUP_WTS], high[GROUP_WTS], count[GROUP_REG],
           low[GROUP_REG], high[GROUP_REG], count[GROUP_CTL], low[GROUP_CTL], high[GROUP_CTL]);
  for (int group = 0; group < GROUPS; group++) begin
    if (count[group] < low[group] || count[group] > high[group]) begin
      tb_error($sformatf("%s: upset counter %0d reads %0d, expected %0d to %0d", batch,
                         `AA_CNT_UPSET_WTS + group, count[group], low[group], high[group]));
    end
  end
  i2c_write_byte(`AA_ADDR_CLEAR, 1);
endtask

// Start again from reset with the same weights after a flip that failed
task automatic restart_after_flip();
  auto_lock = 0;
  hw_reset(8);
  preload_banks("random_s1", "random_s2");
  wait_locked();
  run_crossings(12);
endtask

// A flip as made, for replay
typedef struct {
  flip_t flip;
  int phase;
  longint cycle;
} made_flip_t;

// Counter bounds of a batch
int owed_low[GROUPS];
int owed_high[GROUPS];

// Add the events that one flip owes to the counters of the batch
function automatic void owe_events(flip_t flip);
  string path = aa_tb_upset_path(flip.index);
  int group = target_group(path);
  case (target_class(flip.index))
    FLIP_COPY: begin
      owed_low[group]++;
      owed_high[group]++;
    end
    FLIP_EVENT: owed_high[group]++;
    // Every tree is the majority of three synchronizers, each set only while
    // both its chains are, so one flipped stage resets nothing and owes no event.
    FLIP_SYNC: ;
    default: ;
  endcase
endfunction

// Flip at a phase of the next crossing. A flip closer than min_gap cycles to
// the one before waits one more crossing, so an event-path flip never meets
// the event of the flip before.
task automatic make_flip(flip_t flip, int phase, int min_gap, output longint flip_cycle);
  step_to_phase(0);
  if (phase != 0) step_to_phase(phase);
  if (cyc - upset_last_cycle < min_gap) step_to_phase(phase);
  flip_cycle = cyc;
  flip_target(flip.index, flip.element, flip.bit_index);
  owe_events(flip);
endtask

function automatic string flip_text(made_flip_t made);
  return $sformatf("%s %s[%0d] bit %0d at cycle %0d phase %0d", flip_class_name(target_class(made.flip.index)),
                   aa_tb_upset_path(made.flip.index), made.flip.element, made.flip.bit_index, made.cycle,
                   made.phase);
endfunction

// Flips of the running test
string flips_failed[$];
int unit_flips[string];
int unit_failed[string];
made_flip_t recent_flips[$];
int errors_seen;
int asserts_seen;

function automatic void blame_unit(string unit);
  unit_failed[unit] = unit_failed.exists(unit) ? unit_failed[unit] + 1 : 1;
endfunction

// A word spoiled by a flip leaves up to ten crossings later, so after any new
// error replay the recent flips one at a time from reset and blame each one
// that fails again
task automatic blame_recent_flips(int replay_window, int min_gap);
  made_flip_t suspects[$];
  made_flip_t latest;
  int found = 0;
  if (errors == errors_seen && aa_tb_error_count() == asserts_seen) return;
  suspects = recent_flips;
  recent_flips.delete();
  if (suspects.size() == 0) begin
    tb_error("an error came with no flip to blame");
    errors_seen = errors;
    asserts_seen = aa_tb_error_count();
    return;
  end
  latest = suspects[$];
  $display("[%0d] error after %s; first %s; replaying the last %0d flips", cyc, flip_text(latest), first_error_note,
           suspects.size());
  restart_after_flip();
  owed_low = '{0, 0, 0};
  owed_high = '{0, 0, 0};
  foreach (suspects[s]) begin
    made_flip_t again = suspects[s];
    int replay_errors = errors;
    int replay_asserts = aa_tb_error_count();
    longint replay_mismatches = mismatches;
    first_error_note = "";
    make_flip(again.flip, again.phase, min_gap, again.cycle);
    wait_crossings(replay_window);
    if (errors != replay_errors || aa_tb_error_count() != replay_asserts) begin
      string note = $sformatf("%s: %0d mismatches, %0d other errors, %0d assertions; first %s", flip_text(again),
                              mismatches - replay_mismatches,
                              errors - replay_errors - int'(mismatches - replay_mismatches),
                              aa_tb_error_count() - replay_asserts, first_error_note);
      $display("[%0d] UPSET-FAIL %s", cyc, note);
      flips_failed.push_back(note);
      blame_unit(aa_tb_upset_unit(again.flip.index));
      found++;
      restart_after_flip();
      owed_low = '{0, 0, 0};
      owed_high = '{0, 0, 0};
    end
  end
  if (found == 0) begin
    string note = $sformatf("error after %s not reproduced by replaying the %0d flips up to it", flip_text(latest),
                            suspects.size());
    $display("[%0d] UPSET-FAIL %s", cyc, note);
    flips_failed.push_back(note);
    blame_unit(aa_tb_upset_unit(latest.flip.index));
  end
  errors_seen = errors;
  asserts_seen = aa_tb_error_count();
  first_error_note = "";
endtask

task automatic test_upset_flops();
  flip_t batch_flips[string][$];
  string batch_names[$];
  int bank_bits = 8;
  int total_flips = 0;
  int min_gap = 8;
  int replay_window = LATENCY / XC + 2;
  int parts = 1;
  int part = 0;
  int ordinal = 0;
  void'($value$plusargs("bank_bits=%d", bank_bits));
  void'($value$plusargs("flip_parts=%d", parts));
  void'($value$plusargs("flip_part=%d", part));
  if (parts < 1 || part < 0 || part >= parts) begin
    tb_error($sformatf("flip part %0d of %0d does not exist", part, parts));
    return;
  end
  payload_mode = PAY_FULL;
  bc0_every = 50;
  preload_banks("random_s1", "random_s2");
  wait_locked();
  run_crossings(12);
  if (!upset_load()) return;
  if (aa_tb_upset_status() != "ok") tb_error($sformatf("upset scan: %s", aa_tb_upset_status()));

  // Every bit outside the banks, and bank_bits random bits of every bank
  // register (+bank_bits=0 flips every bank bit, about 100,000 crossings).
  // With +flip_parts=N each process takes every Nth flip of the list, starting
  // at +flip_part, so N processes with the same seed share the list exactly.
  for (int index = 0; index < upset_targets; index++) begin
    string path = aa_tb_upset_path(index);
    string batch = flip_class_name(target_class(index));
    int width = aa_tb_upset_width(index);
    int depth = aa_tb_upset_depth(index);
    flip_t drawn[$];
    if (path_has(path, "u_wts.u_store.") && bank_bits > 0 && bank_bits < width * depth) begin
      for (int k = 0; k < bank_bits; k++) begin
        drawn.push_back(flip_t'{index, $urandom_range(depth - 1), $urandom_range(width - 1)});
      end
    end else begin
      for (int element = 0; element < depth; element++) begin
        for (int bit_index = 0; bit_index < width; bit_index++) begin
          drawn.push_back(flip_t'{index, element, bit_index});
        end
      end
    end
    foreach (drawn[k]) begin
      if (ordinal % parts == part) begin
        if (!batch_flips.exists(batch)) batch_names.push_back(batch);
        batch_flips[batch].push_back(drawn[k]);
      end
      ordinal++;
    end
  end
  foreach (batch_names[k]) total_flips += batch_flips[batch_names[k]].size();
  if (bank_bits > 0) begin
    $display("[%0d] %0d flips in %0d batches, one per crossing, %0d random bits of every bank register", cyc,
             total_flips, batch_names.size(), bank_bits);
  end else begin
    $display("[%0d] %0d flips in %0d batches, one per crossing, every bank bit", cyc, total_flips,
             batch_names.size());
  end
  if (parts > 1) $display("[%0d] part %0d of %0d: %0d of %0d flips", cyc, part, parts, total_flips, ordinal);

  // Failed assertions are counted per flip, not fatal
  aa_tb_error_limit(1000000);
  i2c_write_byte(`AA_ADDR_CLEAR, 1);
  run_crossings(1);
  errors_seen = errors;
  asserts_seen = aa_tb_error_count();
  first_error_note = "";
  foreach (batch_names[b]) begin
    string batch = batch_names[b];
    flip_t list[$] = batch_flips[batch];
    int done = 0;
    owed_low = '{0, 0, 0};
    owed_high = '{0, 0, 0};
    recent_flips.delete();
    list.shuffle();
    $display("[%0d] batch %s: %0d flips", cyc, batch, list.size());
    foreach (list[k]) begin
      made_flip_t made;
      string unit = aa_tb_upset_unit(list[k].index);
      made.flip = list[k];
      made.phase = $urandom_range(XC - 1);
      make_flip(made.flip, made.phase, min_gap, made.cycle);
      unit_flips[unit] = unit_flips.exists(unit) ? unit_flips[unit] + 1 : 1;
      done++;
      recent_flips.push_back(made);
      if (recent_flips.size() > replay_window) void'(recent_flips.pop_front());
      blame_recent_flips(replay_window, min_gap);
      if (done % 200 == 0) begin
        $display("[%0d] %s: %0d of %0d flips, %0d failed so far", cyc, batch, done, list.size(),
                 flips_failed.size());
      end
    end

    // Let the last crossings leave and the last events reach the counters
    wait_crossings(replay_window);
    blame_recent_flips(replay_window, min_gap);
    check_upset_counts(batch, done, owed_low, owed_high);
    errors_seen = errors;
    asserts_seen = aa_tb_error_count();
  end

  reach_check(parts == 1);

  // Report per unit
  $display("[%0d] flips per unit", cyc);
  $display("[%0d]   unit     control flops   flipped   failed", cyc);
  for (int unit = 0; unit < aa_tb_upset_units(); unit++) begin
    string name = aa_tb_upset_unit_name(unit);
    $display("[%0d]   %-8s %13d %9d %8d", cyc, name, aa_tb_upset_unit_control(unit),
             unit_flips.exists(name) ? unit_flips[name] : 0, unit_failed.exists(name) ? unit_failed[name] : 0);
  end
  $display("[%0d] %0d of %0d flips corrupted the output or tripped a check", cyc, flips_failed.size(), total_flips);
  $display("upset_flops summary: part %0d of %0d, %0d flips, %0d crossings sent, %0d slots checked, %0d corrupted words in %0d crossings, %0d failed flips",
           part, parts, total_flips, crossings_sent, checked, corrupted_words, mismatches, flips_failed.size());
  foreach (flips_failed[k]) $display("  %s", flips_failed[k]);
  if (flips_failed.size() > 0) begin
    tb_error($sformatf("%0d flips of control flops corrupted the output or tripped a check", flips_failed.size()));
  end
endtask

// Relocks that move the phase next to armed swaps, with a different weight set in each bank
task automatic test_relock_bank();
  payload_mode = PAY_SHOWER;
  shower_count = 3;
  preload_banks("random_s1", "random_s2");
  aa_tb_error_limit(1000);
  reader_check = 1;
  wait_locked();
  run_crossings(12);
  for (int phase = 1; phase < XC; phase++) begin
    int variant = phase % 3;

    // Arm, then swap in the relock crossing, one crossing before it, or one after
    i2c_write_byte(`AA_ADDR_CTRL, 1);
    step_to_phase(2);
    case (variant)
      0: begin
        $display("[%0d] relock at phase %0d with a swap in the same crossing", cyc, phase);
        relock_fcmd = fcmd_word(0, 1, 0, 1);
        relock_phase = phase;
        wait (relock_phase < 0);
      end
      1: begin
        $display("[%0d] swap, then a relock at phase %0d in the same crossing period", cyc, phase);
        queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
        wait (directed_q.size() == 0);
        relock_fcmd = fcmd_word(0, 1, 0, 0);
        relock_phase = phase;
        wait (relock_phase < 0);
      end
      default: begin
        $display("[%0d] relock at phase %0d, then a swap in the next crossing", cyc, phase);
        relock_fcmd = fcmd_word(0, 1, 0, 0);
        relock_phase = phase;
        wait (relock_phase < 0);
        queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
        wait (directed_q.size() == 0);
      end
    endcase
    run_crossings(14);
  end
  $display("[%0d] relock without any swap armed", cyc);
  relock_fcmd = fcmd_word(0, 1, 0, 0);
  relock_phase = 9;
  wait (relock_phase < 0);
  run_crossings(14);
  check_counters();

  // Every reader window of every crossing was compared with the model's bank
  $display("[%0d] bank readers: %0d reader cycles checked, %0d of them for the first crossing after a relock, %0d wrong",
           cyc, reader_cycles, reader_first_cycles, reader_misses);
  if (reader_relocks == 0 || reader_first_cycles != reader_relocks * READERS * READER_SPAN) begin
    tb_error($sformatf("%0d reader cycles of first crossings after %0d relocks were checked", reader_first_cycles,
                       reader_relocks));
  end
endtask

// Weight sets live with the test cases
function automatic string bank_path(string name);
  return {"dv/tests/cases/", name, ".bank"};
endfunction

// Run each test from its own process, which keeps every generated coroutine small
`define AA_TB_TEST(NAME, LIMIT) \
  initial begin \
    wait (test_ready); \
    if (test_name == `"NAME`") begin \
      max_cycles = LIMIT; \
      test_``NAME(); \
      finish_test(); \
    end \
  end

`AA_TB_TEST(empty, 2000000)
`AA_TB_TEST(showers, 2000000)
`AA_TB_TEST(shower_empty, 2000000)
`AA_TB_TEST(link_errors, 2000000)
`AA_TB_TEST(full_occupancy, 2000000)
`AA_TB_TEST(max_exponent, 2000000)
`AA_TB_TEST(equal_seeds, 2000000)
`AA_TB_TEST(link_delay, 2000000)
`AA_TB_TEST(bc0_header, 2000000)
`AA_TB_TEST(misalign, 2000000)
`AA_TB_TEST(mask_tp, 2000000)
`AA_TB_TEST(bank_i2c, 4000000)
`AA_TB_TEST(swaps, 2000000)
`AA_TB_TEST(resets, 2000000)
`AA_TB_TEST(strobe, 2000000)
`AA_TB_TEST(lost_bc0, 2000000)
`AA_TB_TEST(counters, 2000000)
`AA_TB_TEST(random, 20000000)
`AA_TB_TEST(accuracy, 100000000)
`AA_TB_TEST(campaign, 100000000)
`AA_TB_TEST(upset_flops, 100000000)
`AA_TB_TEST(relock_bank, 4000000)

// Names of the tests above
function automatic bit known_test(string name);
  case (name)
    "empty",
    "showers",
    "shower_empty",
    "link_errors",
    "full_occupancy",
    "max_exponent",
    "equal_seeds",
    "link_delay",
    "bc0_header",
    "misalign",
    "mask_tp",
    "bank_i2c",
    "swaps",
    "resets",
    "strobe",
    "lost_bc0",
    "counters",
    "random",
    "accuracy",
    "campaign",
    "cover_upset_write",
    "cover_control",
    "upset_flops",
    "relock_bank": return 1'b1;
    default: return known_glitch_test(name) || known_swap_test(name);
  endcase
endfunction

// Let the last crossings leave, then report
task automatic finish_test();
  /*verilator no_inline_task*/
  wait_crossings(11);
  check_drained();
  score_summary();
  $display("[%0d] I2C bytes %0d, refused %0d, reads taken before a model change in their fetch window %0d, errors %0d", cyc,
           i2c_bytes, i2c_refused, i2c_reads_between, errors);
  if (aa_tb_error_count() > 0) $display("ERROR %0d failed assertions", aa_tb_error_count());
  if (errors == 0 && checked > 0 && aa_tb_error_count() == 0) begin
    $display("PASS %s", test_name);
    $finish;
  end else begin
    if (checked == 0) $display("ERROR no output slot was checked");
    $display("FAIL %s", test_name);
    $fatal(1, "test failed");
  end
endtask
