/* Unit test of the reference model on hand-written event sequences */

/* Built only with HYL_REF_UNIT_TEST defined, because simulator builds take
   every C file in this folder and must not see a second main(). */
#ifdef HYL_REF_UNIT_TEST

#include "hyl_ref.h"

#include <string.h>

#define RS 0
#define RU 1
#define UP 2
#define IO_READ 4
#define IO_WRITE_PART 5
#define IO_WRITE_FULL 6
#define WB 8
#define EC 9

#define SHARED 0
#define UNIQUE 1
#define INV 2
#define ONCE 3

#define FIN_I 0
#define FIN_S 1
#define FIN_KEEP 2

#define ST_I 0
#define ST_S 1
#define ST_E 2
#define ST_M 3
#define ST_F 4

#define G_F 0
#define G_E 1
#define G_M 2
#define G_NONE 3

#define NO_LOAD 0xffffffffu
#define BOUND 5000

struct answer {
    int core;
    int op;
    int final_state;
    int data;
    int dirty;
};

static FILE *log_stream;
static long log_position;
static long long now;
static int errors_at_start;
static const char *scenario;
static int scenario_build;
static int checks;
static int failures;

static struct answer reply(int core, int op, int final_state, int data, int dirty)
{
    struct answer answer;
    answer.core = core;
    answer.op = op;
    answer.final_state = final_state;
    answer.data = data;
    answer.dirty = dirty;
    return answer;
}

/* Time and logging */
static long long next(void)
{
    now++;
    hyl_ref_tick(now);
    return now;
}

static void begin(const char *name, int inclusive)
{
    scenario = name;
    scenario_build = inclusive;
    now = 0;
    hyl_ref_init(inclusive, 1, BOUND);
    fflush(log_stream);
    log_position = ftell(log_stream);
    errors_at_start = hyl_ref_error_count();
}

/* Every REF-ERROR line must carry cycle, expected and seen */
static int read_new_log(const char *keyword, int *keyword_found, int echo)
{
    char line[512];
    int malformed = 0;

    *keyword_found = 0;
    fflush(log_stream);
    fseek(log_stream, log_position, SEEK_SET);
    while (fgets(line, sizeof line, log_stream)) {
        long long cycle;
        if (strncmp(line, "REF-ERROR ", 10) != 0)
            continue;
        if (echo)
            printf("  %s", line);
        if (sscanf(line, "REF-ERROR cycle=%lld ", &cycle) != 1 || !strstr(line, " expected=") ||
            !strstr(line, " seen="))
            malformed = 1;
        if (keyword && strstr(line, keyword))
            *keyword_found = 1;
    }
    fseek(log_stream, 0, SEEK_END);
    log_position = ftell(log_stream);
    return malformed;
}

static void report(int ok, const char *verdict)
{
    int found;

    checks++;
    if (ok) {
        read_new_log(NULL, &found, 0);
        return;
    }
    failures++;
    printf("FAIL %s (%s build): %s\n", scenario, scenario_build ? "inclusive" : "non-inclusive",
           verdict);
    fseek(log_stream, log_position, SEEK_SET);
    read_new_log(NULL, &found, 1);
}

static void expect_clean(void)
{
    long start = log_position;
    int found;
    int malformed = read_new_log(NULL, &found, 0);
    int errors = hyl_ref_error_count() - errors_at_start;

    log_position = start;
    report(errors == 0 && !malformed, "model flagged a correct sequence");
}

static void expect_fault(const char *keyword)
{
    long start = log_position;
    int found;
    int malformed = read_new_log(keyword, &found, 0);
    int errors = hyl_ref_error_count() - errors_at_start;

    log_position = start;
    report(errors > 0 && found && !malformed, keyword);
}

/* Lines with a chosen home slice */
static long long pick_line(int slice, int index)
{
    long long line = 0x12340;
    for (;; line++)
        if (hyl_ref_slice_of(line) == slice && index-- == 0)
            return line;
}

static void fill(svBitVecVal words[16], unsigned value)
{
    int index;
    for (index = 0; index < 16; index++)
        words[index] = value ^ (unsigned)(index * 0x01010101u);
}

/* Single events */
static void set_state(int core, long long line, int state)
{
    hyl_ref_l2_state(core, line, state, next());
}

static void load(int core, long long line, unsigned value)
{
    svBitVecVal words[16];
    fill(words, value);
    hyl_ref_load_check(core, line, words, next());
}

static void store(int core, long long line, unsigned value)
{
    svBitVecVal words[16];
    set_state(core, line, ST_M);
    fill(words, value);
    hyl_ref_store(core, line, words, next());
}

static void snoop(int slice, int entry, long long line, const struct answer *answer)
{
    hyl_ref_snoop(answer->core, slice, entry, line, answer->op, next());
    if (answer->final_state == FIN_I)
        set_state(answer->core, line, ST_I);
    else if (answer->final_state == FIN_S)
        set_state(answer->core, line, ST_S);
    hyl_ref_snoop_resp(answer->core, slice, entry, answer->final_state, answer->data,
                       answer->dirty, next());
}

static int grant_state(int grant)
{
    return grant == G_F ? ST_F : grant == G_E ? ST_E : grant == G_M ? ST_M : ST_I;
}

/* One core request from send to retire, with the commit fields the
   specification gives for it */
static void request(int core, long long line, int op, int entry, const struct answer *answers,
                    int count, int grant, int presence, int excl, int llc_dirty, unsigned value)
{
    int slice = hyl_ref_slice_of(line);
    int index;

    hyl_ref_request(core, line, op, entry, next());
    hyl_ref_alloc(slice, entry, next());
    for (index = 0; index < count; index++)
        snoop(slice, entry, line, &answers[index]);
    hyl_ref_commit(slice, entry, line, op, core, grant, presence, excl, llc_dirty, next());
    hyl_ref_grant(core, line, entry, grant, grant == G_NONE, next());
    if (grant != G_NONE) {
        set_state(core, line, grant_state(grant));
        if (value != NO_LOAD)
            load(core, line, value);
    }
    hyl_ref_retire(slice, entry, next());
}

static void eviction(int core, long long line, int txn, int presence, int excl, int llc_dirty)
{
    int slice = hyl_ref_slice_of(line);
    int entry = 32 + core;

    hyl_ref_evict(core, line, txn == WB ? 0 : 1, next());
    set_state(core, line, ST_I);
    hyl_ref_alloc(slice, entry, next());
    hyl_ref_commit(slice, entry, line, txn, core, G_NONE, presence, excl, llc_dirty, next());
    hyl_ref_retire(slice, entry, next());
}

/* Common starting points */
static void exclusive_at(int core, long long line, unsigned value)
{
    request(core, line, RS, 1, NULL, 0, G_E, 1 << core, 1, 0, value);
}

