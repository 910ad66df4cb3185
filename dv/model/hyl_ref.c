/* Hauyne LLC transaction-level home and golden memory */
#include "hyl_ref.h"

#include <stdarg.h>
#include <stdlib.h>
#include <string.h>

/* Geometry */
#define NUM_CORES 8
#define NUM_SLICES 8
#define NUM_ENTRIES 32
#define NUM_SLOTS 40
#define NUM_TXIDS 64
#define MAX_SNOOPS 16
#define LINE_BYTES 64
#define LINE_WORDS 16
#define LINE_LIMIT (1LL << 42)
#define IO_AGENT 8
#define ALL_CORES 0xff
#define IO_WRITES 1024
#define IO_READS 256
#define IO_BURSTS 512

/* L2 states */
#define STATE_I 0
#define STATE_S 1
#define STATE_E 2
#define STATE_M 3
#define STATE_F 4

/* Grants */
#define GRANT_F 0
#define GRANT_E 1
#define GRANT_M 2
#define GRANT_NONE 3

/* Transactions */
#define TXN_READ_SHARED 0
#define TXN_READ_UNIQUE 1
#define TXN_UPGRADE 2
#define TXN_IO_READ 4
#define TXN_IO_WRITE_PART 5
#define TXN_IO_WRITE_FULL 6
#define TXN_WRITE_BACK 8
#define TXN_EVICT_CLEAN 9
#define TXN_MAINT_CLEAN 12
#define TXN_MAINT_FLUSH 13
#define MAINT_AGENT 9

/* Snoops and their responses */
#define SNP_NONE (-1)
#define SNP_SHARED 0
#define SNP_UNIQUE 1
#define SNP_INV 2
#define SNP_ONCE 3
#define FINAL_I 0
#define FINAL_S 1
#define FINAL_KEEP 2

/* Upstream response opcodes */
#define URSP_WRITE_BACK 0
#define URSP_EVICT_CLEAN 1

/* The LLC copy is tracked as the set of states it may be in, because an LLC
   eviction of a line that no core holds is not visible to the model. */
#define LLC_ABSENT HYL_LLC_ABSENT
#define LLC_CLEAN HYL_LLC_CLEAN
#define LLC_DIRTY HYL_LLC_DIRTY
#define LLC_ANY 7

struct line_state {
    long long line;
    int presence;
    int excl;
    int forwarders;
    int llc;
    long long last_arrival;
    int l2[NUM_CORES];
    unsigned char golden[LINE_BYTES];
    unsigned char known[LINE_BYTES];
    int golden_core;
    long long golden_cycle;
};

struct snoop_record {
    int core;
    long long line;
    int op;
    int answered;
    int final_state;
    int data;
    int dirty;
};

/* A copy of the golden value at one point of the line's coherence order */
struct snapshot {
    unsigned char bytes[LINE_BYTES];
    unsigned char known[LINE_BYTES];
    int core;
    long long cycle;
};

struct slot_state {
    int busy;
    int committed;
    int overdue;
    long long alloc_cycle;
    int snoop_count;
    struct snoop_record snoops[MAX_SNOOPS];
    int once_taken;
    struct snapshot once;
};

/* Line write of the I/O port, waiting for its commit */
struct io_write {
    int valid;
    long long line;
    long long order;
    long long tag;
    unsigned char bytes[LINE_BYTES];
    unsigned long long strobe;
    long long cycle;
};

/* Write burst of the I/O port, from its first line write to its B */
struct io_burst {
    int valid;
    long long tag;
    int open;
    int cancelled;
    long long cycle;
};

/* Line read of the I/O port, committed and waiting for its R beats */
struct io_read {
    int valid;
    long long line;
    long long order;
    struct snapshot value;
};

struct request_state {
    int valid;
    int committed;
    long long line;
    int opcode;
    int grant;
    long long cycle;
};

struct eviction_state {
    int valid;
    long long line;
    int op;
    long long cycle;
};

struct commit_event {
    int slice;
    int entry;
    long long line;
    int txn;
    int agent;
    int grant;
    int presence;
    int excl;
    int llc_dirty;
    long long cycle;
};

/* Own snoops of one entry on one line, one per core at most */
struct snoop_view {
    int mask;
    int op[NUM_CORES];
    int final_state[NUM_CORES];
    int data_mask;
    int dirty_mask;
    int unanswered;
    int duplicates;
};

struct outcome {
    int snoop_op[NUM_CORES];
    int snoops_free;
    int grant;
    int grant_free;
    int err_allowed;
    int presence;
    int presence_subset;
    int excl;
    int excl_known;
    int forwarders;
    int llc;
    int golden_lost;
};

struct model_state {
    int initialized;
    int inclusive;
    int seed;
    long long watchdog;
    long long now;
    int errors;
    int log_set;
    FILE *log;

    struct line_state **table;
    size_t table_size;
    size_t line_count;

    struct slot_state slots[NUM_SLICES][NUM_SLOTS];
    struct request_state requests[NUM_CORES][NUM_TXIDS];
    struct eviction_state evictions[NUM_CORES][NUM_SLICES];
    struct io_write io_writes[IO_WRITES];
    struct io_read io_reads[IO_READS];
    struct io_burst io_bursts[IO_BURSTS];
    long long io_order;
    int io_watched;

    long commits;
    long snoops;
    long grants;
    long loads;
    long stores;
    long retires;
    long io_line_writes;
    long io_line_cancels;
    long io_line_reads;
    long long longest_life;
};

static struct model_state model;

/* Reporting */
static FILE *log_file(void)
{
    return model.log_set ? model.log : stdout;
}

static const char *text(const char *format, ...)
{
    static char buffers[8][192];
    static int next;
    char *buffer = buffers[next];
    va_list args;

    next = (next + 1) % 8;
    va_start(args, format);
    vsnprintf(buffer, sizeof buffers[0], format, args);
    va_end(args);
    return buffer;
}

static int ref_error(long long cycle, const char *expected, const char *seen, const char *what, ...)
{
    char description[256];
    FILE *out = log_file();
    va_list args;

    va_start(args, what);
    vsnprintf(description, sizeof description, what, args);
    va_end(args);
    model.errors++;
    if (out) {
        fprintf(out, "REF-ERROR cycle=%lld %s expected=%s seen=%s\n", cycle, description, expected,
                seen);
        fflush(out);
    }
    return 1;
}

/* Errors found by the maintenance rules in hyl_ref_maint.c */
int hyl_ref_report(long long cycle, const char *expected, const char *seen, const char *what)
{
    return ref_error(cycle, expected, seen, "%s", what);
}

static const char *grant_name(int grant)
{
    static const char *const names[4] = {"F", "E", "M", "none"};
    return (grant >= 0 && grant < 4) ? names[grant] : "?";
}

static const char *state_name(int state)
{
    static const char *const names[5] = {"I", "S", "E", "M", "F"};
    return (state >= 0 && state < 5) ? names[state] : "?";
}

static const char *snoop_name(int op)
{
    static const char *const names[4] = {"SnpShared", "SnpUnique", "SnpInv", "SnpOnce"};
    return (op >= 0 && op < 4) ? names[op] : "?";
}

static const char *txn_name(int txn)
{
    switch (txn) {
    case TXN_READ_SHARED: return "ReadShared";
    case TXN_READ_UNIQUE: return "ReadUnique";
    case TXN_UPGRADE: return "Upgrade";
    case TXN_IO_READ: return "IoRead";
    case TXN_IO_WRITE_PART: return "IoWritePartial";
    case TXN_IO_WRITE_FULL: return "IoWriteFull";
    case TXN_WRITE_BACK: return "WriteBack";
    case TXN_EVICT_CLEAN: return "EvictClean";
    case TXN_MAINT_CLEAN: return "MaintClean";
    case TXN_MAINT_FLUSH: return "MaintFlush";
    default: return "unknown";
    }
}

