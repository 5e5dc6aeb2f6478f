/* Rounding, grid and bank layout */
#include <stdio.h>
#include <string.h>

#include "aa_model.h"

/* Rounding and saturation */
int64_t aa_floor_shift(int64_t p, int shift) {
  int64_t scale = (int64_t)1 << shift;
  if (p >= 0) return p / scale;
  return -((-p + scale - 1) / scale);
}

int64_t aa_rhe(int64_t p, int shift) {
  int64_t q, r, half;
  if (shift == 0) return p;
  q = aa_floor_shift(p, shift);
  r = p - q * ((int64_t)1 << shift);
  half = (int64_t)1 << (shift - 1);
  if (r > half || (r == half && (q & 1))) return q + 1;
  return q;
}

int64_t aa_sat(int64_t x, int64_t lo, int64_t hi, int *clipped) {
  if (x < lo) {
    if (clipped) *clipped = 1;
    return lo;
  }
  if (x > hi) {
    if (clipped) *clipped = 1;
    return hi;
  }
  return x;
}

int aa_log2_floor(uint64_t x) {
  int p = -1;
  while (x) {
    x >>= 1;
    p++;
  }
  return p;
}

/* Piecewise-linear log2 with four fraction bits */
int aa_plog(uint64_t x) {
  int p, m;
  if (x == 0) return 0;
  p = aa_log2_floor(x);
  if (p >= 4)
    m = (int)((x >> (p - 4)) & 15);
  else
    m = (int)((x << (4 - p)) & 15);
  return 16 * (p + 1) + m;
}

int aa_odd_parity32(uint32_t word) {
  int ones = 0;
  while (word) {
    ones += word & 1;
    word >>= 1;
  }
  return ones & 1;
}

int aa_odd_parity8(uint8_t word) { return aa_odd_parity32(word); }

/* Grid: row v holds max(0, v-4) <= u <= min(7, v+3) */
static int grid_ready;
static int cell_u_table[AA_NUM_CELLS];
static int cell_v_table[AA_NUM_CELLS];
static int cell_index_table[8][8];

static void grid_build(void) {
  int u, v, index = 0;
  if (grid_ready) return;
  for (v = 0; v < 8; v++) {
    for (u = 0; u < 8; u++) {
      cell_index_table[v][u] = -1;
      if (u >= (v - 4 > 0 ? v - 4 : 0) && u <= (v + 3 < 7 ? v + 3 : 7)) {
        cell_u_table[index] = u;
        cell_v_table[index] = v;
        cell_index_table[v][u] = index;
        index++;
      }
    }
  }
  grid_ready = 1;
}

int aa_cell_u(int cell) {
  grid_build();
  return cell_u_table[cell];
}

int aa_cell_v(int cell) {
  grid_build();
  return cell_v_table[cell];
}

int aa_cell_index(int u, int v) {
  grid_build();
  if (u < 0 || u > 7 || v < 0 || v > 7) return -1;
  return cell_index_table[v][u];
}

/* Default neighbours: (u+-1, v), (u, v+-1), (u+1, v+1), (u-1, v-1) */
uint64_t aa_hex_row(int cell) {
  static const int du[6] = {1, -1, 0, 0, 1, -1};
  static const int dv[6] = {0, 0, 1, -1, 1, -1};
  uint64_t row = 0;
  int k, other;
  for (k = 0; k < 6; k++) {
    other = aa_cell_index(aa_cell_u(cell) + du[k], aa_cell_v(cell) + dv[k]);
    if (other >= 0) row |= (uint64_t)1 << other;
  }
  return row;
}

/* Steps on the hexagonal grid between two cells */
int aa_hex_distance(int a, int b) {
  int du = aa_cell_u(b) - aa_cell_u(a);
  int dv = aa_cell_v(b) - aa_cell_v(a);
  int adu = du < 0 ? -du : du;
  int adv = dv < 0 ? -dv : dv;
  if ((du >= 0 && dv >= 0) || (du <= 0 && dv <= 0)) return adu > adv ? adu : adv;
  return adu + adv;
}

