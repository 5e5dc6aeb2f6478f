// Gate-level test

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
