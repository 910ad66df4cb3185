Hauyne LLC design
=================

Hauyne is built from a fabric (``hyl_fabric``) that joins nine agents to
eight slices (``hyl_slice``), two AXI4 memory masters (``hyl_axi_mem_port``)
of four slices each, the coherent I/O bridge (``hyl_io_bridge``) and the APB
register block (``hyl_apb_regs``), all under ``hyl_llc_top``. The cores are agents 0 to 7
and the bridge is agent 8. Everything runs on one clock with one synchronous
reset. What the ports and registers show is fixed by the Hauyne LLC interface
specification, which this text does not repeat. Here we explain how the RTL
gets there, where the work happens cycle by cycle, and what it costs in flops
and SRAM.

Shared widths, opcodes and flit layouts live in ``rtl/include/hyl_defs.vh``.
``rtl/hyl_llc.f`` lists the design for synthesis and ``rtl/hyl_llc_sim.f``
adds the SRAM simulation models and defines ``HYL_SIM``, the one macro that
admits the simulation-only code of the RTL (the bit-flip hooks of the SRAM
wrappers and the data array). Synthesis and lint never define it, and
``make elab`` checks that the elaborated netlist holds none of that code.
Handshakes, queues and invariants are checked by SystemVerilog checkers under
``dv/checkers``, bound to the units from outside the RTL.

Slice
-----

A slice owns 1 MiB of the cache, 1,024 sets of 16 ways, split into four
banks by set[1:0] (PA[7:6]). It contains the following units.

================  ========================================  ==================================================
Unit              Modules                                   Job
================  ========================================  ==================================================
Tracker           ``hyl_tracker``, ``hyl_tracker_entry``,   32 request entries, 8 writeback slots, line lists,
                  ``hyl_tracker_lists``,                    wait queues, read-data and response senders
                  ``hyl_tracker_send``
Tag pipeline      ``hyl_tag_pipe``, ``hyl_tag_arb``,        Pass arbitration, tag and replacement SRAMs,
                  ``hyl_tag_front``, ``hyl_tag_lookup``,    compare, decide, write, victim re-read
                  ``hyl_tag_write``
Replacement       ``hyl_repl``                              RRPV update, DRRIP selector, victim choice
Coherence engine  ``hyl_coh_engine``, ``hyl_coh_decode``,   Action per pass, presence update, snoop job queue
                  ``hyl_presence``
Snoop filter      ``hyl_snoop_filter``                      Private-line presence of the non-inclusive build
Data array        ``hyl_data_array``                        Four SECDED banks of line data
Data buffer       ``hyl_data_buffer``                       48 line slots in register-file macros
Memory handler    ``hyl_mem_handler``                       Memory reads, writeback buffer, pending writes
================  ========================================  ==================================================

``hyl_slice`` holds the tracker, the data array and buffer, the memory
handler, the maintenance walker, the event pulses and the verification hooks.
The tag pipeline, the coherence engine, the replacement logic and the tag and
replacement SRAMs sit one level down in ``hyl_slice_pipe`` (instance
``u_pipe``), so the slice file stays short. The ports of ``hyl_slice_pipe``
carry the tag pipeline's own port names, and a new signal between the tracker
and the tag pipeline is passed through it under the same name. Hierarchical
paths into these units therefore start with ``u_slice.u_pipe``, for example
``u_slice.u_pipe.u_tag_pipe.u_arb``.

The READ_HIT and READ_MISS pulses come from a request's commit, with the LLC
lookup of that pass. A request may decide more than once, after a park or a
filter victim, but it commits exactly once, and its line cannot enter or
leave the LLC between its last decision and the commit, so the count needs
no flop.

A transaction is a short series of passes through the tag pipeline. Between
passes it sits in its tracker entry and waits for events (snoop responses,
memory data, a predecessor retiring). Every decision that reads or writes
line state is taken in a pass, and no two passes on one set are in the
pipeline at the same time, so the pipeline needs no bypass.

Tracker and line lists
~~~~~~~~~~~~~~~~~~~~~~

Requests enter a free entry straight from the fabric's slice input register.
The slice raises ``s_req_ready`` only while an entry is free, so the fabric's
ingress FIFO is the only queue in front of the tracker. The lowest free index
is taken. An entry's index is also its data buffer slot (0 to 31) and the
low five bits of its memory read ID.

WriteBack and EvictClean headers go to writeback slots 32 to 39, one per
core, and a slot's index is also its buffer slot for the incoming line. The
L2 keeps at most one eviction outstanding per slice, so a core's slot is
free when its next eviction arrives, and the slice holds its response input
otherwise. A slot asks for its pass once both data beats are in (an
EvictClean has no data).

An entry holds the line address, requester, txid, opcode, class of service,
the way it holds, its writeback buffer index, a snoop response counter, flags
for the snoop results and for its victim, and its state.

===================  =======================================================
State                Meaning
===================  =======================================================
``FREE``             Unused
``READY``            Wants a pass
``LINE``             Waits in its line list for its predecessor to retire
``PARKED``           Waits in a resource queue (set, writeback buffer, snoop
                     queue)
``ACTIVE``           Running, in phase ``SNOOP``, ``MISS`` or ``GRANTED``
``HELD``             Waits for a writeback buffer entry or a snoop queue
                     place with its completion pass
``FRONT_READY``,     As ``READY`` and ``PARKED``, for a front entry of its
``FRONT_PARKED``     set (see below)
===================  =======================================================

A request, an I/O transaction or a maintenance transaction joins its line's
list when it is allocated, and a WriteBack or EvictClean joins at its first
pass. For an eviction, the first SRAM cycle (S1) compares its line with the
tail of each list (40 comparators of 42 bits). With no tail, or a tail that
retires in that very cycle, the entry is the line's head and the pass goes
on. Otherwise it becomes the new tail, its pass ends as a no-operation, and
it waits in ``LINE`` until its predecessor retires. An entry allocated
behind a tail waits in ``LINE`` from the start and asks for no pass until it
is the head, so a ``REQ`` pass always reaches the action tables as its
line's head. Neither table tests the head bit on a ``REQ`` pass, and the tag
pipeline's checker asserts that it is set.

A request retires on its CompAck, an I/O write once its IoDone has left, and
a writeback slot at its commit.

The retirements of a cycle are formed as one bit per id: a CompAck, a
writeback slot release, and the I/O or maintenance retirement. A tail that
retires is found by ANDing this vector with the match vector, and a waiting
entry picks its predecessor's bit out of it by its registered index, so no id
is encoded and compared again on the way. On arrival the fabric's line and
the walker's line are both compared with the tails, and the allocation then
picks one result.

The I/O and maintenance retirement takes its entry from a registered pick, a
valid bit and a 5-bit index. In every cycle the pick is loaded from the
entries' state flops by a round-robin that starts above the entry it held
last, so no search over the entries sits in front of another entry's state.
An entry retires on the pick only while its own state still wants that
retirement. The tracker reads that through one mux at the pick's index, and
the entry checks its own want again. The next pick always leaves out the
entry that the pick holds now, and an entry that has retired wants nothing
in the next cycle, so a stale pick is dropped and never retires a reused
entry. The architecture plan also kept the index of the entry retired in the
previous cycle, but with these two rules that register could never change
the outcome, and the bound checker asserts the second rule instead. A held
pick that loses its cycle to a CompAck or a slot release stays held. Once it
has waited a cycle it goes first in the next one, ahead of both, and the
CompAck is held back in the slice's input register for that cycle. Each pick
therefore takes at most two cycles, and the checker asserts that a wanting
entry retires within 65 cycles. An I/O write or a maintenance entry now
retires at the earliest in the cycle after it starts to want to.

The senders (the read-data go, completions and other responses, writeback
sends and cancels) each pick round-robin among the requesting entries. A
sender keeps a 5-bit pointer to the entry it served last, and the pick is the
lowest requesting entry above it, or the lowest one when there is none above,
formed with the same prefix OR as the lowest-bit pick. The fields are then
selected with AND-OR muxes. The senders used to take the lowest entry first,
and with one core fed by every slice a line waited about a thousand cycles
behind younger lines of lower entries (``t_ddat_hotspot``).

A go from the read-data match answers a request of two cycles before. In the
cycle after an entry's delivering write stage (a fill, a snoop's data or an
I/O read), a go for the same destination was asked for by another entry, and
the newly ready entry must not take it. It would send beat 0 in the cycle
before its commit, which follows the write stage by four cycles, and the
specification puts the commit no later than the first flit of the grant
("Verification hooks"). The go passes to the entry that asked for it, which is
still ready, because the fabric sends no two gos to one destination in
consecutive cycles.

An entry that cannot go on parks in one of three wait queues, by reason.

=========  ==============================================  =========================
Reason     Cause                                           Wake event
=========  ==============================================  =========================
``SET``    No candidate way in the set, a locked hit, or   CompAck of a way holder
           older waiters for the same set                  in the set, any mask write
``WB``     No writeback buffer entry for the victim        A buffer entry available
``SNPQ``   No room in the snoop job queue                  Room in the queue
=========  ==============================================  =========================

A non-inclusive WriteBack that misses the LLC and needs a way waits in the
``SET`` queue like a miss, behind the older waiters of its set, and in the
``WB`` queue when its victim is dirty and no writeback buffer entry is
free.

Each waiter keeps a position that counts down by one whenever a waiter
ahead of it in the same queue leaves, so each queue (per set for ``SET``) is
served in the order its members first waited. Only the head wakes. A leave
carries the position of the entry that leaves, and only the waiters behind
it move. A set waiter behind the head can leave, because a pass that parks
while a wake event of its set fires is retried, and the retried pass may go
on as a hit. A new waiter's position is the size of its queue. The
writeback buffer and snoop queue sizes are counters that follow every join
and leave, a direct take of a buffer entry included, and their waiter flags
are the counts against zero. The size of a set's queue is counted in decide
over the set waiters whose set equals the decide stage's set, and registered
for the write stage. The count is exact, because the same-set rule keeps
every other pass on that set out of the pipeline while this pass is in
decide and write, and a set's queue changes only at a write stage. A new
request whose set has waiters parks behind them even when a way is free,
which keeps the age order that the specification asks for ("Waiting for
resources").

The head of a set's queue can leave it for another queue. When its pass
chooses a dirty way and no writeback buffer entry is free, it parks in the
``WB`` queue, and when its victim needs snoops and the snoop job queue is
full, it parks in the ``SNPQ`` queue. The set's queue then moves on as if
the head had taken its way, and the next waiter is woken at once. The
entry that left becomes the front entry of its set (``FRONT_PARKED``), and
so does a request pass that parks in either queue while its set has no
waiters. Every waiter that parks on the set after that is younger. While
the front entry waits outside the set's queue, S1 takes the ways of its
class mask, as the masks are then, out of the candidates of every other
pass on the set, except a way that the pass's own entry holds already (a
non-inclusive miss that chooses its way again once its filter victim has
answered keeps the one it holds). A younger pass may still take a way that
the front entry may not.

In the non-inclusive build the filter ways have no class mask, and a front
entry that is a core's request and holds no filter way may take any free
filter way of its set. So while it waits, a younger request pass that needs
a filter way parks on the set, unless its entry already holds a way or a
filter way. The tracker gives one bit per entry for this, and
``hyl_filter_ctl`` compares it with S1's set in the loop that builds the
filter lock mask, leaving out entries with a filter state, and two flops
carry the result to decide. A younger pass whose line already has a filter
entry still takes an LLC way outside the front entry's class. The bit does
not look at the front entry's own line, so a front request whose line hits
the filter holds the filter ways back too, although it needs none.

