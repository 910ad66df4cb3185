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
adds the SRAM simulation models. Handshakes, queues and invariants are
checked by SystemVerilog checkers under ``dv/checkers``, bound to the units
from outside the RTL.

Two parts of the slice were being reworked while this was written: the
integration of the snoop filter for the non-inclusive build (in
``hyl_tag_pipe``, ``hyl_coh_engine`` and ``hyl_slice``), and the ordering
and throughput of the tracker, the pass arbiter and the memory handler. The
structure below is stable. Details of those files that are likely to change
are marked as current behaviour.

Slice
-----

A slice owns 1 MiB of the cache, 1,024 sets of 16 ways, split into four
banks by set[1:0] (PA[7:6]). It contains the following units.

================  ========================================  ==================================================
Unit              Modules                                   Job
================  ========================================  ==================================================
Tracker           ``hyl_tracker``, ``hyl_tracker_entry``    32 request entries, 8 writeback slots, line lists,
                                                            wait queues, read-data and response senders
Tag pipeline      ``hyl_tag_pipe``, ``hyl_tag_arb``         Pass arbitration, tag and replacement SRAMs,
                                                            compare, decide, write, victim re-read
Replacement       ``hyl_repl``                              RRPV update, DRRIP selector, victim choice
Coherence engine  ``hyl_coh_engine``, ``hyl_presence``      Action per pass, presence update, snoop job queue
Snoop filter      ``hyl_snoop_filter``                      Private-line presence of the non-inclusive build
Data array        ``hyl_data_array``                        Four SECDED banks of line data
Data buffer       ``hyl_data_buffer``                       48 line slots in register-file macros
Memory handler    ``hyl_mem_handler``                       Memory reads, writeback buffer, pending writes
================  ========================================  ==================================================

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

===========  ===============================================================
State        Meaning
===========  ===============================================================
``FREE``     Unused
``READY``    Wants a pass
``LINE``     Waits in its line list for its predecessor to retire
``PARKED``   Waits in a resource queue (set, writeback buffer, snoop queue)
``ACTIVE``   Running, in phase ``SNOOP``, ``MISS`` or ``GRANTED``
===========  ===============================================================

An entry joins its line's list at its first pass. In the first SRAM cycle
(S1) its line is compared with the tail of each list (40 comparators of 42
bits). With no tail, or a tail that retires in that very cycle, the entry is
the line's head and the pass goes on. Otherwise it becomes the new tail, its
pass ends as a no-operation, and it waits in ``LINE`` until its predecessor
retires. A request retires on its CompAck and a writeback slot at its commit.
Note that the join order is the order of first passes, which is the subject
of the current ordering rework.

An entry that cannot go on parks in one of three wait queues, by reason.

=========  ==============================================  =========================
Reason     Cause                                           Wake event
=========  ==============================================  =========================
``SET``    No candidate way in the set, a locked hit, or   CompAck of a way holder
           older waiters for the same set                  in the set, any mask write
``WB``     No writeback buffer entry for the victim        A buffer entry available
``SNPQ``   No room in the snoop job queue                  Room in the queue
=========  ==============================================  =========================

Each waiter keeps a position that only counts down as waiters ahead of it
leave, so each queue (per set for ``SET``) is served in the order its
members first waited. Only the head wakes. A new request whose set has
waiters parks behind them even when a way is free, which keeps the age order
that the specification asks for ("Meetings on one line or resource").

Retirements and mask writes are not passes, so a wake event can fire while
the pass that is about to park is still in flight. The pipeline therefore
collects the wake events for the set of each stage, and a pass that parks
with a retryable reason goes back to ``READY`` when an event for its set
fired during its flight.

The tracker also owns the following.

- The memory read queue, a 32-deep FIFO of entry indices in the order the
  misses were decided. An entry has at most one read queued, so it never
  overflows.
- A pool of up to two writeback buffer entries taken from the memory handler
  ahead of need, so a miss can reserve one in its write stage.
- The victim line of each writeback buffer entry, written by the victim stage.
- The read-data sender toward the fabric's match, and the response sender
  (WbAck for slots, Comp for Upgrades), which holds its choice until the
  fabric takes it.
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
A      Arbitrate   ``hyl_tag_arb`` picks one requester, combinationally from the entries
S1     SRAM 1      Tag columns and replacement row of the bank read, locked-way mask and
                   set waiters formed, line list joined, entry fields read
