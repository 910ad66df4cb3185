Hauyne LLC interface specification
==================================

Hauyne is the shared last-level cache and coherence home of an eight-core
tile. Eight slices of 1 MiB each hold 16-way sets of 64-byte lines and track
the cores' private L2 caches with MESIF. The block talks to the cores over a
credit-based link of our own, to memory over two AXI4 masters, to devices over
one coherent AXI4 slave, and to software over APB. There is one clock and one
synchronous reset.

Two builds have identical ports. The inclusive build (``INCLUSIVE = 1``) keeps
a core-valid vector, an exclusive bit and a forwarder ID in every LLC tag, and
every line held by a core is also in the LLC. The non-inclusive build
(``INCLUSIVE = 0``) tracks private lines in a per-slice snoop filter and fills
the LLC from L2 writebacks as well as from demand misses.

This document states what is seen at the ports and registers. It is the
reference for the testbench and the reference model. Where the RTL and this
text disagree, this text decides which one is fixed.

Parameters
----------

============  =======  ==========================================================
Parameter     Default  Meaning
============  =======  ==========================================================
INCLUSIVE     1        1 selects the inclusive build, 0 the non-inclusive build
SET_W         10       Set index bits per slice; layout runs use a smaller value
============  =======  ==========================================================

Ports
-----

All core-link buses are vectors over the eight cores, core ``c`` in bits
``[c*W +: W]``. The memory buses are vectors over the two ports in the same
way. Flit layouts are given under `Core link`_.

======================  =====  ========  ===========================================
Signal                  Dir    Width     Meaning
======================  =====  ========  ===========================================
clk                     in     1         Clock, about 400 MHz
rst                     in     1         Synchronous reset, active high
s_core_req_valid        in     8         Request flit valid
s_core_req_flit         in     8 x 53    Request flit
s_core_req_credit       out    8         One request credit returned
s_core_ursp_valid       in     8         Upstream response flit valid
s_core_ursp_flit        in     8 x 52    WriteBack, EvictClean, IoCommit, IoCancel
s_core_ursp_credit      out    8         One response credit returned
s_core_srsp_valid       in     8         Snoop response flit valid
s_core_srsp_flit        in     8 x 13    Snoop response or CompAck
s_core_srsp_credit      out    8         One snoop-response credit returned
s_core_udat_valid       in     8         Upstream data beat valid
s_core_udat_flit        in     8 x 267   Upstream data beat
s_core_udat_credit      out    8         One data-beat credit returned
m_core_snp_valid        out    8         Snoop flit valid
m_core_snp_flit         out    8 x 52    Snoop flit
m_core_snp_credit       in     8         One snoop credit returned by the core
m_core_drsp_valid       out    8         Downstream response flit valid
m_core_drsp_flit        out    8 x 17    Comp, WbAck, IoReady, IoDone
m_core_drsp_credit      in     8         One response credit returned by the core
m_core_ddat_valid       out    8         Read data beat valid
m_core_ddat_flit        out    8 x 274   Read data beat
m_core_ddat_credit      in     8         One data-beat credit returned by the core
m_mem_aw*, w*, b*       both   per port  AXI4 write channels, 7-bit IDs, 512-bit data
m_mem_ar*, r*           both   per port  AXI4 read channels, 7-bit IDs, 512-bit data
s_io_aw*, w*, b*        both   1         AXI4 write channels, 8-bit IDs, 256-bit data
s_io_ar*, r*            both   1         AXI4 read channels, 8-bit IDs, 256-bit data
s_apb_*                 both   1         APB3 slave, 12-bit address, 32-bit data
irq                     out    1         Level interrupt, see the status register
======================  =====  ========  ===========================================

The AXI4 signals present are ID, ADDR, LEN, SIZE, BURST, CACHE and PROT on the
address channels (LOCK as well on the I/O slave), DATA, STRB and LAST on W,
ID and RESP on B, and ID, DATA, RESP and LAST on R. There is no QOS, REGION
or USER signal.

Reset and initialization
------------------------

``rst`` is sampled on the rising edge of ``clk`` and resets every control
register of the block. SRAM contents are not reset. There is one clock
domain, so a reset always covers the whole block.

After reset each slice clears its tag, replacement and filter rows, which
takes 256 cycles with the four banks in parallel. Until every slice has
finished, the block returns no upstream credit, holds ``s_io_awready``,
``s_io_wready`` and ``s_io_arready`` low, drives no valid on the memory ports
and answers APB accesses normally. No port accepts a transfer while the logic
behind it is in reset or initializing. After initialization the block returns
the full upstream credit of every channel one credit per cycle.

Downstream credit counters start at zero after reset. A core returns its
downstream credits after its own reset, at most 63 on each channel, because
the block counts them in six bits. A reset that arrives in mid-traffic
drops every transaction in flight. The cores must be reset with the block, and
the memory and I/O sides must treat the reset as the end of every outstanding
AXI transaction.

Addresses
---------

A line address is PA[47:6]. The slice is chosen by an XOR fold: slice bit
``i`` is the XOR of PA[6+3k+i] for k from 0 to 13. Within a slice, PA[15:6]
selects one of 1,024 sets and PA[7:6] one of four banks. Software sees the
slice hash only through performance.

Core link
---------

Channels and credits
~~~~~~~~~~~~~~~~~~~~

Every channel carries one flit per cycle at most and is credit based. The
sender keeps a credit counter per channel that starts at zero after reset. It
sends a flit only while the counter is non-zero and decrements it for every
flit. The receiver pulses ``credit`` for one cycle for each buffer slot it
frees. A data beat takes one credit, so a line takes two.

==================  =========  ===============  ========================================
Channel             Direction  Upstream depth   Messages
==================  =========  ===============  ========================================
Request (req)       up         2                ReadShared, ReadUnique, Upgrade,
                                                IoRead, IoWritePartial, IoWriteFull
Response (ursp)     up         2                WriteBack, EvictClean, IoCommit, IoCancel
Snoop resp (srsp)   up         2                SnpResp, CompAck
Data (udat)         up         2 beats          WriteBack data, snoop data, I/O write data
Snoop (snp)         down       core's own       SnpShared, SnpUnique, SnpInv, SnpOnce
Response (drsp)     down       core's own       Comp, WbAck, IoReady, IoDone
Data (ddat)         down       core's own       Read data with the granted state
==================  =========  ===============  ========================================

Message classes never block each other. A response, snoop response or data
beat is always accepted by the block once its credit is held, whatever the
state of the request channel.

The two beats of a line are sent beat 0 first. On the downstream data channel
the beats of different lines are never interleaved on one core port.

The upstream depths are the same for every agent, the I/O bridge included.
Each agent has one queue per upstream channel in the fabric, and each slice
has one input register per channel. A flit that is valid at the port in
cycle 0 is in its queue in cycle 1, moves into the input register of its
home slice at the end of cycle 1 when that register is empty or is being
emptied, and is taken by the slice in cycle 2 when the slice can take it (a
request needs a free tracker entry). Its credit is pulsed in the first cycle
the flit sits in the input register, so in cycle 2 when nothing waits, and a
core that sends in the cycle after it sees a credit gets two flits through
every three cycles on each channel. A queue is first in, first out, so a
flit for one slice also waits behind its agent's older flit for another
slice. When the queue heads of several agents are for one slice, a
round-robin arbiter over the nine agents picks one each time the input
register is loaded, so a head waits for at most eight flits of other agents.

The block can use a downstream credit in the cycle after its pulse. A core
that returns each credit in the cycle after the flit needs three snoop or
response credits to take one flit every cycle, and eight data credits to
take one line every two cycles.

Read data waits for the core port a bounded time. Inside the block, a slice
asks for the destination agent once a line for it is complete. If the slice
keeps asking, the line is granted within 2 x NA cycles of the first cycle
of the request, where NA is the number of agents (nine: eight cores and the
I/O bridge), so within 18 cycles, and beat 0 reaches the core port five
cycles after the grant. The bound holds while, in every cycle of the wait,
the block will hold at least two data credits of the destination in the next
cycle, counting the credits returned in this cycle and the two of any line
taken for the destination in this cycle. To meet that condition at full
rate, an agent must offer at least eight data credits and return each one in
the cycle after its beat. Every core must do so to be given the bound, and
the I/O bridge does.

