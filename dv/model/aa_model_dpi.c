/* Reference model DPI layer */
#include <stdint.h>
#include <unistd.h>

#include "aa_model.h"
#include "svdpi.h"

/* Bit i of a packed vector is bit i % 32 of word i / 32 */
static void unpack_words(const svBitVecVal *packed, uint32_t *words, int count) {
  int k;
  for (k = 0; k < count; k++) words[k] = (uint32_t)packed[k];
}

static void pack_words(const uint32_t *words, svBitVecVal *packed, int count) {
  int k;
  for (k = 0; k < count; k++) packed[k] = (svBitVecVal)words[k];
}

#ifdef __cplusplus
extern "C" {
#endif

void *aa_model_new(void) { return aa_ref_new(); }

void aa_model_free(void *model) { aa_ref_free((aa_ref *)model); }

void aa_model_reset(void *model) { aa_ref_reset((aa_ref *)model); }

void aa_model_crossing(void *model, const svBitVecVal *links, const svBitVecVal *fcmd,
                       svBit has_strobe, svBitVecVal *words) {
  uint32_t link_words[AA_NUM_LINKS];
  uint32_t out[4];
  unpack_words(links, link_words, AA_NUM_LINKS);
  aa_ref_crossing((aa_ref *)model, link_words, (uint8_t)(fcmd[0] & 0xFF), has_strobe & 1, out);
  pack_words(out, words, 4);
}

svBit aa_model_offphase_strobe(void *model, const svBitVecVal *links, const svBitVecVal *fcmd,
                               svBitVecVal *words) {
  uint32_t link_words[AA_NUM_LINKS];
  uint32_t out[4];
  int taken;
  unpack_words(links, link_words, AA_NUM_LINKS);
  taken = aa_ref_offphase_strobe((aa_ref *)model, link_words, (uint8_t)(fcmd[0] & 0xFF), out);
  pack_words(out, words, 4);
  return (svBit)(taken != 0);
}

svBit aa_model_strobe_at_phase(void *model, const svBitVecVal *links, const svBitVecVal *fcmd,
                                int phase, svBitVecVal *words) {
  uint32_t link_words[AA_NUM_LINKS];
  uint32_t out[4];
  int taken;
  unpack_words(links, link_words, AA_NUM_LINKS);
  taken = aa_ref_strobe_at_phase((aa_ref *)model, link_words, (uint8_t)(fcmd[0] & 0xFF), phase, out);
  pack_words(out, words, 4);
  return (svBit)(taken != 0);
}

svBit aa_model_i2c_write(void *model, int addr, int data) {
  return (svBit)(aa_ref_i2c_write((aa_ref *)model, addr, data) != 0);
}

int aa_model_i2c_read(void *model, int addr) { return aa_ref_i2c_read((aa_ref *)model, addr); }

void aa_model_backdoor_write(void *model, int addr, int data) {
  aa_ref_backdoor_write((aa_ref *)model, addr, data);
}

void aa_model_backdoor_commit(void *model, int bank, int offset) {
  aa_ref_backdoor_commit((aa_ref *)model, bank, offset);
}

int aa_model_edge(void *model, long long edge) { return aa_ref_edge((aa_ref *)model, (int64_t)edge); }

void aa_model_reset_release(void *model, long long b1) { aa_ref_reset_release((aa_ref *)model, (int64_t)b1); }

int aa_model_crc_image(void *model, int bank) {
  if (bank < 0 || bank > 1) return 0;
  return (int)aa_bank_crc(((aa_ref *)model)->bank[bank]);
}

void aa_model_crc_result(void *model, int bank, int *crc, svBit *fresh, long long *published) {
  uint32_t value = 0;
  int flag = 0;
  int64_t edge = -1;
  if (bank >= 0 && bank <= 1) aa_ref_crc_result((aa_ref *)model, bank, &value, &flag, &edge);
  *crc = (int)value;
  *fresh = (svBit)(flag != 0);
  *published = (long long)edge;
}

void aa_model_crc_next_pass(void *model, int bank, long long after, long long *first, long long *last) {
  int64_t f = -1;
  int64_t l = -1;
  if (bank >= 0 && bank <= 1) aa_ref_crc_next_pass((aa_ref *)model, bank, (int64_t)after, &f, &l);
  *first = (long long)f;
  *last = (long long)l;
}

void aa_model_slot_info(void *model, int slot, svBitVecVal *features, int *raw_energy, int *corr,
                        int *quality, int *valid, int *word_index) {
  const aa_slot *s;
  int k;
  for (k = 0; k < 8; k++) features[k] = 0;
  *raw_energy = 0;
  *corr = 0;
  *quality = 0;
  *valid = 0;
  *word_index = 0;
  if (slot < 0 || slot >= AA_NUM_CLUS) return;
  s = &((aa_ref *)model)->last.slot[slot];
  for (k = 0; k < AA_NUM_FEAT; k++) {
    uint32_t value = (uint32_t)s->feat[k] & 0x3FF;
    int bit = 10 * k;
    features[bit / 32] |= value << (bit % 32);
    if (bit % 32 > 22) features[bit / 32 + 1] |= value >> (32 - bit % 32);
  }
  *raw_energy = (int)s->energy;
  *corr = s->z;
  *quality = s->q;
  *valid = s->valid;
  *word_index = s->word_index;
}

void aa_model_slot_head(void *model, int slot, long long *product, int *shift) {
  const aa_slot *s;
  *product = 0;
  *shift = 0;
  if (slot < 0 || slot >= AA_NUM_CLUS) return;
  s = &((aa_ref *)model)->last.slot[slot];
  *product = (long long)s->z_product;
  *shift = s->z_shift;
}

void aa_model_slot_pos(void *model, int slot, int *ubar, int *vbar, int *du, int *dv, int *u, int *v,
                       svBit *pos_sat) {
  const aa_slot *s;
  *ubar = 0;
  *vbar = 0;
  *du = 0;
  *dv = 0;
  *u = 0;
  *v = 0;
  *pos_sat = 0;
  if (slot < 0 || slot >= AA_NUM_CLUS) return;
  s = &((aa_ref *)model)->last.slot[slot];
  if (!s->valid) return;
  *ubar = s->ubar;
  *vbar = s->vbar;
  *du = s->du;
  *dv = s->dv;
  *u = s->u;
  *v = s->v;
  *pos_sat = (svBit)((s->flags & AA_FLAG_POS_SAT) != 0);
}

void aa_model_slot_pos_head(void *model, int slot, long long *du_product, int *du_shift, long long *dv_product,
                            int *dv_shift) {
  const aa_slot *s;
  *du_product = 0;
  *du_shift = 0;
  *dv_product = 0;
  *dv_shift = 0;
  if (slot < 0 || slot >= AA_NUM_CLUS) return;
  s = &((aa_ref *)model)->last.slot[slot];
  *du_product = (long long)s->pos_product[0];
  *du_shift = s->pos_shift[0];
  *dv_product = (long long)s->pos_product[1];
  *dv_shift = s->pos_shift[1];
}

int aa_model_centroid(int mean, int delta) { return aa_centroid(mean, delta); }

int aa_model_slot_flags(void *model, int slot) {
  if (slot < 0 || slot >= AA_NUM_CLUS) return 0;
  return ((aa_ref *)model)->last.slot[slot].flags;
}

void *aa_model_clone(void *model) {
  aa_ref *copy = aa_ref_new();
  if (copy) *copy = *(const aa_ref *)model;
  return copy;
}

long long aa_model_exp(int z) { return (long long)aa_exp_factor(z); }

void aa_model_upset_event(void *model, int group) { aa_ref_upset_event((aa_ref *)model, group); }

int aa_tb_process_id(void) { return (int)getpid(); }

#ifdef __cplusplus
}
#endif