static const char *llc_name(int llc)
{
    static const char *const names[8] = {"{}",          "{absent}",        "{clean}",
                                         "{absent,clean}", "{dirty}",      "{absent,dirty}",
                                         "{clean,dirty}", "{absent,clean,dirty}"};
    return names[llc & LLC_ANY];
}

static const char *snoop_set(const int op[NUM_CORES])
{
    static char buffers[4][160];
    static int next;
    char *buffer = buffers[next];
    size_t used = 0;
    int core;

    next = (next + 1) % 4;
    buffer[used++] = '{';
    for (core = 0; core < NUM_CORES; core++) {
        if (op[core] == SNP_NONE)
            continue;
        used += (size_t)snprintf(buffer + used, sizeof buffers[0] - used, "%s%d:%s",
                                 used > 1 ? "," : "", core, snoop_name(op[core]));
    }
    snprintf(buffer + used, sizeof buffers[0] - used, "}");
    return buffer;
}

/* Bits */
static int popcount(int value)
{
    int count = 0;
    while (value) {
        value &= value - 1;
        count++;
    }
    return count;
}

static int lowest_core(int mask)
{
    int core;
    for (core = 0; core < NUM_CORES; core++)
        if (mask & (1 << core))
            return core;
    return -1;
}

static int parity(unsigned long long value)
{
    value ^= value >> 32;
    value ^= value >> 16;
    value ^= value >> 8;
    value ^= value >> 4;
    value ^= value >> 2;
    value ^= value >> 1;
    return (int)(value & 1);
}

int hyl_ref_slice_of(long long line)
{
    const unsigned long long fold = 0x9249249249ULL;
    unsigned long long address = (unsigned long long)line;
    return parity(address & fold) | parity(address & (fold << 1)) << 1 |
           parity(address & (fold << 2)) << 2;
}

/* Line table, open addressing over pointers so that line records never move */
static size_t line_hash(long long line, size_t size)
{
    unsigned long long key = (unsigned long long)line * 0x9e3779b97f4a7c15ULL;
    return (size_t)(key >> 20) & (size - 1);
}

static void table_free(void)
{
    size_t index;
    for (index = 0; index < model.table_size; index++)
        free(model.table[index]);
    free(model.table);
    model.table = NULL;
    model.table_size = 0;
    model.line_count = 0;
}

static void table_grow(void)
{
    size_t new_size = model.table_size ? model.table_size * 2 : 4096;
    struct line_state **new_table =
        (struct line_state **)calloc(new_size, sizeof(struct line_state *));
    size_t index;

    if (!new_table) {
        fprintf(stderr, "hyl_ref: out of memory\n");
        exit(2);
    }
    for (index = 0; index < model.table_size; index++) {
        struct line_state *state = model.table[index];
        size_t slot;
        if (!state)
            continue;
        slot = line_hash(state->line, new_size);
        while (new_table[slot])
            slot = (slot + 1) & (new_size - 1);
        new_table[slot] = state;
    }
    free(model.table);
    model.table = new_table;
    model.table_size = new_size;
}

static struct line_state *line_get(long long line)
{
    struct line_state *state;
    size_t slot;

    if (2 * (model.line_count + 1) > model.table_size)
        table_grow();
    slot = line_hash(line, model.table_size);
    while (model.table[slot]) {
        if (model.table[slot]->line == line)
            return model.table[slot];
        slot = (slot + 1) & (model.table_size - 1);
    }

    /* After reset every tag and filter row is empty */
    state = (struct line_state *)calloc(1, sizeof *state);
    if (!state) {
        fprintf(stderr, "hyl_ref: out of memory\n");
        exit(2);
    }
    state->line = line;
    state->forwarders = ALL_CORES;
    state->llc = LLC_ABSENT;
    state->last_arrival = -1;
    model.table[slot] = state;
    model.line_count++;
    return state;
}

/* Argument checks */
static int not_ready(long long cycle)
{
    if (cycle > model.now)
        model.now = cycle;
    if (model.initialized)
        return 0;
    ref_error(cycle, "hyl_ref_init", "none", "model called before set-up");
    return 1;
}

static int bad_core(int core)
{
    return core < 0 || core >= NUM_CORES;
}

static int bad_slice(int slice)
{
    return slice < 0 || slice >= NUM_SLICES;
}

static int bad_line(long long line)
{
    return line < 0 || line >= LINE_LIMIT;
}

static void unpack_line(const svBitVecVal *data, unsigned char bytes[LINE_BYTES])
{
    int index;
    for (index = 0; index < LINE_BYTES; index++)
        bytes[index] = (unsigned char)(data[index / 4] >> (8 * (index % 4)));
}

/* Set-up and statistics */
void hyl_ref_set_log(FILE *log)
{
    model.log = log;
    model.log_set = 1;
}

int hyl_ref_error_count(void)
{
    return model.errors;
}

/* A second call, made by the testbench after a reset, drops every line,
   entry and golden value, because the reset loses the LLC's dirty lines and
   the L2 contents. Errors and statistics are kept. */
void hyl_ref_init(int inclusive, int seed, int watchdog_cycles)
{
    FILE *out = log_file();

    table_free();
    memset(model.slots, 0, sizeof model.slots);
    memset(model.requests, 0, sizeof model.requests);
    memset(model.evictions, 0, sizeof model.evictions);
    memset(model.io_writes, 0, sizeof model.io_writes);
    memset(model.io_reads, 0, sizeof model.io_reads);
    memset(model.io_bursts, 0, sizeof model.io_bursts);
    model.io_watched = 0;
    model.inclusive = inclusive != 0;
    model.seed = seed;
    model.watchdog = watchdog_cycles;
    model.initialized = 1;
    hyl_ref_maint_reset();
    if (out) {
        fprintf(out, "REF-INFO %s build, seed %d, retirement bound %d cycles\n",
                model.inclusive ? "inclusive" : "non-inclusive", seed, watchdog_cycles);
        fflush(out);
    }
    if (watchdog_cycles <= 0)
        ref_error(model.now, "positive", text("%d", watchdog_cycles), "retirement bound");
}

/* Snoops recorded by an entry */
static void build_view(const struct slot_state *slot, long long line, struct snoop_view *view)
{
    int index;

    memset(view, 0, sizeof *view);
    for (index = 0; index < NUM_CORES; index++)
        view->op[index] = SNP_NONE;
    for (index = 0; index < slot->snoop_count; index++) {
        const struct snoop_record *snoop = &slot->snoops[index];
        int bit = 1 << snoop->core;
        if (snoop->line != line)
            continue;
        if (view->mask & bit)
            view->duplicates |= bit;
        view->mask |= bit;
        view->op[snoop->core] = snoop->op;
        if (!snoop->answered) {
            view->unanswered |= bit;
            continue;
        }
        view->final_state[snoop->core] = snoop->final_state;
        if (snoop->data)
            view->data_mask |= bit;
        if (snoop->data && snoop->dirty)
            view->dirty_mask |= bit;
    }
}

static void drop_snoops(struct slot_state *slot, long long line)
{
    int kept = 0;
    int index;
    for (index = 0; index < slot->snoop_count; index++)
        if (slot->snoops[index].line != line)
            slot->snoops[kept++] = slot->snoops[index];
    slot->snoop_count = kept;
}

static int check_holders(const struct line_state *state, long long cycle, const char *when)
{
    int holders = 0;
    int core;

    for (core = 0; core < NUM_CORES; core++)
        if (state->l2[core] != STATE_I)
            holders |= 1 << core;
    if (holders & ~state->presence)
        return ref_error(cycle, text("0x%02x", holders | state->presence),
                         text("0x%02x", state->presence),
                         "line 0x%llx presence %s misses a holder", state->line, when);
    return 0;
}

