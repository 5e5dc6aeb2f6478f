// CRC readback under upsets, resets and mode changes

// Reads of a pass, and its publication in edges after the last read
localparam int CRC_PASS_READS = int'(`AA_OFS_END);
localparam int CRC_PUBLISH_DELAY = 3;

// Gap between two single-copy upsets, so that their correction events never
// reach the OR tree in the same cycle
localparam int CRC_FLIP_GAP = 8;

// Store instances of the bank arrays, in the order of the backdoor layout
localparam int CRC_ARRAYS = 21;
string crc_array_names[CRC_ARRAYS] = '{
    "gain", "thr", "seed_thr", "nbr", "feat_offset", "feat_scale", "feat_shift", "l1_weight", "l1_bias",
    "l1_mult", "l1_shift", "l2_weight", "l2_bias", "l2_mult", "l2_shift", "head_weight", "head_bias",
    "head_mult", "head_shift", "qthr", "eshift"
};

function automatic bit known_crc_upset_test(string name);
  case (name)
    "crc_upset", "crc_double", "crc_midpass_reset", "crc_modes": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic int crc_address(int bank);
  return (bank != 0) ? int'(`AA_ADDR_CRC_B) : int'(`AA_ADDR_CRC_A);
endfunction

// Result and FRESH bit that aa_wts hands to aa_ctl, FRESH in bit 32
function automatic bit [32:0] crc_wire(int bank);
  return (bank != 0) ? {dut.wts_fresh_b, dut.wts_crc_b} : {dut.wts_fresh_a, dut.wts_crc_a};
endfunction

// Changes of the handed results, by bank, each with its edge
longint crc_change_edge[2][$];
bit [32:0] crc_change_value[2][$];
bit [32:0] crc_last[2];
bit crc_watch_on;

task automatic crc_handover_watch();
  for (int bank = 0; bank < 2; bank++) crc_last[bank] = crc_wire(bank);
  while (crc_watch_on) begin
    @(posedge clk);
    #2;
    for (int bank = 0; bank < 2; bank++) begin
      bit [32:0] value = crc_wire(bank);
      if (value !== crc_last[bank]) begin
        crc_change_edge[bank].push_back(cyc);
        crc_change_value[bank].push_back(value);
        $display("[%0d] CRC_%s handed over as %08h, FRESH %0b", cyc, crc_bank_name(bank), value[31:0], value[32]);
        crc_last[bank] = value;
      end
    end
  end
endtask

task automatic crc_watch_start();
  crc_watch_on = 1'b1;
  fork
    crc_handover_watch();
  join_none
  #0;
endtask

// Changes of a bank's result after an edge
function automatic int crc_changes_after(int bank, longint after, output longint edges[$]);
  edges.delete();
  foreach (crc_change_edge[bank][k]) begin
    if (crc_change_edge[bank][k] > after) edges.push_back(crc_change_edge[bank][k]);
  end
  return edges.size();
endfunction

// Publication edge L + 3 of the next pass over a bank that starts after an
// edge, with no I2C bank byte in between, -1 while the walker is in reset
function automatic longint crc_next_publish(int bank, longint after, output longint first);
  longint last;
  aa_model_crc_next_pass(model, bank, after, first, last);
  return (last < 0) ? -1 : last + CRC_PUBLISH_DELAY;
endfunction

// Next publication of a bank at least a few edges ahead, the pass under way
// included
function automatic longint crc_coming_publish(int bank);
  longint first;
  longint due = crc_next_publish(bank, cyc - 3 * CRC_PASS_READS, first);
  while (due >= 0 && due <= cyc + 10) due = crc_next_publish(bank, first, first);
  return due;
endfunction

// Read a CRC register low byte first, every byte compared with the model
task automatic crc_read(int bank, output bit [31:0] crc, output bit fresh);
  bit [7:0] data[$];
  i2c_read(crc_address(bank), `AA_CRC_BYTES, data);
  if (data.size() != `AA_CRC_BYTES) begin
    tb_error($sformatf("CRC_%s read returned %0d bytes", crc_bank_name(bank), data.size()));
    crc = '0;
    fresh = 1'b0;
    return;
  end
  crc = {data[3], data[2], data[1], data[0]};
  fresh = data[4][0];
  if (data[4][7:1] != 0) tb_error($sformatf("CRC_%s byte 4 reads %02h", crc_bank_name(bank), data[4]));
  $display("[%0d] read CRC_%s %08h, FRESH %0b", cyc, crc_bank_name(bank), crc, fresh);
endtask

// Read a CRC register and expect the model's CRC of the bank's image, fresh
task automatic crc_expect_image(int bank, string when);
  bit [31:0] crc;
  bit fresh;
  int image = aa_model_crc_image(model, bank);
  crc_read(bank, crc, fresh);
  if (!fresh || crc != 32'(image)) begin
    tb_error($sformatf("%s: CRC_%s reads %08h with FRESH %0b, model image CRC %08h", when, crc_bank_name(bank), crc,
                       fresh, image));
  end
endtask

// Wait until both banks have published a pass that began after now
task automatic crc_settle(string when);
  longint first;
  longint due_a = crc_next_publish(0, cyc, first);
  longint due_b = crc_next_publish(1, cyc, first);
  longint due = (due_a > due_b) ? due_a : due_b;
  $display("[%0d] %s: waiting for the passes that publish at edges %0d (A) and %0d (B)", cyc, when, due_a, due_b);
  if (due < 0) begin
    tb_error($sformatf("%s: the model has no next pass", when));
    return;
  end
  at_cycle(due + 2);
endtask

// Scanned copies whose path starts with a prefix
function automatic void crc_copies(string prefix, output int found[$]);
  found.delete();
  for (int index = 0; index < upset_targets; index++) begin
    if (target_is_copy[index] && path_starts(aa_tb_upset_path(index), prefix)) found.push_back(index);
  end
endfunction

function automatic int crc_target(string path);
  for (int index = 0; index < upset_targets; index++) begin
    if (aa_tb_upset_path(index) == path) return index;
  end
  tb_error($sformatf("no control register %s in the upset scan", path));
  return -1;
endfunction

// Flip one copy in the middle of a cycle and owe its correction event
longint crc_flips;

task automatic crc_flip_at(longint at, int index, int element, int bit_index);
  if (cyc > at) tb_error($sformatf("flip of %s due at edge %0d came late", aa_tb_upset_path(index), at));
  else at_cycle(at);
  #898;
  flip_target(index, element, bit_index);
  owe_events(flip_t'{index, element, bit_index});
  crc_flips++;
endtask

task automatic crc_flip_random(longint at, int index);
  /*verilator no_inline_task*/
  crc_flip_at(at, index, $urandom_range(aa_tb_upset_depth(index) - 1), $urandom_range(aa_tb_upset_width(index) - 1));
endtask

// Read both CRC registers over and over while the flag is set
bit crc_reader_on;
bit crc_reader_idle = 1'b1;
longint crc_reader_reads;

task automatic crc_reader();
  crc_reader_idle = 1'b0;
  while (crc_reader_on) begin
    for (int bank = 0; bank < 2; bank++) crc_expect_image(bank, "read under upsets");
    crc_reader_reads += 2;
  end
  crc_reader_idle = 1'b1;
endtask

task automatic crc_reader_stop();
  crc_reader_on = 1'b0;
  wait (crc_reader_idle);
endtask

// Single upsets in bank copies, walker registers and CRC snapshots
task automatic test_crc_upset();
  int bank_copies[$];
  int walker_copies[$];
  int snapshot_copies[$];
  int bank_flips = 32;
  void'($value$plusargs("bank_flips=%d", bank_flips));
  payload_mode = PAY_SHOWER;
  preload_banks("random_s1", "random_s2");
  wait_locked();
  run_crossings(12);
  if (!upset_load()) return;
  crc_copies("u_wts.u_store.", bank_copies);
  crc_copies("u_wts.u_crc.", walker_copies);
  crc_copies("u_ctl.u_regs.u_crc_snap_", snapshot_copies);
  $display("[%0d] %0d bank copies, %0d walker copies, %0d snapshot copies in the scan", cyc, bank_copies.size(),
           walker_copies.size(), snapshot_copies.size());
  if (bank_copies.size() == 0 || walker_copies.size() == 0 || snapshot_copies.size() != 6) begin
    tb_error("the upset scan lacks bank copies, walker copies or the six snapshot copies");
    return;
  end
  reach_check(0);
  crc_watch_start();

  // Let the passes over the loaded banks publish
  crc_settle("after the load");
  for (int bank = 0; bank < 2; bank++) crc_expect_image(bank, "loaded");
  i2c_write_byte(`AA_ADDR_CLEAR, 1);
  run_crossings(1);
  owed_low = '{0, 0, 0};
  owed_high = '{0, 0, 0};
  crc_flips = 0;

  // Flip random bits of random bank copies while both registers are read
  crc_reader_on = 1'b1;
  fork
    crc_reader();
  join_none
  $display("[%0d] %0d upsets in bank copies of both banks", cyc, bank_flips);
  for (int k = 0; k < bank_flips; k++) begin
    crc_flip_random(cyc + CRC_FLIP_GAP + $urandom_range(400), bank_copies[$urandom_range(bank_copies.size() - 1)]);
  end

  // Flip every walker copy once at a random cycle of a pass
  $display("[%0d] upsets in the %0d walker copies during passes", cyc, walker_copies.size());
  walker_copies.shuffle();
  foreach (walker_copies[k]) crc_flip_random(cyc + CRC_FLIP_GAP + $urandom_range(600), walker_copies[k]);
  crc_reader_stop();

  // Flip every walker and snapshot copy around a publication, three copies
  // per publication at four-edge steps from up to seven edges before it
  begin
    int around[$];
    around = {walker_copies, snapshot_copies};
    around.shuffle();
    $display("[%0d] upsets in %0d walker and snapshot copies around publications", cyc, around.size());
    for (int k = 0; k < around.size(); k += 3) begin
      longint due_a = crc_coming_publish(0);
      longint due_b = crc_coming_publish(1);
      longint due = (due_a < due_b) ? due_a : due_b;
      int start = -1 - $urandom_range(6);
      $display("[%0d] publication of CRC_%s at edge %0d, upsets from %0d edges off", cyc,
               crc_bank_name(due_a < due_b ? 0 : 1), due, start);
      for (int step = 0; step < 3 && k + step < around.size(); step++) begin
        crc_flip_random(due + start + 4 * step, around[k+step]);
      end
    end
  end

  // Flip the three copies of each snapshot while its register is read, one
  // after each of bytes 0, 1 and 2
  $display("[%0d] upsets in the snapshot copies during reads", cyc);
  for (int bank = 0; bank < 2; bank++) begin
    longint bytes_before = i2c_bytes;
    int copies[$];
    crc_copies((bank != 0) ? "u_ctl.u_regs.u_crc_snap_b." : "u_ctl.u_regs.u_crc_snap_a.", copies);
    crc_reader_idle = 1'b0;
    fork
      begin
        crc_expect_image(bank, "read with snapshot upsets");
        crc_reader_idle = 1'b1;
      end
    join_none
    copies.shuffle();
    foreach (copies[k]) begin
      wait (i2c_bytes > bytes_before + k);
      crc_flip_random(cyc + 1 + $urandom_range(2 * I2C_HALF), copies[k]);
    end
    wait (crc_reader_idle);
  end

  // Let the last events reach the counters and compare them exactly
  run_crossings(2);
  $display("[%0d] %0d upsets, %0d CRC reads under them", cyc, crc_flips, crc_reader_reads);
  check_upset_counts("crc upsets", int'(crc_flips), owed_low, owed_high);
  for (int bank = 0; bank < 2; bank++) crc_expect_image(bank, "after the upsets");
  crc_watch_on = 1'b0;
endtask

// Two copies of one bank bit flipped in each bank in turn, each while the
// walker passes over the other bank
task automatic test_crc_double();
  int loaded[2];
  int active = 0;
  payload_mode = PAY_SHOWER;
  preload_banks("random_s1", "random_s2");
  wait_locked();
  run_crossings(12);
  if (!upset_load()) return;
  crc_watch_start();
  crc_settle("after the load");
  for (int bank = 0; bank < 2; bank++) begin
    loaded[bank] = aa_model_crc_image(model, bank);
    crc_expect_image(bank, "loaded");
  end
  i2c_write_byte(`AA_ADDR_CLEAR, 1);
  run_crossings(1);
  owed_low = '{0, 0, 0};
  owed_high = '{0, 0, 0};

  for (int round = 0; round < 2; round++) begin
    int bank = 1 - active;
    int array = $urandom_range(CRC_ARRAYS - 1);
    int width = dut.u_wts.u_backdoor.LAYOUT[array].width;
    int index = $urandom_range(dut.u_wts.u_backdoor.LAYOUT[array].count - 1);
    int bit_index = $urandom_range(width - 1);
    int offset = dut.u_wts.u_backdoor.LAYOUT[array].base + dut.u_wts.u_backdoor.LAYOUT[array].stride * index +
                 bit_index / 8;
    int address = ((bank != 0) ? `AA_BANK_B_BASE : `AA_BANK_A_BASE) + offset;
    int copies[3] = '{0, 1, 2};
    int targets[2];
    bit [7:0] data[$];
    bit [7:0] original;
    bit [31:0] crc;
    bit fresh;
    int corrupted;
    longint first;
    longint due;
    longint flip_edge;
    longint edges[$];

    // Read the byte over I2C, compared with the model
    i2c_read(address, 1, data);
    original = data[0];
    copies.shuffle();
    for (int k = 0; k < 2; k++) begin
      targets[k] = crc_target($sformatf("u_wts.u_store.u_%s.u_bank_%s.u_copy%0d.value_reg", crc_array_names[array],
                                        bank ? "b" : "a", copies[k]));
    end
    if (targets[0] < 0 || targets[1] < 0) return;

    // Flip just after the pass over the bank publishes, so that the walker is
    // over the other bank and no read of this bank meets the change
    due = crc_next_publish(bank, cyc, first);
    flip_edge = due + 10;
    $display("[%0d] bank %s offset %04h bit %0d (%s[%0d] bit %0d), copies %0d and %0d flipped at edge %0d", cyc,
             crc_bank_name(bank), offset, bit_index % 8, crc_array_names[array], index, bit_index, copies[0],
             copies[1], flip_edge);
    // Hold the store's vote properties off for the next edge. The two copies
    // are written between edges and the simulator forms their vote again only
    // after that edge, so the vote sampled there is the old one, which a single
    // upset never shows.
    at_cycle(flip_edge);
    #898;
    $assertoff(0, dut.u_wts.u_store);
    flip_target(targets[0], 0, width * index + bit_index);
    flip_target(targets[1], 0, width * index + bit_index);
    fork
      begin
        at_cycle(flip_edge + 2);
        $asserton(0, dut.u_wts.u_store);
      end
    join_none

    // The third copy disagrees for one cycle, one event
    owed_low[GROUP_WTS]++;
    owed_high[GROUP_WTS]++;

    // Tell the model of the new voted byte at the edge that starts this cycle
    model_edge(cyc);
    aa_model_backdoor_write(model, address, int'(original ^ (8'd1 << (bit_index % 8))));
    corrupted = aa_model_crc_image(model, bank);
    $display("[%0d] image CRC of bank %s loaded %08h, corrupted %08h", cyc, crc_bank_name(bank), loaded[bank],
             corrupted);
    if (corrupted == loaded[bank]) tb_error("the model's CRC did not change with the image");

    // The byte reads back changed, and the next pass publishes the corrupted image
    i2c_read(address, 1, data);
    if (data[0] != (original ^ (8'd1 << (bit_index % 8)))) begin
      tb_error($sformatf("bank byte %04h reads %02h after the flip of bit %0d of %02h", address, data[0],
                         bit_index % 8, original));
    end
    due = crc_next_publish(bank, cyc, first);
    at_cycle(due + 2);
    crc_read(bank, crc, fresh);
    if (!fresh || crc != 32'(corrupted) || crc == 32'(loaded[bank])) begin
      tb_error($sformatf("CRC_%s reads %08h with FRESH %0b, corrupted image %08h, loaded image %08h",
                         crc_bank_name(bank), crc, fresh, corrupted, loaded[bank]));
    end
    void'(crc_changes_after(bank, flip_edge, edges));
    if (edges.size() == 0 || crc_change_value[bank][$][31:0] != 32'(corrupted)) begin
      tb_error($sformatf("CRC_%s was not handed over with the corrupted image's CRC", crc_bank_name(bank)));
    end
    crc_read(1 - bank, crc, fresh);

    // Swap, so that the other bank is inactive in the next round
    armed_swap();
    active = 1 - active;
  end
  run_crossings(2);
  check_upset_counts("double upsets", 4, owed_low, owed_high);
  crc_watch_on = 1'b0;
endtask

// Check the handed results from the first cycle after reset on: zero until
// the first publications, which come at the predicted edges
task automatic crc_after_reset(int case_number, longint first, longint due[2]);
  longint edges[$];
  for (int bank = 0; bank < 2; bank++) begin
    at_cycle(due[bank] + 2);
    if (crc_changes_after(bank, first - 1, edges) == 0 || edges[0] != due[bank]) begin
      tb_error($sformatf("reset case %0d: CRC_%s first handed over at edge %0d, expected %0d", case_number,
                         crc_bank_name(bank), edges.size() ? edges[0] : -1, due[bank]));
    end else if (crc_change_value[bank][crc_change_value[bank].size()-edges.size()] !==
                 {1'b1, 32'(aa_model_crc_image(model, bank))}) begin
      tb_error($sformatf("reset case %0d: CRC_%s first handed over as %09h", case_number, crc_bank_name(bank),
                         crc_change_value[bank][crc_change_value[bank].size()-edges.size()]));
    end else begin
      $display("[%0d] reset case %0d: CRC_%s first published at edge B1 + %0d", cyc, case_number,
               crc_bank_name(bank), due[bank] - first);
    end
  end
endtask

// One hardware reset in mid-pass with an access in the first cycle after it:
// 0 reads CRC_A, 1 reads a byte of bank A, 2 writes a byte of bank B. The
// access reaches the store only after both first publications.
bit crc_access_done;

task automatic crc_first_access(int access);
  bit [7:0] data[$];
  bit [31:0] crc;
  bit fresh;
  crc_access_done = 1'b0;
  case (access)
    0: crc_read(0, crc, fresh);
    1: i2c_read(`AA_BANK_A_BASE + $urandom_range(`AA_OFS_END - 1), 1, data);
    default: i2c_write_byte(`AA_BANK_B_BASE + `AA_OFS_L1W + $urandom_range(767), $urandom_range(255));
  endcase
  crc_access_done = 1'b1;
endtask

task automatic crc_reset_case(int case_number, int bank, int into_pass, int access);
  /*verilator no_inline_task*/
  longint pass_first;
  longint due[2];
  longint first;
  longint publish = crc_next_publish(bank, cyc + 20, pass_first);
  $display("[%0d] reset case %0d: reset %0d edges into the pass over bank %s that would publish at edge %0d", cyc,
           case_number, into_pass, crc_bank_name(bank), publish);
  at_cycle(pass_first + into_pass);
  start_reset(RESET_SHORTEST);
  first = cyc + RESET_SHORTEST + 2;

  // The first cycle after reset starts at B1, so edge Bk starts cycle B1 + k - 1
  due[0] = first + CRC_FIRST_A - 1;
  due[1] = first + CRC_FIRST_B - 1;

  // Nothing of the cut pass may be handed over after reset
  at_cycle(first);
  if (crc_wire(0) !== '0 || crc_wire(1) !== '0) begin
    tb_error($sformatf("reset case %0d: results %09h and %09h handed over in the first cycle after reset",
                       case_number, crc_wire(0), crc_wire(1)));
  end
  fork
    crc_first_access(access);
  join_none
  crc_predicted_first(case_number, first, due);
  crc_after_reset(case_number, first, due);
  wait (crc_access_done);
  run_crossings(2);
endtask

// The model must restart the walker as the specification does. Its first
// read ends at B3, so the passes begin after B1.
task automatic crc_predicted_first(int case_number, longint first, longint due[2]);
  longint pass_first;
  at_cycle(first + 4);
  for (int bank = 0; bank < 2; bank++) begin
    longint predicted = crc_next_publish(bank, first, pass_first);
    if (predicted != due[bank]) begin
      tb_error($sformatf("reset case %0d: model publishes CRC_%s first at edge %0d, the specification at %0d",
                         case_number, crc_bank_name(bank), predicted, due[bank]));
    end
  end
endtask

task automatic test_crc_midpass_reset();
  longint due[2];
  bit [31:0] crc;
  bit fresh;
  payload_mode = PAY_SHOWER;
  crc_watch_start();
  wait_locked();

  // The first publications after the power-on reset
  due[0] = reset_fall + 1 + CRC_FIRST_A;
  due[1] = reset_fall + 1 + CRC_FIRST_B;
  crc_predicted_first(0, reset_fall + 2, due);
  crc_after_reset(0, reset_fall + 2, due);
  crc_read(1, crc, fresh);

  crc_reset_case(1, 0, 1000 + $urandom_range(400), 0);
  crc_reset_case(2, 1, 1200 + $urandom_range(400), 1);
  crc_reset_case(3, 0, `AA_OFS_END - 3 + $urandom_range(4), 2);
  crc_reset_case(4, 1, $urandom_range(3), 0);
  crc_watch_on = 1'b0;
endtask

// Mode changes in mid-pass. Each is followed by a byte written into the
// inactive bank, which clears its FRESH bit, so that the publication of the
// first pass after the byte shows whether the walker kept its place.
localparam int MODE_SWAP = 0;
localparam int MODE_RESYNC = 1;
localparam int MODE_RELOCK = 2;
localparam int MODE_LINK_RESET = 3;
localparam int MODE_SWAP_RELOCK = 4;
localparam int MODES = 5;

function automatic string crc_mode_name(int mode);
  case (mode)
    MODE_SWAP: return "swap";
    MODE_RESYNC: return "resync at phase 0";
    MODE_RELOCK: return "relock";
    MODE_LINK_RESET: return "link reset";
    default: return "swap with a relock";
  endcase
endfunction

// Write a byte into a bank and check the publication of the first pass that
// the byte does not spoil, at the model's edge
task automatic crc_write_and_publish(string what, int bank);
  longint written;
  longint due[2];
  longint first;
  longint edges[$];
  i2c_write_byte(((bank != 0) ? `AA_BANK_B_BASE : `AA_BANK_A_BASE) + `AA_OFS_L1W + $urandom_range(767),
                 $urandom_range(255));
  written = i2c_last_commit + 2;
  for (int b = 0; b < 2; b++) due[b] = crc_next_publish(b, written + 1, first);
  $display("[%0d] %s: byte into bank %s committed at edge %0d, publications predicted at edges %0d (A) and %0d (B)",
           cyc, what, crc_bank_name(bank), written, due[0], due[1]);
  if (crc_changes_after(bank, written - 1, edges) == 0 || edges[0] != written || crc_last[bank][32]) begin
    tb_error($sformatf("%s: FRESH_%s not cleared at the commit edge %0d of the byte", what, crc_bank_name(bank),
                       written));
  end
  at_cycle(due[bank] + 2);
  if (crc_changes_after(bank, written, edges) != 1 || edges[0] != due[bank]) begin
    tb_error($sformatf("%s: CRC_%s handed over %0d times after the byte, first at edge %0d, expected once at %0d",
                       what, crc_bank_name(bank), edges.size(), edges.size() ? edges[0] : -1, due[bank]));
  end
  if (crc_changes_after(1 - bank, written, edges) != 0) begin
    tb_error($sformatf("%s: CRC_%s changed at edge %0d with no byte into its bank", what, crc_bank_name(1 - bank),
                       edges[0]));
  end
  crc_expect_image(bank, what);
  crc_expect_image(1 - bank, what);
endtask

task automatic test_crc_modes();
  int active = 0;
  int rounds = MODES;
  void'($value$plusargs("mode_rounds=%d", rounds));
  payload_mode = PAY_SHOWER;
  shower_count = 2;
  crc_watch_start();
  wait_locked();
  run_crossings(12);
  crc_write_and_publish("before the mode changes", 1);

  for (int round = 0; round < rounds; round++) begin
    int mode = round % MODES;
    string what = $sformatf("round %0d, %s", round, crc_mode_name(mode));
    longint due_a = crc_coming_publish(0);
    longint due_b = crc_coming_publish(1);
    longint near = (due_a < due_b) ? due_a : due_b;
    longint at = near + 300 + $urandom_range(1800);
    longint commanded;
    longint edges[$];
    if (mode == MODE_SWAP || mode == MODE_SWAP_RELOCK) begin
      i2c_write_byte(`AA_ADDR_CTRL, 1);
      due_a = crc_coming_publish(0);
      due_b = crc_coming_publish(1);
      near = (due_a < due_b) ? due_a : due_b;
      at = near + 300 + $urandom_range(1800);
    end

    // Command the change in the middle of the pass that follows the nearer publication
    $display("[%0d] %s in the pass after the publication at edge %0d, commanded at edge %0d", cyc, what, near, at);
    at_cycle(at);
    case (mode)
      MODE_SWAP, MODE_RESYNC, MODE_LINK_RESET: begin
        queue_crossing(0, '0, fcmd_word(0, mode == MODE_RESYNC, mode == MODE_LINK_RESET, mode == MODE_SWAP), '0);
        wait (directed_q.size() == 0);
      end
      default: begin
        relock_fcmd = fcmd_word(0, 1, 0, mode == MODE_SWAP_RELOCK);
        relock_phase = 1 + $urandom_range(XC - 2);
        wait (relock_phase < 0);
      end
    endcase
    commanded = cyc;
    if (mode == MODE_SWAP || mode == MODE_SWAP_RELOCK) active = 1 - active;

    // Nothing is handed over while the change acts, and the walker keeps its place
    run_crossings(12);
    for (int bank = 0; bank < 2; bank++) begin
      if (crc_changes_after(bank, commanded - 2, edges) != 0) begin
        tb_error($sformatf("%s: CRC_%s or its FRESH bit changed at edge %0d after the command", what,
                           crc_bank_name(bank), edges[0]));
      end
    end
    crc_write_and_publish(what, 1 - active);
  end
  crc_watch_on = 1'b0;
endtask

`AA_TB_TEST(crc_upset, 4000000)
`AA_TB_TEST(crc_double, 4000000)
`AA_TB_TEST(crc_midpass_reset, 4000000)
`AA_TB_TEST(crc_modes, 4000000)
