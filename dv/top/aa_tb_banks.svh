// Weight sets and bank loading

// Find the RTL store. A gate build names it when aa_wts runs as RTL.
`ifndef AA_TB_GATE
`define AA_TB_WTS dut.u_wts
`endif

bit [7:0] bank_image[int];
longint bank_constants[int];
int bank_eshift;

// Bytes of the constant that starts at a bank offset
function automatic int constant_bytes(int offset);
  if (offset >= `AA_OFS_HRP && offset < `AA_OFS_END) return ((offset - `AA_OFS_HRP) % 5 == 4) ? 1 : 2;
  if (offset < `AA_OFS_THR) return 2;
  if (offset < `AA_OFS_NBR) return 3;
  if (offset < `AA_OFS_FEAT) return 6;
  if (offset < `AA_OFS_L1W) return ((offset - `AA_OFS_FEAT) % 5 == 4) ? 1 : 2;
  if (offset < `AA_OFS_L1R) return 1;
  if (offset < `AA_OFS_L2W) return ((offset - `AA_OFS_L1R) % 5 == 4) ? 1 : 2;
  if (offset < `AA_OFS_L2R) return 1;
  if (offset < `AA_OFS_HW) return ((offset - `AA_OFS_L2R) % 5 == 4) ? 1 : 2;
  if (offset < `AA_OFS_HR) return 1;
  if (offset < `AA_OFS_QTHR) return ((offset - `AA_OFS_HR) % 5 == 4) ? 1 : 2;
  if (offset == `AA_OFS_QTHR) return 2;
  if (offset < `AA_OFS_HRP) return 1;
  if (offset < `AA_OFS_END) return ((offset - `AA_OFS_HRP) % 5 == 4) ? 1 : 2;
  return 1;
endfunction

// Read a weight set into bank_image, one byte per bank offset
function automatic bit read_bank_file(string path);
  /*verilator no_inline_task*/
  int file = $fopen(path, "r");
  string line;
  int lines = 0;
  bank_image.delete();
  bank_constants.delete();
  bank_eshift = 0;
  if (file == 0) begin
    tb_error($sformatf("cannot open weight set %s", path));
    return 0;
  end
  while ($fgets(line, file) > 0) begin
    int offset;
    longint value;
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    if ($sscanf(line, "%h %h", offset, value) != 2) begin
      tb_error($sformatf("%s: unparsed line '%s'", path, line));
      $fclose(file);
      return 0;
    end
    for (int k = 0; k < constant_bytes(offset); k++) bank_image[offset+k] = 8'(value >> (8 * k));
    bank_constants[offset] = value;
    if (offset == `AA_OFS_ESHIFT) bank_eshift = int'(value);
    lines++;
  end
  $fclose(file);
  $display("[%0d] weight set %s: %0d constants, %0d bytes", cyc, path, lines, bank_image.size());
  return 1;
endfunction

// Write bank_image into a bank over I2C, one transaction per contiguous run
task automatic load_bank_i2c(int base, int first = 0, int last = `AA_OFS_END - 1);
  /*verilator no_inline_task*/
  int offset;
  int run_start;
  bit [7:0] run[$];
  int previous = -2;
  longint start = cyc;
  if (!bank_image.first(offset)) return;
  do begin
    if (offset < first || offset > last) continue;
    if (offset != previous + 1 || run.size() >= 64) begin
      if (run.size() > 0) i2c_write(base + run_start, run);
      run.delete();
      run_start = offset;
    end
    run.push_back(bank_image[offset]);
    previous = offset;
  end while (bank_image.next(offset));
  if (run.size() > 0) i2c_write(base + run_start, run);
  $display("[%0d] loaded offsets %04h to %04h at %04h over I2C in %0d cycles", cyc, first, last,
           base, cyc - start);
endtask

// Read a bank back over I2C in runs; the model checks every byte
task automatic readback_bank_i2c(int base, int first, int last);
  /*verilator no_inline_task*/
  bit [7:0] data[$];
  for (int offset = first; offset <= last; offset += 64) begin
    int count = (last - offset + 1 < 64) ? last - offset + 1 : 64;
    i2c_read(base + offset, count, data);
  end
  $display("[%0d] read back %04h to %04h", cyc, base + first, base + last);
endtask

`ifdef AA_TB_WTS
// The store's backdoor commits a constant by forcing the store's write port. A
// force belongs in a process and not in a task that is a function of its own
// (see aa_tb.sv), so this process makes every backdoor write for
// load_bank_backdoor and clears the request in the time point of the release.
bit backdoor_request;
bit backdoor_bank;
int backdoor_offset;
logic [47:0] backdoor_value;

initial begin
  backdoor_request = 1'b0;
  forever begin
    wait (backdoor_request);
    `AA_TB_WTS.u_backdoor.write_const(backdoor_bank, backdoor_offset, backdoor_value);
    backdoor_request = 1'b0;
  end
