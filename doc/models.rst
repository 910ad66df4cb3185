Protocol and pipeline models
============================

We checked the coherence protocol, the core link's credits and the tag
pipeline with three Murphi models before trusting their RTL. All are run by
rumur, at the smallest size at which requests collide, and ``make model`` runs
each of them in both builds. A run fails on any invariant or assertion
violation, on a message that a state does not expect, on a deadlock and on
running past five minutes.

Message model
-------------

``model/hyl_protocol.m`` holds three L2 caches and one home slice, all
working on one line, and the I/O bridge or the maintenance walker in runs of
their own. The constant ``INCLUSIVE`` selects the build. Each message class
has its own channel per agent (request, response, snoop response, snoop,
downstream response, read data, and the bridge's request, commit and response
channels). Every channel slot is asserted empty before a
send, which also shows that one line never needs more than one message per
class and agent in flight.

The home keeps the line's ordered list. A request or eviction is moved from
its channel to the tail of the list, and only the head becomes active. Nothing
is refused. The home holds the LLC copy (valid, dirty, data), the presence
(core-valid vector, exclusive bit, forwarder), memory, and one active
transaction with its snoop count and data buffer. It decides by the
transaction table of the specification.

In the non-inclusive build a request can miss the LLC while its filter entry
shows holders that the table snoops: an exclusive owner or the forwarder for
ReadShared, and any other holder for ReadUnique and for an Upgrade whose
requester's bit is clear. Such a request takes and locks its fill way in the
step that starts it and sends its snoops instead of a memory read. Clean
snoop data is granted and fills the way. Dirty SnpShared data goes to
memory, as for any ReadShared whose line the LLC does not hold, and a
ReadUnique that grants M writes no LLC copy, so after dirty data the way
stays invalid. When no snoop returns data (the holder dropped the line
silently), the home reads memory, which may fail, and fills the way from it
or writes it invalid. A request whose table snoops nobody reads memory at
once. The RTL spreads this over several passes. Its request pass takes the
way, a ``FILL`` pass writes the line's tag into it as invalid and sends the
snoops, and dirty SnpShared data reaches memory through the writeback
buffer. The model does each of these in one step, because the line stays
with the request in between.

The L2s load, store, read, upgrade, and evict both silently (S, E, F) and
noisily (EvictClean, WriteBack). An L2 answers a snoop from its writeback
buffer copy when the line is there. The bridge issues I/O reads, full writes
and partial writes, one line operation at a time.

The line can also be chosen as a victim by a miss to another line of its set.
That miss sends its memory read in the same step as the SnpInvs, and its fill
waits for the last snoop response:

- Inclusive build: the LLC way is back-invalidated with SnpInv, dirty data
  goes to memory, and the fill writes the way with the other line or, after a
  failed memory read, as invalid.
- Non-inclusive build: the filter entry is back-invalidated with SnpInv. The
  same miss may also have picked the line's own LLC way for its fill. Then a
  dirty LLC copy goes to memory at once, the snoop data goes to memory too,
  and the fill writes the way with the other line or, after a failed read, as
  invalid. Otherwise the snoop data goes into the line's LLC way when the
  line is present there, and to memory when it is not. Separately,
  the LLC way can be taken by another line's fill, which keeps it valid and
  locked from the victim read until the fill.

The maintenance walker issues one clean or flush at a time. Each is appended
to the line's list like a request and acts by the maintenance transaction
table of the specification on the state it finds when it starts. The walk
itself (visits, repeated visits to locked ways, the tracker reservation) is
not modeled, so a transaction can arrive at any point of the traffic.

The model is run in three configurations per build. Every run has the core
traffic and the back-invalidations, and two of them add an agent with fewer
cores, because with three cores neither of them finished within five
minutes:

===============  =====  ===================================================
Run              Cores  Added agent
===============  =====  ===================================================
(base)           3      none
``io``           2      the I/O bridge
``maintenance``  2      the maintenance walker
===============  =====  ===================================================

