// Aachen-MLP top-level testbench
`timescale 1ps / 1ps
`include "aa_defines.vh"

module aa_tb;

  `include "aa_model_dpi.svh"

  localparam int HALF_PERIOD = 893;
  localparam int LINKS = `AA_NUM_LINKS;
  localparam int CELLS = `AA_NUM_CELLS;
  localparam int XC = `AA_CYCLES;
  localparam int LATENCY = `AA_LATENCY;
  localparam bit [6:0] DEVICE_ADDR = 7'h2C;

  // Device ports
  logic                   clk;
  logic                   rst;
  logic                   s_strobe;
  logic [`AA_LINKS_W-1:0] s_link_data;
  logic [ `AA_FCMD_W-1:0] s_fcmd;
  logic                   scl_drive;
  logic                   sda_drive;
  wire                    i2c_scl;
  wire                    i2c_sda;
  wire                    i2c_sda_oe;
  wire  [  `AA_OUT_W-1:0] m_data;
  wire                    m_valid;

  // Open-drain bus: the pin is low when either side pulls it
  assign i2c_scl = scl_drive;
  assign i2c_sda = sda_drive & ~i2c_sda_oe;

  // A netlist has the default device address and no parameter
`ifdef AA_TB_GATE
  aa_top dut (
`else
  aa_top #(
      .I2C_ADDR(DEVICE_ADDR)
  ) dut (
`endif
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

  // Clock and cycle count
  longint cyc;

  // The clock falls 1 ps after it rises, at the time point where the stimulus is
  // driven, because the design uses rising edges only and a falling edge of its own
  // would make Verilator evaluate the design once more in every cycle. The netlist
  // bench keeps an even duty cycle.
  initial begin
    clk = 1'b0;
`ifdef AA_TB_GATE
    forever #HALF_PERIOD clk = ~clk;
`else
    forever begin
      #HALF_PERIOD clk = 1'b1;
      #1 clk = 1'b0;
      #(HALF_PERIOD - 1);
    end
`endif
  end

  initial cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // Wait for the next time that lies the given number of picoseconds after a
  // rising edge. A loop that has nothing to do waits on its enable first, so
  // its time point costs no evaluation of the design.
  task automatic wait_edge_offset(int offset);
    int since_edge = int'(($time + HALF_PERIOD) % (2 * HALF_PERIOD));
    int delay = offset - since_edge;
    if (delay <= 0) delay += 2 * HALF_PERIOD;
    #(delay);
  endtask

`ifndef AA_TB_GATE
  // Give the bound checkers the reset of the trees as this bench drives it.
  // Each of three synchronizers samples rst in two chains of two flops and is
  // set only while both chains are, and every tree is the majority of the
  // three, so the trees follow rst two edges late. Chain 2s+c is chain c of
  // synchronizer s. A chain whose bit of chain_late is set at an edge keeps its
  // first stage there, as a first stage that resolves a cycle late does, which
  // the reset tests force in the design at that edge. A chain whose bit of
  // chain_flipped is set has its output inverted, which the reset tests set
  // while an upset they flipped into the design holds that output wrong.
  localparam int RESET_SYNCS = 3;
  localparam int RESET_CHAINS = 2 * RESET_SYNCS;
  logic [1:0] chain_samples[RESET_CHAINS];
  logic [RESET_CHAINS-1:0] chain_late;
  logic [RESET_CHAINS-1:0] chain_flipped;
  logic [RESET_SYNCS-1:0] sync_samples;
  initial begin
    foreach (chain_samples[chain]) chain_samples[chain] = 2'b00;
    chain_late = '0;
    chain_flipped = '0;
  end
  always @(posedge clk) begin
    foreach (chain_samples[chain]) begin
      chain_samples[chain] <= {chain_samples[chain][0], chain_late[chain] ? chain_samples[chain][0] : rst};
    end
  end
  always_comb begin
    for (int sync = 0; sync < RESET_SYNCS; sync++) begin
      sync_samples[sync] = (chain_samples[2*sync][1] ^ chain_flipped[2*sync]) &
                           (chain_samples[2*sync+1][1] ^ chain_flipped[2*sync+1]);
    end
    aa_chk_pkg::tb_reset = (sync_samples[0] & sync_samples[1]) | (sync_samples[1] & sync_samples[2]) |
                           (sync_samples[0] & sync_samples[2]);
  end
`endif

  // Model handle and run options
  chandle model;
  string test_name;
  int seed;
  longint max_cycles;
  int errors;
  bit test_ready;

  // The tasks that many tests share carry /*verilator no_inline_task*/, so each is one
  // function or coroutine that the tests call instead of a copy in every test process
  // (see the verification plan, CI time). Verilator 5.052 takes no no_inline rule for a
  // task from a control file. It reports such a task as IMPURE, because it reads and
  // writes the bench's variables; the logs and the coverage of the tests are the same as
  // with the tasks inlined. A task that forces or releases a design signal stays inlined,
  // because Verilator stops on that signal (BLKANDNBLK) when the force is in a function.
  // verilator lint_off IMPURE
  `include "aa_tb_grid.svh"
  `include "aa_tb_stim.svh"
  `include "aa_tb_i2c.svh"
  `include "aa_tb_score.svh"
  `include "aa_tb_banks.svh"
  `include "aa_tb_probe.svh"
  `include "aa_tb_inject.svh"
  `include "aa_tb_tests.svh"
`ifdef AA_TB_GATE
  `include "aa_tb_gate.svh"
`else
  `include "aa_tb_cover.svh"
  `include "aa_tb_tests_reset.svh"
`endif
  `include "aa_tb_glitch.svh"
`ifndef AA_TB_GATE
  `include "aa_tb_tests_swap.svh"
  `include "aa_tb_tests_corner.svh"
  `include "aa_tb_tests_bringup.svh"
  `include "aa_tb_tests_crc.svh"
  `include "aa_tb_tests_crc_upset.svh"
  `include "aa_tb_tests_pos.svh"
  `include "aa_tb_tests_pos_accuracy.svh"
`endif

  // Report an error, printing the first few in full
  string first_error_note;

  function automatic void tb_error(string msg);
    /*verilator no_inline_task*/
    errors++;
    if (first_error_note == "") first_error_note = $sformatf("[%0d] %s", cyc, msg);
    if (errors <= 20) $display("[%0d] ERROR %s", cyc, msg);
  endfunction

  // Stop a hung run
  initial begin
    wait (max_cycles > 0);
    wait (cyc >= max_cycles);
    $display("[%0d] ERROR cycle watchdog expired in test %s", cyc, test_name);
    $display("FAIL %s", test_name);
    $fatal(1, "watchdog");
  end

  // Pick and run the test
  initial begin
    errors = 0;
    max_cycles = 0;
    test_ready = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "empty";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = aa_model_new();
    stim_init();
    $display("[%0d] test %s seed %0d", cyc, test_name, seed);
`ifdef AA_TB_GATE
    if (!known_gate_test(test_name)) begin
`else
    if (!known_test(test_name) && !known_reset_test(test_name) && !known_corner_test(test_name) &&
        !known_bringup_test(test_name) && !known_crc_test(test_name) && !known_crc_upset_test(test_name) &&
        !known_pos_test(test_name) && !known_pos_accuracy_test(test_name)) begin
`endif
      tb_error($sformatf("unknown test %s", test_name));
      $fatal(1, "unknown test");
    end
    test_ready = 1'b1;
  end

endmodule
