// MAC array testbench
`include "aa_defines.vh"

// Ring slots and helper arguments are ints of which only the low bits index
/* verilator lint_off UNUSEDSIGNAL */

module tb_mac;

  import "DPI-C" function void mac_ref_network(
    input int features[24],
    input int w1[768],
    input int b1[32],
    input int m1[32],
    input int s1[32],
    input int w2[512],
    input int b2[16],
    input int m2[16],
    input int s2[16],
    input int wh[64],
    input int bh[4],
    input int mh[4],
    input int sh[4],
    output int a1[32],
    output int a2[16],
    output int head[4],
    output int sat[6],
    output int tie[4]
  );

  localparam int CROSSINGS = 600;
  localparam int RING = 16;
  localparam int CYCLES = `AA_CYCLES;
  localparam int CLUSTERS = `AA_NUM_CLUS;
  localparam int STRIDE = `AA_CLUS_STRIDE;
  localparam int FEATS = `AA_NUM_FEAT;
  localparam int L1_N = `AA_L1_N;
  localparam int L2_N = `AA_L2_N;
  localparam int HEAD_N = `AA_HEAD_N;
  localparam int W1_N = `AA_L1_N * `AA_L1_IN;
  localparam int W2_N = `AA_L2_N * `AA_L2_IN;
  localparam int WH_N = `AA_HEAD_N * `AA_HEAD_IN;
  localparam int ACT_W = `AA_ACT_W;

  // First cycles of the input windows and of the results
  localparam int FEAT_FIRST = `AA_T_FEAT + 1;
  localparam int L1_OUT_FIRST = `AA_T_L1 + 1;
  localparam int A2_FIRST = `AA_T_HEAD;
  localparam int L23_OUT_FIRST = `AA_T_L23 + 1;
  localparam int POS_OUT_FIRST = `AA_T_L23_POS + 1;
  localparam int CYCLE_LIMIT = CROSSINGS * CYCLES + POS_OUT_FIRST + 3 * CYCLES;

  // Phase jump in mid-run, as a relock would cause
  localparam int JUMP_CYCLE = (CROSSINGS / 2) * CYCLES + 20;
  localparam int JUMP_SKIP = 5;

  // Each reset tree pulses alone in mid-traffic, then all three together
  localparam int RESET_FIRST = 100 * CYCLES + 3;
  localparam int RESET_SPACING = 50 * CYCLES + 5;
  localparam int RESET_PULSES = 4;
  localparam int RESET_CYCLES = 3;

  // Crossing kinds
  localparam int KIND_GARBAGE = 0;
  localparam int KIND_TUNED = 1;
  localparam int KIND_WILD = 2;
  localparam int KIND_MAX = 3;
  localparam int KIND_ZERO = 4;
  localparam int KIND_EDGE = 5;
  localparam int KIND_CLIP = 6;
  localparam int KINDS = 7;

  // Head outputs, sat indices and rounding ties returned by the reference
  localparam int CORR = `AA_HEAD_CORR;
  localparam int QUAL = `AA_HEAD_QUAL;
  localparam int DU = `AA_HEAD_DU;
  localparam int DV = `AA_HEAD_DV;
  localparam int SAT_L1 = 0;
  localparam int SAT_L2 = 1;
  localparam int SAT_CORR = 2 + CORR;
  localparam int SAT_QUAL = 2 + QUAL;
  localparam int SAT_DU = 2 + DU;
  localparam int SAT_DV = 2 + DV;
  localparam int TIE_DOWN = 1;
  localparam int TIE_UP = 2;
  localparam int POS_MAX = 511;
  localparam int POS_MIN = -512;

  logic clk;
  logic [2:0] rst_tree;
  logic l1_upset;
  logic l23_upset;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic [`AA_PHASE_W-1:0] phase;
  logic [CLUSTERS*`AA_FEATS_W-1:0] feat_x;
  logic [CLUSTERS-1:0] feat_valid;
  logic [CLUSTERS-1:0] feat_sat;
  logic [`AA_L1W_W-1:0] l1_weight;
  logic [`AA_L1_N*`AA_BIAS_W-1:0] l1_bias;
  logic [`AA_L1_N*`AA_MULT_W-1:0] l1_mult;
  logic [`AA_L1_N*`AA_SHIFT_W-1:0] l1_shift;
  logic [`AA_L2W_W-1:0] l2_weight;
  logic [`AA_L2_N*`AA_BIAS_W-1:0] l2_bias;
  logic [`AA_L2_N*`AA_MULT_W-1:0] l2_mult;
  logic [`AA_L2_N*`AA_SHIFT_W-1:0] l2_shift;
  logic [`AA_HW_W-1:0] head_weight;
  logic [`AA_HEAD_N*`AA_BIAS_W-1:0] head_bias;
  logic [`AA_HEAD_N*`AA_MULT_W-1:0] head_mult;
  logic [`AA_HEAD_N*`AA_SHIFT_W-1:0] head_shift;
  logic [`AA_L1_ACTS_W-1:0] l1_act;
  logic l1_valid;
  logic [`AA_FLAG_W-1:0] l1_flags;
  logic [`AA_CORR_W-1:0] l23_corr;
  logic [`AA_QUAL_W-1:0] l23_quality;
  logic l23_valid;
  logic [`AA_FLAG_W-1:0] l23_flags;
  logic [`AA_POS_W-1:0] l23_du;
  logic [`AA_POS_W-1:0] l23_dv;
  logic l23_pos_clip;

  aa_l1 u_l1 (
      .clk       (clk),
      .rst_tree  (rst_tree),
      .phase     (phase),
      .feat_x    (feat_x),
      .feat_valid(feat_valid),
      .feat_sat  (feat_sat),
      .l1_weight (l1_weight),
      .l1_bias   (l1_bias),
      .l1_mult   (l1_mult),
      .l1_shift  (l1_shift),
      .l1_act    (l1_act),
      .l1_valid  (l1_valid),
      .l1_flags  (l1_flags),
      .upset     (l1_upset)
  );

  aa_l23 u_l23 (
      .clk         (clk),
      .rst_tree    (rst_tree),
      .phase       (phase),
      .l1_act      (l1_act),
      .l1_valid    (l1_valid),
      .l1_flags    (l1_flags),
      .l2_weight   (l2_weight),
      .l2_bias     (l2_bias),
      .l2_mult     (l2_mult),
      .l2_shift    (l2_shift),
      .head_weight (head_weight),
      .head_bias   (head_bias),
      .head_mult   (head_mult),
      .head_shift  (head_shift),
      .l23_corr    (l23_corr),
      .l23_quality (l23_quality),
      .l23_valid   (l23_valid),
      .l23_flags   (l23_flags),
      .l23_du      (l23_du),
      .l23_dv      (l23_dv),
      .l23_pos_clip(l23_pos_clip),
      .upset       (l23_upset)
  );

  // Stimulus of the crossings in flight
  int kind_mem[RING];
  int number_mem[RING];
  int feat_mem[RING][CLUSTERS][FEATS];
  bit valid_mem[RING][CLUSTERS];
  bit fsat_mem[RING][CLUSTERS];
  int w1_mem[RING][W1_N];
  int b1_mem[RING][L1_N];
  int m1_mem[RING][L1_N];
  int s1_mem[RING][L1_N];
  int w2_mem[RING][W2_N];
  int b2_mem[RING][L2_N];
  int m2_mem[RING][L2_N];
  int s2_mem[RING][L2_N];
  int wh_mem[RING][WH_N];
  int bh_mem[RING][HEAD_N];
  int mh_mem[RING][HEAD_N];
  int sh_mem[RING][HEAD_N];

  // Expected results from the reference
  int a1_exp[RING][CLUSTERS][L1_N];
  int a2_exp[RING][CLUSTERS][L2_N];
  int head_exp[RING][CLUSTERS][HEAD_N];
  bit [`AA_FLAG_W-1:0] l1_flags_exp[RING][CLUSTERS];
  bit [`AA_FLAG_W-1:0] l23_flags_exp[RING][CLUSTERS];
  bit pos_clip_exp[RING][CLUSTERS];

  // Reference call buffers
  int ref_features[FEATS];
  int ref_w1[W1_N];
  int ref_b1[L1_N];
  int ref_m1[L1_N];
  int ref_s1[L1_N];
  int ref_w2[W2_N];
  int ref_b2[L2_N];
  int ref_m2[L2_N];
  int ref_s2[L2_N];
  int ref_wh[WH_N];
  int ref_bh[HEAD_N];
  int ref_mh[HEAD_N];
  int ref_sh[HEAD_N];
  int ref_a1[L1_N];
  int ref_a2[L2_N];
  int ref_head[HEAD_N];
  int ref_sat[6];
  int ref_tie[HEAD_N];

  // Progress and coverage
  int cycle;
  int errors = 0;
  int kind_count[KINDS];
  int l1_checks = 0;
  int a2_checks = 0;
  int head_checks = 0;
  int pos_checks = 0;
  int cover_l1_clip = 0;
  int cover_l2_clip = 0;
  int cover_l1_clean = 0;
  int cover_l2_clean = 0;
  int cover_head_clean = 0;
  int cover_corr_high = 0;
  int cover_corr_low = 0;
  int cover_corr_top = 0;
  int cover_corr_bottom = 0;
  int cover_qual_high = 0;
  int cover_qual_low = 0;
  int cover_empty = 0;
  int cover_active = 0;
  int cover_tie = 0;
  int cover_pos_high[HEAD_N];
  int cover_pos_low[HEAD_N];
  int cover_pos_top = 0;
  int cover_pos_bottom = 0;
  int cover_pos_tie[HEAD_N];
  int cover_pos_tie_up = 0;
  int cover_pos_tie_down = 0;
  int cover_pos_clip_valid = 0;
  int cover_pos_clip_empty = 0;
  int cover_pos_clean = 0;
  int jump_dropped = 0;
  bit checked_mem[RING];

  function automatic int signed_random(int low, int high);
    return low + int'($urandom_range(high - low, 0));
  endfunction

  function automatic int pick_kind(int number);
    int roll;
    if (number < KINDS) return number;
    roll = int'($urandom_range(99, 0));
    if (roll < 10) return KIND_GARBAGE;
    if (roll < 45) return KIND_TUNED;
    if (roll < 60) return KIND_WILD;
    if (roll < 68) return KIND_MAX;
    if (roll < 73) return KIND_ZERO;
    if (roll < 88) return KIND_EDGE;
    return KIND_CLIP;
  endfunction

  // Pick a head constant set that lands on or next to a clamp edge
  task automatic edge_head(input int slot, input int output_index, input int high, input int low);
    int choice;
    choice = int'($urandom_range(7, 0));
    mh_mem[slot][output_index] = 1;
    sh_mem[slot][output_index] = 0;
    case (choice)
      0: bh_mem[slot][output_index] = high;
      1: bh_mem[slot][output_index] = low;
      2: begin
        bh_mem[slot][output_index] = (high + 1) / 2;
        mh_mem[slot][output_index] = 2;
      end
      3: begin
        bh_mem[slot][output_index] = low / 2 - 1;
        mh_mem[slot][output_index] = 2;
      end
      4: begin
        bh_mem[slot][output_index] = 32767;
        mh_mem[slot][output_index] = 4095;
      end
      5: begin
        bh_mem[slot][output_index] = -32768;
        mh_mem[slot][output_index] = 4095;
      end
      default: begin
        // Odd bias at shift 1 lands exactly on a rounding tie
        bh_mem[slot][output_index] = 2 * signed_random(-1000, 1000) + 1;
        sh_mem[slot][output_index] = 1;
      end
    endcase
  endtask

  // Draw the stimulus of one crossing and its expected results
  task automatic make_crossing(input int number);
    int slot;
    int kind;
    int sign1;
    int sign2;
    int low_shift;
    int high_shift;
    bit mixed_signs;
    int shift_base1;
    int shift_base2;
    slot = number % RING;
    kind = pick_kind(number);
    kind_mem[slot] = kind;
    checked_mem[slot] = (kind != KIND_GARBAGE);
    number_mem[slot] = number;
    kind_count[kind]++;
    sign1 = ($urandom_range(1, 0) == 1) ? 127 : -127;
    sign2 = ($urandom_range(1, 0) == 1) ? 127 : -127;

    // Every other bound crossing draws the sign of each weight on its own
    mixed_signs = (number % 2) == 1;

    // Tuned crossings scale each hidden layer so that some clusters clip and some do not
    shift_base1 = signed_random(18, 23);
    shift_base2 = signed_random(17, 23);

    // Features, slot valid and feature saturation
    for (int c = 0; c < CLUSTERS; c++) begin
      valid_mem[slot][c] = (kind == KIND_MAX) || ($urandom_range(9, 0) != 0);
      fsat_mem[slot][c]  = ($urandom_range(3, 0) == 0);
      for (int i = 0; i < FEATS; i++) begin
        if (!valid_mem[slot][c]) feat_mem[slot][c][i] = 0;
        else if (kind == KIND_MAX && c == 0) feat_mem[slot][c][i] = 511;
        else if (kind == KIND_MAX && c == 1) feat_mem[slot][c][i] = -512;
        else if (kind == KIND_MAX) feat_mem[slot][c][i] = (i % 2 == 0) ? 511 : -512;
        else feat_mem[slot][c][i] = signed_random(-512, 511);
      end
    end

    // Weights
    for (int k = 0; k < W1_N; k++) begin
      case (kind)
        KIND_MAX:  w1_mem[slot][k] = (mixed_signs && $urandom_range(1, 0) == 1) ? -sign1 : sign1;
        KIND_ZERO: w1_mem[slot][k] = 0;
        default:   w1_mem[slot][k] = signed_random(-127, 127);
      endcase
    end
    for (int k = 0; k < W2_N; k++) begin
      case (kind)
        KIND_MAX:  w2_mem[slot][k] = (mixed_signs && $urandom_range(1, 0) == 1) ? -sign2 : sign2;
        KIND_ZERO: w2_mem[slot][k] = 0;
        default:   w2_mem[slot][k] = signed_random(-127, 127);
      endcase
    end
    for (int k = 0; k < WH_N; k++) begin
      case (kind)
        // Rows of z and q keep one sign each, du and dv draw theirs on mixed crossings
        KIND_MAX: begin
          if (k / `AA_HEAD_IN >= DU && mixed_signs && $urandom_range(1, 0) == 1) begin
            wh_mem[slot][k] = -127;
          end else begin
            wh_mem[slot][k] = ((k / `AA_HEAD_IN) % 2 == 0) ? 127 : -127;
          end
        end
        KIND_ZERO, KIND_EDGE: wh_mem[slot][k] = 0;
        default: wh_mem[slot][k] = signed_random(-127, 127);
      endcase
    end

    // Biases, multipliers and shifts of the hidden layers
    for (int j = 0; j < L1_N; j++) begin
      b1_mem[slot][j] = signed_random(-32768, 32767);
      m1_mem[slot][j] = signed_random(0, 4095);
      s1_mem[slot][j] = signed_random(0, 31);
      case (kind)
        KIND_TUNED, KIND_EDGE: begin
          m1_mem[slot][j] = signed_random(1, 4095);
          s1_mem[slot][j] = shift_base1 + signed_random(0, 1);
        end
        KIND_MAX: begin
          b1_mem[slot][j] = (sign1 > 0) ? 32767 : -32768;
          m1_mem[slot][j] = 4095;
          s1_mem[slot][j] = ($urandom_range(1, 0) == 1) ? 0 : 31;
        end
        KIND_CLIP: begin
          m1_mem[slot][j] = signed_random(2048, 4095);
          s1_mem[slot][j] = signed_random(0, 12);
        end
        default: ;
      endcase
    end
    for (int j = 0; j < L2_N; j++) begin
      b2_mem[slot][j] = signed_random(-32768, 32767);
      m2_mem[slot][j] = signed_random(0, 4095);
      s2_mem[slot][j] = signed_random(0, 31);
      case (kind)
        KIND_TUNED, KIND_EDGE: begin
          m2_mem[slot][j] = signed_random(1, 4095);
          s2_mem[slot][j] = shift_base2 + signed_random(0, 1);
        end
        KIND_MAX: begin
          b2_mem[slot][j] = (sign2 > 0) ? 32767 : -32768;
          m2_mem[slot][j] = 4095;
          s2_mem[slot][j] = ($urandom_range(1, 0) == 1) ? 0 : 31;
        end
        KIND_CLIP: begin
          m2_mem[slot][j] = signed_random(2048, 4095);
          s2_mem[slot][j] = signed_random(0, 12);
        end
        default: ;
      endcase
    end

    // Head constants
    low_shift  = (kind == KIND_CLIP) ? 0 : 10;
    high_shift = (kind == KIND_CLIP) ? 6 : 16;
    for (int o = 0; o < HEAD_N; o++) begin
      bh_mem[slot][o] = signed_random(-32768, 32767);
      mh_mem[slot][o] = signed_random(1, 4095);
      sh_mem[slot][o] = signed_random(low_shift, high_shift) + ((o != CORR) ? 6 : 0);
      if (kind == KIND_WILD || kind == KIND_ZERO) begin
        mh_mem[slot][o] = signed_random(0, 4095);
        sh_mem[slot][o] = signed_random(0, 31);
      end
      if (kind == KIND_MAX) begin
        bh_mem[slot][o] = (o % 2 == 0) ? 32767 : -32768;
        mh_mem[slot][o] = 4095;
        sh_mem[slot][o] = signed_random(0, 3);
      end
    end
    if (kind == KIND_EDGE) begin
      edge_head(slot, 0, 32767, -32768);
      edge_head(slot, 1, 511, -512);
      edge_head(slot, DU, POS_MAX, POS_MIN);
      edge_head(slot, DV, POS_MAX, POS_MIN);
    end

    // Garbage crossings are never compared
    if (kind != KIND_GARBAGE) begin
      for (int k = 0; k < W1_N; k++) ref_w1[k] = w1_mem[slot][k];
      for (int k = 0; k < W2_N; k++) ref_w2[k] = w2_mem[slot][k];
      for (int k = 0; k < WH_N; k++) ref_wh[k] = wh_mem[slot][k];
      for (int j = 0; j < L1_N; j++) begin
        ref_b1[j] = b1_mem[slot][j];
        ref_m1[j] = m1_mem[slot][j];
        ref_s1[j] = s1_mem[slot][j];
      end
      for (int j = 0; j < L2_N; j++) begin
        ref_b2[j] = b2_mem[slot][j];
        ref_m2[j] = m2_mem[slot][j];
        ref_s2[j] = s2_mem[slot][j];
      end
      for (int o = 0; o < HEAD_N; o++) begin
        ref_bh[o] = bh_mem[slot][o];
        ref_mh[o] = mh_mem[slot][o];
        ref_sh[o] = sh_mem[slot][o];
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        bit [`AA_FLAG_W-1:0] flags;
        for (int i = 0; i < FEATS; i++) ref_features[i] = feat_mem[slot][c][i];
        mac_ref_network(ref_features, ref_w1, ref_b1, ref_m1, ref_s1, ref_w2, ref_b2, ref_m2,
                        ref_s2, ref_wh, ref_bh, ref_mh, ref_sh, ref_a1, ref_a2, ref_head, ref_sat,
                        ref_tie);
        for (int j = 0; j < L1_N; j++) a1_exp[slot][c][j] = ref_a1[j];
        for (int j = 0; j < L2_N; j++) a2_exp[slot][c][j] = ref_a2[j];
        for (int o = 0; o < HEAD_N; o++) head_exp[slot][c][o] = ref_head[o];

        flags = '0;
        flags[`AA_FLAG_FEAT_SAT] = fsat_mem[slot][c];
        flags[`AA_FLAG_L1_SAT] = ref_sat[SAT_L1] != 0;
        l1_flags_exp[slot][c] = valid_mem[slot][c] ? flags : '0;
        flags[`AA_FLAG_L2_SAT] = ref_sat[SAT_L2] != 0;
        flags[`AA_FLAG_EXP_CLAMP] = ref_sat[SAT_CORR] != 0;
        flags[`AA_FLAG_HEAD_SAT] = ref_sat[SAT_QUAL] != 0;
        l23_flags_exp[slot][c] = valid_mem[slot][c] ? flags : '0;
        pos_clip_exp[slot][c] = valid_mem[slot][c] && (ref_sat[SAT_DU] != 0 || ref_sat[SAT_DV] != 0);

        // Record what the crossing exercises
        if (!valid_mem[slot][c]) cover_empty++;
        if (ref_sat[SAT_L1] != 0) cover_l1_clip++;
        if (ref_sat[SAT_L2] != 0) cover_l2_clip++;
        if (valid_mem[slot][c] && ref_sat[SAT_L1] == 0) cover_l1_clean++;
        if (valid_mem[slot][c] && ref_sat[SAT_L2] == 0) cover_l2_clean++;
        if (valid_mem[slot][c] && ref_sat[SAT_CORR] == 0 && ref_sat[SAT_QUAL] == 0)
          cover_head_clean++;
        if (ref_sat[SAT_CORR] != 0 && ref_head[0] == 32767) cover_corr_high++;
        if (ref_sat[SAT_CORR] != 0 && ref_head[0] == -32768) cover_corr_low++;
        if (ref_sat[SAT_CORR] == 0 && ref_head[0] == 32767) cover_corr_top++;
        if (ref_sat[SAT_CORR] == 0 && ref_head[0] == -32768) cover_corr_bottom++;
        if (ref_sat[SAT_QUAL] != 0 && ref_head[1] == 511) cover_qual_high++;
        if (ref_sat[SAT_QUAL] != 0 && ref_head[1] == -512) cover_qual_low++;
        if (kind == KIND_EDGE && sh_mem[slot][0] == 1) cover_tie++;
        for (int j = 0; j < L2_N; j++) if (ref_a2[j] != 0 && ref_a2[j] != 511) cover_active++;
        for (int o = DU; o <= DV; o++) begin
          if (ref_sat[2+o] != 0 && ref_head[o] == POS_MAX) cover_pos_high[o]++;
          if (ref_sat[2+o] != 0 && ref_head[o] == POS_MIN) cover_pos_low[o]++;
          if (ref_sat[2+o] == 0 && ref_head[o] == POS_MAX) cover_pos_top++;
          if (ref_sat[2+o] == 0 && ref_head[o] == POS_MIN) cover_pos_bottom++;
          if (ref_tie[o] != 0) cover_pos_tie[o]++;
          if (ref_tie[o] == TIE_UP) cover_pos_tie_up++;
          if (ref_tie[o] == TIE_DOWN) cover_pos_tie_down++;
        end
        if (ref_sat[SAT_DU] != 0 || ref_sat[SAT_DV] != 0) begin
          if (valid_mem[slot][c]) cover_pos_clip_valid++;
          else cover_pos_clip_empty++;
        end else if (valid_mem[slot][c]) begin
          cover_pos_clean++;
        end
      end
    end
  endtask

  // Crossing whose window holds the given cycle, or -1
  function automatic int live_crossing(int at_cycle, int first);
    int number;
    if (at_cycle < first) return -1;
    number = (at_cycle - first) / CYCLES;
    if (number >= CROSSINGS) return -1;
    if (number_mem[number%RING] != number) return -1;
    if (kind_mem[number%RING] == KIND_GARBAGE) return -1;
    return number;
  endfunction

  // Crossing whose results are held in the given cycle and are compared, or -1
  function automatic int checked_crossing(int at_cycle, int first);
    int number;
    number = live_crossing(at_cycle, first);
    if (number < 0 || !checked_mem[number%RING]) return -1;
    if ((at_cycle - first) % CYCLES >= STRIDE) return -1;
    return number;
  endfunction

  // Drop the crossings that a phase jump cuts short
  task automatic jump_phase();
    for (int slot = 0; slot < RING; slot++) begin
      if (checked_mem[slot] && number_mem[slot] * CYCLES + POS_OUT_FIRST + 3 * STRIDE > cycle) begin
        checked_mem[slot] = 1'b0;
        jump_dropped++;
      end
    end
    $display("mac: phase jumps by %0d cycles after cycle %0d, %0d crossings in flight not compared",
             JUMP_SKIP + 1, cycle, jump_dropped);
  endtask

  function automatic logic [7:0] garbage_byte();
    return 8'($urandom);
  endfunction

  // Drive every bus for the next cycle, garbage outside live windows
  task automatic drive_buses(input int next_cycle);
    int number;
    int slot;

    number = live_crossing(next_cycle, FEAT_FIRST);
    slot   = (number < 0) ? 0 : number % RING;
    for (int c = 0; c < CLUSTERS; c++) begin
      feat_valid[c] <= (number < 0) ? 1'($urandom) : valid_mem[slot][c];
      feat_sat[c]   <= (number < 0) ? 1'($urandom) : fsat_mem[slot][c];
      for (int i = 0; i < FEATS; i++) begin
        feat_x[(c*FEATS+i)*ACT_W+:ACT_W] <= (number < 0) ? 10'($urandom) :
                                                            10'(feat_mem[slot][c][i]);
      end
    end

    number = live_crossing(next_cycle, `AA_WIN_L1);
    slot   = (number < 0) ? 0 : number % RING;
    for (int k = 0; k < W1_N; k++) begin
      l1_weight[k*8+:8] <= (number < 0) ? garbage_byte() : 8'(w1_mem[slot][k]);
    end
    for (int j = 0; j < L1_N; j++) begin
      l1_bias[j*16+:16] <= (number < 0) ? 16'($urandom) : 16'(b1_mem[slot][j]);
    end

    number = live_crossing(next_cycle, `AA_WIN_L1_REQ);
    slot   = (number < 0) ? 0 : number % RING;
    for (int j = 0; j < L1_N; j++) begin
      l1_mult[j*12+:12] <= (number < 0) ? 12'($urandom) : 12'(m1_mem[slot][j]);
      l1_shift[j*5+:5]  <= (number < 0) ? 5'($urandom) : 5'(s1_mem[slot][j]);
    end

    number = live_crossing(next_cycle, `AA_WIN_L2);
    slot   = (number < 0) ? 0 : number % RING;
    for (int k = 0; k < W2_N; k++) begin
      l2_weight[k*8+:8] <= (number < 0) ? garbage_byte() : 8'(w2_mem[slot][k]);
    end
    for (int j = 0; j < L2_N; j++) begin
      l2_bias[j*16+:16] <= (number < 0) ? 16'($urandom) : 16'(b2_mem[slot][j]);
    end

    number = live_crossing(next_cycle, `AA_WIN_L2_REQ);
    slot   = (number < 0) ? 0 : number % RING;
    for (int j = 0; j < L2_N; j++) begin
      l2_mult[j*12+:12] <= (number < 0) ? 12'($urandom) : 12'(m2_mem[slot][j]);
      l2_shift[j*5+:5]  <= (number < 0) ? 5'($urandom) : 5'(s2_mem[slot][j]);
    end

    number = live_crossing(next_cycle, `AA_WIN_HEAD);
    slot   = (number < 0) ? 0 : number % RING;
    for (int k = 0; k < WH_N; k++) begin
      head_weight[k*8+:8] <= (number < 0) ? garbage_byte() : 8'(wh_mem[slot][k]);
    end
    for (int o = 0; o < HEAD_N; o++) begin
      head_bias[o*16+:16] <= (number < 0) ? 16'($urandom) : 16'(bh_mem[slot][o]);
    end

    number = live_crossing(next_cycle, `AA_WIN_HEAD_REQ);
    slot   = (number < 0) ? 0 : number % RING;
    for (int o = 0; o < HEAD_N; o++) begin
      head_mult[o*12+:12] <= (number < 0) ? 12'($urandom) : 12'(mh_mem[slot][o]);
      head_shift[o*5+:5]  <= (number < 0) ? 5'($urandom) : 5'(sh_mem[slot][o]);
    end
  endtask

  task automatic report_error(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "FAIL mac: too many mismatches");
  endtask

  // Compare the results held in the current cycle
  task automatic check_outputs();
    int number;
    int slot;
    for (int c = 0; c < CLUSTERS; c++) begin
      number = checked_crossing(cycle, L1_OUT_FIRST + STRIDE * c);
      if (number >= 0) begin
        slot = number % RING;
        l1_checks++;
        if (l1_valid !== valid_mem[slot][c] || l1_flags !== l1_flags_exp[slot][c]) begin
          report_error($sformatf(
                       "crossing %0d cluster %0d layer one valid %b flags %b, expected %b %b",
                       number,
                       c,
                       l1_valid,
                       l1_flags,
                       valid_mem[slot][c],
                       l1_flags_exp[slot][c]
                       ));
        end
        for (int j = 0; j < L1_N; j++) begin
          if (int'(l1_act[j*ACT_W+:ACT_W]) != a1_exp[slot][c][j]) begin
            report_error($sformatf(
                         "crossing %0d cluster %0d a1[%0d] = %0d, expected %0d",
                         number,
                         c,
                         j,
                         l1_act[j*ACT_W+:ACT_W],
                         a1_exp[slot][c][j]
                         ));
          end
        end
      end

      number = checked_crossing(cycle, A2_FIRST + STRIDE * c);
      if (number >= 0) begin
        slot = number % RING;
        a2_checks++;
        for (int j = 0; j < L2_N; j++) begin
          if (int'(u_l23.a2[j*ACT_W+:ACT_W]) != a2_exp[slot][c][j]) begin
            report_error($sformatf(
                         "crossing %0d cluster %0d a2[%0d] = %0d, expected %0d",
                         number,
                         c,
                         j,
                         u_l23.a2[j*ACT_W+:ACT_W],
                         a2_exp[slot][c][j]
                         ));
          end
        end
      end

      number = checked_crossing(cycle, L23_OUT_FIRST + STRIDE * c);
      if (number >= 0) begin
        slot = number % RING;
        head_checks++;
        if (int'($signed(
                l23_corr
            )) != head_exp[slot][c][0] || int'($signed(
                l23_quality
            )) != head_exp[slot][c][1] || l23_valid !== valid_mem[slot][c] ||
                l23_flags !== l23_flags_exp[slot][c]) begin
          report_error($sformatf(
                       "crossing %0d cluster %0d z %0d q %0d valid %b flags %b, expected %0d %0d %b %b",
                       number,
                       c,
                       $signed(
                           l23_corr
                       ),
                       $signed(
                           l23_quality
                       ),
                       l23_valid,
                       l23_flags,
                       head_exp[slot][c][0],
                       head_exp[slot][c][1],
                       valid_mem[slot][c],
                       l23_flags_exp[slot][c]
                       ));
        end
      end

      number = checked_crossing(cycle, POS_OUT_FIRST + STRIDE * c);
      if (number >= 0) begin
        slot = number % RING;
        pos_checks++;
        if (int'($signed(
                l23_du
            )) != head_exp[slot][c][DU] || int'($signed(
                l23_dv
            )) != head_exp[slot][c][DV] || l23_pos_clip !== pos_clip_exp[slot][c]) begin
          report_error($sformatf(
                       "crossing %0d cluster %0d du %0d dv %0d clip %b, expected %0d %0d %b",
                       number,
                       c,
                       $signed(
                           l23_du
                       ),
                       $signed(
                           l23_dv
                       ),
                       l23_pos_clip,
                       head_exp[slot][c][DU],
                       head_exp[slot][c][DV],
                       pos_clip_exp[slot][c]
                       ));
        end
      end
    end
  endtask

  // Reset all trees at power-up, then pulse them in mid-traffic. One tree alone resets one copy
  // of each select register, which the other two outvote, so the data path must ignore it and
  // only the upset outputs may rise. Tree 0 also resets the copy comparisons, so only the pulses
  // of trees 1 and 2 must raise an upset. All three trees clear the selects, so the crossings in
  // flight are dropped as at a phase jump.
  int reset_pulses = 0;
  int reset_dropped = 0;
  int upset_window = 0;
  int l1_upset_cycles = 0;
  int l23_upset_cycles = 0;
  int single_pulses_l1_seen = 0;
  int single_pulses_l23_seen = 0;
  bit pulse_l1_seen;
  bit pulse_l23_seen;
  bit pulse_compared;

  task automatic drop_in_flight(input string reason);
    int dropped;
    dropped = 0;
    for (int slot = 0; slot < RING; slot++) begin
      if (checked_mem[slot] && number_mem[slot] * CYCLES + POS_OUT_FIRST + 3 * STRIDE > cycle) begin
        checked_mem[slot] = 1'b0;
        dropped++;
      end
    end
    reset_dropped += dropped;
    $display("mac: %s after cycle %0d, %0d crossings in flight not compared", reason, cycle,
             dropped);
  endtask

  task automatic drive_reset(input int next_cycle);
    int pulse;
    logic [2:0] trees;
    trees = (next_cycle < RESET_CYCLES) ? 3'b111 : 3'b000;
    if (next_cycle >= RESET_FIRST) begin
      pulse = (next_cycle - RESET_FIRST) / RESET_SPACING;
      if (pulse < RESET_PULSES && (next_cycle - RESET_FIRST) % RESET_SPACING < RESET_CYCLES) begin
        trees = (pulse < 3) ? 3'(1 << pulse) : 3'b111;
        if ((next_cycle - RESET_FIRST) % RESET_SPACING == 0) begin
          reset_pulses++;
          $display("mac: reset trees %b asserted for %0d cycles from cycle %0d", trees,
                   RESET_CYCLES, next_cycle);
          if (trees == 3'b111) begin
            drop_in_flight("all reset trees asserted");
          end else begin
            // Allow the disagreement through the two comparison levels after the pulse
            upset_window   = RESET_CYCLES + 4;
            pulse_l1_seen  = 1'b0;
            pulse_l23_seen = 1'b0;
            pulse_compared = !trees[0];
          end
        end
      end
    end
    rst_tree <= trees;
  endtask

  // Check that the upset outputs rise only while one copy is held in reset, and at least once
  // for each pulse of tree 1 or 2, which shows that the select copies are compared
  task automatic check_upsets();
    // Skip the cycles of the power-up reset, before whose first edge the comparisons hold
    // their power-up values
    if (cycle < RESET_CYCLES) return;
    if (l1_upset) l1_upset_cycles++;
    if (l23_upset) l23_upset_cycles++;
    if (upset_window > 0) begin
      if (l1_upset) pulse_l1_seen = 1'b1;
      if (l23_upset) pulse_l23_seen = 1'b1;
      upset_window--;
      if (upset_window == 0) begin
        if (pulse_l1_seen) single_pulses_l1_seen++;
        if (pulse_l23_seen) single_pulses_l23_seen++;
        if (pulse_compared && (!pulse_l1_seen || !pulse_l23_seen)) begin
          report_error($sformatf(
                       "one reset tree raised no upset, l1 %b l23 %b", pulse_l1_seen, pulse_l23_seen
                       ));
        end
      end
    end else if (l1_upset || l23_upset) begin
      report_error($sformatf(
                   "upset raised with the select copies in step, l1 %b l23 %b", l1_upset, l23_upset
                   ));
    end
  endtask

  // Require every directed case to have been reached
  task automatic require(input string name, input int count);
    $display("  %-34s %0d", name, count);
    if (count == 0) begin
      errors++;
      $display("ERROR: %s never reached", name);
    end
  endtask

  initial begin
    for (int slot = 0; slot < RING; slot++) begin
      number_mem[slot] = -1;
      checked_mem[slot] = 1'b0;
      kind_mem[slot] = KIND_GARBAGE;
    end
    for (int k = 0; k < KINDS; k++) kind_count[k] = 0;
    for (int o = 0; o < HEAD_N; o++) begin
      cover_pos_high[o] = 0;
      cover_pos_low[o]  = 0;
      cover_pos_tie[o]  = 0;
    end
    cycle = 0;
    rst_tree = 3'b111;
    $display("mac: %0d crossings, reference network over DPI", CROSSINGS);
  end

  always @(posedge clk) begin
    int next_cycle;
    check_outputs();
    check_upsets();
    drive_reset(cycle + 1);
    if (cycle % CYCLES == 0 && cycle / CYCLES < CROSSINGS) begin
      make_crossing(cycle / CYCLES);
      if ((cycle / CYCLES) % 100 == 0) begin
        $display("mac: crossing %0d, %0d cluster results compared so far", cycle / CYCLES,
                 head_checks / STRIDE);
      end
    end
    next_cycle = cycle + 1;
    if (cycle == JUMP_CYCLE) begin
      jump_phase();
      next_cycle = cycle + 1 + JUMP_SKIP;
    end
    phase <= `AA_PHASE_W'(next_cycle % CYCLES);
    drive_buses(next_cycle);
    cycle <= next_cycle;

    if (cycle == CYCLE_LIMIT) begin
      $display(
          "mac: crossings per kind: garbage %0d, tuned %0d, wild %0d, max %0d, zero %0d, edge %0d, clip %0d",
          kind_count[KIND_GARBAGE], kind_count[KIND_TUNED], kind_count[KIND_WILD],
          kind_count[KIND_MAX], kind_count[KIND_ZERO], kind_count[KIND_EDGE],
          kind_count[KIND_CLIP]);
      $display("mac: cases reached");
      require("layer one compares", l1_checks);
      require("layer two compares", a2_checks);
      require("head compares", head_checks);
      require("garbage crossings between live ones", kind_count[KIND_GARBAGE]);
      require("crossings dropped at the phase jump", jump_dropped);
      require("accumulator bound crossings", kind_count[KIND_MAX]);
      require("zero weight crossings", kind_count[KIND_ZERO]);
      require("empty slots", cover_empty);
      require("layer one clipping", cover_l1_clip);
      require("layer two clipping", cover_l2_clip);
      require("valid clusters without layer one clipping", cover_l1_clean);
      require("valid clusters without layer two clipping", cover_l2_clean);
      require("valid clusters without head clipping", cover_head_clean);
      require("z clipped to 32767", cover_corr_high);
      require("z clipped to -32768", cover_corr_low);
      require("z exactly 32767 unclipped", cover_corr_top);
      require("z exactly -32768 unclipped", cover_corr_bottom);
      require("q clipped to 511", cover_qual_high);
      require("q clipped to -512", cover_qual_low);
      require("rounding ties", cover_tie);
      require("position compares", pos_checks);
      require("du clipped to 511", cover_pos_high[DU]);
      require("du clipped to -512", cover_pos_low[DU]);
      require("dv clipped to 511", cover_pos_high[DV]);
      require("dv clipped to -512", cover_pos_low[DV]);
      require("du or dv exactly 511 unclipped", cover_pos_top);
      require("du or dv exactly -512 unclipped", cover_pos_bottom);
      require("du rounding ties", cover_pos_tie[DU]);
      require("dv rounding ties", cover_pos_tie[DV]);
      require("du or dv ties kept even", cover_pos_tie_down);
      require("du or dv ties rounded up", cover_pos_tie_up);
      require("position clips of valid slots", cover_pos_clip_valid);
      require("position clips of empty slots", cover_pos_clip_empty);
      require("valid clusters without position clipping", cover_pos_clean);
      require("reset tree pulses in mid-traffic", reset_pulses);
      require("single-tree pulses with a layer one upset", single_pulses_l1_seen);
      require("single-tree pulses with a layer two upset", single_pulses_l23_seen);
      require("crossings dropped at the full reset", reset_dropped);
      $display("mac: upset cycles l1 %0d, l23 %0d", l1_upset_cycles, l23_upset_cycles);
      require("layer two activations inside range", cover_active);
      if (errors != 0) $fatal(1, "FAIL mac: %0d errors", errors);
      $display("PASS mac: %0d crossings, %0d cluster results compared", CROSSINGS,
               head_checks / STRIDE);
      $finish;
    end
  end

endmodule
