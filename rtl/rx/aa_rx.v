// Link receiver
`include "aa_defines.vh"

module aa_rx (
    input wire clk,
    input wire rst,
    input wire [2:0] rst_tree,
    input wire [`AA_LINKS_W-1:0] s_link_data,
    input wire [`AA_PHASE_W-1:0] phase,
    input wire [`AA_BC_W-1:0] xs_bc,
    input wire xs_bc_synced,
    input wire xs_cmd_bc0,
    input wire xs_cmd_resync,
    input wire xs_cmd_link_reset,
    input wire [`AA_DELAYS_W-1:0] cfg_link_delay,
    input wire [`AA_NUM_LINKS-1:0] cfg_link_mask,
    input wire cfg_tp_enable,
    input wire [`AA_NUM_LINKS-1:0] cfg_tp_links,
    input wire [`AA_TP_CELLS_W-1:0] cfg_tp_cells,
    output wire [`AA_CODES_W-1:0] rx_codes,
    output wire [`AA_NUM_LINKS-1:0] rx_link_bad,
    output wire [`AA_BC_W-1:0] rx_bc,
    output wire [`AA_XST_W-1:0] rx_status,
    output wire [`AA_NUM_LINKS-1:0] rx_link_err,
    output wire [`AA_NUM_LINKS-1:0] rx_misaligned,
    output wire [`AA_DELAYS_W-1:0] rx_offset,
    output wire rx_upset
);

  localparam integer LINE_WORDS = `AA_MAX_DELAY;
  localparam integer LINE_W = LINE_WORDS * `AA_LINK_W;
  localparam integer TAPS_W = LINE_W + `AA_LINK_W;
  localparam integer HDR_BC_W = `AA_LW_BC_MSB - `AA_LW_BC_LSB + 1;
  localparam integer CELLS_W = `AA_LW_CELLS_MSB + 1;
  localparam integer STATE_W = `AA_NUM_LINKS + `AA_DELAYS_W;
  localparam integer TAKEN_W = `AA_BC_W + 4 + `AA_NUM_LINKS;
  localparam integer ERRORS_W = 2 * `AA_NUM_LINKS;
  localparam integer UPSETS = 4;

  // Stop on a link count that the link and delay buses do not carry
  generate
    if ((`AA_NUM_LINKS * `AA_LINK_W != `AA_LINKS_W) ||
        (`AA_NUM_LINKS * `AA_DELAY_W != `AA_DELAYS_W)) begin : g_check_links
      aa_error_AA_NUM_LINKS_differs_from_AA_LINKS_W_and_AA_DELAYS_W u_error ();
    end else if (`AA_CODES_W != `AA_NUM_LINKS * CELLS_W) begin : g_check_codes
      aa_error_AA_CODES_W_not_sized_by_AA_NUM_LINKS_in_aa_rx u_error ();
    end
  endgenerate

  localparam [`AA_PHASE_W-1:0] PH_SELECT = 1;
  localparam [`AA_PHASE_W-1:0] PH_CHECK = 2;
  localparam [`AA_PHASE_W-1:0] PH_OUT = `AA_T_RX % `AA_CYCLES;

  wire select_en;
  wire check_en;
  wire out_en;

  // Crossing fields taken with the words, held in three copies because they
  // steer the misalignment state or come from the configuration
  wire [TAKEN_W-1:0] taken_d;
  wire [TAKEN_W-1:0] taken_q;
  wire [`AA_BC_W-1:0] bc_reg;
  wire bc0_reg;
  wire synced_reg;
  wire clear_reg;
  wire pattern_reg;
  wire [`AA_NUM_LINKS-1:0] masked_reg;
  wire [UPSETS-1:0] mismatch;

  // Input flops
  reg [`AA_LINKS_W-1:0] link_in_reg;

  // Misalignment state
  wire [STATE_W-1:0] state_q;
  wire [STATE_W-1:0] state_d;
  wire [`AA_NUM_LINKS-1:0] misaligned_q;
  wire [`AA_DELAYS_W-1:0] offset_q;
  wire [`AA_NUM_LINKS-1:0] misaligned_d;
  wire [`AA_DELAYS_W-1:0] offset_d;

  // Per-link results
  wire [`AA_NUM_LINKS-1:0] substituted;
  wire any_substituted;
  wire [`AA_NUM_LINKS-1:0] parity_err;
  wire [`AA_NUM_LINKS-1:0] bc_err;
  wire [`AA_NUM_LINKS-1:0] bad;
  wire [`AA_CODES_W-1:0] codes_next;
  wire [ERRORS_W-1:0] errors_q;
  wire [`AA_NUM_LINKS-1:0] parity_err_reg;
  wire [`AA_NUM_LINKS-1:0] bc_err_reg;

  // Record
  wire [`AA_XST_W-1:0] status_next;
  reg [`AA_CODES_W-1:0] codes_out_reg;
  reg [`AA_NUM_LINKS-1:0] link_bad_out_reg;
  reg [`AA_BC_W-1:0] bc_out_reg;
  reg [`AA_XST_W-1:0] status_out_reg;
  wire [`AA_NUM_LINKS-1:0] link_err_reg;
  wire [`AA_NUM_LINKS-1:0] link_err_next;

  assign select_en = (phase == PH_SELECT);
  assign check_en = (phase == PH_CHECK);
  assign out_en = (phase == PH_OUT);

  // Sample the links every cycle
  always @(posedge clk) begin
    link_in_reg <= s_link_data;
  end

  // Take the crossing fields
  assign taken_d = {
    xs_bc,
    xs_cmd_bc0,
    xs_bc_synced,
    xs_cmd_resync | xs_cmd_link_reset,
    any_substituted,
    cfg_link_mask
  };

  aa_tmr_reg #(
      .WIDTH(TAKEN_W)
  ) u_taken (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (select_en),
      .d       (taken_d),
      .q       (taken_q),
      .mismatch(mismatch[1])
  );

  assign {bc_reg, bc0_reg, synced_reg, clear_reg, pattern_reg, masked_reg} = taken_q;

  genvar link;
  generate
    for (link = 0; link < `AA_NUM_LINKS; link = link + 1) begin : g_link
      wire [`AA_LINK_W-1:0] word_now;
      wire [`AA_DELAY_W-1:0] delay;
      reg [LINE_W-1:0] line_reg;
      wire [LINE_W-1:0] line_kept;
      wire [LINE_W-1:0] line_next;
      wire [TAPS_W-1:0] taps;
      wire [`AA_LINK_W-1:0] delayed;
      wire [`AA_LINK_W-1:0] pattern;
      reg [`AA_LINK_W-1:0] word_reg;
      wire [HDR_BC_W-1:0] header_bc;
      wire [HDR_BC_W-1:0] crossing_bc;
      wire parity_ok;
      wire bc_match;
      wire align_check;
      wire keep_state;

      assign word_now = link_in_reg[`AA_LINK_W*link+:`AA_LINK_W];
      assign delay = cfg_link_delay[`AA_DELAY_W*link+:`AA_DELAY_W];

      // Clear on link reset before the push
      assign line_kept = xs_cmd_link_reset ? {LINE_W{1'b0}} : line_reg;
      assign line_next = {line_kept[LINE_W-`AA_LINK_W-1:0], word_now};

      always @(posedge clk) begin
        if (rst) begin
          line_reg <= {LINE_W{1'b0}};
        end else if (select_en) begin
          line_reg <= line_next;
        end
      end

      // Pick the word of crossing n - d
      assign taps = {line_kept, word_now};
      assign delayed = taps[`AA_LINK_W*delay+:`AA_LINK_W];

      // Substitute the test pattern
      assign pattern = {xs_bc[HDR_BC_W-1:0], ~^{xs_bc[HDR_BC_W-1:0], cfg_tp_cells}, cfg_tp_cells};
      assign substituted[link] = cfg_tp_enable & cfg_tp_links[link] & ~cfg_link_mask[link];

      always @(posedge clk) begin
        if (select_en) begin
          word_reg <= substituted[link] ? pattern : delayed;
        end
      end

      // Check parity and bunch count
      assign header_bc = word_reg[`AA_LW_BC_MSB:`AA_LW_BC_LSB];
      assign crossing_bc = bc_reg[HDR_BC_W-1:0];
      assign parity_ok = ^word_reg;
      assign bc_match = (header_bc == crossing_bc);
      assign parity_err[link] = ~masked_reg[link] & ~parity_ok;
      assign bc_err[link] = ~masked_reg[link] & parity_ok & synced_reg & ~bc0_reg & ~bc_match;

      // Update the alignment at BC0
      assign align_check = ~masked_reg[link] & parity_ok & bc0_reg;
      assign keep_state = ~masked_reg[link] & ~clear_reg;
      assign misaligned_d[link] = align_check ? ~bc_match : (keep_state & misaligned_q[link]);
      assign offset_d[`AA_DELAY_W*link+:`AA_DELAY_W] =
          align_check ? (header_bc - crossing_bc) :
          (keep_state ? offset_q[`AA_DELAY_W*link+:`AA_DELAY_W] : {`AA_DELAY_W{1'b0}});

      // Zero the cells of bad and masked links
      assign bad[link] = ~masked_reg[link] & (parity_err_reg[link] | bc_err_reg[link] |
                                              misaligned_q[link]);
      assign codes_next[CELLS_W*link+:CELLS_W] = (bad[link] | masked_reg[link]) ?
                                                 {CELLS_W{1'b0}} : word_reg[CELLS_W-1:0];
    end
  endgenerate

  assign any_substituted = |substituted;

  // Hold the link errors in three copies, because they feed the link counters
  aa_tmr_reg #(
      .WIDTH(ERRORS_W)
  ) u_errors (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (check_en),
      .d       ({bc_err, parity_err}),
      .q       (errors_q),
      .mismatch(mismatch[2])
  );

  assign parity_err_reg = errors_q[`AA_NUM_LINKS-1:0];
  assign bc_err_reg = errors_q[ERRORS_W-1:`AA_NUM_LINKS];

  // Hold the misalignment state in three copies
  assign state_d = {offset_d, misaligned_d};

  aa_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (check_en),
      .d       (state_d),
      .q       (state_q),
      .mismatch(mismatch[0])
  );

  assign misaligned_q = state_q[`AA_NUM_LINKS-1:0];
  assign offset_q = state_q[STATE_W-1:`AA_NUM_LINKS];

  // Register the record
  assign status_next = ({{(`AA_XST_W - 1) {1'b0}}, |(parity_err_reg | bc_err_reg)} <<
                        `AA_XST_LINK_ERR) |
                       ({{(`AA_XST_W - 1) {1'b0}}, |misaligned_q} << `AA_XST_MISALIGNED) |
                       ({{(`AA_XST_W - 1) {1'b0}}, bc0_reg} << `AA_XST_BC0) |
                       ({{(`AA_XST_W - 1) {1'b0}}, pattern_reg} << `AA_XST_TEST_PATTERN);

  always @(posedge clk) begin
    if (out_en) begin
      codes_out_reg    <= codes_next;
      link_bad_out_reg <= bad;
      bc_out_reg       <= bc_reg;
      status_out_reg   <= status_next;
    end
  end

  // Pulse the link errors for one cycle
  assign link_err_next = out_en ? (parity_err_reg | bc_err_reg) : {`AA_NUM_LINKS{1'b0}};

  aa_tmr_reg #(
      .WIDTH(`AA_NUM_LINKS)
  ) u_link_err (
      .clk     (clk),
      .rst_tree(rst_tree),
      .we      (1'b1),
      .d       (link_err_next),
      .q       (link_err_reg),
      .mismatch(mismatch[3])
  );

  // Merge the registered disagreement flags
  assign rx_upset = |mismatch;

  assign rx_codes = codes_out_reg;
  assign rx_link_bad = link_bad_out_reg;
  assign rx_bc = bc_out_reg;
  assign rx_status = status_out_reg;
  assign rx_link_err = link_err_reg;
  assign rx_misaligned = misaligned_q;
  assign rx_offset = offset_q;

endmodule
