// I2C bus controller

// Shortest bus timing: SCL low and high for 96 cycles each, SDA stable for 48
// cycles on both sides of every SCL edge and before a START
localparam int I2C_HALF = 96;
localparam int I2C_SETUP = 48;

// Shortest bus-free time between a STOP and the next START
localparam int I2C_BUS_FREE = 33;

// Longest phase of the irregular timing
localparam int I2C_SLOWEST = 160;

// Irregular STOPs that keep exactly the shortest bus-free time, one in this many
localparam int I2C_BUS_FREE_SHORTEST_ONE_IN = 4;

// A data byte written and waiting for its commit
typedef struct {
  int addr;
  int data;
  longint commit;
  int serial;
} i2c_write_t;

i2c_write_t i2c_pending[$];
i2c_write_t i2c_queued;
bit i2c_queue_armed;
bit i2c_result_ready[int];
bit i2c_result_ack[int];
int i2c_sequence;
int i2c_pointer;
longint i2c_bytes;
longint i2c_refused;
bit i2c_check_reads = 1;
longint i2c_last_commit = -100;
longint i2c_model_late;
bit i2c_irregular = 0;

// Acknowledges of the data bytes of the last write transfer, first byte first
bit i2c_write_acks[$];

// Bus-free time of the next STOP alone, when set. A value below 32 makes the
// filter remove the STOP and the START after it.
int i2c_next_bus_free = -1;

// A read byte is fetched while SCL is high for the acknowledge bit before it,
// so the model is read at that SCL rise and peeked again after the SCL fall, and
// the byte must match one of the two. Counters count up within a few cycles of
// their event, so a counter's low byte may also lie between the two values.
int i2c_early_addr = -1;
bit i2c_early_on_ack_in;
bit i2c_early_on_ack_out;
int i2c_early_value;
bit i2c_snapshot_lag;
longint i2c_reads_between;

function automatic void i2c_init();
  scl_drive = 1'b1;
  sda_drive = 1'b1;
  i2c_pending.delete();
  i2c_queue_armed = 1'b0;
  i2c_sequence = 0;
  i2c_pointer = 0;
  i2c_bytes = 0;
  i2c_refused = 0;
  i2c_early_addr = -1;
  i2c_early_on_ack_in = 1'b0;
  i2c_early_on_ack_out = 1'b0;
  i2c_snapshot_lag = 1'b0;
  i2c_reads_between = 0;
  i2c_model_late = 0;
  i2c_next_bus_free = -1;
endfunction

// Follow the registers that shape the link stimulus
function automatic void shadow_write(int addr, int data);
  if (addr >= `AA_ADDR_LINK_DELAY && addr < `AA_ADDR_LINK_DELAY + LINKS) begin
    link_delay[addr-`AA_ADDR_LINK_DELAY] = data & 7;
  end
  if (addr == `AA_ADDR_BC0_PRESET) preset_low = 8'(data);
  if (addr == `AA_ADDR_BC0_PRESET + 1) bc0_preset = {data[3:0], preset_low};
  if (addr == `AA_ADDR_ORBIT_LAST) orbit_low = 8'(data);
  if (addr == `AA_ADDR_ORBIT_LAST + 1) orbit_last = {data[3:0], orbit_low};
endfunction

// Check whether an address lies in bank space
function automatic bit i2c_bank_space(int addr);
  return addr >= int'(`AA_BANK_A_BASE) && addr < 2 * int'(`AA_BANK_B_BASE) - int'(`AA_BANK_A_BASE);
endfunction

// Give the model the edge of its next call
function automatic void model_edge(longint at_edge);
  /*verilator no_inline_task*/
  if (aa_model_edge(model, at_edge) != 0) begin
    i2c_model_late++;
    tb_error($sformatf("model called for edge %0d after a later edge", at_edge));
  end
endfunction

// Check whether an address lies in CRC_A or CRC_B
function automatic bit i2c_crc_space(int addr);
  return addr >= int'(`AA_ADDR_CRC_A) && addr < int'(`AA_ADDR_CRC_B) + 8;
endfunction

