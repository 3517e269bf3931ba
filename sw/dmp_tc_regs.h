/* Transparent-clock engine register map */

#ifndef DMP_TC_REGS_H
#define DMP_TC_REGS_H

#include <stdint.h>

/* Register offsets */
#define DMP_TC_REG_ID                   0x000u
#define DMP_TC_REG_CTRL                 0x004u
#define DMP_TC_REG_DOMAIN               0x008u
#define DMP_TC_REG_MAX_RESIDENCE        0x00Cu
#define DMP_TC_REG_TOD_STEP_MIN         0x010u
#define DMP_TC_REG_TOD_STEP_MAX         0x014u
#define DMP_TC_REG_TOD_STEP_COUNT       0x018u
#define DMP_TC_REG_TOD_EPOCH            0x01Cu
#define DMP_TC_REG_RX_CAPTURE_MASK      0x020u
#define DMP_TC_REG_INT_STATUS           0x024u
#define DMP_TC_REG_INT_MASK             0x028u
#define DMP_TC_REG_CAPTURE_LEVEL        0x02Cu
#define DMP_TC_REG_CAPTURE_THRESHOLD    0x030u
#define DMP_TC_REG_CAPTURE_DROP_COUNT   0x034u
#define DMP_TC_REG_COMMAND              0x038u
#define DMP_TC_REG_CAPTURE_WORD0        0x040u
#define DMP_TC_REG_CAPTURE_WORD1        0x044u
#define DMP_TC_REG_CAPTURE_WORD2        0x048u
#define DMP_TC_REG_CAPTURE_WORD3        0x04Cu

/* Per-port blocks */
#define DMP_TC_NUM_PORTS                8u
#define DMP_TC_PORT_BASE                0x100u
#define DMP_TC_PORT_STRIDE              0x040u
#define DMP_TC_PORT_RX_LATENCY          0x00u
#define DMP_TC_PORT_TX_LATENCY          0x04u
#define DMP_TC_PORT_LINK_DELAY          0x08u
#define DMP_TC_PORT_CNT_CORRECTED       0x10u
#define DMP_TC_PORT_CNT_UNCHANGED       0x14u
#define DMP_TC_PORT_CNT_SATURATED       0x18u
#define DMP_TC_PORT_CNT_RESET_DROP      0x1Cu
#define DMP_TC_PORT_CNT_DAMAGED         0x20u
#define DMP_TC_REG_PORT(p, r)           (DMP_TC_PORT_BASE + DMP_TC_PORT_STRIDE * (uint32_t)(p) + (r))

/* Reset and constant values */
#define DMP_TC_ID_VALUE                 0x54430100u
#define DMP_TC_CTRL_RESET               0x00000004u
#define DMP_TC_DOMAIN_RESET             0x00000000u
#define DMP_TC_MAX_RESIDENCE_RESET      10000000u
#define DMP_TC_TOD_STEP_MIN_RESET       10u
#define DMP_TC_TOD_STEP_MAX_RESET       15u
#define DMP_TC_RX_CAPTURE_MASK_RESET    0x0000000Cu
#define DMP_TC_INT_MASK_RESET           0x00000000u
#define DMP_TC_CAPTURE_THRESHOLD_RESET  1u
#define DMP_TC_CAPTURE_DEPTH            1024u

/* CTRL */
#define DMP_TC_CTRL_ENABLE_SHIFT        0
#define DMP_TC_CTRL_ENABLE_MASK         0x00000001u
#define DMP_TC_CTRL_MODE_SHIFT          1
#define DMP_TC_CTRL_MODE_MASK           0x00000002u
#define DMP_TC_CTRL_FCS_PRESENT_SHIFT   2
#define DMP_TC_CTRL_FCS_PRESENT_MASK    0x00000004u
#define DMP_TC_MODE_E2E                 0u
#define DMP_TC_MODE_P2P                 1u

/* DOMAIN */
#define DMP_TC_DOMAIN_NUMBER_SHIFT      0
#define DMP_TC_DOMAIN_NUMBER_MASK       0x000000FFu
#define DMP_TC_DOMAIN_FILTER_SHIFT      8
#define DMP_TC_DOMAIN_FILTER_MASK       0x00000100u

/* MAX_RESIDENCE, TOD_EPOCH, RX_CAPTURE_MASK, CAPTURE_LEVEL and CAPTURE_THRESHOLD */
#define DMP_TC_MAX_RESIDENCE_MASK       0x7FFFFFFFu
#define DMP_TC_TOD_EPOCH_MASK           0x00000003u
#define DMP_TC_RX_CAPTURE_MASK_MASK     0x0000000Fu
#define DMP_TC_CAPTURE_LEVEL_MASK       0x000007FFu
#define DMP_TC_CAPTURE_THRESHOLD_MASK   0x000007FFu

