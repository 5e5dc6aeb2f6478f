// Bank swap and history proof harness
`default_nettype none
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts_swap_fm (
    input wire clk,
    input wire strobe_taken,
    input wire cmd_swap,
    input wire arm_set,
    input wire arm_clr
);

  localparam integer READERS = `AA_WTS_READERS;
  localparam integer HIST = `AA_BANK_HIST;
  localparam integer RESET_CYCLES = 2;
  localparam integer SINCE_W = 4;

  // Window start of each section reader, from the section bus table
  function integer window;
    input integer reader;
    begin
      case (reader)
        `AA_RD_CAL:      window = `AA_WIN_CAL;
        `AA_RD_CLU_SEED: window = `AA_WIN_CLU_SEED;
        `AA_RD_CLU_CLUS: window = `AA_WIN_CLU_CLUS;
        `AA_RD_FEAT:     window = `AA_WIN_FEAT;
        `AA_RD_L1:       window = `AA_WIN_L1;
        `AA_RD_L1_REQ:   window = `AA_WIN_L1_REQ;
        `AA_RD_L2:       window = `AA_WIN_L2;
        `AA_RD_L2_REQ:   window = `AA_WIN_L2_REQ;
        `AA_RD_HEAD:     window = `AA_WIN_HEAD;
        `AA_RD_HEAD_REQ: window = `AA_WIN_HEAD_REQ;
        `AA_RD_OUT_K:    window = `AA_WIN_OUT_K;
        default:         window = `AA_WIN_OUT_Q;
      endcase
    end
  endfunction

  // Reset at the start only
  reg [1:0] age = 2'd0;
  wire in_reset = (age < RESET_CYCLES);

  always @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 1'b1;
    end
  end

  // Phase as aa_ctl drives it. A taken strobe (the lock, a relock or a strobe at phase 0)
  // makes the next cycle phase 1, so a relock may move the phase at any cycle.
  reg locked;
  reg [`AA_PHASE_W-1:0] phase;
  wire taken = strobe_taken && !in_reset;
  wire moves = taken && locked && (phase != {`AA_PHASE_W{1'b0}});

  always @(posedge clk) begin
    if (in_reset) begin
      locked <= 1'b0;
      phase  <= {`AA_PHASE_W{1'b0}};
    end else if (taken) begin
      locked <= 1'b1;
      phase  <= 4'd1;
    end else if (locked) begin
      phase <= (phase == `AA_CYCLES - 1) ? {`AA_PHASE_W{1'b0}} : phase + 1'b1;
    end
  end

  // Swap commands come in the cycle after a taken strobe, and arm writes at any cycle
  reg taken_reg;

  always @(posedge clk) begin
    taken_reg <= taken;
  end

  wire command = cmd_swap && taken_reg && !in_reset;
  wire set = arm_set && !in_reset;
  wire clear = arm_clr && !in_reset;

  always @(*) begin
    assume (!(arm_set && arm_clr));
  end

  wire armed;
  wire active_bank;
  wire blocked;
  wire swapped;
  wire unarmed_swap;
  wire [READERS-1:0] reader_bank;
  wire [5:0] mismatch;

  aa_wts_swap u_swap (
      .clk         (clk),
      .rst_tree    (in_reset ? 3'b111 : 3'b000),
      .phase       (phase),
      .xs_cmd_swap (command),
      .arm_set     (set),
      .arm_clr     (clear),
      .armed       (armed),
      .active_bank (active_bank),
      .blocked     (blocked),
      .swapped     (swapped),
      .unarmed_swap(unarmed_swap),
      .reader_bank (reader_bank),
      .mismatch    (mismatch)
  );

  // Reference arming, active bank and bank of every crossing started. A crossing starts
  // in the cycle after its strobe, and the command sees the armed state before a write
  // in the same cycle.
  reg ref_armed;
  reg ref_active;
  reg [HIST-1:0] ref_history;
  reg [SINCE_W-1:0] since_relock;
  wire start = (phase == `AA_SWAP_PHASE);
  wire execute = command && ref_armed;

  always @(posedge clk) begin
    if (in_reset) begin
      ref_armed   <= 1'b0;
      ref_active  <= 1'b0;
      ref_history <= {HIST{1'b0}};
    end else begin
      ref_armed  <= set ? 1'b1 : clear ? 1'b0 : execute ? 1'b0 : ref_armed;
      ref_active <= ref_active ^ execute;
      if (start) begin
        ref_history <= {ref_history[HIST-2:0], ref_active ^ execute};
      end
    end
  end

  // Count the crossings started since the lock or the last relock that moved the phase
  always @(posedge clk) begin
    if (in_reset || !locked || moves) begin
      since_relock <= {SINCE_W{1'b0}};
    end else if (start && (since_relock != HIST)) begin
      since_relock <= since_relock + 1'b1;
    end
  end

  // History entry that a reader serves in each phase. The reader is in cycle
  // served = WINDOW + (phase - WINDOW) mod 14 of its crossing, whose bank was recorded at
  // the end of its cycle 1, and one newer crossing is recorded every 14 cycles after that.
  function [63:0] age_table;
    input integer window_start;
    integer p;
    integer served;
    begin
      age_table = 64'd0;
      for (p = 0; p < `AA_CYCLES; p = p + 1) begin
        served = window_start + (p - window_start % `AA_CYCLES + `AA_CYCLES) % `AA_CYCLES;
        age_table[4*p+:4] = (served - 2) / `AA_CYCLES;
      end
    end
  endfunction

  // Every reader carries the bank of the crossing that its window serves, for every
  // crossing started on the current phase. Crossings started before a relock are flushed.
  wire [15:0] history_padded = {{(16 - HIST) {1'b0}}, ref_history};
  genvar r;
  generate
    for (r = 0; r < READERS; r = r + 1) begin : g_reader
      localparam [63:0] AGES = age_table(window(r));
      wire [3:0] age_index = AGES[4*phase+:4];

      always @(*) begin
        if (!in_reset && locked && (age_index < since_relock)) begin
          assert (reader_bank[r] == history_padded[age_index]);
        end
      end
    end
  endgenerate

  // A bank that a crossing in flight still reads is never open for writes. The oldest
  // entry leaves the read span in its crossing's cycle 131, before the next start.
  wire [HIST-1:0] other_bank = ref_history ^ {HIST{ref_active}};
  wire in_use = (|other_bank[HIST-2:0]) || (other_bank[HIST-1] && !start);

  always @(*) begin
    if (!in_reset) begin
      // The swap takes effect in its own crossing and disarms
      assert (armed == ref_armed);
      assert (active_bank == ref_active);
      assert (!in_use || blocked);
      assert (!ref_armed || blocked);

      // Lemmas
      assert (phase < `AA_CYCLES);
      assert (locked || (phase == {`AA_PHASE_W{1'b0}}));
      assert (since_relock <= HIST);
    end
  end

endmodule
