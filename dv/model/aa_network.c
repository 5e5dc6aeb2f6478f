/* Features, network, energy correction and output words */
#include <string.h>

#include "aa_model.h"

/* Division by the cluster energy through one reciprocal */
static int64_t ratio(int64_t a, int64_t energy, int fraction) {
  int s = aa_log2_floor((uint64_t)energy);
  int64_t recip = ((int64_t)1 << (s + 16)) / energy;
  return aa_floor_shift(a * recip, s + 16 - fraction);
}

static int is_shape(int index) { return index >= AA_SHAPE_FIRST && index <= AA_SHAPE_LAST; }

/* Raw features and standardization */
void aa_features(const uint8_t *bank, const aa_crossing *x, aa_slot *s) {
  int *r = s->raw_feat;
  int i;

  memset(s->raw_feat, 0, sizeof(s->raw_feat));
  memset(s->feat, 0, sizeof(s->feat));
  if (!s->valid) return;

  s->ubar = (int)ratio(s->sum_u, s->energy, 6);
  s->vbar = (int)ratio(s->sum_v, s->energy, 6);
  r[0] = aa_plog((uint64_t)s->energy);
  r[1] = aa_plog((uint64_t)s->ring_energy[0]);
  r[2] = aa_plog((uint64_t)s->ring_energy[1]);
  r[3] = aa_plog((uint64_t)s->ring_energy[2]);
  r[4] = s->ubar;
  r[5] = s->vbar;
  r[6] = (int)(ratio(s->sum_uu, s->energy, 6) - aa_floor_shift((int64_t)s->ubar * s->ubar, 6));
  r[7] = (int)(ratio(s->sum_vv, s->energy, 6) - aa_floor_shift((int64_t)s->vbar * s->vbar, 6));
  r[8] = (int)(ratio(s->sum_uv, s->energy, 6) - aa_floor_shift((int64_t)s->ubar * s->vbar, 6));
  r[9] = (int)ratio(s->ring_energy[0], s->energy, 10);
  r[10] = (int)ratio(s->ring_energy[1], s->energy, 10);
  r[11] = (int)ratio(s->ring_energy[2], s->energy, 10);
  r[12] = s->n_cells;
  r[13] = s->n_ring[1];
  r[14] = s->n_ring[2];
  r[15] = aa_cell_u(s->seed);
  r[16] = aa_cell_v(s->seed);
  r[17] = s->rank;
  r[18] = x->n_seeds;
  r[19] = x->overflow;
  r[20] = s->link_error;
  r[21] = aa_plog((uint64_t)x->total);
  r[22] = aa_plog((uint64_t)x->unclustered);
  r[23] = s->n_saturated;

  for (i = 0; i < AA_NUM_FEAT; i++) {
    int base = AA_OFS_FEAT + 5 * i;
    int64_t offset = aa_bank_const(bank, base);
    int64_t scale = aa_bank_const(bank, base + 2);
    int shift = (int)aa_bank_const(bank, base + 4);
    int clipped = 0;
#ifdef AA_NO_SHAPE
    if (is_shape(i)) {
      r[i] = 0;
      s->feat[i] = 0;
      continue;
    }
#else
    (void)is_shape;
#endif
    s->feat[i] = (int)aa_sat(aa_rhe(((int64_t)r[i] - offset) * scale, shift), -512, 511, &clipped);
    if (clipped) s->flags |= AA_FLAG_FEAT_SAT;
  }
}

/* Requantize one accumulator */
static int64_t requantize(const uint8_t *bank, aa_slot *s, int group, int64_t acc, int64_t lo, int64_t hi,
                          int *clipped) {
  int64_t mult = aa_bank_const(bank, group + 2);
  if (acc > s->acc_peak) s->acc_peak = acc;
  if (-acc > s->acc_peak) s->acc_peak = -acc;
  int shift = (int)aa_bank_const(bank, group + 4);
  return aa_sat(aa_rhe(acc * mult, shift), lo, hi, clipped);
}

