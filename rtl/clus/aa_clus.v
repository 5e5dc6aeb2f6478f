// Cluster builder
`include "aa_defines.vh"

module aa_clus (
    input wire clk,
    input wire [2:0] rst_tree,
    input wire [`AA_PHASE_W-1:0] phase,
    input wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx,
    input wire [`AA_NUM_CLUS-1:0] seed_valid,
    input wire [`AA_ES_W-1:0] seed_energy,
    input wire [`AA_NUM_CELLS-1:0] seed_sat,
    input wire [`AA_SUM_W-1:0] seed_total,
    input wire [`AA_NUM_LINKS-1:0] seed_link_bad,
    input wire [`AA_BC_W-1:0] seed_bc,
    input wire [`AA_XST_W-1:0] seed_status,
    input wire [`AA_NBR_W-1:0] clus_nbr,
    output wire [`AA_NUM_CLUS*`AA_RINGS_W-1:0] clus_ring,
    output wire [`AA_NUM_CLUS-1:0] clus_valid,
    output wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] clus_seed_idx,
    output wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum,
    output wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r0,
    output wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r1,
    output wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] clus_sum_r2,
    output wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt,
    output wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r1,
    output wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_r2,
    output wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] clus_cnt_sat,
    output wire [`AA_NUM_CLUS-1:0] clus_link_err,
    output wire [`AA_SUM_W-1:0] clus_unclustered,
    output wire [`AA_SUM_W-1:0] clus_total,
    output wire [`AA_ES_W-1:0] clus_energy,
    output wire [`AA_BC_W-1:0] clus_bc,
    output wire [`AA_XST_W-1:0] clus_status,
    output wire upset
);

  localparam integer CELLS = `AA_NUM_CELLS;
  localparam integer GROUP_CELLS = 8;
  localparam integer GROUPS = CELLS / GROUP_CELLS;
  localparam integer GROUP_W = `AA_E_W + 3;

  // Stop on a cell count that the group sums would cut short or the cell counts overflow
  generate
    if ((GROUPS < 1) || (CELLS % GROUP_CELLS != 0)) begin : g_check_groups
      aa_error_AA_NUM_CELLS_not_a_multiple_of_8_in_aa_clus u_error ();
    end else if (CELLS >= (1 << `AA_COUNT_W)) begin : g_check_count
      aa_error_AA_NUM_CELLS_above_63_in_aa_clus u_error ();
    end else if (CELLS != `AA_NUM_LINKS * `AA_CELLS_PER_LINK) begin : g_check_links
      aa_error_AA_NUM_CELLS_not_4_cells_per_AA_NUM_LINKS_in_aa_clus u_error ();
    end else if ((`AA_ES_W != CELLS * `AA_E_W) || (`AA_NBR_W != CELLS * CELLS) ||
                 (`AA_RINGS_W != CELLS * `AA_RING_W)) begin : g_check_widths
      aa_error_AA_ES_W_AA_NBR_W_or_AA_RINGS_W_not_sized_by_AA_NUM_CELLS_in_aa_clus u_error ();
    end
  endgenerate

  // Stage phases, counted from the first cycle of the section window
  localparam integer FIRST_PHASE = `AA_WIN_CLU_CLUS % `AA_CYCLES;
  localparam integer OUT_PHASE = `AA_T_CLUS % `AA_CYCLES;
  localparam [`AA_PHASE_W-1:0] PH_RING1 = FIRST_PHASE[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_RING2 = PH_RING1 + 4'd1;
  localparam [`AA_PHASE_W-1:0] PH_OWNER = PH_RING1 + 4'd2;
  localparam [`AA_PHASE_W-1:0] PH_GROUP = PH_RING1 + 4'd3;
  localparam [`AA_PHASE_W-1:0] PH_RING_SUM = PH_RING1 + 4'd4;
  localparam [`AA_PHASE_W-1:0] PH_CLUS_SUM = PH_RING1 + 4'd5;
  localparam [`AA_PHASE_W-1:0] PH_ALL_SUM = PH_RING1 + 4'd6;
  localparam [`AA_PHASE_W-1:0] PH_OUT = OUT_PHASE[`AA_PHASE_W-1:0];

  wire [CELLS-1:0] bad_cells;
  wire [CELLS-1:0] nonzero;
  wire [CELLS-1:0] seeds_all;
  wire [`AA_NUM_CLUS*CELLS-1:0] ring0_all;
  wire [`AA_NUM_CLUS*CELLS-1:0] footprint;
  wire [`AA_NUM_CLUS*CELLS-1:0] claimed;

  // Per-cluster results
  wire [`AA_NUM_CLUS*`AA_RINGS_W-1:0] ring_next;
  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] sum_r0_next;
  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] sum_r1_next;
  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] sum_r2_next;
  wire [`AA_NUM_CLUS*`AA_SUM_W-1:0] sum_next;
  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] cnt_next;
  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] cnt_r1_next;
  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] cnt_r2_next;
  wire [`AA_NUM_CLUS*`AA_COUNT_W-1:0] cnt_sat_next;
  wire [`AA_NUM_CLUS-1:0] link_err_next;
  wire [`AA_NUM_CLUS-1:0] valid_next;
  wire [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx_next;

  // Crossing sums
  reg [`AA_SUM_W-1:0] clustered_reg;
  wire [`AA_SUM_W-1:0] unclustered_next;

  // Outputs
  reg [`AA_NUM_CLUS*`AA_RINGS_W-1:0] ring_out_reg;
  reg [`AA_NUM_CLUS-1:0] valid_out_reg;
  reg [`AA_NUM_CLUS*`AA_CELL_IDX_W-1:0] seed_idx_out_reg;
  reg [`AA_NUM_CLUS*`AA_SUM_W-1:0] sum_out_reg;
  reg [`AA_NUM_CLUS*`AA_SUM_W-1:0] sum_r0_out_reg;
  reg [`AA_NUM_CLUS*`AA_SUM_W-1:0] sum_r1_out_reg;
  reg [`AA_NUM_CLUS*`AA_SUM_W-1:0] sum_r2_out_reg;
  reg [`AA_NUM_CLUS*`AA_COUNT_W-1:0] cnt_out_reg;
  reg [`AA_NUM_CLUS*`AA_COUNT_W-1:0] cnt_r1_out_reg;
  reg [`AA_NUM_CLUS*`AA_COUNT_W-1:0] cnt_r2_out_reg;
  reg [`AA_NUM_CLUS*`AA_COUNT_W-1:0] cnt_sat_out_reg;
  reg [`AA_NUM_CLUS-1:0] link_err_out_reg;
  reg [`AA_SUM_W-1:0] unclustered_out_reg;
  reg [`AA_SUM_W-1:0] total_out_reg;
  reg [`AA_ES_W-1:0] energy_out_reg;
  reg [`AA_BC_W-1:0] bc_out_reg;
  reg [`AA_XST_W-1:0] status_out_reg;

  // Count the set bits of a cell mask
  function automatic [`AA_COUNT_W-1:0] popcount;
    input [CELLS-1:0] mask;
    integer bit_index;
    begin
      popcount = {`AA_COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < CELLS; bit_index = bit_index + 1) begin
        popcount = popcount + {{(`AA_COUNT_W - 1) {1'b0}}, mask[bit_index]};
      end
    end
  endfunction

  // Expand the bad links to their cells
  genvar lane;
  generate
    for (lane = 0; lane < CELLS; lane = lane + 1) begin : g_lane
      assign bad_cells[lane] = seed_link_bad[lane/`AA_CELLS_PER_LINK];
      assign nonzero[lane]   = |seed_energy[`AA_E_W*lane+:`AA_E_W];
    end
  endgenerate

  genvar slot;
  generate
    for (slot = 0; slot < `AA_NUM_CLUS; slot = slot + 1) begin : g_slot
      wire [`AA_CELL_IDX_W-1:0] seed;
      reg [CELLS-1:0] seed_row;
      wire [CELLS-1:0] ring0_next;
      wire [CELLS-1:0] ring1_next;
      reg [CELLS-1:0] reach;
      wire [CELLS-1:0] ring2_next;
      reg [CELLS-1:0] ring0_reg;
      reg [CELLS-1:0] ring1_reg;
      reg [CELLS-1:0] ring2_reg;
      reg valid_reg;
      reg [`AA_CELL_IDX_W-1:0] seed_reg;

      wire [CELLS-1:0] owned;
      wire [CELLS-1:0] own1_next;
      wire [CELLS-1:0] own2_next;
      reg [CELLS-1:0] own0_reg;
      reg [CELLS-1:0] own1_reg;
      reg [CELLS-1:0] own2_reg;
      reg link_err_reg;

      reg [`AA_E_W-1:0] seed_cell_next;
      reg [GROUPS*GROUP_W-1:0] group1_next;
      reg [GROUPS*GROUP_W-1:0] group2_next;
      reg [`AA_E_W-1:0] seed_cell_reg;
      reg [GROUPS*GROUP_W-1:0] group1_reg;
      reg [GROUPS*GROUP_W-1:0] group2_reg;
      reg [`AA_COUNT_W-1:0] cnt_reg;
      reg [`AA_COUNT_W-1:0] cnt_r1_reg;
      reg [`AA_COUNT_W-1:0] cnt_r2_reg;
      reg [`AA_COUNT_W-1:0] cnt_sat_reg;

      reg [`AA_SUM_W-1:0] ring1_total;
      reg [`AA_SUM_W-1:0] ring2_total;
      reg [`AA_SUM_W-1:0] sum_r0_reg;
      reg [`AA_SUM_W-1:0] sum_r1_reg;
      reg [`AA_SUM_W-1:0] sum_r2_reg;
      reg [`AA_SUM_W-1:0] sum_reg;

      // Ring 0 and ring 1
      assign seed = seed_idx[`AA_CELL_IDX_W*slot+:`AA_CELL_IDX_W];

      // Select the seed row
      integer row;
      always @(*) begin
        seed_row = {CELLS{1'b0}};
        for (row = 0; row < CELLS; row = row + 1) begin
          seed_row = seed_row |
              ({CELLS{seed == row[`AA_CELL_IDX_W-1:0]}} & clus_nbr[CELLS*row+:CELLS]);
        end
      end

      assign ring0_next = {{(CELLS - 1) {1'b0}}, seed_valid[slot]} << seed;
      assign ring1_next = {CELLS{seed_valid[slot]}} & seed_row & ~ring0_next;

      always @(posedge clk) begin
        if (phase == PH_RING1) begin
          ring0_reg <= ring0_next;
          ring1_reg <= ring1_next;
          valid_reg <= seed_valid[slot];
          seed_reg  <= seed_valid[slot] ? seed : {`AA_CELL_IDX_W{1'b0}};
        end
      end

      // Ring 2 from the rows of the ring 1 cells
      integer from;
      always @(*) begin
        reach = {CELLS{1'b0}};
        for (from = 0; from < CELLS; from = from + 1) begin
          reach = reach | ({CELLS{ring1_reg[from]}} & clus_nbr[CELLS*from+:CELLS]);
        end
      end

      assign ring2_next = reach & ~ring0_reg & ~ring1_reg;

      always @(posedge clk) begin
        if (phase == PH_RING2) begin
          ring2_reg <= ring2_next;
        end
      end

      // Own the seed, and every other cell no lower rank claims
      assign ring0_all[CELLS*slot+:CELLS] = ring0_reg;
      assign footprint[CELLS*slot+:CELLS] = ring0_reg | ring1_reg | ring2_reg;
      assign owned = ring0_reg |
                     (footprint[CELLS*slot+:CELLS] & ~seeds_all & ~claimed[CELLS*slot+:CELLS]);
      assign own1_next = owned & ring1_reg;
      assign own2_next = owned & ring2_reg;

      always @(posedge clk) begin
        if (phase == PH_OWNER) begin
          own0_reg     <= ring0_reg;
          own1_reg     <= own1_next;
          own2_reg     <= own2_next;
          link_err_reg <= |(footprint[CELLS*slot+:CELLS] & bad_cells);
        end
      end

      // Sum groups of eight cells per ring, and count the cells
      integer group;
      integer member;
      integer site;
      always @(*) begin
        seed_cell_next = {`AA_E_W{1'b0}};
        group1_next = {(GROUPS * GROUP_W) {1'b0}};
        group2_next = {(GROUPS * GROUP_W) {1'b0}};
        for (group = 0; group < GROUPS; group = group + 1) begin
          for (member = 0; member < GROUP_CELLS; member = member + 1) begin
            site = GROUP_CELLS * group + member;
            seed_cell_next = seed_cell_next |
                ({`AA_E_W{own0_reg[site]}} & seed_energy[`AA_E_W*site+:`AA_E_W]);
            group1_next[GROUP_W*group+:GROUP_W] = group1_next[GROUP_W*group+:GROUP_W] +
                {3'b000, {`AA_E_W{own1_reg[site]}} & seed_energy[`AA_E_W*site+:`AA_E_W]};
            group2_next[GROUP_W*group+:GROUP_W] = group2_next[GROUP_W*group+:GROUP_W] +
                {3'b000, {`AA_E_W{own2_reg[site]}} & seed_energy[`AA_E_W*site+:`AA_E_W]};
          end
        end
      end

      always @(posedge clk) begin
        if (phase == PH_GROUP) begin
          seed_cell_reg <= seed_cell_next;
          group1_reg    <= group1_next;
          group2_reg    <= group2_next;
          cnt_reg       <= popcount((own0_reg | own1_reg | own2_reg) & nonzero);
          cnt_r1_reg    <= popcount(own1_reg & nonzero);
          cnt_r2_reg    <= popcount(own2_reg & nonzero);
          cnt_sat_reg   <= popcount((own0_reg | own1_reg | own2_reg) & seed_sat);
        end
      end

      // Add the group sums of each ring
      integer part;
      always @(*) begin
        ring1_total = {`AA_SUM_W{1'b0}};
        ring2_total = {`AA_SUM_W{1'b0}};
        for (part = 0; part < GROUPS; part = part + 1) begin
          ring1_total = ring1_total +
              {{(`AA_SUM_W - GROUP_W) {1'b0}}, group1_reg[GROUP_W*part+:GROUP_W]};
          ring2_total = ring2_total +
              {{(`AA_SUM_W - GROUP_W) {1'b0}}, group2_reg[GROUP_W*part+:GROUP_W]};
        end
      end

      always @(posedge clk) begin
        if (phase == PH_RING_SUM) begin
          sum_r0_reg <= {{(`AA_SUM_W - `AA_E_W) {1'b0}}, seed_cell_reg};
          sum_r1_reg <= ring1_total;
          sum_r2_reg <= ring2_total;
        end
      end

      // Add the rings
      always @(posedge clk) begin
        if (phase == PH_CLUS_SUM) begin
          sum_reg <= sum_r0_reg + sum_r1_reg + sum_r2_reg;
        end
      end

      // Label the owned cells
      for (lane = 0; lane < CELLS; lane = lane + 1) begin : g_label
        assign ring_next[`AA_RINGS_W*slot+`AA_RING_W*lane+:`AA_RING_W] =
            own0_reg[lane] ? `AA_RING_0 :
            own1_reg[lane] ? `AA_RING_1 :
            own2_reg[lane] ? `AA_RING_2 : `AA_RING_NONE;
      end

      assign valid_next[slot] = valid_reg;
      assign seed_idx_next[`AA_CELL_IDX_W*slot+:`AA_CELL_IDX_W] = seed_reg;
      assign sum_r0_next[`AA_SUM_W*slot+:`AA_SUM_W] = sum_r0_reg;
      assign sum_r1_next[`AA_SUM_W*slot+:`AA_SUM_W] = sum_r1_reg;
      assign sum_r2_next[`AA_SUM_W*slot+:`AA_SUM_W] = sum_r2_reg;
      assign sum_next[`AA_SUM_W*slot+:`AA_SUM_W] = sum_reg;
      assign cnt_next[`AA_COUNT_W*slot+:`AA_COUNT_W] = cnt_reg;
      assign cnt_r1_next[`AA_COUNT_W*slot+:`AA_COUNT_W] = cnt_r1_reg;
      assign cnt_r2_next[`AA_COUNT_W*slot+:`AA_COUNT_W] = cnt_r2_reg;
      assign cnt_sat_next[`AA_COUNT_W*slot+:`AA_COUNT_W] = cnt_sat_reg;
      assign link_err_next[slot] = link_err_reg;
    end
  endgenerate

  // Seeds of every valid slot, and cells claimed by a lower rank
  assign seeds_all = ring0_all[0+:CELLS] | ring0_all[CELLS+:CELLS] | ring0_all[2*CELLS+:CELLS];
  assign claimed[0+:CELLS] = {CELLS{1'b0}};
  assign claimed[CELLS+:CELLS] = footprint[0+:CELLS];
  assign claimed[2*CELLS+:CELLS] = footprint[0+:CELLS] | footprint[CELLS+:CELLS];

  // Add the cluster sums
  always @(posedge clk) begin
    if (phase == PH_ALL_SUM) begin
      clustered_reg <= sum_next[0+:`AA_SUM_W] + sum_next[`AA_SUM_W+:`AA_SUM_W] +
                       sum_next[2*`AA_SUM_W+:`AA_SUM_W];
    end
  end

  assign unclustered_next = seed_total - clustered_reg;

  // Register the record
  always @(posedge clk) begin
    if (phase == PH_OUT) begin
      ring_out_reg        <= ring_next;
      valid_out_reg       <= valid_next;
      seed_idx_out_reg    <= seed_idx_next;
      sum_out_reg         <= sum_next;
      sum_r0_out_reg      <= sum_r0_next;
      sum_r1_out_reg      <= sum_r1_next;
      sum_r2_out_reg      <= sum_r2_next;
      cnt_out_reg         <= cnt_next;
      cnt_r1_out_reg      <= cnt_r1_next;
      cnt_r2_out_reg      <= cnt_r2_next;
      cnt_sat_out_reg     <= cnt_sat_next;
      link_err_out_reg    <= link_err_next;
      unclustered_out_reg <= unclustered_next;
      total_out_reg       <= seed_total;
      energy_out_reg      <= seed_energy;
      bc_out_reg          <= seed_bc;
      status_out_reg      <= seed_status;
    end
  end

  assign clus_ring = ring_out_reg;
  assign clus_valid = valid_out_reg;
  assign clus_seed_idx = seed_idx_out_reg;
  assign clus_sum = sum_out_reg;
  assign clus_sum_r0 = sum_r0_out_reg;
  assign clus_sum_r1 = sum_r1_out_reg;
  assign clus_sum_r2 = sum_r2_out_reg;
  assign clus_cnt = cnt_out_reg;
  assign clus_cnt_r1 = cnt_r1_out_reg;
  assign clus_cnt_r2 = cnt_r2_out_reg;
  assign clus_cnt_sat = cnt_sat_out_reg;
  assign clus_link_err = link_err_out_reg;
  assign clus_unclustered = unclustered_out_reg;
  assign clus_total = total_out_reg;
  assign clus_energy = energy_out_reg;
  assign clus_bc = bc_out_reg;
  assign clus_status = status_out_reg;

  // Hold no control state, every enable decodes the voted phase
  assign upset = 1'b0;
  wire unused_rst_tree;
  assign unused_rst_tree = &{1'b0, rst_tree};

endmodule
