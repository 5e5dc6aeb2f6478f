// Output monitor and scoreboard

bit [127:0] expected_words[longint];
longint expected_crossing[longint];
bit [239:0] slot_features[longint];
int slot_raw[longint];
int slot_valid[longint];
int slot_word[longint];
int slot_mean[longint];

longint checked;
longint mismatches;
longint corrupted_words;
longint fill_slots;
longint clusters_expected;
longint full_crossings;
longint valid_crossings;
longint csv_lines;
bit outputs_started;
longint late_valid_cycle;
bit [127:0] last_data;
int csv_file;
int csv_eshift;
bit csv_position;

// Port values the model expects in the current cycle, for the check at the edge
bit edge_check;
bit port_known;
bit port_expect_valid;
bit [127:0] port_expect_data;
longint port_slot_cycle = -1;
longint edge_samples;
longint edge_errors;

function automatic void score_init();
  checked = 0;
  mismatches = 0;
  corrupted_words = 0;
  fill_slots = 0;
  clusters_expected = 0;
  full_crossings = 0;
  valid_crossings = 0;
  csv_lines = 0;
  csv_file = 0;
  csv_eshift = 0;
  csv_position = 0;
  edge_check = $test$plusargs("edge_check");
  edge_samples = 0;
  edge_errors = 0;
  score_reset();
endfunction

// Forget everything in flight
function automatic void score_reset();
  expected_words.delete();
  expected_crossing.delete();
  slot_features.delete();
  slot_raw.delete();
  slot_valid.delete();
  slot_word.delete();
  slot_mean.delete();
  outputs_started = 0;
  late_valid_cycle = -1;
  port_known = 0;
  port_expect_data = '0;
endfunction

// Crossings of the old phase never leave after a phase-moving relock, except
// that a relock in old phase 13 still sends the output due at the old phase 0,
// in the cycle after the relock strobe
function automatic void score_relock(longint relock_cycle, int old_phase);
  longint late[$];
  int flushed = 0;
  longint kept = (old_phase == XC - 1) ? relock_cycle + 1 : relock_cycle;
  late_valid_cycle = (old_phase == XC - 1) ? relock_cycle + 1 : -1;

  // Collect the keys first, because deleting while stepping loses the iterator
  foreach (expected_words[key]) if (key > kept) late.push_back(key);
  foreach (late[k]) begin
    expected_words.delete(late[k]);
    expected_crossing.delete(late[k]);
    flushed++;
  end
  $display("[%0d] relock at phase %0d flushes %0d crossings in flight%s", relock_cycle, old_phase, flushed,
           (late_valid_cycle > 0) ? ", the output due next cycle still leaves" : "");
endfunction

// Record the model's words of a crossing and, when asked, its slots
function automatic void expect_crossing(longint due, longint index, bit [127:0] words);
  expected_words[due] = words;
  expected_crossing[due] = index;
  if (collect_slots) begin
    for (int slot = 0; slot < 3; slot++) begin
      bit [239:0] features;
      int raw;
      int corr;
      int quality;
      int valid;
      int word;
      aa_model_slot_info(model, slot, features, raw, corr, quality, valid, word);
      slot_features[4*due+slot] = features;
      slot_raw[4*due+slot] = raw;
      slot_valid[4*due+slot] = valid;
      slot_word[4*due+slot] = word;
      if (csv_position) begin
        int ubar, vbar, du, dv, u, v;
        bit pos_sat;
        aa_model_slot_pos(model, slot, ubar, vbar, du, dv, u, v, pos_sat);
        slot_mean[4*due+slot] = (vbar << 16) | ubar;
      end
    end
  end
endfunction

function automatic string words_text(bit [127:0] words);
  return $sformatf("%08h %08h %08h %08h", words[31:0], words[63:32], words[95:64], words[127:96]);
endfunction

// Write one accuracy line per sent cluster
function automatic void write_slots(longint due);
  if (!collect_slots || csv_file == 0 || !slot_valid.exists(4 * due)) return;
  for (int slot = 0; slot < 3; slot++) begin
    int word = slot_word[4*due+slot];
    if (slot_valid[4*due+slot] != 0 && word >= 1 && word <= 3) begin
      bit [127:0] seen = m_data >> (32 * word + 16);
      int eout = int'(seen[15:0]);
      int raw = slot_raw[4*due+slot];
      bit [239:0] features = slot_features[4*due+slot];
      string line;
      line = $sformatf("%0d,%0d,%0d", eout, raw, csv_eshift);
      for (int feature = 0; feature < 24; feature++) begin
        bit signed [9:0] value = features[9:0];
        line = {line, $sformatf(",%0d", value)};
        features = features >> 10;
      end

      // Add the means and the sent centroid when asked
      if (csv_position) begin
        bit [31:0] sent = m_data[32*word+:32];
        line = {line, $sformatf(",%0d,%0d,%0d,%0d", slot_mean[4*due+slot] & 16'hFFFF, slot_mean[4*due+slot] >> 16,
                                sent[15:10], sent[9:4])};
      end
      $fdisplay(csv_file, "%s", line);
      csv_lines++;
    end
  end
  for (int slot = 0; slot < 3; slot++) begin
    slot_features.delete(4 * due + slot);
    slot_raw.delete(4 * due + slot);
    slot_valid.delete(4 * due + slot);
    slot_word.delete(4 * due + slot);
    slot_mean.delete(4 * due + slot);
  end
