/* Aachen-MLP reference model */
#ifndef AA_MODEL_H
#define AA_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Crossing and links */
#define AA_CYCLES 14
#define AA_NUM_LINKS 12
#define AA_CELLS_PER_LINK 4
#define AA_NUM_CELLS 48
#define AA_MAX_DELAY 7
#define AA_NUM_CLUS 3
#define AA_LATENCY_CROSSINGS 10
#define AA_BLOCK_CROSSINGS 10

/* Fast command bits */
#define AA_FCMD_BC0 0x01u
#define AA_FCMD_RESYNC 0x02u
#define AA_FCMD_LINK_RESET 0x04u
#define AA_FCMD_BANK_SWAP 0x08u
#define AA_FCMD_RESERVED 0x70u

/* Widths and limits */
#define AA_E_MAX 262143
#define AA_SUM_MASK 0xFFFFFFu
#define AA_NUM_FEAT 24
#define AA_SHAPE_FIRST 6
#define AA_SHAPE_LAST 11
#define AA_L1_N 32
#define AA_L1_IN 24
#define AA_L2_N 16
#define AA_L2_IN 32
#define AA_HEAD_N 4
#define AA_HEAD_PAIR 2
#define AA_HEAD_IN 16
#define AA_HEAD_CORR 0
#define AA_HEAD_QUAL 1
#define AA_HEAD_DU 2
#define AA_HEAD_DV 3

/* Position correction and centroid fields */
#define AA_POS_MIN (-512)
#define AA_POS_MAX 511
#define AA_UBAR_W 9
#define AA_CENTROID_SHIFT 3
#define AA_CENTROID_MAX 63

/* Per-cluster flags */
#define AA_FLAG_FEAT_SAT 0x01
#define AA_FLAG_L1_SAT 0x02
#define AA_FLAG_L2_SAT 0x04
#define AA_FLAG_HEAD_SAT 0x08
#define AA_FLAG_EXP_CLAMP 0x10
#define AA_FLAG_OUT_SAT 0x20
#define AA_FLAG_POS_SAT 0x40
#define AA_FLAG_LAYER_ANY \
  (AA_FLAG_FEAT_SAT | AA_FLAG_L1_SAT | AA_FLAG_L2_SAT | AA_FLAG_HEAD_SAT | AA_FLAG_OUT_SAT | AA_FLAG_POS_SAT)

/* Header bits */
#define AA_HDR_BC_LSB 20
#define AA_HDR_VALID 19
#define AA_HDR_BANK 18
#define AA_HDR_NCLUS_LSB 16
#define AA_HDR_LINK_ERR 15
#define AA_HDR_MISALIGNED 14
#define AA_HDR_CELL_SAT 13
#define AA_HDR_SEED_OVF 12
#define AA_HDR_LAYER_SAT 11
#define AA_HDR_EXP_CLAMP 10
#define AA_HDR_QCUT 9
#define AA_HDR_TEST_PATTERN 8
#define AA_HDR_BC0 7

/* Control-space addresses */
#define AA_ADDR_ID 0x0000
#define AA_ADDR_REVISION 0x0001
#define AA_ADDR_CTRL 0x0002
#define AA_ADDR_STATUS 0x0003
#define AA_ADDR_CLEAR 0x0004
#define AA_ADDR_LINK_DELAY 0x0010
#define AA_ADDR_LINK_MASK 0x001C
#define AA_ADDR_BC0_PRESET 0x001E
#define AA_ADDR_ORBIT_LAST 0x0020
#define AA_ADDR_TP_LINKS 0x0022
#define AA_ADDR_TP_CELLS 0x0024
#define AA_ADDR_MISALIGN 0x0030
#define AA_ADDR_LINK_ERR_STICKY 0x003C
#define AA_ADDR_COUNTERS 0x0040
#define AA_ADDR_CRC_A 0x0080
#define AA_ADDR_CRC_B 0x0088
#define AA_CRC_BYTES 5
#define AA_ID_VALUE 0xA7
#define AA_REVISION_VALUE 0x03
#define AA_ORBIT_LAST_RESET 3563

