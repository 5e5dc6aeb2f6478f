/* Synthetic shower generator */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "aa_model.h"
#include "svdpi.h"

#define MODE_PHYSICS 0
#define MODE_FULL 1
#define MODE_EMPTY 2
#define MODE_MAX_EXPONENT 3
#define MODE_RANDOM 4

#define RAW_MAX 245760.0
#define NOISE_SIGMA 2.0
#define PILEUP_MEAN 25.0
#define PROFILE_RADIUS 3

struct aa_shower {
  uint64_t state;
  int mode;
  uint64_t events;
  int truth_count;
  int truth_centre[AA_SHOWER_TRUTH_MAX];
  double truth_total[AA_SHOWER_TRUTH_MAX];
};

/* Random numbers (splitmix64) */
static uint64_t next_u64(aa_shower *g) {
  uint64_t z = (g->state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double uniform(aa_shower *g) { return (double)(next_u64(g) >> 11) * (1.0 / 9007199254740992.0); }

static int below(aa_shower *g, int limit) { return (int)(next_u64(g) % (uint64_t)limit); }

static double gaussian(aa_shower *g) {
  double a = uniform(g), b = uniform(g);
  if (a < 1e-300) a = 1e-300;
  return sqrt(-2.0 * log(a)) * cos(6.283185307179586 * b);
}

static double log_uniform(aa_shower *g, double lo, double hi) {
  return exp(log(lo) + (log(hi) - log(lo)) * uniform(g));
}

/* Largest code whose raw value does not exceed the energy */
int aa_encode_cell(int64_t raw) {
  int p, e, m;
  if (raw <= 0) return 0;
  if (raw > (int64_t)RAW_MAX) raw = (int64_t)RAW_MAX;
  if (raw < 8) return (int)raw;
  p = aa_log2_floor((uint64_t)raw);
  e = p - 2;
  m = (int)((raw >> (p - 3)) & 7);
  return (e << 3) | m;
}

aa_shower *aa_shower_create(uint32_t seed, int mode) {
  aa_shower *g = (aa_shower *)calloc(1, sizeof(aa_shower));
  if (!g) return NULL;
  g->state = 0x5DEECE66Dull ^ ((uint64_t)seed << 17) ^ (uint64_t)mode;
  g->mode = mode;
  return g;
}

void aa_shower_destroy(aa_shower *g) { free(g); }

/* Add one shower whose cell energy decays with hexagonal distance */
static void add_shower(aa_shower *g, double energy[AA_NUM_CELLS], int centre, double total,
                       double widest) {
  double decay = 0.45 + (widest - 0.45) * uniform(g);
  double norm = 1.0 + 6.0 * exp(-1.0 / decay) + 12.0 * exp(-2.0 / decay) + 18.0 * exp(-3.0 / decay);
  int i;
  if (g->truth_count < AA_SHOWER_TRUTH_MAX) {
    g->truth_centre[g->truth_count] = centre;
    g->truth_total[g->truth_count] = total;
    g->truth_count++;
  }
  for (i = 0; i < AA_NUM_CELLS; i++) {
    int distance = aa_hex_distance(centre, i);
    if (distance <= PROFILE_RADIUS) energy[i] += total * exp(-distance / decay) / norm;
  }
}

static void add_noise_and_pileup(aa_shower *g, double energy[AA_NUM_CELLS]) {
  int i, pileup = below(g, 4);
  for (i = 0; i < AA_NUM_CELLS; i++) energy[i] += NOISE_SIGMA * gaussian(g);
  for (i = 0; i < pileup; i++) energy[below(g, AA_NUM_CELLS)] += -PILEUP_MEAN * log(1.0 - uniform(g));
}

/* Centres at least three steps apart */
static int place_centres(aa_shower *g, int centre[], int count) {
  int placed = 0, attempts = 0, k;
  while (placed < count && attempts < 1000) {
    int candidate = below(g, AA_NUM_CELLS), apart = 1;
    attempts++;
    for (k = 0; k < placed; k++)
      if (aa_hex_distance(candidate, centre[k]) < 3) apart = 0;
    if (apart) centre[placed++] = candidate;
  }
  return placed;
}

void aa_shower_codes(aa_shower *g, uint8_t codes[AA_NUM_CELLS]) {
  double energy[AA_NUM_CELLS];
  int centre[4];
  int i, k, count;
  double base;

  memset(energy, 0, sizeof(energy));
  g->events++;
  g->truth_count = 0;
  switch (g->mode) {
    case MODE_PHYSICS:
      count = 1 + below(g, 3);
      for (k = 0; k < count; k++)
        add_shower(g, energy, below(g, AA_NUM_CELLS), log_uniform(g, 40.0, 150000.0), 0.9);
      add_noise_and_pileup(g, energy);
      break;

    case MODE_FULL:
      /* Keep the showers within a factor of three, so no tail buries another centre */
      count = place_centres(g, centre, 3 + below(g, 2));
      base = log_uniform(g, 5000.0, 60000.0);
      for (k = 0; k < count; k++) add_shower(g, energy, centre[k], base * (0.6 + uniform(g)), 0.7);
      add_noise_and_pileup(g, energy);
      for (i = 0; i < AA_NUM_CELLS; i++)
        if (energy[i] < 1.0) energy[i] = 1.0 + below(g, 4);
      break;

    case MODE_EMPTY:
      break;

    case MODE_MAX_EXPONENT:
      /* Every other event has all mantissas at seven, so every cell ties */
      for (i = 0; i < AA_NUM_CELLS; i++) codes[i] = (uint8_t)((15 << 3) | ((g->events & 1) ? 7 : below(g, 8)));
      return;

    default:
      for (i = 0; i < AA_NUM_CELLS; i++) codes[i] = (uint8_t)below(g, 128);
      return;
  }

  for (i = 0; i < AA_NUM_CELLS; i++) codes[i] = (uint8_t)aa_encode_cell((int64_t)floor(energy[i] + 0.5));
}

/* Centre cells and energies of the showers of the last event */
int aa_shower_truth(const aa_shower *g, int centre[AA_SHOWER_TRUTH_MAX], double total[AA_SHOWER_TRUTH_MAX]) {
  int k;
  for (k = 0; k < g->truth_count; k++) {
    centre[k] = g->truth_centre[k];
    total[k] = g->truth_total[k];
  }
  return g->truth_count;
}

#ifdef __cplusplus
extern "C" {
#endif

/* DPI entry points */
void *aa_shower_new(int seed, int mode) { return aa_shower_create((uint32_t)seed, mode); }

void aa_shower_next(void *gen, svBitVecVal *codes) {
  uint8_t cell[AA_NUM_CELLS];
  int i;
  aa_shower_codes((aa_shower *)gen, cell);
  for (i = 0; i < 11; i++) codes[i] = 0;
  for (i = 0; i < AA_NUM_CELLS; i++) {
    int bit = 7 * i;
    codes[bit / 32] |= (svBitVecVal)cell[i] << (bit % 32);
    if (bit % 32 > 25) codes[bit / 32 + 1] |= (svBitVecVal)cell[i] >> (32 - bit % 32);
  }
}

#ifdef __cplusplus
}
#endif
