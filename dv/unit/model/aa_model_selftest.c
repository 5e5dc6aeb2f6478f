/* Reference model self-test */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "aa_model.h"
#include "svdpi.h"

/* DPI entry points exercised for their packing */
void *aa_model_new(void);
void aa_model_free(void *model);
void aa_model_slot_info(void *model, int slot, svBitVecVal *features, int *raw_energy, int *corr,
                        int *quality, int *valid, int *word_index);
void aa_model_crossing(void *model, const svBitVecVal *links, const svBitVecVal *fcmd,
                       svBit has_strobe, svBitVecVal *words);
svBit aa_model_offphase_strobe(void *model, const svBitVecVal *links, const svBitVecVal *fcmd,
                               svBitVecVal *words);
void *aa_shower_new(int seed, int mode);
void aa_shower_next(void *gen, svBitVecVal *codes);
int aa_model_slot_flags(void *model, int slot);
void aa_model_slot_pos(void *model, int slot, int *ubar, int *vbar, int *du, int *dv, int *u, int *v,
                       svBit *pos_sat);
void aa_model_slot_pos_head(void *model, int slot, long long *du_product, int *du_shift, long long *dv_product,
                            int *dv_shift);
int aa_model_centroid(int mean, int delta);

static int failures;
static int checks;

static void expect(int condition, const char *what, long long got, long long want) {
  checks++;
  if (!condition) {
    failures++;
    if (failures <= 50) printf("  MISMATCH %s: got %lld, expected %lld\n", what, got, want);
  }
}

static void expect_eq(const char *what, long long got, long long want) {
  expect(got == want, what, got, want);
}

/* Link words with good parity, BC field and the given cell codes */
static uint32_t link_word(int bc, const uint8_t *codes) {
  uint32_t word = ((uint32_t)(bc & 7) << 29) | codes[0] | ((uint32_t)codes[1] << 7) |
                  ((uint32_t)codes[2] << 14) | ((uint32_t)codes[3] << 21);
  if (!aa_odd_parity32(word)) word |= 1u << 28;
  return word;
}

static void make_links(int bc, const uint8_t codes[AA_NUM_CELLS], uint32_t links[AA_NUM_LINKS]) {
  int link;
  for (link = 0; link < AA_NUM_LINKS; link++) links[link] = link_word(bc, &codes[4 * link]);
}

/* Fast-command word with odd parity */
static uint8_t fcmd_word(int commands) {
  uint8_t word = (uint8_t)(commands & 0x7F);
  if (!aa_odd_parity8(word)) word |= 0x80;
  return word;
}

/* Crossing from cell energies given directly, default bank */
static void run_energies(const uint8_t *bank, aa_crossing *x, const int64_t *energy) {
  int i;
  memset(x, 0, sizeof(*x));
  for (i = 0; i < AA_NUM_CELLS; i++) {
    x->energy[i] = energy[i];
    x->total += energy[i];
  }
  aa_seed(bank, x);
  aa_cluster(bank, x);
  for (i = 0; i < AA_NUM_CLUS; i++) aa_features(bank, x, &x->slot[i]);
}

static void test_decode(void) {
  static const int code[] = {0x00, 0x07, 0x08, 0x0F, 0x10, 0x32, 0x24, 0x7F};
  static const long long value[] = {0, 7, 8, 15, 16, 320, 96, 245760};
  int k;
  printf("test: cell decode\n");
  for (k = 0; k < 8; k++) expect_eq("decode", aa_decode_cell(code[k]), value[k]);
  for (k = 0; k < 128; k++) expect_eq("encode round trip", aa_encode_cell(aa_decode_cell(k)), k);
}

static void test_rounding(void) {
  printf("test: round half to even and saturation\n");
  expect_eq("rhe(5,1)", aa_rhe(5, 1), 2);
  expect_eq("rhe(7,1)", aa_rhe(7, 1), 4);
  expect_eq("rhe(-5,1)", aa_rhe(-5, 1), -2);
  expect_eq("rhe(-7,1)", aa_rhe(-7, 1), -4);
  expect_eq("rhe(6,2)", aa_rhe(6, 2), 2);
  expect_eq("rhe(10,2)", aa_rhe(10, 2), 2);
  expect_eq("rhe(-6,2)", aa_rhe(-6, 2), -2);
  expect_eq("rhe(-10,2)", aa_rhe(-10, 2), -2);
  expect_eq("rhe(9,2)", aa_rhe(9, 2), 2);
  expect_eq("rhe(11,2)", aa_rhe(11, 2), 3);
  expect_eq("rhe(-9,2)", aa_rhe(-9, 2), -2);
  expect_eq("rhe(-11,2)", aa_rhe(-11, 2), -3);
  expect_eq("rhe(-3,0)", aa_rhe(-3, 0), -3);
  expect_eq("rhe(3<<30,31)", aa_rhe(3LL << 30, 31), 2);
  {
    int clipped = 0;
    expect_eq("sat high", aa_sat(600, -512, 511, &clipped), 511);
    expect_eq("sat high flag", clipped, 1);
    clipped = 0;
    expect_eq("sat inside", aa_sat(-512, -512, 511, &clipped), -512);
    expect_eq("sat inside flag", clipped, 0);
  }
}

static void test_plog(void) {
  printf("test: piecewise-linear log L(x)\n");
  expect_eq("L(0)", aa_plog(0), 0);
  expect_eq("L(1)", aa_plog(1), 16);
  expect_eq("L(2)", aa_plog(2), 32);
  expect_eq("L(3)", aa_plog(3), 40);
  expect_eq("L(16)", aa_plog(16), 80);
  expect_eq("L(17)", aa_plog(17), 81);
  expect_eq("L(31)", aa_plog(31), 95);
  expect_eq("L(400)", aa_plog(400), 153);
  expect_eq("L(2^24-1)", aa_plog(0xFFFFFF), 399);
}

static void test_grid(void) {
  uint64_t want0 = (1ull << 1) | (1ull << 4) | (1ull << 5);
  uint64_t want29 = (1ull << 21) | (1ull << 28) | (1ull << 36);
  uint8_t bank[AA_BANK_SIZE];
  printf("test: grid and default neighbour table\n");
  expect_eq("cell 29 u", aa_cell_u(29), 7);
  expect_eq("cell 29 v", aa_cell_v(29), 4);
  expect_eq("cell 43 u", aa_cell_u(43), 3);
  expect_eq("cell 47 v", aa_cell_v(47), 7);
  expect_eq("row of cell 0", (long long)aa_hex_row(0), (long long)want0);
  expect_eq("row of cell 29", (long long)aa_hex_row(29), (long long)want29);
  aa_bank_reset(bank);
  expect_eq("bank NBR[0]", aa_bank_const(bank, AA_OFS_NBR), (long long)want0);
  expect_eq("bank NBR[29]", aa_bank_const(bank, AA_OFS_NBR + 6 * 29), (long long)want29);
  expect_eq("bank GAIN[47]", aa_bank_const(bank, AA_OFS_GAIN + 2 * 47), 2048);
}

/* Seed 320 in cell 0, 96 in cell 1, worked by hand */
static void test_two_cell_features(void) {
  static const int want[AA_NUM_FEAT] = {154, 148, 120, 0, 14, 0, 11, 0, 0, 787, 236, 0,
                                        2,   1,   0,   0, 0,  0, 1,  0, 0, 154, 0,   0};
  uint8_t bank[AA_BANK_SIZE];
  aa_crossing x;
  int i;
  char name[32];
  printf("test: two-cell cluster features\n");
  aa_bank_reset(bank);
  memset(&x, 0, sizeof(x));
  x.code[0] = 0x32;
  x.code[1] = 0x24;
  aa_datapath(bank, &x);
  expect_eq("seeds", x.n_seeds, 1);
  expect_eq("seed cell", x.slot[0].seed, 0);
  expect_eq("cluster E", x.slot[0].energy, 416);
  for (i = 0; i < AA_NUM_FEAT; i++) {
#ifdef AA_NO_SHAPE
    if (i >= AA_SHAPE_FIRST && i <= AA_SHAPE_LAST) continue;
#endif
    snprintf(name, sizeof(name), "raw feature %d", i);
    expect_eq(name, x.slot[0].raw_feat[i], want[i]);
  }
  expect_eq("centroid u word", (x.slot[0].word >> 10) & 63, 1);
  expect_eq("energy word, exp(0) with E = 416", x.slot[0].word >> 16, 416);
  expect_eq("header NCLUS", (x.words[0] >> AA_HDR_NCLUS_LSB) & 3, 1);
}

static void test_equal_seeds(void) {
  uint8_t bank[AA_BANK_SIZE];
  int64_t energy[AA_NUM_CELLS];
  aa_crossing x;
  printf("test: two equal adjacent seeds and ring assignment\n");
  aa_bank_reset(bank);

  /* Adjacent equal cells: only the lower index is a local maximum */
  memset(energy, 0, sizeof(energy));
  energy[24] = 1000;
  energy[25] = 1000;
  run_energies(bank, &x, energy);
  expect_eq("adjacent: candidates", x.candidates, 1);
  expect_eq("adjacent: seed", x.slot[0].seed, 24);
  expect_eq("adjacent: owner of 25", x.owner[25], 0);
  expect_eq("adjacent: ring of 25", x.ring[25], 1);

  /* Equal seeds two steps apart share cells, which go to rank 0 */
  memset(energy, 0, sizeof(energy));
  energy[24] = 1000;
  energy[26] = 1000;
  energy[25] = 10;
  energy[18] = 20;
  energy[27] = 60;
  energy[33] = 40;
  energy[28] = 50;
  run_energies(bank, &x, energy);
  expect_eq("apart: candidates", x.candidates, 2);
  expect_eq("apart: rank 0 seed", x.slot[0].seed, 24);
  expect_eq("apart: rank 1 seed", x.slot[1].seed, 26);
  expect_eq("apart: owner 26", x.owner[26], 1);
  expect_eq("apart: ring 26", x.ring[26], 0);
  expect_eq("apart: owner 25", x.owner[25], 0);
  expect_eq("apart: ring 25", x.ring[25], 1);
  expect_eq("apart: owner 18", x.owner[18], 0);
  expect_eq("apart: ring 18", x.ring[18], 2);
  expect_eq("apart: owner 33", x.owner[33], 0);
  expect_eq("apart: ring 33", x.ring[33], 2);
  expect_eq("apart: owner 27", x.owner[27], 1);
  expect_eq("apart: ring 27", x.ring[27], 1);
  expect_eq("apart: owner 28", x.owner[28], 1);
  expect_eq("apart: ring 28", x.ring[28], 2);
  expect_eq("apart: E rank 0", x.slot[0].energy, 1000 + 10 + 20 + 40);
  expect_eq("apart: E rank 1", x.slot[1].energy, 1000 + 60 + 50);
}

/* Random neighbour table, not necessarily symmetric */
static void random_neighbours(uint8_t *bank, unsigned *state) {
  aa_field f;
  int i, k;
  for (i = 0; i < AA_NUM_CELLS; i++) {
    uint64_t row = aa_hex_row(i);
    for (k = 0; k < 3; k++) {
      *state = *state * 1103515245u + 12345u;
      row ^= 1ull << ((*state >> 16) % AA_NUM_CELLS);
    }
    aa_bank_field(AA_OFS_NBR + 6 * i, &f);
    aa_bank_put(bank, &f, row);
  }
}

/* Union of the footprints of the valid slots, from the neighbour rows */
static uint64_t footprint_union(const uint8_t *bank, const aa_crossing *x) {
  uint64_t cells = 0;
  int k, i;
  for (k = 0; k < AA_NUM_CLUS; k++) {
    uint64_t ring1;
    if (!x->slot[k].valid) continue;
    ring1 = (uint64_t)aa_bank_const(bank, AA_OFS_NBR + 6 * x->slot[k].seed);
    cells |= ring1 | (1ull << x->slot[k].seed);
    for (i = 0; i < AA_NUM_CELLS; i++)
      if (((ring1 >> i) & 1) && i != x->slot[k].seed) cells |= (uint64_t)aa_bank_const(bank, AA_OFS_NBR + 6 * i);
  }
  return cells & ((1ull << AA_NUM_CELLS) - 1);
}

static void test_invariants(void) {
  uint8_t bank[AA_BANK_SIZE];
  unsigned state = 12345u;
  int mode, event, i, k;
  printf("test: cluster invariants over random crossings\n");
  for (mode = 0; mode <= 4; mode++) {
    aa_shower *g = aa_shower_create(100 + mode, mode);
    int bad = 0, reported = 0;
    for (event = 0; event < 4000; event++) {
      aa_crossing x;
      int64_t sum = 0, outside_energy = 0;
      uint64_t outside;
      int nonzero = 0, counted = 0;
      aa_bank_reset(bank);
      if (event & 1) random_neighbours(bank, &state);
      memset(&x, 0, sizeof(x));
      aa_shower_codes(g, x.code);
      if (mode == 1)
        for (i = 0; i < AA_NUM_CELLS; i++) bad |= x.code[i] == 0;
      aa_datapath(bank, &x);
      for (k = 0; k < AA_NUM_CLUS; k++) {
        sum += x.slot[k].energy;
        counted += x.slot[k].n_cells;
        if (x.slot[k].valid) bad |= x.owner[x.slot[k].seed] != k;
      }
      /* Cells outside every footprint, found here without the model's ownership */
      outside = ~footprint_union(bank, &x);
      for (i = 0; i < AA_NUM_CELLS; i++) {
        nonzero += x.energy[i] != 0;
        if ((outside >> i) & 1) {
          outside_energy += x.energy[i];
          counted += x.energy[i] != 0;
        }
      }
      bad |= sum + outside_energy != x.total;
      bad |= outside_energy != x.unclustered;
      bad |= counted != nonzero;
      if (mode == 1 && !(event & 1)) bad |= (x.n_seeds != 3) << 1;
      if (mode == 2) bad |= (x.n_seeds != 0 || x.words[1] != 0) << 2;
      if (bad && !reported) {
        printf("  mode %d event %d: check mask %d\n", mode, event, bad);
        reported = 1;
      }
    }
    expect_eq("invariants hold", bad, 0);
    aa_shower_destroy(g);
  }
}