Memory reads can fail at every point where the home reads memory. Data is
tracked against the last write in coherence order. Each copy (caches,
writeback buffers, messages, home buffer, LLC, memory) is marked as the newest
version, an older one, or garbage. Only equality with the newest version is
ever checked, so this is exact.

=====================================  ==========================================
Property                               Checked as
=====================================  ==========================================
At most one writer or many readers     E or M in one L2 means I in every other
At most one F                          invariant
Presence covers every holder           every L2 in S, E, F or M has its bit set,
                                       and an E or M holder is the exclusive owner
Inclusion (inclusive build)            a non-empty vector means an LLC copy
Dirty data is never dropped            the newest version is in memory, a dirty
                                       LLC line, an M line or a dirty copy in flight
Clean and flush                        when a flush retires, memory holds the
                                       newest version and no L2 holds the line.
                                       When a clean retires, the LLC copy is
                                       clean and memory holds the newest version,
                                       unless the owner wrote after its SnpOnce
                                       answer
Every load sees the last write         every valid L2 copy is the newest version,
                                       and an I/O read returns it
Clean LLC copy                         equals memory, except in a way being replaced
No deadlock                            from every state all transactions can finish
                                       (liveness), and no state without a successor
=====================================  ==========================================

Credit model
------------

A deadlock between read data and evictions needs two lines and full
buffers, which the message model does not have. ``model/hyl_credits.m``
therefore holds two L2 caches, one home slice and two lines, and keeps only
what decides whether messages can move. Every channel has one slot per class
and core, shared by both lines, so a message waits whenever its sender has no
credit. The home keeps a list and one active transaction per line, and sends
snoops, read data and WbAck only when the core's slot is free.

Each L2 has one way for the two lines and one reply buffer. It follows the
L2 rules of the specification. A request is sent only while the reply buffer
is free and no other request is outstanding, and read data is always taken
into the reply buffer, acknowledged with CompAck at once, and moved into the
way once the way is free. A line in the reply buffer counts as held, so a
snoop finds it there. An L2 has at most one eviction outstanding until its
WbAck and requests no line whose eviction is unacknowledged. Clean lines
leave with EvictClean only, so every eviction needs a credit.

The home serves ReadShared (SnpShared to an exclusive owner), ReadUnique
(SnpUnique to every other holder), WriteBack and EvictClean, and can
back-invalidate a line with SnpInv as the victim of another line's miss. In
the inclusive build any line can be the victim, and in the non-inclusive build
only a line with holders (a filter entry). The builds differ in nothing
else here.

Traffic comes in rounds of two requests per core and one back-invalidation,
and each round starts from reset once every transaction has retired, every
eviction has its WbAck and every reply buffer is empty. A state in which
nothing can move is therefore a deadlock, and rumur's stuttering check
reports it. The model checks one writer or many readers, presence covering
every holder, the E or M holder being the recorded owner, and at most one
line per way besides the reply buffer. It tracks no data values, since the
message model checks data.

Pipeline model
--------------

``model/hyl_pipeline.m`` is cycle by cycle. One rule is one clock cycle. In
it the write stage and the decide stage act, the pipeline advances, the held
candidate is granted into SRAM1, pre-select picks at most one new candidate,
and at most one external event fires (memory data, snoop responses, IoReady,
IoCommit or CompAck). Requests and the class mask write are separate rules.

====================  ======================================================
Item                  Size
====================  ======================================================
Tracker entries       3, with ages and per-line lists
Sets                  2 in one tag bank. They share one data bank, except
                      in the ``banks`` run, where each has its own.
Ways                  2 per set
Lines                 3 in set 0 (they compete for its two ways), 1 in set 1
Classes               2. Class 0 may use both ways, class 1 one way. The mask
                      write moves class 1 to the other way.
I/O mask              both ways of the set
Memory read slots     1
Filter                one way per set, non-inclusive build only
Traffic               rounds of 3 requests and one mask write, each round
                      starting from reset
