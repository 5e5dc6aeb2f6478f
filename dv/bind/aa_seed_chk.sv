// Seed finder checker
`include "aa_defines.vh"

module aa_seed_chk (
    input logic clk,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [`AA_ES_W-1:0] cal_energy,
    input logic [`AA_NUM_CELLS-1:0] cal_sat,
    input logic [`AA_SUM_W-1:0] cal_total,
    input logic [`AA_NUM_LINKS-1:0] cal_link_bad,
    input logic [`AA_BC_W-1:0] cal_bc,
    input logic [`AA_XST_W-1:0] cal_status,
    input logic [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx,
    input logic [`AA_NUM_CLUS-1:0] seed_valid,
    input logic [`AA_ES_W-1:0] seed_energy,
    input logic [`AA_NUM_CELLS-1:0] seed_sat,
    input logic [`AA_SUM_W-1:0] seed_total,
    input logic [`AA_NUM_LINKS-1:0] seed_link_bad,
    input logic [`AA_BC_W-1:0] seed_bc,
    input logic [`AA_XST_W-1:0] seed_status
);

  localparam logic [`AA_PHASE_W-1:0] PH_FIRST = `AA_PHASE_W'(`AA_WIN_CLU_SEED % `AA_CYCLES);
  localparam logic [`AA_PHASE_W-1:0] PH_OUT = `AA_PHASE_W'(`AA_T_SEED % `AA_CYCLES);

  localparam int PRIME_CYCLES = 3 * `AA_CYCLES;

  logic [1:0] settle;
  logic [`AA_PHASE_W-1:0] last_phase;
  logic phase_jumped;
  int regular;
  logic settled;
  logic primed;
  logic [`AA_E_W-1:0] slot_energy[`AA_NUM_CLUS];
  logic [`AA_CELL_IDX_W-1:0] slot_index[`AA_NUM_CLUS];

  initial begin
    settle  = 2'd0;
    regular = 0;
  end

  // Wait for $past, then for three crossings of regular phase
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

  // Look up the seed energies
  always_comb begin
    for (int k = 0; k < `AA_NUM_CLUS; k++) begin
      slot_index[k]  = seed_idx[`AA_CELL_IDX_W*k+:`AA_CELL_IDX_W];
      slot_energy[k] = seed_energy[`AA_E_W*slot_index[k]+:`AA_E_W];
    end
  end

  // Record registers load only at their phase
  a_record_phase :
  assert property (@(posedge clk) disable iff (!settled) !$stable(
      {seed_idx, seed_valid, seed_energy, seed_sat, seed_total, seed_link_bad, seed_bc, seed_status}
  ) |-> $past(
      phase
  ) == PH_OUT);

  // The calibration record holds through the window, relocks aside
  a_input_window :
  assert property (@(posedge clk) disable iff (!settled) !$stable(
      {cal_energy, cal_sat, cal_total, cal_link_bad, cal_bc, cal_status}
  ) && !phase_jumped |-> phase == PH_FIRST);

  // Seeds are packed, ranked and non-zero
  for (genvar k = 0; k < `AA_NUM_CLUS; k++) begin : g_slot
    a_seed_nonzero :
    assert property (@(posedge clk) disable iff (!primed) seed_valid[k] |-> slot_energy[k] != '0);
    a_empty_zero :
    assert property (@(posedge clk) disable iff (!primed) !seed_valid[k] |-> slot_index[k] == '0);
    if (k > 0) begin : g_ranked
      a_packed :
      assert property (@(posedge clk) disable iff (!primed) seed_valid[k] |-> seed_valid[k-1]);
      a_order :
      assert property (@(posedge clk) disable iff (!primed)
          seed_valid[k] |-> (slot_energy[k-1] > slot_energy[k]) ||
                            ((slot_energy[k-1] == slot_energy[k]) &&
                             (slot_index[k-1] < slot_index[k])));
    end
  end

  // Overflow needs three seeds
  a_overflow_full :
  assert property (@(posedge clk) disable iff (!primed)
      seed_status[`AA_XST_SEED_OVF] |-> &seed_valid);

endmodule

bind aa_seed aa_seed_chk u_seed_chk (
    .clk          (clk),
    .phase        (phase),
    .cal_energy   (cal_energy),
    .cal_sat      (cal_sat),
    .cal_total    (cal_total),
    .cal_link_bad (cal_link_bad),
    .cal_bc       (cal_bc),
    .cal_status   (cal_status),
    .seed_idx     (seed_idx),
    .seed_valid   (seed_valid),
    .seed_energy  (seed_energy),
    .seed_sat     (seed_sat),
    .seed_total   (seed_total),
    .seed_link_bad(seed_link_bad),
    .seed_bc      (seed_bc),
    .seed_status  (seed_status)
);