Once the front entry has its buffer entry or its snoop place, its
pass goes as its set's head and chooses among the ways of its class, which
no younger waiter of the set has taken meanwhile. A younger waiter that a
wake event sends into the pipeline first may still take a way outside that
class.
If it takes one, the set's head is woken, since the ways held back for it
are open again. If it finds no way it parks on the set again at position 0,
and the set's waiters each move back by one. It stays a front entry until
one of its passes goes on without parking.

A set has at most one front entry. Decide also finds whether the set has a
front entry outside its queue, over the same set compares as the count, and
the write stage registers it. A pass that is held for a buffer entry or a
snoop place while its set has such a front entry parks on the set instead,
at the tail or at its own place, and does not become a front entry. The
same holds for a retried set waiter behind the head, which so keeps its age
in the set. Such a waiter passes again when it is woken as the set's head,
and the front entry going on is one of the wake events.

For example, W1 heads the queue of set S, and Y of another class waits
behind it. W1 is woken into a dirty way, parks for a buffer entry and
becomes the front entry. Y is woken, but the one way of Y's class is also
in W1's class, so Y finds no way and parks again, now at position 0. When
W1 gets its entry, another entry holds that way, so W1 parks on S at
position 0 and Y moves back to position 1. The next retirement in S wakes
W1 and not Y. Had the masks of W1 and Y shared no way, Y would have taken
its way while W1 waited.

The front state costs no flop. Its two codes are the spare codes of the
entry's 3-bit state. An entry that holds a writeback buffer entry outside a
victim phase also passes as its set's head. If it is not a front entry,
its pass is one that the set's waiters do not hold back anyway, such as a
hit or a maintenance pass.

Retirements and mask writes are not passes, so a wake event can fire while
the pass that is about to park is still in flight. The pipeline therefore
collects the wake events for the set of each stage, and a pass that parks
with a retryable reason goes back to ``READY`` when an event for its set
fired during its flight.

The write stage does not look up its own entry's wait state by its id,
because that lookup sits in front of the hold decision, which in turn reaches
every waiter's position. The entry is read one cycle earlier, in decide, by
the decide stage's id, and the write stage gets these registered bits:

====================  =========================================================
Register              Contents
====================  =========================================================
``w_member_reg``      The entry waits in a queue
``w_old_reason_reg``  Its reason (2 bits)
``w_held_reg``        It holds a writeback buffer entry outside a victim phase
``w_head_reg``        It is the head of its queue
``w_front_reg``       It is a front entry of its set
``w_front_out_reg``   Its set has a front entry outside the set's queue, and it is
                      not running (no completion pass)
====================  =========================================================

While its pass is in flight, an entry's own wait state does not change. A
direct take of a buffer entry needs a parked or held entry, a wake only moves
a parked or held entry, the entry cannot retire because its CompAck is held
back while the pass is in flight, and the other passes write only their own
entries. Its queue position does not move either. A waiter of the writeback
buffer or snoop queue passes only once it has been woken as the head, and
nothing moves the head of those queues back. The waiters of a set move only
at the write stage of a pass on that set, which the same-set rule keeps out
of the pipeline. An earlier tracker corrected the snoop
queue head bit for a waiter that left in the decide cycle, in two more flops,
but that case cannot occur. The bound checker asserts that every registered
bit equals the live entry state whenever a pass is at the write stage. The
position that a leave carries is read live by the write stage's id, because
it feeds only the other waiters' positions and not the hold decision.

The tracker also owns the following.

- The memory read queue, a 32-deep FIFO of entry indices in the order the
  misses were decided. An entry has at most one read queued, so it never
  overflows.
- A pool of up to two writeback buffer entries taken from the memory handler
  ahead of need, so a miss can reserve one in its write stage.
- The victim line of each writeback buffer entry, written by the victim stage.
- The read-data sender toward the fabric's match, and the response sender
  (WbAck for slots, Comp for Upgrades, IoReady and IoDone for I/O writes),
  which holds its choice until the fabric takes it.
- The commit, allocation and retirement hooks of the specification
  ("Verification hooks").

Tag pipeline
~~~~~~~~~~~~

A pass takes the following stages. The tag and replacement SRAMs have one
cycle of read latency, so the two SRAM cycles of a pass are the address
cycle (S1) and the data cycle (S2).

=====  ==========  =======================================================================
Cycle  Stage       Work
=====  ==========  =======================================================================
P      Pre-select  ``hyl_tag_arb`` picks one requester from the entries' registered
                   state into its candidate register
G      Grant       The candidate enters S1 unless its requester stopped wanting the
                   pass, and the class pointer and bank reservations move
S1     SRAM 1      Tag columns and replacement row of the bank read, locked-way mask and
                   set waiters formed, line list joined, entry fields read
S2     SRAM 2      16-way compare, hit way's tag entry selected, per-way dirty, empty
                   and exclusive bits, candidates narrowed to the invalid ways
D      Decide      Coherence engine action, victim choice in ``hyl_repl``, new tag word,
                   data array read launched (hits and victim reads)
W      Write       Tag column and replacement row written, or the victim's column
                   re-read, data array write launched, snoop job queued, entry updated.
                   A pass that the tracker holds writes nothing.
V      Victim      Victim's tag entry rebuilt into its line, back-invalidation job queued
W+4    Commit      Commit hook pulsed with the data read's error status
=====  ==========  =======================================================================

``hyl_tag_pipe`` holds the arbiter and, in the non-inclusive build, the
snoop filter side, and connects three stage modules. ``hyl_tag_front``
selects the granted line and kind and holds S1 with its lock mask, set
waiters and allowed ways. ``hyl_tag_lookup`` holds S2 and decide.
``hyl_tag_write`` holds the write and victim stages, the commit delay line,
the initialization walk and the SRAM port muxes. The tag and line
conversions (``tag_of`` and ``line_of``) are kept in ``hyl_tag_fields.vh``,
which the modules that need them include.

The arbiter has three classes in fixed priority: completions (``SNPDONE``,
``FILL``, ``VICT`` and ``FIX`` passes) first, then writeback slots
(``EVICT``), then first passes of requests (``REQ``). Inside a class it is
round-robin. Completions first keep entries that already hold resources
moving, and the middle class is the reserved share that keeps writebacks from
starving behind new requests. Parked entries do not request, so the arbiter
never waits on them.

Arbitration takes two cycles. In the pre-select cycle each class runs its
round-robin over the requesters that want a pass, using the wants, classes,
sets and data uses that the entries form from their state flops, and the pick
of the highest class that has one goes into the candidate register. The
register holds a valid bit, the requester's index (the walker's scan is index
40), its set, its data use and the class it came from. In the grant cycle the
candidate enters S1 unless its requester no longer wants the pass, and only a
grant moves the class's pointer past the candidate and reserves its data
bank. The one-hot grant to the tracker is a decode of the candidate's index,
so every entry compares the index with its own after the flop, and the S1
line and kind are selected by the index and not by the grant. No search over
the 40 requesters sits in front of S1 or of an entry's state.

A requester is skipped in pre-select in any of these cases.

- Its set is the set of the held candidate or of the pass in S1 or S2. When
  the pick reaches S1 two cycles later, those three are in S2, decide and
  write and every other pass has left, so the same-set rule stays exact.
- Its tag bank is the bank of the pass in S2, which writes or re-reads that
  bank in its write stage, in the cycle in which the pick reads it in S1.
- Its data bank is reserved in the cycles its own data command would need,
  counting the held candidate as granted now and the pick as granted in the
  next cycle.
- It is a data read (or write) and the held candidate is one too, because the
  data array has one read path and one write path, each moving one beat per
  cycle whatever the bank.

A busy bank therefore masks its requesters before the round-robin, and a
higher class takes a bank in the first cycle it is free. A one-cycle arbiter
that refused a pick at the grant for its bank could starve a WriteBack when
every line sits in one tag bank, because the lower-class read picked in its
place would take the bank again. For example, reads R1 and R2 on two sets of
data bank 1 both want a pass. R1 is picked in cycle t and is the candidate in
t+1, so in t+1 the pre-select counts R1's read of bank 1 as granted and skips
R2 even though R1 has not been granted yet, and a WriteBack on bank 2 can be
picked instead. A candidate that is refused at the grant has still kept one
later pick off its banks, which costs a cycle and nothing else.

The writebacks' reserved share, their one-time yield to a read, the scan's
patience rule and the class priority are decided in pre-select, and the
scan's wait counter restarts when the scan is picked. A requester's data use
can change while it keeps wanting a pass. A maintenance entry's last pass
drops from a data write to none when its victim needs no writeback buffer
entry after all, so the grant also compares the current data use with the
candidate's and refuses on a difference. The walker can withdraw a scan
without a grant, so a scan candidate is granted only while the walker still
asks for it.

The held candidate counts as a pass in flight for wake-up. A retirement that
frees a way or ends a line's active entry, or a class or I/O mask write, in
the grant cycle is matched against the candidate's set, and a match travels
into S1 with the pass, where it joins the S1 event flag. A pass that would
park for a reason whose event fired while it was the candidate then goes
back to arbitration instead. In this RTL nothing of the pass's set is read in
the grant cycle (the lock mask, set waiters, allowed ways, list join and
entry fields are all read in S1), so the match can only add a retry. It keeps
the wake-up rule independent of where S1 reads its state.

The checker bound to ``hyl_tag_arb`` asserts the same-set rule on the
candidate and the stages, that no data bank and no command slot is used
twice, that a grant goes only to a requester that wants a pass, that a
pointer moves only on a grant, and that a completion or writeback that keeps
wanting a pass is granted within 512 cycles. The last is a check and not a
proof, and the longest wait seen in the tests was 68 cycles.

The pick is one-hot, so the candidate's index, set and data use are formed
as one OR reduction per bit over the picked requesters. A loop that
overwrites the index on each set bit would synthesize to a priority chain
nine cells deep.

Data bank reservations are an eight-bit shift register per bank. A read is
commanded from decide (three cycles after the grant) and holds its bank in
the next two cycles, and a write is commanded from the write stage and holds
its bank in the two cycles after that. A first request pass reserves a read,
because it may hit.

The pipeline does not register whole sets. At the end of S1 it registers the
allowed ways that no entry holds as one candidate mask, beside the lock mask
that the hit check needs. At the end of S2 it registers the compare result,
the selected entry, the per-way dirty, empty and exclusive bits, the
replacement row and the candidates. S2 takes the filter's extra locks out of
the candidates and, when some candidates are invalid, keeps only those and
sets a flag, so decide compares RRPVs only and the victim is valid exactly
when the flag is clear. The filter's extra locks mark ways whose tags match
a filter entry, which are valid, so they stay out of the invalid test. The
victim is then picked in decide from registered bits alone. A miss does not write a tag in its write
stage, so it uses that slot to read its victim's column again. The victim stage takes the column output, rebuilds the victim
line from the tag, the set and the slice number, and counts its holders.

In the write stage the tracker can hold a pass back (``w_hold``) because it
needs a writeback buffer entry or a snoop queue place that is not free. A
held pass writes nothing. Its tag, replacement and filter writes, its data
array write, its snoop jobs, its victim writer claim and its memory read are
all gated by the hold, and it comes back later as the same pass. The hold is
a shallow function of registered queue counts and of the write stage's own
registers, so it can reach the SRAM write enables in the same cycle. The
commit line is not gated, because no pass of either action table that can be
held carries a commit, which the coherence engine's checker asserts. The tag
pipeline's checker asserts that a held pass writes no tag and no data, and
``t_held_writes`` holds such passes in the non-inclusive build (home passes
of a dirty ReadShared answer waiting for a writeback buffer entry, and fills
waiting for a snoop queue place).