====================  ======================================================

The pass stages are pre-select, grant, SRAM1, SRAM2, decide and write.
Pre-select picks a candidate from the state at the start of the cycle and
holds it in the candidate register for one cycle. The grant then moves the
candidate into SRAM1 and decides nothing else. The RTL drops a candidate whose
requester no longer wants a pass, but in the model a requester's want changes
only at its own write stage, so the model asserts that every candidate is
granted. The model keeps these rules:

- Pre-select skips a requester whose set is the set of the held candidate or
  of the pass in SRAM1 or SRAM2. These are exactly the passes still in flight
  when the pick reaches SRAM1, so no two passes of one set are ever in SRAM1
  to write together.
- Nothing is picked while a pass is in SRAM2, because that pass writes the
  tag bank in the pick's SRAM1 cycle and the model has one tag bank.
- A new-request pass may read its data bank in the two cycles after decide,
  and a completion or snoop-result pass may write it in the two cycles after
  its write stage. Pre-select reserves these cycles before the pick, counting
  the held candidate as granted, since it does not know yet whether a request
  will hit. Each launched access asserts that the bank is free.
- Data reads are commanded at least two cycles apart whatever their banks,
  and so are data writes, because each moves its two beats through one
  buffer port (the command-slot rule). New-request passes count as reads and
  the other passes as writes. Pre-select skips a requester whose pass
  commands the same kind as the held candidate, since only the candidate
  commands in the cycle before the pick's, and each launched access asserts
  that its port is free. With one data bank the bank rule already keeps such
  commands apart, so the ``banks`` run gives set 1 a data bank of its own to
  check this rule.
- Priority is completions (fills, I/O commits), then snoop results, then new
  requests, among the requesters that the rules above allow. Within a class
  the pick is free, which covers every order a round-robin pointer can give.
- The candidate mask (allowed by class or I/O mask and not locked) is taken
  at pre-select and used at decide. The RTL forms it a cycle later, in SRAM1.
  We take it at the earlier point because a way freed or a mask written
  while the pass is the candidate then leaves the mask stale, which is the
  case that the candidate's wake match has to cover.
- A new-request pass compares its line with the active entries at its first
  decide and, on a match, is appended to the line's list in that cycle.
- A hit on a way locked by another entry parks (way locked). A miss with no
  candidate parks (no allocatable way), and a core miss with no free memory
  read slot parks (memory slots). In the non-inclusive build a core request
  also needs the set's filter way.
- A park takes effect at the write stage. Retirements, memory read returns,
  class mask writes and grants are matched against the held candidate and
  every pass from SRAM1 to write, and a pass that would park for a reason
  whose event fired while it was the candidate or in flight returns to
  arbitration.
- A request parks behind an older entry that waits for the same resource (a
  way of its set that both may use, the set's filter way, or a memory read
  slot).
- An I/O write takes a hit way or a victim from the I/O mask. The bridge sends
  the next I/O write only after the previous one's IoReady, and each write
  commits as soon as its IoReady arrives.
- An I/O write wants to retire from the cycle after its commit pass's write
  stage, and its IoDone is taken to leave at once. It retires through the
  registered retirement pick. In every cycle the pick is loaded from the
  entries that want to retire at the start of the cycle, leaving out the
  entry it holds. The pick retires its entry in the next cycle unless a
  CompAck retires another entry in that cycle. A pick that has lost a cycle
  in this way retires in the next one, and any CompAck waits for that cycle
  (the patience rule). The model has no round-robin order for the pick,
  because at its size a pick never has two candidates, which it asserts.

