// Bank swap and history
`include "aa_defines.vh"
`include "aa_wts_defines.vh"

module aa_wts_swap (
    input  wire                       clk,
    input  wire [                2:0] rst_tree,
    input  wire [    `AA_PHASE_W-1:0] phase,
    input  wire                       xs_cmd_swap,
    input  wire                       arm_set,
    input  wire                       arm_clr,
    output wire                       armed,
    output wire                       active_bank,
    output wire                       blocked,
    output wire                       swapped,
    output wire                       unarmed_swap,
    output wire [`AA_WTS_READERS-1:0] reader_bank,
    output wire [                5:0] mismatch
);

  localparam integer PHASES = 1 << `AA_PHASE_W;
  localparam [`AA_PHASE_W-1:0] LAST_PHASE = `AA_CYCLES - 1;
  localparam [`AA_BLOCK_W-1:0] BLOCK_START = `AA_BLOCK_CROSSINGS;
  localparam [`AA_BLOCK_W-1:0] BLOCK_LAST = 1;

  // Window start of each reader
  function integer reader_window;
    input integer reader;
    begin
      case (reader)
        `AA_RD_CAL:      reader_window = `AA_WIN_CAL;
        `AA_RD_CLU_SEED: reader_window = `AA_WIN_CLU_SEED;
        `AA_RD_CLU_CLUS: reader_window = `AA_WIN_CLU_CLUS;
        `AA_RD_FEAT:     reader_window = `AA_WIN_FEAT;
        `AA_RD_L1:       reader_window = `AA_WIN_L1;
        `AA_RD_L1_REQ:   reader_window = `AA_WIN_L1_REQ;
        `AA_RD_L2:       reader_window = `AA_WIN_L2;
        `AA_RD_L2_REQ:   reader_window = `AA_WIN_L2_REQ;
        `AA_RD_HEAD:     reader_window = `AA_WIN_HEAD;
        `AA_RD_HEAD_REQ: reader_window = `AA_WIN_HEAD_REQ;
        `AA_RD_OUT_K:    reader_window = `AA_WIN_OUT_K;
        default:         reader_window = `AA_WIN_OUT_Q;
      endcase
    end
  endfunction

  // Phases whose served cycle falls in the later history entry
  function [PHASES-1:0] late_phases;
    input integer window;
    integer p;
    integer served;
    begin
      late_phases = {PHASES{1'b0}};
      for (p = 0; p < `AA_CYCLES; p = p + 1) begin
        served = window + (p - window % `AA_CYCLES + `AA_CYCLES) % `AA_CYCLES;
        late_phases[p] = ((served - 2) / `AA_CYCLES) != ((window - 2) / `AA_CYCLES);
      end
    end
  endfunction

  wire start;
  wire swap_command;
  wire swap_execute;
  wire swap_unarmed;
  wire [`AA_PHASE_W-1:0] phase_next;

  wire armed_reg;
  reg armed_next;
  wire active_reg;
  wire active_next;
  wire [`AA_BLOCK_W-1:0] block_reg;
  reg [`AA_BLOCK_W-1:0] block_next;
  wire [`AA_BANK_HIST-1:0] history_reg;
  wire [`AA_BANK_HIST-1:0] history_shifted;
  wire [`AA_BANK_HIST-1:0] history_next;
  wire [`AA_WTS_READERS-1:0] reader_reg;
  wire [`AA_WTS_READERS-1:0] reader_next;
  wire [1:0] event_reg;

  // Decode the crossing start
  assign start = (phase == `AA_SWAP_PHASE);
  assign swap_command = xs_cmd_swap && start;
  assign swap_execute = swap_command && armed_reg;
  assign swap_unarmed = swap_command && !armed_reg;
  assign phase_next = (phase == LAST_PHASE) ? {`AA_PHASE_W{1'b0}} : phase + 1'b1;

  // Arm state, where a write in the swap cycle applies after the command
  always @* begin
    armed_next = armed_reg;
    if (swap_execute) begin
      armed_next = 1'b0;
    end
    if (arm_set) begin
      armed_next = 1'b1;
    end else if (arm_clr) begin
      armed_next = 1'b0;
    end
  end

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_armed_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (armed_next),
      .q       (armed_reg),
      .mismatch(mismatch[0])
  );

  // Active bank
  assign active_next = active_reg ^ swap_execute;

  aa_tmr_reg #(
      .WIDTH(1)
  ) u_active_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (active_next),
      .q       (active_reg),
      .mismatch(mismatch[1])
  );

  // Count the blocked crossings down at every crossing start
  // Count at the start phase rather than at phase 0, because a relock crossing has no phase 0.
  always @* begin
    block_next = block_reg;
    if (swap_execute) begin
      block_next = BLOCK_START;
    end else if (start && (block_reg != {`AA_BLOCK_W{1'b0}})) begin
      block_next = block_reg - 1'b1;
    end
  end

  aa_tmr_reg #(
      .WIDTH(`AA_BLOCK_W)
  ) u_block_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (block_next),
      .q       (block_reg),
      .mismatch(mismatch[2])
  );

  // Shift the bank of the starting crossing into the history
  assign history_shifted = {history_reg[`AA_BANK_HIST-2:0], active_next};
  assign history_next = start ? history_shifted : history_reg;

  aa_tmr_reg #(
      .WIDTH(`AA_BANK_HIST)
  ) u_history_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (start),
      .d       (history_shifted),
      .q       (history_reg),
      .mismatch(mismatch[3])
  );

  // Select one cycle ahead the bank each reader serves
  genvar r;
  generate
    for (r = 0; r < `AA_WTS_READERS; r = r + 1) begin : g_reader
      localparam integer WINDOW = reader_window(r);
      localparam integer EARLY = (WINDOW - 2) / `AA_CYCLES;
      localparam integer LATE = (EARLY + 1 < `AA_BANK_HIST) ? EARLY + 1 : EARLY;
      localparam [PHASES-1:0] LATE_PHASES = late_phases(WINDOW);
      assign reader_next[r] = LATE_PHASES[phase_next] ? history_next[LATE] : history_next[EARLY];
    end
  endgenerate

  aa_tmr_reg #(
      .WIDTH(`AA_WTS_READERS)
  ) u_reader_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (reader_next),
      .q       (reader_reg),
      .mismatch(mismatch[4])
  );

  // Register the swap events
  aa_tmr_reg #(
      .WIDTH(2)
  ) u_event_reg (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       ({swap_unarmed, swap_execute}),
      .q       (event_reg),
      .mismatch(mismatch[5])
  );

  assign armed = armed_reg;
  assign active_bank = active_reg;
  // Report armed as blocked too, which is what software sees as WRITE_BLOCKED
  // Release the window in the start cycle of the tenth crossing after the swap, where the count
  // leaves one.
  assign blocked = armed_reg || (block_reg > BLOCK_LAST) || ((block_reg == BLOCK_LAST) && !start);
  assign swapped = event_reg[0];
  assign unarmed_swap = event_reg[1];
  assign reader_bank = reader_reg;

endmodule