endfunction

// Compare one output slot
function automatic void check_words(longint index, bit [127:0] expected);
  checked++;
  if (expected[`AA_HDR_VALID]) begin
    valid_crossings++;
    clusters_expected += expected[`AA_HDR_NCLUS_LSB+:2];
    if (expected[`AA_HDR_NCLUS_LSB+:2] == 2'd3) full_crossings++;
  end
  if (m_data !== expected) begin
    for (int word = 0; word < 4; word++) begin
      if (m_data[32*word+:32] !== expected[32*word+:32]) corrupted_words++;
    end
    mismatches++;
    if (first_error_note == "") begin
      first_error_note = $sformatf("[%0d] crossing %0d expected %s seen %s", cyc, index, words_text(expected),
                                   words_text(m_data));
    end
    if (mismatches <= 10) begin
      $display("[%0d] MISMATCH crossing %0d", cyc, index);
      $display("  expected %s", words_text(expected));
      $display("  seen     %s", words_text(m_data));
    end
    errors++;
  end
endfunction

// Check the outputs of the current cycle
task automatic monitor_cycle();
  bit in_reset = rst || (cyc <= reset_fall + 1);
  bit expect_valid;
  if (cyc >= reset_rise && cyc <= reset_rise + 3) begin
    last_data = m_data;
    port_known = 0;
    return;
  end
  expect_valid = tb_locked && !in_reset && cyc > grid_origin && ((cyc - grid_origin) % XC == 0);
  if (tb_locked && !in_reset && cyc == late_valid_cycle) expect_valid = 1;
  port_known = 1;
  port_expect_valid = expect_valid;
  if (m_valid !== expect_valid) begin
    tb_error($sformatf("m_valid is %0b, expected %0b (phase %0d)", m_valid, expect_valid,
                       tb_locked ? (cyc - grid_origin) % XC : -1));
  end
  if (expect_valid) begin
    outputs_started = 1;
    if (expected_words.exists(cyc)) begin
      port_expect_data = expected_words[cyc];
      port_slot_cycle = cyc;
      check_words(expected_crossing[cyc], expected_words[cyc]);
      write_slots(cyc);
      expected_words.delete(cyc);
      expected_crossing.delete(cyc);
    end else if (cyc - fill_origin < LATENCY) begin
      port_expect_data = '0;
      fill_slots++;
      check_words(-1, '0);
    end else begin
      port_known = 0;
      tb_error("an output slot has no crossing from the model");
    end
  end else if (!outputs_started) begin
    port_expect_data = '0;
    if (m_data !== '0) tb_error($sformatf("m_data not zero before the first output: %s", words_text(m_data)));
  end else if (m_data !== last_data) begin
    tb_error("m_data changed without m_valid");
  end
  if (in_reset && cyc > reset_rise + 3 && i2c_sda_oe) tb_error("i2c_sda_oe asserted in reset");
  last_data = m_data;
endtask

// Compare the port with the model just before the edge that ends the cycle,
// where a receiver samples it. A flip inside the cycle can change the port
// vote after the check above.
function automatic void check_port_at_edge();
  int phase = tb_locked ? int'((cyc - grid_origin) % XC) : -1;
  edge_samples++;
  if (m_valid !== port_expect_valid) begin
    edge_errors++;
    tb_error($sformatf("m_valid at the edge ending cycle %0d (phase %0d) is %0b, expected %0b", cyc, phase,
                       m_valid, port_expect_valid));
  end
  if (m_data !== port_expect_data) begin
    edge_errors++;
    tb_error($sformatf("m_data at the edge ending cycle %0d (phase %0d) is %s, expected %s", cyc, phase,
                       words_text(m_data), words_text(port_expect_data)));
  end
endfunction

// Every crossing whose slot has passed must have been checked
function automatic void check_drained();
  longint due;
  if (expected_words.first(due) && due < cyc) begin
    tb_error($sformatf("crossing %0d due at cycle %0d never left", expected_crossing[due], due));
  end
endfunction

// Print the tallies
function automatic void score_summary();
  $display("[%0d] crossings sent %0d, slots checked %0d, fill slots %0d, valid crossings %0d",
           cyc, crossings_sent, checked, fill_slots, valid_crossings);
  $display("[%0d] clusters %0d, crossings with three clusters %0d, mismatches %0d in %0d words",
           cyc, clusters_expected, full_crossings, mismatches, corrupted_words);
  if (edge_check) $display("[%0d] port sampled at %0d edges, %0d wrong", cyc, edge_samples, edge_errors);
endfunction

// Check the swap events ahead of the slot, which the monitor retires, and the
// bank readers. The stimulus process calls this right after it drives the cycle.
`ifndef AA_TB_GATE
task automatic check_cycle();
  swap_check_cycle();
  monitor_cycle();
  if (reader_check && !rst && tb_locked) reader_cycle(dut.u_wts.u_swap.reader_bank);
endtask
`else
initial begin
  forever begin
    @(posedge clk);
    #3;
    monitor_cycle();
  end
end
`endif

// Sample the port 2 ps before the next edge
initial begin
  forever begin
    wait (edge_check);
    wait_edge_offset(2 * HALF_PERIOD - 2);
    if (edge_check && port_known) check_port_at_edge();
  end
end