S2     SRAM 2      16-way compare, hit way's tag entry selected, per-way valid, dirty,
                   empty and exclusive bits, allowed mask and lock mask registered
D      Decide      Coherence engine action, victim choice in ``hyl_repl``, new tag word,
                   data array read launched (hits and victim reads)
W      Write       Tag column and replacement row written, or the victim's column
                   re-read, data array write launched, snoop job queued, entry updated
V      Victim      Victim's tag entry rebuilt into its line, back-invalidation job queued
W+4    Commit      Commit hook pulsed with the data read's error status
=====  ==========  =======================================================================

The arbiter has three classes in fixed priority: completions (``SNPDONE``,
``FILL``, ``VICT`` and ``FIX`` passes) first, then writeback slots
(``EVICT``), then first passes of requests (``REQ``). Inside a class it is
round-robin. Completions first keep entries that already hold resources
moving, and the middle class is the reserved share that keeps writebacks from
starving behind new requests. Parked entries do not request, so the arbiter
never waits on them.

A requester is skipped in a cycle in any of these cases.

- A pass on its set is in S1, S2, D or W (the same-set rule).
- Its tag bank is the bank of the pass in decide, because that pass writes or
  re-reads its bank in the next cycle, when the new pass would read it.
- Its data bank is reserved in the cycles its own data command would need.
- It is a data read (or write) and another read (or write) was granted in the
  previous cycle, because the data array has one read path and one write
  path, each moving one beat per cycle whatever the bank.

Data bank reservations are an eight-bit shift register per bank. A read is
commanded from decide (three cycles after arbitration) and holds its bank in
the next two cycles, and a write is commanded from the write stage and holds
its bank in the two cycles after that. A first request pass reserves a read,
because it may hit.

The pipeline does not register whole sets. At the end of S2 it registers the
compare result, the selected entry, the per-way valid, dirty, empty and
exclusive bits, the replacement row and the candidate mask (class mask and
not locked, from values registered in S1). The victim is then picked in
decide from registered bits alone. A miss does not write a tag in its write
stage, so it uses that slot to read its victim's column again. The victim stage takes the column output, rebuilds the victim
line from the tag, the set and the slice number, and counts its holders.

The tag keeps PA[47:19] (29 bits), and PA[18:16] are not stored. Each of
them sits in exactly one term of the slice fold, so ``line_of`` in
``hyl_tag_pipe`` recovers it from the slice number and the other line bits.
For example, slice bit 1 is the XOR of PA[7+3k] for k from 0 to 13, so in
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
NOP       Not the line's head, the entry waits in its line list
========  ====================================================================

The pass kinds map onto the specification's transaction table
("Transaction table") as follows. A ``REQ`` pass that hits grants at once
when no other core needs a snoop, or snoops first. A ``SNPDONE`` pass runs once
every snoop response and any snoop data beats are in, and grants from the
snoop data or falls back to the LLC. A ``REQ`` pass that misses picks a
victim and queues the memory read, and the ``FILL`` pass writes the new line
into the victim way and grants E. An ``EVICT`` pass serves a WriteBack or
EvictClean. A ReadShared that finds sharers snoops only the forwarder, and
only when the forwarder's bit is among the others, otherwise it reads the
LLC and grants F.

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
tracker phase each: a request first settles its filter way (a hit, a free
way, or a victim that it back-invalidates while holding the LLC way it will
fill), then fills the LLC if the line is absent, and only then snoops and
grants. ``hyl_filter_ctl`` keeps the filter way and step of every entry, and
the ways other entries hold in a set form the filter's lock mask. Only core
WriteBacks and demand misses allocate LLC ways. Dirty data returned for a
filter victim goes into the LLC only where the line is present and its way
is not being replaced, otherwise to memory through a writeback buffer entry
reserved before the snoops. A WriteBack that allocates an LLC way with a
dirty victim hands the victim to ``hyl_victim_writer``, which reads it into
its own buffer slot and sends it to memory, one victim at a time, with the
victim way locked until the send.

Data array and data buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the four banks has 8,192 rows of 256 data bits and 32 check bits,
one SECDED byte per 64-bit word. A row is {set[9:2], way, beat}, so a line is
two consecutive rows of one bank. A command holds its bank for two cycles,
one per beat.