/* Relative error of a value with the given fraction bits against exp(z / 2^15) */
static double exp_error(long double value, int fraction, int z) {
  long double exact = exp(ldexp((double)z, -15));
  return (double)fabsl(ldexpl(value, -fraction) / exact - 1.0L);
}

static int trailing_zeros(int64_t value) {
  int count = 0;
  while (value && !(value & 1)) {
    value >>= 1;
    count++;
  }
  return count;
}

/* CORDIC constants and result, the same in every build */
static void test_exp_cordic(void) {
  static const int64_t angle[17] = {9215828, 4285116, 2108178, 1049945, 524459, 262165,
                                    131075,  65536,   32768,   16384,   8192,   4096,
                                    2048,    1024,    512,     256,     128};
  int64_t gain = aa_exp_gain();
  int64_t x_min = INT64_MAX, x_max = 0;
  int zeros_max = 0, worst_z = 0, shift, z;
  double worst = 0.0;

  printf("test: exp constants and CORDIC result over 65,536 inputs\n");
  for (shift = 1; shift <= 17; shift++) expect_eq("A(s)", aa_exp_angle(shift), angle[shift - 1]);
  expect_eq("G", gain, 2532305);
  expect_eq("G odd", gain & 1, 1);

  for (z = -32768; z <= 32767; z++) {
    int64_t x = aa_exp_x(z);
    double error = exp_error((long double)x * gain, 45, z);
    if (x < x_min) x_min = x;
    if (x > x_max) x_max = x;
    if (trailing_zeros(x) > zeros_max) zeros_max = trailing_zeros(x);
    if (error > worst) {
      worst = error;
      worst_z = z;
    }
  }
  printf("  X_19 from %lld to %lld, at most %d trailing zero bits\n", (long long)x_min, (long long)x_max,
         zeros_max);
  printf("  X_19 G / 2^45 worst relative error %.3g (2^%.2f) at z = %d\n", worst, log2(worst), worst_z);
  expect_eq("X_19 smallest", x_min, 5111423);
  expect_eq("X_19 largest", x_max, 37766970);
  expect(zeros_max <= 18, "X_19 with at most 18 trailing zero bits", zeros_max, 18);
  expect(worst < ldexp(1.0, -16), "X_19 G / 2^45 inside the 2^-16 error budget", (long long)(worst * 1e9),
         (long long)(ldexp(1.0, -16) * 1e9));
}

#ifndef AA_NO_EXP
/* Product and corrected energy for a set of raw energies, against C library exp */
static void test_exp_product(void) {
  static const int64_t energy[] = {1, 65535, 65536, 1 << 23, 11767389, (1 << 24) - 1};
  static const int eshift[] = {0, 8, 15};
  const int count = (int)(sizeof(energy) / sizeof(energy[0]));
  int n, z, k;

  printf("test: exp product P and Eout for %d raw energies over 65,536 inputs\n", count);
  expect_eq("FP", aa_exp_fraction_bits(), 45);
  expect_eq("factor is X_19", aa_exp_factor(-12345), aa_exp_x(-12345));

  for (n = 0; n < count; n++) {
    double worst = 0.0;
    int worst_z = 0, misses = 0, ties = 0, bad_eout = 0, bad_flag = 0;
    for (z = -32768; z <= 32767; z++) {
      aa_u128 product = aa_exp_product(energy[n], z);
      double error = exp_error((long double)product / (long double)energy[n], 45, z);
      if (error > worst) {
        worst = error;
        worst_z = z;
      }
      if (error > ldexp(1.0, -14)) {
        misses++;
        printf("  MISS E %lld z %d: relative error %.3g\n", (long long)energy[n], z, error);
      }
      expect(product >> 71 == 0, "P below 2^71", (long long)(product >> 64), 0);

      /* No remainder is exactly half at any k */
      for (k = 0; k < 16; k++) {
        aa_u128 mask = ((aa_u128)1 << (45 + k)) - 1;
        ties += (product & mask) == (aa_u128)1 << (44 + k);
      }

      /* Eout within half an LSB and the budget of the exact value */
      for (k = 0; k < 3; k++) {
        int clipped = 0;
        int eout = aa_exp_correct(energy[n], z, eshift[k], &clipped);
        double exact = ldexp((double)energy[n] * exp(ldexp((double)z, -15)), -eshift[k]);
        double slack = 0.5 + exact * ldexp(1.0, -16);
        if (exact + slack < 65535.5 && (clipped || fabs(eout - exact) > slack)) bad_eout++;
        if (exact - slack > 65535.5 && (!clipped || eout != 65535)) bad_flag++;
        if (clipped && eout != 65535) bad_flag++;
      }
    }
    printf("  E %lld: worst relative error %.3g (2^%.2f) at z = %d, %d inputs above 2^-14\n",
           (long long)energy[n], worst, log2(worst), worst_z, misses);
    expect_eq("inputs above 2^-14", misses, 0);
    expect(worst < ldexp(1.0, -16), "P / (E 2^45) inside the 2^-16 error budget", (long long)(worst * 1e9),
           (long long)(ldexp(1.0, -16) * 1e9));
    expect_eq("exact ties", ties, 0);
    expect_eq("Eout against C library exp", bad_eout, 0);
    expect_eq("Eout clip and OUT saturation", bad_flag, 0);
  }

  /* Fixed values */
  {
    int clipped = 0;
    expect_eq("Eout E 416 z 0", aa_exp_correct(416, 0, 0, &clipped), 416);
    expect_eq("Eout E 65535 z 0", aa_exp_correct(65535, 0, 0, &clipped), 65535);
    expect_eq("no clip at E 65535 z 0", clipped, 0);
    expect_eq("Eout E 0 z 32767", aa_exp_correct(0, 32767, 0, &clipped), 0);
    expect_eq("Eout E max z 32767 k 15", aa_exp_correct((1 << 24) - 1, 32767, 15, &clipped), 1392);
    expect_eq("no clip at E max z 32767 k 15", clipped, 0);
    expect_eq("Eout E max z 32767 k 0", aa_exp_correct((1 << 24) - 1, 32767, 0, &clipped), 65535);
    expect_eq("clip at E max z 32767 k 0", clipped, 1);
  }
}
#else
/* Linear factor, against hand-worked values */
static void test_exp_product(void) {
  int clipped = 0;
  printf("test: linear factor of the AA_NO_EXP build\n");
  expect_eq("FP", aa_exp_fraction_bits(), 15);
  expect_eq("Y at z = -32768", aa_exp_factor(-32768), 0);
  expect_eq("Y at z = 32767", aa_exp_factor(32767), 65535);
  expect_eq("P = E Y", (long long)aa_exp_product(1000, 16384), 49152000);
  expect_eq("E 1000 z 0.5", aa_exp_correct(1000, 16384, 0, &clipped), 1500);
  expect_eq("tie 1.5 rounds to 2", aa_exp_correct(1, 16384, 0, &clipped), 2);
  expect_eq("tie 2.5 rounds to 2", aa_exp_correct(5, -16384, 0, &clipped), 2);
  expect_eq("tie 1.5 after k = 2", aa_exp_correct(6, 0, 2, &clipped), 2);
  expect_eq("no clip so far", clipped, 0);
  expect_eq("E 65535 z 0.5 clips", aa_exp_correct(65535, 16384, 0, &clipped), 65535);
  expect_eq("clip flag", clipped, 1);
}
#endif

static void test_exp(void) {
  test_exp_cordic();
  test_exp_product();
}

/* Lock the model and run a number of empty crossings */
static void run_empty(aa_ref *m, int crossings, uint32_t words[4]) {
  uint8_t codes[AA_NUM_CELLS];
  uint32_t links[AA_NUM_LINKS];
  int k;
  memset(codes, 0, sizeof(codes));
  for (k = 0; k < crossings; k++) {
    make_links(m->bc + 1, codes, links);
    aa_ref_crossing(m, links, 0x80, 1, words);
  }
}

static void test_registers(void) {
  aa_ref *m = aa_ref_new();
  uint8_t codes[AA_NUM_CELLS];
  uint32_t links[AA_NUM_LINKS], words[4];
  int k;
  printf("test: register rules\n");
  memset(codes, 0, sizeof(codes));
  make_links(0, codes, links);
  expect_eq("first strobe locks", aa_ref_offphase_strobe(m, links, 0x80, words), 1);
  expect_eq("ID", aa_ref_i2c_read(m, AA_ADDR_ID), 0xA7);
  expect_eq("ORBIT_LAST low", aa_ref_i2c_read(m, AA_ADDR_ORBIT_LAST), 3563 & 0xFF);
  expect_eq("ORBIT_LAST high", aa_ref_i2c_read(m, AA_ADDR_ORBIT_LAST + 1), 3563 >> 8);

  /* Commit on the last byte */
  expect_eq("bank B byte 0 ack", aa_ref_i2c_write(m, AA_BANK_B_BASE + 0, 0x34), 1);
  expect_eq("held byte not visible", aa_ref_i2c_read(m, AA_BANK_B_BASE + 0), 0x00);
  expect_eq("bank B byte 1 ack", aa_ref_i2c_write(m, AA_BANK_B_BASE + 1, 0xF2), 1);
  expect_eq("committed low", aa_ref_i2c_read(m, AA_BANK_B_BASE + 0), 0x34);
  expect_eq("committed high, bits above width dropped", aa_ref_i2c_read(m, AA_BANK_B_BASE + 1), 0x02);
  for (k = 0; k < 5; k++)
    expect_eq("NBR lower byte taken", aa_ref_i2c_write(m, AA_BANK_B_BASE + AA_OFS_NBR + k, 0x11 * (k + 1)), 1);
  expect_eq("NBR still old after five bytes", aa_bank_const(m->bank[1], AA_OFS_NBR), (long long)aa_hex_row(0));
  expect_eq("NBR last byte taken", aa_ref_i2c_write(m, AA_BANK_B_BASE + AA_OFS_NBR + 5, 0x00), 1);
  expect_eq("NBR row committed from holding lanes", aa_bank_const(m->bank[1], AA_OFS_NBR),
            0x5544332211LL);
  aa_ref_i2c_write(m, AA_ADDR_LINK_MASK, 0xAB);
  expect_eq("LINK_MASK held", aa_ref_i2c_read(m, AA_ADDR_LINK_MASK), 0);
  aa_ref_i2c_write(m, AA_ADDR_LINK_MASK + 1, 0xFF);
  expect_eq("LINK_MASK committed", m->link_mask, 0xFAB);
  aa_ref_i2c_write(m, AA_ADDR_LINK_MASK, 0x00);
  aa_ref_i2c_write(m, AA_ADDR_LINK_MASK + 1, 0x00);

  /* Active bank refused */
  expect_eq("bank A write refused", aa_ref_i2c_write(m, AA_BANK_A_BASE + 4, 0x01), 0);
  expect_eq("CNT_REFUSED", m->counter[AA_CNT_REFUSED], 1);
  expect_eq("WRITE_REFUSED", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 6) & 1, 1);
  expect_eq("unused control address acknowledged", aa_ref_i2c_write(m, 0x0090, 0x5A), 1);

  /* Armed, then swap in crossing n, blocked for ten crossing starts */
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);
  expect_eq("armed refuses inactive bank", aa_ref_i2c_write(m, AA_BANK_B_BASE + 4, 0x01), 0);
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 1, words);
  expect_eq("swap crossing uses bank B", (words[0] >> AA_HDR_BANK) & 1, 1);
  expect_eq("active bank B", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 3) & 1, 1);
  expect_eq("disarmed", aa_ref_i2c_read(m, AA_ADDR_CTRL) & 1, 0);
  expect_eq("CNT_SWAP", m->counter[AA_CNT_SWAP], 1);
  for (k = 0; k < 10; k++) {
    expect_eq("bank A refused inside the window", aa_ref_i2c_write(m, AA_BANK_A_BASE + 4, 0x01), 0);
    expect_eq("WRITE_BLOCKED inside the window", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 5) & 1, 1);
    run_empty(m, 1, words);
  }
  expect_eq("WRITE_BLOCKED after ten crossings", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 5) & 1, 0);
  expect_eq("bank A accepted after ten crossings", aa_ref_i2c_write(m, AA_BANK_A_BASE + 4, 0x01), 1);
  expect_eq("bank B now refused", aa_ref_i2c_write(m, AA_BANK_B_BASE + 4, 0x01), 0);
  expect_eq("CNT_REFUSED total", m->counter[AA_CNT_REFUSED], 13);

  /* Unarmed swap */
  run_empty(m, 0, words);
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 1, words);
  expect_eq("unarmed swap ignored", (words[0] >> AA_HDR_BANK) & 1, 1);
  expect_eq("CNT_UNARMED", m->counter[AA_CNT_UNARMED], 1);
  expect_eq("UNARMED_SWAP", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 7) & 1, 1);

  /* A relock crossing counts as a crossing start of the window */
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 1, words);
  expect_eq("active bank A again", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 3) & 1, 0);
  run_empty(m, 4, words);
  make_links(m->bc + 1, codes, links);
  expect_eq("relock taken", aa_ref_strobe_at_phase(m, links, fcmd_word(AA_FCMD_RESYNC), 9, words), 1);
  run_empty(m, 4, words);
  expect_eq("bank B refused before the tenth start", aa_ref_i2c_write(m, AA_BANK_B_BASE + 4, 0x02), 0);
  run_empty(m, 1, words);
  expect_eq("bank B accepted after the tenth start", aa_ref_i2c_write(m, AA_BANK_B_BASE + 4, 0x02), 1);
  expect_eq("WRITE_BLOCKED after the relocked window", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 5) & 1, 0);

  /* Counter low byte captures the high byte */
  m->counter[AA_CNT_STROBE] = 0x1234;
  expect_eq("counter low", aa_ref_i2c_read(m, AA_ADDR_COUNTERS + 2 * AA_CNT_STROBE), 0x34);
  m->counter[AA_CNT_STROBE] = 0x5678;
  expect_eq("counter high from snapshot", aa_ref_i2c_read(m, AA_ADDR_COUNTERS + 2 * AA_CNT_STROBE + 1), 0x12);
  aa_ref_i2c_write(m, AA_ADDR_CLEAR, 3);
  expect_eq("cleared counter", m->counter[AA_CNT_STROBE], 0);
  expect_eq("cleared sticky status", aa_ref_i2c_read(m, AA_ADDR_STATUS) & 0xC0, 0);
  aa_ref_free(m);
}

