// Aachen-MLP shared definitions
`ifndef AA_DEFINES_VH
`define AA_DEFINES_VH

// Crossing and phase
`define AA_CYCLES           14
`define AA_PHASE_W          4
`define AA_LATENCY          140

// Links and cells
`ifndef AA_NUM_LINKS
`define AA_NUM_LINKS        12
`endif
`define AA_LINK_W           32
`define AA_LINKS_W          384
`define AA_CELLS_PER_LINK   4
`ifndef AA_NUM_CELLS
`define AA_NUM_CELLS        48
`endif
`define AA_CELL_IDX_W       6
`define AA_CODE_W           7
`ifndef AA_CODES_W
`define AA_CODES_W          336
`endif
`define AA_DELAY_W          3
`define AA_DELAYS_W         36
`define AA_MAX_DELAY        7
`define AA_TP_CELLS_W       28

// Link word fields
`define AA_LW_BC_MSB        31
`define AA_LW_BC_LSB        29
`define AA_LW_PARITY        28
`define AA_LW_CELLS_MSB     27

// Fast command bits
`define AA_FCMD_W           8
`define AA_FCMD_BC0         0
`define AA_FCMD_RESYNC      1
`define AA_FCMD_LINK_RESET  2
`define AA_FCMD_BANK_SWAP   3
`define AA_FCMD_RSVD_MSB    6
`define AA_FCMD_RSVD_LSB    4
`define AA_FCMD_PARITY      7

// Bunch counter
`define AA_BC_W             12
`define AA_ORBIT_LAST_RESET 12'd3563

// Crossing status bits carried with the record
`define AA_XST_W            8
`define AA_XST_LINK_ERR     0
`define AA_XST_MISALIGNED   1
`define AA_XST_BC0          2
`define AA_XST_TEST_PATTERN 3
`define AA_XST_CELL_SAT     4
`define AA_XST_SEED_OVF     5

// Energies and sums
`define AA_RAW_W            18
`define AA_E_W              18
`define AA_E_MAX            18'h3FFFF
`ifndef AA_ES_W
`define AA_ES_W             864
`endif
`define AA_SUM_W            24
`define AA_GAIN_W           12
`define AA_GAIN_FRAC        11
`define AA_GAIN_ONE         12'd2048
`define AA_THR_W            18
`define AA_COUNT_W          6

// Clusters and rings
`define AA_NUM_CLUS         3
`define AA_RING_W           2
`define AA_RING_NONE        2'd0
`define AA_RING_0           2'd1
`define AA_RING_1           2'd2
`define AA_RING_2           2'd3
`ifndef AA_RINGS_W
`define AA_RINGS_W          96
`endif
`ifndef AA_NBR_W
`define AA_NBR_W            2304
`endif
`define AA_COORD_W          3
`define AA_CENTROID_W       6
`define AA_UBAR_W           9

// Features
`ifndef AA_NUM_FEAT
`define AA_NUM_FEAT         24
`endif
`define AA_RAW_FEAT_W       16
`define AA_ACT_W            10
`define AA_FEATS_W          240
`define AA_FEAT_OFFSET_W    16
`define AA_FEAT_SCALE_W     12
`define AA_SHIFT_W          5
`define AA_SHAPE_FIRST      6
`define AA_SHAPE_LAST       11
`define AA_RECIP_W          17
`define AA_RECIP_FRAC       16

