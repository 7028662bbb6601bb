// Shared widths, codes, register offsets and field positions of the SSB synchronizer
`ifndef BSS_DEFS_VH
`define BSS_DEFS_VH

// Sample grid
`define BSS_FFT_N            256
`define BSS_CP_LEN           18
`define BSS_SYM_LEN          274
`define BSS_NUM_SYM          4
`define BSS_SSB_SC           240
`define BSS_SSB_CENTER       120
`define BSS_SEQ_SC_FIRST     56
`define BSS_SEQ_LEN          127
`define BSS_ADVANCE_MAX      17

// Sample stream and indices
`define BSS_IQ_W             16
`define BSS_SAMPLE_W         32
`define BSS_TUSER_W          4
`define BSS_IDX_W            32
`define BSS_TIME_W           48
`define BSS_IN_FIFO_DEPTH    4

// Sample ring: 4,096 samples, two a word
`define BSS_RING_SAMPLES     4096
`define BSS_RING_ADDR_W      11
`define BSS_RING_DATA_W      64
// A read of sample s overruns once the sample count minus s reaches this
`define BSS_RING_SAFE        4080

// Half-band filter and correlator input
`define BSS_HB_LEN           11
`define BSS_HB_DELAY         5
`define BSS_HB_SHIFT         15
`define BSS_CORR_IN_W        10

// PSS correlator
`define BSS_NUM_NID2         3
`define BSS_TAPS             128
`define BSS_HALF_TAPS        64
`define BSS_TAP_W            3
`define BSS_CORR_W           19
`define BSS_METRIC_W         39
`define BSS_ENERGY_W         27
`define BSS_ENERGY_FLOOR     256
`define BSS_T_PSS_FRAC       4
// Lag n tests the PSS whose first useful sample is n - 259; it is tested
// only when n is at least 264 samples into its segment
`define BSS_LAG_TO_START     259
`define BSS_LAG_SETTLE       264

// Frequency offsets in units of 2^-15 SCS, angles with pi = 2^15
`define BSS_FREQ_W           16
`define BSS_ANGLE_W          16
`define BSS_CORDIC_IN_W      40
`define BSS_CORDIC_STEPS     14
`define BSS_NCO_PHASE_W      23
`define BSS_NCO_INDEX_W      10
`define BSS_TWIDDLE_W        16
`define BSS_FFT_DATA_W       18

// Grid buffer: two halves, symbol l bin k at address 256 l + k
`define BSS_GRID_ADDR_W      10
`define BSS_GRID_DATA_W      32

// SSS and DMRS
`define BSS_NID1_W           9
`define BSS_NID_W            10
`define BSS_NID1_NUM         336
`define BSS_IBAR_W           3
`define BSS_SSS_SMOOTH       2
`define BSS_SSS_Z_SHIFT      7
`define BSS_SSS_Z_W          16
`define BSS_DMRS_RE          144
`define BSS_DMRS_GROUP       4
`define BSS_THRESH_FRAC      16

// Compressed metrics: exponent 15:10, mantissa 9:0
`define BSS_CMETRIC_W        16
`define BSS_CMETRIC_MANT_W   10

// Configuration, active copy as one bus
`define BSS_LMAX_W           2
`define BSS_LMAX_4           2'd0
`define BSS_LMAX_8           2'd1
`define BSS_LMAX_64          2'd2
`define BSS_WINDOW_W         6
`define BSS_WINDOW_MIN       2
`define BSS_ADVANCE_W        5
`define BSS_THRESH_W         16
`define BSS_GEN_W            4
`define BSS_CFG_W            65
`define BSS_CFG_ENABLE       0
`define BSS_CFG_LMAX         2:1
`define BSS_CFG_NID2_MASK    5:3
`define BSS_CFG_WINDOW       11:6
`define BSS_CFG_ADVANCE      16:12
`define BSS_CFG_T_PSS        32:17
`define BSS_CFG_T_SSS        48:33
`define BSS_CFG_T_DMRS       64:49

// Candidate descriptor
`define BSS_CAND_NUM_W       16
`define BSS_CAND_W           146
`define BSS_CAND_NID2        1:0
`define BSS_CAND_TIMING      33:2
`define BSS_CAND_COARSE      49:34
`define BSS_CAND_PSS_METRIC  65:50
`define BSS_CAND_PSS_ENERGY  81:66
`define BSS_CAND_LMAX        83:82
`define BSS_CAND_ADVANCE     88:84
`define BSS_CAND_T_SSS       104:89
`define BSS_CAND_T_DMRS      120:105
`define BSS_CAND_GEN         124:121
`define BSS_CAND_TAG         128:125
`define BSS_CAND_NUM         144:129
`define BSS_CAND_TRUNC       145
`define BSS_CAND_QUEUE_DEPTH 16
`define BSS_CAND_LEVEL_W     5
// Samples a job reads: window start to window start + 1077
`define BSS_JOB_SPAN         1078

// Job descriptor, sequencer to FFT
`define BSS_JOB_W            54
`define BSS_JOB_WSTART       31:0
`define BSS_JOB_ADVANCE      36:32
`define BSS_JOB_COARSE       52:37
`define BSS_JOB_HALF         53

// FFT job endings
`define BSS_FFT_ST_W         2
`define BSS_FFT_OK           2'd0
`define BSS_FFT_OVERRUN      2'd1
`define BSS_FFT_TRUNCATED    2'd2
`define BSS_FFT_FLUSHED      2'd3

// SSS result
`define BSS_SSS_RES_W        90
`define BSS_SSS_PASS         0
`define BSS_SSS_NID1         9:1
`define BSS_SSS_FINE         25:10
`define BSS_SSS_METRIC       41:26
`define BSS_SSS_NORM         57:42
`define BSS_SSS_POWER        73:58
`define BSS_SSS_COH          89:74