/* Bytes of a bank constant in order: a byte above the first is taken only when
   the bank write judged just before it was the byte below it, in the same bank,
   and was taken */
static int bank_refusals(aa_ref *m) { return m->counter[AA_CNT_REFUSED]; }

static void test_bank_order(void) {
  aa_ref *m = aa_ref_new();
  aa_ref *copy;
  uint8_t codes[AA_NUM_CELLS];
  uint32_t links[AA_NUM_LINKS], words[4];
  const int b = AA_BANK_B_BASE, a = AA_BANK_A_BASE;
  int k, refused;
  printf("test: order of the bytes of a bank constant\n");
  memset(codes, 0, sizeof(codes));

  /* After reset no byte has been written, before the lock as after it */
  expect_eq("high byte first after reset refused", aa_ref_i2c_write(m, b + 1, 0x05), 0);
  expect_eq("refusal counted", bank_refusals(m), 1);
  expect_eq("WRITE_REFUSED", aa_ref_i2c_read(m, AA_ADDR_STATUS) & AA_STATUS_WRITE_REFUSED, AA_STATUS_WRITE_REFUSED);
  expect_eq("GAIN[0] keeps its reset value", aa_bank_const(m->bank[1], AA_OFS_GAIN), 0x800);
  expect_eq("low byte before the lock taken", aa_ref_i2c_write(m, b + 0, 0x34), 1);
  expect_eq("high byte after its low byte taken", aa_ref_i2c_write(m, b + 1, 0x02), 1);
  expect_eq("GAIN[0] written before the lock", aa_bank_const(m->bank[1], AA_OFS_GAIN), 0x234);
  make_links(0, codes, links);
  expect_eq("first strobe locks", aa_ref_offphase_strobe(m, links, 0x80, words), 1);
  refused = bank_refusals(m);

  /* The last byte of a constant fills no lane, so the next byte above the first waits for its own low byte */
  expect_eq("high byte after the last byte of another constant", aa_ref_i2c_write(m, b + 3, 0x01), 0);
  expect_eq("GAIN[1] kept", aa_bank_const(m->bank[1], AA_OFS_GAIN + 2), 0x800);

  /* A byte skipped in a three-byte constant */
  expect_eq("THR[0] byte 0", aa_ref_i2c_write(m, b + AA_OFS_THR, 0x11), 1);
  expect_eq("THR[0] byte 2 after byte 0 refused", aa_ref_i2c_write(m, b + AA_OFS_THR + 2, 0x01), 0);
  expect_eq("THR[0] byte 1 after a refused byte refused", aa_ref_i2c_write(m, b + AA_OFS_THR + 1, 0x22), 0);
  expect_eq("THR[0] kept", aa_bank_const(m->bank[1], AA_OFS_THR), 0);

  /* The same for a six-byte row: bytes 0, 1, 4 and 5 */
  aa_ref_i2c_write(m, b + AA_OFS_NBR + 0, 0x11);
  aa_ref_i2c_write(m, b + AA_OFS_NBR + 1, 0x22);
  expect_eq("NBR byte 4 after byte 1 refused", aa_ref_i2c_write(m, b + AA_OFS_NBR + 4, 0x55), 0);
  expect_eq("NBR byte 5 after it refused", aa_ref_i2c_write(m, b + AA_OFS_NBR + 5, 0x00), 0);
  expect_eq("NBR[0] kept", aa_bank_const(m->bank[1], AA_OFS_NBR), (long long)aa_hex_row(0));
  expect_eq("five refusals counted", bank_refusals(m), refused + 5);

  /* Interleaved constants: each high byte follows the other constant's low byte */
  aa_ref_i2c_write(m, b + 4, 0x44);
  aa_ref_i2c_write(m, b + 6, 0x66);
  expect_eq("GAIN[2] high after GAIN[3] low refused", aa_ref_i2c_write(m, b + 5, 0x01), 0);
  expect_eq("GAIN[3] high after a refused byte refused", aa_ref_i2c_write(m, b + 7, 0x01), 0);
  expect_eq("GAIN[2] kept", aa_bank_const(m->bank[1], AA_OFS_GAIN + 4), 0x800);
  expect_eq("GAIN[3] kept", aa_bank_const(m->bank[1], AA_OFS_GAIN + 6), 0x800);

  /* Whole again, in order, from the first byte */
  expect_eq("GAIN[2] low again", aa_ref_i2c_write(m, b + 4, 0x44), 1);
  expect_eq("GAIN[2] high again", aa_ref_i2c_write(m, b + 5, 0x01), 1);
  expect_eq("GAIN[2] written whole", aa_bank_const(m->bank[1], AA_OFS_GAIN + 4), 0x144);

  /* A low byte written twice: the later one commits */
  aa_ref_i2c_write(m, b + 6, 0x01);
  aa_ref_i2c_write(m, b + 6, 0x02);
  expect_eq("high after a repeated low byte", aa_ref_i2c_write(m, b + 7, 0x03), 1);
  expect_eq("GAIN[3] from the later low byte", aa_bank_const(m->bank[1], AA_OFS_GAIN + 6), 0x302);

  /* Reads, control writes and reads of either bank between the bytes do not matter */
  aa_ref_i2c_write(m, b + 8, 0x99);
  aa_ref_i2c_read(m, b + 9);
  aa_ref_i2c_read(m, a + 8);
  aa_ref_i2c_read(m, AA_ADDR_STATUS);
  aa_ref_i2c_write(m, AA_ADDR_LINK_DELAY, 0);
  aa_ref_i2c_write(m, AA_ADDR_LINK_MASK, 0);
  aa_ref_i2c_write(m, AA_ADDR_LINK_MASK + 1, 0);
  aa_ref_i2c_write(m, AA_ADDR_CRC_A, 0x55);
  expect_eq("high byte after reads and control writes", aa_ref_i2c_write(m, b + 9, 0x07), 1);
  expect_eq("GAIN[4] written", aa_bank_const(m->bank[1], AA_OFS_GAIN + 8), 0x799);

  /* A backdoor write is no bank write of the bus */
  aa_ref_i2c_write(m, b + 10, 0x10);
  aa_ref_backdoor_write(m, b + 12, 0x00);
  expect_eq("high byte after a backdoor write", aa_ref_i2c_write(m, b + 11, 0x01), 1);
  expect_eq("GAIN[5] written", aa_bank_const(m->bank[1], AA_OFS_GAIN + 10), 0x110);

  /* Any bank write between the bytes ends the constant: a refused byte of the
     active bank, a one-byte constant and an unused offset */
  refused = bank_refusals(m);
  aa_ref_i2c_write(m, b + 12, 0x12);
  expect_eq("active bank refused", aa_ref_i2c_write(m, a + 40, 0x01), 0);
  expect_eq("high after a refused byte of the other bank", aa_ref_i2c_write(m, b + 13, 0x01), 0);
  aa_ref_i2c_write(m, b + 12, 0x12);
  expect_eq("one-byte constant taken", aa_ref_i2c_write(m, b + AA_OFS_L1W, 0x05), 1);
  expect_eq("high after a one-byte constant", aa_ref_i2c_write(m, b + 13, 0x01), 0);
  aa_ref_i2c_write(m, b + AA_OFS_QTHR, 0x21);
  expect_eq("unused offset taken", aa_ref_i2c_write(m, b + 0x09B5, 0x12), 1);
  expect_eq("QTHR high after an unused offset", aa_ref_i2c_write(m, b + AA_OFS_QTHR + 1, 0x01), 0);
  expect_eq("high byte of an unused offset after its neighbour", aa_ref_i2c_write(m, b + 0x09B6, 0x12), 1);
  expect_eq("four refusals", bank_refusals(m), refused + 4);
  expect_eq("GAIN[6] kept", aa_bank_const(m->bank[1], AA_OFS_GAIN + 12), 0x800);
  expect_eq("QTHR kept", aa_bank_const(m->bank[1], AA_OFS_QTHR), 0);

  /* The clone carries the constant in progress */
  aa_ref_i2c_write(m, b + 14, 0x0E);
  copy = aa_ref_new();
  *copy = *m;
  expect_eq("clone takes the high byte", aa_ref_i2c_write(copy, b + 15, 0x01), 1);
  aa_ref_free(copy);

  /* Case 1: lanes filled by bank B, then a swap between the bytes of a constant of bank A */
  refused = bank_refusals(m);
  expect_eq("GAIN[0] low into lane 0", aa_ref_i2c_write(m, b + 0, 0x4E), 1);
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);
  expect_eq("B1[4] low refused, armed", aa_ref_i2c_write(m, a + AA_OFS_L1R + 5 * 4, 0x14), 0);
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 1, words);
  expect_eq("bank B active", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 3) & 1, 1);
  run_empty(m, 10, words);
  expect_eq("window over", aa_ref_i2c_read(m, AA_ADDR_STATUS) & AA_STATUS_WRITE_BLOCKED, 0);
  expect_eq("B1[4] high after the window refused", aa_ref_i2c_write(m, a + AA_OFS_L1R + 5 * 4 + 1, 0x3C), 0);
  expect_eq("B1[4] keeps 0", aa_bank_const(m->bank[0], AA_OFS_L1R + 5 * 4), 0);
  expect_eq("B1[4] low byte reads 0", aa_ref_i2c_read(m, a + AA_OFS_L1R + 5 * 4), 0);
  expect_eq("B1[4] high byte reads 0", aa_ref_i2c_read(m, a + AA_OFS_L1R + 5 * 4 + 1), 0);
  expect_eq("two refusals", bank_refusals(m), refused + 2);
  expect_eq("B1[4] low whole", aa_ref_i2c_write(m, a + AA_OFS_L1R + 5 * 4, 0x14), 1);
  expect_eq("B1[4] high whole", aa_ref_i2c_write(m, a + AA_OFS_L1R + 5 * 4 + 1, 0x3C), 1);
  expect_eq("B1[4] written whole", aa_bank_const(m->bank[0], AA_OFS_L1R + 5 * 4), 0x3C14);

  /* Case 2: low byte inside the blocked window, high byte after it */
  refused = bank_refusals(m);
  expect_eq("GAIN[0] of bank A low into lane 0", aa_ref_i2c_write(m, a + 0, 0xA5), 1);
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 1, words);
  expect_eq("bank A active", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 3) & 1, 0);
  run_empty(m, 9, words);
  expect_eq("GAIN[33] low refused in the window", aa_ref_i2c_write(m, b + 2 * 33, 0x3C), 0);
  run_empty(m, 1, words);
  expect_eq("GAIN[33] high after the window refused", aa_ref_i2c_write(m, b + 2 * 33 + 1, 0x05), 0);
  expect_eq("GAIN[33] keeps 0x800", aa_bank_const(m->bank[1], AA_OFS_GAIN + 2 * 33), 0x800);
  expect_eq("two refusals in case 2", bank_refusals(m), refused + 2);
  expect_eq("GAIN[33] low whole", aa_ref_i2c_write(m, b + 2 * 33, 0x3C), 1);
  expect_eq("GAIN[33] high whole", aa_ref_i2c_write(m, b + 2 * 33 + 1, 0x05), 1);
  expect_eq("GAIN[33] written whole", aa_bank_const(m->bank[1], AA_OFS_GAIN + 2 * 33), 0x53C);

  /* The byte below, taken in the other bank, does not count: GAIN[7] low into
     bank B, a swap, and its high byte into bank B, now inactive after the window */
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 1, words);
  run_empty(m, 10, words);
  expect_eq("GAIN[7] low into bank A", aa_ref_i2c_write(m, a + 14, 0x77), 1);
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 1, words);
  run_empty(m, 10, words);
  expect_eq("bank A active again", (aa_ref_i2c_read(m, AA_ADDR_STATUS) >> 3) & 1, 0);
  expect_eq("GAIN[7] high into bank B after bank A's low byte", aa_ref_i2c_write(m, b + 15, 0x01), 0);
  expect_eq("GAIN[7] of bank B kept", aa_bank_const(m->bank[1], AA_OFS_GAIN + 14), 0x800);
  expect_eq("GAIN[7] of bank A kept", aa_bank_const(m->bank[0], AA_OFS_GAIN + 14), 0x800);

  /* CLEAR, a relock and a reset: only the reset forgets the constant in progress */
  aa_ref_i2c_write(m, b + 16, 0x16);
  aa_ref_i2c_write(m, AA_ADDR_CLEAR, 3);
  make_links(m->bc + 1, codes, links);
  expect_eq("relock taken", aa_ref_strobe_at_phase(m, links, fcmd_word(AA_FCMD_RESYNC), 5, words), 1);
  expect_eq("high byte after CLEAR and a relock", aa_ref_i2c_write(m, b + 17, 0x01), 1);
  expect_eq("GAIN[8] written", aa_bank_const(m->bank[1], AA_OFS_GAIN + 16), 0x116);
  aa_ref_i2c_write(m, b + 18, 0x18);
  aa_ref_reset(m);
  expect_eq("high byte after a reset", aa_ref_i2c_write(m, b + 19, 0x01), 0);
  expect_eq("refusal after reset counted", bank_refusals(m), 1);
  expect_eq("GAIN[9] keeps its reset value", aa_bank_const(m->bank[1], AA_OFS_GAIN + 18), 0x800);

  /* Auto-increment over the whole bank takes every byte */
  refused = 0;
  for (k = 0; k < AA_BANK_SIZE; k++) refused += !aa_ref_i2c_write(m, b + k, k & 0xFF);
  expect_eq("whole bank in order", refused, 0);
  expect_eq("last constant of the map written", aa_bank_const(m->bank[1], AA_OFS_HRP + 5 + 2),
            (((AA_OFS_HRP + 5 + 3) & 0xFF) << 8 | ((AA_OFS_HRP + 5 + 2) & 0xFF)) & 0xFFF);
  aa_ref_free(m);
}

