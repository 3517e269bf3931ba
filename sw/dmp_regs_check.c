/* Register header check */

#include <stdio.h>

#include "dmp_regs.h"

static int passes;
static int failures;

static void expect(const char *what, unsigned long seen, unsigned long expected)
{
    if (seen != expected) {
        printf("FAIL %s: 0x%lx, expected 0x%lx\n", what, seen, expected);
        failures++;
    } else {
        printf("ok   %s: 0x%lx\n", what, seen);
        passes++;
    }
}

int main(void)
{
    uint32_t action[2] = {0, 0};
    unsigned reason;

    /* Check the hash examples */
    printf("checking hash examples\n");
    expect("hash0 01-0C-CD-01-00-01 vid 0 appid 0x0001",
           dmp_hash0(0x010CCD010001ull, 0, 0x0001), 0x161);
    expect("hash1 01-0C-CD-01-00-01 vid 0 appid 0x0001",
           dmp_hash1(0x010CCD010001ull, 0, 0x0001), 0x002);
    expect("hash0 01-0C-CD-01-01-FF vid 100 appid 0x3FFF",
           dmp_hash0(0x010CCD0101FFull, 100, 0x3FFF), 0x1A5);
    expect("hash1 01-0C-CD-01-01-FF vid 100 appid 0x3FFF",
           dmp_hash1(0x010CCD0101FFull, 100, 0x3FFF), 0x053);

    /* Rebuild the action reset values from the reason codes */
    printf("checking action reset values\n");
    for (reason = 0; reason < DMP_NUM_REASONS; reason++) {
        uint32_t code = reason >= DMP_REASON_MAC_ERROR ? DMP_ACTION_DROP : DMP_ACTION_FORWARD;
        action[DMP_ACTION_REG(reason) == DMP_REG_ACTION_1] |= code << DMP_ACTION_SHIFT(reason);
    }
    expect("ACTION_0 reset", action[0], DMP_ACTION_0_RESET);
    expect("ACTION_1 reset", action[1], DMP_ACTION_1_RESET);

    /* Check the counter array ends */
    printf("checking counter offsets\n");
    expect("last REASON_COUNT", DMP_REG_REASON_COUNT(DMP_REASON_TRUNCATED), 0x244);
    expect("last PORT_VERDICT_COUNT", DMP_REG_PORT_VERDICT_COUNT(DMP_NUM_PORTS - 1), 0x29C);
    expect("last PORT_OVERRUN_COUNT", DMP_REG_PORT_OVERRUN_COUNT(DMP_NUM_PORTS - 1), 0x2BC);
    expect("QUEUE_AGE_LIMIT reset in ns", DMP_QUEUE_AGE_LIMIT_RESET, 1000000);

    printf("%d passed, %d failed\n", passes, failures);
    return failures ? 1 : 0;
}
