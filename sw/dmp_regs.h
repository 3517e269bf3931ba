/* Durant-MAP register map */

#ifndef DMP_REGS_H
#define DMP_REGS_H

#include <stdint.h>

/* Register offsets */
#define DMP_REG_ID                   0x000u
#define DMP_REG_CTRL                 0x004u
#define DMP_REG_STATUS               0x008u
#define DMP_REG_INT_STATUS           0x00Cu
#define DMP_REG_INT_ENABLE           0x010u
#define DMP_REG_QUEUE_THRESHOLD      0x014u
#define DMP_REG_QUEUE_AGE_LIMIT      0x018u
#define DMP_REG_ACTION_0             0x020u
#define DMP_REG_ACTION_1             0x024u
#define DMP_REG_CMD                  0x040u
#define DMP_REG_CMD_STATUS           0x044u
#define DMP_REG_CMD_LOCATION         0x048u
#define DMP_REG_CMD_SUB_ID           0x04Cu
#define DMP_REG_CMD_KEY_DA_LO        0x050u
#define DMP_REG_CMD_KEY_DA_HI        0x054u
#define DMP_REG_CMD_KEY_VID_APPID    0x058u
#define DMP_REG_CMD_ENTRY            0x05Cu
#define DMP_REG_CMD_CONFREV          0x060u
#define DMP_REG_CMD_CONFIG_FLAGS     0x064u
#define DMP_REG_RESULT_KEY_DA_LO     0x080u
#define DMP_REG_RESULT_KEY_DA_HI     0x084u
#define DMP_REG_RESULT_KEY_VID_APPID 0x088u
#define DMP_REG_RESULT_ENTRY         0x08Cu
#define DMP_REG_RESULT_LOCATION      0x090u
#define DMP_REG_RESULT_HASH          0x094u
#define DMP_REG_RESULT_CONFREV       0x098u
#define DMP_REG_RESULT_CONFIG_FLAGS  0x09Cu
#define DMP_REG_RESULT_STNUM         0x0A0u
#define DMP_REG_RESULT_SQNUM         0x0A4u
#define DMP_REG_RESULT_STATE_FLAGS   0x0A8u
#define DMP_REG_RESULT_DEADLINE_LO   0x0ACu
#define DMP_REG_RESULT_DEADLINE_HI   0x0B0u
#define DMP_REG_QUEUE_LEVEL          0x100u
#define DMP_REG_QUEUE_HEAD_INFO      0x104u
#define DMP_REG_QUEUE_HEAD_TS_LO     0x108u
#define DMP_REG_QUEUE_HEAD_TS_HI     0x10Cu
#define DMP_REG_QUEUE_POP            0x110u
#define DMP_REG_QUEUE_DROP_COUNT     0x114u
#define DMP_REG_REASON_COUNT(r)       (0x200u + 4u * (uint32_t)(r))
#define DMP_REG_PORT_VERDICT_COUNT(p) (0x280u + 4u * (uint32_t)(p))
#define DMP_REG_PORT_OVERRUN_COUNT(p) (0x2A0u + 4u * (uint32_t)(p))

/* Reset and constant values */
#define DMP_ID_VALUE                 0x444D5001u
#define DMP_QUEUE_THRESHOLD_RESET    0x00000001u
#define DMP_QUEUE_AGE_LIMIT_RESET    0x000F4240u
#define DMP_ACTION_0_RESET           0x55400000u
#define DMP_ACTION_1_RESET           0x00000005u

/* Block sizes */
#define DMP_NUM_PORTS                8u
#define DMP_NUM_REASONS              18u
#define DMP_NUM_SUBS                 1024u
#define DMP_NUM_BUCKETS              512u
#define DMP_STASH_DEPTH              8u
#define DMP_QUEUE_DEPTH              2048u

/* CTRL */
#define DMP_CTRL_COUNT_CLEAR_SHIFT   0
#define DMP_CTRL_COUNT_CLEAR_MASK    0x00000001u

/* STATUS */
#define DMP_STATUS_READY_SHIFT       0
#define DMP_STATUS_READY_MASK        0x00000001u
#define DMP_STATUS_CMD_BUSY_SHIFT    1
#define DMP_STATUS_CMD_BUSY_MASK     0x00000002u