/* LLC copy after an action, applied to each state the copy may be in */
static int llc_fallback(int llc)
{
    return (llc & LLC_DIRTY) | ((llc & (LLC_ABSENT | LLC_CLEAN)) ? LLC_CLEAN : 0);
}

static int llc_untouched(int llc)
{
    return llc | ((llc & LLC_ABSENT) ? LLC_CLEAN : 0);
}

static int llc_write_dirty(int llc)
{
    if (model.inclusive)
        return LLC_DIRTY;
    return (llc & LLC_ABSENT) | ((llc & (LLC_CLEAN | LLC_DIRTY)) ? LLC_DIRTY : 0);
}

/* Back-invalidation of a victim line by one entry */
static int back_invalidate(int slice, int entry, long long victim, long long cycle)
{
    struct slot_state *slot = &model.slots[slice][entry];
    struct line_state *state = line_get(victim);
    struct snoop_view view;
    int expected[NUM_CORES];
    int rc = 0;
    int core;
    int ops_ok = 1;

    build_view(slot, victim, &view);
    for (core = 0; core < NUM_CORES; core++) {
        expected[core] = (state->presence & (1 << core)) ? SNP_INV : SNP_NONE;
        if (view.op[core] != expected[core])
            ops_ok = 0;
    }
    if (!ops_ok)
        rc |= ref_error(cycle, snoop_set(expected), snoop_set(view.op),
                        "slice %d entry %d back-invalidation of line 0x%llx snoops", slice, entry,
                        victim);
    if (view.duplicates)
        rc |= ref_error(cycle, "one", text("0x%02x", view.duplicates),
                        "slice %d entry %d back-invalidation of line 0x%llx snoops per core",
                        slice, entry, victim);
    if (view.unanswered)
        rc |= ref_error(cycle, "0x00", text("0x%02x", view.unanswered),
                        "slice %d entry %d line 0x%llx victim filled before snoop responses",
                        slice, entry, victim);

    /* The victim way or filter entry is gone */
    state->presence = 0;
    state->excl = 0;
    if (model.inclusive) {
        state->llc = LLC_ABSENT;
    } else {
        state->llc |= LLC_ABSENT;
        if (view.dirty_mask)
            state->llc = llc_write_dirty(state->llc);
    }
    drop_snoops(slot, victim);
    rc |= check_holders(state, cycle, "after back-invalidation");
    return rc;
}

/* Victims that other entries of the slice back-invalidated must be settled
   before their line is served again. */
static int settle_victim(int slice, int entry, long long line, long long cycle)
{
    int rc = 0;
    int other;

    for (other = 0; other < NUM_ENTRIES; other++) {
        const struct slot_state *slot = &model.slots[slice][other];
        int index;
        if (other == entry)
            continue;
        for (index = 0; index < slot->snoop_count; index++) {
            if (slot->snoops[index].line == line) {
                rc |= back_invalidate(slice, other, line, cycle);
                break;
            }
        }
    }
    return rc;
}

static int settle_own_victims(int slice, int entry, long long line, long long cycle)
{
    struct slot_state *slot = &model.slots[slice][entry];
    int rc = 0;
    int index = 0;

    while (index < slot->snoop_count) {
        if (slot->snoops[index].line == line) {
            index++;
            continue;
        }
        rc |= back_invalidate(slice, entry, slot->snoops[index].line, cycle);
        index = 0;
    }
    return rc;
}

/* Golden values seen by the I/O port */
static void take_snapshot(const struct line_state *state, struct snapshot *copy, long long cycle)
{
    memcpy(copy->bytes, state->golden, LINE_BYTES);
    memcpy(copy->known, state->known, LINE_BYTES);
    copy->core = state->golden_core;
    copy->cycle = cycle;
}

/* Bytes 8w to 8w+7 as one little-endian word, for error lines */
static unsigned long long word_of(const unsigned char *bytes, int word)
{
    unsigned long long value = 0;
    int byte;
    for (byte = 7; byte >= 0; byte--)
        value = value << 8 | bytes[8 * word + byte];
    return value;
}

/* The IoRead's value is the line at its SnpOnce answer when the entry sent
   one, because the owner may store again before the commit, and the line at
   the commit otherwise. */
static int io_read_commit(const struct slot_state *slot, const struct line_state *state,
                          long long cycle)
{
    int index;

    if (!model.io_watched)
        return 0;
    for (index = 0; index < IO_READS; index++) {
        struct io_read *read = &model.io_reads[index];
        if (read->valid)
            continue;
        read->valid = 1;
        read->line = state->line;
        read->order = model.io_order++;
        if (slot->once_taken)
            read->value = slot->once;
        else
            take_snapshot(state, &read->value, cycle);
        return 0;
    }
    return ref_error(cycle, text("at most %d", IO_READS), "more",
                     "IoRead line 0x%llx committed line reads awaiting their data", state->line);
}

static struct io_burst *io_burst_of(long long tag)
{
    int index;
    for (index = 0; index < IO_BURSTS; index++)
        if (model.io_bursts[index].valid && model.io_bursts[index].tag == tag)
            return &model.io_bursts[index];
    return NULL;
}

/* The oldest registered write of the line is the one committed or cancelled.
   Writes of one line that are open together come from one AXI ID, so the
   oldest is the one the bridge acquires first. A committed write replaces
   the strobed bytes of the golden line, and a cancelled one leaves it as it
   was, together with any dirty data that its SnpInv collected. */
static int io_write_commit(const struct commit_event *event, struct line_state *state)
{
    struct io_write *oldest = NULL;
    struct io_burst *burst;
    int cancelled = event->grant == GRANT_NONE;
    int full;
    int index;

    if (!model.io_watched) {
        if (!cancelled) {
            memset(state->known, 0, LINE_BYTES);
            state->golden_core = -1;
        }
        return 0;
    }
    for (index = 0; index < IO_WRITES; index++) {
        struct io_write *write = &model.io_writes[index];
        if (write->valid && write->line == event->line && (!oldest || write->order < oldest->order))
            oldest = write;
    }
    if (!oldest) {
        if (!cancelled) {
            memset(state->known, 0, LINE_BYTES);
            state->golden_core = -1;
        }
        return ref_error(event->cycle, "I/O write of the line open", "none",
                         "slice %d entry %d line 0x%llx %s commit", event->slice, event->entry,
                         event->line, txn_name(event->txn));
    }
    oldest->valid = 0;
    burst = io_burst_of(oldest->tag);
    if (burst) {
        burst->open--;
        burst->cancelled += cancelled;
    }
    if (cancelled) {
        model.io_line_cancels++;
    } else {
        model.io_line_writes++;
        for (index = 0; index < LINE_BYTES; index++) {
            if (oldest->strobe >> index & 1) {
                state->golden[index] = oldest->bytes[index];
                state->known[index] = 1;
            }
        }
        state->golden_core = IO_AGENT;
        state->golden_cycle = event->cycle;
    }
    full = oldest->strobe == ~0ULL;
    if (full != (event->txn == TXN_IO_WRITE_FULL))
        return ref_error(event->cycle, txn_name(full ? TXN_IO_WRITE_FULL : TXN_IO_WRITE_PART),
                         txn_name(event->txn), "slice %d entry %d line 0x%llx strobe 0x%016llx type",
                         event->slice, event->entry, event->line, oldest->strobe);
    return 0;
}

/* Transaction table */
static void take_data(struct outcome *out, int data, int dirty)
{
    if (!data) {
        out->llc = llc_fallback(out->llc);
        out->err_allowed = 1;
    } else if (dirty) {
        out->llc = llc_write_dirty(out->llc);
    } else {
        out->llc = llc_untouched(out->llc);
    }
}

