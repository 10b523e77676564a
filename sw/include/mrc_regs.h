#ifndef MRC_REGS_H
#define MRC_REGS_H

#include <stdint.h>

/* BUILD SIZES */
#define MRC_NUM_STREAMS 64u
#define MRC_NUM_LEVELS 5u
#define MRC_NUM_RES_CLASSES 3u
#define MRC_NUM_THRESHOLDS 5u
#define MRC_NUM_INITQP 6u
#define MRC_CTX_DBG_WORDS 8u

/* GLOBAL REGISTERS */
#define MRC_ID 0x0000u
#define MRC_ID_RESET 0x4D524301u

#define MRC_TIMESTAMP 0x0008u

#define MRC_IRQ_SUMMARY_LO 0x0010u
#define MRC_IRQ_SUMMARY_HI 0x0014u
#define MRC_IRQ_SUMMARY_RESET 0u

#define MRC_GUARD_CYCLES 0x0018u
#define MRC_GUARD_CYCLES_MASK 0x7FFFu
#define MRC_GUARD_CYCLES_RESET 30000u

#define MRC_FB_TIMEOUT 0x001Cu
#define MRC_FB_TIMEOUT_MASK 0x7FFFu
#define MRC_FB_TIMEOUT_RESET 13000u

#define MRC_MAD_MAX 0x0020u
#define MRC_MAD_MAX_MASK 0xFFFFu
#define MRC_MAD_MAX_RESET 0xFFFFu

#define MRC_VOD_MAX 0x0024u
#define MRC_VOD_MAX_MASK 0xFFFFFFu
#define MRC_VOD_MAX_RESET 0xFFFFFFu

#define MRC_P0_MAX 0x0028u
#define MRC_P0_MAX_MASK 0xFFu
#define MRC_P0_MAX_RESET 0xFFu

#define MRC_BLOCK_CAP 0x002Cu
#define MRC_BLOCK_CAP_MASK 0xFFu
#define MRC_BLOCK_CAP_RESET 4u

#define MRC_FALLBACK_QP 0x0030u
#define MRC_FALLBACK_QP_MASK 0x3Fu
#define MRC_FALLBACK_QP_RESET 32u

/* loop stability limits */
#define MRC_LOOP_CTRL 0x0034u
#define MRC_LOOP_CTRL_MASK 0x000FFF3Fu
#define MRC_LOOP_CTRL_RESET 0x00084810u
#define MRC_LOOP_CTRL_QP_STEP_SHIFT 0
#define MRC_LOOP_CTRL_QP_STEP_MASK 0x3Fu
#define MRC_LOOP_CTRL_FIT_SPREAD_SHIFT 8
#define MRC_LOOP_CTRL_FIT_SPREAD_MASK 0xFu
#define MRC_LOOP_CTRL_XI2_SHARE_SHIFT 12
#define MRC_LOOP_CTRL_XI2_SHARE_MASK 0xFu
#define MRC_LOOP_CTRL_TARGET_SPREAD_SHIFT 16
#define MRC_LOOP_CTRL_TARGET_SPREAD_MASK 0xFu

/* threshold i of resolution class c, bits per pixel in u4.8 */
#define MRC_INITQP_THRESH(c, i) (0x0040u + 4u * (5u * (uint32_t)(c) + (uint32_t)(i)))
#define MRC_INITQP_THRESH_MASK 0xFFFu

/* initial QP when n thresholds are met */
#define MRC_INITQP_QP(n) (0x0080u + 4u * (uint32_t)(n))
#define MRC_INITQP_QP_MASK 0x3Fu

/* default model of temporal level l */
#define MRC_DEF_SIGMA(l) (0x00A0u + 16u * (uint32_t)(l))
#define MRC_DEF_SIGMA_MASK 0xFFFFu
#define MRC_DEF_SIGMA_RESET 0x1000u

#define MRC_DEF_XI2(l) (0x00A4u + 16u * (uint32_t)(l))
#define MRC_DEF_XI2_MASK 0xFFFFFFu
#define MRC_DEF_XI2_RESET 0u

