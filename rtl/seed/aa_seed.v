// Seed finder
`include "aa_defines.vh"

// Cells compared per broadcast beat
`ifndef AA_SEED_BCAST
`define AA_SEED_BCAST 4
`endif

module aa_seed #(
    parameter integer BCAST = `AA_SEED_BCAST
) (
    input wire clk,
    input wire [2:0] rst_tree,
    input wire [`AA_PHASE_W-1:0] phase,
    input wire [`AA_ES_W-1:0] cal_energy,
    input wire [`AA_NUM_CELLS-1:0] cal_sat,
    input wire [`AA_SUM_W-1:0] cal_total,
    input wire [`AA_NUM_LINKS-1:0] cal_link_bad,
    input wire [`AA_BC_W-1:0] cal_bc,
    input wire [`AA_XST_W-1:0] cal_status,
    input wire [`AA_THR_W-1:0] seed_thr,
    input wire [`AA_NBR_W-1:0] seed_nbr,
    output wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx,
    output wire [`AA_NUM_CLUS-1:0] seed_valid,
    output wire [`AA_ES_W-1:0] seed_energy,
    output wire [`AA_NUM_CELLS-1:0] seed_sat,
    output wire [`AA_SUM_W-1:0] seed_total,
    output wire [`AA_NUM_LINKS-1:0] seed_link_bad,
    output wire [`AA_BC_W-1:0] seed_bc,
    output wire [`AA_XST_W-1:0] seed_status,
    output wire upset
);

  // Broadcast schedule
  localparam integer BEATS = `AA_NUM_CELLS / BCAST;
  localparam integer BEAT_W = `AA_PHASE_W;
  localparam [BEAT_W-1:0] LAST_BEAT = BEATS[BEAT_W-1:0] - 4'd1;
  localparam [`AA_CELL_IDX_W-1:0] BEAT_STEP = BCAST[`AA_CELL_IDX_W-1:0];

  // Ranking key: valid, energy, inverted index
  localparam integer KEY_W = 1 + `AA_E_W + `AA_CELL_IDX_W;
  localparam integer LIST_W = 3 * KEY_W;
  localparam integer COUNT_W = 3;
  localparam [COUNT_W-1:0] COUNT_SAT = 4;

  // Six merge levels, an odd last list passes to the next level unmerged. A grid of up to
  // 64 cells ends in one list, and a level of one list only registers it.
  localparam integer LEAVES = `AA_NUM_CELLS;
  localparam integer LISTS1 = (LEAVES + 1) / 2;
  localparam integer LISTS2 = (LISTS1 + 1) / 2;
  localparam integer LISTS3 = (LISTS2 + 1) / 2;
  localparam integer LISTS4 = (LISTS3 + 1) / 2;
  localparam integer LISTS5 = (LISTS4 + 1) / 2;
  localparam integer LISTS6 = (LISTS5 + 1) / 2;

  // Stop on a size the broadcast or the merge tree cannot cover, because the cells left over
  // would be dropped without a warning
  generate
    if ((BCAST < 1) || (`AA_NUM_CELLS % BCAST != 0)) begin : g_check_bcast
      aa_error_AA_NUM_CELLS_not_a_multiple_of_AA_SEED_BCAST u_error ();
    end else if (BEATS > `AA_CYCLES - 1) begin : g_check_beats
      aa_error_AA_SEED_BCAST_gives_more_than_13_beats u_error ();
    end else if (LEAVES > 64) begin : g_check_leaves
      aa_error_AA_NUM_CELLS_above_64_in_aa_seed u_error ();
    end else if ((`AA_ES_W != `AA_NUM_CELLS * `AA_E_W) ||
                 (`AA_NBR_W != `AA_NUM_CELLS * `AA_NUM_CELLS)) begin : g_check_widths
      aa_error_AA_ES_W_or_AA_NBR_W_not_sized_by_AA_NUM_CELLS_in_aa_seed u_error ();
    end
  endgenerate

  // Phases of the merge levels and the record
  localparam integer LEVEL1_PHASE = (`AA_WIN_CLU_SEED + BEATS) % `AA_CYCLES;
  localparam integer LEVEL2_PHASE = (LEVEL1_PHASE + 1) % `AA_CYCLES;
  localparam integer LEVEL3_PHASE = (LEVEL1_PHASE + 2) % `AA_CYCLES;
  localparam integer LEVEL4_PHASE = (LEVEL1_PHASE + 3) % `AA_CYCLES;
  localparam integer LEVEL5_PHASE = (LEVEL1_PHASE + 4) % `AA_CYCLES;
  localparam integer LEVEL6_PHASE = (LEVEL1_PHASE + 5) % `AA_CYCLES;
  localparam integer OUT_PHASE = `AA_T_SEED % `AA_CYCLES;
  localparam [`AA_PHASE_W-1:0] PH_FIRST = `AA_WIN_CLU_SEED % `AA_CYCLES;
  localparam [`AA_PHASE_W-1:0] PH_LEVEL1 = LEVEL1_PHASE[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_LEVEL2 = LEVEL2_PHASE[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_LEVEL3 = LEVEL3_PHASE[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_LEVEL4 = LEVEL4_PHASE[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_LEVEL5 = LEVEL5_PHASE[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_LEVEL6 = LEVEL6_PHASE[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_OUT = OUT_PHASE[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_WRAP = `AA_CYCLES - PH_FIRST;

  // Beat of the broadcast
  reg [BEAT_W-1:0] beat;
  wire bcast_en;
  wire first_beat;

  // Broadcast cells
  reg [BCAST*`AA_E_W-1:0] bcast_energy;
  reg [BCAST*`AA_CELL_IDX_W-1:0] bcast_index;

  // Local maxima
  wire [`AA_NUM_CELLS-1:0] cand_next;
  reg [`AA_NUM_CELLS-1:0] cand_reg;

  // Merge tree
  wire [LEAVES*LIST_W-1:0] leaf_lists;
  wire [LISTS1*LIST_W-1:0] level1_next;
  wire [LISTS2*LIST_W-1:0] level2_next;
  wire [LISTS3*LIST_W-1:0] level3_next;
  wire [LISTS4*LIST_W-1:0] level4_next;
  wire [LISTS5*LIST_W-1:0] level5_next;
  wire [LIST_W-1:0] level6_next;
  reg [LISTS1*LIST_W-1:0] level1_reg;
  reg [LISTS2*LIST_W-1:0] level2_reg;
  reg [LISTS3*LIST_W-1:0] level3_reg;
  reg [LISTS4*LIST_W-1:0] level4_reg;
  reg [LISTS5*LIST_W-1:0] level5_reg;
  reg [LIST_W-1:0] level6_reg;

  // Candidate counts, saturating at four
  wire [LISTS1*COUNT_W-1:0] count1_next;
  wire [LISTS2*COUNT_W-1:0] count2_next;
  wire [LISTS3*COUNT_W-1:0] count3_next;
  wire [LISTS4*COUNT_W-1:0] count4_next;
  wire [LISTS5*COUNT_W-1:0] count5_next;
  wire [COUNT_W-1:0] count6_next;
  reg [LISTS1*COUNT_W-1:0] count1_reg;
  reg [LISTS2*COUNT_W-1:0] count2_reg;
  reg [LISTS3*COUNT_W-1:0] count3_reg;
  reg [LISTS4*COUNT_W-1:0] count4_reg;
  reg [LISTS5*COUNT_W-1:0] count5_reg;
  reg [COUNT_W-1:0] count6_reg;

  // Record staging
  reg [`AA_ES_W-1:0] energy_hold_reg;
  reg [`AA_NUM_CELLS-1:0] sat_hold_reg;
  reg [`AA_SUM_W-1:0] total_hold_reg;
  reg [`AA_NUM_LINKS-1:0] link_bad_hold_reg;
  reg [`AA_BC_W-1:0] bc_hold_reg;
  reg [`AA_XST_W-1:0] status_hold_reg;

  // Outputs
  wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] idx_next;
  wire [`AA_NUM_CLUS-1:0] valid_next;
  wire overflow;
  wire [`AA_XST_W-1:0] status_next;
  reg [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] idx_out_reg;
  reg [`AA_NUM_CLUS-1:0] valid_out_reg;
  reg [`AA_ES_W-1:0] energy_out_reg;
  reg [`AA_NUM_CELLS-1:0] sat_out_reg;
  reg [`AA_SUM_W-1:0] total_out_reg;
  reg [`AA_NUM_LINKS-1:0] link_bad_out_reg;
  reg [`AA_BC_W-1:0] bc_out_reg;
  reg [`AA_XST_W-1:0] status_out_reg;

  // Add candidate counts, saturating
  function automatic [COUNT_W-1:0] count_add;
    input [COUNT_W-1:0] a_count;
    input [COUNT_W-1:0] b_count;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, a_count} + {1'b0, b_count};
      count_add = (sum >= {1'b0, COUNT_SAT}) ? COUNT_SAT : sum[COUNT_W-1:0];
    end
  endfunction

  // Map the phase to the broadcast beat
  always @(*) begin
    if (phase >= PH_FIRST) begin
      beat = phase - PH_FIRST;
    end else begin
      beat = phase + PH_WRAP;
    end
  end

  assign bcast_en   = (beat <= LAST_BEAT);
  assign first_beat = (phase == PH_FIRST);

  // Select the broadcast cells of the beat
  integer group;
  integer slot;
  always @(*) begin
    bcast_energy = {(BCAST * `AA_E_W) {1'b0}};
    for (group = 0; group < BEATS; group = group + 1) begin
      bcast_energy = bcast_energy |
          ({(BCAST * `AA_E_W) {beat == group[BEAT_W-1:0]}} &
           cal_energy[BCAST*`AA_E_W*group+:BCAST*`AA_E_W]);
    end
  end

  always @(*) begin
    for (slot = 0; slot < BCAST; slot = slot + 1) begin
      bcast_index[`AA_CELL_IDX_W*slot+:`AA_CELL_IDX_W] =
          {{(`AA_CELL_IDX_W - BEAT_W) {1'b0}}, beat} * BEAT_STEP + slot[`AA_CELL_IDX_W-1:0];
    end
  end

  // Compare every cell with the broadcast cells
  genvar lane;
  genvar other;
  generate
    for (lane = 0; lane < `AA_NUM_CELLS; lane = lane + 1) begin : g_cell
      localparam [`AA_CELL_IDX_W-1:0] INDEX = lane;
      wire [`AA_E_W-1:0] energy;
      wire [`AA_NUM_CELLS-1:0] row;
      reg [BCAST-1:0] row_bits;
      wire [BCAST-1:0] loses;
      wire eligible;

      assign energy = cal_energy[`AA_E_W*lane+:`AA_E_W];
      assign row = seed_nbr[`AA_NUM_CELLS*lane+:`AA_NUM_CELLS];

      integer part;
      always @(*) begin
        row_bits = {BCAST{1'b0}};
        for (part = 0; part < BEATS; part = part + 1) begin
          row_bits = row_bits | ({BCAST{beat == part[BEAT_W-1:0]}} & row[BCAST*part+:BCAST]);
        end
      end

      // A neighbor of higher energy, or of equal energy and lower index, wins
      for (other = 0; other < BCAST; other = other + 1) begin : g_other
        wire [`AA_E_W-1:0] other_energy;
        wire [`AA_CELL_IDX_W-1:0] other_index;
        wire is_self;
        wire beats_other;

        assign other_energy = bcast_energy[`AA_E_W*other+:`AA_E_W];
        assign other_index = bcast_index[`AA_CELL_IDX_W*other+:`AA_CELL_IDX_W];
        assign is_self = (other_index == INDEX);
        assign beats_other = (energy > other_energy) ||
                             ((energy == other_energy) && (INDEX < other_index));
        assign loses[other] = row_bits[other] & ~is_self & ~beats_other;
      end

      assign eligible = (energy != {`AA_E_W{1'b0}}) && (energy >= seed_thr);
      assign cand_next[lane] = (first_beat ? eligible : cand_reg[lane]) & ~(|loses);
    end
  endgenerate

  always @(posedge clk) begin
    if (bcast_en) begin
      cand_reg <= cand_next;
    end
  end

  // Form one key per candidate
  generate
    for (lane = 0; lane < `AA_NUM_CELLS; lane = lane + 1) begin : g_leaf
      localparam [`AA_CELL_IDX_W-1:0] INDEX = lane;
      assign leaf_lists[LIST_W*lane+:LIST_W] = {
        {(2 * KEY_W) {1'b0}},
        {KEY_W{cand_reg[lane]}} & {1'b1, cal_energy[`AA_E_W*lane+:`AA_E_W], ~INDEX}
      };
    end
  endgenerate

  // Level 1: pairs of cells
  genvar pair;
  generate
    for (pair = 0; pair < LEAVES / 2; pair = pair + 1) begin : g_level1
      aa_seed_merge #(
          .KEY_W(KEY_W)
      ) u_merge (
          .a_list(leaf_lists[LIST_W*(2*pair)+:LIST_W]),
          .b_list(leaf_lists[LIST_W*(2*pair+1)+:LIST_W]),
          .m_list(level1_next[LIST_W*pair+:LIST_W])
      );
      assign count1_next[COUNT_W*pair+:COUNT_W] = {2'b00, cand_reg[2*pair]} +
                                                  {2'b00, cand_reg[2*pair+1]};
    end

    // Pass an odd last cell on
    if (LEAVES % 2 == 1) begin : g_pass1
      assign level1_next[LIST_W*(LISTS1-1)+:LIST_W]   = leaf_lists[LIST_W*(LEAVES-1)+:LIST_W];
      assign count1_next[COUNT_W*(LISTS1-1)+:COUNT_W] = {2'b00, cand_reg[LEAVES-1]};
    end
  endgenerate

  always @(posedge clk) begin
    if (phase == PH_LEVEL1) begin
      level1_reg <= level1_next;
      count1_reg <= count1_next;
    end
  end

  // Level 2
  generate
    for (pair = 0; pair < LISTS1 / 2; pair = pair + 1) begin : g_level2
      aa_seed_merge #(
          .KEY_W(KEY_W)
      ) u_merge (
          .a_list(level1_reg[LIST_W*(2*pair)+:LIST_W]),
          .b_list(level1_reg[LIST_W*(2*pair+1)+:LIST_W]),
          .m_list(level2_next[LIST_W*pair+:LIST_W])
      );
      assign count2_next[COUNT_W*pair+:COUNT_W] = count_add(
          count1_reg[COUNT_W*(2*pair)+:COUNT_W], count1_reg[COUNT_W*(2*pair+1)+:COUNT_W]
      );
    end

    // Pass an odd last list on
    if (LISTS1 % 2 == 1) begin : g_pass2
      assign level2_next[LIST_W*(LISTS2-1)+:LIST_W]   = level1_reg[LIST_W*(LISTS1-1)+:LIST_W];
      assign count2_next[COUNT_W*(LISTS2-1)+:COUNT_W] = count1_reg[COUNT_W*(LISTS1-1)+:COUNT_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (phase == PH_LEVEL2) begin
      level2_reg <= level2_next;
      count2_reg <= count2_next;
    end
  end

  // Level 3
  generate
    for (pair = 0; pair < LISTS2 / 2; pair = pair + 1) begin : g_level3
      aa_seed_merge #(
          .KEY_W(KEY_W)
      ) u_merge (
          .a_list(level2_reg[LIST_W*(2*pair)+:LIST_W]),
          .b_list(level2_reg[LIST_W*(2*pair+1)+:LIST_W]),
          .m_list(level3_next[LIST_W*pair+:LIST_W])
      );
      assign count3_next[COUNT_W*pair+:COUNT_W] = count_add(
          count2_reg[COUNT_W*(2*pair)+:COUNT_W], count2_reg[COUNT_W*(2*pair+1)+:COUNT_W]
      );
    end

    // Pass an odd last list on
    if (LISTS2 % 2 == 1) begin : g_pass3
      assign level3_next[LIST_W*(LISTS3-1)+:LIST_W]   = level2_reg[LIST_W*(LISTS2-1)+:LIST_W];
      assign count3_next[COUNT_W*(LISTS3-1)+:COUNT_W] = count2_reg[COUNT_W*(LISTS2-1)+:COUNT_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (phase == PH_LEVEL3) begin
      level3_reg <= level3_next;
      count3_reg <= count3_next;
    end
  end

  // Level 4
  generate
    for (pair = 0; pair < LISTS3 / 2; pair = pair + 1) begin : g_level4
      aa_seed_merge #(
          .KEY_W(KEY_W)
      ) u_merge (
          .a_list(level3_reg[LIST_W*(2*pair)+:LIST_W]),
          .b_list(level3_reg[LIST_W*(2*pair+1)+:LIST_W]),
          .m_list(level4_next[LIST_W*pair+:LIST_W])
      );
      assign count4_next[COUNT_W*pair+:COUNT_W] = count_add(
          count3_reg[COUNT_W*(2*pair)+:COUNT_W], count3_reg[COUNT_W*(2*pair+1)+:COUNT_W]
      );
    end

    // Pass an odd last list on
    if (LISTS3 % 2 == 1) begin : g_pass4
      assign level4_next[LIST_W*(LISTS4-1)+:LIST_W]   = level3_reg[LIST_W*(LISTS3-1)+:LIST_W];
      assign count4_next[COUNT_W*(LISTS4-1)+:COUNT_W] = count3_reg[COUNT_W*(LISTS3-1)+:COUNT_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (phase == PH_LEVEL4) begin
      level4_reg <= level4_next;
      count4_reg <= count4_next;
    end
  end

  // Level 5
  generate
    for (pair = 0; pair < LISTS4 / 2; pair = pair + 1) begin : g_level5
      aa_seed_merge #(
          .KEY_W(KEY_W)
      ) u_merge (
          .a_list(level4_reg[LIST_W*(2*pair)+:LIST_W]),
          .b_list(level4_reg[LIST_W*(2*pair+1)+:LIST_W]),
          .m_list(level5_next[LIST_W*pair+:LIST_W])
      );
      assign count5_next[COUNT_W*pair+:COUNT_W] = count_add(
          count4_reg[COUNT_W*(2*pair)+:COUNT_W], count4_reg[COUNT_W*(2*pair+1)+:COUNT_W]
      );
    end

    // Pass an odd last list on
    if (LISTS4 % 2 == 1) begin : g_pass5
      assign level5_next[LIST_W*(LISTS5-1)+:LIST_W]   = level4_reg[LIST_W*(LISTS4-1)+:LIST_W];
      assign count5_next[COUNT_W*(LISTS5-1)+:COUNT_W] = count4_reg[COUNT_W*(LISTS4-1)+:COUNT_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (phase == PH_LEVEL5) begin
      level5_reg <= level5_next;
      count5_reg <= count5_next;
    end
  end

  // Level 6: the final three
  generate
    for (pair = 0; pair < LISTS5 / 2; pair = pair + 1) begin : g_level6
      aa_seed_merge #(
          .KEY_W(KEY_W)
      ) u_merge (
          .a_list(level5_reg[LIST_W*(2*pair)+:LIST_W]),
          .b_list(level5_reg[LIST_W*(2*pair+1)+:LIST_W]),
          .m_list(level6_next[LIST_W*pair+:LIST_W])
      );
      assign count6_next[COUNT_W*pair+:COUNT_W] = count_add(
          count5_reg[COUNT_W*(2*pair)+:COUNT_W], count5_reg[COUNT_W*(2*pair+1)+:COUNT_W]
      );
    end

    // Pass an odd last list on
    if (LISTS5 % 2 == 1) begin : g_pass6
      assign level6_next[LIST_W*(LISTS6-1)+:LIST_W]   = level5_reg[LIST_W*(LISTS5-1)+:LIST_W];
      assign count6_next[COUNT_W*(LISTS6-1)+:COUNT_W] = count5_reg[COUNT_W*(LISTS5-1)+:COUNT_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (phase == PH_LEVEL6) begin
      level6_reg <= level6_next;
      count6_reg <= count6_next;
    end
  end

  // Stage the record before the calibration outputs move on
  always @(posedge clk) begin
    if (phase == PH_LEVEL1) begin
      energy_hold_reg   <= cal_energy;
      sat_hold_reg      <= cal_sat;
      total_hold_reg    <= cal_total;
      link_bad_hold_reg <= cal_link_bad;
      bc_hold_reg       <= cal_bc;
      status_hold_reg   <= cal_status;
    end
  end

  // Unpack the seeds
  genvar rank;
  generate
    for (rank = 0; rank < `AA_NUM_CLUS; rank = rank + 1) begin : g_rank
      wire [KEY_W-1:0] key;
      assign key = level6_reg[KEY_W*rank+:KEY_W];
      assign valid_next[rank] = key[KEY_W-1];
      assign idx_next[`AA_CELL_IDX_W*rank+:`AA_CELL_IDX_W] =
          {`AA_CELL_IDX_W{key[KEY_W-1]}} & ~key[`AA_CELL_IDX_W-1:0];
    end
  endgenerate

  assign overflow = (count6_reg == COUNT_SAT);
  assign status_next = status_hold_reg | ({{(`AA_XST_W - 1) {1'b0}}, overflow} << `AA_XST_SEED_OVF);

  // Register the record
  always @(posedge clk) begin
    if (phase == PH_OUT) begin
      idx_out_reg      <= idx_next;
      valid_out_reg    <= valid_next;
      energy_out_reg   <= energy_hold_reg;
      sat_out_reg      <= sat_hold_reg;
      total_out_reg    <= total_hold_reg;
      link_bad_out_reg <= link_bad_hold_reg;
      bc_out_reg       <= bc_hold_reg;
      status_out_reg   <= status_next;
    end
  end

  assign seed_idx = idx_out_reg;
  assign seed_valid = valid_out_reg;
  assign seed_energy = energy_out_reg;
  assign seed_sat = sat_out_reg;
  assign seed_total = total_out_reg;
  assign seed_link_bad = link_bad_out_reg;
  assign seed_bc = bc_out_reg;
  assign seed_status = status_out_reg;

  // Hold no control state, every enable decodes the voted phase
  assign upset = 1'b0;
  wire unused_rst_tree;
  assign unused_rst_tree = &{1'b0, rst_tree};

endmodule