static void predict_read_shared(const struct line_state *state, const struct snoop_view *view,
                                int requester, int others, struct outcome *out)
{
    int requester_bit = 1 << requester;

    if (others == 0) {
        out->grant = GRANT_E;
        out->presence = requester_bit;
        out->excl = 1;
        take_data(out, 0, 0);
        return;
    }

    if (state->excl && popcount(others) == 1) {
        int owner = lowest_core(others);
        int answered = view->op[owner] != SNP_NONE && !(view->unanswered & others);
        int final_state = answered ? view->final_state[owner] : FINAL_I;

        out->snoop_op[owner] = SNP_SHARED;
        if (final_state == FINAL_I) {
            out->grant = GRANT_E;
            out->presence = requester_bit;
            out->excl = 1;
        } else {
            out->grant = GRANT_F;
            out->presence = others | requester_bit;
            out->excl = 0;
            out->forwarders = requester_bit;
        }
        take_data(out, (view->data_mask & others) != 0, (view->dirty_mask & others) != 0);
        return;
    }

    /* Sharers: the forwarder is snooped only while its bit is set */
    {
        int inside = state->forwarders & others;
        int outside = state->forwarders & ~others;
        int forwarder = -1;

        if (popcount(view->mask) == 1 && (view->mask & inside))
            forwarder = lowest_core(view->mask);
        else if (!outside && inside)
            forwarder = lowest_core(inside);
        out->grant = GRANT_F;
        out->presence = others | requester_bit;
        out->excl = 0;
        out->forwarders = requester_bit;
        if (forwarder >= 0) {
            int bit = 1 << forwarder;
            out->snoop_op[forwarder] = SNP_SHARED;
            take_data(out, (view->data_mask & bit) != 0, (view->dirty_mask & bit) != 0);
        } else {
            take_data(out, 0, 0);
        }
    }
}

static void predict_read_unique(const struct line_state *state, const struct snoop_view *view,
                                int requester, int others, struct outcome *out)
{
    int unique = -1;
    int core;

    out->presence = 1 << requester;
    out->excl = 1;
    if (others == 0) {
        out->grant = GRANT_E;
        take_data(out, 0, 0);
        return;
    }

    if (state->excl && popcount(others) == 1) {
        unique = lowest_core(others);
    } else {
        int inside = state->forwarders & others;
        int outside = state->forwarders & ~others;
        int seen_unique = -1;
        int count = 0;

        for (core = 0; core < NUM_CORES; core++) {
            if (view->op[core] == SNP_UNIQUE) {
                seen_unique = core;
                count++;
            }
        }
        if (count == 1 && (inside & (1 << seen_unique)))
            unique = seen_unique;
        else if (!outside && inside)
            unique = lowest_core(inside);
    }
    for (core = 0; core < NUM_CORES; core++)
        if (others & (1 << core))
            out->snoop_op[core] = (core == unique) ? SNP_UNIQUE : SNP_INV;

    /* Dirty forwarded data goes to the requester as M and not into the LLC */
    if (view->dirty_mask & others) {
        out->grant = GRANT_M;
        out->llc = llc_untouched(out->llc);
    } else {
        out->grant = GRANT_E;
        take_data(out, (view->data_mask & others) != 0, 0);
    }
}

static void predict(const struct commit_event *event, const struct line_state *state,
                    const struct snoop_view *view, struct outcome *out)
{
    int requester_bit = event->agent < NUM_CORES ? 1 << event->agent : 0;
    int before = state->presence;
    int others = before & ~requester_bit;
    int core;

    memset(out, 0, sizeof *out);
    for (core = 0; core < NUM_CORES; core++)
        out->snoop_op[core] = SNP_NONE;
    out->grant = GRANT_NONE;
    out->presence = before;
    out->excl = state->excl;
    out->excl_known = 1;
    out->forwarders = state->forwarders;
    out->llc = state->llc;

    switch (event->txn) {
    case TXN_READ_SHARED:
        predict_read_shared(state, view, event->agent, others, out);
        break;
    case TXN_READ_UNIQUE:
        predict_read_unique(state, view, event->agent, others, out);
        break;
    case TXN_UPGRADE:
        if (!(before & requester_bit)) {
            predict_read_unique(state, view, event->agent, others, out);
            break;
        }
        for (core = 0; core < NUM_CORES; core++)
            if (others & (1 << core))
                out->snoop_op[core] = SNP_INV;
        out->grant = GRANT_E;
        out->presence = requester_bit;
        out->excl = 1;
        if (view->dirty_mask & others)
            out->llc |= llc_write_dirty(out->llc);
        break;
    case TXN_WRITE_BACK:
        out->presence = before & ~requester_bit;
        if (state->excl && (before & requester_bit))
            out->llc = LLC_DIRTY;
        break;
    case TXN_EVICT_CLEAN:
        out->presence = before & ~requester_bit;
        break;
    case TXN_IO_READ:
        /* SnpOnce data goes to the bridge only, so the LLC copy stays as it was */
        if (state->excl && popcount(before) == 1)
            out->snoop_op[lowest_core(before)] = SNP_ONCE;
        break;
    case TXN_MAINT_CLEAN:
    case TXN_MAINT_FLUSH:
        hyl_ref_maint_predict(event->txn == TXN_MAINT_FLUSH, before, state->excl, state->llc,
                              out->snoop_op, &out->presence, &out->excl, &out->llc);
        break;
    case TXN_IO_WRITE_PART:
    case TXN_IO_WRITE_FULL:
        for (core = 0; core < NUM_CORES; core++)
            if (before & (1 << core))
                out->snoop_op[core] = SNP_INV;
        out->presence = 0;
        out->golden_lost = 1;
        /* Only a partial write's current line can fail, and only when it came
           from the LLC or memory rather than from dirty snoop data. IoCancel
           writes nothing, and IoCommit writes the line dirty. */
        if (event->grant == GRANT_NONE && event->txn == TXN_IO_WRITE_PART &&
            !(view->dirty_mask & before)) {
            out->grant = GRANT_NONE;
            out->llc = state->llc;
        } else {
            out->grant = GRANT_M;
            out->llc = LLC_DIRTY;
        }
        break;
    default:
        out->snoops_free = 1;
        out->grant_free = 1;
        out->presence_subset = 1;
        out->excl_known = 0;
        out->llc = LLC_ANY;
        break;
    }

    /* Read data with err: the requester stays out and nothing is filled */
    if ((event->txn == TXN_READ_SHARED || event->txn == TXN_READ_UNIQUE ||
         event->txn == TXN_UPGRADE) &&
        event->grant == GRANT_NONE && out->grant != GRANT_NONE && out->err_allowed) {
        out->grant = GRANT_NONE;
        out->presence &= ~requester_bit;
        out->excl_known = 0;
        out->forwarders |= state->forwarders;
        out->llc = state->llc;
    }
}

