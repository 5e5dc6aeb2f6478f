// Phase, fill and output slot proof harness
`default_nettype none
`include "aa_defines.vh"

module aa_ctl_phase_fm (
    input wire clk,
    input wire s_strobe,
    input wire [`AA_FCMD_W-1:0] s_fcmd,
    input wire [`AA_BC_W-1:0] bc0_preset,
    input wire [`AA_BC_W-1:0] orbit_last,
    input wire tag_crossing,
    input wire tag_relock,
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
    input wire out_bank
);

  localparam integer CYCLES = `AA_CYCLES;
  localparam integer LATENCY = `AA_LATENCY;
  localparam integer RESET_CYCLES = 3;

  // Hardware reset at the start only
  reg [1:0] age = 2'd0;
  wire in_reset = (age < RESET_CYCLES);

  always @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 1'b1;
    end
  end

  wire [`AA_PHASE_W-1:0] phase;
  wire [3*`AA_PHASE_W-1:0] phase_copy;
  wire locked;
  wire [2:0] locked_copy;
  wire [2:0] late_slot_copy;
  wire bc_synced;
  wire fill_done;
  wire [`AA_BC_W-1:0] xs_bc;
  wire xs_bc_synced;
  wire xs_cmd_bc0;
  wire xs_cmd_resync;
  wire xs_cmd_link_reset;
  wire xs_cmd_swap;
  wire evt_strobe;
  wire evt_fcmd;
  wire evt_resync;
  wire [5:0] upset;

  aa_ctl_phase u_phase (
      .clk              (clk),
      .rst_tree         (in_reset ? 3'b111 : 3'b000),
      .s_strobe         (s_strobe),
      .s_fcmd           (s_fcmd),
      .bc0_preset       (bc0_preset),
      .orbit_last       (orbit_last),
      .phase            (phase),
      .phase_copy       (phase_copy),
      .locked           (locked),
      .locked_copy      (locked_copy),
      .late_slot_copy   (late_slot_copy),
      .bc_synced        (bc_synced),
      .fill_done        (fill_done),
      .xs_bc            (xs_bc),
      .xs_bc_synced     (xs_bc_synced),
      .xs_cmd_bc0       (xs_cmd_bc0),
      .xs_cmd_resync    (xs_cmd_resync),
      .xs_cmd_link_reset(xs_cmd_link_reset),
      .xs_cmd_swap      (xs_cmd_swap),
      .evt_strobe       (evt_strobe),
      .evt_fcmd         (evt_fcmd),
      .evt_resync       (evt_resync),
      .upset            (upset)
  );

  // Output slot decode of the packer, with free results, sideband and constants
  wire [`AA_OUT_W-1:0] m_data;
  wire m_valid;
  wire out_evt_valid;
  wire [1:0] out_evt_crossing;
  wire [`AA_EVT_CLUSTERS_W-1:0] out_evt_clusters;

  aa_out u_out (
      .clk             (clk),
      .rst_tree        (in_reset ? 3'b111 : 3'b000),
      .phase           (phase),
      .phase_copy      (phase_copy),
      .locked_copy     (locked_copy),
      .late_slot_copy  (late_slot_copy),
      .fill_done       (fill_done),
      .exp_energy      (exp_energy),
      .exp_quality     (exp_quality),
      .exp_valid       (exp_valid),
      .exp_flags       (exp_flags),
      .exp_du          (exp_du),
      .exp_dv          (exp_dv),
      .sb_u            (sb_u),
      .sb_v            (sb_v),
      .sb_link_err     (sb_link_err),
      .sb_bc           (sb_bc),
      .sb_status       (sb_status),
      .out_qthr        (out_qthr),
      .out_bank        (out_bank),
      .m_data          (m_data),
      .m_valid         (m_valid),
      .out_evt_valid   (out_evt_valid),
      .out_evt_crossing(out_evt_crossing),
      .out_evt_clusters(out_evt_clusters)
  );

  // Reference lock and phase as the specification examines each strobe. The phase seen
  // in a relock strobe's own cycle is still the old one, because the strobe is registered.
  reg ref_locked;
  reg [`AA_PHASE_W-1:0] ref_phase;
  wire command_ok = (^s_fcmd) && (s_fcmd[`AA_FCMD_RSVD_MSB:`AA_FCMD_RSVD_LSB] == 3'd0);
  wire lock = !in_reset && s_strobe && !ref_locked;
  wire relock = !in_reset && s_strobe && ref_locked && (ref_phase != 0) && command_ok &&
                s_fcmd[`AA_FCMD_RESYNC];
  wire normal = !in_reset && s_strobe && ref_locked && (ref_phase == 0);

  always @(posedge clk) begin
    if (in_reset) begin
      ref_locked <= 1'b0;
      ref_phase  <= {`AA_PHASE_W{1'b0}};
    end else if (lock || relock) begin
      ref_locked <= 1'b1;
      ref_phase  <= 4'd1;
    end else if (ref_locked) begin
      ref_phase <= (ref_phase == CYCLES - 1) ? {`AA_PHASE_W{1'b0}} : ref_phase + 1'b1;
    end
  end

  // Reference fill, counting crossing starts since the last lock or relock up to ten
  reg ref_restart;
  reg [3:0] ref_fill;

  always @(posedge clk) begin
    if (in_reset) begin
      ref_restart <= 1'b0;
      ref_fill    <= 4'd0;
    end else begin
      ref_restart <= lock || relock;
      if (ref_locked && (ref_phase == 4'd1)) begin
        ref_fill <= ref_restart ? 4'd1 : (ref_fill == 4'd10) ? ref_fill : ref_fill + 4'd1;
      end
    end
  end

  // Follow one tagged crossing from its strobe to its output slot, and one tagged lock
  // or relock through the slots it flushes. Each follower counts the cycle within the
  // crossing and the crossings since its strobe, cancelled by a later relock.
  reg tag_active;
  reg [3:0] tag_cycle;
  reg [3:0] tag_crossings;
  reg flush_active;
  reg [3:0] flush_cycle;
  reg [3:0] flush_crossings;
  wire tag_slot = tag_active && (tag_cycle == 4'd0) && (tag_crossings == 4'd10);
  wire flush_slot = flush_active && (flush_cycle == 4'd0) && (flush_crossings != 4'd0);

  always @(posedge clk) begin
    if (in_reset) begin
      tag_active    <= 1'b0;
      tag_cycle     <= 4'd0;
      tag_crossings <= 4'd0;
    end else if (!tag_active && tag_crossing && (lock || relock || normal)) begin
      tag_active    <= 1'b1;
      tag_cycle     <= 4'd1;
      tag_crossings <= 4'd0;
    end else if (tag_active && (relock || tag_slot)) begin
      tag_active <= 1'b0;
    end else if (tag_active) begin
      tag_cycle <= (tag_cycle == CYCLES - 1) ? 4'd0 : tag_cycle + 4'd1;
      if (tag_cycle == CYCLES - 1) begin
        tag_crossings <= tag_crossings + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_reset) begin
      flush_active    <= 1'b0;
      flush_cycle     <= 4'd0;
      flush_crossings <= 4'd0;
    end else if (!flush_active && tag_relock && (lock || relock)) begin
      flush_active    <= 1'b1;
      flush_cycle     <= 4'd1;
      flush_crossings <= 4'd0;
    end else if (flush_active && (relock || (flush_slot && (flush_crossings == 4'd10)))) begin
      flush_active <= 1'b0;
    end else if (flush_active) begin
      flush_cycle <= (flush_cycle == CYCLES - 1) ? 4'd0 : flush_cycle + 4'd1;
      if (flush_cycle == CYCLES - 1) begin
        flush_crossings <= flush_crossings + 4'd1;
      end
    end
  end

  // Slot decode of the reference: the words of the cycle after phase 13, which carry the
  // crossing started ten crossings before. That crossing is valid when the fill was full.
  reg ref_slot;
  reg ref_slot_valid;
  reg [`AA_OUT_W-1:0] last_data;

  always @(posedge clk) begin
    ref_slot       <= !in_reset && ref_locked && (ref_phase == CYCLES - 1);
    ref_slot_valid <= (ref_fill == 4'd10);
    last_data      <= m_data;
  end

  always @(*) begin
    if (!in_reset) begin
      // Phase follows the strobes as the specification examines them, and new words
      // appear exactly in the cycle after phase 13
      assert (phase == ref_phase);
      assert (m_valid == ref_slot);

      // Words change only when new ones are flagged, and stay zero until the lock
      if (!m_valid) begin
        assert (m_data == last_data);
      end
      if (!ref_locked) begin
        assert (m_data == {`AA_OUT_W{1'b0}});
      end

      // A slot is sent valid exactly when its crossing started after the last lock or
      // relock, and otherwise carries four zero words
      if (m_valid) begin
        assert (m_data[`AA_HDR_VALID] == ref_slot_valid);
        if (!ref_slot_valid) begin
          assert (m_data == {`AA_OUT_W{1'b0}});
        end
      end

      // A crossing leaves exactly 140 cycles after its strobe, and is sent
      if (tag_slot) begin
        assert (m_valid);
        assert (m_data[`AA_HDR_VALID]);
      end

      // The nine slots after a lock or relock are zero words, the tenth is sent
      if (flush_slot && (flush_crossings < 4'd10)) begin
        assert (m_valid);
        assert (m_data == {`AA_OUT_W{1'b0}});
      end
      if (flush_slot && (flush_crossings == 4'd10)) begin
        assert (m_valid);
        assert (m_data[`AA_HDR_VALID]);
      end

      // Lemmas that tie the followers to the reference phase and fill
      assert (fill_done == (ref_fill == 4'd10));
      if (tag_active) begin
        assert (ref_locked && (ref_phase == tag_cycle) && (tag_crossings <= 4'd10));
        assert ((tag_crossings == 4'd0) || (ref_fill >= tag_crossings) ||
                (ref_fill == 4'd10));
      end
      if (flush_active) begin
        assert (ref_locked && (ref_phase == flush_cycle) && (flush_crossings <= 4'd10));
        if ((flush_crossings != 4'd0) || (flush_cycle >= 4'd2)) begin
          assert (ref_fill == flush_crossings + ((flush_cycle >= 4'd2) ? 4'd1 : 4'd0));
        end
      end
    end
  end

endmodule