=====  ================================================================
Read   Work
=====  ================================================================
A      Bank address driven (beat 0, then beat 1 in the next cycle)
B      Macro output into the shared raw register (288 bits)
C      Check and correct, into the corrected register
D      Beat written to the buffer slot, line done after beat 1
=====  ================================================================

A write reads beat 0 from the buffer in its command cycle and beat 1 in the
next, encodes each beat on the way, and writes it into the bank one cycle
after its buffer read. A single-bit error is corrected in line and counted.
An uncorrectable one sets the slot's poison flag, is logged with its bank and
row, and makes the commit report grant "none" (see `Errors`_).

The data buffer holds 48 slots: tracker entries 0 to 31, incoming writebacks
32 to 39 (one per core) and outgoing writebacks 40 to 47 (the writeback
buffer). It is split into a beat-0 half and a beat-1 half, each a 48 x 256
one-read, one-write register file, so both beats of one line can move in one
cycle and beats of two lines can move in one cycle when they use different
halves. Each port has a fixed order of users.

=============  ======================================================================
Port           Users, first to last
=============  ======================================================================
Write          Data array read results (fixed slot, never refused), memory read data
               (both halves at once), core data (writeback, snoop and I/O beats)
Read           Data array writes (fixed slot, never refused), read data to the fabric,
               memory writes (both halves at once)
=============  ======================================================================

The read data sender is not refused either. The tracker holds back its
match request in a cycle when a data array write is three cycles away,
because that write would take the buffer read port in the cycle our beat 0
read needs it. A poison flag per slot follows the error state of the data in
the slot and becomes the ``err`` bit of the outgoing beats.

Memory handler and ports
~~~~~~~~~~~~~~~~~~~~~~~~

``hyl_mem_handler`` takes reads from the tracker's read queue, checks them
against writes in progress, and sends them through a one-entry output stage
with at most 28 outstanding. Read data goes straight into the entry's buffer
slot, both halves in one cycle, and the tracker hears of it in the next
cycle. A read held by a read-after-write hazard also holds the reads behind
it in the queue.

The writeback buffer has eight entries, each in state ``FREE``,
``RESERVED`` or ``SENT``. A miss reserves one before it sends any
back-invalidation. When the victim's data is in the entry (from a snoop or
from a ``VICT`` pass that reads the LLC copy), the tracker sends it with its
line address, and if no data turned up it cancels the reservation. Sent
entries leave in send order. The head is read from the buffer and offered to
the port in the next cycle, and the entry is freed as soon as the port takes
the write data. Its address then moves to a 24-entry pending-write list until
the write response comes back, so a stream of dirty victims is limited by
memory bandwidth and not by write latency.

The pending list keeps line bits [15:0] only. Two lines of one slice that
agree there are 4 MiB apart, and a false match only delays an access. A read
waits while its line matches a sent entry (full address), the send of this
cycle, or a pending write (partial address). A write waits while its line
matches a pending write, because AXI does not order writes with different
IDs.

Each ``hyl_axi_mem_port`` serves four slices, slices 0 to 3 on port 0. Reads
and writes are arbitrated round-robin across the slices into two-entry
queues (AR, AW and W, with AW and W entering together), so the AXI outputs
come from flops and the readies toward the slices depend only on queue
occupancy. R comes back through a two-entry queue and B through a register,
and both are steered by the top two ID bits. The read ID is {slice within the
port, entry} and the write ID is {slice within the port, pending-write
index}.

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

Read data is matched (``hyl_fabric_match``). A slice raises a request to
each destination for which it has a line ready. A destination with at least
two data credits grants one requesting slice round-robin, and each slice
accepts one of its grants round-robin. The grant pointer moves only when its
grant is accepted, which is one iSLIP iteration per two-beat line. The match
is registered as ``go`` to the slice, and both the slice and the destination
sit out the next cycle, so their second beat can follow without a gap.
``hyl_fabric_ddat`` delays each go by three cycles, the fixed time from go to
beat 0 at the slice, and uses the delayed copy to steer both beats into the
destination's output register. By the plan's estimate, one output queue per
slice would have held uniform traffic near 60% of the ports' bandwidth by
head-of-line blocking, which is why the data path is matched rather than
queued.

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

APB register block
------------------