// Network
`define AA_WGT_W            8
`define AA_ACC_W            24
`define AA_BIAS_W           16
`define AA_MULT_W           12
`ifndef AA_L1_N
`define AA_L1_N             32
`endif
`ifndef AA_L1_IN
`define AA_L1_IN            24
`endif
`define AA_L1_LANES         6
`ifndef AA_L2_N
`define AA_L2_N             16
`endif
`ifndef AA_L2_IN
`define AA_L2_IN            32
`endif
`define AA_L2_LANES         8
`define AA_HEAD_N           4
`define AA_HEAD_BEATS       2
`define AA_HEAD_PAIR        2
`define AA_HEAD_CORR        0
`define AA_HEAD_QUAL        1
`define AA_HEAD_DU          2
`define AA_HEAD_DV          3
`ifndef AA_HEAD_IN
`define AA_HEAD_IN          16
`endif
`define AA_BEATS            4
`ifndef AA_L1W_W
`define AA_L1W_W            6144
`endif
`ifndef AA_L2W_W
`define AA_L2W_W            4096
`endif
`ifndef AA_HW_W
`define AA_HW_W             512
`endif
`ifndef AA_L1_ACTS_W
`define AA_L1_ACTS_W        320
`endif
`ifndef AA_L2_ACTS_W
`define AA_L2_ACTS_W        160
`endif
`define AA_CORR_W           16
`define AA_CORR_FRAC        15
`define AA_QUAL_W           10
`define AA_ESHIFT_W         4
`define AA_EOUT_W           16
`define AA_POS_W            10

// Per-cluster flags travelling with the cluster
`define AA_FLAG_W           7
`define AA_FLAG_FEAT_SAT    0
`define AA_FLAG_L1_SAT      1
`define AA_FLAG_L2_SAT      2
`define AA_FLAG_HEAD_SAT    3
`define AA_FLAG_EXP_CLAMP   4
`define AA_FLAG_OUT_SAT     5
`define AA_FLAG_POS_SAT     6

// Output words
`define AA_WORD_W           32
`define AA_OUT_W            128
`define AA_HDR_BC_LSB       20
`define AA_HDR_VALID        19
`define AA_HDR_BANK         18
`define AA_HDR_NCLUS_LSB    16
`define AA_HDR_LINK_ERR     15
`define AA_HDR_MISALIGNED   14
`define AA_HDR_CELL_SAT     13
`define AA_HDR_SEED_OVF     12
`define AA_HDR_LAYER_SAT    11
`define AA_HDR_EXP_CLAMP    10
`define AA_HDR_QCUT         9
`define AA_HDR_TEST_PATTERN 8
`define AA_HDR_BC0          7
`define AA_CW_ENERGY_LSB    16
`define AA_CW_U_LSB         10
`define AA_CW_V_LSB         4
`define AA_CW_LAYER_SAT     3
`define AA_CW_EXP_CLAMP     2
`define AA_CW_SEED_OVF      1
`define AA_CW_LINK_ERR      0

// Unit boundaries: cycle at whose end the result of crossing n is registered
`define AA_T_RX             3
`define AA_T_CAL            7
`define AA_T_SEED           27
`define AA_T_CLUS           35
`define AA_T_FEAT           62
`define AA_T_L1             74
`define AA_T_L1_BEAT0       63
`define AA_T_L2_BEAT0       75
`define AA_T_HEAD           87
`define AA_T_L23            94
`define AA_T_L23_POS        95
`define AA_T_EXP            116
`define AA_T_OUT            132
`define AA_T_STAGE0         136
`define AA_T_OUTREG         139
`define AA_CLUS_STRIDE      4
`define AA_T_SB_SHIFT_PHASE 6

// Section read windows (first cycle, fourteen cycles long)
`define AA_WIN_CAL          4
`define AA_WIN_CLU_SEED     8
`define AA_WIN_CLU_CLUS     28
`define AA_WIN_FEAT         49
`define AA_WIN_L1           63
`define AA_WIN_L1_REQ       67
`define AA_WIN_L2           75
`define AA_WIN_L2_REQ       79
`define AA_WIN_HEAD         87
`define AA_WIN_HEAD_REQ     89
`define AA_WIN_OUT_K        111
`define AA_WIN_OUT_Q        117
`define AA_BANK_HIST        10
`define AA_BLOCK_CROSSINGS  10

// I2C
`define AA_I2C_FILTER       32
`define AA_I2C_COMMIT       40
`define AA_REG_ADDR_W       16
`define AA_BANK_OFFSET_W    13

// Control-space addresses
`define AA_ADDR_ID              16'h0000
`define AA_ADDR_REVISION        16'h0001
`define AA_ADDR_CTRL            16'h0002
`define AA_ADDR_STATUS          16'h0003
`define AA_ADDR_CLEAR           16'h0004
`define AA_ADDR_LINK_DELAY      16'h0010
`define AA_ADDR_LINK_MASK       16'h001C
`define AA_ADDR_BC0_PRESET      16'h001E
`define AA_ADDR_ORBIT_LAST      16'h0020
`define AA_ADDR_TP_LINKS        16'h0022
`define AA_ADDR_TP_CELLS        16'h0024
`define AA_ADDR_MISALIGN        16'h0030
`define AA_ADDR_LINK_ERR_STICKY 16'h003C
`define AA_ADDR_COUNTERS        16'h0040
`define AA_ADDR_CRC_A           16'h0080
`define AA_ADDR_CRC_B           16'h0088
`define AA_CRC_BYTES            5
`define AA_ID_VALUE             8'hA7
`define AA_REVISION_VALUE       8'h03
`define AA_NUM_COUNTERS         31
`define AA_CNT_W                16