The invariants are one active entry per line, a way held by at most one
entry, a line in at most one way, no two passes on one set from SRAM1 to
write, no data bank or command port collision, at most one retirement per
cycle (the retirement hook names one entry), a retirement pick that names an
entry that wants to retire, the waiting bound, the retirement bound and the
retirement pick's bound.
For the waiting bound each entry counts the cycles in which it wants a pass
and is neither the candidate nor in flight, and the count must not exceed 16
(``WAIT_BOUND``). Since the pick within a class is free, the bound holds for
the RTL's round-robin too, at the model's size. With a bound of 15 the
model finds a request that waits while two other requests to its set each
take a new-request pass and a fill pass. For the retirement bound each entry
counts the grants of a resource that it waits for which go to a younger
entry, and the count must stay at zero (``OVERTAKE_BOUND``). An entry is
therefore served after the older waiters only, at most 31 of them in a
32-entry tracker. For the retirement pick's bound each committed I/O write
counts the cycles in which it wants to retire and does not, and the count
must not exceed 2 (``RETIRE_BOUND``), one cycle to load the pick and one lost
to a CompAck. With a bound of 1 the model finds a pick that loses its first
cycle to a CompAck. The bound fails whenever a pick can be held off for a
second cycle, so it also fails when a retirement can wait for ever. In the
32-entry tracker the bound checker asserts 65 cycles instead.
Because every round restarts from reset once the tracker drains, a state in
which only the clock can move is a deadlock, and rumur's stuttering check
reports it.

Results
-------

The counts and times below were measured by one run of ``make model`` after
the non-inclusive miss was changed to snoop first and to leave its way
invalid after dirty snoop data. Each run had two threads and the runs went
one at a time, while other jobs kept the eight cores busy (load average
about 19), so the times are well above those of an idle machine. The whole
of ``make model`` took 407 s, compilation included.

===================================================  ==========  ============  ========
Run                                                  States      Rules fired   Time (s)
===================================================  ==========  ============  ========
Message model, inclusive                             116,943     356,127       6.4
Message model, non-inclusive                         311,347     1,055,063     20.6
Message model with I/O, inclusive                    88,955      270,418       3.3
Message model with I/O, non-inclusive                215,709     707,038       8.9
Message model with maintenance, inclusive            45,935      124,476       1.5
Message model with maintenance, non-inclusive        106,823     310,620       4.0
Credit model, inclusive                              620,502     2,504,263     27.3
Credit model, non-inclusive                          547,346     2,189,721     25.2
Pipeline model, inclusive                            589,804     1,370,531     66.1
Pipeline model, non-inclusive                        578,953     1,287,204     64.6
Pipeline model with two data banks, inclusive        587,127     1,366,950     66.6
===================================================  ==========  ============  ========

In the non-inclusive message model a filter victim's dirty data waits in the
writeback buffer entry until its home step, as in the RTL, which adds about a
thousand states to each non-inclusive run. The candidate stage and the
waiting bound took the two pipeline runs from 375,820 and 342,500 states to
559,278 and 547,929, and the retirement pick and the command ports took
them to the counts above. With one data bank the command-slot rule never
refuses a pick that the bank rule allows, because the held candidate's bank
window always meets that of a pick with the same kind of command. The
snoop-first miss took the non-inclusive message model runs from 300,083,
208,795 and 104,223 states to the counts above, and the inclusive runs did
not change. A first version of it wrote dirty SnpShared data into the way as
dirty, and that version reached the same counts in the base and I/O runs
and 107,538 states with maintenance.

``make -C model old`` replays every superseded rule and expects the models to
fail. Each of its twelve runs failed as expected, in 311 s in all, and each
is a counterexample below. After the two-cycle arbiter was added, and again
after the retirement pick and the command-slot rule were added, only its
three pipeline runs were repeated, and each still failed as expected. After
the snoop-first miss was added, its eight message model runs were repeated
(54 s), and each still failed as expected. The non-inclusive run of
``OLD_WB_BUFFER_CLEAN`` can now also stop on a second trace, through the
snoop-first miss, because which error two threads reach first varies from
run to run. Both traces are given below.