/* STATUS bits */
#define AA_STATUS_LOCKED 0x01
#define AA_STATUS_BC_SYNCED 0x02
#define AA_STATUS_FILL_DONE 0x04
#define AA_STATUS_ACTIVE_BANK 0x08
#define AA_STATUS_ARMED 0x10
#define AA_STATUS_WRITE_BLOCKED 0x20
#define AA_STATUS_WRITE_REFUSED 0x40
#define AA_STATUS_UNARMED_SWAP 0x80

/* Counters */
#define AA_NUM_COUNTERS 31
#define AA_CNT_LINK0 0
#define AA_CNT_STROBE 12
#define AA_CNT_FCMD 13
#define AA_CNT_UNARMED 14
#define AA_CNT_REFUSED 15
#define AA_CNT_CELL_SAT 16
#define AA_CNT_SEED_OVF 17
#define AA_CNT_FEAT_SAT 18
#define AA_CNT_L1_SAT 19
#define AA_CNT_L2_SAT 20
#define AA_CNT_HEAD_SAT 21
#define AA_CNT_OUT_SAT 22
#define AA_CNT_EXP_CLAMP 23
#define AA_CNT_QCUT 24
#define AA_CNT_UPSET_WTS 25
#define AA_CNT_UPSET_REG 26
#define AA_CNT_UPSET_CTL 27
#define AA_CNT_RESYNC 28
#define AA_CNT_SWAP 29
#define AA_CNT_POS_SAT 30

/* Bank space */
#define AA_BANK_A_BASE 0x8000
#define AA_BANK_B_BASE 0xA000
#define AA_BANK_SIZE 0x2000
#define AA_BANK_SPACE_END 0xC000
#define AA_OFS_GAIN 0x0000
#define AA_OFS_THR 0x0060
#define AA_OFS_SEED_THR 0x00F0
#define AA_OFS_NBR 0x0100
#define AA_OFS_FEAT 0x0220
#define AA_OFS_L1W 0x0300
#define AA_OFS_L1R 0x0600
#define AA_OFS_L2W 0x0700
#define AA_OFS_L2R 0x0900
#define AA_OFS_HW 0x0980
#define AA_OFS_HR 0x09A0
#define AA_OFS_QTHR 0x09B0
#define AA_OFS_ESHIFT 0x09B2
#define AA_OFS_HWP 0x09C0
#define AA_OFS_HRP 0x09E0
#define AA_OFS_LAST 0x09E9
#define AA_OFS_END 0x09EA
#define AA_IMAGE_BYTES AA_OFS_END
#define AA_REQ_STRIDE 5
#define AA_BANK_HOLD_BYTES 5
#define AA_REG_HOLD_BYTES 3

/* One constant of the bank layout */
typedef struct {
  int start;  /* offset of its first byte */
  int bytes;  /* size in bytes */
  int width;  /* significant bits */
  int is_signed;
} aa_field;

/* One cluster slot of a crossing */
typedef struct {
  int valid;
  int seed;
  int rank;
  int64_t energy; /* E */
  int64_t ring_energy[3];
  int n_cells;
  int n_ring[3];
  int n_saturated;
  int64_t sum_u, sum_v, sum_uu, sum_vv, sum_uv;
  int link_error;
  int ubar, vbar;
  int raw_feat[AA_NUM_FEAT];
  int feat[AA_NUM_FEAT];
  int act1[AA_L1_N];
  int act2[AA_L2_N];
  int64_t acc_peak; /* largest accumulator magnitude of any layer */
  int z;
  int64_t z_product; /* head accumulator times M before rounding */
  int z_shift;       /* head shift S of the log correction */
  int q;
  int du, dv;             /* position corrections, units of 2^-6 cell */
  int64_t pos_product[2]; /* du and dv accumulators times M before rounding */
  int pos_shift[2];
  int u, v; /* U and V of the cluster word */
  int64_t factor; /* X_19, or Y of the AA_NO_EXP build */
  int eout;
  int flags;
  int kept;
  int word_index;
  uint32_t word;
} aa_slot;

/* One crossing as the data path sees it */
typedef struct {
  int bc;
  int bank;
  int bc0;
  int link_error_any;
  int misaligned_any;
  int test_pattern;
  uint16_t bad_links;
  uint8_t code[AA_NUM_CELLS];
  int64_t energy[AA_NUM_CELLS];
  int saturated[AA_NUM_CELLS];
  int cell_sat_any;
  int64_t total;
  int64_t unclustered;
  int candidates;
  int overflow;
  int n_seeds;
  int owner[AA_NUM_CELLS]; /* slot index or -1 */
  int ring[AA_NUM_CELLS];  /* ring label of the owner footprint */
  aa_slot slot[AA_NUM_CLUS];
  uint32_t words[4];
} aa_crossing;

