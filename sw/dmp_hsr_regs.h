/* HSR/PRP engine register map */

#ifndef DMP_HSR_REGS_H
#define DMP_HSR_REGS_H

#include <stdint.h>

/* Register offsets */
#define DMP_HSR_REG_ID                 0x000u
#define DMP_HSR_REG_CTRL               0x004u
#define DMP_HSR_REG_OPTIONS            0x008u
#define DMP_HSR_REG_STATUS             0x00Cu
#define DMP_HSR_REG_FORGET_TIME        0x010u
#define DMP_HSR_REG_SEQ_COUNTER        0x014u
#define DMP_HSR_REG_IRQ_STATUS         0x018u
#define DMP_HSR_REG_IRQ_ENABLE         0x01Cu
#define DMP_HSR_REG_TABLE_CMD          0x020u
#define DMP_HSR_REG_COUNT_CLEAR        0x024u
#define DMP_HSR_REG_TABLE_DATA(w)      (0x040u + 16u * (uint32_t)(w))
#define DMP_HSR_REG_COUNTER(c)         (0x100u + 4u * (uint32_t)(c))

/* Words of one way in TABLE_DATA */
#define DMP_HSR_TABLE_TAG_LO           0x0u
#define DMP_HSR_TABLE_TAG_HI           0x4u
#define DMP_HSR_TABLE_FLAGS            0x8u
#define DMP_HSR_TABLE_AGE              0xCu

/* Reset and constant values */
#define DMP_HSR_ID_VALUE               0x48530100u
#define DMP_HSR_CTRL_RESET             0x00000004u
#define DMP_HSR_OPTIONS_RESET          0x00000000u
#define DMP_HSR_FORGET_TIME_RESET      7813u
#define DMP_HSR_SEQ_COUNTER_RESET      0x00000000u
#define DMP_HSR_IRQ_ENABLE_RESET       0x00000000u

/* Block sizes */
#define DMP_HSR_NUM_BUCKETS            1024u
#define DMP_HSR_NUM_WAYS               5u
#define DMP_HSR_NUM_COUNTERS           23u
#define DMP_HSR_AGE_UNIT_CYCLES        4096u
#define DMP_HSR_FORGET_TIME_MAX        32767u

/* CTRL */
#define DMP_HSR_CTRL_ENABLE_SHIFT      0
#define DMP_HSR_CTRL_ENABLE_MASK       0x00000001u
#define DMP_HSR_CTRL_MODE_SHIFT        1
#define DMP_HSR_CTRL_MODE_MASK         0x00000002u
#define DMP_HSR_CTRL_CUT_THROUGH_SHIFT 2
#define DMP_HSR_CTRL_CUT_THROUGH_MASK  0x00000004u
#define DMP_HSR_CTRL_FCS_PRESENT_SHIFT 3
#define DMP_HSR_CTRL_FCS_PRESENT_MASK  0x00000008u
#define DMP_HSR_MODE_HSR               0u
#define DMP_HSR_MODE_PRP               1u

/* OPTIONS */
#define DMP_HSR_OPTIONS_NET_ID_SHIFT   0
#define DMP_HSR_OPTIONS_NET_ID_MASK    0x00000007u
#define DMP_HSR_OPTIONS_UNTAGGED_DELIVER_SHIFT 4
#define DMP_HSR_OPTIONS_UNTAGGED_DELIVER_MASK  0x00000010u

/* STATUS */
#define DMP_HSR_STATUS_READY_SHIFT      0
#define DMP_HSR_STATUS_READY_MASK       0x00000001u
#define DMP_HSR_STATUS_FLUSH_BUSY_SHIFT 1
#define DMP_HSR_STATUS_FLUSH_BUSY_MASK  0x00000002u
#define DMP_HSR_STATUS_READ_BUSY_SHIFT  2
#define DMP_HSR_STATUS_READ_BUSY_MASK   0x00000004u

/* FORGET_TIME and SEQ_COUNTER */
#define DMP_HSR_FORGET_TIME_SHIFT      0
#define DMP_HSR_FORGET_TIME_MASK       0x00007FFFu
#define DMP_HSR_SEQ_COUNTER_SHIFT      0
#define DMP_HSR_SEQ_COUNTER_MASK       0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define DMP_HSR_IRQ_LIVE_EVICT_SHIFT   0
#define DMP_HSR_IRQ_LIVE_EVICT_MASK    0x00000001u
#define DMP_HSR_IRQ_OVERRUN_SHIFT      1
#define DMP_HSR_IRQ_OVERRUN_MASK       0x00000002u
#define DMP_HSR_IRQ_FLUSH_DONE_SHIFT   2
#define DMP_HSR_IRQ_FLUSH_DONE_MASK    0x00000004u
#define DMP_HSR_IRQ_READ_DONE_SHIFT    3
#define DMP_HSR_IRQ_READ_DONE_MASK     0x00000008u

