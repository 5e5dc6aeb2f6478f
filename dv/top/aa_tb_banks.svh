// Weight sets and bank loading

bit [7:0] bank_image[int];
longint bank_constants[int];
int bank_eshift;

// Bytes of the constant that starts at a bank offset
function automatic int constant_bytes(int offset);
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
  return 1;
endfunction

// Read a weight set into bank_image, one byte per bank offset
function automatic bit read_bank_file(string path);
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
  bit [7:0] data[$];
  for (int offset = first; offset <= last; offset += 64) begin
    int count = (last - offset + 1 < 64) ? last - offset + 1 : 64;
    i2c_read(base + offset, count, data);
  end
  $display("[%0d] read back %04h to %04h", cyc, base + first, base + last);
endtask

// Load bank_image through the store's backdoor and tell the model byte by byte
task automatic load_bank_backdoor(bit bank);
  int offset;
  int base = bank ? `AA_BANK_B_BASE : `AA_BANK_A_BASE;
  if (bank_constants.first(offset)) begin
    do begin
      dut.u_wts.u_backdoor.write_const(bank, offset, 48'(bank_constants[offset]));
      for (int k = 0; k < constant_bytes(offset); k++) begin
        aa_model_backdoor_write(model, base + offset + k, int'(bank_image[offset+k]));
      end
    end while (bank_constants.next(offset));
  end
  $display("[%0d] loaded %0d constants into bank %s through the backdoor", cyc, bank_constants.size(),
           bank ? "B" : "A");
endtask

// Load a weight set into both banks before the first lock
task automatic preload_weights(string name);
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
