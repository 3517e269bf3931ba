/* HSR register header check */

#include <stdio.h>

#include "dmp_hsr_regs.h"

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
    static const struct {
        uint64_t sa;
        uint16_t seq;
        uint32_t bucket;
    } keys[] = {
        {0x001122334455ull, 0x1234, 0x340},
        {0x0A0B0C0D0E0Full, 0xFFFF, 0x392},
        {0xFFFFFFFFFFFFull, 0x0400, 0x241},
        {0x021000000001ull, 0x03FF, 0x290},
        {0x000000000000ull, 0x0000, 0x000},
    };
    unsigned index;
    unsigned failed_round_trips = 0;
    uint32_t seq;

    /* Check the bucket examples */
    printf("checking bucket examples\n");
    for (index = 0; index < sizeof keys / sizeof keys[0]; index++) {
        char what[64];
        snprintf(what, sizeof what, "bucket SA 0x%012llx SeqNr 0x%04x",
                 (unsigned long long)keys[index].sa, keys[index].seq);
        expect(what, dmp_hsr_bucket(keys[index].sa, keys[index].seq), keys[index].bucket);
    }

    /* Rebuild every SeqNr of one source from its bucket and tag */
    printf("checking SeqNr rebuild over all 65536 SeqNr values\n");
    for (seq = 0; seq <= 0xFFFFu; seq++) {
        uint64_t sa = 0x0A0B0C0D0E0Full;
        uint64_t tag = dmp_hsr_tag(sa, (uint16_t)seq);
        uint32_t bucket = dmp_hsr_bucket(sa, (uint16_t)seq);
        uint32_t rebuilt = (uint32_t)((tag & 0x3Fu) << 10) | dmp_hsr_seq_low(bucket, tag);
        if (rebuilt != seq) {
            failed_round_trips++;
        }
    }
    expect("SeqNr values not rebuilt", failed_round_trips, 0);

    /* Check the tag split of TABLE_DATA */
    printf("checking the TABLE_DATA tag split\n");
    expect("tag of SA 0x001122334455 SeqNr 0x2C00", dmp_hsr_tag(0x001122334455ull, 0x2C00),
           0x4488CD1154Bull);
    expect("tag from words, reserved bits set", dmp_hsr_table_tag(0x8CD1154Bu, 0xFFC00448u),
           0x4488CD1154Bull);

    /* Check the register map ends and reset values */
    printf("checking offsets and reset values\n");
    expect("last TABLE_DATA word", DMP_HSR_REG_TABLE_DATA(DMP_HSR_NUM_WAYS - 1) + DMP_HSR_TABLE_AGE,
           0x08C);
    expect("last counter", DMP_HSR_REG_COUNTER(DMP_HSR_CNT_OVERRUN_I), 0x158);
    expect("counter count", DMP_HSR_CNT_OVERRUN_I + 1, DMP_HSR_NUM_COUNTERS);
    expect("CTRL reset has CUT_THROUGH only", DMP_HSR_CTRL_RESET, DMP_HSR_CTRL_CUT_THROUGH_MASK);
    expect("FORGET_TIME reset in 400 ms units",
           (DMP_HSR_FORGET_TIME_RESET * DMP_HSR_AGE_UNIT_CYCLES + 40000u) / 80000u, 400);
    expect("FORGET_TIME reset fits the field",
           DMP_HSR_FORGET_TIME_RESET & ~DMP_HSR_FORGET_TIME_MASK, 0);

    printf("%d passed, %d failed\n", passes, failures);
    return failures ? 1 : 0;
}
