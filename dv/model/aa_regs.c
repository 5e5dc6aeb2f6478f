/* Register file and bank access */
#include <string.h>

#include "aa_model.h"

/* Collect a taken byte in the holding register or commit the whole constant.
   Returns 1 when the byte filled a lane, so that the next byte of the constant may follow it. */
static int bank_byte(aa_ref *m, int bank, int offset, int data) {
  aa_field f;
  uint64_t value;
  int position, k;
  if (!aa_bank_field(offset, &f)) return 0;
  position = offset - f.start;
  if (position < f.bytes - 1) {
    m->bank_hold[position] = (uint8_t)data;
    return 1;
  }
  value = (uint64_t)(data & 0xFF) << (8 * position);
  for (k = 0; k < position; k++) value |= (uint64_t)m->bank_hold[k] << (8 * k);
  aa_bank_put(m->bank[bank], &f, value);
  return 0;
}

/* Refusal by the bank state: active bank, armed swap, blocked window */
static int bank_write_refused(const aa_ref *m, int bank) {
  return bank == m->active_bank || m->armed || m->blocked > 0;
}

/* Refusal by the order of a constant: a byte above the first of a multi-byte
   constant is taken only when the bank write judged just before it, in either
   bank, was the byte below it in the same bank and was taken. The first byte of
   a constant, a one-byte constant and an unused offset never break the order. */
static int bank_order_refused(const aa_ref *m, int addr) {
  aa_field f;
  if (!aa_bank_field(addr & (AA_BANK_SIZE - 1), &f)) return 0;
  if ((addr & (AA_BANK_SIZE - 1)) == f.start) return 0;
  return m->bank_follow != addr;
}

/* Multi-byte control registers: first address, bytes, width */
typedef struct {
  int addr;
  int bytes;
  int width;
} aa_wide_reg;

static const aa_wide_reg wide_regs[] = {
    {AA_ADDR_LINK_MASK, 2, 12},  {AA_ADDR_BC0_PRESET, 2, 12}, {AA_ADDR_ORBIT_LAST, 2, 12},
    {AA_ADDR_TP_LINKS, 2, 12},   {AA_ADDR_TP_CELLS, 4, 28},
};

static uint32_t wide_read(const aa_ref *m, int addr) {
  switch (addr) {
    case AA_ADDR_LINK_MASK:
      return (uint32_t)m->link_mask;
    case AA_ADDR_BC0_PRESET:
      return (uint32_t)m->bc0_preset;
    case AA_ADDR_ORBIT_LAST:
      return (uint32_t)m->orbit_last;
    case AA_ADDR_TP_LINKS:
      return (uint32_t)m->tp_links;
    case AA_ADDR_TP_CELLS:
      return m->tp_cells;
    case AA_ADDR_LINK_ERR_STICKY:
      return (uint32_t)m->link_err_sticky;
    default:
      return 0;
  }
}

static void wide_commit(aa_ref *m, int addr, uint32_t value) {
  switch (addr) {
    case AA_ADDR_LINK_MASK:
      m->link_mask = (int)(value & 0xFFF);
      break;
    case AA_ADDR_BC0_PRESET:
      m->bc0_preset = (int)(value & 0xFFF);
      break;
    case AA_ADDR_ORBIT_LAST:
      m->orbit_last = (int)(value & 0xFFF);
      break;
    case AA_ADDR_TP_LINKS:
      m->tp_links = (int)(value & 0xFFF);
      break;
    case AA_ADDR_TP_CELLS:
      m->tp_cells = value & 0x0FFFFFFFu;
      break;
    default:
      break;
  }
}

static const aa_wide_reg *wide_find(int addr) {
  size_t k;
  for (k = 0; k < sizeof(wide_regs) / sizeof(wide_regs[0]); k++)
    if (addr >= wide_regs[k].addr && addr < wide_regs[k].addr + wide_regs[k].bytes) return &wide_regs[k];
  return NULL;
}

static void control_write(aa_ref *m, int addr, int data) {
  const aa_wide_reg *wide = wide_find(addr);
  int k;

  if (wide) {
    int position = addr - wide->addr;
    uint32_t value;
    if (position < wide->bytes - 1) {
      m->reg_hold[position] = (uint8_t)data;
      return;
    }
    value = (uint32_t)data << (8 * position);
    for (k = 0; k < position; k++) value |= (uint32_t)m->reg_hold[k] << (8 * k);
    wide_commit(m, wide->addr, value);
    return;
  }

  if (addr == AA_ADDR_CTRL) {
    m->armed = data & 1;
    m->tp_en = (data >> 1) & 1;
  } else if (addr == AA_ADDR_CLEAR) {
    if (data & 1) memset(m->counter, 0, sizeof(m->counter));
    if (data & 2) {
      m->link_err_sticky = 0;
      m->write_refused = 0;
      m->unarmed_swap = 0;
    }
  } else if (addr >= AA_ADDR_LINK_DELAY && addr < AA_ADDR_LINK_DELAY + AA_NUM_LINKS) {
    m->link_delay[addr - AA_ADDR_LINK_DELAY] = data & 7;
  }
}

