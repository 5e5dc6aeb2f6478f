/* Exponential stage reference for the unit bench */
#include <math.h>
#include <stdint.h>

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 wide;

#define ITERS 19
#define X_FRAC 24
#define FP_CORDIC 45
#define FP_LINEAR 15
#define EOUT_MAX 65535
#define FLAG_OUT_SAT 5
#define FLAG_POS_SAT 6
#define POS_MAX 511

/* Shifts and z constants of the iteration table, gain constant */
static const int shifts[ITERS] = {1, 2, 3, 4, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16, 17};
static const int64_t angles[ITERS] = {9215828, 4285116, 2108178, 1049945, 1049945, 524459, 262165,
                                      131075,  65536,   32768,   16384,   8192,    4096,    2048,
                                      2048,    1024,    512,     256,     128};
static const int64_t gain = 2532305;

double exp_libm(int z) { return exp((double)z / 32768.0); }

/* X_19 of the default build, one iteration at a time */
int exp_ref_x(int z) {
  int64_t x = 1;
  int64_t residual = (int64_t)z * 512;
  int fraction = 0;

  for (int i = 0; i < ITERS; i++) {
    int grow = fraction + shifts[i] > X_FRAC ? X_FRAC - fraction : shifts[i];
    int64_t aligned = x * ((int64_t)1 << grow);
    if (residual >= 0) {
      x = aligned + (aligned >> shifts[i]);
      residual -= angles[i];
    } else {
      x = aligned - (aligned >> shifts[i]);
      residual += angles[i];
    }
    fraction += grow;
  }
  return (int)x;
}

/* Factor of the AA_NO_EXP build */
int exp_ref_linear_y(int z) { return 32768 + z; }

static int fraction_point(int linear) { return linear ? FP_LINEAR : FP_CORDIC; }

/* P = factor * E * G, or factor * E in the linear build */
static wide product_of(int energy, int factor, int linear) {
  wide p = (wide)(uint32_t)energy * (wide)(uint32_t)factor;
  return linear ? p : p * (wide)gain;
}

/* 32-bit word 0, 1 or 2 of P */
int exp_ref_product_word(int energy, int factor, int linear, int word) {
  return (int)(uint32_t)(product_of(energy, factor, linear) >> (32 * word));
}

/* sat(rhe(P, FP + k), 0, 65535), the clip flag in bit 16 */
int exp_ref_eout(int energy, int factor, int linear, int k) {
  wide p = product_of(energy, factor, linear);
  int shift = fraction_point(linear) + k;
  wide quotient = p >> shift;
  wide remainder = p & (((wide)1 << shift) - 1);
  wide half = (wide)1 << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1))) quotient++;
  if (quotient > EOUT_MAX) return EOUT_MAX | (1 << 16);
  return (int)quotient;
}

/* 1 when P lies exactly half way between two outputs */
int exp_ref_is_tie(int energy, int factor, int linear, int k) {
  wide p = product_of(energy, factor, linear);
  int shift = fraction_point(linear) + k;
  return (p & (((wide)1 << shift) - 1)) == (wide)1 << (shift - 1);
}

/* Smallest energy whose output rounds up only through the bits below bit
   FP - 1: the half bit set, the k bits between it and bit FP - 1 clear,
   bits FP - 2 to 0 not all clear, an even quotient and no clip. Returns -1
   when no energy below 2^24 qualifies. */
int exp_ref_sticky_energy(int factor, int linear, int k) {
  int fp = fraction_point(linear);
  int shift = fp + k;
  wide half = (wide)1 << (shift - 1);
  wide low_limit = half + ((wide)1 << (fp - 1));
  if (factor == 0) return -1;
  for (int energy = 1; energy < (1 << 24); energy++) {
    wide p = product_of(energy, factor, linear);
    wide low = p & (((wide)1 << shift) - 1);
    wide quotient = p >> shift;
    if (quotient >= EOUT_MAX) break;
    if (low > half && low < low_limit && (quotient & 1) == 0) return energy;
  }
  return -1;
}

/* |P / (E 2^45) / exp(z / 2^15) - 1| for a P given as three words */
double exp_ref_relative_error(int word2, int word1, int word0, int energy, int z) {
  wide p = ((wide)(uint32_t)word2 << 64) | ((wide)(uint32_t)word1 << 32) | (wide)(uint32_t)word0;
  long double value = ldexpl((long double)p, -FP_CORDIC) / (long double)energy;
  long double error = value / (long double)exp_libm(z) - 1.0L;
  return (double)(error < 0 ? -error : error);
}

/* Flags of a loaded cluster: OUT_SAT from the energy clip and POS_SAT from the
   position clip replace their incoming copies, and an empty slot carries none */
int exp_ref_flags(int flags, int out_clip, int pos_clip, int valid) {
  int mask = (1 << FLAG_OUT_SAT) | (1 << FLAG_POS_SAT);
  if (!valid) return 0;
  return (flags & ~mask) | (out_clip ? 1 << FLAG_OUT_SAT : 0) | (pos_clip ? 1 << FLAG_POS_SAT : 0);
}

/* du or dv of a loaded cluster, taken as a signed 10-bit value, and zero for
   an empty slot */
int exp_ref_position(int offset, int valid) {
  int value = offset & 0x3FF;
  if (value > POS_MAX) value -= 1024;
  return valid ? value : 0;
}

#ifdef __cplusplus
}
#endif
