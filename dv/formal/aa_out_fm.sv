// Output packer proof harness
`default_nettype none
`include "aa_defines.vh"

module aa_out_fm (
    input wire clk
);

  localparam integer CLUS = `AA_NUM_CLUS;
  localparam integer WORD_W = `AA_WORD_W;
  localparam integer EOUT_W = `AA_EOUT_W;
  localparam integer RESET_CYCLES = 2;

  // Run one crossing from reset, starting at the first cycle of the OUT window
  localparam integer FIRST_CYCLE = `AA_WIN_OUT_Q - RESET_CYCLES;
  localparam integer SLOT_CYCLE = `AA_LATENCY;
  localparam integer CHECK_STEP = SLOT_CYCLE - FIRST_CYCLE;
  localparam integer START_PHASE = FIRST_CYCLE % `AA_CYCLES;

  reg [`AA_PHASE_W-1:0] phase = START_PHASE[`AA_PHASE_W-1:0];
  reg [5:0] step = 6'd0;

  always @(posedge clk) begin
    phase <= (phase == `AA_CYCLES - 1) ? {`AA_PHASE_W{1'b0}} : phase + 1'b1;
    if (step != 6'd63) begin
      step <= step + 1'b1;
    end
  end

  // One crossing of free cluster results, sideband and constants
  (* anyconst *) reg [CLUS*EOUT_W-1:0] energy;
  (* anyconst *) reg [CLUS*`AA_QUAL_W-1:0] quality;
  (* anyconst *) reg [CLUS-1:0] valid;
  (* anyconst *) reg [CLUS*`AA_FLAG_W-1:0] flags;
  (* anyconst *) reg [CLUS*`AA_CENTROID_W-1:0] sb_u;
  (* anyconst *) reg [CLUS*`AA_CENTROID_W-1:0] sb_v;
  (* anyconst *) reg [CLUS-1:0] sb_link_err;
  (* anyconst *) reg [`AA_BC_W-1:0] sb_bc;
  (* anyconst *) reg [`AA_XST_W-1:0] sb_status;
  (* anyconst *) reg [`AA_QUAL_W-1:0] qthr;
  (* anyconst *) reg bank;
  (* anyconst *) reg fill_done;

  wire [`AA_OUT_W-1:0] m_data;
  wire m_valid;
  wire evt_valid;
  wire [1:0] evt_crossing;
  wire [13:0] evt_clusters;
  wire out_upset;

  aa_out u_out (
      .clk             (clk),
      .rst_tree        ((step < RESET_CYCLES) ? 3'b111 : 3'b000),
      .phase           (phase),
      .phase_copy      ({3{phase}}),
      .locked          (1'b1),
      .fill_done       (fill_done),
      .exp_energy      (energy),
      .exp_quality     (quality),
      .exp_valid       (valid),
      .exp_flags       (flags),
      .sb_u            (sb_u),
      .sb_v            (sb_v),
      .sb_link_err     (sb_link_err),
      .sb_bc           (sb_bc),
      .sb_status       (sb_status),
      .out_qthr        (qthr),
      .out_bank        (bank),
      .m_data          (m_data),
      .m_valid         (m_valid),
      .out_evt_valid   (evt_valid),
      .out_evt_crossing(evt_crossing),
      .out_evt_clusters(evt_clusters),
      .out_upset       (out_upset)
  );

  // Cluster words and the kept set, formed from the field tables
  reg [CLUS*WORD_W-1:0] expect_word;
  reg [CLUS-1:0] keep;
  reg [1:0] kept;
  reg [`AA_FLAG_W-1:0] flag;
  integer c;

  always @(*) begin
    kept = 2'd0;
    for (c = 0; c < CLUS; c = c + 1) begin
      flag = flags[`AA_FLAG_W*c+:`AA_FLAG_W];
      keep[c] = valid[c] && ($signed(quality[`AA_QUAL_W*c+:`AA_QUAL_W]) >= $signed(qthr));
      kept = kept + {1'b0, keep[c]};
      expect_word[WORD_W*c+:WORD_W] = {
        energy[EOUT_W*c+:EOUT_W],
        sb_u[`AA_CENTROID_W*c+:`AA_CENTROID_W],
        sb_v[`AA_CENTROID_W*c+:`AA_CENTROID_W],
        valid[c] && (flag[`AA_FLAG_FEAT_SAT] || flag[`AA_FLAG_L1_SAT] || flag[`AA_FLAG_L2_SAT] ||
                     flag[`AA_FLAG_HEAD_SAT] || flag[`AA_FLAG_OUT_SAT]),
        valid[c] && flag[`AA_FLAG_EXP_CLAMP],
        sb_status[`AA_XST_SEED_OVF],
        sb_link_err[c]
      };
    end
  end

  // Words 1 to 3 as sent, and how often each kept cluster appears among them
  wire [WORD_W-1:0] sent1 = m_data[WORD_W+:WORD_W];
  wire [WORD_W-1:0] sent2 = m_data[2*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sent3 = m_data[3*WORD_W+:WORD_W];
  reg [1:0] seen_count[0:CLUS-1];
  reg [1:0] same_count[0:CLUS-1];
  reg [CLUS-1:0] slot_matches[1:CLUS];
  integer j;

  always @(*) begin
    for (c = 0; c < CLUS; c = c + 1) begin
      seen_count[c] = {1'b0, (kept >= 2'd1) && (sent1 == expect_word[WORD_W*c+:WORD_W])} +
                      {1'b0, (kept >= 2'd2) && (sent2 == expect_word[WORD_W*c+:WORD_W])} +
                      {1'b0, (kept >= 2'd3) && (sent3 == expect_word[WORD_W*c+:WORD_W])};
      same_count[c] = 2'd0;
      for (j = 0; j < CLUS; j = j + 1) begin
        same_count[c] = same_count[c] + {1'b0, keep[j] &&
            (expect_word[WORD_W*j+:WORD_W] == expect_word[WORD_W*c+:WORD_W])};
      end
      slot_matches[1][c] = keep[c] && (sent1 == expect_word[WORD_W*c+:WORD_W]);
      slot_matches[2][c] = keep[c] && (sent2 == expect_word[WORD_W*c+:WORD_W]);
      slot_matches[3][c] = keep[c] && (sent3 == expect_word[WORD_W*c+:WORD_W]);
    end
  end

  always @(*) begin
    if (step == CHECK_STEP) begin
      assert (phase == 0);
      assert (m_valid);
      if (!fill_done) begin
        assert (m_data == {`AA_OUT_W{1'b0}});
      end else begin
        assert (m_data[`AA_HDR_VALID]);
        assert (m_data[`AA_HDR_NCLUS_LSB+:2] == kept);

        // Kept clusters first, the rest zero words
        assert ((kept >= 2'd1) ? (slot_matches[1] != 3'b000) : (sent1 == {WORD_W{1'b0}}));
        assert ((kept >= 2'd2) ? (slot_matches[2] != 3'b000) : (sent2 == {WORD_W{1'b0}}));
        assert ((kept >= 2'd3) ? (slot_matches[3] != 3'b000) : (sent3 == {WORD_W{1'b0}}));

        // Each kept cluster exactly as often as it was produced
        for (c = 0; c < CLUS; c = c + 1) begin
          if (keep[c]) begin
            assert (seen_count[c] == same_count[c]);
          end
        end

        // Energies never rise along the kept words
        if (kept >= 2'd2) begin
          assert (sent1[WORD_W-1-:EOUT_W] >= sent2[WORD_W-1-:EOUT_W]);
        end
        if (kept >= 2'd3) begin
          assert (sent2[WORD_W-1-:EOUT_W] >= sent3[WORD_W-1-:EOUT_W]);
        end
      end
    end
  end

endmodule
