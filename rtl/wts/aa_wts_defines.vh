// Banked store local definitions
`ifndef AA_WTS_DEFINES_VH
`define AA_WTS_DEFINES_VH

// Section readers, one bank select each
`define AA_WTS_READERS      12
`define AA_RD_CAL           0
`define AA_RD_CLU_SEED      1
`define AA_RD_CLU_CLUS      2
`define AA_RD_FEAT          3
`define AA_RD_L1            4
`define AA_RD_L1_REQ        5
`define AA_RD_L2            6
`define AA_RD_L2_REQ        7
`define AA_RD_HEAD          8
`define AA_RD_HEAD_REQ      9
`define AA_RD_OUT_K         10
`define AA_RD_OUT_Q         11

// Constant arrays of one bank
`define AA_WTS_ARRAYS       21

// Words per section, smaller only in a unit layout
`ifndef AA_WTS_CAL_CELLS
`define AA_WTS_CAL_CELLS    `AA_NUM_CELLS
`endif
`ifndef AA_WTS_NBR_ROWS
`define AA_WTS_NBR_ROWS     `AA_NUM_CELLS
`endif
`ifndef AA_WTS_FEAT_N
`define AA_WTS_FEAT_N       `AA_NUM_FEAT
`endif
`ifndef AA_WTS_L1_N
`define AA_WTS_L1_N         `AA_L1_N
`endif
`ifndef AA_WTS_L1_IN
`define AA_WTS_L1_IN        `AA_L1_IN
`endif
`ifndef AA_WTS_L2_N
`define AA_WTS_L2_N         `AA_L2_N
`endif
`ifndef AA_WTS_L2_IN
`define AA_WTS_L2_IN        `AA_L2_IN
`endif
`ifndef AA_WTS_HEAD_N
`define AA_WTS_HEAD_N       `AA_HEAD_N
`endif
`ifndef AA_WTS_HEAD_POS
`define AA_WTS_HEAD_POS     (`AA_HEAD_N - `AA_HEAD_PAIR)
`endif
`ifndef AA_WTS_HEAD_IN
`define AA_WTS_HEAD_IN      `AA_HEAD_IN
`endif

// Holding register, one byte per position below the last byte
`define AA_WTS_HOLD_BYTES   5
`define AA_WTS_HOLD_W       40

// Fields inside a five-byte record
`define AA_REC_SCALE        13'd2
`define AA_REC_SHIFT        13'd4
`define AA_REC_MULT         13'd2

// Swap state
`define AA_SWAP_PHASE       4'd1
`define AA_BLOCK_W          4

`endif