/* Slow control before the first lock */
static void test_before_lock(void) {
  aa_ref *m = aa_ref_new();
  uint8_t codes[AA_NUM_CELLS];
  uint32_t links[AA_NUM_LINKS], words[4];
  int k;
  printf("test: access before the lock\n");
  memset(codes, 0, sizeof(codes));

  /* Reads give the present values */
  expect_eq("ID unlocked", aa_ref_i2c_read(m, AA_ADDR_ID), AA_ID_VALUE);
  expect_eq("STATUS unlocked", aa_ref_i2c_read(m, AA_ADDR_STATUS), 0);
  for (k = 0; k < AA_NUM_COUNTERS; k++) expect_eq("counter unlocked", aa_ref_i2c_read(m, AA_ADDR_COUNTERS + 2 * k), 0);

  /* Writes commit, the active bank refuses and CNT_REFUSED counts */
  aa_ref_i2c_write(m, AA_ADDR_LINK_DELAY + 2, 5);
  aa_ref_i2c_write(m, AA_ADDR_LINK_DELAY + 3, 5);
  expect_eq("LINK_DELAY2 committed", aa_ref_i2c_read(m, AA_ADDR_LINK_DELAY + 2), 5);
  aa_ref_i2c_write(m, AA_ADDR_LINK_MASK, 0x08);
  aa_ref_i2c_write(m, AA_ADDR_LINK_MASK + 1, 0x00);
  expect_eq("LINK_MASK committed", m->link_mask, 0x008);
  expect_eq("bank B taken", aa_ref_i2c_write(m, AA_BANK_B_BASE + AA_OFS_ESHIFT, 2), 1);
  expect_eq("bank B committed", aa_ref_i2c_read(m, AA_BANK_B_BASE + AA_OFS_ESHIFT), 2);
  expect_eq("bank A refused", aa_ref_i2c_write(m, AA_BANK_A_BASE + AA_OFS_ESHIFT, 2), 0);
  expect_eq("CNT_REFUSED unlocked", aa_ref_i2c_read(m, AA_ADDR_COUNTERS + 2 * AA_CNT_REFUSED), 1);
  expect_eq("STATUS after the refusal", aa_ref_i2c_read(m, AA_ADDR_STATUS), AA_STATUS_WRITE_REFUSED);

  /* An armed swap refuses bank B too and waits for the lock */
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);
  expect_eq("STATUS armed", aa_ref_i2c_read(m, AA_ADDR_STATUS),
            AA_STATUS_WRITE_REFUSED | AA_STATUS_ARMED | AA_STATUS_WRITE_BLOCKED);
  expect_eq("bank B refused while armed", aa_ref_i2c_write(m, AA_BANK_B_BASE + AA_OFS_ESHIFT, 3), 0);
  run_empty(m, 3, words);
  expect_eq("no crossing before the lock", m->crossings_seen, 0);

  /* The locking strobe's own swap command executes the armed swap */
  make_links(0, codes, links);
  expect_eq("lock with a swap", aa_ref_strobe_at_phase(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 0, words), 1);
  expect_eq("locking crossing uses bank B", (words[0] >> AA_HDR_BANK) & 1, 1);
  expect_eq("STATUS after the locking swap", aa_ref_i2c_read(m, AA_ADDR_STATUS),
            AA_STATUS_LOCKED | AA_STATUS_ACTIVE_BANK | AA_STATUS_WRITE_BLOCKED | AA_STATUS_WRITE_REFUSED);
  expect_eq("CNT_SWAP", m->counter[AA_CNT_SWAP], 1);
  expect_eq("delayed link 2 counts its zero word", m->counter[AA_CNT_LINK0 + 2], 1);
  expect_eq("masked link 3 counts nothing", m->counter[AA_CNT_LINK0 + 3], 0);
  aa_ref_free(m);
}

/* Counters of sent crossings: ten crossings late, dropped by a relock */
static void test_sent_counters(void) {
  aa_ref *m = aa_ref_new();
  uint8_t codes[AA_NUM_CELLS];
  uint32_t links[AA_NUM_LINKS], words[4];
  int k;
  printf("test: counters of sent crossings and the fill\n");
  memset(codes, 0, sizeof(codes));
  make_links(0, codes, links);
  aa_ref_offphase_strobe(m, links, 0x80, words);
  for (k = 0; k < AA_NUM_CELLS; k++) {
    aa_ref_i2c_write(m, AA_BANK_B_BASE + 2 * k, 0xFF);
    aa_ref_i2c_write(m, AA_BANK_B_BASE + 2 * k + 1, 0x0F);
  }
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);
  memset(codes, 0x7F, sizeof(codes));
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 1, words);
  expect_eq("header CELL_SAT", (words[0] >> AA_HDR_CELL_SAT) & 1, 1);
  for (k = 0; k < 9; k++) {
    run_empty(m, 1, words);
    expect_eq("CNT_CELL_SAT before send", m->counter[AA_CNT_CELL_SAT], 0);
    expect_eq("FILL_DONE once the lock crossing is sent",
              (aa_ref_i2c_read(m, AA_ADDR_STATUS) & AA_STATUS_FILL_DONE) != 0, k == 8);
  }
  run_empty(m, 1, words);
  expect_eq("CNT_CELL_SAT at send", m->counter[AA_CNT_CELL_SAT], 1);

  /* A relock flushes the crossings in flight */
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, 0x80, 1, words);
  run_empty(m, 3, words);
  make_links(m->bc + 1, codes, links);
  expect_eq("relock taken", aa_ref_offphase_strobe(m, links, fcmd_word(AA_FCMD_RESYNC), words), 1);
  expect_eq("CNT_RESYNC", m->counter[AA_CNT_RESYNC], 1);
  expect_eq("FILL_DONE cleared", aa_ref_i2c_read(m, AA_ADDR_STATUS) & AA_STATUS_FILL_DONE, 0);
  run_empty(m, 20, words);
  expect_eq("flushed crossing never counted, relock crossing counted", m->counter[AA_CNT_CELL_SAT], 2);
  make_links(m->bc + 1, codes, links);
  expect_eq("wrong-phase strobe ignored", aa_ref_offphase_strobe(m, links, 0x80, words), 0);
  expect_eq("CNT_STROBE", m->counter[AA_CNT_STROBE], 1);
  aa_ref_crossing(m, links, 0x00, 0, words);
  expect_eq("missing strobe counted", m->counter[AA_CNT_STROBE], 2);
  aa_ref_crossing(m, links, 0x00, 1, words);
  expect_eq("bad fast-command parity counted", m->counter[AA_CNT_FCMD], 1);
  aa_ref_free(m);
}

/* Link checks: delay, parity, misalignment at BC0 */
static void test_links(void) {
  aa_ref *m = aa_ref_new();
  uint8_t codes[AA_NUM_CELLS];
  uint32_t links[AA_NUM_LINKS], words[4];
  printf("test: link delay, parity and misalignment\n");
  memset(codes, 0x11, sizeof(codes));
  make_links(0, codes, links);
  aa_ref_offphase_strobe(m, links, 0x80, words);
  aa_ref_i2c_write(m, AA_ADDR_LINK_DELAY + 3, 2);
  make_links(1, codes, links);
  aa_ref_crossing(m, links, 0x80, 1, words);
  expect_eq("delay 2 reads a cleared word", (words[0] >> AA_HDR_LINK_ERR) & 1, 1);
  expect_eq("CNT_LINK3", m->counter[AA_CNT_LINK0 + 3], 1);
  make_links(2, codes, links);
  aa_ref_crossing(m, links, 0x80, 1, words);
  expect_eq("delayed word from crossing 0", (words[0] >> AA_HDR_LINK_ERR) & 1, 0);
  expect_eq("CNT_LINK3 after sync-free crossing", m->counter[AA_CNT_LINK0 + 3], 1);
  aa_ref_i2c_write(m, AA_ADDR_LINK_DELAY + 3, 0);

  /* BC0 with preset 5 while the words carry BC 3 */
  aa_ref_i2c_write(m, AA_ADDR_BC0_PRESET, 5);
  aa_ref_i2c_write(m, AA_ADDR_BC0_PRESET + 1, 0);
  make_links(3, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BC0), 1, words);
  expect_eq("BC0 crossing BC", words[0] >> AA_HDR_BC_LSB, 5);
  expect_eq("misaligned header", (words[0] >> AA_HDR_MISALIGNED) & 1, 1);
  expect_eq("MISALIGN0", aa_ref_i2c_read(m, AA_ADDR_MISALIGN), 0x80 | ((3 - 5) & 7));
  expect_eq("misaligned cells zero", m->last.total, 0);
  make_links(6, codes, links);
  aa_ref_crossing(m, links, 0x80, 1, words);
  expect_eq("BC follows the preset", words[0] >> AA_HDR_BC_LSB, 6);
  expect_eq("still misaligned", (words[0] >> AA_HDR_MISALIGNED) & 1, 1);
  make_links(7, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_RESYNC), 1, words);
  expect_eq("resync at phase 0 clears misalignment", (words[0] >> AA_HDR_MISALIGNED) & 1, 0);
  expect_eq("cells back", m->last.total != 0, 1);
  make_links(3, codes, links);
  aa_ref_crossing(m, links, 0x80, 1, words);
  expect_eq("BC error once synchronized", (words[0] >> AA_HDR_LINK_ERR) & 1, 1);
  aa_ref_free(m);
}

/* DPI packing of slot features and shower codes */
static void test_dpi_packing(void) {
  void *model = aa_model_new();
  void *gen = aa_shower_new(3, 4);
  svBitVecVal links[12], fcmd[1], words[4], features[8], codes[11];
  uint8_t cells[AA_NUM_CELLS];
  uint32_t link_words[AA_NUM_LINKS];
  int raw, corr, quality, valid, index, i, k;
  aa_shower *twin = aa_shower_create(3, 4);
  printf("test: DPI packing\n");
  aa_shower_next(gen, codes);
  aa_shower_codes(twin, cells);
  for (i = 0; i < AA_NUM_CELLS; i++) {
    int bit = 7 * i, value = 0;
    for (k = 0; k < 7; k++) value |= (int)((codes[(bit + k) / 32] >> ((bit + k) % 32)) & 1) << k;
    expect_eq("shower code packing", value, cells[i]);
  }
  for (i = 0; i < AA_NUM_FEAT; i++) {
    aa_ref_backdoor_write((aa_ref *)model, AA_BANK_A_BASE + AA_OFS_FEAT + 5 * i + 2, 0xFF);
    aa_ref_backdoor_write((aa_ref *)model, AA_BANK_A_BASE + AA_OFS_FEAT + 5 * i + 3, 0x0F);
    aa_ref_backdoor_write((aa_ref *)model, AA_BANK_A_BASE + AA_OFS_FEAT + 5 * i + 4, 8 + i % 4);
  }
  make_links(0, cells, link_words);
  for (i = 0; i < 12; i++) links[i] = link_words[i];
  fcmd[0] = 0x80;
  aa_model_offphase_strobe(model, links, fcmd, words);
  for (k = 0; k < AA_NUM_CLUS; k++) {
    const aa_slot *s = &((aa_ref *)model)->last.slot[k];
    aa_model_slot_info(model, k, features, &raw, &corr, &quality, &valid, &index);
    expect_eq("slot valid", valid, s->valid);
    expect_eq("slot word index", index, s->word_index);
    for (i = 0; i < AA_NUM_FEAT; i++) {
      int bit = 10 * i, value = 0, j;
      for (j = 0; j < 10; j++) value |= (int)((features[(bit + j) / 32] >> ((bit + j) % 32)) & 1) << j;
      if (value & 512) value -= 1024;
      expect_eq("feature packing", value, s->feat[i]);
    }
  }
  aa_shower_destroy(twin);
  aa_model_free(model);
}

static int compare_int(const void *a, const void *b) {
  return (*(const int *)a > *(const int *)b) - (*(const int *)a < *(const int *)b);
}

static int compare_int64(const void *a, const void *b) {
  return (*(const int64_t *)a > *(const int64_t *)b) - (*(const int64_t *)a < *(const int64_t *)b);
}

