/* Bank CRC walker */
#include <string.h>

#include "aa_model.h"

/* Reflected CRC-32 of zlib: pass 0 to start, the result to continue */
uint32_t aa_crc32(uint32_t crc, const uint8_t *data, int length) {
  int k, bit;
  crc = ~crc;
  for (k = 0; k < length; k++) {
    crc ^= data[k];
    for (bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (AA_CRC_POLY & (0u - (crc & 1u)));
  }
  return ~crc;
}

/* The bank array holds every constant masked to its width and zero elsewhere,
   so its first AA_IMAGE_BYTES bytes are the readback image */
uint32_t aa_bank_crc(const uint8_t *bank) { return aa_crc32(0, bank, AA_IMAGE_BYTES); }

/* Mask of the bits a bank byte reads back */
int aa_bank_byte_mask(int offset) {
  aa_field f;
  int bits;
  if (!aa_bank_field(offset, &f)) return 0;
  bits = f.width - 8 * (offset - f.start);
  if (bits <= 0) return 0;
  return bits >= 8 ? 0xFF : (1 << bits) - 1;
}

static uint32_t fold(uint32_t acc, uint8_t data) {
  int bit;
  acc ^= data;
  for (bit = 0; bit < 8; bit++) acc = (acc >> 1) ^ (AA_CRC_POLY & (0u - (acc & 1u)));
  return acc;
}

/* Load the result unless a byte taken into the bank committed from F - 1 on */
static void publish(aa_walker *w) {
  int bank = w->publish_bank;
  w->publish_pending = 0;
  if (w->commit_last[bank] != AA_EDGE_NONE && w->commit_last[bank] >= w->publish_first - 1) return;
  w->crc[bank] = w->publish_crc;
  w->fresh[bank] = 1;
  w->published[bank] = w->publish_edge;
}

/* Apply every walker read and publication at edges before the given one */
static void advance(aa_ref *m, int64_t edge) {
  aa_walker *w = &m->walker;
  if (w->running) {
    while (w->next_read < edge) {
      int64_t read = w->next_read++;
      if (w->publish_pending && w->publish_edge <= read) publish(w);
      if (read == w->taken_last) continue;

      /* Fold one byte of the image */
      if (w->offset == 0) {
        w->first = read;
        w->acc = AA_CRC_INIT;
      }
      w->acc = fold(w->acc, m->bank[w->bank][w->offset]);
      w->offset++;

      /* Close the pass and turn to the other bank */
      if (w->offset == AA_IMAGE_BYTES) {
        w->publish_pending = 1;
        w->publish_bank = w->bank;
        w->publish_first = w->first;
        w->publish_edge = read + AA_PUBLISH_DELAY;
        w->publish_crc = ~w->acc;
        w->offset = 0;
        w->bank ^= 1;
      }
    }
  }
  if (w->publish_pending && w->publish_edge < edge) publish(w);
}

void aa_walker_reset(aa_walker *w) {
  memset(w, 0, sizeof(*w));
  w->edge = AA_EDGE_NONE;
  w->taken_last = AA_EDGE_NONE;
  w->commit_last[0] = AA_EDGE_NONE;
  w->commit_last[1] = AA_EDGE_NONE;
  w->published[0] = AA_EDGE_NONE;
  w->published[1] = AA_EDGE_NONE;
}

int aa_ref_edge(aa_ref *m, int64_t edge) {
  aa_walker *w = &m->walker;
  w->armed = 1;
  if (w->edge != AA_EDGE_NONE && edge < w->edge) {
    w->late_calls++;
    return 1;
  }
  w->edge = edge;
  advance(m, edge);
  return 0;
}

void aa_ref_reset_release(aa_ref *m, int64_t b1) {
  aa_walker *w = &m->walker;
  w->running = 1;
  w->next_read = b1 + AA_WALK_START;
  w->bank = 0;
  w->offset = 0;
  if (w->edge != AA_EDGE_NONE && w->edge > w->next_read) advance(m, w->edge);
}

/* Take the armed state for this call */
int aa_walker_take_call(aa_ref *m) {
  int armed = m->walker.armed;
  m->walker.armed = 0;
  return armed;
}

/* An I2C bank byte, read or written, takes the store cycle of the current edge */
void aa_walker_store_taken(aa_ref *m) {
  if (m->walker.edge != AA_EDGE_NONE) m->walker.taken_last = m->walker.edge;
}

/* A byte taken into a bank commits at the current edge */
void aa_walker_commit(aa_ref *m, int bank) {
  m->walker.commit_last[bank] = m->walker.edge;
  m->walker.fresh[bank] = 0;
}

/* One byte of CRC_A or CRC_B */
int aa_walker_read(aa_ref *m, int addr, int armed) {
  aa_walker *w = &m->walker;
  int bank = addr >= AA_ADDR_CRC_B;
  int position = addr - (bank ? AA_ADDR_CRC_B : AA_ADDR_CRC_A);
  if (position == 0) {
    if (armed) w->snapshot[bank] = (w->crc[bank] >> 8) | ((uint32_t)w->fresh[bank] << 24);
    return (int)(w->crc[bank] & 0xFF);
  }
  if (position < AA_CRC_BYTES) return (int)(w->snapshot[bank] >> (8 * (position - 1))) & 0xFF;
  return 0;
}

void aa_ref_crc_result(aa_ref *m, int bank, uint32_t *crc, int *fresh, int64_t *published) {
  const aa_walker *w = &m->walker;
  *crc = w->crc[bank];
  *fresh = w->fresh[bank];
  *published = w->published[bank] == AA_EDGE_NONE ? -1 : w->published[bank];
}

void aa_ref_crc_next_pass(aa_ref *m, int bank, int64_t after, int64_t *first, int64_t *last) {
  const aa_walker *w = &m->walker;
  int64_t read, start;
  int position, distance;
  *first = -1;
  *last = -1;
  if (!w->running) return;

  /* A pass that has ended or is under way */
  if (w->publish_pending && w->publish_bank == bank && w->publish_first > after) {
    *first = w->publish_first;
    *last = w->publish_edge - AA_PUBLISH_DELAY;
    return;
  }
  read = w->next_read;
  if (read == w->taken_last) read++;
  if (w->bank == bank && w->offset > 0 && w->first > after) {
    *first = w->first;
    *last = read + (AA_IMAGE_BYTES - w->offset) - 1;
    return;
  }

  /* Later passes follow without a gap */
  position = w->bank * AA_IMAGE_BYTES + w->offset;
  distance = (bank * AA_IMAGE_BYTES - position + AA_WALK_PAIR) % AA_WALK_PAIR;
  start = read + distance;
  while (start <= after) start += AA_WALK_PAIR;
  *first = start;
  *last = start + AA_IMAGE_BYTES - 1;
}
