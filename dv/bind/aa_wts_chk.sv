// Banked store checker
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts_chk (
    input logic                       clk,
    input logic [                2:0] rst_tree,
    input logic [    `AA_PHASE_W-1:0] phase,
    input logic                       xs_cmd_swap,
    input logic                       wts_req,
    input logic                       wts_we,
    input logic                       wts_done,
    input logic                       wts_ack,
    input logic                       wts_refused,
    input logic                       ctl_arm_set,
    input logic                       ctl_arm_clr,
    input logic                       wts_armed,
    input logic                       wts_active_bank,
    input logic                       wts_blocked,
    input logic                       wts_swapped,
    input logic                       wts_unarmed_swap,
    input logic [`AA_WTS_READERS-1:0] reader_bank,
    input logic [  `AA_BANK_HIST-1:0] history,
    input logic                       request_valid,
    input logic                       request_bank,
    input logic                       request_refused,
    input logic                       write_accept,
    input logic [`AA_WTS_HOLD_BYTES-1:0] hold_we,
    input logic [`AA_WTS_HOLD_BYTES-1:0] hold_hit,
    input logic                         bank_write,
    input logic                         bank_refused,
    input logic                         follow_hit,
    input logic [    `AA_WTS_HOLD_W-1:0] hold_value,
    input logic [                  7:0] wts_rdata,
    input logic                         request_walk,
    input logic                         request_last,
    input logic [`AA_BANK_OFFSET_W-1:0] request_offset,
    input logic                         write_a,
    input logic                         write_b,
    input logic [        `AA_CRC_W-1:0] wts_crc_a,
    input logic [        `AA_CRC_W-1:0] wts_crc_b,
    input logic                         wts_fresh_a,
    input logic                         wts_fresh_b
);

  localparam int REPLY_MAX = 8;
  localparam logic [`AA_PHASE_W-1:0] PHASE_LAST = `AA_PHASE_W'(`AA_CYCLES - 1);
  localparam logic [`AA_PHASE_W-1:0] SWAP_PHASE = `AA_SWAP_PHASE;

  // Window start phase of every reader
  localparam int WINDOW[`AA_WTS_READERS] = '{
      `AA_WIN_CAL,
      `AA_WIN_CLU_SEED,
      `AA_WIN_CLU_CLUS,
      `AA_WIN_FEAT,
      `AA_WIN_L1,
      `AA_WIN_L1_REQ,
      `AA_WIN_L2,
      `AA_WIN_L2_REQ,
      `AA_WIN_HEAD,
      `AA_WIN_HEAD_REQ,
      `AA_WIN_OUT_K,
      `AA_WIN_OUT_Q
  };

  logic in_reset;
  logic settled;
  logic phase_jump;
  logic phase_jump_prev;
  logic phase_steady;
  logic [`AA_PHASE_W-1:0] phase_prev;
  logic swap_command;
  logic swap_execute;
  logic outstanding;
  int age;
  logic swap_seen;
  int starts;
  logic walk_bank;
  logic [`AA_BANK_OFFSET_W-1:0] walk_offset;
  logic last_read_a;
  logic last_read_b;
  logic prev_lower;
  logic prev_bank;
  logic [`AA_BANK_OFFSET_W-1:0] prev_offset;
  logic continues;

  // Treat the unit as in reset when two trees are, because one tree alone is outvoted
  assign in_reset = (rst_tree[0] && rst_tree[1]) || (rst_tree[1] && rst_tree[2]) ||
      (rst_tree[0] && rst_tree[2]);

  // Check nothing before the first reset, while registers hold their power-up values
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (in_reset) reset_seen <= 1'b1;

  assign swap_command = xs_cmd_swap && (phase == SWAP_PHASE);
  assign swap_execute = swap_command && wts_armed;

  // Track the phase so that a relock cycle and the cycle after it can be excluded
  assign phase_jump   = (phase != ((phase_prev == PHASE_LAST) ? '0 : phase_prev + 1'b1));
  assign phase_steady = !phase_jump && !phase_jump_prev;

  always_ff @(posedge clk) begin
    settled <= !in_reset;
    phase_prev <= phase;
    phase_jump_prev <= phase_jump;
  end

  // Track the outstanding request
  always_ff @(posedge clk) begin
    if (in_reset) begin
      outstanding <= 1'b0;
      age <= 0;
    end else if (wts_req) begin
      outstanding <= 1'b1;
      age <= 1;
    end else if (wts_done) begin
      outstanding <= 1'b0;
    end else if (outstanding) begin
      age <= age + 1;
    end
  end

  // Track the crossing starts since the last executed swap, relock crossings included
  always_ff @(posedge clk) begin
    if (in_reset) begin
      swap_seen <= 1'b0;
      starts <= 0;
    end else if (swap_execute) begin
      swap_seen <= 1'b1;
      starts <= 0;
    end else if (swap_seen && phase == SWAP_PHASE && starts < `AA_BLOCK_CROSSINGS) begin
      starts <= starts + 1;
    end
  end

  // Follow the walker order from its first read after reset
  always_ff @(posedge clk) begin
    if (in_reset) begin
      walk_bank <= 1'b0;
      walk_offset <= '0;
    end else if (request_walk) begin
      walk_bank <= (request_offset == `AA_OFS_LAST) ? !request_bank : request_bank;
      walk_offset <= (request_offset == `AA_OFS_LAST) ? '0 : request_offset + 1'b1;
    end
  end

  // Remember the last bank write judged, and whether it was a lower byte that was taken
  always_ff @(posedge clk) begin
    if (in_reset) begin
      prev_lower <= 1'b0;
      prev_bank <= 1'b0;
      prev_offset <= '0;
    end else if (bank_write) begin
      prev_lower <= write_accept && (hold_hit != '0);
      prev_bank <= request_bank;
      prev_offset <= request_offset;
    end
  end

  assign continues = prev_lower && prev_bank == request_bank && prev_offset + 1'b1 == request_offset;

  assign last_read_a = request_walk && request_last && !request_bank;
  assign last_read_b = request_walk && request_last && request_bank;

  // Access port
  a_req_single :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) wts_req |-> !outstanding || wts_done)
  else $error("request while another is outstanding");

  a_done_bound :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) outstanding |-> (age < REPLY_MAX) || wts_done)
  else $error("no done within %0d cycles of the request", REPLY_MAX);

  a_done_asked :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled) wts_done |-> outstanding)
  else $error("done without a request");

  a_refused_pulse :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) wts_refused |-> wts_done && !wts_ack)
  else $error("refused outside a done");

  a_nack_refused :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) wts_done && !wts_ack |-> wts_refused)
  else $error("negative acknowledge without refusal");

  // Writes reach the inactive bank only, and a refused one touches nothing
  a_write_inactive :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen)
      write_accept |-> request_bank != wts_active_bank && !wts_blocked)
  else $error("accepted write to bank %0d (active %0d, armed %0d, blocked %0d)",
              request_bank, wts_active_bank, wts_armed, wts_blocked);

  a_refused_inert :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen)
      request_refused |-> !write_accept && hold_we == '0)
  else $error("refused write enabled a store");

  // A later byte of a constant is taken exactly when it follows its lower byte and the bank allows
  a_order_taken :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen)
      bank_write && follow_hit |-> write_accept == (!bank_refused && continues))
  else $error("byte at offset %04h of bank %0d taken %0d, bank refusal %0d, follows %0d",
              request_offset, request_bank, write_accept, bank_refused, continues);

  a_first_taken :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen)
      bank_write && !follow_hit |-> write_accept == !bank_refused)
  else $error("first byte at offset %04h of bank %0d taken %0d, bank refusal %0d",
              request_offset, request_bank, write_accept, bank_refused);

  a_refused_hold :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) request_refused |=> $stable(hold_value))
  else $error("refused write changed the holding register");

  // Walker reads take only the cycles that the I2C target leaves free
  a_walk_alone :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) request_walk |-> !request_valid)
  else $error("walker read shares the store cycle with an I2C request");

  a_walk_free :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled) !wts_req |=> request_walk)
  else $error("free cycle without a walker read");

  a_walk_order :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen)
      request_walk |-> request_bank == walk_bank && request_offset == walk_offset)
  else $error("walker read of bank %0d offset %04h, expected bank %0d offset %04h",
              request_bank, request_offset, walk_bank, walk_offset);

  a_walk_last :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen)
      request_walk |-> request_last == (request_offset == `AA_OFS_LAST))
  else $error("last-offset tag on offset %04h", request_offset);

  a_walk_silent :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen)
      request_walk |-> ##2 !wts_done && !wts_ack && !wts_refused && wts_rdata == '0)
  else $error("I2C response after a walker read");

  // CRC results move only at publication, a taken byte or reset
  a_crc_a_publish :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled)
      $changed(wts_crc_a) || $rose(wts_fresh_a) |-> $past(last_read_a, 4) && !$past(write_a))
  else $error("CRC_A or FRESH_A set without a last read of bank A four edges earlier");

  a_crc_b_publish :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled)
      $changed(wts_crc_b) || $rose(wts_fresh_b) |-> $past(last_read_b, 4) && !$past(write_b))
  else $error("CRC_B or FRESH_B set without a last read of bank B four edges earlier");

  a_fresh_a_fall :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled)
      $fell(wts_fresh_a) |-> $past(write_a))
  else $error("FRESH_A cleared without a taken byte");

  a_fresh_b_fall :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled)
      $fell(wts_fresh_b) |-> $past(write_b))
  else $error("FRESH_B cleared without a taken byte");

  a_fresh_a_write :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) write_a |=> !wts_fresh_a)
  else $error("FRESH_A set after a taken byte");

  a_fresh_b_write :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) write_b |=> !wts_fresh_b)
  else $error("FRESH_B set after a taken byte");

  // Arm state
  a_arm_rise :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled) $rose(wts_armed) |-> $past(ctl_arm_set))
  else $error("armed without a set");

  a_arm_fall :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled)
      $fell(wts_armed) |-> $past(ctl_arm_clr) || $past(swap_execute))
  else $error("disarmed without a clear or swap");

  a_arm_set :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) ctl_arm_set |=> wts_armed)
  else $error("set did not arm");

  // Swap and blocked window
  a_bank_change :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled)
      $changed(wts_active_bank) |-> $past(swap_execute))
  else $error("active bank changed without an armed swap");

  a_swap_done :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen) swap_execute |=> wts_swapped && !wts_armed)
  else $error("armed swap not executed");

  a_swap_unarmed :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen)
      swap_command && !wts_armed |=> wts_unarmed_swap && $stable(wts_active_bank))
  else $error("unarmed swap not reported");

  a_blocked_window :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled)
      wts_blocked == (wts_armed || (swap_seen && starts + int'(phase == SWAP_PHASE) < `AA_BLOCK_CROSSINGS)))
  else $error("blocked %0d, %0d crossing starts after the swap", wts_blocked, starts);

  // History shifts only at the crossing start
  a_history_shift :
  assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled)
      $changed(history) |-> $past(phase) == SWAP_PHASE)
  else $error("bank history changed in phase %0d", $past(phase));

  // Each reader keeps its bank across its whole window
  for (genvar r = 0; r < `AA_WTS_READERS; r++) begin : g_reader
    localparam logic [`AA_PHASE_W-1:0] FIRST = `AA_PHASE_W'(WINDOW[r] % `AA_CYCLES);
    a_window_bank :
    assert property (@(posedge clk) disable iff (in_reset || !reset_seen || !settled || !phase_steady)
        $changed(reader_bank[r]) |-> phase == FIRST)
    else $error("reader %0d changed bank in phase %0d", r, phase);
  end

