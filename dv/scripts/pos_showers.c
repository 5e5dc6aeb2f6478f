/* Cluster table of generated showers */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "aa_model.h"

/* Nearest shower centre to the seed, the larger shower on a tie */
static int match_truth(int seed, const int centre[], const double total[], int count, int *distance) {
  int best = -1, k;
  *distance = -1;
  for (k = 0; k < count; k++) {
    int d = aa_hex_distance(seed, centre[k]);
    if (best < 0 || d < *distance || (d == *distance && total[k] > total[best])) {
      best = k;
      *distance = d;
    }
  }
  return best;
}

int main(int argc, char **argv) {
  static uint8_t bank[AA_BANK_SIZE];
  aa_shower *generator;
  aa_crossing x;
  long target, written = 0, event = 0;
  unsigned seed;
  int mode, i, k;

  if (argc != 5) {
    fprintf(stderr, "usage: %s BANK SEED MODE CLUSTERS\n", argv[0]);
    return 2;
  }
  if (aa_bank_load_file(bank, argv[1]) < 0) {
    fprintf(stderr, "pos_showers: cannot load bank %s\n", argv[1]);
    return 1;
  }
  seed = (unsigned)strtoul(argv[2], NULL, 0);
  mode = atoi(argv[3]);
  target = atol(argv[4]);
  generator = aa_shower_create(seed, mode);
  if (!generator) return 1;

  printf("event,slot,kept,ubar,vbar,seed_u,seed_v,true_u,true_v,distance,model_u,model_v,model_du,model_dv,raw_energy");
  for (i = 0; i < AA_NUM_FEAT; i++) printf(",f%d", i);
  for (i = 0; i < AA_L2_N; i++) printf(",a%d", i);
  printf("\n");

  /* Run the data path of the model on each event */
  while (written < target) {
    int centre[AA_SHOWER_TRUTH_MAX];
    double total[AA_SHOWER_TRUTH_MAX];
    int count;

    memset(&x, 0, sizeof(x));
    aa_shower_codes(generator, x.code);
    count = aa_shower_truth(generator, centre, total);
    aa_datapath(bank, &x);

    /* Write every valid cluster with its matched shower */
    for (k = 0; k < AA_NUM_CLUS && written < target; k++) {
      const aa_slot *s = &x.slot[k];
      int distance, best;
      if (!s->valid) continue;
      best = match_truth(s->seed, centre, total, count, &distance);
      printf("%ld,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%lld", event, k, s->kept, s->ubar, s->vbar, aa_cell_u(s->seed),
             aa_cell_v(s->seed), best >= 0 ? aa_cell_u(centre[best]) : -1,
             best >= 0 ? aa_cell_v(centre[best]) : -1, distance, s->u, s->v, s->du, s->dv, (long long)s->energy);
      for (i = 0; i < AA_NUM_FEAT; i++) printf(",%d", s->feat[i]);
      for (i = 0; i < AA_L2_N; i++) printf(",%d", s->act2[i]);
      printf("\n");
      written++;
    }
    event++;
  }
  aa_shower_destroy(generator);
  fprintf(stderr, "pos_showers: seed %u mode %d, %ld clusters from %ld events\n", seed, mode, written, event);
  return 0;
}