/* Where the transaction came from */
static int match_origin(const struct commit_event *event, const char *what)
{
    long long cycle = event->cycle;
    int index;

    if (event->agent == IO_AGENT) {
        if (event->txn != TXN_IO_READ && event->txn != TXN_IO_WRITE_PART &&
            event->txn != TXN_IO_WRITE_FULL)
            return ref_error(cycle, "I/O transaction", txn_name(event->txn), "%s type", what);
        return 0;
    }
    if (event->agent == MAINT_AGENT) {
        if (event->txn != TXN_MAINT_CLEAN && event->txn != TXN_MAINT_FLUSH)
            return ref_error(cycle, "maintenance transaction", txn_name(event->txn), "%s type", what);
        return hyl_ref_maint_commit(event->slice, event->line, event->txn == TXN_MAINT_FLUSH,
                                    cycle);
    }

    if (event->txn == TXN_WRITE_BACK || event->txn == TXN_EVICT_CLEAN) {
        struct eviction_state *eviction = &model.evictions[event->agent][event->slice];
        int op = event->txn == TXN_WRITE_BACK ? URSP_WRITE_BACK : URSP_EVICT_CLEAN;
        if (!eviction->valid || eviction->line != event->line)
            return ref_error(cycle, "eviction sent by the core",
                             eviction->valid ? text("line 0x%llx", eviction->line) : "none",
                             "%s origin", what);
        eviction->valid = 0;
        if (eviction->op != op)
            return ref_error(cycle, txn_name(eviction->op == URSP_WRITE_BACK ? TXN_WRITE_BACK
                                                                             : TXN_EVICT_CLEAN),
                             txn_name(event->txn), "%s type", what);
        return 0;
    }

    if (event->txn == TXN_READ_SHARED || event->txn == TXN_READ_UNIQUE ||
        event->txn == TXN_UPGRADE) {
        struct request_state *oldest = NULL;
        for (index = 0; index < NUM_TXIDS; index++) {
            struct request_state *request = &model.requests[event->agent][index];
            if (request->valid && !request->committed && request->line == event->line &&
                (!oldest || request->cycle < oldest->cycle))
                oldest = request;
        }
        if (!oldest)
            return ref_error(cycle, "request sent by the core", "none", "%s origin", what);
        oldest->committed = 1;
        oldest->grant = event->grant;
        if (oldest->opcode != event->txn)
            return ref_error(cycle, txn_name(oldest->opcode), txn_name(event->txn), "%s type",
                             what);
        return 0;
    }
    return ref_error(cycle, "core transaction", txn_name(event->txn), "%s type", what);
}

static int check_outcome(const struct commit_event *event, const struct line_state *state,
                         const struct snoop_view *view, const struct outcome *out,
                         const char *what)
{
    long long cycle = event->cycle;
    int rc = 0;
    int core;

    /* Snoops */
    if (view->duplicates)
        rc |= ref_error(cycle, "one", text("0x%02x", view->duplicates), "%s snoops per core",
                        what);
    if (view->unanswered)
        rc |= ref_error(cycle, "0x00", text("0x%02x", view->unanswered),
                        "%s commit before snoop responses", what);
    if (out->snoops_free) {
        if (view->mask & ~state->presence)
            rc |= ref_error(cycle, text("within 0x%02x", state->presence),
                            text("0x%02x", view->mask), "%s snoop targets", what);
    } else {
        int match = 1;
        for (core = 0; core < NUM_CORES; core++)
            if (out->snoop_op[core] != view->op[core])
                match = 0;
        if (!match)
            rc |= ref_error(cycle, snoop_set(out->snoop_op), snoop_set(view->op), "%s snoops",
                            what);
    }

    /* Commit fields */
    if (!out->grant_free && event->grant != out->grant)
        rc |= ref_error(cycle, grant_name(out->grant), grant_name(event->grant), "%s grant",
                        what);
    if (out->presence_subset) {
        if (event->presence & ~out->presence)
            rc |= ref_error(cycle, text("within 0x%02x", out->presence),
                            text("0x%02x", event->presence), "%s presence", what);
    } else if (event->presence != out->presence) {
        rc |= ref_error(cycle, text("0x%02x", out->presence), text("0x%02x", event->presence),
                        "%s presence", what);
    }
    if (out->excl_known && out->presence != 0 && event->excl != out->excl)
        rc |= ref_error(cycle, text("%d", out->excl), text("%d", event->excl), "%s exclusive bit",
                        what);
    else if (event->excl && popcount(event->presence) > 1)
        rc |= ref_error(cycle, "0", "1", "%s exclusive bit with presence 0x%02x", what,
                        event->presence);
    if (event->llc_dirty ? !(out->llc & LLC_DIRTY) : !(out->llc & (LLC_ABSENT | LLC_CLEAN)))
        rc |= ref_error(cycle, text("one of %s", llc_name(out->llc)),
                        event->llc_dirty ? "dirty" : "clean or absent", "%s LLC dirty bit", what);
    return rc;
}

int hyl_ref_commit(int slice, int entry, long long line, int txn, int agent, int grant,
                   int presence, int excl, int llc_dirty, long long cycle)
{
    struct commit_event event;
    struct snoop_view view;
    struct outcome out;
    struct slot_state *slot;
    struct line_state *state;
    char what[160];
    int seen_llc;
    int rc = 0;

    if (not_ready(cycle))
        return 1;
    if (bad_slice(slice) || entry < 0 || entry >= NUM_SLOTS || bad_line(line) || agent < 0 ||
        agent > MAINT_AGENT || grant < 0 || grant > GRANT_NONE || presence < 0 ||
        presence > ALL_CORES || (excl & ~1) || (llc_dirty & ~1))
        return ref_error(cycle, "fields in range",
                         text("slice %d entry %d agent %d grant %d presence 0x%x", slice, entry,
                              agent, grant, presence),
                         "commit line 0x%llx", line);
    if (txn != TXN_READ_SHARED && txn != TXN_READ_UNIQUE && txn != TXN_UPGRADE &&
        txn != TXN_IO_READ && txn != TXN_IO_WRITE_PART && txn != TXN_IO_WRITE_FULL &&
        txn != TXN_WRITE_BACK && txn != TXN_EVICT_CLEAN && txn != TXN_MAINT_CLEAN &&
        txn != TXN_MAINT_FLUSH)
        return ref_error(cycle, "listed transaction", text("%d", txn),
                         "slice %d entry %d line 0x%llx commit type", slice, entry, line);

    event.slice = slice;
    event.entry = entry;
    event.line = line;
    event.txn = txn;
    event.agent = agent;
    event.grant = grant;
    event.presence = presence;
    event.excl = excl;
    event.llc_dirty = llc_dirty;
    event.cycle = cycle;
    snprintf(what, sizeof what, "slice %d entry %d line 0x%llx %s by %d", slice, entry, line,
             txn_name(txn), agent);
    model.commits++;

    /* Entry bookkeeping */
    slot = &model.slots[slice][entry];
    if (!slot->busy)
        rc |= ref_error(cycle, "allocated entry", "free entry", "%s", what);
    else if (slot->committed)
        rc |= ref_error(cycle, "one commit", "second commit", "%s", what);
    slot->committed = 1;
    if (hyl_ref_slice_of(line) != slice)
        rc |= ref_error(cycle, text("slice %d", hyl_ref_slice_of(line)), text("slice %d", slice),
                        "%s home", what);
    if (entry >= NUM_ENTRIES) {
        if ((txn != TXN_WRITE_BACK && txn != TXN_EVICT_CLEAN) || agent != entry - NUM_ENTRIES)
            rc |= ref_error(cycle, text("eviction by %d", entry - NUM_ENTRIES),
                            text("%s by %d", txn_name(txn), agent), "%s writeback slot", what);
    } else if (txn == TXN_WRITE_BACK || txn == TXN_EVICT_CLEAN) {
        rc |= ref_error(cycle, "writeback slot", "tracker entry", "%s", what);
    }

    /* Requests on a line are served in arrival order; evictions are free against them */
    state = line_get(line);
    if (slot->busy && txn != TXN_WRITE_BACK && txn != TXN_EVICT_CLEAN) {
        if (slot->alloc_cycle < state->last_arrival)
            rc |= ref_error(cycle, text("arrival after cycle %lld", state->last_arrival),
                            text("arrival at cycle %lld", slot->alloc_cycle), "%s order", what);
        else
            state->last_arrival = slot->alloc_cycle;
    }

    rc |= settle_victim(slice, entry, line, cycle);
    rc |= settle_own_victims(slice, entry, line, cycle);
    rc |= match_origin(&event, what);

    /* An LLC copy that no core holds may have been replaced unseen */
    if (!model.inclusive || state->presence == 0)
        state->llc |= LLC_ABSENT;

    build_view(slot, line, &view);
    predict(&event, state, &view, &out);
    rc |= check_outcome(&event, state, &view, &out, what);

    /* New line state; after a reported mismatch the commit fields are taken
       over so that one fault gives one error */
    state->presence = presence;
    state->excl = excl;
    state->forwarders = out.forwarders ? out.forwarders : ALL_CORES;
    seen_llc = llc_dirty ? LLC_DIRTY : (LLC_ABSENT | LLC_CLEAN);
    state->llc = (out.llc & seen_llc) ? (out.llc & seen_llc) : seen_llc;
    if (model.inclusive && presence != 0 && (state->llc & ~LLC_ABSENT))
        state->llc &= ~LLC_ABSENT;
    /* I/O data: a read sees the line as it stands, a write replaces its strobed bytes */
    if (txn == TXN_IO_READ && agent == IO_AGENT)
        rc |= io_read_commit(slot, state, cycle);
    if (out.golden_lost)
        rc |= io_write_commit(&event, state);

    slot->snoop_count = 0;
    rc |= check_holders(state, cycle, "after commit");
    return rc;
}

