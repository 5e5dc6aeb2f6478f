// Bank CRC readback tests

localparam int CRC_IMAGE = `AA_OFS_END;
localparam int CRC_PAIR = 2 * CRC_IMAGE;
localparam int CRC_PUBLISH = 3;
localparam int CRC_BOUND = 7617;
localparam int CRC_FIRST_A = 2543;
localparam int CRC_FIRST_B = 5081;
localparam int CRC_CONTROL_FETCH = 34;
localparam int CRC_BANK_FETCH = 35;
localparam int CRC_BANK_COMMIT = 41;

// Bus timing of the controller at its shortest: SCL rises from the call of a
// write, with the pointer bytes, and of a read, with a repeated START before
// the device address for reading. A byte is nine rises of two half periods.
localparam int CRC_BYTE_CYCLES = 18 * I2C_HALF;
localparam int CRC_READ_ACK_RISE = 36;
localparam int CRC_WRITE_EIGHTH_RISE = 34;
localparam longint CRC_WRITE_COMMIT = I2C_HALF * (2 + 2 * CRC_WRITE_EIGHTH_RISE) + 1 + CRC_BANK_COMMIT;
localparam longint CRC_READ_FETCH = I2C_HALF * (3 + 2 * CRC_READ_ACK_RISE) + 1 + CRC_CONTROL_FETCH;

// Bank offsets loaded through the backdoor ahead of the I2C load. A whole
// bank over I2C takes 4.3 million cycles of bus time, far beyond the run time
// of one test.
localparam int CRC_LOAD_SPLIT = `AA_OFS_HR;

// Read edges before a publication that the probe leaves for its upset
localparam int CRC_PROBE_LEAD = 100;

typedef struct {
  bit [31:0] crc;
  bit fresh;
  longint published;
} crc_result_t;

// Edges at which SCL was first sampled high while a timed transfer runs
longint crc_rises[$];
bit crc_watch;
bit crc_scl_high = 1'b1;

// Tallies for the summary
longint crc_model_late;
int crc_probes;
int crc_reads_checked;

// Copies of the layer-one weight array of each bank
int crc_weight_copy[2][$];