end
`endif

// Load bank_image through the store's backdoor and tell the model byte by byte
task automatic load_bank_backdoor(bit bank);
  /*verilator no_inline_task*/
  int offset;
  int base = bank ? `AA_BANK_B_BASE : `AA_BANK_A_BASE;
`ifndef AA_TB_WTS
  tb_error("aa_wts runs as gates, so it has no bank backdoor");
`else
  if (bank_constants.first(offset)) begin
    do begin
      backdoor_bank = bank;
      backdoor_offset = offset;
      backdoor_value = 48'(bank_constants[offset]);
      backdoor_request = 1'b1;
      wait (!backdoor_request);

      // The store took the forced write at the edge that started this cycle
      model_edge(cyc);
      aa_model_backdoor_commit(model, int'(bank), offset + constant_bytes(offset) - 1);
      for (int k = 0; k < constant_bytes(offset); k++) begin
        aa_model_backdoor_write(model, base + offset + k, int'(bank_image[offset+k]));
      end
    end while (bank_constants.next(offset));
  end
`endif
  $display("[%0d] loaded %0d constants into bank %s through the backdoor", cyc, bank_constants.size(),
           bank ? "B" : "A");
endtask

// Load a weight set into both banks before the first lock
task automatic preload_weights(string name);
  /*verilator no_inline_task*/
  auto_lock = 0;
  wait (!rst && cyc > reset_fall + 2);
  #4;
  if (read_bank_file(bank_path(name))) begin
    load_bank_backdoor(0);
    load_bank_backdoor(1);
  end
  csv_eshift = bank_eshift;
  auto_lock = 1;
endtask

// Bank reader check. Each section bus must carry, in every cycle of its
// window, the bank of the crossing that the window serves. The bank of each
// crossing is the BANK bit of the model's header.
localparam int READERS = 12;
localparam int READER_SPAN = XC;
localparam int reader_start[READERS] = '{4, 8, 28, 49, 63, 67, 75, 79, 87, 89, 111, 117};

function automatic string reader_label(int reader);
  case (reader)
    0: return "CAL";
    1: return "CLU for aa_seed";
    2: return "CLU neighbor table";
    3: return "FEAT";
    4: return "L1W";
    5: return "L1 multiplier";
    6: return "L2W";
    7: return "L2 multiplier";
    8: return "HW";
    9: return "head multiplier";
    10: return "OUT ESHIFT";
    default: return "OUT QTHR";
  endcase
endfunction

typedef struct {
  longint start;
  longint last;
  longint index;
  bit bank;
  bit after_relock;
} served_t;

served_t served_q[$];
bit reader_check = 0;
bit reader_first_pending = 0;
longint reader_relocks = 0;
longint reader_cycles = 0;
longint reader_first_cycles = 0;
longint reader_misses = 0;

function automatic void reader_reset();
  served_q.delete();
  reader_first_pending = 0;
endfunction

// Record a crossing that was taken, with the bank the model computed it with
function automatic void reader_crossing(longint start, longint index, bit bank);
  served_t entry;
  entry.start = start;
  entry.last = start + reader_start[READERS-1] + READER_SPAN - 1;
  entry.index = index;
  entry.bank = bank;
  entry.after_relock = reader_first_pending;
  reader_first_pending = 0;
  served_q.push_back(entry);
endfunction

// Crossings of the old phase are flushed, so their readers stop mattering
// from the relock cycle on. The next crossing taken is the relock crossing.
function automatic void reader_relock(longint relock_cycle);
  foreach (served_q[k]) begin
    if (served_q[k].last >= relock_cycle) served_q[k].last = relock_cycle - 1;
  end
  reader_first_pending = 1;
  reader_relocks++;
endfunction

// Compare every reader that serves a recorded crossing in this cycle
function automatic void reader_cycle(bit [READERS-1:0] reader_bank);
  while (served_q.size() > 0 && served_q[0].last < cyc) void'(served_q.pop_front());
  foreach (served_q[k]) begin
    served_t entry = served_q[k];
    longint age = cyc - entry.start;
    if (cyc > entry.last) continue;
    for (int reader = 0; reader < READERS; reader++) begin
      if (age < reader_start[reader] || age >= reader_start[reader] + READER_SPAN) continue;
      reader_cycles++;
      if (entry.after_relock) reader_first_cycles++;
      if (reader_bank[reader] !== entry.bank) begin
        reader_misses++;
        tb_error($sformatf("%s reader uses bank %0b in cycle %0d of crossing %0d%s, expected bank %0b",
                           reader_label(reader), reader_bank[reader], age, entry.index,
                           entry.after_relock ? " (first after a relock)" : "", entry.bank));
      end
    end
  end
endfunction

`ifndef AA_TB_GATE
initial begin
  if ($test$plusargs("reader_check")) reader_check = 1;
end
`endif