/* INT_STATUS and INT_ENABLE */
#define DMP_INT_QUEUE_LEVEL_SHIFT    0
#define DMP_INT_QUEUE_LEVEL_MASK     0x00000001u
#define DMP_INT_QUEUE_AGE_SHIFT      1
#define DMP_INT_QUEUE_AGE_MASK       0x00000002u
#define DMP_INT_QUEUE_OVERFLOW_SHIFT 2
#define DMP_INT_QUEUE_OVERFLOW_MASK  0x00000004u
#define DMP_INT_CMD_DONE_SHIFT       3
#define DMP_INT_CMD_DONE_MASK        0x00000008u
#define DMP_INT_TAP_OVERRUN_SHIFT    4
#define DMP_INT_TAP_OVERRUN_MASK     0x00000010u

/* QUEUE_THRESHOLD */
#define DMP_QUEUE_THRESHOLD_SHIFT    0
#define DMP_QUEUE_THRESHOLD_MASK     0x00000FFFu

/* ACTION_0 and ACTION_1, two bits per reason */
#define DMP_ACTION_BITS              2
#define DMP_ACTION_MASK              0x3u
#define DMP_ACTION_REG(r)            ((r) < 16u ? DMP_REG_ACTION_0 : DMP_REG_ACTION_1)
#define DMP_ACTION_SHIFT(r)          (((uint32_t)(r) % 16u) * DMP_ACTION_BITS)

/* CMD */
#define DMP_CMD_OPCODE_SHIFT         0
#define DMP_CMD_OPCODE_MASK          0x0000000Fu
#define DMP_CMD_CLEAR_STATE_SHIFT    8
#define DMP_CMD_CLEAR_STATE_MASK     0x00000100u

/* CMD_STATUS */
#define DMP_CMD_STATUS_BUSY_SHIFT    0
#define DMP_CMD_STATUS_BUSY_MASK     0x00000001u

/* CMD_LOCATION and RESULT_LOCATION */
#define DMP_LOCATION_BUCKET_SHIFT      0
#define DMP_LOCATION_BUCKET_MASK       0x000001FFu
#define DMP_LOCATION_WAY_SHIFT         12
#define DMP_LOCATION_WAY_MASK          0x00001000u
#define DMP_LOCATION_SLOT_SHIFT        16
#define DMP_LOCATION_SLOT_MASK         0x00010000u
#define DMP_LOCATION_STASH_INDEX_SHIFT 20
#define DMP_LOCATION_STASH_INDEX_MASK  0x00700000u
#define DMP_LOCATION_IN_STASH_SHIFT    28
#define DMP_LOCATION_IN_STASH_MASK     0x10000000u
#define DMP_LOCATION_HIT_SHIFT         31
#define DMP_LOCATION_HIT_MASK          0x80000000u

/* CMD_SUB_ID */
#define DMP_SUB_ID_SHIFT             0
#define DMP_SUB_ID_MASK              0x000003FFu

/* CMD_KEY_* and RESULT_KEY_* */
#define DMP_KEY_DA_HI_SHIFT          0
#define DMP_KEY_DA_HI_MASK           0x0000FFFFu
#define DMP_KEY_APPID_SHIFT          0
#define DMP_KEY_APPID_MASK           0x0000FFFFu
#define DMP_KEY_VID_SHIFT            16
#define DMP_KEY_VID_MASK             0x0FFF0000u

/* CMD_ENTRY and RESULT_ENTRY */
#define DMP_ENTRY_SUB_ID_SHIFT       0
#define DMP_ENTRY_SUB_ID_MASK        0x000003FFu
#define DMP_ENTRY_VALID_SHIFT        31
#define DMP_ENTRY_VALID_MASK         0x80000000u

/* CMD_CONFIG_FLAGS and RESULT_CONFIG_FLAGS */
#define DMP_CONFIG_SIM_MODE_SHIFT    0
#define DMP_CONFIG_SIM_MODE_MASK     0x00000001u
#define DMP_CONFIG_SUP_ENABLE_SHIFT  1
#define DMP_CONFIG_SUP_ENABLE_MASK   0x00000002u

/* RESULT_HASH */
#define DMP_HASH_HASH0_SHIFT         0
#define DMP_HASH_HASH0_MASK          0x000001FFu
#define DMP_HASH_HASH1_SHIFT         16
#define DMP_HASH_HASH1_MASK          0x01FF0000u

/* RESULT_STATE_FLAGS */
#define DMP_STATE_VALID_SHIFT        0
#define DMP_STATE_VALID_MASK         0x00000001u
#define DMP_STATE_ARMED_SHIFT        1
#define DMP_STATE_ARMED_MASK         0x00000002u
#define DMP_STATE_ALARM_SHIFT        2
#define DMP_STATE_ALARM_MASK         0x00000004u

