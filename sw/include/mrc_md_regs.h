#ifndef MRC_MD_REGS_H
#define MRC_MD_REGS_H

#include <stdint.h>

/* BUILD SIZES */
#define MRC_MD_NUM_PORTS 4u
#define MRC_MD_NUM_STREAMS 64u
#define MRC_MD_NUM_LEVELS 5u
#define MRC_MD_NUM_BANKS 2u
#define MRC_MD_NUM_SETS 2u

/* GLOBAL REGISTERS */
#define MRC_MD_ID 0x0000u
#define MRC_MD_ID_RESET 0x4D440100u

#define MRC_MD_BANK_STATUS 0x0004u
#define MRC_MD_BANK_STATUS_RESET 0u
#define MRC_MD_BANK_STATUS_MASK 0x3u
#define MRC_MD_BANK_STATUS_IN_USE(b) (1u << (b))

/* bit s of LO is stream s, bit s of HI is stream s + 32 */
#define MRC_MD_ERR_STATUS_LO 0x0010u
#define MRC_MD_ERR_STATUS_HI 0x0014u
#define MRC_MD_ERR_STATUS_RESET 0u

#define MRC_MD_ERR_ENABLE_LO 0x0018u
#define MRC_MD_ERR_ENABLE_HI 0x001Cu
#define MRC_MD_ERR_ENABLE_RESET 0u

/* read only, a write of any value clears it */
#define MRC_MD_DROP_COUNT(p) (0x0020u + 4u * (uint32_t)(p))
#define MRC_MD_DROP_COUNT_MASK 0xFFFFu
#define MRC_MD_DROP_COUNT_RESET 0u

/* PER-STREAM REGISTERS */
#define MRC_MD_STREAM_BASE(s) (0x1000u + 0x40u * (uint32_t)(s))

#define MRC_MD_STREAM_CTRL(s) (MRC_MD_STREAM_BASE(s) + 0x00u)
#define MRC_MD_STREAM_CTRL_RESET 0u
#define MRC_MD_STREAM_CTRL_ENABLE (1u << 0)
#define MRC_MD_STREAM_CTRL_PORT_SHIFT 4u
#define MRC_MD_STREAM_CTRL_PORT_MASK 0x3u
#define MRC_MD_STREAM_CTRL_COMMIT (1u << 8)

/* shadow configuration, lambda factors in u4.8 */
#define MRC_MD_LAMBDA01(s) (MRC_MD_STREAM_BASE(s) + 0x04u)
#define MRC_MD_LAMBDA23(s) (MRC_MD_STREAM_BASE(s) + 0x08u)
#define MRC_MD_LAMBDA4(s) (MRC_MD_STREAM_BASE(s) + 0x0Cu)
#define MRC_MD_LAMBDA_LOW_SHIFT 0u
#define MRC_MD_LAMBDA_HIGH_SHIFT 16u
#define MRC_MD_LAMBDA_MASK 0xFFFu
#define MRC_MD_LAMBDA_FACTOR_RESET 146u
#define MRC_MD_LAMBDA01_RESET 0x00920092u
#define MRC_MD_LAMBDA23_RESET 0x00920092u
#define MRC_MD_LAMBDA4_RESET 0x00000092u

/* QP offsets are two's complement, -12 to 12 */
#define MRC_MD_CHROMA(s) (MRC_MD_STREAM_BASE(s) + 0x10u)
#define MRC_MD_CHROMA_RESET 0u
#define MRC_MD_CHROMA_CB_SHIFT 0u
#define MRC_MD_CHROMA_CR_SHIFT 8u
#define MRC_MD_CHROMA_OFFSET_MASK 0x1Fu
#define MRC_MD_CHROMA_OFFSET_MIN (-12)
#define MRC_MD_CHROMA_OFFSET_MAX 12
#define MRC_MD_CHROMA_BANK_SHIFT 16u
#define MRC_MD_CHROMA_BANK (1u << 16)

/* rounding offsets in 1/512 */
#define MRC_MD_ROUNDING(s) (MRC_MD_STREAM_BASE(s) + 0x14u)
#define MRC_MD_ROUNDING_RESET 0x005500ABu
#define MRC_MD_ROUNDING_INTRA_SHIFT 0u
#define MRC_MD_ROUNDING_INTER_SHIFT 16u
#define MRC_MD_ROUNDING_MASK 0x1FFu