The new rules of the pipeline model and the snoop-first miss of the message
model were checked by planting a fault in a scratch copy of the model, one
fault per copy, and the model failed on every copy.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Fault
     - Run
     - Failure found
   * - Patience rule off. A CompAck is taken while a pick that has lost a
       cycle waits.
     - inclusive
     - An I/O write's pick loses two cycles in a row to the CompAcks of two
       core requests, and the retirement pick's bound fails.
   * - The pick retires also in a cycle in which a CompAck retires another
       entry.
     - inclusive
     - An I/O write and a core request retire in one cycle, and the
       assertion of one retirement per cycle fails.
   * - No command-slot rule.
     - ``banks``
     - A fill on one set and an I/O commit on the other write the data array
       in consecutive cycles, and the command port assertion fails.
   * - The snoop-first miss never reads memory. When no snoop returns data,
       it grants from its fill way.
     - non-inclusive
     - A gets E and drops it silently, and another line's fill replaces the
       line's LLC way. B's ReadShared snoops A, gets no data, and is granted
       the fill way's old contents, which are also written into the way as
       the clean LLC copy, so the clean copy no longer matches memory.
   * - Dirty SnpShared data fills the way as clean and is not written to
       memory.
     - non-inclusive
     - A gets E and stores, and the line's LLC way is replaced. B's
       ReadShared snoops A, and A's dirty data is written into the fill way
       as clean, so the clean copy no longer matches memory and the way's
       next replacement would drop the newest data.
   * - A ReadUnique that grants M fills the way clean.
     - non-inclusive
     - A gets E and stores, and the line's LLC way is replaced. B's
       ReadUnique snoops A, is granted M with A's dirty data, and the data
       is also written into the fill way as clean, so the clean copy no
       longer matches memory.

Writing dirty SnpShared data into the way as dirty, in a fourth copy, loses
no data and passes. The model therefore catches a clean fill after an M
grant, but not a dirty fill after SnpShared data, where the specification's
rule and not correctness decides.

Counterexamples
---------------