#define MRC_DEF_LOG2_XI1(l) (0x00A8u + 16u * (uint32_t)(l))
#define MRC_DEF_LOG2_XI1_MASK 0xFFFFFu
#define MRC_DEF_LOG2_XI1_RESET 0x07000u

/* context debug window */
#define MRC_CTX_DBG_ADDR 0x0100u
#define MRC_CTX_DBG_ADDR_RESET 0u
#define MRC_CTX_DBG_ADDR_WORD_SHIFT 0u
#define MRC_CTX_DBG_ADDR_WORD_MASK 0x1FFFu
#define MRC_CTX_DBG_ADDR_BANK_SHIFT 28u
#define MRC_CTX_DBG_ADDR_BANK_MASK 0x7u

#define MRC_CTX_DBG_STATUS 0x0104u
#define MRC_CTX_DBG_STATUS_RESET 0u
#define MRC_CTX_DBG_STATUS_BUSY (1u << 0)

#define MRC_CTX_DBG_DATA(j) (0x0120u + 4u * (uint32_t)(j))
#define MRC_CTX_DBG_DATA_RESET 0u

#define MRC_BANK_FPARAM 0u
#define MRC_BANK_FSUM 1u
#define MRC_BANK_LEVEL 2u
#define MRC_BANK_HIST 3u
#define MRC_BANK_STREAM 4u
#define MRC_BANK_BUDGET 5u

/* PER-STREAM REGISTERS */
#define MRC_STREAM_BASE(s) (0x2000u + 0x80u * (uint32_t)(s))

/* shadow configuration, not reset */
#define MRC_CFG0(s) (MRC_STREAM_BASE(s) + 0x00u)
#define MRC_CFG0_PORT_SHIFT 0u
#define MRC_CFG0_PORT_MASK 0x3u
#define MRC_CFG0_RES_CLASS_SHIFT 2u
#define MRC_CFG0_RES_CLASS_MASK 0x3u
#define MRC_CFG0_GOP_LOG2_SHIFT 4u
#define MRC_CFG0_GOP_LOG2_MASK 0x7u
#define MRC_CFG0_QP_MIN_SHIFT 8u
#define MRC_CFG0_QP_MIN_MASK 0x3Fu
#define MRC_CFG0_QP_MAX_SHIFT 16u
#define MRC_CFG0_QP_MAX_MASK 0x3Fu
#define MRC_CFG0_BUF_STEP_SHIFT 24u
#define MRC_CFG0_BUF_STEP_MASK 0xFu

#define MRC_CFG1(s) (MRC_STREAM_BASE(s) + 0x04u)
#define MRC_CFG1_BLOCKS_SHIFT 0u
#define MRC_CFG1_BLOCKS_MASK 0x3FFFFu
#define MRC_CFG1_HGOPS_SHIFT 24u
#define MRC_CFG1_HGOPS_MASK 0x3Fu

#define MRC_BITS_PER_FRAME(s) (MRC_STREAM_BASE(s) + 0x08u)
#define MRC_BUF_SIZE(s) (MRC_STREAM_BASE(s) + 0x0Cu)
#define MRC_BUF_INIT(s) (MRC_STREAM_BASE(s) + 0x10u)
#define MRC_BUF_HIGH(s) (MRC_STREAM_BASE(s) + 0x14u)
#define MRC_BUF_LOW(s) (MRC_STREAM_BASE(s) + 0x18u)

#define MRC_WEIGHTS_A(s) (MRC_STREAM_BASE(s) + 0x1Cu)
#define MRC_WEIGHTS_A_I_SHIFT 0u
#define MRC_WEIGHTS_A_P_SHIFT 8u
#define MRC_WEIGHTS_A_B1_SHIFT 16u
#define MRC_WEIGHTS_A_B2_SHIFT 24u
#define MRC_WEIGHTS_B(s) (MRC_STREAM_BASE(s) + 0x20u)
#define MRC_WEIGHTS_B_B3_SHIFT 0u
#define MRC_WEIGHTS_B_B4_SHIFT 8u
#define MRC_WEIGHT_MASK 0xFFu

#define MRC_SHADOW_WORDS 9u