static void modified_at(int core, long long line, unsigned old_value, unsigned value)
{
    request(core, line, RU, 1, NULL, 0, G_E, 1 << core, 1, 0, old_value);
    store(core, line, value);
}

/* Two sharers: core a in S and core b in F, forwarder b */
static void shared_pair(int a, int b, long long line, unsigned value)
{
    struct answer owner = {0, SHARED, FIN_S, 1, 0};
    owner.core = a;
    exclusive_at(a, line, value);
    request(b, line, RS, 2, &owner, 1, G_F, 1 << a | 1 << b, 0, 0, value);
}

/* Transaction table, both builds */
static void table_rows(int inclusive)
{
    long long line = pick_line(3, 0);
    struct answer answer;

    begin("ReadShared, no other holder", inclusive);
    exclusive_at(0, line, 0x100);
    expect_clean();

    begin("ReadShared, stale own bit gives E without a snoop", inclusive);
    exclusive_at(0, line, 0x100);
    set_state(0, line, ST_I);
    request(0, line, RS, 2, NULL, 0, G_E, 0x01, 1, 0, 0x100);
    expect_clean();

    begin("ReadShared, exclusive owner in E ends S", inclusive);
    shared_pair(0, 1, line, 0x100);
    expect_clean();

    begin("ReadShared, owner in M gives dirty data", inclusive);
    modified_at(0, line, 0x100, 0x101);
    answer = reply(0, SHARED, FIN_S, 1, 1);
    request(1, line, RS, 2, &answer, 1, G_F, 0x03, 0, 1, 0x101);
    expect_clean();

    begin("ReadShared, owner dropped E silently", inclusive);
    exclusive_at(0, line, 0x100);
    set_state(0, line, ST_I);
    answer = reply(0, SHARED, FIN_I, 0, 0);
    request(1, line, RS, 2, &answer, 1, G_E, 0x02, 1, 0, 0x100);
    expect_clean();

    begin("ReadShared, sharers with the forwarder bit set", inclusive);
    shared_pair(0, 1, line, 0x100);
    answer = reply(1, SHARED, FIN_S, 1, 0);
    request(2, line, RS, 3, &answer, 1, G_F, 0x07, 0, 0, 0x100);
    expect_clean();

    begin("ReadShared, sharers with the forwarder bit clear", inclusive);
    shared_pair(0, 1, line, 0x100);
    eviction(1, line, EC, 0x01, 0, 0);
    request(3, line, RS, 3, NULL, 0, G_F, 0x09, 0, 0, 0x100);
    expect_clean();

    begin("ReadShared, forwarder dropped F silently", inclusive);
    shared_pair(0, 1, line, 0x100);
    set_state(1, line, ST_I);
    answer = reply(1, SHARED, FIN_I, 0, 0);
    request(2, line, RS, 3, &answer, 1, G_F, 0x07, 0, 0, 0x100);
    expect_clean();

    begin("ReadUnique, no other holder", inclusive);
    request(4, line, RU, 5, NULL, 0, G_E, 0x10, 1, 0, 0x100);
    expect_clean();

    begin("ReadUnique, owner in M forwards dirty data and gets M", inclusive);
    modified_at(0, line, 0x100, 0x102);
    answer = reply(0, UNIQUE, FIN_I, 1, 1);
    request(5, line, RU, 6, &answer, 1, G_M, 0x20, 1, 0, 0x102);
    expect_clean();

    begin("ReadUnique granting M leaves a dirty LLC copy dirty", inclusive);
    modified_at(0, line, 0x100, 0x106);
    answer = reply(0, SHARED, FIN_S, 1, 1);
    request(1, line, RS, 2, &answer, 1, G_F, 0x03, 0, 1, 0x106);
    answer = reply(0, INV, FIN_I, 0, 0);
    request(1, line, UP, 3, &answer, 1, G_E, 0x02, 1, 1, NO_LOAD);
    store(1, line, 0x107);
    answer = reply(1, UNIQUE, FIN_I, 1, 1);
    request(2, line, RU, 4, &answer, 1, G_M, 0x04, 1, 1, 0x107);
    expect_clean();

    begin("ReadUnique, forwarder gets SnpUnique and sharers SnpInv", inclusive);
    {
        struct answer answers[2] = {{0, INV, FIN_I, 0, 0}, {1, UNIQUE, FIN_I, 1, 0}};
        shared_pair(0, 1, line, 0x100);
        request(6, line, RU, 7, answers, 2, G_E, 0x40, 1, 0, 0x100);
    }
    expect_clean();

    begin("ReadUnique, sharers without a forwarder all get SnpInv", inclusive);
    {
        struct answer answers[2] = {{0, INV, FIN_I, 0, 0}, {2, INV, FIN_I, 0, 0}};
        struct answer forwarder = {1, SHARED, FIN_S, 1, 0};
        shared_pair(0, 1, line, 0x100);
        request(2, line, RS, 3, &forwarder, 1, G_F, 0x07, 0, 0, 0x100);
        eviction(2, line, EC, 0x03, 0, 0);
        answers[1].core = 1;
        request(7, line, RU, 4, answers, 2, G_E, 0x80, 1, 0, 0x100);
    }
    expect_clean();

    begin("Upgrade with the requester's bit set gets Comp", inclusive);
    shared_pair(0, 1, line, 0x100);
    answer = reply(1, INV, FIN_I, 0, 0);
    request(0, line, UP, 3, &answer, 1, G_E, 0x01, 1, 0, NO_LOAD);
    store(0, line, 0x103);
    expect_clean();

    begin("Upgrade with the requester's bit clear gets data", inclusive);
    shared_pair(0, 1, line, 0x100);
    eviction(0, line, EC, 0x02, 0, 0);
    answer = reply(1, UNIQUE, FIN_I, 1, 0);
    request(0, line, UP, 3, &answer, 1, G_E, 0x01, 1, 0, 0x100);
    expect_clean();

    begin("WriteBack from the exclusive owner", inclusive);
    modified_at(2, line, 0x100, 0x104);
    eviction(2, line, WB, 0x00, 0, 1);
    request(3, line, RS, 2, NULL, 0, G_E, 0x08, 1, inclusive, 0x104);
    expect_clean();

    begin("Dirty line that no core holds replaced in the LLC", inclusive);
    modified_at(2, line, 0x100, 0x104);
    eviction(2, line, WB, 0x00, 0, 1);
    request(3, line, RS, 2, NULL, 0, G_E, 0x08, 1, 0, 0x104);
    expect_clean();

    begin("WriteBack from a core that is not the owner", inclusive);
    modified_at(2, line, 0x100, 0x104);
    answer = reply(2, UNIQUE, FIN_I, 1, 1);
    hyl_ref_evict(2, line, 0, next());
    set_state(2, line, ST_I);
    request(3, line, RU, 2, &answer, 1, G_M, 0x08, 1, 0, 0x104);
    hyl_ref_alloc(hyl_ref_slice_of(line), 34, next());
    hyl_ref_commit(hyl_ref_slice_of(line), 34, line, WB, 2, G_NONE, 0x08, 1, 0, next());
    hyl_ref_retire(hyl_ref_slice_of(line), 34, next());
    expect_clean();

    begin("EvictClean clears the writer's bit", inclusive);
    shared_pair(4, 5, line, 0x100);
    eviction(4, line, EC, 0x20, 0, 0);
    eviction(5, line, EC, 0x00, 0, 0);
    request(6, line, RS, 3, NULL, 0, G_E, 0x40, 1, 0, 0x100);
    expect_clean();

    begin("Read data with err leaves the requester out", inclusive);
    request(1, line, RS, 2, NULL, 0, G_NONE, 0x00, 0, 0, NO_LOAD);
    request(1, line, RS, 3, NULL, 0, G_E, 0x02, 1, 0, 0x105);
    expect_clean();

    /* After the err the forwarder may be the old one or the requester, so
       the next ReadShared may skip the snoop */
    begin("ReadShared after a read error leaves the forwarder open", inclusive);
    shared_pair(0, 1, line, 0x100);
    set_state(1, line, ST_I);
    answer = reply(1, SHARED, FIN_I, 0, 0);
    request(2, line, RS, 3, &answer, 1, G_NONE, 0x03, 0, 0, NO_LOAD);
    request(3, line, RS, 4, NULL, 0, G_F, 0x0b, 0, 0, 0x100);
    expect_clean();

    begin("ReadShared after a read error snoops the old forwarder", inclusive);
    shared_pair(0, 1, line, 0x100);
    set_state(1, line, ST_I);
    answer = reply(1, SHARED, FIN_I, 0, 0);
    request(2, line, RS, 3, &answer, 1, G_NONE, 0x03, 0, 0, NO_LOAD);
    request(3, line, RS, 4, &answer, 1, G_F, 0x0b, 0, 0, 0x100);
    expect_clean();

    begin("ReadUnique with err after invalidating the sharers", inclusive);
    {
        struct answer answers[2] = {{0, INV, FIN_I, 0, 0}, {1, UNIQUE, FIN_I, 0, 0}};
        shared_pair(0, 1, line, 0x100);
        set_state(1, line, ST_I);
        request(2, line, RU, 3, answers, 2, G_NONE, 0x00, 0, 0, NO_LOAD);
    }
    expect_clean();
}