Each counterexample is kept as a constant in its model (set to true to
replay it) and, where the last column names one, as a directed top-level test
case in ``dv/tests/cases``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Rule replayed
     - Trace
     - Fix
     - Test case
   * - ``OLD_WB_BUFFER_CLEAN`` (both builds)
     - A gets E, stores and sends WriteBack. The line is back-invalidated as a
       victim, and A answers SnpInv from its writeback buffer without the dirty
       flag. The home places no data and drops the WriteBack as stale, so the
       newest data is lost. In the non-inclusive build the run can also
       stop on a second trace: the line's LLC way is replaced, B's
       ReadShared snoops A, and A's answer from its writeback buffer fills
       B's way as clean while memory holds older data.
     - Snoop data from a writeback buffer carries the dirty flag.
     - ``model_wb_buffer_dirty_flag``
   * - ``OLD_SNPONCE_CHANGES_PRESENCE`` (inclusive)
     - A holds E. An I/O read's SnpOnce response reports S, the home clears
       the exclusive bit, and A is an E holder that is not the recorded owner.
     - A SnpOnce response never changes presence.
     - ``model_snponce_owner_presence``
   * - ``OLD_SNPONCE_BUFFER_ANSWERS_I`` (inclusive)
     - B holds M and sends WriteBack. An I/O read's SnpOnce is answered from
       B's writeback buffer with final state I, the home drops B from the
       presence, and the WriteBack is dropped as stale, so the newest data is
       lost.
     - Same rule. It also applies to answers from the writeback buffer.
     - ``model_snponce_writeback_buffer``
   * - ``OLD_VICTIM_KEPT_ON_READ_ERROR`` (inclusive)
     - A holds M. The line is back-invalidated for another line's miss and its
       dirty data goes to memory. That miss's memory read fails, nothing is
       filled, and the stale LLC copy stays valid.
     - The fill always writes the victim way, as invalid after a read error.
     - ``model_victim_fill_read_error``
   * - ``OLD_SNOOP_DATA_INTO_REPLACED_WAY`` (non-inclusive)
     - A holds M over an older clean LLC copy. The filter entry is
       back-invalidated while another fill holds the line's LLC way. A's dirty
       data is written into that way, and the fill overwrites it.
     - The filter victim locks the line's LLC way until its data is placed. If
       a fill already holds that way, the data goes to memory.
     - ``model_filter_victim_replaced_way`` (its second run)
   * - ``OLD_VICTIM_DATA_INTO_OWN_FILL_WAY`` (non-inclusive)
     - A reads the line with ReadUnique, the LLC fills it clean, and A
       stores. A miss to another line takes the line's filter entry as its
       victim and the line's LLC way for its own fill, and sends its memory
       read with the SnpInv. A answers with dirty data, which is written into
       the LLC way, and the miss's fill then overwrites it.
     - The victim's dirty data goes to memory whenever a fill holds the
       line's LLC way, the requester's own fill included.
     - ``model_filter_victim_replaced_way`` (its first run)
   * - ``OLD_READ_DATA_WAITS_FOR_EVICTION`` (credit model, inclusive)
     - A and B read lines X and Y, and A stores to X. A asks for Y with
       ReadUnique and evicts X with WriteBack. X is back-invalidated and A
       answers from its writeback buffer. B stores to Y, evicts Y with
       WriteBack and asks for X with ReadShared. The home grants Y to A and X
       to B. Neither L2 takes its read data, since each waits for the WbAck
       of its eviction, and each WriteBack waits in its line's list behind
       the other core's unacknowledged grant.
     - An L2 reserves its reply buffer before it requests, takes read data
       without waiting for an eviction, and sends CompAck at once.
     - ``t_crossed_evictions``
   * - ``OLD_IOREADY_WITHOUT_ERROR`` (inclusive)
     - A partial I/O write misses, its memory read fails, and the line comes
       back without an error flag. The bridge merges and commits garbage.
     - The current line carries ``err``. The bridge sends IoCancel, no data is
       written, and the entry retires on IoCancel.
     - ``model_io_partial_read_error``
   * - ``OLD_IO_COMMIT_IN_ORDER``
     - A core miss fills X. I/O write W1 to X waits behind it, and a younger
       W2 with the same ID takes X's way as its victim. W1 parks on the locked
       way and W2 waits for W1's commit.
     - One unacquired write per ID, and each write commits on its own IoReady.
     - ``model_io_commit_order``
   * - ``OLD_NO_WAKE_MATCH_IN_FLIGHT``
     - A core miss decides to park for the memory read slot. The slot is
       freed while the pass is in its write stage, and the pass parks with no
       further wake.
     - Wake events are matched against passes in flight.
     - ``model_wake_in_flight``
   * - ``OLD_NO_AGE_ORDER``
     - An entry waits for the memory read slot. The slot is freed while a
       younger request's pass is in flight, and the younger one takes it.
     - A request parks behind an older waiter for the same resource.
     - ``model_memory_slot_age_order``

Two more traces came from the first drafts of the model itself and show
decisions rather than design faults. An I/O read whose owner held E answered
SnpOnce without data, and the owner then stored before the home used the
LLC copy. We order the I/O read at the owner's answer, so the store is later
and the read is correct. The first Upgrade rule dropped the requester's own
bit like the other requests did, which would turn every Upgrade into a
ReadUnique, so the Upgrade row keeps it.

Decisions
---------

These rules were not fixed by the architecture plan (Hauyne LLC
architecture) and are taken by the models. The
specification states them.

- The requester's own bit is dropped from presence for every request except
  Upgrade. An Upgrade pins the line, so its bit is set exactly when the
  requester still holds the line.
- A SnpOnce response never changes presence, whatever its final state, also
  when it is answered from a writeback buffer.
- An I/O read is ordered at the owner's SnpOnce answer, or at its own pass
  when there is no exclusive owner.
- ReadShared grants E when no other holder remains after the snoops.
- A WriteBack from a core that is not the owner clears that core's bit.
- Read data with ``err`` is still followed by CompAck, and the entry retires
  on it.
