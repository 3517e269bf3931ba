/* Transparent-clock register header check */

#include <stdio.h>

#include "dmp_tc_regs.h"

/* Check the layout at compile time */
_Static_assert(DMP_TC_REG_CAPTURE_WORD3 == 0x04Cu, "CAPTURE_WORD3 offset");
_Static_assert(DMP_TC_REG_PORT(7, DMP_TC_PORT_CNT_DAMAGED) == 0x2E0u, "last port counter offset");
_Static_assert(DMP_TC_INT_ALL_MASK == (DMP_TC_INT_CAPTURE_LEVEL_MASK | DMP_TC_INT_CAPTURE_DROP_MASK
                                      | DMP_TC_INT_SATURATED_MASK | DMP_TC_INT_TOD_STEP_MASK
                                      | DMP_TC_INT_RESET_DROP_MASK | DMP_TC_INT_DAMAGED_MASK),
               "interrupt bits");

static int passes;
static int failures;

static void expect(const char *what, unsigned long long seen, unsigned long long expected)
{
    if (seen != expected) {
        printf("FAIL %s: 0x%llx, expected 0x%llx\n", what, seen, expected);
        failures++;
    } else {
        printf("ok   %s: 0x%llx\n", what, seen);
        passes++;
    }
}

int main(void)
{
    struct dmp_tc_record record;

    /* Check offsets */
    printf("checking offsets\n");
    expect("COMMAND", DMP_TC_REG_COMMAND, 0x038);
    expect("port 0 RX_LATENCY", DMP_TC_REG_PORT(0, DMP_TC_PORT_RX_LATENCY), 0x100);
    expect("port 3 LINK_DELAY", DMP_TC_REG_PORT(3, DMP_TC_PORT_LINK_DELAY), 0x1C8);
    expect("port 7 CNT_CORRECTED", DMP_TC_REG_PORT(7, DMP_TC_PORT_CNT_CORRECTED), 0x2D0);
    expect("end of the port blocks", DMP_TC_REG_PORT(DMP_TC_NUM_PORTS, 0), 0x300);

    /* Check field positions against their shifts */
    printf("checking field positions\n");
    expect("CTRL.FCS_PRESENT", DMP_TC_CTRL_FCS_PRESENT_MASK, 1u << DMP_TC_CTRL_FCS_PRESENT_SHIFT);
    expect("DOMAIN.FILTER", DMP_TC_DOMAIN_FILTER_MASK, 1u << DMP_TC_DOMAIN_FILTER_SHIFT);
    expect("INT_STATUS.DAMAGED", DMP_TC_INT_DAMAGED_MASK, 1u << DMP_TC_INT_DAMAGED_SHIFT);
    expect("CAPTURE_WORD3.VALID", DMP_TC_WORD3_VALID_MASK, 1u << DMP_TC_WORD3_VALID_SHIFT);
    expect("CAPTURE_WORD3.PORT", DMP_TC_WORD3_PORT_MASK, 7u << DMP_TC_WORD3_PORT_SHIFT);
    expect("COMMAND.CAPTURE_POP", DMP_TC_COMMAND_CAPTURE_POP_MASK,
           1u << DMP_TC_COMMAND_CAPTURE_POP_SHIFT);

    /* Check reset values */
    printf("checking reset values\n");
    expect("CTRL reset has FCS_PRESENT only", DMP_TC_CTRL_RESET, DMP_TC_CTRL_FCS_PRESENT_MASK);
    expect("MAX_RESIDENCE reset fits the field",
           DMP_TC_MAX_RESIDENCE_RESET & ~DMP_TC_MAX_RESIDENCE_MASK, 0);
    expect("RX_CAPTURE_MASK reset is Pdelay_Req and Pdelay_Resp", DMP_TC_RX_CAPTURE_MASK_RESET,
           (1u << DMP_TC_MSG_PDELAY_REQ) | (1u << DMP_TC_MSG_PDELAY_RESP));
    expect("CAPTURE_LEVEL holds the depth", DMP_TC_CAPTURE_DEPTH & ~DMP_TC_CAPTURE_LEVEL_MASK, 0);

    /* Unpack one transmit record */
    printf("checking the record unpacking\n");
    record = dmp_tc_record_unpack(0x89ABCDEFu, 0x01234567u, 0x5A2B1234u, 0x800000D3u);
    expect("wire_time", record.wire_time, 0x0123456789ABCDEFull);
    expect("sequence_id", record.sequence_id, 0x1234);
    expect("domain", record.domain, 0x2B);
    expect("host_tag", record.host_tag, 0x5A);
    expect("message_type", record.message_type, DMP_TC_MSG_PDELAY_RESP);
    expect("port", record.port, 5);
    expect("direction", record.direction, DMP_TC_DIRECTION_TX);
    expect("valid", record.valid, 1);

    printf("%d passed, %d failed\n", passes, failures);
    return failures ? 1 : 0;
}