/* Meetings on one line, both builds */
static void meetings(int inclusive)
{
    long long line = pick_line(5, 0);
    int slice = hyl_ref_slice_of(line);
    struct answer answer;

    begin("Two requests for one line in arrival order", inclusive);
    hyl_ref_request(0, line, RS, 1, next());
    hyl_ref_request(1, line, RS, 2, next());
    hyl_ref_alloc(slice, 1, next());
    hyl_ref_alloc(slice, 2, next());
    hyl_ref_commit(slice, 1, line, RS, 0, G_E, 0x01, 1, 0, next());
    hyl_ref_grant(0, line, 1, G_E, 0, next());
    set_state(0, line, ST_E);
    load(0, line, 0x200);
    hyl_ref_retire(slice, 1, next());
    answer = reply(0, SHARED, FIN_S, 1, 0);
    snoop(slice, 2, line, &answer);
    hyl_ref_commit(slice, 2, line, RS, 1, G_F, 0x03, 0, 0, next());
    hyl_ref_grant(1, line, 2, G_F, 0, next());
    set_state(1, line, ST_F);
    load(1, line, 0x200);
    hyl_ref_retire(slice, 2, next());
    expect_clean();

    begin("Two requests for one line served against arrival order", inclusive);
    hyl_ref_request(0, line, RS, 1, next());
    hyl_ref_request(1, line, RS, 2, next());
    hyl_ref_alloc(slice, 1, next());
    hyl_ref_alloc(slice, 2, next());
    hyl_ref_commit(slice, 2, line, RS, 1, G_E, 0x02, 1, 0, next());
    hyl_ref_grant(1, line, 2, G_E, 0, next());
    set_state(1, line, ST_E);
    hyl_ref_retire(slice, 2, next());
    answer = reply(1, SHARED, FIN_S, 1, 0);
    snoop(slice, 1, line, &answer);
    hyl_ref_commit(slice, 1, line, RS, 0, G_F, 0x03, 0, 0, next());
    expect_fault("order");

    begin("Two Upgrades from two sharers", inclusive);
    shared_pair(0, 1, line, 0x200);
    hyl_ref_request(0, line, UP, 3, next());
    hyl_ref_request(1, line, UP, 4, next());
    hyl_ref_alloc(slice, 3, next());
    hyl_ref_alloc(slice, 4, next());
    answer = reply(1, INV, FIN_I, 0, 0);
    snoop(slice, 3, line, &answer);
    hyl_ref_commit(slice, 3, line, UP, 0, G_E, 0x01, 1, 0, next());
    hyl_ref_grant(0, line, 3, G_E, 0, next());
    store(0, line, 0x201);
    hyl_ref_retire(slice, 3, next());
    answer = reply(0, UNIQUE, FIN_I, 1, 1);
    snoop(slice, 4, line, &answer);
    hyl_ref_commit(slice, 4, line, UP, 1, G_M, 0x02, 1, 0, next());
    hyl_ref_grant(1, line, 4, G_M, 0, next());
    set_state(1, line, ST_M);
    load(1, line, 0x201);
    hyl_ref_retire(slice, 4, next());
    expect_clean();

    begin("WriteBack while a request for the line is active", inclusive);
    modified_at(0, line, 0x200, 0x202);
    hyl_ref_request(1, line, RS, 2, next());
    hyl_ref_alloc(slice, 2, next());
    hyl_ref_evict(0, line, 0, next());
    set_state(0, line, ST_I);
    hyl_ref_alloc(slice, 32, next());
    answer = reply(0, SHARED, FIN_I, 1, 1);
    snoop(slice, 2, line, &answer);
    hyl_ref_commit(slice, 2, line, RS, 1, G_E, 0x02, 1, 1, next());
    hyl_ref_grant(1, line, 2, G_E, 0, next());
    set_state(1, line, ST_E);
    load(1, line, 0x202);
    hyl_ref_retire(slice, 2, next());
    hyl_ref_commit(slice, 32, line, WB, 0, G_NONE, 0x02, 1, 1, next());
    hyl_ref_retire(slice, 32, next());
    set_state(1, line, ST_I);
    answer = reply(1, SHARED, FIN_I, 0, 0);
    request(2, line, RS, 3, &answer, 1, G_E, 0x04, 1, inclusive, 0x202);
    expect_clean();

    begin("WriteBack that arrives before a request", inclusive);
    modified_at(0, line, 0x200, 0x203);
    hyl_ref_evict(0, line, 0, next());
    set_state(0, line, ST_I);
    hyl_ref_request(1, line, RS, 2, next());
    hyl_ref_alloc(slice, 32, next());
    hyl_ref_alloc(slice, 2, next());
    hyl_ref_commit(slice, 32, line, WB, 0, G_NONE, 0x00, 0, 1, next());
    hyl_ref_retire(slice, 32, next());
    hyl_ref_commit(slice, 2, line, RS, 1, G_E, 0x02, 1, 1, next());
    hyl_ref_grant(1, line, 2, G_E, 0, next());
    set_state(1, line, ST_E);
    load(1, line, 0x203);
    hyl_ref_retire(slice, 2, next());
    expect_clean();

    begin("Snoop and the core's own request for one line", inclusive);
    exclusive_at(0, line, 0x200);
    set_state(0, line, ST_I);
    hyl_ref_request(1, line, RS, 2, next());
    hyl_ref_alloc(slice, 2, next());
    hyl_ref_request(0, line, RS, 3, next());
    hyl_ref_alloc(slice, 3, next());
    answer = reply(0, SHARED, FIN_I, 0, 0);
    snoop(slice, 2, line, &answer);
    hyl_ref_commit(slice, 2, line, RS, 1, G_E, 0x02, 1, 0, next());
    hyl_ref_grant(1, line, 2, G_E, 0, next());
    set_state(1, line, ST_E);
    load(1, line, 0x200);
    hyl_ref_retire(slice, 2, next());
    answer = reply(1, SHARED, FIN_S, 1, 0);
    snoop(slice, 3, line, &answer);
    hyl_ref_commit(slice, 3, line, RS, 0, G_F, 0x03, 0, 0, next());
    hyl_ref_grant(0, line, 3, G_F, 0, next());
    set_state(0, line, ST_F);
    load(0, line, 0x200);
    hyl_ref_retire(slice, 3, next());
    expect_clean();

    /* Victim V is held by cores 2 (S) and 3 (F). Core 0 misses on another
       line of the slice, and its entry back-invalidates V while core 4's
       request for V waits. */
    begin("Request for a line that is a locked victim", inclusive);
    {
        long long victim = pick_line(5, 1);
        long long miss = pick_line(5, 2);
        struct answer holders[2] = {{2, INV, FIN_I, 0, 0}, {3, INV, FIN_I, 0, 0}};

        shared_pair(2, 3, victim, 0x300);
        hyl_ref_request(0, miss, RS, 1, next());
        hyl_ref_alloc(slice, 1, next());
        hyl_ref_request(4, victim, RS, 2, next());
        hyl_ref_alloc(slice, 2, next());
        snoop(slice, 1, victim, &holders[0]);
        snoop(slice, 1, victim, &holders[1]);
        hyl_ref_commit(slice, 1, miss, RS, 0, G_E, 0x01, 1, 0, next());
        hyl_ref_grant(0, miss, 1, G_E, 0, next());
        set_state(0, miss, ST_E);
        load(0, miss, 0x400);
        hyl_ref_retire(slice, 1, next());
        hyl_ref_commit(slice, 2, victim, RS, 4, G_E, 0x10, 1, 0, next());
        hyl_ref_grant(4, victim, 2, G_E, 0, next());
        set_state(4, victim, ST_E);
        load(4, victim, 0x300);
        hyl_ref_retire(slice, 2, next());
    }
    expect_clean();

    begin("Back-invalidation of a victim held M keeps its data", inclusive);
    {
        long long victim = pick_line(5, 1);
        long long miss = pick_line(5, 2);
        struct answer holder = {2, INV, FIN_I, 1, 1};

        modified_at(2, victim, 0x300, 0x301);
        hyl_ref_request(0, miss, RU, 1, next());
        hyl_ref_alloc(slice, 1, next());
        snoop(slice, 1, victim, &holder);
        hyl_ref_commit(slice, 1, miss, RU, 0, G_E, 0x01, 1, 0, next());
        hyl_ref_grant(0, miss, 1, G_E, 0, next());
        set_state(0, miss, ST_E);
        load(0, miss, 0x400);
        hyl_ref_retire(slice, 1, next());
        request(4, victim, RS, 2, NULL, 0, G_E, 0x10, 1, 0, 0x301);
    }
    expect_clean();

    /* The victim's line is served before the miss that back-invalidated it
       commits: the model settles the victim at that commit */
    begin("Victim settled by the next commit on its line", inclusive);
    {
        long long victim = pick_line(5, 1);
        long long miss = pick_line(5, 2);
        struct answer holder = {2, INV, FIN_I, 0, 0};

        exclusive_at(2, victim, 0x300);
        hyl_ref_request(0, miss, RS, 3, next());
        hyl_ref_alloc(slice, 3, next());
        snoop(slice, 3, victim, &holder);
        request(4, victim, RS, 4, NULL, 0, G_E, 0x10, 1, 0, 0x300);
        hyl_ref_commit(slice, 3, miss, RS, 0, G_E, 0x01, 1, 0, next());
        hyl_ref_grant(0, miss, 3, G_E, 0, next());
        hyl_ref_retire(slice, 3, next());
    }
    expect_clean();

    /* Core 2 holds V in S and has an Upgrade in flight when V becomes the
       victim. Its pinned copy is invalidated, so the Upgrade finds its bit
       clear and is served with data. */
    begin("Victim back-invalidated with an Upgrade in flight", inclusive);
    {
        long long victim = pick_line(5, 1);
        long long miss = pick_line(5, 2);
        struct answer holders[2] = {{2, INV, FIN_I, 0, 0}, {3, INV, FIN_I, 0, 0}};

        shared_pair(2, 3, victim, 0x300);
        hyl_ref_request(2, victim, UP, 7, next());
        hyl_ref_request(0, miss, RS, 1, next());
        hyl_ref_alloc(slice, 1, next());
        snoop(slice, 1, victim, &holders[0]);
        hyl_ref_alloc(slice, 7, next());
        snoop(slice, 1, victim, &holders[1]);
        hyl_ref_commit(slice, 1, miss, RS, 0, G_E, 0x01, 1, 0, next());
        hyl_ref_grant(0, miss, 1, G_E, 0, next());
        hyl_ref_retire(slice, 1, next());
        hyl_ref_commit(slice, 7, victim, UP, 2, G_E, 0x04, 1, 0, next());
        hyl_ref_grant(2, victim, 7, G_E, 0, next());
        set_state(2, victim, ST_E);
        load(2, victim, 0x300);
        hyl_ref_retire(slice, 7, next());
    }
    expect_clean();

    begin("Back-invalidation that misses a holder", inclusive);
    {
        long long victim = pick_line(5, 1);
        long long miss = pick_line(5, 2);
        struct answer holder = {2, INV, FIN_I, 0, 0};

        shared_pair(2, 3, victim, 0x300);
        hyl_ref_request(0, miss, RS, 1, next());
        hyl_ref_alloc(slice, 1, next());
        snoop(slice, 1, victim, &holder);
        hyl_ref_commit(slice, 1, miss, RS, 0, G_E, 0x01, 1, 0, next());
    }
    expect_fault("back-invalidation");

    /* An entry parked on a locked set only shows as a long life */
    begin("Parked entry that retires within the bound", inclusive);
    hyl_ref_request(0, line, RS, 1, next());
    hyl_ref_alloc(slice, 1, next());
    while (now < BOUND - 10)
        next();
    hyl_ref_commit(slice, 1, line, RS, 0, G_E, 0x01, 1, 0, next());
    hyl_ref_grant(0, line, 1, G_E, 0, next());
    hyl_ref_retire(slice, 1, next());
    expect_clean();

    begin("Parked entry past the retirement bound", inclusive);
    hyl_ref_request(0, line, RS, 1, next());
    hyl_ref_alloc(slice, 1, next());
    while (now < BOUND + 10)
        next();
    expect_fault("lifetime");

    /* Memory ordering faults show up as stale data at the next load */
    begin("Read that overtakes the pending write of its line", inclusive);
    modified_at(0, line, 0x200, 0x204);
    eviction(0, line, WB, 0x00, 0, 1);
    request(1, line, RS, 2, NULL, 0, G_E, 0x02, 1, 0, 0x200);
    expect_fault("load by 1");

    begin("Two writes of one line that reach memory out of order", inclusive);
    modified_at(0, line, 0x200, 0x205);
    eviction(0, line, WB, 0x00, 0, 1);
    request(0, line, RU, 2, NULL, 0, G_E, 0x01, 1, 1, 0x205);
    store(0, line, 0x206);
    eviction(0, line, WB, 0x00, 0, 1);
    request(1, line, RS, 3, NULL, 0, G_E, 0x02, 1, 0, 0x205);
    expect_fault("load by 1");
}

