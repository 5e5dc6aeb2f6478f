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
#define Y_FRAC 20
#define LINEAR_FRAC 15
#define EOUT_MAX 65535

static const int shifts[ITERS] = {1, 2, 3, 4, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16, 17};

/* Round half up, as the constants are defined */
static int64_t round_half_up(double value) { return (int64_t)floor(value + 0.5); }

double exp_libm(int z) { return exp((double)z / 32768.0); }

/* Factor of the default build, iterating one step at a time */
int exp_ref_y(int z) {
  double gain_k = 1.0;
  int64_t gain;
  int64_t x = 1;
  int64_t zi = (int64_t)z * (1 << Z_SCALE);
  int width = 0;

  for (int i = 0; i < ITERS; i++) gain_k *= sqrt(1.0 - ldexp(1.0, -2 * shifts[i]));
  gain = round_half_up(ldexp(1.0, GAIN_FRAC) / gain_k);

  for (int i = 0; i < ITERS; i++) {
    int d = zi >= 0 ? 1 : -1;
    int new_width = width + shifts[i] < X_FRAC ? width + shifts[i] : X_FRAC;
    int64_t aligned = x << (new_width - width);
    int64_t atanh_const = round_half_up(ldexp(atanh(ldexp(1.0, -shifts[i])), 24));
    x = aligned + d * (aligned >> shifts[i]);
    width = new_width;
    zi -= d * atanh_const;
  }

  int drop = X_FRAC + GAIN_FRAC - Y_FRAC;
  return (int)((x * gain + ((int64_t)1 << (drop - 1))) >> drop);
}

/* Factor of the AA_NO_EXP build */
int exp_ref_linear_y(int z) { return 32768 + z; }

int exp_ref_y_frac(int linear) { return linear ? LINEAR_FRAC : Y_FRAC; }

/* sat(rhe(E * Y, fy + k), 0, 65535), the clip flag in bit 16 */
int exp_ref_eout(int energy, int y, int fy, int k) {
  uint64_t product = (uint64_t)(uint32_t)energy * (uint64_t)(uint32_t)y;
  int shift = fy + k;
  uint64_t quotient = product >> shift;
  uint64_t remainder = product - (quotient << shift);
  uint64_t half = (uint64_t)1 << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1))) quotient++;
  if (quotient > EOUT_MAX) return EOUT_MAX | (1 << 16);
  return (int)quotient;
}

/* 1 when E * Y lies exactly half way between two outputs */
int exp_ref_is_tie(int energy, int y, int fy, int k) {
  uint64_t product = (uint64_t)(uint32_t)energy * (uint64_t)(uint32_t)y;
  int shift = fy + k;
  uint64_t mask = ((uint64_t)1 << shift) - 1;
  return (product & mask) == ((uint64_t)1 << (shift - 1));
}

/* Smallest energy whose product rounds up only through the bits that k shifts
   out: half bit set, nothing below it except those bits, even quotient and no
   clip. Returns -1 when no energy below 2^24 qualifies. */
int exp_ref_sticky_energy(int y, int fy, int k) {
  int shift = fy + k;
  uint64_t mask = ((uint64_t)1 << shift) - 1;
  uint64_t half = (uint64_t)1 << (shift - 1);
  uint64_t below = ((uint64_t)1 << k) - 1;
  if (k == 0 || y == 0) return -1;
  for (uint64_t energy = 1; energy < ((uint64_t)1 << 24); energy++) {
    uint64_t product = energy * (uint64_t)(uint32_t)y;
    uint64_t low = product & mask;
    uint64_t quotient = product >> shift;
    if (quotient >= EOUT_MAX) break;
    if (low > half && low - half <= below && (quotient & 1) == 0) return (int)energy;
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
