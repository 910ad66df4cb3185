Protocol and pipeline models
============================

We checked the coherence protocol and the tag pipeline with two Murphi models
before trusting their RTL. Both are run by rumur, at the smallest size at
which requests collide, and ``make model`` runs each of them in both builds.
A run fails on any invariant or assertion violation, on a message that a state
does not expect, on a deadlock and on running past five minutes.

Message model
-------------

``model/hyl_protocol.m`` holds three L2 caches, the I/O bridge and one home
slice, all working on one line. The constant ``INCLUSIVE`` selects the build.
Each message class has its own channel per agent (request, response, snoop
response, snoop, downstream response, read data, and the bridge's request,
commit and response channels). Every channel slot is asserted empty before a
send, which also shows that one line never needs more than one message per
class and agent in flight.

The home keeps the line's ordered list. A request or eviction is moved from
its channel to the tail of the list, and only the head becomes active. Nothing
is refused. The home holds the LLC copy (valid, dirty, data), the presence
(core-valid vector, exclusive bit, forwarder), memory, and one active
transaction with its snoop count and data buffer. It decides by the
transaction table of the specification.

The L2s load, store, read, upgrade, and evict both silently (S, E, F) and
noisily (EvictClean, WriteBack). An L2 answers a snoop from its writeback
buffer copy when the line is there. The bridge issues I/O reads, full writes
and partial writes, one line operation at a time.

The line can also be chosen as a victim by a miss to another line of its set:

- Inclusive build: the LLC way is back-invalidated with SnpInv, dirty data
  goes to memory, and the fill writes the way with the other line or, after a
  failed memory read, as invalid.
- Non-inclusive build: the filter entry is back-invalidated with SnpInv, and
  separately the LLC way can be taken by another line's fill, which keeps it
  valid and locked from the victim read until the fill.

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
Every load sees the last write         every valid L2 copy is the newest version,
                                       and an I/O read returns it
Clean LLC copy                         equals memory, except in a way being replaced
No deadlock                            from every state all transactions can finish
                                       (liveness), and no state without a successor
=====================================  ==========================================

Pipeline model
--------------

``model/hyl_pipeline.m`` is cycle by cycle. One rule is one clock cycle. In
it the write stage and the decide stage act, the pipeline advances, the
arbiter picks at most one pass, and at most one external event fires (memory
data, snoop responses, IoReady, IoCommit or CompAck). Requests and the class
mask write are separate rules.

====================  ======================================================
Item                  Size
====================  ======================================================
Tracker entries       3, with ages and per-line lists
Sets                  2 in one tag bank and one data bank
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

The pass stages are arbitration, SRAM1, SRAM2, decide and write. The model
keeps these rules:

- No pass is arbitrated while a pass on the same set is in SRAM1, SRAM2 or
  decide. A pass in its write stage is allowed, because its write lands
  before the new pass reads.
- No pass is arbitrated while a pass on the same tag bank is in decide,
  because that pass writes in the new pass's SRAM1 cycle.
- A new-request pass may read its data bank in the two cycles after decide,
  and a completion or snoop-result pass may write it in the two cycles after
  its write stage. The arbiter reserves these cycles at arbitration, since it
  does not know yet whether a request will hit. Each launched access asserts
  that the bank is free.
- Priority is completions (fills, I/O commits), then snoop results, then new
  requests, among the passes that the rules above allow.
- The candidate mask (allowed by class or I/O mask and not locked) is
  registered at arbitration and used at decide.
- A new-request pass compares its line with the active entries at its first
  decide and, on a match, is appended to the line's list in that cycle.
- A hit on a way locked by another entry parks (way locked). A miss with no
  candidate parks (no allocatable way), and a core miss with no free memory
  read slot parks (memory slots). In the non-inclusive build a core request
  also needs the set's filter way.
- A park takes effect at the write stage. Retirements, memory read returns,
  class mask writes and grants are matched against every pass from SRAM1 to
  write, and a pass that would park for a reason whose event fired during its
  flight returns to arbitration.
- A request parks behind an older entry that waits for the same resource (a
  way of its set that both may use, the set's filter way, or a memory read
  slot).
- An I/O write takes a hit way or a victim from the I/O mask. The bridge sends
  the next I/O write only after the previous one's IoReady, and each write
  commits as soon as its IoReady arrives.

The invariants are one active entry per line, a way held by at most one
entry, a line in at most one way, no two passes on one set in flight, no data
bank collision, and the retirement bound. For the bound each entry counts the
grants of a resource that it waits for which go to a younger entry, and the
count must stay at zero (``OVERTAKE_BOUND``). An entry is therefore served
after the older waiters only, at most 31 of them in a 32-entry tracker.
Because every round restarts from reset once the tracker drains, a state in
which only the clock can move is a deadlock, and rumur's stuttering check
reports it.

Results
-------

The counts and times below were measured by ``make model`` on two threads,
on a machine shared with other jobs. The message model's liveness check takes
most of its time.

=================================  ============  ========
Run                                States        Time (s)
=================================  ============  ========
Message model, inclusive           1,862,678     75
Message model, non-inclusive       4,162,944     196
Pipeline model, inclusive          375,820       24
Pipeline model, non-inclusive      342,500       25
=================================  ============  ========

``make -C model old`` replays every superseded rule and expects the models to
fail. Each of those runs is a counterexample below.

Counterexamples
---------------

Each counterexample is kept as a constant in its model (set to true to
replay it) and as a directed top-level test case in ``dv/tests/cases``.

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
       newest data is lost. In the inclusive run an I/O read then returns old
       data.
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
     - ``model_filter_victim_replaced_way``
   * - ``OLD_IOREADY_WITHOUT_ERROR`` (both builds)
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

These rules were not fixed by the plan and are taken by both models. The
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
- A pass in flight uses the class mask it saw at arbitration.
- A grant to an entry that waited for a resource wakes the entries parked
  behind it on that set.

What the models leave out
-------------------------

The message model has one line, so it cannot show a fault that needs two
lines or full buffers. It leaves out credits and buffer depths (so the
deadlock between read data and evictions is excluded by rule 1 of the L2
rules and not checked), the separate data channel (data travels with its
header), the bridge's CompAck after an I/O read, ECC errors, memory write
errors, maintenance operations, and more than one I/O operation at a time.

The pipeline model has one tag bank and one data bank instead of four, no
replacement policy (any candidate may be the victim), one memory read slot
standing for the memory slots, snoop queue and writeback buffer parks, and
snoop-result passes standing for writeback passes in the middle priority. A
round has three requests and one mask write and starts from reset. With four
requests a round the inclusive run alone took over three minutes, which left
no room for the non-inclusive run. Requests arrive, and snoop and I/O events
fire, only in cycles with no pass in flight, while memory returns and CompAck
may fire in any cycle. The filter has one way per set.