/* Sequences the model must refuse */
static void wrong_sequences(int inclusive)
{
    long long line = pick_line(6, 0);
    int slice = hyl_ref_slice_of(line);
    struct answer answer;

    begin("Wrong grant", inclusive);
    request(0, line, RS, 1, NULL, 0, G_F, 0x01, 0, 0, 0x500);
    expect_fault("grant");

    begin("Wrong presence", inclusive);
    shared_pair(0, 1, line, 0x500);
    request(2, line, RS, 3, NULL, 0, G_F, 0x06, 0, 0, 0x500);
    expect_fault("presence");

    begin("Wrong exclusive bit", inclusive);
    request(0, line, RU, 1, NULL, 0, G_E, 0x01, 0, 0, 0x500);
    expect_fault("exclusive bit");

    begin("Dirty bit lost after a WriteBack from the owner", inclusive);
    modified_at(0, line, 0x500, 0x501);
    eviction(0, line, WB, 0x00, 0, 0);
    expect_fault("LLC dirty bit");

    begin("Dirty bit set by a clean fill", inclusive);
    request(0, line, RS, 1, NULL, 0, G_E, 0x01, 1, 1, 0x500);
    expect_fault("LLC dirty bit");

    begin("Missing snoop to the exclusive owner", inclusive);
    exclusive_at(0, line, 0x500);
    request(1, line, RS, 2, NULL, 0, G_F, 0x03, 0, 0, 0x500);
    expect_fault("snoops");

    begin("Snoop with no holder", inclusive);
    answer = reply(3, SHARED, FIN_I, 0, 0);
    request(0, line, RS, 1, &answer, 1, G_E, 0x01, 1, 0, 0x500);
    expect_fault("snoops");

    begin("SnpInv where SnpUnique is due", inclusive);
    modified_at(0, line, 0x500, 0x502);
    answer = reply(0, INV, FIN_I, 1, 1);
    request(1, line, RU, 2, &answer, 1, G_M, 0x02, 1, 0, 0x502);
    expect_fault("snoops");

    begin("Snoop to the forwarder after its bit was cleared", inclusive);
    shared_pair(0, 1, line, 0x500);
    eviction(1, line, EC, 0x01, 0, 0);
    answer = reply(1, SHARED, FIN_I, 0, 0);
    request(2, line, RS, 3, &answer, 1, G_F, 0x05, 0, 0, 0x500);
    expect_fault("snoops");

    begin("Clean forwarded data granted M", inclusive);
    shared_pair(0, 1, line, 0x500);
    {
        struct answer answers[2] = {{0, INV, FIN_I, 0, 0}, {1, UNIQUE, FIN_I, 1, 0}};
        request(2, line, RU, 3, answers, 2, G_M, 0x04, 1, 0, 0x500);
    }
    expect_fault("grant");

    begin("Commit before the snoop response", inclusive);
    exclusive_at(0, line, 0x500);
    hyl_ref_request(1, line, RS, 2, next());
    hyl_ref_alloc(slice, 2, next());
    hyl_ref_snoop(0, slice, 2, line, SHARED, next());
    hyl_ref_commit(slice, 2, line, RS, 1, G_E, 0x02, 1, 0, next());
    expect_fault("before snoop responses");

    begin("Snoop after the commit", inclusive);
    hyl_ref_request(1, line, RS, 2, next());
    hyl_ref_alloc(slice, 2, next());
    hyl_ref_commit(slice, 2, line, RS, 1, G_E, 0x02, 1, 0, next());
    hyl_ref_snoop(0, slice, 2, line, SHARED, next());
    expect_fault("snoop after commit");

    begin("Commit with no request", inclusive);
    hyl_ref_alloc(slice, 2, next());
    hyl_ref_commit(slice, 2, line, RS, 1, G_E, 0x02, 1, 0, next());
    expect_fault("origin");

    begin("WriteBack served that was never sent", inclusive);
    hyl_ref_alloc(slice, 33, next());
    hyl_ref_commit(slice, 33, line, WB, 1, G_NONE, 0x00, 0, 1, next());
    expect_fault("origin");

    begin("Commit in the wrong slice", inclusive);
    hyl_ref_request(0, line, RS, 1, next());
    hyl_ref_alloc((slice + 1) % 8, 1, next());
    hyl_ref_commit((slice + 1) % 8, 1, line, RS, 0, G_E, 0x01, 1, 0, next());
    expect_fault("home");

    begin("Delivered grant differs from the commit", inclusive);
    hyl_ref_request(0, line, RS, 1, next());
    hyl_ref_alloc(slice, 1, next());
    hyl_ref_commit(slice, 1, line, RS, 0, G_E, 0x01, 1, 0, next());
    hyl_ref_grant(0, line, 1, G_M, 0, next());
    expect_fault("state");

    begin("Data with err on a committed grant", inclusive);
    hyl_ref_request(0, line, RS, 1, next());
    hyl_ref_alloc(slice, 1, next());
    hyl_ref_commit(slice, 1, line, RS, 0, G_E, 0x01, 1, 0, next());
    hyl_ref_grant(0, line, 1, G_NONE, 1, next());
    expect_fault("err");

    begin("Err on forwarded data", inclusive);
    exclusive_at(0, line, 0x500);
    answer = reply(0, SHARED, FIN_S, 1, 0);
    request(1, line, RS, 2, &answer, 1, G_NONE, 0x01, 0, 0, NO_LOAD);
    expect_fault("grant");

    begin("Two writers", inclusive);
    exclusive_at(0, line, 0x500);
    set_state(1, line, ST_E);
    expect_fault("one writer");

    begin("Two forwarders", inclusive);
    shared_pair(0, 1, line, 0x500);
    set_state(0, line, ST_F);
    expect_fault("one F");

    begin("Holder missing from the presence", inclusive);
    exclusive_at(0, line, 0x500);
    set_state(2, line, ST_S);
    expect_fault("presence misses");

    begin("Store without ownership", inclusive);
    {
        svBitVecVal words[16];
        fill(words, 0x5ff);
        shared_pair(0, 1, line, 0x500);
        hyl_ref_store(0, line, words, next());
    }
    expect_fault("store by 0");

    begin("Load of stale data", inclusive);
    modified_at(0, line, 0x500, 0x503);
    answer = reply(0, SHARED, FIN_S, 1, 1);
    request(1, line, RS, 2, &answer, 1, G_F, 0x03, 0, 1, 0x500);
    expect_fault("load by 1");

    begin("Illegal snoop response", inclusive);
    shared_pair(0, 1, line, 0x500);
    answer = reply(1, INV, FIN_I, 1, 0);
    request(0, line, UP, 3, &answer, 1, G_E, 0x01, 1, 0, NO_LOAD);
    expect_fault("legal for SnpInv");

    begin("Alloc of a busy entry", inclusive);
    hyl_ref_alloc(slice, 7, next());
    hyl_ref_alloc(slice, 7, next());
    expect_fault("alloc");

    begin("Retire of a free entry", inclusive);
    hyl_ref_retire(slice, 7, next());
    expect_fault("retire");

    begin("Retire without a commit", inclusive);
    hyl_ref_alloc(slice, 7, next());
    hyl_ref_retire(slice, 7, next());
    expect_fault("no commit");

    begin("Request left without a grant at the end", inclusive);
    hyl_ref_request(0, line, RS, 1, next());
    hyl_ref_final();
    expect_fault("end of test");

    if (inclusive) {
        begin("Dirty SnpShared data not kept in the inclusive LLC", inclusive);
        modified_at(0, line, 0x500, 0x504);
        answer = reply(0, SHARED, FIN_S, 1, 1);
        request(1, line, RS, 2, &answer, 1, G_F, 0x03, 0, 0, 0x504);
        expect_fault("LLC dirty bit");
        begin("Dirty bit dropped on a line that cores still hold", inclusive);
        modified_at(0, line, 0x500, 0x505);
        answer = reply(0, SHARED, FIN_S, 1, 1);
        request(1, line, RS, 2, &answer, 1, G_F, 0x03, 0, 1, 0x505);
        answer = reply(1, SHARED, FIN_S, 1, 0);
        request(2, line, RS, 3, &answer, 1, G_F, 0x07, 0, 0, 0x505);
        expect_fault("LLC dirty bit");
    } else {
        begin("Dirty SnpShared data sent to memory on an LLC miss", inclusive);
        modified_at(0, line, 0x500, 0x504);
        answer = reply(0, SHARED, FIN_S, 1, 1);
        request(1, line, RS, 2, &answer, 1, G_F, 0x03, 0, 0, 0x504);
        expect_clean();
    }
}