/* Weight sets on physics-like showers: ranges used, clipping rare */
static void test_weight_sets(void) {
  static const char *names[] = {"zero", "pm127", "random_s1", "random_s2"};
  static uint8_t bank[AA_BANK_SIZE];
  static int zs[3 * 3000];
  int set, event, k;
  char path[128];
  printf("test: weight sets on physics-like showers\n");
  for (set = 0; set < 4; set++) {
    aa_shower *g = aa_shower_create(77, 0);
    int clusters = 0, feat_sat = 0, l1_sat = 0, l2_sat = 0, clamp = 0, kept = 0, out_sat = 0;
    int64_t peak = 0;
    snprintf(path, sizeof(path), "dv/tests/cases/%s.bank", names[set]);
    expect_eq("bank file loads with every constant", aa_bank_load_file(bank, path), 1681);
    for (event = 0; event < 3000; event++) {
      aa_crossing x;
      memset(&x, 0, sizeof(x));
      aa_shower_codes(g, x.code);
      aa_datapath(bank, &x);
      for (k = 0; k < AA_NUM_CLUS; k++) {
        const aa_slot *s = &x.slot[k];
        if (!s->valid) continue;
        zs[clusters++] = s->z;
        feat_sat += (s->flags & AA_FLAG_FEAT_SAT) != 0;
        l1_sat += (s->flags & AA_FLAG_L1_SAT) != 0;
        l2_sat += (s->flags & AA_FLAG_L2_SAT) != 0;
        out_sat += (s->flags & AA_FLAG_OUT_SAT) != 0;
        clamp += (s->flags & AA_FLAG_EXP_CLAMP) != 0;
        kept += s->kept;
        if (s->acc_peak > peak) peak = s->acc_peak;
      }
    }
    qsort(zs, (size_t)clusters, sizeof(int), compare_int);
    printf("  %-9s %d clusters, FEAT %.3f L1 %.3f L2 %.3f OUT %.3f clamp %.3f kept %.3f, z 5%% %.3f 95%% %.3f, "
           "peak accumulator %lld\n",
           names[set], clusters, (double)feat_sat / clusters, (double)l1_sat / clusters,
           (double)l2_sat / clusters, (double)out_sat / clusters, (double)clamp / clusters,
           (double)kept / clusters, zs[clusters / 20] / 32768.0, zs[clusters - 1 - clusters / 20] / 32768.0,
           (long long)peak);
    expect(peak < (1 << 23), "accumulator inside 24 bits", (long long)peak, (1 << 23) - 1);
    if (set == 1) {
      expect_eq("pm127 clips every feature", feat_sat, clusters);
#ifdef AA_NO_SHAPE
      expect(peak > 1150000, "pm127 reaches the bound of 18 inputs", (long long)peak, 1150000);
#else
      expect(peak > 1500000, "pm127 reaches the accumulator bound", (long long)peak, 1500000);
#endif
    }
    if (set >= 2) {
      expect(feat_sat * 10 < clusters, "FEAT clipping under 10%", feat_sat, clusters / 10);
      expect(l1_sat * 10 < clusters, "L1 clipping under 10%", l1_sat, clusters / 10);
      expect(l2_sat * 10 < clusters, "L2 clipping under 10%", l2_sat, clusters / 10);
      expect(kept * 10 > clusters * 7, "quality passes on 70%", kept, clusters * 7 / 10);
      expect(zs[clusters / 20] < -6000 && zs[clusters - 1 - clusters / 20] > 6000, "z spans its range",
             zs[clusters / 20], -6000);
      expect(clamp * 20 < clusters, "exp clamp under 5%", clamp, clusters / 20);
    }
    aa_shower_destroy(g);
  }
}

/* Model clusters as the accuracy test writes them, to check the model
   against the independent float64 reference */
/* Edge Bk of a reset whose edge B1 is b1 */
#define EDGE_B(k) (b1 + (k) - 1)

/* CRC register as read over I2C, low byte first, in one transfer at an edge */
static uint64_t read_crc_register(aa_ref *m, int bank, int64_t edge) {
  int base = bank ? AA_ADDR_CRC_B : AA_ADDR_CRC_A;
  uint64_t value = 0;
  int k;
  for (k = 0; k < AA_CRC_BYTES; k++) {
    aa_ref_edge(m, edge + 200 * k);
    value |= (uint64_t)aa_ref_i2c_read(m, base + k) << (8 * k);
  }
  return value;
}

/* CRC and FRESH as the five bytes return them */
static uint64_t crc_bytes(uint32_t crc, int fresh) { return (uint64_t)crc | ((uint64_t)fresh << 32); }

static void test_crc_image(void) {
  static const uint8_t check[] = "123456789";
  uint8_t bank[AA_BANK_SIZE];
  int offset;
  printf("test: bank CRC and byte masks\n");
  expect_eq("CRC-32 check value", aa_crc32(0, check, 9), 0xCBF43926u);
  expect_eq("CRC-32 continued", aa_crc32(aa_crc32(0, check, 4), check + 4, 5), 0xCBF43926u);
  expect_eq("mask GAIN high", aa_bank_byte_mask(AA_OFS_GAIN + 1), 0x0F);
  expect_eq("mask THR byte 2", aa_bank_byte_mask(AA_OFS_THR + 2), 0x03);
  expect_eq("mask NBR byte 5", aa_bank_byte_mask(AA_OFS_NBR + 5), 0xFF);
  expect_eq("mask shift of FEAT", aa_bank_byte_mask(AA_OFS_FEAT + 4), 0x1F);
  expect_eq("mask QTHR high", aa_bank_byte_mask(AA_OFS_QTHR + 1), 0x03);
  expect_eq("mask ESHIFT", aa_bank_byte_mask(AA_OFS_ESHIFT), 0x0F);
  expect_eq("mask unused after SEED_THR", aa_bank_byte_mask(AA_OFS_SEED_THR + 3), 0x00);
  expect_eq("mask past the image", aa_bank_byte_mask(AA_OFS_END), 0x00);

  /* Every bit above a width dropped, so an all-ones bank reads back as its masks */
  memset(bank, 0, sizeof(bank));
  for (offset = 0; offset < AA_BANK_SIZE; offset++) {
    aa_field f;
    if (aa_bank_field(offset, &f) && f.start == offset) aa_bank_put(bank, &f, ~(uint64_t)0);
  }
  for (offset = 0; offset < AA_IMAGE_BYTES; offset++)
    if (bank[offset] != aa_bank_byte_mask(offset)) break;
  expect_eq("all-ones bank equals its masks", offset, AA_IMAGE_BYTES);
  for (offset = AA_IMAGE_BYTES; offset < AA_BANK_SIZE; offset++)
    if (bank[offset]) break;
  expect_eq("nothing stored past the image", offset, AA_BANK_SIZE);
}

static void test_crc_walker(void) {
  const int64_t b1 = 1000;
  const int64_t image = AA_IMAGE_BYTES;
  aa_ref *m = aa_ref_new();
  aa_ref *copy;
  uint32_t crc_a, crc_b, crc;
  int fresh;
  int64_t first, last, published;
  int k;
  printf("test: CRC walker, publication and snapshots\n");

  /* Reset values and REVISION */
  aa_ref_edge(m, b1 - 50);
  aa_ref_reset_release(m, b1);
  expect_eq("REVISION", aa_ref_i2c_read(m, AA_ADDR_REVISION), 0x03);
  for (k = 0; k < 16; k++) {
    aa_ref_edge(m, b1 + 40 + k);
    expect_eq("CRC byte after reset", aa_ref_i2c_read(m, AA_ADDR_CRC_A + k), 0);
  }
  expect_eq("CRC write acknowledged", aa_ref_i2c_write(m, AA_ADDR_CRC_A, 0x55), 1);
  expect_eq("CRC write dropped", aa_ref_i2c_read(m, AA_ADDR_CRC_A), 0);
  aa_ref_crc_next_pass(m, 0, b1, &first, &last);
  expect_eq("first pass over A begins at B3", first, b1 + 2);
  expect_eq("first pass over A ends at B2540", last, b1 + 2 + image - 1);
  aa_ref_crc_next_pass(m, 1, b1, &first, &last);
  expect_eq("first pass over B begins at B2541", first, b1 + 2 + image);
  expect_eq("first pass over B ends at B5078", last, b1 + 1 + 2 * image);

  /* First publications at B2543 and B5081 */
  crc_a = aa_bank_crc(m->bank[0]);
  crc_b = aa_bank_crc(m->bank[1]);
  expect_eq("CRC_A fetched at B2543 is the old one", read_crc_register(m, 0, EDGE_B(2543)), 0);
  expect_eq("CRC_A fetched at B2544 is the new one", read_crc_register(m, 0, EDGE_B(2544)), crc_bytes(crc_a, 1));
  aa_ref_crc_result(m, 0, &crc, &fresh, &published);
  expect_eq("CRC_A published at B2543", published, EDGE_B(2543));
  aa_ref_edge(m, EDGE_B(5081));
  aa_ref_crc_result(m, 1, &crc, &fresh, &published);
  expect_eq("CRC_B not yet loaded at B5081", crc_bytes(crc, fresh), 0);
  aa_ref_edge(m, EDGE_B(5082));
  aa_ref_crc_result(m, 1, &crc, &fresh, &published);
  expect_eq("CRC_B loaded at B5081", crc_bytes(crc, fresh), crc_bytes(crc_b, 1));
  expect_eq("CRC_B published at B5081", published, EDGE_B(5081));

  /* Snapshot: byte 0 of A captures A, and B's byte 0 never touches it */
  copy = aa_ref_new();
  *copy = *m;
  aa_ref_edge(copy, b1 + 5000);
  aa_ref_i2c_write(copy, AA_BANK_B_BASE + AA_OFS_ESHIFT, 0x07);
  expect_eq("taken byte clears FRESH_B", read_crc_register(copy, 1, b1 + 5100), crc_bytes(crc_b, 0));
  aa_ref_edge(copy, b1 + 6000);
  expect_eq("CRC_A byte 0", aa_ref_i2c_read(copy, AA_ADDR_CRC_A), crc_a & 0xFF);
  aa_ref_edge(copy, b1 + 6200);
  expect_eq("CRC_B byte 0", aa_ref_i2c_read(copy, AA_ADDR_CRC_B), crc_b & 0xFF);
  aa_ref_edge(copy, b1 + 6400);
  expect_eq("CRC_A byte 3 from its own snapshot", aa_ref_i2c_read(copy, AA_ADDR_CRC_A + 3), crc_a >> 24);
  expect_eq("CRC_A byte 4 from its own snapshot", aa_ref_i2c_read(copy, AA_ADDR_CRC_A + 4), 1);
  expect_eq("CRC_B byte 4 from its own snapshot", aa_ref_i2c_read(copy, AA_ADDR_CRC_B + 4), 0);
  expect_eq("bytes 5 to 7 read zero", aa_ref_i2c_read(copy, AA_ADDR_CRC_A + 5), 0);
  aa_ref_free(copy);

  /* A peek of byte 0 loads no snapshot */
  copy = aa_ref_new();
  *copy = *m;
  aa_ref_reset(copy);
  aa_ref_edge(copy, b1 - 10);
  aa_ref_reset_release(copy, b1);
  aa_ref_edge(copy, b1 + 2600);
  expect_eq("CRC_B byte 0 before its publication", aa_ref_i2c_read(copy, AA_ADDR_CRC_B), 0);
  expect_eq("peek of CRC_A byte 0 after publication", aa_ref_i2c_read(copy, AA_ADDR_CRC_A), crc_a & 0xFF);
  expect_eq("peek of CRC_A byte 0 again", aa_ref_i2c_read(copy, AA_ADDR_CRC_A), crc_a & 0xFF);
  expect_eq("snapshot still zero after peeks", aa_ref_i2c_read(copy, AA_ADDR_CRC_A + 1), 0);
  aa_ref_free(copy);

  /* Reset in mid-pass clears everything and restarts at bank A */
  aa_ref_edge(m, b1 + 6000);
  aa_ref_reset(m);
  aa_ref_edge(m, b1 + 6010);
  aa_ref_reset_release(m, b1 + 6010);
  expect_eq("CRC_A after a second reset", read_crc_register(m, 0, b1 + 6100), 0);
  expect_eq("CRC_A published after the second reset", read_crc_register(m, 0, b1 + 6010 + 2543),
            crc_bytes(crc_a, 1));
  aa_ref_free(m);
}

/* Run a fresh model to the first pass over B with one byte committed into B at an edge */
static aa_ref *crc_write_case(int64_t b1, int64_t commit, int offset, int data) {
  aa_ref *m = aa_ref_new();
  aa_ref_edge(m, b1 - 50);
  aa_ref_reset_release(m, b1);
  aa_ref_edge(m, commit);
  expect_eq("write into the inactive bank taken", aa_ref_i2c_write(m, AA_BANK_B_BASE + offset, data), 1);
  return m;
}