The tag keeps PA[47:19] (29 bits), and PA[18:16] are not stored. Each of
them sits in exactly one term of the slice fold, so ``line_of`` in
``hyl_tag_fields.vh`` recovers it from the slice number and the other line
bits. For example, slice bit 1 is the XOR of PA[7+3k] for k from 0 to 13, so in
slice 5, whose bit 1 is 0, PA[16] (k = 3) is the XOR of the other thirteen
terms.

Replacement and partitioning
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each way has a 2-bit RRPV, and a set's 32 bits sit in one replacement row per
bank. The decide stage hands ``hyl_repl`` the row, the candidate mask, the
invalid ways and the ways with an empty core-valid vector, and the write
stage writes the row back.

=============  ===================================================================
Operation      Row update
=============  ===================================================================
Hit            The way goes to 0
Victim choice  With no invalid candidate, all candidates age by 3 minus the
               largest candidate RRPV, so the victim reads 3
Fill           The filled way takes the insertion value (2 for SRRIP, 3 for BRRIP
               except one fill in 32 at 2)
=============  ===================================================================

The victim is the first invalid candidate, otherwise the first candidate with
the largest RRPV, and in the inclusive build an empty-vector way among those
goes first. In DRRIP mode the leader sets are fixed by the set index. A set is
an SRRIP leader when set[9:5] equals set[4:0] (set 0x021, for example) and a
BRRIP leader when set[9:5] equals the inverse of set[4:0] (set 0x01F), which
gives 32 of each. A victim choice in an SRRIP leader increments the 10-bit
selector and one in a BRRIP leader decrements it. Followers use BRRIP while
the selector's top bit is set. The selector resets to 512, so followers start
on BRRIP. The one-in-32 BRRIP choice is a 5-bit counter of BRRIP fills.

The candidates are the ways of the request's class mask that no entry holds.
An I/O write uses the I/O mask instead, which S1 picks by the entry's opcode.
The lock mask is formed in S1 by comparing the set of each entry that holds a
way with the pass's set (32 comparators). Because the same-set rule freezes
the holdings of a set while its pass is in flight, the mask is exact when it
is used in decide. With no candidate the request parks on its set rather than
stalling the pipeline, which could deadlock against the holder that has to
pass to release the way.

Coherence engine and snoop queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hyl_coh_engine`` is combinational towards the decide stage. It takes the
pass kind, the request, the LLC state, the presence and the entry's snoop
and memory results, drops the requester's own bit from the presence, and
returns one action with the writes that go with it.

========  ====================================================================
Action    Effect on the entry
========  ====================================================================
GRANT     Grant decided. Data goes from the LLC (``a_llc_read``) or from the
          entry's slot (``a_deliver``), or a Comp or WbAck is sent. The commit
          follows.
SNOOP     Snoop job queued, response count set, phase ``SNOOP``
MISS      Victim way locked, memory read queued, victim handling started,
          phase ``MISS``
PARK      Entry waits in a queue (``a_retry_ok`` marks retryable reasons)
DONE      Victim data is in the buffer, or the presence fix is done
NOP       An eviction that is not its line's head waits in its line list
========  ====================================================================

Both builds' tables take the requester and presence decode from
``hyl_coh_decode``: the requester's bit, the other holders, the owner and
their count, the opcode, the request's own snoops (targets, the primary
target and its opcode, the response count), the snoops of a maintenance
transaction, and the granted state and presence mode with and without
snoops. The inclusive table feeds it the LLC tag's presence and the
non-inclusive one the snoop filter's, and each table keeps only the rows
that differ between the builds, such as the filter and way writes.

The pass kinds map onto the specification's transaction table
("Transaction table") as follows. A ``REQ`` pass that hits grants at once
when no other core needs a snoop, or snoops first. A ``SNPDONE`` pass runs once
every snoop response and any snoop data beats are in, and grants from the
snoop data or falls back to the LLC. A ``REQ`` pass that misses picks a
victim and queues the memory read, and the ``FILL`` pass writes the new line
into the victim way and grants E. In the non-inclusive build a miss whose
line cores hold queues no read, and its ``FILL`` pass sends the snoops
instead (see `Presence and the snoop filter`_). An ``EVICT`` pass serves a
WriteBack or EvictClean. A ReadShared that finds sharers snoops only the
forwarder, and only when the forwarder's bit is among the others, otherwise
it reads the LLC and grants F.

Forwarded data lands in the entry's own buffer slot and goes to the
requester from there, so the data array is not read for it. Dirty data from
a SnpShared is also written into the LLC from that slot in the same pass.

Presence after a transaction comes from ``hyl_presence``, one mode per
action.

=================  ===========================================================
Mode               Vector, exclusive bit, forwarder afterwards
=================  ===========================================================
``KEEP``           Unchanged
``EXCL``           Requester alone, exclusive, forwarder = requester
``SHARE``          Others and requester, exclusive if there were no others
``OWNER_SHARE``    Owner and requester, or the requester alone and exclusive
                   when the owner answered with final state I
``REMOVE``         Requester's bit cleared
``CLEAR``          Empty vector, not exclusive (I/O writes)
=================  ===========================================================

Snoop jobs wait in a four-deep queue. A job is a target vector, a primary
target with its opcode, the line and the entry. The write stage reserves a
place for a job (``snpq_take``) and queues the entry's own snoops at once,
and the victim stage queues a back-invalidation in the next cycle. Both can
enter in one cycle. Reservations are counted together with the stored jobs,
so a reserved job always finds room. The head job sends one snoop per cycle
to its lowest remaining target. The primary target gets its opcode
(SnpShared or SnpUnique) and the other targets get SnpInv.

Presence and the snoop filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the inclusive build the presence sits in the LLC tag entry: an 8-bit
core-valid vector, the exclusive bit and a 3-bit forwarder ID. It is read
with the tag in S2 and written with the tag in W.

In the non-inclusive build the LLC tag keeps only tag, valid and dirty, and
the presence moves to ``hyl_snoop_filter``. The filter has 1,024 sets of 12
ways.
Like the tag array, it is banked by set[1:0] and stored one macro column per
way, with one entry of tag, vector, exclusive bit and forwarder (41 bits) per
column, plus a separate NRU row per bank. A lookup reads its bank in S1 and
registers the hit entry and a victim for decide. The victim is the first
invalid unlocked way, else the first unlocked way whose NRU bit is clear,
else the first unlocked way. The write stage writes one column and the NRU
row that the same pass read, or re-reads a victim's column for its
back-invalidation (the entry comes back at W+2). A touch sets the way's NRU
bit and, when that would set all twelve, clears the others. An entry with
an all-zero vector is invalid, so the filter needs no valid bit.

A request pass looks up the LLC and the filter together
(``hyl_filter_pipe``). In the second SRAM cycle the filter row is matched
against the LLC row, so the pass knows where a filter victim's line sits in
the LLC, and the LLC ways of victims under back-invalidation stay locked.
The action table of this build (``hyl_filter_actions``) works in steps, one
tracker phase each. A request that hits the filter or finds a free filter
way takes that way, and an LLC way when the line is absent. It then snoops
the holders, fills the LLC way from their data or, when none sends data,
from memory, and grants. A request whose filter set is full takes a victim
and sends it SnpInv.
``hyl_filter_ctl`` keeps the filter way and step of every entry, and the ways
other entries hold in a set form the filter's lock mask. Only core
WriteBacks and demand misses allocate LLC ways.

A miss with a filter victim sends its memory read in the pass that starts
the back-invalidation, apart from one case described below. The entry then
waits in ``MISS`` for the memory data and the SnpInv responses together, as
an LLC victim's miss does. In this phase the victim's snoop data lands in the
writeback buffer entry that the pass reserved, never in the entry's own
slot. That matters because a core write into the slot after the memory data
would hide the memory data from the fill (see the fill flag under
`Data array and data buffer`_). Where the victim's dirty data ends up
depends on where its line sits.

================================  =============================================
Filter victim                     Path while the memory read is out
================================  =============================================
In the fill way, or outside the   To memory. Dirty snoop data is sent from the
LLC with a clean fill way         buffer entry, and a ``VICT`` pass reads the
                                  victim's LLC copy when only that copy is dirty
Held exclusive in another LLC     Home pass. Dirty snoop data goes into the
way, or any victim beside a       victim's own LLC way, and the buffer entry
dirty fill way                    then carries the fill way's line, if dirty
Outside the LLC, held exclusive,  None, the victim settles first (below)
beside a dirty fill way
================================  =============================================

On both overlapped paths the ``FILL`` pass comes last. It writes the new
line, gives the victim's filter way to the requester and grants. After a
memory read error it writes the fill way invalid instead and leaves the
filter way empty. The victim is settled before that pass on either path, so
a read error never touches the victim's data.

A victim with a home pass keeps the filter state ``SF_EVICT`` through the
miss, which locks its LLC way against every other pass, and the pass that
starts the miss sets the entry's ``comp_mode`` flag. Once the victim has
answered, the entry asks for a ``SNPDONE`` pass while still in ``MISS``. This
home pass works on the victim's LLC way. It writes dirty snoop data from the
buffer slot into that way, marked dirty, clears the filter entry and sets the
state to ``SF_OWN``. Without dirty data it writes no data. The entry then
cancels the buffer entry, unless the fill way is dirty. In that case a
``VICT`` pass reads the fill way into the same buffer entry and reads its
tag column again, so the victim stage records the fill way's line as the
entry's address in place of the filter victim's. The buffer entry is sent,
and the ``FILL`` pass follows.

For example, say miss R fills way 3, and its filter victim V is held M by
core 1 with a clean copy in way 9. R's read leaves at once, V's data comes
back into R's buffer entry, and the home pass writes it into way 9 while the
memory data waits in R's slot. A re-read of V then hits the LLC, and memory
sees no write of V.

The rule behind this is that a victim's dirty data goes into its LLC way
only when no pass replaces that way, the requester's own fill included.
The home pass is the only place where it happens, and it never runs for a
victim in the fill way, whose data goes to memory instead. No entry ever
holds two LLC ways, and the home pass adds no flop, because ``comp_mode`` has
no other use in ``MISS``. The tracker switches the data array's write slot
to the buffer entry for the home pass (``w_home_write`` and
``w_home_slot``).

A victim outside the LLC that is held exclusive, beside a dirty fill way,
still settles first, because both lines would have to go to memory and the
entry has one buffer entry. The pass holds the fill way and sends SnpInv,
the victim's dirty data goes to memory, and the entry decides again, so the
memory read leaves one snoop round trip later. A request that hits the LLC
but misses the filter also settles its victim first, since it reads no
memory.

A filter entry is taken as a victim only when no entry holds it. Besides
the requests that own a filter way, an IoRead that misses the LLC holds its
line's entry while the memory read is out. Otherwise a miss to another line
could start a back-invalidation of that entry and change the presence that
the IoRead reports in its commit.

We counted the paths with a temporary monitor at the write stage in the
dirty stream test (non-inclusive build, seed 1).

==========================  ================  =======
Path                        Filter victims    Share
==========================  ================  =======
To memory                   2,901             84.5%
Home pass                   284               8.3%
Settled first               249               7.3%
==========================  ================  =======

A miss whose line cores hold snoops them before it reads memory. Its
``REQ`` pass takes and locks an LLC way like any miss, sends a dirty line of
that way to memory through the usual ``VICT`` pass, and queues no memory
read. The ``FILL`` pass then writes the line's tag into the way as invalid
and sends the request's own snoops, as a hit would. When they have answered,
the ``SNPDONE`` pass decides.

