// Bank swap and history properties
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts_swap_prop (
    input logic clk,
    input logic [2:0] rst_tree,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic xs_cmd_swap,
    input logic arm_set,
    input logic arm_clr,
    input logic armed,
    input logic active_bank,
    input logic blocked,
    input logic [`AA_WTS_READERS-1:0] reader_bank
);

  localparam int READERS = `AA_WTS_READERS;
  localparam int HIST = `AA_BANK_HIST;

  function automatic int window(input int reader);
    case (reader)
      `AA_RD_CAL:      return `AA_WIN_CAL;
      `AA_RD_CLU_SEED: return `AA_WIN_CLU_SEED;
      `AA_RD_CLU_CLUS: return `AA_WIN_CLU_CLUS;
      `AA_RD_FEAT:     return `AA_WIN_FEAT;
      `AA_RD_L1:       return `AA_WIN_L1;
      `AA_RD_L1_REQ:   return `AA_WIN_L1_REQ;
      `AA_RD_L2:       return `AA_WIN_L2;
      `AA_RD_L2_REQ:   return `AA_WIN_L2_REQ;
      `AA_RD_HEAD:     return `AA_WIN_HEAD;
      `AA_RD_HEAD_REQ: return `AA_WIN_HEAD_REQ;
      `AA_RD_OUT_K:    return `AA_WIN_OUT_K;
      default:         return `AA_WIN_OUT_Q;
    endcase
  endfunction

  // History entry a reader serves in a phase: the reader is in cycle
  // window + (phase - window) mod 14 of its crossing, whose bank was recorded at the end
  // of its cycle 1, and a newer crossing is recorded every 14 cycles after that
  function automatic int served_age(input int reader, input int p);
    int served;
    served = window(reader) + (p - window(reader) % `AA_CYCLES + `AA_CYCLES) % `AA_CYCLES;
    return (served - 2) / `AA_CYCLES;
  endfunction

  logic voted_reset;
  logic reset_seen;
  logic [`AA_PHASE_W-1:0] last_phase;
  logic start;
  logic jump;
  int since_reg;
  int since_relock;
  logic ref_armed;
  logic ref_active;
  logic [HIST-1:0] ref_history;
  logic execute;
  logic [READERS-1:0] expect_bank;
  logic [READERS-1:0] checked;
  logic [HIST-1:0] other_bank;
  logic in_use;

  initial begin
    since_reg = 0;
    reset_seen = 1'b0;
  end

  assign voted_reset = (rst_tree[0] & rst_tree[1]) | (rst_tree[1] & rst_tree[2]) |
                       (rst_tree[0] & rst_tree[2]);
  assign start = (phase == `AA_SWAP_PHASE);
  assign execute = xs_cmd_swap && start && ref_armed;

  // Count the crossings started since the lock or the last relock that moved the phase.
  // A phase that does not follow the last one marks a relock in the cycle after its
  // strobe, and a phase held at 0 marks the wait for the lock.
  assign jump = voted_reset ||
                (phase != ((last_phase == `AA_PHASE_W'(`AA_CYCLES - 1)) ? '0 : last_phase + 1'b1));
  assign since_relock = jump ? 0 : since_reg;

  always @(posedge clk) begin
    last_phase <= phase;
    since_reg  <= (since_relock < HIST) ? since_relock + int'(start) : since_relock;
  end

  // Reference arming, active bank and bank of every crossing in flight. The command
  // sees the armed state before a write in the same cycle.
  always @(posedge clk) begin
    if (voted_reset) begin
      reset_seen  <= 1'b1;
      ref_armed   <= 1'b0;
      ref_active  <= 1'b0;
      ref_history <= '0;
    end else begin
      ref_armed  <= arm_set ? 1'b1 : arm_clr ? 1'b0 : execute ? 1'b0 : ref_armed;
      ref_active <= ref_active ^ execute;
      if (phase == `AA_SWAP_PHASE) ref_history <= {ref_history[HIST-2:0], ref_active ^ execute};
    end
  end

  // Check the readers that serve a crossing started since the last relock. Crossings
  // started before it are flushed, so their readers are free.
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      expect_bank[r] = ref_history[served_age(r, int'(phase))];
      checked[r] = served_age(r, int'(phase)) < since_relock;
    end
  end

  // A crossing in flight still reads the bank of each history entry, except the oldest
  // one in a start cycle
  assign other_bank = ref_history ^ {HIST{ref_active}};
  assign in_use = (|other_bank[HIST-2:0]) || (other_bank[HIST-1] && !start);

  // An armed swap takes effect at its commanded crossing and disarms
  p_swap :
  assert property (@(posedge clk) disable iff (voted_reset || !reset_seen)
      (armed == ref_armed) && (active_bank == ref_active));

  // Every reader serving one crossing uses that crossing's bank
  p_readers :
  assert property (@(posedge clk) disable iff (voted_reset || !reset_seen)
      ((reader_bank ^ expect_bank) & checked) == '0);

  // Writes stay blocked while armed and while a crossing in flight reads the other bank
  p_blocked :
  assert property (@(posedge clk) disable iff (voted_reset || !reset_seen)
      (ref_armed || in_use) |-> blocked);

endmodule

bind aa_wts_swap aa_wts_swap_prop u_swap_prop (
    .clk        (clk),
    .rst_tree   (rst_tree),
    .phase      (phase),
    .xs_cmd_swap(xs_cmd_swap),
    .arm_set    (arm_set),
    .arm_clr    (arm_clr),
    .armed      (armed),
    .active_bank(active_bank),
    .blocked    (blocked),
    .reader_bank(reader_bank)
);