/* I/O rows */
static void io_rows(int inclusive)
{
    long long line = pick_line(1, 0);
    int slice = hyl_ref_slice_of(line);
    struct answer answer = {0, ONCE, FIN_KEEP, 1, 1};

    begin("IoRead of a line held M leaves the owner in place", inclusive);
    modified_at(0, line, 0x600, 0x601);
    hyl_ref_alloc(slice, 9, next());
    snoop(slice, 9, line, &answer);
    hyl_ref_commit(slice, 9, line, IO_READ, 8, G_NONE, 0x01, 1, 0, next());
    hyl_ref_retire(slice, 9, next());
    eviction(0, line, WB, 0x00, 0, 1);
    request(1, line, RS, 2, NULL, 0, G_E, 0x02, 1, inclusive, 0x601);
    expect_clean();

    begin("IoWrite invalidates every private copy", inclusive);
    shared_pair(0, 1, line, 0x600);
    {
        struct answer answers[2] = {{0, INV, FIN_I, 0, 0}, {1, INV, FIN_I, 0, 0}};
        hyl_ref_alloc(slice, 9, next());
        snoop(slice, 9, line, &answers[0]);
        snoop(slice, 9, line, &answers[1]);
        hyl_ref_commit(slice, 9, line, IO_WRITE_FULL, 8, G_M, 0x00, 0, 1, next());
        hyl_ref_retire(slice, 9, next());
        request(2, line, RS, 2, NULL, 0, G_E, 0x04, 1, 1, 0x6ff);
    }
    expect_clean();

    begin("Partial IoWrite to a line held M", inclusive);
    modified_at(3, line, 0x600, 0x602);
    answer = reply(3, INV, FIN_I, 1, 1);
    hyl_ref_alloc(slice, 9, next());
    snoop(slice, 9, line, &answer);
    hyl_ref_commit(slice, 9, line, IO_WRITE_PART, 8, G_M, 0x00, 0, 1, next());
    hyl_ref_retire(slice, 9, next());
    request(2, line, RU, 2, NULL, 0, G_E, 0x04, 1, 1, 0x6fe);
    expect_clean();

    begin("IoWrite that leaves a core in the vector", inclusive);
    shared_pair(0, 1, line, 0x600);
    answer = reply(0, INV, FIN_I, 0, 0);
    hyl_ref_alloc(slice, 9, next());
    snoop(slice, 9, line, &answer);
    hyl_ref_commit(slice, 9, line, IO_WRITE_FULL, 8, G_M, 0x02, 0, 0, next());
    expect_fault("snoops");

    begin("IoWrite committed with grant E", inclusive);
    exclusive_at(0, line, 0x600);
    answer = reply(0, INV, FIN_I, 0, 0);
    hyl_ref_alloc(slice, 9, next());
    snoop(slice, 9, line, &answer);
    hyl_ref_commit(slice, 9, line, IO_WRITE_FULL, 8, G_E, 0x00, 0, 0, next());
    expect_fault("grant");

    begin("IoRead with a granted state", inclusive);
    hyl_ref_alloc(slice, 9, next());
    hyl_ref_commit(slice, 9, line, IO_READ, 8, G_E, 0x00, 0, 0, next());
    expect_fault("grant");
}

