// Network reference for the MAC bench
#include <stdint.h>

#define L1_NEURONS 32
#define L1_INPUTS 24
#define L2_NEURONS 16
#define L2_INPUTS 32
#define HEAD_OUTPUTS 4
#define HEAD_CORR 0
#define HEAD_INPUTS 16

// Rounding of the last requantization: no tie, a tie kept even, a tie rounded up
enum { TIE_NONE = 0, TIE_DOWN = 1, TIE_UP = 2 };
static int last_tie;

// Divide by 2^shift with floor, then round half to even
static int64_t round_half_even(int64_t value, int shift)
{
    int64_t divisor;
    int64_t quotient;
    int64_t remainder;
    int64_t half;

    last_tie = TIE_NONE;
    if (shift == 0) {
        return value;
    }
    divisor = (int64_t)1 << shift;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) {
        quotient -= 1;
    }
    remainder = value - quotient * divisor;
    half = divisor / 2;
    if (remainder == half) {
        last_tie = (quotient & 1) != 0 ? TIE_UP : TIE_DOWN;
    }
    if (remainder > half || (remainder == half && (quotient & 1) != 0)) {
        quotient += 1;
    }
    return quotient;
}

// Clip to the range and report the clip
static int64_t saturate(int64_t value, int64_t low, int64_t high, int *clipped)
{
    if (value > high) {
        *clipped = 1;
        return high;
    }
    if (value < low) {
        *clipped = 1;
        return low;
    }
    return value;
}

static int64_t requantize(int64_t acc, int mult, int shift, int64_t low, int64_t high, int *clipped)
{
    return saturate(round_half_even(acc * (int64_t)mult, shift), low, high, clipped);
}

// One dense layer with ReLU on the requantized output
static int dense_relu(int neurons, int inputs, const int *in, const int *weight, const int *bias,
                      const int *mult, const int *shift, int *out)
{
    int clipped = 0;
    int j;
    int i;

    for (j = 0; j < neurons; j++) {
        int64_t acc = bias[j];
        int64_t y;

        for (i = 0; i < inputs; i++) {
            acc += (int64_t)weight[j * inputs + i] * in[i];
        }
        y = requantize(acc, mult[j], shift[j], -512, 511, &clipped);
        out[j] = y < 0 ? 0 : (int)y;
    }
    return clipped;
}

#ifdef __cplusplus
extern "C" void mac_ref_network(const int *features, const int *w1, const int *b1, const int *m1,
                                const int *s1, const int *w2, const int *b2, const int *m2,
                                const int *s2, const int *wh, const int *bh, const int *mh,
                                const int *sh, int *a1, int *a2, int *head, int *sat, int *tie);
#endif

// Evaluate layer one, layer two and the head for one cluster. The head gives z (16 bits),
// then q, du and dv (10 bits each), with a clip and a rounding tie per output.
void mac_ref_network(const int *features, const int *w1, const int *b1, const int *m1,
                     const int *s1, const int *w2, const int *b2, const int *m2, const int *s2,
                     const int *wh, const int *bh, const int *mh, const int *sh, int *a1, int *a2,
                     int *head, int *sat, int *tie)
{
    int o;
    int i;

    sat[0] = dense_relu(L1_NEURONS, L1_INPUTS, features, w1, b1, m1, s1, a1);
    sat[1] = dense_relu(L2_NEURONS, L2_INPUTS, a1, w2, b2, m2, s2, a2);

    for (o = 0; o < HEAD_OUTPUTS; o++) {
        int64_t acc = bh[o];

        for (i = 0; i < HEAD_INPUTS; i++) {
            acc += (int64_t)wh[o * HEAD_INPUTS + i] * a2[i];
        }
        sat[2 + o] = 0;
        if (o == HEAD_CORR) {
            head[o] = (int)requantize(acc, mh[o], sh[o], -32768, 32767, &sat[2 + o]);
        } else {
            head[o] = (int)requantize(acc, mh[o], sh[o], -512, 511, &sat[2 + o]);
        }
        tie[o] = last_tie;
    }
}
