// Output packer properties
`include "aa_defines.vh"

module aa_out_prop (
    input logic clk,
    input logic [2:0] rst_tree,
    input logic [`AA_PHASE_W-1:0] phase,
    input logic [`AA_NUM_CLUS*`AA_EOUT_W-1:0] exp_energy,
    input logic [`AA_NUM_CLUS*`AA_QUAL_W-1:0] exp_quality,
    input logic [`AA_NUM_CLUS-1:0] exp_valid,
    input logic [`AA_NUM_CLUS*`AA_FLAG_W-1:0] exp_flags,
    input logic [`AA_NUM_CLUS*`AA_POS_W-1:0] exp_du,
    input logic [`AA_NUM_CLUS*`AA_POS_W-1:0] exp_dv,
    input logic [`AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_u,
    input logic [`AA_NUM_CLUS*`AA_UBAR_W-1:0] sb_v,
    input logic [`AA_NUM_CLUS-1:0] sb_link_err,
    input logic [`AA_BC_W-1:0] sb_bc,
    input logic [`AA_XST_SEED_OVF:0] sb_status,
    input logic [`AA_QUAL_W-1:0] out_qthr,
    input logic out_bank,
    input logic [`AA_OUT_W-1:0] m_data,
    input logic m_valid,
    input logic out_evt_valid,
    input logic [`AA_EVT_CLUSTERS_W-1:0] out_evt_clusters
);

  localparam int CLUS = `AA_NUM_CLUS;
  localparam int WORD_W = `AA_WORD_W;
  localparam int EOUT_W = `AA_EOUT_W;

  // Sample the crossing in its cycle 128, inside the windows of every packer input
  localparam int SAMPLE_CYCLE = 128;
  localparam logic [`AA_PHASE_W-1:0] SAMPLE_PHASE = `AA_PHASE_W'(SAMPLE_CYCLE % `AA_CYCLES);
  localparam int SLOT_DELAY = `AA_LATENCY - SAMPLE_CYCLE;
  localparam int CELL_MAX = (1 << `AA_CENTROID_W) - 1;
  localparam int EVENTS = `AA_EVT_CLUSTERS_W / 2;

  // Cell of a corrected mean: floor((mean + offset) / 8) held to the field.
  // Integer division truncates toward zero, so negative sums are rounded down
  // by hand.
  function automatic logic [`AA_CENTROID_W-1:0] cell_of(logic [`AA_UBAR_W-1:0] mean,
                                                         logic signed [`AA_POS_W-1:0] offset);
    int sum;
    int index;
    sum   = int'(mean) + int'(offset);
    index = (sum >= 0) ? sum / 8 : -((-sum + 7) / 8);
    if (index < 0) index = 0;
    if (index > CELL_MAX) index = CELL_MAX;
    return `AA_CENTROID_W'(index);
  endfunction

  // Flag of each event pair, -1 for the cut clusters
  function automatic int event_flag(int pair);
    case (pair)
      0: return `AA_FLAG_FEAT_SAT;
      1: return `AA_FLAG_L1_SAT;
      2: return `AA_FLAG_L2_SAT;
      3: return `AA_FLAG_HEAD_SAT;
      4: return `AA_FLAG_OUT_SAT;
      5: return `AA_FLAG_EXP_CLAMP;
      7: return `AA_FLAG_POS_SAT;
      default: return -1;
    endcase
  endfunction

  logic [`AA_PHASE_W-1:0] last_phase;
  int regular;
  int countdown;
  logic check;
  logic [CLUS-1:0][WORD_W-1:0] expect_word;
  logic [CLUS-1:0][EOUT_W-1:0] energy;
  logic [CLUS-1:0] keep;
  logic [CLUS-1:0] valid;
  logic [CLUS-1:0] layer_sat;
  logic [CLUS-1:0] exp_clamp;
  logic [CLUS-1:0][`AA_FLAG_W-1:0] held_flags;
  logic [`AA_EVT_CLUSTERS_W-1:0] expect_events;
  logic [`AA_BC_W-1:0] bc;
  logic [`AA_XST_SEED_OVF:0] status;
  logic bank;
  logic [1:0] kept;
  logic [WORD_W-1:0] expect_header;
  logic [CLUS:1][WORD_W-1:0] expect_slot;

  initial begin
    regular   = 0;
    countdown = 0;
  end

  // Form the cluster words and the kept set from the field tables, and hold them until
  // the crossing's slot
  always @(posedge clk) begin
    last_phase <= phase;
    if ((|rst_tree) ||
        (phase != ((last_phase == `AA_PHASE_W'(`AA_CYCLES - 1)) ? '0 : last_phase + 1'b1))) begin
      regular <= 0;
    end else if (regular < 1000) begin
      regular <= regular + 1;
    end
    countdown <= (countdown > 0) ? countdown - 1 : 0;
    if (phase == SAMPLE_PHASE) begin
      countdown <= SLOT_DELAY;
      bc <= sb_bc;
      status <= sb_status;
      bank <= out_bank;
      for (int c = 0; c < CLUS; c++) begin
        logic [`AA_FLAG_W-1:0] flag;
        flag = exp_flags[`AA_FLAG_W*c+:`AA_FLAG_W];
        valid[c] <= exp_valid[c];
        held_flags[c] <= flag;
        energy[c] <= exp_energy[EOUT_W*c+:EOUT_W];
        keep[c] <= exp_valid[c] &&
            ($signed(exp_quality[`AA_QUAL_W*c+:`AA_QUAL_W]) >= $signed(out_qthr));
        layer_sat[c] <= exp_valid[c] && (flag[`AA_FLAG_FEAT_SAT] || flag[`AA_FLAG_L1_SAT] ||
                                         flag[`AA_FLAG_L2_SAT] || flag[`AA_FLAG_HEAD_SAT] ||
                                         flag[`AA_FLAG_OUT_SAT] || flag[`AA_FLAG_POS_SAT]);
        exp_clamp[c] <= exp_valid[c] && flag[`AA_FLAG_EXP_CLAMP];
        expect_word[c] <= {
          exp_energy[EOUT_W*c+:EOUT_W],
          cell_of(sb_u[`AA_UBAR_W*c+:`AA_UBAR_W], exp_du[`AA_POS_W*c+:`AA_POS_W]),
          cell_of(sb_v[`AA_UBAR_W*c+:`AA_UBAR_W], exp_dv[`AA_POS_W*c+:`AA_POS_W]),
          exp_valid[c] && (flag[`AA_FLAG_FEAT_SAT] || flag[`AA_FLAG_L1_SAT] ||
                           flag[`AA_FLAG_L2_SAT] || flag[`AA_FLAG_HEAD_SAT] ||
                           flag[`AA_FLAG_OUT_SAT] || flag[`AA_FLAG_POS_SAT]),
          exp_valid[c] && flag[`AA_FLAG_EXP_CLAMP],
          sb_status[`AA_XST_SEED_OVF],
          sb_link_err[c]
        };
      end
    end
  end

  // Header and reference order: a kept cluster goes behind every kept cluster of higher
  // energy, and behind those of equal energy and lower rank
  always_comb begin
    kept = 2'(keep[0]) + 2'(keep[1]) + 2'(keep[2]);
    expect_header = {
      bc,
      1'b1,
      bank,
      kept,
      status[`AA_XST_LINK_ERR],
      status[`AA_XST_MISALIGNED],
      status[`AA_XST_CELL_SAT],
      status[`AA_XST_SEED_OVF],
      |layer_sat,
      |exp_clamp,
      |(valid & ~keep),
      status[`AA_XST_TEST_PATTERN],
      status[`AA_XST_BC0],
      7'd0
    };
    expect_slot = '0;
    for (int c = 0; c < CLUS; c++) begin
      int place;
      place = 1;
      for (int d = 0; d < CLUS; d++) begin
        if (keep[d] && ((energy[d] > energy[c]) || ((energy[d] == energy[c]) && (d < c)))) begin
          place++;
        end
      end
      if (keep[c]) expect_slot[place] = expect_word[c];
    end
  end

  // Count the valid clusters of each event: a flag of the pair's table, or a cut
  always_comb begin
    for (int pair = 0; pair < EVENTS; pair++) begin
      int count;
      count = 0;
      for (int c = 0; c < CLUS; c++) begin
        if (event_flag(pair) < 0) begin
          if (valid[c] && !keep[c]) count++;
        end else if (valid[c] && held_flags[c][event_flag(pair)]) begin
          count++;
        end
      end
      expect_events[2*pair+:2] = 2'(count);
    end
  end

  // Check a sent crossing whose slot follows a regular phase since its sample
  assign check = (countdown == 1) && (regular > SLOT_DELAY) && m_valid && m_data[`AA_HDR_VALID];

  logic [CLUS:1][WORD_W-1:0] sent;
  logic [CLUS-1:0] count_ok;
  logic [CLUS:1] place_ok;

  always_comb begin
    for (int p = 1; p <= CLUS; p++) begin
      sent[p] = m_data[WORD_W*p+:WORD_W];
      place_ok[p] = 1'b0;
      for (int c = 0; c < CLUS; c++) begin
        if (keep[c] && (sent[p] == expect_word[c])) place_ok[p] = 1'b1;
      end
      if (p > int'(kept)) place_ok[p] = (sent[p] == '0);
    end
    for (int c = 0; c < CLUS; c++) begin
      int seen;
      int same;
      seen = 0;
      same = 0;
      for (int p = 1; p <= CLUS; p++) begin
        if ((p <= int'(kept)) && (sent[p] == expect_word[c])) seen++;
      end
      for (int j = 0; j < CLUS; j++) begin
        if (keep[j] && (expect_word[j] == expect_word[c])) same++;
      end
      count_ok[c] = !keep[c] || (seen == same);
    end
  end

  // Kept clusters come first, the rest are zero words
  p_kept_first :
  assert property (@(posedge clk) check |-> (&place_ok) &&
                                            (m_data[`AA_HDR_NCLUS_LSB+:2] == kept));

  // No kept cluster is lost or duplicated
  p_each_once :
  assert property (@(posedge clk) check |-> &count_ok);

  // Energies never rise along the kept words
  p_order :
  assert property (@(posedge clk) check |->
      ((kept < 2) || (sent[1][WORD_W-1-:EOUT_W] >= sent[2][WORD_W-1-:EOUT_W])) &&
      ((kept < 3) || (sent[2][WORD_W-1-:EOUT_W] >= sent[3][WORD_W-1-:EOUT_W])));

  // The sent crossing reports its flagged, cut and position-clipped clusters
  p_events :
  assert property (@(posedge clk) check |-> out_evt_valid && (out_evt_clusters == expect_events));

  // The header and the cluster words are exactly those of the reference order
  p_words :
  assert property (@(posedge clk) check |->
      (m_data[WORD_W-1:0] == expect_header) && (m_data[`AA_OUT_W-1:WORD_W] == expect_slot));

endmodule

bind aa_out aa_out_prop u_out_prop (
    .clk        (clk),
    .rst_tree   (rst_tree),
    .phase      (phase),
    .exp_energy (exp_energy),
    .exp_quality(exp_quality),
    .exp_valid  (exp_valid),
    .exp_flags  (exp_flags),
    .exp_du     (exp_du),
    .exp_dv     (exp_dv),
    .sb_u       (sb_u),
    .sb_v       (sb_v),
    .sb_link_err(sb_link_err),
    .sb_bc      (sb_bc),
    .sb_status  (sb_status[`AA_XST_SEED_OVF:0]),
    .out_qthr   (out_qthr),
    .out_bank   (out_bank),
    .m_data     (m_data),
    .m_valid    (m_valid),
    .out_evt_valid(out_evt_valid),
    .out_evt_clusters(out_evt_clusters)
);
