/* PDCCH decoder register map and record layout for software */
#ifndef BPD_REGS_H
#define BPD_REGS_H

#include <stdint.h>

/* Global registers */
#define BPD_ID               0x000u
#define BPD_VERSION          0x004u
#define BPD_IRQ_STATUS       0x008u
#define BPD_IRQ_ENABLE       0x00Cu
#define BPD_COMMIT_ERR       0x010u
#define BPD_CNT_CTRL         0x014u
#define BPD_BUSY             0x018u
#define BPD_CNT_OCC          0x020u
#define BPD_CNT_COMPLETE     0x024u
#define BPD_CNT_ABORTED      0x028u
#define BPD_CNT_MALFORMED    0x02Cu
#define BPD_CNT_DECODES      0x030u
#define BPD_CNT_DETECTIONS   0x034u
#define BPD_CNT_SKIPPED      0x038u
#define BPD_CNT_MERGED       0x03Cu
#define BPD_CNT_DUPLICATES   0x040u
#define BPD_CNT_OVERFLOW     0x044u

#define BPD_ID_VALUE         0x42504443u

/* Context registers, shadow copy; the active copy reads at + BPD_CTX_ACTIVE */
#define BPD_CTX_BASE(c)      (0x100u + 0x80u * (uint32_t)(c))
#define BPD_CTX_CFG          0x00u
#define BPD_CTX_IDS          0x04u
#define BPD_CTX_SIZES        0x08u
#define BPD_CTX_RNTI01       0x0Cu
#define BPD_CTX_RNTI23       0x10u
#define BPD_CTX_RNTI_EN      0x14u
#define BPD_CTX_SET0         0x18u
#define BPD_CTX_SET0_M       0x1Cu
#define BPD_CTX_SET1         0x20u
#define BPD_CTX_SET1_M       0x24u
#define BPD_CTX_CMD          0x28u
#define BPD_CTX_STATUS       0x2Cu
#define BPD_CTX_ACTIVE       0x40u

/* CFG fields */
#define BPD_CFG_ENABLE       (1u << 0)
#define BPD_CFG_CORESET(v)   (((uint32_t)(v) & 0x3u) << 1)
#define BPD_CFG_LSIZE(v)     (((uint32_t)(v) & 0xFu) << 4)
#define BPD_CFG_NCCE(v)      (((uint32_t)(v) & 0xFFu) << 8)

/* IDS fields */
#define BPD_IDS(nid, ue_rnti) (((uint32_t)(nid) & 0xFFFFu) | (((uint32_t)(ue_rnti) & 0xFFFFu) << 16))

/* SIZES: DCI size i, 0 for unused */
#define BPD_SIZE(i, a)       (((uint32_t)(a) & 0xFFu) << (8u * (uint32_t)(i)))

/* SETn fields */
#define BPD_SET_ENABLE       (1u << 0)
#define BPD_SET_UE_SPECIFIC  (1u << 1)
#define BPD_SET_SCRAMBLE     (1u << 2)
#define BPD_SET_SIZE_MASK(m) (((uint32_t)(m) & 0xFu) << 4)
#define BPD_SET_RNTI_MASK(m) (((uint32_t)(m) & 0xFu) << 8)

/* SETn_M: candidates of AL 2^a, a = 0 to 4 */
#define BPD_SET_M(a, m)      (((uint32_t)(m) & 0xFu) << (4u * (uint32_t)(a)))

/* CMD bits */
#define BPD_CMD_COMMIT       (1u << 0)
#define BPD_CMD_ABORT        (1u << 1)

/* STATUS fields */
#define BPD_STATUS_GEN(v)    ((uint32_t)(v) & 0xFu)
#define BPD_STATUS_ERR       (1u << 4)
#define BPD_STATUS_REASON(v) (((uint32_t)(v) >> 8) & 0x7u)
#define BPD_STATUS_BUSY      (1u << 12)

