// Reset from unknown state
`timescale 1ps / 1ps
`include "aa_defines.vh"

module aa_gate_reset_tb;

  localparam HALF_PERIOD = 893;
  localparam RESET_SAMPLES = 2;
  localparam I2C_HALF = 100;
  localparam I2C_SETUP = 50;
  localparam [6:0] DEVICE_ADDR = 7'h2C;

  // Register defaults of the specification
  localparam [7:0] ID_RESET = 8'hA7;
  localparam [7:0] REVISION_RESET = 8'h03;
  localparam [7:0] STATUS_UNLOCKED = 8'h00;
  localparam [7:0] STATUS_LOCKED_FILLED = 8'h05;

  reg                    clk;
  reg                    rst;
  reg                    s_strobe;
  reg  [`AA_LINKS_W-1:0] s_link_data;
  reg  [ `AA_FCMD_W-1:0] s_fcmd;
  reg                    scl_drive;
  reg                    sda_drive;
  wire                   i2c_scl;
  wire                   i2c_sda;
  wire                   i2c_sda_oe;
  wire [  `AA_OUT_W-1:0] m_data;
  wire                   m_valid;

  // Open-drain bus
  assign i2c_scl = scl_drive;
  assign i2c_sda = sda_drive & ~i2c_sda_oe;

  aa_top dut (
      .clk        (clk),
      .rst        (rst),
      .s_strobe   (s_strobe),
      .s_link_data(s_link_data),
      .s_fcmd     (s_fcmd),
      .i2c_scl    (i2c_scl),
      .i2c_sda    (i2c_sda),
      .i2c_sda_oe (i2c_sda_oe),
      .m_data     (m_data),
      .m_valid    (m_valid)
  );

  integer cycle;
  integer errors;
  integer counter_count;
  integer first_counter;
  integer lock_cycle;
  integer pulses;
  reg     target_may_drive;
  reg     outputs_checked;
  reg     first_known_seen;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Header of crossing n after reset, with no BC0 and empty cells
  function [`AA_OUT_W-1:0] empty_output;
    input integer crossing;
    reg [11:0] bc;
    begin
      bc = crossing % (`AA_ORBIT_LAST_RESET + 1);
      empty_output = {96'b0, bc, 1'b1, 19'b0};
    end
  endfunction

  // Expected outputs after the lock strobe: nine fill slots of zero words,
  // then the output of the lock crossing ten crossings after it
  reg                 valid_expected;
  reg [`AA_OUT_W-1:0] data_expected;
  integer             since_lock;

  always @(posedge clk) begin
    #(HALF_PERIOD / 2);
    if (!first_known_seen && m_valid !== 1'bx && i2c_sda_oe !== 1'bx && ^m_data !== 1'bx) begin
      first_known_seen = 1'b1;
      $display("[%0d] m_valid, i2c_sda_oe and m_data known", cycle);
    end
    valid_expected = 1'b0;
    data_expected = {`AA_OUT_W{1'b0}};
    if (lock_cycle >= 0 && cycle > lock_cycle) begin
      since_lock = cycle - lock_cycle;
      valid_expected = (since_lock % `AA_CYCLES == 0);
      if (since_lock / `AA_CYCLES >= 10) data_expected = empty_output(since_lock / `AA_CYCLES - 10);
    end
    if (outputs_checked) begin
      if (m_valid !== valid_expected) report_error("m_valid differs", {127'b0, m_valid});
      if (m_data !== data_expected) report_error("m_data differs", m_data);
      if (i2c_sda_oe === 1'bx || i2c_sda_oe === 1'bz) report_error("i2c_sda_oe is unknown", 128'b0);
      if (!target_may_drive && i2c_sda_oe !== 1'b0) report_error("i2c_sda_oe is not low", 128'b0);
      if (m_valid === 1'b1) pulses = pulses + 1;
    end
  end

  // Strobe every crossing from the lock on, with good link words and no command
  always @(posedge clk) begin
    #(HALF_PERIOD / 2);
    s_strobe = (lock_cycle >= 0 && cycle >= lock_cycle && (cycle - lock_cycle) % `AA_CYCLES == 0);
  end

  task report_error;
    input [8*40-1:0] text;
    input [`AA_OUT_W-1:0] value;
    begin
      errors = errors + 1;
      if (errors <= 20) $display("[%0d] ERROR %0s (%h)", cycle, text, value);
    end
  endtask

  // Wait a number of cycles, acting just after the clock edge
  task i2c_wait;
    input integer cycles;
    begin
      repeat (cycles) @(posedge clk);
      #2;
    end
  endtask

  task i2c_start;
    begin
      sda_drive = 1'b0;
      i2c_wait(I2C_HALF);
      scl_drive = 1'b0;
    end
  endtask

  task i2c_repeated_start;
    begin
      i2c_wait(I2C_SETUP);
      sda_drive = 1'b1;
      i2c_wait(I2C_HALF - I2C_SETUP);
      scl_drive = 1'b1;
      i2c_wait(I2C_HALF);
      i2c_start;
    end
  endtask

  task i2c_stop;
    begin
      i2c_wait(I2C_SETUP);
      sda_drive = 1'b0;
      i2c_wait(I2C_HALF - I2C_SETUP);
      scl_drive = 1'b1;
      i2c_wait(I2C_HALF);
      sda_drive = 1'b1;
      i2c_wait(I2C_HALF);
    end
  endtask

  task i2c_bit;
    input value;
    output sampled;
    begin
      i2c_wait(I2C_SETUP);
      sda_drive = value;
      i2c_wait(I2C_HALF - I2C_SETUP);
      scl_drive = 1'b1;
      i2c_wait(I2C_HALF / 2);
      sampled = i2c_sda;
      i2c_wait(I2C_HALF - I2C_HALF / 2);
      scl_drive = 1'b0;
    end
  endtask

  // Give the target the filter delay to release SDA after SCL falls
  task release_wait;
    begin
      i2c_wait(I2C_SETUP);
      target_may_drive = 1'b0;
    end
  endtask

  // Send a byte; the target may drive only in the acknowledge bit
  task i2c_send;
    input [7:0] value;
    output ack;
    integer position;
    reg level;
    begin
      for (position = 7; position >= 0; position = position - 1) i2c_bit(value[position], level);
      target_may_drive = 1'b1;
      i2c_bit(1'b1, level);
      ack = (level === 1'b0);
      if (level !== 1'b0 && level !== 1'b1) report_error("acknowledge is unknown", 128'b0);
      release_wait;
    end
  endtask

  task i2c_receive;
    input last;
    output [7:0] value;
    integer position;
    reg level;
    begin
      target_may_drive = 1'b1;
      for (position = 7; position >= 0; position = position - 1) begin
        i2c_bit(1'b1, level);
        value[position] = level;
      end
      release_wait;
      i2c_bit(last, level);
    end
  endtask

  // Set the pointer, then read bytes with auto-increment
  reg [7:0] read_data[0:63];

  task i2c_read;
    input [15:0] address;
    input integer count;
    integer index;
    reg ack;
    begin
      i2c_start;
      i2c_send({DEVICE_ADDR, 1'b0}, ack);
      if (!ack) report_error("device address not acknowledged", 128'b0);
      i2c_send(address[15:8], ack);
      if (!ack) report_error("pointer high not acknowledged", 128'b0);
      i2c_send(address[7:0], ack);
      if (!ack) report_error("pointer low not acknowledged", 128'b0);
      i2c_repeated_start;
      i2c_send({DEVICE_ADDR, 1'b1}, ack);
      if (!ack) report_error("read address not acknowledged", 128'b0);
      for (index = 0; index < count; index = index + 1) i2c_receive(index == count - 1, read_data[index]);
      i2c_stop;
    end
  endtask

  task expect_byte;
    input [15:0] address;
    input [7:0] value;
    input [7:0] expected;
    begin
      if (value !== expected) begin
        errors = errors + 1;
        $display("[%0d] ERROR register %04h reads %b, expected %02h", cycle, address, value, expected);
      end
    end
  endtask

  integer index;
  reg [15:0] counter_value;

  initial begin
    cycle = 0;
    errors = 0;
    pulses = 0;
    lock_cycle = -1;
    target_may_drive = 1'b0;
    outputs_checked = 1'b0;
    first_known_seen = 1'b0;
    if (!$value$plusargs("counters=%d", counter_count)) counter_count = `AA_NUM_COUNTERS;
    if (!$value$plusargs("first_counter=%d", first_counter)) first_counter = 0;

    // Hold reset from power-up with idle inputs and good link words
    rst = 1'b1;
    s_strobe = 1'b0;
    s_link_data = {`AA_NUM_LINKS{32'h1000_0000}};
    s_fcmd = 8'h80;
    scl_drive = 1'b1;
    sda_drive = 1'b1;
    $display("[0] shortest reset, %0d high samples, from unknown state", RESET_SAMPLES);

    // Release reset just after the last high sample and check the outputs
    // from the first cycle of reset on
    repeat (RESET_SAMPLES) @(posedge clk);
    #100;
    rst = 1'b0;
    outputs_checked = 1'b1;
    #(HALF_PERIOD / 2);
    $display("[%0d] first cycle of reset: m_valid %b, i2c_sda_oe %b, m_data %h", cycle, m_valid, i2c_sda_oe,
             m_data);
    @(posedge clk);
    #(HALF_PERIOD / 2);
    $display("[%0d] last cycle of reset: m_valid %b, i2c_sda_oe %b, m_data %h", cycle, m_valid, i2c_sda_oe,
             m_data);
    i2c_wait(40);

    // Read the identity, control and status registers before the lock, with
    // LOCKED and FILL_DONE clear
    $display("[%0d] reading ID, REVISION, CTRL and STATUS before the lock", cycle);
    i2c_read(`AA_ADDR_ID, 4);
    expect_byte(`AA_ADDR_ID, read_data[0], ID_RESET);
    expect_byte(`AA_ADDR_REVISION, read_data[1], REVISION_RESET);
    expect_byte(`AA_ADDR_CTRL, read_data[2], 8'h00);
    expect_byte(`AA_ADDR_STATUS, read_data[3], STATUS_UNLOCKED);

    // Lock the phase with a strobe at the next check point
    @(posedge clk);
    #(HALF_PERIOD / 4);
    lock_cycle = cycle + 1;
    $display("[%0d] locking at cycle %0d", cycle, lock_cycle);
    i2c_wait(200);

    // Read the identity, control and status registers
    $display("[%0d] reading ID, REVISION, CTRL and STATUS", cycle);
    i2c_read(`AA_ADDR_ID, 4);
    expect_byte(`AA_ADDR_ID, read_data[0], ID_RESET);
    expect_byte(`AA_ADDR_REVISION, read_data[1], REVISION_RESET);
    expect_byte(`AA_ADDR_CTRL, read_data[2], 8'h00);
    expect_byte(`AA_ADDR_STATUS, read_data[3], STATUS_LOCKED_FILLED);
    $display("[%0d] STATUS %b (LOCKED %b, BC_SYNCED %b, FILL_DONE %b, ACTIVE_BANK %b, ARMED %b)", cycle,
             read_data[3], read_data[3][0], read_data[3][1], read_data[3][2], read_data[3][3],
             read_data[3][4]);

    // Read the counters low byte first
    if (counter_count > 0) begin
      $display("[%0d] reading counters %0d to %0d", cycle, first_counter, first_counter + counter_count - 1);
      i2c_read(`AA_ADDR_COUNTERS + 2 * first_counter, 2 * counter_count);
      for (index = 0; index < counter_count; index = index + 1) begin
        counter_value = {read_data[2*index+1], read_data[2*index]};
        expect_byte(`AA_ADDR_COUNTERS + 2 * (first_counter + index), read_data[2*index], 8'h00);
        expect_byte(`AA_ADDR_COUNTERS + 2 * (first_counter + index) + 1, read_data[2*index+1], 8'h00);
      end
      $display("[%0d] counters read", cycle);
    end
    if (counter_count < `AA_NUM_COUNTERS) begin
      $display("[%0d] ERROR only %0d of %0d counters read", cycle, counter_count, `AA_NUM_COUNTERS);
      errors = errors + 1;
    end

    i2c_wait(20);
    $display("[%0d] %0d m_valid pulses since the lock", cycle, pulses);
    if (errors == 0) begin
      $display("[%0d] PASS gate_reset", cycle);
    end else begin
      $display("[%0d] FAIL gate_reset with %0d errors", cycle, errors);
    end
    $finish;
  end

endmodule