static void test_crc_spoil(void) {
  const int64_t b1 = 0;
  const int64_t image = AA_IMAGE_BYTES;
  const int64_t b_first = b1 + 2 + image;
  const int64_t b_last = b_first + image - 1;
  aa_ref *m;
  uint8_t old_bank[AA_BANK_SIZE], new_bank[AA_BANK_SIZE];
  uint32_t crc;
  int fresh;
  int64_t first, last, published;
  printf("test: CRC spoil window and slip\n");
  aa_bank_reset(old_bank);
  memcpy(new_bank, old_bank, sizeof(new_bank));
  new_bank[AA_OFS_ESHIFT] = 0x05;

  /* Commit at the predicted F: the walker slips, so the byte lands at F - 1 and spoils */
  m = crc_write_case(b1, b_first, AA_OFS_ESHIFT, 0x05);
  aa_ref_crc_next_pass(m, 1, b1, &first, &last);
  expect_eq("pass over B slips by the store cycle", first, b_first + 1);
  expect_eq("its last read slips too", last, b_last + 1);
  aa_ref_edge(m, b_last + 1 + 4);
  aa_ref_crc_result(m, 1, &crc, &fresh, &published);
  expect_eq("commit at F - 1 spoils the pass", crc_bytes(crc, fresh), 0);
  aa_ref_edge(m, b_last + 1 + 2 * image + 3);
  aa_ref_crc_result(m, 1, &crc, &fresh, &published);
  expect_eq("not yet published one pass pair later", crc_bytes(crc, fresh), 0);
  aa_ref_edge(m, b_last + 1 + 2 * image + 4);
  aa_ref_crc_result(m, 1, &crc, &fresh, &published);
  expect_eq("next pass publishes the new image", crc_bytes(crc, fresh), crc_bytes(aa_bank_crc(new_bank), 1));
  expect_eq("within the bound of 7,617 edges", published - b_first <= 7617, 1);
  aa_ref_free(m);

  /* Commit one edge earlier lands at F - 2: pass over A slips, pass over B is clean */
  m = crc_write_case(b1, b_first - 1, AA_OFS_ESHIFT, 0x05);
  aa_ref_edge(m, EDGE_B(2544));
  aa_ref_crc_result(m, 0, &crc, &fresh, &published);
  expect_eq("pass over A publishes one edge late", published, -1);
  aa_ref_edge(m, EDGE_B(2545));
  aa_ref_crc_result(m, 0, &crc, &fresh, &published);
  expect_eq("pass over A published at B2544", published, EDGE_B(2544));
  expect_eq("CRC_A unchanged by a byte into B", crc, aa_bank_crc(old_bank));
  aa_ref_edge(m, b_last + 5);
  aa_ref_crc_result(m, 1, &crc, &fresh, &published);
  expect_eq("commit at F - 2 does not spoil", crc_bytes(crc, fresh), crc_bytes(aa_bank_crc(new_bank), 1));
  expect_eq("published at L + 3", published, b_last + 1 + 3);
  aa_ref_free(m);

  /* Commit at L + 3 spoils, and at L + 4 it only clears FRESH */
  m = crc_write_case(b1, b_last + 3, AA_OFS_ESHIFT, 0x05);
  aa_ref_edge(m, b_last + 10);
  aa_ref_crc_result(m, 1, &crc, &fresh, &published);
  expect_eq("commit at L + 3 spoils the pass", crc_bytes(crc, fresh), 0);
  aa_ref_free(m);
  m = crc_write_case(b1, b_last + 4, AA_OFS_ESHIFT, 0x05);
  aa_ref_edge(m, b_last + 10);
  aa_ref_crc_result(m, 1, &crc, &fresh, &published);
  expect_eq("commit at L + 4 leaves the old image with FRESH clear", crc_bytes(crc, fresh),
            crc_bytes(aa_bank_crc(old_bank), 0));
  aa_ref_free(m);

  /* A refused byte takes its store cycle but neither spoils nor clears FRESH */
  m = aa_ref_new();
  aa_ref_edge(m, b1 - 50);
  aa_ref_reset_release(m, b1);
  aa_ref_edge(m, b1 + 100);
  expect_eq("write into the active bank refused", aa_ref_i2c_write(m, AA_BANK_A_BASE + AA_OFS_ESHIFT, 3), 0);
  aa_ref_edge(m, EDGE_B(2545));
  aa_ref_crc_result(m, 0, &crc, &fresh, &published);
  expect_eq("refused byte slips the pass over A", published, EDGE_B(2544));
  expect_eq("and does not spoil it", crc_bytes(crc, fresh), crc_bytes(aa_bank_crc(old_bank), 1));

  /* A bank read slips the walker, a peek does not */
  aa_ref_crc_next_pass(m, 1, b1 + 2400, &first, &last);
  expect_eq("pass over B after one slip", first, b_first + 1);
  aa_ref_edge(m, b1 + 3000);
  aa_ref_i2c_read(m, AA_BANK_A_BASE + 5);
  aa_ref_i2c_read(m, AA_BANK_A_BASE + 6);
  aa_ref_crc_next_pass(m, 0, b1 + 3000, &first, &last);
  expect_eq("bank read slips, peek does not", first, b1 + 2 + 2 * image + 2);
  aa_ref_edge(m, b1 + 3001);
  aa_ref_i2c_read(m, AA_ADDR_STATUS);
  aa_ref_crc_next_pass(m, 0, b1 + 3001, &first, &last);
  expect_eq("control read does not slip", first, b1 + 2 + 2 * image + 2);
  aa_ref_free(m);

  /* Backdoor changes are folded where the walker reads them, with no spoil */
  m = aa_ref_new();
  aa_ref_edge(m, b1 - 50);
  aa_ref_reset_release(m, b1);
  aa_ref_edge(m, b1 + 2 + AA_OFS_ESHIFT);
  aa_ref_backdoor_write(m, AA_BANK_A_BASE + AA_OFS_ESHIFT, 0xF5);
  aa_ref_edge(m, b1 + 2 + AA_OFS_ESHIFT + 1);
  aa_ref_backdoor_write(m, AA_BANK_A_BASE + AA_OFS_ESHIFT - 2, 0x7F);
  aa_ref_edge(m, EDGE_B(2544));
  aa_ref_crc_result(m, 0, &crc, &fresh, &published);
  memcpy(new_bank, old_bank, sizeof(new_bank));
  new_bank[AA_OFS_ESHIFT] = 0x05;
  expect_eq("backdoor byte read at its own edge, later one missed", crc_bytes(crc, fresh),
            crc_bytes(aa_bank_crc(new_bank), 1));
  expect_eq("backdoor byte masked to its width", m->bank[0][AA_OFS_ESHIFT], 0x05);
  expect_eq("backdoor leaves the holding register", m->bank_hold[0], 0);
  aa_ref_free(m);
}

/* Store one constant of a bank at the start of its field */
static void put_const(uint8_t *bank, int offset, int64_t value) {
  aa_field f;
  if (aa_bank_field(offset, &f)) aa_bank_put(bank, &f, (uint64_t)value);
}

/* Requantization group of one head output */
static void put_head_group(uint8_t *bank, int output, int bias, int mult, int shift) {
  int group = aa_head_group(output);
  put_const(bank, group, bias);
  put_const(bank, group + 2, mult);
  put_const(bank, group + 4, shift);
}

/* One cluster of a seed cell and up to two neighbours, default neighbour table */
static void run_cells(const uint8_t *bank, aa_crossing *x, int cell_a, int code_a, int cell_b, int code_b,
                      int cell_c, int code_c) {
  memset(x, 0, sizeof(*x));
  x->code[cell_a] = (uint8_t)code_a;
  if (cell_b >= 0) x->code[cell_b] = (uint8_t)code_b;
  if (cell_c >= 0) x->code[cell_c] = (uint8_t)code_c;
  aa_datapath(bank, x);
}

static void test_pos_layout(void) {
  uint8_t bank[AA_BANK_SIZE];
  aa_field f;
  int offset, constants = 0;
  printf("test: position rows in the bank map\n");
  expect_eq("image length", AA_IMAGE_BYTES, 2538);
  expect_eq("last offset", AA_OFS_LAST, AA_IMAGE_BYTES - 1);
  expect_eq("row of output 0", aa_head_row(0), 0x0980);
  expect_eq("row of output 1", aa_head_row(1), 0x0990);
  expect_eq("row of output 2", aa_head_row(2), 0x09C0);
  expect_eq("row of output 3", aa_head_row(3), 0x09D0);
  expect_eq("group of output 1", aa_head_group(1), 0x09A5);
  expect_eq("group of output 2", aa_head_group(2), 0x09E0);
  expect_eq("group of output 3", aa_head_group(3), 0x09E5);
  expect_eq("WH[2][0] signed 8", aa_bank_field(0x09C0, &f) && f.start == 0x09C0 && f.bytes == 1 && f.width == 8 &&
                                     f.is_signed, 1);
  expect_eq("WH[3][15] signed 8", aa_bank_field(0x09DF, &f) && f.start == 0x09DF && f.width == 8 && f.is_signed, 1);
  expect_eq("BH[2] signed 16", aa_bank_field(0x09E1, &f) && f.start == 0x09E0 && f.bytes == 2 && f.width == 16 &&
                                   f.is_signed, 1);
  expect_eq("MH[3] unsigned 12", aa_bank_field(0x09E8, &f) && f.start == 0x09E7 && f.width == 12 && !f.is_signed, 1);
  expect_eq("SH[3] unsigned 5", aa_bank_field(0x09E9, &f) && f.start == 0x09E9 && f.width == 5 && !f.is_signed, 1);
  expect_eq("mask BH[2] high", aa_bank_byte_mask(0x09E1), 0xFF);
  expect_eq("mask MH[2] high", aa_bank_byte_mask(0x09E3), 0x0F);
  expect_eq("mask SH[3]", aa_bank_byte_mask(0x09E9), 0x1F);
  expect_eq("mask WH[3][15]", aa_bank_byte_mask(0x09DF), 0xFF);
  for (offset = 0x09AA; offset < 0x09B0; offset++) expect_eq("unused after HR", aa_bank_field(offset, &f), 0);
  for (offset = 0x09B3; offset < 0x09C0; offset++) {
    expect_eq("unused 0x09B3 to 0x09BF", aa_bank_field(offset, &f), 0);
    expect_eq("unused 0x09B3 to 0x09BF reads zero", aa_bank_byte_mask(offset), 0);
  }
  expect_eq("0x09EA past the image", aa_bank_field(0x09EA, &f), 0);
  for (offset = 0; offset < AA_BANK_SIZE; offset++)
    if (aa_bank_field(offset, &f) && f.start == offset) constants++;
  expect_eq("constants of a bank", constants, 1681 + 2 * AA_HEAD_IN + 2 * 3);
  aa_bank_reset(bank);
  for (offset = AA_OFS_HWP; offset <= AA_OFS_LAST; offset++) expect_eq("position rows reset to zero", bank[offset], 0);
}

/* du and dv from the bias alone: clips, limits and ties */
static void test_pos_requant(void) {
  static const struct {
    int bias, mult, shift, want, clip;
    const char *what;
  } cases[] = {
      {511, 1, 0, 511, 0, "511 exactly"},
      {512, 1, 0, 511, 1, "512 clips"},
      {-512, 1, 0, -512, 0, "-512 exactly"},
      {-513, 1, 0, -512, 1, "-513 clips"},
      {32767, 4095, 0, 511, 1, "largest product clips high"},
      {-32768, 4095, 0, -512, 1, "smallest product clips low"},
      {32767, 4095, 31, 0, 0, "shift 31"},
      {1, 1, 1, 0, 0, "tie 0.5 to 0"},
      {3, 1, 1, 2, 0, "tie 1.5 to 2"},
      {5, 1, 1, 2, 0, "tie 2.5 to 2"},
      {-1, 1, 1, 0, 0, "tie -0.5 to 0"},
      {-3, 1, 1, -2, 0, "tie -1.5 to -2"},
      {-5, 1, 1, -2, 0, "tie -2.5 to -2"},
      {6, 1, 2, 2, 0, "tie 1.5 at shift 2"},
      {7, 1, 2, 2, 0, "1.75 at shift 2"},
      {1021, 1, 1, 510, 0, "tie 510.5 to 510"},
      {1023, 1, 1, 511, 1, "tie 511.5 rounds to 512 and clips"},
      {-1023, 1, 1, -512, 0, "tie -511.5 rounds to -512 without a clip"},
      {-1025, 1, 1, -512, 0, "tie -512.5 rounds to -512 without a clip"},
      {-1027, 1, 1, -512, 1, "tie -513.5 rounds to -514 and clips"},
      {2046, 2, 3, 512 - 1, 1, "4092 / 8 = 511.5 to 512, clips"},
  };
  const int count = (int)(sizeof(cases) / sizeof(cases[0]));
  uint8_t bank[AA_BANK_SIZE];
  aa_crossing x;
  int k;
  char name[96];
  printf("test: du and dv requantization, limits and ties\n");
  for (k = 0; k < count; k++) {
    int axis;
    for (axis = 0; axis < 2; axis++) {
      const aa_slot *s = &x.slot[0];
      int got;
      aa_bank_reset(bank);
      put_head_group(bank, AA_HEAD_DU + axis, cases[k].bias, cases[k].mult, cases[k].shift);
      run_cells(bank, &x, 20, 0x30, -1, 0, -1, 0);
      got = axis ? s->dv : s->du;
      snprintf(name, sizeof(name), "%s: %s", axis ? "dv" : "du", cases[k].what);
      expect_eq(name, got, cases[k].want);
      snprintf(name, sizeof(name), "%s: %s, POS_SAT", axis ? "dv" : "du", cases[k].what);
      expect_eq(name, (s->flags & AA_FLAG_POS_SAT) != 0, cases[k].clip);
      snprintf(name, sizeof(name), "%s: %s, the other output", axis ? "dv" : "du", cases[k].what);
      expect_eq(name, axis ? s->du : s->dv, 0);
      snprintf(name, sizeof(name), "%s: %s, product", axis ? "dv" : "du", cases[k].what);
      expect_eq(name, s->pos_product[axis], (long long)cases[k].bias * cases[k].mult);
      expect_eq("shift of the product", s->pos_shift[axis], cases[k].shift);
      expect_eq("no other flag", s->flags & ~AA_FLAG_POS_SAT, 0);
      expect_eq("word LAYER_SAT from POS_SAT only", (s->word >> 3) & 1, cases[k].clip);
      expect_eq("header LAYER_SAT from POS_SAT only", (x.words[0] >> AA_HDR_LAYER_SAT) & 1, cases[k].clip);
      expect_eq("z and q untouched", s->z | s->q, 0);
      expect_eq("energy untouched", s->word >> 16, 256);
    }
  }
}

/* Rows at 0x09C0 and 0x09D0 multiply the layer-two activations */
static void test_pos_rows(void) {
  uint8_t bank[AA_BANK_SIZE];
  aa_crossing x;
  const aa_slot *s = &x.slot[0];
  int a;
  printf("test: position rows on the activations\n");

  /* Pass plog(E) through feature 0, neuron 0 of layer one and neuron 0 of layer two */
  aa_bank_reset(bank);
  put_const(bank, AA_OFS_FEAT + 2, 1);
  put_const(bank, AA_OFS_L1W, 1);
  put_const(bank, AA_OFS_L1R + 2, 1);
  put_const(bank, AA_OFS_L2W, 1);
  put_const(bank, AA_OFS_L2R + 2, 1);
  run_cells(bank, &x, 20, 0x1E, 21, 0x07, -1, 0);
  a = s->act2[0];
  expect_eq("activation plog(63)", a, 111);

  /* du = (3 + 2a) rhe /4, dv = (-5 - a) exactly, z and q stay zero */
  put_const(bank, aa_head_row(AA_HEAD_DU), 2);
  put_head_group(bank, AA_HEAD_DU, 3, 1, 2);
  put_const(bank, aa_head_row(AA_HEAD_DV), -1);
  put_head_group(bank, AA_HEAD_DV, -5, 1, 0);
  run_cells(bank, &x, 20, 0x1E, 21, 0x07, -1, 0);
  expect_eq("du from row 2", s->du, (int)aa_rhe(3 + 2 * a, 2));
  expect_eq("dv from row 3", s->dv, -5 - a);
  expect_eq("z from rows 0 only", s->z, 0);
  expect_eq("q from row 1 only", s->q, 0);
  expect_eq("no flag", s->flags, 0);

  /* 127 and -127 on activation 111 clip both */
  put_const(bank, aa_head_row(AA_HEAD_DU), 127);
  put_head_group(bank, AA_HEAD_DU, 0, 1, 0);
  put_const(bank, aa_head_row(AA_HEAD_DV) + 15, -127);
  put_const(bank, AA_OFS_L2W + 32 * 15, 1);
  put_const(bank, AA_OFS_L2R + 5 * 15 + 2, 1);
  run_cells(bank, &x, 20, 0x1E, 21, 0x07, -1, 0);
  expect_eq("du clipped at 511", s->du, 511);
  expect_eq("dv clipped at -512", s->dv, -512);
  expect_eq("product of dv", s->pos_product[1], -5 - a - 127 * a);
  expect_eq("POS_SAT", (s->flags & AA_FLAG_POS_SAT) != 0, 1);

  /* A clip of z or q raises no POS_SAT */
  aa_bank_reset(bank);
  put_head_group(bank, AA_HEAD_CORR, 32767, 4095, 0);
  put_head_group(bank, AA_HEAD_QUAL, 32767, 4095, 0);
  run_cells(bank, &x, 20, 0x30, -1, 0, -1, 0);
  expect_eq("clamp and HEAD without POS_SAT", s->flags, AA_FLAG_EXP_CLAMP | AA_FLAG_HEAD_SAT);
}

