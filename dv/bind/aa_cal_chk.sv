// Cell calibration checker
`include "aa_defines.vh"

module aa_cal_chk (
    input logic clk,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [`AA_CODES_W-1:0] rx_codes,
    input logic [`AA_NUM_LINKS-1:0] rx_link_bad,
    input logic [`AA_BC_W-1:0] rx_bc,
    input logic [`AA_XST_W-1:0] rx_status,
    input logic [`AA_ES_W-1:0] cal_energy,
    input logic [`AA_NUM_CELLS-1:0] cal_sat,
    input logic [`AA_SUM_W-1:0] cal_total,
    input logic [`AA_NUM_LINKS-1:0] cal_link_bad,
    input logic [`AA_BC_W-1:0] cal_bc,
    input logic [`AA_XST_W-1:0] cal_status
);

  localparam logic [`AA_PHASE_W-1:0] PH_FIRST = `AA_PHASE_W'((`AA_T_RX + 1) % `AA_CYCLES);
  localparam logic [`AA_PHASE_W-1:0] PH_OUT = `AA_PHASE_W'(`AA_T_CAL % `AA_CYCLES);
  localparam int PRIME_CYCLES = 2 * `AA_CYCLES;
  localparam int LINK_CELLS_W = `AA_CELLS_PER_LINK * `AA_E_W;

  logic [1:0] settle;
  logic [`AA_PHASE_W-1:0] last_phase;
  logic phase_jumped;
  int regular;
  logic settled;
  logic primed;
  logic [`AA_SUM_W-1:0] energy_sum;

  initial begin
    settle  = 2'd0;
    regular = 0;
  end

  // Wait for $past, then for two crossings of regular phase
  always @(posedge clk) begin
    if (settle != 2'd3) settle <= settle + 2'd1;
    last_phase <= phase;
    if (phase == ((last_phase == `AA_PHASE_W'(`AA_CYCLES - 1)) ? '0 : last_phase + 1'b1)) begin
      if (regular < PRIME_CYCLES) regular <= regular + 1;
    end else begin
      regular <= 0;
    end
  end

  assign settled = (settle == 2'd3);
  assign primed = settled && (regular >= PRIME_CYCLES);

  // In the relock cycle the units still run on the old phase, so a stage that
  // loads there shows its change in the first cycle after the jump. That load
  // belongs to a crossing that is flushed.
  assign phase_jumped = (phase != ((last_phase == `AA_PHASE_W'(`AA_CYCLES - 1)) ? '0 :
                                   last_phase + 1'b1));

  // Add the energies
  always_comb begin
    energy_sum = '0;
    for (int i = 0; i < `AA_NUM_CELLS; i++) begin
      energy_sum = energy_sum + `AA_SUM_W'(cal_energy[`AA_E_W*i+:`AA_E_W]);
    end
  end

  // Record registers load only at their phase
  a_record_phase :
  assert property (@(posedge clk) disable iff (!settled) !$stable(
      {cal_energy, cal_sat, cal_total, cal_link_bad, cal_bc, cal_status}
  ) |-> $past(
      phase
  ) == PH_OUT);

  // The receiver record holds through the window, relocks aside
  a_input_window :
  assert property (@(posedge clk) disable iff (!settled) !$stable(
      {rx_codes, rx_link_bad, rx_bc, rx_status}
  ) && !phase_jumped |-> phase == PH_FIRST);

  // The total is the sum of the cells
  a_total :
  assert property (@(posedge clk) disable iff (!primed) cal_total == energy_sum);

  // The status flags any saturated cell
  a_sat_status :
  assert property (@(posedge clk) disable iff (!primed) cal_status[`AA_XST_CELL_SAT] == (|cal_sat));

  // Saturated cells sit at full scale
  for (genvar i = 0; i < `AA_NUM_CELLS; i++) begin : g_cell
    a_sat_full :
    assert property (@(posedge clk) disable iff (!primed)
        cal_sat[i] |-> cal_energy[`AA_E_W*i+:`AA_E_W] == `AA_E_MAX);
  end

  // Bad links carry no energy
  for (genvar link = 0; link < `AA_NUM_LINKS; link++) begin : g_link
    a_bad_zero :
    assert property (@(posedge clk) disable iff (!primed)
        cal_link_bad[link] |-> cal_energy[LINK_CELLS_W*link+:LINK_CELLS_W] == '0);
  end

endmodule

bind aa_cal aa_cal_chk u_cal_chk (
    .clk         (clk),
    .phase       (phase),
    .rx_codes    (rx_codes),
    .rx_link_bad (rx_link_bad),
    .rx_bc       (rx_bc),
    .rx_status   (rx_status),
    .cal_energy  (cal_energy),
    .cal_sat     (cal_sat),
    .cal_total   (cal_total),
    .cal_link_bad(cal_link_bad),
    .cal_bc      (cal_bc),
    .cal_status  (cal_status)
);
