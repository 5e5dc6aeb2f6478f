// Corner-case tests of the data path and the bank map

// Hex distance between two cells on the sheared grid
function automatic int cell_distance(int a, int b);
  int du = cell_u[a] - cell_u[b];
  int dv = cell_v[a] - cell_v[b];
  int dw = du - dv;
  if (du < 0) du = -du;
  if (dv < 0) dv = -dv;
  if (dw < 0) dw = -dw;
  return (du + dv + dw) / 2;
endfunction

// True when the cell lies at least the given distance from every cell of the list
function automatic bit cell_clear_of(int cell_number, int list[$], int distance);
  foreach (list[k]) if (cell_distance(cell_number, list[k]) < distance) return 1'b0;
  return 1'b1;
endfunction

// Draw a cell from a pool that keeps the given distance from the cells chosen so far
function automatic int draw_cell(int pool[$], int chosen[$], int distance);
  int usable[$];
  foreach (pool[k]) if (cell_clear_of(pool[k], chosen, distance)) usable.push_back(pool[k]);
  if (usable.size() == 0) return -1;
  return usable[$urandom_range(usable.size() - 1)];
endfunction

// Seed cells in rank order, each with its exponent, and with ring-one cells three exponents lower
function automatic bit [`AA_CODES_W-1:0] seed_codes(int seeds[$], int exponents[$], bit with_rings);
  bit [`AA_CODES_W-1:0] codes = '0;
  foreach (seeds[k]) begin
    int ring[$];
    codes[7*seeds[k]+:7] = random_code(exponents[k]);
    if (!with_rings) continue;
    neighbors(seeds[k], ring);
    foreach (ring[j]) raise_cell(codes, ring[j], random_code(exponents[k] - 3));
  end
  return codes;
endfunction

// Count the cluster words on the port that carry a flag, at every m_valid
longint port_clusters;
longint port_flagged[int];