/* Tracker entries and writeback slots */
int hyl_ref_alloc(int slice, int entry, long long cycle)
{
    struct slot_state *slot;
    int rc = 0;

    if (not_ready(cycle))
        return 1;
    if (bad_slice(slice) || entry < 0 || entry >= NUM_SLOTS)
        return ref_error(cycle, "slice 0-7 entry 0-39", text("slice %d entry %d", slice, entry),
                         "alloc");
    slot = &model.slots[slice][entry];
    if (slot->busy)
        rc = ref_error(cycle, "free entry", text("busy since cycle %lld", slot->alloc_cycle),
                       "slice %d entry %d alloc", slice, entry);
    memset(slot, 0, sizeof *slot);
    slot->busy = 1;
    slot->alloc_cycle = cycle;
    return rc;
}

int hyl_ref_retire(int slice, int entry, long long cycle)
{
    struct slot_state *slot;
    long long life;
    int rc = 0;
    int index;

    if (not_ready(cycle))
        return 1;
    if (bad_slice(slice) || entry < 0 || entry >= NUM_SLOTS)
        return ref_error(cycle, "slice 0-7 entry 0-39", text("slice %d entry %d", slice, entry),
                         "retire");
    slot = &model.slots[slice][entry];
    if (!slot->busy)
        return ref_error(cycle, "busy entry", "free entry", "slice %d entry %d retire", slice,
                         entry);
    if (!slot->committed)
        rc |= ref_error(cycle, "commit before retire", "no commit", "slice %d entry %d retire",
                        slice, entry);
    for (index = 0; index < slot->snoop_count; index++) {
        if (!slot->snoops[index].answered) {
            rc |= ref_error(cycle, "no snoop outstanding",
                            text("%s to %d", snoop_name(slot->snoops[index].op),
                                 slot->snoops[index].core),
                            "slice %d entry %d retire", slice, entry);
            break;
        }
    }
    life = cycle - slot->alloc_cycle;
    if (life > model.longest_life)
        model.longest_life = life;
    if (life > model.watchdog && !slot->overdue)
        rc |= ref_error(cycle, text("at most %lld cycles", model.watchdog),
                        text("%lld cycles", life), "slice %d entry %d lifetime", slice, entry);
    slot->busy = 0;
    model.retires++;
    return rc;
}

int hyl_ref_tick(long long cycle)
{
    int rc = 0;
    int slice;
    int entry;

    if (not_ready(cycle))
        return 1;
    for (slice = 0; slice < NUM_SLICES; slice++) {
        for (entry = 0; entry < NUM_SLOTS; entry++) {
            struct slot_state *slot = &model.slots[slice][entry];
            if (slot->busy && !slot->overdue && cycle - slot->alloc_cycle > model.watchdog) {
                slot->overdue = 1;
                rc |= ref_error(cycle, text("retire within %lld cycles", model.watchdog),
                                text("busy since cycle %lld", slot->alloc_cycle),
                                "slice %d entry %d lifetime", slice, entry);
            }
        }
    }
    return rc;
}

/* Core-port events */
int hyl_ref_request(int core, long long line, int opcode, int txid, long long cycle)
{
    struct request_state *request;
    int rc = 0;

    if (not_ready(cycle))
        return 1;
    if (bad_core(core) || bad_line(line) || txid < 0 || txid >= NUM_TXIDS ||
        (opcode != TXN_READ_SHARED && opcode != TXN_READ_UNIQUE && opcode != TXN_UPGRADE))
        return ref_error(cycle, "core request",
                         text("core %d opcode %d txid %d", core, opcode, txid),
                         "request line 0x%llx", line);
    request = &model.requests[core][txid];
    if (request->valid)
        rc |= ref_error(cycle, "free txid", text("in use since cycle %lld", request->cycle),
                        "core %d txid %d request line 0x%llx", core, txid, line);
    {
        const struct eviction_state *eviction =
            &model.evictions[core][hyl_ref_slice_of(line)];
        if (eviction->valid && eviction->line == line)
            rc |= ref_error(cycle, "eviction served first", "eviction pending",
                            "core %d request line 0x%llx", core, line);
    }
    request->valid = 1;
    request->committed = 0;
    request->line = line;
    request->opcode = opcode;
    request->grant = GRANT_NONE;
    request->cycle = cycle;
    return rc;
}

int hyl_ref_evict(int core, long long line, int urspop, long long cycle)
{
    struct eviction_state *eviction;
    int rc = 0;

    if (not_ready(cycle))
        return 1;
    if (bad_core(core) || bad_line(line) ||
        (urspop != URSP_WRITE_BACK && urspop != URSP_EVICT_CLEAN))
        return ref_error(cycle, "WriteBack or EvictClean", text("core %d opcode %d", core, urspop),
                         "eviction line 0x%llx", line);
    eviction = &model.evictions[core][hyl_ref_slice_of(line)];
    if (eviction->valid)
        rc |= ref_error(cycle, "one eviction per slice",
                        text("line 0x%llx still unserved", eviction->line),
                        "core %d eviction line 0x%llx", core, line);
    eviction->valid = 1;
    eviction->line = line;
    eviction->op = urspop;
    eviction->cycle = cycle;
    return rc;
}

int hyl_ref_snoop(int core, int slice, int entry, long long line, int snpop, long long cycle)
{
    struct slot_state *slot;
    struct snoop_record *snoop;
    int rc = 0;

    if (not_ready(cycle))
        return 1;
    if (bad_core(core) || bad_slice(slice) || entry < 0 || entry >= NUM_ENTRIES ||
        bad_line(line) || snpop < SNP_SHARED || snpop > SNP_ONCE)
        return ref_error(cycle, "fields in range",
                         text("core %d slice %d entry %d op %d", core, slice, entry, snpop),
                         "snoop line 0x%llx", line);
    model.snoops++;
    if (hyl_ref_slice_of(line) != slice)
        rc |= ref_error(cycle, text("slice %d", hyl_ref_slice_of(line)), text("slice %d", slice),
                        "snoop to %d line 0x%llx home", core, line);
    slot = &model.slots[slice][entry];
    if (!slot->busy)
        return rc | ref_error(cycle, "allocated entry", "free entry",
                              "snoop to %d from slice %d entry %d", core, slice, entry);
    if (slot->committed)
        return rc | ref_error(cycle, "snoop before commit", "snoop after commit",
                              "snoop to %d from slice %d entry %d", core, slice, entry);
    if (slot->snoop_count == MAX_SNOOPS)
        return rc | ref_error(cycle, text("at most %d snoops", MAX_SNOOPS), "more",
                              "slice %d entry %d", slice, entry);
    snoop = &slot->snoops[slot->snoop_count++];
    memset(snoop, 0, sizeof *snoop);
    snoop->core = core;
    snoop->line = line;
    snoop->op = snpop;
    return rc;
}

