// Shared widths, codes, register offsets and field positions of Beysehir-PBCH
`ifndef BPB_DEFS_VH
`define BPB_DEFS_VH

// Code parameters
`define BPB_N               512
`define BPB_N_W             9
`define BPB_K               56
`define BPB_K_W             6
`define BPB_E               864
`define BPB_A               32
`define BPB_CRC_W           24
`define BPB_BEATS           108
`define BPB_BEAT_W          7
`define BPB_BANK_A_BEATS    64
`define BPB_BANK_B_BEATS    44
`define BPB_LLRS_PER_BEAT   8
`define BPB_REP_LEN         352
`define BPB_WORDS           64
`define BPB_WORD_W          6

// Soft value widths and saturation limits
`define BPB_LLR_IN_W        6
`define BPB_LLR_IN_MAX      31
`define BPB_STORE_W         7
`define BPB_STORE_MAX       62
`define BPB_CH_W            8
`define BPB_CH_MAX          127
`define BPB_INT_W           8
`define BPB_INT_MAX         127
`define BPB_PM_W            12
`define BPB_PM_MAX          4095

// Contexts, slots, paths, hypotheses
`define BPB_NUM_CTX         8
`define BPB_CTX_W           3
`define BPB_TAG_W           9
`define BPB_GEN_W           4
`define BPB_TUSER_W         12
`define BPB_NUM_SLOTS       4
`define BPB_SLOT_W          2
`define BPB_LIST_MAX        8
`define BPB_PATH_W          3
`define BPB_LSIZE_W         4
`define BPB_PE_PER_PATH     16
`define BPB_HYP_MAX         32
`define BPB_HYP_W           5
`define BPB_PASS_CNT_W      6
`define BPB_NU_W            3
`define BPB_CELL_W          10
`define BPB_CELL_MAX        1007
`define BPB_SFN_W           10
`define BPB_REC_QUEUE_DEPTH 4

// tuser fields
`define BPB_TUSER_CTX_LSB   0
`define BPB_TUSER_CTX_MSB   2
`define BPB_TUSER_TAG_LSB   3
`define BPB_TUSER_TAG_MSB   11

// Lmax codes
`define BPB_LMAX_W          2
`define BPB_LMAX_4          2'd0
`define BPB_LMAX_8          2'd1
`define BPB_LMAX_64         2'd2

// Record status codes
`define BPB_STATUS_W        3
`define BPB_ST_DECODED      3'd1
`define BPB_ST_CRC_FAIL     3'd2
`define BPB_ST_EXHAUSTED    3'd3
`define BPB_ST_ABORTED      3'd4
`define BPB_ST_MALFORMED    3'd5

// Record layout
`define BPB_REC_W           128
`define BPB_REC_STATUS      2:0
`define BPB_REC_CTX         6:4
`define BPB_REC_TAG         16:8
`define BPB_REC_GEN         20:17
`define BPB_REC_NU          23:21
`define BPB_REC_HYP         28:24
`define BPB_REC_PASSES_RUN  37:32
`define BPB_REC_PASSES_ACC  43:38
`define BPB_REC_METRIC      55:44
`define BPB_REC_CELL_BARRED 56
`define BPB_REC_INTRA_FREQ  57
`define BPB_REC_SPARE       58
`define BPB_REC_SFN         73:64
`define BPB_REC_HRF         74
`define BPB_REC_SSB_INDEX   80:75
`define BPB_REC_KSSB_MSB    81
`define BPB_REC_SCS_COMMON  82
`define BPB_REC_SSB_SC_OFS  86:83
`define BPB_REC_DMRS_TYPEA  87
`define BPB_REC_PDCCH_SIB1  95:88
`define BPB_REC_PAYLOAD     127:96

