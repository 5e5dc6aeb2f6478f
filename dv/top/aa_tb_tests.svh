// Top-level tests

int test_crossings;

// Wait for the lock after the power-on reset
task automatic wait_locked();
  wait (tb_locked);
  #4;
endtask

// Run traffic, reporting progress
task automatic run_crossings(int count);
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

// Write one constant of a bank, least significant byte first
task automatic write_constant(int addr, int bytes, longint value);
  bit [7:0] data[$];
  for (int k = 0; k < bytes; k++) data.push_back(8'(value >> (8 * k)));
  i2c_write(addr, data);
endtask

// Arm a swap and send the command with the next crossing
task automatic armed_swap();
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  drain_directed();
endtask

// Read and compare every counter
task automatic check_counters();
  int value;
  for (int index = 0; index < `AA_NUM_COUNTERS; index++) begin
    read_counter(index, value);
    $display("[%0d] counter %0d = %0d", cyc, index, value);
  end
endtask

// Read the control registers the model keeps
task automatic check_status();
  bit [7:0] data[$];
  i2c_read(`AA_ADDR_STATUS, 1, data);
  i2c_read(`AA_ADDR_MISALIGN, LINKS, data);
  i2c_read(`AA_ADDR_LINK_ERR_STICKY, 2, data);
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
  payload_mode = PAY_SHOWER;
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
  read_counter(`AA_CNT_UNARMED, test_crossings);
  read_counter(`AA_CNT_REFUSED, test_crossings);
endtask

task automatic test_resets();
  bit [7:0] data[$];
  payload_mode = PAY_SHOWER;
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
  string csv = "build/top/accuracy.csv";
  int status;
  void'($value$plusargs("clusters=%d", target));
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

task automatic test_campaign();
  int crossings = 3000;
  int value;
  bit [7:0] data[$];
  void'($value$plusargs("crossings=%d", crossings));
  payload_mode = PAY_SHOWER;
  bc0_every = 50;
  wait_locked();
  run_crossings(12);
  i2c_write_byte(`AA_ADDR_CLEAR, 1);
  run_crossings(2);
  upset_copies = aa_tb_upset_scan();
  $display("[%0d] %0d register copies and %0d glitch points found", cyc, upset_copies,
           aa_tb_inject_pkg::glitch_points);
  if (upset_copies == 0) tb_error("no register copies found for upsets");
  if (aa_tb_inject_pkg::glitch_points == 0) tb_error("no glitch points in the output path");
  for (int k = 0; k < crossings; k++) begin
    int upset_cycle = $urandom_range(XC - 1);
    int glitch_cycle = $urandom_range(XC - 1);
    for (int step = 0; step < XC; step++) begin
      @(posedge clk);
      #900;
      if (step == upset_cycle) inject_upset();
      if (step == glitch_cycle) inject_glitch();
    end
    if ((k + 1) % 10000 == 0) $display("[%0d] %0d of %0d crossings, %0d mismatches", cyc, k + 1, crossings, mismatches);
  end
  $display("[%0d] %0d copy upsets (%0d in the banks), %0d synchronizer upsets, %0d glitches", cyc,
           upsets_copy, upsets_copy_wts, upsets_sync, glitches);
  run_crossings(12);
  i2c_check_reads = 0;
  read_counter(`AA_CNT_UPSET_WTS, value);
  $display("[%0d] CNT_UPSET_WTS %0d", cyc, value);
  if (value < upsets_copy_wts || value > upsets_copy_wts + upsets_sync) tb_error("CNT_UPSET_WTS out of range");
  begin
    int reg_count;
    int ctl_count;
    longint others = upsets_copy - upsets_copy_wts;
    read_counter(`AA_CNT_UPSET_REG, reg_count);
    read_counter(`AA_CNT_UPSET_CTL, ctl_count);
    $display("[%0d] CNT_UPSET_REG %0d, CNT_UPSET_CTL %0d", cyc, reg_count, ctl_count);
    if (reg_count + ctl_count < others || reg_count + ctl_count > others + 2 * upsets_sync) begin
      tb_error("CNT_UPSET_REG plus CNT_UPSET_CTL out of range");
    end
  end
  i2c_check_reads = 1;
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
    "campaign": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// Let the last crossings leave, then report
task automatic finish_test();
  wait_crossings(11);
  check_drained();
  score_summary();
  $display("[%0d] I2C bytes %0d, refused %0d, errors %0d", cyc, i2c_bytes, i2c_refused, errors);
  if (errors == 0 && checked > 0) begin
    $display("PASS %s", test_name);
    $finish;
  end else begin
    if (checked == 0) $display("ERROR no output slot was checked");
    $display("FAIL %s", test_name);
    $fatal(1, "test failed");
  end
endtask