/* Commit refusal reasons */
#define BPD_CERR_RANGE       1u
#define BPD_CERR_SIZE        2u
#define BPD_CERR_AL          3u
#define BPD_CERR_RNTI        4u
#define BPD_CERR_UE_RNTI     5u
#define BPD_CERR_JOBS        6u

/* IRQ bits */
#define BPD_IRQ_RECORD       (1u << 0)
#define BPD_IRQ_COMMIT_ERR   (1u << 1)
#define BPD_IRQ_MALFORMED    (1u << 2)
#define BPD_IRQ_ABORT_DONE   (1u << 3)
#define BPD_IRQ_OVERFLOW     (1u << 4)

/* Record header, beat 0 of both kinds */
#define BPD_REC_TYPE(b0)     ((uint32_t)((b0) & 0xFu))
#define BPD_REC_CTX(b0)      ((uint32_t)(((b0) >> 4) & 0x7u))
#define BPD_REC_GEN(b0)      ((uint32_t)(((b0) >> 7) & 0xFu))
#define BPD_REC_TAG(b0)      ((uint32_t)(((b0) >> 11) & 0xFu))
#define BPD_REC_SLOT(b0)     ((uint32_t)(((b0) >> 15) & 0xFFu))

#define BPD_REC_DETECTION    1u
#define BPD_REC_OCCASION     2u

/* Detection record, four beats */
#define BPD_DET_AL(b0)       ((uint32_t)(((b0) >> 23) & 0x7u))
#define BPD_DET_CCE(b0)      ((uint32_t)(((b0) >> 26) & 0xFFu))
#define BPD_DET_SET(b0)      ((uint32_t)(((b0) >> 34) & 0x1u))
#define BPD_DET_M(b0)        ((uint32_t)(((b0) >> 35) & 0x7u))
#define BPD_DET_SIZE_IDX(b0) ((uint32_t)(((b0) >> 38) & 0x3u))
#define BPD_DET_RNTI_IDX(b0) ((uint32_t)(((b0) >> 40) & 0x3u))
#define BPD_DET_A(b0)        ((uint32_t)(((b0) >> 42) & 0xFFu))
#define BPD_DET_METRIC(b0)   ((uint32_t)(((b0) >> 50) & 0xFFFu))
/* payload bit i (i < A) is bit i % 64 of beat 1 + i / 64 */
#define BPD_DET_PAYLOAD_BIT(beats, i) \
  ((uint32_t)(((beats)[1u + (i) / 64u] >> ((i) % 64u)) & 1u))
#define BPD_DET_RNTI(b3)     ((uint32_t)(((b3) >> 48) & 0xFFFFu))

/* Occasion record, two beats */
#define BPD_OCC_STATUS(b0)   ((uint32_t)(((b0) >> 23) & 0x3u))
#define BPD_OCC_REASON(b0)   ((uint32_t)(((b0) >> 25) & 0x7u))
#define BPD_OCC_DECODED(b1)  ((uint32_t)((b1) & 0x7Fu))
#define BPD_OCC_SKIPPED(b1)  ((uint32_t)(((b1) >> 7) & 0x1FFu))
#define BPD_OCC_MERGED(b1)   ((uint32_t)(((b1) >> 16) & 0x1FFu))
#define BPD_OCC_DETECTIONS(b1) ((uint32_t)(((b1) >> 25) & 0x1Fu))
#define BPD_OCC_DUPLICATES(b1) ((uint32_t)(((b1) >> 30) & 0x7Fu))
#define BPD_OCC_OVERFLOW(b1) ((uint32_t)(((b1) >> 37) & 0x7Fu))

#define BPD_ST_COMPLETE      1u
#define BPD_ST_ABORTED       2u
#define BPD_ST_MALFORMED     3u

/* Malformed reasons */
#define BPD_MAL_DISABLED     1u
#define BPD_MAL_SLOTNUM      2u
#define BPD_MAL_TUSER        3u
#define BPD_MAL_EARLY        4u
#define BPD_MAL_LATE         5u

#endif
