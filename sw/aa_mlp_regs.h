/* Aachen-MLP register map */
#ifndef AA_MLP_REGS_H
#define AA_MLP_REGS_H

#define AA_MLP_I2C_ADDR_DEFAULT 0x2Cu

/* Control space */
#define AA_MLP_ID                 0x0000u
#define AA_MLP_REVISION           0x0001u
#define AA_MLP_CTRL               0x0002u
#define AA_MLP_STATUS             0x0003u
#define AA_MLP_CLEAR              0x0004u
#define AA_MLP_LINK_DELAY(link)   (0x0010u + (link))
#define AA_MLP_LINK_MASK          0x001Cu
#define AA_MLP_BC0_PRESET         0x001Eu
#define AA_MLP_ORBIT_LAST         0x0020u
#define AA_MLP_TP_LINKS           0x0022u
#define AA_MLP_TP_CELLS           0x0024u
#define AA_MLP_MISALIGN(link)     (0x0030u + (link))
#define AA_MLP_LINK_ERR_STICKY    0x003Cu
#define AA_MLP_COUNTER(index)     (0x0040u + 2u * (index))
#define AA_MLP_CRC_A              0x0080u
#define AA_MLP_CRC_B              0x0088u
#define AA_MLP_CRC(bank)          (0x0080u + 8u * (bank))

#define AA_MLP_ID_VALUE           0xA7u
#define AA_MLP_REVISION_VALUE     0x03u
#define AA_MLP_NUM_LINKS          12u
#define AA_MLP_ORBIT_LAST_RESET   3563u

/* CTRL bits */
#define AA_MLP_CTRL_ARM           0x01u
#define AA_MLP_CTRL_TP_EN         0x02u

/* STATUS bits */
#define AA_MLP_STATUS_LOCKED        0x01u
#define AA_MLP_STATUS_BC_SYNCED     0x02u
#define AA_MLP_STATUS_FILL_DONE     0x04u
#define AA_MLP_STATUS_ACTIVE_BANK   0x08u
#define AA_MLP_STATUS_ARMED         0x10u
#define AA_MLP_STATUS_WRITE_BLOCKED 0x20u
#define AA_MLP_STATUS_WRITE_REFUSED 0x40u
#define AA_MLP_STATUS_UNARMED_SWAP  0x80u

/* CRC registers: CRC in bytes 0 to 3, FRESH in bit 0 of byte 4 */
#define AA_MLP_CRC_BYTES          5u
#define AA_MLP_CRC_FRESH          0x01u

/* CLEAR bits */
#define AA_MLP_CLEAR_COUNTERS     0x01u
#define AA_MLP_CLEAR_STICKY       0x02u

/* MISALIGN fields */
#define AA_MLP_MISALIGN_FLAG      0x80u
#define AA_MLP_MISALIGN_OFFSET    0x07u

/* Counter indices */
enum aa_mlp_counter {
  AA_MLP_CNT_LINK0 = 0,
  AA_MLP_CNT_STROBE = 12,
  AA_MLP_CNT_FCMD = 13,
  AA_MLP_CNT_UNARMED = 14,
  AA_MLP_CNT_REFUSED = 15,
  AA_MLP_CNT_CELL_SAT = 16,
  AA_MLP_CNT_SEED_OVF = 17,
  AA_MLP_CNT_FEAT_SAT = 18,
  AA_MLP_CNT_L1_SAT = 19,
  AA_MLP_CNT_L2_SAT = 20,
  AA_MLP_CNT_HEAD_SAT = 21,
  AA_MLP_CNT_OUT_SAT = 22,
  AA_MLP_CNT_EXP_CLAMP = 23,
  AA_MLP_CNT_QCUT = 24,
  AA_MLP_CNT_UPSET_WTS = 25,
  AA_MLP_CNT_UPSET_REG = 26,
  AA_MLP_CNT_UPSET_CTL = 27,
  AA_MLP_CNT_RESYNC = 28,
  AA_MLP_CNT_SWAP = 29,
  AA_MLP_CNT_POS_SAT = 30,
  AA_MLP_NUM_COUNTERS = 31
};

