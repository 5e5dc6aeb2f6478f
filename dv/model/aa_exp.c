/* Exponential stage */
#include <math.h>

#include "aa_model.h"

#define AA_EXP_FY 24

int aa_exp_fraction_bits(void) { return AA_EXP_FY; }

int64_t aa_exp_y(int z) { return (int64_t)llrint(ldexp(exp(ldexp((double)z, -15)), AA_EXP_FY)); }