// Counter indices
`define AA_CNT_LINK0        0
`define AA_CNT_STROBE       12
`define AA_CNT_FCMD         13
`define AA_CNT_UNARMED      14
`define AA_CNT_REFUSED      15
`define AA_CNT_CELL_SAT     16
`define AA_CNT_SEED_OVF     17
`define AA_CNT_FEAT_SAT     18
`define AA_CNT_L1_SAT       19
`define AA_CNT_L2_SAT       20
`define AA_CNT_HEAD_SAT     21
`define AA_CNT_OUT_SAT      22
`define AA_CNT_EXP_CLAMP    23
`define AA_CNT_QCUT         24
`define AA_CNT_UPSET_WTS    25
`define AA_CNT_UPSET_REG    26
`define AA_CNT_UPSET_CTL    27
`define AA_CNT_RESYNC       28
`define AA_CNT_SWAP         29
`define AA_CNT_POS_SAT      30

// Per-cluster event counts from aa_out, two bits per counter
`define AA_EVT_CLUSTERS_W   16

// Bank space
`define AA_BANK_A_BASE      16'h8000
`define AA_BANK_B_BASE      16'hA000
`define AA_OFS_GAIN         13'h0000
`define AA_OFS_THR          13'h0060
`define AA_OFS_SEED_THR     13'h00F0
`define AA_OFS_NBR          13'h0100
`define AA_OFS_FEAT         13'h0220
`define AA_OFS_L1W          13'h0300
`define AA_OFS_L1R          13'h0600
`define AA_OFS_L2W          13'h0700
`define AA_OFS_L2R          13'h0900
`define AA_OFS_HW           13'h0980
`define AA_OFS_HR           13'h09A0
`define AA_OFS_QTHR         13'h09B0
`define AA_OFS_ESHIFT       13'h09B2
`define AA_OFS_HWP          13'h09C0
`define AA_OFS_HRP          13'h09E0
`define AA_OFS_END          13'h09EA

// Bank CRC
`define AA_CRC_W            32
`define AA_CRC_INIT         32'hFFFFFFFF
`define AA_CRC_POLY         32'hEDB88320
`define AA_OFS_LAST         13'h09E9
`define AA_REQ_STRIDE       5

// Data-path units reporting copy disagreement to the CTL group
`define AA_PIPE_UNITS       7
`define AA_PIPE_CAL         0
`define AA_PIPE_SEED        1
`define AA_PIPE_CLUS        2
`define AA_PIPE_FEAT        3
`define AA_PIPE_L1          4
`define AA_PIPE_L23         5
`define AA_PIPE_EXP         6

`endif