That bound holds for the slice's request, not for a particular line. When a
slice holds several complete lines for one destination, the order in which
it sends them is free, and a line that was ready first may go after lines
that became ready later. Only the retirement bound (`Retirement bound`_)
limits how long a line waits there.

Flit formats
~~~~~~~~~~~~

Fields are listed from bit 0 upward. ``line`` is PA[47:6]. ``slice`` and
``entry`` name the home slice and its tracker entry. A core copies them from
the snoop or grant it answers, so the reply reaches the same entry.

Request flit, 53 bits.

======  ======  =========================================================
Bits    Field   Encoding
======  ======  =========================================================
2:0     opcode  0 ReadShared, 1 ReadUnique, 2 Upgrade, 4 IoRead,
                5 IoWritePartial, 6 IoWriteFull; others reserved
44:3    line    Line address
50:45   txid    Requester's transaction ID, returned with the grant
52:51   cos     Class of service 0 to 3, selects the way mask for a fill
======  ======  =========================================================

Upstream response flit, 52 bits.

======  ======  =========================================================
Bits    Field   Encoding
======  ======  =========================================================
1:0     opcode  0 WriteBack, 1 EvictClean, 2 IoCommit, 3 IoCancel
43:2    line    Line address (WriteBack, EvictClean)
46:44   slice   Home slice (IoCommit, IoCancel)
51:47   entry   Home entry (IoCommit, IoCancel)
======  ======  =========================================================

A WriteBack or EvictClean is routed by the hash of ``line``. IoCommit and
IoCancel are routed by ``slice``. Unused fields are zero.

Snoop response flit, 13 bits.

======  ======  =========================================================
Bits    Field   Encoding
======  ======  =========================================================
0       kind    0 SnpResp, 1 CompAck
3:1     slice   Home slice, copied from the snoop or grant
8:4     entry   Home entry, copied from the snoop or grant
10:9    final   SnpResp only: the holder's state afterwards,
                0 I, 1 S, 2 unchanged
11      data    SnpResp only: two data beats follow on the data channel
12      dirty   SnpResp only: the data is dirty
======  ======  =========================================================

Upstream data flit, 267 bits.

=======  ======  ========================================================
Bits     Field   Encoding
=======  ======  ========================================================
1:0      kind    0 WriteBack data, 1 snoop data, 2 I/O write data
4:2      slice   Home slice (for WriteBack data, the hash of the line)
9:5      entry   Home entry for snoop and I/O data; zero for WriteBack
10       beat    0 for bytes 0 to 31, 1 for bytes 32 to 63
266:11   data    Beat data, byte 0 in bits 7:0
=======  ======  ========================================================

Snoop flit, 52 bits.

======  ======  =========================================================
Bits    Field   Encoding
======  ======  =========================================================
1:0     opcode  0 SnpShared, 1 SnpUnique, 2 SnpInv, 3 SnpOnce
43:2    line    Line address
46:44   slice   Home slice
51:47   entry   Home entry
======  ======  =========================================================

Downstream response flit, 17 bits.

======  ======  =========================================================
Bits    Field   Encoding
======  ======  =========================================================
1:0     opcode  0 Comp, 1 WbAck, 2 IoReady, 3 IoDone
7:2     txid    Request's txid (Comp, IoReady, IoDone); zero for WbAck
10:8    slice   Home slice
15:11   entry   Home entry, for the CompAck or IoCommit that follows
16      err     IoReady, IoDone: the operation failed
======  ======  =========================================================

Downstream data flit, 274 bits.

=======  ======  ========================================================
Bits     Field   Encoding
=======  ======  ========================================================
5:0      txid    Request's txid
8:6      slice   Home slice
13:9     entry   Home entry, for the CompAck that follows
15:14    grant   0 F, 1 E, 2 M, 3 none (I/O data, or data with err set)
16       err     Uncorrectable or memory error: the data must not be used
17       beat    0 for bytes 0 to 31, 1 for bytes 32 to 63
273:18   data    Beat data, byte 0 in bits 7:0
=======  ======  ========================================================

Rules for the L2
~~~~~~~~~~~~~~~~

An L2 that follows these rules can never deadlock the block or lose data.
The testbench's L2 models obey them and check the block's side of each.

1. An L2 sends a request only after it has reserved buffer space for the
   whole reply (two data beats or a response). It accepts read data,
   responses and snoops without waiting for any eviction of its own to make
   progress, so it returns downstream credits independently of evictions.
2. An L2 has at most one eviction (WriteBack or EvictClean) outstanding per
   slice until the WbAck arrives, and sends no request for a line whose
   eviction is unacknowledged.
3. A snoop that finds the line in the L2's writeback buffer is answered at
   once from that copy: a WriteBack copy returns its data with the dirty flag
   and final state I, an EvictClean copy returns no data and final state I.
4. An Upgrade pins the line in the L2. If a snoop invalidates the pinned copy
   before the grant, the L2 accepts read data in reply to the Upgrade.
5. The L2 sends CompAck (in the snoop-response class) after the last data
   beat or the Comp of every grant, including a grant whose data carries
   ``err``.
6. The L2 never installs a line whose data carries ``err``. Such a grant
   leaves the L2 in I.
7. S, F and E lines may be dropped silently. An M line leaves only by
   WriteBack or through a snoop.

Snoop responses
~~~~~~~~~~~~~~~

An L2 answers every snoop with exactly one SnpResp.

=========  =======  ====  =====  =========
Snoop      Holder   Data  Dirty  Final
=========  =======  ====  =====  =========
SnpShared  M        yes   1      S
SnpShared  E, F     yes   0      S
SnpShared  S        no    0      S
SnpUnique  M        yes   1      I
SnpUnique  E, F     yes   0      I
SnpUnique  S        no    0      I
SnpInv     M        yes   1      I
SnpInv     E, F, S  no    0      I
SnpOnce    M        yes   1      unchanged
SnpOnce    E, F, S  no    0      unchanged
any        I        no    0      I
=========  =======  ====  =====  =========

A line in the writeback buffer answers SnpShared, SnpUnique and SnpInv as
rule 3 says. A SnpOnce that finds the line in the writeback buffer returns the
data with the dirty flag and final state unchanged. A SnpOnce response never
changes presence, whatever final state it reports, so the owner's WriteBack
that follows is still accepted as the owner's.

Home behaviour
--------------

Line state and presence
~~~~~~~~~~~~~~~~~~~~~~~

For every line the home keeps a core-valid vector and an exclusive bit (in
the LLC tag in the inclusive build, in the snoop filter in the other). When
the exclusive bit is set, the one core in the vector may hold the line E or M.
Otherwise the vector lists S and F holders, and the forwarder ID names the
last core granted F. Presence may over-state the holders, because S, F and E
lines are dropped silently, but it never under-states them. The LLC keeps its
own valid and dirty bits for its copy of the data.

Before deciding, the home removes the requester's own bit from the presence,
because an L2 never requests a line it still holds. The exception is an
Upgrade. An Upgrade pins the line, so its requester's bit is set exactly when
the requester still holds the line.

Transaction table
~~~~~~~~~~~~~~~~~

"Others" is the presence without the requester. "Fallback" means the LLC
copy on a hit, and otherwise a memory read.

