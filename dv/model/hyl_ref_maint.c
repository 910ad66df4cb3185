/* Maintenance rules of the reference model: clean and flush transactions and the memory check */
#include "hyl_ref.h"

#define MAINT_CORES 8
#define MAINT_LINE_BYTES 64

static int bit_count(int value)
{
    int count = 0;
    for (; value; value &= value - 1)
        count++;
    return count;
}

static int lowest(int mask)
{
    int core;
    for (core = 0; core < MAINT_CORES; core++)
        if (mask & (1 << core))
            return core;
    return -1;
}

/* One clean or flush at its pass. A clean snoops only an exclusive owner,
   with SnpOnce, and leaves every copy in place with the LLC copy clean. A
   flush sends SnpInv to every core in the vector and removes the line from
   the LLC and the filter. Both give grant "none" and write the newest data
   to memory, which the testbench checks by reading the memory model. */
void hyl_ref_maint_predict(int flush, int presence, int excl, int llc, int snoop_op[],
                           int *presence_after, int *excl_after, int *llc_after)
{
    int core;

    for (core = 0; core < MAINT_CORES; core++)
        snoop_op[core] = HYL_SNP_NONE;

    if (flush) {
        for (core = 0; core < MAINT_CORES; core++)
            if (presence & (1 << core))
                snoop_op[core] = HYL_SNP_INV;
        *presence_after = 0;
        *excl_after = 0;
        *llc_after = HYL_LLC_ABSENT;
        return;
    }

    if (excl && bit_count(presence) == 1)
        snoop_op[lowest(presence)] = HYL_SNP_ONCE;
    *presence_after = presence;
    *excl_after = excl;
    *llc_after = (llc & HYL_LLC_ABSENT) |
                 ((llc & (HYL_LLC_CLEAN | HYL_LLC_DIRTY)) ? HYL_LLC_CLEAN : 0);
}

/* Memory contents of one line against the golden value, after a clean or flush */
int hyl_ref_memory_check(long long line, const svBitVecVal *data, long long cycle)
{
    unsigned char seen[MAINT_LINE_BYTES];
    int index;

    if (!data)
        return 1;
    for (index = 0; index < MAINT_LINE_BYTES; index++)
        seen[index] = (unsigned char)(data[index / 4] >> (8 * (index % 4)));
    return hyl_ref_golden_check(line, seen, "memory", cycle);
}