/* I/O data through the golden memory */
static void io_commit(long long line, int txn, const struct answer *answer, int presence,
                      int excl)
{
    int slice = hyl_ref_slice_of(line);

    hyl_ref_alloc(slice, 9, next());
    if (answer)
        snoop(slice, 9, line, answer);
    hyl_ref_commit(slice, 9, line, txn, 8, txn == IO_READ ? G_NONE : G_M, presence, excl,
                   txn != IO_READ, next());
    hyl_ref_retire(slice, 9, next());
}

static void io_cancel(long long line, int txn, const struct answer *answer)
{
    int slice = hyl_ref_slice_of(line);

    hyl_ref_alloc(slice, 9, next());
    if (answer)
        snoop(slice, 9, line, answer);
    hyl_ref_commit(slice, 9, line, txn, 8, G_NONE, 0x00, 0, 0, next());
    hyl_ref_retire(slice, 9, next());
}

static void io_data(int core, long long line, int op, int entry, unsigned value,
                    unsigned long long strobe, unsigned written)
{
    svBitVecVal old_words[16];
    svBitVecVal new_words[16];
    int byte;

    fill(old_words, value);
    fill(new_words, written);
    for (byte = 0; byte < 64; byte++) {
        if (strobe >> byte & 1) {
            old_words[byte / 4] &= ~(0xffu << (8 * (byte % 4)));
            old_words[byte / 4] |= new_words[byte / 4] & (0xffu << (8 * (byte % 4)));
        }
    }
    hyl_ref_request(core, line, op, entry, next());
    hyl_ref_alloc(hyl_ref_slice_of(line), entry, next());
    hyl_ref_commit(hyl_ref_slice_of(line), entry, line, op, core, G_E, 1 << core, 1, 1, next());
    hyl_ref_grant(core, line, entry, G_E, 0, next());
    set_state(core, line, ST_E);
    hyl_ref_load_check(core, line, old_words, next());
    hyl_ref_retire(hyl_ref_slice_of(line), entry, next());
}

