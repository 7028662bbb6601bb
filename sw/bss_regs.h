/* SSB synchronizer register map and record layout for software */
#ifndef BSS_REGS_H
#define BSS_REGS_H

#include <stdint.h>

/* Registers */
#define BSS_ID               0x000u
#define BSS_VERSION          0x004u
#define BSS_IRQ_STATUS       0x008u
#define BSS_IRQ_ENABLE       0x00Cu
#define BSS_CMD              0x010u
#define BSS_STATUS           0x014u
#define BSS_TIME_LO          0x018u
#define BSS_TIME_HI          0x01Cu
#define BSS_CFG              0x020u
#define BSS_T_PSS            0x024u
#define BSS_T_SSS            0x028u
#define BSS_T_DMRS           0x02Cu
#define BSS_CFG_ACT          0x030u
#define BSS_T_PSS_ACT        0x034u
#define BSS_T_SSS_ACT        0x038u
#define BSS_T_DMRS_ACT       0x03Cu
#define BSS_CNT_SAMPLES      0x040u
#define BSS_CNT_CAND         0x044u
#define BSS_CNT_DROP         0x048u
#define BSS_CNT_DETECTED     0x04Cu
#define BSS_CNT_NO_SSS       0x050u
#define BSS_CNT_NO_DMRS      0x054u
#define BSS_CNT_OVERRUN      0x058u
#define BSS_CNT_TRUNCATED    0x05Cu
#define BSS_CNT_FLUSHED      0x060u
#define BSS_CNT_RATE_ERR     0x064u
#define BSS_CNT_SEGMENTS     0x068u

#define BSS_ID_VALUE         0x42535343u

/* CFG fields */
#define BSS_CFG_ENABLE       (1u << 0)
#define BSS_CFG_LMAX(v)      (((uint32_t)(v) & 0x3u) << 1)
#define BSS_CFG_NID2_MASK(m) (((uint32_t)(m) & 0x7u) << 4)
#define BSS_CFG_WINDOW(w)    (((uint32_t)(w) & 0x3Fu) << 8)
#define BSS_CFG_ADVANCE(a)   (((uint32_t)(a) & 0x1Fu) << 16)
#define BSS_LMAX_4           0u
#define BSS_LMAX_8           1u
#define BSS_LMAX_64          2u

/* Reset values */
#define BSS_RST_CFG          0x00090872u
#define BSS_RST_T_PSS        960u
#define BSS_RST_T_SSS        6554u
#define BSS_RST_T_DMRS       25500u

/* CMD bits */
#define BSS_CMD_COMMIT       (1u << 0)
#define BSS_CMD_FLUSH        (1u << 1)
#define BSS_CMD_CLEAR        (1u << 2)

/* STATUS fields */
#define BSS_STATUS_GEN(v)        ((uint32_t)(v) & 0xFu)
#define BSS_STATUS_REFUSED       (1u << 4)
#define BSS_STATUS_REASON(v)     (((uint32_t)(v) >> 5) & 0x3u)
#define BSS_STATUS_FLUSHING      (1u << 8)
#define BSS_STATUS_BUSY          (1u << 9)
#define BSS_STATUS_CAND_LEVEL(v) (((uint32_t)(v) >> 16) & 0x1Fu)

/* Commit refusal reasons */
#define BSS_REASON_LMAX      1u
#define BSS_REASON_WINDOW    2u
#define BSS_REASON_ADVANCE   3u

/* Interrupt bits */
#define BSS_IRQ_RECORD       (1u << 0)
#define BSS_IRQ_DETECTED     (1u << 1)
#define BSS_IRQ_DROP         (1u << 2)
#define BSS_IRQ_OVERRUN      (1u << 3)
#define BSS_IRQ_TRUNCATED    (1u << 4)
#define BSS_IRQ_RATE_ERR     (1u << 5)
#define BSS_IRQ_COMMIT_ERR   (1u << 6)
#define BSS_IRQ_FLUSH_DONE   (1u << 7)

/* Record status codes */
#define BSS_ST_DETECTED      1u
#define BSS_ST_NO_SSS        2u
#define BSS_ST_NO_DMRS       3u
#define BSS_ST_OVERRUN       4u
#define BSS_ST_TRUNCATED     5u
#define BSS_ST_FLUSHED       6u

/* A record is two 128-bit beats, each read as four 32-bit words w[0] (bits
 * 31:0) to w[3] (bits 127:96). */
typedef struct {
  uint32_t beat0[4];
  uint32_t beat1[4];
} bss_record_t;

/* Beat 0 */
#define BSS_REC_STATUS(r)    ((r)->beat0[0] & 0x7u)
#define BSS_REC_NHF(r)       (((r)->beat0[0] >> 3) & 0x1u)
#define BSS_REC_GEN(r)       (((r)->beat0[0] >> 4) & 0xFu)
#define BSS_REC_TAG(r)       (((r)->beat0[0] >> 8) & 0xFu)
#define BSS_REC_LMAX(r)      (((r)->beat0[0] >> 12) & 0x3u)
#define BSS_REC_NID2(r)      (((r)->beat0[0] >> 14) & 0x3u)
#define BSS_REC_NID1(r)      (((r)->beat0[0] >> 16) & 0x1FFu)
#define BSS_REC_IBAR(r)      (((r)->beat0[0] >> 25) & 0x7u)
#define BSS_REC_ISSB(r)      (((r)->beat0[0] >> 28) & 0x7u)
#define BSS_REC_NID(r)       ((r)->beat0[1] & 0x3FFu)
#define BSS_REC_NUMBER(r)    (((r)->beat0[1] >> 16) & 0xFFFFu)
#define BSS_REC_TIMING(r)    ((r)->beat0[2])
#define BSS_REC_COARSE(r)    ((int16_t)((r)->beat0[3] & 0xFFFFu))
#define BSS_REC_FINE(r)      ((int16_t)(((r)->beat0[3] >> 16) & 0xFFFFu))

/* Beat 1, compressed metrics: value about mantissa << exponent */
#define BSS_REC_PSS_METRIC(r)   ((uint16_t)((r)->beat1[0] & 0xFFFFu))
#define BSS_REC_PSS_ENERGY(r)   ((uint16_t)((r)->beat1[0] >> 16))
#define BSS_REC_SSS_METRIC(r)   ((uint16_t)((r)->beat1[1] & 0xFFFFu))
#define BSS_REC_SSS_NORM(r)     ((uint16_t)((r)->beat1[1] >> 16))
#define BSS_REC_SSS_POWER(r)    ((uint16_t)((r)->beat1[2] & 0xFFFFu))
#define BSS_REC_SSS_COHERENT(r) ((uint16_t)((r)->beat1[2] >> 16))
#define BSS_REC_DMRS_BEST(r)    ((uint16_t)((r)->beat1[3] & 0xFFFFu))
#define BSS_REC_DMRS_SECOND(r)  ((uint16_t)((r)->beat1[3] >> 16))
#define BSS_METRIC_MANTISSA(m)  ((uint32_t)(m) & 0x3FFu)
#define BSS_METRIC_EXPONENT(m)  (((uint32_t)(m) >> 10) & 0x3Fu)

/* Frequency offsets are in units of 2^-15 SCS */
#define BSS_FREQ_FRACTION_BITS 15

#endif