/* RESULT_DEADLINE_HI */
#define DMP_DEADLINE_HI_SHIFT        0
#define DMP_DEADLINE_HI_MASK         0x00003FFFu

/* QUEUE_LEVEL */
#define DMP_QUEUE_LEVEL_SHIFT        0
#define DMP_QUEUE_LEVEL_MASK         0x00000FFFu

/* QUEUE_HEAD_INFO */
#define DMP_HEAD_SUB_ID_SHIFT        0
#define DMP_HEAD_SUB_ID_MASK         0x000003FFu
#define DMP_HEAD_TYPE_SHIFT          16
#define DMP_HEAD_TYPE_MASK           0x00010000u
#define DMP_HEAD_SOURCE_SHIFT        17
#define DMP_HEAD_SOURCE_MASK         0x00020000u
#define DMP_HEAD_VALID_SHIFT         31
#define DMP_HEAD_VALID_MASK          0x80000000u

/* Record type and source */
#define DMP_RECORD_ALARM             0u
#define DMP_RECORD_CLEAR             1u
#define DMP_SOURCE_SWEEPER           0u
#define DMP_SOURCE_FRAME             1u

/* Reason codes */
#define DMP_REASON_INITIAL            0u
#define DMP_REASON_NEW_EVENT          1u
#define DMP_REASON_RETRANSMISSION     2u
#define DMP_REASON_DUPLICATE          3u
#define DMP_REASON_STALE              4u
#define DMP_REASON_MISSED             5u
#define DMP_REASON_SIMULATION         6u
#define DMP_REASON_CONFREV            7u
#define DMP_REASON_NDSCOM             8u
#define DMP_REASON_UNMATCHED          9u
#define DMP_REASON_NON_GOOSE          10u
#define DMP_REASON_MAC_ERROR          11u
#define DMP_REASON_BAD_LENGTH         12u
#define DMP_REASON_UNSUPPORTED_LENGTH 13u
#define DMP_REASON_BAD_VALUE          14u
#define DMP_REASON_MISSING_FIELD      15u
#define DMP_REASON_UNKNOWN_FIELD      16u
#define DMP_REASON_TRUNCATED          17u

/* Action codes */
#define DMP_ACTION_FORWARD           0u
#define DMP_ACTION_DROP              1u
#define DMP_ACTION_COPY              2u

/* Table command opcodes */
#define DMP_OP_ENTRY_WRITE           1u
#define DMP_OP_ENTRY_READ            2u
#define DMP_OP_STASH_WRITE           3u
#define DMP_OP_STASH_READ            4u
#define DMP_OP_LOOKUP                5u
#define DMP_OP_CONFIG_WRITE          6u
#define DMP_OP_CONFIG_READ           7u
#define DMP_OP_STATE_READ            8u
#define DMP_OP_STATE_RESET           9u

/* Match key and bucket hashes */
#define DMP_KEY_BITS                 76
#define DMP_HASH_BITS                9
#define DMP_HASH0_POLY               0x011u
#define DMP_HASH1_POLY               0x02Du

/* Bit k of the key {DA, VID, APPID}, DA in bits 75:28 */
static inline unsigned dmp_key_bit(uint64_t da, uint16_t vid, uint16_t appid, int k)
{
    if (k >= 28)
        return (unsigned)(da >> (k - 28)) & 1u;
    if (k >= 16)
        return (unsigned)(vid >> (k - 16)) & 1u;
    return (unsigned)(appid >> k) & 1u;
}

/* CRC over the key from bit 75 down, zero initial remainder, no final XOR */
static inline uint16_t dmp_hash(uint64_t da, uint16_t vid, uint16_t appid, uint16_t poly)
{
    uint16_t remainder = 0;
    int k;

    for (k = DMP_KEY_BITS - 1; k >= 0; k--) {
        unsigned feedback = ((remainder >> (DMP_HASH_BITS - 1)) ^ dmp_key_bit(da, vid, appid, k)) & 1u;
        remainder = (uint16_t)((remainder << 1) & ((1u << DMP_HASH_BITS) - 1u));
        if (feedback)
            remainder ^= poly;
    }
    return remainder;
}

static inline uint16_t dmp_hash0(uint64_t da, uint16_t vid, uint16_t appid)
{
    return dmp_hash(da, vid, appid, DMP_HASH0_POLY);
}

static inline uint16_t dmp_hash1(uint64_t da, uint16_t vid, uint16_t appid)
{
    return dmp_hash(da, vid, appid, DMP_HASH1_POLY);
}

#endif