static void io_data_rows(int inclusive)
{
    long long line = pick_line(2, 0);
    svBitVecVal words[16];
    struct answer answer = {3, INV, FIN_I, 1, 1};
    struct answer once = {0, ONCE, FIN_KEEP, 1, 1};
    int cancelled;

    begin("Partial I/O write merged into the M owner's data", inclusive);
    hyl_ref_io_watch();
    modified_at(3, line, 0x700, 0x702);
    fill(words, 0x7aa);
    hyl_ref_io_write(line, words, 0xff00ff, 1, next());
    io_commit(line, IO_WRITE_PART, &answer, 0x00, 0);
    io_data(2, line, RS, 2, 0x702, 0xff00ff, 0x7aa);
    expect_clean();

    begin("Partial I/O write that loses the owner's data", inclusive);
    hyl_ref_io_watch();
    modified_at(3, line, 0x700, 0x702);
    fill(words, 0x7aa);
    hyl_ref_io_write(line, words, 0xff00ff, 1, next());
    io_commit(line, IO_WRITE_PART, &answer, 0x00, 0);
    io_data(2, line, RS, 2, 0x700, 0xff00ff, 0x7aa);
    expect_fault("load by 2");

    begin("Two I/O writes of one line take effect in order", inclusive);
    hyl_ref_io_watch();
    fill(words, 0x7b0);
    hyl_ref_io_write(line, words, ~0ULL, 1, next());
    fill(words, 0x7b1);
    hyl_ref_io_write(line, words, 0xf0, 1, next());
    io_commit(line, IO_WRITE_FULL, NULL, 0x00, 0);
    io_commit(line, IO_WRITE_PART, NULL, 0x00, 0);
    io_data(1, line, RS, 2, 0x7b0, 0xf0, 0x7b1);
    expect_clean();

    begin("Cancelled partial I/O write leaves the line as it was", inclusive);
    hyl_ref_io_watch();
    io_commit(line, IO_READ, NULL, 0x00, 0);
    fill(words, 0x900);
    hyl_ref_io_read_check(line, words, ~0ULL, next());
    fill(words, 0x7aa);
    hyl_ref_io_write(line, words, 0xff00ff, 5, next());
    io_cancel(line, IO_WRITE_PART, NULL);
    cancelled = hyl_ref_io_write_done(5, next());
    request(1, line, RS, 2, NULL, 0, G_E, 0x02, 1, 0, 0x900);
    report(cancelled == 1 && hyl_ref_error_count() == errors_at_start,
           "cancelled write not counted, or applied");

    begin("Partial I/O write cancelled after dirty snoop data", inclusive);
    hyl_ref_io_watch();
    modified_at(3, line, 0x700, 0x702);
    fill(words, 0x7aa);
    hyl_ref_io_write(line, words, 0xff00ff, 5, next());
    io_cancel(line, IO_WRITE_PART, &answer);
    expect_fault("grant");

    begin("IoWriteFull cancelled", inclusive);
    hyl_ref_io_watch();
    fill(words, 0x7aa);
    hyl_ref_io_write(line, words, ~0ULL, 5, next());
    io_cancel(line, IO_WRITE_FULL, NULL);
    expect_fault("grant");

    begin("IoCommit that leaves the LLC copy clean", inclusive);
    hyl_ref_io_watch();
    fill(words, 0x7aa);
    hyl_ref_io_write(line, words, ~0ULL, 5, next());
    hyl_ref_alloc(hyl_ref_slice_of(line), 9, next());
    hyl_ref_commit(hyl_ref_slice_of(line), 9, line, IO_WRITE_FULL, 8, G_M, 0x00, 0, 0, next());
    expect_fault("LLC dirty bit");

    begin("IoRead that writes SnpOnce data into the LLC", inclusive);
    hyl_ref_io_watch();
    modified_at(0, line, 0x800, 0x801);
    hyl_ref_alloc(hyl_ref_slice_of(line), 9, next());
    snoop(hyl_ref_slice_of(line), 9, line, &once);
    hyl_ref_commit(hyl_ref_slice_of(line), 9, line, IO_READ, 8, G_NONE, 0x01, 1, 1, next());
    expect_fault("LLC dirty bit");

    begin("B of a burst with two committed line writes", inclusive);
    hyl_ref_io_watch();
    fill(words, 0x7d0);
    hyl_ref_io_write(line, words, ~0ULL, 6, next());
    hyl_ref_io_write(pick_line(3, 0), words, 0xf, 6, next());
    io_commit(line, IO_WRITE_FULL, NULL, 0x00, 0);
    io_commit(pick_line(3, 0), IO_WRITE_PART, NULL, 0x00, 0);
    report(hyl_ref_io_write_done(6, next()) == 0 && hyl_ref_error_count() == errors_at_start,
           "B of a committed burst");

    begin("B before the commit of every line write", inclusive);
    hyl_ref_io_watch();
    fill(words, 0x7d0);
    hyl_ref_io_write(line, words, ~0ULL, 7, next());
    hyl_ref_io_write(pick_line(3, 0), words, 0xf, 7, next());
    io_commit(line, IO_WRITE_FULL, NULL, 0x00, 0);
    hyl_ref_io_write_done(7, next());
    expect_fault("every line write committed");

    begin("IoWriteFull for a write with a partial strobe", inclusive);
    hyl_ref_io_watch();
    fill(words, 0x7c0);
    hyl_ref_io_write(line, words, 0x7fffffffffffffffLL, 1, next());
    io_commit(line, IO_WRITE_FULL, NULL, 0x00, 0);
    expect_fault("type");

    begin("IoWrite commit with no I/O write open", inclusive);
    hyl_ref_io_watch();
    io_commit(line, IO_WRITE_FULL, NULL, 0x00, 0);
    expect_fault("I/O write of the line open");

    begin("IoRead returns the owner's data at its SnpOnce", inclusive);
    hyl_ref_io_watch();
    modified_at(0, line, 0x800, 0x801);
    io_commit(line, IO_READ, &once, 0x01, 1);
    store(0, line, 0x802);
    fill(words, 0x801);
    hyl_ref_io_read_check(line, words, ~0ULL, next());
    expect_clean();

    begin("IoRead that returns a store made after its snoop", inclusive);
    hyl_ref_io_watch();
    modified_at(0, line, 0x800, 0x801);
    io_commit(line, IO_READ, &once, 0x01, 1);
    store(0, line, 0x802);
    fill(words, 0x802);
    hyl_ref_io_read_check(line, words, 0xffff0000ULL, next());
    expect_fault("I/O read line");

    begin("IoRead data that teaches the memory contents", inclusive);
    hyl_ref_io_watch();
    io_commit(line, IO_READ, NULL, 0x00, 0);
    fill(words, 0x900);
    hyl_ref_io_read_check(line, words, ~0ULL, next());
    request(1, line, RS, 2, NULL, 0, G_E, 0x02, 1, 0, 0x900);
    expect_clean();

    begin("I/O read data with no IoRead committed", inclusive);
    hyl_ref_io_watch();
    fill(words, 0x900);
    hyl_ref_io_read_check(line, words, ~0ULL, next());
    expect_fault("committed IoRead");

    begin("I/O write never committed", inclusive);
    hyl_ref_io_watch();
    fill(words, 0x910);
    hyl_ref_io_write(line, words, 0x1, 1, next());
    hyl_ref_final();
    expect_fault("end of test I/O write");
}

