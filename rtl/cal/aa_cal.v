// Cell calibration
`include "aa_defines.vh"

module aa_cal (
    input wire clk,
    input wire [2:0] rst_tree,
    input wire [`AA_PHASE_W-1:0] phase,
    input wire [`AA_CODES_W-1:0] rx_codes,
    input wire [`AA_NUM_LINKS-1:0] rx_link_bad,
    input wire [`AA_BC_W-1:0] rx_bc,
    input wire [`AA_XST_W-1:0] rx_status,
    input wire [`AA_NUM_CELLS*`AA_GAIN_W-1:0] cal_gain,
    input wire [`AA_NUM_CELLS*`AA_THR_W-1:0] cal_thr,
    output wire [`AA_ES_W-1:0] cal_energy,
    output wire [`AA_NUM_CELLS-1:0] cal_sat,
    output wire [`AA_SUM_W-1:0] cal_total,
    output wire [`AA_NUM_LINKS-1:0] cal_link_bad,
    output wire [`AA_BC_W-1:0] cal_bc,
    output wire [`AA_XST_W-1:0] cal_status,
    output wire upset
);

  localparam integer EXP_W = 4;
  localparam integer MANT_W = 3;
  localparam integer SIGNIF_W = MANT_W + 1;
  localparam integer SCALED_W = SIGNIF_W + `AA_GAIN_W;
  localparam integer MAX_SHIFT = 14;
  localparam integer PRODUCT_W = SCALED_W + MAX_SHIFT;
  localparam integer QUOTIENT_W = PRODUCT_W - `AA_GAIN_FRAC;
  localparam integer GROUP_CELLS = 8;
  localparam integer GROUPS = `AA_NUM_CELLS / GROUP_CELLS;
  localparam integer GROUP_W = `AA_E_W + 3;

  localparam [EXP_W-1:0] EXP_ONE = 1;

  // Stop on a cell count that the group sums would cut short
  generate
    if ((GROUPS < 1) || (`AA_NUM_CELLS % GROUP_CELLS != 0)) begin : g_check_groups
      aa_error_AA_NUM_CELLS_not_a_multiple_of_8_in_aa_cal u_error ();
    end else if ((`AA_CODES_W != `AA_NUM_CELLS * `AA_CODE_W) ||
                 (`AA_ES_W != `AA_NUM_CELLS * `AA_E_W)) begin : g_check_widths
      aa_error_AA_CODES_W_or_AA_ES_W_not_sized_by_AA_NUM_CELLS_in_aa_cal u_error ();
    end
  endgenerate

  localparam [`AA_PHASE_W-1:0] PH_MULTIPLY = (`AA_T_RX + 1) % `AA_CYCLES;
  localparam [`AA_PHASE_W-1:0] PH_ROUND = (`AA_T_RX + 2) % `AA_CYCLES;
  localparam [`AA_PHASE_W-1:0] PH_GROUP = (`AA_T_RX + 3) % `AA_CYCLES;
  localparam [`AA_PHASE_W-1:0] PH_OUT = `AA_T_CAL % `AA_CYCLES;

  wire multiply_en;
  wire round_en;
  wire group_en;
  wire out_en;

  wire [`AA_ES_W-1:0] energy_next;
  wire [`AA_NUM_CELLS-1:0] sat_next;
  reg [`AA_ES_W-1:0] energy_reg;
  reg [`AA_NUM_CELLS-1:0] sat_reg;

  reg [GROUPS*GROUP_W-1:0] group_next;
  reg [GROUPS*GROUP_W-1:0] group_reg;
  reg [`AA_SUM_W-1:0] total_next;
  wire [`AA_XST_W-1:0] status_next;

  reg [`AA_ES_W-1:0] energy_out_reg;
  reg [`AA_NUM_CELLS-1:0] sat_out_reg;
  reg [`AA_SUM_W-1:0] total_out_reg;
  reg [`AA_NUM_LINKS-1:0] link_bad_out_reg;
  reg [`AA_BC_W-1:0] bc_out_reg;
  reg [`AA_XST_W-1:0] status_out_reg;

  assign multiply_en = (phase == PH_MULTIPLY);
  assign round_en = (phase == PH_ROUND);
  assign group_en = (phase == PH_GROUP);
  assign out_en = (phase == PH_OUT);

  // Per-cell lanes
  genvar lane;
  generate
    for (lane = 0; lane < `AA_NUM_CELLS; lane = lane + 1) begin : g_lane
      wire [`AA_CODE_W-1:0] code;
      wire [EXP_W-1:0] exponent;
      wire [MANT_W-1:0] mantissa;
      wire [SIGNIF_W-1:0] significand;
      wire [EXP_W-1:0] shift;
      wire [`AA_GAIN_W-1:0] gain;
      wire [SCALED_W-1:0] scaled;
      wire [PRODUCT_W-1:0] product_next;
      reg [PRODUCT_W-1:0] product_reg;
      wire [QUOTIENT_W-1:0] quotient;
      wire round_up;
      wire [QUOTIENT_W-1:0] rounded;
      wire saturated;
      wire [`AA_E_W-1:0] clipped;
      wire [`AA_THR_W-1:0] threshold;

      assign code = rx_codes[`AA_CODE_W*lane+:`AA_CODE_W];
      assign exponent = code[`AA_CODE_W-1:MANT_W];
      assign mantissa = code[MANT_W-1:0];
      assign gain = cal_gain[`AA_GAIN_W*lane+:`AA_GAIN_W];
      assign threshold = cal_thr[`AA_THR_W*lane+:`AA_THR_W];

      // Multiply the significand by the gain, then shift by the exponent
      // This equals raw * gain, because raw is the significand shifted by
      // e - 1, and it needs only a 4 x 12 multiplier.
      assign significand = {(exponent != {EXP_W{1'b0}}), mantissa};
      assign shift = (exponent == {EXP_W{1'b0}}) ? {EXP_W{1'b0}} : exponent - EXP_ONE;
      assign scaled = significand * gain;
      assign product_next = {{MAX_SHIFT{1'b0}}, scaled} << shift;

      always @(posedge clk) begin
        if (multiply_en) begin
          product_reg <= product_next;
        end
      end

      // Round half to even at the gain point
      assign quotient = product_reg[PRODUCT_W-1:`AA_GAIN_FRAC];
      assign round_up = product_reg[`AA_GAIN_FRAC-1] &
                        ((|product_reg[`AA_GAIN_FRAC-2:0]) | quotient[0]);
      assign rounded = quotient + {{(QUOTIENT_W - 1) {1'b0}}, round_up};

      // Saturate and suppress below threshold
      assign saturated = |rounded[QUOTIENT_W-1:`AA_E_W];
      assign clipped = saturated ? `AA_E_MAX : rounded[`AA_E_W-1:0];
      assign energy_next[`AA_E_W*lane+:`AA_E_W] = (clipped < threshold) ? {`AA_E_W{1'b0}} : clipped;
      assign sat_next[lane] = saturated;
    end
  endgenerate

  always @(posedge clk) begin
    if (round_en) begin
      energy_reg <= energy_next;
      sat_reg    <= sat_next;
    end
  end

  // Sum groups of eight cells
  integer group;
  integer member;
  always @(*) begin
    group_next = {(GROUPS * GROUP_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < GROUP_CELLS; member = member + 1) begin
        group_next[GROUP_W*group+:GROUP_W] = group_next[GROUP_W*group+:GROUP_W] +
            {3'b000, energy_reg[`AA_E_W*(GROUP_CELLS*group+member)+:`AA_E_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (group_en) begin
      group_reg <= group_next;
    end
  end

  // Add the group sums
  integer part;
  always @(*) begin
    total_next = {`AA_SUM_W{1'b0}};
    for (part = 0; part < GROUPS; part = part + 1) begin
      total_next = total_next + {{(`AA_SUM_W - GROUP_W) {1'b0}}, group_reg[GROUP_W*part+:GROUP_W]};
    end
  end

  // Register the record
  assign status_next = rx_status | ({{(`AA_XST_W - 1) {1'b0}}, |sat_reg} << `AA_XST_CELL_SAT);

  always @(posedge clk) begin
    if (out_en) begin
      energy_out_reg   <= energy_reg;
      sat_out_reg      <= sat_reg;
      total_out_reg    <= total_next;
      link_bad_out_reg <= rx_link_bad;
      bc_out_reg       <= rx_bc;
      status_out_reg   <= status_next;
    end
  end

  assign cal_energy = energy_out_reg;
  assign cal_sat = sat_out_reg;
  assign cal_total = total_out_reg;
  assign cal_link_bad = link_bad_out_reg;
  assign cal_bc = bc_out_reg;
  assign cal_status = status_out_reg;

  // Every flop here is data, and the load enables are decoded from the voted
  // phase, so the unit has no copies to compare and no reset.
  assign upset = 1'b0;
  wire unused_rst_tree;
  assign unused_rst_tree = &{1'b0, rst_tree};

endmodule