.. list-table::
   :header-rows: 1
   :widths: 12 20 34 14 20

   * - Request
     - Others
     - Action
     - Grant
     - Presence afterwards
   * - ReadShared
     - none
     - fallback
     - E
     - requester, exclusive
   * - ReadShared
     - one exclusive owner O
     - SnpShared to O, then O's data if it sent data, else fallback
     - F, or E if O ends in I
     - O and requester with F to the requester, or the requester alone, exclusive
   * - ReadShared
     - sharers, forwarder bit set
     - SnpShared to the forwarder, then its data if it sent data, else fallback
     - F
     - others and requester, forwarder = requester
   * - ReadShared
     - sharers, forwarder bit clear
     - fallback
     - F
     - others and requester, forwarder = requester
   * - ReadUnique
     - none
     - fallback
     - E
     - requester, exclusive
   * - ReadUnique
     - owner or sharers
     - SnpUnique to the owner or forwarder, SnpInv to the other sharers, then forwarded data if any, else fallback
     - M if the data came dirty, else E
     - requester, exclusive
   * - Upgrade
     - requester's bit set
     - SnpInv to the others
     - Comp (E)
     - requester, exclusive
   * - Upgrade
     - requester's bit clear
     - as ReadUnique
     - data as ReadUnique
     - as ReadUnique
   * - WriteBack
     - writer is the exclusive owner
     - write the line into the LLC as dirty
     - WbAck
     - writer removed
   * - WriteBack
     - writer is not the owner
     - drop the data
     - WbAck
     - writer's bit cleared
   * - EvictClean
     - any
     - clear the writer's bit
     - WbAck
     - writer's bit cleared

Further rules of the table:

- Dirty data that a SnpShared returns is written into the LLC as dirty. In
  the non-inclusive build, when the LLC does not hold the line, it is written
  to memory instead, and the LLC still does not hold the line afterwards.
- When ReadUnique grants M, the LLC copy is not written.
- A snoop that returns no data because the holder dropped the line silently
  makes the home use the fallback.
- In the non-inclusive build, a request that misses the LLC while the filter
  shows holders that its row snoops takes its LLC way as any miss does, and
  then sends those snoops. It reads memory only as the fallback, once every
  snoop response has come in without data, so a holder that sends data saves
  the memory read. Clean snoop data or the memory data fills the way. After
  dirty snoop data the way is left invalid, by the two rules above.
- The inclusive build always allocates the LLC on a miss. The non-inclusive
  build allocates on demand misses and on WriteBacks from the exclusive owner.
  A WriteBack that misses the LLC takes its victim among the ways of
  COS_MASK[0] that no entry holds, whatever class the core's requests use.
  When there is none it parks on its set (see `Waiting for resources`_)
  until a way of that mask is free, and its WbAck waits with it. Like a
  miss, it also parks while older waiters of its set are waiting, and takes
  its way in age order with them. When the way it takes holds a dirty line,
  it first needs a writeback buffer entry for that line and waits for one
  in age order with the other waiters, and its WbAck waits with it.
- Read data with ``err`` set carries grant "none". The requester stays I and
  is not added to the presence. The entry still waits for CompAck.

For example, core 0 holds X in E, and X has lost its LLC copy to another
line. Core 2's ReadShared of X takes a way, sends SnpShared to core 0 and,
when core 0 answers with data, fills the way with that data and grants F to
core 2 without a memory read of X. Had core 0 dropped X silently, its answer
would bring no data, and the home would then read X from memory.

Back-invalidation
~~~~~~~~~~~~~~~~~

A miss that must replace an LLC line with a non-empty vector (inclusive
build), or a snoop filter entry (non-inclusive build), sends SnpInv to every
core in the victim's vector. A writeback buffer entry is reserved for the
victim's dirty data before the snoops are sent. The victim stays valid and
locked until its holders have answered and its dirty data has been placed,
so a request for the victim line waits. The requester's own memory read does
not wait for the holders. It may reach the memory port before, between or
after their SnpInv responses, and that order is free. The fill of the LLC
and the requester's grant come after both the memory data and the last
SnpInv response with its data beats. The fill always writes the victim way,
with the new line or as invalid when the memory read failed.

Dirty data returned to the back-invalidation of an inclusive LLC victim goes
to memory through the reserved writeback buffer entry, never into the
victim's own way.

A request whose line has a filter entry takes no filter victim. When that
entry shows holders, the snoops of the request's own row are sent before its
memory read (see `Transaction table`_), unlike the SnpInv of a victim.

In the non-inclusive build the home looks the filter victim's line up in the
LLC in the same pass that chooses the victim. The victim's dirty data is
written into the victim's LLC way, as dirty, only when the line is present
there and no transaction is replacing that way, the requester's own fill
included. In every other case it goes to memory through the reserved
writeback buffer entry, and a fill that replaces the victim's LLC way
removes the victim's line from the LLC. A victim that answers without dirty
data leaves its LLC copy as it was, unless a fill replaces the way.

A memory read error during a back-invalidation fills nothing. The requester
gets read data with ``err`` set, and the LLC way chosen for the fill is
written invalid. The back-invalidation still completes: the victim's filter
entry is removed and its dirty data is placed by the rule above, where the
requester's fill counts as replacing its way even though it writes the way
invalid.

For example, core 1 holds line V in M, the LLC holds an older clean copy of
V in way 5, and V is the filter victim of core 2's ReadUnique of line R,
which misses the LLC and picks way 5 for its fill. The home sends SnpInv V
to core 1 and the memory read of R. Core 1's dirty data goes to memory as a
write of V, R is written into way 5, and a later read of V misses the LLC
and returns core 1's data from memory. Had the fill picked way 9 instead,
V's dirty data would have been written into way 5 and no memory write of V
would have been issued. With a read error on R, way 5 is written invalid and
V's dirty data still goes to memory.

Dirty data returned to the SnpInv of an I/O write is written into the LLC if
the line is present there, and otherwise to memory, before the home answers
with IoReady or the current line. An IoCancel therefore loses nothing.

I/O transactions
~~~~~~~~~~~~~~~~

The I/O bridge (agent 8) has no presence bit, so for its requests the others
are the whole presence. An I/O request never allocates a snoop filter entry,
and only IoCommit allocates an LLC way.

.. list-table::
   :header-rows: 1
   :widths: 16 18 36 12 18

   * - Request
     - Others
     - Action
     - Grant
     - Presence afterwards
   * - IoRead
     - one exclusive owner O
     - SnpOnce to O, then O's data if it sent data, else fallback
     - none
     - unchanged
   * - IoRead
     - no exclusive owner
     - fallback
     - none
     - unchanged
   * - IoWritePartial
     - any
     - SnpInv to every holder, then the current line: the dirty snoop data if
       any came, else fallback
     - none
     - none
   * - IoWriteFull
     - any
     - SnpInv to every holder, then IoReady
     - none
     - none
   * - IoCommit
     - none
     - write the line into the LLC as dirty, then IoDone
     - M
     - none
   * - IoCancel
     - none
     - write nothing, then IoDone
     - none
     - none

Further rules for I/O requests:

- Data that a SnpOnce returns goes to the bridge only. The LLC copy, its
  dirty bit and memory are left as they were, also when the data is dirty.
- An IoRead that misses in the LLC reads memory and fills nothing. It never
  waits for a way, only behind a locked hit as a core request does.
- An I/O write that hits keeps the hit way, whatever IO_MASK holds. One that
  misses takes a victim among the ways of IO_MASK that no entry holds, chosen
  by the replacement policy, and waits in age order with the other waiters
  of its set while there is none. The victim is handled like a demand miss's
  victim (see `Back-invalidation`_), and the home writes the victim way
  invalid before it answers. A full-line write reads nothing, and a partial
  write that misses reads memory for the current line.
- The home answers an I/O write once every snoop response and snoop data
  beat is in and the dirty data has been written (see `Back-invalidation`_).
  In the non-inclusive build the line's filter entry is cleared before the
  answer.
- IoReady never has ``err`` set, because a full-line write reads nothing. The
  current line of a partial write, like the data of an IoRead, has ``err`` on
  at least one beat when the LLC or memory read it came from failed.
- IoCommit writes the line into the way the write holds, dirty and with an
  empty vector. The way takes the insertion value after a miss and RRPV 0
  after a hit. After IoCancel the way keeps its old contents, so the way of
  a write that missed stays invalid. IoDone leaves after the commit report
  and never has ``err`` set.
- An I/O write's entry stays busy until its IoDone has left the slice, and
  its retirement is reported after that.

Errors
~~~~~~

