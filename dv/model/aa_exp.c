/* Exponential stage */
#include <math.h>

#include "aa_model.h"

#define EXP_ITERATIONS 19
#define EXP_X_FRACTION 24
#define EXP_Z_FRACTION 24
#define EXP_GAIN_FRACTION 21
#define EXP_FP (EXP_X_FRACTION + EXP_GAIN_FRACTION)
#define EXP_LINEAR_FP 15
#define EXP_EOUT_MAX 65535

/* Hyperbolic shifts, 4 and 13 repeated */
static const int shift_sequence[EXP_ITERATIONS] = {1, 2, 3, 4, 4, 5, 6, 7, 8, 9,
                                                   10, 11, 12, 13, 13, 14, 15, 16, 17};

int aa_exp_fraction_bits(void) {
#ifdef AA_NO_EXP
  return EXP_LINEAR_FP;
#else
  return EXP_FP;
#endif
}

/* z constant of shift s, 24 fraction bits, rounded to nearest */
int64_t aa_exp_angle(int shift) {
  return (int64_t)floor(atanh(ldexp(1.0, -shift)) * ldexp(1.0, EXP_Z_FRACTION) + 0.5);
}

/* Reciprocal CORDIC gain, 21 fraction bits */
int64_t aa_exp_gain(void) {
  double gain = 1.0;
  int i;
  for (i = 0; i < EXP_ITERATIONS; i++) gain *= sqrt(1.0 - ldexp(1.0, -2 * shift_sequence[i]));
  return (int64_t)floor(ldexp(1.0, EXP_GAIN_FRACTION) / gain + 0.5);
}

/* CORDIC result X_19, 24 fraction bits, gain not removed */
int64_t aa_exp_x(int z) {
  int64_t x = 1;
  int64_t angle = (int64_t)z * 512;
  int width = 0;
  int i;

  /* Rotate from x = y = 1 */
  for (i = 0; i < EXP_ITERATIONS; i++) {
    int shift = shift_sequence[i];
    int direction = angle >= 0 ? 1 : -1;
    int next_width = width + shift < EXP_X_FRACTION ? width + shift : EXP_X_FRACTION;
    int64_t a = x << (next_width - width);
    x = a + direction * (a >> shift);
    angle -= direction * aa_exp_angle(shift);
    width = next_width;
  }
  return x;
}

/* Factor that multiplies the energy */
int64_t aa_exp_factor(int z) {
#ifdef AA_NO_EXP
  return 32768 + z;
#else
  return aa_exp_x(z);
#endif
}

/* Exact product P, with the gain taken in through the energy */
aa_u128 aa_exp_product(int64_t energy, int z) {
#ifdef AA_NO_EXP
  return (aa_u128)energy * (aa_u128)aa_exp_factor(z);
#else
  aa_u128 energy_gain = (aa_u128)energy * (aa_u128)aa_exp_gain();
  return energy_gain * (aa_u128)aa_exp_x(z);
#endif
}

/* sat(rhe(P, FP + k), 0, 65535) on the unsigned product */
int aa_exp_correct(int64_t energy, int z, int eshift, int *clipped) {
  aa_u128 product = aa_exp_product(energy, z);
  int shift = aa_exp_fraction_bits() + eshift;
  aa_u128 quotient = product >> shift;
  aa_u128 remainder = product - (quotient << shift);
  aa_u128 half = (aa_u128)1 << (shift - 1);

  if (remainder > half || (remainder == half && (quotient & 1))) quotient++;
  if (quotient > EXP_EOUT_MAX) {
    if (clipped) *clipped = 1;
    return EXP_EOUT_MAX;
  }
  return (int)quotient;
}
