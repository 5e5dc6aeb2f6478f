// Link receiver checker
`include "aa_defines.vh"

module aa_rx_chk (
    input logic clk,
    input logic rst,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [`AA_CODES_W-1:0] rx_codes,
    input logic [`AA_NUM_LINKS-1:0] rx_link_bad,
    input logic [`AA_BC_W-1:0] rx_bc,
    input logic [`AA_XST_W-1:0] rx_status,
    input logic [`AA_NUM_LINKS-1:0] rx_link_err,
    input logic [`AA_NUM_LINKS-1:0] rx_misaligned,
    input logic [`AA_DELAYS_W-1:0] rx_offset,
    input logic bc0_taken
);

  localparam logic [`AA_PHASE_W-1:0] PH_CHECK = `AA_PHASE_W'(2);
  localparam logic [`AA_PHASE_W-1:0] PH_OUT = `AA_PHASE_W'(`AA_T_RX % `AA_CYCLES);
  localparam int PRIME_CYCLES = 2 * `AA_CYCLES;
  localparam int LINK_CELLS_W = `AA_CELLS_PER_LINK * `AA_CODE_W;

  logic [1:0] settle;
  logic [`AA_PHASE_W-1:0] last_phase;
  int regular;
  logic settled;
  logic primed;

  initial begin
    settle  = 2'd0;
    regular = 0;
  end

  // Wait for $past, then for two crossings of regular phase after reset
  always @(posedge clk) begin
    if (settle != 2'd3) settle <= settle + 2'd1;
    last_phase <= phase;
    if (rst) begin
      regular <= 0;
    end else if (phase == ((last_phase == `AA_PHASE_W'(`AA_CYCLES - 1)) ? '0 :
                           last_phase + 1'b1)) begin
      if (regular < PRIME_CYCLES) regular <= regular + 1;
    end else begin
      regular <= 0;
    end
  end

  assign settled = (settle == 2'd3);
  assign primed  = settled && (regular >= PRIME_CYCLES);

  // Record registers load only at their phase
  a_record_phase :
  assert property (@(posedge clk) disable iff (!settled) !$stable(
      {rx_codes, rx_link_bad, rx_bc, rx_status}
  ) |-> $past(
      phase
  ) == PH_OUT);

  // Misalignment state moves only at the check or in reset
  a_state_phase :
  assert property (@(posedge clk) disable iff (!settled) !$stable(
      {rx_misaligned, rx_offset}
  ) |-> $past(
      phase
  ) == PH_CHECK || $past(
      rst
  ));

  // Link errors pulse once, in the cycle after the record loads
  a_error_pulse :
  assert property (@(posedge clk) disable iff (!settled || rst) (|rx_link_err) |-> $past(
      phase
  ) == PH_OUT);

  a_error_status :
  assert property (@(posedge clk) disable iff (!primed) $past(
      phase
  ) == PH_OUT |-> rx_status[`AA_XST_LINK_ERR] == (|rx_link_err));

  for (genvar link = 0; link < `AA_NUM_LINKS; link++) begin : g_link
    // Errored links are bad, and bad links carry no cells
    a_error_bad :
    assert property (@(posedge clk) disable iff (!primed) rx_link_err[link] |-> rx_link_bad[link]);

    a_bad_zero :
    assert property (@(posedge clk) disable iff (!primed)
        rx_link_bad[link] |-> rx_codes[LINK_CELLS_W*link+:LINK_CELLS_W] == '0);

    // A link becomes misaligned only in a crossing that carries BC0
    a_misalign_at_bc0 :
    assert property (@(posedge clk) disable iff (!settled || rst)
        $rose(rx_misaligned[link]) |-> $past(bc0_taken));

    // An aligned link has no offset
    a_offset_clear :
    assert property (@(posedge clk) disable iff (!primed)
        !rx_misaligned[link] |->
        rx_offset[`AA_DELAY_W*link+:`AA_DELAY_W] == '0);
  end

endmodule

bind aa_rx aa_rx_chk u_rx_chk (
    .clk          (clk),
    .rst          (rst),
    .phase        (phase),
    .rx_codes     (rx_codes),
    .rx_link_bad  (rx_link_bad),
    .rx_bc        (rx_bc),
    .rx_status    (rx_status),
    .rx_link_err  (rx_link_err),
    .rx_misaligned(rx_misaligned),
    .rx_offset    (rx_offset),
    .bc0_taken    (bc0_reg)
);