``hyl_apb_regs`` completes each access in its first access cycle. It holds
the four class masks, the I/O mask, the insertion mode, the interrupt status
and enable, the memory write error count, eight event counters and the ECC
count and log of each slice. Writes that would leave a mask unusable are
refused. An accepted mask write raises ``cfg_mask_update`` for one cycle,
which wakes the set waiters of all slices and counts as a wake event for the
passes in flight. Each slice drives an eight-bit event vector. The per-cycle
sum over the slices is registered before the 32-bit add, which keeps the
population count out of the adder path and is why the counts trail by two
cycles. The maintenance walker of the plan is not built, and its registers
are reserved.

Reset and initialization
------------------------

All control state is reset synchronously. SRAM contents are not reset, and
data path registers such as flit registers and queue storage are not either,
because a valid bit that is reset guards each of them. After reset each
slice's tag pipeline walks the 256 rows of each bank, the four banks in
parallel, and writes zero into all tag columns and replacement rows. A zero
tag entry is invalid with an empty vector, and a zero row gives all ways
RRPV 0.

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
3      Pass arbiter      Entry requests a ``REQ`` pass and is granted
4      S1                Tag columns and replacement row read, lock mask, list joined
5      S2                16-way compare, hit found
6      Decide            Grant decided, data array read of the hit way launched
7      Data A            Bank driven for beat 0 (the pass writes its tag in W)
8      Data B            Beat 0 in the raw register, bank driven for beat 1
9      Data C            Beat 0 checked and corrected
10     Data D, match     Beat 0 written to the entry's slot, match requested and made,
                         go registered
11     Tracker           Go taken
12     Tracker           Fixed delay, no work
13     Data buffer       Beat 0 read from the beat-0 half
14     Slice output      Beat 0 on the slice's data output, crossbar steers it
15     Core port         Beat 0 in the destination register, ``m_core_ddat_valid``
16     Core port         Beat 1
=====  ================  ===============================================================

So the first beat reaches the core port 15 cycles after the request, three
cycles inside the 18 that the block is required to meet. The count rests on
three choices. A new entry asks for its pass in the first cycle it holds the
request, the data read leaves from decide rather than from the write stage,
and the match is requested while beat 0 is being written into the buffer.
Beat 1 follows one cycle later in its fixed write slot, so it is always in
the buffer in time. Cycle 12 does no work. It keeps the distance from go to
beat 0 at three cycles, which the crossbar relies on, and it is the first
cycle to take back if a stage has to be added elsewhere on this path.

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

The memory read runs in parallel. The ``FILL`` pass waits for both the data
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

- No pass is arbitrated while a pass on the same set is in SRAM1, SRAM2 or
  decide, or while a pass on the same tag bank is in decide.
- A new-request pass reserves its data bank for the 4th and 5th cycles after
  arbitration, and a completion or snoop-result pass for the 5th and 6th. The
  reservation is made at arbitration.
- The candidate mask is registered at arbitration, and a pass in flight uses
  the class mask it saw then.
- The line-list append is written in the decide cycle of the compare. An
  entry that retires in that cycle is not matched.
- A park takes effect at the write stage. Retirements, memory-read returns,
  mask writes and grants are matched against passes from SRAM1 to write.
- Ways of a set, the set's filter way and memory read slots are granted in
  age order. A request parks behind an older parked or woken waiter whose
  allowed ways overlap its candidates, and a grant to a waiter wakes the
  entries parked behind it.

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
when tiled, and smaller arrays from flops. The macros have no write mask, so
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
===================  ====================  ===================  ========  =========

The filter rows apply to the non-inclusive build once the filter is
connected. Outside the slices, the I/O bridge keeps its read rows (32 x 256)
in six ``fakeregfile_32x46`` macros and its write rows with strobes
(32 x 288) in seven.

Flop budget
-----------

The tables give the flops of each unit as measured by ``make synth`` on the
RTL of commit 2019d4f, in both builds. Synthesis keeps each slice whole, and
the report assigns every flop to a unit by its instance path (the patterns are
in ``syn/units.tsv``), so the units add up to the design's total. All eight
slices have the same counts. The specification's limit is 8,000 flops a slice.
The macro counts of the same runs match the SRAM table above.

====================  =========  =============  ===========================================
Slice unit            Inclusive  Non-inclusive  Large groups and why they are flops
====================  =========  =============  ===========================================
Tracker               4,775      4,775          Line addresses of the 40 entries and slots
                                                (1,680). A new request compares its line
                                                with the tail of every list in S1, so all
                                                40 are read in the same cycle. Wait-queue
                                                links (480), victim lines of the eight
                                                writeback slots (336), request fields
                                                (txid 192, agent 160, way 128) and the
                                                memory read queue (160).
