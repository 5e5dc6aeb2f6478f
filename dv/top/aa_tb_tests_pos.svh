// Cluster-position head tests

localparam int POS_LOW = -512;
localparam int POS_HIGH = 511;
localparam int POS_FIELD_MAX = 63;
localparam int POS_FLAG = `AA_FLAG_POS_SAT;
localparam int POS_SWAP_SETTLE = 12;
localparam int POS_COUNTER_MAX = 'hFFFF;

// Network constants of each bank as this bench loaded them. Bias, multiplier
// and shift are entries 0, 1 and 2 of a requantization row.
int pos_w1[2][`AA_L1_N][`AA_L1_IN];
int pos_r1[2][`AA_L1_N][3];
int pos_w2[2][`AA_L2_N][`AA_L2_IN];
int pos_r2[2][`AA_L2_N][3];
int pos_wh[2][`AA_HEAD_N][`AA_HEAD_IN];
int pos_rh[2][`AA_HEAD_N][3];
int pos_eshift[2];
string pos_label[2];
bit pos_active;

// Tallies by name, and the crossings seen while the tallies run
longint pos_count[string];
bit pos_watch;
bit pos_clip_kept;
bit pos_clip_cut;
int pos_valid_of[longint];
bit pos_bank_of[longint];

typedef struct {
  longint z;
  longint q;
  longint du_raw;
  longint dv_raw;
  int du;
  int dv;
  bit du_clip;
  bit dv_clip;
  longint position_drive;
} pos_net_t;

// Arithmetic of the specification

function automatic longint pos_rhe(longint p, int shift);
  longint q;
  longint r;
  longint half;
  if (shift == 0) return p;
  q = p >>> shift;
  r = p - (q <<< shift);
  half = longint'(1) <<< (shift - 1);
  if (r > half || (r == half && q[0])) q++;
  return q;
endfunction

function automatic longint pos_sat(longint x, longint low, longint high);
  return (x < low) ? low : (x > high) ? high : x;
endfunction

