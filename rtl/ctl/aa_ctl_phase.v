// Crossing phase, lock, bunch and fill counters
`include "aa_defines.vh"

module aa_ctl_phase (
    input  wire                     clk,
    input  wire [              2:0] rst_tree,
    input  wire                     s_strobe,
    input  wire [   `AA_FCMD_W-1:0] s_fcmd,
    input  wire [     `AA_BC_W-1:0] bc0_preset,
    input  wire [     `AA_BC_W-1:0] orbit_last,
    output wire [  `AA_PHASE_W-1:0] phase,
    output wire [3*`AA_PHASE_W-1:0] phase_copy,
    output wire                     locked,
    output wire [              2:0] locked_copy,
    output wire [              2:0] late_slot_copy,
    output wire                     bc_synced,
    output wire                     fill_done,
    output wire [     `AA_BC_W-1:0] xs_bc,
    output wire                     xs_bc_synced,
    output wire                     xs_cmd_bc0,
    output wire                     xs_cmd_resync,
    output wire                     xs_cmd_link_reset,
    output wire                     xs_cmd_swap,
    output wire                     evt_strobe,
    output wire                     evt_fcmd,
    output wire                     evt_resync,
    output wire [              5:0] upset
);

  localparam [`AA_PHASE_W-1:0] PHASE_ZERO = 4'd0;
  localparam [`AA_PHASE_W-1:0] PHASE_START = 4'd1;
  localparam [`AA_PHASE_W-1:0] PHASE_LAST = 4'd13;
  localparam [`AA_PHASE_W-1:0] PHASE_WE = {`AA_PHASE_W{1'b1}};
  localparam integer PHASE_COMPARE_FANIN = 2;
  localparam integer FILL_W = 4;
  localparam [FILL_W-1:0] FILL_FULL = 4'd10;
  localparam integer CMD_W = `AA_FCMD_BANK_SWAP + 1;

  // Decision fields, taken at the strobe and used one cycle later
  localparam integer DEC_CMD = 0;
  localparam integer DEC_LOCK = CMD_W;
  localparam integer DEC_RESTART = CMD_W + 1;
  localparam integer DEC_START = CMD_W + 2;
  localparam integer DEC_STROBE_ERR = CMD_W + 3;
  localparam integer DEC_FCMD_ERR = CMD_W + 4;
  localparam integer DEC_W = CMD_W + 5;

  // Phase register copies
  wire [`AA_PHASE_W-1:0] phase_copy0;
  wire [`AA_PHASE_W-1:0] phase_copy1;
  wire [`AA_PHASE_W-1:0] phase_copy2;
  wire [`AA_PHASE_W-1:0] phase_voted;
  wire [`AA_PHASE_W-1:0] phase_next;
  wire [`AA_PHASE_W-1:0] phase_disagree;

  // Decisions of the strobe cycle
  wire                   locked_now;
  wire                   fcmd_ok;
  wire                   at_start;
  wire                   lock_now;
  wire                   relock_now;
  wire                   take_word;
  wire                   strobe_error;
  wire [      DEC_W-1:0] decision_next;
  wire [      DEC_W-1:0] decision_reg;

  // Protected state
  wire                   locked_copy0;
  wire                   locked_copy1;
  wire                   locked_copy2;
  wire                   locked_reg;
  wire                   late_slot_next;
  wire                   late_slot_copy0;
  wire                   late_slot_copy1;
  wire                   late_slot_copy2;
  wire [            1:0] slot_disagree;
  wire [   `AA_BC_W-1:0] bc_reg;
  wire [   `AA_BC_W-1:0] bc_next;
  wire                   bc_synced_reg;
  wire [     FILL_W-1:0] fill_reg;
  wire [     FILL_W-1:0] fill_next;

  // Crossing start, one cycle after the strobe
  wire [      CMD_W-1:0] command;
  wire                   restart;
  wire                   crossing_start;
  wire [   `AA_BC_W-1:0] bc_this;

  // Count a lock decided in the last cycle as locked already
  assign locked_now = locked_reg || decision_reg[DEC_LOCK];

  // Classify the strobe on the pins, so the phase register holds the corrected value next cycle
  assign fcmd_ok = (^s_fcmd) && (s_fcmd[`AA_FCMD_RSVD_MSB:`AA_FCMD_RSVD_LSB] == 3'd0);
  assign at_start = locked_now && (phase_voted == PHASE_ZERO);
  assign lock_now = s_strobe && !locked_now;
  assign relock_now = s_strobe && locked_now && (phase_voted != PHASE_ZERO) && fcmd_ok &&
                      s_fcmd[`AA_FCMD_RESYNC];
  assign take_word = lock_now || relock_now || (s_strobe && at_start);
  assign strobe_error = (s_strobe && locked_now && (phase_voted != PHASE_ZERO) && !relock_now) ||
                        (at_start && !s_strobe);

  assign decision_next[DEC_CMD+:CMD_W] = (take_word && fcmd_ok) ? s_fcmd[CMD_W-1:0] :
                                                                   {CMD_W{1'b0}};
  assign decision_next[DEC_LOCK] = lock_now;
  assign decision_next[DEC_RESTART] = lock_now || relock_now;
  assign decision_next[DEC_START] = lock_now || relock_now || at_start;
  assign decision_next[DEC_STROBE_ERR] = strobe_error;
  assign decision_next[DEC_FCMD_ERR] = take_word && !fcmd_ok;

  aa_tmr_reg #(
      .WIDTH(DEC_W)
  ) u_decision (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (decision_next),
      .q       (decision_reg),
      .mismatch(upset[5])
  );

  // Step the phase, and hold it at 0 until the first lock
  assign phase_next = (lock_now || relock_now) ? PHASE_START :
                      !locked_now ? PHASE_ZERO :
                      (phase_voted == PHASE_LAST) ? PHASE_ZERO : phase_voted + 4'd1;

  // Keep the phase copies visible, because the output packer decodes each copy on its own
  aa_tmr_copy #(
      .WIDTH(`AA_PHASE_W)
  ) u_phase_copy0 (
      .clk   (clk),
      .rst   (rst_tree[0]),
      .we    (PHASE_WE),
      .d     (phase_next),
      .copy_a(phase_copy0),
      .copy_b(phase_copy1),
      .copy_c(phase_copy2),
      .q     (phase_copy0)
  );

  aa_tmr_copy #(
      .WIDTH(`AA_PHASE_W)
  ) u_phase_copy1 (
      .clk   (clk),
      .rst   (rst_tree[1]),
      .we    (PHASE_WE),
      .d     (phase_next),
      .copy_a(phase_copy1),
      .copy_b(phase_copy2),
      .copy_c(phase_copy0),
      .q     (phase_copy1)
  );

  aa_tmr_copy #(
      .WIDTH(`AA_PHASE_W)
  ) u_phase_copy2 (
      .clk   (clk),
      .rst   (rst_tree[2]),
      .we    (PHASE_WE),
      .d     (phase_next),
      .copy_a(phase_copy2),
      .copy_b(phase_copy0),
      .copy_c(phase_copy1),
      .q     (phase_copy2)
  );

  assign phase_voted = (phase_copy0 & phase_copy1) | (phase_copy1 & phase_copy2) |
                       (phase_copy0 & phase_copy2);

  // Compare the phase copies bit by bit in two registered levels, like every
  // other triplicated register
  assign phase_disagree = (phase_copy0 ^ phase_copy1) | (phase_copy1 ^ phase_copy2);

  aa_or_tree #(
      .WIDTH(`AA_PHASE_W),
      .FANIN(PHASE_COMPARE_FANIN)
  ) u_compare (
      .clk(clk),
      .rst(rst_tree[0]),
      .d  (phase_disagree),
      .q  (upset[0])
  );

  // Act on the decisions in the cycle after the strobe
  assign command = decision_reg[DEC_CMD+:CMD_W];
  assign restart = decision_reg[DEC_RESTART];
  assign crossing_start = decision_reg[DEC_START];

  // Keep the lock copies visible, because each m_valid term votes them on its own
  aa_tmr_copy #(
      .WIDTH(1)
  ) u_locked_copy0 (
      .clk   (clk),
      .rst   (rst_tree[0]),
      .we    (decision_reg[DEC_LOCK]),
      .d     (1'b1),
      .copy_a(locked_copy0),
      .copy_b(locked_copy1),
      .copy_c(locked_copy2),
      .q     (locked_copy0)
  );

  aa_tmr_copy #(
      .WIDTH(1)
  ) u_locked_copy1 (
      .clk   (clk),
      .rst   (rst_tree[1]),
      .we    (decision_reg[DEC_LOCK]),
      .d     (1'b1),
      .copy_a(locked_copy1),
      .copy_b(locked_copy2),
      .copy_c(locked_copy0),
      .q     (locked_copy1)
  );

  aa_tmr_copy #(
      .WIDTH(1)
  ) u_locked_copy2 (
      .clk   (clk),
      .rst   (rst_tree[2]),
      .we    (decision_reg[DEC_LOCK]),
      .d     (1'b1),
      .copy_a(locked_copy2),
      .copy_b(locked_copy0),
      .copy_c(locked_copy1),
      .q     (locked_copy2)
  );

  assign locked_reg = (locked_copy0 & locked_copy1) | (locked_copy1 & locked_copy2) |
                      (locked_copy0 & locked_copy2);

  // Mark the cycle after a relock strobe in phase 13. The output registers
  // loaded at that old phase 13, so their words appear in new phase 1 and
  // m_valid must follow them there.
  assign late_slot_next = relock_now && (phase_voted == PHASE_LAST);

  aa_tmr_copy #(
      .WIDTH(1)
  ) u_late_slot_copy0 (
      .clk   (clk),
      .rst   (rst_tree[0]),
      .we    (1'b1),
      .d     (late_slot_next),
      .copy_a(late_slot_copy0),
      .copy_b(late_slot_copy1),
      .copy_c(late_slot_copy2),
      .q     (late_slot_copy0)
  );

  aa_tmr_copy #(
      .WIDTH(1)
  ) u_late_slot_copy1 (
      .clk   (clk),
      .rst   (rst_tree[1]),
      .we    (1'b1),
      .d     (late_slot_next),
      .copy_a(late_slot_copy1),
      .copy_b(late_slot_copy2),
      .copy_c(late_slot_copy0),
      .q     (late_slot_copy1)
  );

  aa_tmr_copy #(
      .WIDTH(1)
  ) u_late_slot_copy2 (
      .clk   (clk),
      .rst   (rst_tree[2]),
      .we    (1'b1),
      .d     (late_slot_next),
      .copy_a(late_slot_copy2),
      .copy_b(late_slot_copy0),
      .copy_c(late_slot_copy1),
      .q     (late_slot_copy2)
  );

  // Compare the lock and late-slot copies in two registered levels
  assign slot_disagree[0] = (locked_copy0 ^ locked_copy1) | (locked_copy1 ^ locked_copy2);
  assign slot_disagree[1] = (late_slot_copy0 ^ late_slot_copy1) |
                            (late_slot_copy1 ^ late_slot_copy2);

  aa_or_tree #(
      .WIDTH (2),
      .FANIN (2),
      .LEVELS(2)
  ) u_slot_compare (
      .clk(clk),
      .rst(rst_tree[0]),
      .d  (slot_disagree),
      .q  (upset[1])
  );

  assign xs_cmd_bc0        = command[`AA_FCMD_BC0];
  assign xs_cmd_resync     = command[`AA_FCMD_RESYNC];
  assign xs_cmd_link_reset = command[`AA_FCMD_LINK_RESET];
  assign xs_cmd_swap       = command[`AA_FCMD_BANK_SWAP];

  // Advance the bunch counter
  assign bc_this           = xs_cmd_bc0 ? bc0_preset : bc_reg;
  assign bc_next           = (bc_this == orbit_last) ? {`AA_BC_W{1'b0}} : bc_this + 12'd1;

  aa_tmr_reg #(
      .WIDTH(`AA_BC_W)
  ) u_bc (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (crossing_start),
      .d       (bc_next),
      .q       (bc_reg),
      .mismatch(upset[2])
  );

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_bc_synced (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (xs_cmd_bc0),
      .d       (1'b1),
      .q       (bc_synced_reg),
      .mismatch(upset[3])
  );

  // Count crossings since the lock
  assign fill_next = restart ? 4'd1 : (fill_reg >= FILL_FULL) ? FILL_FULL : fill_reg + 4'd1;

  aa_tmr_reg #(
      .WIDTH(FILL_W)
  ) u_fill (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (crossing_start),
      .d       (fill_next),
      .q       (fill_reg),
      .mismatch(upset[4])
  );

  assign phase        = phase_voted;
  assign phase_copy   = {phase_copy2, phase_copy1, phase_copy0};
  assign locked       = locked_reg;
  assign bc_synced    = bc_synced_reg;
  assign fill_done    = (fill_reg >= FILL_FULL);
  assign xs_bc        = bc_this;
  assign xs_bc_synced = bc_synced_reg || xs_cmd_bc0;
  assign evt_strobe   = decision_reg[DEC_STROBE_ERR];
  assign evt_fcmd     = decision_reg[DEC_FCMD_ERR];
  assign evt_resync   = xs_cmd_resync;

  assign locked_copy = {locked_copy2, locked_copy1, locked_copy0};
  assign late_slot_copy = {late_slot_copy2, late_slot_copy1, late_slot_copy0};

endmodule