==============================  ===============================================
Answers                         What follows
==============================  ===============================================
Clean data                      ``MISS`` without a read, then a ``FILL`` pass
                                fills the way from the entry's slot and grants
No data                         ``MISS`` with the memory read, then the
                                ``FILL`` pass fills from memory and grants
Dirty data, ReadShared          Data to memory (below), the way stays invalid
Dirty data, ReadUnique          Grant M from the slot, the way stays invalid
==============================  ===============================================

A clean answer needs the extra ``FILL`` pass because a ``SNPDONE`` pass has
a data array write slot only for dirty ReadShared data. The ``FILL`` pass
that follows the snoops finds the entry's filter state at ``REDO`` and takes
the grant from the snoop answers, as the ``SNPDONE`` pass of a hit does.

We send the snoops from the ``FILL`` pass and not from the ``REQ`` pass
because of the snoop queue. A ``REQ`` pass held for a snoop queue place
parks and leaves its set's queue, and the snoop queue's head then parks
behind the set's waiters. An RTL that snooped from the ``REQ`` pass
failed ``t_held_writes`` that way: the waiters of one set traded places
between the two queues for good while the snoop queue stood empty. A held ``FILL`` pass keeps its way and comes back as the same pass.
The cost is one pass before the snoops leave.

Dirty SnpShared data of such a miss goes to memory, because the LLC did not
hold the line when the request was decided. The ``SNPDONE`` pass writes it
into the held way and enters ``MISS`` with a dirty victim and a writeback
buffer entry. The victim stage finds the line's own tag in the way, so the
``VICT`` pass reads the line into the buffer entry and sends it. That
``VICT`` pass also sets the dirty bit of the still invalid way, which tells
the ``FILL`` pass that follows to grant from the entry's slot and leave the
way invalid. This costs three passes and a memory write, and happens only
when a core held the line in M while the LLC had lost it.

For example, core 0 holds X in E and X has lost its LLC copy, and core 2
reads X. Core 2's ``REQ`` pass takes way 6, which holds a clean line, and
its ``FILL`` pass writes X's tag there as invalid and sends SnpShared to
core 0. Core 0 answers with data and keeps X in S, so a ``MISS`` pass
without a read and a second ``FILL`` pass fill way 6 from the slot and grant
F. Memory sees no read of X.

A WriteBack that allocates an LLC way with a dirty victim hands the victim
to ``hyl_victim_writer``, which reads it into its own buffer slot and sends
it to memory, one victim at a time, with the victim way locked until the
send. The writeback slot claims the writer by asking for a writeback
buffer entry at the write stage, so it takes its entry from the tracker's
pool in age order with every other waiter. While no entry is free it parks
in the ``WB`` queue, and as the queue's head it takes a freed entry while
parked and reserves the writer with it (the writer's ``RESERVED`` state
keeps the entry number). A slot whose pass finds the writer serving
another slot parks on its set and is woken by the writer's send or by a
reservation given back.

A slot holds no way, so from the pass that claims the writer until the
pass that takes its way it is the front entry of its set, as if it waited
outside the set's queue. Its class mask (that of class 0) stays out of the
other passes' candidates meanwhile, and once the victim has been sent, a
younger miss of the set that the send wakes cannot take the way before the
slot writes its line there. A slot that would claim the writer while
another front entry of its set waits parks on the set instead, so a set
still has at most one front entry.

Data array and data buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the four banks has 8,192 rows of 256 data bits and 32 check bits,
one SECDED byte per 64-bit word. A row is {set[9:2], way, beat}, so a line is
two consecutive rows of one bank. A command holds its bank for two cycles,
one per beat, and reaches the bank two cycles after it is given. Reads and
writes take the same two cycles, so the caller's rule that commands to one
bank are at least two cycles apart still keeps them apart at the bank.

=====  ================================================================
Read   Work
=====  ================================================================
A      Row, enable and write select registered for the bank
B      Bank driven from those registers (beat 0, then beat 1)
C      Macro output into the shared raw register (288 bits)
D      Checked, corrected and written to the buffer slot, line done
       after beat 1
=====  ================================================================

A write reads beat 0 from the buffer in its command cycle and beat 1 in the
next. In the cycle after each buffer read the beat is encoded into the
288-bit write register, which drives the data and check macros of all four
banks in the cycle after that. Each bank has its own address registers, so
no command register fans out to more than one bank. A single-bit error is
corrected in line and counted. An uncorrectable one sets the slot's poison
flag, is logged with its bank and row, and makes the commit report grant
"none" (see `Errors`_).

The correction runs in the same cycle as the buffer write, where the older
design had a register between them. That keeps the read at four cycles from
command to buffer write, which the tag pipeline's commit delay and the
tracker's match timing both count on.

The data buffer holds 48 slots: tracker entries 0 to 31, incoming writebacks
32 to 39 (one per core) and outgoing writebacks 40 to 47 (the writeback
buffer). Its main storage is split into a beat-0 half and a beat-1 half,
each a 48 x 256 one-read, one-write register file, so both beats of one line
can move in one cycle and beats of two lines can move in one cycle when they
use different halves. Memory traffic has halves of its own, so that it never
waits for the data array or the fabric.

=================  ==========  ===================================  ======================================
Halves             Slots       Write port                           Read port
=================  ==========  ===================================  ======================================
Main               0 to 47     Data array read results (fixed       Data array writes (fixed slot, never
                               slot, never refused), then core      refused), then read data to the
                               data (writeback, snoop and I/O)      fabric
Fill               0 to 31     Memory read data, both halves at     Data array writes and read data to the
                               once                                 fabric, for slots filled from memory
Writeback          40 to 47    A copy of every main write to        Memory writes, both halves at once
                               these slots
=================  ==========  ===================================  ======================================

A flag per entry slot says whether the slot's line is in the fill halves. A
memory write sets it, and any data array or core write of the slot clears
it, so a line that came from memory and is later written by a core is read
from the main halves. The flag covers the whole line, so a slot filled from
memory must be written in full before it is read from the main halves again
(a snoop response that brings only beat 0 would leave beat 1 stale). The
slot's users in the tracker always write whole lines, and the buffer's
checker enforces it. It keeps the pair that holds the newest copy of every
beat of an entry slot, and ``a_out_rd_newest`` and ``a_arr_rd_newest`` fire
when a read goes to the other pair. ``tb_data_buffer`` drives every port
with whole-line writes on both sides of the halves and checks every read
against a model of the slots. The runner also builds it against a copy of
the buffer, made by ``dv/unit/data_buffer/copy.py`` in the build folder, in
which a core write leaves the flag set. That run must fail with the
checker's message.

The data array and the read data sender meet only on the same half of the
same pair. The read data sender is not refused either. The tracker holds
back its match request in a cycle when a data array write is three cycles
away, because that write could take the read port our beat 0 read needs. A
poison flag per slot follows the error state of the data in the slot and
becomes the ``err`` bit of the outgoing beats. Each flag decodes its own
writers (memory, core and data array) from their slot numbers, so the
memory port's registers and the late core grant reach a flag through a few
gates and never through a multiplexer over all slots.

Memory handler and ports
~~~~~~~~~~~~~~~~~~~~~~~~

``hyl_mem_handler`` takes reads from the tracker's read queue into a
one-entry stage, with at most 28 outstanding. The read is checked against
writes in progress in the cycle it is taken and then in every cycle it
waits, and the offer to the port is a flop set by a clear check, so
``m_mem_rd_valid`` leaves the slice straight from a register. The read is
offered in the cycle after the check and stays offered until the port takes
it, so a write sent later does not take it back. The line of a writeback
sent in the cycle of the check comes too late from the tracker to be
compared, so any send holds the read for one cycle, after which the sent
entry is compared like the others. The read data goes straight into the
entry's fill slot, both halves in one cycle and never refused. The data
buffer registers the valid bit, entry and error of the write, sets the
slot's fill and poison flags from that register one cycle later, and gives
the same register to the handler and the tracker as the read's completion.
So the port's read ID flop drives one slice register and the buffer's RAM
addresses, and no entry or slot decode. A read of the slot in that cycle is sent to the fill pair and
given that write's error, so the buffer behaves as before at its ports, and
the entry only sees one more cycle of memory latency. The handler counts a
read as outstanding until the tracker hears of it, so the tracker never has
more than 28 reads waiting. A read held by a read-after-write hazard also holds the reads behind it in the
queue.

The writeback buffer has eight entries, each in state ``FREE``,
``RESERVED`` or ``SENT``. A miss reserves one before it sends any
back-invalidation. When the victim's data is in the entry (from a snoop or
from a ``VICT`` pass that reads the LLC copy), the tracker sends it with its
line address, and if no data turned up it cancels the reservation. Sent
entries leave in send order. The head is read from the writeback halves and
offered to the port in the next cycle, and the entry is freed as soon as the
port takes the write data. Its address then moves to a 24-entry
pending-write list until the write response comes back, so a stream of dirty
victims is limited by memory bandwidth and not by write latency.

The pending list keeps a 16-bit key of each line instead of the line, and
every read and write is compared with it by the same key. The key folds line
bits [38:0] onto 16 bits, bit ``i`` onto bit ``i mod 16``, as
``line[15:0] ^ line[31:16] ^ line[38:32]``. Bits [41:39] are left out
because the slice hash fixes them for every line of the slice. Equal lines
always have equal keys, so no hazard is missed, and a false match only
delays an access. Two lines that share a key differ in two bits at least 16
positions apart, so lines whose addresses differ only within 16 adjacent
bits never match. A list of bare line bits [15:0] would not do, because a
miss and its dirty victim share the set bits, and in a column walk whose
rows are 4 MiB apart every line of a set also has the same bits [15:10].
Each miss would then wait for its own victim's write response.

A read waits while its line matches a sent entry (full address) or a pending
write (key), and for one cycle after any send. A write waits while its line
matches a pending write, because AXI does not order writes with different
IDs.

Each ``hyl_axi_mem_port`` serves four slices, slices 0 to 3 on port 0. Reads
and writes are arbitrated round-robin across the slices into two-entry
queues (AR, AW and W, with AW and W entering together), so the AXI outputs
come from flops and the readies toward the slices depend only on queue
occupancy. R comes back through an output register with one skid entry
behind it, and B through a register. Each has one valid flop per slice, set
from the top two ID bits as the beat is loaded, so every R and B signal
toward a slice comes straight from a flop. RREADY is the skid entry's empty
flag. The read ID is {slice within the port, entry} and the write ID is
{slice within the port, pending-write index}.

Maintenance
~~~~~~~~~~~

Each slice gets one ``hyl_maint_walker``. The register block broadcasts an
operation to all eight walkers with a one-cycle ``maint_start`` and keeps the
operands in its own registers, which cannot be written while the operation
runs. Each walker walks its own slice and pulses ``maint_done`` once, and the
register block sets DONE when it has collected all eight pulses.

A walker runs one of two forms. A set-and-way operation, and a range of at
least as many lines as the slice has LLC places (``2**SET_W`` sets times 16
ways), are walked by sets, and a smaller range is walked by address. The
walker keeps the form in ``address_reg``. A 42-bit subtraction does not fit
in a cycle, so a range start takes one extra cycle (``STATE_FORM``). The
start subtracts the low ``SET_W + 4`` bits of the two ends into the cursor,
which a range does not use yet, with the borrow in ``cursor_filter_reg``. In
``STATE_FORM`` the range is small when its high bits are equal (no borrow)
or differ by one (borrow), and the low difference is not all ones. The
cursor is then loaded for the walk by sets, or left alone for the walk by
address.

