/* Hauyne LLC transaction-level reference model, DPI-C entry points */
#ifndef HYL_REF_H
#define HYL_REF_H

#include <stdint.h>
#include <stdio.h>

/* Simulators put svdpi.h on the include path. A plain C build gets the one
   type we need from here. */
#if defined(__has_include)
#if __has_include(<svdpi.h>)
#include <svdpi.h>
#endif
#endif
#ifndef INCLUDED_SVDPI
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* Set-up */
void hyl_ref_init(int inclusive, int seed, int watchdog_cycles);

/* Slice hooks, from the bound commit monitor */
int hyl_ref_commit(int slice, int entry, long long line, int txn, int agent, int grant,
                   int presence, int excl, int llc_dirty, long long cycle);
int hyl_ref_alloc(int slice, int entry, long long cycle);
int hyl_ref_retire(int slice, int entry, long long cycle);
int hyl_ref_tick(long long cycle);

/* Core-port events */
int hyl_ref_request(int core, long long line, int opcode, int txid, long long cycle);
int hyl_ref_evict(int core, long long line, int urspop, long long cycle);
int hyl_ref_snoop(int core, int slice, int entry, long long line, int snpop, long long cycle);
int hyl_ref_snoop_resp(int core, int slice, int entry, int final_state, int data, int dirty,
                       long long cycle);
int hyl_ref_grant(int core, long long line, int txid, int grant, int err, long long cycle);
int hyl_ref_l2_state(int core, long long line, int mesif, long long cycle);

/* Golden memory */
void hyl_ref_store(int core, long long line, const svBitVecVal *data, long long cycle);
int hyl_ref_load_check(int core, long long line, const svBitVecVal *data, long long cycle);

/* I/O port: line writes as they are issued, their burst's B, line reads as their data arrives */
void hyl_ref_io_watch(void);
int hyl_ref_io_write(long long line, const svBitVecVal *data, long long strobe, long long tag,
                     long long cycle);
int hyl_ref_io_write_done(long long tag, long long cycle);
int hyl_ref_io_read_check(long long line, const svBitVecVal *data, long long lanes,
                          long long cycle);

/* End of test */
int hyl_ref_final(void);

/* Maintenance (hyl_ref_maint.c). The LLC copy is a set of the states it may
   be in, and snoop opcodes are those of the snoop flit. */
#define HYL_LLC_ABSENT 1
#define HYL_LLC_CLEAN 2
#define HYL_LLC_DIRTY 4
#define HYL_SNP_NONE (-1)
#define HYL_SNP_INV 2
#define HYL_SNP_ONCE 3
void hyl_ref_maint_predict(int flush, int presence, int excl, int llc, int snoop_op[],
                           int *presence_after, int *excl_after, int *llc_after);
int hyl_ref_memory_check(long long line, const svBitVecVal *data, long long cycle);

/* The operation that runs, from its accepted start to DONE. A range of fewer
   than 2^(set_w + 4) lines is walked by address, every line of it once. */
void hyl_ref_maint_start(int flush, int range, long long first_line, long long last_line,
                         int first_set, int last_set, int set_w, long long cycle);
int hyl_ref_maint_by_address(long long first_line, long long last_line, int set_w);
int hyl_ref_maint_commit(int slice, long long line, int flush, long long cycle);
int hyl_ref_maint_done(long long cycle);
void hyl_ref_maint_reset(void);
int hyl_ref_report(long long cycle, const char *expected, const char *seen, const char *what);
int hyl_ref_golden_check(long long line, const unsigned char seen[], const char *where,
                         long long cycle);

/* Unit-test helpers, not imported by the testbench */
int hyl_ref_error_count(void);
void hyl_ref_set_log(FILE *log);
int hyl_ref_slice_of(long long line);

#ifdef __cplusplus
}
#endif

#endif