/* Legal responses, from the snoop-response table and the writeback buffer rule */
static int legal_response(int op, int final_state, int data, int dirty)
{
    if (dirty && !data)
        return 0;
    switch (op) {
    case SNP_SHARED:
        return final_state == FINAL_S || (final_state == FINAL_I && (!data || dirty));
    case SNP_UNIQUE:
        return final_state == FINAL_I;
    case SNP_INV:
        return final_state == FINAL_I && (!data || dirty);
    default:
        return (final_state == FINAL_KEEP || final_state == FINAL_I) && (!data || dirty);
    }
}

int hyl_ref_snoop_resp(int core, int slice, int entry, int final_state, int data, int dirty,
                       long long cycle)
{
    struct slot_state *slot;
    int index;

    if (not_ready(cycle))
        return 1;
    if (bad_core(core) || bad_slice(slice) || entry < 0 || entry >= NUM_ENTRIES ||
        final_state < FINAL_I || final_state > FINAL_KEEP || (data & ~1) || (dirty & ~1))
        return ref_error(cycle, "fields in range",
                         text("slice %d entry %d final %d data %d dirty %d", slice, entry,
                              final_state, data, dirty),
                         "snoop response from %d", core);
    slot = &model.slots[slice][entry];
    for (index = 0; index < slot->snoop_count; index++) {
        struct snoop_record *snoop = &slot->snoops[index];
        if (snoop->core != core || snoop->answered)
            continue;
        snoop->answered = 1;
        snoop->final_state = final_state;
        snoop->data = data;
        snoop->dirty = dirty;
        if (snoop->op == SNP_ONCE) {
            slot->once_taken = 1;
            take_snapshot(line_get(snoop->line), &slot->once, cycle);
        }
        if (!legal_response(snoop->op, final_state, data, dirty))
            return ref_error(cycle, text("response legal for %s", snoop_name(snoop->op)),
                             text("final %d data %d dirty %d", final_state, data, dirty),
                             "snoop response from %d to slice %d entry %d line 0x%llx", core,
                             slice, entry, snoop->line);
        return 0;
    }
    return ref_error(cycle, "snoop outstanding", "none",
                     "snoop response from %d to slice %d entry %d", core, slice, entry);
}

int hyl_ref_grant(int core, long long line, int txid, int grant, int err, long long cycle)
{
    struct request_state *request;
    int rc = 0;

    if (not_ready(cycle))
        return 1;
    if (bad_core(core) || bad_line(line) || txid < 0 || txid >= NUM_TXIDS || grant < 0 ||
        grant > GRANT_NONE || (err & ~1))
        return ref_error(cycle, "fields in range",
                         text("core %d txid %d grant %d err %d", core, txid, grant, err),
                         "grant line 0x%llx", line);
    model.grants++;
    request = &model.requests[core][txid];
    if (!request->valid)
        return ref_error(cycle, "request outstanding", "none", "grant to %d txid %d line 0x%llx",
                         core, txid, line);
    request->valid = 0;
    if (request->line != line)
        return ref_error(cycle, text("line 0x%llx", request->line), text("line 0x%llx", line),
                         "grant to %d txid %d", core, txid);
    if (!request->committed)
        return ref_error(cycle, "commit before grant", "no commit",
                         "grant to %d txid %d line 0x%llx", core, txid, line);
    if (grant != request->grant)
        rc |= ref_error(cycle, grant_name(request->grant), grant_name(grant),
                        "grant to %d txid %d line 0x%llx state", core, txid, line);
    if (err != (request->grant == GRANT_NONE))
        rc |= ref_error(cycle, text("%d", request->grant == GRANT_NONE), text("%d", err),
                        "grant to %d txid %d line 0x%llx err", core, txid, line);
    return rc;
}

int hyl_ref_l2_state(int core, long long line, int mesif, long long cycle)
{
    struct line_state *state;
    int rc = 0;
    int other;

    if (not_ready(cycle))
        return 1;
    if (bad_core(core) || bad_line(line) || mesif < STATE_I || mesif > STATE_F)
        return ref_error(cycle, "fields in range", text("core %d state %d", core, mesif),
                         "L2 state line 0x%llx", line);
    state = line_get(line);
    state->l2[core] = mesif;
    if (mesif == STATE_I)
        return 0;

    if (!(state->presence & (1 << core)))
        rc |= ref_error(cycle, text("0x%02x", state->presence | 1 << core),
                        text("0x%02x", state->presence),
                        "line 0x%llx presence misses core %d in %s", line, core,
                        state_name(mesif));
    for (other = 0; other < NUM_CORES; other++) {
        int theirs = state->l2[other];
        if (other == core || theirs == STATE_I)
            continue;
        if (mesif == STATE_E || mesif == STATE_M || theirs == STATE_E || theirs == STATE_M)
            rc |= ref_error(cycle, "one writer or readers only",
                            text("%d in %s, %d in %s", core, state_name(mesif), other,
                                 state_name(theirs)),
                            "line 0x%llx", line);
        else if (mesif == STATE_F && theirs == STATE_F)
            rc |= ref_error(cycle, "one F",
                            text("%d in F, %d in F", core, other), "line 0x%llx", line);
    }
    return rc;
}

/* Golden memory */
void hyl_ref_store(int core, long long line, const svBitVecVal *data, long long cycle)
{
    struct line_state *state;

    if (not_ready(cycle))
        return;
    if (bad_core(core) || bad_line(line) || !data) {
        ref_error(cycle, "fields in range", text("core %d", core), "store line 0x%llx", line);
        return;
    }
    model.stores++;
    state = line_get(line);
    if (state->l2[core] != STATE_M && state->l2[core] != STATE_E)
        ref_error(cycle, "M", state_name(state->l2[core]), "store by %d line 0x%llx", core,
                  line);
    unpack_line(data, state->golden);
    memset(state->known, 1, LINE_BYTES);
    state->golden_core = core;
    state->golden_cycle = cycle;
}

/* Bytes of a line that nothing has written yet take their value from the
   first load that shows them, since the memory's initial contents belong to
   the testbench. */
int hyl_ref_load_check(int core, long long line, const svBitVecVal *data, long long cycle)
{
    struct line_state *state;
    unsigned char seen[LINE_BYTES];
    int index;

    if (not_ready(cycle))
        return 1;
    if (bad_core(core) || bad_line(line) || !data)
        return ref_error(cycle, "fields in range", text("core %d", core), "load line 0x%llx",
                         line);
    model.loads++;
    state = line_get(line);
    unpack_line(data, seen);
    for (index = 0; index < LINE_BYTES; index++) {
        int word = index / 8;
        if (!state->known[index] || state->golden[index] == seen[index])
            continue;
        return ref_error(cycle, text("0x%016llx", word_of(state->golden, word)),
                         text("0x%016llx", word_of(seen, word)),
                         "load by %d line 0x%llx bytes %d-%d (last store by %d at cycle %lld)",
                         core, line, 8 * word, 8 * word + 7, state->golden_core,
                         state->golden_cycle);
    }
    for (index = 0; index < LINE_BYTES; index++) {
        if (!state->known[index]) {
            state->golden[index] = seen[index];
            state->known[index] = 1;
        }
    }
    return 0;
}