Walk by sets. The walker steps a cursor over (array, way, set). In the non-inclusive build
it takes the filter ways first, then the LLC ways, and for each way it runs
through all walked sets. Consecutive visits therefore land in consecutive
sets, which are in different banks, and once more than four sets are walked
the same-set rule lets a new visit into the pipeline in nearly every cycle. Putting
the filter ways first matters. A line can move from the filter into the LLC
(a WriteBack that allocates) during the walk, but never the other way round
with dirty data, so a line that leaves its filter way before the visit is
still met in its LLC way later.

Each visit is a read-only scan pass. The result comes back in grant order
with the way's valid bit, its lock bit and its line address. A valid, unlocked
line that the operation selects is loaded into the walker's request register
and offered to the tracker. A result that cannot be used moves the cursor back
to its own visit and drops every result still in flight behind it, which the
walker counts in ``discard_reg``. That happens for two reasons:

- The way is locked. The walker also pauses for seven cycles, so that a way
  held for a long time (a miss waiting for memory) does not fill the pipeline
  with scans.
- The request register is busy or four transactions are in flight. The
  cursor then waits until a transaction retires.

While the request register holds a transaction that the tracker has not
taken, the walker starts no scan. Only the scans already in flight (at most
seven) can then be rolled back, once for each such wait, which keeps the
walk bound finite when the tracker is full.

This keeps the walker free of any store of pending lines. Every visit is
completed exactly once and in cursor order, so the walk needs no record of
what it has seen. The rescans cost pipeline cycles that, apart from the scan
share, nothing else wanted.

The scan grant is formed at the very end of the pass arbitration, which is
too late to steer the cursor in the same cycle. The walker keeps the grant in
``granted_reg`` and applies it one cycle later. The cursor registers hold the
visit offered in the previous cycle, and the visit offered now is either that
one or, after a grant, the next one, formed from registers alone. A rollback
loads the pause counter ``backoff_reg`` with 1 (7 after a locked way), so in
the cycle after a rollback no visit is offered and a grant taken in the
rollback cycle does not step the cursor. That grant's scan is added to
``discard_reg`` instead. The visit rate is unchanged, one per cycle while
grants keep coming. The range check of a result compares the line with both
ends through a tree of greater and equal bits, because the carry chain of a
plain comparison is too slow in front of the rollback decision.

Walk by address. The request register itself is the cursor. The start loads
it with ``maint_first_line``, and each step adds one, with the valid bit set
only when the slice hash (``HYL_SLICE_OF``) of the new line is this slice. A
step is taken in a cycle in which the register is empty or the tracker takes
its line, and in which fewer than four transactions would then be in flight,
so lines of other slices go by at one per cycle. The step from the last line
sets ``cursor_end_reg`` instead of adding, so a range that ends at the top of
the address space never wraps. No scan is made. The transaction's own first
pass looks the line up in the LLC and the filter, and a line that no cache
holds commits with nothing to do.

A walker is done when its cursor has passed the last visit, no scan is in
flight, the request register is empty and all of its transactions have
retired. It starts the memory handler's fence in that cycle and pulses
``maint_done`` in the cycle after the fence reports.

=================  ======  ==========  ============================================
Port               Dir     Width       Meaning
=================  ======  ==========  ============================================
init_done          in      1           Slice initialized, scans are held until then
maint_start        in      1           One-cycle start of an operation
maint_flush        in      1           1 flush, 0 clean, stable while busy
maint_range        in      1           1 by range, 0 by set and way
maint_first_set    in      SET_W       First walked set (set and way)
maint_last_set     in      SET_W       Last walked set (set and way)
maint_llc_ways     in      16          Walked LLC ways (set and way)
maint_filter_ways  in      12          Walked filter ways (set and way)
maint_first_line   in      42          First line of the range
maint_last_line    in      42          Last line of the range
maint_done         out     1           One-cycle pulse, this slice has finished
m_scan_valid       out     1           Scan pass wanted, a request level like an
                                       entry's ``req_want``
m_scan_ready       in      1           The pass arbiter grants the scan this cycle
m_scan_set         out     SET_W       Set of the visit
m_scan_way         out     4           Way of the visit
m_scan_filter      out     1           1 for a filter way, 0 for an LLC way
s_scan_rsp_valid   in      1           Result of the oldest granted scan
s_scan_rsp_set     in      SET_W       Its set, way and array, echoed
s_scan_rsp_way     in      4
s_scan_rsp_filter  in      1
s_scan_rsp_hit     in      1           LLC way valid, or filter vector not empty
s_scan_rsp_locked  in      1           The way is held by a tracker entry
s_scan_rsp_line    in      42          Line held by the way, when hit
m_maint_valid      out     1           Maintenance transaction offered
m_maint_ready      in      1           The tracker takes it this cycle
m_maint_line       out     42          Its line
m_maint_flush      out     1           1 flush (txn 13), 0 clean (txn 12)
s_maint_retire     in      1           One maintenance entry retired this cycle
m_fence_start      out     1           One-cycle start of the memory write fence
s_fence_done       in      1           One-cycle pulse, the fence has drained
=================  ======  ==========  ============================================

