// Output packing
`include "aa_defines.vh"

module aa_out (
    input wire clk,
    input wire [2:0] rst_tree,
    input wire [`AA_PHASE_W-1:0] phase,
    input wire [3*`AA_PHASE_W-1:0] phase_copy,
    input wire [2:0] locked_copy,
    input wire [2:0] late_slot_copy,
    input wire fill_done,
    input wire [`AA_NUM_CLUS*`AA_EOUT_W-1:0] exp_energy,
    input wire [`AA_NUM_CLUS*`AA_QUAL_W-1:0] exp_quality,
    input wire [`AA_NUM_CLUS-1:0] exp_valid,
    input wire [`AA_NUM_CLUS*`AA_FLAG_W-1:0] exp_flags,
    input wire [`AA_NUM_CLUS*`AA_POS_W-1:0] exp_du,
    input wire [`AA_NUM_CLUS*`AA_POS_W-1:0] exp_dv,
    input wire [`AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_u,
    input wire [`AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_v,
    input wire [`AA_NUM_CLUS-1:0] sb_link_err,
    input wire [`AA_BC_W-1:0] sb_bc,
    input wire [`AA_XST_W-1:0] sb_status,
    input wire [`AA_QUAL_W-1:0] out_qthr,
    input wire out_bank,
    output wire [`AA_OUT_W-1:0] m_data,
    output wire m_valid,
    output wire out_evt_valid,
    output wire [1:0] out_evt_crossing,
    output wire [`AA_EVT_CLUSTERS_W-1:0] out_evt_clusters
);

  localparam integer NUM_CLUS = `AA_NUM_CLUS;
  localparam integer NUM_COPIES = 3;
  localparam integer EVT_CLUSTER_W = `AA_EVT_CLUSTERS_W;
  localparam integer POS_W = `AA_POS_W;
  localparam integer UBAR_W = `AA_UBAR_W;
  localparam integer CENTROID_W = `AA_CENTROID_W;
  // ubar + du spans -512 to 959
  localparam integer POS_SUM_W = POS_W + 1;
  localparam integer POS_FRAC = UBAR_W - CENTROID_W;
  localparam integer CELL_SUM_W = POS_SUM_W - POS_FRAC;
  localparam [CENTROID_W-1:0] CENTROID_MAX = {CENTROID_W{1'b1}};
  localparam integer STATUS_W = `AA_XST_SEED_OVF + 1;

  // Cycles of crossing n at whose end each step loads
  localparam integer T_CAPTURE = `AA_T_OUT - 3;
  localparam integer T_ORDER = `AA_T_OUT - 2;
  localparam integer T_SELECT = `AA_T_OUT - 1;
  localparam integer CYCLE_CAPTURE = T_CAPTURE % `AA_CYCLES;
  localparam integer CYCLE_ORDER = T_ORDER % `AA_CYCLES;
  localparam integer CYCLE_SELECT = T_SELECT % `AA_CYCLES;
  localparam integer CYCLE_SIDEBAND = `AA_T_OUT % `AA_CYCLES;
  localparam integer CYCLE_OUTREG = `AA_T_OUTREG % `AA_CYCLES;
  localparam [`AA_PHASE_W-1:0] PH_CAPTURE = CYCLE_CAPTURE[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_ORDER = CYCLE_ORDER[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_SELECT = CYCLE_SELECT[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_SIDEBAND = CYCLE_SIDEBAND[`AA_PHASE_W-1:0];
  localparam [`AA_PHASE_W-1:0] PH_OUTREG = CYCLE_OUTREG[`AA_PHASE_W-1:0];
  localparam integer CYCLE_VALID = (`AA_T_OUTREG + 1) % `AA_CYCLES;
  localparam [`AA_PHASE_W-1:0] PH_VALID = CYCLE_VALID[`AA_PHASE_W-1:0];

  // Captured cluster results
  reg  [    NUM_CLUS*`AA_EOUT_W-1:0] energy_reg;
  reg  [    NUM_CLUS*`AA_FLAG_W-1:0] flags_reg;
  reg  [     NUM_CLUS*`AA_POS_W-1:0] du_reg;
  reg  [     NUM_CLUS*`AA_POS_W-1:0] dv_reg;
  reg  [               NUM_CLUS-1:0] valid_reg;
  reg  [               NUM_CLUS-1:0] keep_reg;
  reg                                bank_reg;
  wire [               NUM_CLUS-1:0] keep;

  // Captured sideband
  reg  [NUM_CLUS*`AA_CENTROID_W-1:0] u_reg;
  reg  [NUM_CLUS*`AA_CENTROID_W-1:0] v_reg;
  wire [NUM_CLUS*`AA_CENTROID_W-1:0] u_next;
  wire [NUM_CLUS*`AA_CENTROID_W-1:0] v_next;
  reg  [               NUM_CLUS-1:0] link_err_reg;
  reg  [               `AA_BC_W-1:0] bc_reg;
  reg  [               STATUS_W-1:0] status_reg;

  // Order and slot selection
  reg                                before01_reg;
  reg                                before02_reg;
  reg                                before12_reg;
  reg  [      NUM_CLUS*NUM_CLUS-1:0] select_reg;
  wire [      NUM_CLUS*NUM_CLUS-1:0] select;
  wire [                        1:0] position0;
  wire [                        1:0] position1;
  wire [                        1:0] position2;

  // Per-cluster summaries
  wire [               NUM_CLUS-1:0] layer_sat;
  wire [               NUM_CLUS-1:0] exp_clamp;
  wire [               NUM_CLUS-1:0] cut;
  wire [    NUM_CLUS*`AA_WORD_W-1:0] cluster_word;
  wire [                        1:0] kept_count;

  // Packing logic
  wire [             `AA_WORD_W-1:0] header_word;
  wire [    NUM_CLUS*`AA_WORD_W-1:0] slot_words;
  wire [              `AA_OUT_W-1:0] pack_next;
  wire [              `AA_OUT_W-1:0] packed_words;

  // Output copies and vote
  wire [   NUM_COPIES*`AA_OUT_W-1:0] words;
  wire [             NUM_COPIES-1:0] valid_terms;
  wire [             NUM_COPIES-1:0] copy_resets;
  wire [              `AA_OUT_W-1:0] data_voted;
  wire                               port_reset;

  // Status bits 7:6 carry nothing for the output words. The phase is held at 0
  // until the lock, so the load enables need no lock term, but m_valid does.
  wire                               unused_inputs;
  assign unused_inputs = &{1'b0, sb_status[`AA_XST_W-1:STATUS_W]};

  // Keep valid clusters at or above the quality threshold
  genvar clus;
  generate
    for (clus = 0; clus < NUM_CLUS; clus = clus + 1) begin : g_keep
      assign keep[clus] = exp_valid[clus] && ($signed(
          exp_quality[`AA_QUAL_W*clus+:`AA_QUAL_W]
      ) >= $signed(
          out_qthr
      ));
    end
  endgenerate

  // Capture the three clusters
  always @(posedge clk) begin
    if (phase == PH_CAPTURE) begin
      energy_reg <= exp_energy;
      flags_reg  <= exp_flags;
      du_reg     <= exp_du;
      dv_reg     <= exp_dv;
      valid_reg  <= exp_valid;
      keep_reg   <= keep;
      bank_reg   <= out_bank;
    end
  end

  // Correct the centroid by the head's offsets. The shift is a floor, and a clip
  // at the field edge raises no flag.
  generate
    for (clus = 0; clus < NUM_CLUS; clus = clus + 1) begin : g_position
      wire [ POS_SUM_W-1:0] u_mean;
      wire [ POS_SUM_W-1:0] v_mean;
      wire [ POS_SUM_W-1:0] u_offset;
      wire [ POS_SUM_W-1:0] v_offset;
      wire [ POS_SUM_W-1:0] u_sum;
      wire [ POS_SUM_W-1:0] v_sum;
      wire [CELL_SUM_W-1:0] u_cell;
      wire [CELL_SUM_W-1:0] v_cell;
      wire                  unused_fraction;

      // Add in 11-bit two's complement
      assign u_mean = {{(POS_SUM_W - UBAR_W) {1'b0}}, sb_u[UBAR_W*clus+:UBAR_W]};
      assign v_mean = {{(POS_SUM_W - UBAR_W) {1'b0}}, sb_v[UBAR_W*clus+:UBAR_W]};
      assign u_offset = {du_reg[POS_W*clus+POS_W-1], du_reg[POS_W*clus+:POS_W]};
      assign v_offset = {dv_reg[POS_W*clus+POS_W-1], dv_reg[POS_W*clus+:POS_W]};
      assign u_sum = u_mean + u_offset;
      assign v_sum = v_mean + v_offset;
      assign unused_fraction = &{1'b0, u_sum[POS_FRAC-1:0], v_sum[POS_FRAC-1:0]};

      // Drop the fraction and clamp to the 6-bit field
      assign u_cell = u_sum[POS_SUM_W-1:POS_FRAC];
      assign v_cell = v_sum[POS_SUM_W-1:POS_FRAC];
      assign u_next[CENTROID_W*clus+:CENTROID_W] =
          u_cell[CELL_SUM_W-1] ? {CENTROID_W{1'b0}} :
          (|u_cell[CELL_SUM_W-2:CENTROID_W]) ? CENTROID_MAX : u_cell[CENTROID_W-1:0];
      assign v_next[CENTROID_W*clus+:CENTROID_W] =
          v_cell[CELL_SUM_W-1] ? {CENTROID_W{1'b0}} :
          (|v_cell[CELL_SUM_W-2:CENTROID_W]) ? CENTROID_MAX : v_cell[CENTROID_W-1:0];
    end
  endgenerate

  // Capture the sideband before the delay line shifts
  always @(posedge clk) begin
    if (phase == PH_SIDEBAND) begin
      u_reg        <= u_next;
      v_reg        <= v_next;
      link_err_reg <= sb_link_err;
      bc_reg       <= sb_bc;
      status_reg   <= sb_status[STATUS_W-1:0];
    end
  end

  // Compare pairs, ties to the lower slot
  always @(posedge clk) begin
    if (phase == PH_ORDER) begin
      before01_reg <= keep_reg[0] && (!keep_reg[1] ||
                      (energy_reg[0+:`AA_EOUT_W] >= energy_reg[`AA_EOUT_W+:`AA_EOUT_W]));
      before02_reg <= keep_reg[0] && (!keep_reg[2] ||
                      (energy_reg[0+:`AA_EOUT_W] >= energy_reg[2*`AA_EOUT_W+:`AA_EOUT_W]));
      before12_reg <= keep_reg[1] && (!keep_reg[2] ||
                      (energy_reg[`AA_EOUT_W+:`AA_EOUT_W] >=
                       energy_reg[2*`AA_EOUT_W+:`AA_EOUT_W]));
    end
  end

  // Count the kept clusters ahead of each one
  assign position0 = {1'b0, keep_reg[1] && !before01_reg} + {1'b0, keep_reg[2] && !before02_reg};
  assign position1 = {1'b0, before01_reg} + {1'b0, keep_reg[2] && !before12_reg};
  assign position2 = {1'b0, before02_reg} + {1'b0, before12_reg};

  generate
    for (clus = 0; clus < NUM_CLUS; clus = clus + 1) begin : g_select
      assign select[NUM_CLUS*clus+0] = keep_reg[0] && (position0 == clus);
      assign select[NUM_CLUS*clus+1] = keep_reg[1] && (position1 == clus);
      assign select[NUM_CLUS*clus+2] = keep_reg[2] && (position2 == clus);
    end
  endgenerate

  always @(posedge clk) begin
    if (phase == PH_SELECT) begin
      select_reg <= select;
    end
  end

  // Form each cluster word and its flags
  generate
    for (clus = 0; clus < NUM_CLUS; clus = clus + 1) begin : g_word
      wire [`AA_FLAG_W-1:0] flags;
      assign flags = flags_reg[`AA_FLAG_W*clus+:`AA_FLAG_W];
      assign layer_sat[clus] = valid_reg[clus] &&
          (flags[`AA_FLAG_FEAT_SAT] || flags[`AA_FLAG_L1_SAT] || flags[`AA_FLAG_L2_SAT] ||
           flags[`AA_FLAG_HEAD_SAT] || flags[`AA_FLAG_OUT_SAT] || flags[`AA_FLAG_POS_SAT]);
      assign exp_clamp[clus] = valid_reg[clus] && flags[`AA_FLAG_EXP_CLAMP];
      assign cut[clus] = valid_reg[clus] && !keep_reg[clus];
      assign cluster_word[`AA_WORD_W*clus+:`AA_WORD_W] = {
        energy_reg[`AA_EOUT_W*clus+:`AA_EOUT_W],
        u_reg[`AA_CENTROID_W*clus+:`AA_CENTROID_W],
        v_reg[`AA_CENTROID_W*clus+:`AA_CENTROID_W],
        layer_sat[clus],
        exp_clamp[clus],
        status_reg[`AA_XST_SEED_OVF],
        link_err_reg[clus]
      };
    end
  endgenerate

  // Place the kept clusters into words 1 to 3
  generate
    for (clus = 0; clus < NUM_CLUS; clus = clus + 1) begin : g_slot
      assign slot_words[`AA_WORD_W*clus+:`AA_WORD_W] =
          ({`AA_WORD_W{select_reg[NUM_CLUS*clus+0]}} & cluster_word[0+:`AA_WORD_W]) |
          ({`AA_WORD_W{select_reg[NUM_CLUS*clus+1]}} & cluster_word[`AA_WORD_W+:`AA_WORD_W]) |
          ({`AA_WORD_W{select_reg[NUM_CLUS*clus+2]}} & cluster_word[2*`AA_WORD_W+:`AA_WORD_W]);
    end
  endgenerate

  // Build the header
  assign kept_count = {1'b0, keep_reg[0]} + {1'b0, keep_reg[1]} + {1'b0, keep_reg[2]};
  assign header_word = {
    bc_reg,
    1'b1,
    bank_reg,
    kept_count,
    status_reg[`AA_XST_LINK_ERR],
    status_reg[`AA_XST_MISALIGNED],
    status_reg[`AA_XST_CELL_SAT],
    status_reg[`AA_XST_SEED_OVF],
    |layer_sat,
    |exp_clamp,
    |cut,
    status_reg[`AA_XST_TEST_PATTERN],
    status_reg[`AA_XST_BC0],
    7'd0
  };

  // Send zero words until the fill completes
  assign pack_next = {slot_words, header_word};
  assign packed_words = fill_done ? pack_next : {`AA_OUT_W{1'b0}};

  // Sample the packing logic three times, then load the output copies. Each
  // copy decodes its own enables and its m_valid term from its own vote of the
  // phase copies, so one glitch on a decode disturbs one copy, and an upset in
  // one phase copy disturbs none. A decode of the raw phase copy would let that
  // upset spoil one output copy while a glitch spoils another. Each copy also
  // votes the three reset trees on its own, so a pulse on one tree clears no
  // copy and a glitch on one copy's reset clears that copy only. Every vote is
  // a kept aa_vote cell, because synthesis would otherwise find the per-copy
  // votes equal and share one cell among the three copies.
  genvar copy;
  generate
    for (copy = 0; copy < NUM_COPIES; copy = copy + 1) begin : g_copy
      localparam integer CYCLE_STAGE = (`AA_T_STAGE0 + copy) % `AA_CYCLES;
      localparam [`AA_PHASE_W-1:0] PH_STAGE = CYCLE_STAGE[`AA_PHASE_W-1:0];
      localparam integer OTHER_A = (copy + 1) % NUM_COPIES;
      localparam integer OTHER_B = (copy + 2) % NUM_COPIES;
      wire [`AA_PHASE_W-1:0] own_phase;
      wire                   own_locked;
      wire                   own_late_slot;
      wire                   copy_reset;
      wire                   stage_load;
      wire                   word_load;
      wire                   valid_term;
      wire [  `AA_OUT_W-1:0] word_voted;
      reg  [  `AA_OUT_W-1:0] stage_reg;
      reg  [  `AA_OUT_W-1:0] word_reg;

      // Vote the phase, lock, late-slot and reset copies
      aa_vote #(
          .WIDTH(`AA_PHASE_W)
      ) u_phase_vote (
          .own    (phase_copy[`AA_PHASE_W*copy+:`AA_PHASE_W]),
          .other_a(phase_copy[`AA_PHASE_W*OTHER_A+:`AA_PHASE_W]),
          .other_b(phase_copy[`AA_PHASE_W*OTHER_B+:`AA_PHASE_W]),
          .q      (own_phase)
      );

      aa_vote #(
          .WIDTH(1)
      ) u_locked_vote (
          .own    (locked_copy[copy]),
          .other_a(locked_copy[OTHER_A]),
          .other_b(locked_copy[OTHER_B]),
          .q      (own_locked)
      );

      aa_vote #(
          .WIDTH(1)
      ) u_late_vote (
          .own    (late_slot_copy[copy]),
          .other_a(late_slot_copy[OTHER_A]),
          .other_b(late_slot_copy[OTHER_B]),
          .q      (own_late_slot)
      );

      aa_vote #(
          .WIDTH(1)
      ) u_reset_vote (
          .own    (rst_tree[copy]),
          .other_a(rst_tree[OTHER_A]),
          .other_b(rst_tree[OTHER_B]),
          .q      (copy_reset)
      );

      assign stage_load = (own_phase == PH_STAGE);
      assign word_load = (own_phase == PH_OUTREG);

      // Flag new words in the cycle after the output load, which is phase 0
      // once locked, or phase 1 after a relock strobe in phase 13. The term
      // holds no state, so a glitch on it lasts one cycle in one term only.
      // The reset vote holds it low from the first cycle of reset, one cycle
      // before the lock copies clear.
      assign valid_term = ((own_locked && (own_phase == PH_VALID)) || own_late_slot) && !copy_reset;
      assign valid_terms[copy] = valid_term;
      assign copy_resets[copy] = copy_reset;

      always @(posedge clk) begin
        if (copy_reset) begin
          stage_reg <= {`AA_OUT_W{1'b0}};
        end else if (stage_load) begin
          stage_reg <= packed_words;
        end
      end

      // Rewrite the copy from its own voter between loads, so a copy spoiled
      // by a glitch is repaired at the next edge instead of waiting a crossing
      // for a second glitch on another copy
      aa_vote #(
          .WIDTH(`AA_OUT_W)
      ) u_word_vote (
          .own    (word_reg),
          .other_a(words[`AA_OUT_W*OTHER_A+:`AA_OUT_W]),
          .other_b(words[`AA_OUT_W*OTHER_B+:`AA_OUT_W]),
          .q      (word_voted)
      );

      always @(posedge clk) begin
        if (copy_reset) begin
          word_reg <= {`AA_OUT_W{1'b0}};
        end else if (word_load) begin
          word_reg <= stage_reg;
        end else begin
          word_reg <= word_voted;
        end
      end

      assign words[`AA_OUT_W*copy+:`AA_OUT_W] = word_reg;
    end
  endgenerate

  // Vote the port. The inputs are taken in an order that no copy uses, so
  // that synthesis cannot merge the port voter with a copy's own voter.
  aa_vote #(
      .WIDTH(`AA_OUT_W)
  ) u_data_vote (
      .own    (words[0+:`AA_OUT_W]),
      .other_a(words[2*`AA_OUT_W+:`AA_OUT_W]),
      .other_b(words[`AA_OUT_W+:`AA_OUT_W]),
      .q      (data_voted)
  );

  // Zero the port from the first cycle of reset, one cycle before the output
  // registers clear. The gate follows the votes because the copies hold
  // different crossings in phases 13 and 0, so a reset glitch on one copy
  // ahead of the data vote would reach the port.
  aa_vote #(
      .WIDTH(1)
  ) u_port_reset_vote (
      .own    (copy_resets[0]),
      .other_a(copy_resets[2]),
      .other_b(copy_resets[1]),
      .q      (port_reset)
  );

  assign m_data = data_voted & {`AA_OUT_W{!port_reset}};

  aa_vote #(
      .WIDTH(1)
  ) u_valid_vote (
      .own    (valid_terms[0]),
      .other_a(valid_terms[2]),
      .other_b(valid_terms[1]),
      .q      (m_valid)
  );

  // Report the sent crossing to the counters from the voted header
  assign out_evt_valid = m_valid && m_data[`AA_HDR_VALID];
  assign out_evt_crossing = {m_data[`AA_HDR_SEED_OVF], m_data[`AA_HDR_CELL_SAT]};

  // Count flagged clusters from the results, which hold the sent crossing until
  // cycle 143. Pair 6 counts the cut clusters and pair 7 the position clips.
  generate
    for (clus = 0; clus < EVT_CLUSTER_W / 2; clus = clus + 1) begin : g_event
      localparam integer FLAG = (clus == 0) ? `AA_FLAG_FEAT_SAT :
                                (clus == 1) ? `AA_FLAG_L1_SAT :
                                (clus == 2) ? `AA_FLAG_L2_SAT :
                                (clus == 3) ? `AA_FLAG_HEAD_SAT :
                                (clus == 4) ? `AA_FLAG_OUT_SAT :
                                (clus == 5) ? `AA_FLAG_EXP_CLAMP :
                                (clus == 7) ? `AA_FLAG_POS_SAT : 0;
      wire [NUM_CLUS-1:0] hit;
      if (clus == 6) begin : g_cut
        assign hit = cut;
      end else begin : g_flag
        assign hit = valid_reg & {flags_reg[2*`AA_FLAG_W+FLAG], flags_reg[`AA_FLAG_W+FLAG],
                                  flags_reg[FLAG]};
      end
      assign out_evt_clusters[2*clus+:2] = {1'b0, hit[0]} + {1'b0, hit[1]} + {1'b0, hit[2]};
    end
  endgenerate

endmodule