/* Cell code: value m for e = 0, else (8 + m) << (e - 1) */
int64_t aa_decode_cell(int code) {
  int e = (code >> 3) & 15;
  int m = code & 7;
  if (e == 0) return m;
  return (int64_t)(8 + m) << (e - 1);
}

/* Bank layout */
static void field_set(aa_field *f, int start, int bytes, int width, int is_signed) {
  f->start = start;
  f->bytes = bytes;
  f->width = width;
  f->is_signed = is_signed;
}

/* Requantization group: bias, multiplier, shift */
static void field_req(aa_field *f, int base, int offset) {
  int group = base + AA_REQ_STRIDE * ((offset - base) / AA_REQ_STRIDE);
  int within = offset - group;
  if (within < 2)
    field_set(f, group, 2, 16, 1);
  else if (within < 4)
    field_set(f, group + 2, 2, 12, 0);
  else
    field_set(f, group + 4, 1, 5, 0);
}

int aa_bank_field(int offset, aa_field *f) {
  if (offset < 0) return 0;
  if (offset < AA_OFS_THR) {
    field_set(f, offset & ~1, 2, 12, 0);
  } else if (offset < AA_OFS_SEED_THR) {
    field_set(f, AA_OFS_THR + 3 * ((offset - AA_OFS_THR) / 3), 3, 18, 0);
  } else if (offset < AA_OFS_SEED_THR + 3) {
    field_set(f, AA_OFS_SEED_THR, 3, 18, 0);
  } else if (offset < AA_OFS_NBR) {
    return 0;
  } else if (offset < AA_OFS_NBR + 6 * AA_NUM_CELLS) {
    field_set(f, AA_OFS_NBR + 6 * ((offset - AA_OFS_NBR) / 6), 6, 48, 0);
  } else if (offset < AA_OFS_FEAT) {
    return 0;
  } else if (offset < AA_OFS_FEAT + 5 * AA_NUM_FEAT) {
    int group = AA_OFS_FEAT + 5 * ((offset - AA_OFS_FEAT) / 5);
    int within = offset - group;
    if (within < 2)
      field_set(f, group, 2, 16, 1);
    else if (within < 4)
      field_set(f, group + 2, 2, 12, 0);
    else
      field_set(f, group + 4, 1, 5, 0);
  } else if (offset < AA_OFS_L1W) {
    return 0;
  } else if (offset < AA_OFS_L1W + AA_L1_N * AA_L1_IN) {
    field_set(f, offset, 1, 8, 1);
  } else if (offset < AA_OFS_L1R) {
    return 0;
  } else if (offset < AA_OFS_L1R + AA_REQ_STRIDE * AA_L1_N) {
    field_req(f, AA_OFS_L1R, offset);
  } else if (offset < AA_OFS_L2W) {
    return 0;
  } else if (offset < AA_OFS_L2W + AA_L2_N * AA_L2_IN) {
    field_set(f, offset, 1, 8, 1);
  } else if (offset < AA_OFS_L2R) {
    return 0;
  } else if (offset < AA_OFS_L2R + AA_REQ_STRIDE * AA_L2_N) {
    field_req(f, AA_OFS_L2R, offset);
  } else if (offset < AA_OFS_HW) {
    return 0;
  } else if (offset < AA_OFS_HW + AA_HEAD_PAIR * AA_HEAD_IN) {
    field_set(f, offset, 1, 8, 1);
  } else if (offset < AA_OFS_HR) {
    return 0;
  } else if (offset < AA_OFS_HR + AA_REQ_STRIDE * AA_HEAD_PAIR) {
    field_req(f, AA_OFS_HR, offset);
  } else if (offset < AA_OFS_QTHR) {
    return 0;
  } else if (offset < AA_OFS_QTHR + 2) {
    field_set(f, AA_OFS_QTHR, 2, 10, 1);
  } else if (offset == AA_OFS_ESHIFT) {
    field_set(f, AA_OFS_ESHIFT, 1, 4, 0);
  } else if (offset < AA_OFS_HWP) {
    return 0;
  } else if (offset < AA_OFS_HWP + (AA_HEAD_N - AA_HEAD_PAIR) * AA_HEAD_IN) {
    field_set(f, offset, 1, 8, 1);
  } else if (offset < AA_OFS_HRP) {
    return 0;
  } else if (offset < AA_OFS_HRP + AA_REQ_STRIDE * (AA_HEAD_N - AA_HEAD_PAIR)) {
    field_req(f, AA_OFS_HRP, offset);
  } else {
    return 0;
  }
  return 1;
}