Scan pass. The walker is a requester of its own on ``hyl_tag_arb`` with pass
ID 40 and pass kind ``SCAN`` (3'd6). It is granted in a cycle in which no
tracker entry or writeback slot is eligible, it obeys the same-set and
tag-bank rules, and it reserves no data bank. The arbiter counts the cycles a
scan has waited in ``scan_wait_reg``. After 16 of them the scan is urgent:
request passes (classes 2 and 3) are held back until the scan is granted,
even in a cycle in which its own set or bank keeps it out, and a writeback
pass no longer yields to a read. Completions and writebacks (classes 0 and 1)
still go first, so their reserved share is untouched. Holding the requests
back is what bounds the wait, because no new transaction becomes active and
the completions of those in flight run out. A scan carries its way and its
array in the line register above the set bits, so no stage register is
added for them. The tracker never sees a scan. ``s1_valid`` and ``w_valid``
stay low for it, and the decide stage drives no data read, replacement
update or filter write. In S1 the scan reads the tag row of its bank (and the
filter row), and in S2 the visited way takes the place of the compare's hit
way. The locked bit is the LLC lock mask formed in S1, with the victim
writer's way and the ways of filter victims under back-invalidation, or for
a filter way the filter lock mask of ``hyl_filter_ctl``. In decide the line
is rebuilt with ``line_of`` and stored in the write stage's line register,
so the result (``s_scan_rsp_*``) is valid in the scan's write-stage cycle,
four cycles after its grant and in grant order.

Tracker. The walker's request enters the lowest free entry like a fabric
request, with agent 9 (``HYL_MAINT_AGENT``), request opcode 3'd3 for a
clean or 3'd7 for a flush, txid 0 and class 0. The walker's request is a
reservation. It takes the next free entry ahead of the fabric, and
``s_req_ready`` is low in every cycle in which the walker offers one. The
walker never has more than four entries, so the fabric keeps at least 28. The entry joins its line's list on arrival, so a core request and a
maintenance transaction on one line are served in arrival order. A
maintenance entry asks for no data bank on its first pass, because it never
reads the LLC into its own slot.

A maintenance entry retires after its commit once its writeback buffer
entry has been sent or cancelled. It shares the retirement path of the I/O
writes, which takes a cycle in which neither a CompAck nor a writeback slot
retires, and a retirement on that path that has waited a cycle holds the
next CompAck back, so it is not starved. The tracker pulses
``s_maint_retire`` in the cycle of the retirement, and a retirement of an
entry that holds a way wakes the waiters of its set like a CompAck.

Transactions. A maintenance transaction runs like the victim of a miss,
with its own line as the victim and without a memory read. The first
(``REQ``) pass of an agent-9 entry decides as follows, in
``hyl_coh_engine`` for the inclusive build and in ``hyl_filter_actions``
for the other.

=====================================  ==================================================
State at the pass                      Action
=====================================  ==================================================
LLC way or filter way locked           ``PARK`` on the set, retried on a wake event
Nothing to snoop and nothing dirty     ``GRANT`` at once. A flush writes the LLC way
                                       invalid. The inclusive clean rewrites the tag
                                       unchanged, which reports the presence.
A holder to snoop or dirty LLC data    ``MISS`` holding the LLC way and the filter way,
                                       with a writeback buffer entry when the LLC copy
                                       is dirty or an exclusive owner is snooped
=====================================  ==================================================

A clean snoops only an exclusive owner, with SnpOnce, and a flush sends
SnpInv to every core of the vector. The snoops are queued by the write
stage as the entry's own job, and the snoop count comes with the pass,
because there is no victim re-read. The pipeline keeps the write way on the
hit way and sends no re-read for an agent-9 miss. From then on the entry
uses the victim machinery of ``PH_MISS``. Dirty snoop data goes into the
reserved writeback buffer slot, and without it a dirty LLC copy is read
into the slot by a ``VICT`` pass.

The last pass is a ``FILL`` pass of the agent-9 entry. It writes the tag
(dirty bit clear for a clean, invalid for a flush), frees the filter entry
of a flush, commits with grant "none" and leaves the replacement row alone.
A clean that got dirty snoop data also writes the LLC copy from the
writeback buffer slot in this pass (``da_wr_slot`` follows ``w_maint``). The
entry sends or cancels its buffer entry only after the last pass has left
the write stage, so the slot cannot be reused before the data array write
has read it. The commit reports the presence and exclusive bit left in the
tag or the filter, and an LLC dirty bit of 0.

Memory handler fence. ``fence_start`` marks every writeback buffer entry
that is ``SENT`` after this cycle and every pending write that is valid
after it, so a send or a port acceptance in the cycle of the start is
included. When the port takes the write of a marked buffer entry, its new
pending-write entry is marked in turn, and a mark clears with the write
response of its entry. ``fence_done`` is high in the first cycle after the
start in which no mark is left. Writes sent after the snapshot are not
waited for, so a stream of victim writes cannot hold the fence off. Because
the walker starts the fence only after its last transaction has retired,
and a transaction retires only once its buffer entry is sent, every write
the walk caused is in the snapshot. A write error raises ``wr_err_event``
in the cycle of its response, which is at least one cycle before the mark
clears, so the register block sees the error while BUSY is still set.

Slice and top. ``hyl_slice`` takes the ``maint_*`` broadcast as inputs, like
the ``cfg_*`` signals, and drives ``maint_done``, which the top connects to
``u_apb_regs``. The walker's checker is in the testbench file list.

The table gives the flops that maintenance adds to a slice. The walker's 76
(cursor, counters, the form bit and the request register) are the figure of
``make synth`` in both builds, and the others were counted from the RTL. The
scan share and the walk by address came with no net flops a slice: the scan
wait counter (4) and the form bit (1) are paid for by narrower scan counters
(7 scans in flight instead of 8, 2 flops), a shorter pause after a locked way
(7 cycles instead of 16, 2 flops) and the removal of ``maint_turn_reg`` (1).
The register that holds the scan grant for a cycle (``granted_reg``) is paid
for by the fence start, which is decoded from the end of the walk instead of
being registered.

====================  =====  ==============================================
Unit                  Flops  Registers
====================  =====  ==============================================
``hyl_maint_walker``  76     Cursor, counters, form bit and request register
``hyl_mem_handler``   33     Fence marks (8 buffer entries, 24 pending
                             writes) and ``fence_active_reg``
``hyl_tag_pipe``      16     Scan result (valid, hit, lock, way, array),
                             ``w_maint_reg``, ``w_wb_index_reg`` and the
                             arbiter's ``scan_wait_reg``
``hyl_filter_pipe``   1      Filter scan's lock bit (non-inclusive build)
Total                 125    126 in the non-inclusive build
====================  =====  ==============================================

These flops are part of the slice totals under `Flop budget`_.

Fabric
------

Upstream, each agent has one ingress FIFO per class (request, response,
snoop response, data), as deep as the credits the specification
gives it ("Channels and credits"). The slice number is computed at the
ingress by the XOR fold (for requests and evictions) or taken from the flit,
and stored with the flit. A credit counter per FIFO owes the agent one credit
per freed slot and returns one per cycle. It is loaded with the full depth
once all slices have finished their initialization.

Each slice has one input per class (``hyl_fabric_up``). A round-robin
arbiter over the nine agents picks among the FIFO heads headed for that
slice, and the flit is registered in front of the slice with its source
agent. The register reloads in the cycle the slice takes its flit, so a class
streams at one flit per cycle, and no class ever waits on another.

Downstream, snoops and responses go per destination (``hyl_fabric_down``).
The slices whose head flit is for a destination are served round-robin while
the destination has a credit, and the flit leaves through a register. The
credit counters are six bits wide and start at zero.

The I/O bridge is agent 8 throughout: it has its own four ingress FIFOs, its
own response output and credit counter, and its own column in the read-data
match. It takes no snoops, so the snoop outputs cover the cores only.

Credit loops and queue depths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An upstream credit goes around a three-cycle loop. A flit sent in cycle 0 is
written into its FIFO at the end of that cycle, is at the head in cycle 1
and leaves in cycle 1 if its slice input register is free. The credit
counter counts the freed slot at the end of cycle 1 and pulses the credit in
cycle 2. The L2 sees the pulse at the end of cycle 2 and can use the credit
for a flit in cycle 3. With D credits an agent therefore sends at most D
flits every three cycles on a channel. Three credits would allow one flit
per cycle, but no target needs that. The busiest channel per core at the
targets carries 0.4 flits per cycle on requests and CompAcks (80% of the port
bandwidth is 0.4 lines per cycle), 0.4 on responses when every clean line is
evicted noisily, and 0.43 data beats per cycle when every streamed line comes
back as a WriteBack (85% of the memory ports is 0.21 lines per cycle per
core). Two credits carry 0.67 flits per cycle, so every FIFO is two deep. With
these depths ``make test`` measured 93.3% of the port bandwidth in
t_uniform_hits and 95.0% of the memory ports in t_stream_clean, in both
builds.
The I/O bridge registers both its credit count and its flits, so its loop
takes four cycles and it gets half a flit per cycle per channel, which no
target depends on.

Downstream the loops are the agents' own. The match can use a returned data
credit in the cycle after the pulse, and the first beat of a line reaches the
core port five cycles after its grant. A line's two credits are back eight
cycles after its grant when the core returns each credit in the cycle after
the beat, so a core needs eight data credits to take a line every two
cycles. The L2 models offer eight by default and more in the bandwidth
tests.

The table gives the flops of the fabric by group, counted from the RTL.
The ingress FIFOs held 13,626 flops when requests, snoop responses and data
were four deep.

==========================  =====  ============================================================
Group                       Flops  Why this size
==========================  =====  ============================================================
Ingress FIFOs, 9 agents     7,362  Two entries per class, from the three-cycle credit loop and
x 4 classes                        the rates above. Each entry holds the flit and its slice.
Slice input registers,      3,528  One flit per class and slice with its source agent, so each
8 slices x 4 classes               class streams at one flit per cycle into every slice
Read-data outputs           2,595  One 274-bit beat register per agent, and per slice a
                                   three-stage delay line of go and agent that steers both beats
Snoop and response outputs    824  One flit register per destination, six-bit credit counters
                                   (a core may offer up to 63 credits)
Read-data match               473  Credit counters, the grant register (72), go and agent
                                   registers, busy flags, grant and accept pointers, top
                                   diagonal, and each arbiter's requests of the last cycle (144)
                                   for its late pointer move
==========================  =====  ============================================================

Read-data match
~~~~~~~~~~~~~~~

Read data is matched (``hyl_fabric_match``). A slice raises a request to
each destination for which it has a line ready. A destination with two data
credits grants one requesting slice round-robin, and each slice accepts one
of its grants round-robin. The grant pointer moves only when its grant is
accepted, which is one iSLIP iteration per two-beat line. The iteration is
split over two cycles, because the slice drives its requests late in the
cycle (``m_ddat_req`` at about 1.3 ns):

=====  ===========  ===============================================================
Cycle  Stage        Work
=====  ===========  ===============================================================
c      Grant        Requests and top diagonal into the grant arbiters, one grant bit
                    per slice and destination registered (72 flops)
c+1    Accept       Accept arbiters on the registered grants, ``go``, its agent and
                    the destination's busy flag registered
c+2    Go           Go visible to the slice, which takes it in this cycle, and the
                    destination's two credits taken
=====  ===========  ===============================================================

The slice puts beat 0 on its data output two cycles after the cycle in which
its go is visible and beat 1 in the cycle after that. ``hyl_fabric_ddat``
delays each go by those two cycles and uses the delayed copy to steer both
beats into the destination's output register, so beat 0 reaches the core
port five cycles after its grant. By the architecture plan's estimate, one output queue
per slice would have held uniform traffic near 60% of the ports' bandwidth
by head-of-line blocking, which is why the data path is matched rather than
queued.

A registered grant is live unless its slice has its go in that cycle or
its destination is busy. Any other grant is dropped without taking credits,
although the grant stage never makes one. A slice or destination with a live
grant is accepted in that cycle and sits out the next accept stage, so that
its second beat can follow without a gap. We know that already in the grant
stage, from registers alone, so a slice or destination with a live grant is
left out of the grant stage. The grant stage also needs the destination to
hold two credits in the next cycle, counting the two that its busy flag
takes now and the credit input of this cycle. A slice can therefore send a
line every two cycles to different destinations, and a destination can take
a line every two cycles.

The slice keeps a request up until it has taken the go for its line, so in
the cycle of a go the request for that go's destination may belong to the
line the go has just taken. The grant stage masks that one pair in that
cycle and may grant the slice's other destinations. A go without data would
lose the destination's two credits. A slice that gets a new line for the
same destination is therefore served one cycle later than one that sends to
another destination, and its go comes three cycles after the last instead
of two.

iSLIP with one iteration has no useful bound on how long one slice waits
for one destination. A destination's pointer can stay on a slice that keeps
accepting other destinations, and that can happen at every slice ahead of
the waiting one. The specification wants a line taken within 2 x NA cycles
(18) of the first cycle of its request, so the match adds a rotating
top-priority diagonal on top of iSLIP. Diagonal k pairs slice s with
destination (s + k) mod 9. Nine diagonals cover all 72 pairs, and each stays
on top for two cycles, so every pair is on top for two cycles out of 18. In
the first cycle a requested top pair whose destination will have two credits
claims both its slice and its destination, so no other grant goes to either. It is granted at once if
both are free. Otherwise the one that is taken now is accepted in this
cycle and is free again in the second cycle, where the pair is granted. For
example, take slice 2 with a line for core 5 on diagonal 3. If slice 2 holds
a live grant for core 1 in the first cycle, core 5 grants nobody, and in the
second cycle core 5 grants slice 2, which has no other grant to accept. A
top grant is fed to its grant arbiter as the only request, so the pointers
move past it as for any accepted grant.

The grant of a waiting line therefore comes at the latest in the second
cycle of the pair's next turn, at most 18 cycles after the first cycle of
the request, and its go two cycles later (20 cycles). This bound holds while
the destination would hold two credits in the next cycle in every cycle of
the wait, and the match's proof and the fabric's bound checker both count it
that way. For example, a request that first appears in the second cycle of
its turn and loses it is granted in the second cycle of the next turn, 18
cycles on, and has its go two cycles after that.

When one core is fed by every slice, each slice gets at least its own turn
on top, one line in 18 cycles, and the rest is shared by iSLIP.
The spread is uneven, because after every top grant the grant pointer sits
just past the top slice, so the single free slot of a rotation tends to go
to the same slice. In tb_fabric one slice gets 223 lines and the others 111
each over 2,000 cycles. The bound is unaffected.

The pointers move one cycle late, so that neither the taken signal nor the
next mask lies on the grant path. Each arbiter keeps the requests it saw,
and its pointer moves past the taken grant in the following cycle
(``DEFER`` of ``hyl_rr_arb``). A grant arbiter moves when the accept stage
takes its grant, and an accept arbiter in the cycle of its slice's go.
Nobody requests the arbiter in that cycle, so every match is the same as
with an immediate move. A slice's go is the OR of its live grants, since a
slice with a grant always accepts one, and only the agent number waits for
the accept arbiter. The two credits of a line are taken from the counter in
the busy cycle, which keeps the accept result off the counter's input.

I/O bridge
----------

``hyl_io_bridge`` is agent 8. It splits AXI bursts into line operations,
runs them against their home slices with the I/O messages of the link, and
answers the master once the home has finished. The read and write halves
share the request channel, taking turns when both have a line operation
ready.

==========================  ==================================================================
Module                      Job
==========================  ==================================================================
``hyl_io_burst_decode``     Checks a burst and gives the address bits that step within it
``hyl_io_addr_next``        Address of the next beat
``hyl_io_read``             Line reads in a 16-slot ring in acceptance order, data rows per slot
                            and half line, R walker replaying each burst beat by beat, CompAck
``hyl_io_wfill``            W walker, gathers the strobed bytes of each half line, starts line
                            operations
``hyl_io_write``            16 line write slots with data and strobe rows, IoWrite issue per ID,
                            merge of a partial write's current line, IoCommit or IoCancel
``hyl_io_order``            Per-ID order over a pool of entries
``hyl_io_bursts``           Write bursts from first data to B, B in order per ID
``hyl_io_credit``           Credit counter of one upstream channel
==========================  ==================================================================

Because all reads go through the ring in order, R beats of different bursts
do not interleave. The write half gathers a half line at a time and writes it
once, so a narrow beat needs no read-modify-write. The bridge sinks each
downstream flit in the cycle it arrives, and it keeps AWREADY, WREADY and
ARREADY low until the fabric returns its first request credit.

The bridge returns each downstream credit in the cycle after its flit. It
offers four response credits and eight data credits. Every line operation
owns its slot's data rows before its request goes out, so the data credits
limit only how fast lines can come, not how many. Eight is what the match
needs to keep two in hand while lines for the bridge come every two cycles,
because the credits of a line are back eight cycles after its match. A line
waiting for the bridge then gets the read-data bound like one waiting for a
core. With four, the match would run out after two lines and a third line
could wait past the bound.

APB register block
------------------

``hyl_apb_regs`` completes each access in its first access cycle. It holds
the four class masks, the I/O mask, the insertion mode, the interrupt status
and enable, the memory write error count, eight event counters and the ECC
count and log of each slice. Every register that software can read is
reset, the ROW and BANK fields of the ECC logs included, so an ECC_LOG reads
zero until the first uncorrectable error. Writes that would leave a mask
unusable are refused. An accepted mask write raises ``cfg_mask_update`` for
one cycle, which wakes the set waiters of all slices and counts as a wake
event for the passes in flight. Each slice drives an eight-bit event
vector, which comes out of the slice's own logic. The counters add in two
stages: the 64 event bits are registered as they arrive, and in the next
cycle each counter adds how many of its eight bits are set. That is why the
counts trail by two cycles, and why the slice's event logic and the
population count never share a cycle.

The maintenance registers drive the walkers directly. The operands stay in
their registers for the whole operation, because every write to them is
refused while BUSY is set, so the slices read them without a copy of their
own. A start is checked against the operands already written: set-and-way
sets below ``2**SET_W`` and in order, and filter ways the build has, or a
range whose first line is not above its last. An accepted start raises
``maint_start`` for one cycle from a register, clears the eight per-slice
done bits, and sets BUSY. Each ``maint_done`` pulse sets its slice's bit, and
the cycle in which the last one arrives clears BUSY and sets DONE and
IRQ_STATUS bit 2 at the next edge. WR_ERR collects ``mem_wr_err`` of every
slice while BUSY is set. The operand fan-out to eight slices is static during
a walk, so it can be timed as a multicycle path if it ever needs to be.

Reset and initialization
------------------------

All control state is reset synchronously. SRAM contents are not reset, and
data path registers such as flit registers and queue storage are not either,
because a valid bit that is reset guards each of them. After reset each
slice's tag pipeline walks the 256 rows of each bank, the four banks in
parallel, and writes zero into all tag columns and replacement rows. A zero
tag entry is invalid with an empty vector, and a zero row gives all ways
RRPV 0. The walk uses the write stage's own registers: the row count sits in
the set bits of its line register, and its tag word and replacement row are
held at zero. The macros' data and address pins therefore see the same
registers as in normal operation, and only the enables take the walk flag.

Until the walk is done, the slice's ``init_done`` is low, the tracker accepts
nothing and the pass arbiter is disabled. The fabric waits for all eight
slices before it loads the upstream credit counters, so no agent can send
anything before all slices are ready. The I/O bridge opens its AXI channels
on its first request credit. The memory ports hold their valid outputs low in
reset, and the slices issue no memory access before their first miss. The
register block answers APB accesses throughout.

Hit latency
-----------

The table follows an unloaded read hit through the RTL. Cycle 0 is the cycle
in which the request flit is valid on ``s_core_req_valid``. There is no
register between the top-level ports and the fabric.

=====  ================  ===============================================================
Cycle  Where             What happens
=====  ================  ===============================================================
0      Fabric ingress    Flit written into the core's request FIFO with its slice number
1      Slice input       FIFO head visible, the slice's request arbiter loads its register
2      Tracker           Flit at the slice, a free entry written
3      Pre-select        Entry requests a ``REQ`` pass and is picked as the candidate
4      Grant             Candidate granted, line and kind selected by its index
5      S1                Tag columns and replacement row read, lock mask, list joined
6      S2                16-way compare, hit found
7      Decide            Grant decided, data array read of the hit way launched
8      Data A            Bank address registered for beat 0 (the pass writes its tag in W)
9      Data B            Bank driven for beat 0
10     Data C            Beat 0 in the raw register, bank driven for beat 1
11     Data D, grant     Beat 0 corrected and written to the entry's slot, read data requested,
                         grant registered
12     Accept            Grant accepted, go registered
13     Tracker           Go taken
14     Data buffer       Beat 0 read from the beat-0 half
15     Slice output      Beat 0 on the slice's data output, crossbar steers it
16     Core port         Beat 0 in the destination register, ``m_core_ddat_valid``
17     Core port         Beat 1
=====  ================  ===============================================================

So the first beat reaches the core port 16 cycles after the request, two
cycles inside the 18 that the block is required to meet, and
``t_hit_latency`` measures 16 in both builds. The pre-select cycle is the one
cycle that the two-cycle arbitration adds. The count rests on three choices.
A new entry asks for its pass in the first cycle it holds the request, the
data read leaves from decide rather than from the write stage, and the match
is requested while beat 0 is being written into the buffer.
Beat 1 follows one cycle later in its fixed write slot, so it is always in
the buffer in time. The match's accept stage (cycle 12) takes the cycle in
which the slice used to wait between go and buffer read. The tracker reads
beat 0 from the buffer in the cycle after it takes the go, so beat 0 is at
the slice output two cycles after the go, which the crossbar relies on. The
distance from the request to the buffer read is three cycles as before, so
the rule against data array writes (``write_in_3``) is unchanged. A request
still up in the cycle of the go that empties its destination is dropped by
the fabric.

Timing
~~~~~~

The table gives the worst endpoint of each unit that has a failing endpoint
at 2.5 ns in either build or run of ``make synth`` on the whole design of
the RTL before the merged completion register, at the slow corner with ideal clocks, as slack before buffering and
after fan-out repair. The runs
and their constraints are described in the layout description ("Synthesis
of the full design"). After repair the worst paths are bound by logic depth.
The coherence engine, the data array, the data buffer, the memory ports, the
I/O bridge and the register block have no failing endpoint in either run.

==================  =====================  =====================  ==================================
Unit                Inclusive              Non-inclusive          Worst path
==================  =====================  =====================  ==================================
Tag pipeline        -568.8, -342.4 ps      -573.1, -334.3 ps      the arbiter's candidate set and
                                                                  valid through the pre-select
                                                                  (set compares, bank rules, class
                                                                  priority, 40-way round-robin) into
                                                                  the candidate register
Tracker             -428.1, -198.7 ps      -422.4, -310.7 ps      a snoop response or an entry's
                                                                  ``agent_reg`` through the CompAck
                                                                  and retirement checks into other
                                                                  entries' ``state_reg``
Memory handler      -257.4, -209.3 ps      -327.6, -190.0 ps      tracker state through the
                                                                  round-robin send pick to the
                                                                  writeback lines and fence marks
Replacement         +499.1, +503.4 ps      -219.0, -287.9 ps      ``u_lookup.d_cand_reg`` to the
                                                                  DRRIP selector
Maintenance walker  -468.0, -6.3 ps        -191.8, +187.4 ps      ``request_line_reg`` to
                                                                  ``request_valid_reg``
Fabric              +80.7, -7.7 ps         -79.8, -33.9 ps        the tracker's completion pointer
                                                                  through the round-robin pick to a
                                                                  destination's credit counter
==================  =====================  =====================  ==================================

Synthesis moves by more than 100 ps between runs on equal logic, so a
difference of a few tens of picoseconds says little about a change.

Two earlier timing changes stay in this RTL. The register block's
event inputs end in a register after one gate, so the slice's own event
logic (about 2.0 ns before its ``evt`` port) does not share a cycle with the
population count. The read-data match registers its grant, because the
slice drives its requests late (``m_ddat_req`` at about 1.3 ns) and the
single iSLIP step from the request through the grant and accept arbiters
into the busy flags and the go agent registers did not fit in that cycle.
The request now goes through the grant stage alone, and the accept stage
starts from registers. The match holds 72 more flops for the grant
register, and the crossbar 40 fewer, since a go is delayed by two cycles
instead of three.

Special cases
-------------

Misses and victims
~~~~~~~~~~~~~~~~~~

A miss pass with a candidate locks the victim way in the entry, queues the
memory read and updates the replacement row. The victim needs handling when
it is valid and either dirty or held by a core. In that case a writeback
buffer entry is reserved at the write stage if the victim is dirty or has an
exclusive holder (which may return dirty data), and a snoop queue place is
reserved if the vector is not empty. If either is missing, the pass parks on
``WB`` or ``SNPQ`` instead. The victim stage then queues SnpInv to all
holders and sets the entry's snoop count to the number of holders.

The victim stays valid in the LLC and locked by the entry. A request that
hits a locked way parks on the set, so a request for the victim line waits
until the fill is done. Dirty snoop data for the victim goes straight into
the reserved writeback buffer slot. Once every holder has answered, the entry
settles the victim in one of three ways.

- Dirty snoop data arrived. The buffer entry is sent.
- The LLC copy is dirty and no dirty data arrived. A ``VICT`` pass reads the
  LLC copy into the buffer entry, which is then sent.
- Nothing is dirty. The reservation is cancelled.

The memory read runs in parallel. The miss pass pushes it into the
tracker's read queue at its write stage, and the victim stage queues the
SnpInv in the next cycle, so the read never waits for a holder and the snoop
round trip hides under the memory latency. This is how the inclusive build
handles every LLC victim, and how the non-inclusive build handles the filter
victims described above. The ``FILL`` pass waits for both the data
and the settled victim, then writes the new tag into the victim way, writes
the line into the data array from the entry's slot, inserts its RRPV and
grants E from the same slot.

Waiting and wake-up
~~~~~~~~~~~~~~~~~~~

A parked entry wakes only as the head of its queue. For example, take three
misses A, B and C to set 0x100 whose class mask allows two ways, both held by
earlier misses. A parks at position 0, B at 1 and C at 2. When a holder's
CompAck arrives, A wakes, takes the freed way and leaves the queue, and B and
C move to positions 0 and 1. B then wakes as the new head and, finding no
way, parks again at its position. If the holder's CompAck arrives while B's
pass is between S1 and W, the pass sees the wake event for set 0x100 and B
goes straight back to ``READY``. A request D to set 0x100 that arrives while
B and C wait parks behind them even if a way is free at that moment.

Rules checked by the pipeline model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pipeline model (see the model description) checks these rules, and the
RTL must keep them:

- No requester is picked while the held candidate or a pass in SRAM1 or
  SRAM2 is on its set, or while a pass on its tag bank is in SRAM2, and the
  candidate is granted in the next cycle only while its requester still
  wants the pass.
- A new-request pass reserves its data bank for the 4th and 5th cycles after
  its grant, and a completion or snoop-result pass for the 5th and 6th. The
  reservation is made at the grant, and the pre-select counts the held
  candidate's reservation as made.
- The model takes the candidate mask at pre-select, one cycle before the RTL
  forms it in S1, and a pass in flight uses the class mask it saw then.
- The line-list append is written in the decide cycle of the compare. An
  entry that retires in that cycle is not matched.
- A park takes effect at the write stage. Retirements, memory-read returns,
  mask writes and grants are matched against the held candidate and the
  passes from SRAM1 to write.
- A requester that wants a pass is picked within 16 cycles.
- A requester whose command is of the same kind (data read or data write)
  as the held candidate's is skipped, so no two launches use one command
  port of the data array in the same cycle.
- A committed I/O write retires through the registered pick, which names
  an entry that wants to retire and loses a cycle to a CompAck at most once
  before it goes ahead of it. No cycle has two retirements.
- Ways of a set, the set's filter way and memory read slots are granted in
  age order. A request parks behind an older parked or woken waiter whose
  allowed ways overlap its candidates, and a grant to a waiter wakes the
  entries parked behind it.

Coherent I/O at the home
~~~~~~~~~~~~~~~~~~~~~~~~

The bridge is agent 8 and has no presence bit, so the tables treat the
whole presence as others. I/O requests use the same entries, passes and
line lists as core requests. An entry knows it serves the bridge from its
opcode (bit 2 set), and the decisions live in the same two action tables.

An IoRead that hits sends SnpOnce to an exclusive owner and otherwise reads
the LLC at once, holding the hit way until its CompAck like any read. Its
tag is written back unchanged. On a miss it queues a memory read without a
victim or a held way, and its ``FILL`` pass only delivers the slot. In the
non-inclusive build the IoRead holds the owner's filter way while SnpOnce is
out, so no filter victim choice can take it, and a SnpOnce answered without
data on a line outside the LLC goes on to a memory read.

An I/O write is acquired in three steps.

1. Every holder gets SnpInv. In the inclusive build this is the ``REQ``
   pass's own snoop job, and a dirty answer is written into the hit way by
   the ``SNPDONE`` pass. The non-inclusive build evicts the line's own filter
   entry the way it evicts a filter victim (state ``EVICT``), so dirty data
   reaches the LLC way of the line, or memory through a writeback buffer
   entry when the line is not in the LLC, and the filter entry is cleared.
2. A hit keeps its way. A miss takes a victim among the I/O mask's ways, or
   parks on the set, settles the victim as a demand miss does, reads memory
   for a partial write, and its ``FILL`` pass writes the victim way invalid.
3. The write answers with IoReady, or delivers the current line from its
   slot (snoop data, an LLC read or the memory data).

The entry then waits in phase ``GRANTED`` with its way held. IoCommit or
IoCancel reaches it on the response channel by entry number. The header sets
the entry's ``io_end`` and ``fix_pend`` flags, and a cancel also sets
``comp_mode``, which an I/O write does not use otherwise. The IoCommit beats
land in the entry's slot as snoop data does and are counted in ``beats``.
Once the line is in (or at once after IoCancel) the entry asks for a ``FIX``
pass, which writes the line dirty into the held way with an empty vector,
or writes nothing after IoCancel, and commits. IoDone leaves after the
commit report. When it has left, the entry asks the tracker to retire it.
The retirement takes a cycle in which no CompAck and no writeback slot
retires, and a request that has waited a cycle holds back the next CompAck,
so it is never starved.

Because an I/O write never holds a way before it is acquired, and answers
without waiting for any other write, an acquired write never waits for a way
that another write holds. For example, with two I/O ways in a set and two
writes of one ID, the second is not sent before the first's IoReady, and the
first already holds its way by then.

The I/O work added one flop to each request entry (``io_end``) and one to
the tracker (the aging flag of the retirement), 33 flops a slice, counted
from the RTL.

Errors
~~~~~~

A memory read error fills nothing. The ``FILL`` pass writes the victim way
invalid, grants "none" and delivers the poisoned slot, so the requester sees
``err``. An uncorrectable error in an LLC read is known only when the read's
beat 1 has been checked, four cycles after the write stage. The commit hook
is delayed to that cycle for all passes, and on an error it reports grant
"none" and removes the requester from the reported presence. The entry then
runs a ``FIX`` pass that removes the requester's bit from the stored
presence, and its CompAck is held back until that pass is done. A memory
write error is counted and raises the interrupt through the register block.

Metadata and SRAM budget
------------------------

The table gives the metadata per line and per filter entry against the
required limits.

=================  ===========  ===============  ============
Field              Inclusive    Non-inclusive    Filter entry
                   LLC line     LLC line
=================  ===========  ===============  ============
Tag PA[47:19]      29           29               29
Valid, dirty       2            2                none
Core-valid vector  8            none             8
Exclusive bit      1            none             1
Forwarder ID       3            none             3
RRPV or NRU        2            2                1
Total (limit)      45 (56)      33               42 (44)
=================  ===========  ===============  ============

The RAM wrappers (``hyl_sram_sp`` and ``hyl_sram_1r1w``) build an array
over 4,096 bits from the platform macro that gives the least placed area
when tiled, and smaller arrays from flops. Both take their macros from one
table (``rtl/include/hyl_sram_macros.vh``) with each macro's depth, width and
placed area. The writeback halves of the data buffer hold 2,048 bits each,
and are built from macros all the same, so that no line is kept in flops. The macros have no write mask, so
arrays that are written one way at a time have one macro column per way.
The choice leaves some macro bits unused, because no macro fits the arrays' widths. The
inclusive tag entry (43 bits) takes a 64-bit macro word, and the filter's
12-bit NRU row is padded to 17 bits so that its bank (256 rows) exceeds
4,096 bits and becomes a macro rather than 3,072 flops.

===================  ====================  ===================  ========  =========
Array                Per bank              Macro                Per bank  Per slice
===================  ====================  ===================  ========  =========
Tag, inclusive       16 columns 256 x 43   fakeram_256x64       16        64
Tag, non-inclusive   16 columns 256 x 31   fakeram7_256x32      16        64
Replacement row      256 x 32              fakeram7_256x32      1         4
Data                 8,192 x 256           fakeram7_256x256     32        128
Check bits           8,192 x 32            fakeram7_2048x39     4         16
Filter columns       12 columns 256 x 41   fakeram_256x64       12        48
Filter NRU row       256 x 17              fakeram_64x20        4         16
Data buffer          two halves 48 x 256   fakeregfile_64x64    none      8
Buffer fill          two halves 32 x 256   fakeregfile_32x46    none      12
Buffer writeback     two halves 8 x 256    fakeregfile_32x46    none      12
===================  ====================  ===================  ========  =========

The filter rows apply to the non-inclusive build only. Outside the slices,
the I/O bridge keeps its read rows (32 x 256) in six ``fakeregfile_32x46``
macros and its write rows with strobes (32 x 288) in seven.

Flop budget
-----------

The tables give the flops of each unit as measured by ``make synth`` in both
builds on this RTL. Synthesis keeps each slice whole, and the report assigns
every flop to a unit by its instance path (the patterns are in
``syn/units.tsv``), so the units add up to the design's total. All eight
slices have the same counts. The specification's limit is 8,000 flops a
slice.

====================  =========  =============  ===========================================
Slice unit            Inclusive  Non-inclusive  Large groups and why they are flops
====================  =========  =============  ===========================================
Tracker               4,760      4,760          Line addresses of the 40 entries and slots.
                                                A new request compares its line with the
                                                tail of every list in S1, so all 40 are
                                                read in the same cycle. Wait-queue links,
                                                victim lines of the eight writeback slots
                                                (bits above the set index only), request
                                                fields, the memory read queue, the
                                                retirement pick and the senders' pointers.
Memory handler        882        882            Pending-write list, a 16-bit key for each
                                                of 24 writes, and the line address of each
                                                writeback entry. Every read and write is
                                                compared with all of them at once. The
                                                maintenance fence marks and the read offer.
Data array            767        767            Raw read beat with its check bits (288)
                                                ahead of the SECDED decoder, the encoded
                                                write word (288), the read and write
                                                command stages and each bank's row.
Tag pipeline          705        650            Line and tag word of each stage from S1 to
                                                W, the pass arbiter's round-robin masks and
                                                its candidate register.
                                                The non-inclusive tag word is 12 bits
                                                narrower.
Snoop filter          none       400            Filter way and state of each entry and the
                                                victim writer's tag and set.
Coherence engine      261        261            Snoop job queue, four jobs of 61 bits.
Maintenance walker    76         76             Cursor, which the walk by address reuses as a
                                                line count, and the scan and pause counters.
Data buffer           76         76             Poison and memory-fill flags of the slots,
                                                the read ports' valid and beat flags, and
                                                the memory write that the flags take a
                                                cycle late, which is also the read's
                                                completion.
Replacement           15         15             DRRIP selector and bimodal counter.
Slice total           7,542      7,887          Limit 8,000
====================  =========  =============  ===========================================

Outside the slices the counts are the same in both builds.

====================  =======  ===================================================
Unit                  Flops    Large groups and why they are flops
====================  =======  ===================================================
Fabric                14,387   Ingress FIFOs of the nine agents, sized by their
                               credits, output registers for read data, one per
                               destination, and for write data and requests,
                               one per slice, and the read-data match pointers.
Memory port (each)    1,771    R and W queues of whole 512-bit beats, so that the
                               AXI outputs come from flops.
I/O bridge            3,527    Line addresses of the 16 write slots, the read
                               burst queue of 15 entries, and the half line being
                               gathered and the line being merged.
APB register block    971      Eight 32-bit event counters with their registered
                               event bits, and the ECC error logs.
Whole design          82,763   Inclusive; 85,523 non-inclusive
====================  =======  ===================================================

The timing of the same runs is described in the layout description
("Synthesis of the full design").

The timing changes (two-cycle pass arbitration and a registered retirement
pick) moved these flops in each slice,
counted from the RTL. ``make synth`` showed a net change of -3 flops a slice
against the 7,548 and 7,892 of the RTL before them. The mends of the set
waiters' age added two more in the non-inclusive slice.

======================================================  =====
Change                                                  Flops
======================================================  =====
Pass arbiter's blocked bits removed                     -40
Held candidate (valid, index, set, data use, class)     +21
Candidate's wake-event flag into S1                     +1
Allowed mask, valid bits to candidate mask and flag     -15
Registered retirement pick (valid, index)               +6
Senders' round-robin pointers (four of five bits)       +20
Entry made ready by the last write stage                +1
Memory read completion registered in the buffer         +7
Net, counted from the RTL                               +1
======================================================  =====

The count from the RTL and the synthesized net differ by 11 flops, five in
the tag pipeline and six in the memory handler. Synthesis merges registers
that hold the same bits, and the handler's copy of the completion register
was such a register, which has since been removed from the RTL.

Deviations from the plan
------------------------

The RTL differs from the architecture plan (Hauyne LLC architecture) as
follows.

- The read-data match adds a rotating top-priority diagonal to the plan's
  single iSLIP iteration, because iSLIP alone does not meet the wait bound
  of the specification ("Channels and credits").
- The tag pipeline has a victim stage after the write stage. The victim's
  column is re-read in the write slot and comes out of the SRAM one cycle
  later, so the line rebuild and the back-invalidation job need a stage of
  their own.
- The commit hook is reported four cycles after the write stage, when the
  ECC result of a hit's data read is known, so an uncorrectable error can
  change the reported grant. The specification bounds the commit by the
  first flit of the grant ("Verification hooks"). A Comp or WbAck waits for
  its entry's commit, a hit's data is ready only from its data array read,
  and a go in the cycle after a delivering write stage passes to another
  entry, so no first flit leaves the slice before its commit.
- An uncorrectable LLC read adds a ``FIX`` pass that drops the requester from
  the presence. The plan only said the error is logged and flagged. The
  specification does not let a requester that received data with ``err``
  into the presence ("Transaction table"), and the write stage has already
  written it there by the time the error is known, so the ``FIX`` pass takes
  the bit out again.
- Entries do not park on the memory read limit. Reads wait in the tracker's
  read queue, which cannot overflow because an entry has at most one read in
  it, and the memory handler holds the queue at 28 outstanding reads. This
  removes one wait queue and its wake logic.
- Parked entries wait in ordered queues and only the head wakes, where the
  plan woke all entries parked on a set. The specification requires waiters
  for a set to be served in age order.
- Writeback buffer entries are taken ahead of need into a two-entry pool in
  the tracker, so a miss can reserve one in its write stage without a round
  trip to the memory handler.
- The registered I/O and maintenance retirement pick keeps no register of
  the entry retired in the previous cycle. An entry that has retired wants
  nothing in the next cycle, so that register could never change which entry
  retires, and the bound checker asserts the rule instead.
- The senders pick round-robin and the retirement pick starts above the
  entry it held last, where the plan named no order. Lowest-first picks let
  one line wait about a thousand cycles behind younger ones.
- Data array reads (and writes) are granted at least two cycles apart. The
  plan had only the per-bank two-cycle rule, which let two commands of one
  kind on different banks collide in the shared read or write path of the
  data array and on its buffer port.
- The SRAM macro for each array is chosen by placed area, which puts the
  inclusive tag entry in a 64-bit macro word and pads the filter's NRU row.

What was run
------------

The flop counts come from ``make synth`` on both builds of the whole design
on the RTL before the merged completion register, less its seven flops, as
stated under `Flop budget`_. The cycle table of the hit path
was derived from the RTL, and ``t_hit_latency`` measures its total of 16
cycles. The timing table under `Timing`_ comes from the same ``make synth``
runs, on the same earlier RTL. The SRAM table was checked against the macro
table and the RAM wrappers' choice of macro for every array. The layout of
one slice at reduced capacity was run on this RTL (see the layout
description).