/* Bank CRC walker, its results and the CRC snapshots */
#define AA_EDGE_NONE INT64_MIN
#define AA_CRC_INIT 0xFFFFFFFFu
#define AA_CRC_POLY 0xEDB88320u
#define AA_WALK_PAIR (2 * AA_IMAGE_BYTES)
#define AA_PUBLISH_DELAY 3
#define AA_WALK_START 2

typedef struct {
  int64_t edge;       /* current edge, every event before it has been applied */
  int armed;          /* the next I2C call is the byte of the current edge */
  int late_calls;     /* calls whose edge lay before the current edge */
  int running;        /* released from reset */
  int64_t next_read;  /* edge that ends the walker's next read */
  int64_t taken_last; /* last store cycle taken by an I2C bank byte */
  int bank;           /* bank and offset of the next read */
  int offset;
  uint32_t acc;
  int64_t first;                /* F of the pass in progress */
  int64_t commit_last[2];       /* last commit edge of a byte taken into each bank */
  int publish_pending;          /* a pass has ended and waits for L + 3 */
  int publish_bank;
  int64_t publish_first;
  int64_t publish_edge;
  uint32_t publish_crc;
  uint32_t crc[2];              /* CRC_A, CRC_B */
  int fresh[2];                 /* FRESH_A, FRESH_B */
  int64_t published[2];         /* edge of the last publication, AA_EDGE_NONE before it */
  uint32_t snapshot[2];         /* bits 31 to 8 of the CRC and FRESH in bit 24 */
  int64_t override_edge;        /* walker read that a forced commit redirects */
  uint8_t override_byte;
} aa_walker;

/* Counter increments waiting for their output to be sent, by counter index */
typedef struct {
  uint16_t increment[AA_NUM_COUNTERS];
} aa_pending;

typedef struct aa_ref {
  /* Phase, fill and bunch counter */
  int locked;
  int crossings_seen;
  int fill;
  int bc;
  int bc_synced;

  /* Banks and swap state */
  uint8_t bank[2][AA_BANK_SIZE];
  uint8_t bank_hold[AA_BANK_HOLD_BYTES];
  int bank_follow; /* bank address of the only byte above the first of a constant that the
                      next bank write may be, 0 for none (after reset or any other write) */
  int active_bank;
  int armed;
  int blocked;

  /* Control-space registers */
  int tp_en;
  int link_delay[AA_NUM_LINKS];
  int link_mask;
  int bc0_preset;
  int orbit_last;
  int tp_links;
  uint32_t tp_cells;
  uint8_t reg_hold[AA_REG_HOLD_BYTES];
  int misaligned[AA_NUM_LINKS];
  int misalign_offset[AA_NUM_LINKS];
  int link_err_sticky;
  int write_refused;
  int unarmed_swap;
  uint16_t counter[AA_NUM_COUNTERS];
  uint8_t counter_snapshot;
  int counter_snapshot_owner; /* counter index plus one, 0 for none */

  /* Link delay lines, entry 0 is the newest word */
  uint32_t delay_line[AA_NUM_LINKS][AA_MAX_DELAY + 1];

  /* Crossings in flight, oldest first */
  aa_pending pending[AA_LATENCY_CROSSINGS];
  int pending_count;

  aa_walker walker;

  aa_crossing last;
} aa_ref;

/* Arithmetic helpers */
int64_t aa_floor_shift(int64_t p, int shift);
int64_t aa_rhe(int64_t p, int shift);
int64_t aa_sat(int64_t x, int64_t lo, int64_t hi, int *clipped);
int aa_log2_floor(uint64_t x);
int aa_plog(uint64_t x);
int aa_odd_parity32(uint32_t word);
int aa_odd_parity8(uint8_t word);

/* Grid */
int aa_cell_u(int cell);
int aa_cell_v(int cell);
int aa_cell_index(int u, int v);
uint64_t aa_hex_row(int cell);
int aa_hex_distance(int a, int b);