/* Outputs 0 and 1 sit in HW and HR, the position outputs above OUT */
int aa_head_row(int output) {
  if (output < AA_HEAD_PAIR) return AA_OFS_HW + AA_HEAD_IN * output;
  return AA_OFS_HWP + AA_HEAD_IN * (output - AA_HEAD_PAIR);
}

int aa_head_group(int output) {
  if (output < AA_HEAD_PAIR) return AA_OFS_HR + AA_REQ_STRIDE * output;
  return AA_OFS_HRP + AA_REQ_STRIDE * (output - AA_HEAD_PAIR);
}

/* sat(floor((mean + delta) / 8), 0, 63) */
int aa_centroid(int mean, int delta) {
  return (int)aa_sat(aa_floor_shift((int64_t)mean + delta, AA_CENTROID_SHIFT), 0, AA_CENTROID_MAX, NULL);
}

uint64_t aa_bank_get(const uint8_t *bank, int offset, int bytes) {
  uint64_t value = 0;
  int k;
  for (k = bytes - 1; k >= 0; k--) value = (value << 8) | bank[offset + k];
  return value;
}

/* Constant whose first byte sits at offset, sign-extended where signed */
int64_t aa_bank_const(const uint8_t *bank, int offset) {
  aa_field f;
  uint64_t value;
  if (!aa_bank_field(offset, &f)) return 0;
  value = aa_bank_get(bank, f.start, f.bytes) & ((((uint64_t)1) << f.width) - 1);
  if (f.is_signed && (value >> (f.width - 1)) & 1) return (int64_t)value - ((int64_t)1 << f.width);
  return (int64_t)value;
}

void aa_bank_put(uint8_t *bank, const aa_field *f, uint64_t value) {
  int k;
  value &= (((uint64_t)1) << f->width) - 1;
  for (k = 0; k < f->bytes; k++) bank[f->start + k] = (uint8_t)(value >> (8 * k));
}

/* Reset values: unit gain, hexagonal neighbours, zero elsewhere */
void aa_bank_reset(uint8_t *bank) {
  aa_field f;
  int i;
  memset(bank, 0, AA_BANK_SIZE);
  for (i = 0; i < AA_NUM_CELLS; i++) {
    aa_bank_field(AA_OFS_GAIN + 2 * i, &f);
    aa_bank_put(bank, &f, 2048);
    aa_bank_field(AA_OFS_NBR + 6 * i, &f);
    aa_bank_put(bank, &f, aa_hex_row(i));
  }
}

/* Bank image file: "OFFSET VALUE" in hex per constant, # starts a comment */
int aa_bank_load_file(uint8_t *bank, const char *path) {
  FILE *file = fopen(path, "r");
  char line[256];
  int constants = 0;
  if (!file) return -1;
  aa_bank_reset(bank);
  while (fgets(line, sizeof(line), file)) {
    unsigned offset;
    unsigned long long value;
    aa_field f;
    char extra;
    if (line[0] == '#' || line[0] == '\n') continue;
    if (sscanf(line, "%x %llx %c", &offset, &value, &extra) != 2 || !aa_bank_field((int)offset, &f) ||
        f.start != (int)offset) {
      fclose(file);
      return -1;
    }
    aa_bank_put(bank, &f, value);
    constants++;
  }
  fclose(file);
  return constants;
}