/* Layer one, layer two and the head */
void aa_network(const uint8_t *bank, aa_slot *s) {
  int i, j, clipped;
  int64_t acc;

  memset(s->act1, 0, sizeof(s->act1));
  memset(s->act2, 0, sizeof(s->act2));
  s->z = 0;
  s->z_product = 0;
  s->z_shift = 0;
  s->q = 0;
  s->du = 0;
  s->dv = 0;
  s->pos_product[0] = s->pos_product[1] = 0;
  s->pos_shift[0] = s->pos_shift[1] = 0;
  s->acc_peak = 0;
  if (!s->valid) return;

  /* Layer one */
  clipped = 0;
  for (j = 0; j < AA_L1_N; j++) {
    int group = AA_OFS_L1R + AA_REQ_STRIDE * j;
    int64_t value;
    acc = aa_bank_const(bank, group);
    for (i = 0; i < AA_L1_IN; i++) acc += aa_bank_const(bank, AA_OFS_L1W + 24 * j + i) * s->feat[i];
    value = requantize(bank, s, group, acc, -512, 511, &clipped);
    s->act1[j] = value > 0 ? (int)value : 0;
  }
  if (clipped) s->flags |= AA_FLAG_L1_SAT;

  /* Layer two */
  clipped = 0;
  for (j = 0; j < AA_L2_N; j++) {
    int group = AA_OFS_L2R + AA_REQ_STRIDE * j;
    int64_t value;
    acc = aa_bank_const(bank, group);
    for (i = 0; i < AA_L2_IN; i++) acc += aa_bank_const(bank, AA_OFS_L2W + 32 * j + i) * s->act1[i];
    value = requantize(bank, s, group, acc, -512, 511, &clipped);
    s->act2[j] = value > 0 ? (int)value : 0;
  }
  if (clipped) s->flags |= AA_FLAG_L2_SAT;

  /* Head: log correction, quality and the position corrections */
  for (j = 0; j < AA_HEAD_N; j++) {
    int group = aa_head_group(j);
    int row = aa_head_row(j);
    int64_t product = 0;
    acc = aa_bank_const(bank, group);
    for (i = 0; i < AA_HEAD_IN; i++) acc += aa_bank_const(bank, row + i) * s->act2[i];
    product = acc * aa_bank_const(bank, group + 2);
    clipped = 0;
    if (j == AA_HEAD_CORR) {
      s->z_product = product;
      s->z_shift = (int)aa_bank_const(bank, group + 4);
      s->z = (int)requantize(bank, s, group, acc, -32768, 32767, &clipped);
      if (clipped) s->flags |= AA_FLAG_EXP_CLAMP;
    } else if (j == AA_HEAD_QUAL) {
      s->q = (int)requantize(bank, s, group, acc, -512, 511, &clipped);
      if (clipped) s->flags |= AA_FLAG_HEAD_SAT;
    } else {
      int axis = j - AA_HEAD_DU;
      int value = (int)requantize(bank, s, group, acc, AA_POS_MIN, AA_POS_MAX, &clipped);
      s->pos_product[axis] = product;
      s->pos_shift[axis] = (int)aa_bank_const(bank, group + 4);
      if (axis == 0)
        s->du = value;
      else
        s->dv = value;
      if (clipped) s->flags |= AA_FLAG_POS_SAT;
    }
  }
}

/* Corrected centroid of the cluster word */
static void position(aa_slot *s) {
  s->u = 0;
  s->v = 0;
  if (!s->valid) return;
  s->u = aa_centroid(s->ubar, s->du);
  s->v = aa_centroid(s->vbar, s->dv);
}

/* Corrected energy */
static void correct(const uint8_t *bank, aa_slot *s) {
  int eshift = (int)aa_bank_const(bank, AA_OFS_ESHIFT);
  int clipped = 0;

  s->eout = 0;
  s->factor = 0;
  if (!s->valid) return;
  s->factor = aa_exp_factor(s->z);
  s->eout = aa_exp_correct(s->energy, s->z, eshift, &clipped);
  if (clipped) s->flags |= AA_FLAG_OUT_SAT;
}

