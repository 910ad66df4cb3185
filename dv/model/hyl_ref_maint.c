/* Maintenance rules of the reference model: clean and flush transactions and the memory check */
#include "hyl_ref.h"

#include <stdlib.h>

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

/* The running operation. A walk by address counts the commits of every line
   of its range, since each line is selected exactly once. */
static struct {
    int running;
    int flush;
    int range;
    int by_address;
    long long first_line;
    long long last_line;
    int first_set;
    int last_set;
    int set_mask;
    unsigned char *commits;
} maint;

void hyl_ref_maint_reset(void)
{
    free(maint.commits);
    maint.commits = NULL;
    maint.running = 0;
}

int hyl_ref_maint_by_address(long long first_line, long long last_line, int set_w)
{
    return last_line - first_line < (1LL << (set_w + 4)) - 1;
}

void hyl_ref_maint_start(int flush, int range, long long first_line, long long last_line,
                         int first_set, int last_set, int set_w, long long cycle)
{
    char text[160];

    if (maint.running) {
        snprintf(text, sizeof text, "maintenance start at cycle %lld", cycle);
        hyl_ref_report(cycle, "no operation running", "an operation running", text);
    }
    hyl_ref_maint_reset();
    maint.running = 1;
    maint.flush = flush != 0;
    maint.range = range != 0;
    maint.first_line = first_line;
    maint.last_line = last_line;
    maint.first_set = first_set;
    maint.last_set = last_set;
    maint.set_mask = (1 << set_w) - 1;
    maint.by_address = maint.range && hyl_ref_maint_by_address(first_line, last_line, set_w);
    if (maint.by_address)
        maint.commits = (unsigned char *)calloc((size_t)(last_line - first_line + 1), 1);
}

/* One maintenance commit: of the operation's kind, and on a line that it selects */
int hyl_ref_maint_commit(int slice, long long line, int flush, long long cycle)
{
    char what[160];
    char seen[64];
    int set = (int)(line & maint.set_mask);

    snprintf(what, sizeof what, "slice %d maintenance commit of line 0x%llx", slice, line);
    if (!maint.running)
        return hyl_ref_report(cycle, "an operation running", "none", what);
    if (flush != maint.flush)
        return hyl_ref_report(cycle, maint.flush ? "flush" : "clean", flush ? "flush" : "clean",
                              what);
    if (maint.range && (line < maint.first_line || line > maint.last_line)) {
        snprintf(seen, sizeof seen, "0x%llx to 0x%llx", maint.first_line, maint.last_line);
        return hyl_ref_report(cycle, seen, "line outside the range", what);
    }
    if (!maint.range && (set < maint.first_set || set > maint.last_set)) {
        snprintf(seen, sizeof seen, "sets %d to %d", maint.first_set, maint.last_set);
        return hyl_ref_report(cycle, seen, "set outside them", what);
    }
    if (maint.by_address && maint.commits[line - maint.first_line]++)
        return hyl_ref_report(cycle, "one commit per line in a walk by address", "a second",
                              what);
    return 0;
}

/* At DONE: a walk by address has committed every line of its range */
int hyl_ref_maint_done(long long cycle)
{
    char what[160];
    long long line;
    long long missing = 0;
    long long first = -1;
    int rc = 0;

    if (!maint.running)
        return hyl_ref_report(cycle, "an operation running", "none", "maintenance DONE");
    if (maint.by_address) {
        for (line = maint.first_line; line <= maint.last_line; line++) {
            if (maint.commits[line - maint.first_line])
                continue;
            if (first < 0)
                first = line;
            missing++;
        }
        if (missing) {
            snprintf(what, sizeof what,
                     "walk by address of lines 0x%llx to 0x%llx: %lld lines without a commit, "
                     "the first 0x%llx",
                     maint.first_line, maint.last_line, missing, first);
            rc = hyl_ref_report(cycle, "a commit for every line", "lines without one", what);
        }
    }
    hyl_ref_maint_reset();
    return rc;
}