// Tell the model of every byte judged by this cycle. With hold_bank set, a
// bank byte judged in this very cycle stays queued for a later call, so that
// the crossing starting in this cycle can close the blocked window first.
function automatic void i2c_flush(longint now, bit hold_bank = 1'b0);
  /*verilator no_inline_task*/
  while (i2c_pending.size() > 0 && i2c_pending[0].commit <= now) begin
    i2c_write_t entry = i2c_pending[0];
    bit ack;
    if (hold_bank && entry.commit == now && i2c_bank_space(entry.addr)) break;
    void'(i2c_pending.pop_front());

    // Pass a bank byte at its commit edge E + 41, which ends its store cycle
    model_edge(entry.commit + (i2c_bank_space(entry.addr) ? 2 : 1));
    ack = aa_model_i2c_write(model, entry.addr, entry.data);
    i2c_last_commit = entry.commit;
    if (ack) shadow_write(entry.addr, entry.data);
    i2c_result_ack[entry.serial] = ack;
    i2c_result_ready[entry.serial] = 1;
  end
endfunction

// A byte commits within two cycles of this one
function automatic bit i2c_commit_near(longint now);
  if (now - i2c_last_commit <= 2) return 1;
  foreach (i2c_pending[k]) if (i2c_pending[k].commit - now <= 2) return 1;
  return 0;
endfunction

// Wait a number of cycles, acting just after the clock edge
task automatic i2c_wait(int cycles);
  repeat (cycles) @(posedge clk);
  #2;
endtask

// Length of one bus phase, its shortest unless the timing is irregular
function automatic int i2c_time(int shortest);
  return i2c_irregular ? int'($urandom_range(I2C_SLOWEST, shortest)) : shortest;
endfunction

// Bus-free time after a STOP, drawn up to I2C_SLOWEST with its shortest value
// kept in a share of the irregular draws
function automatic int i2c_bus_free();
  if (!i2c_irregular || $urandom_range(I2C_BUS_FREE_SHORTEST_ONE_IN - 1, 0) == 0) return I2C_BUS_FREE;
  return int'($urandom_range(I2C_SLOWEST, I2C_BUS_FREE));
endfunction

// Draw the SCL low phase and the cycle in it at which SDA changes
function automatic void i2c_low_phase(output int low, output int change);
  low = i2c_time(I2C_HALF);
  change = i2c_irregular ? int'($urandom_range(low - I2C_SETUP, I2C_SETUP)) : I2C_SETUP;
endfunction

task automatic i2c_start();
  /*verilator no_inline_task*/
  sda_drive = 1'b0;
  i2c_wait(i2c_time(I2C_HALF));
  scl_drive = 1'b0;
endtask

task automatic i2c_repeated_start();
  /*verilator no_inline_task*/
  int low;
  int change;
  i2c_low_phase(low, change);
  i2c_wait(change);
  sda_drive = 1'b1;
  i2c_wait(low - change);
  scl_drive = 1'b1;
  i2c_wait(i2c_time(I2C_HALF));
  i2c_start();
endtask

// Release SDA as soon as the hold after the SCL rise allows, then leave the bus
// free before the next START
task automatic i2c_stop();
  /*verilator no_inline_task*/
  int low;
  int change;
  i2c_low_phase(low, change);
  i2c_wait(change);
  sda_drive = 1'b0;
  i2c_wait(low - change);
  scl_drive = 1'b1;
  i2c_wait(i2c_time(I2C_SETUP));
  sda_drive = 1'b1;
  if (i2c_next_bus_free >= 0) begin
    i2c_wait(i2c_next_bus_free);
    i2c_next_bus_free = -1;
  end else begin
    i2c_wait(i2c_bus_free());
  end
endtask

// Read the model for the next read byte at the SCL rise of the acknowledge
// before it. The rise is first sampled at the next edge, E_a, and the byte is
// fetched in the cycle that ends at E_a + 34, or E_a + 35 in bank space.
function automatic void i2c_take_early();
  /*verilator no_inline_task*/
  if (i2c_early_addr < 0) return;
  i2c_flush(cyc);
  model_edge(cyc + 1 + (i2c_bank_space(i2c_early_addr) ? 35 : 34));
  i2c_early_value = aa_model_i2c_read(model, i2c_early_addr);
  i2c_early_addr = -1;
endfunction

// Check a read byte against the model's values at the two ends of its fetch
// window. A counter low byte that lags the later value across a carry leaves
// the snapshot one below the model's, which the high byte read next accepts.
function automatic bit i2c_read_fits(int addr, bit [7:0] value, bit [7:0] early, bit [7:0] late);
  bit counter = addr >= int'(`AA_ADDR_COUNTERS) && addr < int'(`AA_ADDR_COUNTERS) + 2 * `AA_NUM_COUNTERS;
  bit lag = i2c_snapshot_lag;
  i2c_snapshot_lag = 1'b0;

  // The CRC registers are timed to the fetch edge, so only that value fits
  if (i2c_crc_space(addr)) return value == early;
  if (value == late) return 1'b1;
  if (counter && addr[0] && lag && value == 8'(late - 1)) return 1'b1;
  if (value != early && !(counter && !addr[0] && 8'(value - early) <= 8'(late - early))) return 1'b0;
  i2c_reads_between++;
  if (counter && !addr[0] && value > late) i2c_snapshot_lag = 1'b1;
  return 1'b1;
endfunction

// One bit driven by the controller; returns the cycle SCL went high
task automatic i2c_write_bit(bit value, output longint rise);
  /*verilator no_inline_task*/
  int low;
  int change;
  int high = i2c_time(I2C_HALF);
  i2c_low_phase(low, change);
  i2c_wait(change);
  sda_drive = value;
  i2c_wait(low - change);
  scl_drive = 1'b1;
  rise = cyc;
  if (i2c_early_on_ack_out) begin
    i2c_early_on_ack_out = 1'b0;
    i2c_take_early();
  end

  // Queue a written byte for the model at its eighth rise. The pin is first
  // sampled high at the end of this cycle, so the byte is judged in the cycle
  // that ends I2C_COMMIT edges later, and a control byte commits at its end.
  if (i2c_queue_armed) begin
    i2c_queued.commit = rise + `AA_I2C_COMMIT;
    i2c_pending.push_back(i2c_queued);
    i2c_queue_armed = 1'b0;
  end
  i2c_wait(high / 2);
  if (value && i2c_sda_oe) tb_error("target pulls SDA while the controller sends");
  i2c_wait(high - high / 2);
  scl_drive = 1'b0;
endtask

// One bit driven by the target
task automatic i2c_read_bit(output bit value);
  /*verilator no_inline_task*/
  int low;
  int change;
  int high = i2c_time(I2C_HALF);
  i2c_low_phase(low, change);
  i2c_wait(change);
  sda_drive = 1'b1;
  i2c_wait(low - change);
  scl_drive = 1'b1;
  if (i2c_early_on_ack_in) begin
    i2c_early_on_ack_in = 1'b0;
    i2c_take_early();
  end
  i2c_wait(high / 2);
  value = i2c_sda;
  i2c_wait(high - high / 2);
  scl_drive = 1'b0;
endtask

// Send a byte and return the acknowledge and the eighth bit's SCL rise
task automatic i2c_send(bit [7:0] value, output bit ack, output longint eighth_rise);
  /*verilator no_inline_task*/
  bit level;
  for (int k = 7; k >= 0; k--) i2c_write_bit(value[k], eighth_rise);
  i2c_read_bit(level);
  ack = ~level;
endtask

task automatic i2c_receive(bit last, output bit [7:0] value);
  /*verilator no_inline_task*/
  longint rise;
  for (int k = 7; k >= 0; k--) i2c_read_bit(value[k]);
  i2c_write_bit(last, rise);
endtask

// Address the device and send the pointer
task automatic i2c_address(int addr, output bit ok);
  /*verilator no_inline_task*/
  bit ack;
  longint rise;
  ok = 1;
  i2c_start();
  i2c_send({DEVICE_ADDR, 1'b0}, ack, rise);
  if (!ack) begin
    tb_error("device address not acknowledged");
    ok = 0;
    return;
  end
  i2c_send(8'(addr >> 8), ack, rise);
  if (!ack) tb_error("pointer high byte not acknowledged");
  i2c_send(8'(addr), ack, rise);
  if (!ack) tb_error("pointer low byte not acknowledged");
  i2c_pointer = addr & 16'hFFFF;
endtask

// Write bytes from a register address on; the model decides each acknowledge
task automatic i2c_write(int addr, bit [7:0] data[$]);
  /*verilator no_inline_task*/
  bit ok;
  i2c_write_acks.delete();
  i2c_address(addr, ok);
  if (ok) begin
    foreach (data[k]) begin
      bit ack;
      longint rise;
      i2c_write_t entry;
      bit level;

      // Send the byte, queued for the model at its eighth rise, then take the acknowledge
      entry.addr = i2c_pointer;
      entry.data = data[k];
      entry.serial = i2c_sequence++;
      for (int position = 7; position >= 0; position--) begin
        if (position == 0) begin
          i2c_queued = entry;
          i2c_queue_armed = 1'b1;
        end
        i2c_write_bit(data[k][position], rise);
      end
      i2c_read_bit(level);
      ack = ~level;
      if (!i2c_result_ready.exists(entry.serial)) begin
        tb_error($sformatf("write to %04h did not commit before its acknowledge", entry.addr));
      end else if (ack !== i2c_result_ack[entry.serial]) begin
        tb_error($sformatf("write of %02h to %04h: acknowledge %0b, model %0b", data[k], entry.addr,
                           ack, i2c_result_ack[entry.serial]));
      end
      if (!ack) i2c_refused++;
      i2c_write_acks.push_back(ack);
      i2c_result_ready.delete(entry.serial);
      i2c_result_ack.delete(entry.serial);
      i2c_pointer = (i2c_pointer + 1) & 16'hFFFF;
      i2c_bytes++;
    end
  end
  i2c_stop();
endtask

task automatic i2c_write_byte(int addr, int value);
  /*verilator no_inline_task*/
  bit [7:0] data[$];
  data.push_back(8'(value));
  i2c_write(addr, data);
endtask

// Read bytes from a register address on and compare each with the model
task automatic i2c_read(int addr, int count, output bit [7:0] data[$]);
  /*verilator no_inline_task*/
  bit ok;
  bit ack;
  longint rise;
  data.delete();
  i2c_address(addr, ok);
  if (ok) begin
    i2c_repeated_start();
    i2c_early_addr = i2c_pointer;
    i2c_early_on_ack_in = 1'b1;
    i2c_send({DEVICE_ADDR, 1'b1}, ack, rise);
    if (!ack) tb_error("device address for read not acknowledged");
    i2c_snapshot_lag = 1'b0;
    for (int k = 0; k < count; k++) begin
      bit [7:0] value;
      int expected;
      int early = i2c_early_value;
      i2c_flush(cyc);
      expected = aa_model_i2c_read(model, i2c_pointer);
      if (k < count - 1) begin
        i2c_early_addr = (i2c_pointer + 1) & 16'hFFFF;
        i2c_early_on_ack_out = 1'b1;
      end
      i2c_receive(k == count - 1, value);
      if (i2c_check_reads && !i2c_read_fits(i2c_pointer, value, 8'(early), 8'(expected))) begin
        tb_error($sformatf("read of %04h gave %02h, model %02h at the acknowledge rise and %02h after its fall",
                           i2c_pointer, value, 8'(early), 8'(expected)));
      end
      data.push_back(value);
      i2c_pointer = (i2c_pointer + 1) & 16'hFFFF;
      i2c_bytes++;
    end
  end
  i2c_stop();
endtask

// Read a 16-bit counter low byte first
task automatic read_counter(int index, output int value);
  /*verilator no_inline_task*/
  bit [7:0] data[$];
  i2c_read(`AA_ADDR_COUNTERS + 2 * index, 2, data);
  value = (data.size() == 2) ? {data[1], data[0]} : -1;
endtask

// Read consecutive counters in one transfer, each low byte first, so every
// value comes from the snapshot of its own low-byte read
task automatic read_counters(int first, int count, output int values[$]);
  /*verilator no_inline_task*/
  bit [7:0] data[$];
  values.delete();
  i2c_read(`AA_ADDR_COUNTERS + 2 * first, 2 * count, data);
  for (int k = 0; k < count; k++) values.push_back((data.size() == 2 * count) ? {data[2*k+1], data[2*k]} : -1);
endtask