/* Cell code */
int64_t aa_decode_cell(int code);

/* Bank layout and access */
int aa_bank_field(int offset, aa_field *field);
uint64_t aa_bank_get(const uint8_t *bank, int offset, int bytes);
int64_t aa_bank_const(const uint8_t *bank, int offset);
void aa_bank_reset(uint8_t *bank);
void aa_bank_put(uint8_t *bank, const aa_field *field, uint64_t value);
int aa_bank_load_file(uint8_t *bank, const char *path);

/* Head rows and requantization groups of each output */
int aa_head_row(int output);
int aa_head_group(int output);

/* Corrected centroid field from a 9-bit mean and its correction */
int aa_centroid(int mean, int delta);

/* Data path of one crossing after aa_rx */
void aa_datapath(const uint8_t *bank, aa_crossing *x);
void aa_calibrate(const uint8_t *bank, aa_crossing *x);
void aa_seed(const uint8_t *bank, aa_crossing *x);
void aa_cluster(const uint8_t *bank, aa_crossing *x);
void aa_features(const uint8_t *bank, const aa_crossing *x, aa_slot *s);
void aa_network(const uint8_t *bank, aa_slot *s);
void aa_pack(const uint8_t *bank, aa_crossing *x);

/* Exponential stage, P with aa_exp_fraction_bits() fraction bits */
typedef unsigned __int128 aa_u128;
int aa_exp_fraction_bits(void);
int64_t aa_exp_x(int z);
int64_t aa_exp_factor(int z);
int64_t aa_exp_angle(int shift);
int64_t aa_exp_gain(void);
aa_u128 aa_exp_product(int64_t energy, int z);
int aa_exp_correct(int64_t energy, int z, int eshift, int *clipped);

/* Transaction-level model */
aa_ref *aa_ref_new(void);
void aa_ref_free(aa_ref *m);
void aa_ref_reset(aa_ref *m);
void aa_ref_crossing(aa_ref *m, const uint32_t links[AA_NUM_LINKS], uint8_t fcmd, int has_strobe,
                     uint32_t words[4]);
int aa_ref_offphase_strobe(aa_ref *m, const uint32_t links[AA_NUM_LINKS], uint8_t fcmd,
                           uint32_t words[4]);
int aa_ref_strobe_at_phase(aa_ref *m, const uint32_t links[AA_NUM_LINKS], uint8_t fcmd, int phase,
                           uint32_t words[4]);
int aa_ref_i2c_write(aa_ref *m, int addr, int data);
int aa_ref_i2c_read(aa_ref *m, int addr);
void aa_ref_backdoor_write(aa_ref *m, int addr, int data);
void aa_ref_backdoor_commit(aa_ref *m, int bank, int offset);
int aa_ref_edge(aa_ref *m, int64_t edge);
void aa_ref_reset_release(aa_ref *m, int64_t b1);
void aa_ref_crc_result(aa_ref *m, int bank, uint32_t *crc, int *fresh, int64_t *published);
void aa_ref_crc_next_pass(aa_ref *m, int bank, int64_t after, int64_t *first, int64_t *last);

/* Bank CRC */
uint32_t aa_crc32(uint32_t crc, const uint8_t *data, int length);
uint32_t aa_bank_crc(const uint8_t *bank);
int aa_bank_byte_mask(int offset);
void aa_walker_reset(aa_walker *w);
int aa_walker_take_call(aa_ref *m);
void aa_walker_store_taken(aa_ref *m);
void aa_walker_commit(aa_ref *m, int bank);
int aa_walker_read(aa_ref *m, int addr, int armed);
void aa_ref_upset_event(aa_ref *m, int group);
int aa_ref_status(const aa_ref *m);

/* Shower generator */
#define AA_SHOWER_TRUTH_MAX 4
typedef struct aa_shower aa_shower;
aa_shower *aa_shower_create(uint32_t seed, int mode);
void aa_shower_destroy(aa_shower *g);
void aa_shower_codes(aa_shower *g, uint8_t codes[AA_NUM_CELLS]);
int aa_shower_truth(const aa_shower *g, int centre[AA_SHOWER_TRUTH_MAX], double total[AA_SHOWER_TRUTH_MAX]);
int aa_encode_cell(int64_t raw);

#ifdef __cplusplus
}
#endif

#endif
