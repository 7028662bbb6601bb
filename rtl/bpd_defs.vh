// Shared widths, codes, register offsets and field positions of the PDCCH decoder
`ifndef BPD_DEFS_VH
`define BPD_DEFS_VH

// Code parameters
`define BPD_N_MAX            512
`define BPD_N_W              9
`define BPD_NCODE_W          2
`define BPD_NCODE_128        2'd0
`define BPD_NCODE_256        2'd1
`define BPD_NCODE_512        2'd2
`define BPD_K_MAX            164
`define BPD_K_W              8
`define BPD_A_MIN            12
`define BPD_A_MAX            140
`define BPD_A_W              8
`define BPD_E_W              11
`define BPD_E_PER_CCE        108
`define BPD_CRC_W            24
`define BPD_RNTI_W           16
`define BPD_CINIT_W          31

// Rate-matching modes
`define BPD_MODE_W           2
`define BPD_MODE_REPEAT      2'd0
`define BPD_MODE_PUNCTURE    2'd1
`define BPD_MODE_SHORTEN     2'd2

// Aggregation levels, coded as log2(AL)
`define BPD_AL_W             3
`define BPD_NUM_AL           5
`define BPD_AL_1             3'd0
`define BPD_AL_2             3'd1
`define BPD_AL_4             3'd2
`define BPD_AL_8             3'd3
`define BPD_AL_16            3'd4

// Input framing
`define BPD_LLR_IN_W         6
`define BPD_LLR_IN_MAX       31
`define BPD_LLRS_PER_BEAT    12
`define BPD_BEAT_DATA_W      72
`define BPD_BEATS_PER_CCE    9
`define BPD_NCCE_MAX         135
`define BPD_NCCE_W           8
`define BPD_BEAT_W           11
`define BPD_NUM_CCE_BUFS     2
`define BPD_CCE_BUF_DEPTH    2048

// Soft value widths and saturation limits
`define BPD_CH_W             8
`define BPD_CH_MAX           127
`define BPD_INT_W            8
`define BPD_INT_MAX          127
`define BPD_PM_W             12
`define BPD_PM_MAX           4095

// Channel buffer load port: eight LLRs of codeword bits 8w to 8w + 7
`define BPD_CB_LLRS          8
`define BPD_CB_ADDR_W        6
`define BPD_CB_DATA_W        64

// Lists and paths
`define BPD_LIST_MAX         8
`define BPD_PATH_W           3
`define BPD_LSIZE_W          4
`define BPD_PE_PER_PATH      16
`define BPD_NUM_CORES        2

// Contexts, occasions and jobs
`define BPD_NUM_CTX          8
`define BPD_CTX_W            3
`define BPD_GEN_W            4
`define BPD_TAG_W            4
`define BPD_SLOTNUM_W        8
`define BPD_SLOTNUM_MAX      159
`define BPD_CORESET_W        2
`define BPD_NUM_OCC          4
`define BPD_OCC_W            2
`define BPD_JOBS_MAX         64
`define BPD_JOB_W            6
`define BPD_JOB_CNT_W        7
`define BPD_PAIR_CNT_W       9
`define BPD_NUM_SIZES        4
`define BPD_SIZE_IDX_W       2
`define BPD_NUM_RNTI         4
`define BPD_RNTI_IDX_W       2
`define BPD_NUM_SETS         2
`define BPD_ML_W             4
`define BPD_ML_MAX           8
`define BPD_M_W              3
`define BPD_DET_MAX          16
`define BPD_DET_CNT_W        5
`define BPD_REC_QUEUE_BEATS  16

// tuser fields
`define BPD_TUSER_W          15
`define BPD_TUSER_CTX        2:0
`define BPD_TUSER_SLOTNUM    10:3
`define BPD_TUSER_TAG        14:11

// Hashing of TS 38.213 section 10.1
`define BPD_HASH_D           65537
`define BPD_HASH_A0          39827
`define BPD_HASH_A1          39829
`define BPD_HASH_A2          39839

// Record beats and kinds
`define BPD_BEAT_W64         64
`define BPD_DET_BEATS        4
`define BPD_OCC_BEATS        2
`define BPD_REC_TYPE_W       4
`define BPD_REC_DETECTION    4'd1
`define BPD_REC_OCCASION     4'd2

// Occasion status codes
`define BPD_STATUS_W         2
`define BPD_ST_COMPLETE      2'd1
`define BPD_ST_ABORTED       2'd2
`define BPD_ST_MALFORMED     2'd3

// Malformed reasons, the lowest code that holds is reported
`define BPD_MAL_W            3
`define BPD_MAL_NONE         3'd0
`define BPD_MAL_DISABLED     3'd1
`define BPD_MAL_SLOTNUM      3'd2
`define BPD_MAL_TUSER        3'd3
`define BPD_MAL_EARLY        3'd4
`define BPD_MAL_LATE         3'd5