/* One committed data byte; returns the acknowledge */
int aa_ref_i2c_write(aa_ref *m, int addr, int data) {
  int armed = aa_walker_take_call(m);
  addr &= 0xFFFF;
  data &= 0xFF;
  if (addr >= AA_BANK_A_BASE && addr < AA_BANK_SPACE_END) {
    int bank = addr >= AA_BANK_B_BASE;
    int refused = bank_write_refused(m, bank) || bank_order_refused(m, addr);
    /* Every bank write, taken or refused, ends the constant in progress */
    m->bank_follow = 0;
    if (armed) aa_walker_store_taken(m);
    if (refused) {
      m->counter[AA_CNT_REFUSED] = (uint16_t)(m->counter[AA_CNT_REFUSED] == 0xFFFF
                                                  ? 0xFFFF
                                                  : m->counter[AA_CNT_REFUSED] + 1);
      m->write_refused = 1;
      return 0;
    }
    if (bank_byte(m, bank, addr & (AA_BANK_SIZE - 1), data)) m->bank_follow = addr + 1;
    aa_walker_commit(m, bank);
    return 1;
  }
  if (addr < 0x0100) control_write(m, addr, data);
  return 1;
}

/* The voted byte changes in place and the holding register is left alone */
void aa_ref_backdoor_write(aa_ref *m, int addr, int data) {
  int offset;
  m->walker.armed = 0;
  addr &= 0xFFFF;
  if (addr < AA_BANK_A_BASE || addr >= AA_BANK_SPACE_END) return;
  offset = addr & (AA_BANK_SIZE - 1);
  m->bank[addr >= AA_BANK_B_BASE][offset] = (uint8_t)(data & aa_bank_byte_mask(offset));
}

/* One read byte */
int aa_ref_i2c_read(aa_ref *m, int addr) {
  int armed = aa_walker_take_call(m);
  addr &= 0xFFFF;
  if (addr >= AA_BANK_A_BASE && addr < AA_BANK_SPACE_END) {
    if (armed) aa_walker_store_taken(m);
    return m->bank[addr >= AA_BANK_B_BASE][addr & (AA_BANK_SIZE - 1)];
  }
  if (addr >= AA_ADDR_CRC_A && addr < AA_ADDR_CRC_B + 8) return aa_walker_read(m, addr, armed);

  if (addr >= AA_ADDR_COUNTERS && addr < AA_ADDR_COUNTERS + 2 * AA_NUM_COUNTERS) {
    int index = (addr - AA_ADDR_COUNTERS) / 2;
    if ((addr & 1) == 0) {
      m->counter_snapshot = (uint8_t)(m->counter[index] >> 8);
      m->counter_snapshot_owner = index + 1;
      return m->counter[index] & 0xFF;
    }
    /* The snapshot answers only the high byte of the counter it was taken from */
    if (m->counter_snapshot_owner == index + 1) return m->counter_snapshot;
    return (m->counter[index] >> 8) & 0xFF;
  }

  if (addr >= AA_ADDR_LINK_DELAY && addr < AA_ADDR_LINK_DELAY + AA_NUM_LINKS)
    return m->link_delay[addr - AA_ADDR_LINK_DELAY];
  if (addr >= AA_ADDR_MISALIGN && addr < AA_ADDR_MISALIGN + AA_NUM_LINKS) {
    int link = addr - AA_ADDR_MISALIGN;
    return (m->misaligned[link] << 7) | (m->misalign_offset[link] & 7);
  }
  if (addr == AA_ADDR_LINK_ERR_STICKY || addr == AA_ADDR_LINK_ERR_STICKY + 1)
    return (int)(wide_read(m, AA_ADDR_LINK_ERR_STICKY) >> (8 * (addr - AA_ADDR_LINK_ERR_STICKY))) & 0xFF;
  {
    const aa_wide_reg *wide = wide_find(addr);
    if (wide) return (int)(wide_read(m, wide->addr) >> (8 * (addr - wide->addr))) & 0xFF;
  }

  switch (addr) {
    case AA_ADDR_ID:
      return AA_ID_VALUE;
    case AA_ADDR_REVISION:
      return AA_REVISION_VALUE;
    case AA_ADDR_CTRL:
      return m->armed | (m->tp_en << 1);
    case AA_ADDR_STATUS:
      return aa_ref_status(m);
    default:
      return 0;
  }
}
