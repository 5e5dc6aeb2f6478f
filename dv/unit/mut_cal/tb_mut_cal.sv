// Cell calibration unit bench
`include "aa_defines.vh"

module tb_mut_cal;

  import "DPI-C" function void mut_cal_set(
    int lane,
    int code,
    int gain,
    int threshold
  );
  import "DPI-C" function void mut_cal_run();
  import "DPI-C" function int mut_cal_energy(int lane);
  import "DPI-C" function int mut_cal_sat(int lane);
  import "DPI-C" function int mut_cal_total();

  localparam int CELLS = `AA_NUM_CELLS;
  localparam int LINKS = `AA_NUM_LINKS;
  localparam int CROSSINGS = 3000;
  localparam int MAX_REPORTS = 10;
  localparam logic [`AA_PHASE_W-1:0] PH_LOAD = `AA_PHASE_W'(`AA_T_RX % `AA_CYCLES);
  localparam logic [`AA_PHASE_W-1:0] PH_CHECK = `AA_PHASE_W'(`AA_CYCLES - 1);

  logic clk;
  logic [`AA_PHASE_W-1:0] phase;
  logic [`AA_CODES_W-1:0] rx_codes = '0;
  logic [`AA_NUM_LINKS-1:0] rx_link_bad = '0;
  logic [`AA_BC_W-1:0] rx_bc = '0;
  logic [`AA_XST_W-1:0] rx_status = '0;
  logic [CELLS*`AA_GAIN_W-1:0] cal_gain = '0;
  logic [CELLS*`AA_THR_W-1:0] cal_thr = '0;
  wire [`AA_ES_W-1:0] cal_energy;
  wire [CELLS-1:0] cal_sat;
  wire [`AA_SUM_W-1:0] cal_total;
  wire [`AA_NUM_LINKS-1:0] cal_link_bad;
  wire [`AA_BC_W-1:0] cal_bc;
  wire [`AA_XST_W-1:0] cal_status;

  aa_cal u_dut (
      .clk         (clk),
      .phase       (phase),
      .rx_codes    (rx_codes),
      .rx_link_bad (rx_link_bad),
      .rx_bc       (rx_bc),
      .rx_status   (rx_status),
      .cal_gain    (cal_gain),
      .cal_thr     (cal_thr),
      .cal_energy  (cal_energy),
      .cal_sat     (cal_sat),
      .cal_total   (cal_total),
      .cal_link_bad(cal_link_bad),
      .cal_bc      (cal_bc),
      .cal_status  (cal_status)
  );

  initial begin
    clk = 1'b0;
    phase = '0;
    crossing = 0;
  end

  always #1 clk = ~clk;

  always @(posedge clk) phase <= (phase == `AA_PHASE_W'(`AA_CYCLES - 1)) ? '0 : phase + 1'b1;

  // Expected record of the crossing in flight
  logic [`AA_E_W-1:0] expect_energy[CELLS];
  logic expect_sat[CELLS];
  logic [`AA_SUM_W-1:0] expect_total;
  logic [`AA_NUM_LINKS-1:0] expect_link_bad;
  logic [`AA_BC_W-1:0] expect_bc;
  logic [`AA_XST_W-1:0] expect_status;

  int crossing;
  int errors = 0;
  int ties_at_threshold = 0;
  int suppressed = 0;
  int saturated = 0;

  // Pick a gain that often lands exactly on a rounding tie
  function automatic int pick_gain();
    case ($urandom_range(
        5
    ))
      0: return 2048;
      1: return 1024 * (2 * $urandom_range(1) + 1);
      2: return 4095;
      3: return $urandom_range(3) == 0 ? 0 : $urandom_range(4095);
      default: return $urandom_range(4095);
    endcase
  endfunction

  // Pick a cell code, sometimes at the maximum exponent
  function automatic int pick_code(int style);
    if (style == 0) return 127;
    if ($urandom_range(9) == 0) return 120 + $urandom_range(7);
    return $urandom_range(127);
  endfunction

  // Build the next crossing and ask the model for its result
  task automatic next_crossing();
    int code[CELLS];
    int gain[CELLS];
    int threshold[CELLS];
    int style;
    logic [LINKS-1:0] bad;

    style = $urandom_range(19);
    bad   = '0;
    for (int link = 0; link < LINKS; link++) bad[link] = ($urandom_range(9) == 0);

    // Zero the codes of bad links, as the receiver does
    for (int lane = 0; lane < CELLS; lane++) begin
      code[lane] = bad[lane/`AA_CELLS_PER_LINK] ? 0 : pick_code(style);
      gain[lane] = pick_gain();
      mut_cal_set(lane, code[lane], gain[lane], 0);
    end
    mut_cal_run();

    // Place thresholds on, just above and just below the calibrated energy
    for (int lane = 0; lane < CELLS; lane++) begin
      int energy = mut_cal_energy(lane);
      case ($urandom_range(
          5
      ))
        0: threshold[lane] = energy;
        1: threshold[lane] = energy + 1;
        2: threshold[lane] = (energy > 0) ? energy - 1 : 0;
        3: threshold[lane] = $urandom_range(32'h3FFFF);
        default: threshold[lane] = 0;
      endcase
      if (threshold[lane] > 32'h3FFFF) threshold[lane] = 32'h3FFFF;
      if ((threshold[lane] == energy) && (energy != 0)) ties_at_threshold++;
      if (energy < threshold[lane]) suppressed++;
      mut_cal_set(lane, code[lane], gain[lane], threshold[lane]);
    end
    mut_cal_run();

    // Drive the record and keep the expected result
    for (int lane = 0; lane < CELLS; lane++) begin
      rx_codes[`AA_CODE_W*lane+:`AA_CODE_W] <= `AA_CODE_W'(code[lane]);
      cal_gain[`AA_GAIN_W*lane+:`AA_GAIN_W] <= `AA_GAIN_W'(gain[lane]);
      cal_thr[`AA_THR_W*lane+:`AA_THR_W] <= `AA_THR_W'(threshold[lane]);
      expect_energy[lane] = `AA_E_W'(mut_cal_energy(lane));
      expect_sat[lane] = mut_cal_sat(lane) != 0;
      if (expect_sat[lane]) saturated++;
    end
    expect_total = `AA_SUM_W'(mut_cal_total());
    expect_link_bad = bad;
    expect_bc = `AA_BC_W'($urandom);
    expect_status = `AA_XST_W'($urandom) & ~(`AA_XST_W'(1) << `AA_XST_CELL_SAT);
    rx_link_bad <= bad;
    rx_bc <= expect_bc;
    rx_status <= expect_status;
    for (int lane = 0; lane < CELLS; lane++) begin
      if (expect_sat[lane]) expect_status[`AA_XST_CELL_SAT] = 1'b1;
    end
  endtask

  // Report a mismatch, up to a limit
  task automatic report(string what, logic [31:0] got, logic [31:0] want);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("crossing %0d: %s is %0d, model gives %0d", crossing, what, got, want);
    end
  endtask

  // Compare the registered record with the model
  task automatic check_crossing();
    for (int lane = 0; lane < CELLS; lane++) begin
      if (cal_energy[`AA_E_W*lane+:`AA_E_W] != expect_energy[lane]) begin
        report($sformatf("cell %0d energy", lane), 32'(cal_energy[`AA_E_W*lane+:`AA_E_W]),
               32'(expect_energy[lane]));
      end
      if (cal_sat[lane] != expect_sat[lane]) begin
        report($sformatf("cell %0d saturation", lane), 32'(cal_sat[lane]), 32'(expect_sat[lane]));
      end
    end
    if (cal_total != expect_total) report("total", 32'(cal_total), 32'(expect_total));
    if (cal_link_bad != expect_link_bad)
      report("link-bad bits", 32'(cal_link_bad), 32'(expect_link_bad));
    if (cal_bc != expect_bc) report("BC", 32'(cal_bc), 32'(expect_bc));
    if (cal_status != expect_status) report("status", 32'(cal_status), 32'(expect_status));
  endtask

  // Load a crossing at the receiver phase and check it at the end of the crossing
  always @(posedge clk) begin
    if (phase == PH_LOAD) begin
      next_crossing();
    end
    if (phase == PH_CHECK) begin
      check_crossing();
      crossing <= crossing + 1;
      if ((crossing + 1) % 500 == 0) begin
        $display("mut_cal: %0d crossings checked, %0d errors", crossing + 1, errors);
      end
    end
  end

  // Run the crossings and require every corner to have occurred
  initial begin
    $display("mut_cal: start, %0d crossings", CROSSINGS);
    wait (crossing == CROSSINGS);
    $display("mut_cal: %0d thresholds equal to the energy, %0d cells suppressed, %0d saturated",
             ties_at_threshold, suppressed, saturated);
    if (ties_at_threshold == 0 || suppressed == 0 || saturated == 0) begin
      $fatal(1, "FAIL mut_cal: the stimulus missed a threshold tie, a suppression or a saturation");
    end
    if (errors != 0) $fatal(1, "FAIL mut_cal: %0d mismatches", errors);
    $display("PASS mut_cal");
    $finish;
  end

endmodule