/* Maintenance walks: which lines an operation may commit, and how often */
#define MAINT_CLEAN 12
#define MAINT_FLUSH 13
#define MAINT_AGENT 9
#define SET_BITS 10

static void maint_commit(long long line, int txn)
{
    int slice = hyl_ref_slice_of(line);
    hyl_ref_alloc(slice, 7, next());
    hyl_ref_commit(slice, 7, line, txn, MAINT_AGENT, G_NONE, 0x00, 0, 0, next());
    hyl_ref_retire(slice, 7, next());
}

static void maint_walks(int inclusive)
{
    long long first = 0x4000;
    long long line;

    begin("Walk by address commits every line of its range once", inclusive);
    hyl_ref_maint_start(0, 1, first, first + 3, 0, 0, SET_BITS, next());
    for (line = first; line <= first + 3; line++)
        maint_commit(line, MAINT_CLEAN);
    hyl_ref_maint_done(next());
    expect_clean();

    begin("Walk by address that leaves a line out", inclusive);
    hyl_ref_maint_start(1, 1, first, first + 3, 0, 0, SET_BITS, next());
    for (line = first; line < first + 3; line++)
        maint_commit(line, MAINT_FLUSH);
    hyl_ref_maint_done(next());
    expect_fault("lines without a commit");

    begin("Walk by address that commits a line twice", inclusive);
    hyl_ref_maint_start(0, 1, first, first, 0, 0, SET_BITS, next());
    maint_commit(first, MAINT_CLEAN);
    maint_commit(first, MAINT_CLEAN);
    expect_fault("a second");

    begin("Maintenance commit outside the range", inclusive);
    hyl_ref_maint_start(1, 1, first, first + 63, 0, 0, SET_BITS, next());
    maint_commit(first + 64, MAINT_FLUSH);
    expect_fault("outside the range");

    begin("Clean committed during a flush", inclusive);
    hyl_ref_maint_start(1, 1, first, first + 63, 0, 0, SET_BITS, next());
    maint_commit(first, MAINT_CLEAN);
    expect_fault("maintenance commit");

    begin("Walk by sets at the threshold commits a line twice", inclusive);
    hyl_ref_maint_start(0, 1, first, first + 16383, 0, 0, SET_BITS, next());
    maint_commit(first + 5, MAINT_CLEAN);
    maint_commit(first + 5, MAINT_CLEAN);
    hyl_ref_maint_done(next());
    expect_clean();

    begin("Set-and-way commit outside the walked sets", inclusive);
    hyl_ref_maint_start(1, 0, 0, 0, 16, 31, SET_BITS, next());
    maint_commit(first + 16, MAINT_FLUSH);
    maint_commit(first + 32, MAINT_FLUSH);
    expect_fault("set outside");

    begin("Maintenance commit with no operation running", inclusive);
    maint_commit(first, MAINT_FLUSH);
    expect_fault("an operation running");

    begin("Walk form at the threshold", inclusive);
    report(hyl_ref_maint_by_address(first, first + 16382, SET_BITS) &&
               !hyl_ref_maint_by_address(first, first + 16383, SET_BITS) &&
               hyl_ref_maint_by_address(0x3ffffffffffLL, 0x3ffffffffffLL, SET_BITS),
           "walk form of ranges around 16,384 lines");
}

int main(void)
{
    int build;

    log_stream = tmpfile();
    if (!log_stream) {
        printf("TEST FAILED: no temporary file for the model's log\n");
        return 1;
    }
    hyl_ref_set_log(log_stream);
    for (build = 1; build >= 0; build--) {
        table_rows(build);
        meetings(build);
        wrong_sequences(build);
        io_rows(build);
        io_data_rows(build);
        maint_walks(build);
    }
    printf("%d checks, %d failed\n", checks, failures);
    if (failures || checks == 0) {
        printf("TEST FAILED\n");
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}

#endif
