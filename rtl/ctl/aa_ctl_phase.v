// Crossing phase, lock, bunch and fill counters
`include "aa_defines.vh"

module aa_ctl_phase (
    input  wire                   clk,
    input  wire [            2:0] rst_tree,
    input  wire                   s_strobe,
    input  wire [ `AA_FCMD_W-1:0] s_fcmd,
    input  wire [   `AA_BC_W-1:0] bc0_preset,
    input  wire [   `AA_BC_W-1:0] orbit_last,
    output wire [`AA_PHASE_W-1:0] phase,
    output wire                   locked,
    output wire                   bc_synced,
    output wire                   fill_done,
    output wire [   `AA_BC_W-1:0] xs_bc,
    output wire                   xs_bc_synced,
    output wire                   xs_cmd_bc0,
    output wire                   xs_cmd_resync,
    output wire                   xs_cmd_link_reset,
    output wire                   xs_cmd_swap,
    output wire                   evt_strobe,
    output wire                   evt_fcmd,
    output wire                   evt_resync,
    output wire [            4:0] upset
);

  localparam [`AA_PHASE_W-1:0] PHASE_START = 4'd1;
  localparam [`AA_PHASE_W-1:0] PHASE_LAST = 4'd13;
  localparam integer FILL_W = 4;
  localparam [FILL_W-1:0] FILL_FULL = 4'd10;
  localparam integer CMD_W = `AA_FCMD_BANK_SWAP + 1;

  wire                   rst_voted;

  // Input flops
  reg                    strobe_reg;
  reg  [      CMD_W-1:0] fcmd_reg;
  reg                    fcmd_ok_reg;

  // Event pulses
  reg                    evt_strobe_reg;
  reg                    evt_fcmd_reg;
  reg                    evt_resync_reg;

  // Protected state
  wire [`AA_PHASE_W-1:0] phase_reg;
  wire [`AA_PHASE_W-1:0] phase_next;
  wire                   locked_reg;
  wire [   `AA_BC_W-1:0] bc_reg;
  wire [   `AA_BC_W-1:0] bc_next;
  wire                   bc_synced_reg;
  wire [     FILL_W-1:0] fill_reg;
  wire [     FILL_W-1:0] fill_next;

  // Decisions of the phase-1 cycle
  wire                   fcmd_ok;
  wire                   at_start;
  wire                   lock_now;
  wire                   relock_now;
  wire                   take_word;
  wire                   crossing_start;
  wire                   strobe_error;
  wire                   command_valid;
  wire [`AA_PHASE_W-1:0] phase_out;
  wire [   `AA_BC_W-1:0] bc_this;

  assign rst_voted = (rst_tree[0] & rst_tree[1]) | (rst_tree[1] & rst_tree[2]) |
                     (rst_tree[0] & rst_tree[2]);

  // Check parity and reserved bits before the input flop, off the phase path
  assign fcmd_ok = (^s_fcmd) && (s_fcmd[`AA_FCMD_RSVD_MSB:`AA_FCMD_RSVD_LSB] == 3'd0);

  // Sample the strobe and command every cycle
  always @(posedge clk) begin
    if (rst_voted) begin
      strobe_reg  <= 1'b0;
      fcmd_reg    <= {CMD_W{1'b0}};
      fcmd_ok_reg <= 1'b0;
    end else begin
      strobe_reg  <= s_strobe;
      fcmd_reg    <= s_fcmd[CMD_W-1:0];
      fcmd_ok_reg <= fcmd_ok;
    end
  end

  // Classify the strobe seen one cycle ago
  assign at_start = locked_reg && (phase_reg == PHASE_START);
  assign lock_now = strobe_reg && !locked_reg;
  assign relock_now     = strobe_reg && locked_reg && (phase_reg != PHASE_START) &&
                          fcmd_ok_reg && fcmd_reg[`AA_FCMD_RESYNC];
  assign take_word = lock_now || relock_now || (strobe_reg && at_start);
  assign crossing_start = lock_now || relock_now || at_start;
  assign strobe_error   = (strobe_reg && locked_reg && (phase_reg != PHASE_START) &&
                           !relock_now) || (at_start && !strobe_reg);
  assign command_valid = take_word && fcmd_ok_reg;

  // Correct the phase in the cycle of a lock
  assign phase_out = (lock_now || relock_now) ? PHASE_START : phase_reg;

  // Hold phase 0 until the first lock, so no unit starts a crossing before it
  assign phase_next = (!locked_reg && !lock_now) ? {`AA_PHASE_W{1'b0}} :
                      (phase_out == PHASE_LAST) ? {`AA_PHASE_W{1'b0}} : phase_out + 4'd1;

  aa_tmr_reg #(
      .WIDTH(`AA_PHASE_W)
  ) u_phase (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (phase_next),
      .q       (phase_reg),
      .mismatch(upset[0])
  );

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_locked (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (lock_now),
      .d       (1'b1),
      .q       (locked_reg),
      .mismatch(upset[1])
  );

  // Decode the commands of a taken word
  assign xs_cmd_bc0        = command_valid && fcmd_reg[`AA_FCMD_BC0];
  assign xs_cmd_resync     = command_valid && fcmd_reg[`AA_FCMD_RESYNC];
  assign xs_cmd_link_reset = command_valid && fcmd_reg[`AA_FCMD_LINK_RESET];
  assign xs_cmd_swap       = command_valid && fcmd_reg[`AA_FCMD_BANK_SWAP];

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
  assign fill_next = (lock_now || relock_now) ? 4'd1 :
                     (fill_reg >= FILL_FULL) ? FILL_FULL : fill_reg + 4'd1;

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

  // Register the counter events
  always @(posedge clk) begin
    if (rst_voted) begin
      evt_strobe_reg <= 1'b0;
      evt_fcmd_reg   <= 1'b0;
      evt_resync_reg <= 1'b0;
    end else begin
      evt_strobe_reg <= strobe_error;
      evt_fcmd_reg   <= take_word && !fcmd_ok_reg;
      evt_resync_reg <= xs_cmd_resync;
    end
  end

  assign phase        = phase_out;
  assign locked       = locked_reg;
  assign bc_synced    = bc_synced_reg;
  assign fill_done    = (fill_reg >= FILL_FULL);
  assign xs_bc        = bc_this;
  assign xs_bc_synced = bc_synced_reg || xs_cmd_bc0;
  assign evt_strobe   = evt_strobe_reg;
  assign evt_fcmd     = evt_fcmd_reg;
  assign evt_resync   = evt_resync_reg;

endmodule