A memory read that returns SLVERR or DECERR gives the requester read data
with ``err`` set and fills nothing. The victim way is written invalid. An
uncorrectable ECC error in the LLC data gives read data with ``err`` set and
is logged in the slice's ECC log. A single-bit error is corrected in line and
counted. A memory write error is logged and raises the interrupt.

Meetings on one line or resource
--------------------------------

Each slice has one active transaction per line. Requests for a line are
served in the order of their arrival at the slice, and a later one waits in
the line's list without being refused. A request arrives in the cycle in
which the slice takes it into a tracker entry, which ``alloc_valid`` reports
(see `Verification hooks`_), and a slice takes at most one request per cycle.
Requests of one agent to one slice arrive in the order they were sent.
Between agents the fabric's round-robin decides (see `Channels and
credits`_), so the order is free, with one exception. A request that an agent
sends in or after the cycle in which the credit of another agent's request
to the same slice is pulsed arrives after that request. For example, core 2
sends a request in cycle 0 and core 5 one for the same slice in cycle 1.
With nothing waiting, core 2's request arrives in cycle 2 and core 5's in
cycle 3. When the slice's input register still holds an older request that
waits for an entry, both wait at the heads of their queues and either may go
first, unless core 2's credit was pulsed by the cycle in which core 5 sent.

An eviction (WriteBack or EvictClean) takes its place in the list when it
first reaches the tag pipeline, which waits for its data, so the order
between an eviction and a request that arrive close together is free in both
directions. The commit order reported by the slice is the coherence order of
the line. Transactions on different lines, or in different slices, are not
ordered with respect to each other.

=================================================  =========================================================
Meeting                                            Outcome
=================================================  =========================================================
Two requests for one line                          Served in arrival order. The second sees the presence
                                                   left by the first.
Two Upgrades from two sharers                      The first gets Comp and the second core is sent SnpInv.
                                                   The second Upgrade then finds its bit clear and receives
                                                   data as for ReadUnique.
WriteBack while a request for the line is active   The snoop of the request is answered from the writeback
                                                   buffer with dirty data. The WriteBack, served later,
                                                   finds the writer is not the owner and is dropped.
WriteBack that arrives before a request            The WriteBack is served first. The request then finds
                                                   no holder and reads the LLC.
Snoop and the core's own request for one line      The snoop belongs to a transaction ahead of the request,
                                                   so the core answers for its current state.
Request for a line that is a locked victim         Waits until the back-invalidation and fill finish.
A set whose candidate ways are all locked          The request parks and takes a way in age order with the
                                                   other waiters of the set (see `Waiting for
                                                   resources`_).
I/O read of a line held by an exclusive owner      The read is ordered at the owner's SnpOnce answer. A
                                                   store the owner makes after answering comes later in
                                                   coherence order. Without an exclusive owner, the read
                                                   is ordered at its pass.
Memory read of a line that has a write pending     The read is issued after the write's response.
Two writes of one line to memory                   The second is issued after the first's response.
=================================================  =========================================================

Waiting for resources
~~~~~~~~~~~~~~~~~~~~~

A transaction that cannot go on parks and takes no pass until it is woken.
Every pass that parks counts once in the PARK event, also when a woken
waiter parks again. A request that waits in its line's list is not parked.
Each slice has the following resources.

==========================  =========  ========================================  ==============================
Resource                    Per slice  Held                                      When none is free
==========================  =========  ========================================  ==============================
Way of a set                16         From the pass that chooses it as the      The request parks on its set
                                       victim, or hits it, until retirement
Writeback buffer entry      8          From the pass that reserves it until its  The pass parks
                                       write is handed to the memory port
Snoop queue place           4 jobs     From the pass that queues the job until   The pass parks
                                       its last snoop has left
Pending write               24         From the hand-over to the memory port     The write waits in the buffer,
                                       until the write response (the index of    nothing parks
                                       the write ID)
Outstanding memory read     28         From issue until the read data            The read waits in the order
                                                                                 the misses were decided,
                                                                                 nothing parks
==========================  =========  ========================================  ==============================

The waiters for a way of one set (an LLC way, or a filter way in the
non-inclusive build), for a writeback buffer entry and for a snoop queue
place each form a queue in the order in which they first parked there. A
request whose line is locked as a victim waits in its set's queue too. Age
is therefore the cycle of the first park, not arrival, and a request that
waited in its line's list first, or whose first pass came later, is younger
than one that parked before it. Only the oldest waiter of a queue is woken,
and the event that is ordered is the taking of the resource. For a set that
is the pass in which a waiter chooses and locks its victim way. The memory
reads, fills, grants and commits that follow depend on memory and snoop
responses, so their order among the waiters is free. A miss never chooses a
victim way while an older waiter of its set that may take that way is still
waiting. Both masks are taken as they are held at the younger request's
pass. A hit locks its own way whatever waits. A waiter of a set that leaves
its set's queue to wait for a writeback buffer entry or a snoop queue place
keeps its age in the set, and so does a request that parks for either while
its set has no waiters. Once it has the entry or the place, it chooses its
way ahead of every younger waiter of the set, and if it finds no way it
parks on the set again ahead of them.

The oldest waiter of a set is woken when an entry that holds a way in the
set retires, and by every accepted mask write (see `Configuration`_). When
it takes its way, or leaves the set's queue for a writeback buffer entry or
a snoop queue place, the next waiter of the queue is woken at once. A waiter
that kept its age while it waited for either wakes the oldest waiter of its
set again when it takes its way. A request that would wait for either while
an older waiter of its set waits for one parks on its set instead, at the
tail of the set's queue, and keeps its age there.
The non-inclusive build also wakes the oldest waiter of every set when a
filter way or the victim way of a WriteBack comes free.

A waiter keeps its class of service, not a mask. Every pass that chooses a
way uses the mask of the request's class (or IO_MASK) as it is held during
that pass, so a woken waiter chooses with the mask of its new pass, not the
one of its arrival or of its earlier park. A pass that is already in the
pipeline when a mask write takes effect goes on with the old value, and a
request that arrives in or after the access phase of the write uses the new
one in every pass. Once a request has chosen a way it keeps it and fills
it, even when a later mask write takes that way out of its class. In the
non-inclusive build, a request that back-invalidates a filter victim before
it reads memory may choose its way again once the victim has answered, with
the mask held then.

Retirement bound
~~~~~~~~~~~~~~~~

Let Tm be the longest memory response time and Tc the longest time a core
takes to answer a snoop, return a credit or send CompAck. Every tracker entry
and writeback slot retires within 40 x (2 x Tm + 2 x Tc + 64) cycles of its
arrival at the slice. The 40 is the number of entries and writeback slots
that can be ahead of it on its line or its set, because waiters are served
in age order and no waiter is overtaken by a younger entry. The testbench's
cycle watchdog enforces this bound.

The bound starts in the cycle of ``alloc_valid`` for a tracker entry, and
for an eviction in the cycle its response flit is taken, which
``alloc_valid`` reports up to two cycles later. At the ports a request never
arrives before its credit is pulsed. It arrives in that cycle when the slice
has a free tracker entry that the maintenance walker does not claim and no
writeback slot allocation has waited a cycle for its report. Otherwise it
waits in the slice's input register, ahead of every later request for the
slice, until an entry is free, and only a retirement frees one. A watchdog
that sees only the ports and counts from the credit pulse must therefore
also allow for the retirements of the entries that are busy in that cycle,
each of which is within the bound of its own arrival.

Memory ports
------------

Port 0 serves slices 0 to 3 and port 1 slices 4 to 7. Every transfer is one
64-byte line in one beat (LEN 0, SIZE 6, BURST INCR, WSTRB all ones, WLAST
set). The read ID is {slice within the port, tracker entry}, and the write
ID is {slice within the port, pending-write index}. CACHE is 4'b0011 and
PROT is 3'b000. The reads and writes a slice may have outstanding are given
under `Waiting for resources`_. Reads and writes of one line are ordered by
the block itself, as the table above says, so the memory needs no ordering
between IDs.

Coherent I/O port
-----------------

The I/O port is an AXI4 slave with 256-bit data and 8-bit IDs. Behind it the
I/O bridge is agent 8 on the core link. It splits every burst into line
operations, runs each one against its home slice with the I/O messages of the
link, and answers the master when the home has finished. AxCACHE, AxPROT and
AxLOCK are ignored.

Line operations
~~~~~~~~~~~~~~~

INCR and WRAP bursts of every size up to 256 bits and every length are
accepted. The bridge follows the beat addresses of a burst by the AXI rules
and starts a new line operation wherever two consecutive beats lie in
different lines. A write burst also starts a new operation where a WRAP
burst, still in the same line, comes back to the 32-byte half in which the
current operation began. Some examples:

=============================================  ====================================
Burst                                          Line operations
=============================================  ====================================
INCR, two 32-byte beats at 0x1000              one, line 0x1000
INCR, eight 4-byte beats at 0x1038             two, lines 0x1000 and 0x1040
WRAP, four 32-byte beats at 0x1060             three, lines 0x1040, 0x1000, 0x1040
WRAP write, sixteen 4-byte beats at 0x1024     two on line 0x1000, the second for
                                               the last beat (0x1020)
WRAP read of the same shape                    one, line 0x1000
=============================================  ====================================

The beat count comes from AxLEN, and WLAST is not checked. Write strobes
outside the byte lanes of a beat are ignored. An INCR burst that crosses a
4 KiB boundary, which AXI forbids, wraps within its page.

Reads
~~~~~

Each line operation of a read sends IoRead (request opcode 4) with a class of
service of 0. The home snoops an exclusive owner with SnpOnce, does not
allocate, and returns the line as two data beats with grant "none". Once beat
1 has arrived the bridge sends CompAck on the snoop-response channel with the
slice and entry of the data beats.

Read bursts are served strictly in the order they were accepted, whatever
their IDs. IoReads leave in that order and, within a burst, in beat order, and
R beats leave in that order too, so bursts never interleave on R. A narrow R
beat carries the 32 bytes of the line that hold its address, so the lanes
outside the transfer show the neighbouring bytes. A line whose data carries
``err`` on either beat gives RRESP SLVERR and zero data on every beat that
reads it, and the other lines of the burst are not affected. RRESP is OKAY
otherwise, for exclusive reads as well.

Writes
~~~~~~

A write operation acquires its line once all of its data is in the bridge. It
sends IoWriteFull (opcode 6) when every byte of the line is strobed, and
IoWritePartial (opcode 5) otherwise, even when no byte is strobed. The home
invalidates every private copy and takes its way. It answers IoWriteFull with
IoReady on the response channel (txid, slice, entry), and IoWritePartial with
the current line as two data beats (grant "none", txid, slice, entry). The
bridge merges the strobed bytes into that line and commits the whole line
with IoCommit (upstream response opcode 2, slice, entry) and two data beats
(kind 2, slice, entry, beat 0 first). IoCommit is sent no later than the first
data beat, but the channels are separate, so the home must accept them in
either order. The home writes the line and answers IoDone with the txid.

If IoReady has ``err`` set, or either beat of a partial write's current line
does, the bridge sends IoCancel (opcode 3, slice, entry) without data, and the
line keeps its old contents. The operation still ends with IoDone.

Writes with one ID are acquired one at a time. The bridge sends the next
IoWrite of an ID only after the previous one has its IoReady (the response,
or beat 1 of the current line), and it commits each write as soon as its
IoReady arrives, without waiting for any other operation. Writes with one ID
therefore become visible in the order of their data. Writes with different
IDs are acquired in any order and in parallel. Note that one ID can have at
most one write waiting for IoReady, so an ID writes at most one line per
IoWrite-to-IoReady round trip.

B is sent once per burst, after IoDone of every line operation of the burst.
Bursts with one ID get B in AW order, and Bs of different IDs leave in any
order. BRESP is SLVERR when the burst was refused (below), when any of its
operations was cancelled, or when any of its IoDones carried ``err``, and
OKAY otherwise. A burst answered with SLVERR may still have written its other
lines.

Refused bursts and exclusive accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

FIXED bursts, the reserved burst type, AxSIZE above 5, and WRAP bursts of a
length other than 2, 4, 8 or 16 beats or with a start address not aligned to
the size are refused. They send no line operation. A refused read returns
AxLEN + 1 beats with RRESP SLVERR and zero data. A refused write accepts and
drops all its data, then returns SLVERR. Both keep their place in the order of
their ID.

The bridge has no exclusive monitor. An exclusive access (AxLOCK set) is
performed as a normal one and answered OKAY, never EXOKAY, which tells the
master that the exclusive access failed.

Limits, credits and txids
~~~~~~~~~~~~~~~~~~~~~~~~~

==========================================================  =====
Resource                                                     Count
==========================================================  =====
Line reads in flight (IoRead to CompAck)                     16
Accepted read bursts waiting for their R beats               16
Line writes held (first data beat to IoDone)                 16
Write bursts waiting for B (first data beat to B accepted)   16
Downstream response credits offered by the bridge            4
Downstream data credits offered by the bridge                8
==========================================================  =====

The bridge keeps the core's upstream credit rules on the request, response,
snoop-response and data channels. It sinks every downstream flit in the cycle
it arrives, so it returns its whole downstream depth one credit per cycle
after reset and then one credit in the cycle after each flit.

A txid is unique among the bridge's operations in flight. A read holds its
txid from IoRead until its CompAck is sent, and a write from IoWrite until
IoDone. Bit 4 of the txid is set for a write, bits 3:0 name the bridge's slot,
and bit 5 is zero.

Reset
~~~~~

AWREADY, WREADY and ARREADY are low in reset and stay low until the fabric
returns the bridge's first request credit, which happens once every slice has
cleared its arrays. BVALID and RVALID are low in reset. A reset drops every
burst and line operation in flight.

Meetings on one line
~~~~~~~~~~~~~~~~~~~~

=================================================  =========================================================
Meeting                                            Outcome
=================================================  =========================================================
Two writes with one ID to one line                 Visible in the order of their data.
Writes with different IDs to one line              Visible in the order the home acquires them, which is
                                                   free.
A read and a write in flight on one line           The read sees the line before or after the write. The
                                                   order is free, as AXI does not order reads and writes.
A read accepted after the B of a write             The read sees the write.
A read burst across lines that a write changes     Each line is read once at its own time, so one burst can
                                                   show some lines before the write and some after it.
A core holds the line M when a write acquires it   The home invalidates the copy first, and a partial write
                                                   merges into the core's dirty data.
=================================================  =========================================================

Registers
---------

Software reaches the block through an APB3 slave with a 12-bit byte address.
Every register is 32 bits wide and word aligned, and every access completes
in its first access cycle (PREADY stays high outside reset). Reserved bits
read as zero and are ignored on write. The C header ``sw/hyl_llc_regs.h``
carries the same offsets and field masks.

Register map
~~~~~~~~~~~~

=============  ==================  ======  ============  ===================================================
Offset         Name                Access  Reset         Meaning
=============  ==================  ======  ============  ===================================================
0x000          ID                  RO      0x4859_0100   Part 0x4859 in [31:16], version 1.0 in [15:0]
0x010 + 4c     COS_MASK[c]         RW      0x0000_FFFF   Ways a fill of class ``c`` (0 to 3) may take
0x020          IO_MASK             RW      0x0000_0003   Ways an I/O write may take when it misses
0x024          REPL_MODE           RW      0x0000_0002   Insertion policy: 0 SRRIP, 1 BRRIP, 2 DRRIP
0x030          IRQ_STATUS          W1C     0x0000_0000   Interrupt causes, bits 0 to 2 below
0x034          IRQ_ENABLE          RW      0x0000_0000   Enables, same bits as IRQ_STATUS
0x040          MAINT_CTRL          RW      0x0000_0000   Maintenance operation and start, fields below
0x044          MAINT_STATUS        RO/W1C  0x0000_0000   Maintenance busy, done and write error
0x048          MAINT_SETS          RW      0x0000_0000   First and last set of a set-and-way operation
0x04C          MAINT_WAYS          RW      0x0000_0000   LLC and filter ways of a set-and-way operation
0x050          MAINT_START_LO      RW      0x0000_0000   First line of a range operation, line[31:0]
0x054          MAINT_START_HI      RW      0x0000_0000   First line of a range operation, line[41:32]
0x058          MAINT_END_LO        RW      0x0000_0000   Last line of a range operation, line[31:0]
0x05C          MAINT_END_HI        RW      0x0000_0000   Last line of a range operation, line[41:32]
0x060          MEM_WR_ERR_COUNT    RW      0x0000_0000   Memory write errors of all slices, [15:0]
0x080 + 4i     EVT_COUNT[i]        RW      0x0000_0000   Event ``i`` (0 to 7) summed over all slices
0x100 + 8s     ECC_COUNT[s]        RW      0x0000_0000   Slice ``s`` ECC counts, fields below
0x104 + 8s     ECC_LOG[s]          RO/W1C  0x0000_0000   Slice ``s`` last uncorrectable error, fields below
=============  ==================  ======  ============  ===================================================

Any other offset, and any address with bit 1 or bit 0 set, is unmapped. An
access to it returns PSLVERR, a read returns zero and a write changes nothing.
A write to the ID register is refused the same way.

Configuration
~~~~~~~~~~~~~

The four class masks and the I/O mask hold one bit per way in [15:0]. A write
of a class mask with no bit set, or of an I/O mask with no bit or more than
two bits set, is refused with PSLVERR and leaves the register as it was. So
is a write of the reserved insertion mode 3. A new mask takes effect in the
cycle after the APB access phase. In that cycle every accepted write of a
mask register, even one that writes the value already held, wakes the oldest
waiter of every set in every slice, whatever its class and whichever mask was
written. Younger waiters keep their places until they are the oldest. A pass
in the pipeline at that time that would park because no way is free or its
line is locked takes another pass instead. A woken waiter that still finds
no way parks again and counts again in the PARK event. How the masks apply to
waiting requests is described under `Waiting for resources`_.

For example, software can give class 0 the low eight ways and class 1 the
high eight by writing 0x00FF to COS_MASK[0] and 0xFF00 to COS_MASK[1]. A write
of 0x0000 to either is refused, and writing 0x0007 to IO_MASK is refused
because it names three ways.

Interrupt
~~~~~~~~~

``irq`` is high while any bit set in IRQ_STATUS is also set in IRQ_ENABLE.

===  ===========  =================================================================
Bit  Name         Set when
===  ===========  =================================================================
0    ECC_UNCORR   Any slice logs an uncorrectable ECC error in its data array
1    MEM_WR_ERR   A memory write returns SLVERR or DECERR
2    MAINT_DONE   A maintenance operation finishes (MAINT_STATUS.DONE is set)
===  ===========  =================================================================

Writing 1 to a status bit clears it. An event in the same cycle as the clear
keeps the bit set.

Counters and logs
~~~~~~~~~~~~~~~~~

The event counters count the per-slice event pulses. Counter ``i`` adds, every
cycle, how many slices raised event ``i``, and wraps at 2^32. The count trails
the events by two cycles. A write loads the counter with the written value
(write 0 to clear it), and an increment due in the same cycle is lost.

=====  ===============  ===========================================================
Event  Name             One pulse for
=====  ===============  ===========================================================
0      READ_HIT         A request (any opcode of the request channel) whose line is
                        in the LLC at the pass that decides it
1      READ_MISS        A request whose line is not in the LLC at that pass
2      SNOOP            A snoop sent to a core
3      WRITE_BACK       A WriteBack served
4      MEM_READ         A memory read issued
5      MEM_WRITE        A memory write issued
6      ECC_CORRECTED    A data beat with a corrected single-bit error
7      PARK             A tracker entry parked
=====  ===============  ===========================================================

Each request counts once. A request that parks or settles a filter victim
and then decides again counts at its last decision, the one that leads to
its grant.

MEM_WR_ERR_COUNT and the ECC counts are 16 bits wide and saturate at 0xFFFF.
A write loads them with the written value.

ECC_COUNT[s] fields:

=======  =============  ================================================
Bits     Field          Meaning
=======  =============  ================================================
15:0     CORRECTED      Beats read with a corrected single-bit error
31:16    UNCORRECTABLE  Beats read with an uncorrectable error
=======  =============  ================================================

ECC_LOG[s] fields:

=======  ======  ======  =======================================================
Bits     Field   Access  Meaning
=======  ======  ======  =======================================================
12:0     ROW     RO      Data array row of the last uncorrectable error
17:16    BANK    RO      Data array bank of the last uncorrectable error
31       VALID   W1C     An uncorrectable error has been logged since the clear
=======  ======  ======  =======================================================

Every uncorrectable error overwrites ROW and BANK, so after several errors the
log holds the last one. A new error in the cycle of a clear keeps VALID set.

Maintenance registers
~~~~~~~~~~~~~~~~~~~~~

One maintenance operation runs at a time. Software writes the operands of the
chosen mode, then writes MAINT_CTRL with START set, and waits for DONE in
MAINT_STATUS or for the MAINT_DONE interrupt. What an operation does is
described under `Maintenance`_.

MAINT_CTRL fields:

=====  =====  ======  ==============================================================
Bits   Field  Access  Meaning
=====  =====  ======  ==============================================================
0      START  W       1 starts the operation named by OP and MODE of the same write,
                      reads as 0
1      OP     RW      0 clean, 1 flush
2      MODE   RW      0 by set and way, 1 by line address range
=====  =====  ======  ==============================================================

MAINT_STATUS fields:

=====  ======  ======  =============================================================
Bits   Field   Access  Meaning
=====  ======  ======  =============================================================
0      BUSY    RO      An operation runs
1      DONE    W1C     The last operation started has finished
2      WR_ERR  W1C     A memory write returned SLVERR or DECERR while BUSY was set
=====  ======  ======  =============================================================

Operand registers:

==============  ======  ===========  ===============================================
Register        Bits    Field        Meaning
==============  ======  ===========  ===============================================
MAINT_SETS      15:0    FIRST_SET    First set of a set-and-way operation
MAINT_SETS      31:16   LAST_SET     Last set of a set-and-way operation
MAINT_WAYS      15:0    LLC_WAYS     Bit ``w`` selects LLC way ``w``
MAINT_WAYS      31:16   FILTER_WAYS  Bit ``16 + w`` selects snoop filter way ``w``
MAINT_START_LO  31:0    LINE_LO      Line address bits [31:0] of the first line
MAINT_START_HI  9:0     LINE_HI      Line address bits [41:32] of the first line
MAINT_END_LO    31:0    LINE_LO      Line address bits [31:0] of the last line
MAINT_END_HI    9:0     LINE_HI      Line address bits [41:32] of the last line
==============  ======  ===========  ===============================================

The operand registers read back what was written, apart from the reserved
bits [31:10] of the two HI registers. The first and last line of a range are
``{START_HI, START_LO}`` and ``{END_HI, END_LO}``, and both ends belong to
the range.

The following writes are refused with PSLVERR and change nothing.

- While BUSY is set, every write to MAINT_CTRL and to the operand registers
  (0x048 to 0x05C). Writes to MAINT_STATUS are accepted.
- A write to MAINT_CTRL with START set and MODE 0 when FIRST_SET or LAST_SET
  is 1,024 or more (the number of sets in a slice, 2 to the power SET_W), when
  FIRST_SET is greater than LAST_SET, or when FILTER_WAYS names a filter way
  that the build does not have. The non-inclusive build has filter ways 0 to
  11, so bits [31:28] of MAINT_WAYS must be clear, and the inclusive build has
  none, so bits [31:16] must be clear.
- A write to MAINT_CTRL with START set and MODE 1 when the first line is
  greater than the last line.

The operands of the mode that is not started are not checked. A write to
MAINT_CTRL with START clear, while BUSY is clear, stores OP and MODE and
starts nothing. A set-and-way start with both way masks zero is accepted and
finishes without visiting a line.

An accepted start stores OP and MODE, sets BUSY and clears DONE and WR_ERR,
all visible from the cycle after its access phase. When the operation
finishes, BUSY clears and DONE and IRQ_STATUS.MAINT_DONE are set in the same
cycle. A memory write error in any slice in a cycle in which BUSY reads 1
sets WR_ERR. The error is also counted
in MEM_WR_ERR_COUNT and sets IRQ_STATUS.MEM_WR_ERR as usual. An error in the
cycle of a write that clears WR_ERR keeps the bit set. Clearing DONE does not
clear IRQ_STATUS.MAINT_DONE, nor the other way round.

For example, to flush the 4 KiB page at PA 0x41_2345_6000, software writes
0x048D_1580 to MAINT_START_LO, 0x1 to MAINT_START_HI, 0x048D_15BF to
MAINT_END_LO and 0x1 to MAINT_END_HI, then 0x7 (START, flush, range) to
MAINT_CTRL. To clean ways 14 and 15 of every set, it writes 0x03FF_0000 to
MAINT_SETS, 0x0000_C000 to MAINT_WAYS and 0x1 (START, clean, set and way) to
MAINT_CTRL.

Maintenance
-----------

Maintenance cleans or flushes lines in the whole block. A clean writes the
newest data of a line to memory wherever the LLC or a private L2 holds it
dirty, and leaves every copy in place. A flush writes the newest data to
memory and removes the line from every cache, the LLC and, in the
non-inclusive build, the snoop filter included. The operation is chosen in
MAINT_CTRL and its operands are given in the registers described under
`Maintenance registers`_.

Selecting lines
~~~~~~~~~~~~~~~

Each of the eight slices walks its own part of the operation, all at the same
time. A walk has one of two forms, a walk by sets or a walk by address.

A walk by sets is a series of visits. A visit reads one way of one set, either
an LLC way or, in the non-inclusive build, a filter way, and selects the line
it finds there when that line is valid and matches the operands. Every
set-and-way operation is walked by sets, and so is a range of at least 16,384
lines (2 to the power SET_W + 4, the LLC line places of one slice).

A range of fewer than 16,384 lines, one whose last line minus its first line
is below 16,383, is walked by address. Every slice steps through the lines of
the range from the first to the last, at most one line per cycle, and skips
each line that the XOR fold of `Addresses`_ gives to another slice. Every line
of its own is selected, whether a cache holds it or not, and its maintenance
transaction looks it up in the LLC and, in the non-inclusive build, in the
snoop filter with its first pass. A line that no cache holds then commits as
the first row of the table under `Transactions`_ says. For example, a range of one line issues
exactly one transaction, in the line's home slice, and the other seven slices
finish without one. A range that ends at line 0x3FF_FFFF_FFFF, the top of the
48-bit space, is walked like any other.

===========  ====================================================  ===================================
Mode         Visits or steps in every slice                        Line selected when
===========  ====================================================  ===================================
Set and way  Visits to sets FIRST_SET to LAST_SET, in each of      The LLC way is valid, or the filter
             them the LLC ways of LLC_WAYS and the filter ways of  entry's vector is not empty
             FILTER_WAYS
Range, by    Visits to every set, in each of them every LLC way    As above, and the line lies in the
sets         and, in the non-inclusive build, every filter way     range
Range, by    One step per line of the range                        The line maps to the slice
address
===========  ====================================================  ===================================

A set-and-way operation walks the same sets and ways in all eight slices. A
range operation covers every line of the range, whichever slice it maps to.
Class masks and the I/O mask play no part in the walk.

In a walk by sets a slice visits the filter ways before the LLC ways. It
takes the ways in increasing order, and for each way it visits the walked
sets in increasing order, so consecutive visits fall in different sets and
banks. Every walked set and way is visited once, with one exception. A visit
that finds the way locked by a transaction in flight (a victim under
replacement, a way being filled, or a way held by any other entry) is
repeated after a pause of at most eight cycles, and again, until it finds the
way unlocked. It then selects the line that the way holds at that time.

Each selection issues one maintenance transaction for the line in its home
slice. In a walk by sets in the non-inclusive build, a line that is held both
in the LLC and in the filter is selected by two visits, and the second
transaction finds the state left by the first. A clean of such a line
therefore commits twice, and a flush commits once, unless the line comes back
in between. A walk by address selects every line once, so a clean of the
same line commits once.

Transactions
~~~~~~~~~~~~

A maintenance transaction takes a tracker entry in its slice and is ordered
on its line like a request. It looks the line up in the LLC and, in the
non-inclusive build, in the snoop filter, and acts on the state it finds at
its pass, which may differ from what the visit saw. A transaction writes at
most one line to memory, through a writeback buffer entry that it reserves
before it sends any snoop. It never allocates an LLC way or a filter entry
and leaves the replacement state alone. Sharers (S and F) never hold dirty
data, so a clean does not snoop them.

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - State at the pass
     - Clean
     - Flush
   * - Line in no cache
     - nothing
     - nothing
   * - LLC clean, no holder
     - nothing
     - LLC way written invalid
   * - LLC dirty, no holder
     - LLC copy to memory, LLC dirty bit cleared
     - LLC copy to memory, LLC way written invalid
   * - Sharers (exclusive bit clear), LLC clean or absent
     - nothing
     - SnpInv to every holder, LLC way written invalid
   * - Sharers, LLC dirty
     - LLC copy to memory, LLC dirty bit cleared
     - SnpInv to every holder, LLC copy to memory, LLC way written invalid
   * - Exclusive owner that answers with dirty data (it held M)
     - SnpOnce to the owner, its data to memory and, where the LLC holds the
       line, into the LLC copy, which is left clean
     - SnpInv to the owner, its data to memory, LLC way written invalid
   * - Exclusive owner that answers without data, LLC dirty
     - SnpOnce to the owner, LLC copy to memory, LLC dirty bit cleared
     - SnpInv to the owner, LLC copy to memory, LLC way written invalid
   * - Exclusive owner that answers without data, LLC clean or absent
     - SnpOnce to the owner
     - SnpInv to the owner, LLC way written invalid

In the non-inclusive build every flush that finds a filter entry frees it,
and a line held only by the filter (LLC absent) is covered by the rows above
with the LLC absent. An owner in E may have modified its line silently, which
is why a clean snoops every exclusive owner. The SnpOnce response follows
the snoop response table, so an M owner keeps M and an E owner keeps E, and
presence is never changed by it. A holder whose line sits in its writeback
buffer answers as the L2 rules say. Its WriteBack, served later, is accepted
as the owner's after a clean and dropped after a flush.

Every maintenance transaction is reported once on the commit hook (see
`Verification hooks`_), after all of its snoop responses have arrived. Its
tracker entry is reported as retired after the commit.

======  =====  =====  =========  ===============  ===============  ==================
Op      Agent  Txn    Grant      Presence after   Exclusive after  LLC dirty after
======  =====  =====  =========  ===============  ===============  ==================
Clean   9      12     3 (none)   Unchanged        Unchanged        0
Flush   9      13     3 (none)   0                0                0
======  =====  =====  =========  ===============  ===============  ==================

For a line that the LLC does not hold, "LLC dirty after" is 0 as usual, and
in the non-inclusive build a line without a filter entry reports presence 0.
A maintenance transaction counts in the SNOOP and MEM_WRITE events like any
other, and never in READ_HIT or READ_MISS.

With no other traffic on the selected lines during the operation, the
outcome when DONE is set is as follows. After a clean, memory holds the
newest data of every selected line, every LLC copy of those lines is clean,
and every copy is where it was, in the state it had. After a flush, no cache
holds a selected line, the presence of each is empty, and memory holds its
newest data. In a range operation with other traffic, a line of the range
that a cache held dirty when the start was accepted reaches memory with data
at least as new as at the start, and a line that is requested again during a
flush may be cached when DONE is set.

Completion and the walk bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slice has finished its part when it has made all of its visits or steps,
every transaction it issued has retired, and every memory write that it
issued up to that point has its write response. This includes writes of other
transactions that were in flight then. The operation finishes when all eight
slices have finished, so DONE is set only after the write response of the
last memory write that the operation caused.

A slice keeps at most four maintenance transactions in flight, so at least
28 tracker entries stay open to core and I/O requests, and core and I/O
traffic go on during a walk. Two rules keep a walk moving under that traffic.

- A visit gets a pipeline pass when no other pass is eligible, and in any
  case once it has waited 16 cycles. From then on it goes ahead of new
  request passes of the tracker, which are held back until it has its pass.
  It never goes ahead of completions (fills, snoop results, victim work) or
  evictions, which keep their reserved share.
- A selected line whose transaction finds no free tracker entry holds a
  reservation. The next entry to retire goes to the walker, and the slice
  takes no core or I/O request in that cycle. While it waits, a walk by sets
  starts no visit, and a walk by address takes no step.

Let V be the number of visits of a slice without repeats, or the number of
lines of the range in a walk by address, T the number of transactions it
issues, and Tm and Tc as in `Retirement bound`_.

=========================  ================================  ========================================
Form                       V in the inclusive build          V in the non-inclusive build
=========================  ================================  ========================================
Set and way                (LAST_SET - FIRST_SET + 1) x the  (LAST_SET - FIRST_SET + 1) x the number
                           number of bits in LLC_WAYS        of bits in LLC_WAYS and FILTER_WAYS
Range, by sets             16,384 (1,024 sets x 16 ways)     28,672 (1,024 sets x 28 ways)
Range, by address          Lines in the range                Lines in the range
=========================  ================================  ========================================

In a walk by address, T is the number of lines of the range that map to the
slice. In a walk by sets, T is at most the number of valid lines visited.

With no other traffic, DONE is set within 5 x V + ceil(T / 4) x (2 x Tm + 2 x
Tc + 256) + Tm + 64 cycles of the access phase of the start. For example, a
range clean of an inclusive cache that holds no valid line issues no
transaction and finishes within 81,920 + Tm + 64 cycles, and a one-line
flush finishes within 5 + 2 x Tm + 2 x Tc + 256 + Tm + 64 cycles.

Under any core and I/O traffic that keeps to the link rules, let S = 2 x Tm
+ 2 x Tc + 64, R = 40 x S (the retirement bound), and W = S + 20. A visit
gets its pass within W cycles: 16 cycles of waiting, four more for a pass on
its own set to leave the pipeline, and S for the completions and evictions to
leave a free slot. Completions need a memory or snoop response each and no
new transaction becomes active while request passes are held back, and an
eviction needs a WbAck before its core sends the next one to the slice. A
transaction waits at most R for a free tracker entry, because every entry
retires within R of its arrival, at most R more for one of the four
transactions in flight to retire, and makes the walk repeat at most seven
visits that were in flight when it was refused. Let K be the number of visits
that find their way locked, each of which waits for the holder to retire.
DONE is then set within

   V x W + T x (2 x R + 7 x W) + K x (R + W + 8) + R + Tm + 64

cycles of the access phase of the start. A walk by address makes no visits,
and for it the bound is V + T x 2 x R + R + Tm + 64. A way that a new
transaction locks again before the repeated visit adds another term of K.
For example, with Tm = 200 and Tc = 100 (S = 664, R = 26,560, W = 684), a
set-and-way clean of every set and way of an inclusive cache that finds no
valid line and no locked way finishes within 16,384 x 684 + 26,560 + 264 =
11,233,480 cycles.

An operation that is started before the slices have finished their
initialization begins its walk when they have.

Errors and reset
~~~~~~~~~~~~~~~~

A memory write that returns SLVERR or DECERR during an operation sets WR_ERR
(see `Maintenance registers`_). The operation goes on, and a flush still
removes the line, so its data may be lost. An uncorrectable ECC error in an
LLC copy that a transaction reads for memory is logged in the slice's
ECC_LOG and counted like any other, and the line is written to memory as it
was read.

A reset in the middle of an operation ends it with every other transaction.
BUSY, DONE and WR_ERR return to 0 and nothing reports the operation again.
The initialization after reset clears every tag, so the cached data is lost
whether or not the walk had reached it.

Meetings on one line
~~~~~~~~~~~~~~~~~~~~

===================================================  ====================================================
Meeting                                              Outcome
===================================================  ====================================================
Core request and maintenance transaction             Served in the order of arrival at the slice. The
                                                     transaction arrives when the walker hands it to the
                                                     tracker. A request served first leaves the state that
                                                     the transaction acts on, and one served later sees
                                                     the cleaned or flushed line.
WriteBack and maintenance transaction                Ordered as a request and an eviction ("Meetings on one
                                                     line or resource"), so the order is free. A flush
                                                     served first is answered from the L2's writeback
                                                     buffer and the WriteBack is then dropped. A clean
                                                     served first writes the buffered data to memory and
                                                     the WriteBack is then accepted.
I/O write and maintenance transaction                Arrival order. An I/O write holds its line until its
                                                     IoCommit or IoCancel, so a transaction behind it
                                                     cleans or flushes the written line.
I/O read and maintenance transaction                 Arrival order. A read after a flush reads memory,
                                                     after the flush's write response.
Two transactions of one walk on one line             Served in issue order. The second acts on the state
                                                     the first left.
Set-and-way visit of a way locked by a transaction   The visit is repeated until the way is unlocked, then
                                                     the line held at that time is selected.
Set-and-way flush while a class mask is written      The walk is not changed. A way that a fill takes
                                                     again after its visit keeps the new line.
Maintenance transaction and core or I/O request for  The maintenance transaction takes the entry, and the
one free tracker entry                               request waits for the next one.
Start while an operation runs                        Refused with PSLVERR, the running operation goes on.
===================================================  ====================================================

Verification hooks
------------------

Every slice drives the following wires inside ``hyl_slice``. A bound monitor
reads them.

=================  =====  ===========================================================
Signal             Width  Meaning
=================  =====  ===========================================================
commit_valid       1      One pulse per transaction, no later than the cycle in which
                          the first flit of its grant (data, Comp or WbAck) leaves the
                          slice; for an I/O write, in the pass that takes its IoCommit
                          or IoCancel, before IoDone leaves
commit_entry       6      Tracker entry 0 to 31, or 32 + n for core n's writeback slot
commit_line        42     Line address
commit_txn         4      0 ReadShared, 1 ReadUnique, 2 Upgrade, 4 IoRead,
                          5 IoWritePartial, 6 IoWriteFull, 8 WriteBack, 9 EvictClean,
                          12 maintenance clean, 13 maintenance flush
commit_agent       4      Requester, 0 to 7 for cores, 8 for the I/O bridge and 9 for
                          the slice's maintenance walker
commit_grant       2      0 F, 1 E, 2 M, 3 none (WriteBack, EvictClean, IoRead,
                          maintenance, err); an I/O write reports M when its line was
                          committed and none when it was cancelled
commit_presence    8      Core-valid vector after the transaction
commit_excl        1      Exclusive bit after the transaction
commit_llc_dirty   1      LLC dirty bit after the transaction (0 when not in the LLC)
alloc_valid        1      An entry or writeback slot is taken
alloc_entry        6      Which one
retire_valid       1      An entry or writeback slot is freed
retire_entry       6      Which one
=================  =====  ===========================================================

An I/O write holds its line from acquisition to IoCommit or IoCancel, so no
other commit of the line falls between its IoReady and its own commit. The
reported order is therefore the order in which the line's values become
visible.

At most one allocation and one retirement are reported per cycle. A
writeback slot taken in the same cycle as a tracker entry is reported up to
two cycles later, before its first pass. A writeback slot's retirement is
reported at most two cycles after its commit, and the slot stays busy until
then.

``hyl_llc_top.g_slice[s].u_slice.u_data_array.tb_flip(bank, row, bit)`` flips
one stored bit of the data array in simulation. Row is {set[9:2], way, beat}
of bank set[1:0], and bits 256 to 287 are the check bits.