// Record header, beat 0 of both kinds
`define BPD_REC_TYPE         3:0
`define BPD_REC_CTX          6:4
`define BPD_REC_GEN          10:7
`define BPD_REC_TAG          14:11
`define BPD_REC_SLOTNUM      22:15

// Detection record, 256 bits, beat j in bits 64j + 63 : 64j
`define BPD_DET_W            256
`define BPD_DET_AL           25:23
`define BPD_DET_CCE          33:26
`define BPD_DET_SET          34
`define BPD_DET_M            37:35
`define BPD_DET_SIZE_IDX     39:38
`define BPD_DET_RNTI_IDX     41:40
`define BPD_DET_A            49:42
`define BPD_DET_METRIC       61:50
`define BPD_DET_PAYLOAD_LSB  64
`define BPD_DET_RNTI         255:240

// Occasion record, 128 bits
`define BPD_OCCREC_W         128
`define BPD_OCC_STATUS       24:23
`define BPD_OCC_MAL_REASON   27:25
`define BPD_OCC_DECODED      70:64
`define BPD_OCC_SKIPPED      79:71
`define BPD_OCC_MERGED       88:80
`define BPD_OCC_DETECTIONS   93:89
`define BPD_OCC_DUPLICATES   100:94
`define BPD_OCC_OVERFLOW     107:101

// APB register offsets
`define BPD_ADDR_W           12
`define BPD_REG_ID           12'h000
`define BPD_REG_VERSION      12'h004
`define BPD_REG_IRQ_STATUS   12'h008
`define BPD_REG_IRQ_ENABLE   12'h00C
`define BPD_REG_COMMIT_ERR   12'h010
`define BPD_REG_CNT_CTRL     12'h014
`define BPD_REG_BUSY         12'h018
`define BPD_REG_CNT_OCC      12'h020
`define BPD_REG_CNT_COMPLETE 12'h024
`define BPD_REG_CNT_ABORTED  12'h028
`define BPD_REG_CNT_MALFORM  12'h02C
`define BPD_REG_CNT_DECODES  12'h030
`define BPD_REG_CNT_DETECT   12'h034
`define BPD_REG_CNT_SKIPPED  12'h038
`define BPD_REG_CNT_MERGED   12'h03C
`define BPD_REG_CNT_DUPLIC   12'h040
`define BPD_REG_CNT_OVERFLOW 12'h044
`define BPD_REG_CTX_BASE     12'h100
`define BPD_REG_CTX_STRIDE   12'h080
`define BPD_CTX_CFG          7'h00
`define BPD_CTX_IDS          7'h04
`define BPD_CTX_SIZES        7'h08
`define BPD_CTX_RNTI01       7'h0C
`define BPD_CTX_RNTI23       7'h10
`define BPD_CTX_RNTI_EN      7'h14
`define BPD_CTX_SET0         7'h18
`define BPD_CTX_SET0_M       7'h1C
`define BPD_CTX_SET1         7'h20
`define BPD_CTX_SET1_M       7'h24
`define BPD_CTX_CMD          7'h28
`define BPD_CTX_STATUS       7'h2C
`define BPD_CTX_ACTIVE       7'h40

`define BPD_ID_VALUE         32'h4250_4443
`define BPD_VERSION_VALUE    32'h0001_0000

// CFG register fields
`define BPD_CFG_ENABLE       0
`define BPD_CFG_CORESET      2:1
`define BPD_CFG_LSIZE        7:4
`define BPD_CFG_NCCE         15:8

// IDS register fields
`define BPD_IDS_NID          15:0
`define BPD_IDS_UE_RNTI      31:16