/* Bank space */
#define AA_MLP_BANK_BASE(bank)    (0x8000u + 0x2000u * (bank))
#define AA_MLP_GAIN(cell)         (0x0000u + 2u * (cell))
#define AA_MLP_THR(cell)          (0x0060u + 3u * (cell))
#define AA_MLP_SEED_THR           0x00F0u
#define AA_MLP_NBR(cell)          (0x0100u + 6u * (cell))
#define AA_MLP_FEAT_OFFSET(feat)  (0x0220u + 5u * (feat))
#define AA_MLP_FEAT_SCALE(feat)   (0x0222u + 5u * (feat))
#define AA_MLP_FEAT_SHIFT(feat)   (0x0224u + 5u * (feat))
#define AA_MLP_W1(neuron, input)  (0x0300u + 24u * (neuron) + (input))
#define AA_MLP_B1(neuron)         (0x0600u + 5u * (neuron))
#define AA_MLP_M1(neuron)         (0x0602u + 5u * (neuron))
#define AA_MLP_S1(neuron)         (0x0604u + 5u * (neuron))
#define AA_MLP_W2(neuron, input)  (0x0700u + 32u * (neuron) + (input))
#define AA_MLP_B2(neuron)         (0x0900u + 5u * (neuron))
#define AA_MLP_M2(neuron)         (0x0902u + 5u * (neuron))
#define AA_MLP_S2(neuron)         (0x0904u + 5u * (neuron))
#define AA_MLP_QTHR               0x09B0u
#define AA_MLP_ESHIFT             0x09B2u

/* Head outputs 0 and 1 below OUT, outputs 2 and 3 (du and dv) above it */
#define AA_MLP_HEAD_Z             0u
#define AA_MLP_HEAD_Q             1u
#define AA_MLP_HEAD_DU            2u
#define AA_MLP_HEAD_DV            3u
#define AA_MLP_WH(output, input)  \
  (((output) < 2u) ? (0x0980u + 16u * (output) + (input)) : (0x09C0u + 16u * ((output) - 2u) + (input)))
#define AA_MLP_BH(output)         \
  (((output) < 2u) ? (0x09A0u + 5u * (output)) : (0x09E0u + 5u * ((output) - 2u)))
#define AA_MLP_MH(output)         (AA_MLP_BH(output) + 2u)
#define AA_MLP_SH(output)         (AA_MLP_BH(output) + 4u)
#define AA_MLP_BANK_SIZE          0x09EAu

/* CRC image: AA_MLP_BANK_IMAGE_BYTES bytes from offset 0, each masked as read back
   An image of REVISION 0x02 or older (AA_MLP_BANK_IMAGE_BYTES_R2 bytes) must be padded with
   zeros to the full length and written whole, so that the head rows above OUT are cleared. */
#define AA_MLP_BANK_IMAGE_BYTES   0x09EAu
#define AA_MLP_BANK_IMAGE_BYTES_R2 0x09B3u
#define AA_MLP_CRC_POLY           0xEDB88320u

/* Mask of the bank byte at an offset, zero at unused offsets */
static inline unsigned char aa_mlp_bank_mask(unsigned offset)
{
  unsigned k;

  if (offset < 0x0060u) return (offset % 2u) ? 0x0Fu : 0xFFu;
  if (offset < 0x00F3u) return (offset % 3u == 2u) ? 0x03u : 0xFFu;
  if (offset < 0x0100u) return 0x00u;
  if (offset < 0x0220u) return 0xFFu;
  if (offset < 0x0298u) {
    k = (offset - 0x0220u) % 5u;
    return (k == 3u) ? 0x0Fu : (k == 4u) ? 0x1Fu : 0xFFu;
  }
  if (offset < 0x0300u) return 0x00u;
  if (offset < 0x0600u) return 0xFFu;
  if (offset < 0x06A0u) {
    k = (offset - 0x0600u) % 5u;
    return (k == 3u) ? 0x0Fu : (k == 4u) ? 0x1Fu : 0xFFu;
  }
  if (offset < 0x0700u) return 0x00u;
  if (offset < 0x0900u) return 0xFFu;
  if (offset < 0x0950u) {
    k = (offset - 0x0900u) % 5u;
    return (k == 3u) ? 0x0Fu : (k == 4u) ? 0x1Fu : 0xFFu;
  }
  if (offset < 0x0980u) return 0x00u;
  if (offset < 0x09A0u) return 0xFFu;
  if (offset < 0x09AAu) {
    k = (offset - 0x09A0u) % 5u;
    return (k == 3u) ? 0x0Fu : (k == 4u) ? 0x1Fu : 0xFFu;
  }
  if (offset == 0x09B0u) return 0xFFu;
  if (offset == 0x09B1u) return 0x03u;
  if (offset == 0x09B2u) return 0x0Fu;
  if (offset < 0x09C0u) return 0x00u;
  if (offset < 0x09E0u) return 0xFFu;
  if (offset < 0x09EAu) {
    k = (offset - 0x09E0u) % 5u;
    return (k == 3u) ? 0x0Fu : (k == 4u) ? 0x1Fu : 0xFFu;
  }
  return 0x00u;
}

/* Fast-command bits */
#define AA_MLP_FCMD_BC0           0x01u
#define AA_MLP_FCMD_RESYNC        0x02u
#define AA_MLP_FCMD_LINK_RESET    0x04u
#define AA_MLP_FCMD_BANK_SWAP     0x08u
#define AA_MLP_FCMD_PARITY        0x80u

#endif
