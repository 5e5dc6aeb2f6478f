/* Seeding, clustering and feature entry points for unit benches */
#include <string.h>

#include "aa_model.h"

#define AA_UNIT_RING_CODES (AA_NUM_CLUS * AA_NUM_CELLS)

static uint8_t unit_bank[AA_BANK_SIZE];
static aa_crossing unit_crossing;

/* Store one constant at the start of its field */
static void put_constant(int offset, uint64_t value) {
  aa_field field;
  if (aa_bank_field(offset, &field)) aa_bank_put(unit_bank, &field, value);
}

/* Bank with the given neighbour table and seed threshold */
static void load_clu(const long long *rows, int threshold) {
  int i;
  aa_bank_reset(unit_bank);
  put_constant(AA_OFS_SEED_THR, (uint64_t)threshold);
  for (i = 0; i < AA_NUM_CELLS; i++) put_constant(AA_OFS_NBR + 6 * i, (uint64_t)rows[i]);
}

static void load_energies(const int *energy) {
  int i;
  memset(&unit_crossing, 0, sizeof(unit_crossing));
  for (i = 0; i < AA_NUM_CELLS; i++) unit_crossing.energy[i] = energy[i];
}

#ifdef __cplusplus
extern "C" {
#endif

/* Seeds in rank order, -1 for an empty slot; returns the candidate count */
int aa_unit_seed(const int *energy, const long long *rows, int threshold, int *seed) {
  int k;
  load_clu(rows, threshold);
  load_energies(energy);
  aa_seed(unit_bank, &unit_crossing);
  for (k = 0; k < AA_NUM_CLUS; k++) seed[k] = unit_crossing.slot[k].valid ? unit_crossing.slot[k].seed : -1;
  return unit_crossing.candidates;
}

/*
 * Footprints and ownership of given seeds. ring holds the aa_clus ring code of
 * every slot and cell (0 outside, 1 to 3 for rings 0 to 2 of the owner),
 * sums holds E, E0, E1 and E2 and counts holds N, N1, N2 and Nsat per slot.
 */
void aa_unit_cluster(const int *energy, const int *saturated, int total, int bad_links,
                     const long long *rows, const int *seed, int *ring, long long *sums, int *counts,
                     int *link_error, int *unclustered) {
  int i, k;
  load_clu(rows, 0);
  load_energies(energy);
  for (i = 0; i < AA_NUM_CELLS; i++) unit_crossing.saturated[i] = saturated[i];
  unit_crossing.total = total;
  unit_crossing.bad_links = (uint16_t)bad_links;
  for (k = 0; k < AA_NUM_CLUS; k++) {
    unit_crossing.slot[k].rank = k;
    unit_crossing.slot[k].valid = seed[k] >= 0;
    unit_crossing.slot[k].seed = seed[k];
    if (seed[k] >= 0) unit_crossing.n_seeds++;
  }
  aa_cluster(unit_bank, &unit_crossing);
  for (k = 0; k < AA_NUM_CLUS; k++) {
    aa_slot *s = &unit_crossing.slot[k];
    for (i = 0; i < AA_NUM_CELLS; i++)
      ring[k * AA_NUM_CELLS + i] = unit_crossing.owner[i] == k ? unit_crossing.ring[i] + 1 : 0;
    sums[4 * k] = s->energy & AA_SUM_MASK;
    sums[4 * k + 1] = s->ring_energy[0] & AA_SUM_MASK;
    sums[4 * k + 2] = s->ring_energy[1] & AA_SUM_MASK;
    sums[4 * k + 3] = s->ring_energy[2] & AA_SUM_MASK;
    counts[4 * k] = s->n_cells;
    counts[4 * k + 1] = s->n_ring[1];
    counts[4 * k + 2] = s->n_ring[2];
    counts[4 * k + 3] = s->n_saturated;
    link_error[k] = s->link_error;
  }
  *unclustered = (int)(unit_crossing.unclustered & AA_SUM_MASK);
}

/*
 * Standardized features of the aa_clus record of one crossing. ring uses the
 * codes of aa_unit_cluster, sums and counts the same order. The weighted sums
 * run over the cells that carry a ring code of the slot. feat and raw receive
 * 24 standardized and raw features per slot, clip the direction of each clip
 * (1 high, -1 low, 0 none), and flags, ubar and vbar one value per slot.
 */
void aa_unit_features(const int *energy, const int *ring, const int *seed, const long long *sums,
                      const int *counts, const int *link_error, int total, int unclustered, int overflow,
                      const int *offset, const int *scale, const int *shift, int *feat, int *raw,
                      int *clip, int *flags, int *ubar, int *vbar) {
  int i, k;
  aa_bank_reset(unit_bank);
  for (i = 0; i < AA_NUM_FEAT; i++) {
    put_constant(AA_OFS_FEAT + 5 * i, (uint64_t)(uint16_t)offset[i]);
    put_constant(AA_OFS_FEAT + 5 * i + 2, (uint64_t)scale[i]);
    put_constant(AA_OFS_FEAT + 5 * i + 4, (uint64_t)shift[i]);
  }
  load_energies(energy);
  unit_crossing.total = total;
  unit_crossing.unclustered = unclustered;
  unit_crossing.overflow = overflow;
  for (k = 0; k < AA_NUM_CLUS; k++)
    if (seed[k] >= 0) unit_crossing.n_seeds++;

  for (k = 0; k < AA_NUM_CLUS; k++) {
    aa_slot *s = &unit_crossing.slot[k];
    s->rank = k;
    s->valid = seed[k] >= 0;
    s->seed = seed[k];
    s->energy = sums[4 * k];
    s->ring_energy[0] = sums[4 * k + 1];
    s->ring_energy[1] = sums[4 * k + 2];
    s->ring_energy[2] = sums[4 * k + 3];
    s->n_cells = counts[4 * k];
    s->n_ring[1] = counts[4 * k + 1];
    s->n_ring[2] = counts[4 * k + 2];
    s->n_saturated = counts[4 * k + 3];
    s->link_error = link_error[k];
    for (i = 0; i < AA_NUM_CELLS; i++) {
      int64_t e = energy[i];
      int u = aa_cell_u(i), v = aa_cell_v(i);
      if (ring[k * AA_NUM_CELLS + i] == 0) continue;
      s->sum_u += e * u;
      s->sum_v += e * v;
      s->sum_uu += e * u * u;
      s->sum_vv += e * v * v;
      s->sum_uv += e * u * v;
    }
    aa_features(unit_bank, &unit_crossing, s);
    for (i = 0; i < AA_NUM_FEAT; i++) {
      int64_t value = aa_rhe(((int64_t)s->raw_feat[i] - offset[i]) * scale[i], shift[i]);
      feat[k * AA_NUM_FEAT + i] = s->feat[i];
      raw[k * AA_NUM_FEAT + i] = s->raw_feat[i];
      clip[k * AA_NUM_FEAT + i] = !s->valid ? 0 : value > 511 ? 1 : value < -512 ? -1 : 0;
#ifdef AA_NO_SHAPE
      if (i >= AA_SHAPE_FIRST && i <= AA_SHAPE_LAST) clip[k * AA_NUM_FEAT + i] = 0;
#endif
    }
    flags[k] = s->valid ? s->flags : 0;
    ubar[k] = s->valid ? s->ubar : 0;
    vbar[k] = s->valid ? s->vbar : 0;
  }
}

#ifdef __cplusplus
}
#endif
