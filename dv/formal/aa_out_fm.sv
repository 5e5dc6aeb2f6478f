// Output packer proof harness
`default_nettype none
`include "aa_defines.vh"

module aa_out_fm (
    input wire clk,
    input wire [`AA_NUM_CLUS*`AA_EOUT_W-1:0] any_energy,
    input wire [`AA_NUM_CLUS*`AA_QUAL_W-1:0] any_quality,
    input wire [`AA_NUM_CLUS-1:0] any_valid,
    input wire [`AA_NUM_CLUS*`AA_FLAG_W-1:0] any_flags,
    input wire [`AA_NUM_CLUS*`AA_POS_W-1:0] any_du,
    input wire [`AA_NUM_CLUS*`AA_POS_W-1:0] any_dv,
    input wire [`AA_NUM_CLUS*`AA_UBAR_W-1:0] any_u,
    input wire [`AA_NUM_CLUS*`AA_UBAR_W-1:0] any_v,
    input wire [`AA_NUM_CLUS-1:0] any_link_err,
    input wire [`AA_BC_W-1:0] any_bc,
    input wire [`AA_XST_W-1:0] any_status,
    input wire [`AA_QUAL_W-1:0] any_qthr,
    input wire any_bank,
    input wire any_fill
);

  localparam integer CLUS = `AA_NUM_CLUS;
  localparam integer WORD_W = `AA_WORD_W;
  localparam integer EOUT_W = `AA_EOUT_W;
  localparam integer FLAG_W = `AA_FLAG_W;
  localparam integer POS_W = `AA_POS_W;
  localparam integer UBAR_W = `AA_UBAR_W;
  localparam integer CELL_W = `AA_CENTROID_W;
  localparam integer CELL_MAX = (1 << CELL_W) - 1;
  localparam integer EVENTS = `AA_EVT_CLUSTERS_W / 2;
  localparam integer RESET_CYCLES = 2;

  // Windows of the packer inputs in cycles of crossing n, from the internal schedule
  localparam integer EXP_FIRST = `AA_T_EXP + 1;
  localparam integer EXP_LAST = `AA_T_EXP + `AA_CYCLES - 1;
  localparam integer SB_FIRST = 119;
  localparam integer SB_LAST = 132;
  localparam integer Q_FIRST = `AA_WIN_OUT_Q;
  localparam integer Q_LAST = `AA_WIN_OUT_Q + `AA_CYCLES - 1;
  localparam integer CLUSTER_STEP = 4;

  // The fill counter steps in cycle 1 of every crossing, so it holds from cycle 2 of
  // crossing n + 9 through cycle 1 of crossing n + 10
  localparam integer FILL_FIRST = `AA_LATENCY - `AA_CYCLES + 2;
  localparam integer FILL_LAST = `AA_LATENCY + 1;

  // Run crossing n from reset, two cycles before its first window, to the end of its slot
  localparam integer FIRST_CYCLE = EXP_FIRST - RESET_CYCLES;
  localparam integer SLOT_CYCLE = `AA_LATENCY;
  localparam integer LAST_CYCLE = `AA_LATENCY + `AA_CYCLES - 1;
  localparam integer START_PHASE = FIRST_CYCLE % `AA_CYCLES;

  reg [`AA_PHASE_W-1:0] phase = START_PHASE[`AA_PHASE_W-1:0];
  reg [7:0] cycle = FIRST_CYCLE[7:0];

  always @(posedge clk) begin
    phase <= (phase == `AA_CYCLES - 1) ? {`AA_PHASE_W{1'b0}} : phase + 1'b1;
    if (cycle != 8'd255) begin
      cycle <= cycle + 1'b1;
    end
  end

  // Crossing n's results, sideband and constants
  (* anyconst *) reg [CLUS*EOUT_W-1:0] energy;
  (* anyconst *) reg [CLUS*`AA_QUAL_W-1:0] quality;
  (* anyconst *) reg [CLUS-1:0] valid;
  (* anyconst *) reg [CLUS*FLAG_W-1:0] flags;
  (* anyconst *) reg [CLUS*POS_W-1:0] du;
  (* anyconst *) reg [CLUS*POS_W-1:0] dv;
  (* anyconst *) reg [CLUS*UBAR_W-1:0] sb_u;
  (* anyconst *) reg [CLUS*UBAR_W-1:0] sb_v;
  (* anyconst *) reg [CLUS-1:0] sb_link_err;
  (* anyconst *) reg [`AA_BC_W-1:0] sb_bc;
  (* anyconst *) reg [`AA_XST_W-1:0] sb_status;
  (* anyconst *) reg [`AA_QUAL_W-1:0] qthr;
  (* anyconst *) reg bank;
  (* anyconst *) reg fill_done;

  // Present them inside their windows only, and free values everywhere else
  wire in_sb = (cycle >= SB_FIRST) && (cycle <= SB_LAST);
  wire in_q = (cycle >= Q_FIRST) && (cycle <= Q_LAST);
  wire in_fill = (cycle >= FILL_FIRST) && (cycle <= FILL_LAST);
  reg [CLUS*EOUT_W-1:0] exp_energy;
  reg [CLUS*`AA_QUAL_W-1:0] exp_quality;
  reg [CLUS-1:0] exp_valid;
  reg [CLUS*FLAG_W-1:0] exp_flags;
  reg [CLUS*POS_W-1:0] exp_du;
  reg [CLUS*POS_W-1:0] exp_dv;
  integer c;

  always @(*) begin
    exp_energy  = any_energy;
    exp_quality = any_quality;
    exp_valid   = any_valid;
    exp_flags   = any_flags;
    exp_du      = any_du;
    exp_dv      = any_dv;
    for (c = 0; c < CLUS; c = c + 1) begin
      if ((cycle >= EXP_FIRST + CLUSTER_STEP * c) && (cycle <= EXP_LAST + CLUSTER_STEP * c)) begin
        exp_energy[EOUT_W*c+:EOUT_W] = energy[EOUT_W*c+:EOUT_W];
        exp_quality[`AA_QUAL_W*c+:`AA_QUAL_W] = quality[`AA_QUAL_W*c+:`AA_QUAL_W];
        exp_valid[c] = valid[c];
        exp_flags[FLAG_W*c+:FLAG_W] = flags[FLAG_W*c+:FLAG_W];
        exp_du[POS_W*c+:POS_W] = du[POS_W*c+:POS_W];
        exp_dv[POS_W*c+:POS_W] = dv[POS_W*c+:POS_W];
      end
    end
  end

  wire [`AA_OUT_W-1:0] m_data;
  wire m_valid;
  wire evt_valid;
  wire [1:0] evt_crossing;
  wire [`AA_EVT_CLUSTERS_W-1:0] evt_clusters;

  aa_out u_out (
      .clk             (clk),
      .rst_tree        ((cycle < FIRST_CYCLE + RESET_CYCLES) ? 3'b111 : 3'b000),
      .phase           (phase),
      .phase_copy      ({3{phase}}),
      .locked_copy     (3'b111),
      .late_slot_copy  (3'b000),
      .fill_done       (in_fill ? fill_done : any_fill),
      .exp_energy      (exp_energy),
      .exp_quality     (exp_quality),
      .exp_valid       (exp_valid),
      .exp_flags       (exp_flags),
      .exp_du          (exp_du),
      .exp_dv          (exp_dv),
      .sb_u            (in_sb ? sb_u : any_u),
      .sb_v            (in_sb ? sb_v : any_v),
      .sb_link_err     (in_sb ? sb_link_err : any_link_err),
      .sb_bc           (in_sb ? sb_bc : any_bc),
      .sb_status       (in_sb ? sb_status : any_status),
      .out_qthr        (in_q ? qthr : any_qthr),
      .out_bank        (in_q ? bank : any_bank),
      .m_data          (m_data),
      .m_valid         (m_valid),
      .out_evt_valid   (evt_valid),
      .out_evt_crossing(evt_crossing),
      .out_evt_clusters(evt_clusters)
  );

  // Cell of a corrected mean, counted as the number of cell edges 8k, k = 1 to 63,
  // at or below mean + offset, which is floor((mean + offset) / 8) held to 0 to 63
  function [CELL_W-1:0] cell_of;
    input [UBAR_W-1:0] mean;
    input [POS_W-1:0] offset;
    reg signed [POS_W+2:0] sum;
    integer edge_index;
    begin
      sum = $signed({3'b000, mean}) + $signed({{3{offset[POS_W-1]}}, offset});
      cell_of = {CELL_W{1'b0}};
      for (edge_index = 1; edge_index <= CELL_MAX; edge_index = edge_index + 1) begin
        if (sum >= 8 * edge_index) begin
          cell_of = cell_of + 1'b1;
        end
      end
    end
  endfunction

  // Cluster words and the kept set, formed from the field tables
  reg [CLUS*WORD_W-1:0] expect_word;
  reg [CLUS-1:0] keep;
  reg [CLUS-1:0] layer_sat;
  reg [CLUS-1:0] exp_clamp;
  reg [1:0] kept;
  reg [FLAG_W-1:0] flag;

  always @(*) begin
    kept = 2'd0;
    for (c = 0; c < CLUS; c = c + 1) begin
      flag = flags[FLAG_W*c+:FLAG_W];
      keep[c] = valid[c] && ($signed(quality[`AA_QUAL_W*c+:`AA_QUAL_W]) >= $signed(qthr));
      kept = kept + {1'b0, keep[c]};
      layer_sat[c] = valid[c] && (flag[`AA_FLAG_FEAT_SAT] || flag[`AA_FLAG_L1_SAT] ||
                                  flag[`AA_FLAG_L2_SAT] || flag[`AA_FLAG_HEAD_SAT] ||
                                  flag[`AA_FLAG_OUT_SAT] || flag[`AA_FLAG_POS_SAT]);
      exp_clamp[c] = valid[c] && flag[`AA_FLAG_EXP_CLAMP];
      expect_word[WORD_W*c+:WORD_W] = {
        energy[EOUT_W*c+:EOUT_W],
        cell_of(sb_u[UBAR_W*c+:UBAR_W], du[POS_W*c+:POS_W]),
        cell_of(sb_v[UBAR_W*c+:UBAR_W], dv[POS_W*c+:POS_W]),
        layer_sat[c],
        exp_clamp[c],
        sb_status[`AA_XST_SEED_OVF],
        sb_link_err[c]
      };
    end
  end

  // Header from the crossing record and the cluster summaries
  wire [WORD_W-1:0] expect_header = {
    sb_bc,
    1'b1,
    bank,
    kept,
    sb_status[`AA_XST_LINK_ERR],
    sb_status[`AA_XST_MISALIGNED],
    sb_status[`AA_XST_CELL_SAT],
    sb_status[`AA_XST_SEED_OVF],
    |layer_sat,
    |exp_clamp,
    |(valid & ~keep),
    sb_status[`AA_XST_TEST_PATTERN],
    sb_status[`AA_XST_BC0],
    7'd0
  };

  // Words 1 to 3 as sent, and how often each kept cluster appears among them
  reg [WORD_W-1:0] sent[1:CLUS];
  reg [1:0] seen_count[0:CLUS-1];
  reg [1:0] same_count[0:CLUS-1];
  reg [CLUS-1:0] slot_matches[1:CLUS];
  integer j;

  always @(*) begin
    sent[1] = m_data[WORD_W+:WORD_W];
    sent[2] = m_data[2*WORD_W+:WORD_W];
    sent[3] = m_data[3*WORD_W+:WORD_W];
    for (c = 0; c < CLUS; c = c + 1) begin
      seen_count[c] = {1'b0, (kept >= 2'd1) && (sent[1] == expect_word[WORD_W*c+:WORD_W])} +
                      {1'b0, (kept >= 2'd2) && (sent[2] == expect_word[WORD_W*c+:WORD_W])} +
                      {1'b0, (kept >= 2'd3) && (sent[3] == expect_word[WORD_W*c+:WORD_W])};
      same_count[c] = 2'd0;
      for (j = 0; j < CLUS; j = j + 1) begin
        same_count[c] = same_count[c] + {1'b0, keep[j] &&
            (expect_word[WORD_W*j+:WORD_W] == expect_word[WORD_W*c+:WORD_W])};
      end
      slot_matches[1][c] = keep[c] && (sent[1] == expect_word[WORD_W*c+:WORD_W]);
      slot_matches[2][c] = keep[c] && (sent[2] == expect_word[WORD_W*c+:WORD_W]);
      slot_matches[3][c] = keep[c] && (sent[3] == expect_word[WORD_W*c+:WORD_W]);
    end
  end

  // Reference order: a kept cluster goes behind every kept cluster of higher energy, and
  // behind those of equal energy and lower rank
  reg [1:0] place[0:CLUS-1];
  reg [CLUS*WORD_W-1:0] expect_slots;
  integer d;

  always @(*) begin
    expect_slots = {(CLUS * WORD_W) {1'b0}};
    for (c = 0; c < CLUS; c = c + 1) begin
      place[c] = 2'd0;
      for (d = 0; d < CLUS; d = d + 1) begin
        if (keep[d] && ((energy[EOUT_W*d+:EOUT_W] > energy[EOUT_W*c+:EOUT_W]) ||
                        ((energy[EOUT_W*d+:EOUT_W] == energy[EOUT_W*c+:EOUT_W]) && (d < c)))) begin
          place[c] = place[c] + 2'd1;
        end
      end
    end
    for (c = 0; c < CLUS; c = c + 1) begin
      if (keep[c]) begin
        expect_slots[WORD_W*place[c]+:WORD_W] = expect_word[WORD_W*c+:WORD_W];
      end
    end
  end

  // Event counts of the crossing: flagged valid clusters per pair, pair 6 the cut ones
  reg [`AA_EVT_CLUSTERS_W-1:0] expect_events;
  reg [FLAG_W-1:0] event_flags;
  reg event_hit;
  integer pair;

  always @(*) begin
    expect_events = {`AA_EVT_CLUSTERS_W{1'b0}};
    for (pair = 0; pair < EVENTS; pair = pair + 1) begin
      for (c = 0; c < CLUS; c = c + 1) begin
        event_flags = flags[FLAG_W*c+:FLAG_W];
        case (pair)
          0: event_hit = event_flags[`AA_FLAG_FEAT_SAT];
          1: event_hit = event_flags[`AA_FLAG_L1_SAT];
          2: event_hit = event_flags[`AA_FLAG_L2_SAT];
          3: event_hit = event_flags[`AA_FLAG_HEAD_SAT];
          4: event_hit = event_flags[`AA_FLAG_OUT_SAT];
          5: event_hit = event_flags[`AA_FLAG_EXP_CLAMP];
          6: event_hit = !keep[c];
          default: event_hit = event_flags[`AA_FLAG_POS_SAT];
        endcase
        expect_events[2*pair+:2] = expect_events[2*pair+:2] + {1'b0, valid[c] && event_hit};
      end
    end
  end

  reg [`AA_OUT_W-1:0] last_data;

  always @(posedge clk) begin
    last_data <= m_data;
  end

  always @(*) begin
    if (cycle == SLOT_CYCLE) begin
      assert (phase == 0);
      assert (m_valid);
      if (!fill_done) begin
        assert (m_data == {`AA_OUT_W{1'b0}});
        assert (!evt_valid);
      end else begin
        assert (evt_valid);
        assert (evt_crossing == {sb_status[`AA_XST_SEED_OVF], sb_status[`AA_XST_CELL_SAT]});
        assert (evt_clusters == expect_events);

        assert (m_data[0+:WORD_W] == expect_header);

        // Kept clusters first, the rest zero words
        assert ((kept >= 2'd1) ? (slot_matches[1] != 3'b000) : (sent[1] == {WORD_W{1'b0}}));
        assert ((kept >= 2'd2) ? (slot_matches[2] != 3'b000) : (sent[2] == {WORD_W{1'b0}}));
        assert ((kept >= 2'd3) ? (slot_matches[3] != 3'b000) : (sent[3] == {WORD_W{1'b0}}));

        // Each kept cluster exactly as often as it was produced
        assert (!keep[0] || (seen_count[0] == same_count[0]));
        assert (!keep[1] || (seen_count[1] == same_count[1]));
        assert (!keep[2] || (seen_count[2] == same_count[2]));

        // Energies never rise along the kept words, and equal energies go by rank
        if (kept >= 2'd2) begin
          assert (sent[1][WORD_W-1-:EOUT_W] >= sent[2][WORD_W-1-:EOUT_W]);
        end
        if (kept >= 2'd3) begin
          assert (sent[2][WORD_W-1-:EOUT_W] >= sent[3][WORD_W-1-:EOUT_W]);
        end
        assert (m_data[WORD_W+:CLUS*WORD_W] == expect_slots);
      end
    end

    // The words hold for the fourteen cycles of the slot
    if ((cycle > SLOT_CYCLE) && (cycle <= LAST_CYCLE)) begin
      assert (!m_valid);
      assert (m_data == last_data);
    end
  end

endmodule
