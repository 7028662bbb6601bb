/* Beysehir-PBCH register map and record layout for software */
#ifndef BPB_REGS_H
#define BPB_REGS_H

#include <stdint.h>

/* Global registers */
#define BPB_ID               0x000u
#define BPB_VERSION          0x004u
#define BPB_IRQ_STATUS       0x008u
#define BPB_IRQ_ENABLE       0x00Cu
#define BPB_COMMIT_ERR       0x010u
#define BPB_CNT_CTRL         0x014u
#define BPB_BUSY             0x018u
#define BPB_CNT_ACCEPTED     0x020u
#define BPB_CNT_DECODED      0x024u
#define BPB_CNT_CRC_FAIL     0x028u
#define BPB_CNT_EXHAUSTED    0x02Cu
#define BPB_CNT_ABORTED      0x030u
#define BPB_CNT_MALFORMED    0x034u

#define BPB_ID_VALUE         0x42504348u

/* Context registers */
#define BPB_CTX_BASE(c)      (0x100u + 0x40u * (uint32_t)(c))
#define BPB_CTX_CFG          0x00u
#define BPB_CTX_NU           0x04u
#define BPB_CTX_KMASK        0x08u
#define BPB_CTX_KVAL         0x0Cu
#define BPB_CTX_CMD          0x10u
#define BPB_CTX_STATUS       0x14u
#define BPB_CTX_ACT_CFG      0x18u
#define BPB_CTX_ACT_NU       0x1Cu
#define BPB_CTX_ACT_KMASK    0x20u
#define BPB_CTX_ACT_KVAL     0x24u

/* CFG fields */
#define BPB_CFG_CELL(v)      ((uint32_t)(v) & 0x3FFu)
#define BPB_CFG_LMAX(v)      (((uint32_t)(v) & 0x3u) << 12)
#define BPB_CFG_LSIZE(v)     (((uint32_t)(v) & 0xFu) << 16)
#define BPB_CFG_DEPTH(v)     (((uint32_t)(v) & 0x7u) << 20)
#define BPB_CFG_EXHAUSTIVE   (1u << 24)

#define BPB_LMAX_4           0u
#define BPB_LMAX_8           1u
#define BPB_LMAX_64          2u

/* CMD bits */
#define BPB_CMD_COMMIT       (1u << 0)
#define BPB_CMD_FLUSH        (1u << 1)
#define BPB_CMD_ABORT        (1u << 2)

/* STATUS fields */
#define BPB_STATUS_GEN(v)        ((v) & 0xFu)
#define BPB_STATUS_COMMIT_ERR    (1u << 8)
#define BPB_STATUS_CLEAR_PENDING (1u << 9)

/* IRQ bits */
#define BPB_IRQ_RECORD       (1u << 0)
#define BPB_IRQ_COMMIT_ERR   (1u << 1)
#define BPB_IRQ_MALFORMED    (1u << 2)
#define BPB_IRQ_ABORT_DONE   (1u << 3)

/* Record: four 32-bit words, word 0 holds bits 31:0 */
#define BPB_ST_DECODED       1u
#define BPB_ST_CRC_FAIL      2u
#define BPB_ST_EXHAUSTED     3u
#define BPB_ST_ABORTED       4u
#define BPB_ST_MALFORMED     5u

#define BPB_REC_STATUS(w)        ((w)[0] & 0x7u)
#define BPB_REC_CTX(w)           (((w)[0] >> 4) & 0x7u)
#define BPB_REC_TAG(w)           (((w)[0] >> 8) & 0x1FFu)
#define BPB_REC_GEN(w)           (((w)[0] >> 17) & 0xFu)
#define BPB_REC_NU(w)            (((w)[0] >> 21) & 0x7u)
#define BPB_REC_HYP(w)           (((w)[0] >> 24) & 0x1Fu)
#define BPB_REC_PASSES_RUN(w)    ((w)[1] & 0x3Fu)
#define BPB_REC_PASSES_ACC(w)    (((w)[1] >> 6) & 0x3Fu)
#define BPB_REC_METRIC(w)        (((w)[1] >> 12) & 0xFFFu)
#define BPB_REC_CELL_BARRED(w)   (((w)[1] >> 24) & 0x1u)
#define BPB_REC_INTRA_FREQ(w)    (((w)[1] >> 25) & 0x1u)
#define BPB_REC_SFN(w)           ((w)[2] & 0x3FFu)
#define BPB_REC_HRF(w)           (((w)[2] >> 10) & 0x1u)
#define BPB_REC_SSB_INDEX(w)     (((w)[2] >> 11) & 0x3Fu)
#define BPB_REC_KSSB_MSB(w)      (((w)[2] >> 17) & 0x1u)
#define BPB_REC_SCS_COMMON(w)    (((w)[2] >> 18) & 0x1u)
#define BPB_REC_SSB_SC_OFS(w)    (((w)[2] >> 19) & 0xFu)
#define BPB_REC_DMRS_TYPEA(w)    (((w)[2] >> 23) & 0x1u)
#define BPB_REC_PDCCH_SIB1(w)    (((w)[2] >> 24) & 0xFFu)
#define BPB_REC_PAYLOAD(w)       ((w)[3])

#endif