endmodule

bind aa_wts aa_wts_chk u_chk (
    .clk             (clk),
    .rst_tree        (rst_tree),
    .phase           (phase),
    .xs_cmd_swap     (xs_cmd_swap),
    .wts_req         (wts_req),
    .wts_we          (wts_we),
    .wts_done        (wts_done),
    .wts_ack         (wts_ack),
    .wts_refused     (wts_refused),
    .ctl_arm_set     (ctl_arm_set),
    .ctl_arm_clr     (ctl_arm_clr),
    .wts_armed       (wts_armed),
    .wts_active_bank (wts_active_bank),
    .wts_blocked     (wts_blocked),
    .wts_swapped     (wts_swapped),
    .wts_unarmed_swap(wts_unarmed_swap),
    .reader_bank     (reader_bank),
    .history         (u_swap.history_reg),
    .request_valid   (request_valid),
    .request_bank    (request_bank),
    .request_refused (request_refused),
    .write_accept    (write_accept),
    .hold_we         (hold_we),
    .hold_hit        (hold_hit),
    .bank_write      (bank_write),
    .bank_refused    (bank_refused),
    .follow_hit      (follow_hit),
    .hold_value      (hold_value),
    .wts_rdata       (wts_rdata),
    .request_walk    (request_walk),
    .request_last    (request_reg[REQ_LAST]),
    .request_offset  (request_reg[REQ_OFFSET+:OFFSET_W]),
    .write_a         (write_a),
    .write_b         (write_b),
    .wts_crc_a       (wts_crc_a),
    .wts_crc_b       (wts_crc_b),
    .wts_fresh_a     (wts_fresh_a),
    .wts_fresh_b     (wts_fresh_b)
);