/* U and V from the 9-bit means, cells at u = 0 and 1 of row 0 */
static void test_pos_centroid(void) {
  static const struct {
    int mean, delta, want;
  } rule[] = {{7, 1, 1},   {7, 0, 0},     {8, -1, 0},   {0, 0, 0},      {0, -1, 0},   {7, -8, 0},
              {0, -512, 0}, {448, 511, 63}, {504, 7, 63}, {503, 8, 63},   {511, 0, 63}, {511, -1, 63},
              {448, 63, 63}, {448, 64, 63}, {100, 4, 13}, {100, -101, 0}, {100, -5, 11}, {260, -5, 31}};
  uint8_t bank[AA_BANK_SIZE];
  aa_crossing x;
  const aa_slot *s = &x.slot[0];
  int k, total = 0;
  printf("test: U and V from the means and the corrections\n");
  for (k = 0; k < (int)(sizeof(rule) / sizeof(rule[0])); k++) {
    char name[64];
    snprintf(name, sizeof(name), "centroid(%d, %d)", rule[k].mean, rule[k].delta);
    expect_eq(name, aa_centroid(rule[k].mean, rule[k].delta), rule[k].want);
  }

  /* Seed 56 in cell 0 and 7 in cell 1 give ubar = 7, and 7 in cell 4 gives vbar = 7 */
  aa_bank_reset(bank);
  run_cells(bank, &x, 0, 0x1E, 1, 0x07, -1, 0);
  expect_eq("ubar 7", s->ubar, 7);
  expect_eq("vbar 0", s->vbar, 0);
  expect_eq("U 0 without correction", (s->word >> 10) & 63, 0);
  put_head_group(bank, AA_HEAD_DU, 1, 1, 0);
  run_cells(bank, &x, 0, 0x1E, 1, 0x07, -1, 0);
  expect_eq("du 1", s->du, 1);
  expect_eq("ubar 7 and du 1 carry into U", (s->word >> 10) & 63, 1);
  expect_eq("U of the slot", s->u, 1);
  expect_eq("no flag for the carry", s->flags, 0);
  aa_bank_reset(bank);
  put_head_group(bank, AA_HEAD_DV, 1, 1, 0);
  run_cells(bank, &x, 0, 0x1E, 4, 0x07, -1, 0);
  expect_eq("vbar 7", s->vbar, 7);
  expect_eq("ubar 0", s->ubar, 0);
  expect_eq("vbar 7 and dv 1 carry into V", (s->word >> 4) & 63, 1);
  expect_eq("U stays 0", (s->word >> 10) & 63, 0);

  /* Clip at 0 on the lower edges and at 63 on the upper ones, with no flag */
  aa_bank_reset(bank);
  put_head_group(bank, AA_HEAD_DU, -100, 1, 0);
  put_head_group(bank, AA_HEAD_DV, -1, 1, 0);
  run_cells(bank, &x, 0, 0x30, -1, 0, -1, 0);
  expect_eq("U clipped at 0", (s->word >> 10) & 63, 0);
  expect_eq("V clipped at 0", (s->word >> 4) & 63, 0);
  expect_eq("no flag for U or V at 0", s->flags, 0);
  aa_bank_reset(bank);
  put_head_group(bank, AA_HEAD_DU, 511, 1, 0);
  put_head_group(bank, AA_HEAD_DV, 8, 1, 0);
  run_cells(bank, &x, 47, 0x30, -1, 0, -1, 0);
  expect_eq("seed at u 7", s->ubar, 448);
  expect_eq("seed at v 7", s->vbar, 448);
  expect_eq("U clipped at 63", (s->word >> 10) & 63, 63);
  expect_eq("V 57", (s->word >> 4) & 63, 57);
  expect_eq("no flag for U at 63", s->flags, 0);
  put_head_group(bank, AA_HEAD_DV, 127, 1, 0);
  run_cells(bank, &x, 47, 0x30, -1, 0, -1, 0);
  expect_eq("V clipped at 63", (s->word >> 4) & 63, 63);

  /* Ordering, cut and energy do not depend on the position */
  aa_bank_reset(bank);
  put_const(bank, AA_OFS_QTHR, 1);
  put_head_group(bank, AA_HEAD_DU, 600, 1, 0);
  run_cells(bank, &x, 0, 0x30, 47, 0x38, -1, 0);
  expect_eq("both cut by QTHR", x.words[1] | x.words[2], 0);
  expect_eq("header QUALITY_CUT", (x.words[0] >> AA_HDR_QCUT) & 1, 1);
  expect_eq("header LAYER_SAT from a cut cluster", (x.words[0] >> AA_HDR_LAYER_SAT) & 1, 1);
  for (k = 0; k < AA_NUM_CLUS; k++) total += x.slot[k].valid && (x.slot[k].flags & AA_FLAG_POS_SAT);
  expect_eq("POS_SAT on both valid clusters", total, 2);
  expect_eq("empty slot without flag", x.slot[2].flags, 0);
  expect_eq("empty slot du", x.slot[2].du | x.slot[2].dv | x.slot[2].u | x.slot[2].v, 0);
}

/* Zero position weights give the release 1.0 centroid on every cluster */
static void test_pos_zero(void) {
  static const char *names[] = {"zero", "random_s1", "random_s2", "pm127"};
  static uint8_t bank[AA_BANK_SIZE];
  int set, event, k;
  char path[128];
  printf("test: zero position rows give ubar >> 3\n");
  for (set = 0; set < 4; set++) {
    aa_shower *g = aa_shower_create(91, set == 3 ? 1 : 0);
    int clusters = 0, bad = 0, flagged = 0;
    snprintf(path, sizeof(path), "dv/tests/cases/%s.bank", names[set]);
    expect_eq("release 1.0 bank file loads", aa_bank_load_file(bank, path), 1681);
    for (event = 0; event < 2000; event++) {
      aa_crossing x;
      memset(&x, 0, sizeof(x));
      aa_shower_codes(g, x.code);
      aa_datapath(bank, &x);
      for (k = 0; k < AA_NUM_CLUS; k++) {
        const aa_slot *s = &x.slot[k];
        if (!s->valid) {
          bad += s->du != 0 || s->dv != 0 || s->u != 0 || s->v != 0 || s->flags != 0;
          continue;
        }
        clusters++;
        bad += s->du != 0 || s->dv != 0;
        bad += s->u != s->ubar >> 3 || s->v != s->vbar >> 3;
        bad += s->ubar < 0 || s->ubar >= 1 << AA_UBAR_W || s->vbar < 0 || s->vbar >= 1 << AA_UBAR_W;
        if (s->kept) bad += ((s->word >> 10) & 63) != (uint32_t)(s->ubar >> 3) || ((s->word >> 4) & 63) != (uint32_t)(s->vbar >> 3);
        flagged += (s->flags & AA_FLAG_POS_SAT) != 0;
      }
    }
    printf("  %-9s %d clusters\n", names[set], clusters);
    expect_eq("U = ubar >> 3 and V = vbar >> 3", bad, 0);
    expect_eq("no POS_SAT", flagged, 0);
    aa_shower_destroy(g);
  }
}

/* CNT_POS_SAT: valid clusters, kept or cut, counted when sent */
static void test_pos_counter(void) {
  aa_ref *m = aa_ref_new();
  aa_shower *g = aa_shower_create(5, 1);
  uint8_t codes[AA_NUM_CELLS];
  uint32_t links[AA_NUM_LINKS], words[4];
  int k, group;
  printf("test: CNT_POS_SAT\n");
  memset(codes, 0, sizeof(codes));
  make_links(0, codes, links);
  aa_ref_offphase_strobe(m, links, 0x80, words);
  expect_eq("REVISION 0x03", aa_ref_i2c_read(m, AA_ADDR_REVISION), 0x03);

  /* Bank B clips du of every cluster and cuts every cluster */
  group = AA_BANK_B_BASE + aa_head_group(AA_HEAD_DU);
  aa_ref_i2c_write(m, group, 0x58);
  aa_ref_i2c_write(m, group + 1, 0x02);
  aa_ref_i2c_write(m, group + 2, 0x01);
  aa_ref_i2c_write(m, group + 3, 0x00);
  aa_ref_i2c_write(m, group + 4, 0x00);
  expect_eq("BH[2] written over I2C", aa_bank_const(m->bank[1], aa_head_group(AA_HEAD_DU)), 600);
  expect_eq("MH[2] written over I2C", aa_bank_const(m->bank[1], aa_head_group(AA_HEAD_DU) + 2), 1);
  expect_eq("BH[2] reads back", aa_ref_i2c_read(m, group + 1), 0x02);
  expect_eq("unused 0x09B5 refused in the active bank",
            aa_ref_i2c_write(m, AA_BANK_A_BASE + 0x09B5, 0x12), 0);
  expect_eq("unused 0x09B5 taken in bank B and dropped", aa_ref_i2c_write(m, AA_BANK_B_BASE + 0x09B5, 0x12), 1);
  expect_eq("unused 0x09B5 reads zero", aa_ref_i2c_read(m, AA_BANK_B_BASE + 0x09B5), 0);
  aa_ref_i2c_write(m, AA_BANK_B_BASE + AA_OFS_QTHR, 0x01);
  aa_ref_i2c_write(m, AA_BANK_B_BASE + AA_OFS_QTHR + 1, 0x00);
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);

  /* Three valid clusters in the swap crossing, then empty crossings */
  aa_shower_codes(g, codes);
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, fcmd_word(AA_FCMD_BANK_SWAP), 1, words);
  expect_eq("three clusters", m->last.n_seeds, 3);
  expect_eq("every cluster cut", (words[0] >> AA_HDR_NCLUS_LSB) & 3, 0);
  expect_eq("header LAYER_SAT of cut clusters", (words[0] >> AA_HDR_LAYER_SAT) & 1, 1);
  for (k = 0; k < 9; k++) {
    run_empty(m, 1, words);
    expect_eq("CNT_POS_SAT before the send", m->counter[AA_CNT_POS_SAT], 0);
  }
  run_empty(m, 1, words);
  expect_eq("CNT_POS_SAT counts three cut clusters", m->counter[AA_CNT_POS_SAT], 3);
  expect_eq("CNT_HEAD_SAT unchanged", m->counter[AA_CNT_HEAD_SAT], 0);
  expect_eq("CNT_QCUT counts the cut", m->counter[AA_CNT_QCUT], 3);
  expect_eq("empty crossing after it counts nothing", m->counter[AA_CNT_POS_SAT], 3);
  run_empty(m, 12, words);
  expect_eq("empty slots count nothing", m->counter[AA_CNT_POS_SAT], 3);

  /* Low byte at 0x007C captures the high byte at 0x007D */
  m->counter[AA_CNT_POS_SAT] = 0x12FE;
  expect_eq("counter 30 at 0x007C", AA_ADDR_COUNTERS + 2 * AA_CNT_POS_SAT, 0x007C);
  expect_eq("CNT_POS_SAT low", aa_ref_i2c_read(m, 0x007C), 0xFE);
  m->counter[AA_CNT_POS_SAT] = 0x3400;
  expect_eq("CNT_POS_SAT high from the snapshot", aa_ref_i2c_read(m, 0x007D), 0x12);
  expect_eq("0x007E reads zero", aa_ref_i2c_read(m, 0x007E), 0);
  expect_eq("0x007F reads zero", aa_ref_i2c_read(m, 0x007F), 0);

  /* Saturation at 0xFFFF */
  m->counter[AA_CNT_POS_SAT] = 0xFFFD;
  for (k = 0; k < 2; k++) {
    aa_shower_codes(g, codes);
    make_links(m->bc + 1, codes, links);
    aa_ref_crossing(m, links, 0x80, 1, words);
  }
  run_empty(m, 10, words);
  expect_eq("CNT_POS_SAT saturates", m->counter[AA_CNT_POS_SAT], 0xFFFF);
  expect_eq("saturated low byte", aa_ref_i2c_read(m, 0x007C), 0xFF);
  expect_eq("saturated high byte", aa_ref_i2c_read(m, 0x007D), 0xFF);

  /* CLEAR bit 0 clears it, bit 1 does not */
  aa_ref_i2c_write(m, AA_ADDR_CLEAR, 2);
  expect_eq("CLEAR bit 1 leaves it", m->counter[AA_CNT_POS_SAT], 0xFFFF);
  aa_ref_i2c_write(m, AA_ADDR_CLEAR, 1);
  expect_eq("CLEAR bit 0 clears it", aa_ref_i2c_read(m, 0x007C), 0);

  /* A relock drops the crossings in flight */
  aa_shower_codes(g, codes);
  make_links(m->bc + 1, codes, links);
  aa_ref_crossing(m, links, 0x80, 1, words);
  make_links(m->bc + 1, codes, links);
  aa_ref_strobe_at_phase(m, links, fcmd_word(AA_FCMD_RESYNC), 5, words);
  run_empty(m, 20, words);
  expect_eq("flushed crossing not counted, relock crossing counted", m->counter[AA_CNT_POS_SAT], 3);

  /* Hardware reset clears it */
  aa_ref_reset(m);
  expect_eq("reset clears it", aa_ref_i2c_read(m, 0x007C), 0);
  aa_shower_destroy(g);
  aa_ref_free(m);
}

