// Gate-level test

// Read back every constant of both banks from the RTL store. A force of the
// backdoor that does not span a rising edge loses its write without a word,
// and the model would then compute with weights the netlist never saw.
task automatic check_weights_loaded();
`ifdef AA_TB_WTS
  int offset;
  int wrong = 0;
  for (int bank = 0; bank < 2; bank++) begin
    if (!bank_constants.first(offset)) break;
    do begin
      int array;
      int index;
      int byte_index;
      int width;
      logic [47:0] mask;
      logic [47:0] stored;
      if (!`AA_TB_WTS.u_backdoor.locate(offset, array, index, byte_index)) begin
        tb_error($sformatf("weight set offset %04h holds no constant", offset));
        continue;
      end
      width = `AA_TB_WTS.u_backdoor.LAYOUT[array].width;
      mask = (48'd1 << width) - 48'd1;
      stored = `AA_TB_WTS.u_backdoor.read_const(bank[0], offset);
      if (stored !== (48'(bank_constants[offset]) & mask)) begin
        wrong++;
        if (wrong <= 5) begin
          tb_error($sformatf("bank %s offset %04h holds %0h after the backdoor load, expected %0h",
                             bank ? "B" : "A", offset, stored, 48'(bank_constants[offset]) & mask));
        end
      end
    end while (bank_constants.next(offset));
  end
  $display("[%0d] read back %0d constants of each bank from the store, %0d wrong", cyc, bank_constants.size(),
           wrong);
  if (wrong > 0) tb_error($sformatf("%0d constants missing from the banks after the backdoor load", wrong));
`else
  tb_error("aa_wts runs as gates, so its banks cannot be read back");
`endif
endtask

// Random, shower and full traffic, with the weight set of +weights loaded into
// both banks through the backdoor of the RTL store, or with the reset banks.
// A netlist of aa_wts has no backdoor, and a whole bank over I2C takes millions
// of cycles.
task automatic test_gate_random();
  int crossings;
  string weights;
  bit [7:0] data[$];
  if (!$value$plusargs("crossings=%d", crossings)) crossings = 300;
  if ($value$plusargs("weights=%s", weights)) begin
    $display("[%0d] weight set %s in both banks", cyc, weights);
    preload_weights(weights);
    check_weights_loaded();
  end else begin
    $display("[%0d] reset banks", cyc);
  end
  bc0_every = 97;
  link_error_percent = 1;
  wait_locked();
  for (int block = 0; block < 3; block++) begin
    payload_mode = (block == 0) ? PAY_RANDOM : (block == 1) ? PAY_SHOWER : PAY_FULL;
    $display("[%0d] block %0d of 3: %0d crossings, %0d mismatches so far", cyc, block + 1, crossings / 3,
             mismatches);
    run_crossings(crossings / 3);
    queue_crossing(0, '0, fcmd_word($urandom_range(1), 1, $urandom_range(1), 0), '0);
  end

  // Read the status and every counter; the model checks each byte
  link_error_percent = 0;
  payload_mode = PAY_EMPTY;
  bc0_every = 0;
  run_crossings(20);
  $display("[%0d] reading STATUS and the counters", cyc);
  i2c_read(`AA_ADDR_STATUS, 1, data);
  i2c_read(`AA_ADDR_COUNTERS, 2 * `AA_NUM_COUNTERS, data);
endtask

`AA_TB_TEST(gate_random, 2000000)

function automatic bit known_gate_test(string name);
  return name == "gate_random";
endfunction

// The swap tests name RTL internals, so the gate build leaves them out
function automatic bit known_swap_test(string name);
  return 1'b0;
endfunction