task automatic count_port_flags(int flag_bit);
  port_clusters = 0;
  port_flagged[flag_bit] = 0;
  forever begin
    wait (m_valid === 1'b1);
    #3;
    if (m_data[`AA_HDR_VALID] === 1'b1) begin
      for (int word = 1; word < 4; word++) begin
        if (m_data[32*word+:32] != 0) begin
          port_clusters++;
          if (m_data[32*word+flag_bit] === 1'b1) port_flagged[flag_bit]++;
        end
      end
    end
    wait (m_valid !== 1'b1);
  end
endtask

// Count the valid output slots of each bank on the port
longint port_bank_slots[2];

task automatic count_port_banks();
  port_bank_slots = '{0, 0};
  forever begin
    wait (m_valid === 1'b1);
    #3;
    if (m_data[`AA_HDR_VALID] === 1'b1) port_bank_slots[m_data[`AA_HDR_BANK]]++;
    wait (m_valid !== 1'b1);
  end
endtask

// Exponential stage at both clamp edges

localparam int EXP_LOW = -32768;
localparam int EXP_HIGH = 32767;
localparam int EXP_EDGE_MIN = 10;
localparam int EXP_WORD_CLAMP = 2;

// With the exp_edges set the log correction follows the seed position: row 0
// (cells 0 to 3) gives -32769, -32768, -32767 and -32766, and row 6 (cells 37
// to 42) gives 32765 to 32770. Beyond the range the head clips and flags the
// clamp.
int exp_edge_cells[$] = '{0, 1, 2, 3, 37, 38, 39, 40, 41, 42, 43, 45, 47};

// Three seeds per crossing, each template sent in three consecutive crossings:
// exact -32768, exact 32767 and one inside each, and both clipped ends
int exp_templates[6][3] = '{
    '{1, 3, 39}, '{0, 2, 38}, '{1, 39, 41}, '{2, 38, 40}, '{0, 2, 45}, '{3, 1, 38}
};

function automatic bit exp_edge_value(int z);
  return z == EXP_LOW || z == EXP_LOW + 1 || z == EXP_HIGH - 1 || z == EXP_HIGH;
endfunction

task automatic test_exp_clamp();
  int exact_low = 0;
  int inside_low = 0;
  int inside_high = 0;
  int exact_high = 0;
  int clamp_low = 0;
  int clamp_high = 0;
  int model_clamps = 0;
  int model_sent_clamps = 0;
  int shared_crossings = 0;
  int consecutive_pairs = 0;
  longint last_edge_index = -2;
  int edge_in_crossing[longint];
  int counter;

  payload_mode = PAY_EMPTY;
  slot_log_on = 1'b1;
  preload_weights("exp_edges");
  wait_locked();
  fork
    count_port_flags(EXP_WORD_CLAMP);
  join_none

  // Templates, each in three consecutive crossings
  $display("[%0d] edge templates, three consecutive crossings each", cyc);
  for (int template_index = 0; template_index < 6; template_index++) begin
    int seeds[$];
    int exponents[$] = '{12, 10, 8};
    for (int k = 0; k < 3; k++) seeds.push_back(exp_templates[template_index][k]);
    repeat (3) queue_crossing(1, seed_codes(seeds, exponents, 1'b0), 8'h80, '0);
  end
  drain_directed();

  // Random seeds from the edge cells, single cells or with a ring around them
  $display("[%0d] random edge seeds", cyc);
  for (int k = 0; k < 150; k++) begin
    int seeds[$];
    int exponents[$];
    bit with_rings = (k % 3 == 2);
    int count = 1 + $urandom_range(2);
    for (int slot = 0; slot < count; slot++) begin
      int cell_number = draw_cell(exp_edge_cells, seeds, with_rings ? 3 : 2);
      if (cell_number < 0) break;
      seeds.push_back(cell_number);
      exponents.push_back(13 - 2 * slot - $urandom_range(1));
    end
    queue_crossing(1, seed_codes(seeds, exponents, with_rings), 8'h80, '0);
  end
  drain_directed();
  wait_crossings(11);

  // Tally the head output as the model computed it
  foreach (slot_log[k]) begin
    slot_entry_t entry = slot_log[k];
    bit clamp = entry.flags[`AA_FLAG_EXP_CLAMP];
    if (entry.valid == 0) continue;
    if (clamp) begin
      model_clamps++;
      if (entry.word > 0) model_sent_clamps++;
    end
    if (entry.z == EXP_LOW && clamp) clamp_low++;
    if (entry.z == EXP_LOW && !clamp) exact_low++;
    if (entry.z == EXP_LOW + 1) inside_low++;
    if (entry.z == EXP_HIGH - 1) inside_high++;
    if (entry.z == EXP_HIGH && !clamp) exact_high++;
    if (entry.z == EXP_HIGH && clamp) clamp_high++;
    if (exp_edge_value(entry.z)) begin
      edge_in_crossing[entry.index] = edge_in_crossing.exists(entry.index) ? edge_in_crossing[entry.index] + 1 : 1;
    end
  end
  foreach (edge_in_crossing[index]) begin
    if (edge_in_crossing[index] >= 2) shared_crossings++;
    if (index == last_edge_index + 1) consecutive_pairs++;
    last_edge_index = index;
  end
  $display("[%0d] head output: -32768 exact %0d, clipped %0d; -32767 %0d; 32766 %0d; 32767 exact %0d, clipped %0d",
           cyc, exact_low, clamp_low, inside_low, inside_high, exact_high, clamp_high);
  $display("[%0d] crossings with two or more edge clusters %0d, consecutive crossings with edge clusters %0d", cyc,
           shared_crossings, consecutive_pairs);
  if (exact_low < EXP_EDGE_MIN || inside_low < EXP_EDGE_MIN || inside_high < EXP_EDGE_MIN ||
      exact_high < EXP_EDGE_MIN || clamp_low < EXP_EDGE_MIN || clamp_high < EXP_EDGE_MIN) begin
    tb_error($sformatf("an edge of the log correction was reached fewer than %0d times", EXP_EDGE_MIN));
  end
  if (shared_crossings < EXP_EDGE_MIN || consecutive_pairs < EXP_EDGE_MIN) begin
    tb_error("edge clusters did not share crossings or follow each other often enough");
  end

  // Exp clamp flags on the port and in CNT_EXP_CLAMP
  $display("[%0d] exp clamp: %0d clusters in the model, %0d of them sent, %0d flagged words of %0d on the port",
           cyc, model_clamps, model_sent_clamps, port_flagged[EXP_WORD_CLAMP], port_clusters);
  if (port_flagged[EXP_WORD_CLAMP] != model_sent_clamps) tb_error("exp clamp flags on the port differ from the model");
  read_counter(`AA_CNT_EXP_CLAMP, counter);
  $display("[%0d] CNT_EXP_CLAMP %0d, model clusters with the clamp %0d", cyc, counter, model_clamps);
  if (counter != model_clamps) tb_error($sformatf("CNT_EXP_CLAMP %0d, expected %0d", counter, model_clamps));
endtask

// Rounding ties onto and past both clamp edges

localparam int ROUND_TIES = 8;
localparam int ROUND_TIE_MIN = 10;
localparam int ROUND_RANDOM = 200;

// With the exp_round set the head shift is 1 and the log correction is
// rhe(-65539 + u, 1) for seeds in rows 0 to 3 and rhe(65531 + u, 1) in rows
// 4 to 7, so a seed with an even u lands on an exact tie. Each tie is given
// as twice the unrounded value, with the result that rounding half to even
// and then saturating must give.
int round_tie_twice[ROUND_TIES] = '{-65539, -65537, -65535, -65533, 65531, 65533, 65535, 65537};
int round_tie_z[ROUND_TIES] = '{-32768, -32768, -32768, -32766, 32766, 32766, 32767, 32767};
bit round_tie_clamp[ROUND_TIES] = '{1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};

// Seed cells of each tie, and templates of three seeds that mix the ties
int round_tie_cells[$] = '{0, 4, 9, 15, 2, 6, 11, 17, 8, 13, 19, 21, 22, 24, 31, 37, 26, 33, 39, 44, 28, 35, 41, 46};
int round_templates[8][3] = '{
    '{21, 22, 2}, '{26, 8, 37}, '{17, 33, 0}, '{24, 19, 41},
    '{22, 21, 44}, '{28, 6, 31}, '{39, 13, 15}, '{11, 26, 35}
};

function automatic string tie_text(int twice);
  return (twice < 0) ? $sformatf("-%0d.5", -twice / 2) : $sformatf("%0d.5", twice / 2);
endfunction

// Index of the tie that a head product lands on, or -1 when it does not round a tie
function automatic int round_tie_index(longint product, int shift);
  longint twice;
  if (shift < 1) return -1;
  if ((product & ((longint'(1) << shift) - 1)) != (longint'(1) << (shift - 1))) return -1;
  twice = product >>> (shift - 1);
  for (int k = 0; k < ROUND_TIES; k++) if (twice == round_tie_twice[k]) return k;
  return -1;
endfunction

task automatic test_exp_clamp_round();
  int tie_count[ROUND_TIES] = '{0, 0, 0, 0, 0, 0, 0, 0};
  int tie_sent_clamps[ROUND_TIES] = '{0, 0, 0, 0, 0, 0, 0, 0};
  int other_ties = 0;
  int no_tie = 0;
  int model_wrong = 0;
  int model_clamps = 0;
  int model_sent_clamps = 0;
  int counter;
  int model_counter;

  payload_mode = PAY_EMPTY;
  slot_log_on = 1'b1;
  preload_weights("exp_round");
  wait_locked();
  fork
    count_port_flags(EXP_WORD_CLAMP);
  join_none

  // Send each template in three consecutive crossings
  $display("[%0d] tie templates, three consecutive crossings each", cyc);
  for (int template_index = 0; template_index < 8; template_index++) begin
    int seeds[$];
    int exponents[$] = '{12, 10, 8};
    for (int k = 0; k < 3; k++) seeds.push_back(round_templates[template_index][k]);
    repeat (3) queue_crossing(1, seed_codes(seeds, exponents, 1'b0), 8'h80, '0);
  end
  drain_directed();

  // Draw random seeds from the tie cells, single or with a ring around them
  $display("[%0d] %0d crossings of random tie seeds", cyc, ROUND_RANDOM);
  for (int k = 0; k < ROUND_RANDOM; k++) begin
    int seeds[$];
    int exponents[$];
    bit with_rings = (k % 3 == 2);
    int count = 1 + $urandom_range(2);
    for (int slot = 0; slot < count; slot++) begin
      int cell_number = draw_cell(round_tie_cells, seeds, with_rings ? 3 : 2);
      if (cell_number < 0) break;
      seeds.push_back(cell_number);
      exponents.push_back(13 - 2 * slot - $urandom_range(1));
    end
    queue_crossing(1, seed_codes(seeds, exponents, with_rings), 8'h80, '0);
  end
  drain_directed();
  wait_crossings(11);

  // Tally the ties from the model's head product, and hold its result to the rounding rule
  foreach (slot_log[k]) begin
    slot_entry_t entry = slot_log[k];
    bit clamp = entry.flags[`AA_FLAG_EXP_CLAMP];
    int tie;
    if (entry.valid == 0) continue;
    if (clamp) begin
      model_clamps++;
      if (entry.word > 0) model_sent_clamps++;
    end
    tie = round_tie_index(entry.product, entry.shift);
    if (tie < 0) begin
      if (entry.shift > 0 && (entry.product & ((longint'(1) << entry.shift) - 1)) == (longint'(1) << (entry.shift - 1)))
        other_ties++;
      else no_tie++;
      continue;
    end
    tie_count[tie]++;
    if (clamp && entry.word > 0) tie_sent_clamps[tie]++;
    if (entry.z != round_tie_z[tie] || clamp != round_tie_clamp[tie]) begin
      model_wrong++;
      if (model_wrong <= 5) begin
        tb_error($sformatf("model rounds %s to %0d with clamp %0b, expected %0d with clamp %0b",
                           tie_text(round_tie_twice[tie]), entry.z, clamp, round_tie_z[tie], round_tie_clamp[tie]));
      end
    end
  end
  for (int k = 0; k < ROUND_TIES; k++) begin
    $display("[%0d] tie %s: reached %0d times, rounds to %0d, clamp %0b, sent with the clamp %0d", cyc,
             tie_text(round_tie_twice[k]), tie_count[k], round_tie_z[k], round_tie_clamp[k], tie_sent_clamps[k]);
    if (tie_count[k] < ROUND_TIE_MIN) begin
      tb_error($sformatf("tie %s reached %0d times, fewer than %0d", tie_text(round_tie_twice[k]), tie_count[k],
                         ROUND_TIE_MIN));
    end
  end
  $display("[%0d] other ties %0d, clusters without a tie %0d", cyc, other_ties, no_tie);
  if (model_wrong > 0) tb_error($sformatf("model disagrees with the rounding rule on %0d ties", model_wrong));

  // Compare the clamp flags on the port and CNT_EXP_CLAMP with the model
  $display("[%0d] exp clamp: %0d clusters in the model, %0d of them sent, %0d flagged words of %0d on the port",
           cyc, model_clamps, model_sent_clamps, port_flagged[EXP_WORD_CLAMP], port_clusters);
  if (port_flagged[EXP_WORD_CLAMP] != model_sent_clamps) tb_error("exp clamp flags on the port differ from the model");
  read_counter(`AA_CNT_EXP_CLAMP, counter);
  model_counter = aa_model_i2c_read(model, `AA_ADDR_COUNTERS + 2 * `AA_CNT_EXP_CLAMP) |
                  (aa_model_i2c_read(model, `AA_ADDR_COUNTERS + 2 * `AA_CNT_EXP_CLAMP + 1) << 8);
  $display("[%0d] CNT_EXP_CLAMP %0d, model counter %0d, model clusters with the clamp %0d", cyc, counter,
           model_counter, model_clamps);
  if (counter != model_counter || counter != model_clamps) begin
    tb_error($sformatf("CNT_EXP_CLAMP %0d, model counter %0d, model clusters %0d", counter, model_counter,
                       model_clamps));
  end
  $display("[%0d] scoreboard: %0d slots checked, %0d mismatches", cyc, checked, mismatches);
endtask

// Quality cut and saturation flipping every crossing

localparam int ALTERNATE_SLOTS = 200;
localparam int ALTERNATE_HEADERS = 100;
localparam int ALTERNATE_PLANS = 4;

// With the quality_alternate set a seed with v >= 4 has a quality at or above
// QTHR (37 at v = 4, 36 at v = 3), and a seed with u >= 4 saturates layer one
// and clips the log correction. Slot c of one crossing and slot c of the next
// always differ in both. Plans 0 and 1 mix the cases inside a crossing, and
// plans 2 and 3 also flip the header flags and the cluster count.
typedef enum int {
  KEPT_CLEAN,
  KEPT_SATURATED,
  CUT_CLEAN,
  CUT_SATURATED
} seed_class_t;

seed_class_t alternate_plan[ALTERNATE_PLANS][3] = '{
    '{KEPT_CLEAN, CUT_SATURATED, KEPT_SATURATED},
    '{CUT_SATURATED, KEPT_CLEAN, CUT_CLEAN},
    '{KEPT_SATURATED, KEPT_SATURATED, KEPT_SATURATED},
    '{CUT_CLEAN, CUT_CLEAN, CUT_CLEAN}
};

function automatic void class_cells(seed_class_t kind, ref int pool[$]);
  pool.delete();
  for (int cell_number = 0; cell_number < CELLS; cell_number++) begin
    bit kept = cell_v[cell_number] >= 4;
    bit saturated = cell_u[cell_number] >= 4;
    if (kept == (kind == KEPT_CLEAN || kind == KEPT_SATURATED) &&
        saturated == (kind == KEPT_SATURATED || kind == CUT_SATURATED)) begin
      pool.push_back(cell_number);
    end
  end
endfunction

// A saturated slot has both flags and a clean slot none, anything else fits no class
function automatic int slot_class(slot_entry_t entry);
  int both = (1 << `AA_FLAG_L1_SAT) | (1 << `AA_FLAG_EXP_CLAMP);
  bit saturated = entry.flags == both;
  if (entry.valid == 0 || !(saturated || entry.flags == 0)) return -1;
  if (entry.word > 0) return saturated ? KEPT_SATURATED : KEPT_CLEAN;
  return saturated ? CUT_SATURATED : CUT_CLEAN;
endfunction

// Both the cut and the saturation of a slot differ between two classes
function automatic bit classes_flip(int first, int second);
  bit first_kept = first == KEPT_CLEAN || first == KEPT_SATURATED;
  bit second_kept = second == KEPT_CLEAN || second == KEPT_SATURATED;
  bit first_saturated = first == KEPT_SATURATED || first == CUT_SATURATED;
  bit second_saturated = second == KEPT_SATURATED || second == CUT_SATURATED;
  return first >= 0 && second >= 0 && first_kept != second_kept && first_saturated != second_saturated;
endfunction

// Queue crossings that take turns between two plans
task automatic queue_alternating(int first_plan, int count);
  for (int k = 0; k < count; k++) begin
    int plan_index = first_plan + k % 2;
    int seeds[$];
    int exponents[$] = '{12 + $urandom_range(1), 10, 8 - $urandom_range(1)};
    bit with_rings = (k % 4 >= 2);
    for (int slot = 0; slot < 3; slot++) begin
      int pool[$];
      int cell_number;
      class_cells(alternate_plan[plan_index][slot], pool);
      cell_number = draw_cell(pool, seeds, with_rings ? 3 : 2);
      if (cell_number < 0) begin
        with_rings = 1'b0;
        cell_number = draw_cell(pool, seeds, 2);
      end
      if (cell_number < 0) break;
      seeds.push_back(cell_number);
    end
    queue_crossing(1, seed_codes(seeds, exponents, with_rings), 8'h80, '0);
  end
endtask

task automatic test_quality_alternate();
  int kinds[ALTERNATE_PLANS] = '{0, 0, 0, 0};
  int other = 0;
  int flips = 0;
  int cut = 0;
  int l1_saturated = 0;
  int clamped = 0;
  longint previous_index = -2;
  int values[$];
  int class_of[longint];
  bit crossing_seen[longint];

  payload_mode = PAY_EMPTY;
  slot_log_on = 1'b1;
  preload_weights("quality_alternate");
  wait_locked();

  $display("[%0d] %0d crossings with the cases mixed in each, every slot flipping each crossing", cyc,
           ALTERNATE_SLOTS);
  queue_alternating(0, ALTERNATE_SLOTS);
  drain_directed();
  $display("[%0d] %0d crossings of three kept saturated clusters and of three cut clean ones in turn", cyc,
           ALTERNATE_HEADERS);
  queue_alternating(2, ALTERNATE_HEADERS);
  drain_directed();
  wait_crossings(11);

  // Classify every slot of every crossing as the model computed it
  foreach (slot_log[k]) begin
    slot_entry_t entry = slot_log[k];
    class_of[4*entry.index+entry.slot] = slot_class(entry);
    crossing_seen[entry.index] = 1'b1;
    if (entry.valid == 0) continue;
    if (entry.word == 0) cut++;
    if (entry.flags[`AA_FLAG_L1_SAT]) l1_saturated++;
    if (entry.flags[`AA_FLAG_EXP_CLAMP]) clamped++;
  end

  // Count each plan, and the crossings in which every slot flipped both cases
  foreach (crossing_seen[index]) begin
    int kind = -1;
    bit flipped = index == previous_index + 1;
    for (int plan_index = 0; plan_index < ALTERNATE_PLANS; plan_index++) begin
      bit match = 1'b1;
      for (int slot = 0; slot < 3; slot++) begin
        if (class_of[4*index+slot] != int'(alternate_plan[plan_index][slot])) match = 1'b0;
      end
      if (match) kind = plan_index;
    end
    if (kind >= 0) kinds[kind]++;
    else if (class_of[4*index] >= 0) other++;
    for (int slot = 0; slot < 3 && flipped; slot++) begin
      if (!classes_flip(class_of[4*previous_index+slot], class_of[4*index+slot])) flipped = 1'b0;
    end
    if (flipped) flips++;
    previous_index = index;
  end
  $display("[%0d] crossings of plans 0 to 3: %0d, %0d, %0d, %0d, other crossings with clusters %0d", cyc, kinds[0],
           kinds[1], kinds[2], kinds[3], other);
  $display("[%0d] crossings with every slot flipped from the crossing before %0d, cut clusters %0d, layer-one saturated %0d, clamped %0d",
           cyc, flips, cut, l1_saturated, clamped);
  if (kinds[0] < ALTERNATE_SLOTS / 2 || kinds[1] < ALTERNATE_SLOTS / 2 || kinds[2] < ALTERNATE_HEADERS / 2 ||
      kinds[3] < ALTERNATE_HEADERS / 2 || flips < ALTERNATE_SLOTS + ALTERNATE_HEADERS - 2) begin
    tb_error("the kinds of crossing did not take turns in every crossing");
  end

  // Counters of the sent crossings, each byte also compared with the model
  read_counters(`AA_CNT_L1_SAT, `AA_CNT_QCUT - `AA_CNT_L1_SAT + 1, values);
  $display("[%0d] CNT_L1_SAT %0d, CNT_EXP_CLAMP %0d, CNT_QCUT %0d", cyc, values[0],
           values[`AA_CNT_EXP_CLAMP-`AA_CNT_L1_SAT], values[`AA_CNT_QCUT-`AA_CNT_L1_SAT]);
  if (values[0] != l1_saturated || values[`AA_CNT_EXP_CLAMP-`AA_CNT_L1_SAT] != clamped ||
      values[`AA_CNT_QCUT-`AA_CNT_L1_SAT] != cut) begin
    tb_error("saturation or quality-cut counters differ from the model's slots");
  end
endtask

// Every section of the shadow bank written over I2C during traffic

typedef struct {
  string section;
  int offset;
  int bytes;
  longint value;
  longint old_value;
  int probe;
} map_write_t;

map_write_t map_writes[$];

// Read a constant of bank B from the model
function automatic longint model_constant(int offset, int bytes);
  longint value = 0;
  for (int k = 0; k < bytes; k++) value |= longint'(aa_model_i2c_read(model, int'(`AA_BANK_B_BASE) + offset + k)) << (8 * k);
  return value;
endfunction

// Signed value of a constant's low bits
function automatic longint signed_bits(longint value, int width);
  longint mask = (longint'(1) << width) - 1;
  value = value & mask;
  return (value >= (longint'(1) << (width - 1))) ? value - (longint'(1) << width) : value;
endfunction

// Move a signed constant by step towards and past zero, keeping it in range
function automatic longint moved(longint value, int width, longint step);
  longint current = signed_bits(value, width);
  longint result = (current >= 0) ? current - step : current + step;
  return result & ((longint'(1) << width) - 1);
endfunction

// Raise a signed constant by step, up to its largest value
function automatic longint raised(longint value, int width, longint step);
  longint result = signed_bits(value, width) + step;
  longint largest = (longint'(1) << (width - 1)) - 1;
  if (result > largest) result = largest;
  return result & ((longint'(1) << width) - 1);
endfunction

function automatic void plan_write(string section, int offset, int bytes, longint value);
  map_write_t entry;
  entry.section = section;
  entry.offset = offset;
  entry.bytes = bytes;
  entry.old_value = model_constant(offset, bytes);
  entry.value = value;
  entry.probe = -1;
  map_writes.push_back(entry);
endfunction

localparam int MAP_CELL = 25;
localparam int MAP_RING_CELL = 24;
localparam int MAP_CROSSINGS = 40;

task automatic test_bank_map_i2c();
  int unseen = 0;
  bit [7:0] data[$];

  payload_mode = PAY_SHOWER;
  reader_check = 1;
  preload_banks("random_s1", "random_s2");
  wait_locked();
  fork
    count_port_banks();
  join_none
  run_crossings(12);

  // One or more constants of every section of bank B, each changed so that
  // the crossings after the swap can show it
  plan_write("CAL gain", `AA_OFS_GAIN + 2 * MAP_CELL, 2, 3500);
  plan_write("CAL threshold", `AA_OFS_THR + 3 * MAP_RING_CELL, 3, 100000);
  plan_write("SEED_THR", `AA_OFS_SEED_THR, 3, 3000);
  plan_write("neighbor table", `AA_OFS_NBR + 6 * MAP_CELL, 6, model_constant(`AA_OFS_NBR + 6 * MAP_CELL, 6) | 48'h3);
  plan_write("FEAT offset", `AA_OFS_FEAT, 2, moved(model_constant(`AA_OFS_FEAT, 2), 16, 60));
  plan_write("L1W", `AA_OFS_L1W + 24 * 5, 1, moved(model_constant(`AA_OFS_L1W + 24 * 5, 1), 8, 100));
  plan_write("L1R bias", `AA_OFS_L1R + 5 * 2, 2, moved(model_constant(`AA_OFS_L1R + 5 * 2, 2), 16, 10000));
  plan_write("L2W", `AA_OFS_L2W + 32 * 1 + 5, 1, moved(model_constant(`AA_OFS_L2W + 32 * 1 + 5, 1), 8, 100));
  plan_write("L2R bias", `AA_OFS_L2R + 5 * 2, 2, moved(model_constant(`AA_OFS_L2R + 5 * 2, 2), 16, 10000));
  plan_write("HW", `AA_OFS_HW + 8, 1, moved(model_constant(`AA_OFS_HW + 8, 1), 8, 100));
  plan_write("HR bias", `AA_OFS_HR, 2, moved(model_constant(`AA_OFS_HR, 2), 16, 10000));
  plan_write("OUT QTHR", `AA_OFS_QTHR, 2, raised(model_constant(`AA_OFS_QTHR, 2), 10, 40));
  plan_write("OUT ESHIFT", `AA_OFS_ESHIFT, 1, model_constant(`AA_OFS_ESHIFT, 1) ^ 1);

  // Write them at drawn bus timing, in shower traffic
  i2c_irregular = 1;
  foreach (map_writes[k]) begin
    $display("[%0d] %s: %0d bytes at %04h, %0h replaces %0h", cyc, map_writes[k].section, map_writes[k].bytes,
             int'(`AA_BANK_B_BASE) + map_writes[k].offset, map_writes[k].value, map_writes[k].old_value);
    write_constant(int'(`AA_BANK_B_BASE) + map_writes[k].offset, map_writes[k].bytes, map_writes[k].value);
  end

  // Read each one back before the swap
  foreach (map_writes[k]) begin
    longint value = 0;
    i2c_read(int'(`AA_BANK_B_BASE) + map_writes[k].offset, map_writes[k].bytes, data);
    foreach (data[j]) value |= longint'(data[j]) << (8 * j);
    if (data.size() != map_writes[k].bytes || value != map_writes[k].value) begin
      tb_error($sformatf("%s reads %0h, written %0h", map_writes[k].section, value, map_writes[k].value));
    end
  end
  $display("[%0d] %0d constants read back", cyc, map_writes.size());

  // Arm, then give each write a probe model that lacks it
  i2c_write_byte(`AA_ADDR_CTRL, 1);
  foreach (map_writes[k]) begin
    map_writes[k].probe = probe_add();
    for (int j = 0; j < map_writes[k].bytes; j++) begin
      aa_model_backdoor_write(probe_model[map_writes[k].probe], int'(`AA_BANK_B_BASE) + map_writes[k].offset + j,
                              int'(8'(map_writes[k].old_value >> (8 * j))));
    end
  end

  // Swap, then showers over the written cells and random showers
  $display("[%0d] swap to bank B", cyc);
  queue_crossing(0, '0, fcmd_word(0, 0, 0, 1), '0);
  for (int k = 0; k < 10; k++) begin
    bit [`AA_CODES_W-1:0] codes = '0;
    add_shower(codes, MAP_CELL, 10 + $urandom_range(2));
    raise_cell(codes, 0, random_code(5));
    raise_cell(codes, 1, random_code(4));
    if (k % 2 == 1) add_shower(codes, 40 + $urandom_range(3), 7 + $urandom_range(4));
    queue_crossing(1, codes, 8'h80, '0);
  end
  drain_directed();
  run_crossings(MAP_CROSSINGS - 19);

  // Every write must change the words of some crossing after the swap
  foreach (map_writes[k]) begin
    longint differs = probe_differs[map_writes[k].probe];
    $display("[%0d] %s: %0d crossings differ without this write", cyc, map_writes[k].section, differs);
    if (differs == 0) begin
      unseen++;
      tb_error($sformatf("the write of %s changed no output after the swap", map_writes[k].section));
    end
  end
  probe_clear();
  if (unseen == 0) $display("[%0d] every written section showed in the output", cyc);
  i2c_read(`AA_ADDR_STATUS, 1, data);

  // The scoreboard compared every slot, so both banks must have been sent
  wait_crossings(11);
  $display("[%0d] valid slots sent with bank A %0d, with bank B %0d", cyc, port_bank_slots[0], port_bank_slots[1]);
  if (port_bank_slots[0] == 0 || port_bank_slots[1] < MAP_CROSSINGS / 2) tb_error("too few slots on one side of the swap");
endtask

`AA_TB_TEST(exp_clamp, 2000000)
`AA_TB_TEST(exp_clamp_round, 2000000)
`AA_TB_TEST(quality_alternate, 2000000)
`AA_TB_TEST(bank_map_i2c, 3000000)

function automatic bit known_corner_test(string name);
  case (name)
    "exp_clamp", "exp_clamp_round", "quality_alternate", "bank_map_i2c": return 1'b1;
    default: return 1'b0;
  endcase
endfunction