function automatic int pos_field(longint value, int width, bit is_signed);
  longint masked = value & ((longint'(1) <<< width) - 1);
  if (is_signed && masked[width-1]) masked -= longint'(1) <<< width;
  return int'(masked);
endfunction

function automatic int pos_floor8(int x);
  return x >>> 3;
endfunction

function automatic int pos_field_clip(int x);
  return (x < 0) ? 0 : (x > POS_FIELD_MAX) ? POS_FIELD_MAX : x;
endfunction

// Bank constants

function automatic void pos_clear_weights();
  /*verilator no_inline_task*/
  for (int bank = 0; bank < 2; bank++) begin
    for (int j = 0; j < `AA_L1_N; j++) begin
      for (int i = 0; i < `AA_L1_IN; i++) pos_w1[bank][j][i] = 0;
      for (int k = 0; k < 3; k++) pos_r1[bank][j][k] = 0;
    end
    for (int j = 0; j < `AA_L2_N; j++) begin
      for (int i = 0; i < `AA_L2_IN; i++) pos_w2[bank][j][i] = 0;
      for (int k = 0; k < 3; k++) pos_r2[bank][j][k] = 0;
    end
    for (int o = 0; o < `AA_HEAD_N; o++) begin
      for (int i = 0; i < `AA_HEAD_IN; i++) pos_wh[bank][o][i] = 0;
      for (int k = 0; k < 3; k++) pos_rh[bank][o][k] = 0;
    end
    pos_eshift[bank] = 0;
    pos_label[bank] = "reset values";
  end
endfunction

// Field of a requantization entry at a byte offset of its row
function automatic int pos_requant_entry(int rel, longint value, output int entry);
  entry = (rel % 5) / 2;
  case (rel % 5)
    0: return pos_field(value, `AA_BIAS_W, 1);
    2: return pos_field(value, `AA_MULT_W, 0);
    4: return pos_field(value, `AA_SHIFT_W, 0);
    default: begin
      entry = -1;
      return 0;
    end
  endcase
endfunction

// Take one constant of a weight set into the copy of a bank
function automatic void pos_take(bit bank, int offset, longint value);
  int rel;
  int entry;
  int field;
  if (offset >= `AA_OFS_L1W && offset < `AA_OFS_L1W + `AA_L1_N * `AA_L1_IN) begin
    rel = offset - `AA_OFS_L1W;
    pos_w1[bank][rel/`AA_L1_IN][rel%`AA_L1_IN] = pos_field(value, `AA_WGT_W, 1);
  end else if (offset >= `AA_OFS_L1R && offset < `AA_OFS_L1R + 5 * `AA_L1_N) begin
    rel = offset - `AA_OFS_L1R;
    field = pos_requant_entry(rel, value, entry);
    if (entry >= 0) pos_r1[bank][rel/5][entry] = field;
  end else if (offset >= `AA_OFS_L2W && offset < `AA_OFS_L2W + `AA_L2_N * `AA_L2_IN) begin
    rel = offset - `AA_OFS_L2W;
    pos_w2[bank][rel/`AA_L2_IN][rel%`AA_L2_IN] = pos_field(value, `AA_WGT_W, 1);
  end else if (offset >= `AA_OFS_L2R && offset < `AA_OFS_L2R + 5 * `AA_L2_N) begin
    rel = offset - `AA_OFS_L2R;
    field = pos_requant_entry(rel, value, entry);
    if (entry >= 0) pos_r2[bank][rel/5][entry] = field;
  end else if (offset >= `AA_OFS_HW && offset < `AA_OFS_HW + `AA_HEAD_PAIR * `AA_HEAD_IN) begin
    rel = offset - `AA_OFS_HW;
    pos_wh[bank][rel/`AA_HEAD_IN][rel%`AA_HEAD_IN] = pos_field(value, `AA_WGT_W, 1);
  end else if (offset >= `AA_OFS_HR && offset < `AA_OFS_HR + 5 * `AA_HEAD_PAIR) begin
    rel = offset - `AA_OFS_HR;
    field = pos_requant_entry(rel, value, entry);
    if (entry >= 0) pos_rh[bank][rel/5][entry] = field;
  end else if (offset >= `AA_OFS_HWP && offset < `AA_OFS_HWP + `AA_HEAD_PAIR * `AA_HEAD_IN) begin
    rel = offset - `AA_OFS_HWP;
    pos_wh[bank][`AA_HEAD_PAIR+rel/`AA_HEAD_IN][rel%`AA_HEAD_IN] = pos_field(value, `AA_WGT_W, 1);
  end else if (offset >= `AA_OFS_HRP && offset < `AA_OFS_HRP + 5 * `AA_HEAD_PAIR) begin
    rel = offset - `AA_OFS_HRP;
    field = pos_requant_entry(rel, value, entry);
    if (entry >= 0) pos_rh[bank][`AA_HEAD_PAIR+rel/5][entry] = field;
  end else if (offset == `AA_OFS_ESHIFT) begin
    pos_eshift[bank] = pos_field(value, `AA_ESHIFT_W, 0);
  end
endfunction

// Take the constants of the weight set last read, within an offset range
function automatic void pos_take_set(bit bank, int first = 0, int last = `AA_OFS_END - 1);
  foreach (bank_constants[offset]) begin
    if (offset >= first && offset <= last) pos_take(bank, offset, bank_constants[offset]);
  end
endfunction

// Load a weight set through the backdoor into a bank that no crossing in
// flight reads. The unused offsets of a padded image hold no constant, so
// they are left out here.
task automatic pos_backdoor(bit bank, string name, int first = 0, int last = `AA_OFS_END - 1);
  int drop[$];
  if (!read_bank_file(bank_path(name))) return;
  foreach (bank_constants[offset]) begin
    if (offset < first || offset > last || (offset > `AA_OFS_ESHIFT && offset < `AA_OFS_HWP)) drop.push_back(offset);
  end
  foreach (drop[k]) bank_constants.delete(drop[k]);
  load_bank_backdoor(bank);
  pos_take_set(bank);
  pos_label[bank] = name;
endtask

// Load both banks before the lock and start the tallies
task automatic pos_start(string bank_a, string bank_b);
  /*verilator no_inline_task*/
  pos_clear_weights();
  pos_count.delete();
  pos_active = 1'b0;
  auto_lock = 0;
  wait (!rst && cyc > reset_fall + 2);
  #4;
  pos_backdoor(0, bank_a);
  pos_backdoor(1, bank_b);
  auto_lock = 1;
  pos_watch = 1'b1;
  wait_locked();
  $display("[%0d] position test on bank A %s and bank B %s", cyc, bank_a, bank_b);
endtask

// Swap banks and wait until no crossing reads the old bank
task automatic pos_swap();
  /*verilator no_inline_task*/
  $display("[%0d] swap from bank %s (%s) to bank %s (%s)", cyc, pos_active ? "B" : "A", pos_label[pos_active],
           pos_active ? "A" : "B", pos_label[!pos_active]);
  armed_swap();
  pos_active = !pos_active;
  pos_count["swaps"]++;
  run_crossings(POS_SWAP_SETTLE);
endtask

// Independent network

// Evaluate the network of a bank on the standardized features of a slot
function automatic pos_net_t pos_network(bit bank, bit [239:0] features);
  pos_net_t net;
  longint f[`AA_L1_IN];
  longint a1[`AA_L1_N];
  longint a2[`AA_L2_N];
  for (int i = 0; i < `AA_L1_IN; i++) f[i] = longint'(signed'(features[10*i+:10]));
  for (int j = 0; j < `AA_L1_N; j++) begin
    longint acc = pos_r1[bank][j][0];
    for (int i = 0; i < `AA_L1_IN; i++) acc += pos_w1[bank][j][i] * f[i];
    a1[j] = pos_sat(pos_rhe(acc * pos_r1[bank][j][1], pos_r1[bank][j][2]), POS_LOW, POS_HIGH);
    if (a1[j] < 0) a1[j] = 0;
  end
  for (int j = 0; j < `AA_L2_N; j++) begin
    longint acc = pos_r2[bank][j][0];
    for (int i = 0; i < `AA_L2_IN; i++) acc += pos_w2[bank][j][i] * a1[i];
    a2[j] = pos_sat(pos_rhe(acc * pos_r2[bank][j][1], pos_r2[bank][j][2]), POS_LOW, POS_HIGH);
    if (a2[j] < 0) a2[j] = 0;
  end
  net.position_drive = 0;
  for (int o = 0; o < `AA_HEAD_N; o++) begin
    longint acc = pos_rh[bank][o][0];
    longint p;
    for (int i = 0; i < `AA_HEAD_IN; i++) begin
      acc += pos_wh[bank][o][i] * a2[i];
      if (o >= `AA_HEAD_DU && pos_wh[bank][o][i] != 0 && a2[i] != 0) net.position_drive++;
    end
    p = pos_rhe(acc * pos_rh[bank][o][1], pos_rh[bank][o][2]);
    case (o)
      `AA_HEAD_CORR: net.z = pos_sat(p, -32768, 32767);
      `AA_HEAD_QUAL: net.q = pos_sat(p, POS_LOW, POS_HIGH);
      `AA_HEAD_DU: net.du_raw = p;
      default: net.dv_raw = p;
    endcase
  end
  net.du = int'(pos_sat(net.du_raw, POS_LOW, POS_HIGH));
  net.dv = int'(pos_sat(net.dv_raw, POS_LOW, POS_HIGH));
  net.du_clip = net.du_raw != longint'(net.du);
  net.dv_clip = net.dv_raw != longint'(net.dv);
  return net;
endfunction

// Tallies of every crossing the model takes

function automatic void pos_tally(string name, bit condition = 1'b1);
  if (!pos_count.exists(name)) pos_count[name] = 0;
  if (condition) pos_count[name]++;
endfunction

function automatic longint pos_get(string name);
  return pos_count.exists(name) ? pos_count[name] : 0;
endfunction

// Tally one axis (U or V) of a cluster
function automatic void pos_axis(string axis, string delta, int mean, int correction, bit clip, bit flagged);
  int sum = mean + correction;
  int field = pos_field_clip(pos_floor8(sum));
  pos_tally({delta, " at -512"}, correction == POS_LOW);
  pos_tally({delta, " at 511"}, correction == POS_HIGH);
  pos_tally({delta, " clipped low"}, clip && correction == POS_LOW);
  pos_tally({delta, " clipped high"}, clip && correction == POS_HIGH);
  pos_tally({delta, " exactly -512"}, !clip && correction == POS_LOW);
  pos_tally({delta, " exactly 511"}, !clip && correction == POS_HIGH);
  pos_tally({delta, " nonzero"}, correction != 0);
  pos_tally({axis, " clipped at 0"}, sum < 0);
  pos_tally({axis, " clipped at 63"}, pos_floor8(sum) > POS_FIELD_MAX);
  pos_tally({axis, " clipped without POS_SAT"}, (sum < 0 || pos_floor8(sum) > POS_FIELD_MAX) && !flagged);
  pos_tally({axis, " moved from the plain centroid"}, field != (mean >> 3));
  pos_tally({"carry into ", axis}, ((mean & 7) + (correction & 7)) >= 8);
  pos_tally({"carry into ", axis, " with ", delta, " < 0"}, ((mean & 7) + (correction & 7)) >= 8 && correction < 0);
  pos_tally({"carry into ", axis, " from a mean ending in 7 and ", delta, " = 1"}, (mean & 7) == 7 && correction == 1);
  pos_tally({axis, " off a coarse sum of the centroid and ", delta},
            field != pos_field_clip(pos_floor8(mean) + pos_floor8(correction)));
endfunction

// Check and tally one valid cluster of a crossing the model took
function automatic void pos_cluster(bit bank, int slot, bit [31:0] word, bit [239:0] features, int corr,
                                   int quality, int word_index, int flags);
  pos_net_t net = pos_network(bank, features);
  int ubar;
  int vbar;
  int du;
  int dv;
  int u_model;
  int v_model;
  bit pos_sat;
  bit clip;
  int u_expected;
  int v_expected;
  aa_model_slot_pos(model, slot, ubar, vbar, du, dv, u_model, v_model, pos_sat);
  clip = net.du_clip || net.dv_clip;
  u_expected = pos_field_clip(pos_floor8(ubar + net.du));
  v_expected = pos_field_clip(pos_floor8(vbar + net.dv));

  // The model against this bench's own network and position rule
  if (net.z != corr || net.q != quality) begin
    pos_tally("network differs from the model");
    tb_error($sformatf("crossing %0d slot %0d: bench network z %0d q %0d, model z %0d q %0d", crossing_index, slot,
                       net.z, net.q, corr, quality));
  end
  if (du != net.du || dv != net.dv || pos_sat !== clip || flags[POS_FLAG] !== clip) begin
    pos_tally("position outputs differ from the model");
    tb_error($sformatf("crossing %0d slot %0d: bench du %0d dv %0d (before the clip %0d %0d), model du %0d dv %0d POS_SAT %0b flag %0b",
                       crossing_index, slot, net.du, net.dv, net.du_raw, net.dv_raw, du, dv, pos_sat,
                       flags[POS_FLAG]));
  end
  if (u_model != u_expected || v_model != v_expected) begin
    pos_tally("U or V of the model differs from the rule");
    tb_error($sformatf("crossing %0d slot %0d: model U %0d V %0d, expected U %0d V %0d from ubar %0d du %0d vbar %0d dv %0d",
                       crossing_index, slot, u_model, v_model, u_expected, v_expected, ubar, net.du, vbar, net.dv));
  end
  if (word_index >= 1 && word_index <= 3) begin
    int u_word = int'(word[`AA_CW_U_LSB+:`AA_CENTROID_W]);
    int v_word = int'(word[`AA_CW_V_LSB+:`AA_CENTROID_W]);
    if (u_word != u_expected || v_word != v_expected || (clip && !word[`AA_CW_LAYER_SAT])) begin
      pos_tally("model word differs from the position rule");
      tb_error($sformatf("crossing %0d slot %0d: model word %08h has U %0d V %0d LAYER_SAT %0b, expected U %0d V %0d%s",
                         crossing_index, slot, word, u_word, v_word, word[`AA_CW_LAYER_SAT], u_expected, v_expected,
                         clip ? " with LAYER_SAT" : ""));
    end
  end

  pos_clip_kept |= clip && word_index != 0;
  pos_clip_cut |= clip && word_index == 0;
  pos_tally("LAYER_SAT in a word without a clip", word_index != 0 && word[`AA_CW_LAYER_SAT] && !clip);
  pos_tally("clusters");
  pos_tally("kept clusters", word_index != 0);
  pos_tally("cut clusters", word_index == 0);
  pos_tally("POS_SAT clusters", clip);
  pos_tally("POS_SAT kept clusters", clip && word_index != 0);
  pos_tally("POS_SAT cut clusters", clip && word_index == 0);
  pos_tally("du and dv both clipped", net.du_clip && net.dv_clip);
  pos_tally("position rows fed by nonzero activations", net.position_drive != 0);
  pos_tally("means not a multiple of 8", (ubar & 7) != 0 || (vbar & 7) != 0);
  pos_tally({pos_label[bank], ": clusters"});
  pos_tally({pos_label[bank], ": POS_SAT clusters"}, clip);
  pos_tally({pos_label[bank], ": U or V moved from the plain centroid"},
            u_expected != (ubar >> 3) || v_expected != (vbar >> 3));
  pos_axis("U", "du", ubar, net.du, net.du_clip, clip);
  pos_axis("V", "dv", vbar, net.dv, net.dv_clip, clip);
endfunction

// Tally the crossing the model took last
function automatic void pos_crossing();
  longint due = cyc + LATENCY;
  bit [127:0] words;
  bit bank;
  int valid_count = 0;
  if (!expected_words.exists(due)) return;
  words = expected_words[due];
  if (!words[`AA_HDR_VALID]) return;
  bank = words[`AA_HDR_BANK];
  pos_clip_kept = 1'b0;
  pos_clip_cut = 1'b0;
  for (int slot = 0; slot < 3; slot++) begin
    bit [239:0] features;
    int raw;
    int corr;
    int quality;
    int valid;
    int word_index;
    aa_model_slot_info(model, slot, features, raw, corr, quality, valid, word_index);
    if (valid == 0) begin
      pos_tally("empty slots");
      continue;
    end
    valid_count++;
    pos_cluster(bank, slot, words[32*word_index+:32], features, corr, quality, word_index,
                aa_model_slot_flags(model, slot));
  end
  pos_tally("crossings");
  pos_tally("crossings with three clusters", valid_count == 3);
  pos_tally("header LAYER_SAT without a clip", words[`AA_HDR_LAYER_SAT] && !pos_clip_kept && !pos_clip_cut);
  pos_tally("header LAYER_SAT from a clip in a cut cluster only",
            words[`AA_HDR_LAYER_SAT] && pos_clip_cut && !pos_clip_kept);
  if ((pos_clip_kept || pos_clip_cut) && !words[`AA_HDR_LAYER_SAT]) begin
    pos_tally("header LAYER_SAT missing for a clip");
    tb_error($sformatf("crossing %0d: model header %08h without LAYER_SAT for a position clip", crossing_index,
                       words[31:0]));
  end
  pos_valid_of[crossing_index] = valid_count;
  pos_bank_of[crossing_index] = bank;
endfunction

initial begin
  pos_watch = 1'b0;
  forever begin
    @(crossings_sent);
    if (pos_watch) pos_crossing();
  end
end

// Stop the tallies once every tallied crossing has left and been compared,
// print them, and fail on an aimed case that never happened
task automatic pos_report(string aims[$]);
  /*verilator no_inline_task*/
  int missing = 0;
  payload_mode = PAY_EMPTY;
  run_crossings(1);
  pos_watch = 1'b0;
  wait_crossings(11);
  $display("[%0d] position tallies:", cyc);
  foreach (pos_count[name]) $display("[%0d]   %-64s %0d", cyc, name, pos_count[name]);
  foreach (aims[k]) begin
    $display("[%0d] aimed case %-56s %0d", cyc, aims[k], pos_get(aims[k]));
    if (pos_get(aims[k]) == 0) begin
      missing++;
      tb_error($sformatf("aimed case '%s' never happened", aims[k]));
    end
  end
  $display("[%0d] position check: %0d crossings and %0d clusters compared with the model, %0d of %0d aimed cases seen",
           cyc, pos_get("crossings"), pos_get("clusters"), aims.size() - missing, aims.size());
endtask

// Read CNT_POS_SAT and compare it with this bench's count, and with the
// model unless the counter was preset behind the model's back. The count
// starts at the last clear.
task automatic pos_counter_expect(longint expected, string what, bit with_model = 1'b1);
  /*verilator no_inline_task*/
  int value;
  if (expected > POS_COUNTER_MAX) expected = POS_COUNTER_MAX;
  i2c_check_reads = with_model;
  read_counter(`AA_CNT_POS_SAT, value);
  i2c_check_reads = 1'b1;
  $display("[%0d] CNT_POS_SAT %s: %0d, %0d by this bench", cyc, what, value, expected);
  if (value != expected) tb_error($sformatf("CNT_POS_SAT %s reads %0d, expected %0d", what, value, expected));
endtask

// Stimulus

// Edges of the grid that a cell lies on: v = 0, v = 7, u = 0, u = 7, u = v + 3, u = v - 4
localparam int POS_EDGES = 6;

function automatic bit pos_on_edge(int cell_number, int edge_index);
  int u = cell_u[cell_number];
  int v = cell_v[cell_number];
  case (edge_index)
    0: return v == 0;
    1: return v == 7;
    2: return u == 0;
    3: return u == 7;
    4: return u == v + 3;
    default: return u == v - 4;
  endcase
endfunction

function automatic string pos_edge_name(int edge_index);
  case (edge_index)
    0: return "v = 0";
    1: return "v = 7";
    2: return "u = 0";
    3: return "u = 7";
    4: return "u = v + 3";
    default: return "u = v - 4";
  endcase
endfunction

function automatic void pos_edge_cells(ref int cells[$]);
  cells.delete();
  for (int cell_number = 0; cell_number < CELLS; cell_number++) begin
    for (int edge_index = 0; edge_index < POS_EDGES; edge_index++) begin
      if (pos_on_edge(cell_number, edge_index)) begin
        cells.push_back(cell_number);
        break;
      end
    end
  end
endfunction

// One crossing per edge cell, seeded there and at up to two more edge cells
// at least four cells away, with ring-one cells three exponents lower
task automatic pos_edge_round();
  /*verilator no_inline_task*/
  int edge_cells[$];
  pos_edge_cells(edge_cells);
  foreach (edge_cells[k]) begin
    int seeds[$];
    int exponents[$] = '{12, 11, 10};
    seeds.push_back(edge_cells[k]);
    for (int extra = 0; extra < 2; extra++) begin
      int next = draw_cell(edge_cells, seeds, 4);
      if (next >= 0) seeds.push_back(next);
    end
    while (exponents.size() > seeds.size()) void'(exponents.pop_back());
    foreach (seeds[s]) begin
      for (int edge_index = 0; edge_index < POS_EDGES; edge_index++) begin
        if (pos_on_edge(seeds[s], edge_index)) pos_tally({"seeds on the edge ", pos_edge_name(edge_index)});
      end
    end
    queue_crossing(1, seed_codes(seeds, exponents, 1), 8'h80, '0);
  end
  drain_directed();
endtask

// Crossings of mixed traffic: full occupancy, showers and random codes
task automatic pos_traffic(int full, int showers, int random_codes);
  /*verilator no_inline_task*/
  generator_mode = 1;
  shower_gen = aa_shower_new(seed + int'(pos_get("crossings")), 1);
  payload_mode = PAY_GENERATOR;
  run_crossings(full);
  payload_mode = PAY_SHOWER;
  run_crossings(showers);
  payload_mode = PAY_RANDOM;
  run_crossings(random_codes);
  payload_mode = PAY_SHOWER;
endtask

// Tests

task automatic test_pos_random();
  pos_start("pos_random", "pos_random");
  pos_traffic(300, 150, 100);
  pos_report('{"crossings with three clusters", "du nonzero", "dv nonzero", "U moved from the plain centroid",
               "V moved from the plain centroid"});
  pos_counter_expect(pos_get("POS_SAT clusters"), "at the end");
endtask

task automatic test_pos_pm127();
  pos_start("pos_pm127", "pos_pm127");
  pos_traffic(100, 100, 50);
  repeat (20) queue_crossing(1, uniform_codes(7'h7F), 8'h80, '0);
  drain_directed();
  pos_report('{"position rows fed by nonzero activations", "POS_SAT clusters", "du clipped high",
               "dv clipped low"});
  pos_counter_expect(pos_get("POS_SAT clusters"), "at the end");
endtask

task automatic test_pos_edges();
  string aims[$];
  string limits[$];
  payload_mode = PAY_EMPTY;
  pos_start("pos_edges_a", "pos_edges_b");
  pos_edge_round();
  pos_swap();
  pos_backdoor(0, "pos_edges_c");
  pos_edge_round();
  pos_swap();
  pos_backdoor(1, "pos_edges_d");
  pos_edge_round();
  pos_swap();
  pos_edge_round();
  limits = '{"du clipped low", "du clipped high", "du exactly -512", "du exactly 511", "dv clipped low",
             "dv clipped high", "dv exactly -512", "dv exactly 511", "U clipped at 0", "U clipped at 63",
             "V clipped at 0", "V clipped at 63", "U clipped without POS_SAT", "V clipped without POS_SAT"};
  for (int edge_index = 0; edge_index < POS_EDGES; edge_index++) begin
    aims.push_back({"seeds on the edge ", pos_edge_name(edge_index)});
  end
  foreach (limits[k]) aims.push_back(limits[k]);
  pos_report(aims);

  // Nothing but a position clip saturates with these sets
  if (pos_get("LAYER_SAT in a word without a clip") != 0 || pos_get("header LAYER_SAT without a clip") != 0) begin
    tb_error("LAYER_SAT raised without a clip of du or dv");
  end
  pos_counter_expect(pos_get("POS_SAT clusters"), "at the end");
endtask

// Finding 22: the swap changes ESHIFT and the position rows together, with
// three valid clusters in the crossings on both sides of it
task automatic test_pos_swap();
  longint index;
  bit rows_differ = 0;
  reader_check = 1;
  generator_mode = 1;
  payload_mode = PAY_GENERATOR;
  pos_start("pos_random", "pos_random2");
  for (int o = `AA_HEAD_DU; o < `AA_HEAD_N; o++) begin
    for (int i = 0; i < `AA_HEAD_IN; i++) if (pos_wh[0][o][i] != pos_wh[1][o][i]) rows_differ = 1;
  end
  $display("[%0d] ESHIFT %0d in bank A and %0d in bank B, position rows %s", cyc, pos_eshift[0], pos_eshift[1],
           rows_differ ? "differ" : "equal");
  if (pos_eshift[0] == pos_eshift[1] || !rows_differ) tb_error("the banks do not differ in ESHIFT and position rows");
  run_crossings(20);
  for (int round = 0; round < 6; round++) begin
    armed_swap();
    pos_active = !pos_active;
    pos_tally("swaps");
    run_crossings(3);
  end
  if (pos_valid_of.first(index)) begin
    while (pos_valid_of.exists(index + 1)) begin
      if (pos_bank_of[index+1] != pos_bank_of[index]) begin
        pos_tally("swaps between crossings of three clusters each",
                  pos_valid_of[index] == 3 && pos_valid_of[index+1] == 3);
      end
      index++;
    end
  end
  pos_report('{"swaps between crossings of three clusters each", "crossings with three clusters", "du nonzero"});
endtask

// Finding 23: the low three bits of the mean and of du carry into U
task automatic test_pos_carry();
  pos_start("pos_unit", "pos_small");
  generator_mode = 0;
  shower_gen = aa_shower_new(seed, 0);
  payload_mode = PAY_GENERATOR;
  run_crossings(200);
  pos_swap();
  payload_mode = PAY_GENERATOR;
  run_crossings(200);
  pos_report('{"carry into U", "carry into V", "carry into U from a mean ending in 7 and du = 1",
               "carry into U with du < 0", "carry into V with dv < 0", "U off a coarse sum of the centroid and du",
               "V off a coarse sum of the centroid and dv"});
endtask

// Wait for a CRC of bank B published after an edge with FRESH_B set, and
// read it back when asked
task automatic pos_wait_crc_b(longint after, bit read_back, output crc_result_t result);
  int rounds = 0;
  do begin
    run_crossings(20);
    crc_model_at(cyc);
    result = crc_model_result(1);
    rounds++;
  end while ((result.published <= after || !result.fresh) && rounds < 100);
  if (!result.fresh) tb_error("FRESH_B never set in the model");
  if (read_back) crc_read_expect(1, crc_model_result(1), "after the load");
endtask

// Finding 24: a release 1.0 image over a bank that held position rows
task automatic test_pos_padded();
  bit [7:0] image[CRC_IMAGE];
  bit [31:0] padded_crc;
  crc_result_t result;
  longint commit;
  payload_mode = PAY_SHOWER;
  pos_start("pos_random", "pos_random2");
  run_crossings(20);

  // Form the image of random_s2 padded with zeros, which both loads aim at
  if (!read_bank_file(bank_path("random_s2"))) return;
  foreach (image[offset]) image[offset] = 8'h00;
  crc_file_image(image);
  padded_crc = crc32(image);
  $display("[%0d] CRC of random_s2 padded to offset %04h: %08h", cyc, CRC_IMAGE - 1, padded_crc);

  // Write random_s2 unpadded into bank B, its last byte over I2C
  payload_mode = PAY_EMPTY;
  pos_backdoor(1, "random_s2", 0, `AA_OFS_ESHIFT - 1);
  if (!read_bank_file(bank_path("random_s2"))) return;
  load_bank_i2c(`AA_BANK_B_BASE, `AA_OFS_ESHIFT, `AA_OFS_ESHIFT);
  pos_take_set(1);
  pos_label[1] = "random_s2 unpadded";
  commit = i2c_last_commit + 2;
  pos_wait_crc_b(commit, 0, result);
  $display("[%0d] CRC_B of the unpadded load %08h, padded image %08h", cyc, result.crc, padded_crc);
  pos_tally("unpadded load with a CRC other than the padded image", result.crc != padded_crc);
  payload_mode = PAY_SHOWER;
  pos_swap();
  run_crossings(40);
  pos_swap();

  // Write the padding over I2C
  payload_mode = PAY_EMPTY;
  if (!read_bank_file(bank_path("random_s2_padded"))) return;
  load_bank_i2c(`AA_BANK_B_BASE, `AA_OFS_ESHIFT + 1, `AA_OFS_END - 1);
  pos_take_set(1);
  pos_label[1] = "random_s2 padded";
  commit = i2c_last_commit + 2;
  pos_wait_crc_b(commit, 1, result);
  $display("[%0d] CRC_B of the padded load %08h, padded image %08h", cyc, result.crc, padded_crc);
  if (result.crc != padded_crc) begin
    tb_error($sformatf("CRC_B %08h after the padded load, CRC of the padded image %08h", result.crc, padded_crc));
  end
  pos_tally("padded load with the CRC of the padded image", result.crc == padded_crc);
  payload_mode = PAY_SHOWER;
  pos_swap();
  run_crossings(40);
  if (pos_get("random_s2 padded: U or V moved from the plain centroid") != 0 ||
      pos_get("random_s2 padded: POS_SAT clusters") != 0) begin
    tb_error("the padded release 1.0 image moved U or V or raised POS_SAT");
  end
  pos_report('{"unpadded load with a CRC other than the padded image", "random_s2 unpadded: clusters",
               "random_s2 unpadded: U or V moved from the plain centroid",
               "padded load with the CRC of the padded image", "random_s2 padded: clusters"});
endtask

// Zero position rows give the release 1.0 words
task automatic test_pos_zero();
  pos_start("random_s1", "pos_zero");
  pos_traffic(100, 100, 50);
  pos_swap();
  pos_traffic(100, 100, 50);
  if (pos_get("U moved from the plain centroid") != 0 || pos_get("V moved from the plain centroid") != 0 ||
      pos_get("POS_SAT clusters") != 0) begin
    tb_error("zero position rows moved U or V or raised POS_SAT");
  end
  pos_report('{"random_s1: clusters", "pos_zero: clusters", "means not a multiple of 8"});
  pos_counter_expect(0, "with zero position rows");
endtask

// Counting, clear and saturation of CNT_POS_SAT
localparam int POS_COUNTER_PRESET = POS_COUNTER_MAX - 40;

// Seeds of the pos_counter set: du or dv clips on the outer rows and
// columns, and q = v is cut below v = 4
localparam int POS_COUNTER_CASES = 4;

function automatic void pos_counter_seeds(int which, ref int seeds[$]);
  case (which)
    // Three clips, the one at (0, 0) cut
    0: seeds = '{0, 29, 43};
    // Inside, one cut and one kept, one slot empty
    1: seeds = '{11, 31};
    // A kept clip and a cut one
    2: seeds = '{47, 2};
    // A cut clip beside a kept cluster without one
    default: seeds = '{2, 24};
  endcase
endfunction

// Load all three copies of CNT_POS_SAT from the middle of a cycle through the
// next edge, as the backdoor loads a bank constant. The copies agree, so no
// correction is counted, and the model is not told.
logic [`AA_CNT_W-1:0] pos_counter_forced;

task automatic pos_counter_preset(int value);
  @(posedge clk);
  #(HALF_PERIOD);
  pos_counter_forced = `AA_CNT_W'(value);
  force dut.u_ctl.u_counters.g_counter[`AA_CNT_POS_SAT].u_count.u_copy0.value_reg = pos_counter_forced;
  force dut.u_ctl.u_counters.g_counter[`AA_CNT_POS_SAT].u_count.u_copy1.value_reg = pos_counter_forced;
  force dut.u_ctl.u_counters.g_counter[`AA_CNT_POS_SAT].u_count.u_copy2.value_reg = pos_counter_forced;
  @(posedge clk);
  #2;
  release dut.u_ctl.u_counters.g_counter[`AA_CNT_POS_SAT].u_count.u_copy0.value_reg;
  release dut.u_ctl.u_counters.g_counter[`AA_CNT_POS_SAT].u_count.u_copy1.value_reg;
  release dut.u_ctl.u_counters.g_counter[`AA_CNT_POS_SAT].u_count.u_copy2.value_reg;
  $display("[%0d] CNT_POS_SAT preset to %0d in all three copies", cyc, value);
endtask

// Queue crossings of one of the seed cases, each followed by an empty one
task automatic pos_counter_crossings(int which, int count);
  /*verilator no_inline_task*/
  int exponents[$] = '{12, 11, 10};
  int seeds[$];
  pos_counter_seeds(which, seeds);
  while (exponents.size() > seeds.size()) void'(exponents.pop_back());
  repeat (count) begin
    queue_crossing(1, seed_codes(seeds, exponents, 1), 8'h80, '0);
    queue_crossing(0, '0, 8'h80, '0);
  end
  drain_directed();
  run_crossings(2);
endtask

task automatic test_pos_counter();
  int values[$];
  longint counted_before;
  payload_mode = PAY_EMPTY;
  pos_start("pos_counter", "pos_counter");
  run_crossings(12);

  // Every seed case, the clips kept and cut, with empty slots and crossings
  counted_before = pos_get("POS_SAT clusters");
  for (int round = 0; round < 5; round++) begin
    for (int which = 0; which < POS_COUNTER_CASES; which++) pos_counter_crossings(which, 1);
  end
  pos_counter_expect(pos_get("POS_SAT clusters") - counted_before, "after the seed cases");
  read_counters(`AA_CNT_CELL_SAT, `AA_CNT_QCUT - `AA_CNT_CELL_SAT + 1, values);
  foreach (values[k]) $display("[%0d] counter %0d = %0d", cyc, `AA_CNT_CELL_SAT + k, values[k]);

  // Clear
  i2c_write_byte(`AA_ADDR_CLEAR, 1);

  // Saturation from a preset near the top. The model keeps its own count, so
  // the reads are compared with this bench's count alone until the next clear.
  pos_counter_preset(POS_COUNTER_PRESET);
  counted_before = pos_get("POS_SAT clusters");
  pos_counter_crossings(0, 4);
  pos_counter_expect(POS_COUNTER_PRESET + pos_get("POS_SAT clusters") - counted_before, "just below the top", 0);
  pos_counter_crossings(0, 12);
  pos_tally("POS_SAT clusters past 0xFFFF", POS_COUNTER_PRESET + pos_get("POS_SAT clusters") - counted_before >
            POS_COUNTER_MAX);
  pos_counter_expect(POS_COUNTER_PRESET + pos_get("POS_SAT clusters") - counted_before, "at saturation", 0);

  // Clear from saturation, and the model agrees again
  i2c_write_byte(`AA_ADDR_CLEAR, 1);
  counted_before = pos_get("POS_SAT clusters");
  pos_counter_crossings(2, 2);
  pos_counter_expect(pos_get("POS_SAT clusters") - counted_before, "counting again after CLEAR");
  pos_report('{"POS_SAT kept clusters", "POS_SAT cut clusters", "du and dv both clipped", "cut clusters",
               "empty slots", "header LAYER_SAT from a clip in a cut cluster only", "POS_SAT clusters past 0xFFFF"});
endtask

`AA_TB_TEST(pos_random, 2000000)
`AA_TB_TEST(pos_pm127, 2000000)
`AA_TB_TEST(pos_edges, 2000000)
`AA_TB_TEST(pos_swap, 2000000)
`AA_TB_TEST(pos_carry, 2000000)
`AA_TB_TEST(pos_padded, 4000000)
`AA_TB_TEST(pos_zero, 2000000)
`AA_TB_TEST(pos_counter, 2000000)

function automatic bit known_pos_test(string name);
  case (name)
    "pos_random", "pos_pm127", "pos_edges", "pos_swap", "pos_carry", "pos_padded", "pos_zero", "pos_counter":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction
