/* Phase lock, fast commands, links and counters */
#include <stdlib.h>
#include <string.h>

#include "aa_model.h"

static void count(aa_ref *m, int index, int amount) {
  int value = m->counter[index] + amount;
  m->counter[index] = (uint16_t)(value > 0xFFFF ? 0xFFFF : value);
}

aa_ref *aa_ref_new(void) {
  aa_ref *m = (aa_ref *)calloc(1, sizeof(aa_ref));
  if (m) aa_ref_reset(m);
  return m;
}

void aa_ref_free(aa_ref *m) { free(m); }

/* Hardware reset */
void aa_ref_reset(aa_ref *m) {
  memset(m, 0, sizeof(*m));
  aa_bank_reset(m->bank[0]);
  aa_bank_reset(m->bank[1]);
  m->orbit_last = AA_ORBIT_LAST_RESET;
  aa_walker_reset(&m->walker);
}

int aa_ref_status(const aa_ref *m) {
  int status = 0;
  if (m->locked) status |= AA_STATUS_LOCKED;
  if (m->bc_synced) status |= AA_STATUS_BC_SYNCED;
  if (m->locked && m->fill >= AA_LATENCY_CROSSINGS) status |= AA_STATUS_FILL_DONE;
  if (m->active_bank) status |= AA_STATUS_ACTIVE_BANK;
  if (m->armed) status |= AA_STATUS_ARMED;
  if (m->armed || m->blocked > 0) status |= AA_STATUS_WRITE_BLOCKED;
  if (m->write_refused) status |= AA_STATUS_WRITE_REFUSED;
  if (m->unarmed_swap) status |= AA_STATUS_UNARMED_SWAP;
  return status;
}

/* Count the flags of a crossing whose output has now been sent */
static void send_oldest(aa_ref *m) {
  int k;
  if (m->pending_count < AA_LATENCY_CROSSINGS) return;
  for (k = 0; k < AA_NUM_COUNTERS; k++)
    if (m->pending[0].increment[k]) count(m, k, m->pending[0].increment[k]);
  memmove(&m->pending[0], &m->pending[1], sizeof(aa_pending) * (AA_LATENCY_CROSSINGS - 1));
  m->pending_count--;
}

static void hold_for_sending(aa_ref *m, const aa_crossing *x) {
  aa_pending *p = &m->pending[m->pending_count++];
  int k;
  memset(p, 0, sizeof(*p));
  p->increment[AA_CNT_CELL_SAT] = (uint16_t)(x->cell_sat_any != 0);
  p->increment[AA_CNT_SEED_OVF] = (uint16_t)(x->overflow != 0);
  for (k = 0; k < AA_NUM_CLUS; k++) {
    const aa_slot *s = &x->slot[k];
    if (!s->valid) continue;
    p->increment[AA_CNT_FEAT_SAT] += (s->flags & AA_FLAG_FEAT_SAT) != 0;
    p->increment[AA_CNT_L1_SAT] += (s->flags & AA_FLAG_L1_SAT) != 0;
    p->increment[AA_CNT_L2_SAT] += (s->flags & AA_FLAG_L2_SAT) != 0;
    p->increment[AA_CNT_HEAD_SAT] += (s->flags & AA_FLAG_HEAD_SAT) != 0;
    p->increment[AA_CNT_OUT_SAT] += (s->flags & AA_FLAG_OUT_SAT) != 0;
    p->increment[AA_CNT_EXP_CLAMP] += (s->flags & AA_FLAG_EXP_CLAMP) != 0;
    p->increment[AA_CNT_QCUT] += !s->kept;
    p->increment[AA_CNT_POS_SAT] += (s->flags & AA_FLAG_POS_SAT) != 0;
  }
}

static uint32_t test_pattern_word(const aa_ref *m, int bc) {
  uint32_t word = (m->tp_cells & 0x0FFFFFFFu) | ((uint32_t)(bc & 7) << 29);
  if (!aa_odd_parity32(word)) word |= 1u << 28;
  return word;
}

/* Delay lines, mask, test pattern and link checks */
static void link_stage(aa_ref *m, const uint32_t links[AA_NUM_LINKS], int bc0, aa_crossing *x) {
  int link, k;

  for (link = 0; link < AA_NUM_LINKS; link++) {
    uint32_t word;
    int parity_error, bc_error, bad;
    int word_bc;

    memmove(&m->delay_line[link][1], &m->delay_line[link][0], sizeof(uint32_t) * AA_MAX_DELAY);
    m->delay_line[link][0] = links[link];

    if ((m->link_mask >> link) & 1) {
      m->misaligned[link] = 0;
      m->misalign_offset[link] = 0;
      for (k = 0; k < AA_CELLS_PER_LINK; k++) x->code[AA_CELLS_PER_LINK * link + k] = 0;
      continue;
    }

    word = m->delay_line[link][m->link_delay[link]];
    if (m->tp_en && ((m->tp_links >> link) & 1)) {
      word = test_pattern_word(m, x->bc);
      x->test_pattern = 1;
    }

    /* Parity, then the BC0 alignment check, then the BC check */
    word_bc = (int)(word >> 29) & 7;
    parity_error = !aa_odd_parity32(word);
    bc_error = 0;
    if (bc0 && !parity_error) {
      if (word_bc != (x->bc & 7)) {
        m->misaligned[link] = 1;
        m->misalign_offset[link] = (word_bc - (x->bc & 7)) & 7;
      } else {
        m->misaligned[link] = 0;
        m->misalign_offset[link] = 0;
      }
    }
    if (m->bc_synced && !bc0 && !parity_error && word_bc != (x->bc & 7)) bc_error = 1;

    bad = parity_error || bc_error || m->misaligned[link];
    if (parity_error || bc_error) {
      count(m, AA_CNT_LINK0 + link, 1);
      m->link_err_sticky |= 1 << link;
      x->link_error_any = 1;
    }
    if (m->misaligned[link]) x->misaligned_any = 1;
    if (bad) x->bad_links |= (uint16_t)(1u << link);
    for (k = 0; k < AA_CELLS_PER_LINK; k++)
      x->code[AA_CELLS_PER_LINK * link + k] = bad ? 0 : (uint8_t)((word >> (7 * k)) & 0x7F);
  }
}

/* One crossing that has been taken, at phase 0 or at a relock */
static void run_crossing(aa_ref *m, const uint32_t links[AA_NUM_LINKS], uint8_t fcmd, int has_fcmd,
                         uint32_t words[4]) {
  aa_crossing *x = &m->last;
  int commands = 0;
  int link;

  memset(x, 0, sizeof(*x));

  /* Blocked window counts crossing starts */
  if (m->blocked > 0) m->blocked--;

  /* Fast-command word */
  if (has_fcmd) {
    if (!aa_odd_parity8(fcmd) || (fcmd & AA_FCMD_RESERVED))
      count(m, AA_CNT_FCMD, 1);
    else
      commands = fcmd;
  }

  /* Resync and link reset act first */
  if (commands & AA_FCMD_RESYNC) {
    for (link = 0; link < AA_NUM_LINKS; link++) {
      m->misaligned[link] = 0;
      m->misalign_offset[link] = 0;
    }
    m->link_err_sticky = 0;
    count(m, AA_CNT_RESYNC, 1);
  }
  if (commands & AA_FCMD_LINK_RESET) {
    memset(m->delay_line, 0, sizeof(m->delay_line));
    for (link = 0; link < AA_NUM_LINKS; link++) {
      m->misaligned[link] = 0;
      m->misalign_offset[link] = 0;
      m->counter[AA_CNT_LINK0 + link] = 0;
    }
  }

  /* Bunch count */
  if (m->crossings_seen == 0)
    m->bc = 0;
  else if (m->bc == m->orbit_last)
    m->bc = 0;
  else
    m->bc = (m->bc + 1) & 0xFFF;
  if (commands & AA_FCMD_BC0) m->bc = m->bc0_preset;
  m->crossings_seen++;
  x->bc = m->bc;
  x->bc0 = (commands & AA_FCMD_BC0) != 0;

  /* Links, with the synchronized state from before this crossing */
  link_stage(m, links, x->bc0, x);
  if (x->bc0) m->bc_synced = 1;

  /* Bank swap */
  if (commands & AA_FCMD_BANK_SWAP) {
    if (m->armed) {
      m->active_bank ^= 1;
      m->armed = 0;
      m->blocked = AA_BLOCK_CROSSINGS;
      count(m, AA_CNT_SWAP, 1);
    } else {
      m->unarmed_swap = 1;
      count(m, AA_CNT_UNARMED, 1);
    }
  }
  x->bank = m->active_bank;

  aa_datapath(m->bank[x->bank], x);
  hold_for_sending(m, x);
  memcpy(words, x->words, sizeof(x->words));
}

void aa_ref_crossing(aa_ref *m, const uint32_t links[AA_NUM_LINKS], uint8_t fcmd, int has_strobe,
                     uint32_t words[4]) {
  if (!m->locked) {
    memset(words, 0, 4 * sizeof(uint32_t));
    return;
  }
  if (!has_strobe) count(m, AA_CNT_STROBE, 1);
  if (m->fill < AA_LATENCY_CROSSINGS) m->fill++;
  send_oldest(m);
  run_crossing(m, links, fcmd, has_strobe, words);
}

int aa_ref_strobe_at_phase(aa_ref *m, const uint32_t links[AA_NUM_LINKS], uint8_t fcmd, int phase,
                           uint32_t words[4]) {
  int resync = aa_odd_parity8(fcmd) && !(fcmd & AA_FCMD_RESERVED) && (fcmd & AA_FCMD_RESYNC);
  memset(words, 0, 4 * sizeof(uint32_t));

  /* First lock or relock: crossings in flight are flushed and never counted */
  if (!m->locked || resync) {
    /* A relock in old phase 13 still sends the output due at the old phase 0 */
    if (m->locked && phase == AA_CYCLES - 1) send_oldest(m);
    m->locked = 1;
    m->fill = 0;
    m->pending_count = 0;
    run_crossing(m, links, fcmd, 1, words);
    return 1;
  }
  count(m, AA_CNT_STROBE, 1);
  return 0;
}

/* Strobe at a phase from 1 to 12, or while unlocked */
int aa_ref_offphase_strobe(aa_ref *m, const uint32_t links[AA_NUM_LINKS], uint8_t fcmd,
                           uint32_t words[4]) {
  return aa_ref_strobe_at_phase(m, links, fcmd, 1, words);
}

void aa_ref_upset_event(aa_ref *m, int group) {
  if (group >= 0 && group < 3) count(m, AA_CNT_UPSET_WTS + group, 1);
}
