/* Calibration, seeding and clustering */
#include <string.h>

#include "aa_model.h"

static uint64_t neighbour_row(const uint8_t *bank, int cell) {
  return (uint64_t)aa_bank_const(bank, AA_OFS_NBR + 6 * cell);
}

/* Calibrate cells, saturate, suppress below threshold */
void aa_calibrate(const uint8_t *bank, aa_crossing *x) {
  int i;
  x->total = 0;
  x->cell_sat_any = 0;
  for (i = 0; i < AA_NUM_CELLS; i++) {
    int64_t raw = aa_decode_cell(x->code[i]);
    int64_t gain = aa_bank_const(bank, AA_OFS_GAIN + 2 * i);
    int64_t thr = aa_bank_const(bank, AA_OFS_THR + 3 * i);
    int64_t energy = aa_rhe(raw * gain, 11);
    x->saturated[i] = 0;
    if (energy > AA_E_MAX) {
      energy = AA_E_MAX;
      x->saturated[i] = 1;
      x->cell_sat_any = 1;
    }
    if (energy < thr) energy = 0;
    x->energy[i] = energy;
    x->total += energy;
  }
  x->total &= AA_SUM_MASK;
}

/* Rank order: higher energy first, then lower index */
static int ranks_before(const aa_crossing *x, int a, int b) {
  if (x->energy[a] != x->energy[b]) return x->energy[a] > x->energy[b];
  return a < b;
}

/* Find local maxima and keep the three highest */
void aa_seed(const uint8_t *bank, aa_crossing *x) {
  int64_t seed_thr = aa_bank_const(bank, AA_OFS_SEED_THR);
  int candidate[AA_NUM_CELLS];
  int count = 0;
  int i, j, k;

  for (i = 0; i < AA_NUM_CELLS; i++) {
    uint64_t row = neighbour_row(bank, i);
    int is_max = x->energy[i] != 0 && x->energy[i] >= seed_thr;
    for (j = 0; j < AA_NUM_CELLS && is_max; j++) {
      if (j == i || !((row >> j) & 1)) continue;
      if (!(x->energy[i] > x->energy[j] || (x->energy[i] == x->energy[j] && i < j))) is_max = 0;
    }
    if (is_max) candidate[count++] = i;
  }

  /* Sort candidates into rank order */
  for (i = 1; i < count; i++) {
    int cell = candidate[i];
    for (k = i; k > 0 && ranks_before(x, cell, candidate[k - 1]); k--)
      candidate[k] = candidate[k - 1];
    candidate[k] = cell;
  }

  x->candidates = count;
  x->overflow = count > AA_NUM_CLUS;
  x->n_seeds = count > AA_NUM_CLUS ? AA_NUM_CLUS : count;
  for (k = 0; k < AA_NUM_CLUS; k++) {
    memset(&x->slot[k], 0, sizeof(aa_slot));
    x->slot[k].rank = k;
    x->slot[k].seed = -1;
    if (k < count) {
      x->slot[k].valid = 1;
      x->slot[k].seed = candidate[k];
    }
  }
}

/* Ring label of a cell in the footprint of seed s: 0, 1, 2, or -1 outside */
static void footprint(const uint8_t *bank, int seed, int label[AA_NUM_CELLS]) {
  uint64_t ring1 = neighbour_row(bank, seed) & ~((uint64_t)1 << seed);
  uint64_t ring2 = 0;
  int i;
  for (i = 0; i < AA_NUM_CELLS; i++)
    if ((ring1 >> i) & 1) ring2 |= neighbour_row(bank, i);
  ring2 &= ~ring1 & ~((uint64_t)1 << seed);
  for (i = 0; i < AA_NUM_CELLS; i++) {
    if (i == seed)
      label[i] = 0;
    else if ((ring1 >> i) & 1)
      label[i] = 1;
    else if ((ring2 >> i) & 1)
      label[i] = 2;
    else
      label[i] = -1;
  }
}

/* Assign cells to seeds and form the cluster sums */
void aa_cluster(const uint8_t *bank, aa_crossing *x) {
  int label[AA_NUM_CLUS][AA_NUM_CELLS];
  int i, k;

  for (k = 0; k < AA_NUM_CLUS; k++) {
    if (x->slot[k].valid)
      footprint(bank, x->slot[k].seed, label[k]);
    else
      for (i = 0; i < AA_NUM_CELLS; i++) label[k][i] = -1;
  }

  /* Seed cells first, then the lowest rank whose footprint holds the cell */
  for (i = 0; i < AA_NUM_CELLS; i++) {
    x->owner[i] = -1;
    x->ring[i] = -1;
    for (k = 0; k < AA_NUM_CLUS; k++) {
      if (x->slot[k].valid && x->slot[k].seed == i) {
        x->owner[i] = k;
        x->ring[i] = 0;
      }
    }
    for (k = 0; k < AA_NUM_CLUS && x->owner[i] < 0; k++) {
      if (label[k][i] >= 0) {
        x->owner[i] = k;
        x->ring[i] = label[k][i];
      }
    }
  }

  /* Link-error flag over the whole footprint */
  for (k = 0; k < AA_NUM_CLUS; k++) {
    for (i = 0; i < AA_NUM_CELLS; i++)
      if (x->slot[k].valid && label[k][i] >= 0 && ((x->bad_links >> (i / AA_CELLS_PER_LINK)) & 1))
        x->slot[k].link_error = 1;
  }

  /* Sums, counts and moments */
  for (i = 0; i < AA_NUM_CELLS; i++) {
    aa_slot *s;
    int64_t e = x->energy[i];
    int u = aa_cell_u(i), v = aa_cell_v(i);
    if (x->owner[i] < 0) continue;
    s = &x->slot[x->owner[i]];
    s->energy += e;
    s->ring_energy[x->ring[i]] += e;
    if (e != 0) {
      s->n_cells++;
      s->n_ring[x->ring[i]]++;
    }
    if (x->saturated[i]) s->n_saturated++;
    s->sum_u += e * u;
    s->sum_v += e * v;
    s->sum_uu += e * u * u;
    s->sum_vv += e * v * v;
    s->sum_uv += e * u * v;
  }

  x->unclustered = x->total;
  for (k = 0; k < AA_NUM_CLUS; k++) x->unclustered -= x->slot[k].energy;
}