// SETn register fields
`define BPD_SETR_ENABLE      0
`define BPD_SETR_UE          1
`define BPD_SETR_SCRAMBLE    2
`define BPD_SETR_SIZE_MASK   7:4
`define BPD_SETR_RNTI_MASK   11:8

// CMD register bits
`define BPD_CMD_COMMIT       0
`define BPD_CMD_ABORT        1

// STATUS register fields
`define BPD_STAT_GEN         3:0
`define BPD_STAT_ERR         4
`define BPD_STAT_REASON      10:8
`define BPD_STAT_BUSY        12

// Commit error reasons, the lowest code that holds is reported
`define BPD_CERR_W           3
`define BPD_CERR_NONE        3'd0
`define BPD_CERR_RANGE       3'd1
`define BPD_CERR_SIZE        3'd2
`define BPD_CERR_AL          3'd3
`define BPD_CERR_RNTI        3'd4
`define BPD_CERR_UE_RNTI     3'd5
`define BPD_CERR_JOBS        3'd6

// IRQ bits
`define BPD_IRQ_W            5
`define BPD_IRQ_RECORD       0
`define BPD_IRQ_COMMIT_ERR   1
`define BPD_IRQ_MALFORMED    2
`define BPD_IRQ_ABORT_DONE   3
`define BPD_IRQ_OVERFLOW     4

// Reset values of the context configuration
`define BPD_RST_LSIZE        4'd8
`define BPD_RST_NCCE         8'd1

// Search-space set, as held in a snapshot
`define BPD_SET_ENABLE       0
`define BPD_SET_UE           1
`define BPD_SET_SCRAMBLE     2
`define BPD_SET_SIZE_MASK    6:3
`define BPD_SET_RNTI_MASK    10:7
`define BPD_SET_M_LSB        11
`define BPD_SET_W            31

// Occasion snapshot: configuration and first-beat fields of one occasion slot
// M_L of AL code a of set s sits at BPD_OS_SET0 LSB + s * BPD_SET_W +
// BPD_SET_M_LSB + 4a. Size i at BPD_OS_SIZES LSB + 8i, RNTI i at
// BPD_OS_RNTIS LSB + 16i.
`define BPD_OS_CTX           2:0
`define BPD_OS_GEN           6:3
`define BPD_OS_TAG           10:7
`define BPD_OS_SLOTNUM       18:11
`define BPD_OS_NID           34:19
`define BPD_OS_UE_RNTI       50:35
`define BPD_OS_NCCE          58:51
`define BPD_OS_CORESET       60:59
`define BPD_OS_LSIZE         64:61
`define BPD_OS_SIZES         96:65
`define BPD_OS_RNTIS         160:97
`define BPD_OS_RNTI_EN       164:161
`define BPD_OS_SET0          195:165
`define BPD_OS_SET1          226:196
`define BPD_OS_SETS_LSB      165
`define BPD_OS_W             227

// Job descriptor, written by bpd_search and carried to bpd_post
`define BPD_JD_OCC           1:0
`define BPD_JD_JOB           7:2
`define BPD_JD_BUF           8
`define BPD_JD_CCE           16:9
`define BPD_JD_AL            19:17
`define BPD_JD_SET           20
`define BPD_JD_M             23:21
`define BPD_JD_SIZE_IDX      25:24
`define BPD_JD_A             33:26
`define BPD_JD_K             41:34
`define BPD_JD_E             52:42
`define BPD_JD_NCODE         54:53
`define BPD_JD_MODE          56:55
`define BPD_JD_CINIT         87:57
`define BPD_JD_RNTI_MASK     91:88
`define BPD_JD_LSIZE         95:92
`define BPD_JD_RNTIS         159:96
`define BPD_JD_RNTIS_LSB     96
`define BPD_JD_CTX           162:160
`define BPD_JD_LAST          163
`define BPD_JD_W             164

// Frozen descriptor, written by bpd_frozen into a core's spare half
// INFO bit j is 1 when u position j carries information (positions at and
// above N are 0). R0 holds the rate-0 flag of node i of level d (2^d leaves,
// d = 1 to 8) at bit BPD_FD_R0_LSB + 512 - (1024 >> d) + i, set for every
// node whose leaves are all frozen, maximal or not. POS holds the
// payload position Pi(k) of information bit k (decode order) in bits
// BPD_FD_POS_LSB + 8k + 7 : BPD_FD_POS_LSB + 8k.
`define BPD_FD_NCODE         1:0
`define BPD_FD_K             9:2
`define BPD_FD_INFO_LSB      10
`define BPD_FD_INFO          521:10
`define BPD_FD_R0_LSB        522
`define BPD_FD_R0            1031:522
`define BPD_FD_POS_LSB       1032
`define BPD_FD_POS           2343:1032
`define BPD_FD_W             2344

// Core result, presented with the job's descriptor. Without a detection, and
// for a cancelled job, every field but CANCELLED is zero.
`define BPD_RES_DETECTED     0
`define BPD_RES_RNTI_IDX     2:1
`define BPD_RES_METRIC       14:3
`define BPD_RES_PAYLOAD_LSB  15
`define BPD_RES_PAYLOAD      154:15
`define BPD_RES_CANCELLED    155
`define BPD_RES_W            156

`endif
