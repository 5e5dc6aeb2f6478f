// Crossing slot and fill properties at the ports
`include "aa_defines.vh"
`include "aa_chk_pkg.svh"

module aa_top_prop (
    input logic clk,
    input logic s_strobe,
    input logic [`AA_FCMD_W-1:0] s_fcmd,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [`AA_OUT_W-1:0] m_data,
    input logic m_valid
);

  localparam int CYCLES = `AA_CYCLES;
  localparam int LATENCY = `AA_LATENCY;

  // Reset as the bench's model of the synchronizer chains delivers it, so that
  // a synchronizer upset does not reach it
  logic in_reset;
  logic reset_seen;
  logic after_reset;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    after_reset <= in_reset;
    if (in_reset) reset_seen <= 1'b1;
  end

  assign in_reset = aa_chk_pkg::tb_reset;

  // Reference lock and phase as the specification examines each strobe. The phase seen
  // in a relock strobe's own cycle is still the old one, because the strobe is registered.
  logic ref_locked;
  logic [`AA_PHASE_W-1:0] ref_phase;
  logic command_ok;
  logic lock;
  logic relock;
  logic normal;
  logic ref_slot;

  assign command_ok = (^s_fcmd) && (s_fcmd[`AA_FCMD_RSVD_MSB:`AA_FCMD_RSVD_LSB] == '0);
  assign lock = !in_reset && s_strobe && !ref_locked;
  assign relock = !in_reset && s_strobe && ref_locked && (ref_phase != 0) && command_ok &&
                  s_fcmd[`AA_FCMD_RESYNC];
  assign normal = !in_reset && s_strobe && ref_locked && (ref_phase == 0);

  always @(posedge clk) begin
    if (in_reset) begin
      ref_locked <= 1'b0;
      ref_phase  <= '0;
    end else if (lock || relock) begin
      ref_locked <= 1'b1;
      ref_phase  <= `AA_PHASE_W'(1);
    end else if (ref_locked) begin
      ref_phase <= (ref_phase == `AA_PHASE_W'(CYCLES - 1)) ? '0 : ref_phase + 1'b1;
    end
    ref_slot <= !in_reset && ref_locked && (ref_phase == `AA_PHASE_W'(CYCLES - 1));
  end

  // Reference fill, counting crossing starts since the last lock or relock up to ten. The
  // slot after phase 13 carries the crossing started ten crossings before, which is valid
  // exactly when the fill was full.
  logic ref_restart;
  logic [3:0] ref_fill;
  logic ref_slot_valid;
  logic [`AA_OUT_W-1:0] last_data;

  always @(posedge clk) begin
    if (in_reset) begin
      ref_restart <= 1'b0;
      ref_fill    <= '0;
    end else begin
      ref_restart <= lock || relock;
      if (ref_locked && (ref_phase == `AA_PHASE_W'(1))) begin
        ref_fill <= ref_restart ? 4'd1 : (ref_fill == 4'd10) ? ref_fill : ref_fill + 4'd1;
      end
    end
    ref_slot_valid <= (ref_fill == 4'd10);
    last_data <= m_data;
  end

  // Crossings taken in the last 140 cycles, dropped by a relock, and cycles since the
  // last lock or relock
  logic [LATENCY-1:0] taken;
  int since_lock;

  initial since_lock = 0;

  always @(posedge clk) begin
    if (in_reset) begin
      taken <= '0;
      since_lock <= 0;
    end else if (lock || relock) begin
      taken <= LATENCY'(1);
      since_lock <= 1;
    end else begin
      taken <= {taken[LATENCY-2:0], normal};
      if (since_lock != 0 && since_lock <= LATENCY) since_lock <= since_lock + 1;
    end
  end

  // Phase follows the strobes, and new words appear exactly after phase 13
  p_phase :
  assert property (@(posedge clk) disable iff (!reset_seen || in_reset)
      (phase == ref_phase) && (m_valid == ref_slot));

  // A crossing leaves exactly 140 cycles after its strobe, and is sent
  p_slot :
  assert property (@(posedge clk) disable iff (!reset_seen || in_reset)
      taken[LATENCY-1] |-> m_valid && m_data[`AA_HDR_VALID]);

  // The nine slots after a lock or relock are zero words
  p_flush :
  assert property (@(posedge clk) disable iff (!reset_seen || in_reset)
      (since_lock % CYCLES == 0) && (since_lock > 0) && (since_lock < LATENCY) |->
      m_valid && (m_data == '0));

  // A slot is sent valid exactly when its crossing started after the last lock or relock,
  // and otherwise carries four zero words
  p_fill :
  assert property (@(posedge clk) disable iff (!reset_seen || in_reset)
      m_valid |-> (m_data[`AA_HDR_VALID] == ref_slot_valid) &&
                  (ref_slot_valid || (m_data == '0)));

  // The words change only when new ones are flagged, and stay zero until the lock
  p_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || in_reset || after_reset)
      (!m_valid -> (m_data == last_data)) && (!ref_locked -> (m_data == '0)));

endmodule

bind aa_top aa_top_prop u_top_prop (
    .clk     (clk),
    .s_strobe(s_strobe),
    .s_fcmd  (s_fcmd),
    .phase   (phase),
    .m_data  (m_data),
    .m_valid (m_valid)
);
