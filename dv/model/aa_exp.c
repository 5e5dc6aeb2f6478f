/* Exponential stage */
#include <math.h>

#include "aa_model.h"

#define EXP_ITERATIONS 19
#define EXP_X_FRACTION 24
#define EXP_Z_FRACTION 24
#define EXP_FY 20
#define EXP_GAIN_FRACTION 21

/* Hyperbolic shifts, 4 and 13 repeated */
static const int shift_sequence[EXP_ITERATIONS] = {1, 2, 3, 4, 4, 5, 6, 7, 8, 9,
                                                   10, 11, 12, 13, 13, 14, 15, 16, 17};

int aa_exp_fraction_bits(void) { return EXP_FY; }

/* z constant of shift s, 24 fraction bits, rounded to nearest */
int64_t aa_exp_angle(int shift) { return (int64_t)floor(atanh(ldexp(1.0, -shift)) * 16777216.0 + 0.5); }

/* Gain compensation, 21 fraction bits */
int64_t aa_exp_gain(void) {
  double gain = 1.0;
  int i;
  for (i = 0; i < EXP_ITERATIONS; i++) gain *= sqrt(1.0 - ldexp(1.0, -2 * shift_sequence[i]));
  return (int64_t)floor(ldexp(1.0, EXP_GAIN_FRACTION) / gain + 0.5);
}

int64_t aa_exp_y(int z) {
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

  /* Remove the gain and round half up to FY fraction bits */
  return (x * aa_exp_gain() + ((int64_t)1 << 24)) >> 25;
}