/* TABLE_CMD */
#define DMP_HSR_TABLE_CMD_BUCKET_SHIFT 0
#define DMP_HSR_TABLE_CMD_BUCKET_MASK  0x000003FFu
#define DMP_HSR_TABLE_CMD_READ_SHIFT   16
#define DMP_HSR_TABLE_CMD_READ_MASK    0x00010000u
#define DMP_HSR_TABLE_CMD_FLUSH_SHIFT  17
#define DMP_HSR_TABLE_CMD_FLUSH_MASK   0x00020000u

/* COUNT_CLEAR */
#define DMP_HSR_COUNT_CLEAR_SHIFT      0
#define DMP_HSR_COUNT_CLEAR_MASK       0x00000001u

/* TABLE_DATA flags word and tag split */
#define DMP_HSR_FLAG_OWN_MASK          0x00000001u
#define DMP_HSR_FLAG_DELIVERED_MASK    0x00000002u
#define DMP_HSR_FLAG_SENT_B_MASK       0x00000004u
#define DMP_HSR_FLAG_SENT_A_MASK       0x00000008u
#define DMP_HSR_FLAG_SEEN_B_MASK       0x00000010u
#define DMP_HSR_FLAG_SEEN_A_MASK       0x00000020u
#define DMP_HSR_TAG_HI_MASK            0x003FFFFFu
#define DMP_HSR_AGE_MASK               0x0000FFFFu

/* Counter indices */
enum dmp_hsr_counter {
    DMP_HSR_CNT_TX_A = 0,
    DMP_HSR_CNT_TX_B = 1,
    DMP_HSR_CNT_TX_C = 2,
    DMP_HSR_CNT_RX_A = 3,
    DMP_HSR_CNT_RX_B = 4,
    DMP_HSR_CNT_RX_C = 5,
    DMP_HSR_CNT_ERRORS_A = 6,
    DMP_HSR_CNT_ERRORS_B = 7,
    DMP_HSR_CNT_ERRORS_C = 8,
    DMP_HSR_CNT_ERR_WRONG_LAN_A = 9,
    DMP_HSR_CNT_ERR_WRONG_LAN_B = 10,
    DMP_HSR_CNT_UNIQUE_A = 11,
    DMP_HSR_CNT_UNIQUE_B = 12,
    DMP_HSR_CNT_DUPLICATE_A = 13,
    DMP_HSR_CNT_DUPLICATE_B = 14,
    DMP_HSR_CNT_MULTI_A = 15,
    DMP_HSR_CNT_MULTI_B = 16,
    DMP_HSR_CNT_OWN_RX_A = 17,
    DMP_HSR_CNT_OWN_RX_B = 18,
    DMP_HSR_CNT_LIVE_EVICT = 19,
    DMP_HSR_CNT_OVERRUN_A = 20,
    DMP_HSR_CNT_OVERRUN_B = 21,
    DMP_HSR_CNT_OVERRUN_I = 22
};

/* Bucket hash: CRC-10 with polynomial 0x233 over the 54 tag bits */
#define DMP_HSR_HASH_POLY              0x233u
#define DMP_HSR_TAG_BITS               54u
#define DMP_HSR_BUCKET_BITS            10u
#define DMP_HSR_BUCKET_MASK            0x3FFu

/* Tag of a key, {SA, SeqNr[15:10]} */
static inline uint64_t dmp_hsr_tag(uint64_t sa, uint16_t seq)
{
    return ((sa & 0xFFFFFFFFFFFFull) << 6) | (uint64_t)(seq >> DMP_HSR_BUCKET_BITS);
}

/* CRC-10 of a tag, most significant bit first, from a zero remainder */
static inline uint32_t dmp_hsr_tag_hash(uint64_t tag)
{
    uint32_t remainder = 0;
    int bit;

    for (bit = (int)DMP_HSR_TAG_BITS - 1; bit >= 0; bit--) {
        uint32_t feedback = ((remainder >> (DMP_HSR_BUCKET_BITS - 1)) ^ (uint32_t)(tag >> bit)) & 1u;
        remainder = (remainder << 1) & DMP_HSR_BUCKET_MASK;
        if (feedback) {
            remainder ^= DMP_HSR_HASH_POLY;
        }
    }
    return remainder;
}

/* Bucket of a key */
static inline uint32_t dmp_hsr_bucket(uint64_t sa, uint16_t seq)
{
    return dmp_hsr_tag_hash(dmp_hsr_tag(sa, seq)) ^ ((uint32_t)seq & DMP_HSR_BUCKET_MASK);
}

/* SeqNr[9:0] of the entry held under a tag in a bucket */
static inline uint32_t dmp_hsr_seq_low(uint32_t bucket, uint64_t tag)
{
    return (bucket ^ dmp_hsr_tag_hash(tag)) & DMP_HSR_BUCKET_MASK;
}

/* Tag of a way from its two TABLE_DATA words */
static inline uint64_t dmp_hsr_table_tag(uint32_t tag_lo, uint32_t tag_hi)
{
    return ((uint64_t)(tag_hi & DMP_HSR_TAG_HI_MASK) << 32) | tag_lo;
}

#endif