// DMRS result
`define BSS_DMRS_RES_W       36
`define BSS_DMRS_PASS        0
`define BSS_DMRS_IBAR        3:1
`define BSS_DMRS_BEST        19:4
`define BSS_DMRS_SECOND      35:20

// Grid half owners
`define BSS_OWNER_W          2
`define BSS_OWNER_FFT        2'd0
`define BSS_OWNER_SSS        2'd1
`define BSS_OWNER_DMRS       2'd2

// Record status codes
`define BSS_STATUS_W         3
`define BSS_ST_DETECTED      3'd1
`define BSS_ST_NO_SSS        3'd2
`define BSS_ST_NO_DMRS       3'd3
`define BSS_ST_OVERRUN       3'd4
`define BSS_ST_TRUNCATED     3'd5
`define BSS_ST_FLUSHED       3'd6

// Record, two 128-bit beats. Beat 0:
`define BSS_REC_BEAT_W       128
`define BSS_REC_STATUS       2:0
`define BSS_REC_NHF          3
`define BSS_REC_GEN          7:4
`define BSS_REC_TAG          11:8
`define BSS_REC_LMAX         13:12
`define BSS_REC_NID2         15:14
`define BSS_REC_NID1         24:16
`define BSS_REC_IBAR         27:25
`define BSS_REC_ISSB         30:28
`define BSS_REC_NID          41:32
`define BSS_REC_CAND_NUM     63:48
`define BSS_REC_TIMING       95:64
`define BSS_REC_COARSE       111:96
`define BSS_REC_FINE         127:112
// Beat 1
`define BSS_REC_PSS_METRIC   15:0
`define BSS_REC_PSS_ENERGY   31:16
`define BSS_REC_SSS_METRIC   47:32
`define BSS_REC_SSS_NORM     63:48
`define BSS_REC_SSS_POWER    79:64
`define BSS_REC_SSS_COH      95:80
`define BSS_REC_DMRS_BEST    111:96
`define BSS_REC_DMRS_SECOND  127:112
`define BSS_REC_QUEUE_DEPTH  4
// Last FLUSHED record out within this many cycles of the CMD write
`define BSS_FLUSH_BOUND      128

// APB register offsets
`define BSS_ADDR_W           12
`define BSS_REG_ID           12'h000
`define BSS_REG_VERSION      12'h004
`define BSS_REG_IRQ_STATUS   12'h008
`define BSS_REG_IRQ_ENABLE   12'h00C
`define BSS_REG_CMD          12'h010
`define BSS_REG_STATUS       12'h014
`define BSS_REG_TIME_LO      12'h018
`define BSS_REG_TIME_HI      12'h01C
`define BSS_REG_CFG          12'h020
`define BSS_REG_T_PSS        12'h024
`define BSS_REG_T_SSS        12'h028
`define BSS_REG_T_DMRS       12'h02C
`define BSS_REG_CFG_ACT      12'h030
`define BSS_REG_T_PSS_ACT    12'h034
`define BSS_REG_T_SSS_ACT    12'h038
`define BSS_REG_T_DMRS_ACT   12'h03C
`define BSS_REG_CNT_SAMPLES  12'h040
`define BSS_REG_CNT_CAND     12'h044
`define BSS_REG_CNT_DROP     12'h048
`define BSS_REG_CNT_DETECTED 12'h04C
`define BSS_REG_CNT_NO_SSS   12'h050
`define BSS_REG_CNT_NO_DMRS  12'h054
`define BSS_REG_CNT_OVERRUN  12'h058
`define BSS_REG_CNT_TRUNC    12'h05C
`define BSS_REG_CNT_FLUSHED  12'h060
`define BSS_REG_CNT_RATE_ERR 12'h064
`define BSS_REG_CNT_SEGMENTS 12'h068

`define BSS_ID_VALUE         32'h4253_5343
`define BSS_VERSION_VALUE    32'h0000_0100
`define BSS_NUM_COUNTERS     11
`define BSS_CNT_W            32

// CFG register fields
`define BSS_CFGR_ENABLE      0
`define BSS_CFGR_LMAX        2:1
`define BSS_CFGR_NID2_MASK   6:4
`define BSS_CFGR_WINDOW      13:8
`define BSS_CFGR_ADVANCE     20:16

// CMD bits
`define BSS_CMD_COMMIT       0
`define BSS_CMD_FLUSH        1
`define BSS_CMD_CLEAR        2

// STATUS fields
`define BSS_STAT_GEN         3:0
`define BSS_STAT_REFUSED     4
`define BSS_STAT_REASON      6:5
`define BSS_STAT_FLUSHING    8
`define BSS_STAT_BUSY        9
`define BSS_STAT_CAND_LEVEL  20:16

// Commit refusal reasons, the lowest that holds is reported
`define BSS_REASON_W         2
`define BSS_REASON_LMAX      2'd1
`define BSS_REASON_WINDOW    2'd2
`define BSS_REASON_ADVANCE   2'd3

// Interrupt status bits
`define BSS_IRQ_W            8
`define BSS_IRQ_RECORD       0
`define BSS_IRQ_DETECTED     1
`define BSS_IRQ_DROP         2
`define BSS_IRQ_OVERRUN      3
`define BSS_IRQ_TRUNCATED    4
`define BSS_IRQ_RATE_ERR     5
`define BSS_IRQ_COMMIT_ERR   6
`define BSS_IRQ_FLUSH_DONE   7

// Reset values of the configuration
`define BSS_RST_CFG          32'h0009_0872
`define BSS_RST_T_PSS        16'd960
`define BSS_RST_T_SSS        16'd6554
`define BSS_RST_T_DMRS       16'd25500

`endif