/* control and status */
#define MRC_CTRL(s) (MRC_STREAM_BASE(s) + 0x40u)
#define MRC_CTRL_RESET 0u
#define MRC_CTRL_ENABLE (1u << 0)
#define MRC_CTRL_FLUSH (1u << 1)
#define MRC_CTRL_COMMIT (1u << 2)

#define MRC_STATUS(s) (MRC_STREAM_BASE(s) + 0x44u)
#define MRC_STATUS_RESET 0u
#define MRC_STATUS_STATE_SHIFT 0u
#define MRC_STATUS_STATE_MASK 0x3u
#define MRC_STATUS_GEN_SHIFT 4u
#define MRC_STATUS_GEN_MASK 0x7u
#define MRC_STATUS_FRAME_SHIFT 16u
#define MRC_STATUS_FRAME_MASK 0xFFFFu

#define MRC_STATE_DISABLED 0u
#define MRC_STATE_STARTING 1u
#define MRC_STATE_ACTIVE 2u
#define MRC_STATE_FLUSHING 3u

#define MRC_JOB_FRAME(s) (MRC_STREAM_BASE(s) + 0x48u)
#define MRC_JOB_FRAME_RESET 0u
#define MRC_JOB_FRAME_FRAME_SHIFT 0u
#define MRC_JOB_FRAME_FRAME_MASK 0xFFFFu
#define MRC_JOB_FRAME_DONE (1u << 31)

#define MRC_JOB_TIME(s) (MRC_STREAM_BASE(s) + 0x4Cu)
#define MRC_JOB_TIME_RESET 0u

#define MRC_FULLNESS(s) (MRC_STREAM_BASE(s) + 0x50u)

#define MRC_ERROR(s) (MRC_STREAM_BASE(s) + 0x54u)
#define MRC_ERROR_RESET 0u
#define MRC_ERROR_ENABLE(s) (MRC_STREAM_BASE(s) + 0x58u)
#define MRC_ERROR_ENABLE_RESET 0u
#define MRC_ERROR_MASK 0x3FFu

#define MRC_ERR_STAT_CLAMPED (1u << 0)
#define MRC_ERR_NOT_ACTIVE (1u << 1)
#define MRC_ERR_WRONG_PORT (1u << 2)
#define MRC_ERR_BAD_FRAME (1u << 3)
#define MRC_ERR_UNKNOWN_FB (1u << 4)
#define MRC_ERR_FE_IGNORED (1u << 5)
#define MRC_ERR_BUF_OVERFLOW (1u << 6)
#define MRC_ERR_BUF_UNDERFLOW (1u << 7)
#define MRC_ERR_FB_TIMEOUT (1u << 8)
#define MRC_ERR_NO_RECORD (1u << 9)

/* ledger counters */
#define MRC_LEDGER_ALLOC(s) (MRC_STREAM_BASE(s) + 0x60u)
#define MRC_LEDGER_COMMITTED(s) (MRC_STREAM_BASE(s) + 0x64u)
#define MRC_LEDGER_OUTSTANDING(s) (MRC_STREAM_BASE(s) + 0x68u)
#define MRC_LEDGER_OUTSTANDING_MASK 0x3FFFFu
#define MRC_LEDGER_INFLIGHT(s) (MRC_STREAM_BASE(s) + 0x6Cu)

/* RESET TABLES */
static inline uint32_t mrc_initqp_thresh_reset(unsigned res_class, unsigned index)
{
    static const uint16_t table[3][5] = {
        {77, 102, 128, 154, 179},
        {77, 179, 256, 358, 435},
        {154, 256, 307, 614, 768},
    };
    return table[res_class][index];
}

static inline uint32_t mrc_initqp_qp_reset(unsigned n)
{
    static const uint8_t table[6] = {40, 35, 30, 25, 20, 15};
    return table[n];
}

/* FIELD ACCESS */
static inline uint32_t mrc_field_get(uint32_t value, unsigned shift, uint32_t mask)
{
    return (value >> shift) & mask;
}

static inline uint32_t mrc_field_set(uint32_t value, unsigned shift, uint32_t mask, uint32_t field)
{
    return (value & ~(mask << shift)) | ((field & mask) << shift);
}

#endif