- Dirty data returned to an I/O write's SnpInv is placed (LLC if present, else
  memory) before IoReady, so a cancelled write loses nothing.
- Dirty data returned to a back-invalidation of an inclusive LLC victim goes
  to memory through the reserved writeback buffer entry, never into the
  victim's own way.
- In the non-inclusive build, when a miss picks its filter victim's own LLC
  way for its fill and that copy is dirty, the LLC copy is written to memory
  first, and the victim's snoop data is written after it. The second write of
  the line waits for the first one's response.
- A failed memory read of a miss with a filter victim still completes the
  back-invalidation. The filter entry is freed, the victim's dirty data is
  placed as without the error, and the fill writes its way invalid.
- A maintenance transaction waits, like a request, while its line's LLC way
  is locked by another line's fill or by a back-invalidation.
- A clean is ordered at the owner's SnpOnce answer. A store that the owner
  makes after answering is later in coherence order and need not reach memory.
  An M owner keeps M, the LLC copy (when present) takes the owner's data and is
  left clean, and the owner's later WriteBack is accepted as the owner's.
- A flush is ordered after the last answer to its SnpInvs. Requests behind
  it in the line's list find no holder and no LLC copy.
- A line that an L2 has taken into its reply buffer and acknowledged is held
  by that L2 as far as snoops go, before it is installed in a way.
- The home sends snoops, read data and WbAck only when the core has a credit
  in that class, and a transaction waits for the credit while it stays the
  line's active transaction. Snoops for different lines to one core leave in
  any order.
- A pass in flight uses the class mask it saw at arbitration.
- A grant to an entry that waited for a resource wakes the entries parked
  behind it on that set.

What the models leave out
-------------------------

The message model has one line, so it cannot show a fault that needs two lines
or full buffers. For the snoop-first miss it has the fill way only as a lock
on the line's own fill. The line that the way held, its writeback to memory
before the snoops, and the path of dirty SnpShared data through the way and
the writeback buffer are left out. It leaves out credits and buffer depths,
the separate data channel (data travels with its header), the bridge's CompAck
after an I/O read, ECC errors, memory write errors, and more than one I/O
operation at a time. The I/O bridge and the maintenance walker are never in
one run, and the runs that have them have two cores. With the I/O bridge and
three cores, the non-inclusive run took 281 s on the shared machine even
without the parallel memory read, which left no room. The walk of a
maintenance operation is left out, and a clean or flush is one transaction on
the line.

The credit model leaves out data values, the F state, Upgrade, the I/O
bridge, maintenance, memory read errors and the LLC contents. Each channel
has one credit per core, which is the smallest depth, and an L2 has one way
and one reply buffer. Rounds have two requests per core and one
back-invalidation. With two lines it shows the deadlock of the superseded L2
rule, and it does not show deadlocks that need three or more lines. An L2
that sends requests without reserving its reply buffer, but takes read data
once its eviction has left, was also run at this size and did not deadlock.

The pipeline model has one tag bank instead of four and one data bank (two in
the ``banks`` run), no replacement policy (any candidate may be the victim),
one memory read slot standing for the memory slots, snoop queue and writeback
buffer parks, and snoop-result passes standing for writeback passes in the
middle priority. A round has three requests and one mask write and starts
from reset. With four requests a round the inclusive run alone took over
three minutes, which left no room for the non-inclusive run. Requests arrive,
and snoop and I/O events fire, only in cycles with no candidate and no pass
in flight, while memory returns and CompAck may fire in any cycle. The filter
has one way per set.

Pre-select has no round-robin pointers, since the free pick within a class
covers them. It also leaves out the writebacks' reserved share and their
yield to a read, and the scan and its patience rule, because the model has no
writeback passes and no scans. The retirement pick competes with CompAck
only, since the model has no writeback slots and no maintenance entries, and
IoDone leaves in the cycle of the commit pass's write stage instead of
waiting for the response sender.
