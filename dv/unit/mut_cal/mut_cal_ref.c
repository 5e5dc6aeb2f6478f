/* Cell calibration reference over DPI */
#include <stdio.h>
#include <stdlib.h>
#include "aa_model.h"

static uint8_t bank[AA_BANK_SIZE];
static aa_crossing crossing;

/* Store one bank constant, failing on a layout that does not match */
static void put_constant(int offset, int width, int value) {
  aa_field field;
  if (!aa_bank_field(offset, &field) || field.width != width) {
    fprintf(stderr, "mut_cal_ref: no %d-bit constant at offset 0x%04x\n", width, offset);
    exit(1);
  }
  aa_bank_put(bank, &field, (uint64_t)value);
}

/* Export the bench functions unmangled, because Verilator builds this file as C++ */
extern "C" {

void mut_cal_set(int lane, int code, int gain, int threshold) {
  put_constant(AA_OFS_GAIN + 2 * lane, 12, gain);
  put_constant(AA_OFS_THR + 3 * lane, 18, threshold);
  crossing.code[lane] = (uint8_t)code;
}

void mut_cal_run(void) { aa_calibrate(bank, &crossing); }

int mut_cal_energy(int lane) { return (int)crossing.energy[lane]; }

int mut_cal_sat(int lane) { return crossing.saturated[lane]; }

int mut_cal_total(void) { return (int)crossing.total; }

}