// Payload bit positions (TS 38.212 section 7.1.1 order)
`define BPB_PAY_SFN_HI_FIRST 1
`define BPB_PAY_SCS          7
`define BPB_PAY_SSB_SC_FIRST 8
`define BPB_PAY_DMRS         12
`define BPB_PAY_PDCCH_FIRST  13
`define BPB_PAY_BARRED       21
`define BPB_PAY_INTRA        22
`define BPB_PAY_SPARE        23
`define BPB_PAY_SFN_LO_FIRST 24
`define BPB_PAY_HRF          28
`define BPB_PAY_EXTRA_FIRST  29

// APB register offsets
`define BPB_ADDR_W          12
`define BPB_REG_ID          12'h000
`define BPB_REG_VERSION     12'h004
`define BPB_REG_IRQ_STATUS  12'h008
`define BPB_REG_IRQ_ENABLE  12'h00C
`define BPB_REG_COMMIT_ERR  12'h010
`define BPB_REG_CNT_CTRL    12'h014
`define BPB_REG_BUSY        12'h018
`define BPB_REG_CNT_ACCEPT  12'h020
`define BPB_REG_CNT_DECODED 12'h024
`define BPB_REG_CNT_CRCFAIL 12'h028
`define BPB_REG_CNT_EXHAUST 12'h02C
`define BPB_REG_CNT_ABORTED 12'h030
`define BPB_REG_CNT_MALFORM 12'h034
`define BPB_REG_CTX_BASE    12'h100
`define BPB_REG_CTX_STRIDE  12'h040
`define BPB_CTX_CFG         6'h00
`define BPB_CTX_NU          6'h04
`define BPB_CTX_KMASK       6'h08
`define BPB_CTX_KVAL        6'h0C
`define BPB_CTX_CMD         6'h10
`define BPB_CTX_STATUS      6'h14
`define BPB_CTX_ACT_CFG     6'h18
`define BPB_CTX_ACT_NU      6'h1C
`define BPB_CTX_ACT_KMASK   6'h20
`define BPB_CTX_ACT_KVAL    6'h24

`define BPB_ID_VALUE        32'h4250_4348
`define BPB_VERSION_VALUE   32'h0001_0000

// CFG register fields
`define BPB_CFG_CELL        9:0
`define BPB_CFG_LMAX        13:12
`define BPB_CFG_LSIZE       19:16
`define BPB_CFG_DEPTH       22:20
`define BPB_CFG_SEARCH      24

// CMD register bits
`define BPB_CMD_COMMIT      0
`define BPB_CMD_FLUSH       1
`define BPB_CMD_ABORT       2

// IRQ bits
`define BPB_IRQ_W           4
`define BPB_IRQ_RECORD      0
`define BPB_IRQ_COMMIT_ERR  1
`define BPB_IRQ_MALFORMED   2
`define BPB_IRQ_ABORT_DONE  3

// Reset values of the context configuration
`define BPB_RST_CELL        10'd0
`define BPB_RST_LMAX        `BPB_LMAX_8
`define BPB_RST_LSIZE       4'd8
`define BPB_RST_DEPTH       3'd1
`define BPB_RST_SEARCH      1'b0
`define BPB_RST_NU          8'h01

// Job descriptor: configuration snapshot taken at a job's first beat
`define BPB_JD_CTX          2:0
`define BPB_JD_TAG          11:3
`define BPB_JD_GEN          15:12
`define BPB_JD_CELL         25:16
`define BPB_JD_LMAX         27:26
`define BPB_JD_NU_SET       35:28
`define BPB_JD_LSIZE        39:36
`define BPB_JD_DEPTH        42:40
`define BPB_JD_SEARCH       43
`define BPB_JD_KMASK        75:44
`define BPB_JD_KVAL         107:76
`define BPB_JD_CLEAR        108
`define BPB_JD_W            109

// Pass descriptor: written by bpb_mask per channel-buffer half
// FRZ_KNOWN and FRZ_VALUE are indexed by information bit k, so bpb_list can
// select with the leaf's k. The 24 bits at CRC positions are never set.
// Each SCR word lines up with the payload positions, so its bits at positions
// that are never scrambled stay zero.
`define BPB_PD_CTX          2:0
`define BPB_PD_TAG          11:3
`define BPB_PD_GEN          15:12
`define BPB_PD_NU           18:16
`define BPB_PD_HYP          23:19
`define BPB_PD_SPAN         25:24
`define BPB_PD_HYP_X        28:26
`define BPB_PD_HYP_K        31:29
`define BPB_PD_CELL         41:32
`define BPB_PD_LMAX         43:42
`define BPB_PD_LSIZE        47:44
`define BPB_PD_FRZ_KNOWN    103:48
`define BPB_PD_FRZ_VALUE    159:104
`define BPB_PD_KMASK        191:160
`define BPB_PD_KVAL         223:192
`define BPB_PD_SCR          351:224
`define BPB_PD_W            352

// Pass result from bpb_post: record bits 127:56 of the pass's decoded fields
// Bits 7:3 are the record's reserved bits 63:59 and always zero. They are kept
// so that the result drops into the record without repacking.
`define BPB_RES_LSB         56
`define BPB_RES_W           72

`endif