/* INT_STATUS and INT_MASK */
#define DMP_TC_INT_CAPTURE_LEVEL_SHIFT  0
#define DMP_TC_INT_CAPTURE_LEVEL_MASK   0x00000001u
#define DMP_TC_INT_CAPTURE_DROP_SHIFT   1
#define DMP_TC_INT_CAPTURE_DROP_MASK    0x00000002u
#define DMP_TC_INT_SATURATED_SHIFT      2
#define DMP_TC_INT_SATURATED_MASK       0x00000004u
#define DMP_TC_INT_TOD_STEP_SHIFT       3
#define DMP_TC_INT_TOD_STEP_MASK        0x00000008u
#define DMP_TC_INT_RESET_DROP_SHIFT     4
#define DMP_TC_INT_RESET_DROP_MASK      0x00000010u
#define DMP_TC_INT_DAMAGED_SHIFT        5
#define DMP_TC_INT_DAMAGED_MASK         0x00000020u
#define DMP_TC_INT_ALL_MASK             0x0000003Fu

/* COMMAND */
#define DMP_TC_COMMAND_CLEAR_COUNTERS_SHIFT 0
#define DMP_TC_COMMAND_CLEAR_COUNTERS_MASK  0x00000001u
#define DMP_TC_COMMAND_CAPTURE_POP_SHIFT    1
#define DMP_TC_COMMAND_CAPTURE_POP_MASK     0x00000002u

/* CAPTURE_WORD2 */
#define DMP_TC_WORD2_SEQUENCE_ID_SHIFT  0
#define DMP_TC_WORD2_SEQUENCE_ID_MASK   0x0000FFFFu
#define DMP_TC_WORD2_DOMAIN_SHIFT       16
#define DMP_TC_WORD2_DOMAIN_MASK        0x00FF0000u
#define DMP_TC_WORD2_HOST_TAG_SHIFT     24
#define DMP_TC_WORD2_HOST_TAG_MASK      0xFF000000u

/* CAPTURE_WORD3 */
#define DMP_TC_WORD3_MESSAGE_TYPE_SHIFT 0
#define DMP_TC_WORD3_MESSAGE_TYPE_MASK  0x0000000Fu
#define DMP_TC_WORD3_PORT_SHIFT         4
#define DMP_TC_WORD3_PORT_MASK          0x00000070u
#define DMP_TC_WORD3_DIRECTION_SHIFT    7
#define DMP_TC_WORD3_DIRECTION_MASK     0x00000080u
#define DMP_TC_WORD3_VALID_SHIFT        31
#define DMP_TC_WORD3_VALID_MASK         0x80000000u
#define DMP_TC_DIRECTION_RX             0u
#define DMP_TC_DIRECTION_TX             1u

/* PTP messageType values of the event messages */
#define DMP_TC_MSG_SYNC                 0u
#define DMP_TC_MSG_DELAY_REQ            1u
#define DMP_TC_MSG_PDELAY_REQ           2u
#define DMP_TC_MSG_PDELAY_RESP          3u

/* Times in correctionField units, ns x 2^16 */
#define DMP_TC_FRACTION_BITS            16u

/* One capture record as read from the four words */
struct dmp_tc_record {
    uint64_t wire_time;
    uint16_t sequence_id;
    uint8_t domain;
    uint8_t host_tag;
    uint8_t message_type;
    uint8_t port;
    uint8_t direction;
    uint8_t valid;
};

/* Unpack the four capture words */
static inline struct dmp_tc_record dmp_tc_record_unpack(uint32_t word0, uint32_t word1,
                                                        uint32_t word2, uint32_t word3)
{
    struct dmp_tc_record record;

    record.wire_time = ((uint64_t)word1 << 32) | word0;
    record.sequence_id = (uint16_t)((word2 & DMP_TC_WORD2_SEQUENCE_ID_MASK) >> DMP_TC_WORD2_SEQUENCE_ID_SHIFT);
    record.domain = (uint8_t)((word2 & DMP_TC_WORD2_DOMAIN_MASK) >> DMP_TC_WORD2_DOMAIN_SHIFT);
    record.host_tag = (uint8_t)((word2 & DMP_TC_WORD2_HOST_TAG_MASK) >> DMP_TC_WORD2_HOST_TAG_SHIFT);
    record.message_type = (uint8_t)((word3 & DMP_TC_WORD3_MESSAGE_TYPE_MASK) >> DMP_TC_WORD3_MESSAGE_TYPE_SHIFT);
    record.port = (uint8_t)((word3 & DMP_TC_WORD3_PORT_MASK) >> DMP_TC_WORD3_PORT_SHIFT);
    record.direction = (uint8_t)((word3 & DMP_TC_WORD3_DIRECTION_MASK) >> DMP_TC_WORD3_DIRECTION_SHIFT);
    record.valid = (uint8_t)((word3 & DMP_TC_WORD3_VALID_MASK) >> DMP_TC_WORD3_VALID_SHIFT);
    return record;
}

/* Nanoseconds to correctionField units, for the latency and delay registers */
static inline uint32_t dmp_tc_ns_to_units(uint32_t ns)
{
    return ns << DMP_TC_FRACTION_BITS;
}

#endif