/* Known golden bytes of a line against what a memory or port shows, learning nothing */
int hyl_ref_golden_check(long long line, const unsigned char seen[], const char *where,
                         long long cycle)
{
    struct line_state *state;
    int index;

    if (not_ready(cycle))
        return 1;
    if (bad_line(line) || !seen)
        return ref_error(cycle, "line in range", text("0x%llx", line), "%s check", where);
    state = line_get(line);
    for (index = 0; index < LINE_BYTES; index++) {
        int word = index / 8;
        if (!state->known[index] || state->golden[index] == seen[index])
            continue;
        return ref_error(cycle, text("0x%016llx", word_of(state->golden, word)),
                         text("0x%016llx", word_of(seen, word)),
                         "%s line 0x%llx bytes %d-%d (last store by %d at cycle %lld)", where,
                         line, 8 * word, 8 * word + 7, state->golden_core, state->golden_cycle);
    }
    return 0;
}

/* I/O port */
void hyl_ref_io_watch(void)
{
    model.io_watched = 1;
}

int hyl_ref_io_write(long long line, const svBitVecVal *data, long long strobe, long long tag,
                     long long cycle)
{
    struct io_burst *burst;
    int index;

    if (not_ready(cycle))
        return 1;
    if (bad_line(line) || !data)
        return ref_error(cycle, "fields in range", "line out of range", "I/O write line 0x%llx",
                         line);
    burst = io_burst_of(tag);
    for (index = 0; !burst && index < IO_BURSTS; index++) {
        if (model.io_bursts[index].valid)
            continue;
        burst = &model.io_bursts[index];
        memset(burst, 0, sizeof *burst);
        burst->valid = 1;
        burst->tag = tag;
        burst->cycle = cycle;
    }
    if (!burst)
        return ref_error(cycle, text("at most %d", IO_BURSTS), "more",
                         "I/O write line 0x%llx open write bursts", line);
    for (index = 0; index < IO_WRITES; index++) {
        struct io_write *write = &model.io_writes[index];
        if (write->valid)
            continue;
        write->valid = 1;
        write->line = line;
        write->order = model.io_order++;
        write->tag = tag;
        write->strobe = (unsigned long long)strobe;
        write->cycle = cycle;
        unpack_line(data, write->bytes);
        burst->open++;
        return 0;
    }
    return ref_error(cycle, text("at most %d", IO_WRITES), "more",
                     "I/O write line 0x%llx open line writes", line);
}

/* B of a write burst: every line write must have been committed or
   cancelled, because B waits for IoDone and IoDone for the commit */
int hyl_ref_io_write_done(long long tag, long long cycle)
{
    struct io_burst *burst;
    int cancelled;

    if (not_ready(cycle))
        return -1;
    burst = io_burst_of(tag);
    if (!burst) {
        ref_error(cycle, "line writes registered", "none", "I/O write burst %lld at its B", tag);
        return -1;
    }
    burst->valid = 0;
    cancelled = burst->cancelled;
    if (burst->open != 0) {
        ref_error(cycle, "every line write committed", text("%d open", burst->open),
                  "I/O write burst %lld at its B", tag);
        return -1;
    }
    return cancelled;
}

/* Bytes that the snapshot does not know and that nothing has written since
   are memory contents, so they are learnt like a first load. */
int hyl_ref_io_read_check(long long line, const svBitVecVal *data, long long lanes,
                          long long cycle)
{
    struct io_read *oldest = NULL;
    struct line_state *state;
    unsigned char seen[LINE_BYTES];
    int index;

    if (not_ready(cycle))
        return 1;
    if (bad_line(line) || !data)
        return ref_error(cycle, "fields in range", "line out of range", "I/O read line 0x%llx",
                         line);
    for (index = 0; index < IO_READS; index++) {
        struct io_read *read = &model.io_reads[index];
        if (read->valid && read->line == line && (!oldest || read->order < oldest->order))
            oldest = read;
    }
    if (!oldest)
        return ref_error(cycle, "committed IoRead", "none", "I/O read data line 0x%llx", line);
    oldest->valid = 0;
    model.io_line_reads++;
    state = line_get(line);
    unpack_line(data, seen);
    for (index = 0; index < LINE_BYTES; index++) {
        int word = index / 8;
        if (!((unsigned long long)lanes >> index & 1))
            continue;
        if (oldest->value.known[index]) {
            if (oldest->value.bytes[index] != seen[index])
                return ref_error(cycle, text("0x%016llx", word_of(oldest->value.bytes, word)),
                                 text("0x%016llx", word_of(seen, word)),
                                 "I/O read line 0x%llx bytes %d-%d (last write by %d at cycle "
                                 "%lld, read at cycle %lld)",
                                 line, 8 * word, 8 * word + 7, oldest->value.core,
                                 state->golden_cycle, oldest->value.cycle);
        } else if (!state->known[index]) {
            state->golden[index] = seen[index];
            state->known[index] = 1;
        }
    }
    return 0;
}

/* End of test: anything still in flight was lost or hung */
int hyl_ref_final(void)
{
    FILE *out = log_file();
    long busy = 0;
    long pending = 0;
    int slice;
    int entry;
    int core;
    int index;

    if (!model.initialized)
        ref_error(model.now, "hyl_ref_init", "none", "model never set up");
    for (slice = 0; slice < NUM_SLICES; slice++) {
        for (entry = 0; entry < NUM_SLOTS; entry++) {
            struct slot_state *slot = &model.slots[slice][entry];
            if (!slot->busy)
                continue;
            busy++;
            ref_error(model.now, "retired", text("busy since cycle %lld", slot->alloc_cycle),
                      "end of test slice %d entry %d", slice, entry);
            slot->busy = 0;
        }
    }
    for (core = 0; core < NUM_CORES; core++) {
        for (index = 0; index < NUM_TXIDS; index++) {
            struct request_state *request = &model.requests[core][index];
            if (!request->valid)
                continue;
            pending++;
            ref_error(model.now, "granted", text("sent at cycle %lld", request->cycle),
                      "end of test core %d txid %d %s line 0x%llx", core, index,
                      txn_name(request->opcode), request->line);
            request->valid = 0;
        }
        for (index = 0; index < NUM_SLICES; index++) {
            struct eviction_state *eviction = &model.evictions[core][index];
            if (!eviction->valid)
                continue;
            pending++;
            ref_error(model.now, "served", text("sent at cycle %lld", eviction->cycle),
                      "end of test core %d eviction line 0x%llx", core, eviction->line);
            eviction->valid = 0;
        }
    }
    for (index = 0; index < IO_WRITES; index++) {
        struct io_write *write = &model.io_writes[index];
        if (!write->valid)
            continue;
        pending++;
        ref_error(model.now, "committed", text("written at cycle %lld", write->cycle),
                  "end of test I/O write line 0x%llx", write->line);
        write->valid = 0;
    }
    for (index = 0; index < IO_BURSTS; index++) {
        struct io_burst *burst = &model.io_bursts[index];
        if (!burst->valid)
            continue;
        pending++;
        ref_error(model.now, "B", text("first line write at cycle %lld", burst->cycle),
                  "end of test I/O write burst %lld", burst->tag);
        burst->valid = 0;
    }
    for (index = 0; index < IO_READS; index++) {
        struct io_read *read = &model.io_reads[index];
        if (!read->valid)
            continue;
        pending++;
        ref_error(model.now, "data on R", text("committed at cycle %lld", read->value.cycle),
                  "end of test IoRead line 0x%llx", read->line);
        read->valid = 0;
    }
    if (out) {
        fprintf(out,
                "REF-SUMMARY build=%s commits=%ld retires=%ld snoops=%ld grants=%ld loads=%ld "
                "stores=%ld io_line_writes=%ld io_line_cancels=%ld io_line_reads=%ld lines=%lu "
                "longest_entry_cycles=%lld in_flight=%ld errors=%d\n",
                model.inclusive ? "inclusive" : "non-inclusive", model.commits, model.retires,
                model.snoops, model.grants, model.loads, model.stores, model.io_line_writes,
                model.io_line_cancels, model.io_line_reads, (unsigned long)model.line_count, model.longest_life,
                busy + pending, model.errors);
        fflush(out);
    }
    return model.errors;
}