static int word_before(const aa_slot *a, const aa_slot *b) {
  if (a->eout != b->eout) return a->eout > b->eout;
  return a->rank < b->rank;
}

/* Quality cut, ordering and packing */
void aa_pack(const uint8_t *bank, aa_crossing *x) {
  int64_t qthr = aa_bank_const(bank, AA_OFS_QTHR);
  aa_slot *order[AA_NUM_CLUS];
  int kept = 0;
  int layer_sat = 0, exp_clamp = 0, quality_cut = 0;
  int i, k;
  uint32_t header;

  for (k = 0; k < AA_NUM_CLUS; k++) {
    aa_slot *s = &x->slot[k];
    s->kept = 0;
    s->word_index = 0;
    s->word = 0;
    if (!s->valid) continue;
    if (s->flags & AA_FLAG_LAYER_ANY) layer_sat = 1;
    if (s->flags & AA_FLAG_EXP_CLAMP) exp_clamp = 1;
    if (s->q >= qthr) {
      s->kept = 1;
      order[kept++] = s;
    } else {
      quality_cut = 1;
    }
  }

  /* Order kept clusters by energy, then rank */
  for (i = 1; i < kept; i++) {
    aa_slot *s = order[i];
    for (k = i; k > 0 && word_before(s, order[k - 1]); k--) order[k] = order[k - 1];
    order[k] = s;
  }

  x->words[1] = x->words[2] = x->words[3] = 0;
  for (i = 0; i < kept; i++) {
    aa_slot *s = order[i];
    s->word_index = i + 1;
    s->word = ((uint32_t)s->eout << 16) | ((uint32_t)s->u << 10) | ((uint32_t)s->v << 4) |
              ((s->flags & AA_FLAG_LAYER_ANY) ? 8u : 0u) |
              ((s->flags & AA_FLAG_EXP_CLAMP) ? 4u : 0u) | (x->overflow ? 2u : 0u) |
              (s->link_error ? 1u : 0u);
    x->words[i + 1] = s->word;
  }

  header = ((uint32_t)(x->bc & 0xFFF) << AA_HDR_BC_LSB) | (1u << AA_HDR_VALID);
  header |= (uint32_t)x->bank << AA_HDR_BANK;
  header |= (uint32_t)kept << AA_HDR_NCLUS_LSB;
  header |= (uint32_t)(x->link_error_any != 0) << AA_HDR_LINK_ERR;
  header |= (uint32_t)(x->misaligned_any != 0) << AA_HDR_MISALIGNED;
  header |= (uint32_t)(x->cell_sat_any != 0) << AA_HDR_CELL_SAT;
  header |= (uint32_t)(x->overflow != 0) << AA_HDR_SEED_OVF;
  header |= (uint32_t)layer_sat << AA_HDR_LAYER_SAT;
  header |= (uint32_t)exp_clamp << AA_HDR_EXP_CLAMP;
  header |= (uint32_t)quality_cut << AA_HDR_QCUT;
  header |= (uint32_t)(x->test_pattern != 0) << AA_HDR_TEST_PATTERN;
  header |= (uint32_t)(x->bc0 != 0) << AA_HDR_BC0;
  x->words[0] = header;
}

/* Everything after the link stage, with the bank of the crossing */
void aa_datapath(const uint8_t *bank, aa_crossing *x) {
  int k;
  aa_calibrate(bank, x);
  aa_seed(bank, x);
  aa_cluster(bank, x);
  for (k = 0; k < AA_NUM_CLUS; k++) {
    aa_features(bank, x, &x->slot[k]);
    aa_network(bank, &x->slot[k]);
    correct(bank, &x->slot[k]);
    position(&x->slot[k]);
  }
  aa_pack(bank, x);
}