#define MRC_MD_SHADOW_WORDS 5u
#define MRC_MD_SHADOW(s, w) (MRC_MD_LAMBDA01(s) + 4u * (uint32_t)(w))

/* read-only active copies, same order and layout as the shadow words */
#define MRC_MD_ACTIVE(s, w) (MRC_MD_STREAM_BASE(s) + 0x24u + 4u * (uint32_t)(w))
#define MRC_MD_ACTIVE_LAMBDA01(s) MRC_MD_ACTIVE(s, 0)
#define MRC_MD_ACTIVE_LAMBDA23(s) MRC_MD_ACTIVE(s, 1)
#define MRC_MD_ACTIVE_LAMBDA4(s) MRC_MD_ACTIVE(s, 2)
#define MRC_MD_ACTIVE_CHROMA(s) MRC_MD_ACTIVE(s, 3)
#define MRC_MD_ACTIVE_ROUNDING(s) MRC_MD_ACTIVE(s, 4)

/* RATE TABLES */
/* entries are u4.4 bits, four to a word, entry i in byte i mod 4 of word i / 4 */
#define MRC_MD_SET_LUMA 0u
#define MRC_MD_SET_CHROMA 1u
#define MRC_MD_RATE_BASE(b, set) (0x2000u + 0x100u * (uint32_t)(b) + 0x80u * (uint32_t)(set))
#define MRC_MD_RATE_ENTRY_MASK 0xFFu
#define MRC_MD_RATE_ENTRIES 16u
#define MRC_MD_RATE_TABLE_WORDS 4u

#define MRC_MD_RATE_CBF(b, set) (MRC_MD_RATE_BASE(b, set) + 0x00u)
#define MRC_MD_RATE_CBF_RESET 0x00001808u
#define MRC_MD_RATE_CBF0_SHIFT 0u
#define MRC_MD_RATE_CBF1_SHIFT 8u

#define MRC_MD_RATE_LAST(b, set, w) (MRC_MD_RATE_BASE(b, set) + 0x10u + 4u * (uint32_t)(w))
#define MRC_MD_RATE_SIG(b, set, w) (MRC_MD_RATE_BASE(b, set) + 0x20u + 4u * (uint32_t)(w))
#define MRC_MD_RATE_ZERO(b, set, w) (MRC_MD_RATE_BASE(b, set) + 0x30u + 4u * (uint32_t)(w))
#define MRC_MD_RATE_MAG(b, set, w) (MRC_MD_RATE_BASE(b, set) + 0x40u + 4u * (uint32_t)(w))

#define MRC_MD_RATE_TABLE(b, set, t, w) (MRC_MD_RATE_LAST(b, set, w) + 0x10u * (uint32_t)(t))
#define MRC_MD_TABLE_LAST 0u
#define MRC_MD_TABLE_SIG 1u
#define MRC_MD_TABLE_ZERO 2u
#define MRC_MD_TABLE_MAG 3u

/* RESET TABLES */
static inline uint32_t mrc_md_rate_entry_reset(unsigned table, unsigned index)
{
    static const uint8_t base[4] = {16, 20, 8, 16};
    static const uint8_t step[4] = {6, 2, 1, 14};
    return base[table] + step[table] * index;
}

static inline uint32_t mrc_md_rate_word_reset(unsigned table, unsigned word)
{
    uint32_t value = 0;
    unsigned byte;
    for (byte = 0; byte < 4; byte++) {
        value |= mrc_md_rate_entry_reset(table, 4u * word + byte) << (8u * byte);
    }
    return value;
}

/* FIELD ACCESS */
static inline uint32_t mrc_md_field_get(uint32_t value, unsigned shift, uint32_t mask)
{
    return (value >> shift) & mask;
}

static inline uint32_t mrc_md_field_set(uint32_t value, unsigned shift, uint32_t mask,
                                        uint32_t field)
{
    return (value & ~(mask << shift)) | ((field & mask) << shift);
}

#endif
