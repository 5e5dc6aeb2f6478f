// Control unit checker
`include "aa_defines.vh"
`include "aa_chk_pkg.svh"

module aa_ctl_chk (
    input logic                   clk,
    input logic [            2:0] rst_tree,
    input logic                   s_strobe,
    input logic [ `AA_FCMD_W-1:0] s_fcmd,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [3*`AA_PHASE_W-1:0] phase_copy,
    input logic                   phase_mismatch,
    input logic                   locked,
    input logic                   fill_done,
    input logic                   xs_cmd_bc0,
    input logic                   xs_cmd_resync,
    input logic                   xs_cmd_link_reset,
    input logic                   xs_cmd_swap,
    input logic [            2:0] i2c_state,
    input logic [            3:0] i2c_bit,
    input logic                   scl_level,
    input logic                   scl_rise,
    input logic                   i2c_sda_oe,
    input logic                   wts_req,
    input logic                   wts_done,
    input logic                   reg_rd,
    input logic [`AA_REG_ADDR_W-1:0] reg_addr,
    input logic [            7:0] reg_rdata,
    input logic [  `AA_CRC_W-1:0] wts_crc_a,
    input logic [  `AA_CRC_W-1:0] wts_crc_b,
    input logic                   wts_fresh_a,
    input logic                   wts_fresh_b,
    input logic [  `AA_CRC_W-8:0] crc_snap_a,
    input logic [  `AA_CRC_W-8:0] crc_snap_b,
    input logic [`AA_NUM_LINKS-1:0] rx_misaligned
);

  localparam logic [`AA_PHASE_W-1:0] PHASE_LAST = `AA_PHASE_W'(`AA_CYCLES - 1);
  localparam logic [2:0] I2C_STATE_LAST = 3'd6;
  localparam logic [3:0] I2C_BIT_LAST = 4'd9;
  localparam logic [3:0] I2C_BIT_LAST_DATA = 4'd7;
  localparam logic [3:0] I2C_BIT_ACK = 4'd8;
  localparam int WTS_REPLY_MAX = 8;

  logic in_reset;
  logic settled;
  logic tree_vote;
  logic checking;

  // Take the reset from the bench's own view of the rst pin. The trees start
  // random at power-up, and a pulse on one tree is an upset that the other two
  // copies outvote, so neither may decide when the checks run.
  assign in_reset = aa_chk_pkg::tb_reset;
  assign tree_vote = (rst_tree[0] & rst_tree[1]) | (rst_tree[1] & rst_tree[2]) |
                     (rst_tree[0] & rst_tree[2]);

  // Check nothing before the first full reset, two cycles of the trees, while
  // registers may still hold their power-up values
  logic reset_seen;
  logic reset_last;
  initial reset_seen = 1'b0;
  initial reset_last = 1'b0;
  always @(posedge clk) begin
    reset_last <= in_reset;
    if (in_reset && reset_last) reset_seen <= 1'b1;
  end

  assign checking = reset_seen && aa_chk_pkg::ctl_chk_on;

  // Fail a run whose bench never reset the block, because no check ran in it
  final if (!reset_seen) $error("aa_ctl checker saw no full reset, so it checked nothing");

  // Skip the first cycle out of reset, when the past is the reset itself
  always_ff @(posedge clk) settled <= !in_reset;

  // The voted trees follow the pin through the synchronizers
  a_reset_trees :
  assert property (@(posedge clk) disable iff (!checking) tree_vote == in_reset)
  else $error("reset trees vote %0b while the pin gives %0b", tree_vote, in_reset);

  // Phase stays in range and steps by one, or restarts at 1 after a strobe
  a_phase_range :
  assert property (@(posedge clk) disable iff (in_reset || !checking) phase <= PHASE_LAST)
  else $error("phase %0d out of range", phase);

  a_phase_step :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled) (phase == (($past(
      phase
  ) == PHASE_LAST) ? '0 : $past(
      phase
  ) + 1'b1)) || ($past(
      s_strobe
  ) && phase == 1) || (!locked && phase == 0))
  else $error("phase stepped from %0d to %0d", $past(phase), phase);

  // Mark the cycles that begin a crossing: phase 0 of a locked grid, and a
  // strobe that locks or relocks. The lock is followed here from the pins,
  // because the lock output of the unit rises one cycle after the strobe.
  logic lock_seen;
  logic fcmd_ok;
  logic crossing_begins;

  always_ff @(posedge clk) begin
    if (in_reset) begin
      lock_seen <= 1'b0;
    end else if (s_strobe) begin
      lock_seen <= 1'b1;
    end
  end

  assign fcmd_ok = (^s_fcmd) && (s_fcmd[`AA_FCMD_RSVD_MSB:`AA_FCMD_RSVD_LSB] == '0);
  assign crossing_begins = (lock_seen && phase == '0) || (s_strobe && !lock_seen) ||
                           (s_strobe && lock_seen && phase != '0 && fcmd_ok &&
                            s_fcmd[`AA_FCMD_RESYNC]);

  // A disagreeing phase copy is repaired at the next edge and flagged two edges later
  logic copies_differ;
  logic [2:0] copy_wrong;

  assign copies_differ = (phase_copy[0+:`AA_PHASE_W] != phase_copy[`AA_PHASE_W+:`AA_PHASE_W]) ||
                         (phase_copy[`AA_PHASE_W+:`AA_PHASE_W] !=
                          phase_copy[2*`AA_PHASE_W+:`AA_PHASE_W]);

  assign copy_wrong = {
    phase_copy[2*`AA_PHASE_W+:`AA_PHASE_W] != phase,
    phase_copy[`AA_PHASE_W+:`AA_PHASE_W] != phase,
    phase_copy[0+:`AA_PHASE_W] != phase
  };

  // Judge each copy from its own history. Another copy may take an upset in
  // the very next cycle, and the same copy may disagree again in the next
  // cycle only when that cycle begins a crossing, because the fault model
  // allows one upset per crossing. In a cycle that begins a crossing a new
  // upset looks like an unrepaired copy, so that copy is caught one cycle later.
  for (genvar copy = 0; copy < 3; copy++) begin : g_copy
    a_phase_copy_repair :
    assert property (@(posedge clk) disable iff (in_reset || !checking)
        copy_wrong[copy] |=> !copy_wrong[copy] || crossing_begins)
    else $error("phase copy %0d still differs from the vote one cycle after an upset", copy);
  end

  a_phase_copy_flag :
  assert property (@(posedge clk) disable iff (in_reset || !checking) copies_differ |-> ##2 phase_mismatch)
  else $error("phase copy disagreement not flagged");

  // At most one copy differs from the vote
  a_phase_copy_vote :
  assert property (@(posedge clk) disable iff (in_reset || !checking) $countones(copy_wrong) <= 1)
  else $error("phase copies %b differ from the vote", copy_wrong);

  // A lock is never lost
  a_lock_kept :
  assert property (@(posedge clk) disable iff (in_reset || !checking) locked |=> locked)
  else $error("lock lost without reset");

  // Commands only in the crossing-start cycle of a locked grid
  a_cmd_phase :
  assert property (@(posedge clk) disable iff (in_reset || !checking)
      (xs_cmd_bc0 || xs_cmd_resync || xs_cmd_link_reset || xs_cmd_swap) |-> (phase == 1))
  else $error("fast command outside phase 1 (phase %0d)", phase);

  // Fill state changes only when entering phase 2
  a_fill_stable :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled) $changed(
      fill_done
  ) |-> (phase == 2))
  else $error("fill_done changed in phase %0d", phase);

  // I2C target state and bit count stay legal
  a_i2c_state :
  assert property (@(posedge clk) disable iff (in_reset || !checking)
      (i2c_state <= I2C_STATE_LAST) && (i2c_bit <= I2C_BIT_LAST))
  else $error("I2C target in state %0d bit %0d", i2c_state, i2c_bit);

  // The decode takes every SCL rise past the data bits as the acknowledge
  // slot, so the count must be exactly there. The filter passes rises and falls
  // strictly in turn, and the fall after the acknowledge clears the count.
  a_i2c_ack_slot :
  assert property (@(posedge clk) disable iff (in_reset || !checking)
      scl_rise && (i2c_bit > I2C_BIT_LAST_DATA) |-> (i2c_bit == I2C_BIT_ACK))
  else $error("SCL rise with the I2C bit counter at %0d, past the acknowledge slot", i2c_bit);

  // SDA changes only while the filtered clock is low
  a_sda_low_clock :
  assert property (@(posedge clk) disable iff (in_reset || !checking || !settled) $changed(
      i2c_sda_oe
  ) |-> !scl_level)
  else $error("SDA drive changed while SCL high");

  // SDA is released in every cycle of reset
  a_sda_reset :
  assert property (@(posedge clk) disable iff (!aa_chk_pkg::ctl_chk_on) in_reset |-> !i2c_sda_oe)
  else $error("SDA driven in reset");

  // One bank request at a time, each answered in time
  int unsigned wait_cycles;

  always_ff @(posedge clk) begin
    if (in_reset) begin
      wait_cycles <= 0;
    end else if (wts_req) begin
      wait_cycles <= 1;
    end else if (wts_done) begin
      wait_cycles <= 0;
    end else if (wait_cycles != 0) begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  a_wts_single :
  assert property (@(posedge clk) disable iff (in_reset || !checking) wts_req |-> (wait_cycles == 0) || wts_done)
  else $error("bank request while another is open");

  a_wts_reply_time :
  assert property (@(posedge clk) disable iff (in_reset || !checking) wait_cycles <= WTS_REPLY_MAX)
  else $error("bank request not answered within %0d cycles", WTS_REPLY_MAX);

  // An aligned link reads MISALIGN as zero, whatever offset the receiver holds
  a_misalign_zero :
  assert property (@(posedge clk) disable iff (in_reset || !checking)
      (reg_addr >= `AA_ADDR_MISALIGN) && (reg_addr < `AA_ADDR_MISALIGN + `AA_NUM_LINKS) &&
      !rx_misaligned[reg_addr[3:0]] |-> (reg_rdata == 8'h00))
  else $error("MISALIGN of aligned link %0d reads %02h", reg_addr[3:0], reg_rdata);

  // CRC snapshots load only on a read of their own byte 0, and bytes 1 to 4 read them
  logic [1:0][`AA_CRC_W-1:0] crc_live;
  logic [1:0]                fresh_live;
  logic [1:0][`AA_CRC_W-8:0] crc_snap;

  assign crc_live   = {wts_crc_b, wts_crc_a};
  assign fresh_live = {wts_fresh_b, wts_fresh_a};
  assign crc_snap   = {crc_snap_b, crc_snap_a};

  for (genvar bank = 0; bank < 2; bank++) begin : g_crc
    localparam logic [`AA_REG_ADDR_W-1:0] BASE = (bank != 0) ? `AA_ADDR_CRC_B : `AA_ADDR_CRC_A;
    logic load;
    logic [7:0] snap_byte;

    assign load = reg_rd && (reg_addr == BASE);
    always_comb begin
      case (reg_addr - BASE)
        1: snap_byte = crc_snap[bank][7:0];
        2: snap_byte = crc_snap[bank][15:8];
        3: snap_byte = crc_snap[bank][23:16];
        default: snap_byte = {7'd0, crc_snap[bank][`AA_CRC_W-8]};
      endcase
    end

    // Compare with the previous cycle through explicit registers
    logic load_last;
    logic [`AA_CRC_W-8:0] snap_last;
    logic [`AA_CRC_W-8:0] capture_last;

    always_ff @(posedge clk) begin
      load_last <= load;
      snap_last <= crc_snap[bank];
      capture_last <= {fresh_live[bank], crc_live[bank][`AA_CRC_W-1:8]};
    end

    a_crc_snap_hold :
    assert property (@(posedge clk) disable iff (in_reset || !checking || !settled)
        (crc_snap[bank] != snap_last) |-> load_last)
    else $error("CRC snapshot %0d changed without a read of its byte 0", bank);

    a_crc_snap_load :
    assert property (@(posedge clk) disable iff (in_reset || !checking || !settled)
        load_last |-> (crc_snap[bank] == capture_last))
    else $error("CRC snapshot %0d did not take bytes 1 to 4 of its fetch cycle", bank);

    a_crc_read_live :
    assert property (@(posedge clk) disable iff (in_reset || !checking)
        load |-> reg_rdata == crc_live[bank][7:0])
    else $error("CRC register %0d byte 0 reads %02h, not the live result", bank, reg_rdata);

    a_crc_read_snap :
    assert property (@(posedge clk) disable iff (in_reset || !checking)
        reg_rd && (reg_addr > BASE) && (reg_addr < BASE + `AA_CRC_BYTES) |-> reg_rdata == snap_byte)
    else $error("CRC register %0d byte %0d reads %02h, not its snapshot", bank, reg_addr - BASE,
                reg_rdata);
  end

endmodule

bind aa_ctl aa_ctl_chk u_ctl_chk (
    .clk              (clk),
    .rst_tree         (rst_tree),
    .s_strobe         (s_strobe),
    .s_fcmd           (s_fcmd),
    .phase            (phase),
    .phase_copy       (phase_copy),
    .phase_mismatch   (u_phase.upset[0]),
    .locked           (locked),
    .fill_done        (fill_done),
    .xs_cmd_bc0       (xs_cmd_bc0),
    .xs_cmd_resync    (xs_cmd_resync),
    .xs_cmd_link_reset(xs_cmd_link_reset),
    .xs_cmd_swap      (xs_cmd_swap),
    .i2c_state        (u_i2c.state_reg),
    .i2c_bit          (u_i2c.bit_reg),
    .scl_level        (u_i2c.scl_level),
    .scl_rise         (u_i2c.scl_rise),
    .i2c_sda_oe       (i2c_sda_oe),
    .wts_req          (wts_req),
    .wts_done         (wts_done),
    .reg_rd           (reg_rd),
    .reg_addr         (reg_addr),
    .reg_rdata        (reg_rdata),
    .wts_crc_a        (wts_crc_a),
    .wts_crc_b        (wts_crc_b),
    .wts_fresh_a      (wts_fresh_a),
    .wts_fresh_b      (wts_fresh_b),
    .crc_snap_a       (u_regs.crc_snap_a_reg),
    .crc_snap_b       (u_regs.crc_snap_b_reg),
    .rx_misaligned    (rx_misaligned)
);