Memory handler        859        859            Pending-write list, 16 line bits for each
                                                of 24 writes (384), and the line address of
                                                each writeback entry (336). Every read and
                                                write is compared with all of them at once.
Tag pipeline          767        713            Line and tag word of each stage from S1 to
                                                W (about 42 each), the pass arbiter's
                                                round-robin masks (72) and the row select
                                                of the 64 tag SRAM wrappers (64). The
                                                non-inclusive tag word is 12 bits narrower.
Data array            677        677            Raw read beat with its check bits (288) and
                                                the corrected beat (256), the registers on
                                                either side of the SECDED decoder.
Snoop filter          none       445            Filter way and state of each entry (192),
                                                the row select of the 48 filter SRAM
                                                wrappers (48) and the victim writer's tag
                                                and set (39).
Coherence engine      261        261            Snoop job queue, four jobs of 61 bits (244).
Data buffer           53         53             One poison flag per buffer slot (48).
Replacement           15         15             DRRIP selector and bimodal counter.
Slice total           7,407      7,798          Limit 8,000
====================  =========  =============  ===========================================

Outside the slices the counts are the same in both builds.

====================  =======  ===================================================
Unit                  Flops    Large groups and why they are flops
====================  =======  ===================================================
Fabric                20,183   Ingress FIFOs of the nine agents, four slots per
                               class as their credits require: data (9,604),
                               requests (2,000), responses (760) and snoop
                               responses (448). Output registers for read data,
                               one per destination (2,463), and for write data
                               (2,136) and requests (456), one per slice.
Memory port (each)    2,292    Two-entry R queue (1,040) and W queue (1,024) of
                               whole 512-bit beats, so that the AXI outputs come
                               from flops.
I/O bridge            3,492    Line addresses of the 16 write slots (672), the read
                               burst FIFO (528), and the half line being gathered
                               and the line being merged (256 each).
APB register block    775      Eight 32-bit event counters (256) and the ECC error
                               logs (360).
Whole design          88,290   Inclusive; 91,418 non-inclusive
====================  =======  ===================================================

The timing of the same runs is described in the layout description
("Synthesis of the full design").

Deviations from the plan
------------------------

The architecture plan (Hauyne LLC architecture) was reviewed and fixed
before the RTL was written. The RTL differs from it as follows.

- The tag pipeline has a victim stage after the write stage. The victim's
  column is re-read in the write slot and comes out of the SRAM one cycle
  later, so the line rebuild and the back-invalidation job need a stage of
  their own.
- The commit hook is reported four cycles after the write stage, when the
  ECC result of a hit's data read is known, so an uncorrectable error can
  change the reported grant. The specification bounds the commit by the
  first flit of the grant ("Verification hooks"). Read data leaves the slice
  later than that on all paths, but the Comp of an Upgrade can leave from
  the cycle after the write stage, three cycles before its commit, so this
  path does not meet the bound yet.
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
- Data array reads (and writes) are granted at least two cycles apart. The
  plan had only the per-bank two-cycle rule, which let two commands of one
  kind on different banks collide in the shared read or write path of the
  data array and on its buffer port.
- The SRAM macro for each array is chosen by placed area, which puts the
  inclusive tag entry in a 64-bit macro word and pads the filter's NRU row.

The following parts of the plan are not built.

- The slice does not yet implement the home side of the I/O messages
  (IoRead with SnpOnce, IoWritePartial and IoWriteFull with the I/O mask,
  IoReady, IoCommit, IoCancel and IoDone). The bridge is complete and
  connected, but ``cfg_io_mask`` is unused in the slice, an I/O request is
  decided as a ReadUnique from an agent without a presence bit, and IoCommit
  and IoCancel are accepted and dropped.
- The maintenance walker (``hyl_maint_walker``) does not exist, as the
  specification states ("Maintenance").

What was run
------------

The flop and macro counts come from ``make synth`` on both builds of the
whole design at commit 2019d4f, as stated under `Flop budget`_. The cycle table of the hit path was derived from the RTL
and not measured here. Lint, the tests, the elaboration check and layout
were not run for this description.