always @(posedge clk) begin
  if (crc_watch && i2c_scl === 1'b1 && !crc_scl_high) crc_rises.push_back(cyc + 1);
  crc_scl_high = (i2c_scl === 1'b1);
end

// Model queries

// Move the model to an edge that the bench has reached, then take the call
// that the edge arms with a read of ID, so that no later peek of the bench is
// taken for an I2C byte
function automatic void crc_model_at(longint at_edge);
  if (aa_model_edge(model, at_edge) != 0) begin
    crc_model_late++;
    tb_error($sformatf("model was already past edge %0d", at_edge));
  end
  void'(aa_model_i2c_read(model, `AA_ADDR_ID));
endfunction

function automatic crc_result_t crc_model_result(bit bank);
  crc_result_t result;
  int crc;
  aa_model_crc_result(model, int'(bank), crc, result.fresh, result.published);
  result.crc = crc;
  return result;
endfunction

function automatic string crc_text(crc_result_t result);
  return $sformatf("%08h FRESH %0b", result.crc, result.fresh);
endfunction

function automatic int crc_base(bit bank);
  return bank ? int'(`AA_BANK_B_BASE) : int'(`AA_BANK_A_BASE);
endfunction

function automatic int crc_register(bit bank);
  return bank ? int'(`AA_ADDR_CRC_B) : int'(`AA_ADDR_CRC_A);
endfunction

function automatic string crc_bank_name(bit bank);
  return bank ? "B" : "A";
endfunction

// Independent CRC

// Mask of the bits that a bank byte reads back, from the byte-mask table of
// the specification
function automatic bit [7:0] crc_mask(int offset);
  int k;
  if (offset < 'h060) return offset[0] ? 8'h0F : 8'hFF;
  if (offset < 'h0F3) return ((offset - 'h060) % 3 == 2) ? 8'h03 : 8'hFF;
  if (offset < 'h100) return 8'h00;
  if (offset < 'h220) return 8'hFF;
  if (offset < 'h298) begin
    k = (offset - 'h220) % 5;
    return (k == 3) ? 8'h0F : (k == 4) ? 8'h1F : 8'hFF;
  end
  if (offset < 'h300) return 8'h00;
  if (offset < 'h600) return 8'hFF;
  if (offset < 'h6A0) begin
    k = (offset - 'h600) % 5;
    return (k == 3) ? 8'h0F : (k == 4) ? 8'h1F : 8'hFF;
  end
  if (offset < 'h700) return 8'h00;
  if (offset < 'h900) return 8'hFF;
  if (offset < 'h950) begin
    k = (offset - 'h900) % 5;
    return (k == 3) ? 8'h0F : (k == 4) ? 8'h1F : 8'hFF;
  end
  if (offset < 'h980) return 8'h00;
  if (offset < 'h9A0) return 8'hFF;
  if (offset < 'h9AA) begin
    k = (offset - 'h9A0) % 5;
    return (k == 3) ? 8'h0F : (k == 4) ? 8'h1F : 8'hFF;
  end
  if (offset == 'h9B0) return 8'hFF;
  if (offset == 'h9B1) return 8'h03;
  if (offset == 'h9B2) return 8'h0F;
  if (offset < 'h9C0) return 8'h00;
  if (offset < 'h9E0) return 8'hFF;
  if (offset < 'h9EA) begin
    k = (offset - 'h9E0) % 5;
    return (k == 3) ? 8'h0F : (k == 4) ? 8'h1F : 8'hFF;
  end
  return 8'h00;
endfunction

// Reflected CRC-32 with all-ones start and final complement
function automatic bit [31:0] crc32(bit [7:0] image[CRC_IMAGE]);
  bit [31:0] acc = 32'hFFFF_FFFF;
  foreach (image[offset]) begin
    acc ^= 32'(image[offset]);
    for (int k = 0; k < 8; k++) acc = (acc >> 1) ^ (acc[0] ? `AA_CRC_POLY : 32'h0);
  end
  return ~acc;
endfunction

// Image of a bank as the model reads it back, by peeks at its bytes
function automatic void crc_model_image(bit bank, output bit [7:0] image[CRC_IMAGE]);
  for (int offset = 0; offset < CRC_IMAGE; offset++) begin
    image[offset] = 8'(aa_model_i2c_read(model, crc_base(bank) + offset));
  end
endfunction

// Compare the model's CRC of a bank image with this bench's own CRC of it
function automatic void crc_check_image(bit bank, bit [31:0] own, string what);
  bit [31:0] model_crc = 32'(aa_model_crc_image(model, int'(bank)));
  $display("[%0d] bank %s %s: CRC %08h by the bench, %08h by the model", cyc, crc_bank_name(bank), what, own,
           model_crc);
  if (own !== model_crc) tb_error($sformatf("bank %s %s: CRC %08h by the bench, model %08h", crc_bank_name(bank),
                                            what, own, model_crc));
endfunction

// Form the readback image of a weight set written over the given image
function automatic void crc_file_image(ref bit [7:0] image[CRC_IMAGE]);
  int offset;
  if (!bank_image.first(offset)) return;
  do begin
    if (offset < CRC_IMAGE) image[offset] = bank_image[offset] & crc_mask(offset);
  end while (bank_image.next(offset));
endfunction

// Timed transfers

// Read from a register with the fetch of the first byte ending at a given
// edge, and return the edge that the pins showed
task automatic crc_read_at(int addr, int count, longint fetch, output bit [7:0] data[$], output longint seen);
  longint start = fetch - CRC_READ_FETCH;
  if (start < cyc) begin
    tb_error($sformatf("read of %04h planned to fetch at edge %0d is %0d cycles late", addr, fetch, cyc - start));
  end
  wait_cycle(start);
  crc_rises.delete();
  crc_watch = 1'b1;
  i2c_read(addr, count, data);
  crc_watch = 1'b0;
  seen = (crc_rises.size() > CRC_READ_ACK_RISE) ? crc_rises[CRC_READ_ACK_RISE] + CRC_CONTROL_FETCH : -1;
  if (seen != fetch) tb_error($sformatf("read of %04h fetched at edge %0d, planned %0d", addr, seen, fetch));
endtask

// Store-cycle edges of the bank bytes of the last timed read
function automatic void crc_read_store_edges(int count, ref longint edges[$]);
  for (int k = 0; k < count; k++) begin
    int rise = CRC_READ_ACK_RISE + 9 * k;
    if (rise < crc_rises.size()) edges.push_back(crc_rises[rise] + CRC_BANK_FETCH);
    else tb_error($sformatf("no SCL rise for read byte %0d", k));
  end
endfunction

// Write one bank byte so that it commits at a given edge
task automatic crc_write_at(int addr, bit [7:0] value, longint commit, output bit acknowledged);
  longint start = commit - CRC_WRITE_COMMIT;
  longint refused_before;
  if (start < cyc) begin
    tb_error($sformatf("write of %04h planned to commit at edge %0d is %0d cycles late", addr, commit, cyc - start));
  end
  wait_cycle(start);
  refused_before = i2c_refused;
  i2c_write_byte(addr, value);
  acknowledged = (i2c_refused == refused_before);
  if (i2c_last_commit + 2 != commit) begin
    tb_error($sformatf("write of %04h committed at edge %0d, planned %0d", addr, i2c_last_commit + 2, commit));
  end
endtask

// Read a whole CRC register and compare it with a result
task automatic crc_read_expect(bit bank, crc_result_t expected, string what);
  bit [7:0] data[$];
  i2c_read(crc_register(bank), `AA_CRC_BYTES, data);
  crc_compare(bank, data, 0, expected, what);
endtask

function automatic void crc_compare(bit bank, bit [7:0] data[$], int first, crc_result_t expected, string what);
  logic [39:0] seen = 'x;
  bit [39:0] wanted = {7'b0, expected.fresh, expected.crc};
  if (data.size() >= first + `AA_CRC_BYTES) begin
    for (int k = 0; k < `AA_CRC_BYTES; k++) seen[8*k+:8] = data[first+k];
  end
  crc_reads_checked++;
  $display("[%0d] CRC_%s %s: read %08h FRESH byte %02h, expected %s", cyc, crc_bank_name(bank), what, seen[31:0],
           seen[39:32], crc_text(expected));
  if (seen !== wanted) tb_error($sformatf("CRC_%s %s: read %010h, expected %010h", crc_bank_name(bank), what, seen,
                                          wanted));
endfunction

// Bank changes outside I2C

// Find the three copies of the layer-one weight array of both banks
task automatic crc_find_copies();
  /*verilator no_inline_task*/
  if (crc_weight_copy[0].size() == 3 && crc_weight_copy[1].size() == 3) return;
  crc_weight_copy[0].delete();
  crc_weight_copy[1].delete();
  if (!upset_load()) return;
  for (int index = 0; index < upset_targets; index++) begin
    string path = aa_tb_upset_path(index);
    if (aa_tb_upset_width(index) != `AA_L1_N * `AA_L1_IN * `AA_WGT_W || aa_tb_upset_depth(index) != 1 ||
        !path_has(path, ".value_reg")) begin
      continue;
    end
    if (path_has(path, "u_wts.u_store.u_l1_weight.u_bank_a.")) crc_weight_copy[0].push_back(index);
    if (path_has(path, "u_wts.u_store.u_l1_weight.u_bank_b.")) crc_weight_copy[1].push_back(index);
  end
  for (int bank = 0; bank < 2; bank++) begin
    if (crc_weight_copy[bank].size() != 3) begin
      tb_error($sformatf("found %0d copies of the bank-%s weight array, expected 3", crc_weight_copy[bank].size(),
                         crc_bank_name(bank)));
    end
  end
endtask

// Force one bit of a weight in two of its three copies from the middle of
// the cycle before an edge through that edge, which changes the voted byte
// for every read from that edge on, as two upsets of one bit would. The
// copies are forced rather than flipped through the upset scan, because the
// vote must follow them before the edge.
localparam int CRC_WEIGHT_BITS = `AA_L1_N * `AA_L1_IN * `AA_WGT_W;
logic [CRC_WEIGHT_BITS-1:0] crc_forced;

task automatic crc_double_upset(bit bank, int weight, int position, longint at_edge);
  int addr = crc_base(bank) + int'(`AA_OFS_L1W) + weight;
  bit [7:0] value;
  while (cyc < at_edge - 1) begin
    @(posedge clk);
    #(HALF_PERIOD);
  end
  if (cyc != at_edge - 1) tb_error($sformatf("double upset planned before edge %0d is late", at_edge));
  if (bank) begin
    crc_forced = dut.u_wts.u_store.u_l1_weight.u_bank_b.u_copy0.value_reg;
    crc_forced[`AA_WGT_W*weight+position] = ~crc_forced[`AA_WGT_W*weight+position];
    force dut.u_wts.u_store.u_l1_weight.u_bank_b.u_copy0.value_reg = crc_forced;
    force dut.u_wts.u_store.u_l1_weight.u_bank_b.u_copy1.value_reg = crc_forced;
  end else begin
    crc_forced = dut.u_wts.u_store.u_l1_weight.u_bank_a.u_copy0.value_reg;
    crc_forced[`AA_WGT_W*weight+position] = ~crc_forced[`AA_WGT_W*weight+position];
    force dut.u_wts.u_store.u_l1_weight.u_bank_a.u_copy0.value_reg = crc_forced;
    force dut.u_wts.u_store.u_l1_weight.u_bank_a.u_copy1.value_reg = crc_forced;
  end
  crc_model_at(at_edge);
  value = 8'(aa_model_i2c_read(model, addr)) ^ (8'h01 << position);
  aa_model_backdoor_write(model, addr, value);
  aa_model_upset_event(model, 0);

  // Release after the edge, where both copies keep the forced value
  @(posedge clk);
  #2;
  if (bank) begin
    release dut.u_wts.u_store.u_l1_weight.u_bank_b.u_copy0.value_reg;
    release dut.u_wts.u_store.u_l1_weight.u_bank_b.u_copy1.value_reg;
  end else begin
    release dut.u_wts.u_store.u_l1_weight.u_bank_a.u_copy0.value_reg;
    release dut.u_wts.u_store.u_l1_weight.u_bank_a.u_copy1.value_reg;
  end
endtask

// Publication probe. Change bank X by a double upset just before the first
// pass over X that a read can still reach and read from a CRC register with
// byte 0 fetched at the publishing edge of that pass plus delta. A byte 0 of
// CRC_X fetched at or before that edge returns the old result and a later one
// the new result, so the read shows whether the design publishes at the edge
// the model predicts. A burst from CRC_A runs on into CRC_B at byte 8.
task automatic crc_probe(bit bank, int delta, int weight, output longint first, input longint after = -1,
                         input int read_register = -1, input int count = `AA_CRC_BYTES);
  longint last;
  longint publish;
  longint fetch;
  longint seen;
  crc_result_t prior[2];
  crc_result_t after_pass;
  bit [7:0] data[$];
  bit [7:0] image[CRC_IMAGE];
  bit read_bank = (read_register < 0) ? bank : read_register[0];
  if (after < cyc + CRC_READ_FETCH - CRC_IMAGE + 10) after = cyc + CRC_READ_FETCH - CRC_IMAGE + 10;
  crc_model_at(cyc);
  aa_model_crc_next_pass(model, int'(bank), after, first, last);
  publish = last + CRC_PUBLISH;
  fetch = publish + delta;
  prior[0] = crc_model_result(0);
  prior[1] = crc_model_result(1);
  crc_probes++;
  $display("[%0d] probe %0d: double upset in bank %s before its pass from edge %0d to %0d, publication at %0d, CRC_%s byte 0 fetched at %0d",
           cyc, crc_probes, crc_bank_name(bank), first, last, publish, crc_bank_name(read_bank), fetch);
  fork
    crc_read_at(crc_register(read_bank), count, fetch, data, seen);
    crc_double_upset(bank, weight, crc_probes % 8, first - CRC_PROBE_LEAD);
  join

  // Take the new result from the model and check it against this bench's CRC
  crc_model_at(cyc);
  after_pass = crc_model_result(bank);
  if (after_pass.published < publish || (after_pass.published - publish) % CRC_PAIR != 0) begin
    tb_error($sformatf("model published bank %s at edge %0d, predicted %0d", crc_bank_name(bank),
                       after_pass.published, publish));
  end
  if (after_pass.crc == prior[bank].crc) tb_error("double upset left the CRC unchanged, so the probe proves nothing");
  crc_model_image(bank, image);
  if (after_pass.fresh) crc_check_image(bank, crc32(image), "after the double upset");

  // Compare every register of the burst with the result its byte 0 saw
  for (int position = 0; position + `AA_CRC_BYTES <= count; position += 8) begin
    bit register_bank = read_bank ^ (position != 0);
    longint byte_fetch = fetch + longint'(position) * CRC_BYTE_CYCLES;
    crc_result_t expected = prior[register_bank];
    if (register_bank == bank && byte_fetch > publish) expected = after_pass;
    crc_compare(register_bank, data, position, expected,
                $sformatf("fetched %0d edges from the publication of bank %s", byte_fetch - publish,
                          crc_bank_name(bank)));
  end
endtask

// Wait for the end of reset and for the bench to give the model edge B1
task automatic crc_wait_reset_end();
  wait (!rst);
  wait_cycle(reset_fall + 4);
endtask

// Check ID and REVISION
task automatic crc_check_identity();
  bit [7:0] data[$];
  i2c_read(`AA_ADDR_ID, 2, data);
  $display("[%0d] ID %02h REVISION %02h", cyc, data.size() > 0 ? data[0] : 8'hxx, data.size() > 1 ? data[1] : 8'hxx);
  if (data.size() != 2 || data[0] !== 8'hA7 || data[1] !== `AA_REVISION_VALUE) begin
    tb_error($sformatf("ID and REVISION are not A7 %02h", `AA_REVISION_VALUE));
  end
endtask

// Read bytes 1 to 4 of both registers before any read of byte 0: the
// snapshots, which reset to zero
task automatic crc_check_snapshots_zero();
  bit [7:0] data[$];
  for (int bank = 0; bank < 2; bank++) begin
    i2c_read(crc_register(bank) + 1, `AA_CRC_BYTES - 1, data);
    $display("[%0d] CRC_%s bytes 1 to 4 before any byte 0: %p", cyc, crc_bank_name(bank), data);
    if (data.size() != `AA_CRC_BYTES - 1) tb_error("snapshot read cut short");
    foreach (data[k]) if (data[k] !== 8'h00) tb_error($sformatf("CRC_%s byte %0d reads %02h before any byte 0 read",
                                                                 crc_bank_name(bank), k + 1, data[k]));
  end
endtask

// Read both registers and compare them with the model and with this bench's
// CRC of the model's images
task automatic crc_check_both(string what);
  bit [7:0] image[CRC_IMAGE];
  for (int bank = 0; bank < 2; bank++) begin
    crc_result_t expected;
    crc_model_at(cyc + CRC_READ_FETCH);
    expected = crc_model_result(bank);
    crc_model_image(bank, image);
    crc_check_image(bank, crc32(image), what);
    crc_read_expect(bank, expected, what);
  end
endtask

// Reset values, REVISION and the first passes after reset. The model is
// asked for the first publications ahead of the bench, which no bank byte
// can change, because the first I2C byte fetch comes later.
task automatic crc_reset_round(string what);
  longint b0;
  longint first;
  crc_result_t result;
  crc_wait_reset_end();
  b0 = reset_fall + 1;
  $display("[%0d] %s: reset released, edge B0 is %0d", cyc, what, b0);
  for (int bank = 0; bank < 2; bank++) begin
    longint due = b0 + (bank ? CRC_FIRST_B : CRC_FIRST_A);
    crc_model_at(due);
    result = crc_model_result(bank);
    if (result.published != -1 || result.crc != 0 || result.fresh) begin
      tb_error($sformatf("model bank %s before edge B%0d: %s published at %0d", crc_bank_name(bank), due - b0,
                         crc_text(result), result.published));
    end
    crc_model_at(due + 1);
    result = crc_model_result(bank);
    $display("[%0d] model: first publication of bank %s at edge B%0d, %s, specified B%0d", cyc, crc_bank_name(bank),
             result.published - b0, crc_text(result), due - b0);
    if (result.published != due || !result.fresh) begin
      tb_error($sformatf("model published bank %s first at edge %0d, specified %0d", crc_bank_name(bank),
                         result.published, due));
    end
  end

  // Snapshots first, which no byte 0 read has loaded yet
  crc_check_snapshots_zero();
  crc_check_identity();
  $display("[%0d] the first byte 0 can be fetched %0d cycles after B0, past both first publications", cyc,
           cyc + CRC_READ_FETCH - b0);
  crc_check_both(what);

  // Check the pass grid that started at B3 on the pins. Bank A is active, so
  // its upset waits for crossings without clusters, whose words no weight
  // changes.
  payload_mode = PAY_EMPTY;
  run_crossings(12);
  crc_probe(0, 0, 3, first);
  payload_mode = PAY_SHOWER;
  crc_probe(1, 1, 5, first);
endtask

task automatic test_crc_reset();
  payload_mode = PAY_SHOWER;
  crc_find_copies();
  crc_reset_round("power-up reset");
  run_crossings(20);
  $display("[%0d] hardware reset in traffic", cyc);
  hw_reset(12);
  crc_reset_round("reset in traffic");
  run_crossings(20);
  crc_finish();
endtask

// Loading a bank over I2C

// Poll CRC_X after the last byte taken into X until FRESH_X is set. A read
// whose byte 0 is fetched after the bound must find it set.
task automatic crc_poll_fresh(bit bank, longint commit, ref longint store_edges[$], output longint seen_set,
                              input longint predicted, input longint predicted_at);
  bit [7:0] data[$];
  longint bound = commit + CRC_BOUND;
  int bytes_after = 0;
  int polls = 0;

  // Count the bank bytes of this bench that take a store cycle up to the bound
  store_edges.sort();
  foreach (store_edges[k]) if (store_edges[k] > commit && store_edges[k] <= bound) begin
    bytes_after++;
    bound++;
  end
  $display("[%0d] last byte into bank %s committed at edge %0d, R = %0d, FRESH_%s due by edge %0d", cyc,
           crc_bank_name(bank), commit, bytes_after, crc_bank_name(bank), bound);
  seen_set = -1;
  while (seen_set < 0 && polls < 8) begin
    longint fetch;
    bit fresh;
    crc_read_at(crc_register(bank), `AA_CRC_BYTES, cyc + CRC_READ_FETCH, data, fetch);
    fresh = data.size() == `AA_CRC_BYTES && data[4][0];
    $display("[%0d] poll %0d: CRC_%s byte 0 fetched at edge %0d, %0d after the commit, FRESH %0b", cyc, polls,
             crc_bank_name(bank), fetch, fetch - commit, fresh);
    if (fresh) seen_set = fetch;
    else if (fetch - 1 >= bound) tb_error($sformatf("FRESH_%s clear at edge %0d, past the bound %0d",
                                                     crc_bank_name(bank), fetch - 1, bound));
    polls++;
  end
  // Move the model's first publication after the commit by the bank bytes of
  // this bench that took a store cycle after the prediction was made
  foreach (store_edges[k]) if (store_edges[k] > predicted_at && store_edges[k] <= predicted) predicted++;
  $display("[%0d] FRESH_%s first seen set by a byte 0 fetched %0d cycles after the last commit; model publication %0d cycles after it, bound %0d",
           cyc, crc_bank_name(bank), seen_set - commit, predicted - commit, bound - commit);
  if (seen_set < 0) tb_error($sformatf("FRESH_%s never seen set in %0d polls", crc_bank_name(bank), polls));
  if (seen_set >= 0 && seen_set <= predicted) begin
    tb_error($sformatf("FRESH_%s seen set at edge %0d, before the model's publication at %0d", crc_bank_name(bank),
                       seen_set, predicted));
  end
  if (predicted > bound) begin
    tb_error($sformatf("model publishes at edge %0d, past the bound %0d", predicted, bound));
  end
endtask

// Load a weight set into bank B while showers run. The offsets below split
// are loaded through the backdoor before the lock, which ends before the
// first pass over bank B begins, and the rest over I2C.
task automatic crc_load_test(string set, int split);
  longint first;
  longint last;
  longint predicted;
  longint predicted_at;
  bit [7:0] image[CRC_IMAGE];
  bit [7:0] data[$];
  longint commit;
  longint store_edges[$];
  longint seen_set;
  longint seen;
  crc_result_t result;
  payload_mode = PAY_SHOWER;
  reader_check = 1;
  if (split > 0) begin
    auto_lock = 0;
    wait (!rst && cyc > reset_fall + 2);
    #4;
    if (!read_bank_file(bank_path(set))) return;
    foreach (bank_constants[offset]) if (offset >= split) bank_constants.delete(offset);
    load_bank_backdoor(1'b1);
    auto_lock = 1;
  end
  crc_find_copies();
  wait_locked();
  run_crossings(12);
  if (!read_bank_file(bank_path(set))) return;
  crc_model_at(cyc);
  crc_model_image(1, image);
  crc_file_image(image);

  // Load bank B over I2C while showers run
  $display("[%0d] loading %s into bank B over I2C from offset %04h", cyc, set, split);
  load_bank_i2c(`AA_BANK_B_BASE, split);
  commit = i2c_last_commit + 2;
  crc_check_image(1, crc32(image), $sformatf("loaded with %s", set));

  // Ask the model for the first pass over bank B that starts after the commit
  crc_model_at(cyc);
  predicted_at = cyc;
  aa_model_crc_next_pass(model, 1, commit + 1, first, last);
  predicted = last + CRC_PUBLISH;

  // Read CRC_B at once, then bank bytes that slip the walker, then poll
  crc_read_at(`AA_ADDR_CRC_B, `AA_CRC_BYTES, cyc + CRC_READ_FETCH, data, seen);
  $display("[%0d] CRC_B read right after the load: byte 0 fetched %0d cycles after the last commit, FRESH %0b", cyc,
           seen - commit, data.size() == `AA_CRC_BYTES && data[4][0]);
  crc_read_at(`AA_BANK_B_BASE, 8, cyc + CRC_READ_FETCH, data, seen);
  crc_read_store_edges(8, store_edges);
  crc_poll_fresh(1, commit, store_edges, seen_set, predicted, predicted_at);
  crc_model_at(cyc);
  result = crc_model_result(1);
  if (result.crc !== crc32(image) || !result.fresh) begin
    tb_error($sformatf("model CRC_B %s, expected %08h FRESH 1 for %s", crc_text(result), crc32(image), set));
  end
  crc_read_expect(1, result, $sformatf("after loading %s", set));

  // Swap to the new bank and run on it; both CRCs stay as they are
  $display("[%0d] swap to bank B", cyc);
  armed_swap();
  run_crossings(60);
  crc_check_both("after the swap");
endtask

task automatic test_crc_load_random();
  crc_load_test("random_s1", CRC_LOAD_SPLIT);
  crc_finish();
endtask

task automatic test_crc_load_pm127();
  crc_load_test("pm127", CRC_LOAD_SPLIT);
  crc_finish();
endtask

// Design review case 56: snapshot of byte 0

task automatic test_crc_snapshot();
  longint first;
  payload_mode = PAY_SHOWER;
  crc_find_copies();
  wait_locked();
  run_crossings(12);

  // Let the first pass over bank B publish, because a probe takes the old
  // result when it starts and the first publication would replace it
  do begin
    run_crossings(1);
    crc_model_at(cyc);
  end while (crc_model_result(1).published < 0);

  // Byte 0 of CRC_B fetched one edge before, at and after its own publication
  for (int delta = -1; delta <= 1; delta++) crc_probe(1, delta, 10 + delta, first);

  // Byte 0 of CRC_B fetched in its publishing cycle, nine times more
  for (int round = 0; round < 9; round++) crc_probe(1, 0, 40 + round, first);

  // A burst from CRC_A into CRC_B with CRC_A fetched while CRC_B publishes
  for (int delta = -1; delta <= 1; delta++) crc_probe(1, delta, 20 + delta, first, -1, 0, `AA_CRC_BYTES + 8);

  // Make bank A inactive and read the same burst while CRC_A publishes
  $display("[%0d] swap to bank B, so that upsets of bank A stay away from the data path", cyc);
  armed_swap();
  run_crossings(12);
  for (int delta = -1; delta <= 1; delta++) crc_probe(0, delta, 30 + delta, first, -1, 0, `AA_CRC_BYTES + 8);

  // Byte 0 of CRC_A fetched in its publishing cycle
  for (int round = 0; round < 9; round++) crc_probe(0, 0, 50 + round, first, -1, 0);
  run_crossings(12);
  crc_finish();
endtask

// Design review case 57: bytes committed around the start and end of a pass

// Commit one byte into bank B at an edge placed from the pass after the
// given edge, from its F predicted before the write or from its L
task automatic crc_spoil_case(bit from_last, int delta, int weight);
  longint first;
  longint last;
  longint target;
  longint commit;
  longint actual_first;
  longint actual_last;
  bit spoiled_expected;
  bit acknowledged;
  int addr = int'(`AA_BANK_B_BASE) + int'(`AA_OFS_L1W) + weight;
  crc_result_t prior;
  crc_result_t after;
  bit [7:0] value;
  crc_model_at(cyc);
  aa_model_crc_next_pass(model, 1, cyc + CRC_WRITE_COMMIT + CRC_IMAGE, first, last);
  target = from_last ? last + delta : first + delta;
  value = 8'(aa_model_i2c_read(model, addr)) ^ 8'h3C;
  $display("[%0d] bank B pass predicted from edge %0d to %0d, byte planned to commit at %s %s %0d", cyc, first, last,
           from_last ? "L" : "F", delta < 0 ? "-" : "+", delta < 0 ? -delta : delta);
  prior = crc_model_result(1);
  crc_write_at(addr, value, target, acknowledged);
  commit = i2c_last_commit + 2;
  if (!acknowledged) tb_error("byte into the inactive bank was refused");

  // A byte before F delays the pass by its own store cycle
  actual_first = (commit <= first) ? first + 1 : first;
  actual_last = (commit <= last) ? last + 1 : last;
  spoiled_expected = commit >= actual_first - 1 && commit <= actual_last + CRC_PUBLISH;
  if (!from_last) begin
    longint model_first;
    longint model_last;
    crc_model_at(cyc);
    aa_model_crc_next_pass(model, 1, first - 10, model_first, model_last);
    if (model_first != actual_first || model_last != actual_last) begin
      tb_error($sformatf("model pass from %0d to %0d after the write, expected %0d to %0d", model_first, model_last,
                         actual_first, actual_last));
    end
  end
  $display("[%0d] committed at edge %0d: F %s %0d, L %s %0d of the pass from %0d to %0d, %s by the specification", cyc,
           commit, commit < actual_first ? "-" : "+", commit < actual_first ? actual_first - commit : commit - actual_first,
           commit < actual_last ? "-" : "+", commit < actual_last ? actual_last - commit : commit - actual_last,
           actual_first, actual_last, spoiled_expected ? "spoiled" : "clean");

  // The model's outcome at the publishing edge
  wait_cycle(actual_last + CRC_PUBLISH + 1);
  crc_model_at(actual_last + CRC_PUBLISH + 1);
  after = crc_model_result(1);
  if (spoiled_expected) begin
    if (after.published == actual_last + CRC_PUBLISH || after.fresh) begin
      tb_error($sformatf("model published spoiled pass: %s at edge %0d", crc_text(after), after.published));
    end
    if (after.crc != prior.crc) tb_error("model CRC_B changed by a spoiled pass");
  end else if (commit < actual_first) begin
    if (after.published != actual_last + CRC_PUBLISH || !after.fresh) begin
      tb_error($sformatf("model did not publish a clean pass: %s at edge %0d", crc_text(after), after.published));
    end
  end else if (after.published != actual_last + CRC_PUBLISH || after.fresh) begin
    tb_error($sformatf("model after a byte past the publication: %s at edge %0d, expected FRESH cleared",
                       crc_text(after), after.published));
  end

  // The next pass over B publishes the new image, before any read can see
  // the spoiled one
  crc_check_both($sformatf("after a byte at %s %0d", from_last ? "L" : "F", delta));
  crc_probe(1, 1, weight + 1, first);
endtask

task automatic test_crc_spoil();
  payload_mode = PAY_SHOWER;
  crc_find_copies();
  wait_locked();
  run_crossings(12);
  for (int delta = -2; delta <= 1; delta++) crc_spoil_case(0, delta, 40 + delta);
  for (int delta = 2; delta <= 4; delta++) crc_spoil_case(1, delta, 50 + delta);
  run_crossings(12);
  crc_finish();
endtask

// Design review case 59: bits above the width of every constant

task automatic test_crc_masks();
  bit [7:0] image[CRC_IMAGE];
  bit [7:0] data[$];
  longint first;
  int offsets[$];
  longint values[$];
  payload_mode = PAY_SHOWER;
  crc_find_copies();
  wait_locked();
  run_crossings(12);
  crc_model_at(cyc);
  crc_model_image(1, image);

  // One constant of every kind with every bit above its width set, and
  // unused offsets inside and after the image
  offsets = '{`AA_OFS_GAIN + 2 * 5, `AA_OFS_THR + 3 * 7, `AA_OFS_SEED_THR, `AA_OFS_NBR + 6 * 9,
              `AA_OFS_FEAT + 5 * 3, `AA_OFS_FEAT + 5 * 3 + 2, `AA_OFS_FEAT + 5 * 3 + 4, `AA_OFS_L1W + 77,
              `AA_OFS_L1R + 5 * 4, `AA_OFS_L1R + 5 * 4 + 2, `AA_OFS_L1R + 5 * 4 + 4, `AA_OFS_L2W + 99,
              `AA_OFS_L2R + 5 * 2, `AA_OFS_L2R + 5 * 2 + 2, `AA_OFS_L2R + 5 * 2 + 4, `AA_OFS_HW + 17,
              `AA_OFS_HR + 5, `AA_OFS_HR + 5 + 2, `AA_OFS_HR + 5 + 4, `AA_OFS_QTHR, `AA_OFS_ESHIFT,
              `AA_OFS_HWP + 16 + 9, `AA_OFS_HRP, `AA_OFS_HRP + 2, `AA_OFS_HRP + 4, `AA_OFS_HRP + 5 + 2,
              'h0F3, 'h298, 'h6A0, 'h950, 'h9AA, 'h9B5, `AA_OFS_END, 'h1FFF};
  values = '{'hF9A3, 'hFE1234, 'hFF0ABC, 'h8040_2010_0804, 'hFFFB, 'hF5A5, 'hF3, 'h81, 'h8001, 'hFFFF, 'hFF,
             'h7F, 'hFFFB, 'hF123, 'hEE, 'hC3, 'h1234, 'hFABC, 'hE7, 'hFFFB, 'hFF, 'h9D, 'h8765, 'hFEDC, 'hFF,
             'hFFFF, 'hFF, 'hFF, 'hFF, 'hFF, 'hFF, 'hFF, 'hFF, 'hFF};
  foreach (offsets[k]) begin
    int bytes = (offsets[k] < CRC_IMAGE) ? constant_bytes(offsets[k]) : 1;
    if (crc_mask(offsets[k]) == 0) bytes = 1;
    $display("[%0d] write %0d bytes of %0h at bank B offset %04h", cyc, bytes, values[k], offsets[k]);
    write_constant(int'(`AA_BANK_B_BASE) + offsets[k], bytes, values[k]);
    for (int b = 0; b < bytes; b++) begin
      int offset = offsets[k] + b;
      if (offset < CRC_IMAGE) image[offset] = 8'(values[k] >> (8 * b)) & crc_mask(offset);
    end
  end

  // The head and OUT rows of the wide-bits weight set
  if (!read_bank_file(bank_path("wide_bits"))) return;
  load_bank_i2c(`AA_BANK_B_BASE, `AA_OFS_HR, `AA_OFS_END - 1);
  for (int offset = `AA_OFS_HR; offset < CRC_IMAGE; offset++) begin
    if (bank_image.exists(offset)) image[offset] = bank_image[offset] & crc_mask(offset);
  end
  crc_check_image(1, crc32(image), "written with bits above every width");

  // Read back the written constants, masked, and the CRC
  foreach (offsets[k]) i2c_read(int'(`AA_BANK_B_BASE) + offsets[k], 3, data);
  crc_check_both("after the masked writes");
  crc_probe(1, 1, 60, first);
  run_crossings(12);
  crc_finish();
endtask

// Bank bytes back to back during passes

task automatic test_crc_slip();
  bit [7:0] data[$];
  bit [7:0] run[$];
  longint predicted;
  longint first;
  longint last;
  localparam int SLIP_BYTES = 24 + 24 + 16 + 16 + 24;
  payload_mode = PAY_SHOWER;
  crc_find_copies();
  wait_locked();
  run_crossings(12);

  // Bank reads of both banks, writes to the inactive bank and refused writes
  // to the active one, each taking a store cycle from the walker
  crc_model_at(cyc);
  aa_model_crc_next_pass(model, 0, cyc + 80 * CRC_PAIR, predicted, last);
  $display("[%0d] pass over bank A predicted from edge %0d before the bank traffic", cyc, predicted);
  i2c_read(`AA_BANK_A_BASE + `AA_OFS_L1W, 24, data);
  i2c_read(`AA_BANK_B_BASE + `AA_OFS_NBR, 24, data);
  for (int k = 0; k < 16; k++) run.push_back(8'(k * 37 + 5));
  i2c_write(`AA_BANK_B_BASE + `AA_OFS_L2W + 64, run);
  i2c_write(`AA_BANK_A_BASE + `AA_OFS_L2W + 64, run);
  i2c_read(`AA_BANK_B_BASE + `AA_OFS_L2W + 60, 24, data);
  crc_model_at(cyc);
  if (predicted - CRC_IMAGE <= cyc) tb_error("bank traffic ran past the predicted pass");
  aa_model_crc_next_pass(model, 0, predicted - CRC_IMAGE, first, last);
  $display("[%0d] %0d bank bytes moved that pass to edge %0d, %0d later", cyc, SLIP_BYTES, first, first - predicted);
  if (first - predicted != SLIP_BYTES) tb_error("model did not slip one edge per bank byte");

  // Check the slipped grid on the pins, at both banks. Bank A is active, so
  // its upset waits for crossings without clusters.
  payload_mode = PAY_EMPTY;
  run_crossings(12);
  crc_probe(0, 0, 70, first);
  payload_mode = PAY_SHOWER;
  crc_probe(1, 1, 71, first);

  // Bank bytes between the prediction and the probed pass
  for (int delta = 0; delta <= 1; delta++) begin
    longint probed;
    crc_model_at(cyc);
    aa_model_crc_next_pass(model, 1, cyc + 4 * CRC_PAIR, first, last);
    $display("[%0d] bank B pass predicted from edge %0d, then 3 bank bytes read ahead of it", cyc, first);
    i2c_read(`AA_BANK_A_BASE + `AA_OFS_QTHR, 3, data);
    crc_probe(1, delta, 72 + delta, probed, first - CRC_IMAGE);
    if (probed != first + 3) tb_error($sformatf("probed pass starts at edge %0d, expected %0d", probed, first + 3));
  end
  run_crossings(12);
  crc_finish();
endtask

// Report the tallies, and fail on a query that came too late
function automatic void crc_finish();
  $display("[%0d] crc check: %0d CRC register reads compared, %0d publication probes", cyc, crc_reads_checked,
           crc_probes);
  if (crc_model_late != 0) tb_error($sformatf("%0d queries reached the model after a later edge", crc_model_late));
endfunction

`AA_TB_TEST(crc_reset, 1000000)
`AA_TB_TEST(crc_load_random, 8000000)
`AA_TB_TEST(crc_load_pm127, 8000000)
`AA_TB_TEST(crc_snapshot, 1000000)
`AA_TB_TEST(crc_spoil, 2000000)
`AA_TB_TEST(crc_masks, 2000000)
`AA_TB_TEST(crc_slip, 1000000)

function automatic bit known_crc_test(string name);
  case (name)
    "crc_reset", "crc_load_random", "crc_load_pm127", "crc_snapshot", "crc_spoil", "crc_masks", "crc_slip":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction
