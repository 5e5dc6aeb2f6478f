/* Exponential stage reference for the unit bench */
#include <math.h>
#include <stdint.h>

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define ITERS 19
#define Z_SCALE 9
#define X_FRAC 24
#define GAIN_FRAC 21
#define P_FRAC (X_FRAC + GAIN_FRAC)
#define LINEAR_FRAC 15
#define EOUT_MAX 65535

typedef unsigned __int128 wide_t;

static const int shifts[ITERS] = {1, 2, 3, 4, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16, 17};

/* Round half up, as the constants are defined */
static int64_t round_half_up(double value) { return (int64_t)floor(value + 0.5); }

double exp_libm(int z) { return exp((double)z / 32768.0); }

static int64_t gain(void) {
  double gain_k = 1.0;
  for (int i = 0; i < ITERS; i++) gain_k *= sqrt(1.0 - ldexp(1.0, -2 * shifts[i]));
  return round_half_up(ldexp(1.0, GAIN_FRAC) / gain_k);
}

/* X_19 of the default build, iterating one step at a time */
int exp_ref_x(int z) {
  int64_t x = 1;
  int64_t zi = (int64_t)z * (1 << Z_SCALE);
  int width = 0;

  for (int i = 0; i < ITERS; i++) {
    int d = zi >= 0 ? 1 : -1;
    int new_width = width + shifts[i] < X_FRAC ? width + shifts[i] : X_FRAC;
    int64_t aligned = x << (new_width - width);
    int64_t atanh_const = round_half_up(ldexp(atanh(ldexp(1.0, -shifts[i])), 24));
    x = aligned + d * (aligned >> shifts[i]);
    width = new_width;
    zi -= d * atanh_const;
  }
  return (int)x;
}

/* Factor of the AA_NO_EXP build */
int exp_ref_linear_y(int z) { return 32768 + z; }

/* P and its fraction bits */
static wide_t product(int energy, int factor, int linear) {
  wide_t p = (wide_t)(uint32_t)energy * (wide_t)(uint32_t)factor;
  return linear ? p : p * (wide_t)gain();
}

static int fraction(int linear) { return linear ? LINEAR_FRAC : P_FRAC; }

/* sat(rhe(P, FP + k), 0, 65535), the clip flag in bit 16 */
int exp_ref_eout(int energy, int factor, int linear, int k) {
  wide_t p = product(energy, factor, linear);
  int shift = fraction(linear) + k;
  wide_t quotient = p >> shift;
  wide_t remainder = p - (quotient << shift);
  wide_t half = (wide_t)1 << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1))) quotient++;
  if (quotient > EOUT_MAX) return EOUT_MAX | (1 << 16);
  return (int)quotient;
}

/* 1 when P lies exactly half way between two outputs */
int exp_ref_is_tie(int energy, int factor, int linear, int k) {
  wide_t p = product(energy, factor, linear);
  int shift = fraction(linear) + k;
  wide_t mask = ((wide_t)1 << shift) - 1;
  return (p & mask) == ((wide_t)1 << (shift - 1));
}

/* Smallest energy whose product has the half bit set, the k bits below it
   clear, something below the fixed fraction point, an even quotient and no
   clip. Returns -1 when k is zero or no energy below 2^24 qualifies. */
int exp_ref_sticky_energy(int factor, int linear, int k) {
  int fp = fraction(linear);
  int shift = fp + k;
  wide_t low_mask = ((wide_t)1 << (fp - 1)) - 1;
  wide_t k_mask = (((wide_t)1 << k) - 1) << (fp - 1);
  if (k == 0 || factor == 0) return -1;
  for (int energy = 1; energy < (1 << 24); energy++) {
    wide_t p = product(energy, factor, linear);
    wide_t quotient = p >> shift;
    if (quotient >= EOUT_MAX) break;
    if (((p >> (shift - 1)) & 1) && (p & k_mask) == 0 && (p & low_mask) != 0 && (quotient & 1) == 0) return energy;
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