/* A release 1.0 image over a bank with position rows, unpadded and padded */
static void test_pos_padded(void) {
  static uint8_t image[AA_BANK_SIZE];
  aa_ref *m = aa_ref_new();
  aa_shower *g = aa_shower_create(17, 0);
  uint8_t codes[AA_NUM_CELLS];
  uint32_t links[AA_NUM_LINKS], words[4];
  int offset, event, k, differ = 0, clusters = 0;
  printf("test: padded release 1.0 image over position rows\n");
  expect_eq("random_s1 loads", aa_bank_load_file(image, "dv/tests/cases/random_s1.bank"), 1681);
  memset(codes, 0, sizeof(codes));
  make_links(0, codes, links);
  aa_ref_offphase_strobe(m, links, 0x80, words);

  /* Position rows in bank B, then the image's own bytes only */
  for (offset = AA_OFS_HWP; offset <= AA_OFS_LAST; offset++)
    aa_ref_i2c_write(m, AA_BANK_B_BASE + offset, 0x11 + (offset & 0x3F));
  for (offset = 0; offset <= AA_OFS_ESHIFT; offset++) aa_ref_i2c_write(m, AA_BANK_B_BASE + offset, image[offset]);
  expect_eq("unpadded image leaves the position rows", aa_bank_const(m->bank[1], aa_head_row(AA_HEAD_DU)),
            0x11);
  expect(aa_bank_crc(m->bank[1]) != aa_bank_crc(image), "unpadded image has another CRC", aa_bank_crc(m->bank[1]),
         aa_bank_crc(image));

  for (event = 0; event < 50; event++) {
    aa_crossing with_rows, without_rows;
    memset(&with_rows, 0, sizeof(with_rows));
    aa_shower_codes(g, with_rows.code);
    without_rows = with_rows;
    aa_datapath(m->bank[1], &with_rows);
    aa_datapath(image, &without_rows);
    for (k = 1; k < 4; k++) differ += with_rows.words[k] != without_rows.words[k];
  }
  expect(differ > 0, "unpadded image changes the words", differ, 1);
  differ = 0;

  /* Padding written whole clears them */
  for (offset = AA_OFS_ESHIFT + 1; offset <= AA_OFS_LAST; offset++) aa_ref_i2c_write(m, AA_BANK_B_BASE + offset, 0);
  expect_eq("padded image reads back as the file", memcmp(m->bank[1], image, AA_IMAGE_BYTES), 0);
  expect_eq("CRC of the padded image", aa_bank_crc(m->bank[1]), aa_bank_crc(image));

  /* Swap to it: words of release 1.0 */
  aa_ref_i2c_write(m, AA_ADDR_CTRL, 1);
  for (event = 0; event < 300; event++) {
    aa_crossing x;
    aa_shower_codes(g, codes);
    make_links(m->bc + 1, codes, links);
    aa_ref_crossing(m, links, fcmd_word(event == 0 ? AA_FCMD_BANK_SWAP : 0), 1, words);
    memset(&x, 0, sizeof(x));
    memcpy(x.code, codes, sizeof(codes));
    x.bc = m->last.bc;
    x.bank = 1;
    aa_datapath(image, &x);
    for (k = 1; k < 4; k++) differ += words[k] != x.words[k];
    for (k = 0; k < AA_NUM_CLUS; k++) {
      const aa_slot *s = &m->last.slot[k];
      if (!s->valid) continue;
      clusters++;
      differ += s->u != s->ubar >> 3 || s->v != s->vbar >> 3 || (s->flags & AA_FLAG_POS_SAT) != 0;
    }
  }
  printf("  %d clusters after the swap\n", clusters);
  expect_eq("words of release 1.0 from the padded image", differ, 0);
  aa_shower_destroy(g);
  aa_ref_free(m);
}

/* Position query of the DPI layer */
static void test_pos_dpi(void) {
  void *model = aa_model_new();
  svBitVecVal links[12], fcmd[1], words[4];
  uint8_t cells[AA_NUM_CELLS];
  uint32_t link_words[AA_NUM_LINKS];
  int ubar, vbar, du, dv, u, v, shift_u, shift_v, k;
  long long product_u, product_v;
  svBit pos_sat;
  aa_ref *m = (aa_ref *)model;
  printf("test: DPI position queries\n");
  aa_ref_backdoor_write(m, AA_BANK_A_BASE + aa_head_group(AA_HEAD_DU), 0x01);
  aa_ref_backdoor_write(m, AA_BANK_A_BASE + aa_head_group(AA_HEAD_DU) + 2, 0x01);
  aa_ref_backdoor_write(m, AA_BANK_A_BASE + aa_head_group(AA_HEAD_DV), 0x00);
  aa_ref_backdoor_write(m, AA_BANK_A_BASE + aa_head_group(AA_HEAD_DV) + 1, 0xFC);
  aa_ref_backdoor_write(m, AA_BANK_A_BASE + aa_head_group(AA_HEAD_DV) + 2, 0x03);
  aa_ref_backdoor_write(m, AA_BANK_A_BASE + aa_head_group(AA_HEAD_DV) + 4, 0x01);
  memset(cells, 0, sizeof(cells));
  cells[0] = 0x1E;
  cells[1] = 0x07;
  make_links(0, cells, link_words);
  for (k = 0; k < 12; k++) links[k] = link_words[k];
  fcmd[0] = 0x80;
  aa_model_offphase_strobe(model, links, fcmd, words);
  aa_model_slot_pos(model, 0, &ubar, &vbar, &du, &dv, &u, &v, &pos_sat);
  expect_eq("DPI ubar", ubar, 7);
  expect_eq("DPI vbar", vbar, 0);
  expect_eq("DPI du", du, 1);
  expect_eq("DPI dv", dv, -512);
  expect_eq("DPI U", u, 1);
  expect_eq("DPI V", v, 0);
  expect_eq("DPI POS_SAT", pos_sat, 1);
  expect_eq("DPI word", (words[1] >> 4) & 0xFFF, (1 << 6) | 0);
  expect_eq("DPI flags bit 6", aa_model_slot_flags(model, 0), AA_FLAG_POS_SAT);
  aa_model_slot_pos_head(model, 0, &product_u, &shift_u, &product_v, &shift_v);
  expect_eq("DPI du product", product_u, 1);
  expect_eq("DPI du shift", shift_u, 0);
  expect_eq("DPI dv product", product_v, -1024LL * 3);
  expect_eq("DPI dv shift", shift_v, 1);
  aa_model_slot_pos(model, 1, &ubar, &vbar, &du, &dv, &u, &v, &pos_sat);
  expect_eq("DPI empty slot", ubar | vbar | du | dv | u | v | pos_sat, 0);
  aa_model_slot_pos(model, 3, &ubar, &vbar, &du, &dv, &u, &v, &pos_sat);
  expect_eq("DPI slot out of range", ubar | vbar | du | dv | u | v | pos_sat, 0);
  expect_eq("DPI centroid rule", aa_model_centroid(7, 1), 1);
  expect_eq("DPI centroid clip", aa_model_centroid(0, -9), 0);
  aa_model_free(model);
}

static int write_accuracy_csv(const char *path, const char *bank_path, int clusters) {
  static uint8_t bank[AA_BANK_SIZE];
  aa_shower *g = aa_shower_create(2026, 0);
  FILE *file = fopen(path, "w");
  int written = 0, i, k;
  if (!file || aa_bank_load_file(bank, bank_path) < 0) {
    printf("FAIL model: cannot open %s or %s\n", path, bank_path);
    return 1;
  }
  fprintf(file, "rtl_eout,raw_energy,eshift");
  for (i = 0; i < AA_NUM_FEAT; i++) fprintf(file, ",f%d", i);
  fprintf(file, ",rtl_u,rtl_v,ubar,vbar\n");
  while (written < clusters) {
    aa_crossing x;
    memset(&x, 0, sizeof(x));
    aa_shower_codes(g, x.code);
    aa_datapath(bank, &x);
    for (k = 0; k < AA_NUM_CLUS && written < clusters; k++) {
      const aa_slot *s = &x.slot[k];
      if (!s->valid) continue;
      fprintf(file, "%d,%lld,%lld", s->eout, (long long)s->energy, (long long)aa_bank_const(bank, AA_OFS_ESHIFT));
      for (i = 0; i < AA_NUM_FEAT; i++) fprintf(file, ",%d", s->feat[i]);
      fprintf(file, ",%d,%d,%d,%d\n", s->u, s->v, s->ubar, s->vbar);
      written++;
    }
  }
  fclose(file);
  aa_shower_destroy(g);
  printf("model: wrote %d clusters to %s\n", written, path);
  return 0;
}

static unsigned pos_random(unsigned *state) {
  *state = *state * 1103515245u + 12345u;
  return *state >> 8;
}

/* Write every constant of a bank as a bank file */
static int write_bank_file(const uint8_t *bank, const char *path, const char *note) {
  FILE *file = fopen(path, "w");
  int offset;
  if (!file) return 1;
  fprintf(file, "# %s\n", note);
  for (offset = 0; offset < AA_IMAGE_BYTES; offset++) {
    aa_field f;
    if (!aa_bank_field(offset, &f) || f.start != offset) continue;
    fprintf(file, "%04X %llX\n", offset,
            (unsigned long long)(aa_bank_get(bank, offset, f.bytes) & ((((uint64_t)1) << f.width) - 1)));
  }
  fclose(file);
  return 0;
}

/*
 * Check bank for the float64 reference: a bank file with random position rows
 * added. The shift of each output is chosen from the 95th percentile of its
 * accumulator on physics-like showers, which maps to 640 for du, so that some
 * clusters clip du at both limits, and to 320 for dv, which spreads over the
 * range.
 */
static int write_position_bank(const char *in_path, const char *out_path, unsigned seed) {
  static uint8_t bank[AA_BANK_SIZE];
  static int64_t acc[2][3 * 1500];
  unsigned state = seed;
  int output, i, k, event, clusters = 0;
  char note[256];
  if (aa_bank_load_file(bank, in_path) < 0) {
    printf("FAIL model: cannot read bank file %s\n", in_path);
    return 1;
  }
  for (output = AA_HEAD_DU; output <= AA_HEAD_DV; output++) {
    for (i = 0; i < AA_HEAD_IN; i++) put_const(bank, aa_head_row(output) + i, (int)(pos_random(&state) % 255) - 127);
    put_head_group(bank, output, (int)(pos_random(&state) % 4001) - 2000, 2048 + (int)(pos_random(&state) % 2048), 0);
  }

  /* Accumulators of outputs 2 and 3 with the bias */
  {
    aa_shower *g = aa_shower_create(seed, 0);
    for (event = 0; event < 1500; event++) {
      aa_crossing x;
      memset(&x, 0, sizeof(x));
      aa_shower_codes(g, x.code);
      aa_datapath(bank, &x);
      for (k = 0; k < AA_NUM_CLUS; k++) {
        const aa_slot *s = &x.slot[k];
        if (!s->valid) continue;
        for (output = 0; output < 2; output++) {
          int64_t a = s->pos_product[output] / aa_bank_const(bank, aa_head_group(AA_HEAD_DU + output) + 2);
          acc[output][clusters] = a < 0 ? -a : a;
        }
        clusters++;
      }
    }
    aa_shower_destroy(g);
  }
  for (output = 0; output < 2; output++) {
    int group = aa_head_group(AA_HEAD_DU + output);
    int64_t mult = aa_bank_const(bank, group + 2);
    int64_t reach;
    int shift = 0;
    qsort(acc[output], (size_t)clusters, sizeof(int64_t), compare_int64);
    reach = acc[output][clusters * 95 / 100] * mult;
    while (shift < 31 && reach >> shift > (output == 0 ? 640 : 320)) shift++;
    put_const(bank, group + 4, shift);
  }
  snprintf(note, sizeof(note), "Written by the model self-test from %s with random position rows, seed %u", in_path,
           seed);
  if (write_bank_file(bank, out_path, note)) {
    printf("FAIL model: cannot write %s\n", out_path);
    return 1;
  }
  printf("model: wrote %s with shifts %lld and %lld\n", out_path,
         (long long)aa_bank_const(bank, aa_head_group(AA_HEAD_DU) + 4),
         (long long)aa_bank_const(bank, aa_head_group(AA_HEAD_DV) + 4));
  return 0;
}

/* Print the model's CRC of each bank file */
static int print_file_crcs(int count, char **paths) {
  static uint8_t bank[AA_BANK_SIZE];
  int k;
  for (k = 0; k < count; k++) {
    if (aa_bank_load_file(bank, paths[k]) < 0) {
      printf("model: cannot read bank file %s\n", paths[k]);
      return 1;
    }
    printf("%s 0x%08x\n", paths[k], (unsigned)aa_bank_crc(bank));
  }
  return 0;
}

int main(int argc, char **argv) {
  if (argc == 5 && strcmp(argv[1], "--accuracy-csv") == 0)
    return write_accuracy_csv(argv[2], argv[3], atoi(argv[4]));
  if (argc >= 3 && strcmp(argv[1], "--crc") == 0) return print_file_crcs(argc - 2, argv + 2);
  if (argc == 5 && strcmp(argv[1], "--position-bank") == 0)
    return write_position_bank(argv[2], argv[3], (unsigned)strtoul(argv[4], NULL, 10));
  printf("model self-test\n");
  test_decode();
  test_rounding();
  test_plog();
  test_grid();
  test_two_cell_features();
  test_equal_seeds();
  test_invariants();
  test_exp();
  test_registers();
  test_bank_order();
  test_before_lock();
  test_sent_counters();
  test_links();
  test_dpi_packing();
  test_weight_sets();
  test_crc_image();
  test_crc_walker();
  test_crc_spoil();
  test_pos_layout();
  test_pos_requant();
  test_pos_rows();
  test_pos_centroid();
  test_pos_zero();
  test_pos_counter();
  test_pos_padded();
  test_pos_dpi();
  printf("%d checks, %d failed\n", checks, failures);
  if (failures) {
    printf("FAIL model\n");
    return 1;
  }
  printf("PASS model\n");
  return 0;
}
